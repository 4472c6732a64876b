// ============================================================================
// el_tcp_out.v : record formatting and output queues
// ============================================================================

`include "el_defs.vh"
`include "el_tcp_defs.vh"

module el_tcp_out (
    input wire clk,
    input wire rst_n,

    // dispatch stage
    input  wire                    push,
    output wire                    room,
    input  wire [    EL_PKT_W-1:0] rec_pkt,
    input  wire [   EL_FLOW_W-1:0] rec_flow,
    input  wire [   EL_TCPV_W-1:0] rec_view,
    input  wire [   EL_TCPV_W-1:0] rec_old_view,
    input  wire                    rec_has_view,
    input  wire [    EL_OFF_W-1:0] rec_ds,
    input  wire                    pb_valid,
    input  wire                    pb_tracked,
    input  wire                    pb_vd_valid,
    input  wire [EL_VERDICT_W-1:0] pb_verdict,
    input  wire                    r0_valid,
    input  wire [            31:0] r0_start,
    input  wire [    EL_LEN_W-1:0] r0_end,
    input  wire                    r0_restart,
    input  wire                    r0_last,
    input  wire                    r0_connect,
    input  wire                    r1_valid,
    input  wire [            31:0] r1_start,
    input  wire [    EL_LEN_W-1:0] r1_end,
    input  wire                    r1_last,
    input  wire [ EL_PKT_ID_W-1:0] r1_pkt,
    input  wire [    EL_OFF_W-1:0] r1_poff,
    input  wire [    EL_OFF_W-1:0] r1_ds,
    input  wire                    c0_valid,
    input  wire [   EL_RSOP_W-1:0] c0_op,
    input  wire [            31:0] c0_seq,
    input  wire                    c0_dir,
    input  wire                    c0_compare,
    input  wire                    c0_keep,
    input  wire                    c1_valid,
    input  wire                    op0_valid,
    input  wire [   EL_FCOP_W-1:0] op0,
    input  wire                    op1_valid,
    input  wire [   EL_FCOP_W-1:0] op1,
    input  wire                    ev_valid,
    input  wire [             7:0] ev_type,
    input  wire                    ev_dropped,
    input  wire [            31:0] ev_offset,
    output wire                    ctx_written,

    // park end
    input  wire                 unpark_valid,
    output wire                 unpark_ready,
    input  wire [EL_FLOW_W-1:0] unpark_flow,

    // context port
    output wire                     fc_ctx_valid,
    input  wire                     fc_ctx_ready,
    output wire [    EL_FLOW_W-1:0] fc_ctx_flow,
    output wire [EL_CTX_MASK_W-1:0] fc_ctx_mask,
    output wire [     EL_CTX_W-1:0] fc_ctx_data,

    // flow-cache operations
    output wire                 fc_op_valid,
    input  wire                 fc_op_ready,
    output wire [EL_FCOP_W-1:0] fc_op,
    output wire [EL_FLOW_W-1:0] fc_op_flow,

    // packet buffer
    output wire                    pbuf_valid,
    input  wire                    pbuf_ready,
    output wire [ EL_PKT_ID_W-1:0] pbuf_pkt,
    output wire [   EL_FLOW_W-1:0] pbuf_flow,
    output wire                    pbuf_tracked,
    output wire                    pbuf_vd_valid,
    output wire [EL_VERDICT_W-1:0] pbuf_verdict,
    output wire                    pbuf_end,

    // scan ranges
    output wire                disp_valid,
    input  wire                disp_ready,
    output wire [EL_RNG_W-1:0] disp_rng,

    // reassembly commands
    output wire                 rsm_valid,
    input  wire                 rsm_ready,
    output wire [EL_RSOP_W-1:0] rsm_op,
    output wire [ EL_PKT_W-1:0] rsm_pkt,
    output wire [EL_FLOW_W-1:0] rsm_flow,
    output wire [EL_SLOT_W-1:0] rsm_slot,
    output wire [         31:0] rsm_seq,

    // events
    output wire                  evq_valid,
    input  wire                  evq_ready,
    output wire [EL_EVENT_W-1:0] evq_event,

    output wire [EL_TCP_COMMANDS_W-1:0] commands_queued,
    output wire                         holds_queued,
    output wire [                  1:0] gen_queued,
    output wire                         empty
);

  // ==========================================================================
  // Record fields
  // ==========================================================================
  wire dir = rec_pkt[EL_PKT_DIR_LSB];
  wire udp = rec_pkt[EL_PKT_UDP_LSB];
  wire [EL_PKT_ID_W-1:0] pkt_id = rec_pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W];
  wire [EL_OFF_W-1:0] poff = rec_pkt[EL_PKT_POFF_LSB+:EL_OFF_W];
  wire [EL_PORT_W-1:0] port = rec_pkt[EL_PKT_PORT_LSB+:EL_PORT_W];
  wire [31:0] base_seq = dir ? rec_view[EL_TCPV_DIR_W+EL_TCPV_BASE_LSB+:32] :
      rec_view[EL_TCPV_BASE_LSB+:32];
  wire [EL_GEN_W-1:0] gen = rec_view[EL_TCPV_GEN_LSB+:EL_GEN_W];
  wire [EL_EPOCH_W-1:0] epoch = rec_view[EL_TCPV_EPOCH_LSB+:EL_EPOCH_W];
  wire [31:0] slot_word = rec_view[EL_TCPV_SLOT_LSB+:32];
  wire [EL_SLOT_W-1:0] slot = slot_word[EL_SLOT_W-1:0];

  // ==========================================================================
  // Scan ranges
  // ==========================================================================
  wire [EL_OFF_W-1:0] r0_skip = r0_start[EL_OFF_W-1:0] - rec_ds;
  wire [EL_LEN_W-1:0] r0_length = r0_end - r0_start[EL_LEN_W-1:0];
  wire [31:0] r0_offset = udp ? 32'd0 : r0_start - base_seq;
  wire [EL_OFF_W-1:0] r1_skip = r1_start[EL_OFF_W-1:0] - r1_ds;
  wire [EL_LEN_W-1:0] r1_length = r1_end - r1_start[EL_LEN_W-1:0];
  wire [31:0] r1_offset = r1_start - base_seq;

  reg [EL_RNG_W-1:0] range0;
  reg [EL_RNG_W-1:0] range1;
  always @* begin
    range0 = {EL_RNG_W{1'b0}};
    range0[EL_RNG_PKT_LSB+:EL_PKT_ID_W] = pkt_id;
    range0[EL_RNG_FLOW_LSB+:EL_FLOW_W] = rec_flow;
    range0[EL_RNG_DIR_LSB] = dir;
    range0[EL_RNG_OFF_LSB+:EL_OFF_W] = poff + r0_skip;
    range0[EL_RNG_LEN_LSB+:EL_LEN_W] = r0_length;
    range0[EL_RNG_SOFF_LSB+:32] = r0_offset;
    range0[EL_RNG_GEN_LSB+:EL_GEN_W] = gen;
    range0[EL_RNG_EPOCH_LSB+:EL_EPOCH_W] = epoch;
    range0[EL_RNG_RESTART_LSB] = r0_restart;
    range0[EL_RNG_LAST_LSB] = r0_last;
    range0[EL_RNG_SLOT_LSB+:EL_SLOT_W] = slot;
    range0[EL_RNG_SEQ_LSB+:32] = r0_start;
    range0[EL_RNG_START_LSB] = r0_connect;

    range1 = range0;
    range1[EL_RNG_PKT_LSB+:EL_PKT_ID_W] = r1_pkt;
    range1[EL_RNG_OFF_LSB+:EL_OFF_W] = r1_poff + r1_skip;
    range1[EL_RNG_LEN_LSB+:EL_LEN_W] = r1_length;
    range1[EL_RNG_SOFF_LSB+:32] = r1_offset;
    range1[EL_RNG_SEQ_LSB+:32] = r1_start;
    range1[EL_RNG_RESTART_LSB] = 1'b0;
    range1[EL_RNG_LAST_LSB] = r1_last;
    range1[EL_RNG_START_LSB] = 1'b0;
  end

  // ==========================================================================
  // Context write
  // ==========================================================================
  function automatic [EL_CTX_W-1:0] view_to_ctx;
    input [EL_TCPV_W-1:0] view;
    begin
      view_to_ctx = {EL_CTX_W{1'b0}};
      view_to_ctx[EL_CTX_NEXT0_LSB+:32] = view[EL_TCPV_NEXT_LSB+:32];
      view_to_ctx[EL_CTX_BASE0_LSB+:32] = view[EL_TCPV_BASE_LSB+:32];
      view_to_ctx[EL_CTX_LOWSEQ0_LSB+:32] = view[EL_TCPV_LOW_LSB+:32];
      view_to_ctx[EL_CTX_DROPSEQ0_LSB+:32] = view[EL_TCPV_DROP_LSB+:32];
      view_to_ctx[EL_CTX_TCP0_LSB+:8] = view[EL_TCPV_TCP_LSB+:8];
      view_to_ctx[EL_CTX_NEXT1_LSB+:32] = view[EL_TCPV_DIR_W+EL_TCPV_NEXT_LSB+:32];
      view_to_ctx[EL_CTX_BASE1_LSB+:32] = view[EL_TCPV_DIR_W+EL_TCPV_BASE_LSB+:32];
      view_to_ctx[EL_CTX_LOWSEQ1_LSB+:32] = view[EL_TCPV_DIR_W+EL_TCPV_LOW_LSB+:32];
      view_to_ctx[EL_CTX_DROPSEQ1_LSB+:32] = view[EL_TCPV_DIR_W+EL_TCPV_DROP_LSB+:32];
      view_to_ctx[EL_CTX_TCP1_LSB+:8] = view[EL_TCPV_DIR_W+EL_TCPV_TCP_LSB+:8];
      view_to_ctx[EL_CTX_FLAGS_LSB+:8] = view[EL_TCPV_FLAGS_LSB+:8];
      view_to_ctx[EL_CTX_ACT_LSB+:8] = view[EL_TCPV_ACT_LSB+:8];
      view_to_ctx[EL_CTX_GEN_LSB+:8] = view[EL_TCPV_GEN_LSB+:8];
      view_to_ctx[EL_CTX_EPOCH_LSB+:8] = view[EL_TCPV_EPOCH_LSB+:8];
      view_to_ctx[EL_CTX_SEEN_LSB+:32] = view[EL_TCPV_SEEN_LSB+:32];
      view_to_ctx[EL_CTX_SLOT_LSB+:32] = view[EL_TCPV_SLOT_LSB+:32];
    end
  endfunction

  wire [EL_CTX_W-1:0] ctx_new = view_to_ctx(rec_view);
  wire [EL_CTX_W-1:0] ctx_old = view_to_ctx(rec_old_view);
  reg [EL_CTX_MASK_W-1:0] ctx_mask;
  integer mask_index;
  always @* begin
    for (mask_index = 0; mask_index < EL_CTX_MASK_W; mask_index = mask_index + 1) begin
      ctx_mask[mask_index] = EL_TCP_OWNED_MASK[mask_index] &&
          (ctx_new[mask_index*8+:8] != ctx_old[mask_index*8+:8]);
    end
  end

  wire ctx_write = rec_has_view && (ctx_mask != {EL_CTX_MASK_W{1'b0}});
  assign ctx_written = ctx_write;

  // ==========================================================================
  // Event record
  // ==========================================================================
  reg [EL_EVENT_W-1:0] event_record;
  always @* begin
    event_record = {EL_EVENT_W{1'b0}};
    event_record[EL_EV_TYPE_LSB+:8] = ev_type;
    event_record[EL_EV_FLAGS_LSB+EL_EVF_DIR] = dir;
    event_record[EL_EV_FLAGS_LSB+EL_EVF_GEN] = gen[0];
    event_record[EL_EV_FLAGS_LSB+EL_EVF_DROPPED] = ev_dropped;
    event_record[EL_EV_SLOT_LSB+:32] = slot_word;
    event_record[EL_EV_OFFSET_LSB+:32] = ev_offset;
    event_record[EL_EV_PORT_LSB+:EL_PORT_W] = port;
  end

  // ==========================================================================
  // Queues
  // ==========================================================================
  wire pbq_in_ready;
  wire dsq_in_ready;
  wire rsq_in_ready;
  wire fcq_in_ready;
  wire evq_in_ready;
  wire need_ds = r0_valid || r1_valid;
  wire need_rs = c0_valid || c1_valid;
  wire need_fc = ctx_write || op0_valid || op1_valid;

  assign room = (!pb_valid || pbq_in_ready) && (!need_ds || dsq_in_ready) &&
      (!need_rs || rsq_in_ready) && (!need_fc || fcq_in_ready) && (!ev_valid || evq_in_ready);

  wire fcq_push_record = push && need_fc;
  assign unpark_ready = fcq_in_ready && !fcq_push_record;

  // packet buffer, with the frame that ends its flow or starts a new
  // connection on it marked, which lifts a block in el_pbuf
  wire pb_end = (ev_valid && (ev_type == EL_EVT_FLOW_END)) ||
      (rec_has_view && (epoch != rec_old_view[EL_TCPV_EPOCH_LSB+:EL_EPOCH_W]));
  wire [EL_TCP_PBQ_W-1:0] pbq_out;
  wire pbq_out_valid;
  wire [EL_TCP_QUEUE_CNT_W-1:0] pbq_count;
  el_fifo #(
      .WIDTH(EL_TCP_PBQ_W),
      .DEPTH(EL_TCP_QUEUE)
  ) u_pbq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push && pb_valid),
      .in_ready (pbq_in_ready),
      .in_data  ({pkt_id, rec_flow, pb_end, pb_tracked, pb_vd_valid, pb_verdict}),
      .out_valid(pbq_out_valid),
      .out_ready(pbuf_ready),
      .out_data (pbq_out),
      .count    (pbq_count)
  );
  assign pbuf_valid    = pbq_out_valid;
  assign pbuf_pkt      = pbq_out[EL_TCP_PBQ_W-1-:EL_PKT_ID_W];
  assign pbuf_flow     = pbq_out[EL_TCP_PBQ_W-1-EL_PKT_ID_W-:EL_FLOW_W];
  assign pbuf_tracked  = pbq_out[EL_VERDICT_W+1];
  assign pbuf_vd_valid = pbq_out[EL_VERDICT_W];
  assign pbuf_verdict  = pbq_out[EL_VERDICT_W-1:0];
  assign pbuf_end      = pbq_out[EL_VERDICT_W+2];

  // Range gate
  // A frame must reach el_pbuf no later than its first range reaches
  // el_disp, because el_act may give its verdict soon after. A record that
  // came with ranges marks its range entry and leaves a credit when it
  // leaves, and a marked range entry waits for a credit.
  wire pbq_ranged_out;
  wire pbq_ranged_valid;
  wire [EL_TCP_QUEUE_CNT_W-1:0] pbq_ranged_count;
  wire dsq_marked_valid;
  wire [EL_TCP_QUEUE_CNT_W-1:0] dsq_marked_count;
  wire pbq_flag_ready;
  wire dsq_flag_ready;
  reg [EL_TCP_QUEUE_CNT_W-1:0] pbq_credits;
  wire pbq_pop = pbq_out_valid && pbuf_ready;

  el_fifo #(
      .WIDTH(1),
      .DEPTH(EL_TCP_QUEUE)
  ) u_pbq_ranged (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push && pb_valid),
      .in_ready (pbq_flag_ready),
      .in_data  (need_ds),
      .out_valid(pbq_ranged_valid),
      .out_ready(pbq_pop),
      .out_data (pbq_ranged_out),
      .count    (pbq_ranged_count)
  );

  // scan ranges, two per entry
  wire [EL_TCP_DSQ_W-1:0] dsq_out;
  wire dsq_out_valid;
  wire [EL_TCP_QUEUE_CNT_W-1:0] dsq_count;
  reg dsq_second;
  wire dsq_has0 = dsq_out[EL_TCP_DSQ_W-1];
  wire dsq_has1 = dsq_out[EL_TCP_DSQ_W-2];
  wire dsq_on1 = dsq_second || !dsq_has0;
  wire dsq_marked_out;
  wire dsq_writes_done;
  wire dsq_gate_open = (!dsq_marked_out || (pbq_credits != {EL_TCP_QUEUE_CNT_W{1'b0}})) &&
      dsq_writes_done;
  wire dsq_pop = dsq_out_valid && dsq_gate_open && disp_ready && (dsq_on1 || !dsq_has1);
  el_fifo #(
      .WIDTH(EL_TCP_DSQ_W),
      .DEPTH(EL_TCP_QUEUE)
  ) u_dsq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push && need_ds),
      .in_ready (dsq_in_ready),
      .in_data  ({r0_valid, r1_valid, range0, range1}),
      .out_valid(dsq_out_valid),
      .out_ready(dsq_pop),
      .out_data (dsq_out),
      .count    (dsq_count)
  );
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsq_second <= 1'b0;
    end else if (dsq_pop) begin
      dsq_second <= 1'b0;
    end else if (dsq_out_valid && dsq_gate_open && disp_ready && !dsq_on1) begin
      dsq_second <= 1'b1;
    end
  end
  el_fifo #(
      .WIDTH(1),
      .DEPTH(EL_TCP_QUEUE)
  ) u_dsq_marked (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push && need_ds),
      .in_ready (dsq_flag_ready),
      .in_data  (pb_valid),
      .out_valid(dsq_marked_valid),
      .out_ready(dsq_pop),
      .out_data (dsq_marked_out),
      .count    (dsq_marked_count)
  );

  wire pbq_credit_add = pbq_pop && pbq_ranged_out;
  wire pbq_credit_use = dsq_pop && dsq_marked_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pbq_credits <= {EL_TCP_QUEUE_CNT_W{1'b0}};
    else
      pbq_credits <= pbq_credits + {{(EL_TCP_QUEUE_CNT_W - 1) {1'b0}}, pbq_credit_add} -
                        {{(EL_TCP_QUEUE_CNT_W - 1) {1'b0}}, pbq_credit_use};
  end

  // Write gate
  // el_fcache discards a drop record whose epoch differs from the stored
  // one, so the context write that carries a new epoch must be in the bank
  // before the drop record of any range of that epoch. A range entry
  // therefore keeps the number of context writes queued at or before it,
  // and leaves only once all of them have been granted. A grant on the
  // context port puts the write in the bank ahead of every later access.
  wire fcq_ctx_push = push && ctx_write;
  wire fcq_ctx_grant = fc_ctx_valid && fc_ctx_ready;
  reg [EL_TCP_QUEUE_CNT_W-1:0] ctx_open;
  wire [EL_TCP_QUEUE_CNT_W-1:0] ctx_open_next = ctx_open +
      {{(EL_TCP_QUEUE_CNT_W - 1) {1'b0}}, fcq_ctx_push} -
      {{(EL_TCP_QUEUE_CNT_W - 1) {1'b0}}, fcq_ctx_grant};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctx_open <= {EL_TCP_QUEUE_CNT_W{1'b0}};
    else ctx_open <= ctx_open_next;
  end

  // writes still owed per range entry, head first
  reg [EL_TCP_QUEUE_CNT_W-1:0] range_writes[0:EL_TCP_QUEUE-1];
  wire dsq_push = push && need_ds;
  wire [EL_TCP_QUEUE_CNT_W-1:0] dsq_push_index = dsq_count -
      {{(EL_TCP_QUEUE_CNT_W - 1) {1'b0}}, dsq_pop};

  genvar ri;
  generate
    for (ri = 0; ri < EL_TCP_QUEUE; ri = ri + 1) begin : g_range_writes
      localparam [EL_TCP_QUEUE_CNT_W-1:0] ENTRY = ri;
      wire [EL_TCP_QUEUE_CNT_W-1:0] shifted;
      if (ri + 1 < EL_TCP_QUEUE) begin : g_shift
        assign shifted = dsq_pop ? range_writes[ri+1] : range_writes[ri];
      end else begin : g_last
        assign shifted = dsq_pop ? {EL_TCP_QUEUE_CNT_W{1'b0}} : range_writes[ri];
      end
      wire shifted_owed = (shifted != {EL_TCP_QUEUE_CNT_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          range_writes[ri] <= {EL_TCP_QUEUE_CNT_W{1'b0}};
        end else if (dsq_push && (dsq_push_index == ENTRY)) begin
          range_writes[ri] <= ctx_open_next;
        end else begin
          range_writes[ri] <= shifted -
              {{(EL_TCP_QUEUE_CNT_W - 1) {1'b0}}, shifted_owed && fcq_ctx_grant};
        end
      end
    end
  endgenerate

  assign dsq_writes_done = (range_writes[0] == {EL_TCP_QUEUE_CNT_W{1'b0}});

  // Ranges queued per generation slot
  // A flow leaves its slot's live count when its last record is pushed here,
  // so the slot is kept in use until every queued range of it has been taken
  // by el_disp. Both ranges of an entry carry the same slot.
  wire [EL_GEN_W-1:0] dsq_out_gen = dsq_out[EL_RNG_W+EL_RNG_GEN_LSB+:EL_GEN_W];
  reg [EL_TCP_QUEUE_CNT_W-1:0] dsq_gen_count[0:1];

  genvar gq;
  generate
    for (gq = 0; gq < 2; gq = gq + 1) begin : g_gen_queued
      wire gen_push = push && need_ds && (gen == gq);
      wire gen_pop = dsq_pop && (dsq_out_gen == gq);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) dsq_gen_count[gq] <= {EL_TCP_QUEUE_CNT_W{1'b0}};
        else
          dsq_gen_count[gq] <= dsq_gen_count[gq] +
                               {{(EL_TCP_QUEUE_CNT_W - 1) {1'b0}}, gen_push} -
                               {{(EL_TCP_QUEUE_CNT_W - 1) {1'b0}}, gen_pop};
      end
      assign gen_queued[gq] = (dsq_gen_count[gq] != {EL_TCP_QUEUE_CNT_W{1'b0}});
    end
  endgenerate

  assign disp_valid = dsq_out_valid && dsq_gate_open;
  assign disp_rng   = dsq_on1 ? dsq_out[0+:EL_RNG_W] : dsq_out[EL_RNG_W+:EL_RNG_W];

  // flag queues move with their record queues
  /* verilator lint_off UNUSEDSIGNAL */
  wire gate_unused = ^{pbq_ranged_valid, pbq_ranged_count, pbq_flag_ready, dsq_marked_valid,
                       dsq_marked_count, dsq_flag_ready};
  /* verilator lint_on UNUSEDSIGNAL */

  // reassembly commands, the second one frees the other direction
  reg [EL_PKT_W-1:0] command_pkt;
  // Commands carry the direction's held summary before the command
  wire [31:0] command_low = c0_dir ? rec_old_view[EL_TCPV_DIR_W+EL_TCPV_LOW_LSB+:32] :
      rec_old_view[EL_TCPV_LOW_LSB+:32];
  wire [EL_AUX_COUNT_W-1:0] command_count = c0_dir ?
      rec_old_view[EL_TCPV_DIR_W+EL_TCPV_TCP_LSB+EL_TCPS_HELD_LSB+:EL_AUX_COUNT_W] :
      rec_old_view[EL_TCPV_TCP_LSB+EL_TCPS_HELD_LSB+:EL_AUX_COUNT_W];
  wire [EL_AUX_COUNT_W-1:0] command_other = c0_dir ?
      rec_old_view[EL_TCPV_TCP_LSB+EL_TCPS_HELD_LSB+:EL_AUX_COUNT_W] :
      rec_old_view[EL_TCPV_DIR_W+EL_TCPV_TCP_LSB+EL_TCPS_HELD_LSB+:EL_AUX_COUNT_W];
  always @* begin
    command_pkt = rec_pkt;
    command_pkt[EL_PKT_DIR_LSB] = c0_dir;
    command_pkt[EL_PKT_AUX_LSB+:EL_AUX_W] = {EL_AUX_W{1'b0}};
    command_pkt[EL_PKT_AUX_LSB+EL_AUX_LOWSEQ_LSB+:32] = command_low;
    command_pkt[EL_PKT_AUX_LSB+EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W] = command_count;
    command_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_COMPARE] = c0_compare;
    command_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_PACE] = (c0_op == EL_RSOP_RELEASE) && !c0_compare;
    command_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_KEEP] = c0_keep && (c0_op == EL_RSOP_HOLD);
    command_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_OTHER] = (command_other != {EL_AUX_COUNT_W{1'b0}});
  end

  // Each entry records whether a packet, timer or side-lane record made it,
  // so that only those entries count against the shared part of the queue
  wire [EL_PTYPE_W-1:0] rec_ptype = rec_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W];
  wire rec_shared = (rec_ptype != EL_PTYPE_REINJECT) && (rec_ptype != EL_PTYPE_HOLD_NAK);
  wire [EL_TCP_RSQ_W:0] rsq_entry;
  wire [EL_TCP_RSQ_W-1:0] rsq_out = rsq_entry[EL_TCP_RSQ_W-1:0];
  wire rsq_out_shared = rsq_entry[EL_TCP_RSQ_W];
  wire rsq_out_valid;
  wire [EL_TCP_COMMANDS_W-1:0] rsq_count;
  reg rsq_second;
  wire rsq_has0 = rsq_out[EL_TCP_RSQ_W-1];
  wire rsq_has1 = rsq_out[EL_TCP_RSQ_W-2];
  wire rsq_on1 = rsq_second || !rsq_has0;
  wire rsq_pop = rsq_out_valid && rsm_ready && (rsq_on1 || !rsq_has1);
  el_fifo_sram #(
      .WIDTH(EL_TCP_RSQ_W + 1),
      .DEPTH(EL_TCP_COMMANDS)
  ) u_rsq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push && need_rs),
      .in_ready (rsq_in_ready),
      .in_data  ({rec_shared, c0_valid, c1_valid, c0_op, command_pkt, rec_flow, slot, c0_seq}),
      .out_valid(rsq_out_valid),
      .out_ready(rsq_pop),
      .out_data (rsq_entry),
      .count    (rsq_count)
  );
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsq_second <= 1'b0;
    end else if (rsq_pop) begin
      rsq_second <= 1'b0;
    end else if (rsq_out_valid && rsm_ready && !rsq_on1) begin
      rsq_second <= 1'b1;
    end
  end

  wire [EL_PKT_W-1:0] rsq_pkt = rsq_out[EL_FLOW_W+EL_SLOT_W+32+:EL_PKT_W];
  reg  [EL_PKT_W-1:0] rsq_other_pkt;
  always @* begin
    rsq_other_pkt = rsq_pkt;
    rsq_other_pkt[EL_PKT_DIR_LSB] = !rsq_pkt[EL_PKT_DIR_LSB];
  end
  assign rsm_valid = rsq_out_valid;
  assign rsm_op    = rsq_on1 ? EL_RSOP_FREE : rsq_out[EL_TCP_RSQ_W-3-:EL_RSOP_W];
  assign rsm_pkt   = rsq_on1 ? rsq_other_pkt : rsq_pkt;
  assign rsm_flow  = rsq_out[EL_SLOT_W+32+:EL_FLOW_W];
  assign rsm_slot  = rsq_out[32+:EL_SLOT_W];
  assign rsm_seq   = rsq_out[0+:32];

  // context writes then operations, in order
  wire [EL_TCP_FCQ_W-1:0] fcq_in = fcq_push_record ?
      {ctx_write, op0_valid, op1_valid, rec_flow, ctx_mask, ctx_new, op0, op1} :
      {1'b0, 1'b1, 1'b0, unpark_flow, {EL_CTX_MASK_W{1'b0}}, {EL_CTX_W{1'b0}}, EL_FCOP_UNPARK,
       EL_FCOP_UNPARK};
  wire [EL_TCP_FCQ_W-1:0] fcq_out;
  wire fcq_out_valid;
  wire [EL_TCP_QUEUE_CNT_W-1:0] fcq_count;
  reg [1:0] fcq_phase;
  wire fcq_has_ctx = fcq_out[EL_TCP_FCQ_W-1];
  wire fcq_has_op0 = fcq_out[EL_TCP_FCQ_W-2];
  wire fcq_has_op1 = fcq_out[EL_TCP_FCQ_W-3];
  wire fcq_at_ctx = (fcq_phase == 2'd0) && fcq_has_ctx;
  wire fcq_at_op0 = !fcq_at_ctx && (fcq_phase != 2'd2) && fcq_has_op0;
  wire fcq_at_op1 = !fcq_at_ctx && !fcq_at_op0 && fcq_has_op1;
  wire fcq_ctx_done = fcq_at_ctx && fc_ctx_ready;
  wire fcq_op_done = (fcq_at_op0 || fcq_at_op1) && fc_op_ready;
  wire fcq_pop = fcq_out_valid && ((fcq_ctx_done && !fcq_has_op0 && !fcq_has_op1) ||
      (fcq_op_done && (fcq_at_op1 || !fcq_has_op1)));
  el_fifo #(
      .WIDTH(EL_TCP_FCQ_W),
      .DEPTH(EL_TCP_QUEUE)
  ) u_fcq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fcq_push_record || (unpark_valid && unpark_ready)),
      .in_ready (fcq_in_ready),
      .in_data  (fcq_in),
      .out_valid(fcq_out_valid),
      .out_ready(fcq_pop),
      .out_data (fcq_out),
      .count    (fcq_count)
  );
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fcq_phase <= 2'd0;
    end else if (fcq_pop) begin
      fcq_phase <= 2'd0;
    end else if (fcq_out_valid && fcq_ctx_done) begin
      fcq_phase <= 2'd1;
    end else if (fcq_out_valid && fcq_op_done && fcq_at_op0) begin
      fcq_phase <= 2'd2;
    end
  end
  assign fc_ctx_valid = fcq_out_valid && fcq_at_ctx;
  assign fc_ctx_flow  = fcq_out[EL_TCP_FCQ_W-4-:EL_FLOW_W];
  assign fc_ctx_mask  = fcq_out[2*EL_FCOP_W+EL_CTX_W+:EL_CTX_MASK_W];
  assign fc_ctx_data  = fcq_out[2*EL_FCOP_W+:EL_CTX_W];
  assign fc_op_valid  = fcq_out_valid && (fcq_at_op0 || fcq_at_op1);
  assign fc_op        = fcq_at_op0 ? fcq_out[EL_FCOP_W+:EL_FCOP_W] : fcq_out[0+:EL_FCOP_W];
  assign fc_op_flow   = fc_ctx_flow;

  // events
  wire [EL_TCP_QUEUE_CNT_W-1:0] evq_count;
  el_fifo #(
      .WIDTH(EL_EVENT_W),
      .DEPTH(EL_TCP_QUEUE)
  ) u_evq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push && ev_valid),
      .in_ready (evq_in_ready),
      .in_data  (event_record),
      .out_valid(evq_valid),
      .out_ready(evq_ready),
      .out_data (evq_event),
      .count    (evq_count)
  );

  // Shared entries in use
  reg [EL_TCP_COMMANDS_W-1:0] shared_count;
  wire shared_push = push && need_rs && rec_shared;
  wire shared_pop = rsq_pop && rsq_out_shared;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_count <= {EL_TCP_COMMANDS_W{1'b0}};
    end else begin
      shared_count <= shared_count + {{(EL_TCP_COMMANDS_W - 1) {1'b0}}, shared_push} -
          {{(EL_TCP_COMMANDS_W - 1) {1'b0}}, shared_pop};
    end
  end

  assign commands_queued = shared_count;

  // Holds and compares queued, which only engine 0 of el_rsm runs
  reg [EL_TCP_COMMANDS_W-1:0] hold_count;
  wire hold_push = push && need_rs && c0_valid &&
      ((c0_op == EL_RSOP_HOLD) || ((c0_op == EL_RSOP_RELEASE) && c0_compare));
  wire [EL_RSOP_W-1:0] rsq_op0 = rsq_out[EL_TCP_RSQ_W-3-:EL_RSOP_W];
  wire hold_pop = rsq_pop && rsq_has0 && ((rsq_op0 == EL_RSOP_HOLD) ||
      ((rsq_op0 == EL_RSOP_RELEASE) && rsq_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_COMPARE]));
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count <= {EL_TCP_COMMANDS_W{1'b0}};
    end else begin
      hold_count <= hold_count + {{(EL_TCP_COMMANDS_W - 1) {1'b0}}, hold_push} -
          {{(EL_TCP_COMMANDS_W - 1) {1'b0}}, hold_pop};
    end
  end

  assign holds_queued = hold_count != {EL_TCP_COMMANDS_W{1'b0}};
  assign empty = (pbq_count == {EL_TCP_QUEUE_CNT_W{1'b0}}) && (dsq_count == {EL_TCP_QUEUE_CNT_W{1'b0}}) &&
      (rsq_count == {EL_TCP_COMMANDS_W{1'b0}}) && (fcq_count == {EL_TCP_QUEUE_CNT_W{1'b0}}) &&
      (evq_count == {EL_TCP_QUEUE_CNT_W{1'b0}});

endmodule
