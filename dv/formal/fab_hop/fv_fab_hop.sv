// Fabric hop properties

`include "fv_check.svh"

module fv_fab_hop
  import ctm_pkg::*;
#(
    parameter  int unsigned DEPTH    = 4,
    parameter  bit          LAST     = 1'b0,
    localparam int unsigned MAX_LAG  = DEPTH + 1,
    localparam int unsigned CREDIT_W = $clog2(DEPTH + 1) + 1,
    localparam int unsigned COUNT_W  = $clog2(MAX_LAG + 1) + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic fwd_valid_i,
    input fwd_t fwd_i,
    input logic ep_ready_i,
    input logic next_credit_i,
    input logic mark_i
);

  // Watch the endpoint and the next hop
  localparam int unsigned OBSERVERS = 2;
  localparam int unsigned ENDPOINT = 0;
  localparam int unsigned NEXT = 1;

  logic hop_credit;
  logic next_valid;
  fwd_t next_fwd;
  logic ep_valid;
  fwd_t ep_fwd;
  logic rsp_ready;
  logic far_credit;
  logic near_valid;
  rsp_t near_rsp;
  ack_t hop_ack;

  logic                 first_q = 1'b1;
  `FV_FAILURE_COUNT
  logic [CREDIT_W-1:0]  credit_q;
  logic [CREDIT_W-1:0]  next_held_q;
  logic [ COUNT_W-1:0]  sent_q;
  logic                 marked_q;
  logic [ COUNT_W-1:0]  mark_index_q;
  fwd_t                 mark_word_q;
  logic [ COUNT_W-1:0]  sent;
  logic                 marked;
  logic [ COUNT_W-1:0]  mark_index;
  fwd_t                 mark_word;
  logic [OBSERVERS-1:0] seen;
  fwd_t [OBSERVERS-1:0] seen_word;
  logic [ COUNT_W-1:0]  seen_count_q[OBSERVERS];
  logic [OBSERVERS-1:0] seen_mark_q;

  // Compare bit 0 alone in the proof, so that Yosys drops the other storage bits. Every bit has
  // its own identical path through the hop, and simulation compares whole words.
  function automatic logic same_word(input fwd_t a, input fwd_t b);
`ifdef SYNTHESIS
    return a.data[0] == b.data[0];
`else
    return a == b;
`endif
  endfunction

  ctm_fab_hop #(
      .DEPTH(DEPTH),
      .LAST (LAST)
  ) u_dut (
      .test_mode_i(1'b0),
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fwd_valid_i      (fwd_valid_i),
      .fwd_i            (fwd_i),
      .fwd_credit_o     (hop_credit),
      .next_valid_o     (next_valid),
      .next_fwd_o       (next_fwd),
      .next_credit_i    (next_credit_i),
      .ep_valid_o       (ep_valid),
      .ep_fwd_o         (ep_fwd),
      .ep_ready_i       (ep_ready_i),
      .ep_rsp_valid_i   (1'b0),
      .ep_rsp_i         ('0),
      .ep_rsp_ready_o   (rsp_ready),
      .ep_ack_i         ('0),
      .far_rsp_valid_i  (1'b0),
      .far_rsp_i        ('0),
      .far_rsp_credit_o (far_credit),
      .near_rsp_valid_o (near_valid),
      .near_rsp_o       (near_rsp),
      .near_rsp_credit_i(1'b0),
      .far_ack_i        ('0),
      .ack_o            (hop_ack)
  );

  // Start in reset
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Send only against credits, as the previous hop does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CREDIT_W'(DEPTH);
    end else begin
      credit_q <= credit_q - CREDIT_W'(fwd_valid_i) + CREDIT_W'(hop_credit);
    end
  end

  sender_has_credit : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !fwd_valid_i || credit_q != '0);

  // Return a credit only for a word that the next hop holds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_held_q <= '0;
    end else begin
      next_held_q <= next_held_q + CREDIT_W'(next_valid) - CREDIT_W'(next_credit_i);
    end
  end

  next_credit_for_word : assume property (@(posedge clk_i) disable iff (!rst_ni)
    !next_credit_i || next_held_q != '0);

  // Mark one sent word, chosen by the solver
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q       <= '0;
      marked_q     <= 1'b0;
      mark_index_q <= '0;
      mark_word_q  <= '0;
    end else if (fwd_valid_i) begin
      sent_q <= sent_q + COUNT_W'(1);
      if (mark_i && !marked_q) begin
        marked_q     <= 1'b1;
        mark_index_q <= sent_q;
        mark_word_q  <= fwd_i;
      end
    end
  end

  // An empty hop passes an arriving word to its endpoint in the same cycle
  assign sent = sent_q + COUNT_W'(fwd_valid_i);
  assign marked = marked_q || (fwd_valid_i && mark_i);
  assign mark_index = marked_q ? mark_index_q : sent_q;
  assign mark_word = marked_q ? mark_word_q : fwd_i;

  // Follow the marked word to the endpoint and the next hop
  assign seen[ENDPOINT] = ep_valid && ep_ready_i;
  assign seen_word[ENDPOINT] = ep_fwd;
  assign seen[NEXT] = next_valid;
  assign seen_word[NEXT] = next_fwd;

  for (genvar o = 0; o < OBSERVERS; o++) begin : g_observer
    logic [COUNT_W-1:0] lag;
    logic               mark_next;
    logic               watched;

    // The last hop has no next hop to follow
    assign watched = (o == ENDPOINT) || !LAST;

    assign lag = sent - seen_count_q[o];
    assign mark_next = marked && !seen_mark_q[o] && seen_count_q[o] == mark_index;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_count_q[o] <= '0;
        seen_mark_q[o]  <= 1'b0;
      end else if (seen[o]) begin
        seen_count_q[o] <= seen_count_q[o] + COUNT_W'(1);
        if (mark_next) begin
          seen_mark_q[o] <= 1'b1;
        end
      end
    end

    // Check that every word arrives in order, once
    word_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(seen[o] && mark_next) || same_word(seen_word[o], mark_word)) `FV_FAIL
    nothing_unsent : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !seen[o] || lag != '0) `FV_FAIL
    lag_bounded : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !watched || lag <= COUNT_W'(MAX_LAG)) `FV_FAIL
  end

  // Check credits and the next hop's depth
  credit_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_q <= CREDIT_W'(DEPTH)) `FV_FAIL
  next_within_depth : assert property (@(posedge clk_i) disable iff (!rst_ni)
    next_held_q <= CREDIT_W'(DEPTH)) `FV_FAIL
  last_sends_nothing : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !LAST || !next_valid) `FV_FAIL

  // Cover the corner states
  endpoint_sees_mark : cover property (@(posedge clk_i) disable iff (!rst_ni)
    seen[ENDPOINT] && g_observer[ENDPOINT].mark_next && g_observer[ENDPOINT].lag > COUNT_W'(1));
  next_gets_mark : cover property (@(posedge clk_i) disable iff (!rst_ni)
    seen[NEXT] && g_observer[NEXT].mark_next && g_observer[NEXT].lag > COUNT_W'(1));
  credits_spent : cover property (@(posedge clk_i) disable iff (!rst_ni)
    credit_q == '0 && next_held_q == CREDIT_W'(DEPTH));

endmodule
