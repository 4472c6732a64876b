// ============================================================================
// el_ftbl_defs.vh : flow cache to flow table port codes
// ============================================================================

`ifndef EL_FTBL_DEFS_VH
`define EL_FTBL_DEFS_VH

/* verilator lint_off UNUSEDPARAM */

// ============================================================================
// Request and response kinds
// ============================================================================
localparam integer EL_FTQ_KIND_W = 2;
localparam [1:0] EL_FTQ_LOOKUP = 2'd0;
localparam [1:0] EL_FTQ_WRITE = 2'd1;
localparam [1:0] EL_FTQ_DELETE = 2'd2;

// miss entry, victim-buffer entry or way of the requester
localparam integer EL_FTQ_TAG_W = 11;

// ============================================================================
// Boundary widths
// ============================================================================
// Key, bucket, fingerprint, slot, context and status use EL_KEY_W,
// EL_BUCKET_W, EL_FP_W, EL_SLOT_W, EL_CTX_W and EL_LKS_W.
localparam integer EL_FTQ_W = EL_FTQ_KIND_W + EL_FTQ_TAG_W + EL_KEY_W + 2 * EL_BUCKET_W + EL_FP_W + 1 + EL_SLOT_W + EL_CTX_W;

// ============================================================================
// Table engine sizes
// ============================================================================
localparam integer EL_FT_OPS = 32;
localparam integer EL_FT_OP_W = 5;
localparam integer EL_FT_KICK_MOVES = 8;
localparam integer EL_FT_MOVE_W = 4;
localparam integer EL_FT_AGE_W = 8;

/* verilator lint_on UNUSEDPARAM */

`endif
