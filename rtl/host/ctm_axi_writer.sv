// AXI4 response ring writer

`include "ctm_assert.svh"

module ctm_axi_writer
  import ctm_pkg::*;
(
    input logic net_clk_i,
    input logic rst_ni,
    input logic axi_rst_ni,
    input logic test_mode_i,

    // Response words from the egress
    input  logic  in_valid_i,
    input  word_t in_data_i,
    input  logic  in_last_i,
    output logic  in_ready_o,

    // Ring registers
    input  logic [AXI_ADDR_W-1:0] ring_base_i,
    input  logic [AXI_ADDR_W-1:0] ring_size_i,
    input  logic [AXI_ADDR_W-1:0] ring_rptr_i,
    input  logic                  ring_init_i,
    output logic [AXI_ADDR_W-1:0] ring_wptr_o,
    output logic                  full_o,

    // AXI4 write address
    output logic                  m_awvalid_o,
    input  logic                  m_awready_i,
    output logic [AXI_ADDR_W-1:0] m_awaddr_o,
    output logic [           7:0] m_awlen_o,
    output logic [           2:0] m_awsize_o,
    output logic [           1:0] m_awburst_o,
    output logic [  AXI_ID_W-1:0] m_awid_o,

    // AXI4 write data
    output logic                    m_wvalid_o,
    input  logic                    m_wready_i,
    output logic [  AXI_DATA_W-1:0] m_wdata_o,
    output logic [AXI_DATA_W/8-1:0] m_wstrb_o,
    output logic                    m_wlast_o,

    // AXI4 write response
    input  logic                m_bvalid_i,
    output logic                m_bready_o,
    input  logic [         1:0] m_bresp_i,
    input  logic [AXI_ID_W-1:0] m_bid_i,

    output logic packet_o,
    output logic error_o
);

  localparam int unsigned STRB_W = AXI_DATA_W / 8;
  localparam int unsigned BEAT_SHIFT = $clog2(STRB_W);
  localparam int unsigned WORD_W = $bits(word_t);
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned WORDS_PER_BEAT = AXI_DATA_W / WORD_W;
  localparam int unsigned WORD_IDX_W = $clog2(WORDS_PER_BEAT);
  localparam int unsigned RING_PTR_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int unsigned PAGE_BEAT_W = 12 - BEAT_SHIFT;
  localparam int unsigned RING_MIN_BEATS = 4;
  localparam int unsigned BUFFER_BEATS = 32;
  localparam int unsigned ROW_W = $clog2(BUFFER_BEATS);
  localparam int unsigned ROW_COUNT_W = ROW_W + 1;
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned BURST_LEN_W = $clog2(BURST_BEATS);
  localparam int unsigned QUEUE_BURSTS = 4;
  localparam int unsigned QUEUE_IDX_W = $clog2(QUEUE_BURSTS);
  localparam int unsigned QUEUE_COUNT_W = QUEUE_IDX_W + 1;
  localparam int unsigned MAX_OUTSTANDING = 8;
  localparam int unsigned PENDING_IDX_W = $clog2(MAX_OUTSTANDING);
  localparam int unsigned OUTSTANDING_W = PENDING_IDX_W + 1;
  localparam int unsigned CLOSE_IDLE = 16;
  localparam int unsigned EARLY_OUTSTANDING = MAX_OUTSTANDING / 2;
  localparam int unsigned IDLE_W = $clog2(CLOSE_IDLE);
  localparam int unsigned ALIVE_DELAY = 4;
  localparam int unsigned SETTLE_EDGES = 3;
  localparam logic [AXI_ADDR_W-1:0] BEAT_ADDR_STEP = STRB_W;
  localparam logic [AXI_ID_W-1:0] WRITE_ID = '0;
  localparam logic [2:0] SIZE_BEAT = 3'(BEAT_SHIFT);
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [BURST_LEN_W-1:0] len;
    logic [ROW_W-1:0]       row;
    logic                   has_end;
    logic [RING_PTR_W-1:0]  end_ptr;
  } burst_t;

  // Reset domains
  logic net_alive;
  logic axi_alive;
  logic net_alive_sync;
  logic axi_alive_sync;
  logic flush;

  // Packing, network side
  word_t [WORDS_PER_BEAT-1:0] pack_q;
  logic [WORD_IDX_W-1:0] pack_count_q;
  logic mid_response_q;
  logic mid_response_d;
  logic skip_q;
  logic discard;
  logic in_accept;
  logic take;
  logic beat_done;
  logic row_write_q;
  logic [ROW_W-1:0] row_write_addr_q;
  logic [WORD_IDX_W-1:0] row_last_word_q;

  // Ring geometry and allocation in beats
  logic [RING_PTR_W-1:0] size_last_q;
  logic [RING_PTR_W-1:0] rptr_q;
  logic [RING_PTR_W-1:0] alloc_ptr_q;
  logic [RING_PTR_W-1:0] alloc_next_q;
  logic [RING_PTR_W-1:0] restart_next;
  logic [AXI_ADDR_W-1:0] alloc_addr_q;
  logic [RING_PTR_W-1:0] restart_ptr;
  logic ring_room;
  logic ring_end;
  logic page_end;

  // Beat buffer
  logic [ROW_W-1:0] buffer_write_q;
  logic [ROW_COUNT_W-1:0] buffer_count_q;
  logic [BUFFER_BEATS-1:0][WORD_IDX_W-1:0] row_last_word;
  logic [AXI_DATA_W-1:0] buffer_read;
  logic buffer_room;

  // Burst being collected
  logic open_q;
  logic [AXI_ADDR_W-1:0] open_addr_q;
  logic [BURST_LEN_W-1:0] open_len_q;
  logic [ROW_W-1:0] open_row_q;
  logic open_has_end_q;
  logic [RING_PTR_W-1:0] open_end_q;
  logic tail_end_q;
  logic [IDLE_W-1:0] idle_q;
  burst_t appended;
  logic close_on_append;
  logic close_waiting;
  logic channel_light;
  logic queue_push;
  burst_t queue_in;

  // Closed bursts waiting for the address channel
  burst_t [QUEUE_BURSTS-1:0] queue_q;
  logic [QUEUE_COUNT_W-1:0] queue_write_q;
  logic [QUEUE_COUNT_W-1:0] queue_read_q;
  logic [QUEUE_COUNT_W-1:0] queue_count_q;
  logic queue_room;
  logic queue_waiting;
  logic light_sync;
  burst_t head;

  // Ring state seen by software
  logic [RING_PTR_W-1:0] wptr_q;
  logic stopped_q;
  logic packet_q;

  // Address and data channels
  logic issue;
  logic channel_busy;
  logic awvalid_q;
  logic [AXI_ADDR_W-1:0] awaddr_q;
  logic [BURST_LEN_W-1:0] awlen_q;
  logic w_active_q;
  logic [ROW_W-1:0] w_row_q;
  logic [BURST_LEN_W-1:0] w_left_q;
  logic [BURST_LEN_W-1:0] w_sent_q;
  logic void_q;
  logic void_now;
  logic w_load;
  logic w_free;
  logic wvalid_q;
  logic [AXI_DATA_W-1:0] wdata_q;
  logic [STRB_W-1:0] wstrb_q;
  logic wlast_q;
  logic [STRB_W-1:0] row_strobe;

  // Bursts waiting for their write response
  logic [MAX_OUTSTANDING-1:0] pending_live_q;
  logic [MAX_OUTSTANDING-1:0] pending_has_end_q;
  logic [MAX_OUTSTANDING-1:0][RING_PTR_W-1:0] pending_end_q;
  logic [PENDING_IDX_W-1:0] pending_head_q;
  logic [PENDING_IDX_W-1:0] pending_tail_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic b_accept;
  logic bvalid_q;
  logic berror_q;
  logic [RING_PTR_W-1:0] head_end;
  logic publish;
  logic fail_live;
  logic halted;
  logic error_q;

  // Channel events on their way to the network side
  logic [SETTLE_EDGES-1:0] settle_publish_q;
  logic [SETTLE_EDGES-1:0] settle_fail_q;
  logic [SETTLE_EDGES-1:0] settle_error_q;
  logic [SETTLE_EDGES-1:0] settle_issue_q;
  logic [SETTLE_EDGES-1:0] settle_free_q;
  logic [SETTLE_EDGES-1:0][RING_PTR_W-1:0] settle_end_q;
  logic settled_publish;
  logic settled_fail;
  logic settled_error;
  logic settled_issue;
  logic settled_free;
  logic unused_inputs;

  // Bring each side up after its reset, and tell the other side
  ctm_axi_alive #(
      .DELAY(ALIVE_DELAY)
  ) u_alive (
      .net_clk_i       (net_clk_i),
      .rst_ni          (rst_ni),
      .axi_rst_ni      (axi_rst_ni),
      .net_alive_o     (net_alive),
      .axi_alive_o     (axi_alive),
      .net_alive_sync_o(net_alive_sync),
      .axi_alive_sync_o(axi_alive_sync)
  );

  // Discard everything not yet published when the ring restarts or either side is down
  assign flush = ring_init_i || !net_alive || !axi_alive_sync;

  // Accept words while the beat has a ring slot and the buffer and queue have room. The ready
  // uses network flops only, because an AXI reset can assert at any time and the egress must see
  // the same handshake. Words taken before axi_alive_sync falls are discarded by the flush.
  assign queue_room = queue_count_q != QUEUE_COUNT_W'(QUEUE_BURSTS);
  assign buffer_room = buffer_count_q != ROW_COUNT_W'(BUFFER_BEATS);
  assign discard = flush || skip_q;
  assign in_ready_o = net_alive && !stopped_q &&
      (discard ? mid_response_q : (ring_room && buffer_room && queue_room));
  assign in_accept = in_valid_i && in_ready_o;
  assign take = in_accept && !discard;
  assign beat_done = take && (in_last_i || (pack_count_q == WORD_IDX_W'(WORDS_PER_BEAT - 1)));

  // Follow the response boundaries of the egress stream, dropped words included. A flush drops
  // the rest of the response in progress, up to its last word, and then refuses words.
  assign mid_response_d = in_accept ? !in_last_i : mid_response_q;

  always_ff @(posedge net_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_count_q     <= '0;
      mid_response_q   <= 1'b0;
      skip_q           <= 1'b0;
      row_write_q      <= 1'b0;
      row_write_addr_q <= '0;
      row_last_word_q  <= '0;
    end else begin
      mid_response_q   <= mid_response_d;
      skip_q           <= discard && mid_response_d;
      row_write_q      <= beat_done;
      row_write_addr_q <= buffer_write_q;
      row_last_word_q  <= pack_count_q;
      if (flush) begin
        pack_count_q <= '0;
      end else if (take) begin
        pack_count_q <= beat_done ? '0 : pack_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge net_clk_i) begin
    if (take) begin
      pack_q[pack_count_q] <= in_data_i;
    end
  end

  // Register the ring geometry. The size resets to the smallest ring rather than to 0, because
  // the restart slot of the first flush cycle after a reset is computed from it.
  always_ff @(posedge net_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_last_q <= RING_PTR_W'(RING_MIN_BEATS - 1);
      rptr_q      <= '0;
    end else begin
      size_last_q <= ring_size_i[AXI_ADDR_W-1:BEAT_SHIFT] - 1'b1;
      rptr_q      <= ring_rptr_i[AXI_ADDR_W-1:BEAT_SHIFT];
    end
  end

  // Allocate ring slots beat by beat, keeping the slot after the next one ready. One beat always
  // stays empty. A reset or a ring restart can take slot 1 as the next because a ring has at least
  // 4 beats, so an empty ring never reads as full.
  assign ring_room = alloc_next_q != rptr_q;
  assign ring_end = alloc_ptr_q == size_last_q;
  assign page_end = &alloc_addr_q[BEAT_SHIFT+:PAGE_BEAT_W];
  assign restart_ptr = ring_init_i ? '0 : wptr_q;
  assign restart_next = (wptr_q == size_last_q) ? '0 : wptr_q + 1'b1;

  always_ff @(posedge net_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q  <= '0;
      alloc_next_q <= RING_PTR_W'(1);
      alloc_addr_q <= '0;
    end else if (flush) begin
      alloc_ptr_q  <= restart_ptr;
      alloc_next_q <= ring_init_i ? RING_PTR_W'(1) : restart_next;
      alloc_addr_q <= ring_base_i + {restart_ptr, BEAT_SHIFT'(0)};
    end else if (beat_done) begin
      alloc_ptr_q  <= alloc_next_q;
      alloc_next_q <= (alloc_next_q == size_last_q) ? '0 : alloc_next_q + 1'b1;
      alloc_addr_q <= ring_end ? ring_base_i : alloc_addr_q + BEAT_ADDR_STEP;
    end
  end

  // Buffer the beats until their burst has gone out on W
  always_ff @(posedge net_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_write_q <= '0;
      buffer_count_q <= '0;
    end else if (flush) begin
      buffer_write_q <= '0;
      buffer_count_q <= '0;
    end else begin
      if (beat_done) begin
        buffer_write_q <= buffer_write_q + 1'b1;
      end
      buffer_count_q <= buffer_count_q + ROW_COUNT_W'(beat_done) - ROW_COUNT_W'(settled_free);
    end
  end

  // Hold the beats
  ctm_regfile #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUFFER_BEATS)
  ) u_buffer (
      .clk_i        (net_clk_i),
      .rst_ni       (rst_ni),
      .test_enable_i(test_mode_i),
      .write_i      (row_write_q),
      .write_addr_i (row_write_addr_q),
      .write_data_i (AXI_DATA_W'(pack_q)),
      .read_addr_i  (w_row_q),
      .read_data_o  (buffer_read)
  );

  always_ff @(posedge net_clk_i) begin
    if (row_write_q) begin
      row_last_word[row_write_addr_q] <= row_last_word_q;
    end
  end

  // Extend or start the open burst with each finished beat
  always_comb begin
    appended.addr    = open_q ? open_addr_q : alloc_addr_q;
    appended.len     = open_q ? open_len_q + 1'b1 : '0;
    appended.row     = open_q ? open_row_q : buffer_write_q;
    appended.has_end = (open_q && open_has_end_q) || in_last_i;
    appended.end_ptr = in_last_i ? alloc_next_q : open_end_q;
  end

  // Close at 16 beats, the ring end and a 4 KB boundary as the beat joins. Close an open burst
  // when the ring is full, because the responses in it can only be published once it has been
  // written. Close it after a response end with no word behind it, or after the idle interval,
  // only while fewer than four bursts are outstanding and none waits, both as the network half
  // sees them. Under load the burst keeps gathering instead, so gaps between responses do not fill
  // the eight slots with short bursts.
  assign close_on_append = (appended.len == BURST_LEN_W'(BURST_BEATS - 1)) || ring_end || page_end;
  assign channel_light = (queue_count_q == '0) && light_sync;
  assign close_waiting = open_q && !beat_done && queue_room &&
      ((channel_light && !in_valid_i && (tail_end_q || (idle_q == IDLE_W'(CLOSE_IDLE - 1)))) ||
       !ring_room);
  assign queue_push = (beat_done && close_on_append) || close_waiting;

  always_comb begin
    queue_in = appended;
    if (!beat_done) begin
      queue_in.addr    = open_addr_q;
      queue_in.len     = open_len_q;
      queue_in.row     = open_row_q;
      queue_in.has_end = open_has_end_q;
      queue_in.end_ptr = open_end_q;
    end
  end

  always_ff @(posedge net_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= 1'b0;
      tail_end_q <= 1'b0;
      idle_q     <= '0;
    end else begin
      if (in_valid_i) begin
        idle_q <= '0;
      end else if (idle_q != IDLE_W'(CLOSE_IDLE - 1)) begin
        idle_q <= idle_q + 1'b1;
      end

      if (flush) begin
        open_q     <= 1'b0;
        tail_end_q <= 1'b0;
      end else if (beat_done) begin
        open_q     <= !close_on_append;
        tail_end_q <= in_last_i && !close_on_append;
      end else if (close_waiting) begin
        open_q     <= 1'b0;
        tail_end_q <= 1'b0;
      end else if (in_valid_i) begin
        tail_end_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge net_clk_i) begin
    if (beat_done) begin
      open_addr_q    <= appended.addr;
      open_len_q     <= appended.len;
      open_row_q     <= appended.row;
      open_has_end_q <= appended.has_end;
      open_end_q     <= appended.end_ptr;
    end
  end

  // Sample the outstanding count through a synchronizer, because it is reset by axi_rst_ni
  ctm_sync u_light_sync (
      .clk_i (net_clk_i),
      .rst_ni(rst_ni),
      .d_i   (outstanding_q < OUTSTANDING_W'(EARLY_OUTSTANDING)),
      .q_o   (light_sync)
  );

  // Queue closed bursts. The count follows the issues only once they have settled, so the input
  // ready never depends on a channel flop. The pointers carry a wrap bit for the channel's view.
  assign head = queue_q[queue_read_q[QUEUE_IDX_W-1:0]];
  assign queue_waiting = queue_write_q != queue_read_q;

  always_ff @(posedge net_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else if (flush) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (issue) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      queue_count_q <= queue_count_q + QUEUE_COUNT_W'(queue_push) - QUEUE_COUNT_W'(settled_issue);
    end
  end

  always_ff @(posedge net_clk_i) begin
    if (queue_push) begin
      queue_q[queue_write_q[QUEUE_IDX_W-1:0]] <= queue_in;
    end
  end

  // Offer the next burst once the previous one has finished on both channels
  assign channel_busy = awvalid_q || w_active_q || wvalid_q;
  assign issue = queue_waiting && !channel_busy &&
      (outstanding_q < OUTSTANDING_W'(MAX_OUTSTANDING)) && axi_alive && net_alive_sync &&
      !ring_init_i && !stopped_q;

  // A burst already offered must still send all its beats. After a ring restart or a network
  // reset its rows may be refilled, so the remaining beats go out with no strobe set.
  assign void_now = void_q || ring_init_i || !net_alive_sync;
  assign w_load = w_active_q && (!wvalid_q || m_wready_i);
  assign w_free = w_load && !void_now;

  always_comb begin
    row_strobe = '0;
    for (int i = 0; i < WORDS_PER_BEAT; i++) begin
      if (WORD_IDX_W'(i) <= row_last_word[w_row_q]) begin
        row_strobe[i*WORD_BYTES+:WORD_BYTES] = '1;
      end
    end
  end

  always_ff @(posedge net_clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      awvalid_q  <= 1'b0;
      awaddr_q   <= '0;
      awlen_q    <= '0;
      w_active_q <= 1'b0;
      w_row_q    <= '0;
      w_left_q   <= '0;
      w_sent_q   <= '0;
      void_q     <= 1'b0;
      wvalid_q   <= 1'b0;
      wlast_q    <= 1'b0;
    end else begin
      if (issue) begin
        awvalid_q <= 1'b1;
        awaddr_q  <= head.addr;
        awlen_q   <= head.len;
      end else if (m_awready_i) begin
        awvalid_q <= 1'b0;
      end

      if (issue) begin
        w_active_q <= 1'b1;
        w_row_q    <= head.row;
        w_left_q   <= head.len;
        void_q     <= 1'b0;
      end else begin
        void_q <= void_now;
        if (w_load) begin
          w_active_q <= w_left_q != '0;
          w_row_q    <= w_row_q + 1'b1;
          w_left_q   <= w_left_q - 1'b1;
        end
      end

      if (w_load) begin
        wvalid_q <= 1'b1;
        wlast_q  <= w_left_q == '0;
      end else if (m_wready_i) begin
        wvalid_q <= 1'b0;
      end

      if (issue) begin
        w_sent_q <= '0;
      end else if (m_wvalid_o && m_wready_i) begin
        w_sent_q <= w_sent_q + 1'b1;
      end
    end
  end

  always_ff @(posedge net_clk_i) begin
    if (w_load) begin
      wdata_q <= buffer_read;
      wstrb_q <= void_now ? '0 : row_strobe;
    end
  end

  assign m_awvalid_o = awvalid_q;
  assign m_awaddr_o = awaddr_q;
  assign m_awlen_o = 8'(awlen_q);
  assign m_awsize_o = SIZE_BEAT;
  assign m_awburst_o = BURST_INCR;
  assign m_awid_o = WRITE_ID;
  assign m_wvalid_o = wvalid_q;
  assign m_wdata_o = wdata_q;
  assign m_wstrb_o = wstrb_q;
  assign m_wlast_o = wlast_q;

  // Register each write response
  assign m_bready_o = axi_alive;
  assign b_accept = m_bvalid_i && m_bready_o;

  always_ff @(posedge net_clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      bvalid_q <= 1'b0;
      berror_q <= 1'b0;
    end else begin
      bvalid_q <= b_accept;
      berror_q <= m_bresp_i[1];
    end
  end

  // Keep the ring end of each burst in flight. Bursts of an old ring publish nothing.
  always_ff @(posedge net_clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      pending_live_q <= '0;
      pending_head_q <= '0;
      pending_tail_q <= '0;
      outstanding_q  <= '0;
    end else begin
      if (issue) begin
        pending_live_q[pending_tail_q] <= 1'b1;
        pending_tail_q <= pending_tail_q + 1'b1;
      end
      if (bvalid_q) begin
        pending_head_q <= pending_head_q + 1'b1;
      end
      outstanding_q <= outstanding_q + OUTSTANDING_W'(issue) - OUTSTANDING_W'(bvalid_q);
      if (ring_init_i || !net_alive_sync) begin
        pending_live_q <= '0;
      end
    end
  end

  always_ff @(posedge net_clk_i) begin
    if (issue) begin
      pending_has_end_q[pending_tail_q] <= head.has_end;
      pending_end_q[pending_tail_q]     <= head.end_ptr;
    end
  end

  // Publish in ring order on OKAY, and stop the ring on an error. A failure still settling holds
  // back the publishes behind it.
  assign halted = stopped_q || (|settle_fail_q);
  assign head_end = pending_end_q[pending_head_q];
  assign publish = bvalid_q && !berror_q && pending_live_q[pending_head_q] &&
      pending_has_end_q[pending_head_q] && !halted && !ring_init_i && net_alive_sync;
  assign fail_live = bvalid_q && berror_q && pending_live_q[pending_head_q] && !ring_init_i &&
      net_alive_sync;

  // Settle the channel events before the network side uses them. An axi_rst_ni that asserts at
  // the capture edge can tear the captured pointer, and it shows in axi_alive_sync by the third
  // edge, so an event is applied at that edge only while axi_alive_sync is high. These stages are
  // cleared by the flush, so they are plain flops rather than a synchronizer.
  always_ff @(posedge net_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_publish_q <= '0;
      settle_fail_q    <= '0;
      settle_error_q   <= '0;
      settle_issue_q   <= '0;
      settle_free_q    <= '0;
    end else begin
      settle_error_q <= {settle_error_q[SETTLE_EDGES-2:0], bvalid_q && berror_q};
      if (flush) begin
        settle_publish_q <= '0;
        settle_fail_q    <= '0;
        settle_issue_q   <= '0;
        settle_free_q    <= '0;
      end else begin
        settle_publish_q <= {settle_publish_q[SETTLE_EDGES-2:0], publish};
        settle_fail_q    <= {settle_fail_q[SETTLE_EDGES-2:0], fail_live};
        settle_issue_q   <= {settle_issue_q[SETTLE_EDGES-2:0], issue};
        settle_free_q    <= {settle_free_q[SETTLE_EDGES-2:0], w_free};
      end
    end
  end

  always_ff @(posedge net_clk_i) begin
    settle_end_q[0] <= head_end;
    settle_end_q[SETTLE_EDGES-1:1] <= settle_end_q[SETTLE_EDGES-2:0];
  end

  assign settled_publish = settle_publish_q[SETTLE_EDGES-1] && axi_alive_sync;
  assign settled_fail = settle_fail_q[SETTLE_EDGES-1] && axi_alive_sync;
  assign settled_error = settle_error_q[SETTLE_EDGES-1] && axi_alive_sync;
  assign settled_issue = settle_issue_q[SETTLE_EDGES-1];
  assign settled_free = settle_free_q[SETTLE_EDGES-1];

  // Keep the write pointer and the stop on the network side, so an interconnect reset leaves them
  always_ff @(posedge net_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q    <= '0;
      stopped_q <= 1'b0;
      packet_q  <= 1'b0;
      error_q   <= 1'b0;
    end else begin
      packet_q <= 1'b0;
      error_q  <= settled_error;
      if (ring_init_i || !net_alive) begin
        wptr_q    <= '0;
        stopped_q <= 1'b0;
      end else begin
        if (settled_publish) begin
          wptr_q   <= settle_end_q[SETTLE_EDGES-1];
          packet_q <= 1'b1;
        end
        if (settled_fail) begin
          stopped_q <= 1'b1;
        end
      end
    end
  end

  assign ring_wptr_o = {wptr_q, BEAT_SHIFT'(0)};
  assign full_o = !ring_room;
  assign packet_o = packet_q;
  assign error_o = error_q;

  // One ID, beat-aligned ring registers
  assign unused_inputs = ^{m_bid_i, m_bresp_i[0], ring_base_i[BEAT_SHIFT-1:0],
                           ring_size_i[BEAT_SHIFT-1:0], ring_rptr_i[BEAT_SHIFT-1:0]};

  // Check the address and data channels
  `CTM_ASSERT(aw_held, net_clk_i, axi_rst_ni,
              m_awvalid_o && !m_awready_i |=> m_awvalid_o && $stable({m_awaddr_o, m_awlen_o}))
  `CTM_ASSERT(w_held, net_clk_i, axi_rst_ni, m_wvalid_o && !m_wready_i |=> m_wvalid_o && $stable
                                             ({m_wdata_o, m_wstrb_o, m_wlast_o}))
  `CTM_ASSERT(w_last_on_last_beat, net_clk_i, axi_rst_ni,
              m_wvalid_o |-> m_wlast_o == (w_sent_q == awlen_q))
  `CTM_ASSERT(aw_aligned, net_clk_i, axi_rst_ni, m_awvalid_o |-> m_awaddr_o[BEAT_SHIFT-1:0] == '0)
  `CTM_ASSERT(
      aw_within_4k, net_clk_i, axi_rst_ni,
      m_awvalid_o |-> {1'b0, m_awaddr_o[11:0]} + {m_awlen_o + 1'b1, BEAT_SHIFT'(0)} <= 13'h1000)
  `CTM_ASSERT(
      aw_within_ring, net_clk_i, axi_rst_ni,
      m_awvalid_o && !void_now |-> m_awaddr_o >= ring_base_i && ({1'b0, m_awaddr_o - ring_base_i} + (AXI_ADDR_W + 1)'({m_awlen_o + 1'b1, BEAT_SHIFT'(0)}) <= {1'b0, ring_size_i}))
  `CTM_ASSERT(w_strobe_from_low, net_clk_i, axi_rst_ni,
              m_wvalid_o |-> (m_wstrb_o & (m_wstrb_o + 1'b1)) == '0)
  `CTM_ASSERT(w_only_in_burst, net_clk_i, axi_rst_ni, w_load |-> w_active_q)
  `CTM_ASSERT_ASYNC(axi_idle_in_reset, net_clk_i,
                    !axi_rst_ni |-> !m_awvalid_o && !m_wvalid_o && !m_bready_o)

  // Check the outstanding count and the response channel
  `CTM_ASSERT(outstanding_in_range, net_clk_i, axi_rst_ni,
              outstanding_q <= OUTSTANDING_W'(MAX_OUTSTANDING))
  `CTM_ASSERT(b_expected, net_clk_i, axi_rst_ni,
              b_accept |-> outstanding_q > OUTSTANDING_W'(bvalid_q))
  `CTM_ASSERT(b_own_id, net_clk_i, axi_rst_ni, m_bvalid_i |-> m_bid_i == WRITE_ID)

`ifndef SYNTHESIS
  // Track the buffer's response boundaries and the pointer moves for the checks
  logic buffer_mid_q;
  logic wptr_moves;

  assign wptr_moves = settled_publish && !ring_init_i && net_alive;

  always_ff @(posedge net_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_mid_q <= 1'b0;
    end else if (flush) begin
      buffer_mid_q <= 1'b0;
    end else if (take) begin
      buffer_mid_q <= !in_last_i;
    end
  end
`endif

  // Check the buffer, the burst queue and the ring
  `CTM_ASSERT(next_slot_follows, net_clk_i, rst_ni,
              !flush |-> alloc_next_q == ((alloc_ptr_q == size_last_q) ? '0 : alloc_ptr_q + 1'b1))
  `CTM_ASSERT(in_held, net_clk_i, rst_ni, in_valid_i && !in_ready_o |=> in_valid_i && $stable
                                          ({in_data_i, in_last_i}))
  `CTM_ASSERT(buffer_in_range, net_clk_i, rst_ni, buffer_count_q <= ROW_COUNT_W'(BUFFER_BEATS))
  `CTM_ASSERT(buffer_no_underflow, net_clk_i, rst_ni,
              settled_free && !flush |-> buffer_count_q != '0)
  `CTM_ASSERT(queue_in_range, net_clk_i, rst_ni, queue_count_q <= QUEUE_COUNT_W'(QUEUE_BURSTS))
  `CTM_ASSERT(queue_waiting_counted, net_clk_i, rst_ni,
              queue_write_q - queue_read_q <= queue_count_q)
  `CTM_ASSERT(queue_no_overflow, net_clk_i, rst_ni, queue_push |-> queue_room)
  `CTM_ASSERT(open_burst_short, net_clk_i, rst_ni,
              open_q |-> open_len_q < BURST_LEN_W'(BURST_BEATS - 1))
  `CTM_ASSERT(no_input_when_full, net_clk_i, rst_ni, full_o && !discard |-> !in_ready_o)
  `CTM_ASSERT(full_only_with_data, net_clk_i, rst_ni, full_o |-> alloc_ptr_q != rptr_q)
  `CTM_ASSERT_ASYNC(not_full_in_reset, net_clk_i, !rst_ni |-> !full_o)
  `CTM_ASSERT(no_input_when_stopped, net_clk_i, rst_ni, stopped_q |-> !in_ready_o)
  `CTM_ASSERT_ASYNC(no_input_in_reset, net_clk_i, !rst_ni |-> !in_ready_o)
  `CTM_ASSERT(axi_down_drops_input, net_clk_i, rst_ni,
              !axi_alive_sync && in_accept |-> !take && mid_response_q)
  `CTM_ASSERT(flush_word_not_buffered, net_clk_i, rst_ni,
              flush && in_accept |-> !take ##1 !row_write_q)
  `CTM_ASSERT(buffer_starts_at_first_word, net_clk_i, rst_ni,
              take && !buffer_mid_q |-> !mid_response_q && hdr_ok(in_data_i))

  // Check that RING_WPTR moves only to a response end captured with the AXI side up at the
  // capture edge and the edge after it, and never once the AXI side has been seen down
  `CTM_ASSERT(wptr_from_publish, net_clk_i, rst_ni,
              wptr_moves |-> $past(publish && axi_alive, SETTLE_EDGES) && $past(axi_alive, 2))
  `CTM_ASSERT(wptr_to_published_end, net_clk_i, rst_ni,
              wptr_moves |-> settle_end_q[SETTLE_EDGES-1] == $past(head_end, SETTLE_EDGES))
  `CTM_ASSERT(wptr_still_while_axi_down, net_clk_i, rst_ni,
              !$past(axi_alive, SETTLE_EDGES - 1) && !ring_init_i && net_alive |=> $stable(wptr_q))
  `CTM_ASSERT(stop_still_while_axi_down, net_clk_i, rst_ni,
              !axi_alive_sync && !ring_init_i && net_alive |=> $stable(stopped_q))

endmodule
