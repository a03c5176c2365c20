// Lint stand-in for the gate netlist

module ctm_top_pin_gates
  import ctm_pkg::CHANS, ctm_pkg::NUM_COMMON, ctm_pkg::COMMON_W;
#(
    localparam int unsigned NUM_EP = 6
) (
    input  logic                                  test_mode_i,
    input  logic                                  tck_i,
    input  logic                                  trst_ni,
    input  logic                                  tms_i,
    input  logic                                  tdi_i,
    output logic                                  tdo_o,
    output logic                                  tdo_en_o,
    input  logic                                  tp_clk_i,
    input  logic                                  tp_rst_ni,
    input  logic                                  tp_valid_i,
    input  logic [                          63:0] tp_data_i,
    output logic                                  tp_stop_o,
    output logic                                  tp_out_valid_o,
    output logic [                          63:0] tp_out_data_o,
    input  logic                                  net_clk_i,
    input  logic                                  net_rst_ni,
    input  logic [                    NUM_EP-1:0] core_clk_i,
    input  logic [                    NUM_EP-1:0] core_rst_ni,
    output logic [                    NUM_EP-1:0] scan_en_o,
    output logic [                    NUM_EP-1:0] scan_clk_o,
    output logic [              NUM_EP*CHANS-1:0] scan_in_o,
    input  logic [              NUM_EP*CHANS-1:0] scan_out_i,
    output logic [                    NUM_EP-1:0] cc_req_o,
    output logic [                  NUM_EP*2-1:0] cc_pulses_o,
    input  logic [                    NUM_EP-1:0] cc_ack_i,
    output logic [NUM_EP*NUM_COMMON*COMMON_W-1:0] common_o,
    output logic [                    NUM_EP-1:0] wrck_o,
    output logic [                    NUM_EP-1:0] wrstn_o,
    output logic [                    NUM_EP-1:0] select_wir_o,
    output logic [                    NUM_EP-1:0] shift_wr_o,
    output logic [                    NUM_EP-1:0] capture_wr_o,
    output logic [                    NUM_EP-1:0] update_wr_o,
    output logic [                    NUM_EP-1:0] transfer_dr_o,
    output logic [                    NUM_EP-1:0] wsi_o,
    input  logic [                    NUM_EP-1:0] wso_i
);

  localparam int unsigned OutputBits = 4 + 64 + NUM_EP * (13 + CHANS + NUM_COMMON * COMMON_W);

  logic                  inputs;
  logic [OutputBits-1:0] outputs_q;

  // Shift the inputs through a register to the outputs. With outputs tied off, the lint would
  // fold the models' waits on them and report those waits as constant.
  assign inputs = ^{test_mode_i, tck_i, trst_ni, tms_i, tdi_i, tp_clk_i, tp_rst_ni, tp_valid_i,
                    tp_data_i, net_rst_ni, core_clk_i, core_rst_ni, scan_out_i, cc_ack_i, wso_i};

  always_ff @(posedge net_clk_i) begin
    outputs_q <= {outputs_q[OutputBits-2:0], inputs};
  end

  assign {tdo_o, tdo_en_o, tp_stop_o, tp_out_valid_o, tp_out_data_o, scan_en_o, scan_clk_o,
          scan_in_o, cc_req_o, cc_pulses_o, common_o, wrck_o, wrstn_o, select_wir_o, shift_wr_o,
          capture_wr_o, update_wr_o, transfer_dr_o, wsi_o} = outputs_q;

endmodule
