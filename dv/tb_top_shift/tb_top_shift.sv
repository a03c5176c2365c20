// Shift, capture and compare against kyupy's responses

module tb_top_shift;
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;

  localparam int unsigned Branches = 2;
  localparam int unsigned Hops = 4;
  localparam int unsigned NumEp = Branches * Hops;

  // Four broadcast tiles, two single tiles and two cores, ids 6 and 7
  function automatic logic [135:0][4:0] chain_counts();
    chain_counts = '{default: 5'd1};
    for (int e = 0; e < 4; e++) chain_counts[e] = 5'd4;
    chain_counts[4] = 5'd3;
    chain_counts[5] = 5'd2;
    chain_counts[6] = 5'd4;
    chain_counts[7] = 5'd1;
  endfunction

  function automatic logic [135:0][11:0] chain_lengths();
    chain_lengths = '{default: 12'd1};
    for (int e = 0; e < 4; e++) chain_lengths[e] = 12'd7;
    chain_lengths[4] = 12'd8;
    chain_lengths[5] = 12'd1;
    chain_lengths[6] = 12'd2;
    chain_lengths[7] = 12'd3;
  endfunction

  localparam logic [135:0][4:0] Chains = chain_counts();
  localparam logic [135:0][11:0] Lengths = chain_lengths();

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
    string program_file;
    cfg = new("tb_top_shift", Branches, Hops);
    for (int e = 0; e < NumEp; e++) begin
      cfg.chains[e] = Chains[e];
      cfg.lengths[e] = Lengths[e];
      cfg.core_period_ns[e] = e >= NumEp - Branches ? 1.667 : 5.0;
    end
    env = new(tbif, cfg);
    env.start();
    env.power_on();
    program_file = "shift.tam";
    void'($value$plusargs("program=%s", program_file));
    env.run_file(program_file);
    env.end_test();
  end
endmodule
