// Core clock controller model

module ctm_clock_ctrl_model #(
    parameter int unsigned SEED = 1
) (
    input  logic              core_clk_i,
    input  logic              core_rst_ni,
    input  logic              scan_en_i,
    input  logic              cc_req_i,
    input  logic        [1:0] cc_pulses_i,
    output logic              cc_ack_o,
    output logic              capture_o,
    output logic              capture_last_o,
    output int unsigned       errors_o
);
  timeunit 1ps; timeprecision 1ps;

  int unsigned state;

  // Network reset count at the last three core clock edges, and the requests that rose after a
  // network reset and were then cut off, which a directed test counts to show the case was met
  int unsigned resets_at_edge[3];
  int unsigned reset_cuts;

  always @(posedge core_clk_i) begin
    resets_at_edge[2] <= resets_at_edge[1];
    resets_at_edge[1] <= resets_at_edge[0];
    resets_at_edge[0] <= ctm_env_pkg::net_resets;
  end

  function automatic int unsigned next_random(int unsigned limit);
    state = state * 1103515245 + 12345;
    return (state >> 16) % limit;
  endfunction

  task automatic flag(string message);
    errors_o++;
    $error("clock controller %m: %s", message);
  endtask

  // Wait one core cycle and check that the request holds its pulse count. A network reset may cut
  // the request off before its acknowledge, which the environment tells by its reset count. A
  // withdrawn request is accepted only when a network reset has come since the request's baseline
  // count was read, or while a NET_SRST is on its way.
  task automatic hold_cycle(logic [1:0] pulses, int unsigned resets, output bit cut);
    @(posedge core_clk_i);
    cut = 1'b0;
    if (core_rst_ni && cc_req_i !== 1'b1) begin
      if (ctm_env_pkg::net_reset_pending || ctm_env_pkg::net_resets != resets) cut = 1'b1;
      else flag("request dropped before acknowledge");
    end
    if (core_rst_ni && !cut && cc_pulses_i !== pulses) flag("pulse count changed during request");
  endtask

  initial begin
    state = SEED;
    errors_o = 0;
    reset_cuts = 0;
    cc_ack_o <= 1'b0;
    capture_o <= 1'b0;
    capture_last_o <= 1'b0;
    forever begin
      logic [1:0] pulses;
      int unsigned resets;
      bit cut;
      bit after_reset;

      // Sleep until a request, then align to the core clock
      wait (core_rst_ni === 1'b1 && cc_req_i === 1'b1);
      @(posedge core_clk_i);
      if (!core_rst_ni) begin
        cc_ack_o <= 1'b0;
        continue;
      end
      if (cc_req_i !== 1'b1) continue;

      // Accept the request. A core side stops within two core cycles of a network reset, so a
      // request can still rise at either of the two edges after the reset and then be cut off. The
      // baseline is therefore the reset count read two edges before the one that raised the
      // request, which is the third edge before this one. A request withdrawn with no network
      // reset in that window or later is still flagged.
      pulses = cc_pulses_i;
      resets = resets_at_edge[2];
      after_reset = resets != ctm_env_pkg::net_resets;
      cut = 1'b0;
      if (scan_en_i !== 1'b0) flag("request with scan enable high");
      if (pulses == 2'd0) flag("request for zero pulses");
      repeat (1 + next_random(4)) if (!cut) hold_cycle(pulses, resets, cut);

      // Fire the capture pulses three cycles apart
      for (int p = 0; p < pulses && !cut; p++) begin
        capture_o <= 1'b1;
        capture_last_o <= (p == int'(pulses) - 1);
        hold_cycle(pulses, resets, cut);
        capture_o <= 1'b0;
        capture_last_o <= 1'b0;
        repeat (2) if (!cut) hold_cycle(pulses, resets, cut);
      end

      // Give up a request that a network reset has cut off
      if (cut) begin
        if (after_reset) begin
          reset_cuts++;
          $display("[%0t ns] clock controller %m: request cut off after a network reset",
                   $time / 1000);
        end
        continue;
      end

      // Acknowledge and complete the four phases
      cc_ack_o <= 1'b1;
      while (core_rst_ni && cc_req_i === 1'b1) begin
        @(posedge core_clk_i);
        if (cc_req_i === 1'b1 && cc_pulses_i !== pulses) flag("pulse count changed during request");
      end
      repeat (next_random(4)) @(posedge core_clk_i);
      cc_ack_o <= 1'b0;
    end
  end
endmodule
