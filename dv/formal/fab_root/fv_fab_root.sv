// Fabric root fork properties

`include "fv_check.svh"

module fv_fab_root
  import ctm_pkg::*;
#(
    parameter  int unsigned BRANCHES = 3,
    parameter  int unsigned HOPS     = 2,
    parameter  int unsigned DEPTH    = 2,
    localparam int unsigned HELD_W   = $clog2(DEPTH + 1) + 1,
    localparam int unsigned COUNT_W  = 4
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          in_valid_i,
    input fwd_t                          in_i,
    input logic [BRANCHES-1:0][HOPS-1:0] in_branch_mask_i,
    input logic [BRANCHES-1:0]           branch_credit_i,
    input logic                          mark_i
);

  logic                in_ready;
  logic [BRANCHES-1:0] branch_valid;
  fwd_t [BRANCHES-1:0] branch_fwd;
  logic [BRANCHES-1:0] rsp_credit;
  logic                out_valid;
  rsp_t                out;

  logic                first_q = 1'b1;
  `FV_FAILURE_COUNT
  logic                accept;
  logic [ COUNT_W-1:0] sent_q;
  logic                marked_q;
  logic [ COUNT_W-1:0] mark_index_q;
  fwd_t [BRANCHES-1:0] mark_word_q;
  logic [BRANCHES-1:0] stalled;

  // Compare the tags and the bits around the mask field in the proof, so that Yosys drops the other
  // storage bits. The other data bits share the path of bit HOPS, and simulation compares whole words.
  function automatic logic same_word(input fwd_t a, input fwd_t b);
`ifdef SYNTHESIS
    return {a.sop, a.eop, a.mask, a.data[HOPS:0]} == {b.sop, b.eop, b.mask, b.data[HOPS:0]};
`else
    return a == b;
`endif
  endfunction

  ctm_fab_root #(
      .NUM_BRANCHES(BRANCHES),
      .HOPS        (HOPS),
      .DEPTH       (DEPTH)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .test_mode_i        (1'b0),
      .in_valid_i         (in_valid_i),
      .in_i               (in_i),
      .in_ready_o         (in_ready),
      .in_branch_mask_i   (in_branch_mask_i),
      .branch_valid_o     (branch_valid),
      .branch_fwd_o       (branch_fwd),
      .branch_credit_i    (branch_credit_i),
      .branch_rsp_valid_i ('0),
      .branch_rsp_i       ('0),
      .branch_rsp_credit_o(rsp_credit),
      .out_valid_o        (out_valid),
      .out_o              (out),
      .out_ready_i        (1'b1)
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

  // Mark one accepted word, chosen by the solver, with the word each branch must get
  assign accept = in_valid_i && in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q       <= '0;
      marked_q     <= 1'b0;
      mark_index_q <= '0;
      mark_word_q  <= '0;
    end else if (accept) begin
      sent_q <= sent_q + COUNT_W'(1);
      if (mark_i && !marked_q) begin
        marked_q     <= 1'b1;
        mark_index_q <= sent_q;
        for (int b = 0; b < BRANCHES; b++) begin
          mark_word_q[b] <= in_i;
          if (in_i.mask) begin
            mark_word_q[b].data <= word_t'(in_branch_mask_i[b]);
          end
        end
      end
    end
  end

  for (genvar b = 0; b < BRANCHES; b++) begin : g_branch
    logic [HELD_W-1:0] held_q;
    logic [COUNT_W-1:0] seen_q;
    logic seen_mark_q;
    logic [COUNT_W-1:0] lag;
    logic mark_next;

    // Return a credit only for a word that the branch holds, and mark the branch full
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= '0;
      end else begin
        held_q <= held_q + HELD_W'(branch_valid[b]) - HELD_W'(branch_credit_i[b]);
      end
    end

    credit_for_word :
    assume property (@(posedge clk_i) disable iff (!rst_ni) !branch_credit_i[b] || held_q != '0);

    assign stalled[b] = held_q + HELD_W'(branch_valid[b]) == HELD_W'(DEPTH);

    // Follow the marked word onto the branch
    assign lag = sent_q - seen_q;
    assign mark_next = marked_q && !seen_mark_q && seen_q == mark_index_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_q      <= '0;
        seen_mark_q <= 1'b0;
      end else if (branch_valid[b]) begin
        seen_q <= seen_q + COUNT_W'(1);
        if (mark_next) begin
          seen_mark_q <= 1'b1;
        end
      end
    end

    // Check that every branch gets every word in order, once, with its own mask
    word_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(branch_valid[b] && mark_next) || same_word(
        branch_fwd[b], mark_word_q[b]
    ))
      `FV_FAIL
    nothing_unsent :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !branch_valid[b] || lag != '0) `FV_FAIL
    sent_next_cycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lag <= COUNT_W'(1) && (lag == '0 || branch_valid[b]))
      `FV_FAIL

    // Check that the branch buffer never overflows
    within_depth :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= HELD_W'(DEPTH)) `FV_FAIL

    mark_under_stall :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      branch_valid[b] && mark_next && branch_fwd[b].mask && stalled != '0 && !stalled[b]);
  end

  // Cover a fork held back by one branch alone
  one_branch_holds :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready && stalled[0] && stalled[BRANCHES-1:1] == '0);

endmodule
