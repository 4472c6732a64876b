// ============================================================================
// el_pbuf_defs.vh : packet buffer constants and record layouts
// ============================================================================

`ifndef EL_PBUF_DEFS_VH
`define EL_PBUF_DEFS_VH

// ============================================================================
// Banks and cells
// ============================================================================
localparam integer EL_PBUF_BANK_W       = 4;
localparam integer EL_PBUF_BANK_DEPTH   = 256;
localparam integer EL_PBUF_FRAME_WORDS  = 64;
localparam integer EL_PBUF_WORD_IDX_W   = 6;
localparam integer EL_PBUF_CELL_CNT_W   = 6;
localparam integer EL_PBUF_COUNT_W      = 12;
localparam integer EL_PBUF_BEAT_BYTES_W = 5;

// Byte counts of a full beat, half a word and a full word
localparam [4:0]   EL_PBUF_BEAT_FULL    = 5'd16;
localparam [5:0]   EL_PBUF_WORD_HALF    = 6'd16;
localparam [5:0]   EL_PBUF_WORD_FULL    = 6'd32;

// Last word index of the largest frame
localparam integer EL_PBUF_LAST_WORD_INDEX = EL_PBUF_FRAME_WORDS - 1;
localparam [5:0]   EL_PBUF_LAST_WORD    = EL_PBUF_LAST_WORD_INDEX[5:0];

// Cell counts compared by the drop walker
localparam [5:0]   EL_PBUF_ONE_CELL     = 6'd1;
localparam [5:0]   EL_PBUF_TWO_CELLS    = 6'd2;

// Admission thresholds in unreserved cells. Ingress keeps 64 cells back so
// that re-injection and a same-cycle re-injection admission always fit.
localparam [11:0]  EL_PBUF_ADMIT_PRS    = 12'd96;
localparam [11:0]  EL_PBUF_ADMIT_RSM    = 12'd32;
localparam [11:0]  EL_PBUF_RESERVE      = 12'd32;

// ============================================================================
// Bank requesters
// ============================================================================
// Requester 0 has fixed priority, the others share a round-robin arbiter
localparam integer EL_PBUF_REQS         = 6;
localparam integer EL_PBUF_RR_REQS      = 5;
localparam integer EL_PBUF_REQ_EGRESS   = 0;
localparam integer EL_PBUF_REQ_PRS      = 1;
localparam integer EL_PBUF_REQ_RSM_WR   = 2;
localparam integer EL_PBUF_REQ_DFA      = 3;
localparam integer EL_PBUF_REQ_RSM_RD   = 4;
localparam integer EL_PBUF_REQ_WALK     = 5;

// Link port requesters after egress and ingress
localparam integer EL_PBUF_LINK_RR_REQS = EL_PBUF_REQS - 2;

// Requesters that access data words, and the two writers
localparam [5:0]   EL_PBUF_REQ_DATA     = 6'b011111;
localparam [5:0]   EL_PBUF_REQ_WRITERS  = 6'b000110;

// A read that has waited this many cycles goes ahead of all but egress
localparam integer EL_PBUF_READ_AGE     = 8;
localparam integer EL_PBUF_AGE_W        = 4;
localparam [3:0]   EL_PBUF_AGE_LIMIT    = EL_PBUF_READ_AGE[3:0];
localparam [3:0]   EL_PBUF_AGE_STEP     = 4'd1;

// ============================================================================
// Writer input word
// ============================================================================
localparam integer EL_PBUF_WD_DATA_LSB  = 0;
localparam integer EL_PBUF_WD_BYTES_LSB = EL_PBUF_WD_DATA_LSB + EL_WORD_W;
localparam integer EL_PBUF_WD_LAST_LSB  = EL_PBUF_WD_BYTES_LSB + EL_BYTES_W;
localparam integer EL_PBUF_WD_PORT_LSB  = EL_PBUF_WD_LAST_LSB + 1;
localparam integer EL_PBUF_WD_W         = EL_PBUF_WD_PORT_LSB + EL_PORT_W;

// Ingress beat
localparam integer EL_PBUF_BT_DATA_LSB  = 0;
localparam integer EL_PBUF_BT_KEEP_LSB  = EL_PBUF_BT_DATA_LSB + EL_AXIS_DATA_W;
localparam integer EL_PBUF_BT_LAST_LSB  = EL_PBUF_BT_KEEP_LSB + EL_AXIS_KEEP_W;
localparam integer EL_PBUF_BT_PORT_LSB  = EL_PBUF_BT_LAST_LSB + 1;
localparam integer EL_PBUF_BT_W         = EL_PBUF_BT_PORT_LSB + EL_PORT_W;

// Read request (cell, word, tag)
localparam integer EL_PBUF_RQ_CELL_LSB  = 0;
localparam integer EL_PBUF_RQ_WORD_LSB  = EL_PBUF_RQ_CELL_LSB + EL_CELL_W;
localparam integer EL_PBUF_RQ_TAG_LSB   = EL_PBUF_RQ_WORD_LSB + 1;
localparam integer EL_PBUF_RQ_W         = EL_PBUF_RQ_TAG_LSB + EL_PRD_TAG_W;

// ============================================================================
// Frame information table
// ============================================================================
localparam integer EL_PBUF_FI_LEN_LSB   = 0;
localparam integer EL_PBUF_FI_PORT_LSB  = EL_PBUF_FI_LEN_LSB + EL_LEN_W;
localparam integer EL_PBUF_FI_RSM       = EL_PBUF_FI_PORT_LSB + EL_PORT_W;
localparam integer EL_PBUF_FI_W         = EL_PBUF_FI_RSM + 1;

// Finished frame (writer to frame information table)
localparam integer EL_PBUF_FN_PKT_LSB   = 0;
localparam integer EL_PBUF_FN_LEN_LSB   = EL_PBUF_FN_PKT_LSB + EL_PKT_ID_W;
localparam integer EL_PBUF_FN_PORT_LSB  = EL_PBUF_FN_LEN_LSB + EL_LEN_W;
localparam integer EL_PBUF_FN_W         = EL_PBUF_FN_PORT_LSB + EL_PORT_W;

// ============================================================================
// Release engine
// ============================================================================
localparam integer EL_PBUF_OP_KIND_W    = 2;
localparam [1:0]   EL_PBUF_OP_ENQ       = 2'd0;
localparam [1:0]   EL_PBUF_OP_ACT       = 2'd1;
localparam [1:0]   EL_PBUF_OP_DIRECT    = 2'd2;
localparam [1:0]   EL_PBUF_OP_HEAD      = 2'd3;

localparam integer EL_PBUF_OP_PKT_LSB   = 0;
localparam integer EL_PBUF_OP_FLOW_LSB  = EL_PBUF_OP_PKT_LSB + EL_PKT_ID_W;
localparam integer EL_PBUF_OP_TRK_LSB   = EL_PBUF_OP_FLOW_LSB + EL_FLOW_W;
localparam integer EL_PBUF_OP_VDV_LSB   = EL_PBUF_OP_TRK_LSB + 1;
localparam integer EL_PBUF_OP_VD_LSB    = EL_PBUF_OP_VDV_LSB + 1;
localparam integer EL_PBUF_OP_END      = EL_PBUF_OP_VD_LSB + EL_VERDICT_W;
localparam integer EL_PBUF_OP_KIND_LSB  = EL_PBUF_OP_END + 1;
localparam integer EL_PBUF_OP_W         = EL_PBUF_OP_KIND_LSB + EL_PBUF_OP_KIND_W;
// A free from el_rsm carries the kept bit of its hold in the end field,
// which no direct operation uses otherwise
localparam integer EL_PBUF_OP_KEPT      = EL_PBUF_OP_END;

// Flow queue entry
localparam integer EL_PBUF_FQ_TAIL_LSB  = 0;
localparam integer EL_PBUF_FQ_BLOCKED   = EL_PBUF_FQ_TAIL_LSB + EL_PKT_ID_W;
localparam integer EL_PBUF_FQ_BUSY      = EL_PBUF_FQ_BLOCKED + 1;
localparam integer EL_PBUF_FQ_W         = EL_PBUF_FQ_BUSY + 1;

// Packet state entry
localparam integer EL_PBUF_PT_FLOW_LSB  = 0;
localparam integer EL_PBUF_PT_VD_LSB    = EL_PBUF_PT_FLOW_LSB + EL_FLOW_W;
localparam integer EL_PBUF_PT_VDV       = EL_PBUF_PT_VD_LSB + EL_VERDICT_W;
localparam integer EL_PBUF_PT_TRACKED   = EL_PBUF_PT_VDV + 1;
localparam integer EL_PBUF_PT_HEAD      = EL_PBUF_PT_TRACKED + 1;
localparam integer EL_PBUF_PT_END       = EL_PBUF_PT_HEAD + 1;
localparam integer EL_PBUF_PT_W         = EL_PBUF_PT_END + 1;

// Release record
localparam integer EL_PBUF_RL_PKT_LSB   = 0;
localparam integer EL_PBUF_RL_FLOW_LSB  = EL_PBUF_RL_PKT_LSB + EL_PKT_ID_W;
localparam integer EL_PBUF_RL_UNPIN     = EL_PBUF_RL_FLOW_LSB + EL_FLOW_W;
localparam integer EL_PBUF_RL_FWD       = EL_PBUF_RL_UNPIN + 1;
localparam integer EL_PBUF_RL_BLOCKED   = EL_PBUF_RL_FWD + 1;
localparam integer EL_PBUF_RL_BEHIND    = EL_PBUF_RL_BLOCKED + 1;
localparam integer EL_PBUF_RL_PLACE     = EL_PBUF_RL_BEHIND + 1;
localparam integer EL_PBUF_RL_ANSWER    = EL_PBUF_RL_PLACE + 1;
localparam integer EL_PBUF_RL_REFUSAL   = EL_PBUF_RL_ANSWER + 1;
localparam integer EL_PBUF_RL_KEPT      = EL_PBUF_RL_REFUSAL + 1;
localparam integer EL_PBUF_RL_W         = EL_PBUF_RL_KEPT + 1;
localparam integer EL_PBUF_RL_FLAGS_W   = EL_PBUF_RL_W - EL_PKT_ID_W - EL_FLOW_W;

// Retransmission entry by packet id, and drop bits by flow handle
localparam integer EL_PBUF_RX_RETX_LSB  = 0;
localparam integer EL_PBUF_RX_DIR       = EL_PBUF_RX_RETX_LSB + EL_RETX_W;
localparam integer EL_PBUF_RX_SCAN      = EL_PBUF_RX_DIR + 1;
localparam integer EL_PBUF_RX_END       = EL_PBUF_RX_SCAN + 1;
localparam integer EL_PBUF_RX_EVASION   = EL_PBUF_RX_END + 1;
localparam integer EL_PBUF_RX_W         = EL_PBUF_RX_EVASION + 1;
localparam integer EL_PBUF_RD_W         = 2;

// Held frame entry by packet id: one of its place and its answer has come,
// the place's blocked bit or the answer's refusal flag, and the answer's
// kept bit
localparam integer EL_PBUF_HD_WAIT      = 0;
localparam integer EL_PBUF_HD_VALUE     = 1;
localparam integer EL_PBUF_HD_KEPT      = 2;
localparam integer EL_PBUF_HD_W         = 3;
localparam integer EL_PBUF_FILL_DEPTH   = 3;

// Queue depths
localparam integer EL_PBUF_IN_DEPTH     = 2;
// Ingress beats wait here while egress holds the writer's bank or link port,
// which costs the writer up to four cycles.
localparam integer EL_PBUF_PRS_DEPTH    = 8;
localparam integer EL_PBUF_FB_DEPTH     = 8;
localparam integer EL_PBUF_REL_DEPTH    = 8;
localparam integer EL_PBUF_JOB_DEPTH    = 4;
localparam integer EL_PBUF_OUT_WORDS    = 4;

// Queue count widths
localparam integer EL_PBUF_IN_COUNT_W   = $clog2(EL_PBUF_IN_DEPTH + 1);
localparam integer EL_PBUF_PRS_COUNT_W  = $clog2(EL_PBUF_PRS_DEPTH + 1);
localparam integer EL_PBUF_JOB_COUNT_W  = $clog2(EL_PBUF_JOB_DEPTH + 1);
localparam integer EL_PBUF_OUT_COUNT_W  = $clog2(EL_PBUF_OUT_WORDS + 1);

// ============================================================================
// Egress and drop jobs
// ============================================================================
localparam integer EL_PBUF_JB_PKT_LSB   = 0;
localparam integer EL_PBUF_JB_LEN_LSB   = EL_PBUF_JB_PKT_LSB + EL_PKT_ID_W;
localparam integer EL_PBUF_JB_PORT_LSB  = EL_PBUF_JB_LEN_LSB + EL_LEN_W;
localparam integer EL_PBUF_JB_W         = EL_PBUF_JB_PORT_LSB + EL_PORT_W;
localparam integer EL_PBUF_DJ_W         = EL_PBUF_JB_PORT_LSB;

// Egress word buffer entry
localparam integer EL_PBUF_EW_DATA_LSB  = 0;
localparam integer EL_PBUF_EW_BYTES_LSB = EL_PBUF_EW_DATA_LSB + EL_WORD_W;
localparam integer EL_PBUF_EW_LAST_LSB  = EL_PBUF_EW_BYTES_LSB + EL_BYTES_W;
localparam integer EL_PBUF_EW_PORT_LSB  = EL_PBUF_EW_LAST_LSB + 1;
localparam integer EL_PBUF_EW_LEN_LSB   = EL_PBUF_EW_PORT_LSB + EL_PORT_W;
localparam integer EL_PBUF_EW_W         = EL_PBUF_EW_LEN_LSB + EL_LEN_W;

// ============================================================================
// Drop walker states
// ============================================================================
localparam integer EL_PBUF_WALK_W       = 2;
localparam [1:0]   EL_PBUF_WALK_IDLE    = 2'd0;
localparam [1:0]   EL_PBUF_WALK_READ    = 2'd1;
localparam [1:0]   EL_PBUF_WALK_LINK    = 2'd2;
localparam [1:0]   EL_PBUF_WALK_FREE    = 2'd3;

`endif
