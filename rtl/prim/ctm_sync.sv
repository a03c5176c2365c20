// Two-flop synchronizer

`include "ctm_assert.svh"

module ctm_sync #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] sync_q;

  // Capture and settle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= RESET_VALUE;
      sync_q <= RESET_VALUE;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

  // Checks
`ifndef SYNTHESIS
  // Count the edges since reset up to the two that fill the chain, and keep the output seen at
  // the last falling edge
  // The counter and the flag are two-state, so they start clear even where a testbench holds the
  // reset low from time 0 and the reset flops never see an edge. After two edges the chain holds
  // sampled input whatever its start.
  bit [1:0] edges_q;
  bit fall_seen_q;
  logic [WIDTH-1:0] fall_value_q;
  logic clock_low;

  assign clock_low = !clk_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_q <= '0;
    end else if (edges_q != 2'd2) begin
      edges_q <= edges_q + 2'd1;
    end
  end

  always_ff @(posedge clock_low or negedge rst_ni) begin
    if (!rst_ni) begin
      fall_seen_q  <= 1'b0;
      fall_value_q <= RESET_VALUE;
    end else begin
      fall_seen_q  <= 1'b1;
      fall_value_q <= q_o;
    end
  end
`endif

  // The output takes only what the input held two edges earlier, and holds through the low phase
  `CTM_ASSERT(output_from_input, clk_i, rst_ni, edges_q == 2'd2 |-> q_o == $past(d_i, 2))
  `CTM_ASSERT(output_held_while_low, clk_i, rst_ni, fall_seen_q |-> q_o == fall_value_q)

endmodule
