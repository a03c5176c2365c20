// Pin-fed top-level testbench

module ctm_tb_top #(
    parameter string       NAME         = "tb_top",
    parameter int unsigned NUM_BRANCHES = 2,
    parameter int unsigned HOPS         = 3,
    parameter int unsigned TILE_LENGTH  = 24,
    parameter int unsigned CORE_LENGTH  = 20,
    parameter bit          MIXED        = 1'b0,
    parameter bit          WRAPPERS     = 1'b0,
    parameter longint      WATCHDOG     = 0,
    parameter string       PROGRAM      = "smoke.tam",
    parameter bit          CHECK_JTAG   = 1'b0,
    parameter bit          TIME_BCAST   = 1'b0,
    parameter int unsigned LIFO_CLK_PS  = 0
);
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;

  `include "ctm_tb_layout.svh"

ctm_tb_if tbif ();

  ctm_tb_harness #(
      .NUM_BRANCHES(NUM_BRANCHES),
      .HOPS        (HOPS),
      .EP_CHAINS   (Chains),
      .EP_LENGTH   (Lengths),
      .WRAPPERS    (WRAPPERS),
      .LIFO_CLK_PS (LIFO_CLK_PS)
  ) u_harness (
      .tbif(tbif)
  );

  // Five domains one at a time, then in one broadcast packet
  task automatic time_broadcast(ctm_env env);
    real serial;
    real broadcast;
    real slowest;
    slowest = 0.0;
    for (int e = 0; e < NumEp; e++) begin
      if (env.cfg.core_period_ns[e] > slowest) slowest = env.cfg.core_period_ns[e];
    end
    env.run("ir TAM_EN\nsync");
    env.timed_program("cfg serial dom=0..4 reg=TILE_CTL val='h26e", serial);
    env.check_common();
    env.timed_cfg("cfg bcast dom=0..4 reg=TILE_CTL val='h34d", broadcast);
    env.check_common();
    env.say($sformatf("five domains written one at a time: %0.1f network cycles", serial));
    env.say($sformatf("five domains written in one broadcast: %0.1f network cycles", broadcast));
    env.say($sformatf(
            "broadcast write at the ports: %0.1f network cycles, target %0.1f",
            broadcast,
            64.0 + 4.0 * slowest / 1.66667
            ));
  endtask

  initial begin
    ctm_env env;
    ctm_env_cfg cfg;
    string program_file;
    string programs[$];
    cfg = new_cfg();
    cfg.lifo_clock = LIFO_CLK_PS != 0;
    env = new(tbif, cfg);
    env.start();
    env.power_on();

    // JTAG registers or broadcast timing ahead of the program
    if (CHECK_JTAG) env.check_jtag(32'h1C7A_0001);
    if (TIME_BCAST) time_broadcast(env);

    program_file = PROGRAM;
    void'($value$plusargs("program=%s", program_file));

    // Run each program of a comma-separated list in turn
    split(program_file, ",", programs);
    foreach (programs[i]) env.run_file(programs[i]);
    env.end_test();
  end
endmodule
