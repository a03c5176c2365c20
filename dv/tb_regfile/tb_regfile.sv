// Register file and reset synchronizer testbench

`timescale 1ns / 1ps

module tb_regfile;

  localparam int unsigned WIDTH = 32;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam real CLK_HALF = 0.833;
  localparam int unsigned RANDOM_CYCLES = 2000;
  localparam int unsigned TEST_CYCLES = 200;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              test_mode = 1'b0;
  logic              write = 1'b0;
  logic [ADDR_W-1:0] write_addr = '0;
  logic [ WIDTH-1:0] write_data = '0;
  logic [ADDR_W-1:0] read_addr = '0;
  logic [ WIDTH-1:0] read_data;
  logic              pin_rst_n = 1'b1;
  logic              sync_rst_n;

  always #(CLK_HALF) clk = ~clk;

  ctm_regfile #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .test_enable_i(test_mode),
      .write_i      (write),
      .write_addr_i (write_addr),
      .write_data_i (write_data),
      .read_addr_i  (read_addr),
      .read_data_o  (read_data)
  );

  ctm_reset_sync u_reset_sync (
      .clk_i      (clk),
      .rst_ni     (pin_rst_n),
      .test_mode_i(test_mode),
      .rst_no     (sync_rst_n)
  );

  // Reference model of the rows
  logic [WIDTH-1:0] model      [DEPTH];
  int               passed = 0;
  int               failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("[regfile] pass: %s", what);
    end else begin
      failed++;
      $display("[regfile] FAIL: %s", what);
    end
  endfunction

  // Compare every row and the read port with the model
  function automatic int unsigned row_errors();
    int unsigned errors = 0;
    for (int row = 0; row < DEPTH; row++) begin
      if (dut.row_data[row] !== model[row]) errors++;
    end
    if (read_data !== model[read_addr]) errors++;
    return errors;
  endfunction

  // Drive random accesses at falling edges and follow them in the model at rising edges
  task automatic random_cycles(input int unsigned cycles, input int unsigned write_rate,
                               output int unsigned errors);
    errors = 0;
    repeat (cycles) begin
      @(negedge clk);
      errors += row_errors();
      write      = $urandom_range(99) < write_rate;
      write_addr = ADDR_W'($urandom());
      write_data = WIDTH'($urandom());
      read_addr  = ADDR_W'($urandom());
      @(posedge clk);
      if (test_mode) begin
        for (int row = 0; row < DEPTH; row++) model[row] = write_data;
      end else if (write) begin
        model[write_addr] = write_data;
      end
    end
    @(negedge clk);
    errors += row_errors();
    write = 1'b0;
  endtask

  // Report the synchronizer output a little after a pin change and after each of two edges
  task automatic release_steps(output bit at_once, output bit first_edge, output bit second_edge);
    @(posedge clk);
    #0.05 pin_rst_n = 1'b1;
    #0.01 at_once = sync_rst_n;
    @(posedge clk);
    #0.01 first_edge = sync_rst_n;
    @(posedge clk);
    #0.01 second_edge = sync_rst_n;
  endtask

  initial begin
    int unsigned errors;
    bit at_once;
    bit first_edge;
    bit second_edge;

    // Fill every row before the checks start
    $display("[regfile] fill");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      write      = 1'b1;
      write_addr = ADDR_W'(row);
      write_data = WIDTH'($urandom());
      @(posedge clk);
      model[row] = write_data;
    end
    @(negedge clk);
    write = 1'b0;
    check(row_errors() == 0, "every row written once");

    // Functional mode clocks only the written row
    $display("[regfile] functional mode");
    random_cycles(RANDOM_CYCLES, 40, errors);
    check(errors == 0, $sformatf("%0d random cycles, %0d row errors", RANDOM_CYCLES, errors));

    // Test mode clocks every row at every edge, written or not
    $display("[regfile] test mode");
    test_mode = 1'b1;
    @(posedge clk);
    for (int row = 0; row < DEPTH; row++) model[row] = write_data;
    random_cycles(TEST_CYCLES, 10, errors);
    check(errors == 0, $sformatf("test mode: %0d cycles, %0d row errors", TEST_CYCLES, errors));

    // Functional mode again
    $display("[regfile] functional mode after test mode");
    test_mode = 1'b0;
    random_cycles(RANDOM_CYCLES, 40, errors);
    check(errors == 0, $sformatf("%0d random cycles, %0d row errors", RANDOM_CYCLES, errors));

    // Reset synchronizer in functional mode: assert at once, release after two edges
    $display("[regfile] reset synchronizer");
    @(negedge clk);
    #0.3 pin_rst_n = 1'b0;
    #0.01;
    check(!sync_rst_n, "functional mode: reset asserts without a clock edge");
    release_steps(at_once, first_edge, second_edge);
    check(!at_once && !first_edge && second_edge, $sformatf(
          "functional mode: released at the second edge (%b%b%b)", at_once, first_edge, second_edge
          ));

    // Test mode: the output is the pin in both directions
    @(negedge clk);
    test_mode = 1'b1;
    #0.3 pin_rst_n = 1'b0;
    #0.01;
    check(!sync_rst_n, "test mode: reset asserts without a clock edge");
    release_steps(at_once, first_edge, second_edge);
    check(at_once && first_edge && second_edge, "test mode: reset releases with the pin");
    @(negedge clk);
    test_mode = 1'b0;
    #0.01;
    check(sync_rst_n, "leaving test mode with the pin high keeps the output released");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
