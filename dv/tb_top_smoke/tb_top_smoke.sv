// Top-level smoke test

module tb_top_smoke;
  timeunit 1ps; timeprecision 1ps;

  ctm_tb_top #(
      .NAME       ("tb_top_smoke"),
      .TILE_LENGTH(8),
      .CORE_LENGTH(12),
      .PROGRAM    ("smoke.tam"),
      .CHECK_JTAG (1'b1)
  ) u_top ();
endmodule
