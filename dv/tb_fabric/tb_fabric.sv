// Fabric testbench

module tb_fabric;

  localparam longint unsigned WATCHDOG = 2_000_000;

  logic clk;
  logic [2:0] done;
  int passed[3];
  int failed[3];

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Full size, the small size and the layout size run side by side
  tb_fab_env #(
      .NB      (8),
      .HOPS    (17),
      .NAME    ("8x17"),
      .MESSAGES(200)
  ) u_full (
      .clk_i   (clk),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  tb_fab_env #(
      .NB      (2),
      .HOPS    (3),
      .NAME    ("2x3"),
      .MESSAGES(600)
  ) u_small (
      .clk_i   (clk),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  tb_fab_env #(
      .NB      (1),
      .HOPS    (8),
      .NAME    ("1x8"),
      .MESSAGES(400)
  ) u_layout (
      .clk_i   (clk),
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  // Report when every size is done, or fail on the watchdog
  initial begin
    longint unsigned cycles = 0;
    while (done != '1 && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    if (done != '1) begin
      $display("[tb_fabric] FAIL watchdog after %0d cycles, done %b", cycles, done);
      $display("%0d passed, %0d failed", passed[0] + passed[1] + passed[2],
               failed[0] + failed[1] + failed[2] + 1);
    end else begin
      $display("[tb_fabric] finished after %0d cycles", cycles);
      $display("%0d passed, %0d failed", passed[0] + passed[1] + passed[2],
               failed[0] + failed[1] + failed[2]);
    end
    $finish;
  end

endmodule
