// Fabric and endpoint testbench classes

package tb_fep_pkg;
  import ctm_pkg::*;
  import ctm_random_pkg::*;

  localparam int unsigned NB = 2;
  localparam int unsigned HOP_COUNT = 4;
  localparam int unsigned NE = NB * HOP_COUNT;
  localparam int unsigned CHAIN_MAX = 512;

  // Endpoint ids follow the fabric of this testbench: hop * NB + branch
  function automatic int net_id(int ep);
    return ep;
  endfunction

  function automatic int tb_index(int id);
    return (id >= 0 && id < int'(NE)) ? id : -1;
  endfunction

  typedef logic [CHANS-1:0] chan_bits_t;
  typedef logic [CHAIN_MAX-1:0] chain_bits_t;
  typedef logic [NB-1:0][HOP_COUNT-1:0] branch_mask_t;

  // Capture response shared by the chain models and the reference model
  chain_bits_t capture_keys[CHANS];
  int capture_flips[int][$];

  function automatic void init_capture_keys();
    ctm_random keys;
    keys = new(32'h9E37_79B9);
    for (int chain = 0; chain < CHANS; chain++) begin
      for (int flop = 0; flop < CHAIN_MAX; flop++) capture_keys[chain][flop] = 1'(keys.next() >> 7);
    end
  endfunction

  function automatic int flip_key(int ep, int launch);
    return ep * 65536 + launch;
  endfunction

  function automatic chain_bits_t captured(int ep, int launch, int chain, chain_bits_t content);
    chain_bits_t result;
    int key;
    result = content ^ capture_keys[chain];
    key = flip_key(ep, launch);
    if (ep >= 0 && capture_flips.exists(key)) begin
      foreach (capture_flips[key][i]) begin
        if (capture_flips[key][i] / CHAIN_MAX == chain) begin
          result[capture_flips[key][i]%CHAIN_MAX] ^= 1'b1;
        end
      end
    end
    return result;
  endfunction

  // Scan chains of one core
  class chain_c;
    chain_bits_t content[CHANS];
    int length;

    function new(int length);
      this.length = (length < 1) ? 1 : length;
      foreach (content[i]) content[i] = '0;
    endfunction

    function chan_bits_t out();
      chan_bits_t bits;
      for (int chain = 0; chain < CHANS; chain++) bits[chain] = content[chain][length-1];
      return bits;
    endfunction

    function chan_bits_t shift(chan_bits_t stim);
      chan_bits_t sample;
      sample = out();
      for (int chain = 0; chain < CHANS; chain++) begin
        content[chain] = {content[chain][CHAIN_MAX-2:0], stim[chain]};
      end
      return sample;
    endfunction

    function void capture(int ep, int launch);
      for (int chain = 0; chain < CHANS; chain++) begin
        content[chain] = captured(ep, launch, chain, content[chain]);
      end
    endfunction
  endclass

  // Chain models driven by the testbench cores
  chain_c device_chain[NE];
  int device_launches[NE];

  // One pattern of one group
  class pattern_c;
    int group_id;
    int pattern_id;
    int length;
    int chains;
    bit compare;
    chan_bits_t stim[];
    chan_bits_t expect_bits[];
    chan_bits_t mask[];
    word_t words[$];
    int bit_count;
    word_t current;

    function void append(chan_bits_t value);
      for (int chain = 0; chain < chains; chain++) begin
        current[bit_count%32] = value[chain];
        bit_count++;
        if (bit_count % 32 == 0) begin
          words.push_back(current);
          current = '0;
        end
      end
    endfunction

    // Pack stimulus, expected and mask bits from bit 0 upward
    function void pack();
      words.delete();
      bit_count = 0;
      current   = '0;
      for (int cycle = 0; cycle < length; cycle++) begin
        append(stim[cycle]);
        if (compare) begin
          append(expect_bits[cycle]);
          append(mask[cycle]);
        end
      end
      if (bit_count % 32 != 0) words.push_back(current);
    endfunction
  endclass

  // One forward lane message
  class message_c;
    fwd_t beats[$];
    branch_mask_t masks;
    string name;

    function void add(word_t data, bit is_mask = 1'b0);
      fwd_t beat;
      beat.sop  = (beats.size() == 0);
      beat.eop  = 1'b0;
      beat.mask = is_mask;
      beat.data = data;
      beats.push_back(beat);
    endfunction

    function void close();
      beats[beats.size()-1].eop = 1'b1;
    endfunction
  endclass

  function automatic word_t msg_header(msg_type_e mtype, logic [7:0] tag, logic [15:0] arg);
    msg_hdr_t header;
    header.mtype = mtype;
    header.reserved = '0;
    header.tag = tag;
    header.arg = arg;
    return word_t'(header);
  endfunction

  function automatic branch_mask_t mask_of(logic [NE-1:0] eps);
    branch_mask_t masks;
    masks = '0;
    for (int ep = 0; ep < NE; ep++) masks[ep%NB][ep/NB] = eps[ep];
    return masks;
  endfunction

  // One group's share of a SHIFT message
  class shift_part_c;
    int group_id;
    int frame_words;
    bit pattern_start;
    bit pattern_end;
    int pattern_id;
    word_t words[$];
  endclass

  function automatic message_c shift_message(shift_part_c parts[$], ctm_random rng,
                                             bit good = 1'b1);
    message_c message;
    shift_desc_t descriptor;
    msg_end_t end_word;
    int frame;
    int offset[$];
    int taken[$];
    int remaining;
    int slot;
    message = new();
    message.name = "SHIFT";
    message.add(msg_header(MSG_SHIFT, 8'h00, 16'(parts.size())));

    // Add descriptors
    frame = 0;
    remaining = 0;
    foreach (parts[k]) begin
      descriptor = '0;
      descriptor.words = 16'(parts[k].words.size());
      descriptor.frame_words = 8'(parts[k].frame_words);
      descriptor.pattern_start = parts[k].pattern_start;
      descriptor.pattern_end = parts[k].pattern_end;
      descriptor.group_id = group_id_t'(parts[k].group_id);
      message.add(word_t'(descriptor));
      message.add({16'h0000, 16'(parts[k].pattern_id)});
      offset.push_back(frame);
      taken.push_back(0);
      frame += parts[k].frame_words;
      remaining += parts[k].words.size();
    end

    // Interleave frame words, padding groups that are done
    for (int i = 0; remaining > 0; i++) begin
      slot = i % frame;
      foreach (parts[k]) begin
        if (slot >= offset[k] && slot < offset[k] + parts[k].frame_words) begin
          if (taken[k] < parts[k].words.size()) begin
            message.add(parts[k].words[taken[k]]);
            taken[k]++;
            remaining--;
          end else begin
            message.add(rng.next());
          end
        end
      end
    end

    // Pad past the last group now and then
    if (rng.chance(30)) begin
      repeat (rng.range(1, 2)) message.add(rng.next());
    end

    end_word = '0;
    end_word.good = good;
    message.add(word_t'(end_word));
    message.close();
    return message;
  endfunction

  // Expected status words of an endpoint, with the bits that are checked
  class status_exp_c;
    int ep;
    int tag;
    int code;
    word_t words[5];
    word_t care[5];
    bit dropped_nonzero;
  endclass

  // Reference model of one endpoint
  class ep_model_c;
    int id;
    bit member;
    int group_id;
    int chains;
    bit compare;
    int length;
    int divider;
    bit down;
    chain_c chain;
    bit chain_valid;
    bit open;
    bit complete;
    int launches;
    bit fail;
    int fail_count;
    int first_pattern;
    int first_cycle;
    int first_chan;
    int aborts;
    int unchecked;
    bit unchecked_known;
    bit missed;
    logic [COMMON_W-1:0] common[NUM_COMMON];

    function new(int id);
      this.id = id;
      chain = new(1);
      launches = 0;
      reset_core();
      reset_net();
    endfunction

    function void reset_core();
      chain_valid = 1'b0;
      open = 1'b0;
      complete = 1'b0;
      fail = 1'b0;
      fail_count = 0;
      first_pattern = 0;
      first_cycle = 0;
      first_chan = 0;
      aborts = 0;
      unchecked = 0;
      unchecked_known = 1'b1;
      foreach (common[i]) common[i] = '0;
    endfunction

    function void reset_net();
      member = 1'b0;
      group_id = 0;
      chains = 0;
      compare = 1'b0;
      length = 0;
      divider = 0;
      missed = 1'b0;
      down = 1'b0;
    endfunction

    function bit takes(int group);
      return member && group_id == group && !down;
    endfunction

    function void abort();
      if (open) aborts = (aborts < 65535) ? aborts + 1 : aborts;
      open = 1'b0;
      complete = 1'b0;
      chain_valid = 1'b0;
    endfunction

    // Shift a whole pattern that all of its packets committed
    function void load(pattern_c pattern);
      chan_bits_t sample;
      chan_bits_t failing;
      chan_bits_t used;
      bit checked;
      used = chan_bits_t'((32'd1 << pattern.chains) - 1);
      checked = pattern.compare && chain_valid;
      if (!chain_valid) begin
        if (pattern.compare) unchecked = (unchecked < 65535) ? unchecked + 1 : unchecked;
        else unchecked_known = 1'b0;
      end
      open = 1'b1;
      for (int cycle = 0; cycle < pattern.length; cycle++) begin
        sample = chain.shift(pattern.stim[cycle]);
        if (!checked) continue;
        failing = (sample ^ pattern.expect_bits[cycle]) & pattern.mask[cycle] & used;
        if (failing == '0) continue;
        if (!fail) begin
          first_pattern = pattern.pattern_id;
          first_cycle   = cycle;
          for (int chain_index = CHANS - 1; chain_index >= 0; chain_index--) begin
            if (failing[chain_index]) first_chan = chain_index;
          end
        end
        fail = 1'b1;
        fail_count += $countones(failing);
        if (fail_count > 65535) fail_count = 65535;
      end
      complete = 1'b1;
    endfunction

    function void launch();
      if (!open || !complete) return;
      chain.capture(id, launches);
      launches++;
      chain_valid = 1'b1;
      open = 1'b0;
      complete = 1'b0;
    endfunction

    function status_exp_c status(int tag);
      status_exp_c expected;
      expected = new();
      expected.ep = id;
      expected.tag = tag;
      if (down) begin
        expected.code = STS_DOMAIN_DOWN;
        expected.words[0] = {16'h0, 11'h0, 1'b0, 1'b0, missed, 1'b1, 1'b0};
        expected.care[0] = 32'hFFFF_FFFB;
        expected.words[1] = '0;
        expected.care[1] = '1;
        expected.words[2] = '0;
        expected.care[2] = '1;
        expected.words[3] = '0;
        expected.care[3] = '1;
        expected.words[4] = '0;
        expected.care[4] = '0;
        expected.dropped_nonzero = 1'b1;
        return expected;
      end
      expected.code = STS_OK;
      expected.words[0] = {16'(fail_count), 11'h0, open, chain_valid, missed, 1'b0, fail};
      expected.care[0] = 32'hFFFF_001F;
      expected.words[1] = {16'(first_cycle), 16'(first_pattern)};
      expected.care[1] = '1;
      expected.words[2] = {16'h0, 12'h0, 4'(first_chan)};
      expected.care[2] = 32'h0000_000F;
      expected.words[3] = {16'(unchecked), 16'(aborts)};
      expected.care[3] = unchecked_known ? 32'hFFFF_FFFF : 32'h0000_FFFF;
      expected.words[4] = '0;
      expected.care[4] = 32'h0000_FFFF;
      expected.dropped_nonzero = 1'b0;
      return expected;
    endfunction
  endclass

  // Expected shift cycles of one pattern at one endpoint
  class stream_c;
    int pattern_id;
    int chains;
    bit optional;
    int position;
    chan_bits_t cycles[];
  endclass

  // Scan-in scoreboard
  class scoreboard_c;
    stream_c expected[NE][$];
    int launch_seen[NE][$];
    int pulses[NE];
    int errors;
    int shown;
    bit reset_window;
    bit armed;
    realtime reset_time;
    realtime periods[NE];

    function new();
      errors = 0;
      shown = 0;
      armed = 1'b0;
      reset_window = 1'b0;
      foreach (pulses[i]) pulses[i] = 0;
    endfunction

    function void error(string text);
      errors++;
      if (shown < 40) $display("[tb_fabric_ep] %0t ERROR %s", $realtime, text);
      shown++;
    endfunction

    function void expect_pattern(int ep, pattern_c pattern, bit optional);
      stream_c stream;
      stream = new();
      stream.pattern_id = pattern.pattern_id;
      stream.chains = pattern.chains;
      stream.optional = optional;
      stream.position = 0;
      stream.cycles = pattern.stim;
      expected[ep].push_back(stream);
    endfunction

    // Forget patterns that were cut short
    function void drop_optional(int ep);
      stream_c kept[$];
      foreach (expected[ep][i]) if (!expected[ep][i].optional) kept.push_back(expected[ep][i]);
      expected[ep] = kept;
    endfunction

    function void pulse(int ep, chan_bits_t bits, logic enable, logic request);
      stream_c stream;
      chan_bits_t used;
      if (!armed) return;
      pulses[ep]++;
      if (enable !== 1'b1) error($sformatf("ep %0d scan pulse with scan_en_o low", ep));
      if (request !== 1'b0) error($sformatf("ep %0d scan pulse during a capture request", ep));
      if (reset_window && $realtime > reset_time + 3.0 * periods[ep]) begin
        error($sformatf("ep %0d scan pulse %0.0f ps after network reset", ep, $realtime - reset_time
              ));
      end
      if (expected[ep].size() == 0) begin
        error($sformatf("ep %0d scan pulse with no shift cycle expected, scan-in %h", ep, bits));
        return;
      end
      stream = expected[ep][0];
      used   = chan_bits_t'((32'd1 << stream.chains) - 1);
      if (((bits ^ stream.cycles[stream.position]) & used) != '0) begin
        error($sformatf(
              "ep %0d pattern %0d cycle %0d scan-in %h, expected %h (chains %0d)",
              ep,
              stream.pattern_id,
              stream.position,
              bits & used,
              stream.cycles[stream.position] & used,
              stream.chains
              ));
      end
      stream.position++;
      if (stream.position == stream.cycles.size()) void'(expected[ep].pop_front());
    endfunction

    // Count cycles still owed at the end of a scenario
    function void finish();
      int owed;
      for (int ep = 0; ep < NE; ep++) begin
        owed = 0;
        foreach (expected[ep][i]) begin
          if (!expected[ep][i].optional)
            owed += expected[ep][i].cycles.size() - expected[ep][i].position;
        end
        if (owed != 0) error($sformatf("ep %0d missing %0d shift cycles", ep, owed));
        expected[ep].delete();
      end
    endfunction
  endclass

  scoreboard_c board;

endpackage
