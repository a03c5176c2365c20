// SIGN execution

`include "ctm_assert.svh"

module ctm_ep_sign
  import ctm_pkg::cmd_t;
  import ctm_pkg::rsp_t;
#(
    parameter int unsigned CHANS = ctm_pkg::CHANS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // SIGN and its expected signature from the dispatcher
    input  logic take_i,
    input  cmd_t cmd_i,
    input  cmd_t expected_i,
    output logic busy_o,

    // Sample stream
    input  logic             step_i,
    input  logic [CHANS-1:0] sample_bits_i,
    input  logic [CHANS-1:0] mask_i,
    input  logic [      4:0] chains_i,
    input  logic             void_set_i,
    output logic             void_o,

    // Verdict to the committed results
    output logic        verdict_check_o,
    output logic        verdict_fail_o,
    output logic        verdict_void_o,
    output logic [15:0] verdict_id_o,

    // Response queue
    output logic rsp_valid_o,
    output rsp_t rsp_o,
    input  logic rsp_ready_i
);

  import ctm_pkg::*;

  cmd_sign_t            sign_arg;
  cmd_sexpect_t         sexpect_arg;
  word_t                misr;
  logic                 misr_void;

  logic                 sign_valid_q;
  logic                 sign_answer_q;
  logic                 sign_check_q;
  logic          [15:0] sign_id_q;
  word_t                sign_expected_q;
  word_t                sign_misr_q;
  logic                 sign_void_q;
  logic                 verdict_valid_q;
  logic                 verdict_check_q;
  logic                 verdict_fail_q;
  logic                 verdict_void_q;
  logic          [15:0] verdict_id_q;
  sign_code_e           verdict_code_q;
  word_t                verdict_misr_q;
  logic                 sign_rsp_active_q;
  logic                 sign_rsp_data_q;
  core_rsp_hdr_t        sign_header;
  rsp_t                 sign_rsp;
  logic                 sign_rsp_sent;
  logic                 unused_fields;

  assign sign_arg    = cmd_sign_t'(cmd_i.arg);
  assign sexpect_arg = cmd_sexpect_t'(expected_i.arg);

  ctm_ep_misr #(
      .CHANS(CHANS)
  ) u_misr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .step_i       (step_i),
      .sample_bits_i(sample_bits_i),
      .mask_i       (mask_i),
      .chains_i     (chains_i),
      .void_set_i   (void_set_i),
      .take_i       (take_i),
      .misr_o       (misr),
      .void_o       (misr_void)
  );

  // Take the signature and the expected value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sign_valid_q  <= 1'b0;
      sign_answer_q <= 1'b0;
    end else begin
      sign_valid_q  <= take_i;
      sign_answer_q <= take_i && (sign_arg.check || sign_arg.report);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      sign_check_q    <= sign_arg.check;
      sign_id_q       <= sign_arg.sig_id;
      sign_expected_q <= sexpect_arg.expected;
      sign_misr_q     <= misr;
      sign_void_q     <= misr_void;
    end
  end

  // Decide the verdict
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_valid_q <= 1'b0;
      verdict_check_q <= 1'b0;
      verdict_fail_q  <= 1'b0;
      verdict_void_q  <= 1'b0;
    end else begin
      verdict_valid_q <= sign_valid_q;
      verdict_check_q <= sign_valid_q && sign_check_q;
      verdict_fail_q  <= sign_check_q && !sign_void_q && (sign_misr_q != sign_expected_q);
      verdict_void_q  <= sign_check_q && sign_void_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sign_valid_q) begin
      verdict_id_q   <= sign_id_q;
      verdict_misr_q <= sign_misr_q;
      if (sign_void_q) begin
        verdict_code_q <= SIGN_VOID;
      end else if (!sign_check_q) begin
        verdict_code_q <= SIGN_UNCHECKED;
      end else if (sign_misr_q == sign_expected_q) begin
        verdict_code_q <= SIGN_PASS;
      end else begin
        verdict_code_q <= SIGN_FAIL;
      end
    end
  end

  // Write the completion, header then signature. A flush drops it, because the network side
  // forgets its SIGNs in the same reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sign_rsp_active_q <= 1'b0;
      sign_rsp_data_q   <= 1'b0;
    end else if (flush_i) begin
      sign_rsp_active_q <= 1'b0;
      sign_rsp_data_q   <= 1'b0;
    end else if (sign_valid_q) begin
      sign_rsp_active_q <= sign_answer_q;
      sign_rsp_data_q   <= 1'b0;
    end else if (sign_rsp_active_q && rsp_ready_i) begin
      sign_rsp_data_q <= !sign_rsp_data_q;
      if (sign_rsp_data_q) begin
        sign_rsp_active_q <= 1'b0;
      end
    end
  end

  assign sign_rsp_sent = sign_rsp_active_q && rsp_ready_i && sign_rsp_data_q && !flush_i;

  always_comb begin
    sign_header = '0;
    sign_header.ptype = PKT_SIGN_RSP;
    sign_header.code = verdict_code_q;
    sign_header.tag = verdict_id_q[7:0];
    sign_rsp = rsp_t'{
        last: sign_rsp_data_q,
        data: sign_rsp_data_q ? verdict_misr_q : word_t'(sign_header)
    };
  end

  // Outputs
  assign busy_o = sign_valid_q || verdict_valid_q || sign_rsp_active_q;
  assign void_o = misr_void;
  assign verdict_check_o = verdict_valid_q && verdict_check_q;
  assign verdict_fail_o = verdict_fail_q;
  assign verdict_void_o = verdict_void_q;
  assign verdict_id_o = verdict_id_q;
  assign rsp_valid_o = sign_rsp_active_q;
  assign rsp_o = sign_rsp;

  assign unused_fields   = ^{cmd_i.cmd, cmd_i.commit, expected_i.cmd, expected_i.commit,
                             sign_arg.reserved, sexpect_arg.reserved};

  // Checks
  `CTM_ASSERT(take_when_idle, clk_i, rst_ni, take_i |-> !busy_o)
  `CTM_ASSERT(misr_moves_on_sample_or_sign, clk_i, rst_ni, $changed(misr) |-> $past(step_i)
                                                           || $past(take_i))
  `CTM_ASSERT(no_step_during_sign, clk_i, rst_ni, busy_o |-> !step_i)
  `CTM_ASSERT(owned_sign_answers, clk_i, rst_ni,
              sign_valid_q && sign_answer_q && !flush_i |=> sign_rsp_active_q)
  `CTM_ASSERT(sign_answer_held, clk_i, rst_ni,
              sign_rsp_active_q && !sign_rsp_sent && !flush_i |=> sign_rsp_active_q)
  `CTM_ASSERT(sign_answer_once, clk_i, rst_ni, sign_rsp_sent |=> !sign_rsp_active_q)
  `CTM_ASSERT(sign_answer_after_take, clk_i, rst_ni, $rose(sign_rsp_active_q) |-> $past
                                                     (sign_valid_q && sign_answer_q))
  `CTM_ASSERT(verdict_after_take, clk_i, rst_ni, verdict_check_o |-> $past(sign_valid_q, 1))

endmodule
