// ============================================================================
// el_rsm.v : out-of-order reassembly store
// ============================================================================

`include "el_defs.vh"
`include "el_rsm_defs.vh"

module el_rsm (
    input wire clk,
    input wire rst_n,

    // commands from el_tcp
    input  wire                 tcp_valid,
    output wire                 tcp_ready,
    input  wire [EL_RSOP_W-1:0] tcp_op,
    input  wire [ EL_PKT_W-1:0] tcp_pkt,
    input  wire [EL_FLOW_W-1:0] tcp_flow,
    input  wire [EL_SLOT_W-1:0] tcp_slot,
    input  wire [         31:0] tcp_seq,

    // re-injection and pins through el_fcache
    output wire                 fc_valid,
    input  wire                 fc_ready,
    output wire [ EL_PKT_W-1:0] fc_pkt,
    output wire [EL_FLOW_W-1:0] fc_flow,
    output wire                 fc_op_valid,
    input  wire                 fc_op_ready,
    output wire [EL_FCOP_W-1:0] fc_op,
    output wire [EL_FLOW_W-1:0] fc_op_flow,

    // packet buffer reads, writes and frees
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

    // DRAM client port
    output wire                     axi_awvalid,
    input  wire                     axi_awready,
    output wire [ EL_AXI_TAG_W-1:0] axi_awtag,
    output wire [EL_AXI_ADDR_W-1:0] axi_awaddr,
    output wire [ EL_AXI_LEN_W-1:0] axi_awlen,
    output wire                     axi_wvalid,
    input  wire                     axi_wready,
    output wire [EL_AXI_DATA_W-1:0] axi_wdata,
    output wire                     axi_wlast,
    input  wire                     axi_bvalid,
    output wire                     axi_bready,
    input  wire [ EL_AXI_TAG_W-1:0] axi_btag,
    input  wire [              1:0] axi_bresp,
    output wire                     axi_arvalid,
    input  wire                     axi_arready,
    output wire [ EL_AXI_TAG_W-1:0] axi_artag,
    output wire [EL_AXI_ADDR_W-1:0] axi_araddr,
    output wire [ EL_AXI_LEN_W-1:0] axi_arlen,
    input  wire                     axi_rvalid,
    output wire                     axi_rready,
    input  wire [ EL_AXI_TAG_W-1:0] axi_rtag,
    input  wire [EL_AXI_DATA_W-1:0] axi_rdata,
    input  wire [              1:0] axi_rresp,
    input  wire                     axi_rlast,

    // events
    output wire                  evq_valid,
    input  wire                  evq_ready,
    output wire [EL_EVENT_W-1:0] evq_event,

    // configuration and status
    input  wire [EL_AXI_ADDR_W-1:0] cfg_list_base,
    input  wire [EL_AXI_ADDR_W-1:0] cfg_block_base,
    input  wire [EL_AXI_ADDR_W-1:0] cfg_stack_base,
    input  wire [   EL_BLOCK_W-1:0] cfg_blocks,
    input  wire                     init_start,
    output wire                     init_done,
    output wire [              2:0] cnt_inc,
    output wire                     idle
);

  // ==========================================================================
  // Internal requests
  // ==========================================================================
  wire                          store_ready;
  wire                          alloc_valid;
  wire                          alloc_ready;
  wire [EL_RSM_ENT_BLOCK_W-1:0] alloc_block;
  wire                          pool_empty;
  wire                          put_valid;
  wire                          put_ready;
  wire [EL_RSM_ENT_BLOCK_W-1:0] put_block;

  wire                          ctl_wq_valid;
  wire                          ctl_wq_ready;
  wire [     EL_AXI_ADDR_W-1:0] ctl_wq_addr;
  wire [      EL_AXI_LEN_W-1:0] ctl_wq_len;
  wire                          ctl_w_valid;
  wire                          ctl_w_ready;
  wire [     EL_AXI_DATA_W-1:0] ctl_w_data;
  wire                          ctl_rq_valid;
  wire                          ctl_rq_ready;
  wire [     EL_AXI_ADDR_W-1:0] ctl_rq_addr;
  wire [      EL_AXI_LEN_W-1:0] ctl_rq_len;
  wire [      EL_AXI_TAG_W-1:0] ctl_rq_tag;

  wire                          free_wq_valid;
  wire                          free_wq_ready;
  wire [     EL_AXI_ADDR_W-1:0] free_wq_addr;
  wire [      EL_AXI_LEN_W-1:0] free_wq_len;
  wire                          free_w_valid;
  wire                          free_w_ready;
  wire [     EL_AXI_DATA_W-1:0] free_w_data;
  wire                          free_rq_valid;
  wire                          free_rq_ready;
  wire [     EL_AXI_ADDR_W-1:0] free_rq_addr;

  wire                          rd_valid;
  wire [      EL_AXI_TAG_W-1:0] rd_tag;
  wire [     EL_AXI_DATA_W-1:0] rd_data;
  wire                          rd_error;
  wire                          rd_last;
  wire                          ctl_wq_block;
  wire [  EL_RSM_GRANULE_W-1:0] mark_granule;
  wire                          mark_clear;
  wire                          mark_pending;
  wire                          mark_hit;
  wire                          pend_empty;
  wire                          free_b_valid;
  wire                          free_b_error;
  wire                          list_b_valid;
  wire                          list_b_error;
  wire                          port_idle;
  wire                          ctl_idle;
  wire                          free_idle;

  // ==========================================================================
  // Command engine
  // ==========================================================================
  el_rsm_ctl u_ctl (
      .clk           (clk),
      .rst_n         (rst_n),
      .store_ready   (store_ready),
      .cfg_list_base (cfg_list_base),
      .cfg_block_base(cfg_block_base),
      .tcp_valid     (tcp_valid),
      .tcp_ready     (tcp_ready),
      .tcp_op        (tcp_op),
      .tcp_pkt       (tcp_pkt),
      .tcp_flow      (tcp_flow),
      .tcp_slot      (tcp_slot),
      .tcp_seq       (tcp_seq),
      .fc_valid      (fc_valid),
      .fc_ready      (fc_ready),
      .fc_pkt        (fc_pkt),
      .fc_flow       (fc_flow),
      .fc_op_valid   (fc_op_valid),
      .fc_op_ready   (fc_op_ready),
      .fc_op         (fc_op),
      .fc_op_flow    (fc_op_flow),
      .pbuf_rd_valid (pbuf_rd_valid),
      .pbuf_rd_ready (pbuf_rd_ready),
      .pbuf_rd_cell  (pbuf_rd_cell),
      .pbuf_rd_word  (pbuf_rd_word),
      .pbuf_rd_tag   (pbuf_rd_tag),
      .pbuf_rsp_valid(pbuf_rsp_valid),
      .pbuf_rsp_data (pbuf_rsp_data),
      .pbuf_rsp_next (pbuf_rsp_next),
      .pbuf_rsp_tag  (pbuf_rsp_tag),
      .pbuf_wr_valid (pbuf_wr_valid),
      .pbuf_wr_ready (pbuf_wr_ready),
      .pbuf_wr_data  (pbuf_wr_data),
      .pbuf_wr_bytes (pbuf_wr_bytes),
      .pbuf_wr_last  (pbuf_wr_last),
      .pbuf_wr_port  (pbuf_wr_port),
      .pbuf_id_valid (pbuf_id_valid),
      .pbuf_id       (pbuf_id),
      .pbuf_vd_valid (pbuf_vd_valid),
      .pbuf_vd_ready (pbuf_vd_ready),
      .pbuf_vd_pkt   (pbuf_vd_pkt),
      .pbuf_vd_kept  (pbuf_vd_kept),
      .alloc_valid   (alloc_valid),
      .alloc_ready   (alloc_ready),
      .alloc_block   (alloc_block),
      .pool_empty    (pool_empty),
      .put_valid     (put_valid),
      .put_ready     (put_ready),
      .put_block     (put_block),
      .wq_valid      (ctl_wq_valid),
      .wq_ready      (ctl_wq_ready),
      .wq_addr       (ctl_wq_addr),
      .wq_len        (ctl_wq_len),
      .w_valid       (ctl_w_valid),
      .w_ready       (ctl_w_ready),
      .w_data        (ctl_w_data),
      .rq_valid      (ctl_rq_valid),
      .rq_ready      (ctl_rq_ready),
      .rq_addr       (ctl_rq_addr),
      .rq_len        (ctl_rq_len),
      .rq_tag        (ctl_rq_tag),
      .rd_valid      (rd_valid),
      .rd_tag        (rd_tag),
      .rd_data       (rd_data),
      .rd_error      (rd_error),
      .rd_last       (rd_last),
      .wq_block      (ctl_wq_block),
      .mark_granule  (mark_granule),
      .mark_clear    (mark_clear),
      .mark_pending  (mark_pending),
      .mark_hit      (mark_hit),
      .list_b_valid  (list_b_valid),
      .list_b_error  (list_b_error),
      .cnt_inc       (cnt_inc),
      .idle          (ctl_idle)
  );

  // ==========================================================================
  // Free-block cache and stack
  // ==========================================================================
  el_rsm_free u_free (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_stack_base(cfg_stack_base),
      .cfg_blocks    (cfg_blocks),
      .init_start    (init_start),
      .init_done     (init_done),
      .ready         (store_ready),
      .alloc_valid   (alloc_valid),
      .alloc_ready   (alloc_ready),
      .alloc_block   (alloc_block),
      .pool_empty    (pool_empty),
      .put_valid     (put_valid),
      .put_ready     (put_ready),
      .put_block     (put_block),
      .wq_valid      (free_wq_valid),
      .wq_ready      (free_wq_ready),
      .wq_addr       (free_wq_addr),
      .wq_len        (free_wq_len),
      .w_valid       (free_w_valid),
      .w_ready       (free_w_ready),
      .w_data        (free_w_data),
      .rq_valid      (free_rq_valid),
      .rq_ready      (free_rq_ready),
      .rq_addr       (free_rq_addr),
      .rd_valid      (rd_valid),
      .rd_tag        (rd_tag),
      .rd_data       (rd_data),
      .rd_error      (rd_error),
      .b_valid       (free_b_valid),
      .b_error       (free_b_error),
      .pend_empty    (pend_empty),
      .idle          (free_idle)
  );

  // ==========================================================================
  // DRAM port and pending writes
  // ==========================================================================
  el_rsm_axi u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_wq_valid (ctl_wq_valid),
      .ctl_wq_ready (ctl_wq_ready),
      .ctl_wq_addr  (ctl_wq_addr),
      .ctl_wq_len   (ctl_wq_len),
      .ctl_wq_block (ctl_wq_block),
      .ctl_w_valid  (ctl_w_valid),
      .ctl_w_ready  (ctl_w_ready),
      .ctl_w_data   (ctl_w_data),
      .free_wq_valid(free_wq_valid),
      .free_wq_ready(free_wq_ready),
      .free_wq_addr (free_wq_addr),
      .free_wq_len  (free_wq_len),
      .free_w_valid (free_w_valid),
      .free_w_ready (free_w_ready),
      .free_w_data  (free_w_data),
      .ctl_rq_valid (ctl_rq_valid),
      .ctl_rq_ready (ctl_rq_ready),
      .ctl_rq_addr  (ctl_rq_addr),
      .ctl_rq_len   (ctl_rq_len),
      .ctl_rq_tag   (ctl_rq_tag),
      .free_rq_valid(free_rq_valid),
      .free_rq_ready(free_rq_ready),
      .free_rq_addr (free_rq_addr),
      .rd_valid     (rd_valid),
      .rd_tag       (rd_tag),
      .rd_data      (rd_data),
      .rd_error     (rd_error),
      .rd_last      (rd_last),
      .mark_granule (mark_granule),
      .mark_clear   (mark_clear),
      .mark_pending (mark_pending),
      .mark_hit     (mark_hit),
      .free_b_valid (free_b_valid),
      .free_b_error (free_b_error),
      .list_b_valid (list_b_valid),
      .list_b_error (list_b_error),
      .pend_empty   (pend_empty),
      .port_idle    (port_idle),
      .axi_awvalid  (axi_awvalid),
      .axi_awready  (axi_awready),
      .axi_awtag    (axi_awtag),
      .axi_awaddr   (axi_awaddr),
      .axi_awlen    (axi_awlen),
      .axi_wvalid   (axi_wvalid),
      .axi_wready   (axi_wready),
      .axi_wdata    (axi_wdata),
      .axi_wlast    (axi_wlast),
      .axi_bvalid   (axi_bvalid),
      .axi_bready   (axi_bready),
      .axi_bresp    (axi_bresp),
      .axi_arready  (axi_arready),
      .axi_arvalid  (axi_arvalid),
      .axi_artag    (axi_artag),
      .axi_araddr   (axi_araddr),
      .axi_arlen    (axi_arlen),
      .axi_rvalid   (axi_rvalid),
      .axi_rready   (axi_rready),
      .axi_rtag     (axi_rtag),
      .axi_rdata    (axi_rdata),
      .axi_rresp    (axi_rresp),
      .axi_rlast    (axi_rlast)
  );

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  // Every write uses one tag
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{axi_btag, evq_ready};
  /* verilator lint_on UNUSEDSIGNAL */

  assign evq_valid = 1'b0;
  assign evq_event = {EL_EVENT_W{1'b0}};
  assign idle = ctl_idle && free_idle && pend_empty && port_idle;

endmodule
