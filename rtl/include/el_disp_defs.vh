// ============================================================================
// el_disp_defs.vh : dispatcher sizes and record layouts
// ============================================================================

`ifndef EL_DISP_DEFS_VH
`define EL_DISP_DEFS_VH

/* verilator lint_off UNUSEDPARAM */

`include "el_tcp_defs.vh"

// ============================================================================
// Sizes
// ============================================================================
localparam integer DISP_SLOTS        = 256;
localparam integer DISP_JOBS_W       = 4;
localparam integer DISP_MIRROR       = 16;
localparam integer DISP_STREAM_W     = EL_FLOW_W + 1 + EL_DFA_IDX_W;
localparam integer DISP_MIRROR_ROW_W = DISP_STREAM_W * DISP_MIRROR;
localparam integer DISP_READS        = 4;
localparam integer DISP_LEAVES       = 4;
localparam integer DISP_RESIDENT_W   = 9;
// Packets with a range still to come, one per el_tcp park entry
localparam integer DISP_OPEN         = EL_TCP_PARKS;
localparam integer DISP_OPEN_W       = EL_TCP_PARK_W;
// Free-slot search in groups of 16 slots
localparam integer DISP_FREE_GROUP_W     = 4;
localparam integer DISP_FREE_GROUP_SLOTS = 1 << DISP_FREE_GROUP_W;
localparam integer DISP_FREE_GROUPS      = DISP_SLOTS >> DISP_FREE_GROUP_W;
localparam integer DISP_FREE_GROUP_NODES = 2 * DISP_FREE_GROUP_SLOTS - 1;
localparam integer DISP_FREE_TOP_NODES   = 2 * DISP_FREE_GROUPS - 1;
localparam integer DISP_FREE_GROUP_ID_W  = EL_JOB_TAG_W - DISP_FREE_GROUP_W;
// low flow-handle bits kept per slot to check a packet's predecessor
localparam integer DISP_OWNER_W          = 7;
// jobs in flight per generation slot
localparam integer DISP_GEN_JOBS_W       = 16;

// ============================================================================
// Flow binding: engine, holds (jobs in flight, resident streams) and the
// epoch of the flow's newest range
// ============================================================================
localparam integer DISP_FLOWS         = 1 << EL_FLOW_W;
// A flow holds at most 4 x (1 + 284 + 1) jobs being bound, queued and
// staged, 12 in its engine, 2 in the report queue and 8 resident streams,
// 1,166 in all.
localparam integer DISP_HOLD_W          = 11;
localparam integer DISP_BIND_EPOCH_W    = 6;
localparam integer DISP_BIND_HOLD_LSB   = 0;
localparam integer DISP_BIND_ENG_LSB    = DISP_HOLD_W;
localparam integer DISP_BIND_EPOCH_LSB  = DISP_BIND_ENG_LSB + EL_ENGINE_W;
localparam integer DISP_BIND_NEWEST_LSB = DISP_BIND_EPOCH_LSB + DISP_BIND_EPOCH_W;
localparam integer DISP_BIND_W          = DISP_BIND_NEWEST_LSB + EL_JOB_TAG_W;
// 16 flows a row, so the table fits eight 128 x 64 register files
localparam integer DISP_BIND_SEL_W      = 4;
localparam integer DISP_BIND_ROW_W      = EL_FLOW_W - DISP_BIND_SEL_W;
localparam integer DISP_BIND_ROWS       = DISP_FLOWS >> DISP_BIND_SEL_W;
localparam integer DISP_BIND_WORD_W     = DISP_BIND_W << DISP_BIND_SEL_W;

// ============================================================================
// Engine load in bytes bound and not yet scanned
// ============================================================================
// (4 x (284 + 1) + 12) x 4,095 bytes at most
localparam integer DISP_ELOAD_W      = 23;
// least-loaded search key: load, then engine offset from the rotating start
localparam integer DISP_LEAST_KEY_W  = DISP_ELOAD_W + EL_ENGINE_W;

// ============================================================================
// Linked range store: one entry per packet slot for the first range of a
// packet and one per open packet for its tail range
// ============================================================================
localparam integer DISP_STORE        = DISP_SLOTS + DISP_OPEN;
localparam integer DISP_STORE_W      = 9;
localparam integer DISP_SCOUNT_W     = 9;

// range entry fields
localparam integer DISP_Q_PKT_LSB     = 0;
localparam integer DISP_Q_FLOW_LSB    = DISP_Q_PKT_LSB + EL_PKT_ID_W;
localparam integer DISP_Q_DIR_LSB     = DISP_Q_FLOW_LSB + EL_FLOW_W;
localparam integer DISP_Q_OFF_LSB     = DISP_Q_DIR_LSB + 1;
localparam integer DISP_Q_LEN_LSB     = DISP_Q_OFF_LSB + EL_OFF_W;
localparam integer DISP_Q_SOFF_LSB    = DISP_Q_LEN_LSB + EL_LEN_W;
localparam integer DISP_Q_GEN_LSB     = DISP_Q_SOFF_LSB + 32;
localparam integer DISP_Q_EPOCH_LSB   = DISP_Q_GEN_LSB + EL_GEN_W;
localparam integer DISP_Q_RESTART_LSB = DISP_Q_EPOCH_LSB + EL_EPOCH_W;
localparam integer DISP_Q_TAG_LSB     = DISP_Q_RESTART_LSB + 1;
localparam integer DISP_Q_NDFA_LSB    = DISP_Q_TAG_LSB + EL_JOB_TAG_W;
localparam integer DISP_Q_W           = DISP_Q_NDFA_LSB + 3;

// Staging register of one engine
localparam integer DISP_STG_W     = 3;
localparam [2:0]   DISP_STG_EMPTY = 3'd0;
localparam [2:0]   DISP_STG_LOAD  = 3'd1;
localparam [2:0]   DISP_STG_READ  = 3'd2;
localparam [2:0]   DISP_STG_WAIT  = 3'd3;
localparam [2:0]   DISP_STG_READY = 3'd4;

// ============================================================================
// Saved states in the flow context: entry address and image number
// ============================================================================
// A saved state holds the 14-bit entry address, zero-extended. The tag byte
// of its direction holds the image number of its generation slot.
localparam integer DISP_ADDR_W       = 14;
localparam integer DISP_IMAGE_W      = EL_STAG_IMAGE_W;
localparam integer DISP_IMAGES       = 1 << DISP_IMAGE_W;

// ============================================================================
// Packet information (the done record)
// ============================================================================
localparam integer DISP_INFO_W       = EL_DONE_W;
localparam integer DISP_INFO_GEN_LSB = EL_DONE_GEN_LSB;

// ============================================================================
// State write-back record
// ============================================================================
localparam integer DISP_WB_STATE_LSB = 0;
localparam integer DISP_WB_IMAGE_LSB = DISP_WB_STATE_LSB + DISP_ADDR_W;
localparam integer DISP_WB_GEN_LSB   = DISP_WB_IMAGE_LSB + DISP_IMAGE_W;
localparam integer DISP_WB_DFA_LSB   = DISP_WB_GEN_LSB + EL_GEN_W;
localparam integer DISP_WB_DIR_LSB   = DISP_WB_DFA_LSB + EL_DFA_IDX_W;
localparam integer DISP_WB_FLOW_LSB  = DISP_WB_DIR_LSB + 1;
localparam integer DISP_WB_W         = DISP_WB_FLOW_LSB + EL_FLOW_W;

// ============================================================================
// Saved states of one direction (ctx read, per pending range)
// ============================================================================
localparam integer DISP_SAVED_W      = 4 * EL_STATE_W + 8;

/* verilator lint_on UNUSEDPARAM */

`endif
