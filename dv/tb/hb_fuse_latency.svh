// =============================================================================
// hb_fuse_latency.svh : answer latency draws of the fuse leaf model
// =============================================================================

// ------------------------------------------------------------------ profiles
localparam int LATENCY_MIXED  = 0;
localparam int LATENCY_WITHIN = 1;
localparam int LATENCY_LATE   = 2;
localparam int LATENCY_FIXED  = 3;

class hb_fuse_latency;
  hb_rng rng;
  int    profile     = LATENCY_MIXED;
  int    fixed       = 1;
  int    long_wait   = 200;
  int    cap;
  int    floor;

  // per draw, since the last clear
  int    draws;
  int    early;
  int    equal;
  int    late;
  int    long_draws;
  int    longest;

  // answers after the own count since the last reset, and the sum of
  // R - 14 over the reload reads that lasted R > 16 cycles
  int    late_since_reset;
  int    reload_excess;

  function new(longint unsigned seed);
    reseed(seed);
  endfunction

  function void reseed(longint unsigned seed);
    rng = new(seed * 64'd2654435761 + 64'd17);
  endfunction

  function void clear_counts();
    draws      = 0;
    early      = 0;
    equal      = 0;
    late       = 0;
    long_draws = 0;
    longest    = 0;
  endfunction

  // Cycle of the access, counted from 1, in which the answer is presented.
  function int draw(int own);
    int value;
    case (profile)
      LATENCY_WITHIN: value = rng.range(1, own);
      LATENCY_LATE: value = rng.chance(10) ? long_wait : rng.range(own + 1, 3 * own + 1);
      LATENCY_FIXED: value = fixed;
      default: begin
        int pick = rng.below(100);
        if (pick < 15) value = own;
        else if (pick < 25) value = rng.chance(50) ? own + 1 : own - 1;
        else if (pick < 30) value = rng.range(long_wait - 50, long_wait + 50);
        else value = rng.range(1, 3 * own);
      end
    endcase

    // A cap keeps answers inside a pulse that must stay short, and a floor
    // stands for a root that times the fuse box whatever the own count.
    if (value < floor) value = floor;
    if (cap > 0 && value > cap) value = cap;
    if (value < 1) value = 1;

    draws++;
    if (value < own) early++;
    else if (value == own) equal++;
    else begin
      late++;
      late_since_reset++;
    end
    if (value >= 100) long_draws++;
    if (value > longest) longest = value;
    return value;
  endfunction
endclass
