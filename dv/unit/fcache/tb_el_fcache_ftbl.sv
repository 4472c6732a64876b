// ============================================================================
// tb_el_fcache_ftbl.sv : flow cache over the flow table at line rate
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

// The DRAM model and the stub update their queues in program order
/* verilator lint_off BLKSEQ */
/* verilator lint_off PINCONNECTEMPTY */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */

module tb_el_fcache_ftbl;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int FLOWS_LOG2 = 16;
  localparam int SETS = EL_FC_SETS;
  localparam int WAYS = EL_FC_WAYS;
  localparam int PHASE_FLOWS = SETS * WAYS;
  localparam int CYCLE_LIMIT = 3000000;
  localparam logic [EL_AXI_ADDR_W-1:0] SIG_BASE = 40'h01_0000_0000;
  localparam logic [EL_AXI_ADDR_W-1:0] SLOT_BASE = 40'h02_0000_0000;
  localparam logic [EL_BUCKET_W-1:0] BUCKET_MASK = (1 << (FLOWS_LOG2 - 1)) - 1;
  // 64-byte frames with preamble and gap on a 50 Gb/s wire, in 1/100 cycles
  localparam int FRAME_CENTICYCLES = 806;
  // Cycles in a phase in which the lookup port may hold a lookup back, with
  // +stall_check
  localparam int STALL_LIMIT = 16;
  // Hold timeouts: ticks of TICK_DIV 64, HOLD_TIMEOUT of 500 ticks, and the
  // bound of the interface specification (section 8.7) beyond the timeout
  localparam int TICK_CYCLES = 64;
  localparam int HOLD_TICKS = 500;
  localparam int HOLD_SLACK = 32768 + TICK_CYCLES;

  int dram_latency;
  int ready_percent;
  bit stall_check;
  int errors;
  longint cycle;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================
  logic clk;
  initial clk = 1'b0;
  always #1 clk = ~clk;
  // Checkers sample the asynchronous reset in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(CYCLE_LIMIT)) $fatal(1, "FAIL: tb_el_fcache_ftbl, cycle limit");
  end

  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
    if (errors > 10) $fatal(1, "FAIL: tb_el_fcache_ftbl, too many errors");
  endfunction

  // ==========================================================================
  // Connections
  // ==========================================================================
  logic                      fkey_valid;
  logic                      fkey_ready;
  logic [      EL_PKT_W-1:0] fkey_pkt;
  logic [      EL_KEY_W-1:0] fkey_key;
  logic [   EL_BUCKET_W-1:0] fkey_bucket1;
  logic [   EL_BUCKET_W-1:0] fkey_bucket2;
  logic [       EL_FP_W-1:0] fkey_fp;
  logic                      tcp_valid;
  logic [      EL_PKT_W-1:0] tcp_pkt;
  logic [     EL_FLOW_W-1:0] tcp_flow;
  logic [      EL_CTX_W-1:0] tcp_ctx;
  logic [      EL_LKS_W-1:0] tcp_status;
  logic                      tcp_rsm_valid;
  logic                      tcp_ctx_valid;
  logic                      tcp_ctx_ready;
  logic [     EL_FLOW_W-1:0] tcp_ctx_flow;
  logic [ EL_CTX_MASK_W-1:0] tcp_ctx_mask;
  logic [      EL_CTX_W-1:0] tcp_ctx_data;
  logic                      pbuf_unpin_valid;
  logic                      pbuf_unpin_ready;
  logic [     EL_FLOW_W-1:0] pbuf_unpin_flow;
  logic [               2:0] fc_cnt_inc;
  logic                      fc_idle;

  logic                      req_valid;
  logic                      req_ready;
  logic [ EL_FTQ_KIND_W-1:0] req_kind;
  logic [  EL_FTQ_TAG_W-1:0] req_tag;
  logic [      EL_KEY_W-1:0] req_key;
  logic [   EL_BUCKET_W-1:0] req_bucket1;
  logic [   EL_BUCKET_W-1:0] req_bucket2;
  logic [       EL_FP_W-1:0] req_fp;
  logic                      req_create;
  logic [     EL_SLOT_W-1:0] req_slot;
  logic [      EL_CTX_W-1:0] req_ctx;
  logic                      rsp_valid;
  logic                      rsp_ready;
  logic [ EL_FTQ_KIND_W-1:0] rsp_kind;
  logic [  EL_FTQ_TAG_W-1:0] rsp_tag;
  logic [      EL_LKS_W-1:0] rsp_status;
  logic [     EL_SLOT_W-1:0] rsp_slot;
  logic [      EL_CTX_W-1:0] rsp_ctx;
  logic                      probe_valid;
  logic                      probe_ready;
  logic [       EL_FP_W-1:0] probe_fp;
  logic [     EL_SLOT_W-1:0] probe_slot;
  logic                      probe_rvalid;
  logic                      probe_hit;
  logic                      age_valid;
  logic                      age_ready;
  logic [      EL_KEY_W-1:0] age_key;
  logic [   EL_BUCKET_W-1:0] age_bucket1;
  logic [   EL_BUCKET_W-1:0] age_bucket2;
  logic [       EL_FP_W-1:0] age_fp;
  logic                      age_hold;
  logic                      age_dir;
  logic [      EL_AUX_W-1:0] age_aux;
  logic                      hold_valid;
  logic                      hold_ready;
  logic [     EL_SLOT_W-1:0] hold_slot;
  logic                      hold_dir;
  logic [      EL_AUX_W-1:0] hold_aux;

  logic                      awvalid;
  logic                      awready;
  logic [  EL_AXI_FT_TAG_W-1:0] awtag;
  logic [ EL_AXI_ADDR_W-1:0] awaddr;
  logic [  EL_AXI_LEN_W-1:0] awlen;
  logic                      wvalid;
  logic                      wready;
  logic [ EL_AXI_DATA_W-1:0] wdata;
  logic [ EL_AXI_STRB_W-1:0] wstrb;
  logic                      wlast;
  logic                      bvalid;
  logic                      bready;
  logic [  EL_AXI_FT_TAG_W-1:0] btag;
  logic [               1:0] bresp;
  logic                      arvalid;
  logic                      arready;
  logic [  EL_AXI_FT_TAG_W-1:0] artag;
  logic [ EL_AXI_ADDR_W-1:0] araddr;
  logic [  EL_AXI_LEN_W-1:0] arlen;
  logic                      rvalid;
  logic                      rready;
  logic [  EL_AXI_FT_TAG_W-1:0] rtag;
  logic [ EL_AXI_DATA_W-1:0] rdata;
  logic [               1:0] rresp;
  logic                      rlast;

  logic                      evq_valid;
  logic [    EL_EVENT_W-1:0] evq_event;
  logic                      init_start;
  logic                      init_done;
  logic                      gen_dec_valid;
  logic [      EL_GEN_W-1:0] gen_dec_gen;
  logic [               4:0] ft_cnt_inc;
  logic                      ft_idle;

  // The hold-timer sweep steps whatever SWEEP_RATE is, so the units go idle
  // only while quiesced.
  logic                      quiesce = 1'b0;
  logic [     EL_TIME_W-1:0] now;
  logic [     EL_TIME_W-1:0] hold_timeout = '1;
  bit                        ticking = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) now <= '0;
    else if (ticking && cycle % longint'(TICK_CYCLES) == 0) now <= now + 1'b1;
  end

  el_fcache u_fcache (
      .clk              (clk),
      .rst_n            (rst_n),
      .quiesce          (quiesce),
      .fkey_valid       (fkey_valid),
      .fkey_ready       (fkey_ready),
      .fkey_pkt         (fkey_pkt),
      .fkey_key         (fkey_key),
      .fkey_bucket1     (fkey_bucket1),
      .fkey_bucket2     (fkey_bucket2),
      .fkey_fp          (fkey_fp),
      .rsm_valid        (1'b0),
      .rsm_ready        (),
      .rsm_pkt          ({EL_PKT_W{1'b0}}),
      .rsm_flow         ({EL_FLOW_W{1'b0}}),
      .tcp_valid        (tcp_valid),
      .tcp_ready        (1'b1),
      .tcp_pkt          (tcp_pkt),
      .tcp_flow         (tcp_flow),
      .tcp_ctx          (tcp_ctx),
      .tcp_status       (tcp_status),
      .tcp_rsm_valid    (tcp_rsm_valid),
      .tcp_rsm_ready    (1'b1),
      .tcp_rsm_pkt      (),
      .tcp_rsm_flow     (),
      .tcp_rsm_ctx      (),
      .tcp_ctx_valid    (tcp_ctx_valid),
      .tcp_ctx_ready    (tcp_ctx_ready),
      .tcp_ctx_flow     (tcp_ctx_flow),
      .tcp_ctx_mask     (tcp_ctx_mask),
      .tcp_ctx_data     (tcp_ctx_data),
      .disp_ctx_valid   (1'b0),
      .disp_ctx_ready   (),
      .disp_ctx_write   (1'b0),
      .disp_ctx_flow    ({EL_FLOW_W{1'b0}}),
      .disp_ctx_mask    ({EL_CTX_MASK_W{1'b0}}),
      .disp_ctx_data    ({EL_CTX_W{1'b0}}),
      .disp_ctx_rvalid  (),
      .disp_ctx_rdata   (),
      .act_ctx_valid    (1'b0),
      .act_ctx_ready    (),
      .act_ctx_record   (1'b0),
      .act_ctx_flow     ({EL_FLOW_W{1'b0}}),
      .act_ctx_epoch    ({EL_EPOCH_W{1'b0}}),
      .act_ctx_mask     ({EL_CTX_MASK_W{1'b0}}),
      .act_ctx_data     ({EL_CTX_W{1'b0}}),
      .tcp_op_valid     (1'b0),
      .tcp_op_ready     (),
      .tcp_op           ({EL_FCOP_W{1'b0}}),
      .tcp_op_flow      ({EL_FLOW_W{1'b0}}),
      .disp_op_valid    (1'b0),
      .disp_op_ready    (),
      .disp_op          ({EL_FCOP_W{1'b0}}),
      .disp_op_flow     ({EL_FLOW_W{1'b0}}),
      .rsm_op_valid     (1'b0),
      .rsm_op_ready     (),
      .rsm_op           ({EL_FCOP_W{1'b0}}),
      .rsm_op_flow      ({EL_FLOW_W{1'b0}}),
      .pbuf_unpin_valid (pbuf_unpin_valid),
      .pbuf_unpin_ready (pbuf_unpin_ready),
      .pbuf_unpin_flow  (pbuf_unpin_flow),
      .ftbl_req_valid   (req_valid),
      .ftbl_req_ready   (req_ready),
      .ftbl_req_kind    (req_kind),
      .ftbl_req_tag     (req_tag),
      .ftbl_req_key     (req_key),
      .ftbl_req_bucket1 (req_bucket1),
      .ftbl_req_bucket2 (req_bucket2),
      .ftbl_req_fp      (req_fp),
      .ftbl_req_create  (req_create),
      .ftbl_req_slot    (req_slot),
      .ftbl_req_ctx     (req_ctx),
      .ftbl_rsp_valid   (rsp_valid),
      .ftbl_rsp_ready   (rsp_ready),
      .ftbl_rsp_kind    (rsp_kind),
      .ftbl_rsp_tag     (rsp_tag),
      .ftbl_rsp_status  (rsp_status),
      .ftbl_rsp_slot    (rsp_slot),
      .ftbl_rsp_ctx     (rsp_ctx),
      .ftbl_probe_valid (probe_valid),
      .ftbl_probe_ready (probe_ready),
      .ftbl_probe_fp    (probe_fp),
      .ftbl_probe_slot  (probe_slot),
      .ftbl_probe_rvalid(probe_rvalid),
      .ftbl_probe_hit   (probe_hit),
      .ftbl_age_valid   (age_valid),
      .ftbl_age_ready   (age_ready),
      .ftbl_age_key     (age_key),
      .ftbl_age_bucket1 (age_bucket1),
      .ftbl_age_bucket2 (age_bucket2),
      .ftbl_age_fp      (age_fp),
      .ftbl_age_hold    (age_hold),
      .ftbl_age_dir     (age_dir),
      .ftbl_age_aux     (age_aux),
      .ftbl_hold_valid  (hold_valid),
      .ftbl_hold_ready  (hold_ready),
      .ftbl_hold_slot   (hold_slot),
      .ftbl_hold_dir    (hold_dir),
      .ftbl_hold_aux    (hold_aux),
      .rsm_hold_waiting (1'b0),
      .tcp_holds_queued (1'b0),
      .cfg_hold_timeout (hold_timeout),
      .cfg_idle_timeout ({EL_TIME_W{1'b1}}),
      .cfg_sweep_rate   (16'd0),
      .tick             (1'b0),
      .now              (now),
      .install_valid    (),
      .install_flow     (),
      .cnt_inc          (fc_cnt_inc),
      .idle             (fc_idle)
  );

  el_ftbl #(
      .FLOWS_LOG2(FLOWS_LOG2)
  ) u_ftbl (
      .clk             (clk),
      .rst_n           (rst_n),
      .quiesce         (quiesce),
      .fc_req_valid    (req_valid),
      .fc_req_ready    (req_ready),
      .fc_req_kind     (req_kind),
      .fc_req_tag      (req_tag),
      .fc_req_key      (req_key),
      .fc_req_bucket1  (req_bucket1),
      .fc_req_bucket2  (req_bucket2),
      .fc_req_fp       (req_fp),
      .fc_req_create   (req_create),
      .fc_req_slot     (req_slot),
      .fc_req_ctx      (req_ctx),
      .fc_rsp_valid    (rsp_valid),
      .fc_rsp_ready    (rsp_ready),
      .fc_rsp_kind     (rsp_kind),
      .fc_rsp_tag      (rsp_tag),
      .fc_rsp_status   (rsp_status),
      .fc_rsp_slot     (rsp_slot),
      .fc_rsp_ctx      (rsp_ctx),
      .fc_probe_valid  (probe_valid),
      .fc_probe_ready  (probe_ready),
      .fc_probe_fp     (probe_fp),
      .fc_probe_slot   (probe_slot),
      .fc_probe_rvalid (probe_rvalid),
      .fc_probe_hit    (probe_hit),
      .fc_age_valid    (age_valid),
      .fc_age_ready    (age_ready),
      .fc_age_key      (age_key),
      .fc_age_bucket1  (age_bucket1),
      .fc_age_bucket2  (age_bucket2),
      .fc_age_fp       (age_fp),
      .fc_age_hold     (age_hold),
      .fc_age_dir      (age_dir),
      .fc_age_aux      (age_aux),
      .fc_hold_valid   (hold_valid),
      .fc_hold_ready   (hold_ready),
      .fc_hold_slot    (hold_slot),
      .fc_hold_dir     (hold_dir),
      .fc_hold_aux     (hold_aux),
      .axi_awvalid     (awvalid),
      .axi_awready     (awready),
      .axi_awtag       (awtag),
      .axi_awaddr      (awaddr),
      .axi_awlen       (awlen),
      .axi_wvalid      (wvalid),
      .axi_wready      (wready),
      .axi_wdata       (wdata),
      .axi_wstrb       (wstrb),
      .axi_wlast       (wlast),
      .axi_bvalid      (bvalid),
      .axi_bready      (bready),
      .axi_btag        (btag),
      .axi_bresp       (bresp),
      .axi_arvalid     (arvalid),
      .axi_arready     (arready),
      .axi_artag       (artag),
      .axi_araddr      (araddr),
      .axi_arlen       (arlen),
      .axi_rvalid      (rvalid),
      .axi_rready      (rready),
      .axi_rtag        (rtag),
      .axi_rdata       (rdata),
      .axi_rresp       (rresp),
      .axi_rlast       (rlast),
      .evq_valid       (evq_valid),
      .evq_ready       (1'b1),
      .evq_event       (evq_event),
      .cfg_sig_base    (SIG_BASE),
      .cfg_slot_base   (SLOT_BASE),
      .cfg_untracked   (2'd0),
      .cfg_idle_timeout({EL_TIME_W{1'b1}}),
      .cfg_sweep_rate  (16'd0),
      .tick            (1'b0),
      .now             (now),
      .init_start      (init_start),
      .init_done       (init_done),
      .gen_dec_valid   (gen_dec_valid),
      .gen_dec_gen     (gen_dec_gen),
      .cnt_inc         (ft_cnt_inc),
      .idle            (ft_idle)
  );

  // ==========================================================================
  // DRAM: fixed latency, one beat per cycle on each data channel
  // ==========================================================================
  // With +ready below 100 the address and write data channels are ready, and
  // a read burst or write response starts, each in that share of the cycles.
  typedef struct {
    longint                   due;
    logic [EL_AXI_FT_TAG_W-1:0]  tag;
    logic [EL_AXI_ADDR_W-1:0] addr;
    int                       beats;
  } burst_t;

  logic [EL_AXI_DATA_W-1:0] memory[logic [EL_AXI_ADDR_W-1:0]];
  burst_t read_queue[$];
  burst_t write_queue[$];
  burst_t response_queue[$];
  int read_beat;
  int write_beat;
  int write_beats;

  logic ar_draw;
  logic aw_draw;
  logic w_draw;
  logic r_draw;
  logic b_draw;

  always @(posedge clk) begin
    ar_draw <= $urandom_range(99) < ready_percent;
    aw_draw <= $urandom_range(99) < ready_percent;
    w_draw  <= $urandom_range(99) < ready_percent;
    r_draw  <= $urandom_range(99) < ready_percent;
    b_draw  <= $urandom_range(99) < ready_percent;
  end

  assign arready = rst_n && ar_draw;
  assign awready = rst_n && aw_draw;
  assign wready  = rst_n && w_draw && write_queue.size() > 0;

  // A slot that no flow has written holds the data of an earlier flow, which
  // never reads as a zero context.
  function automatic logic [EL_AXI_DATA_W-1:0] memory_word(logic [EL_AXI_ADDR_W-1:0] addr);
    if (memory.exists(addr)) return memory[addr];
    if (addr >= SLOT_BASE) return {8{32'h5A00_0000 | 32'(addr[EL_AXI_ADDR_W-1:5])}};
    return '0;
  endfunction

  always @(posedge clk) begin
    burst_t burst;
    if (!rst_n) begin
      read_queue.delete();
      write_queue.delete();
      response_queue.delete();
      read_beat  <= 0;
      write_beat <= 0;
    end else begin
      if (arvalid && arready) begin
        burst.due = cycle + longint'(dram_latency);
        burst.tag = artag;
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        read_queue.push_back(burst);
      end
      if (awvalid && awready) begin
        burst.due = 0;
        burst.tag = awtag;
        burst.addr = awaddr;
        burst.beats = int'(awlen) + 1;
        write_queue.push_back(burst);
      end
      if (wvalid && wready) begin
        begin
          automatic logic [EL_AXI_ADDR_W-1:0] word_addr = write_queue[0].addr
                                                          + EL_AXI_ADDR_W'(32 * write_beat);
          automatic logic [EL_AXI_DATA_W-1:0] merged = memory_word(word_addr);
          for (int lane = 0; lane < EL_AXI_STRB_W; lane++)
            if (wstrb[lane]) merged[lane*8+:8] = wdata[lane*8+:8];
          memory[word_addr] = merged;
        end
        write_beats++;
        if (write_beat + 1 == write_queue[0].beats) begin
          if (!wlast) fail("wlast missing at the end of a write burst");
          burst = write_queue.pop_front();
          burst.due = cycle + longint'(dram_latency);
          response_queue.push_back(burst);
          write_beat <= 0;
        end else begin
          write_beat <= write_beat + 1;
        end
      end
      if (rvalid && rready) begin
        if (read_beat + 1 == read_queue[0].beats) begin
          void'(read_queue.pop_front());
          read_beat <= 0;
        end else begin
          read_beat <= read_beat + 1;
        end
      end
      if (bvalid && bready) void'(response_queue.pop_front());
    end
  end

  always @(*) begin
    rvalid = read_queue.size() > 0 && read_queue[0].due <= cycle && (read_beat != 0 || r_draw);
    rtag   = rvalid ? read_queue[0].tag : '0;
    rdata  = rvalid ? memory_word(read_queue[0].addr + EL_AXI_ADDR_W'(32 * read_beat)) : '0;
    rresp  = 2'b00;
    rlast  = rvalid && read_beat + 1 == read_queue[0].beats;
    bvalid = response_queue.size() > 0 && response_queue[0].due <= cycle && b_draw;
    btag   = bvalid ? response_queue[0].tag : '0;
    bresp  = 2'b00;
  end

  // ==========================================================================
  // Flows
  // ==========================================================================
  logic [EL_KEY_W-1:0] flow_key[int];
  logic [EL_FP_W-1:0] flow_fp[int];
  logic [EL_BUCKET_W-1:0] flow_bucket1[int];
  int flow_count[int];
  int flow_sent[int];
  int flow_seen[int];

  function automatic logic [EL_BUCKET_W-1:0] distance(logic [EL_FP_W-1:0] fp);
    logic [EL_BUCKET_W-1:0] value = (fp[22:0] ^ fp[46:24]) & BUCKET_MASK;
    return (value == 0) ? 1 : value;
  endfunction

  // The set is fixed by the flow number, so each phase of 2,048 flows puts
  // exactly four flows into every set.
  function automatic void flow_create(int flow);
    logic [319:0] bits;
    bits = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
            $urandom, $urandom};
    flow_key[flow] = bits[EL_KEY_W-1:0];
    flow_key[flow][31:0] = flow;
    flow_key[flow][EL_KEY_PROTO_LSB+:8] = EL_PROTO_TCP;
    flow_fp[flow] = {16'(flow), 23'($urandom), EL_CACHE_SET_W'(flow % SETS)};
    flow_bucket1[flow] = EL_BUCKET_W'($urandom) & BUCKET_MASK;
    flow_count[flow] = 0;
    flow_sent[flow] = 0;
    flow_seen[flow] = 0;
  endfunction

  // ==========================================================================
  // Lookup driver, paced like minimum frames on the wire
  // ==========================================================================
  int  offered;
  int  accepted;
  int  first_offer;
  int  last_accept;
  int  stalled;

  task automatic send_flows(int first, int count, int centicycles, bit syn);
    longint start;
    start = longint'(cycle) * 100;
    first_offer = int'(cycle);
    stalled = 0;
    for (int index = 0; index < count; index++) begin
      int flow = first + index;
      while (longint'(cycle) * 100 < start + longint'(index) * centicycles) @(negedge clk);
      fkey_valid = 1'b1;
      fkey_pkt = '0;
      fkey_pkt[EL_PKT_LEN_LSB+:EL_LEN_W] = 12'd64;
      fkey_pkt[EL_PKT_SEQ_LSB+:32] = 32'(flow);
      fkey_pkt[EL_PKT_ACK_LSB+:32] = 32'(flow_sent[flow]);
      fkey_pkt[EL_PKT_FLAGS_LSB+EL_TCPF_SYN] = syn;
      fkey_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_PKT;
      fkey_key = flow_key[flow];
      fkey_fp = flow_fp[flow];
      fkey_bucket1 = flow_bucket1[flow];
      fkey_bucket2 = flow_bucket1[flow] ^ distance(flow_fp[flow]);
      flow_sent[flow]++;
      offered++;
      @(posedge clk);
      while (!fkey_ready) begin
        stalled++;
        @(posedge clk);
      end
      last_accept = int'(cycle);
      accepted++;
      @(negedge clk);
      fkey_valid = 1'b0;
    end
  endtask

  // ==========================================================================
  // Stub el_tcp: check the counter, write it once more, then release the pin
  // ==========================================================================
  // hold: 0 for a plain write, 1 to start a hold, 2 to end it
  typedef struct {
    int flow;
    int handle;
    int value;
    bit write;
    int hold;
  } write_t;

  // When clear the stub passes every packet without a context write
  bit tcp_writes = 1'b1;

  // lookups accepted by the table
  int table_lookups;

  always @(posedge clk) begin
    if (!rst_n) table_lookups <= 0;
    else if (req_valid && req_ready && req_kind == EL_FTQ_LOOKUP) table_lookups <= table_lookups + 1;
  end

  write_t write_queue_tcp[$];
  int     delivered;
  int     delivered_new;
  int     delivered_hit;

  // Holding flows: a flow in flow_holds holds one segment in direction 0
  // from the context write that follows its first delivery until the first
  // HOLD_TMO that reaches el_tcp
  bit     flow_holds[int];
  longint hold_start_cycle[int];
  longint hold_start_now[int];
  longint hold_end_cycle[int];
  longint hold_end_now[int];
  int     hold_timeouts;
  int     hold_stale;

  task automatic hold_timeout_record(int handle);
    write_t item;
    int lowseq;
    int flow;
    lowseq = int'(tcp_pkt[EL_PKT_AUX_LSB+EL_AUX_LOWSEQ_LSB+:32]);
    flow = (lowseq - 7) / 1000;
    hold_timeouts++;
    item.flow = flow;
    item.handle = handle;
    item.write = 1'b0;
    item.hold = 0;
    item.value = 0;
    if (lowseq % 1000 != 7 || !flow_holds.exists(flow) || !hold_start_cycle.exists(flow)) begin
      fail($sformatf("HOLD_TMO with lowest sequence %0d of no holding flow", lowseq));
    end else if (hold_end_cycle.exists(flow)) begin
      hold_stale++;
    end else begin
      if (tcp_status != EL_LKS_HIT)
        fail($sformatf("flow %0d: HOLD_TMO with status %0d", flow, tcp_status));
      if (tcp_ctx[EL_CTX_TCP0_LSB+EL_TCPS_HELD_LSB+:4] != 4'd1
          || int'(tcp_ctx[EL_CTX_LOWSEQ0_LSB+:32]) != lowseq)
        fail($sformatf("flow %0d: HOLD_TMO with a context that does not hold its segment", flow));
      if (int'(tcp_ctx[31:0]) != flow_count[flow])
        fail($sformatf("flow %0d: HOLD_TMO with context counter %0d, %0d written", flow,
                       tcp_ctx[31:0], flow_count[flow]));
      hold_end_cycle[flow] = cycle;
      hold_end_now[flow] = longint'(now);
      item.write = 1'b1;
      item.hold = 2;
      item.value = flow_count[flow];
    end
    write_queue_tcp.push_back(item);
  endtask

  always @(posedge clk) begin
    write_t item;
    int flow;
    if (rst_n && tcp_valid && tcp_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] == EL_PTYPE_HOLD_TMO) begin
      hold_timeout_record(int'(tcp_flow));
    end else if (rst_n && tcp_valid) begin
      flow = int'(tcp_pkt[EL_PKT_SEQ_LSB+:32]);
      delivered++;
      if (!flow_key.exists(flow)) begin
        fail($sformatf("delivery of unknown flow %0d", flow));
      end else begin
        if (int'(tcp_pkt[EL_PKT_ACK_LSB+:32]) != flow_seen[flow])
          fail($sformatf("flow %0d: record %0d delivered, %0d expected", flow,
                         tcp_pkt[EL_PKT_ACK_LSB+:32], flow_seen[flow]));
        flow_seen[flow]++;
        if (tcp_status == EL_LKS_NEW) delivered_new++;
        if (tcp_status == EL_LKS_HIT) delivered_hit++;
        if (tcp_status != EL_LKS_NEW && tcp_status != EL_LKS_HIT) begin
          fail($sformatf("flow %0d: status %0d", flow, tcp_status));
        end else begin
          if (int'(tcp_ctx[31:0]) != flow_count[flow])
            fail($sformatf("flow %0d: context counter %0d, %0d written", flow, tcp_ctx[31:0],
                           flow_count[flow]));
          if (tcp_writes) flow_count[flow]++;
          item.flow = flow;
          item.handle = int'(tcp_flow);
          item.value = flow_count[flow];
          item.write = tcp_writes;
          item.hold = (flow_holds.exists(flow) && !hold_start_cycle.exists(flow)) ? 1 : 0;
          write_queue_tcp.push_back(item);
        end
      end
    end
  end

  initial begin : tcp_writer
    write_t item;
    tcp_ctx_valid = 1'b0;
    pbuf_unpin_valid = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && write_queue_tcp.size() > 0) begin
        item = write_queue_tcp.pop_front();
        if (item.write) begin
          tcp_ctx_valid = 1'b1;
          tcp_ctx_flow = EL_FLOW_W'(item.handle);
          tcp_ctx_mask = 64'h0000_0000_0000_000F;
          tcp_ctx_data = '0;
          tcp_ctx_data[31:0] = 32'(item.value);
          if (item.hold != 0) begin
            // flow valid, one segment held in direction 0 or none, last seen now
            tcp_ctx_mask = 64'h0F05_000F_0000_000F;
            tcp_ctx_data[EL_CTX_LOWSEQ0_LSB+:32] = 32'(item.flow * 1000 + 7);
            tcp_ctx_data[EL_CTX_TCP0_LSB+EL_TCPS_HELD_LSB+:4] = (item.hold == 1) ? 4'd1 : 4'd0;
            tcp_ctx_data[EL_CTX_FLAGS_LSB+EL_CTXF_VALID] = 1'b1;
            tcp_ctx_data[EL_CTX_SEEN_LSB+:32] = now;
          end
          @(posedge clk);
          while (!tcp_ctx_ready) @(posedge clk);
          if (item.hold == 1) begin
            hold_start_cycle[item.flow] = cycle;
            hold_start_now[item.flow] = longint'(now);
          end
          @(negedge clk);
          tcp_ctx_valid = 1'b0;
        end
        pbuf_unpin_valid = 1'b1;
        pbuf_unpin_flow = EL_FLOW_W'(item.handle);
        @(posedge clk);
        while (!pbuf_unpin_ready) @(posedge clk);
        @(negedge clk);
        pbuf_unpin_valid = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  longint misses_busy;
  longint operations_busy;
  longint victims_busy;
  longint busy_cycles;
  longint phase_busy[32];
  longint head_lock_wait;
  longint head_op_wait;
  longint write_busy;
  longint kick_busy;
  int     misses_peak;
  int     operations_peak;
  int     waiting_peak;
  bit     measuring;

  always @(posedge clk) begin
    int misses_now;
    int operations_now;
    int waiting_now;
    if (measuring) begin
      misses_now = 0;
      operations_now = 0;
      waiting_now = $countones(u_ftbl.u_lock.op_waiting);
      busy_cycles++;
      if (u_ftbl.head_valid && !u_ftbl.head_ready && u_ftbl.head_busy) head_lock_wait++;
      if (u_ftbl.head_valid && !u_ftbl.head_ready && !u_ftbl.head_busy && !u_ftbl.alloc_any)
        head_op_wait++;
      if (wvalid && wready) write_busy++;
      if (u_ftbl.u_kick.kick_state_q != EL_FT_KICK_IDLE) kick_busy++;
      for (int owner = 0; owner < EL_FC_MISSES; owner++)
        if (u_fcache.u_pipe.view_state[owner*EL_FCM_W+:EL_FCM_W] != EL_FCM_FREE) misses_now++;
      for (int victim = 0; victim < EL_FC_VICTIMS; victim++)
        if (u_fcache.u_pipe.vview_state[victim*2+:2] != EL_FCV_FREE) victims_busy++;
      for (int operation = 0; operation < EL_FT_OPS; operation++)
        if (u_ftbl.u_ops.op_phase_flat[operation*EL_FT_PHASE_W+:EL_FT_PHASE_W] != EL_FT_FREE) begin
          operations_now++;
          phase_busy[u_ftbl.u_ops.op_phase_flat[operation*EL_FT_PHASE_W+:EL_FT_PHASE_W]]++;
        end
      misses_busy += longint'(misses_now);
      operations_busy += longint'(operations_now);
      if (misses_now > misses_peak) misses_peak = misses_now;
      if (operations_now > operations_peak) operations_peak = operations_now;
      if (waiting_now > waiting_peak) waiting_peak = waiting_now;
    end
  end

  task automatic wait_quiet();
    int quiet;
    quiet   = 0;
    quiesce = 1'b1;
    while (quiet < 300) begin
      @(negedge clk);
      if (fc_idle && ft_idle && write_queue_tcp.size() == 0 && !tcp_ctx_valid && !pbuf_unpin_valid)
        quiet++;
      else quiet = 0;
    end
    quiesce = 1'b0;
  endtask

  task automatic measure(string name, int first, int expect_new, int expect_hit);
    int new_before;
    int hit_before;
    int writes_before;
    real per_frame;
    new_before = delivered_new;
    hit_before = delivered_hit;
    writes_before = write_beats;
    misses_busy = 0;
    operations_busy = 0;
    victims_busy = 0;
    busy_cycles = 0;
    head_lock_wait = 0;
    head_op_wait = 0;
    write_busy = 0;
    kick_busy = 0;
    misses_peak = 0;
    operations_peak = 0;
    waiting_peak = 0;
    foreach (phase_busy[phase]) phase_busy[phase] = 0;
    measuring = 1'b1;
    send_flows(first, PHASE_FLOWS, FRAME_CENTICYCLES, expect_new != 0);
    measuring = 1'b0;
    wait_quiet();
    per_frame = real'(last_accept - first_offer + 1) / real'(PHASE_FLOWS);
    $display("%s: %0d lookups, %0.2f cycles per frame, lookup port stalled %0d cycles", name,
             PHASE_FLOWS, per_frame, stalled);
    $display("  average busy: miss entries %0.1f, victim entries %0.1f, table operations %0.1f",
             real'(misses_busy) / real'(busy_cycles), real'(victims_busy) / real'(busy_cycles),
             real'(operations_busy) / real'(busy_cycles));
    $display("  peak busy: miss entries %0d, table operations %0d, operations waiting for a lock %0d",
             misses_peak, operations_peak, waiting_peak);
    begin
      string line = "  table operations by phase:";
      foreach (phase_busy[phase])
        if (phase_busy[phase] != 0)
          line = {line, $sformatf(" %0d:%0.1f", phase, real'(phase_busy[phase]) / real'(busy_cycles))};
      $display("%s", line);
    end
    $display("  write beats per frame %0.2f", real'(write_beats - writes_before) / PHASE_FLOWS);
    $display("  write channel busy %0.1f%%, kick-out engine busy %0.1f%%",
             100.0 * real'(write_busy) / real'(busy_cycles),
             100.0 * real'(kick_busy) / real'(busy_cycles));
    $display("  request head waiting on a bucket lock %0.1f%%, for an operation %0.1f%%",
             100.0 * real'(head_lock_wait) / real'(busy_cycles),
             100.0 * real'(head_op_wait) / real'(busy_cycles));
    if (delivered_new - new_before != expect_new || delivered_hit - hit_before != expect_hit)
      fail($sformatf("%s: %0d NEW and %0d HIT delivered, %0d and %0d expected", name,
                     delivered_new - new_before, delivered_hit - hit_before, expect_new,
                     expect_hit));
    if (stall_check && (stalled > STALL_LIMIT))
      fail($sformatf("%s: lookup port stalled %0d cycles, at most %0d allowed", name, stalled,
                     STALL_LIMIT));
    if (per_frame > real'(FRAME_CENTICYCLES) / 100.0)
      fail($sformatf("%s: %0.2f cycles per frame, at most %0.2f required", name, per_frame,
                     real'(FRAME_CENTICYCLES) / 100.0));
  endtask

  // ==========================================================================
  // Hold timeouts of evicted flows
  // ==========================================================================
  // One flow in every hold_every holds a segment, and the flows between
  // evict it, so its hold timer falls due off chip and its HOLD_TMO comes
  // through a hold load of the table. The holds start one per hold_every
  // lookups, and every hold must end within the bound of the interface
  // specification (section 8.7).
  localparam int HOLD_TAIL_FLOWS = 2560;

  int     hold_requests;
  int     hold_answers;
  int     hold_flight_peak;
  int     hold_port_wait;
  int     hold_port_wait_max;
  longint hold_first_request;
  longint hold_last_answer;
  longint hold_queued_cycles;
  longint hold_active_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_requests      <= 0;
      hold_answers       <= 0;
      hold_flight_peak   <= 0;
      hold_port_wait     <= 0;
      hold_port_wait_max <= 0;
      hold_queued_cycles <= 0;
      hold_active_cycles <= 0;
    end else begin
      hold_queued_cycles <= hold_queued_cycles + longint'($countones(u_ftbl.u_sweep.load_busy_q));
      hold_active_cycles <= hold_active_cycles + longint'($countones(u_ftbl.u_sweep.load_active_q));
      if (hold_valid && hold_ready) begin
        hold_requests <= hold_requests + 1;
        if (hold_requests == 0) hold_first_request <= cycle;
      end
      if (age_valid && age_ready && age_hold) begin
        hold_answers <= hold_answers + 1;
        hold_last_answer <= cycle;
      end
      if (hold_requests - hold_answers > hold_flight_peak)
        hold_flight_peak <= hold_requests - hold_answers;
      if (hold_valid && !hold_ready) begin
        hold_port_wait <= hold_port_wait + 1;
        if (hold_port_wait + 1 > hold_port_wait_max) hold_port_wait_max <= hold_port_wait + 1;
      end else begin
        hold_port_wait <= 0;
      end
    end
  end

  task automatic hold_table_run();
    int     holds;
    int     hold_every;
    int     flows;
    longint deadline;
    longint last_deadline;
    longint late;
    longint latest;
    longint late_sum;
    bit     waiting;
    int     late_flows;
    int     early_flows;
    int     open_flows;
    holds = 600;
    hold_every = 8;
    void'($value$plusargs("holds=%d", holds));
    void'($value$plusargs("hold_every=%d", hold_every));
    flows = holds * hold_every + HOLD_TAIL_FLOWS;
    for (int flow = 4 * PHASE_FLOWS; flow < flows; flow++) flow_create(flow);
    for (int index = 0; index < holds; index++) flow_holds[index * hold_every] = 1'b1;
    hold_timeout = EL_TIME_W'(HOLD_TICKS);
    ticking = 1'b1;
    send_flows(0, flows, 800, 1'b1);
    while (write_queue_tcp.size() != 0 || tcp_ctx_valid) @(negedge clk);
    if (hold_start_cycle.size() != holds)
      fail($sformatf("%0d of %0d flows held a segment", hold_start_cycle.size(), holds));

    // every hold ended, or the last deadline passed
    last_deadline = 0;
    foreach (hold_start_cycle[flow]) begin
      deadline = hold_start_cycle[flow] + longint'(HOLD_TICKS * TICK_CYCLES) + longint'(HOLD_SLACK);
      if (deadline > last_deadline) last_deadline = deadline;
    end
    do begin
      @(negedge clk);
      waiting = 1'b0;
      foreach (hold_start_cycle[flow]) if (!hold_end_cycle.exists(flow)) waiting = 1'b1;
    end while (waiting && longint'(cycle) <= last_deadline);
    repeat (200) @(negedge clk);

    // the first cases of each fault are listed, then their counts
    latest = 0;
    late_sum = 0;
    late_flows = 0;
    early_flows = 0;
    open_flows = 0;
    foreach (hold_start_cycle[flow]) begin
      if (!hold_end_cycle.exists(flow)) begin
        if (open_flows++ < 3)
          $display("  flow %0d: no hold timeout %0d cycles after the hold began", flow,
                   longint'(cycle) - hold_start_cycle[flow]);
        continue;
      end
      if (hold_end_now[flow] - hold_start_now[flow] < longint'(HOLD_TICKS)) begin
        if (early_flows++ < 3)
          $display("  flow %0d: hold timeout after %0d ticks, HOLD_TIMEOUT is %0d", flow,
                   hold_end_now[flow] - hold_start_now[flow], HOLD_TICKS);
      end
      late = hold_end_cycle[flow] - hold_start_cycle[flow] - longint'(HOLD_TICKS * TICK_CYCLES);
      late_sum += late;
      if (late > latest) latest = late;
      if (late > longint'(HOLD_SLACK)) begin
        if (late_flows++ < 3)
          $display("  flow %0d: hold timeout %0d cycles after it fell due", flow, late);
      end
    end
    $display("hold_table: %0d holds, one per %0d lookups, %0d flows in all", holds, hold_every,
             flows);
    $display("  hold loads: %0d requested, %0d answered, at most %0d in flight", hold_requests,
             hold_answers, hold_flight_peak);
    if (hold_answers > 1)
      $display("  hold loads answered one per %0.1f cycles from the first request",
               real'(hold_last_answer - hold_first_request) / real'(hold_answers));
    $display("  longest wait of a hold load at the table port %0d cycles", hold_port_wait_max);
    if (hold_requests > 0)
      $display("  mean cycles of a hold load in el_ftbl %0.1f, in its operation %0.1f",
               real'(hold_queued_cycles) / real'(hold_requests),
               real'(hold_active_cycles) / real'(hold_requests));
    $display("  HOLD_TMO delivered %0d, stale %0d", hold_timeouts, hold_stale);
    if (hold_end_cycle.size() > 0)
      $display("  after falling due: latest %0d cycles, mean %0.1f, bound %0d", latest,
               real'(late_sum) / real'(hold_end_cycle.size()), HOLD_SLACK);
    if (open_flows != 0) fail($sformatf("%0d holds never ended by a timeout", open_flows));
    if (early_flows != 0) fail($sformatf("%0d hold timeouts before HOLD_TIMEOUT", early_flows));
    if (late_flows != 0)
      fail($sformatf("%0d hold timeouts more than %0d cycles after falling due", late_flows,
                     HOLD_SLACK));
    if (hold_answers < holds)
      fail($sformatf("%0d of %0d holds ended through a hold load of the table", hold_answers,
                     holds));
    if (delivered_new != flows)
      fail($sformatf("%0d of %0d flows inserted", delivered_new, flows));
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  // Flows 0 to 2,047 are inserted and written, flows 2,048 to 6,143 evict
  // them, then the first flows return (each a HIT fill that evicts a written
  // NEW flow) and 2,048 new flows follow (each evicting a returned flow).
  initial begin : main
    string test_name;
    errors = 0;
    cycle = 0;
    dram_latency = 60;
    ready_percent = 100;
    measuring = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "line_table";
    void'($value$plusargs("latency=%d", dram_latency));
    void'($value$plusargs("ready=%d", ready_percent));
    stall_check = $test$plusargs("stall_check");
    fkey_valid = 1'b0;
    init_start = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (600) @(negedge clk);
    init_start = 1'b1;
    @(negedge clk);
    init_start = 1'b0;
    while (!init_done) @(negedge clk);
    for (int flow = 0; flow < 4 * PHASE_FLOWS; flow++) flow_create(flow);

    if (test_name == "unwritten_new") begin
      // New flows that no client writes are evicted and looked up again. The
      // table holds only their keys, so each must come back with the zero
      // context of its NEW answer, through its first write-back.
      tcp_writes = 1'b0;
      send_flows(0, PHASE_FLOWS, 2 * FRAME_CENTICYCLES, 1'b1);
      wait_quiet();
      tcp_writes = 1'b1;
      send_flows(PHASE_FLOWS, 2 * PHASE_FLOWS, 2 * FRAME_CENTICYCLES, 1'b1);
      wait_quiet();
      if (delivered_new != 3 * PHASE_FLOWS)
        fail($sformatf("%0d of %0d flows inserted", delivered_new, 3 * PHASE_FLOWS));
      begin
        int lookups_before;
        lookups_before = table_lookups;
        send_flows(0, PHASE_FLOWS, 2 * FRAME_CENTICYCLES, 1'b0);
        wait_quiet();
        if (table_lookups - lookups_before != PHASE_FLOWS)
          fail($sformatf("%0d of %0d unwritten flows looked up in the table",
                         table_lookups - lookups_before, PHASE_FLOWS));
      end
      if (delivered_hit != PHASE_FLOWS)
        fail($sformatf("%0d of %0d unwritten flows found again", delivered_hit, PHASE_FLOWS));
      for (int flow = 0; flow < PHASE_FLOWS; flow++)
        if (flow_seen[flow] != 2) fail($sformatf("flow %0d delivered %0d times", flow, flow_seen[flow]));
    end else if (test_name == "hold_table") begin
      hold_table_run();
    end else begin
      send_flows(0, 3 * PHASE_FLOWS, 2 * FRAME_CENTICYCLES, 1'b1);
      wait_quiet();
      if (delivered_new != 3 * PHASE_FLOWS)
        fail($sformatf("%0d of %0d warm-up flows inserted", delivered_new, 3 * PHASE_FLOWS));

      measure("known flows", 0, 0, PHASE_FLOWS);
      measure("new flows", 3 * PHASE_FLOWS, PHASE_FLOWS, 0);
    end

    if (errors == 0) $display("PASS: tb_el_fcache_ftbl %s", test_name);
    else $fatal(1, "FAIL: tb_el_fcache_ftbl %s, %0d errors", test_name, errors);
    $finish;
  end

endmodule
