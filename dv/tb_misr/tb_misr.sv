// MISR unit testbench

`timescale 1ns / 1ps

module tb_misr;

  import ctm_pkg::word_t;

  localparam int unsigned CHANS = ctm_pkg::CHANS;
  localparam int unsigned WIDTH = 32;
  localparam word_t POLY = 32'h0040_0007;
  localparam real CLK_HALF = 0.833;
  localparam int unsigned COUNT_STEPS = 96;
  localparam int unsigned RANDOM_TICKS = 4000;
  localparam int unsigned PAIR_STEPS = 48;
  localparam int unsigned PAIR_START_MAX = 15;
  localparam int unsigned NUM_OFFSETS = 8;
  localparam int unsigned OFFSETS[NUM_OFFSETS] = '{0, 1, 2, 3, 5, 8, 16, 31};
  localparam int unsigned SHOWN_MISMATCHES = 5;

  typedef logic [CHANS-1:0] chan_bits_t;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       step = 1'b0;
  chan_bits_t sample_bits = '0;
  chan_bits_t mask = '0;
  logic [4:0] chains = 5'd16;
  logic       void_set = 1'b0;
  logic       take = 1'b0;
  word_t      misr;
  logic       void_flag;

  always #(CLK_HALF) clk = ~clk;

  ctm_ep_misr #(
      .CHANS(CHANS)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .step_i       (step),
      .sample_bits_i(sample_bits),
      .mask_i       (mask),
      .chains_i     (chains),
      .void_set_i   (void_set),
      .take_i       (take),
      .misr_o       (misr),
      .void_o       (void_flag)
  );

  // Reference model
  word_t       model_misr = '0;
  logic        model_void = 1'b1;
  int          passed = 0;
  int          failed = 0;
  int unsigned mismatches = 0;
  string       phase = "reset";

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("[misr] pass: %s", what);
    end else begin
      failed++;
      $display("[misr] FAIL: %s", what);
    end
  endfunction

  // Build the input word: chain k at bits k and 31 - k, or at bit k alone for the one-position map
  function automatic word_t input_word(input chan_bits_t sample_in, input chan_bits_t mask_in,
                                       input int unsigned chain_count, input bit both = 1'b1);
    word_t word = '0;
    for (int k = 0; k < CHANS; k++) begin
      if (k < chain_count && sample_in[k] && mask_in[k]) begin
        word[k] = 1'b1;
        if (both) word[WIDTH-1-k] = 1'b1;
      end
    end
    return word;
  endfunction

  // Step the register: shift left, fold in the polynomial, XOR the input
  function automatic word_t misr_step(input word_t state, input word_t word);
    logic leaving = state[WIDTH-1];
    state = state << 1;
    if (leaving) state ^= POLY;
    return state ^ word;
  endfunction

  // Follow one clock edge in the model
  function automatic void model_edge();
    if (take) begin
      model_misr = '0;
      model_void = void_set;
    end else begin
      if (step) model_misr = misr_step(model_misr, input_word(sample_bits, mask, int'(chains)));
      if (void_set) model_void = 1'b1;
    end
  endfunction

  function automatic void compare();
    if (misr !== model_misr || void_flag !== model_void) begin
      mismatches++;
      if (mismatches <= SHOWN_MISMATCHES) begin
        $display("[misr] %s at %0t: misr %h void %b, model %h %b", phase, $time, misr, void_flag,
                 model_misr, model_void);
      end
    end
  endfunction

  // Drive one cycle at the falling edge, follow it at the rising edge and compare after it
  task automatic tick(input logic step_in, input chan_bits_t sample_in, input chan_bits_t mask_in,
                      input logic void_set_in = 1'b0, input logic take_in = 1'b0);
    step        = step_in;
    sample_bits = sample_in;
    mask        = mask_in;
    void_set    = void_set_in;
    take        = take_in;
    @(posedge clk);
    if (rst_n) model_edge();
    #0.1;
    compare();
    @(negedge clk);
  endtask

  task automatic idle();
    tick(1'b0, chan_bits_t'($urandom()), chan_bits_t'($urandom()));
  endtask

  task automatic clear();
    tick(1'b0, chan_bits_t'($urandom()), chan_bits_t'($urandom()), 1'b0, 1'b1);
  endtask

  function automatic chan_bits_t random_mask(input bit unmasked);
    return unmasked ? '1 : chan_bits_t'($urandom());
  endfunction

  // Start a phase with its own mismatch count
  function automatic void start_phase(input string name);
    phase = name;
    mismatches = 0;
    $display("[misr] %s", name);
  endfunction

  // Assert the reset between edges, check it without an edge, and release it at a falling edge
  task automatic pulse_reset(input int unsigned edges, output bit at_once);
    #0.3 rst_n = 1'b0;
    #0.1 at_once = misr === '0 && void_flag === 1'b1;
    model_misr = '0;
    model_void = 1'b1;
    repeat (edges) begin
      step        = $urandom_range(1);
      take        = !step && $urandom_range(1);
      void_set    = $urandom_range(1);
      sample_bits = chan_bits_t'($urandom());
      mask        = chan_bits_t'($urandom());
      @(posedge clk);
      #0.1 compare();
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Worked example: scan-out and mask of chains 2 to 0, the input and the value after each step
  localparam int unsigned EXAMPLE_STEPS = 4;
  localparam logic [2:0] EXAMPLE_SAMPLE[EXAMPLE_STEPS] = '{3'b011, 3'b111, 3'b100, 3'b110};
  localparam logic [2:0] EXAMPLE_MASK[EXAMPLE_STEPS] = '{3'b111, 3'b101, 3'b111, 3'b011};
  localparam word_t EXAMPLE_INPUT[EXAMPLE_STEPS] = '{
      32'hC000_0003,
      32'hA000_0005,
      32'h2000_0004,
      32'h4000_0002
  };
  localparam word_t EXAMPLE_MISR[EXAMPLE_STEPS] = '{
      32'hC000_0003,
      32'h2040_0004,
      32'h6080_000C,
      32'h8100_001A
  };
  localparam word_t UNMASKED_INPUT[EXAMPLE_STEPS] = '{
      32'hC000_0003,
      32'hE000_0007,
      32'h2000_0004,
      32'h6000_0006
  };
  localparam word_t UNMASKED_MISR[EXAMPLE_STEPS] = '{
      32'hC000_0003,
      32'h6040_0006,
      32'hE080_0008,
      32'hA140_0011
  };

  // Run the example on the design, with noise on chains 3 to 15 and stalls when asked
  task automatic run_example(input bit unmasked, input bit noise, output int unsigned wrong);
    wrong = 0;
    chains = 5'd3;
    for (int i = 0; i < EXAMPLE_STEPS; i++) begin
      chan_bits_t sample_in = noise ? chan_bits_t'($urandom()) : '0;
      chan_bits_t mask_in = noise ? chan_bits_t'($urandom()) : '0;
      if (noise) repeat ($urandom_range(2)) idle();
      sample_in[2:0] = EXAMPLE_SAMPLE[i];
      mask_in[2:0]   = EXAMPLE_MASK[i];
      if (unmasked) mask_in = '1;
      tick(1'b1, sample_in, mask_in);
      if (misr !== (unmasked ? UNMASKED_MISR[i] : EXAMPLE_MISR[i])) wrong++;
    end
  endtask

  // One diagonal run: optional errors in two chains at two step numbers, stalls between steps
  chan_bits_t pair_sample[PAIR_STEPS];
  chan_bits_t pair_mask  [PAIR_STEPS];
  int unsigned pair_stalls[PAIR_STEPS];

  task automatic run_pair(input int first_chain, input int unsigned first_step,
                          input int second_chain, input int unsigned second_step,
                          output word_t signature);
    clear();
    for (int unsigned i = 0; i < PAIR_STEPS; i++) begin
      chan_bits_t sample_in = pair_sample[i];
      repeat (pair_stalls[i]) idle();
      if (first_chain >= 0 && i == first_step) sample_in[first_chain] ^= 1'b1;
      if (second_chain >= 0 && i == second_step) sample_in[second_chain] ^= 1'b1;
      tick(1'b1, sample_in, pair_mask[i]);
    end
    signature = misr;
  endtask

  // Predict a run in the model alone, with either input map
  function automatic word_t predict_pair(input int first_chain, input int unsigned first_step,
                                         input int second_chain, input int unsigned second_step,
                                         input bit both);
    word_t state = '0;
    for (int unsigned i = 0; i < PAIR_STEPS; i++) begin
      chan_bits_t sample_in = pair_sample[i];
      if (first_chain >= 0 && i == first_step) sample_in[first_chain] ^= 1'b1;
      if (second_chain >= 0 && i == second_step) sample_in[second_chain] ^= 1'b1;
      state = misr_step(state, input_word(sample_in, pair_mask[i], CHANS, both));
    end
    return state;
  endfunction

  // Errors in chain a and each higher chain, at the diagonal offset and the fixed ones, both orders
  task automatic error_pairs(input int a, inout int unsigned single_cancelled);
    int unsigned runs = 0;
    int unsigned cancelled = 0;
    int unsigned predicted = 0;
    int unsigned mismatches_before = mismatches;
    for (int b = a + 1; b < CHANS; b++) begin
      int unsigned start = $urandom_range(PAIR_START_MAX);
      int unsigned offsets[$];
      word_t clean;
      word_t clean_model;
      for (int unsigned i = 0; i < PAIR_STEPS; i++) begin
        pair_sample[i] = chan_bits_t'($urandom());
        pair_mask[i]   = chan_bits_t'($urandom());
        pair_stalls[i] = $urandom_range(3) == 0 ? $urandom_range(2, 1) : 0;
      end
      offsets.push_back(b - a);
      foreach (OFFSETS[i]) if (OFFSETS[i] != b - a) offsets.push_back(OFFSETS[i]);

      // Open the mask at every error position
      pair_mask[start][a] = 1'b1;
      pair_mask[start][b] = 1'b1;
      foreach (offsets[i]) begin
        pair_mask[start+offsets[i]][a] = 1'b1;
        pair_mask[start+offsets[i]][b] = 1'b1;
      end

      run_pair(-1, 0, -1, 0, clean);
      clean_model = predict_pair(-1, 0, -1, 0, 1'b1);

      // With chain k at bit k only the diagonal pair cancels
      if (predict_pair(a, start, b, start + b - a, 1'b0) == predict_pair(-1, 0, -1, 0, 1'b0)) begin
        single_cancelled++;
      end

      foreach (offsets[i]) begin
        for (int order = 0; order < 2; order++) begin
          int first_chain = order == 0 ? a : b;
          int second_chain = order == 0 ? b : a;
          word_t signature;
          if (order == 1 && offsets[i] == 0) continue;
          run_pair(first_chain, start, second_chain, start + offsets[i], signature);
          runs++;
          if (signature == clean) cancelled++;
          if (predict_pair(first_chain, start, second_chain, start + offsets[i], 1'b1) ==
              clean_model) begin
            predicted++;
          end
        end
      end
    end
    check(cancelled == 0 && predicted == 0 && mismatches == mismatches_before, $sformatf(
          "chain %0d against each higher chain: %0d error pairs, %0d cancelled, %0d predicted", a,
          runs, cancelled, predicted));
  endtask

  initial begin
    automatic int unsigned seed = 1;
    int unsigned wrong;
    bit at_once;
    bit model_ok;
    automatic int unsigned single_cancelled = 0;
    void'($value$plusargs("seed=%d", seed));
    $display("[misr] seed %0d", seed);

    // Reset from random state
    start_phase("reset");
    repeat (3) @(negedge clk);
    check(misr === '0 && void_flag === 1'b1, "reset gives 0 and void set");
    rst_n = 1'b1;
    repeat (4) idle();
    check(mismatches == 0, "idle after reset keeps 0 and void set");

    // Check the model against the specification's example
    start_phase("model against the example");
    check(ctm_pkg::MISR_POLY == POLY, $sformatf("package polynomial %h", ctm_pkg::MISR_POLY));
    begin
      automatic word_t state = '0;
      automatic word_t unmasked_state = '0;
      model_ok = 1'b1;
      for (int i = 0; i < EXAMPLE_STEPS; i++) begin
        automatic word_t word = input_word(CHANS'(EXAMPLE_SAMPLE[i]), CHANS'(EXAMPLE_MASK[i]), 3);
        automatic word_t unmasked_word = input_word(CHANS'(EXAMPLE_SAMPLE[i]), '1, 3);
        state = misr_step(state, word);
        unmasked_state = misr_step(unmasked_state, unmasked_word);
        if (word != EXAMPLE_INPUT[i] || state != EXAMPLE_MISR[i]) model_ok = 1'b0;
        if (unmasked_word != UNMASKED_INPUT[i] || unmasked_state != UNMASKED_MISR[i]) begin
          model_ok = 1'b0;
        end
      end
      check(model_ok, "model gives every input and value of the example");
    end

    // Design on the example, from reset and from a take
    start_phase("example, signature mode");
    run_example(1'b0, 1'b0, wrong);
    check(wrong == 0 && mismatches == 0, $sformatf(
          "example from reset ends at %h, %0d values differ", misr, wrong));
    check(void_flag === 1'b1, "void stays set without a take");
    clear();
    run_example(1'b0, 1'b1, wrong);
    check(wrong == 0 && mismatches == 0, $sformatf(
          "example with noise above chain 2 and stalls ends at %h, %0d values differ", misr, wrong));
    start_phase("example, signature unmasked mode");
    clear();
    run_example(1'b1, 1'b0, wrong);
    check(wrong == 0 && mismatches == 0, $sformatf(
          "unmasked example ends at %h, %0d values differ", misr, wrong));
    clear();
    run_example(1'b1, 1'b1, wrong);
    check(wrong == 0 && mismatches == 0, $sformatf(
          "unmasked example with noise and stalls ends at %h, %0d values differ", misr, wrong));

    // Every chain count in both modes, with set bits at and above the count
    for (int unmasked = 0; unmasked < 2; unmasked++) begin
      for (int count = 1; count <= CHANS; count++) begin
        automatic string mode = unmasked == 1 ? "signature unmasked" : "signature";
        start_phase($sformatf("%s mode, chain count %0d", mode, count));
        clear();
        chains = 5'(count);
        for (int unsigned i = 0; i < COUNT_STEPS; i++) begin
          automatic chan_bits_t sample_in = chan_bits_t'($urandom());
          if (i % 4 == 0) sample_in |= ~chan_bits_t'((1 << count) - 1);
          tick($urandom_range(3) != 0, sample_in, random_mask(unmasked == 1));
        end
        check(mismatches == 0, $sformatf("%s mode, chain count %0d, %0d cycles, ends at %h", mode,
                                         count, COUNT_STEPS, misr));
      end
    end

    // Takes, void sets and their meeting
    start_phase("takes and void");
    chains = 5'd16;
    clear();
    check(misr === '0 && void_flag === 1'b0, "take alone clears the register and void");
    repeat (3) tick(1'b1, chan_bits_t'($urandom()), '1);
    tick(1'b0, chan_bits_t'($urandom()), '1, 1'b1, 1'b0);
    check(void_flag === 1'b1 && misr === model_misr, "void set alone sets void, register held");
    clear();
    check(void_flag === 1'b0 && misr === '0, "take clears void");
    repeat (2) tick(1'b1, chan_bits_t'($urandom()), '1);
    tick(1'b0, chan_bits_t'($urandom()), '1, 1'b1, 1'b1);
    check(void_flag === 1'b1 && misr === '0, "void set meeting a take wins, register cleared");
    clear();
    tick(1'b1, chan_bits_t'($urandom()), '1, 1'b1, 1'b0);
    check(void_flag === 1'b1 && misr === model_misr && misr !== '0,
          "void set beside a step sets void and steps");
    tick(1'b0, chan_bits_t'($urandom()), '1, 1'b1, 1'b0);
    tick(1'b0, chan_bits_t'($urandom()), '1, 1'b1, 1'b1);
    clear();
    clear();
    check(void_flag === 1'b0 && mismatches == 0, "void set twice, then takes back to back");

    start_phase("random steps, takes and void sets");
    for (int unsigned i = 0; i < RANDOM_TICKS; i++) begin
      automatic logic take_in = $urandom_range(9) == 0;
      automatic logic step_in = !take_in && $urandom_range(1);
      if ($urandom_range(15) == 0) chains = 5'($urandom_range(CHANS, 1));
      tick(step_in, chan_bits_t'($urandom()), random_mask($urandom_range(1) == 1),
           $urandom_range(9) == 0, take_in);
    end
    check(mismatches == 0, $sformatf("%0d random cycles", RANDOM_TICKS));

    // Reset in mid-traffic, each followed by an access in the first cycle after it
    for (int round = 0; round < 3; round++) begin
      automatic string access = round == 0 ? "step" : round == 1 ? "take" : "take with void set";
      start_phase($sformatf("reset in traffic, then %s", access));
      chains = 5'($urandom_range(CHANS, 1));
      clear();
      repeat ($urandom_range(20, 5)) tick(1'b1, chan_bits_t'($urandom()), random_mask(1'b0));
      pulse_reset($urandom_range(3, 1), at_once);
      check(at_once, "reset asserts without a clock edge");
      case (round)
        0: tick(1'b1, chan_bits_t'($urandom()), '1);
        1: tick(1'b0, chan_bits_t'($urandom()), '1, 1'b0, 1'b1);
        default: tick(1'b0, chan_bits_t'($urandom()), '1, 1'b1, 1'b1);
      endcase
      repeat (4) tick(1'b1, chan_bits_t'($urandom()), random_mask(1'b0));
      check(mismatches == 0, $sformatf("%s in the first cycle after the reset", access));
    end

    // Two single-bit errors in every chain pair, the diagonal and a few other offsets
    start_phase("error pairs");
    chains = 5'd16;
    for (int a = 0; a < CHANS - 1; a++) error_pairs(a, single_cancelled);
    check(single_cancelled == (CHANS * (CHANS - 1)) / 2, $sformatf(
          "one-position map cancels %0d of 120 diagonal pairs in the model", single_cancelled));

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
