// Behavioural endpoint, network side

module tb_fab_endpoint
  import ctm_pkg::*;
#(
    parameter int unsigned EP_ID = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic fwd_valid_i,
    input  fwd_t fwd_i,
    output logic fwd_ready_o,
    output logic rsp_valid_o,
    output rsp_t rsp_o,
    input  logic rsp_ready_i,
    output ack_t ack_o,

    // Testbench controls
    input int   ready_percent_i,
    input logic hold_i,
    input logic eager_eop_i,
    input int   rsp_percent_i,
    input ack_t ack_i
);

  localparam int unsigned MAX_PACKETS = 8;

  logic               go_q;
  rsp_t               pending         [$];
  int unsigned        packets;
  logic        [15:0] sequence_number;

  // Take words at random, and at once on an end word when eager
  assign fwd_ready_o = !hold_i && (go_q || (eager_eop_i && fwd_valid_i && fwd_i.eop));
  assign ack_o = ack_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_q <= 1'b0;
      rsp_valid_o <= 1'b0;
      pending.delete();
      packets = 0;
      sequence_number = '0;
    end else begin
      bit sent;
      bit sent_last;

      go_q <= ($urandom_range(99) < ready_percent_i);

      // Retire the beat taken at this edge
      sent = rsp_valid_o && rsp_ready_i;
      sent_last = sent && pending[0].last;
      if (sent) begin
        void'(pending.pop_front());
        if (sent_last) packets--;
      end

      // Queue a whole packet before any of it is offered
      if (rsp_percent_i > 0 && packets < MAX_PACKETS && $urandom_range(99) < rsp_percent_i) begin
        int unsigned length;
        length = $urandom_range(RSP_MAX - 1, 1);
        for (int unsigned i = 0; i < length; i++) begin
          rsp_t beat;
          beat.last = (i == length - 1);
          beat.data = (i == 0) ? {8'(EP_ID), sequence_number, 8'(length)} : $urandom();
          pending.push_back(beat);
        end
        packets++;
        sequence_number++;
      end

      // Keep beats coming inside a packet, and pause at random between packets unless saturating
      if (rsp_valid_o && !rsp_ready_i) begin
        rsp_valid_o <= 1'b1;
      end else if (sent && !sent_last) begin
        rsp_valid_o <= 1'b1;
        rsp_o <= pending[0];
      end else if (pending.size() != 0 && (rsp_percent_i >= 100 || $urandom_range(3) != 0)) begin
        rsp_valid_o <= 1'b1;
        rsp_o <= pending[0];
      end else begin
        rsp_valid_o <= 1'b0;
      end
    end
  end

endmodule
