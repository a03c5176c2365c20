// Random mixed traffic under errors, pauses and resets

module tb_top_hunt;
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;
  import tb_top_hunt_pkg::*;

  localparam int unsigned Branches = 2;
  localparam int unsigned Hops = 4;
  localparam int unsigned NumEp = Branches * Hops;

  // Four tiles of 4 chains, two of 9 chains (one shift cycle per queue entry) and the two wrapped
  // cores of the last hop, whose chains are one cycle shorter than the tiles'. The 9-chain tiles
  // are long enough that a load of fill only in compare or signature mode holds a REPEAT of 100
  // words or more.
  localparam logic [135:0][4:0] Chains = banded_chains('{4, 6, NumEp}, '{4, 9, 2});
  localparam logic [135:0][11:0] Lengths = banded_lengths('{4, 6, NumEp}, '{21, 200, 20});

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

  // Capture requests that rose after a network reset and were cut off, per endpoint
  int unsigned reset_cuts[NumEp];
  for (genvar e = 0; e < NumEp; e++) begin : g_reset_cuts
    assign reset_cuts[e] = u_harness.u_endpoints.g_ep[e].u_clock_ctrl.reset_cuts;
  end

  initial begin
    ctm_env_cfg cfg;
    ctm_env env;
    hunt_program traffic;
    hunt_knobs knobs;
    int unsigned seed;
    int unsigned draw;
    int steps;
    bit sweep;
    int sweep_from;
    int sweep_to;
    int unsigned cuts;
    real periods[6];
    periods = '{1.667, 2.5, 3.333, 5.0, 7.5, 10.0};

    // Take the seed of the run script unless one is given
    seed = 1;
    void'($value$plusargs("verilator+seed+%d", seed));
    void'($value$plusargs("seed=%d", seed));
    steps = 120;
    void'($value$plusargs("steps=%d", steps));
    knobs = new();
    knobs.read_plusargs();

    // Draw every core clock between 100 and 600 MHz
    cfg = new("tb_top_hunt", Branches, Hops);
    cfg.wrappers = 1;
    cfg.watchdog_cycles = 600 * 40 * longint'(steps) + 600000;
    cfg.set_layout(Chains, Lengths);
    draw = seed * 32'h0019_660D + 32'h3C6E_F35F;
    for (int e = 0; e < NumEp; e++) begin
      draw = draw * 32'h0019_660D + 32'h3C6E_F35F;
      cfg.core_period_ns[e] = periods[(draw>>16)%6];
    end

    env = new(tbif, cfg);
    env.seed = seed;
    env.ate.seed = 32'h1234_5678 ^ (seed * 32'h9E37_79B9);
    if (env.ate.seed == 0) env.ate.seed = 1;
    sweep = $test$plusargs("reset_sweep");
    sweep_from = 180;
    sweep_to = 270;
    void'($value$plusargs("sweep_from=%d", sweep_from));
    void'($value$plusargs("sweep_to=%d", sweep_to));
    if (sweep) begin
      env.say($sformatf(
              "seed %0d, network reset %0d to %0d ns after a LAUNCH", seed, sweep_from, sweep_to));
    end else begin
      env.say($sformatf("seed %0d, %0d steps", seed, steps));
      env.say(knobs.describe());
      if (knobs.problem() != "") $fatal(1, "bad knobs: %s", knobs.problem());
    end
    for (int e = 0; e < NumEp; e++) begin
      env.say($sformatf(
              "endpoint %0d: %0d chains of %0d, core clock %0.3f ns",
              e,
              Chains[e],
              Lengths[e],
              cfg.core_period_ns[e]
              ));
    end
    env.start();
    env.power_on();

    // Run the drawn program, or the reset sweep, which must cut at least one capture request that
    // rose after its reset
    traffic = new(env, seed, knobs);
    if (sweep) begin
      traffic.reset_sweep(sweep_from, sweep_to);
      cuts = 0;
      foreach (reset_cuts[e]) begin
        if (reset_cuts[e] != 0) begin
          env.say(
              $sformatf(
              "endpoint %0d: %0d capture requests cut off after a network reset", e, reset_cuts[e]
              ));
        end
        cuts += reset_cuts[e];
      end
      env.say($sformatf("capture requests cut off after a network reset: %0d", cuts));
      env.check(cuts != 0, "no capture request was cut off after a network reset");

      // Expect a cut at every long tile, whose window sits on its own last shift pulse
      for (int e = 0; e < NumEp; e++) begin
        if (Lengths[e] < LongLength) continue;
        env.check(reset_cuts[e] != 0, $sformatf("no capture request of endpoint %0d was cut off", e
                  ));
      end
    end else begin
      traffic.run(steps);
    end
    env.end_test();
  end
endmodule
