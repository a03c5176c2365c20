// Tester port egress miter

`define SAME(name) assert (u_original.name == u_mutant.name);

module ctm_tp_egress_miter
  import ctm_pkg::*;
(
    input logic  net_clk_i,
    input logic  net_rst_ni,
    input logic  in_valid_i,
    input word_t in_data_i,
    input logic  in_last_i,
    input logic  tp_clk_i,
    input logic  tp_rst_ni
);

  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned ADDR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;

  typedef struct packed {
    logic        in_ready;
    logic        tp_out_valid;
    tp_word_t    tp_out_data;
    logic [15:0] lost_count;
  } outputs_t;

  outputs_t               original;
  outputs_t               mutant;
  logic                   started_q = 1'b0;
  logic     [PTR_W-1:0]   write_bin;
  logic     [PTR_W-1:0]   read_bin;
  logic     [PTR_W-1:0]   write_meta_in_read;
  logic     [PTR_W-1:0]   write_sync_in_read;
  logic     [PTR_W-1:0]   read_meta_in_write;
  logic     [PTR_W-1:0]   read_sync_in_write;
  logic     [PTR_W-1:0]   stored;
  logic     [ADDR_W-1:0]  read_row;

  function automatic logic [PTR_W-1:0] gray_to_bin(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    for (int i = PTR_W - 1; i >= 0; i--) begin
      bin[i] = (i == PTR_W - 1) ? gray[i] : bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  function automatic logic [PTR_W-1:0] bin_to_gray(input logic [PTR_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  ctm_tp_egress u_original (
      .test_mode_i   (1'b0),
      .net_clk_i     (net_clk_i),
      .net_rst_ni    (net_rst_ni),
      .in_valid_i    (in_valid_i),
      .in_data_i     (in_data_i),
      .in_last_i     (in_last_i),
      .in_ready_o    (original.in_ready),
      .tp_clk_i      (tp_clk_i),
      .tp_rst_ni     (tp_rst_ni),
      .tp_out_valid_o(original.tp_out_valid),
      .tp_out_data_o (original.tp_out_data),
      .lost_count_o  (original.lost_count)
  );

  ctm_tp_egress_mutant u_mutant (
      .test_mode_i   (1'b0),
      .net_clk_i     (net_clk_i),
      .net_rst_ni    (net_rst_ni),
      .in_valid_i    (in_valid_i),
      .in_data_i     (in_data_i),
      .in_last_i     (in_last_i),
      .in_ready_o    (mutant.in_ready),
      .tp_clk_i      (tp_clk_i),
      .tp_rst_ni     (tp_rst_ni),
      .tp_out_valid_o(mutant.tp_out_valid),
      .tp_out_data_o (mutant.tp_out_data),
      .lost_count_o  (mutant.lost_count)
  );

  // Start both copies in reset. Flops without a reset power up free and apart.
  always @(posedge net_clk_i) begin
    started_q <= 1'b1;
  end

  always @* begin
    if (!started_q) begin
      assume (!net_rst_ni && !tp_rst_ni);
    end
  end

  // Compare every output and every FIFO write
  always @* begin
    if (started_q) begin
      assert (original == mutant);
      `SAME(write_valid)
      if (u_original.write_valid) begin
        `SAME(write_entry)
      end
    end
  end

  // Every flop with a reset is equal in both copies. The pairing register may differ while no low
  // half is held, and the holding register while it holds nothing.
  always @* begin
    if (started_q) begin
      `SAME(low_valid_q)
      `SAME(open_q)
      `SAME(discard_q)
      `SAME(write_room_q)
      `SAME(write_up_seen_q)
      `SAME(pushed_lasts_q)
      `SAME(lost_q)
      `SAME(hold_valid_q)
      `SAME(tp_out_valid_q)
      `SAME(tp_out_data_q)
      `SAME(tp_out_last_q)
      `SAME(delivered_gray_q)
      `SAME(u_write_up_sync.meta_q)
      `SAME(u_write_up_sync.sync_q)
      `SAME(u_tp_net_reset_sync.meta_q)
      `SAME(u_tp_net_reset_sync.sync_q)
      `SAME(u_delivered_sync.meta_q)
      `SAME(u_delivered_sync.sync_q)
      `SAME(u_fifo.wr_bin_q)
      `SAME(u_fifo.wr_gray_q)
      `SAME(u_fifo.rd_bin_q)
      `SAME(u_fifo.rd_gray_q)
      `SAME(u_fifo.u_wr_reset_sync.meta_q)
      `SAME(u_fifo.u_wr_reset_sync.sync_q)
      `SAME(u_fifo.u_rd_reset_sync.meta_q)
      `SAME(u_fifo.u_rd_reset_sync.sync_q)
      `SAME(u_fifo.u_rd_ptr_sync.meta_q)
      `SAME(u_fifo.u_rd_ptr_sync.sync_q)
      `SAME(u_fifo.u_wr_ptr_sync.meta_q)
      `SAME(u_fifo.u_wr_ptr_sync.sync_q)
      if (u_original.low_valid_q) begin
        `SAME(low_q)
      end
      if (u_original.hold_valid_q) begin
        `SAME(hold_entry_q)
      end
    end
  end

  // Unpack the FIFO pointers of the original copy
  assign write_bin          = u_original.u_fifo.wr_bin_q;
  assign read_bin           = u_original.u_fifo.rd_bin_q;
  assign write_meta_in_read = gray_to_bin(u_original.u_fifo.u_wr_ptr_sync.meta_q);
  assign write_sync_in_read = gray_to_bin(u_original.u_fifo.u_wr_ptr_sync.sync_q);
  assign read_meta_in_write = gray_to_bin(u_original.u_fifo.u_rd_ptr_sync.meta_q);
  assign read_sync_in_write = gray_to_bin(u_original.u_fifo.u_rd_ptr_sync.sync_q);
  assign stored             = write_bin - read_bin;
  assign read_row           = read_bin[ADDR_W-1:0];

  // Each synchronized copy of a pointer lags it and leads the other side's pointer, and at most
  // the FIFO depth is stored
  always @* begin
    if (started_q) begin
      assert (u_original.u_fifo.wr_gray_q == bin_to_gray(write_bin));
      assert (u_original.u_fifo.rd_gray_q == bin_to_gray(read_bin));
      assert (write_sync_in_read - read_bin <= write_meta_in_read - read_bin);
      assert (write_meta_in_read - read_bin <= stored);
      assert (read_meta_in_write - read_sync_in_write <= read_bin - read_sync_in_write);
      assert (read_bin - read_sync_in_write <= write_bin - read_sync_in_write);
      assert (write_bin - read_sync_in_write <= PTR_W'(FIFO_DEPTH));
    end
  end

  // Both sides enter reset together, and a side that is still in reset holds the other side's
  // view of it at zero
  always @* begin
    if (started_q) begin
      if (u_original.u_fifo.u_wr_reset_sync.sync_q) begin
        assert (u_original.u_fifo.u_wr_reset_sync.meta_q);
      end
      if (u_original.u_fifo.u_rd_reset_sync.sync_q) begin
        assert (u_original.u_fifo.u_rd_reset_sync.meta_q);
      end
      if (!u_original.u_fifo.wr_side_rst_n) begin
        assert (read_bin == '0 && write_sync_in_read == '0 && write_meta_in_read == '0);
      end
      if (!u_original.u_fifo.rd_side_rst_n) begin
        assert (read_sync_in_write == '0 && read_meta_in_write == '0);
      end
    end
  end

  // Rows that hold stored entries are equal in both copies. Rows outside the stored range and the
  // clock gate latches power up free, and each latch is equal while its clock is low.
  for (genvar row = 0; row < FIFO_DEPTH; row++) begin : g_row
    logic [ADDR_W-1:0] offset;

    assign offset = ADDR_W'(row) - read_row;

    always @* begin
      if (started_q) begin
        if ({1'b0, offset} < stored) begin
          `SAME(u_fifo.u_fifo_mem.row_data[row])
        end
        if (!net_clk_i) begin
          `SAME(u_fifo.u_fifo_mem.g_row[row].u_gate.enable_latched)
        end
      end
    end
  end

endmodule
