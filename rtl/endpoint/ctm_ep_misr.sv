// Signature register

`include "ctm_assert.svh"

module ctm_ep_misr #(
    parameter int unsigned CHANS = ctm_pkg::CHANS
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       step_i,
    input  logic           [CHANS-1:0] sample_bits_i,
    input  logic           [CHANS-1:0] mask_i,
    input  logic           [      4:0] chains_i,
    input  logic                       void_set_i,
    input  logic                       take_i,
    output ctm_pkg::word_t             misr_o,
    output logic                       void_o
);

  import ctm_pkg::*;

  localparam int unsigned MISR_W = $bits(word_t);

  logic  [CHANS-1:0] entered;
  word_t             input_word;
  word_t             stepped;
  word_t             misr_q;
  logic              void_q;

  // Enter each chain below the chain count at bits k and 31 - k
  always_comb begin
    for (int chain = 0; chain < CHANS; chain++) begin
      entered[chain] = sample_bits_i[chain] && mask_i[chain] && (5'(chain) < chains_i);
    end
    input_word = '0;
    for (int chain = 0; chain < CHANS; chain++) begin
      input_word[chain]          = entered[chain];
      input_word[MISR_W-1-chain] = entered[chain];
    end
  end

  // Shift left, fold the leaving bit back through the polynomial, add the input
  assign stepped = {misr_q[MISR_W-2:0], 1'b0} ^ (misr_q[MISR_W-1] ? MISR_POLY : '0) ^ input_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misr_q <= '0;
      void_q <= 1'b1;
    end else begin
      if (take_i) begin
        misr_q <= '0;
      end else if (step_i) begin
        misr_q <= stepped;
      end

      if (void_set_i) begin
        void_q <= 1'b1;
      end else if (take_i) begin
        void_q <= 1'b0;
      end
    end
  end

  assign misr_o = misr_q;
  assign void_o = void_q;

  // Checks
  `CTM_ASSERT_INIT(chans_fit_both_halves, (CHANS >= 1) && (2 * CHANS <= MISR_W))
  `CTM_ASSERT(step_and_take_apart, clk_i, rst_ni, !(step_i && take_i))
  `CTM_ASSERT(misr_holds_otherwise, clk_i, rst_ni, !$past(step_i) && !$past(take_i) |-> $stable
                                                   (misr_q))
  `CTM_ASSERT(take_clears_misr, clk_i, rst_ni, $past(take_i) |-> misr_q == '0)
  `CTM_ASSERT(void_set_wins, clk_i, rst_ni, $past(void_set_i) |-> void_q)
  `CTM_ASSERT(void_clears_only_on_take, clk_i, rst_ni, $fell(void_q) |-> $past(take_i))

endmodule
