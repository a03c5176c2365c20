// Memory-fed top-level testbench

module ctm_tb_top_mem #(
    parameter string       NAME         = "tb_mem",
    parameter int unsigned NUM_BRANCHES = 2,
    parameter int unsigned HOPS         = 3,
    parameter int unsigned TILE_LENGTH  = 24,
    parameter int unsigned CORE_LENGTH  = 20,
    parameter bit          MIXED        = 1'b0,
    parameter bit          WRAPPERS     = 1'b0,
    parameter longint      WATCHDOG     = 600000,
    parameter string       PROGRAMS     = "smoke.tam"
);
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;
  import ctm_host_env_pkg::*;

  `include "ctm_tb_layout.svh"

ctm_tb_if tbif ();

  ctm_host_if hif (
      .clk  (tbif.net_clk),
      .rst_n(tbif.net_rst_n)
  );

  ctm_tb_harness_mem #(
      .NUM_BRANCHES(NUM_BRANCHES),
      .HOPS        (HOPS),
      .EP_CHAINS   (Chains),
      .EP_LENGTH   (Lengths),
      .WRAPPERS    (WRAPPERS)
  ) u_harness (
      .tbif(tbif),
      .hif (hif)
  );

  initial begin
    ctm_host_tests env;
    string programs;
    env = new(tbif, hif, new_cfg());
    env.start();
    env.power_on();
    env.run("ir TAM_EN\nsync");
    programs = PROGRAMS;
    void'($value$plusargs("programs=%s", programs));
    env.run_list(programs);
    env.wait_idle();
    env.check_host();
    env.end_test();
  end
endmodule
