// Tester port ingress probe

module ctm_tb_ingress_probe #(
    parameter int unsigned LEVEL_W = 5,
    parameter int unsigned FIFO_DEPTH = 16
) (
    input logic net_clk_i,
    input logic tp_valid_q,
    input logic write_up,
    input logic [LEVEL_W-1:0] write_free,
    input logic read_valid,
    input logic stage_valid_q,
    input logic word_valid_q
);
  timeunit 1ps; timeprecision 1ps;

  // Report whether the port still holds a word that the framer has not taken. The write side's
  // free count covers a word whose pointer has not yet crossed to the read side.
  always @(posedge net_clk_i) begin
    ctm_env_pkg::ingress_probe_state(
        tp_valid_q !== 1'b0 || (write_up === 1'b1 && write_free != LEVEL_W'(FIFO_DEPTH)) ||
        read_valid !== 1'b0 || stage_valid_q !== 1'b0 || word_valid_q !== 1'b0);
  end
endmodule

// Watch the tester port of the pin-fed build. The memory-fed build and the gate-level netlist
// have no such module, so nothing is bound there.
bind ctm_tp_ingress ctm_tb_ingress_probe #(
    .LEVEL_W   (LEVEL_W),
    .FIFO_DEPTH(FIFO_DEPTH)
) u_tb_ingress_probe (
    .net_clk_i    (net_clk_i),
    .tp_valid_q   (tp_valid_q),
    .write_up     (write_up),
    .write_free   (write_free),
    .read_valid   (read_valid),
    .stage_valid_q(stage_valid_q),
    .word_valid_q (word_valid_q)
);
