// Broadcast configuration of common registers

module tb_top_bcast;
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;

  localparam int unsigned Branches = 2;
  localparam int unsigned Hops = 3;
  localparam int unsigned NumEp = Branches * Hops;

  function automatic logic [135:0][4:0] chain_counts();
    for (int e = 0; e < 136; e++) chain_counts[e] = e >= NumEp - Branches ? 5'd2 : 5'd4;
  endfunction

  function automatic logic [135:0][11:0] chain_lengths();
    for (int e = 0; e < 136; e++) chain_lengths[e] = e >= NumEp - Branches ? 12'd12 : 12'd40;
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
    real serial;
    real broadcast;
    real slowest;
    cfg = new("tb_top_bcast", Branches, Hops);
    slowest = 0.0;
    for (int e = 0; e < NumEp; e++) begin
      cfg.chains[e] = Chains[e];
      cfg.lengths[e] = Lengths[e];
      cfg.core_period_ns[e] = e >= NumEp - Branches ? 1.667 : 5.0;
      if (cfg.core_period_ns[e] > slowest) slowest = cfg.core_period_ns[e];
    end
    env = new(tbif, cfg);
    env.start();
    env.power_on();
    env.run("ir TAM_EN\nsync");

    // Five domains one at a time, then in one broadcast packet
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

    // Queued shift data, a launch and stopped clocks
    program_file = "bcast.tam";
    void'($value$plusargs("program=%s", program_file));
    env.run_file(program_file);
    env.end_test();
  end
endmodule
