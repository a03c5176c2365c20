// Host APB registers

`include "ctm_assert.svh"

module ctm_apb_regs
  import ctm_pkg::*;
#(
    parameter int unsigned PADDR_W = 12
) (
    input logic clk_i,
    input logic rst_ni,
    input logic net_rst_ni,

    // APB4 subordinate
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic  [PADDR_W-1:0] paddr_i,
    input  word_t               pwdata_i,
    input  logic  [        3:0] pstrb_i,
    output logic                pready_o,
    output word_t               prdata_o,
    output logic                pslverr_o,

    // Network control and summary
    output logic  enable_o,
    output logic  net_srst_o,
    input  word_t status_i,

    // Reader
    output logic       desc_valid_o,
    output host_desc_t desc_o,
    input  logic       desc_ready_i,
    input  logic       reader_busy_i,
    input  logic       reader_done_i,
    input  logic       reader_error_i,

    // Writer
    output logic [AXI_ADDR_W-1:0] ring_base_o,
    output logic [AXI_ADDR_W-1:0] ring_size_o,
    output logic [AXI_ADDR_W-1:0] ring_rptr_o,
    output logic                  ring_init_o,
    input  logic [AXI_ADDR_W-1:0] ring_wptr_i,
    input  logic                  ring_full_i,
    input  logic                  write_packet_i,
    input  logic                  write_error_i,

    output logic irq_o
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = QUEUE_PTR_W + 1;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEAT_OFFSET_W = $clog2(BEAT_BYTES);
  localparam int unsigned RING_MIN = 4 * BEAT_BYTES;
  localparam int unsigned RING_MIN_W = $clog2(RING_MIN);
  localparam int unsigned NUM_IRQ = 5;

  // Readable registers, selected one-hot from the setup cycle on
  localparam int unsigned NUM_READ = 15;
  localparam logic [NUM_READ-1:0][PADDR_W-1:0] READ_ADDR = {
    ADDR_RING_RPTR,
    ADDR_RING_WPTR,
    ADDR_RING_SIZE,
    ADDR_RING_BASE,
    ADDR_IRQ_STATUS,
    ADDR_IRQ_ENABLE,
    ADDR_WRITE_ERROR,
    ADDR_DESC_REFUSED,
    ADDR_DESC_ERROR,
    ADDR_DESC_DONE,
    ADDR_DESC_LENGTH,
    ADDR_DESC_ADDR,
    ADDR_HOST_STATUS,
    ADDR_STATUS,
    ADDR_CTRL
  };

  typedef enum int unsigned {
    IRQ_DONE        = 0,
    IRQ_READ_ERROR  = 1,
    IRQ_WRITE_ERROR = 2,
    IRQ_RING_FULL   = 3,
    IRQ_RESPONSE    = 4
  } irq_bit_e;

  typedef struct packed {
    logic [29:0] reserved;
    logic        net_srst;
    logic        enable;
  } ctrl_t;

  typedef struct packed {
    logic [24:0]              reserved_high;
    logic                     net_reset;
    logic                     ring_full;
    logic                     reader_busy;
    logic                     reserved_low;
    logic [QUEUE_COUNT_W-1:0] queued;
  } host_status_t;

  typedef struct packed {
    logic                  irq;
    logic [6:0]            reserved;
    logic [DESC_LEN_W-1:0] length;
  } desc_length_t;

  // APB transfer
  logic access;
  logic act;
  logic write_act;
  logic read_act;
  logic strobes_full;
  logic [PADDR_W-1:0] address;
  logic address_hit;
  logic address_writable;
  logic value_ok;
  logic write_ok;
  logic refused;
  word_t read_value;
  word_t [NUM_READ-1:0] read_words;
  logic [NUM_READ-1:0] read_select_d;
  logic [NUM_READ-1:0] read_select_q;
  logic pready_q;
  word_t prdata_q;
  logic pslverr_q;

  // Registers
  ctrl_t ctrl_q;
  logic [AXI_ADDR_W-1:0] desc_addr_q;
  desc_length_t desc_length_q;
  word_t desc_done_q;
  word_t desc_error_q;
  word_t desc_refused_q;
  word_t write_error_q;
  logic [NUM_IRQ-1:0] irq_enable_q;
  logic [NUM_IRQ-1:0] irq_enable_d;
  logic [NUM_IRQ-1:0] irq_status_q;
  logic [NUM_IRQ-1:0] irq_status_d;
  logic [NUM_IRQ-1:0] irq_events;
  logic [NUM_IRQ-1:0] irq_clear;
  logic [AXI_ADDR_W-1:0] ring_base_q;
  logic [AXI_ADDR_W-1:0] ring_size_q;
  logic [AXI_ADDR_W-1:0] ring_rptr_q;
  logic ring_init_q;
  logic ring_full_seen_q;
  logic irq_q;
  host_status_t host_status;
  desc_length_t write_length;

  // Descriptor queue, in the network reset domain
  host_desc_t [QUEUE_DEPTH-1:0] queue_q;
  logic [QUEUE_PTR_W-1:0] queue_head_q;
  logic [QUEUE_PTR_W-1:0] queue_tail_q;
  logic [QUEUE_COUNT_W-1:0] queue_count_q;
  logic queue_push;
  logic queue_pop;
  logic queue_full;
  logic current_irq_q;
  logic net_ready_q;
  logic unused_fields;
  logic head_legal;
  logic ring_legal;

  // Decode the transfer
  assign access = psel_i && penable_i;
  assign act = access && !pready_q;
  assign write_act = act && pwrite_i;
  assign read_act = act && !pwrite_i;
  assign strobes_full = pstrb_i == 4'hF;
  assign address = paddr_i;
  assign write_length = desc_length_t'(pwdata_i);
  assign queue_full = queue_count_q == QUEUE_COUNT_W'(QUEUE_DEPTH);

  always_comb begin
    address_hit = 1'b1;
    address_writable = 1'b1;
    value_ok = 1'b1;
    case (address)
      ADDR_CTRL, ADDR_IRQ_ENABLE, ADDR_IRQ_STATUS: value_ok = 1'b1;
      ADDR_STATUS, ADDR_HOST_STATUS, ADDR_DESC_DONE, ADDR_DESC_ERROR, ADDR_DESC_REFUSED,
          ADDR_WRITE_ERROR, ADDR_RING_WPTR:
      address_writable = 1'b0;
      ADDR_DESC_ADDR, ADDR_RING_BASE: value_ok = pwdata_i[BEAT_OFFSET_W-1:0] == '0;
      ADDR_DESC_LENGTH:
      value_ok = (pwdata_i[BEAT_OFFSET_W-1:0] == '0) && (write_length.length != '0);
      ADDR_DESC_PUSH: value_ok = !queue_full && net_ready_q && (desc_length_q.length != '0);
      ADDR_RING_SIZE:
      value_ok = (pwdata_i[BEAT_OFFSET_W-1:0] == '0) && (pwdata_i[AXI_ADDR_W-1:RING_MIN_W] != '0);
      ADDR_RING_RPTR: value_ok = (pwdata_i[BEAT_OFFSET_W-1:0] == '0) && (pwdata_i < ring_size_q);
      default: begin
        address_hit = 1'b0;
        address_writable = 1'b0;
      end
    endcase
  end

  assign write_ok = write_act && address_writable && strobes_full && value_ok;
  assign refused = act && (pwrite_i ? !(address_writable && strobes_full && value_ok) :
      !address_hit);

  // Read the selected register
  always_comb begin
    host_status = '0;
    host_status.queued = queue_count_q;
    host_status.reader_busy = reader_busy_i;
    host_status.ring_full = ring_full_i;
    host_status.net_reset = !net_ready_q;

    read_words = {
      ring_rptr_q,
      ring_wptr_i,
      ring_size_q,
      ring_base_q,
      word_t'(irq_status_q),
      word_t'(irq_enable_q),
      write_error_q,
      desc_refused_q,
      desc_error_q,
      desc_done_q,
      word_t'(desc_length_q),
      desc_addr_q,
      word_t'(host_status),
      status_i,
      word_t'(ctrl_q)
    };

    for (int i = 0; i < NUM_READ; i++) begin
      read_select_d[i] = paddr_i == READ_ADDR[i];
    end

    read_value = '0;
    for (int i = 0; i < NUM_READ; i++) begin
      read_value = read_value | (read_words[i] & {$bits(word_t) {read_select_q[i]}});
    end
  end

  // Decode the read address a cycle ahead, where it is already valid, to keep the select short.
  // The flops load in reset too, so a transfer held across the release reads the right register.
  always_ff @(posedge clk_i) begin
    read_select_q <= read_select_d;
  end

  // Answer after one wait state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= act;
      prdata_q  <= read_act ? read_value : '0;
      pslverr_q <= refused;
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;

  // Collect interrupt events
  always_comb begin
    irq_events = '0;
    irq_events[IRQ_DONE] = reader_done_i && current_irq_q;
    irq_events[IRQ_READ_ERROR] = reader_error_i;
    irq_events[IRQ_WRITE_ERROR] = write_error_i;
    irq_events[IRQ_RING_FULL] = ring_full_i && !ring_full_seen_q;
    irq_events[IRQ_RESPONSE] = write_packet_i;

    irq_clear = '0;
    irq_enable_d = irq_enable_q;
    if (write_ok && address == ADDR_IRQ_STATUS) begin
      irq_clear = pwdata_i[NUM_IRQ-1:0];
    end
    if (write_ok && address == ADDR_IRQ_ENABLE) begin
      irq_enable_d = pwdata_i[NUM_IRQ-1:0];
    end
    // A new event wins over a clear of the same bit
    irq_status_d = (irq_status_q & ~irq_clear) | irq_events;
  end

  // Update the registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q           <= '0;
      desc_addr_q      <= '0;
      desc_length_q    <= '0;
      desc_done_q      <= '0;
      desc_error_q     <= '0;
      desc_refused_q   <= '0;
      write_error_q    <= '0;
      irq_enable_q     <= '0;
      irq_status_q     <= '0;
      ring_base_q      <= '0;
      ring_size_q      <= RING_MIN;
      ring_init_q      <= 1'b0;
      ring_full_seen_q <= 1'b0;
      irq_q            <= 1'b0;
    end else begin
      if (write_ok) begin
        case (address)
          ADDR_CTRL: begin
            ctrl_q.enable   <= pwdata_i[0];
            ctrl_q.net_srst <= pwdata_i[1];
          end
          ADDR_DESC_ADDR: desc_addr_q <= pwdata_i;
          ADDR_DESC_LENGTH: begin
            desc_length_q.length <= write_length.length;
            desc_length_q.irq    <= write_length.irq;
          end
          ADDR_RING_BASE: ring_base_q <= pwdata_i;
          ADDR_RING_SIZE: ring_size_q <= pwdata_i;
          default: ;
        endcase
      end

      if (reader_done_i) begin
        desc_done_q <= desc_done_q + 1'b1;
      end
      if (reader_error_i) begin
        desc_error_q <= desc_error_q + 1'b1;
      end
      if (refused && pwrite_i && address == ADDR_DESC_PUSH) begin
        desc_refused_q <= desc_refused_q + 1'b1;
      end
      if (write_error_i) begin
        write_error_q <= write_error_q + 1'b1;
      end

      irq_enable_q     <= irq_enable_d;
      irq_status_q     <= irq_status_d;
      ring_init_q      <= write_ok && (address inside {ADDR_RING_BASE, ADDR_RING_SIZE});
      ring_full_seen_q <= ring_full_i;
      irq_q            <= |(irq_status_d & irq_enable_d);
    end
  end

  // Mark the network as running
  always_ff @(posedge clk_i or negedge net_rst_ni) begin
    if (!net_rst_ni) begin
      net_ready_q <= 1'b0;
    end else begin
      net_ready_q <= 1'b1;
    end
  end

  // Queue descriptors for the reader
  assign queue_push = write_ok && address == ADDR_DESC_PUSH;
  assign desc_valid_o = (queue_count_q != '0) && ctrl_q.enable && net_ready_q;
  assign desc_o = queue_q[queue_head_q];
  assign queue_pop = desc_valid_o && desc_ready_i;

  always_ff @(posedge clk_i or negedge net_rst_ni) begin
    if (!net_rst_ni) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
      current_irq_q <= 1'b0;
    end else begin
      if (queue_push) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (queue_pop) begin
        queue_head_q  <= queue_head_q + 1'b1;
        current_irq_q <= desc_o.irq;
      end
      queue_count_q <= queue_count_q + QUEUE_COUNT_W'(queue_push) - QUEUE_COUNT_W'(queue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_q[queue_tail_q].addr   <= desc_addr_q;
      queue_q[queue_tail_q].length <= desc_length_q.length;
      queue_q[queue_tail_q].irq    <= desc_length_q.irq;
    end
  end

  // Keep the read pointer with the network, so both ring pointers restart together
  always_ff @(posedge clk_i or negedge net_rst_ni) begin
    if (!net_rst_ni) begin
      ring_rptr_q <= '0;
    end else if (write_ok && address == ADDR_RING_RPTR) begin
      ring_rptr_q <= pwdata_i;
    end else if (write_ok && (address inside {ADDR_RING_BASE, ADDR_RING_SIZE})) begin
      ring_rptr_q <= '0;
    end
  end

  assign enable_o = ctrl_q.enable;
  assign net_srst_o = ctrl_q.net_srst;
  assign ring_base_o = ring_base_q;
  assign ring_size_o = ring_size_q;
  assign ring_rptr_o = ring_rptr_q;
  assign ring_init_o = ring_init_q;
  assign irq_o = irq_q;

  // Ignore reserved fields
  assign unused_fields = ^{ctrl_q.reserved, desc_length_q.reserved, write_length.reserved};

  // Checks
  assign head_legal = (desc_o.addr[BEAT_OFFSET_W-1:0] == '0)
      && (desc_o.length[BEAT_OFFSET_W-1:0] == '0) && (desc_o.length != '0);
  assign ring_legal = (ring_base_q[BEAT_OFFSET_W-1:0] == '0)
      && (ring_size_q[BEAT_OFFSET_W-1:0] == '0) && (ring_size_q >= RING_MIN);

  `CTM_ASSERT(enable_needs_select, clk_i, rst_ni, penable_i |-> psel_i)
  `CTM_ASSERT(setup_then_access, clk_i, rst_ni, psel_i && !penable_i |=> psel_i && penable_i)
  `CTM_ASSERT(transfer_held, clk_i, rst_ni,
              access && !pready_o |=> $stable(paddr_i) && $stable(pwrite_i)
              && psel_i && penable_i && (!pwrite_i || ($stable(pwdata_i) && $stable(pstrb_i))))
  `CTM_ASSERT(one_wait_state, clk_i, rst_ni, act |=> pready_o)
  `CTM_ASSERT(ready_only_in_access, clk_i, rst_ni, pready_o |-> access)
  `CTM_ASSERT(response_only_with_ready, clk_i, rst_ni, !pready_o |-> !pslverr_o && prdata_o == '0)
  `CTM_ASSERT(queue_in_range, clk_i, net_rst_ni, queue_count_q <= QUEUE_COUNT_W'(QUEUE_DEPTH))
  `CTM_ASSERT(no_push_when_full, clk_i, net_rst_ni, queue_push |-> !queue_full)
  `CTM_ASSERT(pop_has_entry, clk_i, net_rst_ni, queue_pop |-> queue_count_q != '0)
  `CTM_ASSERT(descriptor_aligned, clk_i, net_rst_ni, desc_valid_o |-> head_legal)
  `CTM_ASSERT(ring_settings_legal, clk_i, rst_ni, ring_legal)
  `CTM_ASSERT(rptr_in_ring, clk_i, net_rst_ni,
              ring_rptr_q[BEAT_OFFSET_W-1:0] == '0 && ring_rptr_q < ring_size_q)
  `CTM_ASSERT(irq_follows_status, clk_i, rst_ni, irq_o == |(irq_status_q & irq_enable_q))

endmodule
