// ============================================================================
// el_dram_burst.svh : one AXI burst held by the DRAM model
// ============================================================================

class el_dram_burst;
  bit     [  7:0] id;
  bit     [ 39:0] address;
  int             beats;
  bit             write;
  longint         due;
  longint         order;
  bit     [  1:0] response;
  int             sent;
  logic   [255:0] data     [$];
  logic   [ 31:0] strobe   [$];
endclass
