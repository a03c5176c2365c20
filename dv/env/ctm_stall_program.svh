// Program runner with stall checks

class ctm_stall_program;
  ctm_env env;
  longint slots_at_check[MaxEp];
  longint reported_at_check[MaxEp];

  function new(ctm_env test_env);
    env = test_env;
    env.clear_port_stalls();

    // Report every pulse off its divider's slots as an error
    scan_gap_check = 1;
  endfunction

  // Run a program line by line and take its stall checks here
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
    while ($fgets(line, fd) != 0) begin
      string tokens[$];
      string text;
      text = line;
      foreach (line[k]) begin
        if (line[k] == "\n" || line[k] == "#") begin
          text = k == 0 ? "" : line.substr(0, k - 1);
          break;
        end
      end
      split(text, " ", tokens);
      if (tokens.size() >= 2 && tokens[0] == "check" && tokens[1] == "stalls") begin
        env.say({"> ", text});
        check_stalls(tokens);
      end else begin
        env.run(line);
      end
    end
    $fclose(fd);
  endtask

  // Compare the stalls that each endpoint's last STATUS_RSP adds since the last check with the
  // empty pulse slots that its scan-port monitor counted meanwhile, so that a section is judged
  // on its own. With none or some, also require that those slots are zero or not zero.
  function void check_stalls(const ref string tokens[$]);
    int eps[$];
    parse_ep_list(env.option(tokens, "ep", "0"), env.cfg.num_ep, eps);
    foreach (eps[i]) begin
      int e;
      longint slots;
      longint since;
      longint reported;
      e = eps[i];
      slots = longint'(scan_stalls[e]);
      since = slots - slots_at_check[e];
      reported = longint'(env.stalls[e]) - reported_at_check[e];
      env.check(env.stalls[e] >= 0, $sformatf(
                "endpoint %0d answered a STATUS since the last stall check", e));
      env.check(scan_runs[e].size() == 0 && scan_unplanned[e] == 0, $sformatf(
                "endpoint %0d: every pattern seen at the scan ports (%0d missing, %0d unknown)",
                e, scan_runs[e].size(), scan_unplanned[e]));
      env.check(scan_gap_errors[e] == 0, $sformatf(
                "endpoint %0d: every pulse on a slot of its divider (%0d off)", e,
                scan_gap_errors[e]));
      scan_unplanned[e]  = 0;
      scan_gap_errors[e] = 0;
      env.check(reported == since, $sformatf(
                "endpoint %0d reports %0d stalls, the monitor saw %0d empty pulse slots", e,
                reported, since));
      if (env.flag(tokens, "none")) begin
        env.check(since == 0, $sformatf(
                  "endpoint %0d: no empty pulse slot with every packet queued, %0d seen", e,
                  since));
      end
      if (env.flag(tokens, "some")) begin
        env.check(since > 0, $sformatf(
                  "endpoint %0d: the gaps between packets left pulse slots empty", e));
      end
      env.say($sformatf(
              "endpoint %0d: %0d stalls reported and %0d empty slots seen, %0d and %0d in all", e,
              reported, since, env.stalls[e], slots));
      slots_at_check[e] = slots;
      if (env.stalls[e] >= 0) reported_at_check[e] = longint'(env.stalls[e]);
      env.stalls[e] = -1;
    end

    // List the gaps with empty slots at these endpoints since their last check, as far as the
    // monitors kept them, and drop them to make room for the next section
    for (int i = 0; i < scan_gaps.size(); i++) begin
      if (!(scan_gaps[i].endpoint inside {eps})) continue;
      env.say($sformatf("  endpoint %0d, pattern %0d, pulse %0d: %0d core cycles at divider %0d",
                        scan_gaps[i].endpoint, scan_gaps[i].pattern, scan_gaps[i].pulse,
                        scan_gaps[i].gap, scan_gaps[i].divider));
      scan_gaps.delete(i);
      i--;
    end
  endfunction
endclass
