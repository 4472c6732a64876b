// ============================================================================
// el_rsm_ctl.v : reassembly command datapath, buffer and records
// ============================================================================

`include "el_defs.vh"
`include "el_rsm_defs.vh"
// Only the record aux bits shared with el_tcp are used
/* verilator lint_off UNUSEDPARAM */
`include "el_tcp_defs.vh"
/* verilator lint_on UNUSEDPARAM */

module el_rsm_ctl #(
    // index of the engine, carried in its read tags
    parameter integer ENGINE = 0,
    // 1: holds and compares as well, 0: releases, skips and FREEs only
    parameter integer FULL   = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                     store_ready,
    input wire [EL_AXI_ADDR_W-1:0] cfg_list_base,
    input wire [EL_AXI_ADDR_W-1:0] cfg_block_base,

    // commands from el_tcp
    input  wire                 tcp_valid,
    output wire                 tcp_ready,
    input  wire [EL_RSOP_W-1:0] tcp_op,
    input  wire [ EL_PKT_W-1:0] tcp_pkt,
    input  wire [EL_FLOW_W-1:0] tcp_flow,
    input  wire [EL_SLOT_W-1:0] tcp_slot,
    input  wire [         31:0] tcp_seq,
    input  wire                 tcp_stale,

    // stale slots: the command's own slot kept, every place taken, and the
    // command's record given up or written
    input  wire stale_mine,
    input  wire stale_full,
    output wire stale_add,
    output wire stale_remove,

    // re-injection and pins
    output wire                 fc_valid,
    input  wire                 fc_ready,
    output reg  [ EL_PKT_W-1:0] fc_pkt,
    output wire [EL_FLOW_W-1:0] fc_flow,
    output wire                 fc_op_valid,
    input  wire                 fc_op_ready,
    output wire [EL_FCOP_W-1:0] fc_op,
    output wire [EL_FLOW_W-1:0] fc_op_flow,

    // packet buffer
    output wire                    pbuf_rd_valid,
    input  wire                    pbuf_rd_ready,
    output wire [   EL_CELL_W-1:0] pbuf_rd_cell,
    output wire                    pbuf_rd_word,
    output wire [EL_PRD_TAG_W-1:0] pbuf_rd_tag,
    input  wire                    pbuf_rsp_valid,
    input  wire [   EL_WORD_W-1:0] pbuf_rsp_data,
    input  wire [   EL_CELL_W-1:0] pbuf_rsp_next,
    input  wire [EL_PRD_TAG_W-1:0] pbuf_rsp_tag,
    output wire                    pbuf_wr_valid,
    input  wire                    pbuf_wr_ready,
    output wire [   EL_WORD_W-1:0] pbuf_wr_data,
    output wire [  EL_BYTES_W-1:0] pbuf_wr_bytes,
    output wire                    pbuf_wr_last,
    output wire [   EL_PORT_W-1:0] pbuf_wr_port,
    input  wire                    pbuf_id_valid,
    input  wire [ EL_PKT_ID_W-1:0] pbuf_id,
    output wire                    pbuf_vd_valid,
    input  wire                    pbuf_vd_ready,
    output wire [ EL_PKT_ID_W-1:0] pbuf_vd_pkt,
    output wire                    pbuf_vd_kept,

    // free blocks
    input  wire                          alloc_valid,
    output wire                          alloc_ready,
    input  wire [EL_RSM_ENT_BLOCK_W-1:0] alloc_block,
    input  wire                          pool_empty,
    output wire                          put_valid,
    input  wire                          put_ready,
    output wire [EL_RSM_ENT_BLOCK_W-1:0] put_block,

    // DRAM requests
    output wire                     wq_valid,
    input  wire                     wq_ready,
    output wire [EL_AXI_ADDR_W-1:0] wq_addr,
    output wire [ EL_AXI_LEN_W-1:0] wq_len,
    output wire                     w_valid,
    input  wire                     w_ready,
    output wire [EL_AXI_DATA_W-1:0] w_data,
    output wire                     rq_valid,
    input  wire                     rq_ready,
    output wire [EL_AXI_ADDR_W-1:0] rq_addr,
    output wire [ EL_AXI_LEN_W-1:0] rq_len,
    output wire [ EL_AXI_TAG_W-1:0] rq_tag,
    input  wire                     rd_valid,
    input  wire [ EL_AXI_TAG_W-1:0] rd_tag,
    input  wire [EL_AXI_DATA_W-1:0] rd_data,
    input  wire                     rd_error,
    input  wire                     rd_last,
    output wire                     wq_block,

    // blocks with failed writes
    output wire [EL_RSM_GRANULE_W-1:0] mark_granule,
    input  wire                        mark_pending,
    input  wire                        mark_hit,

    // list write responses
    input wire list_b_valid,
    input wire list_b_error,

    output wire [2:0] cnt_inc,
    output wire       idle
);

  localparam integer BW = EL_RSM_BEAT_W;
  localparam integer CW = EL_RSM_BUF_COUNT_W + 1;
  localparam [EL_LEN_W-1:0] MAX_HELD = EL_RSM_MAX_HELD[EL_LEN_W-1:0];
  localparam [EL_LEN_W-1:0] MAX_FRAME = EL_MAX_FRAME[EL_LEN_W-1:0];
  localparam integer HDR_W = EL_RSM_HDR_W;

  // ==========================================================================
  // Command
  // ==========================================================================
  wire [EL_RSM_STATE_W-1:0] state;
  wire [EL_RSOP_W-1:0] cmd_op;
  reg [EL_PKT_W-1:0] cmd_pkt;
  reg [EL_FLOW_W-1:0] cmd_flow;
  reg [31:0] cmd_seq;
  reg [EL_AXI_ADDR_W-1:0] list_addr;
  wire cmd_compare;
  wire conflict;
  wire refuse;
  wire stored;
  wire early;
  wire list_lost;
  wire failed;

  wire cmd_hold = (cmd_op == EL_RSOP_HOLD);
  wire cmd_keep = cmd_hold && cmd_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_KEEP];
  wire cmd_check = cmd_hold || cmd_compare;
  wire cmd_dir = cmd_pkt[EL_PKT_DIR_LSB];
  wire [EL_LEN_W-1:0] cmd_len = cmd_pkt[EL_PKT_LEN_LSB+:EL_LEN_W];
  wire [EL_LEN_W-1:0] cmd_plen = cmd_pkt[EL_PKT_PLEN_LSB+:EL_LEN_W];
  // A kept conflicting segment ends where a later held segment begins, so
  // the held bytes win at release; its FIN, if any, is not kept with it.
  // One whose bytes are all held keeps none, and its entry only orders the
  // frame behind the held segments at release. One that reaches past a later
  // held segment is refused, because its bytes beyond it could not be kept.
  wire list_trim_any;
  wire [EL_LEN_W-1:0] list_trim_plen;
  wire list_split;
  wire list_all_held;
  wire list_fin_conflict;
  wire store_void = conflict && list_all_held;
  wire store_trim = conflict && list_trim_any;
  reg [EL_LEN_W-1:0] store_plen;
  always @* begin
    store_plen = cmd_plen;
    if (store_void) begin
      store_plen = {EL_LEN_W{1'b0}};
    end else if (store_trim) begin
      store_plen = list_trim_plen;
    end
  end
  reg [7:0] store_flags;
  always @* begin
    store_flags = cmd_pkt[EL_PKT_FLAGS_LSB+:8];
    if (store_trim || store_void) begin
      store_flags[EL_TCPF_FIN] = 1'b0;
    end
  end
  wire [EL_PKT_ID_W-1:0] cmd_id = cmd_pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W];
  wire [EL_AUX_COUNT_W-1:0] tcp_count = tcp_pkt[EL_PKT_AUX_LSB+EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W];
  wire tcp_compare = (tcp_op == EL_RSOP_RELEASE) && tcp_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_COMPARE];
  // A flow that holds nothing may have a list record never written
  wire tcp_fresh = (tcp_op == EL_RSOP_HOLD) && (tcp_count == {EL_AUX_COUNT_W{1'b0}}) &&
      !tcp_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_OTHER];
  wire tcp_fire = tcp_valid && tcp_ready;

  // ==========================================================================
  // Slots of records whose writes all failed
  // ==========================================================================
  // Such a record is undefined in DRAM and is never read again. A hold of a
  // flow that holds nothing writes it afresh, and its OKAY frees the entry.
  // The table is shared by the engines; the command's slot is looked up as
  // the command starts and while it runs.
  wire list_given_up;
  wire list_written = (state == EL_RSM_S_LIST_B) && list_b_valid && !list_b_error;

  assign stale_add = list_given_up && !stale_mine;
  assign stale_remove = list_written && stale_mine;
  // With every entry in use a record of another slot could not be kept, so
  // its hold is refused before it writes and its other writes are repeated
  wire stale_no_room = stale_full && !stale_mine;

  // ==========================================================================
  // Segment list
  // ==========================================================================
  // Reads of this engine, with its index taken off the tag. Another
  // engine's read matches no tag of this one.
  localparam integer TAG_ENGINE_W = EL_AXI_TAG_W - EL_RSM_TAG_KIND_W;
  localparam [TAG_ENGINE_W-1:0] TAG_ENGINE = ENGINE[TAG_ENGINE_W-1:0];
  wire rd_mine = rd_tag[EL_AXI_TAG_W-1:EL_RSM_TAG_KIND_W] == TAG_ENGINE;
  wire [EL_AXI_TAG_W-1:0] rd_local = rd_mine ?
      {{TAG_ENGINE_W{1'b0}}, rd_tag[EL_RSM_TAG_KIND_W-1:0]} : EL_RSM_TAG_STACK;

  wire list_beat_fire = (state == EL_RSM_S_LIST_RD) && rd_valid && (rd_local == EL_RSM_TAG_LIST);
  wire list_beat;
  reg [EL_RSM_ENT_BLOCK_W-1:0] cur_block;
  wire put_armed;

  wire list_full;
  wire ovl_any;
  wire [EL_RSM_ENT_BLOCK_W-1:0] ovl_block;
  wire [31:0] ovl_seq;
  wire [EL_LEN_W-1:0] ovl_plen;
  wire [EL_AUX_COUNT_W-1:0] list_count;
  wire [31:0] list_low;
  wire scan_busy;
  wire rel_any;
  wire rel_last;
  wire [EL_RSM_ENT_BLOCK_W-1:0] rel_block;
  wire [31:0] rel_seq;
  wire [EL_LEN_W-1:0] rel_plen;
  wire rel_fin;
  wire [EL_RSM_LIST_W-1:0] list_out;
  wire scan_start = (state == EL_RSM_S_SCAN_GO);
  wire put_fire = put_valid && put_ready;
  wire rel_clear = put_fire && ((state == EL_RSM_S_PUT) || (state == EL_RSM_S_BLK_PUT));

  wire cmp_busy;
  wire cmp_differ;
  wire cmp_failed;
  wire ovl_clear;

  el_rsm_list u_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .load_valid  (list_beat_fire),
      .load_beat   (list_beat),
      .load_data   (rd_data),
      .clear       ((tcp_fire && tcp_fresh) || (scan_start && list_lost)),
      .cmd_dir     (cmd_dir),
      .cmd_seq     (cmd_seq),
      .cmd_plen    (cmd_plen),
      .cmd_fin     (cmd_pkt[EL_PKT_FLAGS_LSB+EL_TCPF_FIN]),
      .cmd_take    (!cmd_check),
      .cmd_all     ((cmd_op == EL_RSOP_SKIP) || (cmd_op == EL_RSOP_FREE)),
      .cmd_pace    ((cmd_op == EL_RSOP_RELEASE) && cmd_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_PACE]),
      .insert_block(cur_block),
      .insert_plen (store_plen),
      .insert_fin  (store_flags[EL_TCPF_FIN]),
      .eval        (state == EL_RSM_S_EVAL),
      .full        (list_full),
      .all_held    (list_all_held),
      .fin_conflict(list_fin_conflict),
      .dir_count   (list_count),
      .dir_low     (list_low),
      .trim_any    (list_trim_any),
      .trim_plen   (list_trim_plen),
      .split_any   (list_split),
      .ovl_any     (ovl_any),
      .ovl_block   (ovl_block),
      .ovl_seq     (ovl_seq),
      .ovl_plen    (ovl_plen),
      .ovl_clear   (ovl_clear),
      .scan_start  (scan_start),
      .scan_busy   (scan_busy),
      .rel_any     (rel_any),
      .rel_last    (rel_last),
      .rel_block   (rel_block),
      .rel_seq     (rel_seq),
      .rel_plen    (rel_plen),
      .rel_fin     (rel_fin),
      .rel_clear   (rel_clear),
      .out_insert  (cmd_hold && stored),
      .out_record  (list_out)
  );

  // ==========================================================================
  // Data buffer between the packet buffer and DRAM
  // ==========================================================================
  wire                     buf_in_valid;
  wire                     buf_in_ready;
  wire [EL_AXI_DATA_W-1:0] buf_in_data;
  wire                     buf_out_valid;
  wire                     buf_out_ready;
  wire [EL_AXI_DATA_W-1:0] buf_out_data;
  wire [           CW-2:0] buf_count_raw;
  wire [           CW-1:0] buf_count = {1'b0, buf_count_raw};

  el_fifo_sram #(
      .WIDTH(EL_AXI_DATA_W),
      .DEPTH(EL_RSM_BUF_DEPTH)
  ) u_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (buf_in_valid),
      .in_ready (buf_in_ready),
      .in_data  (buf_in_data),
      .out_valid(buf_out_valid),
      .out_ready(buf_out_ready),
      .out_data (buf_out_data),
      .count    (buf_count_raw)
  );

  // ==========================================================================
  // Hold copy: packet buffer to block
  // ==========================================================================
  wire copy_on;
  wire copy_fin;
  wire hdr_pushed;
  wire load_done;
  wire copy_wq_valid;
  wire [BW-1:0] wr_beat;
  wire [BW-1:0] wr_len;
  wire copy_w_valid;
  wire copy_w_fire;

  // Early copy
  // A hold takes its block and copies the frame while its list record is
  // read. The decision then keeps the copy, or waits for its end and returns
  // the block when the hold is refused or overlaps held bytes.
  wire early_state = (state == EL_RSM_S_LIST_REQ) || (state == EL_RSM_S_LIST_RD) || (state == EL_RSM_S_SCAN_GO) ||
      (state == EL_RSM_S_SCAN);
  wire early_take = early_state && cmd_hold && !early && !copy_on && alloc_valid &&
      (cmd_len <= MAX_HELD) && !stale_no_room;
  wire alloc_on = (state == EL_RSM_S_ALLOC) && !stale_no_room;
  wire copy_start = (alloc_on && alloc_valid) || early_take;
  wire copy_init = alloc_on || (state == EL_RSM_S_LOAD_INIT) || early_take;
  wire load_on = (state == EL_RSM_S_LOAD);

  // An engine that takes no hold reads nothing from el_pbuf
  generate
    if (FULL != 0) begin : g_hold
      el_rsm_hold u_hold (
          .clk           (clk),
          .rst_n         (rst_n),
          .copy_start    (copy_start),
          .copy_init     (copy_init),
          .load_on       (load_on),
          .cmd_id        (cmd_id),
          .cmd_len       (cmd_len),
          .copy_on       (copy_on),
          .copy_fin      (copy_fin),
          .hdr_pushed    (hdr_pushed),
          .load_done     (load_done),
          .buf_count     (buf_count),
          .buf_in_ready  (buf_in_ready),
          .buf_out_valid (buf_out_valid),
          .pbuf_rd_valid (pbuf_rd_valid),
          .pbuf_rd_ready (pbuf_rd_ready),
          .pbuf_rd_cell  (pbuf_rd_cell),
          .pbuf_rd_word  (pbuf_rd_word),
          .pbuf_rd_tag   (pbuf_rd_tag),
          .pbuf_rsp_valid(pbuf_rsp_valid),
          .pbuf_rsp_next (pbuf_rsp_next),
          .pbuf_rsp_tag  (pbuf_rsp_tag),
          .wq_valid      (copy_wq_valid),
          .wq_ready      (wq_ready),
          .wq_beat       (wr_beat),
          .wq_beats      (wr_len),
          .w_ready       (w_ready),
          .w_valid       (copy_w_valid),
          .w_fire        (copy_w_fire)
      );
    end else begin : g_no_hold
      assign copy_on       = 1'b0;
      assign copy_fin      = 1'b0;
      assign hdr_pushed    = 1'b0;
      assign load_done     = 1'b0;
      assign copy_wq_valid = 1'b0;
      assign wr_beat       = {BW{1'b0}};
      assign wr_len        = {BW{1'b0}};
      assign copy_w_valid  = 1'b0;
      assign copy_w_fire   = 1'b0;
      assign pbuf_rd_valid = 1'b0;
      assign pbuf_rd_cell  = {EL_CELL_W{1'b0}};
      assign pbuf_rd_word  = 1'b0;
      assign pbuf_rd_tag   = {EL_PRD_TAG_W{1'b0}};
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_hold = ^{copy_start, copy_init, cmd_id, pbuf_rd_ready, pbuf_rsp_next,
                           pbuf_rsp_tag, buf_in_ready};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  wire [HDR_W-1:0] hold_header = {
    conflict,
    cmd_pkt[EL_PKT_ACK_LSB+:32],
    cmd_pkt[EL_PKT_PORT_LSB+:EL_PORT_W],
    cmd_dir,
    store_flags,
    store_plen,
    cmd_pkt[EL_PKT_POFF_LSB+:EL_OFF_W],
    cmd_len,
    cmd_seq
  };

  wire [EL_RSM_ENT_BLOCK_W-1:0] addr_block =
      ((state == EL_RSM_S_BLK_INIT) || (state == EL_RSM_S_PUT)) ? rel_block : cur_block;
  // BLOCK_BASE is 4 KiB aligned, so only the granule bits are added
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_base = ^cfg_block_base[EL_RSM_GRANULE_LSB-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EL_RSM_GRANULE_W-1:0] block_granule_next =
      cfg_block_base[EL_AXI_ADDR_W-1:EL_RSM_GRANULE_LSB] +
      {{(EL_RSM_GRANULE_W - EL_RSM_ENT_BLOCK_W) {1'b0}}, addr_block};
  reg [EL_RSM_GRANULE_W-1:0] block_granule;

  // ==========================================================================
  // Release copy: block to packet buffer
  // ==========================================================================
  wire blk_on = (state == EL_RSM_S_BLK);
  wire blk_done;
  wire blk_error;
  wire blk_wrote;
  // A listed block has had its writes answered without error, so only the
  // release read itself can lose it
  wire blk_lost = blk_error;
  wire id_clear = ((state == EL_RSM_S_FC) && fc_ready) ||
      ((state == EL_RSM_S_LOST_VD) && pbuf_vd_ready);
  wire blk_in_valid;
  wire blk_out_ready;
  wire blk_rq_valid;
  wire [BW-1:0] blk_next;
  wire [BW-1:0] blk_len;
  wire id_have;
  wire [EL_PKT_ID_W-1:0] id_reg;
  wire [HDR_W-1:0] hdr;
  wire [EL_LEN_W-1:0] hdr_len = hdr[EL_RSM_HDR_LEN_LSB+:EL_LEN_W];

  el_rsm_rel u_rel (
      .clk          (clk),
      .rst_n        (rst_n),
      .blk_init     (state == EL_RSM_S_BLK_INIT),
      .blk_on       (blk_on),
      .rel_plen     (rel_plen),
      .blk_done     (blk_done),
      .blk_error    (blk_error),
      .blk_wrote    (blk_wrote),
      .buf_count    (buf_count),
      .buf_in_valid (blk_in_valid),
      .buf_out_valid(buf_out_valid),
      .buf_out_data (buf_out_data),
      .buf_out_ready(blk_out_ready),
      .rq_valid     (blk_rq_valid),
      .rq_ready     (rq_ready),
      .rq_beat      (blk_next),
      .rq_beats     (blk_len),
      .rd_valid     (rd_valid),
      .rd_tag       (rd_local),
      .rd_header    (rd_data[HDR_W-1:0]),
      .rd_error     (rd_error),
      .pbuf_wr_valid(pbuf_wr_valid),
      .pbuf_wr_ready(pbuf_wr_ready),
      .pbuf_wr_data (pbuf_wr_data),
      .pbuf_wr_bytes(pbuf_wr_bytes),
      .pbuf_wr_last (pbuf_wr_last),
      .pbuf_wr_port (pbuf_wr_port),
      .pbuf_id_valid(pbuf_id_valid),
      .pbuf_id      (pbuf_id),
      .id_clear     (id_clear),
      .id_have      (id_have),
      .id_reg       (id_reg),
      .hdr          (hdr)
  );

  // ==========================================================================
  // Buffer port muxes
  // ==========================================================================
  assign buf_in_valid = (copy_on && !hdr_pushed) || (copy_on && pbuf_rsp_valid) || blk_in_valid;
  assign buf_in_data   = blk_on ? rd_data :
      (!hdr_pushed ? {{(EL_AXI_DATA_W - HDR_W) {1'b0}}, hold_header} : pbuf_rsp_data);
  assign buf_out_ready = copy_w_fire || blk_out_ready;

  // ==========================================================================
  // Overlap compare
  // ==========================================================================
  wire cmp_start = (state == EL_RSM_S_CMP_NEXT) && ovl_any && !cmp_differ && !cmp_failed;
  wire cmp_rq_valid;
  wire [EL_AXI_ADDR_W-1:0] cmp_rq_addr;
  wire [EL_AXI_LEN_W-1:0] cmp_rq_len;
  assign ovl_clear = (state == EL_RSM_S_CMP_WAIT) && !cmp_busy;

  generate
    if (FULL != 0) begin : g_cmp
      el_rsm_cmp u_cmp (
          .clk           (clk),
          .rst_n         (rst_n),
          .cfg_block_base(cfg_block_base),
          .load_start    (state == EL_RSM_S_LOAD_INIT),
          .load_valid    (load_on && pbuf_rsp_valid),
          .load_data     (pbuf_rsp_data),
          .seg_seq       (cmd_pkt[EL_PKT_SEQ_LSB+:32]),
          .seg_plen      (cmd_plen),
          .seg_poff      (cmd_pkt[EL_PKT_POFF_LSB+:EL_OFF_W]),
          .start         (cmp_start),
          .ent_block     (ovl_block),
          .ent_seq       (ovl_seq),
          .ent_plen      (ovl_plen),
          .busy          (cmp_busy),
          .differ        (cmp_differ),
          .failed        (cmp_failed),
          .rq_valid      (cmp_rq_valid),
          .rq_ready      (rq_ready),
          .rq_addr       (cmp_rq_addr),
          .rq_len        (cmp_rq_len),
          .rd_valid      (rd_valid),
          .rd_tag        (rd_local),
          .rd_data       (rd_data),
          .rd_error      (rd_error)
      );
    end else begin : g_no_cmp
      assign cmp_busy     = 1'b0;
      assign cmp_differ   = 1'b0;
      assign cmp_failed   = 1'b0;
      assign cmp_rq_valid = 1'b0;
      assign cmp_rq_addr  = {EL_AXI_ADDR_W{1'b0}};
      assign cmp_rq_len   = {EL_AXI_LEN_W{1'b0}};
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_cmp = ^{cmp_start, load_on, pbuf_rsp_valid, pbuf_rsp_data, ovl_block, ovl_seq,
                          ovl_plen, cfg_block_base};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // ==========================================================================
  // Command sequence
  // ==========================================================================
  el_rsm_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .tcp_fire         (tcp_fire),
      .tcp_op           (tcp_op),
      .tcp_compare      (tcp_compare),
      .tcp_fresh        (tcp_fresh),
      .tcp_stale        (tcp_stale),
      .stale_no_room    (stale_no_room),
      .cmd_keep         (cmd_keep),
      .oversize         (cmd_len > MAX_HELD),
      // Longer frames never reach the unit, and the compare's frame store holds 2,048 bytes
      .overlong         (cmd_len > MAX_FRAME),
      .state            (state),
      .cmd_op           (cmd_op),
      .cmd_compare      (cmd_compare),
      .conflict         (conflict),
      .refuse           (refuse),
      .stored           (stored),
      .early            (early),
      .list_lost        (list_lost),
      .failed           (failed),
      .list_beat        (list_beat),
      .list_given_up    (list_given_up),
      .cnt_inc          (cnt_inc),
      .list_beat_fire   (list_beat_fire),
      .rd_error         (rd_error),
      .rd_last          (rd_last),
      .scan_busy        (scan_busy),
      .list_full        (list_full),
      .list_all_held    (list_all_held),
      .list_fin_conflict(list_fin_conflict),
      .list_split       (list_split),
      .ovl_any          (ovl_any),
      .rel_any          (rel_any),
      .rel_last         (rel_last),
      .early_take       (early_take),
      .copy_fin         (copy_fin),
      .load_done        (load_done),
      .cmp_busy         (cmp_busy),
      .cmp_differ       (cmp_differ),
      .cmp_failed       (cmp_failed),
      .blk_done         (blk_done),
      .blk_lost         (blk_lost),
      .blk_wrote        (blk_wrote),
      .id_have          (id_have),
      .rq_ready         (rq_ready),
      .wq_ready         (wq_ready),
      .w_ready          (w_ready),
      .list_b_valid     (list_b_valid),
      .list_b_error     (list_b_error),
      .alloc_valid      (alloc_valid),
      .pool_empty       (pool_empty),
      .put_fire         (put_fire),
      .put_armed        (put_armed),
      .mark_pending     (mark_pending),
      .mark_hit         (mark_hit),
      .pbuf_vd_ready    (pbuf_vd_ready),
      .fc_ready         (fc_ready),
      .fc_op_ready      (fc_op_ready)
  );

  always @(posedge clk) begin
    if (tcp_fire) begin
      cmd_pkt   <= tcp_pkt;
      cmd_flow  <= tcp_flow;
      // A compare measures the frame's own bytes
      cmd_seq   <= tcp_compare ? tcp_pkt[EL_PKT_SEQ_LSB+:32] : tcp_seq;
      list_addr <= cfg_list_base + {{(EL_AXI_ADDR_W - EL_SLOT_W - 6) {1'b0}}, tcp_slot, 6'd0};
    end
    if ((alloc_on && alloc_valid) || early_take) begin
      cur_block <= alloc_block;
    end else if (state == EL_RSM_S_BLK_INIT) begin
      cur_block <= rel_block;
    end
    if ((copy_on && !hdr_pushed) || (state == EL_RSM_S_BLK_INIT) || (state == EL_RSM_S_PUT)) begin
      block_granule <= block_granule_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign tcp_ready = (state == EL_RSM_S_IDLE) && store_ready;
  assign alloc_ready = alloc_on || early_take;

  assign pbuf_vd_valid = (state == EL_RSM_S_VD) || (state == EL_RSM_S_LOST_VD);
  assign pbuf_vd_pkt = (state == EL_RSM_S_LOST_VD) ? id_reg : cmd_id;
  // Answer of a kept conflict
  assign pbuf_vd_kept = (state == EL_RSM_S_VD) && conflict;

  // A block goes back to the cache only once its writes are answered, so a
  // late error never marks a block that a later hold reuses
  assign put_valid = ((state == EL_RSM_S_PUT) && rel_any && put_armed && !mark_pending) ||
      (state == EL_RSM_S_BLK_PUT) || ((state == EL_RSM_S_DROP) && !copy_on && !mark_pending);
  assign put_block = (state == EL_RSM_S_PUT) ? rel_block : cur_block;
  assign mark_granule = block_granule;

  // Block bursts stay inside the 2 KiB block, so the offset is ORed in
  wire [EL_AXI_ADDR_W-1:0] beat_addr_base = {block_granule, {EL_RSM_GRANULE_LSB{1'b0}}};
  wire [BW-1:0] beat_index = copy_on ? wr_beat : blk_next;
  wire [EL_AXI_ADDR_W-1:0] beat_addr = beat_addr_base |
      {{(EL_AXI_ADDR_W - BW - 5) {1'b0}}, beat_index, 5'd0};

  assign wq_valid = copy_wq_valid || (state == EL_RSM_S_LIST_AW);
  assign wq_block = copy_on;
  assign wq_addr  = copy_on ? beat_addr : list_addr;
  assign wq_len   = copy_on ? ({1'b0, wr_len} - 1'b1) : 8'd1;
  assign w_valid  = copy_w_valid || (state == EL_RSM_S_LIST_W);
  assign w_data   = copy_on ? buf_out_data : list_out[list_beat*EL_AXI_DATA_W+:EL_AXI_DATA_W];

  wire cmp_on = (state == EL_RSM_S_CMP_WAIT);
  assign rq_valid = blk_rq_valid || cmp_rq_valid || (state == EL_RSM_S_LIST_REQ);
  assign rq_addr = blk_on ? beat_addr : (cmp_on ? cmp_rq_addr : list_addr);
  assign rq_len = blk_on ? ({1'b0, blk_len} - 1'b1) : (cmp_on ? cmp_rq_len : 8'd1);
  assign rq_tag = {
    TAG_ENGINE,
    (blk_on || cmp_on) ? EL_RSM_TAG_BLOCK[EL_RSM_TAG_KIND_W-1:0] :
      EL_RSM_TAG_LIST[EL_RSM_TAG_KIND_W-1:0]
  };

  // Re-injected record from the segment header, the refused record or the
  // compare answer
  always @* begin
    fc_pkt = {EL_PKT_W{1'b0}};
    if ((state == EL_RSM_S_NAK) || (state == EL_RSM_S_ANS)) begin
      fc_pkt = cmd_pkt;
      fc_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = (state == EL_RSM_S_NAK) ? EL_PTYPE_HOLD_NAK :
          EL_PTYPE_REINJECT;
      fc_pkt[EL_PKT_AUX_LSB+:EL_AUX_W] = {EL_AUX_W{1'b0}};
      // A record that could not be read gives back the summary of the command
      fc_pkt[EL_PKT_AUX_LSB+EL_AUX_LOWSEQ_LSB+:32] = list_lost ?
          cmd_pkt[EL_PKT_AUX_LSB+EL_AUX_LOWSEQ_LSB+:32] : list_low;
      fc_pkt[EL_PKT_AUX_LSB+EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W] = list_lost ?
          cmd_pkt[EL_PKT_AUX_LSB+EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W] : list_count;
      fc_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_CONFLICT] = conflict;
      fc_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_ORIGIN] = (state == EL_RSM_S_ANS);
      fc_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_KEPT] = (state == EL_RSM_S_ANS) || stored;
      fc_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_FIN_CONFLICT] = conflict && list_fin_conflict;
      fc_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_REFUSED] = (state == EL_RSM_S_NAK) && refuse;
      if ((state == EL_RSM_S_ANS) && failed) begin
        fc_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_FAILED] = 1'b1;
      end
    end else if (state == EL_RSM_S_VOID) begin
      fc_pkt[EL_PKT_DIR_LSB] = cmd_dir;
      fc_pkt[EL_PKT_SEQ_LSB+:32] = cmd_seq;
      fc_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_REINJECT;
      fc_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_VOID] = 1'b1;
      fc_pkt[EL_PKT_AUX_LSB+EL_AUX_LAST_LSB] = 1'b1;
      // A record that could not be read or written reports nothing held
      if (!list_lost) begin
        fc_pkt[EL_PKT_AUX_LSB+EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W] = list_count;
        fc_pkt[EL_PKT_AUX_LSB+EL_AUX_LOWSEQ_LSB+:32] = list_low;
      end
    end else if (blk_lost) begin
      fc_pkt[EL_PKT_DIR_LSB] = cmd_dir;
      fc_pkt[EL_PKT_PLEN_LSB+:EL_LEN_W] = rel_plen;
      fc_pkt[EL_PKT_SEQ_LSB+:32] = rel_seq;
      fc_pkt[EL_PKT_FLAGS_LSB+EL_TCPF_FIN] = rel_fin;
      fc_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_REINJECT;
      fc_pkt[EL_PKT_AUX_LSB+EL_RSM_AUX_LOST] = 1'b1;
      if (rel_last) begin
        fc_pkt[EL_PKT_AUX_LSB+EL_AUX_LAST_LSB] = 1'b1;
        fc_pkt[EL_PKT_AUX_LSB+EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W] = list_count;
        fc_pkt[EL_PKT_AUX_LSB+EL_AUX_LOWSEQ_LSB+:32] = list_low;
      end
    end else begin
      fc_pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W] = id_reg;
      fc_pkt[EL_PKT_LEN_LSB+:EL_LEN_W] = hdr_len;
      fc_pkt[EL_PKT_PORT_LSB+:EL_PORT_W] = hdr[EL_RSM_HDR_PORT_LSB+:EL_PORT_W];
      fc_pkt[EL_PKT_DIR_LSB] = hdr[EL_RSM_HDR_DIR];
      fc_pkt[EL_PKT_POFF_LSB+:EL_OFF_W] = hdr[EL_RSM_HDR_POFF_LSB+:EL_OFF_W];
      fc_pkt[EL_PKT_PLEN_LSB+:EL_LEN_W] = hdr[EL_RSM_HDR_PLEN_LSB+:EL_LEN_W];
      fc_pkt[EL_PKT_SEQ_LSB+:32] = hdr[EL_RSM_HDR_SEQ_LSB+:32];
      fc_pkt[EL_PKT_FLAGS_LSB+:8] = hdr[EL_RSM_HDR_FLAGS_LSB+:8];
      fc_pkt[EL_PKT_ACK_LSB+:32] = hdr[EL_RSM_HDR_ACK_LSB+:32];
      fc_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_REINJECT;
      if (rel_last) begin
        fc_pkt[EL_PKT_AUX_LSB+:EL_AUX_W] = {
          {(EL_AUX_W - EL_AUX_LAST_LSB - 1) {1'b0}}, 1'b1, list_count, list_low
        };
      end
    end
  end

  assign fc_valid = (state == EL_RSM_S_NAK) || (state == EL_RSM_S_ANS) ||
      (state == EL_RSM_S_FC) || (state == EL_RSM_S_VOID);
  assign fc_flow = cmd_flow;
  assign fc_op_valid = (state == EL_RSM_S_PIN) || (state == EL_RSM_S_UNPIN);
  assign fc_op = (state == EL_RSM_S_PIN) ? EL_FCOP_PIN : EL_FCOP_UNPIN;
  assign fc_op_flow = cmd_flow;

  assign idle = (state == EL_RSM_S_IDLE);

endmodule
