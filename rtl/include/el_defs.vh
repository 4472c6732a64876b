// ============================================================================
// el_defs.vh : shared widths, record layouts and codes
// ============================================================================
// Records are flat vectors. Every field has a _LSB and a _W localparam, and
// fields are packed from bit 0 upward in the order listed.

`ifndef EL_DEFS_VH
`define EL_DEFS_VH

// Every module that includes this file sees every field; most use few.
/* verilator lint_off UNUSEDPARAM */

// ============================================================================
// Port and bus widths
// ============================================================================
localparam integer EL_AXIS_DATA_W = 128;
localparam integer EL_AXIS_KEEP_W = 16;
localparam integer EL_PORT_W      = 4;
localparam integer EL_TUSER_W     = 5;
localparam integer EL_TUSER_ERR   = 4;

localparam integer EL_AXI_DATA_W  = 256;
localparam integer EL_AXI_STRB_W  = 32;
localparam integer EL_AXI_ADDR_W  = 40;
localparam integer EL_AXI_ID_W    = 8;
localparam integer EL_AXI_TAG_W   = 5;
localparam integer EL_AXI_FT_TAG_W = 6;
localparam integer EL_AXI_CLIENT_W = 2;
localparam integer EL_AXI_LEN_W   = 8;
localparam integer EL_AXI_CLIENTS = 4;
localparam [2:0]   EL_AXI_SIZE_32B = 3'd5;
localparam [1:0]   EL_AXI_BURST_INCR = 2'b01;
localparam [1:0]   EL_AXI_RESP_OKAY = 2'b00;

localparam integer EL_AXI_CLIENT_FTBL = 0;
localparam integer EL_AXI_CLIENT_RSM  = 1;
localparam integer EL_AXI_CLIENT_EVQ  = 2;
localparam integer EL_AXI_CLIENT_DMA  = 3;

localparam integer EL_APB_ADDR_W  = 12;
localparam integer EL_APB_DATA_W  = 32;

// ============================================================================
// Packet buffer
// ============================================================================
localparam integer EL_WORD_W       = 256;
localparam integer EL_WORD_BYTES   = 32;
localparam integer EL_CELL_BYTES   = 64;
localparam integer EL_CELLS        = 2048;
localparam integer EL_CELL_W       = 11;
localparam integer EL_PKT_ID_W     = 11;
localparam integer EL_MAX_FRAME    = 2048;
localparam integer EL_MIN_FRAME    = 60;
localparam integer EL_LEN_W        = 12;
localparam integer EL_OFF_W        = 11;
localparam integer EL_PBUF_BANKS   = 16;

// Verdict codes
localparam integer EL_VERDICT_W    = 2;
localparam [1:0]   EL_VERDICT_FWD  = 2'd0;
localparam [1:0]   EL_VERDICT_DROP = 2'd1;
localparam [1:0]   EL_VERDICT_BLOCK = 2'd2;
localparam [1:0]   EL_VERDICT_FREE = 2'd3;

// Outcome that el_pbuf settles for a frame of flow tracking: retransmitted
// bytes, or a drop whose counter waits for a block ahead of the frame
localparam integer EL_RETX_W        = 3;
localparam [2:0]   EL_RETX_NONE     = 3'd0;
localparam [2:0]   EL_RETX_FULL     = 3'd1;
localparam [2:0]   EL_RETX_PARTIAL  = 3'd2;
localparam [2:0]   EL_RETX_OOW      = 3'd3;
localparam [2:0]   EL_RETX_COUNT    = 3'd4;
localparam [2:0]   EL_RETX_DROP     = 3'd5;
localparam [2:0]   EL_RETX_CONFLICT = 3'd6;
localparam [2:0]   EL_RETX_REFUSED  = 3'd7;

// ============================================================================
// Flow identity
// ============================================================================
localparam integer EL_FLOW_W       = 11;
localparam integer EL_FLOWS_CACHED = 2048;
localparam integer EL_CACHE_WAYS   = 4;
localparam integer EL_CACHE_SET_W  = 9;
localparam integer EL_MISS_ENTRIES = 32;
localparam integer EL_SLOT_W       = 25;
localparam integer EL_BUCKET_W     = 23;
localparam integer EL_FP_W         = 48;
localparam integer EL_SEED_W       = 64;
localparam integer EL_FLOWS_LOG2_MIN = 16;
localparam integer EL_FLOWS_LOG2_MAX = 24;
localparam integer EL_FLOWS_LOG2_DEF = 20;

// Canonical key: lower (address, port) end first
localparam integer EL_KEY_PORT_HI_LSB = 0;
localparam integer EL_KEY_PORT_HI_W   = 16;
localparam integer EL_KEY_PORT_LO_LSB = EL_KEY_PORT_HI_LSB + EL_KEY_PORT_HI_W;
localparam integer EL_KEY_PORT_LO_W   = 16;
localparam integer EL_KEY_ADDR_HI_LSB = EL_KEY_PORT_LO_LSB + EL_KEY_PORT_LO_W;
localparam integer EL_KEY_ADDR_HI_W   = 128;
localparam integer EL_KEY_ADDR_LO_LSB = EL_KEY_ADDR_HI_LSB + EL_KEY_ADDR_HI_W;
localparam integer EL_KEY_ADDR_LO_W   = 128;
localparam integer EL_KEY_PROTO_LSB   = EL_KEY_ADDR_LO_LSB + EL_KEY_ADDR_LO_W;
localparam integer EL_KEY_PROTO_W     = 8;
localparam integer EL_KEY_V6_LSB      = EL_KEY_PROTO_LSB + EL_KEY_PROTO_W;
localparam integer EL_KEY_V6_W        = 1;
localparam integer EL_KEY_W           = EL_KEY_V6_LSB + EL_KEY_V6_W;

localparam [7:0]   EL_PROTO_TCP = 8'd6;
localparam [7:0]   EL_PROTO_UDP = 8'd17;

// ============================================================================
// Parser descriptor (el_prs to el_fkey)
// ============================================================================
localparam integer EL_TCPF_FIN = 0;
localparam integer EL_TCPF_SYN = 1;
localparam integer EL_TCPF_RST = 2;
localparam integer EL_TCPF_PSH = 3;
localparam integer EL_TCPF_ACK = 4;
localparam integer EL_TCPF_URG = 5;

localparam integer EL_PRS_PKT_ID_LSB   = 0;
localparam integer EL_PRS_LEN_LSB      = EL_PRS_PKT_ID_LSB + EL_PKT_ID_W;
localparam integer EL_PRS_PORT_LSB     = EL_PRS_LEN_LSB + EL_LEN_W;
localparam integer EL_PRS_UDP_LSB      = EL_PRS_PORT_LSB + EL_PORT_W;
localparam integer EL_PRS_V6_LSB       = EL_PRS_UDP_LSB + 1;
localparam integer EL_PRS_SADDR_LSB    = EL_PRS_V6_LSB + 1;
localparam integer EL_PRS_DADDR_LSB    = EL_PRS_SADDR_LSB + 128;
localparam integer EL_PRS_SPORT_LSB    = EL_PRS_DADDR_LSB + 128;
localparam integer EL_PRS_DPORT_LSB    = EL_PRS_SPORT_LSB + 16;
localparam integer EL_PRS_POFF_LSB     = EL_PRS_DPORT_LSB + 16;
localparam integer EL_PRS_PLEN_LSB     = EL_PRS_POFF_LSB + EL_OFF_W;
localparam integer EL_PRS_SEQ_LSB      = EL_PRS_PLEN_LSB + EL_LEN_W;
localparam integer EL_PRS_ACK_LSB      = EL_PRS_SEQ_LSB + 32;
localparam integer EL_PRS_FLAGS_LSB    = EL_PRS_ACK_LSB + 32;
localparam integer EL_PRS_DESC_W       = EL_PRS_FLAGS_LSB + 8;

// ============================================================================
// Flow-path packet record (el_fkey onward)
// ============================================================================
// ptype selects what the record is; aux depends on it
localparam integer EL_PTYPE_W        = 3;
localparam [2:0]   EL_PTYPE_PKT      = 3'd0;
localparam [2:0]   EL_PTYPE_REINJECT = 3'd1;
localparam [2:0]   EL_PTYPE_HOLD_TMO = 3'd2;
localparam [2:0]   EL_PTYPE_IDLE_TMO = 3'd3;
localparam [2:0]   EL_PTYPE_AGE_LOAD = 3'd4;
localparam [2:0]   EL_PTYPE_HOLD_NAK = 3'd5;

localparam integer EL_AUX_W          = 40;
localparam integer EL_AUX_LOWSEQ_LSB = 0;
localparam integer EL_AUX_COUNT_LSB  = 32;
localparam integer EL_AUX_COUNT_W    = 4;
localparam integer EL_AUX_LAST_LSB   = 36;

localparam integer EL_PKT_ID_LSB     = 0;
localparam integer EL_PKT_LEN_LSB    = EL_PKT_ID_LSB + EL_PKT_ID_W;
localparam integer EL_PKT_PORT_LSB   = EL_PKT_LEN_LSB + EL_LEN_W;
localparam integer EL_PKT_UDP_LSB    = EL_PKT_PORT_LSB + EL_PORT_W;
localparam integer EL_PKT_DIR_LSB    = EL_PKT_UDP_LSB + 1;
localparam integer EL_PKT_POFF_LSB   = EL_PKT_DIR_LSB + 1;
localparam integer EL_PKT_PLEN_LSB   = EL_PKT_POFF_LSB + EL_OFF_W;
localparam integer EL_PKT_SEQ_LSB    = EL_PKT_PLEN_LSB + EL_LEN_W;
localparam integer EL_PKT_ACK_LSB    = EL_PKT_SEQ_LSB + 32;
localparam integer EL_PKT_FLAGS_LSB  = EL_PKT_ACK_LSB + 32;
localparam integer EL_PKT_PTYPE_LSB  = EL_PKT_FLAGS_LSB + 8;
localparam integer EL_PKT_AUX_LSB    = EL_PKT_PTYPE_LSB + EL_PTYPE_W;
localparam integer EL_PKT_W          = EL_PKT_AUX_LSB + EL_AUX_W;

// Lookup status attached by el_fcache
localparam integer EL_LKS_W          = 2;
localparam [1:0]   EL_LKS_HIT        = 2'd0;
localparam [1:0]   EL_LKS_NEW        = 2'd1;
localparam [1:0]   EL_LKS_FULL       = 2'd2;
localparam [1:0]   EL_LKS_ABSENT     = 2'd3;

// ============================================================================
// Flow context (64 bytes)
// ============================================================================
// Byte-granular; each field is written by one owner only, through the
// byte mask of the context port.
localparam integer EL_CTX_W            = 512;
localparam integer EL_CTX_MASK_W       = 64;
localparam integer EL_CTX_NEXT0_LSB    = 0;
localparam integer EL_CTX_BASE0_LSB    = 32;
localparam integer EL_CTX_NEXT1_LSB    = 64;
localparam integer EL_CTX_BASE1_LSB    = 96;
localparam integer EL_CTX_STATES0_LSB  = 128;
localparam integer EL_CTX_STATES1_LSB  = 192;
localparam integer EL_CTX_LOWSEQ0_LSB  = 256;
localparam integer EL_CTX_LOWSEQ1_LSB  = 288;
localparam integer EL_CTX_DROPSEQ0_LSB = 320;
localparam integer EL_CTX_DROPSEQ1_LSB = 352;
localparam integer EL_CTX_TCP0_LSB     = 384;
localparam integer EL_CTX_TCP1_LSB     = 392;
localparam integer EL_CTX_FLAGS_LSB    = 400;
localparam integer EL_CTX_ACT_LSB      = 408;
localparam integer EL_CTX_GEN_LSB      = 416;
localparam integer EL_CTX_EPOCH_LSB    = 424;
localparam integer EL_CTX_STAG0_LSB    = 432;
localparam integer EL_CTX_STAG1_LSB    = 440;
localparam integer EL_CTX_SEEN_LSB     = 448;
localparam integer EL_CTX_SLOT_LSB     = 480;

// Marks in the generation byte of a context that el_ftbl answers for a flow
// whose context half was never written: the flow lost its state, and its
// segment list is to be freed
localparam integer EL_CTX_LOST         = EL_CTX_GEN_LSB + 1;
localparam integer EL_CTX_LOST_LIST    = EL_CTX_GEN_LSB + 2;

// Per-direction TCP byte: state in [3:0], held count in [7:4]
localparam integer EL_TCPS_SYN       = 0;
localparam integer EL_TCPS_FIN       = 1;
localparam integer EL_TCPS_DROPV     = 2;
localparam integer EL_TCPS_SEEN      = 3;
localparam integer EL_TCPS_HELD_LSB  = 4;
localparam integer EL_HELD_MAX       = 8;

// Flag byte (el_tcp)
localparam integer EL_CTXF_VALID     = 0;
localparam integer EL_CTXF_UDP       = 1;
localparam integer EL_CTXF_EVASION   = 2;
localparam integer EL_CTXF_BYPASS    = 3;
localparam integer EL_CTXF_CLOSING   = 4;
localparam integer EL_CTXF_RST       = 5;

// Action byte (el_act): blocked flow, rule drop recorded in DROPSEQ per
// direction. el_fcache sets these bits and never clears them; only an el_tcp
// write that starts a new connection epoch rewrites the byte.
localparam integer EL_CTXA_BLOCKED   = 0;
localparam integer EL_CTXA_DROPV0    = 1;
localparam integer EL_CTXA_DROPV1    = 2;

// Saved-state tag byte (el_disp): valid, generation slot, image number
localparam integer EL_STAG_VALID     = 0;
localparam integer EL_STAG_GEN       = 1;
localparam integer EL_STAG_IMAGE_LSB = 2;
localparam integer EL_STAG_IMAGE_W   = 6;

localparam integer EL_GEN_W          = 1;
localparam integer EL_EPOCH_W        = 8;
localparam integer EL_STATE_W        = 16;
localparam integer EL_DFAS           = 4;
localparam integer EL_DFA_IDX_W      = 2;

// Context port request (read or byte-masked write)
localparam integer EL_CTXQ_W         = 1 + EL_FLOW_W + EL_CTX_MASK_W + EL_CTX_W;

// ============================================================================
// DRAM table layout
// ============================================================================
localparam integer EL_SLOTS_PER_BUCKET = 4;
localparam integer EL_SIG_BYTES        = 32;
localparam integer EL_SLOT_BYTES       = 128;
localparam integer EL_SIG_ENTRY_W      = 64;
localparam integer EL_SIGE_FP_LSB      = 0;
localparam integer EL_SIGE_AGE_LSB     = 48;
localparam integer EL_SIGE_AGE_W       = 8;
localparam integer EL_SIGE_GEN_LSB     = 56;
localparam integer EL_SIGE_WRITTEN     = 57;
localparam integer EL_SIGE_HELD        = 62;
localparam integer EL_SIGE_VALID       = 63;

// ============================================================================
// Reassembly store layout
// ============================================================================
localparam integer EL_BLOCK_BYTES      = 2048;
localparam integer EL_BLOCK_W          = 20;
localparam integer EL_BLOCKS_DEF       = 32768;
localparam integer EL_LIST_BYTES       = 64;

// ============================================================================
// Scan range (el_tcp to el_disp) and jobs (el_disp to el_dfa)
// ============================================================================
localparam integer EL_RNG_PKT_LSB      = 0;
localparam integer EL_RNG_FLOW_LSB     = EL_RNG_PKT_LSB + EL_PKT_ID_W;
localparam integer EL_RNG_DIR_LSB      = EL_RNG_FLOW_LSB + EL_FLOW_W;
localparam integer EL_RNG_OFF_LSB      = EL_RNG_DIR_LSB + 1;
localparam integer EL_RNG_LEN_LSB      = EL_RNG_OFF_LSB + EL_OFF_W;
localparam integer EL_RNG_SOFF_LSB     = EL_RNG_LEN_LSB + EL_LEN_W;
localparam integer EL_RNG_GEN_LSB      = EL_RNG_SOFF_LSB + 32;
localparam integer EL_RNG_EPOCH_LSB    = EL_RNG_GEN_LSB + EL_GEN_W;
localparam integer EL_RNG_RESTART_LSB  = EL_RNG_EPOCH_LSB + EL_EPOCH_W;
localparam integer EL_RNG_LAST_LSB     = EL_RNG_RESTART_LSB + 1;
localparam integer EL_RNG_SLOT_LSB     = EL_RNG_LAST_LSB + 1;
localparam integer EL_RNG_SEQ_LSB      = EL_RNG_SLOT_LSB + EL_SLOT_W;
// Payload of a SYN that starts a new connection on an open flow
localparam integer EL_RNG_START_LSB    = EL_RNG_SEQ_LSB + 32;
localparam integer EL_RNG_W            = EL_RNG_START_LSB + 1;

localparam integer EL_ENGINES          = 16;
localparam integer EL_ENGINE_W         = 4;
localparam integer EL_CONTEXTS         = 4;
localparam integer EL_JOB_TAG_W        = 8;

localparam integer EL_JOB_PKT_LSB      = 0;
localparam integer EL_JOB_FLOW_LSB     = EL_JOB_PKT_LSB + EL_PKT_ID_W;
localparam integer EL_JOB_DIR_LSB      = EL_JOB_FLOW_LSB + EL_FLOW_W;
localparam integer EL_JOB_DFA_LSB      = EL_JOB_DIR_LSB + 1;
localparam integer EL_JOB_OFF_LSB      = EL_JOB_DFA_LSB + EL_DFA_IDX_W;
localparam integer EL_JOB_LEN_LSB      = EL_JOB_OFF_LSB + EL_OFF_W;
localparam integer EL_JOB_SOFF_LSB     = EL_JOB_LEN_LSB + EL_LEN_W;
localparam integer EL_JOB_GEN_LSB      = EL_JOB_SOFF_LSB + 32;
localparam integer EL_JOB_EPOCH_LSB    = EL_JOB_GEN_LSB + EL_GEN_W;
localparam integer EL_JOB_RESTART_LSB  = EL_JOB_EPOCH_LSB + EL_EPOCH_W;
localparam integer EL_JOB_SVALID_LSB   = EL_JOB_RESTART_LSB + 1;
localparam integer EL_JOB_STATE_LSB    = EL_JOB_SVALID_LSB + 1;
localparam integer EL_JOB_TAG_LSB      = EL_JOB_STATE_LSB + EL_STATE_W;
localparam integer EL_JOB_W            = EL_JOB_TAG_LSB + EL_JOB_TAG_W;

// Engine report (el_dfa to el_disp): job end or stream leave
localparam integer EL_END_KIND_JOB     = 0;
localparam integer EL_END_KIND_LEAVE   = 1;
localparam integer EL_END_KIND_LSB     = 0;
localparam integer EL_END_FLOW_LSB     = 1;
localparam integer EL_END_DIR_LSB      = EL_END_FLOW_LSB + EL_FLOW_W;
localparam integer EL_END_DFA_LSB      = EL_END_DIR_LSB + 1;
localparam integer EL_END_GEN_LSB      = EL_END_DFA_LSB + EL_DFA_IDX_W;
localparam integer EL_END_EPOCH_LSB    = EL_END_GEN_LSB + EL_GEN_W;
localparam integer EL_END_STATE_LSB    = EL_END_EPOCH_LSB + EL_EPOCH_W;
localparam integer EL_END_TAG_LSB      = EL_END_STATE_LSB + EL_STATE_W;
localparam integer EL_END_PKT_LSB      = EL_END_TAG_LSB + EL_JOB_TAG_W;
localparam integer EL_END_W            = EL_END_PKT_LSB + EL_PKT_ID_W;

// Match (el_dfa to el_act)
localparam integer EL_RULE_W           = 12;
localparam integer EL_MATCH_PKT_LSB    = 0;
localparam integer EL_MATCH_FLOW_LSB   = EL_MATCH_PKT_LSB + EL_PKT_ID_W;
localparam integer EL_MATCH_DIR_LSB    = EL_MATCH_FLOW_LSB + EL_FLOW_W;
localparam integer EL_MATCH_DFA_LSB    = EL_MATCH_DIR_LSB + 1;
localparam integer EL_MATCH_GEN_LSB    = EL_MATCH_DFA_LSB + EL_DFA_IDX_W;
localparam integer EL_MATCH_RULE_LSB   = EL_MATCH_GEN_LSB + EL_GEN_W;
localparam integer EL_MATCH_SOFF_LSB   = EL_MATCH_RULE_LSB + EL_RULE_W;
localparam integer EL_MATCH_W          = EL_MATCH_SOFF_LSB + 32;

// Packet scan done (el_disp to el_act)
localparam integer EL_DONE_PKT_LSB     = 0;
localparam integer EL_DONE_FLOW_LSB    = EL_DONE_PKT_LSB + EL_PKT_ID_W;
localparam integer EL_DONE_DIR_LSB     = EL_DONE_FLOW_LSB + EL_FLOW_W;
localparam integer EL_DONE_GEN_LSB     = EL_DONE_DIR_LSB + 1;
localparam integer EL_DONE_SLOT_LSB    = EL_DONE_GEN_LSB + EL_GEN_W;
localparam integer EL_DONE_SEQ_LSB     = EL_DONE_SLOT_LSB + EL_SLOT_W;
localparam integer EL_DONE_EPOCH_LSB   = EL_DONE_SEQ_LSB + 32;
localparam integer EL_DONE_START_LSB   = EL_DONE_EPOCH_LSB + EL_EPOCH_W;
localparam integer EL_DONE_W           = EL_DONE_START_LSB + 1;

// Action codes
localparam integer EL_ACTION_W         = 4;
localparam [3:0]   EL_ACTION_REPORT    = 4'd0;
localparam [3:0]   EL_ACTION_DROP      = 4'd1;
localparam [3:0]   EL_ACTION_BLOCK     = 4'd2;
localparam integer EL_MAX_REPORTS      = 4;

// ============================================================================
// Rule load port (el_csr DMA to el_dfa and el_act)
// ============================================================================
localparam integer EL_RULE_ADDR_W      = 14;
localparam integer EL_RULE_WORDS       = 16384;
localparam integer EL_RULE_BANKS       = 64;
localparam integer EL_RLD_TGT_RULE     = 0;
localparam integer EL_RLD_TGT_HDR      = 1;

// ============================================================================
// Event record (32 bytes)
// ============================================================================
localparam integer EL_EVENT_W          = 256;
localparam integer EL_EV_TYPE_LSB      = 0;
localparam integer EL_EV_FLAGS_LSB     = 8;
localparam integer EL_EV_RULE_LSB      = 16;
localparam integer EL_EV_SLOT_LSB      = 32;
localparam integer EL_EV_OFFSET_LSB    = 64;
localparam integer EL_EV_TIME_LSB      = 96;
localparam integer EL_EV_AUX_LSB       = 128;
localparam integer EL_EV_PORT_LSB      = 160;

localparam [7:0]   EL_EVT_MATCH        = 8'd1;
localparam [7:0]   EL_EVT_EVASION      = 8'd2;
localparam [7:0]   EL_EVT_HOLD_TMO     = 8'd3;
localparam [7:0]   EL_EVT_TABLE_FULL   = 8'd4;
localparam [7:0]   EL_EVT_FLOW_END     = 8'd5;
localparam [7:0]   EL_EVT_RULE_LOADED  = 8'd6;
localparam [7:0]   EL_EVT_AXI_ERROR    = 8'd7;

localparam integer EL_EVF_DIR          = 0;
localparam integer EL_EVF_OVERFLOW     = 1;
localparam integer EL_EVF_GEN          = 2;
localparam integer EL_EVF_DROPPED      = 3;

// ============================================================================
// Event ring writer
// ============================================================================
localparam integer EL_EVQ_SOURCES       = 5;
localparam integer EL_EVQ_INDEX_W       = 20;
localparam integer EL_EVQ_OUTSTANDING   = 4;
localparam integer EL_EVQ_OUTSTANDING_W = 3;
localparam integer EL_EVQ_RING_LOG2_MIN = 4;
localparam integer EL_EVQ_RING_LOG2_MAX = 20;

// ============================================================================
// Shared blocks
// ============================================================================
// Storage above this size is an SRAM macro behind the RAM wrappers
localparam integer EL_RAM_FLOP_MAX_BITS = 2048;
localparam integer EL_RAM_REGFILE_WIDTH = 64;

// Read stages between an SRAM FIFO's array and its output
localparam integer EL_FIFO_SRAM_STAGES = 3;

// Register slice depth on every channel of the AXI arbiter
localparam integer EL_AXI_SLICE_DEPTH = 2;

// ============================================================================
// Timers
// ============================================================================
localparam integer EL_TIME_W           = 32;

// ============================================================================
// Flow-cache operations (pin, park and close requests)
// ============================================================================
localparam integer EL_FCOP_W         = 3;
localparam [2:0]   EL_FCOP_PIN       = 3'd0;
localparam [2:0]   EL_FCOP_UNPIN     = 3'd1;
localparam [2:0]   EL_FCOP_PARK      = 3'd2;
localparam [2:0]   EL_FCOP_UNPARK    = 3'd3;
localparam [2:0]   EL_FCOP_CLOSE     = 3'd4;
localparam [2:0]   EL_FCOP_REOPEN    = 3'd5;
localparam [2:0]   EL_FCOP_AGE       = 3'd6;

// ============================================================================
// Reassembly commands (el_tcp to el_rsm)
// ============================================================================
localparam integer EL_RSOP_W         = 2;
localparam [1:0]   EL_RSOP_HOLD      = 2'd0;
localparam [1:0]   EL_RSOP_RELEASE   = 2'd1;
localparam [1:0]   EL_RSOP_SKIP      = 2'd2;
localparam [1:0]   EL_RSOP_FREE      = 2'd3;

// ============================================================================
// Packet-buffer read port (payload and block copy)
// ============================================================================
localparam integer EL_PRD_TAG_W      = 8;
localparam integer EL_BYTES_W        = 6;

/* verilator lint_on UNUSEDPARAM */

`endif
