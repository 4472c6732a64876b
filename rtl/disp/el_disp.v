// ============================================================================
// el_disp.v : scan-job dispatcher with flow-to-engine affinity
// ============================================================================

`include "el_defs.vh"
`include "el_disp_defs.vh"

module el_disp (
    input wire clk,
    input wire rst_n,

    // scan ranges
    input  wire                tcp_valid,
    output wire                tcp_ready,
    input  wire [EL_RNG_W-1:0] tcp_rng,

    // context port
    output wire                     fc_ctx_valid,
    input  wire                     fc_ctx_ready,
    output wire                     fc_ctx_write,
    output wire [    EL_FLOW_W-1:0] fc_ctx_flow,
    output wire [EL_CTX_MASK_W-1:0] fc_ctx_mask,
    output wire [     EL_CTX_W-1:0] fc_ctx_data,
    input  wire                     fc_ctx_rvalid,
    input  wire [     EL_CTX_W-1:0] fc_ctx_rdata,

    // pins
    output wire                 fc_op_valid,
    input  wire                 fc_op_ready,
    output wire [EL_FCOP_W-1:0] fc_op,
    output wire [EL_FLOW_W-1:0] fc_op_flow,

    // engines
    output wire [         EL_ENGINES-1:0] dfa_valid,
    input  wire [         EL_ENGINES-1:0] dfa_ready,
    output wire [EL_ENGINES*EL_JOB_W-1:0] dfa_job,
    input  wire                           dfa_end_valid,
    output wire                           dfa_end_ready,
    input  wire [           EL_END_W-1:0] dfa_end,

    // finished packets
    output wire                 act_valid,
    input  wire                 act_ready,
    output wire [EL_DONE_W-1:0] act_done,

    // generations
    input  wire [5:0] gen_ndfa,
    input  wire [1:0] gen_drain,
    output wire [1:0] gen_busy,
    output wire       idle
);

  // ==========================================================================
  // Range intake
  // ==========================================================================
  wire                dsp_in_valid;
  wire                dsp_in_pop;
  wire [EL_RNG_W-1:0] dsp_in;
  wire [         1:0] dsp_in_count;

  el_fifo #(
      .WIDTH(EL_RNG_W),
      .DEPTH(2)
  ) u_ranges (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tcp_valid),
      .in_ready (tcp_ready),
      .in_data  (tcp_rng),
      .out_valid(dsp_in_valid),
      .out_ready(dsp_in_pop),
      .out_data (dsp_in),
      .count    (dsp_in_count)
  );

  wire [EL_GEN_W-1:0] dsp_in_gen = dsp_in[EL_RNG_GEN_LSB+:EL_GEN_W];
  wire dsp_in_restart = dsp_in[EL_RNG_RESTART_LSB];
  wire [2:0] dsp_in_ndfa = gen_ndfa[dsp_in_gen*3+:3];
  wire dsp_in_read = !dsp_in_restart && (dsp_in_ndfa != 3'd0);
  // The drain is taken from a register, so a range of a slot may still pass
  // the intake in the first cycle of its drain. gen_busy counts such a range
  // below, and el_csr sees the slot busy until it has been built.
  reg [1:0] dsp_drain_s1;
  wire dsp_in_hold = dsp_drain_s1[dsp_in_gen];

  // ==========================================================================
  // Replace loads
  // ==========================================================================
  // A slot's load count advances when its drain ends, that is when a replace
  // load has overwritten it. Saved states carry the count they were written
  // under, and a state of an older count is not used.
  reg [1:0] dsp_drain_s2;
  reg [DISP_LOAD_W-1:0] dsp_load[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsp_drain_s1 <= 2'b00;
      dsp_drain_s2 <= 2'b00;
      dsp_load[0]  <= {DISP_LOAD_W{1'b0}};
      dsp_load[1]  <= {DISP_LOAD_W{1'b0}};
    end else begin
      dsp_drain_s1 <= gen_drain;
      dsp_drain_s2 <= dsp_drain_s1;
      if (dsp_drain_s2[0] && !dsp_drain_s1[0]) dsp_load[0] <= dsp_load[0] + 1'b1;
      if (dsp_drain_s2[1] && !dsp_drain_s1[1]) dsp_load[1] <= dsp_load[1] + 1'b1;
    end
  end

  // ==========================================================================
  // Context reads
  // ==========================================================================
  wire dsp_info_ready;
  // Reads and state writes share the port in one order, so a read issued
  // after a write was taken returns the written state.
  reg [2:0] dsp_reads_out;
  wire dsp_pend_ready;
  wire dsp_wr_valid;
  wire trk_write_wait;
  wire [EL_FLOW_W-1:0] dsp_wr_flow;
  wire [EL_CTX_MASK_W-1:0] dsp_wr_mask;
  wire [EL_CTX_W-1:0] dsp_wr_data;
  wire dsp_leave_wait = dfa_end_valid && (dfa_end[EL_END_KIND_LSB] == EL_END_KIND_LEAVE[0]);
  wire       dsp_rd_valid = dsp_in_valid && !dsp_in_hold && dsp_in_read && dsp_pend_ready &&
                            (dsp_reads_out < DISP_READS[2:0]) && !trk_write_wait && !dsp_leave_wait &&
                            dsp_info_ready;
  wire dsp_rd_fire = dsp_rd_valid && fc_ctx_ready;

  assign fc_ctx_valid = dsp_wr_valid || dsp_rd_valid;
  assign fc_ctx_write = dsp_wr_valid;
  assign fc_ctx_flow = dsp_wr_valid ? dsp_wr_flow : dsp_in[EL_RNG_FLOW_LSB+:EL_FLOW_W];
  assign fc_ctx_mask = dsp_wr_mask;
  assign fc_ctx_data = dsp_wr_data;

  assign dsp_in_pop = dsp_in_valid && !dsp_in_hold && dsp_pend_ready &&
                      (dsp_in_read ? dsp_rd_fire : 1'b1);

  // range identity of each read, in read order
  wire                  dsp_info_valid;
  wire [DISP_RID_W-1:0] dsp_info;
  wire [           2:0] dsp_info_count;

  el_fifo #(
      .WIDTH(DISP_RID_W),
      .DEPTH(DISP_READS)
  ) u_read_info (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dsp_rd_fire),
      .in_ready(dsp_info_ready),
      .in_data({
        dsp_in[EL_RNG_EPOCH_LSB+:EL_EPOCH_W],
        dsp_in[EL_RNG_GEN_LSB+:EL_GEN_W],
        dsp_in[EL_RNG_FLOW_LSB+:EL_FLOW_W]
      }),
      .out_valid(dsp_info_valid),
      .out_ready(fc_ctx_rvalid),
      .out_data(dsp_info),
      .count(dsp_info_count)
  );

  // Saved states wait here until their range is built. A leave taken after
  // the read was issued overrides the stream's state in place; leaves wait
  // while a read is in flight, so no read returns from before a leave that
  // was already taken.
  reg     [    DISP_READS-1:0] sv_valid;
  reg     [               1:0] sv_head;
  reg     [               1:0] sv_tail;
  reg     [    DISP_RID_W-1:0] sv_id                                             [0:DISP_READS-1];
  reg     [2*DISP_SAVED_W-1:0] sv_ctx                                            [0:DISP_READS-1];
  reg     [               7:0] sv_over                                           [0:DISP_READS-1];
  reg     [               7:0] sv_over_ok                                        [0:DISP_READS-1];
  reg     [  8*EL_STATE_W-1:0] sv_over_st                                        [0:DISP_READS-1];
  wire                         dsp_saved_valid = sv_valid[sv_head];
  wire                         dsp_saved_pop;
  wire                         trk_leave_valid;
  wire    [     EL_FLOW_W-1:0] trk_leave_flow;
  wire                         trk_leave_dir;
  wire    [  EL_DFA_IDX_W-1:0] trk_leave_dfa;
  wire    [    EL_STATE_W-1:0] trk_leave_state;
  wire    [      EL_GEN_W-1:0] trk_leave_gen;
  wire    [    EL_EPOCH_W-1:0] trk_leave_epoch;
  wire    [               2:0] trk_leave_stream = {trk_leave_dir, trk_leave_dfa};
  integer                      sj;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_valid <= {DISP_READS{1'b0}};
      sv_head  <= 2'd0;
      sv_tail  <= 2'd0;
      for (sj = 0; sj < DISP_READS; sj = sj + 1) sv_over[sj] <= 8'd0;
    end else begin
      for (sj = 0; sj < DISP_READS; sj = sj + 1) begin
        if (trk_leave_valid && sv_valid[sj] &&
            sv_id[sj][DISP_RID_FLOW_LSB+:EL_FLOW_W] == trk_leave_flow) begin
          sv_over[sj][trk_leave_stream] <= 1'b1;
        end
      end
      if (fc_ctx_rvalid) begin
        sv_valid[sv_tail] <= 1'b1;
        sv_over[sv_tail]  <= 8'd0;
        sv_tail           <= sv_tail + 1'b1;
      end
      if (dsp_saved_pop) begin
        sv_valid[sv_head] <= 1'b0;
        sv_head           <= sv_head + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (sj = 0; sj < DISP_READS; sj = sj + 1) begin
      if (trk_leave_valid && sv_valid[sj] &&
          sv_id[sj][DISP_RID_FLOW_LSB+:EL_FLOW_W] == trk_leave_flow) begin
        sv_over_ok[sj][trk_leave_stream] <=
            (sv_id[sj][DISP_RID_GEN_LSB+:EL_GEN_W] == trk_leave_gen) &&
            (sv_id[sj][DISP_RID_EPOCH_LSB+:EL_EPOCH_W] == trk_leave_epoch);
        sv_over_st[sj][trk_leave_stream*EL_STATE_W+:EL_STATE_W] <= trk_leave_state;
      end
    end
    if (fc_ctx_rvalid) begin
      sv_id[sv_tail] <= dsp_info;
      sv_ctx[sv_tail] <= {
        fc_ctx_rdata[EL_CTX_STAG1_LSB+:8],
        fc_ctx_rdata[EL_CTX_STATES1_LSB+:64],
        fc_ctx_rdata[EL_CTX_STAG0_LSB+:8],
        fc_ctx_rdata[EL_CTX_STATES0_LSB+:64]
      };
    end
  end

  wire [2*DISP_SAVED_W-1:0] dsp_saved = sv_ctx[sv_head];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dsp_reads_out <= 3'd0;
    else dsp_reads_out <= dsp_reads_out + {2'd0, dsp_rd_fire} - {2'd0, dsp_saved_pop};
  end

  // reads issued and not yet returned
  reg [2:0] dsp_in_flight;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dsp_in_flight <= 3'd0;
    else dsp_in_flight <= dsp_in_flight + {2'd0, dsp_rd_fire} - {2'd0, fc_ctx_rvalid};
  end

  // ==========================================================================
  // Pending ranges
  // ==========================================================================
  wire                dsp_pend_valid;
  wire                dsp_pend_pop;
  wire [EL_RNG_W+3:0] dsp_pend;
  wire [         2:0] dsp_pend_count;

  el_fifo #(
      .WIDTH(EL_RNG_W + 4),
      .DEPTH(DISP_READS + 2)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dsp_in_pop),
      .in_ready (dsp_pend_ready),
      .in_data  ({dsp_in_read, dsp_in_ndfa, dsp_in}),
      .out_valid(dsp_pend_valid),
      .out_ready(dsp_pend_pop),
      .out_data (dsp_pend),
      .count    (dsp_pend_count)
  );

  wire [EL_RNG_W-1:0] bld_rng = dsp_pend[EL_RNG_W-1:0];
  wire [2:0] bld_ndfa = dsp_pend[EL_RNG_W+:3];
  wire bld_read = dsp_pend[EL_RNG_W+3];
  wire [EL_FLOW_W-1:0] bld_flow = bld_rng[EL_RNG_FLOW_LSB+:EL_FLOW_W];
  wire bld_dir = bld_rng[EL_RNG_DIR_LSB];
  wire [EL_GEN_W-1:0] bld_gen = bld_rng[EL_RNG_GEN_LSB+:EL_GEN_W];
  wire [EL_EPOCH_W-1:0] bld_epoch = bld_rng[EL_RNG_EPOCH_LSB+:EL_EPOCH_W];
  wire bld_restart = bld_rng[EL_RNG_RESTART_LSB];
  wire bld_last = bld_rng[EL_RNG_LAST_LSB];
  wire [DISP_SAVED_W-1:0] bld_saved = bld_dir ? dsp_saved[DISP_SAVED_W+:DISP_SAVED_W] :
                                                dsp_saved[0+:DISP_SAVED_W];

  // binding of the range at the head, made below
  reg bind_valid;
  reg [EL_ENGINE_W-1:0] bind_engine;
  wire [EL_ENGINE_W-1:0] bld_engine = bind_engine;

  // ==========================================================================
  // Job builder
  // ==========================================================================
  reg [2:0] bld_index;
  reg [EL_JOB_TAG_W-1:0] bld_slot;
  wire trk_slot_valid;
  wire [EL_JOB_TAG_W-1:0] trk_slot_id;
  wire [EL_ENGINES-1:0] out_free;
  wire [EL_ENGINES-1:0] out_leave_taken;

  // Open packets
  // A frame that overlapped held bytes sends its tail range after the ranges
  // of the re-injected segments and of other flows, so its slot is kept by
  // packet id until the range with last comes.
  reg [DISP_OPEN-1:0] opn_valid;
  reg [EL_PKT_ID_W-1:0] opn_pkt[0:DISP_OPEN-1];
  reg [EL_JOB_TAG_W-1:0] opn_slot[0:DISP_OPEN-1];
  reg opn_hit;
  reg [DISP_OPEN_W-1:0] opn_hit_index;
  reg [EL_JOB_TAG_W-1:0] opn_hit_slot;
  reg opn_free;
  reg [DISP_OPEN_W-1:0] opn_free_index;
  wire [EL_PKT_ID_W-1:0] bld_pkt = bld_rng[EL_RNG_PKT_LSB+:EL_PKT_ID_W];

  integer oi;
  always @(*) begin
    opn_hit        = 1'b0;
    opn_hit_index  = {DISP_OPEN_W{1'b0}};
    opn_hit_slot   = {EL_JOB_TAG_W{1'b0}};
    opn_free       = 1'b0;
    opn_free_index = {DISP_OPEN_W{1'b0}};
    for (oi = DISP_OPEN - 1; oi >= 0; oi = oi - 1) begin
      if (opn_valid[oi] && (opn_pkt[oi] == bld_pkt)) begin
        opn_hit       = 1'b1;
        opn_hit_index = oi[DISP_OPEN_W-1:0];
        opn_hit_slot  = opn_slot[oi];
      end
      if (!opn_valid[oi]) begin
        opn_free       = 1'b1;
        opn_free_index = oi[DISP_OPEN_W-1:0];
      end
    end
  end

  wire bld_has_saved = !bld_read || dsp_saved_valid;
  wire bld_first = (bld_index == 3'd0);
  wire bld_need_slot = bld_first && !opn_hit;
  wire bld_need_open = !opn_hit && !bld_last;
  wire bld_slot_ok = (!bld_need_slot || trk_slot_valid) && (!bld_need_open || opn_free);
  wire bld_no_jobs = (bld_ndfa == 3'd0);
  wire bld_go        = dsp_pend_valid && bld_has_saved && bld_slot_ok &&
                       (bld_no_jobs || (bind_valid && out_free[bld_engine]));
  wire bld_final = bld_no_jobs || (bld_index + 1'b1 == bld_ndfa);
  wire [EL_JOB_TAG_W-1:0] bld_tag = !bld_first ? bld_slot : opn_hit ? opn_hit_slot : trk_slot_id;

  assign dsp_pend_pop  = bld_go && bld_final;
  assign dsp_saved_pop = bld_go && bld_final && bld_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bld_index <= 3'd0;
      opn_valid <= {DISP_OPEN{1'b0}};
    end else if (bld_go) begin
      bld_index <= bld_final ? 3'd0 : bld_index + 1'b1;
      if (bld_final && opn_hit && bld_last) begin
        opn_valid[opn_hit_index] <= 1'b0;
      end else if (bld_final && bld_need_open) begin
        opn_valid[opn_free_index] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (bld_go && bld_first) begin
      bld_slot <= bld_tag;
    end
    if (bld_go && bld_final && bld_need_open) begin
      opn_pkt[opn_free_index]  <= bld_pkt;
      opn_slot[opn_free_index] <= bld_first ? bld_tag : bld_slot;
    end
  end

  // start state of the stream: a recent leave wins over the context read
  wire [EL_DFA_IDX_W-1:0] bld_dfa = bld_index[EL_DFA_IDX_W-1:0];
  wire [EL_STATE_W-1:0] bld_ctx_word = bld_saved[bld_dfa*EL_STATE_W+:EL_STATE_W];
  wire [EL_STATE_W-1:0] bld_ctx_state = {{DISP_LOAD_W{1'b0}}, bld_ctx_word[DISP_LOAD_LSB-1:0]};
  wire [DISP_LOAD_W-1:0] bld_ctx_load = bld_ctx_word[DISP_LOAD_LSB+:DISP_LOAD_W];
  wire [7:0] bld_tagbyte = bld_saved[4*EL_STATE_W+:8];
  wire bld_ctx_ok = bld_tagbyte[EL_STAG_VALID] && (bld_ctx_load == dsp_load[bld_gen]) &&
                    (bld_tagbyte[EL_STAG_GEN] == bld_gen[0]) &&
                    (bld_tagbyte[EL_STAG_EPOCH_LSB+:EL_STAG_EPOCH_W] == bld_epoch[EL_STAG_EPOCH_W-1:0]);

  wire [2:0] bld_stream = {bld_dir, bld_dfa};
  wire bld_over = bld_read && sv_over[sv_head][bld_stream];
  wire bld_over_ok = sv_over_ok[sv_head][bld_stream];
  wire bld_svalid = !bld_restart && (bld_over ? bld_over_ok : bld_ctx_ok);
  wire [EL_STATE_W-1:0] bld_state   = bld_over ? sv_over_st[sv_head][bld_stream*EL_STATE_W+:EL_STATE_W] :
                                                 bld_ctx_state;

  wire [EL_JOB_W-1:0] bld_job = {
    bld_tag,
    bld_svalid ? bld_state : {EL_STATE_W{1'b0}},
    bld_svalid,
    bld_restart,
    bld_epoch,
    bld_gen,
    bld_rng[EL_RNG_SOFF_LSB+:32],
    bld_rng[EL_RNG_LEN_LSB+:EL_LEN_W],
    bld_rng[EL_RNG_OFF_LSB+:EL_OFF_W],
    bld_dfa,
    bld_dir,
    bld_flow,
    bld_rng[EL_RNG_PKT_LSB+:EL_PKT_ID_W]
  };

  // ==========================================================================
  // Flow binding
  // ==========================================================================
  // A flow holds its engine while it has jobs in flight or streams resident
  // there. The table counts these holds per flow: a range adds its jobs, and
  // the track drops one hold for each job end of a resident stream and each
  // leave. A flow with no hold goes to the least-loaded engine. Updates pass
  // one read-modify-write a cycle, drops first; a read in the cycle of a
  // write to the same row takes the written row.
  // Each range also records its epoch. A leave of another epoch is stale:
  // its connection has ended, and its state write would hide the states of
  // the newer one, which the direction's tag byte then names.
  wire trk_drop_valid;
  wire [EL_FLOW_W-1:0] trk_drop_flow;
  wire trk_drop_leave;
  wire [DISP_BIND_EPOCH_W-1:0] trk_drop_epoch;
  wire trk_job_done;
  wire [EL_ENGINE_W-1:0] trk_job_done_engine;

  reg bind_init_done;
  reg [DISP_BIND_ROW_W-1:0] bind_init_row;
  reg bind_pending;
  reg bind_w_valid;
  reg bind_w_drop;
  reg bind_w_leave;
  reg [DISP_BIND_EPOCH_W-1:0] bind_w_epoch;
  reg [EL_FLOW_W-1:0] bind_w_flow;
  reg [2:0] bind_w_add;
  reg bind_last_valid;
  reg [DISP_BIND_ROW_W-1:0] bind_last_row;
  reg [DISP_BIND_WORD_W-1:0] bind_last_word;
  wire [DISP_BIND_WORD_W-1:0] bind_rdata;
  reg [EL_ENGINE_W-1:0] bind_least;

  wire bind_req = bind_init_done && dsp_pend_valid && (bld_index == 3'd0) && !bld_no_jobs &&
                  !bind_valid && !bind_pending && !trk_drop_valid;
  wire bind_read = trk_drop_valid || bind_req;
  wire [EL_FLOW_W-1:0] bind_read_flow = trk_drop_valid ? trk_drop_flow : bld_flow;

  wire [DISP_BIND_ROW_W-1:0] bind_w_row = bind_w_flow[EL_FLOW_W-1:DISP_BIND_SEL_W];
  wire [DISP_BIND_SEL_W-1:0] bind_w_sel = bind_w_flow[DISP_BIND_SEL_W-1:0];
  wire [DISP_BIND_WORD_W-1:0] bind_old_word = (bind_last_valid && (bind_last_row == bind_w_row)) ?
                                              bind_last_word : bind_rdata;
  wire [DISP_BIND_W-1:0] bind_old = bind_old_word[bind_w_sel*DISP_BIND_W+:DISP_BIND_W];
  wire [DISP_HOLD_W-1:0] bind_old_holds = bind_old[DISP_BIND_HOLD_LSB+:DISP_HOLD_W];
  wire [EL_ENGINE_W-1:0] bind_new_engine =
      (bind_w_drop || (bind_old_holds != {DISP_HOLD_W{1'b0}})) ?
      bind_old[DISP_BIND_ENG_LSB+:EL_ENGINE_W] : bind_least;
  wire [DISP_HOLD_W-1:0] bind_new_holds = bind_w_drop ?
      bind_old_holds - {{(DISP_HOLD_W - 1) {1'b0}}, 1'b1} :
      bind_old_holds + {{(DISP_HOLD_W - 3) {1'b0}}, bind_w_add};
  wire [DISP_BIND_EPOCH_W-1:0] bind_old_epoch = bind_old[DISP_BIND_EPOCH_LSB+:DISP_BIND_EPOCH_W];
  wire [DISP_BIND_EPOCH_W-1:0] bind_new_epoch = bind_w_drop ? bind_old_epoch : bind_w_epoch;
  wire [DISP_BIND_W-1:0] bind_new = {bind_new_epoch, bind_new_engine, bind_new_holds};
  wire bind_leave_stale = bind_w_valid && bind_w_leave && (bind_old_epoch != bind_w_epoch);

  reg [DISP_BIND_WORD_W-1:0] bind_new_word;
  always @(*) begin
    bind_new_word = bind_old_word;
    bind_new_word[bind_w_sel*DISP_BIND_W+:DISP_BIND_W] = bind_new;
  end

  wire bind_done = bind_w_valid && !bind_w_drop;

  el_ram_1r1w #(
      .WIDTH(DISP_BIND_WORD_W),
      .DEPTH(DISP_BIND_ROWS)
  ) u_bind (
      .clk  (clk),
      .re   (bind_read),
      .raddr(bind_read_flow[EL_FLOW_W-1:DISP_BIND_SEL_W]),
      .rdata(bind_rdata),
      .we   (bind_w_valid || !bind_init_done),
      .waddr(bind_init_done ? bind_w_row : bind_init_row),
      .wdata(bind_init_done ? bind_new_word : {DISP_BIND_WORD_W{1'b0}})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_init_done  <= 1'b0;
      bind_init_row   <= {DISP_BIND_ROW_W{1'b0}};
      bind_pending    <= 1'b0;
      bind_valid      <= 1'b0;
      bind_w_valid    <= 1'b0;
      bind_last_valid <= 1'b0;
    end else begin
      if (!bind_init_done) begin
        bind_init_row <= bind_init_row + 1'b1;
        if (&bind_init_row) bind_init_done <= 1'b1;
      end
      bind_w_valid    <= bind_read;
      bind_last_valid <= bind_w_valid;
      if (bind_req) bind_pending <= 1'b1;
      else if (bind_done) bind_pending <= 1'b0;
      if (bind_done) bind_valid <= 1'b1;
      else if (bld_go && bld_final) bind_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (bind_read) begin
      bind_w_drop  <= trk_drop_valid;
      bind_w_leave <= trk_drop_valid && trk_drop_leave;
      bind_w_epoch <= trk_drop_valid ? trk_drop_epoch :
                                       bld_epoch[DISP_BIND_EPOCH_W-1:0];
      bind_w_flow  <= bind_read_flow;
      bind_w_add   <= bld_ndfa;
    end
    if (bind_w_valid) begin
      bind_last_row  <= bind_w_row;
      bind_last_word <= bind_new_word;
    end
    if (bind_done) bind_engine <= bind_new_engine;
  end

  // ==========================================================================
  // Engine load
  // ==========================================================================
  // Jobs bound to each engine and not yet ended. The least-loaded engine is
  // found by a tree of four compare levels and registered; ties go to the
  // first engine after a start that advances every cycle.
  localparam integer LEAST_KEY_W = DISP_ELOAD_W + EL_ENGINE_W;

  reg [DISP_ELOAD_W-1:0] eng_load[0:EL_ENGINES-1];
  reg [EL_ENGINE_W-1:0] eng_rotate;
  reg [LEAST_KEY_W-1:0] least_key[0:2*EL_ENGINES-2];
  reg [EL_ENGINE_W-1:0] least_index[0:2*EL_ENGINES-2];
  integer le;

  always @(*) begin
    for (le = 0; le < EL_ENGINES; le = le + 1) begin
      least_key[EL_ENGINES-1+le]   = {eng_load[le], le[EL_ENGINE_W-1:0] - eng_rotate};
      least_index[EL_ENGINES-1+le] = le[EL_ENGINE_W-1:0];
    end
    for (le = EL_ENGINES - 2; le >= 0; le = le - 1) begin
      if (least_key[2*le+2] < least_key[2*le+1]) begin
        least_key[le]   = least_key[2*le+2];
        least_index[le] = least_index[2*le+2];
      end else begin
        least_key[le]   = least_key[2*le+1];
        least_index[le] = least_index[2*le+1];
      end
    end
  end

  genvar gl;
  generate
    for (gl = 0; gl < EL_ENGINES; gl = gl + 1) begin : g_load
      wire load_add = bind_done && (bind_new_engine == gl);
      wire load_sub = trk_job_done && (trk_job_done_engine == gl);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          eng_load[gl] <= {DISP_ELOAD_W{1'b0}};
        end else begin
          eng_load[gl] <= eng_load[gl] +
              (load_add ? {{(DISP_ELOAD_W - 3) {1'b0}}, bind_w_add} : {DISP_ELOAD_W{1'b0}}) -
              (load_sub ? {{(DISP_ELOAD_W - 1) {1'b0}}, 1'b1} : {DISP_ELOAD_W{1'b0}});
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_rotate <= {EL_ENGINE_W{1'b0}};
      bind_least <= {EL_ENGINE_W{1'b0}};
    end else begin
      eng_rotate <= eng_rotate + 1'b1;
      bind_least <= least_index[0];
    end
  end

  // ==========================================================================
  // Engine output registers
  // ==========================================================================
  // One job waits per engine. A leave of its stream patches its start state
  // in place.
  reg [EL_ENGINES-1:0] out_valid;
  reg [EL_JOB_W-1:0] out_job[0:EL_ENGINES-1];

  genvar ge;
  generate
    for (ge = 0; ge < EL_ENGINES; ge = ge + 1) begin : g_out
      wire out_load = bld_go && !bld_no_jobs && (bld_engine == ge);
      wire [EL_JOB_W-1:0] out_cur = out_load ? bld_job : out_job[ge];
      wire out_leave_hit = trk_leave_valid &&
                           (out_cur[EL_JOB_FLOW_LSB+:EL_FLOW_W] == trk_leave_flow) &&
                           (out_cur[EL_JOB_DIR_LSB] == trk_leave_dir) &&
                           (out_cur[EL_JOB_DFA_LSB+:EL_DFA_IDX_W] == trk_leave_dfa) &&
                           !out_cur[EL_JOB_RESTART_LSB];
      wire out_leave_ok = (out_cur[EL_JOB_GEN_LSB+:EL_GEN_W] == trk_leave_gen) &&
                          (out_cur[EL_JOB_EPOCH_LSB+:EL_EPOCH_W] == trk_leave_epoch);

      assign out_free[ge] = !out_valid[ge] || dfa_ready[ge];
      assign out_leave_taken[ge] = out_valid[ge] && dfa_ready[ge] && dsp_leave_wait &&
                                   (out_job[ge][EL_JOB_FLOW_LSB+:EL_FLOW_W] ==
                                    dfa_end[EL_END_FLOW_LSB+:EL_FLOW_W]) &&
                                   (out_job[ge][EL_JOB_DIR_LSB] == dfa_end[EL_END_DIR_LSB]) &&
                                   (out_job[ge][EL_JOB_DFA_LSB+:EL_DFA_IDX_W] ==
                                    dfa_end[EL_END_DFA_LSB+:EL_DFA_IDX_W]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) out_valid[ge] <= 1'b0;
        else if (out_load) out_valid[ge] <= 1'b1;
        else if (dfa_ready[ge]) out_valid[ge] <= 1'b0;
      end

      always @(posedge clk) begin
        if (out_load || (out_valid[ge] && !dfa_ready[ge])) begin
          out_job[ge] <= out_cur;
          if (out_leave_hit) begin
            out_job[ge][EL_JOB_SVALID_LSB] <= out_leave_ok;
            out_job[ge][EL_JOB_STATE_LSB+:EL_STATE_W] <= out_leave_ok ? trk_leave_state :
                                                        {EL_STATE_W{1'b0}};
          end
        end
      end

      assign dfa_valid[ge] = out_valid[ge];
      assign dfa_job[ge*EL_JOB_W+:EL_JOB_W] = out_job[ge];
    end
  endgenerate

  // ==========================================================================
  // Generation use
  // ==========================================================================
  // Ranges of each slot between the intake and the end of their build. The
  // track counts their jobs from the first build cycle on.
  reg [DISP_PEND_W-1:0] dsp_gen_pend[0:1];
  wire [1:0] dsp_gen_queued;
  wire [1:0] trk_gen_busy;

  genvar gq;
  generate
    for (gq = 0; gq < 2; gq = gq + 1) begin : g_queued
      wire pend_add = dsp_in_pop && (dsp_in_gen == gq);
      wire pend_sub = dsp_pend_pop && (bld_gen == gq);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dsp_gen_pend[gq] <= {DISP_PEND_W{1'b0}};
        end else begin
          dsp_gen_pend[gq] <= dsp_gen_pend[gq] +
              (pend_add ? {{(DISP_PEND_W - 1) {1'b0}}, 1'b1} : {DISP_PEND_W{1'b0}}) -
              (pend_sub ? {{(DISP_PEND_W - 1) {1'b0}}, 1'b1} : {DISP_PEND_W{1'b0}});
        end
      end
      assign dsp_gen_queued[gq] = (dsp_gen_pend[gq] != {DISP_PEND_W{1'b0}}) ||
                                  (dsp_in_valid && (dsp_in_gen == gq) && !dsp_drain_s1[gq]);
    end
  endgenerate

  assign gen_busy = trk_gen_busy | dsp_gen_queued;

  // ==========================================================================
  // Completion tracking
  // ==========================================================================
  wire trk_end_ready;
  wire trk_busy;
  // A leave is not taken in the cycle its stream's job is taken by the
  // engine: the engine still counts the stream resident then, and the job
  // leaves with its start state unpatched.
  wire dsp_end_ok = !dsp_leave_wait || ((dsp_in_flight == 3'd0) && !(|out_leave_taken));

  el_disp_track u_track (
      .clk(clk),
      .rst_n(rst_n),
      .slot_valid(trk_slot_valid),
      .slot_take(bld_go && bld_first && bld_need_slot),
      .slot_id(trk_slot_id),
      .slot_open(bld_go && bld_first && bld_need_slot),
      .slot_info({
        bld_epoch,
        bld_rng[EL_RNG_SEQ_LSB+:32],
        bld_rng[EL_RNG_SLOT_LSB+:EL_SLOT_W],
        bld_gen,
        bld_dir,
        bld_flow,
        bld_rng[EL_RNG_PKT_LSB+:EL_PKT_ID_W]
      }),
      .slot_jobs(bld_first ? bld_ndfa : 3'd0),
      .slot_last(bld_final && bld_last),
      .slot_add_id(bld_tag),
      .slot_add(bld_go && (bld_first || bld_final)),
      .slot_gen(bld_gen),
      .gen_load({dsp_load[1], dsp_load[0]}),
      .slot_engine_we(bld_go && bld_first && !bld_no_jobs),
      .slot_engine(bld_engine),
      .drop_valid(trk_drop_valid),
      .drop_flow(trk_drop_flow),
      .drop_leave(trk_drop_leave),
      .drop_epoch(trk_drop_epoch),
      .job_done(trk_job_done),
      .job_done_engine(trk_job_done_engine),
      .end_valid(dfa_end_valid && dsp_end_ok),
      .end_ready(trk_end_ready),
      .end_rec(dfa_end),
      .leave_valid(trk_leave_valid),
      .leave_flow(trk_leave_flow),
      .leave_dir(trk_leave_dir),
      .leave_dfa(trk_leave_dfa),
      .leave_state(trk_leave_state),
      .leave_gen(trk_leave_gen),
      .leave_epoch(trk_leave_epoch),
      .leave_stale(bind_leave_stale),
      .write_wait(trk_write_wait),
      .ctx_valid(dsp_wr_valid),
      .ctx_ready(fc_ctx_ready),
      .ctx_flow(dsp_wr_flow),
      .ctx_mask(dsp_wr_mask),
      .ctx_data(dsp_wr_data),
      .op_valid(fc_op_valid),
      .op_ready(fc_op_ready),
      .op(fc_op),
      .op_flow(fc_op_flow),
      .done_valid(act_valid),
      .done_ready(act_ready),
      .done(act_done),
      .gen_busy(trk_gen_busy),
      .busy(trk_busy)
  );

  assign dfa_end_ready = trk_end_ready && dsp_end_ok;

  // ==========================================================================
  // Idle
  // ==========================================================================
  assign idle = !dsp_in_valid && !dsp_pend_valid && !(|out_valid) && !trk_busy &&
                (dsp_reads_out == 3'd0);

  // fill levels kept for their full width only
  /* verilator lint_off UNUSEDSIGNAL */
  wire dsp_unused = ^{dsp_in_count, dsp_info_count, dsp_pend_count, dsp_info_valid, fc_ctx_rdata};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
