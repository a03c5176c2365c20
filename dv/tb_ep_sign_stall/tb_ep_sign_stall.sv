// Stalls around a SIGN or STATUS in mid-pattern

module tb_ep_sign_stall;

  import ctm_pkg::*;

  localparam int PERIOD = 10;
  localparam int QUEUE_DEPTH = 32;
  localparam int LENGTH = 20;
  localparam int SPLIT = 10;
  localparam int DRAIN_LIMIT = 2000;
  localparam int NUM_DIVIDERS = 5;
  localparam int DIVIDERS[NUM_DIVIDERS] = '{1, 2, 4, 6, 8};

  typedef enum int {
    MIDDLE_NONE,
    MIDDLE_STATUS,
    MIDDLE_SIGN
  } middle_e;

  localparam string MIDDLE_NAMES[3] = '{"plain", "status_in_middle", "sign_in_middle"};

  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b1;
  logic                                       cmd_valid = 1'b0;
  cmd_t                                       cmd = '0;
  logic                                       cmd_ready;
  logic [$clog2(QUEUE_DEPTH):0]               cmd_fill = '0;
  logic                                       rsp_valid;
  rsp_t                                       rsp;
  logic                                       scan_en;
  logic                                       scan_clk;
  logic [            CHANS-1:0]               scan_in;
  logic                                       cc_req;
  logic [                  1:0]               cc_pulses;
  logic                                       cc_ack = 1'b0;
  logic [       NUM_COMMON-1:0][COMMON_W-1:0] common;
  logic                                       ack_toggle;
  logic                                       heartbeat;
  logic                                       core_idle;
  logic                                       wrck;
  logic                                       wrstn;
  logic                                       select_wir;
  logic                                       shift_wr;
  logic                                       capture_wr;
  logic                                       update_wr;
  logic                                       transfer_dr;
  logic                                       wsi;

  cmd_t                                       queue            [$];
  rsp_t                                       answers          [$];
  int                                         stall_events = 0;
  int                                         pulses = 0;
  int                                         pulse_edges      [$];
  int                                         tests_passed = 0;
  int                                         tests_failed = 0;
  int                                         pattern_id = 1;
  int                                         tag = 1;

  always #(PERIOD / 2) clk = ~clk;

  function automatic int now();
    return int'($time / PERIOD);
  endfunction

  ctm_ep_core #(
      .CHANS      (CHANS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) dut (
      .core_clk_i   (clk),
      .core_rst_ni  (rst_n),
      .test_mode_i  (1'b0),
      .flush_i      (1'b0),
      .flush_hard_i (1'b0),
      .queue_up_i   (1'b1),
      .cmd_valid_i  (cmd_valid),
      .cmd_i        (cmd),
      .cmd_ready_o  (cmd_ready),
      .cmd_fill_i   (cmd_fill),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .rsp_ready_i  (1'b1),
      .ack_toggle_o (ack_toggle),
      .heartbeat_o  (heartbeat),
      .idle_o       (core_idle),
      .scan_en_o    (scan_en),
      .scan_clk_o   (scan_clk),
      .scan_in_o    (scan_in),
      .scan_out_i   ('0),
      .cc_req_o     (cc_req),
      .cc_pulses_o  (cc_pulses),
      .cc_ack_i     (cc_ack),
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

  // Feed the command queue, one entry per cycle
  always @(posedge clk) begin
    if (cmd_valid && cmd_ready) void'(queue.pop_front());
    cmd_valid <= queue.size() != 0;
    cmd_fill  <= ($clog2(QUEUE_DEPTH) + 1)'(queue.size());
    if (queue.size() != 0) cmd <= queue[0];
  end

  // Answer every launch at once
  always @(posedge clk) cc_ack <= cc_req;

  // Collect responses and count stall events and pulses
  always @(posedge clk) begin
    if (rst_n && rsp_valid) answers.push_back(rsp);
    if (rst_n && dut.stall) stall_events++;
  end

  always @(posedge scan_clk) begin
    pulses++;
    pulse_edges.push_back(now());
  end

  // Build commands
  function automatic cmd_t make_cmd(cmd_e kind, logic [CMD_ARG_W-1:0] arg, bit commit = 0);
    cmd_t entry;
    entry.commit = commit;
    entry.cmd = kind;
    entry.arg = arg;
    return entry;
  endfunction

  function automatic void push_start(int divider);
    cmd_start_t start;
    start = '0;
    start.length = 16'(LENGTH);
    start.pattern_id = 16'(pattern_id++);
    start.divider = 8'(divider);
    start.mode = MODE_SIGN;
    start.chains = 5'd16;
    queue.push_back(make_cmd(CMD_START, CMD_ARG_W'(start)));
  endfunction

  function automatic void push_shift();
    cmd_shift_t shift;
    shift.stim = 16'($urandom);
    shift.expect_bits = '0;
    shift.mask = '1;
    queue.push_back(make_cmd(CMD_SHIFT, CMD_ARG_W'(shift)));
  endfunction

  function automatic void push_sign();
    cmd_sign_t sign;
    cmd_sexpect_t expected;
    sign = '0;
    sign.report = 1'b1;
    sign.sig_id = 16'(tag);
    expected = '0;
    queue.push_back(make_cmd(CMD_SIGN, CMD_ARG_W'(sign)));
    queue.push_back(make_cmd(CMD_SEXPECT, CMD_ARG_W'(expected)));
  endfunction

  function automatic void push_status();
    queue.push_back(make_cmd(CMD_STATUS, CMD_ARG_W'(tag)));
    tag = (tag + 1) % 256;
  endfunction

  // Read the stall count from the last status answer
  function automatic int last_status_stalls();
    int stalls;
    stalls = -1;
    for (int i = 0; i + 4 < answers.size(); i++) begin
      core_rsp_hdr_t header;
      header = core_rsp_hdr_t'(answers[i].data);
      if (header.ptype == PKT_STATUS_RSP) begin
        sts_word2_t word2;
        word2  = sts_word2_t'(answers[i+3].data);
        stalls = int'(word2.stalls);
      end
    end
    return stalls;
  endfunction

  // Count the empty slots between the pulses of the pattern on the pins, which must stay on the
  // divider grid
  function automatic int slots_between(int first, int divider, output bit off_grid);
    int empty;
    empty = 0;
    off_grid = 0;
    for (int i = first + 1; i < pulse_edges.size(); i++) begin
      int gap;
      gap = pulse_edges[i] - pulse_edges[i-1];
      if (gap % divider != 0) off_grid = 1;
      empty += gap / divider - 1;
    end
    return empty;
  endfunction

  // Queue a whole pattern with one command in its middle and check that every slot that the
  // command holds the data back counts a stall
  task automatic run_case(int divider, middle_e middle);
    int stalls_before;
    int stalls_after;
    int events_before;
    int pulses_before;
    int empty;
    bit off_grid;
    int waited;
    string name;
    name = $sformatf("div%0d_%s", divider, MIDDLE_NAMES[middle]);
    $display("[%0t] %s: start", now(), name);

    push_status();
    wait (queue.size() == 0);
    repeat (20) @(posedge clk);
    stalls_before = last_status_stalls();
    events_before = stall_events;
    pulses_before = pulses;

    // Every entry of the pattern is queued before its first pulse may fire
    push_start(divider);
    for (int i = 0; i < LENGTH; i++) begin
      if (i == SPLIT) begin
        if (middle == MIDDLE_SIGN) push_sign();
        if (middle == MIDDLE_STATUS) push_status();
      end
      push_shift();
    end
    // The good END of the packet rides on the LAUNCH
    queue.push_back(make_cmd(CMD_LAUNCH, CMD_ARG_W'(1), 1));
    push_status();

    waited = 0;
    while ((queue.size() != 0) || dut.open || cc_req || cc_ack) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_LIMIT) break;
    end
    repeat (20) @(posedge clk);
    stalls_after = last_status_stalls();
    empty = slots_between(pulses_before, divider, off_grid);

    $display({"[%0t] %s: %0d pulses, %0d empty slots, status stalls %0d before and %0d after, ",
              "%0d stall events"}, now(), name, pulses - pulses_before, empty, stalls_before,
             stalls_after, stall_events - events_before);
    if ((waited > DRAIN_LIMIT) || (pulses - pulses_before != LENGTH) || (stalls_before < 0) ||
        off_grid || (stalls_after - stalls_before != empty) ||
        ((middle == MIDDLE_NONE) != (empty == 0))) begin
      tests_failed++;
      $display("[%0t] %s: FAIL, the stall count must equal the empty slots between the pulses",
               now(), name);
    end else begin
      tests_passed++;
      $display("[%0t] %s: pass", now(), name);
    end
  endtask

  initial begin
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    foreach (DIVIDERS[d]) begin
      run_case(DIVIDERS[d], MIDDLE_NONE);
      run_case(DIVIDERS[d], MIDDLE_STATUS);
      run_case(DIVIDERS[d], MIDDLE_SIGN);
    end

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
