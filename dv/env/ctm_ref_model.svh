// Transaction-level reference model

// With no pattern open a LAUNCH captures in PatIdle and is skipped in PatSkip, which every abort,
// reset and domain loss enters until the group's next pattern start
typedef enum int {
  PatIdle,
  PatLoading,
  PatLoaded,
  PatSkip
} pat_state_e;

// A SIGN that no later answer has confirmed yet, and the outcomes that its check could have
class ctm_sign_record;
  int serial;
  bit check;
  bit report;
  bit counted;
  bit could_pass;
  bit could_fail;
  bit could_void;
  bit fail_before;
endclass

// One endpoint, network side and core side
class ctm_ep_model;
  int id;
  int tile_chains;
  int tile_length;

  // Endpoint registers
  bit member;
  bit [3:0] group_id;
  int divider;
  bit [1:0] mode;
  bit compare;
  int chains;
  int length;
  int timeout;

  // Domain
  bit down;
  bit maybe_down;
  bit come_up_pending;
  int dropped;
  bit dropped_known;
  bit missed;
  bit missed_known;

  // Dropped commands that a SIGN without CHECK or REPORT may add when it reaches the endpoint
  // after a core reset, until a status answer shows the count
  int dropped_slack;

  // A stopped clock is found only when the heartbeat timeout runs out, so a CLEAR sent in that
  // window may still clear the missed checks counted before the stop (stop_low to stop_high).
  // The window closes at the first domain-down answer, and the choice when an answer shows it.
  bit stop_window;
  bit clear_open;
  int stop_low;
  int stop_high;

  // Core side registers and committed results
  bit [15:0] common[NumCommon];
  bit fail;
  int fail_count;
  bit [15:0] first_pattern;
  int first_cycle;
  int first_channel;
  int aborts;
  int unchecked;
  bit results_known;
  bit aborts_known;
  bit unchecked_known;
  bit chain_valid;
  bit chain_valid_known;

  // Signature register and its counts. The counts are ranges, because a domain loss can retire a
  // SIGN that the core side may or may not have executed.
  bit [31:0] misr;
  bit misr_known;
  bit void_flag;
  bit void_known;
  bit compact;
  bit first_is_sign;
  bit first_known;
  int void_low;
  int void_high;
  int failing_low;
  int failing_high;
  int missed_low;
  int missed_high;
  int signs_sent;
  ctm_sign_record signs_open[$];

  // Answers predicted and received, and for each SIGN missed at a down domain the answers that
  // were owed ahead of it, before which the network side may not have counted the miss yet
  int answers_sent;
  int answers_seen;
  int misses_after[$];

  // A pattern start or abort that may wait in the queue behind the held first pulse of an
  // incomplete pattern, and the answers that were owed ahead of it
  bit marker_held;
  int marker_answers;
  bit noise;

  // A pattern start of the SHIFT packet that a network reset cut, which may not have left the
  // fabric or the queue before the reset
  bit start_cut;

  // Last causes of a cleared chain-valid and of a down domain, for the cover points
  string invalid_cause;
  string down_cause;

  // Open pattern
  pat_state_e state;
  bit [15:0] pattern;
  int cycle;
  int pattern_packets;
  bit suppress;
  bit stimulus_ok;
  bit [127:0] buffer;
  int buffered;

  // Results of the current packet
  bit pending_fail;
  int pending_count;
  bit [15:0] pending_pattern;
  int pending_cycle;
  int pending_channel;
  int pending_unchecked;

  // Commits of failing bits that may not have reached the core side yet, the answers owed at the
  // last of them, and the committed results from before the first. After a flush that may have
  // dropped one such commit, commit_choice keeps both outcomes open until an answer shows which.
  int commits_open;
  int commit_answers;
  bit commit_choice;
  bit before_fail;
  int before_fail_count;
  bit [15:0] before_first_pattern;
  int before_first_cycle;
  int before_first_channel;

  // Chain contents, bit f of a chain is flop f
  chain_bits_t chain[Chans];
  bit chain_known;
  chain_bits_t loaded[Chans];

  // Capture pulses that the chains have taken since the load of the pattern, 0 when unknown
  int captured_pulses;

  // Counters checked against the tile models. A core reset flushes the shift cycles that no
  // answer has confirmed, so the tile may fire up to pulses_slack fewer pulses than the model.
  int pulses;
  bit pulses_known;
  int pulses_slack;
  int pulses_confirmed;
  int captures;
  int captures_at_ctl;
  bit ctl_written;

  // Scan pulses ordered ahead of the last change of TILE_CTL
  int pulses_at_ctl;
  bit pulses_at_ctl_known;
  int pulses_at_ctl_slack;

  // Launches that an answer sent after them has confirmed, and captures that a network or core
  // reset may have dropped with a launch still queued
  int launches;
  int launches_confirmed;
  int captures_confirmed;
  int captures_slack;
  int ctl_slack;
  int unloads_open;

  // Capture fault
  bit fault_en;
  int fault_chain;
  int fault_flop;
  bit fault_value;

  // Core wrapper, none on the bare tiles
  ctm_wrap_model wrap;

  function new(int id, int tile_chains, int tile_length);
    this.id = id;
    this.tile_chains = tile_chains;
    this.tile_length = tile_length;
    wrap = new(CoreNone);
    pulses_known = 1;
    reset_network();
    reset_core();
    chain_known = 0;
    invalid_cause = "power-on";
  endfunction

  function void reset_network();
    member = 0;
    group_id = 0;
    divider = 1;
    mode = ModeOff;
    compare = 0;
    chains = 1;
    length = 1;
    timeout = 256;
    dropped = 0;
    dropped_known = 1;
    dropped_slack = 0;
    stop_window = 0;
    clear_open = 0;
    missed = 0;
    missed_known = 1;
    missed_low = 0;
    missed_high = 0;
    answers_seen = answers_sent;
    misses_after.delete();
    marker_held = 0;
  endfunction

  function void reset_core();
    foreach (common[r]) common[r] = '0;
    misr = 0;
    misr_known = 1;
    void_flag = 1;
    void_known = 1;
    compact = 0;
    clear_results();
    chain_valid = 0;
    chain_valid_known = 1;
    state = PatSkip;
    clear_pending();
  endfunction

  function void clear_results();
    fail = 0;
    fail_count = 0;
    first_pattern = 0;
    first_cycle = 0;
    first_channel = 0;
    aborts = 0;
    unchecked = 0;
    results_known = 1;
    aborts_known = 1;
    unchecked_known = 1;
    first_is_sign = 0;
    first_known = 1;
    void_low = 0;
    void_high = 0;
    failing_low = 0;
    failing_high = 0;

    // What the open SIGNs counted is cleared with the rest
    foreach (signs_open[i]) signs_open[i].counted = 0;
    commits_open  = 0;
    commit_choice = 0;
  endfunction

  function void save_committed();
    before_fail = fail;
    before_fail_count = fail_count;
    before_first_pattern = first_pattern;
    before_first_cycle = first_cycle;
    before_first_channel = first_channel;
  endfunction

  // Exchange the committed results with those from before the open commits
  function void swap_committed();
    bit saved_fail;
    int saved_count;
    bit [15:0] saved_pattern;
    int saved_cycle;
    int saved_channel;
    saved_fail = fail;
    saved_count = fail_count;
    saved_pattern = first_pattern;
    saved_cycle = first_cycle;
    saved_channel = first_channel;
    fail = before_fail;
    fail_count = before_fail_count;
    first_pattern = before_first_pattern;
    first_cycle = before_first_cycle;
    first_channel = before_first_channel;
    before_fail = saved_fail;
    before_fail_count = saved_count;
    before_first_pattern = saved_pattern;
    before_first_cycle = saved_cycle;
    before_first_channel = saved_channel;
  endfunction

  function void clear_pending();
    pending_fail = 0;
    pending_count = 0;
    pending_pattern = 0;
    pending_cycle = 0;
    pending_channel = 0;
    pending_unchecked = 0;
  endfunction

  function bit is_open();
    return state == PatLoading || state == PatLoaded;
  endfunction

  function int bits_per_cycle();
    return cycle_bits(mode, chains);
  endfunction

  function bit sign_mode();
    return mode == ModeSign || mode == ModeSignUnmasked;
  endfunction
endclass

class ctm_ref_model;
  int num_ep;
  int num_branches;
  int hops;
  ctm_patterns patterns;
  ctm_ep_model ep[MaxEp];

  // Root counters
  int packet_errors;
  int link_errors;
  int header_errors;
  int lost;
  bit lost_known;
  int write_tag;
  bit last_cfg_valid;
  bit last_cfg_complete;
  bit [7:0] last_first_missed;
  bit [7:0] last_missed_count;
  longint unsigned accepted;
  bit accepted_known;
  longint stream_position;

  // Framer
  bit synced;
  int sync_position;
  bit in_packet;
  bit [31:0] packet[$];
  int expected_words;
  bit reset_cut;

  // Predicted responses, per source
  ctm_exp root_q[$];
  ctm_exp ep_q[MaxEp][$];

  // Bits returned by each shift of the last WRAP packet, for checks in the programs
  bit [127:0] wrap_bits[$];
  bit [127:0] wrap_known[$];

  // Every predicted common-register write, for the final check
  int cfg_packets;
  bit stalls_zero;

  // The program reports through executed() when an endpoint has executed its commands and when the
  // commit bound has passed after them. A flush then counts the abort of a quiet domain exactly and
  // may drop a commit that it came too early for. Without it a commit is always kept.
  bit timed_commits;
  string notes[$];
  int coverage[string];

  int unsigned noise_seed;

  function new(int num_branches, int hops, ctm_patterns patterns, const ref int chains[MaxEp],
               const ref int lengths[MaxEp]);
    this.num_branches = num_branches;
    this.hops = hops;
    this.num_ep = num_branches * hops;
    this.patterns = patterns;
    for (int e = 0; e < num_ep; e++) ep[e] = new(e, chains[e], lengths[e]);
    reset_root();
    accepted_known = 1;
    noise_seed = 32'h6A09_E667;
  endfunction

  // Wrapped cores on the last hop: the LIFO on branch 0, registered logic on the others
  function void set_wrappers();
    for (int e = num_ep - num_branches; e < num_ep; e++) begin
      ep[e].wrap = new(e == num_ep - num_branches ? CoreLifo : CoreReg);
    end
  endfunction

  function void hit(string name);
    if (coverage.exists(name)) coverage[name]++;
    else coverage[name] = 1;
  endfunction

  function void note(string text);
    notes.push_back($sformatf("%s at %0t ns", text, $time / 1000));
  endfunction

  function void reset_root();
    packet_errors = 0;
    link_errors = 0;
    header_errors = 0;
    lost = 0;
    lost_known = 1;
    write_tag = 1;
    last_cfg_valid = 0;
    last_cfg_complete = 0;
    last_first_missed = 8'hFF;
    last_missed_count = 0;
    accepted = 0;
    synced = 0;
    sync_position = 0;
    in_packet = 0;
    packet.delete();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Framing

  function void word(bit [31:0] value);
    accepted++;
    if (!synced) begin
      hunt(value);
      return;
    end
    if (!in_packet) begin
      if (value == 0 || value == SyncWord0 || value == SyncWord1 || value == SyncWord2) return;
      if (!header_ok(value)) begin
        header_errors = saturate16(header_errors + 1);

        // The root may form an answer that it still owes after this word, so that answer may count
        // this error or not
        foreach (root_q[i]) begin
          if (root_q[i].kind == RspStatus && root_q[i].care.size() > 1) begin
            root_q[i].care[1][31:16] = 16'h0;
          end
        end
        discard(ErrHeader, {value[31:8], ErrHeader});
        synced = 0;
        sync_position = 0;
        return;
      end
      in_packet = 1;
      packet.delete();
      packet.push_back(value);
      expected_words = value[15:0] + 2;

      // A SHIFT packet streams to the endpoints ahead of its CRC word, so a down endpoint can count
      // its words before the packet ends, or when it is cut
      if (value[31:28] == PktShift || value[31:28] == PktRlshift) every_end_dropped();
      return;
    end
    packet.push_back(value);
    if (packet.size() == expected_words) begin
      in_packet = 0;
      finish_packet();
    end
  endfunction

  function void hunt(bit [31:0] value);
    case (sync_position)
      0: sync_position = value == SyncWord0 ? 1 : 0;
      1: sync_position = value == SyncWord1 ? 2 : (value == SyncWord0 ? 1 : 0);
      default: begin
        if (value == SyncWord2) begin
          synced = 1;
          sync_position = 0;
        end else begin
          sync_position = value == SyncWord0 ? 1 : 0;
        end
      end
    endcase
  endfunction

  // The link was cut by TRST, a tester reset or a TAM disable
  function void cut();
    link_errors = saturate16(link_errors + 1);
    accepted_known = 0;

    // A root answer still owed is built once the packets ahead of it have executed, so it may
    // count this cut or not
    foreach (root_q[i]) begin
      if (root_q[i].kind == RspStatus) root_q[i].widen(0, 16, 16, 1);
    end

    if (in_packet) begin
      if (packet[0][31:28] == PktShift && length_fits(packet[0])) begin
        shift_packet(0, 0);
      end
      if (packet[0][31:28] == PktRlshift && length_fits(packet[0])) rl_shift_packet(0, 0);
      discard(ErrCut, packet[0]);
    end
    in_packet = 0;
    synced = 0;
    sync_position = 0;
  endfunction

  function bit length_fits(bit [31:0] header);
    int length;
    length = header[15:0];
    case (header[31:28])
      PktCfg: return length == 2 || length == 7;
      PktShift: return header[19:16] >= 1 && header[19:16] <= 8 && length >= 2 * header[19:16];
      PktLaunch, PktUnload: return length == 1;
      PktStatus: return length == 1 || length == 6;
      PktWrap: return length >= 1 && length <= 63;
      PktSign: return length == 3;
      PktRlshift:
      return header[19:16] >= 1 && header[19:16] <= 8 && length >= 1 + 2 * header[19:16];
      default: return 1;
    endcase
  endfunction

  function void finish_packet();
    bit [31:0] header;
    bit [3:0] kind;
    bit crc_good;
    int length;
    header = packet[0];
    kind = header[31:28];
    length = header[15:0];
    crc_good = packet_crc(packet, length + 1) == packet[length+1];
    if (kind == PktShift && length_fits(header)) begin
      shift_packet(1, crc_good);
      if (!crc_good) discard(ErrCrc, header);
    end else if (kind == PktRlshift && length_fits(header)) begin
      rl_shift_packet(1, crc_good);
    end else if (!crc_good) begin
      discard(ErrCrc, header);
    end else if ((kind < PktCfg || kind > PktSign) && kind != PktRlshift) begin
      discard(ErrType, header);
    end else if (!length_fits(header)) begin
      discard(ErrLength, header);
    end else begin
      case (kind)
        PktCfg: cfg_packet();
        PktLaunch: launch_packet();
        PktUnload: unload_packet();
        PktStatus: status_packet();
        PktWrap: wrap_packet();
        PktSign: sign_packet();
        default: ;
      endcase
    end
  endfunction

  // A discarded packet answers with ERROR and aborts every open pattern
  function void discard(bit [7:0] code, bit [31:0] detail);
    ctm_exp rsp;
    packet_errors = saturate16(packet_errors + 1);
    hit($sformatf("ERROR code %0d", code));
    rsp = new(RspError, RootId, $sformatf("ERROR code %0d", code));
    rsp.sequence_number = packet_errors;
    rsp.code = code;
    rsp.add(detail);
    root_q.push_back(rsp);
    for (int e = 0; e < num_ep; e++) abort(e);
    every_end_dropped();

    // Name the cause when the packet lost was a LAUNCH
    if (code != ErrHeader && detail[31:28] == PktLaunch) begin
      for (int e = 0; e < num_ep; e++) if (!ep[e].down) ep[e].invalid_cause = "a lost LAUNCH";
    end
  endfunction

  // The END of every SHIFT packet and the abort of every discarded packet go to each endpoint.
  // The specification does not say whether a down endpoint counts them as dropped commands, so
  // its dropped count is left open.
  function void every_end_dropped();
    for (int e = 0; e < num_ep; e++) if (ep[e].down) drop_unknown(e);
  endfunction

  // The specification does not say when a status answer takes the dropped count, so an answer
  // still owed may count commands dropped after its query
  function void drop_unknown(int e);
    ep[e].dropped_known = 0;
    ep[e].dropped_slack = 0;
    foreach (ep_q[e][i]) begin
      if (ep_q[e][i].kind != RspStatus || ep_q[e][i].care.size() != 5) continue;
      ep_q[e][i].care[4][15:0] = '0;
      ep_q[e][i].open_field(4, 0);
      if (ep_q[e][i].alternative != null) begin
        ep_q[e][i].alternative.care[4][15:0] = '0;
        ep_q[e][i].alternative.open_field(4, 0);
      end
    end
  endfunction

  // Status answers still owed may count missed checks that come after their query
  function void widen_missed(int e, int amount);
    foreach (ep_q[e][i]) begin
      if (ep_q[e][i].kind != RspStatus || ep_q[e][i].care.size() != 5) continue;
      ep_q[e][i].widen(4, 16, 16, amount);
      if (ep_q[e][i].alternative != null) ep_q[e][i].alternative.widen(4, 16, 16, amount);
    end
  endfunction

  // Note a pattern start or abort that enters the queue behind an incomplete pattern. The endpoint
  // holds that pattern's first pulse until the rest arrives or the queue stops growing for 64 pulse
  // slots, so an answer to a later command is the first sign that the marker has run.
  function void hold_marker(ctm_ep_model s);
    if (s.state != PatLoading) return;
    s.marker_held = 1;
    s.marker_answers = s.answers_sent;
  endfunction

  function void abort(int e);
    ctm_ep_model s;
    s = ep[e];
    if (s.down) return;
    hold_marker(s);
    s.chain_valid = 0;
    s.invalid_cause = "an abort";
    s.void_flag = 1;
    s.void_known = 1;
    if (s.is_open()) begin
      hit("pattern aborted");
      s.aborts = saturate16(s.aborts + 1);
    end else if (s.state == PatIdle) begin
      hit("abort with no pattern open");
    end
    s.state = PatSkip;
    s.clear_pending();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Control packets

  function void selection(int first_mask_word, bit all, ref bit selected[MaxEp]);
    for (int e = 0; e < MaxEp; e++) selected[e] = 0;
    for (int e = 0; e < num_ep; e++) begin
      selected[e] = all ? 1 : packet[1+first_mask_word+e/32][e%32];
    end
  endfunction

  function void cfg_packet();
    bit all;
    bit [7:0] address;
    bit [15:0] value;
    bit selected[MaxEp];
    int missed;
    bit [7:0] first_missed;
    ctm_exp rsp;
    bit missed_before[MaxEp];
    all = packet[1][31];
    address = packet[1][7:0];
    value = packet[2][15:0];
    selection(2, all, selected);
    missed = 0;
    first_missed = 8'hFF;
    for (int e = 0; e < num_ep; e++) missed_before[e] = ep[e].missed;
    for (int e = 0; e < num_ep; e++) begin
      ctm_ep_model s;
      s = ep[e];

      // Every CFG packet rewrites the missed flag, whatever it selects
      s.missed = 0;
      if (!selected[e]) continue;
      if (address <= RegClear) begin
        if (s.down) begin
          missed++;
          if (first_missed == 8'hFF) first_missed = e;
          s.missed = 1;
          drop_unknown(e);
          if (address == RegClear && s.stop_window) begin
            hit("CLEAR while a stopped domain may be up");
            s.clear_open = 1;
          end
          continue;
        end
        if (address == RegClear) begin
          s.clear_results();
          s.clear_open = 0;

          // A miss that the network side has not counted yet may land after the clear
          s.missed_low  = 0;
          s.missed_high = s.misses_after.size();
          if (s.misses_after.size() != 0) hit("CLEAR ahead of an uncounted missed check");
        end else begin
          if (address == RegTileCtl && value != s.common[address]) begin
            s.pulses_at_ctl = s.pulses;
            s.pulses_at_ctl_known = s.pulses_known;
            s.pulses_at_ctl_slack = s.pulses_slack;
          end
          s.common[address] = value;
          if (address == RegTileCtl) begin
            s.captures_at_ctl = s.captures;
            s.ctl_slack = s.captures_slack;
            s.ctl_written = 1;
          end
        end
      end else if (address >= RegEpGroup && address <= RegEpTimeout) begin
        if (address != RegEpTimeout) begin
          if (s.is_open() && !s.down) hit("group register write during a pattern");
          abort(e);
        end
        case (address)
          RegEpGroup: begin
            s.member   = value[4];
            s.group_id = value[3:0];
          end
          RegEpShape: begin
            s.divider = value[15:8] == 0 ? 1 : value[15:8];
            s.mode = value[6:5];
            s.compare = s.mode == ModeCompare;
            s.chains  = value[4:0] == 0 ? 1 : (value[4:0] > 16 ? 16 : value[4:0]);
          end
          RegEpLength: s.length = value == 0 ? 1 : value;
          default: s.timeout = value;
        endcase
      end
    end
    // The specification does not say when a status answer takes the missed flag, so an answer
    // still owed may show this packet's flag instead of the one before it
    for (int e = 0; e < num_ep; e++) begin
      if (ep[e].missed == missed_before[e]) continue;
      foreach (ep_q[e][i]) begin
        if (ep_q[e][i].kind != RspStatus) continue;
        ep_q[e][i].care[0][2] = 1'b0;
        if (ep_q[e][i].alternative != null) ep_q[e][i].alternative.care[0][2] = 1'b0;
      end
    end

    rsp = new(RspCfgDone, RootId, $sformatf("CFG_DONE reg 'h%02h", address));
    rsp.sequence_number = write_tag;
    rsp.code = missed == 0 ? 0 : 1;
    hit(missed == 0 ? "CFG_DONE complete" : "CFG_DONE incomplete");
    rsp.add({8'h00, address, first_missed, 8'(missed)});
    root_q.push_back(rsp);
    last_cfg_valid = 1;
    last_cfg_complete = missed == 0;
    last_first_missed = first_missed;
    last_missed_count = 8'(missed);
    write_tag = (write_tag + 1) % 65536;
    cfg_packets++;
  endfunction

  function void launch_packet();
    int pulses;
    bit [15:0] groups;
    pulses = packet[1][17:16];
    groups = packet[1][15:0];
    for (int e = 0; e < num_ep; e++) begin
      ctm_ep_model s;
      s = ep[e];
      if (!s.member || !groups[s.group_id]) continue;
      if (s.down) begin
        drop_unknown(e);
        continue;
      end
      launch(e, pulses);
    end
  endfunction

  function void launch(int e, int pulses);
    ctm_ep_model s;
    s = ep[e];
    case (s.state)
      PatLoaded: begin
        hit($sformatf("capture with %0d pulses", pulses));
        s.launches++;
        s.captures++;
        s.chain_valid = 1;
        s.state = PatIdle;
        s.captured_pulses = 0;
        if (s.stimulus_ok && s.chain_known && patterns.has(
                s.chains, s.tile_length, s.pattern, pulses
            )) begin
          for (int c = 0; c < s.tile_chains; c++) begin
            s.chain[c] = patterns.get(s.chains, s.tile_length, s.pattern, pulses, c);
          end
          if (s.fault_en) s.chain[s.fault_chain][s.fault_flop] = s.fault_value;
          else s.captured_pulses = pulses;
        end else begin
          s.chain_known = 0;
        end
      end

      // A launch of a pattern not completely loaded closes it and captures anyway
      PatLoading: begin
        hit("capture of a pattern not completely loaded");
        blind_capture(s, "a launch of an incomplete pattern");
        s.chain_known = 0;
        s.state = PatIdle;
      end

      // With no pattern open the chains take further pulses on what they hold
      PatIdle: begin
        hit("capture with no pattern open");
        blind_capture(s, "a launch with no pattern open");
        if (s.captured_pulses > 0 && s.chain_known && !s.fault_en &&
            patterns.has(s.chains, s.tile_length, s.pattern, s.captured_pulses + pulses)) begin
          s.captured_pulses += pulses;
          for (int c = 0; c < s.tile_chains; c++) begin
            s.chain[c] = patterns.get(s.chains, s.tile_length, s.pattern, s.captured_pulses, c);
          end
          hit("capture on a captured pattern");
        end else begin
          s.chain_known = 0;
        end
      end
      default: hit("launch skipped");
    endcase
  endfunction

  // Capture that validates nothing and counts no abort
  function void blind_capture(ctm_ep_model s, string cause);
    s.launches++;
    s.captures++;
    s.chain_valid = 0;
    s.invalid_cause = cause;
  endfunction

  function void unload_packet();
    int e;
    int cycles;
    ctm_ep_model s;
    ctm_exp rsp;
    bit [31:0] value;
    bit [31:0] mask;
    int filled;
    e = packet[1][23:16];
    cycles = packet[1][15:0];
    if (e >= num_ep) return;
    s = ep[e];
    if (s.down) begin
      drop_unknown(e);
      return;
    end

    // Shift nothing and answer nothing for zero cycles
    if (cycles == 0) return;

    // Abort an open pattern first, as a discarded packet does. The group's further data and its
    // LAUNCH are then skipped, so the chains keep what the unload leaves in them.
    if (s.is_open()) begin
      hit("unload inside an open pattern");
      abort(e);
    end
    rsp = new(RspUnload, e, $sformatf("UNLOAD_DATA of endpoint %0d", e));
    value = 0;
    mask = 0;
    filled = 0;
    for (int t = 0; t < cycles; t++) begin
      for (int c = 0; c < s.chains; c++) begin
        value[filled] = s.chain[c][s.tile_length-1];
        mask[filled]  = s.chain_known;
        filled++;
        if (filled == 32) begin
          rsp.add(value, mask);
          value  = 0;
          mask   = 0;
          filled = 0;
        end
      end
      for (int c = 0; c < s.tile_chains; c++) s.chain[c] = {s.chain[c][MaxLen-2:0], 1'b0};
    end
    if (filled != 0) rsp.add(value, mask | ~((32'd1 << filled) - 1));
    s.captured_pulses = 0;
    s.pulses += cycles;
    s.chain_valid = 0;
    s.invalid_cause = "an unload";
    s.unloads_open++;
    expect_answer(e, rsp);
  endfunction

  function void status_packet();
    bit all;
    bit root;
    bit [7:0] tag;
    bit selected[MaxEp];
    all  = packet[1][31];
    root = packet[1][30];
    tag  = packet[1][7:0];
    selection(1, all, selected);
    for (int e = 0; e < num_ep; e++) if (selected[e]) expect_answer(e, ep_status(e, tag));
    if (root) root_q.push_back(root_status(tag));
  endfunction

  // Queue an endpoint answer behind the launches sent to it so far
  function void expect_answer(int e, ctm_exp rsp);
    rsp.launches_ahead = ep[e].launches;
    rsp.captures_ahead = ep[e].captures;
    rsp.pulses_ahead = ep[e].pulses;
    rsp.signs_ahead = ep[e].signs_sent;
    ep[e].answers_sent++;
    ep_q[e].push_back(rsp);
  endfunction

  // Confirm the launches ahead of an answer, because the endpoint executes its commands in order
  function void answered(int e, ctm_exp rsp);
    ctm_ep_model s;
    s = ep[e];
    if (rsp.kind == RspUnload && s.unloads_open > 0) s.unloads_open--;
    if (rsp.launches_ahead > s.launches_confirmed) begin
      s.launches_confirmed = rsp.launches_ahead;
      s.captures_confirmed = rsp.captures_ahead;
    end
    if (rsp.pulses_ahead > s.pulses_confirmed) s.pulses_confirmed = rsp.pulses_ahead;

    s.answers_seen++;
    if (s.marker_held && s.answers_seen > s.marker_answers) s.marker_held = 0;
    if (s.commits_open != 0 && s.answers_seen > s.commit_answers) s.commits_open = 0;
    while (s.misses_after.size() != 0 && s.misses_after[0] <= s.answers_seen) begin
      void'(s.misses_after.pop_front());
    end

    // The SIGNs ahead of an answer have completed, so no domain loss can retire them now
    while (s.signs_open.size() != 0 && s.signs_open[0].serial <= rsp.signs_ahead) begin
      void'(s.signs_open.pop_front());
    end
  endfunction

  function ctm_exp ep_status(int e, bit [7:0] tag);
    ctm_ep_model s;
    ctm_exp rsp;
    bit [31:0] word0;
    bit [31:0] care0;
    bit first_ok;
    s = ep[e];

    // Predict the results with and without a commit that a flush may have dropped. Where another
    // open choice already needs the alternative, the results go unchecked in this answer.
    if (s.commit_choice && !s.down) begin
      ctm_exp dropped;
      s.commit_choice = 0;
      rsp = ep_status(e, tag);
      s.swap_committed();
      dropped = ep_status(e, tag);
      s.swap_committed();
      if (rsp.alternative == null && dropped.alternative == null) begin
        rsp.alternative = dropped;
        rsp.commit_choice = 1;
      end else begin
        bit known;
        known = s.results_known;
        s.results_known = 0;
        rsp = ep_status(e, tag);
        s.results_known = known;
      end
      s.commit_choice = 1;
      return rsp;
    end

    // Predict the missed count with and without a CLEAR that may have cleared it
    if (s.clear_open && !(s.maybe_down && !s.down)) begin
      s.clear_open = 0;
      rsp = ep_status(e, tag);
      s.missed_low -= s.stop_low;
      s.missed_high -= s.stop_high;
      rsp.alternative = ep_status(e, tag);
      s.missed_low += s.stop_low;
      s.missed_high += s.stop_high;
      s.clear_open = 1;
      rsp.clear_choice = 1;
      return rsp;
    end

    // The alternative already covers a domain coming up, so both missed counts go into one range
    if (s.maybe_down && !s.down) begin
      bit clear_open;
      int missed_low;
      clear_open = s.clear_open;
      missed_low = s.missed_low;
      if (clear_open) s.missed_low -= s.stop_low;
      s.clear_open = 0;
      s.maybe_down = 0;
      s.down = 1;
      rsp = ep_status(e, tag);
      s.down = 0;
      rsp.alternative = ep_status(e, tag);
      s.clear_open = clear_open;
      s.missed_low = missed_low;
      return rsp;
    end
    rsp = new(RspStatus, e, $sformatf("STATUS_RSP of endpoint %0d", e));
    rsp.sequence_number = tag;
    if (s.down) begin
      hit("domain-down status answer");
      rsp.code = 1;
      rsp.add({29'b0, s.missed, 2'b10}, {29'h1FFF_FFFF, s.missed_known, 2'b11});
      rsp.add(0);
      rsp.add(0);
      rsp.add(0);
      rsp.add({16'h0, 16'(s.dropped)}, {16'hFFFF, s.dropped_known ? 16'hFFFF : 16'h0});
      add_dropped(rsp, s);
      add_count(rsp, 4, 16, 16, s.missed_low, s.missed_high);
      return rsp;
    end
    rsp.code = 0;
    first_ok = s.results_known && s.first_known;
    word0 = {
      16'(s.fail_count),
      8'h0,
      1'b0,
      s.void_flag,
      s.first_is_sign,
      s.is_open(),
      s.chain_valid,
      s.missed,
      1'b0,
      s.fail
    };
    care0 = {
      {16{s.results_known}},
      8'hFF,
      1'b1,
      s.void_known,
      first_ok,
      1'b1,
      s.chain_valid_known,
      s.missed_known,
      1'b1,
      first_ok
    };
    rsp.add(word0, care0);
    add_count(rsp, 0, 8, 8, s.void_low, s.void_high);
    if (s.fail) rsp.add({16'(s.first_cycle), s.first_pattern}, first_ok ? '1 : '0);
    else rsp.add(0, first_ok ? '1 : '0);
    rsp.add({16'h0, 12'h0, s.fail ? 4'(s.first_channel) : 4'h0}, {
            stalls_zero ? 16'hFFFF : 16'h0, 12'hFFF, first_ok ? 4'hF : 4'h0});
    add_count(rsp, 2, 8, 8, s.failing_low, s.failing_high);
    rsp.add({16'(s.unchecked), 16'(s.aborts)}, {
            s.unchecked_known ? 16'hFFFF : 16'h0, s.aborts_known ? 16'hFFFF : 16'h0});
    rsp.add({16'h0, 16'(s.dropped)}, {16'hFFFF, s.dropped_known ? 16'hFFFF : 16'h0});
    add_dropped(rsp, s);
    add_count(rsp, 4, 16, 16, s.missed_low, s.missed_high);
    return rsp;
  endfunction

  // Check the dropped count against its range while a SIGN may have been dropped after a reset
  function void add_dropped(ctm_exp rsp, ctm_ep_model s);
    if (!s.dropped_known || s.dropped_slack == 0) return;
    rsp.add_field(4, 0, 16, s.dropped, saturate16(s.dropped + s.dropped_slack));
    rsp.dropped_choice = 1;
  endfunction

  // Take what an endpoint answer that agreed with its prediction shows about the open choices
  function void answer_seen(ctm_exp expected, ctm_rsp rsp);
    ctm_ep_model s;
    bit kept;
    bit cleared;
    int value;
    s = ep[rsp.source];

    // Close the window of a stopped clock at the first domain-down answer
    if ((rsp.kind == RspStatus && rsp.code == 1) || (rsp.kind == RspSign && rsp.code == SignDown))
      s.stop_window = 0;

    // Settle a CLEAR that may have run at a stopped domain
    if (expected.clear_choice && s.clear_open) begin
      kept = expected.agrees(rsp);
      cleared = expected.alternative.agrees(rsp);
      if (kept != cleared) begin
        hit(cleared ? "CLEAR ran at a stopped domain" : "CLEAR missed at a stopped domain");
        s.clear_open = 0;
        if (cleared) begin
          s.missed_low -= s.stop_low;
          s.missed_high -= s.stop_high;
        end
        foreach (ep_q[rsp.source][i]) begin
          ctm_exp other;
          other = ep_q[rsp.source][i];
          if (!other.clear_choice) continue;
          if (cleared) other.take_alternative();
          else other.alternative = null;
          other.clear_choice = 0;
        end
      end
    end

    // Settle a commit that a flush may have dropped
    if (expected.commit_choice && s.commit_choice) begin
      kept = expected.agrees(rsp);
      cleared = expected.alternative.agrees(rsp);
      if (kept != cleared) begin
        hit(kept ? "commit kept by a flush inside the bound" :
                   "commit dropped by a flush inside the bound");
        if (cleared) s.swap_committed();
        s.commit_choice = 0;
        foreach (ep_q[rsp.source][i]) begin
          ctm_exp other;
          other = ep_q[rsp.source][i];
          if (!other.commit_choice) continue;
          if (cleared) other.take_alternative();
          else other.alternative = null;
          other.commit_choice = 0;
        end
      end
    end

    // Settle the dropped count
    if (expected.dropped_choice && s.dropped_known && s.dropped_slack != 0) begin
      value = rsp.data[4][15:0];
      if (value != s.dropped) hit("SIGN dropped after a core reset");
      s.dropped = value;
      s.dropped_slack = 0;
      foreach (ep_q[rsp.source][i]) begin
        if (ep_q[rsp.source][i].dropped_choice) ep_q[rsp.source][i].set_field(4, 0, value);
        if (ep_q[rsp.source][i].alternative != null)
          ep_q[rsp.source][i].alternative.set_field(4, 0, value);
      end
    end
  endfunction

  // A count field, exact when its range holds one value
  function void add_count(ctm_exp rsp, int word, int lsb, int width, int low, int high);
    int limit;
    limit = (1 << width) - 1;
    if (low < 0) low = 0;
    if (low > limit) low = limit;
    if (high > limit) high = limit;
    if (low == high) begin
      rsp.data[word] |= 32'(low) << lsb;
    end else begin
      rsp.add_field(word, lsb, width, low, high);
    end
  endfunction

  function ctm_exp root_status(bit [7:0] tag);
    ctm_exp rsp;
    rsp = new(RspStatus, RootId, "STATUS_RSP of the root");
    rsp.sequence_number = tag;
    rsp.code = 0;
    rsp.add({16'(link_errors), 16'(packet_errors)});
    rsp.add({16'(header_errors), 16'(lost)}, {16'hFFFF, lost_known ? 16'hFFFF : 16'h0});
    rsp.add({16'h0, 8'h0, 8'(write_tag - 1)}, {16'hFFFF, 8'h00, last_cfg_valid ? 8'hFF : 8'h00});
    rsp.add({15'h0, last_cfg_complete, last_first_missed, last_missed_count},
            last_cfg_valid ? '1 : 32'hFFFE_0000);

    // Words after the CRC word may also be counted by the time the answer is formed
    rsp.add(32'(accepted), 32'h0);
    if (accepted_known) begin
      rsp.range_word = 4;
      rsp.range_low = accepted;
      rsp.range_stream = stream_position;
    end
    return rsp;
  endfunction

  // Run the operations of a WRAP packet on the endpoint's wrapper and predict its WRAP_DATA
  function void wrap_packet();
    int length;
    int e;
    int position;
    ctm_ep_model s;
    ctm_wrap_model w;
    ctm_exp rsp;
    int wrck_run;
    length = packet[0][15:0];
    e = packet[1][7:0];
    wrck_run = 0;
    wrap_bits.delete();
    wrap_known.delete();
    if (e >= num_ep) begin
      hit("WRAP beyond the last endpoint");
      return;
    end
    s = ep[e];
    w = s.wrap;
    rsp = new(RspWrap, e, $sformatf("WRAP_DATA of endpoint %0d", e));
    rsp.code = 1;
    rsp.wrap = w;
    if (s.down) begin
      hit("WRAP to a down domain");
      rsp.code = 3;
      rsp.down_only = 1;
      drop_unknown(e);
      w.outstanding++;
      expect_answer(e, rsp);
      return;
    end
    if (s.maybe_down) begin
      rsp.down_ok = 1;
      rsp.wrap_before = w.copy();
    end
    hit("WRAP packet");
    if (s.maybe_down || !s.pulses_known || s.pulses_slack != 0) wrap_order_hold[e] = 1;
    position = 2;
    while (position <= length) begin
      bit [31:0] op;
      int bits;
      op = packet[position];
      position++;
      bits = op[15:0];

      // Count the WRCK pulses of the run, which a RESET ends
      case (op[31:28])
        WopWir, WopWdr: wrck_run += bits;
        WopUpdate, WopCapture, WopTransfer: wrck_run++;
        WopReset: wrap_order_push(e, wrck_run);
        default: ;
      endcase

      case (op[31:28])
        WopReset: begin
          hit("wrapper RESET");
          w.reset_wrapper();
        end
        WopWir, WopWdr: begin
          bit data[$];
          bit out[$];
          bit known[$];
          bit [31:0] value;
          bit [31:0] care;
          bit [127:0] recorded;
          bit [127:0] recorded_known;
          for (int b = 0; b < bits; b++) begin
            int index;
            index = position + b / 32;
            data.push_back(index <= length ? packet[index][b%32] : 1'b0);
          end
          if (position + (bits + 31) / 32 > length + 1) hit("WRAP data cut by the packet end");
          position += (bits + 31) / 32;
          w.wrstn = 1;
          w.shift(op[31:28] == WopWir, data, out, known);
          if (bits > 1000) hit("wrapper shift over 1000 bits");
          value = 0;
          care = 0;
          recorded = 0;
          recorded_known = 0;
          foreach (out[b]) begin
            value[b%32] = out[b];
            care[b%32]  = known[b];
            if (b < 128) begin
              recorded[b] = out[b];
              recorded_known[b] = known[b];
            end
            if (b % 32 == 31 || b == out.size() - 1) begin
              rsp.add(value, care);
              value = 0;
              care  = 0;
            end
          end
          wrap_bits.push_back(recorded);
          wrap_known.push_back(recorded_known);
        end
        WopUpdate: begin
          w.wrstn = 1;
          w.do_update(op[16]);
          if (op[16]) hit($sformatf("wrapper instruction %0d", w.wir));
        end
        WopCapture: begin
          w.wrstn = 1;
          w.do_capture(op[16]);
        end
        WopTransfer: begin
          w.wrstn = 1;
          w.do_transfer();
        end
        default: hit("skipped wrapper operation code");
      endcase
    end
    wrap_order_push(e, wrck_run);
    w.outstanding++;
    w.serial++;
    rsp.wrap_serial = w.serial;
    expect_answer(e, rsp);
  endfunction

  // Record a run of WRCK pulses with the scan pulses ordered ahead of it
  function void wrap_order_push(int e, ref int wrck_run);
    if (wrck_run > 0) begin
      wrap_scan_before[e].push_back(ep[e].pulses);
      wrap_wrck_count[e].push_back(wrck_run);
    end
    wrck_run = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Signatures

  function void sign_packet();
    bit check;
    bit report;
    bit [15:0] groups;
    bit [15:0] id;
    bit [31:0] expected;
    check = packet[1][31];
    report = packet[1][30];
    groups = packet[1][15:0];
    id = packet[2][15:0];
    expected = packet[3];
    hit($sformatf("SIGN with CHECK %0d and REPORT %0d", check, report));
    for (int e = 0; e < num_ep; e++) begin
      ctm_ep_model s;
      ctm_sign_record record;
      s = ep[e];
      if (!s.member || !groups[s.group_id]) continue;

      // A down domain drops the SIGN. The network side counts the miss and answers it.
      if (s.down) begin
        if (!check && !report) begin
          drop_unknown(e);
          continue;
        end
        hit("SIGN at a down domain");
        if (check) begin
          s.missed_low  = saturate16(s.missed_low + 1);
          s.missed_high = saturate16(s.missed_high + 1);
          widen_missed(e, 1);
          if (s.answers_sent > s.answers_seen) s.misses_after.push_back(s.answers_sent);
        end
        if (report) expect_answer(e, sign_down_answer(e, id));
        continue;
      end
      record = execute_sign(e, check, report, id, expected);

      // A domain that may still be coming back up may drop the SIGN instead
      if (s.maybe_down) begin
        hit("SIGN while the domain may be coming up");
        if (!check && !report) drop_unknown(e);
        else retire(e, record);
        s.misr_known = 0;
        s.void_known = 0;
      end
    end
  endfunction

  function ctm_exp sign_down_answer(int e, bit [15:0] id);
    ctm_exp rsp;
    rsp = new(RspSign, e, $sformatf("SIGN_RSP %0d of endpoint %0d, domain down", id, e));
    rsp.sequence_number = id;
    rsp.code = SignDown;
    rsp.add(0);
    return rsp;
  endfunction

  // Close the interval at an up endpoint, count the check and predict the answer
  function ctm_sign_record execute_sign(int e, bit check, bit report, bit [15:0] id,
                                        bit [31:0] expected);
    ctm_ep_model s;
    ctm_sign_record record;
    ctm_exp rsp;
    bit [31:0] value;
    bit value_known;
    bit void_now;
    bit void_unknown;
    bit sure;
    s = ep[e];
    value = s.misr;
    value_known = s.misr_known;
    void_now = s.void_flag;
    void_unknown = !s.void_known;
    s.misr = 0;
    s.misr_known = 1;
    s.void_flag = 0;
    s.void_known = 1;

    record = new();
    s.signs_sent++;
    record.serial = s.signs_sent;
    record.check = check;
    record.report = report;
    if (!check && !report) begin
      s.signs_open.push_back(record);
      return record;
    end
    record.counted = check;
    record.fail_before = s.fail;
    if (check) begin
      record.could_void = void_now || void_unknown;
      if (!(void_now && !void_unknown)) begin
        record.could_pass = !value_known || value == expected;
        record.could_fail = !value_known || value != expected;
      end
      sure = record.could_pass + record.could_fail + record.could_void == 1;
      if (record.could_void) begin
        hit(sure ? "SIGN check void" : "SIGN check possibly void");
        s.void_high = s.void_high + 1;
        if (sure) s.void_low = s.void_low + 1;
      end
      if (record.could_pass) hit("SIGN check passed");
      if (record.could_fail) begin
        hit(sure ? "SIGN check failed" : "SIGN check possibly failed");
        s.failing_high = s.failing_high + 1;
        if (sure) begin
          s.failing_low = s.failing_low + 1;
          if (!s.fail) begin
            s.first_pattern = id;
            s.first_cycle = 0;
            s.first_channel = 0;
            s.first_is_sign = 1;
          end
          s.fail = 1;
        end else if (!s.fail) begin
          s.first_known = 0;
        end
      end
    end
    s.signs_open.push_back(record);

    if (report) begin
      rsp = new(RspSign, e, $sformatf("SIGN_RSP %0d of endpoint %0d", id, e));
      rsp.sequence_number = id;
      rsp.sign_answer = 1;
      if (check) begin
        rsp.code = record.could_pass ? SignPass : (record.could_fail ? SignFail : SignVoid);
        if (record.could_pass && record.could_fail) rsp.codes.push_back(SignFail);
        if (rsp.code != SignVoid && record.could_void) rsp.codes.push_back(SignVoid);
      end else begin
        rsp.code = void_now && !void_unknown ? SignVoid : SignUnchecked;
        if (void_unknown) rsp.codes.push_back(SignVoid);
      end
      rsp.add(value, value_known ? '1 : '0);
      expect_answer(e, rsp);
    end
    return record;
  endfunction

  // The SIGN of RECORD may have been dropped or retired instead of executed: its check may not
  // have counted, it may count a missed check, and its answer may be the domain-down one
  function void retire(int e, ctm_sign_record record, bit network_alive = 1);
    ctm_ep_model s;
    bit sure;
    s = ep[e];
    if (!record.check && !record.report) return;
    sure = record.could_pass + record.could_fail + record.could_void == 1;
    if (record.counted) begin
      if (record.could_void && sure) s.void_low--;
      if (record.could_fail && sure) s.failing_low--;
      if (record.could_fail && !record.fail_before) s.first_known = 0;
    end
    if (!network_alive) return;
    if (record.check) begin
      s.missed_high = saturate16(s.missed_high + 1);
      widen_missed(e, 1);
      if (s.answers_sent > s.answers_seen) s.misses_after.push_back(s.answers_sent);
    end
    foreach (ep_q[e][i]) begin
      if (ep_q[e][i].kind == RspSign && ep_q[e][i].signs_ahead == record.serial &&
          ep_q[e][i].alternative == null) begin
        ep_q[e][i].alternative = sign_down_answer(e, ep_q[e][i].sequence_number);
      end
    end
  endfunction

  // A flush retires every SIGN that no answer has confirmed
  function void retire_open(int e, bit network_alive);
    ctm_ep_model s;
    s = ep[e];
    foreach (s.signs_open[i]) begin
      if (s.signs_open[i].check || s.signs_open[i].report) begin
        hit("SIGN outstanding at a flush");
        break;
      end
    end
    foreach (s.signs_open[i]) retire(e, s.signs_open[i], network_alive);
    s.signs_open.delete();
  endfunction

  // Put noise on the masked scan-out bits of the next pulse
  function void add_noise(ctm_ep_model s, bit [15:0] masked);
    bit [15:0] value;
    if (!s.noise || !s.pulses_known || s.pulses_slack != 0 || masked == 0) return;
    noise_seed ^= noise_seed << 13;
    noise_seed ^= noise_seed >> 17;
    noise_seed ^= noise_seed << 5;
    value = 16'(noise_seed) & masked;
    if (value != 0) begin
      noise_bits[s.id][s.pulses] = value;
      hit("noise on masked scan-out bits");
    end
  endfunction

  function void set_noise(int e, bit enable);
    ep[e].noise = enable;
    if (!enable) noise_bits[e].delete();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Shift packets

  // Expand an RLSHIFT with the model's own decoder, in ctm_rl_model.svh
  extern function void rl_shift_packet(bit complete, bit crc_good);

  // Slice a SHIFT packet, complete or cut short, and close it with its END verdict
  function void shift_packet(bit complete, bit good);
    int groups;
    int length;
    int payload;
    int width[8];
    int words[8];
    int offset[8];
    int sent[8];
    bit start[8];
    bit [3:0] id[8];
    bit [15:0] pattern_id[8];
    int frame;
    bit sane;
    bit [31:0] group_words[8][$];
    int group_length[8];
    int declared;
    bit partial_start;
    groups   = packet[0][19:16];
    declared = groups;
    length   = packet[0][15:0];
    hit($sformatf("SHIFT packet with %0d groups", groups));
    payload = complete ? length : packet.size() - 1;
    frame = 0;
    sane = 1;
    partial_start = 0;
    for (int k = 0; k < groups; k++) begin
      bit [31:0] d0;
      bit [31:0] d1;

      // A cut inside the descriptors leaves the rest of them unread, and no frame word arrives
      if (1 + 2 * k + 1 >= packet.size()) begin
        if (1 + 2 * k < packet.size()) partial_start = packet[1+2*k][7];
        groups = k;
        break;
      end
      d0 = packet[1+2*k];
      d1 = packet[2+2*k];
      words[k] = d0[31:16];
      width[k] = d0[15:8];
      start[k] = d0[7];
      id[k] = d0[3:0];
      pattern_id[k] = d1[15:0];
      offset[k] = frame;
      frame += width[k];
      sent[k] = 0;
      if (width[k] == 0) sane = 0;
    end
    if (!sane) begin
      note("SHIFT packet with a zero frame width, endpoint state unknown");
      for (int e = 0; e < num_ep; e++) begin
        ep[e].results_known   = 0;
        ep[e].chain_known     = 0;
        ep[e].pulses_known    = 0;
        ep[e].aborts_known    = 0;
        ep[e].unchecked_known = 0;
        ep[e].misr_known      = 0;
        noise_bits[e].delete();
      end
    end else if (groups > 0) begin
      for (int i = 0; i < payload - 2 * declared; i++) begin
        int slot;
        slot = i % frame;
        for (int k = 0; k < groups; k++) begin
          if (slot >= offset[k] && slot < offset[k] + width[k]) begin
            if (sent[k] < words[k]) group_words[k].push_back(packet[1+2*declared+i]);
            sent[k]++;
          end
        end
      end
      for (int e = 0; e < num_ep; e++) begin
        ctm_ep_model s;
        int listed;
        s = ep[e];
        if (!s.member) continue;
        listed = 0;
        for (int k = 0; k < groups; k++) begin
          if (id[k] != s.group_id) continue;
          listed++;
          group_length[k] = s.length;
          if (s.down) begin
            drop_unknown(e);
            continue;
          end

          // A pattern starts with its group's first word, so a start whose group has no word in
          // the packet, listed with none or cut off before it, opens none
          if (listed == 1 && (!start[k] || group_words[k].size() != 0)) begin
            feed(e, start[k], pattern_id[k], group_words[k]);
          end
        end

        // Only a corrupted descriptor lists a group twice, and the specification does not say which
        // of the two the endpoint follows
        if (listed > 1 && !s.down) begin
          note($sformatf("endpoint %0d: its group is listed twice in one SHIFT packet", e));
          s.results_known = 0;
          s.chain_known = 0;
          s.pulses_known = 0;
          s.aborts_known = 0;
          s.unchecked_known = 0;
          s.misr_known = 0;
          noise_bits[e].delete();
        end
      end

      // Note groups in one packet whose lengths differ by one
      for (int k = 0; k < groups; k++) begin
        for (int j = k + 1; j < groups; j++) begin
          if (group_length[k] > 0 && group_length[j] > 0 &&
              (group_length[k] - group_length[j] == 1 || group_length[j] - group_length[k] == 1))
            hit("groups whose lengths differ by one in one packet");
        end
      end
    end

    // Note pattern starts cut off before their first word or listed with none
    if (complete) begin
      for (int k = 0; k < groups; k++) begin
        if (start[k] && words[k] == 0) hit("pattern start with no words");
      end
    end else begin
      bit cut_start;
      cut_start = partial_start;
      for (int k = 0; k < groups; k++) if (start[k] && group_words[k].size() == 0) cut_start = 1;
      if (cut_start) hit("SHIFT packet cut before the data of a starting group");
    end

    // END marker
    every_end_dropped();
    for (int e = 0; e < num_ep; e++) begin
      if (!complete) break;
      if (good) commit(e);
      else abort(e);
    end
  endfunction

  function void feed(int e, bit start, bit [15:0] pattern_id, const ref bit [31:0] words[$]);
    ctm_ep_model s;
    bit void_set;
    s = ep[e];
    if (start) begin
      s.start_cut = reset_cut;
      hold_marker(s);
      if (s.is_open()) begin
        note($sformatf("endpoint %0d started a pattern while one was open", e));
        s.results_known = 0;
      end
      s.state = PatLoading;
      s.pattern = pattern_id;
      s.pattern_packets = 0;
      s.cycle = 0;
      if (s.length <= 3) hit($sformatf("chain length %0d", s.length));
      s.buffered = 0;
      s.suppress = !s.chain_valid;
      s.stimulus_ok = patterns.has(s.chains, s.tile_length, pattern_id, 0) &&
          s.chains == s.tile_chains && s.length == s.tile_length;
      if (s.stimulus_ok) begin
        for (int c = 0; c < s.chains; c++) begin
          s.loaded[c] = patterns.get(s.chains, s.tile_length, pattern_id, 0, c);
        end
      end
      if (s.suppress && (s.compare || s.sign_mode())) begin
        s.unchecked = saturate16(s.unchecked + 1);
        hit("unchecked load");
        hit({"unchecked load after ", s.invalid_cause});
      end

      // A signature load that starts without a captured response is not compacted and voids,
      // whatever an earlier SIGN that may have been dropped left in the flag
      void_set = s.void_flag && s.void_known;
      s.compact = s.sign_mode() && !s.suppress;
      if (s.sign_mode() && s.suppress) begin
        if (!s.void_known) hit("void flag made known by a load not compacted");
        s.void_flag  = 1;
        s.void_known = 1;
        hit({"signature load not compacted after ", s.invalid_cause});
      end

      // With chain-valid unknown the load may be compacted instead, which keeps the flag
      if (!s.chain_valid_known) begin
        s.results_known = 0;
        if (s.sign_mode()) begin
          s.misr_known = 0;
          s.void_known = void_set;
        end
      end
      if (s.come_up_pending) s.come_up_pending = 0;
    end
    if (s.state != PatLoading) return;
    if (!start) hit("pattern continued in a later packet");
    s.pattern_packets++;
    if (s.pattern_packets == 3) hit("pattern over three packets");
    foreach (words[i]) begin
      s.buffer[s.buffered+:32] = words[i];
      s.buffered += 32;
      while (s.state == PatLoading && s.buffered >= s.bits_per_cycle()) begin
        shift_cycle(s);
        s.buffer = s.buffer >> s.bits_per_cycle();
        s.buffered -= s.bits_per_cycle();
        if (s.cycle == s.length) begin
          s.state = PatLoaded;
          s.buffered = 0;
        end
      end
      if (s.state != PatLoading) break;
    end
  endfunction

  function void shift_cycle(ctm_ep_model s);
    int n;
    int t;
    n = s.chains;
    t = s.cycle;
    if (s.compare && !s.suppress) begin
      for (int c = 0; c < n; c++) begin
        bit observed;
        bit expected;
        bit mask;
        observed = s.chain[c][s.tile_length-1];
        expected = s.buffer[n+c];
        mask = s.buffer[2*n+c];
        if (!mask) continue;
        if (!s.chain_known) begin
          s.results_known = 0;
          continue;
        end
        if (observed != expected) begin
          if (!s.pending_fail) begin
            s.pending_pattern = s.pattern;
            s.pending_cycle   = t;
            s.pending_channel = c;
          end
          s.pending_fail = 1;
          s.pending_count++;
        end
      end
    end

    // Step the MISR with the chains that enter, and put noise on those that do not
    if (s.sign_mode()) begin
      bit [15:0] entered;
      bit [15:0] masked;
      entered = 0;
      masked  = 0;
      for (int c = 0; c < n; c++) begin
        bit observed;
        bit mask;
        observed = s.chain[c][s.tile_length-1];
        mask = s.mode == ModeSignUnmasked ? 1'b1 : s.buffer[n+c];
        entered[c] = observed & mask;
        masked[c] = !mask;
      end

      // Chains at and above the chain count never enter, so signature mode puts noise on them too
      for (int c = n; c < s.tile_chains; c++) masked[c] = s.mode == ModeSign;
      if (s.compact) begin
        if (!s.chain_known) s.misr_known = 0;
        s.misr = misr_step(s.misr, entered);
      end
      add_noise(s, masked);
    end else if (s.compare) begin
      bit [15:0] masked;
      masked = 0;
      for (int c = 0; c < n; c++) masked[c] = !s.buffer[2*n+c];
      for (int c = n; c < s.tile_chains; c++) masked[c] = 1'b1;
      add_noise(s, masked);
    end

    // Shift the tile chains and remember the loaded stimulus
    for (int c = 0; c < s.tile_chains; c++) begin
      bit stimulus;
      stimulus   = c < n ? s.buffer[c] : 1'b0;
      s.chain[c] = {s.chain[c][MaxLen-2:0], stimulus};
    end
    if (s.stimulus_ok) begin
      for (int c = 0; c < n; c++)
      if (s.buffer[c] != s.loaded[c][s.tile_length-1-t]) s.stimulus_ok = 0;
    end
    if (t == s.length - 1 && s.length >= s.tile_length) s.chain_known = 1;
    s.captured_pulses = 0;
    s.pulses++;
    s.cycle++;
  endfunction

  function void commit(int e);
    ctm_ep_model s;
    s = ep[e];
    if (s.down) return;
    if (s.pending_fail) begin
      hit("committed fail");
      if (s.commit_choice) begin
        note($sformatf("endpoint %0d: commit behind one that a flush may have dropped", e));
        s.results_known = 0;
        s.commit_choice = 0;
      end
      if (s.commits_open == 0) s.save_committed();
      s.commits_open++;
      s.commit_answers = s.answers_sent;
      if (!s.fail) begin
        s.first_pattern = s.pending_pattern;
        s.first_cycle   = s.pending_cycle;
        s.first_channel = s.pending_channel;
      end
      s.fail = 1;
      s.fail_count = saturate16(s.fail_count + s.pending_count);
    end
    s.clear_pending();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Resets and domains

  function void net_reset();
    // Slice the words of a cut SHIFT packet that were presented before the reset. The reset
    // clears the fabric and the queues, so any of them may never reach a core side.
    reset_cut = 1;
    if (in_packet && packet[0][31:28] == PktShift && length_fits(packet[0])) shift_packet(0, 0);
    if (in_packet && packet[0][31:28] == PktRlshift && length_fits(packet[0])) begin
      rl_shift_packet(0, 0);
    end
    reset_cut = 0;
    reset_root();
    accepted_known = 0;
    for (int e = 0; e < num_ep; e++) begin
      ctm_ep_model s;
      s = ep[e];

      // A pattern start of the cut packet counts an unchecked load and an abort only if the core
      // side took it before the reset, and no port shows whether it did
      if (!s.down && s.start_cut && s.is_open()) begin
        hit("network reset behind a pattern start of the cut packet");
        s.aborts_known = 0;
        s.unchecked_known = 0;
      end
      s.start_cut = 0;
      if (!s.down && s.is_open()) s.aborts = saturate16(s.aborts + 1);
      s.state = PatSkip;

      // An endpoint may still hold a launch that no answer has confirmed. The reset then drops it
      // with the queue, so that pattern is aborted instead of captured.
      if (!s.down && s.launches != s.launches_confirmed) begin
        hit("network reset behind an unconfirmed launch");
        s.aborts_known = 0;
        s.captures_slack += s.captures - s.captures_confirmed;
      end

      // A network reset drops a pattern start or abort still queued behind a held first pulse, so
      // the abort and unchecked counts of those markers may be missing. How long the hold keeps
      // them is left open, so the model accepts the counts with or without them.
      if (!s.down && s.marker_held) begin
        hit("network reset behind a held first pulse");
        s.aborts_known = 0;
        s.unchecked_known = 0;
      end

      // Commands queued behind a launch, a WRAP or an unload that was still running may have been
      // dropped with the queue, so the pattern starts and END verdicts among them may not have run
      if (!s.down && (s.launches != s.launches_confirmed || s.wrap.outstanding > 0 ||
                      s.unloads_open > 0)) begin
        s.aborts_known = 0;
        s.unchecked_known = 0;
        s.results_known = 0;
      end
      s.unloads_open = 0;
      s.launches_confirmed = s.launches;
      s.captures_confirmed = s.captures;
      if (!s.down) flush_commits(e);
      s.clear_pending();
      s.chain_valid  = 0;
      s.invalid_cause = "a reset";

      // SIGNs taken from the queue execute and the rest are dropped, with no answer and no miss.
      // The flush voids the interval and leaves the MISR wherever shifting stopped.
      if (!s.down) retire_open(e, 0);
      s.signs_open.delete();
      s.void_flag = 1;
      s.void_known = 1;
      s.misr_known = 0;
      s.pulses_known = 0;
      noise_bits[e].delete();
      s.chain_known  = 0;
      s.reset_network();
      s.maybe_down = 1;
      wrap_order_hold[e] = 1;

      // A WRAP in flight may have stopped anywhere, and its answers are lost
      s.wrap.reset_wrapper();
      if (s.wrap.outstanding > 0) begin
        hit("WRAP lost to a network reset");
        s.wrap.core_known = 0;
      end
      s.wrap.outstanding = 0;
    end
  endfunction

  // A domain goes down, quiet when nothing was queued for it
  function void domain_down(int e, bit quiet);
    ctm_ep_model s;
    bit settled;
    s = ep[e];
    if (s.down) return;

    // A quiet domain whose launches and shift cycles are known to have executed counts exactly the
    // abort of its open pattern
    settled = timed_commits && quiet && s.launches == s.launches_confirmed &&
        s.pulses == s.pulses_confirmed && !s.marker_held && s.wrap.outstanding == 0 &&
        s.unloads_open == 0;
    if (settled && s.is_open()) begin
      hit("domain loss with a pattern open");
      s.aborts = saturate16(s.aborts + 1);
    end
    s.state = PatSkip;
    if (!quiet) begin
      s.results_known = 0;
      s.unchecked_known = 0;
      s.pulses_known = 0;
    end
    flush_commits(e);

    // Words still on their way when the domain goes down are dropped and counted, as many as have
    // not reached the queue by then
    if (!quiet || s.wrap.outstanding > 0) drop_unknown(e);
    if (!settled) s.aborts_known = 0;
    s.clear_pending();
    s.chain_valid = 0;
    s.chain_known = 0;
    s.marker_held = 0;
    retire_open(e, 1);
    s.void_flag = 1;
    s.void_known = 1;
    s.misr_known = 0;
    if (!quiet) noise_bits[e].delete();
    s.down = 1;
    wrap_order_hold[e] = 1;
    s.invalid_cause = "a domain loss";
    s.down_cause = "a stopped clock";

    // The flush resets the wrapper, and a WRAP in flight may end with a domain-down chunk
    s.wrap.reset_wrapper();
    if (s.wrap.outstanding > 0) s.wrap.core_known = 0;
    foreach (ep_q[e][i]) if (ep_q[e][i].kind == RspWrap) ep_q[e][i].down_ok = 1;
  endfunction

  // A stopped clock, which the endpoint finds only when its heartbeat timeout runs out
  function void clock_stop(int e, bit quiet);
    ctm_ep_model s;
    s = ep[e];
    if (s.down) return;
    if (!s.clear_open) begin
      s.stop_low  = s.missed_low;
      s.stop_high = s.missed_high;
      s.stop_window = 1;
    end
    domain_down(e, quiet);
  endfunction

  function void domain_up(int e);
    ctm_ep_model s;
    s = ep[e];
    s.down = 0;
    s.stop_window = 0;
    s.maybe_down = 1;
    s.come_up_pending = 1;
    s.state = PatSkip;
  endfunction

  function void core_reset(int e);
    ctm_ep_model s;
    s = ep[e];

    // Allow for the shift cycles and launches that the reset may flush from the queue. Only an
    // answer to a later command shows that they ran, and the ports give no earlier sign.
    if (s.pulses != s.pulses_confirmed) begin
      hit("core reset with shift data unconfirmed");
      s.pulses_slack += s.pulses - s.pulses_confirmed;
      s.pulses_confirmed = s.pulses;
      noise_bits[e].delete();
    end
    if (s.launches != s.launches_confirmed) begin
      hit("core reset behind an unconfirmed launch");
      s.captures_slack += s.captures - s.captures_confirmed;
      s.launches_confirmed = s.launches;
      s.captures_confirmed = s.captures;
    end
    // A SIGN without CHECK or REPORT that no answer has confirmed may reach the endpoint after the
    // reset has asserted and count one dropped command
    if (!s.down) begin
      foreach (s.signs_open[i]) begin
        if (s.signs_open[i].check || s.signs_open[i].report || !s.dropped_known) continue;
        hit("SIGN without flags ahead of a core reset");
        s.dropped_slack++;

        // Widen the status answers owed behind the SIGN, which take the count after it
        foreach (ep_q[e][j]) begin
          ctm_exp owed;
          owed = ep_q[e][j];
          if (owed.kind != RspStatus || owed.care.size() != 5) continue;
          if (owed.signs_ahead < s.signs_open[i].serial) continue;
          owed.widen(4, 0, 16, 1);
          owed.dropped_choice = 1;
          if (owed.alternative != null) owed.alternative.widen(4, 0, 16, 1);
        end
      end
    end
    s.stop_window = 0;
    domain_down(e, 1);
    if (s.common[RegTileCtl] != 0) begin
      s.captures_at_ctl = s.captures;
      s.ctl_slack = s.captures_slack;
      s.pulses_at_ctl_known = 0;
    end
    s.reset_core();
    s.wrap.reset_core();
    s.aborts_known = 0;
    s.state = PatSkip;
    s.invalid_cause = "a reset";
    s.down_cause = "a core reset";
  endfunction

  function void settle();
    for (int e = 0; e < num_ep; e++) ep[e].maybe_down = 0;
  endfunction

  // The program has seen every scan pulse that it sent to endpoint E, so every launch and shift
  // cycle ahead of them has executed. THROUGH_END says that the commit bound (16 core cycles and
  // 16 network cycles) has also passed since, so the END behind them has committed.
  function void executed(int e, bit through_end);
    ctm_ep_model s;
    s = ep[e];
    s.launches_confirmed = s.launches;
    s.captures_confirmed = s.captures;
    s.pulses_confirmed = s.pulses;
    s.marker_held = 0;
    if (through_end) s.commits_open = 0;
  endfunction

  // A flush drops an END still queued. With timed commits, one open commit leaves both outcomes
  // open and more than one leaves the results unknown.
  function void flush_commits(int e);
    ctm_ep_model s;
    s = ep[e];
    if (timed_commits && s.commits_open == 1 && s.results_known) begin
      hit("flush inside the bound of a commit");
      s.commit_choice = 1;
    end else if (timed_commits && s.commits_open > 1) begin
      note($sformatf("endpoint %0d: flush with %0d commits open", e, s.commits_open));
      s.results_known = 0;
    end
    s.commits_open = 0;
  endfunction

  function void set_fault(int e, bit enable, int chain, int flop, bit value);
    ep[e].fault_en = enable;
    ep[e].fault_chain = chain;
    ep[e].fault_flop = flop;
    ep[e].fault_value = value;
  endfunction

  function int outstanding();
    int count;
    count = 0;
    foreach (root_q[i]) if (!root_q[i].optional) count++;
    for (int e = 0; e < num_ep; e++) foreach (ep_q[e][i]) if (!ep_q[e][i].optional) count++;
    return count;
  endfunction
endclass
