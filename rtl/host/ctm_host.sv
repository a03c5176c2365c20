// Memory-fed host

`include "ctm_assert.svh"

module ctm_host
  import ctm_pkg::*;
#(
    parameter int unsigned PADDR_W = 12
) (
    input logic net_clk_i,
    input logic reg_rst_ni,
    input logic net_rst_ni,
    input logic axi_rst_ni,
    input logic test_mode_i,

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

    // Packet words to the core
    output logic  core_valid_o,
    output word_t core_data_o,
    input  logic  core_ready_i,
    output logic  core_cut_o,

    // Response words from the core
    input  logic  rsp_valid_i,
    input  word_t rsp_data_i,
    input  logic  rsp_last_i,
    output logic  rsp_ready_o,

    // Network control and summary
    output logic  net_srst_o,
    input  word_t status_i,

    output logic irq_o
);

  logic enable;
  logic enable_seen_q;
  logic enable_cut;
  logic drop_q;
  logic pass;

  // Descriptors
  logic desc_valid;
  host_desc_t desc;
  logic desc_ready;
  logic reader_busy;
  logic reader_done;
  logic reader_error;

  // Reader output
  logic read_valid;
  word_t read_data;
  logic read_ready;
  logic read_cut;

  // Ring
  logic [AXI_ADDR_W-1:0] ring_base;
  logic [AXI_ADDR_W-1:0] ring_size;
  logic [AXI_ADDR_W-1:0] ring_rptr;
  logic ring_init;
  logic [AXI_ADDR_W-1:0] ring_wptr;
  logic ring_full;
  logic write_packet;
  logic write_error;
  logic unused_prot;

  ctm_apb_regs #(
      .PADDR_W(PADDR_W)
  ) u_apb_regs (
      .clk_i         (net_clk_i),
      .rst_ni        (reg_rst_ni),
      .net_rst_ni    (net_rst_ni),
      .psel_i        (s_psel_i),
      .penable_i     (s_penable_i),
      .pwrite_i      (s_pwrite_i),
      .paddr_i       (s_paddr_i),
      .pwdata_i      (s_pwdata_i),
      .pstrb_i       (s_pstrb_i),
      .pready_o      (s_pready_o),
      .prdata_o      (s_prdata_o),
      .pslverr_o     (s_pslverr_o),
      .enable_o      (enable),
      .net_srst_o    (net_srst_o),
      .status_i      (status_i),
      .desc_valid_o  (desc_valid),
      .desc_o        (desc),
      .desc_ready_i  (desc_ready),
      .reader_busy_i (reader_busy),
      .reader_done_i (reader_done),
      .reader_error_i(reader_error),
      .ring_base_o   (ring_base),
      .ring_size_o   (ring_size),
      .ring_rptr_o   (ring_rptr),
      .ring_init_o   (ring_init),
      .ring_wptr_i   (ring_wptr),
      .ring_full_i   (ring_full),
      .write_packet_i(write_packet),
      .write_error_i (write_error),
      .irq_o         (irq_o)
  );

  ctm_axi_reader u_axi_reader (
      .net_clk_i   (net_clk_i),
      .rst_ni      (net_rst_ni),
      .axi_rst_ni  (axi_rst_ni),
      .desc_valid_i(desc_valid),
      .desc_i      (desc),
      .desc_ready_o(desc_ready),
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
      .out_valid_o (read_valid),
      .out_data_o  (read_data),
      .out_ready_i (read_ready),
      .out_cut_o   (read_cut),
      .done_o      (reader_done),
      .error_o     (reader_error),
      .busy_o      (reader_busy)
  );

  ctm_axi_writer u_axi_writer (
      .test_mode_i(test_mode_i),
      .net_clk_i  (net_clk_i),
      .rst_ni     (net_rst_ni),
      .axi_rst_ni (axi_rst_ni),
      .in_valid_i (rsp_valid_i),
      .in_data_i  (rsp_data_i),
      .in_last_i  (rsp_last_i),
      .in_ready_o (rsp_ready_o),
      .ring_base_i(ring_base),
      .ring_size_i(ring_size),
      .ring_rptr_i(ring_rptr),
      .ring_init_i(ring_init),
      .ring_wptr_o(ring_wptr),
      .full_o     (ring_full),
      .m_awvalid_o(m_awvalid_o),
      .m_awready_i(m_awready_i),
      .m_awaddr_o (m_awaddr_o),
      .m_awlen_o  (m_awlen_o),
      .m_awsize_o (m_awsize_o),
      .m_awburst_o(m_awburst_o),
      .m_awid_o   (m_awid_o),
      .m_wvalid_o (m_wvalid_o),
      .m_wready_i (m_wready_i),
      .m_wdata_o  (m_wdata_o),
      .m_wstrb_o  (m_wstrb_o),
      .m_wlast_o  (m_wlast_o),
      .m_bvalid_i (m_bvalid_i),
      .m_bready_o (m_bready_o),
      .m_bresp_i  (m_bresp_i),
      .m_bid_i    (m_bid_i),
      .packet_o   (write_packet),
      .error_o    (write_error)
  );

  // Cut the link when the network is disabled, as the tester port does
  always_ff @(posedge net_clk_i or negedge net_rst_ni) begin
    if (!net_rst_ni) begin
      enable_seen_q <= 1'b0;
    end else begin
      enable_seen_q <= enable;
    end
  end

  assign enable_cut = enable_seen_q && !enable;
  assign core_cut_o = read_cut || enable_cut;

  // Drop the rest of a descriptor once ENABLE has been cleared in it. Setting ENABLE again before
  // the reader is idle must not resume it, because the framer would then take its tail after the
  // cut and could find a SYNC sequence there.
  always_ff @(posedge net_clk_i or negedge net_rst_ni) begin
    if (!net_rst_ni) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= reader_busy && (drop_q || enable_cut);
    end
  end

  // Drop the reader's words while the network is disabled or the descriptor is cut
  assign pass = enable && !drop_q;
  assign core_valid_o = read_valid && pass;
  assign core_data_o = read_data;
  assign read_ready = core_ready_i || !pass;

  // Ignore the protection type
  assign unused_prot = ^s_pprot_i;

  // Checks
  `CTM_ASSERT(no_word_with_cut, net_clk_i, net_rst_ni, core_cut_o |-> !core_valid_o)
  `CTM_ASSERT(no_word_while_disabled, net_clk_i, net_rst_ni, !enable |-> !core_valid_o)

  // A descriptor cut by ENABLE stays cut until the reader is idle, and the next one starts clean
  `CTM_ASSERT(enable_cut_held, net_clk_i, net_rst_ni,
              (enable_cut || drop_q) && reader_busy |=> drop_q)
  `CTM_ASSERT(no_word_of_cut_descriptor, net_clk_i, net_rst_ni, drop_q |-> !core_valid_o)
  `CTM_ASSERT(next_descriptor_not_cut, net_clk_i, net_rst_ni,
              desc_valid && desc_ready |-> !drop_q && !enable_cut)
  `CTM_ASSERT(ring_not_full_in_net_reset, net_clk_i, reg_rst_ni, !net_rst_ni |-> !ring_full)
  `CTM_ASSERT(core_word_held, net_clk_i, net_rst_ni,
              core_valid_o && !core_ready_i |=> core_cut_o || core_valid_o)
  `CTM_ASSERT(core_data_held, net_clk_i, net_rst_ni,
              core_valid_o && !core_ready_i |=> !core_valid_o || $stable(core_data_o))

endmodule
