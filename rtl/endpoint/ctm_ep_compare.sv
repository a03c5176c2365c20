// Response compare

`include "ctm_assert.svh"

module ctm_ep_compare #(
    parameter int unsigned CHANS = ctm_pkg::CHANS,
    localparam int unsigned CHAN_W = 4,
    localparam int unsigned BIT_COUNT_W = $clog2(CHANS + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic clear_i,

    // Counted events
    input logic stall_i,
    input logic abort_i,
    input logic unchecked_i,

    // Ordered events, aligned with the sample
    input  logic             start_i,
    input  logic [     15:0] start_pattern_i,
    input  logic             start_check_i,
    input  logic [      4:0] start_chains_i,
    input  logic             commit_i,
    input  logic             discard_i,
    input  logic             sample_i,
    input  logic [CHANS-1:0] sample_bits_i,
    input  logic [CHANS-1:0] expect_i,
    input  logic [CHANS-1:0] mask_i,
    output logic             busy_o,

    // Signature checks, one cycle each
    input logic        sign_check_i,
    input logic        sign_fail_i,
    input logic        sign_void_i,
    input logic [15:0] sign_id_i,

    // Committed results
    output logic              fail_o,
    output logic [      15:0] fail_count_o,
    output logic [      15:0] first_pattern_o,
    output logic [      15:0] first_cycle_o,
    output logic [CHAN_W-1:0] first_chan_o,
    output logic [      15:0] stalls_o,
    output logic [      15:0] unchecked_o,
    output logic [      15:0] aborts_o,
    output logic              first_is_sign_o,
    output logic [       7:0] failing_signs_o,
    output logic [       7:0] void_count_o
);

  typedef struct packed {
    logic              fail;
    logic [15:0]       count;
    logic [15:0]       first_pattern;
    logic [15:0]       first_cycle;
    logic [CHAN_W-1:0] first_chan;
  } result_t;

  function automatic logic [15:0] add_saturate(input logic [15:0] base, input logic [15:0] addend);
    logic [16:0] sum;
    sum = {1'b0, base} + {1'b0, addend};
    return sum[16] ? 16'hFFFF : sum[15:0];
  endfunction

  function automatic logic [7:0] count_sign(input logic [7:0] count, input logic event_bit);
    return (&count) ? count : count + 8'(event_bit);
  endfunction

  function automatic logic [15:0] count_event(input logic [15:0] count, input logic event_bit,
                                              input logic restart);
    if (restart) begin
      return 16'(event_bit);
    end
    return add_saturate(count, 16'(event_bit));
  endfunction

  // Input stage state
  logic                      check_q;
  logic    [      CHANS-1:0] chain_mask_q;
  logic    [      CHANS-1:0] chain_mask_d;
  logic    [      CHANS-1:0] fail_bits;

  // Stage A: failing bits
  logic                      a_start_q;
  logic                      a_commit_q;
  logic                      a_discard_q;
  logic                      a_sample_q;
  logic    [           15:0] a_pattern_q;
  logic    [      CHANS-1:0] a_fail_q;

  // Stage B: bit count and lowest failing chain
  logic                      b_start_q;
  logic                      b_commit_q;
  logic                      b_discard_q;
  logic                      b_sample_q;
  logic    [           15:0] b_pattern_q;
  logic                      b_fail_q;
  logic    [BIT_COUNT_W-1:0] b_count_q;
  logic    [     CHAN_W-1:0] b_chan_q;
  logic    [BIT_COUNT_W-1:0] a_count;
  logic    [     CHAN_W-1:0] a_chan;

  // Stage C: pending and committed results
  result_t                   pending_q;
  result_t                   pending_base;
  result_t                   committed_q;
  logic    [           15:0] pattern_q;
  logic    [           15:0] cycle_q;
  logic    [           15:0] stalls_q;
  logic    [           15:0] unchecked_q;
  logic    [           15:0] aborts_q;
  logic                      first_is_sign_q;
  logic    [            7:0] failing_signs_q;
  logic    [            7:0] void_count_q;

  // Mask off chains at and above the chain count, where 0 behaves as 1
  always_comb begin
    chain_mask_d = '0;
    for (int chain = 0; chain < CHANS; chain++) begin
      chain_mask_d[chain] = (chain == 0) || (5'(chain) < start_chains_i);
    end
  end

  assign fail_bits = (sample_bits_i ^ expect_i) & mask_i & chain_mask_q & {CHANS{check_q}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q      <= 1'b0;
      chain_mask_q <= '0;
    end else if (start_i) begin
      check_q      <= start_check_i;
      chain_mask_q <= chain_mask_d;
    end
  end

  // Register stage A
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_start_q   <= 1'b0;
      a_commit_q  <= 1'b0;
      a_discard_q <= 1'b0;
      a_sample_q  <= 1'b0;
    end else begin
      a_start_q   <= start_i && !flush_i;
      a_commit_q  <= commit_i && !flush_i;
      a_discard_q <= discard_i && !flush_i;
      a_sample_q  <= sample_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    a_pattern_q <= start_pattern_i;
    a_fail_q    <= fail_bits;
  end

  // Count failing bits and find the lowest failing chain
  always_comb begin
    a_count = '0;
    a_chan  = '0;
    for (int chain = CHANS - 1; chain >= 0; chain--) begin
      a_count = a_count + BIT_COUNT_W'(a_fail_q[chain]);
      if (a_fail_q[chain]) begin
        a_chan = CHAN_W'(chain);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_start_q   <= 1'b0;
      b_commit_q  <= 1'b0;
      b_discard_q <= 1'b0;
      b_sample_q  <= 1'b0;
    end else begin
      b_start_q   <= a_start_q && !flush_i;
      b_commit_q  <= a_commit_q && !flush_i;
      b_discard_q <= a_discard_q && !flush_i;
      b_sample_q  <= a_sample_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    b_pattern_q <= a_pattern_q;
    b_fail_q    <= |a_fail_q;
    b_count_q   <= a_count;
    b_chan_q    <= a_chan;
  end

  // A commit that comes with a sample takes the results from before it, and the sample starts the
  // next pending results
  assign pending_base = b_commit_q ? '0 : pending_q;

  // Accumulate pending results and commit them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      committed_q <= '0;
      pattern_q   <= '0;
      cycle_q     <= '0;
    end else begin
      if (flush_i || b_discard_q) begin
        pending_q <= '0;
      end else if (b_start_q) begin
        pending_q <= '0;
        pattern_q <= b_pattern_q;
        cycle_q   <= '0;
      end else if (b_commit_q || b_sample_q) begin
        pending_q <= pending_base;
        if (b_sample_q) begin
          cycle_q <= cycle_q + 16'd1;
        end
        if (b_sample_q && b_fail_q) begin
          pending_q.fail  <= 1'b1;
          pending_q.count <= add_saturate(pending_base.count, 16'(b_count_q));
          if (!pending_base.fail) begin
            pending_q.first_pattern <= pattern_q;
            pending_q.first_cycle   <= cycle_q;
            pending_q.first_chan    <= b_chan_q;
          end
        end
      end

      // A signature check never meets a commit, so its merge stays off the count's adder
      if (clear_i) begin
        committed_q <= '0;
      end else begin
        if (b_commit_q && !flush_i) begin
          committed_q.fail  <= committed_q.fail || pending_q.fail;
          committed_q.count <= add_saturate(committed_q.count, pending_q.count);
          if (!committed_q.fail && pending_q.fail) begin
            committed_q.first_pattern <= pending_q.first_pattern;
            committed_q.first_cycle   <= pending_q.first_cycle;
            committed_q.first_chan    <= pending_q.first_chan;
          end
        end
        if (sign_check_i && sign_fail_i) begin
          committed_q.fail <= 1'b1;
          if (!committed_q.fail) begin
            committed_q.first_pattern <= sign_id_i;
            committed_q.first_cycle   <= '0;
            committed_q.first_chan    <= '0;
          end
        end
      end
    end
  end

  // Count signature checks. A check that meets a flush still counts, because the SIGN has already
  // taken and cleared the signature.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_is_sign_q <= 1'b0;
      failing_signs_q <= '0;
      void_count_q    <= '0;
    end else if (clear_i) begin
      first_is_sign_q <= 1'b0;
      failing_signs_q <= '0;
      void_count_q    <= '0;
    end else if (sign_check_i) begin
      failing_signs_q <= count_sign(failing_signs_q, sign_fail_i);
      void_count_q    <= count_sign(void_count_q, sign_void_i);
      if (sign_fail_i && !committed_q.fail) begin
        first_is_sign_q <= 1'b1;
      end
    end
  end

  // Count stalls, aborts and unchecked loads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalls_q    <= '0;
      unchecked_q <= '0;
      aborts_q    <= '0;
    end else begin
      stalls_q    <= count_event(stalls_q, stall_i, clear_i);
      unchecked_q <= count_event(unchecked_q, unchecked_i, clear_i);
      aborts_q    <= count_event(aborts_q, abort_i, clear_i);
    end
  end

  assign busy_o          = a_start_q || a_commit_q || a_discard_q || a_sample_q ||
                           b_start_q || b_commit_q || b_discard_q || b_sample_q;
  assign fail_o = committed_q.fail;
  assign fail_count_o = committed_q.count;
  assign first_pattern_o = committed_q.first_pattern;
  assign first_cycle_o = committed_q.first_cycle;
  assign first_chan_o = committed_q.first_chan;
  assign stalls_o = stalls_q;
  assign unchecked_o = unchecked_q;
  assign aborts_o = aborts_q;
  assign first_is_sign_o = first_is_sign_q;
  assign failing_signs_o = failing_signs_q;
  assign void_count_o = void_count_q;

  // Checks
  `CTM_ASSERT_INIT(chans_fit_channel_field, (CHANS >= 1) && (CHANS <= (1 << CHAN_W)))
  `CTM_ASSERT(one_event_per_cycle, clk_i, rst_ni, $onehot0({start_i, commit_i, discard_i, sample_i})
              || (commit_i && sample_i && !start_i && !discard_i))
  `CTM_ASSERT(clear_after_drain, clk_i, rst_ni, clear_i |-> !busy_o)
  `CTM_ASSERT(pending_count_matches_fail, clk_i, rst_ni, pending_q.fail == (pending_q.count != 0))
  `CTM_ASSERT(committed_count_matches_fail, clk_i, rst_ni,
              committed_q.fail == ((committed_q.count != 0) || (failing_signs_q != 0)))
  `CTM_ASSERT(sign_apart_from_results, clk_i, rst_ni, sign_check_i |-> !busy_o && !clear_i)
  `CTM_ASSERT(sign_verdict_single, clk_i, rst_ni, sign_check_i |-> !(sign_fail_i && sign_void_i))
  `CTM_ASSERT(first_sign_has_fail, clk_i, rst_ni, first_is_sign_q |-> committed_q.fail)

endmodule
