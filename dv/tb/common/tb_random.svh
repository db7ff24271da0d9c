// =============================================================================
// tb_random.svh : xorshift random numbers of the packet unit testbenches
// =============================================================================

  bit [31:0] rng_state = RNG_SEED;

  function automatic bit [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int below(int limit);
    return int'(rnd() % 32'(limit));
  endfunction

  function automatic int range(int low, int high);
    return low + below(high - low + 1);
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  // The low bit is set because a zero state would stay zero.
  function automatic void seed_from_plusargs();
    int seed;
    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = 32'(seed) | 32'h1;
    end
  endfunction
