// Top-level testbench harness

module ctm_tb_harness #(
    parameter  int unsigned               NUM_BRANCHES = 2,
    parameter  int unsigned               HOPS         = 3,
    parameter  logic        [135:0][ 4:0] EP_CHAINS    = '{default: 5'd1},
    parameter  logic        [135:0][11:0] EP_LENGTH    = '{default: 12'd1},
    parameter  bit                        WRAPPERS     = 1'b0,
    parameter  int unsigned               LIFO_CLK_PS  = 0,
    localparam int unsigned               NUM_EP       = NUM_BRANCHES * HOPS
) (
    ctm_tb_if tbif
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned ResetEdges = 3;

  logic [NUM_EP-1:0]             scan_en;
  logic [NUM_EP-1:0]             scan_clk;
  logic [NUM_EP-1:0][15:0]       scan_in;
  logic [NUM_EP-1:0][15:0]       scan_out;
  logic [NUM_EP-1:0]             cc_req;
  logic [NUM_EP-1:0][ 1:0]       cc_pulses;
  logic [NUM_EP-1:0]             cc_ack;
  logic [NUM_EP-1:0][ 3:0][15:0] common;
  logic [NUM_EP-1:0]             wrck;
  logic [NUM_EP-1:0]             wrstn;
  logic [NUM_EP-1:0]             select_wir;
  logic [NUM_EP-1:0]             shift_wr;
  logic [NUM_EP-1:0]             capture_wr;
  logic [NUM_EP-1:0]             update_wr;
  logic [NUM_EP-1:0]             transfer_dr;
  logic [NUM_EP-1:0]             wsi;
  logic [NUM_EP-1:0]             wso;
  logic [NUM_EP-1:0]             core_ready;
  logic                          test_mode;

  // Keep the block and its core wrappers in functional mode
  assign test_mode = 1'b0;

  // Hold design assertions off until every reset has fallen and every clock has run
  initial begin
    $assertoff;
    tbif.assertions_on = 1'b0;
    wait (tbif.trst_n === 1'b1 && tbif.tp_rst_n === 1'b1 && tbif.net_rst_n === 1'b1 &&
          tbif.core_rst_n[NUM_EP-1:0] === '1);
    wait (tbif.trst_n === 1'b0 && tbif.tp_rst_n === 1'b0 && tbif.net_rst_n === 1'b0 &&
          tbif.core_rst_n[NUM_EP-1:0] === '0);
    fork
      repeat (ResetEdges) @(posedge tbif.net_clk);
      repeat (ResetEdges) @(posedge tbif.tp_clk);
      repeat (ResetEdges) @(posedge tbif.tck);
      wait (core_ready === '1);
    join
    $asserton;
    tbif.assertions_on = 1'b1;
    $display("[%0t ns] design assertions on", $time / 1000);
  end

  // Tester clock at 300 MHz, held low while paused
  initial begin
    tbif.tp_clk = 1'b1;
    #1 tbif.tp_clk = 1'b0;
    forever begin
      #1666;
      if (tbif.tp_clk || tbif.tp_clk_run) tbif.tp_clk = ~tbif.tp_clk;
      #1667;
      if (tbif.tp_clk || tbif.tp_clk_run) tbif.tp_clk = ~tbif.tp_clk;
    end
  end

  ctm_top_pin #(
      .NUM_BRANCHES(NUM_BRANCHES),
      .HOPS        (HOPS)
  ) u_dut (
      .test_mode_i   (test_mode),
      .tck_i         (tbif.tck),
      .trst_ni       (tbif.trst_n),
      .tms_i         (tbif.tms),
      .tdi_i         (tbif.tdi),
      .tdo_o         (tbif.tdo),
      .tdo_en_o      (tbif.tdo_en),
      .tp_clk_i      (tbif.tp_clk),
      .tp_rst_ni     (tbif.tp_rst_n),
      .tp_valid_i    (tbif.tp_valid),
      .tp_data_i     (tbif.tp_data),
      .tp_stop_o     (tbif.tp_stop),
      .tp_out_valid_o(tbif.tp_out_valid),
      .tp_out_data_o (tbif.tp_out_data),
      .net_clk_i     (tbif.net_clk),
      .net_rst_ni    (tbif.net_rst_n),
      .core_clk_i    (tbif.core_clk[NUM_EP-1:0]),
      .core_rst_ni   (tbif.core_rst_n[NUM_EP-1:0]),
      .scan_en_o     (scan_en),
      .scan_clk_o    (scan_clk),
      .scan_in_o     (scan_in),
      .scan_out_i    (scan_out),
      .cc_req_o      (cc_req),
      .cc_pulses_o   (cc_pulses),
      .cc_ack_i      (cc_ack),
      .common_o      (common),
      .wrck_o        (wrck),
      .wrstn_o       (wrstn),
      .select_wir_o  (select_wir),
      .shift_wr_o    (shift_wr),
      .capture_wr_o  (capture_wr),
      .update_wr_o   (update_wr),
      .transfer_dr_o (transfer_dr),
      .wsi_o         (wsi),
      .wso_i         (wso)
  );

  ctm_tb_endpoints #(
      .NUM_BRANCHES(NUM_BRANCHES),
      .HOPS        (HOPS),
      .EP_CHAINS   (EP_CHAINS),
      .EP_LENGTH   (EP_LENGTH),
      .WRAPPERS    (WRAPPERS),
      .LIFO_CLK_PS (LIFO_CLK_PS)
  ) u_endpoints (
      .tbif         (tbif),
      .test_mode_i  (test_mode),
      .scan_en_i    (scan_en),
      .scan_clk_i   (scan_clk),
      .scan_in_i    (scan_in),
      .scan_out_o   (scan_out),
      .cc_req_i     (cc_req),
      .cc_pulses_i  (cc_pulses),
      .cc_ack_o     (cc_ack),
      .common_i     (common),
      .wrck_i       (wrck),
      .wrstn_i      (wrstn),
      .select_wir_i (select_wir),
      .shift_wr_i   (shift_wr),
      .capture_wr_i (capture_wr),
      .update_wr_i  (update_wr),
      .transfer_dr_i(transfer_dr),
      .wsi_i        (wsi),
      .wso_o        (wso),
      .ready_o      (core_ready)
  );
endmodule
