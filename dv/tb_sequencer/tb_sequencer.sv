// Sequencer, broadcast root and egress testbench

`timescale 1ns / 1ps

module tb_sequencer;
  import ctm_pkg::*;

  import "DPI-C" function int unsigned ctm_zlib_crc32_word(
    input int unsigned crc,
    input int unsigned word
  );

  localparam int unsigned NB = NUM_BRANCHES;
  localparam int unsigned NH = HOPS;
  localparam int unsigned NE = NUM_EP;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int DRAIN_CYCLES = 20_000;
  localparam int SEQUENCE_WRITES = 300;

  // Expected forward message
  class fwd_msg;
    fwd_t words[$];
    logic [NE-1:0] ep_mask;
    string what;
  endclass

  // Response packet as it reaches the egress, without its CRC
  class rsp_pkt;
    word_t words[$];
    string what;
  endclass

  // Acknowledgment chain outcome of one broadcast write
  class ack_plan;
    logic [7:0] tag;
    int missed_ids[$];
    int clear_delay;
    int done_delay[NB];
  endclass

  // Clock, reset and wiring
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  logic                   frm_valid = 1'b0;
  frm_t                   frm = '0;
  logic                   frm_ready;
  logic                   fwd_valid;
  fwd_t                   fwd;
  logic                   fwd_ready = 1'b0;
  logic  [NB-1:0][NH-1:0] branch_mask;
  logic                   cfg_issue;
  logic  [   7:0]         cfg_tag;
  logic                   cfg_done;
  ack_t                   cfg_result;
  ack_t  [NB-1:0]         branch_ack;
  logic                   root_valid;
  rsp_t                   root_rsp;
  logic                   root_ready;
  logic                   fab_valid = 1'b0;
  rsp_t                   fab_rsp = '0;
  logic                   fab_ready;
  logic                   out_valid;
  word_t                  out_data;
  logic                   out_last;
  logic                   out_ready = 1'b0;
  logic  [  15:0]         link_errors = '0;
  logic  [  15:0]         header_errors = '0;
  logic  [  15:0]         lost_responses = '0;
  logic  [  15:0]         overflow = '0;
  logic                   synced = 1'b0;
  logic  [  31:0]         framer_words = '0;
  word_t                  status;

  ctm_sequencer u_sequencer (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .frm_valid_i      (frm_valid),
      .frm_i            (frm),
      .frm_ready_o      (frm_ready),
      .fwd_valid_o      (fwd_valid),
      .fwd_o            (fwd),
      .fwd_ready_i      (fwd_ready),
      .fwd_branch_mask_o(branch_mask),
      .cfg_issue_o      (cfg_issue),
      .cfg_tag_o        (cfg_tag),
      .cfg_done_i       (cfg_done),
      .cfg_result_i     (cfg_result),
      .rsp_valid_o      (root_valid),
      .rsp_o            (root_rsp),
      .rsp_ready_i      (root_ready),
      .link_errors_i    (link_errors),
      .header_errors_i  (header_errors),
      .lost_responses_i (lost_responses),
      .overflow_i       (overflow),
      .synced_i         (synced),
      .words_i          (framer_words),
      .status_o         (status)
  );

  ctm_bcast_root u_bcast_root (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .issue_i     (cfg_issue),
      .tag_i       (cfg_tag),
      .branch_ack_i(branch_ack),
      .done_o      (cfg_done),
      .result_o    (cfg_result)
  );

  ctm_egress u_egress (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .root_valid_i(root_valid),
      .root_i      (root_rsp),
      .root_ready_o(root_ready),
      .fab_valid_i (fab_valid),
      .fab_i       (fab_rsp),
      .fab_ready_o (fab_ready),
      .out_valid_o (out_valid),
      .out_data_o  (out_data),
      .out_last_o  (out_last),
      .out_ready_i (out_ready)
  );

  // Scoreboard state
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  frm_t drive_queue[$];
  fwd_msg fwd_expect[$];
  rsp_pkt root_expect[$];
  rsp_pkt fab_expect[$];
  rsp_pkt inject_queue[$];
  ack_plan plan_queue[$];

  int frm_gap_pct = 0;
  int fwd_stall_pct = 0;
  int out_stall_pct = 0;
  int inject_pct = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit ok, string message);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, message);
    end
  endfunction

  // Header check, byte-wise from a table
  logic [7:0] crc8_table[256];

  function automatic void build_crc8_table();
    for (int i = 0; i < 256; i++) begin
      logic [7:0] value;
      value = 8'(i);
      for (int k = 0; k < 8; k++)
      value = value[7] ? ({value[6:0], 1'b0} ^ 8'h07) : {value[6:0], 1'b0};
      crc8_table[i] = value;
    end
  endfunction

  function automatic word_t tb_hdr(logic [3:0] ptype, logic [3:0] aux, logic [15:0] length);
    logic [7:0] check_bits;
    check_bits = crc8_table[{ptype, aux}];
    check_bits = crc8_table[check_bits^length[15:8]];
    check_bits = crc8_table[check_bits^length[7:0]];
    return {ptype, check_bits, aux, length};
  endfunction

  function automatic word_t zlib_crc(word_t words[$]);
    int unsigned crc;
    crc = 0;
    foreach (words[i]) crc = ctm_zlib_crc32_word(crc, words[i]);
    return crc;
  endfunction

  function automatic fwd_t fw(bit sop, bit eop, bit mask, word_t data);
    fwd_t word;
    word.sop  = sop;
    word.eop  = eop;
    word.mask = mask;
    word.data = data;
    return word;
  endfunction

  // Reference model
  logic [15:0] model_errors;
  logic [15:0] model_tag;
  logic model_complete;
  logic [7:0] model_first;
  logic [7:0] model_missed;

  function automatic void model_reset();
    model_errors = '0;
    model_tag = '0;
    model_complete = 1'b1;
    model_first = 8'hFF;
    model_missed = '0;
  endfunction

  function automatic void expect_fwd(fwd_t words[$], logic [NE-1:0] ep_mask, string what);
    fwd_msg message;
    message = new();
    message.words = words;
    message.ep_mask = ep_mask;
    message.what = what;
    fwd_expect.push_back(message);
  endfunction

  function automatic void expect_root(word_t words[$], string what);
    rsp_pkt packet;
    packet = new();
    packet.words = words;
    packet.what = what;
    root_expect.push_back(packet);
  endfunction

  function automatic void expect_error(logic [7:0] code, word_t word, string what);
    fwd_t abort_words[$];
    model_errors = (model_errors == 16'hFFFF) ? model_errors : model_errors + 16'd1;
    expect_root('{tb_hdr(PKT_ERROR, 4'd0, 16'd2), {model_errors, code, 8'hFF}, word}, {
                "ERROR after ", what});
    abort_words.push_back(fw(1, 1, 0, {MSG_ABORT, 28'd0}));
    expect_fwd(abort_words, '0, "ABORT");
  endfunction

  function automatic logic [NE-1:0] mask_from_words(word_t words[$], int first);
    logic [NE-1:0] mask;
    for (int ep = 0; ep < NE; ep++) mask[ep] = words[first+ep/32][ep%32];
    return mask;
  endfunction

  function automatic logic [NE-1:0] one_endpoint(int ep);
    logic [NE-1:0] mask;
    mask = '0;
    if (ep < NE) mask[ep] = 1'b1;
    return mask;
  endfunction

  function automatic bit format_ok(logic [3:0] ptype, logic [3:0] aux, word_t payload[$]);
    int length;
    length = payload.size();
    case (ptype)
      4'h1: return (length == 2 && payload[0][31]) || (length == 7 && !payload[0][31]);
      4'h2: return aux >= 1 && aux <= 8 && length >= 2 * aux;
      4'h3, 4'h4: return length == 1;
      4'h5: return (length == 1 && payload[0][31]) || (length == 6 && !payload[0][31]);
      4'h6: return length >= 1 && length <= 63;
      4'h7: return length == 3;
      default: return 0;
    endcase
  endfunction

  // Plan the acknowledgment chain of one write and predict its CFG_DONE
  function automatic void model_cfg(word_t payload[$]);
    fwd_t words[$];
    logic [NE-1:0] targets;
    ack_plan plan;
    int candidates[$];
    int missed;
    logic [7:0] first;

    model_tag = model_tag + 16'd1;
    targets   = payload[0][31] ? '1 : mask_from_words(payload, 2);
    words.push_back(fw(1, 0, 0, {MSG_CFG, 4'd0, model_tag[7:0], 8'd0, payload[0][7:0]}));
    words.push_back(fw(0, 0, 1, 32'd0));
    words.push_back(fw(0, 1, 0, payload[1]));
    expect_fwd(words, targets, "CFG");

    plan = new();
    plan.tag = model_tag[7:0];
    plan.clear_delay = $urandom_range(2, 6);
    foreach (plan.done_delay[b]) plan.done_delay[b] = plan.clear_delay + $urandom_range(1, 60);
    for (int ep = 0; ep < NE; ep++) if (targets[ep]) candidates.push_back(ep);
    if (candidates.size() > 0 && $urandom_range(1, 0) == 1) begin
      int count;
      count = $urandom_range(1, 6);
      for (int i = 0; i < count; i++) begin
        int pick;
        bit seen;
        pick = candidates[$urandom_range(candidates.size()-1, 0)];
        seen = 0;
        foreach (plan.missed_ids[j]) if (plan.missed_ids[j] == pick) seen = 1;
        if (!seen) plan.missed_ids.push_back(pick);
      end
    end
    plan_queue.push_back(plan);

    missed = plan.missed_ids.size();
    first  = 8'hFF;
    foreach (plan.missed_ids[i]) if (plan.missed_ids[i] < first) first = 8'(plan.missed_ids[i]);
    model_missed = 8'(missed);
    model_first = first;
    model_complete = missed == 0;
    expect_root(
        '{
            tb_hdr(PKT_CFG_DONE, 4'd0, 16'd2),
            {model_tag, 7'd0, !model_complete, 8'hFF},
            {8'd0, payload[0][7:0], model_first, model_missed}
        },
        "CFG_DONE");
  endfunction

  // Predict what one framed packet produces
  function automatic void model_packet(logic [3:0] ptype, logic [3:0] aux, word_t payload[$],
                                       bit crc_good, int cut_at, string what);
    word_t header;
    bit cut;
    bit known;
    fwd_t words[$];

    header = tb_hdr(ptype, aux, 16'(payload.size()));
    cut = cut_at >= 0;
    known = ptype inside {[4'h1 : 4'h7]};

    // SHIFT streams through even when it ends badly
    if (ptype == 4'h2 && format_ok(ptype, aux, payload)) begin
      words.push_back(fw(1, 0, 0, {MSG_SHIFT, 4'd0, 8'd0, 12'd0, aux}));
      foreach (payload[i]) if (!cut || i < cut_at) words.push_back(fw(0, 0, 0, payload[i]));
      words.push_back(fw(0, 1, 0, {!cut && crc_good, 31'd0}));
      expect_fwd(words, '0, what);
      if (cut) expect_error(ERR_CUT, header, what);
      else if (!crc_good) expect_error(ERR_CRC, header, what);
      return;
    end

    if (cut) begin
      expect_error(ERR_CUT, header, what);
      return;
    end
    if (!crc_good) begin
      expect_error(ERR_CRC, header, what);
      return;
    end
    if (!known) begin
      expect_error(ERR_TYPE, header, what);
      return;
    end
    if (!format_ok(ptype, aux, payload)) begin
      expect_error(ERR_LENGTH, header, what);
      return;
    end

    case (ptype)
      4'h1: model_cfg(payload);
      4'h3: begin
        words.push_back(fw(1, 1, 0, {MSG_LAUNCH, 4'd0, 6'd0, payload[0][17:16], payload[0][15:0]}));
        expect_fwd(words, '0, what);
      end
      4'h4: begin
        words.push_back(fw(1, 0, 0, {MSG_UNLOAD, 4'd0, 8'd0, payload[0][15:0]}));
        words.push_back(fw(0, 1, 1, 32'd0));
        expect_fwd(words, one_endpoint(payload[0][23:16]), what);
      end
      4'h5: begin
        words.push_back(fw(1, 0, 0, {MSG_STATUS, 4'd0, payload[0][7:0], 16'd0}));
        words.push_back(fw(0, 1, 1, 32'd0));
        expect_fwd(words, payload[0][31] ? '1 : mask_from_words(payload, 1), what);
        if (payload[0][30]) begin
          expect_root(
              '{
                  tb_hdr(PKT_STATUS_RSP, 4'd0, 16'd6),
                  {8'd0, payload[0][7:0], 8'd0, 8'hFF},
                  {link_errors, model_errors},
                  {header_errors, lost_responses},
                  {overflow, 8'd0, model_tag[7:0]},
                  {15'd0, model_complete, model_first, model_missed},
                  framer_words
              },
              "root STATUS_RSP");
        end
      end
      4'h7: begin
        words.push_back(fw(1, 0, 0, {MSG_SIGN, 4'd0, payload[0][31:30], 6'd0, payload[0][15:0]}));
        words.push_back(fw(0, 0, 0, {16'd0, payload[1][15:0]}));
        words.push_back(fw(0, 1, 0, payload[2]));
        expect_fwd(words, '0, what);
      end
      default: begin
        words.push_back(fw(1, 0, 0, {MSG_WRAP, 4'd0, 8'd0, 16'(payload.size() - 1)}));
        words.push_back(fw(0, payload.size() == 1, 1, 32'd0));
        for (int i = 1; i < payload.size(); i++)
        words.push_back(fw(0, i == payload.size() - 1, 0, payload[i]));
        expect_fwd(words, one_endpoint(payload[0][7:0]), what);
      end
    endcase
  endfunction

  // Stimulus builders
  function automatic frm_t beat(frm_kind_e kind, bit good, word_t data);
    frm_t value;
    value.kind = kind;
    value.good = good;
    value.data = data;
    return value;
  endfunction

  function automatic void send(logic [3:0] ptype, logic [3:0] aux, word_t payload[$],
                               bit crc_good = 1, int cut_at = -1, string what = "packet");
    word_t header;
    word_t covered[$];
    header = tb_hdr(ptype, aux, 16'(payload.size()));
    covered.push_back(header);
    drive_queue.push_back(beat(FRM_HDR, 1, header));
    for (int i = 0; i < payload.size() && (cut_at < 0 || i < cut_at); i++) begin
      drive_queue.push_back(beat(FRM_DATA, 1, payload[i]));
      covered.push_back(payload[i]);
    end
    if (cut_at >= 0) begin
      drive_queue.push_back(beat(FRM_ERR, 0, {24'd0, ERR_CUT}));
    end else begin
      word_t crc;
      crc = zlib_crc(covered);
      drive_queue.push_back(beat(FRM_CRC, crc_good, crc_good ? crc : ~crc));
    end
    model_packet(ptype, aux, payload, crc_good, cut_at, what);
  endfunction

  function automatic void send_header_error();
    word_t data;
    data = {$urandom(), ERR_HDR_CHECK};
    drive_queue.push_back(beat(FRM_ERR, 0, data));
    expect_error(ERR_HDR_CHECK, data, "header check");
  endfunction

  function automatic void random_mask_words(ref word_t payload[$]);
    int density;
    density = $urandom_range(3, 0);
    for (int k = 0; k < MASK_WORDS; k++) begin
      word_t word;
      case (density)
        0: word = '0;
        1: word = $urandom() & $urandom() & $urandom();
        2: word = $urandom();
        default: word = '1;
      endcase
      payload.push_back(word);
    end
  endfunction

  function automatic void payload_cfg(ref word_t payload[$], input bit all_domains);
    payload.push_back({all_domains, 15'($urandom()), 8'd0, 8'($urandom_range(4, 0))});
    payload.push_back($urandom());
    if (!all_domains) random_mask_words(payload);
  endfunction

  function automatic void payload_status(ref word_t payload[$], input bit all_domains,
                                         input bit root);
    payload.push_back({all_domains, root, 22'd0, 8'($urandom())});
    if (!all_domains) random_mask_words(payload);
  endfunction

  function automatic void payload_shift(ref word_t payload[$], output logic [3:0] groups,
                                        input int frames);
    groups = 4'($urandom_range(8, 1));
    for (int i = 0; i < 2 * groups + frames; i++) payload.push_back($urandom());
  endfunction

  function automatic void payload_sign(ref word_t payload[$], input bit check_flag,
                                       input bit report);
    payload.push_back({check_flag, report, 14'($urandom()), 16'($urandom())});
    payload.push_back($urandom());
    payload.push_back($urandom());
  endfunction

  function automatic int random_endpoint();
    return ($urandom_range(9, 0) == 0) ? $urandom_range(255, NE) : $urandom_range(NE - 1, 0);
  endfunction

  // One random good packet of the given type
  function automatic void build_good(int kind, ref logic [3:0] ptype, ref logic [3:0] aux,
                                     ref word_t payload[$]);
    aux = 4'd0;
    case (kind)
      0: begin
        ptype = 4'h1;
        payload_cfg(payload, $urandom_range(1, 0));
      end
      1: begin
        ptype = 4'h2;
        payload_shift(payload, aux, $urandom_range(40, 0));
      end
      2: begin
        ptype = 4'h3;
        payload.push_back({14'd0, 2'($urandom_range(3, 1)), 16'($urandom())});
      end
      3: begin
        ptype = 4'h4;
        payload.push_back({8'd0, 8'(random_endpoint()), 16'($urandom())});
      end
      4: begin
        ptype = 4'h5;
        payload_status(payload, $urandom_range(1, 0), $urandom_range(1, 0));
      end
      6: begin
        ptype = 4'h7;
        payload_sign(payload, $urandom_range(1, 0), $urandom_range(1, 0));
      end
      default: begin
        int words;
        ptype = 4'h6;
        words = ($urandom_range(4, 0) == 0) ? $urandom_range(62, 0) : $urandom_range(5, 0);
        payload.push_back({24'd0, 8'(random_endpoint())});
        for (int i = 0; i < words; i++) payload.push_back($urandom());
      end
    endcase
  endfunction

  // One packet with a bad length for its type
  function automatic void build_bad_length(ref logic [3:0] ptype, ref logic [3:0] aux,
                                           ref word_t payload[$]);
    aux = 4'd0;
    case ($urandom_range(
        10, 0
    ))
      0: begin
        ptype = 4'h1;
        payload_cfg(payload, 1'b0);
        void'(payload.pop_back());
      end
      1: begin
        ptype = 4'h1;
        payload_cfg(payload, 1'b1);
        payload.push_back($urandom());
      end
      2: begin
        ptype = 4'h1;
        payload_cfg(payload, 1'b0);
        payload[0][31] = 1'b1;
      end
      3: begin
        ptype = 4'h1;
        for (int i = 0; i < 70; i++) payload.push_back($urandom());
      end
      4: begin
        ptype = 4'h2;
        aux   = ($urandom_range(1, 0) == 0) ? 4'd0 : 4'($urandom_range(15, 9));
        for (int i = 0; i < 20; i++) payload.push_back($urandom());
      end
      5: begin
        ptype = 4'h2;
        aux   = 4'($urandom_range(8, 2));
        for (int i = 0; i < 2 * aux - 1; i++) payload.push_back($urandom());
      end
      6: begin
        ptype = 4'($urandom_range(4, 3));
        if ($urandom_range(1, 0) == 0) begin
          payload.push_back($urandom());
          payload.push_back($urandom());
        end
      end
      7: begin
        ptype = 4'h5;
        payload_status(payload, 1'b1, $urandom_range(1, 0));
        payload.push_back($urandom());
      end
      8: begin
        ptype = 4'h6;
        for (int i = 0; i < $urandom_range(70, 64); i++) payload.push_back($urandom());
      end
      9: begin
        int words;
        ptype = 4'h7;
        words = ($urandom_range(1, 0) == 0) ? $urandom_range(2, 0) : $urandom_range(63, 4);
        for (int i = 0; i < words; i++) payload.push_back($urandom());
      end
      default: begin
        ptype = 4'h6;
      end
    endcase
  endfunction

  function automatic void send_random(int error_pct);
    logic [3:0] ptype;
    logic [3:0] aux;
    word_t payload[$];
    int choice;

    choice = $urandom_range(99, 0);
    if (choice >= error_pct) begin
      build_good($urandom_range(6, 0), ptype, aux, payload);
      send(ptype, aux, payload, 1, -1, "random");
      return;
    end

    case ($urandom_range(
        5, 0
    ))
      0: begin
        build_good($urandom_range(6, 0), ptype, aux, payload);
        send(ptype, aux, payload, 0, -1, "bad CRC");
      end
      1: begin
        build_good($urandom_range(6, 0), ptype, aux, payload);
        send(ptype, aux, payload, 1, $urandom_range(payload.size() - 1, 0), "cut");
      end
      2: begin
        build_bad_length(ptype, aux, payload);
        send(ptype, aux, payload, 1, -1, "bad length");
      end
      3: begin
        ptype = 4'($urandom_range(13, 8));
        for (int i = 0; i < $urandom_range(80, 0); i++) payload.push_back($urandom());
        send(ptype, 4'($urandom()), payload, 1, -1, "unknown type");
      end
      4: begin
        build_bad_length(ptype, aux, payload);
        send(ptype, aux, payload, 0, -1, "bad length and CRC");
      end
      default: send_header_error();
    endcase
  endfunction

  // RLSHIFT beats as the decoder hands them on
  typedef enum int {
    RL_GOOD,
    RL_BAD_CRC,
    RL_CUT,
    RL_ENCODING,
    RL_SHORT_E
  } rl_close_e;

  class rl_pkt;
    logic [3:0] groups;
    word_t sent[$];
    word_t beats[$];
    int token_words[$];
    int token_starts[$];
  endclass

  int rl_sent = 0;
  int rl_longer = 0;
  int rl_shorter = 0;
  int rl_equal = 0;

  function automatic word_t rl_control(bit repeat_op, int distance, int count);
    return {1'b0, repeat_op, 9'd0, 5'(repeat_op ? distance - 1 : 0), 16'(count - 1)};
  endfunction

  // Encode greedily: a REPEAT wherever at least two words match, literals elsewhere
  function automatic void rl_encode(rl_pkt packet, word_t body[$]);
    word_t literal[$];
    int literal_start;
    int position;

    position = 0;
    literal_start = 0;
    while (position <= body.size()) begin
      int best_run;
      int best_distance;
      best_run = 0;
      best_distance = 0;
      if (position < body.size()) begin
        for (int distance = 1; distance <= 32 && distance <= position; distance++) begin
          int run;
          run = 0;
          while (position + run < body.size() && run < 65_536 &&
                 body[position+run] == body[position+run-distance])
          run++;
          if (run > best_run) begin
            best_run = run;
            best_distance = distance;
          end
        end
      end

      // Flush the open literal before a REPEAT or at the end of the body
      if ((best_run >= 2 || position == body.size() || literal.size() == 65_536) &&
          literal.size() > 0) begin
        packet.token_words.push_back(packet.sent.size());
        packet.token_starts.push_back(literal_start);
        packet.sent.push_back(rl_control(0, 0, literal.size()));
        foreach (literal[i]) packet.sent.push_back(literal[i]);
        literal.delete();
      end
      if (position == body.size()) break;

      if (best_run >= 2) begin
        packet.token_words.push_back(packet.sent.size());
        packet.token_starts.push_back(position);
        packet.sent.push_back(rl_control(1, best_distance, best_run));
        position += best_run;
      end else begin
        if (literal.size() == 0) literal_start = position;
        literal.push_back(body[position]);
        position++;
      end
    end
  endfunction

  // Draw a body of zero runs, repeated frames and random words
  function automatic void rl_body(ref word_t body[$], input int words);
    while (body.size() < words) begin
      int run;
      run = $urandom_range(12, 1);
      case ($urandom_range(
          3, 0
      ))
        0: for (int i = 0; i < run; i++) body.push_back($urandom());
        1: for (int i = 0; i < 4 * run; i++) body.push_back(32'd0);
        2: begin
          word_t value;
          value = $urandom();
          for (int i = 0; i < 3 * run; i++) body.push_back(value);
        end
        default: begin
          int distance;
          distance = $urandom_range(8, 1);
          if (body.size() < distance) body.push_back($urandom());
          else for (int i = 0; i < 5 * run; i++) body.push_back(body[body.size()-distance]);
        end
      endcase
    end
    while (body.size() > words) void'(body.pop_back());
  endfunction

  // Build a well-formed RLSHIFT of G groups
  function automatic rl_pkt rl_build(logic [3:0] groups, int body_words);
    rl_pkt packet;
    word_t body[$];
    packet = new();
    packet.groups = groups;
    packet.sent.push_back({16'd0, 16'(2 * groups + body_words)});
    for (int i = 0; i < 2 * groups; i++) begin
      packet.sent.push_back($urandom());
      packet.beats.push_back(packet.sent[$]);
    end
    rl_body(body, body_words);
    rl_encode(packet, body);
    foreach (body[i]) packet.beats.push_back(body[i]);
    return packet;
  endfunction

  // Predict the messages and responses of one RLSHIFT from the rules for type 14
  function automatic void model_rlshift(logic [3:0] groups, word_t header, word_t beats[$],
                                        rl_close_e close, string what);
    fwd_t words[$];
    logic [7:0] code;
    bit length_ok;

    length_ok = groups >= 1 && groups <= 8 && int'(header[15:0]) >= 1 + 2 * groups;
    case (close)
      RL_CUT: code = ERR_CUT;
      RL_BAD_CRC: code = ERR_CRC;
      RL_SHORT_E: code = ERR_LENGTH;
      default: code = ERR_ENCODING;
    endcase

    // Discard at the header, with the first code of cut, CRC and length
    if (!length_ok) begin
      expect_error((close == RL_CUT || close == RL_BAD_CRC) ? code : ERR_LENGTH, header, what);
      return;
    end

    words.push_back(fw(1, 0, 0, {MSG_SHIFT, 4'd0, 8'd0, 12'd0, groups}));
    foreach (beats[i]) words.push_back(fw(0, 0, 0, beats[i]));
    words.push_back(fw(0, 1, 0, {close == RL_GOOD, 31'd0}));
    expect_fwd(words, '0, what);
    if (close != RL_GOOD) expect_error(code, header, what);
  endfunction

  // Drive the header as sent, the given beats and the closing beat
  function automatic void send_rlshift(logic [3:0] groups, word_t sent[$], word_t beats[$],
                                       rl_close_e close, string what);
    word_t header;
    word_t covered[$];
    word_t crc;

    header = tb_hdr(PKT_RLSHIFT, groups, 16'(sent.size()));
    covered.push_back(header);
    foreach (sent[i]) covered.push_back(sent[i]);
    crc = zlib_crc(covered);

    drive_queue.push_back(beat(FRM_HDR, 1, header));
    foreach (beats[i]) drive_queue.push_back(beat(FRM_DATA, 1, beats[i]));
    case (close)
      RL_GOOD: drive_queue.push_back(beat(FRM_CRC, 1, crc));
      RL_BAD_CRC: drive_queue.push_back(beat(FRM_CRC, 0, ~crc));
      RL_CUT: drive_queue.push_back(beat(FRM_ERR, 0, {24'd0, ERR_CUT}));
      RL_SHORT_E: drive_queue.push_back(beat(FRM_ERR, 0, {24'd0, ERR_LENGTH}));
      default: drive_queue.push_back(beat(FRM_ERR, 0, {24'd0, ERR_ENCODING}));
    endcase

    rl_sent++;
    if (beats.size() > sent.size()) rl_longer++;
    if (beats.size() < sent.size()) rl_shorter++;
    if (beats.size() == sent.size()) rl_equal++;
    model_rlshift(groups, header, beats, close, what);
  endfunction

  function automatic void send_rl_good(logic [3:0] groups, int body_words, string what);
    rl_pkt packet;
    packet = rl_build(groups, body_words);
    send_rlshift(groups, packet.sent, packet.beats, RL_GOOD, what);
  endfunction

  // Fault one token. The decoder outputs the words of the tokens ahead of it and then closes.
  function automatic void send_rl_bad_token(logic [3:0] groups, int body_words, rl_close_e close,
                                            string what);
    rl_pkt packet;
    int token;
    int keep;
    packet = rl_build(groups, body_words);
    if (packet.token_words.size() == 0) begin
      send_rlshift(groups, packet.sent, packet.beats, close, what);
      return;
    end
    token = $urandom_range(packet.token_words.size() - 1, 0);
    packet.sent[packet.token_words[token]] |= 32'h2000_0000;
    keep = 2 * groups + packet.token_starts[token];
    while (packet.beats.size() > keep) void'(packet.beats.pop_back());
    send_rlshift(groups, packet.sent, packet.beats, close, what);
  endfunction

  // Cut after the header, where any prefix of the expanded words can have left
  function automatic void send_rl_cut(logic [3:0] groups, int body_words, string what);
    rl_pkt packet;
    int keep;
    packet = rl_build(groups, body_words);
    keep   = $urandom_range(packet.beats.size(), 0);
    while (packet.beats.size() > keep) void'(packet.beats.pop_back());
    send_rlshift(groups, packet.sent, packet.beats, RL_CUT, what);
  endfunction

  // Send a header that fails the length rule. The decoder drops the payload, but the sequencer
  // must close the packet at its closing beat whatever it receives ahead of it.
  function automatic void send_rl_bad_length(logic [3:0] groups, int length, rl_close_e close,
                                             bit with_payload, string what);
    word_t sent [$];
    word_t beats[$];
    for (int i = 0; i < length; i++) sent.push_back($urandom());
    if (with_payload) beats = sent;
    send_rlshift(groups, sent, beats, close, what);
  endfunction

  // Send one RLSHIFT of a random kind
  function automatic void send_rl_random();
    logic [3:0] groups;
    groups = 4'($urandom_range(8, 1));
    case ($urandom_range(
        11, 0
    ))
      0, 1, 2, 3: send_rl_good(groups, $urandom_range(60, 0), "random RLSHIFT");
      4: send_rl_bad_token(groups, $urandom_range(60, 1), RL_ENCODING, "RLSHIFT with a bad token");
      5: send_rl_bad_token(groups, $urandom_range(60, 1), RL_BAD_CRC, "RLSHIFT with a bad CRC");
      6: send_rl_cut(groups, $urandom_range(60, 0), "RLSHIFT cut");
      7: begin
        rl_pkt packet;
        packet = rl_build(groups, $urandom_range(30, 0));
        packet.beats.delete();
        packet.sent[0][15:0] = 16'($urandom_range(2 * groups - 1, 0));
        send_rlshift(groups, packet.sent, packet.beats, RL_SHORT_E, "RLSHIFT with E below 2G");
      end
      8: begin
        rl_pkt packet;
        packet = rl_build(groups, $urandom_range(30, 0));
        packet.beats.delete();
        packet.sent[0][31:16] = 16'($urandom_range(16'hFFFF, 1));
        send_rlshift(groups, packet.sent, packet.beats, RL_ENCODING,
                     "RLSHIFT with word 0 reserved");
      end
      9: begin
        logic [3:0] bad_groups;
        bad_groups = ($urandom_range(1, 0) == 0) ? 4'd0 : 4'($urandom_range(15, 9));
        send_rl_bad_length(bad_groups, $urandom_range(40, 0), rl_close_e'($urandom_range(2, 0)),
                           $urandom_range(1, 0), "RLSHIFT with G out of range");
      end
      default:
      send_rl_bad_length(groups, $urandom_range(2 * groups, 0), rl_close_e'($urandom_range(2, 0)),
                         $urandom_range(1, 0), "RLSHIFT shorter than 1 + 2G");
    endcase
  endfunction

  // Framer driver
  longint crc_accept_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      frm_valid <= drive_queue.size() > 0;
      if (drive_queue.size() > 0) frm <= drive_queue[0];
    end else begin
      bit fire;
      fire = frm_valid && frm_ready;
      if (fire) begin
        if (frm.kind == FRM_CRC) crc_accept_cycle = cycle;
        void'(drive_queue.pop_front());
      end
      if (!frm_valid || fire) begin
        if (drive_queue.size() > 0 && $urandom_range(99, 0) >= frm_gap_pct) begin
          frm_valid <= 1'b1;
          frm <= drive_queue[0];
        end else begin
          frm_valid <= 1'b0;
        end
      end
    end
  end

  // Fabric stub, acknowledgment chains
  ack_plan active_plan;
  bit plan_active = 0;
  int plan_age;
  longint last_branch_done;
  int branches_done;

  // Endpoints start acknowledging once the value word has passed
  function automatic void start_plan();
    check(plan_queue.size() > 0 && !plan_active, "write without a planned acknowledgment");
    if (plan_queue.size() > 0) begin
      active_plan = plan_queue.pop_front();
      plan_active = 1;
      plan_age = 0;
      branches_done = 0;
    end
  endfunction

  // Fabric stub, forward lane
  fwd_t current_words[$];
  longint current_cycles[$];
  longint last_shift_cycles[$];
  longint last_sign_cycles[$];
  logic [NE-1:0] current_mask;
  bit cfg_hold = 0;
  logic [7:0] header_tag;
  int cfg_issues = 0;

  function automatic void finish_message();
    fwd_msg expected;
    bit same;
    if (fwd_expect.size() == 0) begin
      check(0, $sformatf("unexpected forward message, header %08h", current_words[0].data));
      return;
    end
    expected = fwd_expect.pop_front();
    same = expected.words.size() == current_words.size();
    if (same) begin
      foreach (current_words[i]) begin
        if (current_words[i].mask) begin
          if (current_words[i].sop != expected.words[i].sop || current_words[i].eop != expected.words[i].eop
              || !expected.words[i].mask)
            same = 0;
        end else if (current_words[i] != expected.words[i]) begin
          same = 0;
        end
      end
    end
    check(same, $sformatf(
          "%s message: got %0d words header %08h, expected %0d words header %08h",
          expected.what,
          current_words.size(),
          current_words[0].data,
          expected.words.size(),
          expected.words[0].data
          ));
    if (same && expected.words.size() > 1 && expected.words[1].mask) begin
      check(current_mask == expected.ep_mask, $sformatf(
            "%s branch mask: got %h expected %h", expected.what, current_mask, expected.ep_mask));
    end
    if (current_words[0].data[31:28] == MSG_SHIFT) last_shift_cycles = current_cycles;
    if (current_words[0].data[31:28] == MSG_SIGN) last_sign_cycles = current_cycles;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_ready <= 1'b0;
      current_words.delete();
      current_cycles.delete();
      cfg_hold = 0;
    end else begin
      if (fwd_valid && fwd_ready) begin
        if (fwd.sop) begin
          check(!cfg_hold, "forward word released before the write completed");
          current_words.delete();
          current_cycles.delete();
          if (fwd.data[31:28] == MSG_CFG) header_tag = fwd.data[23:16];
        end
        current_words.push_back(fwd);
        current_cycles.push_back(cycle);
        if (fwd.mask) begin
          for (int b = 0; b < NB; b++)
          for (int h = 0; h < NH; h++) current_mask[h*NB+b] = branch_mask[b][h];
        end
        if (fwd.eop) begin
          finish_message();
          if (current_words[0].data[31:28] == MSG_CFG) begin
            cfg_hold = 1;
            start_plan();
          end
        end
      end
      fwd_ready <= $urandom_range(99, 0) >= fwd_stall_pct;
    end
  end

  function automatic ack_t branch_done_value(ack_plan plan, int branch);
    ack_t value;
    value = '0;
    value.tag = plan.tag;
    value.done = 1'b1;
    value.first_missed = 8'hFF;
    foreach (plan.missed_ids[i]) begin
      if (plan.missed_ids[i] % NB == branch) begin
        value.missed++;
        if (!value.first_valid || plan.missed_ids[i] < value.first_missed) begin
          value.first_missed = 8'(plan.missed_ids[i]);
        end
        value.first_valid = 1'b1;
      end
    end
    if (!value.first_valid) value.first_missed = 8'd0;
    return value;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NB; b++) branch_ack[b] <= '{tag: 8'd0, done: 1'b1, default: '0};
      plan_active = 0;
    end else begin
      if (plan_active) begin
        plan_age++;
        if (plan_age == active_plan.clear_delay) begin
          for (int b = 0; b < NB; b++) branch_ack[b] <= '{tag: active_plan.tag, default: '0};
        end
        for (int b = 0; b < NB; b++) begin
          if (plan_age == active_plan.done_delay[b]) begin
            branch_ack[b] <= branch_done_value(active_plan, b);
            branches_done++;
            last_branch_done = cycle;
          end
        end
      end
    end
  end

  // Broadcast completion and issue
  always @(posedge clk) begin
    if (rst_n) begin
      if (cfg_issue) begin
        cfg_issues++;
        check(cfg_tag == header_tag, $sformatf("issued tag %0d, header tag %0d", cfg_tag, header_tag
              ));
      end
      if (cfg_done) begin
        check(plan_active && branches_done == NB, "write completed before every branch was done");
        check(cycle - last_branch_done <= 6, $sformatf(
              "write completed %0d cycles after the last branch", cycle - last_branch_done));
        if (plan_active) begin
          check(
              cfg_result.tag == active_plan.tag && cfg_result.missed == 8'(active_plan.missed_ids.size()),
              $sformatf("write result tag %0d missed %0d", cfg_result.tag, cfg_result.missed));
        end
        plan_active = 0;
      end
    end
  end

  // Release of the stream once the egress has taken CFG_DONE
  word_t root_words[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      root_words.delete();
    end else if (root_valid && root_ready) begin
      root_words.push_back(root_rsp.data);
      if (root_rsp.last) begin
        if (root_words[0][31:28] == PKT_CFG_DONE) begin
          check(cfg_hold && !plan_active, "CFG_DONE sent before the write completed");
          cfg_hold = 0;
        end
        root_words.delete();
      end
    end
  end

  // Fabric stub, return path
  int inject_index = 0;

  function automatic void add_injection(int words);
    rsp_pkt packet;
    packet = new();
    packet.what = "endpoint response";
    packet.words.push_back(tb_hdr(PKT_STATUS_RSP, 4'd0, 16'(words - 1)));
    for (int i = 1; i < words; i++) packet.words.push_back($urandom());
    inject_queue.push_back(packet);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fab_valid <= 1'b0;
      inject_index = 0;
    end else begin
      bit fire;
      fire = fab_valid && fab_ready;
      if (fire) begin
        if (fab_rsp.last) begin
          fab_expect.push_back(inject_queue.pop_front());
          inject_index = 0;
        end else begin
          inject_index++;
        end
      end
      if (inject_pct > 0 && $urandom_range(99, 0) < inject_pct && inject_queue.size() < 2) begin
        add_injection($urandom_range(7, 1));
      end
      if (!fab_valid || fire) begin
        if (inject_queue.size() > 0 && (inject_index > 0 || $urandom_range(
                99, 0
            ) >= frm_gap_pct)) begin
          fab_valid <= 1'b1;
          fab_rsp.data <= inject_queue[0].words[inject_index];
          fab_rsp.last <= inject_index == inject_queue[0].words.size() - 1;
        end else begin
          fab_valid <= 1'b0;
        end
      end
    end
  end

  // Egress monitor
  word_t  out_words [$];
  longint out_cycles[$];

  function automatic bit same_words(word_t a[$], word_t b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i] !== b[i]) return 0;
    return 1;
  endfunction

  function automatic void finish_response(word_t crc_word);
    check(zlib_crc(out_words) == crc_word, $sformatf(
          "response CRC %08h, zlib %08h", crc_word, zlib_crc(out_words)));
    if (root_expect.size() > 0 && same_words(out_words, root_expect[0].words)) begin
      check(1, "");
      void'(root_expect.pop_front());
    end else if (fab_expect.size() > 0 && same_words(out_words, fab_expect[0].words)) begin
      check(1, "");
      void'(fab_expect.pop_front());
    end else begin
      check(0, $sformatf(
            "response %p matches neither source (root expects %s)",
            out_words,
            root_expect.size() > 0 ? root_expect[0].what : "nothing"
            ));
      if (root_expect.size() > 0) $display("  root expected %p", root_expect[0].words);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
      out_words.delete();
    end else begin
      if (out_valid && out_ready) begin
        out_cycles.push_back(cycle);
        if (out_last) begin
          finish_response(out_data);
          out_words.delete();
        end else begin
          out_words.push_back(out_data);
        end
      end
      out_ready <= $urandom_range(99, 0) >= out_stall_pct;
    end
  end

  // Ports stay closed in reset
  int reset_faults = 0;

  always @(posedge clk) begin
    if (!rst_n && (frm_ready || fab_ready || root_ready || fwd_valid || root_valid || out_valid)) begin
      reset_faults++;
    end
  end

  // Phase control
  function automatic bit all_drained();
    return drive_queue.size() == 0 && !frm_valid && fwd_expect.size() == 0 && root_expect.size() == 0 &&
        fab_expect.size() == 0 && inject_queue.size() == 0 && !plan_active && !fab_valid;
  endfunction

  task automatic drain(string phase);
    int waited;
    waited = 0;
    while (!all_drained() && waited < DRAIN_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    check(all_drained(), $sformatf(
          "%s did not drain: %0d beats, %0d messages, %0d root and %0d fabric responses left",
          phase,
          drive_queue.size(),
          fwd_expect.size(),
          root_expect.size(),
          fab_expect.size()
          ));
    repeat (4) @(posedge clk);
    $display("[%0d] %s done: %0d passed, %0d failed so far", cycle, phase, passed, failed);
  endtask

  task automatic check_status(string phase);
    word_t expected;
    expected = {lost_responses[7:0], link_errors[7:0], model_errors[7:0], 6'd0, 1'b0, synced};
    check(status == expected, $sformatf("%s status %08h, expected %08h", phase, status, expected));
  endtask

  task automatic set_traffic(int frm_gap, int fwd_stall, int out_stall, int inject);
    frm_gap_pct = frm_gap;
    fwd_stall_pct = fwd_stall;
    out_stall_pct = out_stall;
    inject_pct = inject;
  endtask

  task automatic apply_reset(int cycles);
    #0.5;
    rst_n = 1'b0;
    drive_queue.delete();
    fwd_expect.delete();
    root_expect.delete();
    fab_expect.delete();
    inject_queue.delete();
    plan_queue.delete();
    model_reset();
    repeat (cycles) @(posedge clk);
  endtask

  task automatic release_reset();
    #0.5;
    rst_n = 1'b1;
  endtask

  // Directed packets of every good type
  task automatic phase_directed();
    word_t payload[$];
    logic [3:0] groups;
    $display("[%0d] phase: one packet of each type", cycle);
    set_traffic(0, 0, 0, 0);

    payload = '{32'h8000_0000, 32'h0000_034D};
    send(4'h1, 0, payload, 1, -1, "CFG all domains");
    payload = '{32'h0000_0000, 32'h0000_026E, 32'h0000_001F, 32'h0, 32'h0, 32'h0, 32'h0};
    send(4'h1, 0, payload, 1, -1, "CFG five domains");
    payload = '{{14'd0, 2'd2, 16'h0003}};
    send(4'h3, 0, payload, 1, -1, "LAUNCH");
    payload = '{{8'd0, 8'd131, 16'd500}};
    send(4'h4, 0, payload, 1, -1, "UNLOAD");
    payload = '{32'hC000_0042};
    send(4'h5, 0, payload, 1, -1, "STATUS all and root");
    payload = '{32'h0000_0007, 32'h8000_0001, 32'h0, 32'h0, 32'h0, 32'h0000_0080};
    send(4'h5, 0, payload, 1, -1, "STATUS masked");
    payload = '{32'd131};
    send(4'h6, 0, payload, 1, -1, "WRAP without operations");
    payload = '{32'd0, 32'h1000_0004, 32'h0000_0003, 32'h3000_0000};
    send(4'h6, 0, payload, 1, -1, "WRAP");
    payload.delete();
    payload.push_back(32'd135);
    for (int i = 0; i < 62; i++) payload.push_back($urandom());
    send(4'h6, 0, payload, 1, -1, "WRAP of 63 words");
    payload.delete();
    payload_shift(payload, groups, 10);
    send(4'h2, groups, payload, 1, -1, "SHIFT");
    drain("directed");
    check_status("directed");
  endtask

  // A long SHIFT with no gaps must leave one word per cycle before its CRC arrives
  task automatic phase_shift_rate();
    word_t payload[$];
    logic [3:0] groups;
    bit contiguous;
    $display("[%0d] phase: SHIFT cut-through rate", cycle);
    set_traffic(0, 0, 0, 0);
    payload_shift(payload, groups, 300);
    send(4'h2, groups, payload, 1, -1, "long SHIFT");
    drain("shift rate");
    contiguous = last_shift_cycles.size() == payload.size() + 2;
    for (int i = 1; i < last_shift_cycles.size(); i++) begin
      if (last_shift_cycles[i] != last_shift_cycles[i-1] + 1) contiguous = 0;
    end
    check(contiguous, $sformatf(
          "SHIFT of %0d words left in %0d cycles",
          last_shift_cycles.size(),
          last_shift_cycles[$] - last_shift_cycles[0] + 1
          ));
    check(last_shift_cycles[1] < crc_accept_cycle, "SHIFT payload waited for its CRC");
    $display(
        "[%0d] SHIFT of %0d words left in %0d cycles, first payload word %0d cycles before its CRC",
        cycle, last_shift_cycles.size(), last_shift_cycles[$] - last_shift_cycles[0] + 1,
        crc_accept_cycle - last_shift_cycles[1]);
  endtask

  // Every kind of bad packet, one after another
  task automatic phase_errors();
    word_t payload[$];
    logic [3:0] groups;
    logic [3:0] ptype;
    logic [3:0] aux;
    $display("[%0d] phase: bad packets", cycle);
    set_traffic(10, 10, 10, 0);

    for (int kind = 0; kind < 7; kind++) begin
      payload.delete();
      build_good(kind, ptype, aux, payload);
      send(ptype, aux, payload, 0, -1, "bad CRC");
      payload.delete();
      build_good(kind, ptype, aux, payload);
      send(ptype, aux, payload, 1, $urandom_range(payload.size() - 1, 0), "cut");
    end
    payload.delete();
    payload_shift(payload, groups, 20);
    send(4'h2, groups, payload, 1, 2 * groups + 5, "SHIFT cut mid-payload");
    payload.delete();
    payload_shift(payload, groups, 0);
    send(4'h2, groups, payload, 1, 0, "SHIFT cut after its header");
    for (int i = 0; i < 20; i++) begin
      payload.delete();
      build_bad_length(ptype, aux, payload);
      send(ptype, aux, payload, 1, -1, "bad length");
    end
    for (int code = 8; code < 14; code++) begin
      payload = '{$urandom(), $urandom()};
      send(4'(code), 0, payload, 1, -1, "unknown type");
    end
    send_header_error();
    send_header_error();
    payload = '{32'h8000_0000, 32'h0000_1234};
    send(4'h1, 0, payload, 1, -1, "CFG after errors");
    drain("errors");
    check_status("errors");
  endtask

  // SIGN alone, failed, cut, of every wrong length and packed between LAUNCH and SHIFT
  task automatic phase_sign();
    word_t payload[$];
    logic [3:0] groups;
    logic [3:0] ptype;
    logic [3:0] aux;
    $display("[%0d] phase: SIGN packets", cycle);
    set_traffic(0, 0, 0, 0);

    // Send each flag pair, with the reserved bits of the id word set
    for (int flags = 0; flags < 4; flags++) begin
      payload = '{{flags[1], flags[0], 14'h2A5A, 16'h00C3 << flags}, 32'hDEAD_1234 + flags,
                  32'h8100_001A ^ flags};
      send(4'h7, 4'(flags), payload, 1, -1, $sformatf("SIGN flags %0d", flags));
    end
    drain("SIGN flags");

    // Hold the message until the CRC has checked
    payload.delete();
    payload_sign(payload, 1, 1);
    send(4'h7, 0, payload, 1, -1, "SIGN held for its CRC");
    drain("SIGN hold");
    check(last_sign_cycles.size() == 3 && last_sign_cycles[0] > crc_accept_cycle, $sformatf(
          "SIGN header left at %0d, CRC taken at %0d", last_sign_cycles[0], crc_accept_cycle));

    // Discard bad ones
    payload.delete();
    payload_sign(payload, 1, 1);
    send(4'h7, 0, payload, 0, -1, "SIGN with bad CRC");
    for (int cut_at = 0; cut_at < 3; cut_at++) begin
      payload.delete();
      payload_sign(payload, 1, 0);
      send(4'h7, 0, payload, 1, cut_at, "SIGN cut");
    end
    for (int length = 0; length < 64; length += (length < 5) ? 1 : 29) begin
      if (length == 3) continue;
      payload.delete();
      for (int i = 0; i < length; i++) payload.push_back($urandom());
      send(4'h7, 0, payload, 1, -1, $sformatf("SIGN of length %0d", length));
      payload.delete();
      for (int i = 0; i < length; i++) payload.push_back($urandom());
      send(4'h7, 0, payload, 0, -1, $sformatf("SIGN of length %0d with bad CRC", length));
    end
    drain("SIGN errors");
    check_status("SIGN errors");

    // Pack SIGNs between LAUNCH and SHIFT, first at full rate and then under backpressure
    for (int round = 0; round < 2; round++) begin
      if (round == 1) set_traffic(30, 40, 30, 20);
      for (int i = 0; i < 40; i++) begin
        payload = '{{14'd0, 2'($urandom_range(3, 1)), 16'($urandom())}};
        send(4'h3, 0, payload, 1, -1, "LAUNCH before SIGN");
        payload.delete();
        payload_sign(payload, $urandom_range(1, 0), $urandom_range(1, 0));
        send(4'h7, 0, payload, $urandom_range(9, 0) != 0, -1, "SIGN after LAUNCH");
        payload.delete();
        payload_shift(payload, groups, $urandom_range(12, 0));
        send(4'h2, groups, payload, 1, -1, "SHIFT after SIGN");
        payload.delete();
        payload_sign(payload, $urandom_range(1, 0), $urandom_range(1, 0));
        send(4'h7, 0, payload, 1, -1, "SIGN after SHIFT");
        payload.delete();
        build_good($urandom_range(6, 0), ptype, aux, payload);
        send(ptype, aux, payload, 1, -1, "packet after SIGN");
        while (drive_queue.size() > 200) @(posedge clk);
      end
      inject_pct = 0;
      drain($sformatf("SIGN back to back, round %0d", round));
      check_status("SIGN back to back");
    end
  endtask

  // Random mix with backpressure everywhere and endpoint responses alongside
  task automatic phase_random(int packets, int frm_gap, int fwd_stall, int out_stall, int inject);
    $display("[%0d] phase: %0d random packets, gaps %0d%%, stalls %0d%% and %0d%%", cycle, packets,
             frm_gap, fwd_stall, out_stall);
    set_traffic(frm_gap, fwd_stall, out_stall, inject);
    for (int i = 0; i < packets; i++) begin
      send_random(15);
      while (drive_queue.size() > 200) @(posedge clk);
    end
    inject_pct = 0;
    drain("random");
    check_status("random");
  endtask

  // Reset with traffic in flight, then a packet offered in the first cycle after it
  task automatic phase_reset();
    word_t payload[$];
    $display("[%0d] phase: reset in mid-traffic", cycle);
    for (int round = 0; round < 4; round++) begin
      set_traffic(20, 20, 20, 10);
      for (int i = 0; i < 30; i++) send_random(15);
      repeat ($urandom_range(300, 20)) @(posedge clk);
      apply_reset($urandom_range(5, 1));
      inject_pct = 0;
      payload = '{32'h8000_0003, 32'h0000_0055};
      send(4'h1, 0, payload, 1, -1, "CFG after reset");
      payload = '{32'hC000_0011};
      send(4'h5, 0, payload, 1, -1, "STATUS after reset");
      release_reset();
      check(reset_faults == 0, $sformatf("%0d cycles with a port open in reset", reset_faults));
      check(frm_valid, "no packet offered in the first cycle after reset");
      drain("reset");
      check_status("reset");
    end
  endtask

  // CFG_DONE carries all 16 bits of the write count, past the 8-bit fabric tag
  task automatic phase_sequence_wrap();
    word_t payload[$];
    $display("[%0d] phase: CFG_DONE sequence over %0d writes", cycle, SEQUENCE_WRITES);
    set_traffic(10, 10, 10, 0);
    apply_reset(2);
    release_reset();
    for (int i = 0; i < SEQUENCE_WRITES; i++) begin
      payload.delete();
      payload_cfg(payload, i % 2 == 0);
      send(4'h1, 0, payload, 1, -1, "CFG");
      while (drive_queue.size() > 40) @(posedge clk);
    end
    drain("sequence wrap");
    check(model_tag == 16'(SEQUENCE_WRITES), $sformatf("model counted %0d writes", model_tag));
  endtask

  // Back-to-back endpoint responses must leave the egress without a bubble
  task automatic phase_egress_rate();
    int words;
    bit contiguous;
    $display("[%0d] phase: egress rate", cycle);
    set_traffic(0, 0, 0, 0);
    @(posedge clk);
    out_cycles.delete();
    words = 0;
    for (int i = 0; i < 20; i++) begin
      int size;
      size = $urandom_range(7, 1);
      add_injection(size);
      words += size + 1;
    end
    drain("egress rate");
    contiguous = out_cycles.size() == words;
    for (int i = 1; i < out_cycles.size(); i++)
      if (out_cycles[i] != out_cycles[i-1] + 1) contiguous = 0;
    check(contiguous, $sformatf(
          "%0d egress words over %0d cycles", out_cycles.size(), out_cycles[$] - out_cycles[0] + 1
          ));
  endtask

  // The packet error counter stops at its maximum
  task automatic phase_saturation();
    $display("[%0d] phase: error counter saturation", cycle);
    set_traffic(0, 0, 0, 0);
    for (int i = 0; i < 65_540; i++) begin
      send_header_error();
      while (drive_queue.size() > 100) @(posedge clk);
    end
    drain("saturation");
    check(model_errors == 16'hFFFF, "model did not saturate");
    check_status("saturation");
  endtask

  // Build an RLSHIFT from a given body
  function automatic void send_rl_body(logic [3:0] groups, word_t body[$], string what);
    rl_pkt packet;
    packet = new();
    packet.groups = groups;
    packet.sent.push_back({16'd0, 16'(2 * groups + body.size())});
    for (int i = 0; i < 2 * groups; i++) begin
      packet.sent.push_back($urandom());
      packet.beats.push_back(packet.sent[$]);
    end
    rl_encode(packet, body);
    foreach (body[i]) packet.beats.push_back(body[i]);
    send_rlshift(groups, packet.sent, packet.beats, RL_GOOD, what);
  endfunction

  // Good RLSHIFTs, length boundaries and closing codes
  task automatic phase_rlshift_directed();
    word_t payload[$];
    word_t body[$];
    logic [3:0] groups;
    logic [3:0] ptype;
    logic [3:0] aux;
    rl_pkt packet;
    int group_counts[3] = '{1, 2, 8};
    $display("[%0d] phase: RLSHIFT headers, lengths and closing beats", cycle);
    set_traffic(0, 0, 0, 0);

    // Send good ones at G = 1, 2 and 8 with more, fewer and as many beats as words sent
    foreach (group_counts[k]) begin
      groups = 4'(group_counts[k]);
      body.delete();
      for (int i = 0; i < 200; i++) body.push_back(32'd0);
      send_rl_body(groups, body, $sformatf("RLSHIFT of zeros, G = %0d", groups));
      body.delete();
      for (int i = 0; i < 30; i++) body.push_back($urandom());
      send_rl_body(groups, body, $sformatf("RLSHIFT of literals, G = %0d", groups));
      body.delete();
      rl_body(body, 80);
      send_rl_body(groups, body, $sformatf("RLSHIFT of mixed tokens, G = %0d", groups));
      packet = rl_build(groups, 1);
      send_rlshift(groups, packet.sent, packet.beats, RL_GOOD, $sformatf(
                   "RLSHIFT with one body word, G = %0d", groups));
      body = '{32'h0000_0001, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
      send_rl_body(groups, body, $sformatf("RLSHIFT with as many beats as words, G = %0d", groups));
    end
    drain("RLSHIFT good");
    check_status("RLSHIFT good");

    // Step the length across 1 + 2G at every G, with a SHIFT of length 2G alongside
    for (int g = 1; g <= 8; g++) begin
      groups = 4'(g);
      packet = rl_build(groups, 0);
      check(packet.sent.size() == 1 + 2 * g, "empty RLSHIFT is not 1 + 2G words long");
      send_rlshift(groups, packet.sent, packet.beats, RL_GOOD, $sformatf(
                   "RLSHIFT of length 1 + 2G, G = %0d", g));
      send_rl_bad_length(groups, 2 * g, RL_GOOD, 0, $sformatf("RLSHIFT of length 2G, G = %0d", g));
      payload.delete();
      payload_shift(payload, aux, 0);
      send(4'h2, aux, payload, 1, -1, "SHIFT of length 2G");
      send_rl_bad_length(groups, 2 * g, RL_GOOD, 1, $sformatf(
                         "RLSHIFT of length 2G with its payload, G = %0d", g));
      send_rl_bad_length(groups, $urandom_range(2 * g - 1, 0), RL_GOOD, 0, $sformatf(
                         "RLSHIFT below 2G, G = %0d", g));

      // A length of 1 + 2G that promises body words is an encoding fault, not a length fault
      packet = rl_build(groups, 0);
      packet.sent[0][15:0] = 16'(2 * g + $urandom_range(20, 1));
      send_rlshift(groups, packet.sent, packet.beats, RL_ENCODING, $sformatf(
                   "RLSHIFT of length 1 + 2G with a body promised, G = %0d", g));
    end
    drain("RLSHIFT length boundary");
    check_status("RLSHIFT length boundary");

    // Send G out of range with each closing beat
    for (int g = 0; g < 16; g += (g == 0) ? 9 : 1) begin
      for (int close = 0; close < 3; close++) begin
        send_rl_bad_length(4'(g), $urandom_range(40, 0), rl_close_e'(close), close == 1, $sformatf(
                           "RLSHIFT with G = %0d, closing %0d", g, close));
      end
    end
    for (int g = 1; g <= 8; g++) begin
      send_rl_bad_length(4'(g), 2 * g, RL_BAD_CRC, 0, "RLSHIFT of length 2G with a bad CRC");
      send_rl_bad_length(4'(g), 2 * g, RL_CUT, 0, "RLSHIFT of length 2G cut");
    end
    drain("RLSHIFT bad lengths");
    check_status("RLSHIFT bad lengths");

    // Close good headers with each fault code, each followed by a packet of another type
    foreach (group_counts[k]) begin
      groups = 4'(group_counts[k]);
      for (int close = 1; close < 5; close++) begin
        case (rl_close_e'(close))
          RL_BAD_CRC: begin
            packet = rl_build(groups, $urandom_range(50, 1));
            send_rlshift(groups, packet.sent, packet.beats, RL_BAD_CRC, "RLSHIFT with a bad CRC");
          end
          RL_CUT: begin
            packet = rl_build(groups, 20);
            packet.beats.delete();
            send_rlshift(groups, packet.sent, packet.beats, RL_CUT, "RLSHIFT cut before word 0");
            send_rl_cut(groups, 20, "RLSHIFT cut");
            packet = rl_build(groups, 20);
            send_rlshift(groups, packet.sent, packet.beats, RL_CUT, "RLSHIFT cut before its CRC");
          end
          RL_ENCODING: begin
            send_rl_bad_token(groups, 40, RL_ENCODING, "RLSHIFT with a bad token");
            packet = rl_build(groups, 10);
            packet.beats.delete();
            packet.sent[0][31:16] = 16'h8000;
            send_rlshift(groups, packet.sent, packet.beats, RL_ENCODING,
                         "RLSHIFT with word 0 reserved");
          end
          default: begin
            packet = rl_build(groups, 10);
            packet.beats.delete();
            packet.sent[0][15:0] = 16'(2 * groups - 1);
            send_rlshift(groups, packet.sent, packet.beats, RL_SHORT_E, "RLSHIFT with E below 2G");
          end
        endcase
        payload.delete();
        build_good(close + k, ptype, aux, payload);
        send(ptype, aux, payload, 1, -1, "packet after a failed RLSHIFT");
      end
    end
    drain("RLSHIFT closing codes");
    check_status("RLSHIFT closing codes");
  endtask

  // A long RLSHIFT at full rate streams out one word per cycle ahead of its CRC
  task automatic phase_rlshift_rate();
    rl_pkt packet;
    bit contiguous;
    $display("[%0d] phase: RLSHIFT cut-through rate", cycle);
    set_traffic(0, 0, 0, 0);
    packet = rl_build(4'd3, 300);
    send_rlshift(4'd3, packet.sent, packet.beats, RL_GOOD, "long RLSHIFT");
    drain("RLSHIFT rate");
    contiguous = last_shift_cycles.size() == packet.beats.size() + 2;
    for (int i = 1; i < last_shift_cycles.size(); i++) begin
      if (last_shift_cycles[i] != last_shift_cycles[i-1] + 1) contiguous = 0;
    end
    check(contiguous, $sformatf(
          "RLSHIFT of %0d sent words left as %0d words in %0d cycles",
          packet.sent.size(),
          last_shift_cycles.size(),
          last_shift_cycles[$] - last_shift_cycles[0] + 1
          ));
    check(last_shift_cycles[1] < crc_accept_cycle, "RLSHIFT payload waited for its CRC");
    $display("[%0d] RLSHIFT of %0d sent words left as %0d words in %0d cycles", cycle,
             packet.sent.size(), last_shift_cycles.size(),
             last_shift_cycles[$] - last_shift_cycles[0] + 1);
  endtask

  // RLSHIFTs mixed with random packets of the other types, good and bad
  task automatic phase_rlshift_mix(int packets, int frm_gap, int fwd_stall, int out_stall,
                                   int inject);
    $display("[%0d] phase: %0d packets with RLSHIFTs, gaps %0d%%, stalls %0d%% and %0d%%", cycle,
             packets, frm_gap, fwd_stall, out_stall);
    set_traffic(frm_gap, fwd_stall, out_stall, inject);
    for (int i = 0; i < packets; i++) begin
      if ($urandom_range(99, 0) < 40) send_rl_random();
      else send_random(15);
      while (drive_queue.size() > 200) @(posedge clk);
    end
    inject_pct = 0;
    drain("RLSHIFT mix");
    check_status("RLSHIFT mix");
  endtask

  // Reset with RLSHIFTs in flight, then a packet in the first cycle after it
  task automatic phase_rlshift_reset();
    word_t payload[$];
    rl_pkt packet;
    $display("[%0d] phase: reset with RLSHIFTs in flight", cycle);
    for (int round = 0; round < 3; round++) begin
      set_traffic(20, 20, 20, 10);
      for (int i = 0; i < 20; i++) begin
        if (i % 2 == 0) send_rl_good(4'($urandom_range(8, 1)), $urandom_range(200, 20), "RLSHIFT");
        else send_random(15);
      end
      repeat ($urandom_range(300, 20)) @(posedge clk);
      apply_reset($urandom_range(5, 1));
      inject_pct = 0;
      packet = rl_build(4'($urandom_range(8, 1)), 12);
      send_rlshift(packet.groups, packet.sent, packet.beats, RL_GOOD, "RLSHIFT after reset");
      payload = '{32'hC000_0011};
      send(4'h5, 0, payload, 1, -1, "STATUS after reset");
      release_reset();
      check(reset_faults == 0, $sformatf("%0d cycles with a port open in reset", reset_faults));
      check(frm_valid, "no RLSHIFT offered in the first cycle after reset");
      drain("RLSHIFT reset");
      check_status("RLSHIFT reset");
    end
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    failed++;
    $display("[%0d] FAIL watchdog expired", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    build_crc8_table();
    model_reset();

    // Assert reset with an edge so that the asynchronous reset acts before the first clock
    #0.2 rst_n = 1'b0;
    link_errors = 16'h0102;
    header_errors = 16'h0304;
    lost_responses = 16'h0506;
    overflow = 16'h0708;
    framer_words = 32'h090A_0B0C;
    repeat (3) @(posedge clk);
    release_reset();
    repeat (2) @(posedge clk);

    phase_directed();
    phase_shift_rate();
    phase_errors();
    phase_sign();
    phase_random(300, 0, 0, 0, 0);
    phase_random(300, 30, 30, 30, 20);
    link_errors = $urandom();
    header_errors = $urandom();
    lost_responses = $urandom();
    overflow = $urandom();
    framer_words = $urandom();
    synced = 1'b1;
    phase_random(300, 10, 60, 50, 30);
    phase_reset();
    phase_sequence_wrap();
    phase_egress_rate();
    phase_rlshift_directed();
    phase_rlshift_rate();
    phase_rlshift_mix(300, 0, 0, 0, 0);
    phase_rlshift_mix(300, 30, 30, 30, 20);
    phase_rlshift_mix(300, 10, 60, 50, 30);
    phase_rlshift_reset();
    check(rl_longer > 0 && rl_shorter > 0 && rl_equal > 0, $sformatf(
          "RLSHIFTs with more beats than words sent %0d, with fewer %0d, with as many %0d",
          rl_longer,
          rl_shorter,
          rl_equal
          ));
    $display(
        "RLSHIFT packets sent: %0d, with more beats than words sent %0d, fewer %0d, as many %0d",
        rl_sent, rl_longer, rl_shorter, rl_equal);
    phase_saturation();

    $display("CFG writes issued: %0d", cfg_issues);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
