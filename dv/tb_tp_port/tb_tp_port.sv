// Tester port testbench

`timescale 1ns / 1ps

module tb_tp_port;

  import ctm_pkg::*;

  localparam real TP_HALF = 1.666;
  localparam real NET_HALF = 0.833;
  localparam int unsigned SKID_WORDS = 4;
  localparam int unsigned WINDOW_CYCLES = 2000;
  localparam int unsigned WARMUP_CYCLES = 200;
  localparam int unsigned DRAIN_CYCLES = 400;
  localparam int unsigned RESPONSE_MIN = 3;
  localparam int unsigned RESPONSE_MAX = 8;
  localparam int unsigned WATCHDOG_NET_CYCLES = 3_000_000;
  localparam int unsigned REPORT_LIMIT = 8;
  localparam int unsigned QUIET_EDGES = 1;
  localparam int unsigned CUT_OFFSETS = 8;

  // Clocks and resets
  logic tp_clk = 1'b0;
  logic net_clk = 1'b0;
  logic tp_rst_n = 1'b1;
  logic net_rst_n = 1'b1;
  logic tam_en = 1'b0;
  real  tp_half = TP_HALF;
  bit   tp_pause = 1'b0;

  always begin
    #(tp_half);
    if (!tp_clk && tp_pause) wait (!tp_pause);
    tp_clk = ~tp_clk;
  end

  always #(NET_HALF) net_clk = ~net_clk;

  // Ingress
  logic tp_valid = 1'b0;
  tp_word_t tp_data = '0;
  logic tp_stop;
  logic in_valid;
  word_t in_data;
  logic in_ready = 1'b0;
  logic in_cut;
  logic [15:0] overflow_count;

  ctm_tp_ingress u_ingress (
      .test_mode_i(1'b0),
      .tp_clk_i        (tp_clk),
      .tp_rst_ni       (tp_rst_n),
      .tp_valid_i      (tp_valid),
      .tp_data_i       (tp_data),
      .tp_stop_o       (tp_stop),
      .net_clk_i       (net_clk),
      .net_rst_ni      (net_rst_n),
      .tam_en_i        (tam_en),
      .out_valid_o     (in_valid),
      .out_data_o      (in_data),
      .out_ready_i     (in_ready),
      .out_cut_o       (in_cut),
      .overflow_count_o(overflow_count)
  );

  // Egress
  logic eg_valid = 1'b0;
  word_t eg_data = '0;
  logic eg_last = 1'b0;
  logic eg_ready;
  logic tp_out_valid;
  tp_word_t tp_out_data;
  logic [15:0] lost_count;

  ctm_tp_egress u_egress (
      .test_mode_i(1'b0),
      .net_clk_i     (net_clk),
      .net_rst_ni    (net_rst_n),
      .in_valid_i    (eg_valid),
      .in_data_i     (eg_data),
      .in_last_i     (eg_last),
      .in_ready_o    (eg_ready),
      .tp_clk_i      (tp_clk),
      .tp_rst_ni     (tp_rst_n),
      .tp_out_valid_o(tp_out_valid),
      .tp_out_data_o (tp_out_data),
      .lost_count_o  (lost_count)
  );

  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("[tp_port] pass: %s", what);
    end else begin
      failed++;
      $display("[tp_port] FAIL: %s", what);
    end
  endfunction

  // Tester model for the ingress: word n carries 2n in its low half and 2n+1 in its high half.
  // It follows the skid rule exactly, or ignores tp_stop_o when told to.

  bit tester_on = 1'b0;
  bit ignore_stop = 1'b0;
  bit probe_after_reset = 1'b0;
  int unsigned tester_rate = 100;
  bit stop_run = 1'b1;
  int unsigned budget = 0;
  int unsigned next_word = 0;
  int unsigned presented = 0;
  bit waiting_guaranteed = 1'b0;
  int dropped_probe = -1;
  int first_guaranteed = -1;
  int unsigned skid_used_max = 0;
  int unsigned skid_used = 0;

  always @(negedge tp_clk or negedge tp_rst_n) begin
    if (!tp_rst_n) begin
      tp_valid <= 1'b0;
      stop_run = 1'b1;
      budget = SKID_WORDS;
      skid_used = 0;
    end else begin
      bit allowed;
      bit offer;
      allowed = ignore_stop || !stop_run || (budget > 0);
      offer   = probe_after_reset || (tester_on && allowed && ($urandom_range(99) < tester_rate));
      if (offer) begin
        tp_valid <= 1'b1;
        tp_data  <= {32'(2 * next_word + 1), 32'(2 * next_word)};
        if (!stop_run && waiting_guaranteed) begin
          first_guaranteed   = int'(next_word);
          waiting_guaranteed = 1'b0;
        end
        if (stop_run && budget > 0) begin
          budget--;
          skid_used++;
          if (skid_used > skid_used_max) skid_used_max = skid_used;
        end
        next_word++;
        presented++;
        probe_after_reset = 1'b0;
      end else begin
        tp_valid <= 1'b0;
      end

      // Sample the stop that the tester will see at the coming edge
      if (tp_stop && !stop_run) begin
        stop_run = 1'b1;
        budget = SKID_WORDS;
        skid_used = 0;
      end else if (!tp_stop) begin
        stop_run = 1'b0;
      end
    end
  end

  // Framer side of the ingress

  int unsigned ingress_ready_rate = 100;
  longint expect_next = 0;
  bit disrupted = 1'b0;
  bit gaps_allowed = 1'b0;
  int unsigned restore_word = 0;
  int unsigned delivered = 0;
  int unsigned ingress_errors = 0;
  int unsigned cuts = 0;
  int unsigned window_words = 0;

  function automatic void ingress_error(input string what);
    ingress_errors++;
    if (ingress_errors <= REPORT_LIMIT) $display("[tp_port] ingress: %s at %t", what, $realtime);
  endfunction

  always @(posedge net_clk) begin
    if (in_cut) cuts++;
    if (in_cut) disrupted = 1'b1;
    if (in_valid && in_ready) begin
      longint value;
      value = longint'(in_data);
      delivered++;
      if (dropped_probe >= 0 && value / 2 == dropped_probe) begin
        ingress_error($sformatf(
                      "word %0d from the first cycle after a tester reset delivered", value));
      end
      if (disrupted) begin
        if (value % 2 != 0)
          ingress_error($sformatf("first word %0d after a cut is a high half", value));
        if (value / 2 < restore_word) begin
          ingress_error($sformatf(
                        "stale word %0d after a cut, restored at word %0d", value, restore_word));
        end
        if (first_guaranteed >= 0 && value / 2 > first_guaranteed) begin
          ingress_error($sformatf(
                        "words from %0d to %0d lost after restoring", first_guaranteed, value / 2));
        end
        disrupted = 1'b0;
      end else if (value != expect_next) begin
        if (!(gaps_allowed && value > expect_next)) begin
          ingress_error($sformatf("word %0d, expected %0d", value, expect_next));
        end
      end
      expect_next = value + 1;
    end
    if (in_cut && in_valid) ingress_error("word offered with the cut");
    in_ready <= $urandom_range(99) < ingress_ready_rate;
  end

  // Tester words under a network reset

  // A network reset moves the words not yet presented to a cut list. Only a prefix of it may be
  // presented before the quiet edge, and after that the next word must head a new response.

  typedef enum logic [1:0] {
    CUT_NONE,
    CUT_OPEN
  } cut_state_e;

  bit cut_check = 1'b0;
  cut_state_e cut_state = CUT_NONE;
  tp_word_t sent_words[$];
  int unsigned sent_response[$];
  int unsigned sent_index[$];
  word_t pending_low = '0;
  bit pending_half = 1'b0;
  int unsigned pending_index = 0;
  tp_word_t cut_words[$];
  int unsigned cut_response[$];
  int unsigned cut_edges = 0;
  int unsigned cut_shown = 0;
  int unsigned cut_shown_last_edge = 0;
  int unsigned cut_target = 0;
  int unsigned cut_target_shown = 0;
  int unsigned resume_edges = 0;
  int unsigned cut_errors = 0;
  int unsigned ready_in_reset = 0;
  int unsigned words_checked = 0;
  realtime last_tp_edge = 0.0;

  function automatic void cut_error(input string what);
    cut_errors++;
    if (cut_errors <= REPORT_LIMIT) $display("[tp_port] cut: %s at %t", what, $realtime);
  endfunction

  // Pair accepted words into tester words, padding an odd response with an idle high half
  function automatic void record_sent(input word_t data, input bit last, input word_t response);
    if (!pending_half) begin
      pending_low  = data;
      pending_half = 1'b1;
      if (!last) return;
      data = '0;
    end
    sent_words.push_back({data, pending_low});
    sent_response.push_back(response);
    sent_index.push_back(pending_index);
    pending_half  = 1'b0;
    pending_index = last ? 0 : pending_index + 1;
  endfunction

  // Move the unseen words to the cut list and drop a lone low half
  always @(negedge net_rst_n) begin
    if (cut_check) begin
      cut_words = sent_words;
      cut_response = sent_response;
      sent_words.delete();
      sent_response.delete();
      sent_index.delete();
      pending_half = 1'b0;
      pending_index = 0;
      cut_state = CUT_OPEN;
      cut_edges = 0;
      cut_shown = 0;
      cut_shown_last_edge = 0;
    end
  end

  always @(posedge net_clk) begin
    if (!net_rst_n && eg_ready) ready_in_reset++;
  end

  always @(posedge tp_clk) begin
    last_tp_edge = $realtime;
    if (cut_state == CUT_OPEN) cut_edges++;
  end

  always @(negedge tp_clk) begin
    if (cut_check && tp_out_valid !== 1'b1 && tp_out_data !== '0) begin
      cut_error($sformatf("data %h without valid", tp_out_data));
    end
    if (cut_check && tp_out_valid === 1'b1) begin
      words_checked++;
      if (cut_state == CUT_OPEN && cut_edges < QUIET_EDGES && cut_words.size() != 0 &&
          tp_out_data == cut_words[0]) begin
        if (cut_response[0] == cut_target) cut_target_shown++;
        void'(cut_words.pop_front());
        void'(cut_response.pop_front());
        cut_shown++;
        cut_shown_last_edge = cut_edges;
      end else if (cut_state == CUT_OPEN) begin
        if (sent_words.size() != 0 && sent_index[0] == 0 && tp_out_data == sent_words[0]) begin
          void'(sent_words.pop_front());
          void'(sent_response.pop_front());
          void'(sent_index.pop_front());
          resume_edges = cut_edges;
          cut_words.delete();
          cut_response.delete();
          cut_state = CUT_NONE;
        end else if (cut_edges >= QUIET_EDGES) begin
          cut_error($sformatf(
                    "word %h presented after edge %0d of the reset, before a new header",
                    tp_out_data,
                    cut_edges
                    ));
        end else begin
          cut_error($sformatf(
                    "word %h after edge %0d of the reset is not the next word %h of the cut",
                    tp_out_data,
                    cut_edges,
                    cut_words.size() != 0 ? cut_words[0] : tp_word_t'('x)
                    ));
        end
      end else if (sent_words.size() == 0) begin
        cut_error($sformatf("word %h presented with no word sent", tp_out_data));
      end else begin
        if (sent_response[0] == cut_target) cut_target_shown++;
        if (tp_out_data != sent_words[0]) begin
          cut_error($sformatf(
                    "word %h of response %0d, expected %h",
                    tp_out_data,
                    sent_response[0],
                    sent_words[0]
                    ));
        end
        void'(sent_words.pop_front());
        void'(sent_response.pop_front());
        void'(sent_index.pop_front());
      end
    end
  end

  // Response source for the egress: header, the response id, more payload, and a closing word

  typedef word_t response_t[$];

  bit source_on = 1'b0;
  bit even_only = 1'b0;
  int unsigned fixed_length = 0;
  int unsigned source_rate = 100;
  int unsigned next_response = 1;
  word_t current[$];
  int unsigned current_index = 0;
  response_t expected[$];
  int unsigned accepted = 0;
  int unsigned ready_low_cycles = 0;
  int unsigned window_not_ready = 0;

  function automatic void build_response();
    int unsigned length;
    int unsigned payload;
    length = RESPONSE_MIN + $urandom_range(RESPONSE_MAX - RESPONSE_MIN);
    if (even_only && length % 2 != 0) length++;
    if (length > RESPONSE_MAX) length = RESPONSE_MAX;
    if (fixed_length != 0) length = fixed_length;
    payload = length - 2;
    current.delete();
    current.push_back(make_hdr(PKT_STATUS_RSP, 4'h0, 16'(payload)));
    current.push_back(word_t'(next_response));
    for (int i = 1; i < payload; i++) current.push_back({8'(i), 24'(next_response)});
    current.push_back(~word_t'(next_response));
    next_response++;
    current_index = 0;
  endfunction

  always @(posedge net_clk or negedge net_rst_n) begin
    if (!net_rst_n) begin
      // The upstream is reset too, so its response is gone; offer a new one at once
      if (source_on) begin
        build_response();
        eg_valid <= 1'b1;
        eg_data  <= current[0];
        eg_last  <= 1'b0;
      end
    end else begin
      if (!eg_ready) ready_low_cycles++;
      if (eg_valid && eg_ready) begin
        if (cut_check) record_sent(eg_data, eg_last, current[1]);
        current_index++;
        if (current_index == current.size()) begin
          expected.push_back(current);
          accepted++;
          current.delete();
        end
      end
      if (current.size() == 0 && source_on) build_response();
      if (current.size() != 0 && (eg_valid && !eg_ready || $urandom_range(99) < source_rate)) begin
        eg_valid <= 1'b1;
        eg_data  <= current[current_index];
        eg_last  <= current_index == current.size() - 1;
      end else begin
        eg_valid <= 1'b0;
      end
    end
  end

  // Tester side of the egress. It takes a word at each rising edge of tp_clk_i, as the tester
  // does, so a word that a tester reset withdraws before that edge is never taken.

  word_t parse[$];
  int parse_length = -1;
  bit skips_allowed = 1'b0;
  bit resync_pending = 1'b0;
  int unsigned received = 0;
  int unsigned skipped = 0;
  int unsigned egress_errors = 0;
  int unsigned tp_window_valid = 0;
  int unsigned first_after_reset = 0;
  word_t watched = '0;
  bit watched_taken = 1'b0;

  function automatic void egress_error(input string what);
    egress_errors++;
    if (egress_errors <= REPORT_LIMIT) $display("[tp_port] egress: %s at %t", what, $realtime);
  endfunction

  function automatic void parser_reset();
    parse.delete();
    parse_length = -1;
  endfunction

  function automatic void finish_response();
    word_t id;
    id = parse[1];
    while (expected.size() != 0 && expected[0][1] < id) begin
      if (!skips_allowed) egress_error($sformatf("response %0d lost", expected[0][1]));
      skipped++;
      void'(expected.pop_front());
    end
    if (expected.size() == 0 || expected[0][1] != id) begin
      egress_error($sformatf("response %0d not expected", id));
    end else begin
      if (expected[0] != parse) egress_error($sformatf("response %0d corrupted", id));
      void'(expected.pop_front());
      received++;
      if (id == watched) watched_taken = 1'b1;
    end
    parser_reset();
  endfunction

  function automatic void take_half(input word_t half, input bit low);
    if (parse_length < 0) begin
      if (!low) begin
        if (half != '0) egress_error($sformatf("pad word %h is not zero", half));
        return;
      end
      if (!hdr_ok(half) || half[31:28] != PKT_STATUS_RSP) begin
        egress_error($sformatf("word %h at a response start is not a header", half));
        return;
      end
      parse.push_back(half);
      parse_length = 2 + int'(half[15:0]);
    end else begin
      parse.push_back(half);
    end
    if (parse.size() == parse_length) finish_response();
  endfunction

  // Take the word first, so that a word presented before a network reset is parsed before the
  // resynchronization drops it
  always @(posedge tp_clk) begin
    if (!cut_check) begin
      if (tp_out_valid) begin
        if (first_after_reset == 1) begin
          if (!hdr_ok(tp_out_data[31:0])) egress_error("first word after the tester reset");
          first_after_reset = 2;
        end
        take_half(tp_out_data[31:0], 1'b1);
        take_half(tp_out_data[63:32], 1'b0);
      end else if (tp_out_data != '0) begin
        egress_error("data without valid is not idle");
      end
    end
    if (resync_pending) begin
      parser_reset();
      expected.delete();
      accepted = 0;
      received = 0;
      skipped = 0;
      resync_pending = 1'b0;
    end
  end

  always @(negedge tp_rst_n) parser_reset();

  // Phase helpers

  task automatic net_cycles(input int unsigned n);
    repeat (n) @(posedge net_clk);
  endtask

  task automatic tp_cycles(input int unsigned n);
    repeat (n) @(posedge tp_clk);
  endtask

  task automatic mark_restored();
    restore_word = next_word;
    first_guaranteed = -1;
    waiting_guaranteed = 1'b1;
  endtask

  // Stop both sources and let everything drain
  task automatic drain();
    tester_on = 1'b0;
    source_on = 1'b0;
    ingress_ready_rate = 100;
    tp_cycles(4);
    wait (current.size() == 0);
    net_cycles(DRAIN_CYCLES);
  endtask

  task automatic tester_reset(input int unsigned cycles, input bit probe);
    @(negedge tp_clk);
    #(tp_half * 0.5);
    tp_rst_n = 1'b0;
    skips_allowed = 1'b1;
    tp_cycles(cycles);
    #0.05;
    tp_rst_n = 1'b1;
    mark_restored();
    first_after_reset = 1;
    probe_after_reset = probe;
    if (probe) dropped_probe = int'(next_word);
  endtask

  task automatic network_reset(input int unsigned cycles);
    #($urandom_range(700, 100) * 0.001 * NET_HALF);
    net_rst_n = 1'b0;
    disrupted = 1'b1;
    resync_pending = 1'b1;
    net_cycles(cycles);
    #0.05;
    net_rst_n = 1'b1;
    mark_restored();
    probe_after_reset = 1'b1;
  endtask

  // Wait for the header of a response on the tester output, then reset the network at a time
  // from that edge given in tester periods
  task automatic cut_response_at(input int offset, input real delay_periods);
    realtime header_edge;
    real period;
    int unsigned reset_cycles;
    int unsigned waited;
    int unsigned length;
    period = 2.0 * tp_half;
    length = fixed_length;
    do begin
      @(posedge tp_clk);
      #0.001;
    end while (!(tp_out_valid === 1'b1 && cut_state == CUT_NONE && sent_words.size() != 0 &&
                 sent_index[0] == 0 && tp_out_data == sent_words[0]));
    header_edge = last_tp_edge;
    cut_target = sent_response[0];
    cut_target_shown = 0;
    #(header_edge + delay_periods * period - $realtime);

    net_rst_n = 1'b0;
    disrupted = 1'b1;
    reset_cycles = 4 + $urandom_range(12);
    net_cycles(reset_cycles);
    #0.05;
    net_rst_n = 1'b1;
    mark_restored();
    probe_after_reset = 1'b1;

    waited = 0;
    while (cut_state != CUT_NONE && waited < 600) begin
      @(posedge net_clk);
      waited++;
    end
    $display("[tp_port] cut %0d: reset %0.3f tester periods after the header edge", offset,
             delay_periods);
    $display("[tp_port]   %0d of %0d words of response %0d seen, %0d sampled after the reset",
             cut_target_shown, (length + 1) / 2, cut_target, cut_shown);
    if (cut_shown != 0) begin
      $display("[tp_port]   last word of the cut after edge %0d", cut_shown_last_edge);
    end
    $display("[tp_port]   next header after edge %0d", resume_edges);
    check(cut_state == CUT_NONE, $sformatf("cut %0d: output resumes with a new header", offset));
    net_cycles(200 + $urandom_range(200));
  endtask

  // Reset the tester port between the edge that presents a chosen word of a response and the edge
  // that would take it, 200 ps after the first or 100 ps before the second. The receiver then
  // holds only the words ahead of it, so the response is lost with every response still waiting.
  // The lost count must grow by the responses that the egress accepted and the receiver did not
  // take whole.
  task automatic tester_reset_at_word(input int unsigned length, input int unsigned word,
                                      input bit before_taking);
    int unsigned words;
    int unsigned held;
    int unsigned lost_before;
    int unsigned accepted_before;
    int unsigned received_before;
    int unsigned lost_grown;
    int unsigned lost_expected;
    word_t target;
    real delay;
    string place;

    // Start from an empty port and stream responses of the given length
    drain();
    lost_before = lost_count;
    accepted_before = accepted;
    received_before = received;
    words = (length + 1) / 2;
    fixed_length = length;
    source_on = 1'b1;
    source_rate = 100;
    net_cycles(300);

    // Find the edge that presents the word
    do begin
      @(posedge tp_clk);
      #0.001;
    end while (!(tp_out_valid === 1'b1 && parse.size() == 2 * word &&
                 (word != 0 || hdr_ok(tp_out_data[31:0])) &&
                 (word == 0 || parse_length == int'(length))));
    target = word == 0 ? tp_out_data[63:32] : parse[1];
    watched = target;
    watched_taken = 1'b0;

    // Reset the port before the taking edge
    delay = before_taking ? 2.0 * tp_half - 0.1 : 0.2;
    place = before_taking ? "100 ps before the edge taking" : "200 ps after the edge presenting";
    #(delay - 0.001);
    held = parse.size() / 2;
    tp_rst_n = 1'b0;
    tp_cycles(6);
    #0.05;
    tp_rst_n = 1'b1;
    mark_restored();
    first_after_reset = 1;

    // Stream on, then drain and compare the lost count with the receiver
    net_cycles(400);
    drain();
    lost_grown = int'(lost_count) - lost_before;
    lost_expected = (accepted - accepted_before) - (received - received_before);
    $display("[tp_port] tester reset %s word %0d of %0d, response %0d of %0d words", place, word,
             words, target, length);
    $display("[tp_port]   %0d words of it held, %0d responses accepted, %0d taken whole", held,
             accepted - accepted_before, received - received_before);
    check(held == word && !watched_taken && expected.size() == 0, $sformatf(
          "reset %s word %0d of %0d (length %0d): response %0d not taken whole", place, word, words,
          length, target));
    check(lost_grown == lost_expected, $sformatf(
          "reset %s word %0d of %0d (length %0d): lost count grew by %0d, %0d expected", place,
          word, words, length, lost_grown, lost_expected));
  endtask

  // Overflow count watch: it never falls outside a network reset, and holds its expected value
  // while overflow_hold is set

  bit overflow_hold = 1'b0;
  logic [15:0] overflow_expected = '0;
  logic [15:0] overflow_last = '0;
  int unsigned overflow_errors = 0;

  function automatic void overflow_error(input string what);
    overflow_errors++;
    if (overflow_errors <= REPORT_LIMIT) $display("[tp_port] overflow: %s at %t", what, $realtime);
  endfunction

  always @(posedge net_clk) begin
    if (net_rst_n) begin
      if (overflow_count < overflow_last) begin
        overflow_error($sformatf("count fell from %0d to %0d", overflow_last, overflow_count));
      end
      if (overflow_hold && overflow_count != overflow_expected) begin
        overflow_error($sformatf("count %0d, expected %0d", overflow_count, overflow_expected));
      end
    end
    overflow_last = net_rst_n ? overflow_count : '0;
  end

  // Present words while ignoring tp_stop_o, then return the words dropped as overflow
  task automatic overflow_burst(input int unsigned cycles, output int unsigned dropped);
    int unsigned start_presented;
    int unsigned start_delivered;
    start_presented = presented;
    start_delivered = delivered;
    gaps_allowed = 1'b1;
    ignore_stop = 1'b1;
    tester_on = 1'b1;
    ingress_ready_rate = 20;
    net_cycles(cycles);
    drain();
    ignore_stop = 1'b0;
    gaps_allowed = 1'b0;
    dropped = (presented - start_presented) - (delivered - start_delivered) / 2;
  endtask

  // Watchdog
  initial begin
    net_cycles(WATCHDOG_NET_CYCLES);
    $display("[tp_port] watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  // Phases

  initial begin
    int unsigned start_cuts;
    int unsigned phase_presented;
    int unsigned phase_delivered;
    int unsigned stop_seen;

    // Power up
    #0.1;
    tp_rst_n  = 1'b0;
    net_rst_n = 1'b0;
    net_cycles(10);
    #0.05;
    net_rst_n = 1'b1;
    tp_cycles(2);
    #0.05;
    tp_rst_n = 1'b1;
    @(posedge net_clk);
    tam_en <= 1'b1;
    mark_restored();
    disrupted = 1'b1;
    tp_cycles(10);
    check(!tp_stop && overflow_count == 0 && lost_count == 0, "port opens after reset");

    // Full rate: a word every tester clock, exactly twice that on the network side
    $display("[tp_port] full rate");
    even_only = 1'b1;
    tester_on = 1'b1;
    source_on = 1'b1;
    net_cycles(WARMUP_CYCLES);
    stop_seen = 0;
    fork
      repeat (WINDOW_CYCLES) begin
        @(posedge net_clk);
        if (tp_stop) stop_seen++;
        if (in_valid && in_ready) window_words++;
        if (!eg_ready) window_not_ready++;
      end
      repeat (WINDOW_CYCLES / 2) begin
        @(negedge tp_clk);
        if (tp_out_valid) tp_window_valid++;
      end
    join
    check(window_words == WINDOW_CYCLES, $sformatf(
          "ingress delivers %0d words in %0d network cycles", window_words, WINDOW_CYCLES));
    check(stop_seen == 0, "tp_stop_o stays low at full rate");
    check(window_not_ready == 0, $sformatf(
          "egress ready in every cycle (%0d not ready)", window_not_ready));
    check(tp_window_valid == WINDOW_CYCLES / 2, $sformatf(
          "egress presents %0d words in %0d tester clocks", tp_window_valid, WINDOW_CYCLES / 2));
    even_only = 1'b0;

    // A faster tester and a stalling framer: stop with the exact skid
    $display("[tp_port] stop and skid");
    tp_half = 1.55;
    ingress_ready_rate = 35;
    source_rate = 70;
    net_cycles(20000);
    ingress_ready_rate = 100;
    net_cycles(3000);
    ingress_ready_rate = 10;
    net_cycles(6000);
    drain();
    check(skid_used_max == SKID_WORDS, $sformatf(
          "tester used %0d skid words after a stop", skid_used_max));
    check(overflow_count == 0, "no overflow with the skid allowance");
    check(ingress_errors == 0 && delivered == 2 * presented, $sformatf(
          "ingress delivered all %0d words in order", delivered));
    check(egress_errors == 0 && expected.size() == 0 && lost_count == 0, $sformatf(
          "egress delivered %0d responses intact", received));

    // Tester clock paused mid-stream
    $display("[tp_port] tester clock pause");
    tp_half = 1.72;
    tester_on = 1'b1;
    source_on = 1'b1;
    ingress_ready_rate = 80;
    net_cycles(1500);
    ready_low_cycles = 0;
    tp_pause = 1'b1;
    net_cycles(600);
    check(ready_low_cycles > 500, "egress backpressures while the tester clock is paused");
    tp_pause = 1'b0;
    net_cycles(1500);
    drain();
    check(ingress_errors == 0 && delivered == 2 * presented,
          "ingress loses nothing across a pause");
    check(egress_errors == 0 && expected.size() == 0 && lost_count == 0,
          "egress loses nothing across a pause");

    // TAM disable mid-stream
    $display("[tp_port] TAM disable");
    tp_half = TP_HALF * 1.013;
    start_cuts = cuts;
    tester_on = 1'b1;
    source_on = 1'b1;
    for (int round = 0; round < 4; round++) begin
      ingress_ready_rate = 50 + 15 * round;
      net_cycles(700 + $urandom_range(300));
      tam_en <= 1'b0;
      net_cycles(60 + $urandom_range(40));
      tam_en <= 1'b1;
      mark_restored();
    end
    net_cycles(800);
    drain();
    check(cuts - start_cuts == 4, $sformatf("%0d cuts for 4 disables", cuts - start_cuts));
    check(ingress_errors == 0 && overflow_count == 0,
          "cut follows the delivered words, no stale word after it");

    // Tester reset alone in mid-traffic, with a word offered in the first cycle after it
    $display("[tp_port] tester reset");
    start_cuts = cuts;
    tester_on = 1'b1;
    source_on = 1'b1;
    ingress_ready_rate = 70;
    source_rate = 100;
    for (int round = 0; round < 6; round++) begin
      net_cycles(400 + $urandom_range(400));
      tester_reset(3 + $urandom_range(8), 1'b1);
      net_cycles(200);
      check(ingress_errors == 0, $sformatf("tester reset %0d: ingress stream", round));
    end
    net_cycles(600);
    drain();
    check(cuts - start_cuts == 6, $sformatf("%0d cuts for 6 tester resets", cuts - start_cuts));
    check(overflow_count == 0, "dropped words are not counted as overflow");
    check(egress_errors == 0, "egress resumes at a header after every tester reset");
    check(lost_count == 16'(accepted - received), $sformatf(
          "lost count %0d, %0d accepted and %0d received", lost_count, accepted, received));
    check(skipped != 0, $sformatf("%0d responses lost to tester resets", skipped));

    // Tester reset at each word of a response, against the words that the receiver took
    $display("[tp_port] tester reset at each word of a response");
    tp_half = TP_HALF;
    tester_on = 1'b0;
    for (int word = 0; word < 4; word++) begin
      tester_reset_at_word(8, word, 1'b0);
      tester_reset_at_word(8, word, 1'b1);
    end
    tester_reset_at_word(7, 3, 1'b0);
    tester_reset_at_word(7, 3, 1'b1);
    fixed_length = 0;
    check(egress_errors == 0, "egress resumes at a header after every reset at a word");
    skips_allowed = 1'b0;

    // Network reset alone in mid-traffic
    $display("[tp_port] network reset");
    tester_on = 1'b1;
    source_on = 1'b1;
    ingress_ready_rate = 60;
    source_rate = 90;
    for (int round = 0; round < 4; round++) begin
      net_cycles(500 + $urandom_range(500));
      network_reset(5 + $urandom_range(10));
      check(!eg_ready, $sformatf("network reset %0d: egress not ready in the first cycle", round));
      net_cycles(300);
    end
    net_cycles(600);
    drain();
    check(ingress_errors == 0 && overflow_count == 0, "ingress stream across network resets");
    check(egress_errors == 0 && expected.size() == 0,
          "egress responses across network resets, the first one held from the first cycle");
    check(lost_count == 16'(accepted - received) && skipped == 0,
          "no response skipped after a network reset, lost count restarts with it");

    // Network reset at eight points of a response on the tester output. Each point sits at its
    // own phase of tp_clk_i, the first two just after and just before a tester edge.
    $display("[tp_port] network reset within a response");
    begin
      static real cut_points[CUT_OFFSETS] = '{0.006, 0.994, 1.25, 1.48, 2.1, 2.75, 3.35, 3.9};
      drain();
      expected.delete();
      parser_reset();
      tp_half = TP_HALF * 1.013;
      cut_errors = 0;
      ready_in_reset = 0;
      words_checked = 0;
      cut_check = 1'b1;
      tester_on = 1'b1;
      source_on = 1'b1;
      ingress_ready_rate = 70;
      source_rate = 100;
      for (int offset = 0; offset < CUT_OFFSETS; offset++) begin
        fixed_length = offset < CUT_OFFSETS / 2 ? 8 : 7;
        net_cycles(300);
        cut_response_at(offset, cut_points[offset]);
      end
      net_cycles(400);
      drain();
      check(cut_errors == 0, $sformatf(
            "%0d tester words checked across %0d network resets, %0d errors",
            words_checked, CUT_OFFSETS, cut_errors));
      check(sent_words.size() == 0 && cut_state == CUT_NONE, $sformatf(
            "every response sent after the last reset reached the tester (%0d words left)",
            sent_words.size()));
      check(ready_in_reset == 0, $sformatf(
            "egress input not ready in any cycle in reset (%0d ready)", ready_in_reset));
      check(lost_count == 0, $sformatf("no response counted lost (%0d)", lost_count));
      check(ingress_errors == 0 && overflow_count == 0,
            "ingress stream and a tester word in the first cycle after every reset");
      cut_check = 1'b0;
      fixed_length = 0;
      expected.delete();
      accepted = 0;
      received = 0;
    end

    // Overflow: a tester that ignores tp_stop_o
    $display("[tp_port] overflow");
    phase_presented = presented;
    phase_delivered = delivered;
    gaps_allowed = 1'b1;
    ignore_stop = 1'b1;
    tester_on = 1'b1;
    ingress_ready_rate = 20;
    net_cycles(3000);
    drain();
    ignore_stop = 1'b0;
    gaps_allowed = 1'b0;
    phase_presented = presented - phase_presented;
    phase_delivered = (delivered - phase_delivered) / 2;
    check(ingress_errors == 0, "words in order through overflow");
    check(overflow_count == 16'(phase_presented - phase_delivered) && overflow_count != 0,
          $sformatf(
          "overflow count %0d for %0d presented and %0d delivered",
          overflow_count,
          phase_presented,
          phase_delivered
          ));
    overflow_expected = 16'(phase_presented - phase_delivered);

    // Overflow count across resets. Only a network reset clears the root counters, so the count
    // holds through a tester reset, at every network cycle, and counting resumes from it.
    $display("[tp_port] overflow count across a tester reset");
    begin
      int unsigned dropped;
      logic [15:0] count_before;
      overflow_errors = 0;
      overflow_hold = 1'b1;
      for (int round = 0; round < 3; round++) begin
        tester_reset(4 + 2 * round, 1'b0);
        net_cycles(40);
      end
      overflow_hold = 1'b0;
      check(overflow_errors == 0 && overflow_count == overflow_expected, $sformatf(
            "overflow count %0d held through 3 tester resets, expected %0d", overflow_count,
            overflow_expected));

      wait (!tp_stop);
      tp_cycles(4);
      overflow_burst(2000, dropped);
      overflow_expected = overflow_expected + 16'(dropped);
      check(ingress_errors == 0 && dropped != 0 && overflow_count == overflow_expected,
            $sformatf("overflow count %0d after %0d more dropped words, expected %0d",
                      overflow_count, dropped, overflow_expected));

      // Reset the tester in the middle of a burst. Words presented before the port is up again
      // are dropped uncounted, so the count only has to stay within its bounds.
      $display("[tp_port] tester reset within an overflow burst");
      count_before = overflow_count;
      fork
        overflow_burst(3000, dropped);
        begin
          net_cycles(1000);
          tester_reset(5, 1'b0);
        end
      join
      check(ingress_errors == 0 && overflow_errors == 0, $sformatf(
            "overflow count never falls across a tester reset within a burst (%0d errors)",
            overflow_errors));
      check(overflow_count >= count_before && overflow_count <= count_before + 16'(dropped),
            $sformatf("overflow count %0d between %0d and %0d", overflow_count, count_before,
                      count_before + 16'(dropped)));

      // A network reset clears every root counter
      $display("[tp_port] overflow count across a network reset");
      network_reset(8);
      net_cycles(40);
      check(overflow_count == 0, $sformatf(
            "network reset clears the overflow count (%0d)", overflow_count));
      drain();
      check(ingress_errors == 0 && overflow_errors == 0,
            "ingress stream and overflow count after the network reset");
    end

    check(ingress_errors == 0, $sformatf("%0d ingress errors", ingress_errors));
    check(egress_errors == 0, $sformatf("%0d egress errors", egress_errors));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
