// AXI host testbench classes

package tb_axi_host_pkg;

  import ctm_pkg::*;

  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned WORDS_PER_BEAT = AXI_DATA_W / 32;
  localparam int unsigned MAX_READS = 8;
  localparam int unsigned BURST_BEATS = 16;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam word_t POISON = 32'hA5C3_5A3C;
  localparam logic [AXI_DATA_W-1:0] ERROR_DATA = {4{32'hDEAD_BEEF}};

  // Draw numbers from a seeded xorshift
  class random_source;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 64'h1;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[63:32];
    endfunction

    function int unsigned below(int unsigned bound);
      return (bound == 0) ? 0 : next() % bound;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // Fill unwritten memory with a hash of the word address
  function automatic word_t background_word(int unsigned word_index);
    int unsigned x;
    x = word_index * 32'h9E37_79B1 + 32'h7F4A_7C15;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    return x;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] background_beat(int unsigned beat_index);
    logic [AXI_DATA_W-1:0] beat;
    for (int i = 0; i < WORDS_PER_BEAT; i++) begin
      beat[i*32+:32] = background_word(beat_index * WORDS_PER_BEAT + i);
    end
    return beat;
  endfunction

  // Software view of one descriptor
  typedef struct {
    int unsigned addr;
    int unsigned length;
    int          error_beat;
    int unsigned words_taken;
    bit          cut_seen;
  } read_job_t;

  // One response packet as the egress sends it
  class packet;
    word_t words[$];
    bit    may_drop;

    // Draw a header with the length field, then its words and a CRC slot
    function new(random_source rng, int unsigned length = 0, pkt_type_e kind = PKT_STATUS_RSP);
      if (length == 0) length = rng.range(1, RSP_MAX - 1);
      words.push_back(make_hdr(kind, 4'h0, 16'(length)));
      repeat (length + 1) words.push_back(rng.next());
      may_drop = 1'b0;
    endfunction
  endclass

endpackage
