// ============================================================================
// el_prs_chk.sv : parser handshake and invariant checker
// ============================================================================

`include "el_defs.vh"
`include "el_prs_defs.vh"

module el_prs_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_axis_tvalid,
    input logic                       s_axis_tready,
    input logic [ EL_AXIS_DATA_W-1:0] s_axis_tdata,
    input logic [ EL_AXIS_KEEP_W-1:0] s_axis_tkeep,
    input logic                       s_axis_tlast,
    input logic [     EL_TUSER_W-1:0] s_axis_tuser,
    input logic                       cfg_ingress_open,
    input logic                       discard,
    input logic                       mid,
    input logic [EL_PRS_FRAMES_W-1:0] outstanding,
    input logic                       record_push,
    input logic                       record_ready,
    input logic                       result_push,
    input logic                       result_ready,
    input logic                       id_push,
    input logic                       id_ready,
    input logic                       class_valid,
    input logic                       csum_valid,
    input logic                       fkey_valid,
    input logic [       EL_OFF_W-1:0] fkey_payload_offset,
    input logic [       EL_LEN_W-1:0] fkey_payload_length,
    input logic [       EL_LEN_W-1:0] fkey_length,
    input logic [   EL_PRS_CNT_W-1:0] cnt_inc,
    input logic                       l4_valid,
    input logic [    EL_PRS_ST_W-1:0] l4_state
);

  // Reset holds ingress closed
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("el_prs_chk: s_axis_tready high in reset");

  // Closed ingress outside a frame or the discard
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> (discard || mid || $past(
      cfg_ingress_open
  )))
  else $error("el_prs_chk: s_axis_tready high while ingress is closed");

  // Ingress beat format
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tlast |-> (s_axis_tkeep == {EL_AXIS_KEEP_W{1'b1}}))
  else $error("el_prs_chk: partial beat before tlast");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && s_axis_tlast |->
      (s_axis_tkeep != '0) && (((s_axis_tkeep + 1'b1) & s_axis_tkeep) == '0))
  else $error("el_prs_chk: last beat keep not contiguous from lane 0");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid &&
      $stable(
      {s_axis_tdata, s_axis_tkeep, s_axis_tlast, s_axis_tuser}
  ))
  else $error("el_prs_chk: ingress beat changed while stalled");

  // Frame limit keeps every frame queue from overflowing
  assert property (@(posedge clk) disable iff (!rst_n) int'(outstanding) <= EL_PRS_FRAMES)
  else $error("el_prs_chk: frames outstanding above the limit");

  assert property (@(posedge clk) disable iff (!rst_n) record_push |-> record_ready)
  else $error("el_prs_chk: frame record queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) result_push |-> result_ready)
  else $error("el_prs_chk: result queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) id_push |-> id_ready)
  else $error("el_prs_chk: packet id queue overflow");

  // Class and checksum results of one frame meet in one cycle
  assert property (@(posedge clk) disable iff (!rst_n) class_valid == csum_valid)
  else $error("el_prs_chk: class and checksum results out of step");

  // Payload inside the frame
  assert property (@(posedge clk) disable iff (!rst_n)
      fkey_valid |-> ({1'b0, fkey_payload_offset} + fkey_payload_length <= fkey_length))
  else $error("el_prs_chk: payload past the frame end");

  // One reason per frame, every reason with a received frame
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cnt_inc[EL_PRS_CNT_MAC], cnt_inc[EL_PRS_CNT_CSUM], cnt_inc[EL_PRS_CNT_MALF]}
  ))
  else $error("el_prs_chk: more than one drop reason");

  assert property (@(posedge clk) disable iff (!rst_n)
      (cnt_inc[EL_PRS_CNT_MAC] || cnt_inc[EL_PRS_CNT_CSUM] || cnt_inc[EL_PRS_CNT_MALF] ||
       cnt_inc[EL_PRS_CNT_UNINSP]) |-> cnt_inc[EL_PRS_CNT_RX])
  else $error("el_prs_chk: reason counted without a frame");

  // Only an IPv6 frame takes a final destination from a routing header
  assert property (@(posedge clk) disable iff (!rst_n)
      l4_valid && (l4_state[EL_PRS_ST_RT_VALID] || l4_state[EL_PRS_ST_RT_BAD]) |->
      l4_state[EL_PRS_ST_L2_DONE] && l4_state[EL_PRS_ST_IP6])
  else $error("el_prs_chk: routing header outcome on a frame that is not IPv6");

endmodule

bind el_prs el_prs_chk u_el_prs_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axis_tvalid      (s_axis_tvalid),
    .s_axis_tready      (s_axis_tready),
    .s_axis_tdata       (s_axis_tdata),
    .s_axis_tkeep       (s_axis_tkeep),
    .s_axis_tlast       (s_axis_tlast),
    .s_axis_tuser       (s_axis_tuser),
    .cfg_ingress_open   (cfg_ingress_open),
    .discard            (prs_discard_q),
    .mid                (prs_mid_q),
    .outstanding        (prs_outstanding_q),
    .record_push        (l4_valid && l4_last),
    .record_ready       (rec_in_ready),
    .result_push        (cl_valid),
    .result_ready       (res_in_ready),
    .id_push            (pbuf_id_valid),
    .id_ready           (id_in_ready),
    .class_valid        (u_class.cl_valid_delay[EL_PRS_CLASS_DELAY-1]),
    .csum_valid         (cs_valid),
    .fkey_valid         (fkey_valid),
    .fkey_payload_offset(fkey_desc[EL_PRS_POFF_LSB+:EL_OFF_W]),
    .fkey_payload_length(fkey_desc[EL_PRS_PLEN_LSB+:EL_LEN_W]),
    .fkey_length        (fkey_desc[EL_PRS_LEN_LSB+:EL_LEN_W]),
    .cnt_inc            (cnt_inc),
    .l4_valid           (l4_valid),
    .l4_state           (l4_state)
);

bind el_prs el_hs_chk #(
    .WIDTH(EL_AXIS_DATA_W + EL_AXIS_KEEP_W + 1 + EL_PORT_W)
) u_el_prs_pbuf_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (pbuf_valid),
    .ready  (pbuf_ready),
    .payload({pbuf_data, pbuf_keep, pbuf_last, pbuf_port})
);

bind el_prs el_hs_chk #(
    .WIDTH(EL_PKT_ID_W + EL_VERDICT_W)
) u_el_prs_verdict_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (pbuf_vd_valid),
    .ready  (pbuf_vd_ready),
    .payload({pbuf_vd_pkt, pbuf_vd_verdict})
);

bind el_prs el_hs_chk #(
    .WIDTH(EL_PRS_DESC_W)
) u_el_prs_fkey_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (fkey_valid),
    .ready  (fkey_ready),
    .payload(fkey_desc)
);

