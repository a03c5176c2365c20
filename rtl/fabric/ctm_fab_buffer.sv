// Fabric hop buffer

`include "ctm_assert.svh"

module ctm_fab_buffer #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             test_mode_i,
    input  logic             push_i,
    input  logic [WIDTH-1:0] push_data_i,
    output logic             head_valid_o,
    output logic [WIDTH-1:0] head_o,
    input  logic             pop_i
);

  logic [ ADDR_W-1:0] write_ptr_q;
  logic [ ADDR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               empty;
  logic               store;
  logic               advance;
  logic [  WIDTH-1:0] stored_head;

  // Pass an arriving word straight to the head while the buffer is empty
  assign empty = (count_q == '0);
  assign head_valid_o = !empty || push_i;
  assign head_o = empty ? push_data_i : stored_head;

  // Keep every word that does not leave in its arrival cycle
  assign store = push_i && !(empty && pop_i);
  assign advance = pop_i && !empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (store) begin
        write_ptr_q <= (write_ptr_q == ADDR_W'(DEPTH - 1)) ? '0 : write_ptr_q + ADDR_W'(1);
      end
      if (advance) begin
        read_ptr_q <= (read_ptr_q == ADDR_W'(DEPTH - 1)) ? '0 : read_ptr_q + ADDR_W'(1);
      end
      count_q <= count_q + COUNT_W'(store) - COUNT_W'(advance);
    end
  end

  ctm_regfile #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_entries (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .test_enable_i(test_mode_i),
      .write_i      (store),
      .write_addr_i (write_ptr_q),
      .write_data_i (push_data_i),
      .read_addr_i  (read_ptr_q),
      .read_data_o  (stored_head)
  );

  // Checks
  `CTM_ASSERT_INIT(depth_at_least_two, DEPTH >= 2)
  `CTM_ASSERT(count_in_range, clk_i, rst_ni, count_q <= COUNT_W'(DEPTH))
  `CTM_ASSERT(no_push_when_full, clk_i, rst_ni, push_i |-> count_q < COUNT_W'(DEPTH))
  `CTM_ASSERT(pop_needs_head, clk_i, rst_ni, pop_i |-> head_valid_o)

endmodule
