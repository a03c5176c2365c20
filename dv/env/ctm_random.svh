// Seeded random numbers

// Xorshift generator with shifts 13, 17 and 5. A zero seed is replaced, because zero is its
// fixed point.
class ctm_random;
  int unsigned state;

  function new(int unsigned seed, int unsigned zero_seed = 32'h1234_5678);
    state = seed == 0 ? zero_seed : seed;
  endfunction

  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function int below(int limit);
    return limit <= 1 ? 0 : int'(next() % limit);
  endfunction

  function int range(int low, int high);
    return low + int'(next() % (high - low + 1));
  endfunction

  function bit chance(int percent);
    return (next() % 100) < percent;
  endfunction
endclass
