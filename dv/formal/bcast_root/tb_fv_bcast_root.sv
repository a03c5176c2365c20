// Broadcast completion property testbench

`timescale 1ns / 1ps

module tb_fv_bcast_root
  import ctm_pkg::*;
;

  localparam int unsigned WIDE = 8;
  localparam int unsigned NARROW = 3;
  localparam int unsigned BRANCHES = WIDE + NARROW;
  localparam int unsigned WRITES = 400;
  localparam int unsigned REPORT_DELAY_MAX = 40;

  logic                       clk = 1'b0;
  logic                       rst_n;

  logic                       issue_wide;
  logic                       issue_narrow;
  logic        [         7:0] tag;
  ack_t        [BRANCHES-1:0] branch_ack;
  int unsigned                complete;
  int unsigned                incomplete;

  always #1 clk = !clk;

  // Build the root size and a size with unused lanes
  fv_bcast_root #(
      .BRANCHES(WIDE)
  ) u_wide (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .issue_i     (issue_wide),
      .tag_i       (tag),
      .branch_ack_i(branch_ack[WIDE-1:0])
  );

  fv_bcast_root #(
      .BRANCHES(NARROW)
  ) u_narrow (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .issue_i     (issue_narrow),
      .tag_i       (tag),
      .branch_ack_i(branch_ack[BRANCHES-1:WIDE])
  );

  // Show the old write, or the new one in progress, on one branch
  function automatic ack_t busy_ack(input logic [7:0] old_tag, input logic [7:0] new_tag);
    ack_t ack;
    ack = ack_t'({$urandom, $urandom});
    ack.missed = 8'($urandom_range(HOPS));
    if ($urandom_range(1)) begin
      ack.tag = old_tag;
    end else begin
      ack.tag  = new_tag;
      ack.done = 1'b0;
    end
    return ack;
  endfunction

  // Report one branch done after a random delay, with up to one missed endpoint per hop
  task automatic report(input int branch, input logic [7:0] old_tag, input logic [7:0] new_tag);
    ack_t ack;
    repeat ($urandom_range(
        REPORT_DELAY_MAX
    )) begin
      @(negedge clk);
      branch_ack[branch] = busy_ack(old_tag, new_tag);
    end
    ack.tag = new_tag;
    ack.done = 1'b1;
    ack.missed = ($urandom_range(15) == 0) ? 8'($urandom_range(HOPS)) : 8'd0;
    ack.first_valid = ack.missed != 0;
    ack.first_missed = ack.first_valid ? ep_id_t'($urandom) : ep_id_t'(0);
    @(negedge clk);
    branch_ack[branch] = ack;
  endtask

  // Report harness failures and traffic
  function automatic int unsigned property_failures();
    return u_wide.failures + u_narrow.failures;
  endfunction

  function automatic string round_counts();
    return $sformatf("%0d complete, %0d incomplete", complete, incomplete);
  endfunction

  `include "fv_rounds.svh"

  // Issue one write on both roots and report every branch
  task automatic write_once(input logic [7:0] new_tag);
    logic [7:0] old_tag;
    old_tag = tag;
    @(negedge clk);
    tag = new_tag;
    issue_wide = 1'b1;
    issue_narrow = 1'b1;
    @(negedge clk);
    issue_wide   = 1'b0;
    issue_narrow = 1'b0;
    for (int b = 0; b < BRANCHES; b++) begin
      automatic int branch = b;
      fork
        report(branch, old_tag, new_tag);
      join_none
    end
    wait fork;
    fork
      wait (u_wide.done);
      repeat (10) @(posedge clk);
    join_any
    fork
      wait (!u_wide.pending_q && !u_narrow.pending_q);
      repeat (10) @(posedge clk);
    join_any
    disable fork;
    if (u_wide.pending_q || u_narrow.pending_q) begin
      $display("[%0t] write %0d did not complete", $time, new_tag);
      failed++;
    end
    if (u_wide.result.missed == 0) begin
      complete++;
    end else begin
      incomplete++;
    end
  endtask

  initial begin
    rst_n = 1'b0;
    issue_wide = 1'b0;
    issue_narrow = 1'b0;
    tag = '0;
    branch_ack = '0;

    // Run writes with random reports
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    for (int write = 0; write < WRITES; write++) begin
      write_once(tag + 8'd1);
    end
    finish_round("writes");

    // Reset with a write outstanding, then write again at once
    for (int round = 0; round < 8; round++) begin
      @(negedge clk);
      tag = tag + 8'd1;
      issue_wide = 1'b1;
      issue_narrow = 1'b1;
      @(negedge clk);
      issue_wide   = 1'b0;
      issue_narrow = 1'b0;
      repeat ($urandom_range(5)) @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      write_once(tag + 8'd1);
    end
    finish_round("resets with a write outstanding");

    finish_test();
  end

endmodule
