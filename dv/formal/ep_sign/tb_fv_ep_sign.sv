// SIGN ownership property testbench

`timescale 1ns / 1ps

module tb_fv_ep_sign
  import ctm_pkg::*;
;

  localparam int unsigned ROUND_CYCLES = 20_000;
  localparam int unsigned DRAIN_CYCLES = 400;

  logic               clk = 1'b0;
  logic               rst_n;

  logic               ep_up;
  logic               commands_idle;
  logic               query_valid;
  logic               query_sign;
  logic               query_check;
  logic               query_report;
  logic               clear;
  logic               missed_in;
  logic        [15:0] dropped_in;
  logic               core_valid;
  rsp_t               core_word;
  logic               rsp_ready;

  int                 push_percent;
  int                 loss_permille;
  int                 torn_percent;
  int                 stall_percent;
  int                 reset_permille;
  int unsigned        down_left;
  bit                 going_down;
  bit                 hold_traffic;
  int unsigned        answers;
  int unsigned        drops;
  int unsigned        misses;
  int unsigned        losses;
  int unsigned        cuts;
  int unsigned        undrained;

  always #1 clk = !clk;

  fv_ep_sign u_harness (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ep_up_i        (ep_up),
      .commands_idle_i(commands_idle),
      .query_valid_i  (query_valid),
      .query_sign_i   (query_sign),
      .query_check_i  (query_check),
      .query_report_i (query_report),
      .clear_i        (clear),
      .missed_i       (missed_in),
      .dropped_i      (dropped_in),
      .core_valid_i   (core_valid),
      .core_i         (core_word),
      .rsp_ready_i    (rsp_ready)
  );

  // Build the next word that the core side owes, or a chunk of unload data
  function automatic rsp_t owed_word(output bit offer);
    core_rsp_hdr_t       header;
    rsp_t                word;
    logic          [2:0] entry;
    entry  = u_harness.core_q;
    word   = '0;
    header = '0;
    offer  = 1'b1;
    if (u_harness.core_mid_q) begin
      word.data = $urandom;
      if (u_harness.core_left_q == 3'd1) begin
        word.last = 1'b1;
      end else if (!u_harness.core_exact_q) begin
        word.last = $urandom_range(2) == 0;
      end
    end else if (u_harness.core_pending && $urandom_range(9) != 0) begin
      header.tag = 8'(entry);
      if (u_harness.sign_q[entry]) begin
        header.ptype = PKT_SIGN_RSP;
        case ($urandom_range(
            3
        ))
          0: header.code = SIGN_PASS;
          1: header.code = SIGN_FAIL;
          2: header.code = SIGN_VOID;
          default: header.code = SIGN_UNCHECKED;
        endcase
      end else begin
        header.ptype = PKT_STATUS_RSP;
      end
      word.data = word_t'(header);
    end else if ($urandom_range(7) == 0) begin
      header.ptype = PKT_UNLOAD_DATA;
      header.final_chunk = 1'($urandom);
      word.data = word_t'(header);
    end else begin
      offer = 1'b0;
    end
    return word;
  endfunction

  // Tear a word as a core reset can, into any type, tag and framing. An owed word may also come
  // whole, which the unit must not count either, because the domain is lost at the next edge.
  function automatic rsp_t torn_word(input rsp_t word, input bit owed);
    core_rsp_hdr_t header;
    if (owed && $urandom_range(3) == 0) begin
      return word;
    end
    word.data = $urandom;
    word.last = 1'($urandom);
    if (!u_harness.core_mid_q && $urandom_range(3) != 0) begin
      header = core_rsp_hdr_t'($urandom);
      case ($urandom_range(4))
        0: header.ptype = PKT_STATUS_RSP;
        1: header.ptype = PKT_SIGN_RSP;
        2: header.ptype = PKT_UNLOAD_DATA;
        3: header.ptype = PKT_WRAP_DATA;
        default: ;
      endcase
      if ($urandom_range(1) == 0) begin
        header.tag = 8'(u_harness.core_q + 3'($urandom_range(1)));
      end
      word.data = word_t'(header);
    end
    return word;
  endfunction

  // Drive every input at the falling edge
  always @(negedge clk) begin
    bit offer;
    if (!rst_n) begin
      ep_up = 1'b0;
      core_valid = 1'b0;
      query_valid = 1'b0;
      going_down = 1'b0;
      down_left = 2;
    end else begin

      // Lose the domain now and then, for at least two cycles
      if (going_down) begin
        ep_up = 1'b0;
        going_down = 1'b0;
        down_left = $urandom_range(12, 2);
        losses++;
      end else if (!ep_up) begin
        if (down_left > 1) begin
          down_left--;
        end else begin
          ep_up = 1'b1;
        end
      end else if (!hold_traffic && $urandom_range(999) < loss_permille) begin
        going_down = 1'b1;
      end

      // Offer the owed core word, or a torn word just before a loss
      core_word  = owed_word(offer);
      core_valid = ep_up && offer && ($urandom_range(99) >= stall_percent);
      if (ep_up && going_down && $urandom_range(99) < torn_percent) begin
        core_valid = 1'b1;
        core_word  = torn_word(core_word, offer);
      end

      // Push queries, and owned SIGNs more often than status queries
      query_valid  = !hold_traffic && ($urandom_range(99) < push_percent);
      query_sign   = $urandom_range(3) != 0;
      query_check  = 1'($urandom);
      query_report = 1'($urandom);
      if (query_sign && !query_check && !query_report) begin
        query_report = 1'b1;
      end
    end
    commands_idle = $urandom_range(3) != 0;
    clear = $urandom_range(99) == 0;
    missed_in = 1'($urandom);
    dropped_in = 16'($urandom);
    rsp_ready = $urandom_range(99) >= stall_percent;
  end

  // Count the endings
  always @(posedge clk) begin
    if (rst_n) begin
      answers += int'(u_harness.answer);
      drops += int'(u_harness.drop);
      misses += int'(u_harness.missed);
      cuts += int'(u_harness.cut);
    end
  end

  // Report harness failures and traffic
  function automatic int unsigned property_failures();
    return u_harness.failures + undrained;
  endfunction

  function automatic string round_counts();
    return $sformatf(
        "%0d SIGN answers, %0d dropped completions, %0d missed checks, %0d losses, %0d cut completions",
        answers,
        drops,
        misses,
        losses,
        cuts
    );
  endfunction

  `include "fv_rounds.svh"

  // Push queries for a while, then keep the domain up until every query has ended
  task automatic run_round(input int unsigned cycles);
    int unsigned waited;
    hold_traffic = 1'b0;
    repeat (cycles) @(negedge clk);
    hold_traffic = 1'b1;
    waited = 0;
    while (u_harness.held != '0 && waited < DRAIN_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (u_harness.held != '0) begin
      $display("[%0t] %0d queries still owned after %0d cycles", $time, u_harness.held, waited);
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
    core_valid = 1'b0;
    core_word = '0;
    query_valid = 1'b0;
    query_sign = 1'b0;
    query_check = 1'b0;
    query_report = 1'b0;
    hold_traffic = 1'b1;
    push_percent = 30;
    loss_permille = 0;
    torn_percent = 0;
    stall_percent = 10;
    reset_permille = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Answer every query with the domain up
    run_round(ROUND_CYCLES);
    finish_round("domain up");

    // Lose the domain with queries outstanding
    loss_permille = 20;
    run_round(ROUND_CYCLES);
    finish_round("domain losses");

    // Tear the words at each loss, stall both sides and reset now and then
    torn_percent   = 70;
    stall_percent  = 40;
    push_percent   = 60;
    reset_permille = 3;
    run_round(ROUND_CYCLES);
    finish_round("torn words, stalls and resets");

    finish_test();
  end

endmodule
