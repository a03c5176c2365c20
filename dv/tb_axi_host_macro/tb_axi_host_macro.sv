// Reader tests on the register file macro models

module tb_axi_host_macro;

  tb_axi_host u_test ();

endmodule
