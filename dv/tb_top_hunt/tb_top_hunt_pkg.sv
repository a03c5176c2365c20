// Random mixed traffic programs

package tb_top_hunt_pkg;
  import ctm_env_pkg::*;
  import ctm_random_pkg::*;

  typedef enum int {
    StepPattern,
    StepCommon,
    StepWrap,
    StepStatus,
    StepUnload,
    StepCheck,
    StepDomain,
    StepLink,
    StepRegroup,
    StepDivider,
    NumStepKinds
  } hunt_step_e;

  // Odds of the program's choices, read from plusargs. The defaults are the odds of make test, so
  // a seed draws the same program with or without them.
  class hunt_knobs;
    string step_names[NumStepKinds];
    int step_weights[NumStepKinds];
    int launch;
    int pause;
    int crc;
    int packet_error;
    int launch_pause;
    int launch_crc;
    int broadcast;
    int compare;
    int wrapped;

    // Signature traffic, drawn from a second generator so that the compare-mode program of a seed
    // stays as it was
    int signature;
    int unmasked;
    int sign;
    int sign_check;
    int sign_report;
    int sign_domain;
    int sign_pause;
    int sign_crc;
    int sign_error;
    int noise;

    // Run-length coding, drawn from a third generator
    int run_length;
    int sparse;
    int fill;
    int rl_error;

    function new();
      step_names = '{
          "pattern",
          "common",
          "wrap",
          "status",
          "unload",
          "check",
          "domain",
          "link",
          "regroup",
          "divider"
      };
      step_weights = '{26, 14, 16, 10, 5, 8, 9, 5, 3, 4};
      launch = 35;
      pause = 10;
      crc = 7;
      packet_error = 2;
      launch_pause = 5;
      launch_crc = 5;
      broadcast = 50;
      compare = 85;
      wrapped = 90;
      signature = 45;
      unmasked = 35;
      sign = 30;
      sign_check = 80;
      sign_report = 60;
      sign_domain = 40;
      sign_pause = 5;
      sign_crc = 5;
      sign_error = 2;
      noise = 50;
      run_length = 30;
      sparse = 50;
      fill = 100;
      rl_error = 4;
    endfunction

    function void read_plusargs();
      foreach (step_names[k]) begin
        void'($value$plusargs({"weight_", step_names[k], "=%d"}, step_weights[k]));
      end
      void'($value$plusargs("launch=%d", launch));
      void'($value$plusargs("pause=%d", pause));
      void'($value$plusargs("crc=%d", crc));
      void'($value$plusargs("packet_error=%d", packet_error));
      void'($value$plusargs("launch_pause=%d", launch_pause));
      void'($value$plusargs("launch_crc=%d", launch_crc));
      void'($value$plusargs("broadcast=%d", broadcast));
      void'($value$plusargs("compare=%d", compare));
      void'($value$plusargs("wrapped=%d", wrapped));
      void'($value$plusargs("signature=%d", signature));
      void'($value$plusargs("unmasked=%d", unmasked));
      void'($value$plusargs("sign=%d", sign));
      void'($value$plusargs("sign_check=%d", sign_check));
      void'($value$plusargs("sign_report=%d", sign_report));
      void'($value$plusargs("sign_domain=%d", sign_domain));
      void'($value$plusargs("sign_pause=%d", sign_pause));
      void'($value$plusargs("sign_crc=%d", sign_crc));
      void'($value$plusargs("sign_error=%d", sign_error));
      void'($value$plusargs("noise=%d", noise));
      void'($value$plusargs("run_length=%d", run_length));
      void'($value$plusargs("sparse=%d", sparse));
      void'($value$plusargs("fill=%d", fill));
      void'($value$plusargs("rl_error=%d", rl_error));
    endfunction

    function int total_weight();
      int total;
      total = 0;
      foreach (step_weights[k]) total += step_weights[k];
      return total;
    endfunction

    // Return an empty string when the knobs make sense, else the reason
    function string problem();
      int percents[$];
      foreach (step_weights[k]) begin
        if (step_weights[k] < 0) return {"negative weight for ", step_names[k]};
      end
      if (total_weight() == 0) return "every step weight is zero";
      percents = '{
          launch,
          pause,
          crc,
          packet_error,
          launch_pause,
          launch_crc,
          broadcast,
          compare,
          wrapped,
          signature,
          unmasked,
          sign,
          sign_check,
          sign_report,
          sign_domain,
          sign_pause,
          sign_crc,
          sign_error,
          noise,
          run_length,
          sparse,
          fill,
          rl_error
      };
      foreach (percents[i]) if (percents[i] < 0 || percents[i] > 100) return "percent out of range";
      if (pause + crc + packet_error > 100) return "pause, crc and packet_error add up past 100";
      if (sign_pause + sign_crc + sign_error > 100) begin
        return "sign_pause, sign_crc and sign_error add up past 100";
      end
      return "";
    endfunction

    function string describe();
      string text;
      text = "weights";
      foreach (step_names[k]) text = {text, $sformatf(" %s %0d", step_names[k], step_weights[k])};
      return {
        text,
        $sformatf(
            ", percent launch %0d pause %0d crc %0d packet_error %0d launch_pause %0d",
            launch,
            pause,
            crc,
            packet_error,
            launch_pause
        ),
        $sformatf(
            " launch_crc %0d broadcast %0d compare %0d wrapped %0d",
            launch_crc,
            broadcast,
            compare,
            wrapped
        ),
        $sformatf(
            " signature %0d unmasked %0d sign %0d sign_check %0d sign_report %0d sign_domain %0d",
            signature,
            unmasked,
            sign,
            sign_check,
            sign_report,
            sign_domain
        ),
        $sformatf(
            " sign_pause %0d sign_crc %0d sign_error %0d noise %0d",
            sign_pause,
            sign_crc,
            sign_error,
            noise
        ),
        $sformatf(
            " run_length %0d sparse %0d fill %0d rl_error %0d", run_length, sparse, fill, rl_error
        )
      };
    endfunction
  endclass

  // Outcomes of a signature check. A check is undecided while the model allows more than one
  // outcome, as for a SIGN that a flush or a loss of domain may have overtaken.
  typedef enum int {
    CheckPassed,
    CheckFailed,
    CheckVoid,
    CheckMissed,
    CheckUndecided,
    NumCheckOutcomes
  } check_outcome_e;

  localparam string CheckNames[NumCheckOutcomes] = '{
      "passed",
      "failed",
      "void",
      "missed",
      "undecided"
  };

  class hunt_group;
    int id;
    int eps[$];
    int chains;
    int length;
    int divider;
    bit compare;
    int mode;
  endclass

  // Response modes of EP_SHAPE and their names in the group command
  localparam int ModeOff = 0;
  localparam int ModeCompare = 1;
  localparam int ModeSign = 2;
  localparam int ModeSignUnmasked = 3;
  localparam string ModeNames[4] = '{"off", "on", "sig", "sig_nomask"};
  localparam string ModeLabels[4] = '{"off", "compare", "signature", "signature unmasked"};

  // Chain length from which a load of fill only holds a REPEAT of 100 words or more
  localparam int LongLength = 100;

  // Start of the reset sweep's window before a long tile's last shift pulse, in ns
  localparam int LastPulseLead = 30;

  // Run-length faults of the ATE compiler that keep the CRC good
  localparam string RlFaults[7] = '{
      "rlword0",
      "rlop",
      "rlreserved",
      "rlliteral",
      "rldistance",
      "rlover",
      "rlshort"
  };

  // Draws program lines from a seed and runs them through the environment, so that the ATE
  // compiler builds the packets and the reference model predicts every answer
  class hunt_program;
    ctm_env env;
    ctm_random rng;
    ctm_random sign_rng;
    ctm_random rl_rng;
    hunt_knobs knobs;
    int num_ep;
    int first_wrapped;

    // Endpoints of each chain shape, and the groups drawn over them
    int shape_count;
    int shape_eps[4][$];
    hunt_group groups[$];
    bit awaiting[16];

    // Signature groups whose first interval has been opened since they were drawn
    bit opened[16];

    // Domains stopped or held in reset by the program
    bit stopped[MaxEp];
    bit held[MaxEp];
    int tile_ctl_value;
    int actions[string];

    // Model state before each line, for the signature cover points
    bit void_before[MaxEp];
    bit open_before[MaxEp];
    ctm_exp last_answer[MaxEp];
    bit down_before[MaxEp];
    bit coming_up_before[MaxEp];
    int signs_before[MaxEp];

    // Checks of the SIGNs sent, by outcome, and the checked SIGNs that neither an answer nor a
    // flush has settled yet, with the outcome counted for each
    int check_counts[NumCheckOutcomes];
    ctm_sign_record unsettled[MaxEp][$];
    check_outcome_e unsettled_outcomes[MaxEp][$];

    function new(ctm_env env, int unsigned seed, hunt_knobs knobs);
      this.env = env;
      this.knobs = knobs;
      rng = new(seed * 32'h9E37_79B9 ^ 32'h2545_F491, 1);
      sign_rng = new(seed * 32'h85EB_CA6B ^ 32'h5851_F42D, 1);
      rl_rng = new(seed * 32'hC2B2_AE35 ^ 32'h27D4_EB2F, 1);
      num_ep = env.cfg.num_ep;
      first_wrapped = num_ep - env.cfg.num_branches;
      tile_ctl_value = 16'h0100 + int'(seed % 251) * 16'h0100;
      shape_count = 0;
      for (int e = 0; e < num_ep; e++) begin
        int found;
        found = -1;
        for (int k = 0; k < shape_count; k++) begin
          int other;
          other = shape_eps[k][0];
          if (env.cfg.chains[e] == env.cfg.chains[other] &&
              env.cfg.lengths[e] == env.cfg.lengths[other])
            found = k;
        end
        if (found < 0) begin
          found = shape_count;
          shape_count++;
        end
        shape_eps[found].push_back(e);
        stopped[e] = 0;
        held[e] = 0;
      end
      foreach (awaiting[i]) awaiting[i] = 0;
      foreach (opened[i]) opened[i] = 0;
      foreach (check_counts[k]) check_counts[k] = 0;
    endfunction

    // ---------------------------------------------------------------------------------------------
    // Helpers

    function void count(string name);
      if (actions.exists(name)) actions[name]++;
      else actions[name] = 1;
    endfunction

    // Literals of unequal length in a conditional operator are padded, so choose between strings
    function string either(bit condition, string first, string second);
      if (condition) return first;
      return second;
    endfunction

    function string ep_list(const ref int eps[$]);
      string text;
      text = "";
      foreach (eps[i]) text = {text, either(i == 0, "", ","), $sformatf("%0d", eps[i])};
      return text;
    endfunction

    function string group_names(const ref int ids[$]);
      string text;
      text = "";
      foreach (ids[i]) text = {text, either(i == 0, "", ","), $sformatf("g%0d", ids[i])};
      return text;
    endfunction

    function bit domain_free(int e);
      return !stopped[e] && !held[e];
    endfunction

    function int domains_out();
      int total;
      total = 0;
      for (int e = 0; e < num_ep; e++) total += stopped[e] + held[e];
      return total;
    endfunction

    function hunt_group group_of(int e);
      foreach (groups[i]) foreach (groups[i].eps[k]) if (groups[i].eps[k] == e) return groups[i];
      return null;
    endfunction

    task line(string text);
      snapshot();
      env.run(text);
      sample_line(text);
      settle_checks();
    endtask

    // Send the packets of a shift line as RLSHIFT packets at the odds of the run-length knobs.
    // Every SHIFT of the line is coded, also where coding makes it longer. A sparse line takes
    // the same pattern number from the patterns with few care bits, known masks and zero padding,
    // which give long REPEATs. A fill line also sends each long group of the line on its own, in
    // one packet, from the patterns with no care bit, so that its load holds a REPEAT of 100 words
    // or more. An encoding fault falls on any packet that the line sends.
    task shift_line(string text);
      bit sparse;
      bit fill;
      string tokens[$];
      string names[$];
      string rest;
      int pattern_number;
      int sent;
      int faulty;
      if (!rl_rng.chance(knobs.run_length)) begin
        line(text);
        return;
      end
      sparse = rl_rng.chance(knobs.sparse);
      pattern_number = option_value(text, "pat=atpg_", -1);
      if (sparse && pattern_number >= 0) text = with_pattern(text, pattern_number + 8);

      // Fault one packet of those sent now
      if (!contains(
              text, "inject="
          ) && !contains(
              text, "pause="
          ) && !contains(
              text, "cut="
          ) && rl_rng.chance(
              knobs.rl_error
          )) begin
        sent = option_value(text, "hold=", option_value(text, "packets=", 1));
        faulty = 1 + rl_rng.below(sent);
        text = {
          text, " inject=", RlFaults[rl_rng.below($size(RlFaults))], $sformatf("@%0d", faulty)
        };
        count(either(
              faulty == 1,
              "RLSHIFT fault on the first packet of its line",
              "RLSHIFT fault on a later packet of its line"
              ));
      end

      // Split the long groups off a fill line
      fill = sparse && pattern_number >= 0 && rl_rng.chance(knobs.fill) &&
          !contains(text, "inject=") && !contains(text, "pause=") && !contains(text, "cut=");
      rest = "";
      if (fill) begin
        split(text, " ", tokens);
        split(tokens[1], ",", names);
        foreach (names[i]) begin
          if (!is_long(names[i].substr(1, names[i].len() - 1).atoi())) begin
            rest = {rest, either(rest == "", "", ","), names[i]};
          end
        end
        if (rest == tokens[1]) fill = 0;
      end

      if (sparse) line("masks known; padding zero");
      line("rlshift always");
      if (fill) begin
        foreach (names[i]) begin
          if (!is_long(names[i].substr(1, names[i].len() - 1).atoi())) continue;
          line($sformatf("shift %s pat=atpg_%04d", names[i], pattern_number + 16));
          count("long group loaded with fill only");
        end
        if (rest != "") begin
          tokens[1] = rest;
          text = tokens[0];
          for (int i = 1; i < tokens.size(); i++) text = {text, " ", tokens[i]};
          line(text);
        end
      end else begin
        line(text);
      end
      line("rlshift off");
      if (sparse) line("masks random; padding random");
      count({
            "shift line in RLSHIFT packets",
            either(sparse, ", sparse", ""),
            either(fill, ", fill", "")
            });
      if (contains(text, "inject=rl")) count("RLSHIFT encoding or length fault");
    endtask

    // A group whose chains are long enough for a REPEAT of 100 words in any response mode
    function bit is_long(int id);
      hunt_group g;
      g = group_by_id(id);
      return g != null && g.length >= LongLength;
    endfunction

    // The number after NAME in a line, or the default when the line has none
    function int option_value(string text, string name, int default_value);
      for (int i = 0; i + name.len() <= text.len(); i++) begin
        if (text.substr(i, i + name.len() - 1) == name) begin
          return text.substr(i + name.len(), text.len() - 1).atoi();
        end
      end
      return default_value;
    endfunction

    function string with_pattern(string text, int pattern_number);
      int at;
      at = -1;
      for (int i = 0; i + 9 <= text.len(); i++) begin
        if (text.substr(i, i + 8) == "pat=atpg_") at = i + 9;
      end
      if (at < 0) return text;
      return {
        text.substr(0, at - 1),
        $sformatf("%04d", pattern_number),
        text.substr(at + 4, text.len() - 1)
      };
    endfunction

    function bit contains(string text, string part);
      for (int i = 0; i + part.len() <= text.len(); i++) begin
        if (text.substr(i, i + part.len() - 1) == part) return 1;
      end
      return 0;
    endfunction

    function hunt_group group_by_id(int id);
      foreach (groups[i]) if (groups[i].id == id) return groups[i];
      return null;
    endfunction

    function void snapshot();
      for (int e = 0; e < num_ep; e++) begin
        void_before[e] = env.model.ep[e].void_flag || !env.model.ep[e].void_known;
        open_before[e] = env.model.ep[e].is_open();
        last_answer[e] = env.model.ep_q[e].size() == 0 ? null : env.model.ep_q[e][$];
        down_before[e] = env.model.ep[e].down;
        coming_up_before[e] = env.model.ep[e].maybe_down;
        signs_before[e] = env.model.ep[e].signs_sent;
      end
    endfunction

    // ---------------------------------------------------------------------------------------------
    // Check outcomes

    function int model_hits(string name);
      return env.model.coverage.exists(name) ? env.model.coverage[name] : 0;
    endfunction

    function check_outcome_e predicted(ctm_sign_record record);
      if (record.could_pass + record.could_fail + record.could_void != 1) return CheckUndecided;
      if (record.could_pass) return CheckPassed;
      if (record.could_fail) return CheckFailed;
      return CheckVoid;
    endfunction

    // Count the checks of a SIGN line. The model has taken the packets by now, each down domain
    // that it selected as a hit, and each up one as a new record.
    function void count_checks(int down_hits_before);
      check_counts[CheckMissed] += model_hits("SIGN at a down domain") - down_hits_before;
      for (int e = 0; e < num_ep; e++) begin
        ctm_sign_record record;
        check_outcome_e outcome;
        if (env.model.ep[e].signs_sent == signs_before[e]) continue;
        record = null;
        foreach (env.model.ep[e].signs_open[i]) begin
          if (env.model.ep[e].signs_open[i].serial == env.model.ep[e].signs_sent) begin
            record = env.model.ep[e].signs_open[i];
          end
        end
        if (record == null || !record.check) continue;
        outcome = env.model.ep[e].maybe_down ? CheckUndecided : predicted(record);
        check_counts[outcome]++;
        if (outcome != CheckUndecided) begin
          unsettled[e].push_back(record);
          unsettled_outcomes[e].push_back(outcome);
        end
      end
    endfunction

    // Drop the SIGNs that an answer has confirmed, and make those that a flush or a loss of domain
    // retired undecided. A SIGN confirmed in the same line as the flush is taken as retired too.
    function void settle_checks();
      for (int e = 0; e < num_ep; e++) begin
        bit flushed;
        flushed = (!down_before[e] && env.model.ep[e].down) ||
            (!coming_up_before[e] && env.model.ep[e].maybe_down);
        for (int i = unsettled[e].size() - 1; i >= 0; i--) begin
          bit open;
          open = 0;
          foreach (env.model.ep[e].signs_open[k]) begin
            if (env.model.ep[e].signs_open[k] == unsettled[e][i]) open = 1;
          end
          if (open) continue;
          if (flushed) begin
            check_counts[unsettled_outcomes[e][i]]--;
            check_counts[CheckUndecided]++;
          end
          unsettled[e].delete(i);
          unsettled_outcomes[e].delete(i);
        end
      end
    endfunction

    function string check_summary();
      string text;
      text = "signature checks:";
      foreach (check_counts[k]) begin
        string count_text;
        count_text = $sformatf("%0d %s", check_counts[k], CheckNames[k]);
        text = {text, either(k == 0, " ", ", "), count_text};
      end
      return text;
    endfunction

    // Name the event class of a line that set an endpoint's void flag
    function string void_cause(const ref string tokens[$], input string text, input int e);
      if (tokens[0] == "event" && (tokens[1] == "net_reset" || tokens[1] == "srst"))
        return "a flush";
      if (contains(text, "cut=net_reset") || contains(text, "cut=srst")) return "a flush";
      if (tokens[0] == "clock") return "a flush";
      if (tokens[0] == "core_reset") return "a core reset";
      if (tokens[0] == "shift" && contains(text, "inject=")) return "a bad END";
      if (contains(text, "inject=")) begin
        return either(open_before[e], "an abort", "an abort with no pattern open");
      end
      if (contains(text, "cut=")) return "a cut packet";
      if (tokens[0] == "shift") return "a signature load with chain-valid clear";
      if (tokens[0] == "group" || contains(text, "reg=EP_")) return "a group register write";
      return "";
    endfunction

    // Count the signature cover points that the model's predictions for a line reach
    function void sample_line(string text);
      string tokens[$];
      int ids[$];
      split(text, " ", tokens);
      if (tokens.size() < 2) return;

      // Loads that a SHIFT opened, by response mode
      if (tokens[0] == "shift" && !contains(text, "inject=") && !contains(text, "cut=")) begin
        env.group_list(tokens[1], ids);
        foreach (ids[i]) begin
          hunt_group g;
          bit opened_here;
          g = group_by_id(ids[i]);
          if (g == null) continue;
          opened_here = 0;
          foreach (g.eps[k]) if (env.model.ep[g.eps[k]].is_open()) opened_here = 1;
          if (opened_here) env.model.hit({"load in response mode ", ModeLabels[g.mode]});
        end
      end

      // Answers predicted for a SIGN, and checks at down domains
      if (tokens[0] == "sign" && !contains(text, "inject=")) begin
        for (int e = 0; e < num_ep; e++) begin
          for (int i = env.model.ep_q[e].size() - 1; i >= 0; i--) begin
            if (env.model.ep_q[e][i] == last_answer[e]) break;
            if (env.model.ep_q[e][i].kind == 4'd13) begin
              env.model.hit($sformatf("SIGN_RSP code %0d", env.model.ep_q[e][i].code));
            end
          end
        end
        if (contains(text, " check")) begin
          env.group_list(tokens[1], ids);
          foreach (ids[i]) begin
            hunt_group g;
            g = group_by_id(ids[i]);
            if (g == null) continue;
            foreach (g.eps[k]) if (env.model.ep[g.eps[k]].down) env.model.hit("SIGN check missed");
          end
        end
      end

      // Void flags that the line set
      for (int e = 0; e < num_ep; e++) begin
        string cause;
        if (void_before[e] || !env.model.ep[e].void_flag || !env.model.ep[e].void_known) continue;
        cause = void_cause(tokens, text, e);
        if (cause != "") env.model.hit({"void set by ", cause});
      end
    endfunction

    // ---------------------------------------------------------------------------------------------
    // Packet options

    // A tester clock pause inside the first packet, or a corrupted packet, or neither. The pause
    // comes after half the packet or after 2 or 4 words, because a LAUNCH is only 3 words long and
    // a SHIFT at least 6.
    function string options(int packets, bit shift);
      int roll;
      roll = rng.below(100);
      if (roll < knobs.pause) begin
        return $sformatf(" pause=%0d@1:%0d", 50 + rng.below(3000), 2 * rng.below(shift ? 3 : 2));
      end
      roll -= knobs.pause;
      if (roll < knobs.crc) return $sformatf(" inject=crc@%0d", 1 + rng.below(packets));
      roll -= knobs.crc;
      if (roll < knobs.packet_error) begin
        if (shift) return $sformatf(" inject=desc@%0d", 1 + rng.below(packets));
        roll = rng.below(3);
        if (roll == 0) return " inject=len";
        if (roll == 1) return " inject=type";
        return " inject=typecrc";
      end
      return "";
    endfunction

    // The same choices for a SIGN packet, drawn from the signature generator
    function string sign_options();
      int roll;
      roll = sign_rng.below(100);
      if (roll < knobs.sign_pause) begin
        return $sformatf(" pause=%0d@1:%0d", 50 + sign_rng.below(3000), 2 * sign_rng.below(2));
      end
      roll -= knobs.sign_pause;
      if (roll < knobs.sign_crc) return " inject=crc";
      roll -= knobs.sign_crc;
      if (roll < knobs.sign_error)
        return either(sign_rng.chance(50), " inject=len", " inject=type");
      return "";
    endfunction

    // ---------------------------------------------------------------------------------------------
    // Groups

    // Split every chain shape into one or two groups with their own divider and compare mode
    task draw_groups();
      bit used[16];
      string text;
      string members_text;
      foreach (used[i]) used[i] = 0;
      groups.delete();
      foreach (awaiting[i]) awaiting[i] = 0;
      foreach (opened[i]) opened[i] = 0;
      for (int k = 0; k < shape_count; k++) begin
        int members[$];
        int parts;
        int cut;
        members = shape_eps[k];
        for (int i = members.size() - 1; i > 0; i--) begin
          int j;
          int swap;
          j = rng.below(i + 1);
          swap = members[i];
          members[i] = members[j];
          members[j] = swap;
        end
        parts = members.size() > 1 && rng.chance(50) ? 2 : 1;
        cut   = parts == 2 ? 1 + rng.below(members.size() - 1) : members.size();
        for (int p = 0; p < parts; p++) begin
          hunt_group g;
          g = new();
          do g.id = rng.below(16); while (used[g.id]);
          used[g.id] = 1;
          for (int i = p == 0 ? 0 : cut; i < (p == 0 ? cut : members.size()); i++) begin
            g.eps.push_back(members[i]);
          end
          g.eps.sort();
          g.chains = env.cfg.chains[g.eps[0]];
          g.length = env.cfg.lengths[g.eps[0]];
          g.divider = 1 + rng.below(4);
          g.compare = rng.chance(knobs.compare);
          g.mode = g.compare ? ModeCompare : ModeOff;
          if (g.compare && sign_rng.chance(knobs.signature)) begin
            g.mode = sign_rng.chance(knobs.unmasked) ? ModeSignUnmasked : ModeSign;
          end
          groups.push_back(g);
          members_text = ep_list(g.eps);
          text = $sformatf(
              "group g%0d ep=%s chans=%0d len=%0d div=%0d",
              g.id,
              members_text,
              g.chains,
              g.length,
              g.divider
          );
          line({text, " cmp=", ModeNames[g.mode]});
        end
      end
    endtask

    function void ready_groups(ref int ids[$]);
      ids.delete();
      foreach (groups[i]) if (!awaiting[groups[i].id]) ids.push_back(groups[i].id);
    endfunction

    function void awaiting_groups(ref int ids[$]);
      ids.delete();
      foreach (groups[i]) if (awaiting[groups[i].id]) ids.push_back(groups[i].id);
    endfunction

    // Keep each group with even odds, and at least one
    function void pick(const ref int from[$], ref int picked[$]);
      picked.delete();
      foreach (from[i]) if (rng.chance(55)) picked.push_back(from[i]);
      if (picked.size() == 0 && from.size() != 0) picked.push_back(from[rng.below(from.size())]);
    endfunction

    // ---------------------------------------------------------------------------------------------
    // Actions

    // Return whether an up member of a group has a void interval, or one that the model cannot
    // judge, or an open load that is not compacted
    function bit needs_reopening(int id);
      hunt_group g;
      g = group_by_id(id);
      if (g == null) return 0;
      foreach (g.eps[k]) begin
        ctm_ep_model s;
        s = env.model.ep[g.eps[k]];
        if (s.down) continue;
        if (s.void_flag || !s.void_known || !s.misr_known) return 1;
        if (s.is_open() && s.sign_mode() && !s.compact) return 1;
      end
      return 0;
    endfunction

    // Open the interval of a signature group with a SIGN with CHECK clear after its first LAUNCH,
    // and reopen it after each LAUNCH that finds it spoiled. Such a LAUNCH is never corrupted. A
    // LAUNCH that the endpoints skip leaves the next load uncompacted, and the next LAUNCH then
    // reopens the interval again.
    task launch(const ref int ids[$], input bit may_lose);
      string text;
      int opening[$];
      int first_opening;
      if (ids.size() == 0) return;
      first_opening = 0;
      foreach (ids[i]) begin
        if (!is_signature(ids[i])) continue;
        if (!opened[ids[i]]) first_opening++;
        if (!opened[ids[i]] || needs_reopening(ids[i])) opening.push_back(ids[i]);
      end
      text = $sformatf("launch %s pulses=%0d", group_names(ids), 1 + rng.below(3));
      if (may_lose && rng.chance(knobs.launch_crc)) begin
        if (opening.size() == 0) text = {text, " inject=crc"};
      end else if (rng.chance(knobs.launch_pause)) begin
        text = {text, $sformatf(" pause=%0d@1:2", 50 + rng.below(1000))};
      end
      line(text);
      foreach (ids[i]) awaiting[ids[i]] = 0;
      count("launch");
      if (opening.size() != 0) begin
        send_sign(opening, 0, sign_rng.chance(knobs.sign_report), 0);
        foreach (opening[i]) opened[opening[i]] = 1;
        if (first_opening != 0) count("SIGN opening a first interval");
        if (opening.size() > first_opening) count("SIGN reopening an interval");
      end
    endtask

    task launch_all();
      int ids[$];
      awaiting_groups(ids);
      launch(ids, 0);
    endtask

    // A pattern in one or more packets, sometimes with only its first packets sent now
    task pattern();
      int ready[$];
      int ids[$];
      int packets;
      int hold;
      string text;
      ready_groups(ready);
      if (ready.size() == 0) begin
        launch_all();
        return;
      end
      pick(ready, ids);
      packets = 1 + rng.below(3);
      hold = packets > 1 && rng.chance(35) ? 1 + rng.below(packets - 1) : 0;
      text =
          $sformatf("shift %s pat=atpg_%04d packets=%0d", group_names(ids), rng.below(8), packets);
      if (hold > 0) text = {text, $sformatf(" hold=%0d", hold)};
      text = {text, options(hold > 0 ? hold : packets, 1)};
      shift_line(text);
      foreach (ids[i]) awaiting[ids[i]] = 1;
      count(either(hold > 0, "pattern, first packets only", "pattern"));
      if (hold == 0 && rng.chance(50)) launch(ids, 1);
    endtask

    task launch_some();
      int waiting[$];
      int ids[$];
      awaiting_groups(waiting);
      pick(waiting, ids);
      launch(ids, 1);
    endtask

    // Common register write to every domain or to a random set
    task common_write();
      string text;
      string target;
      int roll;
      int eps[$];
      int value;
      if (rng.chance(knobs.broadcast)) begin
        target = "bcast dom=all";
      end else begin
        for (int e = 0; e < num_ep; e++) if (rng.chance(50)) eps.push_back(e);
        if (eps.size() == 0) eps.push_back(rng.below(num_ep));
        target = {"dom=", ep_list(eps)};
      end
      roll = rng.below(100);
      if (roll < 40) begin
        // Every TILE_CTL value is new, so that the harness sees each landing as a change
        tile_ctl_value = tile_ctl_value % 16'hFFFF + 1;
        text = $sformatf("cfg %s reg=TILE_CTL val='h%04h", target, tile_ctl_value);
      end else if (roll < 92) begin
        value = rng.next() & 16'hFFFF;
        text  = $sformatf("cfg %s reg=COMMON%0d val='h%04h", target, 1 + rng.below(3), value);
      end else begin
        text = $sformatf("cfg %s reg=CLEAR val=1", target);
      end
      line({text, options(1, 0)});
      count("common register write");
    endtask

    // One to four wrapper operations in one WRAP packet, mostly to the wrapped cores
    task wrap_ops();
      int e;
      int words;
      int ops;
      string text;
      e = rng.chance(knobs.wrapped) ? first_wrapped + rng.below(num_ep - first_wrapped) :
          rng.below(first_wrapped);
      words = 1;
      ops = 1 + rng.below(4);
      text = "";
      for (int k = 0; k < ops; k++) begin
        string op;
        int cost;
        int bits;
        int kind;
        int code;
        kind = rng.below(10);
        code = rng.below(6);
        case (kind)
          0, 1: begin
            case (code)
              0: op = "wir WS_BYPASS";
              1: op = "wir WS_EXTEST";
              2: op = "wir WS_INTEST";
              3: op = "wir WS_SAFE";
              4: op = "wir WS_CLAMP";
              default: op = $sformatf("wir 'h%0h", 5 + rng.below(11));
            endcase
            cost = 3;
          end
          2: begin
            op   = "wir read";
            cost = 3;
          end
          3, 4: begin
            bits = rng.chance(50) ? env.model.ep[e].wrap.length() :
                1 + rng.below(rng.chance(70) ? 64 : 600);
            if (bits == 0) bits = 8;
            op   = $sformatf("wbr load=random bits=%0d", bits);
            cost = 1 + (bits + 31) / 32;
          end
          5: begin
            op   = "wbr read";
            cost = 1 + (env.model.ep[e].wrap.length() + 31) / 32;
          end
          6: begin
            op   = either(rng.chance(50), "update", "update wir");
            cost = 1;
          end
          7: begin
            op   = either(rng.chance(50), "capture", "capture wir");
            cost = 1;
          end
          8: begin
            op   = "transfer";
            cost = 1;
          end
          default: begin
            op   = either(rng.chance(50), "wreset", $sformatf("skip code=%0d", 6 + rng.below(10)));
            cost = 1;
          end
        endcase
        if (words + cost > 60) break;
        words += cost;
        if (k == 0) begin
          string tokens[$];
          split(op, " ", tokens);
          text = {tokens[0], $sformatf(" ep=%0d", e)};
          for (int i = 1; i < tokens.size(); i++) text = {text, " ", tokens[i]};
        end else begin
          text = {text, "; ", op};
        end
      end
      begin
        string commands[$];
        split(text, ";", commands);
        commands[0] = {commands[0], options(1, 0)};
        text = commands[0];
        for (int i = 1; i < commands.size(); i++) text = {text, ";", commands[i]};
      end
      line(text);
      count("wrapper operations");
    endtask

    task status_query();
      int eps[$];
      string text;
      int kind;
      kind = rng.below(5);
      case (kind)
        0: text = "status fails";
        1: text = "status all";
        2: text = "status root";
        default: begin
          for (int e = 0; e < num_ep; e++) if (rng.chance(40)) eps.push_back(e);
          if (eps.size() == 0) eps.push_back(rng.below(num_ep));
          text = {"status ep=", ep_list(eps), either(rng.chance(30), " root", "")};
        end
      endcase
      line({text, options(1, 0)});
      count("status query");
    endtask

    // Unload an endpoint that has no pattern open, since an unload inside a load moves its chains
    task unload();
      int eps[$];
      int e;
      for (int k = 0; k < num_ep; k++) begin
        if (domain_free(k) && !env.model.ep[k].is_open() && !env.model.ep[k].down) eps.push_back(k);
      end
      if (eps.size() == 0) begin
        status_query();
        return;
      end
      e = eps[rng.below(eps.size())];
      line($sformatf("unload ep=%0d cycles=%0d", e, 1 + rng.below(2 * env.cfg.lengths[e])));
      count("unload");
    endtask

    function bit is_signature(int id);
      foreach (groups[i]) if (groups[i].id == id) return groups[i].mode >= ModeSign;
      return 0;
    endfunction

    task send_sign(const ref int ids[$], input bit check, input bit report, input bit may_lose);
      string text;
      int down_hits;
      text = $sformatf("sign %s id=%0d", group_names(ids), sign_rng.below(65536));
      if (check) text = {text, " check"};
      if (report) text = {text, " report"};
      if (may_lose) text = {text, sign_options()};
      down_hits = model_hits("SIGN at a down domain");
      line(text);
      if (check) count_checks(down_hits);
      count($sformatf("SIGN with CHECK %0d and REPORT %0d", check, report));
    endtask

    // A SIGN to some groups, mostly those in a signature mode
    task sign_some();
      int ids[$];
      foreach (groups[i]) begin
        if (sign_rng.chance(groups[i].mode >= ModeSign ? 70 : 15)) ids.push_back(groups[i].id);
      end
      if (ids.size() == 0) ids.push_back(groups[sign_rng.below(groups.size())].id);
      send_sign(ids, sign_rng.chance(knobs.sign_check), sign_rng.chance(knobs.sign_report), 1);
    endtask

    // A SIGN to the group of an endpoint, queued or in flight when its domain or the link goes
    task sign_before(hunt_group g, bit report);
      int ids[$];
      bit check;
      if (g == null || !sign_rng.chance(knobs.sign_domain)) return;
      ids.push_back(g.id);
      check = sign_rng.chance(knobs.sign_check);
      send_sign(ids, check, report && sign_rng.chance(knobs.sign_report), 0);
      count("SIGN ahead of a domain or link event");
    endtask

    // Close the interval of every opened signature group with a checked and reported SIGN
    task sign_close();
      int ids[$];
      foreach (groups[i]) begin
        if (groups[i].mode >= ModeSign && opened[groups[i].id]) ids.push_back(groups[i].id);
      end
      if (ids.size() != 0) send_sign(ids, 1, 1, 0);
    endtask

    // Ask every endpoint, wait for every answer and compare the pins with the model
    task quiet_check();
      line("status fails");
      line("wait idle");
      line("check counts");
      line("check common");
      line("check wrapper");
      if (rng.chance(50)) line("check tam");
      count("quiet check");
    endtask

    // An answer from the endpoint confirms its launches, and waiting for it empties its queue, so
    // that the model knows what the domain event cuts
    task quiet_domain(int e);
      line($sformatf("status ep=%0d", e));
      line("wait idle");
    endtask

    // A WRAP that is still running when the domain goes away
    task long_wrap(int e);
      line($sformatf("wir ep=%0d WS_SAFE; wdr load=random bits=%0d", e, 600 + rng.below(1100)));
    endtask

    // An access to the domain right after it comes back, then time for its heartbeat
    task after_domain(int e);
      int kind;
      kind = rng.below(3);
      case (kind)
        0: line($sformatf("status ep=%0d", e));
        1: line($sformatf("wir ep=%0d read", e));
        default: ;
      endcase
      line("settle");
    endtask

    task domain_event();
      int candidates[$];
      int e;
      int roll;
      int hold;
      hunt_group g;

      // Bring back a domain that the program took away. Every packet sent while it was away must
      // have passed the fabric and been answered first, because the model takes each one as seen
      // by a down domain.
      for (int k = 0; k < num_ep; k++) if (!domain_free(k)) candidates.push_back(k);
      if (candidates.size() != 0 && (domains_out() >= 2 || rng.chance(50))) begin
        e = candidates[rng.below(candidates.size())];
        line("status fails");
        line("wait idle");
        if (stopped[e]) begin
          line($sformatf("clock start ep=%0d", e));
          stopped[e] = 0;
          count("core clock restarted");
        end else begin
          line($sformatf("core_reset ep=%0d release after=%0d", e, rng.below(400)));
          held[e] = 0;
          count("core reset released");
        end
        after_domain(e);
        return;
      end

      candidates.delete();
      for (int k = 0; k < num_ep; k++) if (domain_free(k)) candidates.push_back(k);
      e = candidates[rng.below(candidates.size())];
      g = group_of(e);
      quiet_domain(e);
      roll = rng.below(3);
      case (roll)
        // Stop the clock with shift data or a WRAP still queued
        0: begin
          if (g != null && !awaiting[g.id] && rng.chance(60)) begin
            shift_line($sformatf("shift g%0d pat=atpg_%04d", g.id, rng.below(8)));
            awaiting[g.id] = 1;
          end else if (e >= first_wrapped) begin
            long_wrap(e);
          end
          sign_before(g, 1);
          line($sformatf("clock stop ep=%0d busy", e));
          stopped[e] = 1;
          count("core clock stopped");
        end

        // Reset the core in the middle of a WRAP, or between commands
        1: begin
          if (e >= first_wrapped && rng.chance(70)) long_wrap(e);
          sign_before(g, 1);
          hold = 20 + rng.below(400);
          line($sformatf("core_reset ep=%0d ns=%0d after=%0d", e, hold, 20 + rng.below(1500)));
          count("core reset");
          after_domain(e);
        end
        default: begin
          sign_before(g, 1);
          line($sformatf("core_reset ep=%0d hold after=%0d", e, rng.below(300)));
          held[e] = 1;
          count("core reset held");
        end
      endcase
    endtask

    // A reset or cut of the link, in the middle of a SHIFT packet or between packets
    task link_event();
      string kind;
      string text;
      int ready[$];
      int ids[$];
      int choice;
      launch_all();
      line("wait idle");
      choice = rng.below(5);
      case (choice)
        0: kind = "net_reset";
        1: kind = "srst";
        2: kind = "tp_reset";
        3: kind = "trst";
        default: kind = "disable";
      endcase

      // Answers and WRAP packets in flight when it hits. A tester reset drops the answers that are
      // waiting in the output queue, and the model cannot tell which those are.
      if (kind != "tp_reset") begin
        if (rng.chance(50)) status_query();
        if (rng.chance(50)) wrap_ops();
      end
      if (groups.size() != 0)
        sign_before(groups[sign_rng.below(groups.size())], kind != "tp_reset");
      ready_groups(ready);
      if (rng.chance(70) && ready.size() != 0) begin
        pick(ready, ids);
        text = $sformatf("shift %s pat=atpg_%04d cut=%s@1", group_names(ids), rng.below(8), kind);
        if (rng.chance(50)) text = {text, $sformatf(":%0d", 2 + 2 * rng.below(2))};
        shift_line(text);
        foreach (ids[i]) awaiting[ids[i]] = 1;
        count({"cut by ", kind, " in a SHIFT packet"});
      end else begin
        line({"event ", kind});
        count({kind, " between packets"});
      end
      line("sync");
      if (rng.chance(50)) line("status root");
      if (kind == "net_reset" || kind == "srst") begin
        for (int e = 0; e < num_ep; e++) if (rng.chance(15)) line($sformatf("wir ep=%0d read", e));
        line("settle");
        draw_groups();
      end
    endtask

    // New groups once every pattern has been launched
    task regroup();
      launch_all();
      draw_groups();
      count("regroup");
    endtask

    // A new divider for one member of a group with its pattern open, which aborts it there
    task divider_write();
      int waiting[$];
      hunt_group g;
      int e;
      bit [7:0] divider;
      bit [7:0] shape;
      awaiting_groups(waiting);
      if (waiting.size() == 0) begin
        common_write();
        return;
      end
      foreach (groups[i]) if (groups[i].id == waiting[0]) g = groups[i];
      e = g.eps[rng.below(g.eps.size())];
      divider = 8'(1 + rng.below(4));
      shape = {1'b0, 2'(g.mode), 5'(env.model.ep[e].chains)};
      line($sformatf("cfg dom=%0d reg=EP_SHAPE val='h%02h%02h", e, divider, shape));
      count("divider written during a pattern");
    endtask

    // ---------------------------------------------------------------------------------------------
    // Program

    task start();
      int faults;
      line("ir TAM_EN");
      line("sync");
      draw_groups();

      // Stuck captures in one or two endpoints
      faults = 1 + rng.below(2);
      repeat (faults) begin
        int e;
        int chain;
        int flop;
        e = rng.below(num_ep);
        chain = rng.below(env.cfg.chains[e]);
        flop = rng.below(env.cfg.lengths[e]);
        line($sformatf("fault set ep=%0d chain=%0d flop=%0d val=%0d", e, chain, flop, rng.below(2)
             ));
      end

      // Noise on the masked scan-out bits of some endpoints
      if (sign_rng.chance(knobs.noise)) begin
        int eps[$];
        for (int e = 0; e < num_ep; e++) if (sign_rng.chance(50)) eps.push_back(e);
        if (eps.size() == 0) eps.push_back(sign_rng.below(num_ep));
        line({"noise on ep=", ep_list(eps)});
        count("noise on masked bits");
      end
      line("wait idle");
    endtask

    task step();
      int roll;
      int waiting[$];
      awaiting_groups(waiting);
      if (waiting.size() != 0 && rng.chance(knobs.launch)) begin
        launch_some();
        if (sign_rng.chance(knobs.sign)) sign_some();
        return;
      end
      case (draw_step())
        StepPattern: pattern();
        StepCommon: common_write();
        StepWrap: wrap_ops();
        StepStatus: status_query();
        StepUnload: unload();
        StepCheck: quiet_check();
        StepDomain: domain_event();
        StepLink: link_event();
        StepRegroup: regroup();
        default: divider_write();
      endcase
      if (sign_rng.chance(knobs.sign)) sign_some();
    endtask

    // Draw a step kind in proportion to its weight
    function hunt_step_e draw_step();
      int roll;
      roll = rng.below(knobs.total_weight());
      for (int k = 0; k < NumStepKinds; k++) begin
        if (roll < knobs.step_weights[k]) return hunt_step_e'(k);
        roll -= knobs.step_weights[k];
      end
      return StepDivider;
    endfunction

    // Bring every domain back, launch what is open and compare everything once more
    task finish();
      launch_all();
      line("status fails");
      line("wait idle");
      for (int e = 0; e < num_ep; e++) begin
        if (stopped[e]) line($sformatf("clock start ep=%0d", e));
        if (held[e]) line($sformatf("core_reset ep=%0d release", e));
        stopped[e] = 0;
        held[e] = 0;
      end
      line("settle");
      sign_close();
      line("status fails");
      line("wait idle");
      line("check counts");
      line("check common");
      line("check wrapper");
      line("check tam");
      foreach (actions[name]) env.say($sformatf("action %s: %0d", name, actions[name]));
      env.say(check_summary());
    endtask

    // A LAUNCH of every group at divider 4 with a network reset after it, the reset moved in steps
    // of 2 ns from one round to the next, so that in some rounds a capture request rises in the
    // first core cycle after the reset and is then cut off. The long tiles would hold the LAUNCH
    // back past a window placed from the LAUNCH line, so each of them is swept in rounds of its
    // own, with the window placed on its own last shift pulse.
    task reset_sweep(int first_ns, int last_ns);
      line("ir TAM_EN");
      line("sync");
      for (int wait_ns = first_ns; wait_ns <= last_ns; wait_ns += 2) short_round(wait_ns);
      for (int e = 0; e < num_ep; e++) begin
        if (env.cfg.lengths[e] < LongLength) continue;
        for (int wait_ns = first_ns; wait_ns <= last_ns; wait_ns += 2) begin
          long_round(e, wait_ns - first_ns - LastPulseLead);
        end
      end
      line("status fails");
      line("wait idle");
    endtask

    // Define the groups of a sweep round. The long tiles are left out, except the target where it
    // is one of them.
    task sweep_groups(int target, output string names);
      int members[$];
      string list;
      names = "";
      for (int k = 0; k < shape_count; k++) begin
        int e;
        e = shape_eps[k][0];
        members = shape_eps[k];
        if (env.cfg.lengths[e] >= LongLength) begin
          if (!(target inside {shape_eps[k]})) continue;
          members = '{target};
        end
        list = ep_list(members);
        line($sformatf(
             "group g%0d ep=%s chans=%0d len=%0d div=4 cmp=on",
             k,
             list,
             env.cfg.chains[e],
             env.cfg.lengths[e]
             ));
        names = {names, either(names == "", "", ","), $sformatf("g%0d", k)};
      end
    endtask

    // Reset the network a fixed time after the LAUNCH line
    task short_round(int wait_ns);
      string names;
      sweep_groups(-1, names);
      line("wait idle");
      line($sformatf("shift %s pat=atpg_0000", names));
      line($sformatf("launch %s pulses=2", names));
      line($sformatf("wait ns=%0d", wait_ns));
      line("event net_reset");
      line("sync");
      line("settle");
    endtask

    // Reset the network offset_ns after the target's last shift pulse of the pattern, a negative
    // offset falling inside its shift. The target shifts alone among the long tiles, so that its
    // last pulses come at its own shift period and the last one can be foreseen from an earlier
    // one.
    task long_round(int target, int offset_ns);
      string names;
      real period_ns;
      int lead_pulses;
      int unsigned goal;
      string side;
      sweep_groups(target, names);
      line("wait idle");
      period_ns = 4 * env.cfg.core_period_ns[target];
      lead_pulses = int'($ceil(LastPulseLead / period_ns));
      goal = env.vif.shift_pulses[target] + env.cfg.lengths[target] - lead_pulses;
      if (offset_ns < 0) side = $sformatf("%0d ns before", -offset_ns);
      else side = $sformatf("%0d ns after", offset_ns);
      env.say($sformatf("tile %0d: network reset %s its last shift pulse", target, side));
      line($sformatf("shift %s pat=atpg_0000", names));
      line($sformatf("launch %s pulses=2", names));

      // Place the reset from a pulse shortly before the last one
      env.drain();
      env.check(env.vif.shift_pulses[target] < goal, $sformatf(
                "tile %0d reached its last %0d shift pulses before the LAUNCH was sent",
                target,
                lead_pulses
                ));
      wait (env.vif.shift_pulses[target] >= goal);
      #((lead_pulses * period_ns + offset_ns) * 1ns);

      // Reset at once, because the event command waits 500 ns after the last word sent
      snapshot();
      env.say("> event net_reset");
      env.link_event("net_reset");
      sample_line("event net_reset");
      settle_checks();
      line("sync");
      line("settle");
    endtask

    task run(int steps);
      start();
      for (int i = 1; i <= steps; i++) begin
        env.say($sformatf(
                "step %0d of %0d, %0d passed, %0d failed", i, steps, env.passed, env.failed));
        step();
      end
      finish();
    endtask
  endclass
endpackage
