// Unload packing and chunks

`include "ctm_assert.svh"

module ctm_ep_unload
  import ctm_pkg::cmd_t;
  import ctm_pkg::rsp_t;
#(
    parameter int unsigned CHANS = ctm_pkg::CHANS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Unload command from the dispatcher
    input  logic take_i,
    input  cmd_t cmd_i,
    output logic active_o,

    // Shift control
    output logic             room_o,
    input  logic             issue_i,
    input  logic             sample_i,
    input  logic             last_i,
    input  logic [CHANS-1:0] sample_bits_i,

    // Response queue
    output logic rsp_valid_o,
    output rsp_t rsp_o,
    input  logic rsp_ready_i
);

  import ctm_pkg::*;

  localparam int unsigned CHUNK_WORDS = 5;
  localparam int unsigned WORD_DEPTH = 8;
  localparam int unsigned WORD_PTR_W = $clog2(WORD_DEPTH);
  localparam int unsigned WORD_COUNT_W = WORD_PTR_W + 1;
  localparam int unsigned PACK_LOW_W = CHANS + 7;
  localparam int unsigned PACK_W = PACK_LOW_W + 24;
  localparam int unsigned SIZE_W = 20;
  localparam int unsigned CHUNK_BITS = CHUNK_WORDS * 32;

  typedef enum logic [1:0] {
    CHUNK_IDLE,
    CHUNK_HEADER,
    CHUNK_DATA
  } chunk_state_e;

  cmd_unload_t unload_arg;

  // Unload size
  logic unload_active_q;
  logic [4:0] unload_chains_q;
  logic [4:0] unload_chains_d;
  logic [CHANS-1:0] unload_mask_q;
  logic [CHANS-1:0] unload_mask_d;
  logic [15:0] unload_cycles_q;
  logic operands_valid_q;
  logic partial_valid_q;
  logic [SIZE_W-1:0] partial_low_q;
  logic [SIZE_W-1:0] partial_high_q;
  logic sized_q;
  logic [SIZE_W-1:0] bits_left_q;

  // Packing
  logic [WORD_PTR_W:0] inflight_q;
  logic [4:0] pack_pos_q;
  logic [5:0] pack_sum;
  logic pack_valid_q;
  logic [PACK_LOW_W-1:0] pack_low_q;
  logic [1:0] pack_high_q;
  logic pack_wrap_q;
  logic pack_last_q;
  logic pack_rest_q;
  logic [PACK_W-1:0] pack_merged;
  word_t pack_acc_q;
  logic pack_flush_q;
  logic packed_done_q;
  logic word_write;
  word_t word_write_data;

  // Words and chunks
  word_t [WORD_DEPTH-1:0] words_q;
  logic [WORD_PTR_W-1:0] word_write_ptr_q;
  logic [WORD_PTR_W-1:0] word_read_ptr_q;
  logic [WORD_COUNT_W-1:0] word_count_q;
  logic word_read;
  chunk_state_e chunk_state_q;
  logic chunk_final_q;
  logic [2:0] chunk_left_q;
  logic chunk_final;
  logic [7:0] final_bits;
  logic [2:0] final_words;
  logic chunk_sent;
  core_rsp_hdr_t chunk_header;
  logic chunk_valid;
  rsp_t chunk_rsp;

  logic unused_fields;

  assign unload_arg = cmd_unload_t'(cmd_i.arg);

  // Track the unload from its command to its final chunk
  always_comb begin
    unload_chains_d = unload_arg.chains;
    if (unload_arg.chains == '0) begin
      unload_chains_d = 5'd1;
    end else if (unload_arg.chains > 5'(CHANS)) begin
      unload_chains_d = 5'(CHANS);
    end
    for (int chain = 0; chain < CHANS; chain++) begin
      unload_mask_d[chain] = 5'(chain) < unload_chains_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unload_active_q <= 1'b0;
      unload_chains_q <= 5'd1;
      unload_mask_q   <= '0;
    end else if (flush_i) begin
      unload_active_q <= 1'b0;
    end else if (take_i) begin
      unload_active_q <= 1'b1;
      unload_chains_q <= unload_chains_d;
      unload_mask_q   <= unload_mask_d;
    end else if (chunk_sent && chunk_final_q) begin
      unload_active_q <= 1'b0;
    end
  end

  // Keep the cycle count for sizing
  always_ff @(posedge clk_i) begin
    if (take_i) begin
      unload_cycles_q <= unload_arg.cycles;
    end
  end

  // Size the unload in bits, cycles times chains, in two steps of one add each
  always_ff @(posedge clk_i) begin
    partial_low_q <= (unload_chains_q[0] ? SIZE_W'(unload_cycles_q) : '0) +
                     (unload_chains_q[1] ? SIZE_W'(unload_cycles_q) << 1 : '0);
    if (unload_chains_q[4]) begin
      partial_high_q <= SIZE_W'(unload_cycles_q) << 4;
    end else begin
      partial_high_q <= (unload_chains_q[2] ? SIZE_W'(unload_cycles_q) << 2 : '0) +
                        (unload_chains_q[3] ? SIZE_W'(unload_cycles_q) << 3 : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operands_valid_q <= 1'b0;
      partial_valid_q  <= 1'b0;
      sized_q          <= 1'b0;
      bits_left_q      <= '0;
    end else if (flush_i) begin
      operands_valid_q <= 1'b0;
      partial_valid_q  <= 1'b0;
      sized_q          <= 1'b0;
    end else begin
      operands_valid_q <= take_i;
      partial_valid_q  <= operands_valid_q;
      if (take_i) begin
        sized_q <= 1'b0;
      end else if (partial_valid_q) begin
        sized_q     <= 1'b1;
        bits_left_q <= partial_low_q + partial_high_q;
      end else if ((chunk_state_q == CHUNK_HEADER) && rsp_ready_i && !chunk_final_q) begin
        bits_left_q <= bits_left_q - SIZE_W'(CHUNK_BITS);
      end
    end
  end

  // Issue an unload pulse only when its word and a final partial word both have room
  assign room_o = (WORD_COUNT_W + 1)'(word_count_q) + (WORD_COUNT_W + 1)'(inflight_q) +
                       (WORD_COUNT_W + 1)'(2) <= (WORD_COUNT_W + 1)'(WORD_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (flush_i) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + (WORD_PTR_W + 1)'(issue_i) - (WORD_PTR_W + 1)'(pack_valid_q);
    end
  end

  // Place each sample at the bit position, first by the low three bits of the offset
  assign pack_sum = {1'b0, pack_pos_q} + {1'b0, unload_chains_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_pos_q   <= '0;
      pack_valid_q <= 1'b0;
    end else if (flush_i || take_i) begin
      pack_pos_q   <= '0;
      pack_valid_q <= 1'b0;
    end else begin
      pack_valid_q <= sample_i;
      if (sample_i) begin
        pack_pos_q <= pack_sum[4:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pack_low_q  <= PACK_LOW_W'(sample_bits_i & unload_mask_q) << pack_pos_q[2:0];
    pack_high_q <= pack_pos_q[4:3];
    pack_wrap_q <= pack_sum[5];
    pack_last_q <= last_i;
    pack_rest_q <= pack_sum[4:0] != '0;
  end

  // Then by whole bytes, and emit each completed word
  assign pack_merged = PACK_W'(pack_acc_q) | (PACK_W'(pack_low_q) << {pack_high_q, 3'b000});

  always_comb begin
    word_write      = 1'b0;
    word_write_data = pack_merged[31:0];
    if (pack_flush_q) begin
      word_write      = 1'b1;
      word_write_data = pack_acc_q;
    end else if (pack_valid_q) begin
      word_write = pack_wrap_q || (pack_last_q && pack_rest_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_acc_q    <= '0;
      pack_flush_q  <= 1'b0;
      packed_done_q <= 1'b0;
    end else if (flush_i) begin
      pack_acc_q    <= '0;
      pack_flush_q  <= 1'b0;
      packed_done_q <= 1'b0;
    end else if (take_i) begin
      pack_acc_q    <= '0;
      pack_flush_q  <= 1'b0;
      packed_done_q <= unload_arg.cycles == '0;
    end else if (pack_flush_q) begin
      pack_acc_q    <= '0;
      pack_flush_q  <= 1'b0;
      packed_done_q <= 1'b1;
    end else if (pack_valid_q) begin
      if (pack_last_q) begin
        pack_acc_q    <= pack_wrap_q ? 32'(pack_merged[PACK_W-1:32]) : '0;
        pack_flush_q  <= pack_wrap_q && pack_rest_q;
        packed_done_q <= !(pack_wrap_q && pack_rest_q);
      end else begin
        pack_acc_q <= pack_wrap_q ? 32'(pack_merged[PACK_W-1:32]) : pack_merged[31:0];
      end
    end
  end

  // Hold unload words until a chunk can go out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_write_ptr_q <= '0;
      word_read_ptr_q  <= '0;
      word_count_q     <= '0;
    end else if (flush_i || take_i) begin
      word_write_ptr_q <= '0;
      word_read_ptr_q  <= '0;
      word_count_q     <= '0;
    end else begin
      word_write_ptr_q <= word_write_ptr_q + WORD_PTR_W'(word_write);
      word_read_ptr_q  <= word_read_ptr_q + WORD_PTR_W'(word_read);
      word_count_q     <= word_count_q + WORD_COUNT_W'(word_write) - WORD_COUNT_W'(word_read);
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_write) begin
      words_q[word_write_ptr_q] <= word_write_data;
    end
  end

  // Open each chunk as soon as the unload is sized and pass its words on as they are packed. The
  // network side holds a chunk until it is whole, so only the final flag needs the size.
  assign chunk_final = bits_left_q <= SIZE_W'(CHUNK_BITS);
  assign final_bits  = bits_left_q[7:0] + 8'd31;
  assign final_words = final_bits[7:5];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_state_q <= CHUNK_IDLE;
      chunk_final_q <= 1'b0;
      chunk_left_q  <= '0;
    end else if (flush_i) begin
      chunk_state_q <= CHUNK_IDLE;
    end else begin
      case (chunk_state_q)
        CHUNK_IDLE: begin
          if (unload_active_q && sized_q) begin
            chunk_state_q <= CHUNK_HEADER;
            chunk_final_q <= chunk_final;
            chunk_left_q  <= chunk_final ? final_words : 3'(CHUNK_WORDS);
          end
        end
        CHUNK_HEADER: begin
          if (rsp_ready_i) begin
            chunk_state_q <= (chunk_left_q == '0) ? CHUNK_IDLE : CHUNK_DATA;
          end
        end
        CHUNK_DATA: begin
          if (word_read) begin
            chunk_left_q <= chunk_left_q - 3'd1;
            if (chunk_left_q == 3'd1) begin
              chunk_state_q <= CHUNK_IDLE;
            end
          end
        end
        default: chunk_state_q <= CHUNK_IDLE;
      endcase
    end
  end

  assign word_read = (chunk_state_q == CHUNK_DATA) && (word_count_q != '0) && rsp_ready_i && !flush_i;
  assign chunk_sent = chunk_valid && rsp_ready_i && chunk_rsp.last;

  always_comb begin
    chunk_header = '0;
    chunk_header.ptype = PKT_UNLOAD_DATA;
    chunk_header.final_chunk = chunk_final_q;
    chunk_valid              = (chunk_state_q == CHUNK_HEADER) ||
                               ((chunk_state_q == CHUNK_DATA) && (word_count_q != '0));
    if (chunk_state_q == CHUNK_HEADER) begin
      chunk_rsp = rsp_t'{last: chunk_left_q == '0, data: word_t'(chunk_header)};
    end else begin
      chunk_rsp = rsp_t'{last: chunk_left_q == 3'd1, data: words_q[word_read_ptr_q]};
    end
  end
  assign active_o = unload_active_q;
  assign rsp_valid_o = chunk_valid;
  assign rsp_o = chunk_rsp;

  assign unused_fields = ^{cmd_i.commit, cmd_i.cmd, unload_arg.reserved, unload_arg.divider,
                           unload_arg.reserved_mode, final_bits[4:0]};

  // Checks
  `CTM_ASSERT(words_in_range, clk_i, rst_ni, word_count_q <= WORD_COUNT_W'(WORD_DEPTH))
  `CTM_ASSERT(word_fifo_no_overflow, clk_i, rst_ni,
              word_write && !word_read |-> word_count_q < WORD_COUNT_W'(WORD_DEPTH))
  `CTM_ASSERT(chunk_waits_for_size, clk_i, rst_ni,
              chunk_state_q != CHUNK_IDLE |-> sized_q && unload_active_q)
  `CTM_ASSERT(chunk_not_final_early, clk_i, rst_ni,
              chunk_state_q == CHUNK_HEADER && !chunk_final_q |-> !chunk_final)
  `CTM_ASSERT(last_word_ends_packing, clk_i, rst_ni,
              word_read && chunk_final_q && chunk_rsp.last |-> packed_done_q && word_count_q == 1)
  `CTM_ASSERT(no_wait_after_packing, clk_i, rst_ni,
              chunk_state_q == CHUNK_DATA |-> !packed_done_q || word_count_q != '0)
  `CTM_ASSERT(flush_and_last_apart, clk_i, rst_ni, !(pack_flush_q && pack_valid_q))
  `CTM_ASSERT(idle_after_flush, clk_i, rst_ni,
              flush_i |=> !unload_active_q && chunk_state_q == CHUNK_IDLE)
  `CTM_ASSERT(take_when_idle, clk_i, rst_ni, take_i |-> !unload_active_q)
  `CTM_ASSERT(sample_needs_unload, clk_i, rst_ni, issue_i |-> unload_active_q && room_o)

endmodule
