// Run-length coded shift packets on the memory-fed build

module tb_mem_rlshift;
  timeunit 1ps; timeprecision 1ps;

  ctm_tb_top_mem #(
      .NAME       ("tb_mem_rlshift"),
      .TILE_LENGTH(320),
      .CORE_LENGTH(321),
      .PROGRAMS   ("rlshift.tam")
  ) u_top ();
endmodule
