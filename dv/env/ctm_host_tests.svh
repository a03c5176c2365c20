// Directed tests of the memory-fed host

class ctm_host_tests extends ctm_env_mem;
  localparam bit [3:0] IdleGroup = 4'd15;
  localparam int FullRateLatency = 494;
  localparam int ReaderIdleCycles = 16;

  // Network cycles that the core reset waits for reads and a write burst open together, and the
  // write response delay that keeps the bursts of its status answers open over the reads
  localparam int CoreResetWaitCycles = 12000;
  localparam int CoreResetWriteLatency = 1500;

  // Directed descriptors sit apart from the feeder's stream area
  localparam longint unsigned DirectBase = 64'h1800_0000;

  real stream_rate;
  real boundary_rate;
  real ring_rate;
  int  previous_failed;

  function new(virtual ctm_tb_if vif, virtual ctm_host_if hif, ctm_env_cfg cfg);
    super.new(vif, hif, cfg);
    stream_rate   = 0.0;
    boundary_rate = 0.0;
    ring_rate     = 0.0;
  endfunction

  virtual task directed(string name);
    say({"directed test ", name});
    previous_failed = failed;
    case (name)
      "stream": test_stream();
      "stream_burst": test_stream_burst();
      "ring_rate": test_ring_rate();
      "read_error": begin
        test_read_error(ctm_axi_store::RespSlverr, 0);
        test_read_error(ctm_axi_store::RespDecerr, 1);
      end
      "ring_full": test_ring_full();
      "regs": test_regs();
      "write_error": test_write_error();
      "desc_full": test_desc_full();
      "net_reset": test_reset_burst("net_reset");
      "enable_cut": test_reset_burst("disable");
      "enable_recut": test_reset_burst("reenable");
      "srst": test_reset_burst("srst");
      "srst_drain": test_reset_burst("srst_drain");
      "axi_reset": test_reset_burst("axi_reset");
      "core_reset": test_reset_burst("core_reset");
      "axi_reset_cut": test_axi_reset_cut();
      default: super.directed(name);
    endcase
    if (failed != previous_failed) host_dump({"after ", name});
  endtask

  // -----------------------------------------------------------------------------------------------
  // Helpers

  // Words of a SHIFT packet for a group that no endpoint belongs to, so the lane never waits
  function void idle_shift(int words, ref bit [31:0] out[$]);
    bit [31:0] payload[$];
    ctm_packet p;
    payload.push_back({16'(words), 8'd255, 1'b1, 1'b1, 2'b0, IdleGroup});
    payload.push_back(32'h0);
    repeat (words) payload.push_back(ate.random_word());
    p = ate.make_packet(PktShift, 4'd1, payload, "SHIFT idle group");
    foreach (p.words[i]) out.push_back(p.words[i]);
    out.push_back(0);
    while (out.size() % 4 != 0) out.push_back(0);
  endfunction

  function void packet_words(ctm_packet p, ref bit [31:0] out[$]);
    foreach (p.words[i]) out.push_back(p.words[i]);
    out.push_back(0);
    while (out.size() % 4 != 0) out.push_back(0);
  endfunction

  function void sync_words(ref bit [31:0] out[$]);
    out.push_back(SyncWord0);
    out.push_back(SyncWord1);
    out.push_back(SyncWord2);
    out.push_back(0);
  endfunction

  // Present words to the reference model as the framer will accept them
  function void feed_model(const ref bit [31:0] words[$], input int first, input int count);
    for (int i = first; i < first + count; i++) begin
      model.stream_position = words_sent;
      model.word(words[i]);
      words_sent++;
    end
  endfunction

  // Place words at an address and push one descriptor for them, retrying while the queue is full
  task push_at(longint unsigned address, const ref bit [31:0] words[$], input bit irq,
               input bit retry, output bit accepted);
    bit error;
    for (int i = 0; i < words.size(); i++) mem.write_word(address + 4 * i, words[i]);
    forever begin
      bus_lock();
      apb.write(32'(RegDescAddr), 32'(address), error);
      apb.write(32'(RegDescLength), {irq, 7'h0, 24'(4 * words.size())}, error);
      apb.write(32'(RegDescPush), 32'h1, error);
      bus_busy = 0;
      accepted = !error;
      if (accepted) begin
        pushed++;
        return;
      end
      refusals++;
      if (!retry) return;
      repeat (32) @(posedge hif.clk);
    end
  endtask

  task irq_status(output bit [4:0] value);
    bit [31:0] word;
    reg_read(RegIrqStatus, word);
    value = word[4:0];
  endtask

  task irq_clear();
    reg_set(RegIrqStatus, 32'h1F);
  endtask

  // Hold the feeder at a quiet point
  task quiet();
    wait_idle();
    host_hold = 1;
  endtask

  task resume();
    mem.rough(64, 20);
    host_hold = 0;
  endtask

  // -----------------------------------------------------------------------------------------------
  // Full-rate streaming at 500 cycles of read latency

  task test_stream();
    int latency;
    latency = 499;
    void'($value$plusargs("stream_latency=%d", latency));
    stream_at(latency, 1'b1);
    stream_at(FullRateLatency, 1'b0);
  endtask

  // Each burst outstanding 500 cycles from the AR handshake to RLAST
  task test_stream_burst();
    int latency;
    latency = 499;
    void'($value$plusargs("stream_latency=%d", latency));
    stream_at(latency, 1'b0, 1'b1);
  endtask

  // The model presents the first beat one cycle after the latency it draws, so its figure is one
  // below the latency that the specification counts
  task stream_at(int latency, bit judge, bit to_last = 1'b0);
    bit [31:0] words[$];
    bit [31:0] second[$];
    bit accepted;
    longint start_beats;
    longint total_beats;
    longint cycle_a;
    longint words_a;
    longint cycle_b;
    longint words_b;
    bit [4:0] irq;
    string beat;
    beat = to_last ? "last" : "first";
    quiet();
    irq_clear();
    mem.calm();
    mem.read_latency_min = latency;
    mem.read_latency_max = latency;
    mem.read_to_last = to_last;
    mem.clear_figures();

    // One descriptor of 24k words that starts off a 256-byte boundary
    for (int k = 0; k < 3; k++) idle_shift(8000, words);
    feed_model(words, 0, words.size());
    start_beats = mem.read_beats;
    total_beats = words.size() / 4;
    push_at(DirectBase + 64'h40, words, 1'b1, 1'b1, accepted);

    // Measure between a quarter and three quarters of the stream
    while (mem.read_beats < start_beats + total_beats / 4) @(posedge hif.clk);
    cycle_a = mem.cycle;
    words_a = hif.framer_words;
    while (mem.read_beats < start_beats + 3 * total_beats / 4) @(posedge hif.clk);
    cycle_b = mem.cycle;
    words_b = hif.framer_words;
    stream_rate = real'(words_b - words_a) / real'(cycle_b - cycle_a);
    drain();
    say($sformatf(
        "streaming, %s beat %0d cycles after the request: %0.3f words per network cycle",
        beat,
        latency + 1,
        stream_rate
        ));
    say($sformatf(
        "  most reads outstanding %0d, longest latency %0d cycles, %0d cycles RREADY low, %0d waiting for data",
        mem.most_outstanding,
        mem.latency_seen_max,
        mem.rready_low,
        mem.r_waiting
        ));
    if (judge) begin
      real formula;
      formula = 512.0 / (latency + 1 + 17);
      if (formula > 1.0) formula = 1.0;
      check(words_b - words_a >= cycle_b - cycle_a - 1, $sformatf(
            "framer fed one word per network cycle in steady state (%0.4f)", stream_rate));
      check(stream_rate >= formula - 0.005, $sformatf(
            "rate at least 512 / (L + 17) = %0.3f for L = %0d (%0.3f)",
            formula,
            latency + 1,
            stream_rate
            ));
    end else begin
      check(stream_rate >= 0.995, $sformatf(
            "full rate with the %s beat %0d cycles after the request (%0.3f)",
            beat,
            latency + 1,
            stream_rate
            ));
    end
    check(mem.most_outstanding <= 8, "at most eight reads outstanding");
    irq_status(irq);
    check(irq[IrqDone], $sformatf("DONE interrupt after a descriptor with IRQ set (%05b)", irq));
    check(hif.irq === 1'b1, "irq_o high while DONE is set and enabled");
    irq_clear();
    repeat (3) @(posedge hif.clk);
    check(hif.irq === 1'b0, "irq_o low once IRQ_STATUS is cleared");

    if (!judge) begin
      resume();
      return;
    end

    // Two descriptors back to back, reported only
    words.delete();
    idle_shift(4000, words);
    idle_shift(4000, second);
    feed_model(words, 0, words.size());
    feed_model(second, 0, second.size());
    mem.clear_figures();
    push_at(DirectBase + 64'h1_0000, words, 1'b0, 1'b1, accepted);
    push_at(DirectBase + 64'h2_0000, second, 1'b0, 1'b1, accepted);
    drain();
    boundary_rate = 4.0 * mem.read_rate();
    say($sformatf(
        "two descriptors back to back: %0.3f words per network cycle overall", boundary_rate));
    resume();
  endtask

  // -----------------------------------------------------------------------------------------------
  // Ring write rate with every endpoint streaming unload data

  localparam int RingRateLatency = 499;
  localparam int RingRateCycles = 16000;

  task test_ring_rate();
    int periods[MaxEp];
    real baseline;
    real expected;
    int latency;
    latency = RingRateLatency;
    void'($value$plusargs("ring_latency=%d", latency));
    quiet();

    // Run every core clock at 600 MHz, so the unloads together exceed one word per cycle
    for (int e = 0; e < cfg.num_ep; e++) begin
      periods[e] = core_period_ps[e];
      core_period_ps[e] = 1667;
    end

    // Make room for eight bursts in flight and load chains that the model knows
    ring_resize(16384);
    host_hold = 0;
    run({
        $sformatf(
            "group g0 ep=0..%0d chans=%0d len=%0d div=1 cmp=off\n",
            cfg.num_ep - cfg.num_branches - 1,
            cfg.chains[0],
            cfg.lengths[0]
        ),
        $sformatf(
            "group g1 ep=%0d..%0d chans=%0d len=%0d div=1 cmp=off\n",
            cfg.num_ep - cfg.num_branches,
            cfg.num_ep - 1,
            cfg.chains[cfg.num_ep-1],
            cfg.lengths[cfg.num_ep-1]
        ),
        "shift g0,g1 pat=atpg_0001\n",
        "launch g0,g1 pulses=1"
    });
    wait_idle();

    // Measure at the shortest write latency, then with AW to B in latency + 1 cycles
    ring_rate_at(0, baseline);
    ring_rate_at(latency, ring_rate);
    say($sformatf(
        "ring writes, write response %0d cycles after AW: %0.3f words per network cycle",
        latency + 1,
        ring_rate
        ));
    say($sformatf("ring writes at the shortest write latency: %0.3f words per network cycle",
                  baseline));
    // Expect the lower of the rate at the shortest latency and 512 / (L + 3)
    expected = 512.0 / (latency + 1 + 3);
    if (expected > baseline) expected = baseline;
    check(ring_rate >= expected - 0.02, $sformatf(
          "ring takes %0.3f words per cycle at %0d cycles of write latency (%0.3f)",
          expected,
          latency + 1,
          ring_rate
          ));

    // Restore the usual clocks and ring
    quiet();
    for (int e = 0; e < cfg.num_ep; e++) core_period_ps[e] = periods[e];
    ring_resize(1024);
    resume();
  endtask

  // Unload every endpoint at once and time the ring writes between a quarter and three quarters
  task ring_rate_at(int latency, output real rate);
    longint total;
    longint words_a;
    longint cycle_a;
    longint words_b;
    longint cycle_b;
    string text;
    realtime limit;
    quiet();
    mem.calm();
    mem.write_latency = latency;
    mem.clear_figures();
    total = 0;
    text  = "";
    for (int e = 0; e < cfg.num_ep; e++) begin
      int data;
      data = (RingRateCycles * cfg.chains[e] + 31) / 32;
      total += data + 3 * ((data + 4) / 5);
      text = {text, $sformatf("unload ep=%0d cycles=%0d\n", e, RingRateCycles)};
    end
    host_hold = 0;
    run(text);
    limit = $realtime + 600us;
    while (mem.write_words < total / 4 && $realtime < limit) @(posedge hif.clk);
    cycle_a = mem.cycle;
    words_a = mem.write_words;
    while (mem.write_words < 3 * total / 4 && $realtime < limit) @(posedge hif.clk);
    check($realtime < limit, $sformatf("ring writes reach three quarters of %0d words", total));
    cycle_b = mem.cycle;
    words_b = mem.write_words;
    rate = real'(words_b - words_a) / real'(cycle_b - cycle_a);
    wait_idle(600);
    say($sformatf(
        "  write latency %0d: %0d words in %0d cycles, %0d write bursts, %0d beats",
        latency + 1,
        words_b - words_a,
        cycle_b - cycle_a,
        mem.write_bursts,
        mem.write_beats
        ));
  endtask

  // -----------------------------------------------------------------------------------------------
  // Read error in the middle of a packet

  task test_read_error(bit [1:0] resp, bit mid_burst);
    bit [31:0] words[$];
    bit [31:0] next[$];
    int error_word;
    int status_words;
    longint unsigned address;
    bit accepted;
    bit [31:0] before_done;
    bit [31:0] before_error;
    bit [31:0] value;
    bit [4:0] irq;
    int empty[$];
    quiet();
    irq_clear();
    mem.rough(40, 10);
    mem.clear_faults();
    reg_read(RegDescDone, before_done);
    reg_read(RegDescError, before_error);

    // SYNC, a root query, then a SHIFT whose later words cannot be read
    sync_words(words);
    packet_words(ate.status(0, 1, empty), words);
    status_words = words.size();
    idle_shift(2000, words);
    error_word = status_words + 1280 + (mid_burst ? 24 : 0);
    address = DirectBase + 64'h8_0000;
    mem.add_fault(address + 4 * error_word, address + 4 * words.size(), resp, 1'b1, 1'b0);

    // The words ahead of the failing beat reach the framer, then the link is cut
    feed_model(words, 0, error_word);
    model.cut();
    words_sent += words.size() - error_word;
    push_at(address, words, 1'b0, 1'b1, accepted);

    // The next descriptor starts with SYNC and runs normally
    sync_words(next);
    packet_words(ate.status(0, 1, empty), next);
    feed_model(next, 0, next.size());
    push_at(address + 64'h4000, next, 1'b1, 1'b1, accepted);
    wait_idle();
    mem.clear_faults();
    reg_read(RegDescError, value);
    check(value == before_error + 1, $sformatf(
          "DESC_ERROR counts the aborted descriptor (%0d)", value - before_error));
    reg_read(RegDescDone, value);
    check(value == before_done + 1, $sformatf(
          "DESC_DONE counts only the next descriptor (%0d)", value - before_done));
    irq_status(irq);
    check(irq[IrqReadError] && irq[IrqDone] && irq[IrqResponse], $sformatf(
          "READ_ERROR, DONE and RESPONSE interrupts set (%05b)", irq));
    check(mem.read_errors > 0, "the memory returned the error response");
    irq_clear();
    resume();
  endtask

  // -----------------------------------------------------------------------------------------------
  // Register rules

  task expect_refused(bit [11:0] address, bit [31:0] value, string what, bit [3:0] strobe = 4'hF);
    bit error;
    bus_lock();
    apb.write(32'(address), value, error, strobe);
    bus_busy = 0;
    check(error, {what, " refused with PSLVERR"});
  endtask

  task test_regs();
    bit [31:0] value;
    bit [31:0] refused;
    bit error;
    bit [4:0] irq;
    quiet();
    reg_read(RegDescRefused, refused);

    // Unlisted and misaligned addresses
    bus_lock();
    apb.read(32'h0FC, value, error);
    bus_busy = 0;
    check(error && value == 0, $sformatf("read of an unlisted address refused and 0 (%08h)", value
          ));
    bus_lock();
    apb.read(32'h012, value, error);
    bus_busy = 0;
    check(error && value == 0, "misaligned read refused and 0");
    expect_refused(12'h0FC, 32'h1, "write to an unlisted address");

    // Write rules
    expect_refused(RegCtrl, 32'h1, "write with partial strobes", 4'h7);
    expect_refused(RegStatus, 32'h1, "write to STATUS");
    expect_refused(RegDescDone, 32'h1, "write to DESC_DONE");
    expect_refused(RegDescAddr, 32'h1000_0008, "DESC_ADDR off a 16-byte boundary");
    expect_refused(RegDescLength, 32'h0000_0000, "DESC_LENGTH of zero");
    expect_refused(RegDescLength, 32'h0000_0024, "DESC_LENGTH not a multiple of 16");
    reg_read(RegCtrl, value);
    check(value == 32'h1, $sformatf("CTRL unchanged by a refused write (%08h)", value));
    reg_read(RegDescRefused, value);
    check(value == refused, "refused register writes are not counted in DESC_REFUSED");

    // Read-back and reserved bits
    reg_set(RegDescAddr, 32'hFFFF_FFF0);
    reg_read(RegDescAddr, value);
    check(value == 32'hFFFF_FFF0, $sformatf("DESC_ADDR reads back (%08h)", value));
    reg_set(RegDescLength, 32'hFFFF_FFF0);
    reg_read(RegDescLength, value);
    check(value == 32'h80FF_FFF0, $sformatf(
          "DESC_LENGTH reads back without reserved bits (%08h)", value));
    reg_set(RegIrqEnable, 32'hFFFF_FFFF);
    reg_read(RegIrqEnable, value);
    check(value == 32'h1F, $sformatf("IRQ_ENABLE keeps bits 4:0 (%08h)", value));
    bus_lock();
    apb.read(32'(RegDescPush), value, error);
    bus_busy = 0;
    check(!error && value == 0, "read of DESC_PUSH returns 0 without error");

    // An interrupt that is not enabled sets its bit but leaves irq_o low
    reg_set(RegIrqEnable, 32'h0);
    irq_clear();
    host_hold = 0;
    run("status root");
    wait_idle();
    irq_status(irq);
    check(irq[IrqResponse], $sformatf("RESPONSE set with IRQ_ENABLE clear (%05b)", irq));
    check(hif.irq === 1'b0, "irq_o low while no set bit is enabled");
    reg_set(RegIrqEnable, 32'h10);
    repeat (3) @(posedge hif.clk);
    check(hif.irq === 1'b1, "irq_o high once RESPONSE is enabled");
    reg_set(RegIrqStatus, 32'h0F);
    irq_status(irq);
    check(irq[IrqResponse], "writing 0 to a bit of IRQ_STATUS leaves it set");
    irq_clear();
    repeat (3) @(posedge hif.clk);
    check(hif.irq === 1'b0, "irq_o low once RESPONSE is cleared");
    reg_set(RegIrqEnable, 32'h1F);
    resume();
  endtask

  // -----------------------------------------------------------------------------------------------
  // Ring write that returns an error

  task test_write_error();
    bit [31:0] count_before;
    bit [31:0] errors_now;
    bit [31:0] wptr;
    bit [4:0] irq;
    longint failed_bursts;
    longint beats_stopped;
    int responses_before;
    realtime limit;
    quiet();
    irq_clear();
    reg_read(RegWriteError, count_before);
    failed_bursts = mem.write_errors;

    // Every beat of the ring answers SLVERR while one root query is answered
    ring_hold = 1;
    mem.add_fault(ring_base, ring_base + ring_size, ctm_axi_store::RespSlverr, 1'b0, 1'b1);
    host_hold = 0;
    run("status root");
    limit = $realtime + 20us;
    do begin
      repeat (32) @(posedge hif.clk);
      reg_read(RegWriteError, errors_now);
    end while (errors_now == count_before && $realtime < limit);
    repeat (200) @(posedge hif.clk);

    // Check that the ring stops with nothing published and every failed burst counted
    reg_read(RegWriteError, errors_now);
    failed_bursts = mem.write_errors - failed_bursts;
    check(failed_bursts > 0 && errors_now - count_before == 32'(failed_bursts), $sformatf(
          "WRITE_ERROR counts each failed burst (%0d counted, %0d failed)",
          errors_now - count_before,
          failed_bursts
          ));
    write_errors_expected += errors_now - count_before;
    reg_read(RegRingWptr, wptr);
    check(wptr == ring_rptr, $sformatf(
          "RING_WPTR stays at 'h%0h after the failed burst ('h%0h)", ring_rptr, wptr));
    irq_status(irq);
    check(irq[IrqWriteError], $sformatf("WRITE_ERROR interrupt set (%05b)", irq));
    mem.clear_faults();

    // Drop the response that the writer took, which is lost
    check(model.root_q.size() == 1, "one root answer owed");
    if (model.root_q.size() != 0) void'(model.root_q.pop_front());

    // Send one more query, whose answer must wait in the network while the ring is stopped
    beats_stopped = mem.write_beats;
    run("status root");
    drain();
    #3us;
    check(mem.write_beats == beats_stopped, $sformatf(
          "no write while the ring is stopped (%0d beats)", mem.write_beats - beats_stopped));
    reg_read(RegRingWptr, wptr);
    check(wptr == ring_rptr, $sformatf(
          "RING_WPTR still 'h%0h while stopped ('h%0h)", ring_rptr, wptr));
    check(model.root_q.size() == 1, "the waiting answer is still owed");

    // Writing RING_BASE alone restarts the ring at offset 0, and the waiting answer lands there.
    // A second ring write would restart it again and could drop that answer.
    ring_epoch++;
    fill_ring();
    ring_rptr = 0;
    responses_before = ring_responses;
    reg_set(RegRingBase, 32'(ring_base));
    ring_hold = 0;
    wait_idle();
    check(ring_responses == responses_before + 1 && ring_rptr == 32, $sformatf(
          "waiting answer lands at offset 0 after the restart (%0d responses, read to 'h%0h)",
          ring_responses - responses_before,
          ring_rptr
          ));
    run("status root");
    wait_idle();
    irq_clear();
    resume();
  endtask

  // -----------------------------------------------------------------------------------------------
  // Full response ring

  task ring_resize(int size);
    model.cut();
    tap_ctrl(8'h00);
    ring_size = size;
    setup_host();
    irq_clear();
    tap_enable();
    queue_sync();
  endtask

  task test_ring_full();
    bit error;
    bit [31:0] value;
    bit [4:0] irq;
    quiet();

    // Write rules of the ring registers
    reg_write(RegRingSize, 48, error);
    check(error, "RING_SIZE below 64 refused");
    reg_write(RegRingSize, 72, error);
    check(error, "RING_SIZE not a multiple of 16 refused");
    reg_write(RegRingBase, 32'(ring_base) | 32'h8, error);
    check(error, "RING_BASE off a 16-byte boundary refused");
    reg_write(RegRingRptr, 8, error);
    check(error, "RING_RPTR off a 16-byte boundary refused");
    reg_write(RegRingRptr, ring_size, error);
    check(error, "RING_RPTR at RING_SIZE refused");
    reg_write(RegRingWptr, 0, error);
    check(error, "RING_WPTR is read-only");
    reg_read(RegRingSize, value);
    check(value == ring_size, $sformatf("RING_SIZE keeps %0d after refused writes", value));

    // Smallest ring, not read until the responses have backed up into the network
    ring_resize(64);
    host_hold = 0;
    ring_hold = 1;
    run("status all root\nstatus all root\nstatus fails");
    while (tx_q.size() != 0) @(posedge hif.clk);
    #5us;
    reg_read(RegHostStatus, value);
    check(value[5], $sformatf("HOST_STATUS shows the ring full (%08h)", value));
    // Every response here is two beats, so one whole response is published, the next one has its
    // first beat in the third slot and the fourth slot stays empty
    reg_read(RegRingWptr, value);
    check(value == 32, $sformatf("RING_WPTR at the end of the only whole response (%0d)", value));
    check(
        header_ok(mem.read_word(ring_base + 32)), $sformatf(
        "first beat of the next response written at offset 32 (%08h)", mem.read_word(ring_base + 32)
        ));
    check(mem.read_word(ring_base + 48) == (ring_fill | 32'd48), $sformatf(
          "beat at offset 48 left empty (%08h)", mem.read_word(ring_base + 48)));
    irq_status(irq);
    check(irq[IrqRingFull], $sformatf("RING_FULL interrupt set (%05b)", irq));
    say($sformatf("ring full with %0d responses still owed", model.outstanding()));
    check(model.outstanding() > 3, "responses wait in the network while the ring is full");
    ring_hold = 0;
    wait_idle();
    say($sformatf("%0d responses through a 64-byte ring", ring_responses));

    // Back to the normal ring
    quiet();
    ring_resize(1024);
    resume();
  endtask

  // -----------------------------------------------------------------------------------------------
  // Full descriptor queue

  task test_desc_full();
    bit [31:0] parts[5][$];
    bit [31:0] value;
    bit accepted;
    bit [31:0] refused_before;
    quiet();
    reg_read(RegDescRefused, refused_before);

    // Descriptors wait while ENABLE is clear
    model.cut();
    tap_ctrl(8'h00);
    for (int k = 0; k < 5; k++) begin
      int eps[$];
      eps = '{k % cfg.num_ep};
      if (k == 0) sync_words(parts[k]);
      packet_words(ate.status(0, k == 4, eps), parts[k]);
      feed_model(parts[k], 0, parts[k].size());
    end
    for (int k = 0; k < 4; k++) begin
      push_at(DirectBase + 64'h4_0000 + 64'h400 * k, parts[k], 1'b0, 1'b0, accepted);
      check(accepted, $sformatf("push %0d into the queue accepted", k));
    end
    reg_read(RegHostStatus, value);
    check(value[2:0] == 4, $sformatf("HOST_STATUS shows four queued descriptors (%08h)", value));
    push_at(DirectBase + 64'h4_1000, parts[4], 1'b0, 1'b0, accepted);
    check(!accepted, "fifth push refused with PSLVERR");
    reg_read(RegDescRefused, value);
    check(value == refused_before + 1, $sformatf(
          "DESC_REFUSED counts the refusal (%0d)", value - refused_before));

    // Enable, then push the fifth again as soon as there is room
    tap_enable();
    push_at(DirectBase + 64'h4_1000, parts[4], 1'b0, 1'b1, accepted);
    wait_idle();
    resume();
  endtask

  // -----------------------------------------------------------------------------------------------
  // One reset alone in the middle of AXI bursts, then an access in the first cycle after it

  task test_reset_burst(string kind);
    bit [31:0] words[$];
    bit [31:0] tail[$];
    bit [31:0] value;
    bit [31:0] after[$];
    bit accepted;
    bit error;
    int fed;
    int victim;
    realtime limit;
    bit [4:0] irq;
    int empty[$];
    longint beats_start;
    quiet();
    mem.calm();
    mem.read_latency_min = 200;
    mem.read_latency_max = 400;
    mem.w_stall = 70;
    mem.b_stall = 50;
    mem.write_latency_max = 60;
    if (kind == "core_reset") mem.write_latency = CoreResetWriteLatency;
    victim = cfg.num_ep - 1;

    // SYNC, queries that keep the writer busy, then a long SHIFT to no endpoint
    sync_words(words);
    for (int k = 0; k < 3; k++) packet_words(ate.status(1, 1, empty), words);
    fed = words.size();
    idle_shift(3000, words);

    // A SYNC and a query deep inside that must never be answered if the descriptor is abandoned
    sync_words(tail);
    packet_words(ate.status(0, 1, empty), tail);
    foreach (tail[i]) words.push_back(tail[i]);
    feed_model(words, 0, fed + 600);
    host_hold   = 0;
    beats_start = mem.read_beats;
    push_at(DirectBase + 64'hC_0000, words, 1'b0, 1'b1, accepted);

    // Wait until reads are in flight well into the SHIFT, with a write burst open if one comes.
    // Setting ENABLE again must act while the descriptor is read, and the drain under NET_SRST
    // needs reads only, so neither waits for a write. The core reset waits for its own window.
    if (kind == "core_reset") begin
      wait_reads_and_write(beats_start, fed);
    end else begin
      limit = $realtime + 20us;
      while ((mem.read_beats - beats_start < (fed + 400) / 4 || mem.outstanding_reads < 2 ||
              (mem.writes_open == 0 && kind != "reenable" && kind != "srst_drain")) &&
             $realtime < limit) begin
        @(posedge hif.clk);
      end
    end
    say($sformatf(
        "%s with %0d reads and %0d write bursts open", kind, mem.outstanding_reads, mem.writes_open
        ));
    check(mem.outstanding_reads > 0, {kind, " lands with reads outstanding"});
    case (kind)
      "net_reset": begin
        host_hold = 1;
        poll_ring();
        ring_hold = 1;
        ring_epoch++;
        hold_tx = 1;
        vif.net_rst_n = 0;
        ring_epoch++;
        net_reset_done();
        #100ns;
        @(negedge hif.clk);
        vif.net_rst_n = 1;

        // First cycle after the reset: a read of CTRL and a push that must be refused
        apb.idle_max  = 0;
        reg_read(RegCtrl, value);
        check(value == 0, $sformatf("CTRL reads %08h after the network reset", value));
        reg_write(RegDescPush, 32'h1, error);
        check(error, "push with DESC_LENGTH zero refused after the network reset");
        reg_read(RegDescRefused, value);
        check(value == 1, $sformatf("DESC_REFUSED restarts from 0 and counts 1 (%0d)", value));
        apb.idle_max = 2;

        // The reset leaves the ring empty, so no RING_FULL event follows it
        repeat (8) @(posedge hif.clk);
        irq_status(irq);
        check(!irq[IrqRingFull], $sformatf("no RING_FULL after the network reset (%05b)", irq));
        refusals = 1;
        write_errors_expected = 0;
        pushed = 0;
        completed_base = 0;
        setup_host();
        ring_hold = 0;
        tap_enable();
        hold_tx = 0;
      end
      "srst", "srst_drain": begin
        host_hold = 1;
        poll_ring();
        ring_hold = 1;
        ring_epoch++;
        hold_tx = 1;
        ring_epoch++;
        fork
          mark_srst();
        join_none
        tap_ctrl(8'h03);
        net_reset_done();
        check_srst();
        if (kind == "srst_drain") drain_under_srst();
        #100ns;
        apb.idle_max = 0;
        reg_set(RegCtrl, 32'h1);
        hif.net_srst = 0;
        if (kind == "srst_drain") idle_after_srst();

        // First cycle after: push a descriptor, retried if the network is still in reset
        refresh_counts();
        pushed = 0;
        completed_base = desc_done + desc_error;
        ring_rptr = 0;
        ring_epoch++;
        fill_ring();
        ring_hold = 0;
        apb.idle_max = 2;
        hold_tx = 0;
      end
      "axi_reset": begin
        bit [31:0] errors_before;
        reg_read(RegDescError, errors_before);
        irq_clear();

        // Writes in flight are lost, so every response owed now may be missing
        foreach (model.root_q[i]) model.root_q[i].optional = 1;
        for (int e = 0; e < cfg.num_ep; e++)
        foreach (model.ep_q[e][i]) model.ep_q[e][i].optional = 1;
        hif.axi_rst_n = 1'b0;
        model.cut();
        #100ns;
        @(negedge hif.clk);
        hif.axi_rst_n = 1'b1;

        // First cycle after: the reader has aborted the descriptor as for a read error
        apb.idle_max  = 0;
        reg_read(RegHostStatus, value);
        apb.idle_max = 2;
        repeat (8) @(posedge hif.clk);
        reg_read(RegDescError, value);
        check(value == errors_before + 1, $sformatf(
              "DESC_ERROR counts the descriptor cut by the AXI reset (%0d)", value - errors_before
              ));
        irq_status(irq);
        check(irq[IrqReadError], $sformatf("READ_ERROR interrupt after the AXI reset (%05b)", irq));
      end
      "disable": begin
        bit [31:0] done_before;
        reg_read(RegDescDone, done_before);

        // Clearing ENABLE cuts the link, and the descriptor is read to its end and completes
        model.cut();
        reg_set(RegCtrl, 32'h0);
        limit = $realtime + 50us;
        do begin
          repeat (32) @(posedge hif.clk);
          reg_read(RegDescDone, value);
        end while (value == done_before && $realtime < limit);
        check(value == done_before + 1, $sformatf(
              "descriptor cut by ENABLE counted in DESC_DONE (%0d)", value - done_before));
        apb.idle_max = 0;
        reg_set(RegCtrl, 32'h1);
        apb.idle_max = 2;
      end
      "reenable": begin
        bit [31:0] done_before;
        longint unsigned framer_before;
        reg_read(RegDescDone, done_before);

        // Clear ENABLE and set it again a few cycles later. The descriptor stays cut, so none of
        // its words, the SYNC and the query of its tail included, reaches the framer again.
        model.cut();
        apb.idle_max = 0;
        reg_set(RegCtrl, 32'h0);
        framer_before = hif.framer_words;
        reg_set(RegCtrl, 32'h1);
        apb.idle_max = 2;
        say($sformatf("ENABLE set again with %0d reads outstanding", mem.outstanding_reads));
        limit = $realtime + 50us;
        do begin
          repeat (32) @(posedge hif.clk);
          reg_read(RegDescDone, value);
        end while (value == done_before && $realtime < limit);
        check(value == done_before + 1, $sformatf(
              "descriptor cut by ENABLE counted in DESC_DONE (%0d)", value - done_before));
        check(hif.framer_words == framer_before, $sformatf(
              "no word of the cut descriptor reaches the framer after ENABLE is set again (%0d)",
              hif.framer_words - framer_before));
      end
      "core_reset": begin
        vif.core_rst_n[victim] = 0;
        model.core_reset(victim);
        loosen_queries(victim);
        #300ns;
        @(negedge hif.clk);
        vif.core_rst_n[victim] = 1;
        model.domain_up(victim);
        model.ep[victim].dropped_known = 0;
      end
      default: ;
    endcase

    // An access to the network right after: SYNC and a query of every endpoint
    after.delete();
    sync_words(after);
    if (kind == "core_reset") begin
      int eps[$];
      eps = '{victim};
      packet_words(ate.status(0, 0, eps), after);
    end else begin
      packet_words(ate.status(1, 1, empty), after);
    end
    if (kind == "core_reset") begin
      feed_model(words, fed + 600, words.size() - fed - 600);
    end else begin
      words_sent += words.size() - fed - 600;
    end
    feed_model(after, 0, after.size());
    push_at(DirectBase + 64'hE_0000, after, 1'b0, 1'b1, accepted);
    wait_idle();
    repeat (200) @(posedge hif.clk);
    check(mem.outstanding_reads == 0, $sformatf(
          "%s: every read drained (%0d open)", kind, mem.outstanding_reads));
    say($sformatf(
        "%s: %0d write beats of open bursts finished after the reset", kind, mem.muted_beats));
    settle_all();
    resume();
  endtask

  // Wait for reads in flight well into the SHIFT and a write burst open on the AXI write channel
  // in the same cycle, and fail if that cycle does not come within the bound
  task wait_reads_and_write(longint beats_start, int fed);
    int waited;
    bit reads_ready;
    waited = 0;
    forever begin
      reads_ready = mem.read_beats - beats_start >= (fed + 400) / 4 && mem.outstanding_reads >= 2;
      if (reads_ready && mem.bursts_awaiting_response > 0) break;
      if (waited == CoreResetWaitCycles) break;
      @(posedge hif.clk);
      waited++;
    end
    say($sformatf(
        "core_reset window after %0d cycles: %0d reads outstanding, %0d write bursts open",
        waited,
        mem.outstanding_reads,
        mem.bursts_awaiting_response
        ));
    check(reads_ready && mem.bursts_awaiting_response > 0, $sformatf(
          "core_reset: reads and a write burst open together within %0d cycles", CoreResetWaitCycles
          ));
  endtask

  // Tell the memory model when NET_SRST takes hold, at the edge that ends the first access cycle
  // of the CTRL write, since a burst open then may still carry data in the next cycle
  task mark_srst();
    do @(posedge hif.clk);
    while (!(hif.psel && hif.penable && hif.pwrite && hif.paddr == RegCtrl && hif.pwdata[1]));
    #1ps;
    hif.net_srst = 1;
    say("NET_SRST takes hold");
  endtask

  // Hold NET_SRST until the abandoned descriptor's reads have returned, reading HOST_STATUS
  // throughout. Bit 4 must stay 1 while a burst is outstanding and after the last has returned.
  task drain_under_srst();
    bit [31:0] value;
    int reads;
    int idle_reads;
    realtime limit;
    reads = 0;
    idle_reads = 0;
    limit = $realtime + 20us;
    while (mem.outstanding_reads > 0 && $realtime < limit) begin
      reg_read(RegHostStatus, value);
      if (mem.outstanding_reads > 0) begin
        reads++;
        if (!value[4]) idle_reads++;
      end
    end
    say($sformatf(
        "NET_SRST held while reads drain: %0d reads of HOST_STATUS, %0d with bit 4 clear",
        reads,
        idle_reads
        ));
    check(reads > 0 && idle_reads == 0, $sformatf(
          "HOST_STATUS shows the reader busy under NET_SRST while reads are outstanding (%0d of %0d reads)",
          reads - idle_reads,
          reads
          ));
    check(mem.outstanding_reads == 0, $sformatf(
          "every read of the abandoned descriptor returns under NET_SRST (%0d open)",
          mem.outstanding_reads
          ));

    // Still busy after the last beat while the network is in reset
    repeat (ReaderIdleCycles) @(posedge hif.clk);
    reg_read(RegHostStatus, value);
    check(value[4] && value[6], $sformatf(
          "HOST_STATUS %08h under NET_SRST shows the reader busy %0d cycles after the last read beat",
          value,
          mem.cycle - mem.last_read_cycle
          ));
  endtask

  // Wait for the network to leave reset, then for the reader to go idle with nothing queued
  task idle_after_srst();
    bit [31:0] value;
    realtime limit;
    limit = $realtime + 2us;
    value = 32'h40;
    while (value[6] && $realtime < limit) reg_read(RegHostStatus, value);
    check(!value[6], $sformatf("HOST_STATUS %08h shows the network out of reset", value));
    repeat (ReaderIdleCycles) @(posedge hif.clk);
    reg_read(RegHostStatus, value);
    check(!value[4], $sformatf(
          "HOST_STATUS %08h shows the reader idle %0d cycles after NET_SRST cleared",
          value,
          ReaderIdleCycles
          ));
  endtask

  // Queries owed by an endpoint whose domain went down under traffic may be answered either way,
  // and the commands it dropped meanwhile depend on timing
  function void loosen_queries(int e);
    ctm_ep_model s;
    bit was_down;
    s = model.ep[e];
    was_down = s.down;
    s.dropped_known = 0;
    foreach (model.ep_q[e][i]) begin
      ctm_exp x;
      x = model.ep_q[e][i];
      if (x.kind != RspStatus || x.code != 0) continue;
      if (x.care.size() == 5) x.care[4] = 0;
      s.down = 1;
      x.alternative = model.ep_status(e, 8'(x.sequence_number));
      s.down = was_down;
    end
  endfunction

  task settle_all();
    #2us;
    model.settle();
  endtask

  // -----------------------------------------------------------------------------------------------
  // AXI reset in each cycle around the last word of a response

  localparam int CutPublished = 2;
  localparam int CutQueries = 2;
  localparam int CutResponse = 8;
  localparam int CutFirstOffset = -4;
  localparam int CutLastOffset = 3;
  localparam int CutResetCycles = 40;
  localparam int CutAttempts = 3;
  localparam longint unsigned CutBase = DirectBase + 64'h10_0000;

  ctm_ring_input_log ring_log;
  int cut_programs;
  longint cut_pace[$];

  // Two root queries that land early, a gap, then queries of every endpoint, whose answers back
  // up in the return path while the framer has already taken the whole program
  function void cut_program(ref bit [31:0] words[$], ref ctm_exp expected[$]);
    int empty[$];
    int root_queued;
    int ep_queued[MaxEp];
    words.delete();
    expected.delete();
    sync_words(words);
    repeat (CutPublished) packet_words(ate.status(0, 1, empty), words);
    idle_shift(200, words);
    repeat (CutQueries) packet_words(ate.status(1, 0, empty), words);

    // Take the answers out of the model's queues, because this phase reads the ring itself
    root_queued = model.root_q.size();
    for (int e = 0; e < cfg.num_ep; e++) ep_queued[e] = model.ep_q[e].size();
    feed_model(words, 0, words.size());
    while (model.root_q.size() > root_queued) expected.push_back(model.root_q.pop_back());
    for (int e = 0; e < cfg.num_ep; e++)
    while (model.ep_q[e].size() > ep_queued[e]) expected.push_back(model.ep_q[e].pop_back());
  endfunction

  function bit cut_agrees(ctm_exp expected, ctm_rsp rsp);
    if (expected.range_word >= 0) begin
      longint later;
      later = words_sent - expected.range_stream - 1;
      expected.range_high = expected.range_low + (later > 0 ? later : 0);
    end
    return expected.agrees(rsp);
  endfunction

  function ctm_rsp cut_response(const ref bit [31:0] words[$]);
    ctm_rsp rsp;
    rsp = new();
    rsp.kind = words[0][31:28];
    rsp.sequence_number = words[1][31:16];
    rsp.code = words[1][15:8];
    rsp.source = words[1][7:0];
    for (int i = 2; i + 1 < words.size(); i++) rsp.data.push_back(words[i]);
    return rsp;
  endfunction

  // Read whole responses from ring offset 0 up to the pointer. The lanes after a CRC word must
  // still hold what the ring held when the writer came back, or the fill below the pointer.
  function void cut_read_ring(int wptr, int kept, ref bit [31:0] prior[int], ref int starts[$],
                              ref int ends[$]);
    int offset;
    offset = 0;
    while (offset < wptr) begin
      bit [31:0] header;
      bit [31:0] words[$];
      int length;
      int beats;
      header = mem.read_word(ring_base + offset);
      length = header[15:0];
      if (!header_ok(
              header
          ) || header[31:28] < RspCfgDone || header[31:28] > RspError || length < 1 ||
              length > 6) begin
        check(0, $sformatf("a response header starts ring offset 'h%0h (%08h)", offset, header));
        return;
      end
      beats = (length + 2 + 3) / 4;
      if (offset + 16 * beats > wptr) begin
        check(0, $sformatf("response at ring offset 'h%0h ends past RING_WPTR ('h%0h)", offset, wptr
              ));
        return;
      end
      for (int i = 0; i < 4 * beats; i++)
      words.push_back(mem.read_word(ring_base + offset + 4 * i));
      check(packet_crc(words, length + 1) == words[length+1], $sformatf(
            "zlib CRC of the response at ring offset 'h%0h", offset));
      for (int i = length + 2; i < 4 * beats; i++) begin
        int lane;
        bit [31:0] old;
        lane = offset + 4 * i;
        old  = ring_fill | 32'(lane);
        if (lane >= kept && prior.exists(lane)) old = prior[lane];
        check(words[i] == old, $sformatf(
              "lane after the CRC word left unwritten (ring offset 'h%0h holds %08h, not %08h)",
              lane,
              words[i],
              old
              ));
      end
      starts.push_back(offset);
      offset += 16 * beats;
      ends.push_back(offset);
    end
  endfunction

  // Check every answer that the egress offered against the model, then match the ring against
  // the egress order. After a reset an answer beyond RING_WPTR is lost exactly when one of its
  // words was taken at or before edge 2 of the reset, the first edge after the assertion being
  // edge 1, and every other answer lands whole.
  function void cut_judge(ref ctm_exp expected[$], ref int starts[$], ref int ends[$],
                          input bit reset, input longint edge_one, input int kept,
                          input string label);
    int first[$];
    int count[$];
    bit used[$];
    bit present[$];
    int ring_end[$];
    int next;
    int published;
    int prefix_end;
    int start;
    string lost_list;

    // Split the record into answers
    start = 0;
    foreach (ring_log.last[i]) begin
      if (ring_log.last[i]) begin
        first.push_back(start);
        count.push_back(i + 1 - start);
        start = i + 1;
      end
    end
    check(first.size() == expected.size(), $sformatf(
          "%s: the egress offers all %0d answers (%0d)", label, expected.size(), first.size()));
    foreach (expected[i]) used.push_back(1'b0);
    foreach (first[a]) begin
      bit [31:0] words[$];
      ctm_rsp rsp;
      int match;
      for (int i = 0; i < count[a]; i++) words.push_back(ring_log.data[first[a]+i]);
      check(words.size() >= 3 && packet_crc(words, words.size() - 1) == words[words.size()-1],
            $sformatf("%s: zlib CRC of egress answer %0d", label, a));
      if (words.size() < 3) continue;
      rsp   = cut_response(words);
      match = -1;
      foreach (expected[i])
      if (match < 0 && !used[i] && expected[i].source == rsp.source &&
          expected[i].sequence_number == rsp.sequence_number)
        match = i;
      if (match < 0) begin
        check(0, $sformatf("%s: egress answer %0d expected by the model: %s", label, a, rsp.image()
              ));
        continue;
      end
      used[match] = 1'b1;
      check(cut_agrees(expected[match], rsp), $sformatf(
            "%s: egress answer %0d, %s\n    expected %s\n    received %s",
            label,
            a,
            expected[match].what,
            expected[match].image(),
            rsp.image()
            ));
    end

    // Match the ring word for word against the egress answers in order
    foreach (first[a]) begin
      present.push_back(1'b0);
      ring_end.push_back(-1);
    end
    next = 0;
    foreach (starts[r]) begin
      int match;
      match = -1;
      for (int a = next; a < first.size() && match < 0; a++) begin
        bit same;
        same = ends[r] - starts[r] == 16 * ((count[a] + 3) / 4);
        for (int i = 0; same && i < count[a]; i++)
        same = mem.read_word(ring_base + starts[r] + 4 * i) == ring_log.data[first[a]+i];
        if (same) match = a;
      end
      if (match < 0) begin
        bit [31:0] header;
        header = mem.read_word(ring_base + starts[r]);
        check(0, $sformatf(
              "%s: ring response at offset 'h%0h equals a later egress answer (header %08h)",
              label,
              starts[r],
              header
              ));
        return;
      end
      present[match] = 1'b1;
      ring_end[match] = ends[r];
      next = match + 1;
    end
    if (!reset) begin
      foreach (present[a]) check(present[a], $sformatf("%s: answer %0d lands whole", label, a));
      return;
    end

    // Find the leading answers that RING_WPTR covers
    published = 0;
    while (published < first.size() && present[published] && ring_end[published] <= kept)
    published++;
    prefix_end = published == 0 ? 0 : ring_end[published-1];
    check(prefix_end == kept, $sformatf(
          "%s: RING_WPTR after the reset ('h%0h) ends the answers published before it ('h%0h)",
          label,
          kept,
          prefix_end
          ));

    // Lose exactly the later answers that the writer had started by edge 2
    lost_list = "";
    for (int a = published; a < first.size(); a++) begin
      bit lost;
      lost = 0;
      for (int i = 0; i < count[a]; i++) begin
        longint taken;
        taken = ring_log.taken[first[a]+i];
        if (taken >= 0 && taken <= edge_one + 1) lost = 1;
      end
      if (lost) lost_list = {lost_list, $sformatf(" %0d", a)};
      check(present[a] == !lost, $sformatf(
            "%s: answer %0d %s",
            label,
            a,
            lost ? "is lost, since a word of it was taken by edge 2" :
                "lands whole, since no word of it was taken by edge 2"
            ));
    end
    check(!present[CutResponse], $sformatf(
          "%s: the cut answer %0d is not in the ring", label, CutResponse));
    say($sformatf(
        "  %s: answers 0 to %0d published before the reset, lost:%s, the rest written after it",
        label,
        published - 1,
        lost_list
        ));
  endfunction


  // Restart the ring at offset 0 with nothing in flight
  task cut_ring_restart();
    ring_hold = 1;
    ring_epoch++;
    fill_ring();
    reg_set(RegRingBase, 32'(ring_base));
    ring_rptr = 0;
  endtask

  // One run of the cut program. With a reset, the reset is asserted just after the edge that
  // starts the cycle offset cycles from the one in which the egress offers the cut answer's last
  // word, timed from its header at the pace of the run without a reset.
  task cut_run(bit reset, int offset, output bit on_target);
    bit [31:0] words[$];
    bit [31:0] prior[int];
    bit [31:0] wptr;
    bit [31:0] value;
    ctm_exp expected[$];
    int starts[$];
    int ends[$];
    int first;
    int last_word;
    int answers;
    bit accepted;
    longint header;
    longint target;
    longint release_edge;
    longint framer_start;
    bit [31:0] wptr_reset;
    bit [31:0] done_before;
    bit [31:0] errors_before;
    bit [31:0] done_after;
    bit [31:0] errors_after;
    string label;
    realtime limit;
    label = reset ? $sformatf("offset %0d", offset) : "no reset";
    on_target = 0;
    quiet();
    mem.calm();
    cut_ring_restart();
    cut_program(words, expected);
    reg_read(RegDescDone, done_before);
    reg_read(RegDescError, errors_before);
    ring_log.clear();
    ring_log.recording = 1;
    framer_start = hif.framer_words;
    push_at(CutBase, words, 1'b0, 1'b0, accepted);
    check(accepted, {label, ": cut program pushed"});
    wptr = 0;
    if (reset) begin
      limit = $realtime + 20us;
      first = -1;
      while (first < 0 && $realtime < limit) begin
        @(posedge hif.clk);
        #1ps;
        first = ring_log.response_start(CutResponse);
      end
      check(first >= 0, $sformatf("%s: header of answer %0d offered", label, CutResponse));
      if (first < 0) begin
        ring_log.recording = 0;
        return;
      end
      header = ring_log.offered[first];
      target = header + cut_pace[cut_pace.size()-1] + offset;
      while (ring_log.edges < target - 1) begin
        @(posedge hif.clk);
        #1ps;
      end
      check(ring_log.edges == target - 1, $sformatf(
            "%s: AXI reset asserted in cycle %0d (now %0d)", label, target, ring_log.edges + 1));
      check(hif.framer_words - framer_start == words.size(), $sformatf(
            "%s: the framer has taken the whole program before the reset (%0d of %0d words)",
            label,
            hif.framer_words - framer_start,
            words.size()
            ));
      hif.axi_rst_n = 1'b0;

      // Read RING_WPTR at edge 2 of the reset, then release it
      apb.idle_max = 0;
      reg_read(RegRingWptr, wptr_reset);
      while (ring_log.edges < target - 1 + CutResetCycles) @(posedge hif.clk);
      #1ps;
      for (int lane = 0; lane < ring_size; lane += 4) prior[lane] = mem.read_word(ring_base + lane);
      hif.axi_rst_n = 1'b1;
      release_edge  = ring_log.edges;

      // Read RING_WPTR from the first cycle after the release, before the writer can take a word
      reg_read(RegRingWptr, wptr);
      reg_read(RegRingWptr, value);
      apb.idle_max = 2;
      check(wptr == wptr_reset && value == wptr, $sformatf(
            "%s: RING_WPTR holds 'h%0h from the assertion through the reset ('h%0h, 'h%0h)",
            label,
            wptr_reset,
            wptr,
            value
            ));
      check(ring_log.offering.exists(release_edge + 1), $sformatf(
            "%s: egress offers a word in the first cycle after the release", label));

      // Check that the cut answer kept its pace ahead of the reset
      on_target = 1;
      for (int i = 0; i < cut_pace.size() && header + cut_pace[i] < target; i++) begin
        if (first + i >= ring_log.offered.size() || ring_log.offered[first+i] != header + cut_pace[i])
          on_target = 0;
      end
    end

    // Wait until every answer has been taken and its burst has returned
    limit = $realtime + 30us;
    do begin
      repeat (50) @(posedge hif.clk);
      answers = 0;
      foreach (ring_log.last[i]) if (ring_log.last[i] && ring_log.taken[i] >= 0) answers++;
    end while ((answers < expected.size() || ring_log.pending) && $realtime < limit);
    check(answers == expected.size(), $sformatf(
          "%s: the writer takes all %0d answers (%0d)", label, expected.size(), answers));
    repeat (400) @(posedge hif.clk);
    reg_read(RegRingWptr, value);
    ring_log.recording = 0;

    // The descriptor had completed before the reset, so the reset moves no descriptor counter
    reg_read(RegDescDone, done_after);
    reg_read(RegDescError, errors_after);
    check(done_after == done_before + 1 && errors_after == errors_before, $sformatf(
          "%s: DESC_DONE counts the program once and DESC_ERROR stays (%0d, %0d)",
          label,
          done_after - done_before,
          errors_after - errors_before
          ));

    // Check the handshakes against the flush. The writer finishes the answer that it had
    // started by edge 2, taking each word as it is offered, then starts no answer until the
    // seventh edge after the release inside the block, two edges after the pin.
    if (reset) begin
      longint first_take;
      int started;
      int late;
      bit prompt;
      bit progress;
      last_word = ring_log.response_end(CutResponse);
      say($sformatf(
          "%s: header of answer %0d in cycle %0d, reset in cycle %0d, last word offered in cycle %0d and taken in cycle %0d",
          label,
          CutResponse,
          header,
          target,
          ring_log.offered[last_word],
          ring_log.taken[last_word]
          ));
      started = 0;
      late = 0;
      prompt = 1;
      progress = 0;
      first_take = -1;
      foreach (ring_log.taken[i]) begin
        bit header_word;
        longint offered;
        longint taken;
        offered = ring_log.offered[i];
        taken = ring_log.taken[i];
        header_word = i == 0 || ring_log.last[i-1];
        if (header_word) progress = taken >= 0 && taken <= target + 1;

        // Edges 1 and 2 follow the usual rules, which took every earlier word as it was offered
        if (offered < target && taken != offered) prompt = 0;
        if (offered >= target && offered <= target + 1 && prompt && taken != offered) late++;
        if (progress && offered >= target + 2 && taken != offered) late++;
        if (header_word && taken >= target + 2 && taken <= release_edge + 8) started++;
        if (first_take < 0 && taken > release_edge) first_take = taken;
      end
      check(started == 0, $sformatf(
            "%s: writer starts no answer from edge 3 of the reset to the sixth edge after the release (%0d started)",
            label,
            started
            ));
      check(late == 0, $sformatf(
            "%s: writer takes the words offered at edges 1 and 2 and the rest of the answer in progress as they are offered (%0d held)",
            label,
            late
            ));
      check(first_take < 0 || first_take > release_edge + 8, $sformatf(
            "%s: no word taken at the six edges after the release (first at edge %0d, released at edge %0d)",
            label,
            first_take,
            release_edge + 2
            ));
      check(ring_log.offering.exists(release_edge + 9), $sformatf(
            "%s: egress offers a word at the first edge at which the writer may take one", label));
    end

    // Keep the pace of the cut answer from the run without a reset
    if (!reset) begin
      first = ring_log.response_start(CutResponse);
      last_word = ring_log.response_end(CutResponse);
      check(first >= 0 && last_word >= first, {label, ": cut answer seen at the writer's input"});
      cut_pace.delete();
      for (int i = first; first >= 0 && i <= last_word; i++)
      cut_pace.push_back(ring_log.offered[i] - ring_log.offered[first]);
      if (cut_pace.size() == 0) cut_pace.push_back(0);
    end

    // Check the ring against the egress and the model
    cut_read_ring(value, wptr, prior, starts, ends);
    cut_judge(expected, starts, ends, reset, target, wptr, label);
  endtask

  // Restart the ring, then run queries and writes whose answers must all land whole
  task cut_followup(string label);
    bit [31:0] value;
    int responses_before;
    int owed;
    cut_ring_restart();
    reg_read(RegRingWptr, value);
    check(value == 0, $sformatf("RING_WPTR 0 after the restart ('h%0h)", value));
    refresh_counts();
    pushed = 0;
    completed_base = desc_done + desc_error;
    responses_before = ring_responses;
    cut_programs++;
    run({
        "sync\n",
        "status root\n",
        $sformatf("cfg bcast dom=all reg=COMMON1 val='h%0h\n", 16'h1000 + cut_programs),
        $sformatf("status ep=0..%0d root\n", cfg.num_ep - 1),
        $sformatf(
            "cfg dom=%0d reg=COMMON2 val='h%0h\n",
            cut_programs % cfg.num_ep,
            16'h2000 + cut_programs
        ),
        "status root"
        });

    // An AXI reset with no descriptor being read cuts nothing, so the model's link error count
    // stands in the root answers
    owed = model.outstanding();
    ring_hold = 0;
    host_hold = 0;
    wait_idle();
    check(ring_responses - responses_before == owed, $sformatf(
          "%s: %0d answers of the next program land from ring offset 0 (%0d)",
          label,
          owed,
          ring_responses - responses_before
          ));
  endtask

  task test_axi_reset_cut();
    bit covered[int];
    bit on_target;
    ring_log = ring_input();
    check(ring_log.present, "ring writer input monitor bound into ctm_host");
    if (!ring_log.present) return;

    // Time the cut answer on a run without a reset
    cut_run(0, 0, on_target);
    say($sformatf(
        "no reset: answer %0d offered over %0d cycles", CutResponse, cut_pace[cut_pace.size()-1] + 1
        ));
    cut_followup("no reset");

    for (int offset = CutFirstOffset; offset <= CutLastOffset; offset++) begin
      for (int attempt = 0; attempt < CutAttempts && !covered.exists(offset); attempt++) begin
        say($sformatf("AXI reset %0d cycles from the last word of an answer", offset));
        cut_run(1, offset, on_target);
        if (on_target) covered[offset] = 1;
        else say("  the cut answer lost its pace before the reset, so the offset is run again");
        cut_followup($sformatf("offset %0d", offset));
      end
    end
    for (int offset = CutFirstOffset; offset <= CutLastOffset; offset++)
      check(covered.exists(offset), $sformatf("AXI reset placed at offset %0d", offset));
    resume();
  endtask
endclass
