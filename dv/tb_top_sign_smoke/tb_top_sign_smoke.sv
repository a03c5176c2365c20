// Signature compaction smoke test

module tb_top_sign_smoke;
  timeunit 1ps; timeprecision 1ps;

  ctm_tb_top #(
      .NAME       ("tb_top_sign_smoke"),
      .TILE_LENGTH(8),
      .CORE_LENGTH(12),
      .PROGRAM    ("sign_smoke.tam")
  ) u_top ();
endmodule
