// END markers and empty pulse slots on the pin-fed build

module tb_top_end_stall;
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;
  import ctm_end_stall_pkg::*;

  // Tiles of 16 and 8 chains by 150 cells on hop 0, and of 4 chains by 150 and 90 cells on hop 1
  localparam int unsigned Branches = 2;
  localparam int unsigned Hops = 2;
  localparam logic [135:0][4:0] Chains = banded_chains('{1, 2, 4}, '{16, 8, 4});
  localparam logic [135:0][11:0] Lengths = banded_lengths('{3, 3, 4}, '{150, 150, 90});

  ctm_tb_if tbif ();

  ctm_tb_harness #(
      .NUM_BRANCHES(Branches),
      .HOPS        (Hops),
      .EP_CHAINS   (Chains),
      .EP_LENGTH   (Lengths)
  ) u_harness (
      .tbif(tbif)
  );

  initial begin
    ctm_env_cfg cfg;
    ctm_env env;
    ctm_stall_program program_runner;
    string program_file;
    cfg = new("tb_top_end_stall", Branches, Hops);
    cfg.watchdog_cycles = 1000000;
    cfg.set_layout(Chains, Lengths);
    for (int e = 0; e < Branches * Hops; e++) cfg.core_period_ns[e] = 5.0;
    env = new(tbif, cfg);
    env.start();
    env.power_on();

    // Count stalls from the end of reset, after any pulse that the random initial state gave
    program_runner = new(env);
    program_file = "end_stall.tam";
    void'($value$plusargs("program=%s", program_file));
    program_runner.run_file(program_file);
    env.end_test();
  end
endmodule
