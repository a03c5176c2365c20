// Run-length coded shift packets

module tb_top_rlshift;
  timeunit 1ps; timeprecision 1ps;

  ctm_tb_top #(
      .NAME       ("tb_top_rlshift"),
      .TILE_LENGTH(320),
      .CORE_LENGTH(321),
      .PROGRAM    ("rlshift.tam")
  ) u_top ();
endmodule
