// Packet formats and helpers

localparam int unsigned MaxEp = 136;
localparam int unsigned Chans = 16;
localparam int unsigned MaxLen = 2048;
localparam int unsigned NumCommon = 4;
localparam bit [7:0] RootId = 8'hFF;

typedef bit [MaxLen-1:0] chain_bits_t;

// Packet types
localparam bit [3:0] PktCfg = 4'd1;
localparam bit [3:0] PktShift = 4'd2;
localparam bit [3:0] PktLaunch = 4'd3;
localparam bit [3:0] PktUnload = 4'd4;
localparam bit [3:0] PktStatus = 4'd5;
localparam bit [3:0] PktWrap = 4'd6;
localparam bit [3:0] PktSign = 4'd7;
localparam bit [3:0] RspCfgDone = 4'd8;
localparam bit [3:0] RspStatus = 4'd9;
localparam bit [3:0] RspUnload = 4'd10;
localparam bit [3:0] RspWrap = 4'd11;
localparam bit [3:0] RspError = 4'd12;
localparam bit [3:0] RspSign = 4'd13;
localparam bit [3:0] PktRlshift = 4'd14;

// A response type, which no input packet uses, for the unknown-type injections
localparam bit [3:0] PktUnused = RspSign;

localparam bit [31:0] SyncWord0 = 32'hF5A5_C33C;
localparam bit [31:0] SyncWord1 = 32'hFA5A_3CC3;
localparam bit [31:0] SyncWord2 = 32'hF0F0_9669;

// Registers
localparam bit [7:0] RegTileCtl = 8'h00;
localparam bit [7:0] RegClear = 8'h04;
localparam bit [7:0] RegEpGroup = 8'h10;
localparam bit [7:0] RegEpShape = 8'h11;
localparam bit [7:0] RegEpLength = 8'h12;
localparam bit [7:0] RegEpTimeout = 8'h13;

// Wrapped cores on the last hop: a 10-byte LIFO behind the first, registered logic behind the rest
localparam int unsigned LifoIn = 10;
localparam int unsigned LifoOut = 10;
localparam int unsigned LifoDepth = 10;
localparam bit [LifoIn-1:0] LifoSafeIn = 10'h05A;
localparam bit [LifoOut-1:0] LifoSafeOut = 10'h2C3;
localparam bit [LifoIn-1:0] LifoFuncIn = 10'h1E7;
// Push and pop low, so that a running functional clock leaves the LIFO as it is
localparam bit [LifoIn-1:0] LifoFuncInStill = 10'h0E7;
localparam int unsigned RegIn = 8;
localparam int unsigned RegOut = 8;
localparam bit [RegIn-1:0] RegSafeIn = 8'hA5;
localparam bit [RegOut-1:0] RegSafeOut = 8'h69;
localparam bit [RegIn-1:0] RegFuncIn = 8'h3B;
localparam bit [7:0] RegMix = 8'h96;

// Wrapper instructions
localparam bit [3:0] WsBypass = 4'h0;
localparam bit [3:0] WsExtest = 4'h1;
localparam bit [3:0] WsIntest = 4'h2;
localparam bit [3:0] WsSafe = 4'h3;
localparam bit [3:0] WsClamp = 4'h4;

// WRAP operations
localparam bit [3:0] WopReset = 4'h0;
localparam bit [3:0] WopWir = 4'h1;
localparam bit [3:0] WopWdr = 4'h2;
localparam bit [3:0] WopUpdate = 4'h3;
localparam bit [3:0] WopCapture = 4'h4;
localparam bit [3:0] WopTransfer = 4'h5;

// Response modes of EP_SHAPE
localparam bit [1:0] ModeOff = 2'd0;
localparam bit [1:0] ModeCompare = 2'd1;
localparam bit [1:0] ModeSign = 2'd2;
localparam bit [1:0] ModeSignUnmasked = 2'd3;

// SIGN_RSP codes
localparam bit [7:0] SignPass = 8'd0;
localparam bit [7:0] SignFail = 8'd1;
localparam bit [7:0] SignVoid = 8'd2;
localparam bit [7:0] SignDown = 8'd3;
localparam bit [7:0] SignUnchecked = 8'd4;

// ERROR codes
localparam bit [7:0] ErrHeader = 8'd1;
localparam bit [7:0] ErrCrc = 8'd2;
localparam bit [7:0] ErrLength = 8'd3;
localparam bit [7:0] ErrType = 8'd4;
localparam bit [7:0] ErrCut = 8'd5;
localparam bit [7:0] ErrEncoding = 8'd6;

// CRC-8 (x^8 + x^2 + x + 1) over {type, aux, length}, most significant bit first
function automatic bit [7:0] header_check(bit [3:0] kind, bit [3:0] aux, bit [15:0] length);
  bit [23:0] field;
  bit [ 7:0] crc;
  field = {kind, aux, length};
  crc   = '0;
  for (int i = 23; i >= 0; i--) begin
    bit feedback;
    feedback = crc[7] ^ field[i];
    crc = {crc[6:0], 1'b0};
    if (feedback) crc ^= 8'h07;
  end
  return crc;
endfunction

function automatic bit [31:0] make_header(bit [3:0] kind, bit [3:0] aux, bit [15:0] length);
  return {kind, header_check(kind, aux, length), aux, length};
endfunction

function automatic bit header_ok(bit [31:0] word);
  return word[27:20] == header_check(word[31:28], word[19:16], word[15:0]);
endfunction

// Bits per shift cycle of a response mode
function automatic int cycle_bits(bit [1:0] mode, int chains);
  case (mode)
    ModeCompare: return 3 * chains;
    ModeSign: return 2 * chains;
    default: return chains;
  endcase
endfunction

// MISR input word: chain k at bits k and 31 - k
function automatic bit [31:0] misr_input(bit [15:0] entered);
  bit [31:0] value;
  for (int k = 0; k < 16; k++) begin
    value[k] = entered[k];
    value[31-k] = entered[k];
  end
  return value;
endfunction

// One MISR step in Galois form with x^32 + x^22 + x^2 + x + 1
function automatic bit [31:0] misr_step(bit [31:0] value, bit [15:0] entered);
  bit leaving;
  leaving = value[31];
  value = value << 1;
  if (leaving) value ^= 32'h0040_0007;
  return value ^ misr_input(entered);
endfunction

// Steps of the worked example from zero: three chains, scan-out and mask as chains 2, 1 and 0
function automatic string misr_example_error();
  bit [2:0] scan_out[4] = '{3'b011, 3'b111, 3'b100, 3'b110};
  bit [2:0] mask[4] = '{3'b111, 3'b101, 3'b111, 3'b011};
  bit [31:0] masked[4] = '{32'hC000_0003, 32'h2040_0004, 32'h6080_000C, 32'h8100_001A};
  bit [31:0] unmasked[4] = '{32'hC000_0003, 32'h6040_0006, 32'hE080_0008, 32'hA140_0011};
  bit [31:0] with_mask;
  bit [31:0] without_mask;
  with_mask = 0;
  without_mask = 0;
  for (int t = 0; t < 4; t++) begin
    with_mask = misr_step(with_mask, 16'(scan_out[t] & mask[t]));
    without_mask = misr_step(without_mask, 16'(scan_out[t]));
    if (with_mask != masked[t]) begin
      return $sformatf("signature mode cycle %0d gives %08h, the example %08h", t, with_mask,
                       masked[t]);
    end
    if (without_mask != unmasked[t]) begin
      return $sformatf("unmasked mode cycle %0d gives %08h, the example %08h", t, without_mask,
                       unmasked[t]);
    end
  end
  return "";
endfunction

// zlib CRC over the header and payload words
function automatic bit [31:0] packet_crc(const ref bit [31:0] words[$], input int count);
  int unsigned crc;
  crc = 0;
  for (int i = 0; i < count; i++) crc = ctm_zlib_crc32_word(crc, words[i]);
  return crc;
endfunction

function automatic int unsigned saturate16(longint unsigned value);
  return value > 65535 ? 65535 : int'(value);
endfunction

// Parse 'h1f, 0x1f or decimal
function automatic int unsigned parse_number(string text);
  if (text.len() > 2 && text.substr(0, 1) == "'h") return text.substr(2, text.len() - 1).atohex();
  if (text.len() > 2 && text.substr(0, 1) == "0x") return text.substr(2, text.len() - 1).atohex();
  if (text.len() > 2 && text.substr(0, 1) == "'d") return text.substr(2, text.len() - 1).atoi();
  return text.atoi();
endfunction

// Split on a separator character, dropping empty fields
function automatic void split(string text, byte separator, ref string fields[$]);
  string current;
  fields.delete();
  current = "";
  for (int i = 0; i < text.len(); i++) begin
    if (text[i] == separator || (separator == " " && (text[i] == "\t" || text[i] == "\r"))) begin
      if (current.len() > 0) fields.push_back(current);
      current = "";
    end else begin
      current = {current, string'(text[i])};
    end
  end
  if (current.len() > 0) fields.push_back(current);
endfunction

// Parse endpoint lists such as all, 0..127 or 130,133
function automatic void parse_ep_list(string text, int unsigned num_ep, ref int eps[$]);
  string parts[$];
  eps.delete();
  if (text == "all") begin
    for (int e = 0; e < num_ep; e++) eps.push_back(e);
    return;
  end
  split(text, ",", parts);
  foreach (parts[i]) begin
    int dots;
    dots = -1;
    for (int k = 0; k + 1 < parts[i].len(); k++) if (parts[i].substr(k, k + 1) == "..") dots = k;
    if (dots > 0) begin
      int first;
      int last;
      first = parts[i].substr(0, dots - 1).atoi();
      last  = parts[i].substr(dots + 2, parts[i].len() - 1).atoi();
      for (int e = first; e <= last; e++) eps.push_back(e);
    end else begin
      eps.push_back(parts[i].atoi());
    end
  end
endfunction

// One response read from the tester output
class ctm_rsp;
  bit [3:0] kind;
  bit [7:0] source;
  bit [15:0] sequence_number;
  bit [7:0] code;
  bit [31:0] data[$];
  realtime arrival;

  function string image();
    string text;
    text = $sformatf("type %0d source 'h%02h seq %0d code %0d data", kind, source, sequence_number,
                     code);
    foreach (data[i]) text = {text, $sformatf(" %08h", data[i])};
    return text;
  endfunction
endclass

typedef class ctm_wrap_model;

// One response the reference model predicts
class ctm_exp;
  bit [3:0] kind;
  bit [7:0] source;
  bit [15:0] sequence_number;
  bit [7:0] code;
  bit [31:0] data[$];
  bit [31:0] care[$];
  bit optional;
  ctm_exp alternative;

  // The alternative is the missed count after a CLEAR that may have run at a stopped domain, or
  // the results without a commit that a flush may have dropped, and the dropped count is a range
  // while a SIGN may have been dropped after a core reset
  bit clear_choice;
  bit commit_choice;
  bit dropped_choice;

  // Data word checked against a range, the upper end set when the response arrives
  int range_word = -1;
  longint unsigned range_low;
  longint unsigned range_high;
  longint range_stream;
  string what;

  // Unload data arrives in chunks and is compared as one stream
  int chunks_seen;
  bit [31:0] collected[$];

  // A WRAP answer may end in a domain-down chunk. When the domain may not have been up, the
  // wrapper state from before the packet is taken back if that answer comes.
  bit down_ok;
  bit down_only;
  ctm_wrap_model wrap;
  ctm_wrap_model wrap_before;
  int wrap_serial;

  // Launches, captures and scan pulses that the endpoint had been sent ahead of this answer
  int launches_ahead;
  int captures_ahead;
  int pulses_ahead;

  // SIGNs sent to the endpoint up to this answer
  int signs_ahead;

  // Further codes that are accepted, and for SIGN_RSP no data check on a void answer
  bit [7:0] codes[$];
  bit sign_answer;

  // Fields checked against a range, kept as word, low bit, width, low and high
  int field_word[$];
  int field_lsb[$];
  int field_width[$];
  longint field_low[$];
  longint field_high[$];

  function new(bit [3:0] kind, bit [7:0] source, string what);
    this.kind   = kind;
    this.source = source;
    this.what   = what;
  endfunction

  function void add(bit [31:0] value, bit [31:0] mask = '1);
    data.push_back(value);
    care.push_back(mask);
  endfunction

  // Check a field against LOW to HIGH in place of its data bits
  function void add_field(int word, int lsb, int width, longint low, longint high);
    bit [31:0] bits;
    bits = ((33'd1 << width) - 1) << lsb;
    care[word] &= ~bits;
    data[word] &= ~bits;
    field_word.push_back(word);
    field_lsb.push_back(lsb);
    field_width.push_back(width);
    field_low.push_back(low);
    field_high.push_back(high);
  endfunction

  // Raise the upper end of a field by AMOUNT, turning an exact field into a range first
  function void widen(int word, int lsb, int width, int amount);
    longint limit;
    limit = (longint'(1) << width) - 1;
    if (word >= data.size()) return;
    foreach (field_word[i]) begin
      if (field_word[i] == word && field_lsb[i] == lsb) begin
        field_high[i] = field_high[i] + amount > limit ? limit : field_high[i] + amount;
        return;
      end
    end
    if (((care[word] >> lsb) & limit) == 0) return;
    begin
      longint value;
      value = (data[word] >> lsb) & limit;
      add_field(word, lsb, width, value, value + amount > limit ? limit : value + amount);
    end
  endfunction

  // Accept any value of a range field
  function void open_field(int word, int lsb);
    foreach (field_word[i]) begin
      if (field_word[i] != word || field_lsb[i] != lsb) continue;
      field_low[i]  = 0;
      field_high[i] = (longint'(1) << field_width[i]) - 1;
    end
  endfunction

  // Narrow a range field to one value
  function void set_field(int word, int lsb, longint value);
    foreach (field_word[i]) begin
      if (field_word[i] != word || field_lsb[i] != lsb) continue;
      field_low[i]  = value;
      field_high[i] = value;
    end
  endfunction

  // Check the alternative's data and fields from now on, keeping this answer's bookkeeping
  function void take_alternative();
    data = alternative.data;
    care = alternative.care;
    field_word = alternative.field_word;
    field_lsb = alternative.field_lsb;
    field_width = alternative.field_width;
    field_low = alternative.field_low;
    field_high = alternative.field_high;
    alternative = null;
  endfunction

  function bit code_ok(bit [7:0] value);
    if (value == code) return 1;
    foreach (codes[i]) if (value == codes[i]) return 1;
    return 0;
  endfunction

  function bit agrees(ctm_rsp rsp);
    if (rsp.kind != kind || rsp.source != source || !code_ok(rsp.code)) return 0;
    if (rsp.sequence_number != sequence_number) return 0;
    if (rsp.data.size() != data.size()) return 0;
    if (!(sign_answer && rsp.code == SignVoid)) begin
      foreach (data[i]) if (((rsp.data[i] ^ data[i]) & care[i]) != 0) return 0;
    end
    foreach (field_word[i]) begin
      longint value;
      value = (rsp.data[field_word[i]] >> field_lsb[i]) & ((longint'(1) << field_width[i]) - 1);
      if (value < field_low[i] || value > field_high[i]) return 0;
    end
    if (range_word >= 0 && (rsp.data[range_word] < range_low || rsp.data[range_word] > range_high))
      return 0;
    return 1;
  endfunction

  function string image();
    string text;
    string code_text;
    code_text = $sformatf("%0d", code);
    foreach (codes[i]) code_text = {code_text, $sformatf(" or %0d", codes[i])};
    text = $sformatf("type %0d source 'h%02h seq %0d code %s data", kind, source, sequence_number,
                     code_text);
    foreach (data[i]) text = {text, $sformatf(" %08h/%08h", data[i], care[i])};
    foreach (field_word[i]) begin
      text = {text, $sformatf(" (word %0d bits %0d:%0d from %0d to %0d)", field_word[i],
                              field_lsb[i] + field_width[i] - 1, field_lsb[i], field_low[i],
                              field_high[i])};
    end
    if (range_word >= 0)
      text = {text, $sformatf(" (word %0d from %0d to %0d)", range_word, range_low, range_high)};
    return text;
  endfunction
endclass
