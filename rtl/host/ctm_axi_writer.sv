// AXI4 response ring writer

`include "ctm_assert.svh"

module ctm_axi_writer
  import ctm_pkg::*;
(
    input logic net_clk_i,
    input logic rst_ni,
    input logic axi_rst_ni,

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
  localparam int unsigned WORD_BYTES = $bits(word_t) / 8;
  localparam int unsigned WORDS_PER_BEAT = AXI_DATA_W / $bits(word_t);
  localparam int unsigned WORD_IDX_W = $clog2(WORDS_PER_BEAT);
  localparam int unsigned RING_PTR_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int unsigned BEAT_QUEUE = 4;
  localparam int unsigned BEAT_IDX_W = $clog2(BEAT_QUEUE);
  localparam int unsigned BEAT_COUNT_W = BEAT_IDX_W + 1;
  localparam int unsigned MAX_OUTSTANDING = 8;
  localparam int unsigned PENDING_IDX_W = $clog2(MAX_OUTSTANDING);
  localparam int unsigned OUTSTANDING_W = PENDING_IDX_W + 1;
  localparam int unsigned ALIVE_DELAY = 4;
  localparam logic [AXI_ID_W-1:0] WRITE_ID = '0;
  localparam logic [2:0] SIZE_BEAT = 3'(BEAT_SHIFT);
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [WORD_IDX_W-1:0] last_word;
    logic                  first;
    logic                  last;
  } beat_t;

  // Reset domains
  logic net_alive;
  logic axi_alive;
  logic net_alive_sync;
  logic axi_alive_sync;

  // Packing, network side
  word_t [WORDS_PER_BEAT-2:0] pack_q;
  logic [WORD_IDX_W-1:0] pack_count_q;
  logic pack_first_q;
  logic in_accept;
  logic beat_push;
  beat_t push_beat;

  // Beat queue, written by the network side and read by the AXI side
  beat_t [BEAT_QUEUE-1:0] queue_q;
  logic [BEAT_IDX_W-1:0] queue_write_q;
  logic [BEAT_IDX_W-1:0] queue_read_q;
  logic [BEAT_COUNT_W-1:0] queue_count_q;
  logic queue_valid;
  beat_t head;
  logic beat_pop;

  // Ring pointers in beats
  logic [RING_PTR_W-1:0] size_last_q;
  logic [RING_PTR_W-1:0] rptr_q;
  logic [RING_PTR_W-1:0] issue_ptr_q;
  logic [RING_PTR_W-1:0] issue_next_q;
  logic [RING_PTR_W-1:0] issue_next_d;
  logic [RING_PTR_W-1:0] wptr_q;
  logic [RING_PTR_W-1:0] wptr_next;
  logic full;
  logic resync_q;
  logic drop;
  logic issue;

  // Address and data channels
  logic awvalid_q;
  logic [AXI_ADDR_W-1:0] awaddr_q;
  logic wvalid_q;
  logic [AXI_DATA_W-1:0] wdata_q;
  logic [STRB_W-1:0] wstrb_q;
  logic [STRB_W-1:0] head_strobe;

  // Writes waiting for their response
  logic [MAX_OUTSTANDING-1:0] pending_last_q;
  logic [MAX_OUTSTANDING-1:0][RING_PTR_W-1:0] pending_end_q;
  logic [PENDING_IDX_W-1:0] pending_head_q;
  logic [PENDING_IDX_W-1:0] pending_tail_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic b_accept;
  logic publish;
  logic bvalid_q;
  logic berror_q;
  logic packet_q;
  logic error_q;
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

  // Accept words while a beat can be queued and the ring has room
  assign in_ready_o = net_alive && axi_alive && axi_alive_sync &&
      (queue_count_q != BEAT_COUNT_W'(BEAT_QUEUE)) && !full;
  assign in_accept = in_valid_i && in_ready_o;
  assign beat_push = in_accept && (in_last_i || (pack_count_q == WORD_IDX_W'(WORDS_PER_BEAT - 1)));

  // Fill a beat from the low word upward
  always_comb begin
    push_beat.data = '0;
    for (int i = 0; i < WORDS_PER_BEAT - 1; i++) begin
      if (WORD_IDX_W'(i) < pack_count_q) begin
        push_beat.data[i*$bits(word_t)+:$bits(word_t)] = pack_q[i];
      end
    end
    push_beat.data[pack_count_q*$bits(word_t)+:$bits(word_t)] = in_data_i;
    push_beat.last_word = pack_count_q;
    push_beat.first = pack_first_q;
    push_beat.last = in_last_i;
  end

  always_ff @(posedge net_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_count_q <= '0;
      pack_first_q <= 1'b1;
    end else if (in_accept) begin
      if (beat_push) begin
        pack_count_q <= '0;
        pack_first_q <= in_last_i;
      end else begin
        pack_count_q <= pack_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge net_clk_i) begin
    if (in_accept && !beat_push) begin
      pack_q[pack_count_q] <= in_data_i;
    end
  end

  // Queue whole beats
  assign queue_valid = queue_count_q != '0;
  assign head = queue_q[queue_read_q];

  always_ff @(posedge net_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (beat_push) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (beat_pop) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      queue_count_q <= queue_count_q + BEAT_COUNT_W'(beat_push) - BEAT_COUNT_W'(beat_pop);
    end
  end

  always_ff @(posedge net_clk_i) begin
    if (beat_push) begin
      queue_q[queue_write_q] <= push_beat;
    end
  end

  // Register the ring geometry
  always_ff @(posedge net_clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      size_last_q <= '0;
      rptr_q      <= '0;
    end else begin
      size_last_q <= ring_size_i[AXI_ADDR_W-1:BEAT_SHIFT] - 1'b1;
      rptr_q      <= ring_rptr_i[AXI_ADDR_W-1:BEAT_SHIFT];
    end
  end

  // Issue a beat when the ring has room and both channels are free. After a reset of the AXI
  // side or a ring restart, beats are dropped up to the next packet start, because the start of
  // the packet they belong to went to the old ring state.
  assign full = issue_next_q == rptr_q;
  assign drop = queue_valid && resync_q && !head.first && axi_alive && net_alive_sync;
  assign issue = queue_valid && !(resync_q && !head.first) && !awvalid_q && !wvalid_q &&
      (outstanding_q < OUTSTANDING_W'(MAX_OUTSTANDING)) && !full && axi_alive && net_alive_sync &&
      !ring_init_i;
  assign beat_pop = issue || drop;
  assign issue_next_d = (issue_next_q == size_last_q) ? '0 : issue_next_q + 1'b1;
  assign wptr_next = (wptr_q == size_last_q) ? '0 : wptr_q + 1'b1;

  always_ff @(posedge net_clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      issue_ptr_q  <= '0;
      issue_next_q <= RING_PTR_W'(1);
      resync_q     <= 1'b1;
    end else begin
      // Restart the ring at 0 after a ring write or a network reset, and after an interconnect
      // reset at the last published packet, whose pointer the network side keeps
      if (ring_init_i || !net_alive_sync) begin
        issue_ptr_q  <= '0;
        issue_next_q <= RING_PTR_W'(1);
      end else if (!axi_alive) begin
        issue_ptr_q  <= wptr_q;
        issue_next_q <= wptr_next;
      end else if (issue) begin
        issue_ptr_q  <= issue_next_q;
        issue_next_q <= issue_next_d;
      end

      if (ring_init_i) begin
        resync_q <= 1'b1;
      end else if (queue_valid && head.first && axi_alive) begin
        resync_q <= 1'b0;
      end
    end
  end

  // Strobe the words of the beat
  always_comb begin
    head_strobe = '0;
    for (int i = 0; i < WORDS_PER_BEAT; i++) begin
      if (WORD_IDX_W'(i) <= head.last_word) begin
        head_strobe[i*WORD_BYTES+:WORD_BYTES] = '1;
      end
    end
  end

  // Drive the address and data channels from registers, one beat per burst
  always_ff @(posedge net_clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      awvalid_q <= 1'b0;
      awaddr_q  <= '0;
      wvalid_q  <= 1'b0;
    end else begin
      if (issue) begin
        awvalid_q <= 1'b1;
        awaddr_q  <= ring_base_i + {issue_ptr_q, BEAT_SHIFT'(0)};
      end else if (m_awready_i) begin
        awvalid_q <= 1'b0;
      end
      if (issue) begin
        wvalid_q <= 1'b1;
      end else if (m_wready_i) begin
        wvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge net_clk_i) begin
    if (issue) begin
      wdata_q <= head.data;
      wstrb_q <= head_strobe;
    end
  end

  assign m_awvalid_o = awvalid_q;
  assign m_awaddr_o = awaddr_q;
  assign m_awlen_o = '0;
  assign m_awsize_o = SIZE_BEAT;
  assign m_awburst_o = BURST_INCR;
  assign m_awid_o = WRITE_ID;
  assign m_wvalid_o = wvalid_q;
  assign m_wdata_o = wdata_q;
  assign m_wstrb_o = wstrb_q;
  assign m_wlast_o = 1'b1;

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

  // Keep the ring end of each write in flight, marked where a packet ends
  always_ff @(posedge net_clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      pending_last_q <= '0;
      pending_head_q <= '0;
      pending_tail_q <= '0;
      outstanding_q  <= '0;
    end else begin
      if (issue) begin
        pending_last_q[pending_tail_q] <= head.last;
        pending_tail_q <= pending_tail_q + 1'b1;
      end
      if (bvalid_q) begin
        pending_head_q <= pending_head_q + 1'b1;
      end
      outstanding_q <= outstanding_q + OUTSTANDING_W'(issue) - OUTSTANDING_W'(bvalid_q);

      // Writes to the old ring publish nothing
      if (ring_init_i || !net_alive_sync) begin
        pending_last_q <= '0;
      end
    end
  end

  always_ff @(posedge net_clk_i) begin
    if (issue) begin
      pending_end_q[pending_tail_q] <= issue_next_q;
    end
  end

  // Publish a packet once the response of its last beat is back
  assign publish = bvalid_q && pending_last_q[pending_head_q] && !ring_init_i && net_alive_sync;

  always_ff @(posedge net_clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      error_q <= 1'b0;
    end else begin
      error_q <= bvalid_q && berror_q;
    end
  end

  // Keep the write pointer on the network side, so an interconnect reset leaves it in place
  always_ff @(posedge net_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q   <= '0;
      packet_q <= 1'b0;
    end else begin
      packet_q <= 1'b0;
      if (ring_init_i) begin
        wptr_q <= '0;
      end else if (publish && net_alive && axi_alive_sync) begin
        wptr_q   <= pending_end_q[pending_head_q];
        packet_q <= 1'b1;
      end
    end
  end

  assign ring_wptr_o = {wptr_q, BEAT_SHIFT'(0)};
  assign full_o = full;
  assign packet_o = packet_q;
  assign error_o = error_q;

  // One ID, beat-aligned ring registers
  assign unused_inputs = ^{m_bid_i, m_bresp_i[0], ring_base_i[BEAT_SHIFT-1:0],
                           ring_size_i[BEAT_SHIFT-1:0], ring_rptr_i[BEAT_SHIFT-1:0]};

  // Check the address and data channels
  `CTM_ASSERT(aw_held, net_clk_i, axi_rst_ni,
              m_awvalid_o && !m_awready_i |=> m_awvalid_o && $stable(m_awaddr_o))
  `CTM_ASSERT(w_held, net_clk_i, axi_rst_ni, m_wvalid_o && !m_wready_i |=> m_wvalid_o && $stable
                                             ({m_wdata_o, m_wstrb_o}))
  `CTM_ASSERT(aw_aligned, net_clk_i, axi_rst_ni, m_awvalid_o |-> m_awaddr_o[BEAT_SHIFT-1:0] == '0)
  `CTM_ASSERT(w_strobe_from_low, net_clk_i, axi_rst_ni,
              m_wvalid_o |-> m_wstrb_o[0] && ((m_wstrb_o & (m_wstrb_o + 1'b1)) == '0))
  `CTM_ASSERT_ASYNC(axi_idle_in_reset, net_clk_i,
                    !axi_rst_ni |-> !m_awvalid_o && !m_wvalid_o && !m_bready_o)

  // Check the outstanding count and the response channel
  `CTM_ASSERT(outstanding_in_range, net_clk_i, axi_rst_ni,
              outstanding_q <= OUTSTANDING_W'(MAX_OUTSTANDING))
  `CTM_ASSERT(b_expected, net_clk_i, axi_rst_ni,
              b_accept |-> outstanding_q > OUTSTANDING_W'(bvalid_q))
  `CTM_ASSERT(b_own_id, net_clk_i, axi_rst_ni, m_bvalid_i |-> m_bid_i == WRITE_ID)

  // Check the queue and the ring
  `CTM_ASSERT(in_held, net_clk_i, rst_ni, in_valid_i && !in_ready_o |=> in_valid_i && $stable
                                          ({in_data_i, in_last_i}))
  `CTM_ASSERT(queue_no_overflow, net_clk_i, rst_ni,
              beat_push |-> queue_count_q < BEAT_COUNT_W'(BEAT_QUEUE) || beat_pop)
  `CTM_ASSERT(queue_in_range, net_clk_i, rst_ni, queue_count_q <= BEAT_COUNT_W'(BEAT_QUEUE))
  `CTM_ASSERT(no_issue_when_full, net_clk_i, axi_rst_ni, issue |-> issue_next_q != rptr_q)
  `CTM_ASSERT(no_input_when_full, net_clk_i, rst_ni, full_o |-> !in_ready_o)
  `CTM_ASSERT_ASYNC(no_input_in_reset, net_clk_i, !rst_ni || !axi_rst_ni |-> !in_ready_o)

endmodule
