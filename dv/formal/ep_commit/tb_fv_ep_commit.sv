// Commit marker property testbench

`timescale 1ns / 1ps

module tb_fv_ep_commit
  import ctm_pkg::*;
;

  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned FREE_W = $clog2(QUEUE_DEPTH) + 1;
  localparam int unsigned PAUSE_LONGEST = 20;
  localparam int unsigned ROUND_CYCLES = 20_000;
  localparam int unsigned DRAIN_CYCLES = 400;

  logic                     clk = 1'b0;
  logic                     rst_n;

  logic                     ep_up;
  logic                     queue_up;
  logic                     core_idle;
  logic                     ends_only;
  logic        [FREE_W-1:0] queue_free;
  logic                     slice_valid;
  cmd_t                     slice_cmd;

  int unsigned              fill;
  int unsigned              down_left;
  int unsigned              busy_longest;
  int unsigned              busy_left;
  int                       send_percent;
  int                       pop_percent;
  int                       pause_percent;
  int                       loss_permille;
  int                       reset_permille;
  int                       stream_percent;
  int unsigned              pause_left;
  bit                       hold_traffic;
  bit                       sexpect_next;
  cmd_t                     script            [$];
  int unsigned              held_ends;
  int unsigned              flags;
  int unsigned              lone_ends;
  int unsigned              merged;
  int unsigned              drops;
  int unsigned              skipped;
  int unsigned              lone_through_ends;
  int unsigned              lone_beside_held;
  int unsigned              longest_wait;
  int unsigned              undrained;

  always #1 clk = !clk;

  fv_ep_commit #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ep_up_i      (ep_up),
      .queue_up_i   (queue_up),
      .core_idle_i  (core_idle),
      .ends_only_i  (ends_only),
      .queue_free_i (queue_free),
      .slice_valid_i(slice_valid),
      .slice_cmd_i  (slice_cmd)
  );

  // Build one entry, with a stray commit bit that the stage must overwrite
  function automatic cmd_t entry(input cmd_e cmd, input logic [CMD_ARG_W-1:0] arg);
    cmd_t value;
    value.commit = 1'($urandom);
    value.cmd    = cmd;
    value.arg    = arg;
    return value;
  endfunction

  function automatic logic [CMD_ARG_W-1:0] random_arg();
    return CMD_ARG_W'({$urandom, $urandom});
  endfunction

  function automatic logic [CMD_ARG_W-1:0] end_arg(input bit good, input bit load_open);
    cmd_end_t value;
    value           = '0;
    value.good      = good;
    value.load_open = load_open;
    return CMD_ARG_W'(value);
  endfunction

  function automatic cmd_t random_end();
    return entry(CMD_END, end_arg($urandom_range(7) != 0, 1'($urandom)));
  endfunction

  // Tell whether only ENDs wait in the slicer
  function automatic bit script_ends_only();
    foreach (script[index]) begin
      if (script[index].cmd != CMD_END) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Queue the entries of one packet as the slicer sends them
  task automatic plan_packet();
    int unsigned count;
    int unsigned kind;
    kind = $urandom_range(9);
    case (kind)
      0, 1, 2, 3: begin
        if ($urandom_range(1) == 0) begin
          script.push_back(entry(CMD_START, random_arg()));
        end
        count = $urandom_range(6);
        repeat (count) begin
          script.push_back(entry(($urandom_range(3) == 0) ? CMD_PACK : CMD_SHIFT, random_arg()));
        end
        script.push_back(random_end());
      end
      4: begin
        count = $urandom_range(4, 1);
        repeat (count) begin
          script.push_back(random_end());
        end
      end
      5: begin
        script.push_back(entry(CMD_SIGN, random_arg()));
        script.push_back(entry(CMD_SEXPECT, random_arg()));
      end
      6: begin
        script.push_back(entry(CMD_WRAP, random_arg()));
        count = $urandom_range(3);
        repeat (count) begin
          script.push_back(entry(CMD_WDATA, random_arg()));
        end
      end
      7: script.push_back(entry(($urandom_range(1) == 0) ? CMD_CFG : CMD_STATUS, random_arg()));
      8: script.push_back(entry(($urandom_range(1) == 0) ? CMD_LAUNCH : CMD_UNLOAD, random_arg()));
      default: script.push_back(entry(CMD_ABORT, random_arg()));
    endcase
  endtask

  // Model the command queue's free count, registered like the endpoint's
  always @(posedge clk) begin
    if (!rst_n || !queue_up) begin
      fill <= 0;
    end else begin
      fill <= fill + int'(u_harness.queue_valid) -
          int'(fill != 0 && $urandom_range(99) < pop_percent);
    end
  end

  assign queue_free = FREE_W'(QUEUE_DEPTH - fill);

  // Drive the slicer side, the up flags and the core side's idle flag at the falling edge
  always @(negedge clk) begin
    int unsigned draw;
    if (!rst_n) begin
      slice_valid = 1'b0;
      ends_only = 1'b1;
      ep_up = 1'b0;
      queue_up = 1'b0;
      down_left = 2;
      sexpect_next = 1'b0;
      script.delete();
    end else begin

      // Drop the queue, or the endpoint alone, now and then
      if (down_left > 0) begin
        down_left--;
        if (down_left == 0) begin
          queue_up = 1'b1;
          ep_up = 1'b1;
        end
      end else if (!hold_traffic && $urandom_range(999) < loss_permille) begin
        ep_up = 1'b0;
        queue_up = $urandom_range(1) == 0;
        down_left = $urandom_range(10, 1);
      end

      // Lose the open packet while down, as the slicer drops its entries
      if (!ep_up || !queue_up) begin
        script.delete();
        sexpect_next = 1'b0;
      end

      // Send the next entry when the queue has room, a SEXPECT always right behind its SIGN
      slice_valid = 1'b0;
      if (pause_left > 0) begin
        pause_left--;
      end else if (!hold_traffic && script.size() == 0 && $urandom_range(99) < send_percent) begin
        plan_packet();
      end

      // Let the ENDs of other groups' packets arrive, also while the round drains
      if (script.size() == 0 && !sexpect_next && $urandom_range(99) < stream_percent) begin
        script.push_back(entry(CMD_END, end_arg($urandom_range(9) != 0, $urandom_range(3) != 0)));
      end
      draw = $urandom_range(99);
      if (sexpect_next) begin
        slice_valid = 1'b1;
      end else if (script.size() != 0 && pause_left == 0 && queue_up &&
                   (fill + 2 <= QUEUE_DEPTH) && draw < send_percent) begin
        slice_valid = 1'b1;
        if ($urandom_range(99) < pause_percent) begin
          pause_left = $urandom_range(PAUSE_LONGEST, 2);
        end
      end
      if (slice_valid) begin
        slice_cmd = script.pop_front();
        sexpect_next = slice_cmd.cmd == CMD_SIGN;
        draw = $urandom_range(99);
        if (slice_cmd.cmd == CMD_END && slice_cmd.arg[1] && draw < 5 * pause_percent) begin
          pause_left = $urandom_range(PAUSE_LONGEST, 2);
        end
      end else begin
        slice_cmd = entry(cmd_e'($urandom_range(12)), random_arg());
      end
      ends_only = script_ends_only() && $urandom_range(9) != 0;

      // Keep the core side busy for a while after each pop, as its buffer would
      if (fill != 0 && $urandom_range(1) == 0) begin
        busy_left = $urandom_range(busy_longest);
      end else if (busy_left > 0) begin
        busy_left--;
      end
      core_idle = busy_left == 0;
    end
  end

  // Count the commits and the longest wait
  always @(posedge clk) begin
    if (rst_n) begin
      held_ends += int'(u_harness.held_end && u_harness.up);
      flags += int'(u_harness.queue_valid && u_harness.queue_cmd.commit);
      lone_ends += int'(u_harness.lone);
      merged += int'(u_harness.commit_out && u_harness.held_q > 2'd1);
      drops += int'(u_harness.dropped);
      skipped += int'(u_harness.skipped_end);
      lone_through_ends += int'(u_harness.lone && u_harness.ends_in_wait_q);
      lone_beside_held += int'(u_harness.lone && u_harness.held_end);
      if (int'(u_harness.wait_q) > longest_wait) begin
        longest_wait = int'(u_harness.wait_q);
      end
    end
  end

  // Report harness failures and traffic
  function automatic int unsigned property_failures();
    return u_harness.failures + undrained;
  endfunction

  function automatic string round_counts();
    return $sformatf(
        "%0d held ENDs, %0d skipped, %0d commit flags, %0d lone ENDs (%0d after ENDs in the wait, %0d beside a held END), %0d merged, %0d dropped, longest wait %0d cycles",
        held_ends,
        skipped,
        flags,
        lone_ends,
        lone_through_ends,
        lone_beside_held,
        merged,
        drops,
        longest_wait
    );
  endfunction

  `include "fv_rounds.svh"

  // Send entries for a while, then keep both up and the queue draining until no commit is held
  task automatic run_round(input int unsigned cycles);
    int unsigned waited;
    hold_traffic = 1'b0;
    repeat (cycles) @(negedge clk);
    hold_traffic = 1'b1;
    waited = 0;
    while ((u_harness.held_q != '0 || script.size() != 0 || down_left != 0) &&
           waited < DRAIN_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (u_harness.held_q != '0) begin
      $display("[%0t] commit still held after %0d cycles", $time, waited);
      undrained++;
    end
  endtask

  // Reset in mid-traffic, now and then
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && !hold_traffic && $urandom_range(999) < reset_permille) begin
        rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n = 1'b1;
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    ep_up = 1'b0;
    queue_up = 1'b0;
    core_idle = 1'b1;
    ends_only = 1'b1;
    slice_valid = 1'b0;
    slice_cmd = '0;
    hold_traffic = 1'b1;
    pause_left = 0;
    busy_left = 0;
    busy_longest = 6;
    send_percent = 60;
    pop_percent = 50;
    pause_percent = 0;
    loss_permille = 0;
    reset_permille = 0;
    stream_percent = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Carry the commits on a busy queue
    $display("[%0t] round: busy queue", $time);
    run_round(ROUND_CYCLES);
    finish_round("busy queue");

    // Pause the slicer so that held commits leave as lone ENDs
    $display("[%0t] round: slicer pauses", $time);
    pause_percent = 8;
    pop_percent   = 80;
    run_round(ROUND_CYCLES);
    finish_round("slicer pauses");

    // Take the endpoint and queue down, and reset, in mid-traffic
    $display("[%0t] round: losses and resets", $time);
    loss_permille  = 5;
    reset_permille = 1;
    busy_longest   = 12;
    run_round(ROUND_CYCLES);
    finish_round("losses and resets");

    // Stream other groups' ENDs past held commits, so that held and skipped ENDs meet the wait
    $display("[%0t] round: other groups' ENDs", $time);
    stream_percent = 40;
    run_round(ROUND_CYCLES);
    finish_round("other groups' ENDs");

    finish_test();
  end

endmodule
