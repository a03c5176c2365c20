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
  localparam logic [135:0][11:0] Lengths = banded_lengths('{NumTiles, NumEp, NumEp}, '{412, 412, 412});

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
    int stalls;
    int packets;
    cfg = new("tb_top_rl_targets", Branches, Hops);
    cfg.watchdog_cycles = 600000;
    cfg.set_layout(Chains, Lengths);
    for (int e = 0; e < NumEp; e++) cfg.core_period_ns[e] = e < NumTiles ? 5.0 : 1.667;
    env = new(tbif, cfg);
    env.start();
    env.power_on();
    env.run("ir TAM_EN\nsync");

    // Mixed set with run-length coding and the ingress at full rate
    text = "rl_targets.tam";
    void'($value$plusargs("program=%s", text));
    env.model.stalls_zero = 1;
    env.ate.run_length = RlShorter;
    env.run_file(text);
    stalls = env.max_stalls();
    packets = hits(env, "RLSHIFT packet");

    env.say($sformatf(
            "run-length coding: %0d tester words in the window, %0d RLSHIFT packets, SHIFT packets of %0d words sent in %0d",
            env.window_words,
            packets,
            env.ate.plain_words,
            env.ate.coded_words
            ));
    env.say($sformatf("run-length coding: shift stalls %0d at most per endpoint, target 0", stalls));
    env.check(packets > 0, "RLSHIFT packets sent");
    env.check(hits(env, "RLSHIFT expanded to its compiled SHIFT") == packets,
              "every RLSHIFT expanded to its compiled SHIFT");
    env.check(stalls == 0, "no shift stalls with run-length coding");
    env.end_test();
  end
endmodule
