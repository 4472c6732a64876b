// ============================================================================
// el_top.v : Elster-DPI top level
// ============================================================================

`include "el_defs.vh"
`include "el_regs.vh"
`include "el_ftbl_defs.vh"

module el_top #(
    parameter integer FLOWS_LOG2 = 20
) (
    input wire clk,
    input wire rst_n,

    // ingress from the MAC
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    input  wire [127:0] s_axis_tdata,
    input  wire [ 15:0] s_axis_tkeep,
    input  wire         s_axis_tlast,
    input  wire [  4:0] s_axis_tuser,

    // egress to the host
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    output wire [127:0] m_axis_tdata,
    output wire [ 15:0] m_axis_tkeep,
    output wire         m_axis_tlast,
    output wire [  4:0] m_axis_tuser,

    // DRAM master
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [  7:0] m_axi_awid,
    output wire [ 39:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    input  wire [  7:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    output wire [  7:0] m_axi_arid,
    output wire [ 39:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    input  wire [  7:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,

    // registers
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output wire        apb_pready,
    output wire [31:0] apb_prdata,
    output wire        apb_pslverr,

    output wire irq
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  wire top_rst_n;

  el_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(top_rst_n)
  );

  // Handshakes gated by the reset input, so the ports are quiet from the
  // first instant of a reset, also when the synchronizer output was already
  // low and no reset edge reaches the units before the first clock.
  wire prs_s_axis_tready;
  wire pbuf_m_axis_tvalid;
  wire arb_m_axi_awvalid;
  wire arb_m_axi_wvalid;
  wire arb_m_axi_arvalid;

  assign s_axis_tready = prs_s_axis_tready & rst_n;
  assign m_axis_tvalid = pbuf_m_axis_tvalid & rst_n;
  assign m_axi_awvalid = arb_m_axi_awvalid & rst_n;
  assign m_axi_wvalid  = arb_m_axi_wvalid & rst_n;
  assign m_axi_arvalid = arb_m_axi_arvalid & rst_n;

  // ==========================================================================
  // Interconnect wires
  // ==========================================================================
  // parser
  wire                                    prs_pbuf_valid;
  wire                                    prs_pbuf_ready;
  wire [              EL_AXIS_DATA_W-1:0] prs_pbuf_data;
  wire [              EL_AXIS_KEEP_W-1:0] prs_pbuf_keep;
  wire                                    prs_pbuf_last;
  wire [                   EL_PORT_W-1:0] prs_pbuf_port;
  wire                                    pbuf_prs_id_valid;
  wire [                 EL_PKT_ID_W-1:0] pbuf_prs_id;
  wire                                    prs_pbuf_vd_valid;
  wire                                    prs_pbuf_vd_ready;
  wire [                 EL_PKT_ID_W-1:0] prs_pbuf_vd_pkt;
  wire [                EL_VERDICT_W-1:0] prs_pbuf_vd_verdict;
  wire                                    prs_fkey_valid;
  wire                                    prs_fkey_ready;
  wire [               EL_PRS_DESC_W-1:0] prs_fkey_desc;

  // key
  wire                                    fkey_fc_valid;
  wire                                    fkey_fc_ready;
  wire [                    EL_PKT_W-1:0] fkey_fc_pkt;
  wire [                    EL_KEY_W-1:0] fkey_fc_key;
  wire [                 EL_BUCKET_W-1:0] fkey_fc_bucket1;
  wire [                 EL_BUCKET_W-1:0] fkey_fc_bucket2;
  wire [                     EL_FP_W-1:0] fkey_fc_fp;

  // cache to tracking
  wire                                    fc_tcp_valid;
  wire                                    fc_tcp_ready;
  wire [                    EL_PKT_W-1:0] fc_tcp_pkt;
  wire [                   EL_FLOW_W-1:0] fc_tcp_flow;
  wire [                    EL_CTX_W-1:0] fc_tcp_ctx;
  wire [                    EL_LKS_W-1:0] fc_tcp_status;
  wire                                    fc_tcp_rsm_valid;
  wire                                    fc_tcp_rsm_ready;
  wire [                    EL_PKT_W-1:0] fc_tcp_rsm_pkt;
  wire [                   EL_FLOW_W-1:0] fc_tcp_rsm_flow;
  wire [                    EL_CTX_W-1:0] fc_tcp_rsm_ctx;

  // context ports into the cache
  wire                                    tcp_fc_ctx_valid;
  wire                                    tcp_fc_ctx_ready;
  wire [                   EL_FLOW_W-1:0] tcp_fc_ctx_flow;
  wire [               EL_CTX_MASK_W-1:0] tcp_fc_ctx_mask;
  wire [                    EL_CTX_W-1:0] tcp_fc_ctx_data;
  wire                                    disp_fc_ctx_valid;
  wire                                    disp_fc_ctx_ready;
  wire                                    disp_fc_ctx_write;
  wire [                   EL_FLOW_W-1:0] disp_fc_ctx_flow;
  wire [               EL_CTX_MASK_W-1:0] disp_fc_ctx_mask;
  wire [                    EL_CTX_W-1:0] disp_fc_ctx_data;
  wire                                    fc_disp_ctx_rvalid;
  wire [                    EL_CTX_W-1:0] fc_disp_ctx_rdata;
  wire                                    act_fc_ctx_valid;
  wire                                    act_fc_ctx_ready;
  wire [                   EL_FLOW_W-1:0] act_fc_ctx_flow;
  wire [                  EL_EPOCH_W-1:0] act_fc_ctx_epoch;
  wire [               EL_CTX_MASK_W-1:0] act_fc_ctx_mask;
  wire [                    EL_CTX_W-1:0] act_fc_ctx_data;

  // pin, park and close requests into the cache
  wire                                    tcp_fc_op_valid;
  wire                                    tcp_fc_op_ready;
  wire [                   EL_FCOP_W-1:0] tcp_fc_op;
  wire [                   EL_FLOW_W-1:0] tcp_fc_op_flow;
  wire                                    disp_fc_op_valid;
  wire                                    disp_fc_op_ready;
  wire [                   EL_FCOP_W-1:0] disp_fc_op;
  wire [                   EL_FLOW_W-1:0] disp_fc_op_flow;
  wire                                    rsm_fc_op_valid;
  wire                                    rsm_fc_op_ready;
  wire [                   EL_FCOP_W-1:0] rsm_fc_op;
  wire [                   EL_FLOW_W-1:0] rsm_fc_op_flow;
  wire                                    pbuf_fc_unpin_valid;
  wire                                    pbuf_fc_unpin_ready;
  wire [                   EL_FLOW_W-1:0] pbuf_fc_unpin_flow;

  // re-injection into the cache
  wire                                    rsm_fc_valid;
  wire                                    rsm_fc_ready;
  wire [                    EL_PKT_W-1:0] rsm_fc_pkt;
  wire [                   EL_FLOW_W-1:0] rsm_fc_flow;

  // cache to table
  wire                                    fc_ftbl_req_valid;
  wire                                    fc_ftbl_req_ready;
  wire [               EL_FTQ_KIND_W-1:0] fc_ftbl_req_kind;
  wire [                EL_FTQ_TAG_W-1:0] fc_ftbl_req_tag;
  wire [                    EL_KEY_W-1:0] fc_ftbl_req_key;
  wire [                 EL_BUCKET_W-1:0] fc_ftbl_req_bucket1;
  wire [                 EL_BUCKET_W-1:0] fc_ftbl_req_bucket2;
  wire [                     EL_FP_W-1:0] fc_ftbl_req_fp;
  wire                                    fc_ftbl_req_create;
  wire [                   EL_SLOT_W-1:0] fc_ftbl_req_slot;
  wire [                    EL_CTX_W-1:0] fc_ftbl_req_ctx;
  wire                                    ftbl_fc_rsp_valid;
  wire                                    ftbl_fc_rsp_ready;
  wire [               EL_FTQ_KIND_W-1:0] ftbl_fc_rsp_kind;
  wire [                EL_FTQ_TAG_W-1:0] ftbl_fc_rsp_tag;
  wire [                    EL_LKS_W-1:0] ftbl_fc_rsp_status;
  wire [                   EL_SLOT_W-1:0] ftbl_fc_rsp_slot;
  wire [                    EL_CTX_W-1:0] ftbl_fc_rsp_ctx;
  wire                                    ftbl_fc_probe_valid;
  wire                                    ftbl_fc_probe_ready;
  wire [                     EL_FP_W-1:0] ftbl_fc_probe_fp;
  wire [                   EL_SLOT_W-1:0] ftbl_fc_probe_slot;
  wire                                    fc_ftbl_probe_rvalid;
  wire                                    fc_ftbl_probe_hit;
  wire                                    ftbl_fc_age_valid;
  wire                                    ftbl_fc_age_ready;
  wire [                    EL_KEY_W-1:0] ftbl_fc_age_key;
  wire [                 EL_BUCKET_W-1:0] ftbl_fc_age_bucket1;
  wire [                 EL_BUCKET_W-1:0] ftbl_fc_age_bucket2;
  wire [                     EL_FP_W-1:0] ftbl_fc_age_fp;
  wire                                    ftbl_fc_age_hold;
  wire                                    ftbl_fc_age_dir;
  wire [                    EL_AUX_W-1:0] ftbl_fc_age_aux;
  wire                                    fc_ftbl_hold_valid;
  wire                                    fc_ftbl_hold_ready;
  wire [                   EL_SLOT_W-1:0] fc_ftbl_hold_slot;
  wire                                    fc_ftbl_hold_dir;
  wire [                    EL_AUX_W-1:0] fc_ftbl_hold_aux;

  // tracking outputs
  wire                                    tcp_pbuf_valid;
  wire                                    tcp_pbuf_ready;
  wire [                 EL_PKT_ID_W-1:0] tcp_pbuf_pkt;
  wire [                   EL_FLOW_W-1:0] tcp_pbuf_flow;
  wire                                    tcp_pbuf_tracked;
  wire                                    tcp_pbuf_vd_valid;
  wire [                EL_VERDICT_W-1:0] tcp_pbuf_verdict;
  wire                                    tcp_pbuf_end;
  wire                                    tcp_pbuf_dir;
  wire [                   EL_RETX_W-1:0] tcp_pbuf_retx;
  wire                                    tcp_pbuf_evasion;
  wire                                    tcp_disp_valid;
  wire                                    tcp_disp_ready;
  wire [                    EL_RNG_W-1:0] tcp_disp_rng;
  wire                                    tcp_rsm_valid;
  wire                                    tcp_rsm_ready;
  wire [                   EL_RSOP_W-1:0] tcp_rsm_op;
  wire [                    EL_PKT_W-1:0] tcp_rsm_pkt;
  wire [                   EL_FLOW_W-1:0] tcp_rsm_flow;
  wire [                   EL_SLOT_W-1:0] tcp_rsm_slot;
  wire [                            31:0] tcp_rsm_seq;
  wire                                    tcp_rsm_holds_queued;
  wire                                    rsm_hold_waiting;

  // reassembly and the packet buffer
  wire                                    rsm_pbuf_rd_valid;
  wire                                    rsm_pbuf_rd_ready;
  wire [                   EL_CELL_W-1:0] rsm_pbuf_rd_cell;
  wire                                    rsm_pbuf_rd_word;
  wire [                EL_PRD_TAG_W-1:0] rsm_pbuf_rd_tag;
  wire                                    pbuf_rsm_rd_valid;
  wire [                   EL_WORD_W-1:0] pbuf_rsm_rd_data;
  wire [                   EL_CELL_W-1:0] pbuf_rsm_rd_next;
  wire [                EL_PRD_TAG_W-1:0] pbuf_rsm_rd_tag;
  wire                                    rsm_pbuf_wr_valid;
  wire                                    rsm_pbuf_wr_ready;
  wire [                   EL_WORD_W-1:0] rsm_pbuf_wr_data;
  wire [                  EL_BYTES_W-1:0] rsm_pbuf_wr_bytes;
  wire                                    rsm_pbuf_wr_last;
  wire [                   EL_PORT_W-1:0] rsm_pbuf_wr_port;
  wire                                    pbuf_rsm_id_valid;
  wire [                 EL_PKT_ID_W-1:0] pbuf_rsm_id;
  wire                                    rsm_pbuf_vd_valid;
  wire                                    rsm_pbuf_vd_ready;
  wire [                 EL_PKT_ID_W-1:0] rsm_pbuf_vd_pkt;
  wire                                    rsm_pbuf_vd_kept;

  // scan path
  wire                                    dfa_pbuf_rd_valid;
  wire                                    dfa_pbuf_rd_ready;
  wire [                   EL_CELL_W-1:0] dfa_pbuf_rd_cell;
  wire                                    dfa_pbuf_rd_word;
  wire [                EL_PRD_TAG_W-1:0] dfa_pbuf_rd_tag;
  wire                                    pbuf_dfa_rd_valid;
  wire [                   EL_WORD_W-1:0] pbuf_dfa_rd_data;
  wire [                   EL_CELL_W-1:0] pbuf_dfa_rd_next;
  wire [                EL_PRD_TAG_W-1:0] pbuf_dfa_rd_tag;
  wire [                  EL_ENGINES-1:0] disp_dfa_valid;
  wire [                  EL_ENGINES-1:0] disp_dfa_ready;
  wire [         EL_ENGINES*EL_JOB_W-1:0] disp_dfa_job;
  wire                                    dfa_disp_valid;
  wire                                    dfa_disp_ready;
  wire [                    EL_END_W-1:0] dfa_disp_end;
  wire                                    dfa_act_valid;
  wire                                    dfa_act_ready;
  wire [                  EL_MATCH_W-1:0] dfa_act_match;
  wire                                    disp_act_valid;
  wire                                    disp_act_ready;
  wire [                   EL_DONE_W-1:0] disp_act_done;
  wire                                    act_pbuf_valid;
  wire                                    act_pbuf_ready;
  wire [                 EL_PKT_ID_W-1:0] act_pbuf_pkt;
  wire [                EL_VERDICT_W-1:0] act_pbuf_verdict;

  // events
  wire                                    act_evq_valid;
  wire                                    act_evq_ready;
  wire [                  EL_EVENT_W-1:0] act_evq_event;
  wire                                    tcp_evq_valid;
  wire                                    tcp_evq_ready;
  wire [                  EL_EVENT_W-1:0] tcp_evq_event;
  wire                                    ftbl_evq_valid;
  wire                                    ftbl_evq_ready;
  wire [                  EL_EVENT_W-1:0] ftbl_evq_event;
  wire                                    rsm_evq_valid;
  wire                                    rsm_evq_ready;
  wire [                  EL_EVENT_W-1:0] rsm_evq_event;
  wire                                    csr_evq_valid;
  wire                                    csr_evq_ready;
  wire [                  EL_EVENT_W-1:0] csr_evq_event;

  // rule load
  wire                                    csr_dfa_rld_valid;
  wire                                    csr_dfa_rld_ready;
  wire                                    csr_dfa_rld_target;
  wire [                    EL_GEN_W-1:0] csr_dfa_rld_gen;
  wire [                EL_DFA_IDX_W-1:0] csr_dfa_rld_dfa;
  wire [              EL_RULE_ADDR_W-1:0] csr_dfa_rld_addr;
  wire [                   EL_WORD_W-1:0] csr_dfa_rld_data;
  wire                                    csr_act_ald_valid;
  wire                                    csr_act_ald_ready;
  wire [                    EL_GEN_W-1:0] csr_act_ald_gen;
  wire [                             5:0] csr_act_ald_addr;
  wire [                   EL_WORD_W-1:0] csr_act_ald_data;

  // configuration
  wire                                    cfg_ingress_open;
  wire                                    top_quiesce;
  wire                                    cfg_parse_err_fwd;
  wire                                    cfg_table_full_drop;
  wire [                             1:0] cfg_untracked;
  wire                                    cfg_hold_drop;
  wire                                    cfg_evasion_fwd;
  wire [                   EL_SEED_W-1:0] cfg_hash_seed;
  wire [                            31:0] cfg_hold_window;
  wire [                   EL_TIME_W-1:0] cfg_hold_timeout;
  wire [                   EL_TIME_W-1:0] cfg_idle_timeout;
  wire [                            15:0] cfg_sweep_rate;
  wire [               EL_AXI_ADDR_W-1:0] cfg_sig_base;
  wire [               EL_AXI_ADDR_W-1:0] cfg_slot_base;
  wire [               EL_AXI_ADDR_W-1:0] cfg_list_base;
  wire [               EL_AXI_ADDR_W-1:0] cfg_block_base;
  wire [               EL_AXI_ADDR_W-1:0] cfg_stack_base;
  wire [                  EL_BLOCK_W-1:0] cfg_blocks;
  wire [               EL_AXI_ADDR_W-1:0] cfg_ring_base;
  wire [                             4:0] cfg_ring_size_log2;
  wire [                            19:0] cfg_ring_tail;
  wire [                            19:0] cfg_irq_threshold;
  wire [                            15:0] cfg_irq_holdoff;
  wire                                    csr_tick;
  wire [                   EL_TIME_W-1:0] csr_now;
  wire                                    csr_init_start;
  wire                                    ftbl_init_done;
  wire                                    rsm_init_done;
  wire [                            19:0] evq_ring_head;
  wire                                    evq_irq_set;

  // rule generations
  wire [                    EL_GEN_W-1:0] csr_cur_gen;
  wire [                             5:0] csr_gen_ndfa;
  wire [                             1:0] csr_gen_drain;
  wire [                             1:0] csr_gen_live;
  wire [                             1:0] disp_gen_busy;
  wire                                    tcp_gen_inc_valid;
  wire [                    EL_GEN_W-1:0] tcp_gen_inc_gen;
  wire                                    tcp_gen_dec_valid;
  wire [                    EL_GEN_W-1:0] tcp_gen_dec_gen;
  wire [                             1:0] tcp_gen_queued;
  wire                                    ftbl_gen_dec_valid;
  wire [                    EL_GEN_W-1:0] ftbl_gen_dec_gen;

  // handle fills, for the block state of el_act and el_pbuf
  wire                                    fc_fill_valid;
  wire [                   EL_FLOW_W-1:0] fc_fill_flow;

  // counters and idle
  wire [                             5:0] prs_cnt_inc;
  wire [                    EL_LEN_W-1:0] prs_cnt_bytes;
  wire [                             5:0] pbuf_cnt_inc;
  wire [                    EL_LEN_W-1:0] pbuf_cnt_bytes;
  wire [                             2:0] fc_cnt_inc;
  wire [                             4:0] ftbl_cnt_inc;
  wire [                             6:0] tcp_cnt_inc;
  wire [                             2:0] rsm_cnt_inc;
  wire [                             3:0] act_cnt_inc;
  wire [                             1:0] evq_cnt_inc;
  wire [                             4:0] dfa_cnt_bytes;
  wire [                  EL_CNT_N*2-1:0] top_cnt_add;
  wire [                             9:0] top_unit_idle;
  wire                                    prs_idle;
  wire                                    fkey_idle;
  wire                                    pbuf_idle;
  wire                                    fc_idle;
  wire                                    ftbl_idle;
  wire                                    tcp_idle;
  wire                                    rsm_idle;
  wire                                    disp_idle;
  wire                                    dfa_idle;
  wire                                    act_idle;
  wire                                    evq_idle;

  // DRAM clients
  wire [              EL_AXI_CLIENTS-1:0] axi_awvalid;
  wire [              EL_AXI_CLIENTS-1:0] axi_awready;
  wire [ EL_AXI_CLIENTS*EL_AXI_FT_TAG_W-1:0] axi_awtag;
  wire [EL_AXI_CLIENTS*EL_AXI_ADDR_W-1:0] axi_awaddr;
  wire [ EL_AXI_CLIENTS*EL_AXI_LEN_W-1:0] axi_awlen;
  wire [              EL_AXI_CLIENTS-1:0] axi_wvalid;
  wire [              EL_AXI_CLIENTS-1:0] axi_wready;
  wire [EL_AXI_CLIENTS*EL_AXI_DATA_W-1:0] axi_wdata;
  wire [EL_AXI_CLIENTS*EL_AXI_STRB_W-1:0] axi_wstrb;
  wire [              EL_AXI_CLIENTS-1:0] axi_wlast;
  wire [              EL_AXI_CLIENTS-1:0] axi_bvalid;
  wire [              EL_AXI_CLIENTS-1:0] axi_bready;
  wire [ EL_AXI_CLIENTS*EL_AXI_FT_TAG_W-1:0] axi_btag;
  wire [            EL_AXI_CLIENTS*2-1:0] axi_bresp;
  wire [              EL_AXI_CLIENTS-1:0] axi_arvalid;
  wire [              EL_AXI_CLIENTS-1:0] axi_arready;
  wire [ EL_AXI_CLIENTS*EL_AXI_FT_TAG_W-1:0] axi_artag;
  wire [EL_AXI_CLIENTS*EL_AXI_ADDR_W-1:0] axi_araddr;
  wire [ EL_AXI_CLIENTS*EL_AXI_LEN_W-1:0] axi_arlen;
  wire [              EL_AXI_CLIENTS-1:0] axi_rvalid;
  wire [              EL_AXI_CLIENTS-1:0] axi_rready;
  wire [ EL_AXI_CLIENTS*EL_AXI_FT_TAG_W-1:0] axi_rtag;
  wire [EL_AXI_CLIENTS*EL_AXI_DATA_W-1:0] axi_rdata;
  wire [            EL_AXI_CLIENTS*2-1:0] axi_rresp;
  wire [              EL_AXI_CLIENTS-1:0] axi_rlast;
  wire                                    axi_err_valid;
  wire [             EL_AXI_CLIENT_W-1:0] axi_err_client;
  wire                                    axi_err_write;

  // ==========================================================================
  // Parser
  // ==========================================================================
  el_prs u_prs (
      .clk              (clk),
      .rst_n            (top_rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (prs_s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tkeep     (s_axis_tkeep),
      .s_axis_tlast     (s_axis_tlast),
      .s_axis_tuser     (s_axis_tuser),
      .pbuf_valid       (prs_pbuf_valid),
      .pbuf_ready       (prs_pbuf_ready),
      .pbuf_data        (prs_pbuf_data),
      .pbuf_keep        (prs_pbuf_keep),
      .pbuf_last        (prs_pbuf_last),
      .pbuf_port        (prs_pbuf_port),
      .pbuf_id_valid    (pbuf_prs_id_valid),
      .pbuf_id          (pbuf_prs_id),
      .pbuf_vd_valid    (prs_pbuf_vd_valid),
      .pbuf_vd_ready    (prs_pbuf_vd_ready),
      .pbuf_vd_pkt      (prs_pbuf_vd_pkt),
      .pbuf_vd_verdict  (prs_pbuf_vd_verdict),
      .fkey_valid       (prs_fkey_valid),
      .fkey_ready       (prs_fkey_ready),
      .fkey_desc        (prs_fkey_desc),
      .cfg_ingress_open (cfg_ingress_open),
      .cfg_parse_err_fwd(cfg_parse_err_fwd),
      .cnt_inc          (prs_cnt_inc),
      .cnt_bytes        (prs_cnt_bytes),
      .idle             (prs_idle)
  );

  // ==========================================================================
  // Flow key
  // ==========================================================================
  el_fkey #(
      .FLOWS_LOG2(FLOWS_LOG2)
  ) u_fkey (
      .clk          (clk),
      .rst_n        (top_rst_n),
      .prs_valid    (prs_fkey_valid),
      .prs_ready    (prs_fkey_ready),
      .prs_desc     (prs_fkey_desc),
      .fc_valid     (fkey_fc_valid),
      .fc_ready     (fkey_fc_ready),
      .fc_pkt       (fkey_fc_pkt),
      .fc_key       (fkey_fc_key),
      .fc_bucket1   (fkey_fc_bucket1),
      .fc_bucket2   (fkey_fc_bucket2),
      .fc_fp        (fkey_fc_fp),
      .cfg_hash_seed(cfg_hash_seed),
      .idle         (fkey_idle)
  );

  // ==========================================================================
  // Flow-context cache
  // ==========================================================================
  el_fcache u_fcache (
      .clk              (clk),
      .rst_n            (top_rst_n),
      .fkey_valid       (fkey_fc_valid),
      .fkey_ready       (fkey_fc_ready),
      .fkey_pkt         (fkey_fc_pkt),
      .fkey_key         (fkey_fc_key),
      .fkey_bucket1     (fkey_fc_bucket1),
      .fkey_bucket2     (fkey_fc_bucket2),
      .fkey_fp          (fkey_fc_fp),
      .rsm_valid        (rsm_fc_valid),
      .rsm_ready        (rsm_fc_ready),
      .rsm_pkt          (rsm_fc_pkt),
      .rsm_flow         (rsm_fc_flow),
      .tcp_valid        (fc_tcp_valid),
      .tcp_ready        (fc_tcp_ready),
      .tcp_pkt          (fc_tcp_pkt),
      .tcp_flow         (fc_tcp_flow),
      .tcp_ctx          (fc_tcp_ctx),
      .tcp_status       (fc_tcp_status),
      .tcp_rsm_valid    (fc_tcp_rsm_valid),
      .tcp_rsm_ready    (fc_tcp_rsm_ready),
      .tcp_rsm_pkt      (fc_tcp_rsm_pkt),
      .tcp_rsm_flow     (fc_tcp_rsm_flow),
      .tcp_rsm_ctx      (fc_tcp_rsm_ctx),
      .tcp_ctx_valid    (tcp_fc_ctx_valid),
      .tcp_ctx_ready    (tcp_fc_ctx_ready),
      .tcp_ctx_flow     (tcp_fc_ctx_flow),
      .tcp_ctx_mask     (tcp_fc_ctx_mask),
      .tcp_ctx_data     (tcp_fc_ctx_data),
      .disp_ctx_valid   (disp_fc_ctx_valid),
      .disp_ctx_ready   (disp_fc_ctx_ready),
      .disp_ctx_write   (disp_fc_ctx_write),
      .disp_ctx_flow    (disp_fc_ctx_flow),
      .disp_ctx_mask    (disp_fc_ctx_mask),
      .disp_ctx_data    (disp_fc_ctx_data),
      .disp_ctx_rvalid  (fc_disp_ctx_rvalid),
      .disp_ctx_rdata   (fc_disp_ctx_rdata),
      .act_ctx_valid    (act_fc_ctx_valid),
      .act_ctx_ready    (act_fc_ctx_ready),
      .act_ctx_record   (1'b1),
      .act_ctx_flow     (act_fc_ctx_flow),
      .act_ctx_epoch    (act_fc_ctx_epoch),
      .act_ctx_mask     (act_fc_ctx_mask),
      .act_ctx_data     (act_fc_ctx_data),
      .tcp_op_valid     (tcp_fc_op_valid),
      .tcp_op_ready     (tcp_fc_op_ready),
      .tcp_op           (tcp_fc_op),
      .tcp_op_flow      (tcp_fc_op_flow),
      .disp_op_valid    (disp_fc_op_valid),
      .disp_op_ready    (disp_fc_op_ready),
      .disp_op          (disp_fc_op),
      .disp_op_flow     (disp_fc_op_flow),
      .rsm_op_valid     (rsm_fc_op_valid),
      .rsm_op_ready     (rsm_fc_op_ready),
      .rsm_op           (rsm_fc_op),
      .rsm_op_flow      (rsm_fc_op_flow),
      .pbuf_unpin_valid (pbuf_fc_unpin_valid),
      .pbuf_unpin_ready (pbuf_fc_unpin_ready),
      .pbuf_unpin_flow  (pbuf_fc_unpin_flow),
      .ftbl_req_valid   (fc_ftbl_req_valid),
      .ftbl_req_ready   (fc_ftbl_req_ready),
      .ftbl_req_kind    (fc_ftbl_req_kind),
      .ftbl_req_tag     (fc_ftbl_req_tag),
      .ftbl_req_key     (fc_ftbl_req_key),
      .ftbl_req_bucket1 (fc_ftbl_req_bucket1),
      .ftbl_req_bucket2 (fc_ftbl_req_bucket2),
      .ftbl_req_fp      (fc_ftbl_req_fp),
      .ftbl_req_create  (fc_ftbl_req_create),
      .ftbl_req_slot    (fc_ftbl_req_slot),
      .ftbl_req_ctx     (fc_ftbl_req_ctx),
      .ftbl_rsp_valid   (ftbl_fc_rsp_valid),
      .ftbl_rsp_ready   (ftbl_fc_rsp_ready),
      .ftbl_rsp_kind    (ftbl_fc_rsp_kind),
      .ftbl_rsp_tag     (ftbl_fc_rsp_tag),
      .ftbl_rsp_status  (ftbl_fc_rsp_status),
      .ftbl_rsp_slot    (ftbl_fc_rsp_slot),
      .ftbl_rsp_ctx     (ftbl_fc_rsp_ctx),
      .ftbl_probe_valid (ftbl_fc_probe_valid),
      .ftbl_probe_ready (ftbl_fc_probe_ready),
      .ftbl_probe_fp    (ftbl_fc_probe_fp),
      .ftbl_probe_slot  (ftbl_fc_probe_slot),
      .ftbl_probe_rvalid(fc_ftbl_probe_rvalid),
      .ftbl_probe_hit   (fc_ftbl_probe_hit),
      .ftbl_age_valid   (ftbl_fc_age_valid),
      .ftbl_age_ready   (ftbl_fc_age_ready),
      .ftbl_age_key     (ftbl_fc_age_key),
      .ftbl_age_bucket1 (ftbl_fc_age_bucket1),
      .ftbl_age_bucket2 (ftbl_fc_age_bucket2),
      .ftbl_age_fp      (ftbl_fc_age_fp),
      .ftbl_age_hold    (ftbl_fc_age_hold),
      .ftbl_age_dir     (ftbl_fc_age_dir),
      .ftbl_age_aux     (ftbl_fc_age_aux),
      .ftbl_hold_valid  (fc_ftbl_hold_valid),
      .ftbl_hold_ready  (fc_ftbl_hold_ready),
      .ftbl_hold_slot   (fc_ftbl_hold_slot),
      .ftbl_hold_dir    (fc_ftbl_hold_dir),
      .ftbl_hold_aux    (fc_ftbl_hold_aux),
      .rsm_hold_waiting (rsm_hold_waiting),
      .tcp_holds_queued (tcp_rsm_holds_queued),
      .cfg_hold_timeout (cfg_hold_timeout),
      .cfg_idle_timeout (cfg_idle_timeout),
      .cfg_sweep_rate   (cfg_sweep_rate),
      .quiesce          (top_quiesce),
      .tick             (csr_tick),
      .now              (csr_now),
      .install_valid    (fc_fill_valid),
      .install_flow     (fc_fill_flow),
      .cnt_inc          (fc_cnt_inc),
      .idle             (fc_idle)
  );

  // ==========================================================================
  // DRAM flow table
  // ==========================================================================
  el_ftbl #(
      .FLOWS_LOG2(FLOWS_LOG2)
  ) u_ftbl (
      .clk             (clk),
      .rst_n           (top_rst_n),
      .fc_req_valid    (fc_ftbl_req_valid),
      .fc_req_ready    (fc_ftbl_req_ready),
      .fc_req_kind     (fc_ftbl_req_kind),
      .fc_req_tag      (fc_ftbl_req_tag),
      .fc_req_key      (fc_ftbl_req_key),
      .fc_req_bucket1  (fc_ftbl_req_bucket1),
      .fc_req_bucket2  (fc_ftbl_req_bucket2),
      .fc_req_fp       (fc_ftbl_req_fp),
      .fc_req_create   (fc_ftbl_req_create),
      .fc_req_slot     (fc_ftbl_req_slot),
      .fc_req_ctx      (fc_ftbl_req_ctx),
      .fc_rsp_valid    (ftbl_fc_rsp_valid),
      .fc_rsp_ready    (ftbl_fc_rsp_ready),
      .fc_rsp_kind     (ftbl_fc_rsp_kind),
      .fc_rsp_tag      (ftbl_fc_rsp_tag),
      .fc_rsp_status   (ftbl_fc_rsp_status),
      .fc_rsp_slot     (ftbl_fc_rsp_slot),
      .fc_rsp_ctx      (ftbl_fc_rsp_ctx),
      .fc_probe_valid  (ftbl_fc_probe_valid),
      .fc_probe_ready  (ftbl_fc_probe_ready),
      .fc_probe_fp     (ftbl_fc_probe_fp),
      .fc_probe_slot   (ftbl_fc_probe_slot),
      .fc_probe_rvalid (fc_ftbl_probe_rvalid),
      .fc_probe_hit    (fc_ftbl_probe_hit),
      .fc_age_valid    (ftbl_fc_age_valid),
      .fc_age_ready    (ftbl_fc_age_ready),
      .fc_age_key      (ftbl_fc_age_key),
      .fc_age_bucket1  (ftbl_fc_age_bucket1),
      .fc_age_bucket2  (ftbl_fc_age_bucket2),
      .fc_age_fp       (ftbl_fc_age_fp),
      .fc_age_hold     (ftbl_fc_age_hold),
      .fc_age_dir      (ftbl_fc_age_dir),
      .fc_age_aux      (ftbl_fc_age_aux),
      .fc_hold_valid   (fc_ftbl_hold_valid),
      .fc_hold_ready   (fc_ftbl_hold_ready),
      .fc_hold_slot    (fc_ftbl_hold_slot),
      .fc_hold_dir     (fc_ftbl_hold_dir),
      .fc_hold_aux     (fc_ftbl_hold_aux),
      .axi_awvalid     (axi_awvalid[EL_AXI_CLIENT_FTBL]),
      .axi_awready     (axi_awready[EL_AXI_CLIENT_FTBL]),
      .axi_awtag       (axi_awtag[EL_AXI_CLIENT_FTBL*EL_AXI_FT_TAG_W+:EL_AXI_FT_TAG_W]),
      .axi_awaddr      (axi_awaddr[EL_AXI_CLIENT_FTBL*EL_AXI_ADDR_W+:EL_AXI_ADDR_W]),
      .axi_awlen       (axi_awlen[EL_AXI_CLIENT_FTBL*EL_AXI_LEN_W+:EL_AXI_LEN_W]),
      .axi_wvalid      (axi_wvalid[EL_AXI_CLIENT_FTBL]),
      .axi_wready      (axi_wready[EL_AXI_CLIENT_FTBL]),
      .axi_wdata       (axi_wdata[EL_AXI_CLIENT_FTBL*EL_AXI_DATA_W+:EL_AXI_DATA_W]),
      .axi_wstrb       (axi_wstrb[EL_AXI_CLIENT_FTBL*EL_AXI_STRB_W+:EL_AXI_STRB_W]),
      .axi_wlast       (axi_wlast[EL_AXI_CLIENT_FTBL]),
      .axi_bvalid      (axi_bvalid[EL_AXI_CLIENT_FTBL]),
      .axi_bready      (axi_bready[EL_AXI_CLIENT_FTBL]),
      .axi_btag        (axi_btag[EL_AXI_CLIENT_FTBL*EL_AXI_FT_TAG_W+:EL_AXI_FT_TAG_W]),
      .axi_bresp       (axi_bresp[EL_AXI_CLIENT_FTBL*2+:2]),
      .axi_arvalid     (axi_arvalid[EL_AXI_CLIENT_FTBL]),
      .axi_arready     (axi_arready[EL_AXI_CLIENT_FTBL]),
      .axi_artag       (axi_artag[EL_AXI_CLIENT_FTBL*EL_AXI_FT_TAG_W+:EL_AXI_FT_TAG_W]),
      .axi_araddr      (axi_araddr[EL_AXI_CLIENT_FTBL*EL_AXI_ADDR_W+:EL_AXI_ADDR_W]),
      .axi_arlen       (axi_arlen[EL_AXI_CLIENT_FTBL*EL_AXI_LEN_W+:EL_AXI_LEN_W]),
      .axi_rvalid      (axi_rvalid[EL_AXI_CLIENT_FTBL]),
      .axi_rready      (axi_rready[EL_AXI_CLIENT_FTBL]),
      .axi_rtag        (axi_rtag[EL_AXI_CLIENT_FTBL*EL_AXI_FT_TAG_W+:EL_AXI_FT_TAG_W]),
      .axi_rdata       (axi_rdata[EL_AXI_CLIENT_FTBL*EL_AXI_DATA_W+:EL_AXI_DATA_W]),
      .axi_rresp       (axi_rresp[EL_AXI_CLIENT_FTBL*2+:2]),
      .axi_rlast       (axi_rlast[EL_AXI_CLIENT_FTBL]),
      .evq_valid       (ftbl_evq_valid),
      .evq_ready       (ftbl_evq_ready),
      .evq_event       (ftbl_evq_event),
      .cfg_sig_base    (cfg_sig_base),
      .cfg_slot_base   (cfg_slot_base),
      .cfg_untracked   (cfg_untracked),
      .cfg_idle_timeout(cfg_idle_timeout),
      .cfg_sweep_rate  (cfg_sweep_rate),
      .quiesce         (top_quiesce),
      .tick            (csr_tick),
      .now             (csr_now),
      .init_start      (csr_init_start),
      .init_done       (ftbl_init_done),
      .gen_dec_valid   (ftbl_gen_dec_valid),
      .gen_dec_gen     (ftbl_gen_dec_gen),
      .cnt_inc         (ftbl_cnt_inc),
      .idle            (ftbl_idle)
  );

  // ==========================================================================
  // TCP tracking
  // ==========================================================================
  el_tcp u_tcp (
      .clk                (clk),
      .rst_n              (top_rst_n),
      .fc_valid           (fc_tcp_valid),
      .fc_ready           (fc_tcp_ready),
      .fc_pkt             (fc_tcp_pkt),
      .fc_flow            (fc_tcp_flow),
      .fc_ctx             (fc_tcp_ctx),
      .fc_status          (fc_tcp_status),
      .fc_rsm_valid       (fc_tcp_rsm_valid),
      .fc_rsm_ready       (fc_tcp_rsm_ready),
      .fc_rsm_pkt         (fc_tcp_rsm_pkt),
      .fc_rsm_flow        (fc_tcp_rsm_flow),
      .fc_rsm_ctx         (fc_tcp_rsm_ctx),
      .fc_ctx_valid       (tcp_fc_ctx_valid),
      .fc_ctx_ready       (tcp_fc_ctx_ready),
      .fc_ctx_flow        (tcp_fc_ctx_flow),
      .fc_ctx_mask        (tcp_fc_ctx_mask),
      .fc_ctx_data        (tcp_fc_ctx_data),
      .fc_op_valid        (tcp_fc_op_valid),
      .fc_op_ready        (tcp_fc_op_ready),
      .fc_op              (tcp_fc_op),
      .fc_op_flow         (tcp_fc_op_flow),
      .pbuf_valid         (tcp_pbuf_valid),
      .pbuf_ready         (tcp_pbuf_ready),
      .pbuf_pkt           (tcp_pbuf_pkt),
      .pbuf_flow          (tcp_pbuf_flow),
      .pbuf_tracked       (tcp_pbuf_tracked),
      .pbuf_vd_valid      (tcp_pbuf_vd_valid),
      .pbuf_verdict       (tcp_pbuf_verdict),
      .pbuf_end           (tcp_pbuf_end),
      .pbuf_dir           (tcp_pbuf_dir),
      .pbuf_retx          (tcp_pbuf_retx),
      .pbuf_evasion       (tcp_pbuf_evasion),
      .disp_valid         (tcp_disp_valid),
      .disp_ready         (tcp_disp_ready),
      .disp_rng           (tcp_disp_rng),
      .rsm_valid          (tcp_rsm_valid),
      .rsm_ready          (tcp_rsm_ready),
      .rsm_op             (tcp_rsm_op),
      .rsm_pkt            (tcp_rsm_pkt),
      .rsm_flow           (tcp_rsm_flow),
      .rsm_slot           (tcp_rsm_slot),
      .rsm_seq            (tcp_rsm_seq),
      .rsm_holds_queued   (tcp_rsm_holds_queued),
      .evq_valid          (tcp_evq_valid),
      .evq_ready          (tcp_evq_ready),
      .evq_event          (tcp_evq_event),
      .act_ctx_valid      (act_fc_ctx_valid),
      .act_ctx_ready      (act_fc_ctx_ready),
      .act_ctx_flow       (act_fc_ctx_flow),
      .act_ctx_epoch      (act_fc_ctx_epoch),
      .act_ctx_data       (act_fc_ctx_data),
      .act_verdict_valid  (act_pbuf_valid),
      .act_verdict_ready  (act_pbuf_ready),
      .act_verdict_pkt    (act_pbuf_pkt),
      .cfg_table_full_drop(cfg_table_full_drop),
      .cfg_untracked      (cfg_untracked),
      .cfg_hold_drop      (cfg_hold_drop),
      .cfg_evasion_fwd    (cfg_evasion_fwd),
      .cfg_hold_window    (cfg_hold_window),
      .cfg_hold_timeout   (cfg_hold_timeout),
      .cfg_idle_timeout   (cfg_idle_timeout),
      .now                (csr_now),
      .cur_gen            (csr_cur_gen),
      .gen_inc_valid      (tcp_gen_inc_valid),
      .gen_inc_gen        (tcp_gen_inc_gen),
      .gen_dec_valid      (tcp_gen_dec_valid),
      .gen_dec_gen        (tcp_gen_dec_gen),
      .gen_queued         (tcp_gen_queued),
      .cnt_inc            (tcp_cnt_inc),
      .idle               (tcp_idle)
  );

  // ==========================================================================
  // Reassembly store
  // ==========================================================================
  el_rsm u_rsm (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .tcp_valid     (tcp_rsm_valid),
      .tcp_ready     (tcp_rsm_ready),
      .tcp_op        (tcp_rsm_op),
      .tcp_pkt       (tcp_rsm_pkt),
      .tcp_flow      (tcp_rsm_flow),
      .tcp_slot      (tcp_rsm_slot),
      .tcp_seq       (tcp_rsm_seq),
      .fc_valid      (rsm_fc_valid),
      .fc_ready      (rsm_fc_ready),
      .fc_pkt        (rsm_fc_pkt),
      .fc_flow       (rsm_fc_flow),
      .fc_op_valid   (rsm_fc_op_valid),
      .fc_op_ready   (rsm_fc_op_ready),
      .fc_op         (rsm_fc_op),
      .fc_op_flow    (rsm_fc_op_flow),
      .pbuf_rd_valid (rsm_pbuf_rd_valid),
      .pbuf_rd_ready (rsm_pbuf_rd_ready),
      .pbuf_rd_cell  (rsm_pbuf_rd_cell),
      .pbuf_rd_word  (rsm_pbuf_rd_word),
      .pbuf_rd_tag   (rsm_pbuf_rd_tag),
      .pbuf_rsp_valid(pbuf_rsm_rd_valid),
      .pbuf_rsp_data (pbuf_rsm_rd_data),
      .pbuf_rsp_next (pbuf_rsm_rd_next),
      .pbuf_rsp_tag  (pbuf_rsm_rd_tag),
      .pbuf_wr_valid (rsm_pbuf_wr_valid),
      .pbuf_wr_ready (rsm_pbuf_wr_ready),
      .pbuf_wr_data  (rsm_pbuf_wr_data),
      .pbuf_wr_bytes (rsm_pbuf_wr_bytes),
      .pbuf_wr_last  (rsm_pbuf_wr_last),
      .pbuf_wr_port  (rsm_pbuf_wr_port),
      .pbuf_id_valid (pbuf_rsm_id_valid),
      .pbuf_id       (pbuf_rsm_id),
      .pbuf_vd_valid (rsm_pbuf_vd_valid),
      .pbuf_vd_ready (rsm_pbuf_vd_ready),
      .pbuf_vd_pkt   (rsm_pbuf_vd_pkt),
      .pbuf_vd_kept  (rsm_pbuf_vd_kept),
      .axi_awvalid   (axi_awvalid[EL_AXI_CLIENT_RSM]),
      .axi_awready   (axi_awready[EL_AXI_CLIENT_RSM]),
      .axi_awtag     (axi_awtag[EL_AXI_CLIENT_RSM*EL_AXI_FT_TAG_W+:EL_AXI_TAG_W]),
      .axi_awaddr    (axi_awaddr[EL_AXI_CLIENT_RSM*EL_AXI_ADDR_W+:EL_AXI_ADDR_W]),
      .axi_awlen     (axi_awlen[EL_AXI_CLIENT_RSM*EL_AXI_LEN_W+:EL_AXI_LEN_W]),
      .axi_wvalid    (axi_wvalid[EL_AXI_CLIENT_RSM]),
      .axi_wready    (axi_wready[EL_AXI_CLIENT_RSM]),
      .axi_wdata     (axi_wdata[EL_AXI_CLIENT_RSM*EL_AXI_DATA_W+:EL_AXI_DATA_W]),
      .axi_wlast     (axi_wlast[EL_AXI_CLIENT_RSM]),
      .axi_bvalid    (axi_bvalid[EL_AXI_CLIENT_RSM]),
      .axi_bready    (axi_bready[EL_AXI_CLIENT_RSM]),
      .axi_btag      (axi_btag[EL_AXI_CLIENT_RSM*EL_AXI_FT_TAG_W+:EL_AXI_TAG_W]),
      .axi_bresp     (axi_bresp[EL_AXI_CLIENT_RSM*2+:2]),
      .axi_arvalid   (axi_arvalid[EL_AXI_CLIENT_RSM]),
      .axi_arready   (axi_arready[EL_AXI_CLIENT_RSM]),
      .axi_artag     (axi_artag[EL_AXI_CLIENT_RSM*EL_AXI_FT_TAG_W+:EL_AXI_TAG_W]),
      .axi_araddr    (axi_araddr[EL_AXI_CLIENT_RSM*EL_AXI_ADDR_W+:EL_AXI_ADDR_W]),
      .axi_arlen     (axi_arlen[EL_AXI_CLIENT_RSM*EL_AXI_LEN_W+:EL_AXI_LEN_W]),
      .axi_rvalid    (axi_rvalid[EL_AXI_CLIENT_RSM]),
      .axi_rready    (axi_rready[EL_AXI_CLIENT_RSM]),
      .axi_rtag      (axi_rtag[EL_AXI_CLIENT_RSM*EL_AXI_FT_TAG_W+:EL_AXI_TAG_W]),
      .axi_rdata     (axi_rdata[EL_AXI_CLIENT_RSM*EL_AXI_DATA_W+:EL_AXI_DATA_W]),
      .axi_rresp     (axi_rresp[EL_AXI_CLIENT_RSM*2+:2]),
      .axi_rlast     (axi_rlast[EL_AXI_CLIENT_RSM]),
      .evq_valid     (rsm_evq_valid),
      .evq_ready     (rsm_evq_ready),
      .evq_event     (rsm_evq_event),
      .cfg_list_base (cfg_list_base),
      .cfg_block_base(cfg_block_base),
      .cfg_stack_base(cfg_stack_base),
      .cfg_blocks    (cfg_blocks),
      .init_start    (csr_init_start),
      .init_done     (rsm_init_done),
      .cnt_inc       (rsm_cnt_inc),
      .hold_waiting  (rsm_hold_waiting),
      .idle          (rsm_idle)
  );

  // ==========================================================================
  // Packet buffer
  // ==========================================================================
  el_pbuf u_pbuf (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .prs_valid     (prs_pbuf_valid),
      .prs_ready     (prs_pbuf_ready),
      .prs_data      (prs_pbuf_data),
      .prs_keep      (prs_pbuf_keep),
      .prs_last      (prs_pbuf_last),
      .prs_port      (prs_pbuf_port),
      .prs_id_valid  (pbuf_prs_id_valid),
      .prs_id        (pbuf_prs_id),
      .prs_vd_valid  (prs_pbuf_vd_valid),
      .prs_vd_ready  (prs_pbuf_vd_ready),
      .prs_vd_pkt    (prs_pbuf_vd_pkt),
      .prs_vd_verdict(prs_pbuf_vd_verdict),
      .tcp_valid     (tcp_pbuf_valid),
      .tcp_ready     (tcp_pbuf_ready),
      .tcp_pkt       (tcp_pbuf_pkt),
      .tcp_flow      (tcp_pbuf_flow),
      .tcp_tracked   (tcp_pbuf_tracked),
      .tcp_vd_valid  (tcp_pbuf_vd_valid),
      .tcp_verdict   (tcp_pbuf_verdict),
      .tcp_end       (tcp_pbuf_end),
      .tcp_dir       (tcp_pbuf_dir),
      .tcp_retx      (tcp_pbuf_retx),
      .tcp_evasion   (tcp_pbuf_evasion),
      .act_valid     (act_pbuf_valid),
      .act_ready     (act_pbuf_ready),
      .act_pkt       (act_pbuf_pkt),
      .act_verdict   (act_pbuf_verdict),
      .rsm_rd_valid  (rsm_pbuf_rd_valid),
      .rsm_rd_ready  (rsm_pbuf_rd_ready),
      .rsm_rd_cell   (rsm_pbuf_rd_cell),
      .rsm_rd_word   (rsm_pbuf_rd_word),
      .rsm_rd_tag    (rsm_pbuf_rd_tag),
      .rsm_rsp_valid (pbuf_rsm_rd_valid),
      .rsm_rsp_data  (pbuf_rsm_rd_data),
      .rsm_rsp_next  (pbuf_rsm_rd_next),
      .rsm_rsp_tag   (pbuf_rsm_rd_tag),
      .rsm_wr_valid  (rsm_pbuf_wr_valid),
      .rsm_wr_ready  (rsm_pbuf_wr_ready),
      .rsm_wr_data   (rsm_pbuf_wr_data),
      .rsm_wr_bytes  (rsm_pbuf_wr_bytes),
      .rsm_wr_last   (rsm_pbuf_wr_last),
      .rsm_wr_port   (rsm_pbuf_wr_port),
      .rsm_id_valid  (pbuf_rsm_id_valid),
      .rsm_id        (pbuf_rsm_id),
      .rsm_vd_valid  (rsm_pbuf_vd_valid),
      .rsm_vd_ready  (rsm_pbuf_vd_ready),
      .rsm_vd_pkt    (rsm_pbuf_vd_pkt),
      .rsm_vd_kept   (rsm_pbuf_vd_kept),
      .dfa_rd_valid  (dfa_pbuf_rd_valid),
      .dfa_rd_ready  (dfa_pbuf_rd_ready),
      .dfa_rd_cell   (dfa_pbuf_rd_cell),
      .dfa_rd_word   (dfa_pbuf_rd_word),
      .dfa_rd_tag    (dfa_pbuf_rd_tag),
      .dfa_rsp_valid (pbuf_dfa_rd_valid),
      .dfa_rsp_data  (pbuf_dfa_rd_data),
      .dfa_rsp_next  (pbuf_dfa_rd_next),
      .dfa_rsp_tag   (pbuf_dfa_rd_tag),
      .fill_valid    (fc_fill_valid),
      .fill_flow     (fc_fill_flow),
      .fc_unpin_valid(pbuf_fc_unpin_valid),
      .fc_unpin_ready(pbuf_fc_unpin_ready),
      .fc_unpin_flow (pbuf_fc_unpin_flow),
      .m_axis_tvalid (pbuf_m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .cnt_inc       (pbuf_cnt_inc),
      .cnt_bytes     (pbuf_cnt_bytes),
      .idle          (pbuf_idle)
  );

  // ==========================================================================
  // Dispatcher
  // ==========================================================================
  el_disp u_disp (
      .clk          (clk),
      .rst_n        (top_rst_n),
      .tcp_valid    (tcp_disp_valid),
      .tcp_ready    (tcp_disp_ready),
      .tcp_rng      (tcp_disp_rng),
      .fc_ctx_valid (disp_fc_ctx_valid),
      .fc_ctx_ready (disp_fc_ctx_ready),
      .fc_ctx_write (disp_fc_ctx_write),
      .fc_ctx_flow  (disp_fc_ctx_flow),
      .fc_ctx_mask  (disp_fc_ctx_mask),
      .fc_ctx_data  (disp_fc_ctx_data),
      .fc_ctx_rvalid(fc_disp_ctx_rvalid),
      .fc_ctx_rdata (fc_disp_ctx_rdata),
      .fc_op_valid  (disp_fc_op_valid),
      .fc_op_ready  (disp_fc_op_ready),
      .fc_op        (disp_fc_op),
      .fc_op_flow   (disp_fc_op_flow),
      .dfa_valid    (disp_dfa_valid),
      .dfa_ready    (disp_dfa_ready),
      .dfa_job      (disp_dfa_job),
      .dfa_end_valid(dfa_disp_valid),
      .dfa_end_ready(dfa_disp_ready),
      .dfa_end      (dfa_disp_end),
      .act_valid    (disp_act_valid),
      .act_ready    (disp_act_ready),
      .act_done     (disp_act_done),
      .gen_ndfa     (csr_gen_ndfa),
      .gen_drain    (csr_gen_drain),
      .gen_live     (csr_gen_live),
      .gen_busy     (disp_gen_busy),
      .idle         (disp_idle)
  );

  // ==========================================================================
  // Delta-DFA engines and rule memory
  // ==========================================================================
  el_dfa #(
      .ENGINES (EL_ENGINES),
      .CONTEXTS(EL_CONTEXTS),
      .BANKS   (EL_RULE_BANKS)
  ) u_dfa (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .job_valid     (disp_dfa_valid),
      .job_ready     (disp_dfa_ready),
      .job           (disp_dfa_job),
      .end_valid     (dfa_disp_valid),
      .end_ready     (dfa_disp_ready),
      .end_rec       (dfa_disp_end),
      .match_valid   (dfa_act_valid),
      .match_ready   (dfa_act_ready),
      .match         (dfa_act_match),
      .pbuf_rd_valid (dfa_pbuf_rd_valid),
      .pbuf_rd_ready (dfa_pbuf_rd_ready),
      .pbuf_rd_cell  (dfa_pbuf_rd_cell),
      .pbuf_rd_word  (dfa_pbuf_rd_word),
      .pbuf_rd_tag   (dfa_pbuf_rd_tag),
      .pbuf_rsp_valid(pbuf_dfa_rd_valid),
      .pbuf_rsp_data (pbuf_dfa_rd_data),
      .pbuf_rsp_next (pbuf_dfa_rd_next),
      .pbuf_rsp_tag  (pbuf_dfa_rd_tag),
      .rld_valid     (csr_dfa_rld_valid),
      .rld_ready     (csr_dfa_rld_ready),
      .rld_target    (csr_dfa_rld_target),
      .rld_gen       (csr_dfa_rld_gen),
      .rld_dfa       (csr_dfa_rld_dfa),
      .rld_addr      (csr_dfa_rld_addr),
      .rld_data      (csr_dfa_rld_data),
      .cnt_bytes     (dfa_cnt_bytes),
      .idle          (dfa_idle)
  );

  // ==========================================================================
  // Actions and verdicts
  // ==========================================================================
  el_act u_act (
      .clk         (clk),
      .rst_n       (top_rst_n),
      .dfa_valid   (dfa_act_valid),
      .dfa_ready   (dfa_act_ready),
      .dfa_match   (dfa_act_match),
      .disp_valid  (disp_act_valid),
      .disp_ready  (disp_act_ready),
      .disp_done   (disp_act_done),
      .pbuf_valid  (act_pbuf_valid),
      .pbuf_ready  (act_pbuf_ready),
      .pbuf_pkt    (act_pbuf_pkt),
      .pbuf_verdict(act_pbuf_verdict),
      .fc_ctx_valid(act_fc_ctx_valid),
      .fc_ctx_ready(act_fc_ctx_ready),
      .fc_ctx_flow (act_fc_ctx_flow),
      .fc_ctx_epoch(act_fc_ctx_epoch),
      .fc_ctx_mask (act_fc_ctx_mask),
      .fc_ctx_data (act_fc_ctx_data),
      .evq_valid   (act_evq_valid),
      .evq_ready   (act_evq_ready),
      .evq_event   (act_evq_event),
      .fill_valid  (fc_fill_valid),
      .fill_flow   (fc_fill_flow),
      .ald_valid   (csr_act_ald_valid),
      .ald_ready   (csr_act_ald_ready),
      .ald_gen     (csr_act_ald_gen),
      .ald_addr    (csr_act_ald_addr),
      .ald_data    (csr_act_ald_data),
      .cnt_inc     (act_cnt_inc),
      .idle        (act_idle)
  );

  // ==========================================================================
  // Event ring
  // ==========================================================================
  el_evq u_evq (
      .clk               (clk),
      .rst_n             (top_rst_n),
      .act_valid         (act_evq_valid),
      .act_ready         (act_evq_ready),
      .act_event         (act_evq_event),
      .tcp_valid         (tcp_evq_valid),
      .tcp_ready         (tcp_evq_ready),
      .tcp_event         (tcp_evq_event),
      .ftbl_valid        (ftbl_evq_valid),
      .ftbl_ready        (ftbl_evq_ready),
      .ftbl_event        (ftbl_evq_event),
      .rsm_valid         (rsm_evq_valid),
      .rsm_ready         (rsm_evq_ready),
      .rsm_event         (rsm_evq_event),
      .csr_valid         (csr_evq_valid),
      .csr_ready         (csr_evq_ready),
      .csr_event         (csr_evq_event),
      .axi_awvalid       (axi_awvalid[EL_AXI_CLIENT_EVQ]),
      .axi_awready       (axi_awready[EL_AXI_CLIENT_EVQ]),
      .axi_awtag         (axi_awtag[EL_AXI_CLIENT_EVQ*EL_AXI_FT_TAG_W+:EL_AXI_TAG_W]),
      .axi_awaddr        (axi_awaddr[EL_AXI_CLIENT_EVQ*EL_AXI_ADDR_W+:EL_AXI_ADDR_W]),
      .axi_awlen         (axi_awlen[EL_AXI_CLIENT_EVQ*EL_AXI_LEN_W+:EL_AXI_LEN_W]),
      .axi_wvalid        (axi_wvalid[EL_AXI_CLIENT_EVQ]),
      .axi_wready        (axi_wready[EL_AXI_CLIENT_EVQ]),
      .axi_wdata         (axi_wdata[EL_AXI_CLIENT_EVQ*EL_AXI_DATA_W+:EL_AXI_DATA_W]),
      .axi_wlast         (axi_wlast[EL_AXI_CLIENT_EVQ]),
      .axi_bvalid        (axi_bvalid[EL_AXI_CLIENT_EVQ]),
      .axi_bready        (axi_bready[EL_AXI_CLIENT_EVQ]),
      .axi_btag          (axi_btag[EL_AXI_CLIENT_EVQ*EL_AXI_FT_TAG_W+:EL_AXI_TAG_W]),
      .axi_bresp         (axi_bresp[EL_AXI_CLIENT_EVQ*2+:2]),
      .cfg_ring_base     (cfg_ring_base),
      .cfg_ring_size_log2(cfg_ring_size_log2),
      .cfg_ring_tail     (cfg_ring_tail),
      .cfg_irq_threshold (cfg_irq_threshold),
      .cfg_irq_holdoff   (cfg_irq_holdoff),
      .tick              (csr_tick),
      .now               (csr_now),
      .ring_head         (evq_ring_head),
      .irq_set           (evq_irq_set),
      .cnt_inc           (evq_cnt_inc),
      .idle              (evq_idle)
  );

  // the ring writer never reads
  assign axi_arvalid[EL_AXI_CLIENT_EVQ] = 1'b0;
  assign axi_artag[EL_AXI_CLIENT_EVQ*EL_AXI_FT_TAG_W+:EL_AXI_TAG_W] = {EL_AXI_TAG_W{1'b0}};
  assign axi_araddr[EL_AXI_CLIENT_EVQ*EL_AXI_ADDR_W+:EL_AXI_ADDR_W] = {EL_AXI_ADDR_W{1'b0}};
  assign axi_arlen[EL_AXI_CLIENT_EVQ*EL_AXI_LEN_W+:EL_AXI_LEN_W] = {EL_AXI_LEN_W{1'b0}};
  assign axi_rready[EL_AXI_CLIENT_EVQ] = 1'b1;

  // ==========================================================================
  // Registers, counters and rule DMA
  // ==========================================================================
  assign top_unit_idle = {
    evq_idle,
    act_idle,
    dfa_idle,
    disp_idle,
    rsm_idle,
    tcp_idle,
    ftbl_idle,
    fc_idle,
    pbuf_idle,
    prs_idle & fkey_idle
  };

  // Ingress is closed before READY and while CTRL.QUIESCE is set. The aging
  // sweeps and the hold timers start no new step in either case.
  assign top_quiesce = !cfg_ingress_open;

  el_csr u_csr (
      .clk                (clk),
      .rst_n              (top_rst_n),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .apb_pprot          (apb_pprot),
      .apb_pready         (apb_pready),
      .apb_prdata         (apb_prdata),
      .apb_pslverr        (apb_pslverr),
      .irq                (irq),
      .evq_irq_set        (evq_irq_set),
      .evq_ring_head      (evq_ring_head),
      .evq_valid          (csr_evq_valid),
      .evq_ready          (csr_evq_ready),
      .evq_event          (csr_evq_event),
      .axi_arvalid        (axi_arvalid[EL_AXI_CLIENT_DMA]),
      .axi_arready        (axi_arready[EL_AXI_CLIENT_DMA]),
      .axi_artag          (axi_artag[EL_AXI_CLIENT_DMA*EL_AXI_FT_TAG_W+:EL_AXI_TAG_W]),
      .axi_araddr         (axi_araddr[EL_AXI_CLIENT_DMA*EL_AXI_ADDR_W+:EL_AXI_ADDR_W]),
      .axi_arlen          (axi_arlen[EL_AXI_CLIENT_DMA*EL_AXI_LEN_W+:EL_AXI_LEN_W]),
      .axi_rvalid         (axi_rvalid[EL_AXI_CLIENT_DMA]),
      .axi_rready         (axi_rready[EL_AXI_CLIENT_DMA]),
      .axi_rtag           (axi_rtag[EL_AXI_CLIENT_DMA*EL_AXI_FT_TAG_W+:EL_AXI_TAG_W]),
      .axi_rdata          (axi_rdata[EL_AXI_CLIENT_DMA*EL_AXI_DATA_W+:EL_AXI_DATA_W]),
      .axi_rresp          (axi_rresp[EL_AXI_CLIENT_DMA*2+:2]),
      .axi_rlast          (axi_rlast[EL_AXI_CLIENT_DMA]),
      .axi_err_valid      (axi_err_valid),
      .axi_err_client     ({{(3 - EL_AXI_CLIENT_W) {1'b0}}, axi_err_client}),
      .axi_err_write      (axi_err_write),
      .dfa_rld_valid      (csr_dfa_rld_valid),
      .dfa_rld_ready      (csr_dfa_rld_ready),
      .dfa_rld_target     (csr_dfa_rld_target),
      .dfa_rld_gen        (csr_dfa_rld_gen),
      .dfa_rld_dfa        (csr_dfa_rld_dfa),
      .dfa_rld_addr       (csr_dfa_rld_addr),
      .dfa_rld_data       (csr_dfa_rld_data),
      .act_ald_valid      (csr_act_ald_valid),
      .act_ald_ready      (csr_act_ald_ready),
      .act_ald_gen        (csr_act_ald_gen),
      .act_ald_addr       (csr_act_ald_addr),
      .act_ald_data       (csr_act_ald_data),
      .cfg_ingress_open   (cfg_ingress_open),
      .cfg_parse_err_fwd  (cfg_parse_err_fwd),
      .cfg_table_full_drop(cfg_table_full_drop),
      .cfg_untracked      (cfg_untracked),
      .cfg_hold_drop      (cfg_hold_drop),
      .cfg_evasion_fwd    (cfg_evasion_fwd),
      .cfg_hash_seed      (cfg_hash_seed),
      .cfg_hold_window    (cfg_hold_window),
      .cfg_hold_timeout   (cfg_hold_timeout),
      .cfg_idle_timeout   (cfg_idle_timeout),
      .cfg_sweep_rate     (cfg_sweep_rate),
      .cfg_sig_base       (cfg_sig_base),
      .cfg_slot_base      (cfg_slot_base),
      .cfg_list_base      (cfg_list_base),
      .cfg_block_base     (cfg_block_base),
      .cfg_stack_base     (cfg_stack_base),
      .cfg_blocks         (cfg_blocks),
      .cfg_ring_base      (cfg_ring_base),
      .cfg_ring_size_log2 (cfg_ring_size_log2),
      .cfg_ring_tail      (cfg_ring_tail),
      .cfg_irq_threshold  (cfg_irq_threshold),
      .cfg_irq_holdoff    (cfg_irq_holdoff),
      .tick               (csr_tick),
      .now                (csr_now),
      .init_start         (csr_init_start),
      .ftbl_init_done     (ftbl_init_done),
      .rsm_init_done      (rsm_init_done),
      .cur_gen            (csr_cur_gen),
      .gen_ndfa           (csr_gen_ndfa),
      .gen_drain          (csr_gen_drain),
      .gen_live           (csr_gen_live),
      .gen_busy           (disp_gen_busy),
      .tcp_gen_inc_valid  (tcp_gen_inc_valid),
      .tcp_gen_inc_gen    (tcp_gen_inc_gen),
      .tcp_gen_dec_valid  (tcp_gen_dec_valid),
      .tcp_gen_dec_gen    (tcp_gen_dec_gen),
      .tcp_gen_queued     (tcp_gen_queued),
      .ftbl_gen_dec_valid (ftbl_gen_dec_valid),
      .ftbl_gen_dec_gen   (ftbl_gen_dec_gen),
      .cnt_add            (top_cnt_add),
      .cnt_rx_bytes       (prs_cnt_bytes),
      .cnt_tx_bytes       (pbuf_cnt_bytes),
      .cnt_scan_bytes     (dfa_cnt_bytes),
      .unit_idle          (top_unit_idle)
  );

  // the rule DMA never writes
  assign axi_awvalid[EL_AXI_CLIENT_DMA]                             = 1'b0;
  assign axi_awtag[EL_AXI_CLIENT_DMA*EL_AXI_FT_TAG_W+:EL_AXI_TAG_W]    = {EL_AXI_TAG_W{1'b0}};
  assign axi_awaddr[EL_AXI_CLIENT_DMA*EL_AXI_ADDR_W+:EL_AXI_ADDR_W] = {EL_AXI_ADDR_W{1'b0}};
  assign axi_awlen[EL_AXI_CLIENT_DMA*EL_AXI_LEN_W+:EL_AXI_LEN_W]    = {EL_AXI_LEN_W{1'b0}};
  assign axi_wvalid[EL_AXI_CLIENT_DMA]                              = 1'b0;
  assign axi_wdata[EL_AXI_CLIENT_DMA*EL_AXI_DATA_W+:EL_AXI_DATA_W]  = {EL_AXI_DATA_W{1'b0}};
  assign axi_wlast[EL_AXI_CLIENT_DMA]                               = 1'b0;
  assign axi_bready[EL_AXI_CLIENT_DMA]                              = 1'b1;

  // full strobes of the clients other than the flow table
  assign axi_wstrb[EL_AXI_CLIENT_RSM*EL_AXI_STRB_W+:EL_AXI_STRB_W]  = {EL_AXI_STRB_W{1'b1}};
  assign axi_wstrb[EL_AXI_CLIENT_EVQ*EL_AXI_STRB_W+:EL_AXI_STRB_W]  = {EL_AXI_STRB_W{1'b1}};
  assign axi_wstrb[EL_AXI_CLIENT_DMA*EL_AXI_STRB_W+:EL_AXI_STRB_W]  = {EL_AXI_STRB_W{1'b1}};

  // top tag bit of the clients with the narrower tag
  localparam integer TOP_TAG_LSB = EL_AXI_TAG_W;
  localparam integer TOP_TAG_PAD = EL_AXI_FT_TAG_W - EL_AXI_TAG_W;

  assign axi_awtag[EL_AXI_CLIENT_RSM*EL_AXI_FT_TAG_W+TOP_TAG_LSB+:TOP_TAG_PAD] = {TOP_TAG_PAD{1'b0}};
  assign axi_artag[EL_AXI_CLIENT_RSM*EL_AXI_FT_TAG_W+TOP_TAG_LSB+:TOP_TAG_PAD] = {TOP_TAG_PAD{1'b0}};
  assign axi_awtag[EL_AXI_CLIENT_EVQ*EL_AXI_FT_TAG_W+TOP_TAG_LSB+:TOP_TAG_PAD] = {TOP_TAG_PAD{1'b0}};
  assign axi_artag[EL_AXI_CLIENT_EVQ*EL_AXI_FT_TAG_W+TOP_TAG_LSB+:TOP_TAG_PAD] = {TOP_TAG_PAD{1'b0}};
  assign axi_awtag[EL_AXI_CLIENT_DMA*EL_AXI_FT_TAG_W+TOP_TAG_LSB+:TOP_TAG_PAD] = {TOP_TAG_PAD{1'b0}};
  assign axi_artag[EL_AXI_CLIENT_DMA*EL_AXI_FT_TAG_W+TOP_TAG_LSB+:TOP_TAG_PAD] = {TOP_TAG_PAD{1'b0}};

  // responses of channels that a write-only or read-only client never uses
  /* verilator lint_off UNUSEDSIGNAL */
  wire top_unused_axi = ^{axi_btag[EL_AXI_CLIENT_DMA*EL_AXI_FT_TAG_W+:EL_AXI_FT_TAG_W],
                          axi_bresp[EL_AXI_CLIENT_DMA*2+:2],
                          axi_rtag[EL_AXI_CLIENT_EVQ*EL_AXI_FT_TAG_W+:EL_AXI_FT_TAG_W],
                          axi_rdata[EL_AXI_CLIENT_EVQ*EL_AXI_DATA_W+:EL_AXI_DATA_W],
                          axi_rresp[EL_AXI_CLIENT_EVQ*2+:2],
                          axi_btag[EL_AXI_CLIENT_RSM*EL_AXI_FT_TAG_W+TOP_TAG_LSB+:TOP_TAG_PAD],
                          axi_rtag[EL_AXI_CLIENT_RSM*EL_AXI_FT_TAG_W+TOP_TAG_LSB+:TOP_TAG_PAD],
                          axi_btag[EL_AXI_CLIENT_EVQ*EL_AXI_FT_TAG_W+TOP_TAG_LSB+:TOP_TAG_PAD],
                          axi_rtag[EL_AXI_CLIENT_DMA*EL_AXI_FT_TAG_W+TOP_TAG_LSB+:TOP_TAG_PAD]};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Counter increments
  // ==========================================================================
  // Each counter takes up to three per cycle; the byte counters add their
  // own amounts inside el_csr.
  function [1:0] top_cnt3;
    input a;
    input b;
    input c;
    begin
      top_cnt3 = {1'b0, a} + {1'b0, b} + {1'b0, c};
    end
  endfunction

  // frames of a blocked flow dropped by el_tcp, el_pbuf and el_act
  wire [1:0] top_drop_blocked = top_cnt3(tcp_cnt_inc[5], pbuf_cnt_inc[1], act_cnt_inc[3]);

  assign top_cnt_add[EL_CNT_RX_FRAMES*2+:2]       = {1'b0, prs_cnt_inc[0]};
  assign top_cnt_add[EL_CNT_RX_BYTES*2+:2]        = 2'd0;
  assign top_cnt_add[EL_CNT_TX_FRAMES*2+:2]       = {1'b0, pbuf_cnt_inc[0]};
  assign top_cnt_add[EL_CNT_TX_BYTES*2+:2]        = 2'd0;
  assign top_cnt_add[EL_CNT_DROP_MAC_ERR*2+:2]    = {1'b0, prs_cnt_inc[1]};
  assign top_cnt_add[EL_CNT_DROP_CSUM*2+:2]       = {1'b0, prs_cnt_inc[2]};
  assign top_cnt_add[EL_CNT_DROP_MALFORMED*2+:2]  = {1'b0, prs_cnt_inc[3]};
  assign top_cnt_add[EL_CNT_RESET_DISCARD*2+:2]   = {1'b0, prs_cnt_inc[4]};
  assign top_cnt_add[EL_CNT_UNINSPECTED*2+:2]     = {1'b0, prs_cnt_inc[5]};
  assign top_cnt_add[EL_CNT_CACHE_HIT*2+:2]       = {1'b0, fc_cnt_inc[0]};
  assign top_cnt_add[EL_CNT_CACHE_MISS*2+:2]      = {1'b0, fc_cnt_inc[1]};
  assign top_cnt_add[EL_CNT_CACHE_EVICT*2+:2]     = {1'b0, fc_cnt_inc[2]};
  assign top_cnt_add[EL_CNT_FLOW_INSERT*2+:2]     = {1'b0, ftbl_cnt_inc[0]};
  assign top_cnt_add[EL_CNT_FLOW_KICKOUT*2+:2]    = {1'b0, ftbl_cnt_inc[1]};
  assign top_cnt_add[EL_CNT_TABLE_FULL*2+:2]      = {1'b0, ftbl_cnt_inc[2]};
  assign top_cnt_add[EL_CNT_FLOW_DELETE*2+:2]     = {1'b0, ftbl_cnt_inc[3]};
  assign top_cnt_add[EL_CNT_FLOW_AGED*2+:2]       = {1'b0, ftbl_cnt_inc[4]};
  assign top_cnt_add[EL_CNT_RETRANS*2+:2]         = top_cnt3(tcp_cnt_inc[0], pbuf_cnt_inc[2], 1'b0);
  assign top_cnt_add[EL_CNT_OUT_OF_WINDOW*2+:2]   = top_cnt3(tcp_cnt_inc[1], pbuf_cnt_inc[3], 1'b0);
  assign top_cnt_add[EL_CNT_UNTRACKED*2+:2]       = {1'b0, tcp_cnt_inc[2]};
  assign top_cnt_add[EL_CNT_HELD*2+:2]            = {1'b0, rsm_cnt_inc[0]};
  assign top_cnt_add[EL_CNT_HOLD_REFUSED*2+:2]    = top_cnt3(rsm_cnt_inc[1], pbuf_cnt_inc[5], 1'b0);
  assign top_cnt_add[EL_CNT_HOLD_TIMEOUT*2+:2]    = {1'b0, tcp_cnt_inc[3]};
  assign top_cnt_add[EL_CNT_EVASION*2+:2]         = top_cnt3(tcp_cnt_inc[4], pbuf_cnt_inc[4], 1'b0);
  assign top_cnt_add[EL_CNT_MATCHES*2+:2]         = act_cnt_inc[1:0];
  assign top_cnt_add[EL_CNT_DROP_RULE*2+:2]       = {1'b0, act_cnt_inc[2]};
  assign top_cnt_add[EL_CNT_DROP_BLOCKED*2+:2]    = top_drop_blocked;
  assign top_cnt_add[EL_CNT_EVENTS_LOST*2+:2]     = evq_cnt_inc;
  assign top_cnt_add[EL_CNT_AXI_ERRORS*2+:2]      = {1'b0, axi_err_valid};
  assign top_cnt_add[EL_CNT_SCAN_BYTES*2+:2]      = 2'd0;
  assign top_cnt_add[EL_CNT_RELEASED*2+:2]        = {1'b0, rsm_cnt_inc[2]};
  assign top_cnt_add[EL_CNT_DROP_TABLE_FULL*2+:2] = {1'b0, tcp_cnt_inc[6]};

  // ==========================================================================
  // DRAM arbiter
  // ==========================================================================
  el_axi_arb #(
      .CLIENTS     (EL_AXI_CLIENTS),
      .TAG_WIDTH   (EL_AXI_FT_TAG_W),
      .CLIENT_WIDTH(EL_AXI_CLIENT_W)
  ) u_axi_arb (
      .clk       (clk),
      .rst_n     (top_rst_n),
      .c_awvalid (axi_awvalid),
      .c_awready (axi_awready),
      .c_awtag   (axi_awtag),
      .c_awaddr  (axi_awaddr),
      .c_awlen   (axi_awlen),
      .c_wvalid  (axi_wvalid),
      .c_wready  (axi_wready),
      .c_wdata   (axi_wdata),
      .c_wstrb   (axi_wstrb),
      .c_wlast   (axi_wlast),
      .c_bvalid  (axi_bvalid),
      .c_bready  (axi_bready),
      .c_btag    (axi_btag),
      .c_bresp   (axi_bresp),
      .c_arvalid (axi_arvalid),
      .c_arready (axi_arready),
      .c_artag   (axi_artag),
      .c_araddr  (axi_araddr),
      .c_arlen   (axi_arlen),
      .c_rvalid  (axi_rvalid),
      .c_rready  (axi_rready),
      .c_rtag    (axi_rtag),
      .c_rdata   (axi_rdata),
      .c_rresp   (axi_rresp),
      .c_rlast   (axi_rlast),
      .err_valid (axi_err_valid),
      .err_client(axi_err_client),
      .err_write (axi_err_write),
      .m_awvalid (arb_m_axi_awvalid),
      .m_awready (m_axi_awready),
      .m_awid    (m_axi_awid),
      .m_awaddr  (m_axi_awaddr),
      .m_awlen   (m_axi_awlen),
      .m_awsize  (m_axi_awsize),
      .m_awburst (m_axi_awburst),
      .m_wvalid  (arb_m_axi_wvalid),
      .m_wready  (m_axi_wready),
      .m_wdata   (m_axi_wdata),
      .m_wstrb   (m_axi_wstrb),
      .m_wlast   (m_axi_wlast),
      .m_bvalid  (m_axi_bvalid),
      .m_bready  (m_axi_bready),
      .m_bid     (m_axi_bid),
      .m_bresp   (m_axi_bresp),
      .m_arvalid (arb_m_axi_arvalid),
      .m_arready (m_axi_arready),
      .m_arid    (m_axi_arid),
      .m_araddr  (m_axi_araddr),
      .m_arlen   (m_axi_arlen),
      .m_arsize  (m_axi_arsize),
      .m_arburst (m_axi_arburst),
      .m_rvalid  (m_axi_rvalid),
      .m_rready  (m_axi_rready),
      .m_rid     (m_axi_rid),
      .m_rdata   (m_axi_rdata),
      .m_rresp   (m_axi_rresp),
      .m_rlast   (m_axi_rlast)
  );

endmodule
