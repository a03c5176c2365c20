// Wrapper instructions, resets and pin checks

module tb_top_wrap;
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;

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

  ctm_tb_harness #(
      .NUM_BRANCHES(Branches),
      .HOPS        (Hops),
      .EP_CHAINS   (Chains),
      .EP_LENGTH   (Lengths),
      .WRAPPERS    (1'b1)
  ) u_harness (
      .tbif(tbif)
  );

  initial begin
    ctm_env_cfg cfg;
    ctm_env env;
    string program_file;
    cfg = new("tb_top_wrap", Branches, Hops);
    cfg.wrappers = 1;
    for (int e = 0; e < NumEp; e++) begin
      cfg.chains[e] = Chains[e];
      cfg.lengths[e] = Lengths[e];
      cfg.core_period_ns[e] = e >= NumEp - Branches ? 1.667 : 5.0;
    end
    env = new(tbif, cfg);
    env.start();
    env.power_on();
    program_file = "wrap.tam";
    void'($value$plusargs("program=%s", program_file));
    env.run_file(program_file);
    env.end_test();
  end
endmodule
