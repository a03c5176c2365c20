// Clock gate

`include "ctm_assert.svh"

module ctm_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

`ifdef CTM_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (enable_i),
      .SE  (test_enable_i),
      .GCLK(clk_o)
  );
`else
  logic enable_latched;

  // Hold the enable while the clock is high
  always_latch begin
    if (!clk_i) begin
      enable_latched = enable_i || test_enable_i;
    end
  end

  assign clk_o = clk_i && enable_latched;
`endif

  // Checks
`ifndef SYNTHESIS
  // Note the enable that the clock rises on, and which edges have been seen
  // The flags are two-state so that they start clear. The values sampled in the first time step
  // are the random start-up state, so neither check may run before the clock has moved once.
  bit   rise_seen_q;
  bit   fall_seen_q;
  logic enable_at_rise_q;
  logic clock_low;

  assign clock_low = !clk_i;

  always_ff @(posedge clk_i) begin
    rise_seen_q <= 1'b1;
    enable_at_rise_q <= enable_i || test_enable_i;
  end

  always_ff @(posedge clock_low) begin
    fall_seen_q <= 1'b1;
  end
`endif

  // The gated clock stays low through each low phase, and each high phase passes whole or not at
  // all, so no enable change after the rising edge reaches the output
  `CTM_ASSERT_ASYNC(low_while_clock_low, clk_i, fall_seen_q |-> !clk_o)
  `CTM_ASSERT_ASYNC(whole_high_phase, clock_low, rise_seen_q |-> clk_o == enable_at_rise_q)

endmodule
