// ============================================================================
// el_tcp_chk.sv : el_tcp handshake and invariant checker
// ============================================================================

`include "el_defs.vh"
`include "el_tcp_defs.vh"

module el_tcp_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     fc_valid,
    input logic                     fc_ready,
    input logic [     EL_PKT_W-1:0] fc_pkt,
    input logic                     fc_rsm_valid,
    input logic                     fc_rsm_ready,
    input logic [     EL_PKT_W-1:0] fc_rsm_pkt,
    input logic [    EL_FLOW_W-1:0] fc_rsm_flow,
    input logic                     fc_ctx_valid,
    input logic                     fc_ctx_ready,
    input logic [EL_CTX_MASK_W-1:0] fc_ctx_mask,
    input logic [     EL_CTX_W-1:0] fc_ctx_data,
    input logic [    EL_FLOW_W-1:0] fc_ctx_flow,
    input logic                     fc_op_valid,
    input logic                     fc_op_ready,
    input logic [    EL_FCOP_W-1:0] fc_op,
    input logic [    EL_FLOW_W-1:0] fc_op_flow,
    input logic                     pbuf_valid,
    input logic                     pbuf_ready,
    input logic [  EL_PKT_ID_W-1:0] pbuf_pkt,
    input logic [    EL_FLOW_W-1:0] pbuf_flow,
    input logic                     pbuf_tracked,
    input logic                     pbuf_vd_valid,
    input logic [ EL_VERDICT_W-1:0] pbuf_verdict,
    input logic                     disp_valid,
    input logic                     disp_ready,
    input logic [     EL_RNG_W-1:0] disp_rng,
    input logic                     rsm_valid,
    input logic                     rsm_ready,
    input logic [    EL_RSOP_W-1:0] rsm_op,
    input logic [     EL_PKT_W-1:0] rsm_pkt,
    input logic [             31:0] rsm_seq,
    input logic                     evq_valid,
    input logic                     evq_ready,
    input logic [   EL_EVENT_W-1:0] evq_event,
    input logic                     gen_inc_valid,
    input logic                     gen_dec_valid,
    input logic [              6:0] cnt_inc,
    input logic                     idle,
    input logic                     dispatch,
    input logic                     dp_divert,
    input logic                     side_room,
    input logic                     hazard,
    input logic                     cl_valid,
    input logic                     dp_valid,
    input logic [    EL_FLOW_W-1:0] cl_flow,
    input logic [    EL_FLOW_W-1:0] dp_flow,
    input logic                     dp_park_touch,
    input logic                     in_valid,
    input logic [   EL_PTYPE_W-1:0] in_ptype,
    input logic [   EL_PTYPE_W-1:0] cl_ptype,
    input logic [EL_TCP_PARK_W:0]   park_free,
    input logic                     in_claim,
    input logic                     cl_claim,
    input logic                     dp_claim,
    input logic                     cl_park_new,
    input logic                     cl_move,
    input logic                     dp_advance,
    input logic [   EL_PTYPE_W-1:0] dp_ptype,
    input logic                     dp_commands,
    input logic                     command_room,
    input logic                     command_pop,
    input logic                     cl_dp_same,
    input logic [EL_TCP_PARKS-1:0]  park_match,
    input logic [EL_TCP_PARKS-1:0]  park_valid,
    input logic [EL_TCP_PARKS*EL_FLOW_W-1:0] park_flow,
    input logic [EL_TCP_PARKS-1:0]  pin_valid,
    input logic [EL_TCP_PARK_W:0]   divert_count,
    input logic                     dp_wait,
    input logic                     verdict_done,
    input logic                     verdict_phase,
    input logic [EL_PKT_ID_W:0]     open_count0,
    input logic [EL_PKT_ID_W:0]     open_count1,
    input logic [EL_TCP_PARKS-1:0]  park_wait,
    input logic [EL_TCP_PARKS-1:0]  wait_over,
    input logic [EL_TCP_SIDE_W:0]   lane_count,
    input logic                     side_go,
    input logic                     out_room,
    input logic                     out_push,
    input logic                     out_ctx_write,
    input logic                     out_ranges,
    input logic                     range_pop
);

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  el_hs_chk #(.WIDTH(EL_PKT_W)) u_fc_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (fc_valid),
      .ready  (fc_ready),
      .payload(fc_pkt)
  );
  el_hs_chk #(.WIDTH(EL_PKT_W + EL_FLOW_W)) u_fc_rsm_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (fc_rsm_valid),
      .ready  (fc_rsm_ready),
      .payload({fc_rsm_pkt, fc_rsm_flow})
  );
  el_hs_chk #(.WIDTH(EL_FLOW_W + EL_CTX_MASK_W + EL_CTX_W)) u_ctx_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (fc_ctx_valid),
      .ready  (fc_ctx_ready),
      .payload({fc_ctx_flow, fc_ctx_mask, fc_ctx_data})
  );
  el_hs_chk #(.WIDTH(EL_FCOP_W + EL_FLOW_W)) u_op_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (fc_op_valid),
      .ready  (fc_op_ready),
      .payload({fc_op, fc_op_flow})
  );
  el_hs_chk #(.WIDTH(EL_PKT_ID_W + EL_FLOW_W + 2 + EL_VERDICT_W)) u_pbuf_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (pbuf_valid),
      .ready  (pbuf_ready),
      .payload({pbuf_pkt, pbuf_flow, pbuf_tracked, pbuf_vd_valid, pbuf_verdict})
  );
  el_hs_chk #(.WIDTH(EL_RNG_W)) u_disp_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (disp_valid),
      .ready  (disp_ready),
      .payload(disp_rng)
  );
  el_hs_chk #(.WIDTH(EL_RSOP_W + EL_PKT_W + 32)) u_rsm_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rsm_valid),
      .ready  (rsm_ready),
      .payload({rsm_op, rsm_pkt, rsm_seq})
  );
  el_hs_chk #(.WIDTH(EL_EVENT_W)) u_evq_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (evq_valid),
      .ready  (evq_ready),
      .payload(evq_event)
  );

  // ==========================================================================
  // el_rsm command queue bound
  // ==========================================================================
  // Records from el_rsm (REINJECT, HOLD_NAK) are told from packet and timer
  // records by their type. The entries each kind holds in the command queue
  // are followed here, so the two bounds of the admission rule are checked
  // beside the property they give: a record never waits for the queue.
  function automatic bit from_rsm(logic [EL_PTYPE_W-1:0] ptype);
    return (ptype == EL_PTYPE_REINJECT) || (ptype == EL_PTYPE_HOLD_NAK);
  endfunction

  bit command_origin[$];
  int rsm_entries;
  int packet_entries;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_origin.delete();
    end else begin
      if (command_pop && command_origin.size() != 0) void'(command_origin.pop_front());
      if (dispatch && !dp_divert && dp_commands) command_origin.push_back(from_rsm(dp_ptype));
    end
  end
  always_comb begin
    rsm_entries = 0;
    foreach (command_origin[i]) rsm_entries += int'(command_origin[i]);
    packet_entries = command_origin.size() - rsm_entries;
  end

  wire [2:0] packet_stages = {
    in_valid && !from_rsm(in_ptype), cl_valid && !from_rsm(cl_ptype),
    dp_valid && !from_rsm(dp_ptype)
  };

  assert property (@(posedge clk) disable iff (!rst_n)
      dp_valid && !dp_divert && dp_commands |-> command_room)
  else $error("el_tcp_chk: dispatch waits for the el_rsm command queue");

  assert property (@(posedge clk) disable iff (!rst_n) rsm_entries <= EL_TCP_RESERVE)
  else $error("el_tcp_chk: records from el_rsm hold more than the kept entries");

  assert property (@(posedge clk) disable iff (!rst_n)
      packet_entries + $countones(packet_stages) <= EL_TCP_SHARED)
  else $error("el_tcp_chk: packet records claim more than the shared entries");

  // ==========================================================================
  // Context writes ahead of ranges
  // ==========================================================================
  // Each queued range entry keeps the count of context writes queued at or
  // before it. A range handed to el_disp while one of those writes has not
  // been granted could be scanned and dropped before its epoch is stored.
  longint unsigned writes_queued;
  longint unsigned writes_granted;
  longint unsigned range_owed[$];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_queued  <= 0;
      writes_granted <= 0;
      range_owed.delete();
    end else begin
      if (out_push && out_ctx_write) writes_queued <= writes_queued + 1;
      if (fc_ctx_valid && fc_ctx_ready) writes_granted <= writes_granted + 1;
      if (range_pop && range_owed.size() != 0) void'(range_owed.pop_front());
      if (out_push && out_ranges)
        range_owed.push_back(writes_queued + longint'(out_ctx_write));
    end
  end

  logic range_early;
  always_comb begin
    range_early = 1'b0;
    if (disp_valid && disp_ready)
      range_early = (range_owed.size() == 0) || (range_owed[0] > writes_granted);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !range_early)
  else $error("el_tcp_chk: range handed over before the context write queued ahead of it");

  // ==========================================================================
  // Park entries
  // ==========================================================================
  // Every record that starts a park was admitted with a claim, and the
  // claims in the stages never outnumber the free entries, so a release,
  // compare or skip is never refused for a full park table.
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(in_claim) + int'(cl_claim) + int'(dp_claim) <= int'(park_free))
  else $error("el_tcp_chk: park claims exceed the free entries");

  assert property (@(posedge clk) disable iff (!rst_n) cl_valid && cl_park_new |-> cl_claim)
  else $error("el_tcp_chk: park started by a record without a claim");

  logic dp_park_new;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dp_park_new <= 1'b0;
    else if (dp_advance) dp_park_new <= cl_move && cl_park_new;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      cl_valid && cl_park_new |-> int'(park_free) > int'(dp_valid && dp_park_new))
  else $error("el_tcp_chk: park started with the table full");

  // Flow compares made a cycle ahead agree with the stages they describe
  assert property (@(posedge clk) disable iff (!rst_n)
      cl_valid && dp_valid |-> cl_dp_same == (cl_flow == dp_flow))
  else $error("el_tcp_chk: early compare of the classify and dispatch flows wrong");
  for (genvar entry = 0; entry < EL_TCP_PARKS; entry++) begin : g_park_match
    assert property (@(posedge clk) disable iff (!rst_n)
        cl_valid |-> park_match[entry] ==
        (park_valid[entry] && park_flow[entry*EL_FLOW_W+:EL_FLOW_W] == cl_flow))
    else $error("el_tcp_chk: early park lookup of the classify flow wrong");
  end
  // One record enters a cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fc_valid && fc_ready && fc_rsm_valid && fc_rsm_ready))
  else $error("el_tcp_chk: two records taken in one cycle");

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // Context writes touch el_tcp bytes only
  assert property (@(posedge clk) disable iff (!rst_n)
      fc_ctx_valid |-> ((fc_ctx_mask & ~EL_TCP_OWNED_MASK) == '0) && (fc_ctx_mask != '0))
  else $error("el_tcp_chk: context write outside own bytes");

  // Untracked packets carry their verdict
  assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_valid && !pbuf_tracked |-> pbuf_vd_valid)
  else $error("el_tcp_chk: untracked packet without verdict");

  // Immediate verdicts are forward or drop, or free for the place of a
  // held frame and the refusal that answers it
  assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_valid && pbuf_vd_valid |-> (pbuf_verdict == EL_VERDICT_FWD) ||
      (pbuf_verdict == EL_VERDICT_DROP) || (pbuf_verdict == EL_VERDICT_FREE))
  else $error("el_tcp_chk: unexpected verdict code");

  // Ranges never longer than a frame payload
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid |-> disp_rng[EL_RNG_LEN_LSB+:EL_LEN_W] <= EL_LEN_W'(EL_MAX_FRAME))
  else $error("el_tcp_chk: range longer than a frame");

  // At most EL_TCP_DIVERTS entries divert records, each at most three, so a
  // diverted record always finds room in the side lane and the views pinned
  // in the history leave room for the recent writes
  assert property (@(posedge clk) disable iff (!rst_n) int'(divert_count) <= EL_TCP_DIVERTS)
  else $error("el_tcp_chk: more park entries divert records than the lane is sized for");

  assert property (@(posedge clk) disable iff (!rst_n) dp_valid && dp_divert |-> side_room)
  else $error("el_tcp_chk: side lane full for a diverted record");

  // Verdict waits
  // Every verdict belongs to a frame counted in its phase, so the counts are
  // exact, and the older phase closes once el_act has decided its frames.
  // A waiting entry then ends as soon as the phase count has moved by two.
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_done |-> (verdict_phase ? open_count1 : open_count0) != '0)
  else $error("el_tcp_chk: verdict for a frame not counted as open");

  assert property (@(posedge clk) disable iff (!rst_n)
      int'(open_count0) + int'(open_count1) <= (1 << EL_PKT_ID_W))
  else $error("el_tcp_chk: more open frames than packet ids");

  assert property (@(posedge clk) disable iff (!rst_n) dp_valid && dp_wait |-> side_room)
  else $error("el_tcp_chk: side lane full for a waiting record");

  for (genvar entry = 0; entry < EL_TCP_PARKS; entry++) begin : g_wait_end
    assert property (@(posedge clk) disable iff (!rst_n) wait_over[entry] |=> !park_wait[entry])
    else $error("el_tcp_chk: verdict wait not ended when the phase count moved on");
  end

  // The lane and the packet, timer and side-lane records in the stages never
  // exceed the lane, whatever number of records el_fcache decided before a
  // PARK, so a record from el_rsm waits only for a lane replay, a park
  // hazard or the output queues, never for room in the lane.
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(lane_count) + $countones(packet_stages) <= EL_TCP_SIDE)
  else $error("el_tcp_chk: side lane and stages hold more records than the lane");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_rsm_valid && !fc_rsm_ready |-> side_go || hazard || (dp_valid && !out_room))
  else $error("el_tcp_chk: record from el_rsm held back by the side lane");

  for (genvar entry = 0; entry < EL_TCP_PARKS; entry++) begin : g_divert_pin
    assert property (@(posedge clk) disable iff (!rst_n)
        dp_valid && dp_divert && park_valid[entry] &&
        park_flow[entry*EL_FLOW_W+:EL_FLOW_W] == dp_flow |-> pin_valid[entry])
    else $error("el_tcp_chk: record diverted for an entry that is not pinned");
  end

  // A park change in dispatch holds back the next record of the same flow
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_valid && cl_valid && dp_park_touch && dp_flow == cl_flow |-> hazard)
  else $error("el_tcp_chk: park hazard missed");

  // Releases and counters only on dispatch
  assert property (@(posedge clk) disable iff (!rst_n)
      (gen_inc_valid || gen_dec_valid || cnt_inc != '0) |-> dispatch)
  else $error("el_tcp_chk: pulse without dispatch");

  // Idle means no output pending
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> !pbuf_valid && !disp_valid && !rsm_valid && !evq_valid && !fc_ctx_valid &&
      !fc_op_valid)
  else $error("el_tcp_chk: idle with output pending");

  // Known outputs
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({pbuf_valid, disp_valid, rsm_valid, evq_valid, fc_ctx_valid, fc_op_valid,
                   fc_ready, fc_rsm_ready, idle}))
  else $error("el_tcp_chk: control output unknown");

endmodule

bind el_tcp el_tcp_chk u_el_tcp_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fc_valid     (fc_valid),
    .fc_ready     (fc_ready),
    .fc_pkt       (fc_pkt),
    .fc_rsm_valid (fc_rsm_valid),
    .fc_rsm_ready (fc_rsm_ready),
    .fc_rsm_pkt   (fc_rsm_pkt),
    .fc_rsm_flow  (fc_rsm_flow),
    .fc_ctx_valid (fc_ctx_valid),
    .fc_ctx_ready (fc_ctx_ready),
    .fc_ctx_mask  (fc_ctx_mask),
    .fc_ctx_data  (fc_ctx_data),
    .fc_ctx_flow  (fc_ctx_flow),
    .fc_op_valid  (fc_op_valid),
    .fc_op_ready  (fc_op_ready),
    .fc_op        (fc_op),
    .fc_op_flow   (fc_op_flow),
    .pbuf_valid   (pbuf_valid),
    .pbuf_ready   (pbuf_ready),
    .pbuf_pkt     (pbuf_pkt),
    .pbuf_flow    (pbuf_flow),
    .pbuf_tracked (pbuf_tracked),
    .pbuf_vd_valid(pbuf_vd_valid),
    .pbuf_verdict (pbuf_verdict),
    .disp_valid   (disp_valid),
    .disp_ready   (disp_ready),
    .disp_rng     (disp_rng),
    .rsm_valid    (rsm_valid),
    .rsm_ready    (rsm_ready),
    .rsm_op       (rsm_op),
    .rsm_pkt      (rsm_pkt),
    .rsm_seq      (rsm_seq),
    .evq_valid    (evq_valid),
    .evq_ready    (evq_ready),
    .evq_event    (evq_event),
    .gen_inc_valid(gen_inc_valid),
    .gen_dec_valid(gen_dec_valid),
    .cnt_inc      (cnt_inc),
    .idle         (idle),
    .dispatch     (dispatch),
    .dp_divert    (dp_divert),
    .side_room    (side_room),
    .hazard       (hazard),
    .cl_valid     (cl_valid),
    .dp_valid     (dp_valid),
    .cl_flow      (cl_flow),
    .dp_flow      (dp_flow),
    .dp_park_touch(dp_park_touch),
    .in_valid     (in_valid),
    .in_ptype     (in_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W]),
    .cl_ptype     (cl_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W]),
    .park_free    (park_free),
    .in_claim     (in_claim),
    .cl_claim     (cl_claim),
    .dp_claim     (dp_claim),
    .cl_park_new  ((class_park_alloc || class_park_wait) && (park_state == EL_TCP_PARK_NONE)),
    .cl_move      (cl_move),
    .dp_advance   (dp_advance),
    .dp_ptype     (dp_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W]),
    .dp_commands  (dp_c0_valid || dp_c1_valid),
    .command_room (u_out.rsq_in_ready),
    .command_pop  (u_out.rsq_pop),
    .cl_dp_same   (cl_dp_same),
    .park_match   (u_park.look_match),
    .park_valid   (u_park.park_valid),
    .park_flow    (park_flow),
    .pin_valid    (pin_valid),
    .divert_count (divert_count),
    .dp_wait      (dp_wait),
    .verdict_done (u_ticket.done_s1),
    .verdict_phase(u_ticket.done_phase_s1),
    .open_count0  (open_count0),
    .open_count1  (open_count1),
    .park_wait    (u_park.park_wait),
    .wait_over    (u_park.wait_over),
    .lane_count   (lane_count),
    .side_go      (side_go),
    .out_room     (out_room),
    .out_push     (u_out.push),
    .out_ctx_write(u_out.ctx_write),
    .out_ranges   (u_out.need_ds),
    .range_pop    (u_out.dsq_pop)
);
