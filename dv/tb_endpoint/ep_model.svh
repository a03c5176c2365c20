// Endpoint reference model

class ep_expected_rsp;
  word_t words[$];
  word_t care[$];
  bit is_status;
  bit is_unload;
  int dropped_low;
endclass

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
  bit compare;
  bit acc[$];

  bit missed;
  int dropped;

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
    commands.delete();
    responses.delete();
    ack_missed = 0;
  endfunction

  function void emit(cmd_e cmd, logic [CMD_ARG_W-1:0] arg);
    cmd_t entry;
    entry.cmd = cmd;
    entry.arg = arg;
    if (up) commands.push_back(entry);
    else if (dropped != 16'hFFFF) dropped++;
  endfunction

  function void discard();
    active = 0;
    cycles_left = 0;
    acc.delete();
  endfunction

  // Domain transitions happen only while the lane is quiet
  function void set_up(bit now_up);
    if (!now_up) begin
      discard();
      foreach (responses[i]) begin
        if (responses[i].is_status && status_code(responses[i]) == STS_OK) begin
          responses[i] = status_rsp(responses[i].words[1][23:16], 1'b0);
        end
      end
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

  function ep_expected_rsp status_rsp(logic [7:0] tag, bit from_core);
    ep_expected_rsp rsp = new();
    rsp_src_t src;
    sts_word0_t word0;
    src = '0;
    src.seq = 16'(tag);
    src.code = from_core ? STS_OK : STS_DOMAIN_DOWN;
    src.source = ep_id_t'(ep_id);
    rsp.is_status = 1;
    rsp.dropped_low = dropped;
    rsp.words.push_back(make_hdr(PKT_STATUS_RSP, 4'h0, 16'd6));
    rsp.words.push_back(word_t'(src));
    word0 = '0;
    word0.down = !from_core;
    word0.missed = missed;
    rsp.words.push_back(word_t'(word0));
    for (int i = 1; i < 4; i++) rsp.words.push_back('0);
    rsp.words.push_back(word_t'(dropped));

    // The core side owns most of an answer from a running domain
    for (int i = 0; i < 7; i++) rsp.care.push_back('1);
    if (from_core) begin
      rsp.care[2] = 32'h0000_0006;
      for (int i = 3; i < 6; i++) rsp.care[i] = '0;
    end
    return rsp;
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

  // Unpack complete shift cycles
  function void unpack();
    while (active && cycles_left > 0 && acc.size() >= bits) begin
      cmd_shift_t entry;
      bit cycle[$];
      entry = '0;
      for (int i = 0; i < bits; i++) cycle.push_back(acc.pop_front());
      for (int c = 0; c < chains; c++) begin
        entry.stim[c] = cycle[c];
        if (compare) begin
          entry.expect_bits[c] = cycle[chains+c];
          entry.mask[c] = cycle[2*chains+c];
        end
      end
      emit(CMD_SHIFT, CMD_ARG_W'(entry));
      cycles_left--;
      if (cycles_left == 0) discard();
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
    msg_end_t end_word = msg_end_t'(words[words.size()-1].data);

    for (int k = 0; k < groups; k++) begin
      shift_desc_t desc = shift_desc_t'(words[1+2*k].data);
      shift_desc_id_t desc_id = shift_desc_id_t'(words[2+2*k].data);
      if (own < 0 && group.member && desc.group_id == group.group_id) begin
        own = k;
        own_first = frame;
        own_width = desc.frame_words;
        own_words = desc.words;
        if (desc.pattern_start && up) begin
          cmd_start_t start;
          int shape_chains = clamp_chains(shape.chains);
          start = '0;
          start.length = length;
          start.pattern_id = desc_id.pattern_id;
          start.divider = (shape.divider == 0) ? 8'd1 : shape.divider;
          start.compare = shape.compare;
          start.chains = 5'(shape_chains);
          emit(CMD_START, CMD_ARG_W'(start));
          active = length != 0;
          cycles_left = length;
          chains = shape_chains;
          compare = shape.compare;
          bits = compare ? 3 * chains : chains;
          acc.delete();
        end
      end
      frame += desc.frame_words;
    end

    for (int i = payload_first; i < words.size() - 1; i++) begin
      if (own >= 0 && slot >= own_first && slot < own_first + own_width && taken < own_words) begin
        taken++;
        if (!up && dropped != 16'hFFFF) dropped++;
        if (active) begin
          for (int b = 0; b < 32; b++) acc.push_back(words[i].data[b]);
          unpack();
        end
      end
      slot = (slot + 1 == frame) ? 0 : slot + 1;
    end

    emit(CMD_END, CMD_ARG_W'(end_word.good));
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
        end else begin
          missed = 0;
          if ((addr == REG_EP_GROUP || addr == REG_EP_SHAPE || addr == REG_EP_LENGTH) && up) begin
            emit(CMD_ABORT, '0);
            discard();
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
        if (group.member && hdr.arg[group.group_id]) emit(CMD_LAUNCH, CMD_ARG_W'(hdr.tag[1:0]));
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
        end
      end
      MSG_STATUS: begin
        if (words[1].data[hop]) begin
          emit(CMD_STATUS, CMD_ARG_W'(hdr.tag));
          responses.push_back(status_rsp(hdr.tag, up));
        end
      end
      MSG_ABORT: begin
        emit(CMD_ABORT, '0);
        discard();
      end
      default:   ;
    endcase
  endfunction
endclass
