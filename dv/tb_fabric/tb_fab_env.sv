// Fabric test environment for one size

module tb_fab_env
  import ctm_pkg::fwd_t;
  import ctm_pkg::rsp_t;
  import ctm_pkg::ack_t;
  import tb_fab_pkg::*;
#(
    parameter int unsigned NB = 2,
    parameter int unsigned HOPS = 3,
    parameter string NAME = "2x3",
    parameter int unsigned MESSAGES = 300
) (
    input  logic clk_i,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  localparam int unsigned NUM_EP = NB * HOPS;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned DRAIN_LIMIT = 200000;

  typedef fab_message#(NB, HOPS) message_t;

  // Fabric ports
  logic                                                 rst_n;
  logic                                                 in_valid;
  fwd_t                                                 in_word;
  logic                                                 in_ready;
  logic                          [    NB-1:0][HOPS-1:0] in_masks;
  logic                          [NUM_EP-1:0]           ep_valid;
  fwd_t                          [NUM_EP-1:0]           ep_fwd;
  logic                          [NUM_EP-1:0]           ep_ready;
  logic                          [NUM_EP-1:0]           ep_rsp_valid;
  rsp_t                          [NUM_EP-1:0]           ep_rsp;
  logic                          [NUM_EP-1:0]           ep_rsp_ready;
  ack_t                          [NUM_EP-1:0]           ep_ack;
  logic                                                 out_valid;
  rsp_t                                                 out_rsp;
  logic                                                 out_ready;
  ack_t                          [    NB-1:0]           branch_ack;

  // Endpoint controls
  int                                                   ready_percent      [NUM_EP];
  logic                                                 hold               [NUM_EP];
  logic                                                 eager_eop          [NUM_EP];
  int                                                   rsp_percent        [NUM_EP];
  ack_t                                                 ack_drive          [NUM_EP];
  int                                                   bubble_percent;
  int                                                   out_ready_percent;
  int                                                   ack_agree_percent;

  // Testbench state
  mailbox #(message_t)                                  box;
  fab_generator #(NB, HOPS)                             generator;
  fab_fwd_scoreboard #(NB, HOPS)                        forward;
  fab_rsp_scoreboard #(NUM_EP)                          returned;
  fab_ack_model #(NB, HOPS)                             acks;
  longint unsigned                                      cycle;
  int unsigned                                          reset_errors;
  int unsigned                                          accepted_count;
  int unsigned                                          out_beats;
  longint unsigned                                      first_accept_cycle;
  longint unsigned                                      release_cycle;
  bit                                                   driver_busy;
  bit                                                   preload;
  int unsigned                                          tail_count         [    NB];
  longint unsigned                                      tail_first         [    NB];
  longint unsigned                                      tail_last          [    NB];
  longint unsigned                                      quiet_cycles;
  logic                                                 reset_held;

  ctm_fabric #(
      .NUM_BRANCHES(NB),
      .HOPS        (HOPS)
  ) u_fabric (
      .test_mode_i(1'b0),
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .in_valid_i      (in_valid),
      .in_i            (in_word),
      .in_ready_o      (in_ready),
      .in_branch_mask_i(in_masks),
      .ep_valid_o      (ep_valid),
      .ep_fwd_o        (ep_fwd),
      .ep_ready_i      (ep_ready),
      .ep_rsp_valid_i  (ep_rsp_valid),
      .ep_rsp_i        (ep_rsp),
      .ep_rsp_ready_o  (ep_rsp_ready),
      .ep_ack_i        (ep_ack),
      .out_valid_o     (out_valid),
      .out_o           (out_rsp),
      .out_ready_i     (out_ready),
      .branch_ack_o    (branch_ack)
  );

  // Endpoints, checked only through the fabric ports so that a real one can stand in
  for (genvar e = 0; e < NUM_EP; e++) begin : g_ep
    tb_fab_endpoint #(
        .EP_ID(e)
    ) u_endpoint (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .fwd_valid_i    (ep_valid[e]),
        .fwd_i          (ep_fwd[e]),
        .fwd_ready_o    (ep_ready[e]),
        .rsp_valid_o    (ep_rsp_valid[e]),
        .rsp_o          (ep_rsp[e]),
        .rsp_ready_i    (ep_rsp_ready[e]),
        .ack_o          (ep_ack[e]),
        .ready_percent_i(ready_percent[e]),
        .hold_i         (hold[e]),
        .eager_eop_i    (eager_eop[e]),
        .rsp_percent_i  (rsp_percent[e]),
        .ack_i          (ack_drive[e])
    );
  end

  // Check every handshake at the clock edge
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    reset_held <= !rst_n;
    if (!rst_n) begin
      if (reset_held && (in_ready || ep_rsp_ready != '0 || ep_valid != '0 || out_valid)) begin
        reset_errors++;
        if (reset_errors <= 10) $display("[%s] ERROR a port is open during reset", NAME);
      end
      forward.flush();
      returned.flush();
      acks.reset();
    end else begin
      if (in_valid && in_ready) begin
        forward.accepted(in_word, in_masks);
        accepted_count++;
        if (first_accept_cycle == 0) first_accept_cycle = cycle;
      end
      for (int e = 0; e < int'(NUM_EP); e++) begin
        if (ep_valid[e] && ep_ready[e]) begin
          forward.delivered(e, ep_fwd[e]);
          if (e >= int'((HOPS - 1) * NB)) begin
            int b;
            b = e - int'((HOPS - 1) * NB);
            if (tail_count[b] == 0) tail_first[b] = cycle;
            tail_last[b] = cycle;
            tail_count[b]++;
          end
        end
        if (ep_rsp_valid[e] && ep_rsp_ready[e]) returned.offered(e, ep_rsp[e]);
      end
      if (out_valid && out_ready) begin
        returned.emitted(out_rsp);
        out_beats++;
      end
      acks.step(ep_ack, branch_ack);
    end
    quiet_cycles <= (ep_rsp_valid != '0 || out_valid) ? 0 : quiet_cycles + 1;
  end

  // Drive random endpoint acknowledgments, mostly agreeing on one tag
  logic [7:0] common_tag;

  always @(posedge clk_i) begin
    if ($urandom_range(63) == 0) common_tag <= 8'($urandom());
    for (int e = 0; e < int'(NUM_EP); e++) begin
      ack_t value;
      bit   agree;
      agree              = $urandom_range(99) < ack_agree_percent;
      value.tag          = agree ? common_tag : 8'($urandom());
      value.done         = agree ? 1'b1 : 1'($urandom_range(1));
      value.missed       = agree ? 8'd0 : 8'($urandom_range(3));
      value.first_valid  = agree ? 1'b0 : 1'($urandom_range(1));
      value.first_missed = 8'(e);
      ack_drive[e] <= value;
    end
    out_ready <= ($urandom_range(99) < out_ready_percent);
  end

  // Feed messages in order, holding each word until it is taken
  task automatic drive();
    message_t message;
    int unsigned position = 0;
    bit have = 0;
    forever begin
      @(posedge clk_i);
      if (!rst_n && !preload) begin
        in_valid <= 1'b0;
        have = 0;
        driver_busy = (box.num() != 0);
        continue;
      end
      if (in_valid && in_ready && rst_n) begin
        position++;
        if (position == message.words.size()) have = 0;
      end
      if (!have && box.try_get(message)) begin
        have = 1;
        position = 0;
      end
      driver_busy = have || (box.num() != 0);
      if (in_valid && !in_ready && have) begin
        continue;
      end
      if (have && (preload || $urandom_range(99) >= bubble_percent)) begin
        in_valid <= 1'b1;
        in_word <= message.words[position];
        in_masks <= message.words[position].mask ? message.masks[position]
                                                 : generator.random_masks();
      end else begin
        in_valid <= 1'b0;
        in_masks <= generator.random_masks();
      end
    end
  endtask

  // Results
  function automatic void check(string what, bit ok);
    if (ok) begin
      passed_o++;
      $display("[%s] PASS %s", NAME, what);
    end else begin
      failed_o++;
      $display("[%s] FAIL %s", NAME, what);
    end
  endfunction

  // Change endpoint settings only with nonblocking assignments, because the endpoint's ready is combinational
  task automatic set_all(int ready, int rsp, bit eager);
    for (int e = 0; e < int'(NUM_EP); e++) begin
      ready_percent[e] <= ready;
      rsp_percent[e] <= rsp;
      eager_eop[e] <= eager;
      hold[e] <= 1'b0;
    end
  endtask

  task automatic set_random();
    for (int e = 0; e < int'(NUM_EP); e++) begin
      ready_percent[e] <= ($urandom_range(3) == 0) ? 100 : $urandom_range(100, 30);
      rsp_percent[e] <= $urandom_range(4);
      eager_eop[e] <= 1'($urandom_range(1));
      hold[e] <= 1'b0;
    end
  endtask

  task automatic pulse_reset(int unsigned length);
    @(posedge clk_i);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk_i);
    rst_n <= 1'b1;
  endtask

  // Wait until every word and packet has arrived and the ports are quiet
  task automatic drain(string what);
    longint unsigned start = cycle;
    while (driver_busy || in_valid) @(posedge clk_i);
    set_all(100, 0, 1'b0);
    out_ready_percent = 100;
    do begin
      @(posedge clk_i);
    end while ((driver_busy || in_valid || forward.outstanding() != 0 ||
                returned.outstanding() != 0 || quiet_cycles < 32) && cycle - start < DRAIN_LIMIT);
    check($sformatf("%s drains", what), cycle - start < DRAIN_LIMIT);
  endtask

  // Run one phase and check the three paths over it
  int unsigned forward_errors_before;
  int unsigned returned_errors_before;
  int unsigned ack_errors_before;
  int unsigned reset_errors_before;
  int unsigned packets_before;

  function automatic void begin_phase(string what);
    $display("[%s] phase %s at cycle %0d", NAME, what, cycle);
    forward_errors_before = forward.errors;
    returned_errors_before = returned.errors;
    ack_errors_before = acks.errors;
    reset_errors_before = reset_errors;
    packets_before = returned.packets_out;
  endfunction

  task automatic end_phase(string what);
    drain(what);
    check($sformatf("%s forward words in order", what), forward.errors == forward_errors_before);
    check(
        $sformatf(
        "%s response packets whole and in order (%0d)", what, returned.packets_out - packets_before
        ), returned.errors == returned_errors_before);
    check($sformatf("%s acknowledgment chain", what), acks.errors == ack_errors_before);
    check($sformatf("%s ports closed in reset", what), reset_errors == reset_errors_before);
  endtask

  // Stop a few endpoints for long stretches while traffic runs
  task automatic stop_some(int unsigned stops);
    for (int unsigned i = 0; i < stops; i++) begin
      int unsigned ep = $urandom_range(NUM_EP - 1);
      repeat ($urandom_range(400, 50)) @(posedge clk_i);
      hold[ep] <= 1'b1;
      repeat ($urandom_range(1500, 300)) @(posedge clk_i);
      hold[ep] <= 1'b0;
    end
  endtask

  task automatic phase_smoke();
    begin_phase("smoke");
    set_all(100, 5, 1'b0);
    bubble_percent = 0;
    out_ready_percent = 100;
    generator.make(20, 0);
    end_phase("smoke");
  endtask

  task automatic phase_random(string what, int bubbles);
    begin_phase(what);
    set_random();
    bubble_percent = bubbles;
    out_ready_percent = 70;
    generator.make(MESSAGES, 5);
    stop_some(3);
    end_phase(what);
  endtask

  // Stop one endpoint and check that the lane fills the hops up to it and then stalls
  task automatic phase_stall();
    int unsigned ep = $urandom_range(NUM_EP - 1);
    int unsigned hop = ep / NB;
    int unsigned room = DEPTH * (hop + 1);
    int unsigned start_count;
    begin_phase("stall");
    set_all(100, 2, 1'b0);
    bubble_percent = 0;
    out_ready_percent = 100;
    @(posedge clk_i);
    hold[ep] <= 1'b1;
    start_count = accepted_count;
    generator.make(room / 4 + 40, 0);
    repeat (4 * HOPS + 4 * room + 200) @(posedge clk_i);
    check($sformatf(
          "stall at endpoint %0d: %0d words taken, room %0d", ep, accepted_count - start_count, room
          ), accepted_count - start_count <= room && !in_ready);
    hold[ep] <= 1'b0;
    end_phase("stall");
  endtask

  // With no backpressure the last hop must take one word every cycle
  task automatic phase_throughput();
    int unsigned words;
    int unsigned start_count;
    longint unsigned start;
    bit ok = 1;
    begin_phase("forward throughput");
    set_all(100, 0, 1'b0);
    bubble_percent = 0;
    out_ready_percent = 100;
    repeat (4) @(posedge clk_i);
    foreach (tail_count[b]) tail_count[b] = 0;
    start_count = generator.words_made;
    generator.make(200, 10);
    words = generator.words_made - start_count;
    drain("forward throughput");
    foreach (tail_count[b]) begin
      if (tail_count[b] != words || tail_last[b] - tail_first[b] + 1 != words) begin
        $display("[%s] branch %0d last hop took %0d words in %0d cycles", NAME, b, tail_count[b],
                 tail_last[b] - tail_first[b] + 1);
        ok = 0;
      end
    end
    check($sformatf(
          "%0d words reach every last hop in %0d cycles", words, tail_last[0] - tail_first[0] + 1),
          ok);
    check("forward throughput words in order", forward.errors == forward_errors_before);

    // Keep every endpoint offering packets into a ready egress
    begin_phase("return throughput");
    set_all(100, 100, 1'b0);
    repeat (200) @(posedge clk_i);
    start_count = out_beats;
    start = cycle;
    returned.sources.delete();
    returned.recording = 1;
    repeat (1000) @(posedge clk_i);
    returned.recording = 0;
    check($sformatf(
          "return path moves %0d beats in %0d cycles", out_beats - start_count, cycle - start),
          out_beats - start_count == cycle - start);
    check_fairness();
    end_phase("return throughput");
  endtask

  // Under saturation each merge must alternate between its sources packet by packet
  function automatic void check_fairness();
    int unsigned per_branch[NB];
    int unsigned near[NB];
    int unsigned most = 0;
    int unsigned least = '1;
    bit balanced = 1;
    foreach (per_branch[b]) begin
      per_branch[b] = 0;
      near[b] = 0;
    end
    foreach (returned.sources[i]) begin
      int unsigned ep;
      ep = returned.sources[i];
      per_branch[ep%NB]++;
      if (ep < NB) near[ep]++;
    end
    foreach (per_branch[b]) begin
      if (per_branch[b] > most) most = per_branch[b];
      if (per_branch[b] < least) least = per_branch[b];
      if (HOPS > 1 && (2 * near[b] > per_branch[b] + 3 || 2 * near[b] + 3 < per_branch[b])) begin
        balanced = 0;
      end
    end
    check($sformatf(
          "root shares %0d packets over the branches (%0d to %0d each)",
          returned.sources.size(),
          least,
          most
          ), most - least <= 3);
    check($sformatf(
          "first hops share their branch with farther hops (%0d of %0d on branch 0)",
          near[0],
          per_branch[0]
          ), balanced);
  endfunction

  // Reset in mid-traffic, with a word waiting in the first cycle after release
  task automatic phase_reset();
    begin_phase("reset");
    set_random();
    bubble_percent = 20;
    out_ready_percent = 70;
    generator.make(MESSAGES / 2, 5);
    repeat ($urandom_range(600, 200)) @(posedge clk_i);
    preload = 1;
    pulse_reset($urandom_range(8, 2));
    release_cycle = cycle;
    first_accept_cycle = 0;
    @(posedge clk_i);
    preload = 0;
    check("word offered in the first cycle after reset", in_valid);
    repeat (4) @(posedge clk_i);
    check($sformatf(
          "that word is taken %0d cycles after release", first_accept_cycle - release_cycle),
          first_accept_cycle != 0 && first_accept_cycle - release_cycle <= 2);
    end_phase("reset");
  endtask

  initial begin
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    cycle = 0;
    reset_errors = 0;
    accepted_count = 0;
    out_beats = 0;
    first_accept_cycle = 0;
    preload = 0;
    driver_busy = 0;
    quiet_cycles = 0;
    reset_held = 1'b0;
    common_tag = '0;
    ack_agree_percent = 95;
    bubble_percent = 0;
    out_ready_percent = 100;
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    foreach (tail_count[b]) tail_count[b] = 0;
    set_all(100, 0, 1'b0);
    box = new();
    generator = new(box);
    forward = new(NAME);
    returned = new(NAME);
    acks = new(NAME);

    fork
      drive();
    join_none

    $display("[%s] %0d branches of %0d hops", NAME, NB, HOPS);
    pulse_reset(5);
    phase_smoke();
    phase_random("random traffic at full rate", 0);
    phase_random("random traffic with input bubbles", 40);
    phase_stall();
    phase_throughput();
    phase_reset();
    check("acknowledgment chain reported done", acks.done_seen != 0);
    done_o = 1'b1;
  end

endmodule
