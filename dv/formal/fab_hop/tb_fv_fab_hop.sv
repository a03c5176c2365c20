// Fabric hop property testbench

`timescale 1ns / 1ps

module tb_fv_fab_hop
  import ctm_pkg::*;
;

  localparam int unsigned DEPTH = 4;
  localparam int unsigned ROUND_CYCLES = 4000;
  localparam int unsigned HOPS = 2;

  logic                   clk = 1'b0;
  logic                   rst_n;

  logic        [HOPS-1:0] fwd_valid;
  fwd_t        [HOPS-1:0] fwd;
  logic        [HOPS-1:0] ep_ready;
  logic        [HOPS-1:0] next_credit;
  logic        [HOPS-1:0] mark;
  int                     send_percent;
  int                     ready_percent;
  int                     credit_percent;
  int unsigned            words;

  always #1 clk = !clk;

  // Build a hop inside the branch and one at its end
  fv_fab_hop #(
      .DEPTH(DEPTH),
      .LAST (1'b0)
  ) u_middle (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .fwd_valid_i  (fwd_valid[0]),
      .fwd_i        (fwd[0]),
      .ep_ready_i   (ep_ready[0]),
      .next_credit_i(next_credit[0]),
      .mark_i       (mark[0])
  );

  fv_fab_hop #(
      .DEPTH(DEPTH),
      .LAST (1'b1)
  ) u_end (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .fwd_valid_i  (fwd_valid[1]),
      .fwd_i        (fwd[1]),
      .ep_ready_i   (ep_ready[1]),
      .next_credit_i(next_credit[1]),
      .mark_i       (mark[1])
  );

  // Send against credits, take words and return next-hop credits at random
  always @(negedge clk) begin
    logic [HOPS-1:0] has_credit;
    logic [HOPS-1:0] next_holds;
    has_credit = {u_end.credit_q != 0, u_middle.credit_q != 0};
    next_holds = {u_end.next_held_q != 0, u_middle.next_held_q != 0};
    for (int h = 0; h < HOPS; h++) begin
      fwd_valid[h]   = rst_n && has_credit[h] && ($urandom_range(99) < send_percent);
      fwd[h]         = fwd_t'({$urandom, $urandom});
      ep_ready[h]    = ($urandom_range(99) < ready_percent);
      next_credit[h] = rst_n && next_holds[h] && ($urandom_range(99) < credit_percent);
      mark[h]        = ($urandom_range(15) == 0);
    end
  end

  // Count words that reach the middle hop's endpoint
  always @(posedge clk) begin
    if (rst_n && u_middle.seen[0]) begin
      words++;
    end
  end

  // Report harness failures and traffic
  function automatic int unsigned property_failures();
    return u_middle.failures + u_end.failures;
  endfunction

  function automatic string round_counts();
    return $sformatf("%0d words", words);
  endfunction

  `include "fv_rounds.svh"

  // Mark a new word after every few hundred cycles
  task automatic run_marked(input int unsigned cycles);
    for (int part = 0; part < cycles / 200; part++) begin
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      repeat (200) @(negedge clk);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    fwd_valid = '0;
    fwd = '0;
    ep_ready = '0;
    next_credit = '0;
    mark = '0;
    repeat (4) @(negedge clk);

    // Run free flow, slow endpoints and a slow next hop
    send_percent   = 90;
    ready_percent  = 90;
    credit_percent = 90;
    run_marked(ROUND_CYCLES);
    finish_round("free flow");

    ready_percent = 20;
    run_marked(ROUND_CYCLES);
    finish_round("slow endpoints");

    ready_percent  = 80;
    credit_percent = 10;
    run_marked(ROUND_CYCLES);
    finish_round("slow next hop");

    finish_test();
  end

endmodule
