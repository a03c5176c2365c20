// Broadcast completion properties

`include "fv_check.svh"

module fv_bcast_root
  import ctm_pkg::*;
#(
    parameter int unsigned BRANCHES = 3,
    parameter int unsigned FIELD_W  = 8
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                issue_i,
    input logic [         7:0] tag_i,
    input ack_t [BRANCHES-1:0] branch_ack_i
);

  localparam int unsigned WAIT_W = 3;
  localparam int unsigned RESULT_LATENCY = 3;
  localparam ep_id_t NO_ENDPOINT = 8'hFF;
  localparam logic [7:0] FIELD_MASK = 8'((1 << FIELD_W) - 1);

  logic                done;
  ack_t                result;
  logic [         7:0] tag;
  ack_t [BRANCHES-1:0] branch_ack;

  logic                first_q = 1'b1;
  `FV_FAILURE_COUNT
  logic                pending_q;
  logic [         7:0] tag_q;
  logic [         7:0] current_tag;
  logic [BRANCHES-1:0] acked;
  logic [BRANCHES-1:0] held_q;
  ack_t [BRANCHES-1:0] held_ack_q;
  logic [         7:0] missed_sum;
  logic                any_first;
  ep_id_t              lowest_first;
  logic [WAIT_W-1:0]   wait_q;

  // Narrow the tag, count and id fields, which the proof runs at a few bits
  assign tag = tag_i & FIELD_MASK;

  for (genvar b = 0; b < BRANCHES; b++) begin : g_narrow
    assign branch_ack[b].tag = branch_ack_i[b].tag & FIELD_MASK;
    assign branch_ack[b].done = branch_ack_i[b].done;
    assign branch_ack[b].missed = branch_ack_i[b].missed & FIELD_MASK;
    assign branch_ack[b].first_valid = branch_ack_i[b].first_valid;
    assign branch_ack[b].first_missed = branch_ack_i[b].first_missed & FIELD_MASK;
  end

  ctm_bcast_root #(
      .NUM_BRANCHES(BRANCHES)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .issue_i     (issue_i),
      .tag_i       (tag),
      .branch_ack_i(branch_ack),
      .done_o      (done),
      .result_o    (result)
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

  // Track the outstanding write as the sequencer does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      tag_q     <= '0;
    end else if (issue_i) begin
      pending_q <= 1'b1;
      tag_q     <= tag;
    end else if (done) begin
      pending_q <= 1'b0;
    end
  end

  assign current_tag = issue_i ? tag : tag_q;

  // Latch each branch once it reports the current write done
  for (genvar b = 0; b < BRANCHES; b++) begin : g_branch
    assign acked[b] = branch_ack[b].done && branch_ack[b].tag == current_tag;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[b]     <= 1'b0;
        held_ack_q[b] <= '0;
      end else if (issue_i || !held_q[b]) begin
        held_q[b]     <= acked[b];
        held_ack_q[b] <= branch_ack[b];
      end
    end

    // Hold a branch value once reported done, until the next write
    ack_holds : assume property (@(posedge clk_i) disable iff (!rst_ni)
      !held_q[b] || issue_i || branch_ack[b] == held_ack_q[b]);

    // Limit the missed count to one per hop
    missed_per_branch : assume property (@(posedge clk_i) disable iff (!rst_ni)
      branch_ack[b].missed <= 8'(HOPS));
  end

  // Issue one write at a time
  one_write : assume property (@(posedge clk_i) disable iff (!rst_ni) !issue_i || !pending_q);

  // Compute the expected result
  always_comb begin
    missed_sum   = '0;
    any_first    = 1'b0;
    lowest_first = NO_ENDPOINT;
    for (int b = 0; b < BRANCHES; b++) begin
      missed_sum = missed_sum + branch_ack[b].missed;
      if (branch_ack[b].first_valid) begin
        any_first = 1'b1;
        if (branch_ack[b].first_missed < lowest_first) begin
          lowest_first = branch_ack[b].first_missed;
        end
      end
    end
  end

  // Count cycles from the last branch report to completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!pending_q || issue_i || done || held_q != '1) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_q + WAIT_W'(1);
    end
  end

  // Complete only the issued write, and once
  done_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done || (pending_q && !issue_i)) `FV_FAIL
  done_for_tag : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !done || result.tag == tag_q) `FV_FAIL

  // Complete only after every branch reported
  done_needs_every_branch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done || held_q == '1) `FV_FAIL

  // Check the missed count and first missed id
  done_missed_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !done || result.missed == missed_sum) `FV_FAIL
  done_first_missed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !done || (result.first_valid == any_first && result.first_missed == lowest_first)) `FV_FAIL

  // Complete within 3 cycles of the last report
  done_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q < WAIT_W'(RESULT_LATENCY)) `FV_FAIL

  complete_write : cover property (@(posedge clk_i) disable iff (!rst_ni)
    done && result.missed == '0);
  incomplete_write : cover property (@(posedge clk_i) disable iff (!rst_ni)
    done && result.missed != '0 && wait_q == WAIT_W'(RESULT_LATENCY - 1));

endmodule
