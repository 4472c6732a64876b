// ============================================================================
// el_fcache_defs.vh : flow-context cache sizes, tag layout and codes
// ============================================================================

`ifndef EL_FCACHE_DEFS_VH
`define EL_FCACHE_DEFS_VH

// Every module that includes this file sees every field; most use few.
/* verilator lint_off UNUSEDPARAM */

// ============================================================================
// Sizes
// ============================================================================
localparam integer EL_FC_SETS = 512;
localparam integer EL_FC_WAYS = 4;
localparam integer EL_FC_WAY_W = 2;
localparam integer EL_FC_MISSES = 32;
// Park entries: one per el_tcp park entry and two for lists still replaying
localparam integer EL_FC_PARKS = 30;
localparam integer EL_FC_PARK_COUNT_W = 5;
localparam integer EL_FC_OWNERS = EL_FC_MISSES + EL_FC_PARKS;
localparam integer EL_FC_OWNER_W = 6;
localparam integer EL_FC_MISS_W = 5;
localparam integer EL_FC_VICTIMS = 24;
localparam integer EL_FC_VICTIM_W = 5;
localparam integer EL_FC_NODES = 128;
localparam integer EL_FC_NODE_W = 7;
localparam integer EL_FC_COUNT_W = 8;
localparam integer EL_FC_PINS_W = 12;
localparam integer EL_FC_DELETES = 16;
localparam integer EL_FC_DELETE_W = 5;
localparam integer EL_FC_BANKS = 4;
localparam integer EL_FC_BANK_W = 2;
localparam integer EL_FC_BANK_WORDS = 512;
localparam integer EL_FC_CMDQ = 8;
// Sweep reads, which pass queued deliveries: room for every operation in L1
// to L3 and the command register beside the ones queued
localparam integer EL_FC_SWEEPQ = 6;
localparam integer EL_FC_SWEEPQ_W = 3;
localparam integer EL_FC_FTQ = EL_FC_MISSES + EL_FC_VICTIMS + EL_FC_DELETES;
localparam integer EL_FC_FTQ_COUNT_W = 7;
localparam integer EL_FC_RSPQ = 4;
localparam integer EL_FC_RSPQ_COUNT_W = 3;
localparam integer EL_FC_FP_HI_W = EL_FP_W - EL_CACHE_SET_W;

// Miss-entry key word: key, then both buckets for a repeated lookup
localparam integer EL_FC_MKEY_W = EL_KEY_W + 2 * EL_BUCKET_W;

// Victim key word: key, then slot
localparam integer EL_FC_VKEY_W = EL_KEY_W + EL_SLOT_W;

// ============================================================================
// Tag way word
// ============================================================================
localparam integer EL_FCT_VALID = 0;
localparam integer EL_FCT_PARKED = 1;
localparam integer EL_FCT_CLOSING = 2;
localparam integer EL_FCT_DELETING = 3;
localparam integer EL_FCT_ATTACHED = 4;
localparam integer EL_FCT_OWNER_LSB = 5;
localparam integer EL_FCT_FP_LSB = EL_FCT_OWNER_LSB + EL_FC_OWNER_W;
localparam integer EL_FCT_SLOT_LSB = EL_FCT_FP_LSB + EL_FC_FP_HI_W;
localparam integer EL_FCT_PINS_LSB = EL_FCT_SLOT_LSB + EL_SLOT_W;
localparam integer EL_FCT_AGED = EL_FCT_PINS_LSB + EL_FC_PINS_W;
localparam integer EL_FCT_W = EL_FCT_AGED + 1;

// Set word: four ways, then four 2-bit recency ranks (0 newest)
localparam integer EL_FC_RANK_LSB = EL_FC_WAYS * EL_FCT_W;
localparam integer EL_FC_SET_W = EL_FC_RANK_LSB + 2 * EL_FC_WAYS;

// ============================================================================
// Pipeline operations
// ============================================================================
localparam integer EL_FCO_W = 4;
localparam [3:0] EL_FCO_NONE = 4'd0;
localparam [3:0] EL_FCO_LOOKUP = 4'd1;
localparam [3:0] EL_FCO_REINJECT = 4'd2;
localparam [3:0] EL_FCO_FILL = 4'd3;
localparam [3:0] EL_FCO_REFUSE = 4'd4;
localparam [3:0] EL_FCO_RETRY = 4'd5;
localparam [3:0] EL_FCO_REPLAY = 4'd6;
localparam [3:0] EL_FCO_PORT = 4'd7;
localparam [3:0] EL_FCO_WRITE_ACK = 4'd8;
localparam [3:0] EL_FCO_DELETE_ACK = 4'd9;
localparam [3:0] EL_FCO_PROBE = 4'd10;
localparam [3:0] EL_FCO_SWEEP = 4'd11;
localparam [3:0] EL_FCO_TIMER = 4'd12;

// ============================================================================
// Owner (miss and park entry) states
// ============================================================================
localparam integer EL_FCM_W = 3;
localparam [2:0] EL_FCM_FREE = 3'd0;
localparam [2:0] EL_FCM_WAIT = 3'd1;
localparam [2:0] EL_FCM_HELD = 3'd2;
localparam [2:0] EL_FCM_REPLAY = 3'd3;
localparam [2:0] EL_FCM_PARKED = 3'd4;
localparam [2:0] EL_FCM_NOFLOW = 3'd5;

// List fields of an owner: state, head, tail, count
localparam integer EL_FC_LIST_W = EL_FCM_W + 2 * EL_FC_NODE_W + EL_FC_COUNT_W;

// Victim-buffer entry states
localparam [1:0] EL_FCV_FREE = 2'd0;
localparam [1:0] EL_FCV_WRITING = 2'd1;
localparam [1:0] EL_FCV_DRAINED = 2'd2;

// ============================================================================
// Context commands (pipeline to context store)
// ============================================================================
localparam integer EL_FCC_W = 2;
localparam [1:0] EL_FCC_DELIVER = 2'd0;
localparam [1:0] EL_FCC_INSTALL = 2'd1;
localparam [1:0] EL_FCC_SWEEP = 2'd2;
localparam [1:0] EL_FCC_COPY = 2'd3;

// Command record
localparam integer EL_FCQ_KIND_LSB = 0;
localparam integer EL_FCQ_FLOW_LSB = EL_FCQ_KIND_LSB + EL_FCC_W;
localparam integer EL_FCQ_STATUS_LSB = EL_FCQ_FLOW_LSB + EL_FLOW_W;
localparam integer EL_FCQ_PKT_LSB = EL_FCQ_STATUS_LSB + EL_LKS_W;
localparam integer EL_FCQ_EVICT = EL_FCQ_PKT_LSB + EL_PKT_W;
localparam integer EL_FCQ_VICTIM_LSB = EL_FCQ_EVICT + 1;
localparam integer EL_FCQ_FROM_VICT = EL_FCQ_VICTIM_LSB + EL_FC_VICTIM_W;
localparam integer EL_FCQ_SRC_LSB = EL_FCQ_FROM_VICT + 1;
localparam integer EL_FCQ_SLOT_LSB = EL_FCQ_SRC_LSB + EL_FC_MISS_W;
localparam integer EL_FCQ_FP_LSB = EL_FCQ_SLOT_LSB + EL_SLOT_W;
localparam integer EL_FCQ_W = EL_FCQ_FP_LSB + EL_FC_FP_HI_W;

// Flow field of a FULL delivery toward el_tcp: the cause, EL_FTQ_FULL_REFUSED
// or EL_FTQ_FULL_ERROR, above it zero. A refused miss entry keeps the cause in
// the same bits of its slot field.
localparam integer EL_FCD_CAUSE_LSB = 0;
localparam integer EL_FCD_CAUSE_W = 1;

// Timer request (sweep to pipeline)
localparam integer EL_FCR_FLOW_LSB = 0;
localparam integer EL_FCR_FP_LSB = EL_FCR_FLOW_LSB + EL_FLOW_W;
localparam integer EL_FCR_PTYPE_LSB = EL_FCR_FP_LSB + EL_FC_FP_HI_W;
localparam integer EL_FCR_DIR_LSB = EL_FCR_PTYPE_LSB + EL_PTYPE_W;
localparam integer EL_FCR_AUX_LSB = EL_FCR_DIR_LSB + 1;
localparam integer EL_FCR_W = EL_FCR_AUX_LSB + EL_AUX_W;


// ============================================================================
// Pipeline operation record
// ============================================================================
localparam integer EL_FCP_KIND_LSB = 0;
localparam integer EL_FCP_SET_LSB = EL_FCP_KIND_LSB + EL_FCO_W;
localparam integer EL_FCP_WAY_LSB = EL_FCP_SET_LSB + EL_CACHE_SET_W;
localparam integer EL_FCP_OWNER_LSB = EL_FCP_WAY_LSB + EL_FC_WAY_W;
localparam integer EL_FCP_PORTOP_LSB = EL_FCP_OWNER_LSB + EL_FC_OWNER_W;
localparam integer EL_FCP_STATUS_LSB = EL_FCP_PORTOP_LSB + EL_FCOP_W;
localparam integer EL_FCP_SLOT_LSB = EL_FCP_STATUS_LSB + EL_LKS_W;
localparam integer EL_FCP_VICTIM_LSB = EL_FCP_SLOT_LSB + EL_SLOT_W;
localparam integer EL_FCP_CREATE = EL_FCP_VICTIM_LSB + EL_FC_VICTIM_W;
localparam integer EL_FCP_PKT_LSB = EL_FCP_CREATE + 1;
localparam integer EL_FCP_KEY_LSB = EL_FCP_PKT_LSB + EL_PKT_W;
localparam integer EL_FCP_B1_LSB = EL_FCP_KEY_LSB + EL_KEY_W;
localparam integer EL_FCP_B2_LSB = EL_FCP_B1_LSB + EL_BUCKET_W;
localparam integer EL_FCP_FP_LSB = EL_FCP_B2_LSB + EL_BUCKET_W;
localparam integer EL_FCP_W = EL_FCP_FP_LSB + EL_FP_W;

// Table request record (pipeline to request queue)
localparam integer EL_FCF_KIND_LSB = 0;
localparam integer EL_FCF_TAG_LSB = EL_FCF_KIND_LSB + EL_FTQ_KIND_W;
localparam integer EL_FCF_KEY_LSB = EL_FCF_TAG_LSB + EL_FTQ_TAG_W;
localparam integer EL_FCF_B1_LSB = EL_FCF_KEY_LSB + EL_KEY_W;
localparam integer EL_FCF_B2_LSB = EL_FCF_B1_LSB + EL_BUCKET_W;
localparam integer EL_FCF_FP_LSB = EL_FCF_B2_LSB + EL_BUCKET_W;
localparam integer EL_FCF_CREATE = EL_FCF_FP_LSB + EL_FP_W;
// A delete has no use for the create bit: it marks a flow removed by aging.
localparam integer EL_FCF_AGED = EL_FCF_CREATE;
localparam integer EL_FCF_SLOT_LSB = EL_FCF_CREATE + 1;
localparam integer EL_FCF_W = EL_FCF_SLOT_LSB + EL_SLOT_W;

// Table request source (decision to the L3 request builder)
localparam integer EL_FCG_W = 2;
localparam [1:0] EL_FCG_LOOKUP = 2'd0;
localparam [1:0] EL_FCG_REPEAT = 2'd1;
localparam [1:0] EL_FCG_WRITE = 2'd2;
localparam [1:0] EL_FCG_DELETE = 2'd3;

// Context-store bank requesters
localparam integer EL_FC_REQ_TCP = 0;
localparam integer EL_FC_REQ_DISP = 1;
localparam integer EL_FC_REQ_ACT = 2;
localparam integer EL_FC_REQ_INT = 3;

// Context bytes with merge rules of their own
localparam integer EL_FC_ACT_BYTE = EL_CTX_ACT_LSB / 8;
localparam integer EL_FC_EPOCH_BYTE = EL_CTX_EPOCH_LSB / 8;
localparam [EL_CTX_MASK_W-1:0] EL_FC_ACT_MASK = 64'd1 << EL_FC_ACT_BYTE;
localparam [EL_CTX_MASK_W-1:0] EL_FC_EPOCH_MASK = 64'd1 << EL_FC_EPOCH_BYTE;
localparam [EL_CTX_MASK_W-1:0] EL_FC_DROP0_MASK = 64'hF << (EL_CTX_DROPSEQ0_LSB / 8);
localparam [EL_CTX_MASK_W-1:0] EL_FC_DROP1_MASK = 64'hF << (EL_CTX_DROPSEQ1_LSB / 8);
localparam [EL_CTX_MASK_W-1:0] EL_FC_DROP_MASK = EL_FC_DROP0_MASK | EL_FC_DROP1_MASK;

// Hold timer word: valid, direction, lowest held sequence, first seen, and
// a timeout already raised for this segment
localparam integer EL_FCH_VALID = 0;
localparam integer EL_FCH_DIR = 1;
localparam integer EL_FCH_LOW_LSB = 2;
localparam integer EL_FCH_SINCE_LSB = 34;
localparam integer EL_FCH_FIRED = 66;
localparam integer EL_FCH_W = 67;

// ============================================================================
// Off-chip hold timers
// ============================================================================
// One entry per flow that can hold a block of the reassembly store
localparam integer EL_FC_HOLDS = 32768;
localparam integer EL_FC_HOLD_W = 15;

// Entries per timer word, so that a scan pass reads 4,096 words
localparam integer EL_FC_HOLD_LANES = 8;
localparam integer EL_FC_HOLD_LANE_W = 3;

// Timer word: direction, lowest held sequence, held count, start time
localparam integer EL_FCE_DIR = 0;
localparam integer EL_FCE_LOW_LSB = 1;
localparam integer EL_FCE_COUNT_LSB = 33;
localparam integer EL_FCE_SINCE_LSB = 37;
localparam integer EL_FCE_W = 69;

// Entry index of a flow in the context it leaves in the table: seven bits
// above the slot, the top five of the generation byte, the top two of the
// action byte and the top flag bit. The cache clears them at an install and
// sets them at every write-back. Generation bits 1 and 2 carry the lost
// marks of el_ftbl.
localparam integer EL_FC_STAMP_LOW_LSB = EL_CTX_SLOT_LSB + EL_SLOT_W;
localparam integer EL_FC_STAMP_MID_LSB = EL_CTX_GEN_LSB + 3;
localparam integer EL_FC_STAMP_ACT_LSB = EL_CTX_ACT_LSB + 6;
localparam integer EL_FC_STAMP_TOP     = EL_CTX_FLAGS_LSB + 7;

// Resident sweep wait before a step while SWEEP_RATE is 0 or at least 6,
// which gives a step every 8 cycles and a pass in 16,384
localparam [15:0] EL_FC_HOLD_PACE = 16'd6;

// Cycles of pace a sweep that waited to issue may make up, four steps at
// EL_FC_HOLD_PACE; at most 63
localparam integer EL_FC_SWEEP_CATCHUP = 32;

// Table response record (response queue)
localparam integer EL_FCS_KIND_LSB = 0;
localparam integer EL_FCS_TAG_LSB = EL_FCS_KIND_LSB + EL_FTQ_KIND_W;
localparam integer EL_FCS_STATUS_LSB = EL_FCS_TAG_LSB + EL_FTQ_TAG_W;
localparam integer EL_FCS_SLOT_LSB = EL_FCS_STATUS_LSB + EL_LKS_W;
localparam integer EL_FCS_W = EL_FCS_SLOT_LSB + EL_SLOT_W;

/* verilator lint_on UNUSEDPARAM */

`endif
