// Pin-fed top level on the gate netlist

module ctm_top_pin
  import ctm_pkg::tp_word_t;
  import ctm_pkg::CHANS, ctm_pkg::NUM_COMMON, ctm_pkg::COMMON_W;
#(
    parameter int unsigned NUM_BRANCHES = 2,
    parameter int unsigned HOPS = 3,
    parameter logic [31:0] IDCODE = 32'h1C7A_0001,
    localparam int unsigned NUM_EP = NUM_BRANCHES * HOPS
) (
    input logic test_mode_i,

    // JTAG
    input  logic tck_i,
    input  logic trst_ni,
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o,
    output logic tdo_en_o,

    // Tester port
    input  logic     tp_clk_i,
    input  logic     tp_rst_ni,
    input  logic     tp_valid_i,
    input  tp_word_t tp_data_i,
    output logic     tp_stop_o,
    output logic     tp_out_valid_o,
    output tp_word_t tp_out_data_o,

    // Network clock
    input logic net_clk_i,
    input logic net_rst_ni,

    // Core clocks and resets
    input logic [NUM_EP-1:0] core_clk_i,
    input logic [NUM_EP-1:0] core_rst_ni,

    // Scan ports
    output logic [NUM_EP-1:0]            scan_en_o,
    output logic [NUM_EP-1:0]            scan_clk_o,
    output logic [NUM_EP-1:0][CHANS-1:0] scan_in_o,
    input  logic [NUM_EP-1:0][CHANS-1:0] scan_out_i,

    // Clock controllers
    output logic [NUM_EP-1:0]      cc_req_o,
    output logic [NUM_EP-1:0][1:0] cc_pulses_o,
    input  logic [NUM_EP-1:0]      cc_ack_i,

    // Common registers
    output logic [NUM_EP-1:0][NUM_COMMON-1:0][COMMON_W-1:0] common_o,

    // Wrapper serial control
    output logic [NUM_EP-1:0] wrck_o,
    output logic [NUM_EP-1:0] wrstn_o,
    output logic [NUM_EP-1:0] select_wir_o,
    output logic [NUM_EP-1:0] shift_wr_o,
    output logic [NUM_EP-1:0] capture_wr_o,
    output logic [NUM_EP-1:0] update_wr_o,
    output logic [NUM_EP-1:0] transfer_dr_o,
    output logic [NUM_EP-1:0] wsi_o,
    input  logic [NUM_EP-1:0] wso_i
);

  // Stop on a size or identity that the netlist was not synthesized for
  if (NUM_BRANCHES != 2 || HOPS != 3 || IDCODE != 32'h1C7A_0001) begin : g_size_check
    $error("the gate netlist has 2 branches of 3 hops and the default IDCODE");
  end

  ctm_top_pin_gates u_gates (
      .test_mode_i   (test_mode_i),
      .tck_i         (tck_i),
      .trst_ni       (trst_ni),
      .tms_i         (tms_i),
      .tdi_i         (tdi_i),
      .tdo_o         (tdo_o),
      .tdo_en_o      (tdo_en_o),
      .tp_clk_i      (tp_clk_i),
      .tp_rst_ni     (tp_rst_ni),
      .tp_valid_i    (tp_valid_i),
      .tp_data_i     (tp_data_i),
      .tp_stop_o     (tp_stop_o),
      .tp_out_valid_o(tp_out_valid_o),
      .tp_out_data_o (tp_out_data_o),
      .net_clk_i     (net_clk_i),
      .net_rst_ni    (net_rst_ni),
      .core_clk_i    (core_clk_i),
      .core_rst_ni   (core_rst_ni),
      .scan_en_o     (scan_en_o),
      .scan_clk_o    (scan_clk_o),
      .scan_in_o     (scan_in_o),
      .scan_out_i    (scan_out_i),
      .cc_req_o      (cc_req_o),
      .cc_pulses_o   (cc_pulses_o),
      .cc_ack_i      (cc_ack_i),
      .common_o      (common_o),
      .wrck_o        (wrck_o),
      .wrstn_o       (wrstn_o),
      .select_wir_o  (select_wir_o),
      .shift_wr_o    (shift_wr_o),
      .capture_wr_o  (capture_wr_o),
      .update_wr_o   (update_wr_o),
      .transfer_dr_o (transfer_dr_o),
      .wsi_o         (wsi_o),
      .wso_i         (wso_i)
  );

endmodule
