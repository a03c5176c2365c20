// Shift, capture and compare against kyupy's responses

module tb_top_shift;
  timeunit 1ps; timeprecision 1ps;

  ctm_tb_top #(
      .NAME   ("tb_top_shift"),
      .HOPS   (4),
      .MIXED  (1'b1),
      .PROGRAM("shift.tam")
  ) u_top ();
endmodule
