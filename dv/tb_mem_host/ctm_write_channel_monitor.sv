// AXI write channel monitor

module ctm_write_channel_monitor (
    input logic clk_i,
    input logic rst_ni,
    input logic awvalid_i,
    input logic awready_i,
    input logic wvalid_i,
    input logic wready_i,
    input logic wlast_i,
    input logic bvalid_i,
    input logic bready_i
);
  timeunit 1ps; timeprecision 1ps;
  import ctm_host_env_pkg::*;

  ctm_write_channel_log log = write_channel();

  initial log.present = 1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) log.clear();
    else
      log.observe(awvalid_i === 1'b1 && awready_i === 1'b1,
                  wvalid_i === 1'b1 && wready_i === 1'b1 && wlast_i === 1'b1,
                  bvalid_i === 1'b1 && bready_i === 1'b1);
  end
endmodule

bind ctm_axi_mem ctm_write_channel_monitor u_write_channel_monitor (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .awvalid_i(awvalid_i),
    .awready_i(awready_o),
    .wvalid_i (wvalid_i),
    .wready_i (wready_o),
    .wlast_i  (wlast_i),
    .bvalid_i (bvalid_o),
    .bready_i (bready_i)
);
