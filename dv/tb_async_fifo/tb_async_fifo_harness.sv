// Async FIFO test harness

`timescale 1ns / 1ps

module tb_async_fifo_harness #(
    parameter int unsigned DEPTH = 16,
    parameter string NAME = "fifo",
    parameter real WRITE_HALF = 1.667,
    parameter real READ_HALF = 0.833
) (
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  localparam int unsigned WIDTH = 32;
  localparam int unsigned LEVEL_W = $clog2(DEPTH) + 1;
  localparam int unsigned STREAM_WORDS = 3000;
  localparam int unsigned RESET_ROUNDS = 12;
  localparam int unsigned UP_LATENCY_MAX = 3;
  localparam int unsigned SETTLE_CYCLES = 12;

  logic               wr_clk = 1'b0;
  logic               rd_clk = 1'b0;
  logic               wr_rst_n = 1'b1;
  logic               rd_rst_n = 1'b1;
  logic               wr_valid;
  logic [  WIDTH-1:0] wr_data;
  logic               wr_ready;
  logic [LEVEL_W-1:0] wr_free;
  logic               wr_up;
  logic               rd_valid;
  logic [  WIDTH-1:0] rd_data;
  logic               rd_ready;
  logic [LEVEL_W-1:0] rd_fill;
  logic               rd_up;
  logic               test_mode = 1'b0;

  ctm_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .test_mode_i(test_mode),
      .wr_clk_i  (wr_clk),
      .wr_rst_ni (wr_rst_n),
      .wr_valid_i(wr_valid),
      .wr_data_i (wr_data),
      .wr_ready_o(wr_ready),
      .wr_free_o (wr_free),
      .wr_up_o   (wr_up),
      .rd_clk_i  (rd_clk),
      .rd_rst_ni (rd_rst_n),
      .rd_valid_o(rd_valid),
      .rd_data_o (rd_data),
      .rd_ready_i(rd_ready),
      .rd_fill_o (rd_fill),
      .rd_up_o   (rd_up)
  );

  // Clocks with adjustable periods
  real write_half = WRITE_HALF;
  real read_half = READ_HALF;

  bit  hold_clocks = 1'b0;
  bit  write_clock_held = 1'b0;
  bit  read_clock_held = 1'b0;

  // Stop each clock low while held, so both restart with rising edges at the same time
  always begin
    #(write_half) wr_clk = ~wr_clk;
    if (!wr_clk && hold_clocks) begin
      write_clock_held = 1'b1;
      wait (!hold_clocks);
      write_clock_held = 1'b0;
    end
  end

  always begin
    #(read_half) rd_clk = ~rd_clk;
    if (!rd_clk && hold_clocks) begin
      read_clock_held = 1'b1;
      wait (!hold_clocks);
      read_clock_held = 1'b0;
    end
  end

  // Stimulus settings
  int unsigned             write_rate = 100;
  int unsigned             read_rate = 100;
  bit                      hold_read = 1'b0;
  bit                      producing = 1'b0;
  bit                      random_data = 1'b0;

  // Reference model: words accepted and not yet read or flushed
  logic        [WIDTH-1:0] model              [$];
  int unsigned             next_seq = 0;
  int unsigned             pushes = 0;
  int unsigned             pops = 0;
  int unsigned             flushed = 0;
  int unsigned             mismatches = 0;
  int unsigned             spurious = 0;
  int unsigned             blocked_errors = 0;
  int unsigned             level_errors = 0;
  int unsigned             write_cycles = 0;
  int unsigned             read_cycles = 0;

  int                      passed = 0;
  int                      failed = 0;

  assign passed_o = passed;
  assign failed_o = failed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("[%s] pass: %s", NAME, what);
    end else begin
      failed++;
      $display("[%s] FAIL: %s", NAME, what);
    end
  endfunction

  // Drive the write side, holding each word until it is taken
  initial begin
    wr_valid = 1'b0;
    wr_data  = '0;
    forever begin
      @(posedge wr_clk);
      write_cycles++;
      if (!wr_rst_n || !rd_rst_n) begin
        if (wr_ready) blocked_errors++;
      end
      if (wr_valid && wr_ready) begin
        model.push_back(wr_data);
        pushes++;
        next_seq++;
        if (!(wr_free <= LEVEL_W'(DEPTH - model.size() + 1))) begin
          level_errors++;
          if (level_errors < 5) begin
            $display("[%s] %t free %0d with %0d words held", NAME, $time, wr_free, model.size());
          end
        end
        wr_valid <= 1'b0;
      end
      if (producing && ($urandom_range(99) < write_rate)) begin
        wr_valid <= 1'b1;
        wr_data  <= random_data ? WIDTH'($urandom()) : WIDTH'(next_seq);
      end else if (!(wr_valid && !wr_ready)) begin
        wr_valid <= 1'b0;
      end
    end
  end

  // Drive the read side and check every word against the model
  initial begin
    rd_ready = 1'b0;
    forever begin
      @(posedge rd_clk);
      read_cycles++;
      if (!wr_rst_n || !rd_rst_n) begin
        if (rd_valid) blocked_errors++;
      end
      if (rd_up && rd_fill > LEVEL_W'(model.size())) begin
        level_errors++;
        if (level_errors < 5) begin
          $display("[%s] %t fill %0d with %0d words held", NAME, $time, rd_fill, model.size());
        end
      end
      if (rd_valid && rd_ready) begin
        if (model.size() == 0) begin
          spurious++;
          if (spurious < 5) $display("[%s] word %0d read from an empty model", NAME, rd_data);
        end else begin
          if (rd_data !== model[0]) begin
            mismatches++;
            if (mismatches < 5) begin
              $display("[%s] read %0d, expected %0d", NAME, rd_data, model[0]);
            end
          end
          void'(model.pop_front());
          pops++;
        end
      end
      rd_ready <= !hold_read && ($urandom_range(99) < read_rate);
    end
  end

  // Note whether a word is taken at the first write edge after each release
  bit watch_release = 1'b0;
  int release_push = -1;

  always @(posedge wr_clk) begin
    if (watch_release && wr_up) begin
      release_push  = int'(wr_valid && wr_ready);
      watch_release = 1'b0;
    end
  end

  // Flush the model when either reset asserts
  always @(negedge wr_rst_n or negedge rd_rst_n) begin
    flushed += model.size();
    model.delete();
  end

  task automatic write_cycles_wait(input int unsigned n);
    repeat (n) @(posedge wr_clk);
  endtask

  task automatic read_cycles_wait(input int unsigned n);
    repeat (n) @(posedge rd_clk);
  endtask

  // Assert a reset off the clock edges and release it just after an edge of its own clock
  task automatic pulse_write_reset(input int unsigned cycles);
    #($urandom_range(900, 100) * 0.001 * write_half);
    wr_rst_n = 1'b0;
    write_cycles_wait(cycles);
    #0.05 wr_rst_n = 1'b1;
  endtask

  task automatic pulse_read_reset(input int unsigned cycles);
    #($urandom_range(900, 100) * 0.001 * read_half);
    rd_rst_n = 1'b0;
    read_cycles_wait(cycles);
    #0.05 rd_rst_n = 1'b1;
  endtask

  // Wait until every accepted word has been read
  task automatic drain(input int unsigned limit);
    int unsigned waited = 0;
    hold_read = 1'b0;
    read_rate = 100;
    while ((model.size() != 0 || wr_valid) && waited < limit) begin
      @(posedge rd_clk);
      waited++;
    end
    read_cycles_wait(SETTLE_CYCLES);
  endtask

  // Check the first push after a reset ends, with the word offered from the first cycle
  task automatic first_push_after_reset(input string what);
    int unsigned latency = 0;
    int unsigned start_count = pushes;
    release_push  = -1;
    watch_release = !wr_up;
    while (pushes == start_count && latency < 20) begin
      @(posedge wr_clk);
      latency++;
    end
    #0.01;
    check(pushes > start_count && latency <= UP_LATENCY_MAX + 1, $sformatf(
          "%s: first push accepted %0d cycles after release", what, latency));
    check(release_push == 1, $sformatf(
          "%s: word taken at the first edge with the write side up (%0d)", what, release_push));
    watch_release = 1'b0;
  endtask

  // Check every storage row against one value
  function automatic bit rows_hold(input logic [WIDTH-1:0] value);
    for (int row = 0; row < DEPTH; row++) begin
      if (dut.u_fifo_mem.row_data[row] !== value) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Pulse one pin reset with the clocks running and report whether both sides followed the pin
  // without a clock edge
  task automatic reset_follows_pin(input bit write_pin, output bit fell, output bit rose);
    #($urandom_range(900, 100) * 0.001 * (write_pin ? write_half : read_half));
    if (write_pin) wr_rst_n = 1'b0;
    else rd_rst_n = 1'b0;
    #0.01;
    fell = !wr_up && !rd_up;
    write_cycles_wait(3);
    #($urandom_range(900, 100) * 0.001 * write_half);
    if (write_pin) wr_rst_n = 1'b1;
    else rd_rst_n = 1'b1;
    #0.01;
    rose = wr_up && rd_up;
  endtask

  // Check scan test, with resets straight from the pins and every row clocked, then functional
  // mode again
  task automatic test_mode_phase();
    logic [WIDTH-1:0] value;
    bit fell;
    bit rose;
    int unsigned bad_rows = 0;
    int unsigned before_mismatch = mismatches;

    $display("[%s] test mode", NAME);
    producing = 1'b0;
    drain(4 * DEPTH + 20);
    hold_read = 1'b1;
    @(negedge wr_clk);
    test_mode = 1'b1;
    #0.01;
    check(wr_up && rd_up, "test mode entered with both sides up");

    // Follow each pin without a clock edge
    for (int pin = 0; pin < 2; pin++) begin
      reset_follows_pin(pin == 0, fell, rose);
      check(fell && rose, $sformatf(
            "test mode: both sides follow the %s reset pin at once", pin == 0 ? "write" : "read"));
    end

    // Clock every row at every write edge, with no push
    for (int round = 0; round < 4; round++) begin
      @(negedge wr_clk);
      value   = WIDTH'($urandom());
      wr_data = value;
      @(posedge wr_clk);
      #0.01;
      if (!rows_hold(value) || rd_data !== value) bad_rows++;
    end
    check(bad_rows == 0 && pushes == pops + flushed, $sformatf(
          "test mode: every row takes the write data at each edge (%0d rounds failed)", bad_rows));

    // Back in functional mode, rows hold and the resets release after two edges
    @(negedge wr_clk);
    test_mode = 1'b0;
    wr_data   = ~value;
    write_cycles_wait(3);
    #0.01;
    check(rows_hold(value), "functional mode: rows hold without a push");
    reset_follows_pin(1'b1, fell, rose);
    check(fell && !rose, "functional mode: write side still in reset just after the pin rises");
    write_cycles_wait(UP_LATENCY_MAX);
    read_cycles_wait(UP_LATENCY_MAX);
    check(wr_up && rd_up, "functional mode: both sides up after the synchronizers");

    // Run traffic with a reset of each side, as before test mode
    hold_read   = 1'b0;
    random_data = 1'b1;
    run_stream(STREAM_WORDS / 2, 90, 70);
    producing  = 1'b1;
    write_rate = 100;
    write_cycles_wait(10 + $urandom_range(20));
    pulse_write_reset(2);
    first_push_after_reset("after test mode, write reset");
    write_cycles_wait(10 + $urandom_range(20));
    pulse_read_reset(2);
    first_push_after_reset("after test mode, read reset");
    producing = 1'b0;
    drain(20000);
    check(mismatches == before_mismatch && spurious == 0 && model.size() == 0,
          "after test mode: words in order, only flushed words missing");
  endtask

  // Restart both clocks in phase with new half periods
  task automatic align_clocks(input real new_write_half, input real new_read_half);
    hold_clocks = 1'b1;
    wait (write_clock_held && read_clock_held);
    write_half  = new_write_half;
    read_half   = new_read_half;
    #1 hold_clocks = 1'b0;
  endtask

  // Write one word into every row back to back with the reader held, then read them all
  task automatic fill_every_row(input string what);
    int unsigned start_pushes;
    int unsigned start_cycle;
    int unsigned before_mismatch = mismatches;
    hold_read = 1'b1;
    read_cycles_wait(4);
    start_pushes = pushes;
    producing = 1'b1;
    write_rate = 100;
    @(posedge wr_clk);
    start_cycle = write_cycles;
    while (pushes < start_pushes + DEPTH && write_cycles < start_cycle + 4 * DEPTH) begin
      @(posedge wr_clk);
    end
    producing = 1'b0;
    check(pushes == start_pushes + DEPTH && write_cycles - start_cycle <= DEPTH + 1, $sformatf(
          "%s: %0d rows written in %0d cycles", what, pushes - start_pushes,
          write_cycles - start_cycle));
    drain(4 * DEPTH + 20);
    check(mismatches == before_mismatch && model.size() == 0, $sformatf(
          "%s: every row read back", what));
  endtask

  task automatic run_stream(input int unsigned words, input int unsigned wrate,
                            input int unsigned rrate);
    int unsigned target = pushes + words;
    write_rate = wrate;
    read_rate  = rrate;
    producing  = 1'b1;
    while (pushes < target) @(posedge wr_clk);
    producing = 1'b0;
  endtask

  // Phases
  initial begin
    int unsigned accepted;
    int unsigned before_mismatch;
    real fast_half;
    string label;
    done_o = 1'b0;

    // Start with both sides in reset and a word offered from the first cycle
    #0.01;
    wr_rst_n   = 1'b0;
    rd_rst_n   = 1'b0;
    producing  = 1'b1;
    write_rate = 100;
    write_cycles_wait(4);
    check(!wr_ready && !rd_valid, "nothing accepted or offered while both sides are in reset");
    @(posedge wr_clk);
    #0.05 wr_rst_n = 1'b1;
    read_cycles_wait(3);
    #0.05 rd_rst_n = 1'b1;
    first_push_after_reset("power-up");

    // Stream at full rate, then at random rates
    $display("[%s] streaming", NAME);
    run_stream(STREAM_WORDS, 100, 100);
    run_stream(STREAM_WORDS, 70, 40);
    run_stream(STREAM_WORDS, 30, 90);
    drain(20000);
    check(mismatches == 0 && spurious == 0 && model.size() == 0, $sformatf(
          "%0d words in order, none lost or duplicated", pops));
    check(!rd_valid && rd_fill == 0 && wr_free == LEVEL_W'(DEPTH), "empty flags after the drain");

    // Fill to the limit with the reader held
    $display("[%s] full and empty limits", NAME);
    hold_read = 1'b1;
    read_cycles_wait(4);
    accepted   = pushes;
    producing  = 1'b1;
    write_rate = 100;
    write_cycles_wait(4 * DEPTH);
    producing = 1'b0;
    accepted  = pushes - accepted;
    check(accepted == DEPTH, $sformatf("%0d words accepted into a %0d-entry FIFO", accepted, DEPTH
          ));
    check(!wr_ready && wr_free == 0, "write side reports full");
    check(rd_fill == LEVEL_W'(DEPTH) && rd_valid, "read side sees every entry");
    drain(4 * DEPTH + 20);
    check(model.size() == 0 && !rd_valid && rd_fill == 0, "read side empty after the limit");
    write_cycles_wait(SETTLE_CYCLES);
    check(wr_free == LEVEL_W'(DEPTH) && wr_ready, "write side sees the space again");

    // Reset each side alone in mid-traffic
    $display("[%s] resets of one side in mid-traffic", NAME);
    before_mismatch = mismatches;
    for (int round = 0; round < RESET_ROUNDS; round++) begin
      write_rate = 60 + $urandom_range(40);
      read_rate  = 30 + $urandom_range(70);
      producing  = 1'b1;
      write_cycles_wait(20 + $urandom_range(60));
      write_rate = 100;
      if (round % 2 == 0) begin
        pulse_write_reset(1 + $urandom_range(5));
        first_push_after_reset($sformatf("write reset %0d", round / 2));
      end else begin
        pulse_read_reset(1 + $urandom_range(5));
        check(!rd_valid, $sformatf("read reset %0d: nothing offered in the first cycle", round / 2
              ));
        first_push_after_reset($sformatf("read reset %0d", round / 2));
      end
      write_cycles_wait(30);
    end
    producing = 1'b0;
    drain(20000);
    check(mismatches == before_mismatch && spurious == 0 && model.size() == 0,
          "words around resets in order, only flushed words missing");
    check(blocked_errors == 0, "no transfer while either side was in reset");

    // Swap the clock relation and repeat with overlapping resets
    $display("[%s] swapped clock ratio", NAME);
    write_half = READ_HALF * 0.87;
    read_half  = WRITE_HALF * 1.13;
    read_cycles_wait(4);
    run_stream(STREAM_WORDS, 100, 100);
    run_stream(STREAM_WORDS / 2, 50, 50);
    producing  = 1'b1;
    write_rate = 100;
    fork
      pulse_write_reset(3);
      pulse_read_reset(2);
    join
    first_push_after_reset("overlapping resets");
    run_stream(STREAM_WORDS / 2, 90, 60);
    drain(20000);
    check(mismatches == 0 && spurious == 0 && model.size() == 0, $sformatf(
          "%0d words read, %0d flushed, in order", pops, flushed));
    check(blocked_errors == 0 && level_errors == 0, "levels and reset blocking");
    check(pushes == pops + flushed, "every accepted word read or flushed");

    // Gated rows: random words, with the write and read edges in the same time step at equal
    // clocks and at the exact ratio of this shape
    $display("[%s] gated rows with coincident clock edges", NAME);
    random_data = 1'b1;
    fast_half = WRITE_HALF < READ_HALF ? WRITE_HALF : READ_HALF;
    for (int ratio = 0; ratio < 2; ratio++) begin
      label = ratio == 0 ? "equal clocks" : "ratio of two";
      if (ratio == 0) begin
        align_clocks(fast_half, fast_half);
      end else if (WRITE_HALF < READ_HALF) begin
        align_clocks(fast_half, 2 * fast_half);
      end else begin
        align_clocks(2 * fast_half, fast_half);
      end
      before_mismatch = mismatches;
      fill_every_row({label, ", back to back"});
      run_stream(STREAM_WORDS / 2, 100, 100);
      run_stream(STREAM_WORDS / 2, 100, 35);
      run_stream(STREAM_WORDS / 2, 40, 100);
      producing = 1'b1;
      write_rate = 100;
      write_cycles_wait(10 + $urandom_range(20));
      pulse_write_reset(2);
      first_push_after_reset({label, ", write reset"});
      write_cycles_wait(10 + $urandom_range(20));
      pulse_read_reset(2);
      first_push_after_reset({label, ", read reset"});
      producing = 1'b0;
      drain(20000);
      check(mismatches == before_mismatch && spurious == 0 && model.size() == 0,
            {label, ": random words through every row in order"});
    end
    check(blocked_errors == 0 && level_errors == 0, "levels and reset blocking with gated rows");

    test_mode_phase();
    check(blocked_errors == 0 && level_errors == 0, "levels and reset blocking after test mode");
    check(pushes == pops + flushed, "every accepted word read or flushed at the end");

    done_o = 1'b1;
  end

  // Reset blocking, also as properties
  a_write_blocked :
  assert property (@(posedge wr_clk) !(wr_rst_n && rd_rst_n) |-> !wr_ready)
  else $error("[%s] write accepted in reset", NAME);
  a_read_blocked :
  assert property (@(posedge rd_clk) !(wr_rst_n && rd_rst_n) |-> !rd_valid)
  else $error("[%s] read offered in reset", NAME);

endmodule
