// Return merge property testbench

`timescale 1ns / 1ps

module tb_fv_fab_merge
  import ctm_pkg::*;
;

  localparam int unsigned WIDE = 8;
  localparam int unsigned NARROW = 3;
  localparam int unsigned ROUND_CYCLES = 4000;
  localparam int unsigned PACKET_MAX = RSP_MAX - 1;
  localparam int unsigned SOURCES = WIDE + NARROW;

  logic                      clk = 1'b0;
  logic                      rst_n;

  logic        [SOURCES-1:0] valid;
  rsp_t        [SOURCES-1:0] rsp;
  logic        [SOURCES-1:0] granted;
  logic                      ready;
  int                        start_percent;
  int                        gap_percent;
  int                        ready_percent;
  int unsigned               words_left    [SOURCES];
  int unsigned               beats;

  always #1 clk = !clk;

  // Build the root size and a size that is no power of two
  fv_fab_merge #(
      .INPUTS(WIDE)
  ) u_wide (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .rsp_i  (rsp),
      .ready_i(ready)
  );

  fv_fab_merge #(
      .INPUTS(NARROW)
  ) u_narrow (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid[SOURCES-1:WIDE]),
      .rsp_i  (rsp[SOURCES-1:WIDE]),
      .ready_i(ready)
  );

  // Offer packets of 1 to 7 words with gaps, holding each word until it is taken
  assign granted = {u_narrow.ready, u_wide.ready};

  always @(posedge clk) begin
    ready <= ($urandom_range(99) < ready_percent);
    for (int i = 0; i < SOURCES; i++) begin
      logic taken;
      taken = valid[i] && granted[i];
      if (valid[i] && !taken) begin
        continue;
      end
      if (taken && rsp[i].last) begin
        words_left[i] = 0;
      end else if (taken) begin
        words_left[i]--;
      end
      if (words_left[i] == 0 && $urandom_range(99) < start_percent) begin
        words_left[i] = $urandom_range(PACKET_MAX, 1);
      end
      valid[i] <= words_left[i] != 0 && $urandom_range(99) >= gap_percent;
      rsp[i].data <= $urandom;
      rsp[i].last <= words_left[i] == 1;
    end
  end

  // Count beats of the wide merge
  always @(posedge clk) begin
    if (rst_n && u_wide.beat) begin
      beats++;
    end
  end

  // Report harness failures and traffic
  function automatic int unsigned property_failures();
    return u_wide.failures + u_narrow.failures;
  endfunction

  function automatic string round_counts();
    return $sformatf("%0d beats", beats);
  endfunction

  `include "fv_rounds.svh"

  initial begin
    rst_n = 1'b0;
    valid = '0;
    rsp   = '0;
    ready = 1'b0;
    for (int i = 0; i < SOURCES; i++) begin
      words_left[i] = 0;
    end

    // Run light, heavy and backpressured traffic
    start_percent = 10;
    gap_percent   = 20;
    ready_percent = 90;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (ROUND_CYCLES) @(posedge clk);
    finish_round("light traffic");

    start_percent = 90;
    gap_percent   = 5;
    repeat (ROUND_CYCLES) @(posedge clk);
    finish_round("every input busy");

    ready_percent = 30;
    gap_percent   = 40;
    repeat (ROUND_CYCLES) @(posedge clk);
    finish_round("backpressure and gaps");

    // Reset in mid-packet, then clear the sources
    for (int round = 0; round < 8; round++) begin
      repeat ($urandom_range(60, 5)) @(posedge clk);
      rst_n = 1'b0;
      @(posedge clk);
      for (int i = 0; i < SOURCES; i++) begin
        words_left[i] = 0;
      end
      valid = '0;
      rst_n = 1'b1;
    end
    repeat (200) @(posedge clk);
    finish_round("resets in mid-packet");

    finish_test();
  end

endmodule
