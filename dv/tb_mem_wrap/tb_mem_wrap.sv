// Wrapper programs on the memory-fed build

module tb_mem_wrap;
  timeunit 1ps; timeprecision 1ps;

  ctm_tb_top_mem #(
      .NAME    ("tb_mem_wrap"),
      .WRAPPERS(1'b1),
      .WATCHDOG(1000000),
      .PROGRAMS("lifo.tam,wrap.tam")
  ) u_top ();
endmodule
