// ============================================================================
// el_lib_tb_pkg.sv : shared testbench helpers for the shared blocks
// ============================================================================

package el_lib_tb_pkg;

  // Xorshift generator
  function automatic int unsigned next_random(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  // Percent draw
  function automatic bit chance(ref int unsigned state, input int percent);
    return (next_random(state) % 100) < percent;
  endfunction

endpackage
