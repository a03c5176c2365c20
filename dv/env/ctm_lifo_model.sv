// Ten-byte LIFO core

module ctm_lifo_model #(
    parameter int unsigned DEPTH = 10
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic [7:0] data_i,
    input  logic       push_i,
    input  logic       pop_i,
    output logic [7:0] data_o,
    output logic       full_o,
    output logic       empty_o
);
  timeunit 1ps; timeprecision 1ps;

  logic [7:0] stack_q[DEPTH];
  int unsigned pointer_q;

  assign full_o  = pointer_q == DEPTH;
  assign empty_o = pointer_q == 0;

  // Push or pop on the clock pin, nothing when both are asked
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= 0;
      data_o    <= '0;
    end else if (push_i && !pop_i && pointer_q < DEPTH) begin
      stack_q[pointer_q] <= data_i;
      pointer_q <= pointer_q + 1;
    end else if (pop_i && !push_i && pointer_q > 0) begin
      data_o    <= stack_q[pointer_q-1];
      pointer_q <= pointer_q - 1;
    end
  end
endmodule
