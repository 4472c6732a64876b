// ============================================================================
// tb_rsm_tcp.sv : el_tcp and el_rsm together
// ============================================================================

// Behavioral models update their state with blocking assignments in clocked processes
/* verilator lint_off BLKSEQ */
// Model queues are shared by the clocked processes of one model
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off MULTIDRIVEN */
// Testbench variables start from their declared values
/* verilator lint_off PROCASSINIT */
// Model fields are plain integers
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// Outputs seen only by the bound checkers
/* verilator lint_off UNUSEDSIGNAL */
// The testbench samples the reset it drives
/* verilator lint_off SYNCASYNCNET */

`include "el_defs.vh"
`include "el_tcp_defs.vh"

module tb_rsm_tcp;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int FLOWS = 2;
  localparam int CELLS = 2048;
  localparam int POFF = 54;
  localparam int DELIVERY_DELAY = 3;
  localparam int DELIVERY_DEPTH = 4;
  // records from el_rsm held in the flow cache, as in el_fcache
  localparam int RSM_QUEUE = 4;
  localparam longint LIST_BASE = 64'h01_0000_0000;
  localparam longint BLOCK_BASE = 64'h02_0000_0000;
  localparam longint STACK_BASE = 64'h03_0000_0000;

  int     blocks_cfg = 64;
  int     segments = 14;
  int     seg_len = 180;
  int     ready_pct = 75;
  longint watchdog = 2000000;

  // ==========================================================================
  // Clock, reset and units
  // ==========================================================================
  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // el_fcache to el_tcp
  logic                     fc_valid;
  logic                     fc_ready;
  logic [     EL_PKT_W-1:0] fc_pkt;
  logic [    EL_FLOW_W-1:0] fc_flow;
  logic [     EL_CTX_W-1:0] fc_ctx;
  logic [     EL_LKS_W-1:0] fc_status;
  logic                     fc_rsm_valid;
  logic                     fc_rsm_ready;
  logic [     EL_PKT_W-1:0] fc_rsm_pkt;
  logic [    EL_FLOW_W-1:0] fc_rsm_flow;
  logic [     EL_CTX_W-1:0] fc_rsm_ctx;
  logic                     fc_ctx_valid;
  logic                     fc_ctx_ready = 1'b0;
  logic [    EL_FLOW_W-1:0] fc_ctx_flow;
  logic [EL_CTX_MASK_W-1:0] fc_ctx_mask;
  logic [     EL_CTX_W-1:0] fc_ctx_data;
  logic                     fc_op_valid;
  logic                     fc_op_ready = 1'b0;
  logic [    EL_FCOP_W-1:0] fc_op;
  logic [    EL_FLOW_W-1:0] fc_op_flow;
  logic                     pbuf_valid;
  logic                     pbuf_ready = 1'b0;
  logic [  EL_PKT_ID_W-1:0] pbuf_pkt;
  logic [    EL_FLOW_W-1:0] pbuf_flow;
  logic                     pbuf_tracked;
  logic                     pbuf_vd_valid;
  logic [ EL_VERDICT_W-1:0] pbuf_verdict;
  logic                     pbuf_end;
  logic                     pbuf_dir;
  logic [    EL_RETX_W-1:0] pbuf_retx;
  logic                     pbuf_evasion;
  logic                     disp_valid;
  logic                     disp_ready = 1'b0;
  logic [     EL_RNG_W-1:0] disp_rng;
  logic                     rsm_valid;
  logic                     rsm_ready;
  logic [    EL_RSOP_W-1:0] rsm_op;
  logic [     EL_PKT_W-1:0] rsm_pkt;
  logic [    EL_FLOW_W-1:0] rsm_flow;
  logic [    EL_SLOT_W-1:0] rsm_slot;
  logic [             31:0] rsm_seq;
  logic                     tcp_holds_queued;
  logic                     rsm_hold_waiting;
  logic                     tcp_evq_valid;
  logic [   EL_EVENT_W-1:0] tcp_evq_event;
  logic                     gen_inc_valid;
  logic [     EL_GEN_W-1:0] gen_inc_gen;
  logic [              1:0] tcp_gen_queued;
  logic                     gen_dec_valid;
  logic [     EL_GEN_W-1:0] gen_dec_gen;
  logic [              6:0] tcp_cnt_inc;
  logic                     tcp_idle;

  // verdicts of el_act: one for each frame whose last range was taken
  logic                   verdict_valid = 1'b0;
  logic [EL_PKT_ID_W-1:0] verdict_pkt = '0;
  int                     verdict_queue[$];

  always @(posedge clk) begin
    verdict_valid <= 1'b0;
    if (rst_n && verdict_queue.size() != 0) begin
      verdict_valid <= 1'b1;
      verdict_pkt   <= EL_PKT_ID_W'(verdict_queue.pop_front());
    end
  end

  el_tcp u_tcp (
      .clk                (clk),
      .rst_n              (rst_n),
      .fc_valid           (fc_valid),
      .fc_ready           (fc_ready),
      .fc_pkt             (fc_pkt),
      .fc_flow            (fc_flow),
      .fc_ctx             (fc_ctx),
      .fc_status          (fc_status),
      .fc_rsm_valid       (fc_rsm_valid),
      .fc_rsm_ready       (fc_rsm_ready),
      .fc_rsm_pkt         (fc_rsm_pkt),
      .fc_rsm_flow        (fc_rsm_flow),
      .fc_rsm_ctx         (fc_rsm_ctx),
      .fc_ctx_valid       (fc_ctx_valid),
      .fc_ctx_ready       (fc_ctx_ready),
      .fc_ctx_flow        (fc_ctx_flow),
      .fc_ctx_mask        (fc_ctx_mask),
      .fc_ctx_data        (fc_ctx_data),
      .fc_op_valid        (fc_op_valid),
      .fc_op_ready        (fc_op_ready),
      .fc_op              (fc_op),
      .fc_op_flow         (fc_op_flow),
      .pbuf_valid         (pbuf_valid),
      .pbuf_ready         (pbuf_ready),
      .pbuf_pkt           (pbuf_pkt),
      .pbuf_flow          (pbuf_flow),
      .pbuf_tracked       (pbuf_tracked),
      .pbuf_vd_valid      (pbuf_vd_valid),
      .pbuf_verdict       (pbuf_verdict),
      .pbuf_end           (pbuf_end),
      .pbuf_dir           (pbuf_dir),
      .pbuf_retx          (pbuf_retx),
      .pbuf_evasion       (pbuf_evasion),
      .disp_valid         (disp_valid),
      .disp_ready         (disp_ready),
      .disp_rng           (disp_rng),
      .rsm_valid          (rsm_valid),
      .rsm_ready          (rsm_ready),
      .rsm_op             (rsm_op),
      .rsm_pkt            (rsm_pkt),
      .rsm_flow           (rsm_flow),
      .rsm_slot           (rsm_slot),
      .rsm_seq            (rsm_seq),
      .rsm_holds_queued   (tcp_holds_queued),
      .evq_valid          (tcp_evq_valid),
      .evq_ready          (1'b1),
      .evq_event          (tcp_evq_event),
      .act_ctx_valid      (1'b0),
      .act_ctx_ready      (1'b1),
      .act_ctx_flow       ('0),
      .act_ctx_epoch      ('0),
      .act_ctx_data       ('0),
      .act_verdict_valid  (verdict_valid),
      .act_verdict_ready  (1'b1),
      .act_verdict_pkt    (verdict_pkt),
      .cfg_table_full_drop(1'b0),
      .cfg_untracked      (2'd1),
      .cfg_hold_drop      (1'b0),
      .cfg_evasion_fwd    (1'b1),
      .cfg_hold_window    (32'h0001_0000),
      .cfg_hold_timeout   (32'd100000),
      .cfg_idle_timeout   (32'd1000000),
      .now                (32'd5),
      .cur_gen            (1'b0),
      .gen_inc_valid      (gen_inc_valid),
      .gen_inc_gen        (gen_inc_gen),
      .gen_dec_valid      (gen_dec_valid),
      .gen_dec_gen        (gen_dec_gen),
      .gen_queued         (tcp_gen_queued),
      .cnt_inc            (tcp_cnt_inc),
      .idle               (tcp_idle)
  );

  // el_rsm
  logic                     rf_valid;
  logic                     rf_ready = 1'b0;
  logic [     EL_PKT_W-1:0] rf_pkt;
  logic [    EL_FLOW_W-1:0] rf_flow;
  logic                     rf_op_valid;
  logic                     rf_op_ready = 1'b0;
  logic [    EL_FCOP_W-1:0] rf_op;
  logic [    EL_FLOW_W-1:0] rf_op_flow;
  logic                     pbuf_rd_valid;
  logic                     pbuf_rd_ready = 1'b0;
  logic [    EL_CELL_W-1:0] pbuf_rd_cell;
  logic                     pbuf_rd_word;
  logic [ EL_PRD_TAG_W-1:0] pbuf_rd_tag;
  logic                     pbuf_rsp_valid = 1'b0;
  logic [    EL_WORD_W-1:0] pbuf_rsp_data = '0;
  logic [    EL_CELL_W-1:0] pbuf_rsp_next = '0;
  logic [ EL_PRD_TAG_W-1:0] pbuf_rsp_tag = '0;
  logic                     pbuf_wr_valid;
  logic                     pbuf_wr_ready = 1'b0;
  logic [    EL_WORD_W-1:0] pbuf_wr_data;
  logic [   EL_BYTES_W-1:0] pbuf_wr_bytes;
  logic                     pbuf_wr_last;
  logic [    EL_PORT_W-1:0] pbuf_wr_port;
  logic                     pbuf_id_valid = 1'b0;
  logic [  EL_PKT_ID_W-1:0] pbuf_id = '0;
  logic                     rsm_vd_valid;
  logic                     rsm_vd_ready = 1'b0;
  logic [  EL_PKT_ID_W-1:0] rsm_vd_pkt;
  logic                     rsm_vd_kept;
  logic                     axi_awvalid;
  logic                     axi_awready = 1'b0;
  logic [ EL_AXI_TAG_W-1:0] axi_awtag;
  logic [EL_AXI_ADDR_W-1:0] axi_awaddr;
  logic [ EL_AXI_LEN_W-1:0] axi_awlen;
  logic                     axi_wvalid;
  logic                     axi_wready = 1'b0;
  logic [EL_AXI_DATA_W-1:0] axi_wdata;
  logic                     axi_wlast;
  logic                     axi_bvalid = 1'b0;
  logic                     axi_bready;
  logic                     axi_arvalid;
  logic                     axi_arready = 1'b0;
  logic [ EL_AXI_TAG_W-1:0] axi_artag;
  logic [EL_AXI_ADDR_W-1:0] axi_araddr;
  logic [ EL_AXI_LEN_W-1:0] axi_arlen;
  logic                     axi_rvalid = 1'b0;
  logic                     axi_rready;
  logic [ EL_AXI_TAG_W-1:0] axi_rtag = '0;
  logic [EL_AXI_DATA_W-1:0] axi_rdata = '0;
  logic                     axi_rlast = 1'b0;
  logic                     rsm_evq_valid;
  logic [   EL_EVENT_W-1:0] rsm_evq_event;
  logic                     init_start = 1'b0;
  logic                     init_done;
  logic [              2:0] rsm_cnt_inc;
  logic                     rsm_idle;

  el_rsm u_rsm (
      .clk           (clk),
      .rst_n         (rst_n),
      .tcp_valid     (rsm_valid),
      .tcp_ready     (rsm_ready),
      .tcp_op        (rsm_op),
      .tcp_pkt       (rsm_pkt),
      .tcp_flow      (rsm_flow),
      .tcp_slot      (rsm_slot),
      .tcp_seq       (rsm_seq),
      .fc_valid      (rf_valid),
      .fc_ready      (rf_ready),
      .fc_pkt        (rf_pkt),
      .fc_flow       (rf_flow),
      .fc_op_valid   (rf_op_valid),
      .fc_op_ready   (rf_op_ready),
      .fc_op         (rf_op),
      .fc_op_flow    (rf_op_flow),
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
      .pbuf_vd_valid (rsm_vd_valid),
      .pbuf_vd_ready (rsm_vd_ready),
      .pbuf_vd_pkt   (rsm_vd_pkt),
      .pbuf_vd_kept  (rsm_vd_kept),
      .axi_awvalid   (axi_awvalid),
      .axi_awready   (axi_awready),
      .axi_awtag     (axi_awtag),
      .axi_awaddr    (axi_awaddr),
      .axi_awlen     (axi_awlen),
      .axi_wvalid    (axi_wvalid),
      .axi_wready    (axi_wready),
      .axi_wdata     (axi_wdata),
      .axi_wlast     (axi_wlast),
      .axi_bvalid    (axi_bvalid),
      .axi_bready    (axi_bready),
      .axi_btag      (5'd0),
      .axi_bresp     (EL_AXI_RESP_OKAY),
      .axi_arvalid   (axi_arvalid),
      .axi_arready   (axi_arready),
      .axi_artag     (axi_artag),
      .axi_araddr    (axi_araddr),
      .axi_arlen     (axi_arlen),
      .axi_rvalid    (axi_rvalid),
      .axi_rready    (axi_rready),
      .axi_rtag      (axi_rtag),
      .axi_rdata     (axi_rdata),
      .axi_rresp     (EL_AXI_RESP_OKAY),
      .axi_rlast     (axi_rlast),
      .evq_valid     (rsm_evq_valid),
      .evq_ready     (1'b1),
      .evq_event     (rsm_evq_event),
      .cfg_list_base (EL_AXI_ADDR_W'(LIST_BASE)),
      .cfg_block_base(EL_AXI_ADDR_W'(BLOCK_BASE)),
      .cfg_stack_base(EL_AXI_ADDR_W'(STACK_BASE)),
      .cfg_blocks    (EL_BLOCK_W'(blocks_cfg)),
      .init_start    (init_start),
      .init_done     (init_done),
      .cnt_inc       (rsm_cnt_inc),
      .hold_waiting  (rsm_hold_waiting),
      .idle          (rsm_idle)
  );

  // ==========================================================================
  // Errors
  // ==========================================================================
  int errors = 0;
  bit trace = 0;
  bit early_fin = 0;
  bit lost_mode = 0;

  function automatic void fail(string text);
    errors++;
    $display("ERROR @%0d: %s", cycle, text);
    if (errors > 10) begin
      $display("FAIL: tb_rsm_tcp (too many errors)");
      $fatal(1);
    end
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // ==========================================================================
  // Stream content and frames
  // ==========================================================================
  bit [31:0] isn[FLOWS][2];
  int stream_end[FLOWS][2];

  function automatic byte unsigned stream_byte(int flow, int dir, bit [31:0] seq);
    bit [31:0] mix = (seq * 32'h9E37_79B1) ^ (32'(flow) << 20) ^ (32'(dir) << 28);
    return 8'(mix ^ (mix >> 13) ^ (mix >> 24));
  endfunction

  // Copies in send order; a refused copy was dropped, so its bytes were never received
  typedef struct {
    int           first;
    byte unsigned data[];
    bit           refused;
  } copy_t;

  copy_t copies[FLOWS][2][$];
  int    copy_flow[int];
  int    copy_dir[int];
  int    copy_index[int];

  function automatic byte unsigned first_kept(int flow, int dir, int at);
    foreach (copies[flow][dir][k]) begin
      if (!copies[flow][dir][k].refused && (at >= copies[flow][dir][k].first) &&
          (at < copies[flow][dir][k].first + copies[flow][dir][k].data.size()))
        return copies[flow][dir][k].data[at-copies[flow][dir][k].first];
    end
    fail($sformatf("stream byte %0d of flow %0d dir %0d was never kept", at, flow, dir));
    return 8'd0;
  endfunction

  // ==========================================================================
  // Packet buffer model
  // ==========================================================================
  bit [EL_WORD_W-1:0] cell_word [CELLS] [2];
  bit [EL_CELL_W-1:0] cell_next [CELLS];
  bit                 cell_used [CELLS];
  int                 frame_len [CELLS];
  int                 free_cells[    $];

  // Frames written back by el_rsm
  bit frame_reinjected[int];
  // Held frames: the place that el_tcp sends and the answer to the hold free
  // the cells together, and a conflict that el_rsm kept counts EVASION then
  bit held_half[int];
  bit held_kept[int];
  int kept_frees = 0;
  int evasions = 0;

  function automatic int pb_store(byte unsigned data[], bit reinjected = 1'b0);
    int cells = (data.size() + 63) / 64;
    int chain[$];
    for (int c = 0; c < cells; c++) begin
      int pick = $urandom_range(free_cells.size() - 1);
      chain.push_back(free_cells[pick]);
      free_cells.delete(pick);
    end
    foreach (chain[c]) begin
      cell_used[chain[c]] = 1'b1;
      cell_next[chain[c]] = (c + 1 < cells) ? EL_CELL_W'(chain[c+1]) : EL_CELL_W'($urandom);
      cell_word[chain[c]][0] = {8{$urandom}};
      cell_word[chain[c]][1] = {8{$urandom}};
    end
    foreach (data[i]) cell_word[chain[i/64]][(i%64)/32][(i%32)*8+:8] = data[i];
    frame_len[chain[0]] = data.size();
    frame_reinjected[chain[0]] = reinjected;
    return chain[0];
  endfunction

  function automatic byte unsigned pb_byte(int id, int at);
    int at_cell = id;
    for (int k = 0; k < at / 64; k++) at_cell = cell_next[at_cell];
    return cell_word[at_cell][(at%64)/32][(at%32)*8+:8];
  endfunction

  function automatic void pb_free(int id);
    int at_cell = id;
    int cells = (frame_len[id] + 63) / 64;
    for (int c = 0; c < cells; c++) begin
      if (!cell_used[at_cell]) fail($sformatf("free of an unused cell %0d (frame %0d)", at_cell, id));
      cell_used[at_cell] = 1'b0;
      free_cells.push_back(at_cell);
      at_cell = cell_next[at_cell];
    end
  endfunction

  // A frame leaves once enqueued with a verdict, or enqueued and fully scanned
  bit enq_wait[int];
  bit last_seen[int];

  function automatic void held_join(int id);
    if (held_half.exists(id)) begin
      held_half.delete(id);
      if (held_kept.exists(id)) evasions++;
      held_kept.delete(id);
      pb_free(id);
    end else begin
      held_half[id] = 1'b1;
    end
  endfunction

  function automatic void pb_done(int id);
    enq_wait.delete(id);
    last_seen.delete(id);
    pb_free(id);
  endfunction

  // ==========================================================================
  // Flow cache model: context store, delivery, park, pins
  // ==========================================================================
  typedef struct {
    int                  flow;
    logic [EL_PKT_W-1:0] rec;
    bit                  from_rsm;
    longint              ready_at;
  } entry_t;

  typedef struct {
    entry_t              e;
    logic [EL_LKS_W-1:0] status;
    logic [EL_CTX_W-1:0] ctx;
  } delivery_t;

  logic      [EL_CTX_W-1:0] ctx_store [FLOWS];
  bit                       created   [FLOWS];
  // the next lookup meets an entry whose context half el_ftbl never wrote
  bit                       lost_next [FLOWS];
  bit                       parked    [FLOWS];
  int                       pins      [FLOWS];
  entry_t                   arrivals  [$];
  entry_t                   priority_q[$];
  entry_t                   wait_list [FLOWS] [$];
  delivery_t                deliveries[$];
  bit                       presented = 0;
  delivery_t                shown;
  delivery_t                rsm_deliveries[$];
  bit                       rsm_presented = 0;
  delivery_t                rsm_shown;

  // records from el_rsm have a delivery path of their own
  task automatic start_rsm_delivery();
    delivery_t d;
    d.e = priority_q.pop_front();
    d.status = EL_LKS_HIT;
    pins[d.e.flow]++;
    d.ctx = ctx_store[d.e.flow];
    d.e.ready_at = cycle + DELIVERY_DELAY;
    rsm_deliveries.push_back(d);
  endtask

  task automatic start_delivery();
    entry_t e;
    delivery_t d;
    bit found = 0;
    if (arrivals.size() != 0) begin
      e = arrivals.pop_front();
      if (parked[e.flow] || (wait_list[e.flow].size() != 0)) begin
        wait_list[e.flow].push_back(e);
        if (trace) $display("%0d waits %0d", cycle, e.rec[EL_PKT_ID_LSB+:EL_PKT_ID_W]);
      end else found = 1;
    end
    if (found) begin
      d.e = e;
      if (!e.from_rsm && (!created[e.flow] || lost_next[e.flow])) begin
        d.status = EL_LKS_NEW;
        created[e.flow] = 1;
        ctx_store[e.flow] = '0;
        ctx_store[e.flow][EL_CTX_SLOT_LSB+:32] = 32'(e.flow + 100);
        ctx_store[e.flow][EL_CTX_LOST] = lost_next[e.flow];
        ctx_store[e.flow][EL_CTX_LOST_LIST] = lost_next[e.flow];
        lost_next[e.flow] = 0;
      end else begin
        d.status = EL_LKS_HIT;
      end
      pins[e.flow]++;
      d.ctx = ctx_store[e.flow];
      d.e.ready_at = cycle + DELIVERY_DELAY;
      deliveries.push_back(d);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (fc_valid && fc_ready) begin
        presented <= 0;
        if (trace) $display("%0d to el_tcp flow %0d pkt %0d type %0d status %0d", cycle, fc_flow,
                            fc_pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W], fc_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W],
                            fc_status);
      end
      if (fc_rsm_valid && fc_rsm_ready) begin
        rsm_presented <= 0;
        if (trace) $display("%0d to el_tcp flow %0d pkt %0d type %0d from el_rsm", cycle,
                            fc_rsm_flow, fc_rsm_pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W],
                            fc_rsm_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W]);
      end
      if (fc_valid && fc_ready && fc_rsm_valid && fc_rsm_ready)
        fail("two records taken by el_tcp in one cycle");
      if (chance(85) && (deliveries.size() < DELIVERY_DEPTH)) start_delivery();
      if (chance(85) && (rsm_deliveries.size() < 2) && (priority_q.size() != 0))
        start_rsm_delivery();
    end
  end

  always @(negedge clk) begin
    if (rst_n && !presented && (deliveries.size() != 0) && (deliveries[0].e.ready_at <= cycle)) begin
      shown = deliveries.pop_front();
      presented <= 1;
    end
    if (rst_n && !rsm_presented && (rsm_deliveries.size() != 0) &&
        (rsm_deliveries[0].e.ready_at <= cycle)) begin
      rsm_shown = rsm_deliveries.pop_front();
      rsm_presented <= 1;
    end
  end
  assign fc_valid     = presented;
  assign fc_pkt       = shown.e.rec;
  assign fc_flow      = EL_FLOW_W'(shown.e.flow);
  assign fc_ctx       = shown.ctx;
  assign fc_status    = shown.status;
  assign fc_rsm_valid = rsm_presented;
  assign fc_rsm_pkt   = rsm_shown.e.rec;
  assign fc_rsm_flow  = EL_FLOW_W'(rsm_shown.e.flow);
  assign fc_rsm_ctx   = rsm_shown.ctx;

  function automatic void forward_write(ref delivery_t d, input int flow,
                                         input logic [EL_CTX_MASK_W-1:0] mask,
                                         input logic [EL_CTX_W-1:0] data);
    if (d.e.flow != flow || !(d.status == EL_LKS_HIT || d.status == EL_LKS_NEW)) return;
    for (int b = 0; b < 64; b++) if (mask[b]) d.ctx[b*8+:8] = data[b*8+:8];
  endfunction

  // context writes and operations of el_tcp; records and pins of el_rsm
  always @(posedge clk) begin
    fc_ctx_ready <= chance(ready_pct);
    fc_op_ready  <= 1'b1;
    rf_op_ready  <= chance(ready_pct);
    if (rst_n && fc_ctx_valid && fc_ctx_ready) begin
      for (int b = 0; b < 64; b++) begin
        if (fc_ctx_mask[b]) ctx_store[int'(fc_ctx_flow)][b*8+:8] = fc_ctx_data[b*8+:8];
      end
      // queued deliveries follow the store, as in el_fcache
      foreach (deliveries[i]) forward_write(deliveries[i], int'(fc_ctx_flow), fc_ctx_mask, fc_ctx_data);
      foreach (rsm_deliveries[i]) forward_write(rsm_deliveries[i], int'(fc_ctx_flow), fc_ctx_mask, fc_ctx_data);
      forward_write(shown, int'(fc_ctx_flow), fc_ctx_mask, fc_ctx_data);
      forward_write(rsm_shown, int'(fc_ctx_flow), fc_ctx_mask, fc_ctx_data);
    end
    if (rst_n && rf_valid && rf_ready) begin
      entry_t e;
      automatic bit kept_notice = (rf_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] == EL_PTYPE_HOLD_NAK) &&
          rf_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_KEPT];
      e.flow = int'(rf_flow);
      e.rec = rf_pkt;
      e.from_rsm = 1;
      e.ready_at = 0;
      if (!rf_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_VOID] && !kept_notice &&
          !cell_used[int'(rf_pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W])])
        fail("record from el_rsm for a frame without cells");
      if (rf_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_VOID]) voids++;
      if (kept_notice) kept++;
      if ((rf_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] == EL_PTYPE_HOLD_NAK) && !kept_notice) begin
        automatic int id = int'(rf_pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W]);
        if (copy_index.exists(id)) copies[copy_flow[id]][copy_dir[id]][copy_index[id]].refused = 1;
      end
      priority_q.push_back(e);
    end
    // el_rsm waits while the flow cache holds RSM_QUEUE of its records
    rf_ready <= chance(ready_pct) &&
        (priority_q.size() + rsm_deliveries.size() + int'(rsm_presented) < RSM_QUEUE);
    if (rst_n && rf_op_valid && rf_op_ready) begin
      if (rf_op == EL_FCOP_PIN) pins[int'(rf_op_flow)]++;
      else if (rf_op == EL_FCOP_UNPIN) pins[int'(rf_op_flow)]--;
      else fail("operation other than PIN or UNPIN from el_rsm");
    end
    if (rst_n && fc_op_valid && fc_op_ready) begin
      automatic int flow = int'(fc_op_flow);
      if (trace) $display("%0d op %0d flow %0d", cycle, fc_op, flow);
      case (fc_op)
        EL_FCOP_UNPIN: pins[flow]--;
        EL_FCOP_PARK: begin
          entry_t keep[$];
          keep.delete();
          parked[flow] = 1;
          foreach (deliveries[i]) begin
            if ((deliveries[i].e.flow == flow) && !deliveries[i].e.from_rsm) begin
              keep.push_back(deliveries[i].e);
              if (trace) $display("%0d pulled back %0d", cycle, deliveries[i].e.rec[EL_PKT_ID_LSB+:EL_PKT_ID_W]);
              pins[flow]--;
            end
          end
          deliveries = deliveries.find(x) with (!((x.e.flow == flow) && !x.e.from_rsm));
          for (int i = keep.size() - 1; i >= 0; i--) wait_list[flow].push_front(keep[i]);
        end
        EL_FCOP_UNPARK: begin
          parked[flow] = 0;
          for (int i = wait_list[flow].size() - 1; i >= 0; i--) arrivals.push_front(wait_list[flow][i]);
          wait_list[flow].delete();
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Frames leaving el_tcp, scan ranges and events
  // ==========================================================================
  byte unsigned scanned[FLOWS][2][int];
  int voids = 0;
  int kept = 0;
  int retrans = 0;

  always @(posedge clk) begin
    pbuf_ready <= chance(ready_pct);
    disp_ready <= chance(ready_pct);
    if (rst_n && pbuf_valid && pbuf_ready) begin
      automatic int id = int'(pbuf_pkt);
      if (trace) $display("%0d enqueue %0d vd %0d tracked %0d", cycle, id, pbuf_vd_valid, pbuf_tracked);
      if (!cell_used[id]) fail($sformatf("frame %0d enqueued without cells", id));
      else if (pbuf_vd_valid && (pbuf_verdict == EL_VERDICT_FREE) && pbuf_tracked) held_join(id);
      else if (pbuf_vd_valid && (pbuf_verdict == EL_VERDICT_FREE)) begin
        // a refusal holds the pin of its record
        pins[int'(pbuf_flow)]--;
        held_join(id);
      end else begin
        if (pbuf_tracked) pins[int'(pbuf_flow)]--;
        if (pbuf_vd_valid || last_seen.exists(id)) pb_done(id);
        else enq_wait[id] = 1;
      end
    end
    if (rst_n && disp_valid && disp_ready) begin
      automatic int id = int'(disp_rng[EL_RNG_PKT_LSB+:EL_PKT_ID_W]);
      automatic int flow = int'(disp_rng[EL_RNG_FLOW_LSB+:EL_FLOW_W]);
      automatic int dir = disp_rng[EL_RNG_DIR_LSB];
      automatic int off = int'(disp_rng[EL_RNG_OFF_LSB+:EL_OFF_W]);
      automatic int len = int'(disp_rng[EL_RNG_LEN_LSB+:EL_LEN_W]);
      automatic int soff = int'(disp_rng[EL_RNG_SOFF_LSB+:32]);
      if (!cell_used[id] || (off + len > frame_len[id])) begin
        fail($sformatf("range outside frame %0d", id));
      end else begin
        for (int i = 0; i < len; i++) begin
          automatic byte unsigned b = pb_byte(id, off + i);
          if (scanned[flow][dir].exists(soff + i))
            fail($sformatf("stream byte %0d of flow %0d dir %0d scanned twice", soff + i, flow, dir));
          scanned[flow][dir][soff+i] = b;
          if (b != first_kept(flow, dir, soff + i))
            fail($sformatf("stream byte %0d of flow %0d dir %0d is not the first received one",
                           soff + i, flow, dir));
        end
        if (disp_rng[EL_RNG_LAST_LSB]) begin
          verdict_queue.push_back(id);
          if (enq_wait.exists(id)) pb_done(id);
          else last_seen[id] = 1;
        end
      end
    end
    // a kept conflict counts when its place and its answer have met, and the
    // others with their frame at el_pbuf
    if (rst_n && tcp_cnt_inc[4]) fail("EVASION pulsed by el_tcp");
    if (rst_n && pbuf_valid && pbuf_ready && pbuf_tracked && pbuf_evasion) evasions++;
    if (rst_n && tcp_cnt_inc[0]) retrans++;
  end

  // ==========================================================================
  // el_rsm packet buffer ports
  // ==========================================================================
  typedef struct {
    int     cell_at;
    int     word;
    int     tag;
    longint due;
  } rd_req_t;

  rd_req_t      rd_q       [$];
  longint       rd_last_due = 0;
  byte unsigned wr_bytes   [$];
  int           id_q       [$];
  longint       id_due     [$];

  always @(negedge clk) begin
    pbuf_rd_ready  = rst_n && chance(ready_pct);
    pbuf_wr_ready  = rst_n && chance(ready_pct);
    rsm_vd_ready   = rst_n && chance(ready_pct);
    pbuf_rsp_valid = 1'b0;
    pbuf_id_valid  = 1'b0;
    if (rst_n) begin
      if ((rd_q.size() != 0) && (rd_q[0].due <= cycle)) begin
        automatic rd_req_t r = rd_q.pop_front();
        pbuf_rsp_valid = 1'b1;
        pbuf_rsp_data  = cell_word[r.cell_at][r.word];
        pbuf_rsp_next  = cell_next[r.cell_at];
        pbuf_rsp_tag   = EL_PRD_TAG_W'(r.tag);
      end
      if ((id_q.size() != 0) && (id_due[0] <= cycle)) begin
        pbuf_id_valid = 1'b1;
        pbuf_id = EL_PKT_ID_W'(id_q.pop_front());
        void'(id_due.pop_front());
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (pbuf_rd_valid && pbuf_rd_ready) begin
        rd_req_t r;
        if (!cell_used[pbuf_rd_cell]) fail($sformatf("read of unused cell %0d", pbuf_rd_cell));
        r.cell_at = pbuf_rd_cell;
        r.word = pbuf_rd_word;
        r.tag = pbuf_rd_tag;
        r.due = cycle + $urandom_range(6, 1);
        if (r.due <= rd_last_due) r.due = rd_last_due + 1;
        rd_last_due = r.due;
        rd_q.push_back(r);
      end
      if (pbuf_wr_valid && pbuf_wr_ready) begin
        for (int b = 0; b < pbuf_wr_bytes; b++) wr_bytes.push_back(pbuf_wr_data[b*8+:8]);
        if (pbuf_wr_last) begin
          automatic byte unsigned data[] = new[wr_bytes.size()];
          foreach (data[i]) data[i] = wr_bytes[i];
          wr_bytes.delete();
          id_q.push_back(pb_store(data, 1'b1));
          id_due.push_back(cycle + $urandom_range(5, 1));
        end
      end
      if (rsm_vd_valid && rsm_vd_ready) begin
        if (trace) $display("%0d rsm frees %0d", cycle, rsm_vd_pkt);
        if (frame_reinjected[int'(rsm_vd_pkt)] && rsm_vd_kept)
          fail($sformatf("free of re-injected frame %0d marked kept", rsm_vd_pkt));
        if (rsm_vd_kept) begin
          kept_frees++;
          held_kept[int'(rsm_vd_pkt)] = 1'b1;
        end
        if (frame_reinjected[int'(rsm_vd_pkt)]) pb_free(int'(rsm_vd_pkt));
        else held_join(int'(rsm_vd_pkt));
      end
      if (trace && rsm_valid && rsm_ready)
        $display("%0d rsm op %0d pkt %0d seq %h aux %h", cycle, rsm_op,
                 rsm_pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W], rsm_seq, rsm_pkt[EL_PKT_AUX_LSB+:EL_AUX_W]);
      if (trace && rf_valid && rf_ready)
        $display("%0d rsm record type %0d pkt %0d seq %h aux %h", cycle,
                 rf_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W], rf_pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W],
                 rf_pkt[EL_PKT_SEQ_LSB+:32], rf_pkt[EL_PKT_AUX_LSB+:EL_AUX_W]);
    end
  end

  // ==========================================================================
  // DRAM model
  // ==========================================================================
  // Writes land when their response is sent
  typedef struct {
    longint addr;
    int     len;
    int     tag;
    longint due;
  } ar_t;

  typedef struct {
    longint                 addr;
    int                     len;
    longint                 due;
    bit [EL_AXI_DATA_W-1:0] data[16];
  } wr_t;

  bit     [EL_AXI_DATA_W-1:0] mem        [longint];
  ar_t                        ar_q       [$];
  ar_t                        aw_q       [$];
  wr_t                        b_q        [$];
  wr_t                        w_cur;
  int                         w_count = 0;
  longint                     b_last_due = 0;
  bit                         r_active = 1'b0;
  ar_t                        r_cur;
  int                         r_beat = 0;
  bit                         r_taken = 1'b0;
  bit                         b_taken = 1'b0;

  always @(posedge clk) begin
    r_taken <= axi_rvalid && axi_rready;
    b_taken <= axi_bvalid && axi_bready;
    if (rst_n) begin
      if (axi_awvalid && axi_awready) aw_q.push_back('{axi_awaddr, axi_awlen, axi_awtag, 0});
      if (axi_wvalid && axi_wready) begin
        w_cur.data[w_count] = axi_wdata;
        w_count++;
        if (axi_wlast) begin
          w_cur.addr = aw_q[0].addr;
          w_cur.len  = aw_q[0].len;
          w_cur.due  = cycle + $urandom_range(40, 2);
          if (w_cur.due < b_last_due) w_cur.due = b_last_due;
          b_last_due = w_cur.due;
          b_q.push_back(w_cur);
          void'(aw_q.pop_front());
          w_count = 0;
        end
      end
      if (axi_arvalid && axi_arready)
        ar_q.push_back('{axi_araddr, axi_arlen, axi_artag, cycle + $urandom_range(60, 10)});
    end
  end

  always @(negedge clk) begin
    axi_awready = rst_n && chance(ready_pct);
    axi_wready  = rst_n && chance(ready_pct);
    axi_arready = rst_n && chance(ready_pct);
    if (rst_n) begin
      if (axi_bvalid && b_taken) axi_bvalid = 1'b0;
      if (!axi_bvalid && (b_q.size() != 0) && (b_q[0].due <= cycle)) begin
        automatic wr_t w = b_q.pop_front();
        for (int i = 0; i <= w.len; i++) mem[(w.addr>>5)+i] = w.data[i];
        axi_bvalid = 1'b1;
      end
      if (axi_rvalid && r_taken) begin
        axi_rvalid = 1'b0;
        r_beat++;
        if (r_beat > r_cur.len) r_active = 1'b0;
      end
      if (!axi_rvalid) begin
        if (!r_active) begin
          automatic int pick[$];
          automatic bit seen[int];
          foreach (ar_q[i]) begin
            if (!seen.exists(ar_q[i].tag) && (ar_q[i].due <= cycle)) pick.push_back(i);
            seen[ar_q[i].tag] = 1'b1;
          end
          if (pick.size() != 0) begin
            automatic int at = pick[$urandom_range(pick.size()-1)];
            r_cur = ar_q[at];
            ar_q.delete(at);
            r_active = 1'b1;
            r_beat   = 0;
          end
        end
        if (r_active && chance(90)) begin
          automatic longint beat = (r_cur.addr >> 5) + r_beat;
          axi_rvalid = 1'b1;
          axi_rdata  = mem.exists(beat) ? mem[beat] : {8{$urandom}};
          axi_rtag   = EL_AXI_TAG_W'(r_cur.tag);
          axi_rlast  = (r_beat == r_cur.len);
        end
      end
    end
  end

  // ==========================================================================
  // Traffic
  // ==========================================================================
  // sent[f][d][x]: stream byte x has been offered by an earlier copy
  bit sent[FLOWS][2][int];
  int conflicts_sent = 0;

  // Segment [first, first + plen) of stream offsets; flip changes one byte already sent
  function automatic void send(int flow, int dir, int first, int plen, bit [7:0] flags,
                               bit flip = 0);
    byte unsigned data[] = new[POFF + plen];
    bit [EL_PKT_W-1:0] pkt = '0;
    bit [31:0] seq = isn[flow][dir] + 1 + 32'(first);
    int id;
    entry_t e;
    int old[$];
    if (trace) $display("send flow %0d dir %0d first %0d plen %0d flip %0d", flow, dir, first, plen, flip);
    foreach (data[i]) data[i] = 8'($urandom);
    for (int i = 0; i < plen; i++) data[POFF+i] = stream_byte(flow, dir, seq + 32'(i));
    if (flip) begin
      for (int i = 0; i < plen; i++) if (sent[flow][dir].exists(first + i)) old.push_back(i);
      if (old.size() != 0) begin
        int at = old[$urandom_range(old.size() - 1)];
        data[POFF+at] = data[POFF+at] ^ 8'h3C;
        conflicts_sent++;
      end
    end
    for (int i = 0; i < plen; i++) sent[flow][dir][first+i] = 1;
    if (flags[EL_TCPF_SYN]) seq = isn[flow][dir];
    id = pb_store(data);
    if (trace) $display("  as frame %0d", id);
    if (plen != 0) begin
      copy_t c;
      c.first = first;
      c.data = new[plen];
      for (int i = 0; i < plen; i++) c.data[i] = data[POFF+i];
      c.refused = 0;
      copy_flow[id] = flow;
      copy_dir[id] = dir;
      copy_index[id] = copies[flow][dir].size();
      copies[flow][dir].push_back(c);
    end else begin
      copy_index.delete(id);
    end
    pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W] = EL_PKT_ID_W'(id);
    pkt[EL_PKT_LEN_LSB+:EL_LEN_W] = EL_LEN_W'(POFF + plen);
    pkt[EL_PKT_DIR_LSB] = dir[0];
    pkt[EL_PKT_POFF_LSB+:EL_OFF_W] = EL_OFF_W'(POFF);
    pkt[EL_PKT_PLEN_LSB+:EL_LEN_W] = EL_LEN_W'(plen);
    pkt[EL_PKT_SEQ_LSB+:32] = seq;
    pkt[EL_PKT_FLAGS_LSB+:8] = flags;
    pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_PKT;
    e.flow = flow;
    e.rec = pkt;
    e.from_rsm = 0;
    e.ready_at = 0;
    arrivals.push_back(e);
  endfunction

  localparam bit [7:0] F_ACK = 8'h10;
  localparam bit [7:0] F_SYN = 8'h02;
  localparam bit [7:0] F_FIN = 8'h01;

  // Out of order with loss and overlaps, then an in-order sweep
  task automatic traffic();
    int order[FLOWS][2][$];
    for (int f = 0; f < FLOWS; f++) begin
      for (int d = 0; d < 2; d++) begin
        isn[f][d] = (f == 1) ? 32'hFFFF_FF00 - 32'(d * 100) : $urandom;
        stream_end[f][d] = segments * seg_len;
      end
      send(f, 0, -1, 0, F_SYN);
      send(f, 1, -1, 0, F_SYN | F_ACK);
    end
    // FINs ahead of N, each held and its copy refused, released by the sweep
    if (early_fin) begin
      for (int f = 0; f < FLOWS; f++) begin
        send(f, 0, stream_end[f][0], 0, F_FIN | F_ACK);
        send(f, 0, stream_end[f][0], 0, F_FIN | F_ACK);
      end
      send(0, 1, stream_end[0][1], 0, F_FIN | F_ACK);
    end
    // a changed copy that overlaps a held segment, so one conflict is always met
    send(0, 0, (segments - 1) * seg_len, seg_len, F_ACK);
    send(0, 0, (segments - 1) * seg_len - seg_len / 2, seg_len, F_ACK, 1);
    for (int f = 0; f < FLOWS; f++) begin
      for (int d = 0; d < 2; d++) begin
        for (int g = 0; g < segments; g += 3) begin
          int grp[$];
          for (int k = g; (k < g + 3) && (k < segments); k++) grp.push_back(k);
          grp.shuffle();
          foreach (grp[i]) order[f][d].push_back(grp[i]);
        end
      end
    end
    for (int step = 0; step < segments; step++) begin
      for (int f = 0; f < FLOWS; f++) begin
        for (int d = 0; d < 2; d++) begin
          int k = order[f][d][step];
          if (chance(85)) send(f, d, k * seg_len, seg_len, F_ACK);
          if (chance(30)) begin
            // straddles the next unit; half of them change a byte already sent
            int first = k * seg_len + $urandom_range(seg_len - 1, 1);
            int plen = $urandom_range(seg_len * 3 / 2, seg_len / 2);
            if (first + plen > stream_end[f][d]) plen = stream_end[f][d] - first;
            if (plen > 0) send(f, d, first, plen, F_ACK, chance(50));
          end
        end
      end
      while (arrivals.size() > 6) @(negedge clk);
    end
    for (int k = 0; k < segments; k++) begin
      for (int f = 0; f < FLOWS; f++) begin
        for (int d = 0; d < 2; d++) send(f, d, k * seg_len, seg_len, F_ACK);
      end
      while (arrivals.size() > 6) @(negedge clk);
    end
    for (int f = 0; f < FLOWS; f++) begin
      for (int d = 0; d < 2; d++) send(f, d, stream_end[f][d], 0, F_FIN | F_ACK);
    end
  endtask

  // Held segments in both directions of every flow, whose contexts the
  // table then loses while they hold segments. The aged load of each lost
  // flow must return every block to the pool.
  task automatic traffic_lost();
    entry_t e;
    for (int f = 0; f < FLOWS; f++) begin
      for (int d = 0; d < 2; d++) begin
        isn[f][d] = $urandom;
        stream_end[f][d] = 0;
      end
      send(f, 0, -1, 0, F_SYN);
      send(f, 1, -1, 0, F_SYN | F_ACK);
      for (int k = 1; k <= EL_HELD_MAX / 2; k++) begin
        send(f, 0, k * seg_len, seg_len, F_ACK);
        send(f, 1, k * seg_len, seg_len / 2, F_ACK);
      end
    end
    wait_quiet();
    for (int f = 0; f < FLOWS; f++) begin
      lost_next[f] = 1;
      e = '{flow: f, rec: '0, from_rsm: 0, ready_at: 0};
      e.rec[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_AGE_LOAD;
      arrivals.push_back(e);
    end
  endtask

  task automatic wait_quiet();
    int quiet = 0;
    while (quiet < 200) begin
      @(negedge clk);
      if (tcp_idle && rsm_idle && (arrivals.size() == 0) && (priority_q.size() == 0) &&
          (deliveries.size() == 0) && !presented && (rsm_deliveries.size() == 0) &&
          !rsm_presented && (id_q.size() == 0) && (rd_q.size() == 0))
        quiet++;
      else quiet = 0;
      if (cycle > watchdog) begin
        $display("FAIL: tb_rsm_tcp watchdog (arrivals %0d, records %0d)", arrivals.size(),
                 priority_q.size());
        $fatal(1);
      end
    end
  endtask

  task automatic check_end();
    int seen[int];
    int cache = int'(u_rsm.u_free.cache_count);
    int top = int'(u_rsm.u_free.stack_top);
    for (int i = 0; i < cache; i++) seen[int'(u_rsm.u_free.cache_block[i])]++;
    for (int k = 0; k < top; k++) begin
      longint beat = ((STACK_BASE + 4 * k) >> 5);
      bit [EL_AXI_DATA_W-1:0] word = mem.exists(beat) ? mem[beat] : '1;
      seen[int'(word[(k%8)*32+:32])]++;
    end
    if (cache + top != blocks_cfg) fail($sformatf("%0d blocks free of %0d", cache + top, blocks_cfg));
    for (int b = 0; b < blocks_cfg; b++) begin
      if (!seen.exists(b) || (seen[b] != 1))
        fail($sformatf("block %0d free %0d times", b, seen.exists(b) ? seen[b] : 0));
    end
    if (free_cells.size() != CELLS) fail($sformatf("%0d cells still used", CELLS - free_cells.size()));
    for (int f = 0; f < FLOWS; f++) begin
      if (pins[f] != 0) fail($sformatf("flow %0d ends with %0d pins", f, pins[f]));
      for (int d = 0; d < 2 && !lost_mode; d++) begin
        if (scanned[f][d].size() != stream_end[f][d])
          fail($sformatf("flow %0d dir %0d: %0d of %0d stream bytes scanned", f, d,
                         scanned[f][d].size(), stream_end[f][d]));
      end
    end
  endtask

  // ==========================================================================
  // Counters and main
  // ==========================================================================
  int rsm_counts[3];
  // HOLD_REFUSED is counted from the refusals that carry the mark
  always @(posedge clk) begin
    if (rst_n) for (int i = 0; i < 3; i++) if (rsm_cnt_inc[i] && (i != 1)) rsm_counts[i]++;
    if (rst_n && rsm_cnt_inc[1]) fail("HOLD_REFUSED pulsed by el_rsm");
    if (rst_n && rf_valid && rf_ready && (rf_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] == EL_PTYPE_HOLD_NAK) &&
        rf_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_REFUSED])
      rsm_counts[1]++;
  end

  // FINs without payload that el_rsm re-injects
  int fins_released = 0;
  always @(posedge clk) begin
    if (rst_n && rf_valid && rf_ready && (rf_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] == EL_PTYPE_REINJECT) &&
        (rf_pkt[EL_PKT_PLEN_LSB+:EL_LEN_W] == '0) && rf_pkt[EL_PKT_FLAGS_LSB+EL_TCPF_FIN])
      fins_released++;
  end

  initial begin
    trace = $test$plusargs("trace");
    early_fin = $test$plusargs("early_fin");
    lost_mode = $test$plusargs("lost");
    void'($value$plusargs("segments=%d", segments));
    void'($value$plusargs("seglen=%d", seg_len));
    void'($value$plusargs("blocks=%d", blocks_cfg));
    for (int i = 0; i < CELLS; i++) free_cells.push_back(i);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    init_start = 1'b1;
    @(negedge clk);
    init_start = 1'b0;
    while (!init_done) @(negedge clk);
    if (lost_mode) traffic_lost();
    else traffic();
    wait_quiet();
    check_end();
    $display("FINs without payload released %0d", fins_released);
    $display("held %0d, refused %0d, released %0d, evasions %0d (%0d changed copies sent), retrans %0d, empty releases %0d, kept conflicts %0d, cycles %0d",
             rsm_counts[0], rsm_counts[1], rsm_counts[2], evasions, conflicts_sent, retrans, voids, kept,
             cycle);
    if (lost_mode && (rsm_counts[0] != FLOWS * EL_HELD_MAX || rsm_counts[2] != 0))
      fail($sformatf("%0d segments held and %0d released, expected %0d and none", rsm_counts[0],
                     rsm_counts[2], FLOWS * EL_HELD_MAX));
    if (!lost_mode && ((rsm_counts[0] == 0) || (rsm_counts[2] == 0) || (evasions == 0)))
      fail("no holds, releases or conflicts exercised");
    if (kept_frees != kept)
      fail($sformatf("%0d frees marked kept, %0d kept-conflict notices", kept_frees, kept));
    if (early_fin && (fins_released != FLOWS + 1))
      fail($sformatf("%0d FINs without payload released, expected %0d", fins_released, FLOWS + 1));
    if (errors == 0) $display("PASS: tb_rsm_tcp");
    else $display("FAIL: tb_rsm_tcp (%0d errors)", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("FAIL: tb_rsm_tcp watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

endmodule
