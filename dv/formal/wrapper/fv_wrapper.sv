// Core wrapper hold properties

`include "fv_check.svh"

module fv_wrapper
  import ctm_pkg::*;
#(
    parameter int unsigned STOP_PULSES = 4
) (
    input logic check_clk_i,
    input logic wrck_i,
    input logic func_clk_i,
    input logic rst_ni,
    input logic select_wir_i,
    input logic shift_wr_i,
    input logic capture_wr_i,
    input logic update_wr_i,
    input logic transfer_dr_i,
    input logic wsi_i,
    input logic func_in_i,
    input logic core_out_i,
    input logic func_mode_i
);

  // One input cell, one output cell, a two-bit cell on a mode pin and one on a clock pin
  localparam int unsigned CELLS = 4;
  localparam int unsigned CLOCK = 3;
  localparam logic [CELLS-1:0] SAFE = 4'b1001;
  localparam logic [CELLS-1:0] STEADY = 4'b0111;
  localparam int unsigned COUNT_W = $clog2(STOP_PULSES + 1);

  logic             wso;
  logic             core_in;
  logic             func_out;
  logic [      1:0] core_cell2;
  logic [CELLS-1:0] pins;
  logic [CELLS-1:0] updates;
  logic             first_q = 1'b1;
  `FV_FAILURE_COUNT
  logic [        3:0] wir_shift_q;
  logic [        3:0] instr_q;
  logic [        3:0] decoded;
  logic               wir_update;
  logic               boundary;
  logic               wbr_update;
  logic [COUNT_W-1:0] moved_q;
  logic               settled;
  logic               quiet_q;
  logic               shifted_q;
  logic [  CELLS-1:0] pins_q;
  logic [  CELLS-1:0] updates_q;
  logic [  CELLS-1:0] watched_q;

  // Tie test mode low, because every property here is one of functional mode
  ctm_wrapper #(
      .NUM_IN     (1),
      .NUM_OUT    (1),
      .NUM_CELL2  (2),
      .SAFE_IN    (SAFE[0]),
      .SAFE_OUT   (SAFE[1]),
      .SAFE_CELL2 (SAFE[3:2]),
      .CLOCK_CELL2(2'b10),
      .STOP_PULSES(STOP_PULSES)
  ) u_dut (
      .wrck_i       (wrck_i),
      .wrstn_i      (rst_ni),
      .test_mode_i  (1'b0),
      .select_wir_i (select_wir_i),
      .shift_wr_i   (shift_wr_i),
      .capture_wr_i (capture_wr_i),
      .update_wr_i  (update_wr_i),
      .transfer_dr_i(transfer_dr_i),
      .wsi_i        (wsi_i),
      .wso_o        (wso),
      .func_in_i    (func_in_i),
      .core_in_o    (core_in),
      .core_out_i   (core_out_i),
      .func_out_o   (func_out),
      .func_cell2_i ({func_clk_i, func_mode_i}),
      .core_cell2_o (core_cell2)
  );

  assign pins = {core_cell2, func_out, core_in};
  assign updates = {
    u_dut.g_cell2[1].u_cell.update_q,
    u_dut.g_cell2[0].u_cell.update_q,
    u_dut.g_out[0].u_cell.update_q,
    u_dut.g_in[0].u_cell.update_q
  };

  // Start in reset
  always_ff @(posedge wrck_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Follow the instruction as the interface specification decodes it
  always_comb begin
    case (wir_shift_q)
      4'h1, 4'h2, 4'h3, 4'h4: decoded = wir_shift_q;
      default: decoded = 4'h0;
    endcase
  end

  assign wir_update = select_wir_i && update_wr_i && !shift_wr_i;
  assign boundary   = instr_q == 4'h1 || instr_q == 4'h2;
  assign wbr_update = !select_wir_i && boundary && update_wr_i && !shift_wr_i;

  always_ff @(posedge wrck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wir_shift_q <= 4'h0;
      instr_q     <= 4'h0;
    end else if (select_wir_i && shift_wr_i) begin
      wir_shift_q <= {wsi_i, wir_shift_q[3:1]};
    end else if (select_wir_i) begin
      if (capture_wr_i) wir_shift_q <= instr_q;
      if (update_wr_i) instr_q <= decoded;
    end
  end

  // Count the pulses that the clock pin may take to leave its functional clock
  always_ff @(posedge wrck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_q <= '0;
    end else if (wir_update && instr_q == 4'h0) begin
      moved_q <= '0;
    end else if (!select_wir_i && !update_wr_i && moved_q != COUNT_W'(STOP_PULSES)) begin
      moved_q <= moved_q + COUNT_W'(1);
    end
  end

  assign settled = instr_q != 4'h0 && moved_q == COUNT_W'(STOP_PULSES);

  // Record the pins and update flops at every WRCK edge that updates neither the WIR nor the WBR
  always_ff @(posedge wrck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q   <= 1'b0;
      shifted_q <= 1'b0;
      pins_q    <= '0;
      updates_q <= '0;
      watched_q <= '0;
    end else begin
      quiet_q   <= instr_q != 4'h0 && !wir_update && !wbr_update;
      shifted_q <= shift_wr_i;
      pins_q    <= pins;
      updates_q <= updates;
      watched_q <= STEADY | (settled ? 4'b1000 : 4'b0000);
    end
  end

  // Check the safe values under WS_SAFE, on the clock pin once it has left its clock
  safe_values :
  assert property (@(posedge check_clk_i) disable iff (!rst_ni)
    instr_q != 4'h3 || (pins & STEADY) == (SAFE & STEADY))
    `FV_FAIL
  clock_pin_safe :
  assert property (@(posedge check_clk_i) disable iff (!rst_ni)
    !(instr_q == 4'h3 && settled) || pins[CLOCK] == SAFE[CLOCK])
    `FV_FAIL

  // Check that the pins hold through shift, capture and transfer, including WS_CLAMP's update
  pins_held :
  assert property (@(posedge check_clk_i) disable iff (!rst_ni)
    !quiet_q || (pins & watched_q) == (pins_q & watched_q))
    `FV_FAIL
  clamp_follows_update :
  assert property (@(posedge check_clk_i) disable iff (!rst_ni)
    instr_q != 4'h4 || (pins & STEADY) == (updates & STEADY))
    `FV_FAIL

  clock_pin_update :
  assert property (@(posedge check_clk_i) disable iff (!rst_ni)
    !(settled && instr_q != 4'h3) || pins[CLOCK] == updates[CLOCK])
    `FV_FAIL

  // Check that no update flop moves at an edge with ShiftWR high
  updates_held_in_shift :
  assert property (@(posedge check_clk_i) disable iff (!rst_ni) !shifted_q || updates == updates_q)
    `FV_FAIL

  // Cover shifts on every held instruction and a transfer with the clock pin settled
  safe_shift_settled :
  cover property (@(posedge check_clk_i) disable iff (!rst_ni)
    instr_q == 4'h3 && settled && shift_wr_i && func_clk_i);
  clamp_shift_settled :
  cover property (@(posedge check_clk_i) disable iff (!rst_ni)
    instr_q == 4'h4 && settled && quiet_q && shifted_q && pins_q[CLOCK]);
  transfer_held :
  cover property (@(posedge check_clk_i) disable iff (!rst_ni)
    boundary && settled && quiet_q && transfer_dr_i && pins[CLOCK]);

endmodule
