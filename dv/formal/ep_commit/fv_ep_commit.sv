// Commit marker properties

`include "fv_check.svh"

module fv_ep_commit
  import ctm_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 32,
    localparam int unsigned FREE_W      = $clog2(QUEUE_DEPTH) + 1,
    localparam int unsigned HELD_W      = 2,
    localparam int unsigned WAIT_LIMIT  = 3,
    localparam int unsigned WAIT_W      = 3
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              ep_up_i,
    input logic              queue_up_i,
    input logic              core_idle_i,
    input logic              ends_only_i,
    input logic [FREE_W-1:0] queue_free_i,
    input logic              slice_valid_i,
    input cmd_t              slice_cmd_i
);

  logic queue_valid;
  cmd_t queue_cmd;

  logic first_q = 1'b1;
  `FV_FAILURE_COUNT

  // Entries in and out
  cmd_end_t              slice_end;
  logic                  slice_good_end;
  logic                  slice_opens;
  logic                  skipped_end;
  logic                  held_end;
  logic                  passed;
  logic                  lone;
  logic                  queued_good_end;
  logic                  commit_out;
  logic                  up;
  logic                  empty;
  cmd_t                  expected;
  cmd_t                  lone_cmd;

  // Reference of the held commit and of the data behind the last commit
  logic     [HELD_W-1:0] held_q;
  logic     [HELD_W-1:0] held_d;
  logic                  dropped;
  logic                  uncommitted_q;

  // Slicer order
  logic                  sign_before_q;
  logic                  wrap_before_q;

  // Wait of a held commit on a quiet queue
  logic                  calm;
  logic     [WAIT_W-1:0] wait_q;
  logic                  ends_in_wait_q;

  ctm_ep_commit #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .FREE_W     (FREE_W)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ep_up_i      (ep_up_i),
      .core_idle_i  (core_idle_i),
      .ends_only_i  (ends_only_i),
      .queue_free_i (queue_free_i),
      .queue_up_i   (queue_up_i),
      .slice_valid_i(slice_valid_i),
      .slice_cmd_i  (slice_cmd_i),
      .queue_valid_o(queue_valid),
      .queue_cmd_o  (queue_cmd)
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

  // Classify the entries
  assign up = ep_up_i && queue_up_i;
  assign empty = queue_free_i == FREE_W'(QUEUE_DEPTH);
  assign slice_end = cmd_end_t'(slice_cmd_i.arg);
  assign slice_good_end = (slice_cmd_i.cmd == CMD_END) && slice_end.good;
  assign slice_opens = slice_cmd_i.cmd inside {CMD_START, CMD_SHIFT, CMD_PACK};
  assign skipped_end = slice_valid_i && slice_good_end && !uncommitted_q && (held_q == '0);
  assign held_end = slice_valid_i && slice_good_end && slice_end.load_open && !skipped_end;
  assign passed = slice_valid_i && !held_end && !skipped_end;
  assign lone = queue_valid && !passed;
  assign queued_good_end = (queue_cmd.cmd == CMD_END) && queue_cmd.arg[0];
  assign commit_out = queue_valid && (queue_cmd.commit || queued_good_end);
  assign dropped = (held_q != '0) && !up;

  // Expect a passed entry unchanged but for its flag, and an END with its good bit alone. The
  // flag goes on the first entry passed after a held END, unless that entry is a good END, which
  // commits by itself.
  always_comb begin
    expected = slice_cmd_i;
    expected.commit = (held_q != '0) && !slice_good_end;
    if (slice_cmd_i.cmd == CMD_END) begin
      expected.arg = CMD_ARG_W'(slice_end.good);
    end

    lone_cmd = '0;
    lone_cmd.cmd = CMD_END;
    lone_cmd.arg = CMD_ARG_W'(1);
  end

  // Count held ENDs whose commit has not left. Every one of them leaves with the next commit, and
  // a queue or endpoint going down drops them. A lone END also commits an END held in its cycle,
  // because every entry ahead of that END has already left the queue.
  always_comb begin
    held_d = commit_out ? '0 : held_q;
    if (held_end && !lone && (held_d != '1)) begin
      held_d = held_d + HELD_W'(1);
    end
    if (!up) begin
      held_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  // Note a pattern start or shift data that passed after the last commit left. An entry that
  // carries the flag passes behind its commit, so it still opens new results.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncommitted_q <= 1'b0;
    end else if (!up) begin
      uncommitted_q <= 1'b0;
    end else if (passed && slice_opens) begin
      uncommitted_q <= 1'b1;
    end else if (commit_out) begin
      uncommitted_q <= 1'b0;
    end
  end

  // Follow the slicer's last entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sign_before_q <= 1'b0;
      wrap_before_q <= 1'b0;
    end else begin
      sign_before_q <= slice_valid_i && (slice_cmd_i.cmd == CMD_SIGN);
      if (slice_valid_i) begin
        wrap_before_q <= slice_cmd_i.cmd inside {CMD_WRAP, CMD_WDATA};
      end
    end
  end

  // The slicer sends a CMD_SEXPECT right behind its CMD_SIGN, and the CMD_WDATA entries of a WRAP
  // packet behind its CMD_WRAP with no entry of another packet between them
  sexpect_behind_sign :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !slice_valid_i || (slice_cmd_i.cmd != CMD_SEXPECT) || sign_before_q);
  wrap_data_behind_wrap :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !slice_valid_i || (slice_cmd_i.cmd != CMD_WDATA) || wrap_before_q);

  // Take every entry but a held or dropped END, in its own cycle. Only the lone END may leave
  // beside a held END.
  held_end_not_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !held_end || !queue_valid || (wait_q == WAIT_W'(WAIT_LIMIT)))
    `FV_FAIL
  skipped_end_not_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !skipped_end || !queue_valid) `FV_FAIL
  entry_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !passed || (queue_valid && (queue_cmd == expected)))
    `FV_FAIL

  // Send a commit only for a held END, so at most once for each
  flag_only_when_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !queue_valid || !queue_cmd.commit || (held_q != '0))
    `FV_FAIL
  lone_end_when_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !lone || ((queue_cmd == lone_cmd) && (held_q != '0) && up))
    `FV_FAIL
  lone_end_into_empty_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lone || (empty && ends_only_i && core_idle_i))
    `FV_FAIL

  // Keep the flag off a queued good END and off the second entry of a pair
  queued_good_end_plain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !queue_valid || !queued_good_end || !queue_cmd.commit)
    `FV_FAIL
  queued_end_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !queue_valid || (queue_cmd.cmd != CMD_END) || !queue_cmd.arg[1])
    `FV_FAIL
  no_flag_on_pair_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !queue_valid || !(queue_cmd.cmd inside {CMD_SEXPECT, CMD_WDATA}) || !queue_cmd.commit)
    `FV_FAIL

  // Count the cycles that a held commit waits with the queue empty, the core side idle, only ENDs
  // in the slicer, nothing passed and both up. A held or dropped END keeps the count going.
  assign calm = (held_q != '0) && up && ends_only_i && !passed && empty && core_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!calm || commit_out) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + WAIT_W'(1);
    end
  end

  // Note a held or dropped END during the wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ends_in_wait_q <= 1'b0;
    end else if (!calm || commit_out) begin
      ends_in_wait_q <= 1'b0;
    end else if (slice_valid_i) begin
      ends_in_wait_q <= 1'b1;
    end
  end

  // A held commit leaves by the lone END at the latest in the fourth calm cycle in a row
  commit_within_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q <= WAIT_W'(WAIT_LIMIT)) `FV_FAIL

  // Queue the lone END no earlier than that cycle
  lone_end_after_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lone || (wait_q == WAIT_W'(WAIT_LIMIT)))
    `FV_FAIL

  lone_end_at_bound :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lone && (wait_q == WAIT_W'(WAIT_LIMIT)));
  lone_end_through_ends :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lone && ends_in_wait_q);

  // Cover each way that a commit leaves or is dropped
  flag_on_next_entry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    passed && queue_cmd.commit && (queue_cmd.cmd == CMD_SHIFT));
  flag_on_sign :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    passed && queue_cmd.commit && (queue_cmd.cmd == CMD_SIGN));
  flag_on_bad_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    passed && queue_cmd.commit && (queue_cmd.cmd == CMD_END));
  merged_into_good_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    passed && (held_q != '0) && queued_good_end);
  two_held_one_flag :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    passed && queue_cmd.commit && (held_q == HELD_W'(2)));
  lone_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lone);
  lone_end_beside_held_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lone && held_end);
  end_skipped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) skipped_end && slice_end.load_open);
  closing_end_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    passed && queued_good_end && (held_q == '0));
  commit_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dropped);

endmodule
