// ============================================================================
// el_tcp.v : TCP sequence tracking
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_tcp_defs.vh"

module el_tcp (
    input wire clk,
    input wire rst_n,

    // records from the flow cache
    input  wire                 fc_valid,
    output wire                 fc_ready,
    input  wire [ EL_PKT_W-1:0] fc_pkt,
    input  wire [EL_FLOW_W-1:0] fc_flow,
    input  wire [ EL_CTX_W-1:0] fc_ctx,
    input  wire [ EL_LKS_W-1:0] fc_status,

    // re-injected, refused and compare records from el_rsm, through el_fcache
    input  wire                 fc_rsm_valid,
    output wire                 fc_rsm_ready,
    input  wire [ EL_PKT_W-1:0] fc_rsm_pkt,
    input  wire [EL_FLOW_W-1:0] fc_rsm_flow,
    input  wire [ EL_CTX_W-1:0] fc_rsm_ctx,

    // context writes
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
    output wire                    pbuf_dir,
    output wire [   EL_RETX_W-1:0] pbuf_retx,
    output wire                    pbuf_evasion,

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
    output wire                 rsm_holds_queued,

    // events
    output wire                  evq_valid,
    input  wire                  evq_ready,
    output wire [EL_EVENT_W-1:0] evq_event,

    // drop records and verdicts of el_act, observed
    input wire                   act_ctx_valid,
    input wire                   act_ctx_ready,
    input wire [  EL_FLOW_W-1:0] act_ctx_flow,
    input wire [ EL_EPOCH_W-1:0] act_ctx_epoch,
    // only the action byte and the DROPSEQ words are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   EL_CTX_W-1:0] act_ctx_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                   act_verdict_valid,
    input wire                   act_verdict_ready,
    input wire [EL_PKT_ID_W-1:0] act_verdict_pkt,

    // configuration
    input wire                 cfg_table_full_drop,
    input wire [          1:0] cfg_untracked,
    input wire                 cfg_hold_drop,
    input wire                 cfg_evasion_fwd,
    input wire [         31:0] cfg_hold_window,
    // The hold age is measured by the timer source; its pseudo-packet is re-checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [EL_TIME_W-1:0] cfg_hold_timeout,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [EL_TIME_W-1:0] cfg_idle_timeout,
    input wire [EL_TIME_W-1:0] now,
    input wire [ EL_GEN_W-1:0] cur_gen,

    // generation use and counters
    output wire                gen_inc_valid,
    output wire [EL_GEN_W-1:0] gen_inc_gen,
    output wire                gen_dec_valid,
    output wire [EL_GEN_W-1:0] gen_dec_gen,
    output wire [         1:0] gen_queued,
    output wire [         6:0] cnt_inc,
    output wire                idle
);

  // ==========================================================================
  // Context view conversion and merge
  // ==========================================================================
  // DFA states and their tags belong to el_disp and are not part of the view.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [EL_TCPV_W-1:0] ctx_to_view;
    input [EL_CTX_W-1:0] ctx;
    begin
      ctx_to_view = {EL_TCPV_W{1'b0}};
      ctx_to_view[EL_TCPV_NEXT_LSB+:32] = ctx[EL_CTX_NEXT0_LSB+:32];
      ctx_to_view[EL_TCPV_BASE_LSB+:32] = ctx[EL_CTX_BASE0_LSB+:32];
      ctx_to_view[EL_TCPV_LOW_LSB+:32] = ctx[EL_CTX_LOWSEQ0_LSB+:32];
      ctx_to_view[EL_TCPV_DROP_LSB+:32] = ctx[EL_CTX_DROPSEQ0_LSB+:32];
      ctx_to_view[EL_TCPV_TCP_LSB+:8] = ctx[EL_CTX_TCP0_LSB+:8];
      ctx_to_view[EL_TCPV_DIR_W+EL_TCPV_NEXT_LSB+:32] = ctx[EL_CTX_NEXT1_LSB+:32];
      ctx_to_view[EL_TCPV_DIR_W+EL_TCPV_BASE_LSB+:32] = ctx[EL_CTX_BASE1_LSB+:32];
      ctx_to_view[EL_TCPV_DIR_W+EL_TCPV_LOW_LSB+:32] = ctx[EL_CTX_LOWSEQ1_LSB+:32];
      ctx_to_view[EL_TCPV_DIR_W+EL_TCPV_DROP_LSB+:32] = ctx[EL_CTX_DROPSEQ1_LSB+:32];
      ctx_to_view[EL_TCPV_DIR_W+EL_TCPV_TCP_LSB+:8] = ctx[EL_CTX_TCP1_LSB+:8];
      ctx_to_view[EL_TCPV_FLAGS_LSB+:8] = ctx[EL_CTX_FLAGS_LSB+:8];
      ctx_to_view[EL_TCPV_ACT_LSB+:8] = ctx[EL_CTX_ACT_LSB+:8];
      ctx_to_view[EL_TCPV_GEN_LSB+:8] = ctx[EL_CTX_GEN_LSB+:8];
      ctx_to_view[EL_TCPV_EPOCH_LSB+:8] = ctx[EL_CTX_EPOCH_LSB+:8];
      ctx_to_view[EL_TCPV_SEEN_LSB+:32] = ctx[EL_CTX_SEEN_LSB+:32];
      ctx_to_view[EL_TCPV_SLOT_LSB+:32] = ctx[EL_CTX_SLOT_LSB+:32];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Own fields from the newer view; action bits, slot and foreign drop marks
  // from the delivered context, which el_act writes through its own port.
  // Action bits delivered from an older connection epoch are not taken,
  // because the SYN of the newer view has cleared them. A delivered
  // direction with a rule drop holds the earliest mark that reached the
  // context, which el_fcache keeps, so its DROPSEQ replaces an own mark.
  function automatic from_rsm;
    input [EL_PTYPE_W-1:0] ptype;
    begin
      from_rsm = (ptype == EL_PTYPE_REINJECT) || (ptype == EL_PTYPE_HOLD_NAK);
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [EL_TCPV_W-1:0] merge_view;
    input [EL_TCPV_W-1:0] newer;
    input [EL_TCPV_W-1:0] delivered;
    reg same_epoch;
    begin
      merge_view = newer;
      same_epoch = (newer[EL_TCPV_EPOCH_LSB+:8] == delivered[EL_TCPV_EPOCH_LSB+:8]);
      if (same_epoch) begin
        merge_view[EL_TCPV_ACT_LSB+:8] = newer[EL_TCPV_ACT_LSB+:8] | delivered[EL_TCPV_ACT_LSB+:8];
      end
      merge_view[EL_TCPV_SLOT_LSB+:32] = delivered[EL_TCPV_SLOT_LSB+:32];
      if (!newer[EL_TCPV_TCP_LSB+EL_TCPS_DROPV] ||
          (same_epoch && delivered[EL_TCPV_ACT_LSB+EL_TCP_CTXA_DROPV0])) begin
        merge_view[EL_TCPV_DROP_LSB+:32] = delivered[EL_TCPV_DROP_LSB+:32];
      end
      if (!newer[EL_TCPV_DIR_W+EL_TCPV_TCP_LSB+EL_TCPS_DROPV] ||
          (same_epoch && delivered[EL_TCPV_ACT_LSB+EL_TCP_CTXA_DROPV1])) begin
        merge_view[EL_TCPV_DIR_W+EL_TCPV_DROP_LSB+:32] =
            delivered[EL_TCPV_DIR_W+EL_TCPV_DROP_LSB+:32];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Rule drops of one flow seen while its record is in the stages: the
  // earliest DROPSEQ of each direction, and the newest epoch.
  function automatic [EL_TCP_MARK_W-1:0] mark_join;
    input [EL_TCP_MARK_W-1:0] mark;
    input add;
    input [EL_TCP_MARK_W-1:0] record;
    // only the signs of the distances are used
    /* verilator lint_off UNUSEDSIGNAL */
    reg [31:0] distance0;
    reg [31:0] distance1;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      mark_join = mark;
      distance0 = record[EL_TCP_MARK_SEQ0_LSB+:32] - mark[EL_TCP_MARK_SEQ0_LSB+:32];
      distance1 = record[EL_TCP_MARK_SEQ1_LSB+:32] - mark[EL_TCP_MARK_SEQ1_LSB+:32];
      if (add) begin
        if (!(mark[EL_TCP_MARK_VALID0] || mark[EL_TCP_MARK_VALID1]) ||
            (mark[EL_TCP_MARK_EPOCH_LSB+:EL_EPOCH_W] != record[EL_TCP_MARK_EPOCH_LSB+:EL_EPOCH_W])) begin
          mark_join = record;
        end else begin
          mark_join[EL_TCP_MARK_BLOCKED] = mark[EL_TCP_MARK_BLOCKED] || record[EL_TCP_MARK_BLOCKED];
          if (record[EL_TCP_MARK_VALID0] && (!mark[EL_TCP_MARK_VALID0] || distance0[31])) begin
            mark_join[EL_TCP_MARK_VALID0] = 1'b1;
            mark_join[EL_TCP_MARK_SEQ0_LSB+:32] = record[EL_TCP_MARK_SEQ0_LSB+:32];
          end
          if (record[EL_TCP_MARK_VALID1] && (!mark[EL_TCP_MARK_VALID1] || distance1[31])) begin
            mark_join[EL_TCP_MARK_VALID1] = 1'b1;
            mark_join[EL_TCP_MARK_SEQ1_LSB+:32] = record[EL_TCP_MARK_SEQ1_LSB+:32];
          end
        end
      end
    end
  endfunction

  // ==========================================================================
  // Rule drops seen on el_act's context port
  // ==========================================================================
  // A granted drop record reaches the bank word two cycles later, and a
  // record that el_tcp takes in that time misses it. The records of the last
  // two cycles are therefore kept and added to the record taken.
  wire act_drop_dir0 = act_ctx_data[EL_CTX_ACT_LSB+EL_CTXA_DROPV0];
  wire act_drop_dir1 = act_ctx_data[EL_CTX_ACT_LSB+EL_CTXA_DROPV1];
  reg drop_valid_s1;
  reg drop_valid_s2;
  reg [EL_FLOW_W-1:0] drop_flow_s1;
  reg [EL_FLOW_W-1:0] drop_flow_s2;
  reg [EL_TCP_MARK_W-1:0] drop_mark_s1;
  reg [EL_TCP_MARK_W-1:0] drop_mark_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_s1 <= 1'b0;
      drop_valid_s2 <= 1'b0;
    end else begin
      drop_valid_s1 <= act_ctx_valid && act_ctx_ready;
      drop_valid_s2 <= drop_valid_s1;
    end
  end

  always @(posedge clk) begin
    drop_flow_s1 <= act_ctx_flow;
    drop_mark_s1 <= {
      act_ctx_epoch,
      act_ctx_data[EL_CTX_ACT_LSB+EL_CTXA_BLOCKED],
      act_ctx_data[EL_CTX_DROPSEQ1_LSB+:32],
      act_drop_dir1,
      act_ctx_data[EL_CTX_DROPSEQ0_LSB+:32],
      act_drop_dir0
    };
    drop_flow_s2 <= drop_flow_s1;
    drop_mark_s2 <= drop_mark_s1;
  end

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================
  // input stage
  reg in_valid;
  reg [EL_PKT_W-1:0] in_pkt;
  reg [EL_FLOW_W-1:0] in_flow;
  reg [EL_LKS_W-1:0] in_status;
  reg [EL_CTX_W-1:0] in_ctx;
  reg in_side;
  reg in_waited;
  reg [EL_TCP_MARK_W-1:0] in_mark;

  // classify stage
  reg cl_valid;
  reg [EL_PKT_W-1:0] cl_pkt;
  reg [EL_FLOW_W-1:0] cl_flow;
  reg [EL_LKS_W-1:0] cl_status;
  reg cl_error;
  reg cl_side;
  reg cl_waited;
  reg [EL_TCP_MARK_W-1:0] cl_mark;
  reg cl_dp_same;
  reg [EL_TCPV_W-1:0] cl_view;
  reg [31:0] cl_ds;
  reg [31:0] cl_dend;
  reg [31:0] cl_fe;

  // dispatch stage
  reg dp_valid;
  reg [EL_PKT_W-1:0] dp_pkt;
  reg [EL_FLOW_W-1:0] dp_flow;
  reg [EL_LKS_W-1:0] dp_status;
  reg [EL_TCPV_W-1:0] dp_view;
  reg [EL_TCPV_W-1:0] dp_old_view;
  reg [EL_OFF_W-1:0] dp_ds;
  reg [31:0] dp_dend;
  reg [31:0] dp_fe;
  reg dp_divert;
  reg dp_wait;
  reg [EL_TCP_MARK_W-1:0] dp_mark;
  reg dp_has_view;
  reg dp_park_touch;
  reg dp_park_alloc;
  reg dp_park_tail_set;
  reg dp_park_drain;
  reg dp_last;
  reg dp_pb_valid;
  reg dp_pb_tracked;
  reg dp_pb_vd_valid;
  reg [EL_VERDICT_W-1:0] dp_pb_verdict;
  reg [EL_RETX_W-1:0] dp_pb_retx;
  reg dp_pb_evasion;
  reg dp_r0_valid;
  reg [31:0] dp_r0_start;
  reg [EL_LEN_W-1:0] dp_r0_end;
  reg dp_r0_restart;
  reg dp_r0_last;
  reg dp_r0_connect;
  reg dp_r1_valid;
  reg [31:0] dp_r1_start;
  reg [EL_LEN_W-1:0] dp_r1_end;
  reg dp_r1_last;
  reg [EL_PKT_ID_W-1:0] dp_r1_pkt;
  reg [EL_OFF_W-1:0] dp_r1_poff;
  reg [EL_OFF_W-1:0] dp_r1_ds;
  reg dp_c0_valid;
  reg [EL_RSOP_W-1:0] dp_c0_op;
  reg [31:0] dp_c0_seq;
  reg dp_c0_dir;
  reg dp_c0_compare;
  reg dp_c1_valid;
  reg dp_op0_valid;
  reg [EL_FCOP_W-1:0] dp_op0;
  reg dp_op1_valid;
  reg [EL_FCOP_W-1:0] dp_op1;
  reg dp_ev_valid;
  reg [7:0] dp_ev_type;
  reg dp_ev_dropped;
  reg [31:0] dp_ev_offset;
  reg [6:0] dp_cnt;
  reg dp_gen_inc;
  reg dp_gen_dec;
  reg [EL_GEN_W-1:0] dp_gen_dec_gen;

  reg [EL_TIME_W-1:0] idle_limit;

  // ==========================================================================
  // Stage control
  // ==========================================================================
  wire out_room;
  wire side_room;
  wire side_valid;
  wire [EL_FLOW_W-1:0] side_flow;
  wire [EL_PKT_W-1:0] side_pkt;
  wire [EL_LKS_W-1:0] side_status;
  wire side_waited;

  // A waiting record is dispatched like a live one and also enters the lane
  wire dp_lane_push = dp_divert || dp_wait;
  wire dispatch = dp_valid && out_room && (!dp_lane_push || side_room);
  wire dp_live = dispatch && !dp_divert;
  wire dp_advance = !dp_valid || dispatch;
  wire hazard = dp_valid && cl_valid && dp_park_touch && cl_dp_same;
  wire cl_move = cl_valid && dp_advance && !hazard;
  wire in_move = in_valid && (!cl_valid || cl_move);
  wire in_load = !in_valid || in_move;

  // A record from el_fcache enters only while the side lane has an entry for
  // it and for every packet, timer and side-lane record in the stages. A
  // diverted record then always finds room, so the dispatch stage never
  // waits for the lane and the re-injected records that end the parks keep
  // entering, however many records el_fcache decided before a PARK.
  wire [EL_TCP_SIDE_W:0] lane_count;
  wire in_lane = in_valid && !from_rsm(in_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W]);
  wire cl_lane = cl_valid && !from_rsm(cl_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W]);
  wire dp_lane = dp_valid && !from_rsm(dp_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W]);
  wire [EL_TCP_SIDE_W+1:0] lane_claim = {1'b0, lane_count} +
      {{(EL_TCP_SIDE_W + 1) {1'b0}}, in_lane} + {{(EL_TCP_SIDE_W + 1) {1'b0}}, cl_lane} +
      {{(EL_TCP_SIDE_W + 1) {1'b0}}, dp_lane};
  wire lane_admit = lane_claim < EL_TCP_SIDE[EL_TCP_SIDE_W+1:0];

  // A packet, timer or side-lane record enters only while the shared entries
  // of the el_rsm command queue have room for one command entry of every
  // record in the stages, itself included. The dispatch stage then never
  // waits for that queue, which drains only while el_rsm is idle, and
  // records from el_rsm always move on.
  wire [EL_TCP_COMMANDS_W-1:0] commands_queued;
  wire [EL_TCP_COMMANDS_W:0] command_claim = {1'b0, commands_queued} +
      {{EL_TCP_COMMANDS_W{1'b0}}, in_valid} + {{EL_TCP_COMMANDS_W{1'b0}}, cl_valid} +
      {{EL_TCP_COMMANDS_W{1'b0}}, dp_valid};
  wire admit = command_claim < EL_TCP_SHARED[EL_TCP_COMMANDS_W:0];

  // A packet or timer record that may start a park enters only while the
  // park table has a free entry for it beside the entries claimed by such
  // records in the stages. A record that needs an entry then always finds
  // one and never waits in the stages, which records from el_rsm must pass
  // to end the parks that hold the table. Such a record, and one of a flow
  // that holds an entry, also enters only while fewer than EL_TCP_DIVERTS
  // entries divert records, claims included, which bounds the side lane and
  // the views pinned in the history.
  wire [EL_TCP_PARK_W:0] park_free;
  wire [EL_TCP_PARK_W:0] divert_count;
  wire fc_parked;
  wire check_hit;
  wire [7:0] check_held;
  wire [63:0] check_next;
  reg in_claim;
  reg cl_claim;
  reg dp_claim;

  wire [EL_PTYPE_W-1:0] fc_ptype = fc_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W];
  wire fc_dir = fc_pkt[EL_PKT_DIR_LSB];
  wire [3:0] fc_held = fc_dir ? fc_ctx[EL_CTX_TCP1_LSB+EL_TCPS_HELD_LSB+:4] :
      fc_ctx[EL_CTX_TCP0_LSB+EL_TCPS_HELD_LSB+:4];
  wire [3:0] fc_hist_held = fc_dir ? check_held[7:4] : check_held[3:0];
  wire fc_in_stages = (in_valid && (in_flow == fc_flow)) || (cl_valid && (cl_flow == fc_flow)) ||
      (dp_valid && (dp_flow == fc_flow));
  // A segment that starts before N may be a partial retransmission that
  // waits for verdicts in a park entry. N is taken from the delivered
  // context and from the newest view in the history, and a record in the
  // stages is counted above.
  wire [31:0] fc_next = fc_dir ? fc_ctx[EL_CTX_NEXT1_LSB+:32] : fc_ctx[EL_CTX_NEXT0_LSB+:32];
  wire [31:0] fc_hist_next = fc_dir ? check_next[63:32] : check_next[31:0];
  // only the signs of the distances are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] fc_behind = fc_pkt[EL_PKT_SEQ_LSB+:32] - fc_next;
  wire [31:0] fc_hist_behind = fc_pkt[EL_PKT_SEQ_LSB+:32] - fc_hist_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fc_may_wait = fc_behind[31] || (check_hit && fc_hist_behind[31]);
  wire fc_held_any = (fc_held != 4'd0) || (check_hit && (fc_hist_held != 4'd0)) || fc_in_stages ||
      fc_may_wait;
  wire fc_may_park = ((fc_ptype == EL_PTYPE_PKT) && (fc_status == EL_LKS_HIT) &&
      !fc_pkt[EL_PKT_UDP_LSB] && fc_held_any) || ((fc_ptype == EL_PTYPE_HOLD_TMO) && !cfg_hold_drop);
  wire [EL_TCP_PARK_W:0] park_claims = {{EL_TCP_PARK_W{1'b0}}, in_claim} +
      {{EL_TCP_PARK_W{1'b0}}, cl_claim} + {{EL_TCP_PARK_W{1'b0}}, dp_claim};
  wire [EL_TCP_PARK_W+1:0] divert_claims = {1'b0, divert_count} + {1'b0, park_claims};
  wire park_admit = (!fc_may_park || (park_free > park_claims)) &&
      (!(fc_may_park || fc_parked) || (divert_claims < EL_TCP_DIVERTS[EL_TCP_PARK_W+1:0]));

  // input priority: side lane, records from el_rsm, new records
  wire side_go = side_valid && admit;
  wire fc_go = fc_valid && !side_valid && !fc_rsm_valid && lane_admit && admit && park_admit;
  wire side_take = in_load && side_go;
  assign fc_rsm_ready = in_load && !side_go;
  assign fc_ready = in_load && !side_valid && !fc_rsm_valid && lane_admit && admit && park_admit;

  // ==========================================================================
  // Input stage
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_claim <= 1'b0;
    end else if (in_load) begin
      in_valid <= side_go || fc_rsm_valid || fc_go;
      in_claim <= fc_go && fc_may_park;
    end
  end

  always @(posedge clk) begin
    if (in_load) begin
      if (side_go) begin
        in_pkt    <= side_pkt;
        in_flow   <= side_flow;
        in_status <= side_status;
        in_ctx    <= {EL_CTX_W{1'b0}};
      end else if (fc_rsm_valid) begin
        in_pkt    <= fc_rsm_pkt;
        in_flow   <= fc_rsm_flow;
        in_status <= EL_LKS_HIT;
        in_ctx    <= fc_rsm_ctx;
      end else begin
        in_pkt    <= fc_pkt;
        in_flow   <= fc_flow;
        in_status <= fc_status;
        in_ctx    <= fc_ctx;
      end
      in_side <= side_go;
    end
  end

  // Drops the delivered context may miss: the last two cycles for a record
  // from el_fcache, none for a side-lane record, which reads the history.
  wire [EL_FLOW_W-1:0] load_flow = fc_rsm_valid ? fc_rsm_flow : fc_flow;
  wire [EL_TCP_MARK_W-1:0] load_mark = mark_join(
      mark_join(
          {EL_TCP_MARK_W{1'b0}}, drop_valid_s2 && (drop_flow_s2 == load_flow), drop_mark_s2
      ),
      drop_valid_s1 && (drop_flow_s1 == load_flow),
      drop_mark_s1
  );
  wire [EL_TCP_MARK_W-1:0] in_mark_now = mark_join(
      in_mark, drop_valid_s1 && (drop_flow_s1 == in_flow), drop_mark_s1
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_waited <= 1'b0;
      in_mark   <= {EL_TCP_MARK_W{1'b0}};
    end else if (in_load) begin
      in_waited <= side_go && side_waited;
      in_mark   <= side_go ? {EL_TCP_MARK_W{1'b0}} : load_mark;
    end else if (in_valid) begin
      in_mark <= in_mark_now;
    end
  end

  // ==========================================================================
  // Context merge
  // ==========================================================================
  wire hist_hit;
  wire [EL_TCPV_W-1:0] hist_view;
  wire [EL_TCPV_W-1:0] in_fc_view = ctx_to_view(in_ctx);
  wire in_new = (in_status == EL_LKS_NEW);
  wire dp_forward_ok = dp_valid && dp_has_view && !dp_divert;
  wire in_from_dp = dp_forward_ok && (dp_flow == in_flow) && !in_new &&
      (in_side || dp_view[EL_TCPV_SLOT_LSB+:32] == in_fc_view[EL_TCPV_SLOT_LSB+:32]);
  wire in_from_hist = hist_hit && !in_new &&
      (in_side || hist_view[EL_TCPV_SLOT_LSB+:32] == in_fc_view[EL_TCPV_SLOT_LSB+:32]);
  wire [EL_TCPV_W-1:0] in_source = in_from_dp ? dp_view : hist_view;
  wire [EL_TCPV_W-1:0] in_view = (in_from_dp || in_from_hist) ? merge_view(
      in_source, in_side ? in_source : in_fc_view
  ) : in_fc_view;

  // Own mark against a delivered rule drop
  // A rule drop that landed while an own mark of the history view was still
  // on its way to the context can be the later one. The earlier of the two
  // is kept. The serial compare is split: 16-bit halves here, joined in the
  // classify stage, because a 32-bit compare after the history select does
  // not fit in the cycle.
  wire in_hist_only = in_from_hist && !in_from_dp && !in_side &&
      (hist_view[EL_TCPV_EPOCH_LSB+:8] == in_fc_view[EL_TCPV_EPOCH_LSB+:8]);
  reg [1:0] in_mark_pick;
  reg [1:0] in_mark_borrow;
  reg [1:0] in_mark_sign;
  reg [1:0] in_mark_equal;
  reg [1:0] in_mark_half;
  reg [63:0] in_mark_own;
  integer mark_dir;
  always @* begin
    for (mark_dir = 0; mark_dir < 2; mark_dir = mark_dir + 1) begin : mark_halves
      reg [31:0] own_seq;
      reg [31:0] rule_seq;
      // only the sign of the high difference is used
      /* verilator lint_off UNUSEDSIGNAL */
      reg [15:0] high_diff;
      /* verilator lint_on UNUSEDSIGNAL */
      own_seq = hist_view[mark_dir*EL_TCPV_DIR_W+EL_TCPV_DROP_LSB+:32];
      rule_seq = in_fc_view[mark_dir*EL_TCPV_DIR_W+EL_TCPV_DROP_LSB+:32];
      high_diff = own_seq[31:16] - rule_seq[31:16];
      in_mark_pick[mark_dir] = in_hist_only &&
          hist_view[mark_dir*EL_TCPV_DIR_W+EL_TCPV_TCP_LSB+EL_TCPS_DROPV] &&
          in_fc_view[EL_TCPV_ACT_LSB+EL_TCP_CTXA_DROPV0+mark_dir];
      in_mark_borrow[mark_dir] = (own_seq[15:0] < rule_seq[15:0]);
      in_mark_sign[mark_dir] = high_diff[15];
      in_mark_equal[mark_dir] = (own_seq[31:16] == rule_seq[31:16]);
      in_mark_half[mark_dir] = (own_seq[31:16] == {~rule_seq[31], rule_seq[30:16]});
      in_mark_own[mark_dir*32+:32] = own_seq;
    end
  end

  wire [7:0] in_flags = in_pkt[EL_PKT_FLAGS_LSB+:8];
  wire [31:0] in_seq = in_pkt[EL_PKT_SEQ_LSB+:32];
  wire [EL_LEN_W-1:0] in_plen = in_pkt[EL_PKT_PLEN_LSB+:EL_LEN_W];
  wire [31:0] in_syn = {31'd0, in_flags[EL_TCPF_SYN]};
  wire [31:0] in_data_length = {{(32 - EL_LEN_W) {1'b0}}, in_plen} + in_syn;
  wire [31:0] in_full_length = in_data_length + {31'd0, in_flags[EL_TCPF_FIN]};

  wire [EL_TCP_PARKS-1:0] pin_valid;
  wire [EL_TCP_PARKS*EL_FLOW_W-1:0] park_flow;
  wire hist_write;
  wire [EL_TCPV_W-1:0] hist_write_view;

  el_tcp_hist u_hist (
      .clk        (clk),
      .rst_n      (rst_n),
      .look_flow  (in_flow),
      .look_hit   (hist_hit),
      .look_view  (hist_view),
      .check_flow (fc_flow),
      .check_hit  (check_hit),
      .check_held (check_held),
      .check_next (check_next),
      .write_valid(hist_write),
      .write_flow (dp_flow),
      .write_view (hist_write_view),
      .drop_valid (drop_valid_s1),
      .drop_flow  (drop_flow_s1),
      .drop_mark  (drop_mark_s1),
      .pin_valid  (pin_valid),
      .pin_flow   (park_flow)
  );

  // ==========================================================================
  // Classify stage
  // ==========================================================================
  reg [1:0] cl_mark_pick;
  reg [1:0] cl_mark_borrow;
  reg [1:0] cl_mark_sign;
  reg [1:0] cl_mark_equal;
  reg [1:0] cl_mark_half;
  reg [63:0] cl_mark_own;

  // a borrow from the low half turns a high difference of 0 negative and
  // one of 0x8000 positive
  wire [1:0] cl_own_before = (cl_mark_borrow & (cl_mark_equal | (cl_mark_sign & ~cl_mark_half))) |
      (~cl_mark_borrow & cl_mark_sign);
  wire [1:0] cl_take_own = cl_mark_pick & cl_own_before;
  reg [EL_TCPV_W-1:0] cl_view_marked;
  always @* begin
    cl_view_marked = cl_view;
    if (cl_take_own[0]) cl_view_marked[EL_TCPV_DROP_LSB+:32] = cl_mark_own[0+:32];
    if (cl_take_own[1]) cl_view_marked[EL_TCPV_DIR_W+EL_TCPV_DROP_LSB+:32] = cl_mark_own[32+:32];
  end

  wire cl_from_dp = dp_forward_ok && cl_dp_same && (cl_status != EL_LKS_NEW);
  wire [EL_TCPV_W-1:0] cl_view_now = cl_from_dp ? merge_view(dp_view, cl_view_marked) :
      cl_view_marked;

  // The flow compare between the classify and dispatch stages is made a
  // cycle ahead, against the record that each stage holds after the edge, so
  // that the bypass select does not wait for it.
  wire in_same_cl = (in_flow == cl_flow);
  wire in_same_dp = (in_flow == dp_flow);

  wire [EL_TCP_MARK_W-1:0] cl_mark_now = mark_join(
      cl_mark, drop_valid_s1 && (drop_flow_s1 == cl_flow), drop_mark_s1
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_valid     <= 1'b0;
      cl_claim     <= 1'b0;
      cl_dp_same   <= 1'b0;
      cl_mark_pick <= 2'b00;
      cl_waited    <= 1'b0;
      cl_mark      <= {EL_TCP_MARK_W{1'b0}};
    end else if (in_move) begin
      cl_valid     <= 1'b1;
      cl_claim     <= in_claim;
      cl_dp_same   <= dp_advance ? in_same_cl : in_same_dp;
      cl_mark_pick <= in_mark_pick;
      cl_waited    <= in_waited;
      cl_mark      <= in_mark_now;
    end else if (cl_move) begin
      cl_valid     <= 1'b0;
      cl_claim     <= 1'b0;
      cl_mark_pick <= 2'b00;
    end else if (cl_valid) begin
      // the held view already carries the earlier mark
      cl_mark_pick <= 2'b00;
      cl_mark      <= cl_mark_now;
    end
  end


  always @(posedge clk) begin
    if (in_move) begin
      cl_pkt    <= in_pkt;
      cl_flow   <= in_flow;
      cl_status <= in_status;
      cl_error  <= (in_status == EL_LKS_FULL) && (in_flow == EL_FTQ_FULL_ERROR[EL_FLOW_W-1:0]);
      cl_side   <= in_side;
      cl_view   <= in_view;
      cl_ds     <= in_seq + in_syn;
      cl_dend   <= in_seq + in_data_length;
      cl_fe     <= in_seq + in_full_length;
      cl_mark_borrow <= in_mark_borrow;
      cl_mark_sign   <= in_mark_sign;
      cl_mark_equal  <= in_mark_equal;
      cl_mark_half   <= in_mark_half;
      cl_mark_own    <= in_mark_own;
    end else if (cl_valid) begin
      cl_view <= cl_view_now;
    end
  end

  // park table lookup
  wire [             1:0] park_state;
  wire                    park_tail_valid;
  wire [ EL_PKT_ID_W-1:0] park_tail_pkt;
  wire [    EL_OFF_W-1:0] park_tail_poff;
  wire [    EL_OFF_W-1:0] park_tail_ds;
  wire [            31:0] park_tail_dend;
  wire [            31:0] park_tail_fe;
  wire                    park_tail_fin;

  // decision
  wire                    class_divert;
  wire                    class_has_view;
  wire                    class_park_touch;
  wire [   EL_TCPV_W-1:0] class_view;
  wire                    class_pb_valid;
  wire                    class_pb_tracked;
  wire                    class_pb_vd_valid;
  wire [EL_VERDICT_W-1:0] class_pb_verdict;
  wire [   EL_RETX_W-1:0] class_pb_retx;
  wire                    class_pb_evasion;
  wire                    class_r0_valid;
  wire [            31:0] class_r0_start;
  wire [    EL_LEN_W-1:0] class_r0_end;
  wire                    class_r0_restart;
  wire                    class_r0_last;
  wire                    class_r0_connect;
  wire                    class_r1_valid;
  wire [            31:0] class_r1_start;
  wire [    EL_LEN_W-1:0] class_r1_end;
  wire                    class_r1_last;
  wire                    class_c0_valid;
  wire [   EL_RSOP_W-1:0] class_c0_op;
  wire [            31:0] class_c0_seq;
  wire                    class_c0_dir;
  wire                    class_c0_compare;
  wire                    class_c1_valid;
  wire                    class_op0_valid;
  wire [   EL_FCOP_W-1:0] class_op0;
  wire                    class_op1_valid;
  wire [   EL_FCOP_W-1:0] class_op1;
  wire                    class_park_alloc;
  wire                    class_park_tail_set;
  wire                    class_park_tail_keep;
  wire                    class_park_drain;
  wire                    class_park_wait;
  wire                    class_ev_valid;
  wire [             7:0] class_ev_type;
  wire                    class_ev_dropped;
  wire [            31:0] class_ev_offset;
  wire [             6:0] class_cnt;
  wire                    class_gen_inc;
  wire                    class_gen_dec;
  wire [    EL_GEN_W-1:0] class_gen_dec_gen;

  el_tcp_class u_class (
      .rec_pkt            (cl_pkt),
      .rec_status         (cl_status),
      .rec_error          (cl_error),
      .rec_side           (cl_side),
      .rec_waited         (cl_waited),
      .rec_view           (cl_view_now),
      .rec_ds             (cl_ds),
      .rec_dend           (cl_dend),
      .rec_fe             (cl_fe),
      .park_state         (park_state),
      .park_tail_valid    (park_tail_valid),
      .park_tail_dend     (park_tail_dend),
      .park_tail_fe       (park_tail_fe),
      .park_tail_fin      (park_tail_fin),
      .cfg_table_full_drop(cfg_table_full_drop),
      .cfg_untracked      (cfg_untracked),
      .cfg_hold_drop      (cfg_hold_drop),
      .cfg_evasion_fwd    (cfg_evasion_fwd),
      .cfg_hold_window    (cfg_hold_window),
      .now                (now),
      .idle_limit         (idle_limit),
      .cur_gen            (cur_gen),
      .divert             (class_divert),
      .has_view           (class_has_view),
      .park_touch         (class_park_touch),
      .view_new           (class_view),
      .pb_valid           (class_pb_valid),
      .pb_tracked         (class_pb_tracked),
      .pb_vd_valid        (class_pb_vd_valid),
      .pb_verdict         (class_pb_verdict),
      .pb_retx            (class_pb_retx),
      .pb_evasion         (class_pb_evasion),
      .r0_valid           (class_r0_valid),
      .r0_start           (class_r0_start),
      .r0_end             (class_r0_end),
      .r0_restart         (class_r0_restart),
      .r0_last            (class_r0_last),
      .r0_connect         (class_r0_connect),
      .r1_valid           (class_r1_valid),
      .r1_start           (class_r1_start),
      .r1_end             (class_r1_end),
      .r1_last            (class_r1_last),
      .c0_valid           (class_c0_valid),
      .c0_op              (class_c0_op),
      .c0_seq             (class_c0_seq),
      .c0_dir             (class_c0_dir),
      .c0_compare         (class_c0_compare),
      .c1_valid           (class_c1_valid),
      .op0_valid          (class_op0_valid),
      .op0                (class_op0),
      .op1_valid          (class_op1_valid),
      .op1                (class_op1),
      .park_alloc         (class_park_alloc),
      .park_tail_set      (class_park_tail_set),
      .park_tail_keep     (class_park_tail_keep),
      .park_drain         (class_park_drain),
      .park_wait          (class_park_wait),
      .ev_valid           (class_ev_valid),
      .ev_type            (class_ev_type),
      .ev_dropped         (class_ev_dropped),
      .ev_offset          (class_ev_offset),
      .cnt                (class_cnt),
      .gen_inc            (class_gen_inc),
      .gen_dec            (class_gen_dec),
      .gen_dec_gen        (class_gen_dec_gen)
  );

  wire [EL_TCP_MARK_W-1:0] dp_mark_now = mark_join(
      dp_mark, drop_valid_s1 && (drop_flow_s1 == dp_flow), drop_mark_s1
  );

  wire [EL_PTYPE_W-1:0] cl_ptype = cl_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W];
  wire [EL_AUX_W-1:0] cl_aux = cl_pkt[EL_PKT_AUX_LSB+:EL_AUX_W];
  wire cl_last = (cl_ptype == EL_PTYPE_REINJECT) && cl_aux[EL_AUX_LAST_LSB] &&
      !cl_aux[EL_TCP_AUX_ORIGIN];

  // ==========================================================================
  // Dispatch stage
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid   <= 1'b0;
      dp_claim   <= 1'b0;
      dp_wait    <= 1'b0;
      dp_mark    <= {EL_TCP_MARK_W{1'b0}};
      idle_limit <= {EL_TIME_W{1'b0}};
    end else begin
      if (dp_advance) begin
        dp_valid <= cl_move;
        dp_claim <= cl_move && cl_claim;
        dp_wait  <= cl_move && class_park_wait;
        dp_mark  <= cl_mark_now;
      end else if (dp_valid) begin
        dp_mark <= dp_mark_now;
      end
      idle_limit <= now - cfg_idle_timeout;
    end
  end

  always @(posedge clk) begin
    if (dp_advance && cl_move) begin
      dp_pkt           <= cl_pkt;
      dp_flow          <= cl_flow;
      dp_status        <= cl_status;
      dp_view          <= class_view;
      dp_old_view      <= cl_view_now;
      dp_ds            <= cl_ds[EL_OFF_W-1:0];
      dp_dend          <= cl_dend;
      dp_fe            <= cl_fe;
      dp_divert        <= class_divert;
      dp_has_view      <= class_has_view;
      dp_park_touch    <= class_park_touch;
      dp_park_alloc    <= class_park_alloc;
      dp_park_tail_set <= class_park_tail_set;
      dp_park_drain    <= class_park_drain;
      dp_last          <= cl_last && !class_park_tail_keep;
      dp_pb_valid      <= class_pb_valid;
      dp_pb_tracked    <= class_pb_tracked;
      dp_pb_vd_valid   <= class_pb_vd_valid;
      dp_pb_verdict    <= class_pb_verdict;
      dp_pb_retx       <= class_pb_retx;
      dp_pb_evasion    <= class_pb_evasion;
      dp_r0_valid      <= class_r0_valid;
      dp_r0_start      <= class_r0_start;
      dp_r0_end        <= class_r0_end;
      dp_r0_restart    <= class_r0_restart;
      dp_r0_last       <= class_r0_last;
      dp_r0_connect    <= class_r0_connect;
      dp_r1_valid      <= class_r1_valid;
      dp_r1_start      <= class_r1_start;
      dp_r1_end        <= class_r1_end;
      dp_r1_last       <= class_r1_last;
      dp_r1_pkt        <= park_tail_pkt;
      dp_r1_poff       <= park_tail_poff;
      dp_r1_ds         <= park_tail_ds;
      dp_c0_valid      <= class_c0_valid;
      dp_c0_op         <= class_c0_op;
      dp_c0_seq        <= class_c0_seq;
      dp_c0_dir        <= class_c0_dir;
      dp_c0_compare    <= class_c0_compare;
      dp_c1_valid      <= class_c1_valid;
      dp_op0_valid     <= class_op0_valid;
      dp_op0           <= class_op0;
      dp_op1_valid     <= class_op1_valid;
      dp_op1           <= class_op1;
      dp_ev_valid      <= class_ev_valid;
      dp_ev_type       <= class_ev_type;
      dp_ev_dropped    <= class_ev_dropped;
      dp_ev_offset     <= class_ev_offset;
      dp_cnt           <= class_cnt;
      dp_gen_inc       <= class_gen_inc;
      dp_gen_dec       <= class_gen_dec;
      dp_gen_dec_gen   <= class_gen_dec_gen;
    end
  end

  // ==========================================================================
  // Park table and side lane
  // ==========================================================================
  wire [EL_TCP_TICKET_W-1:0] ticket;

  wire                 park_empty;
  wire                 unpark_valid;
  wire                 unpark_ready;
  wire [EL_FLOW_W-1:0] unpark_flow;

  el_tcp_park u_park (
      .clk              (clk),
      .rst_n            (rst_n),
      .look_flow        (cl_flow),
      .look_load        (in_move),
      .look_next_flow   (in_flow),
      .look_state       (park_state),
      .free_count       (park_free),
      .look_tail_valid  (park_tail_valid),
      .look_tail_pkt    (park_tail_pkt),
      .look_tail_poff   (park_tail_poff),
      .look_tail_ds     (park_tail_ds),
      .look_tail_dend   (park_tail_dend),
      .look_tail_fe     (park_tail_fe),
      .look_tail_fin    (park_tail_fin),
      .update_valid     (dp_live),
      .update_flow      (dp_flow),
      .update_alloc     (dp_park_alloc),
      .update_tail_set  (dp_park_tail_set),
      .update_tail_clear(dp_last),
      .update_drain     (dp_park_drain),
      .update_wait      (dp_wait),
      .update_pkt       (dp_pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W]),
      .update_poff      (dp_pkt[EL_PKT_POFF_LSB+:EL_OFF_W]),
      .update_ds        (dp_ds),
      .update_dend      (dp_dend),
      .update_fe        (dp_fe),
      .update_fin       (dp_pkt[EL_PKT_FLAGS_LSB+EL_TCPF_FIN]),
      .push_valid       (dispatch && dp_lane_push),
      .push_flow        (dp_flow),
      .push_pkt         (dp_pkt),
      .push_status      (dp_status),
      .push_waited      (dp_wait),
      .push_room        (side_room),
      .lane_count       (lane_count),
      .side_valid       (side_valid),
      .side_take        (side_take),
      .side_flow        (side_flow),
      .side_pkt         (side_pkt),
      .side_status      (side_status),
      .side_waited      (side_waited),
      .busy_valid       ({dp_valid && !dp_divert, cl_valid, in_valid}),
      .busy_flow        ({dp_flow, cl_flow, in_flow}),
      .lane_valid       ({dp_lane, cl_lane, in_lane}),
      .offer_flow       (fc_flow),
      .offer_parked     (fc_parked),
      .ticket           (ticket),
      .unpark_valid     (unpark_valid),
      .unpark_ready     (unpark_ready),
      .unpark_flow      (unpark_flow),
      .entry_flow       (park_flow),
      .pin_valid        (pin_valid),
      .divert_count     (divert_count),
      .empty            (park_empty)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // The view written to the history carries the rule drops that landed
  // while the record was in the stages, so that a record of the flow
  // replayed from the side lane sees them.
  el_tcp_mark u_write_mark (
      .enable  (1'b1),
      .view    (dp_view),
      .mark    (dp_mark_now),
      .view_out(hist_write_view)
  );

  // Verdict phases
  // the counts are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EL_PKT_ID_W:0] open_count0;
  wire [EL_PKT_ID_W:0] open_count1;
  /* verilator lint_on UNUSEDSIGNAL */

  el_tcp_ticket u_ticket (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue_valid(dp_live && dp_pb_valid && dp_pb_tracked && !dp_pb_vd_valid),
      .issue_pkt  (dp_pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W]),
      .done_valid (act_verdict_valid && act_verdict_ready),
      .done_pkt   (act_verdict_pkt),
      .ticket     (ticket),
      .open_count0(open_count0),
      .open_count1(open_count1)
  );

  wire ctx_written;
  wire out_empty;
  assign hist_write = dp_live && dp_has_view &&
      (ctx_written || dp_park_touch || dp_status == EL_LKS_NEW);

  el_tcp_out u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (dp_live),
      .room           (out_room),
      .rec_pkt        (dp_pkt),
      .rec_flow       (dp_flow),
      .rec_view       (dp_view),
      .rec_old_view   (dp_old_view),
      .rec_has_view   (dp_has_view),
      .rec_ds         (dp_ds),
      .pb_valid       (dp_pb_valid),
      .pb_tracked     (dp_pb_tracked),
      .pb_vd_valid    (dp_pb_vd_valid),
      .pb_verdict     (dp_pb_verdict),
      .r0_valid       (dp_r0_valid),
      .r0_start       (dp_r0_start),
      .r0_end         (dp_r0_end),
      .r0_restart     (dp_r0_restart),
      .r0_last        (dp_r0_last),
      .r0_connect     (dp_r0_connect),
      .r1_valid       (dp_r1_valid),
      .r1_start       (dp_r1_start),
      .r1_end         (dp_r1_end),
      .r1_last        (dp_r1_last),
      .r1_pkt         (dp_r1_pkt),
      .r1_poff        (dp_r1_poff),
      .r1_ds          (dp_r1_ds),
      .c0_valid       (dp_c0_valid),
      .c0_op          (dp_c0_op),
      .c0_seq         (dp_c0_seq),
      .c0_dir         (dp_c0_dir),
      .c0_compare     (dp_c0_compare),
      .c0_keep        (cfg_evasion_fwd),
      .c1_valid       (dp_c1_valid),
      .op0_valid      (dp_op0_valid),
      .op0            (dp_op0),
      .op1_valid      (dp_op1_valid),
      .op1            (dp_op1),
      .ev_valid       (dp_ev_valid),
      .ev_type        (dp_ev_type),
      .ev_dropped     (dp_ev_dropped),
      .ev_offset      (dp_ev_offset),
      .ctx_written    (ctx_written),
      .unpark_valid   (unpark_valid),
      .unpark_ready   (unpark_ready),
      .unpark_flow    (unpark_flow),
      .fc_ctx_valid   (fc_ctx_valid),
      .fc_ctx_ready   (fc_ctx_ready),
      .fc_ctx_flow    (fc_ctx_flow),
      .fc_ctx_mask    (fc_ctx_mask),
      .fc_ctx_data    (fc_ctx_data),
      .fc_op_valid    (fc_op_valid),
      .fc_op_ready    (fc_op_ready),
      .fc_op          (fc_op),
      .fc_op_flow     (fc_op_flow),
      .pbuf_valid     (pbuf_valid),
      .pbuf_ready     (pbuf_ready),
      .pbuf_pkt       (pbuf_pkt),
      .pbuf_flow      (pbuf_flow),
      .pbuf_tracked   (pbuf_tracked),
      .pbuf_vd_valid  (pbuf_vd_valid),
      .pbuf_verdict   (pbuf_verdict),
      .pbuf_end       (pbuf_end),
      .disp_valid     (disp_valid),
      .disp_ready     (disp_ready),
      .disp_rng       (disp_rng),
      .rsm_valid      (rsm_valid),
      .rsm_ready      (rsm_ready),
      .rsm_op         (rsm_op),
      .rsm_pkt        (rsm_pkt),
      .rsm_flow       (rsm_flow),
      .rsm_slot       (rsm_slot),
      .rsm_seq        (rsm_seq),
      .evq_valid      (evq_valid),
      .evq_ready      (evq_ready),
      .evq_event      (evq_event),
      .commands_queued(commands_queued),
      .holds_queued   (rsm_holds_queued),
      .gen_queued     (gen_queued),
      .empty          (out_empty)
  );

  // Direction, retransmission and conflict of each packet-buffer record
  // This queue is pushed and popped with the packet-buffer queue of el_tcp_out
  // and so holds the same records.
  wire [EL_RETX_W+1:0] pbuf_side;
  /* verilator lint_off UNUSEDSIGNAL */
  wire               pbuf_side_valid;
  wire               pbuf_side_ready;
  wire [EL_TCP_QUEUE_CNT_W-1:0] pbuf_side_count;
  /* verilator lint_on UNUSEDSIGNAL */

  el_fifo #(
      .WIDTH(EL_RETX_W + 2),
      .DEPTH(EL_TCP_QUEUE)
  ) u_pbuf_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dp_live && dp_pb_valid),
      .in_ready (pbuf_side_ready),
      .in_data  ({dp_pb_evasion, dp_pkt[EL_PKT_DIR_LSB], dp_pb_retx}),
      .out_valid(pbuf_side_valid),
      .out_ready(pbuf_valid && pbuf_ready),
      .out_data (pbuf_side),
      .count    (pbuf_side_count)
  );

  assign pbuf_evasion = pbuf_side[EL_RETX_W+1];
  assign pbuf_dir     = pbuf_side[EL_RETX_W];
  assign pbuf_retx    = pbuf_side[EL_RETX_W-1:0];

  assign gen_inc_valid = dp_live && dp_gen_inc;
  assign gen_inc_gen   = dp_view[EL_TCPV_GEN_LSB+:EL_GEN_W];
  assign gen_dec_valid = dp_live && dp_gen_dec;
  assign gen_dec_gen   = dp_gen_dec_gen;
  assign cnt_inc       = dp_live ? dp_cnt : 7'd0;
  assign idle          = !in_valid && !cl_valid && !dp_valid && out_empty && park_empty;

endmodule
