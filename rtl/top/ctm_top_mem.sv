// Memory-fed top level

`include "ctm_assert.svh"

module ctm_top_mem
  import ctm_pkg::word_t, ctm_pkg::AXI_ADDR_W, ctm_pkg::AXI_DATA_W, ctm_pkg::AXI_ID_W;
  import ctm_pkg::CHANS, ctm_pkg::NUM_COMMON, ctm_pkg::COMMON_W;
#(
    parameter int unsigned NUM_BRANCHES = ctm_pkg::NUM_BRANCHES,
    parameter int unsigned HOPS = ctm_pkg::HOPS,
    localparam int unsigned PADDR_W = 12,
    localparam int unsigned NUM_EP = NUM_BRANCHES * HOPS
) (
    input logic test_mode_i,

    // Network clock
    input logic net_clk_i,
    input logic net_rst_ni,
    input logic axi_rst_ni,

    // APB4 subordinate
    input  logic                s_psel_i,
    input  logic                s_penable_i,
    input  logic                s_pwrite_i,
    input  logic  [PADDR_W-1:0] s_paddr_i,
    input  word_t               s_pwdata_i,
    input  logic  [        3:0] s_pstrb_i,
    input  logic  [        2:0] s_pprot_i,
    output logic                s_pready_o,
    output word_t               s_prdata_o,
    output logic                s_pslverr_o,

    // AXI4 read
    output logic                  m_arvalid_o,
    input  logic                  m_arready_i,
    output logic [AXI_ADDR_W-1:0] m_araddr_o,
    output logic [           7:0] m_arlen_o,
    output logic [           2:0] m_arsize_o,
    output logic [           1:0] m_arburst_o,
    output logic [  AXI_ID_W-1:0] m_arid_o,
    input  logic                  m_rvalid_i,
    output logic                  m_rready_o,
    input  logic [AXI_DATA_W-1:0] m_rdata_i,
    input  logic [           1:0] m_rresp_i,
    input  logic                  m_rlast_i,
    input  logic [  AXI_ID_W-1:0] m_rid_i,

    // AXI4 write
    output logic                    m_awvalid_o,
    input  logic                    m_awready_i,
    output logic [  AXI_ADDR_W-1:0] m_awaddr_o,
    output logic [             7:0] m_awlen_o,
    output logic [             2:0] m_awsize_o,
    output logic [             1:0] m_awburst_o,
    output logic [    AXI_ID_W-1:0] m_awid_o,
    output logic                    m_wvalid_o,
    input  logic                    m_wready_i,
    output logic [  AXI_DATA_W-1:0] m_wdata_o,
    output logic [AXI_DATA_W/8-1:0] m_wstrb_o,
    output logic                    m_wlast_o,
    input  logic                    m_bvalid_i,
    output logic                    m_bready_o,
    input  logic [             1:0] m_bresp_i,
    input  logic [    AXI_ID_W-1:0] m_bid_i,

    output logic irq_o,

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

  logic  net_srst;
  logic  reg_rst_n;
  logic  soft_rst_n;
  logic  net_rst_n;
  logic  axi_rst_n;
  word_t status;

  // Reader to core
  logic  in_valid;
  word_t in_data;
  logic  in_ready;
  logic  in_cut;

  // Core to writer
  logic  out_valid;
  word_t out_data;
  logic  out_last;
  logic  out_ready;

  // Synchronize the resets, the registers on the pin alone so that a soft reset leaves them
  ctm_reset_sync u_reg_reset_sync (
      .clk_i      (net_clk_i),
      .rst_ni     (net_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (reg_rst_n)
  );

  // Hold the soft reset off in scan test so that the network reset stays under pin control
  ctm_reset_sync u_soft_reset_sync (
      .clk_i      (net_clk_i),
      .rst_ni     (!(net_srst && !test_mode_i)),
      .test_mode_i(test_mode_i),
      .rst_no     (soft_rst_n)
  );

  // Gate the network reset with the register reset, so that it asserts with the pin even while
  // the soft reset synchronizer still holds its power-up state
  assign net_rst_n = reg_rst_n && soft_rst_n;

  ctm_reset_sync u_axi_reset_sync (
      .clk_i      (net_clk_i),
      .rst_ni     (axi_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (axi_rst_n)
  );

  ctm_host #(
      .PADDR_W(PADDR_W)
  ) u_host (
      .test_mode_i (test_mode_i),
      .net_clk_i   (net_clk_i),
      .reg_rst_ni  (reg_rst_n),
      .net_rst_ni  (net_rst_n),
      .axi_rst_ni  (axi_rst_n),
      .s_psel_i    (s_psel_i),
      .s_penable_i (s_penable_i),
      .s_pwrite_i  (s_pwrite_i),
      .s_paddr_i   (s_paddr_i),
      .s_pwdata_i  (s_pwdata_i),
      .s_pstrb_i   (s_pstrb_i),
      .s_pprot_i   (s_pprot_i),
      .s_pready_o  (s_pready_o),
      .s_prdata_o  (s_prdata_o),
      .s_pslverr_o (s_pslverr_o),
      .m_arvalid_o (m_arvalid_o),
      .m_arready_i (m_arready_i),
      .m_araddr_o  (m_araddr_o),
      .m_arlen_o   (m_arlen_o),
      .m_arsize_o  (m_arsize_o),
      .m_arburst_o (m_arburst_o),
      .m_arid_o    (m_arid_o),
      .m_rvalid_i  (m_rvalid_i),
      .m_rready_o  (m_rready_o),
      .m_rdata_i   (m_rdata_i),
      .m_rresp_i   (m_rresp_i),
      .m_rlast_i   (m_rlast_i),
      .m_rid_i     (m_rid_i),
      .m_awvalid_o (m_awvalid_o),
      .m_awready_i (m_awready_i),
      .m_awaddr_o  (m_awaddr_o),
      .m_awlen_o   (m_awlen_o),
      .m_awsize_o  (m_awsize_o),
      .m_awburst_o (m_awburst_o),
      .m_awid_o    (m_awid_o),
      .m_wvalid_o  (m_wvalid_o),
      .m_wready_i  (m_wready_i),
      .m_wdata_o   (m_wdata_o),
      .m_wstrb_o   (m_wstrb_o),
      .m_wlast_o   (m_wlast_o),
      .m_bvalid_i  (m_bvalid_i),
      .m_bready_o  (m_bready_o),
      .m_bresp_i   (m_bresp_i),
      .m_bid_i     (m_bid_i),
      .core_valid_o(in_valid),
      .core_data_o (in_data),
      .core_ready_i(in_ready),
      .core_cut_o  (in_cut),
      .rsp_valid_i (out_valid),
      .rsp_data_i  (out_data),
      .rsp_last_i  (out_last),
      .rsp_ready_o (out_ready),
      .net_srst_o  (net_srst),
      .status_i    (status),
      .irq_o       (irq_o)
  );

  // The writer holds the egress back instead of dropping, and there is no tester port to overflow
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
      .lost_responses_i('0),
      .overflow_i      ('0),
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

  // Checks
`ifndef SYNTHESIS
  logic push_act;

  // Note a DESC_PUSH in the cycle in which it acts
  assign push_act = s_psel_i && s_penable_i && !s_pready_o && s_pwrite_i &&
      (s_paddr_i == ctm_pkg::ADDR_DESC_PUSH);
`endif

  // Complete no APB transfer while the registers are in reset, and drive no AXI valid or ready
  // while the AXI side is
  `CTM_ASSERT_ASYNC(apb_idle_in_reset, net_clk_i, !reg_rst_n |-> !s_pready_o)
  `CTM_ASSERT_ASYNC(
      axi_idle_in_reset, net_clk_i,
      !axi_rst_n |-> !m_arvalid_o && !m_awvalid_o && !m_wvalid_o && !m_rready_o && !m_bready_o)

  // Refuse a push while the network is in reset and in the first cycle after it
  `CTM_ASSERT(push_refused_in_network_reset, net_clk_i, reg_rst_n,
              push_act && (!net_rst_n || !$past(net_rst_n)) |=> s_pready_o && s_pslverr_o)

endmodule
