// END markers and empty pulse slots on the memory-fed build

module tb_mem_end_stall;
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;
  import ctm_host_env_pkg::*;
  import ctm_end_stall_pkg::*;

  // Tiles of 16 and 8 chains by 150 cells on hop 0, and of 4 chains by 150 and 90 cells on hop 1
  localparam int unsigned Branches = 2;
  localparam int unsigned Hops = 2;
  localparam logic [135:0][4:0] Chains = banded_chains('{1, 2, 4}, '{16, 8, 4});
  localparam logic [135:0][11:0] Lengths = banded_lengths('{3, 3, 4}, '{150, 150, 90});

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
    ctm_stall_program program_runner;
    string program_file;
    cfg = new("tb_mem_end_stall", Branches, Hops);
    cfg.watchdog_cycles = 1000000;
    cfg.set_layout(Chains, Lengths);
    for (int e = 0; e < Branches * Hops; e++) cfg.core_period_ns[e] = 5.0;
    env = new(tbif, hif, cfg);

    // Push descriptors of 2 KB, or of every word waiting, so that a second packet sent right
    // behind the first reaches the reader in the same descriptor
    env.chunk_min = 2048;
    env.chunk_max = 2048;

    env.start();
    env.power_on();

    // Count stalls from the end of reset, after any pulse that the random initial state gave
    program_runner = new(env);
    program_file = "end_stall_mem.tam";
    void'($value$plusargs("program=%s", program_file));
    program_runner.run_file(program_file);
    env.wait_idle();
    env.check_host();
    env.end_test();
  end
endmodule
