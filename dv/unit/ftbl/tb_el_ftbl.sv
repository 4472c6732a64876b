// ============================================================================
// tb_el_ftbl.sv : flow table testbench with DRAM and cache models
// ============================================================================

`timescale 1ns / 1ps

`include "el_defs.vh"
`include "el_ftbl_defs.vh"

// Testbench arithmetic mixes address, index and counter widths on purpose.
/* verilator lint_off WIDTH */
// The models update their state immediately inside clocked processes.
/* verilator lint_off BLKSEQ */
// Model state starts from its declared value.
/* verilator lint_off PROCASSINIT */
// The models look only at the fields they check.
/* verilator lint_off UNUSEDSIGNAL */

module tb_el_ftbl;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int FLOWS_LOG2 = 16;
  localparam int FLOWS = 48;
  localparam int TABLE_BUCKETS = 8;
  localparam int WATCHDOG = 2000000;
  localparam logic [EL_AXI_ADDR_W-1:0] SIG_BASE = 40'h01_0000_0000;
  localparam logic [EL_AXI_ADDR_W-1:0] SLOT_BASE = 40'h02_0000_0000;
  localparam logic [EL_BUCKET_W-1:0] BUCKET_MASK = (1 << (FLOWS_LOG2 - 1)) - 1;

  // ==========================================================================
  // Clock, reset, configuration
  // ==========================================================================
  logic clk;
  // The reset feeds asynchronous flops and the disable of the assertions.
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic [              1:0] cfg_untracked;
  logic [    EL_TIME_W-1:0] cfg_idle_timeout;
  logic [             15:0] cfg_sweep_rate;
  logic                     quiesce;
  logic [    EL_TIME_W-1:0] now;
  logic                     init_start;
  logic                     init_done;
  logic                     gen_dec_valid;
  logic [     EL_GEN_W-1:0] gen_dec_gen;
  logic [              4:0] cnt_inc;
  logic                     idle;

  // ==========================================================================
  // Ports
  // ==========================================================================
  logic                     req_valid;
  logic                     req_ready;
  logic [EL_FTQ_KIND_W-1:0] req_kind;
  logic [ EL_FTQ_TAG_W-1:0] req_tag;
  logic [     EL_KEY_W-1:0] req_key;
  logic [  EL_BUCKET_W-1:0] req_bucket1;
  logic [  EL_BUCKET_W-1:0] req_bucket2;
  logic [      EL_FP_W-1:0] req_fp;
  logic                     req_create;
  logic [    EL_SLOT_W-1:0] req_slot;
  logic [     EL_CTX_W-1:0] req_ctx;

  logic                     rsp_valid;
  logic                     rsp_ready;
  logic [EL_FTQ_KIND_W-1:0] rsp_kind;
  logic [ EL_FTQ_TAG_W-1:0] rsp_tag;
  logic [     EL_LKS_W-1:0] rsp_status;
  logic [    EL_SLOT_W-1:0] rsp_slot;
  logic [     EL_CTX_W-1:0] rsp_ctx;

  logic                     probe_valid;
  logic                     probe_ready;
  logic [      EL_FP_W-1:0] probe_fp;
  logic [    EL_SLOT_W-1:0] probe_slot;
  logic                     probe_rvalid;
  logic                     probe_hit;

  logic                     age_valid;
  logic                     age_ready;
  logic [     EL_KEY_W-1:0] age_key;
  logic [  EL_BUCKET_W-1:0] age_bucket1;
  logic [  EL_BUCKET_W-1:0] age_bucket2;
  logic [      EL_FP_W-1:0] age_fp;
  logic                     age_hold;
  logic                     age_dir;
  logic [     EL_AUX_W-1:0] age_aux;

  logic                     hold_valid;
  logic                     hold_ready;
  logic [    EL_SLOT_W-1:0] hold_slot;
  logic                     hold_dir;
  logic [     EL_AUX_W-1:0] hold_aux;

  logic                     evq_valid;
  logic                     evq_ready;
  logic [   EL_EVENT_W-1:0] evq_event;

  logic                     awvalid;
  logic                     awready;
  logic [ EL_AXI_FT_TAG_W-1:0] awtag;
  logic [EL_AXI_ADDR_W-1:0] awaddr;
  logic [ EL_AXI_LEN_W-1:0] awlen;
  logic                     wvalid;
  logic                     wready;
  logic [EL_AXI_DATA_W-1:0] wdata;
  logic [EL_AXI_STRB_W-1:0] wstrb;
  logic                     wlast;
  logic                     bvalid;
  logic                     bready;
  logic [ EL_AXI_FT_TAG_W-1:0] btag;
  logic [              1:0] bresp;
  logic                     arvalid;
  logic                     arready;
  logic [ EL_AXI_FT_TAG_W-1:0] artag;
  logic [EL_AXI_ADDR_W-1:0] araddr;
  logic [ EL_AXI_LEN_W-1:0] arlen;
  logic                     rvalid;
  logic                     rready;
  logic [ EL_AXI_FT_TAG_W-1:0] rtag;
  logic [EL_AXI_DATA_W-1:0] rdata;
  logic [              1:0] rresp;
  logic                     rlast;

  el_ftbl #(
      .FLOWS_LOG2(FLOWS_LOG2)
  ) el_ftbl (
      .clk             (clk),
      .rst_n           (rst_n),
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
      .evq_ready       (evq_ready),
      .evq_event       (evq_event),
      .cfg_sig_base    (SIG_BASE),
      .cfg_slot_base   (SLOT_BASE),
      .cfg_untracked   (cfg_untracked),
      .cfg_idle_timeout(cfg_idle_timeout),
      .cfg_sweep_rate  (cfg_sweep_rate),
      .quiesce         (quiesce),
      .tick            (1'b0),
      .now             (now),
      .init_start      (init_start),
      .init_done       (init_done),
      .gen_dec_valid   (gen_dec_valid),
      .gen_dec_gen     (gen_dec_gen),
      .cnt_inc         (cnt_inc),
      .idle            (idle)
  );

  el_axi_chk #(
      .ID_WIDTH  (EL_AXI_FT_TAG_W),
      .CLIENT_LSB(EL_AXI_FT_TAG_W)
  ) u_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awtag),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (3'd5),
      .awburst(2'b01),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (btag),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (artag),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (3'd5),
      .arburst(2'b01),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rtag),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  // ==========================================================================
  // Errors and watchdog
  // ==========================================================================
  int errors = 0;
  longint cycle = 0;
  longint watchdog_limit = WATCHDOG;
  string test_name;

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("watchdog: %0d queued, %0d outstanding, kick state %0d", send_queue.size(),
               outstanding.size(), el_ftbl.u_kick.kick_state_q);
      for (int op = 0; op < EL_FT_OPS; op++) begin
        if (el_ftbl.u_ops.op_phase[op] != EL_FT_FREE) $display("  operation %0d phase %0d", op, el_ftbl.u_ops.op_phase[op]);
      end
      $fatal(1, "FAIL %s: watchdog at cycle %0d", test_name, cycle);
    end
  end

  // ==========================================================================
  // DRAM model
  // ==========================================================================
  typedef struct {
    logic [EL_AXI_FT_TAG_W-1:0] tag;
    longint                  word;
    int                      beats;
    longint                  due;
    bit                      error;
    bit                      lands;
  } burst_t;

  typedef struct {
    logic [EL_AXI_FT_TAG_W-1:0] tag;
    longint                  due;
    bit                      error;
  } ack_t;

  // SLVERR injection: a number of bursts starting at a chosen word, after a
  // number of bursts to that word have passed; writes take two such rules
  longint read_error_word = -1;
  int     read_error_skip = 0;
  int     read_error_count = 1;
  longint write_error_word = -1;
  int     write_error_skip = 0;
  int     write_error_count = 1;
  longint second_error_word = -1;
  int     second_error_skip = 0;
  int     second_error_count = 1;
  int     read_errors = 0;
  int     write_errors = 0;
  // a failed write still lands in memory while this is set
  bit     write_error_lands = 0;
  int     latency_base = 8;
  // full speed drives every port and the read data without random stalls
  bit     full_speed = 0;
  int     latency_spread = 40;

  function automatic bit inject(input longint word, ref longint target, ref int skip, ref int count);
    if (word != target) return 0;
    if (skip > 0) begin
      skip--;
      return 0;
    end
    count--;
    if (count <= 0) begin
      target = -1;
      count  = 1;
    end
    return 1;
  endfunction

  logic   [EL_AXI_DATA_W-1:0] memory       [longint];
  burst_t                     reads        [$];
  burst_t                     writes       [$];
  ack_t                       acks         [$];
  burst_t                     active_read;
  bit                         read_busy = 0;
  int                         read_beat = 0;
  int                         write_beat = 0;
  int                         ready_percent = 70;
  int                         write_bursts [longint];

  function automatic int bursts_to(longint word);
    return write_bursts.exists(word) ? write_bursts[word] : 0;
  endfunction

  function automatic logic [EL_AXI_DATA_W-1:0] memory_word(longint word);
    if (memory.exists(word)) return memory[word];
    return {8{$urandom()}};
  endfunction

  function automatic bit tag_older(int position, logic [EL_AXI_FT_TAG_W-1:0] tag);
    for (int index = 0; index < position; index++) begin
      if (reads[index].tag == tag) return 1;
    end
    return 0;
  endfunction

  function automatic bit ack_older(int position, logic [EL_AXI_FT_TAG_W-1:0] tag);
    for (int index = 0; index < position; index++) begin
      if (acks[index].tag == tag) return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      acks.delete();
      read_busy  <= 0;
      rvalid     <= 1'b0;
      bvalid     <= 1'b0;
      arready    <= 1'b0;
      awready    <= 1'b0;
      wready     <= 1'b0;
      write_beat <= 0;
    end else begin
      // address channels
      if (arvalid && arready) begin
        burst_t burst;
        burst.tag = artag;
        burst.word = longint'(araddr >> 5);
        burst.beats = int'(arlen) + 1;
        burst.due = cycle + latency_base + longint'($urandom_range(0, latency_spread));
        burst.error = inject(burst.word, read_error_word, read_error_skip, read_error_count);
        if (burst.error) read_errors++;
        reads.push_back(burst);
      end
      if (awvalid && awready) begin
        burst_t burst;
        burst.tag = awtag;
        burst.word = longint'(awaddr >> 5);
        burst.beats = int'(awlen) + 1;
        burst.due = 0;
        burst.error = inject(burst.word, write_error_word, write_error_skip, write_error_count)
                      || inject(burst.word, second_error_word, second_error_skip, second_error_count);
        burst.lands = burst.error && write_error_lands;
        if (burst.error) write_errors++;
        write_bursts[burst.word] = bursts_to(burst.word) + 1;
        writes.push_back(burst);
      end
      arready <= ($urandom_range(0, 99) < ready_percent);
      awready <= ($urandom_range(0, 99) < ready_percent);

      // write data
      if (wvalid && wready) begin
        if (writes.size() == 0) begin
          fail("write data without an address");
        end else begin
          if (!writes[0].error || writes[0].lands) begin
            automatic logic [EL_AXI_DATA_W-1:0] merged = memory_word(writes[0].word + write_beat);
            for (int lane = 0; lane < EL_AXI_STRB_W; lane++)
              if (wstrb[lane]) merged[lane*8+:8] = wdata[lane*8+:8];
            memory[writes[0].word+write_beat] = merged;
          end
          if ((write_beat + 1 == writes[0].beats) != wlast) fail("write last flag misplaced");
          if (write_beat + 1 == writes[0].beats) begin
            ack_t ack;
            ack.tag = writes[0].tag;
            ack.due = cycle + 4 + longint'($urandom_range(0, 30));
            ack.error = writes[0].error;
            acks.push_back(ack);
            void'(writes.pop_front());
            write_beat <= 0;
          end else begin
            write_beat <= write_beat + 1;
          end
        end
      end
      wready <= ($urandom_range(0, 99) < ready_percent);

      // write responses, any order across tags
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        for (int index = 0; index < acks.size(); index++) begin
          if (acks[index].due <= cycle && !ack_older(index, acks[index].tag)
              && $urandom_range(0, 3) != 0) begin
            bvalid <= 1'b1;
            btag   <= acks[index].tag;
            bresp  <= acks[index].error ? 2'b10 : 2'b00;
            acks.delete(index);
            break;
          end
        end
      end

      // read data, any order across tags
      if (!rvalid || rready) begin
        rvalid <= 1'b0;
        if (!read_busy) begin
          for (int index = 0; index < reads.size(); index++) begin
            if (reads[index].due <= cycle && !tag_older(index, reads[index].tag)
                && (full_speed || $urandom_range(0, 2) != 0)) begin
              active_read = reads[index];
              reads.delete(index);
              read_busy = 1;
              read_beat = 0;
              break;
            end
          end
        end
        if (read_busy && (full_speed || $urandom_range(0, 4) != 0)) begin
          rvalid    <= 1'b1;
          rtag      <= active_read.tag;
          rdata     <= memory_word(active_read.word + read_beat);
          rresp     <= active_read.error ? 2'b10 : 2'b00;
          rlast     <= read_beat + 1 == active_read.beats;
          read_beat = read_beat + 1;
          if (read_beat == active_read.beats) read_busy = 0;
        end
      end
    end
  end

  // ==========================================================================
  // Flows and the reference table
  // ==========================================================================
  typedef enum int {
    FLOW_OFF,
    FLOW_LOOKUP,
    FLOW_ON
  } flow_state_t;

  logic        [     EL_KEY_W-1:0] flow_key      [FLOWS];
  logic        [      EL_FP_W-1:0] flow_fp       [FLOWS];
  logic        [  EL_BUCKET_W-1:0] flow_bucket1  [FLOWS];
  logic        [  EL_BUCKET_W-1:0] flow_bucket2  [FLOWS];
  flow_state_t                     flow_state    [FLOWS];
  logic        [    EL_SLOT_W-1:0] flow_slot     [FLOWS];
  logic        [     EL_CTX_W-1:0] flow_ctx      [FLOWS];
  int                              flow_pending  [FLOWS];

  bit                              table_valid   [TABLE_BUCKETS*4];
  int                              table_flow    [TABLE_BUCKETS*4];
  logic        [     EL_CTX_W-1:0] table_ctx     [TABLE_BUCKETS*4];
  bit                              table_written [TABLE_BUCKETS*4];
  bit                              table_gen     [TABLE_BUCKETS*4];
  bit                              table_held    [TABLE_BUCKETS*4];
  // slots whose loss the table keeps on chip, with the answer's marks
  bit                              table_lost    [TABLE_BUCKETS*4];
  bit                              lost_gen      [TABLE_BUCKETS*4];
  bit                              lost_held     [TABLE_BUCKETS*4];

  function automatic logic [EL_BUCKET_W-1:0] distance(logic [EL_FP_W-1:0] fp);
    logic [EL_BUCKET_W-1:0] value = (fp[22:0] ^ fp[46:24]) & BUCKET_MASK;
    return (value == 0) ? 1 : value;
  endfunction

  task automatic make_flows();
    for (int flow = 0; flow < FLOWS; flow++) begin
      logic [22:0] high = 23'($urandom());
      logic [EL_BUCKET_W-1:0] step = EL_BUCKET_W'($urandom_range(1, TABLE_BUCKETS - 1));
      logic [22:0] low = high ^ {8'($urandom()), step[14:0]};
      flow_fp[flow] = {1'($urandom()), high, 1'($urandom()), low};
      flow_bucket1[flow] = EL_BUCKET_W'($urandom_range(0, TABLE_BUCKETS - 1));
      flow_bucket2[flow] = flow_bucket1[flow] ^ distance(flow_fp[flow]);
      for (int word = 0; word < 10; word++) flow_key[flow][word*32+:32] = $urandom();
      flow_key[flow][EL_KEY_W-1:288] = 9'($urandom());
      flow_state[flow] = FLOW_OFF;
      flow_pending[flow] = 0;
    end
    // An insert writes only the key half, so every context half starts with
    // the data of an earlier flow.
    for (int slot = 0; slot < TABLE_BUCKETS * 4; slot++) begin
      longint base = longint'((SLOT_BASE >> 5) + slot * 4);
      table_valid[slot] = 0;
      table_written[slot] = 0;
      table_lost[slot] = 0;
      table_ctx[slot] = random_ctx(0);
      memory[base+2] = table_ctx[slot][0+:EL_AXI_DATA_W];
      memory[base+3] = table_ctx[slot][EL_AXI_DATA_W+:EL_AXI_DATA_W];
    end
  endtask

  function automatic logic [EL_CTX_W-1:0] random_ctx(bit held);
    logic [EL_CTX_W-1:0] value;
    for (int word = 0; word < 16; word++) value[word*32+:32] = $urandom();
    value[EL_CTX_SEEN_LSB+:EL_TIME_W] = now;
    value[EL_CTX_TCP0_LSB+EL_TCPS_HELD_LSB+:4] = held ? 4'd2 : 4'd0;
    value[EL_CTX_TCP1_LSB+EL_TCPS_HELD_LSB+:4] = 4'd0;
    return value;
  endfunction

  // Context answered for a flow whose entry says that its context half was
  // never written
  function automatic logic [EL_CTX_W-1:0] lost_ctx(bit gen, bit held);
    logic [EL_CTX_W-1:0] value = '0;
    value[EL_CTX_GEN_LSB]   = gen;
    value[EL_CTX_LOST]      = 1'b1;
    value[EL_CTX_LOST_LIST] = held;
    return value;
  endfunction

  // entry fields of a write-back that passed
  task automatic table_written_by(input int slot, input logic [EL_CTX_W-1:0] ctx);
    table_ctx[slot] = ctx;
    table_written[slot] = 1;
    table_lost[slot] = 0;
    table_gen[slot] = ctx[EL_CTX_GEN_LSB];
    table_held[slot] = |ctx[EL_CTX_TCP0_LSB+EL_TCPS_HELD_LSB+:4] || |ctx[EL_CTX_TCP1_LSB+EL_TCPS_HELD_LSB+:4];
  endtask

  function automatic int table_find(int flow);
    for (int side = 0; side < 2; side++) begin
      int bucket = int'(side == 0 ? flow_bucket1[flow] : flow_bucket2[flow]);
      for (int entry = 0; entry < 4; entry++) begin
        if (table_valid[bucket*4+entry] && table_flow[bucket*4+entry] == flow) return bucket * 4 + entry;
      end
    end
    return -1;
  endfunction

  function automatic int table_space(int flow);
    for (int side = 0; side < 2; side++) begin
      int bucket = int'(side == 0 ? flow_bucket1[flow] : flow_bucket2[flow]);
      for (int entry = 0; entry < 4; entry++) begin
        if (!table_valid[bucket*4+entry]) return bucket * 4 + entry;
      end
    end
    return -1;
  endfunction

  function automatic bit would_kick_pending();
    foreach (outstanding[index]) if (outstanding[index].kick) return 1;
    return 0;
  endfunction

  function automatic bit would_kick(int flow, bit create);
    return table_find(flow) < 0 && (create || cfg_untracked == 2'd0) && table_space(flow) < 0;
  endfunction

  function automatic logic [EL_BUCKET_W-1:0] other_bucket(int flow, int bucket);
    return (int'(flow_bucket1[flow]) == bucket) ? flow_bucket2[flow] : flow_bucket1[flow];
  endfunction

  // A relocation is checked against the table it started from: every flow is
  // kept once in one of its buckets with its context, only flows that are off
  // chip move, and the new flow takes the answered slot.
  task automatic resync_after_kick(input int inserted, input logic [EL_SLOT_W-1:0] slot);
    bit                  old_valid[TABLE_BUCKETS*4];
    int                  old_flow [TABLE_BUCKETS*4];
    logic [EL_CTX_W-1:0] old_ctx  [TABLE_BUCKETS*4];
    int                  seen     [FLOWS];
    for (int index = 0; index < TABLE_BUCKETS * 4; index++) begin
      old_valid[index] = table_valid[index];
      old_flow[index] = table_flow[index];
      old_ctx[index] = table_ctx[index];
      table_valid[index] = 0;
    end
    for (int flow = 0; flow < FLOWS; flow++) seen[flow] = 0;
    for (int bucket = 0; bucket < TABLE_BUCKETS; bucket++) begin
      logic [EL_AXI_DATA_W-1:0] block = signature_block(bucket);
      for (int entry = 0; entry < 4; entry++) begin
        logic [63:0] word = block[entry*64+:64];
        int index = bucket * 4 + entry;
        if (word[EL_SIGE_VALID]) begin
          int flow = -1;
          longint base = longint'((SLOT_BASE >> 5) + index * 4);
          for (int candidate = 0; candidate < FLOWS; candidate++) begin
            if (flow_fp[candidate] == word[EL_SIGE_FP_LSB+:EL_FP_W]) flow = candidate;
          end
          if (flow < 0) begin
            fail($sformatf("slot %0d holds an unknown fingerprint after a kick-out", index));
            continue;
          end
          seen[flow]++;
          if (bucket != int'(flow_bucket1[flow]) && bucket != int'(flow_bucket2[flow]))
            fail($sformatf("flow %0d moved outside its buckets", flow));
          table_valid[index] = 1;
          table_flow[index] = flow;
          table_ctx[index] = {memory_word(base + 3), memory_word(base + 2)};
          table_written[index] = word[EL_SIGE_WRITTEN];
          table_gen[index] = word[EL_SIGE_GEN_LSB];
          table_held[index] = word[EL_SIGE_HELD];
          if ({memory_word(base + 1), memory_word(base)} != {{(512 - EL_KEY_W) {1'b0}}, flow_key[flow]})
            fail($sformatf("flow %0d key damaged by a move", flow));
          if (flow == inserted) begin
            if (index != int'(slot)) fail("new flow not in its answered slot");
          end else begin
            int previous = -1;
            for (int old = 0; old < TABLE_BUCKETS * 4; old++) begin
              if (old_valid[old] && old_flow[old] == flow) previous = old;
            end
            if (previous < 0) fail($sformatf("flow %0d appeared during a kick-out", flow));
            else begin
              if (table_ctx[index] != old_ctx[previous]) fail($sformatf("flow %0d context damaged by a move", flow));
              if (previous != index && (flow_state[flow] != FLOW_OFF || flow_pending[flow] != 0))
                fail($sformatf("flow %0d moved while on chip", flow));
            end
          end
        end
      end
    end
    for (int old = 0; old < TABLE_BUCKETS * 4; old++) begin
      if (old_valid[old] && seen[old_flow[old]] != 1) fail($sformatf("flow %0d lost or doubled by a kick-out", old_flow[old]));
    end
    if (seen[inserted] != 1) fail("new flow missing after a kick-out");
  endtask

  // ==========================================================================
  // Requests and expected responses
  // ==========================================================================
  typedef struct {
    logic [EL_FTQ_KIND_W-1:0] kind;
    int                       flow;
    bit                       create;
    logic [EL_SLOT_W-1:0]     slot;
    logic [EL_CTX_W-1:0]      ctx;
    logic [EL_LKS_W-1:0]      status;
    longint                   order;
    bit                       kick;
    bit                       error;
    bit                       raw;
    logic [EL_KEY_W-1:0]      raw_key;
    logic [EL_FP_W-1:0]       raw_fp;
    logic [EL_BUCKET_W-1:0]   raw_bucket1;
    logic [EL_BUCKET_W-1:0]   raw_bucket2;
    int                       bucket_a;
    int                       bucket_b;
    longint                   offered;
  } request_t;

  request_t send_queue [$];
  request_t outstanding[$];
  longint   order_next = 0;
  int       count_new = 0;
  int       count_lost = 0;
  int       count_full = 0;
  int       count_delete = 0;
  int       count_aged_delete = 0;
  int       count_responses = 0;
  int       count_error_full = 0;

  // Expected values come from the reference table in request order, which is
  // the order in which the table accepts requests.
  task automatic request(input logic [EL_FTQ_KIND_W-1:0] kind, input int flow, input bit create,
                         input logic [EL_CTX_W-1:0] ctx);
    request_t item;
    int       slot;
    item.kind = kind;
    item.flow = flow;
    item.create = create;
    item.ctx = ctx;
    item.order = order_next++;
    item.status = EL_LKS_HIT;
    item.kick = 0;
    item.error = 0;
    item.raw = 0;
    item.slot = flow_slot[flow];
    if (kind == EL_FTQ_LOOKUP) begin
      item.bucket_a = int'(flow_bucket1[flow]);
      item.bucket_b = int'(flow_bucket2[flow]);
      slot = table_find(flow);
      if (slot >= 0 && table_lost[slot]) begin
        item.status = EL_LKS_NEW;
        item.slot = EL_SLOT_W'(slot);
        item.ctx = lost_ctx(lost_gen[slot], lost_held[slot]);
      end else if (slot >= 0 && !table_written[slot]) begin
        item.status = EL_LKS_NEW;
        item.slot = EL_SLOT_W'(slot);
        item.ctx = lost_ctx(table_gen[slot], table_held[slot]);
      end else if (slot >= 0) begin
        item.status = EL_LKS_HIT;
        item.slot = EL_SLOT_W'(slot);
        item.ctx = table_ctx[slot];
      end else if (!create && cfg_untracked != 2'd0) begin
        item.status = EL_LKS_ABSENT;
      end else begin
        slot = table_space(flow);
        if (slot >= 0) begin
          item.status = EL_LKS_NEW;
          item.slot = EL_SLOT_W'(slot);
          item.ctx = '0;
          table_valid[slot] = 1;
          table_flow[slot] = flow;
          table_written[slot] = 0;
          table_gen[slot] = 0;
          table_held[slot] = 0;
        end else begin
          item.status = EL_LKS_FULL;
          item.kick = 1;
        end
      end
    end else begin
      item.bucket_a = int'(flow_slot[flow] >> 2);
      item.bucket_b = item.bucket_a;
      if (!table_valid[flow_slot[flow]] || table_flow[flow_slot[flow]] != flow) begin
        fail($sformatf("testbench sent a request for slot %0d that flow %0d does not own",
                       flow_slot[flow], flow));
      end
      if (kind == EL_FTQ_WRITE) table_written_by(int'(flow_slot[flow]), ctx);
      else begin
        table_valid[flow_slot[flow]] = 0;
        table_lost[flow_slot[flow]] = 0;
      end
    end
    flow_pending[flow]++;
    send_queue.push_back(item);
    outstanding.push_back(item);
  endtask

  // request driver
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else begin
      if (req_valid && req_ready) begin
        if (flood_mode) flood_accepted(send_queue[0]);
        void'(send_queue.pop_front());
        req_valid <= 1'b0;
      end
      if ((!req_valid || req_ready) && send_queue.size() > 0 && (full_speed || $urandom_range(0, 3) != 0)) begin
        automatic request_t item = send_queue[0];
        req_valid   <= 1'b1;
        req_kind    <= item.kind;
        req_tag     <= EL_FTQ_TAG_W'(item.flow);
        req_key     <= item.raw ? item.raw_key : flow_key[item.flow];
        req_bucket1 <= item.raw ? item.raw_bucket1 : flow_bucket1[item.flow];
        req_bucket2 <= item.raw ? item.raw_bucket2 : flow_bucket2[item.flow];
        req_fp      <= item.raw ? item.raw_fp : flow_fp[item.flow];
        req_create  <= item.create;
        req_slot    <= item.slot;
        req_ctx     <= item.ctx;
      end
    end
  end

  // response checker
  bit hold_responses = 0;
  int answered[$];
  bit fill_mode = 0;
  bit flood_mode = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_ready <= 1'b0;
    end else begin
      rsp_ready <= !hold_responses && (full_speed || $urandom_range(0, 3) != 0);
      if (rsp_valid && rsp_ready && !fill_mode && !flood_mode) begin
        automatic int found = -1;
        count_responses++;
        for (int index = 0; index < outstanding.size(); index++) begin
          if (outstanding[index].kind == rsp_kind && outstanding[index].flow == int'(rsp_tag)) begin
            found = index;
            break;
          end
        end
        if (found < 0) begin
          fail($sformatf("unexpected response kind %0d tag %0d", rsp_kind, rsp_tag));
        end else begin
          automatic request_t item = outstanding[found];
          // An insert that waits for the kick-out engine holds its buckets
          // against no later request, which may therefore answer first.
          for (int index = 0; index < found; index++) begin
            if (outstanding[index].kick) continue;
            if (outstanding[index].bucket_a == item.bucket_a || outstanding[index].bucket_a == item.bucket_b
                || outstanding[index].bucket_b == item.bucket_a || outstanding[index].bucket_b == item.bucket_b) begin
              fail($sformatf("response for flow %0d overtook an earlier request on its buckets", item.flow));
            end
          end
          if (item.kind == EL_FTQ_LOOKUP && item.kick && rsp_status == EL_LKS_NEW) begin
            count_kicked++;
            count_new++;
            resync_after_kick(item.flow, rsp_slot);
            flow_state[item.flow] = FLOW_ON;
            flow_slot[item.flow] = rsp_slot;
            flow_ctx[item.flow] = rsp_ctx;
            if (rsp_ctx != '0) fail("relocated insert answered a non-zero context");
          end else if (item.kind == EL_FTQ_LOOKUP) begin
            if (rsp_status != item.status) begin
              fail($sformatf("flow %0d status %0d, expected %0d", item.flow, rsp_status, item.status));
            end else if (item.status == EL_LKS_HIT || item.status == EL_LKS_NEW) begin
              if (rsp_slot != item.slot) fail($sformatf("flow %0d slot %0d, expected %0d", item.flow, rsp_slot, item.slot));
              if (rsp_ctx != item.ctx) fail($sformatf("flow %0d context differs", item.flow));
            end else if (item.status == EL_LKS_FULL
                         && rsp_slot != EL_SLOT_W'(item.error ? EL_FTQ_FULL_ERROR : EL_FTQ_FULL_REFUSED)) begin
              fail($sformatf("flow %0d FULL with slot field %0d, error %0d", item.flow, rsp_slot, item.error));
            end
            if (rsp_status == EL_LKS_NEW && !rsp_ctx[EL_CTX_LOST]) count_new++;
            if (rsp_status == EL_LKS_NEW && rsp_ctx[EL_CTX_LOST]) count_lost++;
            if (rsp_status == EL_LKS_FULL && !item.error) count_full++;
            if (rsp_status == EL_LKS_FULL && item.error) count_error_full++;
            if (rsp_status == EL_LKS_HIT || rsp_status == EL_LKS_NEW) begin
              flow_state[item.flow] = FLOW_ON;
              flow_slot[item.flow] = rsp_slot;
              flow_ctx[item.flow] = rsp_ctx;
            end else begin
              flow_state[item.flow] = FLOW_OFF;
            end
          end else if (item.kind == EL_FTQ_DELETE) begin
            // the create bit of a delete marks a flow removed by aging
            if (!item.error && item.create) count_aged_delete++;
            else if (!item.error) count_delete++;
          end
          answered.push_back(item.flow);
          flow_pending[item.flow]--;
          outstanding.delete(found);
        end
      end
    end
  end

  // ==========================================================================
  // Probe, aged flows, events, counters
  // ==========================================================================
  int count_probe_hit = 0;
  int count_probe_miss = 0;
  int count_events = 0;
  int count_merged = 0;
  int events_waiting = 0;
  bit event_taken = 0;
  bit event_stall = 0;
  int count_insert_pulses = 0;
  int count_full_pulses = 0;
  int count_delete_pulses = 0;
  int count_aged_pulses = 0;
  int count_gen_dec = 0;
  int count_moves = 0;
  int count_kicked = 0;
  logic [EL_GEN_W-1:0] last_gen_dec;
  logic [EL_CTX_W-1:0] idle_ctx;
  int aged_loads [$];

  typedef struct {
    int                     flow;
    logic [EL_BUCKET_W-1:0] bucket1;
    logic                   dir;
    logic [   EL_AUX_W-1:0] aux;
  } hold_seen_t;
  hold_seen_t hold_seen [$];

  // el_fcache takes the age port only with a free miss entry, and every
  // lookup it has sent holds one until its answer
  localparam int MISS_ENTRIES = 32;
  bit age_needs_entry = 0;

  function automatic int lookups_open();
    int count = 0;
    foreach (outstanding[index]) if (outstanding[index].kind == EL_FTQ_LOOKUP) count++;
    return count;
  endfunction

  function automatic bit on_chip(logic [EL_FP_W-1:0] fp);
    for (int flow = 0; flow < FLOWS; flow++) begin
      if (flow_fp[flow] == fp) return flow_state[flow] != FLOW_OFF || flow_pending[flow] != 0;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_ready  <= 1'b0;
      probe_rvalid <= 1'b0;
      age_ready    <= 1'b0;
      evq_ready    <= 1'b0;
      events_waiting = 0;
      event_taken    = 0;
    end else begin
      probe_rvalid <= 1'b0;
      probe_ready  <= full_speed || $urandom_range(0, 1) != 0;
      if (probe_valid && probe_ready) begin
        probe_rvalid <= 1'b1;
        probe_hit    <= on_chip(probe_fp);
        if (on_chip(probe_fp)) count_probe_hit++;
        else count_probe_miss++;
      end
      age_ready <= ($urandom_range(0, 1) != 0) && (!age_needs_entry || lookups_open() < MISS_ENTRIES);
      if (age_valid && age_ready) begin
        automatic int match = -1;
        for (int flow = 0; flow < FLOWS; flow++) if (flow_fp[flow] == age_fp) match = flow;
        if (match < 0) fail("aged load for an unknown fingerprint");
        else begin
          if (age_key != flow_key[match]) fail("aged load key differs");
          if (!((age_bucket1 == flow_bucket1[match] && age_bucket2 == flow_bucket2[match])
                || (age_bucket1 == flow_bucket2[match] && age_bucket2 == flow_bucket1[match])))
            fail("aged load buckets differ");
          if (age_hold) hold_seen.push_back('{flow: match, bucket1: age_bucket1, dir: age_dir,
                                               aux: age_aux});
          else aged_loads.push_back(match);
        end
      end
      // A refusal made while EL_FT_EVENTS records wait for the port writes
      // none. The count pulse lags its refusal by a cycle, so the record
      // taken in that cycle is applied after it.
      if (cnt_inc[2]) begin
        if (events_waiting == EL_FT_EVENTS) count_merged++;
        else events_waiting++;
      end
      if (event_taken) events_waiting--;
      event_taken = evq_valid && evq_ready;
      evq_ready <= !event_stall && (full_speed || $urandom_range(0, 1) != 0);
      if (evq_valid && evq_ready) begin
        count_events++;
        if (evq_event[EL_EV_TYPE_LSB+:8] != EL_EVT_TABLE_FULL) fail("unexpected event type");
      end
      if (cnt_inc[0]) count_insert_pulses++;
      if (cnt_inc[2]) count_full_pulses++;
      if (cnt_inc[3]) count_delete_pulses++;
      if (cnt_inc[4]) count_aged_pulses++;
      if (gen_dec_valid) begin
        count_gen_dec++;
        last_gen_dec = gen_dec_gen;
      end
      if (cnt_inc[1]) count_moves++;
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drained();
    int guard = 0;
    while ((send_queue.size() != 0 || outstanding.size() != 0 || req_valid) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000) fail("requests never drained");
  endtask

  task automatic initialize();
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(3);
    if (req_ready) fail("request accepted before the table is cleared");
    @(negedge clk);
    init_start = 1'b1;
    @(negedge clk);
    init_start = 1'b0;
    while (!init_done) @(posedge clk);
    wait_cycles(2);
  endtask

  // The DRAM check runs in one process so that its unrolled loops are
  // compiled once, not at every place that asks for it.
  bit check_pending = 0;

  task automatic check_memory();
    check_pending = 1;
    wait (!check_pending);
  endtask

  always @(posedge clk) begin
    if (check_pending) begin
      check_memory_now();
      check_pending = 0;
    end
  end

  task automatic check_memory_now();
    for (int bucket = 0; bucket < TABLE_BUCKETS; bucket++) begin
      logic [EL_AXI_DATA_W-1:0] block = memory_word(longint'((SIG_BASE >> 5) + bucket));
      for (int entry = 0; entry < 4; entry++) begin
        int slot = bucket * 4 + entry;
        logic [63:0] word = block[entry*64+:64];
        if (word[EL_SIGE_VALID] != table_valid[slot]) begin
          fail($sformatf("slot %0d valid %0d in DRAM, expected %0d", slot, word[EL_SIGE_VALID], table_valid[slot]));
        end else if (table_valid[slot]) begin
          int flow = table_flow[slot];
          longint base = longint'((SLOT_BASE >> 5) + slot * 4);
          if (word[EL_SIGE_FP_LSB+:EL_FP_W] != flow_fp[flow]) fail($sformatf("slot %0d fingerprint differs", slot));
          if ({memory_word(base + 1), memory_word(base)} != {{(512 - EL_KEY_W) {1'b0}}, flow_key[flow]})
            fail($sformatf("slot %0d key differs", slot));
          if ({memory_word(base + 3), memory_word(base + 2)} != table_ctx[slot])
            fail($sformatf("slot %0d context differs", slot));
          if (word[EL_SIGE_WRITTEN] != table_written[slot])
            fail($sformatf("slot %0d written bit %0d, expected %0d", slot, word[EL_SIGE_WRITTEN],
                           table_written[slot]));
          else if (table_written[slot] && (word[EL_SIGE_GEN_LSB] != table_gen[slot]
                                           || word[EL_SIGE_HELD] != table_held[slot]))
            fail($sformatf("slot %0d generation or held bit differs", slot));
        end
      end
    end
  endtask

  function automatic logic [EL_AXI_DATA_W-1:0] signature_block(int bucket);
    return memory_word(longint'((SIG_BASE >> 5) + bucket));
  endfunction

  // random traffic with races between write-backs, deletes and lookups
  bit abort_traffic = 0;

  task automatic run_random(input int steps);
    for (int step = 0; step < steps && !abort_traffic; step++) begin
      int flow = $urandom_range(0, FLOWS - 1);
      int action = $urandom_range(0, 9);
      if (step % 250 == 0) begin
        wait_drained();
        cfg_untracked = (step % 500 == 0) ? 2'd0 : 2'd1;
      end
      case (flow_state[flow])
        FLOW_OFF: begin
          if (flow_pending[flow] <= 1) begin
            bit create = $urandom_range(0, 4) != 0;
            if (would_kick(flow, create)) begin
              wait_drained();
              if (flow_state[flow] != FLOW_OFF) continue;
            end
            flow_state[flow] = FLOW_LOOKUP;
            request(EL_FTQ_LOOKUP, flow, create, '0);
            if (would_kick_pending()) wait_drained();
          end
        end
        FLOW_ON: begin
          if (action < 4) begin
            flow_ctx[flow] = random_ctx(0);
          end else if (action < 8) begin
            flow_state[flow] = FLOW_OFF;
            request(EL_FTQ_WRITE, flow, 0, flow_ctx[flow]);
            if (action == 7) begin
              flow_state[flow] = FLOW_LOOKUP;
              request(EL_FTQ_LOOKUP, flow, 0, '0);
            end
          end else begin
            flow_state[flow] = FLOW_OFF;
            request(EL_FTQ_DELETE, flow, 0, '0);
            if (action == 9) begin
              flow_state[flow] = FLOW_LOOKUP;
              request(EL_FTQ_LOOKUP, flow, 1, '0);
            end
          end
        end
        default: ;
      endcase
      wait_cycles($urandom_range(0, 3));
      while (send_queue.size() > 8 && !abort_traffic) @(posedge clk);
    end
    if (!abort_traffic) wait_drained();
  endtask

  // Reset in mid-traffic, with a request waiting in the first cycle after it:
  // nothing is accepted until the table has been cleared again.
  task automatic run_reset();
    fork
      run_random(100000);
    join_none
    wait_cycles(3000);
    abort_traffic = 1;
    @(negedge clk);
    rst_n = 1'b0;
    send_queue.delete();
    outstanding.delete();
    for (int flow = 0; flow < FLOWS; flow++) begin
      flow_state[flow] = FLOW_OFF;
      flow_pending[flow] = 0;
    end
    for (int slot = 0; slot < TABLE_BUCKETS * 4; slot++) begin
      table_valid[slot] = 0;
      table_lost[slot] = 0;
    end
    wait_cycles(5);
    abort_traffic = 0;
    count_new = 0;
    count_full = 0;
    count_delete = 0;
    count_insert_pulses = 0;
    count_full_pulses = 0;
    count_delete_pulses = 0;
    count_events = 0;
    count_merged = 0;
    cfg_untracked = 2'd0;
    request(EL_FTQ_LOOKUP, 0, 1, '0);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (20) begin
      @(posedge clk);
      if (req_ready) fail("request accepted before the clear after reset");
    end
    @(negedge clk);
    init_start = 1'b1;
    @(negedge clk);
    init_start = 1'b0;
    while (!init_done) begin
      @(posedge clk);
      if (req_ready && !init_done) fail("request accepted during the clear");
    end
    wait_drained();
    if (flow_state[0] != FLOW_ON) fail("first request after reset not served");
    run_random(800);
    wait_cycles(100);
    check_memory();
  endtask

  // Murphi counterexample: a lookup behind a delete must see the delete
  task automatic run_delete_then_lookup();
    for (int round = 0; round < 20; round++) begin
      int flow = round % FLOWS;
      request(EL_FTQ_LOOKUP, flow, 1, '0);
      wait_drained();
      if (flow_state[flow] != FLOW_ON) continue;
      flow_state[flow] = FLOW_OFF;
      request(EL_FTQ_DELETE, flow, round[0], '0);
      request(EL_FTQ_LOOKUP, flow, 1, '0);
      wait_drained();
      if (flow_state[flow] == FLOW_ON) begin
        flow_state[flow] = FLOW_OFF;
        request(EL_FTQ_WRITE, flow, 0, random_ctx(0));
        wait_drained();
      end
    end
    wait_cycles(20);
    if (count_aged_delete == 0) fail("no aged delete answered");
    if (count_aged_pulses != count_aged_delete) fail("aged counter differs from aged deletes");
  endtask

  // A write-back writes its own signature entry alone under a byte strobe,
  // so it reads nothing and ends one write round trip after it is accepted,
  // while the other entries of its block keep their values.
  bit                     strobe_watch = 0;
  int                     strobe_reads;
  int                     strobe_partial;
  logic [EL_AXI_STRB_W-1:0] strobe_seen;

  always @(posedge clk) begin
    if (strobe_watch && rst_n) begin
      if (arvalid && arready) strobe_reads++;
      if (wvalid && wready && wstrb != '1) begin
        strobe_partial++;
        strobe_seen = wstrb;
      end
    end
  end

  function automatic logic [7:0] epoch_of(input logic [31:0] time_value);
    int top = 0;
    int shift;
    for (int bit_index = 0; bit_index < 32; bit_index++) if (cfg_idle_timeout[bit_index]) top = bit_index;
    shift = (top >= 7) ? top - 6 : 0;
    return 8'(time_value >> shift);
  endfunction

  task automatic run_writeback_strobe();
    latency_base   = 60;
    latency_spread = 0;
    ready_percent  = 100;
    for (int flow = 0; flow < 4; flow++) begin
      place_flow(flow, 2, 3 + flow);
      request(EL_FTQ_LOOKUP, flow, 1, '0);
      wait_drained();
      if (flow_state[flow] != FLOW_ON) fail($sformatf("flow %0d not inserted", flow));
    end
    for (int round = 0; round < 8; round++) begin
      int flow = (round * 3) % 4;
      int slot = table_find(flow);
      int entry = slot % 4;
      longint start;
      logic [EL_AXI_DATA_W-1:0] block_before;
      logic [EL_AXI_DATA_W-1:0] block_after;
      logic [EL_CTX_W-1:0] ctx;
      logic [63:0] expected = '0;
      if (slot < 0 || slot / 4 != 2) begin
        fail($sformatf("flow %0d not in bucket 2", flow));
        continue;
      end
      now = now + 32'(37 + 11 * round);
      ctx = random_ctx(round[0]);
      ctx[EL_CTX_GEN_LSB] = round[1];
      expected[EL_SIGE_VALID] = 1'b1;
      expected[EL_SIGE_WRITTEN] = 1'b1;
      expected[EL_SIGE_HELD] = round[0];
      expected[EL_SIGE_GEN_LSB] = round[1];
      expected[EL_SIGE_AGE_LSB+:EL_SIGE_AGE_W] = epoch_of(now);
      expected[EL_SIGE_FP_LSB+:EL_FP_W] = flow_fp[flow];
      block_before = signature_block(2);
      strobe_reads = 0;
      strobe_partial = 0;
      strobe_seen = '0;
      strobe_watch = 1;
      start = cycle;
      flow_state[flow] = FLOW_OFF;
      request(EL_FTQ_WRITE, flow, 0, ctx);
      wait_drained();
      strobe_watch = 0;
      block_after = signature_block(2);
      if (strobe_reads != 0) fail($sformatf("write-back %0d read DRAM %0d times", round, strobe_reads));
      if (cycle - start > longint'(latency_base))
        fail($sformatf("write-back %0d took %0d cycles, a read takes %0d", round, cycle - start, latency_base));
      if (strobe_partial != 1 || strobe_seen != EL_AXI_STRB_W'(64'hff << (8 * entry)))
        fail($sformatf("write-back %0d: %0d partial beats, strobe %h for entry %0d", round, strobe_partial,
                       strobe_seen, entry));
      for (int other = 0; other < 4; other++) begin
        if (other == entry && block_after[other*64+:64] != expected)
          fail($sformatf("write-back %0d: entry %h, expected %h", round, block_after[other*64+:64], expected));
        if (other != entry && block_after[other*64+:64] != block_before[other*64+:64])
          fail($sformatf("write-back %0d changed entry %0d", round, other));
      end
      request(EL_FTQ_LOOKUP, flow, 0, '0);
      wait_drained();
      if (flow_state[flow] != FLOW_ON) fail($sformatf("flow %0d lost block_after its write-back", flow));
    end
    check_memory_now();
    $display("writeback_strobe: 8 write-backs, no reads, one strobed entry each");
  endtask

  // Murphi counterexample: a delete may not pass the write-back before it
  task automatic run_writeback_delete_order();
    cfg_untracked = 2'd1;
    for (int round = 0; round < 20; round++) begin
      int flow = round % FLOWS;
      request(EL_FTQ_LOOKUP, flow, 1, '0);
      wait_drained();
      if (flow_state[flow] != FLOW_ON) continue;
      flow_state[flow] = FLOW_OFF;
      request(EL_FTQ_WRITE, flow, 0, random_ctx(0));
      request(EL_FTQ_LOOKUP, flow, 0, '0);
      wait_drained();
      if (flow_state[flow] != FLOW_ON) begin
        fail("lookup behind a write-back missed the flow");
        continue;
      end
      flow_state[flow] = FLOW_OFF;
      request(EL_FTQ_WRITE, flow, 0, random_ctx(0));
      request(EL_FTQ_DELETE, flow, 0, '0);
      request(EL_FTQ_LOOKUP, flow, 0, '0);
      wait_drained();
    end
  endtask

  // A write-back holds bucket 0 while nine inserts on bucket 0 arrive behind
  // it: eight take the lock waits, the ninth stays at the head of the queue,
  // and inserts on other buckets sent between them are answered first. The
  // response checker fails any answer that overtakes an earlier request on
  // its buckets, and the reference table any slot given out of order.
  localparam int LOCK_HOLDER = 0;
  localparam int LOCK_SHARED = 9;
  localparam int LOCK_OTHERS = 8;

  int  lock_waits_peak = 0;
  bit  lock_sampling = 0;

  always @(posedge clk) begin
    if (lock_sampling && $countones(el_ftbl.u_lock.op_waiting) > lock_waits_peak)
      lock_waits_peak = $countones(el_ftbl.u_lock.op_waiting);
  end

  task automatic run_lock_wait();
    int shared_last;
    int other_first;
    cfg_untracked = 2'd1;
    latency_base = 200;
    latency_spread = 0;
    full_speed = 1;
    place_flow(LOCK_HOLDER, 0, 1);
    for (int index = 0; index < LOCK_SHARED; index++)
      place_flow(1 + index, 0, (index < 5) ? 1 : 2);
    for (int index = 0; index < LOCK_OTHERS; index++)
      place_flow(1 + LOCK_SHARED + index, (index < 4) ? 4 : 6, (index < 4) ? 5 : 7);

    request(EL_FTQ_LOOKUP, LOCK_HOLDER, 1, '0);
    wait_drained();
    if (flow_state[LOCK_HOLDER] != FLOW_ON) fail("the holder was not inserted");
    flow_state[LOCK_HOLDER] = FLOW_OFF;

    answered.delete();
    lock_sampling = 1;
    request(EL_FTQ_WRITE, LOCK_HOLDER, 0, random_ctx(0));
    for (int index = 0; index < LOCK_SHARED - 1; index++)
      request(EL_FTQ_LOOKUP, 1 + index, 1, '0);
    for (int index = 0; index < LOCK_OTHERS / 2; index++)
      request(EL_FTQ_LOOKUP, 1 + LOCK_SHARED + index, 1, '0);
    request(EL_FTQ_LOOKUP, LOCK_SHARED, 1, '0);
    for (int index = LOCK_OTHERS / 2; index < LOCK_OTHERS; index++)
      request(EL_FTQ_LOOKUP, 1 + LOCK_SHARED + index, 1, '0);
    wait_drained();
    lock_sampling = 0;

    shared_last = -1;
    other_first = -1;
    foreach (answered[position]) begin
      if (answered[position] >= 1 && answered[position] <= LOCK_SHARED - 1) shared_last = position;
      if (answered[position] > LOCK_SHARED && other_first < 0) other_first = position;
    end
    if (lock_waits_peak != EL_FT_LOCK_WAITS)
      fail($sformatf("%0d lock waits taken at once, %0d expected", lock_waits_peak, EL_FT_LOCK_WAITS));
    if (other_first < 0 || other_first > shared_last)
      fail("no insert on other buckets passed the inserts waiting for a lock");
    $display("lock_wait: %0d lock waits at once, first insert on other buckets answered %0d of %0d",
             lock_waits_peak, other_first + 1, answered.size());
    full_speed = 0;
    check_memory();
  endtask

  // Murphi counterexamples: the sweep skips cached flows and flows whose
  // lookup answer is still on its way, deletes idle ones and loads held ones
  task automatic run_sweep();
    int cached = 0;
    int idle_flow = 1;
    int held = 2;
    int answering = 3;
    for (int flow = 0; flow < 4; flow++) begin
      flow_bucket1[flow] = EL_BUCKET_W'(flow);
      flow_bucket2[flow] = EL_BUCKET_W'(flow) ^ distance(flow_fp[flow]);
      request(EL_FTQ_LOOKUP, flow, 1, '0);
      wait_drained();
      if (flow_slot[flow] >> 2 != flow) fail("sweep flow not in its first bucket");
    end
    flow_state[idle_flow] = FLOW_OFF;
    idle_ctx = random_ctx(0);
    request(EL_FTQ_WRITE, idle_flow, 0, idle_ctx);
    flow_state[held] = FLOW_OFF;
    request(EL_FTQ_WRITE, held, 0, random_ctx(1));
    flow_state[answering] = FLOW_OFF;
    request(EL_FTQ_WRITE, answering, 0, random_ctx(0));
    wait_drained();

    now = now + 150;
    wait_cycles(4);
    hold_responses = 1;
    flow_state[answering] = FLOW_LOOKUP;
    request(EL_FTQ_LOOKUP, answering, 0, '0);
    while (send_queue.size() != 0 || req_valid) @(posedge clk);
    wait_cycles(200);
    cfg_sweep_rate = 16'd4;
    while (el_ftbl.u_sweep.sweep_bucket_q < 6) @(posedge clk);
    while (el_ftbl.u_sweep.sweep_active_q) @(posedge clk);
    cfg_sweep_rate = 16'd0;
    hold_responses = 0;
    wait_drained();
    wait_cycles(50);

    table_valid[flow_slot[idle_flow]] = 0;
    check_memory();
    if (count_aged_pulses != 1) fail($sformatf("%0d flows aged, expected 1", count_aged_pulses));
    if (count_gen_dec != 1) fail("generation count not decremented once");
    else if (last_gen_dec != idle_ctx[EL_CTX_GEN_LSB]) fail("aged flow decremented the wrong generation");
    if (aged_loads.size() != 1 || aged_loads[0] != held) fail("held flow not loaded through the cache");
    if (count_probe_hit < 2) fail("cached and answering flows not probed");
  endtask

  // Hold loads by slot: a valid held entry is loaded as a pseudo-packet with
  // the key of the slot, its own bucket first and the aux of the request,
  // whether SWEEP_RATE is 0 and whether the flow is cached; a valid entry
  // that holds nothing, an empty slot and an entry that stopped holding
  // send nothing.
  task automatic hold_send(input logic [EL_SLOT_W-1:0] slot, input bit dir,
                           input logic [EL_AUX_W-1:0] aux);
    @(negedge clk);
    hold_valid = 1'b1;
    hold_slot  = slot;
    hold_dir   = dir;
    hold_aux   = aux;
    do @(posedge clk); while (!hold_ready);
    @(negedge clk);
    hold_valid = 1'b0;
  endtask

  task automatic expect_hold(input int flow, input bit dir, input logic [EL_AUX_W-1:0] aux,
                             input string step);
    hold_seen_t seen;
    if (hold_seen.size() != 1) begin
      fail($sformatf("%s: %0d hold loads, expected 1", step, hold_seen.size()));
      hold_seen.delete();
      return;
    end
    seen = hold_seen.pop_front();
    if (seen.flow != flow) fail($sformatf("%s: hold load of flow %0d, expected %0d", step, seen.flow, flow));
    if (seen.bucket1 != flow_slot[flow][EL_SLOT_W-1:2]) fail({step, ": hold load not in the slot's bucket"});
    if (seen.dir != dir || seen.aux != aux) fail({step, ": hold load direction or aux differs"});
  endtask

  task automatic wait_idle();
    int guard = 0;
    wait_cycles(4);
    while (!idle && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000) fail("table never idle");
  endtask

  // A hold load that holds its bucket's lock and waits for the age-port
  // register, whose load waits for a miss entry, while every miss entry
  // belongs to a lookup behind that lock (eight in lock waits, the ninth at
  // the head, the rest queued behind it). The first load finishes its reads
  // before the second, so it takes the register; the second then finishes
  // under its lock.
  localparam int LOAD_FIRST = 0;
  localparam int LOAD_SECOND = 1;
  localparam int LOAD_LOOKUPS = MISS_ENTRIES;

  bit load_watch = 0;
  bit load_blocked_seen = 0;
  int load_waits_peak = 0;

  always @(posedge clk) begin
    if (load_watch) begin
      if ($countones(el_ftbl.u_lock.op_waiting) > load_waits_peak)
        load_waits_peak = $countones(el_ftbl.u_lock.op_waiting);
      if (age_valid && lookups_open() == MISS_ENTRIES) load_blocked_seen = 1;
    end
  end

  task automatic run_load_lock();
    logic [EL_AUX_W-1:0] aux_first = {8'($urandom()), $urandom()};
    logic [EL_AUX_W-1:0] aux_second = {8'($urandom()), $urandom()};
    hold_seen_t seen;
    cfg_untracked = 2'd1;
    place_flow(LOAD_FIRST, 5, 6);
    place_flow(LOAD_SECOND, 2, 3);
    for (int index = 0; index < LOAD_LOOKUPS; index++) place_flow(2 + index, 2, (index % 2 == 0) ? 0 : 7);
    for (int flow = 0; flow < 2; flow++) begin
      request(EL_FTQ_LOOKUP, flow, 1, '0);
      wait_drained();
      if (flow_state[flow] != FLOW_ON) fail($sformatf("flow %0d not inserted", flow));
      flow_state[flow] = FLOW_OFF;
      request(EL_FTQ_WRITE, flow, 0, random_ctx(1));
      wait_drained();
    end

    latency_base = 200;
    latency_spread = 0;
    ready_percent = 100;
    full_speed = 1;
    age_needs_entry = 1;
    load_watch = 1;
    watchdog_limit = cycle + 200000;
    hold_send(flow_slot[LOAD_FIRST], 1'b0, aux_first);
    wait_cycles(40);
    hold_send(flow_slot[LOAD_SECOND], 1'b1, aux_second);
    wait_cycles(20);
    for (int index = 0; index < LOAD_LOOKUPS; index++) request(EL_FTQ_LOOKUP, 2 + index, 0, '0);
    wait_drained();
    wait_idle();
    load_watch = 0;
    age_needs_entry = 0;
    full_speed = 0;

    if (load_waits_peak != EL_FT_LOCK_WAITS)
      fail($sformatf("%0d lock waits taken at once, %0d expected", load_waits_peak, EL_FT_LOCK_WAITS));
    if (!load_blocked_seen) fail("the age port never waited for a miss entry");
    if (hold_seen.size() != 2) begin
      fail($sformatf("%0d hold loads, expected 2", hold_seen.size()));
    end else begin
      seen = hold_seen.pop_front();
      if (seen.flow != LOAD_FIRST || seen.aux != aux_first) fail("first hold load out of order or wrong");
      seen = hold_seen.pop_front();
      if (seen.flow != LOAD_SECOND || seen.dir != 1'b1 || seen.aux != aux_second)
        fail("second hold load wrong");
    end
    $display("load_lock: %0d lock waits, %0d lookups answered, both hold loads taken", load_waits_peak,
             LOAD_LOOKUPS);
    check_memory();
  endtask

  task automatic run_hold_load();
    int held = 0;
    int plain = 1;
    int cached = 2;
    logic [EL_AUX_W-1:0] aux;
    logic [EL_CTX_W-1:0] ctx;
    for (int flow = 0; flow < 3; flow++) begin
      request(EL_FTQ_LOOKUP, flow, 1, '0);
      wait_drained();
    end
    flow_state[held] = FLOW_OFF;
    request(EL_FTQ_WRITE, held, 0, random_ctx(1));
    flow_state[plain] = FLOW_OFF;
    request(EL_FTQ_WRITE, plain, 0, random_ctx(0));
    flow_state[cached] = FLOW_OFF;
    request(EL_FTQ_WRITE, cached, 0, random_ctx(1));
    wait_drained();
    flow_state[cached] = FLOW_LOOKUP;
    request(EL_FTQ_LOOKUP, cached, 0, '0);
    wait_drained();

    for (int step = 0; step < 4; step++) begin
      int flow = (step == 3) ? cached : held;
      aux = {8'($urandom()), $urandom()};
      hold_send(flow_slot[flow], step[0], aux);
      wait_idle();
      expect_hold(flow, step[0], aux, $sformatf("hold load %0d", step));
    end
    aux = {8'($urandom()), $urandom()};
    hold_send(flow_slot[plain], 1'b0, aux);
    for (int slot = 0; slot < TABLE_BUCKETS * 4; slot++) begin
      if (!table_valid[slot]) begin
        hold_send(EL_SLOT_W'(slot), 1'b0, aux);
        break;
      end
    end
    wait_idle();
    if (hold_seen.size() != 0) fail("hold load of a slot that holds nothing");

    // the flow stops holding once a write-back without held segments lands
    ctx = random_ctx(0);
    flow_state[held] = FLOW_OFF;
    request(EL_FTQ_WRITE, held, 0, ctx);
    wait_drained();
    hold_send(flow_slot[held], 1'b0, aux);
    wait_idle();
    if (hold_seen.size() != 0) fail("hold load of a flow that stopped holding");
    if (aged_loads.size() != 0) fail("hold load answered as an aged load");
    if (count_probe_hit + count_probe_miss != 0) fail("hold load probed the cache");
    check_memory();
  endtask

  task automatic place_flow(input int flow, input int bucket1, input int bucket2);
    logic [22:0] high = 23'($urandom());
    logic [EL_BUCKET_W-1:0] step = EL_BUCKET_W'(bucket1 ^ bucket2);
    logic [22:0] low = high ^ {8'($urandom()), step[14:0]};
    flow_fp[flow] = {1'($urandom()), high, 1'($urandom()), low};
    flow_bucket1[flow] = EL_BUCKET_W'(bucket1);
    flow_bucket2[flow] = EL_BUCKET_W'(bucket2);
  endtask

  // Murphi counterexample: the kick-out engine never moves a flow that is
  // cached or whose lookup is in flight
  task automatic run_kick(input int cached);
    int newcomer = 8;
    for (int flow = 0; flow < 8; flow++) begin
      place_flow(flow, flow < 4 ? 0 : 1, 2 + flow % 6);
      request(EL_FTQ_LOOKUP, flow, 1, '0);
      wait_drained();
    end
    place_flow(newcomer, 0, 1);
    for (int flow = 0; flow < 8; flow++) begin
      if (flow >= cached) begin
        flow_state[flow] = FLOW_OFF;
        request(EL_FTQ_WRITE, flow, 0, random_ctx(0));
      end
    end
    wait_drained();
    request(EL_FTQ_LOOKUP, newcomer, 1, '0);
    wait_drained();
    if (cached == 8 && flow_state[newcomer] != FLOW_OFF) fail("insert moved a cached flow");
    if (cached < 8 && flow_state[newcomer] != FLOW_ON) fail("insert refused although a victim could move");
    if (cached == 0 && count_moves == 0) fail("no kick-out move counted");
    check_memory();
  endtask


  // An insert waits for the engine while another insert searches a full
  // table. A delete in the waiting insert's bucket passes it and frees an
  // entry, which the waiting insert takes without a move when its search
  // starts. The first insert's tree never reaches buckets 2 and 3.
  task automatic run_kick_freed_root();
    int searching = 32;
    int waiting = 33;
    int freed = 8;
    int others[8] = '{4, 5, 4, 5, 6, 7, 4, 5};
    for (int flow = 0; flow < 32; flow++) begin
      int bucket = flow / 4;
      int other;
      if (bucket == 2 || bucket == 3) other = bucket ^ 1;
      else other = others[bucket] == bucket ? bucket ^ 2 : others[bucket];
      place_flow(flow, bucket, other);
      lookup_on(flow);
      if (flow_slot[flow] >> 2 != bucket) fail($sformatf("flow %0d not in bucket %0d", flow, bucket));
    end
    for (int flow = 0; flow < 32; flow++) if (flow != freed) write_back(flow);
    place_flow(searching, 0, 1);
    place_flow(waiting, 2, 3);
    request(EL_FTQ_LOOKUP, searching, 1, '0);
    request(EL_FTQ_LOOKUP, waiting, 1, '0);
    flow_state[freed] = FLOW_OFF;
    request(EL_FTQ_DELETE, freed, 0, '0);
    wait_drained();
    if (flow_state[searching] != FLOW_OFF) fail("insert into a full table was not refused");
    if (flow_state[waiting] != FLOW_ON) fail("waiting insert refused although a root entry was freed");
    else if (flow_slot[waiting] != flow_slot[freed]) fail("waiting insert not in the freed entry");
    if (count_moves != 0) fail("a move was made for an insert with a free root entry");
    check_memory();
  endtask

  // ==========================================================================
  // AXI error responses
  // ==========================================================================
  function automatic longint block_word(int bucket);
    return longint'((SIG_BASE >> 5) + bucket);
  endfunction

  function automatic longint slot_word(int slot);
    return longint'((SLOT_BASE >> 5) + slot * 4);
  endfunction

  // A request whose answer is given by the caller: the reference table is
  // left alone, since an error loses the update. Only a read error marks a
  // FULL answer with the error cause.
  task automatic request_error(input logic [EL_FTQ_KIND_W-1:0] kind, input int flow, input bit create,
                               input logic [EL_CTX_W-1:0] ctx, input logic [EL_LKS_W-1:0] status,
                               input bit read_error = 1);
    request_t item;
    item.kind = kind;
    item.flow = flow;
    item.create = create;
    item.ctx = ctx;
    item.order = order_next++;
    item.status = status;
    item.kick = 0;
    item.error = read_error;
    item.raw = 0;
    item.slot = flow_slot[flow];
    if (kind == EL_FTQ_LOOKUP) begin
      item.bucket_a = int'(flow_bucket1[flow]);
      item.bucket_b = int'(flow_bucket2[flow]);
    end else begin
      item.bucket_a = int'(flow_slot[flow] >> 2);
      item.bucket_b = item.bucket_a;
    end
    flow_pending[flow]++;
    send_queue.push_back(item);
    outstanding.push_back(item);
  endtask

  task automatic expect_errors(input int read_count, input int write_count, input string step);
    if (read_errors != read_count || write_errors != write_count)
      fail($sformatf("%s: %0d read and %0d write errors injected, expected %0d and %0d", step,
                     read_errors, write_errors, read_count, write_count));
    if (read_error_word >= 0 || write_error_word >= 0 || second_error_word >= 0)
      fail($sformatf("%s: error never injected", step));
    check_memory();
  endtask

  task automatic lookup_on(input int flow);
    request(EL_FTQ_LOOKUP, flow, 1, '0);
    wait_drained();
    if (flow_state[flow] != FLOW_ON) fail($sformatf("flow %0d not found after an error", flow));
  endtask

  task automatic write_back(input int flow);
    flow_state[flow] = FLOW_OFF;
    request(EL_FTQ_WRITE, flow, 0, random_ctx(0));
    wait_drained();
  endtask

  task automatic run_axi_errors();
    int a = 0;
    int b = 1;
    int c = 2;
    int d = 3;
    int newcomer = 20;
    logic [EL_CTX_W-1:0] ctx;
    place_flow(a, 2, 3);
    place_flow(b, 3, 4);
    place_flow(c, 4, 5);
    place_flow(d, 5, 7);

    // lookup reads
    lookup_on(a);
    lookup_on(b);
    write_back(a);
    write_back(b);
    read_error_word = block_word(2);
    request_error(EL_FTQ_LOOKUP, a, 1, '0, EL_LKS_FULL);
    wait_drained();
    expect_errors(1, 0, "signature read of a lookup");
    read_error_word = slot_word(int'(flow_slot[a]));
    request_error(EL_FTQ_LOOKUP, a, 1, '0, EL_LKS_FULL);
    wait_drained();
    expect_errors(2, 0, "slot read of a lookup");
    lookup_on(a);
    write_back(a);
    read_error_word = block_word(5);
    request_error(EL_FTQ_LOOKUP, c, 1, '0, EL_LKS_FULL);
    wait_drained();
    expect_errors(3, 0, "signature read of an insert");

    // insert writes: written again, so the flow is inserted
    write_error_word = slot_word(4 * 4);
    lookup_on(c);
    expect_errors(3, 1, "slot write of an insert");
    write_error_word = block_word(5);
    lookup_on(d);
    expect_errors(3, 2, "signature write of an insert");

    // write-back and delete: a failed context write is written again
    flow_state[c] = FLOW_OFF;
    write_error_word = slot_word(int'(flow_slot[c])) + 2;
    request(EL_FTQ_WRITE, c, 0, random_ctx(0));
    wait_drained();
    expect_errors(3, 3, "context write of a write-back");
    flow_state[d] = FLOW_OFF;
    ctx = random_ctx(0);
    write_error_word = block_word(5);
    request_error(EL_FTQ_WRITE, d, 0, ctx, EL_LKS_HIT);
    table_written_by(int'(flow_slot[d]), ctx);
    wait_drained();
    expect_errors(3, 4, "block write of a write-back");
    read_error_word = block_word(3);
    request_error(EL_FTQ_DELETE, b, 0, '0, EL_LKS_HIT);
    wait_drained();
    expect_errors(4, 4, "block read of a delete");
    lookup_on(b);
    write_back(b);
    write_error_word = block_word(3);
    request_error(EL_FTQ_DELETE, b, 0, '0, EL_LKS_HIT);
    wait_drained();
    expect_errors(4, 5, "block write of a delete");
    lookup_on(b);
    write_back(b);

    // kick-out: a failed search and a failed move leave every flow in place
    for (int flow = 4; flow < 12; flow++) begin
      place_flow(flow, flow < 8 ? 0 : 1, 2 + flow % 6);
      lookup_on(flow);
      write_back(flow);
    end
    place_flow(newcomer, 0, 1);
    read_error_word = block_word(0);
    read_error_skip = 1;
    request_error(EL_FTQ_LOOKUP, newcomer, 1, '0, EL_LKS_FULL);
    wait_drained();
    expect_errors(5, 5, "block read of the kick-out search");
    write_error_word = block_word(2 + 4 % 6);
    request_error(EL_FTQ_LOOKUP, newcomer, 1, '0, EL_LKS_FULL, 0);
    wait_drained();
    expect_errors(5, 6, "block write of a kick-out move");
    write_error_word = slot_word(4 * (2 + 4 % 6));
    request_error(EL_FTQ_LOOKUP, newcomer, 1, '0, EL_LKS_FULL, 0);
    wait_drained();
    expect_errors(5, 7, "slot write of a kick-out move");
    if (count_moves != 0) fail("a failed move was counted");
    request(EL_FTQ_LOOKUP, newcomer, 1, '0);
    wait_drained();
    if (flow_state[newcomer] != FLOW_ON) fail("insert refused after the errors");
    check_memory();
    if (count_error_full != 4) fail($sformatf("%0d refusals by errors, expected 4", count_error_full));
    if (count_full != 2) fail($sformatf("%0d refusals after failed moves, expected 2", count_full));
  endtask

  // ==========================================================================
  // Clearing writes that fail as well
  // ==========================================================================
  // The slot write of an insert or of a kick-out move fails while its block
  // write passes, so the block holds an entry without its slot. The clearing
  // block write then fails too, a number of times in a row: it must be
  // written again until it passes, up to EL_FT_CLEAR_TRIES attempts.
  int clear_reads = 0;
  int clear_writes = 0;

  // Entry of the block in DRAM left by a clear that failed every attempt,
  // removed here as the sweep would remove it
  task automatic expect_stale(input int bucket, input int entry, input logic [EL_FP_W-1:0] fp,
                              input string step);
    logic [EL_AXI_DATA_W-1:0] block = signature_block(bucket);
    logic [63:0] word = block[entry*64+:64];
    if (!word[EL_SIGE_VALID] || word[EL_SIGE_FP_LSB+:EL_FP_W] != fp)
      fail($sformatf("%s: no stale entry after %0d failed clears", step, EL_FT_CLEAR_TRIES));
    block[entry*64+:64] = '0;
    memory[block_word(bucket)] = block;
  endtask

  // An insert is written EL_FT_INSERT_TRIES times before its clear, a move
  // once.
  task automatic clear_case(input int flow, input int slot, input int bucket, input int tries,
                            input int failures, input logic [EL_FP_W-1:0] stale_fp,
                            input string step);
    write_error_word   = slot_word(slot);
    write_error_count  = tries;
    second_error_word  = block_word(bucket);
    second_error_skip  = tries;
    second_error_count = failures;
    request_error(EL_FTQ_LOOKUP, flow, 1, '0, EL_LKS_FULL, 0);
    wait_drained();
    clear_writes += tries + failures;
    if (failures >= EL_FT_CLEAR_TRIES) expect_stale(bucket, slot % 4, stale_fp, step);
    expect_errors(clear_reads, clear_writes, step);
  endtask

  task automatic run_clear_retry();
    int newcomer = 20;
    int insert_flow = 2;
    int failures[3] = '{1, EL_FT_CLEAR_TRIES - 1, EL_FT_CLEAR_TRIES};

    // kick-out move into entry 0 of bucket 6, the other bucket of flow 4
    for (int flow = 4; flow < 12; flow++) begin
      place_flow(flow, flow < 8 ? 0 : 1, 2 + flow % 6);
      lookup_on(flow);
      write_back(flow);
    end
    place_flow(newcomer, 0, 1);
    foreach (failures[index]) begin
      clear_case(newcomer, 6 * 4, 6, 1, failures[index], flow_fp[4],
                 $sformatf("kick-out move with %0d failed clears", failures[index]));
    end
    if (count_moves != 0) fail("a failed move was counted");
    request(EL_FTQ_LOOKUP, newcomer, 1, '0);
    wait_drained();
    if (flow_state[newcomer] != FLOW_ON) fail("insert refused after the failed moves");

    // insert into entry 0 of the empty bucket 3
    place_flow(insert_flow, 3, 2);
    foreach (failures[index]) begin
      clear_case(insert_flow, 3 * 4, 3, EL_FT_INSERT_TRIES, failures[index], flow_fp[insert_flow],
                 $sformatf("insert with %0d failed clears", failures[index]));
    end
    lookup_on(insert_flow);
    check_memory();
    if (count_error_full != 0) fail($sformatf("%0d refusals by errors, expected none", count_error_full));
    if (count_full != 6) fail($sformatf("%0d refusals after failed writes, expected 6", count_full));
  endtask

  // ==========================================================================
  // Insert writes that fail fewer times than the attempt limit
  // ==========================================================================
  // Every failure of the slot or the block write of an insert is written
  // again, so the flow is inserted with its frame and DRAM holds it.
  int write_errors_expected = 0;

  task automatic insert_write_case(input int flow, input longint word, input int failures,
                                   input string step);
    write_error_word  = word;
    write_error_count = failures;
    lookup_on(flow);
    if (flow_state[flow] != FLOW_ON) fail($sformatf("%s: flow not inserted", step));
    write_back(flow);
    expect_errors(0, write_errors_expected + failures, step);
    write_errors_expected += failures;
  endtask

  task automatic run_insert_retry();
    for (int failures = 1; failures < EL_FT_INSERT_TRIES; failures++) begin
      place_flow(2 * failures, 2 * failures, 2 * failures + 1);
      insert_write_case(2 * failures, slot_word(8 * failures), failures,
                        $sformatf("slot write failed %0d times", failures));
      place_flow(2 * failures + 1, 2 * failures + 1, 2 * failures);
      insert_write_case(2 * failures + 1, block_word(2 * failures + 1), failures,
                        $sformatf("block write failed %0d times", failures));
    end
    check_memory();
    if (count_full != 0 || count_error_full != 0)
      fail($sformatf("%0d refusals and %0d error answers for inserts that passed", count_full,
                     count_error_full));
  endtask

  // ==========================================================================
  // Write-backs whose context write fails
  // ==========================================================================
  // The context half of a new flow holds the data of an earlier flow until
  // the first write-back writes it. A failed context write is written again,
  // and after EL_FT_INSERT_TRIES failures the entry is written with its
  // written bit clear, so the next lookup of the flow answers NEW in the same
  // slot with the marks of a lost context rather than that data.
  task automatic lost_by(input int slot, input logic [EL_CTX_W-1:0] ctx);
    table_written[slot] = 0;
    table_gen[slot] = ctx[EL_CTX_GEN_LSB];
    table_held[slot] = |ctx[EL_CTX_TCP0_LSB+EL_TCPS_HELD_LSB+:4] || |ctx[EL_CTX_TCP1_LSB+EL_TCPS_HELD_LSB+:4];
  endtask

  task automatic run_writeback_retry();
    logic [EL_CTX_W-1:0] ctx;
    int                  slot;
    int                  injected = 0;
    int                  flow;
    string               step;
    for (int failures = 1; failures <= EL_FT_INSERT_TRIES; failures++) begin
      flow = failures;
      step = $sformatf("context write failed %0d times", failures);
      place_flow(flow, failures, (failures + 4) % 8);
      lookup_on(flow);
      slot = int'(flow_slot[flow]);
      if (table_ctx[slot] == '0) fail($sformatf("%s: slot %0d holds no earlier context", step, slot));
      flow_state[flow] = FLOW_OFF;
      ctx = random_ctx(0);
      write_error_word  = slot_word(slot) + 2;
      write_error_count = failures;
      if (failures < EL_FT_INSERT_TRIES) begin
        request(EL_FTQ_WRITE, flow, 0, ctx);
      end else begin
        request_error(EL_FTQ_WRITE, flow, 0, ctx, EL_LKS_HIT, 0);
        lost_by(slot, ctx);
      end
      wait_drained();
      injected += failures;
      expect_errors(0, injected, step);
      wait_cycles(4);
      if (count_gen_dec != 0) fail($sformatf("%s: generation count decremented", step));

      // HIT with the written context, or NEW in the same slot with the marks
      request(EL_FTQ_LOOKUP, flow, 1, '0);
      wait_drained();
      if (flow_state[flow] != FLOW_ON) fail($sformatf("%s: flow not served afterwards", step));
      else if (int'(flow_slot[flow]) != slot) fail($sformatf("%s: flow moved to slot %0d", step, flow_slot[flow]));
      write_back(flow);
    end
    check_memory();
    if (count_new != EL_FT_INSERT_TRIES) fail($sformatf("%0d inserts, expected %0d", count_new, EL_FT_INSERT_TRIES));
    if (count_lost != 1) fail($sformatf("%0d lost contexts answered, expected 1", count_lost));
    if (aged_loads.size() != 0) fail("a flow without held segments was loaded");
    if (count_full != 0 || count_error_full != 0) fail("a lookup was refused");
  endtask

  // Write-backs whose entry writes fail as well. A write-back that records
  // neither its context nor its loss in DRAM leaves its slot in the
  // lost-slot table, so the next lookup answers NEW with the lost marks, the
  // generation slot and held bit of that write-back, and a flow with held
  // segments is loaded through the age port at once.
  task automatic lost_on_chip(input int slot, input logic [EL_CTX_W-1:0] ctx);
    table_lost[slot] = 1;
    lost_gen[slot] = ctx[EL_CTX_GEN_LSB];
    lost_held[slot] = |ctx[EL_CTX_TCP0_LSB+EL_TCPS_HELD_LSB+:4] || |ctx[EL_CTX_TCP1_LSB+EL_TCPS_HELD_LSB+:4];
  endtask

  // entry in DRAM after an entry write with the written bit set passed
  task automatic entry_set_by(input int slot, input logic [EL_CTX_W-1:0] ctx);
    table_written[slot] = 1;
    table_gen[slot] = ctx[EL_CTX_GEN_LSB];
    table_held[slot] = |ctx[EL_CTX_TCP0_LSB+EL_TCPS_HELD_LSB+:4] || |ctx[EL_CTX_TCP1_LSB+EL_TCPS_HELD_LSB+:4];
  endtask

  task automatic run_writeback_lost();
    int                  unwritten = 1;
    int                  held = 2;
    int                  written = 3;
    int                  slot;
    int                  injected = 0;
    logic [EL_CTX_W-1:0] ctx;

    // first write-back, every context and entry write fails
    place_flow(unwritten, 1, 5);
    lookup_on(unwritten);
    slot = int'(flow_slot[unwritten]);
    flow_state[unwritten] = FLOW_OFF;
    ctx = random_ctx(0);
    ctx[EL_CTX_GEN_LSB] = 1'b1;
    write_error_word   = slot_word(slot) + 2;
    write_error_count  = EL_FT_INSERT_TRIES;
    second_error_word  = block_word(1);
    second_error_count = EL_FT_INSERT_TRIES + EL_FT_CLEAR_TRIES;
    request_error(EL_FTQ_WRITE, unwritten, 0, ctx, EL_LKS_HIT, 0);
    lost_on_chip(slot, ctx);
    wait_drained();
    injected += 2 * EL_FT_INSERT_TRIES + EL_FT_CLEAR_TRIES;
    expect_errors(0, injected, "first write-back with every write failed");
    request(EL_FTQ_LOOKUP, unwritten, 0, '0);
    wait_drained();
    if (flow_ctx[unwritten] != lost_ctx(1, 0))
      fail("first write-back with every write failed: lost context without the generation of the flow");

    // first write-back of a flow with held segments, context writes fail
    place_flow(held, 2, 6);
    lookup_on(held);
    slot = int'(flow_slot[held]);
    flow_state[held] = FLOW_OFF;
    ctx = random_ctx(1);
    write_error_word  = slot_word(slot) + 2;
    write_error_count = EL_FT_INSERT_TRIES;
    request_error(EL_FTQ_WRITE, held, 0, ctx, EL_LKS_HIT, 0);
    lost_by(slot, ctx);
    wait_drained();
    injected += EL_FT_INSERT_TRIES;
    expect_errors(0, injected, "first write-back of a held flow");
    wait_cycles(20);
    if (aged_loads.size() != 1 || aged_loads[0] != held) fail("lost flow with held segments not loaded");
    request(EL_FTQ_LOOKUP, held, 0, '0);
    wait_drained();
    if (flow_ctx[held] != lost_ctx(ctx[EL_CTX_GEN_LSB], 1))
      fail("lost flow with held segments answered without the list mark");

    // written flow, then a write-back whose every write fails: the context
    // half holds the flow's earlier context, which is not what it wrote last
    place_flow(written, 3, 7);
    lookup_on(written);
    write_back(written);
    lookup_on(written);
    slot = int'(flow_slot[written]);
    flow_state[written] = FLOW_OFF;
    ctx = random_ctx(0);
    write_error_word   = slot_word(slot) + 2;
    write_error_count  = EL_FT_INSERT_TRIES;
    second_error_word  = block_word(3);
    second_error_count = EL_FT_INSERT_TRIES + EL_FT_CLEAR_TRIES;
    request_error(EL_FTQ_WRITE, written, 0, ctx, EL_LKS_HIT, 0);
    lost_on_chip(slot, ctx);
    wait_drained();
    injected += 2 * EL_FT_INSERT_TRIES + EL_FT_CLEAR_TRIES;
    expect_errors(0, injected, "written flow with every write failed");
    lookup_on(written);
    if (flow_ctx[written] != lost_ctx(ctx[EL_CTX_GEN_LSB], 0))
      fail("written flow found with an earlier context after every write failed");

    wait_cycles(20);
    if (count_gen_dec != 0) fail($sformatf("generation count decremented %0d times", count_gen_dec));
    if (count_lost != 3) fail($sformatf("%0d lost contexts answered, expected 3", count_lost));
    if (aged_loads.size() != 1) fail($sformatf("%0d flows loaded, expected 1", aged_loads.size()));
    write_back(unwritten);
    write_back(held);
    write_back(written);
    check_memory();
    lookup_on(unwritten);
    lookup_on(written);
    if (count_lost != 3) fail("a flow written back again was still answered lost");
    write_back(unwritten);
    write_back(written);
    check_memory();
  endtask

  // ==========================================================================
  // Failure patterns of a write-back
  // ==========================================================================
  // One write-back of a flow, with its context writes failing from the first
  // attempt on ctx_failures times and its entry writes, in issue order (one
  // per attempt, then those written alone), failing entry_failures times
  // after entry_skip have passed. The caller enters the outcome in the
  // reference table, and expect_after checks it.
  int pattern_errors = 0;

  task automatic pattern_write_back(input int flow, input logic [EL_CTX_W-1:0] ctx,
                                    input int ctx_failures, input int entry_skip,
                                    input int entry_failures, input string step);
    int slot = int'(flow_slot[flow]);
    flow_state[flow] = FLOW_OFF;
    if (ctx_failures > 0) begin
      write_error_word  = slot_word(slot) + 2;
      write_error_count = ctx_failures;
    end
    if (entry_failures > 0) begin
      second_error_word  = block_word(slot / 4);
      second_error_skip  = entry_skip;
      second_error_count = entry_failures;
    end
    request_error(EL_FTQ_WRITE, flow, 0, ctx, EL_LKS_HIT, 0);
    wait_drained();
    pattern_errors += ctx_failures + entry_failures;
    wait_cycles(20);
  endtask

  // Next lookup of the flow: NEW in its slot with the lost marks of the
  // write-back's context, or HIT with that context. A lost flow with held
  // segments has been loaded through the age port.
  int pattern_lost = 0;
  int pattern_loads = 0;

  task automatic expect_after(input int flow, input int slot, input logic [EL_CTX_W-1:0] ctx,
                              input bit lost, input string step);
    bit held = |ctx[EL_CTX_TCP0_LSB+EL_TCPS_HELD_LSB+:4] || |ctx[EL_CTX_TCP1_LSB+EL_TCPS_HELD_LSB+:4];
    expect_errors(0, pattern_errors, step);
    if (lost) pattern_lost++;
    if (lost && held) begin
      pattern_loads++;
      if (aged_loads.size() != pattern_loads || aged_loads[pattern_loads-1] != flow)
        fail($sformatf("%s: flow not loaded", step));
    end
    request(EL_FTQ_LOOKUP, flow, 0, '0);
    wait_drained();
    if (flow_state[flow] != FLOW_ON) fail($sformatf("%s: flow not found", step));
    else if (int'(flow_slot[flow]) != slot) fail($sformatf("%s: flow moved to slot %0d", step, flow_slot[flow]));
    else if (lost && flow_ctx[flow] != lost_ctx(ctx[EL_CTX_GEN_LSB], held))
      fail($sformatf("%s: not answered as a lost flow with its generation and held bit", step));
    else if (!lost && flow_ctx[flow] != ctx) fail($sformatf("%s: not answered with its context", step));
  endtask

  task automatic run_writeback_patterns();
    int                  slot;
    logic [EL_CTX_W-1:0] ctx;
    string               step;

    // Context writes fail four times, the first entry write with the
    // written bit set passes and the seven after it fail: a first write-back
    // over an earlier flow's context half, and a later one.
    step = "first write-back, entry set once over failed context writes";
    place_flow(1, 1, 5);
    lookup_on(1);
    slot = int'(flow_slot[1]);
    ctx = random_ctx(0);
    ctx[EL_CTX_GEN_LSB] = 1'b1;
    pattern_write_back(1, ctx, EL_FT_INSERT_TRIES, 1, EL_FT_INSERT_TRIES - 1 + EL_FT_CLEAR_TRIES, step);
    entry_set_by(slot, ctx);
    lost_on_chip(slot, ctx);
    expect_after(1, slot, ctx, 1, step);

    step = "later write-back, entry set once over failed context writes";
    write_back(1);
    lookup_on(1);
    ctx = random_ctx(0);
    pattern_write_back(1, ctx, EL_FT_INSERT_TRIES, 1, EL_FT_INSERT_TRIES - 1 + EL_FT_CLEAR_TRIES, step);
    entry_set_by(slot, ctx);
    lost_on_chip(slot, ctx);
    expect_after(1, slot, ctx, 1, step);

    // The slot is in the lost-slot table, and the next write-back records
    // the loss with a clear that passes at its first attempt: the slot
    // leaves the table, and the marks of that write-back are answered.
    step = "slot in the table, next write-back records its loss";
    ctx = random_ctx(1);
    ctx[EL_CTX_GEN_LSB] = !lost_gen[slot];
    pattern_write_back(1, ctx, EL_FT_INSERT_TRIES, 0, EL_FT_INSERT_TRIES, step);
    lost_by(slot, ctx);
    table_lost[slot] = 0;
    expect_after(1, slot, ctx, 1, step);

    // Every write of a first write-back of a flow with held segments fails.
    step = "first write-back of a held flow, every write failed";
    place_flow(2, 2, 6);
    lookup_on(2);
    slot = int'(flow_slot[2]);
    ctx = random_ctx(1);
    ctx[EL_CTX_GEN_LSB] = 1'b1;
    pattern_write_back(2, ctx, EL_FT_INSERT_TRIES, 0, EL_FT_INSERT_TRIES + EL_FT_CLEAR_TRIES, step);
    lost_on_chip(slot, ctx);
    expect_after(2, slot, ctx, 1, step);

    // The context write passes and every entry write fails.
    step = "first write-back of a held flow, every entry write failed";
    place_flow(3, 3, 7);
    lookup_on(3);
    slot = int'(flow_slot[3]);
    ctx = random_ctx(1);
    pattern_write_back(3, ctx, 0, 0, 1 + EL_FT_CLEAR_TRIES, step);
    table_ctx[slot] = ctx;
    lost_on_chip(slot, ctx);
    expect_after(3, slot, ctx, 1, step);

    // Every write of a later write-back of a flow with held segments fails.
    step = "later write-back of a held flow, every write failed";
    write_back(3);
    lookup_on(3);
    ctx = random_ctx(1);
    pattern_write_back(3, ctx, EL_FT_INSERT_TRIES, 0, EL_FT_INSERT_TRIES + EL_FT_CLEAR_TRIES, step);
    lost_on_chip(slot, ctx);
    expect_after(3, slot, ctx, 1, step);

    // The slot is in the table, and every write of the next write-back
    // fails: its marks replace those of the earlier one.
    step = "slot in the table, next write-back with every write failed";
    ctx = random_ctx(0);
    ctx[EL_CTX_GEN_LSB] = !lost_gen[slot];
    pattern_write_back(3, ctx, EL_FT_INSERT_TRIES, 0, EL_FT_INSERT_TRIES + EL_FT_CLEAR_TRIES, step);
    lost_on_chip(slot, ctx);
    expect_after(3, slot, ctx, 1, step);

    // The entry write of the first attempt passes over a failed context
    // write, and the second attempt's context write passes while its entry
    // write and the four written alone fail: the flow is in DRAM as written.
    step = "context passed in the second attempt, entry only in the first";
    place_flow(4, 4, 0);
    lookup_on(4);
    slot = int'(flow_slot[4]);
    ctx = random_ctx(0);
    pattern_write_back(4, ctx, 1, 1, 1 + EL_FT_CLEAR_TRIES, step);
    table_written_by(slot, ctx);
    expect_after(4, slot, ctx, 0, step);

    // The entry set in the first attempt, then the clear of the entry
    // passes at its third attempt: the loss is recorded in DRAM.
    step = "entry set over failed context writes, then cleared";
    write_back(4);
    lookup_on(4);
    ctx = random_ctx(1);
    pattern_write_back(4, ctx, EL_FT_INSERT_TRIES, 1, EL_FT_INSERT_TRIES - 1 + 2, step);
    lost_by(slot, ctx);
    expect_after(4, slot, ctx, 1, step);

    // A write-back that passes removes the slot from the table.
    for (int flow = 1; flow <= 4; flow++) write_back(flow);
    check_memory();
    for (int flow = 1; flow <= 4; flow++) begin
      slot = int'(flow_slot[flow]);
      expect_after(flow, slot, table_ctx[slot], 0, $sformatf("flow %0d written back again", flow));
      write_back(flow);
    end
    check_memory();
    wait_cycles(20);
    if (count_gen_dec != 0) fail($sformatf("generation count decremented %0d times", count_gen_dec));
    if (count_lost != pattern_lost)
      fail($sformatf("%0d lost contexts answered, expected %0d", count_lost, pattern_lost));
    if (aged_loads.size() != pattern_loads)
      fail($sformatf("%0d flows loaded, expected %0d", aged_loads.size(), pattern_loads));
    $display("writeback_patterns: %0d lost answers, %0d loads, %0d failed writes", pattern_lost,
             pattern_loads, pattern_errors);
  endtask

  // ==========================================================================
  // Lost-slot table
  // ==========================================================================
  // Slots in the table are loaded by the sweep rather than aged, are never
  // moved by the kick-out engine, and leave the table with a delete or a
  // write-back that passes. A write-back that finds the table full writes
  // its entry until a write passes.
  task automatic lose_flow(input int flow, input bit held, input int extra, input string step);
    int                  slot;
    logic [EL_CTX_W-1:0] ctx;
    if (flow_state[flow] != FLOW_ON) lookup_on(flow);
    slot = int'(flow_slot[flow]);
    ctx = random_ctx(held);
    ctx[EL_CTX_GEN_LSB] = 1'b1;
    pattern_write_back(flow, ctx, EL_FT_INSERT_TRIES, 0, EL_FT_INSERT_TRIES + EL_FT_CLEAR_TRIES + extra, step);
    if (extra == 0) lost_on_chip(slot, ctx);
    else lost_by(slot, ctx);
    expect_errors(0, pattern_errors, step);
  endtask

  // every entry expired, then one sweep pass over the buckets in use
  task automatic sweep_expired();
    now = now + 150;
    wait_cycles(4);
    cfg_sweep_rate = 16'd4;
    while (el_ftbl.u_sweep.sweep_bucket_q < TABLE_BUCKETS) @(posedge clk);
    while (el_ftbl.u_sweep.sweep_active_q) @(posedge clk);
    cfg_sweep_rate = 16'd0;
    wait_drained();
    wait_cycles(50);
  endtask

  task automatic run_lost_table();
    int                  slot;
    int                  first_aged;
    int                  wait_errors = 3;
    int                  passer = 20;
    int                  bursts;
    int                  passer_at;
    int                  waiter_at;
    logic [EL_CTX_W-1:0] ctx;

    // kick-out: flows 0 to 6 cached, flow 7 off chip but lost on chip
    for (int flow = 0; flow < 8; flow++) begin
      place_flow(flow, flow < 4 ? 0 : 1, 2 + flow % 6);
      lookup_on(flow);
    end
    lose_flow(7, 0, 0, "victim of the kick-out");
    place_flow(8, 0, 1);
    request(EL_FTQ_LOOKUP, 8, 1, '0);
    wait_drained();
    if (flow_state[8] != FLOW_OFF || count_moves != 0) fail("kick-out moved a flow in the lost-slot table");
    check_memory();

    // table full: seven more lost flows, then a write-back that waits for a
    // passing entry write while an insert on another bucket is served
    for (int flow = 9; flow < 16; flow++) begin
      place_flow(flow, 2 + (flow - 9) % 6, (2 + (flow - 9) % 6) ^ 1);
      lose_flow(flow, 0, 0, $sformatf("lost flow %0d", flow));
    end
    place_flow(16, 6, 7);
    lookup_on(16);
    slot = int'(flow_slot[16]);
    ctx = random_ctx(0);
    ctx[EL_CTX_GEN_LSB] = 1'b1;
    flow_state[16] = FLOW_OFF;
    write_error_word   = slot_word(slot) + 2;
    write_error_count  = EL_FT_INSERT_TRIES;
    second_error_word  = block_word(slot / 4);
    second_error_count = EL_FT_INSERT_TRIES + EL_FT_CLEAR_TRIES + wait_errors;
    place_flow(passer, 3, 5);
    answered.delete();
    request_error(EL_FTQ_WRITE, 16, 0, ctx, EL_LKS_HIT, 0);
    request(EL_FTQ_LOOKUP, passer, 1, '0);
    wait_drained();
    pattern_errors += 2 * EL_FT_INSERT_TRIES + EL_FT_CLEAR_TRIES + wait_errors;
    lost_by(slot, ctx);
    expect_errors(0, pattern_errors, "write-back with the table full");
    passer_at = -1;
    waiter_at = -1;
    foreach (answered[position]) begin
      if (answered[position] == passer) passer_at = position;
      if (answered[position] == 16) waiter_at = position;
    end
    if (passer_at < 0 || passer_at > waiter_at)
      fail("insert on another bucket waited for the write-back with the table full");
    request(EL_FTQ_LOOKUP, 16, 0, '0);
    wait_drained();

    // A write-back of a slot that is already in the full table keeps its
    // place and takes the marks of that write-back, without further writes.
    request(EL_FTQ_LOOKUP, 15, 0, '0);
    wait_drained();
    slot = int'(flow_slot[15]);
    ctx = random_ctx(0);
    ctx[EL_CTX_GEN_LSB] = 1'b0;
    bursts = bursts_to(block_word(slot / 4));
    pattern_write_back(15, ctx, EL_FT_INSERT_TRIES, 0, EL_FT_INSERT_TRIES + EL_FT_CLEAR_TRIES,
                       "write-back of a slot in the full table");
    lost_on_chip(slot, ctx);
    expect_errors(0, pattern_errors, "write-back of a slot in the full table");
    if (bursts_to(block_word(slot / 4)) - bursts != EL_FT_INSERT_TRIES + EL_FT_CLEAR_TRIES)
      fail($sformatf("write-back of a slot in the full table wrote its entry %0d times, expected %0d",
                     bursts_to(block_word(slot / 4)) - bursts, EL_FT_INSERT_TRIES + EL_FT_CLEAR_TRIES));
    request(EL_FTQ_LOOKUP, 15, 0, '0);
    wait_drained();
    if (flow_ctx[15] != lost_ctx(0, 0)) fail("write-back of a slot in the full table kept the earlier marks");

    // a delete and a write-back that passes free a place each
    request(EL_FTQ_LOOKUP, 9, 0, '0);
    wait_drained();
    slot = int'(flow_slot[9]);
    flow_state[9] = FLOW_OFF;
    request(EL_FTQ_DELETE, 9, 0, '0);
    wait_drained();
    lookup_on(9);
    if (int'(flow_slot[9]) != slot) fail("flow inserted again into another slot");
    request(EL_FTQ_LOOKUP, 9, 0, '0);
    wait_drained();
    if (flow_ctx[9] != lost_ctx(0, 0)) fail("deleted slot kept in the lost-slot table");
    write_back(9);
    request(EL_FTQ_LOOKUP, 10, 0, '0);
    wait_drained();
    write_back(10);
    lookup_on(10);
    if (flow_ctx[10] != table_ctx[flow_slot[10]]) fail("written slot kept in the lost-slot table");
    write_back(10);
    place_flow(17, 6, 7);
    lose_flow(17, 1, 0, "lost flow after places freed");
    if (aged_loads.size() != 1 || aged_loads[0] != 17) fail("lost flow with held segments not loaded");
    check_memory();

    // the sweep loads an expired lost slot that holds nothing and ages none
    first_aged = count_aged_pulses;
    sweep_expired();
    foreach (table_valid[index]) begin
      if (!table_valid[index] || flow_state[table_flow[index]] != FLOW_OFF) continue;
      if (table_lost[index]) begin
        int found = 0;
        foreach (aged_loads[load]) if (aged_loads[load] == table_flow[index]) found++;
        if (found == 0) fail($sformatf("lost flow %0d in slot %0d not loaded by the sweep", table_flow[index], index));
      end else begin
        table_valid[index] = 0;
      end
    end
    if (count_gen_dec != count_aged_pulses - first_aged) fail("generation decrements differ from aged flows");
    check_memory();
    $display("lost_table: %0d loads, %0d flows aged, %0d failed writes", aged_loads.size(),
             count_aged_pulses - first_aged, pattern_errors);
  endtask

  // A lost slot whose delete fails with its write landed stays in the
  // lost-slot table over a free entry. A kick-out move or an insert that
  // writes that entry takes the slot out of the table, so the flow written
  // there is never answered with the lost flow's marks.
  task automatic delete_landed(input int flow, input string step);
    int slot = int'(flow_slot[flow]);
    flow_state[flow] = FLOW_OFF;
    write_error_lands = 1;
    write_error_word  = block_word(slot / 4);
    write_error_count = 1;
    request_error(EL_FTQ_DELETE, flow, 0, '0, EL_LKS_HIT);
    wait_drained();
    write_error_lands = 0;
    pattern_errors++;
    table_valid[slot] = 0;
    table_lost[slot] = 0;
    expect_errors(0, pattern_errors, step);
  endtask

  // every flow off chip and every entry cleared by init_start
  task automatic clear_table();
    wait_idle();
    @(negedge clk);
    init_start = 1'b1;
    @(negedge clk);
    init_start = 1'b0;
    while (!init_done) @(posedge clk);
    wait_cycles(2);
    foreach (table_valid[slot]) begin
      table_valid[slot] = 0;
      table_lost[slot]  = 0;
    end
    foreach (flow_state[flow]) flow_state[flow] = FLOW_OFF;
  endtask

  task automatic run_lost_reuse();
    int victim = 0;
    int newcomer = 8;
    int mover_lost = 9;
    int insert_lost = 10;
    int inserted = 11;
    int after_clear = 20;
    int others[8] = '{2, 3, 4, 5, 3, 4, 5, 7};
    int first_aged;
    int first_gen_dec;
    int bursts;

    // kick-out move into the entry of a lost slot whose delete landed
    place_flow(mover_lost, 2, 6);
    lookup_on(mover_lost);
    if (flow_slot[mover_lost] != 8) fail("lost flow not in the first entry of bucket 2");
    lose_flow(mover_lost, 0, 0, "lost flow before the move");
    request(EL_FTQ_LOOKUP, mover_lost, 0, '0);
    wait_drained();
    delete_landed(mover_lost, "delete of a lost slot that landed before the move");
    for (int flow = 0; flow < 8; flow++) begin
      place_flow(flow, flow < 4 ? 0 : 1, others[flow]);
      lookup_on(flow);
    end
    write_back(victim);
    place_flow(newcomer, 0, 1);
    request(EL_FTQ_LOOKUP, newcomer, 1, '0);
    wait_drained();
    if (flow_state[newcomer] != FLOW_ON || count_moves != 1) fail("the victim was not moved");
    else if (table_find(victim) != 8) fail("the victim was not moved into the freed entry");
    request(EL_FTQ_LOOKUP, victim, 0, '0);
    wait_drained();
    if (flow_state[victim] != FLOW_ON || flow_ctx[victim] != table_ctx[8])
      fail("moved flow not found with its own context");

    // insert into such an entry, then a delete of the new flow that fails
    // without landing: the sweep ages the new flow instead of loading it
    place_flow(insert_lost, 3, 7);
    lookup_on(insert_lost);
    if (flow_slot[insert_lost] != 12) fail("lost flow not in the first entry of bucket 3");
    lose_flow(insert_lost, 0, 0, "lost flow before the insert");
    request(EL_FTQ_LOOKUP, insert_lost, 0, '0);
    wait_drained();
    delete_landed(insert_lost, "delete of a lost slot that landed before the insert");
    place_flow(inserted, 3, 7);
    lookup_on(inserted);
    if (flow_slot[inserted] != 12) fail("new flow not in the freed entry");
    flow_state[inserted] = FLOW_OFF;
    write_error_word  = block_word(3);
    write_error_count = 1;
    request_error(EL_FTQ_DELETE, inserted, 0, '0, EL_LKS_HIT);
    wait_drained();
    pattern_errors++;
    expect_errors(0, pattern_errors, "delete of the new flow that failed");
    aged_loads.delete();
    first_aged = count_aged_pulses;
    first_gen_dec = count_gen_dec;
    sweep_expired();
    if (aged_loads.size() != 0) fail($sformatf("%0d flows loaded by the sweep, expected none", aged_loads.size()));
    if (count_aged_pulses - first_aged != 1 || count_gen_dec - first_gen_dec != 1)
      fail($sformatf("%0d flows aged and %0d generations released, expected 1 each",
                     count_aged_pulses - first_aged, count_gen_dec - first_gen_dec));
    table_valid[12] = 0;
    check_memory();

    // init_start empties the lost-slot table: a full table, a clear, and a
    // write-back that finds a place at once
    for (int flow = 12; flow < 20; flow++) begin
      place_flow(flow, 4 + (flow - 12) % 4, (4 + (flow - 12) % 4) ^ 1);
      lose_flow(flow, 0, 0, $sformatf("lost flow %0d before the clear", flow));
    end
    clear_table();
    check_memory();
    place_flow(after_clear, 4, 5);
    lookup_on(after_clear);
    bursts = bursts_to(block_word(4));
    lose_flow(after_clear, 0, 0, "lost flow after the clear");
    if (bursts_to(block_word(4)) - bursts != EL_FT_INSERT_TRIES + EL_FT_CLEAR_TRIES)
      fail("write-back after the clear waited for a place in the lost-slot table");
    request(EL_FTQ_LOOKUP, after_clear, 0, '0);
    wait_drained();
    write_back(after_clear);
    lookup_on(after_clear);
    write_back(after_clear);
    check_memory();
    $display("lost_reuse: %0d moves, %0d flows aged, %0d failed writes", count_moves,
             count_aged_pulses - first_aged, pattern_errors);
  endtask

  // A hold load takes the held bit of a lost slot from the lost-slot table,
  // not from its entry in DRAM.
  task automatic run_lost_hold();
    int                  held = 1;
    int                  plain = 2;
    int                  slot;
    logic [EL_CTX_W-1:0] ctx;
    logic [EL_AUX_W-1:0] aux;

    // held in the table over an entry that holds nothing, and the key read
    // of the write-back fails, so only the hold load can free the segments
    place_flow(held, 1, 5);
    lookup_on(held);
    slot = int'(flow_slot[held]);
    ctx = random_ctx(1);
    read_error_word = slot_word(slot);
    pattern_write_back(held, ctx, EL_FT_INSERT_TRIES, 0, EL_FT_INSERT_TRIES + EL_FT_CLEAR_TRIES,
                       "held flow lost over an entry that holds nothing");
    lost_on_chip(slot, ctx);
    expect_errors(1, pattern_errors, "held flow lost over an entry that holds nothing");
    if (aged_loads.size() != 0) fail("lost flow loaded after its key read failed");
    aux = {8'($urandom()), $urandom()};
    hold_send(EL_SLOT_W'(slot), 1'b1, aux);
    wait_idle();
    expect_hold(held, 1'b1, aux, "hold load of a lost slot held in the table");
    request(EL_FTQ_LOOKUP, held, 0, '0);
    wait_drained();

    // an entry that holds segments under a lost slot that holds none
    place_flow(plain, 2, 6);
    lookup_on(plain);
    slot = int'(flow_slot[plain]);
    flow_state[plain] = FLOW_OFF;
    request(EL_FTQ_WRITE, plain, 0, random_ctx(1));
    wait_drained();
    lookup_on(plain);
    ctx = random_ctx(0);
    pattern_write_back(plain, ctx, EL_FT_INSERT_TRIES, 0, EL_FT_INSERT_TRIES + EL_FT_CLEAR_TRIES,
                       "flow lost without segments over a held entry");
    lost_on_chip(slot, ctx);
    expect_errors(1, pattern_errors, "flow lost without segments over a held entry");
    hold_send(EL_SLOT_W'(slot), 1'b0, aux);
    wait_idle();
    if (hold_seen.size() != 0) fail("hold load of a lost slot that holds nothing in the table");
    request(EL_FTQ_LOOKUP, plain, 0, '0);
    wait_drained();

    write_back(held);
    write_back(plain);
    lookup_on(held);
    lookup_on(plain);
    write_back(held);
    write_back(plain);
    if (aged_loads.size() != 0) fail("a flow was loaded as aged");
    check_memory();
  endtask

  // A flow taken back from the victim buffer while its write-back fails
  // keeps its slot: an insert into its bucket takes another entry, and the
  // flow's next write-back writes its own slot.
  task automatic run_writeback_takeback();
    int                  taken = 1;
    int                  newcomer = 2;
    int                  slot;
    logic [EL_CTX_W-1:0] ctx;
    place_flow(taken, 4, 5);
    lookup_on(taken);
    write_back(taken);
    lookup_on(taken);
    slot = int'(flow_slot[taken]);
    flow_state[taken] = FLOW_OFF;
    ctx = random_ctx(0);
    write_error_word  = slot_word(slot) + 2;
    write_error_count = EL_FT_INSERT_TRIES;
    request_error(EL_FTQ_WRITE, taken, 0, ctx, EL_LKS_HIT, 0);
    lost_by(slot, ctx);
    wait_drained();
    expect_errors(0, EL_FT_INSERT_TRIES, "write-back of a taken-back flow");
    flow_state[taken] = FLOW_ON;

    place_flow(newcomer, 4, 6);
    lookup_on(newcomer);
    if (flow_slot[newcomer] == flow_slot[taken]) fail("insert took the slot of a flow taken back");
    write_back(taken);
    write_back(newcomer);
    lookup_on(taken);
    lookup_on(newcomer);
    if (count_gen_dec != 0) fail("generation count decremented for a flow taken back");
    write_back(taken);
    write_back(newcomer);
    check_memory();
  endtask

  // ==========================================================================
  // Fill of a table of 2^FLOWS_LOG2 flows
  // ==========================================================================
  localparam int FILL_BUCKETS = 1 << (FLOWS_LOG2 - 1);
  localparam int FILL_FLOWS = 1 << FLOWS_LOG2;
  localparam int FILL_WINDOW = 24;

  int                     fill_stored = 0;
  int                     fill_refused = 0;
  int                     fill_first_refusal = -1;
  int                     fill_in_flight = 0;
  int                     fill_index_of [logic [EL_FP_W-1:0]];
  logic [EL_FP_W-1:0]     fill_fp [$];
  logic [EL_BUCKET_W-1:0] fill_bucket1 [$];

  function automatic logic [EL_KEY_W-1:0] fill_key(int index);
    logic [EL_KEY_W-1:0] key = '0;
    for (int word = 0; word < 9; word++) key[word*32+:32] = 32'(index) ^ (32'h9E37_79B9 * word);
    return key;
  endfunction

  always @(posedge clk) begin
    if (rst_n && fill_mode && rsp_valid && rsp_ready) begin
      fill_in_flight--;
      if (rsp_kind != EL_FTQ_LOOKUP) fail("fill: answer to a request never sent");
      else if (rsp_status == EL_LKS_NEW) fill_stored++;
      else if (rsp_status == EL_LKS_FULL) begin
        fill_refused++;
        if (fill_first_refusal < 0) fill_first_refusal = fill_stored;
      end else fail($sformatf("fill: status %0d for a new flow", rsp_status));
    end
  end

  task automatic run_fill();
    int index = 0;
    int seen[int];
    int valid = 0;
    fill_mode = 1;
    ready_percent = 100;
    latency_base = 4;
    latency_spread = 8;
    watchdog_limit = 400000000;
    while (fill_first_refusal < 0 && index < 2 * FILL_FLOWS) begin
      if (fill_in_flight < FILL_WINDOW && send_queue.size() < 2) begin
        request_t item;
        logic [EL_FP_W-1:0] fp;
        do fp = {16'($urandom()), 32'($urandom())}; while (fill_index_of.exists(fp));
        fill_index_of[fp] = index;
        fill_fp.push_back(fp);
        fill_bucket1.push_back(EL_BUCKET_W'($urandom_range(0, FILL_BUCKETS - 1)));
        item.kind = EL_FTQ_LOOKUP;
        item.flow = index % 2048;
        item.create = 1;
        item.raw = 1;
        item.raw_key = fill_key(index);
        item.raw_fp = fp;
        item.raw_bucket1 = fill_bucket1[index];
        item.raw_bucket2 = fill_bucket1[index] ^ distance(fp);
        send_queue.push_back(item);
        fill_in_flight++;
        index++;
      end
      @(posedge clk);
    end
    while (fill_in_flight != 0 || send_queue.size() != 0 || req_valid) @(posedge clk);
    wait_cycles(100);

    // every stored flow once, in one of its buckets, with its key
    for (int bucket = 0; bucket < FILL_BUCKETS; bucket++) begin
      logic [EL_AXI_DATA_W-1:0] block = signature_block(bucket);
      for (int entry = 0; entry < 4; entry++) begin
        logic [63:0] word = block[entry*64+:64];
        if (word[EL_SIGE_VALID]) begin
          logic [EL_FP_W-1:0] fp = word[EL_SIGE_FP_LSB+:EL_FP_W];
          valid++;
          if (!fill_index_of.exists(fp)) fail($sformatf("bucket %0d holds an unknown flow", bucket));
          else begin
            int flow = fill_index_of[fp];
            longint base = slot_word(bucket * 4 + entry);
            if (seen.exists(flow)) fail($sformatf("flow %0d stored twice", flow));
            seen[flow] = 1;
            if (bucket != int'(fill_bucket1[flow]) && bucket != int'(fill_bucket1[flow] ^ distance(fp)))
              fail($sformatf("flow %0d outside its buckets", flow));
            if ({memory_word(base + 1), memory_word(base)} != {{(512 - EL_KEY_W) {1'b0}}, fill_key(flow)})
              fail($sformatf("flow %0d key differs", flow));
          end
        end
      end
    end
    if (valid != fill_stored) fail($sformatf("%0d flows in the table, %0d answered NEW", valid, fill_stored));
    if (fill_first_refusal >= 0 && fill_first_refusal < FILL_FLOWS)
      fail($sformatf("TABLE_FULL with %0d flows stored, below %0d", fill_first_refusal, FILL_FLOWS));
    if (fill_first_refusal < 0) fail("no refusal within twice the flow capacity");
    $display("fill: no TABLE_FULL up to %0d flows; first refusal with %0d of %0d slots used (%0.1f%%), %0d moves",
             FILL_FLOWS, fill_first_refusal, 2 * FILL_FLOWS, 100.0 * fill_first_refusal / (2 * FILL_FLOWS),
             count_moves);
    $display("fill: %0d searches, %0d stopped for the head, %0d refused with the seats taken, at most %0d inserts with the engine below %0d flows",
             flood_searches, flood_stopped, flood_seat_refusals, seated_most, FILL_FLOWS);
    count_new = fill_stored;
    count_full = fill_refused;
    fill_mode = 0;
  endtask

  // ==========================================================================
  // Refused flows at line rate
  // ==========================================================================
  // Every signature entry of the table is valid and off chip, so a search
  // expands its whole tree and finds no free entry. Later frames of the
  // refused flows must be refused without a search, at least one per 8
  // cycles, the minimum-frame interval at 50 Gb/s.
  localparam int REFUSED_FIRST = 24;
  localparam int REFUSED_FRAMES = 100;
  localparam int LINE_RATE_CYCLES = 8;
  localparam int REFUSAL_LIFE = 4 << EL_FT_REFUSE_TICK_LOG2;

  task automatic request_raw(input logic [EL_FTQ_KIND_W-1:0] kind, input int flow, input bit create,
                             input logic [EL_SLOT_W-1:0] slot, input logic [EL_CTX_W-1:0] ctx,
                             input logic [EL_LKS_W-1:0] status);
    request_t item;
    item.kind = kind;
    item.flow = flow;
    item.create = create;
    item.ctx = ctx;
    item.order = order_next++;
    item.status = status;
    item.kick = 0;
    item.error = 0;
    item.raw = 0;
    item.slot = slot;
    if (kind == EL_FTQ_LOOKUP) begin
      item.bucket_a = int'(flow_bucket1[flow]);
      item.bucket_b = int'(flow_bucket2[flow]);
    end else begin
      item.bucket_a = int'(slot >> 2);
      item.bucket_b = item.bucket_a;
    end
    flow_pending[flow]++;
    send_queue.push_back(item);
    outstanding.push_back(item);
  endtask

  function automatic int probes_seen();
    return count_probe_hit + count_probe_miss;
  endfunction

  task automatic lookup_refused(input int flow, input bit searched, input string step);
    int probes = probes_seen();
    request_raw(EL_FTQ_LOOKUP, flow, 1, '0, '0, EL_LKS_FULL);
    wait_drained();
    if (searched && probes_seen() == probes) fail($sformatf("%s: refused without a search", step));
    if (!searched && probes_seen() != probes) fail($sformatf("%s: searched again", step));
  endtask

  task automatic run_refused();
    int     flows = FLOWS - REFUSED_FIRST;
    int     remaining[FLOWS];
    int     probes;
    longint start;
    longint search_cycles;
    longint frame_cycles;
    latency_base = 60;
    latency_spread = 4;
    ready_percent = 100;
    watchdog_limit = 4 * REFUSAL_LIFE;

    // every entry of every bucket valid, never cached, never held
    for (int bucket = 0; bucket < FILL_BUCKETS; bucket++) begin
      logic [EL_AXI_DATA_W-1:0] block;
      for (int entry = 0; entry < 4; entry++) begin
        logic [63:0] word = '0;
        word[EL_SIGE_VALID] = 1'b1;
        word[EL_SIGE_WRITTEN] = 1'b1;
        word[EL_SIGE_FP_LSB+:EL_FP_W] = {16'($urandom()), 32'($urandom())};
        block[entry*64+:64] = word;
      end
      memory[block_word(bucket)] = block;
    end
    // Buckets shared by two flows would serialize their lookups on the locks,
    // so every flow gets buckets of its own.
    for (int flow = REFUSED_FIRST; flow < FLOWS; flow++) begin
      flow_bucket1[flow] = EL_BUCKET_W'((flow - REFUSED_FIRST) * 1024 + $urandom_range(8, 1015));
      flow_bucket2[flow] = flow_bucket1[flow] ^ distance(flow_fp[flow]);
    end

    // first frame of each flow: a full search each, one at a time, since a
    // frame that finds every seat of the engine taken is refused unsearched
    start = cycle;
    for (int flow = REFUSED_FIRST; flow < FLOWS; flow++) begin
      request_raw(EL_FTQ_LOOKUP, flow, 1, '0, '0, EL_LKS_FULL);
      wait_drained();
    end
    search_cycles = (cycle - start) / flows;
    if (probes_seen() < flows) fail("first frames refused without searches");

    // later frames, one lookup in flight per flow as el_fcache sends them
    full_speed = 1;
    probes = probes_seen();
    for (int flow = REFUSED_FIRST; flow < FLOWS; flow++) remaining[flow] = REFUSED_FRAMES;
    start = cycle;
    for (int sent = 0; sent < flows * REFUSED_FRAMES;) begin
      for (int flow = REFUSED_FIRST; flow < FLOWS; flow++) begin
        if (flow_pending[flow] == 0 && remaining[flow] > 0) begin
          request_raw(EL_FTQ_LOOKUP, flow, 1, '0, '0, EL_LKS_FULL);
          remaining[flow]--;
          sent++;
        end
      end
      @(posedge clk);
    end
    wait_drained();
    frame_cycles = cycle - start;
    full_speed = 0;
    if (probes_seen() != probes) fail("a later frame of a refused flow ran a search");
    if (frame_cycles > longint'(LINE_RATE_CYCLES) * flows * REFUSED_FRAMES)
      fail($sformatf("%0d cycles for %0d refused frames, above %0d per frame", frame_cycles,
                     flows * REFUSED_FRAMES, LINE_RATE_CYCLES));
    $display("refused: first frame %0d cycles per search, later frames %0.2f cycles each (%0d frames of %0d flows)",
             search_cycles, real'(frame_cycles) / (flows * REFUSED_FRAMES), flows * REFUSED_FRAMES, flows);

    // a write-back into a root bucket lets the next frame search again; it
    // carries the fingerprint of the fill flow that owns the entry, as the
    // write-back of that flow would
    begin
      logic [EL_AXI_DATA_W-1:0] owner_block = memory[block_word(int'(flow_bucket2[REFUSED_FIRST]))];
      request_raw(EL_FTQ_WRITE, REFUSED_FIRST, 0, {flow_bucket2[REFUSED_FIRST], 2'd1}, random_ctx(0),
                  EL_LKS_HIT);
      send_queue[$].raw    = 1;
      send_queue[$].raw_fp = owner_block[64+EL_SIGE_FP_LSB+:EL_FP_W];
    end
    wait_drained();
    lookup_refused(REFUSED_FIRST, 1, "frame after a write-back into its bucket");
    lookup_refused(REFUSED_FIRST, 0, "second frame after a write-back into its bucket");

    // a delete in a root bucket makes room, and the frame inserts its flow
    request_raw(EL_FTQ_DELETE, REFUSED_FIRST + 1, 0, {flow_bucket1[REFUSED_FIRST+1], 2'd3}, '0, EL_LKS_HIT);
    wait_drained();
    request_raw(EL_FTQ_LOOKUP, REFUSED_FIRST + 1, 1, {flow_bucket1[REFUSED_FIRST+1], 2'd3}, '0, EL_LKS_NEW);
    wait_drained();

    // a remembered refusal lasts three to four ticks
    lookup_refused(REFUSED_FIRST + 2, 0, "frame before the lifetime");
    wait_cycles(REFUSAL_LIFE);
    lookup_refused(REFUSED_FIRST + 2, 1, "frame after the lifetime");
  endtask

  // ==========================================================================
  // Flood of new flows into a full table
  // ==========================================================================
  // Every entry of the table is valid and off chip. Present flows are looked
  // up back to back, one lookup in flight each, first alone and then beside
  // a new flow every 8 cycles, the minimum-frame interval at 50 Gb/s. The
  // new flows must all be refused and counted, and the present flows must
  // keep their lookup rate.
  localparam int FLOOD_PRESENT = 8;
  localparam int FLOOD_CYCLES = 40000;
  localparam int FLOOD_TAG_FIRST = 64;
  localparam int FLOOD_TAGS = 1024;
  localparam real FLOOD_RATE_SHARE = 0.9;
  localparam int FLOOD_LATENCY_LIMIT = 512;

  logic [     EL_KEY_W-1:0] present_key    [FLOOD_PRESENT];
  logic [      EL_FP_W-1:0] present_fp     [FLOOD_PRESENT];
  logic [  EL_BUCKET_W-1:0] present_bucket [FLOOD_PRESENT];
  logic [    EL_SLOT_W-1:0] present_slot   [FLOOD_PRESENT];
  logic [     EL_CTX_W-1:0] present_ctx    [FLOOD_PRESENT];
  bit                       present_busy   [FLOOD_PRESENT];
  longint                   present_offered[FLOOD_PRESENT];
  longint                   flood_offered  [int];

  int     present_answers = 0;
  longint present_latency_sum = 0;
  longint present_latency_max = 0;
  int     flood_refused = 0;
  longint flood_latency_sum = 0;
  longint flood_latency_max = 0;
  longint flood_last_answer = 0;
  longint accept_delay_max = 0;

  // how the refusals were made, observed inside the table for the report
  int flood_searches = 0;
  int flood_stopped = 0;
  int flood_seat_refusals = 0;
  int flood_seated = 0;
  int flood_slow = 0;
  longint flood_quick_sum = 0;
  int flood_in_window = 0;
  bit flood_window_open = 0;
  int seated_most = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if ((!fill_mode || fill_stored < FILL_FLOWS) && el_ftbl.u_ftbl_chk.seated > seated_most)
        seated_most = el_ftbl.u_ftbl_chk.seated;
      if (el_ftbl.kick_start) flood_searches++;
      if (el_ftbl.kick_finish && el_ftbl.kick_aborted) flood_stopped++;
      if (el_ftbl.u_ops.check_result_valid && !el_ftbl.u_ops.check_result_refused && el_ftbl.u_ops.seats_full_q)
        flood_seat_refusals++;
      if (el_ftbl.u_ops.check_result_valid && !el_ftbl.u_ops.check_result_refused && !el_ftbl.u_ops.seats_full_q)
        flood_seated++;
    end
  end

  function automatic void flood_accepted(request_t item);
    if (cycle - item.offered > accept_delay_max) accept_delay_max = cycle - item.offered;
  endfunction

  always @(posedge clk) begin
    if (rst_n && flood_mode && rsp_valid && rsp_ready) begin
      automatic int     tag = int'(rsp_tag);
      automatic longint latency;
      if (rsp_kind != EL_FTQ_LOOKUP) begin
        fail("flood: answer to a request never sent");
      end else if (tag < FLOOD_PRESENT) begin
        if (!present_busy[tag]) fail($sformatf("flood: present flow %0d answered twice", tag));
        if (rsp_status != EL_LKS_HIT || rsp_slot != present_slot[tag] || rsp_ctx != present_ctx[tag])
          fail($sformatf("flood: present flow %0d status %0d slot %0d", tag, rsp_status, rsp_slot));
        latency = cycle - present_offered[tag];
        present_latency_sum += latency;
        if (latency > present_latency_max) present_latency_max = latency;
        present_answers++;
        present_busy[tag] = 0;
      end else if (!flood_offered.exists(tag)) begin
        fail($sformatf("flood: answer for tag %0d never sent", tag));
      end else begin
        if (rsp_status != EL_LKS_FULL || rsp_slot != EL_SLOT_W'(EL_FTQ_FULL_REFUSED))
          fail($sformatf("flood: new flow status %0d slot %0d, expected a refusal", rsp_status, rsp_slot));
        latency = cycle - flood_offered[tag];
        if (latency > FLOOD_LATENCY_LIMIT) flood_slow++;
        else flood_quick_sum += latency;
        if (flood_window_open) flood_in_window++;
        flood_latency_sum += latency;
        if (latency > flood_latency_max) flood_latency_max = latency;
        flood_offered.delete(tag);
        flood_refused++;
        flood_last_answer = cycle;
      end
    end
  end

  function automatic request_t flood_item(input int tag, input logic [EL_KEY_W-1:0] key,
                                          input logic [EL_FP_W-1:0] fp,
                                          input logic [EL_BUCKET_W-1:0] bucket);
    request_t item;
    item.kind        = EL_FTQ_LOOKUP;
    item.flow        = tag;
    item.create      = 1;
    item.raw         = 1;
    item.raw_key     = key;
    item.raw_fp      = fp;
    item.raw_bucket1 = bucket;
    item.raw_bucket2 = bucket ^ distance(fp);
    item.slot        = '0;
    item.ctx         = '0;
    item.offered     = cycle;
    return item;
  endfunction

  // One measurement window; returns the present lookups answered in it.
  task automatic flood_window(input bit flood, output int answers, output longint window);
    string  mode_name = !flood ? "alone" : event_stall ? "flood, event port stalled" : "flood";
    int     next_tag = 0;
    int     sent = 0;
    longint start = cycle;
    present_answers = 0;
    present_latency_sum = 0;
    present_latency_max = 0;
    flood_refused = 0;
    flood_latency_sum = 0;
    flood_latency_max = 0;
    accept_delay_max = 0;
    flood_searches = 0;
    flood_stopped = 0;
    flood_seat_refusals = 0;
    flood_seated = 0;
    flood_slow = 0;
    flood_quick_sum = 0;
    flood_in_window = 0;
    flood_window_open = 1;
    for (int step = 0; step < FLOOD_CYCLES; step++) begin
      if (flood && step % LINE_RATE_CYCLES == 0) begin
        int tag;
        logic [EL_FP_W-1:0] fp = {16'($urandom()), 32'($urandom())};
        // an insert that waits for the engine keeps its tag for long
        do begin
          tag = FLOOD_TAG_FIRST + next_tag;
          next_tag = (next_tag + 1) % FLOOD_TAGS;
        end while (flood_offered.exists(tag));
        flood_offered[tag] = cycle;
        send_queue.push_back(flood_item(tag, fill_key(sent), fp,
                                        EL_BUCKET_W'($urandom_range(0, FILL_BUCKETS - 1))));
        sent++;
      end
      for (int flow = 0; flow < FLOOD_PRESENT; flow++) begin
        if (!present_busy[flow]) begin
          present_busy[flow] = 1;
          present_offered[flow] = cycle;
          send_queue.push_back(flood_item(flow, present_key[flow], present_fp[flow], present_bucket[flow]));
        end
      end
      @(posedge clk);
    end
    answers = present_answers;
    window = cycle - start;
    flood_window_open = 0;
    while (send_queue.size() != 0 || req_valid || flood_offered.size() != 0) @(posedge clk);
    for (int flow = 0; flow < FLOOD_PRESENT; flow++) while (present_busy[flow]) @(posedge clk);
    if (flood) begin
      if (flood_refused != sent) fail($sformatf("flood: %0d of %0d new flows refused", flood_refused, sent));
      count_full += flood_refused;
      // Only an insert that took a seat at the engine may wait longer.
      if (flood_slow > flood_seated)
        fail($sformatf("flood: %0d refusals above %0d cycles, %0d inserts took a seat", flood_slow,
                       FLOOD_LATENCY_LIMIT, flood_seated));
      $display("flood: %0d new flows refused, %0d in the window (%0.2f cycles per refused frame), latency mean %0d max %0d, mean %0.1f without a seat",
               flood_refused, flood_in_window, real'(window) / flood_in_window,
               flood_latency_sum / flood_refused, flood_latency_max,
               real'(flood_quick_sum) / (flood_refused - flood_slow));
      $display("flood: %0d took a seat at the engine, %0d searches, %0d stopped for the head, %0d refused with the seats taken, %0d above %0d cycles",
               flood_seated, flood_searches, flood_stopped, flood_seat_refusals, flood_slow, FLOOD_LATENCY_LIMIT);
    end
    $display("flood: present lookups (%0s) %0d in %0d cycles (%0.2f cycles each), latency mean %0d max %0d, longest port wait %0d",
             mode_name, answers, window, real'(window) / answers,
             present_latency_sum / present_answers, present_latency_max, accept_delay_max);
  endtask

  task automatic run_flood();
    int     alone_answers;
    int     flood_answers;
    longint window;
    int     probes;
    latency_base = 60;
    latency_spread = 4;
    ready_percent = 100;
    full_speed = 1;
    watchdog_limit = 8 * FLOOD_CYCLES;

    // every entry of every bucket valid, never cached, never held
    for (int bucket = 0; bucket < FILL_BUCKETS; bucket++) begin
      logic [EL_AXI_DATA_W-1:0] block;
      for (int entry = 0; entry < 4; entry++) begin
        logic [63:0] word = '0;
        word[EL_SIGE_VALID] = 1'b1;
        word[EL_SIGE_WRITTEN] = 1'b1;
        word[EL_SIGE_FP_LSB+:EL_FP_W] = {16'($urandom()), 32'($urandom())};
        block[entry*64+:64] = word;
      end
      memory[block_word(bucket)] = block;
    end

    // present flows stored in entries of their own buckets
    for (int flow = 0; flow < FLOOD_PRESENT; flow++) begin
      logic [EL_AXI_DATA_W-1:0] block;
      logic [63:0] word = '0;
      int entry = $urandom_range(0, 3);
      int slot;
      present_bucket[flow] = EL_BUCKET_W'(flow * (FILL_BUCKETS / FLOOD_PRESENT) + $urandom_range(8, 1000));
      present_fp[flow] = {16'($urandom()), 32'($urandom())};
      present_key[flow] = fill_key(FILL_FLOWS + flow);
      present_ctx[flow] = random_ctx(0);
      present_busy[flow] = 0;
      slot = int'(present_bucket[flow]) * 4 + entry;
      present_slot[flow] = EL_SLOT_W'(slot);
      word[EL_SIGE_VALID] = 1'b1;
      word[EL_SIGE_WRITTEN] = 1'b1;
      word[EL_SIGE_FP_LSB+:EL_FP_W] = present_fp[flow];
      block = memory[block_word(int'(present_bucket[flow]))];
      block[entry*64+:64] = word;
      memory[block_word(int'(present_bucket[flow]))] = block;
      memory[slot_word(slot)] = present_key[flow][0+:EL_AXI_DATA_W];
      memory[slot_word(slot)+1] = {{(512 - EL_KEY_W) {1'b0}}, present_key[flow][EL_AXI_DATA_W+:EL_KEY_W-EL_AXI_DATA_W]};
      memory[slot_word(slot)+2] = present_ctx[flow][0+:EL_AXI_DATA_W];
      memory[slot_word(slot)+3] = present_ctx[flow][EL_AXI_DATA_W+:EL_AXI_DATA_W];
    end

    flood_mode = 1;
    flood_window(0, alone_answers, window);
    for (int stalled = 0; stalled < 2; stalled++) begin
      probes = probes_seen();
      event_stall = stalled != 0;
      flood_window(1, flood_answers, window);
      event_stall = 0;
      if (probes_seen() == probes) fail("flood: no search ran during the flood");
      if (real'(flood_answers) < FLOOD_RATE_SHARE * real'(alone_answers))
        fail($sformatf("flood: %0d present lookups beside the flood, %0d alone", flood_answers, alone_answers));
      if (present_latency_max > FLOOD_LATENCY_LIMIT)
        fail($sformatf("flood: a present lookup took %0d cycles", present_latency_max));
    end
    flood_mode = 0;
    full_speed = 0;
    wait_cycles(100);
    if (count_merged == 0) fail("flood: no refusal found the event records all waiting");
  endtask

  // ==========================================================================
  // Sweep pace against age aliasing
  // ==========================================================================
  // SWEEP_RATE alone would leave a bucket unvisited for far longer than the
  // 256-epoch alias period; the forced pace must visit it often enough that
  // the idle flow is aged between 100 and 100 + 64 epochs after its last
  // write-back.
  localparam int EPOCH_CYCLES = 40000;

  task automatic run_sweep_alias();
    int flow = 0;
    int seen_at;
    int aged_at = -1;
    int last_visit = -1;
    int longest = 0;
    latency_base = 4;
    latency_spread = 8;
    ready_percent = 100;
    watchdog_limit = 40000000;
    place_flow(flow, 2, 3);
    lookup_on(flow);
    write_back(flow);
    seen_at = int'(now);
    cfg_sweep_rate = 16'hFFFF;
    while (aged_at < 0 && int'(now) - seen_at < 300) begin
      for (int step = 0; step < EPOCH_CYCLES; step++) begin
        @(posedge clk);
        if (el_ftbl.u_sweep.sweep_alloc && el_ftbl.u_sweep.sweep_bucket == 2) begin
          if (last_visit >= 0 && int'(now) - last_visit > longest) longest = int'(now) - last_visit;
          last_visit = int'(now);
        end
        if (count_aged_pulses != 0 && aged_at < 0) aged_at = int'(now);
      end
      now = now + 1;
    end
    cfg_sweep_rate = 16'd0;
    wait_cycles(200);
    if (aged_at < 0) fail($sformatf("idle flow not aged %0d epochs after its write-back", int'(now) - seen_at));
    else if (aged_at - seen_at <= 100 || aged_at - seen_at > 165)
      fail($sformatf("idle flow aged %0d epochs after its write-back", aged_at - seen_at));
    if (longest > 65) fail($sformatf("bucket unvisited for %0d epochs", longest));
    $display("sweep: flow aged %0d epochs after its write-back, longest visit gap %0d epochs",
             aged_at - seen_at, longest);
    table_valid[flow_slot[flow]] = 0;
    check_memory();
  endtask

  // ==========================================================================
  // Quiesce of the sweep
  // ==========================================================================
  // The sweep runs over the first buckets and is quiesced before it reaches
  // the idle flow's bucket. The step in flight must finish within
  // QUIESCE_SETTLE cycles, after which the unit stays idle with no DRAM read
  // and the cursor holds, although the flow has expired meanwhile. Once the
  // quiesce clears, the sweep resumes at the bucket and entry where it
  // stopped and ages the flow.
  localparam int QUIESCE_SETTLE = 2000;
  localparam int QUIESCE_HOLD = 20000;
  localparam int QUIESCE_BUCKET = 12;

  task automatic run_quiesce();
    int flow = 0;
    int settle = 0;
    int quiet_reads = 0;
    int steps = 0;
    int busy = 0;
    int resume_wait = 0;
    logic [EL_BUCKET_W-1:0] stop_bucket;
    logic [2:0] stop_from;
    place_flow(flow, QUIESCE_BUCKET, QUIESCE_BUCKET + 1);
    lookup_on(flow);
    write_back(flow);
    cfg_sweep_rate = 16'd4;
    while (el_ftbl.u_sweep.sweep_bucket_q < 5) @(posedge clk);
    @(negedge clk);
    quiesce = 1'b1;

    while ((el_ftbl.u_sweep.sweep_active_q || !idle) && settle < QUIESCE_SETTLE) begin
      @(posedge clk);
      settle++;
    end
    if (settle >= QUIESCE_SETTLE) fail("sweep step not finished after the quiesce");
    stop_bucket = el_ftbl.u_sweep.sweep_bucket_q;
    stop_from = el_ftbl.u_sweep.sweep_from_q;
    now = now + 150;
    for (int step = 0; step < QUIESCE_HOLD; step++) begin
      @(posedge clk);
      if (arvalid) quiet_reads++;
      if (el_ftbl.u_sweep.sweep_alloc) steps++;
      if (!idle) busy++;
    end
    if (quiet_reads != 0 || steps != 0 || busy != 0)
      fail($sformatf("%0d sweep steps, %0d DRAM read cycles and %0d busy cycles while quiesced",
                     steps, quiet_reads, busy));
    if (count_aged_pulses != 0) fail("flow aged while quiesced");
    if (el_ftbl.u_sweep.sweep_bucket_q != stop_bucket || el_ftbl.u_sweep.sweep_from_q != stop_from)
      fail("sweep cursor moved while quiesced");

    @(negedge clk);
    quiesce = 1'b0;
    while (!el_ftbl.u_sweep.sweep_alloc && resume_wait < QUIESCE_SETTLE) begin
      @(posedge clk);
      resume_wait++;
    end
    if (resume_wait >= QUIESCE_SETTLE) fail("sweep did not resume after the quiesce");
    else if (el_ftbl.u_sweep.sweep_bucket != stop_bucket || el_ftbl.u_sweep.sweep_from != stop_from)
      fail($sformatf("sweep resumed at bucket %0d entry %0d, stopped at bucket %0d entry %0d",
                     el_ftbl.u_sweep.sweep_bucket, el_ftbl.u_sweep.sweep_from, stop_bucket, stop_from));
    while (el_ftbl.u_sweep.sweep_bucket_q <= QUIESCE_BUCKET + 1) @(posedge clk);
    while (el_ftbl.u_sweep.sweep_active_q) @(posedge clk);
    cfg_sweep_rate = 16'd0;
    wait_cycles(50);
    if (count_aged_pulses != 1) fail($sformatf("%0d flows aged after the quiesce, expected 1", count_aged_pulses));
    $display("quiesce: step finished %0d cycles after the quiesce, resumed at bucket %0d after %0d cycles",
             settle, stop_bucket, resume_wait);
    table_valid[flow_slot[flow]] = 0;
    check_memory();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    rst_n = 1'b0;
    cfg_untracked = 2'd0;
    cfg_idle_timeout = 32'd100;
    cfg_sweep_rate = 16'd0;
    quiesce = 1'b0;
    now = 32'd0;
    init_start = 1'b0;
    hold_valid = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    make_flows();
    initialize();
    case (test_name)
      "random": begin
        run_random(4000);
        wait_cycles(100);
        check_memory();
        if (count_new == 0 || count_full == 0 || count_kicked == 0)
          fail("random traffic missed inserts, kick-outs or a full table");
      end
      "delete_then_lookup": run_delete_then_lookup();
      "writeback_delete_order": run_writeback_delete_order();
      "writeback_strobe": run_writeback_strobe();
      "sweep": run_sweep();
      "kick_cached_victim": run_kick(7);
      "kick_all_cached": run_kick(8);
      "kick_free_victims": run_kick(0);
      "kick_freed_root": run_kick_freed_root();
      "reset": run_reset();
      "axi_errors": run_axi_errors();
      "clear_retry": run_clear_retry();
      "insert_retry": run_insert_retry();
      "writeback_retry": run_writeback_retry();
      "writeback_lost": run_writeback_lost();
      "writeback_patterns": run_writeback_patterns();
      "lost_table": run_lost_table();
      "lost_reuse": run_lost_reuse();
      "lost_hold": run_lost_hold();
      "writeback_takeback": run_writeback_takeback();
      "kick_fill": run_fill();
      "sweep_alias": run_sweep_alias();
      "quiesce": run_quiesce();
      "hold_load": run_hold_load();
      "load_lock": run_load_lock();
      "refused": run_refused();
      "flood": run_flood();
      "lock_wait": run_lock_wait();
      default: fail({"unknown test ", test_name});
    endcase
    wait_cycles(100);
    if (count_insert_pulses != count_new) fail("insert counter differs from NEW answers");
    if (count_full_pulses != count_full || count_events + count_merged != count_full)
      fail($sformatf("table-full count %0d, %0d events and %0d merged for %0d refusals", count_full_pulses,
                     count_events, count_merged, count_full));
    if (count_delete_pulses != count_delete) fail("delete counter differs from delete answers");
    if (!idle) fail("table not idle at the end");
    if (errors == 0) begin
      $display("PASS %s: %0d responses, %0d new, %0d full, %0d deletes, %0d relocated inserts, %0d moves",
               test_name, count_responses, count_new, count_full, count_delete, count_kicked, count_moves);
      $finish;
    end else begin
      $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    end
  end

endmodule

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
/* verilator lint_on WIDTH */
