// Endpoint core testbench

module tb_ep_core;

  import ctm_pkg::*;
  import tb_ep_core_pkg::*;

  localparam int PERIOD = 10;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam int RSP_DEPTH = 8;
  localparam int DRAIN_LIMIT = 30000;

  typedef enum int {
    CC_IDLE,
    CC_WAIT,
    CC_ACKED,
    CC_DROP
  } cc_state_e;

  // Clocks, resets and ports
  logic                                     clk = 1'b0;
  logic                                     rst_n = 1'b1;
  logic                                     flush = 1'b0;
  logic                                     cmd_valid;
  cmd_t                                     cmd;
  logic                                     cmd_ready;
  logic      [           4:0]               cmd_fill;
  logic                                     rsp_valid;
  rsp_t                                     rsp;
  logic                                     rsp_ready;
  logic                                     ack_toggle;
  logic                                     heartbeat;
  logic                                     core_idle;
  logic                                     scan_en;
  logic                                     scan_clk;
  logic      [     CHANS-1:0]               scan_in;
  logic      [     CHANS-1:0]               scan_out;
  logic                                     cc_req;
  logic      [           1:0]               cc_pulses;
  logic                                     cc_ack;
  logic      [NUM_COMMON-1:0][COMMON_W-1:0] common;
  logic                                     wrck;
  logic                                     wrstn;
  logic                                     select_wir;
  logic                                     shift_wr;
  logic                                     capture_wr;
  logic                                     update_wr;
  logic                                     transfer_dr;
  logic                                     wsi;
  logic                                     wso;

  ep_model                                  model = new;

  // Bookkeeping
  int                                       tests_passed = 0;
  int                                       tests_failed = 0;
  int                                       errors = 0;
  string                                    test_name = "setup";
  int                                       pattern_id = 1;
  int                                       tag = 1;
  int                                       sig_id = 1;
  int                                       signs_taken = 0;

  // Command queue model
  cmd_t                                     queue                   [    $];
  int                                       queue_serial            [    $];
  bit                                       producing = 0;
  int                                       last_pushed_serial = -1;
  int                                       last_popped_serial = -1;
  int                                       pushed_snapshot = -1;
  int                                       timed_push_edge = -1;
  bit                                       timed_pending = 0;

  // Response queue model
  rsp_t                                     rsp_queue               [    $];
  bit                                       consumer_pause = 0;
  int                                       rsp_queue_peak = 0;
  bit                                       word_hold_on = 0;
  int                                       word_hold = 0;
  bit                                       offered_held = 0;
  rsp_t                                     offered_word;

  // One status answer followed at the pins
  int                                       answer_tag = -1;
  int                                       answer_take_edge = -1;
  int                                       answer_offer_edge = -1;
  int                                       answer_words = 0;
  int                                       answer_held = 0;
  int                                       answer_shortest_hold = 0;
  int                                       answer_stalls = -1;
  int                                       answer_least = 0;
  int                                       answer_most = 0;
  int                                       answer_slots_at_take = 0;

  // Scan chains and clock controller
  chain_t                                   chains                  [CHANS];
  int                                       chain_len = 1;
  cc_state_e                                cc_state = CC_IDLE;
  int                                       cc_count = 0;
  int                                       cc_delay_max = 4;
  int                                       cc_taken = 0;
  logic                                     scan_en_last = 1'b0;

  // Observed events
  int                                       pulses_seen = 0;
  int                                       acks_seen = 0;
  int                                       launches_done = 0;
  int                                       last_pulse_edge = -1000;
  int                                       last_pulse_load = -1;
  int                                       last_pulse_divider = 1;
  int                                       clear_edge = -1;
  int                                       stall_min = 0;
  int                                       stall_max = 0;
  bit                                       pulse_forbidden = 0;
  logic                                     ack_prev = 1'b0;
  logic                                     heartbeat_prev = 1'b0;
  int                                       heartbeat_edge = -1;
  int                                       pulse_edges             [int];
  int                                       wrck_edges              [int];

  // Wrapper behind the endpoint
  logic      [           3:0]               wrapper_wir;
  logic      [    DR_LEN-1:0]               wrapper_dr;
  int                                       wrapper_captures = 0;
  int                                       wrcks_seen = 0;
  int                                       last_wrck_edge = -1000;
  int                                       wrstn_rise_edge = 0;
  int                                       wrstn_fall_edge = 0;
  bit                                       wrck_rose = 0;
  wrap_pins_t                               pins_before = '0;

  always #(PERIOD / 2) clk = ~clk;

  ctm_ep_core #(
      .CHANS      (CHANS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) dut (
      .core_clk_i   (clk),
      .core_rst_ni  (rst_n),
      .test_mode_i  (1'b0),
      .flush_i      (flush),
      .flush_hard_i (1'b0),
      .queue_up_i   (1'b1),
      .cmd_valid_i  (cmd_valid),
      .cmd_i        (cmd),
      .cmd_ready_o  (cmd_ready),
      .cmd_fill_i   (cmd_fill),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .rsp_ready_i  (rsp_ready),
      .ack_toggle_o (ack_toggle),
      .heartbeat_o  (heartbeat),
      .idle_o       (core_idle),
      .scan_en_o    (scan_en),
      .scan_clk_o   (scan_clk),
      .scan_in_o    (scan_in),
      .scan_out_i   (scan_out),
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

  function automatic int now();
    return int'($time / PERIOD);
  endfunction

  function automatic void error(string message);
    errors++;
    $display("[%0d] %s: ERROR %s", now(), test_name, message);
  endfunction

  // Feed the command queue from the stream
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue.delete();
      queue_serial.delete();
      cmd_valid <= 1'b0;
      cmd_fill  <= '0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        void'(queue.pop_front());
        last_popped_serial = queue_serial.pop_front();
      end
      if (flush) begin
        queue.delete();
        queue_serial.delete();
      end else if (producing && (model.stream.size() != 0) && (queue.size() < QUEUE_DEPTH)) begin
        if (model.stream[0].delay > 0) begin
          model.stream[0].delay--;
        end else begin
          item_t item;
          item = model.stream.pop_front();
          queue.push_back(item.cmd);
          queue_serial.push_back(item.serial);
          last_pushed_serial = item.serial;
          if (item.timed) begin
            timed_push_edge = now();
            timed_pending   = 1;
          end
        end
      end
      cmd_valid <= queue.size() != 0;
      cmd_fill  <= 5'(queue.size());
      if (queue.size() != 0) cmd <= queue[0];
    end
  end

  always @(negedge clk) pushed_snapshot = last_pushed_serial;

  // Take responses and check them in order
  function automatic void check_response(rsp_t word);
    rsp_exp_t expected;
    int stalls;
    if (model.rsps.size() == 0) begin
      error($sformatf("unexpected response word %h", word.data));
      return;
    end
    expected = model.rsps.pop_front();
    if (word.last !== expected.word.last) begin
      error($sformatf("response last %b, expected %b", word.last, expected.word.last));
    end
    if (((word.data ^ expected.word.data) & expected.care) != '0) begin
      error($sformatf(
            "response word %h, expected %h (care %h)", word.data, expected.word.data, expected.care
            ));
    end
    if (expected.stall_field) begin
      stalls = int'(word.data[31:16]);
      if ((stalls < stall_min) || (stalls > stall_max + open_gap_slots())) begin
        error($sformatf("stall count %0d outside %0d..%0d", stalls, stall_min,
                        stall_max + open_gap_slots()));
      end
    end
  endfunction

  // A gap that is still open when a status word is built has counted some of its slots already
  function automatic bit gap_open();
    return (last_pulse_load >= 0) && (model.pulses.size() != 0) && !model.pulses[0].unload &&
           (model.pulses[0].load == last_pulse_load);
  endfunction

  function automatic int open_gap_slots();
    return gap_open() ? (now() - last_pulse_edge) / last_pulse_divider : 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_queue.delete();
      rsp_ready <= 1'b0;
    end else begin
      if (rsp_valid && rsp_ready) begin
        check_response(rsp);
        rsp_queue.push_back(rsp);
      end
      if (rsp_queue.size() > rsp_queue_peak) rsp_queue_peak = rsp_queue.size();
      if (flush) begin
        rsp_queue.delete();
      end else if (!consumer_pause && (rsp_queue.size() != 0) && ($urandom_range(3) != 0)) begin
        void'(rsp_queue.pop_front());
      end

      // Hold each offered word for a drawn number of cycles
      if (word_hold_on) begin
        if (rsp_valid && rsp_ready) word_hold = $urandom_range(60, 5);
        else if (rsp_valid && (word_hold > 0)) word_hold--;
      end
      rsp_ready <= !flush && (rsp_queue.size() < RSP_DEPTH) && (!word_hold_on || (word_hold == 0));
    end
  end

  // Keep a word that is offered and not taken unchanged until it is taken
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      offered_held = 0;
    end else begin
      if (offered_held && !rsp_valid) begin
        error($sformatf("response word %h withdrawn before it was taken", offered_word.data));
      end else if (offered_held && (rsp !== offered_word)) begin
        error($sformatf("response word changed from %h to %h while it was offered",
                        offered_word.data, rsp.data));
      end
      offered_held = rsp_valid && !rsp_ready;
      offered_word = rsp;
    end
  end

  // Count the empty slots that the pins show up to a core edge
  function automatic int stalls_at(int edge_at, int closed);
    return closed + (gap_open() ? (edge_at - last_pulse_edge) / last_pulse_divider : 0);
  endfunction

  // Follow one status answer from the take of its query to its last word. The query executes no
  // earlier than the edge that takes it from the queue and no later than the first offer of its
  // header. A slot on the edge of execution may count either way, so the least count leaves out a
  // slot on the take edge and the most count takes in one on the header edge.
  always @(posedge clk) begin
    if (rst_n && (answer_tag >= 0)) begin
      if (cmd_valid && cmd_ready && (cmd.cmd == CMD_STATUS) &&
          (int'(cmd.arg[7:0]) == answer_tag) && (answer_take_edge < 0)) begin
        answer_take_edge = now();
        answer_least = stalls_at(now() - 1, stall_min);
      end
      if (rsp_valid && (answer_take_edge >= 0) && (answer_words < 5)) begin
        if (answer_offer_edge < 0) begin
          answer_offer_edge = now();
          answer_most = stalls_at(now(), stall_max);
        end
        if (rsp_ready) begin
          if (answer_words == 3) begin
            answer_stalls = int'(rsp.data[31:16]);
            answer_slots_at_take = stalls_at(now(), stall_max);
          end
          if ((answer_words == 0) || (answer_held < answer_shortest_hold)) begin
            answer_shortest_hold = answer_held;
          end
          answer_words++;
          answer_held = 0;
        end else begin
          answer_held++;
        end
      end
    end
  end

  // Scan chains
  for (genvar c = 0; c < CHANS; c++) begin : g_scan_out
    assign scan_out[c] = chains[c][chain_len-1];
  end

  function automatic void on_pulse();
    pulse_t expected;
    int gap;
    int edge_now;
    edge_now = now();
    pulses_seen++;
    if (pulse_forbidden) error("pulse after the synchronized flush");
    if (!rst_n) error("pulse in reset");
    if (cc_req || cc_ack) error("pulse during a launch");
    if (!scan_en) error("pulse with scan enable low");
    if (model.pulses.size() == 0) begin
      error("pulse without a shift entry");
      return;
    end
    pulse_edges[pulses_seen-1] = edge_now;
    expected = model.pulses.pop_front();
    if (wrcks_seen < expected.wrcks_before) error("scan pulse ahead of an earlier WRCK pulse");
    else if ((expected.wrcks_before > 0) && (wrck_edges[expected.wrcks_before-1] >= edge_now)) begin
      error("scan pulse on the edge of an earlier WRCK pulse");
    end
    if (scan_in !== expected.stim) begin
      error($sformatf("scan-in %h, expected %h", scan_in, expected.stim));
    end
    if (last_popped_serial < expected.entry) error("pulse before its entry left the queue");
    if (acks_seen < expected.cfgs_before) error("pulse ahead of an earlier CFG");
    gap = edge_now - last_pulse_edge;
    if (gap < expected.divider) begin
      error($sformatf("pulses %0d cycles apart with divider %0d", gap, expected.divider));
    end

    // Every slot between two pulses of a pattern is a stall, so the pulses stay on the grid
    if (!expected.unload && (expected.index > 0) && (expected.load == last_pulse_load)) begin
      if (gap % expected.divider != 0) begin
        error($sformatf("gap %0d off the divider %0d grid", gap, expected.divider));
      end
      if (clear_edge <= last_pulse_edge) stall_min += gap / expected.divider - 1;
      stall_max += gap / expected.divider - 1;
    end
    stall_max += expected.trailing;
    if ((expected.hold_level >= 0) &&
        (pushed_snapshot - expected.start_entry < expected.hold_level)) begin
      error($sformatf(
            "first pulse with %0d entries queued, hold level %0d",
            pushed_snapshot - expected.start_entry,
            expected.hold_level
            ));
    end
    last_pulse_edge = edge_now;
    last_pulse_load = expected.unload ? -1 : expected.load;
    last_pulse_divider = expected.divider;
  endfunction

  always @(posedge scan_clk) begin
    on_pulse();
    if (scan_en) begin
      for (int c = 0; c < CHANS; c++) begin
        chains[c] <= ((chains[c] << 1) | chain_t'(scan_in[c])) & length_mask(chain_len);
      end
    end
  end

  // Clock controller
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_ack   <= 1'b0;
      cc_state <= CC_IDLE;
    end else begin
      case (cc_state)
        CC_IDLE: begin
          if (cc_req && !cc_ack) begin
            launch_exp_t expected;
            if (scan_en || scan_en_last) error("scan enable not low a cycle before the request");
            if (model.launches.size() == 0) begin
              error("unexpected launch");
              expected.pulses = int'(cc_pulses);
            end else begin
              expected = model.launches.pop_front();
              if (int'(cc_pulses) != expected.pulses) begin
                error($sformatf("launch with %0d pulses, expected %0d", cc_pulses, expected.pulses
                      ));
              end
              if (pulses_seen != expected.pulses_before) begin
                error($sformatf(
                      "launch after %0d pulses, expected %0d", pulses_seen, expected.pulses_before
                      ));
              end
              if (acks_seen < expected.cfgs_before) error("launch ahead of an earlier CFG");
            end
            cc_taken = int'(cc_pulses);
            cc_count = $urandom_range(cc_delay_max);
            cc_state <= CC_WAIT;
          end
        end
        CC_WAIT: begin
          if (cc_count > 0) begin
            cc_count--;
          end else begin
            for (int k = 0; k < cc_taken; k++) begin
              for (int c = 0; c < CHANS; c++) chains[c] = capture(chains[c], chain_len, c, k);
            end
            cc_ack   <= 1'b1;
            cc_state <= CC_ACKED;
          end
        end
        CC_ACKED: begin
          if (!cc_req) begin
            cc_count = $urandom_range(3);
            cc_state <= CC_DROP;
          end
        end
        default: begin
          if (cc_count > 0) begin
            cc_count--;
          end else begin
            cc_ack <= 1'b0;
            launches_done++;
            cc_state <= CC_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) scan_en_last <= scan_en;

  // Wrapper: a 4-bit WIR and one data register, both entering at the top and leaving at bit 0
  function automatic wrap_pins_t pins_now();
    return '{select_wir, shift_wr, capture_wr, update_wr, transfer_dr, wsi};
  endfunction

  function automatic void on_wrck();
    wrck_exp_t expected;
    int gap;
    wrcks_seen++;
    wrck_rose = 1;
    wrck_edges[wrcks_seen-1] = now();
    if (pulse_forbidden) error("WRCK pulse after the synchronized flush");
    if (!rst_n) error("WRCK pulse in reset");
    if (!wrstn) error("WRCK pulse with WRSTN low");
    if (now() - wrstn_rise_edge < 2) begin
      error($sformatf("WRCK pulse %0d cycles after WRSTN rose", now() - wrstn_rise_edge));
    end
    if (model.wrcks.size() == 0) begin
      error($sformatf("unexpected WRCK pulse with controls %b", pins_now()));
      return;
    end
    expected = model.wrcks.pop_front();
    if (pulses_seen < expected.pulses_before) error("WRCK pulse ahead of an earlier scan pulse");
    else if ((expected.pulses_before > 0) && (pulse_edges[expected.pulses_before-1] >= now())) begin
      error("WRCK pulse on the edge of an earlier scan pulse");
    end
    if (pins_now() !== expected.pins) begin
      error($sformatf("WRCK pulse with controls %b, expected %b", pins_now(), expected.pins));
    end
    gap = now() - last_wrck_edge;
    if (gap < expected.spacing) error($sformatf("WRCK pulses %0d cycles apart", gap));
    last_wrck_edge = now();
  endfunction

  always @(posedge wrck or negedge wrstn) begin
    if (!wrstn) begin
      wrapper_wir <= '0;
      wrapper_dr  <= '0;
    end else begin
      on_wrck();
      if (shift_wr) begin
        if (select_wir) wrapper_wir <= {wsi, wrapper_wir[3:1]};
        else wrapper_dr <= {wsi, wrapper_dr[DR_LEN-1:1]};
      end else if (capture_wr) begin
        if (select_wir) begin
          wrapper_wir <= WIR_CAPTURE;
        end else begin
          wrapper_dr <= dr_capture(wrapper_captures);
          wrapper_captures++;
        end
      end
    end
  end

  assign wso = select_wir ? wrapper_wir[0] : wrapper_dr[0];

  // Controls and WSI may change only at a core edge that carries no WRCK pulse
  always @(negedge clk) begin
    if (rst_n && wrck_rose && (pins_now() !== pins_before)) begin
      error($sformatf("wrapper controls changed from %b to %b at a WRCK edge", pins_before,
                      pins_now()));
    end
    pins_before = pins_now();
    wrck_rose = 0;
  end

  // WRSTN stays low for at least two core cycles
  always @(posedge wrstn) begin
    wrstn_rise_edge = now();
    if (rst_n && (now() - wrstn_fall_edge < 2)) begin
      error($sformatf("WRSTN low for %0d cycles", now() - wrstn_fall_edge));
    end
  end

  always @(negedge wrstn) wrstn_fall_edge = now();

  function automatic void check_wrapper_idle();
    if ((pins_now() !== '0) || (wrck !== 1'b0)) begin
      error($sformatf("wrapper controls %b and WRCK %b outside an operation", pins_now(), wrck));
    end
    if (wrstn !== model.wrstn_high) begin
      error($sformatf("WRSTN %b, expected %b", wrstn, model.wrstn_high));
    end
  endfunction

  // Acknowledgments of common-register writes
  function automatic void on_ack();
    cfg_exp_t expected;
    if (model.cfgs.size() == 0) begin
      error("acknowledge toggle without a CFG");
      return;
    end
    expected = model.cfgs.pop_front();
    if (common !== expected.common) begin
      error($sformatf("common registers %h, expected %h", common, expected.common));
    end
    if (pulses_seen < expected.pulses_before) error("CFG ahead of earlier shift cycles");
    if (launches_done < expected.launches_before) error("CFG ahead of an earlier launch");
    if (expected.addr == REG_CLEAR) begin
      stall_min  = 0;
      stall_max  = 0;
      clear_edge = now();
    end
    if (timed_pending) begin
      timed_pending = 0;
      if (now() - 1 - timed_push_edge > 4) begin
        error($sformatf(
              "CFG acknowledged %0d cycles after reaching the head", now() - 1 - timed_push_edge));
      end else begin
        $display("[%0d] %s: CFG acknowledged %0d cycles after reaching the head", now(), test_name,
                 now() - 1 - timed_push_edge);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_prev = 1'b0;
    end else if (ack_toggle !== ack_prev) begin
      ack_prev = ack_toggle;
      acks_seen++;
      on_ack();
    end
  end

  // Heartbeat, reset and wrapper outputs. From random initial state the wrapper's reset comes from
  // a synchronizer flop, which may start low and then resets the controller only at its first edge,
  // so the first edge of the power-up reset is not checked.
  int reset_edges = 0;
  bit powered_up = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      heartbeat_prev = 1'b0;
      heartbeat_edge = -1;
      reset_edges++;
      if ((powered_up || (reset_edges > 1)) &&
          (cmd_ready || rsp_valid || scan_en || cc_req || (common != '0) || ack_toggle ||
           heartbeat || wrstn || wrck || (pins_now() != '0))) begin
        error("outputs not idle in reset");
      end
    end else begin
      powered_up = 1;
      if (heartbeat !== heartbeat_prev) begin
        if ((heartbeat_edge >= 0) && (now() - heartbeat_edge != 4)) begin
          error($sformatf("heartbeat toggled after %0d cycles", now() - heartbeat_edge));
        end
        heartbeat_prev = heartbeat;
        heartbeat_edge = now();
      end else if ((heartbeat_edge >= 0) && (now() - heartbeat_edge > 4)) begin
        error("heartbeat stopped");
        heartbeat_edge = now();
      end
    end
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("[%0d] %s: ERROR watchdog expired", now(), test_name);
    tests_failed++;
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

  // Test steps

  task automatic begin_test(string name);
    test_name = name;
    errors = 0;
    $display("[%0d] %s: start", now(), name);
  endtask

  task automatic end_test();
    if (model.unpredictable != 0) begin
      error($sformatf("%0d checks met a signature that the model could not predict",
                      model.unpredictable));
      model.unpredictable = 0;
    end
    if (errors == 0) begin
      tests_passed++;
      $display("[%0d] %s: pass", now(), test_name);
    end else begin
      tests_failed++;
      $display("[%0d] %s: FAIL with %0d errors", now(), test_name, errors);
    end
  endtask

  function automatic bit drained();
    return (model.stream.size() == 0) && (queue.size() == 0) && (model.pulses.size() == 0) &&
           (model.rsps.size() == 0) && (model.cfgs.size() == 0) &&
           (model.launches.size() == 0) && (cc_state == CC_IDLE) && !cc_req && !cc_ack &&
           (rsp_queue.size() == 0) && (model.wrcks.size() == 0);
  endfunction

  task automatic run_until_drained(int limit = DRAIN_LIMIT);
    int waited;
    waited = 0;
    producing = 1;
    while (!drained()) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        error($sformatf(
              {
                "stream did not drain: %0d to push, %0d queued, %0d pulses, ",
                "%0d response words, %0d writes, %0d launches"
              },
              model.stream.size(),
              queue.size(),
              model.pulses.size(),
              model.rsps.size(),
              model.cfgs.size(),
              model.launches.size()
              ));
        $display("[%0d] %s: %0d WRCK pulses still expected", now(), test_name, model.wrcks.size());
        break;
      end
    end
    repeat (10) @(posedge clk);
    check_wrapper_idle();
  endtask

  // Change the chain length while nothing shifts
  task automatic set_chain_length(int len);
    chain_len = len;
    model.set_length(len);
  endtask

  function automatic void build_load(int length, int divider, bit compare, int chain_count,
                                     int packet_cycles = 0);
    model.start(length, pattern_id, divider, compare, chain_count);
    pattern_id++;
    for (int i = 0; i < length; i++) begin
      model.shift();
      if ((packet_cycles != 0) && ((i + 1) % packet_cycles == 0) && (i + 1 < length)) begin
        model.end_packet(1);
      end
    end
    model.end_packet(1);
  endfunction

  function automatic void build_status();
    model.status(tag);
    tag = (tag + 1) % 256;
  endfunction

  function automatic void resync_counts();
    model.built_pulses = pulses_seen;
    model.built_cfgs = acks_seen;
    model.built_launches = launches_done;
    model.built_wrcks = wrcks_seen;
  endfunction

  task automatic test_lengths_and_dividers();
    int lengths [3] = '{1, 2, 3};
    int dividers[3] = '{1, 2, 5};
    foreach (lengths[l]) begin
      foreach (dividers[d]) begin
        begin_test($sformatf("shift_len%0d_div%0d", lengths[l], dividers[d]));
        set_chain_length(lengths[l]);
        build_load(lengths[l] + $urandom_range(4), dividers[d], 0, 1 + $urandom_range(15));
        model.launch(1 + $urandom_range(2));
        for (int p = 0; p < 3; p++) begin
          build_load(lengths[l] + $urandom_range(24), dividers[d], 1, 1 + $urandom_range(15),
                     $urandom_range(5));
          model.launch(1 + $urandom_range(2));
        end
        build_load(lengths[l] + 4, dividers[d], 0, 16);
        model.launch(1);
        build_load(lengths[l] + 18, dividers[d], 1, 16, 7);
        model.launch(3);
        build_status();
        run_until_drained();
        end_test();
      end
    end
  endtask

  task automatic test_stalls();
    int dividers[3] = '{1, 2, 5};
    foreach (dividers[d]) begin
      int stalls_before;
      begin_test($sformatf("stall_div%0d", dividers[d]));
      set_chain_length(3);
      stalls_before = stall_min;
      model.start(40, pattern_id++, dividers[d], 1, 16);
      for (int i = 0; i < 40; i++) begin
        model.shift(((i == 20) || (i == 31)) ? 40 + 12 * dividers[d] : 0);
      end
      model.end_packet(1);
      model.launch(2);
      build_status();
      run_until_drained();
      if (stall_min == stalls_before) error("queue ran dry without a counted stall");
      $display("[%0d] %s: %0d stalls counted so far", now(), test_name, stall_min);
      end_test();
    end
  endtask

  task automatic test_first_pulse_hold();
    begin_test("first_pulse_hold");
    set_chain_length(2);
    model.start(100, pattern_id++, 1, 0, 4);
    for (int i = 0; i < 100; i++) model.shift(3);
    model.end_packet(1);
    model.launch(1);
    model.start(6, pattern_id++, 2, 1, 4);
    for (int i = 0; i < 6; i++) model.shift(5);
    model.end_packet(1);
    model.launch(2);

    run_until_drained();

    // A command other than shift data still executes while the first pulse is held
    model.start(40, pattern_id++, 1, 1, 8);
    model.cfg(REG_COMMON2, 16'h0BAD, 10);
    model.stream[$].timed = 1;
    for (int i = 0; i < 40; i++) model.shift(4);
    model.end_packet(1);
    model.launch(1);
    build_status();
    run_until_drained();
    end_test();
  endtask

  // A pause in the feed longer than 64 core cycles but shorter than 64 pulse slots keeps the hold
  task automatic test_hold_across_pause();
    int stalls_before;
    begin_test("hold_across_pause");
    set_chain_length(3);
    stalls_before = stall_min;
    model.start(40, pattern_id++, 4, 1, 16);
    for (int i = 0; i < 40; i++) model.shift((i == 10) ? 150 : 0);
    model.end_packet(1);
    model.launch(1);
    build_status();
    run_until_drained();
    if (stall_min != stalls_before) error("the paused pattern stalled after its first pulse");
    end_test();
  endtask

  // Narrow groups take one lane of a packed entry per pulse, also at a divider of 1
  task automatic test_packed_entries();
    int chain_counts[5] = '{1, 3, 4, 6, 8};
    int dividers[2] = '{1, 3};
    foreach (chain_counts[c]) begin
      foreach (dividers[d]) begin
        int lanes;
        int length;
        int stalls_before;
        begin_test($sformatf("packed_chains%0d_div%0d", chain_counts[c], dividers[d]));
        set_chain_length(5);
        lanes = (chain_counts[c] <= 4) ? 4 : 2;
        length = 12 * lanes + $urandom_range(lanes - 1);
        stalls_before = stall_min;
        for (int p = 0; p < 2; p++) begin
          model.start(length, pattern_id++, dividers[d], 1, chain_counts[c]);
          for (int i = 0; i + lanes <= length; i += lanes) begin
            model.shift_pack();
            if (i == 4 * lanes) model.end_packet(1);
          end
          for (int i = 0; i < length % lanes; i++) model.shift();
          model.end_packet(1);
          model.launch(1);
        end
        build_status();
        run_until_drained();
        if (stall_min != stalls_before) error("a packed entry left a pulse slot empty");
        end_test();
      end
    end
  endtask

  // Load one pattern of single or packed entries with a good END after every few entries
  function automatic void build_split_load(int length, int divider, int chain_count,
                                           int packet_entries);
    int lanes;
    int entries;
    lanes = (chain_count <= 4) ? 4 : ((chain_count <= 8) ? 2 : 1);
    model.start(length, pattern_id++, divider, 1, chain_count);
    entries = 0;
    for (int i = 0; i + lanes <= length; i += lanes) begin
      if (lanes == 1) model.shift();
      else model.shift_pack();
      entries++;
      if (entries % packet_entries == 0) model.end_packet(1);
    end
    for (int i = 0; i < length % lanes; i++) begin
      model.shift();
      entries++;
      if (entries % packet_entries == 0) model.end_packet(1);
    end
    model.end_packet(1);
  endfunction

  // A good END between the entries of a pattern takes no pulse slot, so the pulses of a queued
  // pattern stay exactly one divider apart across every packet boundary
  task automatic test_end_between_entries();
    int chain_counts[3] = '{16, 8, 4};
    int dividers[3] = '{1, 2, 3};
    foreach (chain_counts[c]) begin
      foreach (dividers[d]) begin
        int stalls_before;
        int pulses_before;
        int lanes;
        begin_test($sformatf("end_between_entries_chains%0d_div%0d", chain_counts[c],
                             dividers[d]));
        set_chain_length(4);
        build_warm_up();
        run_until_drained();
        stalls_before = stall_max;
        pulses_before = pulses_seen;
        lanes = (chain_counts[c] <= 4) ? 4 : ((chain_counts[c] <= 8) ? 2 : 1);
        model.fail_rate = 3;
        build_split_load(40 * lanes + 1, dividers[d], chain_counts[c], 1);
        model.launch(1);
        build_split_load(40 * lanes + lanes - 1, dividers[d], chain_counts[c], 3);
        model.launch(2);
        build_split_load(24 * lanes, dividers[d], chain_counts[c], 7);
        model.launch(1);
        model.fail_rate = 8;
        build_status();
        run_until_drained();
        if (stall_max != stalls_before) begin
          error($sformatf("%0d pulse slots left empty across the packet boundaries",
                          stall_max - stalls_before));
        end
        $display("[%0d] %s: %0d pulses, %0d empty slots", now(), test_name,
                 pulses_seen - pulses_before, stall_max - stalls_before);
        end_test();
      end
    end
  endtask

  // A command in the middle of a queued pattern holds the data back, and every slot that it
  // takes is a stall
  task automatic test_held_slots();
    string held[4] = '{"status", "cfg", "status_after_end", "cfg_after_end"};
    int dividers[2] = '{1, 2};
    foreach (held[h]) begin
      foreach (dividers[d]) begin
        int stalls_before;
        begin_test($sformatf("held_by_%s_div%0d", held[h], dividers[d]));
        set_chain_length(3);
        build_warm_up();
        run_until_drained();
        stalls_before = stall_min;
        model.start(30, pattern_id++, dividers[d], 1, 16);
        for (int i = 0; i < 30; i++) begin
          if (i == 12) begin
            if (h >= 2) model.end_packet(1);
            if (h % 2 == 0) build_status();
            else model.cfg(REG_COMMON1, $urandom_range(16'hFFFF));
          end
          model.shift();
        end
        model.end_packet(1);
        model.launch(1);
        build_status();
        run_until_drained();
        if (stall_min == stalls_before) error("the held slots counted no stall");
        if (stall_min != stall_max) error("stall count not exact for a queued pattern");
        $display("[%0d] %s: %0d stalls while the command held the data", now(), test_name,
                 stall_min - stalls_before);
        end_test();
      end
    end
  endtask

  // The commit of a good END executes ahead of the command that carries it
  task automatic test_commit_order();
    string follower[7] = '{"launch", "status", "clear", "sign", "wrap", "start", "two_ends"};
    foreach (follower[f]) begin
      begin_test($sformatf("commit_before_%s", follower[f]));
      set_chain_length(3);
      build_opening();
      model.cfg(REG_CLEAR, 0);
      model.start(8, pattern_id++, 1 + f % 3, 1, 16);
      for (int i = 0; i < 8; i++) model.shift(0, 1);
      model.end_packet(1);
      case (f)
        0: model.launch(1);
        1: begin
          build_status();
          model.launch(1);
        end
        2: begin
          model.cfg(REG_CLEAR, 0);
          model.launch(1);
        end
        3: begin
          check_sign(1, 1, "behind a committing END", 0);
          model.launch(1);
        end
        4: begin
          model.wrap_op(WOP_WDR, 5, 0, 1);
          model.wrap_send();
          model.launch(1);
        end
        5: begin
          build_load(6, 1, 1, 16);
          model.launch(1);
        end
        default: begin
          model.end_packet(1);
          model.end_packet(1);
          model.launch(1);
        end
      endcase
      build_status();

      // The launch made the chains valid, so the next load is compared
      model.fail_rate = 2;
      build_load(6, 1, 1, 16, 3);
      model.fail_rate = 8;
      model.launch(1);
      build_status();
      run_until_drained();
      end_test();
    end

    // A bad END behind a pending commit keeps the results of the packet before it
    begin_test("bad_end_after_commit");
    set_chain_length(3);
    build_warm_up();
    model.cfg(REG_CLEAR, 0);
    model.start(12, pattern_id++, 1, 1, 16);
    for (int i = 0; i < 6; i++) model.shift(0, 1);
    model.end_packet(1);
    model.end_packet(0);
    for (int i = 0; i < 6; i++) model.shift();
    model.end_packet(1);
    model.launch(1);
    build_status();
    build_load(8, 2, 1, 16);
    model.launch(1);
    build_status();
    run_until_drained();
    if (!model.fail || (model.aborts != 1)) error("model kept no committed failure or no abort");
    end_test();
  endtask

  task automatic test_aborts();
    begin_test("abort_and_chain_valid");
    set_chain_length(3);
    build_load(10, 1, 1, 16);
    model.launch(2);

    // Bad END in mid-pattern, then the rest of the pattern and its launch are skipped
    model.start(12, pattern_id++, 2, 1, 8);
    for (int i = 0; i < 6; i++) model.shift(0, 1);
    model.end_packet(0);
    for (int i = 0; i < 6; i++) model.shift();
    model.end_packet(1);
    model.launch(1);
    build_status();

    // The next load is unchecked, the one after is compared across several END markers
    build_load(12, 1, 1, 8);
    model.launch(1);
    model.fail_rate = 3;
    build_load(14, 2, 1, 12, 4);
    model.fail_rate = 8;
    build_status();
    model.launch(2);

    // ABORT in mid-pattern
    model.start(12, pattern_id++, 1, 1, 16);
    for (int i = 0; i < 5; i++) model.shift(0, 1);
    model.abort_command();
    for (int i = 0; i < 7; i++) model.shift();
    model.end_packet(1);
    model.launch(3);

    // A load that was never launched, and a launch of a partly loaded pattern, leave the next
    // load unchecked
    build_load(10, 1, 1, 16);
    model.launch(1);
    build_load(10, 1, 1, 16);
    model.start(10, pattern_id++, 1, 1, 16);
    for (int i = 0; i < 5; i++) model.shift();
    model.end_packet(1);
    build_status();
    for (int i = 0; i < 5; i++) model.shift();
    model.end_packet(1);
    model.launch(1);
    model.start(10, pattern_id++, 1, 1, 16);
    for (int i = 0; i < 6; i++) model.shift();
    model.end_packet(1);
    model.launch(2);
    build_load(10, 1, 1, 16);
    model.launch(1);
    build_status();

    // A bad END with no open pattern clears chain-valid without counting
    build_load(10, 1, 1, 16);
    model.launch(1);
    model.end_packet(0);
    build_status();

    // A pattern that commits its first packet and loses its second
    build_load(10, 1, 1, 16);
    model.launch(1);
    model.start(12, pattern_id++, 1, 1, 16);
    for (int i = 0; i < 6; i++) model.shift(0, 1);
    model.end_packet(1);
    for (int i = 0; i < 6; i++) model.shift(0, 1);
    model.end_packet(0);
    model.launch(2);
    build_status();
    run_until_drained();
    end_test();
  endtask

  task automatic test_launches();
    begin_test("launch_handshake");
    set_chain_length(2);
    for (int pulses = 1; pulses <= 3; pulses++) begin
      for (int delay = 0; delay <= 8; delay += 4) begin
        cc_delay_max = delay;
        build_load(6, 1 + $urandom_range(2), 1, 16);
        model.launch(pulses);
        build_status();
        run_until_drained();
      end
    end
    cc_delay_max = 4;
    end_test();
  endtask

  task automatic test_common_registers();
    begin_test("common_registers");
    set_chain_length(3);
    model.cfg(REG_TILE_CTL, 16'h026E);
    model.stream[$].timed = 1;
    run_until_drained();
    for (int addr = 0; addr < NUM_COMMON; addr++) begin
      model.cfg(addr, $urandom_range(16'hFFFF));
      model.stream[$].timed = 1;
      model.stream[$].delay = 12;
    end
    run_until_drained();

    // Writes behind queued shift data and a launch land after the capture
    build_load(30, 1, 1, 16);
    model.launch(2);
    model.cfg(REG_TILE_CTL, 16'h034D);
    build_load(30, 2, 1, 16, 8);
    model.launch(1);
    model.cfg(REG_COMMON3, 16'h5A5A);
    build_status();
    run_until_drained();

    // CLEAR right behind a committing END, and ignored wrapper entries
    model.fail_rate = 2;
    build_load(8, 1, 1, 16);
    model.fail_rate = 8;
    model.launch(1);
    build_status();
    model.fail_rate = 2;
    build_load(8, 1, 1, 16);
    model.fail_rate = 8;
    model.cfg(REG_CLEAR, 0);
    model.launch(1);
    model.wrap_op(WOP_WDR, 3, 0, 2);
    model.wrap_send();
    model.cfg(REG_COMMON1, 16'h1234);
    build_status();
    run_until_drained();
    end_test();
  endtask

  task automatic test_answers_with_full_queue();
    int pulses_before;
    begin_test("status_and_unload_full_queue");
    set_chain_length(3);
    build_load(8, 1, 0, 16);
    model.launch(1);
    run_until_drained();
    consumer_pause = 1;
    rsp_queue_peak = 0;
    build_status();
    model.unload(40, 16, 1);
    model.unload(37, 5, 2);
    build_status();
    model.unload(0, 4, 1);
    model.unload(12, 16, 1);
    model.unload(10, 16, 1);
    model.unload(20, 16, 5);
    model.unload(7, 0, 3);
    model.unload(3, 20, 1);
    model.unload(64, 1, 1);
    model.unload(33, 1, 1);
    model.unload(11, 3, 2);
    build_status();
    producing = 1;
    repeat (300) @(posedge clk);
    pulses_before = pulses_seen;
    repeat (100) @(posedge clk);
    if (rsp_queue_peak != RSP_DEPTH) error("response queue never filled");
    if (pulses_seen != pulses_before) error("unload kept shifting into a full response queue");
    $display("[%0d] %s: stalled with %0d response words queued, releasing", now(), test_name,
             rsp_queue.size());
    consumer_pause = 0;
    run_until_drained();
    build_load(8, 1, 1, 16);
    model.launch(1);
    build_status();
    run_until_drained();
    end_test();
  endtask

  task automatic flush_now(int hold_cycles);
    @(negedge clk);
    flush = 1'b1;
    model.stream.delete();
    model.commit_pending = 0;
    producing = 0;
    @(posedge clk);
    @(posedge clk);
    #1 pulse_forbidden = 1;
    repeat (hold_cycles) @(posedge clk);
    @(negedge clk);
    flush = 1'b0;
    pulse_forbidden = 0;
    model.abort_pattern();
    model.forget_chains();
    model.pulses.delete();
    model.rsps.delete();
    model.launches.delete();
    model.wrap_lost();
    model.misr_known = 0;
    resync_counts();
    last_pulse_load = -1;
    check_wrapper_idle();
  endtask

  // Offer the first command of the stream in the first cycle after a reset or flush ends
  task automatic offer_first_now();
    item_t item;
    item = model.stream.pop_front();
    queue.push_back(item.cmd);
    queue_serial.push_back(item.serial);
    last_pushed_serial = item.serial;
    cmd_valid <= 1'b1;
    cmd       <= item.cmd;
    cmd_fill  <= 5'd1;
  endtask

  task automatic test_flush();
    common_t common_before;
    int toggles;
    begin_test("flush_mid_shift");
    set_chain_length(3);
    model.cfg(REG_COMMON1, 16'hC0DE);
    build_load(10, 1, 1, 16);
    model.launch(1);
    model.fail_rate = 2;
    build_load(10, 1, 1, 16);
    model.fail_rate = 8;
    model.launch(2);
    build_status();
    run_until_drained();

    // Flush with the queue full of a pattern that injects fails
    model.start(300, pattern_id++, 1, 1, 16);
    for (int i = 0; i < 300; i++) model.shift(0, 1);
    producing = 1;
    wait (pulses_seen >= model.built_pulses - 300 + 40);
    common_before = common;
    toggles = acks_seen;
    flush_now(12);
    if (common !== common_before) error("flush changed a common register");
    if (acks_seen != toggles) error("flush toggled the acknowledge");
    $display("[%0d] %s: flushed after %0d pulses", now(), test_name, pulses_seen);
    repeat (4) @(posedge clk);

    // Recover with an unchecked load, then a compared one
    build_load(10, 1, 1, 16);
    model.launch(1);
    model.fail_rate = 2;
    build_load(10, 5, 1, 16);
    model.fail_rate = 8;
    model.launch(2);
    build_status();
    run_until_drained();
    end_test();

    begin_test("flush_mid_launch");
    build_load(10, 1, 1, 16);
    cc_delay_max = 40;
    model.launch(3);
    producing = 1;
    wait (cc_req);
    cc_delay_max = 4;
    flush_now(6);
    if (cc_req) error("launch request survived the flush");
    wait (cc_state == CC_IDLE);
    repeat (4) @(posedge clk);
    build_load(10, 1, 1, 16);
    model.launch(1);
    build_load(10, 1, 1, 16);
    model.launch(1);
    build_status();
    run_until_drained();
    end_test();
  endtask

  task automatic test_core_reset();
    begin_test("core_reset_mid_traffic");
    set_chain_length(2);
    model.cfg(REG_TILE_CTL, 16'h0777);
    build_load(10, 1, 1, 16);
    model.launch(1);
    run_until_drained();
    model.start(300, pattern_id++, 2, 1, 16);
    for (int i = 0; i < 300; i++) model.shift();
    producing = 1;
    wait (pulses_seen >= model.built_pulses - 300 + 30);

    // Reset with shifting under way
    @(negedge clk);
    rst_n = 1'b0;
    producing = 0;
    model.stream.delete();
    repeat (5) @(posedge clk);
    model.reset_all();
    model.forget_chains();
    acks_seen = 0;
    resync_counts();
    stall_min = 0;
    stall_max = 0;
    last_pulse_load = -1;

    // Offer a write in the first cycle after the reset ends
    model.cfg(REG_COMMON2, 16'h2468);
    begin
      item_t item;
      item = model.stream.pop_front();
      @(negedge clk);
      rst_n = 1'b1;
      queue.push_back(item.cmd);
      queue_serial.push_back(item.serial);
      last_pushed_serial = item.serial;
      cmd_valid <= 1'b1;
      cmd       <= item.cmd;
      cmd_fill  <= 5'd1;
    end
    build_status();
    build_load(10, 1, 1, 16);
    model.launch(1);
    build_load(10, 1, 1, 16);
    model.launch(1);
    build_status();
    run_until_drained();

    // The reset voids the signature and clears it
    check_sign(1, 1, "first SIGN after the reset");
    build_status();
    run_until_drained();
    end_test();
  endtask

  // Wrapper operations alone, at several dividers and chunk counts
  task automatic test_wrapper_operations();
    int dividers[4] = '{1, 2, 3, 6};
    begin_test("wrap_basic");
    model.wrap_op(WOP_RESET);
    model.wrap_op(WOP_WIR, 4, 0, 1);
    model.wrap_op(WOP_UPDATE, 0, 1, 1);
    model.wrap_op(WOP_WDR, DR_LEN, 0, 1);
    model.wrap_op(WOP_CAPTURE, 0, 0, 1);
    model.wrap_op(WOP_WDR, DR_LEN, 0, 1);
    model.wrap_op(WOP_UPDATE, 0, 0, 1);
    model.wrap_op(WOP_TRANSFER, 0, 0, 1);
    model.wrap_op(WOP_CAPTURE, 0, 1, 1);
    model.wrap_op(WOP_WIR, 4, 0, 1);
    model.wrap_send();
    run_until_drained();
    $display("[%0d] %s: %0d WRCK pulses so far", now(), test_name, wrcks_seen);
    end_test();

    foreach (dividers[d]) begin
      begin_test($sformatf("wrap_div%0d", dividers[d]));
      model.wrap_op(WOP_WDR, 70, 0, dividers[d]);
      model.wrap_op(WOP_CAPTURE, 0, 0, dividers[d]);
      model.wrap_op(WOP_WDR, 33, 0, dividers[d]);
      model.wrap_op(WOP_UPDATE, 0, 0, dividers[d]);
      model.wrap_send();
      run_until_drained();
      end_test();
    end

    // Chunk boundaries: one word per operation
    begin_test("wrap_chunks");
    for (int words = 0; words <= 11; words++) begin
      for (int k = 0; k < words; k++) model.wrap_op((k % 2 == 0) ? WOP_WDR : WOP_WIR, 32, 0, 1);
      model.wrap_send();
    end
    run_until_drained();
    end_test();

    // Empty packets, skipped codes, zero-length shifts and packets cut short
    begin_test("wrap_edges");
    model.wrap_send();
    model.wrap_op(7);
    model.wrap_op(15);
    model.wrap_send();
    model.wrap_op(WOP_RESET);
    model.wrap_send();
    model.wrap_op(WOP_WIR, 0, 0, 1);
    model.wrap_send();
    model.wrap_op(WOP_RESET);
    model.wrap_op(WOP_RESET);
    model.wrap_op(WOP_WDR, 0, 0, 4);
    model.wrap_op(WOP_WDR, 1, 0, 4);
    model.wrap_send();
    model.wrap_op(WOP_WDR, 45, 0, 2, 0);
    model.wrap_send();
    model.wrap_op(WOP_WIR, 4, 0, 1);
    model.wrap_op(WOP_WDR, 100, 0, 1, 2);
    model.wrap_send();
    model.wrap_op(WOP_WDR, 65, 0, 1, 1);
    model.wrap_send();
    run_until_drained();
    end_test();

    // Data words late, and the response path stopped
    begin_test("wrap_waits");
    model.wrap_op(WOP_WDR, 96, 0, 1, -1, 0, 60);
    model.wrap_op(WOP_WIR, 40, 0, 2, -1, 20, 30);
    model.wrap_send();
    run_until_drained();
    consumer_pause = 1;
    rsp_queue_peak = 0;
    model.wrap_op(WOP_WDR, 700, 0, 1);
    model.wrap_send();
    build_status();
    producing = 1;
    repeat (1200) @(posedge clk);
    if (rsp_queue_peak != RSP_DEPTH) error("response queue never filled");
    if (model.wrcks.size() == 0) error("WRCK kept running into a full response path");
    $display("[%0d] %s: stopped with %0d WRCK pulses left, releasing", now(), test_name,
             model.wrcks.size());
    consumer_pause = 0;
    run_until_drained();
    end_test();
  endtask

  // Wrapper packets between and inside patterns, with shift data queued behind them
  task automatic test_wrapper_with_shift();
    begin_test("wrap_mixed_with_shift");
    set_chain_length(3);
    build_load(10, 1, 1, 16);
    model.launch(1);
    model.wrap_op(WOP_WIR, 4, 0, 2);
    model.wrap_op(WOP_UPDATE, 0, 1, 2);
    model.wrap_send();

    // The status after this pattern counts every slot that the operation holds the data back
    model.start(30, pattern_id++, 2, 1, 16);
    for (int i = 0; i < 12; i++) model.shift();
    model.end_packet(1);
    model.wrap_op(WOP_WDR, 64, 0, 3, -1, 0, 80);
    model.wrap_op(WOP_CAPTURE, 0, 0, 3);
    model.wrap_send();
    for (int i = 12; i < 30; i++) model.shift();
    model.end_packet(1);
    model.wrap_op(WOP_TRANSFER);
    model.wrap_send();
    model.launch(2);
    model.cfg(REG_COMMON2, 16'h7E57);
    model.wrap_op(WOP_WDR, DR_LEN, 0, 1);
    model.wrap_send();
    build_status();
    run_until_drained();
    end_test();
  endtask

  // A WRAP right behind the last shift entry of a pattern, behind its END, and behind an unload, all
  // at divider 1 with 16 chains. The pin checks fail a WRCK pulse on or before the core edge of any
  // scan pulse ahead of it.
  task automatic test_wrap_behind_shift();
    string ahead[3] = '{"shift entry", "END", "unload"};
    begin_test("wrap_behind_last_shift");
    set_chain_length(3);
    foreach (ahead[variant]) begin
      int pulses_ahead;
      int wrcks_ahead;

      // Queue the scan pulses and the operation behind them
      build_load(8, 1, 1, 16);
      model.launch(1);
      if (variant == 2) begin
        model.unload(24, 16, 1);
      end else begin
        model.start(24, pattern_id++, 1, 1, 16);
        for (int i = 0; i < 24; i++) model.shift();
        if (variant == 1) model.end_packet(1);
      end
      pulses_ahead = model.built_pulses;
      wrcks_ahead  = model.built_wrcks;
      model.wrap_op(WOP_WIR, 4, 0, 1);
      model.wrap_op(WOP_UPDATE, 0, 1, 1);
      model.wrap_op(WOP_WDR, 40, 0, 1);
      model.wrap_send();
      if (variant == 0) model.end_packet(1);
      if (variant != 2) model.launch(2);
      build_status();
      run_until_drained();

      // Report the distance on the pins
      if (!pulse_edges.exists(pulses_ahead - 1) || !wrck_edges.exists(wrcks_ahead)) begin
        error($sformatf("no scan or WRCK pulse seen behind the %s", ahead[variant]));
      end else begin
        $display("[%0d] %s: first WRCK pulse %0d core cycles after the last scan pulse, behind the %s",
                 now(), test_name, wrck_edges[wrcks_ahead] - pulse_edges[pulses_ahead-1],
                 ahead[variant]);
      end
    end
    end_test();
  endtask

  // Flush and core reset in the middle of an operation, then an operation at once
  task automatic test_wrapper_resets();
    int seen;
    begin_test("wrap_flush_mid_operation");
    model.wrap_op(WOP_WIR, 4, 0, 1);
    model.wrap_op(WOP_WDR, 300, 0, 3);
    model.wrap_send();
    producing = 1;
    seen = wrcks_seen;
    wait (wrcks_seen >= seen + 40);
    flush_now(6);
    $display("[%0d] %s: flushed after %0d WRCK pulses", now(), test_name, wrcks_seen - seen);
    model.wrap_op(WOP_WIR, 4, 0, 1);
    model.wrap_op(WOP_UPDATE, 0, 1, 1);
    model.wrap_op(WOP_WDR, DR_LEN, 0, 2);
    model.wrap_send();
    offer_first_now();
    producing = 1;
    run_until_drained();
    end_test();

    begin_test("wrap_core_reset_mid_operation");
    model.wrap_op(WOP_WDR, 200, 0, 2);
    model.wrap_send();
    producing = 1;
    seen = wrcks_seen;
    wait (wrcks_seen >= seen + 25);
    @(negedge clk);
    rst_n = 1'b0;
    producing = 0;
    model.stream.delete();
    #1;
    if (wrstn || wrck || (pins_now() != '0)) error("wrapper not idle at once in core reset");
    repeat (5) @(posedge clk);
    model.reset_all();
    model.forget_chains();
    acks_seen = 0;
    resync_counts();
    stall_min = 0;
    stall_max = 0;
    last_pulse_load = -1;
    model.wrap_op(WOP_WDR, 40, 0, 1);
    model.wrap_op(WOP_CAPTURE, 0, 0, 1);
    model.wrap_op(WOP_WDR, DR_LEN, 0, 1);
    model.wrap_send();
    @(negedge clk);
    rst_n = 1'b1;
    offer_first_now();
    build_status();
    producing = 1;
    run_until_drained();
    end_test();
  endtask

  // Mixed traffic on a fixed seed, with control commands between patterns
  task automatic test_random_mix();
    for (int round = 0; round < 6; round++) begin
      begin_test($sformatf("random_mix_%0d", round));
      set_chain_length(1 + $urandom_range(MAX_LEN - 1));
      for (int p = 0; p < 10; p++) begin
        int length;
        int divider;
        int chain_count;
        int packet;
        int bad_at;
        length = chain_len + $urandom_range(30);
        divider = 1 + $urandom_range(5);
        chain_count = $urandom_range(17);
        packet = $urandom_range(9);
        bad_at = ($urandom_range(7) == 0) ? $urandom_range(length) : -1;
        model.start(length, pattern_id++, divider, $urandom_range(3) != 0, chain_count);
        for (int i = 0; i < length; i++) begin
          if (i == bad_at) begin
            if ($urandom_range(1) == 0) model.end_packet(0);
            else model.abort_command();
          end
          model.shift(($urandom_range(15) == 0) ? $urandom_range(20) : 0);
          if ((packet != 0) && ((i + 1) % packet == 0) && (i + 1 < length)) model.end_packet(1);
        end
        model.end_packet($urandom_range(11) != 0);
        model.launch(1 + $urandom_range(2));
        case ($urandom_range(
            5
        ))
          0: build_status();
          1: model.cfg($urandom_range(NUM_COMMON), $urandom_range(16'hFFFF));
          2: model.unload($urandom_range(12), $urandom_range(17), 1 + $urandom_range(3));
          3: model.wrap_random(divider);
          default: ;
        endcase
      end
      build_status();
      consumer_pause = $urandom_range(1);
      producing = 1;
      repeat (200) @(posedge clk);
      consumer_pause = 0;
      run_until_drained();
      end_test();
    end
  endtask

  // Signature compaction

  always @(posedge clk) begin
    if (rst_n && dut.sign_take) signs_taken++;
  end

  function automatic void check_sign(bit check_flag, bit report, string what, bit match = 1,
                                     int expect_delay = 0);
    sign_code_e code;
    code = model.sign(check_flag, report, sig_id, match, expect_delay);
    $display("[%0d] %s: SIGN %0d (%s) expects %s", now(), test_name, sig_id, what, code.name());
    sig_id = (sig_id + 1) % 65536;
  endfunction

  function automatic void build_sign_load(int length, int divider, resp_mode_e mode,
                                          int chain_count, int packet_cycles = 0,
                                          int sign_at = -1);
    model.start_mode(length, pattern_id, divider, mode, chain_count);
    pattern_id++;
    for (int i = 0; i < length; i++) begin
      if (i == sign_at) check_sign(1, 1, "in mid-pattern");
      model.shift();
      if ((packet_cycles != 0) && ((i + 1) % packet_cycles == 0) && (i + 1 < length)) begin
        model.end_packet(1);
      end
    end
    model.end_packet(1);
  endfunction

  // Load and launch one pattern in compare mode, so that the next load starts with chain-valid
  function automatic void build_warm_up();
    build_load(chain_len + 2, 1, 1, 16);
    model.launch(1);
  endfunction

  // Load and launch one pattern in a signature mode
  function automatic void build_sign_launch(int length, int divider, resp_mode_e mode,
                                            int chain_count, int packet_cycles = 0,
                                            int sign_at = -1, int pulses = 1);
    build_sign_load(length, divider, mode, chain_count, packet_cycles, sign_at);
    model.launch(pulses);
  endfunction

  // Open a signature interval behind a compare pattern
  function automatic void build_opening();
    build_warm_up();
    check_sign(0, 0, "opening interval");
  endfunction

  // Packed narrow groups take the same MISR steps one lane at a time
  function automatic void build_packed_sign_load(int chain_count, resp_mode_e mode);
    int lanes;
    int length;
    lanes = (chain_count <= 4) ? 4 : 2;
    length = 3 * lanes + 1;
    model.start_mode(length, pattern_id++, 1, mode, chain_count);
    for (int i = 0; i + lanes <= length; i += lanes) model.shift_pack();
    model.shift();
    model.end_packet(1);
  endfunction

  task automatic test_misr_example();
    int wrong;
    begin_test("misr_worked_example");
    wrong = misr_example_errors();
    if (wrong != 0) error($sformatf("model MISR misses %0d steps of the worked example", wrong));
    $display("[%0d] %s: model steps the worked example to 32'h8100_001A and 32'hA140_0011", now(),
             test_name);
    end_test();
  endtask

  task automatic test_sign_modes();
    begin_test("sign_modes");
    set_chain_length(3);
    build_opening();

    // Masked, unmasked and mixed chain counts in one interval
    build_sign_launch(12, 1, MODE_SIGN, 3);
    build_sign_launch(9, 2, MODE_SIGN_UNMASKED, 16, 4, -1, 2);
    build_sign_launch(20, 1, MODE_SIGN, 11, 7);
    check_sign(1, 1, "passing");
    build_status();

    // A failing check, then a report without a check
    build_sign_launch(10, 3, MODE_SIGN, 16);
    check_sign(1, 0, "failing", 0);
    build_sign_launch(10, 1, MODE_SIGN_UNMASKED, 5);
    check_sign(0, 1, "reported only");
    build_status();

    // Packed lanes in both modes
    build_packed_sign_load(3, MODE_SIGN);
    model.launch(1);
    build_packed_sign_load(7, MODE_SIGN_UNMASKED);
    model.launch(1);
    build_packed_sign_load(4, MODE_SIGN_UNMASKED);
    model.launch(1);
    check_sign(1, 1, "packed lanes");

    // A SIGN in mid-pattern, and a SIGN whose expected entry arrives late
    build_sign_launch(14, 2, MODE_SIGN, 16, 0, 6);
    check_sign(1, 1, "late expected entry", 1, 9);
    build_sign_launch(6, 1, MODE_SIGN, 8);
    check_sign(1, 1, "closing", 0);

    // Compare and off loads leave the signature alone, and an empty interval ends at 0
    build_load(8, 1, 1, 16);
    model.launch(1);
    build_load(8, 1, 0, 16);
    model.launch(1);
    check_sign(1, 1, "empty interval");
    build_status();
    run_until_drained();
    end_test();
  endtask

  task automatic test_void_events();
    int takes_before;
    begin_test("void_abort_open_pattern");
    set_chain_length(4);
    build_opening();
    build_sign_launch(10, 1, MODE_SIGN, 16);
    model.start_mode(12, pattern_id++, 1, MODE_SIGN, 16);
    for (int i = 0; i < 5; i++) model.shift();
    model.abort_command();
    for (int i = 0; i < 7; i++) model.shift();
    model.end_packet(1);
    model.launch(1);
    check_sign(1, 1, "after an abort of an open pattern");
    build_status();
    run_until_drained();
    end_test();

    begin_test("void_abort_no_pattern");
    build_opening();
    build_sign_launch(10, 1, MODE_SIGN, 16);
    model.abort_command();
    check_sign(1, 1, "after an abort with no pattern open");
    build_sign_launch(10, 1, MODE_SIGN, 16);
    check_sign(1, 1, "after a load that started with chain-valid clear");
    build_sign_launch(10, 1, MODE_SIGN, 16);
    check_sign(1, 1, "recovered");
    build_status();
    run_until_drained();
    end_test();

    begin_test("void_bad_end");
    build_opening();
    model.start_mode(12, pattern_id++, 2, MODE_SIGN_UNMASKED, 9);
    for (int i = 0; i < 6; i++) model.shift();
    model.end_packet(0);
    for (int i = 0; i < 6; i++) model.shift();
    model.end_packet(1);
    model.launch(1);
    check_sign(1, 1, "after a bad END in mid-pattern");
    build_warm_up();
    check_sign(0, 1, "interval with a compare load");
    build_sign_launch(10, 1, MODE_SIGN, 16);
    model.end_packet(0);
    check_sign(1, 0, "after a bad END with no pattern open");
    build_status();
    run_until_drained();
    end_test();

    begin_test("void_load_without_chain_valid");
    build_opening();
    model.unload(5, 16, 1);
    build_sign_launch(10, 1, MODE_SIGN, 16);
    check_sign(1, 1, "after an unload and a load with chain-valid clear");
    build_sign_launch(10, 1, MODE_SIGN_UNMASKED, 16);
    build_sign_load(10, 1, MODE_SIGN, 6);
    model.start_mode(10, pattern_id++, 1, MODE_SIGN, 16);
    for (int i = 0; i < 10; i++) model.shift();
    model.end_packet(1);
    model.launch(1);
    check_sign(1, 1, "after a load that was never launched");
    build_status();
    run_until_drained();
    end_test();

    // The flush meets the SIGN as it executes, and later with the SIGN still queued
    begin_test("void_flush_meets_sign");
    takes_before = signs_taken;
    build_opening();
    build_sign_launch(10, 1, MODE_SIGN, 16);
    check_sign(0, 1, "met by the flush");
    producing = 1;
    wait (signs_taken == takes_before + 2);
    flush_now(4);
    repeat (4) @(posedge clk);
    build_status();
    check_sign(1, 1, "first SIGN after the flush");
    build_warm_up();
    check_sign(1, 1, "interval after the flush");
    run_until_drained();

    // The model runs ahead of the design, so the pattern stays open in it until the flush
    model.start_mode(200, pattern_id++, 2, MODE_SIGN, 16);
    for (int i = 0; i < 200; i++) model.shift();
    check_sign(1, 1, "queued behind the flushed load");
    producing = 1;
    wait (pulses_seen >= model.built_pulses - 200 + 30);
    flush_now(6);
    repeat (4) @(posedge clk);
    build_status();
    check_sign(0, 1, "first SIGN after the second flush");
    run_until_drained();
    end_test();
  endtask

  // CLEAR clears the counts but leaves the signature and the void flag
  task automatic test_sign_and_clear();
    begin_test("sign_and_clear");
    set_chain_length(3);
    build_opening();
    build_sign_launch(10, 1, MODE_SIGN, 16);
    check_sign(1, 1, "failing before the CLEAR", 0);
    model.abort_command();
    check_sign(1, 1, "void before the CLEAR");
    build_status();
    model.cfg(REG_CLEAR, 0);
    build_status();
    build_warm_up();
    check_sign(0, 0, "reopening");
    build_sign_launch(10, 1, MODE_SIGN, 16);
    model.cfg(REG_CLEAR, 0);
    build_sign_launch(10, 2, MODE_SIGN_UNMASKED, 16);
    check_sign(1, 1, "across a CLEAR");
    model.abort_command();
    model.cfg(REG_CLEAR, 0);
    check_sign(1, 1, "void across a CLEAR");

    // A compare failure first keeps the first failure a pattern
    model.fail_rate = 1;
    build_load(8, 1, 1, 16);
    model.fail_rate = 8;
    model.launch(1);
    build_load(8, 1, 1, 16);
    model.launch(1);
    check_sign(1, 1, "failing after a compare failure", 0);
    build_status();
    run_until_drained();
    end_test();
  endtask

  task automatic test_sign_counts_saturate();
    begin_test("sign_counts_saturate");
    set_chain_length(2);
    check_sign(0, 0, "opening interval");
    model.cfg(REG_CLEAR, 0);
    for (int i = 0; i < 260; i++) begin
      void'(model.sign(1, i % 3 == 0, sig_id, 0));
      sig_id = (sig_id + 1) % 65536;
      model.abort_command();
      void'(model.sign(1, i % 5 == 0, sig_id));
      sig_id = (sig_id + 1) % 65536;
    end
    build_status();
    run_until_drained();
    $display("[%0d] %s: %0d failing and %0d void checks, counted as %0d and %0d", now(), test_name,
             260, 260, model.failing_signs, model.void_count);
    end_test();
  endtask

  // Random loads in every mode with SIGNs between and inside patterns
  task automatic test_random_signs();
    for (int round = 0; round < 6; round++) begin
      begin_test($sformatf("random_signs_%0d", round));
      set_chain_length(1 + $urandom_range(MAX_LEN - 1));
      build_warm_up();
      check_sign(0, $urandom_range(1), "opening interval");
      for (int p = 0; p < 12; p++) begin
        int length;
        int divider;
        int chain_count;
        int packet;
        int bad_at;
        int sign_at;
        resp_mode_e mode;
        length = chain_len + $urandom_range(24);
        divider = 1 + $urandom_range(4);
        chain_count = $urandom_range(17);
        packet = $urandom_range(9);
        mode = resp_mode_e'(($urandom_range(4) == 0) ? $urandom_range(1) : 2 + $urandom_range(1));
        bad_at = ($urandom_range(9) == 0) ? $urandom_range(length) : -1;
        sign_at = ($urandom_range(5) == 0) ? $urandom_range(length - 1) : -1;
        model.start_mode(length, pattern_id++, divider, mode, chain_count);
        for (int i = 0; i < length; i++) begin
          if (i == bad_at) begin
            if ($urandom_range(1) == 0) model.end_packet(0);
            else model.abort_command();
          end
          if (i == sign_at) begin
            void'(model.sign($urandom_range(1), $urandom_range(1), sig_id, $urandom_range(3) != 0));
            sig_id = (sig_id + 1) % 65536;
          end
          model.shift(($urandom_range(15) == 0) ? $urandom_range(20) : 0);
          if ((packet != 0) && ((i + 1) % packet == 0) && (i + 1 < length)) model.end_packet(1);
        end
        model.end_packet($urandom_range(15) != 0);
        model.launch(1 + $urandom_range(2));
        case ($urandom_range(9))
          0: build_status();
          1: model.cfg(REG_CLEAR, 0);
          2: model.unload($urandom_range(6), $urandom_range(17), 1 + $urandom_range(3));
          3: model.abort_command();
          4, 5, 6: begin
            void'(model.sign($urandom_range(3) != 0, $urandom_range(3) != 0, sig_id,
                             $urandom_range(2) != 0, $urandom_range(1) ? 0 : $urandom_range(6)));
            sig_id = (sig_id + 1) % 65536;
          end
          default: ;
        endcase
      end
      check_sign(1, 1, "closing");
      build_status();
      consumer_pause = $urandom_range(1);
      producing = 1;
      repeat (200) @(posedge clk);
      consumer_pause = 0;
      run_until_drained();
      $display("[%0d] %s: %0d SIGNs so far: %0d pass, %0d fail, %0d void, %0d unchecked", now(),
               test_name, model.signs, outcome(SIGN_PASS), outcome(SIGN_FAIL), outcome(SIGN_VOID),
               outcome(SIGN_UNCHECKED));
      end_test();
    end
  endtask

  function automatic int outcome(sign_code_e code);
    return model.sign_outcomes.exists(code) ? model.sign_outcomes[code] : 0;
  endfunction

  // Status answers inside a stall

  // Push the stream up to one query, hold back what follows and check the query's answer
  task automatic answer_in_stall(int serial, int query_tag, output int stalls);
    int waited;
    answer_tag = query_tag;
    answer_take_edge = -1;
    answer_offer_edge = -1;
    answer_words = 0;
    answer_held = 0;
    answer_stalls = -1;
    word_hold = $urandom_range(60, 5);
    word_hold_on = 1;
    producing = 1;
    wait (last_pushed_serial >= serial);
    producing = 0;
    for (waited = 0; (answer_words < 5) && (waited < 2000); waited++) @(posedge clk);
    stalls = answer_stalls;
    answer_tag = -1;
    if (answer_words < 5) begin
      error($sformatf("answer to query %0d has %0d of its 5 words after %0d cycles", query_tag,
                      answer_words, waited));
      return;
    end

    // Check the hold, the count against the pins and that the wait itself counted stalls
    if (answer_shortest_hold < 5) begin
      error($sformatf("a word of the answer was held for %0d cycles only", answer_shortest_hold));
    end
    if ((stalls < answer_least) || (stalls > answer_most)) begin
      error($sformatf(
            "stall count %0d, but the pins show %0d empty slots at the take and %0d at the header",
            stalls, answer_least, answer_most));
    end
    if (answer_slots_at_take <= answer_most) error("no stall counted while the answer waited");
    $display("[%0d] %s: query %0d taken at %0d, header offered at %0d, stall count %0d", now(),
             test_name, query_tag, answer_take_edge, answer_offer_edge, stalls);
    $display("[%0d] %s: pins show %0d to %0d empty slots there and %0d as word 2 was taken", now(),
             test_name, answer_least, answer_most, answer_slots_at_take);
  endtask

  // A pattern stalls because its later data is held back, and two queries are answered while it
  // stalls, each word held for 5 to 60 cycles
  task automatic test_status_in_stall();
    int dividers[2] = '{1, 3};
    foreach (dividers[d]) begin
      for (int round = 0; round < 3; round++) begin
        int length;
        int fed;
        int first_serial;
        int first_tag;
        int first_stalls;
        int second_serial;
        int second_tag;
        int second_stalls;
        begin_test($sformatf("status_in_stall_div%0d_%0d", dividers[d], round));
        set_chain_length(3);
        build_warm_up();
        model.cfg(REG_CLEAR, 0);
        run_until_drained();

        // Queue part of a pattern, a query that waits until the pattern stalls, a second query,
        // and the rest of the pattern
        length = 40 + $urandom_range(20);
        fed = 16 + $urandom_range(12);
        model.fail_rate = 3;
        model.start(length, pattern_id++, dividers[d], 1, 16);
        for (int i = 0; i < fed; i++) model.shift();
        if (round != 1) model.end_packet(1);
        first_tag = tag;
        build_status();
        model.stream[$].delay = (QUEUE_DEPTH + 4) * dividers[d] + $urandom_range(40);
        first_serial = model.serial - 1;
        second_tag = tag;
        build_status();
        second_serial = model.serial - 1;
        for (int i = fed; i < length; i++) model.shift();
        model.fail_rate = 8;
        model.end_packet(1);
        model.launch(1);
        build_status();

        // Answer both queries while the pattern stalls
        answer_in_stall(first_serial, first_tag, first_stalls);
        repeat (10 + $urandom_range(50)) @(posedge clk);
        answer_in_stall(second_serial, second_tag, second_stalls);
        if (second_stalls <= first_stalls) begin
          error($sformatf("second stall count %0d not above the first, %0d", second_stalls,
                          first_stalls));
        end

        // Release the rest of the pattern
        word_hold_on = 0;
        run_until_drained();
        end_test();
      end
    end
  endtask

  // Sequence
  initial begin
    for (int c = 0; c < CHANS; c++) chains[c] = chain_t'($urandom);
    cmd_valid = 1'b0;
    cmd_fill  = '0;
    rsp_ready = 1'b0;
    cc_ack    = 1'b0;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);

    // WRSTN has been low since time zero, which may have given no falling edge
    wrapper_wir = '0;
    wrapper_dr  = '0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    if (errors != 0) begin
      tests_failed++;
      $display("[%0d] setup: FAIL with %0d errors", now(), errors);
    end

    test_lengths_and_dividers();
    test_stalls();
    test_first_pulse_hold();
    test_hold_across_pause();
    test_packed_entries();
    test_end_between_entries();
    test_held_slots();
    test_commit_order();
    test_aborts();
    test_launches();
    test_common_registers();
    test_answers_with_full_queue();
    test_flush();
    test_core_reset();
    test_wrapper_operations();
    test_wrapper_with_shift();
    test_wrap_behind_shift();
    test_wrapper_resets();
    test_random_mix();
    test_misr_example();
    test_sign_modes();
    test_void_events();
    test_sign_and_clear();
    test_sign_counts_saturate();
    test_random_signs();
    test_status_in_stall();

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
