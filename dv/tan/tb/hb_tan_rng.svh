// =============================================================================
// hb_tan_rng.svh : seeded xorshift generator for repeatable stimulus
// =============================================================================

class hb_tan_rng;
  bit [63:0] state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'd1;
    repeat (4) void'(next());
  endfunction

  function bit [31:0] next();
    bit [63:0] product;
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    product = state * 64'h2545_F491_4F6C_DD1D;
    return product[63:32];
  endfunction

  // uniform in 0 to n-1
  function int below(int n);
    if (n <= 1) return 0;
    return int'(next() % n);
  endfunction

  function int range(int low, int high);
    return low + below(high - low + 1);
  endfunction

  function bit chance(int percent);
    return below(100) < percent;
  endfunction
endclass
