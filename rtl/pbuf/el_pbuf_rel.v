// ============================================================================
// el_pbuf_rel.v : verdicts, per-flow release queues and release decisions
// ============================================================================

`include "el_defs.vh"
`include "el_pbuf_defs.vh"

module el_pbuf_rel #(
    parameter integer CELLS    = EL_CELLS,
    parameter integer PKT_ID_W = EL_PKT_ID_W,
    parameter integer FLOWS    = EL_FLOWS_CACHED,
    parameter integer FLOW_W   = EL_FLOW_W,
    parameter integer IN_DEPTH  = EL_PBUF_IN_DEPTH,
    parameter integer FB_DEPTH  = EL_PBUF_FB_DEPTH,
    parameter integer REL_DEPTH = EL_PBUF_REL_DEPTH
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    // el_tcp packets
    input  wire                                          tcp_valid,
    output wire                                          tcp_ready,
    input  wire [                          PKT_ID_W-1:0] tcp_pkt,
    input  wire [                            FLOW_W-1:0] tcp_flow,
    input  wire                                          tcp_tracked,
    input  wire                                          tcp_vd_valid,
    input  wire [                      EL_VERDICT_W-1:0] tcp_verdict,
    input  wire                                          tcp_end,
    // el_act verdicts
    input  wire                                          act_valid,
    output wire                                          act_ready,
    input  wire [                          PKT_ID_W-1:0] act_pkt,
    input  wire [                      EL_VERDICT_W-1:0] act_verdict,
    // el_prs verdicts
    input  wire                                          prs_vd_valid,
    output wire                                          prs_vd_ready,
    input  wire [                          PKT_ID_W-1:0] prs_vd_pkt,
    input  wire [                      EL_VERDICT_W-1:0] prs_vd_verdict,
    // el_rsm frees
    input  wire                                          rsm_vd_valid,
    output wire                                          rsm_vd_ready,
    input  wire [                          PKT_ID_W-1:0] rsm_vd_pkt,
    input  wire                                          rsm_vd_kept,
    // flow handles filled by el_fcache
    input  wire                                          fill_valid,
    input  wire [                            FLOW_W-1:0] fill_flow,
    // release decisions
    output wire                                          rel_valid,
    input  wire                                          rel_ready,
    output wire [PKT_ID_W+FLOW_W+EL_PBUF_RL_FLAGS_W-1:0] rel,
    output wire                                          busy
);

  // ==========================================================================
  // Record layouts at the instance widths
  // ==========================================================================
  // Fields after the packet and flow fields move by the width difference
  // from the include file, which is zero at the default widths.
  localparam integer PKT_SHIFT = PKT_ID_W - EL_PKT_ID_W;
  localparam integer FLOW_SHIFT = FLOW_W - EL_FLOW_W;
  localparam integer ID_SHIFT = PKT_SHIFT + FLOW_SHIFT;

  localparam integer OP_PKT_LSB = EL_PBUF_OP_PKT_LSB;
  localparam integer OP_FLOW_LSB = EL_PBUF_OP_FLOW_LSB + PKT_SHIFT;
  localparam integer OP_TRK_LSB = EL_PBUF_OP_TRK_LSB + ID_SHIFT;
  localparam integer OP_VDV_LSB = EL_PBUF_OP_VDV_LSB + ID_SHIFT;
  localparam integer OP_VD_LSB = EL_PBUF_OP_VD_LSB + ID_SHIFT;
  localparam integer OP_END = EL_PBUF_OP_END + ID_SHIFT;
  localparam integer OP_KEPT = EL_PBUF_OP_KEPT + ID_SHIFT;
  localparam integer OP_KIND_LSB = EL_PBUF_OP_KIND_LSB + ID_SHIFT;
  localparam integer OP_W = EL_PBUF_OP_W + ID_SHIFT;

  localparam integer FQ_TAIL_LSB = EL_PBUF_FQ_TAIL_LSB;
  localparam integer FQ_BLOCKED = EL_PBUF_FQ_BLOCKED + PKT_SHIFT;
  localparam integer FQ_BUSY = EL_PBUF_FQ_BUSY + PKT_SHIFT;
  localparam integer FQ_W = EL_PBUF_FQ_W + PKT_SHIFT;

  localparam integer PT_FLOW_LSB = EL_PBUF_PT_FLOW_LSB;
  localparam integer PT_VD_LSB = EL_PBUF_PT_VD_LSB + FLOW_SHIFT;
  localparam integer PT_VDV = EL_PBUF_PT_VDV + FLOW_SHIFT;
  localparam integer PT_TRACKED = EL_PBUF_PT_TRACKED + FLOW_SHIFT;
  localparam integer PT_HEAD = EL_PBUF_PT_HEAD + FLOW_SHIFT;
  localparam integer PT_END = EL_PBUF_PT_END + FLOW_SHIFT;
  localparam integer PT_W = EL_PBUF_PT_W + FLOW_SHIFT;

  localparam integer RL_W = EL_PBUF_RL_W + ID_SHIFT;

  localparam integer IN_COUNT_W = $clog2(IN_DEPTH + 1);
  localparam integer FB_COUNT_W = $clog2(FB_DEPTH + 1);
  localparam integer REL_COUNT_W = $clog2(REL_DEPTH + 1);
  localparam integer FLOW_LAST_INDEX = FLOWS - 1;
  localparam [FLOW_W-1:0] FLOW_LAST = FLOW_LAST_INDEX[FLOW_W-1:0];

  // ==========================================================================
  // Flow queue table clear after reset
  // ==========================================================================
  reg              rel_init_done;
  reg [FLOW_W-1:0] rel_init_flow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_init_done <= 1'b0;
      rel_init_flow <= {FLOW_W{1'b0}};
    end else if (!rel_init_done) begin
      rel_init_flow <= rel_init_flow + 1'b1;
      rel_init_done <= (rel_init_flow == FLOW_LAST);
    end
  end

  // ==========================================================================
  // Input queues
  // ==========================================================================
  wire                  tcp_in_ready;
  wire                  act_in_ready;
  wire                  prs_in_ready;
  wire                  rsm_in_ready;
  wire                  tcp_op_valid;
  wire                  act_op_valid;
  wire                  prs_op_valid;
  wire                  rsm_op_valid;
  wire [      OP_W-1:0] tcp_op;
  wire [      OP_W-1:0] act_op;
  wire [      OP_W-1:0] prs_op;
  wire [      OP_W-1:0] rsm_op;
  wire [IN_COUNT_W-1:0] tcp_count;
  wire [IN_COUNT_W-1:0] act_count;
  wire [IN_COUNT_W-1:0] prs_count;
  wire [IN_COUNT_W-1:0] rsm_count;
  wire                  tcp_pop;
  wire                  act_pop;
  wire                  prs_pop;
  wire                  rsm_pop;

  el_fifo #(
      .WIDTH(OP_W),
      .DEPTH(IN_DEPTH)
  ) u_tcp (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tcp_valid && rel_init_done),
      .in_ready(tcp_in_ready),
      .in_data({
        EL_PBUF_OP_ENQ, tcp_end, tcp_verdict, tcp_vd_valid, tcp_tracked, tcp_flow, tcp_pkt
      }),
      .out_valid(tcp_op_valid),
      .out_ready(tcp_pop),
      .out_data(tcp_op),
      .count(tcp_count)
  );

  el_fifo #(
      .WIDTH(OP_W),
      .DEPTH(IN_DEPTH)
  ) u_act (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (act_valid && rel_init_done),
      .in_ready (act_in_ready),
      .in_data  ({EL_PBUF_OP_ACT, 1'b0, act_verdict, 1'b1, 1'b0, {FLOW_W{1'b0}}, act_pkt}),
      .out_valid(act_op_valid),
      .out_ready(act_pop),
      .out_data (act_op),
      .count    (act_count)
  );

  el_fifo #(
      .WIDTH(OP_W),
      .DEPTH(IN_DEPTH)
  ) u_prs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(prs_vd_valid && rel_init_done),
      .in_ready(prs_in_ready),
      .in_data({EL_PBUF_OP_DIRECT, 1'b0, prs_vd_verdict, 1'b1, 1'b0, {FLOW_W{1'b0}}, prs_vd_pkt}),
      .out_valid(prs_op_valid),
      .out_ready(prs_pop),
      .out_data(prs_op),
      .count(prs_count)
  );

  el_fifo #(
      .WIDTH(OP_W),
      .DEPTH(IN_DEPTH)
  ) u_rsm (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsm_vd_valid && rel_init_done),
      .in_ready(rsm_in_ready),
      .in_data({
        EL_PBUF_OP_DIRECT, rsm_vd_kept, EL_VERDICT_FREE, 1'b1, 1'b0, {FLOW_W{1'b0}}, rsm_vd_pkt
      }),
      .out_valid(rsm_op_valid),
      .out_ready(rsm_pop),
      .out_data(rsm_op),
      .count(rsm_count)
  );

  assign tcp_ready    = tcp_in_ready && rel_init_done;
  assign act_ready    = act_in_ready && rel_init_done;
  assign prs_vd_ready = prs_in_ready && rel_init_done;
  assign rsm_vd_ready = rsm_in_ready && rel_init_done;

  // ==========================================================================
  // Issue
  // ==========================================================================
  // Queue heads that follow from a release go first. New operations wait
  // while any is queued, so at most five follow-ups are ever outstanding.
  // el_tcp goes ahead of el_act, so an enqueue is applied before the
  // verdict that el_act can only send after it.
  reg rel_valid_s1;
  reg rel_valid_s2;
  reg rel_valid_s3;
  reg rel_valid_s4;

  wire fb_valid;
  wire [OP_W-1:0] fb_op;
  wire [FB_COUNT_W-1:0] fb_count;
  wire fb_in_ready;
  wire [REL_COUNT_W-1:0] rel_count;
  wire rel_in_ready;

  wire [ REL_COUNT_W+1:0] rel_pending = {2'b00, rel_count} +
      {{(REL_COUNT_W + 1) {1'b0}}, rel_valid_s1} + {{(REL_COUNT_W + 1) {1'b0}}, rel_valid_s2} +
      {{(REL_COUNT_W + 1) {1'b0}}, rel_valid_s3} + {{(REL_COUNT_W + 1) {1'b0}}, rel_valid_s4};
  wire rel_credit = rel_init_done && rel_in_ready && (rel_pending < REL_DEPTH[REL_COUNT_W+1:0]);
  wire rel_fb_idle = !fb_valid && (fb_count == {FB_COUNT_W{1'b0}});
  wire rel_new_ok = rel_credit && rel_fb_idle && fb_in_ready;

  wire rel_fb_go = rel_credit && fb_valid;
  assign tcp_pop = rel_new_ok && tcp_op_valid;
  assign act_pop = rel_new_ok && !tcp_op_valid && act_op_valid;
  assign prs_pop = rel_new_ok && !tcp_op_valid && !act_op_valid && prs_op_valid;
  assign rsm_pop = rel_new_ok && !tcp_op_valid && !act_op_valid && !prs_op_valid && rsm_op_valid;

  wire rel_issue = rel_fb_go || tcp_pop || act_pop || prs_pop || rsm_pop;
  wire [OP_W-1:0] rel_op_s0 = rel_fb_go ? fb_op : tcp_pop ? tcp_op :
      act_pop ? act_op : prs_pop ? prs_op : rsm_op;

  wire [EL_PBUF_OP_KIND_W-1:0] rel_kind_s0 = rel_op_s0[OP_KIND_LSB+:EL_PBUF_OP_KIND_W];
  wire rel_fq_read_s0 = rel_issue && ((rel_kind_s0 == EL_PBUF_OP_HEAD) ||
      ((rel_kind_s0 == EL_PBUF_OP_ENQ) && rel_op_s0[OP_TRK_LSB]));

  // ==========================================================================
  // Stage 1: flow queue
  // ==========================================================================
  reg [OP_W-1:0] rel_op_s1;
  wire [FQ_W-1:0] rel_fq_rdata;
  reg rel_fq_last_valid;
  reg [FLOW_W-1:0] rel_fq_last_flow;
  reg [FQ_W-1:0] rel_fq_last_data;

  wire [FLOW_W-1:0] rel_flow_s1 = rel_op_s1[OP_FLOW_LSB+:FLOW_W];
  wire [PKT_ID_W-1:0] rel_pkt_s1 = rel_op_s1[OP_PKT_LSB+:PKT_ID_W];
  wire [EL_PBUF_OP_KIND_W-1:0] rel_kind_s1 = rel_op_s1[OP_KIND_LSB+:EL_PBUF_OP_KIND_W];
  wire [EL_VERDICT_W-1:0] rel_verdict_s1 = rel_op_s1[OP_VD_LSB+:EL_VERDICT_W];
  wire rel_enq_s1 = rel_valid_s1 && (rel_kind_s1 == EL_PBUF_OP_ENQ) && rel_op_s1[OP_TRK_LSB];
  wire rel_head_s1 = rel_valid_s1 && (rel_kind_s1 == EL_PBUF_OP_HEAD);

  // Write of the previous cycle is not yet visible to this read
  wire [FQ_W-1:0] rel_fq_s1 =
      (rel_fq_last_valid && (rel_fq_last_flow == rel_flow_s1)) ? rel_fq_last_data : rel_fq_rdata;
  wire [PKT_ID_W-1:0] rel_tail_s1 = rel_fq_s1[FQ_TAIL_LSB+:PKT_ID_W];
  wire rel_empty_s1 = !rel_fq_s1[FQ_BUSY];
  wire rel_blocked_s1 = rel_fq_s1[FQ_BLOCKED];
  wire rel_last_s1 = (rel_tail_s1 == rel_pkt_s1);
  wire rel_fwd_verdict_s1 = (rel_verdict_s1 == EL_VERDICT_FWD);
  wire rel_end_s1 = rel_op_s1[OP_END];

  wire rel_fq_write_s1 = rel_enq_s1 || rel_head_s1;
  reg [FQ_W-1:0] rel_fq_wdata_s1;

  // Block kept past an empty queue
  // A frame that el_tcp classified before the block reached the context can
  // enter the queue after the block frame has left it, so a queue that
  // empties while blocked leaves its flow's kept bit set, and the next frame
  // to enter an empty queue takes the block from it. A flow end lifts it, and
  // so does el_fcache filling the handle with another flow, which happens
  // only after every frame of the old flow has been released.
  reg [FLOWS-1:0] rel_kept;
  wire rel_kept_s1 = rel_kept[rel_flow_s1];
  wire rel_block_after_s1 = (rel_blocked_s1 || (rel_verdict_s1 == EL_VERDICT_BLOCK)) && !rel_end_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_kept <= {FLOWS{1'b0}};
    end else begin
      if (fill_valid) rel_kept[fill_flow] <= 1'b0;
      if (rel_head_s1 && rel_last_s1) rel_kept[rel_flow_s1] <= rel_block_after_s1;
    end
  end

  // The frame that ends its flow, or starts a new connection on it, takes
  // the block and then lifts it, so the frames after it are not dropped for
  // the old connection's block.
  always @(*) begin
    if (rel_head_s1) begin
      if (rel_last_s1) begin
        rel_fq_wdata_s1 = {FQ_W{1'b0}};
      end else begin
        rel_fq_wdata_s1 = {1'b1, rel_block_after_s1, rel_tail_s1};
      end
    end else begin
      rel_fq_wdata_s1 = {1'b1, rel_empty_s1 ? rel_kept_s1 : rel_blocked_s1, rel_pkt_s1};
    end
  end

  el_ram_1r1w #(
      .WIDTH(FQ_W),
      .DEPTH(FLOWS)
  ) u_fq (
      .clk  (clk),
      .re   (rel_fq_read_s0),
      .raddr(rel_op_s0[OP_FLOW_LSB+:FLOW_W]),
      .rdata(rel_fq_rdata),
      .we   (!rel_init_done || rel_fq_write_s1),
      .waddr(rel_init_done ? rel_flow_s1 : rel_init_flow),
      .wdata(rel_init_done ? rel_fq_wdata_s1 : {FQ_W{1'b0}})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_fq_last_valid <= 1'b0;
      rel_fq_last_flow  <= {FLOW_W{1'b0}};
      rel_fq_last_data  <= {FQ_W{1'b0}};
    end else begin
      rel_fq_last_valid <= rel_fq_write_s1;
      rel_fq_last_flow  <= rel_flow_s1;
      rel_fq_last_data  <= rel_fq_wdata_s1;
    end
  end

  // Next packet of the flow: written on append, read on release
  wire rel_next_write_s1 = rel_enq_s1 && !rel_empty_s1;
  wire rel_next_read_s1 = rel_head_s1 && !rel_last_s1;
  wire [PKT_ID_W-1:0] rel_next_rdata;

  el_ram_sp #(
      .WIDTH(PKT_ID_W),
      .DEPTH(CELLS)
  ) u_next (
      .clk  (clk),
      .en   (rel_next_write_s1 || rel_next_read_s1),
      .we   (rel_next_write_s1),
      .addr (rel_next_write_s1 ? rel_tail_s1 : rel_pkt_s1),
      .wdata(rel_pkt_s1),
      .rdata(rel_next_rdata)
  );

  // ==========================================================================
  // Stages 2 and 3: successor and packet table read
  // ==========================================================================
  reg [OP_W-1:0] rel_op_s2;
  reg rel_is_head_s2;
  reg rel_fwd_s2;
  reg rel_dropb_s2;
  reg rel_behind_s2;
  reg rel_succ_s2;
  reg [OP_W-1:0] rel_op_s3;
  reg rel_is_head_s3;
  reg rel_fwd_s3;
  reg rel_dropb_s3;
  reg rel_behind_s3;
  reg rel_succ_s3;
  reg [PKT_ID_W-1:0] rel_pt_pkt_s3;

  wire [EL_PBUF_OP_KIND_W-1:0] rel_kind_s2 = rel_op_s2[OP_KIND_LSB+:EL_PBUF_OP_KIND_W];
  wire [EL_PBUF_OP_KIND_W-1:0] rel_kind_s3 = rel_op_s3[OP_KIND_LSB+:EL_PBUF_OP_KIND_W];
  wire rel_pt_read_s3 = rel_valid_s3 &&
      (((rel_kind_s3 == EL_PBUF_OP_HEAD) && rel_succ_s3) || (rel_kind_s3 == EL_PBUF_OP_ACT));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_s1   <= 1'b0;
      rel_valid_s2   <= 1'b0;
      rel_valid_s3   <= 1'b0;
      rel_valid_s4   <= 1'b0;
      rel_op_s1      <= {OP_W{1'b0}};
      rel_op_s2      <= {OP_W{1'b0}};
      rel_op_s3      <= {OP_W{1'b0}};
      rel_is_head_s2 <= 1'b0;
      rel_fwd_s2     <= 1'b0;
      rel_dropb_s2   <= 1'b0;
      rel_behind_s2  <= 1'b0;
      rel_succ_s2    <= 1'b0;
      rel_is_head_s3 <= 1'b0;
      rel_fwd_s3     <= 1'b0;
      rel_dropb_s3   <= 1'b0;
      rel_behind_s3  <= 1'b0;
      rel_succ_s3    <= 1'b0;
      rel_pt_pkt_s3  <= {PKT_ID_W{1'b0}};
    end else begin
      rel_valid_s1 <= rel_issue;
      rel_valid_s2 <= rel_valid_s1;
      rel_valid_s3 <= rel_valid_s2;
      rel_valid_s4 <= rel_valid_s3;
      rel_op_s1 <= rel_op_s0;
      rel_op_s2 <= rel_op_s1;
      rel_op_s3 <= rel_op_s2;
      rel_is_head_s2 <= rel_empty_s1;
      rel_fwd_s2 <= rel_fwd_verdict_s1 && !rel_blocked_s1;
      rel_dropb_s2 <= rel_fwd_verdict_s1 && rel_blocked_s1;
      rel_behind_s2 <= rel_blocked_s1;
      rel_succ_s2 <= rel_next_read_s1;
      rel_is_head_s3 <= rel_is_head_s2;
      rel_fwd_s3 <= rel_fwd_s2;
      rel_dropb_s3 <= rel_dropb_s2;
      rel_behind_s3 <= rel_behind_s2;
      rel_succ_s3 <= rel_succ_s2;
      rel_pt_pkt_s3  <= ((rel_kind_s2 == EL_PBUF_OP_HEAD) && rel_succ_s2) ? rel_next_rdata :
          rel_op_s2[OP_PKT_LSB+:PKT_ID_W];
    end
  end

  // ==========================================================================
  // Stage 4: packet state and decisions
  // ==========================================================================
  reg  [    OP_W-1:0] rel_op_s4;
  reg                 rel_is_head_s4;
  reg                 rel_fwd_s4;
  reg                 rel_dropb_s4;
  reg                 rel_behind_s4;
  reg                 rel_succ_s4;
  reg  [PKT_ID_W-1:0] rel_pt_pkt_s4;
  wire [    PT_W-1:0] rel_pt_rdata;
  reg                 rel_pt_last_valid;
  reg  [PKT_ID_W-1:0] rel_pt_last_pkt;
  reg  [    PT_W-1:0] rel_pt_last_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_op_s4      <= {OP_W{1'b0}};
      rel_is_head_s4 <= 1'b0;
      rel_fwd_s4     <= 1'b0;
      rel_dropb_s4   <= 1'b0;
      rel_behind_s4  <= 1'b0;
      rel_succ_s4    <= 1'b0;
      rel_pt_pkt_s4  <= {PKT_ID_W{1'b0}};
    end else begin
      rel_op_s4      <= rel_op_s3;
      rel_is_head_s4 <= rel_is_head_s3;
      rel_fwd_s4     <= rel_fwd_s3;
      rel_dropb_s4   <= rel_dropb_s3;
      rel_behind_s4  <= rel_behind_s3;
      rel_succ_s4    <= rel_succ_s3;
      rel_pt_pkt_s4  <= rel_pt_pkt_s3;
    end
  end

  wire [EL_PBUF_OP_KIND_W-1:0] rel_kind_s4 = rel_op_s4[OP_KIND_LSB+:EL_PBUF_OP_KIND_W];
  wire [PKT_ID_W-1:0] rel_pkt_s4 = rel_op_s4[OP_PKT_LSB+:PKT_ID_W];
  wire [FLOW_W-1:0] rel_flow_s4 = rel_op_s4[OP_FLOW_LSB+:FLOW_W];
  wire [EL_VERDICT_W-1:0] rel_verdict_s4 = rel_op_s4[OP_VD_LSB+:EL_VERDICT_W];
  wire rel_vdv_s4 = rel_op_s4[OP_VDV_LSB];
  wire rel_tracked_s4 = rel_op_s4[OP_TRK_LSB];
  wire rel_end_s4 = rel_op_s4[OP_END];

  wire [    PT_W-1:0] rel_pt_s4 =
      (rel_pt_last_valid && (rel_pt_last_pkt == rel_pt_pkt_s4)) ? rel_pt_last_data : rel_pt_rdata;
  wire [FLOW_W-1:0] rel_pt_flow_s4 = rel_pt_s4[PT_FLOW_LSB+:FLOW_W];
  wire [EL_VERDICT_W-1:0] rel_pt_verdict_s4 = rel_pt_s4[PT_VD_LSB+:EL_VERDICT_W];
  wire rel_pt_vdv_s4 = rel_pt_s4[PT_VDV];
  wire rel_pt_tracked_s4 = rel_pt_s4[PT_TRACKED];
  wire rel_pt_head_s4 = rel_pt_s4[PT_HEAD];
  wire rel_pt_end_s4 = rel_pt_s4[PT_END];

  reg rel_pt_write_s4;
  reg [PT_W-1:0] rel_pt_wdata_s4;
  reg rel_fb_s4;
  reg [OP_W-1:0] rel_fb_op_s4;
  reg rel_out_s4;
  reg [RL_W-1:0] rel_out_rec_s4;

  // Held frames
  // A tracked enqueue with the free verdict is the place of a frame that
  // el_tcp sent to el_rsm, and it leaves its queue without the frame. The
  // free verdict of el_rsm and an untracked one of el_tcp answer the hold,
  // and el_pbuf_dispatch joins each answer with its place. el_rsm's free
  // also tells whether it stored a conflicting segment under EVASION_FWD.
  wire rel_free_s4 = (rel_verdict_s4 == EL_VERDICT_FREE);
  wire rel_place_s4 = (rel_kind_s4 == EL_PBUF_OP_HEAD) && rel_free_s4;
  wire rel_refusal_s4 = (rel_kind_s4 == EL_PBUF_OP_ENQ) && !rel_tracked_s4 && rel_free_s4;
  wire rel_direct_s4 = (rel_kind_s4 == EL_PBUF_OP_DIRECT);
  wire rel_answer_s4 = rel_refusal_s4 || (rel_direct_s4 && rel_free_s4);
  wire rel_kept_s4 = rel_direct_s4 && rel_op_s4[OP_KEPT];

  always @(*) begin
    rel_pt_write_s4 = 1'b0;
    rel_pt_wdata_s4 = {rel_end_s4, 1'b0, rel_tracked_s4, rel_vdv_s4, rel_verdict_s4, rel_flow_s4};
    rel_fb_s4 = 1'b0;
    rel_fb_op_s4 = {
      EL_PBUF_OP_HEAD, rel_end_s4, rel_verdict_s4, 1'b1, 1'b1, rel_flow_s4, rel_pkt_s4
    };
    rel_out_s4 = 1'b0;
    rel_out_rec_s4 = {
      rel_kept_s4,
      rel_refusal_s4,
      rel_answer_s4,
      3'b000,
      (rel_verdict_s4 == EL_VERDICT_FWD),
      1'b0,
      rel_flow_s4,
      rel_pkt_s4
    };
    if (rel_valid_s4) begin
      case (rel_kind_s4)
        EL_PBUF_OP_ENQ: begin
          rel_pt_write_s4 = 1'b1;
          rel_pt_wdata_s4 = {
            rel_end_s4,
            rel_is_head_s4 && rel_tracked_s4,
            rel_tracked_s4,
            rel_vdv_s4,
            rel_verdict_s4,
            rel_flow_s4
          };
          rel_fb_s4 = rel_tracked_s4 && rel_is_head_s4 && rel_vdv_s4;
          rel_out_s4 = !rel_tracked_s4 && rel_vdv_s4;
        end
        EL_PBUF_OP_ACT: begin
          if (!rel_pt_tracked_s4) begin
            rel_out_s4 = 1'b1;
          end else if (rel_pt_head_s4) begin
            rel_fb_s4 = 1'b1;
            rel_fb_op_s4 = {
              EL_PBUF_OP_HEAD, rel_pt_end_s4, rel_verdict_s4, 1'b1, 1'b1, rel_pt_flow_s4, rel_pkt_s4
            };
          end else begin
            rel_pt_write_s4 = 1'b1;
            rel_pt_wdata_s4 = {rel_pt_end_s4, 1'b0, 1'b1, 1'b1, rel_verdict_s4, rel_pt_flow_s4};
          end
        end
        EL_PBUF_OP_DIRECT: begin
          rel_out_s4 = 1'b1;
        end
        default: begin
          rel_out_s4 = 1'b1;
          rel_out_rec_s4 = {
            3'b000,
            rel_place_s4,
            rel_behind_s4,
            rel_dropb_s4,
            rel_fwd_s4,
            1'b1,
            rel_flow_s4,
            rel_pkt_s4
          };
          if (rel_succ_s4) begin
            rel_pt_write_s4 = 1'b1;
            rel_pt_wdata_s4 = {
              rel_pt_end_s4, 1'b1, 1'b1, rel_pt_vdv_s4, rel_pt_verdict_s4, rel_pt_flow_s4
            };
            rel_fb_s4 = rel_pt_vdv_s4;
            rel_fb_op_s4 = {
              EL_PBUF_OP_HEAD,
              rel_pt_end_s4,
              rel_pt_verdict_s4,
              1'b1,
              1'b1,
              rel_flow_s4,
              rel_pt_pkt_s4
            };
          end
        end
      endcase
    end
  end

  el_ram_1r1w #(
      .WIDTH(PT_W),
      .DEPTH(CELLS)
  ) u_pt (
      .clk  (clk),
      .re   (rel_pt_read_s3),
      .raddr(rel_pt_pkt_s3),
      .rdata(rel_pt_rdata),
      .we   (rel_pt_write_s4),
      .waddr(rel_pt_pkt_s4),
      .wdata(rel_pt_wdata_s4)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_pt_last_valid <= 1'b0;
      rel_pt_last_pkt   <= {PKT_ID_W{1'b0}};
      rel_pt_last_data  <= {PT_W{1'b0}};
    end else begin
      rel_pt_last_valid <= rel_pt_write_s4;
      rel_pt_last_pkt   <= rel_pt_pkt_s4;
      rel_pt_last_data  <= rel_pt_wdata_s4;
    end
  end

  // ==========================================================================
  // Follow-up and release queues
  // ==========================================================================
  el_fifo #(
      .WIDTH(OP_W),
      .DEPTH(FB_DEPTH)
  ) u_fb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_fb_s4),
      .in_ready (fb_in_ready),
      .in_data  (rel_fb_op_s4),
      .out_valid(fb_valid),
      .out_ready(rel_fb_go),
      .out_data (fb_op),
      .count    (fb_count)
  );

  el_fifo #(
      .WIDTH(RL_W),
      .DEPTH(REL_DEPTH)
  ) u_rel (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_out_s4),
      .in_ready (rel_in_ready),
      .in_data  (rel_out_rec_s4),
      .out_valid(rel_valid),
      .out_ready(rel_ready),
      .out_data (rel),
      .count    (rel_count)
  );

  assign busy = !rel_init_done || rel_valid_s1 || rel_valid_s2 || rel_valid_s3 ||
      rel_valid_s4 || (fb_count != 0) || (rel_count != 0) || (tcp_count != 0) ||
      (act_count != 0) || (prs_count != 0) || (rsm_count != 0);

endmodule
