// Fabric testbench classes

package tb_fab_pkg;

  import ctm_pkg::fwd_t;
  import ctm_pkg::rsp_t;
  import ctm_pkg::ack_t;

  // One forward-lane message with the branch masks offered beside each word
  class fab_message #(
      int unsigned NB   = 2,
      int unsigned HOPS = 3
  );
    fwd_t words[$];
    logic [NB-1:0][HOPS-1:0] masks[$];
  endclass

  // Build random messages into a mailbox
  class fab_generator #(
      int unsigned NB   = 2,
      int unsigned HOPS = 3
  );
    typedef fab_message#(NB, HOPS) message_t;

    mailbox #(message_t) box;
    int unsigned words_made;

    function new(mailbox#(message_t) box);
      this.box   = box;
      words_made = 0;
    endfunction

    function automatic logic [NB-1:0][HOPS-1:0] random_masks();
      logic [NB-1:0][HOPS-1:0] masks;
      for (int b = 0; b < int'(NB); b++) begin
        for (int h = 0; h < int'(HOPS); h++) begin
          masks[b][h] = 1'($urandom_range(1));
        end
      end
      return masks;
    endfunction

    // Lengths are mostly short, like control messages, with some long shift streams
    task automatic make(int unsigned count, int unsigned long_percent);
      for (int unsigned m = 0; m < count; m++) begin
        message_t message = new();
        int unsigned length;
        int unsigned mask_at;
        if ($urandom_range(99) < long_percent) begin
          length = $urandom_range(120, 40);
        end else begin
          length = $urandom_range(12, 1);
        end
        mask_at = (length >= 2 && $urandom_range(1) == 1) ? 1 : length;
        for (int unsigned i = 0; i < length; i++) begin
          fwd_t word;
          word.sop  = (i == 0);
          word.eop  = (i == length - 1);
          word.mask = (i == mask_at) || (length > 3 && i > 1 && $urandom_range(19) == 0);
          word.data = $urandom();
          message.words.push_back(word);
          message.masks.push_back(random_masks());
        end
        words_made += length;
        box.put(message);
      end
    endtask
  endclass

  // Every endpoint must see every accepted word once and in order
  class fab_fwd_scoreboard #(
      int unsigned NB   = 2,
      int unsigned HOPS = 3
  );
    localparam int unsigned NUM_EP = NB * HOPS;

    typedef struct packed {
      fwd_t word;
      logic [NB-1:0][HOPS-1:0] masks;
    } entry_t;

    string name;
    entry_t history[$];
    int unsigned next[NUM_EP];
    int unsigned errors;

    function new(string name);
      this.name = name;
      errors = 0;
      foreach (next[e]) next[e] = 0;
    endfunction

    function automatic void accepted(fwd_t word, logic [NB-1:0][HOPS-1:0] masks);
      entry_t entry;
      entry.word  = word;
      entry.masks = masks;
      history.push_back(entry);
    endfunction

    // Replace the data of a mask word with the branch's own mask
    function automatic fwd_t expected(int unsigned ep, int unsigned index);
      fwd_t word;
      int unsigned branch;
      word   = history[index].word;
      branch = ep % NB;
      if (word.mask) begin
        word.data = '0;
        for (int h = 0; h < int'(HOPS); h++) begin
          word.data[h] = history[index].masks[branch][h];
        end
      end
      return word;
    endfunction

    function automatic void delivered(int unsigned ep, fwd_t word);
      fwd_t want;
      if (next[ep] >= history.size()) begin
        error($sformatf("endpoint %0d took an extra word %h", ep, word));
        return;
      end
      want = expected(ep, next[ep]);
      if (word !== want) begin
        error($sformatf("endpoint %0d word %0d is %h, expected %h", ep, next[ep], word, want));
      end
      next[ep]++;
    endfunction

    function automatic int unsigned outstanding();
      int unsigned total = 0;
      foreach (next[e]) total += history.size() - next[e];
      return total;
    endfunction

    // Forget words lost to a reset
    function automatic void flush();
      foreach (next[e]) next[e] = history.size();
    endfunction

    function automatic void error(string text);
      errors++;
      if (errors <= 10) $display("[%s] ERROR forward: %s", name, text);
    endfunction
  endclass

  class rsp_packet;
    rsp_t beats[$];

    function automatic bit same(rsp_packet other);
      if (other.beats.size() != beats.size()) return 0;
      foreach (beats[i]) if (beats[i] !== other.beats[i]) return 0;
      return 1;
    endfunction
  endclass

  // Every packet taken from an endpoint must leave whole, once, in that endpoint's order
  class fab_rsp_scoreboard #(
      int unsigned NUM_EP = 6
  );
    string name;
    rsp_packet incoming[NUM_EP];
    rsp_packet expected[NUM_EP][$];
    rsp_packet outgoing;
    int unsigned packets_in;
    int unsigned packets_out;
    int unsigned errors;
    bit recording;
    int unsigned sources[$];

    function new(string name);
      this.name = name;
      recording = 0;
      errors = 0;
      packets_in = 0;
      packets_out = 0;
      flush();
    endfunction

    function automatic void offered(int unsigned ep, rsp_t beat);
      incoming[ep].beats.push_back(beat);
      if (beat.last) begin
        expected[ep].push_back(incoming[ep]);
        incoming[ep] = new();
        packets_in++;
      end
    endfunction

    // Match a finished packet against the oldest packet of each endpoint
    function automatic void emitted(rsp_t beat);
      outgoing.beats.push_back(beat);
      if (!beat.last) return;
      packets_out++;
      for (int e = 0; e < int'(NUM_EP); e++) begin
        if (expected[e].size() != 0 && expected[e][0].same(outgoing)) begin
          void'(expected[e].pop_front());
          outgoing = new();
          if (recording) sources.push_back(e);
          return;
        end
      end
      error($sformatf(
            "packet of %0d beats starting %h matches no endpoint's next packet",
            outgoing.beats.size(),
            outgoing.beats[0].data
            ));
      outgoing = new();
    endfunction

    function automatic int unsigned outstanding();
      int unsigned total = outgoing.beats.size();
      foreach (expected[e]) total += expected[e].size() + incoming[e].beats.size();
      return total;
    endfunction

    function automatic void flush();
      foreach (incoming[e]) begin
        incoming[e] = new();
        expected[e].delete();
      end
      outgoing = new();
    endfunction

    function automatic void error(string text);
      errors++;
      if (errors <= 10) $display("[%s] ERROR return: %s", name, text);
    endfunction
  endclass

  // Cycle model of the acknowledgment chain
  class fab_ack_model #(
      int unsigned NB   = 2,
      int unsigned HOPS = 3
  );
    string name;
    ack_t chain[NB][HOPS];
    int unsigned errors;
    int unsigned done_seen;

    function new(string name);
      this.name = name;
      errors = 0;
      done_seen = 0;
      reset();
    endfunction

    function automatic ack_t combine(ack_t own, ack_t behind);
      ack_t result;
      result.tag          = own.tag;
      result.done         = own.done & behind.done & (own.tag == behind.tag);
      result.missed       = own.missed + behind.missed;
      result.first_valid  = own.first_valid | behind.first_valid;
      result.first_missed = own.first_valid ? own.first_missed : behind.first_missed;
      return result;
    endfunction

    function automatic void reset();
      foreach (chain[b, h]) chain[b][h] = '0;
    endfunction

    // Compare the chain heads, then clock the model with this cycle's endpoint values
    function automatic void step(ack_t [NB*HOPS-1:0] own, ack_t [NB-1:0] heads);
      for (int b = 0; b < int'(NB); b++) begin
        if (heads[b] !== chain[b][0]) begin
          errors++;
          if (errors <= 10) begin
            $display("[%s] ERROR ack: branch %0d is %h, expected %h", name, b, heads[b],
                     chain[b][0]);
          end
        end
        if (heads[b].done) done_seen++;
      end
      for (int b = 0; b < int'(NB); b++) begin
        for (int h = 0; h < int'(HOPS); h++) begin
          ack_t mine = own[h*NB+b];
          ack_t neutral = '{tag: mine.tag, done: 1'b1, missed: 8'd0, first_valid: 1'b0,
                            first_missed: '0};
          ack_t behind = (h == int'(HOPS) - 1) ? neutral : chain[b][h+1];
          chain[b][h] = combine(mine, behind);
        end
      end
    endfunction
  endclass

endpackage
