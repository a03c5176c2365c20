// Common registers

`include "ctm_assert.svh"

module ctm_ep_cfg
  import ctm_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                write_i,
    input  logic [           7:0]               addr_i,
    input  logic [  COMMON_W-1:0]               value_i,
    output logic                                clear_o,
    output logic                                ack_toggle_o,
    output logic [NUM_COMMON-1:0][COMMON_W-1:0] common_o
);

  localparam int unsigned INDEX_W = $clog2(NUM_COMMON);

  logic [NUM_COMMON-1:0][COMMON_W-1:0] common_q;
  logic                                ack_q;
  logic                                common_hit;

  // Decode the address
  assign common_hit = addr_i < 8'(NUM_COMMON);
  assign clear_o    = write_i && (addr_i == REG_CLEAR);

  // Write and acknowledge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      common_q <= '0;
      ack_q    <= 1'b0;
    end else if (write_i) begin
      if (common_hit) begin
        common_q[addr_i[INDEX_W-1:0]] <= value_i;
      end
      ack_q <= !ack_q;
    end
  end

  assign common_o     = common_q;
  assign ack_toggle_o = ack_q;

  // Checks
  `CTM_ASSERT_INIT(common_addresses_below_clear, NUM_COMMON <= REG_CLEAR)
  `CTM_ASSERT(write_known, clk_i, rst_ni, !$isunknown(write_i))
  `CTM_ASSERT(write_is_core_register, clk_i, rst_ni, write_i |-> reg_is_core(addr_i))
  `CTM_ASSERT(ack_only_on_write, clk_i, rst_ni, ack_q != $past(ack_q) |-> $past(write_i))

endmodule
