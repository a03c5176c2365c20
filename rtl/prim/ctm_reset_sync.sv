// Reset synchronizer

`include "ctm_assert.svh"

module ctm_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_mode_i,
    output logic rst_no
);

  logic meta_q;
  logic sync_q;

  // Assert at once, release after two edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  // Hand reset control to the pin in scan test
  assign rst_no = test_mode_i ? rst_ni : sync_q;

  // Checks
  `CTM_ASSERT_ASYNC(test_mode_follows_pin, clk_i, test_mode_i |-> rst_no == rst_ni)

endmodule
