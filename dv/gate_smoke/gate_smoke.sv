// Smoke test on the gate netlist

module gate_smoke;
  timeunit 1ps; timeprecision 1ps;

  tb_top_smoke u_test ();
endmodule
