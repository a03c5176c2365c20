// Run-length coding of SHIFT packets

localparam int unsigned RlHistory = 32;
localparam int unsigned RlMaxCount = 65536;
localparam bit [1:0] RlLiteral = 2'd0;
localparam bit [1:0] RlRepeat = 2'd1;

// Compiler settings
localparam int RlOff = 0;
localparam int RlShorter = 1;
localparam int RlAlways = 2;

function automatic bit [31:0] rl_token(bit [1:0] op, int distance, int count);
  bit [4:0] distance_field;
  distance_field = op == RlRepeat ? 5'(distance - 1) : 5'd0;
  return {op, 9'h0, distance_field, 16'(count - 1)};
endfunction

// Expands the payload of one RLSHIFT as it arrived at the decoder
class ctm_rl_decoder;
  bit [31:0] out[$];
  int body;
  int expanded;
  bit ended;
  bit length_error;
  bit encoding_error;
  string fault;
  int repeats;
  int literals;
  int longest_repeat;
  bit repeat_past_distance;
  bit literal_like_control;

  // Compiled RLSHIFT packets by header and CRC word, each with its plain SHIFT packet
  static bit [31:0] compiled[string][$];

  static function string key(bit [31:0] header, bit [31:0] crc);
    return $sformatf("%08h_%08h", header, crc);
  endfunction

  function bit good();
    return ended && !length_error && !encoding_error && body == expanded;
  endfunction

  function void fail(string cause);
    encoding_error = 1;
    fault = cause;
  endfunction

  // Expand the payload words after the header. With ended set the CRC beat has arrived, so the
  // payload is whole; otherwise a cut ended it.
  function void expand(bit [31:0] header, const ref bit [31:0] payload[$], input bit ended);
    int groups;
    int i;
    bit [31:0] history[$];
    this.ended = ended;
    out.delete();
    out.push_back(header);
    body = 0;
    expanded = 0;
    length_error = 0;
    encoding_error = 0;
    fault = "";
    repeats = 0;
    literals = 0;
    longest_repeat = 0;
    repeat_past_distance = 0;
    literal_like_control = 0;
    groups = header[19:16];
    if (payload.size() == 0) return;

    // Word 0
    if (int'(payload[0][15:0]) < 2 * groups) begin
      length_error = 1;
      fault = "E below 2G";
      return;
    end
    if (payload[0][31:16] != 0) begin
      fail("reserved bit in word 0");
      return;
    end
    expanded = int'(payload[0][15:0]) - 2 * groups;

    // Descriptors pass unchanged
    i = 1;
    while (i < payload.size() && i <= 2 * groups) begin
      out.push_back(payload[i]);
      i++;
    end
    if (i <= 2 * groups) begin
      if (ended) fail("CRC beat in the descriptors");
      return;
    end

    // Tokens
    while (i < payload.size()) begin
      bit [31:0] control;
      bit [1:0] op;
      int distance;
      int count;
      int take;
      bit over;
      control = payload[i];
      i++;
      op = control[31:30];
      distance = int'(control[20:16]) + 1;
      count = int'(control[15:0]) + 1;
      if (body == expanded) begin
        fail("token past the body");
        return;
      end
      if (op > RlRepeat) begin
        fail($sformatf("operation %0d", op));
        return;
      end
      if (control[29:21] != 0) begin
        fail("reserved bit in a control word");
        return;
      end
      if (op == RlLiteral && control[20:16] != 0) begin
        fail("LITERAL with distance bits");
        return;
      end
      if (op == RlRepeat && distance > body) begin
        fail("REPEAT distance beyond the output");
        return;
      end
      over = count > expanded - body;
      take = over ? expanded - body : count;
      if (op == RlLiteral) begin
        literals++;
        for (int k = 0; k < take; k++) begin
          if (i >= payload.size()) begin
            if (ended) fail("CRC beat inside a LITERAL");
            return;
          end
          if (payload[i][31:30] == RlRepeat && payload[i][29:21] == 0) literal_like_control = 1;
          out.push_back(payload[i]);
          history.push_back(payload[i]);
          i++;
          body++;
        end
        if (over) begin
          fail("LITERAL past the body");
          return;
        end
      end else begin
        repeats++;
        if (count > longest_repeat) longest_repeat = count;
        if (count > distance) repeat_past_distance = 1;
        for (int k = 0; k < take; k++) begin
          out.push_back(history[body-distance]);
          history.push_back(history[body-distance]);
          body++;
        end
        if (over) begin
          fail("REPEAT past the body");
          return;
        end
      end
    end
    if (ended && body < expanded) fail("CRC beat before the body ends");
  endfunction

  // The worked example of the interface specification
  static function string example_error();
    ctm_rl_decoder decoder;
    bit [31:0] payload[$];
    bit [31:0] wanted[$];
    payload = '{32'h0000_0010, 32'h000E_02C3, 32'h0000_0007, 32'h0000_0001, 32'h1111_1111,
                32'h2222_2222, 32'h4001_0006, 32'h0000_0000, 32'hC0C0_C0C0, 32'h4000_0003};
    wanted = '{32'h000E_02C3, 32'h0000_0007};
    for (int k = 0; k < 9; k++) wanted.push_back(k % 2 == 0 ? 32'h1111_1111 : 32'h2222_2222);
    repeat (5) wanted.push_back(32'hC0C0_C0C0);
    decoder = new();
    decoder.expand(make_header(PktRlshift, 4'd1, 16'(payload.size())), payload, 1);
    if (!decoder.good()) return {"the example fails with ", decoder.fault};
    if (decoder.out.size() != wanted.size() + 1) begin
      return $sformatf("the example gives %0d words, not %0d", decoder.out.size() - 1,
                       wanted.size());
    end
    foreach (wanted[k]) begin
      if (decoder.out[k+1] != wanted[k]) begin
        return $sformatf("word %0d is %08h, not %08h", k, decoder.out[k+1], wanted[k]);
      end
    end
    return "";
  endfunction
endclass

// Greedy run-length coder of one SHIFT packet
class ctm_rl_encoder;
  // Payload of the RLSHIFT that encodes a plain SHIFT packet, given with header and CRC
  static function void encode(const ref bit [31:0] plain[$], ref bit [31:0] payload[$]);
    int groups;
    int length;
    int first;
    bit [31:0] literal[$];
    groups = plain[0][19:16];
    length = plain[0][15:0];
    first = 1 + 2 * groups;
    payload.delete();
    payload.push_back({16'h0, 16'(length)});
    for (int i = 1; i < first; i++) payload.push_back(plain[i]);

    // At each body word take the longest run that a REPEAT can copy, nearest distance first
    for (int i = first; i < first + length - 2 * groups;) begin
      int best;
      int best_distance;
      best = 0;
      best_distance = 0;
      for (int d = 1; d <= RlHistory && i - d >= first; d++) begin
        int run;
        run = 0;
        while (i + run < first + length - 2 * groups && run < RlMaxCount &&
               plain[i+run] == plain[i+run-d]) begin
          run++;
        end
        if (run > best) begin
          best = run;
          best_distance = d;
        end
      end
      if (best >= 2) begin
        flush_literal(literal, payload);
        payload.push_back(rl_token(RlRepeat, best_distance, best));
        i += best;
      end else begin
        literal.push_back(plain[i]);
        if (literal.size() == RlMaxCount) flush_literal(literal, payload);
        i++;
      end
    end
    flush_literal(literal, payload);
  endfunction

  static function void flush_literal(ref bit [31:0] literal[$], ref bit [31:0] payload[$]);
    if (literal.size() == 0) return;
    payload.push_back(rl_token(RlLiteral, 1, literal.size()));
    foreach (literal[k]) payload.push_back(literal[k]);
    literal.delete();
  endfunction

  // Payload positions of the control words of an RLSHIFT packet with header
  static function void controls(const ref bit [31:0] words[$], ref int positions[$]);
    int groups;
    int length;
    int i;
    groups = words[0][19:16];
    length = words[0][15:0];
    positions.delete();
    i = 2 + 2 * groups;
    while (i <= length) begin
      positions.push_back(i);
      if (words[i][31:30] == RlLiteral) i += int'(words[i][15:0]) + 1;
      i++;
    end
  endfunction
endclass

// Decode an RLSHIFT, complete or cut short, check it against its compiled SHIFT, slice its output
// as a SHIFT packet and give its verdict
function void ctm_ref_model::rl_shift_packet(bit complete, bit crc_good);
  ctm_rl_decoder decoder;
  bit [31:0] sent[$];
  bit [31:0] payload[$];
  int last;
  string name;
  sent = packet;
  last = complete ? int'(packet[0][15:0]) : packet.size() - 1;
  for (int i = 1; i <= last; i++) payload.push_back(packet[i]);
  decoder = new();
  decoder.expand(packet[0], payload, complete);
  hit("RLSHIFT packet");
  if (decoder.fault != "") hit({"RLSHIFT fault: ", decoder.fault});
  if (decoder.repeat_past_distance) hit("RLSHIFT REPEAT longer than its distance");
  if (decoder.literal_like_control) hit("RLSHIFT literal word that reads as a control word");
  if (decoder.longest_repeat >= 100) hit("RLSHIFT REPEAT of 100 words or more");
  if (!complete) hit("RLSHIFT cut short");

  // The expansion must give the plain packet that the compiler encoded
  name = ctm_rl_decoder::key(sent[0], complete ? sent[last+1] : 32'h0);
  if (complete && crc_good && decoder.good() && ctm_rl_decoder::compiled.exists(name)) begin
    bit [31:0] plain[$];
    bit same;
    plain = ctm_rl_decoder::compiled[name];
    same = plain.size() == decoder.out.size() + 1 && plain[0][19:16] == sent[0][19:16];
    for (int i = 1; same && i < decoder.out.size(); i++) same = plain[i] == decoder.out[i];
    if (same) begin
      hit("RLSHIFT expanded to its compiled SHIFT");
    end else begin
      $error("RLSHIFT %08h does not expand to the SHIFT packet that the compiler encoded",
             sent[0]);
    end
  end

  // Slice what left the decoder, then give the verdict on the packet as sent
  packet = decoder.out;
  packet[0][15:0] = 16'(packet.size() - 1);
  if (decoder.good()) shift_packet(1, crc_good);
  else shift_packet(0, 0);
  packet = sent;
  if (!complete) return;
  if (!crc_good) discard(ErrCrc, sent[0]);
  else if (decoder.length_error) discard(ErrLength, sent[0]);
  else if (decoder.encoding_error) discard(ErrEncoding, sent[0]);
endfunction
