// Test access fabric

`include "ctm_assert.svh"

module ctm_fabric
  import ctm_pkg::fwd_t, ctm_pkg::rsp_t, ctm_pkg::ack_t;
#(
    parameter int unsigned NUM_BRANCHES = ctm_pkg::NUM_BRANCHES,
    parameter int unsigned HOPS = ctm_pkg::HOPS,
    localparam int unsigned NUM_EP = NUM_BRANCHES * HOPS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_mode_i,

    // Forward lane from the sequencer
    input  logic                              in_valid_i,
    input  fwd_t                              in_i,
    output logic                              in_ready_o,
    input  logic [NUM_BRANCHES-1:0][HOPS-1:0] in_branch_mask_i,

    // Endpoints
    output logic [NUM_EP-1:0] ep_valid_o,
    output fwd_t [NUM_EP-1:0] ep_fwd_o,
    input  logic [NUM_EP-1:0] ep_ready_i,
    input  logic [NUM_EP-1:0] ep_rsp_valid_i,
    input  rsp_t [NUM_EP-1:0] ep_rsp_i,
    output logic [NUM_EP-1:0] ep_rsp_ready_o,
    input  ack_t [NUM_EP-1:0] ep_ack_i,

    // Return path to the egress
    output logic out_valid_o,
    output rsp_t out_o,
    input  logic out_ready_i,

    // Acknowledgment chain heads
    output ack_t [NUM_BRANCHES-1:0] branch_ack_o
);

  localparam int unsigned DEPTH = 4;

  // Cycles a credit is away: link register, credit register, counter update
  localparam int unsigned CREDIT_LOOP = 3;

  // Links between stages, index h for the link into hop h
  logic [NUM_BRANCHES-1:0][HOPS:0] fwd_valid;
  fwd_t [NUM_BRANCHES-1:0][HOPS:0] fwd;
  logic [NUM_BRANCHES-1:0][HOPS:0] fwd_credit;
  logic [NUM_BRANCHES-1:0][HOPS:0] rsp_valid;
  rsp_t [NUM_BRANCHES-1:0][HOPS:0] rsp;
  logic [NUM_BRANCHES-1:0][HOPS:0] rsp_credit;
  ack_t [NUM_BRANCHES-1:0][HOPS:0] ack;

  logic [NUM_BRANCHES-1:0]         root_valid;
  fwd_t [NUM_BRANCHES-1:0]         root_fwd;
  logic [NUM_BRANCHES-1:0]         root_credit;
  logic [NUM_BRANCHES-1:0]         root_rsp_valid;
  rsp_t [NUM_BRANCHES-1:0]         root_rsp;
  logic [NUM_BRANCHES-1:0]         root_rsp_credit;

  // Fork and merge at the root
  ctm_fab_root #(
      .NUM_BRANCHES(NUM_BRANCHES),
      .HOPS        (HOPS),
      .DEPTH       (DEPTH)
  ) u_root (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .test_mode_i        (test_mode_i),
      .in_valid_i         (in_valid_i),
      .in_i               (in_i),
      .in_ready_o         (in_ready_o),
      .in_branch_mask_i   (in_branch_mask_i),
      .branch_valid_o     (root_valid),
      .branch_fwd_o       (root_fwd),
      .branch_credit_i    (root_credit),
      .branch_rsp_valid_i (root_rsp_valid),
      .branch_rsp_i       (root_rsp),
      .branch_rsp_credit_o(root_rsp_credit),
      .out_valid_o        (out_valid_o),
      .out_o              (out_o),
      .out_ready_i        (out_ready_i)
  );

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_branch
    // Tie off the links at both ends of the branch
    assign fwd_valid[b][0] = root_valid[b];
    assign fwd[b][0] = root_fwd[b];
    assign root_credit[b] = fwd_credit[b][0];
    assign root_rsp_valid[b] = rsp_valid[b][0];
    assign root_rsp[b] = rsp[b][0];
    assign rsp_credit[b][0] = root_rsp_credit[b];
    assign branch_ack_o[b] = ack[b][0];

    assign fwd_credit[b][HOPS] = 1'b0;
    assign rsp_valid[b][HOPS] = 1'b0;
    assign rsp[b][HOPS] = '0;
    // End the chain with a neutral value so the last endpoint is counted once
    assign ack[b][HOPS] = '{
            tag: ep_ack_i[(HOPS-1)*NUM_BRANCHES+b].tag,
            done: 1'b1,
            missed: 8'd0,
            first_valid: 1'b0,
            first_missed: '0
        };

    for (genvar h = 0; h < HOPS; h++) begin : g_hop
      localparam int unsigned EP = h * NUM_BRANCHES + b;

      ctm_fab_hop #(
          .DEPTH(DEPTH),
          .LAST (h == HOPS - 1)
      ) u_hop (
          .clk_i            (clk_i),
          .rst_ni           (rst_ni),
          .test_mode_i      (test_mode_i),
          .fwd_valid_i      (fwd_valid[b][h]),
          .fwd_i            (fwd[b][h]),
          .fwd_credit_o     (fwd_credit[b][h]),
          .next_valid_o     (fwd_valid[b][h+1]),
          .next_fwd_o       (fwd[b][h+1]),
          .next_credit_i    (fwd_credit[b][h+1]),
          .ep_valid_o       (ep_valid_o[EP]),
          .ep_fwd_o         (ep_fwd_o[EP]),
          .ep_ready_i       (ep_ready_i[EP]),
          .ep_rsp_valid_i   (ep_rsp_valid_i[EP]),
          .ep_rsp_i         (ep_rsp_i[EP]),
          .ep_rsp_ready_o   (ep_rsp_ready_o[EP]),
          .ep_ack_i         (ep_ack_i[EP]),
          .far_rsp_valid_i  (rsp_valid[b][h+1]),
          .far_rsp_i        (rsp[b][h+1]),
          .far_rsp_credit_o (rsp_credit[b][h+1]),
          .near_rsp_valid_o (rsp_valid[b][h]),
          .near_rsp_o       (rsp[b][h]),
          .near_rsp_credit_i(rsp_credit[b][h]),
          .far_ack_i        (ack[b][h+1]),
          .ack_o            (ack[b][h])
      );
    end
  end

  // Checks
  `CTM_ASSERT_INIT(depth_covers_credit_loop, DEPTH >= CREDIT_LOOP)
  `CTM_ASSERT_INIT(size_nonzero, (NUM_BRANCHES >= 1) && (HOPS >= 1))

endmodule
