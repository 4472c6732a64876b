// ============================================================================
// el_flow.svh : reference flow state with held segments
// ============================================================================

class el_flow;
  string        key;
  bit           udp;
  bit           blocked;
  bit           evasion;
  int           epoch;
  // trace phase of the block verdict
  int           block_phase;
  el_direction  side  [2];
  el_held       held  [$];

  function new(string name, bit is_udp);
    key         = name;
    udp         = is_udp;
    blocked     = 0;
    evasion     = 0;
    epoch       = 0;
    block_phase = 0;
    side[0]     = new();
    side[1]     = new();
  endfunction

  function void restart();
    side[0].restart();
    side[1].restart();
    held.delete();
    blocked = 0;
    evasion = 0;
    epoch++;
  endfunction
endclass
