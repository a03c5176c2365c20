// Endpoint slicer

`include "ctm_assert.svh"

module ctm_ep_slicer
  import ctm_pkg::*;
#(
    parameter int unsigned MAX_CHAINS = ctm_pkg::CHANS,
    parameter int unsigned FREE_W = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             ep_up_i,
    input ep_group_t        group_i,
    input ep_shape_t        shape_i,
    input logic      [15:0] length_i,

    input  logic        shift_hdr_i,
    input  logic [15:0] shift_groups_i,
    input  logic        word_valid_i,
    input  fwd_t        word_i,
    output logic        word_ready_o,

    input  logic  req_valid_i,
    input  cmd_t  req_i,
    input  word_t req_expected_i,
    output logic  req_ready_o,

    input  logic [FREE_W-1:0] queue_free_i,
    input  logic              queue_up_i,
    input  logic              queue_ready_i,
    output logic              queue_valid_o,
    output cmd_t              queue_cmd_o,
    output logic [       1:0] dropped_o,
    output logic              idle_o,
    output logic              ends_only_o
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned LANE_W = 16;
  // Hold one widest entry (48 bits) plus one incoming word, rounded up to whole lanes
  localparam int unsigned ACC_LANES = 5;
  localparam int unsigned ACC_BITS = ACC_LANES * LANE_W;
  localparam int unsigned POS_W = $clog2(ACC_BITS);
  localparam int unsigned FILL_W = $clog2(ACC_BITS + 1);
  localparam int unsigned LANE_SEL_W = $clog2(ACC_LANES);
  localparam int unsigned WINDOW_LANES = 4;
  localparam int unsigned WINDOW_W = WINDOW_LANES * LANE_W;
  localparam int unsigned FINE_W = $clog2(LANE_W);
  localparam int unsigned LANE_CHANS = ctm_pkg::CHANS;
  localparam int unsigned CHAINS_W = 5;
  localparam int unsigned BITS_W = 6;
  localparam int unsigned FRAME_W = 16;
  localparam int unsigned DESC_W = 17;
  localparam int unsigned STAGES = 4;
  localparam int unsigned INFLIGHT_W = $clog2(STAGES + 1);
  localparam int unsigned LANES_W = 3;
  localparam int unsigned LANE_W_IDX = $clog2(MAX_LANES);

  typedef logic [CHAINS_W-1:0] chains_t;
  typedef logic [FRAME_W-1:0] frame_t;

  // Packet layout
  logic [DESC_W-1:0] desc_left_q, desc_left_d;
  logic desc_second_q, desc_second_d;
  logic own_hit_q, own_hit_d;
  logic own_found_q, own_found_d;
  frame_t frame_sum_q, frame_sum_d;
  frame_t frame_last_q, frame_last_d;
  frame_t own_first_q, own_first_d;
  frame_t own_last_q, own_last_d;
  logic [15:0] own_words_q, own_words_d;
  logic [15:0] own_taken_q, own_taken_d;
  frame_t slot_q, slot_d;

  // Pattern start waiting for the group's first word
  logic start_held_q, start_held_d;
  logic [15:0] start_id_q, start_id_d;

  // Open pattern and bit accumulator
  logic active_q, active_d;
  logic [15:0] cycles_left_q, cycles_left_d;
  logic [BITS_W-1:0] bits_q, bits_d;
  chains_t chains_q, chains_d;
  resp_mode_e mode_q, mode_d;
  logic [FILL_W-1:0] fill_q, fill_d;
  logic [POS_W-1:0] read_pos_q, read_pos_d;
  logic [LANE_SEL_W-1:0] write_lane_q, write_lane_d;
  logic [ACC_LANES-1:0][LANE_W-1:0] acc_q;

  // Cycles packed per entry
  logic [LANES_W-1:0] lanes_q, lanes_d;
  logic [BITS_W-1:0] pack_bits_q, pack_bits_d;
  logic [LANE_W_IDX-1:0] lane_q, lane_d;

  // Unpacking pipeline
  logic p1_valid_q, p2_valid_q, p3_valid_q, p4_valid_q;
  logic p1_drop_q, p2_drop_q, p3_drop_q, p4_drop_q;
  logic p1_push_q, p2_push_q, p3_push_q;
  logic p1_pack_q, p2_pack_q, p3_pack_q;
  logic [LANE_W_IDX-1:0] p1_lane_q, p2_lane_q, p3_lane_q;
  cmd_shift_t pack_q;
  cmd_shift_t pack_merged;
  logic [LANES_W-1:0] p3_lanes;
  cmd_e p1_cmd_q, p2_cmd_q, p3_cmd_q;
  logic [WINDOW_W-1:0] p1_data_q;
  logic [  FINE_W-1:0] p1_fine_q;
  chains_t p1_chains_q, p2_chains_q, p3_chains_q;
  resp_mode_e p1_mode_q, p2_mode_q;
  logic [CMD_ARG_W-1:0] p2_data_q;
  logic [CMD_ARG_W-1:0] p3_data_q;
  cmd_shift_t p3_split;
  cmd_e p4_cmd_q;
  logic [CMD_ARG_W-1:0] p4_arg_q;
  logic sign_pushed_q;

  // Second entry of a SIGN, issued in the cycle after its CMD_SIGN
  logic pair_q;
  logic pair_drop_q;
  word_t pair_expected_q;
  cmd_sexpect_t pair_arg;

  shift_desc_t desc;
  shift_desc_id_t desc_id;
  msg_end_t end_word;
  logic is_end;
  logic in_desc;
  logic is_desc_first;
  logic is_desc_second;
  logic is_payload;
  logic desc_own;
  logic own_slot;
  logic taking;
  logic room;
  logic [FILL_W-1:0] fill_after_issue;
  logic [POS_W:0] read_sum;
  logic [LANE_SEL_W-1:0] write_low;
  logic [LANE_SEL_W-1:0] write_high;
  logic want_unpack;
  logic cycle_ready;
  logic pack_open;
  logic can_pack;
  logic must_single;
  logic issue_pack;
  logic issue_push;
  logic [LANES_W-1:0] shape_lanes;
  logic [BITS_W-1:0] shape_pack_bits;
  logic start_due;
  logic want_start;
  logic start_fill;
  logic req_abort;
  logic req_sign;
  logic credit_pair;
  logic [INFLIGHT_W-1:0] inflight;
  logic credit_ok;
  logic issue_start;
  logic issue_shift;
  logic issue_end;
  logic req_grant;
  logic issue;
  logic word_fire;
  logic acc_write;
  logic pattern_done;
  logic discard;
  chains_t shape_chains;
  logic [BITS_W-1:0] shape_bits;
  cmd_e issue_cmd;
  logic [CMD_ARG_W-1:0] issue_arg;
  cmd_start_t start_arg;
  cmd_end_t end_arg;
  logic [LANE_SEL_W-1:0] first_lane;
  logic [WINDOW_LANES-1:0][LANE_W-1:0] window;
  logic [WINDOW_W-1:0] fine_shifted;
  cmd_shift_t split;
  logic [LANE_CHANS-1:0] expect_shifted;
  logic [LANE_CHANS-1:0] mask_shifted;
  logic [LANE_CHANS-1:0] chain_mask;
  cmd_sign_t p4_sign;
  logic count_drop;
  logic unused_fields;

  // Ignore reserved fields
  assign unused_fields = ^{req_i.commit, group_i.reserved, shape_i.reserved, shape_i.reserved_mode, desc.pattern_end,
                           desc.reserved, desc_id.reserved, end_word.reserved, p4_sign.reserved,
                           p4_sign.sig_id,
                           fine_shifted[WINDOW_W-1:CMD_ARG_W], p1_data_q[WINDOW_W-1:CMD_ARG_W]};

  // Classify the head word
  assign desc = shift_desc_t'(word_i.data);
  assign desc_id = shift_desc_id_t'(word_i.data);
  assign end_word = msg_end_t'(word_i.data);
  assign in_desc = desc_left_q != '0;
  assign is_end = word_valid_i && word_i.eop;
  assign is_desc_first = word_valid_i && !word_i.eop && in_desc && !desc_second_q;
  assign is_desc_second = word_valid_i && !word_i.eop && in_desc && desc_second_q;
  assign is_payload = word_valid_i && !word_i.eop && !in_desc;
  assign desc_own = group_i.member && (desc.group_id == group_i.group_id) && !own_found_q;
  assign own_slot = own_found_q && (slot_q >= own_first_q) && (slot_q <= own_last_q) &&
      (own_taken_q != own_words_q);

  // Clamp the shape of a new pattern
  always_comb begin
    shape_chains = shape_i.chains;
    if (shape_chains == '0) begin
      shape_chains = chains_t'(1);
    end else if (shape_chains > chains_t'(MAX_CHAINS)) begin
      shape_chains = chains_t'(MAX_CHAINS);
    end
    shape_bits = BITS_W'(shape_chains);
    if (shape_i.mode == MODE_COMPARE) begin
      shape_bits = BITS_W'(shape_chains) + {shape_chains, 1'b0};
    end else if (shape_i.mode == MODE_SIGN) begin
      shape_bits = {shape_chains, 1'b0};
    end
    shape_lanes = shift_lanes(shape_chains);
    shape_pack_bits = shape_bits;
    if (shape_lanes == LANES_W'(4)) begin
      shape_pack_bits = {shape_bits[BITS_W-3:0], 2'b00};
    end else if (shape_lanes == LANES_W'(2)) begin
      shape_pack_bits = {shape_bits[BITS_W-2:0], 1'b0};
    end
  end

  // Decide what to issue this cycle
  assign taking = active_q && ep_up_i;
  // Let a word in on the cycle that an issue frees its space. The window is read on the issue
  // cycle, so the word can never overwrite bits that are still on their way out.
  assign fill_after_issue = fill_q - FILL_W'(bits_q);
  assign room = (fill_q <= FILL_W'(ACC_BITS - WORD_W)) ||
      (issue_shift && (fill_after_issue <= FILL_W'(ACC_BITS - WORD_W)));
  assign cycle_ready = taking && (cycles_left_q != '0) && (fill_q >= FILL_W'(bits_q));
  // Open a pattern with the group's first word of a packet whose descriptor has pattern start
  // set. The start issues on the cycle that takes that word, and a domain that is down at that
  // word opens nothing.
  assign start_due = is_payload && own_slot && start_held_q;
  assign want_start = start_due && ep_up_i;
  assign req_abort = req_i.cmd == CMD_ABORT;
  assign req_sign = req_i.cmd == CMD_SIGN;

  // Start a packed entry only when all of its cycles are in the accumulator, so that an entry
  // never waits for the next word. A cycle goes alone when the group is too wide to pack, at the
  // tail of the pattern, and ahead of an END or a command.
  assign pack_open = lane_q != '0;
  assign can_pack = taking && (lanes_q != LANES_W'(1)) && (cycles_left_q >= 16'(lanes_q)) &&
      (fill_q >= FILL_W'(pack_bits_q));
  assign must_single = (lanes_q == LANES_W'(1)) || (cycles_left_q < 16'(lanes_q)) || is_end ||
      req_valid_i;
  assign want_unpack = taking && (pack_open || can_pack || (cycle_ready && must_single));
  assign issue_pack = pack_open || can_pack;
  assign issue_push = !issue_pack || (lane_q == LANE_W_IDX'(lanes_q - 1'b1));

  // Count only the commands in flight that will be pushed
  assign inflight = INFLIGHT_W'(p1_valid_q && p1_push_q) + INFLIGHT_W'(p2_valid_q && p2_push_q) +
      INFLIGHT_W'(p3_valid_q && p3_push_q) + INFLIGHT_W'(p4_valid_q);
  // Issue only while the queue has an entry free for every command in flight, so the
  // pipeline never has to stall
  assign credit_ok = !ep_up_i || (queue_free_i > FREE_W'(inflight));
  // A SIGN takes two entries, so it also waits for a second free one
  assign credit_pair = !ep_up_i || (queue_free_i > FREE_W'(inflight) + FREE_W'(1));

  // No word of a SHIFT can be at the head in the cycle after a SIGN, and the accumulator had no
  // cycle ready when the SIGN was granted, so only a request can meet the second entry
  assign issue_start = want_start && credit_ok && !pack_open;
  assign req_ready_o = credit_ok && (credit_pair || !req_sign) && !pack_open && !pair_q &&
      !want_start && (req_abort || (!want_unpack && !is_end));
  assign req_grant = req_valid_i && req_ready_o;
  assign issue_shift = want_unpack && credit_ok &&
      (pack_open || (!want_start && !(req_valid_i && req_abort)));
  assign issue_end = is_end && credit_ok && !want_unpack;
  assign issue = issue_start || issue_shift || issue_end || req_grant || pair_q;

  // Accept the head word
  always_comb begin
    word_ready_o = 1'b0;
    if (is_end) begin
      word_ready_o = issue_end;
    end else if (is_desc_first || is_desc_second) begin
      word_ready_o = 1'b1;
    end else if (want_start) begin
      word_ready_o = issue_start;
    end else if (is_payload) begin
      word_ready_o = !(own_slot && taking) || room;
    end
  end

  assign word_fire = word_valid_i && word_ready_o;
  // The word that opens a pattern goes into the emptied accumulator
  assign start_fill = issue_start && (length_i != '0);
  assign acc_write = word_fire && is_payload && own_slot && (start_due ? start_fill : taking);
  assign pattern_done = issue_shift && (cycles_left_q == 16'd1);
  assign discard = (req_grant && req_abort) || (issue_end && !end_word.good) ||
      (active_q && !ep_up_i);

  // Track the frame
  always_comb begin
    desc_left_d = desc_left_q;
    desc_second_d = desc_second_q;
    own_hit_d = own_hit_q;
    own_found_d = own_found_q;
    frame_sum_d = frame_sum_q;
    frame_last_d = frame_last_q;
    own_first_d = own_first_q;
    own_last_d = own_last_q;
    own_words_d = own_words_q;
    own_taken_d = own_taken_q;
    slot_d = slot_q;

    if (shift_hdr_i) begin
      desc_left_d = {shift_groups_i, 1'b0};
      desc_second_d = 1'b0;
      own_hit_d = 1'b0;
      own_found_d = 1'b0;
      frame_sum_d = '0;
      frame_last_d = '0;
      own_taken_d = '0;
      slot_d = '0;
    end else if (word_fire && is_desc_first) begin
      desc_left_d = desc_left_q - 1'b1;
      desc_second_d = 1'b1;
      frame_sum_d = frame_sum_q + frame_t'(desc.frame_words);
      frame_last_d = frame_sum_q + frame_t'(desc.frame_words) - 1'b1;
      own_hit_d = desc_own;
      if (desc_own) begin
        own_found_d = 1'b1;
        own_first_d = frame_sum_q;
        own_last_d  = frame_sum_q + frame_t'(desc.frame_words) - 1'b1;
        own_words_d = desc.words;
      end
    end else if (word_fire && is_desc_second) begin
      desc_left_d = desc_left_q - 1'b1;
      desc_second_d = 1'b0;
      own_hit_d = 1'b0;
    end else if (word_fire && is_payload) begin
      slot_d = (slot_q == frame_last_q) ? '0 : slot_q + 1'b1;
      if (own_slot) begin
        own_taken_d = own_taken_q + 1'b1;
      end
    end
  end

  // Hold a pattern start until the group's first word, and drop it at the packet's END, at an
  // abort or at the next SHIFT header
  always_comb begin
    start_held_d = start_held_q;
    start_id_d   = start_id_q;
    if (shift_hdr_i) begin
      start_held_d = 1'b0;
    end else if (word_fire && is_desc_first && desc_own) begin
      start_held_d = desc.pattern_start;
    end else if (word_fire && is_desc_second && own_hit_q && start_held_q) begin
      start_id_d = desc_id.pattern_id;
    end else if ((word_fire && (is_end || start_due)) || (req_grant && req_abort)) begin
      start_held_d = 1'b0;
    end
  end

  // Follow the open pattern
  assign read_sum = (POS_W + 1)'(read_pos_q) + (POS_W + 1)'(bits_q);

  always_comb begin
    active_d = active_q;
    cycles_left_d = cycles_left_q;
    bits_d = bits_q;
    chains_d = chains_q;
    mode_d = mode_q;
    fill_d = fill_q;
    read_pos_d = read_pos_q;
    write_lane_d = write_lane_q;
    lanes_d = lanes_q;
    pack_bits_d = pack_bits_q;
    lane_d = lane_q;

    if (issue_start) begin
      active_d = length_i != '0;
      cycles_left_d = length_i;
      bits_d = shape_bits;
      chains_d = shape_chains;
      mode_d = shape_i.mode;
      fill_d = start_fill ? FILL_W'(WORD_W) : '0;
      read_pos_d = '0;
      write_lane_d = start_fill ? lane_step(write_high) : '0;
      lanes_d = shape_lanes;
      pack_bits_d = shape_pack_bits;
      lane_d = '0;
    end else if (discard || pattern_done) begin
      active_d = 1'b0;
      cycles_left_d = '0;
      fill_d = '0;
      read_pos_d = '0;
      write_lane_d = '0;
      lane_d = '0;
    end else begin
      if (acc_write) begin
        write_lane_d = lane_step(write_high);
      end
      if (issue_shift) begin
        read_pos_d = POS_W'(read_sum);
        if (read_sum >= (POS_W + 1)'(ACC_BITS)) begin
          read_pos_d = POS_W'(read_sum - (POS_W + 1)'(ACC_BITS));
        end
        cycles_left_d = cycles_left_q - 1'b1;
        lane_d = (issue_pack && !issue_push) ? lane_q + 1'b1 : '0;
      end
      fill_d = fill_q + (acc_write ? FILL_W'(WORD_W) : '0) - (issue_shift ? FILL_W'(bits_q) : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_left_q   <= '0;
      desc_second_q <= 1'b0;
      own_hit_q     <= 1'b0;
      own_found_q   <= 1'b0;
      frame_sum_q   <= '0;
      frame_last_q  <= '0;
      own_first_q   <= '0;
      own_last_q    <= '0;
      own_words_q   <= '0;
      own_taken_q   <= '0;
      slot_q        <= '0;
      start_held_q  <= 1'b0;
      start_id_q    <= '0;
      active_q      <= 1'b0;
      cycles_left_q <= '0;
      bits_q        <= BITS_W'(1);
      chains_q      <= chains_t'(1);
      mode_q        <= MODE_OFF;
      fill_q        <= '0;
      read_pos_q    <= '0;
      write_lane_q  <= '0;
      lanes_q       <= LANES_W'(1);
      pack_bits_q   <= BITS_W'(1);
      lane_q        <= '0;
    end else begin
      desc_left_q   <= desc_left_d;
      desc_second_q <= desc_second_d;
      own_hit_q     <= own_hit_d;
      own_found_q   <= own_found_d;
      frame_sum_q   <= frame_sum_d;
      frame_last_q  <= frame_last_d;
      own_first_q   <= own_first_d;
      own_last_q    <= own_last_d;
      own_words_q   <= own_words_d;
      own_taken_q   <= own_taken_d;
      slot_q        <= slot_d;
      start_held_q  <= start_held_d;
      start_id_q    <= start_id_d;
      active_q      <= active_d;
      cycles_left_q <= cycles_left_d;
      bits_q        <= bits_d;
      chains_q      <= chains_d;
      mode_q        <= mode_d;
      fill_q        <= fill_d;
      read_pos_q    <= read_pos_d;
      write_lane_q  <= write_lane_d;
      lanes_q       <= lanes_d;
      pack_bits_q   <= pack_bits_d;
      lane_q        <= lane_d;
    end
  end

  // Step a lane index around the accumulator
  function automatic logic [LANE_SEL_W-1:0] lane_step(input logic [LANE_SEL_W-1:0] lane);
    return (lane == LANE_SEL_W'(ACC_LANES - 1)) ? '0 : lane + 1'b1;
  endfunction

  // Store the group's words, from lane 0 for the word that opens a pattern
  assign write_low  = start_due ? '0 : write_lane_q;
  assign write_high = lane_step(write_low);

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < ACC_LANES; lane++) begin
      if (acc_write && (LANE_SEL_W'(lane) == write_low)) begin
        acc_q[lane] <= word_i.data[LANE_W-1:0];
      end else if (acc_write && (LANE_SEL_W'(lane) == write_high)) begin
        acc_q[lane] <= word_i.data[WORD_W-1:LANE_W];
      end
    end
  end

  // Build the issued command
  always_comb begin
    start_arg = '0;
    start_arg.length = length_i;
    start_arg.pattern_id = start_id_q;
    start_arg.divider = (shape_i.divider == '0) ? 8'd1 : shape_i.divider;
    start_arg.mode = shape_i.mode;
    start_arg.chains = shape_chains;

    pair_arg = '0;
    pair_arg.expected = pair_expected_q;

    end_arg = '0;
    end_arg.good = end_word.good;
    end_arg.load_open = active_q;

    issue_cmd = pair_q ? CMD_SEXPECT : req_i.cmd;
    issue_arg = pair_q ? CMD_ARG_W'(pair_arg) : req_i.arg;
    if (issue_start) begin
      issue_cmd = CMD_START;
      issue_arg = CMD_ARG_W'(start_arg);
    end else if (issue_shift) begin
      issue_cmd = CMD_SHIFT;
      issue_arg = '0;
    end else if (issue_end) begin
      issue_cmd = CMD_END;
      issue_arg = CMD_ARG_W'(end_arg);
    end
  end

  // Select the cycle's lanes
  assign first_lane = read_pos_q[FINE_W+:LANE_SEL_W];

  always_comb begin
    for (int lane = 0; lane < WINDOW_LANES; lane++) begin
      logic [LANE_SEL_W:0] source;
      source = first_lane + LANE_SEL_W'(lane);
      if (source >= (LANE_SEL_W + 1)'(ACC_LANES)) begin
        source = source - (LANE_SEL_W + 1)'(ACC_LANES);
      end
      window[lane] = acc_q[LANE_SEL_W'(source)];
    end
  end

  // Align to the first bit
  assign fine_shifted = p1_data_q >> p1_fine_q;

  // Split stimulus, expected and mask
  assign chain_mask = LANE_CHANS'((32'd1 << p2_chains_q) - 1);
  assign expect_shifted = LANE_CHANS'(p2_data_q >> p2_chains_q);
  assign mask_shifted = LANE_CHANS'(p2_data_q >> {p2_chains_q, 1'b0});

  always_comb begin
    split.stim = p2_data_q[LANE_CHANS-1:0] & chain_mask;
    split.expect_bits = '0;
    split.mask = '0;
    case (p2_mode_q)
      MODE_OFF: ;
      MODE_COMPARE: begin
        split.expect_bits = expect_shifted & chain_mask;
        split.mask = mask_shifted & chain_mask;
      end
      // The mask bits follow the stimulus directly in signature mode
      MODE_SIGN: split.mask = expect_shifted & chain_mask;
      MODE_SIGN_UNMASKED: split.mask = '1;
      default: ;
    endcase
  end

  // Hold the second entry of a granted SIGN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= 1'b0;
    end else begin
      pair_q <= req_grant && req_sign;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_grant && req_sign) begin
      pair_drop_q <= !ep_up_i;
      pair_expected_q <= req_expected_i;
    end
  end

  // Advance the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= issue;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p3_valid_q && p3_push_q;
    end
  end

  always_ff @(posedge clk_i) begin
    // Drop both entries of a SIGN or neither
    p1_drop_q <= pair_q ? pair_drop_q : !ep_up_i;
    p1_push_q <= !issue_shift || issue_push;
    p1_pack_q <= issue_shift && issue_pack;
    p1_lane_q <= lane_q;
    p1_cmd_q <= issue_cmd;
    p1_data_q <= issue_shift ? window : WINDOW_W'(issue_arg);
    p1_fine_q <= read_pos_q[FINE_W-1:0];
    p1_chains_q <= chains_q;
    p1_mode_q <= mode_q;

    p2_drop_q <= p1_drop_q;
    p2_push_q <= p1_push_q;
    p2_pack_q <= p1_pack_q;
    p2_lane_q <= p1_lane_q;
    p2_cmd_q <= p1_cmd_q;
    p2_data_q <= (p1_cmd_q == CMD_SHIFT) ? fine_shifted[CMD_ARG_W-1:0] : p1_data_q[CMD_ARG_W-1:0];
    p2_chains_q <= p1_chains_q;
    p2_mode_q <= p1_mode_q;

    p3_drop_q <= p2_drop_q;
    p3_push_q <= p2_push_q;
    p3_pack_q <= p2_pack_q;
    p3_lane_q <= p2_lane_q;
    p3_cmd_q <= p2_cmd_q;
    p3_data_q <= (p2_cmd_q == CMD_SHIFT) ? CMD_ARG_W'(split) : p2_data_q;
    p3_chains_q <= p2_chains_q;

    p4_drop_q <= p3_drop_q;
    p4_cmd_q <= p3_pack_q ? CMD_PACK : p3_cmd_q;
    p4_arg_q <= p3_pack_q ? CMD_ARG_W'(pack_merged) : p3_data_q;
  end

  // Place the cycle in its lane of the packed entry
  assign p3_lanes = shift_lanes(p3_chains_q);
  assign p3_split = cmd_shift_t'(p3_data_q);

  always_comb begin
    pack_merged = pack_q;
    for (int b = 0; b < LANE_CHANS; b++) begin
      if (p3_lanes == LANES_W'(4)) begin
        if (LANE_W_IDX'(b / 4) == p3_lane_q) begin
          pack_merged.stim[b] = p3_split.stim[b%4];
          pack_merged.expect_bits[b] = p3_split.expect_bits[b%4];
          pack_merged.mask[b] = p3_split.mask[b%4];
        end
      end else if (LANE_W_IDX'(b / 8) == p3_lane_q) begin
        pack_merged.stim[b] = p3_split.stim[b%8];
        pack_merged.expect_bits[b] = p3_split.expect_bits[b%8];
        pack_merged.mask[b] = p3_split.mask[b%8];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p3_valid_q && p3_pack_q) begin
      pack_q <= pack_merged;
    end
  end

  // Push or count. A CMD_SEXPECT goes only right behind its pushed CMD_SIGN, so the queue never
  // holds one alone even if its up flag changed between the two.
  assign queue_valid_o = p4_valid_q && !p4_drop_q && queue_up_i &&
      ((p4_cmd_q != CMD_SEXPECT) || sign_pushed_q);
  assign p4_sign = cmd_sign_t'(p4_arg_q);

  always_comb begin
    queue_cmd_o.commit = 1'b0;
    queue_cmd_o.cmd    = p4_cmd_q;
    queue_cmd_o.arg    = p4_arg_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sign_pushed_q <= 1'b0;
    end else begin
      sign_pushed_q <= queue_valid_o && (p4_cmd_q == CMD_SIGN);
    end
  end

  // Count dropped commands, and the group's words while the domain is down. A status query and a
  // SIGN with CHECK or REPORT set are answered by the network side, so they are not counted, and a
  // SIGN counts once.
  assign count_drop = (p4_cmd_q != CMD_STATUS) && (p4_cmd_q != CMD_SEXPECT) &&
      !((p4_cmd_q == CMD_SIGN) && (p4_sign.check || p4_sign.report));
  assign dropped_o = 2'(p4_valid_q && (p4_drop_q || !queue_up_i) && count_drop) +
      2'(word_fire && is_payload && own_slot && !ep_up_i);
  assign idle_o = !p1_valid_q && !p2_valid_q && !p3_valid_q && !p4_valid_q && !pack_open && !pair_q;

  // Nothing but ENDs on the way to the queue
  assign ends_only_o = !(p1_valid_q && (p1_cmd_q != CMD_END)) &&
      !(p2_valid_q && (p2_cmd_q != CMD_END)) && !(p3_valid_q && (p3_cmd_q != CMD_END)) &&
      !(p4_valid_q && (p4_cmd_q != CMD_END)) && !pack_open && !pair_q;

  // Checks
  `CTM_ASSERT(push_has_credit, clk_i, rst_ni, queue_valid_o |-> queue_free_i != '0)
  `CTM_ASSERT(push_refused_only_going_down, clk_i, rst_ni,
              queue_valid_o && !queue_ready_i |=> !queue_up_i)
  `CTM_ASSERT(fill_in_range, clk_i, rst_ni, fill_q <= FILL_W'(ACC_BITS))
  `CTM_ASSERT(write_has_room, clk_i, rst_ni, acc_write |-> room)
  `CTM_ASSERT(one_issue, clk_i, rst_ni, $onehot0({issue_start, issue_shift, issue_end, req_grant,
                                                  pair_q}))
  `CTM_ASSERT(sign_two_credits, clk_i, rst_ni,
              req_grant && req_sign && ep_up_i |-> queue_free_i > FREE_W'(inflight) + FREE_W'(1))
  `CTM_ASSERT(sign_push_two_free, clk_i, rst_ni,
              queue_valid_o && (queue_cmd_o.cmd == CMD_SIGN) |-> queue_free_i >= FREE_W'(2))
  `CTM_ASSERT(
      sexpect_after_sign, clk_i, rst_ni,
      p4_valid_q && (p4_cmd_q == CMD_SIGN) |=> p4_valid_q && (p4_cmd_q == CMD_SEXPECT) && (p4_drop_q == $past
      (p4_drop_q)))
  `CTM_ASSERT(
      sexpect_pushed_after_sign, clk_i, rst_ni,
      queue_valid_o && (queue_cmd_o.cmd == CMD_SIGN) |=> !queue_up_i || (queue_valid_o && (queue_cmd_o.cmd == CMD_SEXPECT)))
  `CTM_ASSERT(sexpect_only_after_sign, clk_i, rst_ni,
              queue_valid_o && (queue_cmd_o.cmd == CMD_SEXPECT) |-> sign_pushed_q)
  `CTM_ASSERT(shift_has_bits, clk_i, rst_ni, issue_shift |-> fill_q >= FILL_W'(bits_q))
  `CTM_ASSERT(open_pack_has_cycle, clk_i, rst_ni, pack_open && taking |-> cycle_ready)
  `CTM_ASSERT(pack_within_pattern, clk_i, rst_ni,
              issue_shift && issue_pack && pattern_done |-> issue_push)
  `CTM_ASSERT(pack_lane_in_range, clk_i, rst_ni, pack_open |-> LANES_W'(lane_q) < lanes_q)
  `CTM_ASSERT(word_held, clk_i, rst_ni,
              word_valid_i && !word_ready_o && !shift_hdr_i |=> word_valid_i && $stable(word_i))
  `CTM_ASSERT(start_with_own_word, clk_i, rst_ni,
              issue_start |-> is_payload && own_slot && start_held_q && word_fire)
  `CTM_ASSERT(start_before_first_word, clk_i, rst_ni, start_held_q |-> own_taken_q == '0)
  `CTM_ASSERT(start_held_in_own_packet, clk_i, rst_ni, start_held_q |-> own_found_q)
  `CTM_ASSERT(start_dropped_at_end, clk_i, rst_ni, word_fire && is_end |=> !start_held_q)
  `CTM_ASSERT(start_dropped_at_header, clk_i, rst_ni, shift_hdr_i |=> !start_held_q)
  `CTM_ASSERT(start_dropped_at_abort, clk_i, rst_ni, req_grant && req_abort |=> !start_held_q)
  `CTM_ASSERT(end_open_only_with_load, clk_i, rst_ni,
              issue_end && end_arg.load_open |-> cycles_left_q != '0)
  `CTM_ASSERT_INIT(chans_in_range, (MAX_CHAINS >= 1) && (MAX_CHAINS <= LANE_CHANS))

endmodule
