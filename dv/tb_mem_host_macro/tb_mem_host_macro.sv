// Shift through the memory-fed build with the reader on the macro models

module tb_mem_host_macro;
  timeunit 1ps; timeprecision 1ps;

  ctm_tb_top_mem #(
      .NAME    ("tb_mem_host_macro"),
      .HOPS    (4),
      .MIXED   (1'b1),
      .PROGRAMS("shift.tam")
  ) u_top ();
endmodule
