// Stall-target mix with run-length coding on a reduced fabric

module tb_top_rl_targets;
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;

  // Four tiles on hop 0 and four cores on hop 1. The tiles share one broadcast group, so the lane
  // carries the words of the full-size stall target.
  localparam int unsigned Branches = 4;
  localparam int unsigned Hops = 2;
  localparam int unsigned NumEp = Branches * Hops;
  localparam int unsigned NumTiles = Branches;

  localparam logic [135:0][4:0] Chains = banded_chains('{NumTiles, NumEp, NumEp}, '{16, 4, 4});
  localparam logic [135:0][11:0] Lengths =
      banded_lengths('{NumTiles, NumEp, NumEp}, '{412, 1980, 1980});

  ctm_tb_if tbif ();

  ctm_tb_harness #(
      .NUM_BRANCHES(Branches),
      .HOPS        (Hops),
      .EP_CHAINS   (Chains),
      .EP_LENGTH   (Lengths)
  ) u_harness (
      .tbif(tbif)
  );

  function automatic int hits(ctm_env env, string name);
    return env.model.coverage.exists(name) ? env.model.coverage[name] : 0;
  endfunction

  initial begin
    ctm_env_cfg cfg;
    ctm_env env;
    string text;
    string programs[$];
    string lines[$];
    int packets;
    cfg = new("tb_top_rl_targets", Branches, Hops);
    cfg.watchdog_cycles = 600000;
    cfg.set_layout(Chains, Lengths);
    for (int e = 0; e < NumEp; e++) cfg.core_period_ns[e] = e < NumTiles ? 5.0 : 1.667;
    env = new(tbif, cfg);
    env.start();
    env.power_on();
    env.run("ir TAM_EN\nsync");

    // Mixed sets with run-length coding and the ingress at full rate, each from a CLEAR
    text = "rl_targets.tam,rl_targets_full.tam";
    void'($value$plusargs("program=%s", text));
    split(text, ",", programs);
    env.model.stalls_zero = 1;
    env.ate.run_length = RlShorter;
    scan_gap_check = 1;
    foreach (programs[i]) begin
      int most;
      env.window_words = 0;
      env.window_bits = 0;
      env.clear_port_stalls();
      env.run_file(programs[i]);
      most = env.check_port_stalls(programs[i]);
      lines.push_back($sformatf(
                      "%s: shift stalls %0d at most per endpoint at the scan ports, target 0, %0d tester words",
                      programs[i],
                      most,
                      env.window_words
                      ));
    end
    packets = hits(env, "RLSHIFT packet");
    foreach (lines[i]) env.say(lines[i]);
    env.say($sformatf(
            "%0d RLSHIFT packets, SHIFT packets of %0d words sent in %0d", packets,
            env.ate.plain_words, env.ate.coded_words));
    env.check(packets > 0, "RLSHIFT packets sent");
    env.check(hits(env, "RLSHIFT expanded to its compiled SHIFT") == packets,
              "every RLSHIFT expanded to its compiled SHIFT");
    env.end_test();
  end
endmodule
