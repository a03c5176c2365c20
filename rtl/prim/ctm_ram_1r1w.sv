// One-read one-write RAM

module ctm_ram_1r1w #(
  parameter int unsigned WIDTH = 128,
  parameter int unsigned DEPTH = 256,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              write_i,
  input  logic [ADDR_W-1:0] write_addr_i,
  input  logic [ WIDTH-1:0] write_data_i,
  input  logic              read_i,
  input  logic [ADDR_W-1:0] read_addr_i,
  output logic [ WIDTH-1:0] read_data_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Write port
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      mem_q[write_addr_i] <= write_data_i;
    end
  end

  // Registered read port, old data on a same-address collision
  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_data_o <= mem_q[read_addr_i];
    end
  end

endmodule
