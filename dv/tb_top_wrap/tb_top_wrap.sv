// Wrapper instructions, resets and pin checks

module tb_top_wrap;
  timeunit 1ps; timeprecision 1ps;

  ctm_tb_top #(
      .NAME    ("tb_top_wrap"),
      .WRAPPERS(1'b1),
      .PROGRAM ("wrap.tam")
  ) u_top ();
endmodule
