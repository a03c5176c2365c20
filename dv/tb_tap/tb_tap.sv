// TAP testbench

`timescale 1ns / 1ps

module tb_tap;

  import ctm_pkg::*;

  localparam logic [31:0] IDCODE = 32'h1C7A_0001;
  localparam real TCK_HALF = 10.0;
  localparam real NET_HALF = 0.833;
  localparam int unsigned CROSSING_CYCLES = 8;
  localparam int unsigned TRST_CYCLES = 5;
  localparam real NET_PERIOD = 2.0 * NET_HALF;
  localparam real BIT_SKEW = 0.4;
  localparam real SHORT_TRST = 0.4;
  localparam int unsigned PHASE_TRIES = 400;
  localparam int unsigned WATCHDOG_NET_CYCLES = 2_000_000;
  localparam int unsigned CTRL_W = 8;
  localparam logic [3:0] IR_IDCODE = 4'h1;
  localparam logic [3:0] IR_TAM_CTRL = 4'h8;
  localparam logic [3:0] IR_TAM_STATUS = 4'h9;

  // Reference state table, written from IEEE 1149.1
  typedef enum int {
    TEST_LOGIC_RESET,
    RUN_TEST_IDLE,
    SELECT_DR_SCAN,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SELECT_IR_SCAN,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } ref_state_e;

  localparam int NUM_STATES = 16;

  ref_state_e next_on_low[NUM_STATES] = '{
      RUN_TEST_IDLE,
      RUN_TEST_IDLE,
      CAPTURE_DR,
      SHIFT_DR,
      SHIFT_DR,
      PAUSE_DR,
      PAUSE_DR,
      SHIFT_DR,
      RUN_TEST_IDLE,
      CAPTURE_IR,
      SHIFT_IR,
      SHIFT_IR,
      PAUSE_IR,
      PAUSE_IR,
      SHIFT_IR,
      RUN_TEST_IDLE
  };

  ref_state_e next_on_high[NUM_STATES] = '{
      TEST_LOGIC_RESET,
      SELECT_DR_SCAN,
      SELECT_IR_SCAN,
      EXIT1_DR,
      EXIT1_DR,
      UPDATE_DR,
      EXIT2_DR,
      UPDATE_DR,
      SELECT_DR_SCAN,
      TEST_LOGIC_RESET,
      EXIT1_IR,
      EXIT1_IR,
      UPDATE_IR,
      EXIT2_IR,
      UPDATE_IR,
      SELECT_DR_SCAN
  };

  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic tdo;
  logic tdo_en;
  logic net_clk = 1'b0;
  logic net_por_n = 1'b1;
  logic net_rst_n;
  logic test_mode = 1'b0;
  logic tam_en;
  logic net_srst;
  word_t status;

  ctm_tap #(
      .IDCODE(IDCODE)
  ) dut (
      .tck_i      (tck),
      .trst_ni    (trst_n),
      .tms_i      (tms),
      .tdi_i      (tdi),
      .tdo_o      (tdo),
      .tdo_en_o   (tdo_en),
      .net_clk_i  (net_clk),
      .net_rst_ni (net_rst_n),
      .test_mode_i(test_mode),
      .tam_en_o   (tam_en),
      .net_srst_o (net_srst),
      .status_i   (status)
  );

  // Network reset as the top builds it, including the soft reset
  ctm_reset_sync u_net_reset_sync (
      .clk_i      (net_clk),
      .rst_ni     (net_por_n && !net_srst),
      .test_mode_i(1'b0),
      .rst_no     (net_rst_n)
  );

  always #(TCK_HALF) tck = ~tck;
  always #(NET_HALF) net_clk = ~net_clk;

  int passed = 0;
  int failed = 0;
  ref_state_e model_state = TEST_LOGIC_RESET;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("[tap] pass: %s", what);
    end else begin
      failed++;
      $display("[tap] FAIL: %s", what);
    end
  endfunction

  // TDO and its enable may change only on a falling TCK edge, or under TRST
  realtime last_fall = 0;
  int unsigned tdo_edge_errors = 0;

  always @(negedge tck) last_fall = $realtime;

  int unsigned tdo_changes = 0;

  always @(posedge tdo or negedge tdo or posedge tdo_en or negedge tdo_en) begin
    tdo_changes++;
    if ($realtime != last_fall && trst_n && $realtime > 0) begin
      tdo_edge_errors++;
      $display("[tap] TDO changed at %t, away from a falling edge", $realtime);
    end
  end

  // TDO rests low while its enable is low
  int unsigned tdo_idle_errors = 0;
  int unsigned tdo_idle_checks = 0;

  always @(posedge tck) begin
    if (trst_n && !tdo_en) begin
      tdo_idle_checks++;
      if (tdo !== 1'b0) tdo_idle_errors++;
    end
  end

  // Time of the last TAM_CTRL update and of the last tam_en_o change
  realtime update_time = 0;
  realtime tam_en_time = 0;
  bit in_reset_state = 1'b0;

  always @(posedge tam_en or negedge tam_en) tam_en_time = $realtime;

  // Time of the last rising network edge
  realtime net_edge_time = 0;

  always @(posedge net_clk) net_edge_time = $realtime;

  // One TCK cycle, driven after the falling edge and sampled on the rising edge
  task automatic step(input bit tms_value, input bit tdi_value, output bit tdo_value);
    tms = tms_value;
    tdi = tdi_value;
    @(posedge tck);
    tdo_value = tdo;
    if (model_state == UPDATE_DR || (model_state == TEST_LOGIC_RESET && !in_reset_state)) begin
      update_time = $realtime;
    end
    in_reset_state = model_state == TEST_LOGIC_RESET;
    model_state = tms_value ? next_on_high[model_state] : next_on_low[model_state];
    @(negedge tck);
  endtask

  task automatic steps(input bit tms_value, input int unsigned count);
    bit unused;
    repeat (count) step(tms_value, 1'b0, unused);
  endtask

  function automatic bit state_matches();
    return dut.state_q.name() == model_state.name();
  endfunction

  task automatic reset_by_tms();
    steps(1'b1, 5);
    steps(1'b0, 1);
  endtask

  // Load an instruction from Run-Test/Idle and return the captured bits
  task automatic shift_ir(input logic [3:0] code, output logic [3:0] captured);
    bit out;
    steps(1'b1, 2);
    steps(1'b0, 2);
    for (int i = 0; i < 4; i++) begin
      step(i == 3, code[i], out);
      captured[i] = out;
    end
    steps(1'b1, 1);
    steps(1'b0, 1);
  endtask

  // Shift a data register from Run-Test/Idle, low bit first
  task automatic shift_dr(input int unsigned length, input logic [63:0] data_in,
                          output logic [63:0] data_out);
    bit out;
    data_out = '0;
    steps(1'b1, 1);
    steps(1'b0, 2);
    for (int i = 0; i < length; i++) begin
      step(i == length - 1, data_in[i], out);
      data_out[i] = out;
    end
    steps(1'b1, 1);
    steps(1'b0, 1);
  endtask

  // Find the TMS sequence that reaches a state from Test-Logic-Reset
  function automatic void path_to(input ref_state_e target, ref bit path[$]);
    ref_state_e parent[NUM_STATES];
    bit via[NUM_STATES];
    bit seen[NUM_STATES];
    ref_state_e queue[$];
    ref_state_e node;
    path.delete();
    foreach (seen[i]) seen[i] = 1'b0;
    seen[TEST_LOGIC_RESET] = 1'b1;
    queue.push_back(TEST_LOGIC_RESET);
    while (queue.size() != 0) begin
      node = queue.pop_front();
      for (int value = 0; value < 2; value++) begin
        ref_state_e next_state = value ? next_on_high[node] : next_on_low[node];
        if (!seen[next_state]) begin
          seen[next_state] = 1'b1;
          parent[next_state] = node;
          via[next_state] = value[0];
          queue.push_back(next_state);
        end
      end
    end
    node = target;
    while (node != TEST_LOGIC_RESET) begin
      path.push_front(via[node]);
      node = parent[node];
    end
  endfunction

  task automatic go_to(input ref_state_e target);
    bit path[$];
    steps(1'b1, 5);
    path_to(target, path);
    foreach (path[i]) steps(path[i], 1);
  endtask

  // Wait for tam_en_o and return its delay after the update in network cycles
  task automatic wait_tam_en(input bit value, output int unsigned cycles);
    int unsigned waited = 0;
    while (tam_en !== value && waited < 4 * CROSSING_CYCLES) begin
      @(posedge net_clk);
      waited++;
    end
    cycles = int'((tam_en_time - update_time) / (2.0 * NET_HALF));
  endtask

  task automatic write_ctrl(input logic [CTRL_W-1:0] value, output logic [CTRL_W-1:0] old);
    logic [ 3:0] captured;
    logic [63:0] out;
    shift_ir(IR_TAM_CTRL, captured);
    shift_dr(CTRL_W, 64'(value), out);
    old = out[CTRL_W-1:0];
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_NET_CYCLES) @(posedge net_clk);
    $display("[tap] watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  initial begin
    logic [3:0] captured;
    logic [63:0] out;
    logic [63:0] data;
    logic [CTRL_W-1:0] old;
    int unsigned cycles;
    int unsigned table_errors;
    int unsigned reset_errors;
    int unsigned bypass_errors;
    word_t status_value;

    status = 32'h0;

    // Power up with TRST and the network reset
    #1;
    trst_n = 1'b0;
    net_por_n = 1'b0;
    repeat (TRST_CYCLES) @(negedge tck);
    trst_n = 1'b1;
    net_por_n = 1'b1;
    model_state = TEST_LOGIC_RESET;
    check(state_matches() && !tdo_en && !tam_en && !net_srst, "reset state after TRST");

    // IDCODE is selected after reset
    $display("[tap] instructions");
    steps(1'b0, 1);
    shift_dr(32, 64'h0, out);
    check(out[31:0] == IDCODE, $sformatf("IDCODE after reset reads %h", out[31:0]));
    shift_ir(IR_IDCODE, captured);
    check(captured == 4'b0001, $sformatf("Capture-IR loads %b", captured));
    shift_dr(32, 64'h0, out);
    check(out[31:0] == IDCODE, "IDCODE instruction");

    // Every unused code is BYPASS
    bypass_errors = 0;
    for (int code = 0; code < 16; code++) begin
      if (code == IR_IDCODE || code == IR_TAM_CTRL || code == IR_TAM_STATUS) continue;
      shift_ir(4'(code), captured);
      data = {$urandom, $urandom};
      shift_dr(17, data, out);
      if (out[0] !== 1'b0 || out[16:1] !== data[15:0]) begin
        bypass_errors++;
        $display("[tap] code %h shifted %h for %h", code, out[16:0], data[15:0]);
      end
    end
    check(bypass_errors == 0, "BYPASS on all 13 unused codes, captures 0 and delays by one bit");

    // TAM_CTRL write, read back and crossing
    $display("[tap] TAM_CTRL");
    write_ctrl(8'hA5, old);
    check(old == 8'h00, "TAM_CTRL resets to zero");
    wait_tam_en(1'b1, cycles);
    check(tam_en && cycles <= CROSSING_CYCLES, $sformatf(
          "tam_en_o rises %0d network cycles after Update-DR", cycles));
    check(!net_srst, "NET_SRST clear with 8'hA5");
    write_ctrl(8'h5C, old);
    check(old == 8'hA5, $sformatf("TAM_CTRL reads back %h, reserved bits included", old));
    wait_tam_en(1'b0, cycles);
    check(!tam_en && cycles <= CROSSING_CYCLES, "tam_en_o falls when ENABLE is cleared");
    check(!net_srst, "NET_SRST clear with 8'h5C");

    // Soft reset from NET_SRST, and the enable comes back after it
    write_ctrl(8'h03, old);
    check(net_srst, "NET_SRST drives net_srst_o");
    repeat (4) @(posedge net_clk);
    check(!net_rst_n && !tam_en, "network held in soft reset, tam_en_o low");
    test_mode = 1'b1;
    #1;
    check(!net_srst, "net_srst_o held off in test mode");
    test_mode = 1'b0;
    write_ctrl(8'h01, old);
    check(old == 8'h03 && !net_srst, "NET_SRST released");
    wait_tam_en(1'b1, cycles);
    check(tam_en && cycles <= CROSSING_CYCLES + 4, $sformatf(
          "tam_en_o returns %0d network cycles after the soft reset", cycles));

    // TAM_STATUS captures status_i
    $display("[tap] TAM_STATUS");
    for (int round = 0; round < 3; round++) begin
      status_value = $urandom;
      @(posedge net_clk);
      status <= status_value;
      repeat (4) @(negedge tck);
      shift_ir(IR_TAM_STATUS, captured);
      shift_dr(32, {$urandom, $urandom}, out);
      check(out[31:0] == status_value, $sformatf("TAM_STATUS captures %h", out[31:0]));
    end
    shift_dr(32, 64'h0, out);
    check(out[31:0] == status_value, "TAM_STATUS is read-only");

    // State table from every state with both TMS values
    $display("[tap] state machine");
    table_errors = 0;
    for (int state = 0; state < NUM_STATES; state++) begin
      for (int value = 0; value < 2; value++) begin
        go_to(ref_state_e'(state));
        if (!state_matches()) begin
          table_errors++;
          $display("[tap] could not reach %s", model_state.name());
        end
        steps(value[0], 1);
        if (!state_matches()) begin
          table_errors++;
          $display("[tap] from %s with TMS %0d: %s, expected %s", ref_state_e'(state), value,
                   dut.state_q.name(), model_state.name());
        end
        #1;
        if (tdo_en !== (model_state == SHIFT_DR || model_state == SHIFT_IR)) begin
          table_errors++;
          $display("[tap] tdo_en_o %b in %s", tdo_en, model_state.name());
        end
      end
    end
    check(table_errors == 0, "all 32 transitions match the reference table, TDO enable too");

    // Five TMS ones reach Test-Logic-Reset from every state
    reset_errors = 0;
    for (int state = 0; state < NUM_STATES; state++) begin
      go_to(ref_state_e'(state));
      steps(1'b1, 5);
      if (dut.state_q.name() != "TEST_LOGIC_RESET") begin
        reset_errors++;
        $display("[tap] five TMS ones from %s end in %s", ref_state_e'(state), dut.state_q.name());
      end
    end
    check(reset_errors == 0, "five TMS ones reach Test-Logic-Reset from all 16 states");

    // Test-Logic-Reset clears TAM_CTRL and selects IDCODE
    steps(1'b0, 1);
    write_ctrl(8'h01, old);
    wait_tam_en(1'b1, cycles);
    check(tam_en, "enabled before the TMS reset");
    reset_by_tms();
    wait_tam_en(1'b0, cycles);
    check(!tam_en && cycles <= CROSSING_CYCLES, $sformatf(
          "tam_en_o falls %0d network cycles after Test-Logic-Reset", cycles));
    shift_dr(32, 64'h0, out);
    check(out[31:0] == IDCODE, "IDCODE selected after Test-Logic-Reset");
    write_ctrl(8'h00, old);
    check(old == 8'h00, "TAM_CTRL cleared by Test-Logic-Reset");

    // TRST in mid-shift, away from the clock edges
    $display("[tap] asynchronous TRST");
    write_ctrl(8'h03, old);
    write_ctrl(8'h01, old);
    wait_tam_en(1'b1, cycles);
    check(tam_en, "enabled before TRST");
    steps(1'b1, 1);
    steps(1'b0, 5);
    check(dut.state_q.name() == "SHIFT_DR", "in Shift-DR before TRST");
    #(TCK_HALF * 0.37);
    trst_n = 1'b0;
    update_time = $realtime;
    #0.1;
    check(dut.state_q.name() == "TEST_LOGIC_RESET" && !tdo_en && !net_srst,
          "TRST resets the state and TDO enable without a clock");
    cycles = 0;
    wait_tam_en(1'b0, cycles);
    check(!tam_en && cycles <= 5, $sformatf("tam_en_o falls %0d network cycles into TRST", cycles));
    repeat (2) @(negedge tck);
    trst_n = 1'b1;
    model_state = TEST_LOGIC_RESET;
    steps(1'b0, 1);
    write_ctrl(8'h00, old);
    check(old == 8'h00, "TAM_CTRL cleared by TRST");
    shift_ir(IR_IDCODE, captured);
    repeat (CROSSING_CYCLES) @(posedge net_clk);
    check(!tam_en, "tam_en_o stays low after TRST");

    // TAM_STATUS across a count step whose bits arrive apart, as a network flop's outputs may
    $display("[tap] TAM_STATUS across a skewed count step");
    @(posedge net_clk);
    status <= 32'h0000_0F00;
    shift_ir(IR_TAM_STATUS, captured);
    steps(1'b0, 8);
    begin
      realtime tck_edge;
      realtime phase;
      int unsigned tries;
      tries = 0;
      forever begin
        tck_edge = $realtime + TCK_HALF;
        phase = tck_edge - net_edge_time;
        phase = phase - NET_PERIOD * $floor(phase / NET_PERIOD);
        if ((phase > 0.15 && phase < 0.35) || tries == PHASE_TRIES) break;
        steps(1'b0, 1);
        tries++;
      end
      check(tries < PHASE_TRIES, $sformatf("TCK edge %.3f ns after a network edge", phase));

      // Step the packet error count from 'h0F to 'h10 just after a network edge, with bit 12 late
      fork
        begin
          #(tck_edge - phase - $realtime + 0.05);
          status[11:8] = 4'h0;
          #(BIT_SKEW);
          status[12] = 1'b1;
        end
        shift_dr(32, 64'h0, out);
      join
    end
    $display("[tap] packet error count byte reads 'h%02h", out[15:8]);
    check(out[15:8] inside {8'h0F, 8'h10} && out[7:0] == 8'h00 && out[31:16] == 16'h0000,
          $sformatf("TAM_STATUS reads %h, the old or the new count", out[31:0]));
    shift_dr(32, 64'h0, out);
    check(out[31:0] == 32'h0000_1000, $sformatf("TAM_STATUS then reads %h", out[31:0]));

    // TRST pulses far shorter than a network cycle, at either toggle parity
    $display("[tap] short TRST pulses");
    for (int round = 0; round < 4; round++) begin
      int unsigned waited;
      real offset;
      write_ctrl(8'h01, old);
      if (round % 2 == 0) write_ctrl(8'h05, old);
      wait_tam_en(1'b1, cycles);
      check(tam_en, $sformatf("round %0d: enabled with %0d TAM_CTRL writes", round,
                              1 + (round % 2 == 0)));
      offset = 0.1 + 0.4 * round;
      @(posedge net_clk);
      #(offset);
      trst_n = 1'b0;
      #(SHORT_TRST);
      trst_n = 1'b1;
      waited = 0;
      while (tam_en && waited < 100) begin
        @(posedge net_clk);
        waited++;
      end
      check(!tam_en && waited <= 5, $sformatf(
            "round %0d: %.1f ns TRST %.1f ns after a network edge, tam_en_o low after %0d cycles",
            round, SHORT_TRST, offset, waited));
      repeat (2000) @(posedge net_clk);
      check(!tam_en, $sformatf("round %0d: tam_en_o still low 2000 network cycles later", round));
      @(negedge tck);
      model_state = TEST_LOGIC_RESET;
      in_reset_state = 1'b1;
      steps(1'b0, 1);
      write_ctrl(8'h00, old);
      check(old == 8'h00, $sformatf("round %0d: TAM_CTRL cleared by the short TRST", round));
    end

    check(tdo_edge_errors == 0 && tdo_changes > 100,
          "TDO and its enable change only on falling TCK edges");
    check(tdo_idle_errors == 0 && tdo_idle_checks > 100, "TDO low while its enable is low");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
