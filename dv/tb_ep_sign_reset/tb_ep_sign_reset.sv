// Core reset swept over a SIGN's completion

`timescale 1ns / 1ps

module tb_ep_sign_reset;
  import ctm_pkg::*;

  localparam int unsigned EP_ID = 13;
  localparam int unsigned TB_CHANS = 16;
  localparam int unsigned HOP = EP_ID / NUM_BRANCHES;
  localparam logic [3:0] GROUP_ID = 4'd5;
  localparam logic [15:0] GROUP_MASK = 16'h0020;
  localparam real NET_PERIOD = 10.0;
  localparam real CORE_HALF = 6.85;
  // Keep the reset off the network edges, which lie on whole nanoseconds
  localparam real RESET_SKEW = 0.013;
  localparam int unsigned RESET_CORE_CYCLES = 6;
  localparam int unsigned SWEEP_MARGIN = 4;
  localparam int unsigned WAIT_CYCLES = 5_000;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam logic [15:0] OPEN_ID = 16'h0E00;
  localparam word_t WRONG_SIGNATURE = 32'hFFFF_FFFF;

  // Clocks and resets
  logic net_clk = 1'b0;
  logic core_clk = 1'b0;
  logic net_rst_n = 1'b1;
  logic core_rst_n = 1'b1;
  bit core_run = 1'b1;

  always #(NET_PERIOD / 2) net_clk = !net_clk;

  // The core clock stops only while low, and restarts with a whole high phase
  always begin
    wait (core_run);
    #(CORE_HALF) core_clk = 1'b1;
    #(CORE_HALF) core_clk = 1'b0;
  end

  // Give the asynchronous resets a falling edge, and switch assertions on once the queue resets,
  // which come from other flops, have seen a clock
  initial begin
    $assertoff;
    #1;
    net_rst_n  = 1'b0;
    core_rst_n = 1'b0;
    repeat (3) @(posedge net_clk);
    repeat (3) @(posedge core_clk);
    $asserton;
  end

  // Endpoint ports
  logic fwd_valid = 1'b0;
  fwd_t fwd = '0;
  logic fwd_ready;
  logic rsp_valid;
  rsp_t rsp;
  logic rsp_ready = 1'b0;
  ack_t ack;
  logic scan_en;
  logic scan_clk;
  logic [TB_CHANS-1:0] scan_in;
  logic cc_req;
  logic [1:0] cc_pulses;
  logic [NUM_COMMON-1:0][COMMON_W-1:0] common;
  logic wrck, wrstn, select_wir, shift_wr, capture_wr, update_wr, transfer_dr, wsi;

  ctm_endpoint #(
      .EP_ID(EP_ID),
      .CHANS(TB_CHANS)
  ) dut (
      .net_clk_i    (net_clk),
      .net_rst_ni   (net_rst_n),
      .test_mode_i  (1'b0),
      .fwd_valid_i  (fwd_valid),
      .fwd_i        (fwd),
      .fwd_ready_o  (fwd_ready),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .rsp_ready_i  (rsp_ready),
      .ack_o        (ack),
      .core_clk_i   (core_clk),
      .core_rst_ni  (core_rst_n),
      .scan_en_o    (scan_en),
      .scan_clk_o   (scan_clk),
      .scan_in_o    (scan_in),
      .scan_out_i   ('0),
      .cc_req_o     (cc_req),
      .cc_pulses_o  (cc_pulses),
      .cc_ack_i     (cc_req),
      .common_o     (common),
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

  // Scoreboard
  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;

  always @(posedge net_clk) cycle <= cycle + 1;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, what);
    end
  endfunction

  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $display("[%0d] FAIL watchdog expired", cycle);
    failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Forward lane, one word per cycle
  fwd_t lane[$];

  always @(posedge net_clk or negedge net_rst_n) begin
    if (!net_rst_n) begin
      fwd_valid <= 1'b0;
    end else if (!fwd_valid || fwd_ready) begin
      fwd_valid <= lane.size() != 0;
      if (lane.size() != 0) fwd <= lane.pop_front();
    end
  end

  // Collect whole responses, with the return path stalling now and then
  word_t rsp_words[$];
  word_t responses[$][$];

  always @(posedge net_clk) begin
    if (!net_rst_n) begin
      rsp_ready <= 1'b0;
      rsp_words.delete();
    end else begin
      if (rsp_valid && rsp_ready) begin
        rsp_words.push_back(rsp.data);
        if (rsp.last) begin
          responses.push_back(rsp_words);
          rsp_words.delete();
        end
      end
      rsp_ready <= $urandom_range(99) < 70;
    end
  end

  // Watch the core side write the words of the swept SIGN's completion and of the status query
  // behind it, in core cycles from the restart of the core clock
  int core_cycles = 0;
  int restart_cycle = 0;
  logic [15:0] swept_id = '0;
  logic [7:0] behind_tag = '0;
  int completion_written = -1;
  int behind_written = -1;

  always @(posedge core_clk) begin
    core_rsp_hdr_t header;
    core_cycles++;
    header = core_rsp_hdr_t'(dut.core_rsp.data);
    if (core_rst_n && dut.core_rsp_valid && dut.core_rsp_ready && !dut.core_rsp.last) begin
      if (header.ptype == PKT_SIGN_RSP && header.tag == swept_id[7:0]) begin
        completion_written = core_cycles - restart_cycle;
      end
      if (header.ptype == PKT_STATUS_RSP && header.tag == behind_tag) begin
        behind_written = core_cycles - restart_cycle;
      end
    end
  end

  // Watch the network side take the completion from the response queue. A word forced in by the
  // tear is marked, because it never counts as taken whole.
  bit tearing = 1'b0;
  bit completion_open = 1'b0;
  realtime header_taken = -1.0;
  realtime last_taken = -1.0;
  bit last_torn = 1'b0;
  bit torn_taken = 1'b0;
  logic [7:0] taken_code = '0;

  always @(posedge net_clk) begin
    core_rsp_hdr_t header;
    header = core_rsp_hdr_t'(dut.u_rsp.core_i.data);
    if (net_rst_n && dut.u_rsp.core_valid_i && dut.u_rsp.core_ready_o) begin
      if (tearing) torn_taken = 1'b1;
      if (!completion_open && header.ptype == PKT_SIGN_RSP && header.tag == swept_id[7:0] &&
          !dut.u_rsp.core_i.last) begin
        completion_open = 1'b1;
        header_taken = $realtime;
        taken_code = header.code;
      end else if (completion_open) begin
        completion_open = 1'b0;
        last_taken = $realtime;
        last_torn = tearing;
      end
    end
  end

  // Message builders
  function automatic fwd_t lane_word(word_t data, bit sop, bit eop, bit mask = 1'b0);
    fwd_t word;
    word.sop  = sop;
    word.eop  = eop;
    word.mask = mask;
    word.data = data;
    return word;
  endfunction

  function automatic word_t header_word(msg_type_e mtype, logic [7:0] tag, logic [15:0] arg);
    msg_hdr_t hdr;
    hdr = '0;
    hdr.mtype = mtype;
    hdr.tag = tag;
    hdr.arg = arg;
    return word_t'(hdr);
  endfunction

  function automatic word_t mask_word();
    word_t mask = '0;
    mask[HOP] = 1'b1;
    return mask;
  endfunction

  logic [7:0] next_cfg_tag = 8'd1;
  logic [7:0] next_status_tag = 8'd1;

  task automatic cfg(logic [7:0] addr, word_t value, string what);
    logic [7:0] tag = next_cfg_tag;
    int waited = 0;
    next_cfg_tag++;
    lane.push_back(lane_word(header_word(MSG_CFG, tag, 16'(addr)), 1, 0));
    lane.push_back(lane_word(mask_word(), 0, 0, 1));
    lane.push_back(lane_word(value, 0, 1));
    while (!(ack.tag == tag && ack.done) && waited < WAIT_CYCLES) begin
      @(posedge net_clk);
      waited++;
    end
    check(ack.tag == tag && ack.done && ack.missed == 0, {what, ": write acknowledged"});
  endtask

  task automatic send_status(output logic [7:0] tag);
    tag = next_status_tag;
    next_status_tag++;
    lane.push_back(lane_word(header_word(MSG_STATUS, tag, 16'd0), 1, 0));
    lane.push_back(lane_word(mask_word(), 0, 1, 1));
  endtask

  task automatic send_sign(bit check_flag, logic [15:0] sig_id, word_t expected);
    sign_id_t id_word;
    id_word = '0;
    id_word.sig_id = sig_id;
    lane.push_back(lane_word(header_word(MSG_SIGN, {check_flag, 1'b0, 6'd0}, GROUP_MASK), 1, 0));
    lane.push_back(lane_word(word_t'(id_word), 0, 0));
    lane.push_back(lane_word(expected, 0, 1));
  endtask

  // Wait for the status answer with this tag, and check its form
  task automatic take_status(logic [7:0] tag, string what, output word_t words[$]);
    int waited = 0;
    rsp_src_t source;
    while (responses.size() == 0 && waited < WAIT_CYCLES) begin
      @(posedge net_clk);
      waited++;
    end
    words.delete();
    if (responses.size() == 0) begin
      check(0, {what, ": status answer arrives"});
      return;
    end
    words = responses.pop_front();
    source = rsp_src_t'(words[1]);
    check(words.size() == 7 && words[0] == make_hdr(PKT_STATUS_RSP, 4'h0, 16'd6) &&
              source.seq == 16'(tag) && source.source == ep_id_t'(EP_ID) &&
              source.code inside {STS_OK, STS_DOMAIN_DOWN},
          $sformatf("%s: status answer with tag %0d (%0d words)", what, tag, words.size()));
    if (words.size() != 7) words.delete();
  endtask

  task automatic wait_up(string what);
    int waited = 0;
    while (!dut.ep_up && waited < WAIT_CYCLES) begin
      @(posedge net_clk);
      waited++;
    end
    check(dut.ep_up, {what, ": domain up"});
  endtask

  // Wait until every queued word has left the lane and the command queue has taken its entries
  int pushes = 0;

  always @(posedge net_clk) begin
    if (net_rst_n && dut.queue_valid && dut.queue_ready) pushes++;
  end

  task automatic wait_pushes(int count, string what);
    int waited = 0;
    while ((lane.size() != 0 || pushes < count) && waited < WAIT_CYCLES) begin
      @(posedge net_clk);
      waited++;
    end
    check(pushes >= count, $sformatf("%s: %0d of %0d commands queued", what, pushes, count));
  endtask

  // Tear the word that the network side takes at the first edge after the reset asserts: the
  // completion's header if it has not been taken, else its last word. This is what a reset
  // inside the setup window of that edge can leave on the queue's read side.
  task automatic tear_completion();
    rsp_t word;
    core_rsp_hdr_t header;
    if (completion_open) begin
      word.last = 1'b1;
      word.data = $urandom();
    end else if (header_taken < 0) begin
      header = '0;
      header.ptype = PKT_SIGN_RSP;
      header.code = SIGN_FAIL;
      header.tag = swept_id[7:0];
      word.last = 1'b0;
      word.data = word_t'(header);
    end else begin
      return;
    end
    tearing = 1'b1;
    force dut.u_rsp.core_valid_i = 1'b1;
    force dut.u_rsp.core_i = word;
    @(posedge net_clk);
    @(negedge net_clk);
    release dut.u_rsp.core_valid_i;
    release dut.u_rsp.core_i;
    tearing = 1'b0;
  endtask

  // One SIGN with CHECK and a wrong expected signature, its status query behind it, and a core
  // reset at core cycle reset_at after the clock restarts, or none when reset_at is negative
  task automatic run_point(int reset_at, bit tear, output int hdr_cycle, output int status_cycle);
    word_t words_before[$];
    word_t words_behind[$];
    word_t words_after[$];
    logic [7:0] before_tag;
    logic [7:0] after_tag;
    sts_word0_t word0;
    sts_word2_t word2;
    sts_word4_t word4;
    rsp_src_t source;
    int missed_before;
    int missed;
    int verdicts;
    bit delivered;
    realtime reset_time;
    string what;
    string taken_text;

    what = (reset_at < 0) ? "no reset" : $sformatf(
        "%s reset at core cycle %0d", tear ? "torn" : "plain", reset_at);
    swept_id = 16'h5100 + 16'(reset_at + (tear ? 16'h80 : 16'h0));
    completion_written = -1;
    behind_written = -1;
    completion_open = 1'b0;
    header_taken = -1.0;
    last_taken = -1.0;
    last_torn = 1'b0;
    torn_taken = 1'b0;
    reset_time = -1.0;

    // Read the missed checks before
    send_status(before_tag);
    take_status(before_tag, {what, " before"}, words_before);
    if (words_before.size() == 0) return;
    word4 = sts_word4_t'(words_before[6]);
    missed_before = int'(word4.missed_checks);
    source = rsp_src_t'(words_before[1]);
    check(source.code == STS_OK, {what, ": domain up before"});

    // Queue the SIGNs and the query behind a stopped core clock
    @(negedge core_clk);
    core_run = 1'b0;
    pushes = 0;
    send_sign(1'b0, OPEN_ID, $urandom());
    send_sign(1'b1, swept_id, WRONG_SIGNATURE);
    send_status(behind_tag);
    wait_pushes(5, what);
    repeat (4) @(posedge net_clk);

    // Restart the clock a fixed time after a network edge, so that every point has the same
    // core timing
    @(negedge net_clk);
    #0.3;
    restart_cycle = core_cycles;
    core_run = 1'b1;
    if (reset_at >= 0) begin
      repeat (reset_at + 1) @(posedge core_clk);
      @(negedge core_clk);
      #(RESET_SKEW);
      core_rst_n = 1'b0;
      reset_time = $realtime;
      if (tear) tear_completion();
      repeat (RESET_CORE_CYCLES) @(negedge core_clk);
      @(negedge net_clk);
      core_rst_n = 1'b1;
      wait_up(what);
    end

    // Read the query behind the SIGN, answered by the core or as domain down
    take_status(behind_tag, {what, " behind"}, words_behind);
    hdr_cycle = completion_written;
    status_cycle = behind_written;

    // Read the missed checks after, with the domain up again
    send_status(after_tag);
    take_status(after_tag, {what, " after"}, words_after);
    if (words_behind.size() == 0 || words_after.size() == 0) return;
    word4 = sts_word4_t'(words_after[6]);
    missed = int'(word4.missed_checks) - missed_before;

    // A completion counts only once its last word was taken whole, more than one network cycle
    // before the reset asserted
    delivered = last_taken >= 0 && !last_torn &&
        (reset_time < 0 || reset_time > last_taken + NET_PERIOD);
    verdicts = int'(delivered);

    taken_text = delivered ? "taken whole" : "not taken whole";
    if (torn_taken) taken_text = {taken_text, ", torn word taken"};
    $display("[%0d] %s: completion written at core cycle %0d, query behind at %0d, %s, %0d verdict, %0d missed",
             cycle, what, completion_written, behind_written, taken_text, verdicts, missed);
    check(verdicts + missed == 1, $sformatf(
          "%s: the outcomes of the SIGN add up to %0d", what, verdicts + missed));
    check(!delivered || taken_code == SIGN_FAIL, $sformatf(
          "%s: verdict code %0d, expected fail", what, taken_code));

    // The query behind confirms a verdict, or reports the missed check as domain down
    source = rsp_src_t'(words_behind[1]);
    word0  = sts_word0_t'(words_behind[2]);
    word2  = sts_word2_t'(words_behind[4]);
    word4  = sts_word4_t'(words_behind[6]);
    if (source.code == STS_OK) begin
      check(delivered && missed == 0 && word2.failing_signs == 8'd1 && word0.void_count == 8'd0,
            $sformatf(
            "%s: query behind reads %0d failing and %0d void signatures",
            what,
            word2.failing_signs,
            word0.void_count
            ));
    end else begin
      check(int'(word4.missed_checks) == missed_before + missed, $sformatf(
            "%s: domain-down answer behind reports %0d missed checks", what, word4.missed_checks));
    end
    check(responses.size() == 0, {what, ": no other response"});
  endtask

  initial begin
    int hdr_cycle;
    int status_cycle;
    int last_point;

    repeat (10) @(posedge net_clk);
    net_rst_n = 1'b1;
    repeat (5) @(posedge core_clk);
    core_rst_n = 1'b1;
    wait_up("after reset");

    $display("[%0d] group %0d in signature mode", cycle, GROUP_ID);
    begin
      ep_group_t group_value;
      ep_shape_t shape_value;
      group_value = '0;
      group_value.member = 1'b1;
      group_value.group_id = GROUP_ID;
      shape_value = '0;
      shape_value.chains = 5'(TB_CHANS);
      shape_value.mode = MODE_SIGN;
      shape_value.divider = 8'd1;
      cfg(REG_EP_GROUP, word_t'(group_value), "group");
      cfg(REG_EP_SHAPE, word_t'(shape_value), "shape");
      cfg(REG_EP_LENGTH, 32'd8, "length");
    end

    // Time the completion and the query behind it without a reset
    run_point(-1, 1'b0, hdr_cycle, status_cycle);
    check(hdr_cycle > 0 && status_cycle > hdr_cycle, $sformatf(
          "completion at core cycle %0d and query behind at %0d", hdr_cycle, status_cycle));
    last_point = status_cycle + int'(SWEEP_MARGIN) + 6;
    $display("[%0d] sweep from core cycle 0 to %0d, completion header at %0d", cycle, last_point,
             hdr_cycle);

    // Sweep the reset over every core cycle, then again with the word at its edge torn
    for (int tear = 0; tear < 2; tear++) begin
      for (int point = 0; point <= last_point; point++) begin
        run_point(point, 1'(tear), hdr_cycle, status_cycle);
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
