// Two-bit wrapper boundary cell

`include "ctm_assert.svh"

module ctm_wbr_cell2 #(
    parameter logic SAFE_VALUE = 1'b0
) (
    input logic wrck_i,
    input logic wrstn_i,

    input logic shift_i,
    input logic capture_i,
    input logic update_i,
    input logic transfer_i,
    input logic func_sel_i,
    input logic safe_sel_i,

    input  logic scan_i,
    output logic scan_o,

    input  logic cell_i,
    output logic cell_o
);

  logic primary_q;
  logic preparatory_q;
  logic update_q;

  // Primary and preparatory flops
  always_ff @(posedge wrck_i or negedge wrstn_i) begin
    if (!wrstn_i) begin
      primary_q     <= 1'b0;
      preparatory_q <= 1'b0;
    end else if (shift_i) begin
      primary_q     <= preparatory_q;
      preparatory_q <= scan_i;
    end else if (capture_i) begin
      primary_q <= cell_i;
    end else if (transfer_i) begin
      primary_q     <= preparatory_q;
      preparatory_q <= primary_q;
    end
  end

  // Update flop
  always_ff @(posedge wrck_i or negedge wrstn_i) begin
    if (!wrstn_i) begin
      update_q <= 1'b0;
    end else if (update_i && !shift_i) begin
      update_q <= primary_q;
    end
  end

  // Select the cell output
  assign cell_o = func_sel_i ? cell_i : (safe_sel_i ? SAFE_VALUE : update_q);
  assign scan_o = primary_q;

`ifndef SYNTHESIS
  // Track resets between two WRCK edges
  // A reset that comes and goes between two edges does not end a property attempt in Verilator,
  // so the properties that span an edge also accept this flag.
  logic reset_seen_q;
  logic swap_en;
  logic [1:0] pair;
  logic [1:0] swapped;

  always_ff @(posedge wrck_i or negedge wrstn_i) begin
    if (!wrstn_i) begin
      reset_seen_q <= 1'b1;
    end else begin
      reset_seen_q <= 1'b0;
    end
  end

  assign swap_en = transfer_i && !shift_i && !capture_i;
  assign pair = {primary_q, preparatory_q};
  assign swapped = {preparatory_q, primary_q};
`endif

  `CTM_ASSERT(update_held_in_shift, wrck_i, wrstn_i, shift_i |=> reset_seen_q || $stable(update_q))
  `CTM_ASSERT(transfer_swaps, wrck_i, wrstn_i, swap_en |=> reset_seen_q || pair == $past(swapped))

endmodule
