// Framer testbench

module tb_framer;

  import ctm_pkg::*;
  import tb_framer_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned DRAIN_CYCLES = 24;
  localparam int unsigned STALL_CYCLES = 2000;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned CUT_HOLD_CYCLES = 30;
  localparam int unsigned RANDOM_RUNS = 8;

  logic         clk;
  logic         rst_n;
  logic         in_valid;
  word_t        in_data;
  logic         in_ready;
  logic         in_cut;
  logic         out_valid;
  frm_t         out_beat;
  logic         out_ready;
  logic         synced;
  logic  [15:0] link_errors;
  logic  [15:0] header_errors;
  logic  [31:0] words;

  ctm_framer dut (
      .test_mode_i(1'b0),
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .in_valid_i     (in_valid),
      .in_data_i      (in_data),
      .in_ready_o     (in_ready),
      .in_cut_i       (in_cut),
      .out_valid_o    (out_valid),
      .out_o          (out_beat),
      .out_ready_i    (out_ready),
      .synced_o       (synced),
      .link_errors_o  (link_errors),
      .header_errors_o(header_errors),
      .words_o        (words)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  random_source    rng;
  random_source    pace_rng;
  framer_model     model;
  stream_builder   builder;
  pacer            input_pacer;
  pacer            output_pacer;
  string           scenario;
  int unsigned     errors;
  int unsigned     passed;
  int unsigned     failed;
  longint unsigned cycle;
  longint unsigned scenario_start;
  int unsigned     watchdog_limit;
  frm_t            observed           [$];
  int unsigned     beats;
  longint unsigned first_beat_cycle;
  longint unsigned last_beat_cycle;
  int unsigned     accepts;
  longint unsigned first_accept_cycle;
  longint unsigned last_accept_cycle;
  int unsigned     drive_index;
  bit              hunt_guard;
  int unsigned     hunt_guard_index;
  bit              hold_output_on_cut;
  int unsigned     output_hold;

  function automatic void error(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("[%0d] %s: ERROR %s", cycle, scenario, message);
  endfunction

  function automatic string beat_text(frm_t beat);
    string kind;
    case (beat.kind)
      FRM_HDR:  kind = "HDR";
      FRM_DATA: kind = "DATA";
      FRM_CRC:  kind = "CRC";
      default:  kind = "ERR";
    endcase
    return $sformatf("%s good=%0d data=%08h", kind, beat.good, beat.data);
  endfunction

  // Count cycles and stop a hung scenario
  always @(posedge clk) begin
    cycle = cycle + 1;
    if ((cycle - scenario_start) > longint'(watchdog_limit)) begin
      $display("[%0d] %s: ERROR watchdog expired after %0d cycles", cycle, scenario,
               watchdog_limit);
      failed++;
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
  end

  // Take output beats and check each one against the model
  task automatic monitor();
    bit   held;
    frm_t held_beat;
    frm_t want;
    held = 1'b0;
    forever begin
      @(negedge clk);
      if (output_hold != 0) begin
        out_ready = 1'b0;
        output_hold--;
      end else begin
        out_ready = !output_pacer.stall(pace_rng);
      end
      #1;
      if (!rst_n) begin
        held = 1'b0;
        if (out_valid) error("out_valid_o asserted in reset");
        if (in_ready) error("in_ready_o asserted in reset");
        if (synced) error("synced_o asserted in reset");
        continue;
      end

      if (held && (!out_valid || (out_beat != held_beat))) begin
        error("output beat changed while stalled");
      end
      held = out_valid && !out_ready;
      held_beat = out_beat;

      if (hunt_guard && synced && (drive_index < hunt_guard_index)) begin
        error($sformatf("synchronized at item %0d before any sync sequence", drive_index));
      end

      if (out_valid && out_ready) begin
        observed.push_back(out_beat);
        if (beats == 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        beats++;
        if (model.expected.try_get(want) == 0) begin
          error($sformatf("unexpected beat %s", beat_text(out_beat)));
        end else if (out_beat != want) begin
          error($sformatf(
                "beat %0d is %s, expected %s", beats - 1, beat_text(out_beat), beat_text(want)));
        end
      end
    end
  endtask

  // Present the built items in order, starting and ending at a falling edge
  task automatic drive(int unsigned max_cycles = 0);
    bit          presenting;
    int unsigned spent;
    presenting = 1'b0;
    spent = 0;
    drive_index = 0;
    while (drive_index < builder.items.size()) begin
      if ((max_cycles != 0) && (spent >= max_cycles)) break;
      spent++;
      in_cut = 1'b0;

      // Pulse a cut, sometimes with the next word in the same cycle, which belongs after it
      if (!presenting && builder.items[drive_index].cut) begin
        in_cut = 1'b1;
        drive_index++;
        if (hold_output_on_cut) output_hold = CUT_HOLD_CYCLES;
        presenting = (drive_index < builder.items.size()) && !builder.items[drive_index].cut &&
            pace_rng.chance(50);
      end else if (!presenting) begin
        presenting = !input_pacer.stall(pace_rng);
      end

      in_valid = presenting;
      in_data  = presenting ? builder.items[drive_index].data : word_t'(pace_rng.next());
      #1;
      if (presenting && in_ready) begin
        if (accepts == 0) first_accept_cycle = cycle;
        last_accept_cycle = cycle;
        accepts++;
        drive_index++;
        presenting = 1'b0;
      end
      @(negedge clk);
    end
    in_valid = 1'b0;
    in_cut   = 1'b0;
  endtask

  // Reset the framer asynchronously and release it at a falling edge
  task automatic apply_reset();
    in_valid = 1'b0;
    in_cut   = 1'b0;
    #2 rst_n = 1'b0;
    model.reset();
    repeat (3) @(negedge clk);
    if ((words != 0) || (link_errors != 0) || (header_errors != 0)) begin
      error("counters not cleared by reset");
    end
    rst_n = 1'b1;
  endtask

  task automatic begin_scenario(string name, longint unsigned seed, pacer in_pacer,
                                pacer out_pacer);
    scenario = name;
    errors = 0;
    rng = new(seed);
    pace_rng = new(seed + 1000);
    builder = new(rng, model);
    input_pacer = in_pacer;
    output_pacer = out_pacer;
    observed.delete();
    beats = 0;
    accepts = 0;
    hunt_guard = 1'b0;
    hold_output_on_cut = 1'b0;
    output_hold = 0;
    scenario_start = cycle;
    watchdog_limit = WATCHDOG_CYCLES;
    $display("[%0d] %s: started", cycle, name);
    apply_reset();
  endtask

  // Wait for every expected beat, then check that nothing more comes out
  task automatic finish_stream();
    int unsigned quiet;
    int unsigned last_beats;
    frm_t        missing;
    quiet = 0;
    last_beats = beats;
    while ((model.expected.num() != 0) && (quiet < STALL_CYCLES)) begin
      @(negedge clk);
      quiet = (beats == last_beats) ? quiet + 1 : 0;
      last_beats = beats;
    end
    if (model.expected.num() != 0) begin
      void'(model.expected.try_peek(missing));
      error($sformatf("%0d beats never came, first %s", model.expected.num(), beat_text(missing)));
    end
    output_hold = 0;
    repeat (DRAIN_CYCLES) @(negedge clk);
    if (words != model.words) error($sformatf("words_o %0d, expected %0d", words, model.words));
    if (link_errors != model.link_errors) begin
      error($sformatf("link_errors_o %0d, expected %0d", link_errors, model.link_errors));
    end
    if (header_errors != model.header_errors) begin
      error($sformatf("header_errors_o %0d, expected %0d", header_errors, model.header_errors));
    end
    if (synced != model.synced()) error($sformatf("synced_o %0d at the end", synced));
  endtask

  task automatic end_scenario();
    if (errors == 0) passed++;
    else failed++;
    $display("[%0d] %s: %s, %0d words in, %0d beats out, %0d cycles", cycle, scenario,
             (errors == 0) ? "passed" : "FAILED", accepts, beats, cycle - scenario_start);
  endtask

  // Check that every header error is followed directly by the first header after the next sync
  task automatic check_recovery_points();
    int unsigned marker;
    marker = 0;
    foreach (observed[i]) begin
      if ((observed[i].kind == FRM_ERR) && (observed[i].data[7:0] == ERR_HDR_CHECK)) begin
        if (marker >= builder.recovery_headers.size()) begin
          error("header error with no recovery point");
        end else if ((i + 1 >= observed.size()) || (observed[i+1].kind != FRM_HDR) ||
                     (observed[i+1].data != builder.recovery_headers[marker])) begin
          error(
              $sformatf(
              "recovery %0d did not resume at header %08h", marker, builder.recovery_headers[marker]
              ));
        end
        marker++;
      end
    end
    if (marker != builder.recovery_headers.size()) begin
      error($sformatf(
            "%0d header errors for %0d recovery points", marker, builder.recovery_headers.size()));
    end
  endtask

  // Check zlib against its known value, and the package CRC step against zlib
  task automatic run_crc_reference();
    int unsigned byte_crc;
    int unsigned zlib_crc;
    word_t       register_crc;
    scenario = "crc reference";
    errors = 0;
    rng = new(1);
    $display("[%0d] %s: started", cycle, scenario);

    byte_crc = 0;
    for (int i = 0; i < 9; i++) byte_crc = ctm_zlib_crc32_byte(byte_crc, 8'h31 + 8'(i));
    if (byte_crc != 32'hCBF4_3926) error("zlib check value of 123456789");

    repeat (200) begin
      int unsigned length;
      length = rng.range(0, 40);
      byte_crc = 0;
      zlib_crc = 0;
      register_crc = CRC_INIT;
      for (int w = 0; w < length; w++) begin
        word_t data;
        data = rng.next();
        for (int b = 0; b < 4; b++) byte_crc = ctm_zlib_crc32_byte(byte_crc, data[b*8+:8]);
        zlib_crc = ctm_zlib_crc32_word(zlib_crc, data);
        register_crc = crc32_word(register_crc, data);
      end
      if (byte_crc != zlib_crc) error("byte and word forms of zlib disagree");
      if (~register_crc != zlib_crc) error("crc32_word disagrees with zlib");
    end
    if (errors == 0) passed++;
    else failed++;
    $display("[%0d] %s: %s", cycle, scenario, (errors == 0) ? "passed" : "FAILED");
  endtask

  task automatic run_clean();
    pacer quiet_in = new();
    pacer quiet_out = new();
    begin_scenario("clean packets", 10, quiet_in, quiet_out);
    builder.put_idle(2);
    builder.put_sync();
    for (int length = 0; length < 9; length++) begin
      builder.put_packet(4'(1 + length % 6), 4'(length), length, '0, 1'b0, -1, 1'b0);
      builder.put_idle(length % 3);
    end
    builder.put_sync();
    builder.put_packet(PKT_SHIFT, 4'h2, 12);
    builder.put_packet(4'h7, 4'h0, 3);
    builder.put_packet(PKT_CFG, 4'h0, 2, '0, 1'b1);
    builder.put_packet(PKT_STATUS, 4'h0, 1);
    drive();
    finish_stream();
    end_scenario();
  endtask

  task automatic run_header_recovery();
    pacer in_pacer = new(10, 2);
    pacer out_pacer = new(10, 2);
    begin_scenario("header error recovery", 11, in_pacer, out_pacer);
    builder.put_sync();
    builder.put_clean_packet(8);
    for (int b = 0; b < 32; b++) begin
      builder.put_idle(b % 2);
      builder.put_packet(4'(rng.range(1, 6)), 4'(rng.next()), rng.range(4, 40), 32'h1 << b);

      // Send near misses of the sync sequence
      builder.put_word(SYNC_WORD0);
      builder.put_word(SYNC_WORD1);
      builder.put_word('0);
      builder.put_word(SYNC_WORD1);
      builder.put_word(SYNC_WORD2);
      builder.put_word(SYNC_WORD0);
      builder.put_word(SYNC_WORD2);
      builder.put_recovery(1'b0);
      builder.put_clean_packet(20);
    end
    drive();
    finish_stream();
    check_recovery_points();
    end_scenario();
  endtask

  task automatic run_hunt_zero_runs();
    pacer in_pacer = new(5, 1);
    pacer out_pacer = new(5, 1);
    begin_scenario("zero runs while hunting", 12, in_pacer, out_pacer);
    hunt_guard = 1'b1;
    repeat (400) begin
      builder.put_idle(rng.range(1, 24));
      builder.put_word(builder.random_header(60));
      if (rng.chance(30)) builder.put_clean_packet(40);
      if (rng.chance(10)) builder.put_word(SYNC_WORD0);
    end
    builder.put_idle(1);
    hunt_guard_index = builder.items.size();
    builder.put_recovery(1'b0);
    drive();
    finish_stream();
    if ((observed.size() == 0) || (observed[0].kind != FRM_HDR) ||
        (observed[0].data != builder.recovery_headers[0])) begin
      error("first beat is not the header after the sync sequence");
    end
    end_scenario();
  endtask

  // Build cuts of every kind, each followed by a sync sequence
  task automatic cut_program(int unsigned count);
    builder.put_sync();
    builder.put_packet(PKT_CFG, 4'h0, 10, '0, 1'b0, 1);
    builder.put_recovery(1'b0);
    builder.put_packet(PKT_SHIFT, 4'h1, 10, '0, 1'b0, 6);
    builder.put_recovery(1'b0);
    builder.put_packet(PKT_LAUNCH, 4'h0, 3, '0, 1'b0, 4);
    builder.put_recovery(1'b0);
    builder.put_packet(PKT_STATUS, 4'h0, 0, '0, 1'b0, 1);
    builder.put_recovery(1'b0);
    builder.put_clean_packet(5);
    builder.put_cut();
    builder.put_cut();
    builder.put_idle(3);
    builder.put_word(SYNC_WORD0);
    builder.put_word(SYNC_WORD1);
    builder.put_cut();
    builder.put_word(SYNC_WORD2);
    builder.put_clean_packet(5);
    builder.put_recovery(1'b0);
    repeat (count) begin
      int unsigned length;
      length = rng.range(0, 60);
      case (rng.below(
          4
      ))
        0: begin
          builder.put_packet(4'(rng.range(1, 6)), 4'(rng.next()), length, '0, 1'b0, rng.range(
                             1, length + 1));
          builder.put_recovery(1'b1);
        end
        1: begin
          builder.put_idle(rng.range(0, 2));
          builder.put_cut();
          builder.put_recovery(1'b1);
        end
        2: begin
          builder.put_packet(4'(rng.range(1, 6)), 4'(rng.next()), length, builder.random_flip(),
                             1'b0, rng.range(1, length + 1));
          builder.put_recovery(1'b1);
        end
        default: begin
          builder.put_idle(rng.range(0, 2));
          builder.put_clean_packet(60);
        end
      endcase
    end
  endtask

  task automatic run_cuts();
    pacer in_pacer = new(10, 2);
    pacer out_pacer = new(10, 2);
    begin_scenario("cuts", 13, in_pacer, out_pacer);
    cut_program(60);
    drive();
    finish_stream();
    end_scenario();
  endtask

  task automatic run_cut_under_backpressure();
    pacer in_pacer = new(0);
    pacer out_pacer = new(30, 5);
    begin_scenario("cut held under backpressure", 14, in_pacer, out_pacer);
    hold_output_on_cut = 1'b1;
    cut_program(60);
    drive();
    finish_stream();
    end_scenario();
  endtask

  task automatic run_throughput();
    pacer quiet_in = new();
    pacer quiet_out = new();
    begin_scenario("back-to-back throughput", 15, quiet_in, quiet_out);
    builder.put_sync();
    repeat (64) begin
      if (rng.chance(10)) builder.put_packet(4'(rng.range(1, 6)), 4'(rng.next()), 0);
      else builder.put_clean_packet(300);
    end
    drive();
    finish_stream();
    $display("[%0d] %s: %0d words accepted in %0d cycles, %0d beats in %0d cycles", cycle,
             scenario, accepts, last_accept_cycle - first_accept_cycle + 1, beats,
             last_beat_cycle - first_beat_cycle + 1);
    if (longint'(accepts) != (last_accept_cycle - first_accept_cycle + 1)) begin
      error("input did not sustain one word per cycle");
    end
    if (longint'(beats) != (last_beat_cycle - first_beat_cycle + 1)) begin
      error("output did not sustain one beat per cycle");
    end
    end_scenario();
  endtask

  task automatic run_long_packets();
    pacer in_pacer = new(5, 1);
    pacer out_pacer = new(5, 1);
    begin_scenario("long packets", 16, in_pacer, out_pacer);
    builder.put_sync();
    builder.put_packet(PKT_SHIFT, 4'h1, 1000);
    builder.put_idle(1);
    builder.put_packet(PKT_SHIFT, 4'h2, 4095);
    builder.put_packet(PKT_SHIFT, 4'h3, 301, '0, 1'b1);
    builder.put_packet(PKT_SHIFT, 4'h8, 65535);
    builder.put_packet(PKT_CFG, 4'h0, 2);
    builder.put_packet(PKT_SHIFT, 4'h4, 20000, '0, 1'b0, 12345);
    builder.put_recovery(1'b0);
    drive();
    finish_stream();
    end_scenario();
  endtask

  task automatic run_reset_mid_traffic();
    pacer in_pacer = new(10, 2);
    pacer out_pacer = new(20, 3);
    begin_scenario("reset in mid-traffic", 17, in_pacer, out_pacer);
    repeat (4) begin
      builder = new(rng, model);
      builder.random_program(40, 0);
      drive(rng.range(50, 1500));
      $display("[%0d] %s: reset after %0d of %0d items", cycle, scenario, drive_index,
               builder.items.size());

      // Resume traffic in the first cycle after the release
      apply_reset();
      builder = new(rng, model);
      builder.put_sync();
      repeat (20) builder.put_clean_packet(40);
      drive();
      finish_stream();
    end
    end_scenario();
  endtask

  task automatic run_saturation();
    pacer quiet_in = new();
    pacer quiet_out = new();
    begin_scenario("counter saturation", 18, quiet_in, quiet_out);
    watchdog_limit = 800_000;
    repeat (COUNTER_MAX + 5) builder.put_cut();
    repeat (COUNTER_MAX + 5) begin
      builder.put_sync();
      builder.put_word(build_header(PKT_CFG, 4'h0, 16'd5) ^ 32'h0010_0000);
    end
    drive();
    finish_stream();
    end_scenario();
  endtask

  task automatic run_random(int unsigned index);
    pacer in_pacer;
    pacer out_pacer;
    case (index % 4)
      0: begin
        in_pacer  = new();
        out_pacer = new();
      end
      1: begin
        in_pacer  = new(20, 2);
        out_pacer = new(5);
      end
      2: begin
        in_pacer  = new(5);
        out_pacer = new(30, 3);
      end
      default: begin
        in_pacer  = new(40, 3);
        out_pacer = new(40, 3);
      end
    endcase
    begin_scenario($sformatf("random stream %0d", index), 100 + index, in_pacer, out_pacer);
    builder.allow_full_sync = index[0];
    builder.random_program(300, 2);
    drive();
    finish_stream();
    $display("[%0d] %s: %0d packets, %0d header faults, %0d crc faults, %0d cuts", cycle, scenario,
             builder.packets, builder.header_faults, builder.crc_faults, builder.cuts);
    end_scenario();
  endtask

  initial begin
    cycle = 0;
    scenario_start = 0;
    watchdog_limit = WATCHDOG_CYCLES;
    passed = 0;
    failed = 0;
    rst_n = 1'b1;
    in_valid = 1'b0;
    in_data = '0;
    in_cut = 1'b0;
    out_ready = 1'b0;
    model = new();
    input_pacer = new();
    output_pacer = new();
    pace_rng = new(0);

    // Start with a reset edge so that every flop sees it
    #1 rst_n = 1'b0;
    fork
      monitor();
    join_none
    @(negedge clk);

    run_crc_reference();
    run_clean();
    run_header_recovery();
    run_hunt_zero_runs();
    run_cuts();
    run_cut_under_backpressure();
    run_throughput();
    run_long_packets();
    run_reset_mid_traffic();
    run_saturation();
    for (int unsigned index = 1; index <= RANDOM_RUNS; index++) run_random(index);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
