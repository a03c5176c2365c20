// JTAG TAP and TAM control

`include "ctm_assert.svh"

module ctm_tap
  import ctm_pkg::*;
#(
    parameter logic [31:0] IDCODE = 32'h1C7A_0001
) (
    input  logic  tck_i,
    input  logic  trst_ni,
    input  logic  tms_i,
    input  logic  tdi_i,
    output logic  tdo_o,
    output logic  tdo_en_o,
    input  logic  net_clk_i,
    input  logic  net_rst_ni,
    input  logic  test_mode_i,
    output logic  tam_en_o,
    output logic  net_srst_o,
    input  word_t status_i
);

  localparam int unsigned IR_W = 4;
  localparam int unsigned DR_W = 32;
  localparam int unsigned CTRL_W = 8;

  // Standard state encoding of IEEE 1149.1
  typedef enum logic [3:0] {
    EXIT2_DR         = 4'h0,
    EXIT1_DR         = 4'h1,
    SHIFT_DR         = 4'h2,
    PAUSE_DR         = 4'h3,
    SELECT_IR_SCAN   = 4'h4,
    UPDATE_DR        = 4'h5,
    CAPTURE_DR       = 4'h6,
    SELECT_DR_SCAN   = 4'h7,
    EXIT2_IR         = 4'h8,
    EXIT1_IR         = 4'h9,
    SHIFT_IR         = 4'hA,
    PAUSE_IR         = 4'hB,
    RUN_TEST_IDLE    = 4'hC,
    UPDATE_IR        = 4'hD,
    CAPTURE_IR       = 4'hE,
    TEST_LOGIC_RESET = 4'hF
  } tap_state_e;

  // Instructions, every other code selects BYPASS
  localparam logic [IR_W-1:0] IR_IDCODE = 4'h1;
  localparam logic [IR_W-1:0] IR_TAM_CTRL = 4'h8;
  localparam logic [IR_W-1:0] IR_TAM_STATUS = 4'h9;

  typedef enum logic [1:0] {
    DR_BYPASS,
    DR_IDCODE,
    DR_CTRL,
    DR_STATUS
  } dr_select_e;

  typedef struct packed {
    logic [5:0] reserved;
    logic       net_srst;
    logic       enable;
  } tam_ctrl_t;

  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0001;

  tap_state_e            state_q;
  tap_state_e            state_d;
  logic       [IR_W-1:0] ir_q;
  logic       [IR_W-1:0] ir_d;
  logic       [IR_W-1:0] ir_shift_q;
  logic       [IR_W-1:0] ir_shift_d;
  logic       [DR_W-1:0] dr_shift_q;
  logic       [DR_W-1:0] dr_shift_d;
  dr_select_e            dr_select;
  tam_ctrl_t             ctrl_q;
  tam_ctrl_t             ctrl_d;
  logic                  toggle_q;
  logic                  toggle_d;
  word_t                 status_tck;
  logic                  tdo_q;
  logic                  tdo_en_q;

  logic                  trst_net;
  logic                  toggle_net;
  logic                  enable_net;
  logic                  toggle_seen_q;
  logic                  load_q;
  logic                  load_d;
  logic       [     1:0] start_q;
  logic                  enable_q;
  logic                  enable_d;

  // State machine
  always_comb begin
    unique case (state_q)
      TEST_LOGIC_RESET: state_d = tms_i ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    state_d = tms_i ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_DR_SCAN:   state_d = tms_i ? SELECT_IR_SCAN : CAPTURE_DR;
      CAPTURE_DR:       state_d = tms_i ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         state_d = tms_i ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         state_d = tms_i ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         state_d = tms_i ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         state_d = tms_i ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        state_d = tms_i ? SELECT_DR_SCAN : RUN_TEST_IDLE;
      SELECT_IR_SCAN:   state_d = tms_i ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       state_d = tms_i ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         state_d = tms_i ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         state_d = tms_i ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         state_d = tms_i ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         state_d = tms_i ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:        state_d = tms_i ? SELECT_DR_SCAN : RUN_TEST_IDLE;
    endcase
  end

  // Instruction register
  always_comb begin
    ir_shift_d = ir_shift_q;
    ir_d = ir_q;
    if (state_q == CAPTURE_IR) begin
      ir_shift_d = IR_CAPTURE;
    end else if (state_q == SHIFT_IR) begin
      ir_shift_d = {tdi_i, ir_shift_q[IR_W-1:1]};
    end
    if (state_q == TEST_LOGIC_RESET) begin
      ir_d = IR_IDCODE;
    end else if (state_q == UPDATE_IR) begin
      ir_d = ir_shift_q;
    end
  end

  // Decode the data register
  always_comb begin
    case (ir_q)
      IR_IDCODE:     dr_select = DR_IDCODE;
      IR_TAM_CTRL:   dr_select = DR_CTRL;
      IR_TAM_STATUS: dr_select = DR_STATUS;
      default:       dr_select = DR_BYPASS;
    endcase
  end

  // Data registers share one shift register
  always_comb begin
    dr_shift_d = dr_shift_q;
    if (state_q == CAPTURE_DR) begin
      unique case (dr_select)
        DR_IDCODE: dr_shift_d = IDCODE;
        DR_CTRL:   dr_shift_d = DR_W'(ctrl_q);
        DR_STATUS: dr_shift_d = status_tck;
        DR_BYPASS: dr_shift_d = '0;
      endcase
    end else if (state_q == SHIFT_DR) begin
      unique case (dr_select)
        DR_IDCODE: dr_shift_d = {tdi_i, dr_shift_q[DR_W-1:1]};
        DR_STATUS: dr_shift_d = {tdi_i, dr_shift_q[DR_W-1:1]};
        DR_CTRL:   dr_shift_d = DR_W'({tdi_i, dr_shift_q[CTRL_W-1:1]});
        DR_BYPASS: dr_shift_d = DR_W'(tdi_i);
      endcase
    end
  end

  // TAM_CTRL, with a toggle that marks every change for the network side
  always_comb begin
    ctrl_d = ctrl_q;
    if (state_q == TEST_LOGIC_RESET) begin
      ctrl_d = '0;
    end else if (state_q == UPDATE_DR && dr_select == DR_CTRL) begin
      ctrl_d = dr_shift_q[CTRL_W-1:0];
    end
  end

  assign toggle_d = toggle_q ^ (ctrl_d != ctrl_q);

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      state_q    <= TEST_LOGIC_RESET;
      ir_q       <= IR_IDCODE;
      ir_shift_q <= '0;
      dr_shift_q <= '0;
      ctrl_q     <= '0;
      toggle_q   <= 1'b0;
    end else begin
      state_q    <= state_d;
      ir_q       <= ir_d;
      ir_shift_q <= ir_shift_d;
      dr_shift_q <= dr_shift_d;
      ctrl_q     <= ctrl_d;
      toggle_q   <= toggle_d;
    end
  end

  // Drive TDO on the falling edge
  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tdo_q    <= 1'b0;
      tdo_en_q <= 1'b0;
    end else begin
      tdo_en_q <= (state_q == SHIFT_IR) || (state_q == SHIFT_DR);
      if (state_q == SHIFT_IR) begin
        tdo_q <= ir_shift_q[0];
      end else if (state_q == SHIFT_DR) begin
        tdo_q <= dr_shift_q[0];
      end else begin
        tdo_q <= 1'b0;
      end
    end
  end

  assign tdo_o = tdo_q;
  assign tdo_en_o = tdo_en_q;

  // Status snapshot handshake
  logic  trst_hold_n;
  logic  status_req_q;
  logic  status_req_net;
  logic  status_ack_q;
  logic  status_ack_tck;
  logic  status_ack_seen_q;
  word_t status_sync_tck;
  logic  status_take;
  logic  status_load;
  word_t status_snap_q;

  // Stretch TRST over two network edges. The synchronizer asserts without a clock, so no pulse is
  // too short for it. It also resets the network half of the status handshake, which a network
  // reset leaves running so that TAM_STATUS shows the reset values of its sources.
  ctm_reset_sync u_trst_net_sync (
      .clk_i      (net_clk_i),
      .rst_ni     (trst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (trst_hold_n)
  );

  // Take the snapshot and ask for the next one. The network side holds the snapshot from its
  // acknowledge until the next request. The acknowledge passes one flop more than the snapshot
  // does, so that every bit of the synchronized snapshot has settled when it is taken.
  ctm_sync #(
      .WIDTH($bits(word_t))
  ) u_status_sync (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .d_i   (status_snap_q),
      .q_o   (status_sync_tck)
  );

  ctm_sync u_status_ack_sync (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .d_i   (status_ack_q),
      .q_o   (status_ack_tck)
  );

  assign status_take = status_ack_seen_q == status_req_q;

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      status_ack_seen_q <= 1'b0;
      status_req_q      <= 1'b1;
      status_tck        <= '0;
    end else begin
      status_ack_seen_q <= status_ack_tck;
      if (status_take) begin
        status_req_q <= !status_req_q;
        status_tck   <= status_sync_tck;
      end
    end
  end

  // Load the snapshot on a new request and hold it until the next one
  ctm_sync u_status_req_sync (
      .clk_i (net_clk_i),
      .rst_ni(trst_hold_n),
      .d_i   (status_req_q),
      .q_o   (status_req_net)
  );

  assign status_load = status_req_net != status_ack_q;

  always_ff @(posedge net_clk_i or negedge trst_hold_n) begin
    if (!trst_hold_n) begin
      status_ack_q <= 1'b0;
    end else begin
      status_ack_q <= status_req_net;
    end
  end

  always_ff @(posedge net_clk_i) begin
    if (status_load) begin
      status_snap_q <= status_i;
    end
  end

  // Hold the soft reset off in scan test so that the network reset stays under pin control
  assign net_srst_o = ctrl_q.net_srst && !test_mode_i;

  // Synchronize the stretched TRST, the update toggle and the enable level
  ctm_sync #(
      .WIDTH(3)
  ) u_ctrl_sync (
      .clk_i (net_clk_i),
      .rst_ni(net_rst_ni),
      .d_i   ({trst_hold_n, toggle_q, ctrl_q.enable}),
      .q_o   ({trst_net, toggle_net, enable_net})
  );

  // Load the enable one cycle after the toggle edge, when its own synchronizer has settled too.
  // Load it once after every network reset as well, because the toggle parity says nothing then.
  assign load_d = (toggle_net != toggle_seen_q) || (start_q == 2'd2);

  always_comb begin
    enable_d = enable_q;
    if (!trst_net) begin
      enable_d = 1'b0;
    end else if (load_q) begin
      enable_d = enable_net;
    end
  end

  always_ff @(posedge net_clk_i or negedge net_rst_ni) begin
    if (!net_rst_ni) begin
      toggle_seen_q <= 1'b0;
      load_q        <= 1'b0;
      start_q       <= '0;
      enable_q      <= 1'b0;
    end else begin
      toggle_seen_q <= toggle_net;
      load_q        <= load_d;
      start_q       <= (start_q == 2'd3) ? start_q : start_q + 2'd1;
      enable_q      <= enable_d;
    end
  end

  assign tam_en_o = enable_q;

  // Checks
  `CTM_ASSERT(tdo_enabled_in_shift, tck_i, trst_ni,
              tdo_en_o == ((state_q == SHIFT_IR) || (state_q == SHIFT_DR)))
  `CTM_ASSERT(state_known, tck_i, trst_ni, !$isunknown(state_q) && !$isunknown(ir_q))
  `CTM_ASSERT(toggle_marks_change, tck_i, trst_ni,
              $changed(ctrl_q) |-> $changed(toggle_q)
              || (state_q == TEST_LOGIC_RESET && ctrl_q == '0 && !toggle_q))
  `CTM_ASSERT(toggle_only_with_change, tck_i, trst_ni, $changed(toggle_q) |-> $changed(ctrl_q)
                                                       || state_q == TEST_LOGIC_RESET)
  `CTM_ASSERT(ctrl_cleared_in_reset_state, tck_i, trst_ni,
              state_q == TEST_LOGIC_RESET |=> ctrl_q == '0)
  `CTM_ASSERT(enable_off_under_trst, net_clk_i, net_rst_ni, !trst_net |=> !tam_en_o)
  `CTM_ASSERT(enable_off_after_trst_pulse, net_clk_i, net_rst_ni, !trst_hold_n |-> ##3 !tam_en_o)
  `CTM_ASSERT(snapshot_held_while_taken, net_clk_i, trst_hold_n,
              status_ack_q == status_req_net |=> $stable(status_snap_q))

endmodule
