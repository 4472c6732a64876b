// ============================================================================
// el_act_chk.sv : el_act handshake and report pool checker
// ============================================================================

`include "el_defs.vh"
`include "el_disp_defs.vh"
`include "el_act_defs.vh"

module el_act_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      pbuf_valid,
    input logic                      pbuf_ready,
    input logic [   EL_PKT_ID_W-1:0] pbuf_pkt,
    input logic [  EL_VERDICT_W-1:0] pbuf_verdict,
    input logic                      fc_ctx_valid,
    input logic                      fc_ctx_ready,
    input logic [     EL_FLOW_W-1:0] fc_ctx_flow,
    input logic [    EL_EPOCH_W-1:0] fc_ctx_epoch,
    input logic [ EL_CTX_MASK_W-1:0] fc_ctx_mask,
    input logic [      EL_CTX_W-1:0] fc_ctx_data,
    input logic                      evq_valid,
    input logic                      evq_ready,
    input logic [    EL_EVENT_W-1:0] evq_event,
    input logic                      dfa_ready,
    input logic                      disp_ready,
    input logic                      idle,
    input logic [      ACT_POOL-1:0] used,
    input logic [  ACT_POOL_IDX_W:0] pool_free,
    input logic                      alloc,
    input logic                      free,
    input logic [ACT_POOL_IDX_W-1:0] free_group,
    input logic [ACT_POOL_IDX_W-1:0] group_now,
    input logic                      result_push,
    input logic                      result_room,
    input logic                      block_set,
    input logic [     EL_FLOW_W-1:0] block_flow,
    input logic                      fill_valid,
    input logic [     EL_FLOW_W-1:0] fill_flow,
    input logic [    ACT_OWED_W-1:0] owed
);

  // ==========================================================================
  // Output handshakes
  // ==========================================================================
  el_hs_chk #(.WIDTH(EL_PKT_ID_W + EL_VERDICT_W)) u_pbuf_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (pbuf_valid),
      .ready  (pbuf_ready),
      .payload({pbuf_pkt, pbuf_verdict})
  );
  el_hs_chk #(.WIDTH(EL_FLOW_W + EL_EPOCH_W + EL_CTX_MASK_W + EL_CTX_W)) u_ctx_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (fc_ctx_valid),
      .ready  (fc_ctx_ready),
      .payload({fc_ctx_flow, fc_ctx_epoch, fc_ctx_mask, fc_ctx_data})
  );
  el_hs_chk #(.WIDTH(EL_EVENT_W)) u_evq_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (evq_valid),
      .ready  (evq_ready),
      .payload(evq_event)
  );

  // ==========================================================================
  // Report pool
  // ==========================================================================
  logic [ACT_POOL_IDX_W:0] clear_count;

  always_comb begin
    clear_count = '0;
    for (int i = 0; i < ACT_POOL; i++) begin
      clear_count = clear_count + {{ACT_POOL_IDX_W{1'b0}}, !used[i]};
    end
  end

  // Free count
  assert property (@(posedge clk) disable iff (!rst_n) pool_free == clear_count)
  else $error("el_act_chk: free count %0d, %0d groups clear", pool_free, clear_count);

  // Allocation finds a free group
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !used[free_group])
  else $error("el_act_chk: group %0d allocated while in use", free_group);

  // Release of a group in use
  assert property (@(posedge clk) disable iff (!rst_n) free |-> used[group_now])
  else $error("el_act_chk: group %0d released while clear", group_now);

  // Result queue never refuses
  assert property (@(posedge clk) disable iff (!rst_n) result_push |-> result_room)
  else $error("el_act_chk: result queue overflow");

  // ==========================================================================
  // Block entries and match count
  // ==========================================================================
  // A blocked flow is pinned while its frames are on their way, so el_fcache
  // never fills its handle in the cycle its entry is set.
  assert property (@(posedge clk) disable iff (!rst_n)
      block_set && fill_valid |-> (block_flow != fill_flow))
  else $error("el_act_chk: handle %0d filled as its block entry is set", block_flow);

  // The matches owed to MATCHES never come near the width of their count
  assert property (@(posedge clk) disable iff (!rst_n) !owed[ACT_OWED_W-1])
  else $error("el_act_chk: %0d matches owed", owed);

  // Known outputs
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({pbuf_valid, fc_ctx_valid, evq_valid, dfa_ready, disp_ready, idle}))
  else $error("el_act_chk: control output unknown");

endmodule

bind el_act el_act_chk u_el_act_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pbuf_valid  (pbuf_valid),
    .pbuf_ready  (pbuf_ready),
    .pbuf_pkt    (pbuf_pkt),
    .pbuf_verdict(pbuf_verdict),
    .fc_ctx_valid(fc_ctx_valid),
    .fc_ctx_ready(fc_ctx_ready),
    .fc_ctx_flow (fc_ctx_flow),
    .fc_ctx_epoch(fc_ctx_epoch),
    .fc_ctx_mask (fc_ctx_mask),
    .fc_ctx_data (fc_ctx_data),
    .evq_valid   (evq_valid),
    .evq_ready   (evq_ready),
    .evq_event   (evq_event),
    .dfa_ready   (dfa_ready),
    .disp_ready  (disp_ready),
    .idle        (idle),
    .used        (act_used),
    .pool_free   (act_pool_free),
    .alloc       (act_alloc_s2),
    .free        (act_free_s2),
    .free_group  (act_free_group),
    .group_now   (act_group_now),
    .result_push (act_is_done_s2),
    .result_room (act_res_in_ready),
    .block_set   (act_block_set_s2),
    .block_flow  (act_flow_s2),
    .fill_valid  (fill_valid),
    .fill_flow   (fill_flow),
    .owed        (act_owed)
);
