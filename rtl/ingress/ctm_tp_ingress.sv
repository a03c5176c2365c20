// Tester port ingress

`include "ctm_assert.svh"

module ctm_tp_ingress
  import ctm_pkg::*;
(
    input  logic            tp_clk_i,
    input  logic            tp_rst_ni,
    input  logic            tp_valid_i,
    input  tp_word_t        tp_data_i,
    output logic            tp_stop_o,
    input  logic            net_clk_i,
    input  logic            net_rst_ni,
    input  logic            test_mode_i,
    input  logic            tam_en_i,
    output logic            out_valid_o,
    output word_t           out_data_o,
    input  logic            out_ready_i,
    output logic            out_cut_o,
    output logic     [15:0] overflow_count_o
);

  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH) + 1;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned HALF_W = $bits(word_t);

  // The tester may present this many words after it has seen tp_stop_o high. Three more can
  // already be on their way at that point (the input register and the words sampled at the next
  // two edges), and the stop flop decides one cycle late.
  localparam int unsigned SKID_WORDS = 4;
  localparam int unsigned STOP_FREE = SKID_WORDS + 4;

  logic                   tp_valid_q;
  tp_word_t               tp_data_q;
  logic                   tam_en_tp;
  logic                   tp_stop_q;
  logic                   stop_d;
  logic                   write_valid;
  logic                   write_ready;
  logic     [LEVEL_W-1:0] write_free;
  logic                   write_up;
  logic                   overflow;
  logic                   tp_net_rst_n;
  logic     [COUNT_W-1:0] overflow_gray_q;
  logic     [COUNT_W-1:0] overflow_bin;

  logic                   read_valid;
  tp_word_t               read_data;
  logic                   read_pop;
  logic     [LEVEL_W-1:0] read_fill;
  logic                   read_up;
  logic                   read_up_sync;
  logic                   link_ok;
  logic                   link_q;
  logic                   cut_q;
  tp_word_t               stage_q;
  logic                   stage_valid_q;
  logic                   stage_free;
  logic                   stage_take;
  tp_word_t               word_q;
  logic                   word_valid_q;
  logic                   upper_q;
  logic                   send;
  logic                   need_word;
  logic     [COUNT_W-1:0] overflow_gray_net;
  logic     [COUNT_W-1:0] overflow_count_q;

  function automatic logic [COUNT_W-1:0] gray_to_bin(input logic [COUNT_W-1:0] gray);
    logic [COUNT_W-1:0] bin;
    bin[COUNT_W-1] = gray[COUNT_W-1];
    for (int i = COUNT_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  function automatic logic [COUNT_W-1:0] bin_to_gray(input logic [COUNT_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  // Register the pad inputs
  always_ff @(posedge tp_clk_i or negedge tp_rst_ni) begin
    if (!tp_rst_ni) begin
      tp_valid_q <= 1'b0;
    end else begin
      tp_valid_q <= tp_valid_i;
    end
  end

  always_ff @(posedge tp_clk_i) begin
    tp_data_q <= tp_data_i;
  end

  // Bring the TAM enable into the tester domain
  ctm_sync u_tam_en_sync (
      .clk_i (tp_clk_i),
      .rst_ni(tp_rst_ni),
      .d_i   (tam_en_i),
      .q_o   (tam_en_tp)
  );

  // Drop words while the TAM is off, count those refused by a full FIFO
  assign write_valid = tp_valid_q && tam_en_tp;
  assign overflow = write_valid && write_up && !write_ready;

  ctm_async_fifo #(
      .WIDTH($bits(tp_word_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .test_mode_i(test_mode_i),
      .wr_clk_i  (tp_clk_i),
      .wr_rst_ni (tp_rst_ni),
      .wr_valid_i(write_valid),
      .wr_data_i (tp_data_q),
      .wr_ready_o(write_ready),
      .wr_free_o (write_free),
      .wr_up_o   (write_up),
      .rd_clk_i  (net_clk_i),
      .rd_rst_ni (net_rst_ni),
      .rd_valid_o(read_valid),
      .rd_data_o (read_data),
      .rd_ready_i(read_pop),
      .rd_fill_o (read_fill),
      .rd_up_o   (read_up)
  );

  // Stop the tester before the free space falls below the skid
  assign stop_d = !tam_en_tp || !write_up || (write_free < LEVEL_W'(STOP_FREE));

  always_ff @(posedge tp_clk_i or negedge tp_rst_ni) begin
    if (!tp_rst_ni) begin
      tp_stop_q <= 1'b1;
    end else begin
      tp_stop_q <= stop_d;
    end
  end

  assign tp_stop_o = tp_stop_q;

  // Count overflow in Gray code so that the network side can sample it at any time. The count
  // belongs to the network reset, so that it survives a tester reset like every root counter.
  ctm_reset_sync u_tp_net_reset_sync (
      .clk_i      (tp_clk_i),
      .rst_ni     (net_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (tp_net_rst_n)
  );

  assign overflow_bin = gray_to_bin(overflow_gray_q);

  // A tester reset can drop the increment close to an edge. Only the one bit that the step would
  // flip is then at risk, so the count settles on its old or its next value.
  always_ff @(posedge tp_clk_i or negedge tp_net_rst_n) begin
    if (!tp_net_rst_n) begin
      overflow_gray_q <= '0;
    end else if (overflow && (overflow_bin != '1)) begin
      overflow_gray_q <= bin_to_gray(overflow_bin + COUNT_W'(1'b1));
    end
  end

  // Detect a cut of the link
  ctm_sync u_read_up_sync (
      .clk_i (net_clk_i),
      .rst_ni(net_rst_ni),
      .d_i   (read_up),
      .q_o   (read_up_sync)
  );

  assign link_ok = tam_en_i && read_up_sync;

  // Send the low half first, fetch the next word as the high half leaves
  assign out_valid_o = word_valid_q && link_ok;
  assign out_data_o = upper_q ? word_q[2*HALF_W-1:HALF_W] : word_q[HALF_W-1:0];
  assign send = out_valid_o && out_ready_i;
  assign need_word = !word_valid_q || (send && upper_q);

  // Stage each word for one cycle and pass it on only if the read side is still up at the next
  // edge. A tester reset changes the read valid and data at any time, so a word taken at that edge
  // can be stale or torn, and only one flop takes the up flag when the word moves on.
  assign stage_take = need_word && link_ok;
  assign stage_free = !stage_valid_q || stage_take;

  // Empty the FIFO while the link is down, so no stale word follows the cut
  assign read_pop = read_valid && (stage_free || !link_ok);

  always_ff @(posedge net_clk_i or negedge net_rst_ni) begin
    if (!net_rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (!link_ok) begin
      stage_valid_q <= 1'b0;
    end else if (stage_free) begin
      stage_valid_q <= read_valid;
    end
  end

  always_ff @(posedge net_clk_i) begin
    if (stage_free && link_ok) begin
      stage_q <= read_data;
    end
  end

  always_ff @(posedge net_clk_i or negedge net_rst_ni) begin
    if (!net_rst_ni) begin
      word_valid_q <= 1'b0;
      upper_q      <= 1'b0;
    end else if (!link_ok) begin
      word_valid_q <= 1'b0;
      upper_q      <= 1'b0;
    end else if (need_word) begin
      word_valid_q <= stage_valid_q && read_up;
      upper_q      <= 1'b0;
    end else if (send) begin
      upper_q <= 1'b1;
    end
  end

  always_ff @(posedge net_clk_i) begin
    if (stage_take) begin
      word_q <= stage_q;
    end
  end

  // Pulse the cut once the last delivered word is behind
  always_ff @(posedge net_clk_i or negedge net_rst_ni) begin
    if (!net_rst_ni) begin
      link_q <= 1'b0;
      cut_q  <= 1'b0;
    end else begin
      link_q <= link_ok;
      cut_q  <= link_q && !link_ok;
    end
  end

  assign out_cut_o = cut_q;

  // Bring the overflow count into the network domain
  ctm_sync #(
      .WIDTH(COUNT_W)
  ) u_overflow_sync (
      .clk_i (net_clk_i),
      .rst_ni(net_rst_ni),
      .d_i   (overflow_gray_q),
      .q_o   (overflow_gray_net)
  );

  always_ff @(posedge net_clk_i or negedge net_rst_ni) begin
    if (!net_rst_ni) begin
      overflow_count_q <= '0;
    end else begin
      overflow_count_q <= gray_to_bin(overflow_gray_net);
    end
  end

  assign overflow_count_o = overflow_count_q;

  // Checks
  `CTM_ASSERT(stop_leaves_skid_room, tp_clk_i, tp_rst_ni,
              !tp_stop_o && write_up |-> write_free >= LEVEL_W'(STOP_FREE - 1))
  `CTM_ASSERT(stop_while_fifo_down, tp_clk_i, tp_rst_ni, !write_up |=> tp_stop_o)
  `CTM_ASSERT(pop_only_valid, net_clk_i, net_rst_ni, read_pop |-> read_valid)
  `CTM_ASSERT(fill_matches_valid, net_clk_i, net_rst_ni,
              read_up |-> (read_valid == (read_fill != '0)))
  `CTM_ASSERT(out_held_until_taken, net_clk_i, net_rst_ni,
              out_valid_o && !out_ready_i |=> (out_valid_o && $stable(out_data_o)) || !link_ok)
  `CTM_ASSERT(no_word_with_cut, net_clk_i, net_rst_ni, out_cut_o |-> !out_valid_o)
  `CTM_ASSERT(no_new_word_while_down, net_clk_i, net_rst_ni,
              !read_up && !word_valid_q |=> !word_valid_q)
  `CTM_ASSERT(no_word_while_disabled, net_clk_i, net_rst_ni, !tam_en_i |-> !out_valid_o)

  // Keep the overflow count through a tester reset, one Gray step at a time
  `CTM_ASSERT(overflow_held_in_tester_reset, tp_clk_i, tp_net_rst_n, !tp_rst_ni |=> $stable
                                                                     (overflow_gray_q))
  `CTM_ASSERT(overflow_single_step, tp_clk_i, tp_net_rst_n, $countones(overflow_gray_q ^ $past
                                                                       (overflow_gray_q)) <= 1)
  `CTM_ASSERT(overflow_count_monotonic, net_clk_i, net_rst_ni, overflow_count_q >= $past
              (overflow_count_q))

endmodule
