// Asynchronous FIFO

`include "ctm_assert.svh"

module ctm_async_fifo #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W  = ADDR_W + 1
) (
    input logic test_mode_i,

    input  logic             wr_clk_i,
    input  logic             wr_rst_ni,
    input  logic             wr_valid_i,
    input  logic [WIDTH-1:0] wr_data_i,
    output logic             wr_ready_o,
    output logic [PTR_W-1:0] wr_free_o,
    output logic             wr_up_o,

    input  logic             rd_clk_i,
    input  logic             rd_rst_ni,
    output logic             rd_valid_o,
    output logic [WIDTH-1:0] rd_data_o,
    input  logic             rd_ready_i,
    output logic [PTR_W-1:0] rd_fill_o,
    output logic             rd_up_o
);

  logic             wr_side_rst_n;
  logic             rd_side_rst_n;
  logic             both_rst_n;

  logic [PTR_W-1:0] wr_bin_q;
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] rd_bin_q;
  logic [PTR_W-1:0] rd_gray_q;
  logic [PTR_W-1:0] rd_gray_in_wr;
  logic [PTR_W-1:0] wr_gray_in_rd;
  logic [PTR_W-1:0] rd_bin_in_wr;
  logic [PTR_W-1:0] wr_bin_in_rd;
  logic [PTR_W-1:0] wr_bin_d;
  logic [PTR_W-1:0] rd_bin_d;
  logic             wr_push;
  logic             rd_pop;

  function automatic logic [PTR_W-1:0] bin_to_gray(input logic [PTR_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] gray_to_bin(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    for (int i = PTR_W - 1; i >= 0; i--) begin
      bin[i] = (i == PTR_W - 1) ? gray[i] : bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // Hold both sides in reset while either side is
  assign both_rst_n = wr_rst_ni && rd_rst_ni;

  ctm_reset_sync u_wr_reset_sync (
      .clk_i      (wr_clk_i),
      .rst_ni     (both_rst_n),
      .test_mode_i(test_mode_i),
      .rst_no     (wr_side_rst_n)
  );

  ctm_reset_sync u_rd_reset_sync (
      .clk_i      (rd_clk_i),
      .rst_ni     (both_rst_n),
      .test_mode_i(test_mode_i),
      .rst_no     (rd_side_rst_n)
  );

  assign wr_up_o  = wr_side_rst_n;
  assign rd_up_o  = rd_side_rst_n;

  // Write side
  assign wr_push  = wr_valid_i && wr_ready_o;
  assign wr_bin_d = wr_bin_q + PTR_W'(wr_push);

  always_ff @(posedge wr_clk_i or negedge wr_side_rst_n) begin
    if (!wr_side_rst_n) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else begin
      wr_bin_q  <= wr_bin_d;
      wr_gray_q <= bin_to_gray(wr_bin_d);
    end
  end

  // Storage rows, written on the write clock and read by the read pointer
  ctm_regfile #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo_mem (
      .clk_i        (wr_clk_i),
      .rst_ni       (wr_side_rst_n),
      .test_enable_i(test_mode_i),
      .write_i      (wr_push),
      .write_addr_i (wr_bin_q[ADDR_W-1:0]),
      .write_data_i (wr_data_i),
      .read_addr_i  (rd_bin_q[ADDR_W-1:0]),
      .read_data_o  (rd_data_o)
  );

  ctm_sync #(
      .WIDTH(PTR_W)
  ) u_rd_ptr_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_side_rst_n),
      .d_i   (rd_gray_q),
      .q_o   (rd_gray_in_wr)
  );

  assign rd_bin_in_wr = gray_to_bin(rd_gray_in_wr);
  assign wr_free_o = PTR_W'(DEPTH) - (wr_bin_q - rd_bin_in_wr);
  assign wr_ready_o = wr_side_rst_n && (wr_free_o != '0);

  // Read side
  assign rd_pop = rd_valid_o && rd_ready_i;
  assign rd_bin_d = rd_bin_q + PTR_W'(rd_pop);

  always_ff @(posedge rd_clk_i or negedge rd_side_rst_n) begin
    if (!rd_side_rst_n) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_bin_q  <= rd_bin_d;
      rd_gray_q <= bin_to_gray(rd_bin_d);
    end
  end

  ctm_sync #(
      .WIDTH(PTR_W)
  ) u_wr_ptr_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_side_rst_n),
      .d_i   (wr_gray_q),
      .q_o   (wr_gray_in_rd)
  );

  assign wr_bin_in_rd = gray_to_bin(wr_gray_in_rd);
  assign rd_fill_o = wr_bin_in_rd - rd_bin_q;
  assign rd_valid_o = rd_side_rst_n && (rd_fill_o != '0);

  // Checks
  `CTM_ASSERT_INIT(depth_power_of_two, (DEPTH >= 4) && ((DEPTH & (DEPTH - 1)) == 0))
  `CTM_ASSERT(free_in_range, wr_clk_i, wr_side_rst_n, wr_free_o <= PTR_W'(DEPTH))
  `CTM_ASSERT(fill_in_range, rd_clk_i, rd_side_rst_n, rd_fill_o <= PTR_W'(DEPTH))
  `CTM_ASSERT(gray_one_bit_wr, wr_clk_i, wr_side_rst_n, $onehot0(wr_gray_q ^ $past(wr_gray_q)))
  `CTM_ASSERT(gray_one_bit_rd, rd_clk_i, rd_side_rst_n, $onehot0(rd_gray_q ^ $past(rd_gray_q)))
  `CTM_ASSERT(read_data_stable, rd_clk_i, rd_side_rst_n,
              rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(rd_data_o))

  // Refuse every transfer while a side is in reset. Check against the synchronized resets, because
  // a pin reset that starts low in a simulation from random state never clears the synchronizers.
  `CTM_ASSERT_ASYNC(no_push_in_reset, wr_clk_i, !wr_side_rst_n |-> !wr_ready_o && !wr_up_o)
  `CTM_ASSERT_ASYNC(no_pop_in_reset, rd_clk_i, !rd_side_rst_n |-> !rd_valid_o && !rd_up_o)

endmodule
