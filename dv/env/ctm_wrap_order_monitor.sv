// Wrapper and scan pulse order

module ctm_wrap_order_monitor #(
    parameter int unsigned ENDPOINT = 0
) (
    input  logic        check_i,
    input  logic        scan_clk_i,
    input  int unsigned scan_pulses_i,
    input  logic        wrck_i,
    input  logic        wrstn_i,
    input  logic        select_wir_i,
    input  logic        shift_wr_i,
    input  logic        capture_wr_i,
    input  logic        update_wr_i,
    input  logic        transfer_dr_i,
    output int unsigned errors_o
);
  timeunit 1ps; timeprecision 1ps;

  bit          operation_open;
  longint      scan_edge;
  longint      wrck_edge;
  int unsigned wrck_left;
  int unsigned epoch;
  bit          expected_known;
  int unsigned expected_pulses;

  initial begin
    errors_o        = 0;
    operation_open  = 0;
    scan_edge       = -1;
    wrck_edge       = -1;
    wrck_left       = 0;
    epoch           = 0;
    expected_known  = 0;
    expected_pulses = 0;
  end

  // Open an operation at its first WRCK pulse
  always @(posedge wrck_i) begin
    wrck_edge = $time;
    if (wrstn_i === 1'b1) begin
      operation_open = 1;
      if (check_i && scan_edge == $time) begin
        errors_o++;
        $error("endpoint %0d: scan pulse and WRCK pulse on the same core edge", ENDPOINT);
      end
    end
  end

  // Close it once every wrapper control is low again
  always @(select_wir_i or shift_wr_i or capture_wr_i or update_wr_i or transfer_dr_i or wrstn_i)
  begin
    if (wrstn_i !== 1'b1 ||
        {select_wir_i, shift_wr_i, capture_wr_i, update_wr_i, transfer_dr_i} === 5'b0) begin
      operation_open = 0;
    end
  end

  // Flag a scan pulse inside a wrapper operation
  always @(posedge scan_clk_i) begin
    scan_edge = $time;
    if (check_i && wrstn_i === 1'b1 && (operation_open || wrck_edge == $time)) begin
      errors_o++;
      $error("endpoint %0d: scan pulse inside a wrapper operation", ENDPOINT);
    end
  end

  // A reset or flush ends the run of WRCK pulses
  always @(negedge wrstn_i) begin
    wrck_left = 0;
    expected_known = 0;
  end

  // Hold the scan pulse count at the model's figure through each run of WRCK pulses. The count is
  // read half a core cycle after the pulse, so a scan pulse on the same edge is counted too.
  always @(negedge wrck_i) begin
    if (check_i && wrstn_i === 1'b1) begin
      if (epoch != ctm_env_pkg::wrap_order_epoch[ENDPOINT]) begin
        epoch = ctm_env_pkg::wrap_order_epoch[ENDPOINT];
        wrck_left = 0;
      end
      if (wrck_left == 0) begin
        expected_known = 0;
        if (!ctm_env_pkg::wrap_order_hold[ENDPOINT] &&
            ctm_env_pkg::wrap_scan_before[ENDPOINT].size() != 0) begin
          expected_pulses = ctm_env_pkg::wrap_scan_before[ENDPOINT].pop_front();
          wrck_left = ctm_env_pkg::wrap_wrck_count[ENDPOINT].pop_front();
          expected_known = 1;
        end
      end
      if (expected_known && scan_pulses_i != expected_pulses) begin
        errors_o++;
        $error("endpoint %0d: WRCK pulse after %0d scan pulses, the model orders it after %0d",
               ENDPOINT, scan_pulses_i, expected_pulses);
      end
      if (wrck_left != 0) wrck_left--;
    end
  end
endmodule
