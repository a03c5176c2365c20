// Acknowledgment chain property testbench

`timescale 1ns / 1ps

module tb_fv_fab_ack
  import ctm_pkg::*;
;

  localparam int unsigned LONG_BRANCHES = 2;
  localparam int unsigned SHORT_HOPS = 3;
  localparam int unsigned LONG_EPS = LONG_BRANCHES * HOPS;
  localparam int unsigned WRITES = 300;
  localparam int unsigned ANSWER_DELAY_MAX = 12;

  logic                         clk = 1'b0;
  logic                         rst_n;

  ack_t        [  LONG_EPS-1:0] long_ack;
  ack_t        [SHORT_HOPS-1:0] short_ack;
  logic        [           7:0] tag;
  int                           miss_percent;
  int unsigned                  complete;
  int unsigned                  incomplete;

  always #1 clk = !clk;

  // Build two branches of full length and one short branch
  fv_fab_ack #(
      .BRANCHES(LONG_BRANCHES),
      .HOPS    (HOPS)
  ) u_long (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .ep_ack_i(long_ack)
  );

  fv_fab_ack #(
      .BRANCHES(1),
      .HOPS    (SHORT_HOPS)
  ) u_short (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .ep_ack_i(short_ack)
  );

  // Take the write's tag after a delay, then answer done or missed
  task automatic answer(input int unsigned endpoint, input logic [7:0] new_tag,
                        input bit short_chain);
    ack_t ack;
    repeat ($urandom_range(ANSWER_DELAY_MAX)) @(negedge clk);
    ack = '0;
    ack.tag = new_tag;
    if (short_chain) begin
      short_ack[endpoint] = ack;
    end else begin
      long_ack[endpoint] = ack;
    end
    repeat ($urandom_range(ANSWER_DELAY_MAX)) @(negedge clk);
    ack.done = 1'b1;
    if ($urandom_range(99) < miss_percent) begin
      ack.missed = 8'd1;
      ack.first_valid = 1'b1;
      ack.first_missed = ep_id_t'(endpoint);
    end
    if (short_chain) begin
      short_ack[endpoint] = ack;
    end else begin
      long_ack[endpoint] = ack;
    end
  endtask

  // Report harness failures and traffic
  function automatic int unsigned property_failures();
    return u_long.failures + u_short.failures;
  endfunction

  function automatic string round_counts();
    return $sformatf("%0d branches complete, %0d incomplete", complete, incomplete);
  endfunction

  `include "fv_rounds.svh"

  // Run one write on every endpoint and wait for both chain heads
  task automatic write_once();
    tag = tag + 8'd1;
    for (int e = 0; e < LONG_EPS; e++) begin
      automatic int endpoint = e;
      fork
        answer(endpoint, tag, 1'b0);
      join_none
    end
    for (int e = 0; e < SHORT_HOPS; e++) begin
      automatic int endpoint = e;
      fork
        answer(endpoint, tag, 1'b1);
      join_none
    end
    wait fork;
    repeat (HOPS + 2) @(negedge clk);
    for (int b = 0; b < LONG_BRANCHES; b++) begin
      if (!u_long.branch_ack[b].done || u_long.branch_ack[b].tag != tag) begin
        $display("[%0t] write %0d not done on branch %0d", $time, tag, b);
        failed++;
      end else if (u_long.branch_ack[b].missed == 0) begin
        complete++;
      end else begin
        incomplete++;
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    long_ack = '0;
    short_ack = '0;
    tag = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Answer with few misses, then with many
    miss_percent = 3;
    repeat (WRITES) write_once();
    finish_round("few misses");

    miss_percent = 40;
    repeat (WRITES) write_once();
    finish_round("many misses");

    // Reset with answers in flight
    for (int round = 0; round < 8; round++) begin
      fork
        write_once();
        begin
          repeat ($urandom_range(20, 2)) @(negedge clk);
          rst_n = 1'b0;
          @(negedge clk);
          rst_n = 1'b1;
        end
      join
    end
    finish_round("resets with answers in flight");

    finish_test();
  end

endmodule
