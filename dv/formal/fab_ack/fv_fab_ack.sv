// Acknowledgment chain properties

`include "fv_check.svh"

module fv_fab_ack
  import ctm_pkg::*;
#(
    parameter  int unsigned BRANCHES  = 1,
    parameter  int unsigned HOPS      = 3,
    localparam int unsigned ENDPOINTS = BRANCHES * HOPS
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input ack_t [ENDPOINTS-1:0] ep_ack_i
);

  logic [ENDPOINTS-1:0] ep_valid;
  fwd_t [ENDPOINTS-1:0] ep_fwd;
  logic [ENDPOINTS-1:0] ep_rsp_ready;
  logic                 in_ready;
  logic                 out_valid;
  rsp_t                 out;
  ack_t [ BRANCHES-1:0] branch_ack;

  logic                 first_q = 1'b1;
  `FV_FAILURE_COUNT

  ctm_fabric #(
      .NUM_BRANCHES(BRANCHES),
      .HOPS        (HOPS)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_mode_i     (1'b0),
      .in_valid_i      (1'b0),
      .in_i            ('0),
      .in_ready_o      (in_ready),
      .in_branch_mask_i('0),
      .ep_valid_o      (ep_valid),
      .ep_fwd_o        (ep_fwd),
      .ep_ready_i      ('0),
      .ep_rsp_valid_i  ('0),
      .ep_rsp_i        ('0),
      .ep_rsp_ready_o  (ep_rsp_ready),
      .ep_ack_i        (ep_ack_i),
      .out_valid_o     (out_valid),
      .out_o           (out),
      .out_ready_i     (1'b1),
      .branch_ack_o    (branch_ack)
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

  // Answer as an endpoint does, missing at most itself under its own id
  for (genvar e = 0; e < ENDPOINTS; e++) begin : g_endpoint
    endpoint_answer :
    assume property (@(posedge clk_i)
      ep_ack_i[e].missed <= 8'd1 && ep_ack_i[e].first_valid == ep_ack_i[e].missed[0] &&
      (!ep_ack_i[e].first_valid || ep_ack_i[e].first_missed == ep_id_t'(e)));
  end

  for (genvar b = 0; b < BRANCHES; b++) begin : g_branch
    ack_t   [HOPS-1:0] seen;
    logic              all_done;
    logic   [     7:0] missed_count;
    logic              any_missed;
    ep_id_t            first_id;

    // Delay each hop's answer by its distance from the head, one cycle per hop
    for (genvar h = 0; h < HOPS; h++) begin : g_hop
      ack_t delay_q[h+1];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          for (int d = 0; d <= h; d++) begin
            delay_q[d] <= '0;
          end
        end else begin
          delay_q[0] <= ep_ack_i[h*BRANCHES+b];
          for (int d = 1; d <= h; d++) begin
            delay_q[d] <= delay_q[d-1];
          end
        end
      end

      assign seen[h] = delay_q[h];
    end

    // Combine the delayed answers as the chain head must report them
    always_comb begin
      all_done     = 1'b1;
      missed_count = '0;
      any_missed   = 1'b0;
      first_id     = '0;
      for (int h = HOPS - 1; h >= 0; h--) begin
        if (!seen[h].done || seen[h].tag != seen[0].tag) begin
          all_done = 1'b0;
        end
        if (seen[h].missed != '0) begin
          missed_count = missed_count + 8'd1;
          any_missed   = 1'b1;
          first_id     = ep_id_t'(h * BRANCHES + b);
        end
      end
    end

    // Check done, the tag, the missed count and the first missed id
    head_tag :
    assert property (@(posedge clk_i) disable iff (!rst_ni) branch_ack[b].tag == seen[0].tag)
      `FV_FAIL
    done_only_when_all_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !branch_ack[b].done || all_done)
      `FV_FAIL
    done_when_all_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !all_done || branch_ack[b].done)
      `FV_FAIL
    missed_once_each :
    assert property (@(posedge clk_i) disable iff (!rst_ni) branch_ack[b].missed == missed_count)
      `FV_FAIL
    first_missed_nearest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      branch_ack[b].first_valid == any_missed &&
      (!any_missed || branch_ack[b].first_missed == first_id))
      `FV_FAIL

    // Cover a write done with misses, and one held back by a stale tag
    done_with_misses :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      branch_ack[b].done && branch_ack[b].missed == 8'(HOPS - 1) && !seen[0].first_valid);
    stale_tag_holds :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      !branch_ack[b].done && seen[HOPS-1].done && seen[0].done &&
      seen[HOPS-1].tag != seen[0].tag);
  end

endmodule
