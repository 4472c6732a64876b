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
    input  wire [1:0] gen_live,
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

  wire [EL_PKT_ID_W-1:0] bld_pkt = dsp_in[EL_RNG_PKT_LSB+:EL_PKT_ID_W];
  wire [EL_FLOW_W-1:0] bld_flow = dsp_in[EL_RNG_FLOW_LSB+:EL_FLOW_W];
  wire bld_dir = dsp_in[EL_RNG_DIR_LSB];
  wire [EL_LEN_W-1:0] bld_range_len = dsp_in[EL_RNG_LEN_LSB+:EL_LEN_W];
  wire [EL_GEN_W-1:0] bld_gen = dsp_in[EL_RNG_GEN_LSB+:EL_GEN_W];
  wire [EL_EPOCH_W-1:0] bld_epoch = dsp_in[EL_RNG_EPOCH_LSB+:EL_EPOCH_W];
  wire bld_restart = dsp_in[EL_RNG_RESTART_LSB];
  wire bld_last = dsp_in[EL_RNG_LAST_LSB];
  wire [2:0] bld_ndfa = gen_ndfa[bld_gen*3+:3];
  wire bld_no_jobs = (bld_ndfa == 3'd0);

  // ranges held per slot
  reg [1:0] dsp_in_gen_count[0:1];
  wire [1:0] dsp_in_held;
  wire [EL_GEN_W-1:0] dsp_take_gen = tcp_rng[EL_RNG_GEN_LSB+:EL_GEN_W];

  genvar gh;
  generate
    for (gh = 0; gh < 2; gh = gh + 1) begin : g_held
      wire take = tcp_valid && tcp_ready && (dsp_take_gen == gh);
      wire leave = dsp_in_pop && (bld_gen == gh);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) dsp_in_gen_count[gh] <= 2'd0;
        else dsp_in_gen_count[gh] <= dsp_in_gen_count[gh] + {1'b0, take} - {1'b0, leave};
      end
      assign dsp_in_held[gh] = (dsp_in_gen_count[gh] != 2'd0);
    end
  endgenerate

  // The drain is taken from a register, so a range of a slot may still be
  // bound in the first cycle of its drain. gen_busy counts such a range
  // below, and el_csr sees the slot busy until its jobs have ended.
  reg [1:0] dsp_drain_s1;
  wire dsp_in_hold = dsp_drain_s1[bld_gen];

  // ==========================================================================
  // Image numbers
  // ==========================================================================
  // Each slot numbers its images, and a saved state is used only under the
  // number it was written with. The number changes when a replace drain
  // ends. A number under which the slot was busy since it last held no live
  // flow may still sit in the context of an idle flow, so it is never taken
  // again until then. The next number is searched one step a cycle, and the
  // slot reads busy until the search holds a free number, so a replace load
  // waits when all numbers are in use.
  reg [1:0] dsp_drain_s2;
  reg [DISP_IMAGE_W-1:0] dsp_image[0:1];
  reg [DISP_IMAGES-1:0] dsp_used[0:1];
  reg [DISP_IMAGE_W-1:0] dsp_next[0:1];
  wire [1:0] dsp_next_free;
  wire [1:0] trk_gen_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsp_drain_s1 <= 2'b00;
      dsp_drain_s2 <= 2'b00;
    end else begin
      dsp_drain_s1 <= gen_drain;
      dsp_drain_s2 <= dsp_drain_s1;
    end
  end

  genvar gi;
  generate
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_image
      wire [DISP_IMAGES-1:0] current = {{(DISP_IMAGES - 1) {1'b0}}, 1'b1} << dsp_image[gi];
      wire [DISP_IMAGES-1:0] free = ~dsp_used[gi] & ~current;
      wire drain_end = dsp_drain_s2[gi] && !dsp_drain_s1[gi];

      assign dsp_next_free[gi] = free[dsp_next[gi]];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dsp_image[gi] <= {DISP_IMAGE_W{1'b0}};
          dsp_next[gi]  <= {{(DISP_IMAGE_W - 1) {1'b0}}, 1'b1};
          dsp_used[gi]  <= {DISP_IMAGES{1'b0}};
        end else begin
          if (drain_end && dsp_next_free[gi]) dsp_image[gi] <= dsp_next[gi];
          if (!dsp_next_free[gi]) dsp_next[gi] <= dsp_next[gi] + 1'b1;
          dsp_used[gi] <= ((gen_live[gi] || dsp_in_held[gi]) ? dsp_used[gi] :
                           {DISP_IMAGES{1'b0}}) |
                          (trk_gen_busy[gi] ? current : {DISP_IMAGES{1'b0}});
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Open packets
  // ==========================================================================
  // A frame that overlapped held bytes sends its tail range after the ranges
  // of the re-injected segments and of other flows, so its slot is kept by
  // packet id until the range with last comes. The tail range is counted in
  // the engine load with the first range's length, which its job ends
  // subtract.
  reg [DISP_OPEN-1:0] opn_valid;
  reg [EL_PKT_ID_W-1:0] opn_pkt[0:DISP_OPEN-1];
  reg [EL_JOB_TAG_W-1:0] opn_slot[0:DISP_OPEN-1];
  reg [EL_LEN_W-1:0] opn_len[0:DISP_OPEN-1];
  reg opn_hit;
  reg [DISP_OPEN_W-1:0] opn_hit_index;
  reg [EL_JOB_TAG_W-1:0] opn_hit_slot;
  reg [EL_LEN_W-1:0] opn_hit_len;
  reg opn_free;
  reg [DISP_OPEN_W-1:0] opn_free_index;
  reg [DISP_OPEN-1:0] opn_busy;

  integer oi;
  always @(*) begin
    opn_hit        = 1'b0;
    opn_hit_index  = {DISP_OPEN_W{1'b0}};
    opn_hit_slot   = {EL_JOB_TAG_W{1'b0}};
    opn_hit_len    = {EL_LEN_W{1'b0}};
    opn_free       = 1'b0;
    opn_free_index = {DISP_OPEN_W{1'b0}};
    for (oi = DISP_OPEN - 1; oi >= 0; oi = oi - 1) begin
      if (opn_valid[oi] && (opn_pkt[oi] == bld_pkt)) begin
        opn_hit       = 1'b1;
        opn_hit_index = oi[DISP_OPEN_W-1:0];
        opn_hit_slot  = opn_slot[oi];
        opn_hit_len   = opn_len[oi];
      end
      if (!opn_valid[oi] && !opn_busy[oi]) begin
        opn_free       = 1'b1;
        opn_free_index = oi[DISP_OPEN_W-1:0];
      end
    end
  end

  wire trk_slot_valid;
  wire [EL_JOB_TAG_W-1:0] trk_slot_id;
  wire bld_need_slot = !opn_hit;
  wire bld_need_open = !opn_hit && !bld_last;
  wire bld_slot_ok = (!bld_need_slot || trk_slot_valid) && (!bld_need_open || opn_free);
  wire [EL_JOB_TAG_W-1:0] bld_tag = opn_hit ? opn_hit_slot : trk_slot_id;
  wire [EL_LEN_W-1:0] bld_len = opn_hit ? opn_hit_len : bld_range_len;

  // binding of the range at the head, made below
  reg bind_valid;
  reg [EL_ENGINE_W-1:0] bind_engine;
  reg [EL_JOB_TAG_W-1:0] bind_newest;
  wire [EL_ENGINES-1:0] que_settled;

  // A bound range is pushed at once, since its entry in the store belongs
  // to its packet slot or open packet. The slot pair and the open table
  // change only here, so the slot seen at the binding is the one taken.
  wire bld_go = dsp_in_valid && bind_valid && bld_slot_ok;
  assign dsp_in_pop = bld_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opn_valid <= {DISP_OPEN{1'b0}};
    end else if (bld_go) begin
      if (opn_hit && bld_last) opn_valid[opn_hit_index] <= 1'b0;
      else if (bld_need_open) opn_valid[opn_free_index] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (bld_go && bld_need_open) begin
      opn_pkt[opn_free_index]  <= bld_pkt;
      opn_slot[opn_free_index] <= bld_tag;
      opn_len[opn_free_index]  <= bld_len;
    end
  end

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
  // The newest packet slot of the flow orders its done records.
  // A range of a new connection is bound only once every range of the older
  // one has its saved states: from its binding on, leaves of the older
  // connection write nothing, and a range of it that still had to read the
  // context would start from an older state. The binding is retried, with
  // the row written back unchanged, until the engine's list is empty and
  // its staged range has been read.
  wire trk_drop_valid;
  wire [EL_FLOW_W-1:0] trk_drop_flow;
  wire trk_drop_leave;
  wire [DISP_BIND_EPOCH_W-1:0] trk_drop_epoch;
  wire trk_job_done;
  wire [EL_ENGINE_W-1:0] trk_job_done_engine;
  wire [EL_LEN_W-1:0] trk_job_done_len;

  reg bind_init_done;
  reg [DISP_BIND_ROW_W-1:0] bind_init_row;
  reg bind_pending;
  reg bind_w_valid;
  reg bind_w_drop;
  reg bind_w_leave;
  reg bind_w_take;
  reg [EL_JOB_TAG_W-1:0] bind_w_slot;
  reg [DISP_BIND_EPOCH_W-1:0] bind_w_epoch;
  reg [EL_FLOW_W-1:0] bind_w_flow;
  reg [2:0] bind_w_add;
  reg bind_last_valid;
  reg [DISP_BIND_ROW_W-1:0] bind_last_row;
  reg [DISP_BIND_WORD_W-1:0] bind_last_word;
  wire [DISP_BIND_WORD_W-1:0] bind_rdata;
  reg [EL_ENGINE_W-1:0] bind_least;

  wire bind_req = bind_init_done && dsp_in_valid && !dsp_in_hold && bld_slot_ok && !bind_valid &&
                  !bind_pending && !trk_drop_valid;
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
  wire [EL_JOB_TAG_W-1:0] bind_old_newest = bind_old[DISP_BIND_NEWEST_LSB+:EL_JOB_TAG_W];
  wire [EL_JOB_TAG_W-1:0] bind_new_newest = (!bind_w_drop && bind_w_take) ? bind_w_slot :
                                                                           bind_old_newest;
  wire bind_leave_stale = bind_w_valid && bind_w_leave && (bind_old_epoch != bind_w_epoch);
  wire [EL_ENGINE_W-1:0] bind_old_engine = bind_old[DISP_BIND_ENG_LSB+:EL_ENGINE_W];
  wire bind_retry = bind_w_valid && !bind_w_drop && (bind_old_holds != {DISP_HOLD_W{1'b0}}) &&
                    (bind_old_epoch != bind_w_epoch) && !que_settled[bind_old_engine];
  wire [DISP_BIND_W-1:0] bind_new = bind_retry ? bind_old : {
    bind_new_newest, bind_new_epoch, bind_new_engine, bind_new_holds
  };

  reg [DISP_BIND_WORD_W-1:0] bind_new_word;
  always @(*) begin
    bind_new_word = bind_old_word;
    bind_new_word[bind_w_sel*DISP_BIND_W+:DISP_BIND_W] = bind_new;
  end

  wire bind_done = bind_w_valid && !bind_w_drop && !bind_retry;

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
      else if (bind_done || bind_retry) bind_pending <= 1'b0;
      if (bind_done) bind_valid <= 1'b1;
      else if (bld_go) bind_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (bind_read) begin
      bind_w_drop  <= trk_drop_valid;
      bind_w_leave <= trk_drop_valid && trk_drop_leave;
      bind_w_epoch <= trk_drop_valid ? trk_drop_epoch : bld_epoch[DISP_BIND_EPOCH_W-1:0];
      bind_w_flow  <= bind_read_flow;
      bind_w_add   <= bld_ndfa;
      bind_w_take  <= bld_need_slot;
      bind_w_slot  <= trk_slot_id;
    end
    if (bind_w_valid) begin
      bind_last_row  <= bind_w_row;
      bind_last_word <= bind_new_word;
    end
    if (bind_done) begin
      bind_engine <= bind_new_engine;
      bind_newest <= bind_old_newest;
    end
  end

  // ==========================================================================
  // Engine load
  // ==========================================================================
  // Bytes bound to each engine and not yet scanned: a pushed range adds its
  // length once per DFA, and each job end subtracts its packet's length.
  // The least-loaded engine is found by a tree of four compare levels and
  // registered; ties go to the first engine after a start that advances
  // every cycle.
  reg [DISP_ELOAD_W-1:0] eng_load[0:EL_ENGINES-1];
  reg [EL_ENGINE_W-1:0] eng_rotate;
  reg [DISP_LEAST_KEY_W-1:0] least_key[0:2*EL_ENGINES-2];
  reg [EL_ENGINE_W-1:0] least_index[0:2*EL_ENGINES-2];
  reg [DISP_ELOAD_W-1:0] bld_bytes;
  wire [DISP_ELOAD_W-1:0] bld_len_ext = {{(DISP_ELOAD_W - EL_LEN_W) {1'b0}}, bld_len};
  wire [DISP_ELOAD_W-1:0] trk_done_len_ext = {{(DISP_ELOAD_W - EL_LEN_W) {1'b0}}, trk_job_done_len};
  integer le;

  always @(*) begin
    case (bld_ndfa)
      3'd1:    bld_bytes = bld_len_ext;
      3'd2:    bld_bytes = bld_len_ext << 1;
      3'd3:    bld_bytes = bld_len_ext + (bld_len_ext << 1);
      3'd4:    bld_bytes = bld_len_ext << 2;
      default: bld_bytes = {DISP_ELOAD_W{1'b0}};
    endcase
  end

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
      wire load_add = bld_go && !bld_no_jobs && (bind_engine == gl);
      wire load_sub = trk_job_done && (trk_job_done_engine == gl);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          eng_load[gl] <= {DISP_ELOAD_W{1'b0}};
        end else begin
          eng_load[gl] <= eng_load[gl] + (load_add ? bld_bytes : {DISP_ELOAD_W{1'b0}}) -
                          (load_sub ? trk_done_len_ext : {DISP_ELOAD_W{1'b0}});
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
  // Linked range store
  // ==========================================================================
  // The queued ranges of all engines share one store, one list per engine.
  // The first range of a packet takes the entry of its slot and a tail range
  // the entry of its open packet, so a push never finds its entry in use. A
  // list whose staging register is empty is popped, one list a cycle in turn.
  reg [DISP_STORE_W-1:0] lst_head[0:EL_ENGINES-1];
  reg [DISP_STORE_W-1:0] lst_tail[0:EL_ENGINES-1];
  reg [DISP_SCOUNT_W-1:0] lst_count[0:EL_ENGINES-1];
  reg lst_follow;
  reg [EL_ENGINE_W-1:0] lst_follow_engine;
  wire [EL_ENGINES-1:0] stg_empty;
  wire [EL_ENGINES-1:0] stg_unread;
  wire [EL_ENGINES-1:0] que_pop_req;
  wire [EL_ENGINES-1:0] que_pop_grant;
  reg [EL_ENGINE_W-1:0] que_pop_engine;
  wire que_push = bld_go && !bld_no_jobs;
  wire que_pop = |que_pop_req;
  wire [DISP_Q_W-1:0] que_rdata;
  wire [DISP_STORE_W-1:0] lst_next_rdata;
  integer qe;

  // entries of open packets follow the 256 slot entries
  wire [DISP_STORE_W-1:0] lst_push_entry = opn_hit ?
      {1'b1, {(DISP_STORE_W - DISP_OPEN_W - 1) {1'b0}}, opn_hit_index} : {1'b0, trk_slot_id};
  wire [DISP_SCOUNT_W-1:0] lst_push_count = lst_count[bind_engine];
  wire [DISP_STORE_W-1:0] lst_pop_entry = lst_head[que_pop_engine];
  wire [DISP_SCOUNT_W-1:0] lst_pop_count = lst_count[que_pop_engine];
  wire lst_link = que_push && (lst_push_count != {DISP_SCOUNT_W{1'b0}});

  wire [DISP_Q_W-1:0] que_entry = {
    bld_ndfa,
    bld_tag,
    bld_restart,
    bld_epoch,
    bld_gen,
    dsp_in[EL_RNG_SOFF_LSB+:32],
    bld_range_len,
    dsp_in[EL_RNG_OFF_LSB+:EL_OFF_W],
    bld_dir,
    bld_flow,
    bld_pkt
  };

  el_rr_arb #(
      .N(EL_ENGINES)
  ) u_pop_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (que_pop_req),
      .grant (que_pop_grant),
      .accept(que_pop)
  );

  always @(*) begin
    que_pop_engine = {EL_ENGINE_W{1'b0}};
    for (qe = 0; qe < EL_ENGINES; qe = qe + 1) begin
      if (que_pop_grant[qe]) que_pop_engine = que_pop_engine | qe[EL_ENGINE_W-1:0];
    end
  end

  // range entries
  el_ram_1r1w #(
      .WIDTH(DISP_Q_W),
      .DEPTH(DISP_STORE)
  ) u_store (
      .clk  (clk),
      .re   (que_pop),
      .raddr(lst_pop_entry),
      .rdata(que_rdata),
      .we   (que_push),
      .waddr(lst_push_entry),
      .wdata(que_entry)
  );

  // next pointers
  el_ram_1r1w #(
      .WIDTH(DISP_STORE_W),
      .DEPTH(DISP_STORE)
  ) u_next (
      .clk  (clk),
      .re   (que_pop),
      .raddr(lst_pop_entry),
      .rdata(lst_next_rdata),
      .we   (lst_link),
      .waddr(lst_tail[bind_engine]),
      .wdata(lst_push_entry)
  );

  // The next pointer of a popped head returns one cycle later. A list of
  // one entry is empty after its pop and ignores it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lst_follow        <= 1'b0;
      lst_follow_engine <= {EL_ENGINE_W{1'b0}};
    end else begin
      lst_follow        <= que_pop && (lst_pop_count > {{(DISP_SCOUNT_W - 1) {1'b0}}, 1'b1});
      lst_follow_engine <= que_pop_engine;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opn_busy <= {DISP_OPEN{1'b0}};
    end else begin
      if (que_push && opn_hit) opn_busy[opn_hit_index] <= 1'b1;
      if (que_pop && lst_pop_entry[DISP_STORE_W-1])
        opn_busy[lst_pop_entry[DISP_OPEN_W-1:0]] <= 1'b0;
    end
  end

  genvar gq;
  generate
    for (gq = 0; gq < EL_ENGINES; gq = gq + 1) begin : g_list
      wire push_here = que_push && (bind_engine == gq);
      wire pop_here = que_pop_grant[gq];
      wire follow_here = lst_follow && (lst_follow_engine == gq);
      wire empty = (lst_count[gq] == {DISP_SCOUNT_W{1'b0}});
      wire single = (lst_count[gq] == {{(DISP_SCOUNT_W - 1) {1'b0}}, 1'b1});

      assign que_pop_req[gq] = !empty && stg_empty[gq] && !follow_here;
      assign que_settled[gq] = empty && !stg_unread[gq];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lst_head[gq]  <= {DISP_STORE_W{1'b0}};
          lst_tail[gq]  <= {DISP_STORE_W{1'b0}};
          lst_count[gq] <= {DISP_SCOUNT_W{1'b0}};
        end else begin
          if (push_here) lst_tail[gq] <= lst_push_entry;

          // head
          // A push that meets the pop of a single entry becomes the head
          // at once, because the next pointer read by the pop is written
          // in this cycle.
          if (follow_here) lst_head[gq] <= lst_next_rdata;
          else if (push_here && (empty || (pop_here && single))) lst_head[gq] <= lst_push_entry;

          lst_count[gq] <= lst_count[gq] +
              (push_here ? {{(DISP_SCOUNT_W - 1) {1'b0}}, 1'b1} : {DISP_SCOUNT_W{1'b0}}) -
              (pop_here ? {{(DISP_SCOUNT_W - 1) {1'b0}}, 1'b1} : {DISP_SCOUNT_W{1'b0}});
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Context reads
  // ==========================================================================
  // A staged range that needs its saved states asks for a read; one is
  // issued a cycle, in turn. Reads and state writes share the port in one
  // order, so a read issued after a write was taken returns the written
  // state.
  wire trk_write_wait;
  wire dsp_wr_valid;
  wire [EL_FLOW_W-1:0] dsp_wr_flow;
  wire [EL_CTX_MASK_W-1:0] dsp_wr_mask;
  wire [EL_CTX_W-1:0] dsp_wr_data;
  wire [EL_ENGINES-1:0] stg_read_req;
  wire [EL_ENGINES-1:0] rd_grant;
  wire [EL_ENGINES*EL_FLOW_W-1:0] stg_flows;
  wire dsp_info_ready;
  reg [2:0] dsp_in_flight;
  reg [EL_ENGINE_W-1:0] rd_engine;
  reg [EL_FLOW_W-1:0] rd_flow;
  integer re_i;

  always @(*) begin
    rd_engine = {EL_ENGINE_W{1'b0}};
    rd_flow   = {EL_FLOW_W{1'b0}};
    for (re_i = 0; re_i < EL_ENGINES; re_i = re_i + 1) begin
      if (rd_grant[re_i]) begin
        rd_engine = rd_engine | re_i[EL_ENGINE_W-1:0];
        rd_flow   = rd_flow | stg_flows[re_i*EL_FLOW_W+:EL_FLOW_W];
      end
    end
  end

  wire dsp_leave_wait = dfa_end_valid && (dfa_end[EL_END_KIND_LSB] == EL_END_KIND_LEAVE[0]);
  wire dsp_rd_valid = (|stg_read_req) && (dsp_in_flight < DISP_READS[2:0]) && !trk_write_wait &&
                      !dsp_leave_wait && dsp_info_ready;
  wire dsp_rd_fire = dsp_rd_valid && fc_ctx_ready;

  el_rr_arb #(
      .N(EL_ENGINES)
  ) u_read_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (stg_read_req),
      .grant (rd_grant),
      .accept(dsp_rd_fire)
  );

  assign fc_ctx_valid = dsp_wr_valid || dsp_rd_valid;
  assign fc_ctx_write = dsp_wr_valid;
  assign fc_ctx_flow  = dsp_wr_valid ? dsp_wr_flow : rd_flow;
  assign fc_ctx_mask  = dsp_wr_mask;
  assign fc_ctx_data  = dsp_wr_data;

  // engine of each read, in read order
  wire dsp_info_valid;
  wire [EL_ENGINE_W-1:0] dsp_info_engine;
  wire [2:0] dsp_info_count;

  el_fifo #(
      .WIDTH(EL_ENGINE_W),
      .DEPTH(DISP_READS)
  ) u_read_info (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dsp_rd_fire),
      .in_ready (dsp_info_ready),
      .in_data  (rd_engine),
      .out_valid(dsp_info_valid),
      .out_ready(fc_ctx_rvalid),
      .out_data (dsp_info_engine),
      .count    (dsp_info_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dsp_in_flight <= 3'd0;
    else dsp_in_flight <= dsp_in_flight + {2'd0, dsp_rd_fire} - {2'd0, fc_ctx_rvalid};
  end

  wire [2*DISP_SAVED_W-1:0] dsp_saved = {
    fc_ctx_rdata[EL_CTX_STAG1_LSB+:8],
    fc_ctx_rdata[EL_CTX_STATES1_LSB+:4*EL_STATE_W],
    fc_ctx_rdata[EL_CTX_STAG0_LSB+:8],
    fc_ctx_rdata[EL_CTX_STATES0_LSB+:4*EL_STATE_W]
  };

  // ==========================================================================
  // Staging registers
  // ==========================================================================
  // Each engine presents the jobs of one staged range. A leave taken while
  // a range is staged patches its stream's start state there; no leave is
  // taken while a read is in flight, so none falls between a read and its
  // data.
  wire trk_leave_valid;
  wire [EL_FLOW_W-1:0] trk_leave_flow;
  wire trk_leave_dir;
  wire [EL_DFA_IDX_W-1:0] trk_leave_dfa;
  wire [EL_STATE_W-1:0] trk_leave_state;
  wire [EL_GEN_W-1:0] trk_leave_gen;
  wire [EL_EPOCH_W-1:0] trk_leave_epoch;
  wire [EL_ENGINES-1:0] stg_leave_taken;

  genvar ge;
  generate
    for (ge = 0; ge < EL_ENGINES; ge = ge + 1) begin : g_stage
      el_disp_stage u_stage (
          .clk             (clk),
          .rst_n           (rst_n),
          .empty           (stg_empty[ge]),
          .take            (que_pop_grant[ge]),
          .entry           (que_rdata),
          .flow            (stg_flows[ge*EL_FLOW_W+:EL_FLOW_W]),
          .unread          (stg_unread[ge]),
          .read_req        (stg_read_req[ge]),
          .read_issue      (dsp_rd_fire && rd_grant[ge]),
          .read_return     (fc_ctx_rvalid && (dsp_info_engine == ge)),
          .read_saved      (dsp_saved),
          .gen_image       ({dsp_image[1], dsp_image[0]}),
          .leave_valid     (trk_leave_valid),
          .leave_flow      (trk_leave_flow),
          .leave_dir       (trk_leave_dir),
          .leave_dfa       (trk_leave_dfa),
          .leave_state     (trk_leave_state),
          .leave_gen       (trk_leave_gen),
          .leave_epoch     (trk_leave_epoch),
          .port_leave      (dsp_leave_wait),
          .port_flow       (dfa_end[EL_END_FLOW_LSB+:EL_FLOW_W]),
          .port_dir        (dfa_end[EL_END_DIR_LSB]),
          .port_dfa        (dfa_end[EL_END_DFA_LSB+:EL_DFA_IDX_W]),
          .port_leave_taken(stg_leave_taken[ge]),
          .job_valid       (dfa_valid[ge]),
          .job_ready       (dfa_ready[ge]),
          .job             (dfa_job[ge*EL_JOB_W+:EL_JOB_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Generation use
  // ==========================================================================
  // Every range in the intake counts for its slot until it is pushed, and
  // the track counts its jobs from the push on. The count takes over from
  // el_tcp_out's own in the cycle the range is taken, so a normal load never
  // sees the slot idle between the two. Under a replace drain the ranges of
  // the slot wait and are scanned with the new image, except one whose
  // binding started before the drain was registered, which is pushed under
  // the drain.
  wire [1:0] dsp_gen_queued;

  genvar gg;
  generate
    for (gg = 0; gg < 2; gg = gg + 1) begin : g_queued
      assign dsp_gen_queued[gg] = (dsp_in_held[gg] && !dsp_drain_s1[gg]) ||
                                  (dsp_in_valid && (bld_gen == gg) && (bind_pending || bind_valid));
    end
  endgenerate

  assign gen_busy = trk_gen_busy | dsp_gen_queued | ~dsp_next_free;

  // ==========================================================================
  // Completion tracking
  // ==========================================================================
  wire trk_end_ready;
  wire trk_busy;
  // A leave is not taken in the cycle its stream's job is taken by the
  // engine: the engine still counts the stream resident then, and the job
  // leaves with its start state unpatched.
  wire dsp_end_ok = !dsp_leave_wait || ((dsp_in_flight == 3'd0) && !(|stg_leave_taken));

  el_disp_track u_track (
      .clk(clk),
      .rst_n(rst_n),
      .slot_valid(trk_slot_valid),
      .slot_take(bld_go && bld_need_slot),
      .slot_id(trk_slot_id),
      .slot_open(bld_go && bld_need_slot),
      .slot_info({
        dsp_in[EL_RNG_START_LSB],
        bld_epoch,
        dsp_in[EL_RNG_SEQ_LSB+:32],
        dsp_in[EL_RNG_SLOT_LSB+:EL_SLOT_W],
        bld_gen,
        bld_dir,
        bld_flow,
        bld_pkt
      }),
      .slot_jobs(bld_ndfa),
      .slot_last(bld_last),
      .slot_add_id(bld_tag),
      .slot_add(bld_go),
      .slot_gen(bld_gen),
      .gen_image({dsp_image[1], dsp_image[0]}),
      .slot_engine_we(bld_go && !bld_no_jobs),
      .slot_engine(bind_engine),
      .slot_len(bld_range_len),
      .slot_pred(bind_newest),
      .drop_valid(trk_drop_valid),
      .drop_flow(trk_drop_flow),
      .drop_leave(trk_drop_leave),
      .drop_epoch(trk_drop_epoch),
      .job_done(trk_job_done),
      .job_done_engine(trk_job_done_engine),
      .job_done_len(trk_job_done_len),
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
  reg dsp_queued;
  integer qi;

  always @(*) begin
    dsp_queued = 1'b0;
    for (qi = 0; qi < EL_ENGINES; qi = qi + 1) begin
      if (lst_count[qi] != {DISP_SCOUNT_W{1'b0}}) dsp_queued = 1'b1;
    end
  end

  assign idle = !dsp_in_valid && !dsp_queued && (&stg_empty) && !trk_busy &&
                (dsp_in_flight == 3'd0);

  // fill levels kept for their full width only
  /* verilator lint_off UNUSEDSIGNAL */
  wire dsp_unused = ^{dsp_in_count, dsp_info_count, dsp_info_valid, fc_ctx_rdata};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
