// Top-level testbench harness

module ctm_tb_harness #(
    parameter  int unsigned               NUM_BRANCHES = 2,
    parameter  int unsigned               HOPS         = 3,
    parameter  logic        [135:0][ 4:0] EP_CHAINS    = '{default: 5'd1},
    parameter  logic        [135:0][11:0] EP_LENGTH    = '{default: 12'd1},
    parameter  bit                        WRAPPERS     = 1'b0,
    localparam int unsigned               NUM_EP       = NUM_BRANCHES * HOPS
) (
    ctm_tb_if tbif
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned NetHalfPs = 833;
  localparam int unsigned TckHalfPs = 10000;
  localparam int unsigned ResetEdges = 3;

  logic [NUM_EP-1:0]             scan_en;
  logic [NUM_EP-1:0]             scan_clk;
  logic [NUM_EP-1:0][15:0]       scan_in;
  logic [NUM_EP-1:0][15:0]       scan_out;
  logic [NUM_EP-1:0]             cc_req;
  logic [NUM_EP-1:0][ 1:0]       cc_pulses;
  logic [NUM_EP-1:0]             cc_ack;
  logic [NUM_EP-1:0][ 3:0][15:0] common;
  logic [NUM_EP-1:0]             wrck;
  logic [NUM_EP-1:0]             wrstn;
  logic [NUM_EP-1:0]             select_wir;
  logic [NUM_EP-1:0]             shift_wr;
  logic [NUM_EP-1:0]             capture_wr;
  logic [NUM_EP-1:0]             update_wr;
  logic [NUM_EP-1:0]             transfer_dr;
  logic [NUM_EP-1:0]             wsi;
  logic [NUM_EP-1:0]             wso;
  logic [NUM_EP-1:0]             core_ready;

  // Hold design assertions off until every reset has fallen and every clock has run
  initial begin
    $assertoff;
    tbif.assertions_on = 1'b0;
    wait (tbif.trst_n === 1'b1 && tbif.tp_rst_n === 1'b1 && tbif.net_rst_n === 1'b1 &&
          tbif.core_rst_n[NUM_EP-1:0] === '1);
    wait (tbif.trst_n === 1'b0 && tbif.tp_rst_n === 1'b0 && tbif.net_rst_n === 1'b0 &&
          tbif.core_rst_n[NUM_EP-1:0] === '0);
    fork
      repeat (ResetEdges) @(posedge tbif.net_clk);
      repeat (ResetEdges) @(posedge tbif.tp_clk);
      repeat (ResetEdges) @(posedge tbif.tck);
      wait (core_ready === '1);
    join
    $asserton;
    tbif.assertions_on = 1'b1;
    $display("[%0t ns] design assertions on", $time / 1000);
  end

  // Start every clock high and lower it at 1 ps. A clock gate latch that starts from a random
  // value then becomes transparent once before the first rising edge, as it would in silicon.

  // Network clock at 600 MHz
  initial begin
    tbif.net_clk = 1'b1;
    #1 tbif.net_clk = 1'b0;
    forever #(NetHalfPs) tbif.net_clk = ~tbif.net_clk;
  end

  // Tester clock at 300 MHz, held low while paused
  initial begin
    tbif.tp_clk = 1'b1;
    #1 tbif.tp_clk = 1'b0;
    forever begin
      #1666;
      if (tbif.tp_clk || tbif.tp_clk_run) tbif.tp_clk = ~tbif.tp_clk;
      #1667;
      if (tbif.tp_clk || tbif.tp_clk_run) tbif.tp_clk = ~tbif.tp_clk;
    end
  end

  // TCK at 50 MHz
  initial begin
    tbif.tck = 1'b1;
    #1 tbif.tck = 1'b0;
    forever begin
      #(TckHalfPs);
      if (tbif.tck || tbif.tck_run) tbif.tck = ~tbif.tck;
    end
  end

  ctm_top_pin #(
      .NUM_BRANCHES(NUM_BRANCHES),
      .HOPS        (HOPS)
  ) u_dut (
      .test_mode_i   (1'b0),
      .tck_i         (tbif.tck),
      .trst_ni       (tbif.trst_n),
      .tms_i         (tbif.tms),
      .tdi_i         (tbif.tdi),
      .tdo_o         (tbif.tdo),
      .tdo_en_o      (tbif.tdo_en),
      .tp_clk_i      (tbif.tp_clk),
      .tp_rst_ni     (tbif.tp_rst_n),
      .tp_valid_i    (tbif.tp_valid),
      .tp_data_i     (tbif.tp_data),
      .tp_stop_o     (tbif.tp_stop),
      .tp_out_valid_o(tbif.tp_out_valid),
      .tp_out_data_o (tbif.tp_out_data),
      .net_clk_i     (tbif.net_clk),
      .net_rst_ni    (tbif.net_rst_n),
      .core_clk_i    (tbif.core_clk[NUM_EP-1:0]),
      .core_rst_ni   (tbif.core_rst_n[NUM_EP-1:0]),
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

  assign tbif.scan_en[NUM_EP-1:0] = scan_en;
  assign tbif.common[NUM_EP-1:0] = common;
  assign tbif.wrstn[NUM_EP-1:0] = wrstn;
  assign tbif.wrap_any[NUM_EP-1:0] = wrck | select_wir | shift_wr | capture_wr | update_wr |
      transfer_dr | wsi;

  for (genvar e = 0; e < NUM_EP; e++) begin : g_ep
    logic        capture;
    logic        capture_last;
    int unsigned tile_errors;
    int unsigned cc_errors;

    // Core clock with its own period and phase, stopped low on request. Edges may be placed on a
    // coarser grid, which keeps the average period but lets full-size runs share time steps.
    initial begin
      real ideal;
      longint unsigned target;
      int unsigned grid;
      tbif.core_clk[e] = 1'b1;
      #1;
      tbif.core_clk[e] = 1'b0;
      ideal = 1.0 + ctm_env_pkg::core_phase_ps[e];
      forever begin
        grid = ctm_env_pkg::core_grid_ps == 0 ? 1 : ctm_env_pkg::core_grid_ps;
        ideal += ctm_env_pkg::core_period_ps[e] / 2.0;
        target = longint'(ideal / grid + 0.5) * grid;
        if (target > $time) #(target - $time);
        if (tbif.core_clk[e] || ctm_env_pkg::core_clk_run[e]) tbif.core_clk[e] = ~tbif.core_clk[e];
      end
    end

    ctm_tile_model #(
        .ID    (e),
        .CHAINS(EP_CHAINS[e]),
        .LENGTH(EP_LENGTH[e])
    ) u_tile (
        .core_clk_i    (tbif.core_clk[e]),
        .core_rst_ni   (tbif.core_rst_n[e]),
        .check_i       (tbif.assertions_on),
        .scan_en_i     (scan_en[e]),
        .scan_clk_i    (scan_clk[e]),
        .scan_in_i     (scan_in[e]),
        .scan_out_o    (scan_out[e]),
        .cc_req_i      (cc_req[e]),
        .capture_i     (capture),
        .capture_last_i(capture_last),
        .pulses_o      (tbif.shift_pulses[e]),
        .captures_o    (tbif.captures[e]),
        .errors_o      (tile_errors)
    );

    ctm_clock_ctrl_model #(
        .SEED(1000 + e)
    ) u_clock_ctrl (
        .core_clk_i    (tbif.core_clk[e]),
        .core_rst_ni   (tbif.core_rst_n[e]),
        .scan_en_i     (scan_en[e]),
        .cc_req_i      (cc_req[e]),
        .cc_pulses_i   (cc_pulses[e]),
        .cc_ack_o      (cc_ack[e]),
        .capture_o     (capture),
        .capture_last_o(capture_last),
        .errors_o      (cc_errors)
    );

    assign tbif.model_errors[e] = tile_errors + cc_errors;

    // Count core clock edges inside the power-on reset
    initial begin
      core_ready[e] = 1'b0;
      wait (tbif.core_rst_n[e] === 1'b1);
      wait (tbif.core_rst_n[e] === 1'b0);
      repeat (ResetEdges) @(posedge tbif.core_clk[e]);
      core_ready[e] = 1'b1;
    end

    // Record the capture count whenever TILE_CTL changes
    always @(common[e][0]) tbif.captures_at_ctl[e] = tbif.captures[e];

    // Flag a wrapper control that moves while WRCK is high or with a WRCK edge. A reset or flush
    // may drop the controls at any time, so changes with WRSTN low are left out.
    int unsigned wsc_errors;
    longint wrck_edge;
    longint wsc_change;
    initial begin
      wsc_errors = 0;
      wrck_edge  = -1;
      wsc_change = -1;
    end

    always @(wrck[e]) begin
      wrck_edge = $time;
      if (tbif.assertions_on && wsc_change == $time && wrstn[e] === 1'b1) begin
        wsc_errors++;
        $error("endpoint %0d: WRCK edge at a change of the wrapper controls", e);
      end
    end

    always @(select_wir[e] or shift_wr[e] or capture_wr[e] or update_wr[e] or transfer_dr[e] or
             wsi[e]) begin
      wsc_change = $time;
      if (tbif.assertions_on && wrstn[e] === 1'b1 && (wrck[e] !== 1'b0 || wrck_edge == $time))
      begin
        wsc_errors++;
        $error("endpoint %0d: wrapper controls changed while WRCK was high", e);
      end
    end

    // Scan and WRCK pulses in the model's order
    int unsigned order_errors;

    ctm_wrap_order_monitor #(
        .ENDPOINT(e)
    ) u_order (
        .check_i      (tbif.assertions_on),
        .scan_clk_i   (scan_clk[e]),
        .scan_pulses_i(tbif.shift_pulses[e]),
        .wrck_i       (wrck[e]),
        .wrstn_i      (wrstn[e]),
        .select_wir_i (select_wir[e]),
        .shift_wr_i   (shift_wr[e]),
        .capture_wr_i (capture_wr[e]),
        .update_wr_i  (update_wr[e]),
        .transfer_dr_i(transfer_dr[e]),
        .errors_o     (order_errors)
    );

    // Wrapped cores on the last hop, the LIFO core on branch 0
    if (WRAPPERS && e >= NUM_EP - NUM_BRANCHES) begin : g_wrapped
      int unsigned core_errors;

      ctm_tb_wrapped_core #(
          .LIFO(e == NUM_EP - NUM_BRANCHES)
      ) u_wrapped (
          .core_clk_i   (tbif.core_clk[e]),
          .core_rst_ni  (tbif.core_rst_n[e]),
          .check_i      (tbif.assertions_on),
          .wrck_i       (wrck[e]),
          .wrstn_i      (wrstn[e]),
          .select_wir_i (select_wir[e]),
          .shift_wr_i   (shift_wr[e]),
          .capture_wr_i (capture_wr[e]),
          .update_wr_i  (update_wr[e]),
          .transfer_dr_i(transfer_dr[e]),
          .wsi_i        (wsi[e]),
          .wso_o        (wso[e]),
          .errors_o     (core_errors),
          .held_o       (tbif.wrap_held[e])
      );

      assign tbif.wrap_errors[e] = wsc_errors + order_errors + core_errors;
    end else begin : g_bare
      assign wso[e] = 1'b0;
      assign tbif.wrap_errors[e] = wsc_errors + order_errors;
      assign tbif.wrap_held[e] = 0;
    end
  end
endmodule
