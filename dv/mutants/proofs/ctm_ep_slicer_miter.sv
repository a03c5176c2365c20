// Endpoint slicer miter

`define SAME_START(name) assume (u_original.name == u_mutant.name);
`define SAME(name) assert (u_original.name == u_mutant.name);

module ctm_ep_slicer_miter
  import ctm_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        ep_up_i,
    input ep_group_t   group_i,
    input ep_shape_t   shape_i,
    input logic [15:0] length_i,
    input logic        shift_hdr_i,
    input logic [15:0] shift_groups_i,
    input logic        word_valid_i,
    input fwd_t        word_i,
    input logic        req_valid_i,
    input cmd_t        req_i,
    input word_t       req_expected_i,
    input logic [ 4:0] queue_free_i,
    input logic        queue_up_i,
    input logic        queue_ready_i
);

  logic       original_word_ready;
  logic       original_req_ready;
  logic       original_queue_valid;
  cmd_t       original_queue_cmd;
  logic [1:0] original_dropped;
  logic       original_idle;
  logic       mutant_word_ready;
  logic       mutant_req_ready;
  logic       mutant_queue_valid;
  cmd_t       mutant_queue_cmd;
  logic [1:0] mutant_dropped;
  logic       mutant_idle;
  logic       started_q = 1'b0;

  ctm_ep_slicer u_original (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ep_up_i       (ep_up_i),
      .group_i       (group_i),
      .shape_i       (shape_i),
      .length_i      (length_i),
      .shift_hdr_i   (shift_hdr_i),
      .shift_groups_i(shift_groups_i),
      .word_valid_i  (word_valid_i),
      .word_i        (word_i),
      .word_ready_o  (original_word_ready),
      .req_valid_i   (req_valid_i),
      .req_i         (req_i),
      .req_expected_i(req_expected_i),
      .req_ready_o   (original_req_ready),
      .queue_free_i  (queue_free_i),
      .queue_up_i    (queue_up_i),
      .queue_ready_i (queue_ready_i),
      .queue_valid_o (original_queue_valid),
      .queue_cmd_o   (original_queue_cmd),
      .dropped_o     (original_dropped),
      .idle_o        (original_idle)
  );

  ctm_ep_slicer_mutant u_mutant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ep_up_i       (ep_up_i),
      .group_i       (group_i),
      .shape_i       (shape_i),
      .length_i      (length_i),
      .shift_hdr_i   (shift_hdr_i),
      .shift_groups_i(shift_groups_i),
      .word_valid_i  (word_valid_i),
      .word_i        (word_i),
      .word_ready_o  (mutant_word_ready),
      .req_valid_i   (req_valid_i),
      .req_i         (req_i),
      .req_expected_i(req_expected_i),
      .req_ready_o   (mutant_req_ready),
      .queue_free_i  (queue_free_i),
      .queue_up_i    (queue_up_i),
      .queue_ready_i (queue_ready_i),
      .queue_valid_o (mutant_queue_valid),
      .queue_cmd_o   (mutant_queue_cmd),
      .dropped_o     (mutant_dropped),
      .idle_o        (mutant_idle)
  );

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Start both copies in reset, with the same power-up contents in every flop that no reset clears
  always @* begin
    if (!started_q) begin
      assume (!rst_ni);
      `SAME_START(acc_q)
      `SAME_START(pack_q)
      `SAME_START(p1_drop_q)
      `SAME_START(p1_push_q)
      `SAME_START(p1_pack_q)
      `SAME_START(p1_lane_q)
      `SAME_START(p1_cmd_q)
      `SAME_START(p1_data_q)
      `SAME_START(p1_fine_q)
      `SAME_START(p1_chains_q)
      `SAME_START(p1_mode_q)
      `SAME_START(p2_drop_q)
      `SAME_START(p2_push_q)
      `SAME_START(p2_pack_q)
      `SAME_START(p2_lane_q)
      `SAME_START(p2_cmd_q)
      `SAME_START(p2_data_q)
      `SAME_START(p2_chains_q)
      `SAME_START(p2_mode_q)
      `SAME_START(p3_drop_q)
      `SAME_START(p3_push_q)
      `SAME_START(p3_pack_q)
      `SAME_START(p3_lane_q)
      `SAME_START(p3_cmd_q)
      `SAME_START(p3_data_q)
      `SAME_START(p3_chains_q)
      `SAME_START(p4_drop_q)
      `SAME_START(p4_cmd_q)
      `SAME_START(p4_arg_q)
      `SAME_START(pair_drop_q)
      `SAME_START(pair_expected_q)
    end
  end

  // Request only what the network side sends, which is never a shift, start, end, packed or
  // expected-signature entry
  always @* begin
    if (req_valid_i) begin
      assume (req_i.cmd inside {CMD_LAUNCH, CMD_CFG, CMD_STATUS, CMD_UNLOAD, CMD_WRAP, CMD_WDATA,
                                CMD_ABORT, CMD_SIGN});
    end
  end

  // Compare every output, and the command whenever it is pushed
  always @* begin
    if (started_q) begin
      assert (original_word_ready == mutant_word_ready);
      assert (original_req_ready == mutant_req_ready);
      assert (original_queue_valid == mutant_queue_valid);
      assert (original_dropped == mutant_dropped);
      assert (original_idle == mutant_idle);
      if (original_queue_valid) begin
        assert (original_queue_cmd == mutant_queue_cmd);
      end
    end
  end

  // The copies differ only in the flops that carry the mutated reset value, and only while no
  // shift can read them. Asserted as the induction invariant of the k-induction proofs.
  always @* begin
    if (started_q) begin
      `SAME(desc_left_q)
      `SAME(desc_second_q)
      `SAME(own_hit_q)
      `SAME(own_found_q)
      `SAME(frame_sum_q)
      `SAME(frame_last_q)
      `SAME(own_first_q)
      `SAME(own_last_q)
      `SAME(own_words_q)
      `SAME(own_taken_q)
      `SAME(slot_q)
      `SAME(start_held_q)
      `SAME(start_id_q)
      `SAME(active_q)
      `SAME(cycles_left_q)
      `SAME(mode_q)
      `SAME(fill_q)
      `SAME(read_pos_q)
      `SAME(write_lane_q)
      `SAME(lanes_q)
      `SAME(pack_bits_q)
      `SAME(lane_q)
      `SAME(acc_q)
      `SAME(pack_q)
      `SAME(p1_valid_q)
      `SAME(p2_valid_q)
      `SAME(p3_valid_q)
      `SAME(p4_valid_q)
      `SAME(p1_drop_q)
      `SAME(p2_drop_q)
      `SAME(p3_drop_q)
      `SAME(p4_drop_q)
      `SAME(p1_push_q)
      `SAME(p2_push_q)
      `SAME(p3_push_q)
      `SAME(p1_pack_q)
      `SAME(p2_pack_q)
      `SAME(p3_pack_q)
      `SAME(p1_lane_q)
      `SAME(p2_lane_q)
      `SAME(p3_lane_q)
      `SAME(p1_cmd_q)
      `SAME(p2_cmd_q)
      `SAME(p3_cmd_q)
      `SAME(p1_data_q)
      `SAME(p1_fine_q)
      `SAME(p1_mode_q)
      `SAME(p2_mode_q)
      `SAME(pair_q)
      `SAME(pair_drop_q)
      `SAME(pair_expected_q)
      `SAME(sign_pushed_q)
      `SAME(p2_data_q)

      // Keep the window inside the accumulator, where an unreachable read position would read
      // past its end and give each copy its own undefined bits
      assert (u_original.read_pos_q < u_original.ACC_BITS);

`ifdef BITS_DIFFER
      `SAME(chains_q)
      `SAME(p1_chains_q)
      `SAME(p2_chains_q)
      `SAME(p3_chains_q)
      `SAME(p3_data_q)
      `SAME(p4_cmd_q)
      `SAME(p4_arg_q)
      if (u_original.bits_q != u_mutant.bits_q) begin
        assert (!u_original.active_q);
      end
`endif
`ifdef CHAINS_DIFFER
      `SAME(bits_q)
      if (u_original.chains_q != u_mutant.chains_q) begin
        assert (!u_original.active_q);
      end
      if (u_original.p1_chains_q != u_mutant.p1_chains_q) begin
        assert (!(u_original.p1_valid_q &&
                  (u_original.p1_cmd_q == CMD_SHIFT || u_original.p1_pack_q)));
      end
      if (u_original.p2_chains_q != u_mutant.p2_chains_q) begin
        assert (!(u_original.p2_valid_q &&
                  (u_original.p2_cmd_q == CMD_SHIFT || u_original.p2_pack_q)));
      end
      if (u_original.p3_chains_q != u_mutant.p3_chains_q) begin
        assert (!(u_original.p3_valid_q && u_original.p3_pack_q));
      end
      if (u_original.p3_data_q != u_mutant.p3_data_q) begin
        assert (!u_original.p3_valid_q);
      end
      if ((u_original.p4_cmd_q != u_mutant.p4_cmd_q) ||
          (u_original.p4_arg_q != u_mutant.p4_arg_q)) begin
        assert (!u_original.p4_valid_q);
      end
`endif
    end
  end

endmodule
