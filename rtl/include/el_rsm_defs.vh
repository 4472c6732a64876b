// ============================================================================
// el_rsm_defs.vh : reassembly store constants and DRAM layouts
// ============================================================================

`ifndef EL_RSM_DEFS_VH
`define EL_RSM_DEFS_VH

// Every module that includes this file sees every field; most use few.
/* verilator lint_off UNUSEDPARAM */

// ============================================================================
// Sizes
// ============================================================================
localparam integer EL_RSM_BUF_DEPTH    = 32;
localparam integer EL_RSM_BUF_COUNT_W  = 6;
localparam integer EL_RSM_BURST        = 16;
localparam integer EL_RSM_BEAT_W       = 7;
localparam integer EL_RSM_MAX_HELD     = 2016;
localparam integer EL_RSM_POFF_GUESS   = 96;
localparam integer EL_RSM_PEND_DEPTH   = 16;
localparam integer EL_RSM_PEND_COUNT_W = 5;
localparam integer EL_RSM_GRANULE_LSB  = 11;
localparam integer EL_RSM_GRANULE_W    = EL_AXI_ADDR_W - EL_RSM_GRANULE_LSB;

// Records from el_rsm queued in el_fcache toward el_tcp
localparam integer EL_RSM_FC_QUEUE     = 4;
localparam integer EL_RSM_FC_QUEUE_W   = 3;

// Free-block cache: refill below the low mark, spill above the high mark
localparam integer EL_RSM_CACHE        = 32;
localparam integer EL_RSM_CACHE_IDX_W  = 5;
localparam integer EL_RSM_CACHE_CNT_W  = 6;
localparam integer EL_RSM_REFILL_MARK  = 8;
localparam integer EL_RSM_SPILL_MARK   = 24;
localparam integer EL_RSM_STACK_LANES  = 8;

// ============================================================================
// DRAM read tags
// ============================================================================
localparam [EL_AXI_TAG_W-1:0] EL_RSM_TAG_LIST  = 5'd0;
localparam [EL_AXI_TAG_W-1:0] EL_RSM_TAG_STACK = 5'd1;
localparam [EL_AXI_TAG_W-1:0] EL_RSM_TAG_BLOCK = 5'd2;
localparam [EL_AXI_TAG_W-1:0] EL_RSM_TAG_WRITE = 5'd0;

// ============================================================================
// Segment header (word 0 of a block)
// ============================================================================
localparam integer EL_RSM_HDR_SEQ_LSB   = 0;
localparam integer EL_RSM_HDR_LEN_LSB   = 32;
localparam integer EL_RSM_HDR_POFF_LSB  = 44;
localparam integer EL_RSM_HDR_PLEN_LSB  = 55;
localparam integer EL_RSM_HDR_FLAGS_LSB = 67;
localparam integer EL_RSM_HDR_DIR       = 75;
localparam integer EL_RSM_HDR_PORT_LSB  = 76;
localparam integer EL_RSM_HDR_ACK_LSB   = 80;
localparam integer EL_RSM_HDR_W         = 112;

// ============================================================================
// Segment list entry (eight per 64-byte record)
// ============================================================================
localparam integer EL_RSM_ENTRIES       = 8;
localparam integer EL_RSM_ENTRY_IDX_W   = 3;
localparam integer EL_RSM_ENTRY_W       = 64;
localparam integer EL_RSM_LIST_W        = EL_RSM_ENTRIES * EL_RSM_ENTRY_W;
localparam integer EL_RSM_ENT_BLOCK_LSB = 0;
localparam integer EL_RSM_ENT_BLOCK_W   = 15;
localparam integer EL_RSM_ENT_DIR       = 15;
localparam integer EL_RSM_ENT_LEN_LSB   = 16;
localparam integer EL_RSM_ENT_VALID     = 28;
localparam integer EL_RSM_ENT_SEQ_LSB   = 32;

/* verilator lint_on UNUSEDPARAM */

`endif
