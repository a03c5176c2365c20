// Endpoint-side models of the top-level harnesses

module ctm_tb_endpoints #(
    parameter  int unsigned               NUM_BRANCHES = 2,
    parameter  int unsigned               HOPS         = 3,
    parameter  logic        [135:0][ 4:0] EP_CHAINS    = '{default: 5'd1},
    parameter  logic        [135:0][11:0] EP_LENGTH    = '{default: 12'd1},
    parameter  bit                        WRAPPERS     = 1'b0,
    parameter  int unsigned               LIFO_CLK_PS  = 0,
    localparam int unsigned               NUM_EP       = NUM_BRANCHES * HOPS
) (
           ctm_tb_if                          tbif,
    input  logic                              test_mode_i,
    input  logic     [NUM_EP-1:0]             scan_en_i,
    input  logic     [NUM_EP-1:0]             scan_clk_i,
    input  logic     [NUM_EP-1:0][15:0]       scan_in_i,
    output logic     [NUM_EP-1:0][15:0]       scan_out_o,
    input  logic     [NUM_EP-1:0]             cc_req_i,
    input  logic     [NUM_EP-1:0][ 1:0]       cc_pulses_i,
    output logic     [NUM_EP-1:0]             cc_ack_o,
    input  logic     [NUM_EP-1:0][ 3:0][15:0] common_i,
    input  logic     [NUM_EP-1:0]             wrck_i,
    input  logic     [NUM_EP-1:0]             wrstn_i,
    input  logic     [NUM_EP-1:0]             select_wir_i,
    input  logic     [NUM_EP-1:0]             shift_wr_i,
    input  logic     [NUM_EP-1:0]             capture_wr_i,
    input  logic     [NUM_EP-1:0]             update_wr_i,
    input  logic     [NUM_EP-1:0]             transfer_dr_i,
    input  logic     [NUM_EP-1:0]             wsi_i,
    output logic     [NUM_EP-1:0]             wso_o,
    output logic     [NUM_EP-1:0]             ready_o
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned NetHalfPs = 833;
  localparam int unsigned TckHalfPs = 10000;
  localparam int unsigned ResetEdges = 3;

  // Start every clock high and lower it at 1 ps. A clock gate latch that starts from a random
  // value then becomes transparent once before the first rising edge, as it would in silicon.

  // Network clock at 600 MHz
  initial begin
    tbif.net_clk = 1'b1;
    #1 tbif.net_clk = 1'b0;
    forever #(NetHalfPs) tbif.net_clk = ~tbif.net_clk;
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

  // Observed endpoint ports
  assign tbif.scan_en[NUM_EP-1:0] = scan_en_i;
  assign tbif.common[NUM_EP-1:0] = common_i;
  assign tbif.wrstn[NUM_EP-1:0] = wrstn_i;
  assign tbif.wrap_any[NUM_EP-1:0] = wrck_i | select_wir_i | shift_wr_i | capture_wr_i |
      update_wr_i | transfer_dr_i | wsi_i;

  // Test mode reaches only the wrapped cores, which a harness without wrappers leaves out
  logic unused_test_mode;
  assign unused_test_mode = test_mode_i;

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
        .CHAINS(32'(EP_CHAINS[e])),
        .LENGTH(32'(EP_LENGTH[e]))
    ) u_tile (
        .check_i       (tbif.assertions_on),
        .scan_en_i     (scan_en_i[e]),
        .scan_clk_i    (scan_clk_i[e]),
        .scan_in_i     (scan_in_i[e]),
        .scan_out_o    (scan_out_o[e]),
        .cc_req_i      (cc_req_i[e]),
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
        .scan_en_i     (scan_en_i[e]),
        .cc_req_i      (cc_req_i[e]),
        .cc_pulses_i   (cc_pulses_i[e]),
        .cc_ack_o      (cc_ack_o[e]),
        .capture_o     (capture),
        .capture_last_o(capture_last),
        .errors_o      (cc_errors)
    );

    assign tbif.model_errors[e] = tile_errors + cc_errors;

    // Count core clock edges inside the power-on reset
    initial begin
      ready_o[e] = 1'b0;
      wait (tbif.core_rst_n[e] === 1'b1);
      wait (tbif.core_rst_n[e] === 1'b0);
      repeat (ResetEdges) @(posedge tbif.core_clk[e]);
      ready_o[e] = 1'b1;
    end

    // Record the capture and scan pulse counts whenever TILE_CTL changes
    always @(common_i[e][0]) begin
      tbif.captures_at_ctl[e] = tbif.captures[e];
      tbif.pulses_at_ctl[e]   = tbif.shift_pulses[e];
    end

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

    always @(wrck_i[e]) begin
      wrck_edge = $time;
      if (tbif.assertions_on && wsc_change == $time && wrstn_i[e] === 1'b1) begin
        wsc_errors++;
        $error("endpoint %0d: WRCK edge at a change of the wrapper controls", e);
      end
    end

    always @(select_wir_i[e] or shift_wr_i[e] or capture_wr_i[e] or update_wr_i[e] or
             transfer_dr_i[e] or wsi_i[e]) begin
      wsc_change = $time;
      if (tbif.assertions_on && wrstn_i[e] === 1'b1 && (wrck_i[e] !== 1'b0 || wrck_edge == $time))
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
        .scan_clk_i   (scan_clk_i[e]),
        .scan_pulses_i(tbif.shift_pulses[e]),
        .wrck_i       (wrck_i[e]),
        .wrstn_i      (wrstn_i[e]),
        .select_wir_i (select_wir_i[e]),
        .shift_wr_i   (shift_wr_i[e]),
        .capture_wr_i (capture_wr_i[e]),
        .update_wr_i  (update_wr_i[e]),
        .transfer_dr_i(transfer_dr_i[e]),
        .errors_o     (order_errors)
    );

    // Stalls counted at the scan ports
    ctm_scan_stall_monitor #(
        .ENDPOINT(e)
    ) u_stall (
        .core_clk_i(tbif.core_clk[e]),
        .scan_en_i (scan_en_i[e]),
        .scan_clk_i(scan_clk_i[e])
    );

    // Wrapped cores on the last hop, the LIFO core on branch 0
    if (WRAPPERS && e >= NUM_EP - NUM_BRANCHES) begin : g_wrapped
      int unsigned core_errors;

      ctm_tb_wrapped_core #(
          .LIFO         (e == NUM_EP - NUM_BRANCHES),
          .FUNC_CLOCK_PS(e == NUM_EP - NUM_BRANCHES ? LIFO_CLK_PS : 0)
      ) u_wrapped (
          .core_clk_i   (tbif.core_clk[e]),
          .core_rst_ni  (tbif.core_rst_n[e]),
          .test_mode_i  (test_mode_i),
          .check_i      (tbif.assertions_on),
          .wrck_i       (wrck_i[e]),
          .wrstn_i      (wrstn_i[e]),
          .select_wir_i (select_wir_i[e]),
          .shift_wr_i   (shift_wr_i[e]),
          .capture_wr_i (capture_wr_i[e]),
          .update_wr_i  (update_wr_i[e]),
          .transfer_dr_i(transfer_dr_i[e]),
          .wsi_i        (wsi_i[e]),
          .wso_o        (wso_o[e]),
          .errors_o     (core_errors),
          .held_o       (tbif.wrap_held[e])
      );

      assign tbif.wrap_errors[e] = wsc_errors + order_errors + core_errors;
    end else begin : g_bare
      assign wso_o[e] = 1'b0;
      assign tbif.wrap_errors[e] = wsc_errors + order_errors;
      assign tbif.wrap_held[e] = 0;
    end
  end
endmodule
