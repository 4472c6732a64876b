// ============================================================================
// el_tcp_defs.vh : TCP tracking constants and context view
// ============================================================================

`ifndef EL_TCP_DEFS_VH
`define EL_TCP_DEFS_VH

// ============================================================================
// Sizes
// ============================================================================
localparam integer EL_TCP_HIST = 5;
localparam integer EL_TCP_HIST_W = 3;
localparam [EL_TCP_HIST_W-1:0] EL_TCP_HIST_LAST = EL_TCP_HIST[EL_TCP_HIST_W-1:0] - 1'b1;
localparam integer EL_TCP_PARKS = 28;
localparam integer EL_TCP_PARK_W = 5;
// Tail of a compared segment: fin, frame end, data end, data start, payload
// offset, packet id
localparam integer EL_TCP_TAIL_W = 1 + 32 + 32 + 2 * EL_OFF_W + EL_PKT_ID_W;
localparam integer EL_TCP_SIDE = 8;
localparam integer EL_TCP_SIDE_W = 3;
localparam integer EL_TCP_QUEUE = 2;
localparam integer EL_TCP_QUEUE_CNT_W = $clog2(EL_TCP_QUEUE + 1);

// Verdict phases: a waiting record replays once the phase count has moved
// on by two, so every frame sent before it without a verdict has one
localparam integer EL_TCP_TICKET_W = 3;
localparam [EL_TCP_TICKET_W-1:0] EL_TCP_TICKET_WAIT = 3'd2;

// Park entries whose flow has packet, timer or side-lane records in the
// stages or the lane; their views are kept in the history
localparam integer EL_TCP_DIVERTS = 2;

// el_rsm command queue: two entries kept per park entry for the commands of
// records from el_rsm, and the rest shared by packet records
localparam integer EL_TCP_RESERVE = 2 * EL_TCP_PARKS;
localparam integer EL_TCP_SHARED = 8;
localparam integer EL_TCP_COMMANDS = EL_TCP_RESERVE + EL_TCP_SHARED;
localparam integer EL_TCP_COMMANDS_W = 7;

// ============================================================================
// Context bits owned by el_tcp beyond the shared ones
// ============================================================================
// Flag byte: restart pending per direction
localparam integer EL_TCP_CTXF_RESTART0 = 6;
localparam integer EL_TCP_CTXF_RESTART1 = 7;

// Action byte: rule drop recorded in DROPSEQ per direction (set by el_act)
localparam integer EL_TCP_CTXA_DROPV0 = EL_CTXA_DROPV0;
localparam integer EL_TCP_CTXA_DROPV1 = EL_CTXA_DROPV1;

// ============================================================================
// Record aux bits between el_tcp and el_rsm
// ============================================================================
// el_rsm to el_tcp: overlap differed, compare answer
localparam integer EL_TCP_AUX_CONFLICT = 37;
localparam integer EL_TCP_AUX_ORIGIN = 38;
// el_tcp to el_rsm: RELEASE that only compares and answers
localparam integer EL_TCP_AUX_COMPARE = 37;
// el_tcp to el_rsm: HOLD that keeps a conflicting segment (EVASION_FWD)
localparam integer EL_TCP_AUX_KEEP = 38;
// el_rsm to el_tcp: refusal record of a conflicting segment that was kept
localparam integer EL_TCP_AUX_KEPT = 38;
// el_tcp to el_rsm: RELEASE that re-injects at most EL_RSM_RELEASE_MAX
// segments, so that the releases of parked flows take turns
localparam integer EL_TCP_AUX_PACE = 36;
// el_tcp to el_rsm: the other direction holds segments
localparam integer EL_TCP_AUX_OTHER = 39;
// el_rsm to el_tcp: release end without a frame (the release took nothing)
localparam integer EL_TCP_AUX_VOID = 39;
// el_rsm to el_tcp: released segment lost to a block read or write error,
// no frame, its sequence span only (REINJECT without ORIGIN)
localparam integer EL_TCP_AUX_LOST = 37;
// el_rsm to el_tcp: refusal or compare answer whose conflict is a payload byte
// at or beyond a held FIN, dropped whatever EVASION_FWD says
localparam integer EL_TCP_AUX_FIN_CONFLICT = 36;
// el_rsm to el_tcp: compare answer without CONFLICT whose list or held bytes
// could not be read, so the frame is dropped
localparam integer EL_TCP_AUX_FAILED = 36;
// el_rsm to el_tcp: refusal that counts HOLD_REFUSED (HOLD_NAK)
localparam integer EL_TCP_AUX_REFUSED = 39;

// ============================================================================
// Context view (el_tcp fields of the 64-byte context)
// ============================================================================
localparam integer EL_TCPV_NEXT_LSB = 0;
localparam integer EL_TCPV_BASE_LSB = 32;
localparam integer EL_TCPV_LOW_LSB = 64;
localparam integer EL_TCPV_DROP_LSB = 96;
localparam integer EL_TCPV_TCP_LSB = 128;
localparam integer EL_TCPV_DIR_W = 136;
localparam integer EL_TCPV_FLAGS_LSB = 272;
localparam integer EL_TCPV_ACT_LSB = 280;
localparam integer EL_TCPV_GEN_LSB = 288;
localparam integer EL_TCPV_LOST = EL_TCPV_GEN_LSB + EL_CTX_LOST - EL_CTX_GEN_LSB;
localparam integer EL_TCPV_LOST_LIST = EL_TCPV_GEN_LSB + EL_CTX_LOST_LIST - EL_CTX_GEN_LSB;
localparam integer EL_TCPV_EPOCH_LSB = 296;
localparam integer EL_TCPV_SEEN_LSB = 304;
localparam integer EL_TCPV_SLOT_LSB = 336;
localparam integer EL_TCPV_W = 368;

// Context bytes el_tcp writes (all but STATES, STAG and SLOT). It changes the
// ACT byte only to clear it when a SYN starts a new connection.
localparam [63:0] EL_TCP_OWNED_MASK = 64'h0F3F_FFFF_0000_FFFF;

// ============================================================================
// Output queue entries: packet buffer, scan ranges, el_rsm commands, context
// writes and operations
// ============================================================================
localparam integer EL_TCP_PBQ_W = EL_PKT_ID_W + EL_FLOW_W + 3 + EL_VERDICT_W;
localparam integer EL_TCP_DSQ_W = 2 + 2 * EL_RNG_W;
localparam integer EL_TCP_RSQ_W = 2 + EL_RSOP_W + EL_PKT_W + EL_FLOW_W + EL_SLOT_W + 32;
localparam integer EL_TCP_FCQ_W = 3 + EL_FLOW_W + EL_CTX_MASK_W + EL_CTX_W + 2 * EL_FCOP_W;

// ============================================================================
// Counter strobes (cnt_inc bits)
// ============================================================================
// Bits 0 (RETRANS), 1 (OUT_OF_WINDOW) and 4 (EVASION) stay 0, because el_pbuf
// counts the frames that flow tracking hands it with a code in pbuf_retx or
// with pbuf_evasion, and the conflicting segments that el_rsm kept when they
// are released.
localparam integer EL_TCP_CNT_UNTRACKED = 2;
localparam integer EL_TCP_CNT_HOLD_TIMEOUT = 3;
localparam integer EL_TCP_CNT_DROP_BLOCKED = 5;
localparam integer EL_TCP_CNT_DROP_TABLE_FULL = 6;

// ============================================================================
// Park table states
// ============================================================================
localparam [1:0] EL_TCP_PARK_NONE = 2'd0;
localparam [1:0] EL_TCP_PARK_PARKED = 2'd1;
localparam [1:0] EL_TCP_PARK_DRAINING = 2'd2;
localparam [1:0] EL_TCP_PARK_WAITING = 2'd3;

// ============================================================================
// Rule drop seen on el_act's context port
// ============================================================================
// Per direction a valid bit and DROPSEQ, then the blocked bit and the epoch
localparam integer EL_TCP_MARK_VALID0 = 0;
localparam integer EL_TCP_MARK_SEQ0_LSB = 1;
localparam integer EL_TCP_MARK_VALID1 = 33;
localparam integer EL_TCP_MARK_SEQ1_LSB = 34;
localparam integer EL_TCP_MARK_BLOCKED = 66;
localparam integer EL_TCP_MARK_EPOCH_LSB = 67;
localparam integer EL_TCP_MARK_W = 75;

`endif
