// Endpoint

`include "ctm_assert.svh"

module ctm_endpoint
  import ctm_pkg::fwd_t;
  import ctm_pkg::rsp_t;
  import ctm_pkg::ack_t;
  import ctm_pkg::cmd_t;
  import ctm_pkg::ep_group_t;
  import ctm_pkg::ep_shape_t;
  import ctm_pkg::word_t;
  import ctm_pkg::cmd_sign_t;
  import ctm_pkg::NUM_COMMON;
  import ctm_pkg::COMMON_W;
  import ctm_pkg::CMD_W;
  import ctm_pkg::RSP_W;
#(
    parameter int unsigned EP_ID = 0,
    parameter int unsigned CHANS = ctm_pkg::CHANS,
    parameter int unsigned BRANCHES = ctm_pkg::NUM_BRANCHES,
    parameter int unsigned BRANCH_HOPS = ctm_pkg::HOPS
) (
    input logic net_clk_i,
    input logic net_rst_ni,
    input logic test_mode_i,

    input  logic fwd_valid_i,
    input  fwd_t fwd_i,
    output logic fwd_ready_o,

    output logic rsp_valid_o,
    output rsp_t rsp_o,
    input  logic rsp_ready_i,

    output ack_t ack_o,

    input logic core_clk_i,
    input logic core_rst_ni,

    output logic             scan_en_o,
    output logic             scan_clk_o,
    output logic [CHANS-1:0] scan_in_o,
    input  logic [CHANS-1:0] scan_out_i,

    output logic       cc_req_o,
    output logic [1:0] cc_pulses_o,
    input  logic       cc_ack_i,

    output logic [NUM_COMMON-1:0][COMMON_W-1:0] common_o,

    output logic wrck_o,
    output logic wrstn_o,
    output logic select_wir_o,
    output logic shift_wr_o,
    output logic capture_wr_o,
    output logic update_wr_o,
    output logic transfer_dr_o,
    output logic wsi_o,
    input  logic wso_i
);

  // Size the command queue for a fast tile's lead over the slowest tile on its broadcast lane. The
  // lead carried into a pattern, the drift within it and the pointer round trip need about 28 entries.
  localparam int unsigned CMD_DEPTH = 32;
  localparam int unsigned CMD_PTR_W = $clog2(CMD_DEPTH) + 1;
  // The assembly buffer in ctm_ep_rsp holds a whole response, so the response queue only covers
  // the pointer round trip while the core side writes a chunk. Four entries keep up with an
  // unload at one pulse per three core cycles.
  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned RSP_PTR_W = $clog2(RSP_DEPTH) + 1;

  // Core domain
  logic core_rst_n;
  logic core_queue_rst_n;
  logic core_cmd_valid;
  logic [CMD_W-1:0] core_cmd;
  logic core_cmd_ready;
  logic [CMD_PTR_W-1:0] core_cmd_fill;
  logic core_rsp_valid;
  rsp_t core_rsp;
  logic core_rsp_ready;
  logic ack_toggle;
  logic heartbeat;
  logic core_idle;

  // Network domain
  logic core_up;
  logic core_alive_q;
  logic ack_toggle_sync;
  logic heartbeat_sync;
  logic core_idle_sync;
  logic flush;
  logic ep_up;
  ep_group_t group;
  ep_shape_t shape;
  logic [15:0] length;
  logic shift_hdr;
  logic [15:0] shift_groups;
  logic word_valid;
  fwd_t word;
  logic word_ready;
  logic req_valid;
  cmd_t req;
  word_t req_expected;
  logic req_ready;
  logic flush_hard;
  logic slice_valid;
  cmd_t slice_cmd;
  logic slicer_ends_only;
  logic queue_valid;
  cmd_t queue_cmd;
  logic queue_ready;
  logic [CMD_PTR_W-1:0] queue_free;
  logic queue_up;
  logic [CMD_PTR_W-1:0] queue_free_q;
  logic queue_up_q;
  logic [1:0] dropped;
  logic commands_idle;
  logic query_valid;
  logic [7:0] query_tag;
  logic query_wrap;
  logic query_sign;
  cmd_sign_t query_sign_ctl;
  logic query_ready;
  logic clear;
  logic missed;
  logic [15:0] dropped_count;
  logic answer_valid;
  logic [RSP_W-1:0] answer;
  logic answer_ready;

  logic cmd_read_up;
  logic [RSP_PTR_W-1:0] unused_rsp_wr_free;
  logic rsp_write_up;
  logic [RSP_PTR_W-1:0] unused_rsp_rd_fill;
  logic rsp_read_up;

  // Release the core reset
  ctm_reset_sync u_core_reset_sync (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (core_rst_n)
  );

  // The flush holds both queues in reset, so it clears them with the core clock stopped
  assign core_queue_rst_n = core_rst_n && !flush;

  // Send the reset state across from a flop of its own, because the released reset fans out to
  // every core-side flop and is too slow to meet the crossing's maximum delay
  always_ff @(posedge core_clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_alive_q <= 1'b0;
    end else begin
      core_alive_q <= 1'b1;
    end
  end

  // Bring core state into the network domain
  ctm_sync u_core_up_sync (
      .clk_i (net_clk_i),
      .rst_ni(net_rst_ni),
      .d_i   (core_alive_q),
      .q_o   (core_up)
  );

  ctm_sync u_ack_sync (
      .clk_i (net_clk_i),
      .rst_ni(net_rst_ni),
      .d_i   (ack_toggle),
      .q_o   (ack_toggle_sync)
  );

  ctm_sync u_heartbeat_sync (
      .clk_i (net_clk_i),
      .rst_ni(net_rst_ni),
      .d_i   (heartbeat),
      .q_o   (heartbeat_sync)
  );

  ctm_sync u_idle_sync (
      .clk_i (net_clk_i),
      .rst_ni(net_rst_ni),
      .d_i   (core_idle),
      .q_o   (core_idle_sync)
  );

  // Network side
  ctm_ep_net #(
      .EP_ID      (EP_ID),
      .BRANCHES   (BRANCHES),
      .BRANCH_HOPS(BRANCH_HOPS)
  ) u_net (
      .clk_i           (net_clk_i),
      .rst_ni          (net_rst_ni),
      .fwd_valid_i     (fwd_valid_i),
      .fwd_i           (fwd_i),
      .fwd_ready_o     (fwd_ready_o),
      .ack_o           (ack_o),
      .core_up_i       (core_up),
      .heartbeat_i     (heartbeat_sync),
      .ack_toggle_i    (ack_toggle_sync),
      .queue_up_i      (queue_up_q),
      .flush_o         (flush),
      .flush_hard_o    (flush_hard),
      .ep_up_o         (ep_up),
      .group_o         (group),
      .shape_o         (shape),
      .length_o        (length),
      .shift_hdr_o     (shift_hdr),
      .shift_groups_o  (shift_groups),
      .word_valid_o    (word_valid),
      .word_o          (word),
      .word_ready_i    (word_ready),
      .req_valid_o     (req_valid),
      .req_o           (req),
      .req_expected_o  (req_expected),
      .req_ready_i     (req_ready),
      .dropped_i       (dropped),
      .query_valid_o   (query_valid),
      .query_tag_o     (query_tag),
      .query_wrap_o    (query_wrap),
      .query_sign_o    (query_sign),
      .query_sign_ctl_o(query_sign_ctl),
      .query_ready_i   (query_ready),
      .clear_o         (clear),
      .missed_o        (missed),
      .dropped_count_o (dropped_count)
  );

  ctm_ep_slicer #(
      .MAX_CHAINS(CHANS),
      .FREE_W    (CMD_PTR_W)
  ) u_slicer (
      .clk_i         (net_clk_i),
      .rst_ni        (net_rst_ni),
      .ep_up_i       (ep_up),
      .group_i       (group),
      .shape_i       (shape),
      .length_i      (length),
      .shift_hdr_i   (shift_hdr),
      .shift_groups_i(shift_groups),
      .word_valid_i  (word_valid),
      .word_i        (word),
      .word_ready_o  (word_ready),
      .req_valid_i   (req_valid),
      .req_i         (req),
      .req_expected_i(req_expected),
      .req_ready_o   (req_ready),
      .queue_free_i  (queue_free_q),
      .queue_up_i    (queue_up_q),
      .queue_ready_i (queue_ready),
      .queue_valid_o (slice_valid),
      .queue_cmd_o   (slice_cmd),
      .dropped_o     (dropped),
      .idle_o        (commands_idle),
      .ends_only_o   (slicer_ends_only)
  );

  ctm_ep_commit #(
      .QUEUE_DEPTH(CMD_DEPTH),
      .FREE_W     (CMD_PTR_W)
  ) u_commit (
      .clk_i        (net_clk_i),
      .rst_ni       (net_rst_ni),
      .ep_up_i      (ep_up),
      .core_idle_i  (core_idle_sync),
      .ends_only_i  (slicer_ends_only),
      .queue_free_i (queue_free_q),
      .queue_up_i   (queue_up_q),
      .slice_valid_i(slice_valid),
      .slice_cmd_i  (slice_cmd),
      .queue_valid_o(queue_valid),
      .queue_cmd_o  (queue_cmd)
  );

  ctm_ep_rsp #(
      .EP_ID(EP_ID)
  ) u_rsp (
      .clk_i           (net_clk_i),
      .rst_ni          (net_rst_ni),
      .ep_up_i         (ep_up),
      .commands_idle_i (commands_idle),
      .query_valid_i   (query_valid),
      .query_tag_i     (query_tag),
      .query_wrap_i    (query_wrap),
      .query_sign_i    (query_sign),
      .query_sign_ctl_i(query_sign_ctl),
      .query_ready_o   (query_ready),
      .clear_i         (clear),
      .missed_i        (missed),
      .dropped_i       (dropped_count),
      .core_valid_i    (answer_valid),
      .core_i          (rsp_t'(answer)),
      .core_ready_o    (answer_ready),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_o           (rsp_o),
      .rsp_ready_i     (rsp_ready_i)
  );

  // Command queue
  ctm_async_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .test_mode_i(test_mode_i),
      .wr_clk_i  (net_clk_i),
      .wr_rst_ni (net_rst_ni),
      .wr_valid_i(queue_valid),
      .wr_data_i (queue_cmd),
      .wr_ready_o(queue_ready),
      .wr_free_o (queue_free),
      .wr_up_o   (queue_up),
      .rd_clk_i  (core_clk_i),
      .rd_rst_ni (core_queue_rst_n),
      .rd_valid_o(core_cmd_valid),
      .rd_data_o (core_cmd),
      .rd_ready_i(core_cmd_ready),
      .rd_fill_o (core_cmd_fill),
      .rd_up_o   (cmd_read_up)
  );

  // Take the queues' up flags and the command queue's free count through flops of their own,
  // because a core reset changes them at any time. The free count leaves out the entry pushed at
  // this edge, so it can lag a pop by one cycle but never shows more room than the queue has.
  always_ff @(posedge net_clk_i or negedge net_rst_ni) begin
    if (!net_rst_ni) begin
      queue_up_q   <= 1'b0;
      queue_free_q <= '0;
    end else begin
      queue_up_q   <= queue_up && rsp_read_up;
      queue_free_q <= queue_free - CMD_PTR_W'(queue_valid && queue_ready);
    end
  end

  // Response queue
  ctm_async_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .test_mode_i(test_mode_i),
      .wr_clk_i  (core_clk_i),
      .wr_rst_ni (core_queue_rst_n),
      .wr_valid_i(core_rsp_valid),
      .wr_data_i (core_rsp),
      .wr_ready_o(core_rsp_ready),
      .wr_free_o (unused_rsp_wr_free),
      .wr_up_o   (rsp_write_up),
      .rd_clk_i  (net_clk_i),
      .rd_rst_ni (net_rst_ni),
      .rd_valid_o(answer_valid),
      .rd_data_o (answer),
      .rd_ready_i(answer_ready),
      .rd_fill_o (unused_rsp_rd_fill),
      .rd_up_o   (rsp_read_up)
  );

  // Core side
  ctm_ep_core #(
      .CHANS      (CHANS),
      .QUEUE_DEPTH(CMD_DEPTH)
  ) u_core (
      .core_clk_i   (core_clk_i),
      .core_rst_ni  (core_rst_n),
      .test_mode_i  (test_mode_i),
      .flush_i      (flush),
      .flush_hard_i (flush_hard),
      .queue_up_i   (cmd_read_up && rsp_write_up),
      .cmd_valid_i  (core_cmd_valid),
      .cmd_i        (cmd_t'(core_cmd)),
      .cmd_ready_o  (core_cmd_ready),
      .cmd_fill_i   (core_cmd_fill),
      .rsp_valid_o  (core_rsp_valid),
      .rsp_o        (core_rsp),
      .rsp_ready_i  (core_rsp_ready),
      .ack_toggle_o (ack_toggle),
      .heartbeat_o  (heartbeat),
      .idle_o       (core_idle),
      .scan_en_o    (scan_en_o),
      .scan_clk_o   (scan_clk_o),
      .scan_in_o    (scan_in_o),
      .scan_out_i   (scan_out_i),
      .cc_req_o     (cc_req_o),
      .cc_pulses_o  (cc_pulses_o),
      .cc_ack_i     (cc_ack_i),
      .common_o     (common_o),
      .wrck_o       (wrck_o),
      .wrstn_o      (wrstn_o),
      .select_wir_o (select_wir_o),
      .shift_wr_o   (shift_wr_o),
      .capture_wr_o (capture_wr_o),
      .update_wr_o  (update_wr_o),
      .transfer_dr_o(transfer_dr_o),
      .wsi_o        (wsi_o),
      .wso_i        (wso_i)
  );

  // Checks
  `CTM_ASSERT(no_push_while_down, net_clk_i, net_rst_ni, queue_valid |-> queue_up_q)
  `CTM_ASSERT(push_has_credit, net_clk_i, net_rst_ni, queue_valid && queue_up |-> queue_ready)
  `CTM_ASSERT(free_never_ahead, net_clk_i, net_rst_ni, queue_up |-> queue_free_q <= queue_free)
  `CTM_ASSERT(down_follows_queue, net_clk_i, net_rst_ni, !queue_up_q |-> !ep_up)
  `CTM_ASSERT(up_needs_no_flush, net_clk_i, net_rst_ni, ep_up |-> !flush)
  `CTM_ASSERT(ack_missed_only_done, net_clk_i, net_rst_ni, ack_o.first_valid |-> ack_o.done)

endmodule
