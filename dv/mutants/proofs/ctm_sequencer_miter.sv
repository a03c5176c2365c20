// Packet sequencer miter

`define SAME_START(name) assume (u_original.name == u_mutant.name);
`define SAME(name) assert (u_original.name == u_mutant.name);

module ctm_sequencer_miter
  import ctm_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        frm_valid_i,
    input frm_t        frm_i,
    input logic        fwd_ready_i,
    input logic        cfg_done_i,
    input ack_t        cfg_result_i,
    input logic        rsp_ready_i,
    input logic [15:0] link_errors_i,
    input logic [15:0] header_errors_i,
    input logic [15:0] lost_responses_i,
    input logic [15:0] overflow_i,
    input logic        synced_i,
    input word_t       words_i
);

  localparam int unsigned BUF_WORDS = CTL_PKT_MAX;
  localparam int unsigned RSP_WORDS = 7;

  // Encodings of ST_ISSUE, STEP_MASK, CTL_LAUNCH and CTL_SIGN in the sequencer's own enums
  localparam logic [3:0] STATE_ISSUE = 4'd5;
  localparam logic [1:0] STEP_MASK = 2'd1;
  localparam logic [2:0] KIND_LAUNCH = 3'd1;
  localparam logic [2:0] KIND_SIGN = 3'd5;

  typedef struct packed {
    logic                                 frm_ready;
    logic                                 fwd_valid;
    fwd_t                                 fwd;
    logic [NUM_BRANCHES-1:0][HOPS-1:0]    fwd_branch_mask;
    logic                                 cfg_issue;
    logic [7:0]                           cfg_tag;
    logic                                 rsp_valid;
    rsp_t                                 rsp;
    word_t                                status;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;
  logic     started_q = 1'b0;

  ctm_sequencer u_original (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .frm_valid_i      (frm_valid_i),
      .frm_i            (frm_i),
      .frm_ready_o      (original.frm_ready),
      .fwd_valid_o      (original.fwd_valid),
      .fwd_o            (original.fwd),
      .fwd_ready_i      (fwd_ready_i),
      .fwd_branch_mask_o(original.fwd_branch_mask),
      .cfg_issue_o      (original.cfg_issue),
      .cfg_tag_o        (original.cfg_tag),
      .cfg_done_i       (cfg_done_i),
      .cfg_result_i     (cfg_result_i),
      .rsp_valid_o      (original.rsp_valid),
      .rsp_o            (original.rsp),
      .rsp_ready_i      (rsp_ready_i),
      .link_errors_i    (link_errors_i),
      .header_errors_i  (header_errors_i),
      .lost_responses_i (lost_responses_i),
      .overflow_i       (overflow_i),
      .synced_i         (synced_i),
      .words_i          (words_i),
      .status_o         (original.status)
  );

  ctm_sequencer_mutant u_mutant (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .frm_valid_i      (frm_valid_i),
      .frm_i            (frm_i),
      .frm_ready_o      (mutant.frm_ready),
      .fwd_valid_o      (mutant.fwd_valid),
      .fwd_o            (mutant.fwd),
      .fwd_ready_i      (fwd_ready_i),
      .fwd_branch_mask_o(mutant.fwd_branch_mask),
      .cfg_issue_o      (mutant.cfg_issue),
      .cfg_tag_o        (mutant.cfg_tag),
      .cfg_done_i       (cfg_done_i),
      .cfg_result_i     (cfg_result_i),
      .rsp_valid_o      (mutant.rsp_valid),
      .rsp_o            (mutant.rsp),
      .rsp_ready_i      (rsp_ready_i),
      .link_errors_i    (link_errors_i),
      .header_errors_i  (header_errors_i),
      .lost_responses_i (lost_responses_i),
      .overflow_i       (overflow_i),
      .synced_i         (synced_i),
      .words_i          (words_i),
      .status_o         (mutant.status)
  );

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Start both copies in reset, with the same power-up contents in the packet buffer
  always @* begin
    if (!started_q) begin
      assume (!rst_ni);
      for (int i = 0; i < BUF_WORDS; i++) begin
        `SAME_START(buffer_q[i])
      end
    end
  end

  // Compare every output
  always @* begin
    if (started_q) begin
      assert (original == mutant);
    end
  end

  // Every flop is the same in both copies, and a LAUNCH or SIGN never reaches the mask step, so
  // the endpoint selection of those kinds is never loaded into the branch mask. Asserted as the
  // induction invariant.
  always @* begin
    if (started_q) begin
      `SAME(up_q)
      `SAME(state_q)
      `SAME(step_q)
      `SAME(hdr_q)
      `SAME(kind_q)
      `SAME(count_q)
      `SAME(format_error_q)
      `SAME(err_code_q)
      `SAME(err_word_q)
      `SAME(body_left_q)
      `SAME(cfg_tag_q)
      `SAME(cfg_busy_q)
      `SAME(cfg_addr_q)
      `SAME(error_count_q)
      `SAME(cfg_done_seen_q)
      `SAME(last_missed_q)
      `SAME(last_first_q)
      `SAME(last_complete_q)
      `SAME(cfg_issue_q)
      `SAME(status_q)
      `SAME(out_valid_q)
      `SAME(out_q)
      `SAME(skid_valid_q)
      `SAME(skid_q)
      `SAME(branch_mask_q)
      `SAME(rsp_valid_q)
      `SAME(rsp_last_q)
      for (int i = 0; i < BUF_WORDS; i++) begin
        `SAME(buffer_q[i])
      end
      for (int i = 0; i < RSP_WORDS; i++) begin
        `SAME(rsp_word_q[i])
      end
      if (u_original.state_q == STATE_ISSUE && u_original.step_q == STEP_MASK) begin
        assert (u_original.kind_q != KIND_LAUNCH && u_original.kind_q != KIND_SIGN);
      end
    end
  end

endmodule
