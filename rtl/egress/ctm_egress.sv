// Response merge and CRC

`include "ctm_assert.svh"

module ctm_egress
  import ctm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic root_valid_i,
    input  rsp_t root_i,
    output logic root_ready_o,

    input  logic fab_valid_i,
    input  rsp_t fab_i,
    output logic fab_ready_o,

    output logic  out_valid_o,
    output word_t out_data_o,
    output logic  out_last_o,
    input  logic  out_ready_i
);

  localparam int unsigned WORD_COUNT_W = $clog2(RSP_MAX + 1);

  typedef struct packed {
    logic  last;
    word_t data;
  } beat_t;

  logic up_q;
  logic active_q;
  logic source_fab_q;
  logic prefer_fab_q;
  logic crc_phase_q;
  word_t crc_q;
  logic [WORD_COUNT_W-1:0] words_q;

  logic out_valid_q;
  beat_t out_q;
  logic skid_valid_q;
  beat_t skid_q;

  logic room;
  logic out_take;
  logic grant_fab;
  logic select_fab;
  logic accepting;
  logic in_valid;
  rsp_t in_word;
  logic in_fire;
  logic push_valid;
  beat_t push_beat;

  assign room = !skid_valid_q;
  assign out_take = out_valid_q && out_ready_i;

  // Pick a source at a packet boundary, alternating when both wait
  always_comb begin
    if (root_valid_i && fab_valid_i) begin
      grant_fab = prefer_fab_q;
    end else begin
      grant_fab = fab_valid_i;
    end
  end

  assign select_fab = active_q ? source_fab_q : grant_fab;
  assign accepting = up_q && room && !crc_phase_q;
  assign in_valid = select_fab ? fab_valid_i : root_valid_i;
  assign in_word = select_fab ? fab_i : root_i;
  assign in_fire = accepting && in_valid;
  assign root_ready_o = accepting && !select_fab;
  assign fab_ready_o = accepting && select_fab;

  // Forward the response, then its CRC word
  always_comb begin
    push_valid = 1'b0;
    push_beat  = '0;
    if (crc_phase_q && room) begin
      push_valid = 1'b1;
      push_beat.last = 1'b1;
      push_beat.data = ~crc_q;
    end else if (in_fire) begin
      push_valid = 1'b1;
      push_beat.data = in_word.data;
    end
  end

  // Packet state and running CRC
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= 1'b0;
      active_q <= 1'b0;
      source_fab_q <= 1'b0;
      prefer_fab_q <= 1'b0;
      crc_phase_q <= 1'b0;
      crc_q <= CRC_INIT;
      words_q <= '0;
    end else begin
      up_q <= 1'b1;
      if (crc_phase_q && room) begin
        crc_phase_q <= 1'b0;
        crc_q <= CRC_INIT;
        words_q <= '0;
      end else if (in_fire) begin
        crc_q   <= crc32_word(crc_q, in_word.data);
        words_q <= words_q + 1'b1;
        if (!active_q) begin
          source_fab_q <= select_fab;
          prefer_fab_q <= !select_fab;
        end
        active_q <= !in_word.last;
        crc_phase_q <= in_word.last;
      end
    end
  end

  // Output register with skid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
      skid_valid_q <= 1'b0;
      skid_q <= '0;
    end else begin
      if (skid_valid_q) begin
        if (out_take) begin
          out_q <= skid_q;
          skid_valid_q <= 1'b0;
        end
      end else if (push_valid) begin
        if (!out_valid_q || out_take) begin
          out_valid_q <= 1'b1;
          out_q <= push_beat;
        end else begin
          skid_valid_q <= 1'b1;
          skid_q <= push_beat;
        end
      end else if (out_take) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_q.data;
  assign out_last_o  = out_q.last;

  // Handshakes
  `CTM_ASSERT(out_hold, clk_i, rst_ni, out_valid_o && !out_ready_i |=> out_valid_o && $stable
                                       (out_data_o) && $stable(out_last_o))
  `CTM_ASSERT(root_hold, clk_i, rst_ni, root_valid_i && !root_ready_o |=> root_valid_i && $stable
                                        (root_i))
  `CTM_ASSERT(fab_hold, clk_i, rst_ni, fab_valid_i && !fab_ready_o |=> fab_valid_i && $stable(fab_i
                                                                                                 ))

  // Packet atomicity and size
  `CTM_ASSERT(one_source_at_a_time, clk_i, rst_ni, !(root_ready_o && fab_ready_o))
  `CTM_ASSERT(source_held_in_packet, clk_i, rst_ni, active_q |-> select_fab == source_fab_q)
  `CTM_ASSERT(response_fits, clk_i, rst_ni, in_fire |-> words_q < WORD_COUNT_W'(RSP_MAX - 1))
  `CTM_ASSERT(skid_only_behind_output, clk_i, rst_ni, skid_valid_q |-> out_valid_q)

  `CTM_COVER(both_sources_wait, clk_i, rst_ni,
             root_valid_i && fab_valid_i && !active_q && !crc_phase_q)

endmodule
