// Host register block testbench

`timescale 1ns / 1ps

module tb_apb_regs;

  import ctm_pkg::*;

  localparam real HALF = 0.833;
  localparam int unsigned RANDOM_TRANSFERS = 6000;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned MISMATCH_REPORTS = 10;

  // Register map of the interface specification
  localparam logic [11:0] CTRL = 12'h000;
  localparam logic [11:0] STATUS = 12'h004;
  localparam logic [11:0] HOST_STATUS = 12'h008;
  localparam logic [11:0] DESC_ADDR = 12'h010;
  localparam logic [11:0] DESC_LENGTH = 12'h014;
  localparam logic [11:0] DESC_PUSH = 12'h018;
  localparam logic [11:0] DESC_DONE = 12'h020;
  localparam logic [11:0] DESC_ERROR = 12'h024;
  localparam logic [11:0] DESC_REFUSED = 12'h028;
  localparam logic [11:0] WRITE_ERROR = 12'h02C;
  localparam logic [11:0] IRQ_ENABLE = 12'h030;
  localparam logic [11:0] IRQ_STATUS = 12'h034;
  localparam logic [11:0] RING_BASE = 12'h040;
  localparam logic [11:0] RING_SIZE = 12'h044;
  localparam logic [11:0] RING_WPTR = 12'h048;
  localparam logic [11:0] RING_RPTR = 12'h04C;

  localparam logic [11:0] MAPPED[16] = '{
      CTRL,
      STATUS,
      HOST_STATUS,
      DESC_ADDR,
      DESC_LENGTH,
      DESC_PUSH,
      DESC_DONE,
      DESC_ERROR,
      DESC_REFUSED,
      WRITE_ERROR,
      IRQ_ENABLE,
      IRQ_STATUS,
      RING_BASE,
      RING_SIZE,
      RING_WPTR,
      RING_RPTR
  };

  localparam word_t CTRL_ENABLE = 32'h1;
  localparam word_t CTRL_NET_SRST = 32'h2;
  localparam word_t LENGTH_IRQ = 32'h8000_0000;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_READ_ERROR = 1;
  localparam int IRQ_WRITE_ERROR = 2;
  localparam int IRQ_RING_FULL = 3;
  localparam int IRQ_RESPONSE = 4;

  typedef enum int {
    HOOK_NONE,
    HOOK_DONE,
    HOOK_ERROR,
    HOOK_WRITE_ERROR,
    HOOK_PACKET,
    HOOK_READER_READY,
    HOOK_NET_RESET
  } hook_e;

  // Clock, resets and DUT ports
  logic clk = 1'b0;
  logic por_n = 1'b1;
  logic net_kill_n = 1'b1;
  logic reg_rst_n;
  logic soft_rst_n;
  logic net_rst_n;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  word_t pwdata = '0;
  logic [3:0] pstrb = '0;
  logic pready;
  word_t prdata;
  logic pslverr;
  logic enable;
  logic net_srst;
  word_t status = '0;
  logic desc_valid;
  host_desc_t desc;
  logic desc_ready = 1'b0;
  logic reader_busy = 1'b0;
  logic reader_done = 1'b0;
  logic reader_error = 1'b0;
  logic [AXI_ADDR_W-1:0] ring_base;
  logic [AXI_ADDR_W-1:0] ring_size;
  logic [AXI_ADDR_W-1:0] ring_rptr;
  logic ring_init;
  logic [AXI_ADDR_W-1:0] ring_wptr = '0;
  logic ring_full = 1'b0;
  logic write_packet = 1'b0;
  logic write_error = 1'b0;
  logic irq;

  ctm_apb_regs dut (
      .clk_i         (clk),
      .rst_ni        (reg_rst_n),
      .net_rst_ni    (net_rst_n),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pready_o      (pready),
      .prdata_o      (prdata),
      .pslverr_o     (pslverr),
      .enable_o      (enable),
      .net_srst_o    (net_srst),
      .status_i      (status),
      .desc_valid_o  (desc_valid),
      .desc_o        (desc),
      .desc_ready_i  (desc_ready),
      .reader_busy_i (reader_busy),
      .reader_done_i (reader_done),
      .reader_error_i(reader_error),
      .ring_base_o   (ring_base),
      .ring_size_o   (ring_size),
      .ring_rptr_o   (ring_rptr),
      .ring_init_o   (ring_init),
      .ring_wptr_i   (ring_wptr),
      .ring_full_i   (ring_full),
      .write_packet_i(write_packet),
      .write_error_i (write_error),
      .irq_o         (irq)
  );

  // Resets as the memory-fed top builds them, plus a network reset of the testbench's own
  ctm_reset_sync u_reg_reset_sync (
      .clk_i      (clk),
      .rst_ni     (por_n),
      .test_mode_i(1'b0),
      .rst_no     (reg_rst_n)
  );

  ctm_reset_sync u_soft_reset_sync (
      .clk_i      (clk),
      .rst_ni     (!net_srst && net_kill_n),
      .test_mode_i(1'b0),
      .rst_no     (soft_rst_n)
  );

  assign net_rst_n = reg_rst_n && soft_rst_n;

  always #(HALF) clk = ~clk;

  int passed = 0;
  int failed = 0;
  string phase = "setup";

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("[apb_regs] pass: %s", what);
    end else begin
      failed++;
      $display("[apb_regs] FAIL: %s (%s)", what, phase);
    end
  endfunction

  // Reference model, written from the register rules of the specification
  bit m_enable;
  bit m_srst;
  word_t m_desc_addr;
  logic [DESC_LEN_W-1:0] m_desc_length;
  bit m_desc_irq;
  word_t m_done;
  word_t m_error;
  word_t m_refused;
  word_t m_write_error;
  logic [4:0] m_irq_enable;
  logic [4:0] m_irq_status;
  word_t m_ring_base;
  word_t m_ring_size;
  word_t m_ring_rptr;
  bit m_ring_init;
  bit m_full_before;
  bit m_irq;
  bit m_net_ready;
  bit m_current_irq;
  host_desc_t m_queue[$];
  bit m_pready;
  bit m_pslverr;
  word_t m_prdata;

  int unsigned edges = 0;
  int unsigned model_cycles = 0;
  int unsigned mismatches = 0;
  int unsigned pushes_accepted = 0;
  int unsigned pops = 0;
  int unsigned events_met_clear = 0;

  function automatic void model_reset_network();
    m_queue.delete();
    m_current_irq = 1'b0;
    m_ring_rptr   = '0;
    m_net_ready   = 1'b0;
  endfunction

  function automatic void model_reset_all();
    m_enable = 1'b0;
    m_srst = 1'b0;
    m_desc_addr = '0;
    m_desc_length = '0;
    m_desc_irq = 1'b0;
    m_done = '0;
    m_error = '0;
    m_refused = '0;
    m_write_error = '0;
    m_irq_enable = '0;
    m_irq_status = '0;
    m_ring_base = '0;
    m_ring_size = 32'd64;
    m_ring_init = 1'b0;
    m_full_before = 1'b0;
    m_irq = 1'b0;
    m_pready = 1'b0;
    m_pslverr = 1'b0;
    m_prdata = '0;
    model_reset_network();
  endfunction

  function automatic bit is_mapped(input logic [11:0] address);
    foreach (MAPPED[i]) begin
      if (MAPPED[i] == address) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit is_read_only(input logic [11:0] address);
    return address inside {STATUS, HOST_STATUS, DESC_DONE, DESC_ERROR, DESC_REFUSED, WRITE_ERROR,
                           RING_WPTR};
  endfunction

  function automatic word_t model_value(input logic [11:0] address);
    case (address)
      CTRL: return {30'd0, m_srst, m_enable};
      STATUS: return status;
      HOST_STATUS:
      return word_t'(m_queue.size()) | (word_t'(reader_busy) << 4) | (word_t'(ring_full) << 5) |
          (word_t'(!m_net_ready) << 6);
      DESC_ADDR: return m_desc_addr;
      DESC_LENGTH: return {m_desc_irq, 7'd0, m_desc_length};
      DESC_DONE: return m_done;
      DESC_ERROR: return m_error;
      DESC_REFUSED: return m_refused;
      WRITE_ERROR: return m_write_error;
      IRQ_ENABLE: return word_t'(m_irq_enable);
      IRQ_STATUS: return word_t'(m_irq_status);
      RING_BASE: return m_ring_base;
      RING_SIZE: return m_ring_size;
      RING_WPTR: return ring_wptr;
      RING_RPTR: return m_ring_rptr;
      default: return '0;
    endcase
  endfunction

  function automatic bit model_write_allowed(input logic [11:0] address, input word_t data,
                                             input logic [3:0] strobes);
    if (!is_mapped(address) || is_read_only(address) || strobes != 4'hF) return 1'b0;
    case (address)
      DESC_ADDR, RING_BASE: return data % 16 == 0;
      DESC_LENGTH: return data[23:0] % 16 == 0 && data[23:0] != 0;
      DESC_PUSH: return m_queue.size() < 4 && m_net_ready && m_desc_length != 0;
      RING_SIZE: return data % 16 == 0 && data >= 64;
      RING_RPTR: return data % 16 == 0 && data < m_ring_size;
      default: return 1'b1;
    endcase
  endfunction

  function automatic void mismatch(input string what);
    mismatches++;
    if (mismatches <= MISMATCH_REPORTS) begin
      $display("[apb_regs] model mismatch at %0t: %s (%s)", $realtime, what, phase);
    end
  endfunction

  // Compare every output with the model, then advance the model over the edge
  always @(posedge clk) begin
    bit act;
    bit ok;
    bit pop;
    logic [4:0] events;
    logic [4:0] clear;
    host_desc_t head;

    edges++;
    if (!reg_rst_n) begin
      // A reset that is low from time zero without an edge reaches the flops at the first clock
      if (edges > 1 && (pready !== 1'b0 || irq !== 1'b0)) begin
        mismatch("PREADY or irq_o high in reset");
      end
      model_reset_all();
    end else begin
      model_cycles++;
      if (!net_rst_n) model_reset_network();

      // Outputs in this cycle
      if (pready !== m_pready) mismatch($sformatf("pready %b, model %b", pready, m_pready));
      if (pslverr !== m_pslverr) mismatch($sformatf("pslverr %b, model %b", pslverr, m_pslverr));
      if (prdata !== m_prdata) mismatch($sformatf("prdata %h, model %h", prdata, m_prdata));
      if (enable !== m_enable || net_srst !== m_srst) mismatch("CTRL outputs");
      if (irq !== m_irq) mismatch($sformatf("irq_o %b, model %b", irq, m_irq));
      if (desc_valid !== (m_queue.size() != 0 && m_enable && m_net_ready)) begin
        mismatch($sformatf("desc_valid_o %b with %0d queued", desc_valid, m_queue.size()));
      end else if (desc_valid && desc !== m_queue[0]) begin
        mismatch($sformatf("descriptor %h, model %h", desc, m_queue[0]));
      end
      if (ring_base !== m_ring_base || ring_size !== m_ring_size || ring_rptr !== m_ring_rptr)
        mismatch($sformatf(
                 "ring %h %h %h, model %h %h %h",
                 ring_base,
                 ring_size,
                 ring_rptr,
                 m_ring_base,
                 m_ring_size,
                 m_ring_rptr
                 ));
      if (ring_init !== m_ring_init) mismatch("ring_init_o");

      // Decide the transfer on the model's state before the edge
      act = psel && penable && !m_pready;
      ok  = 1'b0;
      if (act && pwrite) ok = model_write_allowed(paddr, pwdata, pstrb);
      pop = m_queue.size() != 0 && m_enable && m_net_ready && desc_ready;

      events = '0;
      events[IRQ_DONE] = reader_done && m_current_irq;
      events[IRQ_READ_ERROR] = reader_error;
      events[IRQ_WRITE_ERROR] = write_error;
      events[IRQ_RING_FULL] = ring_full && !m_full_before;
      events[IRQ_RESPONSE] = write_packet;
      clear = (ok && paddr == IRQ_STATUS) ? pwdata[4:0] : '0;
      if ((clear & events) != 0) events_met_clear++;

      m_prdata  = (act && !pwrite) ? model_value(paddr) : '0;
      m_pslverr = act && (pwrite ? !ok : !is_mapped(paddr));
      m_pready  = act;

      // Counters and interrupts
      if (reader_done) m_done++;
      if (reader_error) m_error++;
      if (write_error) m_write_error++;
      if (act && pwrite && !ok && paddr == DESC_PUSH) m_refused++;
      m_irq_status = (m_irq_status & ~clear) | events;
      if (ok && paddr == IRQ_ENABLE) m_irq_enable = pwdata[4:0];
      m_full_before = ring_full;

      // Writes
      if (ok) begin
        case (paddr)
          CTRL: {m_srst, m_enable} = pwdata[1:0];
          DESC_ADDR: m_desc_addr = pwdata;
          DESC_LENGTH: {m_desc_irq, m_desc_length} = {pwdata[31], pwdata[23:0]};
          RING_BASE: m_ring_base = pwdata;
          RING_SIZE: m_ring_size = pwdata;
          default: ;
        endcase
      end
      m_ring_init = ok && (paddr inside {RING_BASE, RING_SIZE});
      m_irq = |(m_irq_status & m_irq_enable);

      // Queue and read pointer
      if (pop) begin
        head = m_queue.pop_front();
        m_current_irq = head.irq;
        pops++;
      end
      if (ok && paddr == DESC_PUSH) begin
        m_queue.push_back('{addr: m_desc_addr, length: m_desc_length, irq: m_desc_irq});
        pushes_accepted++;
      end
      if (ok && paddr == RING_RPTR) m_ring_rptr = pwdata;
      if (ok && (paddr inside {RING_BASE, RING_SIZE})) m_ring_rptr = '0;

      // A network reset held over the edge keeps the network side in reset
      if (!net_rst_n) model_reset_network();
      else m_net_ready = 1'b1;
    end
  end

  // APB protocol checks at the DUT's outputs
  int unsigned protocol_errors = 0;

  always @(posedge clk) begin
    if (reg_rst_n && pready && !(psel && penable)) protocol_errors++;
    if (reg_rst_n && !pready && (pslverr || prdata != '0)) protocol_errors++;
  end

  // APB manager
  hook_e hook = HOOK_NONE;
  bit back_to_back = 1'b0;
  bit transfer_aborted;
  int unsigned last_wait_states;

  task automatic apply_hook(input bit on);
    case (hook)
      HOOK_DONE: reader_done = on;
      HOOK_ERROR: reader_error = on;
      HOOK_WRITE_ERROR: write_error = on;
      HOOK_PACKET: write_packet = on;
      HOOK_READER_READY: desc_ready = on;
      HOOK_NET_RESET: net_kill_n = !on;
      default: ;
    endcase
  endtask

  task automatic apb(input bit write, input logic [11:0] address, input word_t data,
                     input logic [3:0] strobes, output word_t read_data, output bit error);
    if (!back_to_back) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : $urandom();
    pstrb = write ? strobes : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    apply_hook(1'b1);
    transfer_aborted = 1'b0;
    last_wait_states = 0;
    forever begin
      @(posedge clk);
      if (!por_n || !reg_rst_n) begin
        transfer_aborted = 1'b1;
        break;
      end
      if (pready) break;
      last_wait_states++;
      @(negedge clk);
      apply_hook(1'b0);
      hook = HOOK_NONE;
    end
    read_data = prdata;
    error = pslverr;
    @(negedge clk);
    apply_hook(1'b0);
    hook = HOOK_NONE;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] address, input word_t data, output bit error);
    word_t unused;
    apb(1'b1, address, data, 4'hF, unused, error);
  endtask

  task automatic read_reg(input logic [11:0] address, output word_t data, output bit error);
    apb(1'b0, address, '0, 4'h0, data, error);
  endtask

  function automatic word_t read_now(input logic [11:0] address);
    return model_value(address);
  endfunction

  // Reader and writer stand-ins, random while auto is set
  bit auto_units = 1'b0;
  int unsigned reader_left = 0;

  always @(negedge clk) begin
    if (auto_units) begin
      reader_done  = 1'b0;
      reader_error = 1'b0;
      write_packet = 1'b0;
      write_error  = 1'b0;
      if (!net_rst_n) begin
        reader_busy = 1'b0;
        desc_ready  = 1'b0;
        reader_left = 0;
      end else if (reader_busy) begin
        desc_ready = 1'b0;
        if (reader_left == 0) begin
          reader_busy = 1'b0;
          if ($urandom_range(0, 4) == 0) reader_error = 1'b1;
          else reader_done = 1'b1;
        end else begin
          reader_left--;
        end
      end else begin
        desc_ready = $urandom_range(0, 2) != 0;
      end
      if ($urandom_range(0, 30) == 0) ring_full = !ring_full;
      write_packet = $urandom_range(0, 10) == 0;
      write_error  = $urandom_range(0, 60) == 0;
      if ($urandom_range(0, 20) == 0) ring_wptr = $urandom() & 32'h0000_FFF0;
      status = $urandom();
    end
  end

  always @(posedge clk) begin
    if (auto_units && desc_valid && desc_ready && net_rst_n) begin
      reader_busy <= 1'b1;
      reader_left <= $urandom_range(0, 12);
    end
  end

  // Drive one cycle of an input at the next negedge
  task automatic pulse(ref logic signal_value);
    @(negedge clk);
    signal_value = 1'b1;
    @(negedge clk);
    signal_value = 1'b0;
  endtask

  // Assert with an edge at time zero, so the reset flops leave their random state at once
  task automatic power_on_reset();
    #0.1;
    por_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    por_n = 1'b1;
    wait (reg_rst_n);
  endtask

  task automatic wait_network(input bit running);
    word_t value;
    bit error;
    for (int i = 0; i < 20; i++) begin
      read_reg(HOST_STATUS, value, error);
      if (value[6] == !running) return;
    end
  endtask

  int unsigned watchdog = 0;
  always @(posedge clk) begin
    watchdog++;
    if (watchdog == WATCHDOG_CYCLES) begin
      $display("[apb_regs] watchdog expired in %s", phase);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Tests
  initial begin
    word_t value;
    word_t earlier;
    bit error;
    bit push_error;
    bit all_ok;
    int unsigned count;
    host_desc_t taken[$];

    model_reset_all();
    power_on_reset();

    // Reset values and the wait state
    phase = "reset values";
    $display("[apb_regs] %s", phase);
    all_ok = 1'b1;
    foreach (MAPPED[i]) begin
      read_reg(MAPPED[i], value, error);
      if (error || last_wait_states != 1) all_ok = 1'b0;
      case (MAPPED[i])
        STATUS: if (value != status) all_ok = 1'b0;
        HOST_STATUS: if (value != 32'h0) all_ok = 1'b0;
        RING_SIZE: if (value != 32'd64) all_ok = 1'b0;
        default: if (value != 32'h0) all_ok = 1'b0;
      endcase
    end
    check(all_ok, "every register reads its reset value with exactly one wait state");

    // Unused addresses
    phase = "unused addresses";
    $display("[apb_regs] %s", phase);
    all_ok = 1'b1;
    foreach (MAPPED[i]) begin
      if (MAPPED[i] != DESC_PUSH) write_reg(MAPPED[i], 32'h0, error);
    end
    for (int i = 0; i < 40; i++) begin
      logic [11:0] address;
      address = (i < 8) ? {10'($urandom_range(0, 19)), 2'($urandom_range(1, 3))} : 12'($urandom());
      if (is_mapped(address)) continue;
      read_reg(address, value, error);
      if (!error || value != 0) all_ok = 1'b0;
      write_reg(address, $urandom(), error);
      if (!error) all_ok = 1'b0;
    end
    foreach (MAPPED[i]) begin
      if (MAPPED[i] inside {DESC_PUSH, RING_SIZE, STATUS}) continue;
      read_reg(MAPPED[i], value, error);
      if (value != 0) all_ok = 1'b0;
    end
    check(all_ok, "unused and misaligned addresses give PSLVERR, read 0 and change nothing");

    // Read-only registers and partial strobes
    phase = "read-only and strobes";
    $display("[apb_regs] %s", phase);
    all_ok = 1'b1;
    foreach (MAPPED[i]) begin
      if (!is_read_only(MAPPED[i])) continue;
      write_reg(MAPPED[i], 32'hFFFF_FFF0, error);
      if (!error) all_ok = 1'b0;
    end
    check(all_ok, "writes to read-only registers give PSLVERR");
    apb(1'b1, IRQ_ENABLE, 32'h1F, 4'h7, value, error);
    read_reg(IRQ_ENABLE, value, error);
    check(value == 0, "a write with partial strobes is refused and changes nothing");
    read_reg(DESC_PUSH, value, error);
    check(!error && value == 0, "DESC_PUSH reads 0 without error");

    // Descriptor values and alignment
    phase = "descriptor rules";
    $display("[apb_regs] %s", phase);
    write_reg(DESC_PUSH, 32'h0, error);
    read_reg(DESC_REFUSED, value, error);
    check(value == 1, "a push before any length is written is refused and counted");
    write_reg(DESC_ADDR, 32'h1000_0008, error);
    check(error, "a misaligned DESC_ADDR gives PSLVERR");
    write_reg(DESC_ADDR, 32'h1000_0010, error);
    check(!error, "an aligned DESC_ADDR is accepted");
    write_reg(DESC_LENGTH, 32'h0000_0104, error);
    check(error, "a misaligned DESC_LENGTH gives PSLVERR");
    write_reg(DESC_LENGTH, LENGTH_IRQ, error);
    check(error, "a zero DESC_LENGTH gives PSLVERR");
    write_reg(DESC_LENGTH, 32'h7F00_0100, error);
    read_reg(DESC_LENGTH, value, error);
    check(value == 32'h0000_0100, "DESC_LENGTH keeps its fields and drops reserved bits");
    read_reg(DESC_ADDR, value, error);
    check(value == 32'h1000_0010, "DESC_ADDR keeps the last accepted value");

    // Queue fill with ENABLE clear, then overflow
    phase = "queue full";
    $display("[apb_regs] %s", phase);
    all_ok = 1'b1;
    for (int i = 0; i < 4; i++) begin
      write_reg(DESC_ADDR, 32'h2000_0000 + 32'h100 * i, error);
      write_reg(DESC_LENGTH, 32'h40 * (i + 1) | ((i % 2) ? LENGTH_IRQ : 0), error);
      write_reg(DESC_PUSH, 32'h0, error);
      if (error) all_ok = 1'b0;
    end
    check(all_ok && !desc_valid, "four pushes with ENABLE clear are accepted and wait");
    read_reg(HOST_STATUS, value, error);
    check(value[2:0] == 4, "HOST_STATUS shows four queued descriptors");
    write_reg(DESC_PUSH, 32'h0, push_error);
    read_reg(DESC_REFUSED, value, error);
    check(push_error && value == 2, "a fifth push gives PSLVERR and is counted");

    // Drain in order
    write_reg(CTRL, CTRL_ENABLE, error);
    while (taken.size() < 4) begin
      @(negedge clk);
      desc_ready = 1'b1;
      @(posedge clk);
      if (desc_valid) taken.push_back(desc);
      @(negedge clk);
      desc_ready = 1'b0;
    end
    all_ok = 1'b1;
    for (int i = 0; i < 4; i++) begin
      if (taken[i].addr != 32'h2000_0000 + 32'h100 * i || taken[i].length != 24'h40 * (i + 1) ||
          taken[i].irq != (i % 2))
        all_ok = 1'b0;
    end
    check(all_ok, "descriptors reach the reader in push order with their values");

    // Push meeting a pop when full
    phase = "push meets pop";
    $display("[apb_regs] %s", phase);
    write_reg(CTRL, 32'h0, error);
    for (int i = 0; i < 4; i++) write_reg(DESC_PUSH, 32'h0, error);
    write_reg(CTRL, CTRL_ENABLE, error);
    read_reg(DESC_REFUSED, earlier, error);
    hook = HOOK_READER_READY;
    write_reg(DESC_PUSH, 32'h0, push_error);
    read_reg(DESC_REFUSED, value, error);
    read_reg(HOST_STATUS, count, error);
    check(push_error && value == earlier + 1 && count[2:0] == 3,
          "a push to a full queue is refused even when the reader takes one in that cycle");

    // Interrupt sources, the DONE flag and counters
    phase = "interrupts";
    $display("[apb_regs] %s", phase);
    while (desc_valid) begin
      @(negedge clk);
      desc_ready = 1'b1;
      @(negedge clk);
      desc_ready = 1'b0;
    end
    write_reg(IRQ_STATUS, 32'h1F, error);
    write_reg(DESC_LENGTH, 32'h10, error);
    write_reg(DESC_PUSH, 32'h0, error);
    pulse(desc_ready);
    pulse(reader_done);
    read_reg(IRQ_STATUS, value, error);
    check(value == 0, "a descriptor without IRQ raises no DONE interrupt");
    write_reg(DESC_LENGTH, 32'h10 | LENGTH_IRQ, error);
    write_reg(DESC_PUSH, 32'h0, error);
    pulse(desc_ready);
    pulse(reader_done);
    read_reg(IRQ_STATUS, value, error);
    check(value == 32'h1 && !irq, "a descriptor with IRQ raises DONE, masked from irq_o");
    write_reg(IRQ_ENABLE, 32'h1, error);
    @(negedge clk);
    check(irq, "irq_o rises once DONE is enabled");
    pulse(reader_error);
    pulse(write_error);
    pulse(write_packet);
    read_reg(IRQ_STATUS, value, error);
    check(value == 32'h17, "READ_ERROR, WRITE_ERROR and RESPONSE set their bits");
    write_reg(IRQ_STATUS, 32'h01, error);
    read_reg(IRQ_STATUS, value, error);
    @(negedge clk);
    check(value == 32'h16 && !irq, "W1C clears only the written bit and irq_o falls");
    read_reg(DESC_DONE, value, error);
    read_reg(DESC_ERROR, earlier, error);
    check(value == 2 && earlier == 1, "DESC_DONE and DESC_ERROR count the reader's pulses");
    read_reg(WRITE_ERROR, value, error);
    check(value == 1, "WRITE_ERROR counts the writer's errors");

    // A clear meets a new event of the same bit
    phase = "event wins";
    $display("[apb_regs] %s", phase);
    hook = HOOK_PACKET;
    write_reg(IRQ_STATUS, 32'h10, error);
    read_reg(IRQ_STATUS, value, error);
    check(value[IRQ_RESPONSE], "an event in the cycle of its W1C wins");
    hook = HOOK_WRITE_ERROR;
    write_reg(IRQ_STATUS, 32'h10, error);
    read_reg(IRQ_STATUS, value, error);
    check(!value[IRQ_RESPONSE] && value[IRQ_WRITE_ERROR],
          "an event of another bit does not keep the cleared bit");
    read_reg(WRITE_ERROR, earlier, error);
    hook = HOOK_WRITE_ERROR;
    read_reg(WRITE_ERROR, value, error);
    read_reg(WRITE_ERROR, count, error);
    check(value == earlier && count == earlier + 1,
          "a counter read in the cycle of its event returns the old value");

    // Ring full edge
    phase = "ring full";
    $display("[apb_regs] %s", phase);
    write_reg(IRQ_STATUS, 32'h1F, error);
    @(negedge clk);
    ring_full = 1'b1;
    read_reg(IRQ_STATUS, value, error);
    write_reg(IRQ_STATUS, 32'h08, error);
    read_reg(IRQ_STATUS, earlier, error);
    read_reg(HOST_STATUS, count, error);
    check(value == 32'h08 && earlier == 0 && count[5],
          "RING_FULL is set once when the ring becomes full, not while it stays full");
    @(negedge clk);
    ring_full = 1'b0;
    @(negedge clk);
    ring_full = 1'b1;
    read_reg(IRQ_STATUS, value, error);
    check(value == 32'h08, "RING_FULL is set again after the ring drains and fills");
    ring_full = 1'b0;

    // Ring registers
    phase = "ring registers";
    $display("[apb_regs] %s", phase);
    write_reg(RING_BASE, 32'h8000_0004, error);
    check(error, "a misaligned RING_BASE gives PSLVERR");
    write_reg(RING_SIZE, 32'd48, error);
    check(error, "a RING_SIZE below 64 gives PSLVERR");
    write_reg(RING_SIZE, 32'd72, error);
    check(error, "a misaligned RING_SIZE gives PSLVERR");
    write_reg(RING_SIZE, 32'd256, error);
    write_reg(RING_RPTR, 32'd240, error);
    check(!error && ring_rptr == 240, "RING_RPTR takes an offset inside the ring");
    write_reg(RING_RPTR, 32'd256, error);
    check(error && ring_rptr == 240, "a RING_RPTR at the ring size gives PSLVERR");
    write_reg(RING_RPTR, 32'd24, error);
    check(error, "a misaligned RING_RPTR gives PSLVERR");
    count = 0;
    fork
      write_reg(RING_BASE, 32'h8000_0000, error);
      repeat (6) begin
        @(posedge clk);
        if (ring_init) count++;
      end
    join
    check(!error && count == 1 && ring_rptr == 0 && ring_base == 32'h8000_0000,
          "a RING_BASE write pulses ring_init_o once and returns RING_RPTR to 0");
    ring_wptr = 32'h70;
    read_reg(RING_WPTR, value, error);
    check(value == 32'h70, "RING_WPTR reads the writer's pointer");

    // Soft reset of the network
    phase = "soft reset";
    $display("[apb_regs] %s", phase);
    write_reg(CTRL, 32'h0, error);
    write_reg(DESC_LENGTH, 32'h20, error);
    write_reg(DESC_PUSH, 32'h0, error);
    write_reg(RING_RPTR, 32'h30, error);
    write_reg(IRQ_ENABLE, 32'h0A, error);
    write_reg(CTRL, CTRL_NET_SRST, error);
    read_reg(HOST_STATUS, value, error);
    check(!error && value[6] && value[2:0] == 0,
          "NET_SRST empties the queue and reads as network in reset");
    read_reg(RING_RPTR, value, error);
    read_reg(IRQ_ENABLE, earlier, error);
    check(value == 0 && earlier == 32'h0A, "NET_SRST clears RING_RPTR and keeps IRQ_ENABLE");
    read_reg(DESC_REFUSED, earlier, error);
    write_reg(DESC_PUSH, 32'h0, push_error);
    read_reg(DESC_REFUSED, value, error);
    check(push_error && value == earlier + 1,
          "a push during the network reset is refused and counted");
    write_reg(CTRL, 32'h0, error);
    back_to_back = 1'b1;
    write_reg(DESC_PUSH, 32'h0, push_error);
    back_to_back = 1'b0;
    check(push_error, "a push acting in the first cycle after the release is refused");
    wait_network(1'b1);
    write_reg(DESC_PUSH, 32'h0, push_error);
    read_reg(HOST_STATUS, value, error);
    check(!push_error && value == 32'h1,
          "a push is accepted once HOST_STATUS shows the network up");

    // Network reset meeting a write of the read pointer
    phase = "network reset meets a write";
    $display("[apb_regs] %s", phase);
    hook = HOOK_NET_RESET;
    write_reg(RING_RPTR, 32'h40, error);
    check(ring_rptr == 0, "a network reset in the cycle of a RING_RPTR write wins");
    @(negedge clk);
    net_kill_n = 1'b1;
    wait_network(1'b1);

    // Pin reset in the middle of a transfer, and a transfer in the first cycle after it
    phase = "pin reset";
    $display("[apb_regs] %s", phase);
    write_reg(IRQ_ENABLE, 32'h1F, error);
    fork
      write_reg(DESC_ADDR, 32'h40, error);
      begin
        @(posedge clk);
        @(negedge clk);
        por_n = 1'b0;
      end
    join
    count = 0;
    repeat (5) begin
      @(posedge clk);
      if (pready) count++;
    end
    check(transfer_aborted && count == 0, "PREADY stays low while the pin reset is held");
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = RING_SIZE;
    @(negedge clk);
    penable = 1'b1;
    por_n   = 1'b1;
    count   = 0;
    while (!pready) begin
      @(posedge clk);
      count++;
    end
    value = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    check(value == 64 && !pslverr, "a transfer started in reset completes after the release");
    wait (!reg_rst_n || reg_rst_n);
    @(negedge clk);
    por_n = 1'b0;
    repeat (3) @(negedge clk);
    por_n = 1'b1;
    @(posedge reg_rst_n);
    read_reg(IRQ_ENABLE, value, error);
    check(value == 0 && !error && last_wait_states == 1,
          "the first transfer after the pin reset reads reset values with one wait state");

    // Random traffic against the model
    phase = "random";
    $display("[apb_regs] %s", phase);
    auto_units = 1'b1;
    for (int i = 0; i < RANDOM_TRANSFERS; i++) begin
      logic [11:0] address;
      word_t data;
      int unsigned pick;
      pick = $urandom_range(0, 99);
      address = (pick < 4) ? 12'($urandom() & 12'hFFC) : MAPPED[$urandom_range(0, 15)];
      case ($urandom_range(
          0, 3
      ))
        0: data = $urandom();
        1: data = $urandom() & 32'h0000_03F0;
        2: data = ($urandom() & 32'h0000_0FF0) | ($urandom_range(0, 1) << 31);
        default: data = $urandom_range(0, 31);
      endcase
      if (address == CTRL) data = ($urandom_range(0, 7) == 0) ? CTRL_NET_SRST : CTRL_ENABLE;
      if (address == RING_RPTR) data = ($urandom_range(0, m_ring_size / 16)) * 16;
      if ($urandom_range(0, 40) == 0) hook = hook_e'($urandom_range(1, 6));
      back_to_back = $urandom_range(0, 2) == 0;
      if ($urandom_range(0, 1) == 0) begin
        read_reg(address, value, error);
      end else begin
        apb(1'b1, address, data, ($urandom_range(0, 15) == 0) ? 4'($urandom()) : 4'hF, value,
            error);
      end
      if (net_kill_n == 1'b0) begin
        @(negedge clk);
        net_kill_n = 1'b1;
      end
      if (i == RANDOM_TRANSFERS / 2) begin
        @(negedge clk);
        por_n = 1'b0;
        repeat (3) @(negedge clk);
        por_n = 1'b1;
        @(posedge reg_rst_n);
      end
      repeat ($urandom_range(0, 2)) @(negedge clk);
    end
    auto_units   = 1'b0;
    back_to_back = 1'b0;
    repeat (4) @(negedge clk);
    $display("[apb_regs] random: %0d cycles, %0d pushes, %0d pops, %0d clears met events",
             model_cycles, pushes_accepted, pops, events_met_clear);
    check(pushes_accepted > 100 && pops > 100 && events_met_clear > 0,
          "random traffic pushed, popped and met clears with events");

    check(mismatches == 0, $sformatf("every output matched the model over %0d cycles", model_cycles
          ));
    check(protocol_errors == 0, "PREADY, PRDATA and PSLVERR follow the APB rules");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
