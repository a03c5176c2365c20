// Registered core logic

module ctm_reg_core_model #(
    parameter logic [7:0] MIX = 8'h96
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic [7:0] data_i,
    output logic [7:0] data_o
);
  timeunit 1ps; timeprecision 1ps;

  // Rotate and mix the inputs on the clock pin
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) data_o <= '0;
    else data_o <= {data_i[6:0], data_i[7]} ^ MIX;
  end
endmodule
