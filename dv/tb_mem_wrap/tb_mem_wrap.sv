// Wrapper programs on the memory-fed build

module tb_mem_wrap;
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;
  import ctm_host_env_pkg::*;

  localparam int unsigned Branches = 2;
  localparam int unsigned Hops = 3;
  localparam int unsigned NumEp = Branches * Hops;

  // Tiles on the first hops, wrapped cores on the last
  function automatic logic [135:0][4:0] chain_counts();
    for (int e = 0; e < 136; e++) chain_counts[e] = e >= NumEp - Branches ? 5'd2 : 5'd4;
  endfunction

  function automatic logic [135:0][11:0] chain_lengths();
    for (int e = 0; e < 136; e++) chain_lengths[e] = e >= NumEp - Branches ? 12'd20 : 12'd24;
  endfunction

  localparam logic [135:0][4:0] Chains = chain_counts();
  localparam logic [135:0][11:0] Lengths = chain_lengths();

  ctm_tb_if tbif ();

  ctm_host_if hif (
      .clk  (tbif.net_clk),
      .rst_n(tbif.net_rst_n)
  );

  ctm_tb_harness_mem #(
      .NUM_BRANCHES(Branches),
      .HOPS        (Hops),
      .EP_CHAINS   (Chains),
      .EP_LENGTH   (Lengths),
      .WRAPPERS    (1'b1)
  ) u_harness (
      .tbif(tbif),
      .hif (hif)
  );

  initial begin
    ctm_env_cfg cfg;
    ctm_host_tests env;
    string programs;
    cfg = new("tb_mem_wrap", Branches, Hops);
    cfg.wrappers = 1;
    cfg.watchdog_cycles = 1000000;
    for (int e = 0; e < NumEp; e++) begin
      cfg.chains[e] = Chains[e];
      cfg.lengths[e] = Lengths[e];
      cfg.core_period_ns[e] = e >= NumEp - Branches ? 1.667 : 5.0;
    end
    env = new(tbif, hif, cfg);
    env.start();
    env.power_on();
    env.run("ir TAM_EN\nsync");
    programs = "lifo.tam,wrap.tam";
    void'($value$plusargs("programs=%s", programs));
    env.run_list(programs);
    env.wait_idle();
    env.check_host();
    env.end_test();
  end
endmodule
