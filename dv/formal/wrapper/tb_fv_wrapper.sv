// Core wrapper hold property testbench

`timescale 1ns / 1ps

module tb_fv_wrapper;

  localparam int unsigned ROUND_CYCLES = 20000;
  localparam int unsigned RESET_PERMILLE = 2;
  localparam int unsigned REPORT_CYCLES = 10000;

  logic        check_clk = 1'b0;
  logic        wrck = 1'b0;
  logic        func_clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        select_wir = 1'b0;
  logic        shift_wr = 1'b0;
  logic        capture_wr = 1'b0;
  logic        update_wr = 1'b0;
  logic        transfer_dr = 1'b0;
  logic        wsi = 1'b0;
  logic        func_in = 1'b0;
  logic        core_out = 1'b0;
  logic        func_mode = 1'b0;

  bit          func_run = 1'b0;
  int unsigned func_half_ns = 3;
  int unsigned rng_state = 32'h5EED_F00D;
  int unsigned settled_shifts;
  int          passed = 0;
  int          failed = 0;

  // Sample between the WRCK and functional clock edges, which fall on whole nanoseconds
  initial begin
    #0.25;
    forever #0.5 check_clk = !check_clk;
  end

  always #5 wrck = !wrck;

  always begin
    if (func_run) begin
      #(func_half_ns);
      func_clk = !func_clk;
    end else begin
      #1;
    end
  end

  // Check the shortest and the default stop count
  fv_wrapper #(
      .STOP_PULSES(4)
  ) u_short (
      .check_clk_i  (check_clk),
      .wrck_i       (wrck),
      .func_clk_i   (func_clk),
      .rst_ni       (rst_n),
      .select_wir_i (select_wir),
      .shift_wr_i   (shift_wr),
      .capture_wr_i (capture_wr),
      .update_wr_i  (update_wr),
      .transfer_dr_i(transfer_dr),
      .wsi_i        (wsi),
      .func_in_i    (func_in),
      .core_out_i   (core_out),
      .func_mode_i  (func_mode)
  );

  fv_wrapper #(
      .STOP_PULSES(16)
  ) u_default (
      .check_clk_i  (check_clk),
      .wrck_i       (wrck),
      .func_clk_i   (func_clk),
      .rst_ni       (rst_n),
      .select_wir_i (select_wir),
      .shift_wr_i   (shift_wr),
      .capture_wr_i (capture_wr),
      .update_wr_i  (update_wr),
      .transfer_dr_i(transfer_dr),
      .wsi_i        (wsi),
      .func_in_i    (func_in),
      .core_out_i   (core_out),
      .func_mode_i  (func_mode)
  );

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  // Count shifts under WS_SAFE or WS_CLAMP with the clock pin settled
  always @(posedge wrck) begin
    if (rst_n && shift_wr && u_short.settled && u_short.instr_q inside {4'h3, 4'h4}) begin
      settled_shifts++;
    end
  end

  // Drive random serial controls and pins between WRCK edges, with rare resets
  task automatic run_round(input string name, input bit running, input int unsigned max_half);
    int unsigned failures_before = u_short.failures + u_default.failures;
    int unsigned failures;
    settled_shifts = 0;
    for (int unsigned n = 0; n < ROUND_CYCLES; n++) begin
      @(negedge wrck);
      select_wir = rand32() % 100 < 30;
      shift_wr = rand32() % 100 < 50;
      capture_wr = rand32() % 100 < 15;
      update_wr = rand32() % 100 < 15;
      transfer_dr = rand32() % 100 < 15;
      wsi = rand32() % 2 == 1;
      func_in = rand32() % 2 == 1;
      core_out = rand32() % 2 == 1;
      func_mode = rand32() % 2 == 1;
      if (rand32() % 64 == 0) begin
        func_half_ns = 1 + rand32() % max_half;
        func_run = running || rand32() % 4 != 0;
      end
      if (rand32() % 1000 < RESET_PERMILLE) begin
        #2 rst_n = 1'b0;
        #4 rst_n = 1'b1;
      end
      if (n % REPORT_CYCLES == REPORT_CYCLES - 1) begin
        $display("[fv_wrapper] %s: %0d cycles", name, n + 1);
      end
    end
    failures = u_short.failures + u_default.failures - failures_before;
    if (failures == 0 && settled_shifts > 0) begin
      passed++;
    end else begin
      failed++;
    end
    $display("[fv_wrapper] %s: %0d settled shifts under WS_SAFE or WS_CLAMP, %0d property failures",
             name, settled_shifts, failures);
  endtask

  initial begin
    // Assert the reset with a falling edge
    // A reset held low from time 0 has no edge, so the flops on the stopped functional clock would
    // keep their random start. The harness assumes reset up to the first WRCK edge, so the checks
    // are off until the reset has fallen.
    $assertoff;
    #1 rst_n = 1'b0;
    $asserton;
    #11 rst_n = 1'b1;

    // Run a fast, a slow and a stopping functional clock
    run_round("fast clock", 1'b1, 3);
    run_round("slow clock", 1'b1, 40);
    run_round("stopping clock", 1'b0, 12);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
