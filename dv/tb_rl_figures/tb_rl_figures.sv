// Run-length figures of the mixed pattern set

module tb_rl_figures;
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;

  localparam int unsigned Branches = 8;
  localparam int unsigned Hops = 17;
  localparam int unsigned NumEp = Branches * Hops;
  localparam int unsigned NumTiles = 128;

  localparam logic [135:0][4:0] Chains = banded_chains('{NumTiles, 132, NumEp}, '{16, 4, 1});
  localparam logic [135:0][11:0] Lengths = banded_lengths('{NumTiles, 132, NumEp}, '{412, 1980, 1});

  localparam string Expanded = "RLSHIFT expanded to its compiled SHIFT";

  ctm_tb_if tbif ();

  // The dry-run driver only needs the tester clock to empty its queue
  initial begin
    tbif.tp_clk = 1'b0;
    forever #1667ps tbif.tp_clk = ~tbif.tp_clk;
  end

  // Environment of the full-size layout whose driver presents nothing
  function automatic ctm_env new_env(int setting);
    ctm_env_cfg cfg;
    ctm_env env;
    cfg = new("tb_rl_figures", Branches, Hops);
    cfg.set_layout(Chains, Lengths);
    for (int e = 0; e < NumEp; e++) cfg.core_period_ns[e] = e < NumTiles ? 5.0 : 1.667;
    env = new(tbif, cfg);
    env.dry_run = 1;
    env.ate.run_length = setting;
    return env;
  endfunction

  // Compile a program in a fresh environment and fold its checks into the summary
  task automatic compile(ctm_env summary, string name, int setting, output ctm_env env);
    env = new_env(setting);
    fork
      env.tester();
    join_none
    env.run("sync");
    env.run_file(name);
    env.wait_idle();
    summary.passed += env.passed;
    summary.failed += env.failed;
    foreach (env.ate.errors[i]) summary.check(0, {name, ": ", env.ate.errors[i]});
  endtask

  function automatic int hits(ctm_env env, string name);
    return env.model.coverage.exists(name) ? env.model.coverage[name] : 0;
  endfunction

  initial begin
    ctm_env summary;
    string list;
    string programs[$];
    string lines[$];
    summary = new_env(RlOff);
    list = $test$plusargs("full") ?
        "targets_rl_full.tam,targets_rl_sig_full.tam,targets_rl_nomask_full.tam" :
        "targets_rl_ci.tam,targets_rl_sig_ci.tam,targets_rl_nomask_ci.tam";
    void'($value$plusargs("programs=%s", list));
    split(list, ",", programs);

    // Compile each program plain and with run-length coding
    foreach (programs[i]) begin
      ctm_env plain;
      ctm_env coded;
      int packets;
      summary.say({"compiling ", programs[i], " with plain SHIFT packets"});
      compile(summary, programs[i], RlOff, plain);
      summary.say({"compiling ", programs[i], " with run-length coding"});
      compile(summary, programs[i], RlShorter, coded);
      packets = hits(coded, "RLSHIFT packet");

      summary.check(plain.window_words > 0 && coded.window_words > 0,
                    {programs[i], ": measured window not empty"});
      summary.check(coded.window_words <= plain.window_words,
                    {programs[i], ": run-length coding sends no more tester words"});
      summary.check(hits(plain, "RLSHIFT packet") == 0,
                    {programs[i], ": no RLSHIFT without run-length coding"});
      summary.check(packets > 0 && hits(coded, Expanded) == packets, $sformatf(
                    "%s: the model expanded each of %0d RLSHIFT packets to its compiled SHIFT",
                    programs[i], packets));
      lines.push_back($sformatf(
                      "%s: %0d tester words plain, %0d with run-length coding, ratio %0.2f (SHIFT packets of %0d words sent in %0d, %0d as RLSHIFT)",
                      programs[i],
                      plain.window_words,
                      coded.window_words,
                      real'(plain.window_words) / coded.window_words,
                      coded.ate.plain_words,
                      coded.ate.coded_words,
                      packets
                      ));
    end
    foreach (lines[i]) summary.say(lines[i]);
    summary.finish();
  end
endmodule
