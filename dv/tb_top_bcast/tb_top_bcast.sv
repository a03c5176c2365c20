// Broadcast configuration of common registers

module tb_top_bcast;
  timeunit 1ps; timeprecision 1ps;

  ctm_tb_top #(
      .NAME       ("tb_top_bcast"),
      .TILE_LENGTH(40),
      .CORE_LENGTH(12),
      .PROGRAM    ("bcast.tam"),
      .TIME_BCAST (1'b1)
  ) u_top ();
endmodule
