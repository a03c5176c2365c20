// Fabric root

`include "ctm_assert.svh"

module ctm_fab_root
  import ctm_pkg::word_t, ctm_pkg::fwd_t, ctm_pkg::rsp_t, ctm_pkg::RSP_W;
#(
    parameter int unsigned NUM_BRANCHES = ctm_pkg::NUM_BRANCHES,
    parameter int unsigned HOPS = ctm_pkg::HOPS,
    parameter int unsigned DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_mode_i,

    // Forward lane from the sequencer
    input  logic                              in_valid_i,
    input  fwd_t                              in_i,
    output logic                              in_ready_o,
    input  logic [NUM_BRANCHES-1:0][HOPS-1:0] in_branch_mask_i,

    // Forward lane into the first hop of each branch
    output logic [NUM_BRANCHES-1:0] branch_valid_o,
    output fwd_t [NUM_BRANCHES-1:0] branch_fwd_o,
    input  logic [NUM_BRANCHES-1:0] branch_credit_i,

    // Return path from the first hop of each branch
    input  logic [NUM_BRANCHES-1:0] branch_rsp_valid_i,
    input  rsp_t [NUM_BRANCHES-1:0] branch_rsp_i,
    output logic [NUM_BRANCHES-1:0] branch_rsp_credit_o,

    // Return path to the egress
    output logic out_valid_o,
    output rsp_t out_o,
    input  logic out_ready_i
);

  logic [NUM_BRANCHES-1:0] branch_open;
  logic                    accept;
  logic                    branch_valid_q;
  fwd_t [NUM_BRANCHES-1:0] branch_fwd_q;

  logic [NUM_BRANCHES-1:0] head_valid;
  rsp_t [NUM_BRANCHES-1:0] head;
  logic [NUM_BRANCHES-1:0] head_ready;
  logic [NUM_BRANCHES-1:0] pop;
  logic [NUM_BRANCHES-1:0] rsp_credit_q;
  logic                    merged_valid;
  rsp_t                    merged_rsp;
  logic                    out_load;
  logic                    out_valid_q;
  rsp_t                    out_q;

  // Fork only when every branch has room
  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_fwd_credit
    ctm_fab_credit #(
        .DEPTH(DEPTH)
    ) u_credit (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .return_i   (branch_credit_i[b]),
        .spend_i    (accept),
        .available_o(branch_open[b])
    );
  end

  assign in_ready_o = (branch_open == '1);
  assign accept = in_valid_i && in_ready_o;

  // Put each branch's own mask into the mask word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      branch_valid_q <= 1'b0;
    end else begin
      branch_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        branch_fwd_q[b] <= in_i;
        if (in_i.mask) begin
          branch_fwd_q[b].data <= word_t'(in_branch_mask_i[b]);
        end
      end
    end
  end

  assign branch_valid_o = {NUM_BRANCHES{branch_valid_q}};
  assign branch_fwd_o   = branch_fwd_q;

  // Hold packets from each branch
  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_rsp_buffer
    ctm_fab_buffer #(
        .WIDTH(RSP_W),
        .DEPTH(DEPTH)
    ) u_buffer (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .test_mode_i (test_mode_i),
        .push_i      (branch_rsp_valid_i[b]),
        .push_data_i (branch_rsp_i[b]),
        .head_valid_o(head_valid[b]),
        .head_o      (head[b]),
        .pop_i       (pop[b])
    );
  end

  assign pop = head_ready & head_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_credit_q <= '0;
    end else begin
      rsp_credit_q <= pop;
    end
  end

  assign branch_rsp_credit_o = rsp_credit_q;

  // Merge the branches
  ctm_fab_merge #(
      .INPUTS(NUM_BRANCHES)
  ) u_merge (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(head_valid),
      .rsp_i  (head),
      .ready_o(head_ready),
      .valid_o(merged_valid),
      .rsp_o  (merged_rsp),
      .ready_i(out_load)
  );

  // Register the egress beat
  assign out_load = !out_valid_q || out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= merged_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load && merged_valid) begin
      out_q <= merged_rsp;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  // Checks
  `CTM_ASSERT_INIT(mask_fits_word, HOPS <= $bits(word_t))
  `CTM_ASSERT(out_stable, clk_i, rst_ni, out_valid_o && !out_ready_i |=> $stable(out_o)
                                         && out_valid_o)
  `CTM_ASSERT(in_stable, clk_i, rst_ni, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i))

endmodule
