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
    output wire                     hold_waiting,
    output wire                     idle
);

  localparam integer ENGINES = EL_RSM_ENGINES;
  localparam integer ENGINE_W = EL_RSM_ENGINE_W;
  localparam integer GW = EL_RSM_GRANULE_W;

  // ==========================================================================
  // Internal requests
  // ==========================================================================
  wire                                  store_ready;
  wire                                  alloc_valid;
  wire                                  alloc_ready;
  wire [        EL_RSM_ENT_BLOCK_W-1:0] alloc_block;
  wire                                  pool_empty;
  wire                                  put_valid;
  wire                                  put_ready;
  wire [        EL_RSM_ENT_BLOCK_W-1:0] put_block;
  wire [                        GW-1:0] put_granule;

  wire                                  free_wq_valid;
  wire                                  free_wq_ready;
  wire [             EL_AXI_ADDR_W-1:0] free_wq_addr;
  wire [              EL_AXI_LEN_W-1:0] free_wq_len;
  wire                                  free_w_valid;
  wire                                  free_w_ready;
  wire [             EL_AXI_DATA_W-1:0] free_w_data;
  wire                                  free_rq_valid;
  wire                                  free_rq_ready;
  wire [             EL_AXI_ADDR_W-1:0] free_rq_addr;

  wire                                  rd_valid;
  wire [              EL_AXI_TAG_W-1:0] rd_tag;
  wire [             EL_AXI_DATA_W-1:0] rd_data;
  wire                                  rd_error;
  wire                                  rd_last;
  wire                                  pend_empty;
  wire                                  free_b_valid;
  wire                                  free_b_error;
  wire                                  list_b_error;
  wire                                  port_idle;
  wire                                  free_idle;
  wire                                  disp_idle;
  wire                                  share_idle;

  // ==========================================================================
  // Engine wires
  // ==========================================================================
  wire [                   ENGINES-1:0] eng_valid;
  wire [                   ENGINES-1:0] eng_ready;
  wire [                   ENGINES-1:0] eng_idle;
  wire [                 EL_RSOP_W-1:0] eng_op;
  wire [                  EL_PKT_W-1:0] eng_pkt;
  wire [                 EL_FLOW_W-1:0] eng_flow;
  wire [                 EL_SLOT_W-1:0] eng_slot;
  wire [                          31:0] eng_seq;
  wire                                  eng_stale;
  wire [                   ENGINES-1:0] stale_add;
  wire [                   ENGINES-1:0] stale_remove;
  wire [                   ENGINES-1:0] stale_mine;
  wire                                  stale_full;

  wire [                   ENGINES-1:0] eng_fc_valid;
  wire [                   ENGINES-1:0] eng_fc_ready;
  wire [          ENGINES*EL_PKT_W-1:0] eng_fc_pkt;
  wire [         ENGINES*EL_FLOW_W-1:0] eng_fc_flow;
  wire [                   ENGINES-1:0] eng_op_valid;
  wire [                   ENGINES-1:0] eng_op_ready;
  wire [         ENGINES*EL_FCOP_W-1:0] eng_op_code;
  wire [         ENGINES*EL_FLOW_W-1:0] eng_op_flow;
  wire [                   ENGINES-1:0] eng_wr_valid;
  wire [                   ENGINES-1:0] eng_wr_ready;
  wire [         ENGINES*EL_WORD_W-1:0] eng_wr_data;
  wire [        ENGINES*EL_BYTES_W-1:0] eng_wr_bytes;
  wire [                   ENGINES-1:0] eng_wr_last;
  wire [         ENGINES*EL_PORT_W-1:0] eng_wr_port;
  wire [                   ENGINES-1:0] eng_id_valid;
  wire [                   ENGINES-1:0] eng_vd_valid;
  wire [                   ENGINES-1:0] eng_vd_ready;
  wire [       ENGINES*EL_PKT_ID_W-1:0] eng_vd_pkt;
  wire [                   ENGINES-1:0] eng_vd_kept;
  wire [                   ENGINES-1:0] eng_put_valid;
  wire [                   ENGINES-1:0] eng_put_ready;
  wire [ENGINES*EL_RSM_ENT_BLOCK_W-1:0] eng_put_block;
  wire [                ENGINES*GW-1:0] eng_granule;
  wire [                   ENGINES-1:0] eng_mark_pending;
  wire [                   ENGINES-1:0] eng_mark_hit;

  wire [                   ENGINES-1:0] eng_wq_valid;
  wire [                   ENGINES-1:0] eng_wq_ready;
  wire [     ENGINES*EL_AXI_ADDR_W-1:0] eng_wq_addr;
  wire [      ENGINES*EL_AXI_LEN_W-1:0] eng_wq_len;
  wire [                   ENGINES-1:0] eng_wq_block;
  wire [                   ENGINES-1:0] eng_w_valid;
  wire [                   ENGINES-1:0] eng_w_ready;
  wire [     ENGINES*EL_AXI_DATA_W-1:0] eng_w_data;
  wire [                   ENGINES-1:0] eng_rq_valid;
  wire [                   ENGINES-1:0] eng_rq_ready;
  wire [     ENGINES*EL_AXI_ADDR_W-1:0] eng_rq_addr;
  wire [      ENGINES*EL_AXI_LEN_W-1:0] eng_rq_len;
  wire [      ENGINES*EL_AXI_TAG_W-1:0] eng_rq_tag;
  wire [                   ENGINES-1:0] eng_list_b_valid;
  wire [                 ENGINES*3-1:0] eng_cnt_inc;
  wire [                  ENGINE_W-1:0] fc_engine;

  // ==========================================================================
  // Command window and dispatch
  // ==========================================================================
  el_rsm_disp u_disp (
      .clk         (clk),
      .rst_n       (rst_n),
      .store_ready (store_ready),
      .tcp_valid   (tcp_valid),
      .tcp_ready   (tcp_ready),
      .tcp_op      (tcp_op),
      .tcp_pkt     (tcp_pkt),
      .tcp_flow    (tcp_flow),
      .tcp_slot    (tcp_slot),
      .tcp_seq     (tcp_seq),
      .eng_valid   (eng_valid),
      .eng_ready   (eng_ready),
      .eng_idle    (eng_idle),
      .eng_op      (eng_op),
      .eng_pkt     (eng_pkt),
      .eng_flow    (eng_flow),
      .eng_slot    (eng_slot),
      .eng_seq     (eng_seq),
      .eng_stale   (eng_stale),
      .stale_add   (stale_add),
      .stale_remove(stale_remove),
      .stale_mine  (stale_mine),
      .stale_full  (stale_full),
      .hold_waiting(hold_waiting),
      .idle        (disp_idle)
  );

  // ==========================================================================
  // Command engines
  // ==========================================================================
  // Engine 0 also holds and compares, so it alone reads el_pbuf and takes
  // blocks from the free cache.
  wire [ENGINES-1:0] eng_rd_valid;
  wire [ENGINES*EL_CELL_W-1:0] eng_rd_cell;
  wire [ENGINES-1:0] eng_rd_word;
  wire [ENGINES*EL_PRD_TAG_W-1:0] eng_rd_tag;
  wire [ENGINES-1:0] eng_alloc_ready;

  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
      el_rsm_ctl #(
          .ENGINE(engine),
          .FULL  ((engine == 0) ? 1 : 0)
      ) u_ctl (
          .clk           (clk),
          .rst_n         (rst_n),
          .store_ready   (store_ready),
          .cfg_list_base (cfg_list_base),
          .cfg_block_base(cfg_block_base),
          .tcp_valid     (eng_valid[engine]),
          .tcp_ready     (eng_ready[engine]),
          .tcp_op        (eng_op),
          .tcp_pkt       (eng_pkt),
          .tcp_flow      (eng_flow),
          .tcp_slot      (eng_slot),
          .tcp_seq       (eng_seq),
          .tcp_stale     (eng_stale),
          .stale_mine    (stale_mine[engine]),
          .stale_full    (stale_full),
          .stale_add     (stale_add[engine]),
          .stale_remove  (stale_remove[engine]),
          .fc_valid      (eng_fc_valid[engine]),
          .fc_ready      (eng_fc_ready[engine]),
          .fc_pkt        (eng_fc_pkt[engine*EL_PKT_W+:EL_PKT_W]),
          .fc_flow       (eng_fc_flow[engine*EL_FLOW_W+:EL_FLOW_W]),
          .fc_op_valid   (eng_op_valid[engine]),
          .fc_op_ready   (eng_op_ready[engine]),
          .fc_op         (eng_op_code[engine*EL_FCOP_W+:EL_FCOP_W]),
          .fc_op_flow    (eng_op_flow[engine*EL_FLOW_W+:EL_FLOW_W]),
          .pbuf_rd_valid (eng_rd_valid[engine]),
          .pbuf_rd_ready (pbuf_rd_ready && (engine == 0)),
          .pbuf_rd_cell  (eng_rd_cell[engine*EL_CELL_W+:EL_CELL_W]),
          .pbuf_rd_word  (eng_rd_word[engine]),
          .pbuf_rd_tag   (eng_rd_tag[engine*EL_PRD_TAG_W+:EL_PRD_TAG_W]),
          .pbuf_rsp_valid(pbuf_rsp_valid && (engine == 0)),
          .pbuf_rsp_data (pbuf_rsp_data),
          .pbuf_rsp_next (pbuf_rsp_next),
          .pbuf_rsp_tag  (pbuf_rsp_tag),
          .pbuf_wr_valid (eng_wr_valid[engine]),
          .pbuf_wr_ready (eng_wr_ready[engine]),
          .pbuf_wr_data  (eng_wr_data[engine*EL_WORD_W+:EL_WORD_W]),
          .pbuf_wr_bytes (eng_wr_bytes[engine*EL_BYTES_W+:EL_BYTES_W]),
          .pbuf_wr_last  (eng_wr_last[engine]),
          .pbuf_wr_port  (eng_wr_port[engine*EL_PORT_W+:EL_PORT_W]),
          .pbuf_id_valid (eng_id_valid[engine]),
          .pbuf_id       (pbuf_id),
          .pbuf_vd_valid (eng_vd_valid[engine]),
          .pbuf_vd_ready (eng_vd_ready[engine]),
          .pbuf_vd_pkt   (eng_vd_pkt[engine*EL_PKT_ID_W+:EL_PKT_ID_W]),
          .pbuf_vd_kept  (eng_vd_kept[engine]),
          .alloc_valid   (alloc_valid && (engine == 0)),
          .alloc_ready   (eng_alloc_ready[engine]),
          .alloc_block   (alloc_block),
          .pool_empty    (pool_empty && (engine == 0)),
          .put_valid     (eng_put_valid[engine]),
          .put_ready     (eng_put_ready[engine]),
          .put_block     (eng_put_block[engine*EL_RSM_ENT_BLOCK_W+:EL_RSM_ENT_BLOCK_W]),
          .wq_valid      (eng_wq_valid[engine]),
          .wq_ready      (eng_wq_ready[engine]),
          .wq_addr       (eng_wq_addr[engine*EL_AXI_ADDR_W+:EL_AXI_ADDR_W]),
          .wq_len        (eng_wq_len[engine*EL_AXI_LEN_W+:EL_AXI_LEN_W]),
          .w_valid       (eng_w_valid[engine]),
          .w_ready       (eng_w_ready[engine]),
          .w_data        (eng_w_data[engine*EL_AXI_DATA_W+:EL_AXI_DATA_W]),
          .rq_valid      (eng_rq_valid[engine]),
          .rq_ready      (eng_rq_ready[engine]),
          .rq_addr       (eng_rq_addr[engine*EL_AXI_ADDR_W+:EL_AXI_ADDR_W]),
          .rq_len        (eng_rq_len[engine*EL_AXI_LEN_W+:EL_AXI_LEN_W]),
          .rq_tag        (eng_rq_tag[engine*EL_AXI_TAG_W+:EL_AXI_TAG_W]),
          .rd_valid      (rd_valid),
          .rd_tag        (rd_tag),
          .rd_data       (rd_data),
          .rd_error      (rd_error),
          .rd_last       (rd_last),
          .wq_block      (eng_wq_block[engine]),
          .mark_granule  (eng_granule[engine*GW+:GW]),
          .mark_pending  (eng_mark_pending[engine]),
          .mark_hit      (eng_mark_hit[engine]),
          .list_b_valid  (eng_list_b_valid[engine]),
          .list_b_error  (list_b_error),
          .cnt_inc       (eng_cnt_inc[engine*3+:3]),
          .idle          (eng_idle[engine])
      );
    end
  endgenerate

  assign pbuf_rd_valid = eng_rd_valid[0];
  assign pbuf_rd_cell  = eng_rd_cell[0+:EL_CELL_W];
  assign pbuf_rd_word  = eng_rd_word[0];
  assign pbuf_rd_tag   = eng_rd_tag[0+:EL_PRD_TAG_W];
  assign alloc_ready   = eng_alloc_ready[0];

  // Engines above 0 neither read el_pbuf nor take blocks
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_engines = ^{eng_rd_valid[ENGINES-1:1], eng_rd_cell[ENGINES*EL_CELL_W-1:EL_CELL_W],
                          eng_rd_word[ENGINES-1:1], eng_rd_tag[ENGINES*EL_PRD_TAG_W-1:EL_PRD_TAG_W],
                          eng_alloc_ready[ENGINES-1:1]};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Shared ports
  // ==========================================================================
  el_rsm_port u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .eng_fc_valid   (eng_fc_valid),
      .eng_fc_ready   (eng_fc_ready),
      .eng_fc_pkt     (eng_fc_pkt),
      .eng_fc_flow    (eng_fc_flow),
      .fc_valid       (fc_valid),
      .fc_ready       (fc_ready),
      .fc_pkt         (fc_pkt),
      .fc_flow        (fc_flow),
      .fc_engine      (fc_engine),
      .eng_op_valid   (eng_op_valid),
      .eng_op_ready   (eng_op_ready),
      .eng_op         (eng_op_code),
      .eng_op_flow    (eng_op_flow),
      .fc_op_valid    (fc_op_valid),
      .fc_op_ready    (fc_op_ready),
      .fc_op          (fc_op),
      .fc_op_flow     (fc_op_flow),
      .eng_wr_valid   (eng_wr_valid),
      .eng_wr_ready   (eng_wr_ready),
      .eng_wr_data    (eng_wr_data),
      .eng_wr_bytes   (eng_wr_bytes),
      .eng_wr_last    (eng_wr_last),
      .eng_wr_port    (eng_wr_port),
      .eng_id_valid   (eng_id_valid),
      .pbuf_wr_valid  (pbuf_wr_valid),
      .pbuf_wr_ready  (pbuf_wr_ready),
      .pbuf_wr_data   (pbuf_wr_data),
      .pbuf_wr_bytes  (pbuf_wr_bytes),
      .pbuf_wr_last   (pbuf_wr_last),
      .pbuf_wr_port   (pbuf_wr_port),
      .pbuf_id_valid  (pbuf_id_valid),
      .eng_vd_valid   (eng_vd_valid),
      .eng_vd_ready   (eng_vd_ready),
      .eng_vd_pkt     (eng_vd_pkt),
      .eng_vd_kept    (eng_vd_kept),
      .pbuf_vd_valid  (pbuf_vd_valid),
      .pbuf_vd_ready  (pbuf_vd_ready),
      .pbuf_vd_pkt    (pbuf_vd_pkt),
      .pbuf_vd_kept   (pbuf_vd_kept),
      .eng_put_valid  (eng_put_valid),
      .eng_put_ready  (eng_put_ready),
      .eng_put_block  (eng_put_block),
      .eng_put_granule(eng_granule),
      .put_valid      (put_valid),
      .put_ready      (put_ready),
      .put_block      (put_block),
      .put_granule    (put_granule),
      .idle           (share_idle)
  );

  // The strobes of one counter come from write responses or from accepted
  // records, one of each per cycle, so the engines never strobe together
  reg [2:0] cnt_any;
  integer cnt_engine;
  always @* begin
    cnt_any = 3'd0;
    for (cnt_engine = 0; cnt_engine < ENGINES; cnt_engine = cnt_engine + 1) begin
      cnt_any = cnt_any | eng_cnt_inc[cnt_engine*3+:3];
    end
  end
  assign cnt_inc = cnt_any;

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
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_wq_valid      (eng_wq_valid),
      .ctl_wq_ready      (eng_wq_ready),
      .ctl_wq_addr       (eng_wq_addr),
      .ctl_wq_len        (eng_wq_len),
      .ctl_wq_block      (eng_wq_block),
      .ctl_w_valid       (eng_w_valid),
      .ctl_w_ready       (eng_w_ready),
      .ctl_w_data        (eng_w_data),
      .free_wq_valid     (free_wq_valid),
      .free_wq_ready     (free_wq_ready),
      .free_wq_addr      (free_wq_addr),
      .free_wq_len       (free_wq_len),
      .free_w_valid      (free_w_valid),
      .free_w_ready      (free_w_ready),
      .free_w_data       (free_w_data),
      .ctl_rq_valid      (eng_rq_valid),
      .ctl_rq_ready      (eng_rq_ready),
      .ctl_rq_addr       (eng_rq_addr),
      .ctl_rq_len        (eng_rq_len),
      .ctl_rq_tag        (eng_rq_tag),
      .free_rq_valid     (free_rq_valid),
      .free_rq_ready     (free_rq_ready),
      .free_rq_addr      (free_rq_addr),
      .rd_valid          (rd_valid),
      .rd_tag            (rd_tag),
      .rd_data           (rd_data),
      .rd_error          (rd_error),
      .rd_last           (rd_last),
      .mark_granule      (eng_granule),
      .mark_pending      (eng_mark_pending),
      .mark_hit          (eng_mark_hit),
      .mark_clear        (put_valid && put_ready),
      .mark_clear_granule(put_granule),
      .free_b_valid      (free_b_valid),
      .free_b_error      (free_b_error),
      .list_b_valid      (eng_list_b_valid),
      .list_b_error      (list_b_error),
      .pend_empty        (pend_empty),
      .port_idle         (port_idle),
      .axi_awvalid       (axi_awvalid),
      .axi_awready       (axi_awready),
      .axi_awtag         (axi_awtag),
      .axi_awaddr        (axi_awaddr),
      .axi_awlen         (axi_awlen),
      .axi_wvalid        (axi_wvalid),
      .axi_wready        (axi_wready),
      .axi_wdata         (axi_wdata),
      .axi_wlast         (axi_wlast),
      .axi_bvalid        (axi_bvalid),
      .axi_bready        (axi_bready),
      .axi_bresp         (axi_bresp),
      .axi_arready       (axi_arready),
      .axi_arvalid       (axi_arvalid),
      .axi_artag         (axi_artag),
      .axi_araddr        (axi_araddr),
      .axi_arlen         (axi_arlen),
      .axi_rvalid        (axi_rvalid),
      .axi_rready        (axi_rready),
      .axi_rtag          (axi_rtag),
      .axi_rdata         (axi_rdata),
      .axi_rresp         (axi_rresp),
      .axi_rlast         (axi_rlast)
  );

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  // Every write uses one tag, and the checker reads the record port's engine
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{axi_btag, evq_ready, fc_engine};
  /* verilator lint_on UNUSEDSIGNAL */

  assign evq_valid = 1'b0;
  assign evq_event = {EL_EVENT_W{1'b0}};
  assign idle = (&eng_idle) && disp_idle && share_idle && free_idle && pend_empty && port_idle;

endmodule
