// Ring writer input monitor

module ctm_ring_input_monitor (
    input logic        clk_i,
    input logic        valid_i,
    input logic        ready_i,
    input logic [31:0] data_i,
    input logic        last_i
);
  timeunit 1ps; timeprecision 1ps;
  import ctm_host_env_pkg::*;

  ctm_ring_input_log log = ring_input();

  initial log.present = 1;

  always @(posedge clk_i) begin
    log.observe(valid_i === 1'b1, ready_i === 1'b1, data_i, last_i === 1'b1);
  end
endmodule

bind ctm_host ctm_ring_input_monitor u_ring_input_monitor (
    .clk_i  (net_clk_i),
    .valid_i(rsp_valid_i),
    .ready_i(rsp_ready_o),
    .data_i (rsp_data_i),
    .last_i (rsp_last_i)
);
