// Endpoint response assembly

`include "ctm_assert.svh"

module ctm_ep_rsp
  import ctm_pkg::*;
#(
    parameter int unsigned EP_ID = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic ep_up_i,
    input logic commands_idle_i,

    input  logic            query_valid_i,
    input  logic      [7:0] query_tag_i,
    input  logic            query_wrap_i,
    input  logic            query_sign_i,
    input  cmd_sign_t       query_sign_ctl_i,
    output logic            query_ready_o,

    input logic        clear_i,
    input logic        missed_i,
    input logic [15:0] dropped_i,

    input  logic core_valid_i,
    input  rsp_t core_i,
    output logic core_ready_o,

    output logic rsp_valid_o,
    output rsp_t rsp_o,
    input  logic rsp_ready_i
);

  localparam int unsigned QUERIES = 4;
  localparam int unsigned QUERY_PTR_W = $clog2(QUERIES);
  localparam int unsigned QUERY_COUNT_W = QUERY_PTR_W + 1;
  localparam int unsigned WORDS = RSP_MAX - 1;
  localparam int unsigned WORD_IDX_W = $clog2(WORDS);
  localparam int unsigned FIRST_DATA = 2;
  localparam int unsigned STATUS_LAST = 6;
  localparam logic [7:0] WRAP_FINAL = 8'h01;
  localparam logic [7:0] WRAP_DOWN = 8'h03;

  typedef enum logic [2:0] {
    ASM_IDLE,
    ASM_STATUS,
    ASM_CHUNK,
    ASM_SKIP,
    ASM_SIGN,
    ASM_SEND
  } asm_state_e;

  // Outstanding queries
  logic [QUERIES-1:0][7:0] query_tag_q;
  logic [QUERIES-1:0] query_bound_q;
  logic [QUERIES-1:0] query_wrap_q;
  logic [QUERIES-1:0] query_sign_q;
  logic [QUERIES-1:0] query_check_q;
  logic [QUERIES-1:0] query_report_q;
  logic [QUERIES-1:0][15:0] query_id_q;
  logic [QUERY_PTR_W-1:0] query_head_q;
  logic [QUERY_PTR_W-1:0] query_tail_q;
  logic [QUERY_COUNT_W-1:0] query_count_q;
  logic query_push;
  logic query_pop;
  logic head_valid;
  logic head_bound;
  logic [7:0] head_tag;
  logic head_wrap;
  logic head_sign;
  logic head_check;
  logic head_report;
  logic [15:0] head_id;

  // Missed checks, counted on the network side and for each outstanding query
  logic [15:0] missed_checks_q, missed_checks_d;
  logic missed_check;
  logic [QUERIES-1:0][15:0] query_missed_q;

  // Assembly buffer. The header and source words are rebuilt from their fields as they leave.
  asm_state_e state_q;
  word_t [WORDS-1:FIRST_DATA] buffer_q;
  pkt_type_e send_type_q;
  rsp_src_t send_src_q;
  rsp_src_t send_src;
  logic [WORD_IDX_W-1:0] write_idx_q;
  logic [WORD_IDX_W-1:0] read_idx_q;
  logic [WORD_IDX_W-1:0] last_idx_q;
  pkt_type_e chunk_type_q;
  logic chunk_final_q;
  logic [15:0] chunk_seq_q;
  logic [15:0] wrap_seq_q;
  logic empty_chunk;
  logic wrap_final_done;
  rsp_src_t wrap_src;
  core_rsp_hdr_t core_hdr;
  logic core_pop;
  logic local_answer;
  logic local_send;
  logic sign_begin;
  logic sign_done;
  logic [7:0] sign_code_q;
  rsp_src_t sign_src;
  logic status_done;
  logic send_local_q;
  logic send_final_q;
  logic send_prev_q;
  logic send_offered_q;
  logic send_silent_q;
  logic send_check;
  logic send_commit;
  logic send_drop;
  logic chunk_done;
  sts_word0_t patched_word0;
  sts_word0_t local_word0;
  sts_word4_t word4;
  rsp_src_t status_src;
  rsp_src_t chunk_src;
  logic unused_fields;

  // Keep the outstanding tags
  assign head_valid = query_count_q != '0;
  assign head_bound = query_bound_q[query_head_q];
  assign head_tag = query_tag_q[query_head_q];
  assign head_wrap = query_wrap_q[query_head_q];
  assign head_sign = query_sign_q[query_head_q];
  assign head_check = query_check_q[query_head_q];
  assign head_report = query_report_q[query_head_q];
  assign head_id = query_id_q[query_head_q];
  assign query_ready_o = query_count_q != QUERY_COUNT_W'(QUERIES);
  assign query_push = query_valid_i && query_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_head_q  <= '0;
      query_tail_q  <= '0;
      query_count_q <= '0;
      query_bound_q <= '0;
    end else begin
      if (query_push) begin
        query_tail_q <= query_tail_q + 1'b1;
      end
      if (query_pop) begin
        query_head_q <= query_head_q + 1'b1;
      end
      query_count_q <= query_count_q + QUERY_COUNT_W'(query_push) - QUERY_COUNT_W'(query_pop);

      // A query in a domain that went down is answered here
      for (int i = 0; i < QUERIES; i++) begin
        if (!ep_up_i) begin
          query_bound_q[i] <= 1'b0;
        end
      end
      if (query_push) begin
        query_bound_q[query_tail_q] <= ep_up_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (query_push) begin
      query_tag_q[query_tail_q]    <= query_tag_i;
      query_wrap_q[query_tail_q]   <= query_wrap_i;
      query_sign_q[query_tail_q]   <= query_sign_i;
      query_check_q[query_tail_q]  <= query_sign_ctl_i.check;
      query_report_q[query_tail_q] <= query_sign_ctl_i.report;
      query_id_q[query_tail_q]     <= query_sign_ctl_i.sig_id;
    end
  end

  // Ignore reserved fields
  assign unused_fields = ^{core_hdr.reserved, send_src_q.source, query_sign_ctl_i.reserved};

  // Read core answers
  assign core_hdr = core_rsp_hdr_t'(core_i.data);
  // Answer locally only once earlier commands have been counted, so the dropped count is exact
  assign local_answer = (state_q == ASM_IDLE) && head_valid && !head_bound && commands_idle_i;
  // A SIGN without REPORT leaves with no answer
  assign local_send = local_answer && (!head_sign || head_report);
  assign missed_check = local_answer && head_sign && head_check;
  assign core_ready_o = (state_q == ASM_IDLE) ? !(head_valid && !head_bound) :
      (state_q inside {ASM_STATUS, ASM_CHUNK, ASM_SKIP, ASM_SIGN});
  assign core_pop = core_valid_i && core_ready_o;
  assign status_done = core_pop && (state_q == ASM_STATUS) && core_i.last;
  assign chunk_done = core_pop && (state_q == ASM_CHUNK) && core_i.last;
  assign sign_begin = core_pop && (state_q == ASM_IDLE) && !core_i.last &&
      (core_hdr.ptype == PKT_SIGN_RSP) && head_valid && head_sign;
  assign sign_done = core_pop && (state_q == ASM_SIGN) && core_i.last;
  assign query_pop = local_answer || (send_commit && send_final_q);

  // A final WRAP_DATA chunk without data words comes as a lone header
  assign empty_chunk = core_pop && (state_q == ASM_IDLE) && core_i.last &&
      (core_hdr.ptype == PKT_WRAP_DATA);
  assign wrap_final_done = (empty_chunk && core_hdr.final_chunk) ||
      (chunk_done && (chunk_type_q == PKT_WRAP_DATA) && chunk_final_q);

  // Offer a response built from core words only from its second cycle in ASM_SEND, and only if the
  // domain is still up then. A core reset changes the queue's valid and data at any time, so the
  // words taken at that edge can be torn, and the registered up flag tells one edge later. The
  // query is popped and the WRAP chunk counted when the response is committed, so a dropped one
  // is answered as domain down. The completion of a SIGN without REPORT passes through the same
  // check but is never offered, so a torn one leaves its SIGN to be missed.
  assign send_check = (state_q == ASM_SEND) && send_prev_q && !send_local_q && !send_offered_q;
  assign send_commit = send_check && ep_up_i;
  assign send_drop = send_check && !ep_up_i;

  // Fill in the words the network side owns
  always_comb begin
    patched_word0 = sts_word0_t'(core_i.data);
    patched_word0.down = 1'b0;
    patched_word0.missed = missed_i;

    local_word0 = '0;
    local_word0.down = 1'b1;
    local_word0.missed = missed_i;

    word4 = '0;
    word4.missed_checks = query_missed_q[query_head_q];
    word4.dropped = dropped_i;

    status_src = '0;
    status_src.seq = 16'(head_tag);
    status_src.code = local_answer ? STS_DOMAIN_DOWN : STS_OK;
    status_src.source = ep_id_t'(EP_ID);

    chunk_src = '0;
    chunk_src.seq = (chunk_type_q == PKT_WRAP_DATA) ? wrap_seq_q : chunk_seq_q;
    chunk_src.code = 8'(chunk_final_q);
    chunk_src.source = ep_id_t'(EP_ID);

    sign_src = '0;
    sign_src.seq = head_id;
    sign_src.code = local_answer ? SIGN_DOMAIN_DOWN : sign_code_q;
    sign_src.source = ep_id_t'(EP_ID);

    // Number the domain-down answer of a WRAP packet after its chunks already sent
    wrap_src = '0;
    wrap_src.seq = wrap_seq_q;
    wrap_src.code = local_answer ? WRAP_DOWN : (core_hdr.final_chunk ? WRAP_FINAL : 8'h00);
    wrap_src.source = ep_id_t'(EP_ID);
  end

  // Assemble one response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ASM_IDLE;
      write_idx_q   <= '0;
      read_idx_q    <= '0;
      last_idx_q    <= '0;
      chunk_type_q  <= PKT_UNLOAD_DATA;
      chunk_final_q <= 1'b0;
      sign_code_q   <= '0;
      chunk_seq_q   <= '0;
      wrap_seq_q    <= '0;
    end else begin
      case (state_q)
        ASM_IDLE: begin
          read_idx_q  <= '0;
          write_idx_q <= WORD_IDX_W'(FIRST_DATA);
          if (local_send) begin
            if (head_sign) begin
              last_idx_q <= WORD_IDX_W'(FIRST_DATA);
            end else begin
              last_idx_q <= head_wrap ? WORD_IDX_W'(1) : WORD_IDX_W'(STATUS_LAST);
            end
            state_q <= ASM_SEND;
          end else if (empty_chunk) begin
            last_idx_q <= WORD_IDX_W'(1);
            state_q    <= ASM_SEND;
          end else if (core_pop && !core_i.last) begin
            if (core_hdr.ptype == PKT_STATUS_RSP && head_valid) begin
              state_q <= ASM_STATUS;
            end else if (sign_begin) begin
              sign_code_q <= core_hdr.code;
              state_q     <= ASM_SIGN;
            end else if (core_hdr.ptype inside {PKT_UNLOAD_DATA, PKT_WRAP_DATA}) begin
              chunk_type_q  <= core_hdr.ptype;
              chunk_final_q <= core_hdr.final_chunk;
              state_q       <= ASM_CHUNK;
            end else begin
              state_q <= ASM_SKIP;
            end
          end
        end
        ASM_STATUS: begin
          if (!ep_up_i) begin
            state_q <= ASM_IDLE;
          end else if (core_pop) begin
            if (write_idx_q != WORD_IDX_W'(STATUS_LAST)) begin
              write_idx_q <= write_idx_q + 1'b1;
            end
            if (core_i.last) begin
              last_idx_q <= WORD_IDX_W'(STATUS_LAST);
              state_q    <= ASM_SEND;
            end
          end
        end
        ASM_CHUNK: begin
          if (!ep_up_i) begin
            state_q <= ASM_IDLE;
          end else if (core_pop) begin
            if (write_idx_q != WORD_IDX_W'(WORDS - 1)) begin
              write_idx_q <= write_idx_q + 1'b1;
            end
            if (core_i.last) begin
              last_idx_q <= write_idx_q;
              state_q    <= ASM_SEND;
            end
          end
        end
        ASM_SIGN: begin
          if (!ep_up_i) begin
            state_q <= ASM_IDLE;
          end else if (sign_done) begin
            last_idx_q <= WORD_IDX_W'(FIRST_DATA);
            state_q    <= ASM_SEND;
          end
        end
        ASM_SKIP: begin
          if (!ep_up_i || (core_pop && core_i.last)) begin
            state_q <= ASM_IDLE;
          end
        end
        ASM_SEND: begin
          if (send_drop || (send_commit && send_silent_q)) begin
            state_q <= ASM_IDLE;
          end else if (rsp_valid_o && rsp_ready_i) begin
            read_idx_q <= read_idx_q + 1'b1;
            if (read_idx_q == last_idx_q) begin
              state_q <= ASM_IDLE;
            end
          end
        end
        default: state_q <= ASM_IDLE;
      endcase

      if (!ep_up_i) begin
        chunk_seq_q <= '0;
      end else if (chunk_done && (chunk_type_q == PKT_UNLOAD_DATA)) begin
        chunk_seq_q <= chunk_final_q ? '0 : chunk_seq_q + 1'b1;
      end

      // WRAP chunks are counted per packet, and the count survives the domain going down
      if (query_pop) begin
        wrap_seq_q <= '0;
      end else if (send_commit && (send_type_q == PKT_WRAP_DATA)) begin
        wrap_seq_q <= wrap_seq_q + 1'b1;
      end
    end
  end

  // Track the response in ASM_SEND
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_local_q   <= 1'b0;
      send_final_q   <= 1'b0;
      send_prev_q    <= 1'b0;
      send_offered_q <= 1'b0;
      send_silent_q  <= 1'b0;
    end else begin
      send_prev_q <= state_q == ASM_SEND;
      if (state_q != ASM_SEND) begin
        send_local_q   <= local_answer;
        send_final_q   <= status_done || wrap_final_done || sign_done;
        send_offered_q <= 1'b0;
        send_silent_q  <= sign_done && !head_report;
      end else if (rsp_valid_o) begin
        send_offered_q <= 1'b1;
      end
    end
  end

  // Store the words
  always_ff @(posedge clk_i) begin
    if (local_answer && head_wrap) begin
      send_type_q <= PKT_WRAP_DATA;
      send_src_q  <= wrap_src;
    end else if (empty_chunk) begin
      send_type_q <= PKT_WRAP_DATA;
      send_src_q  <= wrap_src;
    end else if (local_answer && head_sign) begin
      send_type_q <= PKT_SIGN_RSP;
      send_src_q <= sign_src;
      buffer_q[FIRST_DATA] <= '0;
    end else if (local_answer) begin
      send_type_q <= PKT_STATUS_RSP;
      send_src_q  <= status_src;
      buffer_q[2] <= word_t'(local_word0);
      buffer_q[3] <= '0;
      buffer_q[4] <= '0;
      buffer_q[5] <= '0;
      buffer_q[6] <= word_t'(word4);
    end else if (core_pop && state_q == ASM_STATUS && ep_up_i) begin
      if (write_idx_q == WORD_IDX_W'(FIRST_DATA)) begin
        buffer_q[write_idx_q] <= word_t'(patched_word0);
      end else if (write_idx_q != WORD_IDX_W'(STATUS_LAST)) begin
        buffer_q[write_idx_q] <= core_i.data;
      end
      if (core_i.last) begin
        send_type_q <= PKT_STATUS_RSP;
        send_src_q <= status_src;
        buffer_q[STATUS_LAST] <= word_t'(word4);
      end
    end else if (core_pop && state_q == ASM_SIGN && ep_up_i) begin
      send_type_q <= PKT_SIGN_RSP;
      send_src_q <= sign_src;
      buffer_q[FIRST_DATA] <= core_i.data;
    end else if (core_pop && state_q == ASM_CHUNK && ep_up_i) begin
      buffer_q[write_idx_q] <= core_i.data;
      if (core_i.last) begin
        send_type_q <= chunk_type_q;
        send_src_q  <= chunk_src;
      end
    end
  end

  // Count missed checks. A CLEAR clears what was counted before it, so a check missed in the same
  // cycle still counts.
  always_comb begin
    missed_checks_d = missed_checks_q;
    if (clear_i) begin
      missed_checks_d = 16'(missed_check);
    end else if (missed_check && (missed_checks_q != '1)) begin
      missed_checks_d = missed_checks_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      missed_checks_q <= '0;
    end else begin
      missed_checks_q <= missed_checks_d;
    end
  end

  // Count for each query the missed checks it reports. A query starts at the count as it stands
  // after its own cycle and then counts only the checks missed ahead of it, so a CLEAR sent behind
  // a STATUS leaves its answer as it was, even when the CLEAR reaches the network side first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_missed_q <= '0;
    end else begin
      for (int i = 0; i < QUERIES; i++) begin
        if (missed_check && (query_missed_q[i] != '1)) begin
          query_missed_q[i] <= query_missed_q[i] + 1'b1;
        end
      end
      if (query_push) begin
        query_missed_q[query_tail_q] <= missed_checks_d;
      end
    end
  end

  // Offer the complete response, whose length is its last word index
  assign rsp_valid_o = (state_q == ASM_SEND) && !send_silent_q &&
      (send_local_q || send_offered_q || (send_prev_q && ep_up_i));
  assign rsp_o.last = read_idx_q == last_idx_q;

  always_comb begin
    send_src = send_src_q;
    send_src.source = ep_id_t'(EP_ID);
    if (read_idx_q == '0) begin
      rsp_o.data = make_hdr(send_type_q, 4'h0, 16'(last_idx_q));
    end else if (read_idx_q == WORD_IDX_W'(1)) begin
      rsp_o.data = word_t'(send_src);
    end else begin
      rsp_o.data = buffer_q[read_idx_q];
    end
  end

  // Checks
  `CTM_ASSERT(rsp_held, clk_i, rst_ni, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o
                                                                                                 ))
  `CTM_ASSERT(queries_in_range, clk_i, rst_ni, query_count_q <= QUERY_COUNT_W'(QUERIES))
  `CTM_ASSERT(pop_has_query, clk_i, rst_ni, query_pop |-> head_valid)
  // A core reset can tear the word taken at its edge into any header, which the unit then drops. A
  // header that breaks the rules below is allowed only where ep_up_i is low two cycles later.
  `CTM_ASSERT(
      status_tag_matches, clk_i, rst_ni,
      core_pop && state_q == ASM_IDLE && core_hdr.ptype == PKT_STATUS_RSP && head_valid && core_hdr.tag != head_tag |-> ##2 !ep_up_i)
  `CTM_ASSERT(send_ends_on_last, clk_i, rst_ni, state_q == ASM_SEND |-> read_idx_q <= last_idx_q)
  `CTM_ASSERT(
      wrap_chunk_owned, clk_i, rst_ni,
      core_pop && state_q == ASM_IDLE && core_hdr.ptype == PKT_WRAP_DATA && !(head_valid && head_wrap && head_bound) |-> ##2 !ep_up_i)
  `CTM_ASSERT(
      status_answer_owned, clk_i, rst_ni,
      core_pop && state_q == ASM_IDLE && core_hdr.ptype == PKT_STATUS_RSP && !(head_valid && !head_wrap && !head_sign && head_bound) |-> ##2 !ep_up_i)
  `CTM_ASSERT(wrap_final_pops, clk_i, rst_ni,
              wrap_final_done && !(head_valid && head_wrap) |-> ##2 !ep_up_i)
  `CTM_ASSERT(
      wrap_final_commits, clk_i, rst_ni,
      send_commit && send_final_q && (send_type_q == PKT_WRAP_DATA) |-> head_valid && head_wrap)
  `CTM_ASSERT(core_answer_confirmed, clk_i, rst_ni,
              rsp_valid_o && !send_local_q |-> send_prev_q && (send_offered_q || ep_up_i))
  `CTM_ASSERT(offer_held_once_made, clk_i, rst_ni,
              send_offered_q && (state_q == ASM_SEND) |-> rsp_valid_o)
  `CTM_ASSERT(no_pop_in_send, clk_i, rst_ni, state_q == ASM_SEND |-> !core_ready_o)
  `CTM_ASSERT(
      sign_answer_owned, clk_i, rst_ni,
      core_pop && state_q == ASM_IDLE && core_hdr.ptype == PKT_SIGN_RSP && !(head_valid && head_sign && head_bound && (core_hdr.tag == head_id[7:0])) |-> ##2 !ep_up_i)
  `CTM_ASSERT(sign_query_owned, clk_i, rst_ni,
              query_push && query_sign_i |-> query_sign_ctl_i.check || query_sign_ctl_i.report)
  `CTM_ASSERT(sign_retired_once, clk_i, rst_ni, !(local_answer && send_commit))
  `CTM_ASSERT(
      sign_answer_is_final, clk_i, rst_ni,
      send_commit && (send_type_q == PKT_SIGN_RSP) |-> send_final_q && head_sign && (head_report != send_silent_q))
  `CTM_ASSERT(
      sign_leaves_one_way, clk_i, rst_ni,
      query_pop && head_sign |-> local_answer || (send_commit && (send_type_q == PKT_SIGN_RSP)))
  `CTM_ASSERT(
      silent_never_offered, clk_i, rst_ni,
      send_silent_q && (state_q == ASM_SEND) |-> !rsp_valid_o && send_final_q && !send_local_q)
  `CTM_ASSERT(sign_entry_owned, clk_i, rst_ni,
              head_valid && head_sign |-> head_check || head_report)
  `CTM_ASSERT(missed_only_for_check, clk_i, rst_ni, missed_check |-> head_valid && head_check)
  `CTM_ASSERT(missed_never_falls, clk_i, rst_ni, !clear_i |-> missed_checks_d >= missed_checks_q)

  // Keep the missed checks of outstanding queries through a CLEAR
  for (genvar i = 0; i < QUERIES; i++) begin : gen_query_missed
    `CTM_ASSERT(clear_keeps_query_count, clk_i, rst_ni,
                clear_i && !missed_check && !query_push |=> $stable(query_missed_q[i]))
    `CTM_ASSERT(query_count_not_below_live, clk_i, rst_ni,
                QUERY_COUNT_W'(QUERY_PTR_W'(i) - query_head_q) < query_count_q |-> query_missed_q[i] >= missed_checks_q)
  end

endmodule
