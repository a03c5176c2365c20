// Async FIFO testbench

`timescale 1ns / 1ps

module tb_async_fifo;

  localparam int unsigned WATCHDOG_NS = 2_000_000;

  logic ingress_done;
  logic egress_done;
  int   ingress_passed;
  int   ingress_failed;
  int   egress_passed;
  int   egress_failed;

  // Tester-to-network shape: 16 entries, 300 MHz writes, 600 MHz reads
  tb_async_fifo_harness #(
      .DEPTH     (16),
      .NAME      ("depth16"),
      .WRITE_HALF(1.667),
      .READ_HALF (0.833)
  ) u_ingress (
      .done_o  (ingress_done),
      .passed_o(ingress_passed),
      .failed_o(ingress_failed)
  );

  // Network-to-tester shape: 8 entries, 600 MHz writes, 300 MHz reads
  tb_async_fifo_harness #(
      .DEPTH     (8),
      .NAME      ("depth8"),
      .WRITE_HALF(0.851),
      .READ_HALF (1.613)
  ) u_egress (
      .done_o  (egress_done),
      .passed_o(egress_passed),
      .failed_o(egress_failed)
  );

  // Finish when both harnesses are done, or fail on the watchdog
  initial begin
    #1;
    fork
      wait (ingress_done && egress_done);
      #(WATCHDOG_NS * 1.0);
    join_any
    if (!(ingress_done && egress_done)) begin
      $display("watchdog expired");
      $display("%0d passed, %0d failed", ingress_passed + egress_passed,
               ingress_failed + egress_failed + 1);
    end else begin
      $display("%0d passed, %0d failed", ingress_passed + egress_passed,
               ingress_failed + egress_failed + int'(ingress_passed + egress_passed == 0));
    end
    $finish;
  end

endmodule
