// Memory-fed testbench harness

`include "ctm_assert.svh"

module ctm_tb_harness_mem #(
    parameter  int unsigned               NUM_BRANCHES = 2,
    parameter  int unsigned               HOPS         = 3,
    parameter  logic        [135:0][ 4:0] EP_CHAINS    = '{default: 5'd1},
    parameter  logic        [135:0][11:0] EP_LENGTH    = '{default: 12'd1},
    parameter  bit                        WRAPPERS     = 1'b0,
    localparam int unsigned               NUM_EP       = NUM_BRANCHES * HOPS
) (
    ctm_tb_if   tbif,
    ctm_host_if hif
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned ResetEdges = 3;
  localparam int unsigned AxiAddrW = 32;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiIdW = 4;

  logic [    NUM_EP-1:0]             scan_en;
  logic [    NUM_EP-1:0]             scan_clk;
  logic [    NUM_EP-1:0][15:0]       scan_in;
  logic [    NUM_EP-1:0][15:0]       scan_out;
  logic [    NUM_EP-1:0]             cc_req;
  logic [    NUM_EP-1:0][ 1:0]       cc_pulses;
  logic [    NUM_EP-1:0]             cc_ack;
  logic [    NUM_EP-1:0][ 3:0][15:0] common;
  logic [    NUM_EP-1:0]             wrck;
  logic [    NUM_EP-1:0]             wrstn;
  logic [    NUM_EP-1:0]             select_wir;
  logic [    NUM_EP-1:0]             shift_wr;
  logic [    NUM_EP-1:0]             capture_wr;
  logic [    NUM_EP-1:0]             update_wr;
  logic [    NUM_EP-1:0]             transfer_dr;
  logic [    NUM_EP-1:0]             wsi;
  logic [    NUM_EP-1:0]             wso;
  logic [    NUM_EP-1:0]             core_ready;
  logic                              test_mode;

  // AXI between the host and the memory model
  logic                              arvalid;
  logic                              arready;
  logic [  AxiAddrW-1:0]             araddr;
  logic [           7:0]             arlen;
  logic [           2:0]             arsize;
  logic [           1:0]             arburst;
  logic [    AxiIdW-1:0]             arid;
  logic                              rvalid;
  logic                              rready;
  logic [  AxiDataW-1:0]             rdata;
  logic [           1:0]             rresp;
  logic                              rlast;
  logic [    AxiIdW-1:0]             rid;
  logic                              awvalid;
  logic                              awready;
  logic [  AxiAddrW-1:0]             awaddr;
  logic [           7:0]             awlen;
  logic [           2:0]             awsize;
  logic [           1:0]             awburst;
  logic [    AxiIdW-1:0]             awid;
  logic                              wvalid;
  logic                              wready;
  logic [  AxiDataW-1:0]             wdata;
  logic [AxiDataW/8-1:0]             wstrb;
  logic                              wlast;
  logic                              bvalid;
  logic                              bready;
  logic [           1:0]             bresp;
  logic [    AxiIdW-1:0]             bid;

  // Keep the block and its core wrappers in functional mode
  assign test_mode = 1'b0;

  // Hold design assertions off until every reset has fallen and every clock has run
  initial begin
    $assertoff;
    tbif.assertions_on = 1'b0;
    wait (tbif.net_rst_n === 1'b1 && hif.axi_rst_n === 1'b1 && tbif.core_rst_n[NUM_EP-1:0] === '1);
    wait (tbif.net_rst_n === 1'b0 && hif.axi_rst_n === 1'b0 && tbif.core_rst_n[NUM_EP-1:0] === '0);
    fork
      repeat (ResetEdges) @(posedge tbif.net_clk);
      wait (core_ready === '1);
    join
    $asserton;
    tbif.assertions_on = 1'b1;
    $display("[%0t ns] design assertions on", $time / 1000);
  end

  assign hif.check = tbif.assertions_on;

  // Count the words the framer takes. The streaming rate is judged on this handshake, because the
  // read beats lead it by whatever the read buffer holds at the ends of the measured window.
  always @(posedge tbif.net_clk) begin
    if (u_dut.in_valid && u_dut.in_ready) hif.framer_words++;
  end

  ctm_top_mem #(
      .NUM_BRANCHES(NUM_BRANCHES),
      .HOPS        (HOPS)
  ) u_dut (
      .test_mode_i  (test_mode),
      .net_clk_i    (tbif.net_clk),
      .net_rst_ni   (tbif.net_rst_n),
      .axi_rst_ni   (hif.axi_rst_n),
      .s_psel_i     (hif.psel),
      .s_penable_i  (hif.penable),
      .s_pwrite_i   (hif.pwrite),
      .s_paddr_i    (hif.paddr),
      .s_pwdata_i   (hif.pwdata),
      .s_pstrb_i    (hif.pstrb),
      .s_pprot_i    (hif.pprot),
      .s_pready_o   (hif.pready),
      .s_prdata_o   (hif.prdata),
      .s_pslverr_o  (hif.pslverr),
      .m_arvalid_o  (arvalid),
      .m_arready_i  (arready),
      .m_araddr_o   (araddr),
      .m_arlen_o    (arlen),
      .m_arsize_o   (arsize),
      .m_arburst_o  (arburst),
      .m_arid_o     (arid),
      .m_rvalid_i   (rvalid),
      .m_rready_o   (rready),
      .m_rdata_i    (rdata),
      .m_rresp_i    (rresp),
      .m_rlast_i    (rlast),
      .m_rid_i      (rid),
      .m_awvalid_o  (awvalid),
      .m_awready_i  (awready),
      .m_awaddr_o   (awaddr),
      .m_awlen_o    (awlen),
      .m_awsize_o   (awsize),
      .m_awburst_o  (awburst),
      .m_awid_o     (awid),
      .m_wvalid_o   (wvalid),
      .m_wready_i   (wready),
      .m_wdata_o    (wdata),
      .m_wstrb_o    (wstrb),
      .m_wlast_o    (wlast),
      .m_bvalid_i   (bvalid),
      .m_bready_o   (bready),
      .m_bresp_i    (bresp),
      .m_bid_i      (bid),
      .irq_o        (hif.irq),
      .core_clk_i   (tbif.core_clk[NUM_EP-1:0]),
      .core_rst_ni  (tbif.core_rst_n[NUM_EP-1:0]),
      .scan_en_o    (scan_en),
      .scan_clk_o   (scan_clk),
      .scan_in_o    (scan_in),
      .scan_out_i   (scan_out),
      .cc_req_o     (cc_req),
      .cc_pulses_o  (cc_pulses),
      .cc_ack_i     (cc_ack),
      .common_o     (common),
      .wrck_o       (wrck),
      .wrstn_o      (wrstn),
      .select_wir_o (select_wir),
      .shift_wr_o   (shift_wr),
      .capture_wr_o (capture_wr),
      .update_wr_o  (update_wr),
      .transfer_dr_o(transfer_dr),
      .wsi_o        (wsi),
      .wso_i        (wso)
  );

  ctm_axi_mem #(
      .ADDR_W(AxiAddrW),
      .DATA_W(AxiDataW),
      .ID_W  (AxiIdW)
  ) u_mem (
      .clk_i    (tbif.net_clk),
      .rst_ni   (hif.axi_rst_n),
      .check_i  (tbif.assertions_on),
      .mute_i   (!tbif.net_rst_n || hif.net_srst),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  // Ready low while the AXI side is in reset, and high from the fourth edge after its release
  // inside the block, which comes two edges after the pin
  int unsigned axi_edges;

  always @(posedge tbif.net_clk or negedge hif.axi_rst_n) begin
    if (!hif.axi_rst_n) axi_edges <= 0;
    else if (axi_edges < 8) axi_edges <= axi_edges + 1;
  end

  `CTM_ASSERT_ASYNC(AxiReadyLowInReset_A, tbif.net_clk,
                    !tbif.assertions_on || hif.axi_rst_n || (!rready && !bready))
  `CTM_ASSERT(AxiReadyHigh_A, tbif.net_clk, hif.axi_rst_n && tbif.assertions_on,
              axi_edges >= 6 |-> rready && bready)

  // Both identifiers are 0, a write burst has at most 16 beats, and its data never starts ahead
  // of its address. Beats that finish a burst after a network reset or a ring change carry no
  // strobes.
  `CTM_ASSERT(AxiIdZero_A, tbif.net_clk, hif.axi_rst_n && tbif.assertions_on,
              (!arvalid || arid == '0) && (!awvalid || awid == '0))
  `CTM_ASSERT(AwBurstLength_A, tbif.net_clk, hif.axi_rst_n && tbif.assertions_on,
              !awvalid || awlen <= 8'd15)
  `CTM_ASSERT(WAfterAw_A, tbif.net_clk, hif.axi_rst_n && tbif.assertions_on,
              $rose(wvalid) |-> $past(awvalid))
  `CTM_ASSERT(
      WStrobe_A, tbif.net_clk, hif.axi_rst_n && tbif.assertions_on,
      wvalid |-> wstrb == 16'h0000 || wstrb == 16'h000F || wstrb == 16'h00FF || wstrb == 16'h0FFF
          || wstrb == 16'hFFFF)

  ctm_tb_endpoints #(
      .NUM_BRANCHES(NUM_BRANCHES),
      .HOPS        (HOPS),
      .EP_CHAINS   (EP_CHAINS),
      .EP_LENGTH   (EP_LENGTH),
      .WRAPPERS    (WRAPPERS)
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
