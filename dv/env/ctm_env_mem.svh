// Memory-fed test environment

class ctm_env_mem extends ctm_env;
  // Register offsets
  localparam bit [11:0] RegCtrl = 12'h000;
  localparam bit [11:0] RegStatus = 12'h004;
  localparam bit [11:0] RegHostStatus = 12'h008;
  localparam bit [11:0] RegDescAddr = 12'h010;
  localparam bit [11:0] RegDescLength = 12'h014;
  localparam bit [11:0] RegDescPush = 12'h018;
  localparam bit [11:0] RegDescDone = 12'h020;
  localparam bit [11:0] RegDescError = 12'h024;
  localparam bit [11:0] RegDescRefused = 12'h028;
  localparam bit [11:0] RegWriteError = 12'h02C;
  localparam bit [11:0] RegIrqEnable = 12'h030;
  localparam bit [11:0] RegIrqStatus = 12'h034;
  localparam bit [11:0] RegRingBase = 12'h040;
  localparam bit [11:0] RegRingSize = 12'h044;
  localparam bit [11:0] RegRingWptr = 12'h048;
  localparam bit [11:0] RegRingRptr = 12'h04C;

  // Interrupt bits
  localparam int IrqDone = 0;
  localparam int IrqReadError = 1;
  localparam int IrqWriteError = 2;
  localparam int IrqRingFull = 3;
  localparam int IrqResponse = 4;

  virtual ctm_host_if hif;
  ctm_apb_driver apb;
  ctm_axi_store mem;
  bit bus_busy;
  bit host_hold;

  // Packet stream area, used as a circle of descriptors
  longint unsigned stream_base;
  longint unsigned stream_size;
  longint unsigned stream_offset;
  int chunk_min;
  int chunk_max;
  bit desc_irq;

  // Response ring
  longint unsigned ring_base;
  int ring_size;
  int ring_rptr;
  bit ring_hold;
  int ring_epoch;
  bit polling;
  int ring_poll;
  bit [31:0] ring_fill;
  int ring_responses;

  // Descriptor accounting against DESC_DONE and DESC_ERROR
  longint pushed;
  longint completed_base;
  longint refusals;
  longint write_errors_expected;
  longint desc_done;
  longint desc_error;

  function new(virtual ctm_tb_if vif, virtual ctm_host_if hif, ctm_env_cfg cfg);
    super.new(vif, cfg);
    this.hif = hif;
    apb = new(hif, seed * 7 + 1);
    mem = axi_store();
    mem.seed(seed ^ 32'h5BD1_E995);
    mem.rough(64, 20);
    align_words = 4;
    stream_base = 64'h1000_0000;
    stream_size = 64'h0010_0000;
    stream_offset = 0;
    chunk_min = 16;
    chunk_max = 2048;
    desc_irq = 1;
    ring_base = 64'h2000_0000;
    ring_size = 1024;
    ring_poll = 24;
    ring_fill = 32'hFEED_0000;
    pushed = 0;
    completed_base = 0;
    refusals = 0;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Register access, one transfer at a time across the processes that share the bus

  task bus_lock();
    while (bus_busy) @(posedge hif.clk);
    bus_busy = 1;
  endtask

  task reg_write(bit [11:0] address, bit [31:0] value, output bit error);
    bus_lock();
    apb.write(32'(address), value, error);
    bus_busy = 0;
  endtask

  task reg_read(bit [11:0] address, output bit [31:0] value);
    bit error;
    bus_lock();
    apb.read(32'(address), value, error);
    bus_busy = 0;
    if (!apb.interrupted && error) check(0, $sformatf("APB read of 'h%03h refused", address));
  endtask

  // Write that must be accepted
  task reg_set(bit [11:0] address, bit [31:0] value);
    bit error;
    reg_write(address, value, error);
    check(!error, $sformatf("APB write of 'h%08h to 'h%03h accepted", value, address));
  endtask

  // -----------------------------------------------------------------------------------------------
  // Start-up

  task start();
    fork
      feeder();
      ring_reader();
      watchdog_mem();
    join_none
  endtask

  task power_on();
    hif.axi_rst_n = 1'b1;
    apb.idle();
    fork
      begin
        #1;
        hif.axi_rst_n = 1'b0;
        wait (vif.assertions_on);
        #10ns;
        hif.axi_rst_n = 1'b1;
      end
    join_none
    super.power_on();
    setup_host();
  endtask

  // Ring, interrupts and a fill pattern that shows bytes the writer should not touch
  task setup_host();
    bit hold;
    hold = ring_hold;
    ring_hold = 1;
    ring_epoch++;
    fill_ring();
    mem.write_low  = ring_base;
    mem.write_high = ring_base + longint'(ring_size);
    reg_set(RegRingBase, 32'(ring_base));
    reg_set(RegRingSize, ring_size);
    reg_set(RegIrqEnable, 32'h1F);
    ring_rptr = 0;
    ring_hold = hold;
  endtask

  function void fill_ring();
    for (int offset = 0; offset < ring_size; offset += 4)
    mem.write_word(ring_base + offset, ring_fill | 32'(offset));
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Control register in place of TAM_CTRL and TAM_STATUS

  virtual task tap_ctrl(bit [7:0] value);
    reg_set(RegCtrl, 32'(value[1:0]));
    repeat (4) @(posedge hif.clk);
  endtask

  virtual task tap_status(output bit [31:0] value);
    reg_read(RegStatus, value);
  endtask

  virtual task tap_enable();
    bit [31:0] value;
    tap_ctrl(8'h01);
    reg_read(RegCtrl, value);
    check(value[1:0] == 2'b01, $sformatf("CTRL reads %08h after ENABLE", value));
  endtask

  // -----------------------------------------------------------------------------------------------
  // Descriptors

  task refresh_counts();
    bit [31:0] done;
    bit [31:0] error;
    reg_read(RegDescDone, done);
    reg_read(RegDescError, error);
    desc_done  = done;
    desc_error = error;
  endtask

  function longint in_flight();
    return pushed - (desc_done + desc_error - completed_base);
  endfunction

  // Copy words into the stream area and push one descriptor for them
  task push_words(int count, bit irq, output bit accepted);
    longint unsigned address;
    bit [31:0] status;
    bit error;
    if (stream_offset + 4 * count > stream_size) stream_offset = 0;
    address = stream_base + stream_offset;
    for (int i = 0; i < count; i++) mem.write_word(address + 4 * i, tx_q[i]);
    bus_lock();
    apb.read(32'(RegHostStatus), status, error);
    accepted = 0;
    if (status[2:0] < 4 && status[6] == 0) begin
      apb.write(32'(RegDescAddr), 32'(address), error);
      check(!error, "DESC_ADDR write accepted");
      apb.write(32'(RegDescLength), {irq, 7'h0, 24'(4 * count)}, error);
      check(!error, "DESC_LENGTH write accepted");
      apb.write(32'(RegDescPush), 32'h1, error);
      accepted = !error;
      if (error) refusals++;
    end
    bus_busy = 0;
    if (!accepted) return;
    pushed++;
    stream_offset += 4 * count;
    stream_offset = (stream_offset + 15) & ~64'hF;
    for (int i = 0; i < count; i++) begin
      void'(tx_q.pop_front());
      words_sent++;
      if (words_sent - 1 == mark_index) mark_time = $realtime;
    end
  endtask

  // Feed queued words to the reader in descriptors of random size
  task feeder();
    forever begin
      int count;
      int bytes;
      bit accepted;
      repeat (2) @(posedge hif.clk);
      if (dry_run) begin
        words_sent += tx_q.size();
        tx_q.delete();
        continue;
      end
      if (hold_tx || host_hold || hif.rst_n !== 1'b1 || tx_q.size() < 4) continue;
      bytes = chunk_min + 16 * mem.random((chunk_max - chunk_min) / 16 + 1);
      count = bytes / 4;
      if (count > tx_q.size()) count = tx_q.size() - tx_q.size() % 4;
      push_words(count, desc_irq, accepted);
      if (!accepted) repeat (16) @(posedge hif.clk);
    end
  endtask

  // Every queued word pushed and every descriptor completed
  virtual task drain();
    realtime limit;
    if (dry_run) begin
      while (tx_q.size() != 0) @(posedge hif.clk);
      return;
    end
    if (tx_q.size() % 4 != 0) begin
      bit [31:0] pad[$];
      repeat (4 - tx_q.size() % 4) pad.push_back(0);
      queue_words(pad, pad.size());
    end
    limit = $realtime + 400us;
    while (tx_q.size() != 0 && $realtime < limit) @(posedge hif.clk);
    forever begin
      refresh_counts();
      if (in_flight() <= 0 || $realtime >= limit) break;
      repeat (16) @(posedge hif.clk);
    end
    check(tx_q.size() == 0 && in_flight() == 0, $sformatf(
          "every descriptor completes (%0d words unsent, %0d descriptors open)",
          tx_q.size(),
          in_flight()
          ));
    repeat (2) @(posedge hif.clk);
  endtask

  // -----------------------------------------------------------------------------------------------
  // Response ring

  function longint unsigned ring_address(int offset);
    return ring_base + longint'(offset % ring_size);
  endfunction

  function int ring_distance(int from, int to);
    return to >= from ? to - from : to + ring_size - from;
  endfunction

  task ring_reader();
    forever begin
      repeat (ring_poll) @(posedge hif.clk);
      if (ring_hold || hif.rst_n !== 1'b1) continue;
      poll_ring();
    end
  endtask

  // Take every whole response between RING_RPTR and RING_WPTR
  task poll_ring();
    bit [31:0] wptr;
    int start;
    int epoch;
    if (polling) begin
      while (polling) @(posedge hif.clk);
      return;
    end
    polling = 1;
    epoch   = ring_epoch;
    reg_read(RegRingWptr, wptr);
    if (apb.interrupted || epoch != ring_epoch || hif.rst_n !== 1'b1) begin
      polling = 0;
      return;
    end
    check(wptr % 16 == 0 && wptr < ring_size, $sformatf("RING_WPTR 'h%0h inside the ring", wptr));
    if (wptr % 16 != 0 || wptr >= ring_size) begin
      polling = 0;
      return;
    end
    start = ring_rptr;
    while (ring_rptr != int'(wptr)) begin
      bit [31:0] header;
      bit [31:0] words[$];
      int length;
      int beats;
      ctm_rsp rsp;
      header = mem.read_word(ring_address(ring_rptr));
      length = header[15:0];
      if (!header_ok(
              header
          ) || header[31:28] < RspCfgDone || header[31:28] > RspSign || length < 1 ||
              length > 6) begin
        check(0, $sformatf("bad response header %08h at ring offset 'h%0h", header, ring_rptr));
        ring_rptr = (ring_rptr + 16) % ring_size;
        continue;
      end
      beats = (length + 2 + 3) / 4;
      if (ring_distance(ring_rptr, wptr) < 16 * beats) break;
      for (int i = 0; i < 4 * beats; i++)
      words.push_back(mem.read_word(ring_address(ring_rptr + 4 * i)));
      check(packet_crc(words, length + 1) == words[length+1], $sformatf(
            "response CRC for header %08h", header));
      for (int i = length + 2; i < 4 * beats; i++) begin
        int offset;
        offset = (ring_rptr + 4 * i) % ring_size;
        check(words[i] == (ring_fill | 32'(offset)), $sformatf(
              "byte lanes after the CRC word left unwritten (ring offset 'h%0h holds %08h)",
              offset,
              words[i]
              ));
      end
      for (int i = 0; i < 4 * beats; i++) begin
        int offset;
        offset = (ring_rptr + 4 * i) % ring_size;
        mem.write_word(ring_base + offset, ring_fill | 32'(offset));
      end
      rsp = new();
      rsp.kind = header[31:28];
      rsp.sequence_number = words[1][31:16];
      rsp.code = words[1][15:8];
      rsp.source = words[1][7:0];
      for (int i = 2; i <= length; i++) rsp.data.push_back(words[i]);
      rsp.arrival = $realtime;
      ring_rptr   = (ring_rptr + 16 * beats) % ring_size;
      ring_responses++;
      receive(rsp);
    end
    if (ring_rptr != start && epoch == ring_epoch) reg_set(RegRingRptr, ring_rptr);
    polling = 0;
  endtask

  // -----------------------------------------------------------------------------------------------
  // Resets and cuts

  virtual task link_event(string kind);
    case (kind)
      "disable": super.link_event(kind);
      "net_reset": begin
        host_hold = 1;
        poll_ring();
        ring_hold = 1;
        ring_epoch++;
        super.link_event(kind);
        host_hold = 1;
        pushed = 0;
        completed_base = 0;
        desc_done = 0;
        desc_error = 0;
        refusals = 0;
        write_errors_expected = 0;
        stream_offset = 0;
        while (hif.rst_n !== 1'b1) @(posedge hif.clk);
        setup_host();
        ring_hold = 0;
        tap_enable();
        host_hold = 0;
      end
      "srst": begin
        host_hold = 1;
        poll_ring();
        ring_hold = 1;
        ring_epoch++;
        say({"event ", kind});
        hold_tx = 1;
        tap_ctrl(8'h03);
        net_reset_done();
        check_srst();
        #100ns;
        tap_ctrl(8'h01);
        ring_rptr = 0;
        ring_epoch++;
        fill_ring();
        refresh_counts();
        pushed = 0;
        completed_base = desc_done + desc_error;
        after_reset = 1;
        hold_tx = 0;
        ring_hold = 0;
        host_hold = 0;
      end
      "axi_reset": begin
        say({"event ", kind});
        hold_tx = 1;
        hif.axi_rst_n = 1'b0;
        #100ns;
        hif.axi_rst_n = 1'b1;
        repeat (4) @(posedge hif.clk);
        after_reset = 1;
        hold_tx = 0;
      end
      default:   check(0, {"event not available in the memory-fed build: ", kind});
    endcase
  endtask

  // Registers while NET_SRST holds the network
  task check_srst();
    bit [31:0] value;
    bit error;
    reg_read(RegHostStatus, value);
    check(value[6] == 1'b1 && value[5] == 1'b0 && value[4] == 1'b1 && value[2:0] == 0, $sformatf(
          "HOST_STATUS %08h under NET_SRST: queue and ring empty, reader busy, network in reset",
          value));
    reg_read(RegStatus, value);
    check(value == 0, $sformatf("STATUS reads %08h under NET_SRST", value));
    reg_read(RegRingWptr, value);
    check(value == 0, $sformatf("RING_WPTR reads %0h under NET_SRST", value));
    reg_write(RegDescPush, 32'h1, error);
    check(error, "DESC_PUSH refused under NET_SRST");
    refusals++;
  endtask

  // -----------------------------------------------------------------------------------------------
  // End of run

  task watchdog_mem();
    longint cycles;
    cycles = 0;
    forever begin
      #1us;
      cycles += 600;
      if (cycles % 30000 == 0)
        say($sformatf(
            "progress: %0d responses checked, %0d descriptors, %0d failures",
            responses,
            pushed,
            failed
            ));
      if (cycles >= cfg.watchdog_cycles) begin
        check(0, $sformatf("watchdog expired after %0d network cycles", cycles));
        report_missing();
        finish();
      end
    end
  endtask

  // Host counters and the memory model's own findings
  task check_host();
    bit [31:0] value;
    reg_read(RegDescRefused, value);
    check(value == 32'(refusals), $sformatf("DESC_REFUSED %0d, refusals seen %0d", value, refusals
          ));
    reg_read(RegWriteError, value);
    check(value == 32'(write_errors_expected), $sformatf(
          "WRITE_ERROR reads %0d, %0d injected", value, write_errors_expected));
    check(mem.errors == 0, $sformatf("AXI memory model saw %0d protocol faults", mem.errors));
    say($sformatf(
        "AXI: %0d read bursts, %0d read beats, %0d write bursts, most reads outstanding %0d",
        mem.read_bursts,
        mem.read_beats,
        mem.write_bursts,
        mem.most_outstanding
        ));
    say($sformatf("%0d descriptors, %0d responses from the ring", pushed, ring_responses));
  endtask

  // Host registers and owed responses, printed after a failure
  task host_dump(string what);
    bit [31:0] value[8];
    reg_read(RegCtrl, value[0]);
    reg_read(RegHostStatus, value[1]);
    reg_read(RegDescDone, value[2]);
    reg_read(RegDescError, value[3]);
    reg_read(RegDescRefused, value[4]);
    reg_read(RegIrqStatus, value[5]);
    reg_read(RegRingWptr, value[6]);
    reg_read(RegRingRptr, value[7]);
    say($sformatf(
        "%s: CTRL %0h HOST_STATUS %0h DONE %0d ERROR %0d REFUSED %0d IRQ %0h WPTR %0h RPTR %0h",
        what,
        value[0],
        value[1],
        value[2],
        value[3],
        value[4],
        value[5],
        value[6],
        value[7]
        ));
    say($sformatf("  %0d descriptors pushed, %0d responses owed", pushed, model.outstanding()));
    report_missing();
  endtask

  // Programs and directed sections named in a comma-separated list
  task run_list(string list);
    string names[$];
    split(list, ",", names);
    foreach (names[i]) begin
      if (names[i].len() > 4 && names[i].substr(names[i].len() - 4, names[i].len() - 1) == ".tam")
        run_file(names[i]);
      else directed(names[i]);
    end
  endtask

  virtual task directed(string name);
    check(0, {"unknown directed test ", name});
  endtask
endclass
