// Core wrapper testbench

`timescale 1ns / 1ps

module tb_wrapper;

  import ctm_pkg::*;
  import tb_wrapper_pkg::*;

  localparam real WRCK_HALF = 5.0;
  localparam real SAMPLE_DELAY = 4.0;
  localparam real RESET_DELAY = 2.0;
  localparam real RELEASE_DELAY = 1.0;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned RANDOM_CYCLES = 100_000;
  localparam int unsigned RANDOM_RESET_PERMILLE = 2;
  localparam int unsigned LONG_SHIFT = 300;
  localparam int unsigned MAX_BITS = 512;
  localparam int unsigned PATH_PROBE = 48;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned STOP_PULSES = 16;
  localparam int unsigned CLOCK_ROUNDS = 240;
  localparam int unsigned MIN_HALF_PS = 2000;
  localparam int unsigned MAX_HALF_PS = 10000;
  localparam int unsigned TEST_MODE_ROUNDS = 60;
  localparam real PIN_SETTLE = 0.001;

  // General wrapper, with two two-bit cells and safe values that differ from reset
  localparam int unsigned NUM_IN = 8;
  localparam int unsigned NUM_OUT = 8;
  localparam int unsigned NUM_CELL2 = 2;
  localparam logic [NUM_IN-1:0] SAFE_IN = 8'h5A;
  localparam logic [NUM_OUT-1:0] SAFE_OUT = 8'hC3;
  localparam logic [NUM_CELL2-1:0] SAFE_CELL2 = 2'b10;
  localparam int unsigned WBR_A = NUM_IN + NUM_OUT + 2 * NUM_CELL2;

  // LIFO core wrapper
  // Inputs are push, pop and eight data bits. Outputs are eight data bits, full and empty. The
  // clock pin has the two-bit cell in its clock pin form.
  localparam int unsigned LIFO_IN = 10;
  localparam int unsigned LIFO_OUT = 10;
  localparam int unsigned LIFO_CELL2 = 1;
  localparam logic [LIFO_OUT-1:0] LIFO_SAFE_OUT = 10'h2A5;
  localparam int unsigned WBR_B = LIFO_IN + LIFO_OUT + 2 * LIFO_CELL2;
  localparam int unsigned LIFO_DEPTH = 10;
  localparam int unsigned IN_PUSH = 0;
  localparam int unsigned IN_POP = 1;
  localparam int unsigned IN_DATA = 2;
  localparam int unsigned OUT_FULL = 8;
  localparam int unsigned OUT_EMPTY = 9;
  localparam int unsigned CLOCK_PRIMARY = LIFO_IN + LIFO_OUT;
  localparam int unsigned CLOCK_PREPARATORY = CLOCK_PRIMARY + 1;

  // Both wrappers share the serial controls, so every load shifts the longer register's length
  localparam int unsigned LOAD_BITS = WBR_B;

  typedef bit [MAX_BITS-1:0] bits_t;

  // Serial controls
  logic wrck = 1'b0;
  logic wrstn = 1'b1;
  logic select_wir = 1'b0;
  logic shift_wr = 1'b0;
  logic capture_wr = 1'b0;
  logic update_wr = 1'b0;
  logic transfer_dr = 1'b0;
  logic wsi = 1'b0;

  // Scan test of the block, shared by both wrappers
  logic test_mode = 1'b0;

  // General wrapper pins
  logic [NUM_IN-1:0] func_in_a = '0;
  logic [NUM_IN-1:0] core_in_a;
  logic [NUM_OUT-1:0] core_out_a = '0;
  logic [NUM_OUT-1:0] func_out_a;
  logic [NUM_CELL2-1:0] func_cell2_a = '0;
  logic [NUM_CELL2-1:0] core_cell2_a;
  logic wso_a;

  // LIFO wrapper pins
  logic [LIFO_IN-1:0] func_in_b = '0;
  logic [LIFO_IN-1:0] core_in_b;
  logic [LIFO_OUT-1:0] core_out_b;
  logic [LIFO_OUT-1:0] func_out_b;
  logic [LIFO_CELL2-1:0] func_cell2_b = '0;
  logic [LIFO_CELL2-1:0] core_cell2_b;
  logic wso_b;

  // LIFO core state
  logic lifo_rst_n = 1'b1;
  logic [7:0] lifo_mem[LIFO_DEPTH];
  logic [3:0] lifo_count;
  logic [7:0] lifo_dout;
  logic lifo_clock;
  logic lifo_push;
  logic lifo_pop;
  logic [7:0] lifo_din;

  // Models and bookkeeping
  wrapper_model model_a = new(
      NUM_IN, NUM_OUT, NUM_CELL2, pins_t'(SAFE_IN), pins_t'(SAFE_OUT), pins_t'(SAFE_CELL2)
  );
  wrapper_model model_b = new(LIFO_IN, LIFO_OUT, LIFO_CELL2, '0, pins_t'(LIFO_SAFE_OUT), '0);
  int passed = 0;
  int failed = 0;
  string test_name = "setup";
  int unsigned rng_state = 32'hC7A3_5EED;
  int unsigned model_edges = 0;
  int unsigned model_errors = 0;
  bit hold_enable = 1'b0;
  pins_t hold_a[3];
  pins_t hold_b[3];
  int unsigned hold_cycles = 0;
  int unsigned hold_errors = 0;
  int unsigned shift_edges[16];

  // Functional clock on the LIFO clock pin and its monitor
  bit func_clock_run = 1'b0;
  bit func_clock_park = 1'b0;
  bit func_clock_parked = 1'b1;
  longint func_edge_ps = -1;
  event func_clock_kick;
  int unsigned func_half_ps = MAX_HALF_PS;
  bit pin_monitor_on = 1'b0;
  longint pin_last_ps = -1;
  longint pin_shortest_ps = 0;
  int unsigned pin_phases = 0;
  int unsigned pin_errors = 0;

  // Clock pin monitor of the test mode phase
  bit test_mode_settled = 1'b0;
  bit test_pin_check = 1'b0;
  int unsigned test_func_edges = 0;
  int unsigned test_pin_edges = 0;
  int unsigned test_pin_errors = 0;
  int unsigned test_held_edges = 0;
  int unsigned test_intest_edges = 0;

  ctm_wrapper #(
      .NUM_IN    (NUM_IN),
      .NUM_OUT   (NUM_OUT),
      .NUM_CELL2 (NUM_CELL2),
      .SAFE_IN   (SAFE_IN),
      .SAFE_OUT  (SAFE_OUT),
      .SAFE_CELL2(SAFE_CELL2)
  ) dut_a (
      .wrck_i       (wrck),
      .wrstn_i      (wrstn),
      .test_mode_i  (test_mode),
      .select_wir_i (select_wir),
      .shift_wr_i   (shift_wr),
      .capture_wr_i (capture_wr),
      .update_wr_i  (update_wr),
      .transfer_dr_i(transfer_dr),
      .wsi_i        (wsi),
      .wso_o        (wso_a),
      .func_in_i    (func_in_a),
      .core_in_o    (core_in_a),
      .core_out_i   (core_out_a),
      .func_out_o   (func_out_a),
      .func_cell2_i (func_cell2_a),
      .core_cell2_o (core_cell2_a)
  );

  ctm_wrapper #(
      .NUM_IN     (LIFO_IN),
      .NUM_OUT    (LIFO_OUT),
      .NUM_CELL2  (LIFO_CELL2),
      .SAFE_IN    ('0),
      .SAFE_OUT   (LIFO_SAFE_OUT),
      .SAFE_CELL2 ('0),
      .CLOCK_CELL2(1'b1),
      .STOP_PULSES(STOP_PULSES)
  ) dut_b (
      .wrck_i       (wrck),
      .wrstn_i      (wrstn),
      .test_mode_i  (test_mode),
      .select_wir_i (select_wir),
      .shift_wr_i   (shift_wr),
      .capture_wr_i (capture_wr),
      .update_wr_i  (update_wr),
      .transfer_dr_i(transfer_dr),
      .wsi_i        (wsi),
      .wso_o        (wso_b),
      .func_in_i    (func_in_b),
      .core_in_o    (core_in_b),
      .core_out_i   (core_out_b),
      .func_out_o   (func_out_b),
      .func_cell2_i (func_cell2_b),
      .core_cell2_o (core_cell2_b)
  );

  // Ten-byte LIFO core, pushing or popping on the rising edge of its clock pin
  assign lifo_clock = core_cell2_b[0];
  assign lifo_push  = core_in_b[IN_PUSH];
  assign lifo_pop   = core_in_b[IN_POP];
  assign lifo_din   = core_in_b[IN_DATA+:8];
  assign core_out_b = {lifo_count == 4'd0, lifo_count == 4'(LIFO_DEPTH), lifo_dout};

  always @(posedge lifo_clock or negedge lifo_rst_n) begin
    if (!lifo_rst_n) begin
      lifo_count <= '0;
      lifo_dout  <= '0;
    end else if (lifo_push && lifo_count < 4'(LIFO_DEPTH)) begin
      lifo_mem[lifo_count] <= lifo_din;
      lifo_count <= lifo_count + 4'd1;
    end else if (lifo_pop && lifo_count != 4'd0) begin
      lifo_dout  <= lifo_mem[lifo_count-4'd1];
      lifo_count <= lifo_count - 4'd1;
    end
  end

  always #(WRCK_HALF) wrck = ~wrck;

  // Run the functional clock, and park it at the requested level when stopped
  always begin
    if (func_clock_run || func_cell2_b[0] != func_clock_park) begin
      func_clock_parked = 1'b0;
      #(real'(func_half_ps) / 1000.0);
      func_cell2_b[0] = ~func_cell2_b[0];
      func_edge_ps = longint'($realtime * 1000.0);
    end else begin
      func_clock_parked = 1'b1;
      @(func_clock_kick);
    end
  end

  // Count functional clock edges for the model of the clock pin
  always @(posedge func_cell2_b[0]) begin
    if (wrstn) model_b.func_rise();
  end

  // Clock pin monitor
  // Every high and low phase on the LIFO clock pin must last at least half a functional clock
  // period.
  always @(core_cell2_b[0]) begin
    longint now_ps;
    longint width_ps;
    now_ps = longint'($realtime * 1000.0);
    if (pin_monitor_on) begin
      if (pin_last_ps >= 0) begin
        width_ps = now_ps - pin_last_ps;
        pin_phases++;
        if (pin_shortest_ps == 0 || width_ps < pin_shortest_ps) pin_shortest_ps = width_ps;
        if (width_ps < longint'(func_half_ps)) begin
          pin_errors++;
          if (pin_errors <= REPORT_LIMIT) begin
            $display("[wrapper] %s: clock pin phase of %0d ps before %0d ps, half period %0d ps",
                     test_name, width_ps, now_ps, func_half_ps);
          end
        end
      end
      pin_last_ps = now_ps;
    end
  end

  // Test mode reaches the pin once the functional clock has been low
  always @(test_mode or negedge func_cell2_b[0]) begin
    if (!test_mode) test_mode_settled = 1'b0;
    else if (!func_cell2_b[0]) test_mode_settled = 1'b1;
  end

  // Test mode pin monitor
  // The LIFO clock pin must take every edge of its functional clock and move at no other time.
  function automatic void test_pin_error(input string what);
    test_pin_errors++;
    if (test_pin_errors <= REPORT_LIMIT)
      $display("[wrapper] %s: %s at %t", test_name, what, $realtime);
  endfunction

  always @(func_cell2_b[0]) begin
    if (test_pin_check) begin
      test_func_edges++;
      if (model_b.instr != CODE_BYPASS) test_held_edges++;
      if (model_b.instr == CODE_INTEST) test_intest_edges++;
      #(PIN_SETTLE);
      if (core_cell2_b[0] !== func_cell2_b[0]) test_pin_error("clock pin missed a functional edge");
    end
  end

  always @(core_cell2_b[0]) begin
    if (test_pin_check) begin
      test_pin_edges++;
      if (func_edge_ps != longint'($realtime * 1000.0)) begin
        test_pin_error("clock pin moved without its functional clock");
      end
    end
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge wrck);
    $display("[wrapper] %s: FAIL: watchdog expired", test_name);
    failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("[wrapper] %s: pass: %s", test_name, what);
    end else begin
      failed++;
      $display("[wrapper] %s: FAIL: %s", test_name, what);
    end
  endfunction

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bits_t rand_bits();
    bits_t value;
    for (int unsigned i = 0; i < MAX_BITS / 32; i++) value[32*i+:32] = rand32();
    return value;
  endfunction

  function automatic bits_t low_bits(input bits_t value, input int unsigned count);
    bits_t mask = '0;
    for (int unsigned i = 0; i < count; i++) mask[i] = 1'b1;
    return value & mask;
  endfunction

  // Register contents after count bits of data were shifted into a register of length
  function automatic bits_t after_shift(input bits_t data, input int unsigned count,
                                        input int unsigned length);
    return low_bits(data >> (count - length), length);
  endfunction

  // Readback of both WBRs against their expected contents
  function automatic bit wbr_match(input bits_t out_a, input bits_t out_b, input bits_t expect_a,
                                   input bits_t expect_b);
    return low_bits(out_a, WBR_A) == expect_a && low_bits(out_b, WBR_B) == expect_b;
  endfunction

  // Serial output that repeats count - delay bits of data after delay bits
  function automatic bit delayed(input bits_t out, input bits_t data, input int unsigned delay,
                                 input int unsigned count);
    return low_bits(out >> delay, count - delay) == low_bits(data, count - delay);
  endfunction

  // Cell outputs that a WBR content gives once updated
  function automatic void update_pins(input bits_t wbr, input int unsigned num_in,
                                      input int unsigned num_out, input int unsigned num_cell2,
                                      output pins_t pins[3]);
    pins[0] = pins_t'(low_bits(wbr, num_in));
    pins[1] = pins_t'(low_bits(wbr >> num_in, num_out));
    pins[2] = '0;
    for (int unsigned k = 0; k < num_cell2; k++) pins[2][k] = wbr[num_in+num_out+2*k];
  endfunction

  function automatic bit same_pins(input pins_t seen[3], input pins_t expected[3]);
    for (int i = 0; i < 3; i++) if (seen[i] != expected[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void outputs_a(output pins_t pins[3]);
    pins[0] = pins_t'(core_in_a);
    pins[1] = pins_t'(func_out_a);
    pins[2] = pins_t'(core_cell2_a);
  endfunction

  function automatic void outputs_b(output pins_t pins[3]);
    pins[0] = pins_t'(core_in_b);
    pins[1] = pins_t'(func_out_b);
    pins[2] = pins_t'(core_cell2_b);
  endfunction

  function automatic bit outputs_are(input pins_t a[3], input pins_t b[3]);
    pins_t seen_a[3];
    pins_t seen_b[3];
    outputs_a(seen_a);
    outputs_b(seen_b);
    return same_pins(seen_a, a) && same_pins(seen_b, b);
  endfunction

  function automatic bit outputs_functional();
    return core_in_a === func_in_a && func_out_a === core_out_a && core_cell2_a === func_cell2_a &&
        core_in_b === func_in_b && func_out_b === core_out_b && core_cell2_b === func_cell2_b;
  endfunction

  function automatic bit outputs_safe();
    return core_in_a === SAFE_IN && func_out_a === SAFE_OUT && core_cell2_a === SAFE_CELL2 &&
        core_in_b === '0 && func_out_b === LIFO_SAFE_OUT && core_cell2_b === '0;
  endfunction

  // Change the functional inputs, while WRCK is low
  function automatic void randomize_inputs();
    func_in_a = NUM_IN'(rand32());
    core_out_a = NUM_OUT'(rand32());
    func_cell2_a = NUM_CELL2'(rand32());
    func_in_b = LIFO_IN'(rand32()) & ~LIFO_IN'((1 << IN_PUSH) | (1 << IN_POP));
  endfunction

  // Compare both wrappers with their models before each WRCK edge, then step the models
  function automatic void compare(input string what, input logic [MAX_PINS-1:0] seen,
                                  input pins_t expected);
    if (seen !== expected) begin
      model_errors++;
      if (model_errors <= REPORT_LIMIT) begin
        $display("[wrapper] %s: %s is %h, model %h at %t", test_name, what, seen, expected,
                 $realtime);
      end
    end
  endfunction

  always @(negedge wrstn) begin
    model_a.reset();
    model_b.reset();
  end

  always begin
    wsc_t controls;
    pins_t in_a;
    pins_t out_a;
    pins_t cell2_a;
    pins_t in_b;
    pins_t out_b;
    pins_t cell2_b;
    bit active;
    bit clock_edge_now;
    pins_t seen_a[3];
    pins_t seen_b[3];

    @(negedge wrck);
    #(SAMPLE_DELAY);
    controls = {select_wir, shift_wr, capture_wr, update_wr, transfer_dr, wsi};
    in_a = pins_t'(func_in_a);
    out_a = pins_t'(core_out_a);
    cell2_a = pins_t'(func_cell2_a);
    in_b = pins_t'(func_in_b);
    out_b = pins_t'(core_out_b);
    cell2_b = pins_t'(func_cell2_b);
    active = wrstn;

    compare("general wso", MAX_PINS'(wso_a), pins_t'(model_a.wso(select_wir)));
    compare("general core_in_o", MAX_PINS'(core_in_a), model_a.core_in(in_a));
    compare("general func_out_o", MAX_PINS'(func_out_a), model_a.func_out(out_a));
    if (!model_a.cell2_matches(pins_t'(core_cell2_a), cell2_a)) begin
      compare("general core_cell2_o", MAX_PINS'(core_cell2_a), model_a.core_cell2(cell2_a));
    end
    compare("LIFO wso", MAX_PINS'(wso_b), pins_t'(model_b.wso(select_wir)));
    compare("LIFO core_in_o", MAX_PINS'(core_in_b), model_b.core_in(in_b));
    compare("LIFO func_out_o", MAX_PINS'(func_out_b), model_b.func_out(out_b));
    // A functional clock edge in the same step as the sample can be seen before or after the pin
    clock_edge_now = func_edge_ps == longint'($realtime * 1000.0);
    if (test_mode) begin
      if (test_mode_settled && !clock_edge_now) begin
        compare("LIFO core_cell2_o in test mode", MAX_PINS'(core_cell2_b), cell2_b);
      end
    end else if (!model_b.cell2_matches(pins_t'(core_cell2_b), cell2_b) && !clock_edge_now) begin
      compare("LIFO core_cell2_o", MAX_PINS'(core_cell2_b), model_b.core_cell2(cell2_b));
    end

    // Hold check of the directed shift tests
    if (hold_enable) begin
      hold_cycles++;
      outputs_a(seen_a);
      outputs_b(seen_b);
      if (!same_pins(seen_a, hold_a) || !same_pins(seen_b, hold_b)) hold_errors++;
    end

    @(posedge wrck);
    if (active) begin
      if (controls.shift) shift_edges[model_a.instr]++;
      model_a.clock(controls, in_a, out_a, cell2_a);
      model_b.clock(controls, in_b, out_b, cell2_b);
      model_edges++;
    end
  end

  // Drive one WRCK cycle, set up while the clock is low, and return WSO before the edge
  task automatic drive(input wsc_t controls, output bit seen_a, output bit seen_b);
    @(negedge wrck);
    {select_wir, shift_wr, capture_wr, update_wr, transfer_dr, wsi} = controls;
    #(SAMPLE_DELAY);
    seen_a = wso_a;
    seen_b = wso_b;
    @(posedge wrck);
  endtask

  task automatic rest();
    @(negedge wrck);
    {select_wir, shift_wr, capture_wr, update_wr, transfer_dr, wsi} = WSC_IDLE;
  endtask

  task automatic shift(input bit select, input bits_t data, input int unsigned count,
                       output bits_t out_a, output bits_t out_b);
    wsc_t controls = WSC_IDLE;
    bit   bit_a;
    bit   bit_b;
    controls.select_wir = select;
    controls.shift = 1'b1;
    out_a = '0;
    out_b = '0;
    for (int unsigned i = 0; i < count; i++) begin
      controls.wsi = data[i];
      drive(controls, bit_a, bit_b);
      out_a[i] = bit_a;
      out_b[i] = bit_b;
    end
    rest();
  endtask

  task automatic load(input bits_t data);
    bits_t unused_a;
    bits_t unused_b;
    shift(1'b0, data, LOAD_BITS, unused_a, unused_b);
  endtask

  task automatic pulse(input wsc_t controls);
    bit unused_a;
    bit unused_b;
    drive(controls, unused_a, unused_b);
    rest();
  endtask

  task automatic update(input bit select);
    wsc_t controls = WSC_IDLE;
    controls.select_wir = select;
    controls.update = 1'b1;
    pulse(controls);
  endtask

  task automatic capture(input bit select);
    wsc_t controls = WSC_IDLE;
    controls.select_wir = select;
    controls.capture = 1'b1;
    pulse(controls);
  endtask

  task automatic transfer();
    wsc_t controls = WSC_IDLE;
    controls.transfer = 1'b1;
    pulse(controls);
  endtask

  task automatic load_instr(input bit [3:0] code);
    bits_t unused_a;
    bits_t unused_b;
    shift(1'b1, bits_t'(code), 4, unused_a, unused_b);
    update(1'b1);
  endtask

  task automatic read_instr(output bit [3:0] code_a, output bit [3:0] code_b);
    bits_t out_a;
    bits_t out_b;
    capture(1'b1);
    shift(1'b1, '0, 4, out_a, out_b);
    code_a = out_a[3:0];
    code_b = out_b[3:0];
  endtask

  // Pulse WRSTN low in the high phase of WRCK and release it in a low phase
  task automatic pulse_reset();
    @(posedge wrck);
    #(RESET_DELAY);
    wrstn = 1'b0;
    @(negedge wrck);
    @(negedge wrck);
    #(RELEASE_DELAY);
    wrstn = 1'b1;
  endtask

  task automatic start_test(input string name);
    test_name = name;
    $display("[wrapper] %s: start at %t", name, $realtime);
  endtask

  task automatic finish_test(input int unsigned errors_before);
    check(model_errors == errors_before, "both wrappers match their models at every WRCK edge");
  endtask

  // Reset state and the functional path
  task automatic test_reset();
    int unsigned errors_before = model_errors;
    bit [3:0] code_a;
    bit [3:0] code_b;
    start_test("reset");
    pulse_reset();
    read_instr(code_a, code_b);
    check(code_a == CODE_BYPASS && code_b == CODE_BYPASS, "WRSTN loads WS_BYPASS into the WIR");
    for (int i = 0; i < 4; i++) begin
      @(negedge wrck);
      randomize_inputs();
      #(SAMPLE_DELAY);
      check(outputs_functional(), $sformatf("outputs follow functional inputs %0d", i));
    end
    finish_test(errors_before);
  endtask

  // Every WIR code: shift path, decode and the data register it selects
  task automatic test_instructions();
    int unsigned errors_before = model_errors;
    string what;
    bits_t out_a;
    bits_t out_b;
    bits_t data;
    bit [3:0] code_a;
    bit [3:0] code_b;
    int unsigned length_a;
    int unsigned length_b;
    start_test("instructions");
    for (int code = 0; code < 16; code++) begin
      shift(1'b1, bits_t'(code), 4, out_a, out_b);
      shift(1'b1, bits_t'(code), 4, out_a, out_b);
      what = $sformatf("code %h passes through the WIR shift stage", code);
      check(out_a[3:0] == code && out_b[3:0] == code, what);
      update(1'b1);
      read_instr(code_a, code_b);
      what = $sformatf("code %h reads back as instruction %h", code, decode(code));
      check(code_a == decode(code) && code_b == decode(code), what);

      // Probe the serial path length of the selected register
      length_a = selects_wbr(decode(code)) ? WBR_A : 1;
      length_b = selects_wbr(decode(code)) ? WBR_B : 1;
      data = rand_bits();
      data[PATH_PROBE-1] = 1'b1;
      shift(1'b0, data, PATH_PROBE, out_a, out_b);
      what = $sformatf("code %h selects a data register of %0d and %0d bits", code, length_a,
                       length_b);
      check(delayed(out_a, data, length_a, PATH_PROBE) && delayed(out_b, data, length_b, PATH_PROBE
            ), what);

      // WBY captures 0
      if (!selects_wbr(decode(code))) begin
        capture(1'b0);
        shift(1'b0, '0, 1, out_a, out_b);
        check(out_a[0] == 1'b0 && out_b[0] == 1'b0, $sformatf("code %h: WBY captures 0", code));
      end
    end
    finish_test(errors_before);
  endtask

  // WBR shift path and readback
  task automatic test_readback();
    int unsigned errors_before = model_errors;
    bits_t expect_a;
    bits_t expect_b;
    string what;
    bits_t data;
    bits_t out_a;
    bits_t out_b;
    start_test("readback");
    for (int i = 0; i < 2; i++) begin
      bit [3:0] code = i == 0 ? CODE_EXTEST : CODE_INTEST;
      load_instr(code);
      for (int round = 0; round < 4; round++) begin
        data = rand_bits();
        load(data);
        shift(1'b0, rand_bits(), LOAD_BITS, out_a, out_b);
        expect_a = after_shift(data, LOAD_BITS, WBR_A);
        expect_b = after_shift(data, LOAD_BITS, WBR_B);
        what = $sformatf("instruction %h: bit i of a readback is the old content of flop i", code);
        check(wbr_match(out_a, out_b, expect_a, expect_b), what);
      end
    end
    finish_test(errors_before);
  endtask

  // Capture into input, output and two-bit cells
  task automatic test_capture();
    int unsigned errors_before = model_errors;
    string what;
    bits_t data;
    bits_t out_a;
    bits_t out_b;
    bits_t expect_a;
    bits_t expect_b;
    logic [LIFO_OUT-1:0] lifo_outputs;
    bit [3:0] codes[5] = '{CODE_EXTEST, CODE_INTEST, CODE_BYPASS, CODE_SAFE, CODE_CLAMP};
    start_test("capture");
    foreach (codes[c]) begin
      load_instr(CODE_EXTEST);
      data = rand_bits();
      load(data);
      expect_a = after_shift(data, LOAD_BITS, WBR_A);
      expect_b = after_shift(data, LOAD_BITS, WBR_B);
      load_instr(codes[c]);
      randomize_inputs();
      lifo_outputs = core_out_b;
      capture(1'b0);
      if (selects_wbr(codes[c])) begin
        for (int unsigned i = 0; i < NUM_IN; i++) expect_a[i] = func_in_a[i];
        for (int unsigned j = 0; j < NUM_OUT; j++) expect_a[NUM_IN+j] = core_out_a[j];
        for (int unsigned k = 0; k < NUM_CELL2; k++) expect_a[NUM_IN+NUM_OUT+2*k] = func_cell2_a[k];
        for (int unsigned i = 0; i < LIFO_IN; i++) expect_b[i] = func_in_b[i];
        for (int unsigned j = 0; j < LIFO_OUT; j++) expect_b[LIFO_IN+j] = lifo_outputs[j];
        expect_b[CLOCK_PRIMARY] = func_cell2_b[0];
      end else begin
        // UpdateWR and TransferDR leave the WBR alone too
        update(1'b0);
        transfer();
      end
      load_instr(CODE_EXTEST);
      shift(1'b0, '0, LOAD_BITS, out_a, out_b);
      what = selects_wbr(codes[c]) ? "captures every cell input" : "leaves the WBR unchanged";
      what = $sformatf("instruction %h %s", codes[c], what);
      check(wbr_match(out_a, out_b, expect_a, expect_b), what);
    end
    finish_test(errors_before);
  endtask

  // Update, and outputs held through the next load
  task automatic test_update();
    int unsigned errors_before = model_errors;
    string what;
    bits_t data;
    pins_t expect_a[3];
    pins_t expect_b[3];
    start_test("update");
    for (int i = 0; i < 2; i++) begin
      bit [3:0] code = i == 0 ? CODE_EXTEST : CODE_INTEST;
      load_instr(code);
      data = rand_bits();
      load(data);
      update(1'b0);
      update_pins(after_shift(data, LOAD_BITS, WBR_A), NUM_IN, NUM_OUT, NUM_CELL2, expect_a);
      update_pins(after_shift(data, LOAD_BITS, WBR_B), LIFO_IN, LIFO_OUT, LIFO_CELL2, expect_b);
      what = $sformatf("instruction %h drives the update values", code);
      check(outputs_are(expect_a, expect_b), what);

      randomize_inputs();
      hold_a = expect_a;
      hold_b = expect_b;
      hold_cycles = 0;
      hold_errors = 0;
      hold_enable = 1'b1;
      data = rand_bits();
      load(data);
      hold_enable = 1'b0;
      what = $sformatf("instruction %h holds the outputs through a WBR load", code);
      check(hold_errors == 0 && hold_cycles >= LOAD_BITS, what);

      update(1'b0);
      update_pins(after_shift(data, LOAD_BITS, WBR_A), NUM_IN, NUM_OUT, NUM_CELL2, expect_a);
      update_pins(after_shift(data, LOAD_BITS, WBR_B), LIFO_IN, LIFO_OUT, LIFO_CELL2, expect_b);
      what = $sformatf("instruction %h drives the new load after UpdateWR", code);
      check(outputs_are(expect_a, expect_b), what);
    end
    finish_test(errors_before);
  endtask

  // Two-bit cells: one load gives alternating values through TransferDR
  task automatic test_transfer();
    int unsigned errors_before = model_errors;
    bits_t data;
    bits_t wbr_a;
    bits_t wbr_b;
    bits_t out_a;
    bits_t out_b;
    bits_t swapped_a;
    bits_t swapped_b;
    pins_t first_a[3];
    pins_t first_b[3];
    pins_t second_a[3];
    pins_t second_b[3];
    start_test("transfer");
    load_instr(CODE_EXTEST);
    data = rand_bits();

    // Make every primary differ from its preparatory flop
    for (int unsigned k = 0; k < NUM_CELL2; k++) begin
      data[LOAD_BITS-WBR_A+NUM_IN+NUM_OUT+2*k+1] = ~data[LOAD_BITS-WBR_A+NUM_IN+NUM_OUT+2*k];
    end
    data[CLOCK_PREPARATORY] = ~data[CLOCK_PRIMARY];
    wbr_a = after_shift(data, LOAD_BITS, WBR_A);
    wbr_b = after_shift(data, LOAD_BITS, WBR_B);
    swapped_a = wbr_a;
    swapped_b = wbr_b;
    for (int unsigned k = 0; k < NUM_CELL2; k++) begin
      swapped_a[NUM_IN+NUM_OUT+2*k]   = wbr_a[NUM_IN+NUM_OUT+2*k+1];
      swapped_a[NUM_IN+NUM_OUT+2*k+1] = wbr_a[NUM_IN+NUM_OUT+2*k];
    end
    swapped_b[CLOCK_PRIMARY] = wbr_b[CLOCK_PREPARATORY];
    swapped_b[CLOCK_PREPARATORY] = wbr_b[CLOCK_PRIMARY];
    update_pins(wbr_a, NUM_IN, NUM_OUT, NUM_CELL2, first_a);
    update_pins(wbr_b, LIFO_IN, LIFO_OUT, LIFO_CELL2, first_b);
    update_pins(swapped_a, NUM_IN, NUM_OUT, NUM_CELL2, second_a);
    update_pins(swapped_b, LIFO_IN, LIFO_OUT, LIFO_CELL2, second_b);

    load(data);
    update(1'b0);
    check(outputs_are(first_a, first_b), "first UpdateWR drives the primary values");
    transfer();
    check(outputs_are(first_a, first_b), "TransferDR alone leaves the outputs");
    update(1'b0);
    check(outputs_are(second_a, second_b), "second UpdateWR drives the preparatory values");
    transfer();
    update(1'b0);
    check(outputs_are(first_a, first_b), "a further transfer and update return the primary values");

    // Two swaps restore the load, shifting the same data in again
    shift(1'b0, data, LOAD_BITS, out_a, out_b);
    check(wbr_match(out_a, out_b, wbr_a, wbr_b),
          "two transfers restore the load, and one-bit cells are untouched");
    transfer();
    shift(1'b0, '0, LOAD_BITS, out_a, out_b);
    check(wbr_match(out_a, out_b, swapped_a, swapped_b),
          "one transfer swaps the primary and preparatory flops");
    finish_test(errors_before);
  endtask

  // Long shift while WS_SAFE or WS_CLAMP drives the outputs
  task automatic test_safe_clamp();
    int unsigned errors_before = model_errors;
    bits_t expect_a;
    bits_t expect_b;
    string what;
    bits_t first;
    bits_t second;
    bits_t data;
    bits_t out_a;
    bits_t out_b;
    pins_t first_a[3];
    pins_t first_b[3];
    wsc_t controls;
    start_test("safe_clamp");
    for (int i = 0; i < 2; i++) begin
      bit [3:0] code = i == 0 ? CODE_SAFE : CODE_CLAMP;

      // Update one load and leave a second in the WBR
      load_instr(CODE_EXTEST);
      first = rand_bits();
      load(first);
      update(1'b0);
      second = rand_bits();
      load(second);
      update_pins(after_shift(first, LOAD_BITS, WBR_A), NUM_IN, NUM_OUT, NUM_CELL2, first_a);
      update_pins(after_shift(first, LOAD_BITS, WBR_B), LIFO_IN, LIFO_OUT, LIFO_CELL2, first_b);

      load_instr(code);
      if (code == CODE_SAFE) begin
        check(outputs_safe(), "WS_SAFE drives every safe value");
        outputs_a(hold_a);
        outputs_b(hold_b);
      end else begin
        check(outputs_are(first_a, first_b), "WS_CLAMP keeps the values updated before it");
        hold_a = first_a;
        hold_b = first_b;
      end

      randomize_inputs();
      hold_cycles = 0;
      hold_errors = 0;
      hold_enable = 1'b1;
      data = rand_bits();
      shift(1'b0, data, LONG_SHIFT, out_a, out_b);
      what = $sformatf("instruction %h shifts through WBY", code);
      check(delayed(out_a, data, 1, LONG_SHIFT) && delayed(out_b, data, 1, LONG_SHIFT), what);
      controls = WSC_IDLE;
      controls.capture = 1'b1;
      controls.update = 1'b1;
      controls.transfer = 1'b1;
      pulse(controls);
      update(1'b0);
      transfer();
      randomize_inputs();
      shift(1'b0, rand_bits(), LONG_SHIFT, out_a, out_b);
      hold_enable = 1'b0;
      what = $sformatf("instruction %h holds every output through %0d shifts and DR pulses", code,
                       2 * LONG_SHIFT);
      check(hold_errors == 0 && hold_cycles >= 2 * LONG_SHIFT, what);

      // Back under WS_EXTEST the first load drives and the second is still in the WBR
      load_instr(CODE_EXTEST);
      what = $sformatf("instruction %h left the update flops alone", code);
      check(outputs_are(first_a, first_b), what);
      shift(1'b0, '0, LOAD_BITS, out_a, out_b);
      expect_a = after_shift(second, LOAD_BITS, WBR_A);
      expect_b = after_shift(second, LOAD_BITS, WBR_B);
      what = $sformatf("instruction %h left the WBR alone", code);
      check(wbr_match(out_a, out_b, expect_a, expect_b), what);
    end
    finish_test(errors_before);
  endtask

  // ShiftWR takes precedence, then CaptureWR over TransferDR
  task automatic test_precedence();
    int unsigned errors_before = model_errors;
    bits_t data;
    bits_t wbr_a;
    bits_t wbr_b;
    bits_t out_a;
    bits_t out_b;
    pins_t first_a[3];
    pins_t first_b[3];
    wsc_t controls;
    bit [3:0] code_a;
    bit [3:0] code_b;
    logic [LIFO_OUT-1:0] lifo_outputs;
    start_test("precedence");
    load_instr(CODE_EXTEST);
    data = rand_bits();
    load(data);
    update(1'b0);
    wbr_a = after_shift(data, LOAD_BITS, WBR_A);
    wbr_b = after_shift(data, LOAD_BITS, WBR_B);
    update_pins(wbr_a, NUM_IN, NUM_OUT, NUM_CELL2, first_a);
    update_pins(wbr_b, LIFO_IN, LIFO_OUT, LIFO_CELL2, first_b);

    // Leave the inverted load in the WBR, so that an update would show
    data = ~data;
    load(data);
    wbr_a = after_shift(data, LOAD_BITS, WBR_A);
    wbr_b = after_shift(data, LOAD_BITS, WBR_B);
    controls = WSC_IDLE;
    controls.shift = 1'b1;
    controls.capture = 1'b1;
    controls.update = 1'b1;
    controls.transfer = 1'b1;
    controls.wsi = 1'b1;
    pulse(controls);
    check(outputs_are(first_a, first_b), "UpdateWR has no effect while ShiftWR is high");
    shift(1'b0, '0, LOAD_BITS, out_a, out_b);
    wbr_a = (wbr_a >> 1) | (bits_t'(1) << (WBR_A - 1));
    wbr_b = (wbr_b >> 1) | (bits_t'(1) << (WBR_B - 1));
    check(wbr_match(out_a, out_b, wbr_a, wbr_b),
          "CaptureWR and TransferDR have no effect while ShiftWR is high");

    // Capture wins over transfer, and the preparatory flop keeps its value
    load(data);
    randomize_inputs();
    lifo_outputs = core_out_b;
    controls = WSC_IDLE;
    controls.capture = 1'b1;
    controls.transfer = 1'b1;
    pulse(controls);
    shift(1'b0, '0, LOAD_BITS, out_a, out_b);
    wbr_a = after_shift(data, LOAD_BITS, WBR_A);
    wbr_b = after_shift(data, LOAD_BITS, WBR_B);
    for (int unsigned i = 0; i < NUM_IN; i++) wbr_a[i] = func_in_a[i];
    for (int unsigned j = 0; j < NUM_OUT; j++) wbr_a[NUM_IN+j] = core_out_a[j];
    for (int unsigned k = 0; k < NUM_CELL2; k++) wbr_a[NUM_IN+NUM_OUT+2*k] = func_cell2_a[k];
    for (int unsigned i = 0; i < LIFO_IN; i++) wbr_b[i] = func_in_b[i];
    for (int unsigned j = 0; j < LIFO_OUT; j++) wbr_b[LIFO_IN+j] = lifo_outputs[j];
    wbr_b[CLOCK_PRIMARY] = func_cell2_b[0];
    check(wbr_match(out_a, out_b, wbr_a, wbr_b), "CaptureWR takes precedence over TransferDR");

    // The WIR ignores UpdateWR while it shifts
    controls = WSC_IDLE;
    controls.select_wir = 1'b1;
    controls.shift = 1'b1;
    controls.update = 1'b1;
    controls.capture = 1'b1;
    for (int i = 0; i < 4; i++) begin
      controls.wsi = CODE_SAFE[i];
      pulse(controls);
    end
    read_instr(code_a, code_b);
    check(code_a == CODE_EXTEST && code_b == CODE_EXTEST,
          "the WIR ignores CaptureWR and UpdateWR while it shifts");
    finish_test(errors_before);
  endtask

  // WRSTN asserted in the middle of a WBR shift
  task automatic test_reset_in_shift();
    int unsigned errors_before = model_errors;
    bit resumed;
    bits_t data;
    bits_t out_a;
    bits_t out_b;
    bit [3:0] code_a;
    bit [3:0] code_b;
    pins_t zero[3];
    bit functional_at_reset;
    start_test("reset_in_shift");
    load_instr(CODE_INTEST);
    data = rand_bits();
    load(data);
    update(1'b0);
    randomize_inputs();
    data = rand_bits();
    fork
      shift(1'b0, data, 2 * LOAD_BITS, out_a, out_b);
      begin
        repeat (7) @(posedge wrck);
        #(RESET_DELAY);
        wrstn = 1'b0;
        #(RELEASE_DELAY);
        functional_at_reset = outputs_functional();
        repeat (2) @(negedge wrck);
        #(RELEASE_DELAY);
        wrstn = 1'b1;
      end
    join
    check(functional_at_reset, "WRSTN returns the outputs to the functional path at once");

    // The shift after the release went through WBY
    resumed = delayed(out_a >> 10, data >> 10, 1, 2 * LOAD_BITS - 10);
    resumed &= delayed(out_b >> 10, data >> 10, 1, 2 * LOAD_BITS - 10);
    check(resumed, "the shift resumes through WBY in the first cycle after the release");
    read_instr(code_a, code_b);
    check(code_a == CODE_BYPASS && code_b == CODE_BYPASS, "WRSTN in mid-shift loads WS_BYPASS");
    load_instr(CODE_EXTEST);
    zero = '{default: '0};
    check(outputs_are(zero, zero), "WRSTN clears every update flop");
    shift(1'b0, '0, LOAD_BITS, out_a, out_b);
    check(wbr_match(out_a, out_b, '0, '0), "WRSTN clears every WBR flop");
    finish_test(errors_before);
  endtask

  // The LIFO example: push 31h and A8h through the clock pin's two-bit cell, then pop both
  function automatic bits_t lifo_vector(input bit push, input bit pop, input bit [7:0] data);
    bits_t vector = '0;
    vector[IN_PUSH] = push;
    vector[IN_POP] = pop;
    vector[IN_DATA+:8] = data;
    vector[CLOCK_PRIMARY] = 1'b0;
    vector[CLOCK_PREPARATORY] = 1'b1;
    return vector;
  endfunction

  task automatic test_lifo();
    int unsigned errors_before = model_errors;
    string what;
    bits_t out_a;
    bits_t out_b;
    bit [7:0] popped;
    start_test("lifo");
    pulse_reset();
    lifo_rst_n = 1'b0;
    #(RELEASE_DELAY);
    lifo_rst_n = 1'b1;
    func_in_b = '0;
    func_cell2_b = '0;
    load_instr(CODE_INTEST);

    // Vectors 1 and 2 push with Update, Transfer, Update
    for (int i = 0; i < 2; i++) begin
      bit [7:0] value = i == 0 ? 8'h31 : 8'hA8;
      load(lifo_vector(1'b1, 1'b0, value));
      update(1'b0);
      what = $sformatf("vector %0d drives push with data %h and the clock low", i + 1, value);
      check(lifo_clock == 1'b0 && lifo_push && lifo_din == value, what);
      transfer();
      update(1'b0);
      what = $sformatf("the second update raises the clock and pushes %h", value);
      check(lifo_clock == 1'b1 && lifo_count == 4'(i + 1), what);
    end

    // Vectors 3 and 4 pop with Update, Transfer, Update, Capture
    load(lifo_vector(1'b0, 1'b1, 8'h00));
    update(1'b0);
    transfer();
    update(1'b0);
    capture(1'b0);
    shift(1'b0, lifo_vector(1'b0, 1'b1, 8'h00), LOAD_BITS, out_a, out_b);
    popped = out_b[LIFO_IN+:8];
    what   = $sformatf("the first capture returns A8h (seen %h)", popped);
    check(popped == 8'hA8 && !out_b[LIFO_IN+OUT_EMPTY] && !out_b[LIFO_IN+OUT_FULL], what);
    update(1'b0);
    transfer();
    update(1'b0);
    capture(1'b0);
    shift(1'b0, '0, LOAD_BITS, out_a, out_b);
    popped = out_b[LIFO_IN+:8];
    what   = $sformatf("the second capture returns 31h and empty (seen %h)", popped);
    check(popped == 8'h31 && out_b[LIFO_IN+OUT_EMPTY], what);

    // Fill the LIFO through the wrapper until it reports full
    for (int n = 0; n < LIFO_DEPTH; n++) begin
      load(lifo_vector(1'b1, 1'b0, 8'(n)));
      update(1'b0);
      transfer();
      update(1'b0);
    end
    capture(1'b0);
    shift(1'b0, '0, LOAD_BITS, out_a, out_b);
    check(out_b[LIFO_IN+OUT_FULL] && !out_b[LIFO_IN+OUT_EMPTY],
          "ten pushes through the wrapper fill the LIFO");

    // Back in WS_BYPASS the functional pins drive the core
    load_instr(CODE_BYPASS);
    @(negedge wrck);
    func_in_b[IN_POP] = 1'b1;
    @(negedge wrck);
    func_cell2_b[0] = 1'b1;
    @(negedge wrck);
    func_cell2_b[0]   = 1'b0;
    func_in_b[IN_POP] = 1'b0;
    #(SAMPLE_DELAY);
    check(func_out_b[7:0] == 8'h09 && lifo_count == 4'(LIFO_DEPTH - 1),
          "under WS_BYPASS a functional clock pops the last byte");
    finish_test(errors_before);
  endtask

  // Random controls, inputs and resets against the models
  task automatic test_random();
    int unsigned errors_before = model_errors;
    string what;
    wsc_t controls;
    bit all_seen;
    start_test("random");
    pulse_reset();
    foreach (shift_edges[i]) shift_edges[i] = 0;
    for (int unsigned n = 0; n < RANDOM_CYCLES; n++) begin
      controls.select_wir = (rand32() % 100) < 30;
      controls.shift = (rand32() % 100) < 50;
      controls.capture = (rand32() % 100) < 15;
      controls.update = (rand32() % 100) < 15;
      controls.transfer = (rand32() % 100) < 15;
      controls.wsi = rand32() % 2 == 1;
      @(negedge wrck);
      {select_wir, shift_wr, capture_wr, update_wr, transfer_dr, wsi} = controls;
      if (rand32() % 4 == 0) randomize_inputs();
      if (rand32() % 8 == 0) func_cell2_b = ~func_cell2_b;
      @(posedge wrck);
      if (rand32() % 1000 < RANDOM_RESET_PERMILLE) begin
        #(RESET_DELAY);
        wrstn = 1'b0;
        @(negedge wrck);
        #(RELEASE_DELAY);
        wrstn = 1'b1;
      end
      if (n % 25000 == 24999) $display("[wrapper] random: %0d cycles", n + 1);
    end
    rest();
    all_seen = 1'b1;
    for (int i = CODE_BYPASS; i <= CODE_CLAMP; i++) begin
      if (shift_edges[i] == 0) all_seen = 1'b0;
    end
    what = $sformatf(
        "shifts ran under every instruction (%0d %0d %0d %0d %0d)",
        shift_edges[0],
        shift_edges[1],
        shift_edges[2],
        shift_edges[3],
        shift_edges[4]
    );
    check(all_seen, what);
    finish_test(errors_before);
  endtask

  // Stop the functional clock at a level and wait until it rests there
  task automatic park_clock(input bit level);
    func_clock_park = level;
    func_clock_run  = 1'b0;
    ->func_clock_kick;
    wait (func_clock_parked && func_cell2_b[0] == level);
  endtask

  // Start the functional clock with a new half period
  task automatic run_clock(input int unsigned half_ps);
    park_clock(func_cell2_b[0]);
    #(SAMPLE_DELAY);
    func_half_ps   = half_ps;
    func_clock_run = 1'b1;
    ->func_clock_kick;
  endtask

  // Clock pin switches in both directions, with the functional clock running or stopped
  task automatic test_clock_pin();
    int unsigned errors_before = model_errors;
    int unsigned closes[2] = '{0, 0};
    int unsigned opens[2] = '{0, 0};
    int unsigned stopped_high = 0;
    bit [3:0] wbr_codes[4] = '{CODE_EXTEST, CODE_INTEST, CODE_SAFE, CODE_CLAMP};
    bit [3:0] bypass_codes[2] = '{CODE_BYPASS, 4'h9};
    bit [3:0] current;
    bit [3:0] code;
    bit running;
    string what;
    start_test("clock_pin");
    park_clock(1'b0);
    pulse_reset();
    current = CODE_BYPASS;
    run_clock(MIN_HALF_PS + rand32() % (MAX_HALF_PS - MIN_HALF_PS + 1));
    repeat (4) @(negedge wrck);
    pin_last_ps = -1;
    pin_shortest_ps = 0;
    pin_phases = 0;
    pin_errors = 0;
    pin_monitor_on = 1'b1;

    for (int unsigned round = 0; round < CLOCK_ROUNDS; round++) begin
      // Stop the clock high or low in one round of five, otherwise run it at a new period
      running = rand32() % 5 != 0;
      if (running) begin
        run_clock(MIN_HALF_PS + rand32() % (MAX_HALF_PS - MIN_HALF_PS + 1));
      end else begin
        park_clock(rand32() % 2 == 1);
        if (func_cell2_b[0]) stopped_high++;
      end

      // Move the pin off or onto the functional clock in most rounds
      if (current == CODE_BYPASS) begin
        code = rand32() % 5 == 0 ? bypass_codes[rand32()%2] : wbr_codes[rand32()%4];
      end else begin
        code = rand32() % 5 == 0 ? wbr_codes[rand32()%4] : bypass_codes[rand32()%2];
      end
      load_instr(code);
      if (current == CODE_BYPASS && decode(code) != CODE_BYPASS) closes[running]++;
      if (current != CODE_BYPASS && decode(code) == CODE_BYPASS) opens[running]++;
      current = decode(code);

      // Give the switch its pulses, then drive update values onto the pin
      still_round(current);
      if (round % 60 == 59) begin
        $display("[wrapper] clock_pin: %0d rounds, %0d pin phases, shortest %0d ps", round + 1,
                 pin_phases, pin_shortest_ps);
      end
    end
    close_pin_monitor(CLOCK_ROUNDS);
    what =
        $sformatf("switches with the clock running: %0d off and %0d onto it", closes[1], opens[1]);
    check(closes[1] >= CLOCK_ROUNDS / 8 && opens[1] >= CLOCK_ROUNDS / 8, what);
    what = $sformatf(
        "switches with the clock stopped: %0d off and %0d onto it, %0d rounds high",
        closes[0],
        opens[0],
        stopped_high
    );
    check(closes[0] > 0 && opens[0] > 0 && stopped_high > 0, what);
    finish_test(errors_before);
  endtask

  // Pulse WRSTN and set test mode while it is low
  task automatic reset_to_test_mode(input bit mode);
    @(posedge wrck);
    #(RESET_DELAY);
    wrstn = 1'b0;
    @(negedge wrck);
    test_mode = mode;
    @(negedge wrck);
    #(RELEASE_DELAY);
    wrstn = 1'b1;
  endtask

  function automatic int unsigned random_half();
    return MIN_HALF_PS + rand32() % (MAX_HALF_PS - MIN_HALF_PS + 1);
  endfunction

  // Drive WIR codes and WBR loads with push and pop low, the clock running or stopped
  task automatic wrapper_round(input bit [3:0] code, input bit may_stop,
                               inout int unsigned restarts);
    if (may_stop && rand32() % 4 == 0) begin
      park_clock(rand32() % 2 == 1);
    end else begin
      if (!func_clock_run) restarts++;
      run_clock(random_half());
    end
    load_instr(code);
    still_round(code);
  endtask

  // Stop the pin monitor and check the shortest phase it saw
  task automatic close_pin_monitor(input int unsigned min_phases);
    string what;
    pin_monitor_on = 1'b0;
    park_clock(1'b0);

    what = $sformatf(
        "no clock pin phase under half a functional period (%0d phases, shortest %0d ps)",
        pin_phases,
        pin_shortest_ps
    );
    check(pin_errors == 0 && pin_phases > min_phases, what);
  endtask

  // Load the WBR with push and pop low and update it, or give the bypass its pulses
  task automatic still_round(input bit [3:0] code);
    bits_t data;
    bits_t out_a;
    bits_t out_b;
    if (selects_wbr(code)) begin
      repeat (1 + rand32() % 3) begin
        data = rand_bits();
        data[IN_PUSH] = 1'b0;
        data[IN_POP] = 1'b0;
        load(data);
        update(1'b0);
        if (rand32() % 2 == 0) begin
          transfer();
          update(1'b0);
        end
      end
    end else begin
      shift(1'b0, rand_bits(), STOP_PULSES + rand32() % 8, out_a, out_b);
    end
    repeat (rand32() % 4) @(negedge wrck);
  endtask

  function automatic void start_test_pins();
    test_func_edges = 0;
    test_pin_edges = 0;
    test_pin_errors = 0;
    test_held_edges = 0;
    test_intest_edges = 0;
    test_pin_check = 1'b1;
  endfunction

  // Test mode: the LIFO clock pin carries its functional clock whatever the wrapper does
  task automatic test_test_mode();
    int unsigned errors_before = model_errors;
    int unsigned restarts = 0;
    int unsigned unused = 0;
    bit [3:0] codes[6] = '{
        CODE_BYPASS,
        CODE_EXTEST,
        CODE_INTEST,
        CODE_INTEST,
        CODE_SAFE,
        CODE_CLAMP
    };
    string what;
    start_test("test_mode");
    pin_last_ps = -1;
    pin_shortest_ps = 0;
    pin_phases = 0;
    pin_errors = 0;

    // Enter test mode with WRSTN low and the clock stopped high
    park_clock(1'b1);
    reset_to_test_mode(1'b1);
    run_clock(random_half());
    wait (test_mode_settled);
    pin_monitor_on = 1'b1;
    start_test_pins();

    // Instructions, held values and clock stops in test mode
    for (int unsigned round = 0; round < TEST_MODE_ROUNDS; round++) begin
      wrapper_round(codes[rand32()%6], 1'b1, restarts);
      if (round % 20 == 19) begin
        $display("[wrapper] test_mode: %0d rounds, %0d functional edges, %0d pin edges", round + 1,
                 test_func_edges, test_pin_edges);
      end
    end

    // Leave test mode under WS_BYPASS once the switch back has completed
    run_clock(random_half());
    load_instr(CODE_BYPASS);
    repeat (OPEN_RISES + 1) @(posedge func_cell2_b[0]);
    @(negedge wrck);
    test_pin_check = 1'b0;
    test_mode = 1'b0;
    what = $sformatf(
        "the clock pin took all %0d functional edges and moved %0d times",
        test_func_edges,
        test_pin_edges
    );
    check(test_pin_errors == 0 && test_pin_edges == test_func_edges && test_func_edges > 0, what);
    what = $sformatf(
        "edges with a held value %0d, under WS_INTEST %0d, clock restarts %0d",
        test_held_edges,
        test_intest_edges,
        restarts
    );
    check(test_held_edges > 0 && test_intest_edges > 0 && restarts > 0, what);

    // Switch the pin off and onto its clock with test mode clear
    for (int unsigned round = 0; round < TEST_MODE_ROUNDS / 2; round++) begin
      wrapper_round(round % 2 == 0 ? codes[1+rand32()%5] : CODE_BYPASS, 1'b0, unused);
    end
    check(model_errors == errors_before,
          "with test mode clear again the clock pin switches as before");

    // Enter and leave test mode with WRSTN low and the clock running
    reset_to_test_mode(1'b1);
    wait (test_mode_settled);
    start_test_pins();
    for (int unsigned round = 0; round < TEST_MODE_ROUNDS / 4; round++) begin
      wrapper_round(round % 2 == 0 ? CODE_INTEST : codes[rand32()%6], 1'b0, unused);
    end
    test_pin_check = 1'b0;
    reset_to_test_mode(1'b0);
    what = $sformatf("entered under WRSTN, the clock pin took all %0d functional edges",
                     test_func_edges);
    check(test_pin_errors == 0 && test_pin_edges == test_func_edges && test_intest_edges > 0, what);
    for (int unsigned round = 0; round < TEST_MODE_ROUNDS / 4; round++) begin
      wrapper_round(round % 2 == 0 ? CODE_INTEST : CODE_BYPASS, 1'b0, unused);
    end
    close_pin_monitor(TEST_MODE_ROUNDS);
    finish_test(errors_before);
  endtask

  initial begin
    $display("[wrapper] general wrapper WBR %0d bits, LIFO wrapper WBR %0d bits", WBR_A, WBR_B);
    model_b.set_clock_pins(pins_t'(1), STOP_PULSES);
    #(RELEASE_DELAY);
    wrstn = 1'b0;
    lifo_rst_n = 1'b0;
    #(RELEASE_DELAY);
    wrstn = 1'b1;
    lifo_rst_n = 1'b1;

    test_reset();
    test_instructions();
    test_readback();
    test_capture();
    test_update();
    test_transfer();
    test_safe_clamp();
    test_precedence();
    test_reset_in_shift();
    test_test_mode();
    test_lifo();
    test_random();
    test_clock_pin();

    check(model_edges > RANDOM_CYCLES, $sformatf("the models followed %0d edges", model_edges));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
