// ============================================================================
// bxb_tb_rng.svh : seeded xorshift generator for stimulus
// ============================================================================

// Every random choice of the testbench goes through this class so that a seed
// gives the same traffic in every simulator.
class bxb_tb_rng;
  bit [31:0] state;

  function new(int unsigned seed);
    state = seed ^ 32'h9e37_79b9;
    if (state == 0) state = 32'h1;
    repeat (4) void'(next());
  endfunction

  function int unsigned next();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + next() % (high - low + 1);
  endfunction

  function bit chance(int unsigned percent);
    return (next() % 100) < percent;
  endfunction
endclass
