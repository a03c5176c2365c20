// Wrapped core model with its pin monitor

module ctm_tb_wrapped_core #(
    parameter bit LIFO = 1'b0,
    parameter int unsigned FUNC_CLOCK_PS = 0
) (
    input  logic        core_clk_i,
    input  logic        core_rst_ni,
    input  logic        test_mode_i,
    input  logic        check_i,
    input  logic        wrck_i,
    input  logic        wrstn_i,
    input  logic        select_wir_i,
    input  logic        shift_wr_i,
    input  logic        capture_wr_i,
    input  logic        update_wr_i,
    input  logic        transfer_dr_i,
    input  logic        wsi_i,
    output logic        wso_o,
    output int unsigned errors_o,
    output int unsigned held_o
);
  timeunit 1ps; timeprecision 1ps;

  // Give the wrapper's asynchronous reset one falling edge at power-on. Its flops start random,
  // and wrstn_o can start low without an edge, which the simulator would not treat as a reset.
  logic wrapper_power_on;
  logic wrapper_follow;
  logic wrapper_rst_n;
  initial begin
    wrapper_power_on = 1'b1;
    wrapper_follow   = 1'b0;
    #1 wrapper_power_on = 1'b0;
    wait (core_rst_ni === 1'b0);
    wait (core_rst_ni === 1'b1);
    wrapper_follow = 1'b1;
  end
  assign wrapper_rst_n = wrapper_follow ? wrstn_i : wrapper_power_on;

  // Port counts and values of the core kind
  localparam int unsigned NumIn = LIFO ? ctm_env_pkg::LifoIn : ctm_env_pkg::RegIn;
  localparam int unsigned NumOut = LIFO ? ctm_env_pkg::LifoOut : ctm_env_pkg::RegOut;
  localparam bit [NumIn-1:0] SafeIn =
      LIFO ? NumIn'(ctm_env_pkg::LifoSafeIn) : NumIn'(ctm_env_pkg::RegSafeIn);
  localparam bit [NumOut-1:0] SafeOut =
      LIFO ? NumOut'(ctm_env_pkg::LifoSafeOut) : NumOut'(ctm_env_pkg::RegSafeOut);
  localparam bit [NumIn-1:0] LifoFunc =
      FUNC_CLOCK_PS != 0 ? NumIn'(ctm_env_pkg::LifoFuncInStill) : NumIn'(ctm_env_pkg::LifoFuncIn);
  localparam bit [NumIn-1:0] FuncIn = LIFO ? LifoFunc : NumIn'(ctm_env_pkg::RegFuncIn);

  logic [ NumIn-1:0] core_in;
  logic [NumOut-1:0] core_out;
  logic [NumOut-1:0] func_out;
  logic [       0:0] core_clock;
  logic              func_clock;

  // Run the functional clock of the clock pin at a random phase, or tie it low. It starts high
  // and falls at 1 ps like the other clocks, so a clock gate latch that starts random opens once.
  if (FUNC_CLOCK_PS != 0) begin : g_func_clock
    initial begin
      int unsigned phase_ps;
      func_clock = 1'b1;
      #1 func_clock = 1'b0;
      phase_ps = $urandom % FUNC_CLOCK_PS;
      if (phase_ps != 0) #(phase_ps);
      forever begin
        #(FUNC_CLOCK_PS / 2) func_clock = 1'b1;
        #(FUNC_CLOCK_PS - FUNC_CLOCK_PS / 2) func_clock = 1'b0;
      end
    end
  end else begin : g_func_tied
    assign func_clock = 1'b0;
  end

  ctm_wrapper #(
      .NUM_IN     (NumIn),
      .NUM_OUT    (NumOut),
      .NUM_CELL2  (1),
      .SAFE_IN    (SafeIn),
      .SAFE_OUT   (SafeOut),
      .SAFE_CELL2 (1'b0),
      .CLOCK_CELL2(LIFO)
  ) u_wrapper (
      .wrck_i       (wrck_i),
      .wrstn_i      (wrapper_rst_n),
      .test_mode_i  (test_mode_i),
      .select_wir_i (select_wir_i),
      .shift_wr_i   (shift_wr_i),
      .capture_wr_i (capture_wr_i),
      .update_wr_i  (update_wr_i),
      .transfer_dr_i(transfer_dr_i),
      .wsi_i        (wsi_i),
      .wso_o        (wso_o),
      .func_in_i    (FuncIn),
      .core_in_o    (core_in),
      .core_out_i   (core_out),
      .func_out_o   (func_out),
      .func_cell2_i (func_clock),
      .core_cell2_o (core_clock)
  );

  // LIFO core
  if (LIFO) begin : g_lifo
    ctm_lifo_model #(
        .DEPTH(ctm_env_pkg::LifoDepth)
    ) u_core (
        .clk_i  (core_clock[0]),
        .rst_ni (core_rst_ni),
        .data_i (core_in[7:0]),
        .push_i (core_in[8]),
        .pop_i  (core_in[9]),
        .data_o (core_out[7:0]),
        .full_o (core_out[8]),
        .empty_o(core_out[9])
    );

    // Registered core
  end else begin : g_reg
    ctm_reg_core_model #(
        .MIX(ctm_env_pkg::RegMix)
    ) u_core (
        .clk_i (core_clock[0]),
        .rst_ni(core_rst_ni),
        .data_i(core_in),
        .data_o(core_out)
    );
  end

  ctm_wrap_monitor #(
      .NUM_IN      (NumIn),
      .NUM_OUT     (NumOut),
      .NUM_CELL2   (1),
      .SAFE_IN     (SafeIn),
      .SAFE_OUT    (SafeOut),
      .SAFE_CELL2  (1'b0),
      .FUNC_HALF_PS(FUNC_CLOCK_PS / 2),
      .CLOCK_PIN   (LIFO)
  ) u_monitor (
      .core_clk_i   (core_clk_i),
      .check_i      (check_i),
      .wrck_i       (wrck_i),
      .wrstn_i      (wrapper_rst_n),
      .select_wir_i (select_wir_i),
      .shift_wr_i   (shift_wr_i),
      .capture_wr_i (capture_wr_i),
      .update_wr_i  (update_wr_i),
      .transfer_dr_i(transfer_dr_i),
      .wsi_i        (wsi_i),
      .wso_i        (wso_o),
      .func_in_i    (FuncIn),
      .core_in_i    (core_in),
      .core_out_i   (core_out),
      .func_out_i   (func_out),
      .func_cell2_i (func_clock),
      .core_cell2_i (core_clock),
      .errors_o     (errors_o),
      .held_o       (held_o)
  );
endmodule
