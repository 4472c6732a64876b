// ============================================================================
// el_fcache.v : flow-context cache
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"
`include "el_rsm_defs.vh"

module el_fcache #(
    parameter integer MISSES   = EL_FC_MISSES,
    parameter integer PARKS    = EL_FC_PARKS,
    parameter integer OWNERS   = EL_FC_OWNERS,
    parameter integer VICTIMS  = EL_FC_VICTIMS,
    parameter integer NODES    = EL_FC_NODES,
    parameter integer OWNER_W  = EL_FC_OWNER_W,
    parameter integer MISS_W   = EL_FC_MISS_W,
    parameter integer VICTIM_W = EL_FC_VICTIM_W,
    parameter integer NODE_W   = EL_FC_NODE_W,
    parameter integer COUNT_W  = EL_FC_COUNT_W,
    parameter integer WAYS     = EL_FC_WAYS,
    parameter integer WAY_W    = EL_FC_WAY_W,
    parameter integer SET_W    = EL_CACHE_SET_W,
    parameter integer FP_W     = EL_FP_W,
    parameter integer SLOT_W   = EL_SLOT_W,
    parameter integer KEY_W    = EL_KEY_W,
    parameter integer BUCKET_W = EL_BUCKET_W,
    parameter integer DELETES  = EL_FC_DELETES,
    parameter integer HOLDS    = EL_FC_HOLDS,
    parameter integer HOLD_W   = EL_FC_HOLD_W,
    parameter integer FLOW_W   = SET_W + WAY_W
) (
    input wire clk,
    input wire rst_n,

    // lookups from el_fkey
    input  wire                fkey_valid,
    output wire                fkey_ready,
    input  wire [EL_PKT_W-1:0] fkey_pkt,
    input  wire [   KEY_W-1:0] fkey_key,
    input  wire [BUCKET_W-1:0] fkey_bucket1,
    input  wire [BUCKET_W-1:0] fkey_bucket2,
    input  wire [    FP_W-1:0] fkey_fp,

    // re-injection from el_rsm
    input  wire                rsm_valid,
    output wire                rsm_ready,
    input  wire [EL_PKT_W-1:0] rsm_pkt,
    input  wire [  FLOW_W-1:0] rsm_flow,

    // delivery to el_tcp
    output wire                tcp_valid,
    input  wire                tcp_ready,
    output wire [EL_PKT_W-1:0] tcp_pkt,
    output wire [  FLOW_W-1:0] tcp_flow,
    output wire [EL_CTX_W-1:0] tcp_ctx,
    output wire [EL_LKS_W-1:0] tcp_status,

    // delivery of el_rsm records to el_tcp
    output wire                tcp_rsm_valid,
    input  wire                tcp_rsm_ready,
    output wire [EL_PKT_W-1:0] tcp_rsm_pkt,
    output wire [  FLOW_W-1:0] tcp_rsm_flow,
    output wire [EL_CTX_W-1:0] tcp_rsm_ctx,

    // context ports
    input  wire                     tcp_ctx_valid,
    output wire                     tcp_ctx_ready,
    input  wire [       FLOW_W-1:0] tcp_ctx_flow,
    input  wire [EL_CTX_MASK_W-1:0] tcp_ctx_mask,
    input  wire [     EL_CTX_W-1:0] tcp_ctx_data,
    input  wire                     disp_ctx_valid,
    output wire                     disp_ctx_ready,
    input  wire                     disp_ctx_write,
    input  wire [       FLOW_W-1:0] disp_ctx_flow,
    input  wire [EL_CTX_MASK_W-1:0] disp_ctx_mask,
    input  wire [     EL_CTX_W-1:0] disp_ctx_data,
    output wire                     disp_ctx_rvalid,
    output wire [     EL_CTX_W-1:0] disp_ctx_rdata,
    input  wire                     act_ctx_valid,
    output wire                     act_ctx_ready,
    input  wire                     act_ctx_record,
    input  wire [       FLOW_W-1:0] act_ctx_flow,
    input  wire [   EL_EPOCH_W-1:0] act_ctx_epoch,
    input  wire [EL_CTX_MASK_W-1:0] act_ctx_mask,
    input  wire [     EL_CTX_W-1:0] act_ctx_data,

    // pin, park and close operations
    input  wire                 tcp_op_valid,
    output wire                 tcp_op_ready,
    input  wire [EL_FCOP_W-1:0] tcp_op,
    input  wire [   FLOW_W-1:0] tcp_op_flow,
    input  wire                 disp_op_valid,
    output wire                 disp_op_ready,
    input  wire [EL_FCOP_W-1:0] disp_op,
    input  wire [   FLOW_W-1:0] disp_op_flow,
    input  wire                 rsm_op_valid,
    output wire                 rsm_op_ready,
    input  wire [EL_FCOP_W-1:0] rsm_op,
    input  wire [   FLOW_W-1:0] rsm_op_flow,
    input  wire                 pbuf_unpin_valid,
    output wire                 pbuf_unpin_ready,
    input  wire [   FLOW_W-1:0] pbuf_unpin_flow,

    // flow table requests and responses
    output wire                     ftbl_req_valid,
    input  wire                     ftbl_req_ready,
    output wire [EL_FTQ_KIND_W-1:0] ftbl_req_kind,
    output wire [ EL_FTQ_TAG_W-1:0] ftbl_req_tag,
    output wire [        KEY_W-1:0] ftbl_req_key,
    output wire [     BUCKET_W-1:0] ftbl_req_bucket1,
    output wire [     BUCKET_W-1:0] ftbl_req_bucket2,
    output wire [         FP_W-1:0] ftbl_req_fp,
    output wire                     ftbl_req_create,
    output wire [       SLOT_W-1:0] ftbl_req_slot,
    output wire [     EL_CTX_W-1:0] ftbl_req_ctx,
    input  wire                     ftbl_rsp_valid,
    output wire                     ftbl_rsp_ready,
    input  wire [EL_FTQ_KIND_W-1:0] ftbl_rsp_kind,
    input  wire [ EL_FTQ_TAG_W-1:0] ftbl_rsp_tag,
    input  wire [     EL_LKS_W-1:0] ftbl_rsp_status,
    input  wire [       SLOT_W-1:0] ftbl_rsp_slot,
    input  wire [     EL_CTX_W-1:0] ftbl_rsp_ctx,
    input  wire                     ftbl_probe_valid,
    output wire                     ftbl_probe_ready,
    input  wire [         FP_W-1:0] ftbl_probe_fp,
    input  wire [       SLOT_W-1:0] ftbl_probe_slot,
    output wire                     ftbl_probe_rvalid,
    output wire                     ftbl_probe_hit,
    input  wire                     ftbl_age_valid,
    output wire                     ftbl_age_ready,
    input  wire [        KEY_W-1:0] ftbl_age_key,
    input  wire [     BUCKET_W-1:0] ftbl_age_bucket1,
    input  wire [     BUCKET_W-1:0] ftbl_age_bucket2,
    input  wire [         FP_W-1:0] ftbl_age_fp,
    input  wire                     ftbl_age_hold,
    input  wire                     ftbl_age_dir,
    input  wire [     EL_AUX_W-1:0] ftbl_age_aux,
    output wire                     ftbl_hold_valid,
    input  wire                     ftbl_hold_ready,
    output wire [       SLOT_W-1:0] ftbl_hold_slot,
    output wire                     ftbl_hold_dir,
    output wire [     EL_AUX_W-1:0] ftbl_hold_aux,

    // holds or compares waiting for engine 0 of el_rsm, in its window and in
    // the command queue of el_tcp
    input wire rsm_hold_waiting,
    input wire tcp_holds_queued,

    // configuration and time
    input wire [EL_TIME_W-1:0] cfg_hold_timeout,
    input wire [EL_TIME_W-1:0] cfg_idle_timeout,
    input wire [         15:0] cfg_sweep_rate,
    input wire                 quiesce,
    // timers compare against now, so the tick strobe itself is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                 tick,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [EL_TIME_W-1:0] now,

    // handle filled with a flow, for the block state of el_act and el_pbuf
    output wire              install_valid,
    output wire [FLOW_W-1:0] install_flow,

    output wire [2:0] cnt_inc,
    output wire       idle
);

  // ==========================================================================
  // Sizes and record layouts at the instance widths
  // ==========================================================================
  localparam integer FP_HI_W = FP_W - SET_W;
  localparam integer FTQ_DEPTH = MISSES + VICTIMS + DELETES;
  localparam integer FTQ_COUNT_W = $clog2(FTQ_DEPTH + 1);

  // Fields move by the width difference from the include file
  localparam integer WAY_SHIFT = WAY_W - EL_FC_WAY_W;
  localparam integer SET_SHIFT = SET_W - EL_CACHE_SET_W;
  localparam integer FP_SHIFT = FP_W - EL_FP_W;
  localparam integer FP_HI_SHIFT = FP_HI_W - EL_FC_FP_HI_W;
  localparam integer SLOT_SHIFT = SLOT_W - EL_SLOT_W;
  localparam integer FLOW_SHIFT = FLOW_W - EL_FLOW_W;
  localparam integer OWNER_SHIFT = OWNER_W - EL_FC_OWNER_W;
  localparam integer VICTIM_SHIFT = VICTIM_W - EL_FC_VICTIM_W;
  localparam integer MISS_SHIFT = MISS_W - EL_FC_MISS_W;
  localparam integer KEY_SHIFT = KEY_W - EL_KEY_W;
  localparam integer BUCKET_SHIFT = BUCKET_W - EL_BUCKET_W;

  localparam integer FCQ_PKT_LSB = EL_FCQ_PKT_LSB + FLOW_SHIFT;
  localparam integer FCQ_W = EL_FCQ_W + FLOW_SHIFT + VICTIM_SHIFT + MISS_SHIFT + SLOT_SHIFT +
      FP_HI_SHIFT;
  localparam integer FCR_W = EL_FCR_W + FLOW_SHIFT + FP_HI_SHIFT;
  localparam integer FCP_W = EL_FCP_W + SET_SHIFT + WAY_SHIFT + OWNER_SHIFT + SLOT_SHIFT +
      VICTIM_SHIFT + FP_SHIFT + KEY_SHIFT + 2 * BUCKET_SHIFT;
  localparam integer FCF_CREATE = EL_FCF_CREATE + FP_SHIFT + KEY_SHIFT + 2 * BUCKET_SHIFT;
  localparam integer FCF_SLOT_LSB = EL_FCF_SLOT_LSB + FP_SHIFT + KEY_SHIFT + 2 * BUCKET_SHIFT;
  localparam integer FCF_W = EL_FCF_W + FP_SHIFT + SLOT_SHIFT + KEY_SHIFT + 2 * BUCKET_SHIFT;
  localparam integer FCS_W = EL_FCS_W + SLOT_SHIFT;
  localparam integer FCF_B1_LSB = EL_FCF_B1_LSB + KEY_SHIFT;
  localparam integer FCF_B2_LSB = EL_FCF_B2_LSB + KEY_SHIFT + BUCKET_SHIFT;
  localparam integer FCF_FP_LSB = EL_FCF_FP_LSB + KEY_SHIFT + 2 * BUCKET_SHIFT;

  // ==========================================================================
  // Table responses: fill data is stored as the response is accepted
  // ==========================================================================
  wire rspq_in_ready;
  wire rspq_valid;
  wire rspq_ready;
  wire [FCS_W-1:0] rspq_head;
  // A full response queue leaves the answers in el_ftbl's operation slots
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EL_FC_RSPQ_COUNT_W-1:0] rspq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FCS_W-1:0] rsp_word = {ftbl_rsp_slot, ftbl_rsp_status, ftbl_rsp_tag, ftbl_rsp_kind};
  wire copy_busy;
  wire ack_local;
  wire [FCS_W-1:0] ack_word;
  wire rsp_take = ftbl_rsp_valid && ftbl_rsp_ready;
  // a victim's context and held bit are in the table once its write-back is answered
  wire written_valid = rsp_take && (ftbl_rsp_kind == EL_FTQ_WRITE);
  wire fill_we = rsp_take && (ftbl_rsp_kind == EL_FTQ_LOOKUP) &&
      ((ftbl_rsp_status == EL_LKS_HIT) || (ftbl_rsp_status == EL_LKS_NEW));

  // The fill RAM write port is lent to a take-back copy for one cycle, and
  // the queue input to the acknowledge of a clean victim that is not sent.
  assign ftbl_rsp_ready = rspq_in_ready && !copy_busy && !ack_local;

  el_fifo #(
      .WIDTH(FCS_W),
      .DEPTH(EL_FC_RSPQ)
  ) u_rspq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_take || ack_local),
      .in_ready (rspq_in_ready),
      .in_data  (ack_local ? ack_word : rsp_word),
      .out_valid(rspq_valid),
      .out_ready(rspq_ready),
      .out_data (rspq_head),
      .count    (rspq_count)
  );

  // ==========================================================================
  // Issue
  // ==========================================================================
  wire                         init_busy;
  wire                         lookup_room;
  wire                         node_room;
  wire                         park_room;
  wire [                  3:0] cmd_count;
  wire [EL_RSM_FC_QUEUE_W-1:0] rsm_count;
  wire [   EL_FC_SWEEPQ_W-1:0] sweep_count;
  wire                         rsm_cmd_valid;
  wire [            SET_W-1:0] rsp_set;
  wire                         replay_valid;
  wire [          OWNER_W-1:0] replay_owner;
  wire [            SET_W-1:0] replay_set;
  wire                         retry_valid;
  wire [          OWNER_W-1:0] retry_owner;
  wire [            SET_W-1:0] retry_set;
  wire                         timer_valid;
  wire                         timer_ready;
  wire [            FCR_W-1:0] timer_data;
  wire                         step_valid;
  wire                         step_ready;
  wire [           FLOW_W-1:0] step_flow;
  wire                         l1_valid;
  wire [            FCP_W-1:0] l1_op;
  wire [                  3:0] port_ready;

  // off-chip hold timers
  wire                         hold_lookup_valid;
  wire                         hold_lookup_ready;
  wire                         age_lookup_valid;
  wire                         age_lookup_ready;
  wire                         index_read_valid;
  wire [           FLOW_W-1:0] index_read_flow;
  wire                         evict_sweep_valid;
  wire [         VICTIM_W-1:0] evict_sweep_victim;
  wire                         off_valid;
  wire                         off_evict;
  wire [         VICTIM_W-1:0] off_victim;
  wire                         off_hold;
  wire [           SLOT_W-1:0] off_slot;
  wire [         EL_FCE_W-1:0] off_word;
  wire                         stamp_valid;
  wire [         VICTIM_W-1:0] stamp_victim;
  wire [           HOLD_W-1:0] stamp_index;
  wire                         stamp_dirty;
  wire [           HOLD_W-1:0] install_stamp;

  // AGE_LOAD and the hold loads share the table's pseudo-packet port
  assign hold_lookup_valid = ftbl_age_valid && ftbl_age_hold;
  assign age_lookup_valid  = ftbl_age_valid && !ftbl_age_hold;
  assign ftbl_age_ready    = ftbl_age_hold ? hold_lookup_ready : age_lookup_ready;

  // every operation in L1 to L3 and the command register may push a command
  wire [2:0] ops_in_flight;
  wire       ctx_room = ({1'b0, cmd_count} + {2'b0, ops_in_flight}) < 5'd8;
  // New packets wait while a hold or compare waits for engine 0 of el_rsm,
  // in its window or in the command queue of el_tcp. Packets can make holds
  // faster than engine 0 stores them, and their commands would then fill
  // both queues and hold back the timeouts, whose skips the other engines
  // run. Timers, hold loads and fills still issue.
  reg hold_backlog_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_backlog_q <= 1'b0;
    end else begin
      hold_backlog_q <= rsm_hold_waiting || tcp_holds_queued;
    end
  end

  // sweep reads have a queue of their own, with the same reserve
  wire       sweep_room = ({1'b0, sweep_count} + {1'b0, ops_in_flight}) < EL_FC_SWEEPQ[3:0];

  el_fcache_issue #(
      .OWNER_W (OWNER_W),
      .VICTIM_W(VICTIM_W),
      .WAY_W   (WAY_W),
      .SET_W   (SET_W),
      .FP_W    (FP_W),
      .SLOT_W  (SLOT_W),
      .KEY_W   (KEY_W),
      .BUCKET_W(BUCKET_W),
      .FLOW_W  (FLOW_W)
  ) u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (!init_busy),
      .ctx_room    (ctx_room),
      .sweep_room  (sweep_room),
      .hold_backlog(hold_backlog_q),
      .lookup_room (lookup_room),
      .node_room   (node_room),
      .park_room   (park_room),
      .rsp_valid   (rspq_valid),
      .rsp_ready   (rspq_ready),
      .rsp_data    (rspq_head),
      .rsp_set     (rsp_set),
      .replay_valid(replay_valid),
      .replay_owner(replay_owner),
      .replay_set  (replay_set),
      .retry_valid (retry_valid),
      .retry_owner (retry_owner),
      .retry_set   (retry_set),
      .rsm_valid   (rsm_valid),
      .rsm_ready   (rsm_ready),
      .rsm_pkt     (rsm_pkt),
      .rsm_flow    (rsm_flow),
      .rsm_queued  (rsm_count),
      .rsm_landed  (rsm_cmd_valid),
      .port_valid  ({pbuf_unpin_valid, rsm_op_valid, disp_op_valid, tcp_op_valid}),
      .port_ready  (port_ready),
      .port_op     ({EL_FCOP_UNPIN, rsm_op, disp_op, tcp_op}),
      .port_flow   ({pbuf_unpin_flow, rsm_op_flow, disp_op_flow, tcp_op_flow}),
      .timer_valid (timer_valid),
      .timer_ready (timer_ready),
      .timer_data  (timer_data),
      .probe_valid (ftbl_probe_valid),
      .probe_ready (ftbl_probe_ready),
      .probe_fp    (ftbl_probe_fp),
      .probe_slot  (ftbl_probe_slot),
      .sweep_valid (step_valid),
      .sweep_ready (step_ready),
      .sweep_flow  (step_flow),
      .age_valid   (age_lookup_valid),
      .age_ready   (age_lookup_ready),
      .age_key     (ftbl_age_key),
      .age_bucket1 (ftbl_age_bucket1),
      .age_bucket2 (ftbl_age_bucket2),
      .age_fp      (ftbl_age_fp),
      .hold_valid  (hold_lookup_valid),
      .hold_ready  (hold_lookup_ready),
      .hold_key    (ftbl_age_key),
      .hold_bucket1(ftbl_age_bucket1),
      .hold_bucket2(ftbl_age_bucket2),
      .hold_fp     (ftbl_age_fp),
      .hold_dir    (ftbl_age_dir),
      .hold_aux    (ftbl_age_aux),
      .fkey_valid  (fkey_valid),
      .fkey_ready  (fkey_ready),
      .fkey_pkt    (fkey_pkt),
      .fkey_key    (fkey_key),
      .fkey_bucket1(fkey_bucket1),
      .fkey_bucket2(fkey_bucket2),
      .fkey_fp     (fkey_fp),
      .op_valid    (l1_valid),
      .op          (l1_op)
  );

  assign tcp_op_ready     = port_ready[0];
  assign disp_op_ready    = port_ready[1];
  assign rsm_op_ready     = port_ready[2];
  assign pbuf_unpin_ready = port_ready[3];

  // ==========================================================================
  // Lookup pipeline
  // ==========================================================================
  wire                pipe_cmd_valid;
  wire [   FCQ_W-1:0] cmd_data;
  wire                req_valid;
  wire [   FCF_W-1:0] req_data;
  wire                victim_ready_valid;
  wire [VICTIM_W-1:0] victim_ready_index;
  wire                victim_ready_dirty;
  wire                victim_lent_clear;
  wire [VICTIM_W-1:0] victim_lent_index;
  wire                fill_read;
  wire [  MISS_W-1:0] fill_read_index;
  wire [ VICTIMS-1:0] victim_data_ready;
  wire                pipe_idle;

  el_fcache_pipe #(
      .MISSES  (MISSES),
      .PARKS   (PARKS),
      .OWNERS  (OWNERS),
      .VICTIMS (VICTIMS),
      .NODES   (NODES),
      .OWNER_W (OWNER_W),
      .MISS_W  (MISS_W),
      .VICTIM_W(VICTIM_W),
      .NODE_W  (NODE_W),
      .COUNT_W (COUNT_W),
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .SET_W   (SET_W),
      .FP_W    (FP_W),
      .SLOT_W  (SLOT_W),
      .KEY_W   (KEY_W),
      .BUCKET_W(BUCKET_W),
      .DELETES (DELETES),
      .FLOW_W  (FLOW_W)
  ) u_pipe (
      .clk               (clk),
      .rst_n             (rst_n),
      .l1_valid          (l1_valid),
      .l1_op             (l1_op),
      .init_busy         (init_busy),
      .lookup_room       (lookup_room),
      .node_room         (node_room),
      .park_room         (park_room),
      .rsp_tag           (rspq_head[EL_FCS_TAG_LSB+:EL_FTQ_TAG_W]),
      .rsp_kind          (rspq_head[EL_FCS_KIND_LSB+:EL_FTQ_KIND_W]),
      .rsp_set           (rsp_set),
      .replay_valid      (replay_valid),
      .replay_owner      (replay_owner),
      .replay_set        (replay_set),
      .retry_valid       (retry_valid),
      .retry_owner       (retry_owner),
      .retry_set         (retry_set),
      .cmd_valid         (pipe_cmd_valid),
      .cmd_data          (cmd_data),
      .req_valid         (req_valid),
      .req_data          (req_data),
      .victim_ready_valid(victim_ready_valid),
      .victim_ready_index(victim_ready_index),
      .victim_lent_clear (victim_lent_clear),
      .victim_lent_index (victim_lent_index),
      .fill_read         (fill_read),
      .fill_read_index   (fill_read_index),
      .victim_data_ready (victim_data_ready),
      .probe_rvalid      (ftbl_probe_rvalid),
      .probe_hit         (ftbl_probe_hit),
      .ops_in_flight     (ops_in_flight),
      .cnt_inc           (cnt_inc),
      .idle              (pipe_idle)
  );

  // Records from el_rsm go to a queue of their own
  wire [EL_PTYPE_W-1:0] cmd_ptype = cmd_data[FCQ_PKT_LSB+EL_PKT_PTYPE_LSB+:EL_PTYPE_W];
  wire cmd_from_rsm = (cmd_data[EL_FCQ_KIND_LSB+:EL_FCC_W] == EL_FCC_DELIVER) &&
      ((cmd_ptype == EL_PTYPE_REINJECT) || (cmd_ptype == EL_PTYPE_HOLD_NAK));
  wire cmd_valid = pipe_cmd_valid && !cmd_from_rsm;
  assign rsm_cmd_valid = pipe_cmd_valid && cmd_from_rsm;

  // ==========================================================================
  // Context store
  // ==========================================================================
  wire                wb_read;
  wire [VICTIM_W-1:0] wb_victim;
  wire                wb_grant;
  wire [EL_CTX_W-1:0] wb_ctx;
  wire                sweep_read_valid;
  wire [  FLOW_W-1:0] sweep_read_flow;
  wire [ FP_HI_W-1:0] sweep_read_fp;
  wire [EL_CTX_W-1:0] sweep_read_ctx;
  wire                ctx_idle;

  el_fcache_ctx #(
      .MISSES  (MISSES),
      .VICTIMS (VICTIMS),
      .MISS_W  (MISS_W),
      .VICTIM_W(VICTIM_W),
      .WAY_W   (WAY_W),
      .SET_W   (SET_W),
      .FP_W    (FP_W),
      .SLOT_W  (SLOT_W),
      .FLOW_W  (FLOW_W),
      .HOLD_W  (HOLD_W)
  ) u_ctx (
      .clk               (clk),
      .rst_n             (rst_n),
      .enable            (!init_busy),
      .cmd_valid         (cmd_valid),
      .rsm_cmd_valid     (rsm_cmd_valid),
      .cmd_data          (cmd_data),
      .cmd_count         (cmd_count),
      .rsm_count         (rsm_count),
      .sweep_count       (sweep_count),
      .tcp_ctx_valid     (tcp_ctx_valid),
      .tcp_ctx_ready     (tcp_ctx_ready),
      .tcp_ctx_flow      (tcp_ctx_flow),
      .tcp_ctx_mask      (tcp_ctx_mask),
      .tcp_ctx_data      (tcp_ctx_data),
      .disp_ctx_valid    (disp_ctx_valid),
      .disp_ctx_ready    (disp_ctx_ready),
      .disp_ctx_write    (disp_ctx_write),
      .disp_ctx_flow     (disp_ctx_flow),
      .disp_ctx_mask     (disp_ctx_mask),
      .disp_ctx_data     (disp_ctx_data),
      .disp_ctx_rvalid   (disp_ctx_rvalid),
      .disp_ctx_rdata    (disp_ctx_rdata),
      .act_ctx_valid     (act_ctx_valid),
      .act_ctx_ready     (act_ctx_ready),
      .act_ctx_record    (act_ctx_record),
      .act_ctx_flow      (act_ctx_flow),
      .act_ctx_epoch     (act_ctx_epoch),
      .act_ctx_mask      (act_ctx_mask),
      .act_ctx_data      (act_ctx_data),
      .tcp_valid         (tcp_valid),
      .tcp_ready         (tcp_ready),
      .tcp_pkt           (tcp_pkt),
      .tcp_flow          (tcp_flow),
      .tcp_ctx           (tcp_ctx),
      .tcp_status        (tcp_status),
      .tcp_rsm_valid     (tcp_rsm_valid),
      .tcp_rsm_ready     (tcp_rsm_ready),
      .tcp_rsm_pkt       (tcp_rsm_pkt),
      .tcp_rsm_flow      (tcp_rsm_flow),
      .tcp_rsm_ctx       (tcp_rsm_ctx),
      .fill_we           (fill_we),
      .fill_miss         (ftbl_rsp_tag[MISS_W-1:0]),
      .fill_ctx          (ftbl_rsp_ctx),
      .fill_read         (fill_read),
      .fill_read_index   (fill_read_index),
      .wb_read           (wb_read),
      .wb_victim         (wb_victim),
      .wb_grant          (wb_grant),
      .wb_ctx            (wb_ctx),
      .victim_ready_valid(victim_ready_valid),
      .victim_ready_index(victim_ready_index),
      .victim_ready_dirty(victim_ready_dirty),
      .victim_lent_clear (victim_lent_clear),
      .victim_lent_index (victim_lent_index),
      .sweep_valid       (sweep_read_valid),
      .sweep_flow        (sweep_read_flow),
      .sweep_fp          (sweep_read_fp),
      .sweep_ctx         (sweep_read_ctx),
      .evict_valid       (evict_sweep_valid),
      .evict_victim      (evict_sweep_victim),
      .index_read_valid  (index_read_valid),
      .index_read_flow   (index_read_flow),
      .stamp_valid       (stamp_valid),
      .stamp_victim      (stamp_victim),
      .stamp_index       (stamp_index),
      .stamp_dirty       (stamp_dirty),
      .install_valid     (install_valid),
      .install_flow      (install_flow),
      .install_stamp     (install_stamp),
      .copy_busy         (copy_busy),
      .idle              (ctx_idle)
  );

  // ==========================================================================
  // Resident sweep
  // ==========================================================================
  wire sweep_idle;

  el_fcache_sweep #(
      .WAY_W   (WAY_W),
      .SET_W   (SET_W),
      .FP_W    (FP_W),
      .FLOW_W  (FLOW_W),
      .VICTIM_W(VICTIM_W),
      .SLOT_W  (SLOT_W)
  ) u_sweep (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_hold_timeout(cfg_hold_timeout),
      .cfg_idle_timeout(cfg_idle_timeout),
      .cfg_sweep_rate  (cfg_sweep_rate),
      .now             (now),
      .quiesce         (quiesce),
      .step_valid      (step_valid),
      .step_ready      (step_ready),
      .step_flow       (step_flow),
      .read_valid      (sweep_read_valid),
      .read_flow       (sweep_read_flow),
      .read_fp         (sweep_read_fp),
      .read_ctx        (sweep_read_ctx),
      .timer_valid     (timer_valid),
      .timer_ready     (timer_ready),
      .evict_valid     (evict_sweep_valid),
      .evict_victim    (evict_sweep_victim),
      .timer_data      (timer_data),
      .off_valid       (off_valid),
      .off_evict       (off_evict),
      .off_victim      (off_victim),
      .off_hold        (off_hold),
      .off_slot        (off_slot),
      .off_word        (off_word),
      .idle            (sweep_idle)
  );

  // ==========================================================================
  // Off-chip hold timers
  // ==========================================================================
  wire hold_idle;

  el_fcache_hold #(
      .HOLDS   (HOLDS),
      .HOLD_W  (HOLD_W),
      .VICTIMS (VICTIMS),
      .VICTIM_W(VICTIM_W),
      .SLOT_W  (SLOT_W),
      .FLOW_W  (FLOW_W)
  ) u_hold (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_hold_timeout(cfg_hold_timeout),
      .now             (now),
      .quiesce         (quiesce),
      .install_valid   (install_valid),
      .install_flow    (install_flow),
      .install_stamp   (install_stamp),
      .index_read_valid(index_read_valid),
      .index_read_flow (index_read_flow),
      .off_valid       (off_valid),
      .off_evict       (off_evict),
      .off_victim      (off_victim),
      .off_hold        (off_hold),
      .off_slot        (off_slot),
      .off_word        (off_word),
      .written_valid   (written_valid),
      .written_victim  (ftbl_rsp_tag[VICTIM_W-1:0]),
      .stamp_valid     (stamp_valid),
      .stamp_victim    (stamp_victim),
      .stamp_index     (stamp_index),
      .stamp_dirty     (stamp_dirty),
      .load_valid      (ftbl_hold_valid),
      .load_ready      (ftbl_hold_ready),
      .load_slot       (ftbl_hold_slot),
      .load_dir        (ftbl_hold_dir),
      .load_aux        (ftbl_hold_aux),
      .idle            (hold_idle)
  );

  // ==========================================================================
  // Table requests, in pipeline order
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   reqq_in_ready;
  wire [FTQ_COUNT_W-1:0] reqq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   reqq_valid;
  wire                   reqq_pop;
  wire [      FCF_W-1:0] reqq_head;

  el_fifo_sram #(
      .WIDTH(FCF_W),
      .DEPTH(FTQ_DEPTH)
  ) u_reqq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_valid),
      .in_ready (reqq_in_ready),
      .in_data  (req_data),
      .out_valid(reqq_valid),
      .out_ready(reqq_pop),
      .out_data (reqq_head),
      .count    (reqq_count)
  );

  // A write-back reads its context from the victim buffer once it is there.
  // A clean victim is not written: its acknowledge enters the response queue
  // at once, in the place of the table's.
  reg                      send_valid;
  reg  [        FCF_W-1:0] send_word;
  reg  [     EL_CTX_W-1:0] send_ctx;
  reg                      send_fetch;
  reg  [      VICTIMS-1:0] victim_dirty;

  wire [EL_FTQ_KIND_W-1:0] head_kind = reqq_head[EL_FCF_KIND_LSB+:EL_FTQ_KIND_W];
  wire                     head_write = head_kind == EL_FTQ_WRITE;
  assign wb_victim = reqq_head[EL_FCF_TAG_LSB+:VICTIM_W];
  // the send register takes the next request in the cycle its own is accepted
  wire send_free = !send_fetch && (!send_valid || ftbl_req_ready);
  wire head_victim_ready = send_free && reqq_valid && head_write && victim_data_ready[wb_victim];
  assign wb_read = head_victim_ready && victim_dirty[wb_victim];
  assign ack_local = head_victim_ready && !victim_dirty[wb_victim] && rspq_in_ready;
  assign ack_word = {
    {SLOT_W{1'b0}}, EL_LKS_HIT, reqq_head[EL_FCF_TAG_LSB+:EL_FTQ_TAG_W], EL_FTQ_WRITE
  };
  assign reqq_pop = send_free && reqq_valid && (!head_write || (wb_read && wb_grant) || ack_local);

  always @(posedge clk) begin
    if (victim_ready_valid) victim_dirty[victim_ready_index] <= victim_ready_dirty;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_valid <= 1'b0;
      send_fetch <= 1'b0;
    end else begin
      send_fetch <= reqq_pop && head_write && !ack_local;
      send_valid <= (send_valid && !ftbl_req_ready) || send_fetch || (reqq_pop && !head_write);
    end
  end

  always @(posedge clk) begin
    if (reqq_pop && !ack_local) begin
      send_word <= reqq_head;
      send_ctx  <= {EL_CTX_W{1'b0}};
    end else if (send_fetch) begin
      send_ctx <= wb_ctx;
    end
  end

  assign ftbl_req_valid = send_valid;
  assign ftbl_req_kind = send_word[EL_FCF_KIND_LSB+:EL_FTQ_KIND_W];
  assign ftbl_req_tag = send_word[EL_FCF_TAG_LSB+:EL_FTQ_TAG_W];
  assign ftbl_req_key = send_word[EL_FCF_KEY_LSB+:KEY_W];
  assign ftbl_req_bucket1 = send_word[FCF_B1_LSB+:BUCKET_W];
  assign ftbl_req_bucket2 = send_word[FCF_B2_LSB+:BUCKET_W];
  assign ftbl_req_fp = send_word[FCF_FP_LSB+:FP_W];
  assign ftbl_req_create = send_word[FCF_CREATE];
  assign ftbl_req_slot = send_word[FCF_SLOT_LSB+:SLOT_W];
  assign ftbl_req_ctx = send_ctx;

  assign idle = pipe_idle && ctx_idle && sweep_idle && hold_idle && !reqq_valid && !send_valid &&
      !send_fetch && !rspq_valid && !fkey_valid && !rsm_valid;

endmodule
