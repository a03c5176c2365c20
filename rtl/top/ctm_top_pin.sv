// Pin-fed top level

`include "ctm_assert.svh"

module ctm_top_pin
  import ctm_pkg::word_t, ctm_pkg::tp_word_t;
  import ctm_pkg::CHANS, ctm_pkg::NUM_COMMON, ctm_pkg::COMMON_W;
#(
    parameter int unsigned NUM_BRANCHES = ctm_pkg::NUM_BRANCHES,
    parameter int unsigned HOPS = ctm_pkg::HOPS,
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

  logic net_srst;
  logic net_rst_n;
  logic tp_rst_n;
  logic tam_en;
  word_t status;

  // Ingress to core
  logic in_valid;
  word_t in_data;
  logic in_ready;
  logic in_cut;
  logic [15:0] overflow;

  // Core to egress port
  logic out_valid;
  word_t out_data;
  logic out_last;
  logic out_ready;
  logic [15:0] lost_responses;

  // Synchronize the domain resets
  ctm_reset_sync u_net_reset_sync (
      .clk_i      (net_clk_i),
      .rst_ni     (net_rst_ni && !net_srst),
      .test_mode_i(test_mode_i),
      .rst_no     (net_rst_n)
  );

  ctm_reset_sync u_tp_reset_sync (
      .clk_i      (tp_clk_i),
      .rst_ni     (tp_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (tp_rst_n)
  );

  ctm_tap #(
      .IDCODE(IDCODE)
  ) u_tap (
      .tck_i      (tck_i),
      .trst_ni    (trst_ni),
      .tms_i      (tms_i),
      .tdi_i      (tdi_i),
      .tdo_o      (tdo_o),
      .tdo_en_o   (tdo_en_o),
      .net_clk_i  (net_clk_i),
      .net_rst_ni (net_rst_n),
      .test_mode_i(test_mode_i),
      .tam_en_o   (tam_en),
      .net_srst_o (net_srst),
      .status_i   (status)
  );

  ctm_tp_ingress u_tp_ingress (
      .test_mode_i     (test_mode_i),
      .tp_clk_i        (tp_clk_i),
      .tp_rst_ni       (tp_rst_n),
      .tp_valid_i      (tp_valid_i),
      .tp_data_i       (tp_data_i),
      .tp_stop_o       (tp_stop_o),
      .net_clk_i       (net_clk_i),
      .net_rst_ni      (net_rst_n),
      .tam_en_i        (tam_en),
      .out_valid_o     (in_valid),
      .out_data_o      (in_data),
      .out_ready_i     (in_ready),
      .out_cut_o       (in_cut),
      .overflow_count_o(overflow)
  );

  ctm_core #(
      .NUM_BRANCHES(NUM_BRANCHES),
      .HOPS        (HOPS)
  ) u_core (
      .net_clk_i       (net_clk_i),
      .net_rst_ni      (net_rst_n),
      .test_mode_i     (test_mode_i),
      .in_valid_i      (in_valid),
      .in_data_i       (in_data),
      .in_ready_o      (in_ready),
      .in_cut_i        (in_cut),
      .out_valid_o     (out_valid),
      .out_data_o      (out_data),
      .out_last_o      (out_last),
      .out_ready_i     (out_ready),
      .lost_responses_i(lost_responses),
      .overflow_i      (overflow),
      .status_o        (status),
      .core_clk_i      (core_clk_i),
      .core_rst_ni     (core_rst_ni),
      .scan_en_o       (scan_en_o),
      .scan_clk_o      (scan_clk_o),
      .scan_in_o       (scan_in_o),
      .scan_out_i      (scan_out_i),
      .cc_req_o        (cc_req_o),
      .cc_pulses_o     (cc_pulses_o),
      .cc_ack_i        (cc_ack_i),
      .common_o        (common_o),
      .wrck_o          (wrck_o),
      .wrstn_o         (wrstn_o),
      .select_wir_o    (select_wir_o),
      .shift_wr_o      (shift_wr_o),
      .capture_wr_o    (capture_wr_o),
      .update_wr_o     (update_wr_o),
      .transfer_dr_o   (transfer_dr_o),
      .wsi_o           (wsi_o),
      .wso_i           (wso_i)
  );

  ctm_tp_egress u_tp_egress (
      .test_mode_i   (test_mode_i),
      .net_clk_i     (net_clk_i),
      .net_rst_ni    (net_rst_n),
      .in_valid_i    (out_valid),
      .in_data_i     (out_data),
      .in_last_i     (out_last),
      .in_ready_o    (out_ready),
      .tp_clk_i      (tp_clk_i),
      .tp_rst_ni     (tp_rst_n),
      .tp_out_valid_o(tp_out_valid_o),
      .tp_out_data_o (tp_out_data_o),
      .lost_count_o  (lost_responses)
  );

  // Check the tester port in reset
  // The stop flop follows a network reset at the first tester edge, so the check starts at the
  // edge after it.
  `CTM_ASSERT_ASYNC(tester_idle_in_reset, tp_clk_i, !tp_rst_n |-> tp_stop_o && !tp_out_valid_o)
  `CTM_ASSERT_ASYNC(stop_in_network_reset, tp_clk_i, !net_rst_n |=> tp_stop_o)

endmodule
