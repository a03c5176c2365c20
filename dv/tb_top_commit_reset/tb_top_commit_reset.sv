// Committed results across resets and domain loss

module tb_top_commit_reset;
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;
  import ctm_random_pkg::*;

  localparam int unsigned Branches = 8;
  localparam int unsigned Hops = 17;
  localparam int unsigned NumEp = Branches * Hops;
  localparam int unsigned NetPeriodPs = 1666;

  // Group 7 on tiles 30, 31 and 41 and core 131, group 9 on tile 50 and core 130
  localparam int unsigned NumWatched = 6;
  localparam int unsigned WideCount = 4;
  localparam int Watched[NumWatched] = '{30, 31, 41, 131, 50, 130};
  localparam real WatchedPeriodNs[NumWatched] = '{5.0, 5.0, 5.0, 1.667, 5.0, 3.333};
  localparam int Stopped = 41;
  localparam int WideLength = 40;
  localparam int NarrowLength = 37;
  localparam int Patterns = 8;

  // Cycles of group 7 in the first of two packets: 30 of its 60 words at 48 bits a cycle
  localparam int FirstPacketCycles = 20;

  // A running core clock of 10 MHz or more shows life within the heartbeat timeout of 256
  // network cycles, so every domain is up this long after a reset or a clock start
  localparam int UpCycles = 512;

  // 16 chains by 40 cells in group 7, 4 chains by 37 cells in group 9, one cell elsewhere
  function automatic logic [135:0][4:0] layout_chains();
    layout_chains = '{default: 5'd1};
    for (int i = 0; i < NumWatched; i++) begin
      layout_chains[Watched[i]] = i < WideCount ? 5'd16 : 5'd4;
    end
  endfunction

  function automatic logic [135:0][11:0] layout_lengths();
    layout_lengths = '{default: 12'd1};
    for (int i = 0; i < NumWatched; i++) begin
      layout_lengths[Watched[i]] = i < WideCount ? 12'(WideLength) : 12'(NarrowLength);
    end
  endfunction

  localparam logic [135:0][4:0] Chains = layout_chains();
  localparam logic [135:0][11:0] Lengths = layout_lengths();

  ctm_tb_if tbif ();

  ctm_tb_harness #(
      .NUM_BRANCHES(Branches),
      .HOPS        (Hops),
      .EP_CHAINS   (Chains),
      .EP_LENGTH   (Lengths)
  ) u_harness (
      .tbif(tbif)
  );

  // Time of the latest scan pulse at each watched endpoint
  realtime last_pulse[NumWatched];

  for (genvar i = 0; i < NumWatched; i++) begin : g_watch
    always @(posedge u_harness.scan_clk[Watched[i]]) last_pulse[i] = $realtime;
  end

  ctm_env env;
  ctm_random draw;
  string group_lines;
  string watched_list;
  int kept_early;
  int dropped_early;

  // Time in which a commit reaches the core side after the last shift cycle ahead of its END
  function automatic realtime commit_bound(int e);
    return (16.0 * core_period_ps[e] + 16.0 * NetPeriodPs) * 1ps;
  endfunction

  // Watched endpoints FIRST to LAST - 1 as a program list
  function automatic string id_list(int first, int last);
    string text;
    text = "";
    for (int i = first; i < last; i++) begin
      text = {text, i == first ? "" : ",", $sformatf("%0d", Watched[i])};
    end
    return text;
  endfunction

  // Add failing bits at distinct cycles to those given, and draw a chain for each
  function automatic void draw_flips(int count, int cycles, int chains, ref int flip_cycles[$],
                                     ref int flip_chains[$]);
    while (flip_cycles.size() < count) begin
      int  cycle;
      bit used;
      cycle = draw.below(cycles);
      used  = 0;
      foreach (flip_cycles[k]) if (flip_cycles[k] == cycle) used = 1;
      if (!used) flip_cycles.push_back(cycle);
    end
    flip_chains.delete();
    foreach (flip_cycles[k]) flip_chains.push_back(draw.below(chains));
  endfunction

  function automatic string flip_text(int group, const ref int flip_cycles[$],
                                      const ref int flip_chains[$]);
    string text;
    text = "";
    foreach (flip_cycles[k]) begin
      text = {text, text == "" ? "" : ",", $sformatf("g%0d:%0d:%0d", group, flip_cycles[k],
                                                    flip_chains[k])};
    end
    return text;
  endfunction

  // First failing cycle and channel of a set of failing bits
  function automatic void first_flip(const ref int flip_cycles[$], const ref int flip_chains[$],
                                     output int cycle, output int channel);
    cycle   = -1;
    channel = 0;
    foreach (flip_cycles[k]) begin
      if (cycle < 0 || flip_cycles[k] < cycle) begin
        cycle   = flip_cycles[k];
        channel = flip_chains[k];
      end
    end
  endfunction

  // Wait until every watched endpoint has fired the scan pulses that the model gives it
  task automatic wait_pulses();
    realtime limit;
    limit = $realtime + 100us;
    for (int i = 0; i < NumWatched; i++) begin
      ctm_ep_model s;
      s = env.model.ep[Watched[i]];
      while (tbif.shift_pulses[Watched[i]] < s.pulses && $realtime < limit) begin
        @(posedge tbif.net_clk);
      end
      env.check(tbif.shift_pulses[Watched[i]] == s.pulses, $sformatf(
                "endpoint %0d fired %0d scan pulses, model %0d", Watched[i],
                tbif.shift_pulses[Watched[i]], s.pulses));
    end
  endtask

  // Take every domain as up once a running clock has had time to show life
  task automatic wait_up(realtime since);
    realtime up_at;
    up_at = since + UpCycles * NetPeriodPs * 1ps;
    if (up_at > $realtime) #(up_at - $realtime);
    env.model.settle();
  endtask

  // Stop the core clock of the stopped endpoint, query it while it is down and start it again
  task automatic stop_clock(bit query_at_once);
    realtime stopped_at;
    realtime started_at;
    stopped_at = $realtime;
    core_clk_run[Stopped] = 0;
    env.model.clock_stop(Stopped, 1);
    env.say($sformatf("core clock of endpoint %0d stopped", Stopped));
    if (query_at_once) env.run($sformatf("status ep=%0d", Stopped));

    // Query past the heartbeat timeout of 256 network cycles
    #(stopped_at + 600 * NetPeriodPs * 1ps - $realtime);
    if (!query_at_once) env.run($sformatf("status ep=%0d", Stopped));
    env.wait_idle();

    // Restart the clock and query the six endpoints 200 network cycles later
    core_clk_run[Stopped] = 1;
    started_at = $realtime;
    env.model.domain_up(Stopped);
    env.say($sformatf("core clock of endpoint %0d started", Stopped));
    #(200 * NetPeriodPs * 1ps);
    env.run($sformatf("status ep=%s", watched_list));

    // Query the endpoint again once its domain is up for sure, because the first answer may still
    // carry the domain-down code
    wait_up(started_at);
    env.run($sformatf("status ep=%0d", Stopped));
    env.wait_idle();
  endtask

  // One case: both groups loaded, with a second load that fails and stays open, or an open load
  // of group 7 whose first packet fails, then a flush a given time after the last scan pulse
  task automatic run_case(string label, bit open_load, string kind, realtime fixed_wait,
                          real bound_share);
    int first_pattern;
    int second_pattern;
    int wide_cycles[$];
    int wide_chains[$];
    int narrow_cycles[$];
    int narrow_chains[$];
    bit through_end[NumWatched];
    int reference;
    realtime event_time;
    string flips;
    bit pin_reset;

    if (open_load) env.say($sformatf("case %s: open load, %s", label, kind));
    else env.say($sformatf("case %s: complete load, %s", label, kind));

    // Configure both groups afresh and clear their results
    env.run({group_lines, $sformatf("cfg dom=%s reg=CLEAR val=1", watched_list)});

    // Load and launch one pattern, then load the next with failing bits
    first_pattern  = draw.below(Patterns);
    second_pattern = draw.below(Patterns);
    if (open_load) begin
      wide_cycles = {3, 17};
      draw_flips(3, FirstPacketCycles, 16, wide_cycles, wide_chains);
      flips = flip_text(7, wide_cycles, wide_chains);
      env.run($sformatf(
              "shift g7 pat=%0d\nlaunch g7 pulses=1\nshift g7 pat=%0d packets=2 hold=1 flip=%s",
              first_pattern, second_pattern, flips));
      env.check(env.model.ep[Watched[0]].cycle == FirstPacketCycles, $sformatf(
                "first packet of the open load holds %0d cycles of group 7",
                env.model.ep[Watched[0]].cycle));
    end else begin
      wide_cycles = {3, 17, 39};
      draw_flips(3, WideLength, 16, wide_cycles, wide_chains);
      draw_flips(2, NarrowLength, 4, narrow_cycles, narrow_chains);
      flips = {flip_text(7, wide_cycles, wide_chains), ",",
               flip_text(9, narrow_cycles, narrow_chains)};
      env.run($sformatf(
              "shift g7,g9 pat=%0d\nlaunch g7,g9 pulses=1\nshift g7,g9 pat=%0d flip=%s",
              first_pattern, second_pattern, flips));
    end
    wait_pulses();

    // Time the event from the last scan pulse of the stopped endpoint, or of the endpoint that
    // pulsed last for a reset, which must come after every pulse
    reference = 0;
    for (int i = 1; i < NumWatched; i++) if (last_pulse[i] > last_pulse[reference]) reference = i;
    if (kind == "stop" || kind == "stop_query") begin
      for (int i = 0; i < NumWatched; i++) if (Watched[i] == Stopped) reference = i;
    end
    event_time = last_pulse[reference] +
        (fixed_wait > 0 ? fixed_wait : bound_share * commit_bound(Watched[reference]));
    if (event_time > $realtime) #(event_time - $realtime);
    event_time = $realtime;
    for (int i = 0; i < NumWatched; i++) begin
      through_end[i] = event_time - last_pulse[i] >= commit_bound(Watched[i]);
      env.model.executed(Watched[i], through_end[i]);
    end
    env.say($sformatf("%s %0.1f ns after the last scan pulse of endpoint %0d, whose bound is %0.1f ns",
                      kind, (event_time - last_pulse[reference]) / 1ns, Watched[reference],
                      commit_bound(Watched[reference]) / 1ns));

    // Flush and query. The rest of an open load goes out while no endpoint is a member.
    pin_reset = kind == "net_reset" || kind == "srst";
    if (pin_reset) begin
      env.net_reset_hold = 10 * NetPeriodPs * 1ps;
      env.link_event(kind);
      event_time = $realtime;
      env.run({"sync\n", open_load ? "launch g7 pulses=1\n" : "", group_lines});
      wait_up(event_time);
      env.run($sformatf("status ep=%s", watched_list));
      env.wait_idle();
    end else begin
      stop_clock(kind == "stop_query");
    end

    // The model must know every result, and show the failing bits and the abort of the case
    for (int i = 0; i < NumWatched; i++) begin
      ctm_ep_model s;
      bit loaded;
      bit flushed;
      int count;
      int cycle;
      int channel;
      s = env.model.ep[Watched[i]];
      loaded = i < WideCount || !open_load;
      flushed = pin_reset || Watched[i] == Stopped;
      count = i < WideCount ? wide_cycles.size() : narrow_cycles.size();
      if (i < WideCount) first_flip(wide_cycles, wide_chains, cycle, channel);
      else first_flip(narrow_cycles, narrow_chains, cycle, channel);
      env.check(s.results_known && s.first_known && s.aborts_known && s.unchecked_known,
                $sformatf("model knows the results of endpoint %0d", Watched[i]));
      env.check(s.unchecked == (loaded ? 1 : 0) && s.aborts == (flushed && loaded ? 1 : 0),
                $sformatf("model counts %0d unchecked loads and %0d aborts at endpoint %0d",
                          s.unchecked, s.aborts, Watched[i]));
      if (!loaded) continue;
      if (flushed && !through_end[i] && s.fail) begin
        env.say($sformatf("endpoint %0d: commit kept by the %s inside its bound", Watched[i],
                          kind));
        kept_early++;
      end
      if (flushed && !through_end[i] && !s.fail) begin
        env.say($sformatf("endpoint %0d: commit dropped by the %s inside its bound", Watched[i],
                          kind));
        dropped_early++;
        env.check(s.fail_count == 0, $sformatf(
                  "model drops the whole commit at endpoint %0d", Watched[i]));
      end else begin
        env.check(s.fail && s.fail_count == count && s.first_cycle == cycle &&
                      s.first_channel == channel && s.first_pattern == second_pattern,
                  $sformatf(
                  "model keeps %0d failing bits from cycle %0d, channel %0d of pattern %0d at endpoint %0d",
                  count, cycle, channel, second_pattern, Watched[i]));
      end
    end

    // Send the rest of an open load, which the flushed endpoints skip
    if (open_load && !pin_reset) env.run("launch g7 pulses=1");
  endtask

  // Complete loads of both groups, flushed 2000 network cycles after the last scan pulse
  task automatic phase_complete();
    env.say("phase 1: complete loads, flushed 2000 network cycles after the last scan pulse");
    run_case("1a", 0, "net_reset", 2000 * NetPeriodPs * 1ps, 0.0);
    run_case("1a2", 0, "srst", 2000 * NetPeriodPs * 1ps, 0.0);
    run_case("1b", 0, "stop", 2000 * NetPeriodPs * 1ps, 0.0);
    run_case("1c", 0, "stop_query", 2000 * NetPeriodPs * 1ps, 0.0);
  endtask

  // A load of group 7 left open after the END of its first packet
  task automatic phase_open();
    env.say("phase 2: open load, flushed 2000 network cycles after the last scan pulse");
    run_case("2a", 1, "net_reset", 2000 * NetPeriodPs * 1ps, 0.0);
    run_case("2a2", 1, "srst", 2000 * NetPeriodPs * 1ps, 0.0);
    run_case("2b", 1, "stop", 2000 * NetPeriodPs * 1ps, 0.0);
    run_case("2c", 1, "stop_query", 2000 * NetPeriodPs * 1ps, 0.0);
  endtask

  // Flushes before, at and past the bound, as a share of it drawn in percent
  task automatic phase_bound();
    env.say("phase 3: flushes around the commit bound");
    for (int open_load = 0; open_load < 2; open_load++) begin
      string load;
      load = "complete";
      if (open_load) load = "open";
      run_case({"3 ", load, ", early"}, open_load, "net_reset", 0, draw.range(0, 49) / 100.0);
      run_case({"3 ", load, ", late"}, open_load, "net_reset", 0, draw.range(50, 99) / 100.0);
      run_case({"3 ", load, ", at the bound"}, open_load, "net_reset", 0, 1.0);
      run_case({"3 ", load, ", past the bound"}, open_load, "net_reset", 0,
               draw.range(101, 200) / 100.0);
      run_case({"3 ", load, ", clock stop early"}, open_load, "stop", 0,
               draw.range(0, 99) / 100.0);
    end
    run_case("3 open, clock stop at the bound", 1, "stop", 0, 1.0);
    env.say($sformatf("flushes inside the bound: %0d commits kept, %0d dropped", kept_early,
                      dropped_early));
  endtask

  initial begin
    ctm_env_cfg cfg;
    string phases;
    cfg = new("tb_top_commit_reset", Branches, Hops);
    cfg.watchdog_cycles = 1000000;
    cfg.set_layout(Chains, Lengths);

    // The idle endpoints run at 50 MHz with their edges together, which keeps the full-size run
    // short, and the watched ones at their own clocks
    for (int e = 0; e < NumEp; e++) begin
      cfg.core_period_ns[e] = 20.0;
      cfg.core_aligned[e]   = 1;
    end
    for (int i = 0; i < NumWatched; i++) begin
      cfg.core_period_ns[Watched[i]] = WatchedPeriodNs[i];
      cfg.core_aligned[Watched[i]]   = 0;
    end
    core_grid_ps = 50;
    env = new(tbif, cfg);
    env.model.timed_commits = 1;
    draw = new(32'h0C0F_FEE5 ^ env.seed);
    watched_list = id_list(0, NumWatched);
    group_lines = $sformatf(
        "group g7 ep=%s chans=16 len=%0d div=1 cmp=on\ngroup g9 ep=%s chans=4 len=%0d div=1 cmp=on\n",
        id_list(0, WideCount), WideLength, id_list(WideCount, NumWatched), NarrowLength);
    env.start();
    env.power_on();
    env.run("ir TAM_EN\nsync");

    // Run the phases that +phases lists, every phase by default
    phases = "123";
    void'($value$plusargs("phases=%s", phases));
    for (int k = 0; k < phases.len(); k++) begin
      case (phases.substr(k, k))
        "1": phase_complete();
        "2": phase_open();
        "3": phase_bound();
        default: env.check(0, $sformatf("phase %s of +phases=%s", phases.substr(k, k), phases));
      endcase
    end
    env.end_test();
  end
endmodule
