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

  function automatic int unsigned next_random(int unsigned limit);
    state = state * 1103515245 + 12345;
    return (state >> 16) % limit;
  endfunction

  task automatic flag(string message);
    errors_o++;
    $error("clock controller %m: %s", message);
  endtask

  // Wait one core cycle and check that the request holds its pulse count. A network reset may cut
  // the request off before its acknowledge, which the environment tells by its reset count.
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
    cc_ack_o <= 1'b0;
    capture_o <= 1'b0;
    capture_last_o <= 1'b0;
    forever begin
      logic [1:0] pulses;
      int unsigned resets;
      bit cut;

      // Sleep until a request, then align to the core clock
      wait (core_rst_ni === 1'b1 && cc_req_i === 1'b1);
      @(posedge core_clk_i);
      if (!core_rst_ni) begin
        cc_ack_o <= 1'b0;
        continue;
      end
      if (cc_req_i !== 1'b1) continue;

      // Accept the request
      pulses = cc_pulses_i;
      resets = ctm_env_pkg::net_resets;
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
      if (cut) continue;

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
