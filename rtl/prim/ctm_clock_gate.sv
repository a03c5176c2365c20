// Clock gate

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

endmodule
