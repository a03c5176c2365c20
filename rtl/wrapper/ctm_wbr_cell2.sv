// Two-bit wrapper boundary cell

`include "ctm_assert.svh"

module ctm_wbr_cell2 #(
    parameter logic        SAFE_VALUE  = 1'b0,
    parameter bit          CLOCK_PIN   = 1'b0,
    parameter int unsigned STOP_PULSES = 16
) (
    input logic wrck_i,
    input logic wrstn_i,
    input logic test_mode_i,

    input logic select_wir_i,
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

  assign scan_o = primary_q;

  // Select the cell output
  if (CLOCK_PIN) begin : g_clock
    localparam int unsigned WAIT_W = $clog2(STOP_PULSES + 1);

    logic              level;
    logic              select_sync;
    logic              gate_en_q;
    logic              level_on_q;
    logic              func_gated;
    logic [WAIT_W-1:0] wait_q;
    logic              stopped_q;
    logic              clk_enable;
    logic              level_enable;

    `CTM_ASSERT_INIT(stop_pulses_valid, STOP_PULSES >= 4)

    // Reduce the held value to one gate
    // SAFE_VALUE is a constant, so the selection becomes a single AND or OR of two flops, which
    // never change at the same WRCK edge.
    assign level = SAFE_VALUE ? (safe_sel_i || update_q) : (!safe_sel_i && update_q);

    // Bring the source select onto the functional clock
    // Every flop on this clock resets to the value that its input has after reset, so the release
    // of wrstn_i needs no synchronizer here.
    ctm_sync #(
        .WIDTH      (1),
        .RESET_VALUE(1'b1)
    ) u_select_sync (
        .clk_i (cell_i),
        .rst_ni(wrstn_i),
        .d_i   (func_sel_i),
        .q_o   (select_sync)
    );

    // Close the functional path, and open the level path one edge later
    always_ff @(posedge cell_i or negedge wrstn_i) begin
      if (!wrstn_i) begin
        gate_en_q  <= 1'b1;
        level_on_q <= 1'b0;
      end else begin
        gate_en_q  <= select_sync;
        level_on_q <= !gate_en_q && !select_sync;
      end
    end

    ctm_clock_gate u_func_gate (
        .clk_i        (cell_i),
        .enable_i     (gate_en_q),
        .test_enable_i(test_mode_i),
        .clk_o        (func_gated)
    );

    // Count WRCK pulses from the move off the functional clock
    // A running functional clock has closed its path long before the count ends, and stopped_q
    // then changes nothing. Pulses with SelectWIR or UpdateWR high are not counted, so stopped_q
    // never changes at an edge that also moves the select or the held value.
    always_ff @(posedge wrck_i or negedge wrstn_i) begin
      if (!wrstn_i) begin
        wait_q    <= '0;
        stopped_q <= 1'b0;
      end else if (func_sel_i) begin
        wait_q    <= '0;
        stopped_q <= 1'b0;
      end else if (!stopped_q && !select_wir_i && !update_i) begin
        wait_q    <= wait_q + WAIT_W'(1);
        stopped_q <= wait_q == WAIT_W'(STOP_PULSES - 1);
      end
    end

    // Merge the two paths
    // func_sel_i drops the level path at once when the WIR returns to WS_BYPASS. The functional
    // path opens only after the select has crossed over, several functional edges later.
    // test_mode_i keeps the functional path open and the level path off whatever the instruction,
    // while the switch logic and the pulse count run on underneath it.
    assign clk_enable   = test_mode_i || func_sel_i || !stopped_q;
    assign level_enable = !test_mode_i && !func_sel_i && (level_on_q || stopped_q);

    ctm_clock_merge u_merge (
        .clk_i         (func_gated),
        .clk_enable_i  (clk_enable),
        .level_i       (level),
        .level_enable_i(level_enable),
        .clk_o         (cell_o)
    );

`ifndef SYNTHESIS
    // Note when test mode last rose and the functional clock last fell
    // The gate latch takes the test enable only while the clock is low, so the pin follows the
    // clock from the first falling edge after test mode rose.
    realtime test_rise_time;
    realtime clock_fall_time;
    logic test_open;
    logic clock_low;

    always_ff @(posedge test_mode_i) begin
      test_rise_time <= $realtime;
    end

    always_ff @(negedge cell_i) begin
      clock_fall_time <= $realtime;
    end

    assign test_open = test_mode_i && clock_fall_time > test_rise_time;
    assign clock_low = !cell_i;
`endif

    `CTM_ASSERT(level_after_close, cell_i, wrstn_i, !(level_on_q && gate_en_q))
    `CTM_ASSERT(one_path_on_wrck, wrck_i, wrstn_i, !(level_enable && clk_enable && func_gated))

    // Check the pin in test mode at both clock edges
    // Each check sees the values from just before its edge, so the rise checks the low phase and
    // the fall checks the high phase.
    `CTM_ASSERT_ASYNC(test_mode_low_phase, cell_i, test_open |-> cell_o == cell_i)
    `CTM_ASSERT_ASYNC(test_mode_high_phase, clock_low, test_open |-> cell_o == cell_i)
  end else begin : g_plain
    logic unused_select;
    logic unused_test_mode;

    assign unused_select = select_wir_i;
    assign unused_test_mode = test_mode_i;
    assign cell_o = func_sel_i ? cell_i : (safe_sel_i ? SAFE_VALUE : update_q);
  end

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
