// Wrapper instruction register

`include "ctm_assert.svh"

module ctm_wir
  import ctm_pkg::*;
(
    input logic wrck_i,
    input logic wrstn_i,

    input  logic select_wir_i,
    input  logic shift_wr_i,
    input  logic capture_wr_i,
    input  logic update_wr_i,
    input  logic wsi_i,
    output logic wso_o,

    output wrap_instr_e instr_o,
    output logic        func_sel_o,
    output logic        safe_sel_o,
    output logic        wbr_sel_o
);

  logic [WIR_W-1:0] shift_q;
  wrap_instr_e instr_q;
  wrap_instr_e decoded;
  logic func_sel_q;
  logic safe_sel_q;
  logic wbr_sel_q;
  logic shift_en;
  logic capture_en;
  logic update_en;

  // Qualify the serial controls
  assign shift_en   = select_wir_i && shift_wr_i;
  assign capture_en = select_wir_i && capture_wr_i && !shift_wr_i;
  assign update_en  = select_wir_i && update_wr_i && !shift_wr_i;

  // Decode the shift stage
  always_comb begin
    case (shift_q)
      WIR_W'(WS_EXTEST): decoded = WS_EXTEST;
      WIR_W'(WS_INTEST): decoded = WS_INTEST;
      WIR_W'(WS_SAFE):   decoded = WS_SAFE;
      WIR_W'(WS_CLAMP):  decoded = WS_CLAMP;
      default:           decoded = WS_BYPASS;
    endcase
  end

  // Shift stage
  always_ff @(posedge wrck_i or negedge wrstn_i) begin
    if (!wrstn_i) begin
      shift_q <= WS_BYPASS;
    end else if (shift_en) begin
      shift_q <= {wsi_i, shift_q[WIR_W-1:1]};
    end else if (capture_en) begin
      shift_q <= instr_q;
    end
  end

  // Update stage with registered selects
  // The cell muxes take their selects straight from these flops, so the functional path sees no
  // decode glitch when the instruction changes.
  always_ff @(posedge wrck_i or negedge wrstn_i) begin
    if (!wrstn_i) begin
      instr_q    <= WS_BYPASS;
      func_sel_q <= 1'b1;
      safe_sel_q <= 1'b0;
      wbr_sel_q  <= 1'b0;
    end else if (update_en) begin
      instr_q    <= decoded;
      func_sel_q <= decoded == WS_BYPASS;
      safe_sel_q <= decoded == WS_SAFE;
      wbr_sel_q  <= decoded inside {WS_EXTEST, WS_INTEST};
    end
  end

  assign wso_o = shift_q[0];
  assign instr_o = instr_q;
  assign func_sel_o = func_sel_q;
  assign safe_sel_o = safe_sel_q;
  assign wbr_sel_o = wbr_sel_q;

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

  `CTM_ASSERT(func_sel_decoded, wrck_i, wrstn_i, func_sel_q == (instr_q == WS_BYPASS))
  `CTM_ASSERT(safe_sel_decoded, wrck_i, wrstn_i, safe_sel_q == (instr_q == WS_SAFE))
  `CTM_ASSERT(wbr_sel_decoded, wrck_i, wrstn_i,
              wbr_sel_q == (instr_q inside {WS_EXTEST, WS_INTEST}))
  `CTM_ASSERT(instr_held_in_shift, wrck_i, wrstn_i, shift_wr_i |=> reset_seen_q || $stable(instr_q))

endmodule
