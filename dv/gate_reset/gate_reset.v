// Gate netlist reset from X

`timescale 1ps / 1ps

module gate_reset;

  localparam integer NUM_EP = 6;
  localparam integer CHANS = 16;
  localparam integer COMMON_BITS = 4 * 16;
  localparam integer RESET_CYCLES = 8;
  localparam integer SETTLE_CYCLES = 16;

  // Clocks and resets
  reg                              tck = 1'b0;
  reg                              tp_clk = 1'b0;
  reg                              net_clk = 1'b0;
  reg     [            NUM_EP-1:0] core_clk = {NUM_EP{1'b0}};
  reg                              trst_n = 1'b0;
  reg                              tp_rst_n = 1'b0;
  reg                              net_rst_n = 1'b0;
  reg     [            NUM_EP-1:0] core_rst_n = {NUM_EP{1'b0}};

  // Inputs held idle
  reg                              tms = 1'b1;
  reg                              tdi = 1'b0;
  reg                              tp_valid = 1'b0;
  reg     [                  63:0] tp_data = 64'd0;
  reg     [      NUM_EP*CHANS-1:0] scan_out = {NUM_EP * CHANS{1'b0}};
  reg     [            NUM_EP-1:0] cc_ack = {NUM_EP{1'b0}};
  reg     [            NUM_EP-1:0] wso = {NUM_EP{1'b0}};

  // Outputs
  wire                             tdo;
  wire                             tdo_en;
  wire                             tp_stop;
  wire                             tp_out_valid;
  wire    [                  63:0] tp_out_data;
  wire    [            NUM_EP-1:0] scan_en;
  wire    [            NUM_EP-1:0] scan_clk;
  wire    [      NUM_EP*CHANS-1:0] scan_in;
  wire    [            NUM_EP-1:0] cc_req;
  wire    [          NUM_EP*2-1:0] cc_pulses;
  wire    [NUM_EP*COMMON_BITS-1:0] common;
  wire    [            NUM_EP-1:0] wrck;
  wire    [            NUM_EP-1:0] wrstn;
  wire    [            NUM_EP-1:0] select_wir;
  wire    [            NUM_EP-1:0] shift_wr;
  wire    [            NUM_EP-1:0] capture_wr;
  wire    [            NUM_EP-1:0] update_wr;
  wire    [            NUM_EP-1:0] transfer_dr;
  wire    [            NUM_EP-1:0] wsi;

  integer                          passed = 0;
  integer                          failed = 0;

  // Run every clock at its nominal rate
  always #10000 tck = ~tck;
  always #1667 tp_clk = ~tp_clk;
  always #833 net_clk = ~net_clk;
  always #2500 core_clk[0] = ~core_clk[0];
  always #2500 core_clk[1] = ~core_clk[1];
  always #2500 core_clk[2] = ~core_clk[2];
  always #2500 core_clk[3] = ~core_clk[3];
  always #833 core_clk[4] = ~core_clk[4];
  always #833 core_clk[5] = ~core_clk[5];

  ctm_top_pin u_dut (
      .test_mode_i   (1'b0),
      .tck_i         (tck),
      .trst_ni       (trst_n),
      .tms_i         (tms),
      .tdi_i         (tdi),
      .tdo_o         (tdo),
      .tdo_en_o      (tdo_en),
      .tp_clk_i      (tp_clk),
      .tp_rst_ni     (tp_rst_n),
      .tp_valid_i    (tp_valid),
      .tp_data_i     (tp_data),
      .tp_stop_o     (tp_stop),
      .tp_out_valid_o(tp_out_valid),
      .tp_out_data_o (tp_out_data),
      .net_clk_i     (net_clk),
      .net_rst_ni    (net_rst_n),
      .core_clk_i    (core_clk),
      .core_rst_ni   (core_rst_n),
      .scan_en_o     (scan_en),
      .scan_clk_o    (scan_clk),
      .scan_in_o     (scan_in),
      .scan_out_i    (scan_out),
      .cc_req_o      (cc_req),
      .cc_pulses_o   (cc_pulses),
      .cc_ack_i      (cc_ack),
      .common_o      (common),
      .wrck_o        (wrck),
      .wrstn_o       (wrstn),
      .select_wir_o  (select_wir),
      .shift_wr_o    (shift_wr),
      .capture_wr_o  (capture_wr),
      .update_wr_o   (update_wr),
      .transfer_dr_o (transfer_dr),
      .wsi_o         (wsi),
      .wso_i         (wso)
  );

  // Judge one port, every bit 0 or 1
  task automatic check_port;
    input [8*16-1:0] name;
    input [NUM_EP*COMMON_BITS-1:0] value;
    input integer width;
    integer bit_index;
    integer unknown;
    reg [NUM_EP*COMMON_BITS-1:0] shown;
    begin
      unknown = 0;
      shown   = value & ({NUM_EP * COMMON_BITS{1'b1}} >> (NUM_EP * COMMON_BITS - width));
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) unknown = unknown + 1;
      end
      if (unknown == 0) begin
        passed = passed + 1;
        $display("[%0d ns] %0s: %0d bits known", $time / 1000, name, width);
      end else begin
        failed = failed + 1;
        $display("[%0d ns] %0s: FAIL, %0d of %0d bits unknown, value %0h", $time / 1000, name,
                 unknown, width, shown);
      end
    end
  endtask

  initial begin
    // Hold every reset while every clock runs
    $display("[%0d ns] resets asserted, flops start unknown", $time / 1000);
    repeat (RESET_CYCLES) @(posedge tck);

    // Release the resets together
    @(negedge tck);
    trst_n = 1'b1;
    tp_rst_n = 1'b1;
    net_rst_n = 1'b1;
    core_rst_n = {NUM_EP{1'b1}};
    $display("[%0d ns] resets released", $time / 1000);

    // Wait for the reset synchronizers, then sample between TCK edges
    repeat (SETTLE_CYCLES) @(posedge tck);
    #5000;
    $display("[%0d ns] checking the outputs %0d TCK cycles after reset", $time / 1000,
             SETTLE_CYCLES);

    // Check control outputs
    check_port("tdo_en_o", tdo_en, 1);
    check_port("tp_stop_o", tp_stop, 1);
    check_port("tp_out_valid_o", tp_out_valid, 1);
    check_port("scan_en_o", scan_en, NUM_EP);
    check_port("scan_clk_o", scan_clk, NUM_EP);
    check_port("cc_req_o", cc_req, NUM_EP);
    check_port("cc_pulses_o", cc_pulses, 2 * NUM_EP);
    check_port("common_o", common, NUM_EP * COMMON_BITS);
    check_port("wrck_o", wrck, NUM_EP);
    check_port("wrstn_o", wrstn, NUM_EP);
    check_port("select_wir_o", select_wir, NUM_EP);
    check_port("shift_wr_o", shift_wr, NUM_EP);
    check_port("capture_wr_o", capture_wr, NUM_EP);
    check_port("update_wr_o", update_wr, NUM_EP);
    check_port("transfer_dr_o", transfer_dr, NUM_EP);

    // Check data outputs
    check_port("tdo_o", tdo, 1);
    check_port("tp_out_data_o", tp_out_data, 64);
    check_port("scan_in_o", scan_in, NUM_EP * CHANS);
    check_port("wsi_o", wsi, NUM_EP);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
