// Run-length decoder output probe

module ctm_tb_rl_probe
  import ctm_pkg::frm_kind_e;
  import ctm_pkg::word_t;
  import ctm_pkg::FRM_HDR;
  import ctm_pkg::FRM_DATA;
(
    input logic clk_i,
    input logic valid_i,
    input logic ready_i,
    input frm_kind_e kind_i,
    input word_t data_i
);
  timeunit 1ps; timeprecision 1ps;

  bit in_rlshift;
  int unsigned descriptors_left;

  // Count the RLSHIFT headers and the body words behind their descriptors. Nothing is reset,
  // because the counts must outlive a network reset, and the first header sets every one.
  always @(posedge clk_i) begin
    if (valid_i === 1'b1 && ready_i === 1'b1) begin
      if (kind_i == FRM_HDR) begin
        in_rlshift <= data_i[31:28] == ctm_env_pkg::PktRlshift;
        if (data_i[31:28] == ctm_env_pkg::PktRlshift) begin
          descriptors_left <= 2 * 32'(data_i[19:16]);
          ctm_env_pkg::rl_probe_word(1'b1, data_i);
        end
      end else if (kind_i == FRM_DATA && in_rlshift) begin
        if (descriptors_left != 0) descriptors_left <= descriptors_left - 1;
        else ctm_env_pkg::rl_probe_word(1'b0, data_i);
      end else begin
        in_rlshift <= 1'b0;
      end
    end
  end
endmodule

// Watch the output handshake of every run-length decoder of the design. The gate-level netlist
// has no such module, so nothing is bound there.
bind ctm_rl_decode ctm_tb_rl_probe u_tb_rl_probe (
    .clk_i  (clk_i),
    .valid_i(out_valid_o),
    .ready_i(out_ready_i),
    .kind_i (out_o.kind),
    .data_i (out_o.data)
);
