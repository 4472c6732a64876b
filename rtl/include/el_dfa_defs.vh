// ============================================================================
// el_dfa_defs.vh : dFA engine constants and internal layouts
// ============================================================================

`ifndef EL_DFA_DEFS_VH
`define EL_DFA_DEFS_VH

// ============================================================================
// Engine sizes
// ============================================================================
localparam integer EL_DFA_WINDOW         = 4;
localparam integer EL_DFA_TABLE          = 8;
localparam integer EL_DFA_QUEUE          = 4;
localparam integer EL_DFA_AGE_TICK_W     = 8;
localparam integer EL_DFA_AGE_W          = 2;
localparam integer EL_DFA_PEND_W         = 2;

// ============================================================================
// Rule-memory request kinds
// ============================================================================
localparam integer EL_DFA_KIND_W         = 3;
localparam [2:0] EL_DFA_KIND_ENTRY       = 3'd0;
localparam [2:0] EL_DFA_KIND_MORE        = 3'd1;
localparam [2:0] EL_DFA_KIND_MATCH       = 3'd2;
localparam [2:0] EL_DFA_KIND_FULL        = 3'd3;
localparam [2:0] EL_DFA_KIND_RESENTRY    = 3'd4;
localparam [2:0] EL_DFA_KIND_RESLIST     = 3'd5;

// ============================================================================
// Start modes chosen at issue
// ============================================================================
localparam integer EL_DFA_MODE_W         = 2;
localparam [1:0] EL_DFA_MODE_ROOT        = 2'd0;
localparam [1:0] EL_DFA_MODE_RESUME      = 2'd1;
localparam [1:0] EL_DFA_MODE_LIVE        = 2'd2;

// ============================================================================
// Context phases and pending needs
// ============================================================================
localparam integer EL_DFA_PHASE_W        = 2;
localparam [1:0] EL_DFA_PHASE_FREE       = 2'd0;
localparam [1:0] EL_DFA_PHASE_LOAD       = 2'd1;
localparam [1:0] EL_DFA_PHASE_SCAN       = 2'd2;
localparam [1:0] EL_DFA_PHASE_DONE       = 2'd3;

localparam integer EL_DFA_NEED_W         = 2;
localparam [1:0] EL_DFA_NEED_NONE        = 2'd0;
localparam [1:0] EL_DFA_NEED_LOOKUP      = 2'd1;
localparam [1:0] EL_DFA_NEED_MATCH       = 2'd2;

// ============================================================================
// Stream key {dfa, dir, flow}
// ============================================================================
localparam integer EL_DFA_KEY_FLOW_LSB   = 0;
localparam integer EL_DFA_KEY_DIR_LSB    = EL_DFA_KEY_FLOW_LSB + EL_FLOW_W;
localparam integer EL_DFA_KEY_DFA_LSB    = EL_DFA_KEY_DIR_LSB + 1;
localparam integer EL_DFA_KEY_W          = EL_DFA_KEY_DFA_LSB + EL_DFA_IDX_W;

// ============================================================================
// Per-DFA header kept in flops
// ============================================================================
localparam integer EL_DFA_ROW_W          = EL_IMG_ROW_W;
localparam integer EL_DFA_HDR_ROWS_LSB   = 0;
localparam integer EL_DFA_HDR_ROWS_W     = EL_IMG_GROUPS * EL_DFA_ROW_W;
localparam integer EL_DFA_HDR_ROOT_LSB   = EL_DFA_HDR_ROWS_LSB + EL_DFA_HDR_ROWS_W;
localparam integer EL_DFA_HDR_ENTRY_LSB  = EL_DFA_HDR_ROOT_LSB + EL_IMG_ADDR_W;
localparam integer EL_DFA_HDR_W          = EL_DFA_HDR_ENTRY_LSB + EL_IMG_ADDR_W;
localparam integer EL_DFA_HDRS           = 2 * EL_DFAS;

// ============================================================================
// Root store: start-state rows of eight header slots, 32 indices a word
// ============================================================================
localparam integer EL_DFA_ROOT_ROWS      = EL_DFA_HDRS * EL_IMG_ROOT_WORDS;
localparam integer EL_DFA_ROOT_ADDR_W    = $clog2(EL_DFA_ROOT_ROWS);
localparam integer EL_DFA_ROOT_SEL_W     = 5;

// ============================================================================
// Packet-buffer read tag {engine, context, slot, skip}
// ============================================================================
localparam integer EL_DFA_TAG_SKIP       = 0;
localparam integer EL_DFA_TAG_SLOT       = 1;
localparam integer EL_DFA_TAG_CTX_LSB    = 2;
localparam integer EL_DFA_CELL_NUM_W     = 5;
localparam integer EL_DFA_FWORD_W        = 6;

// Engine fetch request {skip, slot, word, cell}
localparam integer EL_DFA_FREQ_CELL_LSB  = 0;
localparam integer EL_DFA_FREQ_WORD      = EL_CELL_W;
localparam integer EL_DFA_FREQ_SLOT      = EL_CELL_W + 1;
localparam integer EL_DFA_FREQ_SKIP      = EL_CELL_W + 2;
localparam integer EL_DFA_FREQ_W         = EL_CELL_W + 3;

// ============================================================================
// Output queue entry
// ============================================================================
// A match entry holds one match-list word and the job fields of the match.
// A record entry holds an END record in data[63:0] and a LEAVE record in
// data[127:64], each present when its flag is set.
localparam integer EL_DFA_MINFO_PKT_LSB  = 0;
localparam integer EL_DFA_MINFO_FLOW_LSB = EL_DFA_MINFO_PKT_LSB + EL_PKT_ID_W;
localparam integer EL_DFA_MINFO_DIR_LSB  = EL_DFA_MINFO_FLOW_LSB + EL_FLOW_W;
localparam integer EL_DFA_MINFO_DFA_LSB  = EL_DFA_MINFO_DIR_LSB + 1;
localparam integer EL_DFA_MINFO_GEN_LSB  = EL_DFA_MINFO_DFA_LSB + EL_DFA_IDX_W;
localparam integer EL_DFA_MINFO_SOFF_LSB = EL_DFA_MINFO_GEN_LSB + EL_GEN_W;
localparam integer EL_DFA_MINFO_W        = EL_DFA_MINFO_SOFF_LSB + 32;

localparam integer EL_DFA_REC_END_LSB    = 0;
localparam integer EL_DFA_REC_LEAVE_LSB  = 64;
localparam integer EL_DFA_REC_HAS_END    = 128;
localparam integer EL_DFA_REC_HAS_LEAVE  = 129;

localparam integer EL_DFA_Q_DATA_LSB     = 0;
localparam integer EL_DFA_Q_INFO_LSB     = EL_IMG_WORD_W;
localparam integer EL_DFA_Q_MATCH        = EL_DFA_Q_INFO_LSB + EL_DFA_MINFO_W;
localparam integer EL_DFA_Q_W            = EL_DFA_Q_MATCH + 1;

// Last entry of a match-list word
localparam [3:0] EL_DFA_MATCH_ENTRY_LAST = 4'd15;

// ============================================================================
// Patch pairs
// ============================================================================
// Pairs of a full record word and the pairs inline in an indirection entry
localparam integer EL_DFA_PAIRS_W        = EL_IMG_WORD_PAIRS * EL_IMG_PAIR_W;
localparam integer EL_DFA_INLINE_W       = EL_IMG_ENT_INLINE_PAIRS * EL_IMG_PAIR_W;

`endif
