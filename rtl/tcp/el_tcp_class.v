// ============================================================================
// el_tcp_class.v : segment classification and context update
// ============================================================================

`include "el_defs.vh"
`include "el_tcp_defs.vh"

module el_tcp_class (
    // record and context view
    input wire [ EL_PKT_W-1:0] rec_pkt,
    input wire [ EL_LKS_W-1:0] rec_status,
    input wire                 rec_error,
    input wire                 rec_side,
    input wire                 rec_waited,
    input wire [EL_TCPV_W-1:0] rec_view,
    input wire [         31:0] rec_ds,
    input wire [         31:0] rec_dend,
    input wire [         31:0] rec_fe,

    // park entry of the flow
    input wire [ 1:0] park_state,
    input wire        park_tail_valid,
    input wire [31:0] park_tail_dend,
    input wire [31:0] park_tail_fe,
    input wire        park_tail_fin,

    // configuration
    input wire                 cfg_table_full_drop,
    input wire [          1:0] cfg_untracked,
    input wire                 cfg_hold_drop,
    input wire                 cfg_evasion_fwd,
    input wire [         31:0] cfg_hold_window,
    input wire [EL_TIME_W-1:0] now,
    input wire [EL_TIME_W-1:0] idle_limit,
    input wire [ EL_GEN_W-1:0] cur_gen,

    // decision
    output reg                    divert,
    output reg                    has_view,
    output reg                    park_touch,
    output reg [   EL_TCPV_W-1:0] view_new,
    output reg                    pb_valid,
    output reg                    pb_tracked,
    output reg                    pb_vd_valid,
    output reg [EL_VERDICT_W-1:0] pb_verdict,
    output reg [   EL_RETX_W-1:0] pb_retx,
    output reg                    pb_evasion,
    output reg                    r0_valid,
    output reg [            31:0] r0_start,
    output reg [    EL_LEN_W-1:0] r0_end,
    output reg                    r0_restart,
    output reg                    r0_last,
    output reg                    r0_connect,
    output reg                    r1_valid,
    output reg [            31:0] r1_start,
    output reg [    EL_LEN_W-1:0] r1_end,
    output reg                    r1_last,
    output reg                    c0_valid,
    output reg [   EL_RSOP_W-1:0] c0_op,
    output reg [            31:0] c0_seq,
    output reg                    c0_dir,
    output reg                    c0_compare,
    output reg                    c1_valid,
    output reg                    op0_valid,
    output reg [   EL_FCOP_W-1:0] op0,
    output reg                    op1_valid,
    output reg [   EL_FCOP_W-1:0] op1,
    output reg                    park_alloc,
    output reg                    park_tail_set,
    output reg                    park_tail_keep,
    output reg                    park_drain,
    output reg                    park_wait,
    output reg                    ev_valid,
    output reg [             7:0] ev_type,
    output reg                    ev_dropped,
    output reg [            31:0] ev_offset,
    output reg [             6:0] cnt,
    output reg                    gen_inc,
    output reg                    gen_dec,
    output reg [    EL_GEN_W-1:0] gen_dec_gen
);

  // ==========================================================================
  // Record fields
  // ==========================================================================
  wire [EL_PTYPE_W-1:0] ptype = rec_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W];
  wire dir = rec_pkt[EL_PKT_DIR_LSB];
  wire udp = rec_pkt[EL_PKT_UDP_LSB];
  wire [31:0] seq = rec_pkt[EL_PKT_SEQ_LSB+:32];
  wire [7:0] tflags = rec_pkt[EL_PKT_FLAGS_LSB+:8];
  wire [EL_LEN_W-1:0] plen = rec_pkt[EL_PKT_PLEN_LSB+:EL_LEN_W];
  wire [EL_AUX_W-1:0] aux = rec_pkt[EL_PKT_AUX_LSB+:EL_AUX_W];
  wire syn = tflags[EL_TCPF_SYN];
  wire fin = tflags[EL_TCPF_FIN];
  wire rst = tflags[EL_TCPF_RST];
  wire ack = tflags[EL_TCPF_ACK];
  wire [31:0] aux_low = aux[EL_AUX_LOWSEQ_LSB+:32];
  wire [EL_AUX_COUNT_W-1:0] aux_count = aux[EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W];
  wire aux_last = aux[EL_AUX_LAST_LSB];
  wire aux_conflict = aux[EL_TCP_AUX_CONFLICT];
  wire aux_origin = aux[EL_TCP_AUX_ORIGIN];
  wire aux_void = aux[EL_TCP_AUX_VOID];
  wire aux_lost = aux[EL_TCP_AUX_LOST];
  wire aux_kept = aux[EL_TCP_AUX_KEPT];
  wire aux_refused = aux[EL_TCP_AUX_REFUSED];
  // A conflict with a held FIN is dropped under either EVASION_FWD value
  wire conflict_drop = aux_conflict && (!cfg_evasion_fwd || aux[EL_TCP_AUX_FIN_CONFLICT]);
  // A compare that could not read the held bytes drops the frame as an error
  wire compare_failed = !aux_conflict && aux[EL_TCP_AUX_FAILED];

  wire is_pkt = (ptype == EL_PTYPE_PKT);
  wire is_reinject = (ptype == EL_PTYPE_REINJECT);
  wire is_nak = (ptype == EL_PTYPE_HOLD_NAK);
  wire is_hold_tmo = (ptype == EL_PTYPE_HOLD_TMO);
  wire is_idle_tmo = (ptype == EL_PTYPE_IDLE_TMO) || (ptype == EL_PTYPE_AGE_LOAD);
  wire is_void = is_reinject && aux_void;
  wire is_lost = is_reinject && aux_lost && !aux_origin;
  wire is_frame = is_pkt || (is_reinject && !aux_void && !is_lost) || is_nak;
  wire is_origin = is_reinject && aux_origin;
  wire is_last = is_reinject && aux_last && !aux_origin;
  wire is_released = is_reinject && !aux_origin;
  wire has_flow = (rec_status == EL_LKS_HIT) || (rec_status == EL_LKS_NEW);
  // el_ftbl answers a flow whose context it lost with these marks
  wire lost = has_flow && rec_view[EL_TCPV_LOST];
  wire lost_list = rec_view[EL_TCPV_LOST_LIST];

  // ==========================================================================
  // Context fields
  // ==========================================================================
  wire [EL_TCPV_DIR_W-1:0] dir_view = dir ? rec_view[EL_TCPV_DIR_W+:EL_TCPV_DIR_W] :
      rec_view[0+:EL_TCPV_DIR_W];
  wire [EL_TCPV_DIR_W-1:0] other_view = dir ? rec_view[0+:EL_TCPV_DIR_W] :
      rec_view[EL_TCPV_DIR_W+:EL_TCPV_DIR_W];
  wire [31:0] next_seq = dir_view[EL_TCPV_NEXT_LSB+:32];
  wire [31:0] base_seq = dir_view[EL_TCPV_BASE_LSB+:32];
  wire [31:0] low_seq = dir_view[EL_TCPV_LOW_LSB+:32];
  wire [31:0] drop_seq = dir_view[EL_TCPV_DROP_LSB+:32];
  wire [7:0] tcp_byte = dir_view[EL_TCPV_TCP_LSB+:8];
  wire [3:0] held_count = tcp_byte[EL_TCPS_HELD_LSB+:4];
  wire [3:0] other_count = other_view[EL_TCPV_TCP_LSB+EL_TCPS_HELD_LSB+:4];
  wire dir_seen = tcp_byte[EL_TCPS_SEEN];
  wire other_seen = other_view[EL_TCPV_TCP_LSB+EL_TCPS_SEEN];
  wire own_dropv = tcp_byte[EL_TCPS_DROPV];
  wire [7:0] flag_byte = rec_view[EL_TCPV_FLAGS_LSB+:8];
  wire [7:0] act_byte = rec_view[EL_TCPV_ACT_LSB+:8];
  wire [EL_GEN_W-1:0] flow_gen = rec_view[EL_TCPV_GEN_LSB+:EL_GEN_W];
  wire [7:0] flow_epoch = rec_view[EL_TCPV_EPOCH_LSB+:8];
  wire [31:0] seen_time = rec_view[EL_TCPV_SEEN_LSB+:32];
  wire flow_valid = flag_byte[EL_CTXF_VALID];
  wire flow_closing = flag_byte[EL_CTXF_CLOSING];
  wire restart_pending = dir ? flag_byte[EL_TCP_CTXF_RESTART1] : flag_byte[EL_TCP_CTXF_RESTART0];
  wire blocked = act_byte[EL_CTXA_BLOCKED];
  wire act_dropv = dir ? act_byte[EL_TCP_CTXA_DROPV1] : act_byte[EL_TCP_CTXA_DROPV0];
  wire dropv = own_dropv || act_dropv;

  // ==========================================================================
  // Serial comparisons
  // ==========================================================================
  // Some differences are used only for their sign.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] rel_start = seq - next_seq;
  wire [31:0] rel_end = rec_fe - next_seq;
  wire [31:0] rel_low = rec_fe - low_seq;
  wire [31:0] rel_drop_end = rec_fe - drop_seq;
  wire [31:0] rel_next_drop = next_seq - drop_seq;
  wire [31:0] rel_idle = idle_limit - seen_time;
  wire idle_expired = !rel_idle[31];
  wire [31:0] tail_vs_next = park_tail_fe - next_seq;
  wire [31:0] tail_vs_end = park_tail_fe - rec_fe;
  wire [31:0] tail_data_vs_next = park_tail_dend - next_seq;
  wire [31:0] tail_data_vs_end = park_tail_dend - rec_fe;
  wire [31:0] again_next = next_seq - aux_low;
  wire [31:0] again_end = rec_fe - aux_low;
  wire [31:0] again_tail = park_tail_fe - aux_low;
  /* verilator lint_on UNUSEDSIGNAL */

  // A held segment that starts before the end of a compared segment's tail
  // is released first. The tail then fills the gap up to that segment, if
  // there is one, and the rest of it waits for the next release end.
  wire tail_wait = park_tail_valid && (aux_count != 4'd0) && !again_tail[31] &&
      (again_tail != 32'd0);
  wire gap_after_next = again_next[31];
  wire gap_after_end = again_end[31];

  wire start_after = !rel_start[31] && (rel_start != 32'd0);
  wire start_in_window = start_after && (rel_start <= cfg_hold_window);
  wire rst_in_window = !rel_start[31] && (rel_start <= cfg_hold_window);
  wire rst_unseen = !dir_seen || !flow_valid || (rec_status == EL_LKS_NEW);
  wire end_after = !rel_end[31] && (rel_end != 32'd0);
  wire end_past_low = !rel_low[31] && (rel_low != 32'd0);
  wire end_at_low = (rel_low == 32'd0);
  wire covers_drop = dropv && !rel_drop_end[31] && (rel_drop_end != 32'd0);
  wire front_covers_drop = dropv && !rel_next_drop[31] && (rel_next_drop != 32'd0);
  wire drop_far = (rel_drop_end[31:30] == 2'b01);
  // A retransmitted SYN carries no byte, so it is forwarded uncounted like a pure ACK
  wire no_bytes = (plen == {EL_LEN_W{1'b0}}) && !fin;

  // A SYN at the direction's base is a retransmission even after N has moved on
  wire syn_new_isn = (rec_ds != base_seq);

  // A SYN-ACK with a new ISN on an open flow whose other direction is known
  // starts nothing, so a forged one cannot clear a block
  wire syn_stray = ack && other_seen && !flow_closing;

  // A SYN that starts a new connection leaves a blocked connection behind
  wire syn_restart = is_pkt && !udp && syn && !rst && flow_valid && (rec_status != EL_LKS_NEW) &&
      dir_seen && syn_new_isn && !syn_stray;

  // ==========================================================================
  // Decision
  // ==========================================================================
  // A block verdict of a frame ahead can still be pending, so a frame dropped
  // here as OUT_OF_WINDOW, RETRANS or EVASION, and a retransmission that
  // RETRANS counts, leaves with a forward verdict and its code in pb_retx.
  // el_pbuf drops it or forwards it and counts it, or counts DROP_BLOCKED
  // when the flow is blocked by then. A conflict leaves with pb_evasion for
  // the same reason. A held frame takes its place in the flow queue when it
  // is sent to el_rsm (the free verdict), and a refusal answers that place,
  // so it is counted in the order in which the frame arrived.
  reg [EL_TCPV_DIR_W-1:0] dir_new;
  reg [EL_TCPV_DIR_W-1:0] other_new;
  reg [7:0] flag_new;
  reg [3:0] count_new;
  reg [3:0] other_count_new;
  reg close_flow;
  reg set_dropseq;
  reg [31:0] dropseq_value;
  reg advance;
  reg fin_new;
  reg [31:0] next_after;
  reg tail_fin_new;
  reg again;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] again_rel;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    divert          = 1'b0;
    has_view        = 1'b0;
    park_touch      = 1'b0;
    pb_valid        = 1'b0;
    pb_tracked      = 1'b1;
    pb_vd_valid     = 1'b0;
    pb_verdict      = EL_VERDICT_FWD;
    pb_retx         = EL_RETX_NONE;
    pb_evasion      = 1'b0;
    r0_valid        = 1'b0;
    r0_start        = next_seq;
    r0_end          = rec_dend[EL_LEN_W-1:0];
    r0_restart      = restart_pending || udp;
    r0_last         = 1'b1;
    r0_connect      = 1'b0;
    r1_valid        = 1'b0;
    r1_start        = next_seq;
    r1_end          = park_tail_dend[EL_LEN_W-1:0];
    r1_last         = 1'b1;
    c0_valid        = 1'b0;
    c0_op           = EL_RSOP_HOLD;
    c0_seq          = seq;
    c0_dir          = dir;
    c0_compare      = 1'b0;
    c1_valid        = 1'b0;
    op0_valid       = 1'b0;
    op0             = EL_FCOP_UNPIN;
    op1_valid       = 1'b0;
    op1             = EL_FCOP_UNPIN;
    park_alloc      = 1'b0;
    park_tail_set   = 1'b0;
    park_tail_keep  = 1'b0;
    park_drain      = 1'b0;
    park_wait       = 1'b0;
    ev_valid        = 1'b0;
    ev_type         = EL_EVT_FLOW_END;
    ev_dropped      = 1'b0;
    ev_offset       = 32'd0;
    cnt             = 7'd0;
    gen_inc         = 1'b0;
    gen_dec         = 1'b0;
    gen_dec_gen     = flow_gen;

    dir_new         = dir_view;
    other_new       = other_view;
    flag_new        = flag_byte;
    count_new       = held_count;
    other_count_new = other_count;
    close_flow      = 1'b0;
    set_dropseq     = 1'b0;
    dropseq_value   = next_seq;
    advance         = 1'b0;
    fin_new         = 1'b0;
    next_after      = next_seq;
    tail_fin_new    = 1'b0;
    again           = 1'b0;
    again_rel       = again_next;
    view_new        = rec_view;

    if (!has_flow) begin
      // ----------------------------------------------------------------------
      // Refused or untracked flow
      // ----------------------------------------------------------------------
      pb_valid    = is_frame;
      pb_tracked  = 1'b0;
      pb_vd_valid = 1'b1;
      if ((rec_status == EL_LKS_FULL) && rec_error) begin
        // Lookup met a DRAM error: dropped whatever the policy. el_axi_arb
        // has counted the error already, so no drop counter moves.
        pb_verdict = EL_VERDICT_DROP;
      end else if (rec_status == EL_LKS_FULL) begin
        pb_verdict = cfg_table_full_drop ? EL_VERDICT_DROP : EL_VERDICT_FWD;
        cnt[EL_TCP_CNT_DROP_TABLE_FULL] = is_frame && cfg_table_full_drop;
      end else begin
        pb_verdict = (cfg_untracked == 2'd2) ? EL_VERDICT_DROP : EL_VERDICT_FWD;
        cnt[EL_TCP_CNT_UNTRACKED] = is_frame;
      end
    end else if ((is_pkt || is_hold_tmo || is_idle_tmo) && (rec_side ?
        (park_state == EL_TCP_PARK_PARKED) : (park_state != EL_TCP_PARK_NONE))) begin
      // ----------------------------------------------------------------------
      // Flow parked here: wait in the side lane
      // ----------------------------------------------------------------------
      divert = 1'b1;
    end else begin
      has_view = 1'b1;

      if (is_hold_tmo) begin
        // --------------------------------------------------------------------
        // Hold timeout
        // --------------------------------------------------------------------
        op0_valid = 1'b1;
        op0 = EL_FCOP_UNPIN;
        if (flow_valid && !flow_closing && (held_count != 4'd0) && (low_seq == aux_low)) begin
          ev_valid  = 1'b1;
          ev_type   = EL_EVT_HOLD_TMO;
          ev_offset = next_seq;
          cnt[EL_TCP_CNT_HOLD_TIMEOUT] = 1'b1;
          c0_valid  = 1'b1;
          c0_seq    = next_seq;
          if (cfg_hold_drop) begin
            ev_dropped    = 1'b1;
            c0_op         = EL_RSOP_FREE;
            count_new     = 4'd0;
            set_dropseq   = !dropv;
            dropseq_value = low_seq;
          end else begin
            c0_op                                                     = EL_RSOP_SKIP;
            set_dropseq                                               = !dropv;
            dropseq_value                                             = next_seq;
            flag_new[dir?EL_TCP_CTXF_RESTART1 : EL_TCP_CTXF_RESTART0] = 1'b1;
            park_alloc                                                = 1'b1;
            park_touch                                                = 1'b1;
            op0                                                       = EL_FCOP_PARK;
            op1_valid                                                 = 1'b1;
            op1                                                       = EL_FCOP_UNPIN;
            if (park_state != EL_TCP_PARK_NONE) begin
              op0 = EL_FCOP_UNPIN;
              op1_valid = 1'b0;
            end
          end
        end
      end else if (is_idle_tmo) begin
        // --------------------------------------------------------------------
        // Idle timeout or aged flow
        // --------------------------------------------------------------------
        op0_valid = 1'b1;
        op0 = EL_FCOP_UNPIN;
        if (flow_valid && !flow_closing && idle_expired) begin
          close_flow = 1'b1;
          op0 = EL_FCOP_AGE;
          op1_valid = 1'b1;
          op1 = EL_FCOP_UNPIN;
        end
      end else if (is_nak && aux_kept) begin
        // --------------------------------------------------------------------
        // Conflicting segment held under EVASION_FWD: event only
        // --------------------------------------------------------------------
        // el_pbuf counts EVASION when the segment is released
        op0_valid = 1'b1;
        op0 = EL_FCOP_UNPIN;
        flag_new[EL_CTXF_EVASION] = 1'b1;
        ev_valid = 1'b1;
        ev_type = EL_EVT_EVASION;
        ev_offset = seq;
      end else if (is_nak) begin
        // --------------------------------------------------------------------
        // Hold refused or conflicting: answer to the frame's place
        // --------------------------------------------------------------------
        pb_valid    = 1'b1;
        pb_tracked  = 1'b0;
        pb_vd_valid = 1'b1;
        pb_verdict  = EL_VERDICT_FREE;
        count_new   = (held_count == 4'd0) ? 4'd0 : held_count - 4'd1;
        if (aux_refused) begin
          pb_retx = EL_RETX_REFUSED;
        end
        // The summary in aux misses holds still queued behind the refused
        // one. L is then kept at the refused segment, below every segment
        // still held, and the next release or compare answer corrects it.
        if ((seq == low_seq) && (aux_count == count_new)) begin
          dir_new[EL_TCPV_LOW_LSB+:32] = aux_low;
        end
        if (aux_conflict) begin
          flag_new[EL_CTXF_EVASION] = 1'b1;
          ev_valid   = 1'b1;
          ev_type    = EL_EVT_EVASION;
          ev_offset  = seq;
          ev_dropped = conflict_drop;
          pb_evasion = 1'b1;
          if (!aux_refused) begin
            pb_retx = EL_RETX_CONFLICT;
          end
          // A future segment never leaves ahead of its gap, so a conflicting
          // one that el_rsm could not keep is dropped even under EVASION_FWD.
          set_dropseq   = conflict_drop && !dropv;
          dropseq_value = seq;
        end
      end else if (is_void) begin
        // --------------------------------------------------------------------
        // Release end without a frame: summary and tail only
        // --------------------------------------------------------------------
        op1_valid = 1'b1;
        op1 = EL_FCOP_UNPIN;
        count_new = aux_count;
        dir_new[EL_TCPV_LOW_LSB+:32] = aux_low;
        again_rel = again_next;
        if (tail_wait && !blocked) begin
          park_tail_keep = 1'b1;
          again_rel = 32'd0;
          if (gap_after_next) begin
            r1_valid = 1'b1;
            r1_start = next_seq;
            r1_end = aux_low[EL_LEN_W-1:0];
            r1_last = 1'b0;
            dir_new[EL_TCPV_NEXT_LSB+:32] = aux_low;
            flag_new[dir?EL_TCP_CTXF_RESTART1 : EL_TCP_CTXF_RESTART0] = 1'b0;
          end
        end else if (park_tail_valid) begin
          r1_valid = 1'b1;
          r1_start = park_tail_dend;
          if (!blocked && !tail_vs_next[31] && (tail_vs_next != 32'd0)) begin
            r1_start = next_seq;
            tail_fin_new = park_tail_fin;
            again_rel = again_tail;
            dir_new[EL_TCPV_NEXT_LSB+:32] = park_tail_fe;
            if (!tail_data_vs_next[31] && (tail_data_vs_next != 32'd0)) begin
              flag_new[dir?EL_TCP_CTXF_RESTART1 : EL_TCP_CTXF_RESTART0] = 1'b0;
            end else begin
              r1_end = r1_start[EL_LEN_W-1:0];
            end
          end
        end
        again = !blocked && (aux_count != 4'd0) && !again_rel[31];
      end else if (blocked && !flow_closing && !syn_restart && !is_released) begin
        // --------------------------------------------------------------------
        // Blocked flow: dropped, still ended by RST or FINs
        // --------------------------------------------------------------------
        // A released segment is not taken here. It is scanned in order and
        // chains the next release, and el_pbuf drops it behind the block.
        pb_valid    = 1'b1;
        pb_vd_valid = 1'b1;
        pb_verdict  = EL_VERDICT_DROP;
        cnt[EL_TCP_CNT_DROP_BLOCKED] = 1'b1;
        set_dropseq = !udp && (plen != {EL_LEN_W{1'b0}}) && !dropv;
        dropseq_value = rec_ds;
        if (is_pkt) begin
          view_new[EL_TCPV_SEEN_LSB+:32] = now;
        end
        if (is_origin) begin
          park_drain = 1'b1;
          park_touch = 1'b1;
        end
        if (is_pkt && !udp && rst && !syn && (!dir_seen || rst_in_window)) begin
          close_flow = 1'b1;
          flag_new[EL_CTXF_RST] = 1'b1;
          op0_valid = 1'b1;
          op0 = EL_FCOP_CLOSE;
        end else if (is_pkt && !udp) begin
          fin_new = fin;
        end
      end else if (udp) begin
        // --------------------------------------------------------------------
        // UDP datagram
        // --------------------------------------------------------------------
        if (!flow_valid || (rec_status == EL_LKS_NEW)) begin
          flag_new = 8'd0;
          flag_new[EL_CTXF_VALID] = 1'b1;
          flag_new[EL_CTXF_UDP] = 1'b1;
          view_new[EL_TCPV_GEN_LSB+:8] = {{(8 - EL_GEN_W) {1'b0}}, cur_gen};
          view_new[EL_TCPV_EPOCH_LSB+:8] = 8'd0;
          gen_inc = 1'b1;
        end
        view_new[EL_TCPV_SEEN_LSB+:32] = now;
        pb_valid = 1'b1;
        if (plen == {EL_LEN_W{1'b0}}) begin
          pb_vd_valid = 1'b1;
        end else begin
          r0_valid   = 1'b1;
          r0_start   = rec_ds;
          r0_restart = 1'b1;
        end
      end else if (is_origin) begin
        // --------------------------------------------------------------------
        // Compare answer for a segment that ran into held bytes
        // --------------------------------------------------------------------
        pb_valid = 1'b1;
        if (aux_conflict) begin
          flag_new[EL_CTXF_EVASION] = 1'b1;
          ev_valid   = 1'b1;
          ev_type    = EL_EVT_EVASION;
          ev_offset  = seq;
          ev_dropped = conflict_drop;
          pb_evasion = 1'b1;
        end
        if (conflict_drop || compare_failed) begin
          pb_vd_valid   = 1'b1;
          pb_verdict    = conflict_drop ? EL_VERDICT_FWD : EL_VERDICT_DROP;
          pb_retx       = conflict_drop ? EL_RETX_CONFLICT : EL_RETX_NONE;
          set_dropseq   = conflict_drop && !dropv;
          dropseq_value = next_seq;
          park_drain    = 1'b1;
          park_touch    = 1'b1;
        end else if ((held_count == 4'd0) || !end_past_low) begin
          // The held segment that made the compare was refused after the
          // compare was sent, so no held byte lies in the frame any more.
          // The frame completes as an in-order segment.
          advance    = 1'b1;
          fin_new    = fin;
          park_touch = 1'b1;
          if (own_dropv && drop_far) begin
            dir_new[EL_TCPV_TCP_LSB+EL_TCPS_DROPV] = 1'b0;
          end
          if (r0_start == rec_dend) begin
            pb_vd_valid = 1'b1;
          end else begin
            r0_valid = 1'b1;
            flag_new[dir?EL_TCP_CTXF_RESTART1 : EL_TCP_CTXF_RESTART0] = 1'b0;
          end
          dir_new[EL_TCPV_NEXT_LSB+:32] = rec_fe;
          if ((held_count != 4'd0) && end_at_low) begin
            c0_valid = 1'b1;
            c0_op    = EL_RSOP_RELEASE;
            c0_seq   = low_seq;
          end else begin
            park_drain = 1'b1;
          end
        end else begin
          r0_valid                                                  = 1'b1;
          r0_start                                                  = next_seq;
          r0_end                                                    = low_seq[EL_LEN_W-1:0];
          r0_last                                                   = 1'b0;
          flag_new[dir?EL_TCP_CTXF_RESTART1 : EL_TCP_CTXF_RESTART0] = 1'b0;
          dir_new[EL_TCPV_NEXT_LSB+:32]                             = low_seq;
          c0_valid                                                  = 1'b1;
          c0_op                                                     = EL_RSOP_RELEASE;
          c0_seq                                                    = low_seq;
          park_tail_set                                             = 1'b1;
          park_touch                                                = 1'b1;
        end
      end else begin
        // --------------------------------------------------------------------
        // TCP segment or released segment
        // --------------------------------------------------------------------
        pb_valid = 1'b1;
        if (is_pkt) begin
          view_new[EL_TCPV_SEEN_LSB+:32] = now;
        end

        if (flow_closing && !syn) begin
          // untracked policy after teardown
          pb_vd_valid = 1'b1;
          pb_verdict = (cfg_untracked == 2'd2) ? EL_VERDICT_DROP : EL_VERDICT_FWD;
          cnt[EL_TCP_CNT_UNTRACKED] = 1'b1;
        end else if (rst && !syn && (rst_unseen || !rel_start[31])) begin
          // Reset at or ahead of N. One before N of a known direction falls
          // through to the rows below, so its bytes are tracked like data.
          if (rst_unseen || rst_in_window) begin
            close_flow = flow_valid && (rec_status != EL_LKS_NEW);
            flag_new[EL_CTXF_RST] = 1'b1;
            op0_valid = close_flow;
            op0 = EL_FCOP_CLOSE;
            if (!rst_unseen && (rel_start == 32'd0) && (rec_dend != next_seq)) begin
              // payload at N: scanned and given the verdict of the rules first
              r0_valid = 1'b1;
              dir_new[EL_TCPV_NEXT_LSB+:32] = rec_fe;
              flag_new[dir?EL_TCP_CTXF_RESTART1 : EL_TCP_CTXF_RESTART0] = 1'b0;
            end else begin
              pb_vd_valid = 1'b1;
            end
          end else begin
            pb_vd_valid = 1'b1;
            pb_retx = EL_RETX_OOW;
          end
        end else if (syn && is_pkt && syn_new_isn && syn_stray && flow_valid &&
                     (rec_status != EL_LKS_NEW) && dir_seen) begin
          // stray SYN-ACK: forwarded without bytes, else out of window
          pb_vd_valid = 1'b1;
          if (!no_bytes) begin
            pb_retx = EL_RETX_OOW;
          end
        end else if (!flow_valid || (rec_status == EL_LKS_NEW) || !dir_seen ||
                     (syn && is_pkt && syn_new_isn)) begin
          // new flow, new direction or new connection
          if (!flow_valid || (rec_status == EL_LKS_NEW)) begin
            flag_new = 8'd0;
            flag_new[EL_CTXF_VALID] = 1'b1;
            view_new[EL_TCPV_GEN_LSB+:8] = {{(8 - EL_GEN_W) {1'b0}}, cur_gen};
            view_new[EL_TCPV_EPOCH_LSB+:8] = 8'd0;
            other_new = {EL_TCPV_DIR_W{1'b0}};
            other_count_new = 4'd0;
            gen_inc = 1'b1;
          end else if (dir_seen) begin
            // SYN reuse: free held segments, reset, next epoch
            c0_valid = (held_count != 4'd0);
            c0_op = EL_RSOP_FREE;
            c0_dir = dir;
            c1_valid = (other_count != 4'd0);
            flag_new = 8'd0;
            flag_new[EL_CTXF_VALID] = 1'b1;
            view_new[EL_TCPV_GEN_LSB+:8] = {{(8 - EL_GEN_W) {1'b0}}, cur_gen};
            view_new[EL_TCPV_EPOCH_LSB+:8] = flow_epoch + 8'd1;
            // block and rule drops belong to the old connection
            view_new[EL_TCPV_ACT_LSB+:8] = 8'd0;
            other_new = {EL_TCPV_DIR_W{1'b0}};
            other_count_new = 4'd0;
            if (flow_closing) begin
              op0_valid = 1'b1;
              op0 = EL_FCOP_REOPEN;
              gen_inc = 1'b1;
            end else if (flow_gen != cur_gen) begin
              gen_dec = 1'b1;
              gen_inc = 1'b1;
            end
          end
          dir_new = {EL_TCPV_DIR_W{1'b0}};
          dir_new[EL_TCPV_NEXT_LSB+:32] = rec_fe;
          dir_new[EL_TCPV_BASE_LSB+:32] = rec_ds;
          dir_new[EL_TCPV_TCP_LSB+EL_TCPS_SEEN] = 1'b1;
          dir_new[EL_TCPV_TCP_LSB+EL_TCPS_SYN] = syn;
          count_new = 4'd0;
          flag_new[dir?EL_TCP_CTXF_RESTART1 : EL_TCP_CTXF_RESTART0] = 1'b1;
          fin_new = fin;
          r0_start = rec_ds;
          r0_restart = 1'b1;
          if (blocked && !flow_closing) begin
            // The SYN itself is dropped like every frame of the blocked
            // connection. Its payload is not scanned and is marked dropped
            // in the new connection, so a retransmission of it is dropped.
            pb_vd_valid = 1'b1;
            pb_verdict = EL_VERDICT_DROP;
            cnt[EL_TCP_CNT_DROP_BLOCKED] = 1'b1;
            set_dropseq = (rec_dend != rec_ds);
            dropseq_value = rec_ds;
          end else if (rec_dend != rec_ds) begin
            // el_act drops it as blocked when a block of the old connection
            // is still on its way, which flow tracking cannot see yet
            r0_valid = 1'b1;
            r0_connect = flow_valid && (rec_status != EL_LKS_NEW) && dir_seen && !flow_closing;
            flag_new[dir?EL_TCP_CTXF_RESTART1 : EL_TCP_CTXF_RESTART0] = 1'b0;
          end else begin
            pb_vd_valid = 1'b1;
          end
        end else if (no_bytes) begin
          // pure acknowledgment or retransmitted SYN
          pb_vd_valid = 1'b1;
        end else if (!end_after) begin
          // full retransmission
          pb_vd_valid = 1'b1;
          if (is_reinject) begin
            pb_verdict = EL_VERDICT_DROP;
          end else begin
            // A drop mark on its way to the context is not seen here, so
            // el_pbuf drops the frame when a rule drop of the direction
            // left ahead of it
            pb_retx = covers_drop ? EL_RETX_DROP : dropv ? EL_RETX_COUNT : EL_RETX_FULL;
          end
        end else if (!start_after || is_reinject) begin
          // in order, partial retransmission or skipped gap
          if (!rel_start[31] && (rel_start != 32'd0)) begin
            set_dropseq = !dropv;
            dropseq_value = next_seq;
            flag_new[dir?EL_TCP_CTXF_RESTART1 : EL_TCP_CTXF_RESTART0] = 1'b1;
            r0_start = rec_ds;
            r0_restart = 1'b1;
          end
          if (rel_start[31] && front_covers_drop && is_pkt) begin
            pb_vd_valid = 1'b1;
            pb_retx = EL_RETX_DROP;
          end else if (rel_start[31] && is_pkt && !rec_waited) begin
            // Partial retransmission: its old bytes may belong to a frame
            // whose drop verdict is still to come. The flow is parked and
            // the record waits in the side lane until every frame sent
            // ahead of it without a verdict has one, and is then classified
            // again with the drop marks that landed meanwhile.
            pb_valid = 1'b0;
            park_wait = 1'b1;
            park_touch = 1'b1;
            op0_valid = (park_state == EL_TCP_PARK_NONE);
            op0 = EL_FCOP_PARK;
            view_new[EL_TCPV_SEEN_LSB+:32] = seen_time;
          end else if (is_pkt && (held_count != 4'd0) && end_past_low) begin
            // runs past the lowest held segment: compare first
            pb_valid = 1'b0;
            c0_valid = 1'b1;
            c0_op = EL_RSOP_RELEASE;
            c0_seq = low_seq;
            c0_compare = 1'b1;
            park_alloc = 1'b1;
            park_touch = 1'b1;
            op0_valid = 1'b1;
            op0 = (park_state == EL_TCP_PARK_NONE) ? EL_FCOP_PARK : EL_FCOP_UNPIN;
            op1_valid = (park_state == EL_TCP_PARK_NONE);
            op1 = EL_FCOP_UNPIN;
          end else begin
            advance = 1'b1;
            fin_new = fin && !is_lost;
            if (rel_start[31] && is_pkt && !dropv) pb_retx = EL_RETX_PARTIAL;
            if (own_dropv && drop_far) begin
              dir_new[EL_TCPV_TCP_LSB+EL_TCPS_DROPV] = 1'b0;
            end
            if ((r0_start == rec_dend) || is_lost) begin
              pb_vd_valid = 1'b1;
            end else begin
              r0_valid = 1'b1;
              flag_new[dir?EL_TCP_CTXF_RESTART1 : EL_TCP_CTXF_RESTART0] = 1'b0;
            end
            dir_new[EL_TCPV_NEXT_LSB+:32] = rec_fe;
            if (is_pkt && (held_count != 4'd0) && end_at_low) begin
              // reached the lowest held segment: release
              c0_valid = 1'b1;
              c0_op = EL_RSOP_RELEASE;
              c0_seq = low_seq;
              park_alloc = 1'b1;
              park_touch = 1'b1;
              op0_valid = (park_state == EL_TCP_PARK_NONE);
              op0 = EL_FCOP_PARK;
            end
          end
        end else if (start_in_window) begin
          // future segment: held, and its place kept in the flow queue
          pb_vd_valid = 1'b1;
          pb_verdict = EL_VERDICT_FREE;
          c0_valid = 1'b1;
          c0_op = EL_RSOP_HOLD;
          c0_seq = seq;
          count_new = (held_count == 4'hF) ? held_count : held_count + 4'd1;
          if (held_count == 4'd0 || (seq - low_seq) >= 32'h8000_0000) begin
            dir_new[EL_TCPV_LOW_LSB+:32] = seq;
          end
        end else begin
          // out of window
          pb_vd_valid = 1'b1;
          pb_retx = EL_RETX_OOW;
        end

        // release end: summary, tail of the compared segment, next release
        if (is_last) begin
          count_new = aux_count;
          dir_new[EL_TCPV_LOW_LSB+:32] = aux_low;
          next_after = advance ? rec_fe : next_seq;
          if (tail_wait) begin
            park_tail_keep = 1'b1;
            again_rel = 32'd0;
            if (advance ? gap_after_end : gap_after_next) begin
              r1_valid = 1'b1;
              r1_start = next_after;
              r1_end = aux_low[EL_LEN_W-1:0];
              r1_last = 1'b0;
              dir_new[EL_TCPV_NEXT_LSB+:32] = aux_low;
              flag_new[dir?EL_TCP_CTXF_RESTART1 : EL_TCP_CTXF_RESTART0] = 1'b0;
            end
          end else if (park_tail_valid) begin
            r1_valid = 1'b1;
            r1_start = next_after;
            if (advance ? (!tail_vs_end[31] && tail_vs_end != 32'd0) :
                (!tail_vs_next[31] && tail_vs_next != 32'd0)) begin
              next_after = park_tail_fe;
              tail_fin_new = park_tail_fin;
              again_rel = again_tail;
              dir_new[EL_TCPV_NEXT_LSB+:32] = park_tail_fe;
              if (advance ? (!tail_data_vs_end[31] && tail_data_vs_end != 32'd0) :
                  (!tail_data_vs_next[31] && tail_data_vs_next != 32'd0)) begin
                flag_new[dir?EL_TCP_CTXF_RESTART1 : EL_TCP_CTXF_RESTART0] = 1'b0;
              end else begin
                r1_end = r1_start[EL_LEN_W-1:0];
              end
            end else begin
              r1_start  = park_tail_dend;
              again_rel = advance ? again_end : again_next;
            end
          end else begin
            again_rel = advance ? again_end : again_next;
          end
          again = (aux_count != 4'd0) && !again_rel[31];
        end
      end

      // ----------------------------------------------------------------------
      // FIN, teardown and release continuation
      // ----------------------------------------------------------------------
      if ((fin_new || tail_fin_new) && !close_flow) begin
        dir_new[EL_TCPV_TCP_LSB+EL_TCPS_FIN] = 1'b1;
        if (other_new[EL_TCPV_TCP_LSB+EL_TCPS_FIN]) begin
          close_flow = 1'b1;
          op0_valid = 1'b1;
          op0 = EL_FCOP_CLOSE;
          c0_valid = 1'b0;
          park_alloc = 1'b0;
        end
      end

      if (is_origin && close_flow) begin
        park_drain = 1'b1;
      end

      // A segment lost to a block read or write error passes N over its
      // span and carries no frame; its pin is returned.
      if (is_lost) begin
        pb_valid  = 1'b0;
        cnt       = 7'd0;
        op1_valid = 1'b1;
        op1       = EL_FCOP_UNPIN;
      end

      if (is_last) begin
        park_touch = 1'b1;
        if (again && !close_flow) begin
          c0_valid = 1'b1;
          c0_op = EL_RSOP_RELEASE;
          c0_seq = aux_low;
        end else begin
          park_drain = 1'b1;
        end
      end

      if (close_flow) begin
        flag_new[EL_CTXF_CLOSING] = 1'b1;
        c0_valid = (count_new != 4'd0);
        c0_op = EL_RSOP_FREE;
        c0_dir = dir;
        c1_valid = (other_count_new != 4'd0);
        count_new = 4'd0;
        other_count_new = 4'd0;
        ev_valid = !is_idle_tmo;
        ev_type = EL_EVT_FLOW_END;
        ev_offset = 32'd0;
        ev_dropped = 1'b0;
        gen_dec = 1'b1;
        gen_dec_gen = view_new[EL_TCPV_GEN_LSB+:EL_GEN_W];
      end

      // The table lost this flow's context. Its generation is released, its
      // segment list is freed when the table kept its held bit, and a
      // timeout or aged load closes it as aging does. A frame starts a new
      // flow in its place, so a new flow that the frame closes at once
      // counts in no generation.
      if (lost) begin
        view_new[EL_TCPV_LOST]      = 1'b0;
        view_new[EL_TCPV_LOST_LIST] = 1'b0;
        if (lost_list) begin
          c0_valid = 1'b1;
          c0_op    = EL_RSOP_FREE;
          c0_dir   = 1'b0;
          c1_valid = 1'b1;
        end
        if (gen_inc && gen_dec) gen_inc = 1'b0;
        gen_dec     = 1'b1;
        gen_dec_gen = flow_gen;
        if (!is_frame) begin
          flag_new                  = 8'd0;
          flag_new[EL_CTXF_VALID]   = 1'b1;
          flag_new[EL_CTXF_CLOSING] = 1'b1;
          op0_valid                 = 1'b1;
          op0                       = EL_FCOP_AGE;
          op1_valid                 = 1'b1;
          op1                       = EL_FCOP_UNPIN;
        end
      end

      if (set_dropseq) begin
        dir_new[EL_TCPV_DROP_LSB+:32] = dropseq_value;
        dir_new[EL_TCPV_TCP_LSB+EL_TCPS_DROPV] = 1'b1;
      end

      dir_new[EL_TCPV_TCP_LSB+EL_TCPS_HELD_LSB+:4] = count_new;
      other_new[EL_TCPV_TCP_LSB+EL_TCPS_HELD_LSB+:4] = other_count_new;
      view_new[EL_TCPV_FLAGS_LSB+:8] = flag_new;
      if (dir) begin
        view_new[EL_TCPV_DIR_W+:EL_TCPV_DIR_W] = dir_new;
        view_new[0+:EL_TCPV_DIR_W] = other_new;
      end else begin
        view_new[0+:EL_TCPV_DIR_W] = dir_new;
        view_new[EL_TCPV_DIR_W+:EL_TCPV_DIR_W] = other_new;
      end
    end
  end

endmodule
