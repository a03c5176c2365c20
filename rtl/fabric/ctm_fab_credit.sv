// Fabric link credit counter

`include "ctm_assert.svh"

module ctm_fab_credit #(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic return_i,
    input  logic spend_i,
    output logic available_o
);

  logic               up_q;
  logic [COUNT_W-1:0] count_d;
  logic [COUNT_W-1:0] count_q;

  // Count free entries in the buffer at the far end of the link
  always_comb begin
    count_d = count_q;
    if (return_i && !spend_i) begin
      count_d = count_q + COUNT_W'(1);
    end else if (spend_i && !return_i) begin
      count_d = count_q - COUNT_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q    <= 1'b0;
      count_q <= COUNT_W'(DEPTH);
    end else begin
      up_q    <= 1'b1;
      count_q <= count_d;
    end
  end

  // Offer nothing until the first cycle after reset
  assign available_o = up_q && (count_q != '0);

  // Checks
  `CTM_ASSERT(count_in_range, clk_i, rst_ni, count_q <= COUNT_W'(DEPTH))
  `CTM_ASSERT(spend_needs_credit, clk_i, rst_ni, spend_i |-> available_o)
  `CTM_ASSERT(return_needs_room, clk_i, rst_ni, return_i && !spend_i |-> count_q < COUNT_W'(DEPTH))

endmodule
