// Shift, capture and compare on the memory-fed build

module tb_mem_shift;
  timeunit 1ps; timeprecision 1ps;

  ctm_tb_top_mem #(
      .NAME    ("tb_mem_shift"),
      .HOPS    (4),
      .MIXED   (1'b1),
      .PROGRAMS("shift.tam")
  ) u_top ();
endmodule
