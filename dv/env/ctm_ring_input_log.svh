// Egress words offered to the ring writer

class ctm_ring_input_log;
  bit present;
  bit recording;
  longint edges;

  // One entry per word: first cycle offered, cycle taken (or -1), data and last flag
  longint offered[$];
  longint taken[$];
  bit [31:0] data[$];
  bit last[$];
  bit pending;

  // Cycles in which a word was offered, while recording
  bit offering[longint];

  function void clear();
    offered.delete();
    taken.delete();
    data.delete();
    last.delete();
    offering.delete();
    pending = 0;
  endfunction

  // Record the handshake at each edge, numbering the cycle by the edge that ends it
  function void observe(bit valid, bit ready, bit [31:0] word, bit is_last);
    edges++;
    if (!recording) return;
    if (valid) offering[edges] = 1;
    if (valid && !pending) begin
      offered.push_back(edges);
      taken.push_back(-1);
      data.push_back(word);
      last.push_back(is_last);
      pending = 1;
    end else if (!valid && pending) begin
      pending = 0;
    end
    if (valid && ready) begin
      taken[taken.size()-1] = edges;
      pending = 0;
    end
  endfunction

  // Find the first and last words of response r in the record
  function int response_start(int r);
    int count;
    count = 0;
    if (r == 0) return data.size() != 0 ? 0 : -1;
    foreach (last[i]) begin
      if (last[i]) count++;
      if (count == r) return i + 1 < data.size() ? i + 1 : -1;
    end
    return -1;
  endfunction

  function int response_end(int r);
    int count;
    count = 0;
    foreach (last[i]) begin
      if (last[i]) begin
        if (count == r) return i;
        count++;
      end
    end
    return -1;
  endfunction
endclass

ctm_ring_input_log ring_input_handle;

function automatic ctm_ring_input_log ring_input();
  if (ring_input_handle == null) ring_input_handle = new();
  return ring_input_handle;
endfunction
