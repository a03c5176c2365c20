// Endpoint commit marker

`include "ctm_assert.svh"

module ctm_ep_commit
  import ctm_pkg::cmd_t;
  import ctm_pkg::cmd_end_t;
  import ctm_pkg::CMD_START;
  import ctm_pkg::CMD_SHIFT;
  import ctm_pkg::CMD_PACK;
  import ctm_pkg::CMD_END;
  import ctm_pkg::CMD_SEXPECT;
  import ctm_pkg::CMD_WDATA;
  import ctm_pkg::CMD_ARG_W;
#(
    parameter int unsigned QUEUE_DEPTH = 32,
    parameter int unsigned FREE_W = $clog2(QUEUE_DEPTH) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              ep_up_i,
    input logic              core_idle_i,
    input logic              ends_only_i,
    input logic [FREE_W-1:0] queue_free_i,
    input logic              queue_up_i,

    // Entries from the slicer
    input logic slice_valid_i,
    input cmd_t slice_cmd_i,

    // Entries to the command queue
    output logic queue_valid_o,
    output cmd_t queue_cmd_o
);

  localparam logic [FREE_W-1:0] QUEUE_EMPTY = FREE_W'(QUEUE_DEPTH);
  localparam int unsigned QUIET_W = 2;
  localparam logic [QUIET_W-1:0] QUIET_CYCLES = QUIET_W'(3);

  cmd_end_t               slice_end;
  logic                   slice_is_end;
  logic                   slice_good_end;
  logic                   slice_opens;
  logic                   up;
  logic                   skip_end;
  logic                   hold_end;
  logic                   pass;
  logic                   commit_out;
  logic                   commit_pending_q;
  logic                   uncommitted_q;
  logic                   quiet;
  logic     [QUIET_W-1:0] quiet_count_q;
  logic                   lone_end;
  cmd_t                   lone_end_cmd;
  logic                   unused_fields;

  // Ignore reserved fields
  assign unused_fields = ^{slice_cmd_i.commit, slice_end.reserved};

  assign up = ep_up_i && queue_up_i;

  // Sort the slicer's entries. A good END with nothing to commit since the last commit is dropped,
  // so that the ENDs of packets for other groups never fill the queue of a busy endpoint. One that
  // leaves the load open is held, and every other entry passes.
  assign slice_end = cmd_end_t'(slice_cmd_i.arg);
  assign slice_is_end = slice_cmd_i.cmd == CMD_END;
  assign slice_good_end = slice_is_end && slice_end.good;
  assign slice_opens = (slice_cmd_i.cmd == CMD_START) || (slice_cmd_i.cmd == CMD_SHIFT) ||
      (slice_cmd_i.cmd == CMD_PACK);
  assign skip_end = slice_valid_i && slice_good_end && !uncommitted_q && !commit_pending_q;
  assign hold_end = slice_valid_i && slice_good_end && slice_end.load_open && !skip_end;
  assign pass = slice_valid_i && !hold_end && !skip_end;

  // A commit leaves as the flag of a passed entry, as a passed good END or as a lone END
  assign commit_out = lone_end || (pass && (commit_pending_q || slice_good_end));

  // Mark the next entry with the held commit, and merge consecutive ones. The core side flushes
  // when the queue or the endpoint goes down, so the mark is dropped with it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q <= 1'b0;
    end else if (!up) begin
      commit_pending_q <= 1'b0;
    end else if (queue_valid_o) begin
      commit_pending_q <= 1'b0;
    end else if (hold_end) begin
      commit_pending_q <= 1'b1;
    end
  end

  // Remember a pattern start or shift data that no commit has followed yet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncommitted_q <= 1'b0;
    end else if (!up) begin
      uncommitted_q <= 1'b0;
    end else if (pass && slice_opens) begin
      uncommitted_q <= 1'b1;
    end else if (commit_out) begin
      uncommitted_q <= 1'b0;
    end
  end

  // Wait while a commit is held, the slicer has only ENDs on the way, the queue is empty and the
  // core side's buffer is empty. The free count passes one more flop than the idle flag, so an
  // empty queue seen together with the flag means that the core side took every entry.
  assign quiet = commit_pending_q && ends_only_i && !pass && (queue_free_i == QUEUE_EMPTY) &&
      core_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_count_q <= '0;
    end else if (!quiet) begin
      quiet_count_q <= '0;
    end else if (quiet_count_q != QUIET_CYCLES) begin
      quiet_count_q <= quiet_count_q + QUIET_W'(1);
    end
  end

  // Queue the held END on its own once the core side waits for the load's next data, so that a
  // reset or a lost domain keeps the committed results. It also covers an END held in its cycle.
  assign lone_end = quiet && (quiet_count_q == QUIET_CYCLES) && up;

  always_comb begin
    lone_end_cmd     = '0;
    lone_end_cmd.cmd = CMD_END;
    lone_end_cmd.arg = CMD_ARG_W'(1);
  end

  // Queue the entry
  assign queue_valid_o = pass || lone_end;

  always_comb begin
    if (lone_end) begin
      queue_cmd_o = lone_end_cmd;
    end else begin
      queue_cmd_o        = slice_cmd_i;
      queue_cmd_o.commit = commit_pending_q && !slice_good_end;
      if (slice_is_end) begin
        queue_cmd_o.arg = CMD_ARG_W'(slice_end.good);
      end
    end
  end

  // Checks
  `CTM_ASSERT(lone_end_alone, clk_i, rst_ni, lone_end |-> !pass)
  `CTM_ASSERT(lone_end_into_empty_queue, clk_i, rst_ni,
              lone_end |-> (queue_free_i == QUEUE_EMPTY) && core_idle_i)
  `CTM_ASSERT(held_end_marks_next, clk_i, rst_ni, hold_end && up && !lone_end |=> commit_pending_q)
  `CTM_ASSERT(mark_dropped_when_down, clk_i, rst_ni, !up |=> !commit_pending_q && !uncommitted_q)
  `CTM_ASSERT(mark_taken_by_next, clk_i, rst_ni, queue_valid_o |=> !commit_pending_q)
  `CTM_ASSERT(skipped_end_owes_nothing, clk_i, rst_ni,
              skip_end |-> !commit_pending_q && !uncommitted_q)
  `CTM_ASSERT(
      queued_end_plain, clk_i, rst_ni,
      queue_valid_o && (queue_cmd_o.cmd == CMD_END) |-> !queue_cmd_o.arg[1] && (!queue_cmd_o.arg[0] || !queue_cmd_o.commit))
  `CTM_ASSERT(no_mark_on_expected, clk_i, rst_ni,
              queue_valid_o && (queue_cmd_o.cmd == CMD_SEXPECT) |-> !queue_cmd_o.commit)
  `CTM_ASSERT(no_mark_on_wrap_data, clk_i, rst_ni,
              queue_valid_o && (queue_cmd_o.cmd == CMD_WDATA) |-> !queue_cmd_o.commit)
  `CTM_ASSERT(quiet_count_only_quiet, clk_i, rst_ni, !quiet |=> quiet_count_q == '0)
  `CTM_ASSERT_INIT(depth_fits_free, FREE_W > $clog2(QUEUE_DEPTH))

endmodule
