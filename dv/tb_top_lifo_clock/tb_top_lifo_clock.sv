// LIFO core behind a wrapper, on a running functional clock

module tb_top_lifo_clock;
  timeunit 1ps; timeprecision 1ps;

  // Run the LIFO's functional clock at 7318 ps. Five periods then fit within the 16 WRCK pulses
  // that a switch may take at 600 MHz, and a half period within the 4 core cycles between the
  // UpdateWR pulses of update, transfer, update.
  ctm_tb_top #(
      .NAME       ("tb_top_lifo_clock"),
      .WRAPPERS   (1'b1),
      .PROGRAM    ("lifo.tam,wrap.tam,lifo_clock.tam"),
      .LIFO_CLK_PS(7318)
  ) u_top ();
endmodule
