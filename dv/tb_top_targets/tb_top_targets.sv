// Payload efficiency, stalls and broadcast latency at full size

module tb_top_targets;
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;

  localparam int unsigned Branches = 8;
  localparam int unsigned Hops = 17;
  localparam int unsigned NumEp = Branches * Hops;
  localparam int unsigned NumTiles = 128;

  // Least possible crossing latencies in network cycles: two synchronizer flops, the check stage
  // and the high half of the tester word on the way in, two tester-clock synchronizer flops on
  // the way out
  localparam real IngressCycles = 4.0;
  localparam real EgressCycles = 4.0;
  localparam real TesterCycles = 2.0;

  // 128 tiles of 16 chains by 412 cells, four cores of 4 chains by 1980, four idle cores
  localparam logic [135:0][4:0] Chains = banded_chains('{NumTiles, 132, NumEp}, '{16, 4, 1});
  localparam logic [135:0][11:0] Lengths = banded_lengths('{NumTiles, 132, NumEp}, '{412, 1980, 1});

  ctm_tb_if tbif ();

  ctm_tb_harness #(
      .NUM_BRANCHES(Branches),
      .HOPS        (Hops),
      .EP_CHAINS   (Chains),
      .EP_LENGTH   (Lengths)
  ) u_harness (
      .tbif(tbif)
  );

  // Count the SIGN lines with CHECK set inside the measured window of a program. The ATE counts no
  // payload bits in a SIGN packet, so the testbench adds 32 expected bits for each such line, which
  // names one group and so compiles into one packet.
  function automatic int checked_signs(string name);
    int fd;
    string line;
    string tokens[$];
    bit window;
    int count;
    if (name.len() != 0 && name[0] == "/") fd = $fopen(name, "r");
    else fd = $fopen({ctm_env_getenv("CTM_ROOT"), "/dv/tests/cases/", name}, "r");
    if (fd == 0) return 0;
    window = 0;
    count = 0;
    while ($fgets(line, fd)) begin
      split(line, " ", tokens);
      if (tokens.size() < 2) continue;
      if (tokens[0] == "window") window = tokens[1].substr(0, 1) == "on";
      if (window && tokens[0] == "sign") begin
        foreach (tokens[i]) if (tokens[i].substr(0, 4) == "check") count++;
      end
    end
    $fclose(fd);
    return count;
  endfunction

  initial begin
    ctm_env_cfg cfg;
    ctm_env env;
    string text;
    real serial;
    real broadcast;
    real at_ports;
    real target;
    real slowest;
    real efficiency;
    int stalls;
    longint words;
    longint bits;
    real sign_efficiency;
    int sign_stalls;
    longint sign_words;
    bit signature;
    int rl_stalls;
    longint rl_words;
    bit run_length;
    bit full;
    full = $test$plusargs("full");
    signature = !$test$plusargs("no_signature");
    run_length = full || $test$plusargs("rl_program=");
    cfg = new("tb_top_targets", Branches, Hops);
    cfg.watchdog_cycles = 600000;
    slowest = 0.0;
    cfg.set_layout(Chains, Lengths);
    for (int e = 0; e < NumEp; e++) cfg.core_period_ns[e] = e < NumTiles ? 5.0 : 1.667;
    env = new(tbif, cfg);
    core_grid_ps = 50;
    env.start();
    env.power_on();

    // Take the slowest core clock as drawn, spread included
    for (int e = 0; e < NumEp; e++) begin
      if (core_period_ps[e] / 1000.0 > slowest) slowest = core_period_ps[e] / 1000.0;
    end
    env.run("ir TAM_EN\nsync");

    // Broadcast write to all 136 domains with empty queues, then the same writes one by one
    env.timed_cfg("cfg bcast dom=all reg=TILE_CTL val='h34d", at_ports);

    // Remove one tester cycle at each end, since the driver and the monitor act one edge away from
    // the port sampling and launching edges, and then the least crossing latencies
    broadcast = at_ports - 2.0 * TesterCycles - IngressCycles - EgressCycles;
    target = 64.0 + 4.0 * slowest / 1.66667;

    // Time the same writes one domain at a time only in the full run, since it takes 14 us
    serial = 0.0;
    if (full) begin
      env.timed_program("cfg serial dom=all reg=COMMON1 val='h26e", serial);
      env.check_common();
    end

    // Mixed pattern set with the ingress at full rate
    text = full ? "targets_full.tam" : "targets_ci.tam";
    void'($value$plusargs("program=%s", text));
    env.model.stalls_zero = 1;
    scan_gap_check = 1;
    env.clear_port_stalls();
    env.run_file(text);
    efficiency = env.efficiency();
    words = env.window_words;
    bits = env.window_bits;
    stalls = env.check_port_stalls("compare mode");

    // Run the same set with the tiles in signature mode, its window and stall counts started afresh
    sign_efficiency = 0.0;
    sign_stalls = 0;
    sign_words = 0;
    if (signature) begin
      text = full ? "targets_sig_full.tam" : "targets_sig_ci.tam";
      void'($value$plusargs("sign_program=%s", text));
      env.window_words = 0;
      env.window_bits = 0;
      env.clear_port_stalls();
      env.run_file(text);
      sign_words = env.window_words;
      if (sign_words != 0) begin
        sign_efficiency = (env.window_bits + 32.0 * checked_signs(text)) / (32.0 * sign_words);
      end
      sign_stalls = env.check_port_stalls("signature mode");
    end

    // Run the mixed set once more with run-length coding, in the full run only because the
    // CI size is covered by tb_top_rl_targets
    rl_stalls = 0;
    rl_words = 0;
    if (run_length) begin
      text = full ? "targets_rl_full.tam" : "targets_rl_ci.tam";
      void'($value$plusargs("rl_program=%s", text));
      env.window_words = 0;
      env.window_bits = 0;
      env.clear_port_stalls();
      env.ate.run_length = RlShorter;
      env.run_file(text);
      env.ate.run_length = RlOff;
      rl_words = env.window_words;
      rl_stalls = env.check_port_stalls("run-length coding");
    end

    env.say($sformatf(
            "payload efficiency: %0.2f %% (%0d of %0d words), target >= 94 %%",
            100.0 * efficiency,
            bits / 32,
            words
            ));
    env.say($sformatf("shift stalls: %0d at most per endpoint at the scan ports, target 0", stalls));
    env.say($sformatf(
            "broadcast write to %0d domains: %0.1f network cycles at most (%0.1f at the ports), target %0.1f",
            NumEp,
            broadcast,
            at_ports,
            target
            ));
    if (full) begin
      env.say($sformatf(
              "serial writes to %0d domains: %0.1f network cycles, no target (%0.1f times the broadcast)",
              NumEp,
              serial,
              serial / broadcast
              ));
    end else begin
      env.say("serial writes: not run, select them with +full");
    end
    if (signature) begin
      env.say($sformatf(
              "signature mode: payload efficiency %0.2f %%, expected signatures as expected bits",
              100.0 * sign_efficiency
              ));
      env.say($sformatf(
              "signature mode: %0d tester words against %0d in compare mode (%0.1f %%)",
              sign_words,
              words,
              words == 0 ? 0.0 : 100.0 * sign_words / words
              ));
      env.say($sformatf(
              "signature mode: shift stalls %0d at most per endpoint at the scan ports, target 0",
              sign_stalls
              ));
    end else begin
      env.say("signature mode: not run, deselected by +no_signature");
    end
    if (run_length) begin
      env.say($sformatf(
              "run-length coding: shift stalls %0d at most per endpoint at the scan ports, target 0, %0d tester words",
              rl_stalls,
              rl_words
              ));
    end else begin
      env.say("run-length coding: not run, select it with +full or +rl_program=FILE");
    end
    env.check(efficiency >= 0.94, "payload efficiency of at least 94 %");
    env.check(broadcast <= target, "broadcast write latency");
    env.end_test();
  end
endmodule
