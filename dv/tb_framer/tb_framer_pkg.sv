// Framer testbench classes

package tb_framer_pkg;

  import ctm_pkg::*;

  import "DPI-C" function int unsigned ctm_zlib_crc32_byte(
    input int unsigned  crc,
    input byte unsigned data
  );

  import "DPI-C" function int unsigned ctm_zlib_crc32_word(
    input int unsigned crc,
    input int unsigned word
  );

  localparam int unsigned COUNTER_MAX = 16'hFFFF;

  // Link event, a word or a cut that comes before the next word
  typedef struct packed {
    logic  cut;
    word_t data;
  } link_item_t;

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

  // Stall one handshake side with single bubbles and longer stretches
  class pacer;
    int unsigned percent;
    int unsigned burst_percent;
    int unsigned burst_max;
    local int unsigned run;

    function new(int unsigned percent = 0, int unsigned burst_percent = 0,
                 int unsigned burst_max = 40);
      this.percent = percent;
      this.burst_percent = burst_percent;
      this.burst_max = burst_max;
      run = 0;
    endfunction

    function bit stall(random_source rng);
      if (run != 0) begin
        run--;
        return 1'b1;
      end
      if ((burst_percent != 0) && rng.chance(burst_percent)) begin
        run = rng.range(1, burst_max);
        return 1'b1;
      end
      return (percent != 0) && rng.chance(percent);
    endfunction
  endclass

  // Compute the header CRC-8 (x^8 + x^2 + x + 1, zero start) a byte at a time
  function automatic bit [7:0] header_crc8(bit [23:0] fields);
    bit [7:0] crc;
    crc = 8'h00;
    for (int b = 2; b >= 0; b--) begin
      crc = crc ^ fields[b*8+:8];
      repeat (8) crc = crc[7] ? ((crc << 1) ^ 8'h07) : (crc << 1);
    end
    return crc;
  endfunction

  function automatic word_t build_header(bit [3:0] ptype, bit [3:0] aux, bit [15:0] length);
    return {ptype, header_crc8({ptype, aux, length}), aux, length};
  endfunction

  function automatic bit header_passes(word_t word);
    return word[27:20] == header_crc8({word[31:28], word[19:0]});
  endfunction

  function automatic bit is_sync_word(word_t word);
    return (word == SYNC_WORD0) || (word == SYNC_WORD1) || (word == SYNC_WORD2);
  endfunction

  // Model the framing rules
  class framer_model;
    typedef enum {
      Hunt,
      Boundary,
      Payload,
      CrcWord
    } state_e;

    state_e state;
    int unsigned sync_seen;
    int unsigned remaining;
    int unsigned crc;
    int unsigned words;
    int unsigned link_errors;
    int unsigned header_errors;
    mailbox #(frm_t) expected;

    function new();
      expected = new();
      reset();
    endfunction

    function void reset();
      frm_t stale;
      state = Hunt;
      sync_seen = 0;
      remaining = 0;
      crc = 0;
      words = 0;
      link_errors = 0;
      header_errors = 0;
      while (expected.try_get(
          stale
      ) != 0) begin
      end
    endfunction

    function bit synced();
      return state != Hunt;
    endfunction

    local function void emit(frm_kind_e kind, bit good, word_t data);
      frm_t beat;
      beat.kind = kind;
      beat.good = good;
      beat.data = data;
      void'(expected.try_put(beat));
    endfunction

    function void cut();
      if (link_errors < COUNTER_MAX) link_errors++;
      if ((state == Payload) || (state == CrcWord)) emit(FRM_ERR, 1'b0, {24'h0, ERR_CUT});
      state = Hunt;
      sync_seen = 0;
    endfunction

    function void word(word_t data);
      words++;
      case (state)
        Hunt: begin
          if (data == SYNC_WORD0) sync_seen = 1;
          else if ((sync_seen == 1) && (data == SYNC_WORD1)) sync_seen = 2;
          else if ((sync_seen == 2) && (data == SYNC_WORD2)) begin
            sync_seen = 0;
            state = Boundary;
          end else sync_seen = 0;
        end
        Boundary: begin
          if ((data == 0) || is_sync_word(data)) begin
          end else if (header_passes(data) && (data[31:28] != 4'h0) && (data[31:28] != 4'hF)) begin
            emit(FRM_HDR, 1'b1, data);
            crc = ctm_zlib_crc32_word(0, data);
            remaining = data[15:0];
            state = (remaining == 0) ? CrcWord : Payload;
          end else begin
            emit(FRM_ERR, 1'b0, {data[31:8], ERR_HDR_CHECK});
            if (header_errors < COUNTER_MAX) header_errors++;
            state = Hunt;
            sync_seen = 0;
          end
        end
        Payload: begin
          emit(FRM_DATA, 1'b1, data);
          crc = ctm_zlib_crc32_word(crc, data);
          remaining--;
          if (remaining == 0) state = CrcWord;
        end
        CrcWord: begin
          emit(FRM_CRC, data == crc, data);
          state = Boundary;
        end
      endcase
    endfunction
  endclass

  // Build the link stream as the ATE sends it, feeding the model as it goes
  class stream_builder;
    random_source rng;
    framer_model model;
    link_item_t items[$];
    word_t recovery_headers[$];
    bit allow_full_sync;
    int unsigned packets;
    int unsigned header_faults;
    int unsigned crc_faults;
    int unsigned cuts;

    function new(random_source rng, framer_model model);
      this.rng = rng;
      this.model = model;
      allow_full_sync = 1'b0;
      packets = 0;
      header_faults = 0;
      crc_faults = 0;
      cuts = 0;
    endfunction

    function void put_word(word_t data);
      link_item_t item;
      item.cut  = 1'b0;
      item.data = data;
      items.push_back(item);
      model.word(data);
    endfunction

    function void put_cut();
      link_item_t item;
      item.cut  = 1'b1;
      item.data = '0;
      items.push_back(item);
      model.cut();
      cuts++;
    endfunction

    function void put_idle(int unsigned count);
      repeat (count) put_word('0);
    endfunction

    function void put_sync();
      put_word(SYNC_WORD0);
      put_word(SYNC_WORD1);
      put_word(SYNC_WORD2);
    endfunction

    function word_t random_header(int unsigned max_length);
      return build_header(4'(rng.range(1, 6)), 4'(rng.next()), 16'(rng.range(0, max_length)));
    endfunction

    // Fill with scan-like data, zero runs ending in a passing header, and stray sync words
    function void fill_payload(ref word_t payload[$], input int unsigned length, input bit tricky);
      payload.delete();
      while (payload.size() < length) begin
        int unsigned pick;
        pick = rng.below(100);
        if (tricky && (pick < 12)) begin
          repeat (rng.range(1, 12)) payload.push_back('0);
          payload.push_back(random_header(40));
        end else if (tricky && (pick < 16)) begin
          payload.push_back(rng.chance(50) ? SYNC_WORD0 : SYNC_WORD1);
          payload.push_back(rng.chance(50) ? SYNC_WORD1 : SYNC_WORD2);
        end else if (tricky && allow_full_sync && (pick < 17)) begin
          payload.push_back(SYNC_WORD0);
          payload.push_back(SYNC_WORD1);
          payload.push_back(SYNC_WORD2);
        end else if (pick < 30) begin
          payload.push_back('0);
        end else begin
          payload.push_back(rng.next());
        end
      end
      while (payload.size() > length) void'(payload.pop_back());
    endfunction

    // Send one packet. A cut at position k comes after the first k words of the packet.
    function void put_packet(bit [3:0] ptype, bit [3:0] aux, int unsigned length,
                             word_t header_flip = '0, bit corrupt_crc = 1'b0, int cut_at = -1,
                             bit tricky = 1'b1);
      word_t packet[$];
      word_t payload[$];
      int unsigned crc;

      fill_payload(payload, length, tricky);
      packet.push_back(build_header(ptype, aux, 16'(length)));
      foreach (payload[i]) packet.push_back(payload[i]);
      crc = 0;
      foreach (packet[i]) crc = ctm_zlib_crc32_word(crc, packet[i]);
      packet.push_back(crc);

      // Inject faults after the CRC is known
      if (header_flip != '0) begin
        packet[0] = packet[0] ^ header_flip;
        header_faults++;
      end
      if (corrupt_crc) begin
        int unsigned index;
        index = rng.range(1, packet.size() - 1);
        packet[index] = packet[index] ^ (32'h1 << rng.below(32));
        crc_faults++;
      end

      foreach (packet[i]) begin
        if (i == cut_at) begin
          put_cut();
          return;
        end
        put_word(packet[i]);
      end
      packets++;
    endfunction

    function void put_clean_packet(int unsigned max_length);
      put_packet(4'(rng.range(1, 6)), 4'(rng.next()), rng.range(0, max_length));
    endfunction

    // Send words a hunting framer must discard, then a sync sequence and a marked packet
    function void put_recovery(bit allow_cut);
      repeat (rng.range(
          0, 2
      )) begin
        put_idle(rng.range(0, 6));
        put_clean_packet(30);
      end
      if (allow_cut && rng.chance(20)) put_cut();
      put_idle(rng.range(0, 4));

      // Restart the sequence from its middle now and then
      case (rng.below(
          8
      ))
        0: put_word(SYNC_WORD0);
        1: begin
          put_word(SYNC_WORD0);
          put_word(SYNC_WORD1);
        end
        default: begin
        end
      endcase
      put_sync();
      put_idle(rng.range(0, 2));
      recovery_headers.push_back(build_header(
                                 4'(rng.range(1, 6)), 4'(rng.next()), 16'(rng.range(0, 20))));
      put_packet(recovery_headers[$][31:28], recovery_headers[$][19:16], recovery_headers[$][15:0]);
    endfunction

    function word_t random_flip();
      word_t flip;
      flip = '0;
      repeat (rng.range(1, 3)) flip[rng.below(32)] = 1'b1;
      return flip;
    endfunction

    // Mix traffic with every kind of fault
    function void random_program(int unsigned count, int unsigned long_percent);
      repeat (rng.below(8)) put_word(rng.chance(50) ? '0 : rng.next());
      put_sync();
      repeat (count) begin
        int unsigned gap_pick;
        int unsigned fault;
        int unsigned length;
        bit [3:0] ptype;

        gap_pick = rng.below(100);
        if (gap_pick < 35) put_idle(0);
        else if (gap_pick < 75) put_idle(rng.range(1, 3));
        else if (gap_pick < 95) put_idle(rng.range(4, 20));
        else put_idle(rng.range(21, 100));
        if (rng.chance(4)) put_sync();

        if (rng.chance(90)) ptype = 4'(rng.range(1, 6));
        else ptype = 4'(rng.range(7, 14));
        if (rng.chance(long_percent)) length = rng.range(301, 3000);
        else if (rng.chance(60)) length = rng.range(0, 16);
        else length = rng.range(17, 300);

        fault = rng.below(100);
        if (fault < 6) begin
          put_packet(ptype, 4'(rng.next()), length, random_flip());
          put_recovery(1'b1);
        end else if (fault < 9) begin
          put_packet(ptype, 4'(rng.next()), length, 32'h1 << rng.below(16));
          put_recovery(1'b1);
        end else if (fault < 17) begin
          put_packet(ptype, 4'(rng.next()), length, '0, 1'b1);
        end else if (fault < 21) begin
          put_packet(ptype, 4'(rng.next()), length, '0, 1'b0, rng.range(1, length + 1));
          put_recovery(1'b1);
        end else if (fault < 23) begin
          put_cut();
          put_recovery(1'b1);
        end else if (fault < 24) begin
          put_word(build_header(rng.chance(50) ? 4'h0 : 4'hF, 4'(rng.next()), 16'(rng.range(1, 100))
                   ));
          header_faults++;
          put_recovery(1'b0);
        end else begin
          put_packet(ptype, 4'(rng.next()), length);
        end
      end
      put_idle(rng.range(0, 3));
    endfunction
  endclass

endpackage
