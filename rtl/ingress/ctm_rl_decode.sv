// Run-length decoder

`include "ctm_assert.svh"

module ctm_rl_decode
  import ctm_pkg::*;
#(
    // The proof runs with a smaller history and count, the block with the defaults
    parameter int unsigned HISTORY = RL_HISTORY,
    parameter int unsigned COUNT_W = RL_COUNT_W,
    parameter int unsigned BUFFER_DEPTH = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    input  frm_t in_i,
    output logic in_ready_o,
    output logic out_valid_o,
    output frm_t out_o,
    input  logic out_ready_i
);

  localparam int unsigned LENGTH_W = 16;
  localparam int unsigned INDEX_W = $clog2(HISTORY);
  localparam int unsigned FILL_W = $clog2(HISTORY + 1);
  localparam int unsigned GROUP_SIZE = (HISTORY < 8) ? HISTORY : 8;
  localparam int unsigned GROUPS = HISTORY / GROUP_SIZE;
  localparam int unsigned LOW_W = $clog2(GROUP_SIZE);
  localparam int unsigned LEVEL_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned DESC_W = $clog2(2 * MAX_GROUPS + 1);
  localparam int unsigned CODE_W = 8;

  `CTM_ASSERT_INIT(history_size, HISTORY >= 2 && HISTORY <= 32 && (HISTORY & (HISTORY - 1)) == 0)
  `CTM_ASSERT_INIT(count_width, COUNT_W >= 1 && COUNT_W <= RL_COUNT_W)
  `CTM_ASSERT_INIT(buffer_depth, BUFFER_DEPTH >= 4)

  typedef enum logic [2:0] {
    ModePass,
    ModeWord0,
    ModeDescriptor,
    ModeBody,
    ModeDrop
  } mode_e;

  typedef enum logic [2:0] {
    OutNone,
    OutHead,
    OutRepeat,
    OutClose,
    OutEnd
  } out_sel_e;

  // Input buffer, head at entry 0
  frm_t                     buffer_q        [BUFFER_DEPTH];
  logic      [ LEVEL_W-1:0] level_q;
  logic      [ LEVEL_W-1:0] level_d;
  logic                     push;
  logic      [ LEVEL_W-1:0] pops;
  logic      [ LEVEL_W-1:0] kept;
  frm_t                     head;
  frm_t                     front;
  logic                     running_q;
  logic                     bypass;
  frm_t                     next;
  logic                     head_valid;
  logic                     next_valid;
  pkt_hdr_t                 front_hdr;

  // Packet and token state
  mode_e                    mode_q;
  mode_e                    mode_d;
  logic      [  CODE_W-1:0] close_code_q;
  logic      [  CODE_W-1:0] close_code_d;
  logic      [  CODE_W-1:0] close_code;
  logic                     close_replace_q;
  logic                     close_replace_d;
  logic      [         3:0] groups_q;
  logic      [         3:0] groups_d;
  logic      [  DESC_W-1:0] desc_left_q;
  logic      [  DESC_W-1:0] desc_left_d;
  logic      [LENGTH_W-1:0] body_left_q;
  logic      [LENGTH_W-1:0] body_left_d;
  logic                     token_active_q;
  logic                     token_active_d;
  logic                     token_repeat_q;
  logic                     token_repeat_d;
  logic      [ COUNT_W-1:0] token_left_q;
  logic      [ COUNT_W-1:0] token_left_d;
  logic      [ INDEX_W-1:0] distance_q;
  logic      [ INDEX_W-1:0] distance_d;
  logic      [  FILL_W-1:0] fill_q;
  logic      [  FILL_W-1:0] fill_d;

  // Step decisions
  out_sel_e                 out_sel;
  logic                     out_fire;
  logic                     body_word;
  logic                     body_fire;
  logic                     pop_head;
  logic                     pop_next;
  logic                     decode_head;
  logic                     decode_next;
  logic                     fault;
  logic      [  CODE_W-1:0] fault_code;
  rl_token_t                control;
  rl_word0_t                word0;
  logic      [LENGTH_W-1:0] word0_desc;
  logic                     take_head_word0;
  logic                     take_next_word0;
  logic                     head_beyond;
  logic                     next_beyond;
  logic                     end_found;
  logic      [ LEVEL_W-1:0] end_index;
  frm_t                     end_beat;
  logic      [ LEVEL_W-1:0] drop_pops;
  logic                     unused_fields;
  logic                     head_bad;
  logic                     next_bad;
  logic      [  FILL_W-1:0] fill_plus;
  logic      [  FILL_W-1:0] head_fill;
  logic      [  FILL_W-1:0] next_fill;
  logic      [  FILL_W-1:0] fill_after;
  logic                     rule_ok;
  logic      [LENGTH_W-1:0] desc_words;

  // History and its two-stage read
  word_t                    history_q       [     HISTORY];
  word_t                    history_view    [     HISTORY];
  word_t                    candidate_q     [      GROUPS];
  logic      [   LOW_W-1:0] distance_next;
  word_t                    repeat_word;

  function automatic logic control_bad(input word_t word, input logic [FILL_W-1:0] fill);
    rl_token_t token;
    logic bad;
    token = rl_token_t'(word);
    bad   = 1'b0;
    if ((token.op != RL_LITERAL) && (token.op != RL_REPEAT)) begin
      bad = 1'b1;
    end
    if (token.reserved != '0) begin
      bad = 1'b1;
    end
    if ((32'(token.count_m1) >> COUNT_W) != 0) begin
      bad = 1'b1;
    end
    if ((token.op == RL_LITERAL) && (token.distance_m1 != '0)) begin
      bad = 1'b1;
    end
    if ((token.op == RL_REPEAT) && ((32'(token.distance_m1) >= HISTORY) ||
                                    (32'(token.distance_m1) >= 32'(fill)))) begin
      bad = 1'b1;
    end
    return bad;
  endfunction

  // View the head and the word behind it. Outside an RLSHIFT an empty buffer lets the input beat
  // through in the same cycle, so that a CFG reaches the sequencer without added latency.
  assign head = buffer_q[0];
  assign next = buffer_q[1];
  assign head_valid = level_q != '0;
  assign next_valid = level_q >= LEVEL_W'(2);
  assign front = head_valid ? head : in_i;
  assign front_hdr = pkt_hdr_t'(front.data);

  // Collect the fields that the decoder passes without looking
  assign unused_fields = ^{next.good, front_hdr.check, control.reserved};

  // Check the header length rule and word 0
  assign rule_ok = (front_hdr.aux != 4'd0) && (front_hdr.aux <= 4'(MAX_GROUPS)) &&
      (front_hdr.length > {11'd0, front_hdr.aux, 1'b0});
  assign desc_words = {11'd0, groups_q, 1'b0};

  // Count body words output so far, up to the history size
  assign fill_after = body_fire ? fill_plus : fill_q;

  // Check the control word at the head and the one behind it. The head is taken alone or behind
  // the last word of a REPEAT, and the word behind it behind a literal or descriptor word, so the
  // history fill that each is checked against follows from the token state.
  assign fill_plus = (fill_q != FILL_W'(HISTORY)) ? fill_q + FILL_W'(1) : fill_q;
  assign head_fill = (token_active_q && token_repeat_q) ? fill_plus : fill_q;
  assign next_fill = (mode_q == ModeBody) ? fill_plus : fill_q;
  assign head_beyond = (token_active_q && token_repeat_q) ? (body_left_q == LENGTH_W'(1)) :
      (body_left_q == '0);
  assign next_beyond = (mode_q == ModeBody) ? (body_left_q == LENGTH_W'(1)) : (body_left_q == '0);
  assign head_bad = control_bad(head.data, head_fill);
  assign next_bad = control_bad(next.data, next_fill);

  // Find the closing beat of a failed packet behind the words still to drop. The beat is taken
  // with constant indices, because a read at end_index makes buffer_q a memory whose read address
  // depends on its own read data, and the proof flow rejects that as a logic loop.
  always_comb begin
    end_found = 1'b0;
    end_index = level_q;
    end_beat  = buffer_q[0];
    for (int i = BUFFER_DEPTH - 1; i >= 0; i--) begin
      if ((LEVEL_W'(i) < level_q) && (buffer_q[i].kind != FRM_DATA)) begin
        end_found = 1'b1;
        end_index = LEVEL_W'(i);
        end_beat  = buffer_q[i];
      end
    end
  end

  // Step the packet
  always_comb begin
    mode_d = mode_q;
    close_code_d = close_code_q;
    close_replace_d = close_replace_q;
    groups_d = groups_q;
    desc_left_d = desc_left_q;
    body_left_d = body_left_q;
    token_active_d = token_active_q;
    token_repeat_d = token_repeat_q;
    token_left_d = token_left_q;
    distance_d = distance_q;
    out_sel = OutNone;
    body_word = 1'b0;
    pop_head = 1'b0;
    pop_next = 1'b0;
    drop_pops = '0;
    take_head_word0 = 1'b0;
    take_next_word0 = 1'b0;
    word0 = '0;
    word0_desc = '0;
    decode_head = 1'b0;
    decode_next = 1'b0;
    fault = 1'b0;
    fault_code = ERR_ENCODING;

    case (mode_q)
      // Pass every beat outside an RLSHIFT, and look for its header
      ModePass: begin
        if (head_valid || (in_valid_i && running_q)) begin
          out_sel = OutHead;
          if (out_ready_i) begin
            pop_head = head_valid;
            if ((front.kind == FRM_HDR) && (front_hdr.ptype == PKT_RLSHIFT)) begin
              groups_d = front_hdr.aux;
              close_code_d = '0;
              close_replace_d = 1'b0;
              mode_d = rule_ok ? ModeWord0 : ModeDrop;
              take_next_word0 = rule_ok && head_valid && next_valid && (next.kind == FRM_DATA);
            end
          end
        end
      end

      // Drop word 0 after checking it
      ModeWord0: begin
        if (head_valid) begin
          if (head.kind == FRM_DATA) begin
            take_head_word0 = 1'b1;
          end else begin
            out_sel = ((head.kind == FRM_CRC) && head.good) ? OutClose : OutHead;
            if (out_ready_i) begin
              pop_head = 1'b1;
              mode_d   = ModePass;
            end
          end
        end
      end

      // Pass the descriptors, and take the first control word behind the last one
      ModeDescriptor: begin
        if (head_valid) begin
          if (head.kind == FRM_DATA) begin
            out_sel = OutHead;
            if (out_ready_i) begin
              pop_head = 1'b1;
              desc_left_d = desc_left_q - DESC_W'(1);
              if (desc_left_q == DESC_W'(1)) begin
                mode_d = ModeBody;
                decode_next = next_valid && (next.kind == FRM_DATA);
              end
            end
          end else begin
            out_sel = ((head.kind == FRM_CRC) && head.good) ? OutClose : OutHead;
            if (out_ready_i) begin
              pop_head = 1'b1;
              mode_d   = ModePass;
            end
          end
        end
      end

      ModeBody: begin
        if (token_active_q && token_repeat_q) begin
          // Expand a REPEAT, and take the next control word with its last word
          out_sel   = OutRepeat;
          body_word = 1'b1;
          if (out_ready_i) begin
            token_left_d = token_left_q - COUNT_W'(1);
            if (token_left_q == '0) begin
              token_active_d = 1'b0;
              decode_head = head_valid && (head.kind == FRM_DATA);
            end else begin
              fault = body_left_q == LENGTH_W'(1);
            end
          end
        end else if (head_valid) begin
          unique case (head.kind)
            FRM_DATA: begin
              if (!token_active_q) begin
                decode_head = 1'b1;
              end else begin
                // Pass a literal word, and take the next control word with the last one
                out_sel   = OutHead;
                body_word = 1'b1;
                if (out_ready_i) begin
                  pop_head = 1'b1;
                  token_left_d = token_left_q - COUNT_W'(1);
                  if (token_left_q == '0) begin
                    token_active_d = 1'b0;
                    decode_next = next_valid && (next.kind == FRM_DATA);
                  end else begin
                    fault = body_left_q == LENGTH_W'(1);
                  end
                end
              end
            end

            // Close with the CRC beat, or with the encoding code when words are missing
            FRM_CRC: begin
              out_sel = OutHead;
              if (head.good && ((body_left_q != '0) || token_active_q)) begin
                out_sel = OutClose;
              end
              if (out_ready_i) begin
                pop_head = 1'b1;
                mode_d   = ModePass;
              end
            end

            FRM_ERR, FRM_HDR: begin
              out_sel = OutHead;
              if (out_ready_i) begin
                pop_head = 1'b1;
                mode_d   = ModePass;
              end
            end
          endcase
        end
      end

      // Drop the rest of a failed packet and close it
      ModeDrop: begin
        drop_pops = end_index;
        if (end_found) begin
          out_sel = (close_replace_q && (end_beat.kind == FRM_CRC) && end_beat.good) ?
              OutClose : OutEnd;
          if (out_ready_i) begin
            drop_pops = end_index + LEVEL_W'(1);
            mode_d = ModePass;
          end
        end
      end

      default: mode_d = ModePass;
    endcase

    // Check word 0, from the head or from behind the header
    word0 = take_next_word0 ? rl_word0_t'(next.data) : rl_word0_t'(head.data);
    word0_desc = take_next_word0 ? {11'd0, front_hdr.aux, 1'b0} : desc_words;
    if (take_head_word0 || take_next_word0) begin
      pop_head = 1'b1;
      pop_next = take_next_word0;
      body_left_d = word0.expanded_length - word0_desc;
      desc_left_d = DESC_W'(word0_desc);
      token_active_d = 1'b0;
      mode_d = ModeDescriptor;
      if (word0.expanded_length < word0_desc) begin
        fault = 1'b1;
        fault_code = ERR_LENGTH;
      end else if (word0.reserved != '0) begin
        fault = 1'b1;
      end
    end

    // Load the next token. One that starts with no body word left runs past E - 2G at once.
    control = decode_next ? rl_token_t'(next.data) : rl_token_t'(head.data);
    if (decode_head || decode_next) begin
      pop_head = 1'b1;
      pop_next = decode_next;
      if (decode_next ? (next_bad || next_beyond) : (head_bad || head_beyond)) begin
        fault = 1'b1;
      end else begin
        token_active_d = 1'b1;
        token_repeat_d = control.op == RL_REPEAT;
        token_left_d = control.count_m1[COUNT_W-1:0];
        distance_d = control.distance_m1[INDEX_W-1:0];
      end
    end

    // Stop output at a fault and drop up to the closing beat
    if (fault) begin
      mode_d = ModeDrop;
      close_code_d = fault_code;
      close_replace_d = 1'b1;
      token_active_d = 1'b0;
    end
  end

  assign out_fire = (out_sel != OutNone) && out_ready_i;
  assign body_fire = out_fire && body_word;

  // Drive the output. A dropped packet closes with its own code, and any other early CRC beat with
  // the encoding code.
  assign close_code = (mode_q == ModeDrop) ? close_code_q : CODE_W'(ERR_ENCODING);
  assign out_valid_o = out_sel != OutNone;

  always_comb begin
    case (out_sel)
      OutRepeat: out_o = '{kind: FRM_DATA, good: 1'b1, data: repeat_word};
      OutClose: out_o = '{kind: FRM_ERR, good: 1'b0, data: word_t'(close_code)};
      OutEnd: out_o = end_beat;
      OutHead, OutNone: out_o = front;
      default: out_o = front;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= ModePass;
      close_code_q <= '0;
      close_replace_q <= 1'b0;
      groups_q <= '0;
      desc_left_q <= '0;
      body_left_q <= '0;
      token_active_q <= 1'b0;
      token_repeat_q <= 1'b0;
      token_left_q <= '0;
      distance_q <= '0;
      fill_q <= '0;
    end else begin
      mode_q <= mode_d;
      close_code_q <= close_code_d;
      close_replace_q <= close_replace_d;
      groups_q <= groups_d;
      desc_left_q <= desc_left_d;
      body_left_q <= body_left_d - LENGTH_W'(body_fire);
      token_active_q <= token_active_d;
      token_repeat_q <= token_repeat_d;
      token_left_q <= token_left_d;
      distance_q <= distance_d;
      fill_q <= fill_d;
    end
  end

  // Empty the history between packets
  assign fill_d = (mode_q == ModePass) ? '0 : fill_after;

  // Shift the input buffer by the beats taken, and append the accepted one
  assign in_ready_o = running_q && (level_q < LEVEL_W'(BUFFER_DEPTH));
  assign bypass = (mode_q == ModePass) && !head_valid && out_ready_i;
  assign push = in_valid_i && in_ready_o && !bypass;
  assign pops = (mode_q == ModeDrop) ? drop_pops : LEVEL_W'(pop_head) + LEVEL_W'(pop_next);
  assign kept = level_q - pops;
  assign level_d = kept + LEVEL_W'(push);

  for (genvar i = 0; i < BUFFER_DEPTH; i++) begin : g_buffer
    frm_t shifted;

    always_comb begin
      shifted = buffer_q[i];
      for (int k = 1; i + k < BUFFER_DEPTH; k++) begin
        if (pops == LEVEL_W'(k)) shifted = buffer_q[i+k];
      end
    end

    always_ff @(posedge clk_i) begin
      if (push && (kept == LEVEL_W'(i))) begin
        buffer_q[i] <= in_i;
      end else if (pops != '0) begin
        buffer_q[i] <= shifted;
      end
    end
  end

  // Take no beat until reset has ended
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      level_q   <= '0;
    end else begin
      running_q <= 1'b1;
      level_q   <= level_d;
    end
  end

  // Shift every body word into the history
  always_ff @(posedge clk_i) begin
    if (body_fire) begin
      history_q[0] <= out_o.data;
      for (int i = 1; i < HISTORY; i++) history_q[i] <= history_q[i-1];
    end
  end

  // Select the next repeat word in two steps. The first picks one word of each group of eight from
  // the history as it will stand in the next cycle, so distance 2 reads the newest word directly.
  // Distance 1 skips both steps and reads the newest word in the cycle of the output.
  assign distance_next = distance_d[LOW_W-1:0];

  for (genvar k = 0; k < HISTORY; k++) begin : g_view
    if (k == 0) begin : g_newest
      assign history_view[k] = history_q[0];
    end else begin : g_older
      assign history_view[k] = body_fire ? history_q[k-1] : history_q[k];
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_candidate
    always_ff @(posedge clk_i) begin
      candidate_q[group] <= history_view[group*GROUP_SIZE+int'(distance_next)];
    end
  end

  if (GROUPS > 1) begin : g_groups
    assign repeat_word = (distance_q == '0) ? history_q[0] :
        candidate_q[distance_q[INDEX_W-1:LOW_W]];
  end else begin : g_one_group
    assign repeat_word = (distance_q == '0) ? history_q[0] : candidate_q[0];
  end

  // Check both handshakes
  `CTM_ASSERT(out_valid_held, clk_i, rst_ni, out_valid_o && !out_ready_i |=> out_valid_o)
  `CTM_ASSERT(out_beat_held, clk_i, rst_ni, out_valid_o && !out_ready_i |=> $stable(out_o))
  `CTM_ASSERT(out_beat_known, clk_i, rst_ni, out_valid_o |-> !$isunknown(out_o))
  `CTM_ASSERT(in_valid_held, clk_i, rst_ni, in_valid_i && !in_ready_o |=> in_valid_i)
  `CTM_ASSERT(in_beat_held, clk_i, rst_ni, in_valid_i && !in_ready_o |=> $stable(in_i))

  // Check the input buffer
  `CTM_ASSERT(buffer_no_overflow, clk_i, rst_ni, push |-> kept < LEVEL_W'(BUFFER_DEPTH))
  `CTM_ASSERT(buffer_no_underflow, clk_i, rst_ni, pops <= level_q)
  `CTM_ASSERT(buffer_level_in_range, clk_i, rst_ni, level_q <= LEVEL_W'(BUFFER_DEPTH))
  `CTM_ASSERT(second_pop_behind_first, clk_i, rst_ni, pop_next |-> pop_head)
  `CTM_ASSERT_ASYNC(no_accept_in_reset, clk_i, !rst_ni |-> !in_ready_o && !out_valid_o)

  `CTM_ASSERT(token_within_body, clk_i, rst_ni, token_active_q |-> body_left_q != '0)

  // Check the history reads
  `CTM_ASSERT(fill_in_range, clk_i, rst_ni, fill_q <= FILL_W'(HISTORY))
  `CTM_ASSERT(repeat_reads_filled_word, clk_i, rst_ni,
              out_sel == OutRepeat |-> 32'(distance_q) < 32'(fill_q))
  `CTM_ASSERT(repeat_only_in_body, clk_i, rst_ni,
              out_sel == OutRepeat |-> mode_q == ModeBody && token_active_q && token_repeat_q)

  // Check the framer stream order
  `CTM_ASSERT(no_header_in_packet, clk_i, rst_ni,
              head_valid && mode_q != ModePass |-> head.kind != FRM_HDR)

  // Follow each packet on the output for the checks below. The closing beat of an RLSHIFT is
  // counted against E, which word 0 gives, and only a packet without a fault may close good.
  logic                rl_open_q;
  logic                rl_faulted_q;
  logic [LENGTH_W-1:0] rl_expanded_q;
  logic [LENGTH_W-1:0] rl_words_q;
  logic                rl_expanded_known_q;
  logic                packet_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rl_open_q <= 1'b0;
      rl_faulted_q <= 1'b0;
      rl_expanded_q <= '0;
      rl_words_q <= '0;
      rl_expanded_known_q <= 1'b0;
      packet_open_q <= 1'b0;
    end else begin
      if (out_fire && (out_o.kind == FRM_HDR)) begin
        packet_open_q <= 1'b1;
        rl_open_q <= (front_hdr.ptype == PKT_RLSHIFT) && rule_ok;
        rl_faulted_q <= 1'b0;
        rl_words_q <= '0;
        rl_expanded_known_q <= 1'b0;
      end else if (out_fire && (out_o.kind inside {FRM_CRC, FRM_ERR})) begin
        packet_open_q <= 1'b0;
        rl_open_q <= 1'b0;
        rl_faulted_q <= 1'b0;
      end else if (out_fire && (out_o.kind == FRM_DATA)) begin
        rl_words_q <= rl_words_q + LENGTH_W'(1);
      end
      if (take_head_word0 || take_next_word0) begin
        rl_expanded_q <= word0.expanded_length;
        rl_expanded_known_q <= 1'b1;
      end
      if (fault) begin
        rl_faulted_q <= 1'b1;
      end
    end
  end

  // Check the words and the closing beat of each packet
  `CTM_ASSERT(header_opens_packet, clk_i, rst_ni,
              out_valid_o && out_o.kind == FRM_HDR |-> !packet_open_q)
  `CTM_ASSERT(crc_closes_open_packet, clk_i, rst_ni,
              out_valid_o && out_o.kind == FRM_CRC |-> packet_open_q)
  `CTM_ASSERT(data_inside_packet, clk_i, rst_ni,
              out_valid_o && out_o.kind == FRM_DATA |-> packet_open_q)
  `CTM_ASSERT(
      rl_words_within_length, clk_i, rst_ni,
      out_valid_o && rl_open_q && out_o.kind == FRM_DATA |-> rl_expanded_known_q && rl_words_q < rl_expanded_q)
  `CTM_ASSERT(body_within_length, clk_i, rst_ni, body_word |-> body_left_q != '0)
  `CTM_ASSERT(
      rl_good_only_when_whole, clk_i, rst_ni,
      out_valid_o && rl_open_q && out_o.kind == FRM_CRC && out_o.good |-> rl_expanded_known_q && !rl_faulted_q && !fault && rl_words_q == rl_expanded_q && !token_active_q)
  `CTM_ASSERT(nothing_after_fault, clk_i, rst_ni,
              out_valid_o && rl_open_q && rl_faulted_q |-> out_o.kind inside {FRM_CRC, FRM_ERR})

  `CTM_COVER(repeat_streams, clk_i, rst_ni, out_fire && out_sel == OutRepeat && push)
  `CTM_COVER(buffer_full_in_repeat, clk_i, rst_ni,
             level_q == LEVEL_W'(BUFFER_DEPTH) && out_fire && out_sel == OutRepeat)
  `CTM_COVER(two_beats_taken, clk_i, rst_ni, pop_next)
  `CTM_COVER(encoding_close, clk_i, rst_ni,
             out_fire && out_sel == OutClose && close_code == ERR_ENCODING)

endmodule
