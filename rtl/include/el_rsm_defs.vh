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
localparam integer EL_RSM_MARKS        = 4;
// Reads and writes of a list record and writes of a stack beat, tries after
// the first
localparam [1:0]   EL_RSM_RETRIES      = 2'd3;
// Slots whose list record could not be written
localparam integer EL_RSM_STALE_SLOTS  = 4;
localparam integer EL_RSM_GRANULE_LSB  = 11;
// Command engines: engine 0 takes every command, the others release, skip
// and FREE only. Commands wait in a window from which any command that no
// earlier command of its slot precedes is started.
localparam integer EL_RSM_ENGINES      = 3;
localparam integer EL_RSM_ENGINE_W     = 2;
localparam integer EL_RSM_WINDOW       = 8;
localparam integer EL_RSM_WINDOW_W     = 4;
localparam integer EL_RSM_GRANULE_W    = EL_AXI_ADDR_W - EL_RSM_GRANULE_LSB;

// Records from el_rsm queued in el_fcache toward el_tcp
localparam integer EL_RSM_FC_QUEUE     = 4;
localparam integer EL_RSM_FC_QUEUE_W   = 3;

// Free-block cache: refill below the low mark, spill above the high mark
localparam integer EL_RSM_CACHE            = 32;
localparam integer EL_RSM_CACHE_IDX_W      = 5;
localparam integer EL_RSM_CACHE_CNT_W      = 6;
localparam integer EL_RSM_REFILL_MARK      = 8;
localparam integer EL_RSM_SPILL_MARK       = 24;
localparam integer EL_RSM_STACK_LANES      = 8;
localparam integer EL_RSM_STACK_LANE_W     = 3;
localparam integer EL_RSM_STACK_ENTRY_W    = 32;
// Blocks covered by one initialization burst of 16 beats
localparam integer EL_RSM_INIT_BLOCKS_LOG2 = 7;

// Compare frame store: 64 words of 32 bytes
localparam integer EL_RSM_FRAME_IDX_W  = 6;

// Counter strobes (cnt_inc)
// Bit 1 (HOLD_REFUSED) stays 0, because el_pbuf counts a refusal that the
// HOLD_NAK record marks with EL_TCP_AUX_REFUSED.
localparam integer EL_RSM_CNT_HELD     = 0;
localparam integer EL_RSM_CNT_RELEASED = 2;

// ============================================================================
// DRAM read tags
// ============================================================================
// An engine's reads carry its index above the two low bits, so engine 0
// reads lists with tag 0 and blocks with tag 2, engine 1 with 4 and 6.
localparam [EL_AXI_TAG_W-1:0] EL_RSM_TAG_LIST  = 5'd0;
localparam [EL_AXI_TAG_W-1:0] EL_RSM_TAG_STACK = 5'd1;
localparam [EL_AXI_TAG_W-1:0] EL_RSM_TAG_BLOCK = 5'd2;
localparam [EL_AXI_TAG_W-1:0] EL_RSM_TAG_WRITE = 5'd0;
localparam integer            EL_RSM_TAG_KIND_W = 2;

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
// A conflicting segment kept under EVASION_FWD
localparam integer EL_RSM_HDR_KEPT      = 112;
localparam integer EL_RSM_HDR_W         = 113;

// ============================================================================
// Segment list entry (eight per 64-byte record)
// ============================================================================
localparam integer EL_RSM_ENTRIES       = 8;
localparam integer EL_RSM_ENTRY_IDX_W   = 3;
// Segments a RELEASE with the pace bit re-injects at most
localparam integer EL_RSM_RELEASE_MAX   = 1;
localparam integer EL_RSM_ENTRY_W       = 64;
localparam integer EL_RSM_LIST_W        = EL_RSM_ENTRIES * EL_RSM_ENTRY_W;
localparam integer EL_RSM_ENT_BLOCK_LSB = 0;
localparam integer EL_RSM_ENT_BLOCK_W   = 15;
localparam integer EL_RSM_ENT_DIR       = 15;
localparam integer EL_RSM_ENT_LEN_LSB   = 16;
localparam integer EL_RSM_ENT_VALID     = 28;
localparam integer EL_RSM_ENT_FIN       = 29;

// Re-injected record of a segment whose block read or write failed: no
// frame, its sequence span only (aux bit 37 of a REINJECT record without
// ORIGIN)
localparam integer EL_RSM_AUX_LOST      = 37;
localparam integer EL_RSM_ENT_SEQ_LSB   = 32;

// ============================================================================
// Command sequencer states
// ============================================================================
localparam integer EL_RSM_STATE_W = 5;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_IDLE      = 5'd0;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_LIST_REQ  = 5'd1;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_LIST_RD   = 5'd2;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_EVAL      = 5'd3;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_DECIDE    = 5'd4;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_ALLOC     = 5'd5;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_COPY      = 5'd6;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_VD        = 5'd7;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_NAK       = 5'd8;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_SCAN      = 5'd9;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_PUT       = 5'd10;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_LIST_AW   = 5'd11;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_LIST_W    = 5'd12;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_PIN       = 5'd13;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_BLK_INIT  = 5'd14;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_BLK       = 5'd15;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_ID        = 5'd16;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_FC        = 5'd17;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_BLK_PUT   = 5'd18;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_UNPIN     = 5'd19;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_SCAN_GO   = 5'd20;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_LOAD_INIT = 5'd21;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_LOAD      = 5'd22;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_CMP_NEXT  = 5'd23;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_CMP_WAIT  = 5'd24;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_CMP_END   = 5'd25;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_ANS       = 5'd26;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_VOID      = 5'd27;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_DROP      = 5'd28;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_LOST_VD   = 5'd29;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_LIST_B    = 5'd30;
localparam [EL_RSM_STATE_W-1:0] EL_RSM_S_WACK      = 5'd31;

// ============================================================================
// Free-block cache states
// ============================================================================
localparam integer EL_RSM_FREE_STATE_W = 4;
localparam [EL_RSM_FREE_STATE_W-1:0] EL_RSM_FREE_OFF         = 4'd0;
localparam [EL_RSM_FREE_STATE_W-1:0] EL_RSM_FREE_INIT_REQ    = 4'd1;
localparam [EL_RSM_FREE_STATE_W-1:0] EL_RSM_FREE_INIT_DATA   = 4'd2;
localparam [EL_RSM_FREE_STATE_W-1:0] EL_RSM_FREE_INIT_DRAIN  = 4'd3;
localparam [EL_RSM_FREE_STATE_W-1:0] EL_RSM_FREE_IDLE        = 4'd4;
localparam [EL_RSM_FREE_STATE_W-1:0] EL_RSM_FREE_REFILL_REQ  = 4'd5;
localparam [EL_RSM_FREE_STATE_W-1:0] EL_RSM_FREE_REFILL_WAIT = 4'd6;
localparam [EL_RSM_FREE_STATE_W-1:0] EL_RSM_FREE_REFILL_PUSH = 4'd7;
localparam [EL_RSM_FREE_STATE_W-1:0] EL_RSM_FREE_SPILL_POP   = 4'd8;
localparam [EL_RSM_FREE_STATE_W-1:0] EL_RSM_FREE_SPILL_REQ   = 4'd9;
localparam [EL_RSM_FREE_STATE_W-1:0] EL_RSM_FREE_SPILL_DATA  = 4'd10;
localparam [EL_RSM_FREE_STATE_W-1:0] EL_RSM_FREE_SPILL_RESP  = 4'd11;

// ============================================================================
// Compare states
// ============================================================================
localparam integer EL_RSM_CMP_STATE_W = 3;
localparam [EL_RSM_CMP_STATE_W-1:0] EL_RSM_CMP_IDLE     = 3'd0;
localparam [EL_RSM_CMP_STATE_W-1:0] EL_RSM_CMP_HDR_REQ  = 3'd1;
localparam [EL_RSM_CMP_STATE_W-1:0] EL_RSM_CMP_HDR_WAIT = 3'd2;
localparam [EL_RSM_CMP_STATE_W-1:0] EL_RSM_CMP_CALC     = 3'd3;
localparam [EL_RSM_CMP_STATE_W-1:0] EL_RSM_CMP_RUN      = 3'd4;

// ============================================================================
// DRAM write channel states
// ============================================================================
localparam integer EL_RSM_WR_STATE_W = 2;
localparam [EL_RSM_WR_STATE_W-1:0] EL_RSM_WR_IDLE = 2'd0;
localparam [EL_RSM_WR_STATE_W-1:0] EL_RSM_WR_ADDR = 2'd1;
localparam [EL_RSM_WR_STATE_W-1:0] EL_RSM_WR_DATA = 2'd2;

/* verilator lint_on UNUSEDPARAM */

`endif
