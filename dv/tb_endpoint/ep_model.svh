// Endpoint reference model

class ep_expected_rsp;
  word_t words[$];
  word_t care[$];
  bit is_status;
  bit is_unload;
  int dropped_low;
  bit is_wrap;
  int wrap_packet;
  int wrap_seq;
  // A SIGN with CHECK or REPORT set that is still owed its completion. One without REPORT sends
  // nothing and is only kept so that a domain loss can retire it.
  bit is_sign;
  bit silent;
  bit sign_check;
  bit sign_report;
  logic [15:0] sign_id;
  // Missed checks that a CLEAR behind the query took from the count before the answer was built
  int missed_cleared;
  // The stall count must equal the empty pulse slots that the testbench counted on the pins
  bit check_stalls;
endclass

// Testbench wrapper: a 4-bit WIR and one data register, both entering at the top
localparam int unsigned WRAP_DR_LEN = 9;
localparam logic [3:0] WRAP_WIR_CAPTURE = 4'b1001;
localparam logic [WRAP_DR_LEN-1:0] WRAP_DR_CAPTURE = 9'h1A5;

class ep_model;
  int unsigned ep_id;
  int unsigned hop;
  int unsigned max_chains;

  // Registers
  ep_group_t group;
  ep_shape_t shape;
  logic [15:0] length;

  // Domain as seen by the traffic
  bit up;

  // Open pattern
  bit active;
  int cycles_left;
  int bits;
  int chains;
  resp_mode_e mode;
  bit acc[$];

  bit missed;
  int dropped;
  int missed_checks;

  // A good END that leaves the load open is held, and the next entry carries its commit. The
  // endpoint may instead queue an END on its own once its queue has stayed empty, so each entry
  // keeps the range of SHIFT messages, numbered from 1, whose held ENDs it would carry. A good END
  // with neither a held commit nor shift data queued since the last commit takes no entry.
  bit commit_pending;
  bit uncommitted;
  int held_first;
  int held_last;
  int shift_messages;
  int held_firsts[$];
  int held_lasts[$];

  // Signature register and void flag of the core side, each followed only while known. The load
  // now shifting steps the register when it started with chain-valid set in a signature mode.
  word_t misr;
  bit misr_known;
  bit void_flag;
  bit void_known;
  bit compacting;
  bit compacting_known;

  // Pattern state and status counts of the core side, followed only from a known state. A write to
  // a group register sets the state and a CLEAR then sets the counts.
  bit state_known;
  bit counts_known;
  bit open;
  bit loaded;
  bit complete;
  bit chain_valid;
  bit skip;
  int aborts;
  int unchecked;

  // Set by a phase after a CLEAR, so that every status answer must report the stalls that the
  // testbench counted on the pins since then
  bit stalls_checked;

  // Wrapper state and WRAP packets
  logic [3:0] wir;
  logic [WRAP_DR_LEN-1:0] dr;
  int wrap_packets;

  // Expected outputs
  cmd_t commands[$];
  ep_expected_rsp responses[$];
  bit ack_missed;

  function new(int unsigned ep_id, int unsigned max_chains);
    this.ep_id = ep_id;
    this.hop = ep_id / NUM_BRANCHES;
    this.max_chains = max_chains;
    reset();
  endfunction

  function void reset();
    group = '0;
    shape = '0;
    length = '0;
    up = 0;
    active = 0;
    cycles_left = 0;
    acc.delete();
    missed  = 0;
    dropped = 0;
    missed_checks = 0;
    commit_pending = 0;
    uncommitted = 0;
    held_first = 0;
    held_last = 0;
    forget_state();
    clear_commands();
    responses.delete();
    ack_missed = 0;
    wir = '0;
    dr = '0;
    wrap_packets = 0;
  endfunction

  // Queue one entry with the commit of any good END ahead of it, or drop it and lose the commit
  function void emit(cmd_e cmd, logic [CMD_ARG_W-1:0] arg);
    cmd_t entry;
    entry.commit = commit_pending;
    entry.cmd = cmd;
    entry.arg = arg;
    if (up) begin
      commands.push_back(entry);
      held_firsts.push_back(held_first);
      held_lasts.push_back(held_last);
    end else if (dropped != 16'hFFFF) begin
      dropped++;
    end

    // Track what is left to commit behind the entry
    if (commit_pending) uncommitted = 0;
    if (up && (cmd == CMD_START || cmd == CMD_SHIFT || cmd == CMD_PACK)) uncommitted = 1;
    commit_pending = 0;
    held_first = 0;
    held_last = 0;
  endfunction

  // Follow a lone END that the endpoint queued. It commits the held ENDs ahead of the next entry,
  // which then carries no commit, and the ENDs held after it have nothing left to commit.
  function void lone_end();
    if (commands.size() != 0) begin
      commands[0].commit = 0;
      held_firsts[0] = 0;
      held_lasts[0] = 0;
    end else begin
      commit_pending = 0;
      uncommitted = 0;
      held_first = 0;
      held_last = 0;
    end
  endfunction

  function cmd_t next_command();
    void'(held_firsts.pop_front());
    void'(held_lasts.pop_front());
    return commands.pop_front();
  endfunction

  function void clear_commands();
    commands.delete();
    held_firsts.delete();
    held_lasts.delete();
  endfunction

  // The held ENDs ahead of the next entry, once every entry ahead of them has been queued
  function void waiting_ends(output int first, output int last);
    if (commands.size() != 0) begin
      first = held_firsts[0];
      last  = held_lasts[0];
    end else begin
      first = held_first;
      last  = held_last;
    end
  endfunction

  function void discard();
    active = 0;
    cycles_left = 0;
    acc.delete();
  endfunction

  function void forget_state();
    state_known = 0;
    counts_known = 0;
    open = 0;
    loaded = 0;
    complete = 0;
    chain_valid = 0;
    skip = 0;
    aborts = 0;
    unchecked = 0;
    stalls_checked = 0;
    // Every reset and flush sets the void flag and leaves the register at a count of cycles that
    // the model cannot know
    misr = '0;
    misr_known = 0;
    void_flag = 1;
    void_known = 1;
    compacting = 0;
    compacting_known = 1;
  endfunction

  function void set_void();
    void_flag  = 1;
    void_known = 1;
  endfunction

  // Abort the open pattern, if any, and skip to the group's next pattern start
  function void abort_pattern();
    if (open && aborts != 16'hFFFF) aborts++;
    open = 0;
    loaded = 0;
    complete = 0;
    chain_valid = 0;
    skip = 1;
    set_void();
  endfunction

  // Open a pattern with the group's first word of a packet whose descriptor has pattern start set
  function void start_pattern(logic [15:0] pattern_id);
    cmd_start_t start;
    bit valid_at_start;
    int shape_chains = clamp_chains(shape.chains);
    start = '0;
    start.length = length;
    start.pattern_id = pattern_id;
    start.divider = (shape.divider == 0) ? 8'd1 : shape.divider;
    start.mode = shape.mode;
    start.chains = 5'(shape_chains);
    emit(CMD_START, CMD_ARG_W'(start));
    active = length != 0;
    cycles_left = length;
    chains = shape_chains;
    mode = shape.mode;
    case (mode)
      MODE_COMPARE: bits = 3 * chains;
      MODE_SIGN: bits = 2 * chains;
      default: bits = chains;
    endcase
    acc.delete();

    // Take a start while the last pattern is still open as a start with chain-valid clear. The
    // chains then hold that pattern's stimulus rather than a captured response, so the load is
    // neither compared nor compacted and voids the interval.
    valid_at_start = chain_valid && !open;

    // Compact a signature load only when it starts with chain-valid set, and void otherwise
    compacting = mode_is_sign(mode) && valid_at_start;
    compacting_known = state_known || !mode_is_sign(mode);
    if (mode_is_sign(mode)) begin
      if (!state_known) begin
        misr_known = 0;
        if (!void_flag) void_known = 0;
      end else if (!valid_at_start) begin
        set_void();
      end
    end

    // Leave the counts open after a start that replaces an open pattern, whose abort count the
    // specification does not give, and the state after a pattern of no cycles
    if (open || length == 0) counts_known = 0;
    if (length == 0) state_known = 0;
    if (mode != MODE_OFF && !valid_at_start && unchecked != 16'hFFFF) unchecked++;
    chain_valid = valid_at_start;
    open = 1;
    loaded = 0;
    complete = 0;
    skip = 0;
  endfunction

  // Domain transitions happen only while the lane is quiet
  function void set_up(bit now_up);
    if (now_up != up) forget_state();
    if (!now_up) begin
      commit_pending = 0;
      uncommitted = 0;
      held_first = 0;
      held_last = 0;
    end
    if (!now_up) begin
      int lost_packet = -1;
      word_t none[$];
      discard();

      // Retire owed SIGNs and answer owed queries in order, so that a query behind a SIGN reports
      // its missed check
      for (int i = 0; i < responses.size(); i++) begin
        if (responses[i].is_sign) begin
          if (responses[i].sign_check) count_missed();
          if (responses[i].sign_report) begin
            responses[i] = sign_rsp(responses[i].sign_id, SIGN_DOMAIN_DOWN, '0, 1, 1);
          end else begin
            responses.delete(i);
            i--;
          end
        end else if (responses[i].is_status && status_code(responses[i]) == STS_OK) begin
          responses[i] =
              status_rsp(responses[i].words[1][23:16], 1'b0, responses[i].missed_cleared);
        end
      end

      // A WRAP packet still owed chunks ends with the domain-down answer, numbered after the
      // chunks already sent
      for (int i = 0; i < responses.size(); i++) begin
        if (responses[i].is_wrap && (responses[i].wrap_packet == lost_packet)) begin
          responses.delete(i);
          i--;
        end else if (responses[i].is_wrap && (status_code(responses[i]) != 8'h03)) begin
          lost_packet = responses[i].wrap_packet;
          responses[i] = wrap_chunk(lost_packet, responses[i].wrap_seq, none, 8'h03);
        end
      end

      // The flush takes WRSTN low
      wir = '0;
      dr = '0;
    end
    up = now_up;
  endfunction

  static function logic [7:0] status_code(ep_expected_rsp rsp);
    return rsp.words[1][15:8];
  endfunction

  function int clamp_chains(int value);
    if (value == 0) return 1;
    if (value > int'(max_chains)) return max_chains;
    return value;
  endfunction

  function ep_expected_rsp status_rsp(logic [7:0] tag, bit from_core, int missed_cleared = 0);
    ep_expected_rsp rsp = new();
    rsp_src_t src;
    sts_word0_t word0;
    src = '0;
    src.seq = 16'(tag);
    src.code = from_core ? STS_OK : STS_DOMAIN_DOWN;
    src.source = ep_id_t'(ep_id);
    rsp.is_status = 1;
    rsp.dropped_low = dropped;
    rsp.missed_cleared = missed_cleared;
    rsp.words.push_back(make_hdr(PKT_STATUS_RSP, 4'h0, 16'd6));
    rsp.words.push_back(word_t'(src));
    word0 = '0;
    word0.down = !from_core;
    word0.missed = missed;
    rsp.words.push_back(word_t'(word0));
    for (int i = 1; i < 4; i++) rsp.words.push_back('0);
    begin
      sts_word4_t word4;
      word4 = '0;
      word4.missed_checks = 16'(saturated(missed_checks + missed_cleared));
      word4.dropped = 16'(dropped);
      rsp.words.push_back(word_t'(word4));
    end

    // The core side owns most of an answer from a running domain
    for (int i = 0; i < 7; i++) rsp.care.push_back('1);
    if (from_core) begin
      rsp.care[2] = 32'h0000_0006;
      for (int i = 3; i < 6; i++) rsp.care[i] = '0;
    end

    // Check the open and chain-valid flags and the abort and unchecked counts where they are known
    if (from_core && counts_known) begin
      sts_word3_t word3;
      word0.open = open;
      word0.chain_valid = chain_valid;
      rsp.words[2] = word_t'(word0);
      rsp.care[2] = 32'h0000_001E;
      word3 = '0;
      word3.aborts = 16'(aborts);
      word3.unchecked = 16'(unchecked);
      rsp.words[5] = word_t'(word3);
      rsp.care[5] = '1;
    end
    if (from_core && stalls_checked) begin
      rsp.care[4] = 32'hFFFF_0000;
      rsp.check_stalls = 1;
    end
    return rsp;
  endfunction

  static function int saturated(int count);
    return (count > 16'hFFFF) ? 16'hFFFF : count;
  endfunction

  function void count_missed();
    if (missed_checks != 16'hFFFF) missed_checks++;
  endfunction

  // A SIGN_RSP, with the code and the MISR value checked only where the model knows them
  function ep_expected_rsp sign_rsp(logic [15:0] sig_id, logic [7:0] code, word_t value,
                                    bit code_known, bit value_known);
    ep_expected_rsp rsp = new();
    rsp_src_t src;
    src = '0;
    src.seq = sig_id;
    src.code = code;
    src.source = ep_id_t'(ep_id);
    rsp.words.push_back(make_hdr(PKT_SIGN_RSP, 4'h0, 16'd2));
    rsp.words.push_back(word_t'(src));
    rsp.words.push_back(value);
    rsp.care.push_back('1);
    rsp.care.push_back(code_known ? 32'hFFFF_FFFF : 32'hFFFF_00FF);
    rsp.care.push_back(value_known ? 32'hFFFF_FFFF : 32'h0);
    return rsp;
  endfunction

  // One owed SIGN: its answer when REPORT is set, else a silent entry
  function ep_expected_rsp owed_sign(logic [15:0] sig_id, bit check, bit report, logic [7:0] code,
                                     word_t value, bit code_known, bit value_known);
    ep_expected_rsp rsp;
    if (report) begin
      rsp = sign_rsp(sig_id, code, value, code_known, value_known);
    end else begin
      rsp = new();
      rsp.silent = 1;
    end
    rsp.is_sign = 1;
    rsp.sign_check = check;
    rsp.sign_report = report;
    rsp.sign_id = sig_id;
    return rsp;
  endfunction

  // Step the signature register by one shift cycle, with every scan-out bit at 1
  static function word_t misr_step(word_t value, logic [CHANS-1:0] entered);
    word_t input_word = '0;
    for (int k = 0; k < CHANS; k++) begin
      input_word[k] ^= entered[k];
      input_word[31-k] ^= entered[k];
    end
    return {value[30:0], 1'b0} ^ (value[31] ? MISR_POLY : 32'h0) ^ input_word;
  endfunction

  // Close the interval at a SIGN that this endpoint takes
  function void sign_message(fwd_t words[$]);
    msg_hdr_t hdr = msg_hdr_t'(words[0].data);
    bit check = hdr.tag[7];
    bit report = hdr.tag[6];
    logic [15:0] sig_id = words[1].data[15:0];
    word_t expected = words[2].data;
    cmd_sign_t arg;
    cmd_sexpect_t expected_arg;
    logic [7:0] code;
    bit code_known;
    arg = '0;
    arg.check = check;
    arg.report = report;
    arg.sig_id = sig_id;
    expected_arg = '0;
    expected_arg.expected = expected;

    // An owned SIGN at a down domain is answered here and never counted as dropped
    if (!up) begin
      if (check || report) begin
        if (check) count_missed();
        if (report) responses.push_back(sign_rsp(sig_id, SIGN_DOMAIN_DOWN, '0, 1, 1));
      end else begin
        emit(CMD_SIGN, CMD_ARG_W'(arg));
      end
      return;
    end

    emit(CMD_SIGN, CMD_ARG_W'(arg));
    emit(CMD_SEXPECT, CMD_ARG_W'(expected_arg));
    if (void_known && void_flag) begin
      code = SIGN_VOID;
      code_known = 1;
    end else if (!check) begin
      code = SIGN_UNCHECKED;
      code_known = void_known;
    end else begin
      code = (misr == expected) ? SIGN_PASS : SIGN_FAIL;
      code_known = void_known && misr_known;
    end
    if (check || report) begin
      responses.push_back(owed_sign(sig_id, check, report, code, misr, code_known,
                                    misr_known && !(void_known && void_flag)));
    end
    misr = '0;
    misr_known = 1;
    void_flag = 0;
    void_known = 1;
  endfunction

  // Unload data with every scan-out bit at 1, split into chunks by the checker
  function void unload_rsp(int cycles);
    ep_expected_rsp rsp = new();
    int total_bits = cycles * clamp_chains(shape.chains);
    rsp.is_unload = 1;
    for (int bit_index = 0; bit_index < total_bits; bit_index += 32) begin
      int left = total_bits - bit_index;
      rsp.words.push_back((left >= 32) ? 32'hFFFF_FFFF : word_t'((64'd1 << left) - 1));
    end
    responses.push_back(rsp);
  endfunction

  function ep_expected_rsp wrap_chunk(int packet, int seq, word_t data[$], logic [7:0] code);
    ep_expected_rsp rsp = new();
    rsp_src_t src;
    src = '0;
    src.seq = 16'(seq);
    src.code = code;
    src.source = ep_id_t'(ep_id);
    rsp.is_wrap = 1;
    rsp.wrap_packet = packet;
    rsp.wrap_seq = seq;
    rsp.words.push_back(make_hdr(PKT_WRAP_DATA, 4'h0, 16'(1 + data.size())));
    rsp.words.push_back(word_t'(src));
    foreach (data[i]) rsp.words.push_back(data[i]);
    foreach (rsp.words[i]) rsp.care.push_back('1);
    return rsp;
  endfunction

  // Shift one WIR or WDR operation through the wrapper and return the words shifted out
  function void wrap_shift(bit to_wir, int bits, word_t data[$], ref word_t out[$]);
    word_t acc = '0;
    for (int i = 0; i < bits; i++) begin
      logic in_bit;
      in_bit = (i / 32 < data.size()) ? data[i/32][i%32] : 1'b0;
      if (to_wir) begin
        acc[i%32] = wir[0];
        wir = {in_bit, wir[3:1]};
      end else begin
        acc[i%32] = dr[0];
        dr = {in_bit, dr[WRAP_DR_LEN-1:1]};
      end
      if ((i % 32 == 31) || (i == bits - 1)) begin
        out.push_back(acc);
        acc = '0;
      end
    end
  endfunction

  // Follow a WRAP message: its commands, the wrapper and the chunks that answer it
  function void wrap_message(fwd_t words[$]);
    word_t out[$];
    word_t data[$];
    int left = 0;
    wrap_op_t pending;
    int packet;
    int total;
    if (!words[1].data[hop]) return;
    packet = wrap_packets;
    wrap_packets++;

    if (!up) begin
      for (int i = 2; i < words.size(); i++) emit(CMD_WDATA, '0);
      responses.push_back(wrap_chunk(packet, 0, out, 8'h03));
      return;
    end

    if (words.size() == 2) begin
      cmd_wrap_t none;
      none = '0;
      none.final_cmd = 1;
      none.op = 4'hF;
      emit(CMD_WRAP, CMD_ARG_W'(none));
    end
    for (int i = 2; i < words.size(); i++) begin
      bit final_cmd = i == words.size() - 1;
      if (left == 0) begin
        wrap_op_t op;
        cmd_wrap_t arg;
        op = wrap_op_t'(words[i].data);
        arg = '0;
        arg.final_cmd = final_cmd;
        arg.divider = shape.divider;
        arg.op = op.op;
        arg.wir_select = op.wir_select;
        arg.bits = op.bits;
        emit(CMD_WRAP, CMD_ARG_W'(arg));
        data.delete();
        case (op.op)
          WOP_WIR, WOP_WDR: begin
            pending = op;
            left = (op.bits + 31) / 32;
            if (left == 0 || final_cmd) wrap_shift(op.op == WOP_WIR, op.bits, data, out);
          end
          WOP_RESET: begin
            wir = '0;
            dr = '0;
          end
          WOP_CAPTURE: begin
            if (op.wir_select) wir = WRAP_WIR_CAPTURE;
            else dr = WRAP_DR_CAPTURE;
          end
          default: ;
        endcase
      end else begin
        cmd_wdata_t arg;
        arg = '0;
        arg.final_cmd = final_cmd;
        arg.data = words[i].data;
        emit(CMD_WDATA, CMD_ARG_W'(arg));
        data.push_back(words[i].data);
        left--;
        if (left == 0 || final_cmd) wrap_shift(pending.op == WOP_WIR, pending.bits, data, out);
      end
    end

    // Five words a chunk, and a final chunk with the rest
    total = out.size();
    for (int first = 0, seq = 0; ; first += 5, seq++) begin
      word_t part[$];
      bit final_chunk = total - first < 5;
      for (int w = first; w < first + 5 && w < total; w++) part.push_back(out[w]);
      responses.push_back(wrap_chunk(packet, seq, part, 8'(final_chunk)));
      if (final_chunk) break;
    end
  endfunction

  // Take the next shift cycle from the accumulated bits
  function cmd_shift_t take_cycle();
    cmd_shift_t entry;
    bit cycle[$];
    entry = '0;
    for (int i = 0; i < bits; i++) cycle.push_back(acc.pop_front());
    for (int c = 0; c < chains; c++) begin
      entry.stim[c] = cycle[c];
      if (mode == MODE_COMPARE) begin
        entry.expect_bits[c] = cycle[chains+c];
        entry.mask[c] = cycle[2*chains+c];
      end else if (mode == MODE_SIGN) begin
        entry.mask[c] = cycle[chains+c];
      end
    end
    if (mode == MODE_SIGN_UNMASKED) entry.mask = '1;

    // Every cycle that reaches the queue is pulsed, and chains above the count enter as 0
    if (up && compacting) begin
      logic [CHANS-1:0] entered = '0;
      for (int c = 0; c < chains; c++) entered[c] = entry.mask[c];
      misr = misr_step(misr, entered);
    end
    if (up && mode_is_sign(mode) && !compacting_known) misr_known = 0;
    return entry;
  endfunction

  // Unpack complete shift cycles. A narrow group packs its cycles by lanes once a whole entry
  // has arrived, and sends single cycles at the end of its pattern and ahead of an END.
  function void unpack(bit closing = 0);
    int lanes;
    int width;
    lanes = int'(shift_lanes(5'(chains)));
    width = 16 / lanes;
    while (active && cycles_left > 0) begin
      if (lanes > 1 && cycles_left >= lanes && acc.size() >= lanes * bits) begin
        cmd_shift_t entry;
        cmd_shift_t one;
        entry = '0;
        for (int l = 0; l < lanes; l++) begin
          one = take_cycle();
          for (int b = 0; b < width; b++) begin
            entry.stim[l*width+b] = one.stim[b];
            entry.expect_bits[l*width+b] = one.expect_bits[b];
            entry.mask[l*width+b] = one.mask[b];
          end
        end
        emit(CMD_PACK, CMD_ARG_W'(entry));
        cycles_left -= lanes;
      end else if (acc.size() >= bits && (lanes == 1 || cycles_left < lanes || closing)) begin
        emit(CMD_SHIFT, CMD_ARG_W'(take_cycle()));
        cycles_left--;
      end else begin
        break;
      end
      if (cycles_left == 0) begin
        if (open) loaded = 1;
        discard();
      end
    end
  endfunction

  function void shift_message(fwd_t words[$]);
    msg_hdr_t hdr = msg_hdr_t'(words[0].data);
    int groups = hdr.arg;
    int frame = 0;
    int own = -1;
    int own_first = 0;
    int own_width = 0;
    int own_words = 0;
    int taken = 0;
    int slot = 0;
    int payload_first = 1 + 2 * groups;
    bit start_held = 0;
    logic [15:0] start_id = '0;
    msg_end_t end_word = msg_end_t'(words[words.size()-1].data);

    for (int k = 0; k < groups; k++) begin
      shift_desc_t desc = shift_desc_t'(words[1+2*k].data);
      shift_desc_id_t desc_id = shift_desc_id_t'(words[2+2*k].data);
      if (own < 0 && group.member && desc.group_id == group.group_id) begin
        own = k;
        own_first = frame;
        own_width = desc.frame_words;
        own_words = desc.words;
        start_held = desc.pattern_start;
        start_id = desc_id.pattern_id;
      end
      frame += desc.frame_words;
    end

    for (int i = payload_first; i < words.size() - 1; i++) begin
      if (own >= 0 && slot >= own_first && slot < own_first + own_width && taken < own_words) begin
        // The group's first word opens the pattern, and a domain that is down then opens none
        if (start_held && up) start_pattern(start_id);
        start_held = 0;
        taken++;
        if (!up && dropped != 16'hFFFF) dropped++;
        if (active) begin
          for (int b = 0; b < 32; b++) acc.push_back(words[i].data[b]);
          unpack();
        end
      end
      slot = (slot + 1 == frame) ? 0 : slot + 1;
    end

    // A start that met no word of its group opens nothing
    unpack(1);

    // Drop a good END with nothing to commit, hold one that leaves the load open, and queue every
    // other END behind the packet. A down domain counts every END as a dropped command.
    shift_messages++;
    if (end_word.good && (commit_pending || uncommitted) && up && active) begin
      if (!commit_pending) held_first = shift_messages;
      held_last = shift_messages;
      commit_pending = 1;
    end else if (!end_word.good || commit_pending || uncommitted || !up) begin
      cmd_end_t end_arg;
      end_arg = '0;
      end_arg.good = end_word.good;
      emit(CMD_END, CMD_ARG_W'(end_arg));
      if (end_word.good) uncommitted = 0;
    end
    if (up) begin
      if (!end_word.good) abort_pattern();
      else if (open && loaded) complete = 1;
    end
    if (!end_word.good) discard();
  endfunction

  // Follow one message as the endpoint will see it
  function void message(fwd_t words[$]);
    msg_hdr_t hdr = msg_hdr_t'(words[0].data);
    case (hdr.mtype)
      MSG_CFG: begin
        logic [7:0] addr = hdr.arg[7:0];
        bit selected = words[1].data[hop];
        word_t value = words[2].data;
        ack_missed = 0;
        if (!selected) begin
          missed = 0;
        end else if (reg_is_core(addr)) begin
          cmd_cfg_t cfg;
          cfg = '0;
          cfg.tag = hdr.tag;
          cfg.addr = addr;
          cfg.value = value[15:0];
          emit(CMD_CFG, CMD_ARG_W'(cfg));
          missed = !up;
          ack_missed = !up;
          if (addr == REG_CLEAR && up) begin
            aborts = 0;
            unchecked = 0;
            counts_known = state_known;
            // Keep what the clear takes for the queries ahead of it, which still report it
            foreach (responses[i]) begin
              if (responses[i].is_status) begin
                responses[i].missed_cleared =
                    saturated(responses[i].missed_cleared + missed_checks);
              end
            end
            missed_checks = 0;
          end
        end else begin
          missed = 0;
          if ((addr == REG_EP_GROUP || addr == REG_EP_SHAPE || addr == REG_EP_LENGTH) && up) begin
            emit(CMD_ABORT, '0);
            discard();
            abort_pattern();
            state_known = 1;
          end
          case (addr)
            REG_EP_GROUP: group = ep_group_t'(value);
            REG_EP_SHAPE: shape = ep_shape_t'(value);
            REG_EP_LENGTH: length = value[15:0];
            default: ;
          endcase
        end
      end
      MSG_SHIFT: shift_message(words);
      MSG_LAUNCH: begin
        if (group.member && hdr.arg[group.group_id]) begin
          emit(CMD_LAUNCH, CMD_ARG_W'(hdr.tag[1:0]));
          if (up && !skip) begin
            chain_valid = open && complete;
            open = 0;
            loaded = 0;
            complete = 0;
          end
        end
      end
      MSG_UNLOAD: begin
        if (words[1].data[hop]) begin
          cmd_unload_t unload;
          unload = '0;
          unload.cycles = hdr.arg;
          unload.chains = shape.chains;
          unload.divider = (shape.divider == 0) ? 8'd1 : shape.divider;
          emit(CMD_UNLOAD, CMD_ARG_W'(unload));
          if (up) unload_rsp(hdr.arg);

          // An unload of one or more cycles aborts an open pattern on the core side. The network
          // side cannot see that, so it goes on slicing the rest of the pattern into the queue.
          if (up && hdr.arg != 0 && open) abort_pattern();
          if (up && hdr.arg != 0) chain_valid = 0;
        end
      end
      MSG_STATUS: begin
        if (words[1].data[hop]) begin
          // A query to a down domain is answered, not dropped
          if (up) emit(CMD_STATUS, CMD_ARG_W'(hdr.tag));
          responses.push_back(status_rsp(hdr.tag, up));
        end
      end
      MSG_ABORT: begin
        emit(CMD_ABORT, '0);
        discard();
        if (up) abort_pattern();
      end
      MSG_WRAP: wrap_message(words);
      MSG_SIGN: begin
        if (group.member && hdr.arg[group.group_id]) sign_message(words);
      end
      default: ;
    endcase
  endfunction
endclass
