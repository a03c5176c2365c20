// Resets, cuts and clock stops under traffic

module tb_top_resets;
  timeunit 1ps; timeprecision 1ps;

  ctm_tb_top #(
      .NAME   ("tb_top_resets"),
      .PROGRAM("resets.tam")
  ) u_top ();
endmodule
