// Endpoint testbench

`timescale 1ns / 1ps

module tb_endpoint;
  import ctm_pkg::*;

  `include "ep_model.svh"

  localparam int unsigned EP_ID = 21;
  localparam int unsigned TB_CHANS = 16;
  localparam int unsigned HOP = EP_ID / NUM_BRANCHES;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned WAIT_CYCLES = 20_000;

  // Clocks and resets
  logic net_clk = 1'b0;
  logic core_clk = 1'b0;
  logic net_rst_n = 1'b1;
  logic core_rst_n = 1'b1;

  // Give the asynchronous resets a falling edge, so random initial state is reset at once.
  // Flops whose reset comes from other random flops (the queue resets) only reset on their
  // first clock edge, so assertions are switched on after a few edges of both clocks.
  initial begin
    $assertoff;
    #1;
    net_rst_n  = 1'b0;
    core_rst_n = 1'b0;
    repeat (3) @(posedge net_clk);
    repeat (3) @(posedge core_clk);
    $asserton;
  end
  real core_half = 6.85;
  bit  core_run = 1;

  always #5 net_clk = !net_clk;

  initial begin
    forever begin
      #(core_half);
      if (core_run) core_clk = !core_clk;
    end
  end

  // Endpoint ports
  logic fwd_valid;
  fwd_t fwd;
  logic fwd_ready;
  logic rsp_valid;
  rsp_t rsp;
  logic rsp_ready;
  ack_t ack;
  logic scan_en;
  logic scan_clk;
  logic [TB_CHANS-1:0] scan_in;
  logic cc_req;
  logic cc_ack;
  logic [1:0] cc_pulses;
  logic [NUM_COMMON-1:0][COMMON_W-1:0] common;
  logic wrck, wrstn, select_wir, shift_wr, capture_wr, update_wr, transfer_dr, wsi;
  logic wso;

  ctm_endpoint #(
      .EP_ID(EP_ID),
      .CHANS(TB_CHANS)
  ) dut (
      .net_clk_i    (net_clk),
      .net_rst_ni   (net_rst_n),
      .test_mode_i  (1'b0),
      .fwd_valid_i  (fwd_valid),
      .fwd_i        (fwd),
      .fwd_ready_o  (fwd_ready),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .rsp_ready_i  (rsp_ready),
      .ack_o        (ack),
      .core_clk_i   (core_clk),
      .core_rst_ni  (core_rst_n),
      .scan_en_o    (scan_en),
      .scan_clk_o   (scan_clk),
      .scan_in_o    (scan_in),
      .scan_out_i   ('1),
      .cc_req_o     (cc_req),
      .cc_pulses_o  (cc_pulses),
      .cc_ack_i     (cc_ack),
      .common_o     (common),
      .wrck_o       (wrck),
      .wrstn_o      (wrstn),
      .select_wir_o (select_wir),
      .shift_wr_o   (shift_wr),
      .capture_wr_o (capture_wr),
      .update_wr_o  (update_wr),
      .transfer_dr_o(transfer_dr),
      .wsi_o        (wsi),
      .wso_i        (wso)
  );

  // Wrapper behind the endpoint
  logic [3:0] wrapper_wir;
  logic [WRAP_DR_LEN-1:0] wrapper_dr;
  int wrcks_seen = 0;

  always @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      wrapper_wir <= '0;
      wrapper_dr  <= '0;
    end else begin
      wrcks_seen++;
      if (shift_wr) begin
        if (select_wir) wrapper_wir <= {wsi, wrapper_wir[3:1]};
        else wrapper_dr <= {wsi, wrapper_dr[WRAP_DR_LEN-1:1]};
      end else if (capture_wr) begin
        if (select_wir) wrapper_wir <= WRAP_WIR_CAPTURE;
        else wrapper_dr <= WRAP_DR_CAPTURE;
      end
    end
  end

  assign wso = select_wir ? wrapper_wir[0] : wrapper_dr[0];

  // Clock controller: acknowledge each capture request after a few core cycles
  int cc_delay = 0;

  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cc_ack   <= 1'b0;
      cc_delay <= 0;
    end else if (cc_req != cc_ack) begin
      if (cc_delay == 3) begin
        cc_ack   <= cc_req;
        cc_delay <= 0;
      end else begin
        cc_delay <= cc_delay + 1;
      end
    end
  end

  // Network cycle at which the domain last came up
  longint unsigned up_cycle = 0;
  logic up_seen = 1'b0;

  always @(posedge net_clk) begin
    up_seen <= dut.ep_up;
    if (dut.ep_up && !up_seen) up_cycle <= cycle;
  end

  // Count heartbeat toggles of a running core while its domain is down
  int   beats_while_down = 0;
  bit   beat_check = 0;
  logic beat_seen = 1'b0;

  always @(posedge net_clk) begin
    beat_seen <= dut.heartbeat;
    if (!net_rst_n) begin
      beat_check <= 1'b0;
    end else if (!dut.ep_up) begin
      if (!dut.core_rst_n) beats_while_down <= 0;
      else if (dut.heartbeat != beat_seen) beats_while_down <= beats_while_down + 1;
    end else if (beat_check) begin
      check(beats_while_down >= 2, $sformatf(
            "domain up after %0d heartbeat toggles", beats_while_down));
      beat_check <= 1'b0;
    end
  end

  // Scoreboard
  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;
  ep_model model = new(EP_ID, TB_CHANS);

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, what);
    end
  endfunction

  function automatic string cmd_text(cmd_t entry);
    return $sformatf("%s %012h", entry.cmd.name(), entry.arg);
  endfunction

  always @(posedge net_clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $display("[%0d] FAIL watchdog expired", cycle);
    failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Scan pulses, and the queue entries of a phase that logs them
  int scan_pulses = 0;
  realtime last_pulse_time = 0;
  realtime pulse_times[$];
  bit log_pushes = 0;
  cmd_t push_log[$];
  realtime push_times[$];

  always @(posedge scan_clk) begin
    scan_pulses++;
    last_pulse_time = $realtime;
    if (log_pushes) pulse_times.push_back($realtime);
  end

  function automatic void start_push_log();
    push_log.delete();
    push_times.delete();
    pulse_times.delete();
    log_pushes = 1;
  endfunction

  // Spacing of unload pulses in core cycles
  int core_cycles = 0;
  bit track_pulses = 0;
  int pulses_tracked = 0;
  int late_pulses = 0;
  int last_pulse_cycle = 0;
  int first_pulse_cycle = 0;
  int pulse_spacing = 1;

  always @(posedge core_clk) core_cycles++;

  always @(posedge scan_clk) begin
    if (track_pulses) begin
      if (pulses_tracked != 0 && core_cycles - last_pulse_cycle != pulse_spacing) late_pulses++;
      if (pulses_tracked == 0) first_pulse_cycle = core_cycles;
      last_pulse_cycle = core_cycles;
      pulses_tracked++;
    end
  end

  // Count the empty pulse slots between the pulses of each pattern on the pins. Every pattern of a
  // phase that counts them runs to its last cycle, so its pulses are told apart by the length.
  bit track_stalls = 0;
  int port_stalls = 0;
  int pattern_pulses = 0;
  int last_pattern_pulse = 0;
  int widest_gap = 0;

  always @(posedge scan_clk) begin
    if (track_stalls) begin
      int divider;
      int gap;
      divider = (model.shape.divider == 0) ? 1 : int'(model.shape.divider);
      gap = core_cycles - last_pattern_pulse;
      if (pattern_pulses != 0) begin
        check(gap % divider == 0, $sformatf("pulses %0d core cycles apart at divider %0d", gap,
                                            divider));
        port_stalls += gap / divider - 1;
        if (gap > widest_gap) widest_gap = gap;
      end
      last_pattern_pulse = core_cycles;
      pattern_pulses++;
      if (pattern_pulses == int'(model.length)) pattern_pulses = 0;
    end
  end

  // Start counting stalls from a CLEAR that the core side has executed
  function automatic void start_stall_count();
    model.stalls_checked = 1;
    port_stalls = 0;
    pattern_pulses = 0;
    widest_gap = 0;
    track_stalls = 1;
  endfunction

  function automatic void stop_stall_count();
    model.stalls_checked = 0;
    track_stalls = 0;
  endfunction

  // Words that the slicer refused
  bit track_refusals = 0;
  int refusals = 0;

  always @(posedge net_clk) begin
    if (track_refusals && dut.word_valid && !dut.word_ready && !dut.word.eop) refusals++;
  end

  // Hop model
  fwd_t lane[$];
  int bubble_pct = 30;

  always @(posedge net_clk or negedge net_rst_n) begin
    if (!net_rst_n) begin
      fwd_valid <= 1'b0;
    end else if (!fwd_valid || fwd_ready) begin
      if (lane.size() != 0 && $urandom_range(99) >= bubble_pct) begin
        fwd <= lane.pop_front();
        fwd_valid <= 1'b1;
      end else begin
        fwd_valid <= 1'b0;
      end
    end
  end

  // Nothing is accepted or offered in network reset
  always @(posedge net_clk) begin
    if (!net_rst_n && cycle > 2) begin
      if (fwd_ready) check(0, "fwd_ready_o high in network reset");
      if (rsp_valid) check(0, "rsp_valid_o high in network reset");
    end
  end

  // Held END timing. Every entry pushed since the last flush is in the queue until the core side
  // takes it. The bound of a held END runs from the later of its arrival at the port and the last
  // sign of work on the entries ahead of it: a take, a scan or WRCK pulse, a capture handshake
  // edge, a core clock restart or a core cycle in which a first pulse is held.
  int queue_entries = 0;
  int queue_underflows = 0;
  int buffered = 0;
  realtime last_activity = 0;
  bit first_pulse_held = 0;
  int ends_at_port = 0;
  realtime end_times[int];
  bit port_in_shift = 0;

  int lone_ends = 0;
  int lone_pending = 0;
  int bound_reported = 0;
  realtime lone_take_time = 0;
  realtime lone_delay_worst = 0;

  function automatic realtime core_period();
    return 2.0 * core_half;
  endfunction

  // Bound of interface specification, Compare
  function automatic realtime end_bound();
    return 16.0 * core_period() + 16.0 * 10.0;
  endfunction

  function automatic realtime end_reference(int message);
    realtime arrival = end_times.exists(message) ? end_times[message] : 0;
    return (arrival > last_activity) ? arrival : last_activity;
  endfunction

  // Count the SHIFT ENDs that the endpoint has taken from the lane
  always @(posedge net_clk) begin
    if (!net_rst_n) begin
      port_in_shift = 0;
    end else if (fwd_valid && fwd_ready) begin
      bit shift_word;
      msg_hdr_t hdr;
      hdr = msg_hdr_t'(fwd.data);
      shift_word = fwd.sop ? (hdr.mtype == MSG_SHIFT) : port_in_shift;
      if (fwd.eop && shift_word) begin
        ends_at_port++;
        end_times[ends_at_port] = $realtime;
      end
      port_in_shift = shift_word && !fwd.eop;
    end
  end

  always @(posedge scan_clk or posedge wrck) begin
    last_activity = $realtime;
    first_pulse_held = 0;
  end

  always @(cc_req or cc_ack or core_run) last_activity = $realtime;

  // Follow the entries taken by the core side, and time a lone END to the bound
  always @(posedge core_clk) begin
    if (first_pulse_held) last_activity = $realtime;
    if (core_rst_n && dut.u_core.push) begin
      if (lone_pending != 0 && dut.u_core.cmd_i.cmd == CMD_END) begin
        realtime delay;
        delay = $realtime - end_reference(lone_pending);
        if (delay > lone_delay_worst) lone_delay_worst = delay;
        check(delay <= end_bound(), $sformatf(
              "lone END of SHIFT %0d at the core side %0.1f ns after the entries ahead, bound %0.1f ns",
              lone_pending, delay, end_bound()));
        lone_pending = 0;
        lone_take_time = $realtime;
      end
      if (dut.u_core.cmd_i.cmd == CMD_START) first_pulse_held = 1;
      else if (dut.u_core.cmd_i.cmd != CMD_SHIFT && dut.u_core.cmd_i.cmd != CMD_PACK)
        first_pulse_held = 0;
      if (queue_entries > 0) queue_entries--;
      else queue_underflows++;
      last_activity = $realtime;
    end
  end

  // Count the entries that the core side holds ahead of execution
  always @(posedge core_clk) begin
    if (!core_rst_n || dut.u_core.flush) begin
      buffered = 0;
    end else begin
      buffered += int'(dut.u_core.push) - int'(dut.u_core.consume) - int'(dut.u_core.consume_pair);
    end
  end

  // A good END queued as a command of its own
  function automatic bit end_entry(cmd_t entry);
    cmd_end_t arg;
    arg = '0;
    arg.good = 1'b1;
    return entry.cmd == CMD_END && !entry.commit && entry.arg == CMD_ARG_W'(arg);
  endfunction

  // The oldest held END ahead of the next entry that has arrived, or 0
  function automatic int first_held();
    int first;
    int last;
    model.waiting_ends(first, last);
    return (first != 0 && first <= ends_at_port) ? first : 0;
  endfunction

  // Take a good END pushed on its own, which must find every entry ahead of it started
  function automatic void take_lone_end();
    lone_ends++;
    lone_pending = first_held();
    check(queue_entries == 0, $sformatf("lone END pushed with %0d entries queued", queue_entries));
    check(buffered == 0, $sformatf("lone END pushed with %0d entries not started", buffered));
    model.lone_end();
  endfunction

  // Command monitor
  int commands_seen = 0;
  bit abort_optional = 0;

  always @(posedge net_clk) begin
    if (!net_rst_n || !core_rst_n || dut.flush || !dut.ep_up) begin
      queue_entries = 0;
      lone_pending = 0;
      first_pulse_held = 0;
    end
    if (net_rst_n && dut.queue_valid && dut.queue_ready) begin
      commands_seen++;
      if (abort_optional && dut.queue_cmd.cmd == CMD_ABORT &&
          (model.commands.size() == 0 || model.commands[0].cmd != CMD_ABORT)) begin
        abort_optional = 0;
      end else if (end_entry(dut.queue_cmd) && first_held() != 0) begin
        take_lone_end();
      end else if (model.commands.size() == 0) begin
        check(0, $sformatf("unexpected command %s", cmd_text(dut.queue_cmd)));
      end else begin
        cmd_t expected;
        expected = model.next_command();
        check(dut.queue_cmd == expected, $sformatf(
              "command %s commit %0d, expected %s commit %0d", cmd_text(dut.queue_cmd),
              dut.queue_cmd.commit, cmd_text(expected), expected.commit));
      end
      queue_entries++;
      if (log_pushes) begin
        push_log.push_back(dut.queue_cmd);
        push_times.push_back($realtime);
      end
    end
  end

  // Fail once for each held END that has not reached the core side within the bound while the
  // queue was empty behind it
  always @(posedge net_clk) begin
    int message;
    message = (lone_pending != 0) ? lone_pending : first_held();
    if (message != 0 && message != bound_reported && ends_at_port >= message && net_rst_n &&
        core_rst_n && core_run && dut.ep_up && !dut.flush && queue_entries == 0 &&
        $realtime - end_reference(message) > end_bound()) begin
      check(0, $sformatf(
            "held END of SHIFT %0d not at the core side %0.1f ns after the entries ahead",
            message, $realtime - end_reference(message)));
      bound_reported = message;
    end
  end

  // SIGN entries: CMD_SEXPECT right behind CMD_SIGN, and CMD_SIGN only with two entries free
  bit sign_pushed = 0;
  int signs_pushed = 0;
  int one_free_waits = 0;
  bit sign_waited_full = 0;
  bit sign_waited_one_free = 0;
  int signs_held_twice = 0;

  always @(posedge net_clk) begin
    if (!net_rst_n) begin
      sign_pushed <= 0;
    end else begin
      bit pushing;
      pushing = dut.queue_valid && dut.queue_ready;
      if (sign_pushed) begin
        check(pushing && dut.queue_cmd.cmd == CMD_SEXPECT, $sformatf(
              "CMD_SEXPECT in the cycle after CMD_SIGN (%s)",
              pushing ? cmd_text(
                  dut.queue_cmd
              ) : "none"
              ));
      end else if (pushing && dut.queue_cmd.cmd == CMD_SEXPECT) begin
        check(0, "CMD_SEXPECT without a CMD_SIGN in the cycle before");
      end
      if (pushing && dut.queue_cmd.cmd == CMD_SIGN) begin
        signs_pushed <= signs_pushed + 1;
        check(dut.queue_free >= 2, $sformatf("CMD_SIGN pushed with %0d entries free", dut.queue_free
              ));
      end
      sign_pushed <= pushing && dut.queue_cmd.cmd == CMD_SIGN;
      if (dut.ep_up && dut.req_valid && dut.req.cmd == CMD_SIGN && dut.queue_free == 1) begin
        one_free_waits <= one_free_waits + 1;
        if (dut.req_ready) check(0, "SIGN taken with one entry free");
      end

      // Count the SIGNs held first by a full queue and then with one entry free
      if (dut.ep_up && dut.req_valid && dut.req.cmd == CMD_SIGN) begin
        if (dut.req_ready) begin
          if (sign_waited_full && sign_waited_one_free) signs_held_twice <= signs_held_twice + 1;
          sign_waited_full <= 0;
          sign_waited_one_free <= 0;
        end else if (dut.queue_free == 0) begin
          sign_waited_full <= 1;
        end else if (dut.queue_free == 1) begin
          sign_waited_one_free <= 1;
        end
      end
    end
  end

  // Response sink
  int ready_pct = 70;
  word_t rsp_words[$];
  int responses_seen = 0;

  int unload_seq = 0;
  int sign_answers = 0;
  int sign_codes_checked = 0;
  int sign_values_checked = 0;
  int status_missed_seen = -1;
  word_t last_status[$];

  // Count CLEARs that reach the network side while a query is still outstanding
  int clears_behind_query = 0;

  always @(posedge net_clk) begin
    if (net_rst_n && dut.u_rsp.clear_i && dut.u_rsp.query_count_q != 0) begin
      clears_behind_query <= clears_behind_query + 1;
    end
  end

  // Check one chunk of unload data against the front of the expected data
  function automatic bit check_chunk(word_t words[$], ep_expected_rsp expected);
    int count = words.size() - 2;
    rsp_src_t src;
    bit final_chunk;
    bit same;
    src = rsp_src_t'(words[1]);
    same = count >= 1 && count <= 5 && count <= expected.words.size();
    final_chunk = same && count == expected.words.size();
    same = same && words[0] == make_hdr(PKT_UNLOAD_DATA, 4'h0, 16'(1 + count));
    same = same && src.seq == 16'(unload_seq) && src.code == 8'(final_chunk) &&
        src.source == ep_id_t'(EP_ID);
    for (int i = 0; i < count && same; i++) same = words[2+i] == expected.words[i];
    if (!same) begin
      $display("[%0d] unload chunk %0d mismatch, %0d data words expected in all", cycle,
               unload_seq, expected.words.size());
      foreach (words[i]) $display("  got %08h", words[i]);
      return 0;
    end
    for (int i = 0; i < count; i++) void'(expected.words.pop_front());
    unload_seq++;
    if (final_chunk) begin
      unload_seq = 0;
      void'(model.responses.pop_front());
    end
    return 1;
  endfunction

  // Drop the owed SIGNs without REPORT at the front, which the core side has executed by now
  function automatic void skip_silent();
    while (model.responses.size() != 0 && model.responses[0].silent) begin
      void'(model.responses.pop_front());
    end
  endfunction

  function automatic int answers_owed();
    int owed = 0;
    foreach (model.responses[i]) if (!model.responses[i].silent) owed++;
    return owed;
  endfunction

  function automatic void check_response(word_t words[$]);
    ep_expected_rsp expected;
    bit same;
    responses_seen++;
    skip_silent();
    if (model.responses.size() == 0) begin
      check(0, $sformatf("unexpected response of %0d words, header %08h", words.size(), words[0]));
      return;
    end
    if (model.responses[0].is_unload) begin
      check(check_chunk(words, model.responses[0]), "unload chunk");
      return;
    end
    expected = model.responses.pop_front();
    if (expected.words[0][31:28] == PKT_SIGN_RSP) begin
      sign_answers++;
      if (expected.care[1][15:8] == 8'hFF) sign_codes_checked++;
      if (expected.care[2] == '1) sign_values_checked++;
    end
    if (expected.check_stalls) begin
      expected.words[4][31:16] = 16'(port_stalls);
      $display("[%0d] status %02h reports %0d stalls, %0d counted on the pins", cycle,
               words[1][23:16], words[4][31:16], port_stalls);
    end
    if (expected.is_status) last_status = words;
    same = words.size() == expected.words.size();
    for (int i = 0; i < words.size() && same; i++) begin
      if (expected.is_status && i == 6) begin
        same = (int'(words[i][15:0]) >= expected.dropped_low) &&
            (int'(words[i][15:0]) <= model.dropped) &&
            (words[i][31:16] == expected.words[i][31:16]);
        status_missed_seen = int'(words[i][31:16]);
      end else begin
        same = ((words[i] ^ expected.words[i]) & expected.care[i]) == 0;
      end
    end
    if (!same) begin
      $display("[%0d] response mismatch", cycle);
      foreach (words[i]) $display("  got %08h", words[i]);
      foreach (expected.words[i]) $display("  exp %08h", expected.words[i]);
    end
    check(same, "response contents");
  endfunction

  always @(posedge net_clk) begin
    if (!net_rst_n) begin
      rsp_ready <= 1'b0;
      rsp_words.delete();
    end else begin
      if (rsp_valid && rsp_ready) begin
        rsp_words.push_back(rsp.data);
        if (rsp.last) begin
          check_response(rsp_words);
          rsp_words.delete();
        end
      end
      rsp_ready <= $urandom_range(99) < ready_pct;
    end
  end

  // Message builders
  function automatic word_t mask_word(bit selected);
    word_t mask = $urandom();
    mask[HOP] = selected;
    return mask;
  endfunction

  function automatic fwd_t lane_word(word_t data, bit sop, bit eop, bit mask = 1'b0);
    fwd_t word;
    word.sop  = sop;
    word.eop  = eop;
    word.mask = mask;
    word.data = data;
    return word;
  endfunction

  function automatic word_t header(msg_type_e mtype, logic [7:0] tag, logic [15:0] arg);
    msg_hdr_t hdr;
    hdr = '0;
    hdr.mtype = mtype;
    hdr.tag = tag;
    hdr.arg = arg;
    return word_t'(hdr);
  endfunction

  task automatic send(fwd_t words[$]);
    model.message(words);
    foreach (words[i]) lane.push_back(words[i]);
  endtask

  logic [7:0] next_tag = 8'd1;

  task automatic send_cfg(logic [7:0] addr, word_t value, bit selected, output logic [7:0] tag);
    fwd_t words[$];
    tag = next_tag;
    next_tag++;
    words.push_back(lane_word(header(MSG_CFG, tag, 16'(addr)), 1, 0));
    words.push_back(lane_word(mask_word(selected), 0, 0, 1));
    words.push_back(lane_word(value, 0, 1));
    send(words);
  endtask

  task automatic wait_ack(logic [7:0] tag, bit expect_missed, string what);
    int waited = 0;
    while (!(ack.tag == tag && ack.done) && waited < WAIT_CYCLES) begin
      @(posedge net_clk);
      waited++;
    end
    check(ack.tag == tag && ack.done, $sformatf("%s: acknowledgment done", what));
    check(
        ack.missed == 8'(expect_missed) && ack.first_valid == expect_missed &&
          (!expect_missed || ack.first_missed == ep_id_t'(EP_ID)),
        $sformatf(
        "%s: missed %0d first %0d/%0d, expected missed %0d",
        what,
        ack.missed,
        ack.first_valid,
        ack.first_missed,
        expect_missed
        ));
  endtask

  task automatic cfg(logic [7:0] addr, word_t value, bit selected = 1, string what = "cfg");
    logic [7:0] tag;
    send_cfg(addr, value, selected, tag);
    wait_ack(tag, model.ack_missed, what);
  endtask

  // Write the group, shape and length registers in that order
  task automatic set_group(bit member, logic [3:0] group_id, int chains, bit compare, int divider,
                           int length, string what);
    set_group_mode(member, group_id, chains, compare ? MODE_COMPARE : MODE_OFF, divider, length,
                   what);
  endtask

  task automatic set_group_mode(bit member, logic [3:0] group_id, int chains, resp_mode_e mode,
                                int divider, int length, string what);
    ep_group_t group_value;
    ep_shape_t shape_value;
    group_value = '0;
    group_value.member = member;
    group_value.group_id = group_id;
    shape_value = '0;
    shape_value.chains = 5'(chains);
    shape_value.mode = mode;
    shape_value.divider = 8'(divider);
    cfg(REG_EP_GROUP, word_t'(group_value), 1, {what, " group"});
    cfg(REG_EP_SHAPE, word_t'(shape_value), 1, {what, " shape"});
    cfg(REG_EP_LENGTH, word_t'(length), 1, {what, " length"});
  endtask

  task automatic send_status(logic [7:0] tag, bit selected = 1);
    fwd_t words[$];
    words.push_back(lane_word(header(MSG_STATUS, tag, 16'd0), 1, 0));
    words.push_back(lane_word(mask_word(selected), 0, 1, 1));
    send(words);
  endtask

  task automatic send_unload(int cycles, bit selected = 1);
    fwd_t words[$];
    words.push_back(lane_word(header(MSG_UNLOAD, 8'd0, 16'(cycles)), 1, 0));
    words.push_back(lane_word(mask_word(selected), 0, 1, 1));
    send(words);
  endtask

  task automatic send_launch(logic [15:0] groups, logic [1:0] pulses);
    fwd_t words[$];
    words.push_back(lane_word(header(MSG_LAUNCH, 8'(pulses), groups), 1, 1));
    send(words);
  endtask

  task automatic send_sign(logic [15:0] groups, bit check_flag, bit report, logic [15:0] sig_id,
                           word_t expected);
    fwd_t words[$];
    sign_id_t id_word;
    id_word = '0;
    id_word.reserved = 16'($urandom());
    id_word.sig_id = sig_id;
    words.push_back(lane_word(header(MSG_SIGN, {check_flag, report, 6'($urandom())}, groups), 1, 0
                    ));
    words.push_back(lane_word(word_t'(id_word), 0, 0));
    words.push_back(lane_word(expected, 0, 1));
    send(words);
  endtask

  task automatic send_abort();
    fwd_t words[$];
    words.push_back(lane_word(header(MSG_ABORT, 8'd0, 16'd0), 1, 1));
    send(words);
  endtask

  task automatic send_wrap(word_t body[$], bit selected = 1);
    fwd_t words[$];
    words.push_back(lane_word(header(MSG_WRAP, 8'd0, 16'(body.size())), 1, 0));
    words.push_back(lane_word(mask_word(selected), 0, body.size() == 0, 1));
    foreach (body[i]) words.push_back(lane_word(body[i], 0, i == body.size() - 1));
    send(words);
  endtask

  function automatic word_t wrap_word(wrap_op_e op, int bits = 0, bit wir_select = 0);
    wrap_op_t word;
    word = '0;
    word.op = op;
    word.bits = 16'(bits);
    word.wir_select = wir_select;
    return word_t'(word);
  endfunction

  // Add one operation with random data; a short count cuts the packet after it
  function automatic void add_wrap_op(ref word_t body[$], input wrap_op_e op, input int bits = 0,
                                      input bit wir_select = 0, input int data_words = -1);
    int needed = ((op == WOP_WIR) || (op == WOP_WDR)) ? (bits + 31) / 32 : 0;
    body.push_back(wrap_word(op, bits, wir_select));
    if (data_words < 0 || data_words > needed) data_words = needed;
    for (int i = 0; i < data_words; i++) body.push_back($urandom());
  endfunction

  task automatic send_wrap_random();
    word_t body[$];
    int ops = $urandom_range(0, 4);
    for (int k = 0; k < ops; k++) begin
      int code = $urandom_range(0, 7);
      if (code >= 6) begin
        body.push_back({4'($urandom_range(6, 15)), 28'($urandom())});
      end else if (code == WOP_WIR || code == WOP_WDR) begin
        add_wrap_op(body, wrap_op_e'(code), $urandom_range(0, 40), 0,
                    (k == ops - 1) ? $urandom_range(0, 2) : -1);
        if (k == ops - 1) break;
      end else begin
        add_wrap_op(body, wrap_op_e'(code), 0, 1'($urandom()));
      end
    end
    send_wrap(body);
  endtask

  // One SHIFT packet: own group at own_index with own_data, the rest random. A packet cut ahead
  // of its own group keeps fewer frame words than the group's offset in the frame.
  task automatic send_shift(int groups, int own_index, logic [3:0] own_group, bit pattern_start,
                            logic [15:0] pattern_id, word_t own_data[$], bit good,
                            int extra_padding = 0, bit cut_before_own = 0);
    fwd_t words[$];
    int own_offset;
    int width[$];
    int count[$];
    int delivered[$];
    logic [3:0] ids[$];
    int remaining;
    word_t payload[$];
    int last_real;

    for (int k = 0; k < groups; k++) begin
      width.push_back($urandom_range(1, 8));
      delivered.push_back(0);
      if (k == own_index) begin
        ids.push_back(own_group);
        count.push_back(own_data.size());
      end else begin
        logic [3:0] other;
        do other = 4'($urandom()); while (other == own_group);
        ids.push_back(other);
        count.push_back($urandom_range(0, 12));
      end
    end

    words.push_back(lane_word(header(MSG_SHIFT, 8'd0, 16'(groups)), 1, 0));
    for (int k = 0; k < groups; k++) begin
      shift_desc_t desc;
      shift_desc_id_t desc_id;
      desc = '0;
      desc.words = 16'(count[k]);
      desc.frame_words = 8'(width[k]);
      desc.pattern_start = (k == own_index) ? pattern_start : 1'($urandom());
      desc.pattern_end = 1'($urandom());
      desc.group_id = ids[k];
      desc_id = '0;
      desc_id.pattern_id = (k == own_index) ? pattern_id : 16'($urandom());
      words.push_back(lane_word(word_t'(desc), 0, 0));
      words.push_back(lane_word(word_t'(desc_id), 0, 0));
    end

    // Lay out frames until every group has delivered
    remaining = 0;
    foreach (count[k]) remaining += count[k];
    last_real = -1;
    while (remaining > 0) begin
      for (int k = 0; k < groups; k++) begin
        for (int j = 0; j < width[k]; j++) begin
          if (delivered[k] < count[k]) begin
            payload.push_back((k == own_index) ? own_data[delivered[k]] : $urandom());
            delivered[k]++;
            remaining--;
            last_real = payload.size() - 1;
          end else begin
            payload.push_back($urandom());
          end
        end
      end
    end
    while (payload.size() > last_real + 1 + extra_padding) void'(payload.pop_back());

    // Cut the packet ahead of the own group's first word
    if (cut_before_own) begin
      int keep;
      own_offset = 0;
      for (int k = 0; k < own_index; k++) own_offset += width[k];
      keep = (own_offset == 0) ? 0 : $urandom_range(0, own_offset - 1);
      while (payload.size() > keep) void'(payload.pop_back());
    end

    foreach (payload[i]) words.push_back(lane_word(payload[i], 0, 0));
    begin
      msg_end_t end_word;
      end_word = '0;
      end_word.good = good;
      words.push_back(lane_word(word_t'(end_word), 0, 1));
    end
    send(words);
  endtask

  // Drop the lane and the network state with a network reset. The ENDs still in the lane never
  // arrive, so they count as arrived.
  function automatic void cut_lane();
    lane.delete();
    model.reset();
    ends_at_port = model.shift_messages;
  endfunction

  // Wait until the lane is empty and every expected command has been pushed
  task automatic wait_quiet(string what);
    int waited = 0;
    while ((lane.size() != 0 || fwd_valid || model.commands.size() != 0) && waited < WAIT_CYCLES) begin
      @(posedge net_clk);
      waited++;
    end
    repeat (20) @(posedge net_clk);
    check(
        lane.size() == 0 && model.commands.size() == 0, $sformatf(
        "%s: lane drained (%0d words, %0d commands left)", what, lane.size(), model.commands.size()
        ));
    model.clear_commands();
  endtask

  task automatic wait_responses(string what);
    int waited = 0;
    while (answers_owed() != 0 && waited < WAIT_CYCLES) begin
      @(posedge net_clk);
      waited++;
    end
    repeat (50) @(posedge net_clk);
    check(answers_owed() == 0 && rsp_words.size() == 0, $sformatf(
          "%s: every response arrived (%0d left)", what, answers_owed()));
    model.responses.delete();
  endtask

  task automatic wait_domain(bit up, string what);
    int waited = 0;
    while (dut.ep_up != up && waited < WAIT_CYCLES) begin
      @(posedge net_clk);
      waited++;
    end
    check(dut.ep_up == up, $sformatf("%s: domain %s", what, up ? "up" : "down"));
    model.set_up(up);
  endtask

  // Take the domain down or bring it back, by the core reset or by the core clock
  task automatic move_domain(bit by_reset, bit up);
    if (!by_reset) begin
      core_run = up;
    end else if (up) begin
      @(negedge net_clk);
      core_rst_n = 1'b1;
    end else begin
      @(negedge core_clk);
      core_rst_n = 1'b0;
    end
  endtask

  // Send a SIGN with random flags to a random group mask, which holds the own group as given
  task automatic send_sign_random(logic [3:0] own_group, bit take, bit owned);
    logic [15:0] groups = 16'($urandom());
    bit check_flag = owned ? 1'($urandom()) : 1'b0;
    bit report = owned ? 1'($urandom()) : 1'b0;
    groups[own_group] = take;
    send_sign(groups, check_flag, report, 16'($urandom()), $urandom());
  endtask

  // Random pattern stream in the endpoint's own group. SIGNs with CHECK or REPORT set go in only
  // where owned_signs is set, because each waits for its completion from the core side.
  task automatic random_patterns(int cases, string what, bit owned_signs = 0);
    int previous_length = 3;
    for (int n = 0; n < cases; n++) begin
      int chains;
      resp_mode_e mode;
      int length;
      int bits;
      bit member;
      logic [3:0] own_group;
      int patterns;

      chains = $urandom_range(1, 16);
      if ($urandom_range(19) == 0) chains = ($urandom_range(1) == 0) ? 0 : 20;
      mode = resp_mode_e'($urandom_range(0, 3));
      case ($urandom_range(
          3
      ))
        0: length = $urandom_range(1, 3);
        1: length = previous_length + 1;
        2: length = (previous_length > 1) ? previous_length - 1 : 2;
        default: length = $urandom_range(1, 80);
      endcase
      previous_length = length;
      member = $urandom_range(9) != 0;
      own_group = 4'($urandom());

      set_group_mode(member, own_group, chains, mode, $urandom_range(0, 3), length, "random");

      case (mode)
        MODE_COMPARE: bits = 3 * model.clamp_chains(chains);
        MODE_SIGN: bits = 2 * model.clamp_chains(chains);
        default: bits = model.clamp_chains(chains);
      endcase
      patterns = $urandom_range(1, 3);
      for (int p = 0; p < patterns; p++) begin
        int needed = (length * bits + 31) / 32;
        int total = needed + $urandom_range(0, 2);
        int packets = $urandom_range(1, 3);
        word_t stream[$];
        logic [15:0] pattern_id = 16'($urandom());
        for (int i = 0; i < total; i++) stream.push_back($urandom());
        for (int pk = 0; pk < packets; pk++) begin
          word_t part[$];
          int take = (pk == packets - 1) ? stream.size() : $urandom_range(0, stream.size());
          int groups = $urandom_range(1, 8);
          bit good = $urandom_range(29) != 0;
          for (int i = 0; i < take; i++) part.push_back(stream.pop_front());
          send_shift(groups, $urandom_range(0, groups - 1), own_group, pk == 0, pattern_id, part,
                     good, $urandom_range(0, 3));
          if ($urandom_range(24) == 0) send_abort();
          if ($urandom_range(24) == 0) send_wrap_random();
          if ($urandom_range(9) == 0)
            send_sign_random(own_group, $urandom_range(3) != 0, owned_signs);
        end
        if ($urandom_range(4) != 0) begin
          logic [15:0] launch_groups = 16'($urandom());
          launch_groups[own_group] = $urandom_range(4) != 0;
          send_launch(launch_groups, 2'($urandom_range(1, 3)));
        end
        if ($urandom_range(2) == 0)
          send_sign_random(own_group, $urandom_range(3) != 0, owned_signs);
      end
      wait_quiet($sformatf(
                 "%s case %0d (chains %0d, mode %0d, length %0d)", what, n, chains, mode, length));
    end
  endtask

  // Test phases
  task automatic phase_reset();
    $display("[%0d] reset and domain up", cycle);
    repeat (10) @(posedge net_clk);

    // WRSTN has been low since time zero, which may have given no falling edge
    wrapper_wir = '0;
    wrapper_dr  = '0;
    net_rst_n   = 1'b1;
    repeat (5) @(posedge core_clk);
    core_rst_n = 1'b1;
    wait_domain(1, "after reset");
  endtask

  task automatic phase_registers();
    logic [7:0] tag;
    $display("[%0d] endpoint and core registers", cycle);
    set_group(1'b1, 4'd3, 4, 1'b1, 2, 5, "register");
    cfg(8'h2F, 32'h1234, 1, "unused address");
    cfg(REG_TILE_CTL, 32'h34D, 1, "core register");
    wait_quiet("core register");
    repeat (20) @(posedge core_clk);
    check(common[0] == 16'h34D, $sformatf("TILE_CTL reads %h", common[0]));
    cfg(REG_COMMON2, 32'h26E, 0, "masked core register");
    wait_quiet("masked core register");
    check(common[2] == 16'h0, "masked write left COMMON2 alone");
    cfg(REG_COMMON2, 32'h26E, 1, "core register 2");
    repeat (20) @(posedge core_clk);
    check(common[2] == 16'h26E, $sformatf("COMMON2 reads %h", common[2]));
    send_status(8'h11);
    wait_quiet("status");
    wait_responses("status");
  endtask

  task automatic phase_queries();
    $display("[%0d] status and unload", cycle);
    ready_pct = 40;
    for (int i = 0; i < 10; i++) send_status(8'h20 + 8'(i), $urandom_range(3) != 0);
    for (int i = 0; i < 6; i++) begin
      send_unload($urandom_range(1, 40), $urandom_range(3) != 0);
      send_status(8'h40 + 8'(i));
    end
    wait_quiet("queries");
    wait_responses("queries");
    ready_pct = 70;
  endtask

  task automatic phase_throughput();
    word_t stream[$];
    longint unsigned first;
    longint unsigned last;
    int seen;
    $display("[%0d] one shift cycle per network cycle", cycle);
    core_half  = 1.5;
    bubble_pct = 0;
    set_group(1'b1, 4'd9, 1, 1'b0, 1, 320, "throughput");
    wait_quiet("throughput setup");
    for (int i = 0; i < 10; i++) stream.push_back($urandom());
    seen = commands_seen;
    send_shift(1, 0, 4'd9, 1, 16'h7777, stream, 1);
    while (commands_seen < seen + 2) @(posedge net_clk);
    first = cycle;
    // One chain packs four cycles into each entry
    while (commands_seen < seen + 81) @(posedge net_clk);
    last = cycle;
    check(last - first <= 330, $sformatf("320 shift cycles took %0d cycles", last - first + 1));
    wait_quiet("throughput");
    core_half  = 6.85;
    bubble_pct = 30;
  endtask

  // The widest group, 48 bits per cycle, still takes one word per network cycle. The pattern fits
  // under the first-pulse hold level, so the command queue never runs out of room.
  task automatic phase_wide_throughput();
    word_t stream[$];
    $display("[%0d] one word per network cycle for 16 chains with compare", cycle);
    core_half  = 1.5;
    bubble_pct = 0;
    set_group(1'b1, 4'd9, 16, 1'b1, 1, 24, "wide");
    wait_quiet("wide setup");
    for (int i = 0; i < 36; i++) stream.push_back($urandom());
    refusals = 0;
    track_refusals = 1;
    send_shift(1, 0, 4'd9, 1, 16'h7778, stream, 1);
    wait_quiet("wide throughput");
    track_refusals = 0;
    $display("[%0d] 36 words of the widest group, %0d refused", cycle, refusals);
    check(refusals == 0, $sformatf("36 words of the widest group, %0d refused", refusals));
    core_half  = 6.85;
    bubble_pct = 30;
  endtask

  // Run one unload of 16 chains with the return path free and count the pulses off the grid
  task automatic unload_at(int divider, output int late);
    ep_shape_t shape_value;
    shape_value = '0;
    shape_value.chains = 5'd16;
    shape_value.divider = 8'(divider);
    cfg(REG_EP_SHAPE, word_t'(shape_value), 1, "unload shape");
    wait_quiet("unload setup");
    pulse_spacing = divider;
    pulses_tracked = 0;
    late_pulses = 0;
    track_pulses = 1;
    send_unload(200);
    wait_quiet("unload rate");
    wait_responses("unload rate");
    track_pulses = 0;
    late = late_pulses;
    $display("[%0d] divider %0d: %0d unload pulses over %0d core cycles, %0d late", cycle, divider,
             pulses_tracked, last_pulse_cycle - first_pulse_cycle, late_pulses);
    check(pulses_tracked == 200, $sformatf("divider %0d: %0d unload pulses", divider, pulses_tracked
          ));
  endtask

  // Unload at a 200 MHz core clock beside the 600 MHz network clock, where every slot must pulse,
  // and at divider 3 with the core clock as fast as the network clock
  task automatic phase_unload_rate();
    ep_shape_t shape_value;
    int late;
    $display("[%0d] unload rate at a third of the network clock", cycle);
    ready_pct = 100;
    core_half = 15.0;
    for (int divider = 1; divider <= 4; divider++) begin
      unload_at(divider, late);
      check(late == 0, $sformatf(
            "divider %0d at a third of the network clock: %0d late pulses", divider, late));
    end

    $display("[%0d] unload rate at the network clock", cycle);
    core_half = 5.0;
    unload_at(3, late);
    check(late == 0, $sformatf("divider 3 at the network clock: %0d late pulses", late));

    // Leave the shape of the one-chain throughput phase for the phases that follow
    shape_value = '0;
    shape_value.chains = 5'd1;
    shape_value.divider = 8'd1;
    cfg(REG_EP_SHAPE, word_t'(shape_value), 1, "one-chain shape");
    wait_quiet("one-chain shape");
    core_half = 6.85;
    ready_pct = 70;
  endtask

  task automatic phase_regroup();
    ep_group_t group_value;
    word_t stream[$];
    $display("[%0d] regroup during an open pattern", cycle);
    group_value = '0;
    group_value.member = 1'b1;
    group_value.group_id = 4'd5;
    cfg(REG_EP_GROUP, word_t'(group_value), 1, "group 5");
    cfg(REG_EP_LENGTH, 32'd200, 1, "long pattern");
    for (int i = 0; i < 4; i++) stream.push_back($urandom());
    send_shift(3, 1, 4'd5, 1, 16'h0505, stream, 1);
    wait_quiet("open pattern");
    check(model.active, "pattern is open before the regroup");
    group_value.group_id = 4'd6;
    cfg(REG_EP_GROUP, word_t'(group_value), 1, "regroup");
    for (int i = 0; i < 4; i++) stream.push_back($urandom());
    send_shift(2, 0, 4'd6, 0, 16'h0606, stream, 1);
    cfg(REG_EP_LENGTH, 32'd3, 1, "short pattern");
    for (int i = 0; i < 4; i++) stream.push_back($urandom());
    send_shift(2, 1, 4'd6, 1, 16'h0607, stream, 1);
    wait_quiet("regroup");
  endtask

  // Check the status flags and counts that the model expects, which must be known
  task automatic status_check(logic [7:0] tag, string what);
    check(model.counts_known, {what, ": counts known to the model"});
    send_status(tag);
    wait_quiet(what);
    wait_responses(what);
  endtask

  // Pattern starts whose group has no word in the packet, and packets cut ahead of the group's
  // first word. Neither opens a pattern, so neither counts an abort or an unchecked load.
  task automatic phase_start_cut();
    word_t stream[$];
    word_t none  [$];
    $display("[%0d] pattern start without a word of its group", cycle);
    set_group(1'b1, 4'd9, 4, 1'b1, 1, 6, "start cut");
    cfg(REG_CLEAR, 32'd0, 1, "start cut clear");
    status_check(8'hC0, "start cut: after CLEAR");

    // Start with N = 0, then a packet cut after the descriptors, with no pattern open
    send_shift(3, 1, 4'd9, 1, 16'h0901, none, 1);
    status_check(8'hC1, "start cut: start with no words");
    check(!model.open && model.aborts == 0 && model.unchecked == 0,
          "start cut: model opens nothing for a start with no words");
    for (int n = 0; n < 4; n++) begin
      for (int i = 0; i < 3; i++) stream.push_back($urandom());
      send_shift($urandom_range(3, 8), 1 + n % 2, 4'd9, 1, 16'h0902, stream, 0, 0, 1);
      send_abort();
      stream.delete();
    end
    status_check(8'hC2, "start cut: cut before the first word");
    check(!model.open && model.aborts == 0 && model.unchecked == 0,
          "start cut: model counts nothing for a cut start");

    // Open a pattern with part of its words, so that the load counts as unchecked
    for (int i = 0; i < 2; i++) stream.push_back($urandom());
    send_shift(2, 0, 4'd9, 1, 16'h0903, stream, 1);
    stream.delete();
    status_check(8'hC3, "start cut: pattern opened by its first word");
    check(model.open && model.aborts == 0 && model.unchecked == 1,
          "start cut: model opens the pattern with an unchecked load");

    // A start with no words leaves the open pattern as it is, and the next packet completes it
    send_shift(4, 2, 4'd9, 1, 16'h0904, none, 1);
    stream.push_back($urandom());
    send_shift(2, 1, 4'd9, 0, 16'h0903, stream, 1);
    stream.delete();
    send_launch(16'h0200, 2'd1);
    status_check(8'hC4, "start cut: pattern continued past a start with no words");
    check(!model.open && model.chain_valid && model.aborts == 0 && model.unchecked == 1,
          "start cut: model launches the completed pattern with chain-valid set");

    // A checked load, then a cut start that aborts it and nothing else
    for (int i = 0; i < 2; i++) stream.push_back($urandom());
    send_shift(3, 0, 4'd9, 1, 16'h0905, stream, 1);
    stream.delete();
    for (int i = 0; i < 3; i++) stream.push_back($urandom());
    send_shift(3, 2, 4'd9, 1, 16'h0906, stream, 0, 0, 1);
    send_abort();
    stream.delete();
    status_check(8'hC5, "start cut: open pattern aborted by a cut start");
    check(!model.open && !model.chain_valid && model.aborts == 1 && model.unchecked == 1,
          "start cut: model aborts the open pattern once");
  endtask

  // Park a query and a write behind slow shift data, then take the domain down
  task automatic phase_domain_loss(bit by_reset);
    logic [7:0] tag;
    word_t stream[$];
    ep_group_t group_value;
    ep_shape_t shape_value;
    string what = by_reset ? "core reset" : "clock stop";
    int responses_before = responses_seen;
    $display("[%0d] %s with a query and a write outstanding", cycle, what);

    group_value = '0;
    group_value.member = 1'b1;
    group_value.group_id = 4'd2;
    cfg(REG_EP_GROUP, word_t'(group_value), 1, {what, " group"});
    shape_value = '0;
    shape_value.chains = 5'd16;
    shape_value.divider = 8'd255;
    cfg(REG_EP_SHAPE, word_t'(shape_value), 1, {what, " slow shape"});
    cfg(REG_EP_LENGTH, 32'd60, 1, {what, " length"});
    for (int i = 0; i < 4; i++) stream.push_back($urandom());
    send_shift(2, 0, 4'd2, 1, 16'h0202, stream, 1);
    send_status(8'h90);
    send_cfg(REG_COMMON1, 32'hBEEF, 1, tag);
    wait_quiet({what, " query and write queued"});
    repeat (30) @(posedge net_clk);
    check(!ack.done, {what, ": write waits for its acknowledgment"});
    responses_before = responses_seen - responses_before;
    check(model.responses.size() == 1 && responses_before == 0, {what, ": query still outstanding"
          });

    move_domain(by_reset, 0);
    model.missed = 1;
    wait_domain(0, what);
    beats_while_down = 0;
    beat_check = 1;
    wait_ack(tag, 1, {what, " write"});
    wait_responses({what, " outstanding query"});

    // Traffic while down is dropped and counted
    send_status(8'h91);
    cfg(REG_TILE_CTL, 32'h1111, 1, {what, " write while down"});
    for (int i = 0; i < 3; i++) stream.push_back($urandom());
    send_shift(2, 1, 4'd2, 0, 16'h0202, stream, 1);
    for (int i = 0; i < 3; i++) stream.push_back($urandom());
    send_shift(2, 1, 4'd2, 1, 16'h0203, stream, 1);
    send_launch(16'h0004, 2'd1);
    send_unload(4);
    begin
      word_t body[$];
      add_wrap_op(body, WOP_WDR, 40);
      add_wrap_op(body, WOP_UPDATE);
      send_wrap(body);
      body.delete();
      send_wrap(body);
    end
    wait_quiet({what, " traffic while down"});
    wait_responses({what, " query while down"});

    // Access in the first network cycle after the core reset ends
    move_domain(by_reset, 1);
    if (by_reset) cfg(REG_TILE_CTL, 32'h2222, 1, {what, " write right after release"});
    wait_domain(1, what);
    check(by_reset ? common[1] == 16'h0 : 1'b1, $sformatf(
          "%s: missed write never lands (%h)", what, common[1]));

    // The pattern stays aborted until the group's next start
    shape_value.divider = 8'd1;
    cfg(REG_EP_SHAPE, word_t'(shape_value), 1, {what, " fast shape"});
    for (int i = 0; i < 3; i++) stream.push_back($urandom());
    send_shift(2, 0, 4'd2, 0, 16'h0202, stream, 1);
    send_launch(16'h0004, 2'd1);
    for (int i = 0; i < 30; i++) stream.push_back($urandom());
    send_shift(3, 2, 4'd2, 1, 16'h0204, stream, 1);
    send_launch(16'h0004, 2'd2);
    cfg(REG_COMMON3, 32'h3333, 1, {what, " write after return"});
    send_status(8'h92);
    send_unload(7);
    wait_quiet({what, " after return"});
    wait_responses({what, " after return"});
    check(common[3] == 16'h3333, $sformatf("%s: COMMON3 reads %h", what, common[3]));
    check(common[1] != 16'hBEEF, $sformatf("%s: missed write never lands", what));
  endtask

  task automatic phase_timeout();
    int waited;
    $display("[%0d] heartbeat timeout register", cycle);
    cfg(REG_EP_TIMEOUT, 32'd100, 1, "timeout 100");
    wait_quiet("timeout write");
    core_run = 0;
    waited   = 0;
    while (!dut.flush && waited < 1000) begin
      @(posedge net_clk);
      waited++;
    end
    check(waited >= 90 && waited <= 110, $sformatf(
          "domain down %0d cycles after the clock stopped", waited));
    model.set_up(0);
    beats_while_down = 0;
    beat_check = 1;
    send_status(8'hA0);
    wait_responses("status during timeout");
    core_run = 1;
    wait_domain(1, "timeout");
    cfg(REG_EP_TIMEOUT, 32'd256, 1, "timeout 256");
    send_status(8'hA1);
    wait_quiet("timeout return");
    wait_responses("timeout return");
  endtask

  // Stop the clock right after the core side takes a write from its queue
  task automatic phase_missed_in_buffer();
    logic [7:0] tag;
    int waited;
    $display("[%0d] clock stop with a write taken but not executed", cycle);
    cfg(REG_COMMON1, 32'h1111, 1, "buffer base value");
    wait_quiet("buffer base value");
    send_cfg(REG_COMMON1, 32'h2222, 1, tag);
    waited = 0;
    do begin
      @(posedge core_clk);
      waited++;
    end while (!(dut.u_core.push && dut.u_core.cmd_i.cmd == CMD_CFG) && waited < WAIT_CYCLES);
    #0.1 core_run = 0;
    check(waited < WAIT_CYCLES, "write taken by the core side");
    model.set_up(0);
    wait_ack(tag, 1, "write taken before the clock stopped");
    repeat (50) @(posedge net_clk);
    core_run = 1;
    wait_domain(1, "buffer clock restart");
    repeat (20) @(posedge core_clk);
    check(common[1] == 16'h1111, $sformatf(
          "write reported missed never lands (COMMON1 %h)", common[1]));
  endtask

  // Wait for the core side to move a taken write into its write stage, then stop the clock
  task automatic stop_in_write_stage(output logic [7:0] tag, input logic [7:0] addr,
                                     input word_t value, input string what);
    int waited;
    send_cfg(addr, value, 1, tag);
    waited = 0;
    do begin
      @(posedge core_clk);
      #0.1;
      waited++;
    end while (!dut.u_core.cfg_write_q && waited < WAIT_CYCLES);
    core_run = 0;
    check(waited < WAIT_CYCLES, {what, ": write in the write stage"});
    model.set_up(0);
    wait_ack(tag, 1, {what, ": write stopped in the write stage"});
    repeat (50) @(posedge net_clk);
    core_run = 1;
    wait_domain(1, {what, ": clock restart"});
    repeat (20) @(posedge core_clk);
  endtask

  // Stop the clock between the take and the write of a register write, and of a CLEAR
  task automatic phase_missed_in_write_stage();
    logic [7:0] tag;
    ep_shape_t shape_value;
    word_t stream[$];
    int aborts_before;
    int waited;
    $display("[%0d] clock stop with a write in the write stage", cycle);
    cfg(REG_COMMON1, 32'h1111, 1, "stage base value");
    wait_quiet("stage base value");
    repeat (20) @(posedge core_clk);
    stop_in_write_stage(tag, REG_COMMON1, 32'h2222, "stage write");
    check(common[1] == 16'h1111, $sformatf(
          "write reported missed never lands (COMMON1 %h)", common[1]));

    // Count an abort, then lose a CLEAR in the same place
    shape_value = '0;
    shape_value.chains = 5'd16;
    shape_value.divider = 8'd1;
    cfg(REG_EP_SHAPE, word_t'(shape_value), 1, "stage clear shape");
    for (int i = 0; i < 4; i++) stream.push_back($urandom());
    send_shift(2, 0, 4'd2, 1, 16'h0303, stream, 1);
    send_abort();
    wait_quiet("stage clear abort");
    waited = 0;
    while (dut.u_core.u_compare.aborts_q == 0 && waited < WAIT_CYCLES) begin
      @(posedge core_clk);
      waited++;
    end
    repeat (50) @(posedge core_clk);
    aborts_before = int'(dut.u_core.u_compare.aborts_q);
    check(aborts_before >= 1, $sformatf("abort counted before the CLEAR (%0d)", aborts_before));
    stop_in_write_stage(tag, REG_CLEAR, 32'h0, "stage clear");
    check(int'(dut.u_core.u_compare.aborts_q) == aborts_before, $sformatf(
          "CLEAR reported missed never lands (aborts %0d, was %0d)",
          dut.u_core.u_compare.aborts_q,
          aborts_before
          ));
  endtask

  task automatic phase_net_reset();
    word_t stream[$];
    ep_group_t group_value;
    int cut;
    $display("[%0d] network reset during traffic", cycle);
    group_value = '0;
    group_value.member = 1'b1;
    group_value.group_id = 4'd7;
    cfg(REG_EP_GROUP, word_t'(group_value), 1, "net reset group");
    cfg(REG_EP_LENGTH, 32'd40, 1, "net reset length");
    for (int i = 0; i < 12; i++) stream.push_back($urandom());
    send_shift(4, 2, 4'd7, 1, 16'h0707, stream, 1);
    send_status(8'hB0);
    cut = $urandom_range(5, 40);
    repeat (cut) @(posedge net_clk);
    @(negedge net_clk);
    net_rst_n = 1'b0;
    cut_lane();
    repeat (3) @(posedge net_clk);
    check(ack == '0, "acknowledgment cleared in network reset");

    // Offer a word in the first cycle after the reset ends
    group_value.group_id = 4'd8;
    begin
      logic [7:0] tag;
      send_cfg(REG_EP_GROUP, word_t'(group_value), 1, tag);
      // The domain can come up while the endpoint takes this write, a cycle that the
      // specification leaves open, so the write may or may not abort
      abort_optional = 1;
      @(negedge net_clk);
      net_rst_n = 1'b1;
      wait_ack(tag, 0, "write in the first cycle after network reset");
    end
    wait_domain(1, "after network reset");
    for (int i = 0; i < 6; i++) stream.push_back($urandom());
    send_shift(2, 1, 4'd8, 1, 16'h0808, stream, 1);
    send_status(8'hB1);
    wait_quiet("after network reset");
    abort_optional = 0;
    wait_responses("after network reset");
  endtask

  // Wrapper operations alone and between shift packets
  task automatic phase_wrap();
    word_t body[$];
    ep_shape_t shape_value;
    $display("[%0d] wrapper operations", cycle);
    shape_value = '0;
    shape_value.chains = 5'd4;
    shape_value.divider = 8'd3;
    cfg(REG_EP_SHAPE, word_t'(shape_value), 1, "wrap shape");
    add_wrap_op(body, WOP_RESET);
    add_wrap_op(body, WOP_WIR, 4);
    add_wrap_op(body, WOP_UPDATE, 0, 1);
    add_wrap_op(body, WOP_WDR, WRAP_DR_LEN);
    add_wrap_op(body, WOP_CAPTURE);
    add_wrap_op(body, WOP_WDR, WRAP_DR_LEN);
    add_wrap_op(body, WOP_TRANSFER);
    add_wrap_op(body, WOP_CAPTURE, 0, 1);
    add_wrap_op(body, WOP_WIR, 4);
    send_wrap(body);
    body.delete();
    send_wrap(body);
    send_wrap(body, 0);
    add_wrap_op(body, WOP_WDR, 300);
    add_wrap_op(body, WOP_WIR, 64, 0, 1);
    send_wrap(body);
    body.delete();
    for (int k = 0; k < 10; k++) add_wrap_op(body, WOP_WDR, 32);
    send_wrap(body);
    body.delete();
    send_status(8'h61);
    for (int k = 0; k < 20; k++) send_wrap_random();
    wait_quiet("wrap");
    wait_responses("wrap");
  endtask

  // Take the domain down in the middle of a WRAP packet that has sent some of its chunks
  task automatic phase_wrap_domain_loss(bit by_reset);
    word_t body[$];
    ep_shape_t shape_value;
    int seen;
    int waited = 0;
    string what = by_reset ? "core reset in a WRAP" : "clock stop in a WRAP";
    $display("[%0d] %s", cycle, what);
    shape_value = '0;
    shape_value.chains = 5'd4;
    shape_value.divider = 8'd4;
    cfg(REG_EP_SHAPE, word_t'(shape_value), 1, {what, " shape"});
    add_wrap_op(body, WOP_WIR, 4);
    add_wrap_op(body, WOP_WDR, 600);
    send_wrap(body);
    body.delete();
    send_status(8'h62);
    seen = responses_seen;
    while (responses_seen == seen && waited < WAIT_CYCLES) begin
      @(posedge net_clk);
      waited++;
    end
    repeat (60) @(posedge net_clk);
    check(responses_seen == seen + 1, {what, ": one chunk out before the domain goes down"});

    move_domain(by_reset, 0);
    #1;
    if (by_reset) check(!wrstn && !wrck, {what, ": WRSTN low at once"});
    wait_domain(0, what);
    repeat (4) @(posedge net_clk);
    // A clock that stopped high in the middle of a WRCK pulse holds WRCK high through the closed
    // clock-gate latch, until it falls again
    if (!by_reset) begin
      check(!wrstn && (!wrck || core_clk), {what, ": WRSTN low once the clock is lost"});
    end
    wait_responses({what, " answers"});

    // A WRAP while down, and one in the first network cycle after the release
    add_wrap_op(body, WOP_WDR, 20);
    send_wrap(body);
    move_domain(by_reset, 1);
    if (by_reset) send_wrap(body);
    wait_domain(1, what);
    body.delete();
    add_wrap_op(body, WOP_WDR, WRAP_DR_LEN);
    add_wrap_op(body, WOP_CAPTURE, 0, 1);
    add_wrap_op(body, WOP_WIR, 4);
    send_wrap(body);
    send_status(8'h63);
    wait_quiet({what, " after return"});
    wait_responses({what, " after return"});
  endtask

  // SIGNs behind a full command queue, and with exactly one entry free
  task automatic phase_sign_queue();
    word_t stream[$];
    int pushed_before = signs_pushed;
    $display("[%0d] SIGN behind a full command queue", cycle);
    set_group_mode(1'b1, 4'd4, 16, MODE_SIGN, 64, 40, "sign queue");
    cfg(REG_CLEAR, 32'd0, 1, "sign queue: clear");
    start_stall_count();
    for (int i = 0; i < 40; i++) stream.push_back($urandom());
    one_free_waits = 0;
    send_shift(1, 0, 4'd4, 1, 16'h4401, stream, 1);
    for (int i = 0; i < 3; i++) send_sign(16'h0010, 1'b0, 1'b0, 16'h4410 + 16'(i), $urandom());
    send_status(8'h44);
    wait_quiet("sign queue");
    $display("[%0d] %0d SIGNs pushed, %0d cycles waited with one entry free", cycle,
             signs_pushed - pushed_before, one_free_waits);
    check(signs_pushed - pushed_before == 3, "sign queue: three SIGNs pushed");
    check(one_free_waits > 0, "sign queue: a SIGN waited with exactly one entry free");

    // Let the slow pattern drain before the next phase
    while (dut.core_cmd_fill != 0) @(posedge net_clk);
    repeat (200) @(posedge net_clk);
    wait_responses("sign queue");
    stop_stall_count();
  endtask

  // Owned SIGNs to a down domain, the missed check count and CLEAR while down and up
  task automatic phase_sign_down();
    $display("[%0d] SIGNs to a down domain", cycle);
    set_group_mode(1'b1, 4'd6, 4, MODE_SIGN, 1, 8, "sign down");
    wait_quiet("sign down setup");
    @(negedge core_clk);
    core_rst_n = 1'b0;
    wait_domain(0, "sign down");
    send_sign(16'h0040, 1'b0, 1'b1, 16'hD001, $urandom());
    send_sign(16'h0040, 1'b1, 1'b0, 16'hD002, $urandom());
    send_sign(16'h0040, 1'b1, 1'b1, 16'hD003, $urandom());
    send_sign(16'h0040, 1'b0, 1'b0, 16'hD004, $urandom());
    send_sign(16'hFFBF, 1'b1, 1'b1, 16'hD005, $urandom());
    send_status(8'hD0);
    wait_quiet("sign down");
    wait_responses("sign down");
    check(model.missed_checks == 2, $sformatf(
          "sign down: model counts %0d missed checks", model.missed_checks));

    // A CLEAR that reaches a down domain keeps the count
    cfg(REG_CLEAR, 32'd0, 1, "sign down: clear while down");
    send_status(8'hD1);
    wait_quiet("sign down: clear while down");
    wait_responses("sign down: clear while down");

    @(negedge net_clk);
    core_rst_n = 1'b1;
    wait_domain(1, "sign down");
    send_status(8'hD2);
    wait_quiet("sign down: status after return");
    wait_responses("sign down: status after return");

    cfg(REG_CLEAR, 32'd0, 1, "sign down: clear while up");
    check(model.missed_checks == 0, "sign down: model clears the count while up");
    send_status(8'hD3);
    wait_quiet("sign down: clear while up");
    wait_responses("sign down: clear while up");
  endtask

  // Owned SIGNs queued behind slow shift data when the domain goes down
  task automatic phase_sign_retire(bit by_reset);
    word_t stream[$];
    int seen;
    string what = by_reset ? "core reset with SIGNs queued" : "clock stop with SIGNs queued";
    $display("[%0d] %s", cycle, what);
    set_group_mode(1'b1, 4'd2, 16, MODE_SIGN, 255, 10, what);
    wait_quiet({what, " setup"});
    wait_responses({what, " setup"});
    for (int i = 0; i < 10; i++) stream.push_back($urandom());
    send_shift(1, 0, 4'd2, 1, 16'hE0E0, stream, 1);
    send_sign(16'h0004, 1'b1, 1'b1, 16'hE001, $urandom());
    send_sign(16'h0004, 1'b1, 1'b0, 16'hE002, $urandom());
    send_status(8'hE0);
    send_sign(16'h0004, 1'b0, 1'b1, 16'hE003, $urandom());
    seen = responses_seen;
    wait_quiet({what, " queued"});
    check(responses_seen == seen && answers_owed() == 3, {what, ": nothing answered yet"});

    move_domain(by_reset, 0);
    wait_domain(0, what);
    wait_responses({what, ": retired"});
    check(model.missed_checks == 2, $sformatf(
          "%s: model counts %0d missed checks", what, model.missed_checks));
    move_domain(by_reset, 1);
    wait_domain(1, what);
    send_status(8'hE1);
    wait_quiet({what, " return"});
    wait_responses({what, " return"});
    cfg(REG_CLEAR, 32'd0, 1, {what, " clear"});
  endtask

  // A STATUS with a CLEAR right behind it reports the missed checks counted before the CLEAR. With
  // lose_domain set, slow shift data holds the STATUS until the domain is lost, so it is answered
  // locally.
  task automatic phase_status_clear(bit lose_domain);
    word_t stream[$];
    logic [7:0] tag;
    int seen;
    int waited;
    string what = lose_domain ? "status and clear, domain lost" : "status and clear";
    $display("[%0d] %s", cycle, what);
    set_group_mode(1'b1, 4'd2, 16, MODE_SIGN, 255, 10, what);
    wait_quiet({what, " setup"});
    wait_responses({what, " setup"});

    // Miss one check at a stopped clock
    core_run = 0;
    wait_domain(0, {what, ": missed check"});
    send_sign(16'h0004, 1'b1, 1'b0, 16'hC001, $urandom());
    wait_quiet({what, ": missed check"});
    core_run = 1;
    wait_domain(1, {what, ": missed check"});
    check(model.missed_checks == 1, $sformatf(
          "%s: model counts %0d missed checks", what, model.missed_checks));

    // Send the STATUS and the CLEAR back to back
    clears_behind_query = 0;
    status_missed_seen  = -1;
    if (lose_domain) begin
      for (int i = 0; i < 10; i++) stream.push_back($urandom());
      send_shift(1, 0, 4'd2, 1, 16'hC0C0, stream, 1);
    end
    send_status(8'hC0);
    send_cfg(REG_CLEAR, 32'd0, 1, tag);

    // Lose the domain with the STATUS still owed. The CLEAR has reached the network side but not
    // the core, so its write is reported missed.
    if (lose_domain) begin
      seen = responses_seen;
      wait_quiet({what, " queued"});
      check(responses_seen == seen && answers_owed() == 1, {what, ": STATUS still owed"});
      core_run = 0;
      waited   = 0;
      while (dut.ep_up && waited < WAIT_CYCLES) begin
        @(posedge net_clk);
        waited++;
      end
      check(!dut.ep_up, {what, ": domain down"});
      model.missed = 1;
      model.set_up(0);
      wait_ack(tag, 1, {what, ": CLEAR"});
    end else begin
      wait_ack(tag, model.ack_missed, {what, ": CLEAR"});
    end
    wait_quiet({what, " first STATUS"});
    wait_responses({what, " first STATUS"});
    check(clears_behind_query > 0, {what, ": CLEAR reached the endpoint with the STATUS owed"});
    check(status_missed_seen == 1, $sformatf(
          "%s: first STATUS reports %0d missed checks", what, status_missed_seen));

    // Check that the count is gone for the next STATUS
    status_missed_seen = -1;
    send_status(8'hC1);
    wait_quiet({what, " second STATUS"});
    wait_responses({what, " second STATUS"});
    check(status_missed_seen == 0, $sformatf(
          "%s: second STATUS reports %0d missed checks", what, status_missed_seen));

    if (lose_domain) begin
      core_run = 1;
      wait_domain(1, {what, ": return"});
    end
  endtask

  // Signature intervals run through the core side, with the verdicts and MISR values of the model
  task automatic sign_pattern(logic [3:0] group_id, int words, logic [15:0] pattern_id);
    word_t stream[$];
    for (int i = 0; i < words; i++) stream.push_back($urandom());
    send_shift($urandom_range(1, 4), 0, group_id, 1, pattern_id, stream, 1);
    send_launch(16'(1) << group_id, 2'd1);
  endtask

  task automatic expect_sign_code(logic [7:0] code, string what);
    ep_expected_rsp last;
    last = model.responses[$];
    check(last.is_sign && last.care[1][15:8] == 8'hFF && last.words[1][15:8] == code, $sformatf(
          "%s: model expects code %0d", what, code));
  endtask

  task automatic phase_sign_intervals();
    logic [15:0] own_mask = 16'h0800;
    word_t stream[$];
    $display("[%0d] signature intervals", cycle);
    set_group_mode(1'b1, 4'd11, 3, MODE_SIGN, 1, 4, "intervals");
    cfg(REG_CLEAR, 32'd0, 1, "intervals: clear");
    start_stall_count();
    send_sign(own_mask, 1'b0, 1'b1, 16'h5101, $urandom());
    expect_sign_code(SIGN_VOID, "intervals: first SIGN after the shape write");
    sign_pattern(4'd11, 1, 16'h5001);
    send_sign(own_mask, 1'b0, 1'b1, 16'h5102, $urandom());
    expect_sign_code(SIGN_VOID, "intervals: SIGN after an unchecked load");
    sign_pattern(4'd11, 1, 16'h5002);
    send_sign(own_mask, 1'b1, 1'b1, 16'h5103, model.misr);
    expect_sign_code(SIGN_PASS, "intervals: compacted load");
    sign_pattern(4'd11, 1, 16'h5003);
    sign_pattern(4'd11, 1, 16'h5004);
    send_sign(own_mask, 1'b1, 1'b1, 16'h5104, model.misr ^ 32'h0000_0100);
    expect_sign_code(SIGN_FAIL, "intervals: wrong expected signature");
    send_sign(own_mask, 1'b0, 1'b1, 16'h5105, $urandom());
    expect_sign_code(SIGN_UNCHECKED, "intervals: SIGN without CHECK");
    wait_quiet("intervals");
    wait_responses("intervals");

    // A failing SHIFT packet of another group voids the interval, and so does an abort
    sign_pattern(4'd11, 1, 16'h5006);
    for (int i = 0; i < 3; i++) stream.push_back($urandom());
    send_shift(1, 0, 4'd12, 1, 16'h5C00, stream, 0);
    send_sign(own_mask, 1'b1, 1'b1, 16'h5106, model.misr);
    expect_sign_code(SIGN_VOID, "intervals: CRC error in another group's packet");
    sign_pattern(4'd11, 1, 16'h5007);
    sign_pattern(4'd11, 1, 16'h5008);
    send_sign(own_mask, 1'b1, 1'b0, 16'h5107, model.misr);
    sign_pattern(4'd11, 1, 16'h5009);
    send_abort();
    send_sign(own_mask, 1'b1, 1'b1, 16'h5108, model.misr);
    expect_sign_code(SIGN_VOID, "intervals: abort inside the interval");
    send_status(8'h50);
    wait_quiet("intervals: aborts");
    wait_responses("intervals: aborts");

    // Signature unmasked mode over two words per pattern, and a SIGN in the middle of a pattern
    set_group_mode(1'b1, 4'd11, 13, MODE_SIGN_UNMASKED, 1, 5, "intervals unmasked");
    sign_pattern(4'd11, 3, 16'h5010);
    send_sign(own_mask, 1'b0, 1'b0, 16'h5110, $urandom());
    sign_pattern(4'd11, 3, 16'h5011);
    send_sign(own_mask, 1'b1, 1'b1, 16'h5111, model.misr);
    expect_sign_code(SIGN_PASS, "intervals: unmasked mode");
    stream.delete();
    stream.push_back($urandom());
    send_shift(1, 0, 4'd11, 1, 16'h5012, stream, 1);
    send_sign(own_mask, 1'b1, 1'b1, 16'h5112, model.misr);
    expect_sign_code(SIGN_PASS, "intervals: SIGN between the packets of a pattern");
    stream.delete();
    for (int i = 0; i < 2; i++) stream.push_back($urandom());
    send_shift(1, 0, 4'd11, 0, 16'h5012, stream, 1);
    send_launch(own_mask, 2'd1);
    send_sign(own_mask, 1'b1, 1'b1, 16'h5113, model.misr);
    expect_sign_code(SIGN_PASS, "intervals: rest of the pattern");
    send_status(8'h51);
    wait_quiet("intervals: unmasked");
    wait_responses("intervals: unmasked");
    stop_stall_count();
  endtask

  // A pattern start while the group's last pattern is still open, inside an interval
  task automatic phase_sign_open_start();
    logic [15:0] own_mask = 16'h0200;
    word_t stream[$];
    $display("[%0d] pattern start with the last pattern open", cycle);
    set_group_mode(1'b1, 4'd9, 5, MODE_SIGN, 2, 6, "open start");
    cfg(REG_CLEAR, 32'd0, 1, "open start: clear");
    start_stall_count();
    sign_pattern(4'd9, 2, 16'h5201);
    send_sign(own_mask, 1'b0, 1'b0, 16'h5301, $urandom());

    // Load a compacted pattern and check it before its launch
    for (int i = 0; i < 2; i++) stream.push_back($urandom());
    send_shift(1, 0, 4'd9, 1, 16'h5202, stream, 1);
    send_sign(own_mask, 1'b1, 1'b1, 16'h5302, model.misr);
    expect_sign_code(SIGN_PASS, "open start: loaded pattern before its launch");

    // Start the next pattern with no launch between
    send_shift(1, 0, 4'd9, 1, 16'h5203, stream, 1);
    send_sign(own_mask, 1'b1, 1'b1, 16'h5303, model.misr);
    expect_sign_code(SIGN_VOID, "open start: pattern start with the last pattern open");

    // Launch it and compact the load behind it
    send_launch(own_mask, 2'd1);
    sign_pattern(4'd9, 2, 16'h5204);
    send_sign(own_mask, 1'b1, 1'b1, 16'h5304, model.misr);
    expect_sign_code(SIGN_PASS, "open start: load after the launch of the later pattern");
    send_status(8'h52);
    wait_quiet("open start");
    wait_responses("open start");
    stop_stall_count();
  endtask

  // Owned SIGNs of every flag combination held behind a full command queue
  task automatic phase_sign_owned_queue();
    logic [15:0] own_mask = 16'h0010;
    word_t stream[$];
    int answers_before;
    int pushed_before;
    int missed_before;
    $display("[%0d] owned SIGNs behind a full command queue", cycle);
    set_group_mode(1'b1, 4'd4, 16, MODE_SIGN, 64, 40, "owned sign queue");
    cfg(REG_CLEAR, 32'd0, 1, "owned sign queue: clear");
    start_stall_count();
    wait_quiet("owned sign queue setup");
    wait_responses("owned sign queue setup");
    answers_before = sign_answers;
    pushed_before = signs_pushed;
    missed_before = model.missed_checks;
    signs_held_twice = 0;
    sign_waited_full = 0;
    sign_waited_one_free = 0;

    // Load and launch a slow pattern, so the next load starts with chain-valid set
    for (int i = 0; i < 40; i++) stream.push_back($urandom());
    send_shift(1, 0, 4'd4, 1, 16'h4501, stream, 1);
    send_launch(own_mask, 2'd1);
    send_sign(own_mask, 1'b1, 1'b1, 16'h4601, $urandom());
    expect_sign_code(SIGN_VOID, "owned sign queue: interval opened by the shape write");

    // Compact the next slow load, with every flag combination queued behind it. A STATUS behind
    // the packet fills the queue before the first SIGN.
    stream.delete();
    for (int i = 0; i < 40; i++) stream.push_back($urandom());
    send_shift(1, 0, 4'd4, 1, 16'h4502, stream, 1);
    send_status(8'h45);
    send_sign(own_mask, 1'b1, 1'b1, 16'h4602, model.misr);
    expect_sign_code(SIGN_PASS, "owned sign queue: compacted load");
    send_sign(own_mask, 1'b1, 1'b0, 16'h4603, 32'h0000_0001);
    send_sign(own_mask, 1'b0, 1'b1, 16'h4604, $urandom());
    expect_sign_code(SIGN_UNCHECKED, "owned sign queue: SIGN without CHECK");
    wait_quiet("owned sign queue");
    wait_responses("owned sign queue");
    $display("[%0d] %0d SIGNs pushed, %0d held by a full queue and then with one entry free", cycle,
             signs_pushed - pushed_before, signs_held_twice);
    check(signs_pushed - pushed_before == 4, "owned sign queue: four SIGNs pushed");
    check(signs_held_twice == 4, $sformatf(
          "owned sign queue: %0d of 4 SIGNs held full and with one entry free", signs_held_twice));
    check(sign_answers - answers_before == 3, $sformatf(
          "owned sign queue: %0d SIGN_RSP answers, expected 3", sign_answers - answers_before));
    check(model.missed_checks == missed_before, $sformatf(
          "owned sign queue: model counts %0d new missed checks",
          model.missed_checks - missed_before));

    // Read the failed check and the missed count back
    status_missed_seen = -1;
    send_status(8'h46);
    wait_quiet("owned sign queue: status");
    wait_responses("owned sign queue: status");
    check(status_missed_seen == model.missed_checks, $sformatf(
          "owned sign queue: STATUS reports %0d missed checks, model %0d", status_missed_seen,
          model.missed_checks));
    stop_stall_count();
  endtask

  // A SIGN between the two packets of a pattern that is queued before its first pulse. The data
  // behind the SIGN has arrived, and the slots that the SIGN holds it back are stalls.
  task automatic phase_sign_stall();
    logic [15:0] own_mask = 16'h2000;
    int dividers[5] = '{1, 2, 4, 6, 8};
    word_t stream[$];
    string what;
    $display("[%0d] SIGN in the middle of a queued pattern", cycle);
    foreach (dividers[d]) begin
      what = $sformatf("sign stall at divider %0d", dividers[d]);
      set_group_mode(1'b1, 4'd13, 16, MODE_SIGN, dividers[d], 20, what);
      cfg(REG_CLEAR, 32'd0, 1, {what, ": clear"});
      start_stall_count();
      sign_pattern(4'd13, 20, 16'h5400 + 16'(d));
      send_sign(own_mask, 1'b0, 1'b0, 16'h5500 + 16'(d), $urandom());

      // Send the pattern in two packets of ten cycles with a SIGN between them
      stream.delete();
      for (int i = 0; i < 10; i++) stream.push_back($urandom());
      send_shift(1, 0, 4'd13, 1, 16'h5410 + 16'(d), stream, 1);
      send_sign(own_mask, 1'b1, 1'b1, 16'h5510 + 16'(d), model.misr);
      expect_sign_code(SIGN_PASS, {what, ": first half of the pattern"});
      stream.delete();
      for (int i = 0; i < 10; i++) stream.push_back($urandom());
      send_shift(1, 0, 4'd13, 0, 16'h5410 + 16'(d), stream, 1);
      send_launch(own_mask, 2'd1);
      send_sign(own_mask, 1'b1, 1'b1, 16'h5520 + 16'(d), model.misr);
      expect_sign_code(SIGN_PASS, {what, ": second half of the pattern"});
      send_status(8'h54);
      wait_quiet(what);
      wait_responses(what);
    end

    // An UNLOAD between the two packets aborts the pattern, which then voids two checks. The pins
    // cannot tell its pulses from those of the pattern, so the count is left as it stands and the
    // status answers must report no further stall.
    what = "unload inside an open pattern";
    track_stalls = 0;
    stream.delete();
    for (int i = 0; i < 10; i++) stream.push_back($urandom());
    send_shift(1, 0, 4'd13, 1, 16'h5430, stream, 1);
    send_unload(5);
    check(model.counts_known && model.aborts == 1 && !model.open, {what, ": model aborts"});
    send_status(8'h55);
    stream.delete();
    for (int i = 0; i < 10; i++) stream.push_back($urandom());
    send_shift(1, 0, 4'd13, 0, 16'h5430, stream, 1);
    send_launch(own_mask, 2'd1);
    send_sign(own_mask, 1'b1, 1'b1, 16'h5530, model.misr);
    expect_sign_code(SIGN_VOID, {what, ": check of the aborted pattern"});
    sign_pattern(4'd13, 20, 16'h5431);
    send_sign(own_mask, 1'b1, 1'b1, 16'h5531, model.misr);
    expect_sign_code(SIGN_VOID, {what, ": check of the load after the skipped LAUNCH"});
    sign_pattern(4'd13, 20, 16'h5432);
    send_sign(own_mask, 1'b1, 1'b1, 16'h5532, model.misr);
    expect_sign_code(SIGN_PASS, {what, ": next check"});
    send_status(8'h56);
    wait_quiet(what);
    wait_responses(what);
    stop_stall_count();
  endtask

  // Send one pattern of the own group in the given number of packets and launch it
  task automatic split_pattern(logic [3:0] group_id, int words, int packets,
                               logic [15:0] pattern_id, int pause = 0);
    word_t stream[$];
    for (int i = 0; i < words; i++) stream.push_back($urandom());
    for (int pk = 0; pk < packets; pk++) begin
      word_t part[$];
      int take = (pk == packets - 1) ? stream.size() : words / packets + $urandom_range(0, 2);
      for (int i = 0; i < take && stream.size() != 0; i++) part.push_back(stream.pop_front());
      if ((pk != 0) && (pause != 0)) begin
        while (lane.size() != 0 || fwd_valid) @(posedge net_clk);
        repeat (pause) @(posedge net_clk);
      end
      send_shift(1, 0, group_id, pk == 0, pattern_id, part, 1);
    end
    send_launch(16'(1) << group_id, 2'd1);
  endtask

  // Patterns in several packets with a core clock at a third of the network clock. Their data
  // arrives ahead of the pulses, so the END of a packet must leave no empty slot on the pins. Then
  // a second packet that comes 600 network cycles after the first stalls, and the count must
  // equal the empty slots between the pulses.
  task automatic phase_end_no_gap();
    int chain_counts[3] = '{16, 8, 4};
    int lengths[3] = '{60, 90, 160};
    int dividers[3] = '{1, 2, 3};
    string what;
    $display("[%0d] END of a packet in the middle of a queued pattern", cycle);
    core_half  = 15.0;
    bubble_pct = 0;
    foreach (chain_counts[c]) begin
      foreach (dividers[d]) begin
        int words;
        what = $sformatf("END without a gap, %0d chains at divider %0d", chain_counts[c],
                         dividers[d]);
        set_group_mode(1'b1, 4'd10, chain_counts[c], MODE_COMPARE, dividers[d], lengths[c], what);
        cfg(REG_CLEAR, 32'd0, 1, {what, ": clear"});
        start_stall_count();
        words = (lengths[c] * 3 * chain_counts[c] + 31) / 32;
        split_pattern(4'd10, words, 3, 16'h6000 + 16'(4 * c + d));
        split_pattern(4'd10, words, 5, 16'h6100 + 16'(4 * c + d));
        send_status(8'h60);
        wait_quiet(what);
        wait_responses(what);
        check(port_stalls == 0, $sformatf("%s: %0d empty slots, widest gap %0d core cycles", what,
                                          port_stalls, widest_gap));
        stop_stall_count();
      end
    end

    // Two packets 600 network cycles apart, as a tester that sends each pattern in two parts
    foreach (dividers[d]) begin
      if (dividers[d] == 3) continue;
      what = $sformatf("late second packet at divider %0d", dividers[d]);
      set_group_mode(1'b1, 4'd10, 16, MODE_COMPARE, dividers[d], 150, what);
      cfg(REG_CLEAR, 32'd0, 1, {what, ": clear"});
      start_stall_count();
      for (int p = 0; p < 2; p++) split_pattern(4'd10, 225, 2, 16'h6200 + 16'(2 * d + p), 600);
      send_status(8'h62);
      wait_quiet(what);
      wait_responses(what);
      $display("[%0d] %s: %0d stalls counted on the pins", cycle, what, port_stalls);
      check(port_stalls > 0, {what, ": the pause left slots empty"});
      stop_stall_count();
    end
    core_half  = 6.85;
    bubble_pct = 30;
  endtask

  // A good END in the middle of a load, whose commit the next entry carries, and a domain loss
  // right after a second one. A held END is dropped with the queue, so the first entry after the
  // return carries no commit.
  task automatic phase_commit_domain_loss(bit by_reset);
    word_t stream[$];
    string what = by_reset ? "pending commit at a core reset" : "pending commit at a clock stop";
    $display("[%0d] %s", cycle, what);
    set_group_mode(1'b1, 4'd3, 16, MODE_COMPARE, 1, 40, what);
    for (int i = 0; i < 6; i++) stream.push_back($urandom());
    send_shift(2, 1, 4'd3, 1, 16'h6300, stream, 1);
    check(model.commit_pending, {what, ": model holds the commit for the next entry"});
    send_status(8'h63);
    check(!model.commit_pending && model.commands[$].commit, {what, ": STATUS carries the commit"});
    wait_quiet({what, ": status"});
    wait_responses({what, ": status"});

    stream.delete();
    for (int i = 0; i < 6; i++) stream.push_back($urandom());
    send_shift(1, 0, 4'd3, 0, 16'h6300, stream, 1);
    wait_quiet({what, ": second packet"});
    move_domain(by_reset, 0);
    wait_domain(0, what);
    move_domain(by_reset, 1);
    wait_domain(1, what);
    check(!model.commit_pending, {what, ": model drops the commit with the domain"});
    send_status(8'h64);
    send_launch(16'h0008, 2'd1);
    wait_quiet({what, ": return"});
    wait_responses({what, ": return"});
  endtask

  // Wait until every queued entry has executed and no pulse or capture is under way
  task automatic wait_idle(string what);
    int waited = 0;
    while ((queue_entries != 0 || cc_req || cc_ack || $realtime - last_activity < 1000.0) &&
           waited < WAIT_CYCLES) begin
      @(posedge net_clk);
      waited++;
    end
    check(waited < WAIT_CYCLES, {what, ": endpoint idle"});
  endtask

  task automatic wait_pulses(int count, string what);
    int waited = 0;
    while (scan_pulses < count && waited < WAIT_CYCLES) begin
      @(posedge net_clk);
      waited++;
    end
    check(scan_pulses == count, $sformatf("%s: %0d of %0d scan pulses", what, scan_pulses, count));
  endtask

  // Wait until the endpoint has taken every word of the lane
  task automatic wait_lane(string what);
    int waited = 0;
    while ((lane.size() != 0 || fwd_valid) && waited < WAIT_CYCLES) begin
      @(posedge net_clk);
      waited++;
    end
    check(waited < WAIT_CYCLES, {what, ": lane drained"});
  endtask

  // Wait past the bound of a held END: 16 core cycles and 16 network cycles after the later of its
  // arrival and the last scan pulse
  task automatic wait_end_bound(int message, string what);
    realtime reference;
    int waited = 0;
    while (ends_at_port < message && waited < WAIT_CYCLES) begin
      @(posedge net_clk);
      waited++;
    end
    check(ends_at_port >= message, {what, ": END arrived"});
    reference = end_times.exists(message) ? end_times[message] : 0;
    if (last_pulse_time > reference) reference = last_pulse_time;
    while ($realtime <= reference + end_bound()) @(posedge net_clk);
    @(posedge net_clk);
  endtask

  // A compare load of 16 chains with scan-out at 1, so every masked expected 0 fails. The first
  // cycles have no mask bit set, so that the first failure moves into the load.
  task automatic compare_load(int cycles, output word_t words[$], output int fails,
                              output int first_cycle, output int first_channel);
    bit bits[$];
    int quiet = $urandom_range(1, 5);
    fails = 0;
    first_cycle = -1;
    first_channel = 0;
    words.delete();
    for (int c = 0; c < cycles; c++) begin
      logic [15:0] stim = 16'($urandom());
      logic [15:0] expect_bits = 16'($urandom());
      logic [15:0] mask = (c < quiet) ? 16'h0 : 16'($urandom());
      for (int k = 0; k < 16; k++) bits.push_back(stim[k]);
      for (int k = 0; k < 16; k++) bits.push_back(expect_bits[k]);
      for (int k = 0; k < 16; k++) bits.push_back(mask[k]);
      for (int k = 0; k < 16; k++) begin
        if (mask[k] && !expect_bits[k]) begin
          if (first_cycle < 0) begin
            first_cycle = c;
            first_channel = k;
          end
          fails++;
        end
      end
    end
    for (int i = 0; i < bits.size(); i += 32) begin
      word_t word = '0;
      for (int b = 0; b < 32 && i + b < bits.size(); b++) word[b] = bits[i+b];
      words.push_back(word);
    end
  endtask

  // Expect the committed compare results and the counts in the answer to the STATUS just sent
  function automatic void expect_results(bit fail, int fails, int first_cycle, int first_pattern,
                                         int first_channel, bit open, int aborts, int unchecked);
    ep_expected_rsp rsp = model.responses[$];
    sts_word0_t word0;
    sts_word1_t word1;
    sts_word2_t word2;
    sts_word3_t word3;
    word0 = sts_word0_t'(rsp.words[2]);
    word2 = sts_word2_t'(rsp.words[4]);
    word2.first_chan = '0;
    word0.fail = fail;
    word0.fail_count = 16'(fails);
    word0.open = open;
    rsp.words[2] = word_t'(word0);
    rsp.care[2] |= 32'hFFFF_0011;
    word1 = '0;
    if (fail) begin
      word1.first_cycle = 16'(first_cycle);
      word1.first_pattern = 16'(first_pattern);
      word2.first_chan = 4'(first_channel);
    end
    rsp.words[3] = word_t'(word1);
    rsp.care[3] = '1;
    rsp.words[4] = word_t'(word2);
    rsp.care[4] |= 32'h0000_000F;
    word3 = '0;
    word3.aborts = 16'(aborts);
    word3.unchecked = 16'(unchecked);
    rsp.words[5] = word_t'(word3);
    rsp.care[5] = '1;
  endfunction

  // Load and launch a pattern so that the next load starts with chain-valid set, then clear
  task automatic checked_start(logic [3:0] group_id, int length, logic [15:0] pattern_id,
                               string what);
    word_t stream[$];
    set_group_mode(1'b1, group_id, 16, MODE_COMPARE, 1, length, what);
    for (int i = 0; i < length * 3 / 2; i++) stream.push_back($urandom());
    send_shift(1, 0, group_id, 1, pattern_id, stream, 1);
    send_launch(16'(1) << group_id, 2'd1);
    cfg(REG_CLEAR, 32'd0, 1, {what, ": clear"});
    wait_quiet(what);
    wait_idle(what);
  endtask

  // A load that ends inside its packet. Its END must follow the last shift entry, no slot of the
  // pattern may be empty, and the next pattern's first pulse must come as long after its last
  // entry as the first pattern's did.
  task automatic phase_end_closes_load();
    int dividers[2] = '{1, 2};
    $display("[%0d] END of a packet in which the load ends", cycle);
    core_half  = 15.0;
    bubble_pct = 0;
    foreach (dividers[d]) begin
      realtime latency[2];
      string what = $sformatf("END closing the load at divider %0d", dividers[d]);
      set_group_mode(1'b1, 4'd12, 16, MODE_COMPARE, dividers[d], 20, what);
      cfg(REG_CLEAR, 32'd0, 1, {what, ": clear"});
      wait_quiet(what);
      wait_idle(what);
      start_stall_count();
      for (int p = 0; p < 2; p++) begin
        word_t stream[$];
        int last_shift = -1;
        for (int i = 0; i < 30; i++) stream.push_back($urandom());
        start_push_log();
        send_shift(1, 0, 4'd12, 1, 16'h7100 + 16'(2 * d + p), stream, 1, 6);
        wait_quiet({what, ": pattern"});
        wait_idle({what, ": pattern"});
        log_pushes = 0;

        // Find the last shift entry and the entry behind it
        foreach (push_log[i]) if (push_log[i].cmd == CMD_SHIFT) last_shift = i;
        check(last_shift >= 0 && last_shift + 1 < push_log.size() && end_entry(push_log[last_shift+1]),
              $sformatf("%s: pattern %0d has its END right behind its last shift entry", what, p));
        check(pulse_times.size() == 20, $sformatf("%s: pattern %0d gave %0d pulses", what, p,
                                                  pulse_times.size()));
        if (last_shift >= 0 && pulse_times.size() != 0) begin
          latency[p] = pulse_times[0] - push_times[last_shift];
          $display("[%0d] %s: first pulse of pattern %0d %0.1f ns after its last entry", cycle, what,
                   p, latency[p]);
          check(latency[p] > 0, $sformatf("%s: pattern %0d pulsed before its last entry", what, p));
        end
        send_launch(16'h1000, 2'd1);
        wait_quiet({what, ": launch"});
        wait_idle({what, ": launch"});
      end
      check(latency[1] - latency[0] <= core_period() + 10.0 &&
            latency[0] - latency[1] <= core_period() + 10.0, $sformatf(
            "%s: first pulse %0.1f ns after the last entry behind an END, %0.1f ns before", what,
            latency[1], latency[0]));
      send_status(8'h71);
      wait_quiet(what);
      wait_responses(what);
      check(port_stalls == 0, $sformatf("%s: %0d empty slots", what, port_stalls));
      stop_stall_count();
    end
    core_half  = 6.85;
    bubble_pct = 30;
  endtask

  // One pattern in two packets with the given gap. A gap of -1 sends the second packet right
  // behind the first, -2 waits for the lone END of the first and 100 cycles more, and any other
  // gap counts network cycles from the moment the endpoint has taken the first packet.
  task automatic split_load(int words, int first_words, int gap, logic [15:0] pattern_id,
                            string what, output int lone_delay, output int lone_lead);
    word_t stream[$];
    word_t part[$];
    int lone_before;
    longint unsigned drained;
    lone_delay = -1;
    lone_lead  = -1;
    cfg(REG_CLEAR, 32'd0, 1, {what, ": clear"});
    wait_quiet(what);
    wait_idle(what);
    start_stall_count();
    start_push_log();
    for (int i = 0; i < words; i++) stream.push_back($urandom());
    for (int i = 0; i < first_words; i++) part.push_back(stream.pop_front());
    lone_before = lone_ends;
    send_shift(1, 0, 4'd14, 1, pattern_id, part, 1);
    if (gap != -1) begin
      wait_lane(what);
      drained = cycle;
      if (gap == -2) begin
        while (lone_ends == lone_before && cycle - drained < WAIT_CYCLES) @(posedge net_clk);
        check(lone_ends > lone_before, {what, ": lone END queued in the gap"});
        lone_delay = int'(cycle - drained);
        repeat (100) @(posedge net_clk);
      end else begin
        repeat (gap) @(posedge net_clk);
      end
    end
    send_shift(1, 0, 4'd14, 0, pattern_id, stream, 1);
    send_launch(16'h4000, 2'd1);
    send_status(8'h72);
    wait_quiet(what);
    wait_responses(what);
    log_pushes = 0;

    // Measure how soon the second packet's first entry followed a lone END
    for (int i = 0; i + 1 < push_log.size(); i++) begin
      if (end_entry(push_log[i]) && push_log[i+1].cmd != CMD_LAUNCH) begin
        lone_lead = int'((push_times[i+1] - push_times[i]) / 10.0);
      end
    end
    $display("[%0d] %s: %0d stalls, %s", cycle, what, port_stalls, (lone_ends > lone_before) ?
             $sformatf("lone END %0d network cycles ahead of the next entry", lone_lead) :
             "commit carried by the next entry");
    stop_stall_count();
  endtask

  // A load split over two packets at divider 1, with the second packet right behind the first,
  // after the lone END of the first, and at gaps around the lone END's time
  task automatic phase_end_split_load();
    int chain_counts[2] = '{16, 4};
    int lengths[2] = '{60, 160};
    $display("[%0d] load split over two packets around the lone END", cycle);
    core_half  = 15.0;
    bubble_pct = 0;
    foreach (chain_counts[c]) begin
      int words = lengths[c] * 3 * chain_counts[c] / 32;
      int lone_delay;
      int lone_lead;
      int ignored;
      int lone_first = 0;
      int carried = 0;
      int closest = -1;
      string what = $sformatf("split load of %0d chains", chain_counts[c]);
      set_group_mode(1'b1, 4'd14, chain_counts[c], MODE_COMPARE, 1, lengths[c], what);

      split_load(words, words / 2, -1, 16'h7200, {what, ", right behind"}, ignored,
                 lone_lead);
      check(port_stalls == 0, $sformatf("%s, right behind: %0d empty slots", what, port_stalls));
      split_load(words, words / 2, -2, 16'h7201, {what, ", after the lone END"},
                 lone_delay, lone_lead);
      check(port_stalls > 0, {what, ", after the lone END: the gap left slots empty"});

      for (int k = -24; k <= 8; k += 2) begin
        int lone_before = lone_ends;
        split_load(words, words / 2, lone_delay + k, 16'h7202 + 16'(k + 24),
                   $sformatf("%s, gap %0d", what, lone_delay + k), ignored, lone_lead);
        if (lone_ends > lone_before) begin
          lone_first++;
          if (closest < 0 || lone_lead < closest) closest = lone_lead;
        end else begin
          carried++;
        end
      end
      $display("[%0d] %s: lone END %0d cycles after the first packet, %0d gaps with it and %0d without, closest entry %0d cycles behind it",
               cycle, what, lone_delay, lone_first, carried, closest);
      check(lone_first > 0 && carried > 0, $sformatf(
            "%s: the gaps straddle the lone END (%0d with it, %0d without)", what, lone_first,
            carried));
    end
    core_half  = 6.85;
    bubble_pct = 30;
  endtask

  // Take away the network, the domain or the core clock once a committing END with nothing behind
  // it has passed the bound of interface specification (Compare)
  task automatic end_event(int kind, string what);
    case (kind)
      // Reset the network alone
      0: begin
        @(negedge net_clk);
        net_rst_n = 1'b0;
        cut_lane();
        repeat (4) @(posedge net_clk);
        @(negedge net_clk);
        net_rst_n = 1'b1;
        wait_domain(1, what);
      end
      // Lose the domain and query it while down
      1: begin
        core_run = 0;
        wait_domain(0, what);
        send_status(8'h73);
        wait_quiet({what, ": status while down"});
        wait_responses({what, ": status while down"});
        repeat (300) @(posedge net_clk);
        core_run = 1;
        wait_domain(1, what);
      end
      // Restart the clock as soon as the domain is lost
      2: begin
        core_run = 0;
        wait_domain(0, what);
        core_run = 1;
        wait_domain(1, what);
      end
      // Stop the clock for half of EP_TIMEOUT
      default: begin
        core_run = 0;
        repeat (128) @(posedge net_clk);
        check(dut.ep_up, {what, ": domain stays up"});
        core_run = 1;
        repeat (20) @(posedge core_clk);
      end
    endcase
  endtask

  // Committed results of a closed and of an open load across each event, with one abort counted
  // wherever the domain is flushed
  task automatic phase_end_commit_kept();
    string events[4] = '{"network reset", "loss of domain", "clock stop and restart",
                         "clock stop within the timeout"};
    $display("[%0d] committed results across a reset or a lost domain after the END", cycle);
    for (int open_load = 0; open_load < 2; open_load++) begin
      foreach (events[e]) begin
        word_t stream[$];
        int fails;
        int first_cycle;
        int first_channel;
        int pulses;
        int message;
        int lone_before;
        logic [15:0] pattern_id = 16'h7300 + 16'(8 * open_load + 2 * e);
        string load = open_load ? "an open" : "a closed";
        string what = $sformatf("%s after the END of %s load", events[e], load);
        checked_start(4'd5, open_load ? 40 : 20, pattern_id, what);

        // Load 20 cycles, the whole pattern or half of it
        compare_load(20, stream, fails, first_cycle, first_channel);
        pulses = scan_pulses + 20;
        lone_before = lone_ends;
        send_shift(1, 0, 4'd5, 1, pattern_id + 1, stream, 1);
        message = model.shift_messages;
        wait_quiet(what);
        wait_pulses(pulses, what);
        wait_end_bound(message, what);
        if (open_load) begin
          check(lone_ends > lone_before && lone_pending == 0, {
                what, ": lone END at the core side within the bound"});
        end
        end_event(e, what);

        send_status(8'h74);
        expect_results(fails != 0, fails, first_cycle, pattern_id + 1, first_channel, e == 3,
                       e != 3, 0);
        wait_quiet({what, ": status"});
        wait_responses({what, ": status"});
        $display("[%0d] %s: %0d failing bits, first in cycle %0d on chain %0d", cycle, what, fails,
                 first_cycle, first_channel);
      end
    end
  endtask

  // Each reset alone while the END of half a load is held, in every network cycle from 9 ahead of
  // its lone END to 27 after it. An access comes in the first network cycle after the reset ends: a write
  // to an endpoint register after a network reset, whose outcome does not depend on when the
  // domain comes back, and a SHIFT and a STATUS to the still down domain after a core reset.
  task automatic phase_end_resets();
    real dropped_margin = -1.0;
    real kept_margin = -1.0;
    $display("[%0d] resets around a held END", cycle);
    for (int core_reset = 0; core_reset < 2; core_reset++) begin
      int lone_delay = -1;
      string kind = core_reset ? "core reset" : "network reset";
      for (int k = -10; k <= 27; k++) begin
        word_t stream[$];
        word_t none[$];
        int fails;
        int first_cycle;
        int first_channel;
        int lone_before;
        bit lone_taken;
        real take_margin;
        longint unsigned drained;
        longint unsigned released;
        logic [15:0] pattern_id = 16'h7400 + 16'(128 * core_reset + 4 * (k + 10));
        string what = (k < -9) ? $sformatf("%s timing", kind) :
            $sformatf("%s %0d cycles from the lone END", kind, k);
        checked_start(4'd6, 40, pattern_id, what);
        compare_load(20, stream, fails, first_cycle, first_channel);
        lone_before = lone_ends;
        send_shift(1, 0, 4'd6, 1, pattern_id + 1, stream, 1);
        wait_lane(what);
        drained = cycle;

        // Time the lone END once
        if (k < -9) begin
          while (lone_ends == lone_before && cycle - drained < WAIT_CYCLES) @(posedge net_clk);
          check(lone_ends > lone_before, {what, ": lone END queued"});
          lone_delay = int'(cycle - drained);
          $display("[%0d] %s: lone END %0d cycles after the packet", cycle, what, lone_delay);
          wait_quiet(what);
          continue;
        end
        while (cycle - drained < longint'(lone_delay + k)) @(posedge net_clk);
        lone_taken = lone_ends > lone_before && lone_pending == 0;
        take_margin = ($realtime - lone_take_time) / core_period();
        bubble_pct = 0;
        if (!core_reset) begin
          logic [7:0] tag;
          @(negedge net_clk);
          net_rst_n = 1'b0;
          cut_lane();
          repeat (3) @(posedge net_clk);
          send_cfg(REG_EP_TIMEOUT, 32'd256, 1, tag);
          @(negedge net_clk);
          net_rst_n = 1'b1;
          released = cycle;
          @(posedge net_clk);
          @(negedge net_clk);
          check(fwd_valid, {what, ": a word offered in the first cycle after the reset"});
          wait_ack(tag, 0, {what, ": endpoint register write in the first cycle"});
        end else begin
          @(negedge core_clk);
          core_rst_n = 1'b0;
          wait_domain(0, what);
          wait_quiet({what, ": reset"});
          repeat (10) @(posedge net_clk);
          @(negedge net_clk);
          core_rst_n = 1'b1;
          released = cycle;
          send_shift(1, 0, 4'd6, 1, pattern_id + 2, none, 1);
          send_status(8'h75);
          @(posedge net_clk);
          @(negedge net_clk);
          check(fwd_valid, {what, ": a word offered in the first cycle after the reset"});
        end
        wait_quiet({what, ": first access"});
        wait_responses({what, ": first access"});
        bubble_pct = 30;
        wait_domain(1, what);
        $display("[%0d] %s: domain up %0d network cycles after the release", cycle, what,
                 up_cycle - released);

        // A core reset clears the results. After a network reset the packet's results are
        // committed whole or dropped, and never without the END.
        send_status(8'h76);
        if (core_reset) expect_results(1'b0, 0, 0, 0, 0, 1'b0, 0, 0);
        wait_quiet({what, ": status"});
        wait_responses({what, ": status"});
        if (!core_reset) begin
          sts_word0_t word0;
          sts_word1_t word1;
          sts_word3_t word3;
          bit all;
          bit none_kept;
          string lone_state;
          string results;
          check(last_status.size() == 7, {what, ": status answer"});
          while (last_status.size() < 7) last_status.push_back('0);
          word0 = sts_word0_t'(last_status[2]);
          word1 = sts_word1_t'(last_status[3]);
          word3 = sts_word3_t'(last_status[5]);
          all = word0.fail && int'(word0.fail_count) == fails &&
              int'(word1.first_cycle) == first_cycle && word1.first_pattern == pattern_id + 1 &&
              int'(last_status[4][3:0]) == first_channel;
          none_kept = !word0.fail && word0.fail_count == 0;
          if (lone_taken) lone_state = $sformatf("taken %0.1f core cycles ahead", take_margin);
          else if (lone_ends > lone_before) lone_state = "queued";
          else lone_state = "not queued";
          if (all) results = "committed";
          else if (none_kept) results = "dropped";
          else results = "neither";
          $display("[%0d] %s: lone END %s, results %s", cycle, what, lone_state, results);
          check(all || none_kept, {what, ": the packet's results committed whole or dropped"});
          check(lone_ends > lone_before || none_kept, {what, ": nothing committed without the END"});
          check(word3.aborts == 1 && word3.unchecked == 0, $sformatf(
                "%s: %0d aborts and %0d unchecked loads", what, word3.aborts, word3.unchecked));
          if (lone_taken && none_kept && take_margin > dropped_margin) dropped_margin = take_margin;
          if (lone_taken && all && (kept_margin < 0 || take_margin < kept_margin))
            kept_margin = take_margin;
        end

        // The next pattern runs with its own END and no stale one
        checked_start(4'd6, 20, pattern_id + 3, {what, ": next pattern"});
      end
    end
    $display("[%0d] network reset: a taken lone END dropped up to %0.1f core cycles ahead, kept from %0.1f",
             cycle, dropped_margin, kept_margin);
  endtask

  initial begin
    fwd_valid = 1'b0;
    rsp_ready = 1'b0;
    $display("[0] endpoint %0d, %0d chains", EP_ID, TB_CHANS);
    phase_reset();
    phase_registers();
    phase_queries();
    phase_wrap();
    $display("[%0d] random patterns", cycle);
    random_patterns(300, "random");
    phase_throughput();
    phase_wide_throughput();
    phase_unload_rate();
    phase_regroup();
    phase_start_cut();
    phase_domain_loss(1);
    phase_domain_loss(0);
    phase_wrap_domain_loss(1);
    phase_wrap_domain_loss(0);
    phase_timeout();
    phase_missed_in_buffer();
    phase_missed_in_write_stage();
    phase_net_reset();
    phase_sign_queue();
    phase_sign_down();
    phase_sign_retire(1);
    phase_sign_retire(0);
    phase_status_clear(0);
    phase_status_clear(1);
    $display("[%0d] random patterns with a slow core clock", cycle);
    core_half = 23.3;
    random_patterns(30, "slow");
    core_half = 6.85;
    phase_sign_intervals();
    $display("[%0d] random patterns with owned SIGNs", cycle);
    random_patterns(60, "random signatures", 1);
    phase_sign_open_start();
    phase_sign_owned_queue();
    phase_sign_stall();
    phase_end_no_gap();
    phase_commit_domain_loss(1);
    phase_commit_domain_loss(0);
    phase_end_closes_load();
    phase_end_split_load();
    phase_end_commit_kept();
    phase_end_resets();
    $display("[%0d] %0d SIGN_RSP answers, %0d with the code and %0d with the MISR value checked",
             cycle, sign_answers, sign_codes_checked, sign_values_checked);
    $display("[%0d] %0d commands and %0d responses checked", cycle, commands_seen, responses_seen);
    $display("[%0d] %0d lone ENDs, at most %0.1f ns from the entries ahead to the core side", cycle,
             lone_ends, lone_delay_worst);
    $display("[%0d] %0d takes not matched to a push", cycle, queue_underflows);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
