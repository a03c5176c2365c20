// Shift control property testbench

`timescale 1ns / 1ps

module tb_fv_ep_shift
  import ctm_pkg::*;
;

  localparam int unsigned SIZES = 2;
  localparam int unsigned WIDE = 0;
  localparam int unsigned SMALL = 1;
  localparam int unsigned PATTERNS = 300;
  localparam int unsigned LENGTH_MAX = 40;
  localparam int unsigned DIVIDER_MAX = 3;
  localparam int unsigned UNLOAD_MAX = 20;
  localparam int unsigned SMALL_LENGTH_MAX = 6;
  localparam int unsigned SMALL_DIVIDER_MAX = 2;
  localparam int unsigned SMALL_UNLOAD_MAX = 3;

  logic                    clk = 1'b0;
  logic                    rst_n;

  logic                    flush;
  logic        [SIZES-1:0] push;
  cmd_t        [SIZES-1:0] push_cmd;
  logic        [SIZES-1:0] hold;
  logic        [SIZES-1:0] unload_room;
  logic        [SIZES-1:0] cc_ack;
  logic        [CHANS-1:0] scan_out;
  logic        [SIZES-1:0] taken;
  logic        [SIZES-1:0] cc_req;
  logic        [SIZES-1:0] pulse;
  logic        [SIZES-1:0] stall;
  logic        [SIZES-1:0] joint;
  logic        [SIZES-1:0] commit_pending;
  int                      push_percent;
  int                      flush_percent;
  int                      hold_percent;
  int unsigned             pulses;
  int unsigned             stalls;
  int unsigned             joint_commits;
  cmd_t                    commands       [SIZES][$];

  always #1 clk = !clk;

  // Build the endpoint size and the proof size
  fv_ep_shift #(
      .CHANS      (CHANS),
      .QUEUE_DEPTH(16),
      .LENGTH_MAX (LENGTH_MAX),
      .DIVIDER_MAX(DIVIDER_MAX),
      .UNLOAD_MAX (UNLOAD_MAX)
  ) u_wide (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .push_i       (push[WIDE]),
      .push_cmd_i   (push_cmd[WIDE]),
      .hold_i       (hold[WIDE]),
      .unload_room_i(unload_room[WIDE]),
      .cc_ack_i     (cc_ack[WIDE]),
      .scan_out_i   (scan_out)
  );

  fv_ep_shift #(
      .CHANS      (2),
      .QUEUE_DEPTH(4)
  ) u_small (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .push_i       (push[SMALL]),
      .push_cmd_i   (push_cmd[SMALL]),
      .hold_i       (hold[SMALL]),
      .unload_room_i(unload_room[SMALL]),
      .cc_ack_i     (cc_ack[SMALL]),
      .scan_out_i   (scan_out[1:0])
  );

  assign taken  = {u_small.push, u_wide.push};
  assign cc_req = {u_small.cc_req, u_wide.cc_req};
  assign pulse  = {u_small.pulse, u_wide.pulse};
  assign stall  = {u_small.stall, u_wide.stall};
  assign joint  = {u_small.commit && u_small.sample, u_wide.commit && u_wide.sample};

  // Build one command
  function automatic cmd_t make_cmd(input cmd_e kind, input logic [CMD_ARG_W-1:0] arg);
    cmd_t cmd;
    cmd.commit = 1'b0;
    cmd.cmd = kind;
    cmd.arg = arg;
    return cmd;
  endfunction

  // Queue one command, marked with the commit of a good END ahead of it as the slicer does
  function automatic void add_command(input int size, input cmd_t cmd);
    cmd.commit = commit_pending[size];
    commit_pending[size] = 1'b0;
    commands[size].push_back(cmd);
  endfunction

  // End a packet with a good CRC, which queues no entry
  function automatic void end_packet(input int size);
    commit_pending[size] = 1'b1;
  endfunction

  // Append one pattern with its data over one or more packets, ended by a launch, an unload or an
  // abort
  task automatic add_pattern(input int size);
    cmd_start_t  start_arg;
    cmd_unload_t unload_arg;
    int unsigned lanes;
    int unsigned entries;
    int unsigned divider_max;
    cmd_e        kind;
    divider_max = (size == WIDE) ? DIVIDER_MAX : SMALL_DIVIDER_MAX;
    start_arg = '0;
    start_arg.length = 16'($urandom_range((size == WIDE) ? LENGTH_MAX : SMALL_LENGTH_MAX, 1));
    start_arg.divider = 8'($urandom_range(divider_max));
    start_arg.chains = 5'($urandom_range(16, 1));
    start_arg.mode = resp_mode_e'($urandom_range(3));
    start_arg.pattern_id = 16'($urandom);
    lanes = shift_lanes(start_arg.chains);
    entries = start_arg.length / lanes;
    add_command(size, make_cmd(CMD_START, CMD_ARG_W'(start_arg)));
    for (int e = 0; e < entries; e++) begin
      if ($urandom_range(5) == 0) begin
        end_packet(size);
      end
      kind = (lanes == 1) ? CMD_SHIFT : CMD_PACK;
      add_command(size, make_cmd(kind, CMD_ARG_W'({$urandom, $urandom})));
    end

    // Send the cycles that fill no whole entry one at a time, as the slicer does
    for (int c = 0; c < start_arg.length % lanes; c++) begin
      if ($urandom_range(5) == 0) begin
        end_packet(size);
      end
      add_command(size, make_cmd(CMD_SHIFT, CMD_ARG_W'({$urandom, $urandom})));
    end

    // End the pattern, sometimes after the packet of its last data has closed
    if ($urandom_range(3) == 0) begin
      end_packet(size);
    end
    case ($urandom_range(
        9
    ))
      0: add_command(size, make_cmd(CMD_ABORT, '0));
      1: add_command(size, make_cmd(CMD_END, '0));
      2: begin
        unload_arg = '0;
        unload_arg.cycles = 16'($urandom_range((size == WIDE) ? UNLOAD_MAX : SMALL_UNLOAD_MAX));
        unload_arg.divider = 8'($urandom_range(divider_max));
        add_command(size, make_cmd(CMD_UNLOAD, CMD_ARG_W'(unload_arg)));
      end
      default: begin
        end_packet(size);
        add_command(size, make_cmd(CMD_LAUNCH, CMD_ARG_W'($urandom_range(3, 1))));
      end
    endcase
  endtask

  // Push the program at random, answer launches and flush now and then
  always @(negedge clk) begin
    flush = rst_n && ($urandom_range(999) < flush_percent);
    scan_out = CHANS'($urandom);
    for (int s = 0; s < SIZES; s++) begin
      push[s] = rst_n && commands[s].size() != 0 && ($urandom_range(99) < push_percent);
      push_cmd[s] = (commands[s].size() != 0) ? commands[s][0] : '0;
      hold[s] = ($urandom_range(99) < hold_percent);
      unload_room[s] = ($urandom_range(3) != 0);
      if (cc_req[s] != cc_ack[s] && $urandom_range(3) == 0) begin
        cc_ack[s] = cc_req[s];
      end
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < SIZES; s++) begin
      if (taken[s]) begin
        void'(commands[s].pop_front());
      end
    end
    if (pulse[WIDE]) begin
      pulses++;
    end
    if (stall[WIDE]) begin
      stalls++;
    end
    if (joint[WIDE]) begin
      joint_commits++;
    end
  end

  // Report harness failures and traffic
  function automatic int unsigned property_failures();
    return u_wide.failures + u_small.failures;
  endfunction

  function automatic string round_counts();
    return $sformatf("%0d pulses, %0d stalls, %0d commits with a sample", pulses, stalls,
                     joint_commits);
  endfunction

  `include "fv_rounds.svh"

  // Run patterns until both queues have drained
  task automatic run_patterns(input int count);
    for (int p = 0; p < count; p++) begin
      add_pattern(WIDE);
      add_pattern(SMALL);
    end
    wait (commands[WIDE].size() == 0 && commands[SMALL].size() == 0);
    repeat (200) @(negedge clk);
  endtask

  initial begin
    rst_n = 1'b0;
    flush = 1'b0;
    push = '0;
    push_cmd = '0;
    hold = '0;
    commit_pending = '0;
    unload_room = '0;
    cc_ack = '0;
    scan_out = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Feed fast, slowly, with the head held back, and with flushes
    push_percent = 90;
    flush_percent = 0;
    hold_percent = 0;
    run_patterns(PATTERNS);
    finish_round("queue fed fast");

    push_percent = 15;
    run_patterns(PATTERNS);
    finish_round("queue fed slowly");

    push_percent = 90;
    hold_percent = 20;
    run_patterns(PATTERNS);
    finish_round("head held back");

    push_percent  = 60;
    hold_percent  = 5;
    flush_percent = 5;
    run_patterns(PATTERNS);
    finish_round("flushes in mid-pattern");

    finish_test();
  end

endmodule
