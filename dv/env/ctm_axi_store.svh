// AXI memory contents and settings

// Error response for an address range, on reads, writes or both
class ctm_axi_fault;
  longint unsigned low;
  longint unsigned high;
  bit [1:0] resp;
  bit on_read;
  bit on_write;
endclass

class ctm_axi_store;
  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlverr = 2'b10;
  localparam bit [1:0] RespDecerr = 2'b11;
  localparam int unsigned BeatBytes = 16;

  // Contents by beat address (byte address divided by 16)
  bit [127:0] beats[longint unsigned];

  // Latency in network cycles from the address handshake to the first read beat or the response
  int read_latency_min;
  int read_latency_max;
  int write_latency_max;

  // With read_to_last set, the read latency runs from the AR handshake to the RLAST beat, so the
  // first beat comes earlier by the burst length
  bit read_to_last;

  // Cycles from the AW handshake to BVALID when positive. At 0 the response follows the last data
  // beat after a random wait of up to write_latency_max.
  int write_latency;

  // Address range that every write burst must stay inside, unchecked while empty
  longint unsigned write_low;
  longint unsigned write_high;

  // Stall probabilities in percent, for each ready or valid the model drives
  int ar_stall;
  int r_stall;
  int aw_stall;
  int w_stall;
  int b_stall;

  // Largest number of read bursts accepted before the address channel waits
  int read_accept;

  ctm_axi_fault faults[$];
  int unsigned state;

  // Figures kept by the model
  longint cycle;
  longint read_beats;
  longint read_bursts;
  longint write_beats;
  longint write_bursts;
  longint write_words;
  longint read_errors;
  longint write_errors;
  int outstanding_reads;
  int writes_open;
  int bursts_awaiting_response;
  int most_outstanding;
  longint first_read_cycle;
  longint last_read_cycle;
  int latency_seen_max;
  int errors;
  int muted_beats;
  longint rready_low;
  longint r_waiting;
  int note_unmatched_mute;

  function new();
    state = 32'h2545_F491;
    read_accept = 16;
    write_low = 0;
    write_high = 0;
    calm();
    clear_figures();
  endfunction

  // No stalls and the shortest latency
  function void calm();
    read_latency_min = 1;
    read_latency_max = 1;
    read_to_last = 0;
    write_latency_max = 1;
    write_latency = 0;
    ar_stall = 0;
    r_stall = 0;
    aw_stall = 0;
    w_stall = 0;
    b_stall = 0;
  endfunction

  // Random latency up to the given bound and stalls on every channel
  function void rough(int latency_max, int stall_percent);
    read_latency_min = 1;
    read_latency_max = latency_max;
    read_to_last = 0;
    write_latency_max = latency_max;
    write_latency = 0;
    ar_stall = stall_percent;
    r_stall = stall_percent;
    aw_stall = stall_percent;
    w_stall = stall_percent;
    b_stall = stall_percent;
  endfunction

  function void clear_figures();
    read_beats = 0;
    read_bursts = 0;
    write_beats = 0;
    write_bursts = 0;
    write_words = 0;
    read_errors = 0;
    write_errors = 0;
    most_outstanding = 0;
    first_read_cycle = -1;
    last_read_cycle = -1;
    latency_seen_max = 0;
    rready_low = 0;
    r_waiting = 0;
  endfunction

  function void seed(int unsigned value);
    state = value == 0 ? 32'h2545_F491 : value;
  endfunction

  function int unsigned random(int unsigned limit);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return limit == 0 ? 0 : state % limit;
  endfunction

  function bit stall(int percent);
    return percent > 0 && random(100) < percent;
  endfunction

  function int read_latency();
    return read_latency_min + random(read_latency_max - read_latency_min + 1);
  endfunction

  // Backdoor access by 32-bit word, little-endian within each beat
  function void write_word(longint unsigned address, bit [31:0] value);
    bit [127:0] beat;
    longint unsigned key;
    key = address / BeatBytes;
    beat = beats.exists(key) ? beats[key] : '0;
    beat[32*((address/4)%4)+:32] = value;
    beats[key] = beat;
  endfunction

  function bit [31:0] read_word(longint unsigned address);
    longint unsigned key;
    key = address / BeatBytes;
    return beats.exists(key) ? beats[key][32*((address/4)%4)+:32] : unfilled(address);
  endfunction

  // Recognizable filler for bytes never written
  function bit [31:0] unfilled(longint unsigned address);
    return 32'hBAD0_0000 | 32'(address[15:0]);
  endfunction

  function bit [127:0] read_beat(longint unsigned address);
    bit [127:0] beat;
    for (int k = 0; k < 4; k++) beat[32*k+:32] = read_word((address & ~64'hF) + 4 * k);
    return beat;
  endfunction

  function void write_beat(longint unsigned address, bit [127:0] data, bit [15:0] strobe);
    bit [127:0] beat;
    longint unsigned key;
    key  = address / BeatBytes;
    beat = read_beat(address);
    for (int b = 0; b < 16; b++) if (strobe[b]) beat[8*b+:8] = data[8*b+:8];
    beats[key] = beat;
  endfunction

  function void fill(longint unsigned low, longint unsigned high, bit [31:0] value);
    for (longint unsigned a = low; a < high; a += 4) write_word(a, value);
  endfunction

  // Error responses
  function void add_fault(longint unsigned low, longint unsigned high, bit [1:0] resp, bit on_read,
                          bit on_write);
    ctm_axi_fault f;
    f = new();
    f.low = low;
    f.high = high;
    f.resp = resp;
    f.on_read = on_read;
    f.on_write = on_write;
    faults.push_back(f);
  endfunction

  function void clear_faults();
    faults.delete();
  endfunction

  function bit [1:0] response(longint unsigned address, bit write);
    foreach (faults[i]) begin
      if (address >= faults[i].low && address < faults[i].high &&
          (write ? faults[i].on_write : faults[i].on_read)) begin
        return faults[i].resp;
      end
    end
    return RespOkay;
  endfunction

  // Read beats per network cycle between the first and the last read beat
  function real read_rate();
    if (read_beats < 2 || last_read_cycle <= first_read_cycle) return 0.0;
    return real'(read_beats - 1) / real'(last_read_cycle - first_read_cycle);
  endfunction
endclass
