// ============================================================================
// el_reg_word.svh : one 32-bit word of the register table
// ============================================================================

// One 32-bit word of the register map (interface specification, section 4):
// its offset, the register's name, the value it resets to, the bits that
// fields cover and the bits that RW fields cover. A 64-bit counter is two
// words, the low word first.
class el_reg_word;
  bit [11:0] offset;
  string     name;
  bit [31:0] reset;
  bit [31:0] covered;
  bit [31:0] writable;
endclass
