// ============================================================================
// el_pbuf_rel_formal.sv : proof harness for the el_pbuf release engine
// ============================================================================

`include "el_defs.vh"
`include "el_pbuf_defs.vh"

// Entries of an el_fifo in queue order, head first, and the invariants of
// its pointers and counts
`define EL_PBUF_FIFO_VIEW(NAME, INST, DEPTH, WIDTH)                                         \
  logic [DEPTH-1:0] NAME``_valid;                                                           \
  logic [WIDTH-1:0] NAME``_data[DEPTH];                                                     \
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_``NAME                               \
    if (slot == 0) begin : g_head                                                           \
      assign NAME``_valid[slot] = INST.fifo_out_valid;                                      \
      assign NAME``_data[slot]  = INST.fifo_out_data;                                       \
    end else begin : g_body                                                                 \
      int body_index;                                                                       \
      assign body_index = (int'(INST.fifo_read_index) + slot - 1 >= DEPTH - 1) ?             \
          int'(INST.fifo_read_index) + slot - 1 - (DEPTH - 1) :                             \
          int'(INST.fifo_read_index) + slot - 1;                                            \
      assign NAME``_valid[slot] = (slot - 1) < int'(INST.fifo_body_count);                  \
      assign NAME``_data[slot]  = INST.fifo_body[body_index];                               \
    end                                                                                     \
  end                                                                                       \
  if (INVARIANTS) begin : g_``NAME``_shape                                                  \
    assert property (@(posedge clk) disable iff (!rst_n)                                    \
        int'(INST.fifo_count) == int'(INST.fifo_out_valid) + int'(INST.fifo_body_count));   \
    assert property (@(posedge clk) disable iff (!rst_n)                                    \
        (int'(INST.fifo_body_count) <= DEPTH - 1) &&                                        \
        (INST.fifo_out_valid || (INST.fifo_body_count == 0)));                              \
    assert property (@(posedge clk) disable iff (!rst_n)                                    \
        (int'(INST.fifo_read_index) < DEPTH - 1) &&                                         \
        (int'(INST.fifo_write_index) ==                                                     \
        ((int'(INST.fifo_read_index) + int'(INST.fifo_body_count) >= DEPTH - 1) ?           \
        int'(INST.fifo_read_index) + int'(INST.fifo_body_count) - (DEPTH - 1) :             \
        int'(INST.fifo_read_index) + int'(INST.fifo_body_count))));                         \
    assert property (@(posedge clk) disable iff (!rst_n)                                    \
        !u_dut.rel_init_done || (INST.fifo_in_ready == (int'(INST.fifo_count) != DEPTH)));  \
    assert property (@(posedge clk) disable iff (!rst_n)                                    \
        u_dut.rel_init_done || (INST.fifo_count == 0));                                     \
  end

module el_pbuf_rel_formal #(
    parameter int CELLS      = 4,
    parameter int FLOWS      = 2,
    parameter int PKT_WIDTH  = $clog2(CELLS),
    parameter int FLOW_WIDTH = $clog2(FLOWS),
    parameter int IN_DEPTH   = 2,
    parameter int FB_DEPTH   = 8,
    parameter int REL_DEPTH  = 8,
    parameter bit INVARIANTS = 0,
    parameter bit COVERS     = 0,
    parameter bit DIRECT     = 0,
    parameter int BOUND      = 9
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  tcp_valid,
    input logic [ PKT_WIDTH-1:0] tcp_pkt,
    input logic [FLOW_WIDTH-1:0] tcp_flow,
    input logic                  tcp_tracked,
    input logic                  tcp_vd_valid,
    input logic [           1:0] tcp_verdict,
    input logic                  tcp_end,
    input logic                  act_valid,
    input logic [ PKT_WIDTH-1:0] act_pkt,
    input logic [           1:0] act_verdict,
    input logic                  prs_vd_valid,
    input logic [ PKT_WIDTH-1:0] prs_vd_pkt,
    input logic [           1:0] prs_vd_verdict,
    input logic                  rsm_vd_valid,
    input logic [ PKT_WIDTH-1:0] rsm_vd_pkt,
    input logic                  rsm_vd_kept,
    input logic                  fill_valid,
    input logic [FLOW_WIDTH-1:0] fill_flow,
    input logic                  rel_ready
);

  localparam int REL_WIDTH = PKT_WIDTH + FLOW_WIDTH + EL_PBUF_RL_FLAGS_W;

  logic                 tcp_ready;
  logic                 act_ready;
  logic                 prs_vd_ready;
  logic                 rsm_vd_ready;
  logic                 rel_valid;
  logic [REL_WIDTH-1:0] rel;
  logic                 busy;

  // Reset in the first cycle
  logic                 formal_started = 1'b0;
  always_ff @(posedge clk) formal_started <= 1'b1;
  always_comb if (!formal_started) assume (!rst_n);

  el_pbuf_rel #(
      .CELLS    (CELLS),
      .PKT_ID_W (PKT_WIDTH),
      .FLOWS    (FLOWS),
      .FLOW_W   (FLOW_WIDTH),
      .IN_DEPTH (IN_DEPTH),
      .FB_DEPTH (FB_DEPTH),
      .REL_DEPTH(REL_DEPTH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tcp_valid     (tcp_valid),
      .tcp_ready     (tcp_ready),
      .tcp_pkt       (tcp_pkt),
      .tcp_flow      (tcp_flow),
      .tcp_tracked   (tcp_tracked),
      .tcp_vd_valid  (tcp_vd_valid),
      .tcp_verdict   (tcp_verdict),
      .tcp_end       (tcp_end),
      .act_valid     (act_valid),
      .act_ready     (act_ready),
      .act_pkt       (act_pkt),
      .act_verdict   (act_verdict),
      .prs_vd_valid  (prs_vd_valid),
      .prs_vd_ready  (prs_vd_ready),
      .prs_vd_pkt    (prs_vd_pkt),
      .prs_vd_verdict(prs_vd_verdict),
      .rsm_vd_valid  (rsm_vd_valid),
      .rsm_vd_ready  (rsm_vd_ready),
      .rsm_vd_pkt    (rsm_vd_pkt),
      .rsm_vd_kept   (rsm_vd_kept),
      .fill_valid    (fill_valid),
      .fill_flow     (fill_flow),
      .rel_valid     (rel_valid),
      .rel_ready     (rel_ready),
      .rel           (rel),
      .busy          (busy)
  );

  el_pbuf_rel_chk #(
      .CELLS        (CELLS),
      .PKT_WIDTH    (PKT_WIDTH),
      .FLOWS        (FLOWS),
      .FLOW_WIDTH   (FLOW_WIDTH),
      .RELEASE_BOUND(BOUND),
      .ASSUME_INPUTS(1'b1)
  ) u_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .tcp_valid     (tcp_valid),
      .tcp_ready     (tcp_ready),
      .tcp_pkt       (tcp_pkt),
      .tcp_flow      (tcp_flow),
      .tcp_tracked   (tcp_tracked),
      .tcp_vd_valid  (tcp_vd_valid),
      .tcp_verdict   (tcp_verdict),
      .tcp_end       (tcp_end),
      .act_valid     (act_valid),
      .act_ready     (act_ready),
      .act_pkt       (act_pkt),
      .act_verdict   (act_verdict),
      .prs_vd_valid  (prs_vd_valid),
      .prs_vd_ready  (prs_vd_ready),
      .prs_vd_pkt    (prs_vd_pkt),
      .prs_vd_verdict(prs_vd_verdict),
      .rsm_vd_valid  (rsm_vd_valid),
      .rsm_vd_ready  (rsm_vd_ready),
      .rsm_vd_pkt    (rsm_vd_pkt),
      .fill_valid    (fill_valid),
      .fill_flow     (fill_flow),
      .rel_valid     (rel_valid),
      .rel_ready     (rel_ready),
      .rel_pkt       (rel[EL_PBUF_RL_PKT_LSB+:PKT_WIDTH]),
      .rel_flow      (rel[PKT_WIDTH+:FLOW_WIDTH]),
      .rel_unpin     (rel[PKT_WIDTH+FLOW_WIDTH]),
      .rel_fwd       (rel[PKT_WIDTH+FLOW_WIDTH+1]),
      .rel_blocked   (rel[PKT_WIDTH+FLOW_WIDTH+2]),
      .rel_answer    (rel[PKT_WIDTH+FLOW_WIDTH+5]),
      .busy          (busy),
      .tcp_issue     (u_dut.tcp_pop),
      .act_issue     (u_dut.act_pop)
  );

  // The cover task gives every packet its verdict with the enqueue and never
  // stalls the release queue, which brings its cover points within reach.
  if (DIRECT) begin : g_direct
    always_comb begin
      assume (!act_valid && !prs_vd_valid && !rsm_vd_valid);
      assume (!tcp_valid || (tcp_vd_valid && tcp_tracked));
      assume (rel_ready);
    end
  end

  // The cover task reaches every block rule: a block kept past an empty
  // queue and taken by the next enqueue, and a block lifted by a flow end
  // and by a handle fill, each followed by a release of the flow.
  if (COVERS) begin : g_covers
    logic [CELLS-1:0] took_kept;
    logic [FLOWS-1:0] lifted_by_end;
    logic [FLOWS-1:0] lifted_by_fill;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        took_kept      <= '0;
        lifted_by_end  <= '0;
        lifted_by_fill <= '0;
      end else begin
        if (u_dut.rel_enq_s1 && u_dut.rel_empty_s1)
          took_kept[u_dut.rel_pkt_s1] <= u_dut.rel_kept_s1;
        if (fill_valid) lifted_by_fill[fill_flow] <= u_chk.flow_blocked[fill_flow];
        if (u_chk.rel_fire && u_chk.rel_tracked) begin
          lifted_by_end[u_chk.rel_model_flow]  <= u_chk.rel_was_blocked && u_chk.rel_end;
          lifted_by_fill[u_chk.rel_model_flow] <= 1'b0;
        end
      end
    end

    cover property (@(posedge clk) disable iff (!rst_n)
        u_chk.rel_fire && u_chk.rel_blocked && took_kept[rel[PKT_WIDTH-1:0]]);
    cover property (@(posedge clk) disable iff (!rst_n)
        u_chk.rel_fire && u_chk.rel_tracked && u_chk.rel_fwd &&
        lifted_by_end[u_chk.rel_model_flow]);
    cover property (@(posedge clk) disable iff (!rst_n)
        u_chk.rel_fire && u_chk.rel_tracked && u_chk.rel_fwd &&
        lifted_by_fill[u_chk.rel_model_flow]);
  end

  // ==========================================================================
  // Record layouts at the proof widths
  // ==========================================================================
  localparam int SEQ_WIDTH = $clog2(CELLS) + 1;
  localparam int OP_TRK = PKT_WIDTH + FLOW_WIDTH;
  localparam int OP_VDV = OP_TRK + 1;
  localparam int OP_VD = OP_TRK + 2;
  localparam int OP_END = OP_TRK + 4;
  localparam int OP_KIND = OP_TRK + 5;
  localparam int OP_WIDTH = OP_TRK + 7;
  localparam int RL_UNPIN = PKT_WIDTH + FLOW_WIDTH;
  localparam int RL_FWD = RL_UNPIN + 1;
  localparam int RL_BLOCKED = RL_UNPIN + 2;
  localparam int FQ_BLOCKED = PKT_WIDTH;
  localparam int FQ_BUSY = PKT_WIDTH + 1;
  localparam int PT_VD = FLOW_WIDTH;
  localparam int PT_VDV = FLOW_WIDTH + 2;
  localparam int PT_TRACKED = FLOW_WIDTH + 3;
  localparam int PT_HEAD = FLOW_WIDTH + 4;
  localparam int PT_END = FLOW_WIDTH + 5;

  // Places of an operation, ordered from the input queues to the release
  // queue. A queue entry ranks below the stages by its distance from the
  // queue head, and a release record ranks above them.
  localparam int RANK_W = 7;
  localparam logic [RANK_W-1:0] RANK_NONE = 0;
  localparam logic [RANK_W-1:0] RANK_QUEUE = 31;
  localparam logic [RANK_W-1:0] RANK_S1 = 33;
  localparam logic [RANK_W-1:0] RANK_S4 = 36;
  localparam logic [RANK_W-1:0] RANK_OUT = 63;
  localparam logic [RANK_W-1:0] RANK_DONE = 127;

  // ==========================================================================
  // Queue and stage views
  // ==========================================================================
  `EL_PBUF_FIFO_VIEW(tcpq, u_dut.u_tcp, IN_DEPTH, OP_WIDTH)
  `EL_PBUF_FIFO_VIEW(actq, u_dut.u_act, IN_DEPTH, OP_WIDTH)
  `EL_PBUF_FIFO_VIEW(prsq, u_dut.u_prs, IN_DEPTH, OP_WIDTH)
  `EL_PBUF_FIFO_VIEW(rsmq, u_dut.u_rsm, IN_DEPTH, OP_WIDTH)
  `EL_PBUF_FIFO_VIEW(fbq, u_dut.u_fb, FB_DEPTH, OP_WIDTH)
  `EL_PBUF_FIFO_VIEW(relq, u_dut.u_rel, REL_DEPTH, REL_WIDTH)

  logic [    FQ_BUSY:0] fq_memory  [FLOWS];
  logic [PKT_WIDTH-1:0] next_memory[CELLS];
  logic [     PT_END:0] pt_memory  [CELLS];

  for (genvar f = 0; f < FLOWS; f++) begin : g_fq_memory
    assign fq_memory[f] = u_dut.u_fq.g_flop.ram_memory[f];
  end
  for (genvar p = 0; p < CELLS; p++) begin : g_pkt_memory
    assign next_memory[p] = u_dut.u_next.g_flop.ram_memory[p];
    assign pt_memory[p]   = u_dut.u_pt.g_flop.ram_memory[p];
  end

  logic [         3:0] stage_valid;
  logic [OP_WIDTH-1:0] stage_op    [4];

  assign stage_valid = {
    u_dut.rel_valid_s4, u_dut.rel_valid_s3, u_dut.rel_valid_s2, u_dut.rel_valid_s1
  };
  assign stage_op[0] = u_dut.rel_op_s1;
  assign stage_op[1] = u_dut.rel_op_s2;
  assign stage_op[2] = u_dut.rel_op_s3;
  assign stage_op[3] = u_dut.rel_op_s4;

  // ==========================================================================
  // Operations of each packet
  // ==========================================================================
  logic [   RANK_W-1:0] enq_rank    [CELLS];
  logic [   RANK_W-1:0] act_rank    [CELLS];
  logic [   RANK_W-1:0] rel_rank    [CELLS];
  logic [          4:0] enq_count   [CELLS];
  logic [          4:0] act_count   [CELLS];
  logic [          4:0] direct_count[CELLS];
  logic [          4:0] head_count  [CELLS];
  logic [          4:0] rec_count   [CELLS];
  logic [ OP_WIDTH-1:0] enq_op      [CELLS];
  logic [ OP_WIDTH-1:0] act_op      [CELLS];
  logic [ OP_WIDTH-1:0] direct_op   [CELLS];
  logic [ OP_WIDTH-1:0] head_op     [CELLS];
  logic [REL_WIDTH-1:0] rec         [CELLS];
  logic                 kinds_ok;

  function automatic logic [1:0] op_kind(logic [OP_WIDTH-1:0] op);
    return op[OP_KIND+:2];
  endfunction

  function automatic int op_pkt(logic [OP_WIDTH-1:0] op);
    return int'(op[PKT_WIDTH-1:0]);
  endfunction

  always_comb begin
    for (int p = 0; p < CELLS; p++) begin
      enq_rank[p]     = RANK_DONE;
      act_rank[p]     = RANK_NONE;
      rel_rank[p]     = RANK_NONE;
      enq_count[p]    = '0;
      act_count[p]    = '0;
      direct_count[p] = '0;
      head_count[p]   = '0;
      rec_count[p]    = '0;
      enq_op[p]       = '0;
      act_op[p]       = '0;
      direct_op[p]    = '0;
      head_op[p]      = '0;
      rec[p]          = '0;
    end
    kinds_ok = 1'b1;

    // Input and follow-up queues
    for (int slot = 0; slot < IN_DEPTH; slot++) begin
      if (tcpq_valid[slot]) begin
        enq_count[op_pkt(tcpq_data[slot])] += 1;
        enq_rank[op_pkt(tcpq_data[slot])] = RANK_QUEUE - RANK_W'(slot);
        enq_op[op_pkt(tcpq_data[slot])]   = tcpq_data[slot];
        if (op_kind(tcpq_data[slot]) != EL_PBUF_OP_ENQ) kinds_ok = 1'b0;
      end
      if (actq_valid[slot]) begin
        act_count[op_pkt(actq_data[slot])] += 1;
        act_rank[op_pkt(actq_data[slot])] = RANK_QUEUE - RANK_W'(slot);
        act_op[op_pkt(actq_data[slot])]   = actq_data[slot];
        if (op_kind(actq_data[slot]) != EL_PBUF_OP_ACT) kinds_ok = 1'b0;
      end
      if (prsq_valid[slot]) begin
        direct_count[op_pkt(prsq_data[slot])] += 1;
        direct_op[op_pkt(prsq_data[slot])] = prsq_data[slot];
        if (op_kind(prsq_data[slot]) != EL_PBUF_OP_DIRECT) kinds_ok = 1'b0;
      end
      if (rsmq_valid[slot]) begin
        direct_count[op_pkt(rsmq_data[slot])] += 1;
        direct_op[op_pkt(rsmq_data[slot])] = rsmq_data[slot];
        if (op_kind(rsmq_data[slot]) != EL_PBUF_OP_DIRECT) kinds_ok = 1'b0;
        if (rsmq_data[slot][OP_VD+:2] != EL_VERDICT_FREE) kinds_ok = 1'b0;
      end
    end
    for (int slot = 0; slot < FB_DEPTH; slot++) begin
      if (fbq_valid[slot]) begin
        head_count[op_pkt(fbq_data[slot])] += 1;
        rel_rank[op_pkt(fbq_data[slot])] = RANK_QUEUE - RANK_W'(slot);
        head_op[op_pkt(fbq_data[slot])]  = fbq_data[slot];
        if (op_kind(fbq_data[slot]) != EL_PBUF_OP_HEAD) kinds_ok = 1'b0;
      end
    end

    // Pipeline stages
    for (int stage = 0; stage < 4; stage++) begin
      if (stage_valid[stage]) begin
        case (stage_op[stage][OP_KIND+:2])
          EL_PBUF_OP_ENQ: begin
            enq_count[op_pkt(stage_op[stage])] += 1;
            enq_rank[op_pkt(stage_op[stage])] = RANK_S1 + RANK_W'(stage);
            enq_op[op_pkt(stage_op[stage])]   = stage_op[stage];
          end
          EL_PBUF_OP_ACT: begin
            act_count[op_pkt(stage_op[stage])] += 1;
            act_rank[op_pkt(stage_op[stage])] = RANK_S1 + RANK_W'(stage);
            act_op[op_pkt(stage_op[stage])]   = stage_op[stage];
          end
          EL_PBUF_OP_DIRECT: begin
            direct_count[op_pkt(stage_op[stage])] += 1;
            direct_op[op_pkt(stage_op[stage])] = stage_op[stage];
          end
          default: begin
            head_count[op_pkt(stage_op[stage])] += 1;
            rel_rank[op_pkt(stage_op[stage])] = RANK_S1 + RANK_W'(stage);
            head_op[op_pkt(stage_op[stage])]  = stage_op[stage];
          end
        endcase
      end
    end

    // Release queue
    for (int slot = 0; slot < REL_DEPTH; slot++) begin
      if (relq_valid[slot]) begin
        rec_count[int'(relq_data[slot][PKT_WIDTH-1:0])] += 1;
        rel_rank[int'(relq_data[slot][PKT_WIDTH-1:0])] = RANK_OUT - RANK_W'(slot);
        rec[int'(relq_data[slot][PKT_WIDTH-1:0])] = relq_data[slot];
      end
    end
  end

  // ==========================================================================
  // Model view
  // ==========================================================================
  logic                  live          [CELLS];
  logic                  tracked       [CELLS];
  logic [FLOW_WIDTH-1:0] flow          [CELLS];
  logic [ SEQ_WIDTH-1:0] offset        [CELLS];
  logic [           1:0] verdict       [CELLS];
  logic                  ends          [CELLS];
  logic                  decided       [CELLS];
  logic [ SEQ_WIDTH-1:0] flow_count    [FLOWS];
  logic [ SEQ_WIDTH-1:0] flow_live     [FLOWS];
  logic                  blocked_before[CELLS];
  logic                  blocked_out   [FLOWS];
  logic                  pred_held     [CELLS];
  logic                  has_pred      [CELLS];
  logic [ PKT_WIDTH-1:0] pred          [CELLS];
  logic                  has_succ      [CELLS];
  logic [ PKT_WIDTH-1:0] succ          [CELLS];
  logic                  listed        [CELLS];
  logic                  flow_busy     [FLOWS];
  logic [ PKT_WIDTH-1:0] flow_tail     [FLOWS];

  function automatic logic block_step(logic blocked, logic [1:0] verdict_code, logic flow_end);
    return (blocked || (verdict_code == EL_VERDICT_BLOCK)) && !flow_end;
  endfunction

  always_comb begin
    for (int p = 0; p < CELLS; p++) begin
      live[p]    = u_chk.pkt_state[p] != 2'd0;
      decided[p] = u_chk.pkt_state[p] == 2'd2;
      tracked[p] = u_chk.pkt_tracked[p];
      flow[p]    = u_chk.pkt_flow[p];
      verdict[p] = u_chk.pkt_verdict[p];
      ends[p]    = u_chk.pkt_end[p];
      offset[p]  = u_chk.pkt_seq[p] - u_chk.flow_rel[u_chk.pkt_flow[p]];
      listed[p]  = live[p] && tracked[p] && (enq_rank[p] > RANK_S1) && (rel_rank[p] <= RANK_S1);
    end
    for (int f = 0; f < FLOWS; f++) begin
      flow_count[f] = u_chk.flow_enq[f] - u_chk.flow_rel[f];
      flow_live[f]  = '0;
      for (int p = 0; p < CELLS; p++) begin
        if (live[p] && tracked[p] && (int'(flow[p]) == f)) flow_live[f] += 1'b1;
      end
    end

    // Neighbours in the flow order
    for (int p = 0; p < CELLS; p++) begin
      has_pred[p] = 1'b0;
      pred[p]     = '0;
      has_succ[p] = 1'b0;
      succ[p]     = '0;
      for (int q = 0; q < CELLS; q++) begin
        if (live[q] && tracked[q] && (flow[q] == flow[p])) begin
          if (offset[q] + 1'b1 == offset[p]) begin
            has_pred[p] = 1'b1;
            pred[p]     = PKT_WIDTH'(q);
          end
          if (offset[q] == offset[p] + 1'b1) begin
            has_succ[p] = 1'b1;
            succ[p]     = PKT_WIDTH'(q);
          end
        end
      end
      if (offset[p] == 0) has_pred[p] = 1'b0;
      pred_held[p] = has_pred[p] && (rel_rank[pred[p]] <= RANK_S4);
    end

    // Block state ahead of each packet, and after every packet that has
    // left its flow queue
    for (int p = 0; p < CELLS; p++) begin
      blocked_before[p] = u_chk.flow_blocked[flow[p]];
      for (int o = 0; o < CELLS; o++) begin
        for (int q = 0; q < CELLS; q++) begin
          if (live[q] && tracked[q] && (flow[q] == flow[p]) && (int'(offset[q]) == o) &&
              (offset[q] < offset[p]))
            blocked_before[p] = block_step(blocked_before[p], verdict[q], ends[q]);
        end
      end
    end
    for (int f = 0; f < FLOWS; f++) begin
      blocked_out[f] = u_chk.flow_blocked[f];
      flow_busy[f]   = 1'b0;
      flow_tail[f]   = '0;
      for (int o = 0; o < CELLS; o++) begin
        for (int q = 0; q < CELLS; q++) begin
          if (live[q] && tracked[q] && (int'(flow[q]) == f) && (int'(offset[q]) == o)) begin
            if (rel_rank[q] > RANK_S1)
              blocked_out[f] = block_step(blocked_out[f], verdict[q], ends[q]);
            if (listed[q]) begin
              flow_busy[f] = 1'b1;
              flow_tail[f] = PKT_WIDTH'(q);
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Proof invariants
  // ==========================================================================
  // Every operation in a queue or a stage belongs to a packet of the model
  // and is in the place that its history allows, and the flow queue, kept
  // bit, next-packet and packet-state tables follow from the model and from
  // those places. They make the properties inductive and are proved with
  // them.
  if (INVARIANTS) begin : g_invariants
    // Nothing moves before the flow queue table is clear
    for (genvar f = 0; f < FLOWS; f++) begin : g_init
      assert property (@(posedge clk) disable iff (!rst_n)
          u_dut.rel_init_done || ((u_chk.flow_enq[f] == 0) && (u_chk.flow_rel[f] == 0) &&
          !u_chk.flow_blocked[f] && !u_dut.rel_kept[f] &&
          ((f >= int'(u_dut.rel_init_flow)) || (fq_memory[f] == '0))));
    end
    assert property (@(posedge clk) disable iff (!rst_n)
        u_dut.rel_init_done || (stage_valid == '0));

    // Queue bounds of the issue rules
    assert property (@(posedge clk) disable iff (!rst_n) int'(u_dut.rel_count) + $countones(
        stage_valid
    ) <= REL_DEPTH);
    assert property (@(posedge clk) disable iff (!rst_n) int'(u_dut.fb_count) + $countones(
        stage_valid
    ) <= 5);
    assert property (@(posedge clk) disable iff (!rst_n) kinds_ok);

    for (genvar f = 0; f < FLOWS; f++) begin : g_flow
      logic [FQ_BUSY:0] fq_entry;
      assign fq_entry = fq_memory[f];

      // Flow numbers of the model
      assert property (@(posedge clk) disable iff (!rst_n) flow_count[f] == flow_live[f]);

      // Flow queue and kept bit
      assert property (@(posedge clk) disable iff (!rst_n)
          !u_dut.rel_init_done || (fq_entry[FQ_BUSY] == flow_busy[f]));
      assert property (@(posedge clk) disable iff (!rst_n)
          !u_dut.rel_init_done || !flow_busy[f] ||
          ((fq_entry[PKT_WIDTH-1:0] == flow_tail[f]) && (fq_entry[FQ_BLOCKED] == blocked_out[f])));
      assert property (@(posedge clk) disable iff (!rst_n)
          !u_dut.rel_init_done || flow_busy[f] || (u_dut.rel_kept[f] == blocked_out[f]));
    end

    for (genvar p = 0; p < CELLS; p++) begin : g_pkt
      logic [PT_END:0] pt_entry;
      logic applied;
      logic ops_none;

      assign pt_entry = pt_memory[p];
      assign applied = decided[p] && (act_count[p] == 0);
      assign ops_none = (enq_count[p] == 0) && (act_count[p] == 0) && (direct_count[p] == 0) &&
          (head_count[p] == 0) && (rec_count[p] == 0);

      // A free packet has no operation and no record
      assert property (@(posedge clk) disable iff (!rst_n) live[p] || ops_none);

      // At most one operation of each kind
      assert property (@(posedge clk) disable iff (!rst_n)
          (enq_count[p] <= 1) && (act_count[p] <= 1) && (direct_count[p] <= 1) &&
          (head_count[p] <= 1) && (rec_count[p] <= 1) && (head_count[p] + rec_count[p] <= 1));

      // Flow numbers of a tracked packet
      assert property (@(posedge clk) disable iff (!rst_n)
          !(live[p] && tracked[p]) || (offset[p] < flow_count[flow[p]]));
      for (genvar q = 0; q < CELLS; q++) begin : g_pair
        if (q != p) begin : g_other
          assert property (@(posedge clk) disable iff (!rst_n)
              !(live[p] && tracked[p] && live[q] && tracked[q] && (flow[p] == flow[q])) ||
              (offset[p] != offset[q]));

          // Flow order of enqueues and releases
          assert property (@(posedge clk) disable iff (!rst_n)
              !(live[p] && tracked[p] && live[q] && tracked[q] && (flow[p] == flow[q]) &&
                (offset[p] < offset[q])) ||
              (((enq_rank[p] == RANK_DONE) || (enq_rank[p] > enq_rank[q])) &&
               ((rel_rank[q] == RANK_NONE) || (rel_rank[p] > rel_rank[q]))));
        end
      end
      assert property (@(posedge clk) disable iff (!rst_n) u_dut.rel_init_done || !live[p]);

      // Operations by packet kind and state
      assert property (@(posedge clk) disable iff (!rst_n)
          !(live[p] && !tracked[p]) || ((head_count[p] == 0) &&
          (decided[p] ?
           (((direct_count[p] == 1) && (enq_count[p] == 0) && (act_count[p] == 0) &&
             (rec_count[p] == 0)) ||
            ((rec_count[p] == 1) && (enq_count[p] == 0) && (act_count[p] == 0) &&
             (direct_count[p] == 0)) ||
            ((enq_count[p] == 1) && enq_op[p][OP_VDV] && (act_count[p] == 0) &&
             (direct_count[p] == 0) && (rec_count[p] == 0)) ||
            ((enq_count[p] == 1) && !enq_op[p][OP_VDV] && (act_count[p] == 1) &&
             (direct_count[p] == 0) && (rec_count[p] == 0)) ||
            ((enq_count[p] == 0) && (act_count[p] == 1) && (direct_count[p] == 0) &&
             (rec_count[p] == 0) && !pt_entry[PT_TRACKED])) :
           ((act_count[p] == 0) && (direct_count[p] == 0) && (rec_count[p] == 0) &&
            (((enq_count[p] == 1) && !enq_op[p][OP_VDV]) ||
             ((enq_count[p] == 0) && !pt_entry[PT_TRACKED]))))));

      assert property (@(posedge clk) disable iff (!rst_n)
          !(live[p] && tracked[p]) || ((direct_count[p] == 0) &&
          ((enq_count[p] == 1) ?
           ((head_count[p] == 0) && (rec_count[p] == 0) &&
            (act_count[p] == ((decided[p] && !enq_op[p][OP_VDV]) ? 1 : 0))) :
           (decided[p] ?
            ((act_count[p] == 1) ? ((head_count[p] == 0) && (rec_count[p] == 0)) :
             ((head_count[p] + rec_count[p]) == (pt_entry[PT_HEAD] ? 1 : 0))) :
            ((act_count[p] == 0) && (head_count[p] == 0) && (rec_count[p] == 0))))));

      // Contents of the operations and records
      assert property (@(posedge clk) disable iff (!rst_n)
          !(live[p] && (enq_count[p] == 1)) ||
          ((enq_op[p][OP_TRK] == tracked[p]) && (enq_op[p][OP_END] == ends[p]) &&
           (!tracked[p] || (enq_op[p][PKT_WIDTH+:FLOW_WIDTH] == flow[p])) &&
           (!enq_op[p][OP_VDV] || (decided[p] && (enq_op[p][OP_VD+:2] == verdict[p])))));
      assert property (@(posedge clk) disable iff (!rst_n)
          !(live[p] && (act_count[p] == 1)) || (decided[p] && (act_op[p][OP_VD+:2] == verdict[p])));
      assert property (@(posedge clk) disable iff (!rst_n)
          !(live[p] && (direct_count[p] == 1)) ||
          (decided[p] && !tracked[p] && (direct_op[p][OP_VD+:2] == verdict[p])));
      assert property (@(posedge clk) disable iff (!rst_n)
          !(live[p] && (head_count[p] == 1)) ||
          ((head_op[p][PKT_WIDTH+:FLOW_WIDTH] == flow[p]) && (head_op[p][OP_VD+:2] == verdict[p]) &&
           (head_op[p][OP_END] == ends[p])));
      assert property (@(posedge clk) disable iff (!rst_n)
          !(live[p] && (rec_count[p] == 1)) ||
          (decided[p] && (rec[p][RL_UNPIN] == tracked[p]) &&
           (!tracked[p] || (rec[p][PKT_WIDTH+:FLOW_WIDTH] == flow[p])) &&
           (rec[p][RL_FWD] == ((verdict[p] == EL_VERDICT_FWD) && !(tracked[p] && blocked_before[p]))) &&
           (rec[p][RL_BLOCKED] == ((verdict[p] == EL_VERDICT_FWD) && tracked[p] && blocked_before[p]))));

      // An el_act verdict follows its enqueue through the stages
      assert property (@(posedge clk) disable iff (!rst_n)
          !(live[p] && (act_count[p] == 1) && (act_rank[p] >= RANK_S1)) ||
          (enq_rank[p] > act_rank[p]));

      // Packet state table
      assert property (@(posedge clk) disable iff (!rst_n)
          !(live[p] && tracked[p] && (enq_count[p] == 0)) ||
          ((pt_entry[FLOW_WIDTH-1:0] == flow[p]) && pt_entry[PT_TRACKED] &&
           (pt_entry[PT_END] == ends[p]) && (pt_entry[PT_HEAD] == !pred_held[p]) &&
           (pt_entry[PT_HEAD] || (pt_entry[PT_VDV] == applied)) &&
           (pt_entry[PT_HEAD] || !applied || (pt_entry[PT_VD+:2] == verdict[p]))));

      // Next-packet table
      assert property (@(posedge clk) disable iff (!rst_n)
          !(listed[p] && has_succ[p] && listed[succ[p]]) ||
          (next_memory[p] == succ[p]));
    end

    // Stage registers
    for (genvar stage = 1; stage <= 4; stage++) begin : g_stage
      logic [OP_WIDTH-1:0] op;
      logic [PKT_WIDTH-1:0] pkt;
      logic valid;
      logic [RANK_W-1:0] rank;

      assign rank = RANK_S1 + RANK_W'(stage - 1);
      assign op = stage_op[stage-1];
      assign pkt = op[PKT_WIDTH-1:0];
      assign valid = stage_valid[stage-1];

      if (stage == 1) begin : g_s1
        // The flow queue entry read for stage 1 is the current one
        assert property (@(posedge clk) disable iff (!rst_n) !(valid && ((op_kind(
            op
        ) == EL_PBUF_OP_HEAD) || ((op_kind(
            op
        ) == EL_PBUF_OP_ENQ) && op[OP_TRK]))) ||
            (u_dut.rel_fq_s1 == fq_memory[op[PKT_WIDTH+:FLOW_WIDTH]]));
      end else begin : g_later
        logic is_head;
        logic fwd;
        logic dropb;
        logic has_next;

        if (stage == 2) begin : g_s2
          assign is_head = u_dut.rel_is_head_s2;
          assign fwd = u_dut.rel_fwd_s2;
          assign dropb = u_dut.rel_dropb_s2;
          assign has_next = u_dut.rel_succ_s2;
          assert property (@(posedge clk) disable iff (!rst_n) !(valid && (op_kind(
              op
          ) == EL_PBUF_OP_HEAD) && has_next) || (u_dut.rel_next_rdata == succ[pkt]));
        end else if (stage == 3) begin : g_s3
          assign is_head = u_dut.rel_is_head_s3;
          assign fwd = u_dut.rel_fwd_s3;
          assign dropb = u_dut.rel_dropb_s3;
          assign has_next = u_dut.rel_succ_s3;
          assert property (@(posedge clk) disable iff (!rst_n)
              !valid || (u_dut.rel_pt_pkt_s3 ==
              (((op_kind(
              op
          ) == EL_PBUF_OP_HEAD) && has_next) ? succ[pkt] : pkt)));
        end else begin : g_s4
          assign is_head = u_dut.rel_is_head_s4;
          assign fwd = u_dut.rel_fwd_s4;
          assign dropb = u_dut.rel_dropb_s4;
          assign has_next = u_dut.rel_succ_s4;
          assert property (@(posedge clk) disable iff (!rst_n)
              !valid || (u_dut.rel_pt_pkt_s4 ==
              (((op_kind(
              op
          ) == EL_PBUF_OP_HEAD) && has_next) ? succ[pkt] : pkt)));
          // The packet state entry read for stage 4 is the current one
          assert property (@(posedge clk) disable iff (!rst_n) !(valid && ((op_kind(
              op
          ) == EL_PBUF_OP_ACT) || ((op_kind(
              op
          ) == EL_PBUF_OP_HEAD) && has_next))) ||
              (u_dut.rel_pt_s4 == pt_memory[u_dut.rel_pt_pkt_s4]));
        end

        // Head found on enqueue, successor and block seen on release
        assert property (@(posedge clk) disable iff (!rst_n) !(valid && (op_kind(
            op
        ) == EL_PBUF_OP_ENQ) && op[OP_TRK]) ||
            (is_head == !(has_pred[pkt] && (rel_rank[pred[pkt]] <= rank))));
        assert property (@(posedge clk) disable iff (!rst_n) !(valid && (op_kind(
            op
        ) == EL_PBUF_OP_HEAD)) ||
            ((has_next == (has_succ[pkt] && (enq_rank[succ[pkt]] > rank))) &&
             (fwd == ((verdict[pkt] == EL_VERDICT_FWD) && !blocked_before[pkt])) &&
             (dropb == ((verdict[pkt] == EL_VERDICT_FWD) && blocked_before[pkt]))));
        assert property (@(posedge clk) disable iff (!rst_n) !(valid && (op_kind(
            op
        ) != EL_PBUF_OP_HEAD)) || !has_next);
      end
    end
  end

endmodule

`undef EL_PBUF_FIFO_VIEW
