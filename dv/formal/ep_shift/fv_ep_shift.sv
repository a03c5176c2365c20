// Shift control properties

`include "fv_check.svh"

module fv_ep_shift
  import ctm_pkg::*;
#(
    parameter  int unsigned CHANS       = 2,
    parameter  int unsigned QUEUE_DEPTH = 4,
    parameter  int unsigned LENGTH_MAX  = 6,
    parameter  int unsigned DIVIDER_MAX = 2,
    parameter  int unsigned UNLOAD_MAX  = 3,
    localparam int unsigned LEVEL_W     = $clog2(QUEUE_DEPTH) + 2,
    localparam int unsigned PTR_W       = $clog2(QUEUE_DEPTH),
    localparam int unsigned LANE_W      = 16
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             push_i,
    input cmd_t             push_cmd_i,
    input logic             hold_i,
    input logic             unload_room_i,
    input logic             cc_ack_i,
    input logic [CHANS-1:0] scan_out_i
);

  localparam logic [LEVEL_W-1:0] HOLD_FULL = LEVEL_W'(QUEUE_DEPTH - 1);
  localparam logic [LEVEL_W-1:0] HOLD_PACKED = LEVEL_W'(QUEUE_DEPTH / 2);

  logic             cmd_ready;
  logic             busy;
  logic             pipe_busy;
  logic             open;
  logic             chain_valid;
  logic             scan_en;
  logic             scan_clk;
  logic [CHANS-1:0] scan_in;
  logic             cc_req;
  logic [      1:0] cc_pulses;
  logic             stall;
  logic             abort;
  logic             unchecked;
  logic             void_set;
  logic             start_compact;
  logic             start;
  logic [     15:0] start_pattern;
  logic             start_check;
  logic [      4:0] start_chains;
  logic             commit;
  logic             discard;
  logic             sample;
  logic [CHANS-1:0] sample_bits;
  logic [CHANS-1:0] expect_bits;
  logic [CHANS-1:0] mask_bits;
  logic             unload_issue;
  logic             unload_sample;
  logic             unload_last;

  logic             first_q = 1'b1;
  `FV_FAILURE_COUNT

  // Command queue
  cmd_t                      entry_q         [QUEUE_DEPTH];
  logic                      flag_q          [QUEUE_DEPTH];
  logic        [  PTR_W-1:0] read_ptr_q;
  logic        [  PTR_W-1:0] write_ptr_q;
  logic        [LEVEL_W-1:0] count_q;
  logic        [LEVEL_W-1:0] level_q;
  logic                      head_valid;
  cmd_t                      entry;
  logic                      entry_flag;
  logic                      end_first;
  cmd_t                      head;
  logic                      push;
  logic                      take;
  logic                      pop;

  // Reference of the pattern and unload in progress
  logic                      open_q;
  logic                      aborted_q;
  logic        [       15:0] length_q;
  logic        [       15:0] cycles_q;
  logic        [        2:0] lanes_q;
  logic        [        1:0] lane_q;
  logic                      first_pulse_q;
  logic        [LEVEL_W-1:0] hold_q;
  logic                      unload_q;
  logic        [       15:0] unload_left_q;
  logic        [        7:0] divider_q;
  logic        [        7:0] gap_q;
  logic                      complete_q;
  logic                      entry_issued_q;

  // Ordered events owed at the outputs, and the launch to check
  logic                      commit_open;
  logic        [        1:0] commit_due_q;
  logic        [        1:0] commit_open_q;
  logic                      complete_open_q;
  logic                      launch_open_q;
  logic        [        1:0] sample_due_q;
  logic                      launch_seen_q;
  logic                      launch_valid_q;

  logic                      live;
  logic                      shifting;
  logic                      slot_due;
  logic                      data_head;
  logic                      good_end;
  logic                      data_commit;
  logic                      last_lane;
  logic                      pattern_issue;
  logic                      unload_issued;
  logic                      pulse;
  logic                      pulse_allowed_q;
  logic        [  CHANS-1:0] stimulus;
  logic        [  CHANS-1:0] stimulus_q;
  cmd_start_t                start_arg;
  cmd_unload_t               unload_arg;
  cmd_start_t                head_start;
  cmd_unload_t               head_unload;
  cmd_shift_t                head_shift;
  logic        [       16:0] start_entries;
  logic        [        2:0] start_lanes;
  logic        [LEVEL_W-1:0] start_hold;

  ctm_ep_shift #(
      .CHANS      (CHANS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_mode_i    (1'b0),
      .flush_i        (flush_i),
      .cmd_valid_i    (head_valid && !hold_i),
      .cmd_i          (head),
      .cmd_ready_o    (cmd_ready),
      .queue_level_i  (level_q),
      .unload_room_i  (unload_room_i),
      .busy_o         (busy),
      .pipe_busy_o    (pipe_busy),
      .open_o         (open),
      .chain_valid_o  (chain_valid),
      .scan_en_o      (scan_en),
      .scan_clk_o     (scan_clk),
      .scan_in_o      (scan_in),
      .scan_out_i     (scan_out_i),
      .cc_req_o       (cc_req),
      .cc_pulses_o    (cc_pulses),
      .cc_ack_i       (cc_ack_i),
      .stall_o        (stall),
      .abort_o        (abort),
      .unchecked_o    (unchecked),
      .void_o         (void_set),
      .start_o        (start),
      .start_pattern_o(start_pattern),
      .start_check_o  (start_check),
      .start_compact_o(start_compact),
      .start_chains_o (start_chains),
      .commit_o       (commit),
      .discard_o      (discard),
      .sample_o       (sample),
      .sample_bits_o  (sample_bits),
      .expect_o       (expect_bits),
      .mask_o         (mask_bits),
      .unload_issue_o (unload_issue),
      .unload_sample_o(unload_sample),
      .unload_last_o  (unload_last)
  );

  // Start in reset
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Push only shift commands of small patterns and unloads, as the dispatcher passes them
  assign start_arg  = cmd_start_t'(push_cmd_i.arg);
  assign unload_arg = cmd_unload_t'(push_cmd_i.arg);

  shift_commands_only :
  assume property (@(posedge clk_i)
    !push_i || push_cmd_i.cmd inside {CMD_SHIFT, CMD_PACK, CMD_START, CMD_END, CMD_ABORT,
                                      CMD_LAUNCH, CMD_UNLOAD});
  small_pattern :
  assume property (@(posedge clk_i)
    !push_i || push_cmd_i.cmd != CMD_START ||
    (start_arg.length <= 16'(LENGTH_MAX) && start_arg.divider <= 8'(DIVIDER_MAX)));
  small_unload :
  assume property (@(posedge clk_i)
    !push_i || push_cmd_i.cmd != CMD_UNLOAD ||
    (unload_arg.cycles <= 16'(UNLOAD_MAX) && unload_arg.divider <= 8'(DIVIDER_MAX)));

  // Keep the queue in the harness, flushed with the core side
  assign head_valid = count_q != '0;
  assign entry      = entry_q[read_ptr_q];
  assign entry_flag = flag_q[read_ptr_q];
  assign push       = push_i && !flush_i && count_q != LEVEL_W'(QUEUE_DEPTH);
  assign pop        = take && !end_first;

  // Hold the head back at will, as a CFG, STATUS, SIGN or WRAP ahead of the data would
  assign take       = head_valid && !hold_i && cmd_ready;

  // Offer a good END ahead of a marked command that is not shift data, and keep the command
  assign end_first  = head_valid && entry_flag && entry.cmd != CMD_SHIFT && entry.cmd != CMD_PACK;

  always_comb begin
    head        = entry;
    head.commit = entry_flag;
    if (end_first) begin
      head        = '0;
      head.cmd    = CMD_END;
      head.arg[0] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
      level_q     <= '0;
    end else if (flush_i) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
      level_q     <= '0;
    end else begin
      read_ptr_q  <= read_ptr_q + PTR_W'(pop);
      write_ptr_q <= write_ptr_q + PTR_W'(push);
      count_q     <= count_q + LEVEL_W'(push) - LEVEL_W'(pop);
      level_q     <= count_q - LEVEL_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[write_ptr_q] <= push_cmd_i;
      flag_q[write_ptr_q]  <= push_cmd_i.commit;
    end
    if (take && end_first) begin
      flag_q[read_ptr_q] <= 1'b0;
    end
  end

  assign head_start  = cmd_start_t'(head.arg);
  assign head_unload = cmd_unload_t'(head.arg);
  assign head_shift  = cmd_shift_t'(head.arg);

  // Size the first-pulse hold of a starting pattern from its cycles per entry
  always_comb begin
    start_lanes   = shift_lanes(head_start.chains);
    start_entries = ({1'b0, head_start.length} + 17'(start_lanes) - 17'd1) /
                    17'(start_lanes);
    start_hold    = (start_lanes == 3'd1) ? HOLD_FULL : HOLD_PACKED;
    if (start_entries < 17'(start_hold)) begin
      start_hold = LEVEL_W'(start_entries);
    end
  end

  // Follow the pattern and unload from the commands taken and the pulses issued
  assign pattern_issue = u_dut.pattern_issue;
  assign unload_issued = u_dut.unload_issue;
  assign pulse         = u_dut.gate_enable;

  assign live          = open_q && !aborted_q && cycles_q != length_q;
  assign shifting      = live && !first_pulse_q;
  assign slot_due      = {1'b0, gap_q} + 9'd1 >= {1'b0, divider_q};
  assign data_head     = head_valid && (head.cmd == CMD_SHIFT || head.cmd == CMD_PACK);
  assign last_lane     = head.cmd == CMD_SHIFT || lane_q == 2'(lanes_q - 3'd1);

  // Execute a good END as it is taken, or with the first use of the data entry that carries it
  assign data_commit   = data_head && head.commit && !entry_issued_q && (pattern_issue || take);
  assign good_end      = (take && head.cmd == CMD_END && head.arg[0]) || data_commit;

  // Leave open the commit of shift data taken outside a pattern after a pattern that ended inside a
  // packed entry. The slicer sends no such data, and the shift control finds the first use of an
  // entry by its lane, so it does not commit there.
  assign commit_open   = data_commit && !live && lane_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= 1'b0;
      aborted_q      <= 1'b0;
      length_q       <= '0;
      cycles_q       <= '0;
      lanes_q        <= 3'd1;
      lane_q         <= '0;
      first_pulse_q  <= 1'b0;
      hold_q         <= '0;
      unload_q       <= 1'b0;
      unload_left_q  <= '0;
      divider_q      <= 8'd1;
      complete_q     <= 1'b0;
      entry_issued_q <= 1'b0;
    end else if (flush_i) begin
      open_q         <= 1'b0;
      aborted_q      <= 1'b1;
      lane_q         <= '0;
      unload_q       <= 1'b0;
      entry_issued_q <= 1'b0;
    end else begin
      if (pattern_issue) begin
        cycles_q      <= cycles_q + 16'd1;
        lane_q        <= last_lane ? '0 : lane_q + 2'd1;
        first_pulse_q <= 1'b0;
      end
      entry_issued_q <= (entry_issued_q || pattern_issue) && !pop;
      if (good_end && open_q) begin
        complete_q <= cycles_q == length_q;
      end
      if (unload_issued) begin
        unload_left_q <= unload_left_q - 16'd1;
        if (unload_left_q == 16'd1) begin
          unload_q <= 1'b0;
        end
      end
      if (take) begin
        case (head.cmd)
          CMD_START: begin
            open_q        <= 1'b1;
            aborted_q     <= 1'b0;
            length_q      <= head_start.length;
            cycles_q      <= '0;
            lanes_q       <= start_lanes;
            lane_q        <= '0;
            first_pulse_q <= 1'b1;
            hold_q        <= start_hold;
            divider_q     <= head_start.divider;
            complete_q    <= 1'b0;
          end
          CMD_END: begin
            if (!head.arg[0]) begin
              open_q    <= 1'b0;
              aborted_q <= 1'b1;
              lane_q    <= '0;
            end
          end
          CMD_ABORT: begin
            open_q    <= 1'b0;
            aborted_q <= 1'b1;
            lane_q    <= '0;
          end
          CMD_LAUNCH: open_q <= open_q && aborted_q;
          CMD_UNLOAD: begin
            unload_q      <= head_unload.cycles != '0;
            unload_left_q <= head_unload.cycles;
            if (head_unload.cycles != '0 && open_q) begin
              open_q    <= 1'b0;
              aborted_q <= 1'b1;
              lane_q    <= '0;
            end
          end
          default:    ;
        endcase
      end
    end
  end

  // Time the pulse slots from the last pulse or stall
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '1;
    end else if (pattern_issue || stall) begin
      gap_q <= '0;
    end else if (gap_q != '1) begin
      gap_q <= gap_q + 8'd1;
    end
  end

  // Delay the commits and samples owed by the taken commands to the outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_due_q    <= '0;
      commit_open_q   <= '0;
      sample_due_q    <= '0;
      complete_open_q <= 1'b0;
      launch_seen_q   <= 1'b0;
      launch_valid_q  <= 1'b0;
      launch_open_q   <= 1'b0;
    end else begin
      commit_due_q  <= flush_i ? '0 : {commit_due_q[0], good_end};
      commit_open_q <= flush_i ? '0 : {commit_open_q[0], commit_open};
      sample_due_q  <= flush_i ? '0 : {sample_due_q[0], pattern_issue};
      if (take && head.cmd == CMD_START) begin
        complete_open_q <= 1'b0;
      end else if (commit_open) begin
        complete_open_q <= 1'b1;
      end
      launch_seen_q  <= take && head.cmd == CMD_LAUNCH;
      launch_valid_q <= open_q && !aborted_q && complete_q;
      launch_open_q  <= complete_open_q || commit_open;
    end
  end

  // Take the stimulus of the current lane, 16 / lanes bits wide in a packed entry
  always_comb begin
    logic [LANE_W-1:0] bits;
    bits = head_shift.stim;
    if (head.cmd == CMD_PACK) begin
      bits = (bits >> (32'(lane_q) * (LANE_W / 32'(lanes_q)))) &
             ((LANE_W'(1) << (LANE_W / 32'(lanes_q))) - LANE_W'(1));
    end
    stimulus = CHANS'(bits);
  end

  // Record what the next pulse may carry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_allowed_q <= 1'b0;
      stimulus_q      <= '0;
    end else begin
      pulse_allowed_q <= (data_head && !hold_i && live && !unload_q) ||
                         (unload_q && unload_left_q != '0);
      stimulus_q <= unload_q ? '0 : stimulus;
    end
  end

  // Check that every pulse shifts data taken from the queue, lane by lane
  pulse_has_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pulse || pulse_allowed_q) `FV_FAIL
  pulse_carries_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pulse || scan_in == stimulus_q) `FV_FAIL
  pulse_with_scan_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pulse || scan_en) `FV_FAIL
  issue_from_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !pattern_issue || (data_head && !hold_i && live && !unload_q))
    `FV_FAIL

  // Check that no entry of a running pattern is dropped before its last lane
  pop_after_last_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(pop && data_head && live) ||
    (pattern_issue && (last_lane || cycles_q + 16'd1 == length_q)))
    `FV_FAIL

  // Check the first-pulse hold against the queue level
  first_pulse_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(pattern_issue && first_pulse_q) || level_q >= hold_q || (&u_dut.hold_wait_q))
    `FV_FAIL

  // Check that every abort event voids the signature, with or without a pattern open
  void_on_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(flush_i || (take && (head.cmd == CMD_ABORT || (head.cmd == CMD_END && !head.arg[0])))) ||
    void_set)
    `FV_FAIL
  unload_aborts_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(take && head.cmd == CMD_UNLOAD && head_unload.cycles != '0) ||
    (void_set == open_q && abort == open_q && u_dut.issue_d.discard == open_q))
    `FV_FAIL

  // Check that a load is compacted or compared only when it starts with chain-valid set
  compact_needs_chain_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(take && head.cmd == CMD_START && mode_is_sign(head_start.mode)) ||
    (u_dut.issue_d.compact == (chain_valid && !open)) && (void_set == !(chain_valid && !open)))
    `FV_FAIL
  start_flags_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start && start_check && start_compact))
    `FV_FAIL

  // Check that every good END commits once and in queue order, the one that a data entry carries
  // in the same event as the first sample of that entry, and that a launch validates the chains
  // only after the good END of a fully shifted pattern
  commit_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit == commit_due_q[1] || commit_open_q[1])
    `FV_FAIL
  sample_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sample == sample_due_q[1]) `FV_FAIL
  launch_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !launch_seen_q || launch_open_q || chain_valid == launch_valid_q)
    `FV_FAIL

  // Check that the reference follows the pattern and lane of the shift control, and that a live
  // pattern is inside an entry only while that entry stays at the head
  pattern_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_dut.open_q == open_q && u_dut.aborted_q == aborted_q && u_dut.shifted_q == cycles_q &&
    u_dut.length_q == length_q && u_dut.lanes_q == lanes_q)
    `FV_FAIL
  lane_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.lane_q == lane_q) `FV_FAIL
  issued_entry_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !entry_issued_q || (data_head && lane_q != '0))
    `FV_FAIL
  live_lane_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(live && lane_q != '0) || entry_issued_q)
    `FV_FAIL

  // Check that after the first pulse every slot of a live pattern has a pulse or a stall, one
  // divider apart, and that no stall is counted anywhere else
  slot_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(shifting && slot_due && !flush_i) || pattern_issue || stall)
    `FV_FAIL
  stall_at_empty_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !stall || (shifting && slot_due && !pattern_issue))
    `FV_FAIL
  pulse_at_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(pattern_issue && !first_pulse_q) || slot_due)
    `FV_FAIL

  // Cover a packed pattern to its end, a pulse after a full queue, a stall, an unload to its end
  // and an unload inside a pattern
  packed_pattern_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    pulse && lanes_q == 3'd2 && open_q && cycles_q == length_q && length_q == 16'd3);
  pulse_after_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    pattern_issue && first_pulse_q && hold_q == HOLD_FULL);
  stall_on_empty_queue :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall && live && cycles_q == 16'd2);
  unload_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) unload_issued && unload_left_q == 16'd1);
  unload_in_pattern :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    pop && head.cmd == CMD_UNLOAD && head_unload.cycles != '0 && open_q && cycles_q == 16'd1);

  // Cover a commit with the sample of a packed entry, a good END ahead of the launch of a full
  // pattern that validates the chains, and a stall with shift data held back at the head
  commit_with_sample :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit && sample && lanes_q == 3'd2);
  end_before_launch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    take && end_first && entry.cmd == CMD_LAUNCH && open_q && cycles_q == length_q);
  launch_validates :
  cover property (@(posedge clk_i) disable iff (!rst_ni) launch_seen_q && chain_valid);
  stall_with_held_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    stall && data_head && hold_i && cycles_q == 16'd2);

endmodule
