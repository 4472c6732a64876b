// ============================================================================
// el_img_defs.vh : rule image and dFA record layout
// ============================================================================
// Every field has a _LSB and a _W localparam. Reserved bits are written as
// zero by the compiler and ignored by the hardware. Action codes are the
// EL_ACTION_* codes of el_defs.vh.

`ifndef EL_IMG_DEFS_VH
`define EL_IMG_DEFS_VH

// Every module that includes this file sees every field; most use few.
/* verilator lint_off UNUSEDPARAM */

// ============================================================================
// Rule memory geometry
// ============================================================================
localparam integer EL_IMG_WORD_W          = 256;
localparam integer EL_IMG_ADDR_W          = 14;
localparam integer EL_IMG_WORDS           = 16384;
localparam integer EL_IMG_BANK_LSB        = 0;
localparam integer EL_IMG_BANK_W          = 6;
localparam integer EL_IMG_BANKS           = 64;
localparam integer EL_IMG_ROW_LSB         = 6;
localparam integer EL_IMG_ROW_W           = 8;
localparam integer EL_IMG_ROWS            = 256;

// ============================================================================
// Characters, groups and state names
// ============================================================================
localparam integer EL_IMG_CHAR_W          = 8;
localparam integer EL_IMG_GROUP_LSB       = 4;
localparam integer EL_IMG_GROUP_W         = 4;
localparam integer EL_IMG_GROUPS          = 16;
localparam integer EL_IMG_INDEX_W         = 8;
localparam integer EL_IMG_REGION_ENTRIES  = 256;
localparam integer EL_IMG_SET_ENTRIES     = 256;
localparam integer EL_IMG_SET_W           = 2048;

// Saved state: entry address, zero-extended to EL_STATE_W
localparam integer EL_IMG_STATE_W         = 14;

// ============================================================================
// Pair (character, index)
// ============================================================================
localparam integer EL_IMG_PAIR_W          = 16;
localparam integer EL_IMG_PAIR_INDEX_LSB  = 0;
localparam integer EL_IMG_PAIR_INDEX_W    = 8;
localparam integer EL_IMG_PAIR_CHAR_LSB   = 8;
localparam integer EL_IMG_PAIR_CHAR_W     = 8;
localparam integer EL_IMG_PAIRS_MAX       = 256;
localparam integer EL_IMG_PAIR_COUNT_W    = 9;

// ============================================================================
// Indirection entry word
// ============================================================================
localparam integer EL_IMG_ENT_ACCEPT         = 0;
localparam integer EL_IMG_ENT_PAIRS_LSB      = 1;
localparam integer EL_IMG_ENT_PAIRS_W        = 9;
localparam integer EL_IMG_ENT_MATCH_PTR_LSB  = 10;
localparam integer EL_IMG_ENT_MATCH_PTR_W    = 14;
localparam integer EL_IMG_ENT_MORE_PTR_LSB   = 24;
localparam integer EL_IMG_ENT_MORE_PTR_W     = 14;
localparam integer EL_IMG_ENT_RESUME_PTR_LSB = 38;
localparam integer EL_IMG_ENT_RESUME_PTR_W   = 14;
localparam integer EL_IMG_ENT_RESUME_LSB     = 52;
localparam integer EL_IMG_ENT_RESUME_W       = 9;
localparam integer EL_IMG_ENT_ROOT           = 61;
localparam integer EL_IMG_ENT_FULL           = 62;
localparam integer EL_IMG_ENT_HEADER_W       = 64;
localparam integer EL_IMG_ENT_INLINE_LSB     = 64;
localparam integer EL_IMG_ENT_INLINE_PAIRS   = 12;

// Overflow and resume words: pair k at [16k+15:16k]
localparam integer EL_IMG_WORD_PAIRS         = 16;

// Full record words: word w holds set entries 32w to 32w+31
localparam integer EL_IMG_FULL_WORDS         = 8;
localparam integer EL_IMG_FULL_WORD_ENTRIES  = 32;
localparam integer EL_IMG_FULL_BLOCK_W       = 3;

// ============================================================================
// Root set and match list
// ============================================================================
localparam integer EL_IMG_ROOT_WORDS         = 8;
localparam integer EL_IMG_ROOT_WORD_ENTRIES  = 32;

// Match entry k at [16k+15:16k]
localparam integer EL_IMG_MATCH_W            = 16;
localparam integer EL_IMG_MATCH_RULE_LSB     = 0;
localparam integer EL_IMG_MATCH_RULE_W       = 12;
localparam integer EL_IMG_MATCH_LAST         = 15;
localparam integer EL_IMG_MATCH_WORD_ENTRIES = 16;

// ============================================================================
// Generation image in DRAM
// ============================================================================
localparam [31:0]  EL_IMG_MAGIC              = 32'h454C5249;
localparam [7:0]   EL_IMG_VERSION            = 8'd1;
localparam integer EL_IMG_DFAS_MAX           = 4;
localparam integer EL_IMG_RULES_MAX          = 4096;

// Generation header word (DRAM word 0)
localparam integer EL_IMG_GEN_MAGIC_LSB      = 0;
localparam integer EL_IMG_GEN_MAGIC_W        = 32;
localparam integer EL_IMG_GEN_VERSION_LSB    = 32;
localparam integer EL_IMG_GEN_VERSION_W      = 8;
localparam integer EL_IMG_GEN_DFAS_LSB       = 40;
localparam integer EL_IMG_GEN_DFAS_W         = 3;
localparam integer EL_IMG_GEN_RULES_LSB      = 48;
localparam integer EL_IMG_GEN_RULES_W        = 13;
localparam integer EL_IMG_GEN_BASE_LSB       = 64;
localparam integer EL_IMG_GEN_BASE_W         = 14;
localparam integer EL_IMG_GEN_WORDS_LSB      = 80;
localparam integer EL_IMG_GEN_WORDS_W        = 15;
localparam integer EL_IMG_GEN_ACTIONS_LSB    = 96;
localparam integer EL_IMG_GEN_ACTIONS_W      = 7;

// DFA header word (DRAM words 1 to DFAS): region g at [14g+13:14g]
localparam integer EL_IMG_DFA_REGION_LSB     = 0;
localparam integer EL_IMG_DFA_REGION_W       = 14;
localparam integer EL_IMG_DFA_ROOT_SET_LSB   = 224;
localparam integer EL_IMG_DFA_ROOT_SET_W     = 14;
localparam integer EL_IMG_DFA_ROOT_ENT_LSB   = 238;
localparam integer EL_IMG_DFA_ROOT_ENT_W     = 14;

// Action words follow the DFA headers: rule r at word r/64, bits 4(r%64)
localparam integer EL_IMG_ACTION_W           = 4;
localparam integer EL_IMG_WORD_ACTIONS       = 64;
localparam integer EL_IMG_ACTION_WORDS_MAX   = 64;

/* verilator lint_on UNUSEDPARAM */

`endif
