// ============================================================================
// el_disp_chk.sv : dispatcher open packets, drains and unpins checker
// ============================================================================

module el_disp_chk #(
    parameter integer OPEN   = 2,
    parameter integer PKT_W  = 11,
    parameter integer FLOW_W = 11
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  range_valid,
    input logic                  range_first,
    input logic                  range_need_open,
    input logic                  open_free,
    input logic [      OPEN-1:0] open_valid,
    input logic [OPEN*PKT_W-1:0] open_pkt,
    input logic [           1:0] gen_drain,
    input logic [           1:0] gen_busy,
    input logic                  range_pop,
    input logic                  range_gen,
    input logic                  build_jobs,
    input logic                  build_gen,
    input logic                  ctx_fire,
    input logic                  ctx_write,
    input logic [    FLOW_W-1:0] ctx_flow,
    input logic                  unpin_fire,
    input logic [    FLOW_W-1:0] unpin_flow,
    input logic                  queue_push,
    input logic                  queue_push_full,
    input logic                  queue_pop,
    input logic                  queue_pop_empty,
    input logic                  queue_pop_busy,
    input logic                  leave_push,
    input logic                  leave_stale,
    input logic [    FLOW_W-1:0] leave_flow
);

  // Open entries
  // el_tcp leaves at most one frame open per park entry, so a range that
  // opens a packet always finds a free entry and never waits for one.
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

  // Range queue
  // A range is pushed only into a region with room, and a region is popped
  // only when it holds a range and its staging register is empty.
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_push_full)
  else $error("el_disp_chk: range pushed into a full region");

  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !queue_pop_empty)
  else $error("el_disp_chk: empty region popped");

  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !queue_pop_busy)
  else $error("el_disp_chk: region popped into a staging register in use");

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
    .OPEN  (DISP_OPEN),
    .PKT_W (EL_PKT_ID_W),
    .FLOW_W(EL_FLOW_W)
) u_el_disp_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .range_valid    (dsp_in_valid),
    .range_first    (1'b1),
    .range_need_open(bld_need_open),
    .open_free      (opn_free),
    .open_valid     (opn_valid),
    .open_pkt       ({<<EL_PKT_ID_W{opn_pkt}}),
    .gen_drain      (gen_drain),
    .gen_busy       (gen_busy),
    .range_pop      (dsp_in_pop),
    .range_gen      (bld_gen[0]),
    .build_jobs     (que_push),
    .build_gen      (bld_gen[0]),
    .ctx_fire       (fc_ctx_valid && fc_ctx_ready),
    .ctx_write      (fc_ctx_write),
    .ctx_flow       (fc_ctx_flow),
    .unpin_fire     (fc_op_valid && fc_op_ready && (fc_op == EL_FCOP_UNPIN)),
    .unpin_flow     (fc_op_flow),
    .queue_push     (que_push),
    .queue_push_full(que_full[bind_engine]),
    .queue_pop      (que_pop),
    .queue_pop_empty(que_count[que_pop_engine] == '0),
    .queue_pop_busy (!stg_empty[que_pop_engine]),
    .leave_push     (u_track.wb_s1_push),
    .leave_stale    (u_track.wb_s1_stale),
    .leave_flow     (u_track.wb_s1[DISP_WB_FLOW_LSB+:EL_FLOW_W])
);
