// Endpoint core side miter

`define SAME_START(name) assume (u_original.name == u_mutant.name);
`define SAME(name) assert (u_original.name == u_mutant.name);

module ctm_ep_core_miter
  import ctm_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 16,
    parameter int unsigned FILL_W = $clog2(QUEUE_DEPTH) + 1
) (
    input logic              core_clk_i,
    input logic              core_rst_ni,
    input logic              test_mode_i,
    input logic              flush_i,
    input logic              flush_hard_i,
    input logic              queue_up_i,
    input logic              cmd_valid_i,
    input cmd_t              cmd_i,
    input logic [FILL_W-1:0] cmd_fill_i,
    input logic              rsp_ready_i,
    input logic [CHANS-1:0]  scan_out_i,
    input logic              cc_ack_i,
    input logic              wso_i
);

  typedef struct packed {
    logic                                cmd_ready;
    logic                                rsp_valid;
    rsp_t                                rsp;
    logic                                ack_toggle;
    logic                                heartbeat;
    logic                                scan_en;
    logic                                scan_clk;
    logic [CHANS-1:0]                    scan_in;
    logic                                cc_req;
    logic [1:0]                          cc_pulses;
    logic [NUM_COMMON-1:0][COMMON_W-1:0] common;
    logic                                wrck;
    logic                                wrstn;
    logic                                select_wir;
    logic                                shift_wr;
    logic                                capture_wr;
    logic                                update_wr;
    logic                                transfer_dr;
    logic                                wsi;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;
  logic     started_q = 1'b0;

  ctm_ep_core u_original (
      .core_clk_i   (core_clk_i),
      .core_rst_ni  (core_rst_ni),
      .test_mode_i  (test_mode_i),
      .flush_i      (flush_i),
      .flush_hard_i (flush_hard_i),
      .queue_up_i   (queue_up_i),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_i        (cmd_i),
      .cmd_ready_o  (original.cmd_ready),
      .cmd_fill_i   (cmd_fill_i),
      .rsp_valid_o  (original.rsp_valid),
      .rsp_o        (original.rsp),
      .rsp_ready_i  (rsp_ready_i),
      .ack_toggle_o (original.ack_toggle),
      .heartbeat_o  (original.heartbeat),
      .scan_en_o    (original.scan_en),
      .scan_clk_o   (original.scan_clk),
      .scan_in_o    (original.scan_in),
      .scan_out_i   (scan_out_i),
      .cc_req_o     (original.cc_req),
      .cc_pulses_o  (original.cc_pulses),
      .cc_ack_i     (cc_ack_i),
      .common_o     (original.common),
      .wrck_o       (original.wrck),
      .wrstn_o      (original.wrstn),
      .select_wir_o (original.select_wir),
      .shift_wr_o   (original.shift_wr),
      .capture_wr_o (original.capture_wr),
      .update_wr_o  (original.update_wr),
      .transfer_dr_o(original.transfer_dr),
      .wsi_o        (original.wsi),
      .wso_i        (wso_i)
  );

  ctm_ep_core_mutant u_mutant (
      .core_clk_i   (core_clk_i),
      .core_rst_ni  (core_rst_ni),
      .test_mode_i  (test_mode_i),
      .flush_i      (flush_i),
      .flush_hard_i (flush_hard_i),
      .queue_up_i   (queue_up_i),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_i        (cmd_i),
      .cmd_ready_o  (mutant.cmd_ready),
      .cmd_fill_i   (cmd_fill_i),
      .rsp_valid_o  (mutant.rsp_valid),
      .rsp_o        (mutant.rsp),
      .rsp_ready_i  (rsp_ready_i),
      .ack_toggle_o (mutant.ack_toggle),
      .heartbeat_o  (mutant.heartbeat),
      .scan_en_o    (mutant.scan_en),
      .scan_clk_o   (mutant.scan_clk),
      .scan_in_o    (mutant.scan_in),
      .scan_out_i   (scan_out_i),
      .cc_req_o     (mutant.cc_req),
      .cc_pulses_o  (mutant.cc_pulses),
      .cc_ack_i     (cc_ack_i),
      .common_o     (mutant.common),
      .wrck_o       (mutant.wrck),
      .wrstn_o      (mutant.wrstn),
      .select_wir_o (mutant.select_wir),
      .shift_wr_o   (mutant.shift_wr),
      .capture_wr_o (mutant.capture_wr),
      .update_wr_o  (mutant.update_wr),
      .transfer_dr_o(mutant.transfer_dr),
      .wsi_o        (mutant.wsi),
      .wso_i        (wso_i)
  );

  always @(posedge core_clk_i) begin
    started_q <= 1'b1;
  end

  // Start both copies in reset, with the same power-up contents in every flop and latch that no
  // reset clears
  always @* begin
    if (!started_q) begin
      assume (!core_rst_ni);
      `SAME_START(buffer_q)
      `SAME_START(pack_high_q)
      `SAME_START(pack_last_q)
      `SAME_START(pack_low_q)
      `SAME_START(pack_rest_q)
      `SAME_START(pack_wrap_q)
      `SAME_START(partial_high_q)
      `SAME_START(partial_low_q)
      `SAME_START(sign_check_q)
      `SAME_START(sign_expected_q)
      `SAME_START(sign_id_q)
      `SAME_START(sign_misr_q)
      `SAME_START(sign_void_q)
      `SAME_START(u_compare.a_fail_q)
      `SAME_START(u_compare.a_pattern_q)
      `SAME_START(u_compare.b_chan_q)
      `SAME_START(u_compare.b_count_q)
      `SAME_START(u_compare.b_fail_q)
      `SAME_START(u_compare.b_pattern_q)
      `SAME_START(u_shift.issue_expect_q)
      `SAME_START(u_shift.issue_mask_q)
      `SAME_START(u_shift.sample_q)
      `SAME_START(u_shift.sampled_expect_q)
      `SAME_START(u_shift.sampled_mask_q)
      `SAME_START(u_wrap.words_q)
      `SAME_START(unload_cycles_q)
      `SAME_START(verdict_code_q)
      `SAME_START(verdict_id_q)
      `SAME_START(verdict_misr_q)
      `SAME_START(words_q)
      `SAME_START(u_shift.u_scan_gate.enable_latched)
      `SAME_START(u_wrap.u_wrck_gate.enable_latched)
    end
  end

  // Compare every output
  always @* begin
    if (started_q) begin
      assert (original == mutant);
    end
  end

  // The copies differ only in the data flag of the SIGN completion, and only while no completion
  // is being written, because the completion clears the flag as it starts. Asserted as the
  // induction invariant.
  always @* begin
    if (started_q) begin
      `SAME(bits_left_q)
      `SAME(buffer_count_q)
      `SAME(cfg_addr_q)
      `SAME(cfg_value_q)
      `SAME(cfg_write_q)
      `SAME(chunk_final_q)
      `SAME(chunk_left_q)
      `SAME(chunk_state_q)
      `SAME(compact_q)
      `SAME(heartbeat_count_q)
      `SAME(heartbeat_q)
      `SAME(inflight_q)
      `SAME(misr_chains_q)
      `SAME(operands_valid_q)
      `SAME(pack_acc_q)
      `SAME(pack_flush_q)
      `SAME(packed_done_q)
      `SAME(pack_pos_q)
      `SAME(pack_valid_q)
      `SAME(partial_valid_q)
      `SAME(queue_level_q)
      `SAME(queue_up_q)
      `SAME(sign_answer_q)
      `SAME(sign_rsp_active_q)
      `SAME(sign_valid_q)
      `SAME(sized_q)
      `SAME(status_active_q)
      `SAME(status_word_q)
      `SAME(u_cfg.ack_q)
      `SAME(u_cfg.common_q)
      `SAME(u_compare.a_commit_q)
      `SAME(u_compare.a_discard_q)
      `SAME(u_compare.a_sample_q)
      `SAME(u_compare.a_start_q)
      `SAME(u_compare.aborts_q)
      `SAME(u_compare.b_commit_q)
      `SAME(u_compare.b_discard_q)
      `SAME(u_compare.b_sample_q)
      `SAME(u_compare.b_start_q)
      `SAME(u_compare.chain_mask_q)
      `SAME(u_compare.check_q)
      `SAME(u_compare.committed_q)
      `SAME(u_compare.cycle_q)
      `SAME(u_compare.failing_signs_q)
      `SAME(u_compare.first_is_sign_q)
      `SAME(u_compare.pattern_q)
      `SAME(u_compare.pending_q)
      `SAME(u_compare.stalls_q)
      `SAME(u_compare.unchecked_q)
      `SAME(u_compare.void_count_q)
      `SAME(u_flush_hard_sync.meta_q)
      `SAME(u_flush_hard_sync.sync_q)
      `SAME(u_flush_sync.meta_q)
      `SAME(u_flush_sync.sync_q)
      `SAME(u_misr.misr_q)
      `SAME(u_misr.void_q)
      `SAME(u_shift.aborted_q)
      `SAME(u_shift.cc_pulses_q)
      `SAME(u_shift.cc_req_q)
      `SAME(u_shift.chain_valid_q)
      `SAME(u_shift.complete_q)
      `SAME(u_shift.first_hold_q)
      `SAME(u_shift.hold_cycle_q)
      `SAME(u_shift.hold_level_q)
      `SAME(u_shift.hold_seen_q)
      `SAME(u_shift.hold_wait_q)
      `SAME(u_shift.issue_q)
      `SAME(u_shift.lane_q)
      `SAME(u_shift.lanes_q)
      `SAME(u_shift.launch_state_q)
      `SAME(u_shift.length_q)
      `SAME(u_shift.open_q)
      `SAME(u_shift.pattern_divider_q)
      `SAME(u_shift.pulse_en_q)
      `SAME(u_shift.sampled_q)
      `SAME(u_shift.scan_en_q)
      `SAME(u_shift.scan_in_q)
      `SAME(u_shift.shifted_q)
      `SAME(u_shift.since_q)
      `SAME(u_shift.unload_divider_q)
      `SAME(u_shift.unload_left_q)
      `SAME(u_shift.unload_q)
      `SAME(u_wrap.bit_idx_q)
      `SAME(u_wrap.bits_left_q)
      `SAME(u_wrap.chunk_final_q)
      `SAME(u_wrap.chunk_left_q)
      `SAME(u_wrap.chunk_state_q)
      `SAME(u_wrap.control_q)
      `SAME(u_wrap.data_q)
      `SAME(u_wrap.gap_q)
      `SAME(u_wrap.limit_q)
      `SAME(u_wrap.op_control_q)
      `SAME(u_wrap.open_q)
      `SAME(u_wrap.out_acc_q)
      `SAME(u_wrap.packet_end_q)
      `SAME(u_wrap.shifting_q)
      `SAME(u_wrap.state_q)
      `SAME(u_wrap.word_count_q)
      `SAME(u_wrap.word_read_ptr_q)
      `SAME(u_wrap.word_write_ptr_q)
      `SAME(u_wrap.wrck_en_q)
      `SAME(u_wrap.wrstn_q)
      `SAME(u_wrap.wsi_q)
      `SAME(unload_active_q)
      `SAME(unload_chains_q)
      `SAME(unload_mask_q)
      `SAME(up_q)
      `SAME(verdict_check_q)
      `SAME(verdict_fail_q)
      `SAME(verdict_valid_q)
      `SAME(verdict_void_q)
      `SAME(word_count_q)
      `SAME(word_read_ptr_q)
      `SAME(word_write_ptr_q)
      `SAME(buffer_q)
      `SAME(pack_high_q)
      `SAME(pack_last_q)
      `SAME(pack_low_q)
      `SAME(pack_rest_q)
      `SAME(pack_wrap_q)
      `SAME(partial_high_q)
      `SAME(partial_low_q)
      `SAME(sign_check_q)
      `SAME(sign_expected_q)
      `SAME(sign_id_q)
      `SAME(sign_misr_q)
      `SAME(sign_void_q)
      `SAME(u_compare.a_fail_q)
      `SAME(u_compare.a_pattern_q)
      `SAME(u_compare.b_chan_q)
      `SAME(u_compare.b_count_q)
      `SAME(u_compare.b_fail_q)
      `SAME(u_compare.b_pattern_q)
      `SAME(u_shift.issue_expect_q)
      `SAME(u_shift.issue_mask_q)
      `SAME(u_shift.sample_q)
      `SAME(u_shift.sampled_expect_q)
      `SAME(u_shift.sampled_mask_q)
      `SAME(u_wrap.words_q)
      `SAME(unload_cycles_q)
      `SAME(verdict_code_q)
      `SAME(verdict_id_q)
      `SAME(verdict_misr_q)
      `SAME(words_q)
      `SAME(u_shift.u_scan_gate.enable_latched)
      `SAME(u_wrap.u_wrck_gate.enable_latched)
      if (u_original.sign_rsp_data_q != u_mutant.sign_rsp_data_q) begin
        assert (!u_original.sign_rsp_active_q);
      end
    end
  end

endmodule
