// ============================================================================
// el_dram_error.svh : injected SLVERR address range
// ============================================================================

class el_dram_error;
  bit     [39:0] low;
  bit     [39:0] high;
  bit            write;
  int            count;
  // one-beat writes whose strobe is exactly this one, when it is not zero
  bit     [31:0] strobe;
  // The first pass writes with this bit of their beat set are answered OKAY
  // and taken from neither count. A negative bit lets any write pass.
  int            data_bit;
  int            pass;
  int            passed;
endclass
