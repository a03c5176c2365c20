// Network core

`include "ctm_assert.svh"

module ctm_core
  import ctm_pkg::word_t, ctm_pkg::frm_t, ctm_pkg::fwd_t, ctm_pkg::rsp_t, ctm_pkg::ack_t;
  import ctm_pkg::CHANS, ctm_pkg::NUM_COMMON, ctm_pkg::COMMON_W;
#(
    parameter int unsigned NUM_BRANCHES = ctm_pkg::NUM_BRANCHES,
    parameter int unsigned HOPS = ctm_pkg::HOPS,
    localparam int unsigned NUM_EP = NUM_BRANCHES * HOPS
) (
    input logic net_clk_i,
    input logic net_rst_ni,
    input logic test_mode_i,

    // Packet words from the ingress
    input  logic  in_valid_i,
    input  word_t in_data_i,
    output logic  in_ready_o,
    input  logic  in_cut_i,

    // Response words to the egress port
    output logic  out_valid_o,
    output word_t out_data_o,
    output logic  out_last_o,
    input  logic  out_ready_i,

    // Port counters and summary
    input  logic  [15:0] lost_responses_i,
    input  logic  [15:0] overflow_i,
    output word_t        status_o,

    // Core clocks and resets
    input logic [NUM_EP-1:0] core_clk_i,
    input logic [NUM_EP-1:0] core_rst_ni,

    // Scan ports
    output logic [NUM_EP-1:0]            scan_en_o,
    output logic [NUM_EP-1:0]            scan_clk_o,
    output logic [NUM_EP-1:0][CHANS-1:0] scan_in_o,
    input  logic [NUM_EP-1:0][CHANS-1:0] scan_out_i,

    // Clock controllers
    output logic [NUM_EP-1:0]      cc_req_o,
    output logic [NUM_EP-1:0][1:0] cc_pulses_o,
    input  logic [NUM_EP-1:0]      cc_ack_i,

    // Common registers
    output logic [NUM_EP-1:0][NUM_COMMON-1:0][COMMON_W-1:0] common_o,

    // Wrapper serial control
    output logic [NUM_EP-1:0] wrck_o,
    output logic [NUM_EP-1:0] wrstn_o,
    output logic [NUM_EP-1:0] select_wir_o,
    output logic [NUM_EP-1:0] shift_wr_o,
    output logic [NUM_EP-1:0] capture_wr_o,
    output logic [NUM_EP-1:0] update_wr_o,
    output logic [NUM_EP-1:0] transfer_dr_o,
    output logic [NUM_EP-1:0] wsi_o,
    input  logic [NUM_EP-1:0] wso_i
);

  // Framer to run-length decoder, and on to the sequencer
  logic                               frm_valid;
  frm_t                               frm;
  logic                               frm_ready;
  logic                               synced;
  logic  [            15:0]           link_errors;
  logic  [            15:0]           header_errors;
  word_t                              framer_words;
  logic                               seq_frm_valid;
  frm_t                               seq_frm;
  logic                               seq_frm_ready;

  // Sequencer to fabric
  logic                               fwd_valid;
  fwd_t                               fwd;
  logic                               fwd_ready;
  logic  [NUM_BRANCHES-1:0][HOPS-1:0] fwd_branch_mask;

  // Broadcast write
  logic                               cfg_issue;
  logic  [             7:0]           cfg_tag;
  logic                               cfg_done;
  ack_t                               cfg_result;
  ack_t  [NUM_BRANCHES-1:0]           branch_ack;

  // Responses
  logic                               root_rsp_valid;
  rsp_t                               root_rsp;
  logic                               root_rsp_ready;
  logic                               fab_rsp_valid;
  rsp_t                               fab_rsp;
  logic                               fab_rsp_ready;

  // Endpoint links
  logic  [      NUM_EP-1:0]           ep_fwd_valid;
  fwd_t  [      NUM_EP-1:0]           ep_fwd;
  logic  [      NUM_EP-1:0]           ep_fwd_ready;
  logic  [      NUM_EP-1:0]           ep_rsp_valid;
  rsp_t  [      NUM_EP-1:0]           ep_rsp;
  logic  [      NUM_EP-1:0]           ep_rsp_ready;
  ack_t  [      NUM_EP-1:0]           ep_ack;

  ctm_framer u_framer (
      .test_mode_i    (test_mode_i),
      .clk_i          (net_clk_i),
      .rst_ni         (net_rst_ni),
      .in_valid_i     (in_valid_i),
      .in_data_i      (in_data_i),
      .in_ready_o     (in_ready_o),
      .in_cut_i       (in_cut_i),
      .out_valid_o    (frm_valid),
      .out_o          (frm),
      .out_ready_i    (frm_ready),
      .synced_o       (synced),
      .link_errors_o  (link_errors),
      .header_errors_o(header_errors),
      .words_o        (framer_words)
  );

  ctm_rl_decode u_rl_decode (
      .clk_i      (net_clk_i),
      .rst_ni     (net_rst_ni),
      .in_valid_i (frm_valid),
      .in_i       (frm),
      .in_ready_o (frm_ready),
      .out_valid_o(seq_frm_valid),
      .out_o      (seq_frm),
      .out_ready_i(seq_frm_ready)
  );

  ctm_sequencer #(
      .NUM_BRANCHES(NUM_BRANCHES),
      .HOPS        (HOPS)
  ) u_sequencer (
      .clk_i            (net_clk_i),
      .rst_ni           (net_rst_ni),
      .frm_valid_i      (seq_frm_valid),
      .frm_i            (seq_frm),
      .frm_ready_o      (seq_frm_ready),
      .fwd_valid_o      (fwd_valid),
      .fwd_o            (fwd),
      .fwd_ready_i      (fwd_ready),
      .fwd_branch_mask_o(fwd_branch_mask),
      .cfg_issue_o      (cfg_issue),
      .cfg_tag_o        (cfg_tag),
      .cfg_done_i       (cfg_done),
      .cfg_result_i     (cfg_result),
      .rsp_valid_o      (root_rsp_valid),
      .rsp_o            (root_rsp),
      .rsp_ready_i      (root_rsp_ready),
      .link_errors_i    (link_errors),
      .header_errors_i  (header_errors),
      .lost_responses_i (lost_responses_i),
      .overflow_i       (overflow_i),
      .synced_i         (synced),
      .words_i          (framer_words),
      .status_o         (status_o)
  );

  ctm_bcast_root #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_bcast_root (
      .clk_i       (net_clk_i),
      .rst_ni      (net_rst_ni),
      .issue_i     (cfg_issue),
      .tag_i       (cfg_tag),
      .branch_ack_i(branch_ack),
      .done_o      (cfg_done),
      .result_o    (cfg_result)
  );

  ctm_fabric #(
      .NUM_BRANCHES(NUM_BRANCHES),
      .HOPS        (HOPS)
  ) u_fabric (
      .test_mode_i     (test_mode_i),
      .clk_i           (net_clk_i),
      .rst_ni          (net_rst_ni),
      .in_valid_i      (fwd_valid),
      .in_i            (fwd),
      .in_ready_o      (fwd_ready),
      .in_branch_mask_i(fwd_branch_mask),
      .ep_valid_o      (ep_fwd_valid),
      .ep_fwd_o        (ep_fwd),
      .ep_ready_i      (ep_fwd_ready),
      .ep_rsp_valid_i  (ep_rsp_valid),
      .ep_rsp_i        (ep_rsp),
      .ep_rsp_ready_o  (ep_rsp_ready),
      .ep_ack_i        (ep_ack),
      .out_valid_o     (fab_rsp_valid),
      .out_o           (fab_rsp),
      .out_ready_i     (fab_rsp_ready),
      .branch_ack_o    (branch_ack)
  );

  // Endpoints
  for (genvar ep = 0; ep < NUM_EP; ep++) begin : g_ep
    ctm_endpoint #(
        .EP_ID      (ep),
        .CHANS      (CHANS),
        .BRANCHES   (NUM_BRANCHES),
        .BRANCH_HOPS(HOPS)
    ) u_endpoint (
        .net_clk_i    (net_clk_i),
        .net_rst_ni   (net_rst_ni),
        .test_mode_i  (test_mode_i),
        .fwd_valid_i  (ep_fwd_valid[ep]),
        .fwd_i        (ep_fwd[ep]),
        .fwd_ready_o  (ep_fwd_ready[ep]),
        .rsp_valid_o  (ep_rsp_valid[ep]),
        .rsp_o        (ep_rsp[ep]),
        .rsp_ready_i  (ep_rsp_ready[ep]),
        .ack_o        (ep_ack[ep]),
        .core_clk_i   (core_clk_i[ep]),
        .core_rst_ni  (core_rst_ni[ep]),
        .scan_en_o    (scan_en_o[ep]),
        .scan_clk_o   (scan_clk_o[ep]),
        .scan_in_o    (scan_in_o[ep]),
        .scan_out_i   (scan_out_i[ep]),
        .cc_req_o     (cc_req_o[ep]),
        .cc_pulses_o  (cc_pulses_o[ep]),
        .cc_ack_i     (cc_ack_i[ep]),
        .common_o     (common_o[ep]),
        .wrck_o       (wrck_o[ep]),
        .wrstn_o      (wrstn_o[ep]),
        .select_wir_o (select_wir_o[ep]),
        .shift_wr_o   (shift_wr_o[ep]),
        .capture_wr_o (capture_wr_o[ep]),
        .update_wr_o  (update_wr_o[ep]),
        .transfer_dr_o(transfer_dr_o[ep]),
        .wsi_o        (wsi_o[ep]),
        .wso_i        (wso_i[ep])
    );
  end

  ctm_egress u_egress (
      .clk_i       (net_clk_i),
      .rst_ni      (net_rst_ni),
      .root_valid_i(root_rsp_valid),
      .root_i      (root_rsp),
      .root_ready_o(root_rsp_ready),
      .fab_valid_i (fab_rsp_valid),
      .fab_i       (fab_rsp),
      .fab_ready_o (fab_rsp_ready),
      .out_valid_o (out_valid_o),
      .out_data_o  (out_data_o),
      .out_last_o  (out_last_o),
      .out_ready_i (out_ready_i)
  );

  // Take no packet word and offer no response word in reset
  `CTM_ASSERT_ASYNC(no_input_in_reset, net_clk_i, !net_rst_ni |-> !in_ready_o)
  `CTM_ASSERT_ASYNC(no_output_in_reset, net_clk_i, !net_rst_ni |-> !out_valid_o)

endmodule
