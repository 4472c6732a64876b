// ============================================================================
// el_held.svh : held segment of a reference flow
// ============================================================================

class el_held;
  el_packet     packet;
  bit    [31:0] start;
  bit    [31:0] finish;
  bit    [31:0] kept_start  [$];
  bit    [31:0] kept_finish [$];
  bit           direction;
  bit           lost;
  // conflicting segment held under EVASION_FWD
  bit           conflict;
endclass
