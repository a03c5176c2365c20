// Tester port egress miter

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

  logic            original_ready;
  logic            original_valid;
  tp_word_t        original_data;
  logic     [15:0] original_lost;
  logic            mutant_ready;
  logic            mutant_valid;
  tp_word_t        mutant_data;
  logic     [15:0] mutant_lost;
  logic            started_q = 1'b0;

  ctm_tp_egress u_original (
      .test_mode_i(1'b0),
      .net_clk_i     (net_clk_i),
      .net_rst_ni    (net_rst_ni),
      .in_valid_i    (in_valid_i),
      .in_data_i     (in_data_i),
      .in_last_i     (in_last_i),
      .in_ready_o    (original_ready),
      .tp_clk_i      (tp_clk_i),
      .tp_rst_ni     (tp_rst_ni),
      .tp_out_valid_o(original_valid),
      .tp_out_data_o (original_data),
      .lost_count_o  (original_lost)
  );

  ctm_tp_egress_mutant u_mutant (
      .test_mode_i(1'b0),
      .net_clk_i     (net_clk_i),
      .net_rst_ni    (net_rst_ni),
      .in_valid_i    (in_valid_i),
      .in_data_i     (in_data_i),
      .in_last_i     (in_last_i),
      .in_ready_o    (mutant_ready),
      .tp_clk_i      (tp_clk_i),
      .tp_rst_ni     (tp_rst_ni),
      .tp_out_valid_o(mutant_valid),
      .tp_out_data_o (mutant_data),
      .lost_count_o  (mutant_lost)
  );

  // Start both copies in reset
  always @(posedge net_clk_i) begin
    started_q <= 1'b1;
  end

  always @* begin
    if (!started_q) begin
      assume (!net_rst_ni && !tp_rst_ni);
    end
  end

  // Compare the network-side outputs and every FIFO write. The tester side of both copies is
  // the same logic fed by these writes, and it never presents an entry that was not written.
  always @* begin
    if (started_q) begin
      assert (original_ready == mutant_ready);
      assert (original_lost == mutant_lost);
      assert (u_original.write_valid == u_mutant.write_valid);
      if (u_original.write_valid) begin
        assert (u_original.write_entry == u_mutant.write_entry);
      end
    end
  end

endmodule
