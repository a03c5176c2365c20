// ATE pattern compiler

class ctm_packet;
  bit [31:0] words[$];
  bit [3:0] kind;
  int payload_bits;
  string what;
  bit [31:0] plain[$];

  // ERROR code that the injections on the packet call for, 0 for none
  bit [7:0] code;
endclass

class ctm_group;
  int id;
  int eps[$];
  int chains;
  int length;
  int divider;
  bit [1:0] mode;
  real period_ns;

  // Words of the current pattern
  bit [31:0] stream[$];
  int bits_total;
  int sent;
  int pattern;
  bit loaded;
  int last_pattern;
  int last_pulses;
  real deficit;

  // Expected bits of the next load to set opposite to the response, by shift cycle and chain
  int flip_cycles[$];
  int flip_chains[$];

  // Signature of the open interval, with the MISR input of each cycle of the current load. Cycles
  // are folded in once all of their words have been sent.
  bit [31:0] misr;
  bit [15:0] inputs[$];
  bit compacted;
  int folded;

  function new(int id);
    this.id = id;
    last_pattern = -1;
    last_pulses = 1;
  endfunction

  function int bits_per_cycle();
    return cycle_bits(mode, chains);
  endfunction

  function bit sign_mode();
    return mode == ModeSign || mode == ModeSignUnmasked;
  endfunction

  // Step the signature over the cycles of the current load whose bits have all been sent
  function void fold();
    int done;
    if (!compacted) return;
    done = sent * 32 / bits_per_cycle();
    if (done > inputs.size()) done = inputs.size();
    while (folded < done) begin
      misr = misr_step(misr, inputs[folded]);
      folded++;
    end
  endfunction

  // Payload bits in bits per nanosecond at the slowest member's shift rate
  function real rate();
    return bits_per_cycle() / (period_ns * divider);
  endfunction

  function int remaining();
    return stream.size() - sent;
  endfunction

  function int bits_in_word(int index);
    int rest;
    rest = bits_total - 32 * index;
    return rest >= 32 ? 32 : rest;
  endfunction
endclass

class ctm_ate;
  ctm_patterns patterns;
  ctm_group groups[16];
  int num_ep;
  real core_period_ns[MaxEp];
  int unsigned seed;
  bit [7:0] status_tag;
  real launch_gap_ns;
  real clock_tolerance;
  int max_shift_words;
  string errors[$];

  // Run-length coding of SHIFT packets: RlOff, RlShorter or RlAlways
  int run_length;
  longint plain_words;
  longint coded_words;

  // Mask only the responses that are unknown (the first load of a group), and pad with zero
  // words, for pattern sets measured under run-length coding
  bit known_masks;
  bit zero_padding;

  // Log of the RLSHIFT packets sent, in the input format of the run-length checker
  int rl_log;
  string rl_log_path;
  int rl_logged;
  bit rl_check;

  function new(ctm_patterns patterns, int num_ep);
    this.patterns = patterns;
    this.num_ep = num_ep;
    seed = 32'h1234_5678;
    status_tag = 0;
    // The capture handshake of a 200 MHz tile takes about 14 core cycles, and every core clock
    // may run 0.5 % slow
    launch_gap_ns = 72.0;
    clock_tolerance = 0.005;
    max_shift_words = 8192;
    for (int e = 0; e < MaxEp; e++) core_period_ns[e] = 5.0;
    run_length = RlOff;
    begin
      string fault;
      fault = ctm_rl_decoder::example_error();
      if (fault != "") error({"run-length decoder against the worked example: ", fault});
    end
    if ($value$plusargs("rl_log=%s", rl_log_path)) open_rl_log();
  endfunction

  function int unsigned random_word();
    seed ^= seed << 13;
    seed ^= seed >> 17;
    seed ^= seed << 5;
    return seed;
  endfunction

  function void error(string text);
    errors.push_back(text);
    $display("[ate] error: %s", text);
  endfunction

  // Header, payload and zlib CRC
  function ctm_packet make_packet(bit [3:0] kind, bit [3:0] aux, const ref bit [31:0] payload[$],
                                  input string what);
    ctm_packet p;
    p = new();
    p.kind = kind;
    p.what = what;
    p.words.push_back(make_header(kind, aux, 16'(payload.size())));
    foreach (payload[i]) p.words.push_back(payload[i]);
    p.words.push_back(packet_crc(p.words, p.words.size()));
    return p;
  endfunction

  function void mask_words(const ref int eps[$], ref bit [31:0] payload[$]);
    bit [31:0] mask[5];
    foreach (mask[i]) mask[i] = 0;
    foreach (eps[i]) if (eps[i] < 160) mask[eps[i]/32][eps[i]%32] = 1;
    foreach (mask[i]) payload.push_back(mask[i]);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Control packets

  function ctm_packet cfg(bit all, const ref int eps[$], input bit [7:0] address,
                          input bit [15:0] value);
    bit [31:0] payload[$];
    payload.push_back({all, 23'h0, address});
    payload.push_back({16'h0, value});
    if (!all) mask_words(eps, payload);
    return make_packet(PktCfg, 0, payload, $sformatf("CFG reg 'h%02h val 'h%04h", address, value));
  endfunction

  function ctm_packet status(bit all, bit root, const ref int eps[$]);
    bit [31:0] payload[$];
    payload.push_back({all, root, 22'h0, status_tag});
    if (!all) mask_words(eps, payload);
    status_tag++;
    return make_packet(PktStatus, 0, payload, "STATUS");
  endfunction

  function ctm_packet unload(int e, int cycles);
    bit [31:0] payload[$];
    payload.push_back({8'h0, 8'(e), 16'(cycles)});
    return make_packet(PktUnload, 0, payload, $sformatf("UNLOAD endpoint %0d", e));
  endfunction

  // WRAP packet of a given length, filled with WIR shifts and a final WIR capture
  function ctm_packet wrap(int e, int count);
    bit [31:0] payload[$];
    payload.push_back({24'h0, 8'(e)});
    while (payload.size() + 2 <= count) begin
      payload.push_back(wrap_op(WopWir, 4));
      payload.push_back(random_word() & 32'hF);
    end
    if (payload.size() < count) payload.push_back(wrap_op(WopCapture, 0, 1));
    return make_packet(PktWrap, 0, payload, $sformatf("WRAP endpoint %0d", e));
  endfunction

  function bit [31:0] wrap_op(bit [3:0] code, int bits, bit select_wir = 0);
    return {code, 11'h0, select_wir, 16'(bits)};
  endfunction

  // WRAP packet from a list of operation and data words
  function ctm_packet wrap_ops(int e, const ref bit [31:0] ops[$], input string what);
    bit [31:0] payload[$];
    payload.push_back({24'h0, 8'(e)});
    foreach (ops[i]) payload.push_back(ops[i]);
    if (payload.size() > 63) error($sformatf("WRAP packet of %0d words", payload.size()));
    return make_packet(PktWrap, 0, payload, $sformatf("WRAP endpoint %0d:%s", e, what));
  endfunction

  // Configure a group with three endpoint-register writes
  function void group(int id, const ref int eps[$], input int chains, input int length,
                      input int divider, input bit [1:0] mode, ref ctm_packet out[$]);
    ctm_group g;
    bit all;
    if (groups[id] != null && groups[id].remaining() > 0)
      error($sformatf("g%0d regrouped with data", id));
    g = new(id);
    g.eps = eps;
    g.chains = chains;
    g.length = length;
    g.divider = divider;
    g.mode = mode;
    g.period_ns = 0.0;
    foreach (eps[i]) if (core_period_ns[eps[i]] > g.period_ns) g.period_ns = core_period_ns[eps[i]];
    groups[id] = g;
    all = eps.size() == num_ep;
    out.push_back(cfg(all, eps, RegEpGroup, 16'h10 | 16'(id)));
    out.push_back(cfg(all, eps, RegEpShape, {8'(divider), 1'b0, mode, 5'(chains)}));
    out.push_back(cfg(all, eps, RegEpLength, 16'(length)));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Shift data

  // Pack stimulus, expected and mask bits cycle by cycle from bit 0 upward
  function void prepare(ctm_group g, int pattern);
    int cycle_bits;
    int total;
    bit [31:0] word;
    int filled;
    chain_bits_t stimulus[Chans];
    chain_bits_t response[Chans];
    if (g.remaining() > 0 || (g.stream.size() > 0 && !g.loaded)) begin
      error($sformatf("g%0d starts pattern %0d before the last one was launched", g.id, pattern));
    end
    if (!patterns.has(g.chains, g.length, pattern, 0)) begin
      error($sformatf("no pattern %0d for shape %0dx%0d", pattern, g.chains, g.length));
    end
    if (g.flip_cycles.size() != 0 && g.last_pattern < 0) begin
      error($sformatf("g%0d: expected bits flipped in a load with no captured response", g.id));
    end
    g.fold();
    g.inputs.delete();
    g.folded = 0;
    g.compacted = g.sign_mode() && g.last_pattern >= 0;
    g.stream.delete();
    g.sent = 0;
    g.pattern = pattern;
    g.loaded = 0;
    cycle_bits = g.bits_per_cycle();
    g.bits_total = cycle_bits * g.length;
    word = 0;
    filled = 0;
    for (int c = 0; c < g.chains; c++) begin
      stimulus[c] = patterns.get(g.chains, g.length, pattern, 0, c);
      response[c] = g.last_pattern >= 0 ?
          patterns.get(g.chains, g.length, g.last_pattern, g.last_pulses, c) : '0;
    end
    for (int t = 0; t < g.length; t++) begin
      bit cycle[$];
      int flop;
      flop = g.length - 1 - t;
      for (int c = 0; c < g.chains; c++) cycle.push_back(stimulus[c][flop]);
      case (g.mode)
        ModeCompare: begin
          bit [15:0] flipped;
          flipped = 0;
          foreach (g.flip_cycles[i]) if (g.flip_cycles[i] == t) flipped[g.flip_chains[i]] = 1'b1;
          for (int c = 0; c < g.chains; c++) cycle.push_back(response[c][flop] ^ flipped[c]);
          for (int c = 0; c < g.chains; c++) cycle.push_back(mask_bit(g) | flipped[c]);
        end

        // Masked positions enter the signature as 0
        ModeSign: begin
          bit [15:0] entered;
          entered = 0;
          for (int c = 0; c < g.chains; c++) begin
            bit mask;
            mask = mask_bit(g);
            cycle.push_back(mask);
            entered[c] = response[c][flop] & mask;
          end
          g.inputs.push_back(entered);
        end
        ModeSignUnmasked: begin
          bit [15:0] entered;
          entered = 0;
          for (int c = 0; c < g.chains; c++) entered[c] = response[c][flop];
          g.inputs.push_back(entered);
        end
        default: ;
      endcase
      foreach (cycle[i]) begin
        word[filled] = cycle[i];
        filled++;
        if (filled == 32) begin
          g.stream.push_back(word);
          word   = 0;
          filled = 0;
        end
      end
    end
    if (filled != 0) g.stream.push_back(word);
    g.flip_cycles.delete();
    g.flip_chains.delete();
  endfunction

  // One position in eight masked at random, or with known masks only where the response is unknown
  function bit mask_bit(ctm_group g);
    if (known_masks) return g.last_pattern >= 0;
    return (random_word() & 7) != 0;
  endfunction

  // Packet length for a frame layout, up to the last real word
  function int layout_length(int count, const ref int n[8], const ref int w[8]);
    int frame;
    int offset;
    int last;
    frame = 0;
    for (int k = 0; k < count; k++) frame += w[k];
    offset = 0;
    last   = 0;
    for (int k = 0; k < count; k++) begin
      int position;
      if (n[k] == 0) begin
        offset += w[k];
        continue;
      end
      position = ((n[k] - 1) / w[k]) * frame + offset + (n[k] - 1) % w[k];
      if (position + 1 > last) last = position + 1;
      offset += w[k];
    end
    return last;
  endfunction

  // Emit SHIFT packets until every primary group has sent its pattern. Other groups with data
  // ride along with the words their shift rate consumes over the packet's period. Each group in
  // empty is listed in the first packet with pattern start set, no words and one frame slot.
  function void emit_shift(bit primary[16], int packets, ref ctm_packet out[$], input int hold = 0,
                           input bit [15:0] empty = '0, input int empty_pattern = 0);
    int emitted;
    emitted = 0;
    forever begin
      ctm_group member[8];
      int n[8];
      int w[8];
      int count;
      int total;
      real period;
      int best_frames;
      int best_cost;
      int most;
      ctm_packet p;
      bit [31:0] payload[$];
      int taken[8];
      int frame;
      int length;
      bit any;
      bit finishing;

      // Primary groups
      any = 0;
      count = 0;
      period = 0.0;
      for (int id = 0; id < 16; id++) begin
        ctm_group g;
        g = groups[id];
        if (!primary[id] || g == null || g.remaining() == 0) continue;
        any = 1;
        if (count == 8) continue;
        member[count] = g;
        n[count] = (g.remaining() + packets - 1) / packets;
        if (n[count] > max_shift_words) n[count] = max_shift_words;
        if (n[count] * 32.0 * (1.0 + clock_tolerance) / g.rate() > period) begin
          period = n[count] * 32.0 * (1.0 + clock_tolerance) / g.rate();
        end
        count++;
      end
      if (!any || (hold > 0 && emitted == hold)) break;
      emitted++;

      // End the packet where a group that rides along runs out of data, because its last words
      // would otherwise be spread over the whole frame and arrive slower than it shifts. The
      // primary groups continue in the next packet.
      for (int id = 0; id < 16; id++) begin
        ctm_group g;
        real target;
        real last;
        g = groups[id];
        if (primary[id] || g == null || g.remaining() == 0) continue;
        target = g.deficit + g.rate() * (period + launch_gap_ns) / 32.0;
        last = g.remaining() * 32.0 / g.rate();
        if (int'(target + 0.5) > g.remaining() && last < period) period = last;
      end
      for (int k = 0; k < count; k++) begin
        int cut;
        cut = int'($ceil(period * member[k].rate() / (32.0 * (1.0 + clock_tolerance)) - 0.001));
        if (cut < 1) cut = 1;
        if (cut < n[k]) n[k] = cut;
      end

      // A launch gap follows only the packet that ends the primary groups' pattern
      finishing = 1;
      for (int k = 0; k < count; k++) if (n[k] < member[k].remaining()) finishing = 0;
      if (finishing) period += launch_gap_ns;

      // Groups that ride along. A group carries no deficit past the end of its pattern, since it
      // stops shifting there.
      for (int id = 0; id < 16; id++) begin
        ctm_group g;
        real target;
        int words;
        g = groups[id];
        if (primary[id] || g == null) continue;
        if (g.remaining() == 0) begin
          g.deficit = 0.0;
          continue;
        end
        target = g.deficit + g.rate() * period / 32.0;
        words  = int'(target + 0.5);
        if (words >= g.remaining()) begin
          words = g.remaining();
          target = words;
        end
        if (words <= 0 || count == 8) begin
          g.deficit = target;
          continue;
        end
        g.deficit = target - words;
        member[count] = g;
        n[count] = words;
        count++;
      end

      // Frame layout with the least padding, finer frames preferred
      most = 0;
      for (int k = 0; k < count; k++) if (n[k] > most) most = n[k];
      best_frames = 1;
      best_cost   = -1;
      for (int frames = 1; frames <= most; frames++) begin
        bit fits;
        int cost;
        fits = 1;
        for (int k = 0; k < count; k++) begin
          int cap;
          w[k] = (n[k] + frames - 1) / frames;
          cap  = (16 * member[k].bits_per_cycle()) / 64;
          if (cap < 1) cap = 1;
          if (w[k] > 255 || (count > 1 && w[k] > cap && !primary[member[k].id])) fits = 0;
        end
        if (!fits) continue;
        total = 0;
        for (int k = 0; k < count; k++) total += n[k];
        cost = layout_length(count, n, w) - total;
        if (best_cost < 0 || cost <= best_cost) begin
          best_cost   = cost;
          best_frames = frames;
        end
      end
      for (int k = 0; k < count; k++) w[k] = (n[k] + best_frames - 1) / best_frames;

      // List the empty groups behind the others, whose slots then carry padding
      if (emitted == 1) begin
        for (int id = 0; id < 16; id++) begin
          if (!empty[id]) continue;
          if (groups[id] == null || count == 8) begin
            error($sformatf("g%0d cannot be listed without words", id));
            continue;
          end
          member[count] = groups[id];
          n[count] = 0;
          w[count] = 1;
          count++;
        end
      end
      length = layout_length(count, n, w);

      // Descriptors and frames
      p = new();
      p.kind = PktShift;
      p.what = "SHIFT";
      frame = 0;
      for (int k = 0; k < count; k++) begin
        ctm_group g;
        bit start;
        bit finish;
        g = member[k];
        start = g.sent == 0;
        finish = g.sent + n[k] == g.stream.size();
        if (n[k] == 0) begin
          start  = 1;
          finish = 0;
        end
        payload.push_back({16'(n[k]), 8'(w[k]), start, finish, 2'b0, 4'(g.id)});
        payload.push_back({16'h0, 16'(n[k] == 0 ? empty_pattern : g.pattern)});
        frame += w[k];
        taken[k] = 0;
        p.what   = {p.what, $sformatf(" g%0d:%0d/%0d", g.id, n[k], w[k])};
      end
      for (int i = 0; i < length; i++) begin
        int slot;
        int offset;
        slot   = i % frame;
        offset = 0;
        for (int k = 0; k < count; k++) begin
          if (slot >= offset && slot < offset + w[k]) begin
            ctm_group g;
            g = member[k];
            if (taken[k] < n[k]) begin
              payload.push_back(g.stream[g.sent]);
              p.payload_bits += g.bits_in_word(g.sent);
              g.sent++;
              taken[k]++;
            end else begin
              payload.push_back(zero_padding ? 32'h0 : random_word());
            end
          end
          offset += w[k];
        end
      end
      for (int k = 0; k < count; k++) begin
        if (member[k].remaining() == 0 && n[k] > 0) member[k].loaded = 1;
      end
      begin
        ctm_packet made;
        int bits;
        bits = p.payload_bits;
        made = make_packet(PktShift, 4'(count), payload, p.what);
        made.payload_bits = bits;
        out.push_back(run_length_code(made));
      end
      if (packets > 1) packets--;
    end
  endfunction

  // Send a SHIFT packet as an RLSHIFT when the setting asks for it
  function ctm_packet run_length_code(ctm_packet plain);
    ctm_packet coded;
    bit [31:0] payload[$];
    if (run_length == RlOff) return plain;
    ctm_rl_encoder::encode(plain.words, payload);
    plain_words += plain.words.size();
    if (run_length == RlShorter && payload.size() + 2 >= plain.words.size()) begin
      coded_words += plain.words.size();
      return plain;
    end
    coded = make_packet(PktRlshift, plain.words[0][19:16], payload, {"RL", plain.what});
    coded.payload_bits = plain.payload_bits;
    coded.plain = plain.words;
    coded_words += coded.words.size();
    ctm_rl_decoder::compiled[ctm_rl_decoder::key(coded.words[0], coded.words[coded.words.size()-1]
                             )] = plain.words;
    return coded;
  endfunction

  function void shift(const ref int ids[$], input int pattern, input int packets, input int hold,
                      input bit defer, ref ctm_packet out[$], input bit [15:0] empty = '0);
    bit primary[16];
    foreach (primary[i]) primary[i] = 0;
    foreach (ids[i]) begin
      if (empty[ids[i]]) error($sformatf("g%0d listed with and without words", ids[i]));
    end
    foreach (ids[i]) begin
      if (groups[ids[i]] == null) begin
        error($sformatf("shift to unknown group g%0d", ids[i]));
        continue;
      end
      prepare(groups[ids[i]], pattern);
      primary[ids[i]] = !defer;
    end
    if (defer && empty != 0) error("a group without words cannot be deferred");
    if (!defer) emit_shift(primary, packets, out, hold, empty, pattern);
  endfunction

  // Make the next load of a group fail at one shift cycle and chain: the expected bit there is the
  // opposite of the response and its mask bit is set
  function void flip(int id, int cycle, int chain);
    ctm_group g;
    g = id >= 0 && id < 16 ? groups[id] : null;
    if (g == null) begin
      error($sformatf("flip in unknown group g%0d", id));
      return;
    end
    if (g.mode != ModeCompare || cycle < 0 || cycle >= g.length || chain < 0 || chain >= g.chains)
    begin
      error($sformatf("g%0d: no expected bit at cycle %0d, chain %0d to flip", id, cycle, chain));
      return;
    end
    g.flip_cycles.push_back(cycle);
    g.flip_chains.push_back(chain);
  endfunction

  function void launch(const ref int ids[$], input int pulses, input bit now,
                       ref ctm_packet out[$]);
    bit primary[16];
    bit [15:0] mask;
    bit [31:0] payload[$];
    foreach (primary[i]) primary[i] = 0;
    mask = 0;
    foreach (ids[i]) begin
      if (groups[ids[i]] == null) continue;
      primary[ids[i]] = 1;
      mask[ids[i]] = 1;
    end

    // Send what the groups still owe, unless the LAUNCH is to cut their pattern short
    if (!now) emit_shift(primary, 1, out);
    foreach (ids[i]) begin
      ctm_group g;
      g = groups[ids[i]];
      if (g == null) continue;
      g.fold();
      g.inputs.delete();
      g.folded = 0;
      g.last_pattern = g.pattern;
      g.last_pulses  = pulses;
      g.stream.delete();
      g.sent = 0;
    end
    payload.push_back({14'h0, 2'(pulses), mask});
    out.push_back(make_packet(PktLaunch, 0, payload, $sformatf("LAUNCH mask 'h%04h", mask)));
  endfunction

  // Close the interval of each group. By default the expected signature is the one that the
  // group's loads since its last SIGN give, and groups that expect different values get a packet
  // each.
  function void sign(const ref int ids[$], input bit check, input bit report, input int id,
                     input bit given, input bit [31:0] value, ref ctm_packet out[$]);
    bit [31:0] expected[$];
    bit [15:0] masks[$];
    foreach (ids[i]) begin
      ctm_group g;
      bit [31:0] wanted;
      int slot;
      g = groups[ids[i]];
      if (g == null) begin
        error($sformatf("sign for unknown group g%0d", ids[i]));
        continue;
      end
      g.fold();
      wanted = given ? value : g.misr;
      g.misr = 0;
      slot = -1;
      foreach (expected[k]) if (expected[k] == wanted) slot = k;
      if (slot < 0) begin
        expected.push_back(wanted);
        masks.push_back(0);
        slot = expected.size() - 1;
      end
      masks[slot][ids[i]] = 1'b1;
    end
    foreach (expected[k]) begin
      bit [31:0] payload[$];
      payload.push_back({check, report, 14'h0, masks[k]});
      payload.push_back({16'h0, 16'(id)});
      payload.push_back(expected[k]);
      out.push_back(make_packet(PktSign, 0, payload, $sformatf(
                    "SIGN %0d mask 'h%04h expected %08h%s%s", id, masks[k], expected[k],
                    check ? " check" : "", report ? " report" : "")));
    end
  endfunction

  function void flush(ref ctm_packet out[$]);
    bit primary[16];
    foreach (primary[i]) primary[i] = groups[i] != null;
    emit_shift(primary, 1, out);
  endfunction

  // Forget the last capture of every group, used after events that leave the chains unknown
  function void forget_captures();
    foreach (groups[i]) if (groups[i] != null) groups[i].last_pattern = -1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Error injection

  // Apply each injection of a list joined by +, in order
  function void corrupt(ctm_packet p, string kinds, int argument = -1);
    string parts[$];
    split(kinds, "+", parts);
    foreach (parts[i]) corrupt_one(p, parts[i], argument);
  endfunction

  function void corrupt_one(ctm_packet p, string kind, int argument);
    int length;
    int controls[$];
    bit coded;
    length = p.words[0][15:0];
    coded = p.words[0][31:28] == PktRlshift;
    if (kind.len() > 2 && kind.substr(0, 1) == "rl") begin
      if (!coded) begin
        error({"injection ", kind, " on a packet that is not an RLSHIFT"});
        return;
      end
      ctm_rl_encoder::controls(p.words, controls);
    end
    case (kind)
      "crc":   p.words[1+length/2] ^= 32'h0000_0100;
      "desc":  p.words[coded ? 2 : 1] ^= 32'h0000_0008;

      // Word 0 bit flipped under the packet's CRC, which then fails
      "rlflip": p.words[1] ^= 32'h1 << (argument < 0 ? 16 : argument);

      // Encoding and length faults under a good CRC
      "rlword0": begin
        p.words[1] |= 32'h1 << (argument < 16 ? 16 : argument);
        rl_seal(p);
      end
      "rlop": begin
        p.words[controls[rl_pick(controls, argument)]][31:30] = argument >= 0 && argument % 2 ?
            2'd3 : 2'd2;
        rl_seal(p);
      end
      "rlreserved": begin
        p.words[controls[rl_pick(controls, argument)]][21+(random_word()%9)] = 1'b1;
        rl_seal(p);
      end
      "rlliteral": begin
        int slot;
        slot = -1;
        foreach (controls[k]) if (slot < 0 && p.words[controls[k]][31:30] == RlLiteral) slot = k;
        if (slot < 0) error("no LITERAL to corrupt");
        else p.words[controls[slot]][20:16] = 5'd2;
        rl_seal(p);
      end
      "rldistance": begin
        bit [31:0] control;
        control = p.words[controls[0]];
        p.words[controls[0]] = rl_token(RlRepeat, 1, int'(control[15:0]) + 1);
        if (control[31:30] == RlLiteral) begin
          int words;
          words = int'(control[15:0]) + 1;
          if (words > p.words.size() - 2 - controls[0]) words = p.words.size() - 2 - controls[0];
          rl_shorten(p, controls[0] + 1, words);
        end
        rl_seal(p);
      end
      "rlover": begin
        int last;
        last = controls[controls.size()-1];
        p.words[last] = p.words[last] + 1;
        rl_seal(p);
      end
      "rlextra": begin
        p.words.insert(p.words.size() - 1, rl_token(RlRepeat, 1, 1));
        rl_seal(p);
      end
      "rlshort": begin
        rl_shorten(p, p.words.size() - 2, 1);
        rl_seal(p);
      end
      "rlelen": begin
        p.words[1][15:0] = 16'(2 * p.words[0][19:16] - 1);
        rl_seal(p);
      end
      "rllen": begin
        rl_shorten(p, 1 + 2 * p.words[0][19:16], length - 2 * p.words[0][19:16]);
        rl_seal(p);
      end
      "len":   p.words[0] ^= 32'h0000_0010;
      "type": begin
        p.words[0] = make_header(PktUnused, p.words[0][19:16], p.words[0][15:0]);
        p.words[length+1] = packet_crc(p.words, length + 1);
      end
      "typecrc": begin
        p.words[0] = make_header(PktUnused, p.words[0][19:16], p.words[0][15:0]);
        p.words[length+1] = ~packet_crc(p.words, length + 1);
      end
      "aux": begin
        p.words[0] = make_header(p.words[0][31:28], 4'hA, p.words[0][15:0]);
        p.words[length+1] = packet_crc(p.words, length + 1);
      end
      "fit": begin
        p.words.insert(length + 1, random_word());
        p.words[0] = make_header(p.words[0][31:28], p.words[0][19:16], 16'(length + 1));
        p.words[length+2] = packet_crc(p.words, length + 2);
      end
      default: error($sformatf("unknown injection %s", kind));
    endcase
    p.code = first_code(p.code, injection_code(kind));
    p.what = {p.what, " with ", kind, " error"};
  endfunction

  // ERROR code of one injection, by the fault that it gives an RLSHIFT
  function bit [7:0] injection_code(string kind);
    case (kind)
      "len": return ErrHeader;
      "crc", "desc", "rlflip", "typecrc": return ErrCrc;
      "type": return ErrType;
      "aux", "rlelen", "rllen": return ErrLength;
      "rlword0", "rlop", "rlreserved", "rlliteral", "rldistance", "rlover", "rlextra", "rlshort",
          "fit":
      return ErrEncoding;
      default: return 0;
    endcase
  endfunction

  // Code of two faults in one packet. A header error comes first, because the framer never frames
  // such a packet, and then cut, CRC, type, length and encoding.
  function bit [7:0] first_code(bit [7:0] first, bit [7:0] second);
    bit [7:0] order[6];
    order = '{ErrHeader, ErrCut, ErrCrc, ErrType, ErrLength, ErrEncoding};
    foreach (order[i]) if (first == order[i] || second == order[i]) return order[i];
    return 0;
  endfunction

  // Control word to corrupt: the one given, or one in the middle
  function int rl_pick(const ref int controls[$], input int argument);
    if (argument >= 0 && argument < controls.size()) return argument;
    return controls.size() / 2;
  endfunction

  function void rl_shorten(ctm_packet p, int at, int count);
    repeat (count) p.words.delete(at);
  endfunction

  // New length field and CRC after an injection that keeps the packet well formed
  function void rl_seal(ctm_packet p);
    p.words[0] = make_header(p.words[0][31:28], p.words[0][19:16], 16'(p.words.size() - 2));
    p.words[p.words.size()-1] = packet_crc(p.words, p.words.size() - 1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // RLSHIFT log

  // Open the log, taking a relative path from the build folder's test directory
  function void open_rl_log();
    if (rl_log_path.len() == 0 || rl_log_path[0] != "/") begin
      string base;
      base = ctm_env_getenv("CTM_BUILD");
      if (base == "") base = {ctm_env_getenv("CTM_ROOT"), "/build"};
      rl_log_path = {base, "/test/", rl_log_path};
    end
    rl_check = $test$plusargs("rl_check");
    rl_log = $fopen(rl_log_path, "w");
    if (rl_log == 0) begin
      error({"cannot write the RLSHIFT log ", rl_log_path});
      return;
    end
    $fdisplay(rl_log, "# RLSHIFT packets as sent by the ATE compiler");
    $display("[ate] logging RLSHIFT packets to %s", rl_log_path);
  endfunction

  function void write_words(const ref bit [31:0] words[$]);
    foreach (words[i]) begin
      if (i > 0) $fwrite(rl_log, " ");
      $fwrite(rl_log, "%08h", words[i]);
    end
  endfunction

  // Log an RLSHIFT as sent, to its CRC word or to the first count words where a cut ends it. A
  // good packet is followed by the plain SHIFT packet that it encodes, and a faulty one by the code
  // that its faults call for and the words that the reference model's decoder passes on.
  function void log_sent(ctm_packet p, int count = -1, string cut = "");
    bit [31:0] sent[$];
    bit [31:0] passed[$];
    bit cut_short;
    bit cleared;
    bit [7:0] code;
    if (rl_log == 0 || p.plain.size() == 0) return;
    cut_short = count >= 0 && count < p.words.size();
    if (!cut_short) count = p.words.size();
    if (count == 0) return;
    for (int i = 0; i < count; i++) sent.push_back(p.words[i]);

    // Leave a packet that is no longer an RLSHIFT, or that a network reset clears, as a comment
    cleared = cut_short && cut != "trst" && cut != "tp_reset" && cut != "disable";
    if (sent[0][31:28] != PktRlshift || cleared) begin
      $fwrite(rl_log, "# %s, not checked: ", p.what);
      if (sent[0][31:28] != PktRlshift) $fwrite(rl_log, "type %0d\n# ", sent[0][31:28]);
      else $fwrite(rl_log, "%s after %0d words\n# ", cut, count);
      write_words(sent);
      $fwrite(rl_log, "\n");
      $fflush(rl_log);
      return;
    end

    code = cut_short ? first_code(p.code, ErrCut) : p.code;
    $fwrite(rl_log, "# %s\n", p.what);
    write_words(sent);
    if (cut_short) $fwrite(rl_log, " cut");
    if (code == 0) begin
      $fwrite(rl_log, " = ");
      write_words(p.plain);
    end else begin
      $fwrite(rl_log, " = error %0d :", code);
      model_passes(sent, !cut_short, passed);
      if (passed.size() > 0) $fwrite(rl_log, " ");
      write_words(passed);
    end
    $fwrite(rl_log, "\n");
    $fflush(rl_log);
    rl_logged++;
  endfunction

  // Words that the reference model's decoder passes to the endpoints. The framer drops a header
  // whose check fails, and the sequencer one that breaks the length rule.
  function void model_passes(const ref bit [31:0] sent[$], input bit complete,
                             ref bit [31:0] passed[$]);
    ctm_rl_decoder decoder;
    bit [31:0] payload[$];
    int groups;
    int length;
    int last;
    passed.delete();
    groups = sent[0][19:16];
    length = sent[0][15:0];
    if (make_header(sent[0][31:28], sent[0][19:16], sent[0][15:0]) != sent[0]) return;
    if (groups < 1 || groups > 8 || length < 1 + 2 * groups) return;
    last = complete ? length : sent.size() - 1;
    for (int i = 1; i <= last; i++) payload.push_back(sent[i]);
    decoder = new();
    decoder.expand(sent[0], payload, complete);
    passed = decoder.out;
  endfunction

  // Close the log and, with +rl_check, run the run-length checker on it
  function void close_rl_log();
    string report;
    string text;
    string closing;
    int status;
    int fd;
    if (rl_log == 0) return;
    $fclose(rl_log);
    rl_log = 0;
    $display("[ate] %0d RLSHIFT packets logged to %s", rl_logged, rl_log_path);
    if (!rl_check) return;
    if (rl_logged == 0) begin
      error("no RLSHIFT packet logged for the run-length checker");
      return;
    end
    report = {rl_log_path, ".check"};
    $display("[ate] running the run-length checker on the log");
    status = $system({"python3 ", ctm_env_getenv("CTM_ROOT"), "/dv/tools/ctm_rl_check.py ",
                      rl_log_path, " >", report, " 2>&1"});

    // Show what the checker printed and keep its closing line
    closing = "";
    fd = $fopen(report, "r");
    if (fd != 0) begin
      while ($fgets(text, fd)) begin
        if (text.len() > 0 && text[text.len()-1] == "\n") text = text.substr(0, text.len() - 2);
        $display("[ate] rl_check: %s", text);
        if (text.len() > 7 && text.substr(text.len() - 7, text.len() - 1) == " failed") begin
          closing = text;
        end
      end
      $fclose(fd);
    end
    if (closing == "") closing = "no closing line";
    if (status != 0 || closing.substr(closing.len() - 9, closing.len() - 1) != " 0 failed") begin
      error($sformatf("run-length checker on %s: exit status %0d, %s", rl_log_path, status,
                      closing));
    end
  endfunction
endclass
