// Return merge properties

`include "fv_check.svh"

module fv_fab_merge
  import ctm_pkg::*;
#(
    parameter  int unsigned INPUTS  = 2,
    localparam int unsigned INDEX_W = (INPUTS > 1) ? $clog2(INPUTS) : 1,
    localparam int unsigned COUNT_W = $clog2(INPUTS + 1) + 1
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [INPUTS-1:0] valid_i,
    input rsp_t [INPUTS-1:0] rsp_i,
    input logic              ready_i
);

  logic [INPUTS-1:0] ready;
  logic              valid;
  rsp_t              rsp;

  logic [INPUTS-1:0] taken;
  logic [INPUTS-1:0] others_last;
  logic              beat;
  logic              open_q;
  logic [INDEX_W-1:0] open_source_q;
  logic [COUNT_W-1:0] passed_over_q[INPUTS];
  logic              first_q = 1'b1;
  `FV_FAILURE_COUNT

  ctm_fab_merge #(
      .INPUTS(INPUTS)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .rsp_i  (rsp_i),
      .ready_o(ready),
      .valid_o(valid),
      .rsp_o  (rsp),
      .ready_i(ready_i)
  );

  // Start in reset
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Follow the open packet from the input side
  assign taken = valid_i & ready;
  assign beat = valid && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      open_source_q <= '0;
    end else begin
      for (int i = 0; i < INPUTS; i++) begin
        if (taken[i]) begin
          open_q        <= !rsp_i[i].last;
          open_source_q <= INDEX_W'(i);
        end
      end
    end
  end

  // Count packets of other inputs that end while an input waits
  for (genvar i = 0; i < INPUTS; i++) begin : g_wait
    logic [INPUTS-1:0] other_inputs;

    assign other_inputs = ~(INPUTS'(1) << i);
    assign others_last[i] = (taken & other_inputs) != '0 && rsp.last;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_over_q[i] <= '0;
      end else if (!valid_i[i] || taken[i]) begin
        passed_over_q[i] <= '0;
      end else if (others_last[i]) begin
        passed_over_q[i] <= passed_over_q[i] + COUNT_W'(1);
      end
    end

    // Pass the granted input's word unchanged
    beat_is_input_word :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !taken[i] || (beat && rsp == rsp_i[i])) `FV_FAIL

    // Pass a waiting input over at most once per other input
    wait_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      passed_over_q[i] <= COUNT_W'(INPUTS - 1)) `FV_FAIL

    input_granted : cover property (@(posedge clk_i) disable iff (!rst_ni)
      taken[i] && passed_over_q[i] == COUNT_W'(INPUTS - 1));
  end

  // Take one input per beat, and none without a beat
  one_input_per_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (taken & (taken - INPUTS'(1))) == '0) `FV_FAIL
  beat_has_input : assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat == (taken != '0)) `FV_FAIL

  // Hold other inputs while a packet is open
  packet_atomic :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !open_q || (taken & ~(INPUTS'(1) << open_source_q)) == '0) `FV_FAIL

  interleave_attempt : cover property (@(posedge clk_i) disable iff (!rst_ni)
    open_q && valid_i != '0 && !valid_i[open_source_q]);

endmodule
