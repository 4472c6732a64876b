// ============================================================================
// el_direction.svh : per-direction sequence and DFA state
// ============================================================================

class el_direction;
  bit        known;
  bit [31:0] next;
  bit [31:0] base;
  bit        fin;
  bit        drop_valid;
  bit [31:0] drop_mark;
  bit        tracking_drop;
  bit        verdict_drop;
  int        verdict_phase;
  int        state      [4];

  function void restart();
    known         = 0;
    next          = 0;
    base          = 0;
    fin           = 0;
    drop_valid    = 0;
    drop_mark     = 0;
    tracking_drop = 0;
    verdict_drop  = 0;
    verdict_phase = 0;
    foreach (state[index]) state[index] = 0;
  endfunction

  function new();
    restart();
  endfunction
endclass
