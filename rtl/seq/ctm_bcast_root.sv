// Broadcast write completion

`include "ctm_assert.svh"

module ctm_bcast_root
  import ctm_pkg::*;
#(
    // The core passes the fabric size by the package name
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_BRANCHES = ctm_pkg::NUM_BRANCHES
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       issue_i,
    input logic [7:0] tag_i,

    input ack_t [NUM_BRANCHES-1:0] branch_ack_i,

    output logic done_o,
    output ack_t result_o
);

  localparam int unsigned LANES = 8;
  localparam int unsigned PAIRS = LANES / 2;
  localparam int unsigned COUNT_W = 8;
  localparam ep_id_t NO_ENDPOINT = 8'hFF;

  `CTM_ASSERT_INIT(branches_fit_tree, NUM_BRANCHES >= 1 && NUM_BRANCHES <= LANES)

  typedef struct packed {
    logic             match;
    logic [COUNT_W:0] missed;
    logic             first_valid;
    ep_id_t           first_missed;
  } partial_t;

  function automatic partial_t combine(input partial_t a, input partial_t b);
    partial_t merged;
    merged.match = a.match && b.match;
    merged.missed = a.missed + b.missed;
    merged.first_valid = a.first_valid || b.first_valid;
    if (a.first_valid && b.first_valid) begin
      merged.first_missed = (a.first_missed < b.first_missed) ? a.first_missed : b.first_missed;
    end else begin
      merged.first_missed = a.first_valid ? a.first_missed : b.first_missed;
    end
    return merged;
  endfunction

  logic pending_q;
  logic [7:0] tag_q;
  ack_t ack_q[LANES];
  logic [LANES-1:0] lane_match;
  partial_t [PAIRS-1:0] pair_d, pair_q;
  logic pair_valid_q;
  partial_t quad_low, quad_high, total;
  logic done_q;
  ack_t result_q;

  // Register the branch values, padding unused lanes as complete
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    if (lane < NUM_BRANCHES) begin : g_used
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ack_q[lane] <= '0;
        end else begin
          ack_q[lane] <= branch_ack_i[lane];
        end
      end
    end else begin : g_unused
      assign ack_q[lane] = '0;
    end
  end

  // Compare tags and merge pairs
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_match[lane] = (lane >= NUM_BRANCHES) || (ack_q[lane].done && ack_q[lane].tag == tag_q);
    end
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_d[pair] = combine(
        '{
            match: lane_match[2*pair],
            missed: {1'b0, ack_q[2*pair].missed},
            first_valid: ack_q[2*pair].first_valid,
            first_missed: ack_q[2*pair].first_missed
        },
        '{
            match: lane_match[2*pair+1],
            missed: {1'b0, ack_q[2*pair+1].missed},
            first_valid: ack_q[2*pair+1].first_valid,
            first_missed: ack_q[2*pair+1].first_missed
        }
      );
    end
  end

  // A result computed before this issue must not complete it, so the pair stage only counts once
  // the tag register holds the issued tag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
      pair_valid_q <= 1'b0;
    end else begin
      pair_q <= pair_d;
      pair_valid_q <= pending_q && !issue_i && !done_q;
    end
  end

  // Merge the four pairs
  assign quad_low = combine(pair_q[0], pair_q[1]);
  assign quad_high = combine(pair_q[2], pair_q[3]);
  assign total = combine(quad_low, quad_high);

  // Track the outstanding write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      tag_q <= '0;
      done_q <= 1'b0;
      result_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (issue_i) begin
        pending_q <= 1'b1;
        tag_q <= tag_i;
      end else if (pending_q && pair_valid_q && total.match) begin
        pending_q <= 1'b0;
        done_q <= 1'b1;
        result_q.tag <= tag_q;
        result_q.done <= 1'b1;
        result_q.missed <= total.missed[COUNT_W-1:0];
        result_q.first_valid <= total.first_valid;
        result_q.first_missed <= total.first_valid ? total.first_missed : NO_ENDPOINT;
      end
    end
  end

  assign done_o   = done_q;
  assign result_o = result_q;

  `CTM_ASSERT(one_write_at_a_time, clk_i, rst_ni, issue_i |-> !pending_q)
  `CTM_ASSERT(done_only_when_pending, clk_i, rst_ni, done_q |-> !pending_q)
  `CTM_ASSERT(missed_fits_count, clk_i, rst_ni,
              pair_valid_q && total.match |-> !total.missed[COUNT_W])
  `CTM_ASSERT(done_is_pulse, clk_i, rst_ni, done_q |=> !done_q)

  `CTM_COVER(incomplete_write, clk_i, rst_ni, done_q && result_q.missed != '0)

endmodule
