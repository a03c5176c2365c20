// AXI reader and writer testbench

`timescale 1ns / 1ps

module tb_axi_host;

  import ctm_pkg::*;
  import tb_axi_host_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned READ_BASE = 32'h0010_0000;
  localparam int unsigned RING_BASE = 32'h0008_0F00;
  localparam int unsigned RATE_BYTES = 64 * 1024;
  localparam int unsigned REQUIRED_LATENCY = 500;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned RATE_RING_BASE = 32'h0040_0000;
  localparam int unsigned RATE_RING_BYTES = 64 * 1024;
  localparam int unsigned RATE_PACKETS = 4000;
  localparam int unsigned UNLOAD_LENGTH = RSP_MAX - 2;
  localparam int unsigned CLOSE_IDLE = 16;
  localparam int unsigned RESET_RING_SIZES[2] = '{64, 1024};

  typedef struct {
    longint unsigned offered;
    longint unsigned taken;
    int unsigned     addr;
    int unsigned     beats;
  } burst_record_t;

  logic clk;
  logic rst_n;
  logic axi_rst_n;

  // Reader
  logic desc_valid;
  host_desc_t desc;
  logic desc_ready;
  logic arvalid;
  logic arready;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [AXI_ID_W-1:0] arid;
  logic rvalid;
  logic rready;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic [AXI_ID_W-1:0] rid;
  logic out_valid;
  word_t out_data;
  logic out_ready;
  logic out_cut;
  logic read_done;
  logic read_error;
  logic read_busy;

  // Writer
  logic in_valid;
  word_t in_data;
  logic in_last;
  logic in_ready;
  logic [AXI_ADDR_W-1:0] ring_base;
  logic [AXI_ADDR_W-1:0] ring_size;
  logic [AXI_ADDR_W-1:0] ring_rptr;
  logic ring_init;
  logic [AXI_ADDR_W-1:0] ring_wptr;
  logic ring_full;
  logic awvalid;
  logic awready;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [AXI_ID_W-1:0] awid;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic [AXI_ID_W-1:0] bid;
  logic packet_done;
  logic write_error;

  ctm_axi_reader u_reader (
      .net_clk_i   (clk),
      .rst_ni      (rst_n),
      .axi_rst_ni  (axi_rst_n),
      .desc_valid_i(desc_valid),
      .desc_i      (desc),
      .desc_ready_o(desc_ready),
      .m_arvalid_o (arvalid),
      .m_arready_i (arready),
      .m_araddr_o  (araddr),
      .m_arlen_o   (arlen),
      .m_arsize_o  (arsize),
      .m_arburst_o (arburst),
      .m_arid_o    (arid),
      .m_rvalid_i  (rvalid),
      .m_rready_o  (rready),
      .m_rdata_i   (rdata),
      .m_rresp_i   (rresp),
      .m_rlast_i   (rlast),
      .m_rid_i     (rid),
      .out_valid_o (out_valid),
      .out_data_o  (out_data),
      .out_ready_i (out_ready),
      .out_cut_o   (out_cut),
      .done_o      (read_done),
      .error_o     (read_error),
      .busy_o      (read_busy)
  );

  ctm_axi_writer u_writer (
      .test_mode_i(1'b0),
      .net_clk_i  (clk),
      .rst_ni     (rst_n),
      .axi_rst_ni (axi_rst_n),
      .in_valid_i (in_valid),
      .in_data_i  (in_data),
      .in_last_i  (in_last),
      .in_ready_o (in_ready),
      .ring_base_i(ring_base),
      .ring_size_i(ring_size),
      .ring_rptr_i(ring_rptr),
      .ring_init_i(ring_init),
      .ring_wptr_o(ring_wptr),
      .full_o     (ring_full),
      .m_awvalid_o(awvalid),
      .m_awready_i(awready),
      .m_awaddr_o (awaddr),
      .m_awlen_o  (awlen),
      .m_awsize_o (awsize),
      .m_awburst_o(awburst),
      .m_awid_o   (awid),
      .m_wvalid_o (wvalid),
      .m_wready_i (wready),
      .m_wdata_o  (wdata),
      .m_wstrb_o  (wstrb),
      .m_wlast_o  (wlast),
      .m_bvalid_i (bvalid),
      .m_bready_o (bready),
      .m_bresp_i  (bresp),
      .m_bid_i    (bid),
      .packet_o   (packet_done),
      .error_o    (write_error)
  );

  tb_axi_memory u_memory (
      .clk_i    (clk),
      .rst_ni   (axi_rst_n),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arid_i   (arid),
      .rvalid_o (rvalid),
      .rready_i (rready),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rid_o    (rid),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awid_i   (awid),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .bresp_o  (bresp),
      .bid_o    (bid)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Scenario bookkeeping
  string           scenario;
  random_source    rng;
  int unsigned     errors;
  int unsigned     passed;
  int unsigned     failed;
  longint unsigned cycle;
  longint unsigned scenario_start;
  int unsigned     protocol_base;
  longint unsigned seed_offset;
  int unsigned     write_latency;

  // Reader side
  read_job_t       job;
  bit              job_active;
  bit              cut_allowed;
  int unsigned     out_stall;
  int unsigned     cuts;
  int unsigned     read_dones;
  int unsigned     read_errors;
  int unsigned     words_out;
  longint unsigned first_word_cycle;
  longint unsigned last_word_cycle;

  // Writer side
  packet           sent               [$];
  bit              software_on;
  bit              strobe_check;
  int unsigned     software_delay_min;
  int unsigned     software_delay_max;
  int unsigned     software_wait;
  int unsigned     packets_read;
  int unsigned     packets_dropped;
  int unsigned     packets_published;
  int unsigned     write_errors;
  int unsigned     full_cycles;
  int unsigned     egress_gap;
  int unsigned     packet_gap;
  bit              drop_next_push;
  int unsigned     old_ring_base;
  int unsigned     old_ring_size;
  int unsigned     words_in;
  int unsigned     held_cycles;
  longint unsigned first_in_cycle;
  longint unsigned last_in_cycle;
  longint unsigned last_word_taken;
  longint unsigned pause_word;
  int unsigned     ring_fill;
  int unsigned     response_ends      [$];
  burst_record_t   bursts             [$];
  longint unsigned aw_offered;
  bit              aw_seen;
  bit              egress_mid;
  int unsigned     axi_low_edges;
  int unsigned     axi_high_edges;
  bit              axi_window;
  longint unsigned axi_reset_time;
  int unsigned     axi_reset_wptr;
  int unsigned     wptr_seen;
  bit              landed_check;
  bit              empty_watch;
  int unsigned     empty_full_cycles;
  int unsigned     b_handshakes;
  longint unsigned b_time;

  function automatic void error(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("[%0d] %s: ERROR %s", cycle, scenario, message);
  endfunction

  // Count cycles and stop a hung scenario
  always @(posedge clk) begin
    cycle = cycle + 1;
    if ((cycle - scenario_start) > longint'(WATCHDOG_CYCLES)) begin
      $display("[%0d] %s: ERROR watchdog expired", cycle, scenario);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Take words from the reader and check them against memory
  always begin
    @(negedge clk);
    out_ready = !rng.chance(out_stall);
    #1;
    if (!rst_n) begin
      if (out_valid || desc_ready || out_cut) error("reader port active in network reset");
      job_active = 1'b0;
    end else begin
      if (desc_ready && ((u_memory.reads_outstanding != 0) || arvalid)) begin
        error("descriptor port open while reads are outstanding");
      end

      if (out_cut) begin
        cuts++;
        if (!job_active) error("cut with no descriptor");
        else if ((job.error_beat < 0) && !cut_allowed) error("cut without a read error");
        else job.cut_seen = 1'b1;
        if (out_valid) error("word offered with a cut");
      end

      if (out_valid && out_ready) begin
        if (!job_active) begin
          error($sformatf("word %08h with no descriptor", out_data));
        end else begin
          word_t want;
          want = background_word(job.addr / 4 + job.words_taken);
          if ((job.error_beat >= 0) && (job.words_taken >= 4 * job.error_beat)) begin
            error("word of a failed beat delivered");
          end else if (out_data != want) begin
            error($sformatf("word %0d is %08h, expected %08h", job.words_taken, out_data, want));
          end
          job.words_taken++;
        end
        if (words_out == 0) first_word_cycle = cycle;
        last_word_cycle = cycle;
        words_out++;
      end

      if (read_done) begin
        read_dones++;
        if (!job_active) error("done with no descriptor");
        else if (job.words_taken != job.length / 4) begin
          error($sformatf("done after %0d of %0d words", job.words_taken, job.length / 4));
        end else if (job.error_beat >= 0) error("done despite a read error");
        job_active = 1'b0;
      end

      if (read_error) begin
        read_errors++;
        if (!job_active || !job.cut_seen) error("error pulse without a cut");
        if (read_done) error("done and error together");
        job_active = 1'b0;
      end
    end
  end

  // Check every ring write against the unread part of the ring, and count writer events
  function automatic int unsigned ring_distance(int unsigned from, int unsigned to);
    return (to >= from) ? to - from : to + ring_size - from;
  endfunction

  always begin
    @(negedge clk);
    #1;
    while (u_memory.write_log.size() != 0) begin
      int unsigned offset;
      offset = u_memory.write_log.pop_front() * BEAT_BYTES - ring_base;
      if ((offset >= ring_size) && (offset + ring_base - old_ring_base < old_ring_size)) begin
        continue;
      end else if (offset >= ring_size) begin
        error($sformatf("write outside the ring at offset %0h", offset));
      end else if (ring_distance(ring_rptr, offset) < ring_distance(ring_rptr, ring_wptr)) begin
        error($sformatf(
              "write at %0h overwrites unread data (read %0h, write %0h)",
              offset,
              ring_rptr,
              ring_wptr
              ));
      end
    end
    if (rst_n && axi_rst_n) begin
      if (packet_done) packets_published++;
      if (write_error) write_errors++;
      if (ring_full) full_cycles++;
      if (ring_full && in_ready && !axi_window && !ring_init) begin
        error("words taken while the ring is full");
      end
    end
    if (!rst_n && in_ready) error("writer takes words in network reset");

    // RING_WPTR may still move at the first two edges of an interconnect reset, and not later
    if (rst_n && !ring_init && (axi_low_edges >= 3) && (ring_wptr != wptr_seen)) begin
      error($sformatf("write pointer moved at edge %0d of the interconnect reset", axi_low_edges));
    end

    // Check that every beat newly covered by RING_WPTR has landed, before software frees it
    if (landed_check && rst_n && (ring_wptr != wptr_seen)) begin
      for (int unsigned b = wptr_seen; b != ring_wptr; b = (b + BEAT_BYTES) % ring_size) begin
        if (u_memory.peek((ring_base + b) / BEAT_BYTES) [31:0] == POISON) begin
          error($sformatf("write pointer %0h covers beat %0h, which never landed", ring_wptr, b));
        end
      end
    end
    wptr_seen = ring_wptr;
    if (!axi_rst_n && desc_ready) error("reader takes a descriptor in interconnect reset");
  end

  // An empty ring, the state that a network reset leaves, never reads as full
  always begin
    @(negedge clk);
    #1;
    if (empty_watch && ring_full) begin
      empty_full_cycles++;
      error($sformatf("empty ring reads as full (reset %0d)", !rst_n));
    end
  end

  // Count the words that the writer takes, and log and place every burst that it offers
  function automatic longint unsigned now();
    return longint'($time / 10);
  endfunction

  function automatic bit inside_ring(int unsigned addr, int unsigned bytes, int unsigned base,
                                     int unsigned size);
    return (addr >= base) && (longint'(addr) + bytes <= longint'(base) + size);
  endfunction

  always @(posedge clk) begin
    if (rst_n && axi_rst_n && in_valid && in_ready) begin
      if (words_in == 0) first_in_cycle = now();
      last_in_cycle = now();
      words_in++;
      if (in_last) last_word_taken = now();
    end
    if (rst_n && axi_rst_n && in_valid && !in_ready) held_cycles++;

    // Count the edges since the interconnect reset asserted or was released
    if (!axi_rst_n) begin
      axi_low_edges++;
      axi_high_edges = 0;
    end else begin
      axi_low_edges = 0;
      if (axi_high_edges < 1000) axi_high_edges++;
    end

    // From the third edge of the reset to the sixth after its release, only the rest of the
    // response in progress is taken, and it is taken at once
    axi_window = (axi_low_edges != 0) || (axi_high_edges <= 6);
    if (rst_n && ((axi_low_edges >= 3) || (axi_rst_n && (axi_high_edges <= 6)))) begin
      if (in_valid && in_ready && !egress_mid) begin
        error("first word of a response taken while the AXI side is down");
      end
      if (in_valid && !in_ready && egress_mid) begin
        error("rest of the dropped response held while the AXI side is down");
      end
    end
    if (!rst_n) egress_mid = 1'b0;
    else if (in_valid && in_ready) egress_mid = !in_last;
    if (axi_rst_n && bvalid && bready) begin
      b_handshakes++;
      b_time = $time;
    end
    if (!axi_rst_n) begin
      aw_seen = 1'b0;
    end else begin
      if (awvalid && !aw_seen) aw_offered = now();
      aw_seen = awvalid && !awready;
      if (awvalid && awready) begin
        burst_record_t record;
        record.offered = aw_offered;
        record.taken = now();
        record.addr = awaddr;
        record.beats = int'(awlen) + 1;
        bursts.push_back(record);
        if (!inside_ring(
                awaddr, record.beats * BEAT_BYTES, ring_base, ring_size
            ) && !inside_ring(
                awaddr, record.beats * BEAT_BYTES, old_ring_base, old_ring_size
            )) begin
          error($sformatf("burst of %0d beats at %08h leaves the ring", record.beats, awaddr));
        end
      end
    end
  end

  // Read packets from the ring as software would
  function automatic word_t ring_word(int unsigned offset, int unsigned index);
    int unsigned byte_offset;
    byte_offset = (offset + (index / 4) * BEAT_BYTES) % ring_size;
    return u_memory.peek((ring_base + byte_offset) / BEAT_BYTES) [(index%4)*32+:32];
  endfunction

  task automatic read_one_packet();
    word_t       header;
    int unsigned total;
    int unsigned beats;
    packet       want;
    bit          match;
    header = ring_word(ring_rptr, 0);
    total  = int'(header[15:0]) + 2;
    if (!hdr_ok(header) || (total > RSP_MAX + 1)) begin
      error($sformatf("bad header %08h at ring offset %0h", header, ring_rptr));
      software_on = 1'b0;
      return;
    end
    beats = (total + 3) / 4;
    if (ring_distance(ring_rptr, ring_wptr) < beats * BEAT_BYTES) begin
      error("packet published in part");
      software_on = 1'b0;
      return;
    end

    // Match against the packets sent, skipping those a network reset may have lost
    match = 1'b0;
    while (!match && (sent.size() != 0)) begin
      want  = sent[0];
      match = want.words.size() == total;
      for (int i = 0; match && (i < total); i++) match = ring_word(ring_rptr, i) == want.words[i];
      if (!match) begin
        if (!want.may_drop) break;
        void'(sent.pop_front());
        packets_dropped++;
      end
    end
    if (!match) begin
      error($sformatf(
            "packet at ring offset %0h (header %08h) was not expected next", ring_rptr, header));
      software_on = 1'b0;
      return;
    end
    void'(sent.pop_front());

    // Check that the strobes left the rest of the last beat alone
    if (strobe_check) begin
      for (int i = total; i < beats * 4; i++) begin
        if (ring_word(ring_rptr, i) != POISON) error("word beyond the packet was written");
      end
    end

    // Mark the beats read, then free them
    for (int b = 0; b < beats; b++) begin
      u_memory.poke((ring_base + (ring_rptr + b * BEAT_BYTES) % ring_size) / BEAT_BYTES,
                    {WORDS_PER_BEAT{POISON}});
    end
    ring_rptr = (ring_rptr + beats * BEAT_BYTES) % ring_size;
    packets_read++;
  endtask

  // Poll after the resets of the scenario tasks have taken effect
  always begin
    @(negedge clk);
    #3;
    if (software_on && rst_n && (ring_wptr != ring_rptr)) begin
      if (software_wait != 0) begin
        software_wait--;
      end else begin
        read_one_packet();
        software_wait = rng.range(software_delay_min, software_delay_max);
      end
    end
  end

  // Present one descriptor and hold it until taken
  task automatic send_descriptor(int unsigned addr, int unsigned length, int error_beat = -1);
    bit taken;
    while (job_active) @(negedge clk);
    desc_valid  = 1'b1;
    desc.addr   = addr;
    desc.length = DESC_LEN_W'(length);
    desc.irq    = 1'b0;
    taken = 1'b0;
    while (!taken) begin
      #1;
      if (desc_ready) begin
        @(posedge clk);
        taken = rst_n && axi_rst_n;
      end
      if (!taken) @(negedge clk);
    end
    job.addr = addr;
    job.length = length;
    job.error_beat = error_beat;
    job.words_taken = 0;
    job.cut_seen = 1'b0;
    job_active = 1'b1;
    @(negedge clk);
    desc_valid = 1'b0;
  endtask

  task automatic wait_job();
    while (job_active) @(negedge clk);
  endtask

  // Send packets to the writer, each recorded once its last word is taken
  task automatic drive_egress(int unsigned count, int unsigned length = 0,
                              pkt_type_e kind = PKT_STATUS_RSP, int pause_after = -1,
                              int unsigned pause = 0);
    for (int unsigned p = 0; p < count; p++) begin
      packet item;
      longint unsigned first_taken;
      item = new(rng, length, kind);
      for (int w = 0; w < item.words.size(); w++) begin
        bit taken;
        if ((egress_gap != 0) && rng.chance(egress_gap)) repeat (rng.range(1, 6)) @(negedge clk);
        taken = 1'b0;
        in_valid = 1'b1;
        in_data = item.words[w];
        in_last = w == item.words.size() - 1;
        while (!taken) begin
          #1;
          if (in_ready) begin
            @(posedge clk);
            taken = rst_n;
            if (w == 0) first_taken = $time;
          end
          @(negedge clk);
        end
        in_valid = 1'b0;
        if (w == pause_after) begin
          pause_word = last_in_cycle;
          repeat (pause) @(negedge clk);
        end
      end
      // A response with a word taken in the first two edges of an interconnect reset is lost
      item.may_drop  = drop_next_push || (first_taken < axi_reset_time + 20);
      drop_next_push = 1'b0;
      sent.push_back(item);
      ring_fill += (item.words.size() + WORDS_PER_BEAT - 1) / WORDS_PER_BEAT;
      response_ends.push_back(ring_fill);
      repeat (packet_gap) @(negedge clk);
    end
  endtask

  task automatic wait_ring_drained();
    while ((sent.size() != 0) && software_on) @(negedge clk);
    repeat (20) @(negedge clk);
  endtask

  // Reset both sides asynchronously and release them at a falling edge
  task automatic reset_all();
    desc_valid = 1'b0;
    in_valid   = 1'b0;
    ring_init  = 1'b0;
    #2;
    rst_n     = 1'b0;
    axi_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n      = 1'b1;
    axi_rst_n  = 1'b1;
    job_active = 1'b0;
  endtask

  // The register block returns the read pointer to 0 with the network
  task automatic network_reset();
    #2;
    rst_n = 1'b0;
    ring_rptr = 0;
    foreach (sent[i]) sent[i].may_drop = 1'b1;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Note the write pointer after the second edge of the reset, from which it must hold
  task automatic axi_reset();
    #2;
    axi_rst_n = 1'b0;
    axi_reset_time = $time;
    repeat (2) @(negedge clk);
    axi_reset_wptr = ring_wptr;
    repeat (RESET_CYCLES - 2) @(negedge clk);
    axi_rst_n = 1'b1;
  endtask

  task automatic configure_ring(int unsigned base, int unsigned size);
    old_ring_base = ring_base;
    old_ring_size = ring_size;
    ring_base = base;
    ring_size = size;
    ring_rptr = 0;
    for (int unsigned b = 0; b < size / BEAT_BYTES; b++) begin
      u_memory.poke(base / BEAT_BYTES + b, {WORDS_PER_BEAT{POISON}});
    end
    ring_fill = 0;
    response_ends.delete();
    ring_init = 1'b1;
    @(negedge clk);
    ring_init = 1'b0;
  endtask

  task automatic set_memory(int unsigned read_min, int unsigned read_max, int unsigned write_min,
                            int unsigned write_max, int unsigned stall);
    u_memory.read_latency_min = read_min;
    u_memory.read_latency_max = read_max;
    u_memory.write_latency_min = write_min;
    u_memory.write_latency_max = write_max;
    u_memory.ar_stall = stall;
    u_memory.r_stall = stall;
    u_memory.aw_stall = stall;
    u_memory.w_stall = stall;
    u_memory.b_stall = stall;
  endtask

  task automatic begin_scenario(string name, longint unsigned seed);
    scenario = name;
    errors = 0;
    rng = new(seed + seed_offset);
    u_memory.rng = new(seed + seed_offset + 1000);
    scenario_start = cycle;
    $display("[%0d] %s: started", cycle, name);
    set_memory(1, 1, 1, 1, 0);
    u_memory.read_error.delete();
    u_memory.write_error.delete();
    out_stall = 0;
    cut_allowed = 1'b0;
    software_on = 1'b0;
    strobe_check = 1'b1;
    software_delay_min = 0;
    software_delay_max = 0;
    software_wait = 0;
    egress_gap = 0;
    packet_gap = 0;
    drop_next_push = 1'b0;
    sent.delete();
    reset_all();
    u_memory.clear_statistics();
    protocol_base = u_memory.protocol_errors;
    cuts = 0;
    read_dones = 0;
    read_errors = 0;
    words_out = 0;
    packets_read = 0;
    packets_dropped = 0;
    packets_published = 0;
    write_errors = 0;
    full_cycles = 0;
    words_in = 0;
    held_cycles = 0;
    bursts.delete();
    u_memory.read_latency_to_last = 1'b0;
    configure_ring(RING_BASE, 1024);
  endtask

  task automatic end_scenario();
    repeat (20) @(negedge clk);
    if (u_memory.protocol_errors != protocol_base) error("AXI protocol errors seen by the memory");
    if (read_busy && !job_active) error("reader busy at the end");
    if (errors == 0) passed++;
    else failed++;
    $display("[%0d] %s: %s, %0d cycles", cycle, scenario, (errors == 0) ? "passed" : "FAILED",
             cycle - scenario_start);
  endtask

  // Random descriptors, latencies and stalls
  task automatic run_reader_random();
    int unsigned count;
    begin_scenario("reader random", 1);
    set_memory(1, 500, 1, 1, 25);
    out_stall = 20;
    count = 0;
    repeat (14) begin
      int unsigned addr;
      int unsigned length;
      case (rng.below(
          4
      ))
        0: length = 16 * rng.range(1, 3);
        1: length = 16 * rng.range(14, 18);
        2: length = 16 * rng.range(200, 600);
        default: length = 16 * rng.range(1, 80);
      endcase
      addr = READ_BASE + 4096 * rng.range(1, 200) - 16 * rng.range(0, 20);
      send_descriptor(addr, length);
      wait_job();
      count++;
    end
    if (read_dones != count)
      error($sformatf("%0d done pulses for %0d descriptors", read_dones, count));
    $display("[%0d] %s: %0d descriptors, %0d words, at most %0d reads outstanding", cycle,
             scenario, count, words_out, u_memory.max_reads_outstanding);
    if (u_memory.max_reads_outstanding != MAX_READS) error("never reached eight reads outstanding");
    end_scenario();
  endtask

  // Framer-side rate with a fixed read latency, counted from the AR handshake to the first beat,
  // or to the last beat of the burst
  task automatic run_reader_rate(int unsigned latency, bit to_last = 1'b0);
    real   rate;
    string point;
    point = to_last ? "RLAST" : "the first beat";
    begin_scenario($sformatf("reader rate at %0d cycles to %s", latency, point), 2);
    set_memory(latency, latency, 1, 1, 0);
    u_memory.read_latency_to_last = to_last;
    send_descriptor(READ_BASE, RATE_BYTES);
    wait_job();
    rate = real'(words_out) / real'(last_word_cycle - first_word_cycle + 1);
    $display("[%0d] %s: %0d words in %0d cycles from the first word, %.4f words per cycle", cycle,
             scenario, words_out, last_word_cycle - first_word_cycle + 1, rate);
    $display("[%0d] %s: %0d to %0d cycles from AR to RLAST, %0d of %0d bursts at %0d", cycle,
             scenario, u_memory.read_total_min, u_memory.read_total_max,
             u_memory.read_total_at_set, u_memory.read_bursts, latency);
    if (words_out != last_word_cycle - first_word_cycle + 1) begin
      error($sformatf("rate %.4f is below one word per cycle", rate));
    end
    end_scenario();
  endtask

  // A read error in the middle of a descriptor, then a clean one
  task automatic run_reader_error(logic [1:0] resp, longint unsigned seed);
    int unsigned error_beat;
    begin_scenario($sformatf("reader %s mid-packet", (resp == RESP_SLVERR) ? "SLVERR" : "DECERR"),
                   seed);
    set_memory(50, 300, 1, 1, 20);
    out_stall = 10;
    error_beat = rng.range(20, 100);
    u_memory.read_error[READ_BASE/BEAT_BYTES+error_beat] = resp;
    u_memory.read_error[READ_BASE/BEAT_BYTES+error_beat+BURST_BEATS+3] = resp;
    send_descriptor(READ_BASE, 16 * 4096 / 4, int'(error_beat));
    wait_job();
    if ((cuts != 1) || (read_errors != 1) || (read_dones != 0)) begin
      error($sformatf("%0d cuts, %0d errors, %0d done", cuts, read_errors, read_dones));
    end
    $display("[%0d] %s: error on beat %0d, %0d words before the cut", cycle, scenario, error_beat,
             words_out);
    send_descriptor(READ_BASE + 8192, 4096);
    wait_job();
    if (read_dones != 1) error("clean descriptor after the error did not complete");
    if (u_memory.read_errors_sent != 2) error("second failing beat was not drained");
    if (read_errors != 1) error("error reported for a drained beat");
    u_memory.read_error.delete();
    end_scenario();
  endtask

  // Network reset alone with reads in flight, and a descriptor in the first cycle after it
  task automatic run_reader_network_reset();
    int unsigned in_flight;
    begin_scenario("reader network reset mid-burst", 4);
    set_memory(200, 500, 1, 1, 15);
    out_stall = 10;
    fork
      send_descriptor(READ_BASE, 16 * 1024);
    join_none
    wait (job_active && (job.words_taken > 300) && (u_memory.reads_outstanding >= 4));
    @(negedge clk);
    in_flight = u_memory.reads_outstanding;
    disable fork;
    network_reset();
    send_descriptor(READ_BASE + 4096 + 256, 3 * 4096);
    wait_job();
    $display("[%0d] %s: reset with %0d reads outstanding, next descriptor done %0d", cycle,
             scenario, in_flight, read_dones);
    if (read_dones != 1) error("descriptor after the reset did not complete");
    if ((cuts != 0) || (read_errors != 0)) error("cut or error pulse from a network reset");
    end_scenario();
  endtask

  // Interconnect reset alone mid-descriptor
  task automatic run_reader_axi_reset();
    begin_scenario("reader AXI reset mid-burst", 5);
    set_memory(100, 300, 1, 1, 15);
    cut_allowed = 1'b1;
    fork
      send_descriptor(READ_BASE, 16 * 1024);
    join_none
    wait (job_active && (job.words_taken > 200));
    @(negedge clk);
    axi_reset();
    send_descriptor(READ_BASE + 64, 2048);
    wait_job();
    if ((cuts != 1) || (read_errors != 1) || (read_dones != 1)) begin
      error($sformatf("%0d cuts, %0d errors, %0d done", cuts, read_errors, read_dones));
    end
    end_scenario();
  endtask

  // Random packets to a ring that straddles a 4 KB boundary
  task automatic run_writer_random();
    begin_scenario("writer random", 6);
    set_memory(1, 1, 1, 500, 25);
    egress_gap = 20;
    software_on = 1'b1;
    software_delay_max = 40;
    drive_egress(300);
    wait_ring_drained();
    $display("[%0d] %s: %0d packets read, %0d published, ring full for %0d cycles", cycle,
             scenario, packets_read, packets_published, full_cycles);
    if (packets_read != 300) error("packets lost");
    if ((packets_published == 0) || (packets_published > 300)) begin
      error($sformatf("%0d publish pulses for 300 packets", packets_published));
    end
    if (write_errors != 0) error("unexpected write error pulse");
    end_scenario();
  endtask

  // Smallest ring with slow software
  task automatic run_writer_full();
    begin_scenario("writer full ring", 7);
    set_memory(1, 1, 1, 100, 10);
    configure_ring(RING_BASE + 'hE0, 64);
    software_on = 1'b1;
    software_delay_min = 100;
    software_delay_max = 300;
    drive_egress(40);
    wait_ring_drained();
    $display("[%0d] %s: %0d packets read, ring full for %0d cycles", cycle, scenario, packets_read,
             full_cycles);
    if (packets_read != 40) error("packets lost");
    if (full_cycles == 0) error("ring never full");
    end_scenario();
  endtask

  // Expect the ring to stop at the end of the last response before the first failed burst, let
  // the later bursts complete, then restart the ring and take the rest
  task automatic check_ring_stop(int unsigned min_later);
    int unsigned failed_beat;
    int unsigned want_beats;
    int unsigned want_packets;
    int unsigned published;
    int unsigned later;
    wait (u_memory.error_burst_addr.size() != 0);
    failed_beat = (u_memory.error_burst_addr[0] - ring_base) / BEAT_BYTES;
    wait (u_memory.later_at_error.size() != 0);
    later = u_memory.later_at_error[0];
    wait (u_memory.writes_outstanding == 0);
    repeat (300) @(negedge clk);
    want_beats   = 0;
    want_packets = 0;
    foreach (response_ends[i]) begin
      if (response_ends[i] <= failed_beat) begin
        want_beats = response_ends[i];
        want_packets++;
      end
    end
    $display("[%0d] %s: burst at beat %0d failed with %0d later bursts outstanding, pointer at %0h",
             cycle, scenario, failed_beat, later, ring_wptr);
    if (ring_wptr != want_beats * BEAT_BYTES) begin
      error($sformatf(
            "write pointer %0h after the error, expected %0h", ring_wptr, want_beats * BEAT_BYTES));
    end
    if (packets_read != want_packets) begin
      error($sformatf("%0d packets read before the stop, expected %0d", packets_read, want_packets
            ));
    end
    if (later < min_later) error($sformatf("only %0d later bursts outstanding", later));
    if (!in_valid || in_ready) error("stopped ring does not hold the egress");
    if (write_errors != u_memory.write_errors_sent) begin
      error($sformatf(
            "%0d error pulses for %0d failed bursts", write_errors, u_memory.write_errors_sent));
    end

    // Restart the ring, dropping what was taken but not published
    published = packets_published;
    repeat (200) @(negedge clk);
    if (packets_published != published) error("publish after the stop");
    u_memory.write_error.delete();
    foreach (sent[i]) sent[i].may_drop = 1'b1;
    drop_next_push = 1'b1;
    software_on = 1'b0;
    configure_ring(ring_base, ring_size);
    software_on = 1'b1;
  endtask

  // Write error responses on two ring beats stop the ring at the first
  task automatic run_writer_error();
    begin_scenario("writer error responses", 8);
    set_memory(1, 1, 1, 200, 10);
    configure_ring(RING_BASE, 4096);
    egress_gap = 30;
    u_memory.write_error[RING_BASE/BEAT_BYTES+5] = RESP_SLVERR;
    u_memory.write_error[RING_BASE/BEAT_BYTES+9] = RESP_DECERR;
    software_on = 1'b1;
    fork
      drive_egress(60);
    join_none
    check_ring_stop(0);
    wait fork;
    wait_ring_drained();
    $display("[%0d] %s: %0d error pulses, %0d packets read, %0d lost", cycle, scenario,
             write_errors, packets_read, packets_dropped);
    if (sent.size() != 0) error("packets after the restart missing");
    end_scenario();
  endtask

  // A write error on one burst while later bursts are outstanding
  task automatic run_writer_error_outstanding();
    begin_scenario("writer error with bursts outstanding", 12);
    set_memory(1, 1, 300, 300, 0);
    configure_ring(RING_BASE, 16384);
    u_memory.write_error[RING_BASE/BEAT_BYTES+3*BURST_BEATS+5] = RESP_SLVERR;
    software_on = 1'b1;
    fork
      drive_egress(400, UNLOAD_LENGTH, PKT_UNLOAD_DATA);
    join_none
    check_ring_stop(4);
    wait fork;
    wait_ring_drained();
    $display("[%0d] %s: %0d packets read, %0d lost", cycle, scenario, packets_read,
             packets_dropped);
    if (sent.size() != 0) error("packets after the restart missing");
    end_scenario();
  endtask

  // A lone response, a response end followed by a gap, and a response that pauses mid-beat
  task automatic run_writer_early_close();
    int unsigned   count;
    burst_record_t record;
    begin_scenario("writer early close", 15);
    software_on = 1'b1;

    // A response with nothing behind it is closed in the next cycle and offered two cycles later
    drive_egress(1, 1);
    repeat (30) @(negedge clk);
    if (bursts.size() != 1) error($sformatf("%0d bursts for a lone response", bursts.size()));
    else if (bursts[0].offered != last_word_taken + 3) begin
      error($sformatf(
            "lone response offered %0d cycles after its last word",
            bursts[0].offered - last_word_taken
            ));
    end

    // Responses separated by one idle cycle go out as bursts of their own
    bursts.delete();
    egress_gap = 100;
    drive_egress(3, 2);
    egress_gap = 0;
    repeat (30) @(negedge clk);
    if (bursts.size() != 3)
      error($sformatf("%0d bursts for three separated responses", bursts.size()));

    // A response that pauses after six words has its first beat written during the pause, two
    // cycles after the sixteenth idle cycle
    bursts.delete();
    drive_egress(1, UNLOAD_LENGTH, PKT_UNLOAD_DATA, 5, 40);
    count = 0;
    foreach (bursts[i]) if (bursts[i].offered < last_word_taken) count++;
    if ((count != 1) || (bursts[0].beats != 1)) begin
      error($sformatf("%0d bursts during the pause", count));
    end else if (bursts[0].offered != pause_word + CLOSE_IDLE + 2) begin
      record = bursts[0];
      error($sformatf(
            "first beat offered %0d cycles after the last word before the pause",
            record.offered - pause_word
            ));
    end
    wait_ring_drained();
    $display("[%0d] %s: %0d packets read, %0d publish pulses", cycle, scenario, packets_read,
             packets_published);
    if (packets_read != 5) error("packets lost");
    end_scenario();
  endtask

  // A ring that crosses a 4 KB boundary and whose size is not a multiple of a burst
  task automatic run_writer_splits();
    int unsigned page_splits;
    int unsigned end_splits;
    begin_scenario("writer 4 KB and ring end splits", 16);
    set_memory(1, 1, 20, 80, 0);
    configure_ring(RING_BASE + 'hA0, 45 * BEAT_BYTES);
    software_on = 1'b1;
    drive_egress(300, UNLOAD_LENGTH, PKT_UNLOAD_DATA);
    wait_ring_drained();
    page_splits = 0;
    end_splits  = 0;
    foreach (bursts[i]) begin
      int unsigned last_byte;
      last_byte = bursts[i].addr + bursts[i].beats * BEAT_BYTES;
      if ((bursts[i].beats < BURST_BEATS) && (last_byte % 4096 == 0)) page_splits++;
      if ((bursts[i].beats < BURST_BEATS) && (last_byte == ring_base + ring_size)) end_splits++;
    end
    $display("[%0d] %s: %0d bursts, %0d cut at 4 KB, %0d cut at the ring end, %0d packets read",
             cycle, scenario, bursts.size(), page_splits, end_splits, packets_read);
    if ((page_splits == 0) || (end_splits == 0)) error("a split was never exercised");
    if (packets_read != 300) error("packets lost");
    end_scenario();
  endtask

  // Ring rate with the egress streaming unload data and a fixed write latency
  task automatic run_writer_rate(int unsigned latency, int unsigned gap = 0);
    real rate;
    real expected;
    begin_scenario(
        $sformatf("writer rate at %0d cycles with %0d idle cycles after each response", latency, gap
        ), 14);
    set_memory(1, 1, latency, latency, 0);
    packet_gap = gap;
    configure_ring(RATE_RING_BASE, RATE_RING_BYTES);
    software_on = 1'b1;
    drive_egress(RATE_PACKETS, UNLOAD_LENGTH, PKT_UNLOAD_DATA);
    rate = real'(words_in) / real'(last_in_cycle - first_in_cycle + 1);
    expected = (latency + 3 <= 512) ? 1.0 : 512.0 / real'(latency + 3);
    expected = expected * (UNLOAD_LENGTH + 2) / (UNLOAD_LENGTH + 2 + gap);
    wait_ring_drained();
    $display("[%0d] %s: %0d words in %0d cycles, %.4f words per cycle, egress held for %0d cycles",
             cycle, scenario, words_in, last_in_cycle - first_in_cycle + 1, rate, held_cycles);
    $display(
        "[%0d] %s: %0d bursts, %0d of 16 beats, at most %0d outstanding, %0d to %0d cycles from AW to B",
        cycle, scenario, u_memory.write_bursts, u_memory.full_bursts,
        u_memory.max_writes_outstanding, u_memory.write_total_min, u_memory.write_total_max);
    if (packets_read != RATE_PACKETS) error("packets lost");
    if (u_memory.max_writes_outstanding != MAX_READS)
      error("never reached eight bursts outstanding");
    if ((u_memory.write_total_min != latency) || (u_memory.write_total_max != latency)) begin
      error("write latency not as set");
    end
    if ((gap == 0) && (rate < expected))
      error($sformatf("rate %.4f is below %.4f", rate, expected));

    // Allow 1 % for the start of the run when the gaps leave the egress below one word per cycle
    if ((gap != 0) && (rate < 0.99 * expected)) begin
      error($sformatf("rate %.4f is below 0.99 of %.4f", rate, expected));
    end
    end_scenario();
  endtask

  // Network reset alone with reads and writes in flight, then traffic in the first cycle after
  task automatic run_network_reset_both();
    int unsigned reads_in_flight;
    int unsigned writes_in_flight;
    begin_scenario("network reset with reads and writes in flight", 9);
    set_memory(100, 400, 50, 300, 15);
    software_on = 1'b1;
    software_delay_max = 20;
    strobe_check = 1'b0;
    fork
      send_descriptor(READ_BASE, 16 * 1024);
      drive_egress(1000);
    join_none
    wait (job_active && (job.words_taken > 400) && (u_memory.reads_outstanding >= 2) &&
          (u_memory.writes_outstanding >= 2));
    @(negedge clk);
    reads_in_flight  = u_memory.reads_outstanding;
    writes_in_flight = u_memory.writes_outstanding;
    disable fork;
    in_valid = 1'b0;
    network_reset();
    if (ring_wptr != 0) error("write pointer kept through the network reset");
    fork
      send_descriptor(READ_BASE + 512, 4096);
      drive_egress(50);
    join
    wait_job();
    wait_ring_drained();
    $display("[%0d] %s: %0d reads and %0d writes in flight, %0d packets read, %0d lost", cycle,
             scenario, reads_in_flight, writes_in_flight, packets_read, packets_dropped);
    $display("[%0d] %s: %0d beats sent with no strobe", cycle, scenario, u_memory.empty_beats);
    if (read_dones != 1) error("descriptor after the reset did not complete");
    if (sent.size() != 0) error("packets after the reset missing");
    end_scenario();
  endtask

  // Network reset alone in the middle of a W burst, then responses in the first cycle after
  task automatic run_writer_network_reset();
    int unsigned writes_in_flight;
    begin_scenario("writer network reset mid-burst", 17);
    set_memory(1, 1, 100, 200, 0);
    software_on  = 1'b1;
    strobe_check = 1'b0;
    fork
      drive_egress(200, UNLOAD_LENGTH, PKT_UNLOAD_DATA);
    join_none
    wait (packets_read > 20);
    u_memory.w_stall = 90;
    wait (wvalid && !wlast && (u_memory.write_beats.size() != 0));
    @(negedge clk);
    writes_in_flight = u_memory.writes_outstanding;
    disable fork;
    in_valid = 1'b0;
    network_reset();
    if (ring_wptr != 0) error("write pointer kept through the network reset");
    drive_egress(50);
    u_memory.w_stall = 10;
    wait_ring_drained();
    $display(
        "[%0d] %s: %0d writes in flight, %0d beats sent with no strobe, %0d packets read, %0d lost",
        cycle, scenario, writes_in_flight, u_memory.empty_beats, packets_read, packets_dropped);
    if (u_memory.empty_beats == 0) error("no beat of the open burst sent without strobes");
    if (sent.size() != 0) error("packets after the reset missing");
    end_scenario();
  endtask

  // Interconnect reset alone with writes in flight, after which the ring continues at its pointer
  task automatic run_writer_axi_reset();
    int unsigned writes_in_flight;
    begin_scenario("writer AXI reset mid-packet", 10);
    set_memory(1, 1, 50, 300, 15);
    software_on = 1'b1;
    software_delay_max = 20;
    strobe_check = 1'b0;
    fork
      drive_egress(300);
    join_none
    wait ((packets_read > 20) && (u_memory.writes_outstanding >= 2));
    @(negedge clk);
    writes_in_flight = u_memory.writes_outstanding;
    foreach (sent[i]) sent[i].may_drop = 1'b1;
    drop_next_push = 1'b1;
    axi_reset();
    if (ring_wptr != axi_reset_wptr) error("write pointer moved by the interconnect reset");
    wait fork;
    wait_ring_drained();
    $display("[%0d] %s: %0d writes in flight, %0d packets read, %0d lost", cycle, scenario,
             writes_in_flight, packets_read, packets_dropped);
    if (sent.size() != 0) error("packets after the reset missing");
    end_scenario();
  endtask

  // Interconnect reset d edges before the handshake of a response's last word. The response is
  // always lost, and the next one only when its first word is taken at edge 1 or 2.
  task automatic run_writer_axi_reset_last_word();
    localparam int unsigned LENGTH = RSP_MAX - 2;
    int unsigned base;
    int unsigned wptr_before;
    int unsigned dropped_before;
    int unsigned expected;
    begin_scenario("writer AXI reset around a response's last word", 19);
    software_on  = 1'b1;
    strobe_check = 1'b0;
    for (int unsigned d = 0; d <= 5; d++) begin
      base = words_in;
      dropped_before = packets_dropped;
      fork
        drive_egress(3, LENGTH);
      join_none

      // Assert the reset in the cycle that offers word LENGTH + 2 - d of the stream
      while (words_in < base + LENGTH + 2 - d) @(negedge clk);
      wptr_before = ring_wptr;
      foreach (sent[i]) sent[i].may_drop = 1'b1;
      drop_next_push = 1'b1;
      axi_reset();
      if (axi_reset_wptr != wptr_before) error("write pointer moved with no write outstanding");
      if (ring_wptr != axi_reset_wptr) error("write pointer moved by the interconnect reset");
      wait fork;
      wait_ring_drained();
      expected = (d <= 1) ? 2 : 1;
      $display("[%0d] %s: last word at edge %0d, %0d responses lost, %0d expected", cycle,
               scenario, d, packets_dropped - dropped_before, expected);
      if (packets_dropped - dropped_before != expected) error("wrong responses lost");
      if (sent.size() != 0) error("responses after the reset missing");
    end

    // Reset while the egress pauses inside a response, whose rest then comes after the flush
    base = words_in;
    dropped_before = packets_dropped;
    fork
      drive_egress(3, LENGTH, PKT_STATUS_RSP, 3, 30);
    join_none
    while (words_in < base + 4) @(negedge clk);
    foreach (sent[i]) sent[i].may_drop = 1'b1;
    drop_next_push = 1'b1;
    axi_reset();
    wait fork;
    wait_ring_drained();
    $display("[%0d] %s: reset in a pause, %0d responses lost", cycle, scenario,
             packets_dropped - dropped_before);
    if (packets_dropped - dropped_before != 1) error("wrong responses lost after a pause");
    if (sent.size() != 0) error("responses after the reset missing");
    end_scenario();
  endtask

  // Interconnect reset whose last edge before the assertion is k edges after the write response
  // of a lone one-beat response. The response is published only when k is 2 or more.
  task automatic run_writer_axi_reset_publish();
    localparam int unsigned LENGTH = 2;
    localparam int unsigned LATENCY = 40;
    int unsigned     base;
    int unsigned     wptr_before;
    int unsigned     wptr_want;
    int unsigned     dropped_before;
    int unsigned     b_before;
    int unsigned     b_delay;
    int              b_edge;
    longint unsigned first_time;
    bit              published;
    begin_scenario("writer AXI reset around a publishing write response", 29);
    set_memory(1, 1, LATENCY, LATENCY, 0);
    software_on = 1'b1;
    strobe_check = 1'b0;

    // Measure the edges from the first word to the write response
    base = words_in;
    b_before = b_handshakes;
    fork
      drive_egress(1, LENGTH);
    join_none
    while (words_in == base) @(negedge clk);
    first_time = $time;
    while (b_handshakes == b_before) @(negedge clk);
    b_delay = int'((b_time - first_time + 5) / 10);
    wait fork;
    wait_ring_drained();
    $display("[%0d] %s: write response %0d edges after the first word", cycle, scenario, b_delay);

    landed_check = 1'b1;
    for (int k = -3; k <= 4; k++) begin
      base = words_in;
      b_before = b_handshakes;
      dropped_before = packets_dropped;
      wptr_before = ring_wptr;
      fork
        drive_egress(1, LENGTH);
      join_none

      // Assert the reset k cycles after the calibrated write response edge
      while (words_in == base) @(negedge clk);
      repeat (int'(b_delay) + k) @(negedge clk);
      foreach (sent[i]) sent[i].may_drop = 1'b1;
      axi_reset();
      wait fork;
      repeat (20) @(negedge clk);

      // Locate the write response against the assertion, edge 0 being the last one before it
      b_edge = (b_handshakes == b_before) ? 1 : -int'((axi_reset_time - b_time) / 10);
      if ((k >= 0) && (b_edge != -k)) error("write response not at the calibrated edge");
      published = b_edge <= -2;
      wptr_want = published ? (wptr_before + BEAT_BYTES) % ring_size : wptr_before;
      if (b_handshakes == b_before) begin
        $display("[%0d] %s: no write response before the reset, write pointer %0h, %0h expected",
                 cycle, scenario, ring_wptr, wptr_want);
      end else begin
        $display("[%0d] %s: write response at edge %0d, write pointer %0h, %0h expected", cycle,
                 scenario, b_edge, ring_wptr, wptr_want);
      end
      if ((ring_wptr != wptr_before) && (ring_wptr != (wptr_before + BEAT_BYTES) % ring_size)) begin
        error("write pointer neither the old value nor the response end");
      end
      if (ring_wptr != wptr_want) error("write pointer differs from the specified outcome");

      // Send one more response, so a lost one is found and counted by the software
      drive_egress(1, LENGTH);
      wait_ring_drained();
      if (packets_dropped - dropped_before != int'(!published)) error("wrong responses lost");
      if (sent.size() != 0) error("responses after the reset missing");
    end
    landed_check = 1'b0;
    end_scenario();
  endtask

  // Network reset with an empty ring, during the reset and in every cycle after it, on the
  // smallest ring and a larger one, then traffic to show that the ring runs from offset 0
  task automatic run_writer_reset_not_full();
    begin_scenario("writer empty ring across a network reset", 31);
    empty_full_cycles = 0;
    foreach (RESET_RING_SIZES[k]) begin
      // Restart the ring before software polls it again, so it never sees the old pointer
      software_on = 1'b0;
      configure_ring(RING_BASE, RESET_RING_SIZES[k]);
      repeat (4) @(negedge clk);
      software_on = 1'b1;
      drive_egress(9, 2);
      wait_ring_drained();
      $display("[%0d] %s: ring of %0d bytes drained to offset %0h, network reset", cycle, scenario,
               ring_size, ring_wptr);
      empty_watch = 1'b1;
      network_reset();
      repeat (20) @(negedge clk);
      empty_watch = 1'b0;
      if (ring_wptr != 0) error("write pointer kept through the network reset");
      drive_egress(5, 2);
      wait_ring_drained();
      if (sent.size() != 0) error("responses after the reset missing");
    end
    $display("[%0d] %s: ring read as full in %0d cycles while empty", cycle, scenario,
             empty_full_cycles);
    end_scenario();
  endtask

  // Ring registers rewritten between packets with writes in flight
  task automatic run_writer_ring_restart();
    int unsigned writes_in_flight;
    begin_scenario("writer ring rewritten with writes in flight", 11);
    set_memory(1, 1, 100, 300, 10);
    software_on  = 1'b1;
    strobe_check = 1'b0;
    drive_egress(30);
    wait_ring_drained();

    // Leave two responses waiting for their write responses, then a three-beat response with its
    // first beat on AW and the rest queued
    set_memory(1, 1, 300, 300, 0);
    drive_egress(2);
    repeat (20) @(negedge clk);
    u_memory.aw_stall = 100;
    drive_egress(1, RSP_MAX - 1);
    repeat (4) @(negedge clk);
    writes_in_flight = u_memory.writes_outstanding;
    if (!awvalid) error("first beat of the last response not offered");
    software_on = 1'b0;
    foreach (sent[i]) sent[i].may_drop = 1'b1;
    configure_ring(RING_BASE + 4096, 512);
    u_memory.aw_stall = 10;
    if (ring_wptr != 0) error("write pointer not restarted");
    software_on = 1'b1;
    drive_egress(60);
    wait_ring_drained();
    $display(
        "[%0d] %s: %0d writes in flight, %0d packets read, %0d lost, %0d beats with no strobe",
        cycle, scenario, writes_in_flight, packets_read, packets_dropped, u_memory.empty_beats);
    if (writes_in_flight == 0) error("no write in flight at the restart");
    if (sent.size() != 0) error("packets after the restart missing");
    end_scenario();
  endtask

  initial begin
    cycle = 0;
    if (!$value$plusargs("seed_offset=%d", seed_offset)) seed_offset = 0;
    passed = 0;
    failed = 0;
    rng = new(1);
    rst_n = 1'b1;
    axi_rst_n = 1'b1;
    desc_valid = 1'b0;
    desc = '0;
    in_valid = 1'b0;
    in_data = '0;
    in_last = 1'b0;
    out_ready = 1'b0;
    ring_base = RING_BASE;
    ring_size = 1024;
    ring_rptr = 0;
    ring_init = 1'b0;
    job_active = 1'b0;
    egress_mid = 1'b0;
    axi_low_edges = 0;
    axi_high_edges = 0;
    axi_reset_time = 0;
    axi_reset_wptr = 0;
    wptr_seen = 0;
    landed_check = 1'b0;
    empty_watch = 1'b0;
    empty_full_cycles = 0;
    b_handshakes = 0;
    b_time = 0;
    #1;
    rst_n = 1'b0;
    axi_rst_n = 1'b0;
    @(negedge clk);

    // Measure the rate at the required latency alone, or run every other scenario
    if (!$value$plusargs("write_latency=%d", write_latency)) write_latency = REQUIRED_LATENCY;
    if ($test$plusargs("write_rate")) begin
      run_writer_rate(write_latency);
      run_writer_rate(write_latency, 1);
    end else if ($test$plusargs("rate_burst")) begin
      run_reader_rate(REQUIRED_LATENCY, 1'b1);
    end else if ($test$plusargs("rate")) begin
      run_reader_rate(REQUIRED_LATENCY);
    end else begin
      run_reader_random();
      run_reader_rate(REQUIRED_LATENCY - BURST_BEATS);
      run_reader_error(RESP_SLVERR, 3);
      run_reader_error(RESP_DECERR, 13);
      run_reader_network_reset();
      run_reader_axi_reset();
      run_writer_random();
      run_writer_full();
      run_writer_error();
      run_writer_axi_reset();
      run_writer_axi_reset_last_word();
      run_writer_axi_reset_publish();
      run_writer_ring_restart();
      run_network_reset_both();
      run_writer_error_outstanding();
      run_writer_early_close();
      run_writer_splits();
      run_writer_network_reset();
      run_writer_reset_not_full();
      run_writer_rate(write_latency);
      run_writer_rate(write_latency, 1);
    end

    $display("%0d passed, %0d failed", passed, failed + int'(passed == 0));
    $finish;
  end

endmodule
