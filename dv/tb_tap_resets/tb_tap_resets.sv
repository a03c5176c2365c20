// TAP crossings under a one-sided reset

`timescale 1ns / 1ps

module tb_tap_resets;

  import ctm_pkg::word_t;

  localparam real TCK_HALF = 10.0;
  localparam real NET_HALF = 0.833;
  localparam int unsigned ROUNDS = 12;
  localparam int unsigned CTRL_W = 8;
  localparam int unsigned CROSSING_NET_CYCLES = 8;
  localparam int unsigned TRST_NET_CYCLES = 5;
  localparam int unsigned WATCHDOG_NET_CYCLES = 4_000_000;
  localparam logic [3:0] IR_TAM_CTRL = 4'h8;
  localparam logic [3:0] IR_TAM_STATUS = 4'h9;

  logic  tck = 1'b0;
  logic  trst_n = 1'b1;
  logic  tms = 1'b1;
  logic  tdi = 1'b0;
  logic  tdo;
  logic  tdo_en;
  logic  net_clk = 1'b0;
  logic  net_pin_n = 1'b1;
  logic  net_rst_n;
  logic  tam_en;
  logic  net_srst;
  word_t status_q;

  always #(TCK_HALF) tck = ~tck;
  always #(NET_HALF) net_clk = ~net_clk;

  ctm_tap dut (
      .tck_i      (tck),
      .trst_ni    (trst_n),
      .tms_i      (tms),
      .tdi_i      (tdi),
      .tdo_o      (tdo),
      .tdo_en_o   (tdo_en),
      .net_clk_i  (net_clk),
      .net_rst_ni (net_rst_n),
      .test_mode_i(1'b0),
      .tam_en_o   (tam_en),
      .net_srst_o (net_srst),
      .status_i   (status_q)
  );

  // Build the network reset as the pin-fed top does
  ctm_reset_sync u_net_reset_sync (
      .clk_i      (net_clk),
      .rst_ni     (net_pin_n && !net_srst),
      .test_mode_i(1'b0),
      .rst_no     (net_rst_n)
  );

  // Network-side status source, cleared by the network reset like the root counters
  bit    status_running = 1'b0;
  word_t status_next = '0;

  always_ff @(posedge net_clk or negedge net_rst_n) begin
    if (!net_rst_n) begin
      status_q <= '0;
    end else if (status_running) begin
      status_q <= status_next;
    end
  end

  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("[tap_resets] pass: %s", what);
    end else begin
      failed++;
      $display("[tap_resets] FAIL: %s", what);
    end
  endfunction

  // Count network cycles with the enable high while the network side is in reset
  int unsigned enable_in_reset = 0;
  bit          powered = 1'b0;

  always @(posedge net_clk) begin
    if (powered && !net_rst_n && tam_en) enable_in_reset++;
  end

  // Drive JTAG after the falling edge and sample at the rising edge
  task automatic step(input bit tms_value, input bit tdi_value, output bit tdo_value);
    tms = tms_value;
    tdi = tdi_value;
    @(posedge tck);
    tdo_value = tdo;
    @(negedge tck);
  endtask

  task automatic steps(input bit tms_value, input int unsigned count);
    bit unused;
    repeat (count) step(tms_value, 1'b0, unused);
  endtask

  // Load an instruction from Run-Test/Idle
  task automatic shift_ir(input logic [3:0] code);
    bit unused;
    steps(1'b1, 2);
    steps(1'b0, 2);
    for (int i = 0; i < 4; i++) step(i == 3, code[i], unused);
    steps(1'b1, 1);
    steps(1'b0, 1);
  endtask

  // Shift a data register from Run-Test/Idle, low bit first
  task automatic shift_dr(input int unsigned length, input logic [31:0] data_in,
                          output logic [31:0] data_out);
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

  task automatic write_ctrl(input logic [CTRL_W-1:0] value, output logic [CTRL_W-1:0] old);
    logic [31:0] out;
    shift_ir(IR_TAM_CTRL);
    shift_dr(CTRL_W, 32'(value), out);
    old = out[CTRL_W-1:0];
  endtask

  task automatic read_status(output word_t value);
    shift_ir(IR_TAM_STATUS);
    shift_dr(32, 32'h0, value);
  endtask

  // Wait until the enable matches, up to the crossing bound, and report the match
  task automatic enable_settles(input bit value, output bit matched);
    repeat (CROSSING_NET_CYCLES) @(posedge net_clk);
    repeat (2) @(posedge tck);
    matched = tam_en === value;
    @(negedge tck);
  endtask

  // Check in the background that the enable is back within the bound after a network reset
  int unsigned late_reloads = 0;

  task automatic expect_reload(input bit value);
    fork
      begin
        repeat (CROSSING_NET_CYCLES) @(posedge net_clk);
        #0.1;
        if (tam_en !== value) late_reloads++;
      end
    join_none
  endtask

  // TAM_CTRL values that leave NET_SRST clear
  function automatic logic [CTRL_W-1:0] random_ctrl();
    logic [CTRL_W-1:0] value;
    value = CTRL_W'($urandom());
    value[1] = 1'b0;
    return value;
  endfunction

  // Watchdog
  initial begin
    repeat (WATCHDOG_NET_CYCLES) @(posedge net_clk);
    $display("[tap_resets] watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  initial begin
    logic [CTRL_W-1:0] model_ctrl;
    logic [CTRL_W-1:0] next_ctrl;
    logic [CTRL_W-1:0] model_ctrl_before;
    logic [CTRL_W-1:0] old;
    word_t read_value;
    word_t expected_status;
    bit matched;
    bit write_done;
    int unsigned readback_errors;
    int unsigned status_errors;
    int unsigned enable_errors;

    // Power up with both resets, then enable the network
    $display("[tap_resets] power-up");
    #1;
    trst_n    = 1'b0;
    net_pin_n = 1'b0;
    repeat (4) @(negedge tck);
    trst_n    = 1'b1;
    net_pin_n = 1'b1;
    powered   = 1'b1;
    steps(1'b0, 1);
    model_ctrl = 8'h01;
    write_ctrl(model_ctrl, old);
    enable_settles(1'b1, matched);
    check(old == 8'h00 && matched, "TAM_CTRL written and the enable crossed");

    // Network reset alone in the middle of a TAM_CTRL write, then a write in the first TCK cycle
    // after the reset ends
    $display("[tap_resets] network reset during TAM_CTRL writes");
    readback_errors = 0;
    enable_errors   = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      next_ctrl = random_ctrl();
      next_ctrl[0] = round[0];
      write_done = 1'b0;
      fork
        begin
          write_ctrl(next_ctrl, old);
          write_done = 1'b1;
        end
        begin
          repeat ($urandom_range(22)) @(posedge tck);
          #($urandom_range(900, 100) * 0.001 * TCK_HALF);
          net_pin_n = 1'b0;
          wait (write_done);
          @(negedge tck);
          #0.1 net_pin_n = 1'b1;
        end
      join
      model_ctrl_before = model_ctrl;
      model_ctrl = next_ctrl;
      expect_reload(model_ctrl[0]);
      if (old != model_ctrl_before) begin
        readback_errors++;
        $display("[tap_resets] round %0d: read %h during the reset, expected %h", round, old,
                 model_ctrl_before);
      end

      // Read back and write again from the first TCK cycle after the release
      next_ctrl = random_ctrl();
      write_ctrl(next_ctrl, old);
      if (old != model_ctrl) begin
        readback_errors++;
        $display("[tap_resets] round %0d: read %h after the reset, expected %h", round, old,
                 model_ctrl);
      end
      model_ctrl = next_ctrl;
      enable_settles(model_ctrl[0], matched);
      if (!matched) enable_errors++;
    end
    check(readback_errors == 0, "TAM_CTRL keeps its value through network resets");
    check(enable_errors == 0, "the enable follows TAM_CTRL after every network reset");
    check(enable_in_reset == 0, $sformatf(
          "enable low in every network cycle in reset (%0d high)", enable_in_reset));

    // Network reset alone while TAM_STATUS is read, then a read in the first TCK cycle after
    $display("[tap_resets] network reset during TAM_STATUS reads");
    status_errors  = 0;
    status_running = 1'b1;
    model_ctrl     = 8'h01;
    write_ctrl(model_ctrl, old);
    enable_settles(1'b1, matched);
    check(matched, "enable set before the status reads");
    for (int round = 0; round < ROUNDS; round++) begin
      // Vary the update toggle's parity, which the network side cannot rely on after a reset
      model_ctrl = random_ctrl();
      model_ctrl[0] = 1'b1;
      write_ctrl(model_ctrl, old);
      status_next = word_t'($urandom());
      repeat (4) @(negedge tck);
      read_status(read_value);
      if (read_value != status_next) begin
        status_errors++;
        $display("[tap_resets] round %0d: status %h, expected %h", round, read_value, status_next);
      end
      status_next = word_t'($urandom());
      write_done  = 1'b0;
      fork
        begin
          read_status(read_value);
          write_done = 1'b1;
        end
        begin
          repeat ($urandom_range(40)) @(posedge tck);
          #($urandom_range(900, 100) * 0.001 * TCK_HALF);
          status_running = 1'b0;
          net_pin_n = 1'b0;
          wait (write_done);
          @(negedge tck);
          #0.1 net_pin_n = 1'b1;
        end
      join
      expect_reload(1'b1);

      // The network side holds its reset value until the read has captured it
      read_status(read_value);
      if (read_value != '0) begin
        status_errors++;
        $display("[tap_resets] round %0d: status %h after the reset, expected 0", round,
                 read_value);
      end
      status_running = 1'b1;
      enable_settles(model_ctrl[0], matched);
      if (!matched) enable_errors++;
    end
    check(status_errors == 0, "TAM_STATUS shows the network value, and zero after each reset");
    check(late_reloads == 0, $sformatf(
          "the enable is back %0d network cycles after every network reset pin release (%0d late)",
          CROSSING_NET_CYCLES,
          late_reloads
          ));
    check(enable_errors == 0, "the enable returns after every reset during a status read");

    // TRST alone in the middle of a TAM_CTRL write, then an access in the first TCK cycle after
    $display("[tap_resets] TRST during TAM_CTRL writes");
    readback_errors = 0;
    enable_errors   = 0;
    status_errors   = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      model_ctrl = random_ctrl();
      model_ctrl[0] = 1'b1;
      write_ctrl(model_ctrl, old);
      enable_settles(1'b1, matched);
      if (!matched) enable_errors++;
      next_ctrl  = random_ctrl();
      write_done = 1'b0;
      fork
        begin
          write_ctrl(next_ctrl, old);
          write_done = 1'b1;
        end
        begin
          repeat ($urandom_range(2, 20)) @(posedge tck);
          #($urandom_range(900, 100) * 0.001 * TCK_HALF);
          trst_n = 1'b0;
          repeat (TRST_NET_CYCLES) @(posedge net_clk);
          #0.1;
          if (tam_en) enable_errors++;
        end
      join
      @(negedge tck);
      #0.1 trst_n = 1'b1;

      // Leave Test-Logic-Reset in the first TCK cycle and read the status
      expected_status = status_q;
      status_running  = 1'b0;
      steps(1'b0, 1);
      read_status(read_value);
      if (read_value != expected_status) status_errors++;
      status_running = 1'b1;
      write_ctrl(8'h01, old);
      if (old != 8'h00) readback_errors++;
      model_ctrl = 8'h01;
      enable_settles(1'b1, matched);
      if (!matched) enable_errors++;
    end
    check(readback_errors == 0, "TAM_CTRL reads zero after every TRST");
    check(enable_errors == 0, "the enable falls under TRST and returns with the next write");
    check(status_errors == 0, "TAM_STATUS read right after TRST shows the network value");
    check(enable_in_reset == 0, "enable low in every network cycle in reset");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
