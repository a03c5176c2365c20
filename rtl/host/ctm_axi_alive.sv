// Host reset hand-over

`include "ctm_assert.svh"

module ctm_axi_alive #(
    parameter int unsigned DELAY = 4
) (
    input logic net_clk_i,
    input logic rst_ni,
    input logic axi_rst_ni,

    output logic net_alive_o,
    output logic axi_alive_o,
    output logic net_alive_sync_o,
    output logic axi_alive_sync_o
);

  logic [DELAY-1:0] net_alive_pipe_q;
  logic [DELAY-1:0] axi_alive_pipe_q;

  // Bring each side up a few cycles after its reset, and tell the other side through a
  // synchronizer. Either side clears its state while the other is down, and the delay lets the
  // clear land before any traffic is taken again.
  always_ff @(posedge net_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      net_alive_pipe_q <= '0;
    end else begin
      net_alive_pipe_q <= {net_alive_pipe_q[DELAY-2:0], 1'b1};
    end
  end

  always_ff @(posedge net_clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      axi_alive_pipe_q <= '0;
    end else begin
      axi_alive_pipe_q <= {axi_alive_pipe_q[DELAY-2:0], 1'b1};
    end
  end

  assign net_alive_o = net_alive_pipe_q[DELAY-1];
  assign axi_alive_o = axi_alive_pipe_q[DELAY-1];

  ctm_sync u_net_alive_sync (
      .clk_i (net_clk_i),
      .rst_ni(axi_rst_ni),
      .d_i   (net_alive_o),
      .q_o   (net_alive_sync_o)
  );

  ctm_sync u_axi_alive_sync (
      .clk_i (net_clk_i),
      .rst_ni(rst_ni),
      .d_i   (axi_alive_o),
      .q_o   (axi_alive_sync_o)
  );

  // Checks
  `CTM_ASSERT_INIT(delay_valid, DELAY >= 2)

  // Each side and the other side's view of it are down while its reset is asserted
  `CTM_ASSERT_ASYNC(net_down_in_reset, net_clk_i, !rst_ni |-> !net_alive_o && !axi_alive_sync_o)
  `CTM_ASSERT_ASYNC(axi_down_in_reset, net_clk_i, !axi_rst_ni |-> !axi_alive_o && !net_alive_sync_o)

  // Each side comes up no sooner than DELAY edges after its reset ends
  `CTM_ASSERT(net_up_after_delay, net_clk_i, rst_ni, net_alive_o |-> $past(rst_ni, DELAY))
  `CTM_ASSERT(axi_up_after_delay, net_clk_i, axi_rst_ni, axi_alive_o |-> $past(axi_rst_ni, DELAY))

endmodule
