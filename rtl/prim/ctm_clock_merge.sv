// Clock and level merge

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

endmodule
