// Smoke and broadcast programs on the memory-fed build

module tb_mem_bcast;
  timeunit 1ps; timeprecision 1ps;

  ctm_tb_top_mem #(
      .NAME       ("tb_mem_bcast"),
      .TILE_LENGTH(40),
      .CORE_LENGTH(12),
      .PROGRAMS   ("smoke.tam,bcast.tam")
  ) u_top ();
endmodule
