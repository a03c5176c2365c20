// IEEE 1500 core wrapper

`include "ctm_assert.svh"

module ctm_wrapper
  import ctm_pkg::*;
#(
    parameter int unsigned NUM_IN = 8,
    parameter int unsigned NUM_OUT = 8,
    parameter int unsigned NUM_CELL2 = 1,
    parameter logic [NUM_IN-1:0] SAFE_IN = '0,
    parameter logic [NUM_OUT-1:0] SAFE_OUT = '0,
    parameter logic [NUM_CELL2-1:0] SAFE_CELL2 = '0,
    parameter logic [NUM_CELL2-1:0] CLOCK_CELL2 = '0,
    parameter int unsigned STOP_PULSES = 16
) (
    input logic wrck_i,
    input logic wrstn_i,
    input logic test_mode_i,

    input  logic select_wir_i,
    input  logic shift_wr_i,
    input  logic capture_wr_i,
    input  logic update_wr_i,
    input  logic transfer_dr_i,
    input  logic wsi_i,
    output logic wso_o,

    input  logic [NUM_IN-1:0] func_in_i,
    output logic [NUM_IN-1:0] core_in_o,

    input  logic [NUM_OUT-1:0] core_out_i,
    output logic [NUM_OUT-1:0] func_out_o,

    input  logic [NUM_CELL2-1:0] func_cell2_i,
    output logic [NUM_CELL2-1:0] core_cell2_o
);

  localparam int unsigned NUM_CELLS = NUM_IN + NUM_OUT + NUM_CELL2;
  localparam int unsigned FIRST_OUT = NUM_IN;
  localparam int unsigned FIRST_CELL2 = NUM_IN + NUM_OUT;

  wrap_instr_e instr;
  logic func_sel;
  logic safe_sel;
  logic wbr_sel;
  logic wir_wso;
  logic wby_wso;
  logic wby_shift;
  logic wby_capture;
  logic wbr_shift;
  logic wbr_capture;
  logic wbr_update;
  logic wbr_transfer;
  logic [NUM_CELLS:0] wbr_link;

  `CTM_ASSERT_INIT(cells_present, NUM_IN >= 1 && NUM_OUT >= 1 && NUM_CELL2 >= 1)

  // Instruction register
  // wrstn_i reaches every flop without a synchronizer. The endpoint releases it at least two core
  // cycles before the next WRCK pulse, which covers recovery.
  ctm_wir u_wir (
      .wrck_i      (wrck_i),
      .wrstn_i     (wrstn_i),
      .select_wir_i(select_wir_i),
      .shift_wr_i  (shift_wr_i),
      .capture_wr_i(capture_wr_i),
      .update_wr_i (update_wr_i),
      .wsi_i       (wsi_i),
      .wso_o       (wir_wso),
      .instr_o     (instr),
      .func_sel_o  (func_sel),
      .safe_sel_o  (safe_sel),
      .wbr_sel_o   (wbr_sel)
  );

  // Route the data register controls
  assign wby_shift = !select_wir_i && !wbr_sel && shift_wr_i;
  assign wby_capture = !select_wir_i && !wbr_sel && capture_wr_i;
  assign wbr_shift = !select_wir_i && wbr_sel && shift_wr_i;
  assign wbr_capture = !select_wir_i && wbr_sel && capture_wr_i;
  assign wbr_update = !select_wir_i && wbr_sel && update_wr_i;
  assign wbr_transfer = !select_wir_i && wbr_sel && transfer_dr_i;

  // Bypass register
  ctm_wby u_wby (
      .wrck_i   (wrck_i),
      .wrstn_i  (wrstn_i),
      .shift_i  (wby_shift),
      .capture_i(wby_capture),
      .wsi_i    (wsi_i),
      .wso_o    (wby_wso)
  );

  // Boundary register
  // The order from wso_o upward is input cells 0 to NUM_IN-1, output cells 0 to NUM_OUT-1, then
  // each two-bit cell as its primary flop followed by its preparatory flop. wsi_i enters at the top.
  assign wbr_link[NUM_CELLS] = wsi_i;

  for (genvar i = 0; i < NUM_IN; i++) begin : g_in
    ctm_wbr_cell #(
        .SAFE_VALUE(SAFE_IN[i])
    ) u_cell (
        .wrck_i    (wrck_i),
        .wrstn_i   (wrstn_i),
        .shift_i   (wbr_shift),
        .capture_i (wbr_capture),
        .update_i  (wbr_update),
        .func_sel_i(func_sel),
        .safe_sel_i(safe_sel),
        .scan_i    (wbr_link[i+1]),
        .scan_o    (wbr_link[i]),
        .cell_i    (func_in_i[i]),
        .cell_o    (core_in_o[i])
    );
  end

  for (genvar i = 0; i < NUM_OUT; i++) begin : g_out
    ctm_wbr_cell #(
        .SAFE_VALUE(SAFE_OUT[i])
    ) u_cell (
        .wrck_i    (wrck_i),
        .wrstn_i   (wrstn_i),
        .shift_i   (wbr_shift),
        .capture_i (wbr_capture),
        .update_i  (wbr_update),
        .func_sel_i(func_sel),
        .safe_sel_i(safe_sel),
        .scan_i    (wbr_link[FIRST_OUT+i+1]),
        .scan_o    (wbr_link[FIRST_OUT+i]),
        .cell_i    (core_out_i[i]),
        .cell_o    (func_out_o[i])
    );
  end

  for (genvar i = 0; i < NUM_CELL2; i++) begin : g_cell2
    ctm_wbr_cell2 #(
        .SAFE_VALUE (SAFE_CELL2[i]),
        .CLOCK_PIN  (CLOCK_CELL2[i]),
        .STOP_PULSES(STOP_PULSES)
    ) u_cell (
        .wrck_i      (wrck_i),
        .wrstn_i     (wrstn_i),
        .test_mode_i (test_mode_i),
        .select_wir_i(select_wir_i),
        .shift_i     (wbr_shift),
        .capture_i   (wbr_capture),
        .update_i    (wbr_update),
        .transfer_i  (wbr_transfer),
        .func_sel_i  (func_sel),
        .safe_sel_i  (safe_sel),
        .scan_i      (wbr_link[FIRST_CELL2+i+1]),
        .scan_o      (wbr_link[FIRST_CELL2+i]),
        .cell_i      (func_cell2_i[i]),
        .cell_o      (core_cell2_o[i])
    );
  end

  // Select the serial output
  assign wso_o = select_wir_i ? wir_wso : (wbr_sel ? wbr_link[0] : wby_wso);

  // Wrapped outputs during shift
`ifndef SYNTHESIS
  // Track resets between two WRCK edges
  // A reset that comes and goes between two edges does not end a property attempt in Verilator,
  // so the properties that span an edge also accept this flag.
  logic reset_seen_q;
  logic [NUM_CELLS-1:0] wrapped;
  logic [NUM_CELLS-1:0] wrapped_safe;
  logic [NUM_CELLS-1:0] steady;

  always_ff @(posedge wrck_i or negedge wrstn_i) begin
    if (!wrstn_i) begin
      reset_seen_q <= 1'b1;
    end else begin
      reset_seen_q <= 1'b0;
    end
  end

  assign wrapped = {core_cell2_o, func_out_o, core_in_o};
  assign wrapped_safe = {SAFE_CELL2, SAFE_OUT, SAFE_IN};

  // Leave clock pins to their own cells, which switch over several functional clock edges
  assign steady = {~CLOCK_CELL2, {NUM_OUT{1'b1}}, {NUM_IN{1'b1}}};
`endif

  `CTM_ASSERT(safe_held_in_shift, wrck_i, wrstn_i,
              shift_wr_i && instr == WS_SAFE |-> (wrapped & steady) == (wrapped_safe & steady))
  `CTM_ASSERT(clamp_held_in_shift, wrck_i, wrstn_i,
              shift_wr_i && instr == WS_CLAMP |=> reset_seen_q || $stable(wrapped & steady))
  `CTM_ASSERT(outputs_held_in_shift, wrck_i, wrstn_i,
              shift_wr_i && !func_sel |=> reset_seen_q || $stable(wrapped & steady))
  `CTM_ASSERT(bypass_transparent, wrck_i, wrstn_i,
              func_sel |-> (wrapped & steady) == ({func_cell2_i, core_out_i, func_in_i} & steady))
  `CTM_ASSERT(one_register_shifts, wrck_i, wrstn_i, !(wby_shift && wbr_shift))

  `CTM_COVER(safe_shift, wrck_i, wrstn_i, shift_wr_i && instr == WS_SAFE)
  `CTM_COVER(clamp_shift, wrck_i, wrstn_i, shift_wr_i && instr == WS_CLAMP)
  `CTM_COVER(transfer_done, wrck_i, wrstn_i, wbr_transfer && !shift_wr_i && !capture_wr_i)

endmodule
