// Top-level test environment

// Chain layouts in up to three bands of endpoint ids. Band b holds the ids below ends[b] that no
// earlier band holds, and the ids past the last band have one chain of one cell.
typedef int unsigned bands_t[3];

function automatic logic [MaxEp-1:0][4:0] banded_chains(bands_t ends, bands_t counts);
  banded_chains = '{default: 5'd1};
  for (int e = 0; e < MaxEp; e++) begin
    for (int b = 2; b >= 0; b--) if (e < ends[b]) banded_chains[e] = 5'(counts[b]);
  end
endfunction

function automatic logic [MaxEp-1:0][11:0] banded_lengths(bands_t ends, bands_t lengths);
  banded_lengths = '{default: 12'd1};
  for (int e = 0; e < MaxEp; e++) begin
    for (int b = 2; b >= 0; b--) if (e < ends[b]) banded_lengths[e] = 12'(lengths[b]);
  end
endfunction

class ctm_env_cfg;
  string name;
  int num_branches;
  int hops;
  int num_ep;
  int chains[MaxEp];
  int lengths[MaxEp];
  real core_period_ns[MaxEp];

  // Core clocks at their nominal period and phase 0, so that the edges of clocks alike share time
  // steps, for endpoints that a full-size test leaves idle
  bit core_aligned[MaxEp];
  longint watchdog_cycles;
  bit wrappers;
  bit lifo_clock;

  function new(string name, int num_branches, int hops);
    this.name = name;
    this.num_branches = num_branches;
    this.hops = hops;
    num_ep = num_branches * hops;
    watchdog_cycles = 200000;
    for (int e = 0; e < MaxEp; e++) begin
      chains[e] = 1;
      lengths[e] = 1;
      core_period_ns[e] = 5.0;
    end
  endfunction

  // Take the chain layout of the harness for the endpoints in use
  function void set_layout(logic [MaxEp-1:0][4:0] layout_chains,
                           logic [MaxEp-1:0][11:0] layout_lengths);
    for (int e = 0; e < num_ep; e++) begin
      chains[e]  = 32'(layout_chains[e]);
      lengths[e] = 32'(layout_lengths[e]);
    end
  endfunction
endclass

class ctm_env;
  virtual ctm_tb_if vif;
  ctm_env_cfg cfg;
  ctm_patterns patterns;
  ctm_ate ate;
  ctm_ref_model model;
  int unsigned seed;
  bit dry_run;

  int passed;
  int failed;

  // Tester stream
  bit [31:0] tx_q[$];
  longint words_sent;
  longint mark_index;
  realtime mark_time;
  bit mark_next;
  bit after_reset;
  bit hold_tx;
  int align_words = 2;

  // Time for which a net_reset event holds net_rst_ni low
  realtime net_reset_hold = 100ns;

  // Tester clock pauses running beside the program
  int pausing;
  int unsigned pause_seed;

  // Efficiency window
  bit window_on;
  longint window_words;
  longint window_bits;

  // Tester output
  bit [31:0] rx_q[$];
  int responses;
  int stalls[MaxEp];
  int unsigned held_seen[MaxEp];
  int unsigned pin_errors_seen[MaxEp];
  realtime last_cfg_done;
  realtime last_error;
  int cfg_done_count;

  // Tester output under a network reset
  localparam real TesterPeriodPs = 3333.0;
  int quiet_edges = 1;
  bit cut_open;
  bit cut_counting;
  int cut_edges;
  bit cut_header_due;
  ctm_exp cut_root_q[$];
  ctm_exp cut_ep_q[MaxEp][$];

  // Last RLSHIFT sent, for resets placed on the decoder's output
  ctm_packet rl_last;
  int unsigned rl_base;
  int unsigned body_at_reset;
  bit body_seen;

  function new(virtual ctm_tb_if vif, ctm_env_cfg cfg);
    string path;
    this.vif = vif;
    this.cfg = cfg;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    dry_run = $test$plusargs("dry_run");
    void'($value$plusargs("watchdog=%d", cfg.watchdog_cycles));
    pause_seed = 32'h2545_F491 ^ seed;
    patterns = new();
    path = ctm_env_getenv("CTM_BUILD");
    if (path == "") path = {ctm_env_getenv("CTM_ROOT"), "/build"};
    path = {path, "/test/", cfg.name, "/gen/patterns.txt"};
    if (!patterns.load(path)) $display("[env] no pattern file at %s", path);
    ate = new(patterns, cfg.num_ep);
    ate.seed ^= seed;
    begin
      string setting;
      if ($value$plusargs("rlshift=%s", setting)) ate.run_length = run_length_setting(setting);
    end
    for (int e = 0; e < MaxEp; e++) ate.core_period_ns[e] = cfg.core_period_ns[e];
    model = new(cfg.num_branches, cfg.hops, patterns, cfg.chains, cfg.lengths);
    if (cfg.wrappers) model.set_wrappers();
    if (cfg.wrappers && cfg.lifo_clock) begin
      model.ep[cfg.num_ep-cfg.num_branches].wrap.run_func_clock();
    end
    for (int e = 0; e < cfg.num_ep; e++) begin
      model.ep[e].chain_known = 0;
    end
    model.noise_seed ^= seed;

    // Stop at once when the MISR steps differ from the specification's example, because every
    // signature prediction would be wrong
    begin
      string error;
      error = misr_example_error();
      if (error != "") begin
        $error("MISR does not match the worked example: %s", error);
        check(0, {"MISR matches the worked example: ", error});
        finish();
      end
      check(1, "MISR matches the worked example");
      $display("[env] MISR steps match the worked example of the specification");
    end
  endfunction

  function void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[%0t ns] FAIL: %s", $time / 1000, what);
    end
  endfunction

  function void say(string text);
    $display("[%0t ns] %s", $time / 1000, text);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Start-up

  task start();
    fork
      tester();
      monitor();
      watchdog();
    join_none
  endtask

  // Clocks with a spread of 0.5 % around nominal and random phase, then every reset released
  task power_on();
    int unsigned state;
    state = 32'h9E37_79B9 ^ seed;
    vif.tck_run = 1;
    vif.tp_clk_run = 1;

    // Draw the core clocks before the harness starts them at 1 ps
    for (int e = 0; e < MaxEp; e++) begin
      real nominal;
      int  spread;
      state = state * 1664525 + 1013904223;
      spread = int'(state >> 22) % 1001 - 500;
      nominal = cfg.core_period_ns[e] * 1000.0;
      core_period_ps[e] = int'(nominal * (1.0 + spread / 100000.0));
      state = state * 1664525 + 1013904223;
      core_phase_ps[e] = (state >> 8) % core_period_ps[e];
      if (cfg.core_aligned[e]) begin
        core_period_ps[e] = int'(nominal);
        core_phase_ps[e]  = 0;
      end
      core_clk_run[e] = 1;
      fault_en[e] = 0;
    end

    // Start every reset high and give it a falling edge at 1 ps, since the flops start random
    vif.trst_n = 1;
    vif.tp_rst_n = 1;
    vif.net_rst_n = 1;
    vif.core_rst_n = '1;
    vif.tms = 1;
    vif.tdi = 0;
    vif.tp_valid = 0;
    vif.tp_data = '0;
    #1;
    vif.trst_n = 0;
    vif.tp_rst_n = 0;
    vif.net_rst_n = 0;
    vif.core_rst_n = '0;
    #50ns;

    // Keep every reset asserted until the harness has turned the assertions on
    wait (vif.assertions_on);
    #10ns;
    vif.core_rst_n = '1;
    vif.tp_rst_n = 1;
    vif.trst_n = 1;
    #20ns;
    vif.net_rst_n = 1;
    #2us;
    tap_reset();
    model.settle();
    say("reset released");
  endtask

  // -----------------------------------------------------------------------------------------------
  // Tester port

  // Present one 64-bit word per tp_clk, using at most 4 words of skid after tp_stop_o
  task tester();
    int credit;
    credit = 0;
    forever begin
      @(posedge vif.tp_clk);
      if (dry_run) begin
        words_sent += tx_q.size();
        tx_q.delete();
        continue;
      end
      if (vif.tp_rst_n !== 1'b1) begin
        credit = 0;
        vif.tp_valid <= 1'b0;
        continue;
      end

      // Spend no skid after a reset or cut, because words before tp_stop_o falls can be dropped
      if (hold_tx || after_reset) credit = 0;
      if (hold_tx) begin
        vif.tp_valid <= 1'b0;
        continue;
      end
      if (after_reset && vif.tp_stop === 1'b0) after_reset = 0;
      if (vif.tp_stop === 1'b0) credit = 4;
      if (tx_q.size() >= 2 && (vif.tp_stop === 1'b0 || credit > 0)) begin
        if (vif.tp_stop !== 1'b0) begin
          credit--;
          model.hit("skid word presented after tp_stop_o");
        end
        vif.tp_valid <= 1'b1;
        vif.tp_data  <= {tx_q[1], tx_q[0]};
        void'(tx_q.pop_front());
        void'(tx_q.pop_front());
        words_sent += 2;
        if (words_sent > mark_index && words_sent - 2 <= mark_index) mark_time = $realtime;
      end else begin
        vif.tp_valid <= 1'b0;
      end
    end
  endtask

  function void queue_words(const ref bit [31:0] words[$], input int count);
    for (int i = 0; i < count; i++) begin
      model.stream_position = words_sent + tx_q.size();
      tx_q.push_back(words[i]);
      model.word(words[i]);
    end
    if (window_on) window_words += count;
  endfunction

  // Queue a packet and one or two idle words, keeping 64-bit alignment
  function void queue_packet(ctm_packet p);
    bit [31:0] words[$];
    if (mark_next) begin
      mark_index = words_sent + tx_q.size() + p.words.size() - 1;
      mark_next  = 0;
    end
    words = p.words;
    words.push_back(0);
    while (misalignment(words.size()) != 0) words.push_back(0);
    queue_words(words, words.size());
    if (window_on) window_bits += p.payload_bits;
  endfunction

  // Words by which the stream would end off a whole tester word or beat after count more words
  function int misalignment(int count);
    return int'((words_sent + tx_q.size() + count) % align_words);
  endfunction

  function void queue_sync();
    bit [31:0] words[$];
    words = '{SyncWord0, SyncWord1, SyncWord2, 32'h0};
    queue_words(words, 4);
  endfunction

  // Wait until every queued word has been presented
  virtual task drain();
    while (tx_q.size() != 0) @(posedge vif.tp_clk);
    repeat (2) @(posedge vif.tp_clk);
  endtask

  // Wait until the framer has taken every presented word. A cut drops the words that the tester
  // port still holds, and the model has already taken them in, so an event placed behind a packet
  // must wait for them while the fabric holds the stream back.
  task settle_ingress();
    realtime limit;
    if (!ingress_probed) return;
    limit = $realtime + 200us;
    while (ingress_holding && $realtime < limit) @(posedge vif.net_clk);
    if (ingress_holding) check(0, "the framer took every presented word before the event");
  endtask

  // -----------------------------------------------------------------------------------------------
  // Tester output and scoreboard

  task monitor();
    forever begin
      @(posedge vif.tp_clk);
      if (vif.tp_rst_n !== 1'b1) begin
        if (rx_q.size() != 0) check_partial("tester reset");
        rx_q.delete();
        continue;
      end

      // Close a network reset's cut once the output must be quiet
      if (cut_counting) cut_edges++;
      if (cut_open && cut_counting && cut_edges > quiet_edges) begin
        close_cut();
        check(vif.tp_out_valid === 1'b0, $sformatf(
              "tp_out_valid_o low after edge %0d of the network reset", cut_edges - 1));
      end

      if (vif.tp_out_valid === 1'b1) begin
        if (cut_header_due) begin
          check(header_ok(vif.tp_out_data[31:0]) && vif.tp_out_data[31:28] >= RspCfgDone &&
                  vif.tp_out_data[31:28] <= RspSign, $sformatf(
                "first word after the network reset heads a response (%016h)", vif.tp_out_data));
          cut_header_due = 0;
        end
        rx_q.push_back(vif.tp_out_data[31:0]);
        rx_q.push_back(vif.tp_out_data[63:32]);
        if (cut_open) begin
          swap_cut_queues();
          parse_output();
          swap_cut_queues();
        end else begin
          parse_output();
        end
      end else if (vif.tp_out_valid !== 1'b0) begin
        check(0, "tp_out_valid_o is not a known value");
      end else if (vif.tp_out_data !== '0) begin
        check(0, $sformatf("tp_out_data_o is %016h while tp_out_valid_o is low", vif.tp_out_data));
      end
    end
  endtask

  // Hold the answers owed before a network reset apart, for the words that can still arrive
  function void open_cut(bit counting);
    cut_root_q = model.root_q;
    model.root_q.delete();
    for (int e = 0; e < cfg.num_ep; e++) begin
      cut_ep_q[e] = model.ep_q[e];
      model.ep_q[e].delete();
    end
    cut_open = 1;
    cut_counting = counting;
    cut_edges = 0;
    cut_header_due = 0;
  endfunction

  function void swap_cut_queues();
    ctm_exp held[$];
    held = model.root_q;
    model.root_q = cut_root_q;
    cut_root_q = held;
    for (int e = 0; e < cfg.num_ep; e++) begin
      held = model.ep_q[e];
      model.ep_q[e] = cut_ep_q[e];
      cut_ep_q[e] = held;
    end
  endfunction

  // Check the words of a cut response and drop the answers that died with the network
  function void close_cut();
    if (rx_q.size() != 0) begin
      swap_cut_queues();
      check_partial("network reset");
      swap_cut_queues();
    end else begin
      say($sformatf("network reset: no response open at the tester output"));
    end
    rx_q.delete();
    cut_root_q.delete();
    for (int e = 0; e < cfg.num_ep; e++) cut_ep_q[e].delete();
    cut_open = 0;
    cut_counting = 0;
    cut_header_due = 1;
  endfunction

  // Compare the words received of a response that a reset cut with the model's words at the same
  // positions. The answer stays queued, since the model decides elsewhere what a reset drops.
  function void check_partial(string cause);
    bit [31:0] header;
    bit [7:0] source;
    bit root;
    int length;
    int first;
    int data_words;
    ctm_exp expected;
    header = rx_q[0];
    source = rx_q[1][7:0];
    root = source == RootId;
    length = header[15:0];
    if (!root && source >= cfg.num_ep) begin
      check(0, $sformatf("%s cut a response from unknown source %0d", cause, source));
      return;
    end

    // Find the answer, passing over optional ones of another type
    expected = null;
    if (root) begin
      foreach (model.root_q[i]) begin
        if (model.root_q[i].kind == header[31:28]) begin
          expected = model.root_q[i];
          break;
        end
        if (!model.root_q[i].optional) break;
      end
    end else if (model.ep_q[source].size() != 0) begin
      expected = model.ep_q[source][0];
    end
    if (expected == null) begin
      check(0, $sformatf("%s cut response %08h %08h, none expected", cause, rx_q[0], rx_q[1]));
      return;
    end
    say($sformatf("%s cut %s after %0d of %0d words", cause, expected.what, rx_q.size(),
                  length + 2));

    // Header and source word
    check(header_ok(header) && header[31:28] == expected.kind, $sformatf(
          "%s: header %08h before the %s", expected.what, header, cause));
    first = 0;
    if (expected.kind inside {RspUnload, RspWrap}) begin
      first = 5 * expected.chunks_seen;
      check(rx_q[1][31:16] == 16'(expected.chunks_seen) && source == expected.source, $sformatf(
            "%s: source word %08h of chunk %0d before the %s", expected.what, rx_q[1],
            expected.chunks_seen, cause));
    end else begin
      check(length == expected.data.size() + 1 && expected.code_ok(rx_q[1][15:8]) &&
              rx_q[1][31:16] == expected.sequence_number && rx_q[1][7:0] == expected.source,
            $sformatf(
            "%s: header %08h and source word %08h before the %s", expected.what, header, rx_q[1],
            cause));
    end

    // Data words before the cut
    data_words = rx_q.size() - 2;
    if (data_words > length - 1) data_words = length - 1;
    for (int i = 0; i < data_words; i++) begin
      int k;
      k = first + i;
      if (k >= expected.data.size()) begin
        check(0, $sformatf("%s: data word %0d is beyond the model's %0d", expected.what, k,
                           expected.data.size()));
      end else if (!(first == 0 && expected.range_word == i) &&
                   !(expected.sign_answer && rx_q[1][15:8] == SignVoid)) begin
        check(((rx_q[2+i] ^ expected.data[k]) & expected.care[k]) == 0, $sformatf(
              "%s: data word %0d %08h before the %s, model %08h/%08h", expected.what, k,
              rx_q[2+i], cause, expected.data[k], expected.care[k]));
      end
    end
  endfunction

  function void parse_output();
    forever begin
      bit [31:0] header;
      int length;
      int total;
      int padded;
      ctm_rsp rsp;
      if (rx_q.size() < 2) return;
      header = rx_q[0];
      if (header == 0) begin
        check(rx_q[1] == 0, $sformatf("response starts in the high half (%08h)", rx_q[1]));
        void'(rx_q.pop_front());
        void'(rx_q.pop_front());
        continue;
      end
      length = header[15:0];
      if (!header_ok(
              header
          ) || header[19:16] != 0 || header[31:28] < RspCfgDone || header[31:28] > RspSign || length < 1 ||
              length > 6) begin
        check(0, $sformatf("bad response header %08h", header));
        void'(rx_q.pop_front());
        void'(rx_q.pop_front());
        continue;
      end
      total  = length + 2;
      padded = total + total % 2;
      if (rx_q.size() < padded) return;
      check(packet_crc(rx_q, length + 1) == rx_q[length+1], $sformatf(
            "response CRC for header %08h", header));
      if (total % 2 != 0) check(rx_q[total] == 0, "idle word after an odd response");
      rsp = new();
      rsp.kind = header[31:28];
      rsp.sequence_number = rx_q[1][31:16];
      rsp.code = rx_q[1][15:8];
      rsp.source = rx_q[1][7:0];
      for (int i = 2; i <= length; i++) rsp.data.push_back(rx_q[i]);
      rsp.arrival = $realtime;
      repeat (padded) void'(rx_q.pop_front());
      receive(rsp);
    end
  endfunction

  // Compare with the head of the source's own queue, since only per-source order is fixed
  function void receive(ctm_rsp rsp);
    ctm_exp expected;
    bit root;
    root = rsp.source == RootId;
    responses++;
    model.hit($sformatf("response type %0d", rsp.kind));
    if (rsp.kind == RspCfgDone) begin
      last_cfg_done = rsp.arrival;
      cfg_done_count++;
    end
    if (rsp.kind == RspError) last_error = rsp.arrival;
    if (rsp.kind == RspStatus && !root && rsp.source < MaxEp && rsp.data.size() == 5) begin
      stalls[rsp.source] = rsp.data[2][31:16];
    end
    if (rsp.kind == RspStatus && !root && rsp.source < cfg.num_ep && rsp.code == 1) begin
      model.hit({"domain-down status answer after ", model.ep[rsp.source].down_cause});
    end
    if (!root && rsp.source >= cfg.num_ep) begin
      check(0, {"response from an unknown source: ", rsp.image()});
      return;
    end
    forever begin
      if (root ? model.root_q.size() == 0 : model.ep_q[rsp.source].size() == 0) begin
        check(0, {"unexpected response: ", rsp.image()});
        return;
      end
      expected = root ? model.root_q[0] : model.ep_q[rsp.source][0];

      // Bound the framer word count by the words presented since the CRC word
      if (expected.range_word >= 0) begin
        longint later;
        later = words_sent - expected.range_stream - 1;
        expected.range_high = expected.range_low + (later > 0 ? later : 0);
      end

      // Wrapper data is compared chunk by chunk
      if (expected.kind == RspWrap && rsp.kind == RspWrap) begin
        receive_wrap(expected, rsp);
        return;
      end

      // Unload data is compared once its last chunk has arrived
      if (expected.kind == RspUnload && rsp.kind == RspUnload) begin
        check(
            rsp.sequence_number == expected.chunks_seen && rsp.data.size() >= 1 &&
              rsp.data.size() <= 5,
            $sformatf("UNLOAD_DATA chunk %0d: %s", expected.chunks_seen, rsp.image()));
        expected.chunks_seen++;
        foreach (rsp.data[i]) expected.collected.push_back(rsp.data[i]);
        if (expected.chunks_seen % 100 == 0) begin
          say($sformatf("%s: %0d of %0d chunks", expected.what, expected.chunks_seen,
                        (expected.data.size() + 4) / 5));
        end
        if (rsp.code == 1) begin
          bit same;
          if (expected.chunks_seen > 1) model.hit("UNLOAD_DATA in more than one chunk");
          same = expected.collected.size() == expected.data.size();
          foreach (expected.data[i]) begin
            if (same && ((expected.collected[i] ^ expected.data[i]) & expected.care[i]) != 0)
              same = 0;
          end
          check(same, $sformatf(
                "%s: %0d words, %0d expected",
                expected.what,
                expected.collected.size(),
                expected.data.size()
                ));
          pop(root, rsp.source);
        end
        return;
      end
      if (expected.agrees(
              rsp
          ) || (expected.alternative != null && expected.alternative.agrees(
              rsp
          ))) begin
        check(1, expected.what);
        if (!root) model.answer_seen(expected, rsp);
        pop(root, rsp.source);
        return;
      end
      if (expected.optional) begin
        pop(root, rsp.source);
        continue;
      end
      check(0, $sformatf(
            "%s\n    expected %s\n    received %s", expected.what, expected.image(), rsp.image()));
      pop(root, rsp.source);
      return;
    end
  endfunction

  // Check one WRAP_DATA chunk against the words the model predicts for its packet
  function void receive_wrap(ctm_exp expected, ctm_rsp rsp);
    bit final_chunk;
    bit down;
    bit same;
    int first;
    final_chunk = rsp.code[0];
    down = rsp.code[1];
    check(rsp.sequence_number == expected.chunks_seen && rsp.code[7:2] == 0, $sformatf(
          "%s chunk %0d numbered, received %s", expected.what, expected.chunks_seen, rsp.image()));
    if (down) begin
      check(final_chunk && rsp.data.size() == 0 && (expected.down_ok || expected.down_only),
            $sformatf("%s answered domain-down after %0d chunks: %s", expected.what,
                      expected.chunks_seen, rsp.image()));
      model.hit("WRAP_DATA domain-down answer");
      if (!expected.down_only && expected.wrap_before == null) begin
        model.hit($sformatf("WRAP cut by a domain loss after %0s chunks",
                            expected.chunks_seen == 0 ? "no" : "some"));
      end
      if (expected.wrap_before != null) model.hit("WRAP right after a reset answered domain-down");
      model.ep[rsp.source].dropped_known = 0;
      model.ep[rsp.source].stop_window = 0;

      // The packet was dropped, so the wrapper is back where it was before it
      if (expected.wrap_before != null && expected.chunks_seen == 0) begin
        if (expected.wrap.serial == expected.wrap_serial) begin
          expected.wrap.restore(expected.wrap_before);
        end else begin
          expected.wrap.core_known  = 0;
          expected.wrap.wrstn_known = 0;
        end
      end
      expected.wrap.outstanding--;
      pop(0, rsp.source);
      return;
    end
    if (expected.down_only) begin
      check(0, $sformatf("%s\n    expected the domain-down answer\n    received %s", expected.what,
                         rsp.image()));
      expected.wrap.outstanding--;
      pop(0, rsp.source);
      return;
    end
    first = 5 * expected.chunks_seen;
    same  = final_chunk ? rsp.data.size() <= 4 && first + rsp.data.size() == expected.data.size() :
        rsp.data.size() == 5;
    foreach (rsp.data[i]) begin
      if (first + i >= expected.data.size()) same = 0;
      else if (((rsp.data[i] ^ expected.data[first+i]) & expected.care[first+i]) != 0) same = 0;
    end
    check(same, $sformatf("%s chunk %0d\n    expected %s\n    received %s", expected.what,
                          expected.chunks_seen, expected.image(), rsp.image()));
    expected.chunks_seen++;
    if (final_chunk) begin
      if (expected.chunks_seen > 1) model.hit("WRAP_DATA in more than one chunk");
      if (expected.wrap_before != null) model.hit("WRAP right after a reset executed");
      expected.wrap.outstanding--;
      pop(0, rsp.source);
    end
  endfunction

  function void pop(bit root, int source);
    if (root) void'(model.root_q.pop_front());
    else model.answered(source, model.ep_q[source].pop_front());
  endfunction

  // Wait until every predicted response has arrived
  task wait_idle(int timeout_us = 200);
    realtime limit;
    drain();
    if (dry_run) return;
    while (pausing != 0) #100ns;
    limit = $realtime + timeout_us * 1us;
    while (model.outstanding() != 0 && $realtime < limit) #100ns;
    check(model.outstanding() == 0, $sformatf("%0d responses still missing", model.outstanding()));
    #200ns;

    // Line the wrapper order checks up again, now that no WRAP is in flight
    for (int e = 0; e < cfg.num_ep; e++) begin
      wrap_scan_before[e].delete();
      wrap_wrck_count[e].delete();
      wrap_order_epoch[e]++;
      wrap_order_hold[e] = model.ep[e].down || model.ep[e].maybe_down ||
          !model.ep[e].pulses_known || model.ep[e].pulses_slack != 0;
    end
  endtask

  // Count network cycles in steps of one microsecond to keep the simulation fast
  task watchdog();
    longint cycles;
    cycles = 0;
    forever begin
      #1us;
      cycles += 600;
      if (cycles % 30000 == 0)
        say($sformatf("progress: %0d responses checked, %0d failures", responses, failed));
      if (cycles >= cfg.watchdog_cycles) begin
        check(0, $sformatf("watchdog expired after %0d network cycles", cycles));
        report_missing();
        finish();
      end
    end
  endtask

  // -----------------------------------------------------------------------------------------------
  // JTAG

  task tap_step(bit tms, bit tdi, output bit tdo);
    @(negedge vif.tck);
    vif.tms = tms;
    vif.tdi = tdi;
    @(posedge vif.tck);
    tdo = vif.tdo;
  endtask

  task tap_reset();
    bit tdo;
    repeat (5) tap_step(1, 0, tdo);
    tap_step(0, 0, tdo);
  endtask

  task ir_scan(bit [3:0] value, output bit [3:0] captured);
    bit tdo;
    tap_step(1, 0, tdo);
    tap_step(1, 0, tdo);
    tap_step(0, 0, tdo);
    tap_step(0, 0, tdo);
    for (int i = 0; i < 4; i++) begin
      tap_step(i == 3, value[i], tdo);
      captured[i] = tdo;
      check(vif.tdo_en === 1'b1, "tdo_en_o high in Shift-IR");
    end
    tap_step(1, 0, tdo);
    tap_step(0, 0, tdo);
  endtask

  task dr_scan(int bits, bit [63:0] value, output bit [63:0] captured);
    bit tdo;
    captured = '0;
    tap_step(1, 0, tdo);
    tap_step(0, 0, tdo);
    tap_step(0, 0, tdo);
    for (int i = 0; i < bits; i++) begin
      tap_step(i == bits - 1, value[i], tdo);
      captured[i] = tdo;
    end
    tap_step(1, 0, tdo);
    tap_step(0, 0, tdo);
  endtask

  virtual task tap_ctrl(bit [7:0] value);
    bit [ 3:0] ir;
    bit [63:0] dr;
    ir_scan(4'h8, ir);
    dr_scan(8, 64'(value), dr);
    repeat (4) @(posedge vif.tck);
  endtask

  virtual task tap_status(output bit [31:0] value);
    bit [ 3:0] ir;
    bit [63:0] dr;
    ir_scan(4'h9, ir);
    dr_scan(32, 0, dr);
    value = dr[31:0];
  endtask

  // Enable the tester port and wait for tp_stop_o to fall
  virtual task tap_enable();
    realtime limit;
    tap_ctrl(8'h01);
    limit = $realtime + 5us;
    while (vif.tp_stop !== 1'b0 && $realtime < limit) @(posedge vif.tp_clk);
    check(vif.tp_stop === 1'b0, "tp_stop_o falls after ENABLE");
  endtask

  // IR capture, IDCODE, BYPASS and TAM_CTRL read-back
  task check_jtag(bit [31:0] idcode);
    bit [ 3:0] ir;
    bit [63:0] dr;
    bit [63:0] data;
    tap_reset();
    dr_scan(32, 0, dr);
    check(dr[31:0] == idcode, $sformatf("IDCODE after Test-Logic-Reset reads %08h", dr[31:0]));
    ir_scan(4'h1, ir);
    check(ir == 4'b0001, $sformatf("Capture-IR loads 0001, read %04b", ir));
    dr_scan(32, 0, dr);
    check(dr[31:0] == idcode, $sformatf("IDCODE instruction reads %08h", dr[31:0]));
    data = 64'h0000_0000_0000_00B5;
    for (int k = 0; k < 3; k++) begin
      bit [3:0] code;
      code = k == 0 ? 4'hF : (k == 1 ? 4'h3 : 4'h0);
      ir_scan(code, ir);
      dr_scan(9, data, dr);
      check(dr[0] == 0 && dr[8:1] == data[7:0], $sformatf(
            "BYPASS for code %h reads %03h", code, dr[8:0]));
    end
    ir_scan(4'h8, ir);
    dr_scan(8, 64'hA5, dr);
    dr_scan(8, 64'h01, dr);
    check(dr[7:0] == 8'hA5, $sformatf("TAM_CTRL reads back %02h", dr[7:0]));
    repeat (4) @(posedge vif.tck);
  endtask

  // Compare TAM_STATUS with the model at a quiet point
  task check_tam_status();
    bit [31:0] value;
    tap_status(value);
    check(
        value[0] == model.synced && value[1] == 0 && value[7:2] == 0 &&
          value[15:8] == 8'(model.packet_errors) && value[23:16] == 8'(model.link_errors) &&
          (!model.lost_known || value[31:24] == 8'(model.lost)),
        $sformatf(
        "TAM_STATUS %08h, sync %0d packet errors %0d link errors %0d",
        value,
        model.synced,
        model.packet_errors,
        model.link_errors
        ));
  endtask

  // -----------------------------------------------------------------------------------------------
  // Resets and cuts

  virtual task link_event(string kind);
    say({"event ", kind});
    hold_tx = 1;
    case (kind)
      "trst": begin
        vif.trst_n = 0;
        model.cut();
        #100ns;
        vif.trst_n = 1;
        tap_reset();
        tap_enable();
      end
      "tp_reset": begin
        vif.tp_rst_n = 0;
        model.cut();
        model.lost_known = 0;
        foreach (model.root_q[i]) model.root_q[i].optional = 1;
        #100ns;
        vif.tp_rst_n = 1;
        @(posedge vif.tp_clk);
      end
      "disable": begin
        model.cut();
        tap_ctrl(8'h00);
        #200ns;
        tap_enable();
      end
      "net_reset": begin
        open_cut(1);
        vif.net_rst_n = 0;
        net_reset_done();
        #(net_reset_hold);
        vif.net_rst_n = 1;
      end

      // NET_SRST has asserted by the time the TAM_CTRL access returns, so the quiet edges are
      // counted from there, which is later than the reset itself
      "srst": begin
        open_cut(0);
        net_reset_pending = 1;
        tap_ctrl(8'h03);
        cut_counting = 1;
        net_reset_done();
        #100ns;
        tap_ctrl(8'h01);
      end
      default: check(0, {"unknown event ", kind});
    endcase
    after_reset = 1;
    hold_tx = 0;
  endtask

  // Apply a tester or network reset once the RLSHIFT has put out the given number of body words,
  // and check that its tokens still had words to send when the reset pin fell
  task body_event(string kind, int words, ctm_packet p);
    realtime limit;
    if (p == null || (kind != "net_reset" && kind != "tp_reset")) begin
      check(0, $sformatf("%s placed after %0d body words of an RLSHIFT", kind, words));
      return;
    end

    // Sample at the falling clock edge, when the probe's count of the rising edge has settled
    limit = $realtime + 100us;
    while ((rl_packets == rl_base || rl_body_words < words) && $realtime < limit) begin
      @(negedge vif.net_clk);
    end
    check(rl_packets != rl_base && rl_body_words >= words, $sformatf(
          "%0d body words of the RLSHIFT left the decoder before the %s", words, kind));
    check(rl_header == p.words[0], $sformatf(
          "decoder output is the RLSHIFT sent (header %08h, sent %08h)", rl_header, p.words[0]));
    if (rl_body_words < words) return;

    // Take the count when the reset pin falls, which the memory-fed build delays behind its ring
    // poll
    body_seen = 0;
    fork
      begin
        if (kind == "tp_reset") @(negedge vif.tp_rst_n);
        else @(negedge vif.net_rst_n);
        #1ps;
        body_at_reset = rl_body_words;
        body_seen = 1;
      end
    join_none

    // Let the watcher arm before link_event drives the pin, which it does without a delay
    #0;
    link_event(kind);
    check(body_seen, $sformatf("%s pin fell", kind));
    if (body_seen) check_body_left(kind, p, body_at_reset);
  endtask

  // Check that the reset fell inside a REPEAT that still had words to send
  function void check_body_left(string kind, ctm_packet p, int seen);
    int groups;
    int body;
    int index;
    int position;
    bit [1:0] operation;
    int count;
    int distance;
    bit found;
    groups = p.words[0][19:16];
    body = int'(p.words[1][15:0]) - 2 * groups;
    index = 2 + 2 * groups;
    position = 0;
    found = 0;
    while (index < p.words.size() - 1 && !found) begin
      operation = p.words[index][31:30];
      count = int'(p.words[index][15:0]) + 1;
      distance = int'(p.words[index][20:16]) + 1;
      if (seen < position + count) found = 1;
      else begin
        position += count;
        index += operation == 0 ? 1 + count : 1;
      end
    end
    say($sformatf("%s after %0d of %0d body words", kind, seen, body));
    check(seen < body, $sformatf(
          "RLSHIFT had body words left at the %s (%0d of %0d out)", kind, seen, body));
    check(found && operation == 1, $sformatf("%s falls inside a REPEAT", kind));
    if (found && operation == 1) begin
      say($sformatf("  inside the REPEAT of body words %0d to %0d, distance %0d, %0d words left",
                    position, position + count - 1, distance, position + count - seen));
    end
  endfunction

  // Responses still owed by the network die with it
  function void net_reset_done();
    net_resets++;
    net_reset_pending = 0;
    model.root_q.delete();
    for (int e = 0; e < cfg.num_ep; e++) model.ep_q[e].delete();
    model.net_reset();
    ate.forget_captures();
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Checks against the model

  function void check_common();
    int previous;
    previous = failed;
    for (int e = 0; e < cfg.num_ep; e++) begin
      if (model.ep[e].down) continue;
      for (int r = 0; r < NumCommon; r++) begin
        check(vif.common[e][r] === model.ep[e].common[r], $sformatf(
              "common_o[%0d][%0d] = 'h%04h, model 'h%04h",
              e,
              r,
              vif.common[e][r],
              model.ep[e].common[r]
              ));
      end
    end

    // Print the whole table once something differs
    if (failed != previous) begin
      for (int e = 0; e < cfg.num_ep; e++) begin
        say($sformatf(
            "  common_o[%0d] = %04h %04h %04h %04h, model %04h %04h %04h %04h",
            e,
            vif.common[e][0],
            vif.common[e][1],
            vif.common[e][2],
            vif.common[e][3],
            model.ep[e].common[0],
            model.ep[e].common[1],
            model.ep[e].common[2],
            model.ep[e].common[3]
            ));
      end
    end
  endfunction

  function void check_counts();
    for (int e = 0; e < cfg.num_ep; e++) begin
      ctm_ep_model s;
      s = model.ep[e];
      if (s.pulses_known && s.pulses_slack == 0) begin
        check(vif.shift_pulses[e] == s.pulses, $sformatf(
              "endpoint %0d fired %0d scan pulses, model %0d", e, vif.shift_pulses[e], s.pulses));
      end else if (s.pulses_known) begin
        check(vif.shift_pulses[e] <= s.pulses && vif.shift_pulses[e] + s.pulses_slack >= s.pulses,
              $sformatf("endpoint %0d fired %0d scan pulses, model %0d less up to %0d flushed", e,
                        vif.shift_pulses[e], s.pulses, s.pulses_slack));
        say($sformatf("endpoint %0d fired %0d scan pulses, model %0d less up to %0d flushed", e,
                      vif.shift_pulses[e], s.pulses, s.pulses_slack));
      end
      check(vif.captures[e] <= s.captures && vif.captures[e] + s.captures_slack >= s.captures,
            $sformatf("endpoint %0d ran %0d captures, model %0d less up to %0d dropped by resets",
                      e, vif.captures[e], s.captures, s.captures_slack));
      if (s.ctl_written) begin
        check(vif.captures_at_ctl[e] <= s.captures_at_ctl &&
                  vif.captures_at_ctl[e] + s.ctl_slack >= s.captures_at_ctl, $sformatf(
              "endpoint %0d TILE_CTL changed after %0d captures, model %0d less up to %0d",
              e,
              vif.captures_at_ctl[e],
              s.captures_at_ctl,
              s.ctl_slack
              ));
      end
      check(vif.model_errors[e] == 0, $sformatf("endpoint %0d broke the scan or capture protocol", e
            ));
    end
  endfunction

  // Wrapper controls at rest, WRSTN as the operations left it, and the pin checks of the harness
  function void check_wrapper();
    for (int e = 0; e < cfg.num_ep; e++) begin
      ctm_wrap_model w;
      w = model.ep[e].wrap;
      check(vif.wrap_any[e] === 1'b0, $sformatf("wrapper controls of endpoint %0d low at rest", e));
      if (w.wrstn_known && !model.ep[e].down && !model.ep[e].maybe_down) begin
        check(vif.wrstn[e] === w.wrstn, $sformatf(
              "wrstn_o[%0d] is %b, model %b", e, vif.wrstn[e], w.wrstn));
      end
    end
    check_wrap_pins();
  endfunction

  // Count only the pin errors since the last check, so that each one fails once
  function void check_wrap_pins();
    for (int e = 0; e < cfg.num_ep; e++) begin
      check(vif.wrap_errors[e] == pin_errors_seen[e], $sformatf(
            "endpoint %0d: %0d new wrapper pin errors", e, vif.wrap_errors[e] - pin_errors_seen[e]));
      pin_errors_seen[e] = vif.wrap_errors[e];
    end
  endfunction

  // Wrapped outputs were seen at their safe or clamped values during a shift since the last check
  function void check_held(const ref string tokens[$]);
    int eps[$];
    parse_ep_list(option(tokens, "ep", "0"), cfg.num_ep, eps);
    foreach (eps[i]) begin
      check(vif.wrap_held[eps[i]] > held_seen[eps[i]], $sformatf(
            "endpoint %0d: %0d core cycles of shift with outputs held", eps[i],
            vif.wrap_held[eps[i]] - held_seen[eps[i]]));
      say($sformatf("endpoint %0d held its outputs for %0d sampled core cycles of shift", eps[i],
                    vif.wrap_held[eps[i]] - held_seen[eps[i]]));
      held_seen[eps[i]] = vif.wrap_held[eps[i]];
    end
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Pattern programs

  function string option(const ref string tokens[$], input string name, input string default_value);
    foreach (tokens[i]) begin
      if (tokens[i].len() > name.len() && tokens[i].substr(0, name.len()) == {name, "="}) begin
        return tokens[i].substr(name.len() + 1, tokens[i].len() - 1);
      end
    end
    return default_value;
  endfunction

  function bit flag(const ref string tokens[$], input string name);
    foreach (tokens[i]) if (tokens[i] == name) return 1;
    return 0;
  endfunction

  function void group_list(string text, ref int ids[$]);
    string parts[$];
    ids.delete();
    split(text, ",", parts);
    foreach (parts[i]) ids.push_back(parts[i].substr(1, parts[i].len() - 1).atoi());
  endfunction

  function bit [7:0] register(string name);
    case (name)
      "TILE_CTL": return RegTileCtl;
      "COMMON1": return 8'h01;
      "COMMON2": return 8'h02;
      "COMMON3": return 8'h03;
      "CLEAR": return RegClear;
      "EP_GROUP": return RegEpGroup;
      "EP_SHAPE": return RegEpShape;
      "EP_LENGTH": return RegEpLength;
      "EP_TIMEOUT": return RegEpTimeout;
      default: return 8'(parse_number(name));
    endcase
  endfunction

  task run_file(string name);
    string path;
    int fd;
    string text;
    string line;
    path = name;
    if (name.len() == 0 || name[0] != "/")
      path = {ctm_env_getenv("CTM_ROOT"), "/dv/tests/cases/", name};
    fd = $fopen(path, "r");
    check(fd != 0, {"program ", name, " found"});
    if (fd == 0) return;
    text = "";
    while ($fgets(line, fd)) text = {text, line};
    $fclose(fd);
    say({"program ", name});
    run(text);
  endtask

  task run(string text);
    string lines[$];
    split(text, "\n", lines);
    foreach (lines[i]) begin
      string commands[$];
      string line;
      int hash;
      line = lines[i];
      hash = -1;
      for (int k = 0; k < line.len(); k++) if (line[k] == "#" && hash < 0) hash = k;
      if (hash == 0) continue;
      if (hash > 0) line = line.substr(0, hash - 1);
      split(line, ";", commands);
      if (commands.size() != 0 && is_wrap_command(commands[0])) wrap_line(commands);
      else foreach (commands[k]) command(commands[k]);
    end
  endtask

  // -----------------------------------------------------------------------------------------------
  // Wrapper programs

  function bit is_wrap_command(string text);
    string tokens[$];
    split(text, " ", tokens);
    if (tokens.size() == 0) return 0;
    return tokens[0] inside {"wir", "wbr", "wdr", "update", "capture", "transfer", "wreset", "skip"};
  endfunction

  function bit [3:0] instruction(string name);
    case (name)
      "WS_BYPASS": return WsBypass;
      "WS_EXTEST": return WsExtest;
      "WS_INTEST": return WsIntest;
      "WS_SAFE": return WsSafe;
      "WS_CLAMP": return WsClamp;
      default: return 4'(parse_number(name));
    endcase
  endfunction

  // Bits to shift in: a number, a named LIFO vector, random, zeros or ones
  function void wrap_data(string text, int bits, ref bit data[$]);
    bit [63:0] value;
    data.delete();
    case (text)
      "v1": value = 64'h20_0131;
      "v2": value = 64'h20_01A8;
      "v3", "v4": value = 64'h20_0200;
      default: value = 64'(parse_number(text));
    endcase
    for (int b = 0; b < bits; b++) begin
      case (text)
        "random": data.push_back(ate.random_word() & 1);
        "ones": data.push_back(1'b1);
        default: data.push_back(b < 64 ? value[b] : 1'b0);
      endcase
    end
  endfunction

  // Commands after a semicolon act on the same endpoint and share one WRAP packet
  task wrap_line(const ref string commands[$]);
    string first[$];
    ctm_packet packets[$];
    bit [31:0] ops[$];
    string what;
    int e;
    int shifts;
    int expect_shift[$];
    bit [127:0] expect_value[$];
    bit [127:0] expect_mask[$];
    string expect_text[$];
    split(commands[0], " ", first);
    e = option(first, "ep", "-1").atoi();
    what = "";
    shifts = 0;
    foreach (commands[k]) begin
      string tokens[$];
      ctm_wrap_model w;
      split(commands[k], " ", tokens);
      if (tokens.size() == 0) continue;
      say({"> ", commands[k]});
      if (option(tokens, "ep", "") != "") e = option(tokens, "ep", "").atoi();
      if (e < 0 || e > 255) begin
        check(0, {"wrapper command without a valid endpoint: ", commands[k]});
        return;
      end

      // An endpoint id outside the fabric reaches no wrapper and gets no answer
      if (e < cfg.num_ep) w = model.ep[e].wrap;
      else w = new(CoreNone);
      what = {what, " ", tokens[0]};
      case (tokens[0])
        "wir": begin
          bit [3:0] code;
          if (flag(tokens, "read")) begin
            code = w.wir;
            ops.push_back(ate.wrap_op(WopCapture, 0, 1));
            ops.push_back(ate.wrap_op(WopWir, 4));
            ops.push_back(32'(code));
            if (option(tokens, "expect", "") != "") begin
              expect_shift.push_back(shifts);
              expect_value.push_back(128'(instruction(option(tokens, "expect", ""))));
              expect_mask.push_back(128'hF);
              expect_text.push_back({"WIR reads ", option(tokens, "expect", "")});
            end
            shifts++;
          end else begin
            code = WsBypass;
            for (int i = tokens.size() - 1; i > 0; i--) begin
              bit named;
              named = 0;
              for (int c = 0; c < tokens[i].len(); c++) if (tokens[i][c] == "=") named = 1;
              if (!named) code = instruction(tokens[i]);
            end
            ops.push_back(ate.wrap_op(WopWir, 4));
            ops.push_back(32'(code));
            ops.push_back(ate.wrap_op(WopUpdate, 0, 1));
            shifts++;
          end
        end
        "wbr", "wdr": begin
          int bits;
          bit data[$];
          bits = option(tokens, "bits", $sformatf("%0d", w.core == CoreNone ? 8 : w.length())).atoi();
          wrap_data(option(tokens, "load", "0"), bits, data);
          ops.push_back(ate.wrap_op(WopWdr, bits));
          for (int b = 0; b < bits; b += 32) begin
            bit [31:0] word;
            word = 0;
            for (int i = 0; i < 32 && b + i < bits; i++) word[i] = data[b+i];
            ops.push_back(word);
          end
          if (option(tokens, "out", "") != "") begin
            bit [127:0] value;
            bit [127:0] mask;
            bit [63:0] field;
            field = 64'(parse_number(option(tokens, "out", "")));
            value = 0;
            mask  = 0;
            for (int j = 0; j < w.num_out; j++) begin
              value[w.num_in+j] = field[j];
              mask[w.num_in+j]  = 1'b1;
            end
            expect_shift.push_back(shifts);
            expect_value.push_back(value);
            expect_mask.push_back(mask);
            expect_text.push_back({"output cells read ", option(tokens, "out", "")});
          end
          shifts++;
        end
        "update": ops.push_back(ate.wrap_op(WopUpdate, 0, flag(tokens, "wir")));
        "capture": ops.push_back(ate.wrap_op(WopCapture, 0, flag(tokens, "wir")));
        "transfer": ops.push_back(ate.wrap_op(WopTransfer, 0));
        "wreset": ops.push_back(ate.wrap_op(WopReset, 0));
        "skip": ops.push_back(ate.wrap_op(4'(option(tokens, "code", "15").atoi()), 0));
        default: begin
          check(0, {"unknown wrapper command: ", commands[k]});
          return;
        end
      endcase
    end
    packets.push_back(ate.wrap_ops(e, ops, what));
    send_packets(packets, first);

    // Hold the model's prediction to the values that the program states
    foreach (expect_shift[i]) begin
      bit ok;
      ok = expect_shift[i] < model.wrap_bits.size();
      if (ok) begin
        ok = ((model.wrap_bits[expect_shift[i]] ^ expect_value[i]) & expect_mask[i]) == 0 &&
            (model.wrap_known[expect_shift[i]] & expect_mask[i]) == expect_mask[i];
      end
      check(ok, $sformatf("endpoint %0d: model predicts %s", e, expect_text[i]));
    end
  endtask

  task command(string text);
    string tokens[$];
    ctm_packet packets[$];
    int eps[$];
    int ids[$];
    split(text, " ", tokens);
    if (tokens.size() == 0) return;
    say({"> ", text});
    case (tokens[0])
      "sync": queue_sync();
      "idle": begin
        bit [31:0] words[$];

        // A single idle word moves the next packet by half a tester word, so that a cut or pause
        // can fall after an odd number of its words
        if (tokens[1] == "half") words.push_back(0);
        else repeat (2 * tokens[1].atoi()) words.push_back(0);
        queue_words(words, words.size());
      end
      "ir": if (tokens[1] == "TAM_EN") tap_enable();
      "tap": begin
        case (tokens[1])
          "enable": tap_enable();
          "disable": begin
            model.cut();
            tap_ctrl(8'h00);
          end
          default:  check(0, {"unknown tap command ", tokens[1]});
        endcase
      end
      "cfg": begin
        bit [ 7:0] address;
        bit [15:0] value;
        address = register(option(tokens, "reg", "0"));
        value   = 16'(parse_number(option(tokens, "val", "0")));
        parse_ep_list(option(tokens, "dom", "all"), cfg.num_ep, eps);
        if (flag(tokens, "serial")) begin
          foreach (eps[i]) begin
            int one[$];
            one = '{eps[i]};
            packets.push_back(ate.cfg(0, one, address, value));
          end
        end else begin
          packets.push_back(
              ate.cfg(
              flag(tokens, "bcast") && option(tokens, "dom", "all") == "all", eps, address, value));
        end
      end
      "group": begin
        parse_ep_list(option(tokens, "ep", "all"), cfg.num_ep, eps);
        ate.group(tokens[1].substr(1, tokens[1].len() - 1).atoi(), eps, option(tokens, "chans", "1"
                  ).atoi(), option(tokens, "len", "1").atoi(), option(tokens, "div", "1").atoi(),
                  response_mode(option(tokens, "cmp", "on")), packets);
      end
      "sign": begin
        string value;
        group_list(tokens[1], ids);
        value = option(tokens, "exp", "");
        ate.sign(ids, flag(tokens, "check"), flag(tokens, "report"), option(tokens, "id", "0").atoi(
                 ), value != "", parse_number(value), packets);
      end
      "noise": begin
        parse_ep_list(option(tokens, "ep", "all"), cfg.num_ep, eps);
        foreach (eps[i]) model.set_noise(eps[i], tokens[1] == "on");
      end
      "shift": begin
        string name;
        int pattern;
        int empty_ids[$];
        bit [15:0] empty;
        group_list(tokens[1], ids);
        name = option(tokens, "pat", "0");
        pattern = name.len() > 5 && name.substr(0, 4) == "atpg_" ?
            name.substr(5, name.len() - 1).atoi() : name.atoi();
        empty = '0;
        if (option(tokens, "empty", "") != "") group_list(option(tokens, "empty", ""), empty_ids);
        foreach (empty_ids[i]) empty[empty_ids[i]] = 1'b1;

        // Flip the listed expected bits, each given as group:cycle:chain
        if (option(tokens, "flip", "") != "") begin
          string items[$];
          split(option(tokens, "flip", ""), ",", items);
          foreach (items[i]) begin
            string fields[$];
            split(items[i], ":", fields);
            if (fields.size() != 3 || fields[0].len() < 2) begin
              check(0, {"flip given as group:cycle:chain: ", items[i]});
              continue;
            end
            ate.flip(fields[0].substr(1, fields[0].len() - 1).atoi(), fields[1].atoi(),
                     fields[2].atoi());
          end
        end
        ate.shift(ids, pattern, option(tokens, "packets", "1").atoi(), option(tokens, "hold", "0"
                  ).atoi(), flag(tokens, "defer"), packets, empty);
        foreach (ids[i]) begin
          ctm_group g;
          g = ate.groups[ids[i]];
          if (g != null) foreach (g.eps[k]) plan_scan(g.eps[k], g.length, g.divider, pattern, 0);
        end
      end
      "launch": begin
        group_list(tokens[1], ids);
        ate.launch(ids, option(tokens, "pulses", "1").atoi(), flag(tokens, "now"), packets);
      end
      "flush": ate.flush(packets);
      "status": begin
        bit all;
        bit root;
        all  = flag(tokens, "all") || flag(tokens, "fails");
        root = flag(tokens, "root") || flag(tokens, "fails");
        parse_ep_list(option(tokens, "ep", "all"), cfg.num_ep, eps);
        if (option(tokens, "ep", "") != "") all = 0;
        else if (!root) all = 1;
        if (!all && option(tokens, "ep", "") == "") eps.delete();
        packets.push_back(ate.status(all, root, eps));
      end
      "unload": begin
        int e;
        int cycles;
        e = option(tokens, "ep", "0").atoi();
        cycles = option(tokens, "cycles", "1").atoi();
        packets.push_back(ate.unload(e, cycles));
        if (cycles > 0 && e < cfg.num_ep) plan_scan(e, cycles, model.ep[e].divider, -1, 1);
      end
      "wrap": begin
        packets.push_back(ate.wrap(
                          option(tokens, "ep", "0").atoi(), option(tokens, "words", "1").atoi()));
      end
      "wait": begin
        if (flag(tokens, "idle")) wait_idle();
        else if (flag(tokens, "unloading")) wait_unloading(option(tokens, "ep", "0").atoi());
        else #(option(tokens, "ns", "0").atoi() * 1ns);
      end
      "clock": begin
        parse_ep_list(option(tokens, "ep", "0"), cfg.num_ep, eps);
        drain();
        if (!flag(tokens, "busy")) #500ns;
        foreach (eps[i]) begin
          if (tokens[1] == "stop") begin
            core_clk_run[eps[i]] = 0;
            model.clock_stop(eps[i], !flag(tokens, "busy"));
          end else begin
            core_clk_run[eps[i]] = 1;
            model.domain_up(eps[i]);
          end
        end
      end
      "core_reset": begin
        parse_ep_list(option(tokens, "ep", "0"), cfg.num_ep, eps);

        // Release a reset held by an earlier command once the packets sent meanwhile are in
        if (flag(tokens, "release")) begin
          drain();
          #(option(tokens, "after", "500").atoi() * 1ns);
          foreach (eps[i]) begin
            vif.core_rst_n[eps[i]] = 1;
            model.domain_up(eps[i]);
          end
          return;
        end
        drain();
        #(option(tokens, "after", "500").atoi() * 1ns);
        if (flag(tokens, "hold")) begin
          foreach (eps[i]) begin
            vif.core_rst_n[eps[i]] = 0;
            model.core_reset(eps[i]);
          end
          #100ns;
          return;
        end
        foreach (eps[i]) begin
          vif.core_rst_n[eps[i]] = 0;
          model.core_reset(eps[i]);
        end
        #(option(tokens, "ns", "100").atoi() * 1ns);
        foreach (eps[i]) begin
          vif.core_rst_n[eps[i]] = 1;
          model.domain_up(eps[i]);
        end
      end
      "fault": begin
        parse_ep_list(option(tokens, "ep", "0"), cfg.num_ep, eps);
        drain();
        foreach (eps[i]) begin
          bit enable;
          enable = tokens[1] != "clear";
          fault_en[eps[i]] = enable;
          fault_chain[eps[i]] = option(tokens, "chain", "0").atoi();
          fault_flop[eps[i]] = option(tokens, "flop", "0").atoi();
          fault_value[eps[i]] = option(tokens, "val", "0").atoi();
          model.set_fault(eps[i], enable, fault_chain[eps[i]], fault_flop[eps[i]],
                          fault_value[eps[i]]);
        end
      end
      "event": begin
        if (option(tokens, "body", "") != "") begin
          body_event(tokens[1], option(tokens, "body", "0").atoi(), rl_last);
        end else begin
          drain();
          #500ns;
          settle_ingress();
          link_event(tokens[1]);
        end
      end
      "output_cut": output_cut(tokens);
      "tester_reset": tester_reset(tokens);
      "tester_pause": tester_pause(tokens);
      "settle": begin
        #2us;
        model.settle();
      end
      "check": begin
        case (tokens[1])
          "common": check_common();
          "counts": check_counts();
          "wrapper": check_wrapper();
          "held": check_held(tokens);
          "tam": check_tam_status();
          "stopped": check_stopped(option(tokens, "ns", "2000").atoi());
          "ctl_pulses": check_ctl_pulses(tokens);
          "cfg_time": check_cfg_time();
          "error_time": check_error_time(option(tokens, "ns", "1000").atoi());
          "failing": check_failing(tokens);
          default: check(0, {"unknown check ", tokens[1]});
        endcase
      end
      "rlshift": ate.run_length = run_length_setting(tokens[1]);
      "masks": ate.known_masks = tokens[1] == "known";
      "padding": ate.zero_padding = tokens[1] == "zero";
      "window": window_on = tokens[1] == "on";
      "mark": mark_next = 1;
      default: check(0, {"unknown command: ", text});
    endcase
    if (packets.size() != 0) send_packets(packets, tokens);
  endtask

  // Announce a scan run to the stall monitor of an endpoint, with the registers as the program
  // sets them
  function void plan_scan(int e, int length, int divider, int pattern, bit unload);
    scan_runs[e].push_back('{length < 1 ? 1 : length, divider < 1 ? 1 : divider, pattern, unload});
  endfunction

  function int run_length_setting(string name);
    case (name)
      "off": return RlOff;
      "on": return RlShorter;
      "always": return RlAlways;
      default: check(0, {"unknown run-length setting ", name});
    endcase
    return RlOff;
  endfunction

  function bit [1:0] response_mode(string name);
    case (name)
      "on": return ModeCompare;
      "off": return ModeOff;
      "sig": return ModeSign;
      "sig_nomask": return ModeSignUnmasked;
      default: begin
        check(0, {"unknown response mode cmp=", name});
        return ModeOff;
      end
    endcase
  endfunction

  // The model predicts a fail for exactly the listed endpoints among those that are up
  function void check_failing(const ref string tokens[$]);
    int eps[$];
    bit listed[MaxEp];
    parse_ep_list(option(tokens, "ep", ""), cfg.num_ep, eps);
    foreach (listed[e]) listed[e] = 0;
    foreach (eps[i]) listed[eps[i]] = 1;
    for (int e = 0; e < cfg.num_ep; e++) begin
      ctm_ep_model s;
      s = model.ep[e];
      if (s.down) continue;
      check(s.results_known && s.first_known && s.fail == listed[e], $sformatf(
            "endpoint %0d: model predicts %s, the program %s", e,
            !(s.results_known && s.first_known) ? "an unknown result" : (s.fail ? "a fail" : "no fail"),
            listed[e] ? "a fail" : "no fail"));
    end
    say($sformatf("model predicts a fail at endpoints %s only", option(tokens, "ep", "none")));
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Tester output paused under an unload

  // Stop tp_clk_i for COUNT stretches beside the program, each followed by a run of the clock
  task tester_pause(const ref string tokens[$]);
    int count;
    int pause_low;
    int pause_high;
    int gap_low;
    int gap_high;
    count = option(tokens, "count", "1").atoi();
    parse_range(option(tokens, "ns", "1000"), pause_low, pause_high);
    parse_range(option(tokens, "gap", "500"), gap_low, gap_high);
    pausing++;
    fork
      run_pauses(count, pause_low, pause_high, gap_low, gap_high);
    join_none
  endtask

  task run_pauses(int count, int pause_low, int pause_high, int gap_low, int gap_high);
    for (int k = 0; k < count; k++) begin
      int pause_ns;
      int gap_ns;
      pause_ns = draw(pause_low, pause_high);
      gap_ns   = draw(gap_low, gap_high);

      // Land every other pause inside a response that the tester output is sending
      if (k % 2 == 0) begin
        realtime limit;
        limit = $realtime + 2us;
        do begin
          @(posedge vif.tp_clk);
          #1ps;
        end while (rx_q.size() == 0 && $realtime < limit);
      end
      say($sformatf("tester clock paused for %0d ns (%0d of %0d)%s,%s", pause_ns, k + 1, count,
                    rx_q.size() != 0 ? " inside a response" : "", unload_progress()));
      if (unload_open()) model.hit("tester clock paused during an unload");
      if (rx_q.size() != 0) model.hit("tester clock paused inside a response");
      vif.tp_clk_run = 0;
      #(pause_ns * 1ns);
      vif.tp_clk_run = 1;
      #(gap_ns * 1ns);
    end
    say("tester clock pauses done");
    pausing--;
  endtask

  function int draw(int low, int high);
    pause_seed ^= pause_seed << 13;
    pause_seed ^= pause_seed >> 17;
    pause_seed ^= pause_seed << 5;
    return high <= low ? low : low + int'(pause_seed % (high - low + 1));
  endfunction

  // Parse N or LOW..HIGH
  function void parse_range(string text, output int low, output int high);
    low  = text.atoi();
    high = low;
    for (int k = 0; k + 1 < text.len(); k++) begin
      if (text.substr(k, k + 1) == "..") high = text.substr(k + 2, text.len() - 1).atoi();
    end
  endfunction

  function bit unload_open();
    for (int e = 0; e < cfg.num_ep; e++) begin
      if (model.ep_q[e].size() != 0 && model.ep_q[e][0].kind == RspUnload) return 1;
    end
    return 0;
  endfunction

  // Unload answers at the head of their endpoint's queue, for the progress lines
  function string unload_progress();
    string text;
    text = "";
    for (int e = 0; e < cfg.num_ep; e++) begin
      if (model.ep_q[e].size() != 0 && model.ep_q[e][0].kind == RspUnload) begin
        text = {text, $sformatf(" endpoint %0d unload at chunk %0d of %0d", e,
                                model.ep_q[e][0].chunks_seen,
                                (model.ep_q[e][0].data.size() + 4) / 5)};
      end
    end
    return text == "" ? " no unload open" : text;
  endfunction

  // The stream stops: tp_stop_o high at every tester edge of the window with words waiting, and no
  // more words presented than the skid allowance
  task check_stopped(int window_ns);
    realtime limit;
    realtime since;
    longint words_before;
    int edges;
    bit held;
    limit = $realtime + 50us;
    since = -1.0;
    words_before = words_sent;
    edges = 0;
    held = 0;
    while (!held && $realtime < limit) begin
      @(posedge vif.tp_clk);
      if (vif.tp_stop !== 1'b1 || tx_q.size() == 0) begin
        since = -1.0;
        continue;
      end
      if (since < 0.0) begin
        since = $realtime;
        words_before = words_sent;
        edges = 0;
      end
      edges++;
      held = $realtime - since >= window_ns * 1ns;
    end
    check(held, $sformatf("tp_stop_o high for %0d ns with words waiting", window_ns));
    if (!held) return;
    check(words_sent - words_before <= 8, $sformatf(
          "%0d words presented while tp_stop_o was high, at most 8", words_sent - words_before));
    say($sformatf("stream stopped: tp_stop_o high at %0d tester edges, %0d words waiting,%s", edges,
                  tx_q.size(), unload_progress()));
    if (unload_open()) model.hit("stream stopped behind an unload");
  endtask

  // Wait for every answer but endpoint E's, and require that E's unload is still streaming then
  task wait_unloading(int e);
    realtime limit;
    int others;
    bit streaming;
    drain();
    limit = $realtime + 50us;
    forever begin
      others = 0;
      foreach (model.root_q[i]) if (!model.root_q[i].optional) others++;
      for (int k = 0; k < cfg.num_ep; k++) begin
        if (k == e) continue;
        foreach (model.ep_q[k][i]) if (!model.ep_q[k][i].optional) others++;
      end
      if (others == 0 || $realtime >= limit) break;
      #100ns;
    end
    check(others == 0, $sformatf("%0d answers besides endpoint %0d's still missing", others, e));
    streaming = model.ep_q[e].size() != 0 && model.ep_q[e][0].kind == RspUnload &&
        model.ep_q[e][0].chunks_seen > 0;
    check(streaming, $sformatf("endpoint %0d still unloading once the other answers are in,%s", e,
                               unload_progress()));
    say($sformatf("every other answer is in,%s", unload_progress()));
    if (others == 0 && streaming) model.hit("answers passing a streaming unload");
  endtask

  // Time from the marked CRC word to the last CFG_DONE, less the least port crossings, against the
  // broadcast write target. The CRC word crosses the ingress one cycle later in the high half.
  function void check_cfg_time();
    real slowest;
    real target;
    real at_ports;
    real cycles;
    slowest = 0.0;
    for (int e = 0; e < cfg.num_ep; e++) begin
      if (core_period_ps[e] > slowest) slowest = core_period_ps[e];
    end
    target = 64.0 + 4.0 * slowest / 1666.67;
    at_ports = (last_cfg_done - mark_time) / 1666.67ps;
    cycles = at_ports - 4.0 - (mark_index % 2 == 1 ? 4.0 : 3.0) - 4.0;
    check(last_cfg_done > mark_time && cycles <= target, $sformatf(
          "CFG_DONE %0.1f network cycles after the CRC word, target %0.1f", cycles, target));
    say($sformatf("CFG_DONE %0.1f network cycles at most after its CRC word (%0.1f at the ports)",
                  cycles, at_ports));
  endfunction

  // Time from the marked CRC word to the last ERROR at the ports
  task check_error_time(int limit_ns);
    real elapsed;
    wait_idle();
    elapsed = (last_error - mark_time) / 1ns;
    check(last_error > mark_time && elapsed <= limit_ns, $sformatf(
          "ERROR %0.1f ns after the marked CRC word, at most %0d ns", elapsed, limit_ns));
    say($sformatf("ERROR %0.1f ns after the marked CRC word", elapsed));
  endtask

  // TILE_CTL changed after the scan pulses that the model orders ahead of the write
  function void check_ctl_pulses(const ref string tokens[$]);
    int eps[$];
    parse_ep_list(option(tokens, "ep", "all"), cfg.num_ep, eps);
    foreach (eps[i]) begin
      ctm_ep_model s;
      s = model.ep[eps[i]];
      if (!s.pulses_at_ctl_known) begin
        check(0, $sformatf("endpoint %0d: pulses ahead of the TILE_CTL write unknown", eps[i]));
        continue;
      end
      check(vif.pulses_at_ctl[eps[i]] <= s.pulses_at_ctl &&
                vif.pulses_at_ctl[eps[i]] + s.pulses_at_ctl_slack >= s.pulses_at_ctl, $sformatf(
            "endpoint %0d: TILE_CTL changed after %0d scan pulses, model %0d less up to %0d",
            eps[i], vif.pulses_at_ctl[eps[i]], s.pulses_at_ctl, s.pulses_at_ctl_slack));
      say($sformatf("endpoint %0d: TILE_CTL changed after %0d scan pulses, model %0d", eps[i],
                    vif.pulses_at_ctl[eps[i]], s.pulses_at_ctl));
    end
  endfunction

  // Reset at a point of the N-th response that starts on the tester output, given in tester
  // periods from the edge that presents its header
  task output_cut(const ref string tokens[$]);
    int wanted;
    int seen;
    real at;
    realtime limit;
    realtime header_edge;
    wanted = option(tokens, "rsp", "1").atoi();
    at = option(tokens, "at", "0").atoreal();
    drain();
    seen = 0;
    limit = $realtime + 50us;
    while (seen < wanted && $realtime < limit) begin
      @(posedge vif.tp_clk);
      header_edge = $realtime;
      #1ps;
      if (vif.tp_out_valid === 1'b1 && rx_q.size() == 0 && vif.tp_out_data[31:0] != 0 && !cut_open)
        seen++;
    end
    check(seen == wanted, $sformatf("response %0d started on the tester output", wanted));
    if (seen != wanted) return;
    #(header_edge + at * TesterPeriodPs * 1ps - $realtime);
    say($sformatf("%s %0.3f tester periods after the header of response %0d", tokens[1], at,
                  wanted));
    link_event(tokens[1]);
  endtask

  // Tester reset placed by the words that the receiver holds. It falls PS after the edge that
  // presents word K of the N-th response of a stream, or PS from the edge that would take that
  // word, where a negative PS is before the edge.
  task tester_reset(const ref string tokens[$]);
    string text;
    string side;
    string edge_name;
    int stream;
    int wanted;
    int position;
    int offset_ps;
    int cycles;
    bit at_take;
    int base;
    int number;
    int rsp_words;
    int whole_due;
    int taken_due;
    int whole;
    int late;
    int lost_now;
    bit found;
    bit idle_ok;
    bit [31:0] header;
    bit [31:0] held[$];
    realtime present_edge;
    realtime quiet_since;
    realtime limit;

    // Read the placement, the stream being every answer still owed
    stream = model.outstanding();
    text = option(tokens, "rsp", "1");
    wanted = text == "last" ? stream : text.atoi();
    position = option(tokens, "word", "1").atoi();
    at_take = option(tokens, "edge", "present") == "take";
    text = option(tokens, "ps", "200");
    offset_ps = text[0] == "-" ? -text.substr(1, text.len() - 1).atoi() : text.atoi();
    cycles = option(tokens, "cycles", "6").atoi();
    base = responses;

    // Find the edge that presents the word
    found = 0;
    limit = $realtime + 50us;
    while (!found && $realtime < limit) begin
      @(posedge vif.tp_clk);
      present_edge = $realtime;
      #1ps;
      if (vif.tp_out_valid !== 1'b1 || (rx_q.size() == 0 && vif.tp_out_data == '0)) continue;
      number = responses - base + 1;
      if (number > wanted) break;
      found = number == wanted && rx_q.size() / 2 + 1 == position;
    end
    check(found, $sformatf("word %0d of response %0d of %0d presented on the tester output",
                           position, wanted, stream));
    if (!found) return;
    header = position == 1 ? vif.tp_out_data[31:0] : rx_q[0];
    rsp_words = (int'(header[15:0]) + 3) / 2;

    #(present_edge + (at_take ? TesterPeriodPs : 0.0) * 1ps + offset_ps * 1ps - $realtime);

    // Check what the receiver holds
    taken_due = at_take && offset_ps > 0 ? position : position - 1;
    whole_due = taken_due == rsp_words ? wanted : wanted - 1;
    if (taken_due == rsp_words) taken_due = 0;
    whole = responses - base;
    check(whole == whole_due && rx_q.size() / 2 == taken_due, $sformatf(
          "receiver holds %0d responses and %0d words at the tester reset, placed for %0d and %0d",
          whole, rx_q.size() / 2, whole_due, taken_due));
    side = offset_ps < 0 ? "before" : "after";
    edge_name = at_take ? "takes" : "presents";
    say($sformatf("tester reset %0d ps %s the edge that %s word %0d of %0d of response %0d of %0d",
                  offset_ps < 0 ? -offset_ps : offset_ps, side, edge_name, position, rsp_words,
                  wanted, stream));

    // Assert the reset
    held = rx_q;
    hold_tx = 1;
    vif.tp_rst_n = 0;
    model.cut();
    cut_header_due = 1;
    check(tx_q.size() == 0, "no tester words waiting at the tester reset");

    // Hold it with the output idle
    idle_ok = 1;
    fork
      #(cycles * TesterPeriodPs * 1ps);
      repeat (cycles) begin
        @(posedge vif.tp_clk);
        if (vif.tp_out_valid !== 1'b0 || vif.tp_out_data !== '0) idle_ok = 0;
      end
    join
    check(idle_ok, $sformatf("tester output idle at the %0d edges of the tester reset", cycles));
    vif.tp_rst_n = 1;
    after_reset = 1;
    hold_tx = 0;

    // Retire the answer partly received. The monitor leaves a cut answer queued, so a copy of it
    // arriving later would otherwise pass.
    lost_now = 0;
    if (held.size() >= 2) begin
      lost_now++;
      if (held[1][7:0] == RootId) begin
        for (int i = 0; i < model.root_q.size(); i++) begin
          if (model.root_q[i].kind == held[0][31:28]) begin
            model.root_q.delete(i);
            break;
          end
        end
      end else if (held[1][7:0] < cfg.num_ep && model.ep_q[held[1][7:0]].size() != 0) begin
        pop(0, held[1][7:0]);
      end
    end

    // Count the answers that never arrive. Answers still in the network can come out after the
    // reset, so the count waits for 2 us of quiet output.
    quiet_since = $realtime;
    limit = $realtime + 50us;
    while ($realtime - quiet_since < 2us && $realtime < limit) begin
      @(posedge vif.tp_clk);
      #1ps;
      if (vif.tp_out_valid === 1'b1 || rx_q.size() != 0) quiet_since = $realtime;
    end
    late = responses - base - whole;
    foreach (model.root_q[i]) if (!model.root_q[i].optional) lost_now++;
    model.root_q.delete();
    for (int e = 0; e < cfg.num_ep; e++) begin
      while (model.ep_q[e].size() != 0) begin
        if (!model.ep_q[e][0].optional) lost_now++;
        pop(0, e);
      end
    end
    model.lost = saturate16(model.lost + lost_now);
    say($sformatf("%0d responses received whole before the tester reset and %0d after it, %0d lost",
                  whole, late, lost_now));
  endtask

  // Send compiled packets with any injection, pause or cut that the command asks for
  task send_packets(ref ctm_packet packets[$], input string tokens[$]);
    string inject;
    string cut;
    string pause;
    string body;
    int inject_at;
    int cut_at;
    int cut_words;
    int pause_at;
    int pause_words;
    int pause_ns;
    int inject_argument;
    inject = option(tokens, "inject", "");
    cut = option(tokens, "cut", "");
    pause = option(tokens, "pause", "");
    body = option(tokens, "body", "");
    inject_at = 1;
    cut_at = 1;
    cut_words = -1;
    pause_at = 1;
    pause_words = -1;
    pause_ns = 0;
    inject_argument = -1;
    split_at(inject, inject_at, inject_argument);
    split_at(cut, cut_at, cut_words);
    split_at(pause, pause_at, pause_words);
    if (pause != "") pause_ns = pause.atoi();
    foreach (packets[i]) begin
      ctm_packet p;
      int n;
      p = packets[i];
      n = i + 1;
      if (inject != "" && n == inject_at) ate.corrupt(p, inject, inject_argument);
      say($sformatf("  send %s, %0d words", p.what, p.words.size()));
      if (p.words[0][31:28] == PktRlshift) begin
        rl_last = p;
        rl_base = rl_packets;
      end
      if (cut != "" && n == cut_at) begin
        int count;
        count = cut_words > 0 ? cut_words : p.words.size() / 2;
        count -= misalignment(count);
        ate.log_sent(p, count, cut);
        queue_words(p.words, count);
        drain();
        if (body != "") begin
          body_event(cut, body.atoi(), p);
          return;
        end
        #1us;
        settle_ingress();
        link_event(cut);
        return;
      end
      ate.log_sent(p);
      if (pause != "" && n == pause_at) begin
        int count;
        bit [31:0] rest[$];
        count = pause_words > 0 ? pause_words : p.words.size() / 2;
        count -= misalignment(count);
        queue_words(p.words, count);
        drain();
        say($sformatf("  tester clock paused for %0d ns", pause_ns));
        vif.tp_clk_run = 0;
        model.hit("tester clock paused mid-packet");
        #(pause_ns * 1ns);
        vif.tp_clk_run = 1;
        for (int k = count; k < p.words.size(); k++) rest.push_back(p.words[k]);
        rest.push_back(0);
        while (misalignment(rest.size()) != 0) rest.push_back(0);
        queue_words(rest, rest.size());
        if (window_on) window_bits += p.payload_bits;
        continue;
      end
      queue_packet(p);
      if (inject != "" && n == inject_at) queue_sync();
    end
  endtask

  // Split KIND@N:K into its parts
  function void split_at(ref string text, ref int at, ref int words);
    int at_position;
    int colon;
    at_position = -1;
    colon = -1;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == "@") at_position = i;
      if (text[i] == ":") colon = i;
    end
    if (colon > 0) begin
      words = text.substr(colon + 1, text.len() - 1).atoi();
      text  = text.substr(0, colon - 1);
    end
    if (at_position > 0) begin
      at   = text.substr(at_position + 1, text.len() - 1).atoi();
      text = text.substr(0, at_position - 1);
    end
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Figures

  // Time from the CRC word of the next packet to the last CFG_DONE, in network cycles
  task timed_cfg(string text, output real cycles);
    wait_idle();
    mark_next = 1;
    run(text);
    wait_idle();
    cycles = (last_cfg_done - mark_time) / 1666.67ps;
  endtask

  // Time from the start of a program to its last CFG_DONE, in network cycles
  task timed_program(string text, output real cycles);
    realtime start_time;
    wait_idle();
    start_time = $realtime;
    run(text);
    wait_idle();
    cycles = (last_cfg_done - start_time) / 1666.67ps;
  endtask

  function real efficiency();
    return window_words == 0 ? 0.0 : real'(window_bits) / (32.0 * window_words);
  endfunction

  function int max_stalls();
    int most;
    most = 0;
    for (int e = 0; e < cfg.num_ep; e++) if (stalls[e] > most) most = stalls[e];
    return most;
  endfunction

  // Start a run with the scan-port counts cleared and no endpoint answer taken yet
  function void clear_port_stalls();
    scan_counts_clear();
    for (int e = 0; e < cfg.num_ep; e++) stalls[e] = -1;
  endfunction

  // Require that the scan ports saw every pattern of the run on its slots and no stall at any
  // endpoint, and that each endpoint's last STATUS_RSP reports the stalls counted at its ports
  // (the field saturates at 16 bits). Return the most stalls at one endpoint.
  function int check_port_stalls(string run);
    int total;
    int most;
    int reported;
    int patterns;
    int unplanned;
    int off_slot;
    int left;
    int differ;
    total = 0;
    most = 0;
    reported = 0;
    patterns = 0;
    unplanned = 0;
    off_slot = 0;
    left = 0;
    differ = 0;
    for (int e = 0; e < cfg.num_ep; e++) begin
      int expected;
      total += scan_stalls[e];
      if (scan_stalls[e] > most) most = scan_stalls[e];
      if (stalls[e] > 0) reported += stalls[e];
      patterns += scan_patterns[e];
      unplanned += scan_unplanned[e];
      off_slot += scan_gap_errors[e];
      left += scan_runs[e].size();
      expected = scan_stalls[e] > 16'hFFFF ? 16'hFFFF : scan_stalls[e];
      if (stalls[e] != expected) begin
        if (differ < 8) begin
          say($sformatf("%s: endpoint %0d reports %0d stalls, %0d counted at its scan ports", run, e,
                        stalls[e], scan_stalls[e]));
        end
        differ++;
      end
    end

    // List the gaps with stalls, those alike in pattern, pulse, length and divider on one line
    begin
      int alike[string];
      int first[string];
      foreach (scan_gaps[i]) begin
        string key;
        key = $sformatf("pattern %0d, pulse %0d: %0d core cycles at divider %0d",
                        scan_gaps[i].pattern, scan_gaps[i].pulse, scan_gaps[i].gap,
                        scan_gaps[i].divider);
        if (!alike.exists(key)) first[key] = scan_gaps[i].endpoint;
        alike[key]++;
      end
      foreach (alike[key]) begin
        say($sformatf("%s: %s, at %0d endpoints from endpoint %0d", run, key, alike[key],
                      first[key]));
      end
    end
    say($sformatf(
        "%s: %0d stalls at the scan ports, %0d at most per endpoint, over %0d patterns, %0d reported",
        run, total, most, patterns, reported));
    check(patterns > 0 && unplanned == 0 && left == 0, $sformatf(
          "%s: every pattern of the program seen at the scan ports (%0d unknown, %0d missing)",
          run, unplanned, left));
    check(off_slot == 0, $sformatf("%s: every pulse on a slot of its divider (%0d off)", run,
                                   off_slot));
    check(total == 0, $sformatf("%s: no stall at the scan ports of any endpoint", run));
    check(differ == 0, $sformatf(
          "%s: every endpoint reports the stalls counted at its scan ports (%0d differ)", run,
          differ));
    return most;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // End of test

  function void report_missing();
    foreach (model.root_q[i])
    if (!model.root_q[i].optional) say({"  missing ", model.root_q[i].image()});
    for (int e = 0; e < cfg.num_ep; e++) begin
      foreach (model.ep_q[e][i]) say({"  missing ", model.ep_q[e][i].image()});
    end
  endfunction

  // Wait for every response, compare the final state and close with the summary line
  task end_test();
    wait_idle();
    if (dry_run) begin
      say("dry run, predicted responses follow");
      report_missing();
      finish();
    end
    report_missing();
    check_counts();
    check_common();
    check_wrap_pins();
    finish();
  endtask

  function void finish();
    int errors;
    errors = ctm_env_error_count();
    check(errors == 0, $sformatf("%0d assertion or $error messages during the run", errors));
    ate.close_rl_log();
    foreach (ate.errors[i]) check(0, {"pattern program: ", ate.errors[i]});
    if (ate.plain_words > 0) begin
      say($sformatf("run-length coding: SHIFT packets of %0d words sent in %0d words", ate.plain_words,
                    ate.coded_words));
    end
    foreach (model.notes[i]) say({"model: ", model.notes[i]});
    foreach (model.coverage[name]) say($sformatf("cover %s: %0d", name, model.coverage[name]));
    say($sformatf("%0d responses checked", responses));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  endfunction
endclass
