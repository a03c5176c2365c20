// Async FIFO property testbench

`timescale 1ns / 1ps

module tb_fv_async_fifo;

  localparam int unsigned WIDTH = 8;
  localparam int unsigned ROUND_CYCLES = 2000;
  localparam int unsigned RESET_ROUNDS = 16;

  logic             wr_clk = 1'b0;
  logic             rd_clk = 1'b0;
  real              wr_half = 1.7;
  real              rd_half = 1.1;

  logic             wr_rst_n;
  logic             rd_rst_n;
  logic             wr_valid;
  logic [WIDTH-1:0] wr_data;
  logic             rd_ready;
  logic             mark;
  int               valid_percent;
  int               ready_percent;

  always #(wr_half) wr_clk = !wr_clk;
  always #(rd_half) rd_clk = !rd_clk;

  // Build the formal size and the ingress size
  fv_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(4)
  ) u_depth4 (
      .wr_clk_i  (wr_clk),
      .rd_clk_i  (rd_clk),
      .wr_rst_ni (wr_rst_n),
      .rd_rst_ni (rd_rst_n),
      .wr_valid_i(wr_valid),
      .wr_data_i (wr_data),
      .rd_ready_i(rd_ready),
      .mark_i    (mark)
  );

  fv_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(16)
  ) u_depth16 (
      .wr_clk_i  (wr_clk),
      .rd_clk_i  (rd_clk),
      .wr_rst_ni (wr_rst_n),
      .rd_rst_ni (rd_rst_n),
      .wr_valid_i(wr_valid),
      .wr_data_i (wr_data),
      .rd_ready_i(rd_ready),
      .mark_i    (mark)
  );

  // Drive random traffic on each side
  always @(posedge wr_clk) begin
    wr_valid <= ($urandom_range(99) < valid_percent);
    wr_data  <= WIDTH'($urandom);
    mark     <= ($urandom_range(7) == 0);
  end

  always @(posedge rd_clk) begin
    rd_ready <= ($urandom_range(99) < ready_percent);
  end

  // Count the transfers of the deep instance
  int unsigned pushes;
  int unsigned pops;

  always @(posedge wr_clk) begin
    if (u_depth16.push) begin
      pushes++;
    end
  end

  always @(posedge rd_clk) begin
    if (u_depth16.pop) begin
      pops++;
    end
  end

  // Report harness failures and traffic
  function automatic int unsigned property_failures();
    return u_depth4.failures + u_depth16.failures;
  endfunction

  function automatic string round_counts();
    return $sformatf("%0d writes, %0d reads", pushes, pops);
  endfunction

  `include "fv_rounds.svh"

  task automatic run_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge wr_clk);
  endtask

  initial begin
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    wr_valid = 1'b0;
    wr_data = '0;
    rd_ready = 1'b0;
    mark = 1'b0;

    // Release both sides and stream with the write clock slower
    valid_percent = 70;
    ready_percent = 60;
    run_cycles(4);
    wr_rst_n = 1'b1;
    rd_rst_n = 1'b1;
    run_cycles(ROUND_CYCLES);
    finish_round("write clock slower");

    // Stream with the read clock slower, so the queue fills
    wr_half = 0.9;
    rd_half = 2.3;
    valid_percent = 90;
    ready_percent = 40;
    run_cycles(ROUND_CYCLES);
    finish_round("read clock slower");

    // Reset one side at a time in mid-traffic
    wr_half = 1.3;
    rd_half = 1.45;
    valid_percent = 80;
    ready_percent = 80;
    for (int round = 0; round < RESET_ROUNDS; round++) begin
      run_cycles($urandom_range(40, 10));
      if (round % 2 == 0) begin
        wr_rst_n = 1'b0;
        #($urandom_range(20, 1) * 0.37);
        wr_rst_n = 1'b1;
      end else begin
        rd_rst_n = 1'b0;
        #($urandom_range(20, 1) * 0.41);
        rd_rst_n = 1'b1;
      end
    end
    run_cycles(100);
    finish_round("resets in mid-traffic");

    finish_test();
  end

endmodule
