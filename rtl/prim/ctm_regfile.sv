// Register file with gated rows

`include "ctm_assert.svh"

module ctm_regfile #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              test_enable_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] write_addr_i,
    input  logic [ WIDTH-1:0] write_data_i,
    input  logic [ADDR_W-1:0] read_addr_i,
    output logic [ WIDTH-1:0] read_data_o
);

  logic [DEPTH-1:0]            row_write;
  logic [DEPTH-1:0][WIDTH-1:0] row_data;

  // Decode the written row
  always_comb begin
    row_write = '0;
    row_write[write_addr_i] = write_i;
  end

  for (genvar row = 0; row < DEPTH; row++) begin : g_row
    logic             row_clk;
    logic [WIDTH-1:0] row_q;

    // Clock the row only when it is written
    ctm_clock_gate u_gate (
        .clk_i        (clk_i),
        .enable_i     (row_write[row]),
        .test_enable_i(test_enable_i),
        .clk_o        (row_clk)
    );

    // The write data comes from flops on clk_i. The gated edge falls in the same time step as
    // their clock edge, so the row takes the data before those flops update.
    always_ff @(posedge row_clk) begin
      row_q <= write_data_i;
    end

    assign row_data[row] = row_q;

    // Check each row out of reset, which is the only use of rst_ni. The checks read row_data
    // because Verilator mixes up $past of a variable declared inside a generate loop across its
    // iterations, which fails correct rows.
    `CTM_ASSERT(row_takes_write, clk_i, rst_ni,
                row_write[row] |=> row_data[row] == $past(write_data_i))
    `CTM_ASSERT(row_holds, clk_i, rst_ni,
                !row_write[row] && !test_enable_i |=> $stable(row_data[row]))
    `CTM_ASSERT(row_clocked_in_test, clk_i, rst_ni,
                test_enable_i |=> row_data[row] == $past(write_data_i))
  end

  // Read by address
  assign read_data_o = row_data[read_addr_i];

  // Checks
  `CTM_ASSERT_INIT(depth_at_least_two, DEPTH >= 2)

endmodule
