// AXI4 descriptor reader

`include "ctm_assert.svh"

module ctm_axi_reader
  import ctm_pkg::*;
(
    input logic net_clk_i,
    input logic rst_ni,
    input logic axi_rst_ni,

    // Descriptors
    input  logic       desc_valid_i,
    input  host_desc_t desc_i,
    output logic       desc_ready_o,

    // AXI4 read address
    output logic                  m_arvalid_o,
    input  logic                  m_arready_i,
    output logic [AXI_ADDR_W-1:0] m_araddr_o,
    output logic [           7:0] m_arlen_o,
    output logic [           2:0] m_arsize_o,
    output logic [           1:0] m_arburst_o,
    output logic [  AXI_ID_W-1:0] m_arid_o,

    // AXI4 read data
    input  logic                  m_rvalid_i,
    output logic                  m_rready_o,
    input  logic [AXI_DATA_W-1:0] m_rdata_i,
    input  logic [           1:0] m_rresp_i,
    input  logic                  m_rlast_i,
    input  logic [  AXI_ID_W-1:0] m_rid_i,

    // Word stream to the framer
    output logic  out_valid_o,
    output word_t out_data_o,
    input  logic  out_ready_i,
    output logic  out_cut_o,

    output logic done_o,
    output logic error_o,
    output logic busy_o
);

  localparam int unsigned BEAT_SHIFT = $clog2(AXI_DATA_W / 8);
  localparam int unsigned WORDS_PER_BEAT = AXI_DATA_W / $bits(word_t);
  localparam int unsigned GEAR_COUNT_W = $clog2(WORDS_PER_BEAT + 1);
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned BURST_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned OFFSET_W = $clog2(BURST_BEATS);
  localparam int unsigned PAGE_SHIFT = BEAT_SHIFT + OFFSET_W;
  localparam int unsigned PAGE_W = AXI_ADDR_W - PAGE_SHIFT;
  localparam int unsigned BEATS_W = DESC_LEN_W - BEAT_SHIFT;
  localparam int unsigned MAX_OUTSTANDING = 8;
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned BUFFER_BEATS = 256;
  localparam int unsigned BUFFER_ADDR_W = $clog2(BUFFER_BEATS);
  localparam int unsigned PTR_W = BUFFER_ADDR_W + 1;
  localparam int unsigned ALIVE_DELAY = 4;
  localparam logic [AXI_ID_W-1:0] READ_ID = '0;
  localparam logic [2:0] SIZE_BEAT = 3'(BEAT_SHIFT);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [PTR_W-1:0] ROOM_LIMIT = PTR_W'(BUFFER_BEATS - BURST_BEATS);

  typedef enum logic {
    NET_IDLE,
    NET_RUN
  } net_state_e;

  // Reset domains
  logic net_alive;
  logic axi_alive;
  logic net_alive_sync;
  logic axi_alive_sync;
  logic desc_ready_q;

  // Burst planning, AXI side
  logic [PAGE_W-1:0] page_q;
  logic [OFFSET_W-1:0] offset_q;
  logic [BEATS_W-1:0] beats_left_q;
  logic plan_valid_q;
  logic [BURST_W-1:0] plan_beats_q;
  logic [BURST_W-1:0] page_room;
  logic [BURST_W-1:0] plan_beats_d;
  logic start;
  logic issue;

  // Address channel
  logic arvalid_q;
  logic [AXI_ADDR_W-1:0] araddr_q;
  logic [OFFSET_W-1:0] arlen_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic r_accept;
  logic r_done;

  // Data channel and buffer writes
  logic rbeat_valid_q;
  logic rbeat_error_q;
  logic [AXI_DATA_W-1:0] rbeat_data_q;
  logic discard_q;
  logic abort_now;
  logic abort_q;
  logic buffer_write;
  logic [PTR_W-1:0] issue_ptr_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] credit_ptr_q;
  logic [PTR_W-1:0] reserved;
  logic room_q;
  logic axi_idle;

  // Network side
  net_state_e state_q;
  logic [BEATS_W-1:0] deliver_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W-1:0] fill_ptr_q;
  logic buffer_read;
  logic [AXI_DATA_W-1:0] read_data;
  logic ram_valid_q;
  logic [AXI_DATA_W-1:0] gear_q;
  logic [GEAR_COUNT_W-1:0] gear_count_q;
  logic gear_take;
  logic gear_load;
  logic axi_lost;
  logic finish;
  logic cut_q;
  logic done_q;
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

  // Take a descriptor only when both sides are idle
  assign axi_idle = (outstanding_q == '0) && (beats_left_q == '0) && !plan_valid_q && !discard_q &&
      !rbeat_valid_q && !abort_q;
  assign desc_ready_o = desc_ready_q;
  assign start = desc_valid_i && desc_ready_o;

  // Plan the next burst, up to the next 256-byte boundary so no burst crosses 4 KB
  assign page_room = BURST_W'(BURST_BEATS) - BURST_W'(offset_q);
  assign plan_beats_d = ((beats_left_q >> BURST_W) == '0) && (BURST_W'(beats_left_q) < page_room) ?
      BURST_W'(beats_left_q) : page_room;

  assign issue = plan_valid_q && !arvalid_q && room_q &&
      (outstanding_q < OUTSTANDING_W'(MAX_OUTSTANDING)) && !abort_now && net_alive_sync;

  always_ff @(posedge net_clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      page_q       <= '0;
      offset_q     <= '0;
      beats_left_q <= '0;
      plan_valid_q <= 1'b0;
      plan_beats_q <= '0;
    end else begin
      if (!net_alive_sync || abort_now) begin
        beats_left_q <= '0;
        plan_valid_q <= 1'b0;
      end else if (start) begin
        page_q       <= desc_i.addr[AXI_ADDR_W-1:PAGE_SHIFT];
        offset_q     <= desc_i.addr[PAGE_SHIFT-1:BEAT_SHIFT];
        beats_left_q <= desc_i.length[DESC_LEN_W-1:BEAT_SHIFT];
        plan_valid_q <= 1'b0;
      end else if (issue) begin
        page_q       <= page_q + 1'b1;
        offset_q     <= '0;
        beats_left_q <= beats_left_q - BEATS_W'(plan_beats_q);
        plan_valid_q <= 1'b0;
      end else begin
        plan_valid_q <= beats_left_q != '0;
        plan_beats_q <= plan_beats_d;
      end
    end
  end

  // Drive the address channel from registers
  always_ff @(posedge net_clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      arvalid_q <= 1'b0;
      araddr_q  <= '0;
      arlen_q   <= '0;
    end else begin
      if (issue) begin
        arvalid_q <= 1'b1;
        araddr_q  <= {page_q, offset_q, BEAT_SHIFT'(0)};
        arlen_q   <= OFFSET_W'(plan_beats_q - 1'b1);
      end else if (m_arready_i) begin
        arvalid_q <= 1'b0;
      end
    end
  end

  assign m_arvalid_o = arvalid_q;
  assign m_araddr_o = araddr_q;
  assign m_arlen_o = 8'(arlen_q);
  assign m_arsize_o = SIZE_BEAT;
  assign m_arburst_o = BURST_INCR;
  assign m_arid_o = READ_ID;

  // Count bursts from issue to their last beat
  assign m_rready_o = axi_alive;
  assign r_accept = m_rvalid_i && m_rready_o;
  assign r_done = r_accept && m_rlast_i;

  always_ff @(posedge net_clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_W'(issue) - OUTSTANDING_W'(r_done);
    end
  end

  // Register each read beat
  always_ff @(posedge net_clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      rbeat_valid_q <= 1'b0;
      rbeat_error_q <= 1'b0;
    end else begin
      rbeat_valid_q <= r_accept;
      rbeat_error_q <= m_rresp_i[1];
    end
  end

  always_ff @(posedge net_clk_i) begin
    if (r_accept) begin
      rbeat_data_q <= m_rdata_i;
    end
  end

  // Write good beats, and on the first error drop the rest until every burst has ended
  assign abort_now = rbeat_valid_q && rbeat_error_q && !discard_q && net_alive_sync;
  assign buffer_write = rbeat_valid_q && !rbeat_error_q && !discard_q && net_alive_sync;

  always_ff @(posedge net_clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      discard_q <= 1'b0;
      abort_q   <= 1'b0;
    end else begin
      abort_q <= abort_now;
      if (!net_alive_sync || abort_now) begin
        discard_q <= 1'b1;
      end else if (outstanding_q == '0) begin
        discard_q <= 1'b0;
      end
    end
  end

  // Register the descriptor ready, because an AXI reset clears axi_alive and the AXI-side state at
  // any time, and the descriptor queue and the network side must agree on every start
  always_ff @(posedge net_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_ready_q <= 1'b0;
    end else begin
      desc_ready_q <= net_alive && axi_alive && axi_alive_sync && net_alive_sync &&
          (state_q == NET_IDLE) && axi_idle && !start;
    end
  end

  // Track reserved, written and freed entries on the AXI side
  assign reserved = issue_ptr_q - credit_ptr_q;

  always_ff @(posedge net_clk_i or negedge axi_rst_ni) begin
    if (!axi_rst_ni) begin
      issue_ptr_q  <= '0;
      write_ptr_q  <= '0;
      credit_ptr_q <= '0;
      room_q       <= 1'b0;
    end else begin
      if (!net_alive_sync || !axi_alive) begin
        issue_ptr_q  <= '0;
        write_ptr_q  <= '0;
        credit_ptr_q <= '0;
      end else begin
        // An abort frees the entries of bursts that will be dropped
        if (abort_now) begin
          issue_ptr_q <= write_ptr_q;
        end else if (issue) begin
          issue_ptr_q <= issue_ptr_q + PTR_W'(plan_beats_q);
        end
        if (buffer_write) begin
          write_ptr_q <= write_ptr_q + 1'b1;
        end

        // The network side skips to the write pointer in the same cycle
        if (abort_q) begin
          credit_ptr_q <= write_ptr_q;
        end else if (buffer_read) begin
          credit_ptr_q <= credit_ptr_q + 1'b1;
        end
      end
      room_q <= (reserved <= ROOM_LIMIT);
    end
  end

  ctm_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUFFER_BEATS)
  ) u_buffer (
      .clk_i       (net_clk_i),
      .write_i     (buffer_write),
      .write_addr_i(write_ptr_q[BUFFER_ADDR_W-1:0]),
      .write_data_i(rbeat_data_q),
      .read_i      (buffer_read),
      .read_addr_i (read_ptr_q[BUFFER_ADDR_W-1:0]),
      .read_data_o (read_data)
  );

  // Read the buffer one entry ahead of the gearbox
  assign axi_lost = !axi_alive_sync;
  assign buffer_read = (state_q == NET_RUN) && (read_ptr_q != fill_ptr_q) && !ram_valid_q &&
      !abort_q && !axi_lost;

  always_ff @(posedge net_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      fill_ptr_q <= '0;
    end else begin
      if (!net_alive || axi_lost) begin
        read_ptr_q <= '0;
        fill_ptr_q <= '0;
      end else begin
        if (abort_q) begin
          read_ptr_q <= fill_ptr_q;
        end else if (buffer_read) begin
          read_ptr_q <= read_ptr_q + 1'b1;
        end
        if (buffer_write) begin
          fill_ptr_q <= fill_ptr_q + 1'b1;
        end
      end
    end
  end

  // Split each entry into four words
  assign gear_take = out_valid_o && out_ready_i;
  assign gear_load = ram_valid_q && ((gear_count_q == '0) ||
      ((gear_count_q == GEAR_COUNT_W'(1)) && out_ready_i));
  assign finish = (state_q == NET_RUN) && (deliver_q == '0) && (gear_count_q == '0);

  always_ff @(posedge net_clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= NET_IDLE;
      deliver_q    <= '0;
      ram_valid_q  <= 1'b0;
      gear_count_q <= '0;
      cut_q        <= 1'b0;
      done_q       <= 1'b0;
      error_q      <= 1'b0;
    end else begin
      cut_q   <= 1'b0;
      done_q  <= 1'b0;
      error_q <= 1'b0;
      if ((state_q == NET_RUN) && (abort_q || axi_lost)) begin
        state_q      <= NET_IDLE;
        ram_valid_q  <= 1'b0;
        gear_count_q <= '0;
        cut_q        <= 1'b1;
        error_q      <= 1'b1;
      end else begin
        if (start) begin
          state_q   <= NET_RUN;
          deliver_q <= desc_i.length[DESC_LEN_W-1:BEAT_SHIFT];
        end else if (finish) begin
          state_q <= NET_IDLE;
          done_q  <= 1'b1;
        end

        if (buffer_read) begin
          ram_valid_q <= 1'b1;
        end else if (gear_load) begin
          ram_valid_q <= 1'b0;
        end

        if (gear_load) begin
          gear_count_q <= GEAR_COUNT_W'(WORDS_PER_BEAT);
          deliver_q    <= deliver_q - 1'b1;
        end else if (gear_take) begin
          gear_count_q <= gear_count_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge net_clk_i) begin
    if (gear_load) begin
      gear_q <= read_data;
    end else if (gear_take) begin
      gear_q <= gear_q >> $bits(word_t);
    end
  end

  assign out_valid_o = gear_count_q != '0;
  assign out_data_o = gear_q[$bits(word_t)-1:0];
  assign out_cut_o = cut_q;
  assign done_o = done_q;
  assign error_o = error_q;
  assign busy_o = (state_q != NET_IDLE) || !axi_idle;

  // One ID, one beat size
  assign unused_inputs = ^{m_rid_i, m_rresp_i[0], desc_i.irq, desc_i.addr[BEAT_SHIFT-1:0],
                           desc_i.length[BEAT_SHIFT-1:0]};

  // Check the address channel
  `CTM_ASSERT(ar_held, net_clk_i, axi_rst_ni,
              m_arvalid_o && !m_arready_i |=> m_arvalid_o && $stable({m_araddr_o, m_arlen_o}))
  `CTM_ASSERT(ar_burst_length, net_clk_i, axi_rst_ni, m_arvalid_o |-> m_arlen_o < 8'(BURST_BEATS))
  `CTM_ASSERT(ar_within_4kb, net_clk_i, axi_rst_ni,
              m_arvalid_o |-> {1'b0, m_araddr_o[11:BEAT_SHIFT]} + 9'(m_arlen_o) < 9'd256)
  `CTM_ASSERT(ar_aligned, net_clk_i, axi_rst_ni, m_arvalid_o |-> m_araddr_o[BEAT_SHIFT-1:0] == '0)
  `CTM_ASSERT_ASYNC(ar_idle_in_reset, net_clk_i, !axi_rst_ni |-> !m_arvalid_o && !m_rready_o)

  // Check the outstanding count and the read data channel
  `CTM_ASSERT(outstanding_in_range, net_clk_i, axi_rst_ni,
              outstanding_q <= OUTSTANDING_W'(MAX_OUTSTANDING))
  `CTM_ASSERT(r_expected, net_clk_i, axi_rst_ni, r_accept |-> outstanding_q != '0)
  `CTM_ASSERT(r_own_id, net_clk_i, axi_rst_ni, m_rvalid_i |-> m_rid_i == READ_ID)
  `CTM_ASSERT(issue_within_limit, net_clk_i, axi_rst_ni,
              issue |-> outstanding_q < OUTSTANDING_W'(MAX_OUTSTANDING))

  // Check the buffer fill on both sides
  `CTM_ASSERT(reserved_in_range, net_clk_i, axi_rst_ni, reserved <= PTR_W'(BUFFER_BEATS))
  `CTM_ASSERT(written_within_reserved, net_clk_i, axi_rst_ni,
              write_ptr_q - credit_ptr_q <= reserved)
  `CTM_ASSERT(issue_has_room, net_clk_i, axi_rst_ni,
              issue |-> reserved + PTR_W'(plan_beats_q) <= PTR_W'(BUFFER_BEATS))
  `CTM_ASSERT(fill_in_range, net_clk_i, rst_ni, fill_ptr_q - read_ptr_q <= PTR_W'(BUFFER_BEATS))
  `CTM_ASSERT(read_has_data, net_clk_i, rst_ni, buffer_read |-> read_ptr_q != fill_ptr_q)

  // Check the word stream and the descriptor port
  `CTM_ASSERT(out_held, net_clk_i, rst_ni,
              out_valid_o && !out_ready_i |=> out_cut_o || (out_valid_o && $stable(out_data_o)))
  `CTM_ASSERT(cut_without_word, net_clk_i, rst_ni, out_cut_o |-> !out_valid_o)
  `CTM_ASSERT(load_into_empty, net_clk_i, rst_ni, gear_load |-> gear_count_q == '0 || gear_take)
  `CTM_ASSERT(deliver_counted, net_clk_i, rst_ni, gear_load |-> deliver_q != '0)
  `CTM_ASSERT_ASYNC(no_desc_in_reset, net_clk_i, !rst_ni |-> !desc_ready_o && !out_valid_o)
  `CTM_ASSERT(ready_after_axi_up, net_clk_i, rst_ni, desc_ready_o |-> $past(axi_alive))
  `CTM_ASSERT(one_start_per_idle, net_clk_i, rst_ni, start |=> !desc_ready_o)
  `CTM_ASSERT(single_outcome, net_clk_i, rst_ni, !(done_o && error_o))

endmodule
