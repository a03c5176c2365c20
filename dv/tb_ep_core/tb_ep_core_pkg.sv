// Endpoint core testbench model

package tb_ep_core_pkg;

  import ctm_pkg::*;

  localparam int unsigned MAX_LEN = 8;
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned HOLD_FULL = QUEUE_DEPTH - 1;
  localparam int unsigned CHUNK_WORDS = 5;
  localparam int unsigned DR_LEN = 11;
  localparam logic [3:0] WIR_CAPTURE = 4'b1001;
  localparam logic [3:0] WRAP_NO_OP = 4'hF;
  // Core cycles from the last shift cycle of a pattern that closes early to the command that
  // closes it, which the stream always queues right behind
  localparam int unsigned CLOSE_CYCLES = 4;

  typedef logic [MAX_LEN-1:0] chain_t;
  typedef logic [NUM_COMMON-1:0][COMMON_W-1:0] common_t;

  // One command in the stream, with the cycles to wait before it is pushed
  typedef struct {
    cmd_t cmd;
    int   delay;
    int   serial;
    bit   timed;
  } item_t;

  // One expected scan pulse
  typedef struct {
    logic [CHANS-1:0] stim;
    bit               unload;
    int               load;
    int               index;
    int               divider;
    int               entry;
    int               cfgs_before;
    int               hold_level;
    int               start_entry;
    int               wrcks_before;
    int               trailing;
  } pulse_t;

  // One expected WRCK pulse: the controls and WSI that it must see, and its spacing
  typedef struct packed {
    logic select_wir;
    logic shift_wr;
    logic capture_wr;
    logic update_wr;
    logic transfer_dr;
    logic wsi;
  } wrap_pins_t;

  typedef struct {
    wrap_pins_t pins;
    int         spacing;
    int         pulses_before;
  } wrck_exp_t;

  // One expected response word, with the bits that are known
  typedef struct {
    rsp_t  word;
    word_t care;
    bit    stall_field;
  } rsp_exp_t;

  typedef struct {
    logic [7:0]  addr;
    logic [15:0] value;
    common_t     common;
    int          pulses_before;
    int          launches_before;
  } cfg_exp_t;

  typedef struct {
    int pulses;
    int pulses_before;
    int cfgs_before;
  } launch_exp_t;

  function automatic chain_t length_mask(int len);
    return chain_t'((1 << len) - 1);
  endfunction

  // Response that the clock controller captures into one chain on capture pulse k
  function automatic chain_t capture(chain_t cells, int len, int chain, int pulse);
    chain_t rotated;
    chain_t key;
    rotated = (cells << 1) | chain_t'(cells[len-1]);
    key = chain_t'((chain * 37 + pulse * 91 + 23) ^ (chain << 3));
    return (rotated ^ key) & length_mask(len);
  endfunction

  function automatic int effective_chains(int chains);
    if (chains == 0) return 1;
    if (chains > CHANS) return CHANS;
    return chains;
  endfunction

  // First-pulse hold level: the pattern's entries with its cycles packed by lanes, at most
  // HOLD_FULL, or half the queue for a packed group
  function automatic int hold_entries(int length, int chains);
    int lanes;
    int entries;
    int most;
    lanes = (chains <= 4) ? 4 : ((chains <= 8) ? 2 : 1);
    entries = (length + lanes - 1) / lanes;
    most = (lanes == 1) ? HOLD_FULL : QUEUE_DEPTH / 2;
    return (entries > most) ? most : entries;
  endfunction

  function automatic logic [CHANS-1:0] chain_mask(int chains);
    logic [CHANS-1:0] mask;
    mask = '0;
    for (int c = 0; c < effective_chains(chains); c++) mask[c] = 1'b1;
    return mask;
  endfunction

  function automatic int add_saturate(int base, int addend);
    return (base + addend > 16'hFFFF) ? 16'hFFFF : base + addend;
  endfunction

  function automatic int add_saturate8(int base, int addend);
    return (base + addend > 8'hFF) ? 8'hFF : base + addend;
  endfunction

  // Input word of a signature step: chain k enters at bits k and 31 - k
  function automatic word_t misr_input(logic [CHANS-1:0] entered);
    word_t input_word;
    input_word = '0;
    for (int k = 0; k < CHANS; k++) begin
      if (entered[k]) begin
        input_word[k] = 1'b1;
        input_word[31-k] = 1'b1;
      end
    end
    return input_word;
  endfunction

  // One signature step: shift left, add the polynomial when bit 31 leaves, add the input
  function automatic word_t misr_next(word_t misr, word_t input_word);
    word_t shifted;
    shifted = misr << 1;
    if (misr[31]) shifted ^= 32'h0040_0007;
    return shifted ^ input_word;
  endfunction

  // Step the worked example of the specification, three chains from zero, masked and unmasked
  function automatic int misr_example_errors();
    logic [2:0] scan_out_bits[4] = '{3'b011, 3'b111, 3'b100, 3'b110};
    logic [2:0] mask_bits[4] = '{3'b111, 3'b101, 3'b111, 3'b011};
    word_t masked_steps[4] = '{32'hC000_0003, 32'h2040_0004, 32'h6080_000C, 32'h8100_001A};
    word_t unmasked_steps[4] = '{32'hC000_0003, 32'h6040_0006, 32'hE080_0008, 32'hA140_0011};
    word_t masked;
    word_t unmasked;
    int wrong;
    masked = '0;
    unmasked = '0;
    wrong = 0;
    for (int i = 0; i < 4; i++) begin
      masked = misr_next(masked, misr_input(CHANS'(scan_out_bits[i] & mask_bits[i])));
      unmasked = misr_next(unmasked, misr_input(CHANS'(scan_out_bits[i])));
      if (masked != masked_steps[i]) wrong++;
      if (unmasked != unmasked_steps[i]) wrong++;
    end
    return wrong;
  endfunction

  // Value that the data register of the testbench's wrapper captures the n-th time
  function automatic logic [DR_LEN-1:0] dr_capture(int count);
    return DR_LEN'((count * 683 + 301) ^ (count << 5));
  endfunction

  // Transaction-level model of one endpoint core side and its scan chains
  class ep_model;

    // Scan chains
    int          len;
    chain_t      cells           [CHANS];
    chain_t      known           [CHANS];

    // Pattern state
    bit          open;
    bit          aborted;
    bit          complete;
    bit          chain_valid;
    bit          check;
    bit          compact;
    resp_mode_e  mode;
    int          length;
    int          shifted;
    int          divider;
    int          chains;
    int          pattern_id;
    int          cycle;

    // Pending and committed results
    bit          pending_fail;
    int          pending_count;
    int          pending_pattern;
    int          pending_cycle;
    int          pending_chan;
    bit          fail;
    int          fail_count;
    int          first_pattern;
    int          first_cycle;
    int          first_chan;
    int          unchecked;
    int          aborts;
    common_t     common;

    // Signature, void flag and signature results
    word_t       misr;
    bit          misr_known;
    bit          void_flag;
    bit          first_is_sign;
    int          failing_signs;
    int          void_count;
    int          signs;
    int          sign_outcomes   [sign_code_e];
    int          unpredictable;

    // Stream and expectations
    item_t       stream          [    $];
    int          serial;
    pulse_t      pulses          [    $];
    rsp_exp_t    rsps            [    $];
    cfg_exp_t    cfgs            [    $];
    launch_exp_t launches        [    $];
    int          built_pulses;
    int          built_wrcks;
    int          built_cfgs;
    int          built_launches;
    int          load;
    bit          first_pulse;
    bit          commit_pending;
    int          start_entry;
    int          fail_rate;

    // Wrapper and WRAP packets
    logic        [       3:0] wir;
    logic        [DR_LEN-1:0] dr;
    int                       captures;
    bit                       wrstn_high;
    wrck_exp_t                wrcks               [$];
    item_t                    wrap_items          [$];
    word_t                    wrap_words          [$];

    function new();
      len = 1;
      serial = 0;
      load = 0;
      fail_rate = 8;
      captures = 0;
      reset_all();
    endfunction

    function void reset_all();
      for (int c = 0; c < CHANS; c++) known[c] = '0;
      open = 0;
      aborted = 0;
      complete = 0;
      chain_valid = 0;
      check = 0;
      compact = 0;
      mode = MODE_OFF;
      length = 0;
      shifted = 0;
      divider = 1;
      chains = 1;
      cycle = 0;
      pattern_id = 0;
      misr = '0;
      misr_known = 1;
      void_flag = 1;
      commit_pending = 0;
      clear_pending();
      clear_committed();
      common = '0;
      pulses.delete();
      rsps.delete();
      cfgs.delete();
      launches.delete();
      wrap_lost();
    endfunction

    // A reset or flush takes WRSTN low, which clears the wrapper and loses the packet in flight
    function void wrap_lost();
      wir = '0;
      dr = '0;
      wrstn_high = 0;
      wrcks.delete();
      wrap_items.delete();
      wrap_words.delete();
    endfunction

    function void clear_pending();
      pending_fail = 0;
      pending_count = 0;
      pending_pattern = 0;
      pending_cycle = 0;
      pending_chan = 0;
    endfunction

    function void clear_committed();
      fail = 0;
      fail_count = 0;
      first_pattern = 0;
      first_cycle = 0;
      first_chan = 0;
      unchecked = 0;
      aborts = 0;
      first_is_sign = 0;
      failing_signs = 0;
      void_count = 0;
    endfunction

    function void set_length(int new_len);
      len = new_len;
      forget_chains();
    endfunction

    function void forget_chains();
      for (int c = 0; c < CHANS; c++) known[c] = '0;
    endfunction

    function logic [CHANS-1:0] scan_out();
      logic [CHANS-1:0] bits;
      for (int c = 0; c < CHANS; c++) bits[c] = cells[c][len-1];
      return bits;
    endfunction

    function logic [CHANS-1:0] scan_out_known();
      logic [CHANS-1:0] bits;
      for (int c = 0; c < CHANS; c++) bits[c] = known[c][len-1];
      return bits;
    endfunction

    function void shift_chains(logic [CHANS-1:0] stim);
      for (int c = 0; c < CHANS; c++) begin
        cells[c] = ((cells[c] << 1) | chain_t'(stim[c])) & length_mask(len);
        known[c] = ((known[c] << 1) | chain_t'(1)) & length_mask(len);
      end
    endfunction

    function void capture_chains(int pulses_count);
      for (int k = 0; k < pulses_count; k++) begin
        for (int c = 0; c < CHANS; c++) begin
          cells[c] = capture(cells[c], len, c, k);
          known[c] = ((known[c] << 1) | chain_t'(known[c][len-1])) & length_mask(len);
        end
      end
    endfunction

    // Queue one entry. The good END of a SHIFT packet is no entry of its own: its commit flag goes
    // on the next entry, whatever that is.
    function void push(cmd_e kind, logic [CMD_ARG_W-1:0] arg, int delay = 0);
      item_t item;
      item.cmd.commit = commit_pending;
      item.cmd.cmd = kind;
      item.cmd.arg = arg;
      item.delay = delay;
      item.serial = serial;
      item.timed = 0;
      stream.push_back(item);
      serial++;
      commit_pending = 0;
    endfunction

    // A pattern closed after its first pulse and before its last one stalls in the slots up to the
    // command that closes it
    function void close_early();
      if (!open || aborted || (shifted == 0) || (shifted >= length)) return;
      if ((pulses.size() != 0) && !pulses[$].unload && (pulses[$].load == load)) begin
        pulses[$].trailing = CLOSE_CYCLES / divider;
      end
    endfunction

    // Every abort event voids the interval, also with no pattern open
    function void abort_pattern();
      close_early();
      void_flag = 1;
      if (open) aborts = add_saturate(aborts, 1);
      open = 0;
      aborted = 1;
      complete = 0;
      chain_valid = 0;
      clear_pending();
    endfunction

    // Commands

    function void start(int new_length, int pid, int new_divider, bit compare, int new_chains);
      start_mode(new_length, pid, new_divider, compare ? MODE_COMPARE : MODE_OFF, new_chains);
    endfunction

    function void start_mode(int new_length, int pid, int new_divider, resp_mode_e new_mode,
                             int new_chains);
      cmd_start_t arg;
      bit valid_at_start;
      bit sign_mode;
      arg = '0;
      arg.length = 16'(new_length);
      arg.pattern_id = 16'(pid);
      arg.divider = 8'(new_divider);
      arg.mode = new_mode;
      arg.chains = 5'(new_chains);
      push(CMD_START, CMD_ARG_W'(arg));
      close_early();
      valid_at_start = chain_valid && !open;
      sign_mode = (new_mode == MODE_SIGN) || (new_mode == MODE_SIGN_UNMASKED);
      if ((new_mode != MODE_OFF) && !valid_at_start) unchecked = add_saturate(unchecked, 1);
      if (sign_mode && !valid_at_start) void_flag = 1;
      chain_valid = valid_at_start;
      mode = new_mode;
      check = (new_mode == MODE_COMPARE) && valid_at_start;
      compact = sign_mode && valid_at_start;
      open = 1;
      aborted = 0;
      complete = 0;
      length = new_length;
      shifted = 0;
      divider = (new_divider == 0) ? 1 : new_divider;
      chains = effective_chains(new_chains);
      pattern_id = pid;
      cycle = 0;
      clear_pending();
      load++;
      first_pulse = 1;
      start_entry = serial - 1;
    endfunction

    function void shift(int delay = 0, bit inject = 0);
      cmd_shift_t arg;
      arg = draw_cycle('1, inject);
      push(CMD_SHIFT, CMD_ARG_W'(arg), delay);
      expect_cycle(arg, serial - 1, delay);
    endfunction

    // Pack one shift cycle into each lane of a CMD_PACK entry, for up to eight chains
    function void shift_pack(int delay = 0);
      cmd_shift_t entry;
      cmd_shift_t arg;
      int lanes;
      int width;
      lanes = (chains <= 4) ? 4 : 2;
      width = CHANS / lanes;
      entry = '0;
      for (int lane = 0; lane < lanes; lane++) begin
        arg = draw_cycle(CHANS'((32'd1 << width) - 1), 0);
        expect_cycle(arg, serial, delay);
        entry.stim[lane*width+:8] |= 8'(arg.stim);
        entry.expect_bits[lane*width+:8] |= 8'(arg.expect_bits);
        entry.mask[lane*width+:8] |= 8'(arg.mask);
      end
      push(CMD_PACK, CMD_ARG_W'(entry), delay);
    endfunction

    // Draw one shift cycle within the lane bits, expecting the predicted scan-out
    function cmd_shift_t draw_cycle(logic [CHANS-1:0] lane_bits, bit inject);
      cmd_shift_t arg;
      logic [CHANS-1:0] predicted;
      logic [CHANS-1:0] sure;
      logic [CHANS-1:0] errors;
      arg.stim = CHANS'($urandom) & lane_bits;
      arg.mask = CHANS'($urandom) & lane_bits;
      arg.expect_bits = CHANS'($urandom) & lane_bits;

      // Signature loads carry no expected bits, and the unmasked mode sets every mask bit
      if (open && ((mode == MODE_SIGN) || (mode == MODE_SIGN_UNMASKED))) begin
        arg.expect_bits = '0;
        if (mode == MODE_SIGN_UNMASKED) arg.mask = lane_bits;
        else if (compact && (shifted < length)) arg.mask &= scan_out_known();
        return arg;
      end
      if (open && !aborted && (shifted < length)) begin
        predicted = scan_out();
        sure = scan_out_known();
        if (check) arg.mask &= sure;
        errors = '0;
        if (inject || ($urandom_range(fail_rate - 1) == 0)) begin
          errors = CHANS'($urandom) & arg.mask & chain_mask(chains) & sure;
        end
        arg.expect_bits = (((predicted & sure) ^ errors) | (arg.expect_bits & ~sure)) & lane_bits;
      end
      return arg;
    endfunction

    // Compare the cycle and expect its pulse, when the pattern takes it
    function void expect_cycle(cmd_shift_t arg, int entry, int delay);
      logic [CHANS-1:0] fails;
      pulse_t pulse;
      if (!(open && !aborted && (shifted < length))) return;
      fails = (scan_out() ^ arg.expect_bits) & arg.mask & chain_mask(chains);
      if (compact) begin
        logic [CHANS-1:0] entering;
        entering = arg.mask & chain_mask(chains);
        if ((entering & ~scan_out_known()) != '0) misr_known = 0;
        misr = misr_next(misr, misr_input(scan_out() & entering));
      end
      if (check && (fails != '0)) begin
        if (!pending_fail) begin
          pending_pattern = pattern_id;
          pending_cycle   = cycle;
          for (int c = CHANS - 1; c >= 0; c--) if (fails[c]) pending_chan = c;
        end
        pending_fail  = 1;
        pending_count = add_saturate(pending_count, $countones(fails));
      end
      cycle++;

      // Expect the pulse
      pulse.stim = arg.stim;
      pulse.unload = 0;
      pulse.load = load;
      pulse.index = shifted;
      pulse.divider = divider;
      pulse.entry = entry;
      pulse.cfgs_before = built_cfgs;
      pulse.hold_level = first_pulse ? hold_entries(length, chains) : -1;
      pulse.start_entry = start_entry;
      pulse.wrcks_before = built_wrcks;
      pulse.trailing = 0;
      pulses.push_back(pulse);
      built_pulses++;
      first_pulse = 0;
      shift_chains(arg.stim);
      shifted++;
    endfunction

    function void end_packet(bit good);
      if (!good) begin
        push(CMD_END, CMD_ARG_W'(good));
        abort_pattern();
        return;
      end
      commit_pending = 1;
      if (!fail && pending_fail) begin
        first_pattern = pending_pattern;
        first_cycle = pending_cycle;
        first_chan = pending_chan;
      end
      fail = fail || pending_fail;
      fail_count = add_saturate(fail_count, pending_count);
      clear_pending();
      if (open) complete = (shifted == length);
    endfunction

    function void abort_command();
      push(CMD_ABORT, '0);
      abort_pattern();
    endfunction

    function void launch(int pulses_count);
      launch_exp_t expected;
      push(CMD_LAUNCH, CMD_ARG_W'(pulses_count));
      if (aborted) return;
      close_early();
      expected.pulses = pulses_count;
      expected.pulses_before = built_pulses;
      expected.cfgs_before = built_cfgs;
      launches.push_back(expected);
      built_launches++;
      chain_valid = complete;
      open = 0;
      complete = 0;
      capture_chains(pulses_count);
    endfunction

    function void cfg(int addr, int value, int delay = 0);
      cmd_cfg_t arg;
      cfg_exp_t expected;
      arg = '0;
      arg.addr = 8'(addr);
      arg.value = 16'(value);
      arg.tag = 8'($urandom);
      push(CMD_CFG, CMD_ARG_W'(arg), delay);
      if (addr < NUM_COMMON) common[addr] = 16'(value);
      if (addr == REG_CLEAR) clear_committed();
      expected.addr = 8'(addr);
      expected.value = 16'(value);
      expected.common = common;
      expected.pulses_before = built_pulses;
      expected.launches_before = built_launches;
      cfgs.push_back(expected);
      built_cfgs++;
    endfunction

    function void expect_word(word_t data, bit last, word_t care = '1, bit stall_field = 0);
      rsp_exp_t expected;
      expected.word.data = data;
      expected.word.last = last;
      expected.care = care;
      expected.stall_field = stall_field;
      rsps.push_back(expected);
    endfunction

    function void status(int tag);
      core_rsp_hdr_t header;
      sts_word0_t word0;
      sts_word1_t word1;
      sts_word2_t word2;
      sts_word3_t word3;
      push(CMD_STATUS, CMD_ARG_W'(tag & 8'hFF));
      header = '0;
      header.ptype = PKT_STATUS_RSP;
      header.final_chunk = 1;
      header.tag = 8'(tag);
      word0 = '0;
      word0.fail_count = 16'(fail_count);
      word0.open = open;
      word0.chain_valid = chain_valid;
      word0.fail = fail;
      word0.void_count = 8'(void_count);
      word0.void_flag = void_flag;
      word0.first_is_sign = first_is_sign;
      word1.first_cycle = 16'(first_cycle);
      word1.first_pattern = 16'(first_pattern);
      word2 = '0;
      word2.first_chan = 4'(first_chan);
      word2.failing_signs = 8'(failing_signs);
      word3.unchecked = 16'(unchecked);
      word3.aborts = 16'(aborts);
      expect_word(word_t'(header), 0);
      expect_word(word_t'(word0), 0);
      expect_word(word_t'(word1), 0);
      expect_word(word_t'(word2), 0, 32'h0000_FFFF, 1);
      expect_word(word_t'(word3), 1);
    endfunction

    // A SIGN: its two entries, the verdict, the results and the completion. A match of 1 sends the
    // signature that the model predicts, 0 a value that differs from it in one random bit.
    function sign_code_e sign(bit check_flag, bit report, int sig_id, bit match = 1,
                              int expect_delay = 0, int delay = 0);
      cmd_sign_t arg;
      cmd_sexpect_t expected_arg;
      sign_code_e code;
      arg = '0;
      arg.check = check_flag;
      arg.report = report;
      arg.sig_id = 16'(sig_id);
      expected_arg = '0;
      expected_arg.expected = match ? misr : misr ^ (32'd1 << $urandom_range(31));
      push(CMD_SIGN, CMD_ARG_W'(arg), delay);
      push(CMD_SEXPECT, CMD_ARG_W'(expected_arg), expect_delay);

      if (void_flag) code = SIGN_VOID;
      else if (!check_flag) code = SIGN_UNCHECKED;
      else if (!misr_known) begin
        code = SIGN_PASS;
        unpredictable++;
      end else if (match) code = SIGN_PASS;
      else code = SIGN_FAIL;

      if (check_flag && (code == SIGN_VOID)) void_count = add_saturate8(void_count, 1);
      if (check_flag && (code == SIGN_FAIL)) begin
        if (!fail) begin
          first_pattern = sig_id & 16'hFFFF;
          first_cycle = 0;
          first_chan = 0;
          first_is_sign = 1;
        end
        fail = 1;
        failing_signs = add_saturate8(failing_signs, 1);
      end

      if (check_flag || report) begin
        core_rsp_hdr_t header;
        header = '0;
        header.ptype = PKT_SIGN_RSP;
        header.code = code;
        header.tag = 8'(sig_id);
        expect_word(word_t'(header), 0);
        expect_word(misr, 1, misr_known ? '1 : '0);
      end
      if (sign_outcomes.exists(code)) sign_outcomes[code]++;
      else sign_outcomes[code] = 1;
      signs++;
      misr = '0;
      misr_known = 1;
      void_flag = 0;
      return code;
    endfunction

    function void unload(int cycles, int unload_chains, int unload_divider);
      cmd_unload_t arg;
      logic [CHANS-1:0] bits;
      logic [CHANS-1:0] sure;
      word_t words[$];
      word_t cares[$];
      int position;
      int width;
      pulse_t pulse;
      int total;
      arg = '0;
      arg.cycles = 16'(cycles);
      arg.chains = 5'(unload_chains);
      arg.divider = 8'(unload_divider);
      push(CMD_UNLOAD, CMD_ARG_W'(arg));
      width = effective_chains(unload_chains);
      position = 0;
      for (int i = 0; i < cycles; i++) begin
        bits = scan_out();
        sure = scan_out_known();
        for (int c = 0; c < width; c++) begin
          if (position % 32 == 0) begin
            words.push_back('0);
            cares.push_back('0);
          end
          words[$][position%32] = bits[c];
          cares[$][position%32] = sure[c];
          position++;
        end
        pulse = '{default: 0};
        pulse.stim = '0;
        pulse.unload = 1;
        pulse.load = -1;
        pulse.divider = (unload_divider == 0) ? 1 : unload_divider;
        pulse.entry = serial - 1;
        pulse.cfgs_before = built_cfgs;
        pulse.hold_level = -1;
        pulse.wrcks_before = built_wrcks;
        pulses.push_back(pulse);
        built_pulses++;
        shift_chains('0);
      end
      if (cycles > 0) chain_valid = 0;

      // Expect the chunks
      total = words.size();
      for (int first = 0; first == 0 || first < total; first += CHUNK_WORDS) begin
        core_rsp_hdr_t header;
        int count;
        count = (total - first > CHUNK_WORDS) ? CHUNK_WORDS : total - first;
        header = '0;
        header.ptype = PKT_UNLOAD_DATA;
        header.final_chunk = (first + count >= total);
        expect_word(word_t'(header), count == 0);
        for (int w = 0; w < count; w++) begin
          expect_word(words[first+w], w == count - 1, cares[first+w]);
        end
        if (total == 0) break;
      end
    endfunction

    // Add one operation to the WRAP packet being built. data_words below ceil(bits / 32) cuts the
    // packet short, which is only legal for its last operation.
    function void wrap_op(int op, int bits = 0, bit wir_select = 0, int divider = 1,
                          int data_words = -1, int delay = 0, int data_delay = 0);
      cmd_wrap_t arg;
      item_t item;
      word_t data[$];
      int words_needed;
      wrap_pins_t pins;
      int spacing;
      word_t out;

      arg = '0;
      arg.op = 4'(op);
      arg.wir_select = wir_select;
      arg.bits = 16'(bits);
      arg.divider = 8'(divider);
      item = '{
          cmd: '{commit: 1'b0, cmd: CMD_WRAP, arg: CMD_ARG_W'(arg)},
          delay: delay,
          serial: 0,
          timed: 0
      };
      wrap_items.push_back(item);

      words_needed = 0;
      if ((op == WOP_WIR) || (op == WOP_WDR)) words_needed = (bits + 31) / 32;
      if ((data_words < 0) || (data_words > words_needed)) data_words = words_needed;
      for (int w = 0; w < data_words; w++) begin
        cmd_wdata_t wdata;
        data.push_back(word_t'($urandom));
        wdata = '0;
        wdata.data = data[w];
        item = '{
            cmd: '{commit: 1'b0, cmd: CMD_WDATA, arg: CMD_ARG_W'(wdata)},
            delay: (w == 1) ? data_delay : 0,
            serial: 0,
            timed: 0
        };
        wrap_items.push_back(item);
      end

      // Follow the wrapper and expect the pulses
      spacing = (divider < 2) ? 2 : divider;
      pins = '0;
      case (op)
        WOP_RESET: begin
          wir = '0;
          dr = '0;
          wrstn_high = 0;
        end
        WOP_WIR, WOP_WDR: begin
          wrstn_high = 1;
          out = '0;
          for (int i = 0; i < bits; i++) begin
            logic in_bit;
            logic out_bit;
            in_bit = (i / 32 < data.size()) ? data[i/32][i%32] : 1'b0;
            if (op == WOP_WIR) begin
              out_bit = wir[0];
              wir = {in_bit, wir[3:1]};
            end else begin
              out_bit = dr[0];
              dr = {in_bit, dr[DR_LEN-1:1]};
            end
            out[i%32] = out_bit;
            if ((i % 32 == 31) || (i == bits - 1)) begin
              wrap_words.push_back(out);
              out = '0;
            end
            pins = '0;
            pins.select_wir = op == WOP_WIR;
            pins.shift_wr = 1;
            pins.wsi = in_bit;
            wrcks.push_back('{pins: pins, spacing: spacing, pulses_before: built_pulses});
            built_wrcks++;
          end
        end
        WOP_UPDATE, WOP_CAPTURE, WOP_TRANSFER: begin
          wrstn_high = 1;
          pins.select_wir = (op != WOP_TRANSFER) && wir_select;
          pins.update_wr = op == WOP_UPDATE;
          pins.capture_wr = op == WOP_CAPTURE;
          pins.transfer_dr = op == WOP_TRANSFER;
          wrcks.push_back('{pins: pins, spacing: spacing, pulses_before: built_pulses});
          built_wrcks++;
          if (op == WOP_CAPTURE) begin
            if (wir_select) begin
              wir = WIR_CAPTURE;
            end else begin
              dr = dr_capture(captures);
              captures++;
            end
          end
        end
        default: ;
      endcase
    endfunction

    // Send the packet built so far and expect its chunks
    function void wrap_send();
      int total;
      if (wrap_items.size() == 0) begin
        cmd_wrap_t arg;
        arg = '0;
        arg.op = WRAP_NO_OP;
        wrap_items.push_back('{
                             cmd: '{commit: 1'b0, cmd: CMD_WRAP, arg: CMD_ARG_W'(arg)},
                             delay: 0,
                             serial: 0,
                             timed: 0
                             });
      end

      // Mark the last command final
      if (wrap_items[$].cmd.cmd == CMD_WRAP) begin
        cmd_wrap_t arg;
        arg = cmd_wrap_t'(wrap_items[$].cmd.arg[CMD_WRAP_W-1:0]);
        arg.final_cmd = 1;
        wrap_items[$].cmd.arg = CMD_ARG_W'(arg);
      end else begin
        cmd_wdata_t arg;
        arg = cmd_wdata_t'(wrap_items[$].cmd.arg[CMD_WDATA_W-1:0]);
        arg.final_cmd = 1;
        wrap_items[$].cmd.arg = CMD_ARG_W'(arg);
      end
      foreach (wrap_items[i]) push(wrap_items[i].cmd.cmd, wrap_items[i].cmd.arg, wrap_items[i].delay);
      wrap_items.delete();

      // Five words in every chunk but the final one, which holds the rest
      total = wrap_words.size();
      for (int first = 0; ; first += CHUNK_WORDS) begin
        core_rsp_hdr_t header;
        bit final_chunk;
        int count;
        final_chunk = total - first < CHUNK_WORDS;
        count = final_chunk ? total - first : CHUNK_WORDS;
        header = '0;
        header.ptype = PKT_WRAP_DATA;
        header.final_chunk = final_chunk;
        expect_word(word_t'(header), count == 0);
        for (int w = 0; w < count; w++) expect_word(wrap_words[first+w], w == count - 1);
        if (final_chunk) break;
      end
      wrap_words.delete();
    endfunction

    // A short packet of random operations
    function void wrap_random(int divider);
      int ops;
      ops = $urandom_range(4);
      for (int k = 0; k < ops; k++) begin
        int op;
        op = $urandom_range(7);
        if (op == 6) op = 6 + $urandom_range(9);
        if ((op == WOP_WIR) || (op == WOP_WDR)) begin
          int bits;
          bits = ($urandom_range(3) == 0) ? $urandom_range(3) : $urandom_range(80);
          wrap_op(op, bits, 0, divider, (k == ops - 1) ? $urandom_range(3) : -1);
          if (k == ops - 1) break;
        end else begin
          wrap_op(op, 0, $urandom_range(1), divider);
        end
      end
      wrap_send();
    endfunction

  endclass

endpackage
