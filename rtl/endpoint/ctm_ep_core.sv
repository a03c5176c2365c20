// Endpoint core side

`include "ctm_assert.svh"

module ctm_ep_core
  import ctm_pkg::cmd_t;
  import ctm_pkg::rsp_t;
  import ctm_pkg::NUM_COMMON;
  import ctm_pkg::COMMON_W;
#(
    parameter int unsigned CHANS = ctm_pkg::CHANS,
    parameter int unsigned QUEUE_DEPTH = 16
) (
    input logic core_clk_i,
    input logic core_rst_ni,
    input logic test_mode_i,
    input logic flush_i,
    input logic flush_hard_i,
    input logic queue_up_i,

    // Command queue, read side
    input  logic                         cmd_valid_i,
    input  cmd_t                         cmd_i,
    output logic                         cmd_ready_o,
    input  logic [$clog2(QUEUE_DEPTH):0] cmd_fill_i,

    // Response queue, write side
    output logic rsp_valid_o,
    output rsp_t rsp_o,
    input  logic rsp_ready_i,

    output logic ack_toggle_o,
    output logic heartbeat_o,
    output logic idle_o,

    // Scan chains and clock controller
    output logic             scan_en_o,
    output logic             scan_clk_o,
    output logic [CHANS-1:0] scan_in_o,
    input  logic [CHANS-1:0] scan_out_i,
    output logic             cc_req_o,
    output logic [      1:0] cc_pulses_o,
    input  logic             cc_ack_i,

    output logic [NUM_COMMON-1:0][COMMON_W-1:0] common_o,

    // Wrapper serial control
    output logic wrck_o,
    output logic wrstn_o,
    output logic select_wir_o,
    output logic shift_wr_o,
    output logic capture_wr_o,
    output logic update_wr_o,
    output logic transfer_dr_o,
    output logic wsi_o,
    input  logic wso_i
);

  import ctm_pkg::*;

  localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH) + 2;
  localparam int unsigned BUFFER_DEPTH = 2;
  localparam int unsigned STATUS_WORDS = 4;

  // Resets and flush
  logic                             flush;
  logic                             up_q;
  logic                             queue_up_q;
  logic          [             1:0] heartbeat_count_q;
  logic                             heartbeat_q;

  // Command buffer
  cmd_t          [BUFFER_DEPTH-1:0] buffer_q;
  logic          [             1:0] buffer_count_q;
  cmd_t                             head;
  logic                             head_valid;
  logic                             push;
  logic                             consume;
  logic                             consume_pair;
  logic          [     LEVEL_W-1:0] queue_level_q;

  // Dispatch
  logic                             blocked;
  logic                             pipe_busy;
  logic                             to_shift;
  logic                             commit_first;
  logic                             other_head;
  logic                             idle_q;
  logic                             commit_take;
  cmd_t                             commit_end;
  cmd_t                             shift_cmd;
  logic                             shift_valid;
  logic                             shift_ready;
  logic                             shift_busy;
  logic                             shift_pipe_busy;
  logic                             cfg_take;
  logic                             status_begin;
  logic                             status_done;
  logic                             drop;
  logic                             unload_take;
  logic                             wrap_head;
  logic                             wrap_valid;
  logic                             wrap_ready;
  logic                             wrap_busy;
  logic                             wrck_enable;
  cmd_cfg_t                         cfg_arg;

  // Common registers
  logic                             cfg_write_q;
  logic                             cfg_write;
  logic          [             7:0] cfg_addr_q;
  logic          [    COMMON_W-1:0] cfg_value_q;
  logic                             clear;

  // Shift control to compare
  logic                             open;
  logic                             chain_valid;
  logic                             stall;
  logic                             abort;
  logic                             unchecked;
  logic                             start;
  logic          [            15:0] start_pattern;
  logic                             start_check;
  logic                             start_compact;
  logic                             void_set;
  logic          [             4:0] start_chains;
  logic                             commit;
  logic                             discard;
  logic                             sample;
  logic          [       CHANS-1:0] sample_bits;
  logic          [       CHANS-1:0] expect_bits;
  logic          [       CHANS-1:0] mask_bits;
  logic                             compare_busy;
  logic                             unload_issue;
  logic                             unload_sample;
  logic                             unload_last;

  // Committed results
  logic                             fail;
  logic          [            15:0] fail_count;
  logic          [            15:0] first_pattern;
  logic          [            15:0] first_cycle;
  logic          [             3:0] first_chan;
  logic          [            15:0] stalls;
  logic          [            15:0] unchecked_count;
  logic          [            15:0] aborts;
  logic                             first_is_sign;
  logic          [             7:0] failing_signs;
  logic          [             7:0] void_count;

  // Signature and SIGN execution
  logic                             compact_q;
  logic          [             4:0] misr_chains_q;
  logic          [             4:0] misr_chains_d;
  logic                             misr_step;
  logic                             misr_void;
  logic                             sign_take;
  logic                             sign_busy;
  logic                             verdict_check;
  logic                             verdict_fail;
  logic                             verdict_void;
  logic          [            15:0] verdict_id;
  logic                             sign_rsp_valid;
  rsp_t                             sign_rsp;

  // Status answer
  logic                             status_active_q;
  logic          [             2:0] status_word_q;
  logic          [            15:0] status_stalls_q;
  word_t                            status_data;
  core_rsp_hdr_t                    status_header;
  sts_word0_t                       status_word0;
  sts_word1_t                       status_word1;
  sts_word2_t                       status_word2;
  sts_word3_t                       status_word3;
  rsp_t                             status_rsp;

  // Unload
  logic                             unload_active;
  logic                             unload_room;
  logic                             chunk_valid;
  rsp_t                             chunk_rsp;

  // Wrapper chunks
  logic                             wrap_rsp_valid;
  rsp_t                             wrap_rsp;

  logic                             unused_inputs;
  logic                             flush_soft;
  logic                             hard_clear_n;

  // Synchronize the flush
  ctm_sync #(
      .WIDTH(1)
  ) u_flush_sync (
      .clk_i (core_clk_i),
      .rst_ni(core_rst_ni),
      .d_i   (flush_i),
      .q_o   (flush_soft)
  );

  // Assert a lost domain's flush without a clock. A command already taken from the queue would
  // otherwise execute on the first edge after the clock restarts, before the flush is synchronized.
  ctm_reset_sync u_flush_hard_sync (
      .clk_i      (core_clk_i),
      .rst_ni     (core_rst_ni && !flush_hard_i),
      .test_mode_i(test_mode_i),
      .rst_no     (hard_clear_n)
  );

  // Take the queues' up flags through a flop of their own and flush from the next edge on. A
  // network reset changes the queue outputs at any time, so an entry or handshake taken at that
  // edge can be torn. The flush masks its scan and WRCK pulses and clears it, and the common
  // registers are written only while the flag is set.
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      queue_up_q <= 1'b0;
    end else begin
      queue_up_q <= queue_up_i;
    end
  end

  assign flush = flush_soft || !hard_clear_n || !queue_up_q;

  // Accept nothing until the first edge after reset
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  // Toggle the heartbeat every fourth cycle
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      heartbeat_count_q <= '0;
      heartbeat_q       <= 1'b0;
    end else begin
      heartbeat_count_q <= heartbeat_count_q + 2'd1;
      if (heartbeat_count_q == 2'd3) begin
        heartbeat_q <= !heartbeat_q;
      end
    end
  end

  assign heartbeat_o = heartbeat_q;

  // Buffer two commands so that shift data pops without a bubble
  assign cmd_ready_o = up_q && !flush && (buffer_count_q != 2'(BUFFER_DEPTH));
  assign push        = cmd_valid_i && cmd_ready_o;
  assign head        = buffer_q[0];
  assign head_valid  = buffer_count_q != '0;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      buffer_count_q <= '0;
    end else if (flush) begin
      buffer_count_q <= '0;
    end else begin
      buffer_count_q <= buffer_count_q + 2'(push) - 2'(consume) - 2'(consume_pair);
    end
  end

  // Flag an empty buffer from the same edge as the count, so that the network side never sees the
  // flag of an entry that has already been popped
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      idle_q <= 1'b1;
    end else if (flush) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= (buffer_count_q + 2'(push) - 2'(consume) - 2'(consume_pair)) == '0;
    end
  end

  assign idle_o = idle_q;

  // Register the queue level for the first-pulse hold. It lags new entries by a cycle, which only
  // delays the release, and leaves out the entry consumed in the same cycle.
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      queue_level_q <= '0;
    end else begin
      queue_level_q <= LEVEL_W'(cmd_fill_i) + LEVEL_W'(buffer_count_q) - LEVEL_W'(consume) -
                       LEVEL_W'(consume_pair);
    end
  end

  always_ff @(posedge core_clk_i) begin
    if (consume) begin
      buffer_q[0] <= buffer_q[1];
    end
    if (commit_take) begin
      buffer_q[0].commit <= 1'b0;
    end
    if (push) begin
      buffer_q[buffer_count_q-2'(consume)] <= cmd_i;
    end
  end

  // Dispatch in queue order
  assign pipe_busy = shift_pipe_busy || compare_busy;
  assign blocked   = flush || shift_busy || status_active_q || unload_active || cfg_write_q ||
                     wrap_busy || sign_busy;

  always_comb begin
    to_shift = 1'b0;
    case (head.cmd)
      CMD_SHIFT, CMD_PACK, CMD_START, CMD_END, CMD_ABORT, CMD_LAUNCH, CMD_UNLOAD: to_shift = 1'b1;
      CMD_CFG, CMD_STATUS, CMD_WRAP, CMD_WDATA, CMD_SIGN, CMD_SEXPECT: to_shift = 1'b0;
      default: to_shift = 1'b0;
    endcase
  end

  // Offer the good END that a command other than shift data carries to the shift control in its
  // place, and hold every other take until the END has gone. The entry stays at the head with its
  // flag cleared.
  assign commit_first = head_valid && head.commit && (head.cmd != CMD_SHIFT) &&
                        (head.cmd != CMD_PACK);

  always_comb begin
    commit_end     = '0;
    commit_end.cmd = CMD_END;
    commit_end.arg = CMD_ARG_W'(1);
  end

  assign shift_cmd = commit_first ? commit_end : head;
  assign other_head = head_valid && !commit_first;
  assign commit_take = commit_first && shift_valid && shift_ready;

  assign shift_valid = head_valid && !blocked && (to_shift || commit_first);
  assign cfg_take = other_head && !blocked && !pipe_busy && (head.cmd == CMD_CFG);
  assign status_begin = other_head && !blocked && !pipe_busy && (head.cmd == CMD_STATUS);
  assign drop         = other_head && !blocked && !to_shift &&
                        (head.cmd != CMD_CFG) && (head.cmd != CMD_STATUS) &&
                        (head.cmd != CMD_SIGN) && !wrap_head;
  assign unload_take = shift_valid && shift_ready && !commit_first && (head.cmd == CMD_UNLOAD);
  assign consume = (shift_valid && shift_ready && !commit_first) || cfg_take || drop ||
                   status_done || (wrap_valid && wrap_ready) || sign_take;

  // A SIGN takes its CMD_SEXPECT from the second buffer entry in the same cycle. The buffer is then
  // full, so no entry arrives while both leave.
  assign sign_take = other_head && !blocked && !pipe_busy &&
                     (head.cmd == CMD_SIGN) && (buffer_count_q == 2'(BUFFER_DEPTH)) &&
                     (buffer_q[1].cmd == CMD_SEXPECT);
  assign consume_pair = sign_take;

  // The wrapper controller takes its own data words while an operation runs. Like CFG and STATUS,
  // a WRAP waits for the shift pipeline to drain, so its first WRCK pulse follows the last scan
  // pulse of the commands ahead of it.
  assign wrap_head = (head.cmd == CMD_WRAP) || (head.cmd == CMD_WDATA);
  assign wrap_valid = other_head && wrap_head && !flush && !shift_busy &&
                      !pipe_busy && !status_active_q && !unload_active && !cfg_write_q && !sign_busy;
  assign cfg_arg = cmd_cfg_t'(head.arg);

  // Register the write one cycle ahead of the common registers
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      cfg_write_q <= 1'b0;
      cfg_addr_q  <= '0;
      cfg_value_q <= '0;
    end else begin
      cfg_write_q <= cfg_take;
      if (cfg_take) begin
        cfg_addr_q  <= cfg_arg.addr;
        cfg_value_q <= cfg_arg.value;
      end
    end
  end

  // Drop a registered write once the domain is lost. The clock can stop between the take and the
  // write, and the network side then reports the write missed, so it must not land at the restart.
  assign cfg_write = cfg_write_q && queue_up_q && hard_clear_n;

  ctm_ep_cfg u_cfg (
      .clk_i       (core_clk_i),
      .rst_ni      (core_rst_ni),
      .write_i     (cfg_write),
      .addr_i      (cfg_addr_q),
      .value_i     (cfg_value_q),
      .clear_o     (clear),
      .ack_toggle_o(ack_toggle_o),
      .common_o    (common_o)
  );

  ctm_ep_shift #(
      .CHANS      (CHANS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_shift (
      .clk_i          (core_clk_i),
      .rst_ni         (core_rst_ni),
      .test_mode_i    (test_mode_i),
      .flush_i        (flush),
      .cmd_valid_i    (shift_valid),
      .cmd_i          (shift_cmd),
      .cmd_ready_o    (shift_ready),
      .queue_level_i  (queue_level_q),
      .unload_room_i  (unload_room),
      .busy_o         (shift_busy),
      .pipe_busy_o    (shift_pipe_busy),
      .open_o         (open),
      .chain_valid_o  (chain_valid),
      .scan_en_o      (scan_en_o),
      .scan_clk_o     (scan_clk_o),
      .scan_in_o      (scan_in_o),
      .scan_out_i     (scan_out_i),
      .cc_req_o       (cc_req_o),
      .cc_pulses_o    (cc_pulses_o),
      .cc_ack_i       (cc_ack_i),
      .stall_o        (stall),
      .abort_o        (abort),
      .unchecked_o    (unchecked),
      .void_o         (void_set),
      .start_o        (start),
      .start_pattern_o(start_pattern),
      .start_check_o  (start_check),
      .start_compact_o(start_compact),
      .start_chains_o (start_chains),
      .commit_o       (commit),
      .discard_o      (discard),
      .sample_o       (sample),
      .sample_bits_o  (sample_bits),
      .expect_o       (expect_bits),
      .mask_o         (mask_bits),
      .unload_issue_o (unload_issue),
      .unload_sample_o(unload_sample),
      .unload_last_o  (unload_last)
  );

  ctm_ep_compare #(
      .CHANS(CHANS)
  ) u_compare (
      .clk_i          (core_clk_i),
      .rst_ni         (core_rst_ni),
      .flush_i        (flush),
      .clear_i        (clear),
      .stall_i        (stall),
      .abort_i        (abort),
      .unchecked_i    (unchecked),
      .start_i        (start),
      .start_pattern_i(start_pattern),
      .start_check_i  (start_check),
      .start_chains_i (start_chains),
      .commit_i       (commit),
      .discard_i      (discard),
      .sample_i       (sample),
      .sample_bits_i  (sample_bits),
      .expect_i       (expect_bits),
      .mask_i         (mask_bits),
      .busy_o         (compare_busy),
      .sign_check_i   (verdict_check),
      .sign_fail_i    (verdict_fail),
      .sign_void_i    (verdict_void),
      .sign_id_i      (verdict_id),
      .fail_o         (fail),
      .fail_count_o   (fail_count),
      .first_pattern_o(first_pattern),
      .first_cycle_o  (first_cycle),
      .first_chan_o   (first_chan),
      .stalls_o       (stalls),
      .unchecked_o    (unchecked_count),
      .aborts_o       (aborts),
      .first_is_sign_o(first_is_sign),
      .failing_signs_o(failing_signs),
      .void_count_o   (void_count)
  );

  // Follow the response mode of the load on the sample stream
  always_comb begin
    misr_chains_d = start_chains;
    if (start_chains == '0) begin
      misr_chains_d = 5'd1;
    end else if (start_chains > 5'(CHANS)) begin
      misr_chains_d = 5'(CHANS);
    end
  end

  // Stop compacting at an abort, in line with the samples ahead of it
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      compact_q     <= 1'b0;
      misr_chains_q <= 5'd1;
    end else if (flush || discard) begin
      compact_q <= 1'b0;
    end else if (start) begin
      compact_q     <= start_compact;
      misr_chains_q <= misr_chains_d;
    end
  end

  assign misr_step = sample && compact_q;

  ctm_ep_sign #(
      .CHANS(CHANS)
  ) u_sign (
      .clk_i          (core_clk_i),
      .rst_ni         (core_rst_ni),
      .flush_i        (flush),
      .take_i         (sign_take),
      .cmd_i          (head),
      .expected_i     (buffer_q[1]),
      .busy_o         (sign_busy),
      .step_i         (misr_step),
      .sample_bits_i  (sample_bits),
      .mask_i         (mask_bits),
      .chains_i       (misr_chains_q),
      .void_set_i     (void_set),
      .void_o         (misr_void),
      .verdict_check_o(verdict_check),
      .verdict_fail_o (verdict_fail),
      .verdict_void_o (verdict_void),
      .verdict_id_o   (verdict_id),
      .rsp_valid_o    (sign_rsp_valid),
      .rsp_o          (sign_rsp),
      .rsp_ready_i    (rsp_ready_i)
  );

  // Answer a status query from the committed results
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      status_active_q <= 1'b0;
      status_word_q   <= '0;
    end else if (flush) begin
      status_active_q <= 1'b0;
    end else if (status_begin) begin
      status_active_q <= 1'b1;
      status_word_q   <= '0;
    end else if (status_active_q && rsp_ready_i) begin
      status_word_q <= status_word_q + 3'd1;
      if (status_done) begin
        status_active_q <= 1'b0;
      end
    end
  end

  // Hold the stall count of an answer from the cycle that it begins. Stalls go on counting while
  // the answer waits for the response queue, and its words must not change while they wait.
  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      status_stalls_q <= '0;
    end else if (!status_active_q) begin
      status_stalls_q <= stalls;
    end
  end

  assign status_done = status_active_q && rsp_ready_i && !flush &&
                       (status_word_q == 3'(STATUS_WORDS));

  always_comb begin
    status_header              = '0;
    status_header.ptype        = PKT_STATUS_RSP;
    status_header.final_chunk  = 1'b1;
    status_header.tag          = head.arg[7:0];

    status_word0               = '0;
    status_word0.fail_count    = fail_count;
    status_word0.open          = open;
    status_word0.chain_valid   = chain_valid;
    status_word0.fail          = fail;
    status_word0.void_count    = void_count;
    status_word0.void_flag     = misr_void;
    status_word0.first_is_sign = first_is_sign;

    status_word1               = '0;
    status_word1.first_cycle   = first_cycle;
    status_word1.first_pattern = first_pattern;

    status_word2               = '0;
    status_word2.stalls        = status_stalls_q;
    status_word2.failing_signs = failing_signs;
    status_word2.first_chan    = first_chan;

    status_word3               = '0;
    status_word3.unchecked     = unchecked_count;
    status_word3.aborts        = aborts;

    case (status_word_q)
      3'd0: status_data = word_t'(status_header);
      3'd1: status_data = word_t'(status_word0);
      3'd2: status_data = word_t'(status_word1);
      3'd3: status_data = word_t'(status_word2);
      default: status_data = word_t'(status_word3);
    endcase
  end

  ctm_ep_unload #(
      .CHANS(CHANS)
  ) u_unload (
      .clk_i        (core_clk_i),
      .rst_ni       (core_rst_ni),
      .flush_i      (flush),
      .take_i       (unload_take),
      .cmd_i        (head),
      .active_o     (unload_active),
      .room_o       (unload_room),
      .issue_i      (unload_issue),
      .sample_i     (unload_sample),
      .last_i       (unload_last),
      .sample_bits_i(sample_bits),
      .rsp_valid_o  (chunk_valid),
      .rsp_o        (chunk_rsp),
      .rsp_ready_i  (rsp_ready_i)
  );

  // Run wrapper operations. A lost domain's clear resets the controller without a clock, so
  // wrstn_o and every control fall with the core clock stopped.
  ctm_ep_wrap u_wrap (
      .clk_i        (core_clk_i),
      .rst_ni       (hard_clear_n),
      .test_mode_i  (test_mode_i),
      .flush_i      (flush),
      .cmd_valid_i  (wrap_valid),
      .cmd_i        (head),
      .cmd_ready_o  (wrap_ready),
      .busy_o       (wrap_busy),
      .rsp_valid_o  (wrap_rsp_valid),
      .rsp_o        (wrap_rsp),
      .rsp_ready_i  (rsp_ready_i),
      .wrck_enable_o(wrck_enable),
      .wrck_o       (wrck_o),
      .wrstn_o      (wrstn_o),
      .select_wir_o (select_wir_o),
      .shift_wr_o   (shift_wr_o),
      .capture_wr_o (capture_wr_o),
      .update_wr_o  (update_wr_o),
      .transfer_dr_o(transfer_dr_o),
      .wsi_o        (wsi_o),
      .wso_i        (wso_i)
  );

  // Drive the response queue
  assign rsp_valid_o = status_active_q || chunk_valid || wrap_rsp_valid || sign_rsp_valid;
  assign status_rsp  = rsp_t'{last: status_word_q == 3'(STATUS_WORDS), data: status_data};

  always_comb begin
    if (status_active_q) begin
      rsp_o = status_rsp;
    end else if (chunk_valid) begin
      rsp_o = chunk_rsp;
    end else if (sign_rsp_valid) begin
      rsp_o = sign_rsp;
    end else begin
      rsp_o = wrap_rsp;
    end
  end

  assign unused_inputs = ^{cfg_arg.reserved, cfg_arg.tag};

`ifndef SYNTHESIS
  logic dispatch;

  // Note every command handed to a unit
  assign dispatch = shift_valid || cfg_take || status_begin || drop || wrap_valid || sign_take;
`endif

  // Checks
  `CTM_ASSERT_INIT(queue_depth_fits_fill, (QUEUE_DEPTH >= 2) && (QUEUE_DEPTH <= 64))
  `CTM_ASSERT(buffer_in_range, core_clk_i, core_rst_ni, buffer_count_q <= 2'(BUFFER_DEPTH))
  `CTM_ASSERT(consume_needs_head, core_clk_i, core_rst_ni, consume |-> head_valid)
  `CTM_ASSERT(one_response_source, core_clk_i, core_rst_ni,
              $onehot0({status_active_q, chunk_valid, wrap_rsp_valid, sign_rsp_valid}))
  `CTM_ASSERT(wrap_alone, core_clk_i, core_rst_ni,
              wrap_busy |-> !status_active_q && !unload_active && !cfg_write_q)
  `CTM_ASSERT(no_wrck_with_scan_pulse, core_clk_i, core_rst_ni, wrck_enable |-> !shift_pipe_busy)
  `CTM_ASSERT(wrap_after_shift_pipe, core_clk_i, core_rst_ni,
              wrap_valid && wrap_ready |-> !shift_pipe_busy && !shift_busy)
  `CTM_ASSERT(response_held, core_clk_i, core_rst_ni,
              rsp_valid_o && !rsp_ready_i && !flush |=> rsp_valid_o && $stable(rsp_o))
  `CTM_ASSERT(no_response_before_up, core_clk_i, core_rst_ni, !up_q |-> !rsp_valid_o)
  `CTM_ASSERT(no_pop_while_queue_down, core_clk_i, core_rst_ni, !queue_up_q |-> !cmd_ready_o)
  `CTM_ASSERT(no_write_while_queue_down, core_clk_i, core_rst_ni, !queue_up_q |-> !cfg_write)
  `CTM_ASSERT(common_still_after_domain_loss, core_clk_i, core_rst_ni, !hard_clear_n |=> $stable
                                                                       ({common_o, ack_toggle_o}))
  `CTM_ASSERT(buffer_clear_after_queue_down, core_clk_i, core_rst_ni,
              !queue_up_q |=> buffer_count_q == '0 && !cfg_write_q)
  `CTM_ASSERT(answers_clear_after_queue_down, core_clk_i, core_rst_ni,
              !queue_up_q |=> !status_active_q && !unload_active && !chunk_valid)
  `CTM_ASSERT(
      sign_takes_its_expected, core_clk_i, core_rst_ni,
      head_valid && (head.cmd == CMD_SIGN) && (buffer_count_q == 2'(BUFFER_DEPTH)) |-> buffer_q[1].cmd == CMD_SEXPECT)
  `CTM_ASSERT(expected_only_behind_sign, core_clk_i, core_rst_ni,
              head_valid |-> head.cmd != CMD_SEXPECT)
  `CTM_ASSERT(sign_after_drain, core_clk_i, core_rst_ni,
              sign_take |-> !pipe_busy && !shift_pipe_busy && !misr_step)
  `CTM_ASSERT(commit_before_other_takes, core_clk_i, core_rst_ni,
              commit_first |-> !consume && !cfg_take && !status_begin && !sign_take && !wrap_valid)
  `CTM_ASSERT(commit_taken_once, core_clk_i, core_rst_ni, commit_take |=> !head.commit)
  `CTM_ASSERT(no_compaction_after_abort, core_clk_i, core_rst_ni, discard |=> !compact_q)
  `CTM_ASSERT(no_dispatch_after_sign_take, core_clk_i, core_rst_ni,
              sign_take |=> !dispatch ##1 !dispatch)
  `CTM_ASSERT(no_dispatch_during_sign_answer, core_clk_i, core_rst_ni, sign_rsp_valid |-> !dispatch)
  `CTM_ASSERT(sign_answer_alone, core_clk_i, core_rst_ni,
              sign_rsp_valid |-> !status_active_q && !unload_active && !wrap_busy)
  `CTM_ASSERT(heartbeat_period, core_clk_i, core_rst_ni, heartbeat_q != $past(heartbeat_q)
                                                         |-> $past(heartbeat_count_q) == 2'd3)

endmodule
