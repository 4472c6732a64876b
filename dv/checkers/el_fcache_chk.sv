// ============================================================================
// el_fcache_chk.sv : flow-context cache handshake and invariant checker
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

module el_fcache_chk (
    input logic                     clk,
    input logic                     rst_n,
    // ports
    input logic                     fkey_valid,
    input logic                     fkey_ready,
    input logic [     EL_PKT_W-1:0] fkey_pkt,
    input logic [      EL_FP_W-1:0] fkey_fp,
    input logic                     rsm_valid,
    input logic                     rsm_ready,
    input logic [     EL_PKT_W-1:0] rsm_pkt,
    input logic [    EL_FLOW_W-1:0] rsm_flow,
    input logic                     tcp_valid,
    input logic                     tcp_ready,
    input logic [     EL_PKT_W-1:0] tcp_pkt,
    input logic [    EL_FLOW_W-1:0] tcp_flow,
    input logic [     EL_LKS_W-1:0] tcp_status,
    input logic                     tcp_ctx_valid,
    input logic                     tcp_ctx_ready,
    input logic [    EL_FLOW_W-1:0] tcp_ctx_flow,
    input logic                     disp_ctx_valid,
    input logic                     disp_ctx_ready,
    input logic [    EL_FLOW_W-1:0] disp_ctx_flow,
    input logic                     act_ctx_valid,
    input logic                     act_ctx_ready,
    input logic [    EL_FLOW_W-1:0] act_ctx_flow,
    input logic                     tcp_op_valid,
    input logic                     tcp_op_ready,
    input logic [    EL_FCOP_W-1:0] tcp_op,
    input logic [    EL_FLOW_W-1:0] tcp_op_flow,
    input logic                     disp_op_valid,
    input logic                     disp_op_ready,
    input logic [    EL_FCOP_W-1:0] disp_op,
    input logic [    EL_FLOW_W-1:0] disp_op_flow,
    input logic                     rsm_op_valid,
    input logic                     rsm_op_ready,
    input logic [    EL_FCOP_W-1:0] rsm_op,
    input logic [    EL_FLOW_W-1:0] rsm_op_flow,
    input logic                     pbuf_unpin_valid,
    input logic                     pbuf_unpin_ready,
    input logic [    EL_FLOW_W-1:0] pbuf_unpin_flow,
    input logic                     ftbl_req_valid,
    input logic                     ftbl_req_ready,
    input logic [EL_FTQ_KIND_W-1:0] ftbl_req_kind,
    input logic [ EL_FTQ_TAG_W-1:0] ftbl_req_tag,
    input logic [    EL_SLOT_W-1:0] ftbl_req_slot,
    input logic                     ftbl_rsp_valid,
    input logic                     ftbl_rsp_ready,
    input logic [EL_FTQ_KIND_W-1:0] ftbl_rsp_kind,
    input logic [ EL_FTQ_TAG_W-1:0] ftbl_rsp_tag,
    input logic                     ftbl_probe_valid,
    input logic                     ftbl_probe_ready,
    input logic                     ftbl_probe_rvalid,
    input logic                     ftbl_age_valid,
    input logic                     ftbl_age_ready,
    // internals
    input logic                     l3_valid,
    input logic [     EL_FCO_W-1:0] l3_kind,
    input logic                     tag_write,
    input logic [  EL_FC_SET_W-1:0] tag_word,
    input logic                     own_write,
    input logic [     EL_FCM_W-1:0] own_state,
    input logic                     push,
    input logic                     pop,
    input logic [              7:0] free_nodes,
    input logic [              5:0] free_misses,
    input logic                     cmd_push,
    input logic                     cmd_in_ready,
    input logic                     sweep_push,
    input logic                     sweep_full,
    input logic                     out_push,
    input logic                     out_in_ready,
    input logic                     rspq_in_ready,
    input logic                     rspq_valid,
    input logic                     rspq_ready,
    input logic [EL_FTQ_KIND_W-1:0] rspq_kind,
    input logic                     ctx_room,
    input logic                     reqq_in_ready,
    input logic                     req_push,
    input logic                     copy_busy,
    input logic                     ack_local,
    input logic                     l2_valid,
    input logic [     EL_FCO_W-1:0] l2_kind,
    input logic [    EL_FCOP_W-1:0] l2_portop,
    input logic                     l2_way_valid,
    input logic                     l2_way_deleting,
    input logic [ EL_FC_PINS_W-1:0] l2_way_pins,
    input logic [EL_FC_NODES-1:0]   node_free,
    input logic                     replay_live,
    input logic                     replay_head_kept,
    input logic                     init_busy,
    input logic                     sweep_read,
    input logic [    EL_FLOW_W-1:0] sweep_read_flow,
    input logic                     sweep_eval_valid,
    input logic [    EL_FLOW_W-1:0] sweep_eval_flow,
    input logic                     sweep_check_valid,
    input logic [    EL_FLOW_W-1:0] sweep_check_flow,
    input logic                     sweep_write,
    input logic [    EL_FLOW_W-1:0] sweep_write_flow,
    input logic                     lookup_held,
    // off-chip hold timers
    input logic                     off_valid,
    input logic                     off_stamp,
    input logic [ EL_FC_VICTIMS-1:0] off_undecided,
    input logic                     off_free_push,
    input logic                     off_free_room,
    input logic [ EL_FC_HOLD_W:0]   off_used,
    input logic [ EL_FC_HOLD_W:0]   off_taken_ever,
    input logic [              2:0] off_free_in,
    input logic [              2:0] off_free_out,
    input logic [EL_FC_HOLD_W-2:0]  off_free_words,
    input logic                     off_lookup,
    input logic                     off_taken,
    input logic                     quiesce,
    input logic                     idle
);

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  el_hs_chk #(
      .WIDTH(EL_PKT_W + EL_FP_W)
  ) u_fkey_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(fkey_valid),
      .ready(fkey_ready),
      .payload({fkey_pkt, fkey_fp})
  );
  el_hs_chk #(
      .WIDTH(EL_PKT_W + EL_FLOW_W)
  ) u_rsm_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(rsm_valid),
      .ready(rsm_ready),
      .payload({rsm_pkt, rsm_flow})
  );
  el_hs_chk #(
      .WIDTH(EL_PKT_W + EL_FLOW_W + EL_LKS_W)
  ) u_tcp_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(tcp_valid),
      .ready(tcp_ready),
      .payload({tcp_pkt, tcp_flow, tcp_status})
  );
  el_hs_chk #(
      .WIDTH(EL_FLOW_W)
  ) u_tcp_ctx_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(tcp_ctx_valid),
      .ready(tcp_ctx_ready),
      .payload(tcp_ctx_flow)
  );
  el_hs_chk #(
      .WIDTH(EL_FLOW_W)
  ) u_disp_ctx_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(disp_ctx_valid),
      .ready(disp_ctx_ready),
      .payload(disp_ctx_flow)
  );
  el_hs_chk #(
      .WIDTH(EL_FLOW_W)
  ) u_act_ctx_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(act_ctx_valid),
      .ready(act_ctx_ready),
      .payload(act_ctx_flow)
  );
  el_hs_chk #(
      .WIDTH(EL_FCOP_W + EL_FLOW_W)
  ) u_tcp_op_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(tcp_op_valid),
      .ready(tcp_op_ready),
      .payload({tcp_op, tcp_op_flow})
  );
  el_hs_chk #(
      .WIDTH(EL_FCOP_W + EL_FLOW_W)
  ) u_disp_op_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(disp_op_valid),
      .ready(disp_op_ready),
      .payload({disp_op, disp_op_flow})
  );
  el_hs_chk #(
      .WIDTH(EL_FCOP_W + EL_FLOW_W)
  ) u_rsm_op_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(rsm_op_valid),
      .ready(rsm_op_ready),
      .payload({rsm_op, rsm_op_flow})
  );
  el_hs_chk #(
      .WIDTH(EL_FLOW_W)
  ) u_unpin_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(pbuf_unpin_valid),
      .ready(pbuf_unpin_ready),
      .payload(pbuf_unpin_flow)
  );
  el_hs_chk #(
      .WIDTH(EL_FTQ_KIND_W + EL_FTQ_TAG_W)
  ) u_rsp_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(ftbl_rsp_valid),
      .ready(ftbl_rsp_ready),
      .payload({ftbl_rsp_kind, ftbl_rsp_tag})
  );
  el_hs_chk #(
      .WIDTH(1)
  ) u_age_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(ftbl_age_valid),
      .ready(ftbl_age_ready),
      .payload(1'b0)
  );
  el_hs_chk #(
      .WIDTH(EL_FTQ_KIND_W + EL_FTQ_TAG_W + EL_SLOT_W)
  ) u_req_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(ftbl_req_valid),
      .ready(ftbl_req_ready),
      .payload({ftbl_req_kind, ftbl_req_tag, ftbl_req_slot})
  );

  // ==========================================================================
  // Port rules
  // ==========================================================================
  // No port accepts during tag invalidation
  assert property (@(posedge clk) disable iff (!rst_n)
      init_busy |-> !(fkey_ready || rsm_ready || tcp_op_ready || disp_op_ready ||
                      tcp_ctx_ready || disp_ctx_ready || act_ctx_ready ||
                      rsm_op_ready || pbuf_unpin_ready || ftbl_probe_ready || ftbl_age_ready))
  else $error("el_fcache_chk: port accepted during tag invalidation");

  // A response is refused only while the queue is full or its port is lent
  assert property (@(posedge clk) disable iff (!rst_n)
      ftbl_rsp_valid && !ftbl_rsp_ready |-> !rspq_in_ready || copy_busy || ack_local)
  else $error("el_fcache_chk: table response refused with room");

  // A response waits in the queue only for room in the command queue
  assert property (@(posedge clk) disable iff (!rst_n)
      rspq_valid && !rspq_ready && !init_busy |-> (rspq_kind == EL_FTQ_LOOKUP) && !ctx_room)
  else $error("el_fcache_chk: table response held without cause");

  // The request queue holds every request the entries can have outstanding
  assert property (@(posedge clk) disable iff (!rst_n) req_push |-> reqq_in_ready)
  else $error("el_fcache_chk: table request queue overflow");

  // Context command queue keeps its credit
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push |-> cmd_in_ready)
  else $error("el_fcache_chk: context command queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) sweep_push |-> !sweep_full)
  else $error("el_fcache_chk: sweep read queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready)
  else $error("el_fcache_chk: delivery queue overflow");

  // Delivered status and handle: a FULL record carries only its cause
  assert property (@(posedge clk) disable iff (!rst_n)
      tcp_valid && (tcp_status == EL_LKS_ABSENT) |-> tcp_flow == {EL_FLOW_W{1'b0}})
  else $error("el_fcache_chk: refused record with a flow handle");
  assert property (@(posedge clk) disable iff (!rst_n)
      tcp_valid && (tcp_status == EL_LKS_FULL) |->
      (tcp_flow >> (EL_FCD_CAUSE_LSB + EL_FCD_CAUSE_W)) == {EL_FLOW_W{1'b0}})
  else $error("el_fcache_chk: FULL record with a flow handle");

  // ==========================================================================
  // Pipeline invariants
  // ==========================================================================
  // Each way: deleting only when closing, attached owner when parked, pins in range
  genvar way_index;
  generate
    for (way_index = 0; way_index < EL_FC_WAYS; way_index = way_index + 1) begin : g_way
      wire [EL_FCT_W-1:0] way_word = tag_word[way_index*EL_FCT_W+:EL_FCT_W];
      assert property (@(posedge clk) disable iff (!rst_n)
          l3_valid && tag_write && way_word[EL_FCT_DELETING] |-> way_word[EL_FCT_CLOSING])
      else $error("el_fcache_chk: deleting way that is not closing");
      assert property (@(posedge clk) disable iff (!rst_n)
          l3_valid && tag_write && way_word[EL_FCT_PARKED] |-> way_word[EL_FCT_ATTACHED])
      else $error("el_fcache_chk: parked way without a wait list");
      assert property (@(posedge clk) disable iff (!rst_n)
          l3_valid && tag_write && !way_word[EL_FCT_VALID] |->
          !way_word[EL_FCT_ATTACHED] && (way_word[EL_FCT_PINS_LSB+:EL_FC_PINS_W] == 0))
      else $error("el_fcache_chk: free way with pins or a wait list");
      assert property (@(posedge clk) disable iff (!rst_n)
          l3_valid && tag_write |-> way_word[EL_FCT_PINS_LSB+:EL_FC_PINS_W] != '1)
      else $error("el_fcache_chk: pin count overflow");
    end
  endgenerate

  // Recency ranks stay a permutation
  wire [7:0] ranks = tag_word[EL_FC_RANK_LSB+:8];
  assert property (@(posedge clk) disable iff (!rst_n)
      l3_valid && tag_write |-> (ranks[1:0] != ranks[3:2]) && (ranks[1:0] != ranks[5:4]) &&
      (ranks[1:0] != ranks[7:6]) && (ranks[3:2] != ranks[5:4]) && (ranks[3:2] != ranks[7:6]) &&
      (ranks[5:4] != ranks[7:6]))
  else $error("el_fcache_chk: recency ranks are not a permutation");

  // Lookup decisions always find a miss entry and a node
  assert property (@(posedge clk) disable iff (!rst_n)
      l3_valid && (l3_kind == EL_FCO_LOOKUP) |-> free_misses <= 6'd32)
  else $error("el_fcache_chk: miss entry count out of range");
  assert property (@(posedge clk) disable iff (!rst_n) push |-> free_nodes != 8'd0)
  else $error("el_fcache_chk: wait-list push without a free node");
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> free_nodes != 8'd128)
  else $error("el_fcache_chk: wait-list pop of an empty pool");
  assert property (@(posedge clk) disable iff (!rst_n) own_write |-> own_state <= EL_FCM_NOFLOW)
  else $error("el_fcache_chk: unknown owner state");

  // Operations on handles name a valid way
  assert property (@(posedge clk) disable iff (!rst_n) tcp_op_valid |-> tcp_op <= EL_FCOP_AGE)
  else $error("el_fcache_chk: unknown el_tcp operation");
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_op_valid |-> (disp_op == EL_FCOP_PIN) || (disp_op == EL_FCOP_UNPIN))
  else $error("el_fcache_chk: el_disp operation other than pin or unpin");

  // Operations on a handle find its flow: the handle is pinned by the caller
  assert property (@(posedge clk) disable iff (!rst_n)
      l2_valid && ((l2_kind == EL_FCO_PORT) || (l2_kind == EL_FCO_REINJECT)) |-> l2_way_valid)
  else $error("el_fcache_chk: operation on a handle without a flow");
  assert property (@(posedge clk) disable iff (!rst_n)
      l2_valid && (l2_kind == EL_FCO_PORT) && (l2_portop == EL_FCOP_UNPIN) |-> l2_way_pins != 0)
  else $error("el_fcache_chk: unpin of a way without pins");
  assert property (@(posedge clk) disable iff (!rst_n)
      l2_valid && (l2_kind == EL_FCO_PORT) |-> !l2_way_deleting)
  else $error("el_fcache_chk: operation on a way whose delete is in flight");

  // The free node count follows the free flags
  assert property (@(posedge clk) disable iff (!rst_n) $countones(node_free) == int'(free_nodes))
  else $error("el_fcache_chk: free node count differs from the free flags");

  // The head of a replaying list read in L1 is still its head in L2
  assert property (@(posedge clk) disable iff (!rst_n) replay_live |-> replay_head_kept)
  else $error("el_fcache_chk: replaying list changed its head in flight");

  // A held lookup closes the el_fkey port and keeps the unit busy
  assert property (@(posedge clk) disable iff (!rst_n) lookup_held |-> !fkey_ready && !idle)
  else $error("el_fcache_chk: el_fkey port open or unit idle with a lookup held");

  // A sweep read meets no watch entry whose write is still to come
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_read |-> !(sweep_eval_valid && (sweep_eval_flow == sweep_read_flow)) &&
      !(sweep_check_valid && (sweep_check_flow == sweep_read_flow)) &&
      !(sweep_write && (sweep_write_flow == sweep_read_flow)))
  else $error("el_fcache_chk: sweep read of a watch entry with a write pending");

  // Every eviction record is decided, three cycles later, and no victim
  // waits for a decision longer than the record's fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) off_valid |-> ##3 off_stamp)
  else $error("el_fcache_chk: eviction record without its off-chip timer decision");

  localparam int OFF_DECIDE_LIMIT = 12;
  int off_decide_wait[EL_FC_VICTIMS];
  always @(posedge clk or negedge rst_n) begin
    for (int victim = 0; victim < EL_FC_VICTIMS; victim++) begin
      if (!rst_n || !off_undecided[victim]) off_decide_wait[victim] <= 0;
      else off_decide_wait[victim] <= off_decide_wait[victim] + 1;
    end
  end
  for (genvar victim = 0; victim < EL_FC_VICTIMS; victim++) begin : g_decide
    assert property (@(posedge clk) disable iff (!rst_n) off_decide_wait[victim] < OFF_DECIDE_LIMIT)
    else $error("el_fcache_chk: victim %0d waits for its off-chip timer decision", victim);
  end

  // Valid timers never outnumber the entries ever taken
  assert property (@(posedge clk) disable iff (!rst_n) off_used <= off_taken_ever)
  else $error("el_fcache_chk: off-chip timer freed twice or lost");

  // Every entry ever taken is valid or on the free list, four to a word
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(off_used) + 32'(off_free_in) + 32'(off_free_out) + 4 * 32'(off_free_words) ==
      32'(off_taken_ever))
  else $error("el_fcache_chk: off-chip timer entry lost or on the free list twice");

  // An entry returned to the free list always finds room
  assert property (@(posedge clk) disable iff (!rst_n) off_free_push |-> off_free_room)
  else $error("el_fcache_chk: off-chip timer entry freed twice");

  // A due timer's hold load is taken by the table within a bound, unless
  // quiesced. The table serves one hold load at a time.
  localparam int OFF_TAKE_LIMIT = 400000;
  int off_wait;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) off_wait <= 0;
    else if (!off_lookup || off_taken || quiesce) off_wait <= 0;
    else off_wait <= off_wait + 1;
  end
  assert property (@(posedge clk) disable iff (!rst_n) off_wait < OFF_TAKE_LIMIT)
  else $error("el_fcache_chk: off-chip hold load never issued");

  // Every probe is answered
  int probes_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) probes_open <= 0;
    else
      probes_open <= probes_open + int'(ftbl_probe_valid && ftbl_probe_ready) -
        int'(ftbl_probe_rvalid);
  end
  assert property (@(posedge clk) disable iff (!rst_n) probes_open >= 0 && probes_open <= 3)
  else $error("el_fcache_chk: probe answers out of step");

endmodule

bind el_fcache el_fcache_chk u_el_fcache_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fkey_valid       (fkey_valid),
    .fkey_ready       (fkey_ready),
    .fkey_pkt         (fkey_pkt),
    .fkey_fp          (fkey_fp),
    .rsm_valid        (rsm_valid),
    .rsm_ready        (rsm_ready),
    .rsm_pkt          (rsm_pkt),
    .rsm_flow         (rsm_flow),
    .tcp_valid        (tcp_valid),
    .tcp_ready        (tcp_ready),
    .tcp_pkt          (tcp_pkt),
    .tcp_flow         (tcp_flow),
    .tcp_status       (tcp_status),
    .tcp_ctx_valid    (tcp_ctx_valid),
    .tcp_ctx_ready    (tcp_ctx_ready),
    .tcp_ctx_flow     (tcp_ctx_flow),
    .disp_ctx_valid   (disp_ctx_valid),
    .disp_ctx_ready   (disp_ctx_ready),
    .disp_ctx_flow    (disp_ctx_flow),
    .act_ctx_valid    (act_ctx_valid),
    .act_ctx_ready    (act_ctx_ready),
    .act_ctx_flow     (act_ctx_flow),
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
    .ftbl_req_slot    (ftbl_req_slot),
    .ftbl_rsp_valid   (ftbl_rsp_valid),
    .ftbl_rsp_ready   (ftbl_rsp_ready),
    .ftbl_rsp_kind    (ftbl_rsp_kind),
    .ftbl_rsp_tag     (ftbl_rsp_tag),
    .ftbl_probe_valid (ftbl_probe_valid),
    .ftbl_probe_ready (ftbl_probe_ready),
    .ftbl_probe_rvalid(ftbl_probe_rvalid),
    .ftbl_age_valid   (ftbl_age_valid),
    .ftbl_age_ready   (ftbl_age_ready),
    .l3_valid         (u_pipe.l3_valid),
    .l3_kind          (u_pipe.u_credit.l3_kind),
    .tag_write        (u_pipe.w_tag_we),
    .tag_word         (u_pipe.w_tag),
    .own_write        (u_pipe.l3_valid && u_pipe.w_own_we),
    .own_state        (u_pipe.w_own_state),
    .push             (u_pipe.l3_valid && u_pipe.w_push),
    .pop              (u_pipe.l3_valid && u_pipe.w_pop),
    .free_nodes       (u_pipe.free_nodes),
    .free_misses      (u_pipe.free_misses),
    .cmd_push         (cmd_valid && !u_ctx.cmd_sweep),
    .cmd_in_ready     (u_ctx.cmdq_in_ready),
    .sweep_push       (u_ctx.sweep_push),
    .sweep_full       ((u_ctx.sweepq_count == EL_FC_SWEEPQ_W'(EL_FC_SWEEPQ)) && !u_ctx.sweepq_pop),
    .out_push         (u_ctx.out_push),
    .out_in_ready     (u_ctx.out_in_ready),
    .rspq_in_ready    (rspq_in_ready),
    .rspq_valid       (rspq_valid),
    .rspq_ready       (rspq_ready),
    .rspq_kind        (rspq_head[EL_FCS_KIND_LSB+:EL_FTQ_KIND_W]),
    .ctx_room         (ctx_room),
    .reqq_in_ready    (reqq_in_ready),
    .req_push         (req_valid),
    .copy_busy        (copy_busy),
    .ack_local        (ack_local),
    .l2_valid         (u_pipe.l2_valid),
    .l2_kind          (u_pipe.l2_kind),
    .l2_portop        (u_pipe.u_l2.l2_portop),
    .l2_way_valid     (u_pipe.u_l2.way_valid[u_pipe.u_l2.l2_way]),
    .l2_way_deleting  (u_pipe.u_l2.way_deleting[u_pipe.u_l2.l2_way]),
    .l2_way_pins      (u_pipe.u_l2.way_pins[u_pipe.u_l2.l2_way*EL_FC_PINS_W+:EL_FC_PINS_W]),
    .node_free        (u_pipe.u_own.node_free),
    .replay_live      (u_pipe.l2_valid && (u_pipe.l2_kind == EL_FCO_REPLAY) &&
                       (u_pipe.u_l2.tgt_count != 0)),
    .replay_head_kept (u_pipe.u_own.replay_head_q == u_pipe.u_l2.tgt_head),
    .init_busy        (init_busy),
    .sweep_read       (u_sweep.read_valid),
    .sweep_read_flow  (u_sweep.read_flow),
    .sweep_eval_valid (u_sweep.eval_valid && !u_sweep.eval_evict),
    .sweep_eval_flow  (u_sweep.eval_flow),
    .sweep_check_valid(u_sweep.check_valid && !u_sweep.check_evict),
    .sweep_check_flow (u_sweep.check_flow),
    .sweep_write      (u_sweep.watch_we),
    .sweep_write_flow (u_sweep.watch_waddr),
    .lookup_held      (u_issue.held_valid),
    .off_valid        (u_hold.off_valid && u_hold.off_evict),
    .off_stamp        (u_hold.stamp_valid),
    .off_undecided    (u_ctx.victim_undecided),
    .off_free_push    (u_hold.free_push),
    .off_free_room    (u_hold.free_in_ready),
    .off_used         (u_hold.used),
    .off_taken_ever   (u_hold.fresh),
    .off_free_in      (u_hold.free_in_count),
    .off_free_out     (u_hold.free_out_count),
    .off_free_words   (u_hold.free_ram_count),
    .off_lookup       (u_hold.load_valid),
    .off_taken        (u_hold.load_ready),
    .quiesce          (quiesce),
    .idle             (idle)
);
