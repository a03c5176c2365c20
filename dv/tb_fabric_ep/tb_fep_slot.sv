// Endpoint with its core, scan chains and clock controller

module tb_fep_slot
  import ctm_pkg::*;
  import tb_fep_pkg::*;
#(
    parameter int unsigned EP_ID = 0
) (
    input logic net_clk_i,
    input logic net_rst_ni,

    input  logic fwd_valid_i,
    input  fwd_t fwd_i,
    output logic fwd_ready_o,

    output logic rsp_valid_o,
    output rsp_t rsp_o,
    input  logic rsp_ready_i,

    output ack_t ack_o,

    input int   period_i,
    input int   phase_i,
    input logic run_i,
    input logic core_rst_ni,

    output logic                                core_clk_o,
    output logic [NUM_COMMON-1:0][COMMON_W-1:0] common_o
);

  logic             core_clk;
  logic             core_rst_n;
  logic             scan_en;
  logic             scan_clk;
  logic [CHANS-1:0] scan_in;
  logic [CHANS-1:0] scan_out;
  logic             cc_req;
  logic [      1:0] cc_pulses;
  logic             cc_ack;
  logic             held_en;
  logic             held_req;
  logic [CHANS-1:0] held_in;
  logic             wrck;
  logic             wrstn;
  logic             select_wir;
  logic             shift_wr;
  logic             capture_wr;
  logic             update_wr;
  logic             transfer_dr;
  logic             wsi;

  assign core_clk_o = core_clk;

  // Generate the core clock, held low while stopped
  initial begin
    core_clk = 1'b0;
    #(phase_i);
    forever begin
      if (run_i && period_i >= 2) begin
        #(period_i / 2) core_clk = 1'b1;
        #(period_i - period_i / 2) core_clk = 1'b0;
      end else begin
        #(1000);
      end
    end
  end

  // Release the core reset on a falling edge
  logic release_q;
  always @(negedge core_clk or negedge core_rst_ni) begin
    if (!core_rst_ni) release_q <= 1'b0;
    else release_q <= 1'b1;
  end
  assign core_rst_n = core_rst_ni && release_q;

  ctm_endpoint #(
      .EP_ID      (EP_ID),
      .CHANS      (CHANS),
      .BRANCHES   (NB),
      .BRANCH_HOPS(HOP_COUNT)
  ) u_endpoint (
      .net_clk_i    (net_clk_i),
      .net_rst_ni   (net_rst_ni),
      .test_mode_i  (1'b0),
      .fwd_valid_i  (fwd_valid_i),
      .fwd_i        (fwd_i),
      .fwd_ready_o  (fwd_ready_o),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_o        (rsp_o),
      .rsp_ready_i  (rsp_ready_i),
      .ack_o        (ack_o),
      .core_clk_i   (core_clk),
      .core_rst_ni  (core_rst_n),
      .scan_en_o    (scan_en),
      .scan_clk_o   (scan_clk),
      .scan_in_o    (scan_in),
      .scan_out_i   (scan_out),
      .cc_req_o     (cc_req),
      .cc_pulses_o  (cc_pulses),
      .cc_ack_i     (cc_ack),
      .common_o     (common_o),
      .wrck_o       (wrck),
      .wrstn_o      (wrstn),
      .select_wir_o (select_wir),
      .shift_wr_o   (shift_wr),
      .capture_wr_o (capture_wr),
      .update_wr_o  (update_wr),
      .transfer_dr_o(transfer_dr),
      .wsi_o        (wsi),
      .wso_i        (1'b0)
  );

  // Hold the values seen just before each rising edge
  always @(negedge core_clk) begin
    held_en  <= scan_en;
    held_req <= cc_req;
    held_in  <= scan_in;
  end

  // Drive scan-out from the chain model between edges
  always @(negedge core_clk) begin
    if (device_chain[EP_ID] != null) scan_out <= device_chain[EP_ID].out();
  end

  // Shift the chains on every scan pulse
  always @(posedge scan_clk) begin
    board.pulse(EP_ID, held_in, held_en, held_req);
    if (device_chain[EP_ID] != null) void'(device_chain[EP_ID].shift(held_in));
  end

  // Answer capture requests four-phase
  initial begin
    logic [1:0] pulses;
    int wait_cycles;
    cc_ack = 1'b0;
    forever begin
      @(negedge core_clk);
      if (cc_req === 1'b1 && !cc_ack) begin
        pulses = cc_pulses;
        if (pulses == 2'd0) board.error($sformatf("ep %0d capture request with 0 pulses", EP_ID));
        wait_cycles = $urandom_range(1, 4);
        repeat (wait_cycles) begin
          @(negedge core_clk);
          if (cc_req !== 1'b1)
            board.error($sformatf("ep %0d cc_req_o fell before cc_ack_i", EP_ID));
          if (cc_pulses !== pulses) board.error($sformatf("ep %0d cc_pulses_o changed", EP_ID));
        end

        // Load the captured response and acknowledge
        if (device_chain[EP_ID] != null) device_chain[EP_ID].capture(EP_ID, device_launches[EP_ID]);
        device_launches[EP_ID]++;
        cc_ack = 1'b1;
        while (cc_req === 1'b1) begin
          @(negedge core_clk);
          if (cc_req === 1'b1 && cc_pulses !== pulses) begin
            board.error($sformatf("ep %0d cc_pulses_o changed", EP_ID));
          end
        end
        repeat ($urandom_range(0, 2)) @(negedge core_clk);
        cc_ack = 1'b0;
      end
    end
  end

  // Report each capture request
  always @(posedge cc_req) board.launch_seen[EP_ID].push_back(int'(cc_pulses));

endmodule
