// Wrapper pin monitor

module ctm_wrap_monitor #(
    parameter  int unsigned                 NUM_IN       = 8,
    parameter  int unsigned                 NUM_OUT      = 8,
    parameter  int unsigned                 NUM_CELL2    = 1,
    parameter  logic        [   NUM_IN-1:0] SAFE_IN      = '0,
    parameter  logic        [  NUM_OUT-1:0] SAFE_OUT     = '0,
    parameter  logic        [NUM_CELL2-1:0] SAFE_CELL2   = '0,
    parameter  int unsigned                 FUNC_HALF_PS = 0,
    parameter  bit                          CLOCK_PIN    = 1'b0,
    parameter  int unsigned                 STOP_PULSES  = 16,
    localparam int unsigned                 Length       = NUM_IN + NUM_OUT + 2 * NUM_CELL2
) (
    input  logic                 core_clk_i,
    input  logic                 check_i,
    input  logic                 wrck_i,
    input  logic                 wrstn_i,
    input  logic                 select_wir_i,
    input  logic                 shift_wr_i,
    input  logic                 capture_wr_i,
    input  logic                 update_wr_i,
    input  logic                 transfer_dr_i,
    input  logic                 wsi_i,
    input  logic                 wso_i,
    input  logic [   NUM_IN-1:0] func_in_i,
    input  logic [   NUM_IN-1:0] core_in_i,
    input  logic [  NUM_OUT-1:0] core_out_i,
    input  logic [  NUM_OUT-1:0] func_out_i,
    input  logic [NUM_CELL2-1:0] func_cell2_i,
    input  logic [NUM_CELL2-1:0] core_cell2_i,
    output int unsigned          errors_o,
    output int unsigned          held_o
);
  timeunit 1ps; timeprecision 1ps;

  // Two-bit cell 0 may carry a running functional clock, whose switch takes up to five rises
  localparam bit ClockRuns = FUNC_HALF_PS != 0;
  localparam int unsigned SwitchRises = 5;

  logic [         3:0] wir_shift_q;
  logic [         3:0] wir_q;
  logic                wby_q;
  logic [  Length-1:0] wbr_q;
  logic [  Length-1:0] update_q;
  logic                bypass;
  logic                safe;
  logic                boundary;
  logic [   NUM_IN-1:0] expected_core_in;
  logic [  NUM_OUT-1:0] expected_func_out;
  logic [NUM_CELL2-1:0] expected_cell2;
  logic                expected_wso;

  // Running clock pin
  logic [   Length-1:0] wbr_unknown_q;
  logic [   Length-1:0] update_unknown_q;
  logic                 wso_unknown;
  logic [NUM_CELL2-1:0] cell2_care;
  logic [   NUM_IN-1:0] core_in_last;
  logic [  NUM_OUT-1:0] func_out_last;
  logic [NUM_CELL2-1:0] cell2_last;
  bit                   bypass_seen;
  bit                   clock_switching;
  bit                   clock_free;
  int unsigned          switch_rises;

  // Stopped clock pin
  bit                   stop_switching;
  int unsigned          stop_count;
  longint               stop_done_ps;

  initial begin
    errors_o = 0;
    held_o   = 0;
    bypass_seen = 1'b1;
    switch_rises = 0;
    stop_switching = 1'b0;
    stop_count = 0;
    stop_done_ps = -1;
  end

  // Decode the instruction, unlisted codes as bypass
  assign boundary = wir_q == 4'h1 || wir_q == 4'h2;
  assign safe = wir_q == 4'h3;
  assign bypass = !(boundary || safe || wir_q == 4'h4);

  // Shadow wrapper on WRCK
  always @(posedge wrck_i or negedge wrstn_i) begin
    if (!wrstn_i) begin
      wir_shift_q      <= '0;
      wir_q            <= '0;
      wby_q            <= 1'b0;
      wbr_q            <= '0;
      update_q         <= '0;
      wbr_unknown_q    <= '0;
      update_unknown_q <= '0;
    end else if (select_wir_i) begin
      if (shift_wr_i) begin
        wir_shift_q <= {wsi_i, wir_shift_q[3:1]};
      end else begin
        if (capture_wr_i) wir_shift_q <= wir_q;
        if (update_wr_i) wir_q <= wir_shift_q <= 4'h4 ? wir_shift_q : 4'h0;
      end
    end else if (boundary) begin
      if (shift_wr_i) begin
        wbr_q <= {wsi_i, wbr_q[Length-1:1]};
        wbr_unknown_q <= {1'b0, wbr_unknown_q[Length-1:1]};
      end else if (capture_wr_i) begin
        wbr_q[NUM_IN-1:0] <= func_in_i;
        wbr_q[NUM_IN+:NUM_OUT] <= core_out_i;
        for (int k = 0; k < NUM_CELL2; k++) wbr_q[NUM_IN+NUM_OUT+2*k] <= func_cell2_i[k];

        // Take a captured running clock as unknown, because its edge can meet the WRCK edge
        wbr_unknown_q[NUM_IN+NUM_OUT-1:0] <= '0;
        for (int k = 0; k < NUM_CELL2; k++) begin
          wbr_unknown_q[NUM_IN+NUM_OUT+2*k] <= ClockRuns && k == 0;
        end
      end else if (transfer_dr_i) begin
        for (int k = 0; k < NUM_CELL2; k++) begin
          wbr_q[NUM_IN+NUM_OUT+2*k]   <= wbr_q[NUM_IN+NUM_OUT+2*k+1];
          wbr_q[NUM_IN+NUM_OUT+2*k+1] <= wbr_q[NUM_IN+NUM_OUT+2*k];
          wbr_unknown_q[NUM_IN+NUM_OUT+2*k]   <= wbr_unknown_q[NUM_IN+NUM_OUT+2*k+1];
          wbr_unknown_q[NUM_IN+NUM_OUT+2*k+1] <= wbr_unknown_q[NUM_IN+NUM_OUT+2*k];
        end
      end
      if (update_wr_i && !shift_wr_i) begin
        for (int i = 0; i < NUM_IN + NUM_OUT; i++) update_q[i] <= wbr_q[i];
        for (int k = 0; k < NUM_CELL2; k++) begin
          update_q[NUM_IN+NUM_OUT+2*k] <= wbr_q[NUM_IN+NUM_OUT+2*k];
          update_unknown_q[NUM_IN+NUM_OUT+2*k] <= wbr_unknown_q[NUM_IN+NUM_OUT+2*k];
        end
      end
    end else begin
      if (shift_wr_i) wby_q <= wsi_i;
      else if (capture_wr_i) wby_q <= 1'b0;
    end
  end

  // A clock pin whose functional clock is stopped takes its held value at the STOP_PULSES-th
  // counted WRCK pulse after the WIR update that leaves WS_BYPASS, and is low until then. Pulses
  // with SelectWIR high and UpdateWR pulses into the WBR are not counted.
  always @(posedge wrck_i or negedge wrstn_i) begin
    if (!wrstn_i) begin
      stop_switching = 1'b0;
    end else if (CLOCK_PIN && !ClockRuns) begin
      if (select_wir_i && update_wr_i && !shift_wr_i) begin
        logic [3:0] next_wir;
        next_wir = wir_shift_q <= 4'h4 ? wir_shift_q : 4'h0;
        if (next_wir == 4'h0) begin
          stop_switching = 1'b0;
        end else if (bypass) begin
          stop_switching = 1'b1;
          stop_count = 0;
        end
      end else if (stop_switching && !select_wir_i && !(update_wr_i && boundary)) begin
        stop_count++;
        if (stop_count == STOP_PULSES) begin
          stop_switching = 1'b0;
          stop_done_ps = $time;
        end
      end
    end
  end

  // Expected cell outputs and serial output
  always_comb begin
    for (int i = 0; i < NUM_IN; i++) begin
      expected_core_in[i] = bypass ? func_in_i[i] : (safe ? SAFE_IN[i] : update_q[i]);
    end
    for (int j = 0; j < NUM_OUT; j++) begin
      expected_func_out[j] = bypass ? core_out_i[j] : (safe ? SAFE_OUT[j] : update_q[NUM_IN+j]);
    end
    for (int k = 0; k < NUM_CELL2; k++) begin
      expected_cell2[k] = bypass ? func_cell2_i[k] :
          (safe ? SAFE_CELL2[k] : update_q[NUM_IN+NUM_OUT+2*k]);
    end
    expected_wso = select_wir_i ? wir_shift_q[0] : (boundary ? wbr_q[0] : wby_q);
    wso_unknown  = !select_wir_i && boundary && wbr_unknown_q[0];

    // Leave out a running clock pin while it follows its clock or switches, and a stopped one
    // until it has counted its pulses
    cell2_care   = '1;
    if (ClockRuns) begin
      cell2_care[0] = !(clock_free || (!bypass && !safe && update_unknown_q[NUM_IN+NUM_OUT]));
    end
    if (stop_switching) cell2_care[0] = 1'b0;
  end

  // Follow each switch of a running clock pin until five functional clock rises have passed. The
  // count moves 1 ps after each rise, so a pin that changes on the fifth rise is still free.
  assign clock_switching = ClockRuns && (bypass != bypass_seen || switch_rises < SwitchRises);
  assign clock_free = ClockRuns && (bypass || clock_switching);

  always @(posedge func_cell2_i[0]) begin
    #1;
    if (bypass != bypass_seen) begin
      bypass_seen  = bypass;
      switch_rises = 1;
    end else if (switch_rises < SwitchRises) begin
      switch_rises++;
    end
  end

  // Flag any wrapped output that moves while ShiftWR is high, apart from a free clock pin
  always @(core_in_i or func_out_i or core_cell2_i) begin
    bit pin_only;
    pin_only = (clock_free || stop_switching || stop_done_ps == $time) &&
        core_in_i == core_in_last && func_out_i == func_out_last &&
        (core_cell2_i ^ cell2_last) == NUM_CELL2'(1);
    core_in_last  = core_in_i;
    func_out_last = func_out_i;
    cell2_last    = core_cell2_i;
    if (check_i && shift_wr_i === 1'b1 && !pin_only) begin
      errors_o++;
      $error("%m: wrapped output changed during shift (core_in %h func_out %h cell2 %h)",
             core_in_i, func_out_i, core_cell2_i);
    end
  end

  // Compare the outputs with the shadow between core edges
  always @(negedge core_clk_i) begin
    if (check_i && !$isunknown(wrstn_i)) begin
      if (core_in_i !== expected_core_in || func_out_i !== expected_func_out ||
          (core_cell2_i & cell2_care) !== (expected_cell2 & cell2_care)) begin
        errors_o++;
        if (errors_o <= 10)
          $error("%m: instruction %h, core_in %h func_out %h cell2 %h, expected %h %h %h",
                 wir_q, core_in_i, func_out_i, core_cell2_i, expected_core_in,
                 expected_func_out, expected_cell2);
      end else if (shift_wr_i === 1'b1 && !bypass && !boundary) begin
        held_o++;
      end
      if (wso_i !== expected_wso && !wso_unknown) begin
        errors_o++;
        if (errors_o <= 10) $error("%m: wso %b, expected %b", wso_i, expected_wso);
      end
    end
  end

  // Running clock pin: edge for edge with its clock when free of a switch in WS_BYPASS, and no
  // high or low phase under half a functional clock period
  if (ClockRuns) begin : g_clock_pin
    longint func_edge_ps = -1;
    longint pin_edge_ps = -1;
    longint reset_edge_ps = -1;
    logic wrstn_at_edge;
    bit phase_reset;

    always @(negedge wrstn_i) begin
      reset_edge_ps = $time;
    end

    always @(func_cell2_i[0]) begin
      func_edge_ps = $time;
      #1;
      if (check_i && bypass && !clock_switching && core_cell2_i[0] !== func_cell2_i[0]) begin
        errors_o++;
        if (errors_o <= 10) begin
          $error("%m: clock pin %b under WS_BYPASS, functional clock %b", core_cell2_i[0],
                 func_cell2_i[0]);
        end
      end
    end

    // Leave out a phase in which WRSTN fell, which the specification allows to be short. The
    // reset can move the pin before the block above has noted its time, so the level of WRSTN at
    // the last pin edge is compared as well.
    always @(core_cell2_i[0]) begin
      longint now_ps;
      now_ps = $time;
      phase_reset = reset_edge_ps >= pin_edge_ps || (wrstn_at_edge === 1'b1 && wrstn_i !== 1'b1);
      wrstn_at_edge = wrstn_i;
      if (check_i && pin_edge_ps >= 0 && !phase_reset &&
          now_ps - pin_edge_ps < longint'(FUNC_HALF_PS)) begin
        errors_o++;
        if (errors_o <= 10) begin
          $error("%m: clock pin phase of %0d ps, half period %0d ps", now_ps - pin_edge_ps,
                 FUNC_HALF_PS);
        end
      end
      if (check_i && bypass && !clock_switching && func_edge_ps != now_ps) begin
        errors_o++;
        if (errors_o <= 10) $error("%m: clock pin moved without its functional clock");
      end
      pin_edge_ps = now_ps;
    end
  end
endmodule
