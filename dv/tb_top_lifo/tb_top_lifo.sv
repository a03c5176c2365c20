// LIFO core behind a wrapper

module tb_top_lifo;
  timeunit 1ps; timeprecision 1ps;

  ctm_tb_top #(
      .NAME       ("tb_top_lifo"),
      .TILE_LENGTH(8),
      .CORE_LENGTH(12),
      .WRAPPERS   (1'b1),
      .PROGRAM    ("lifo.tam")
  ) u_top ();
endmodule
