// ============================================================================
// el_act_defs.vh : match collection record layout
// ============================================================================

`ifndef EL_ACT_DEFS_VH
`define EL_ACT_DEFS_VH

/* verilator lint_off UNUSEDPARAM */

// ============================================================================
// Stored report
// ============================================================================
localparam integer ACT_REP_RULE_LSB  = 0;
localparam integer ACT_REP_SOFF_LSB  = 12;
localparam integer ACT_REP_DFA_LSB   = 44;
localparam integer ACT_REP_W         = 46;

// ============================================================================
// Report group: one packet's count, severity and first four reports
// ============================================================================
localparam integer ACT_ENT_COUNT_LSB = 0;
localparam integer ACT_ENT_COUNT_W   = 16;
localparam integer ACT_ENT_SEV_LSB   = 16;
localparam integer ACT_ENT_SEV_W     = 2;
localparam integer ACT_ENT_REP_LSB   = 18;
localparam integer ACT_ENT_W         = ACT_ENT_REP_LSB + 4 * ACT_REP_W;

// Severity: most severe action wins
localparam [1:0]   ACT_SEV_REPORT    = 2'd0;
localparam [1:0]   ACT_SEV_DROP      = 2'd1;
localparam [1:0]   ACT_SEV_BLOCK     = 2'd2;

// ============================================================================
// Report pool
// ============================================================================
// A packet takes a group at its first match and returns it at its done
// record. A packet with a group holds an el_disp slot, or its done record is
// in el_disp's release read or output register or in stage 1 or 2 here.
localparam integer ACT_POOL_TRANSIT  = 4;
localparam integer ACT_POOL          = DISP_SLOTS + ACT_POOL_TRANSIT;
localparam integer ACT_POOL_IDX_W    = 9;
localparam integer ACT_POOL_OWNER_LSB = ACT_ENT_W;
localparam integer ACT_POOL_W        = ACT_POOL_OWNER_LSB + EL_PKT_ID_W;

// ============================================================================
// Result record (collection to verdict sequencer)
// ============================================================================
localparam integer ACT_RES_PKT_LSB   = 0;
localparam integer ACT_RES_FLOW_LSB  = 11;
localparam integer ACT_RES_DIR_LSB   = 22;
localparam integer ACT_RES_GEN_LSB   = 23;
localparam integer ACT_RES_SLOT_LSB  = 24;
localparam integer ACT_RES_SEQ_LSB   = 49;
localparam integer ACT_RES_EPOCH_LSB = 81;
localparam integer ACT_RES_BLOCKED   = 89;
localparam integer ACT_RES_BEHIND    = 90;
localparam integer ACT_RES_ENT_LSB   = 91;
localparam integer ACT_RES_W         = ACT_RES_ENT_LSB + ACT_ENT_W;

// ============================================================================
// Block entries and match counting
// ============================================================================
// One entry of valid bit and epoch per flow handle. Matches are counted at
// the verdict and leave toward MATCHES at up to three a cycle.
localparam integer ACT_HANDLES       = 1 << EL_FLOW_W;
localparam integer ACT_OWED_W        = 20;

// ============================================================================
// Tables and queues
// ============================================================================
localparam integer ACT_PACKETS       = 1 << EL_PKT_ID_W;
localparam integer ACT_ACTION_WORDS  = 128;
localparam integer ACT_RESULTS       = 4;
localparam integer ACT_REPORTS       = EL_MAX_REPORTS;
localparam [ACT_POOL_IDX_W-1:0] ACT_POOL_LAST = ACT_POOL[ACT_POOL_IDX_W-1:0] - 1'b1;
localparam [ACT_POOL_IDX_W:0]   ACT_POOL_COUNT = ACT_POOL[ACT_POOL_IDX_W:0];
localparam [ACT_ENT_COUNT_W-1:0] ACT_REPORT_COUNT = ACT_REPORTS[ACT_ENT_COUNT_W-1:0];

// ============================================================================
// Verdict sequencer states
// ============================================================================
localparam [1:0]   ACT_SEQ_CTX       = 2'd0;
localparam [1:0]   ACT_SEQ_VERDICT   = 2'd1;
localparam [1:0]   ACT_SEQ_REPORT    = 2'd2;

// ============================================================================
// Context bytes of the drop record
// ============================================================================
localparam integer ACT_CTX_BYTE      = EL_CTX_ACT_LSB / 8;
localparam integer ACT_DROP0_BYTE    = EL_CTX_DROPSEQ0_LSB / 8;
localparam integer ACT_DROP1_BYTE    = EL_CTX_DROPSEQ1_LSB / 8;

/* verilator lint_on UNUSEDPARAM */

`endif
