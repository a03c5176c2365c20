// Committed results across resets on the memory-fed build

module tb_mem_commit_reset;
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;
  import ctm_host_env_pkg::*;
  import ctm_commit_program_pkg::*;

  // Tiles of 16 chains by 40 cells on hop 0, and of 4 chains by 30 cells on hop 1
  localparam int unsigned Branches = 2;
  localparam int unsigned Hops = 2;
  localparam logic [135:0][4:0] Chains = banded_chains('{2, 4, 4}, '{16, 4, 4});
  localparam logic [135:0][11:0] Lengths = banded_lengths('{2, 4, 4}, '{40, 30, 30});

  ctm_tb_if tbif ();

  ctm_host_if hif (
      .clk  (tbif.net_clk),
      .rst_n(tbif.net_rst_n)
  );

  ctm_tb_harness_mem #(
      .NUM_BRANCHES(Branches),
      .HOPS        (Hops),
      .EP_CHAINS   (Chains),
      .EP_LENGTH   (Lengths)
  ) u_harness (
      .tbif(tbif),
      .hif (hif)
  );

  initial begin
    ctm_env_cfg cfg;
    ctm_env_mem env;
    ctm_commit_program program_runner;
    string program_file;
    cfg = new("tb_mem_commit_reset", Branches, Hops);
    cfg.watchdog_cycles = 1000000;
    cfg.set_layout(Chains, Lengths);

    // Tile 1 runs at half the clock of the others
    for (int e = 0; e < Branches * Hops; e++) cfg.core_period_ns[e] = 5.0;
    cfg.core_period_ns[1] = 10.0;

    env = new(tbif, hif, cfg);
    env.start();
    env.power_on();

    program_runner = new(env);
    program_file   = "commit_reset_mem.tam";
    void'($value$plusargs("program=%s", program_file));
    program_runner.run_file(program_file);
    env.wait_idle();
    env.check_host();
    env.end_test();
  end
endmodule
