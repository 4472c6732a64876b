// ============================================================================
// el_pbuf_dispatch.v : frame information table and release dispatch
// ============================================================================

`include "el_defs.vh"
`include "el_pbuf_defs.vh"

module el_pbuf_dispatch (
    input  wire                    clk,
    input  wire                    rst_n,
    // finished frames
    input  wire                    prs_fin_valid,
    output wire                    prs_fin_ready,
    input  wire [EL_PBUF_FN_W-1:0] prs_fin_frame,
    input  wire                    rsm_fin_valid,
    output wire                    rsm_fin_ready,
    input  wire [EL_PBUF_FN_W-1:0] rsm_fin_frame,
    // release decisions
    input  wire                    rel_valid,
    output wire                    rel_ready,
    input  wire [EL_PBUF_RL_W-1:0] rel,
    // retransmission entries from el_tcp and flow handle fills
    input  wire                    tcp_fire,
    input  wire [ EL_PKT_ID_W-1:0] tcp_pkt,
    input  wire [EL_PBUF_RX_W-1:0] tcp_entry,
    input  wire                    fill_valid,
    input  wire [   EL_FLOW_W-1:0] fill_flow,
    // jobs and unpins
    output wire                    egress_valid,
    input  wire                    egress_ready,
    output wire [EL_PBUF_JB_W-1:0] egress_job,
    output wire                    walk_valid,
    input  wire                    walk_ready,
    output wire [EL_PBUF_DJ_W-1:0] walk_job,
    output wire                    unpin_valid,
    input  wire                    unpin_ready,
    output wire [   EL_FLOW_W-1:0] unpin_flow,
    output wire                    drop_blocked,
    output wire                    drop_retrans,
    output wire                    drop_window,
    output wire                    count_evasion,
    output wire                    drop_refused,
    output wire                    busy
);

  // ==========================================================================
  // Frame information port: finishes first, then release reads
  // ==========================================================================
  wire [EL_PBUF_JOB_COUNT_W-1:0] disp_egress_count;
  wire [EL_PBUF_JOB_COUNT_W-1:0] disp_walk_count;
  wire [EL_PBUF_JOB_COUNT_W-1:0] disp_unpin_count;
  wire disp_egress_in_ready;
  wire disp_walk_in_ready;
  wire disp_unpin_in_ready;
  reg disp_valid_s1;
  reg [EL_PBUF_RL_W-1:0] disp_rel_s1;

  wire disp_room = disp_egress_in_ready && disp_walk_in_ready && disp_unpin_in_ready &&
      ({1'b0, disp_egress_count} + {{EL_PBUF_JOB_COUNT_W{1'b0}}, disp_valid_s1} <
      EL_PBUF_JOB_DEPTH[EL_PBUF_JOB_COUNT_W:0]) &&
      ({1'b0, disp_walk_count} + {{EL_PBUF_JOB_COUNT_W{1'b0}}, disp_valid_s1} <
      EL_PBUF_JOB_DEPTH[EL_PBUF_JOB_COUNT_W:0]) &&
      ({1'b0, disp_unpin_count} + {{EL_PBUF_JOB_COUNT_W{1'b0}}, disp_valid_s1} <
      EL_PBUF_JOB_DEPTH[EL_PBUF_JOB_COUNT_W:0]);
  wire disp_write = prs_fin_valid || rsm_fin_valid;
  wire disp_fill_waiting;
  wire disp_ready_init;
  wire disp_read = rel_valid && !disp_write && disp_room && !disp_fill_waiting && disp_ready_init;
  wire [EL_PBUF_FN_W-1:0] disp_fin = prs_fin_valid ? prs_fin_frame : rsm_fin_frame;
  wire [EL_PBUF_FI_W-1:0] disp_info_s1;

  el_ram_sp #(
      .WIDTH(EL_PBUF_FI_W),
      .DEPTH(EL_CELLS)
  ) u_info (
      .clk(clk),
      .en(disp_write || disp_read),
      .we(disp_write),
      .addr (disp_write ? disp_fin[EL_PBUF_FN_PKT_LSB+:EL_PKT_ID_W] :
             rel[EL_PBUF_RL_PKT_LSB+:EL_PKT_ID_W]),
      .wdata({
        !prs_fin_valid,
        disp_fin[EL_PBUF_FN_PORT_LSB+:EL_PORT_W],
        disp_fin[EL_PBUF_FN_LEN_LSB+:EL_LEN_W]
      }),
      .rdata(disp_info_s1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_valid_s1 <= 1'b0;
      disp_rel_s1   <= {EL_PBUF_RL_W{1'b0}};
    end else begin
      disp_valid_s1 <= disp_read;
      if (disp_read) begin
        disp_rel_s1 <= rel;
      end
    end
  end

  // ==========================================================================
  // Retransmissions behind a rule drop
  // ==========================================================================
  // A retransmission that flow tracking classified before the drop mark of
  // its direction reached the context is forwarded there. Frames of a flow
  // arrive here in flow order, so a rule drop of the same direction that
  // came earlier is known, and the retransmission is dropped.
  wire [EL_PBUF_RX_W-1:0] disp_entry_s1;

  el_ram_1r1w #(
      .WIDTH(EL_PBUF_RX_W),
      .DEPTH(EL_CELLS)
  ) u_retx (
      .clk  (clk),
      .re   (disp_read),
      .raddr(rel[EL_PBUF_RL_PKT_LSB+:EL_PKT_ID_W]),
      .rdata(disp_entry_s1),
      .we   (tcp_fire),
      .waddr(tcp_pkt),
      .wdata(tcp_entry)
  );

  // Drop bits by flow handle and direction
  // A fill waits in a queue for a cycle without a release write, and
  // releases stop while it waits. The handle's old flow has no frame left
  // here, and the new flow's first frame follows the fill by far more.
  wire                          disp_fill_valid;
  wire [         EL_FLOW_W-1:0] disp_fill_flow;
  wire [$clog2(EL_PBUF_FILL_DEPTH+1)-1:0] disp_fill_count;
  wire                          disp_fill_pop;
  reg                           disp_init_done;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                          disp_fill_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  el_fifo #(
      .WIDTH(EL_FLOW_W),
      .DEPTH(EL_PBUF_FILL_DEPTH)
  ) u_fill (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill_valid && disp_init_done),
      .in_ready (disp_fill_in_ready),
      .in_data  (fill_flow),
      .out_valid(disp_fill_valid),
      .out_ready(disp_fill_pop),
      .out_data (disp_fill_flow),
      .count    (disp_fill_count)
  );

  // Fills before the end of the clear need no write
  assign disp_fill_waiting = disp_fill_valid;

  reg [    EL_FLOW_W-1:0] disp_init_flow;
  wire [EL_PBUF_RD_W-1:0] disp_drops_rdata;
  reg                     disp_drops_last_valid;
  reg [    EL_FLOW_W-1:0] disp_drops_last_flow;
  reg [ EL_PBUF_RD_W-1:0] disp_drops_last_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_init_done <= 1'b0;
      disp_init_flow <= {EL_FLOW_W{1'b0}};
    end else if (!disp_init_done) begin
      disp_init_flow <= disp_init_flow + 1'b1;
      disp_init_done <= (disp_init_flow == EL_FLOWS_CACHED[EL_FLOW_W-1:0] - 1'b1);
    end
  end

  // The held frame entries are cleared in the same way, by packet id
  reg disp_hold_init_done;
  reg [EL_PKT_ID_W-1:0] disp_hold_init_pkt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_hold_init_done <= 1'b0;
      disp_hold_init_pkt  <= {EL_PKT_ID_W{1'b0}};
    end else if (!disp_hold_init_done) begin
      disp_hold_init_pkt  <= disp_hold_init_pkt + 1'b1;
      disp_hold_init_done <= (disp_hold_init_pkt == EL_CELLS[EL_PKT_ID_W-1:0] - 1'b1);
    end
  end

  assign disp_ready_init = disp_init_done && disp_hold_init_done;

  wire [EL_FLOW_W-1:0] disp_flow_s1 = disp_rel_s1[EL_PBUF_RL_FLOW_LSB+:EL_FLOW_W];
  wire disp_place_s1 = disp_valid_s1 && disp_rel_s1[EL_PBUF_RL_PLACE];
  wire disp_tracked_s1 = disp_valid_s1 && disp_rel_s1[EL_PBUF_RL_UNPIN] && !disp_place_s1;
  wire [EL_PBUF_RD_W-1:0] disp_drops_s1 =
      (disp_drops_last_valid && (disp_drops_last_flow == disp_flow_s1)) ? disp_drops_last_data :
      disp_drops_rdata;
  wire disp_dir_s1 = disp_entry_s1[EL_PBUF_RX_DIR];
  wire [EL_RETX_W-1:0] disp_retx_s1 = disp_entry_s1[EL_PBUF_RX_RETX_LSB+:EL_RETX_W];
  wire disp_dir_dropped_s1 = disp_dir_s1 ? disp_drops_s1[1] : disp_drops_s1[0];
  wire disp_marked_s1 = (disp_retx_s1 == EL_RETX_FULL) || (disp_retx_s1 == EL_RETX_PARTIAL);
  wire disp_settle_s1 = disp_tracked_s1 && disp_rel_s1[EL_PBUF_RL_FWD];
  wire disp_retx_drop_s1 = disp_settle_s1 && disp_marked_s1 && disp_dir_dropped_s1;

  // Drops of flow tracking behind a possible block
  // el_tcp gives these frames a forward verdict and its drop in the code, so
  // el_pbuf_rel turns them into DROP_BLOCKED when a block went ahead, and
  // only the others are dropped and counted here.
  wire disp_code_drop_s1 = disp_settle_s1 &&
      ((disp_retx_s1 == EL_RETX_OOW) || (disp_retx_s1 == EL_RETX_DROP) ||
      (disp_retx_s1 == EL_RETX_CONFLICT));
  wire disp_code_retrans_s1 = disp_settle_s1 &&
      ((disp_retx_s1 == EL_RETX_FULL) || (disp_retx_s1 == EL_RETX_COUNT) ||
      (disp_retx_s1 == EL_RETX_DROP));

  // A drop verdict from el_act marks the direction. A frame that ends the
  // flow or starts a new connection clears both marks first, and its own
  // drop then marks the new connection, whose stream holds a dropped SYN's
  // payload.
  wire disp_rule_drop_s1 = disp_entry_s1[EL_PBUF_RX_SCAN] && !disp_rel_s1[EL_PBUF_RL_FWD] &&
      !disp_rel_s1[EL_PBUF_RL_BLOCKED];
  wire [EL_PBUF_RD_W-1:0] disp_drops_kept_s1 =
      disp_entry_s1[EL_PBUF_RX_END] ? {EL_PBUF_RD_W{1'b0}} : disp_drops_s1;
  wire [EL_PBUF_RD_W-1:0] disp_drops_new_s1 = disp_drops_kept_s1 |
      ({EL_PBUF_RD_W{disp_rule_drop_s1}} & {disp_dir_s1, !disp_dir_s1});

  assign disp_fill_pop = disp_fill_valid && disp_init_done && !disp_tracked_s1;

  wire disp_drops_we = !disp_init_done || disp_tracked_s1 || disp_fill_pop;
  wire [EL_FLOW_W-1:0] disp_drops_waddr = !disp_init_done ? disp_init_flow :
      disp_tracked_s1 ? disp_flow_s1 : disp_fill_flow;
  wire [EL_PBUF_RD_W-1:0] disp_drops_wdata = (disp_init_done && disp_tracked_s1) ?
      disp_drops_new_s1 : {EL_PBUF_RD_W{1'b0}};

  el_ram_1r1w #(
      .WIDTH(EL_PBUF_RD_W),
      .DEPTH(EL_FLOWS_CACHED)
  ) u_drops (
      .clk  (clk),
      .re   (disp_read),
      .raddr(rel[EL_PBUF_RL_FLOW_LSB+:EL_FLOW_W]),
      .rdata(disp_drops_rdata),
      .we   (disp_drops_we),
      .waddr(disp_drops_waddr),
      .wdata(disp_drops_wdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_drops_last_valid <= 1'b0;
      disp_drops_last_flow  <= {EL_FLOW_W{1'b0}};
      disp_drops_last_data  <= {EL_PBUF_RD_W{1'b0}};
    end else begin
      disp_drops_last_valid <= disp_drops_we;
      disp_drops_last_flow  <= disp_drops_waddr;
      disp_drops_last_data  <= disp_drops_wdata;
    end
  end

  // ==========================================================================
  // Held frames
  // ==========================================================================
  // The place of a held frame leaves its flow queue in flow order with the
  // queue's blocked bit. The hold is answered by el_rsm's free when the
  // frame is stored and by el_tcp's refusal when it is not, and either can
  // come first. The first of the two waits here by packet id, and the second
  // settles the frame. A stored frame's cells are freed, and a refused frame
  // is dropped and counted by the blocked bit of its place. A conflicting
  // segment that el_rsm stored under EVASION_FWD counts EVASION at this
  // point too, because it can leave the store without a release. A free of
  // a re-injected frame that el_rsm could not release answers no hold.
  wire disp_answer_s1 = disp_valid_s1 && disp_rel_s1[EL_PBUF_RL_ANSWER] &&
      !disp_info_s1[EL_PBUF_FI_RSM];
  wire disp_held_s1 = disp_place_s1 || disp_answer_s1;
  wire [EL_PBUF_HD_W-1:0] disp_hold_rdata;
  reg disp_hold_last_valid;
  reg [EL_PKT_ID_W-1:0] disp_hold_last_pkt;
  reg [EL_PBUF_HD_W-1:0] disp_hold_last_data;
  wire [EL_PKT_ID_W-1:0] disp_pkt_s1 = disp_rel_s1[EL_PBUF_RL_PKT_LSB+:EL_PKT_ID_W];
  wire [EL_PBUF_HD_W-1:0] disp_hold_s1 =
      (disp_hold_last_valid && (disp_hold_last_pkt == disp_pkt_s1)) ? disp_hold_last_data :
      disp_hold_rdata;
  wire disp_hold_first_s1 = disp_held_s1 && !disp_hold_s1[EL_PBUF_HD_WAIT];
  wire disp_hold_done_s1 = disp_held_s1 && disp_hold_s1[EL_PBUF_HD_WAIT];
  wire disp_hold_behind_s1 = disp_place_s1 ? disp_rel_s1[EL_PBUF_RL_BEHIND] :
      disp_hold_s1[EL_PBUF_HD_VALUE];
  wire disp_hold_refused_s1 = disp_answer_s1 ? disp_rel_s1[EL_PBUF_RL_REFUSAL] :
      disp_hold_s1[EL_PBUF_HD_VALUE];
  wire disp_refusal_s1 = disp_hold_done_s1 && disp_hold_refused_s1;
  wire disp_hold_kept_s1 = disp_answer_s1 ? disp_rel_s1[EL_PBUF_RL_KEPT] :
      disp_hold_s1[EL_PBUF_HD_KEPT];
  wire disp_kept_s1 = disp_hold_done_s1 && disp_hold_kept_s1;

  // A refusal of el_rsm counts, one that a DRAM error caused does not
  wire disp_refusal_code_s1 = (disp_retx_s1 == EL_RETX_REFUSED) ||
      (disp_retx_s1 == EL_RETX_CONFLICT);
  wire disp_refusal_counted_s1 = disp_refusal_s1 && disp_refusal_code_s1;

  wire disp_hold_we = !disp_hold_init_done || disp_held_s1;
  wire [EL_PKT_ID_W-1:0] disp_hold_waddr = disp_hold_init_done ? disp_pkt_s1 :
      disp_hold_init_pkt;
  wire [EL_PBUF_HD_W-1:0] disp_hold_wdata = (disp_hold_init_done && disp_hold_first_s1) ?
      (disp_place_s1 ? {1'b0, disp_rel_s1[EL_PBUF_RL_BEHIND], 1'b1} :
      {disp_rel_s1[EL_PBUF_RL_KEPT], disp_rel_s1[EL_PBUF_RL_REFUSAL], 1'b1}) :
      {EL_PBUF_HD_W{1'b0}};

  el_ram_1r1w #(
      .WIDTH(EL_PBUF_HD_W),
      .DEPTH(EL_CELLS)
  ) u_hold (
      .clk  (clk),
      .re   (disp_read),
      .raddr(rel[EL_PBUF_RL_PKT_LSB+:EL_PKT_ID_W]),
      .rdata(disp_hold_rdata),
      .we   (disp_hold_we),
      .waddr(disp_hold_waddr),
      .wdata(disp_hold_wdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_hold_last_valid <= 1'b0;
      disp_hold_last_pkt   <= {EL_PKT_ID_W{1'b0}};
      disp_hold_last_data  <= {EL_PBUF_HD_W{1'b0}};
    end else begin
      disp_hold_last_valid <= disp_hold_we;
      disp_hold_last_pkt   <= disp_hold_waddr;
      disp_hold_last_data  <= disp_hold_wdata;
    end
  end

  // ==========================================================================
  // Job and unpin queues
  // ==========================================================================
  wire [EL_PBUF_JB_W-1:0] disp_job_s1 = {
    disp_info_s1[EL_PBUF_FI_PORT_LSB+:EL_PORT_W],
    disp_info_s1[EL_PBUF_FI_LEN_LSB+:EL_LEN_W],
    disp_rel_s1[EL_PBUF_RL_PKT_LSB+:EL_PKT_ID_W]
  };
  wire disp_fwd_s1 = disp_rel_s1[EL_PBUF_RL_FWD] && !disp_retx_drop_s1 && !disp_code_drop_s1;

  el_fifo #(
      .WIDTH(EL_PBUF_JB_W),
      .DEPTH(EL_PBUF_JOB_DEPTH)
  ) u_egress (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (disp_valid_s1 && disp_fwd_s1),
      .in_ready (disp_egress_in_ready),
      .in_data  (disp_job_s1),
      .out_valid(egress_valid),
      .out_ready(egress_ready),
      .out_data (egress_job),
      .count    (disp_egress_count)
  );

  el_fifo #(
      .WIDTH(EL_PBUF_DJ_W),
      .DEPTH(EL_PBUF_JOB_DEPTH)
  ) u_walk (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (disp_valid_s1 && !disp_fwd_s1 && !disp_hold_first_s1),
      .in_ready (disp_walk_in_ready),
      .in_data  (disp_job_s1[EL_PBUF_DJ_W-1:0]),
      .out_valid(walk_valid),
      .out_ready(walk_ready),
      .out_data (walk_job),
      .count    (disp_walk_count)
  );

  el_fifo #(
      .WIDTH(EL_FLOW_W),
      .DEPTH(EL_PBUF_JOB_DEPTH)
  ) u_unpin (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (disp_tracked_s1 || disp_refusal_s1),
      .in_ready (disp_unpin_in_ready),
      .in_data  (disp_rel_s1[EL_PBUF_RL_FLOW_LSB+:EL_FLOW_W]),
      .out_valid(unpin_valid),
      .out_ready(unpin_ready),
      .out_data (unpin_flow),
      .count    (disp_unpin_count)
  );

  assign prs_fin_ready = 1'b1;
  assign rsm_fin_ready = !prs_fin_valid;
  assign rel_ready = disp_read;
  assign drop_blocked = (disp_valid_s1 && disp_rel_s1[EL_PBUF_RL_BLOCKED]) ||
      (disp_refusal_counted_s1 && disp_hold_behind_s1);
  assign drop_retrans = disp_code_retrans_s1 ||
      (disp_retx_drop_s1 && (disp_retx_s1 == EL_RETX_PARTIAL));
  assign drop_window = disp_settle_s1 && (disp_retx_s1 == EL_RETX_OOW);
  assign drop_refused = disp_refusal_s1 && !disp_hold_behind_s1 &&
      (disp_retx_s1 == EL_RETX_REFUSED);

  // A conflict counts EVASION whatever its verdict, unless the frame is
  // dropped behind a block. el_act drops such a frame itself when it knew the
  // block, so the flow queue's blocked bit decides rather than the verdict.
  // A held frame counts at its place, which is behind a block when the frame
  // arrived after the block frame.
  assign count_evasion = (disp_tracked_s1 && !disp_rel_s1[EL_PBUF_RL_BEHIND] &&
      disp_entry_s1[EL_PBUF_RX_EVASION]) || (!disp_hold_behind_s1 &&
      ((disp_refusal_s1 && disp_entry_s1[EL_PBUF_RX_EVASION]) || disp_kept_s1));
  assign busy = !disp_init_done || !disp_hold_init_done || (disp_fill_count != 0) ||
      disp_valid_s1 || (disp_egress_count != 0) || (disp_walk_count != 0) ||
      (disp_unpin_count != 0);

endmodule
