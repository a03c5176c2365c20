// Smoke test on the gate netlist

module gate_smoke;
  timeunit 1ps; timeprecision 1ps;

  // Run the tb_top_smoke setup under this folder's name, so the patterns come from its own build
  ctm_tb_top #(
      .NAME       ("gate_smoke"),
      .TILE_LENGTH(8),
      .CORE_LENGTH(12),
      .PROGRAM    ("smoke.tam"),
      .CHECK_JTAG (1'b1)
  ) u_top ();
endmodule
