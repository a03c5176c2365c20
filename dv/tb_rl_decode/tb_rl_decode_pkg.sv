// Run-length decoder testbench classes

package tb_rl_decode_pkg;

  import ctm_pkg::*;

  localparam int unsigned MAX_GROUPS = 8;
  localparam int unsigned HISTORY_WORDS = RL_HISTORY;
  localparam int unsigned MAX_COUNT = 65_536;

  // Roles of the beats that the decoder sends
  typedef enum int unsigned {
    RolePass,
    RoleHeader,
    RoleDescriptor,
    RoleLiteral,
    RoleRepeat,
    RoleClose
  } beat_role_e;

  // Faults that the expander tells apart
  typedef enum int unsigned {
    FaultNone,
    FaultGroupCount,
    FaultShortPayload,
    FaultExpandedLength,
    FaultWord0Reserved,
    FaultOperation,
    FaultControlReserved,
    FaultLiteralDistance,
    FaultDistance,
    FaultPastEnd,
    FaultPastEndLiteral,
    FaultShortBody,
    FaultShortLiteral
  } fault_e;

  typedef struct {
    frm_t        beat;
    beat_role_e  role;
    int unsigned packet;
    int unsigned distance;
    int unsigned control_input;
    int unsigned close_input;
    int unsigned needed_input;
    fault_e      fault;
  } expect_t;

  // Draw numbers from a seeded xorshift
  class random_source;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 64'h1;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[63:32];
    endfunction

    function int unsigned below(int unsigned bound);
      return (bound == 0) ? 0 : next() % bound;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // Stall one handshake side with single bubbles and longer stretches
  class pacer;
    int unsigned percent;
    int unsigned burst_percent;
    int unsigned burst_max;
    bit pattern[$];
    local int unsigned run;
    local int unsigned tick;

    function new(int unsigned percent = 0, int unsigned burst_percent = 0,
                 int unsigned burst_max = 30);
      this.percent = percent;
      this.burst_percent = burst_percent;
      this.burst_max = burst_max;
      run = 0;
      tick = 0;
    endfunction

    // Repeat a fixed stall pattern where one is given, so that stalls meet every phase of a token
    function bit stall(random_source rng);
      if (pattern.size() != 0) begin
        bit value;
        value = pattern[tick%pattern.size()];
        tick++;
        return value;
      end
      if (run != 0) begin
        run--;
        return 1'b1;
      end
      if ((burst_percent != 0) && rng.chance(burst_percent)) begin
        run = rng.range(1, burst_max);
        return 1'b1;
      end
      return (percent != 0) && rng.chance(percent);
    endfunction
  endclass

  function automatic word_t literal_word(int unsigned count);
    return {2'd0, 9'd0, 5'd0, 16'(count - 1)};
  endfunction

  function automatic word_t repeat_word(int unsigned distance, int unsigned count);
    return {2'd1, 9'd0, 5'(distance - 1), 16'(count - 1)};
  endfunction

  function automatic frm_t make_beat(frm_kind_e kind, bit good, word_t data);
    frm_t beat;
    beat.kind = kind;
    beat.good = good;
    beat.data = data;
    return beat;
  endfunction

  function automatic frm_t code_beat(err_code_e code);
    return make_beat(FRM_ERR, 1'b0, {24'h0, code});
  endfunction

  // Expand the decoder input stream as the RLSHIFT rules define it
  class rl_expander;
    typedef enum {
      Between,
      Plain,
      HeaderFault,
      Word0,
      Descriptors,
      Token,
      Literal,
      Dropping
    } state_e;

    int unsigned history_limit;
    int unsigned count_width;
    expect_t expected[$];
    int unsigned packets;
    int unsigned inputs;

    local state_e state;
    local int unsigned groups;
    local int unsigned body_words;
    local int unsigned output_words;
    local int unsigned descriptors_left;
    local int unsigned literal_left;
    local int unsigned control_input;
    local fault_e fault;
    local word_t history[$];

    function new(int unsigned history_limit = HISTORY_WORDS, int unsigned count_width = RL_COUNT_W);
      this.history_limit = history_limit;
      this.count_width = count_width;
      packets = 0;
      reset();
    endfunction

    function void reset();
      expected.delete();
      history.delete();
      state = Between;
      fault = FaultNone;
      inputs = 0;
    endfunction

    local function void emit(frm_t beat, beat_role_e role, int unsigned distance = 0,
                             int unsigned close_input = 0);
      expect_t entry;
      entry.beat = beat;
      entry.role = role;
      entry.packet = packets;
      entry.distance = distance;
      entry.control_input = control_input;
      entry.close_input = close_input;
      entry.needed_input = inputs;
      entry.fault = fault;
      expected.push_back(entry);
    endfunction

    local function void body(word_t data, beat_role_e role, int unsigned distance);
      emit(make_beat(FRM_DATA, 1'b1, data), role, distance);
      history.push_back(data);
      if (history.size() > HISTORY_WORDS) void'(history.pop_front());
      output_words++;
    endfunction

    local function void stop(fault_e kind);
      fault = kind;
      state = Dropping;
    endfunction

    local function void control(word_t data);
      rl_token_t token;
      int unsigned distance;
      int unsigned count;
      int unsigned missing;
      token = rl_token_t'(data);
      distance = int'(token.distance_m1) + 1;
      count = int'(token.count_m1) + 1;
      missing = body_words - output_words;
      control_input = inputs;
      if (token.op > 2'd1) stop(FaultOperation);
      else if (token.reserved != '0) stop(FaultControlReserved);
      else if ((token.op == RL_LITERAL) && (token.distance_m1 != '0)) stop(FaultLiteralDistance);
      else if ((count_width < 16) && ((count - 1) >> count_width) != 0) stop(FaultControlReserved);
      else if (token.op == RL_REPEAT) begin
        if ((distance > output_words) || (distance > history_limit)) begin
          stop(FaultDistance);
        end else begin
          for (int unsigned i = 0; (i < count) && (i < missing); i++) begin
            body(history[history.size()-distance], RoleRepeat, distance);
          end
          if (count > missing) stop(FaultPastEnd);
        end
      end else if (missing == 0) begin
        stop(FaultPastEnd);
      end else begin
        literal_left = count;
        state = Literal;
      end
    endfunction

    local function void close(frm_t beat);
      int unsigned input_index;
      input_index = inputs;
      if (beat.kind == FRM_ERR || !beat.good || state == HeaderFault) begin
        emit(beat, RoleClose, 0, input_index);
      end else if (fault == FaultExpandedLength) begin
        emit(code_beat(ERR_LENGTH), RoleClose, 0, input_index);
      end else if (fault != FaultNone) begin
        emit(code_beat(ERR_ENCODING), RoleClose, 0, input_index);
      end else if ((state == Token) && (output_words == body_words)) begin
        emit(beat, RoleClose, 0, input_index);
      end else begin
        fault = (state == Literal) ? FaultShortLiteral : FaultShortBody;
        emit(code_beat(ERR_ENCODING), RoleClose, 0, input_index);
      end
      state = Between;
      packets++;
    endfunction

    // Take one input beat, in order
    function void take(frm_t beat);
      pkt_hdr_t header;
      rl_word0_t word0;
      case (beat.kind)
        FRM_HDR: begin
          header = pkt_hdr_t'(beat.data);
          fault = FaultNone;
          control_input = inputs;
          if (header.ptype != PKT_RLSHIFT) begin
            state = Plain;
            emit(beat, RolePass);
          end else begin
            groups = header.aux;
            history.delete();
            output_words = 0;
            emit(beat, RoleHeader);
            if ((groups < 1) || (groups > MAX_GROUPS)) begin
              fault = FaultGroupCount;
              state = HeaderFault;
            end else if (header.length < 1 + 2 * groups) begin
              fault = FaultShortPayload;
              state = HeaderFault;
            end else begin
              state = Word0;
            end
          end
        end
        FRM_DATA: begin
          case (state)
            Plain, Between: emit(beat, RolePass);
            Word0: begin
              word0 = rl_word0_t'(beat.data);
              if (word0.expanded_length < 2 * groups) begin
                stop(FaultExpandedLength);
              end else if (word0.reserved != '0) begin
                stop(FaultWord0Reserved);
              end else begin
                body_words = word0.expanded_length - 2 * groups;
                descriptors_left = 2 * groups;
                state = Descriptors;
              end
            end
            Descriptors: begin
              emit(beat, RoleDescriptor);
              descriptors_left--;
              if (descriptors_left == 0) state = Token;
            end
            Token: control(beat.data);
            Literal: begin
              body(beat.data, RoleLiteral, 0);
              literal_left--;
              if (literal_left == 0) state = Token;
              else if (output_words == body_words) stop(FaultPastEndLiteral);
            end
            default: begin
            end
          endcase
        end
        default: begin
          if (state == Plain || state == Between) begin
            emit(beat, RolePass);
            if (state == Plain) packets++;
            state = Between;
          end else begin
            close(beat);
          end
        end
      endcase
      inputs++;
    endfunction
  endclass

  // One RLSHIFT packet as sent, with its faults applied to the words
  class rl_packet;
    bit [3:0] groups;
    word_t word0;
    word_t descriptors[$];
    word_t tokens[$];
    int unsigned token_starts[$];
    bit [1:0] token_ops[$];
    int unsigned token_before[$];
    int unsigned body_words;
    bit crc_good;
    int cut_at;

    function new();
      crc_good = 1'b1;
      cut_at = -1;
      body_words = 0;
    endfunction

    function int unsigned payload_length();
      return 1 + descriptors.size() + tokens.size();
    endfunction

    function void add_literal(random_source rng, int unsigned count);
      token_starts.push_back(tokens.size());
      token_ops.push_back(RL_LITERAL);
      token_before.push_back(body_words);
      tokens.push_back(literal_word(count));
      repeat (count) begin
        case (rng.below(10))
          0: tokens.push_back('0);
          1: tokens.push_back(repeat_word(rng.range(1, 32), rng.range(1, 100)));
          2: tokens.push_back(literal_word(rng.range(1, 100)));
          3: tokens.push_back({2'(rng.range(2, 3)), 30'(rng.next())});
          default: tokens.push_back(rng.next());
        endcase
      end
      body_words += count;
    endfunction

    function void add_repeat(int unsigned distance, int unsigned count);
      token_starts.push_back(tokens.size());
      token_ops.push_back(RL_REPEAT);
      token_before.push_back(body_words);
      tokens.push_back(repeat_word(distance, count));
      body_words += count;
    endfunction

    // Set E from the tokens and the groups, with a frame of the given widths
    function void finish(random_source rng, int unsigned frame_widths[$] = {});
      shift_desc_t descriptor;
      shift_desc_id_t id;
      descriptors.delete();
      for (int unsigned g = 0; g < groups; g++) begin
        descriptor = '0;
        descriptor.words = 16'(rng.range(1, 2000));
        descriptor.frame_words = 8'((g < frame_widths.size()) ? frame_widths[g] : rng.range(1, 8));
        descriptor.pattern_start = 1'(rng.next());
        descriptor.pattern_end = 1'(rng.next());
        descriptor.group_id = group_id_t'(g);
        id = '0;
        id.pattern_id = 16'(rng.next());
        descriptors.push_back(word_t'(descriptor));
        descriptors.push_back(word_t'(id));
      end
      word0 = {16'h0, 16'(2 * groups + body_words)};
    endfunction

    // Fill tokens that expand to a given number of body words, every operation and distance class
    function void random_tokens(random_source rng, int unsigned target, int unsigned frame);
      int unsigned written;
      written = 0;
      while (written < target) begin
        int unsigned left;
        int unsigned distance;
        int unsigned count;
        int unsigned reach;
        left = target - written;
        reach = (written < HISTORY_WORDS) ? written : HISTORY_WORDS;
        if ((written == 0) || rng.chance(35)) begin
          count = rng.chance(80) ? rng.range(1, 8) : rng.range(9, 60);
          if (count > left) count = left;
          add_literal(rng, count);
        end else begin
          case (rng.below(8))
            0: distance = 1;
            1: distance = 2;
            2: distance = 3;
            3: distance = 31;
            4: distance = 32;
            5: distance = frame;
            default: distance = rng.range(1, 32);
          endcase
          if (distance > reach || distance == 0) distance = rng.range(1, reach);
          case (rng.below(6))
            0: count = 1;
            1: count = distance;
            2: count = distance + rng.range(1, 40);
            3: count = rng.range(100, 600);
            default: count = rng.range(1, 30);
          endcase
          if (count > left) count = left;
          add_repeat(distance, count);
        end
        written += count;
      end
    endfunction

    function int unsigned expanded();
      return word0[15:0];
    endfunction

    function void set_expanded(int unsigned value);
      word0[15:0] = 16'(value);
    endfunction

    // Pick a token of one operation, or any token
    local function int pick_token(random_source rng, int op = -1);
      int unsigned choices[$];
      foreach (token_ops[i]) if ((op < 0) || (token_ops[i] == op)) choices.push_back(i);
      if (choices.size() == 0) return -1;
      return choices[rng.below(choices.size())];
    endfunction

    // Change the words so that the packet carries one more fault
    function void apply_fault(random_source rng, fault_e kind);
      int index;
      int unsigned count;
      int unsigned minimum;
      minimum = 2 * groups;
      case (kind)
        FaultGroupCount: groups = rng.chance(50) ? 4'd0 : 4'(rng.range(9, 15));
        FaultShortPayload: begin
          tokens.delete();
          token_ops.delete();
          token_starts.delete();
          token_before.delete();
          while (descriptors.size() > rng.below(2 * groups)) void'(descriptors.pop_back());
        end
        FaultExpandedLength: word0[15:0] = 16'(rng.below(minimum));
        FaultWord0Reserved: word0[16+rng.below(16)] = 1'b1;
        FaultOperation, FaultControlReserved: begin
          index = pick_token(rng);
          if (index >= 0) begin
            if (kind == FaultOperation) tokens[token_starts[index]][31:30] = 2'(rng.range(2, 3));
            else tokens[token_starts[index]][21+rng.below(9)] = 1'b1;
          end
        end
        FaultLiteralDistance: begin
          index = pick_token(rng, RL_LITERAL);
          if (index >= 0) tokens[token_starts[index]][20:16] = 5'(rng.range(1, 31));
        end
        FaultDistance: begin
          index = pick_token(rng, RL_REPEAT);
          if ((index >= 0) && (token_before[index] < HISTORY_WORDS)) begin
            tokens[token_starts[index]][20:16] = 5'(rng.range(token_before[index], 31));
          end else begin
            foreach (token_starts[i]) token_starts[i]++;
            token_starts.push_front(0);
            token_ops.push_front(RL_REPEAT);
            token_before.push_front(0);
            tokens.push_front(repeat_word(rng.range(1, 32), rng.range(1, 20)));
          end
        end
        FaultPastEnd: begin
          if (expanded() > minimum) set_expanded(expanded() - rng.range(1, expanded() - minimum));
          else add_repeat(1, 1);
        end
        FaultPastEndLiteral: begin
          count = rng.range(2, 20);
          add_literal(rng, count);
          set_expanded(expanded() + rng.range(0, count - 1));
        end
        FaultShortBody: set_expanded(expanded() + rng.range(1, 300));
        FaultShortLiteral: begin
          count = rng.range(2, 20);
          add_literal(rng, count);
          set_expanded(expanded() + count);
          repeat (rng.range(1, count)) void'(tokens.pop_back());
        end
        default: begin
        end
      endcase
    endfunction

    // Send the packet beats, with the CRC of the words as sent
    function void beats(ref frm_t stream[$]);
      word_t payload[$];
      word_t header;
      word_t crc;
      payload.push_back(word0);
      foreach (descriptors[i]) payload.push_back(descriptors[i]);
      foreach (tokens[i]) payload.push_back(tokens[i]);
      header = make_hdr(PKT_RLSHIFT, groups, 16'(payload.size()));
      stream.push_back(make_beat(FRM_HDR, 1'b1, header));
      crc = crc32_word(CRC_INIT, header);
      foreach (payload[i]) begin
        if (i == cut_at) begin
          stream.push_back(code_beat(ERR_CUT));
          return;
        end
        stream.push_back(make_beat(FRM_DATA, 1'b1, payload[i]));
        crc = crc32_word(crc, payload[i]);
      end
      if (cut_at == payload.size()) stream.push_back(code_beat(ERR_CUT));
      else stream.push_back(make_beat(FRM_CRC, crc_good, crc_good ? ~crc : ~crc ^ 32'h1));
    endfunction
  endclass

endpackage
