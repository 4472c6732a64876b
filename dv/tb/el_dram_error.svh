// ============================================================================
// el_dram_error.svh : injected SLVERR address range
// ============================================================================

class el_dram_error;
  bit     [39:0] low;
  bit     [39:0] high;
  bit            write;
  int            count;
endclass
