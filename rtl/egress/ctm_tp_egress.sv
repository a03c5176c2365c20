// Tester port egress

`include "ctm_assert.svh"

module ctm_tp_egress
  import ctm_pkg::*;
(
    input  logic            net_clk_i,
    input  logic            net_rst_ni,
    input  logic            in_valid_i,
    input  word_t           in_data_i,
    input  logic            in_last_i,
    output logic            in_ready_o,
    input  logic            tp_clk_i,
    input  logic            tp_rst_ni,
    input  logic            test_mode_i,
    output logic            tp_out_valid_o,
    output tp_word_t        tp_out_data_o,
    output logic     [15:0] lost_count_o
);

  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH) + 1;
  localparam int unsigned COUNT_W = 16;

  // Every FIFO entry holds at most one last word, because responses start on an entry. The write
  // side sees at most the depth of entries past the read pointer that it has synchronized. A last
  // word is counted delivered two tester edges after it leaves the FIFO, when the tester takes it,
  // so two more entries sit in the holding and output registers. The pointer and count
  // synchronizers sample at the same network edges but can resolve one tester edge apart, which
  // adds one more. The counts of last words pushed and delivered therefore differ by at most the
  // depth plus three, and LAST_W holds that span.
  localparam int unsigned LAST_SPAN = FIFO_DEPTH + 3;
  localparam int unsigned LAST_W = $clog2(LAST_SPAN + 1);

  typedef struct packed {
    logic     last;
    tp_word_t data;
  } entry_t;

  entry_t                 write_entry;
  logic                   write_valid;
  logic                   write_ready;
  logic     [LEVEL_W-1:0] write_free;
  logic                   write_up;
  logic                   write_up_sync;
  logic                   write_up_seen_q;
  logic                   write_room_q;
  logic                   accept;
  word_t                  low_q;
  logic                   low_valid_q;
  logic                   open_q;
  logic                   discard_q;
  logic                   discard_start;
  logic                   fifo_back;
  logic     [ LAST_W-1:0] pushed_lasts_q;
  logic     [ LAST_W-1:0] pushed_lasts_d;
  logic     [ LAST_W-1:0] delivered_gray_net;
  logic     [ LAST_W-1:0] delivered_net;
  logic     [ LAST_W-1:0] flushed;
  logic     [  COUNT_W:0] lost_sum;
  logic     [COUNT_W-1:0] lost_q;

  logic                   read_valid;
  entry_t                 read_entry;
  logic     [LEVEL_W-1:0] read_fill;
  logic                   read_up;
  logic                   tp_net_rst_n;
  logic     [ LAST_W-1:0] delivered_gray_q;
  logic     [ LAST_W-1:0] delivered_bin;
  logic                   hold_valid_q;
  entry_t                 hold_entry_q;
  logic                   tp_out_valid_q;
  tp_word_t               tp_out_data_q;
  logic                   tp_out_last_q;
  logic                   taken_last;

  function automatic logic [LAST_W-1:0] gray_to_bin(input logic [LAST_W-1:0] gray);
    logic [LAST_W-1:0] bin;
    bin[LAST_W-1] = gray[LAST_W-1];
    for (int i = LAST_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  function automatic logic [LAST_W-1:0] bin_to_gray(input logic [LAST_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  // Follow the FIFO state through a synchronizer, its reset asserts asynchronously
  ctm_sync u_write_up_sync (
      .clk_i (net_clk_i),
      .rst_ni(net_rst_ni),
      .d_i   (write_up),
      .q_o   (write_up_sync)
  );

  assign fifo_back = write_up_sync && !write_up_seen_q;

  // Take words while discarding, else only when an entry can be written. The room comes from a
  // flop of its own, because a tester reset drops the FIFO's ready at any time, and the egress and
  // the pairing flops must see the same handshake.
  assign in_ready_o = discard_q || (write_room_q && write_up_sync);
  assign accept = in_valid_i && in_ready_o;

  // Pair words low first, pad a response that ends on the low half
  assign write_valid = accept && !discard_q && (low_valid_q || in_last_i);
  assign write_entry.last = in_last_i;
  assign write_entry.data = low_valid_q ? {in_data_i, low_q} : {word_t'('0), in_data_i};

  // Discard the rest of a response that the tester side lost in mid-push
  assign discard_start = !write_up_sync && open_q && !discard_q;

  always_ff @(posedge net_clk_i or negedge net_rst_ni) begin
    if (!net_rst_ni) begin
      low_valid_q <= 1'b0;
      open_q      <= 1'b0;
      discard_q   <= 1'b0;
    end else if (discard_start) begin
      low_valid_q <= 1'b0;
      open_q      <= 1'b0;
      discard_q   <= 1'b1;
    end else if (accept) begin
      if (discard_q) begin
        discard_q <= !in_last_i;
      end else begin
        low_valid_q <= !low_valid_q && !in_last_i;
        open_q      <= !in_last_i;
      end
    end
  end

  always_ff @(posedge net_clk_i) begin
    if (accept && !discard_q && !low_valid_q) begin
      low_q <= in_data_i;
    end
  end

  ctm_async_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .test_mode_i(test_mode_i),
      .wr_clk_i  (net_clk_i),
      .wr_rst_ni (net_rst_ni),
      .wr_valid_i(write_valid),
      .wr_data_i (write_entry),
      .wr_ready_o(write_ready),
      .wr_free_o (write_free),
      .wr_up_o   (write_up),
      .rd_clk_i  (tp_clk_i),
      .rd_rst_ni (tp_rst_ni),
      .rd_valid_o(read_valid),
      .rd_data_o (read_entry),
      .rd_ready_i(read_valid),
      .rd_fill_o (read_fill),
      .rd_up_o   (read_up)
  );

  // Hold each word for one tester cycle and present it only if the read side is still up at the
  // next edge. A network reset moves the read pointer and word at any time, so a word taken at that
  // edge can be torn, and the up flag stays low for two edges after the reset ends.
  always_ff @(posedge tp_clk_i or negedge tp_rst_ni) begin
    if (!tp_rst_ni) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= read_valid;
    end
  end

  always_ff @(posedge tp_clk_i) begin
    if (read_valid) begin
      hold_entry_q <= read_entry;
    end
  end

  // Present one word per tester clock
  always_ff @(posedge tp_clk_i or negedge tp_rst_ni) begin
    if (!tp_rst_ni) begin
      tp_out_valid_q <= 1'b0;
    end else begin
      tp_out_valid_q <= hold_valid_q && read_up;
    end
  end

  always_ff @(posedge tp_clk_i or negedge tp_rst_ni) begin
    if (!tp_rst_ni) begin
      tp_out_data_q <= '0;
      tp_out_last_q <= 1'b0;
    end else if (hold_valid_q) begin
      tp_out_data_q <= hold_entry_q.data;
      tp_out_last_q <= hold_entry_q.last;
    end
  end

  // Gate the word with the valid flop, the only flop that takes the up flag, so that the data
  // bits never resolve apart from the valid at a reset edge
  assign tp_out_valid_o = tp_out_valid_q;
  assign tp_out_data_o  = tp_out_valid_q ? tp_out_data_q : '0;

  // Count a response delivered at the edge at which the tester takes its last word. The count
  // belongs to the network reset, so that it survives a tester reset and tells which responses the
  // flush took.
  ctm_reset_sync u_tp_net_reset_sync (
      .clk_i      (tp_clk_i),
      .rst_ni     (net_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (tp_net_rst_n)
  );

  assign delivered_bin = gray_to_bin(delivered_gray_q);
  assign taken_last = tp_out_valid_q && tp_out_last_q;

  // A tester reset clears tp_out_valid_q without a clock, so a last word that it withdraws before
  // the taking edge is never counted and the flush charges its response as lost. A reset that
  // falls at that edge resolves the one changing Gray bit either way, as the tester's sample does.
  always_ff @(posedge tp_clk_i or negedge tp_net_rst_n) begin
    if (!tp_net_rst_n) begin
      delivered_gray_q <= '0;
    end else if (taken_last) begin
      delivered_gray_q <= bin_to_gray(delivered_bin + LAST_W'(1'b1));
    end
  end

  // Bring the delivered count back
  ctm_sync #(
      .WIDTH(LAST_W)
  ) u_delivered_sync (
      .clk_i (net_clk_i),
      .rst_ni(net_rst_ni),
      .d_i   (delivered_gray_q),
      .q_o   (delivered_gray_net)
  );

  assign delivered_net = gray_to_bin(delivered_gray_net);

  // Charge the undelivered last words when the FIFO comes back from a flush, then realign
  assign flushed = fifo_back ? pushed_lasts_q - delivered_net : '0;

  always_comb begin
    pushed_lasts_d = fifo_back ? delivered_net : pushed_lasts_q;
    if (write_valid && write_entry.last) begin
      pushed_lasts_d = pushed_lasts_d + LAST_W'(1'b1);
    end
  end

  // Register the room for the next cycle's entry. It leaves out the entry written at this edge and
  // sees a delivered entry one cycle late.
  always_ff @(posedge net_clk_i or negedge net_rst_ni) begin
    if (!net_rst_ni) begin
      write_room_q <= 1'b0;
    end else begin
      write_room_q <= write_up && (write_free > LEVEL_W'(write_valid));
    end
  end

  // Count lost responses, saturating
  assign lost_sum = (COUNT_W + 1)'(lost_q) + (COUNT_W + 1)'(flushed) +
      (COUNT_W + 1)'(discard_start);

  always_ff @(posedge net_clk_i or negedge net_rst_ni) begin
    if (!net_rst_ni) begin
      write_up_seen_q <= 1'b0;
      pushed_lasts_q  <= '0;
      lost_q          <= '0;
    end else begin
      write_up_seen_q <= write_up_sync;
      pushed_lasts_q  <= pushed_lasts_d;
      lost_q          <= lost_sum[COUNT_W] ? '1 : lost_sum[COUNT_W-1:0];
    end
  end

  assign lost_count_o = lost_q;

  // Checks
  `CTM_ASSERT(push_accepted, net_clk_i, net_rst_ni, write_valid && write_up |-> write_ready)
  `CTM_ASSERT(room_only_when_up, net_clk_i, net_rst_ni, write_room_q |-> $past(write_up))
  `CTM_ASSERT(push_only_when_up, net_clk_i, net_rst_ni, write_valid |-> write_up_sync)
  `CTM_ASSERT(no_pair_while_discarding, net_clk_i, net_rst_ni, discard_q |-> !low_valid_q)
  `CTM_ASSERT(lasts_within_span, net_clk_i, net_rst_ni,
              write_up_sync |-> (pushed_lasts_q - delivered_net) <= LAST_W'(LAST_SPAN))
  `CTM_ASSERT(free_in_range, net_clk_i, net_rst_ni, write_free <= LEVEL_W'(FIFO_DEPTH))
  `CTM_ASSERT(input_held, net_clk_i, net_rst_ni,
              in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i) && $stable(in_last_i))
  `CTM_ASSERT(fill_matches_valid, tp_clk_i, tp_rst_ni,
              read_up |-> (read_valid == (read_fill != '0)))
  `CTM_ASSERT(lost_count_monotonic, net_clk_i, net_rst_ni, lost_q >= $past(lost_q))

  // Present only a whole entry read while the read side was up, and still up one edge later
  `CTM_ASSERT(present_entry_read_up, tp_clk_i, tp_rst_ni, tp_out_valid_q |-> $past(read_valid, 2))
  `CTM_ASSERT(present_when_still_up, tp_clk_i, tp_rst_ni, tp_out_valid_q |-> $past(read_up))
  `CTM_ASSERT(hold_as_read, tp_clk_i, tp_rst_ni, hold_valid_q |-> hold_entry_q == $past(read_entry))
  `CTM_ASSERT(present_as_held, tp_clk_i, tp_rst_ni,
              tp_out_valid_q |-> {tp_out_last_q, tp_out_data_q} == $past(hold_entry_q))

  // Count exactly the last words that the tester takes, one Gray bit at a time
  `CTM_ASSERT(delivered_when_taken, tp_clk_i, tp_net_rst_n, $past(tp_net_rst_n && taken_last)
                                                            |-> !$stable(delivered_gray_q))
  `CTM_ASSERT(delivered_only_when_taken, tp_clk_i, tp_net_rst_n, $past(tp_net_rst_n && !taken_last)
                                                                 |-> $stable(delivered_gray_q))
  `CTM_ASSERT(delivered_one_bit, tp_clk_i, tp_net_rst_n,
              $past(tp_net_rst_n) |-> $onehot0(delivered_gray_q ^ $past(delivered_gray_q)))

endmodule
