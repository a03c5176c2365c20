// Fabric with endpoints testbench

`timescale 1ps / 1ps

module tb_fabric_ep;
  import ctm_pkg::*;
  import ctm_random_pkg::*;
  import tb_fep_pkg::*;

  localparam int NET_HALF = 833;
  localparam longint WATCHDOG = 2_000_000;
  localparam int ACK_LIMIT = 20_000;
  localparam int STATUS_LIMIT = 40_000;
  localparam int SETTLE_CYCLES = 600;

  // Clocks and resets
  logic net_clk;
  logic net_rst_n;
  int period[NE];
  int phase[NE];
  logic run[NE];
  logic core_rst_n[NE];
  logic [NE-1:0] core_clk;

  // Fabric ports
  logic in_valid;
  fwd_t in_beat;
  logic in_ready;
  branch_mask_t in_masks;
  logic [NE-1:0] ep_valid;
  fwd_t [NE-1:0] ep_fwd;
  logic [NE-1:0] ep_ready;
  logic [NE-1:0] ep_rsp_valid;
  rsp_t [NE-1:0] ep_rsp;
  logic [NE-1:0] ep_rsp_ready;
  ack_t [NE-1:0] ep_ack;
  logic out_valid;
  rsp_t out_rsp;
  logic out_ready;
  ack_t [NB-1:0] branch_ack;
  logic [NE-1:0][NUM_COMMON-1:0][COMMON_W-1:0] common;

  // Testbench state
  ctm_random rng;
  ep_model_c model[NE];
  chain_c group_chain[NUM_GROUP_IDS];
  int group_length[NUM_GROUP_IDS];
  int group_chains[NUM_GROUP_IDS];
  bit group_compare[NUM_GROUP_IDS];
  int group_list[$];
  int ep_group[NE];
  bit dropped_seen[NE];
  int launch_expected[NE][$];
  word_t rsp_words[$];
  word_t responses[$][$];
  longint cycle;
  int passed;
  int failed;
  int next_pattern_id;
  int cfg_tag;
  int status_tag;
  int gap_percent;
  int ready_percent;
  int lane_stalls;
  int reset_leaks;
  bit cut_traffic;
  bit round_running;
  string scenario;
  int scenario_errors;

  ctm_fabric #(
      .NUM_BRANCHES(NB),
      .HOPS        (HOP_COUNT)
  ) u_fabric (
      .test_mode_i(1'b0),
      .clk_i           (net_clk),
      .rst_ni          (net_rst_n),
      .in_valid_i      (in_valid),
      .in_i            (in_beat),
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

  for (genvar e = 0; e < NE; e++) begin : gen_slot
    tb_fep_slot #(
        .EP_ID(e)
    ) u_slot (
        .net_clk_i  (net_clk),
        .net_rst_ni (net_rst_n),
        .fwd_valid_i(ep_valid[e]),
        .fwd_i      (ep_fwd[e]),
        .fwd_ready_o(ep_ready[e]),
        .rsp_valid_o(ep_rsp_valid[e]),
        .rsp_o      (ep_rsp[e]),
        .rsp_ready_i(ep_rsp_ready[e]),
        .ack_o      (ep_ack[e]),
        .period_i   (period[e]),
        .phase_i    (phase[e]),
        .run_i      (run[e]),
        .core_rst_ni(core_rst_n[e]),
        .core_clk_o (core_clk[e]),
        .common_o   (common[e])
    );
  end

  // Network clock and watchdog
  initial begin
    net_clk = 1'b0;
    forever #(NET_HALF) net_clk = !net_clk;
  end

  always @(posedge net_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("[tb_fabric_ep] FAIL watchdog after %0d network cycles in %s", cycle, scenario);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Take responses with random backpressure
  initial begin
    out_ready = 1'b0;
    forever begin
      @(negedge net_clk);
      out_ready = ($urandom_range(0, 99) < ready_percent);
      #1;
      if (net_rst_n && out_valid && out_ready) begin
        rsp_words.push_back(out_rsp.data);
        if (out_rsp.last) begin
          responses.push_back(rsp_words);
          rsp_words.delete();
        end
      end
    end
  end

  // Count lane stalls and check that nothing moves in reset
  always @(negedge net_clk) begin
    #1;
    if (net_rst_n && in_valid && !in_ready) lane_stalls++;
    if (!net_rst_n && (in_ready || out_valid)) reset_leaks++;
  end

  // Drive one message, holding each beat until it is taken
  task automatic send(message_c message, bit immediate = 1'b0);
    int index;
    bit holding;
    index   = 0;
    holding = 1'b0;
    while (index < message.beats.size()) begin
      if (!immediate || index > 0 || holding) @(negedge net_clk);
      immediate = 1'b0;
      if (cut_traffic) begin
        in_valid = 1'b0;
        return;
      end
      if (!holding) begin
        if (rng.chance(gap_percent)) begin
          in_valid = 1'b0;
          continue;
        end
        in_valid = 1'b1;
        in_beat  = message.beats[index];
        in_masks = message.beats[index].mask ? message.masks : branch_mask_t'(rng.next());
        holding  = 1'b1;
      end
      #1;
      if (in_ready) begin
        index++;
        holding = 1'b0;
      end
    end
    @(negedge net_clk);
    in_valid = 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge net_clk);
  endtask

  // Wait for every branch to acknowledge a write and check its misses
  task automatic wait_ack(int tag, int missed[NB], int first[NB]);
    int waited;
    bit all_done;
    waited = 0;
    forever begin
      @(negedge net_clk);
      all_done = 1'b1;
      for (int b = 0; b < NB; b++) begin
        if (branch_ack[b].tag != 8'(tag) || !branch_ack[b].done) all_done = 1'b0;
      end
      if (all_done) break;
      if (++waited > ACK_LIMIT) begin
        board.error($sformatf("write tag %0d not acknowledged, branch acks %p", tag, branch_ack));
        return;
      end
    end
    for (int b = 0; b < NB; b++) begin
      if (branch_ack[b].missed != 8'(missed[b])) begin
        board.error($sformatf(
                    "write tag %0d branch %0d missed %0d, expected %0d",
                    tag,
                    b,
                    branch_ack[b].missed,
                    missed[b]
                    ));
      end else if (missed[b] != 0 && (!branch_ack[b].first_valid ||
                                      branch_ack[b].first_missed != ep_id_t'(first[b]))) begin
        board.error($sformatf(
                    "write tag %0d branch %0d first missed %0d, expected %0d",
                    tag,
                    b,
                    branch_ack[b].first_missed,
                    first[b]
                    ));
      end
    end
  endtask

  // Write one register of the selected endpoints
  task automatic cfg(logic [7:0] address, logic [15:0] value, logic [NE-1:0] eps,
                     bit immediate = 1'b0);
    message_c message;
    int missed[NB];
    int first[NB];
    ep_shape_t shape;
    ep_group_t group;
    cfg_tag = (cfg_tag % 255) + 1;
    message = new();
    message.name = "CFG";
    message.add(msg_header(MSG_CFG, 8'(cfg_tag), {8'h00, address}));
    message.add(rng.next(), 1'b1);
    message.add({16'h0000, value});
    message.close();
    message.masks = mask_of(eps);

    // Update the model
    foreach (missed[b]) begin
      missed[b] = 0;
      first[b]  = 0;
    end
    shape = ep_shape_t'({16'h0000, value});
    group = ep_group_t'({16'h0000, value});
    for (int ep = 0; ep < NE; ep++) begin
      if (!eps[ep]) continue;
      if (reg_is_core(address)) begin
        if (model[ep].down) begin
          if (missed[ep%NB] == 0) first[ep%NB] = net_id(ep);
          missed[ep%NB]++;
          model[ep].missed = 1'b1;
        end else begin
          model[ep].missed = 1'b0;
          if (address < NUM_COMMON) model[ep].common[address] = value;
        end
        continue;
      end
      if (address inside {REG_EP_GROUP, REG_EP_SHAPE, REG_EP_LENGTH}) model[ep].abort();
      case (address)
        REG_EP_GROUP: begin
          model[ep].member   = group.member;
          model[ep].group_id = group.group_id;
        end
        REG_EP_SHAPE: begin
          model[ep].divider = (shape.divider == 0) ? 1 : shape.divider;
          model[ep].compare = shape.mode == MODE_COMPARE;
          model[ep].chains  = (shape.chains == 0) ? 1 : (shape.chains > 16) ? 16 : shape.chains;
        end
        REG_EP_LENGTH: model[ep].length = value;
        default: ;
      endcase
    end

    send(message, immediate);
    wait_ack(cfg_tag, missed, first);

    // Check the common registers
    if (reg_is_core(address) && address < NUM_COMMON) begin
      for (int ep = 0; ep < NE; ep++) begin
        if (common[ep][address] !== model[ep].common[address]) begin
          board.error($sformatf(
                      "ep %0d common register %0d is %h, expected %h",
                      ep,
                      address,
                      common[ep][address],
                      model[ep].common[address]
                      ));
        end
      end
    end
  endtask

  // Query the selected endpoints and check every answer
  task automatic status(logic [NE-1:0] eps);
    message_c message;
    status_exp_c expected[NE];
    word_t words[$];
    rsp_src_t source;
    pkt_hdr_t header;
    int count;
    int waited;
    int ep;
    status_tag = (status_tag + 1) % 256;
    message = new();
    message.name = "STATUS";
    message.add(msg_header(MSG_STATUS, 8'(status_tag), 16'h0000));
    message.add(rng.next(), 1'b1);
    message.close();
    message.masks = mask_of(eps);
    count = $countones(eps);
    for (int e = 0; e < NE; e++) begin
      expected[e] = eps[e] ? model[e].status(status_tag) : null;
      if (expected[e] != null && dropped_seen[e] && !model[e].down) expected[e].care[4] = '0;
    end
    send(message);

    // Wait for one answer per endpoint
    waited = 0;
    while (responses.size() < count && waited < STATUS_LIMIT) begin
      @(negedge net_clk);
      waited++;
    end
    if (responses.size() < count) begin
      board.error($sformatf(
                  "status tag %0d: %0d of %0d answers", status_tag, responses.size(), count));
    end
    idle(40);
    while (responses.size() > 0) begin
      words  = responses.pop_front();
      header = pkt_hdr_t'(words[0]);
      if (words.size() < 2) begin
        board.error($sformatf("response of %0d words", words.size()));
        continue;
      end
      source = rsp_src_t'(words[1]);
      ep = tb_index(int'(source.source));
      if (!hdr_ok(
              words[0]
          ) || header.ptype != PKT_STATUS_RSP || header.length != 16'd6 || words.size() != 7) begin
        board.error($sformatf("bad status response header %h with %0d words", words[0], words.size()
                    ));
        continue;
      end
      if (ep < 0 || expected[ep] == null) begin
        board.error($sformatf("status response from id %0d not queried", source.source));
        continue;
      end
      if (source.seq != 16'(status_tag) || source.code != 8'(expected[ep].code)) begin
        board.error($sformatf(
                    "ep %0d status tag %0d code %0d, expected tag %0d code %0d",
                    ep,
                    source.seq,
                    source.code,
                    status_tag,
                    expected[ep].code
                    ));
      end
      for (int w = 0; w < 5; w++) begin
        if (((words[2+w] ^ expected[ep].words[w]) & expected[ep].care[w]) != '0) begin
          board.error($sformatf(
                      "ep %0d status word %0d is %h, expected %h (care %h)",
                      ep,
                      w,
                      words[2+w],
                      expected[ep].words[w],
                      expected[ep].care[w]
                      ));
        end
      end
      if (expected[ep].dropped_nonzero && words[6][15:0] == 16'h0) begin
        board.error($sformatf("ep %0d is down but counts no dropped command", ep));
      end
      if (expected[ep].dropped_nonzero) dropped_seen[ep] = 1'b1;
      if (expect_no_stalls && words[4][31:16] != 16'h0) begin
        board.error($sformatf("ep %0d stalled %0d times", ep, words[4][31:16]));
      end
      $display(
          "[tb_fabric_ep] %0t ep %0d status code %0d fails %0d stalls %0d aborts %0d dropped %0d",
          $realtime, ep, source.code, words[2][31:16], words[4][31:16], words[5][15:0],
          words[6][15:0]);
      expected[ep] = null;
    end
    for (int e = 0; e < NE; e++) begin
      if (expected[e] != null) board.error($sformatf("ep %0d gave no status answer", e));
    end
  endtask

  // Broadcast a pattern series to tiles on clocks 0.5 % apart, with launches between patterns
  bit expect_no_stalls = 1'b0;

  task automatic scenario_drift(int patterns);
    begin_scenario("broadcast drift, 412 cycles at divider 1", 5000, 5);
    group_list = '{5};
    group_length[5] = 412;
    group_chains[5] = 16;
    group_compare[5] = 1'b1;
    foreach (ep_group[e]) ep_group[e] = 5;
    configure();
    cfg(REG_EP_SHAPE, {8'd1, 2'b00, 1'b1, 5'd16}, '1);
    for (int e = 0; e < NE; e++) model[e].divider = 1;
    gap_percent = 0;
    for (int r = 0; r < patterns; r++) begin
      round(group_list, 1'b0);
      launch(group_list, 1'b0);
    end
    expect_no_stalls = 1'b1;
    status('1);
    expect_no_stalls = 1'b0;
    gap_percent = 10;
    end_scenario();
  endtask

  // Build one pattern per group, shifted through a copy of the group's chains
  function automatic pattern_c make_pattern(int group, bit faults, bit quiet);
    pattern_c pattern;
    chan_bits_t used;
    int cycle_index;
    int chain_index;
    pattern = new();
    pattern.group_id = group;
    pattern.pattern_id = next_pattern_id;
    next_pattern_id = (next_pattern_id + 1) % 65536;
    pattern.length = group_length[group];
    pattern.chains = group_chains[group];
    pattern.compare = group_compare[group];
    pattern.stim = new[pattern.length];
    pattern.expect_bits = new[pattern.length];
    pattern.mask = new[pattern.length];
    used = chan_bits_t'((32'd1 << pattern.chains) - 1);
    for (int c = 0; c < pattern.length; c++) begin
      pattern.stim[c] = chan_bits_t'(rng.next()) & used;
      pattern.expect_bits[c] = group_chain[group].shift(pattern.stim[c]) & used;
      pattern.mask[c] = (!pattern.compare || quiet) ? '0 :
          rng.chance(80) ? used : chan_bits_t'(rng.next()) & used;
    end

    // Flip a few expected bits, compared and masked
    if (faults && pattern.compare && rng.chance(60)) begin
      repeat (rng.range(
          1, 3
      )) begin
        cycle_index = rng.range(0, pattern.length - 1);
        chain_index = rng.range(0, pattern.chains - 1);
        pattern.expect_bits[cycle_index][chain_index] ^= 1'b1;
        pattern.mask[cycle_index][chain_index] = rng.chance(75);
      end
    end
    pattern.pack();
    return pattern;
  endfunction

  // Split every pattern over the packets and send them. With even set, every pattern is spread
  // over all packets in equal shares with one frame width, so that the groups shift side by side.
  task automatic round(int groups[$], bit faults, bit quiet = 1'b0, logic [NE-1:0] optional = '0,
                       bit even = 1'b0);
    pattern_c patterns[$];
    shift_part_c plan[][$];
    shift_part_c part;
    int packets;
    int pieces;
    int order[$];
    int sizes[$];
    int taken;
    int swap;
    int other;
    int even_width;
    message_c message;
    packets = rng.range(1, 4);
    even_width = even ? rng.range(1, 8) : 0;
    plan = new[packets];
    foreach (groups[i]) begin
      patterns.push_back(make_pattern(groups[i], faults, quiet));
    end

    // Record what every endpoint must see
    foreach (patterns[i]) begin
      for (int ep = 0; ep < NE; ep++) begin
        if (!model[ep].takes(patterns[i].group_id)) continue;
        model[ep].load(patterns[i]);
        board.expect_pattern(ep, patterns[i], optional[ep]);
      end
    end

    // Cut each pattern into pieces over a subset of the packets
    foreach (patterns[i]) begin
      order.delete();
      sizes.delete();
      if (even) begin
        pieces = (packets < patterns[i].words.size()) ? packets : patterns[i].words.size();
        for (int p = 0; p < pieces; p++) begin
          order.push_back(p);
          sizes.push_back(
              patterns[i].words.size() / pieces + (p < patterns[i].words.size() % pieces));
        end
      end else begin
        pieces =
            rng.range(1, (packets < patterns[i].words.size()) ? packets : patterns[i].words.size());
        for (int p = 0; p < packets; p++) order.push_back(p);
        for (int p = packets - 1; p > 0; p--) begin
          other = rng.range(0, p);
          swap = order[p];
          order[p] = order[other];
          order[other] = swap;
        end
        order = order[0:pieces-1];
        order.sort();
        for (int p = 0; p < pieces; p++) sizes.push_back(1);
        repeat (patterns[i].words.size() - pieces) sizes[rng.range(0, pieces-1)]++;
      end
      taken = 0;
      for (int p = 0; p < pieces; p++) begin
        part = new();
        part.group_id = patterns[i].group_id;
        part.frame_words = even ? even_width : rng.range(1, 8);
        part.pattern_start = (p == 0);
        part.pattern_end = (p == pieces - 1);
        part.pattern_id = patterns[i].pattern_id;
        for (int w = 0; w < sizes[p]; w++) part.words.push_back(patterns[i].words[taken+w]);
        taken += sizes[p];
        plan[order[p]].push_back(part);
      end
    end

    // Shuffle the listing order and send
    for (int p = 0; p < packets; p++) begin
      if (plan[p].size() == 0) continue;
      for (int k = plan[p].size() - 1; k > 0; k--) begin
        other = rng.range(0, k);
        part = plan[p][k];
        plan[p][k] = plan[p][other];
        plan[p][other] = part;
      end
      message = shift_message(plan[p], rng);
      send(message);
      if (cut_traffic) return;
    end
  endtask

  // Launch groups, now and then corrupting one endpoint's capture
  task automatic launch(int groups[$], bit faults);
    message_c message;
    logic [15:0] group_mask;
    int pulses;
    int ep;
    int chain_index;
    int flop;
    group_mask = '0;
    foreach (groups[i]) group_mask[groups[i]] = 1'b1;
    pulses = rng.range(1, 3);
    if (faults && rng.chance(60)) begin
      ep = rng.range(0, NE - 1);
      if (model[ep].open && model[ep].complete && group_mask[model[ep].group_id]) begin
        chain_index = rng.range(0, model[ep].chains - 1);
        flop = rng.range(0, model[ep].length - 1);
        capture_flips[flip_key(ep, model[ep].launches)].push_back(chain_index * CHAIN_MAX + flop);
      end
    end
    for (int e = 0; e < NE; e++) begin
      if (model[e].member && !model[e].down && group_mask[model[e].group_id] &&
          model[e].open && model[e].complete) begin
        launch_expected[e].push_back(pulses);
      end
      if (model[e].member && group_mask[model[e].group_id]) model[e].launch();
    end
    foreach (groups[i]) group_chain[groups[i]].capture(-1, 0);
    message = new();
    message.name = "LAUNCH";
    message.add(msg_header(MSG_LAUNCH, 8'(pulses), group_mask));
    message.close();
    send(message);
  endtask

  // Reset everything and give each core its own clock
  task automatic begin_scenario(string name, int nominal, int spread_max);
    int spread;
    scenario = name;
    scenario_errors = board.errors;
    $display("[tb_fabric_ep] %0t scenario %s, core period about %0d ps", $realtime, name, nominal);
    net_rst_n = 1'b0;
    in_valid = 1'b0;
    cut_traffic = 1'b0;
    for (int e = 0; e < NE; e++) begin
      spread = rng.range(5, spread_max);
      period[e] = nominal * (1000 + (rng.chance(50) ? spread : -spread)) / 1000;
      run[e] = 1'b1;
      core_rst_n[e] = 1'b0;
      model[e] = new(e);
      device_chain[e] = new(1);
      device_launches[e] = 0;
      board.periods[e] = period[e];
      dropped_seen[e] = 1'b0;
      launch_expected[e].delete();
      board.launch_seen[e].delete();
    end
    capture_flips.delete();
    foreach (group_chain[g]) group_chain[g] = new(1);
    idle(40);
    for (int e = 0; e < NE; e++) core_rst_n[e] = 1'b1;
    net_rst_n = 1'b1;
    responses.delete();
    rsp_words.delete();
    lane_stalls = 0;
    reset_leaks = 0;
    idle(SETTLE_CYCLES);
  endtask

  function automatic bit same_list(int seen[$], int wanted[$]);
    if (seen.size() != wanted.size()) return 1'b0;
    foreach (seen[i]) if (seen[i] != wanted[i]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic end_scenario();
    int errors;
    idle(200);
    board.finish();
    for (int e = 0; e < NE; e++) begin
      if (!same_list(board.launch_seen[e], launch_expected[e])) begin
        board.error(
            $sformatf(
            "ep %0d capture requests %p, expected %p", e, board.launch_seen[e], launch_expected[e]
            ));
      end
    end
    if (responses.size() != 0) board.error($sformatf("%0d unexpected responses", responses.size()));
    if (reset_leaks != 0) board.error($sformatf("%0d transfers offered during reset", reset_leaks));
    errors = board.errors - scenario_errors;
    if (errors == 0) passed++;
    else failed++;
    $display("[tb_fabric_ep] %0t scenario %s %s (%0d errors, %0d lane stall cycles)", $realtime,
             scenario, (errors == 0) ? "passed" : "FAILED", errors, lane_stalls);
  endtask

  // Choose groups and assign the endpoints
  task automatic choose_groups(int count, int length_low, int length_high, bit adjacent,
                               int member_percent, int chains_low = 1);
    int id;
    int base;
    group_list.delete();
    while (group_list.size() < count) begin
      id = rng.range(0, NUM_GROUP_IDS - 1);
      if (!(id inside {group_list})) group_list.push_back(id);
    end
    base = rng.range(length_low, length_high);
    foreach (group_list[k]) begin
      id = group_list[k];
      group_chains[id] = rng.range(chains_low, 16);
      group_compare[id] = rng.chance(70);
      group_length[id] = adjacent ? base + (k % 2) : rng.range(length_low, length_high);
    end
    for (int e = 0; e < NE; e++) begin
      ep_group[e] = rng.chance(member_percent) ? group_list[rng.range(0, count-1)] : -1;
    end
  endtask

  // Program group, shape and length of every endpoint
  task automatic configure(int skip_group = -1);
    logic [NE-1:0] eps;
    int id;
    foreach (group_list[k]) begin
      id  = group_list[k];
      eps = '0;
      for (int e = 0; e < NE; e++) eps[e] = (ep_group[e] == id);
      if (eps == '0) continue;
      if (id != skip_group) cfg(REG_EP_GROUP, 16'(32'h10 | id), eps);
      cfg(REG_EP_LENGTH, 16'(group_length[id]), eps);
    end
    for (int e = 0; e < NE; e++) begin
      if (ep_group[e] < 0) begin
        cfg(REG_EP_GROUP, 16'(group_list[0]), NE'(1) << e);
        continue;
      end
      id = ep_group[e];
      cfg(REG_EP_SHAPE, {8'(rng.range(1, 4)), 2'b00, group_compare[id], 5'(group_chains[id])},
          NE'(1) << e);
    end

    // Size the chains to the pattern length
    foreach (group_list[k]) group_chain[group_list[k]] = new(group_length[group_list[k]]);
    for (int e = 0; e < NE; e++) begin
      device_chain[e] = new((ep_group[e] < 0) ? 1 : group_length[ep_group[e]]);
      model[e].chain  = new((ep_group[e] < 0) ? 1 : group_length[ep_group[e]]);
    end
  endtask

  task automatic full_rounds(int rounds);
    for (int r = 0; r < rounds; r++) begin
      round(group_list, r > 0);
      launch(group_list, r > 0);
      status('1);
    end
  endtask

  // Wait until the endpoints in eps have pulsed at least count times since start. With before_end
  // set, also fail when one of them comes within one pulse of its pattern's end first.
  task automatic wait_pulses(int start[NE], logic [NE-1:0] eps, int count, bit before_end = 1'b0);
    bit reached;
    bit finished;
    int done;
    int waited;
    waited = 0;
    do begin
      @(negedge net_clk);
      reached  = 1'b1;
      finished = 1'b0;
      for (int e = 0; e < NE; e++) begin
        if (!eps[e]) continue;
        done = board.pulses[e] - start[e];
        if (done < count) reached = 1'b0;
        if (before_end && done >= group_length[ep_group[e]] - 1) begin
          finished = 1'b1;
          board.error(
              $sformatf(
              "ep %0d finished its pattern before every endpoint was shifting (%0d pulses)", e, done
              ));
        end
      end
      waited++;
    end while (!reached && !finished && waited < 100_000);
    if (!reached && !finished) board.error("endpoints never started shifting the disturbed pattern");
    if (before_end) begin
      $display("[tb_fabric_ep] %0t every endpoint shifting after %0d network cycles", $realtime,
               waited);
    end
  endtask

  // Scenarios
  task automatic scenario_broadcast();
    begin_scenario("broadcast to every endpoint", 2500, 30);
    group_list = '{5};
    group_length[5] = 24;
    group_chains[5] = 16;
    group_compare[5] = 1'b1;
    foreach (ep_group[e]) ep_group[e] = 5;
    configure();
    cfg(REG_TILE_CTL, 16'h034D, '1);
    cfg(REG_COMMON2, 16'h026E, 6'b001010);
    for (int e = 0; e < NE; e++) cfg(REG_COMMON3, 16'(16'h0A00 + e), NE'(1) << e);
    full_rounds(3);
    end_scenario();
  endtask

  task automatic scenario_mixed(string name, int count);
    begin_scenario(name, rng.range(1700, 3500), 30);
    choose_groups(count, 4, 40, 1'b1, 85);
    configure();
    full_rounds(4);
    end_scenario();
  endtask

  task automatic scenario_short();
    begin_scenario("lengths 1, 2 and 3", 2000, 20);
    group_list = '{1, 2, 3};
    for (int k = 0; k < 3; k++) begin
      group_length[k+1]  = k + 1;
      group_chains[k+1]  = rng.range(1, 16);
      group_compare[k+1] = (k != 1);
    end
    foreach (ep_group[e]) ep_group[e] = 1 + (e % 3);
    configure();
    full_rounds(5);
    end_scenario();
  endtask

  task automatic scenario_slow();
    begin_scenario("slow cores, full queues", 9000, 30);
    choose_groups(3, 20, 60, 1'b0, 100, 8);
    configure();
    gap_percent = 0;
    full_rounds(3);
    if (lane_stalls == 0) board.error("the lane never stalled with slow cores");
    gap_percent = 10;
    end_scenario();
  endtask

  task automatic scenario_clock_stop();
    int victim;
    int start[NE];
    logic [NE-1:0] victim_mask;
    begin_scenario("core clock stop mid-pattern", 3000, 30);
    victim = rng.range(2, 3);
    victim_mask = NE'(1) << victim;
    group_list = '{4, 9};
    group_length[4] = 80;
    group_length[9] = 81;
    group_chains[4] = 12;
    group_chains[9] = 10;
    group_compare[4] = 1'b1;
    group_compare[9] = 1'b1;
    foreach (ep_group[e]) ep_group[e] = (e % 2 == 0) ? 4 : 9;
    configure();
    cfg(REG_TILE_CTL, 16'h0111, '1);
    full_rounds(2);

    // Stop the victim's clock after its first pulses
    foreach (start[e]) start[e] = board.pulses[e];
    round_running = 1'b1;
    fork
      begin
        round(group_list, 1'b0, 1'b1, victim_mask);
        round_running = 1'b0;
      end
    join_none
    wait_pulses(start, victim_mask, 8);
    run[victim] = 1'b0;
    $display("[tb_fabric_ep] %0t ep %0d core clock stopped", $realtime, victim);
    model[victim].abort();
    model[victim].down = 1'b1;
    while (round_running) idle(1);
    launch(group_list, 1'b0);
    idle(1000);
    status('1);
    cfg(REG_TILE_CTL, 16'h0222, '1);

    // Restart it and wait for the domain to come back
    run[victim] = 1'b1;
    $display("[tb_fabric_ep] %0t ep %0d core clock restarted", $realtime, victim);
    idle(2000);
    board.drop_optional(victim);
    model[victim].down = 1'b0;
    status('1);
    full_rounds(1);
    end_scenario();
  endtask

  task automatic scenario_net_reset();
    int start[NE];
    begin_scenario("network reset mid-traffic", 4000, 30);
    group_list = '{0, 7};
    group_length[0] = 120;
    group_length[7] = 121;
    group_chains[0] = 16;
    group_chains[7] = 15;
    group_compare[0] = 1'b1;
    group_compare[7] = 1'b1;
    foreach (ep_group[e]) ep_group[e] = (e < 3) ? 0 : 7;
    configure();
    cfg(REG_TILE_CTL, 16'h5A5A, '1);
    full_rounds(2);

    // Reset the network while every endpoint is shifting. Both groups share every packet, so
    // that neither finishes before the other has started.
    foreach (start[e]) start[e] = board.pulses[e];
    round_running = 1'b1;
    fork
      begin
        round(group_list, 1'b0, 1'b1, '1, 1'b1);
        round_running = 1'b0;
      end
    join_none
    wait_pulses(start, '1, 8, 1'b1);
    #(137);
    net_rst_n = 1'b0;
    board.reset_time = $realtime;
    board.reset_window = 1'b1;
    cut_traffic = 1'b1;
    $display("[tb_fabric_ep] %0t network reset", $realtime);
    for (int e = 0; e < NE; e++) begin
      if (board.pulses[e] - start[e] >= group_length[ep_group[e]]) begin
        board.error($sformatf("ep %0d finished its pattern before the reset", e));
      end
      model[e].abort();
      model[e].reset_net();
    end
    idle(6);
    while (round_running) idle(1);
    cut_traffic = 1'b0;

    // Release and write in the first cycle after reset
    @(negedge net_clk);
    net_rst_n = 1'b1;
    responses.delete();
    rsp_words.delete();
    configure_after_reset();
    idle(SETTLE_CYCLES);
    board.reset_window = 1'b0;
    for (int e = 0; e < NE; e++) board.drop_optional(e);
    status('1);
    for (int e = 0; e < NE; e++) begin
      if (common[e][0] !== 16'h5A5A) begin
        board.error($sformatf("ep %0d TILE_CTL %h after network reset", e, common[e][0]));
      end
    end
    full_rounds(2);
    end_scenario();
  endtask

  // Move group 0 to group 12 with a write in the first cycle after reset
  task automatic configure_after_reset();
    logic [NE-1:0] eps;
    group_list = '{12, 7};
    group_length[12] = group_length[0];
    group_chains[12] = group_chains[0];
    group_compare[12] = group_compare[0];
    foreach (ep_group[e]) begin
      if (ep_group[e] == 0) ep_group[e] = 12;
      eps[e] = (ep_group[e] == 12);
    end
    cfg(REG_EP_GROUP, 16'h001C, eps, 1'b1);
    configure(12);
  endtask

  initial begin
    int unsigned seed;
    seed  = $urandom();
    rng   = new(seed);
    board = new();
    init_capture_keys();
    cycle = 0;
    passed = 0;
    failed = 0;
    next_pattern_id = 16'h0100;
    cfg_tag = 0;
    status_tag = 0;
    gap_percent = 10;
    ready_percent = 60;
    in_valid = 1'b0;
    in_beat = '0;
    in_masks = '0;
    for (int e = 0; e < NE; e++) begin
      period[e] = 2000;
      phase[e] = rng.range(0, 1999);
      run[e] = 1'b1;
      core_rst_n[e] = 1'b1;
      model[e] = new(e);
    end
    net_rst_n = 1'b1;

    // Assert every reset with an edge, because the initial state is random. Queue resets that
    // come from other random flops only reset on their first clock edge, so assertions wait for
    // a few edges of every clock.
    $assertoff;
    #1;
    net_rst_n = 1'b0;
    for (int e = 0; e < NE; e++) core_rst_n[e] = 1'b0;
    #(20_000);
    $asserton;
    board.armed = 1'b1;
    $display("[tb_fabric_ep] seed %0d", seed);

    scenario_drift(8);
    scenario_broadcast();
    scenario_mixed("mixed groups", rng.range(3, 8));
    ready_percent = 25;
    scenario_mixed("mixed groups, slow return", rng.range(1, 8));
    ready_percent = 60;
    scenario_short();
    scenario_slow();
    scenario_clock_stop();
    scenario_net_reset();

    $display("[tb_fabric_ep] finished after %0d network cycles, %0d errors", cycle, board.errors);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
