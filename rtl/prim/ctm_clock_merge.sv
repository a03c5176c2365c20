// Clock and level merge

`include "ctm_assert.svh"

module ctm_clock_merge (
    input  logic clk_i,
    input  logic clk_enable_i,
    input  logic level_i,
    input  logic level_enable_i,
    output logic clk_o
);

  // Keep one complex gate on the clock path, so that a change of any one input gives at most one
  // output edge.
`ifdef CTM_ASAP7
  AO22x1_ASAP7_75t_R u_merge (
      .A1(clk_i),
      .A2(clk_enable_i),
      .B1(level_i),
      .B2(level_enable_i),
      .Y (clk_o)
  );
`else
  assign clk_o = (clk_i && clk_enable_i) || (level_i && level_enable_i);
`endif

  // Checks
`ifndef SYNTHESIS
  // Note which clock edges have been seen
  // The flags are two-state so that they start clear, and no check runs on the random start-up
  // values of the first time step.
  bit   rise_seen_q;
  bit   fall_seen_q;
  logic clock_low;

  assign clock_low = !clk_i;

  always_ff @(posedge clk_i) begin
    rise_seen_q <= 1'b1;
  end

  always_ff @(posedge clock_low) begin
    fall_seen_q <= 1'b1;
  end
`endif

  // A clock pulse passes only with the level path closed, and the output is low between the
  // pulses while the clock path alone is open
  `CTM_ASSERT_ASYNC(one_path_per_pulse, clock_low,
                    rise_seen_q && clk_enable_i |-> !level_enable_i && clk_o)
  `CTM_ASSERT_ASYNC(low_between_pulses, clk_i,
                    fall_seen_q && clk_enable_i && !level_enable_i |-> !clk_o)

endmodule
