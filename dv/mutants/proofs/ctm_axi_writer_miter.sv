// Ring writer miter

`define SAME_START(name) assume (u_original.name == u_mutant.name);
`define SAME(name) assert (u_original.name == u_mutant.name);

module ctm_axi_writer_miter
  import ctm_pkg::*;
(
    input logic                   net_clk_i,
    input logic                   rst_ni,
    input logic                   axi_rst_ni,
    input logic                   in_valid_i,
    input word_t                  in_data_i,
    input logic                   in_last_i,
    input logic  [AXI_ADDR_W-1:0] ring_base_i,
    input logic  [AXI_ADDR_W-1:0] ring_size_i,
    input logic  [AXI_ADDR_W-1:0] ring_rptr_i,
    input logic                   ring_init_i,
    input logic                   m_awready_i,
    input logic                   m_wready_i,
    input logic                   m_bvalid_i,
    input logic  [           1:0] m_bresp_i,
    input logic  [  AXI_ID_W-1:0] m_bid_i
);

  localparam int unsigned STRB_W = AXI_DATA_W / 8;

  typedef struct packed {
    logic                  in_ready;
    logic [AXI_ADDR_W-1:0] ring_wptr;
    logic                  full;
    logic                  awvalid;
    logic [AXI_ADDR_W-1:0] awaddr;
    logic [7:0]            awlen;
    logic [2:0]            awsize;
    logic [1:0]            awburst;
    logic [AXI_ID_W-1:0]   awid;
    logic                  wvalid;
    logic [AXI_DATA_W-1:0] wdata;
    logic [STRB_W-1:0]     wstrb;
    logic                  wlast;
    logic                  bready;
    logic                  packet;
    logic                  error;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;
  logic     started_q = 1'b0;

  ctm_axi_writer u_original (
      .net_clk_i  (net_clk_i),
      .rst_ni     (rst_ni),
      .axi_rst_ni (axi_rst_ni),
      .test_mode_i(1'b0),
      .in_valid_i (in_valid_i),
      .in_data_i  (in_data_i),
      .in_last_i  (in_last_i),
      .in_ready_o (original.in_ready),
      .ring_base_i(ring_base_i),
      .ring_size_i(ring_size_i),
      .ring_rptr_i(ring_rptr_i),
      .ring_init_i(ring_init_i),
      .ring_wptr_o(original.ring_wptr),
      .full_o     (original.full),
      .m_awvalid_o(original.awvalid),
      .m_awready_i(m_awready_i),
      .m_awaddr_o (original.awaddr),
      .m_awlen_o  (original.awlen),
      .m_awsize_o (original.awsize),
      .m_awburst_o(original.awburst),
      .m_awid_o   (original.awid),
      .m_wvalid_o (original.wvalid),
      .m_wready_i (m_wready_i),
      .m_wdata_o  (original.wdata),
      .m_wstrb_o  (original.wstrb),
      .m_wlast_o  (original.wlast),
      .m_bvalid_i (m_bvalid_i),
      .m_bready_o (original.bready),
      .m_bresp_i  (m_bresp_i),
      .m_bid_i    (m_bid_i),
      .packet_o   (original.packet),
      .error_o    (original.error)
  );

  ctm_axi_writer_mutant u_mutant (
      .net_clk_i  (net_clk_i),
      .rst_ni     (rst_ni),
      .axi_rst_ni (axi_rst_ni),
      .test_mode_i(1'b0),
      .in_valid_i (in_valid_i),
      .in_data_i  (in_data_i),
      .in_last_i  (in_last_i),
      .in_ready_o (mutant.in_ready),
      .ring_base_i(ring_base_i),
      .ring_size_i(ring_size_i),
      .ring_rptr_i(ring_rptr_i),
      .ring_init_i(ring_init_i),
      .ring_wptr_o(mutant.ring_wptr),
      .full_o     (mutant.full),
      .m_awvalid_o(mutant.awvalid),
      .m_awready_i(m_awready_i),
      .m_awaddr_o (mutant.awaddr),
      .m_awlen_o  (mutant.awlen),
      .m_awsize_o (mutant.awsize),
      .m_awburst_o(mutant.awburst),
      .m_awid_o   (mutant.awid),
      .m_wvalid_o (mutant.wvalid),
      .m_wready_i (m_wready_i),
      .m_wdata_o  (mutant.wdata),
      .m_wstrb_o  (mutant.wstrb),
      .m_wlast_o  (mutant.wlast),
      .m_bvalid_i (m_bvalid_i),
      .m_bready_o (mutant.bready),
      .m_bresp_i  (m_bresp_i),
      .m_bid_i    (m_bid_i),
      .packet_o   (mutant.packet),
      .error_o    (mutant.error)
  );

  always @(posedge net_clk_i) begin
    started_q <= 1'b1;
  end

  // Start both copies in reset, with the same power-up contents in every flop that no reset clears
  always @* begin
    if (!started_q) begin
      assume (!rst_ni && !axi_rst_ni);
      `SAME_START(pack_q)
      `SAME_START(row_last_word)
      `SAME_START(open_addr_q)
      `SAME_START(open_len_q)
      `SAME_START(open_row_q)
      `SAME_START(open_has_end_q)
      `SAME_START(open_end_q)
      `SAME_START(queue_q)
      `SAME_START(pending_has_end_q)
      `SAME_START(pending_end_q)
      `SAME_START(settle_end_q)
      `SAME_START(wdata_q)
      `SAME_START(wstrb_q)
      `SAME_START(u_buffer.row_data)
    end
  end

  // Compare every output
  always @* begin
    if (started_q) begin
      assert (original == mutant);
    end
  end

  // The copies differ only in the tail-end flag, and only while the network side is not yet up,
  // which holds the flush and keeps the burst closed. Asserted as the induction invariant.
  always @* begin
    if (started_q) begin
      `SAME(pack_q)
      `SAME(pack_count_q)
      `SAME(mid_response_q)
      `SAME(skip_q)
      `SAME(row_write_q)
      `SAME(row_write_addr_q)
      `SAME(row_last_word_q)
      `SAME(size_last_q)
      `SAME(rptr_q)
      `SAME(alloc_ptr_q)
      `SAME(alloc_next_q)
      `SAME(alloc_addr_q)
      `SAME(buffer_write_q)
      `SAME(buffer_count_q)
      `SAME(row_last_word)
      `SAME(u_buffer.row_data)
      `SAME(open_q)
      `SAME(open_addr_q)
      `SAME(open_len_q)
      `SAME(open_row_q)
      `SAME(open_has_end_q)
      `SAME(open_end_q)
      `SAME(idle_q)
      `SAME(queue_q)
      `SAME(queue_write_q)
      `SAME(queue_read_q)
      `SAME(queue_count_q)
      `SAME(wptr_q)
      `SAME(stopped_q)
      `SAME(packet_q)
      `SAME(awvalid_q)
      `SAME(awaddr_q)
      `SAME(awlen_q)
      `SAME(w_active_q)
      `SAME(w_row_q)
      `SAME(w_left_q)
      `SAME(w_sent_q)
      `SAME(void_q)
      `SAME(wvalid_q)
      `SAME(wdata_q)
      `SAME(wstrb_q)
      `SAME(wlast_q)
      `SAME(pending_live_q)
      `SAME(pending_has_end_q)
      `SAME(pending_end_q)
      `SAME(pending_head_q)
      `SAME(pending_tail_q)
      `SAME(outstanding_q)
      `SAME(bvalid_q)
      `SAME(berror_q)
      `SAME(error_q)
      `SAME(settle_publish_q)
      `SAME(settle_fail_q)
      `SAME(settle_error_q)
      `SAME(settle_issue_q)
      `SAME(settle_free_q)
      `SAME(settle_end_q)
      `SAME(u_light_sync.meta_q)
      `SAME(u_light_sync.sync_q)
      `SAME(u_alive.net_alive_pipe_q)
      `SAME(u_alive.axi_alive_pipe_q)
      `SAME(u_alive.u_net_alive_sync.meta_q)
      `SAME(u_alive.u_net_alive_sync.sync_q)
      `SAME(u_alive.u_axi_alive_sync.meta_q)
      `SAME(u_alive.u_axi_alive_sync.sync_q)
      if (u_original.tail_end_q != u_mutant.tail_end_q) begin
        assert (!u_original.net_alive && !u_original.open_q);
      end
    end
  end

endmodule
