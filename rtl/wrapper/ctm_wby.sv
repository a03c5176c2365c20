// Wrapper bypass register

`include "ctm_assert.svh"

module ctm_wby (
    input logic wrck_i,
    input logic wrstn_i,

    input  logic shift_i,
    input  logic capture_i,
    input  logic wsi_i,
    output logic wso_o
);

  logic bypass_q;

  // Shift or capture zero
  always_ff @(posedge wrck_i or negedge wrstn_i) begin
    if (!wrstn_i) begin
      bypass_q <= 1'b0;
    end else if (shift_i) begin
      bypass_q <= wsi_i;
    end else if (capture_i) begin
      bypass_q <= 1'b0;
    end
  end

  assign wso_o = bypass_q;

  `CTM_ASSERT(capture_loads_zero, wrck_i, wrstn_i, capture_i && !shift_i |=> !bypass_q)

endmodule
