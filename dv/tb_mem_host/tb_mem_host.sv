// Directed tests of the memory-fed host

module tb_mem_host;
  timeunit 1ps; timeprecision 1ps;

  ctm_tb_top_mem #(
      .NAME("tb_mem_host"),
      .WATCHDOG(1500000),
      .PROGRAMS({
        "regs,read_error,write_error,ring_full,desc_full,",
        "enable_cut,enable_recut,net_reset,srst,axi_reset,core_reset,axi_reset_cut,srst_drain"
      })
  ) u_top ();
endmodule
