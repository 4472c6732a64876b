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

// Slot field of a FULL answer: a refusal, or a lookup or insert whose table
// read or write failed
localparam integer EL_FTQ_FULL_REFUSED = 0;
localparam integer EL_FTQ_FULL_ERROR = 1;

// ============================================================================
// Boundary widths
// ============================================================================
// Key, bucket, fingerprint, slot, context and status use EL_KEY_W,
// EL_BUCKET_W, EL_FP_W, EL_SLOT_W, EL_CTX_W and EL_LKS_W.
localparam integer EL_FTQ_W = EL_FTQ_KIND_W + EL_FTQ_TAG_W + EL_KEY_W + 2 * EL_BUCKET_W + EL_FP_W + 1 + EL_SLOT_W + EL_CTX_W;

// Request fields above kind and tag
localparam integer EL_FTQ_KEY_LSB = EL_FTQ_KIND_W + EL_FTQ_TAG_W;
localparam integer EL_FTQ_B1_LSB = EL_FTQ_KEY_LSB + EL_KEY_W;
localparam integer EL_FTQ_B2_LSB = EL_FTQ_B1_LSB + EL_BUCKET_W;
localparam integer EL_FTQ_FP_LSB = EL_FTQ_B2_LSB + EL_BUCKET_W;
localparam integer EL_FTQ_CREATE_LSB = EL_FTQ_FP_LSB + EL_FP_W;
localparam integer EL_FTQ_SLOT_LSB = EL_FTQ_CREATE_LSB + 1;
localparam integer EL_FTQ_CTX_LSB = EL_FTQ_SLOT_LSB + EL_SLOT_W;

// Response: kind, tag, status, slot and context
localparam integer EL_FT_RSP_W = EL_FTQ_KIND_W + EL_FTQ_TAG_W + EL_LKS_W + EL_SLOT_W + EL_CTX_W;

// Key bits beyond the first slot beat
localparam integer EL_FT_KEY_HIGH_W = EL_KEY_W - EL_AXI_DATA_W;

// ============================================================================
// Table engine sizes
// ============================================================================
localparam integer EL_FT_OPS = 64;
localparam integer EL_FT_OP_W = 6;
localparam integer EL_FT_KICK_MOVES = 8;
localparam integer EL_FT_MOVE_W = 4;
localparam integer EL_FT_KICK_NODES = 32;
localparam integer EL_FT_NODE_W = 5;
localparam integer EL_FT_AGE_W = 8;

// The insert's own two buckets are the roots of the kick-out search tree
localparam integer EL_FT_KICK_ROOTS = 2;

// Victim record of a search node: parent node, entry in the parent,
// signature word
localparam integer EL_FT_LINK_W = EL_FT_NODE_W + 2 + 64;

// Operations accepted while an earlier operation holds one of their buckets.
// They wait without holding up the requests behind them.
localparam integer EL_FT_LOCK_WAITS = 8;

// Inserts that may hold the kick-out engine, the one it serves included. A
// further insert with both buckets full is refused at once.
localparam integer EL_FT_KICK_SEATS = 8;

// Searches of one insert. A search that met a lock held by another operation,
// or gave way to the head, runs again up to this number in all.
localparam integer EL_FT_KICK_SEARCHES = 3;
localparam integer EL_FT_SEARCH_W = 2;

// TABLE_FULL records waiting for the event port, beyond which a refusal
// writes none
localparam integer EL_FT_EVENTS = 4;

// Attempts of the block write that clears a failed insert or a failed move
localparam integer EL_FT_CLEAR_TRIES = 4;
localparam integer EL_FT_CLEAR_TRY_W = 3;

// Attempts of an insert's slot and block writes before the flow is refused
localparam integer EL_FT_INSERT_TRIES = 4;

// Slots of write-backs that could record neither their context nor the loss
// of it in DRAM. A write-back that needs a place while all are taken writes
// its entry again until a write passes or a place frees.
localparam integer EL_FT_LOST_SLOTS = 8;

// Remembered failed searches and their lifetime of three to four ticks of
// 2^18 cycles (about 1.3 to 1.75 ms at 600 MHz)
localparam integer EL_FT_REFUSALS = 32;
localparam integer EL_FT_REFUSAL_W = 5;
localparam integer EL_FT_REFUSE_TICK_LOG2 = 18;
localparam integer EL_FT_REFUSE_AGE_W = 2;

// A sweep pass is forced to finish within this many epochs (log2), so a
// bucket is visited at least once per 64 epochs.
localparam integer EL_FT_PASS_EPOCHS_LOG2 = 5;

// Hold loads in flight at once, each a sweep step of its own under the lock
// of its slot's bucket. Eight cover a load every 25 cycles at a step of about
// 200 cycles, far above the rate at which holds are stored.
localparam integer EL_FT_HOLD_LOADS = 8;
localparam integer EL_FT_HOLD_LOAD_W = 3;

// ============================================================================
// Operation kinds and phases
// ============================================================================
localparam [1:0] EL_FT_KIND_LOOKUP = 2'd0;
localparam [1:0] EL_FT_KIND_WRITE = 2'd1;
localparam [1:0] EL_FT_KIND_DELETE = 2'd2;
localparam [1:0] EL_FT_KIND_SWEEP = 2'd3;

localparam integer EL_FT_PHASE_W = 5;
localparam [4:0] EL_FT_FREE = 5'd0;
localparam [4:0] EL_FT_SIG_FIRST = 5'd1;
localparam [4:0] EL_FT_SIG_SECOND = 5'd2;
localparam [4:0] EL_FT_SIG_WAIT = 5'd3;
localparam [4:0] EL_FT_SLOT_READ = 5'd4;
localparam [4:0] EL_FT_SLOT_WAIT = 5'd5;
localparam [4:0] EL_FT_INSERT_SLOT = 5'd6;
localparam [4:0] EL_FT_INSERT_SIG = 5'd7;
localparam [4:0] EL_FT_BLOCK_READ = 5'd8;
localparam [4:0] EL_FT_BLOCK_WAIT = 5'd9;
localparam [4:0] EL_FT_CTX_WRITE = 5'd10;
localparam [4:0] EL_FT_BLOCK_WRITE = 5'd11;
localparam [4:0] EL_FT_WRITE_WAIT = 5'd12;
localparam [4:0] EL_FT_RESPOND = 5'd13;
localparam [4:0] EL_FT_PROBE = 5'd14;
localparam [4:0] EL_FT_KEY_READ = 5'd15;
localparam [4:0] EL_FT_KEY_WAIT = 5'd16;
localparam [4:0] EL_FT_KICK_WAIT = 5'd17;
localparam [4:0] EL_FT_KICK = 5'd18;
localparam [4:0] EL_FT_REFUSE_CHECK = 5'd19;
localparam [4:0] EL_FT_REFUSE_WAIT = 5'd20;
localparam [4:0] EL_FT_KICK_CLAIM = 5'd21;

// ============================================================================
// Write data descriptors
// ============================================================================
localparam [1:0] EL_FT_WRITE_KEY = 2'd0;
localparam [1:0] EL_FT_WRITE_CTX = 2'd1;
localparam [1:0] EL_FT_WRITE_SIG = 2'd2;
localparam [1:0] EL_FT_WRITE_ZERO = 2'd3;

// A write-back writes its entry alone under a byte strobe. The other modes
// write the whole block from the operation's copy.
localparam [1:0] EL_FT_SIG_SET = 2'd0;
localparam [1:0] EL_FT_SIG_ENTRY = 2'd1;
localparam [1:0] EL_FT_SIG_CLEAR = 2'd2;

localparam integer EL_FT_WD_OP_LSB = 0;
localparam integer EL_FT_WD_KIND_LSB = EL_FT_WD_OP_LSB + EL_FT_OP_W;
localparam integer EL_FT_WD_MODE_LSB = EL_FT_WD_KIND_LSB + 2;
localparam integer EL_FT_WD_ENTRY_LSB = EL_FT_WD_MODE_LSB + 2;
localparam integer EL_FT_WD_SELECT_LSB = EL_FT_WD_ENTRY_LSB + 2;
localparam integer EL_FT_WD_LEN_LSB = EL_FT_WD_SELECT_LSB + 1;
localparam integer EL_FT_WD_VALUE_LSB = EL_FT_WD_LEN_LSB + 4;
localparam integer EL_FT_WD_KICK_LSB = EL_FT_WD_VALUE_LSB + 64;
localparam integer EL_FT_WD_W = EL_FT_WD_KICK_LSB + 1;

// ============================================================================
// Clear bursts
// ============================================================================
localparam integer EL_FT_CLEAR_BEATS = 16;

// ============================================================================
// Sweep outcomes
// ============================================================================
localparam [1:0] EL_FT_SWEEP_NONE = 2'd0;
localparam [1:0] EL_FT_SWEEP_AGED = 2'd1;
localparam [1:0] EL_FT_SWEEP_LOAD = 2'd2;

// ============================================================================
// Kick-out engine states
// ============================================================================
localparam integer EL_FT_KICK_STATE_W = 5;
localparam [4:0] EL_FT_KICK_IDLE = 5'd0;
localparam [4:0] EL_FT_KICK_READ = 5'd1;
localparam [4:0] EL_FT_KICK_READ_WAIT = 5'd2;
localparam [4:0] EL_FT_KICK_LOAD = 5'd3;
localparam [4:0] EL_FT_KICK_CAPTURE = 5'd4;
localparam [4:0] EL_FT_KICK_PICK = 5'd5;
localparam [4:0] EL_FT_KICK_PROBE = 5'd6;
localparam [4:0] EL_FT_KICK_PROBE_WAIT = 5'd7;
localparam [4:0] EL_FT_KICK_MOVE_LOAD = 5'd8;
localparam [4:0] EL_FT_KICK_MOVE_READ = 5'd9;
localparam [4:0] EL_FT_KICK_MOVE_WAIT = 5'd10;
localparam [4:0] EL_FT_KICK_MOVE_SLOT = 5'd11;
localparam [4:0] EL_FT_KICK_MOVE_SIG = 5'd12;
localparam [4:0] EL_FT_KICK_MOVE_ACK = 5'd13;
localparam [4:0] EL_FT_KICK_CLEAN = 5'd14;
localparam [4:0] EL_FT_KICK_CLEAN_ACK = 5'd15;
localparam [4:0] EL_FT_KICK_FINISH = 5'd16;

// ============================================================================
// Small engine states
// ============================================================================
// refusal check
localparam [1:0] EL_FT_CHECK_IDLE = 2'd0;
localparam [1:0] EL_FT_CHECK_COMPARE = 2'd1;
localparam [1:0] EL_FT_CHECK_RESULT = 2'd2;

// response build
localparam [1:0] EL_FT_BUILD_IDLE = 2'd0;
localparam [1:0] EL_FT_BUILD_READ = 2'd1;
localparam [1:0] EL_FT_BUILD_OUT = 2'd2;

// sweep probe port
localparam [1:0] EL_FT_PROBE_IDLE = 2'd0;
localparam [1:0] EL_FT_PROBE_SEND = 2'd1;
localparam [1:0] EL_FT_PROBE_WAIT = 2'd2;

/* verilator lint_on UNUSEDPARAM */

`endif
