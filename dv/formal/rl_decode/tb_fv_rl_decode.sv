// Run-length decoder property testbench

`timescale 1ns / 1ps

// One harness with its own random stream
module tb_fv_rl_decode_lane
  import ctm_pkg::*;
#(
    parameter int unsigned HISTORY = 4,
    parameter int unsigned COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input int   gap_percent,
    input int   stall_percent,
    input int   fault_percent
);

  localparam int unsigned COUNT_MAX = (COUNT_W >= 6) ? 64 : (1 << COUNT_W);

  logic        in_valid;
  frm_t        in_beat;
  logic        out_ready;
  bit          taken;
  frm_t        stream     [$];
  int unsigned packets;
  int unsigned body_words;
  int unsigned good_closes;
  int unsigned error_closes;

  fv_rl_decode #(
      .HISTORY(HISTORY),
      .COUNT_W(COUNT_W)
  ) u_harness (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_i       (in_beat),
      .out_ready_i(out_ready)
  );

  function automatic frm_t beat(frm_kind_e kind, bit good, word_t data);
    return {kind, good, data};
  endfunction

  function automatic bit fault();
    return $urandom_range(99) < fault_percent;
  endfunction

  // Queue one random packet as the framer would send it
  function automatic void add_packet();
    word_t payload[$];
    int unsigned groups;
    int unsigned written;
    int unsigned cut;
    int unsigned kind;
    kind = $urandom_range(9);
    if (kind == 0) begin
      stream.push_back(beat(FRM_ERR, 1'b0, {$urandom_range(32'hFF_FFFF), ERR_HDR_CHECK}));
      return;
    end
    if (kind < 4) begin
      repeat ($urandom_range(6)) payload.push_back($urandom);
      groups = $urandom_range(15);
      stream.push_back(beat(FRM_HDR, 1'b1, make_hdr(pkt_type_e'($urandom_range(1, 7)), 4'(groups),
                                                    16'(payload.size()))));
    end else begin
      groups = fault() ? $urandom_range(15) : $urandom_range(1, 3);
      payload.push_back('0);
      repeat (2 * groups) payload.push_back($urandom);
      written = 0;
      repeat ($urandom_range(5)) begin
        int unsigned count;
        int unsigned distance;
        word_t token;
        count = $urandom_range(1, COUNT_MAX);
        if (written == 0 || $urandom_range(2) == 0) begin
          token = {2'd0, 9'd0, 5'd0, 16'(count - 1)};
          payload.push_back(token);
          repeat (count) payload.push_back($urandom);
        end else begin
          distance = $urandom_range(1, (written < HISTORY) ? written : HISTORY);
          token = {2'd1, 9'd0, 5'(distance - 1), 16'(count - 1)};
          payload.push_back(token);
        end
        written += count;
        if (fault()) payload[$urandom_range(payload.size() - 1, 1)] ^= 32'h1 << $urandom_range(31);
      end
      payload[0] = 32'(2 * groups + written);
      if (fault()) payload[0] ^= 32'h1 << $urandom_range(31);
      if (fault()) payload[0][15:0] = 16'(int'(payload[0][15:0]) + $urandom_range(3) - 1);
      if (fault()) repeat ($urandom_range(3)) void'(payload.pop_back());
      stream.push_back(beat(FRM_HDR, 1'b1, make_hdr(PKT_RLSHIFT, 4'(groups), 16'(payload.size()))));
    end

    // Send the payload, cut now and then
    cut = ($urandom_range(9) == 0) ? $urandom_range(payload.size()) : payload.size() + 1;
    foreach (payload[i]) begin
      if (i == cut) begin
        stream.push_back(beat(FRM_ERR, 1'b0, {24'h0, ERR_CUT}));
        return;
      end
      stream.push_back(beat(FRM_DATA, 1'b1, payload[i]));
    end
    if (cut == payload.size()) stream.push_back(beat(FRM_ERR, 1'b0, {24'h0, ERR_CUT}));
    else stream.push_back(beat(FRM_CRC, $urandom_range(5) != 0, $urandom));
    packets++;
  endfunction

  // Drive the stream and the output ready at the falling edge, and see the handshake settle
  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid = 1'b0;
      taken = 1'b0;
      stream.delete();
    end else begin
      if (taken) begin
        void'(stream.pop_front());
        in_valid = 1'b0;
      end
      if (stream.size() == 0) add_packet();
      if (!in_valid && $urandom_range(99) >= gap_percent) in_valid = 1'b1;
      in_beat = in_valid ? stream[0] : frm_t'({$urandom, $urandom});
      out_ready = $urandom_range(99) >= stall_percent;
      #0.2;
      taken = in_valid && u_harness.in_ready && rst_n;
    end
  end

  // Count what leaves
  always @(posedge clk) begin
    if (rst_n && u_harness.give) begin
      if (u_harness.want_body) body_words++;
      if (u_harness.rl_open_q && u_harness.out_beat.kind == FRM_CRC && u_harness.out_beat.good) begin
        good_closes++;
      end
      if (u_harness.rl_open_q && u_harness.out_beat.kind == FRM_ERR) error_closes++;
    end
  end

  initial begin
    packets = 0;
    body_words = 0;
    good_closes = 0;
    error_closes = 0;
    in_valid = 1'b0;
    out_ready = 1'b0;
  end

endmodule

module tb_fv_rl_decode;

  localparam int unsigned ROUND_CYCLES = 20_000;

  logic clk = 1'b0;
  logic rst_n;
  int   gap_percent;
  int   stall_percent;
  int   fault_percent;
  int   reset_permille;

  always #1 clk = !clk;

  tb_fv_rl_decode_lane #(
      .HISTORY(4),
      .COUNT_W(3)
  ) u_small (
      .clk          (clk),
      .rst_n        (rst_n),
      .gap_percent  (gap_percent),
      .stall_percent(stall_percent),
      .fault_percent(fault_percent)
  );

  tb_fv_rl_decode_lane #(
      .HISTORY(ctm_pkg::RL_HISTORY),
      .COUNT_W(ctm_pkg::RL_COUNT_W)
  ) u_full (
      .clk          (clk),
      .rst_n        (rst_n),
      .gap_percent  (gap_percent),
      .stall_percent(stall_percent),
      .fault_percent(fault_percent)
  );

  function automatic int unsigned property_failures();
    return u_small.u_harness.failures + u_full.u_harness.failures;
  endfunction

  function automatic string round_counts();
    return $sformatf(
        "%0d and %0d packets, %0d and %0d body words, %0d and %0d good closes, %0d and %0d error closes",
        u_small.packets, u_full.packets, u_small.body_words, u_full.body_words,
        u_small.good_closes, u_full.good_closes, u_small.error_closes, u_full.error_closes);
  endfunction

  `include "fv_rounds.svh"

  task automatic run_round(string name, int gaps, int stalls, int faults, int resets);
    gap_percent = gaps;
    stall_percent = stalls;
    fault_percent = faults;
    reset_permille = resets;
    $display("[%0t] %s: started", $time, name);
    repeat (ROUND_CYCLES) begin
      @(negedge clk);
      if ($urandom_range(9999) < reset_permille) begin
        #0.4 rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n = 1'b1;
      end
    end
    finish_round(name);
  endtask

  initial begin
    rst_n = 1'b1;
    gap_percent = 0;
    stall_percent = 0;
    fault_percent = 0;
    reset_permille = 0;
    #0.001 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_round("clean streams", 10, 10, 0, 0);
    run_round("faults and stalls", 30, 40, 25, 0);
    run_round("faults, stalls and resets", 20, 30, 20, 5);
    finish_test();
  end

endmodule
