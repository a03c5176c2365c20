// AXI4 memory model

module tb_axi_memory
  import ctm_pkg::*;
  import tb_axi_host_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read address and data
    input  logic                  arvalid_i,
    output logic                  arready_o,
    input  logic [AXI_ADDR_W-1:0] araddr_i,
    input  logic [           7:0] arlen_i,
    input  logic [           2:0] arsize_i,
    input  logic [           1:0] arburst_i,
    input  logic [  AXI_ID_W-1:0] arid_i,
    output logic                  rvalid_o,
    input  logic                  rready_i,
    output logic [AXI_DATA_W-1:0] rdata_o,
    output logic [           1:0] rresp_o,
    output logic                  rlast_o,
    output logic [  AXI_ID_W-1:0] rid_o,

    // Write address, data and response
    input  logic                    awvalid_i,
    output logic                    awready_o,
    input  logic [  AXI_ADDR_W-1:0] awaddr_i,
    input  logic [             7:0] awlen_i,
    input  logic [             2:0] awsize_i,
    input  logic [             1:0] awburst_i,
    input  logic [    AXI_ID_W-1:0] awid_i,
    input  logic                    wvalid_i,
    output logic                    wready_o,
    input  logic [  AXI_DATA_W-1:0] wdata_i,
    input  logic [AXI_DATA_W/8-1:0] wstrb_i,
    input  logic                    wlast_i,
    output logic                    bvalid_o,
    input  logic                    bready_i,
    output logic [             1:0] bresp_o,
    output logic [    AXI_ID_W-1:0] bid_o
);

  localparam int unsigned STRB_W = AXI_DATA_W / 8;

  typedef struct {
    int unsigned     addr;
    int unsigned     beats;
    int unsigned     sent;
    logic [3:0]      id;
    longint unsigned due;
    longint unsigned start;
  } read_request_t;

  typedef struct {
    int unsigned     addr;
    int unsigned     beats;
    logic [3:0]      id;
    longint unsigned start;
  } write_request_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [STRB_W-1:0]     strobe;
    logic                  last;
  } write_beat_t;

  typedef struct {
    logic [1:0]      resp;
    logic [3:0]      id;
    longint unsigned due;
    longint unsigned start;
  } write_response_t;

  // Knobs, set by the testbench between scenarios
  int unsigned                      read_latency_min = 1;
  int unsigned                      read_latency_max = 1;
  bit                               read_latency_to_last = 1'b0;
  int unsigned                      write_latency_min = 1;
  int unsigned                      write_latency_max = 1;
  int unsigned                      ar_stall = 0;
  int unsigned                      r_stall = 0;
  int unsigned                      aw_stall = 0;
  int unsigned                      w_stall = 0;
  int unsigned                      b_stall = 0;
  logic            [           1:0] read_error                  [int unsigned];
  logic            [           1:0] write_error                 [int unsigned];

  // State and statistics
  logic            [AXI_DATA_W-1:0] mem                         [int unsigned];
  read_request_t                    reads                       [$];
  write_request_t                   write_requests              [$];
  write_beat_t                      write_beats                 [$];
  write_response_t                  responses                   [$];
  int unsigned                      write_log                   [$];
  int unsigned                      error_burst_addr            [$];
  int unsigned                      later_at_error              [$];
  int unsigned                      write_bursts;
  int unsigned                      empty_beats;
  int unsigned                      full_bursts;
  int unsigned                      max_writes_outstanding;
  int unsigned                      read_bursts;
  int unsigned                      read_total_at_set;
  longint unsigned                  read_total_min;
  longint unsigned                  read_total_max;
  longint unsigned                  write_total_min;
  longint unsigned                  write_total_max;
  int unsigned                      reads_outstanding;
  int unsigned                      writes_outstanding;
  int unsigned                      max_reads_outstanding;
  int unsigned                      read_errors_sent;
  int unsigned                      write_errors_sent;
  int unsigned                      protocol_errors;
  longint unsigned                  cycle;
  random_source                     rng;

  initial rng = new(77);

  function automatic void protocol_error(string message);
    protocol_errors++;
    $display("[%0d] memory: ERROR %s", cycle, message);
  endfunction

  // Backdoor access for the testbench
  function automatic logic [AXI_DATA_W-1:0] peek(int unsigned beat_index);
    return mem.exists(beat_index) ? mem[beat_index] : background_beat(beat_index);
  endfunction

  function automatic void poke(int unsigned beat_index, logic [AXI_DATA_W-1:0] data);
    mem[beat_index] = data;
  endfunction

  function automatic void clear_statistics();
    max_reads_outstanding = reads_outstanding;
    max_writes_outstanding = writes_outstanding;
    read_errors_sent = 0;
    write_errors_sent = 0;
    write_log.delete();
    error_burst_addr.delete();
    later_at_error.delete();
    write_bursts = 0;
    empty_beats = 0;
    full_bursts = 0;
    read_bursts = 0;
    read_total_at_set = 0;
    read_total_min = '1;
    read_total_max = 0;
    write_total_min = '1;
    write_total_max = 0;
  endfunction

  function automatic int unsigned draw(int unsigned low, int unsigned high);
    return (high <= low) ? low : rng.range(low, high);
  endfunction

  // Apply every write whose address and data have both arrived
  function automatic void apply_writes();
    while ((write_requests.size() != 0) && (write_beats.size() >= write_requests[0].beats)) begin
      write_request_t                   request;
      write_response_t                  response;
      logic            [AXI_DATA_W-1:0] line;
      request = write_requests.pop_front();
      response.resp = RESP_OKAY;
      response.id = request.id;
      for (int unsigned b = 0; b < request.beats; b++) begin
        write_beat_t beat;
        int unsigned index;
        beat  = write_beats.pop_front();
        index = request.addr / BEAT_BYTES + b;
        if (beat.last != (b == request.beats - 1)) protocol_error("WLAST not on the last beat");
        line = peek(index);
        for (int i = 0; i < STRB_W; i++) begin
          if (beat.strobe[i]) line[i*8+:8] = beat.data[i*8+:8];
        end
        mem[index] = line;
        if (beat.strobe != '0) write_log.push_back(index);
        else empty_beats++;
        if (write_error.exists(index)) begin
          response.resp = write_error[index];
          write_error.delete(index);
        end
      end
      if (response.resp != RESP_OKAY) error_burst_addr.push_back(request.addr);
      write_bursts++;
      if (request.beats == BURST_BEATS) full_bursts++;

      // Count the latency from the address handshake, but never answer before the last beat
      response.start = request.start;
      response.due   = request.start - 1 + draw(write_latency_min, write_latency_max);
      if (response.due < cycle) response.due = cycle;
      responses.push_back(response);
    end
  endfunction

  // Present the next read beat
  task automatic offer_read_beat();
    read_request_t request;
    int unsigned   index;
    rvalid_o <= 1'b0;
    if ((reads.size() == 0) || (cycle < reads[0].due) || rng.chance(r_stall)) return;
    request = reads[0];
    index   = request.addr / BEAT_BYTES + request.sent;
    rvalid_o <= 1'b1;
    rid_o <= request.id;
    rlast_o <= request.sent == request.beats - 1;
    if (read_error.exists(index)) begin
      rresp_o <= read_error[index];
      rdata_o <= ERROR_DATA;
    end else begin
      rresp_o <= RESP_OKAY;
      rdata_o <= peek(index);
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      write_requests.delete();
      write_beats.delete();
      responses.delete();
      reads_outstanding  = 0;
      writes_outstanding = 0;
      arready_o <= 1'b0;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      rvalid_o  <= 1'b0;
      bvalid_o  <= 1'b0;
    end else begin
      cycle++;

      // Take read requests
      if (arvalid_i && arready_o) begin
        read_request_t request;
        request.addr = araddr_i;
        request.beats = int'(arlen_i) + 1;
        request.sent = 0;
        request.id = arid_i;
        request.due = cycle - 1 + draw(read_latency_min, read_latency_max);
        request.start = cycle;

        // Place the last beat, rather than the first, at the drawn latency
        if (read_latency_to_last) request.due -= request.beats - 1;
        reads.push_back(request);
        reads_outstanding++;
        if (reads_outstanding > max_reads_outstanding) max_reads_outstanding = reads_outstanding;
        if (reads_outstanding > MAX_READS) protocol_error("more than eight reads outstanding");
      end

      // Send read data in request order
      if (rvalid_o && rready_i) begin
        if (reads[0].id != rid_o) protocol_error("read ID mixed up");
        if (rresp_o != RESP_OKAY) read_errors_sent++;
        reads[0].sent++;
        if (rlast_o) begin
          if (cycle - reads[0].start < read_total_min) read_total_min = cycle - reads[0].start;
          if (cycle - reads[0].start > read_total_max) read_total_max = cycle - reads[0].start;
          if (cycle - reads[0].start == read_latency_max) read_total_at_set++;
          read_bursts++;
          void'(reads.pop_front());
          reads_outstanding--;
        end
      end
      if (!(rvalid_o && !rready_i)) offer_read_beat();

      // Take write requests and data
      if (awvalid_i && awready_o) begin
        write_request_t request;
        request.addr = awaddr_i;
        request.beats = int'(awlen_i) + 1;
        request.id = awid_i;
        request.start = cycle;
        write_requests.push_back(request);
        writes_outstanding++;
        if (writes_outstanding > max_writes_outstanding)
          max_writes_outstanding = writes_outstanding;
        if (writes_outstanding > MAX_READS) protocol_error("more than eight writes outstanding");
      end
      if (wvalid_i && wready_o) begin
        write_beat_t beat;
        beat.data   = wdata_i;
        beat.strobe = wstrb_i;
        beat.last   = wlast_i;
        write_beats.push_back(beat);
      end
      apply_writes();

      // Return write responses in order
      if (bvalid_o && bready_i) begin
        if (bresp_o != RESP_OKAY) begin
          write_errors_sent++;
          later_at_error.push_back(writes_outstanding - 1);
        end
        if (cycle - responses[0].start < write_total_min)
          write_total_min = cycle - responses[0].start;
        if (cycle - responses[0].start > write_total_max)
          write_total_max = cycle - responses[0].start;
        void'(responses.pop_front());
        writes_outstanding--;
      end
      if (!(bvalid_o && !bready_i)) begin
        bvalid_o <= 1'b0;
        if ((responses.size() != 0) && (cycle >= responses[0].due) && !rng.chance(b_stall)) begin
          bvalid_o <= 1'b1;
          bresp_o  <= responses[0].resp;
          bid_o    <= responses[0].id;
        end
      end

      arready_o <= !rng.chance(ar_stall);
      awready_o <= !rng.chance(aw_stall);
      wready_o  <= !rng.chance(w_stall);
    end
  end

  // Check the manager's handshakes
  property held(logic valid, logic ready, logic [255:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  ar_held :
  assert property (held(
      arvalid_i, arready_o, 256'({araddr_i, arlen_i, arsize_i, arburst_i, arid_i})
  ))
  else protocol_error("AR changed before its handshake");
  aw_held :
  assert property (held(
      awvalid_i, awready_o, 256'({awaddr_i, awlen_i, awsize_i, awburst_i, awid_i})
  ))
  else protocol_error("AW changed before its handshake");
  w_held :
  assert property (held(wvalid_i, wready_o, 256'({wdata_i, wstrb_i, wlast_i})))
  else protocol_error("W changed before its handshake");

  // Check burst shape and the 4 KB rule
  ar_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arvalid_i |-> arburst_i == 2'b01 && arsize_i == 3'd4 && arlen_i < 8'(BURST_BEATS) &&
      araddr_i[3:0] == 4'h0 && (int'(araddr_i[11:0]) + (int'(arlen_i) + 1) * BEAT_BYTES <= 4096))
  else protocol_error("illegal read burst");
  aw_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      awvalid_i |-> awburst_i == 2'b01 && awsize_i == 3'd4 && awlen_i < 8'(BURST_BEATS) &&
      awaddr_i[3:0] == 4'h0 && (int'(awaddr_i[11:0]) + (int'(awlen_i) + 1) * BEAT_BYTES <= 4096))
  else protocol_error("illegal write burst");

  // No request while the interconnect is in reset
  idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !arvalid_i && !awvalid_i && !wvalid_i)
  else protocol_error("request while the interconnect is in reset");

endmodule
