// ut_rng: deterministic pseudo-random numbers for one bench object (xorshift64*).
// Each agent owns one, seeded from the test seed and a salt, so the stream of choices of
// one agent does not depend on the scheduling of the others. No randomize() on the
// per-beat path (too slow in the simulator).
class ut_rng;
  local longint unsigned state;

  function new(longint unsigned seed, longint unsigned salt);
    state = seed * 64'h9E37_79B9_7F4A_7C15 ^ salt * 64'hBF58_476D_1CE4_E5B9 ^ 64'h1234_5678;
    if (state == 0) state = 64'h1;
    void'(next());
    void'(next());
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // Uniform in [lo, hi] (inclusive); hi >= lo.
  function longint unsigned range(longint unsigned lo, longint unsigned hi);
    longint unsigned span;
    span = hi - lo + 1;
    if (span == 0) return next();
    return lo + (next() % span);
  endfunction

  // True in pct percent of the calls.
  function bit chance(int pct);
    if (pct <= 0) return 1'b0;
    if (pct >= 100) return 1'b1;
    return (next() % 100) < longint'(pct);
  endfunction
endclass
