// ============================================================================
// el_pbuf.v : packet buffer with per-flow in-order release
// ============================================================================

`include "el_defs.vh"
`include "el_pbuf_defs.vh"

module el_pbuf (
    input wire clk,
    input wire rst_n,

    // ingress beats from el_prs
    input  wire                      prs_valid,
    output wire                      prs_ready,
    input  wire [EL_AXIS_DATA_W-1:0] prs_data,
    input  wire [EL_AXIS_KEEP_W-1:0] prs_keep,
    input  wire                      prs_last,
    input  wire [     EL_PORT_W-1:0] prs_port,
    output wire                      prs_id_valid,
    output wire [   EL_PKT_ID_W-1:0] prs_id,

    // el_prs verdicts
    input  wire                    prs_vd_valid,
    output wire                    prs_vd_ready,
    input  wire [ EL_PKT_ID_W-1:0] prs_vd_pkt,
    input  wire [EL_VERDICT_W-1:0] prs_vd_verdict,

    // el_tcp packets
    input  wire                    tcp_valid,
    output wire                    tcp_ready,
    input  wire [ EL_PKT_ID_W-1:0] tcp_pkt,
    input  wire [   EL_FLOW_W-1:0] tcp_flow,
    input  wire                    tcp_tracked,
    input  wire                    tcp_vd_valid,
    input  wire [EL_VERDICT_W-1:0] tcp_verdict,
    input  wire                    tcp_end,
    input  wire                    tcp_dir,
    input  wire [   EL_RETX_W-1:0] tcp_retx,
    input  wire                    tcp_evasion,

    // el_act verdicts
    input  wire                    act_valid,
    output wire                    act_ready,
    input  wire [ EL_PKT_ID_W-1:0] act_pkt,
    input  wire [EL_VERDICT_W-1:0] act_verdict,

    // el_rsm block-copy reads
    input  wire                    rsm_rd_valid,
    output wire                    rsm_rd_ready,
    input  wire [   EL_CELL_W-1:0] rsm_rd_cell,
    input  wire                    rsm_rd_word,
    input  wire [EL_PRD_TAG_W-1:0] rsm_rd_tag,
    output wire                    rsm_rsp_valid,
    output wire [   EL_WORD_W-1:0] rsm_rsp_data,
    output wire [   EL_CELL_W-1:0] rsm_rsp_next,
    output wire [EL_PRD_TAG_W-1:0] rsm_rsp_tag,

    // el_rsm re-injection writes
    input  wire                   rsm_wr_valid,
    output wire                   rsm_wr_ready,
    input  wire [  EL_WORD_W-1:0] rsm_wr_data,
    input  wire [ EL_BYTES_W-1:0] rsm_wr_bytes,
    input  wire                   rsm_wr_last,
    input  wire [  EL_PORT_W-1:0] rsm_wr_port,
    output wire                   rsm_id_valid,
    output wire [EL_PKT_ID_W-1:0] rsm_id,

    // el_rsm frees
    input  wire                   rsm_vd_valid,
    output wire                   rsm_vd_ready,
    input  wire [EL_PKT_ID_W-1:0] rsm_vd_pkt,
    input  wire                   rsm_vd_kept,

    // el_dfa payload reads
    input  wire                    dfa_rd_valid,
    output wire                    dfa_rd_ready,
    input  wire [   EL_CELL_W-1:0] dfa_rd_cell,
    input  wire                    dfa_rd_word,
    input  wire [EL_PRD_TAG_W-1:0] dfa_rd_tag,
    output wire                    dfa_rsp_valid,
    output wire [   EL_WORD_W-1:0] dfa_rsp_data,
    output wire [   EL_CELL_W-1:0] dfa_rsp_next,
    output wire [EL_PRD_TAG_W-1:0] dfa_rsp_tag,

    // flow handles filled by el_fcache
    input wire                 fill_valid,
    input wire [EL_FLOW_W-1:0] fill_flow,

    // pin releases to el_fcache
    output wire                 fc_unpin_valid,
    input  wire                 fc_unpin_ready,
    output wire [EL_FLOW_W-1:0] fc_unpin_flow,

    // egress to the host
    output wire                      m_axis_tvalid,
    input  wire                      m_axis_tready,
    output wire [EL_AXIS_DATA_W-1:0] m_axis_tdata,
    output wire [EL_AXIS_KEEP_W-1:0] m_axis_tkeep,
    output wire                      m_axis_tlast,
    output wire [    EL_TUSER_W-1:0] m_axis_tuser,

    // counters and status
    output wire [         5:0] cnt_inc,
    output wire [EL_LEN_W-1:0] cnt_bytes,
    output wire                idle
);

  // ==========================================================================
  // Ingress beats and re-injection words
  // ==========================================================================
  wire                           prs_beat_valid;
  wire                           prs_beat_ready;
  wire [       EL_PBUF_BT_W-1:0] prs_beat;
  wire [EL_PBUF_PRS_COUNT_W-1:0] prs_beat_count;
  wire                           prs_word_valid;
  wire                           prs_word_ready;
  wire [          EL_WORD_W-1:0] prs_word_data;
  wire [         EL_BYTES_W-1:0] prs_word_bytes;
  wire                           prs_word_last;
  wire [          EL_PORT_W-1:0] prs_word_port;
  wire                           prs_pack_busy;

  el_fifo #(
      .WIDTH(EL_PBUF_BT_W),
      .DEPTH(EL_PBUF_PRS_DEPTH)
  ) u_prs_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prs_valid),
      .in_ready (prs_ready),
      .in_data  ({prs_port, prs_last, prs_keep, prs_data}),
      .out_valid(prs_beat_valid),
      .out_ready(prs_beat_ready),
      .out_data (prs_beat),
      .count    (prs_beat_count)
  );

  el_pbuf_pack u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_valid(prs_beat_valid),
      .beat_ready(prs_beat_ready),
      .beat_data (prs_beat[EL_PBUF_BT_DATA_LSB+:EL_AXIS_DATA_W]),
      .beat_keep (prs_beat[EL_PBUF_BT_KEEP_LSB+:EL_AXIS_KEEP_W]),
      .beat_last (prs_beat[EL_PBUF_BT_LAST_LSB]),
      .beat_port (prs_beat[EL_PBUF_BT_PORT_LSB+:EL_PORT_W]),
      .word_valid(prs_word_valid),
      .word_ready(prs_word_ready),
      .word_data (prs_word_data),
      .word_bytes(prs_word_bytes),
      .word_last (prs_word_last),
      .word_port (prs_word_port),
      .busy      (prs_pack_busy)
  );

  wire                          rsm_word_valid;
  wire                          rsm_word_ready;
  wire [      EL_PBUF_WD_W-1:0] rsm_word;
  wire [EL_PBUF_IN_COUNT_W-1:0] rsm_word_count;

  el_fifo #(
      .WIDTH(EL_PBUF_WD_W),
      .DEPTH(EL_PBUF_IN_DEPTH)
  ) u_rsm_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsm_wr_valid),
      .in_ready (rsm_wr_ready),
      .in_data  ({rsm_wr_port, rsm_wr_last, rsm_wr_bytes, rsm_wr_data}),
      .out_valid(rsm_word_valid),
      .out_ready(rsm_word_ready),
      .out_data (rsm_word),
      .count    (rsm_word_count)
  );

  // ==========================================================================
  // Cell accounting
  // ==========================================================================
  // Unreserved cells: the free pool less the rest of the 32-cell reservation
  // that each frame in progress took when it started.
  wire prs_admit;
  wire rsm_admit;
  wire prs_done;
  wire rsm_done;
  wire [EL_PBUF_CELL_CNT_W-1:0] prs_done_cells;
  wire [EL_PBUF_CELL_CNT_W-1:0] rsm_done_cells;
  wire free_push_accept;
  wire [EL_PBUF_COUNT_W-1:0] free_cells;
  reg [EL_PBUF_COUNT_W-1:0] pbuf_avail;

  wire [   EL_PBUF_COUNT_W-1:0] pbuf_prs_return = prs_done ?
      (EL_PBUF_RESERVE - {{(EL_PBUF_COUNT_W - EL_PBUF_CELL_CNT_W) {1'b0}}, prs_done_cells}) :
      {EL_PBUF_COUNT_W{1'b0}};
  wire [   EL_PBUF_COUNT_W-1:0] pbuf_rsm_return = rsm_done ?
      (EL_PBUF_RESERVE - {{(EL_PBUF_COUNT_W - EL_PBUF_CELL_CNT_W) {1'b0}}, rsm_done_cells}) :
      {EL_PBUF_COUNT_W{1'b0}};
  wire [   EL_PBUF_COUNT_W-1:0] pbuf_taken =
      (prs_admit ? EL_PBUF_RESERVE : {EL_PBUF_COUNT_W{1'b0}}) +
      (rsm_admit ? EL_PBUF_RESERVE : {EL_PBUF_COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pbuf_avail <= EL_CELLS[EL_PBUF_COUNT_W-1:0];
    end else begin
      pbuf_avail <= pbuf_avail + pbuf_prs_return + pbuf_rsm_return +
          {{(EL_PBUF_COUNT_W - 1) {1'b0}}, free_push_accept} - pbuf_taken;
    end
  end

  wire                 prs_admit_ok = (pbuf_avail >= EL_PBUF_ADMIT_PRS);
  wire                 rsm_admit_ok = (pbuf_avail >= EL_PBUF_ADMIT_RSM);

  // ==========================================================================
  // Free list
  // ==========================================================================
  wire                 egress_free_valid;
  wire                 egress_free_ready;
  wire [EL_CELL_W-1:0] egress_free_cell;
  wire                 walk_free_valid;
  wire                 walk_free_ready;
  wire [EL_CELL_W-1:0] walk_free_cell;
  wire                 prs_spare_valid;
  wire [EL_CELL_W-1:0] prs_spare_cell;
  wire                 prs_spare_take;
  wire                 rsm_spare_valid;
  wire [EL_CELL_W-1:0] rsm_spare_cell;
  wire                 rsm_spare_take;

  el_pbuf_free u_free (
      .clk            (clk),
      .rst_n          (rst_n),
      .egress_valid   (egress_free_valid),
      .egress_ready   (egress_free_ready),
      .egress_cell    (egress_free_cell),
      .walk_valid     (walk_free_valid),
      .walk_ready     (walk_free_ready),
      .walk_cell      (walk_free_cell),
      .prs_spare_valid(prs_spare_valid),
      .prs_spare_cell (prs_spare_cell),
      .prs_spare_take (prs_spare_take),
      .rsm_spare_valid(rsm_spare_valid),
      .rsm_spare_cell (rsm_spare_cell),
      .rsm_spare_take (rsm_spare_take),
      .push_accept    (free_push_accept),
      .free_cells     (free_cells)
  );

  // ==========================================================================
  // Writers
  // ==========================================================================
  wire [          EL_PBUF_REQS-1:0] bank_req_valid;
  wire [EL_PBUF_REQS*EL_CELL_W-1:0] bank_req_cell;
  wire [          EL_PBUF_REQS-1:0] bank_req_word;
  wire [          EL_PBUF_REQS-1:0] bank_req_link_use;
  wire [          EL_PBUF_REQS-1:0] bank_req_aged;
  wire [EL_PBUF_REQS*EL_CELL_W-1:0] bank_req_link;
  wire [             EL_CELL_W-1:0] link_rdata;
  wire                              link_write;
  wire [             EL_CELL_W-1:0] link_write_cell;
  wire [          EL_PBUF_REQS-1:0] bank_grant;
  wire [             EL_WORD_W-1:0] prs_wdata;
  wire [             EL_WORD_W-1:0] rsm_wdata;
  wire                              prs_fin_valid;
  wire                              prs_fin_ready;
  wire [          EL_PBUF_FN_W-1:0] prs_fin_frame;
  wire                              rsm_fin_valid;
  wire                              rsm_fin_ready;
  wire [          EL_PBUF_FN_W-1:0] rsm_fin_frame;
  wire                              prs_wr_busy;
  wire                              rsm_wr_busy;

  el_pbuf_wr u_prs_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .word_valid    (prs_word_valid),
      .word_ready    (prs_word_ready),
      .word_data     (prs_word_data),
      .word_bytes    (prs_word_bytes),
      .word_last     (prs_word_last),
      .word_port     (prs_word_port),
      .admit_ok      (prs_admit_ok),
      .admit         (prs_admit),
      .done          (prs_done),
      .done_cells    (prs_done_cells),
      .spare_valid   (prs_spare_valid),
      .spare_cell    (prs_spare_cell),
      .spare_take    (prs_spare_take),
      .req_valid     (bank_req_valid[EL_PBUF_REQ_PRS]),
      .req_cell      (bank_req_cell[EL_PBUF_REQ_PRS*EL_CELL_W+:EL_CELL_W]),
      .req_word      (bank_req_word[EL_PBUF_REQ_PRS]),
      .req_link_write(bank_req_link_use[EL_PBUF_REQ_PRS]),
      .req_link      (bank_req_link[EL_PBUF_REQ_PRS*EL_CELL_W+:EL_CELL_W]),
      .req_data      (prs_wdata),
      .req_grant     (bank_grant[EL_PBUF_REQ_PRS]),
      .fin_valid     (prs_fin_valid),
      .fin_ready     (prs_fin_ready),
      .fin_frame     (prs_fin_frame),
      .id_valid      (prs_id_valid),
      .id            (prs_id),
      .busy          (prs_wr_busy)
  );

  el_pbuf_wr u_rsm_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .word_valid    (rsm_word_valid),
      .word_ready    (rsm_word_ready),
      .word_data     (rsm_word[EL_PBUF_WD_DATA_LSB+:EL_WORD_W]),
      .word_bytes    (rsm_word[EL_PBUF_WD_BYTES_LSB+:EL_BYTES_W]),
      .word_last     (rsm_word[EL_PBUF_WD_LAST_LSB]),
      .word_port     (rsm_word[EL_PBUF_WD_PORT_LSB+:EL_PORT_W]),
      .admit_ok      (rsm_admit_ok),
      .admit         (rsm_admit),
      .done          (rsm_done),
      .done_cells    (rsm_done_cells),
      .spare_valid   (rsm_spare_valid),
      .spare_cell    (rsm_spare_cell),
      .spare_take    (rsm_spare_take),
      .req_valid     (bank_req_valid[EL_PBUF_REQ_RSM_WR]),
      .req_cell      (bank_req_cell[EL_PBUF_REQ_RSM_WR*EL_CELL_W+:EL_CELL_W]),
      .req_word      (bank_req_word[EL_PBUF_REQ_RSM_WR]),
      .req_link_write(bank_req_link_use[EL_PBUF_REQ_RSM_WR]),
      .req_link      (bank_req_link[EL_PBUF_REQ_RSM_WR*EL_CELL_W+:EL_CELL_W]),
      .req_data      (rsm_wdata),
      .req_grant     (bank_grant[EL_PBUF_REQ_RSM_WR]),
      .fin_valid     (rsm_fin_valid),
      .fin_ready     (rsm_fin_ready),
      .fin_frame     (rsm_fin_frame),
      .id_valid      (rsm_id_valid),
      .id            (rsm_id),
      .busy          (rsm_wr_busy)
  );

  // ==========================================================================
  // Read ports
  // ==========================================================================
  wire [EL_WORD_W-1:0] dfa_bank_rdata;
  wire [EL_WORD_W-1:0] rsm_bank_rdata;
  wire                 dfa_port_busy;
  wire                 rsm_port_busy;

  el_pbuf_rdport u_dfa_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_valid       (dfa_rd_valid),
      .rd_ready       (dfa_rd_ready),
      .rd_cell        (dfa_rd_cell),
      .rd_word        (dfa_rd_word),
      .rd_tag         (dfa_rd_tag),
      .req_valid      (bank_req_valid[EL_PBUF_REQ_DFA]),
      .req_cell       (bank_req_cell[EL_PBUF_REQ_DFA*EL_CELL_W+:EL_CELL_W]),
      .req_word       (bank_req_word[EL_PBUF_REQ_DFA]),
      .req_link_use   (bank_req_link_use[EL_PBUF_REQ_DFA]),
      .req_aged       (bank_req_aged[EL_PBUF_REQ_DFA]),
      .req_grant      (bank_grant[EL_PBUF_REQ_DFA]),
      .bank_rdata     (dfa_bank_rdata),
      .link_rdata     (link_rdata),
      .link_write     (link_write),
      .link_write_cell(link_write_cell),
      .rsp_valid      (dfa_rsp_valid),
      .rsp_data       (dfa_rsp_data),
      .rsp_next       (dfa_rsp_next),
      .rsp_tag        (dfa_rsp_tag),
      .busy           (dfa_port_busy)
  );

  el_pbuf_rdport u_rsm_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_valid       (rsm_rd_valid),
      .rd_ready       (rsm_rd_ready),
      .rd_cell        (rsm_rd_cell),
      .rd_word        (rsm_rd_word),
      .rd_tag         (rsm_rd_tag),
      .req_valid      (bank_req_valid[EL_PBUF_REQ_RSM_RD]),
      .req_cell       (bank_req_cell[EL_PBUF_REQ_RSM_RD*EL_CELL_W+:EL_CELL_W]),
      .req_word       (bank_req_word[EL_PBUF_REQ_RSM_RD]),
      .req_link_use   (bank_req_link_use[EL_PBUF_REQ_RSM_RD]),
      .req_aged       (bank_req_aged[EL_PBUF_REQ_RSM_RD]),
      .req_grant      (bank_grant[EL_PBUF_REQ_RSM_RD]),
      .bank_rdata     (rsm_bank_rdata),
      .link_rdata     (link_rdata),
      .link_write     (link_write),
      .link_write_cell(link_write_cell),
      .rsp_valid      (rsm_rsp_valid),
      .rsp_data       (rsm_rsp_data),
      .rsp_next       (rsm_rsp_next),
      .rsp_tag        (rsm_rsp_tag),
      .busy           (rsm_port_busy)
  );

  // ==========================================================================
  // Release engine and dispatch
  // ==========================================================================
  wire                    rel_valid;
  wire                    rel_ready;
  wire [EL_PBUF_RL_W-1:0] rel;
  wire                    rel_busy;
  wire                    egress_job_valid;
  wire                    egress_job_ready;
  wire [EL_PBUF_JB_W-1:0] egress_job;
  wire                    walk_job_valid;
  wire                    walk_job_ready;
  wire [EL_PBUF_DJ_W-1:0] walk_job;
  wire                    drop_blocked;
  wire                    drop_retrans;
  wire                    drop_window;
  wire                    count_evasion;
  wire                    drop_refused;
  wire                    dispatch_busy;

  el_pbuf_rel u_rel (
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
      .busy          (rel_busy)
  );

  el_pbuf_dispatch u_dispatch (
      .clk          (clk),
      .rst_n        (rst_n),
      .prs_fin_valid(prs_fin_valid),
      .prs_fin_ready(prs_fin_ready),
      .prs_fin_frame(prs_fin_frame),
      .rsm_fin_valid(rsm_fin_valid),
      .rsm_fin_ready(rsm_fin_ready),
      .rsm_fin_frame(rsm_fin_frame),
      .rel_valid    (rel_valid),
      .rel_ready    (rel_ready),
      .rel          (rel),
      .tcp_fire     (tcp_valid && tcp_ready),
      .tcp_pkt      (tcp_pkt),
      .tcp_entry    ({tcp_evasion, tcp_end, !tcp_vd_valid, tcp_dir, tcp_retx}),
      .fill_valid   (fill_valid),
      .fill_flow    (fill_flow),
      .egress_valid (egress_job_valid),
      .egress_ready (egress_job_ready),
      .egress_job   (egress_job),
      .walk_valid   (walk_job_valid),
      .walk_ready   (walk_job_ready),
      .walk_job     (walk_job),
      .unpin_valid  (fc_unpin_valid),
      .unpin_ready  (fc_unpin_ready),
      .unpin_flow   (fc_unpin_flow),
      .drop_blocked (drop_blocked),
      .drop_retrans (drop_retrans),
      .drop_window  (drop_window),
      .count_evasion(count_evasion),
      .drop_refused (drop_refused),
      .busy         (dispatch_busy)
  );

  // ==========================================================================
  // Egress and drop walker
  // ==========================================================================
  wire [EL_WORD_W-1:0] egress_bank_rdata;
  wire                 tx_frame;
  wire [ EL_LEN_W-1:0] tx_bytes;
  wire                 egress_busy;
  wire                 walk_busy;

  el_pbuf_egress u_egress (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (egress_job_valid),
      .job_ready    (egress_job_ready),
      .job          (egress_job),
      .req_valid    (bank_req_valid[EL_PBUF_REQ_EGRESS]),
      .req_cell     (bank_req_cell[EL_PBUF_REQ_EGRESS*EL_CELL_W+:EL_CELL_W]),
      .req_word     (bank_req_word[EL_PBUF_REQ_EGRESS]),
      .req_link_use (bank_req_link_use[EL_PBUF_REQ_EGRESS]),
      .req_grant    (bank_grant[EL_PBUF_REQ_EGRESS]),
      .bank_rdata   (egress_bank_rdata),
      .link_rdata   (link_rdata),
      .free_valid   (egress_free_valid),
      .free_ready   (egress_free_ready),
      .free_cell    (egress_free_cell),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .tx_frame     (tx_frame),
      .tx_bytes     (tx_bytes),
      .busy         (egress_busy)
  );

  el_pbuf_walk u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_valid (walk_job_valid),
      .job_ready (walk_job_ready),
      .job_cell  (walk_job[EL_PBUF_JB_PKT_LSB+:EL_CELL_W]),
      .job_len   (walk_job[EL_PBUF_JB_LEN_LSB+:EL_LEN_W]),
      .req_valid (bank_req_valid[EL_PBUF_REQ_WALK]),
      .req_cell  (bank_req_cell[EL_PBUF_REQ_WALK*EL_CELL_W+:EL_CELL_W]),
      .req_grant (bank_grant[EL_PBUF_REQ_WALK]),
      .link_rdata(link_rdata),
      .free_valid(walk_free_valid),
      .free_ready(walk_free_ready),
      .free_cell (walk_free_cell),
      .busy      (walk_busy)
  );

  // The drop walker reads links only, the readers write none
  assign bank_req_word[EL_PBUF_REQ_WALK]                        = 1'b0;
  assign bank_req_link_use[EL_PBUF_REQ_WALK]                    = 1'b1;
  assign bank_req_link[EL_PBUF_REQ_EGRESS*EL_CELL_W+:EL_CELL_W] = {EL_CELL_W{1'b0}};
  assign bank_req_link[EL_PBUF_REQ_DFA*EL_CELL_W+:EL_CELL_W]    = {EL_CELL_W{1'b0}};
  assign bank_req_link[EL_PBUF_REQ_RSM_RD*EL_CELL_W+:EL_CELL_W] = {EL_CELL_W{1'b0}};
  assign bank_req_link[EL_PBUF_REQ_WALK*EL_CELL_W+:EL_CELL_W]   = {EL_CELL_W{1'b0}};

  // Only the read ports age
  assign bank_req_aged[EL_PBUF_REQ_EGRESS]                      = 1'b0;
  assign bank_req_aged[EL_PBUF_REQ_PRS]                         = 1'b0;
  assign bank_req_aged[EL_PBUF_REQ_RSM_WR]                      = 1'b0;
  assign bank_req_aged[EL_PBUF_REQ_WALK]                        = 1'b0;

  // ==========================================================================
  // Banks
  // ==========================================================================
  el_pbuf_banks u_banks (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (bank_req_valid),
      .req_cell       (bank_req_cell),
      .req_word       (bank_req_word),
      .req_data_en    (EL_PBUF_REQ_DATA),
      .req_write      (EL_PBUF_REQ_WRITERS),
      .req_link_use   (bank_req_link_use),
      .req_aged       (bank_req_aged),
      .req_link       (bank_req_link),
      .prs_wdata      (prs_wdata),
      .rsm_wdata      (rsm_wdata),
      .grant          (bank_grant),
      .egress_rdata   (egress_bank_rdata),
      .dfa_rdata      (dfa_bank_rdata),
      .rsm_rdata      (rsm_bank_rdata),
      .link_rdata     (link_rdata),
      .link_write     (link_write),
      .link_write_cell(link_write_cell)
  );

  // ==========================================================================
  // Counters and idle
  // ==========================================================================
  assign cnt_inc = {drop_refused, count_evasion, drop_window, drop_retrans, drop_blocked, tx_frame};
  assign cnt_bytes = tx_bytes;
  assign idle      = (pbuf_avail == EL_CELLS[EL_PBUF_COUNT_W-1:0]) &&
      (free_cells == EL_CELLS[EL_PBUF_COUNT_W-1:0]) && !prs_pack_busy && !prs_wr_busy &&
      !rsm_wr_busy && !dfa_port_busy && !rsm_port_busy && !rel_busy && !dispatch_busy &&
      !egress_busy && !walk_busy && (prs_beat_count == {EL_PBUF_PRS_COUNT_W{1'b0}}) &&
      (rsm_word_count == 0);

endmodule
