// SIGN execution miter

`define SAME_START(name) assume (u_original.name == u_mutant.name);
`define SAME(name) assert (u_original.name == u_mutant.name);

module ctm_ep_sign_miter
  import ctm_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             take_i,
    input cmd_t             cmd_i,
    input cmd_t             expected_i,
    input logic             step_i,
    input logic [CHANS-1:0] sample_bits_i,
    input logic [CHANS-1:0] mask_i,
    input logic [      4:0] chains_i,
    input logic             void_set_i,
    input logic             rsp_ready_i
);

  typedef struct packed {
    logic        busy;
    logic        void_flag;
    logic        verdict_check;
    logic        verdict_fail;
    logic        verdict_void;
    logic [15:0] verdict_id;
    logic        rsp_valid;
    rsp_t        rsp;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;
  logic     started_q = 1'b0;

  ctm_ep_sign u_original (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .take_i         (take_i),
      .cmd_i          (cmd_i),
      .expected_i     (expected_i),
      .busy_o         (original.busy),
      .step_i         (step_i),
      .sample_bits_i  (sample_bits_i),
      .mask_i         (mask_i),
      .chains_i       (chains_i),
      .void_set_i     (void_set_i),
      .void_o         (original.void_flag),
      .verdict_check_o(original.verdict_check),
      .verdict_fail_o (original.verdict_fail),
      .verdict_void_o (original.verdict_void),
      .verdict_id_o   (original.verdict_id),
      .rsp_valid_o    (original.rsp_valid),
      .rsp_o          (original.rsp),
      .rsp_ready_i    (rsp_ready_i)
  );

  ctm_ep_sign_mutant u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .take_i         (take_i),
      .cmd_i          (cmd_i),
      .expected_i     (expected_i),
      .busy_o         (mutant.busy),
      .step_i         (step_i),
      .sample_bits_i  (sample_bits_i),
      .mask_i         (mask_i),
      .chains_i       (chains_i),
      .void_set_i     (void_set_i),
      .void_o         (mutant.void_flag),
      .verdict_check_o(mutant.verdict_check),
      .verdict_fail_o (mutant.verdict_fail),
      .verdict_void_o (mutant.verdict_void),
      .verdict_id_o   (mutant.verdict_id),
      .rsp_valid_o    (mutant.rsp_valid),
      .rsp_o          (mutant.rsp),
      .rsp_ready_i    (rsp_ready_i)
  );

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Start both copies in reset, with the same power-up contents in every flop that no reset clears
  always @* begin
    if (!started_q) begin
      assume (!rst_ni);
      `SAME_START(sign_check_q)
      `SAME_START(sign_expected_q)
      `SAME_START(sign_id_q)
      `SAME_START(sign_misr_q)
      `SAME_START(sign_void_q)
      `SAME_START(verdict_code_q)
      `SAME_START(verdict_id_q)
      `SAME_START(verdict_misr_q)
    end
  end

  // Compare every output, and the completion word while it is valid
  always @* begin
    if (started_q) begin
      assert (original.busy == mutant.busy);
      assert (original.void_flag == mutant.void_flag);
      assert (original.verdict_check == mutant.verdict_check);
      assert (original.verdict_fail == mutant.verdict_fail);
      assert (original.verdict_void == mutant.verdict_void);
      assert (original.verdict_id == mutant.verdict_id);
      assert (original.rsp_valid == mutant.rsp_valid);
      if (original.rsp_valid) begin
        assert (original.rsp == mutant.rsp);
      end
    end
  end

  // The copies differ only in the data flag of the completion, and only while no completion is
  // being written, because the completion clears the flag as it starts. Asserted as the induction
  // invariant.
  always @* begin
    if (started_q) begin
      `SAME(sign_answer_q)
      `SAME(sign_check_q)
      `SAME(sign_expected_q)
      `SAME(sign_id_q)
      `SAME(sign_misr_q)
      `SAME(sign_rsp_active_q)
      `SAME(sign_valid_q)
      `SAME(sign_void_q)
      `SAME(u_misr.misr_q)
      `SAME(u_misr.void_q)
      `SAME(verdict_check_q)
      `SAME(verdict_code_q)
      `SAME(verdict_fail_q)
      `SAME(verdict_id_q)
      `SAME(verdict_misr_q)
      `SAME(verdict_valid_q)
      `SAME(verdict_void_q)
      if (u_original.sign_rsp_active_q) begin
        `SAME(sign_rsp_data_q)
      end
    end
  end

endmodule
