// ============================================================================
// tb_el_fcache.sv : flow-context cache test with table and client models
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

// Test processes share the reference counts and queues in program order
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */

module tb_el_fcache;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int CYCLE_LIMIT = 2000000;
  localparam int PROGRESS_LIMIT = 40000;
  // flows el_tcp keeps parked at once
  localparam int TCP_PARKS = 2;
  // one minimum 50GbE frame every 8 cycles, each of a new flow in the worst case
  localparam int LINE_RATE_CYCLES = 8;

  string case_name;
  int packets_total;
  int flows_used;
  int sets_used;
  int valid_percent;
  int ready_percent;
  int park_percent;
  int close_percent;
  int disp_percent;
  int act_percent;
  int table_latency;
  int ack_latency;
  bit latency_fixed;
  int unpin_delay;
  int refuse_percent;
  int sweep_rate;
  bit held_contexts;
  // el_tcp stub ends a hold at its first matching timeout
  bit hold_release;
  // el_tcp stub takes a packet record only every tcp_pace cycles, 0: any cycle
  int tcp_pace;
  bit hold_released[int];
  int hold_accepts[int];
  // hold start and first hold timeout of each flow that holds a segment
  int hold_start_cycle[int];
  int hold_start_now[int];
  int hold_first_cycle[int];
  int hold_first_now[int];
  int reset_at;
  int errors;
  int cycle;
  int last_progress;
  bit traffic_done;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk;
  initial clk = 1'b0;
  // Checkers sample the asynchronous reset in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  always #1 clk = ~clk;

  logic                     fkey_valid;
  logic                     fkey_ready;
  logic [     EL_PKT_W-1:0] fkey_pkt;
  logic [     EL_KEY_W-1:0] fkey_key;
  logic [  EL_BUCKET_W-1:0] fkey_bucket1;
  logic [  EL_BUCKET_W-1:0] fkey_bucket2;
  logic [      EL_FP_W-1:0] fkey_fp;
  logic                     rsm_valid;
  logic                     rsm_ready;
  logic [     EL_PKT_W-1:0] rsm_pkt;
  logic [    EL_FLOW_W-1:0] rsm_flow;
  logic                     tcp_valid;
  logic                     tcp_ready;
  logic [     EL_PKT_W-1:0] tcp_pkt;
  logic [    EL_FLOW_W-1:0] tcp_flow;
  logic [     EL_CTX_W-1:0] tcp_ctx;
  logic [     EL_LKS_W-1:0] tcp_status;
  logic                     tcp_rsm_valid;
  logic                     tcp_rsm_ready;
  logic [     EL_PKT_W-1:0] tcp_rsm_pkt;
  logic [    EL_FLOW_W-1:0] tcp_rsm_flow;
  logic [     EL_CTX_W-1:0] tcp_rsm_ctx;
  logic                     tcp_ctx_valid;
  logic                     tcp_ctx_ready;
  logic [    EL_FLOW_W-1:0] tcp_ctx_flow;
  logic [EL_CTX_MASK_W-1:0] tcp_ctx_mask;
  logic [     EL_CTX_W-1:0] tcp_ctx_data;
  logic                     disp_ctx_valid;
  logic                     disp_ctx_ready;
  logic                     disp_ctx_write;
  logic [    EL_FLOW_W-1:0] disp_ctx_flow;
  logic [EL_CTX_MASK_W-1:0] disp_ctx_mask;
  logic [     EL_CTX_W-1:0] disp_ctx_data;
  logic                     disp_ctx_rvalid;
  logic [     EL_CTX_W-1:0] disp_ctx_rdata;
  logic                     act_ctx_valid;
  logic                     act_ctx_ready;
  logic [    EL_FLOW_W-1:0] act_ctx_flow;
  logic [EL_CTX_MASK_W-1:0] act_ctx_mask;
  logic [     EL_CTX_W-1:0] act_ctx_data;
  logic                     tcp_op_valid;
  logic                     tcp_op_ready;
  logic [    EL_FCOP_W-1:0] tcp_op;
  logic [    EL_FLOW_W-1:0] tcp_op_flow;
  logic                     disp_op_valid;
  logic                     disp_op_ready;
  logic [    EL_FCOP_W-1:0] disp_op;
  logic [    EL_FLOW_W-1:0] disp_op_flow;
  logic                     rsm_op_valid;
  logic                     rsm_op_ready;
  logic [    EL_FCOP_W-1:0] rsm_op;
  logic [    EL_FLOW_W-1:0] rsm_op_flow;
  logic                     pbuf_unpin_valid;
  logic                     pbuf_unpin_ready;
  logic [    EL_FLOW_W-1:0] pbuf_unpin_flow;
  logic [    EL_TIME_W-1:0] cfg_hold_timeout;
  logic [    EL_TIME_W-1:0] cfg_idle_timeout;
  logic [             15:0] cfg_sweep_rate;
  logic                     quiesce;
  logic                     tick;
  logic [    EL_TIME_W-1:0] now;
  logic [              2:0] cnt_inc;
  logic                     install_valid;
  logic [    EL_FLOW_W-1:0] install_flow;
  logic                     idle;

  logic                     ftbl_req_valid;
  logic                     ftbl_req_ready;
  logic [EL_FTQ_KIND_W-1:0] ftbl_req_kind;
  logic [ EL_FTQ_TAG_W-1:0] ftbl_req_tag;
  logic [     EL_KEY_W-1:0] ftbl_req_key;
  logic [  EL_BUCKET_W-1:0] ftbl_req_bucket1;
  logic [  EL_BUCKET_W-1:0] ftbl_req_bucket2;
  logic [      EL_FP_W-1:0] ftbl_req_fp;
  logic                     ftbl_req_create;
  logic [    EL_SLOT_W-1:0] ftbl_req_slot;
  logic [     EL_CTX_W-1:0] ftbl_req_ctx;
  logic                     ftbl_rsp_valid;
  logic                     ftbl_rsp_ready;
  logic [EL_FTQ_KIND_W-1:0] ftbl_rsp_kind;
  logic [ EL_FTQ_TAG_W-1:0] ftbl_rsp_tag;
  logic [     EL_LKS_W-1:0] ftbl_rsp_status;
  logic [    EL_SLOT_W-1:0] ftbl_rsp_slot;
  logic [     EL_CTX_W-1:0] ftbl_rsp_ctx;
  logic                     ftbl_probe_valid;
  logic                     ftbl_probe_ready;
  logic [      EL_FP_W-1:0] ftbl_probe_fp;
  logic [    EL_SLOT_W-1:0] ftbl_probe_slot;
  logic                     ftbl_probe_rvalid;
  logic                     ftbl_probe_hit;
  logic                     ftbl_age_valid;
  logic                     ftbl_age_ready;
  logic [     EL_KEY_W-1:0] ftbl_age_key;
  logic [  EL_BUCKET_W-1:0] ftbl_age_bucket1;
  logic [  EL_BUCKET_W-1:0] ftbl_age_bucket2;
  logic [      EL_FP_W-1:0] ftbl_age_fp;
  logic                     ftbl_age_hold;
  logic                     ftbl_age_dir;
  logic [     EL_AUX_W-1:0] ftbl_age_aux;
  logic                     ftbl_hold_valid;
  logic                     ftbl_hold_ready;
  logic [    EL_SLOT_W-1:0] ftbl_hold_slot;
  logic                     ftbl_hold_dir;
  logic [     EL_AUX_W-1:0] ftbl_hold_aux;

  el_fcache u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .fkey_valid       (fkey_valid),
      .fkey_ready       (fkey_ready),
      .fkey_pkt         (fkey_pkt),
      .fkey_key         (fkey_key),
      .fkey_bucket1     (fkey_bucket1),
      .fkey_bucket2     (fkey_bucket2),
      .fkey_fp          (fkey_fp),
      .rsm_valid        (rsm_valid),
      .rsm_ready        (rsm_ready),
      .rsm_pkt          (rsm_pkt),
      .rsm_flow         (rsm_flow),
      .tcp_valid        (tcp_valid),
      .tcp_ready        (tcp_ready),
      .tcp_pkt          (tcp_pkt),
      .tcp_flow         (tcp_flow),
      .tcp_ctx          (tcp_ctx),
      .tcp_status       (tcp_status),
      .tcp_rsm_valid    (tcp_rsm_valid),
      .tcp_rsm_ready    (tcp_rsm_ready),
      .tcp_rsm_pkt      (tcp_rsm_pkt),
      .tcp_rsm_flow     (tcp_rsm_flow),
      .tcp_rsm_ctx      (tcp_rsm_ctx),
      .tcp_ctx_valid    (tcp_ctx_valid),
      .tcp_ctx_ready    (tcp_ctx_ready),
      .tcp_ctx_flow     (tcp_ctx_flow),
      .tcp_ctx_mask     (tcp_ctx_mask),
      .tcp_ctx_data     (tcp_ctx_data),
      .disp_ctx_valid   (disp_ctx_valid),
      .disp_ctx_ready   (disp_ctx_ready),
      .disp_ctx_write   (disp_ctx_write),
      .disp_ctx_flow    (disp_ctx_flow),
      .disp_ctx_mask    (disp_ctx_mask),
      .disp_ctx_data    (disp_ctx_data),
      .disp_ctx_rvalid  (disp_ctx_rvalid),
      .disp_ctx_rdata   (disp_ctx_rdata),
      .act_ctx_valid    (act_ctx_valid),
      .act_ctx_ready    (act_ctx_ready),
      // the stub counts in the ACT byte, so its writes are plain byte writes
      .act_ctx_record   (1'b0),
      .act_ctx_flow     (act_ctx_flow),
      .act_ctx_epoch    ({EL_EPOCH_W{1'b0}}),
      .act_ctx_mask     (act_ctx_mask),
      .act_ctx_data     (act_ctx_data),
      .tcp_op_valid     (tcp_op_valid),
      .tcp_op_ready     (tcp_op_ready),
      .tcp_op           (tcp_op),
      .tcp_op_flow      (tcp_op_flow),
      .disp_op_valid    (disp_op_valid),
      .disp_op_ready    (disp_op_ready),
      .disp_op          (disp_op),
      .disp_op_flow     (disp_op_flow),
      .rsm_op_valid     (rsm_op_valid),
      .rsm_op_ready     (rsm_op_ready),
      .rsm_op           (rsm_op),
      .rsm_op_flow      (rsm_op_flow),
      .pbuf_unpin_valid (pbuf_unpin_valid),
      .pbuf_unpin_ready (pbuf_unpin_ready),
      .pbuf_unpin_flow  (pbuf_unpin_flow),
      .ftbl_req_valid   (ftbl_req_valid),
      .ftbl_req_ready   (ftbl_req_ready),
      .ftbl_req_kind    (ftbl_req_kind),
      .ftbl_req_tag     (ftbl_req_tag),
      .ftbl_req_key     (ftbl_req_key),
      .ftbl_req_bucket1 (ftbl_req_bucket1),
      .ftbl_req_bucket2 (ftbl_req_bucket2),
      .ftbl_req_fp      (ftbl_req_fp),
      .ftbl_req_create  (ftbl_req_create),
      .ftbl_req_slot    (ftbl_req_slot),
      .ftbl_req_ctx     (ftbl_req_ctx),
      .ftbl_rsp_valid   (ftbl_rsp_valid),
      .ftbl_rsp_ready   (ftbl_rsp_ready),
      .ftbl_rsp_kind    (ftbl_rsp_kind),
      .ftbl_rsp_tag     (ftbl_rsp_tag),
      .ftbl_rsp_status  (ftbl_rsp_status),
      .ftbl_rsp_slot    (ftbl_rsp_slot),
      .ftbl_rsp_ctx     (ftbl_rsp_ctx),
      .ftbl_probe_valid (ftbl_probe_valid),
      .ftbl_probe_ready (ftbl_probe_ready),
      .ftbl_probe_fp    (ftbl_probe_fp),
      .ftbl_probe_slot  (ftbl_probe_slot),
      .ftbl_probe_rvalid(ftbl_probe_rvalid),
      .ftbl_probe_hit   (ftbl_probe_hit),
      .ftbl_age_valid   (ftbl_age_valid),
      .ftbl_age_ready   (ftbl_age_ready),
      .ftbl_age_key     (ftbl_age_key),
      .ftbl_age_bucket1 (ftbl_age_bucket1),
      .ftbl_age_bucket2 (ftbl_age_bucket2),
      .ftbl_age_fp      (ftbl_age_fp),
      .ftbl_age_hold    (ftbl_age_hold),
      .ftbl_age_dir     (ftbl_age_dir),
      .ftbl_age_aux     (ftbl_age_aux),
      .ftbl_hold_valid  (ftbl_hold_valid),
      .ftbl_hold_ready  (ftbl_hold_ready),
      .ftbl_hold_slot   (ftbl_hold_slot),
      .ftbl_hold_dir    (ftbl_hold_dir),
      .ftbl_hold_aux    (ftbl_hold_aux),
      .rsm_hold_waiting (1'b0),
      .tcp_holds_queued (1'b0),
      .cfg_hold_timeout (cfg_hold_timeout),
      .cfg_idle_timeout (cfg_idle_timeout),
      .cfg_sweep_rate   (cfg_sweep_rate),
      .quiesce          (quiesce),
      .tick             (tick),
      .now              (now),
      .install_valid    (install_valid),
      .install_flow     (install_flow),
      .cnt_inc          (cnt_inc),
      .idle             (idle)
  );

  // ==========================================================================
  // Error report
  // ==========================================================================
  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
    if (errors > 10) begin
      $fatal(1, "FAIL: tb_el_fcache %s, too many errors", case_name);
    end
  endfunction

  `include "tb_el_fcache_stub.svh"
  `include "tb_el_fcache_table.svh"
  `include "tb_el_fcache_run.svh"

endmodule
