// Fabric root fork property testbench

`timescale 1ns / 1ps

module tb_fv_fab_root
  import ctm_pkg::*;
;

  localparam int unsigned WIDE = NUM_BRANCHES;
  localparam int unsigned NARROW = 3;
  localparam int unsigned NARROW_HOPS = 2;
  localparam int unsigned NARROW_DEPTH = 2;
  localparam int unsigned ROUND_CYCLES = 4000;
  localparam int unsigned MARK_PERIOD = 200;

  logic                                      clk = 1'b0;
  logic                                      rst_n;

  logic                                      wide_valid;
  fwd_t                                      wide_word;
  logic                                      narrow_valid;
  logic                                      wide_hold = 1'b0;
  logic                                      narrow_hold = 1'b0;
  fwd_t                                      narrow_word;
  logic        [  WIDE-1:0][       HOPS-1:0] wide_mask;
  logic        [NARROW-1:0][NARROW_HOPS-1:0] narrow_mask;
  logic        [  WIDE-1:0]                  wide_credit;
  logic        [NARROW-1:0]                  narrow_credit;
  logic                                      mark;
  int                                        send_percent;
  int                                        credit_percent;
  int                                        slow_branch;
  int                                        slow_percent;
  int unsigned                               wide_held          [  WIDE];
  int unsigned                               narrow_held        [NARROW];
  int unsigned                               words;

  always #1 clk = !clk;

  // Build the product size and a small size
  fv_fab_root #(
      .BRANCHES(WIDE),
      .HOPS    (HOPS),
      .DEPTH   (4)
  ) u_wide (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .in_valid_i      (wide_valid),
      .in_i            (wide_word),
      .in_branch_mask_i(wide_mask),
      .branch_credit_i (wide_credit),
      .mark_i          (mark)
  );

  fv_fab_root #(
      .BRANCHES(NARROW),
      .HOPS    (NARROW_HOPS),
      .DEPTH   (NARROW_DEPTH)
  ) u_narrow (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .in_valid_i      (narrow_valid),
      .in_i            (narrow_word),
      .in_branch_mask_i(narrow_mask),
      .branch_credit_i (narrow_credit),
      .mark_i          (mark)
  );

  // Pick a credit return, slower on one branch
  function automatic logic return_credit(input int branch, input int unsigned held);
    int percent;
    percent = (branch == slow_branch) ? slow_percent : credit_percent;
    return rst_n && held != 0 && ($urandom_range(99) < percent);
  endfunction

  // Draw a word, a quarter of them mask words
  function automatic fwd_t random_word();
    fwd_t word;
    word = fwd_t'({$urandom, $urandom});
    word.mask = ($urandom_range(3) == 0);
    return word;
  endfunction

  // Offer words, held while stalled, and return credits at random
  always @(negedge clk) begin
    if (!wide_hold) begin
      wide_valid = rst_n && ($urandom_range(99) < send_percent);
      wide_word  = random_word();
    end
    if (!narrow_hold) begin
      narrow_valid = rst_n && ($urandom_range(99) < send_percent);
      narrow_word  = random_word();
    end
    wide_mask = {$urandom, $urandom, $urandom, $urandom, $urandom};
    narrow_mask = NARROW * NARROW_HOPS'($urandom);
    mark = ($urandom_range(15) == 0);
    for (int b = 0; b < WIDE; b++) begin
      wide_credit[b] = return_credit(b, wide_held[b]);
    end
    for (int b = 0; b < NARROW; b++) begin
      narrow_credit[b] = return_credit(b, narrow_held[b]);
    end
  end

  // Track the offers still waiting and the words each branch holds
  always @(posedge clk) begin
    wide_hold   = rst_n && wide_valid && !u_wide.in_ready;
    narrow_hold = rst_n && narrow_valid && !u_narrow.in_ready;
    if (!rst_n) begin
      wide_held   = '{default: 0};
      narrow_held = '{default: 0};
    end else begin
      for (int b = 0; b < WIDE; b++) begin
        wide_held[b] = wide_held[b] + 32'(u_wide.branch_valid[b]) - 32'(wide_credit[b]);
      end
      for (int b = 0; b < NARROW; b++) begin
        narrow_held[b] = narrow_held[b] + 32'(u_narrow.branch_valid[b]) - 32'(narrow_credit[b]);
      end
      if (u_wide.accept) begin
        words++;
      end
    end
  end

  // Report harness failures and traffic
  function automatic int unsigned property_failures();
    return u_wide.failures + u_narrow.failures;
  endfunction

  function automatic string round_counts();
    return $sformatf("%0d words", words);
  endfunction

  `include "fv_rounds.svh"

  // Reset between marked words
  task automatic run_marked(input int unsigned cycles);
    for (int part = 0; part < cycles / MARK_PERIOD; part++) begin
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      repeat (MARK_PERIOD) @(negedge clk);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    wide_valid = 1'b0;
    wide_word = '0;
    narrow_valid = 1'b0;
    narrow_word = '0;
    wide_mask = '0;
    narrow_mask = '0;
    wide_credit = '0;
    narrow_credit = '0;
    mark = 1'b0;
    slow_branch = -1;
    slow_percent = 0;
    repeat (4) @(negedge clk);

    // Run free flow, then stall one branch at a time
    send_percent   = 90;
    credit_percent = 90;
    run_marked(ROUND_CYCLES);
    finish_round("free flow");

    for (int b = 0; b < NARROW; b++) begin
      slow_branch  = b;
      slow_percent = 5;
      run_marked(ROUND_CYCLES / 2);
      finish_round($sformatf("branch %0d stalled", b));
    end

    slow_branch = WIDE - 1;
    run_marked(ROUND_CYCLES / 2);
    finish_round("last branch stalled");

    // Stall every branch at random
    slow_branch = -1;
    credit_percent = 20;
    run_marked(ROUND_CYCLES);
    finish_round("every branch slow");

    finish_test();
  end

endmodule
