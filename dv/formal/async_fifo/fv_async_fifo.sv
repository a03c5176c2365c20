// Async FIFO properties

`include "fv_check.svh"

module fv_async_fifo #(
    parameter  int unsigned WIDTH   = 2,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = $clog2(DEPTH) + 1,
    localparam int unsigned COUNT_W = PTR_W + 1
) (
    input logic             wr_clk_i,
    input logic             rd_clk_i,
    input logic             wr_rst_ni,
    input logic             rd_rst_ni,
    input logic             wr_valid_i,
    input logic [WIDTH-1:0] wr_data_i,
    input logic             rd_ready_i,
    input logic             mark_i
);

  logic               wr_ready;
  logic [  PTR_W-1:0] wr_free;
  logic               wr_up;
  logic               rd_valid;
  logic [  WIDTH-1:0] rd_data;
  logic [  PTR_W-1:0] rd_fill;
  logic               rd_up;

  logic               flush_n;
  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] pushes_q;
  logic [COUNT_W-1:0] pops_q;
  logic [COUNT_W-1:0] held;
  logic               marked_q;
  logic [COUNT_W-1:0] mark_index_q;
  logic [  WIDTH-1:0] mark_data_q;
  logic               read_back_q;
  logic               mark_at_head;
  logic               first_q = 1'b1;
  `FV_FAILURE_COUNT

  ctm_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .test_mode_i(1'b0),
      .wr_clk_i  (wr_clk_i),
      .wr_rst_ni (wr_rst_ni),
      .wr_valid_i(wr_valid_i),
      .wr_data_i (wr_data_i),
      .wr_ready_o(wr_ready),
      .wr_free_o (wr_free),
      .wr_up_o   (wr_up),
      .rd_clk_i  (rd_clk_i),
      .rd_rst_ni (rd_rst_ni),
      .rd_valid_o(rd_valid),
      .rd_data_o (rd_data),
      .rd_ready_i(rd_ready_i),
      .rd_fill_o (rd_fill),
      .rd_up_o   (rd_up)
  );

  // Start in reset
  always_ff @(posedge wr_clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!wr_rst_ni);
    end
  end

  // Count transfers since the last flush
  assign flush_n = wr_rst_ni && rd_rst_ni;
  assign push = wr_valid_i && wr_ready;
  assign pop = rd_valid && rd_ready_i;
  assign held = pushes_q - pops_q;

  always_ff @(posedge wr_clk_i or negedge flush_n) begin
    if (!flush_n) begin
      pushes_q <= '0;
    end else if (push) begin
      pushes_q <= pushes_q + COUNT_W'(1);
    end
  end

  always_ff @(posedge rd_clk_i or negedge flush_n) begin
    if (!flush_n) begin
      pops_q <= '0;
    end else if (pop) begin
      pops_q <= pops_q + COUNT_W'(1);
    end
  end

  // Mark one written word, chosen by the solver
  always_ff @(posedge wr_clk_i or negedge flush_n) begin
    if (!flush_n) begin
      marked_q     <= 1'b0;
      mark_index_q <= '0;
      mark_data_q  <= '0;
    end else if (push && mark_i && !marked_q) begin
      marked_q     <= 1'b1;
      mark_index_q <= pushes_q;
      mark_data_q  <= wr_data_i;
    end
  end

  // Follow the marked word to its read
  assign mark_at_head = marked_q && !read_back_q && (pops_q == mark_index_q);

  always_ff @(posedge rd_clk_i or negedge flush_n) begin
    if (!flush_n) begin
      read_back_q <= 1'b0;
    end else if (pop && mark_at_head) begin
      read_back_q <= 1'b1;
    end
  end

  // Check order and exactly-once delivery
  read_in_order :
  assert property (@(posedge rd_clk_i) !(pop && mark_at_head) || rd_data == mark_data_q) `FV_FAIL
  no_read_when_empty : assert property (@(posedge rd_clk_i) !pop || held != '0) `FV_FAIL
  no_write_when_full : assert property (@(posedge wr_clk_i)
    !push || held < COUNT_W'(DEPTH)) `FV_FAIL

  // Check that levels never overstate the content
  free_in_range :
  assert property (@(posedge wr_clk_i)
    !wr_up || COUNT_W'(wr_free) + held <= COUNT_W'(DEPTH)) `FV_FAIL
  fill_in_range : assert property (@(posedge rd_clk_i) !rd_up || COUNT_W'(rd_fill) <= held) `FV_FAIL

  // Check that nothing moves in reset
  no_write_in_reset :
  assert property (@(posedge wr_clk_i) !wr_ready || (flush_n && wr_up)) `FV_FAIL
  no_read_in_reset : assert property (@(posedge rd_clk_i) !rd_valid || (flush_n && rd_up)) `FV_FAIL

  // Cover the corner states
  marked_word_read : cover property (@(posedge rd_clk_i) pop && mark_at_head && held == 1);
  full_reached : cover property (@(posedge wr_clk_i) flush_n && held == COUNT_W'(DEPTH));
  write_before_read_up : cover property (@(posedge wr_clk_i) push && !rd_up);

endmodule
