// Fabric hop

`include "ctm_assert.svh"

module ctm_fab_hop
  import ctm_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter bit LAST = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_mode_i,

    // Forward lane from the root side
    input  logic fwd_valid_i,
    input  fwd_t fwd_i,
    output logic fwd_credit_o,

    // Forward lane to the next hop
    output logic next_valid_o,
    output fwd_t next_fwd_o,
    input  logic next_credit_i,

    // Own endpoint
    output logic ep_valid_o,
    output fwd_t ep_fwd_o,
    input  logic ep_ready_i,
    input  logic ep_rsp_valid_i,
    input  rsp_t ep_rsp_i,
    output logic ep_rsp_ready_o,
    input  ack_t ep_ack_i,

    // Return path from the next hop
    input  logic far_rsp_valid_i,
    input  rsp_t far_rsp_i,
    output logic far_rsp_credit_o,

    // Return path toward the root
    output logic near_rsp_valid_o,
    output rsp_t near_rsp_o,
    input  logic near_rsp_credit_i,

    // Acknowledgment chain
    input  ack_t far_ack_i,
    output ack_t ack_o
);

  localparam int unsigned RSP_SOURCES = 2;
  localparam int unsigned SOURCE_EP = 0;
  localparam int unsigned SOURCE_FAR = 1;

  // Forward lane
  logic                   head_valid;
  fwd_t                   head;
  logic                   taken_q;
  logic                   next_open;
  logic                   send_credit_available;
  logic                   leave;
  logic                   send;
  logic                   next_valid_q;
  fwd_t                   next_fwd_q;
  logic                   fwd_credit_q;

  // Return path
  logic                   far_head_valid;
  rsp_t                   far_head;
  logic [RSP_SOURCES-1:0] source_valid;
  rsp_t [RSP_SOURCES-1:0] source_rsp;
  logic [RSP_SOURCES-1:0] source_ready;
  logic                   merged_valid;
  rsp_t                   merged_rsp;
  logic                   near_open;
  logic                   near_valid_q;
  rsp_t                   near_rsp_q;
  logic                   far_credit_q;

  ack_t                   ack_q;

  // Hold arriving words
  ctm_fab_buffer #(
      .WIDTH(FWD_W),
      .DEPTH(DEPTH)
  ) u_fwd_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_mode_i (test_mode_i),
      .push_i      (fwd_valid_i),
      .push_data_i (fwd_i),
      .head_valid_o(head_valid),
      .head_o      (head),
      .pop_i       (leave)
  );

  // Offer the head word to the endpoint once
  assign ep_valid_o = head_valid && !taken_q;
  assign ep_fwd_o = head;

  // Release the head once taken and the next hop has room
  assign next_open = LAST || send_credit_available;
  assign leave = head_valid && (taken_q || ep_ready_i) && next_open;
  assign send = leave && !LAST;

  ctm_fab_credit #(
      .DEPTH(DEPTH)
  ) u_next_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .return_i   (next_credit_i),
      .spend_i    (send),
      .available_o(send_credit_available)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q      <= 1'b0;
      next_valid_q <= 1'b0;
      fwd_credit_q <= 1'b0;
    end else begin
      taken_q      <= !leave && (taken_q || (ep_valid_o && ep_ready_i));
      next_valid_q <= send;
      fwd_credit_q <= leave;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      next_fwd_q <= head;
    end
  end

  assign next_valid_o = next_valid_q;
  assign next_fwd_o   = next_fwd_q;
  assign fwd_credit_o = fwd_credit_q;

  // Hold packets from farther hops
  ctm_fab_buffer #(
      .WIDTH(RSP_W),
      .DEPTH(DEPTH)
  ) u_rsp_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_mode_i (test_mode_i),
      .push_i      (far_rsp_valid_i),
      .push_data_i (far_rsp_i),
      .head_valid_o(far_head_valid),
      .head_o      (far_head),
      .pop_i       (source_ready[SOURCE_FAR] && far_head_valid)
  );

  // Merge own and farther packets
  assign source_valid[SOURCE_EP] = ep_rsp_valid_i;
  assign source_rsp[SOURCE_EP] = ep_rsp_i;
  assign source_valid[SOURCE_FAR] = far_head_valid;
  assign source_rsp[SOURCE_FAR] = far_head;

  ctm_fab_merge #(
      .INPUTS(RSP_SOURCES)
  ) u_merge (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(source_valid),
      .rsp_i  (source_rsp),
      .ready_o(source_ready),
      .valid_o(merged_valid),
      .rsp_o  (merged_rsp),
      .ready_i(near_open)
  );

  assign ep_rsp_ready_o = source_ready[SOURCE_EP];

  // Send toward the root against its credits
  ctm_fab_credit #(
      .DEPTH(DEPTH)
  ) u_near_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .return_i   (near_rsp_credit_i),
      .spend_i    (merged_valid && near_open),
      .available_o(near_open)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_valid_q <= 1'b0;
      far_credit_q <= 1'b0;
    end else begin
      near_valid_q <= merged_valid && near_open;
      far_credit_q <= source_ready[SOURCE_FAR] && far_head_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (merged_valid && near_open) begin
      near_rsp_q <= merged_rsp;
    end
  end

  assign near_rsp_valid_o = near_valid_q;
  assign near_rsp_o = near_rsp_q;
  assign far_rsp_credit_o = far_credit_q;

  // Register the acknowledgment merge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= '0;
    end else begin
      ack_q <= ack_merge(ep_ack_i, far_ack_i);
    end
  end

  assign ack_o = ack_q;

  // Checks
  `CTM_ASSERT(ep_word_stable, clk_i, rst_ni, ep_valid_o && !ep_ready_i |=> $stable(ep_fwd_o)
                                             && ep_valid_o)
  `CTM_ASSERT(ep_word_offered_once, clk_i, rst_ni,
              ep_valid_o && ep_ready_i && !leave |=> !ep_valid_o)
  `CTM_ASSERT(leave_after_taken, clk_i, rst_ni, leave |-> taken_q || (ep_valid_o && ep_ready_i))
  `CTM_ASSERT(ep_rsp_stable, clk_i, rst_ni,
              ep_rsp_valid_i && !ep_rsp_ready_o |=> ep_rsp_valid_i && $stable(ep_rsp_i))
  `CTM_ASSERT(ep_rsp_unbroken, clk_i, rst_ni,
              ep_rsp_valid_i && ep_rsp_ready_o && !ep_rsp_i.last |=> ep_rsp_valid_i)

  if (LAST) begin : g_end_checks
    `CTM_ASSERT(end_sends_nothing, clk_i, rst_ni, !next_valid_q)
    `CTM_ASSERT(end_receives_nothing, clk_i, rst_ni, !far_rsp_valid_i)
  end

endmodule
