// Program runner for committed results across resets

package ctm_commit_program_pkg;
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;
  import ctm_host_env_pkg::*;

  class ctm_commit_program;
    localparam real NetPeriodPs = 1666.0;

    ctm_env_mem env;
    longint pins_at_mark[MaxEp];
    longint model_at_mark[MaxEp];
    int stopped;

    function new(ctm_env_mem test_env);
      env = test_env;
      mark_pulses();
    endfunction

    // Run a program line by line and take the scan and expect lines here
    task run_file(string name);
      string path;
      string line;
      int fd;
      path = name;
      if (name.len() == 0 || name[0] != "/")
        path = {ctm_env_getenv("CTM_ROOT"), "/dv/tests/cases/", name};
      fd = $fopen(path, "r");
      env.check(fd != 0, {"program ", name, " found"});
      if (fd == 0) return;
      env.say({"program ", name});
      while (!$feof(
          fd
      )) begin
        string tokens[$];
        string text;
        if ($fgets(line, fd) == 0) break;
        text = line;
        foreach (line[k]) begin
          if (line[k] == "\n" || line[k] == "#") begin
            text = k == 0 ? "" : line.substr(0, k - 1);
            break;
          end
        end
        split(text, " ", tokens);
        if (tokens.size() >= 2 && tokens[0] == "scan" && tokens[1] == "mark") begin
          env.say({"> ", text});
          mark_pulses();
        end else if (tokens.size() >= 2 && tokens[0] == "scan" && tokens[1] == "quiet") begin
          env.say({"> ", text});
          quiet(tokens);
        end else if (tokens.size() >= 2 && tokens[0] == "scan" && tokens[1] == "bound") begin
          env.say({"> ", text});
          bound(tokens);
        end else if (tokens.size() >= 2 && tokens[0] == "expect" && tokens[1] == "status") begin
          env.say({"> ", text});
          expect_status(tokens);
        end else begin
          env.run(line);
        end
      end
      $fclose(fd);
    endtask

    // Take the scan pulses counted at the pins and ordered by the model so far
    function void mark_pulses();
      for (int e = 0; e < env.cfg.num_ep; e++) begin
        pins_at_mark[e]  = longint'(env.vif.shift_pulses[e]);
        model_at_mark[e] = longint'(env.model.ep[e].pulses);
      end
    endfunction

    // Pulses that the model has ordered since the mark and the pins have not yet shown
    function longint behind(int e);
      return (longint'(env.model.ep[e].pulses) - model_at_mark[e]) -
          (longint'(env.vif.shift_pulses[e]) - pins_at_mark[e]);
    endfunction

    // Time from an endpoint's last scan pulse to the end of the commit time bound
    function realtime time_bound(int e);
      return (15.0 * core_period_ps[e] + 16.0 * NetPeriodPs) * 1ps;
    endfunction

    // Stop an endpoint's clock at the end of the bound after its last pulse
    task stop_clock(int e, realtime pulse);
      #(pulse + time_bound(e) - $realtime);
      core_clk_run[e] = 0;
      env.model.clock_stop(e, 1);
      env.say($sformatf(
              "endpoint %0d: clock stopped %0.1f ns after its last scan pulse",
              e,
              ($realtime - pulse) / 1ns
              ));
      stopped++;
    endtask

    // Wait for every scan pulse ordered since the mark, then for CYCLES network cycles in which
    // no further pulse fires
    task quiet(const ref string tokens[$]);
      int eps[$];
      int cycles;
      longint seen[MaxEp];
      bit caught_up;
      realtime limit;
      realtime last_pulse;
      parse_ep_list(env.option(tokens, "ep", "all"), env.cfg.num_ep, eps);
      cycles = env.option(tokens, "cycles", "2000").atoi();

      // Wait for the last ordered pulse
      limit  = $realtime + 200us;
      do begin
        @(posedge env.vif.net_clk);
        caught_up = 1;
        foreach (eps[i]) if (behind(eps[i]) != 0) caught_up = 0;
      end while (!caught_up && $realtime < limit);
      last_pulse = $realtime;
      foreach (eps[i]) begin
        env.check(behind(eps[i]) == 0, $sformatf(
                  "endpoint %0d fired the %0d scan pulses ordered since the mark (%0d fired)",
                  eps[i],
                  longint'(env.model.ep[eps[i]].pulses) - model_at_mark[eps[i]],
                  longint'(env.vif.shift_pulses[eps[i]]) - pins_at_mark[eps[i]]
                  ));
        seen[eps[i]] = longint'(env.vif.shift_pulses[eps[i]]);
      end
      env.say($sformatf("last ordered scan pulse seen, waiting %0d network cycles", cycles));

      // Hold off with no further pulse
      repeat (cycles) @(posedge env.vif.net_clk);
      foreach (eps[i]) begin
        env.check(
            longint'(env.vif.shift_pulses[eps[i]]) == seen[eps[i]], $sformatf(
            "no scan pulse at endpoint %0d in the %0d network cycles after its last", eps[i], cycles
            ));
      end
      env.say($sformatf(
              "%0d network cycles (%0.0f ns) passed since the last scan pulse",
              cycles,
              ($realtime - last_pulse) / 1ns
              ));
    endtask

    // Wait for every scan pulse ordered since the mark, and then for the commit time bound of 16
    // core cycles and 16 network cycles after the last shift cycle executed, which is one core
    // cycle ahead of its pulse. Then stop each endpoint's clock at its own bound, or reset the
    // network once the bound of every listed endpoint has passed.
    task bound(const ref string tokens[$]);
      int eps[$];
      string kind;
      realtime last_pulse[MaxEp];
      realtime deadline;
      realtime asserted;
      realtime limit;
      bit caught_up;
      parse_ep_list(env.option(tokens, "ep", "all"), env.cfg.num_ep, eps);
      kind = env.option(tokens, "then", "");
      if (!(kind inside {"srst", "net_reset", "clock"})) begin
        env.check(0, {"scan bound with an unknown event ", kind});
        return;
      end

      // Take the time of each endpoint's last ordered pulse while the stream drains, and start
      // the clock stop of each endpoint as soon as its last pulse is in
      foreach (eps[i]) last_pulse[eps[i]] = 0;
      stopped = 0;
      limit   = $realtime + 200us;
      fork
        env.drain();
        do begin
          @(posedge env.vif.net_clk);
          caught_up = 1;
          foreach (eps[i]) begin
            if (behind(eps[i]) != 0) begin
              caught_up = 0;
            end else if (last_pulse[eps[i]] == 0) begin
              last_pulse[eps[i]] = $realtime;
              if (kind == "clock") begin
                fork
                  automatic int endpoint = eps[i];
                  automatic realtime pulse = $realtime;
                  stop_clock(endpoint, pulse);
                join_none
              end
            end
          end
        end while (!caught_up && $realtime < limit);
      join
      deadline = 0;
      foreach (eps[i]) begin
        env.check(behind(eps[i]) == 0, $sformatf(
                  "endpoint %0d fired the scan pulses ordered since the mark", eps[i]));
        if (last_pulse[eps[i]] + time_bound(eps[i]) > deadline) begin
          deadline = last_pulse[eps[i]] + time_bound(eps[i]);
        end
      end

      // Wait for every clock stop
      if (kind == "clock") begin
        limit = $realtime + 10us;
        while (stopped < eps.size() && $realtime < limit) @(posedge env.vif.net_clk);
        env.check(stopped == eps.size(), $sformatf(
                  "%0d of %0d core clocks stopped", stopped, eps.size()));
        return;
      end
      if (deadline > $realtime) #(deadline - $realtime);
      foreach (eps[i]) begin
        realtime since;
        realtime allowed;
        since   = $realtime - last_pulse[eps[i]];
        allowed = time_bound(eps[i]);
        env.say($sformatf(
                "endpoint %0d: last scan pulse %0.1f ns ago, bound %0.1f ns after it",
                eps[i],
                since / 1ns,
                allowed / 1ns
                ));
      end

      // Reset the network, taking the time at which the pin falls or CTRL takes NET_SRST
      asserted = 0;
      fork
        begin
          if (kind == "net_reset") @(negedge env.vif.net_rst_n);
          else
            @(posedge env.hif.clk iff (env.hif.psel && env.hif.penable && env.hif.pwrite &&
                                       env.hif.paddr == ctm_env_mem::RegCtrl && env.hif.pwdata[1]));
          asserted = $realtime;
        end
      join_none
      #0;
      env.link_event(kind);
      env.check(asserted != 0, $sformatf("%s asserted", kind));
      if (asserted != 0) begin
        env.say($sformatf(
                "%s asserted %0.1f ns after the latest bound", kind, (asserted - deadline) / 1ns));
      end
    endtask

    // Print the last STATUS_RSP that each listed endpoint owes, require the model to check its
    // failure fields, and hold its abort count to the program's value where the model leaves it
    // open. The model leaves it open after a loss of domain, and the count follows from the
    // specification (Aborts and chain-valid): the domain loss aborts the open pattern, and every
    // abort of an open pattern is counted.
    function void expect_status(const ref string tokens[$]);
      int eps[$];
      int aborts;
      parse_ep_list(env.option(tokens, "ep", "all"), env.cfg.num_ep, eps);
      aborts = env.option(tokens, "aborts", "-1").atoi();
      foreach (eps[i]) begin
        int e;
        ctm_exp owed;
        e = eps[i];
        owed = null;
        foreach (env.model.ep_q[e][k]) begin
          if (env.model.ep_q[e][k].kind == RspStatus) owed = env.model.ep_q[e][k];
        end
        if (owed == null || owed.code != 0 || owed.alternative != null || owed.data.size() != 5)
        begin
          env.check(0, $sformatf("endpoint %0d owes a STATUS_RSP with code 0 and no alternative", e
                    ));
          continue;
        end

        // Show the prediction
        env.say($sformatf(
                "endpoint %0d predicted: fail %0d, count %0d, first failure in pattern %0d",
                e,
                owed.data[0][0],
                owed.data[0][31:16],
                owed.data[1][15:0]
                ));
        env.say($sformatf(
                "  at cycle %0d on chain %0d, %0d unchecked loads, %0d aborts%s",
                owed.data[1][31:16],
                owed.data[2][3:0],
                owed.data[3][31:16],
                owed.data[3][15:0],
                owed.care[3] == '1 ? "" : " (counts partly open)"
                ));
        env.check(
            owed.care[0][31:16] == '1 && owed.care[0][0] && owed.care[1] == '1 &&
                      owed.care[2][3:0] == '1,
            $sformatf("model checks the fail, count and first failure of endpoint %0d", e));

        // Hold the abort count
        if (aborts < 0) continue;
        if (owed.care[3][15:0] == '1) begin
          env.check(owed.data[3][15:0] == 16'(aborts), $sformatf(
                    "model predicts %0d aborts at endpoint %0d, the program %0d",
                    owed.data[3][15:0],
                    e,
                    aborts
                    ));
        end else begin
          owed.data[3][15:0] = 16'(aborts);
          owed.care[3][15:0] = '1;
          env.say($sformatf(
                  "endpoint %0d: abort count held to %0d, which the model leaves open", e, aborts));
        end
      end
    endfunction
  endclass
endpackage
