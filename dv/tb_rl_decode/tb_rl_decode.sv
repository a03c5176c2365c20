// Run-length decoder testbench

module tb_rl_decode;

  import ctm_pkg::*;
  import tb_rl_decode_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 300_000;
  localparam int unsigned STALL_CYCLES = 2000;
  localparam int unsigned DRAIN_CYCLES = 20;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned BUFFER_WORDS = 4;
  localparam int unsigned NEED_CYCLES = 6;
  localparam int unsigned RANDOM_RUNS = 6;

  logic clk;
  logic rst_n;
  logic in_valid;
  frm_t in_beat;
  logic in_ready;
  logic out_valid;
  frm_t out_beat;
  logic out_ready;

  ctm_rl_decode dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_i       (in_beat),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_o      (out_beat),
      .out_ready_i(out_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  random_source    rng;
  random_source    pace_rng;
  rl_expander      model;
  pacer            input_pacer;
  pacer            output_pacer;
  frm_t            stream          [$];
  string           scenario;
  int unsigned     errors;
  int unsigned     passed;
  int unsigned     failed;
  longint unsigned cycle;
  longint unsigned scenario_start;
  int unsigned     watchdog_limit;
  int unsigned     drive_index;
  bit              abandon;
  bit              driving;
  longint unsigned in_cycles       [$];
  longint unsigned out_cycles      [$];
  expect_t         matched         [$];
  int unsigned     covers          [string];

  function automatic void error(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("[%0d] %s: ERROR %s", cycle, scenario, message);
  endfunction

  function automatic void count_cover(string name);
    if (covers.exists(name)) covers[name]++;
    else covers[name] = 1;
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

  function automatic string fault_text(fault_e fault);
    case (fault)
      FaultGroupCount: return "group count outside 1 to 8";
      FaultShortPayload: return "payload shorter than 1 + 2G";
      FaultExpandedLength: return "E below 2G";
      FaultWord0Reserved: return "reserved bit in word 0";
      FaultOperation: return "operation 2 or 3";
      FaultControlReserved: return "reserved bit in a control word";
      FaultLiteralDistance: return "LITERAL with distance bits";
      FaultDistance: return "distance beyond the body output";
      FaultPastEnd: return "token past E - 2G";
      FaultPastEndLiteral: return "LITERAL past E - 2G";
      FaultShortBody: return "CRC before E - 2G words";
      FaultShortLiteral: return "LITERAL cut short by the CRC";
      default: return "none";
    endcase
  endfunction

  // Count the cover points of one beat taken from the output
  function automatic void cover_beat(expect_t entry, int unsigned index);
    case (entry.role)
      RoleLiteral: count_cover("RLSHIFT LITERAL word");
      RoleRepeat: begin
        count_cover("RLSHIFT REPEAT word");
        if (entry.distance == 1) count_cover("RLSHIFT REPEAT distance 1");
        else if (entry.distance == 2) count_cover("RLSHIFT REPEAT distance 2");
        else if (entry.distance < 32) count_cover("RLSHIFT REPEAT distance 3 to 31");
        else count_cover("RLSHIFT REPEAT distance 32");
        if ((entry.distance <= 2) && (index >= entry.distance) &&
            (out_cycles[index] - out_cycles[index-entry.distance] == longint'(entry.distance)))
        begin
          count_cover($sformatf("RLSHIFT REPEAT distance %0d back to back with its source",
                                entry.distance));
        end
      end
      RoleClose: begin
        if ((entry.fault != FaultNone) && ((entry.beat.kind == FRM_ERR &&
            entry.beat.data[7:0] inside {ERR_LENGTH, ERR_ENCODING}) ||
            (entry.beat.kind == FRM_CRC && entry.beat.good))) begin
          count_cover($sformatf("RLSHIFT fault %s", fault_text(entry.fault)));
        end
      end
      default: begin
      end
    endcase
  endfunction

  // Take output beats and check each one against the expander
  task automatic monitor();
    bit   held;
    frm_t held_beat;
    held = 1'b0;
    forever begin
      @(negedge clk);
      out_ready = !output_pacer.stall(pace_rng);
      #1;
      if (!rst_n) begin
        held = 1'b0;
        if (out_valid) error("out_valid_o asserted in reset");
        if (in_ready) error("in_ready_o asserted in reset");
        continue;
      end

      if (held && (!out_valid || (out_beat != held_beat))) begin
        error("output beat changed or withdrawn while stalled");
      end
      held = out_valid && !out_ready;
      held_beat = out_beat;

      // Note a full input buffer while a REPEAT runs
      if ((model.expected.size() != 0) && (model.expected[0].role == RoleRepeat) && in_valid &&
          !in_ready && (drive_index >= model.expected[0].control_input + 1 + BUFFER_WORDS)) begin
        count_cover("RLSHIFT input held with four words buffered during a REPEAT");
      end

      if (out_valid && out_ready) begin
        expect_t want;
        out_cycles.push_back(cycle);
        if (model.expected.size() == 0) begin
          error($sformatf("unexpected beat %s", beat_text(out_beat)));
          want.role = RolePass;
          want.beat = out_beat;
        end else begin
          want = model.expected.pop_front();
          if (out_beat != want.beat) begin
            error($sformatf("beat %0d is %s, expected %s (%s)", matched.size(), beat_text(
                            out_beat), beat_text(want.beat), want.role.name()));
          end
        end
        matched.push_back(want);
        cover_beat(want, matched.size() - 1);
      end
    end
  endtask

  // Present the stream in order, one beat held until taken, from a falling edge
  task automatic drive(int unsigned max_cycles = 0);
    bit          presenting;
    int unsigned spent;
    presenting = 1'b0;
    spent = 0;
    driving = 1'b1;
    while ((drive_index < stream.size()) && !abandon) begin
      if ((max_cycles != 0) && (spent >= max_cycles) && !presenting) break;
      spent++;
      if (!presenting) presenting = !input_pacer.stall(pace_rng);
      in_valid = presenting;
      in_beat  = presenting ? stream[drive_index] : frm_t'({pace_rng.next(), pace_rng.next()});
      #1;
      if (presenting && in_ready) begin
        in_cycles.push_back(cycle);
        drive_index++;
        presenting = 1'b0;
      end
      @(negedge clk);
    end
    in_valid = 1'b0;
    driving  = 1'b0;
  endtask

  // Queue beats for the driver and the expander
  function automatic void put(frm_t beat);
    stream.push_back(beat);
    model.take(beat);
  endfunction

  function automatic void put_packet(rl_packet packet);
    frm_t beats[$];
    packet.beats(beats);
    foreach (beats[i]) put(beats[i]);
  endfunction

  // Send a packet of another type, whole, cut or with a bad CRC
  function automatic void put_plain(pkt_type_e ptype, int unsigned length, bit crc_good = 1'b1,
                                    int cut_at = -1);
    put(make_beat(FRM_HDR, 1'b1, make_hdr(ptype, 4'(rng.next()), 16'(length))));
    for (int unsigned i = 0; i < length; i++) begin
      if (i == cut_at) begin
        put(code_beat(ERR_CUT));
        return;
      end
      put(make_beat(FRM_DATA, 1'b1, rng.chance(20) ? repeat_word(1, 5) : rng.next()));
    end
    if (cut_at == int'(length)) put(code_beat(ERR_CUT));
    else put(make_beat(FRM_CRC, crc_good, rng.next()));
  endfunction

  function automatic void put_header_error();
    put(make_beat(FRM_ERR, 1'b0, {rng.next() >> 8, ERR_HDR_CHECK}));
  endfunction

  function automatic void put_random_plain();
    pkt_type_e ptype;
    int unsigned length;
    ptype  = pkt_type_e'(rng.range(1, 7));
    length = rng.chance(10) ? rng.range(100, 400) : rng.range(0, 20);
    case (rng.below(10))
      0: put_plain(ptype, length, 1'b0);
      1: put_plain(ptype, length, 1'b1, rng.range(0, length));
      2: put_header_error();
      default: put_plain(ptype, length);
    endcase
  endfunction

  // Build an RLSHIFT of random tokens
  function automatic rl_packet random_packet(int unsigned body_max);
    rl_packet    packet;
    int unsigned widths[$];
    int unsigned frame;
    packet = new();
    packet.groups = 4'(rng.range(1, 8));
    frame = 0;
    for (int unsigned g = 0; g < packet.groups; g++) begin
      widths.push_back(rng.range(1, 32 / packet.groups));
      frame += widths[g];
    end
    packet.random_tokens(rng, rng.range(0, body_max), frame);
    packet.finish(rng, widths);
    return packet;
  endfunction

  task automatic apply_reset();
    in_valid = 1'b0;
    #2 rst_n = 1'b0;
    model.reset();
    in_cycles.delete();
    drive_index = 0;
    stream.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (out_valid) error("out_valid_o asserted in the first cycle after reset");
  endtask

  task automatic begin_scenario(string name, longint unsigned seed, pacer in_pacer,
                                pacer out_pacer);
    scenario = name;
    errors = 0;
    rng = new(seed);
    pace_rng = new(seed + 1000);
    input_pacer = in_pacer;
    output_pacer = out_pacer;
    scenario_start = cycle;
    watchdog_limit = WATCHDOG_CYCLES;
    $display("[%0d] %s: started", cycle, name);
    apply_reset();
    out_cycles.delete();
    matched.delete();
  endtask

  // Wait for every expected beat, then check that nothing more comes out
  task automatic finish_stream();
    int unsigned quiet;
    int unsigned last_count;
    quiet = 0;
    last_count = matched.size();
    while ((model.expected.size() != 0) && (quiet < STALL_CYCLES)) begin
      @(negedge clk);
      quiet = (matched.size() == last_count) ? quiet + 1 : 0;
      last_count = matched.size();
    end
    if (model.expected.size() != 0) begin
      error($sformatf("%0d beats never came, first %s (%s)", model.expected.size(), beat_text(
                      model.expected[0].beat), model.expected[0].role.name()));
    end
    repeat (DRAIN_CYCLES) @(negedge clk);
  endtask

  task automatic end_scenario();
    if (errors == 0) passed++;
    else failed++;
    $display("[%0d] %s: %s, %0d beats in, %0d beats out, %0d cycles", cycle, scenario,
             (errors == 0) ? "passed" : "FAILED", drive_index, matched.size(),
             cycle - scenario_start);
  endtask

  // Check the output timing while every word is taken: each word of an RLSHIFT leaves by the cycle
  // after the word before it or the sixth cycle after its last needed input word, whichever is
  // later, and every other beat by the cycle after it was taken or after the beat before it
  function automatic void check_timing();
    foreach (matched[i]) begin
      longint unsigned due;
      if (matched[i].needed_input >= in_cycles.size()) continue;
      if (matched[i].role == RolePass) begin
        due = in_cycles[matched[i].needed_input] + 1;
      end else begin
        due = in_cycles[matched[i].needed_input] + NEED_CYCLES;
      end
      if ((i > 0) && (out_cycles[i-1] + 1 > due)) due = out_cycles[i-1] + 1;
      if (out_cycles[i] > due) begin
        error($sformatf("beat %0d (%s of packet %0d) left %0d cycles late", i,
                        matched[i].role.name(), matched[i].packet, out_cycles[i] - due));
        break;
      end
    end
  endfunction

  task automatic run_worked_example();
    rl_packet    packet;
    word_t       body   [$];
    word_t       expect_body[14];
    pacer        quiet_in = new();
    pacer        quiet_out = new();
    begin_scenario("worked example", 1, quiet_in, quiet_out);
    packet = new();
    packet.groups = 4'd1;
    packet.word0 = 32'h0000_0010;
    packet.descriptors = {32'h000E_02C3, 32'h0000_0007};
    packet.tokens = {
      32'h0000_0001, 32'h1111_1111, 32'h2222_2222, 32'h4001_0006, 32'h0000_0000, 32'hC0C0_C0C0,
      32'h4000_0003
    };
    put_packet(packet);
    expect_body = '{
        32'h1111_1111,
        32'h2222_2222,
        32'h1111_1111,
        32'h2222_2222,
        32'h1111_1111,
        32'h2222_2222,
        32'h1111_1111,
        32'h2222_2222,
        32'h1111_1111,
        32'hC0C0_C0C0,
        32'hC0C0_C0C0,
        32'hC0C0_C0C0,
        32'hC0C0_C0C0,
        32'hC0C0_C0C0
    };

    // Check the expander itself against the example
    foreach (model.expected[i]) begin
      if (model.expected[i].role inside {RoleLiteral, RoleRepeat}) begin
        body.push_back(model.expected[i].beat.data);
      end
    end
    if (body.size() != 14) error($sformatf("expander gives %0d body words", body.size()));
    foreach (body[i]) if ((i < 14) && (body[i] != expect_body[i])) error("expander body differs");
    if (model.expected.size() != 18) error("expander gives the wrong beat count");
    drive();
    finish_stream();
    check_timing();
    end_scenario();
  endtask

  // REPEAT of each distance class with counts of 1, the distance and above it
  task automatic run_distances();
    pacer in_pacer = new(10, 2);
    pacer out_pacer = new(10, 2);
    begin_scenario("distances and counts", 2, in_pacer, out_pacer);
    foreach (distance_list[k]) begin
      rl_packet    packet;
      int unsigned distance;
      int unsigned counts[4];
      distance = distance_list[k];
      counts = '{1, distance, distance + 7, 300};
      packet = new();
      packet.groups = 4'd3;
      packet.add_literal(rng, 32);
      foreach (counts[c]) begin
        packet.add_repeat(distance, counts[c]);
        packet.add_literal(rng, 3);
      end
      packet.finish(rng, {5, 7, 9});
      put_packet(packet);
    end
    drive();
    finish_stream();
    end_scenario();
  endtask

  int unsigned distance_list[6] = '{1, 2, 3, 31, 32, 21};

  // Counts at the top of the field
  task automatic run_long_counts();
    rl_packet packet;
    pacer quiet_in = new();
    pacer out_pacer = new(3);
    begin_scenario("count of 65,536", 3, quiet_in, out_pacer);
    watchdog_limit = 600_000;

    // Fill the largest body exactly
    packet = new();
    packet.groups = 4'd1;
    packet.add_literal(rng, 1);
    packet.add_repeat(1, 65_532);
    packet.finish(rng);
    put_packet(packet);

    // Run a REPEAT of 65,536 past the end of the largest body
    packet = new();
    packet.groups = 4'd1;
    packet.add_literal(rng, 32);
    packet.add_repeat(32, MAX_COUNT);
    packet.finish(rng);
    packet.set_expanded(16'hFFFF);
    put_packet(packet);

    // Cut one short under a bad CRC
    packet = new();
    packet.groups = 4'd2;
    packet.add_literal(rng, 2);
    packet.add_repeat(2, MAX_COUNT);
    packet.finish(rng);
    packet.set_expanded(16'hFFFF);
    packet.crc_good = 1'b0;
    put_packet(packet);
    drive();
    finish_stream();
    end_scenario();
  endtask

  // Other packets and beats pass unchanged, at most one cycle later and at one beat per cycle
  task automatic run_plain_rate();
    pacer quiet_in = new();
    pacer quiet_out = new();
    begin_scenario("other packets at full rate", 4, quiet_in, quiet_out);
    repeat (60) put_random_plain();
    put_plain(PKT_SHIFT, 3000);
    drive();
    finish_stream();
    check_timing();
    foreach (matched[i]) begin
      if (out_cycles[i] > in_cycles[i] + 1) begin
        error($sformatf("beat %0d left %0d cycles after it was taken", i, out_cycles[i] -
                        in_cycles[i]));
        break;
      end
    end
    if (matched.size() != 0 &&
        (out_cycles[$] - out_cycles[0] + 1 != longint'(matched.size()))) begin
      error($sformatf("%0d beats took %0d cycles", matched.size(), out_cycles[$] - out_cycles[0] + 1
                      ));
    end
    end_scenario();
  endtask

  // Body words must leave at one per cycle while the input keeps ahead
  task automatic run_rate();
    pacer         quiet_in = new();
    pacer         quiet_out = new();
    int unsigned  body_words;
    int unsigned  repeat_words;
    longint unsigned repeat_cycles;
    longint unsigned body_cycles;
    begin_scenario("output rate", 5, quiet_in, quiet_out);
    repeat (6) begin
      rl_packet packet;
      packet = new();
      packet.groups = 4'(rng.range(1, 4));
      packet.add_literal(rng, 4);
      packet.add_repeat(4, 28);
      repeat (30) begin
        packet.add_repeat(rng.range(1, 32), rng.range(8, 40));
        case (rng.below(5))
          0: begin
            packet.add_literal(rng, 1);
            packet.add_repeat(1, rng.range(8, 20));
          end
          1: begin
            packet.add_literal(rng, 2);
            packet.add_repeat(2, rng.range(8, 20));
          end
          2: begin
            packet.add_repeat(1, 1);
            packet.add_repeat(2, 1);
            packet.add_repeat(3, 2);
          end
          3: packet.add_literal(rng, rng.range(1, 3));
          default: packet.add_repeat(rng.range(1, 32), rng.range(8, 40));
        endcase
      end
      packet.finish(rng);
      put_packet(packet);
    end
    drive();
    finish_stream();

    // Measure each packet from its first REPEAT word to its last body word
    body_words = 0;
    body_cycles = 0;
    repeat_words = 0;
    repeat_cycles = 0;
    for (int unsigned i = 0; i < matched.size(); i++) begin
      int unsigned first;
      int unsigned last;
      if (matched[i].role != RoleRepeat) continue;
      first = i;
      last  = i;
      while ((last + 1 < matched.size()) && (matched[last+1].role inside {RoleLiteral, RoleRepeat}))
      begin
        last++;
      end
      body_words += last - first + 1;
      body_cycles += out_cycles[last] - out_cycles[first] + 1;
      for (int unsigned j = first; j < last; j++) begin
        if ((matched[j].role == RoleRepeat) && (matched[j+1].role == RoleRepeat) &&
            (matched[j].control_input == matched[j+1].control_input)) begin
          repeat_words++;
          repeat_cycles += out_cycles[j+1] - out_cycles[j];
        end
      end
      i = last;
    end
    check_timing();
    $display("[%0d] %s: %0d words in REPEAT runs in %0d cycles, %0d body words across tokens in %0d cycles",
             cycle, scenario, repeat_words, repeat_cycles, body_words, body_cycles);
    if (repeat_cycles > longint'(repeat_words)) error("REPEAT runs below one word per cycle");
    if (body_cycles > longint'(body_words)) error("body below one word per cycle across tokens");
    end_scenario();
  endtask

  task automatic put_faulty(fault_e first, fault_e second, int unsigned ending);
    rl_packet packet;
    packet = random_packet(60);
    if (packet.body_words == 0) begin
      packet = new();
      packet.groups = 4'(rng.range(1, 8));
      packet.add_literal(rng, 3);
      packet.add_repeat(2, 5);
      packet.finish(rng);
    end
    packet.apply_fault(rng, first);
    if (second != FaultNone) packet.apply_fault(rng, second);
    if (ending == 1) packet.crc_good = 1'b0;
    if (ending == 2) packet.cut_at = rng.range(0, packet.payload_length());
    put_packet(packet);
    if (rng.chance(30)) put_random_plain();
  endtask

  // Every fault alone under a good CRC, a bad CRC and a cut
  task automatic run_faults_alone();
    pacer in_pacer = new(15, 2);
    pacer out_pacer = new(15, 2);
    begin_scenario("each fault alone", 6, in_pacer, out_pacer);
    for (int f = int'(FaultGroupCount); f <= int'(FaultShortLiteral); f++) begin
      for (int unsigned ending = 0; ending < 3; ending++) begin
        repeat (3) put_faulty(fault_e'(f), FaultNone, ending);
      end
    end
    drive();
    finish_stream();
    end_scenario();
  endtask

  // Every pair of faults under a good CRC, and now and then a bad one
  task automatic run_fault_pairs();
    pacer in_pacer = new(10, 1);
    pacer out_pacer = new(10, 1);
    begin_scenario("faults two at a time", 7, in_pacer, out_pacer);
    for (int f = int'(FaultGroupCount); f <= int'(FaultShortLiteral); f++) begin
      for (int g = int'(FaultGroupCount); g <= int'(FaultShortLiteral); g++) begin
        if (f == g) continue;
        put_faulty(fault_e'(f), fault_e'(g), 0);
        put_faulty(fault_e'(f), fault_e'(g), rng.chance(20) ? 1 : 0);
      end
    end
    drive();
    finish_stream();
    end_scenario();
  endtask

  // Each bit of word 0 flipped under a bad CRC
  task automatic run_word0_flips();
    pacer quiet_in = new();
    pacer quiet_out = new();
    begin_scenario("word 0 flips under a bad CRC", 8, quiet_in, quiet_out);
    for (int unsigned b = 0; b < 32; b++) begin
      rl_packet packet;
      int unsigned first;
      packet = new();
      packet.groups = 4'd2;
      packet.add_literal(rng, 3);
      packet.add_repeat(1, 3);
      packet.finish(rng);
      packet.word0[b] = !packet.word0[b];
      packet.crc_good = 1'b0;
      first = model.expected.size() + matched.size();
      put_packet(packet);
      drive();
      finish_stream();
      $display("[%0d] %s: bit %0d, E %0d, %0d beats, closed %0d cycles after the CRC beat",
               cycle, scenario, b, packet.word0[15:0], matched.size() - first,
               out_cycles[$] - in_cycles[$]);
    end
    check_timing();
    end_scenario();
  endtask

  // A cut at every position of a short packet, and after its header alone
  task automatic run_cuts();
    pacer in_pacer = new(20, 2);
    pacer out_pacer = new(20, 2);
    begin_scenario("cut at every position", 9, in_pacer, out_pacer);
    for (int unsigned at = 0; at <= 11; at++) begin
      rl_packet packet;
      packet = new();
      packet.groups = 4'd2;
      packet.add_literal(rng, 2);
      packet.add_repeat(1, 3);
      packet.add_literal(rng, 1);
      packet.finish(rng);
      packet.cut_at = at;
      put_packet(packet);
      put_plain(PKT_CFG, 2);
    end
    drive();
    finish_stream();
    end_scenario();
  endtask

  // Network reset in the middle of a long REPEAT, with and without input waiting
  task automatic run_reset_in_repeat();
    pacer quiet_in = new();
    pacer out_pacer = new(5);
    begin_scenario("network reset during a long REPEAT", 10, quiet_in, out_pacer);
    for (int unsigned round = 0; round < 4; round++) begin
      rl_packet packet;
      int unsigned wait_beats;
      packet = new();
      packet.groups = 4'd1;
      packet.add_literal(rng, 3);
      packet.add_repeat(3, 20_000);
      if (round[0]) packet.add_literal(rng, 20);
      packet.finish(rng);
      put_packet(packet);
      put_plain(PKT_STATUS, 1);
      wait_beats = rng.range(100, 5000);
      abandon = 1'b0;
      fork
        drive();
      join_none
      while (matched.size() < wait_beats) @(negedge clk);

      // Leave the input as it stands, held or not, because the reset clears it
      abandon = 1'b1;
      wait (!driving);
      abandon = 1'b0;
      $display("[%0d] %s: reset after %0d beats out, %0d beats in", cycle, scenario,
               matched.size(), drive_index);
      apply_reset();
      matched.delete();
      out_cycles.delete();

      // Send fresh traffic from the first cycle after the release
      put_packet(random_packet(100));
      put_random_plain();
      put_packet(random_packet(100));
      drive();
      finish_stream();
      apply_reset();
      matched.delete();
      out_cycles.delete();
    end
    end_scenario();
  endtask

  // Short tokens of every kind with the output stalled in fixed patterns, so that a stall meets
  // every phase of a token boundary while the input buffer is full
  task automatic run_token_boundaries();
    pacer quiet_in = new();
    pacer out_pacer = new();
    bit   patterns[$][$];
    patterns = '{'{1'b1, 1'b0}, '{1'b0, 1'b1, 1'b1}, '{1'b1, 1'b0, 1'b0}, '{1'b0, 1'b0, 1'b1, 1'b0, 1'b1},
                 '{1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0}, '{1'b0, 1'b0, 1'b0, 1'b1}};
    begin_scenario("token boundaries under backpressure", 11, quiet_in, out_pacer);
    foreach (patterns[p]) begin
      out_pacer.pattern = patterns[p];

      // Build two packets back to back, each with every short token after a full history
      repeat (2) begin
        rl_packet packet;
        int unsigned distances[5] = '{1, 2, 3, 31, 32};
        packet = new();
        packet.groups = 4'(rng.range(1, 8));
        packet.add_literal(rng, 32);
        foreach (distances[d]) begin
          for (int unsigned count = 1; count <= 3; count++) begin
            packet.add_repeat(distances[d], count);
            packet.add_literal(rng, rng.range(1, 3));
            packet.add_repeat(distances[d], count);
            packet.add_repeat(1, 1);
            packet.add_repeat(2, 2);
          end
        end
        packet.finish(rng);
        put_packet(packet);
      end
      put_plain(PKT_CFG, 2);
      drive();
      finish_stream();
      $display("[%0d] %s: stall pattern %0d done, %0d beats out", cycle, scenario, p,
               matched.size());
    end
    end_scenario();
  endtask

  // A REPEAT whose distance equals the history filled so far, and one that reaches one word beyond
  task automatic run_fill_limits();
    pacer quiet_in = new();
    pacer quiet_out = new();
    int unsigned distances[10] = '{1, 2, 3, 7, 8, 9, 16, 17, 31, 32};
    begin_scenario("distance at the fill limit", 12, quiet_in, quiet_out);
    foreach (distances[k]) begin
      rl_packet packet;
      int unsigned distance;
      distance = distances[k];

      // Reach back exactly as far as the body goes, after a LITERAL and after a REPEAT
      packet = new();
      packet.groups = 4'd1;
      packet.add_literal(rng, distance);
      packet.add_repeat(distance, 2 * distance + 1);
      packet.finish(rng);
      put_packet(packet);
      packet = new();
      packet.groups = 4'd2;
      packet.add_literal(rng, 1);
      if (distance > 1) packet.add_repeat(1, distance - 1);
      packet.add_repeat(distance, distance + 3);
      packet.finish(rng);
      put_packet(packet);

      // Reach one word beyond it
      packet = new();
      packet.groups = 4'd1;
      if (distance > 1) packet.add_literal(rng, distance - 1);
      packet.add_repeat(distance, 4);
      packet.add_literal(rng, 2);
      packet.finish(rng);
      put_packet(packet);
    end

    // Reach 32 back from a history that has long been full
    begin
      rl_packet packet;
      packet = new();
      packet.groups = 4'd3;
      packet.add_literal(rng, 40);
      packet.add_repeat(32, 100);
      packet.add_repeat(31, 33);
      packet.add_repeat(32, 1);
      packet.finish(rng);
      put_packet(packet);
    end
    drive();
    finish_stream();
    check_timing();
    end_scenario();
  endtask

  // Bodies of zero, one and two words with G of 1 and 8, closed by a good CRC, a bad CRC and a cut
  task automatic run_small_bodies();
    pacer quiet_in = new();
    pacer quiet_out = new();
    begin_scenario("bodies of zero to two words", 13, quiet_in, quiet_out);
    for (int unsigned ending = 0; ending < 3; ending++) begin
      int unsigned group_counts[2] = '{1, 8};
      foreach (group_counts[g]) begin
        for (int unsigned shape = 0; shape < 8; shape++) begin
          rl_packet packet;
          packet = new();
          packet.groups = 4'(group_counts[g]);
          case (shape)
            0: packet.finish(rng);
            1: begin
              packet.add_literal(rng, 1);
              packet.finish(rng);
              packet.set_expanded(2 * group_counts[g]);
            end
            2: begin
              packet.add_literal(rng, 1);
              packet.finish(rng);
            end
            3: begin
              packet.add_literal(rng, 2);
              packet.finish(rng);
              packet.set_expanded(2 * group_counts[g] + 1);
            end
            4: begin
              packet.finish(rng);
              packet.set_expanded(2 * group_counts[g] + 1);
            end
            5: begin
              packet.add_literal(rng, 1);
              packet.add_repeat(1, 1);
              packet.finish(rng);
            end
            6: begin
              packet.add_literal(rng, 1);
              packet.add_repeat(1, 2);
              packet.finish(rng);
              packet.set_expanded(2 * group_counts[g] + 2);
            end
            default: begin
              packet.add_literal(rng, 1);
              packet.add_repeat(1, 1);
              packet.finish(rng);
              packet.set_expanded(2 * group_counts[g] + 1);
            end
          endcase
          if (ending == 1) packet.crc_good = 1'b0;
          if (ending == 2) packet.cut_at = packet.payload_length();
          put_packet(packet);
        end
      end
    end
    drive();
    finish_stream();
    check_timing();
    end_scenario();
  endtask

  // The closing beat meets the end of a REPEAT at every offset, followed at once by the next header
  task automatic run_repeat_close();
    pacer quiet_in = new();
    pacer quiet_out = new();
    pacer out_pacer = new(30, 2);
    begin_scenario("closing beat around a REPEAT", 14, quiet_in, quiet_out);
    for (int unsigned round = 0; round < 2; round++) begin
      if (round == 1) output_pacer = out_pacer;
      for (int unsigned count = 1; count <= 10; count++) begin
        for (int unsigned ending = 0; ending < 5; ending++) begin
          rl_packet packet;
          packet = new();
          packet.groups = 4'(rng.range(1, 3));
          packet.add_literal(rng, 2);
          packet.add_repeat(rng.range(1, 2), count);
          packet.finish(rng);
          case (ending)
            1: packet.set_expanded(packet.expanded() + 1);
            2: packet.set_expanded(packet.expanded() - 1);
            3: packet.crc_good = 1'b0;
            4: packet.cut_at = packet.payload_length();
            default: begin
            end
          endcase
          put_packet(packet);
        end
      end
      put_plain(PKT_STATUS, 2);
      drive();
      finish_stream();
      if (round == 0) check_timing();
    end
    end_scenario();
  endtask

  // Reset at every cycle of a stream that passes through each mode of the decoder, then new
  // packets from the first cycle after the release
  task automatic run_reset_every_cycle();
    pacer quiet_in = new();
    pacer out_pacer = new(20, 1);
    begin_scenario("reset at every cycle of a stream", 15, quiet_in, out_pacer);
    for (int unsigned offset = 0; offset < 70; offset++) begin
      rl_packet packet;
      packet = new();
      packet.groups = 4'd2;
      packet.add_literal(rng, 3);
      packet.add_repeat(2, 9);
      packet.add_literal(rng, 2);
      packet.finish(rng);
      put_packet(packet);
      packet = new();
      packet.groups = 4'd1;
      packet.add_literal(rng, 4);
      packet.add_repeat(3, 5);
      packet.finish(rng);
      packet.set_expanded(packet.expanded() - 2);
      put_packet(packet);
      put_plain(PKT_CFG, 2);
      abandon = 1'b0;
      fork
        drive();
      join_none
      repeat (offset) @(negedge clk);
      abandon = 1'b1;
      wait (!driving);
      abandon = 1'b0;
      apply_reset();
      matched.delete();
      out_cycles.delete();

      put_packet(random_packet(40));
      put_plain(PKT_LAUNCH, 1);
      drive();
      finish_stream();
      apply_reset();
      matched.delete();
      out_cycles.delete();
    end
    end_scenario();
  endtask

  // Beats of a later packet that wait in the buffer behind a REPEAT leave one per cycle once the
  // RLSHIFT has closed, each by the cycle after it was taken or after the beat before it
  task automatic run_plain_behind_repeat();
    pacer quiet_in = new();
    pacer quiet_out = new();
    longint unsigned longest;
    begin_scenario("plain packet behind a REPEAT", 16, quiet_in, quiet_out);
    longest = 0;
    repeat (4) begin
      rl_packet packet;
      packet = new();
      packet.groups = 4'd1;
      packet.add_literal(rng, 1);
      packet.add_repeat(1, rng.range(20, 60));
      packet.finish(rng);
      put_packet(packet);
      put_plain(PKT_CFG, 2);
      put_plain(PKT_STATUS, 1);
    end
    drive();
    finish_stream();
    check_timing();
    foreach (matched[i]) begin
      longint unsigned due;
      if (matched[i].role != RolePass) continue;
      due = in_cycles[matched[i].needed_input] + 1;
      if ((i > 0) && (out_cycles[i-1] + 1 > due)) due = out_cycles[i-1] + 1;
      if (out_cycles[i] - in_cycles[matched[i].needed_input] > longest) begin
        longest = out_cycles[i] - in_cycles[matched[i].needed_input];
      end
      if (out_cycles[i] > due) begin
        error($sformatf("beat %0d of packet %0d left %0d cycles late", i, matched[i].packet,
                        out_cycles[i] - due));
        break;
      end
    end
    $display("[%0d] %s: a beat of another packet left at most %0d cycles after it was taken",
             cycle, scenario, longest);
    end_scenario();
  endtask

  task automatic run_random(int unsigned index);
    pacer in_pacer;
    pacer out_pacer;
    case (index % 3)
      0: begin
        in_pacer  = new(20, 2);
        out_pacer = new(5);
      end
      1: begin
        in_pacer  = new(5);
        out_pacer = new(30, 3);
      end
      default: begin
        in_pacer  = new(40, 3);
        out_pacer = new(40, 3);
      end
    endcase
    begin_scenario($sformatf("random stream %0d", index), 100 + index, in_pacer, out_pacer);
    repeat (120) begin
      int unsigned pick;
      pick = rng.below(100);
      if (pick < 45) begin
        rl_packet packet;
        packet = random_packet(rng.chance(10) ? 3000 : 200);
        if (rng.chance(10)) packet.crc_good = 1'b0;
        else if (rng.chance(5)) packet.cut_at = rng.range(0, packet.payload_length());
        put_packet(packet);
      end else if (pick < 65) begin
        put_faulty(fault_e'(rng.range(int'(FaultGroupCount), int'(FaultShortLiteral))), FaultNone,
                   rng.below(3));
      end else begin
        put_random_plain();
      end
    end
    drive();
    finish_stream();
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
    in_beat = '0;
    out_ready = 1'b0;
    drive_index = 0;
    abandon = 1'b0;
    driving = 1'b0;
    model = new();
    input_pacer = new();
    output_pacer = new();
    pace_rng = new(0);
    scenario = "power-on";
    errors = 0;

    // Start with a reset edge so that every flop sees it
    #1 rst_n = 1'b0;
    fork
      monitor();
    join_none
    @(negedge clk);

    run_worked_example();
    run_distances();
    run_long_counts();
    run_plain_rate();
    run_rate();
    run_faults_alone();
    run_fault_pairs();
    run_word0_flips();
    run_cuts();
    run_reset_in_repeat();
    run_token_boundaries();
    run_fill_limits();
    run_small_bodies();
    run_repeat_close();
    run_reset_every_cycle();
    run_plain_behind_repeat();
    for (int unsigned index = 1; index <= RANDOM_RUNS; index++) run_random(index);

    foreach (covers[name]) $display("[tb_rl_decode] cover %s: %0d", name, covers[name]);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
