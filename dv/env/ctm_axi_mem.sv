// AXI4 memory model with manager protocol checks

`include "ctm_assert.svh"

module ctm_axi_mem #(
    parameter int unsigned ADDR_W = 32,
    parameter int unsigned DATA_W = 128,
    parameter int unsigned ID_W = 4,
    parameter int unsigned MAX_READS = 8,
    parameter int unsigned MAX_WRITES = 8,
    parameter int unsigned MAX_BEATS = 16,
    parameter int unsigned READ_BOUNDARY = 256
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                check_i,
    input  logic                mute_i,
    // Write address
    input  logic [    ID_W-1:0] awid_i,
    input  logic [  ADDR_W-1:0] awaddr_i,
    input  logic [         7:0] awlen_i,
    input  logic [         2:0] awsize_i,
    input  logic [         1:0] awburst_i,
    input  logic                awvalid_i,
    output logic                awready_o,
    // Write data
    input  logic [  DATA_W-1:0] wdata_i,
    input  logic [DATA_W/8-1:0] wstrb_i,
    input  logic                wlast_i,
    input  logic                wvalid_i,
    output logic                wready_o,
    // Write response
    output logic [    ID_W-1:0] bid_o,
    output logic [         1:0] bresp_o,
    output logic                bvalid_o,
    input  logic                bready_i,
    // Read address
    input  logic [    ID_W-1:0] arid_i,
    input  logic [  ADDR_W-1:0] araddr_i,
    input  logic [         7:0] arlen_i,
    input  logic [         2:0] arsize_i,
    input  logic [         1:0] arburst_i,
    input  logic                arvalid_i,
    output logic                arready_o,
    // Read data
    output logic [    ID_W-1:0] rid_o,
    output logic [  DATA_W-1:0] rdata_o,
    output logic [         1:0] rresp_o,
    output logic                rlast_o,
    output logic                rvalid_o,
    input  logic                rready_i
);
  timeunit 1ps; timeprecision 1ps;
  import ctm_host_env_pkg::*;

  localparam int unsigned BeatBytes = DATA_W / 8;
  localparam int unsigned BeatSize = $clog2(BeatBytes);
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int              len;
    int              beat;
    longint          due;
    longint          accepted;
    bit              mute;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strb;
    logic                last;
    bit                  late;
  } wbeat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    longint          due;
  } bresp_t;

  ctm_axi_store store;
  burst_t read_q[$];
  burst_t write_q[$];
  wbeat_t wbeat_q[$];
  bresp_t bresp_q[$];
  logic [1:0] write_resp;

  // Manager-side counts for the assertions
  int unsigned reads_open;
  int unsigned writes_open;
  logic [ID_W-1:0] read_id;
  logic [ID_W-1:0] write_id;
  logic read_id_seen;
  logic write_id_seen;

  // Write beats that the accepted addresses still expect, and bursts closed and answered
  longint aw_beats_owed;
  longint bursts_closed;
  longint bursts_answered;

  // Bursts open when the network reset, which must finish without effect. A beat first offered up
  // to the second cycle after the reset asserts may carry data, and AXI holds it unchanged until
  // its handshake, so a beat is judged by the cycle in which it was first offered.
  logic mute_q;
  logic mute_qq;
  logic mute_qqq;
  int unsigned reads_before_mute;
  logic ar_exempt;
  logic w_held;
  bit w_offered_late;

  bit trace;
  logic awvalid_q;
  logic wvalid_q;

  initial begin
    store = axi_store();
    trace = $test$plusargs("axi_trace");
  end

  // Print the write channels cycle by cycle with +axi_trace
  always @(posedge clk_i) begin
    awvalid_q <= awvalid_i;
    wvalid_q  <= wvalid_i;
    if (trace && rst_ni && (awvalid_i || wvalid_i || bvalid_o || awvalid_q || wvalid_q)) begin
      $display(
          "[%0t ns] AXI write: AW %0b%0b len %0d at 'h%08h, W %0b%0b last %0b strb %04h, B %0b%0b",
          $time / 1000,
          awvalid_i,
          awready_o,
          awlen_i,
          awaddr_i,
          wvalid_i,
          wready_o,
          wlast_i,
          wstrb_i,
          bvalid_o,
          bready_i
      );
    end
  end

  // Judge nothing before the first reset, whose random initial state is no AXI traffic yet
  bit reset_seen = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  task automatic flag(string message);
    if (!reset_seen) return;
    store.errors++;
    $error("AXI memory %m: %s", message);
  endtask

  // Address of beat k of an INCR burst
  function automatic longint unsigned beat_address(burst_t b, int k);
    return b.addr + longint'(k) * BeatBytes;
  endfunction

  // Read channels
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_o <= 1'b0;
      rvalid_o <= 1'b0;
      rlast_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      read_q.delete();
      reads_open <= 0;
      reads_before_mute = 0;
      ar_exempt = 1'b0;
      store.outstanding_reads = 0;
    end else begin
      store.cycle++;

      // Count the cycles in which the host holds a beat back, or no beat is ready
      if (rvalid_o && !rready_i) store.rready_low++;
      if (!rvalid_o && read_q.size() != 0) store.r_waiting++;

      // Finish the beat on the bus
      if (rvalid_o && rready_i) begin
        store.read_beats++;
        if (store.first_read_cycle < 0) store.first_read_cycle = store.cycle;
        store.last_read_cycle = store.cycle;
        if (rresp_o != 2'b00) store.read_errors++;
        read_q[0].beat++;
        if (rlast_o) begin
          void'(read_q.pop_front());
          store.read_bursts++;
          if (reads_before_mute > 0) reads_before_mute--;
        end
      end

      // Reads issued before a network reset must drain before the next descriptor reads
      if (mute_i && !mute_q) begin
        reads_before_mute = read_q.size();
        ar_exempt = arvalid_i && !arready_o;
      end
      if (arvalid_i && arready_o) begin
        if (mute_i || ar_exempt) begin
          ar_exempt = 1'b0;
          reads_before_mute++;
        end else if (reads_before_mute > 0) begin
          flag($sformatf(
               "read of 'h%08h issued while %0d reads from before the reset are open",
               araddr_i,
               reads_before_mute
               ));
        end
      end

      // Take a new burst
      if (arvalid_i && arready_o) begin
        burst_t b;
        int latency;
        latency = store.read_latency();
        b.id = arid_i;
        b.addr = longint'(araddr_i);
        b.len = int'(arlen_i);
        b.beat = 0;
        b.accepted = store.cycle;
        if (store.read_to_last) latency -= b.len;
        if (latency < 1) latency = 1;
        b.due = store.cycle + latency;
        read_q.push_back(b);
      end
      reads_open <= reads_open + (arvalid_i && arready_o) - (rvalid_o && rready_i && rlast_o);
      store.outstanding_reads = read_q.size();
      if (read_q.size() > store.most_outstanding) store.most_outstanding = read_q.size();

      // Present the next beat once its burst is due, holding a presented beat until taken
      if (!(rvalid_o && !rready_i)) begin
        if (read_q.size() != 0 && read_q[0].due <= store.cycle && !store.stall(store.r_stall)) begin
          longint unsigned address;
          address = beat_address(read_q[0], read_q[0].beat);
          if (read_q[0].beat == 0 && store.cycle - read_q[0].accepted > store.latency_seen_max)
            store.latency_seen_max = int'(store.cycle - read_q[0].accepted);
          rvalid_o <= 1'b1;
          rid_o <= read_q[0].id;
          rdata_o <= DATA_W'(store.read_beat(address));
          rresp_o <= store.response(address, 1'b0);
          rlast_o <= read_q[0].beat == read_q[0].len;
        end else begin
          rvalid_o <= 1'b0;
          rlast_o  <= 1'b0;
        end
      end

      arready_o <= read_q.size() < store.read_accept && !store.stall(store.ar_stall);
    end
  end

  // Write channels
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
      write_q.delete();
      wbeat_q.delete();
      bresp_q.delete();
      writes_open <= 0;
      store.bursts_awaiting_response = 0;
      mute_q <= 1'b0;
      mute_qq <= 1'b0;
      mute_qqq <= 1'b0;
      w_held <= 1'b0;
      w_offered_late = 1'b0;
      aw_beats_owed = 0;
      bursts_closed = 0;
      bursts_answered = 0;
    end else begin
      mute_q  <= mute_i;
      mute_qq <= mute_q && mute_i;
      mute_qqq <= mute_qq && mute_i;
      if (wvalid_i && !w_held) w_offered_late = mute_qqq;
      w_held <= wvalid_i && !wready_o;
      if (bvalid_o && bready_i) begin
        void'(bresp_q.pop_front());
        store.write_bursts++;
        bursts_answered++;
        if (bursts_answered > bursts_closed) flag("write response for a burst whose data is open");
      end

      // Data beats belong to a burst already issued or on AW in the same cycle
      if (wvalid_i && wready_o && aw_beats_owed <= 0 && !awvalid_i) begin
        flag("write data beat with no burst issued or issuing");
      end
      aw_beats_owed += (awvalid_i && awready_o ? longint'(awlen_i) + 1 : 0) -
          longint'(wvalid_i && wready_o);

      // Collect addresses and data in their own order
      if (awvalid_i && awready_o) begin
        burst_t b;
        b.id = awid_i;
        b.addr = longint'(awaddr_i);
        b.len = int'(awlen_i);
        b.beat = 0;
        b.accepted = store.cycle;
        b.due = 0;
        b.mute = 1'b0;
        if (store.write_high > store.write_low && (b.addr < store.write_low ||
            b.addr + (longint'(b.len) + 1) * BeatBytes > store.write_high)) begin
          flag($sformatf(
               "write burst of %0d beats at 'h%08h leaves 'h%08h to 'h%08h",
               b.len + 1,
               b.addr,
               store.write_low,
               store.write_high
               ));
        end
        write_q.push_back(b);
      end
      if (wvalid_i && wready_o) begin
        wbeat_t w;
        for (int k = 0; k < BeatBytes / 4; k++) if (wstrb_i[4*k+:4] != '0) store.write_words++;
        w.data = wdata_i;
        w.strb = wstrb_i;
        w.last = wlast_i;
        w.late = w_offered_late;
        wbeat_q.push_back(w);
      end

      // Mark the bursts open at the reset. A beat already on the bus must stay as it is.
      if (mute_i && !mute_q) begin
        foreach (write_q[i]) write_q[i].mute = 1'b1;
        if (write_q.size() == 0 && wbeat_q.size() != 0) store.note_unmatched_mute++;
      end

      // Apply data beats to their bursts
      while (write_q.size() != 0 && wbeat_q.size() != 0) begin
        wbeat_t w;
        longint unsigned address;
        logic [1:0] resp;
        w = wbeat_q.pop_front();
        address = beat_address(write_q[0], write_q[0].beat);
        resp = store.response(address, 1'b1);
        if (write_q[0].beat == 0) write_resp = 2'b00;
        if (write_q[0].mute && w.late && w.strb != '0) begin
          flag($sformatf(
               "beat %0d of a burst open at the network reset has strobes %04h",
               write_q[0].beat,
               w.strb
               ));
        end
        if (write_q[0].mute) store.muted_beats++;
        if (resp != 2'b00) write_resp = resp;
        else store.write_beat(address, 128'(w.data), 16'(w.strb));
        store.write_beats++;
        if (w.last !== (write_q[0].beat == write_q[0].len)) begin
          flag(
              $sformatf(
              "WLAST %0b on beat %0d of a burst of %0d", w.last, write_q[0].beat, write_q[0].len + 1
              ));
        end
        write_q[0].beat++;
        if (write_q[0].beat > write_q[0].len) begin
          bresp_t r;
          r.id   = write_q[0].id;
          r.resp = write_resp;
          if (store.write_latency > 0) begin
            r.due = write_q[0].accepted + store.write_latency;
            if (r.due <= store.cycle) r.due = store.cycle + 1;
          end else begin
            r.due = store.cycle + 1 + store.random(store.write_latency_max);
          end
          if (write_resp != 2'b00) store.write_errors++;
          bresp_q.push_back(r);
          bursts_closed++;
          void'(write_q.pop_front());
        end
      end

      // Present the oldest response once due
      if (!(bvalid_o && !bready_i)) begin
        if (bresp_q.size() != 0 && bresp_q[0].due <= store.cycle && !store.stall(
                store.b_stall
            )) begin
          bvalid_o <= 1'b1;
          bid_o <= bresp_q[0].id;
          bresp_o <= bresp_q[0].resp;
        end else begin
          bvalid_o <= 1'b0;
        end
      end

      store.writes_open = write_q.size() + (write_q.size() == 0 && wbeat_q.size() != 0);
      writes_open <= writes_open + (awvalid_i && awready_o) - (bvalid_o && bready_i);
      store.bursts_awaiting_response =
          int'(writes_open + (awvalid_i && awready_o) - (bvalid_o && bready_i));
      awready_o <= !store.stall(store.aw_stall);
      wready_o <= !store.stall(store.w_stall);
    end
  end

  // Identifiers seen first, which every later burst must repeat
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_id_seen <= 1'b0;
      write_id_seen <= 1'b0;
      read_id <= '0;
      write_id <= '0;
    end else begin
      if (arvalid_i && !read_id_seen) begin
        read_id_seen <= 1'b1;
        read_id <= arid_i;
      end
      if (awvalid_i && !write_id_seen) begin
        write_id_seen <= 1'b1;
        write_id <= awid_i;
      end
    end
  end

  // Valid low and known while in reset or out of it
  `CTM_ASSERT_ASYNC(ValidLowInReset_A, clk_i,
                    !check_i || rst_ni || (!arvalid_i && !awvalid_i && !wvalid_i))
  `CTM_ASSERT(ValidKnown_A, clk_i, rst_ni && check_i, !$isunknown({arvalid_i, awvalid_i, wvalid_i,
                                                                   rready_i, bready_i}))
  `CTM_ASSERT(ArKnown_A, clk_i, rst_ni && check_i,
              arvalid_i |-> !$isunknown({arid_i, araddr_i, arlen_i, arsize_i, arburst_i}))
  `CTM_ASSERT(AwKnown_A, clk_i, rst_ni && check_i,
              awvalid_i |-> !$isunknown({awid_i, awaddr_i, awlen_i, awsize_i, awburst_i}))
  `CTM_ASSERT(WKnown_A, clk_i, rst_ni && check_i, wvalid_i |-> !$isunknown({wstrb_i, wlast_i}))

  // Handshake stability
  `CTM_ASSERT(ArStable_A, clk_i, rst_ni && check_i,
              arvalid_i && !arready_o |=> arvalid_i && $stable
              ({arid_i, araddr_i, arlen_i, arsize_i, arburst_i}))
  `CTM_ASSERT(AwStable_A, clk_i, rst_ni && check_i,
              awvalid_i && !awready_o |=> awvalid_i && $stable
              ({awid_i, awaddr_i, awlen_i, awsize_i, awburst_i}))
  `CTM_ASSERT(WStable_A, clk_i, rst_ni && check_i, wvalid_i && !wready_o |=> wvalid_i && $stable
                                                   ({wdata_i, wstrb_i, wlast_i}))

  // Burst shape: INCR of full beats, at most MAX_BEATS long, never across 4 KB
  `CTM_ASSERT(ArBurst_A, clk_i, rst_ni && check_i,
              arvalid_i |-> arburst_i == BurstIncr && arsize_i == BeatSize && arlen_i < MAX_BEATS)
  `CTM_ASSERT(AwBurst_A, clk_i, rst_ni && check_i,
              awvalid_i |-> awburst_i == BurstIncr && awsize_i == BeatSize && awlen_i < MAX_BEATS)
  `CTM_ASSERT(ArAligned_A, clk_i, rst_ni && check_i, arvalid_i |-> araddr_i[BeatSize-1:0] == '0)
  `CTM_ASSERT(AwAligned_A, clk_i, rst_ni && check_i, awvalid_i |-> awaddr_i[BeatSize-1:0] == '0)
  `CTM_ASSERT(
      Ar4k_A, clk_i, rst_ni && check_i,
      arvalid_i |-> 13'(araddr_i[11:0]) + (13'(arlen_i) + 13'd1) * 13'(BeatBytes) <= 13'd4096)
  `CTM_ASSERT(
      Aw4k_A, clk_i, rst_ni && check_i,
      awvalid_i |-> 13'(awaddr_i[11:0]) + (13'(awlen_i) + 13'd1) * 13'(BeatBytes) <= 13'd4096)

  // A read burst stays inside its READ_BOUNDARY block, and the address valid drops between
  // requests
  `CTM_ASSERT(
      ArBoundary_A, clk_i, rst_ni && check_i,
      arvalid_i |-> 32'(araddr_i % READ_BOUNDARY) + (32'(arlen_i) + 1) * BeatBytes <= READ_BOUNDARY)
  `CTM_ASSERT(ArGap_A, clk_i, rst_ni && check_i, arvalid_i && arready_o |=> !arvalid_i)

  // Outstanding transfers, counted from the rise of the address valid
  `CTM_ASSERT(ReadsOpen_A, clk_i, rst_ni && check_i, reads_open + 32'(arvalid_i) <= MAX_READS)
  `CTM_ASSERT(WritesOpen_A, clk_i, rst_ni && check_i, writes_open + 32'(awvalid_i) <= MAX_WRITES)
  `CTM_ASSERT(ReadId_A, clk_i, rst_ni && check_i, arvalid_i && read_id_seen |-> arid_i == read_id)
  `CTM_ASSERT(WriteId_A, clk_i, rst_ni && check_i,
              awvalid_i && write_id_seen |-> awid_i == write_id)

  // The model keeps its own responses stable
  `CTM_ASSERT(RStable_A, clk_i, rst_ni, rvalid_o && !rready_i |=> rvalid_o && $stable
                                        ({rid_o, rdata_o, rresp_o, rlast_o}))
  `CTM_ASSERT(BStable_A, clk_i, rst_ni, bvalid_o && !bready_i |=> bvalid_o && $stable
                                        ({bid_o, bresp_o}))
endmodule
