// Packet framer

`include "ctm_assert.svh"

module ctm_framer
  import ctm_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         test_mode_i,
    input  logic         in_valid_i,
    input  word_t        in_data_i,
    output logic         in_ready_o,
    input  logic         in_cut_i,
    output logic         out_valid_o,
    output frm_t         out_o,
    input  logic         out_ready_i,
    output logic         synced_o,
    output logic  [15:0] link_errors_o,
    output logic  [15:0] header_errors_o,
    output logic  [31:0] words_o
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned BEAT_W = $bits(frm_t);
  localparam int unsigned PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned ERR_COUNT_W = 16;
  localparam int unsigned LENGTH_W = 16;
  localparam int unsigned CODE_W = 8;

  typedef enum logic [1:0] {
    StHunt,
    StBoundary,
    StPayload,
    StCrc
  } state_e;

  typedef enum logic [1:0] {
    SyncNone,
    SyncFirst,
    SyncSecond
  } sync_e;

  typedef union packed {
    word_t    word;
    pkt_hdr_t hdr;
  } slot_word_t;

  // One input word, classified on its way in, and a cut that precedes it
  typedef struct packed {
    logic       cut;
    logic       valid;
    logic       idle;
    logic       sync0;
    logic       sync1;
    logic       sync2;
    logic       header;
    slot_word_t data;
  } slot_t;

  logic                     running_q;
  logic                     accept;
  logic                     slot_busy;
  logic                     advance;
  logic                     slot_load;
  slot_t                    slot_d;
  slot_t                    slot_q;

  state_e                   state_d;
  state_e                   state_q;
  sync_e                    sync_d;
  sync_e                    sync_q;
  logic   [   LENGTH_W-1:0] payload_count_d;
  logic   [   LENGTH_W-1:0] payload_count_q;
  logic   [   LENGTH_W-1:0] last_index_d;
  logic   [   LENGTH_W-1:0] last_index_q;
  word_t                    crc_step;
  word_t                    crc_d;
  word_t                    crc_q;
  logic                     header_error;
  logic                     push;
  frm_t                     push_beat;

  logic   [      PTR_W-1:0] wr_ptr_q;
  logic   [      PTR_W-1:0] rd_ptr_q;
  logic   [    COUNT_W-1:0] out_count_q;
  logic                     pop;

  logic   [ERR_COUNT_W-1:0] link_errors_q;
  logic   [ERR_COUNT_W-1:0] header_errors_q;
  logic   [           31:0] words_q;

  // Hold off the ingress until reset has ended
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Take a word only when the slot and the output queue both have room. The ready comes from flops
  // alone, so out_ready_i has no combinational path back to the ingress.
  assign slot_busy = slot_q.valid || slot_q.cut;
  assign advance = slot_busy && (out_count_q < COUNT_W'(OUT_DEPTH));
  assign slot_load = !slot_busy || advance;
  assign in_ready_o = running_q && ((out_count_q + COUNT_W'(slot_busy)) < COUNT_W'(OUT_DEPTH));
  assign accept = in_valid_i && in_ready_o;

  // Classify the incoming word
  always_comb begin
    slot_d = slot_q;
    if (slot_load) begin
      slot_d.cut = in_cut_i;
      slot_d.valid = accept;
      slot_d.idle = in_data_i == '0;
      slot_d.sync0 = in_data_i == SYNC_WORD0;
      slot_d.sync1 = in_data_i == SYNC_WORD1;
      slot_d.sync2 = in_data_i == SYNC_WORD2;
      slot_d.data.word = in_data_i;
      slot_d.header = hdr_ok(in_data_i) && (slot_d.data.hdr.ptype != PKT_IDLE) &&
          (slot_d.data.hdr.ptype != PKT_SYNC);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_d;
    end
  end

  // Frame one slot per cycle
  assign crc_step = crc32_word(crc_q, slot_q.data.word);

  always_comb begin
    state_e state_now;
    sync_e  sync_now;

    state_d = state_q;
    sync_d = sync_q;
    payload_count_d = payload_count_q;
    last_index_d = last_index_q;
    crc_d = crc_q;
    header_error = 1'b0;
    push = 1'b0;
    push_beat = '{kind: FRM_DATA, good: 1'b1, data: slot_q.data.word};
    state_now = state_q;
    sync_now = sync_q;

    if (advance) begin
      // Apply a cut ahead of the word that shares its slot
      if (slot_q.cut) begin
        if ((state_q == StPayload) || (state_q == StCrc)) begin
          push = 1'b1;
          push_beat = '{kind: FRM_ERR, good: 1'b0, data: word_t'(ERR_CUT)};
        end
        state_now = StHunt;
        sync_now = SyncNone;
        state_d = StHunt;
        sync_d = SyncNone;
        crc_d = CRC_INIT;
      end

      if (slot_q.valid) begin
        unique case (state_now)
          StHunt: begin
            if (slot_q.sync0) begin
              sync_d = SyncFirst;
            end else if ((sync_now == SyncFirst) && slot_q.sync1) begin
              sync_d = SyncSecond;
            end else if ((sync_now == SyncSecond) && slot_q.sync2) begin
              sync_d  = SyncNone;
              state_d = StBoundary;
            end else begin
              sync_d = SyncNone;
            end
          end

          StBoundary: begin
            if (slot_q.header) begin
              push = 1'b1;
              push_beat = '{kind: FRM_HDR, good: 1'b1, data: slot_q.data.word};
              crc_d = crc_step;
              payload_count_d = '0;
              last_index_d = slot_q.data.hdr.length - LENGTH_W'(1'b1);
              state_d = (slot_q.data.hdr.length == '0) ? StCrc : StPayload;
            end else if (!(slot_q.idle || slot_q.sync0 || slot_q.sync1 || slot_q.sync2)) begin
              push = 1'b1;
              push_beat = '{
                  kind: FRM_ERR,
                  good: 1'b0,
                  data: {slot_q.data.word[31:CODE_W], CODE_W'(ERR_HDR_CHECK)}
              };
              header_error = 1'b1;
              state_d = StHunt;
              sync_d = SyncNone;
            end
          end

          StPayload: begin
            push = 1'b1;
            push_beat = '{kind: FRM_DATA, good: 1'b1, data: slot_q.data.word};
            crc_d = crc_step;
            payload_count_d = payload_count_q + LENGTH_W'(1'b1);
            if (payload_count_q == last_index_q) begin
              state_d = StCrc;
            end
          end

          StCrc: begin
            push = 1'b1;
            push_beat = '{
                kind: FRM_CRC,
                good: slot_q.data.word == ~crc_q,
                data: slot_q.data.word
            };
            crc_d = CRC_INIT;
            state_d = StBoundary;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StHunt;
      sync_q <= SyncNone;
      payload_count_q <= '0;
      last_index_q <= '0;
      crc_q <= CRC_INIT;
    end else begin
      state_q <= state_d;
      sync_q <= sync_d;
      payload_count_q <= payload_count_d;
      last_index_q <= last_index_d;
      crc_q <= crc_d;
    end
  end

  assign synced_o = state_q != StHunt;

  // Queue beats for the sequencer
  assign pop = out_valid_o && out_ready_i;
  assign out_valid_o = out_count_q != '0;

  ctm_regfile #(
      .WIDTH(BEAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_mem (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_enable_i(test_mode_i),
      .write_i      (push),
      .write_addr_i (wr_ptr_q),
      .write_data_i (push_beat),
      .read_addr_i  (rd_ptr_q),
      .read_data_o  (out_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      out_count_q <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + PTR_W'(1'b1);
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + PTR_W'(1'b1);
      end
      out_count_q <= out_count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Count link words, cuts and header errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q <= '0;
      link_errors_q <= '0;
      header_errors_q <= '0;
    end else begin
      if (accept) begin
        words_q <= words_q + 32'd1;
      end
      if (in_cut_i && (link_errors_q != '1)) begin
        link_errors_q <= link_errors_q + ERR_COUNT_W'(1'b1);
      end
      if (header_error && (header_errors_q != '1)) begin
        header_errors_q <= header_errors_q + ERR_COUNT_W'(1'b1);
      end
    end
  end

  assign words_o = words_q;
  assign link_errors_o = link_errors_q;
  assign header_errors_o = header_errors_q;

  // Check the output handshake
  `CTM_ASSERT(out_valid_held, clk_i, rst_ni, out_valid_o && !out_ready_i |=> out_valid_o)
  `CTM_ASSERT(out_beat_held, clk_i, rst_ni, out_valid_o && !out_ready_i |=> $stable(out_o))
  `CTM_ASSERT(out_beat_known, clk_i, rst_ni, out_valid_o |-> !$isunknown(out_o))

  // Check the queue and slot
  `CTM_ASSERT(queue_no_overflow, clk_i, rst_ni, push |-> out_count_q < COUNT_W'(OUT_DEPTH))
  `CTM_ASSERT(queue_count_in_range, clk_i, rst_ni, out_count_q <= COUNT_W'(OUT_DEPTH))
  `CTM_ASSERT(accept_into_free_slot, clk_i, rst_ni, accept |-> slot_load)

  // A slot that waits holds a lone cut, so a second cut can merge into it with no word between
  `CTM_ASSERT(waiting_slot_holds_cut, clk_i, rst_ni, !slot_load |-> slot_q.cut && !slot_q.valid)
  `CTM_ASSERT_ASYNC(no_accept_in_reset, clk_i, !rst_ni |-> !in_ready_o)

  // Check framing invariants
  `CTM_ASSERT(payload_within_length, clk_i, rst_ni,
              state_q == StPayload |-> payload_count_q <= last_index_q)
  `CTM_ASSERT(data_only_in_packet, clk_i, rst_ni,
              push && (push_beat.kind == FRM_DATA) |-> state_q == StPayload && !slot_q.cut)
  `CTM_ASSERT(crc_only_at_packet_end, clk_i, rst_ni,
              push && (push_beat.kind == FRM_CRC) |-> state_q == StCrc && !slot_q.cut)
  `CTM_ASSERT(header_only_at_boundary, clk_i, rst_ni,
              push && (push_beat.kind == FRM_HDR) |-> state_q == StBoundary && !slot_q.cut)
  `CTM_ASSERT(crc_restarts_at_boundary, clk_i, rst_ni,
              state_q != StPayload && state_q != StCrc |-> crc_q == CRC_INIT)
  `CTM_ASSERT(sync_progress_only_in_hunt, clk_i, rst_ni, sync_q != SyncNone |-> state_q == StHunt)

endmodule
