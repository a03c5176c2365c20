// Scan patterns and kyupy responses

class ctm_patterns;
  chain_bits_t bits[string];
  int counts[string];

  static function string key(int chains, int length, int pattern, int kind, int chain);
    return $sformatf("%0d_%0d_%0d_%0d_%0d", chains, length, pattern, kind, chain);
  endfunction

  // Read the generator's file: shape lines, then one line per pattern, pulse count and chain
  function bit load(string path);
    int fd;
    string word;
    int chains;
    int length;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fscanf(
        fd, "%s", word
    ) == 1) begin
      if (word == "shape") begin
        int count;
        void'($fscanf(fd, "%d %d %d", chains, length, count));
        counts[$sformatf("%0d_%0d", chains, length)] = count;
      end else if (word == "pat") begin
        int pattern;
        int kind;
        int chain;
        chain_bits_t value;
        void'($fscanf(fd, "%d %d %d %h", pattern, kind, chain, value));
        bits[key(chains, length, pattern, kind, chain)] = value;
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  function int count(int chains, int length);
    string name;
    name = $sformatf("%0d_%0d", chains, length);
    return counts.exists(name) ? counts[name] : 0;
  endfunction

  // Kind 0 is the stimulus, kind p the state after p capture pulses
  function bit has(int chains, int length, int pattern, int kind);
    return bits.exists(key(chains, length, pattern, kind, 0));
  endfunction

  function chain_bits_t get(int chains, int length, int pattern, int kind, int chain);
    string name;
    name = key(chains, length, pattern, kind, chain);
    if (!bits.exists(name)) begin
      $error("no pattern %0d kind %0d for shape %0dx%0d", pattern, kind, chains, length);
      return '0;
    end
    return bits[name];
  endfunction
endclass
