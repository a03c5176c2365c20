// Wrapper boundary cell

`include "ctm_assert.svh"

module ctm_wbr_cell #(
    parameter logic SAFE_VALUE = 1'b0
) (
    input logic wrck_i,
    input logic wrstn_i,

    input logic shift_i,
    input logic capture_i,
    input logic update_i,
    input logic func_sel_i,
    input logic safe_sel_i,

    input  logic scan_i,
    output logic scan_o,

    input  logic cell_i,
    output logic cell_o
);

  logic shift_q;
  logic update_q;

  // Shift and capture flop
  always_ff @(posedge wrck_i or negedge wrstn_i) begin
    if (!wrstn_i) begin
      shift_q <= 1'b0;
    end else if (shift_i) begin
      shift_q <= scan_i;
    end else if (capture_i) begin
      shift_q <= cell_i;
    end
  end

  // Update flop
  always_ff @(posedge wrck_i or negedge wrstn_i) begin
    if (!wrstn_i) begin
      update_q <= 1'b0;
    end else if (update_i && !shift_i) begin
      update_q <= shift_q;
    end
  end

  // Select the cell output
  assign cell_o = func_sel_i ? cell_i : (safe_sel_i ? SAFE_VALUE : update_q);
  assign scan_o = shift_q;

`ifndef SYNTHESIS
  // Track resets between two WRCK edges
  // A reset that comes and goes between two edges does not end a property attempt in Verilator,
  // so the properties that span an edge also accept this flag.
  logic reset_seen_q;

  always_ff @(posedge wrck_i or negedge wrstn_i) begin
    if (!wrstn_i) begin
      reset_seen_q <= 1'b1;
    end else begin
      reset_seen_q <= 1'b0;
    end
  end
`endif

  `CTM_ASSERT(update_held_in_shift, wrck_i, wrstn_i, shift_i |=> reset_seen_q || $stable(update_q))

endmodule
