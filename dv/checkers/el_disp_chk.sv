// ============================================================================
// el_disp_chk.sv : dispatcher open packets, drains and unpins checker
// ============================================================================

module el_disp_chk #(
    parameter integer OPEN     = 2,
    parameter integer PKT_W    = 11,
    parameter integer FLOW_W   = 11,
    parameter integer ENGINES  = 16,
    parameter integer ENGINE_W = 4,
    parameter integer TAG_W    = 8,
    parameter integer JOB_W    = 115,
    parameter integer TAG_LSB  = 107,
    parameter integer LOAD_W   = 18,
    parameter integer LEN_W    = 12,
    parameter integer IMAGE_W  = 6,
    parameter integer TAG_BYTE = 54,
    parameter integer STORE    = 284,
    parameter integer STORE_W  = 9,
    parameter integer COUNT_W  = 9,
    parameter integer RANGE_W  = 99
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      range_valid,
    input logic                      range_first,
    input logic                      range_need_open,
    input logic                      open_free,
    input logic [          OPEN-1:0] open_valid,
    input logic [    OPEN*PKT_W-1:0] open_pkt,
    input logic [               1:0] gen_drain,
    input logic [               1:0] gen_busy,
    input logic                      range_pop,
    input logic                      range_gen,
    input logic                      range_take,
    input logic                      range_take_gen,
    input logic                      build_jobs,
    input logic                      build_gen,
    input logic                      ctx_fire,
    input logic                      ctx_write,
    input logic [        FLOW_W-1:0] ctx_flow,
    input logic                      unpin_fire,
    input logic [        FLOW_W-1:0] unpin_flow,
    input logic                      queue_push,
    input logic [      ENGINE_W-1:0] queue_push_engine,
    input logic [       STORE_W-1:0] queue_push_entry,
    input logic [       RANGE_W-1:0] queue_push_range,
    input logic                      queue_pop,
    input logic [      ENGINE_W-1:0] queue_pop_engine,
    input logic                      queue_pop_busy,
    input logic [       RANGE_W-1:0] queue_pop_range,
    input logic [ENGINES*STORE_W-1:0] list_head,
    input logic [ENGINES*STORE_W-1:0] list_tail,
    input logic [ENGINES*COUNT_W-1:0] list_count,
    input logic                      list_follow,
    input logic [      ENGINE_W-1:0] list_follow_engine,
    input logic                      leave_push,
    input logic                      leave_stale,
    input logic [        FLOW_W-1:0] leave_flow,
    input logic [       ENGINES-1:0] job_take,
    input logic [ ENGINES*JOB_W-1:0] jobs,
    input logic                      end_take,
    input logic                      end_job,
    input logic [         TAG_W-1:0] end_tag,
    input logic [      ENGINE_W-1:0] end_engine,
    input logic                      load_sub,
    input logic [      ENGINE_W-1:0] load_sub_engine,
    input logic [         LEN_W-1:0] load_sub_len,
    input logic [ENGINES*LOAD_W-1:0] engine_load,
    input logic [              63:0] ctx_mask,
    input logic [             511:0] ctx_data,
    input logic [               1:0] gen_live,
    input logic                      write_wait,
    input logic [     2*IMAGE_W-1:0] image,
    input logic                      idle
);

  // Open entries
  // el_tcp leaves at most one frame open per park entry, so a range that
  // opens a packet always finds an entry with no packet open. It can still
  // wait while the tail range of that entry's previous packet is in the store.
  assert property (@(posedge clk) disable iff (!rst_n)
                   range_valid && range_first && range_need_open |-> open_free)
  else $error("el_disp_chk: open-packet table full for a range without last");

  // One entry per packet
  always @(posedge clk) begin
    if (rst_n) begin
      for (int first = 0; first < OPEN; first++) begin
        for (int second = first + 1; second < OPEN; second++) begin
          assert (!(open_valid[first] && open_valid[second] &&
                    open_pkt[first*PKT_W+:PKT_W] == open_pkt[second*PKT_W+:PKT_W]))
          else $error("el_disp_chk: packet %0d open twice", open_pkt[first*PKT_W+:PKT_W]);
        end
      end
    end
  end

  // Linked range store
  // A shadow list per engine follows every push and pop. An entry is pushed
  // only while it is in no list, a pop takes the oldest entry of its list
  // and returns the range pushed into it, and each engine's head, tail and
  // count agree with its shadow list. The head of a list that has just been
  // popped is compared once its next pointer has returned.
  logic [STORE_W-1:0] shadow[ENGINES][$];
  int               owner[STORE];
  logic [RANGE_W-1:0] pushed[STORE];
  logic             pop_check;
  logic [RANGE_W-1:0] pop_expect;

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int engine = 0; engine < ENGINES; engine++) shadow[engine].delete();
      for (int entry = 0; entry < STORE; entry++) owner[entry] = -1;
      pop_check = 1'b0;
    end else begin
      if (pop_check) begin
        assert (queue_pop_range == pop_expect)
        else $error("el_disp_chk: popped range differs from the range pushed into its entry");
      end
      pop_check = 1'b0;

      for (int engine = 0; engine < ENGINES; engine++) begin
        int size;
        size = shadow[engine].size();
        assert (int'(list_count[engine*COUNT_W+:COUNT_W]) == size)
        else $error("el_disp_chk: list %0d counts %0d, %0d entries linked", engine,
                    list_count[engine*COUNT_W+:COUNT_W], size);
        if (size != 0) begin
          assert (list_tail[engine*STORE_W+:STORE_W] == shadow[engine][size-1])
          else $error("el_disp_chk: list %0d tail %0d, last entry %0d", engine,
                      list_tail[engine*STORE_W+:STORE_W], shadow[engine][size-1]);
          assert ((list_follow && (int'(list_follow_engine) == engine)) ||
                  list_head[engine*STORE_W+:STORE_W] == shadow[engine][0])
          else $error("el_disp_chk: list %0d head %0d, first entry %0d", engine,
                      list_head[engine*STORE_W+:STORE_W], shadow[engine][0]);
        end
      end

      if (queue_pop) begin
        assert (shadow[queue_pop_engine].size() != 0)
        else $error("el_disp_chk: empty list %0d popped", queue_pop_engine);
        assert (!queue_pop_busy)
        else $error("el_disp_chk: list %0d popped into a staging register in use",
                    queue_pop_engine);
        assert (!(list_follow && (list_follow_engine == queue_pop_engine)))
        else $error("el_disp_chk: list %0d popped before its head returned", queue_pop_engine);
        if (shadow[queue_pop_engine].size() != 0) begin
          logic [STORE_W-1:0] entry;
          entry = shadow[queue_pop_engine].pop_front();
          owner[entry] = -1;
          pop_check = 1'b1;
          pop_expect = pushed[entry];
        end
      end

      if (queue_push) begin
        assert (int'(queue_push_entry) < STORE && owner[queue_push_entry] == -1)
        else $error("el_disp_chk: entry %0d pushed onto list %0d while linked in list %0d",
                    queue_push_entry, queue_push_engine, owner[queue_push_entry]);
        owner[queue_push_entry]  = int'(queue_push_engine);
        pushed[queue_push_entry] = queue_push_range;
        shadow[queue_push_engine].push_back(queue_push_entry);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Drained slots
  // el_csr overwrites a draining slot once it reads it not busy. el_disp
  // takes the drain from a register, so a range may pass the intake in the
  // drain's first cycle, and gen_busy must cover it from then until its
  // jobs are built and ended.
  logic [1:0] free_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_seen <= 2'b00;
    else free_seen <= gen_drain & (free_seen | ~gen_busy);
  end

  wire [1:0] slot_free = gen_drain & (free_seen | ~gen_busy);

  assert property (@(posedge clk) disable iff (!rst_n)
                   range_pop |-> !slot_free[range_gen])
  else $error("el_disp_chk: range of slot %0d taken while el_csr may overwrite it", range_gen);

  assert property (@(posedge clk) disable iff (!rst_n)
                   build_jobs |-> !slot_free[build_gen])
  else $error("el_disp_chk: jobs of slot %0d built while el_csr may overwrite it", build_gen);

  for (genvar slot = 0; slot < 2; slot++) begin : g_drained
    assert property (@(posedge clk) disable iff (!rst_n)
                     gen_drain[slot] && free_seen[slot] |-> !gen_busy[slot])
    else $error("el_disp_chk: slot %0d busy again under its drain", slot);
  end

  // Ranges held for a normal load
  // A slot is free for a normal load once el_csr counts no live flow in it,
  // which can happen while a range of an ended flow is still in the intake.
  // Outside a drain, every range held there must keep its slot busy.
  logic [1:0] held_count[2];

  for (genvar slot = 0; slot < 2; slot++) begin : g_held
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) held_count[slot] <= 2'd0;
      else
        held_count[slot] <= held_count[slot] + 2'(range_take && (range_take_gen == slot)) -
                            2'(range_pop && (range_gen == slot));
    end

    assert property (@(posedge clk) disable iff (!rst_n)
                     (held_count[slot] != 2'd0) && !gen_drain[slot] && !$past(gen_drain[slot])
                     |-> gen_busy[slot])
    else $error("el_disp_chk: slot %0d reads idle with a range of it in the intake", slot);
  end

  // Job ends and engine loads
  // A job end names its engine through its packet slot, which every range's
  // push rewrites. The named engine must hold a job of that slot, and an
  // engine's load must cover every length subtracted from it, so that no
  // load wraps and no stream is added to another engine's mirror.
  int unsigned taken[2**TAG_W][ENGINES];

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < 2 ** TAG_W; slot++) begin
        for (int engine = 0; engine < ENGINES; engine++) taken[slot][engine] = 0;
      end
    end else begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (job_take[engine]) taken[jobs[engine*JOB_W+TAG_LSB+:TAG_W]][engine]++;
      end
      if (end_take && end_job) begin
        assert (taken[end_tag][end_engine] != 0)
        else $error("el_disp_chk: job end of slot %0d names engine %0d, which took no job of it",
                    end_tag, end_engine);
        if (taken[end_tag][end_engine] != 0) taken[end_tag][end_engine]--;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  assert property (@(posedge clk) disable iff (!rst_n)
                   load_sub |-> engine_load[load_sub_engine*LOAD_W+:LOAD_W] >= LOAD_W'(load_sub_len))
  else $error("el_disp_chk: load of engine %0d below the length of a job end", load_sub_engine);

  // Every job's length has been subtracted once the unit is idle
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> engine_load == '0)
  else $error("el_disp_chk: engine load left while idle");

  // Image numbers
  // A state written under an image number of its slot may stay in the
  // context of an idle flow for as long as the flow lives, so the slot must
  // not take that number again before it has held no live flow. The numbers
  // are collected from the tag bytes of the state writes, and a slot's set
  // is emptied only while no taken leave still waits for its write.
  logic [2**IMAGE_W-1:0] written_under[2];
  logic [IMAGE_W-1:0]    image_before [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < 2; slot++) begin
        written_under[slot] <= '0;
        image_before[slot]  <= '0;
      end
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        logic [2**IMAGE_W-1:0] numbers;
        numbers = (!gen_live[slot] && !write_wait) ? '0 : written_under[slot];
        for (int direction = 0; direction < 2; direction++) begin
          logic [7:0] tag;
          tag = ctx_data[(TAG_BYTE+direction)*8+:8];
          if (ctx_fire && ctx_write && ctx_mask[TAG_BYTE+direction] && tag[0] && (tag[1] == slot[0]))
            numbers[tag[7:2]] = 1'b1;
        end
        written_under[slot] <= numbers;
        image_before[slot]  <= image[slot*IMAGE_W+:IMAGE_W];
      end
    end
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_image
    assert property (@(posedge clk) disable iff (!rst_n)
                     image[slot*IMAGE_W+:IMAGE_W] != image_before[slot] |->
                     !written_under[slot][image[slot*IMAGE_W+:IMAGE_W]])
    else $error("el_disp_chk: slot %0d took image number %0d again while a live flow may hold it",
                slot, image[slot*IMAGE_W+:IMAGE_W]);
  end

  // Unpins
  // Every leave ends in one unpin, in leave order. The unpin of a leave with
  // a state write reaches the pin port in a cycle after that write was taken.
  typedef struct {
    logic [FLOW_W-1:0] flow;
    logic              stale;
    logic              written;
  } leave_t;

  leave_t leaves[$];
  int     next_write;

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      leaves.delete();
      next_write = 0;
    end else begin
      if (unpin_fire) begin
        assert (leaves.size() != 0)
        else $error("el_disp_chk: unpin of flow %0d without a leave", unpin_flow);
        if (leaves.size() != 0) begin
          assert (leaves[0].flow == unpin_flow)
          else $error("el_disp_chk: unpin of flow %0d, leave of flow %0d due", unpin_flow,
                      leaves[0].flow);
          assert (leaves[0].stale || leaves[0].written)
          else $error("el_disp_chk: flow %0d unpinned before its state write", unpin_flow);
          void'(leaves.pop_front());
          if (next_write > 0) next_write--;
        end
      end
      if (ctx_fire && ctx_write) begin
        while (next_write < leaves.size() && leaves[next_write].stale) next_write++;
        assert (next_write < leaves.size() && leaves[next_write].flow == ctx_flow)
        else $error("el_disp_chk: state write of flow %0d without its leave", ctx_flow);
        if (next_write < leaves.size()) begin
          leaves[next_write].written = 1'b1;
          next_write++;
        end
      end
      if (leave_push) leaves.push_back('{flow: leave_flow, stale: leave_stale, written: 1'b0});
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind el_disp el_disp_chk #(
    .OPEN    (DISP_OPEN),
    .PKT_W   (EL_PKT_ID_W),
    .FLOW_W  (EL_FLOW_W),
    .ENGINES (EL_ENGINES),
    .ENGINE_W(EL_ENGINE_W),
    .TAG_W   (EL_JOB_TAG_W),
    .JOB_W   (EL_JOB_W),
    .TAG_LSB (EL_JOB_TAG_LSB),
    .LOAD_W  (DISP_ELOAD_W),
    .LEN_W   (EL_LEN_W),
    .IMAGE_W (DISP_IMAGE_W),
    .TAG_BYTE(EL_CTX_STAG0_LSB / 8),
    .STORE   (DISP_STORE),
    .STORE_W (DISP_STORE_W),
    .COUNT_W (DISP_SCOUNT_W),
    .RANGE_W (DISP_Q_W)
) u_el_disp_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .range_valid     (dsp_in_valid),
    .range_first     (1'b1),
    .range_need_open (bld_need_open),
    .open_free       (!(&opn_valid)),
    .open_valid      (opn_valid),
    .open_pkt        ({<<EL_PKT_ID_W{opn_pkt}}),
    .gen_drain       (gen_drain),
    .gen_busy        (gen_busy),
    .range_pop       (dsp_in_pop),
    .range_gen       (bld_gen[0]),
    .range_take      (tcp_valid && tcp_ready),
    .range_take_gen  (tcp_rng[EL_RNG_GEN_LSB]),
    .build_jobs      (que_push),
    .build_gen       (bld_gen[0]),
    .ctx_fire        (fc_ctx_valid && fc_ctx_ready),
    .ctx_write       (fc_ctx_write),
    .ctx_flow        (fc_ctx_flow),
    .unpin_fire      (fc_op_valid && fc_op_ready && (fc_op == EL_FCOP_UNPIN)),
    .unpin_flow      (fc_op_flow),
    .queue_push        (que_push),
    .queue_push_engine (bind_engine),
    .queue_push_entry  (lst_push_entry),
    .queue_push_range  (que_entry),
    .queue_pop         (que_pop),
    .queue_pop_engine  (que_pop_engine),
    .queue_pop_busy    (!stg_empty[que_pop_engine]),
    .queue_pop_range   (que_rdata),
    .list_head         ({<<DISP_STORE_W{lst_head}}),
    .list_tail         ({<<DISP_STORE_W{lst_tail}}),
    .list_count        ({<<DISP_SCOUNT_W{lst_count}}),
    .list_follow       (lst_follow),
    .list_follow_engine(lst_follow_engine),
    .leave_push      (u_track.wb_s1_push),
    .leave_stale     (u_track.wb_s1_stale),
    .leave_flow      (u_track.wb_s1[DISP_WB_FLOW_LSB+:EL_FLOW_W]),
    .job_take        (dfa_valid & dfa_ready),
    .jobs            (dfa_job),
    .end_take        (u_track.end_valid && u_track.end_ready),
    .end_job         (u_track.rpt_in_kind != EL_END_KIND_LEAVE[0]),
    .end_tag         (u_track.rpt_in_tag),
    .end_engine      (u_track.rpt_in_engine),
    .load_sub        (trk_job_done),
    .load_sub_engine (trk_job_done_engine),
    .load_sub_len    (trk_job_done_len),
    .engine_load     ({
        eng_load[15],
        eng_load[14],
        eng_load[13],
        eng_load[12],
        eng_load[11],
        eng_load[10],
        eng_load[9],
        eng_load[8],
        eng_load[7],
        eng_load[6],
        eng_load[5],
        eng_load[4],
        eng_load[3],
        eng_load[2],
        eng_load[1],
        eng_load[0]
    }),
    .ctx_mask        (fc_ctx_mask),
    .ctx_data        (fc_ctx_data),
    .gen_live        (gen_live),
    .write_wait      (trk_write_wait),
    .image           ({dsp_image[1], dsp_image[0]}),
    .idle            (idle)
);
