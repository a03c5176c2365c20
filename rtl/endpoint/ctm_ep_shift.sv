// Shift control

`include "ctm_assert.svh"

module ctm_ep_shift
  import ctm_pkg::cmd_t;
#(
    parameter int unsigned CHANS = ctm_pkg::CHANS,
    parameter int unsigned QUEUE_DEPTH = 16,
    localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH) + 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_mode_i,
    input logic flush_i,

    // Commands from the dispatcher
    input  logic               cmd_valid_i,
    input  cmd_t               cmd_i,
    output logic               cmd_ready_o,
    input  logic [LEVEL_W-1:0] queue_level_i,
    input  logic               unload_room_i,
    output logic               busy_o,
    output logic               pipe_busy_o,
    output logic               open_o,
    output logic               chain_valid_o,

    // Scan chains
    output logic             scan_en_o,
    output logic             scan_clk_o,
    output logic [CHANS-1:0] scan_in_o,
    input  logic [CHANS-1:0] scan_out_i,

    // Clock controller
    output logic       cc_req_o,
    output logic [1:0] cc_pulses_o,
    input  logic       cc_ack_i,

    // Counted events
    output logic stall_o,
    output logic abort_o,
    output logic unchecked_o,
    output logic void_o,

    // Ordered events, aligned with the sample
    output logic             start_o,
    output logic [     15:0] start_pattern_o,
    output logic             start_check_o,
    output logic             start_compact_o,
    output logic [      4:0] start_chains_o,
    output logic             commit_o,
    output logic             discard_o,
    output logic             sample_o,
    output logic [CHANS-1:0] sample_bits_o,
    output logic [CHANS-1:0] expect_o,
    output logic [CHANS-1:0] mask_o,

    // Unload samples
    output logic unload_issue_o,
    output logic unload_sample_o,
    output logic unload_last_o
);

  import ctm_pkg::*;

  typedef enum logic [1:0] {
    LAUNCH_IDLE,
    LAUNCH_LOWER,
    LAUNCH_REQUEST,
    LAUNCH_RELEASE
  } launch_state_e;

  typedef struct packed {
    logic         start;
    logic [15:0]  pattern;
    logic         check;
    logic         compact;
    logic [4:0]   chains;
    logic         commit;
    logic         discard;
    logic sample;
    logic         unload;
    logic         last;
  } event_t;

  localparam logic [LEVEL_W-1:0] HOLD_FULL = LEVEL_W'(QUEUE_DEPTH - 1);
  // A packed group holds for half the queue only. It usually rides along with a wider group, and a
  // full queue would leave no room for the data that frames deliver ahead of the other group's
  // launch gaps, so it would pace the lane and starve the wider group.
  localparam logic [LEVEL_W-1:0] HOLD_PACKED = LEVEL_W'(QUEUE_DEPTH / 2);
  localparam int unsigned HOLD_WAIT_W = 6;
  localparam int unsigned LANE_FIELD_W = 16;
  localparam int unsigned QUARTER_W = LANE_FIELD_W / MAX_LANES;
  localparam int unsigned LANE_IDX_W = $clog2(MAX_LANES);

  cmd_shift_t                       shift_arg;
  cmd_start_t                       start_arg;
  cmd_unload_t                      unload_arg;

  // Pattern state
  logic                             open_q;
  logic                             aborted_q;
  logic                             complete_q;
  logic                             chain_valid_q;
  logic                             first_hold_q;
  logic          [            15:0] length_q;
  logic          [            15:0] shifted_q;
  logic          [             7:0] pattern_divider_q;
  logic          [     LEVEL_W-1:0] hold_level_q;
  logic          [     LEVEL_W-1:0] hold_seen_q;
  logic          [ HOLD_WAIT_W-1:0] hold_wait_q;
  logic          [             7:0] hold_cycle_q;
  logic          [             2:0] lanes_q;
  logic          [  LANE_IDX_W-1:0] lane_q;

  // Unload state
  logic                             unload_q;
  logic          [            15:0] unload_left_q;
  logic          [             7:0] unload_divider_q;

  // Pulse timing and launch
  logic          [             7:0] since_q;
  launch_state_e                    launch_state_q;
  logic                             cc_req_q;
  logic          [             1:0] cc_pulses_q;
  logic                             scan_en_q;
  logic                             pulse_en_q;
  logic          [       CHANS-1:0] scan_in_q;
  logic          [       CHANS-1:0] sample_q;

  // Ordered events in flight
  event_t                           issue_d;
  event_t                           issue_q;
  event_t                           sampled_q;
  logic          [       CHANS-1:0] issue_expect_q;
  logic          [       CHANS-1:0] issue_mask_q;
  logic          [       CHANS-1:0] sampled_expect_q;
  logic          [       CHANS-1:0] sampled_mask_q;

  logic                             accept_window;
  logic                             pattern_live;
  logic                             pattern_slot;
  logic                             unload_slot;
  logic                             hold_met;
  logic                             hold_slot;
  logic                             pattern_issue;
  logic                             unload_issue;
  logic                             accept;
  logic                             do_start;
  logic                             do_end;
  logic                             end_commit;
  logic                             entry_commit;
  logic                             do_abort;
  logic                             do_launch;
  logic                             do_unload;
  logic                             unload_shifts;
  logic                             unload_abort;
  logic                             abort_now;
  logic                             chain_valid_at_start;
  logic                             start_sign;
  logic                             gate_enable;
  logic                             unused_fields;
  logic                             data_head;
  logic                             entry_last;
  logic          [  LANE_IDX_W-1:0] quarter;
  logic          [             2:0] start_lanes;
  logic          [            16:0] start_entries;
  logic          [     LEVEL_W-1:0] start_hold;
  logic          [LANE_FIELD_W-1:0] lane_mask;
  cmd_shift_t                       lane_arg;

  assign shift_arg    = cmd_shift_t'(cmd_i.arg);
  assign start_arg    = cmd_start_t'(cmd_i.arg);
  assign unload_arg   = cmd_unload_t'(cmd_i.arg);

  // Find the pulse slots, where a divider of 0 behaves as 1
  assign pattern_slot = ({1'b0, since_q} + 9'd1) >= {1'b0, pattern_divider_q};
  assign unload_slot  = ({1'b0, since_q} + 9'd1) >= {1'b0, unload_divider_q};
  assign pattern_live = open_q && !aborted_q && (shifted_q != length_q);
  assign hold_met     = !first_hold_q || (queue_level_i >= hold_level_q) || (&hold_wait_q);

  // Take the current lane of a packed entry, which moves in steps of 16 / lanes bits
  assign data_head    = (cmd_i.cmd == CMD_SHIFT) || (cmd_i.cmd == CMD_PACK);
  assign entry_last   = (cmd_i.cmd != CMD_PACK) || (lane_q == LANE_IDX_W'(lanes_q - 3'd1));

  always_comb begin
    quarter   = '0;
    lane_mask = '1;
    if (cmd_i.cmd == CMD_PACK) begin
      quarter   = (lanes_q == 3'd4) ? lane_q : {lane_q[0], 1'b0};
      lane_mask = (lanes_q == 3'd4) ? 16'h000F : 16'h00FF;
    end
    lane_arg.stim = (shift_arg.stim >> (quarter * QUARTER_W)) & lane_mask;
    lane_arg.expect_bits = (shift_arg.expect_bits >> (quarter * QUARTER_W)) & lane_mask;
    lane_arg.mask = (shift_arg.mask >> (quarter * QUARTER_W)) & lane_mask;
  end

  // Size the first-pulse hold in entries, with the pattern's cycles packed by lanes
  always_comb begin
    start_lanes = shift_lanes(start_arg.chains);
    start_entries = {1'b0, start_arg.length};
    start_hold = HOLD_FULL;
    if (start_lanes == 3'd4) begin
      start_entries = ({1'b0, start_arg.length} + 17'd3) >> 2;
      start_hold = HOLD_PACKED;
    end else if (start_lanes == 3'd2) begin
      start_entries = ({1'b0, start_arg.length} + 17'd1) >> 1;
      start_hold = HOLD_PACKED;
    end
  end

  // Release the first-pulse hold once the queue has stopped filling. A command behind the data that
  // waits on this pattern, such as a CFG whose completion holds the stream, would otherwise deadlock.
  // The wait is counted in pulse slots, because a slow pattern may also be fed slowly.
  assign hold_slot = ({1'b0, hold_cycle_q} + 9'd1) >= {1'b0, pattern_divider_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_seen_q  <= '0;
      hold_wait_q  <= '0;
      hold_cycle_q <= '0;
    end else if (!first_hold_q || (queue_level_i != hold_seen_q)) begin
      hold_seen_q  <= queue_level_i;
      hold_wait_q  <= '0;
      hold_cycle_q <= '0;
    end else if (hold_slot) begin
      hold_cycle_q <= '0;
      if (!(&hold_wait_q)) begin
        hold_wait_q <= hold_wait_q + HOLD_WAIT_W'(1);
      end
    end else begin
      hold_cycle_q <= hold_cycle_q + 8'd1;
    end
  end

  // Accept the head command
  assign accept_window = cmd_valid_i && !flush_i && (launch_state_q == LAUNCH_IDLE) && !unload_q;

  always_comb begin
    cmd_ready_o   = 1'b0;
    pattern_issue = 1'b0;
    if (accept_window) begin
      case (cmd_i.cmd)
        CMD_SHIFT, CMD_PACK: begin
          if (!pattern_live) begin
            cmd_ready_o = 1'b1;
          end else if (pattern_slot && hold_met) begin
            cmd_ready_o   = entry_last;
            pattern_issue = 1'b1;
          end
        end
        CMD_LAUNCH: cmd_ready_o = !pulse_en_q;
        CMD_START, CMD_END, CMD_ABORT, CMD_UNLOAD: cmd_ready_o = 1'b1;
        CMD_CFG, CMD_STATUS, CMD_WRAP, CMD_WDATA, CMD_SIGN, CMD_SEXPECT: cmd_ready_o = 1'b0;
        default: cmd_ready_o = 1'b0;
      endcase
    end
  end

  assign accept = cmd_ready_o;
  assign do_start = accept && (cmd_i.cmd == CMD_START);
  assign do_end = accept && (cmd_i.cmd == CMD_END);
  assign do_abort = accept && (cmd_i.cmd == CMD_ABORT);
  assign do_launch = accept && (cmd_i.cmd == CMD_LAUNCH) && !aborted_q;
  assign do_unload = accept && (cmd_i.cmd == CMD_UNLOAD);
  assign unload_shifts = do_unload && (unload_arg.cycles != '0);

  assign unload_issue = unload_q && unload_slot && unload_room_i && !flush_i;

  // Execute the good END that a data entry carries at its first issue, or as it is popped without
  // a pulse, ahead of its own shift cycle
  assign entry_commit = cmd_i.commit && data_head && (lane_q == '0) && (pattern_issue || accept);
  assign end_commit = (do_end && cmd_i.arg[0]) || entry_commit;

  // Count a stall at every empty pulse slot after the first pulse, whatever holds the data back
  assign stall_o = pattern_live && !first_hold_q && pattern_slot && !pattern_issue && !unload_q &&
                   (launch_state_q == LAUNCH_IDLE) && !flush_i;

  // Abort on flush, a bad END, an ABORT or an unload that meets an open pattern. The unload runs
  // after the abort, with the pattern's further data and launch skipped as after any other abort.
  assign unload_abort = unload_shifts && open_q;
  assign abort_now = flush_i || do_abort || (do_end && !cmd_i.arg[0]) || unload_abort;
  assign abort_o = abort_now && open_q;
  assign chain_valid_at_start = chain_valid_q && !open_q;
  assign unchecked_o = do_start && (start_arg.mode != MODE_OFF) && !chain_valid_at_start;

  // Void the signature on every abort event and on a signature load that is not compacted
  assign start_sign = mode_is_sign(start_arg.mode);
  assign void_o = abort_now || (do_start && start_sign && !chain_valid_at_start);

  // Pattern state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q            <= 1'b0;
      aborted_q         <= 1'b0;
      complete_q        <= 1'b0;
      chain_valid_q     <= 1'b0;
      first_hold_q      <= 1'b0;
      length_q          <= '0;
      shifted_q         <= '0;
      pattern_divider_q <= 8'd1;
      hold_level_q      <= '0;
      lanes_q           <= 3'd1;
      lane_q            <= '0;
    end else if (abort_now) begin
      open_q        <= 1'b0;
      aborted_q     <= 1'b1;
      complete_q    <= 1'b0;
      chain_valid_q <= 1'b0;
      first_hold_q  <= 1'b0;
      lane_q        <= '0;
    end else begin
      if (do_start) begin
        open_q <= 1'b1;
        aborted_q <= 1'b0;
        complete_q <= 1'b0;
        chain_valid_q <= chain_valid_at_start;
        first_hold_q <= 1'b1;
        length_q <= start_arg.length;
        shifted_q <= '0;
        pattern_divider_q <= start_arg.divider;
        hold_level_q <= (start_entries >= 17'(start_hold)) ? start_hold : LEVEL_W'(start_entries);
        lanes_q <= start_lanes;
        lane_q <= '0;
      end

      if (pattern_issue) begin
        shifted_q    <= shifted_q + 16'd1;
        first_hold_q <= 1'b0;
        lane_q       <= entry_last ? '0 : lane_q + 1'b1;
      end

      if ((do_end || entry_commit) && open_q) begin
        complete_q <= (shifted_q == length_q);
      end

      // A launch closes the pattern and marks the chains valid only when it was fully committed
      if (do_launch) begin
        open_q        <= 1'b0;
        complete_q    <= 1'b0;
        chain_valid_q <= complete_q;
      end

      // Shifting zeros through the chains leaves no captured response behind
      if (unload_shifts) begin
        chain_valid_q <= 1'b0;
      end
    end
  end

  // Unload state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unload_q         <= 1'b0;
      unload_left_q    <= '0;
      unload_divider_q <= 8'd1;
    end else if (flush_i) begin
      unload_q <= 1'b0;
    end else if (do_unload) begin
      unload_q         <= unload_arg.cycles != 0;
      unload_left_q    <= unload_arg.cycles;
      unload_divider_q <= unload_arg.divider;
    end else if (unload_issue) begin
      unload_left_q <= unload_left_q - 16'd1;
      if (unload_left_q == 16'd1) begin
        unload_q <= 1'b0;
      end
    end
  end

  // Time the pulse slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '1;
    end else if (pattern_issue || unload_issue || stall_o) begin
      since_q <= '0;
    end else if (since_q != '1) begin
      since_q <= since_q + 8'd1;
    end
  end

  // Run the launch handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_state_q <= LAUNCH_IDLE;
      cc_req_q       <= 1'b0;
      cc_pulses_q    <= '0;
    end else if (flush_i) begin
      launch_state_q <= LAUNCH_IDLE;
      cc_req_q       <= 1'b0;
    end else begin
      case (launch_state_q)
        LAUNCH_IDLE: begin
          if (do_launch) begin
            launch_state_q <= LAUNCH_LOWER;
            cc_pulses_q    <= cmd_i.arg[1:0];
          end
        end
        // Wait for the end of any earlier handshake that a flush cut short
        LAUNCH_LOWER: begin
          if (!cc_ack_i) begin
            launch_state_q <= LAUNCH_REQUEST;
            cc_req_q       <= 1'b1;
          end
        end
        LAUNCH_REQUEST: begin
          if (cc_ack_i) begin
            launch_state_q <= LAUNCH_RELEASE;
            cc_req_q       <= 1'b0;
          end
        end
        LAUNCH_RELEASE: begin
          if (!cc_ack_i) begin
            launch_state_q <= LAUNCH_IDLE;
          end
        end
        default: launch_state_q <= LAUNCH_IDLE;
      endcase
    end
  end

  // Drive scan enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_en_q <= 1'b0;
    end else if (do_start || unload_shifts) begin
      scan_en_q <= 1'b1;
    end else if (do_launch) begin
      scan_en_q <= 1'b0;
    end
  end

  // Issue the pulse and its stimulus one cycle ahead of the gated edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_en_q <= 1'b0;
      scan_in_q  <= '0;
    end else begin
      pulse_en_q <= pattern_issue || unload_issue;
      if (pattern_issue) begin
        scan_in_q <= lane_arg.stim;
      end else if (unload_issue) begin
        scan_in_q <= '0;
      end
    end
  end

  // The synchronized flush masks a pulse that was already issued, so none fires after it
  assign gate_enable = pulse_en_q && !flush_i;

  ctm_clock_gate u_scan_gate (
      .clk_i        (clk_i),
      .enable_i     (gate_enable),
      .test_enable_i(test_mode_i),
      .clk_o        (scan_clk_o)
  );

  // Sample on the edge that carries the pulse
  always_ff @(posedge clk_i) begin
    if (pulse_en_q) begin
      sample_q <= scan_out_i;
    end
  end

  // Queue the ordered events behind the pulse
  always_comb begin
    issue_d         = '0;
    issue_d.start   = do_start;
    issue_d.pattern = start_arg.pattern_id;
    issue_d.check   = (start_arg.mode == MODE_COMPARE) && chain_valid_at_start;
    issue_d.compact = start_sign && chain_valid_at_start;
    issue_d.chains  = start_arg.chains;
    issue_d.commit  = end_commit;
    issue_d.discard = do_abort || (do_end && !cmd_i.arg[0]) || unload_abort;
    issue_d.sample  = pattern_issue;
    issue_d.unload  = unload_issue;
    issue_d.last    = unload_left_q == 16'd1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q   <= '0;
      sampled_q <= '0;
    end else if (flush_i) begin
      issue_q   <= '0;
      sampled_q <= '0;
    end else begin
      issue_q   <= issue_d;
      sampled_q <= issue_q;
    end
  end

  always_ff @(posedge clk_i) begin
    issue_expect_q   <= lane_arg.expect_bits;
    issue_mask_q     <= lane_arg.mask;
    sampled_expect_q <= issue_expect_q;
    sampled_mask_q   <= issue_mask_q;
  end

  // Outputs
  assign busy_o = (launch_state_q != LAUNCH_IDLE) || unload_q;
  assign pipe_busy_o = issue_q.start || issue_q.commit || issue_q.discard || issue_q.sample ||
                           issue_q.unload || sampled_q.start || sampled_q.commit ||
                           sampled_q.discard || sampled_q.sample || sampled_q.unload;
  assign open_o = open_q;
  assign chain_valid_o = chain_valid_q;
  assign scan_en_o = scan_en_q;
  assign scan_in_o = scan_in_q;
  assign cc_req_o = cc_req_q;
  assign cc_pulses_o = cc_pulses_q;
  assign start_o = sampled_q.start;
  assign start_pattern_o = sampled_q.pattern;
  assign start_check_o = sampled_q.check;
  assign start_compact_o = sampled_q.compact;
  assign start_chains_o = sampled_q.chains;
  assign commit_o = sampled_q.commit;
  assign discard_o = sampled_q.discard;
  assign sample_o = sampled_q.sample;
  assign sample_bits_o = sample_q;
  assign expect_o = sampled_expect_q;
  assign mask_o = sampled_mask_q;
  assign unload_issue_o = unload_issue;
  assign unload_sample_o = sampled_q.unload;
  assign unload_last_o = sampled_q.last;

  assign unused_fields = ^{start_arg.reserved_mode, unload_arg.reserved, unload_arg.reserved_mode,
                           unload_arg.chains};

  // Checks
  `CTM_ASSERT(pulse_has_entry, clk_i, rst_ni,
              pulse_en_q |-> $past(unload_issue || (cmd_valid_i && data_head && pattern_issue)))
  `CTM_ASSERT(one_pulse_source, clk_i, rst_ni, !(pattern_issue && unload_issue))
  `CTM_ASSERT(no_pulse_in_launch, clk_i, rst_ni, (launch_state_q != LAUNCH_IDLE) |-> !pulse_en_q)
  `CTM_ASSERT(no_stall_with_pulse, clk_i, rst_ni, stall_o |-> !pattern_issue)
  `CTM_ASSERT(first_pulse_held, clk_i, rst_ni,
              pattern_issue && first_hold_q |-> queue_level_i >= hold_level_q || (&hold_wait_q))
  `CTM_ASSERT(request_held_until_ack, clk_i, rst_ni, cc_req_o && !cc_ack_i && !flush_i |=> cc_req_o)
  `CTM_ASSERT(request_waits_for_release, clk_i, rst_ni, !cc_req_o && cc_ack_i |=> !cc_req_o)
  `CTM_ASSERT(pulses_stable_in_request, clk_i, rst_ni, cc_req_o |=> !cc_req_o || $stable
                                                       (cc_pulses_o))
  `CTM_ASSERT(scan_enable_low_before_request, clk_i, rst_ni, $rose(cc_req_o)
                                                             |-> !scan_en_o && $past(!scan_en_o))
  `CTM_ASSERT(divider_spacing, clk_i, rst_ni, pattern_issue |-> pattern_slot)
  `CTM_ASSERT(shifted_within_length, clk_i, rst_ni, open_q |-> shifted_q <= length_q)
  `CTM_ASSERT(pack_ends_with_pattern, clk_i, rst_ni,
              pattern_issue && (shifted_q + 16'd1 == length_q) |-> cmd_ready_o)
  `CTM_ASSERT(compact_or_check, clk_i, rst_ni, !(issue_d.compact && issue_d.check))
  `CTM_ASSERT(pack_matches_pattern, clk_i, rst_ni,
              pattern_issue && (cmd_i.cmd == CMD_PACK) |-> lanes_q != 3'd1)
  `CTM_ASSERT(unload_aborts_open_pattern, clk_i, rst_ni,
              unload_shifts && open_q |-> abort_o && void_o && issue_d.discard)
  `CTM_ASSERT(unload_leaves_pattern_closed, clk_i, rst_ni,
              unload_shifts && !flush_i |=> !open_q && !chain_valid_q && unload_q)
  `CTM_ASSERT(empty_unload_keeps_pattern, clk_i, rst_ni,
              do_unload && (unload_arg.cycles == '0) && !flush_i |=> $stable(open_q) && !unload_q)
  `CTM_ASSERT(no_pattern_pulse_in_unload, clk_i, rst_ni, unload_q |-> !pattern_issue)
  `CTM_ASSERT(commit_at_first_lane, clk_i, rst_ni,
              cmd_valid_i && data_head && cmd_i.commit && (lane_q != '0) |-> !issue_d.commit)
  `CTM_ASSERT(commit_with_own_sample, clk_i, rst_ni,
              entry_commit && pattern_live |-> issue_d.commit && issue_d.sample)
  `CTM_ASSERT(slots_on_divider_grid, clk_i, rst_ni,
              pattern_live && !first_hold_q |-> (since_q == '0) || (since_q < pattern_divider_q))
  `CTM_ASSERT(
      every_live_slot_used, clk_i, rst_ni,
      pattern_live && !first_hold_q && pattern_slot && !flush_i |-> pattern_issue || stall_o)

endmodule
