// ============================================================================
// tb_el_rsm.sv : reassembly store unit testbench
// ============================================================================

`include "el_defs.vh"
`include "el_tcp_defs.vh"
`include "el_rsm_defs.vh"

// Testbench models drive at the falling edge with blocking assignments
/* verilator lint_off BLKSEQ */
// Model fields are plain integers
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// Inputs start known before the first falling edge
/* verilator lint_off PROCASSINIT */
// Event and init outputs are checked by the bound checker only
/* verilator lint_off UNUSEDSIGNAL */

module tb_el_rsm;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int MAX_FLOWS = 64;
  localparam int CELLS = 2048;
  localparam longint LIST_BASE = 64'h01_0000_0000;
  localparam longint BLOCK_BASE = 64'h02_0000_0000;
  localparam longint STACK_BASE = 64'h03_0000_0000;

  localparam bit [1:0] RESP_SLVERR = 2'b10;

  localparam int MODE_RANDOM = 0;
  localparam int MODE_ORDER = 1;
  localparam int MODE_FULL = 2;
  localparam int MODE_POOL = 3;
  localparam int MODE_FREE = 4;
  localparam int MODE_SKIP = 5;
  localparam int MODE_SLOWB = 6;
  localparam int MODE_COMPARE = 7;
  localparam int MODE_SPAN = 8;
  localparam int MODE_VOID = 9;
  localparam int MODE_KEEP = 10;
  localparam int MODE_FIN = 11;
  localparam int MODE_AXIERR = 12;
  localparam int MODE_FINDATA = 13;
  localparam int MODE_SPLIT = 14;
  localparam int MODE_LISTWR = 15;
  localparam int MODE_STALE = 16;

  int mode = MODE_RANDOM;
  int commands = 400;
  int blocks_cfg = 61;
  int flows = 8;
  int unit_max = 1000;
  int valid_pct = 70;
  int ready_pct = 70;
  int b_min = 2;
  int b_max = 40;
  int r_min = 10;
  int r_max = 60;
  int resets = 0;
  int corrupt_pct = 20;
  int keep_pct = 0;
  int read_error_pct = 0;
  int fin_pct = 10;
  int list_error_pct = 0;
  int list_write_error_pct = 0;
  int spill_error_pct = 0;
  int init_fail_burst = -1;
  longint watchdog = 3000000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  always #1 clk = ~clk;
  /* verilator lint_off SYNCASYNCNET */
  logic   rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
  longint busy_cycles = 0;
  always @(posedge clk) if (rst_n && !idle) busy_cycles <= busy_cycles + 1;

  logic                     tcp_valid = 1'b0;
  logic                     tcp_ready;
  logic [    EL_RSOP_W-1:0] tcp_op = '0;
  logic [     EL_PKT_W-1:0] tcp_pkt = '0;
  logic [    EL_FLOW_W-1:0] tcp_flow = '0;
  logic [    EL_SLOT_W-1:0] tcp_slot = '0;
  logic [             31:0] tcp_seq = '0;
  logic                     fc_valid;
  logic                     fc_ready = 1'b0;
  logic [     EL_PKT_W-1:0] fc_pkt;
  logic [    EL_FLOW_W-1:0] fc_flow;
  logic                     fc_op_valid;
  logic                     fc_op_ready = 1'b0;
  logic [    EL_FCOP_W-1:0] fc_op;
  logic [    EL_FLOW_W-1:0] fc_op_flow;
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
  logic                     pbuf_vd_valid;
  logic                     pbuf_vd_ready = 1'b0;
  logic [  EL_PKT_ID_W-1:0] pbuf_vd_pkt;
  logic                     pbuf_vd_kept;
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
  logic [ EL_AXI_TAG_W-1:0] axi_btag = '0;
  logic [              1:0] axi_bresp = '0;
  logic                     axi_arvalid;
  logic                     axi_arready = 1'b0;
  logic [ EL_AXI_TAG_W-1:0] axi_artag;
  logic [EL_AXI_ADDR_W-1:0] axi_araddr;
  logic [ EL_AXI_LEN_W-1:0] axi_arlen;
  logic                     axi_rvalid = 1'b0;
  logic                     axi_rready;
  logic [ EL_AXI_TAG_W-1:0] axi_rtag = '0;
  logic [EL_AXI_DATA_W-1:0] axi_rdata = '0;
  logic [              1:0] axi_rresp = '0;
  logic                     axi_rlast = 1'b0;
  logic                     evq_valid;
  logic [   EL_EVENT_W-1:0] evq_event;
  logic                     init_start = 1'b0;
  logic                     init_done;
  logic [              2:0] cnt_inc;
  logic                     hold_waiting;
  logic                     idle;

  el_rsm dut (
      .clk           (clk),
      .rst_n         (rst_n),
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
      .axi_btag      (axi_btag),
      .axi_bresp     (axi_bresp),
      .axi_arvalid   (axi_arvalid),
      .axi_arready   (axi_arready),
      .axi_artag     (axi_artag),
      .axi_araddr    (axi_araddr),
      .axi_arlen     (axi_arlen),
      .axi_rvalid    (axi_rvalid),
      .axi_rready    (axi_rready),
      .axi_rtag      (axi_rtag),
      .axi_rdata     (axi_rdata),
      .axi_rresp     (axi_rresp),
      .axi_rlast     (axi_rlast),
      .evq_valid     (evq_valid),
      .evq_ready     (1'b1),
      .evq_event     (evq_event),
      .cfg_list_base (EL_AXI_ADDR_W'(LIST_BASE)),
      .cfg_block_base(EL_AXI_ADDR_W'(BLOCK_BASE)),
      .cfg_stack_base(EL_AXI_ADDR_W'(STACK_BASE)),
      .cfg_blocks    (EL_BLOCK_W'(blocks_cfg)),
      .init_start    (init_start),
      .init_done     (init_done),
      .cnt_inc       (cnt_inc),
      .hold_waiting  (hold_waiting),
      .idle          (idle)
  );

  // ==========================================================================
  // Errors
  // ==========================================================================
  int errors = 0;

  function automatic void fail(string text);
    /*verilator no_inline_task*/
    errors++;
    $display("ERROR @%0d: %s", cycle, text);
    if (errors > 10) begin
      $display("FAIL: tb_el_rsm (too many errors)");
      $fatal(1);
    end
  endfunction

  function automatic bit chance(int percent);
    /*verilator no_inline_task*/
    return $urandom_range(99) < percent;
  endfunction

  // ==========================================================================
  // Segments and expectations
  // ==========================================================================
  // Testbench classes live in the testbench module
  /* verilator lint_off DECLFILENAME */
  class Seg;
    int                  dir;
    bit           [31:0] seq;
    int                  plen;
    int                  poff;
    int                  len;
    bit           [ 7:0] flags;
    bit           [ 3:0] port;
    bit           [31:0] ack;
    byte unsigned        data  [];
    bit                  lost;
    bit                  kept;
  endclass

  localparam int EXP_OP = 0;
  localparam int EXP_NAK = 1;
  localparam int EXP_REINJECT = 2;
  localparam int EXP_ANSWER = 3;
  localparam int EXP_VOID = 4;
  localparam int EXP_KEPT = 5;
  localparam int EXP_LOST = 6;

  // Hold outcomes forced by an injected error
  localparam int FAIL_NONE = 0;
  localparam int FAIL_READ = 1;
  localparam int FAIL_WRITE = 2;
  // every attempt of the list record write fails
  localparam int FAIL_LIST_WRITE = 3;

  class Expect;
    int                 kind;
    bit [EL_FCOP_W-1:0] op;
    int                 flow;
    bit [ EL_PKT_W-1:0] pkt;
    bit [ EL_AUX_W-1:0] aux;
    Seg                 seg;
  endclass

  class Cmd;
    bit [EL_RSOP_W-1:0] op;
    bit [ EL_PKT_W-1:0] pkt;
    int                 flow;
    bit [         31:0] seq;
  endclass
  /* verilator lint_on DECLFILENAME */

  // ==========================================================================
  // Packet buffer model
  // ==========================================================================
  bit [EL_WORD_W-1:0] cell_word [CELLS] [2];
  bit [EL_CELL_W-1:0] cell_next [CELLS];
  bit                 cell_used [CELLS];
  int                 frame_len [CELLS];
  bit [EL_PORT_W-1:0] frame_port[CELLS];
  int                 free_cells[    $];

  function automatic void pb_reset();
    /*verilator no_inline_task*/
    free_cells.delete();
    for (int i = 0; i < CELLS; i++) begin
      cell_used[i] = 1'b0;
      free_cells.push_back(i);
    end
  endfunction

  function automatic int pb_store(byte unsigned data[], bit [3:0] port);
    /*verilator no_inline_task*/
    int cells = (data.size() + 63) / 64;
    int chain[$];
    if (cells > free_cells.size()) begin
      fail("packet buffer model out of cells");
      return 0;
    end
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
    foreach (data[i]) begin
      cell_word[chain[i/64]][(i%64)/32][(i%32)*8+:8] = data[i];
    end
    frame_len[chain[0]]  = data.size();
    frame_port[chain[0]] = port;
    return chain[0];
  endfunction

  function automatic void pb_read(int id, output byte unsigned data[]);
    /*verilator no_inline_task*/
    int at_cell = id;
    data = new[frame_len[id]];
    foreach (data[i]) begin
      if ((i > 0) && (i % 64 == 0)) at_cell = cell_next[at_cell];
      data[i] = cell_word[at_cell][(i%64)/32][(i%32)*8+:8];
    end
  endfunction

  function automatic void pb_free(int id);
    /*verilator no_inline_task*/
    int at_cell = id;
    int cells = (frame_len[id] + 63) / 64;
    for (int c = 0; c < cells; c++) begin
      if (!cell_used[at_cell])
        fail($sformatf("free of an unused cell %0d (frame %0d)", at_cell, id));
      cell_used[at_cell] = 1'b0;
      free_cells.push_back(at_cell);
      at_cell = cell_next[at_cell];
    end
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  Seg            held               [MAX_FLOWS] [$];
  // A flow whose list record could not be written: the unit no longer
  // reads it, and el_tcp still counts the segments it held then
  bit            stale              [MAX_FLOWS];
  int            ghost_count        [MAX_FLOWS] [2];
  bit     [31:0] ghost_low          [MAX_FLOWS] [2];
  bit     [31:0] next_seq           [MAX_FLOWS] [2];
  int            unit_len           [MAX_FLOWS];
  int            in_use;
  int            exp_counts         [        3];
  longint        bytes_held = 0;
  longint        bytes_released = 0;
  int            got_counts         [        3];
  int            answers            [        4];
  int            voids = 0;
  int            kept = 0;
  int            kept_void = 0;
  int            full_conflicts = 0;
  int            long_conflicts = 0;
  int            fin_held = 0;
  int            fin_refused = 0;
  int            fin_conflicts = 0;
  int            split_conflicts = 0;
  int            failed_commands = 0;
  int            stale_commands = 0;
  int            pool_lost = 0;
  int            unkept_holds = 0;
  int            repeated_writes = 0;
  int            lost_records = 0;
  int            lost_frees = 0;
  bit            given_id           [int];
  bit            lost_keys          [bit [32:0]];
  // Records and pin operations of each flow, in order; flows interleave
  Expect         exp_out            [MAX_FLOWS] [$];
  // frees of the frames of stored holds, in order within each flow
  int            exp_vd             [MAX_FLOWS] [$];
  int            vd_flow            [int];
  // the kept mark that each expected free carries
  bit            exp_vd_kept        [MAX_FLOWS] [$];
  Cmd            cmd_q              [        $];
  // blocks that releases sent since the last drain give back
  int            release_blocks_out = 0;

  // Blocks the pool holds: all, or those below the first initialization
  // burst whose write failed, less the blocks of stack beats given up
  function automatic int usable_blocks();
    /*verilator no_inline_task*/
    if ((init_fail_burst >= 0) && (128 * init_fail_burst < blocks_cfg)) return 128 * init_fail_burst;
    return blocks_cfg;
  endfunction

  function automatic int pool_size();
    /*verilator no_inline_task*/
    return usable_blocks() - pool_lost;
  endfunction

  function automatic bit [EL_SLOT_W-1:0] slot_of(int flow);
    /*verilator no_inline_task*/
    return EL_SLOT_W'(flow * 37 + 5);
  endfunction

  function automatic int dir_count(int flow, int dir);
    /*verilator no_inline_task*/
    int n = 0;
    foreach (held[flow][i]) if (held[flow][i].dir == dir) n++;
    return n;
  endfunction

  // Held entries of one direction in sequence order (kept sorted on insert)
  function automatic bit [31:0] dir_low(int flow, int dir);
    /*verilator no_inline_task*/
    foreach (held[flow][i]) if (held[flow][i].dir == dir) return held[flow][i].seq;
    return 32'd0;
  endfunction

  function automatic bit [EL_PKT_W-1:0] seg_record(Seg s, int id);
    /*verilator no_inline_task*/
    bit [EL_PKT_W-1:0] pkt = '0;
    pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W] = EL_PKT_ID_W'(id);
    pkt[EL_PKT_LEN_LSB+:EL_LEN_W] = EL_LEN_W'(s.len);
    pkt[EL_PKT_PORT_LSB+:EL_PORT_W] = s.port;
    pkt[EL_PKT_DIR_LSB] = s.dir[0];
    pkt[EL_PKT_POFF_LSB+:EL_OFF_W] = EL_OFF_W'(s.poff);
    pkt[EL_PKT_PLEN_LSB+:EL_LEN_W] = EL_LEN_W'(s.plen);
    pkt[EL_PKT_SEQ_LSB+:32] = s.seq;
    pkt[EL_PKT_FLAGS_LSB+:8] = s.flags;
    pkt[EL_PKT_ACK_LSB+:32] = s.ack;
    return pkt;
  endfunction

  function automatic void push_cmd(bit [EL_RSOP_W-1:0] op, bit [EL_PKT_W-1:0] pkt, int flow,
                                   bit [31:0] seq);
    /*verilator no_inline_task*/
    Cmd c = new;
    c.op   = op;
    c.pkt  = pkt;
    c.flow = flow;
    c.seq  = seq;
    cmd_q.push_back(c);
  endfunction

  function automatic void expect_op(bit [EL_FCOP_W-1:0] op, int flow);
    /*verilator no_inline_task*/
    Expect e = new;
    e.kind = EXP_OP;
    e.op   = op;
    e.flow = flow;
    exp_out[e.flow].push_back(e);
  endfunction

  // Stream bytes of a direction, so that copies of the same bytes agree
  function automatic byte unsigned stream_byte(int flow, int dir, bit [31:0] seq);
    /*verilator no_inline_task*/
    bit [31:0] mix = (seq * 32'h9E37_79B1) ^ (32'(flow) << 20) ^ (32'(dir) << 28);
    return 8'(mix ^ (mix >> 13) ^ (mix >> 24));
  endfunction

  // Sequence numbers of a segment: payload and FIN
  function automatic int span_of(Seg s);
    /*verilator no_inline_task*/
    return s.plen + int'(s.flags[EL_TCPF_FIN]);
  endfunction

  // Frame with stream payload; one payload byte may differ from the stream
  function automatic Seg make_seg(int flow, int dir, bit [31:0] seq, int plen, int poff,
                                  int corrupt, int flip, int fin = -1);
    /*verilator no_inline_task*/
    Seg s = new;
    s.dir   = dir;
    s.seq   = seq;
    s.plen  = plen;
    s.poff  = poff;
    s.len   = poff + plen;
    s.flags = 8'($urandom);
    s.flags[EL_TCPF_FIN] = (fin >= 0) ? fin[0] : 1'b0;
    s.port  = 4'($urandom);
    s.ack   = $urandom;
    s.data  = new[s.len];
    foreach (s.data[i]) s.data[i] = 8'($urandom);
    for (int i = 0; i < plen; i++) s.data[poff+i] = stream_byte(flow, dir, seq + 32'(i));
    if ((plen != 0) && chance(corrupt)) begin
      int at = poff + $urandom_range(plen - 1);
      s.data[at] = s.data[at] ^ 8'($urandom_range(255, 1));
    end
    if ((flip >= 0) && (flip < plen)) s.data[poff+flip] = s.data[poff+flip] ^ 8'h5A;
    return s;
  endfunction

  // Overlap with held bytes of the direction: any payload byte differing,
  // every sequence number held (a FIN takes the one after the payload), and
  // a payload byte at or beyond the number of a held FIN
  function automatic void overlap(int flow, Seg s, output bit differ, output bit all_held,
                                  output bit past_fin);
    /*verilator no_inline_task*/
    differ   = 1'b0;
    past_fin = 1'b0;
    all_held = (span_of(s) != 0);
    foreach (held[flow][k]) begin
      Seg h = held[flow][k];
      bit [31:0] beyond = s.seq + 32'(s.plen) - (h.seq + 32'(h.plen));
      if ((h.dir == s.dir) && h.flags[EL_TCPF_FIN] && (s.plen != 0) && !beyond[31] && (beyond != 0))
        past_fin = 1'b1;
    end
    for (int i = 0; i < span_of(s); i++) begin
      bit covered;
      byte unsigned mine;
      covered = 1'b0;
      mine = (i < s.plen) ? s.data[s.poff+i] : 8'd0;
      for (int k = 0; k < held[flow].size(); k++) begin
        Seg h;
        bit [31:0] at;
        int where;
        byte unsigned theirs;
        h = held[flow][k];
        at = s.seq + 32'(i) - h.seq;
        if ((h.dir == s.dir) && (at < 32'(span_of(h)))) begin
          covered = 1'b1;
          if ((i < s.plen) && (at < 32'(h.plen))) begin
            where = h.poff + int'(at);
            theirs = h.data[where];
            if (theirs != mine) differ = 1'b1;
          end
        end
      end
      if (!covered) all_held = 1'b0;
    end
  endfunction

  // Command record with the summary el_tcp sends
  function automatic bit [EL_PKT_W-1:0] command_record(Seg s, int id, int flow);
    /*verilator no_inline_task*/
    bit [EL_PKT_W-1:0] pkt = seg_record(s, id);
    pkt[EL_PKT_AUX_LSB+EL_AUX_LOWSEQ_LSB+:32] = dir_low(flow, s.dir);
    pkt[EL_PKT_AUX_LSB+EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W] = EL_AUX_COUNT_W'(dir_count(flow, s.dir));
    pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_OTHER] = (dir_count(flow, 1 - s.dir) != 0);
    if (stale[flow]) begin
      pkt[EL_PKT_AUX_LSB+EL_AUX_LOWSEQ_LSB+:32] = ghost_low[flow][s.dir];
      pkt[EL_PKT_AUX_LSB+EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W] = EL_AUX_COUNT_W'(ghost_count[flow][s.dir]);
      pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_OTHER] = (ghost_count[flow][1-s.dir] != 0);
    end
    return pkt;
  endfunction

  // el_tcp still counts segments of a stale flow, so its commands read no record
  function automatic bit stale_read(int flow);
    /*verilator no_inline_task*/
    return stale[flow] && ((ghost_count[flow][0] != 0) || (ghost_count[flow][1] != 0));
  endfunction

  function automatic int stale_count();
    /*verilator no_inline_task*/
    int n = 0;
    foreach (stale[f]) n += int'(stale[f]);
    return n;
  endfunction

  // Every stale slot is in use by other flows, so a record of this flow that
  // could not be written could not be kept
  function automatic bit no_room(int flow);
    /*verilator no_inline_task*/
    return (stale_count() >= EL_RSM_STALE_SLOTS) && !stale[flow];
  endfunction

  // A record that cannot be written is undefined in DRAM: every block it
  // lists, and the block of a failed hold, leaves the pool
  function automatic void give_up_record(int flow, bit hold_block);
    /*verilator no_inline_task*/
    if (no_room(flow)) fail($sformatf("model gives up the record of flow %0d without a slot", flow));
    for (int d = 0; d < 2; d++) begin
      ghost_count[flow][d] = dir_count(flow, d);
      ghost_low[flow][d] = dir_low(flow, d);
    end
    pool_lost += held[flow].size() + int'(hold_block);
    in_use -= held[flow].size();
    held[flow].delete();
    stale[flow] = 1'b1;
    failed_commands++;
  endfunction

  // Refusal or answer of a command that reads no record: the command's own summary
  function automatic void expect_unread(int kind, bit [EL_PKT_W-1:0] pkt, int flow,
                                        bit conflict = 0);
    /*verilator no_inline_task*/
    Expect e = new;
    e.kind = kind;
    e.flow = flow;
    e.pkt = pkt;
    e.pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = (kind == EXP_NAK) ? EL_PTYPE_HOLD_NAK :
        EL_PTYPE_REINJECT;
    e.pkt[EL_PKT_AUX_LSB+:EL_AUX_W] = '0;
    e.pkt[EL_PKT_AUX_LSB+:36] = pkt[EL_PKT_AUX_LSB+:36];
    e.pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_CONFLICT] = conflict;
    e.pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_ORIGIN] = (kind == EXP_ANSWER);
    if (kind == EXP_ANSWER) e.pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_FAILED] = 1'b1;
    exp_out[e.flow].push_back(e);
  endfunction

  // Release end without a frame: nothing held after an error
  function automatic void expect_void_error(int flow, int dir, bit [31:0] seq);
    /*verilator no_inline_task*/
    Expect e = new;
    e.kind = EXP_VOID;
    e.flow = flow;
    e.pkt = '0;
    e.pkt[EL_PKT_DIR_LSB] = dir[0];
    e.pkt[EL_PKT_SEQ_LSB+:32] = seq;
    e.pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_REINJECT;
    e.pkt[EL_PKT_AUX_LSB+:EL_AUX_W] = {1'b1, 2'd0, 1'b1, 4'd0, 32'd0};
    exp_out[e.flow].push_back(e);
  endfunction

  // Answer record: the command's record with a new type and the summary
  function automatic void expect_answer(int kind, bit [EL_PKT_W-1:0] pkt, int flow, int dir,
                                        bit conflict, bit past_fin = 0, bit failed = 0,
                                        bit counts_refused = 0);
    /*verilator no_inline_task*/
    Expect e = new;
    e.kind = kind;
    e.flow = flow;
    e.pkt = pkt;
    e.pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = (kind == EXP_NAK) ? EL_PTYPE_HOLD_NAK :
        EL_PTYPE_REINJECT;
    e.pkt[EL_PKT_AUX_LSB+:EL_AUX_W] = '0;
    e.pkt[EL_PKT_AUX_LSB+EL_AUX_LOWSEQ_LSB+:32] = dir_low(flow, dir);
    e.pkt[EL_PKT_AUX_LSB+EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W] = EL_AUX_COUNT_W'(dir_count(flow, dir));
    e.pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_CONFLICT] = conflict;
    e.pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_ORIGIN] = (kind == EXP_ANSWER);
    e.pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_FIN_CONFLICT] = past_fin;
    if (failed) e.pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_FAILED] = 1'b1;
    // el_pbuf counts HOLD_REFUSED for a refusal that carries the mark
    if (counts_refused) begin
      e.pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_REFUSED] = 1'b1;
      exp_counts[1]++;
    end
    exp_out[e.flow].push_back(e);
    answers[(kind == EXP_ANSWER) ? 2 + conflict : conflict]++;
  endfunction

  // HOLD: the pin passes with the command and is given back with UNPIN
  // With keep (EVASION_FWD) a conflicting segment is stored up to the first later held entry,
  // and refused when it reaches past a later held entry
  function automatic void gen_hold(int flow, int dir, bit [31:0] seq, int plen, int poff,
                                   int corrupt = 0, int flip = -1, bit keep = 0, int fin = -1,
                                   int fails = FAIL_NONE);
    /*verilator no_inline_task*/
    Seg s = make_seg(flow, dir, seq, plen, poff, corrupt, flip, fin);
    bit [EL_PKT_W-1:0] pkt;
    bit differ;
    bit all_held;
    bit past_fin;
    bit split = 1'b0;
    bit unkept;
    int id = pb_store(s.data, s.port);
    pkt = command_record(s, id, flow);
    pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_KEEP] = keep;
    push_cmd(EL_RSOP_HOLD, pkt, flow, seq);
    // a stale record is not read: the frame is dropped uncounted
    if (stale_read(flow)) begin
      expect_unread(EXP_NAK, pkt, flow);
      stale_commands++;
      expect_op(EL_FCOP_UNPIN, flow);
      return;
    end
    // with every stale slot taken by other flows the hold is refused as for
    // an empty pool and writes no record, so no write of it can fail
    unkept = no_room(flow);
    if (unkept && (fails == FAIL_LIST_WRITE)) fails = FAIL_NONE;
    // a hold of a flow that holds nothing writes the record afresh
    if (fails != FAIL_LIST_WRITE) stale[flow] = 1'b0;
    overlap(flow, s, differ, all_held, past_fin);
    foreach (held[flow][i]) begin
      bit [31:0] lead = held[flow][i].seq - seq;
      bit [31:0] beyond = seq + 32'(s.plen) - (held[flow][i].seq + 32'(held[flow][i].plen));
      if ((held[flow][i].dir == dir) && (held[flow][i].plen != 0) && !lead[31] && (lead != 0) &&
          (lead < 32'(s.plen)) && !beyond[31] && (beyond != 0))
        split = 1'b1;
    end
    // a list record or held bytes that cannot be read drop the frame uncounted
    if (fails == FAIL_READ) begin
      expect_answer(EXP_NAK, pkt, flow, dir, 1'b0);
      failed_commands++;
      expect_op(EL_FCOP_UNPIN, flow);
      return;
    end
    // data over a held FIN is refused as a conflict ahead of every other check
    if (past_fin && (s.len <= 2048)) begin
      expect_answer(EXP_NAK, pkt, flow, dir, 1'b1, 1'b1);
      fin_conflicts++;
      expect_op(EL_FCOP_UNPIN, flow);
      return;
    end
    // a kept conflict, all held or not, is refused only for want of a block,
    // as the ninth entry or as a frame above 2,016 bytes; the compare comes first
    if ((held[flow].size() == 8) || (s.len > 2016) || (differ && (!keep || split)) ||
        (all_held && !differ) || (in_use == pool_size()) || unkept) begin
      bit refused_conflict = differ && (s.len <= 2048);
      expect_answer(EXP_NAK, pkt, flow, dir, refused_conflict, 1'b0, 1'b0,
                    !refused_conflict || keep);
      if (refused_conflict && keep && split) split_conflicts++;
      if (refused_conflict && (held[flow].size() == 8)) full_conflicts++;
      if (refused_conflict && (s.len > 2016)) long_conflicts++;
      if (s.plen == 0) fin_refused++;
      if (unkept && (held[flow].size() < 8) && (s.len <= 2016) && !(differ && (!keep || split)) &&
          !(all_held && !differ))
        unkept_holds++;
      expect_op(EL_FCOP_UNPIN, flow);
      if (fails == FAIL_LIST_WRITE) give_up_record(flow, 1'b0);
      return;
    end
    // a failed block write puts the block back and drops the frame uncounted
    if (fails == FAIL_WRITE) begin
      expect_answer(EXP_NAK, pkt, flow, dir, differ);
      failed_commands++;
      expect_op(EL_FCOP_UNPIN, flow);
      return;
    end
    // every write of the list record fails: the frame is dropped uncounted,
    // with CONFLICT for a kept conflict
    if (fails == FAIL_LIST_WRITE) begin
      expect_unread(EXP_NAK, pkt, flow, differ);
      expect_op(EL_FCOP_UNPIN, flow);
      give_up_record(flow, 1'b1);
      return;
    end
    if (s.plen == 0) fin_held++;
    begin
      int at = 0;
      foreach (held[flow][i]) begin
        bit [31:0] key = held[flow][i].seq - next_seq[flow][held[flow][i].dir];
        bit [31:0] new_key = seq - next_seq[flow][dir];
        if ((held[flow][i].dir < dir) || ((held[flow][i].dir == dir) && (key <= new_key)))
          at = i + 1;
      end
      if (differ) begin
        // the notice carries the summary before the insert
        Expect e;
        expect_answer(EXP_NAK, pkt, flow, dir, 1'b1);
        e = exp_out[flow][$];
        e.kind = EXP_KEPT;
        answers[1]--;
        e.pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_KEPT] = 1'b1;
        kept++;
        s.kept = 1'b1;
        if (all_held) begin
          kept_void++;
          s.plen = 0;
          s.flags[EL_TCPF_FIN] = 1'b0;
        end else foreach (held[flow][i]) begin
          bit [31:0] lead = held[flow][i].seq - seq;
          if ((held[flow][i].dir == dir) && (held[flow][i].plen != 0) && !lead[31] &&
              (lead != 0) && (lead < 32'(s.plen))) begin
            s.plen = int'(lead);
            s.flags[EL_TCPF_FIN] = 1'b0;
            break;
          end
        end
      end
      held[flow].insert(at, s);
    end
    exp_vd[flow].push_back(id);
    exp_vd_kept[flow].push_back(s.kept);
    vd_flow[id] = flow;
    expect_op(EL_FCOP_UNPIN, flow);
    in_use++;
    exp_counts[0]++;
    bytes_held += s.len;
  endfunction

  // RELEASE with COMPARE: an in-order frame from first to end that runs into held bytes
  function automatic void gen_compare(int flow, int dir, bit [31:0] first, int plen,
                                      int corrupt = 0, int flip = -1, bit fails = 0);
    /*verilator no_inline_task*/
    Seg s = make_seg(flow, dir, first, plen, frame_poff(), corrupt, flip);
    bit [EL_PKT_W-1:0] pkt;
    bit differ;
    bit all_held;
    bit past_fin;
    int id = pb_store(s.data, s.port);
    pkt = command_record(s, id, flow);
    pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_COMPARE] = 1'b1;
    push_cmd(EL_RSOP_RELEASE, pkt, flow, dir_low(flow, dir));
    overlap(flow, s, differ, all_held, past_fin);
    expect_op(EL_FCOP_PIN, flow);
    if (stale_read(flow)) begin
      expect_unread(EXP_ANSWER, pkt, flow);
      stale_commands++;
      expect_op(EL_FCOP_UNPIN, flow);
      return;
    end
    if (fails) begin
      // answered as failed, without a conflict
      expect_answer(EXP_ANSWER, pkt, flow, dir, 1'b0, 1'b0, 1'b1);
      failed_commands++;
      expect_op(EL_FCOP_UNPIN, flow);
      return;
    end
    expect_answer(EXP_ANSWER, pkt, flow, dir, differ || past_fin, past_fin);
    if (past_fin) fin_conflicts++;
    expect_op(EL_FCOP_UNPIN, flow);
  endfunction

  // RELEASE, SKIP and FREE of one direction
  function automatic void gen_release(bit [EL_RSOP_W-1:0] op, int flow, int dir, bit [31:0] seq,
                                      int fails = FAIL_NONE);
    /*verilator no_inline_task*/
    Seg take[$];
    Seg keep[$];
    bit [31:0] expect_seq = seq;
    bit stop = 1'b0;
    bit [EL_PKT_W-1:0] pkt = '0;
    pkt[EL_PKT_DIR_LSB] = dir[0];
    pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W] = EL_PKT_ID_W'($urandom);
    push_cmd(op, pkt, flow, seq);
    // a record that could not be kept is written until a write succeeds
    if ((fails == FAIL_LIST_WRITE) && no_room(flow)) begin
      fails = FAIL_NONE;
      repeated_writes++;
    end
    // a stale record is not read, and a record that cannot be written is
    // given up: FREE does nothing, a release takes nothing and reports
    // nothing held, and el_tcp then counts nothing in the direction
    if (stale_read(flow) || (fails == FAIL_LIST_WRITE)) begin
      if (stale_read(flow)) stale_commands++;
      else give_up_record(flow, 1'b0);
      ghost_count[flow][dir] = 0;
      ghost_low[flow][dir] = 32'd0;
      if (op == EL_RSOP_FREE) return;
      expect_op(EL_FCOP_PIN, flow);
      expect_void_error(flow, dir, seq);
      expect_op(EL_FCOP_UNPIN, flow);
      return;
    end
    if (fails != FAIL_NONE) begin
      // the list cannot be read: FREE does nothing, a release takes nothing
      // and reports nothing held, and the record in DRAM stays as it was
      failed_commands++;
      if (op == EL_RSOP_FREE) return;
      expect_op(EL_FCOP_PIN, flow);
      begin
        Expect e = new;
        e.kind = EXP_VOID;
        e.flow = flow;
        e.pkt = '0;
        e.pkt[EL_PKT_DIR_LSB] = dir[0];
        e.pkt[EL_PKT_SEQ_LSB+:32] = seq;
        e.pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_REINJECT;
        e.pkt[EL_PKT_AUX_LSB+:EL_AUX_W] = {1'b1, 2'd0, 1'b1, 4'd0, 32'd0};
        exp_out[e.flow].push_back(e);
      end
      expect_op(EL_FCOP_UNPIN, flow);
      return;
    end
    foreach (held[flow][i]) begin
      Seg s = held[flow][i];
      bit [31:0] lead = expect_seq - s.seq;
      if (s.dir != dir) begin
        keep.push_back(s);
      end else if ((op != EL_RSOP_RELEASE) || (!stop && !lead[31])) begin
        bit [31:0] grow = s.seq + span_of(s) - expect_seq;
        take.push_back(s);
        if (!grow[31]) expect_seq = s.seq + span_of(s);
      end else begin
        stop = 1'b1;
        keep.push_back(s);
      end
    end
    held[flow] = keep;
    in_use -= take.size();
    release_blocks_out += take.size();
    if (op == EL_RSOP_FREE) return;
    if (op == EL_RSOP_RELEASE) next_seq[flow][dir] = expect_seq;
    expect_op(EL_FCOP_PIN, flow);
    if (take.size() == 0) begin
      // a release that takes nothing still ends with a record carrying the summary
      Expect e = new;
      e.kind = EXP_VOID;
      e.flow = flow;
      e.pkt = '0;
      e.pkt[EL_PKT_DIR_LSB] = dir[0];
      e.pkt[EL_PKT_SEQ_LSB+:32] = seq;
      e.pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_REINJECT;
      e.pkt[EL_PKT_AUX_LSB+:EL_AUX_W] = {1'b1, 2'd0, 1'b1, 4'(dir_count(flow, dir)),
                                         dir_low(flow, dir)};
      exp_out[e.flow].push_back(e);
      voids++;
      expect_op(EL_FCOP_UNPIN, flow);
      return;
    end
    foreach (take[i]) begin
      Expect e = new;
      e.kind = take[i].lost ? EXP_LOST : EXP_REINJECT;
      e.flow = flow;
      e.seg  = take[i];
      e.aux  = '0;
      if (i == take.size() - 1) begin
        e.aux = {3'd0, 1'b1, 4'(dir_count(flow, dir)), dir_low(flow, dir)};
      end
      exp_out[e.flow].push_back(e);
      if (take[i].lost) begin
        lost_records++;
      end else begin
        exp_counts[2]++;
        bytes_released += take[i].len;
      end
    end
    expect_op(EL_FCOP_UNPIN, flow);
    if (op == EL_RSOP_SKIP) begin
      foreach (take[i]) begin
        bit [31:0] grow = take[i].seq + span_of(take[i]) - next_seq[flow][dir];
        if (!grow[31]) next_seq[flow][dir] = take[i].seq + span_of(take[i]);
      end
    end
  endfunction

  function automatic void model_reset();
    /*verilator no_inline_task*/
    for (int f = 0; f < MAX_FLOWS; f++) begin
      held[f].delete();
      stale[f] = 1'b0;
      ghost_count[f] = '{0, 0};
      next_seq[f][0] = $urandom;
      next_seq[f][1] = (f % 3 == 0) ? 32'hFFFF_F000 : $urandom;
      unit_len[f] = $urandom_range(unit_max, 16);
    end
    in_use = 0;
    release_blocks_out = 0;
    given_id.delete();
    lost_keys.delete();
    foreach (exp_out[f]) exp_out[f].delete();
    foreach (exp_vd[f]) begin
      exp_vd[f].delete();
      exp_vd_kept[f].delete();
    end
    vd_flow.delete();
    cmd_q.delete();
    for (int i = 0; i < 3; i++) begin
      exp_counts[i] = 0;
      got_counts[i] = 0;
    end
  endfunction

  // ==========================================================================
  // Command driver (el_tcp stub)
  // ==========================================================================
  bit tcp_taken = 1'b0;
  always @(posedge clk) tcp_taken <= rst_n && tcp_valid && tcp_ready;

  always @(negedge clk) begin
    if (!rst_n) begin
      tcp_valid = 1'b0;
    end else begin
      if (tcp_valid && tcp_taken) tcp_valid = 1'b0;
      if (!tcp_valid && (cmd_q.size() != 0) && chance(valid_pct)) begin
        automatic Cmd c = cmd_q.pop_front();
        tcp_valid = 1'b1;
        tcp_op = c.op;
        tcp_pkt = c.pkt;
        tcp_flow = EL_FLOW_W'(c.flow);
        tcp_slot = slot_of(c.flow);
        tcp_seq = c.seq;
      end
    end
  end

  // ==========================================================================
  // Flow cache stub: records, pins and counters
  // ==========================================================================
  always @(negedge clk) begin
    fc_ready = rst_n && chance(ready_pct);
    fc_op_ready = rst_n && chance(ready_pct);
  end

  // Lost record: no frame, the direction, the sequence span, the lost mark and the summary
  function automatic void check_lost(bit [EL_PKT_W-1:0] pkt, int flow, Expect e);
    /*verilator no_inline_task*/
    bit [EL_PKT_W-1:0] want = '0;
    want[EL_PKT_DIR_LSB] = e.seg.dir[0];
    want[EL_PKT_PLEN_LSB+:EL_LEN_W] = EL_LEN_W'(e.seg.plen);
    want[EL_PKT_SEQ_LSB+:32] = e.seg.seq;
    want[EL_PKT_FLAGS_LSB+EL_TCPF_FIN] = e.seg.flags[EL_TCPF_FIN];
    want[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_REINJECT;
    want[EL_PKT_AUX_LSB+:EL_AUX_W] = e.aux;
    want[EL_PKT_AUX_LSB+EL_RSM_AUX_LOST] = 1'b1;
    if ((pkt !== want) || (flow != e.flow))
      fail($sformatf("lost segment record %h, expected %h (seq %h)", pkt, want, e.seg.seq));
  endfunction

  // Segment header of the block that each engine's release read last
  bit [32:0] header_key  [EL_RSM_ENGINES];
  bit        header_kept [EL_RSM_ENGINES];

  function automatic int exp_pending();
    /*verilator no_inline_task*/
    int count = 0;
    foreach (exp_out[f]) count += exp_out[f].size();
    return count;
  endfunction

  // Sequencer state of the engine whose index a read tag carries
  function automatic bit [EL_RSM_STATE_W-1:0] engine_state(int engine);
    /*verilator no_inline_task*/
    case (engine)
      0: return dut.g_engine[0].u_ctl.state;
      1: return dut.g_engine[1].u_ctl.state;
      2: return dut.g_engine[2].u_ctl.state;
      default: return EL_RSM_S_IDLE;
    endcase
  endfunction

  function automatic int tag_engine(bit [EL_AXI_TAG_W-1:0] tag);
    /*verilator no_inline_task*/
    return int'(tag >> EL_RSM_TAG_KIND_W);
  endfunction

  function automatic bit [EL_AXI_TAG_W-1:0] tag_kind(bit [EL_AXI_TAG_W-1:0] tag);
    /*verilator no_inline_task*/
    return tag & EL_AXI_TAG_W'((1 << EL_RSM_TAG_KIND_W) - 1);
  endfunction

  function automatic void check_fc(bit [EL_PKT_W-1:0] pkt, int flow, int engine);
    /*verilator no_inline_task*/
    Expect e;
    bit [2:0] ptype = pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W];
    if ((flow >= MAX_FLOWS) || (exp_out[flow].size() == 0)) begin
      fail($sformatf("unexpected record of flow %0d", flow));
      return;
    end
    e = exp_out[flow].pop_front();
    if ((e.kind == EXP_VOID) || (e.kind == EXP_KEPT)) begin
      if ((pkt !== e.pkt) || (flow != e.flow))
        fail($sformatf("%s record %h, expected %h", (e.kind == EXP_VOID) ? "release end" : "kept conflict",
                       pkt, e.pkt));
    end else if ((e.kind == EXP_NAK) || (e.kind == EXP_ANSWER)) begin
      int id = pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W];
      if ((pkt !== e.pkt) || (flow != e.flow)) begin
        fail($sformatf("%s record %h, expected %h", (e.kind == EXP_NAK) ? "refusal" : "answer",
                       pkt, e.pkt));
      end else if (!cell_used[id]) begin
        fail($sformatf("frame %0d answered without its cells", id));
      end else begin
        // the frame goes on to el_pbuf, which frees it
        pb_free(id);
      end
    end else if (e.kind == EXP_LOST) begin
      check_lost(pkt, flow, e);
    end else if ((e.kind == EXP_REINJECT) && pkt[EL_PKT_AUX_LSB+EL_RSM_AUX_LOST] &&
                 !pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_ORIGIN]) begin
      // a random error was injected into this segment's block
      bit [32:0] key = {e.seg.dir[0], e.seg.seq};
      if (!lost_keys.exists(key)) begin
        fail($sformatf("lost record for seq %h without an injected error", e.seg.seq));
      end else begin
        lost_keys.delete(key);
        check_lost(pkt, flow, e);
        lost_records++;
        exp_counts[2]--;
        bytes_released -= e.seg.len;
      end
    end else if (e.kind == EXP_REINJECT) begin
      bit [EL_PKT_W-1:0] want;
      int id = pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W];
      byte unsigned data[];
      given_id.delete(id);
      want = seg_record(e.seg, id);
      want[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = EL_PTYPE_REINJECT;
      want[EL_PKT_AUX_LSB+:EL_AUX_W] = e.aux;
      if ((pkt !== want) || (flow != e.flow)) begin
        fail($sformatf("re-injected record %h, expected %h (seq %h)", pkt, want, e.seg.seq));
      end
      if ((header_key[engine] != {e.seg.dir[0], e.seg.seq}) || (header_kept[engine] != e.seg.kept)) begin
        fail($sformatf("segment header of seq %h read back with kept bit %0d, expected %0d",
                       e.seg.seq, header_kept[engine], e.seg.kept));
      end
      if (!cell_used[id] || (frame_len[id] != e.seg.len) || (frame_port[id] != e.seg.port)) begin
        fail($sformatf(
             "re-injected frame %0d missing or wrong: used %0d len %0d/%0d port %0d/%0d",
             id,
             cell_used[id],
             frame_len[id],
             e.seg.len,
             frame_port[id],
             e.seg.port
             ));
      end else begin
        pb_read(id, data);
        if (data != e.seg.data) fail($sformatf("re-injected frame %0d bytes differ", id));
        pb_free(id);
      end
    end else begin
      fail($sformatf("record of type %0d while a pin operation was expected", ptype));
    end
  endfunction

  function automatic void check_op(bit [EL_FCOP_W-1:0] op, int flow);
    /*verilator no_inline_task*/
    Expect e;
    if ((flow >= MAX_FLOWS) || (exp_out[flow].size() == 0) || (exp_out[flow][0].kind != EXP_OP)) begin
      fail($sformatf("unexpected pin operation %0d of flow %0d", op, flow));
      return;
    end
    e = exp_out[flow].pop_front();
    if ((op != e.op) || (flow != e.flow)) fail($sformatf("pin operation %0d flow %0d", op, flow));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (fc_valid && fc_ready) check_fc(fc_pkt, int'(fc_flow), int'(dut.fc_engine));
      if (fc_op_valid && fc_op_ready) check_op(fc_op, int'(fc_op_flow));
      for (int i = 0; i < 3; i++) if (cnt_inc[i] && (i != 1)) got_counts[i]++;
      if (cnt_inc[1]) fail("HOLD_REFUSED pulsed by el_rsm");
      if (fc_valid && fc_ready && (fc_pkt[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] == EL_PTYPE_HOLD_NAK) &&
          fc_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_REFUSED])
        got_counts[1]++;
    end
  end

  // ==========================================================================
  // Packet buffer ports
  // ==========================================================================
  typedef struct {
    int     cell_at;
    int     word;
    int     tag;
    longint due;
  } rd_req_t;

  rd_req_t      rd_q            [$];
  longint       rd_last_due = 0;
  byte unsigned wr_bytes        [$];
  int           id_q            [$];
  longint       id_due          [$];

  always @(negedge clk) begin
    pbuf_rd_ready  = rst_n && chance(ready_pct);
    pbuf_wr_ready  = rst_n && chance(ready_pct);
    pbuf_vd_ready  = rst_n && chance(ready_pct);
    pbuf_rsp_valid = 1'b0;
    pbuf_id_valid  = 1'b0;
    if (!rst_n) begin
      rd_q.delete();
      id_q.delete();
      id_due.delete();
      wr_bytes.delete();
    end else begin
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
          id_q.push_back(pb_store(data, pbuf_wr_port));
          given_id[id_q[$]] = 1'b1;
          id_due.push_back(cycle + $urandom_range(5, 1));
        end
      end
      if (pbuf_vd_valid && pbuf_vd_ready) begin
        automatic int vd_id = int'(pbuf_vd_pkt);
        automatic bit vd_next = vd_flow.exists(vd_id) && (exp_vd[vd_flow[vd_id]].size() != 0) &&
            (exp_vd[vd_flow[vd_id]][0] == vd_id);
        if (!vd_next && given_id.exists(vd_id)) begin
          // a frame written back for a segment whose block read failed
          if (pbuf_vd_kept) fail($sformatf("free of re-injected frame %0d marked kept", pbuf_vd_pkt));
          given_id.delete(int'(pbuf_vd_pkt));
          lost_frees++;
          pb_free(int'(pbuf_vd_pkt));
        end else if (!vd_next) begin
          fail($sformatf("free of frame %0d not expected", pbuf_vd_pkt));
        end else begin
          void'(exp_vd[vd_flow[vd_id]].pop_front());
          if (pbuf_vd_kept != exp_vd_kept[vd_flow[vd_id]].pop_front())
            fail($sformatf("free of frame %0d has kept mark %0d", pbuf_vd_pkt, pbuf_vd_kept));
          vd_flow.delete(vd_id);
          pb_free(int'(pbuf_vd_pkt));
        end
      end
    end
  end

  // ==========================================================================
  // DRAM model
  // ==========================================================================
  // Writes land in memory when their response is sent, so a read that
  // overtakes an unacknowledged write returns old data and fails the test.
  typedef struct {
    longint addr;
    int     len;
    int     tag;
    longint due;
    int     fail;
  } ar_t;

  typedef struct {
    longint                 addr;
    int                     len;
    longint                 due;
    bit                     error;
    bit [EL_AXI_DATA_W-1:0] data[16];
  } wr_t;

  bit     [EL_AXI_DATA_W-1:0] mem             [longint];
  ar_t                        ar_q            [$];
  ar_t                        aw_q            [$];
  wr_t                        b_q             [$];
  wr_t                        w_cur;
  int                         w_count = 0;
  longint                     b_last_due = 0;
  bit                         r_active = 1'b0;
  ar_t                        r_cur;
  int                         r_beat = 0;
  bit                         r_taken = 1'b0;
  bit                         b_taken = 1'b0;
  // Error injection: SLVERR on one beat of the next block read burst, and on
  // the next block write burst, whose data is then not written
  int                         read_error_beat = -1;
  int                         read_fail_at = -1;
  bit                         write_error_armed = 1'b0;
  int                         read_errors = 0;
  int                         write_errors = 0;
  // Armed errors by kind: list reads, compare reads (skipping some first),
  // stack refills and stack writes after initialization, and one
  // initialization burst
  int                         write_error_skip = 0;
  int                         list_fail_count = 0;
  int                         cmp_fail_count = 0;
  int                         cmp_fail_skip = 0;
  int                         stack_fail_count = 0;
  int                         spill_fail_count = 0;
  // failures in a row of each list record's reads and writes
  int                         list_fail_run [longint];
  int                         spill_fail_run = 0;
  int                         init_bursts = 0;
  int                         spill_errors = 0;
  int                         list_errors = 0;
  // List record writes: armed failures, and random ones at most three in a row
  int                         list_write_fail_count = 0;
  int                         list_write_fail_run [longint];
  int                         list_write_errors = 0;
  bit                         init_seen = 1'b0;
  always @(posedge clk) if (init_done) init_seen <= 1'b1;

  function automatic int read_run(longint addr);
    /*verilator no_inline_task*/
    return list_fail_run.exists(addr) ? list_fail_run[addr] : 0;
  endfunction

  function automatic int write_run(longint addr);
    /*verilator no_inline_task*/
    return list_write_fail_run.exists(addr) ? list_write_fail_run[addr] : 0;
  endfunction

  always @(posedge clk) begin
    r_taken <= axi_rvalid && axi_rready;
    b_taken <= axi_bvalid && axi_bready;
    if (rst_n) begin
      if (axi_awvalid && axi_awready) aw_q.push_back('{axi_awaddr, axi_awlen, axi_awtag, 0, -1});
      if (axi_wvalid && axi_wready) begin
        if (aw_q.size() == 0) begin
          fail("write data without address");
        end else begin
          w_cur.data[w_count] = axi_wdata;
          w_count++;
          if (axi_wlast) begin
            if (w_count != aw_q[0].len + 1) fail("write burst length");
            w_cur.addr = aw_q[0].addr;
            w_cur.len  = aw_q[0].len;
            w_cur.due  = cycle + $urandom_range(b_max, b_min);
            w_cur.error = write_error_armed && (w_cur.addr >= BLOCK_BASE) &&
                (w_cur.addr < STACK_BASE);
            if (w_cur.error && (write_error_skip > 0)) begin
              w_cur.error = 1'b0;
              write_error_skip--;
            end
            if (w_cur.error) write_error_armed = 1'b0;
            if ((w_cur.addr >= LIST_BASE) && (w_cur.addr < BLOCK_BASE)) begin
              if (list_write_fail_count > 0) begin
                w_cur.error = 1'b1;
                list_write_fail_count--;
              end else if ((list_write_error_pct != 0) && (write_run(w_cur.addr) < 3) &&
                           chance(list_write_error_pct)) begin
                w_cur.error = 1'b1;
                list_write_fail_run[w_cur.addr] = write_run(w_cur.addr) + 1;
              end else begin
                list_write_fail_run[w_cur.addr] = 0;
              end
              if (w_cur.error) list_write_errors++;
            end
            if ((w_cur.addr >= STACK_BASE) && !init_seen) begin
              if (init_bursts == init_fail_burst) w_cur.error = 1'b1;
              init_bursts++;
            end else if (w_cur.addr >= STACK_BASE) begin
              if (spill_fail_count > 0) begin
                w_cur.error = 1'b1;
                spill_fail_count--;
              end else if ((spill_error_pct != 0) && (spill_fail_run < 3) && chance(spill_error_pct)) begin
                w_cur.error = 1'b1;
                spill_fail_run++;
              end else begin
                spill_fail_run = 0;
              end
              if (w_cur.error) spill_errors++;
            end
            if (w_cur.due < b_last_due) w_cur.due = b_last_due;
            b_last_due = w_cur.due;
            b_q.push_back(w_cur);
            void'(aw_q.pop_front());
            w_count = 0;
          end
        end
      end
      if (axi_arvalid && axi_arready) begin
        automatic int fail_beat = -1;
        automatic int engine = tag_engine(axi_artag);
        automatic bit block_read = (tag_kind(axi_artag) == EL_RSM_TAG_BLOCK) &&
            (engine < EL_RSM_ENGINES) && (engine_state(engine) == EL_RSM_S_BLK);
        automatic bit compare_read = (tag_kind(axi_artag) == EL_RSM_TAG_BLOCK) &&
            (engine < EL_RSM_ENGINES) && (engine_state(engine) == EL_RSM_S_CMP_WAIT);
        automatic bit list_read = (tag_kind(axi_artag) == EL_RSM_TAG_LIST);
        if (block_read && (axi_araddr[10:0] == 11'd0)) begin
          automatic longint head = longint'(axi_araddr) >> 5;
          automatic bit [EL_AXI_DATA_W-1:0] word = mem.exists(head) ? mem[head] : '0;
          header_key[engine]  = {word[EL_RSM_HDR_DIR], word[EL_RSM_HDR_SEQ_LSB+:32]};
          header_kept[engine] = word[EL_RSM_HDR_KEPT];
        end
        // Random errors hit only the block reads of a release, whose segment
        // is known from the header already in memory
        if (block_read && (read_error_pct != 0) && chance(read_error_pct)) begin
          automatic longint head = (longint'(axi_araddr) & ~longint'(2047)) >> 5;
          automatic bit [EL_AXI_DATA_W-1:0] word = mem.exists(head) ? mem[head] : '0;
          fail_beat = $urandom_range(int'(axi_arlen));
          lost_keys[{word[EL_RSM_HDR_DIR], word[EL_RSM_HDR_SEQ_LSB+:32]}] = 1'b1;
        end else if (list_read && (list_fail_count > 0)) begin
          fail_beat = $urandom_range(int'(axi_arlen));
          list_fail_count--;
        end else if (list_read && (list_error_pct != 0)) begin
          // at most three failures in a row of one record, which the retries absorb
          if ((read_run(longint'(axi_araddr)) < 3) && chance(list_error_pct)) begin
            fail_beat = $urandom_range(int'(axi_arlen));
            list_fail_run[longint'(axi_araddr)] = read_run(longint'(axi_araddr)) + 1;
            list_errors++;
          end else begin
            list_fail_run[longint'(axi_araddr)] = 0;
          end
        end else if (compare_read && (cmp_fail_count > 0)) begin
          if (cmp_fail_skip > 0) begin
            cmp_fail_skip--;
          end else begin
            fail_beat = $urandom_range(int'(axi_arlen));
            cmp_fail_count--;
          end
        end else if ((axi_artag == EL_RSM_TAG_STACK) && (stack_fail_count > 0)) begin
          fail_beat = 0;
          stack_fail_count--;
        end
        ar_q.push_back('{axi_araddr, axi_arlen, axi_artag, cycle + $urandom_range(r_max, r_min),
                         fail_beat});
      end
    end
  end

  always @(negedge clk) begin
    axi_awready = rst_n && chance(ready_pct);
    axi_wready  = rst_n && chance(ready_pct);
    axi_arready = rst_n && chance(ready_pct);
    if (!rst_n) begin
      ar_q.delete();
      aw_q.delete();
      b_q.delete();
      w_count = 0;
      r_active = 1'b0;
      axi_rvalid = 1'b0;
      axi_bvalid = 1'b0;
    end else begin
      // write responses in order
      if (axi_bvalid && b_taken) axi_bvalid = 1'b0;
      if (!axi_bvalid && (b_q.size() != 0) && (b_q[0].due <= cycle)) begin
        automatic wr_t w = b_q.pop_front();
        // a failed write leaves stale data, here random; in the stale test
        // a failed list write lands its second beat only, so the record
        // mixes two versions and can list one block twice
        if (!w.error) for (int i = 0; i <= w.len; i++) mem[(w.addr>>5)+i] = w.data[i];
        else if ((mode == MODE_STALE) && (w.addr >= LIST_BASE) && (w.addr < BLOCK_BASE))
          mem[(w.addr>>5)+1] = w.data[1];
        else for (int i = 0; i <= w.len; i++) mem[(w.addr>>5)+i] = {8{$urandom}};
        axi_bvalid = 1'b1;
        axi_btag   = '0;
        axi_bresp  = w.error ? RESP_SLVERR : EL_AXI_RESP_OKAY;
        if (w.error) write_errors++;
      end

      // read data, bursts of different tags out of order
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
            read_fail_at = -1;
            if ((read_error_beat >= 0) && (tag_kind(EL_AXI_TAG_W'(r_cur.tag)) == EL_RSM_TAG_BLOCK)) begin
              read_fail_at = (read_error_beat > r_cur.len) ? r_cur.len : read_error_beat;
              read_error_beat = -1;
            end else begin
              read_fail_at = r_cur.fail;
            end
          end
        end
        if (r_active && chance(ready_pct + 20)) begin
          automatic longint beat = (r_cur.addr >> 5) + r_beat;
          axi_rvalid = 1'b1;
          axi_rdata  = mem.exists(beat) ? mem[beat] : {8{$urandom}};
          axi_rtag   = EL_AXI_TAG_W'(r_cur.tag);
          axi_rresp  = EL_AXI_RESP_OKAY;
          axi_rlast  = (r_beat == r_cur.len);
          if (r_beat == read_fail_at) begin
            axi_rdata = {8{$urandom}};
            axi_rresp = RESP_SLVERR;
            read_errors++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================
  task automatic start_block();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    init_start = 1'b1;
    @(negedge clk);
    init_start = 1'b0;
  endtask

  task automatic wait_drained();
    int quiet = 0;
    longint start = cycle;
    while (quiet < 20) begin
      @(negedge clk);
      if (idle && (cmd_q.size() == 0) && !tcp_valid && (exp_pending() == 0) &&
          (vd_flow.size() == 0) && (id_q.size() == 0))
        quiet++;
      else quiet = 0;
      if (cycle - start > watchdog / 2) begin
        $display("FAIL: tb_el_rsm watchdog (queued %0d, records %0d, frees %0d)", cmd_q.size(),
                 exp_pending(), vd_flow.size());
        $fatal(1);
      end
    end
    release_blocks_out = 0;
  endtask

  function automatic bit [31:0] unit_seq(int flow, int dir, int k);
    /*verilator no_inline_task*/
    return next_seq[flow][dir] + 32'(k * unit_len[flow]);
  endfunction

  function automatic int frame_poff();
    /*verilator no_inline_task*/
    return $urandom_range(120, 14);
  endfunction

  function automatic bit has_seq(int flow, int dir, bit [31:0] seq);
    /*verilator no_inline_task*/
    foreach (held[flow][i]) if ((held[flow][i].dir == dir) && (held[flow][i].seq == seq)) return 1;
    return 0;
  endfunction

  // One random command chosen from the model state
  function automatic void gen_random();
    /*verilator no_inline_task*/
    int flow = $urandom_range(flows - 1);
    int dir = $urandom_range(1);
    int pick = $urandom_range(99);
    if ((pick < 55) || (held[flow].size() == 0)) begin
      int k = $urandom_range(10, 1);
      int plen = chance(60) ? unit_len[flow] : $urandom_range(unit_len[flow], 1);
      int poff = chance(3) ? $urandom_range(1000, 900) : frame_poff();
      if (chance(6)) begin
        // FIN without payload: at a unit start, at the end of a held segment or inside one
        bit [31:0] seq = unit_seq(flow, dir, k);
        if ((dir_count(flow, dir) != 0) && chance(50)) begin
          Seg h = held[flow][$urandom_range(held[flow].size()-1)];
          if (h.dir == dir) seq = h.seq + 32'($urandom_range(span_of(h)));
        end
        gen_hold(flow, dir, seq, 0, frame_poff(), 0, -1, 0, 1);
      end else if (chance(8) && (dir_count(flow, dir) != 0)) begin
        Seg s = held[flow][$urandom_range(held[flow].size()-1)];
        gen_hold(flow, s.dir, s.seq, s.plen, frame_poff(), corrupt_pct, -1, chance(keep_pct),
                 chance(fin_pct));
      end else if (chance(15)) begin
        // straddles a unit boundary, so it may overlap held bytes
        bit [31:0] seq = unit_seq(flow, dir, k) + 32'($urandom_range(unit_len[flow] - 1));
        bit keep = chance(keep_pct);
        gen_hold(flow, dir, seq, plen, frame_poff(), corrupt_pct,
                 keep ? $urandom_range(plen - 1) : -1, keep, chance(fin_pct));
      end else begin
        gen_hold(flow, dir, unit_seq(flow, dir, k), plen, poff, corrupt_pct, -1, 0, chance(fin_pct));
      end
    end else if (pick < 62) begin
      if (dir_count(flow, dir) != 0) begin
        bit [31:0] low = dir_low(flow, dir);
        bit [31:0] first = next_seq[flow][dir] - 32'($urandom_range(20));
        int reach = int'(low - first) + $urandom_range(unit_len[flow], 1);
        if (reach + 140 <= 2016) gen_compare(flow, dir, first, reach, corrupt_pct);
      end
    end else if (pick < 85) begin
      if (has_seq(flow, dir, unit_seq(flow, dir, 1))) begin
        gen_release(EL_RSOP_RELEASE, flow, dir, unit_seq(flow, dir, 1));
      end else if (dir_count(flow, dir) != 0) begin
        gen_release(EL_RSOP_RELEASE, flow, dir, dir_low(flow, dir));
      end
    end else if (pick < 93) begin
      gen_release(EL_RSOP_SKIP, flow, dir, next_seq[flow][dir]);
    end else begin
      gen_release(EL_RSOP_FREE, flow, dir, next_seq[flow][dir]);
    end
  endfunction

  function automatic void gen_free_all();
    /*verilator no_inline_task*/
    for (int f = 0; f < MAX_FLOWS; f++) begin
      for (int d = 0; d < 2; d++) begin
        if (dir_count(f, d) != 0) gen_release(EL_RSOP_FREE, f, d, next_seq[f][d]);
      end
    end
  endfunction

  task automatic gen_directed();
    /*verilator no_inline_task*/
    case (mode)
      MODE_ORDER: begin
        unit_len[0] = 1000;
        gen_hold(0, 0, unit_seq(0, 0, 2), 1000, 54);
        gen_hold(0, 0, unit_seq(0, 0, 3), 1000, 66);
        gen_hold(0, 0, unit_seq(0, 0, 1), 1000, 78);
        gen_release(EL_RSOP_RELEASE, 0, 0, unit_seq(0, 0, 1));
        unit_len[1] = 40;
        gen_hold(1, 1, unit_seq(1, 1, 3), 40, 54);
        gen_hold(1, 1, unit_seq(1, 1, 1), 40, 14);
        gen_hold(1, 1, unit_seq(1, 1, 2), 40, 90);
        gen_hold(1, 1, unit_seq(1, 1, 5), 40, 54);
        gen_release(EL_RSOP_RELEASE, 1, 1, unit_seq(1, 1, 1));
      end
      MODE_FULL: begin
        unit_len[2] = 200;
        for (int k = 1; k <= 9; k++) gen_hold(2, k % 2, unit_seq(2, k % 2, k + 1), 200, 54);
        gen_hold(2, 0, unit_seq(2, 0, 3), 200, 70);
        // ninth entries over held bytes: differing and equal, with and without KEEP
        gen_hold(2, 0, unit_seq(2, 0, 3) + 100, 200, 54, 0, 20, 0);
        gen_hold(2, 0, unit_seq(2, 0, 3) + 100, 200, 62, 0, 20, 1);
        gen_hold(2, 1, unit_seq(2, 1, 4) + 20, 100, 54, 0, 50, 1);
        gen_hold(2, 1, unit_seq(2, 1, 2) + 100, 200, 54, 0, -1, 0);
        gen_hold(2, 1, unit_seq(2, 1, 2) + 100, 200, 66, 0, -1, 1);
        gen_hold(2, 1, unit_seq(2, 1, 12), 200, 54);
        gen_hold(3, 0, unit_seq(3, 0, 1), 100, 1990);
        // frames of 2,017 to 2,048 bytes over held bytes are compared first
        gen_hold(3, 1, unit_seq(3, 1, 2), 100, 54);
        gen_hold(3, 1, unit_seq(3, 1, 2) + 50, 100, 1940, 0, 10, 0);
        gen_hold(3, 1, unit_seq(3, 1, 2) + 50, 100, 1944, 0, 10, 1);
        gen_hold(3, 1, unit_seq(3, 1, 2) + 50, 100, 1948);
        gen_release(EL_RSOP_SKIP, 2, 0, next_seq[2][0]);
        gen_hold(2, 1, unit_seq(2, 1, 12), 200, 54);
        gen_release(EL_RSOP_SKIP, 2, 1, next_seq[2][1]);
      end
      MODE_POOL: begin
        for (int f = 0; f < 4; f++) begin
          for (int k = 1; k <= 5; k++) gen_hold(f, 0, unit_seq(f, 0, k + 1), unit_len[f], 54);
        end
        // Commands of different flows may run in any order, so the FREE
        // follows the refused holds and the later holds follow its blocks
        wait_drained();
        gen_release(EL_RSOP_FREE, 1, 0, next_seq[1][0]);
        wait_drained();
        for (int k = 1; k <= 3; k++) gen_hold(5, 1, unit_seq(5, 1, k), unit_len[5], 60);
        gen_release(EL_RSOP_RELEASE, 5, 1, unit_seq(5, 1, 1));
      end
      MODE_FREE: begin
        for (int k = 1; k <= 6; k++) gen_hold(4, k % 2, unit_seq(4, k % 2, k), unit_len[4], 54);
        gen_release(EL_RSOP_FREE, 4, 0, next_seq[4][0]);
        gen_hold(4, 0, unit_seq(4, 0, 2), unit_len[4], 54);
        gen_release(EL_RSOP_FREE, 4, 1, next_seq[4][1]);
        gen_release(EL_RSOP_FREE, 4, 0, next_seq[4][0]);
      end
      MODE_SKIP: begin
        gen_hold(6, 0, unit_seq(6, 0, 7), unit_len[6], 54);
        gen_hold(6, 0, unit_seq(6, 0, 2), unit_len[6], 54);
        gen_hold(6, 1, unit_seq(6, 1, 2), unit_len[6], 54);
        gen_hold(6, 0, unit_seq(6, 0, 4), unit_len[6], 54);
        gen_release(EL_RSOP_SKIP, 6, 0, next_seq[6][0]);
        gen_release(EL_RSOP_SKIP, 6, 1, next_seq[6][1]);
      end
      MODE_SLOWB: begin
        for (int f = 0; f < 4; f++) begin
          unit_len[f] = 1400;
          gen_hold(f, 0, unit_seq(f, 0, 1), 1400, 60);
          gen_release(EL_RSOP_RELEASE, f, 0, unit_seq(f, 0, 1));
          gen_hold(f, 1, unit_seq(f, 1, 2), 1400, 60);
          gen_hold(f, 1, unit_seq(f, 1, 1), 1400, 60);
          gen_release(EL_RSOP_RELEASE, f, 1, unit_seq(f, 1, 1));
        end
      end
      MODE_COMPARE: begin
        for (int f = 7; f <= 8; f++) begin
          int d = f - 7;
          bit [31:0] n = next_seq[f][d];
          gen_hold(f, d, n + 600, 300, 54);
          gen_hold(f, d, n + 1200, 300, 66);
          // partial overlaps, equal and differing
          gen_compare(f, d, n - 10, 710);
          gen_compare(f, d, n - 10, 710, 0, 650);
          gen_compare(f, d, n, 1400);
          gen_compare(f, d, n, 1400, 0, 1499 - 0);
          gen_compare(f, d, n + 3, 1397, 0, 1300 - 3);
          gen_compare(f, d, n, 1450, 0, 1000);
          // held bytes win on a hold: equal, differing, all held
          gen_hold(f, d, n + 850, 200, 90);
          gen_hold(f, d, n + 1450, 100, 14, 0, 20);
          gen_hold(f, d, n + 1250, 50, 120);
          gen_hold(f, d, n + 600, 300, 78, 0, 299);
          gen_hold(f, d, n + 1, 10, 54);
          gen_hold(f, d, n + 5, 10, 54, 0, 5);
          for (int k = 0; k < 12; k++) gen_compare(f, d, n - 32'(k), 600 + 67 * k, 0, 590 + 67 * k);
          gen_release(EL_RSOP_RELEASE, f, d, n + 1);
          gen_release(EL_RSOP_RELEASE, f, d, n + 600);
        end
      end
      MODE_VOID: begin
        // releases that take nothing: behind a refused hold, and of an empty direction
        for (int k = 2; k <= 9; k++) gen_hold(11, 0, unit_seq(11, 0, k), unit_len[11], 54);
        gen_hold(11, 0, unit_seq(11, 0, 1), unit_len[11], 54);
        gen_release(EL_RSOP_RELEASE, 11, 0, unit_seq(11, 0, 1));
        gen_release(EL_RSOP_SKIP, 11, 1, next_seq[11][1]);
        gen_release(EL_RSOP_RELEASE, 11, 0, unit_seq(11, 0, 1));
        gen_hold(11, 0, unit_seq(11, 0, 3), unit_len[11], 54);
        gen_release(EL_RSOP_FREE, 11, 0, next_seq[11][0]);
        gen_release(EL_RSOP_RELEASE, 11, 0, next_seq[11][0]);
      end
      MODE_KEEP: begin
        // conflicting holds under EVASION_FWD: before, inside and over held bytes
        for (int f = 12; f <= 13; f++) begin
          int d = f - 12;
          bit [31:0] n = next_seq[f][d];
          gen_hold(f, d, n + 200, 100, 54);
          gen_hold(f, d, n + 150, 100, 60, 0, 60, 1);
          gen_hold(f, d, n + 280, 100, 70, 0, 5, 1);
          gen_hold(f, d, n + 210, 30, 54, 0, 3, 1);
          // all held: over two held segments with a difference, and equal
          gen_hold(f, d, n + 250, 80, 54, 0, 10, 1);
          gen_hold(f, d, n + 220, 20, 66, 0, -1, 1);
          gen_hold(f, d, n + 120, 40, 54, 0, 35, 1);
          gen_hold(f, d, n + 100, 60, 66, 0, 55, 0);
          // reaches past held segments, so it is refused and the first
          // release takes nothing
          gen_hold(f, d, n + 90, 400, 80, 0, 150, 1);
          gen_release(EL_RSOP_RELEASE, f, d, n + 90);
          gen_release(EL_RSOP_RELEASE, f, d, n + 120);
        end
      end
      MODE_FIN: begin
        // FINs without payload held, refused when their number is held, released in order
        for (int f = 14; f <= 15; f++) begin
          int d = f - 14;
          bit [31:0] n = next_seq[f][d];
          // held ahead of the FIN at n + 300, whose later payload would conflict with it
          gen_hold(f, d, n + 500, 60, 54, 0, -1, 0, 1);
          gen_hold(f, d, n + 560, 0, 54, 0, -1, 0, 1);
          gen_hold(f, d, n + 100, 100, 54, 0, -1, 0, 0);
          gen_hold(f, d, n + 300, 0, 54, 0, -1, 0, 1);
          gen_hold(f, d, n + 300, 0, 66, 0, -1, 0, 1);
          gen_hold(f, d, n + 150, 0, 54, 0, -1, 0, 1);
          gen_hold(f, d, n + 200, 100, 54, 0, -1, 0, 0);
          gen_hold(f, d, n + 250, 50, 54, 0, -1, 0, 1);
          gen_hold(f, d, n + 20, 0, 54, 0, -1, 0, 1);
          gen_release(EL_RSOP_RELEASE, f, d, n + 20);
          gen_release(EL_RSOP_RELEASE, f, d, n + 100);
          gen_release(EL_RSOP_RELEASE, f, d, n + 500);
        end
        // a FIN is one of the eight
        for (int k = 1; k <= 7; k++) gen_hold(16, 1, unit_seq(16, 1, k + 1), unit_len[16], 54, 0, -1, 0, 0);
        gen_hold(16, 1, unit_seq(16, 1, 9), 0, 54, 0, -1, 0, 1);
        gen_hold(16, 1, unit_seq(16, 1, 10), 0, 54, 0, -1, 0, 1);
        gen_release(EL_RSOP_SKIP, 16, 1, next_seq[16][1]);
      end
      MODE_SPLIT: begin
        // conflicting holds under EVASION_FWD that reach past a later held
        // segment are refused, those starting inside held bytes are kept, and
        // an equal one over a later held segment is held whole
        for (int f = 22; f <= 23; f++) begin
          int d = f - 22;
          bit [31:0] n = next_seq[f][d];
          gen_hold(f, d, n + 200, 100, 54);
          gen_hold(f, d, n + 400, 100, 54);
          gen_hold(f, d, n + 250, 310, 60, 0, 10, 1);
          gen_hold(f, d, n + 150, 200, 66, 0, 80, 1);
          gen_hold(f, d, n + 250, 100, 60, 0, 10, 1);
          gen_hold(f, d, n + 450, 110, 70, 0, 20, 1);
          gen_hold(f, d, n + 600, 100, 54);
          gen_hold(f, d, n + 580, 140, 66, 0, -1, 1);
          gen_release(EL_RSOP_RELEASE, f, d, n + 200);
          gen_release(EL_RSOP_RELEASE, f, d, n + 400);
          gen_release(EL_RSOP_RELEASE, f, d, n + 580);
        end
      end
      MODE_FINDATA: begin
        // payload bytes at or beyond a held FIN: refused as conflicts with or
        // without KEEP, ahead of the list and length limits; answered as
        // conflicts to compares; FINs and data up to the FIN are still held
        for (int f = 18; f <= 19; f++) begin
          int d = f - 18;
          bit [31:0] n = next_seq[f][d];
          gen_hold(f, d, n + 300, 0, 54, 0, -1, 0, 1);
          gen_hold(f, d, n + 250, 100, 54, 0, -1, 0, 0);
          gen_hold(f, d, n + 250, 100, 60, 0, -1, 1, 0);
          gen_hold(f, d, n + 300, 40, 66, 0, -1, 1, 1);
          gen_hold(f, d, n + 400, 50, 54, 0, -1, 0, 0);
          gen_hold(f, d, n + 299, 1, 54, 0, -1, 1, 0);
          gen_hold(f, d, n + 200, 100, 54, 0, -1, 0, 1);
          gen_hold(f, d, n + 500, 0, 54, 0, -1, 0, 1);
          gen_hold(f, d, n + 100, 60, 54, 0, -1, 0, 0);
          gen_hold(f, d, n + 140, 60, 70, 0, 10, 0, 0);
          gen_hold(f, d, n + 150, 200, 1840, 0, -1, 0, 0);
          gen_compare(f, d, n, 300);
          gen_compare(f, d, n, 301);
          gen_compare(f, d, n - 5, 410, 0, 20);
          gen_release(EL_RSOP_RELEASE, f, d, n + 100);
          gen_release(EL_RSOP_RELEASE, f, d, n + 500);
        end
        // a ninth segment past a held FIN and a FIN with payload held last
        for (int k = 1; k <= 7; k++) gen_hold(20, 0, unit_seq(20, 0, k + 1), unit_len[20], 54, 0, -1, 0, 0);
        gen_hold(20, 0, unit_seq(20, 0, 9), unit_len[20], 54, 0, -1, 0, 1);
        gen_hold(20, 0, unit_seq(20, 0, 9) + 10, unit_len[20], 54, 0, -1, 1, 0);
        gen_hold(20, 0, unit_seq(20, 0, 12), unit_len[20], 54, 0, -1, 0, 0);
        gen_release(EL_RSOP_SKIP, 20, 0, next_seq[20][0]);
      end
      MODE_SPAN: begin
        for (int f = 9; f <= 10; f++) begin
          bit [31:0] n = next_seq[f][0];
          gen_hold(f, 0, n + 100, 100, 54);
          gen_hold(f, 0, n + 150, 200, 60);
          gen_hold(f, 0, n + 350, 50, 70);
          gen_hold(f, 0, n + 500, 100, 54);
          gen_hold(f, 0, n + 390, 60, 80);
          gen_hold(f, 1, next_seq[f][1] + 10, 100, 54);
          gen_hold(f, 1, next_seq[f][1] + 400, 100, 54);
          gen_release(EL_RSOP_RELEASE, f, 0, n + 100);
          if (f == 9) begin
            gen_release(EL_RSOP_FREE, f, 1, next_seq[f][1]);
            gen_hold(f, 0, n + 700, 10, 54);
            gen_release(EL_RSOP_RELEASE, f, 0, n + 500);
          end else begin
            gen_release(EL_RSOP_FREE, f, 0, next_seq[f][0]);
            gen_release(EL_RSOP_SKIP, f, 1, next_seq[f][1]);
          end
        end
      end
      default: begin
      end
    endcase
  endtask

  // Failed block reads come back as lost records without their frames. A
  // failed block write, a list record that cannot be read in four tries and
  // held bytes that cannot be read drop the frame of the command. Failed stack
  // refills and stack writes are tried again, and a stack beat whose write
  // fails four times leaves the pool with its eight blocks.
  task automatic run_axierr();
    int f = 17;
    bit [31:0] n;
    // a refill of the empty cache fails once after initialization
    repeat (1000) @(negedge clk);
    unit_len[f] = 300;
    n = next_seq[f][0];
    // header beat of the first released block fails
    gen_hold(f, 0, n + 300, 300, 54, 0, -1, 0, 0);
    gen_hold(f, 0, n + 600, 300, 60, 0, -1, 0, 1);
    gen_hold(f, 0, n + 900, 0, 54, 0, -1, 0, 1);
    wait_drained();
    held[f][0].lost = 1'b1;
    read_error_beat = 0;
    gen_release(EL_RSOP_RELEASE, f, 0, n + 300);
    wait_drained();
    // a beat inside the frame fails: the frame is written back and freed
    n = next_seq[f][0] + 1;
    gen_hold(f, 0, n + 300, 300, 54, 0, -1, 0, 0);
    gen_hold(f, 0, n + 600, 300, 54, 0, -1, 0, 0);
    wait_drained();
    held[f][0].lost = 1'b1;
    read_error_beat = 4;
    gen_release(EL_RSOP_RELEASE, f, 0, n + 300);
    wait_drained();
    // the last and only segment of a release
    n = next_seq[f][0];
    gen_hold(f, 0, n + 300, 300, 54, 0, -1, 0, 0);
    wait_drained();
    held[f][0].lost = 1'b1;
    read_error_beat = 9;
    gen_release(EL_RSOP_RELEASE, f, 0, n + 300);
    wait_drained();
    // a failed block write drops the hold, and the release takes nothing
    n = next_seq[f][1];
    write_error_armed = 1'b1;
    gen_hold(f, 1, n + 300, 300, 54, 0, -1, 0, 0, FAIL_WRITE);
    gen_hold(f, 1, n + 600, 300, 54, 0, -1, 0, 0);
    wait_drained();
    gen_release(EL_RSOP_RELEASE, f, 1, n + 300);
    gen_release(EL_RSOP_SKIP, f, 1, n);
    wait_drained();
    // a failed write of a refused copy leaves no mark
    n = next_seq[f][1];
    gen_hold(f, 1, n + 300, 300, 54, 0, -1, 0, 0);
    wait_drained();
    write_error_armed = 1'b1;
    gen_hold(f, 1, n + 300, 300, 54, 0, -1, 0, 0);
    gen_hold(f, 1, n + 900, 300, 54, 0, -1, 0, 0);
    wait_drained();
    gen_release(EL_RSOP_RELEASE, f, 1, n + 300);
    wait_drained();
    // a kept conflict whose write fails is refused as a conflict; the write
    // of its early copy, which the compare discards, is let through
    n = next_seq[f][1];
    gen_hold(f, 1, n + 300, 300, 54, 0, -1, 0, 0);
    wait_drained();
    write_error_armed = 1'b1;
    write_error_skip = 1;
    gen_hold(f, 1, n + 400, 300, 54, 0, 50, 1, 0, FAIL_WRITE);
    wait_drained();
    gen_release(EL_RSOP_SKIP, f, 1, n);
    wait_drained();

    // list reads: three failures are absorbed by the retries
    f = 21;
    n = next_seq[f][0];
    gen_hold(f, 0, n + 100, 100, 54, 0, -1, 0, 0);
    gen_hold(f, 1, next_seq[f][1] + 100, 100, 54, 0, -1, 0, 0);
    wait_drained();
    list_fail_count = 3;
    gen_hold(f, 0, n + 300, 100, 54, 0, -1, 0, 0);
    wait_drained();
    // four failures: a hold, a compare, a release, a skip and a FREE lose their
    // effect, and the record read later is the one written before
    list_fail_count = 4;
    gen_hold(f, 0, n + 500, 100, 54, 0, -1, 0, 0, FAIL_READ);
    wait_drained();
    list_fail_count = 4;
    gen_compare(f, 0, n, 150, 0, -1, 1'b1);
    wait_drained();
    list_fail_count = 4;
    gen_release(EL_RSOP_RELEASE, f, 0, n + 100, 1'b1);
    wait_drained();
    list_fail_count = 4;
    gen_release(EL_RSOP_SKIP, f, 1, next_seq[f][1], 1'b1);
    wait_drained();
    list_fail_count = 4;
    gen_release(EL_RSOP_FREE, f, 0, n, 1'b1);
    wait_drained();
    gen_release(EL_RSOP_RELEASE, f, 0, n + 100);
    gen_release(EL_RSOP_SKIP, f, 1, next_seq[f][1]);
    wait_drained();

    // compare reads: the header, then a word, of a hold and of a compare
    f = 22;
    n = next_seq[f][0];
    gen_hold(f, 0, n + 100, 200, 54, 0, -1, 0, 0);
    gen_hold(f, 0, n + 400, 200, 54, 0, -1, 0, 0);
    wait_drained();
    cmp_fail_count = 1;
    gen_hold(f, 0, n + 250, 100, 54, 0, -1, 0, 0, FAIL_READ);
    wait_drained();
    cmp_fail_count = 1;
    cmp_fail_skip = 1;
    gen_hold(f, 0, n + 350, 100, 54, 0, 10, 0, 0, FAIL_READ);
    wait_drained();
    cmp_fail_count = 1;
    gen_compare(f, 0, n, 450, 0, 300, 1'b1);
    wait_drained();
    cmp_fail_count = 1;
    cmp_fail_skip = 2;
    gen_compare(f, 0, n, 450, 0, 300, 1'b1);
    wait_drained();
    gen_compare(f, 0, n, 450);
    gen_release(EL_RSOP_RELEASE, f, 0, n + 100);
    wait_drained();

    // stack writes: a spill fails once, then four times and is given up
    for (int round = 0; round < 2; round++) begin
      spill_fail_count = (round == 0) ? 1 : 4;
      for (int g = 24; g < 28; g++) begin
        unit_len[g] = 200;
        for (int k = 1; k <= 7; k++) gen_hold(g, 0, unit_seq(g, 0, k + 1), 200, 54, 0, -1, 0, 0);
      end
      wait_drained();
      for (int g = 24; g < 28; g++) gen_release(EL_RSOP_SKIP, g, 0, next_seq[g][0]);
      wait_drained();
      repeat (400) @(negedge clk);
      if (spill_fail_count != 0) fail("no spill met the armed write errors");
      if (round == 1) pool_lost += 8;
    end
  endtask

  // List record writes: up to three failures are absorbed by the writes
  // again. When all four fail, the command loses its effect, the blocks the
  // record may list leave the pool, and later commands of the flow read no
  // record until a hold of a flow that holds nothing writes it afresh.
  task automatic list_write_fails(int count);
    wait_drained();
    list_write_fail_count = count;
  endtask

  task automatic run_listwr();
    int f;
    bit [31:0] n;
    bit [31:0] m;

    // single and repeated errors on the writes of each command
    f = 30;
    unit_len[f] = 300;
    n = next_seq[f][0];
    m = next_seq[f][1];
    list_write_fails(1);
    gen_hold(f, 0, n + 300, 300, 54);
    list_write_fails(3);
    gen_hold(f, 0, n + 600, 300, 60);
    list_write_fails(2);
    gen_hold(f, 1, m + 100, 300, 54);
    list_write_fails(1);
    gen_hold(f, 1, m + 700, 300, 54);
    list_write_fails(1);
    gen_release(EL_RSOP_RELEASE, f, 0, n + 300);
    list_write_fails(3);
    gen_release(EL_RSOP_SKIP, f, 1, m);
    n = next_seq[f][0];
    gen_hold(f, 0, n + 300, 300, 54);
    gen_hold(f, 0, n + 900, 300, 54);
    list_write_fails(2);
    gen_release(EL_RSOP_FREE, f, 0, n);
    // a refused hold of a flow that holds nothing writes an empty record
    list_write_fails(3);
    gen_hold(f, 1, next_seq[f][1] + 100, 100, 1990);
    wait_drained();

    // four stale records at once: a hold, a release, a skip and a FREE whose
    // writes all fail, each flow holding segments of both directions
    for (int g = 31; g <= 34; g++) begin
      n = next_seq[g][0];
      m = next_seq[g][1];
      gen_hold(g, 0, n + 100, 100, 54);
      gen_hold(g, 0, n + 400, 100, 54);
      gen_hold(g, 1, m + 100, 100, 54);
    end
    list_write_fails(4);
    gen_hold(31, 0, next_seq[31][0] + 250, 100, 54, 0, -1, 0, -1, FAIL_LIST_WRITE);
    list_write_fails(4);
    gen_release(EL_RSOP_RELEASE, 32, 0, next_seq[32][0] + 100, FAIL_LIST_WRITE);
    list_write_fails(4);
    gen_release(EL_RSOP_SKIP, 33, 1, next_seq[33][1], FAIL_LIST_WRITE);
    list_write_fails(4);
    gen_release(EL_RSOP_FREE, 34, 0, next_seq[34][0], FAIL_LIST_WRITE);
    wait_drained();
    // their later commands read nothing and lose their effect
    for (int g = 31; g <= 34; g++) begin
      n = next_seq[g][0];
      m = next_seq[g][1];
      gen_hold(g, 0, n + 700, 100, 54);
      gen_hold(g, 1, m + 700, 100, 54);
      gen_compare(g, 0, n, 150);
      gen_compare(g, 1, m, 150);
      gen_release(EL_RSOP_RELEASE, g, 0, n + 100);
      gen_release(EL_RSOP_FREE, g, 1, m);
    end
    wait_drained();
    // a hold of a flow that holds nothing writes the record afresh, after
    // which the flow holds and releases as usual
    for (int g = 31; g <= 34; g++) begin
      n = next_seq[g][0];
      m = next_seq[g][1];
      gen_hold(g, 1, m + 500, 100, 54);
      gen_hold(g, 1, m + 200, 100, 66);
      gen_hold(g, 0, n + 300, 100, 54);
      gen_release(EL_RSOP_RELEASE, g, 1, m + 200);
    end
    wait_drained();

    // a hold of a flow that holds nothing, the empty record of a refused
    // one, and a kept conflict, each with every write failed
    f = 35;
    n = next_seq[f][0];
    list_write_fails(4);
    gen_hold(f, 0, n + 100, 100, 54, 0, -1, 0, -1, FAIL_LIST_WRITE);
    gen_hold(f, 0, n + 300, 100, 54);
    gen_hold(f, 0, n + 200, 100, 54);
    f = 36;
    n = next_seq[f][1];
    list_write_fails(4);
    gen_hold(f, 1, n + 100, 100, 1990, 0, -1, 0, -1, FAIL_LIST_WRITE);
    gen_hold(f, 1, n + 100, 100, 54);
    f = 37;
    n = next_seq[f][0];
    gen_hold(f, 0, n + 200, 100, 54);
    list_write_fails(4);
    gen_hold(f, 0, n + 150, 100, 60, 0, 60, 1, -1, FAIL_LIST_WRITE);
    wait_drained();
    gen_release(EL_RSOP_RELEASE, 35, 0, next_seq[35][0] + 200);
    gen_release(EL_RSOP_RELEASE, 37, 0, next_seq[37][0] + 200);
    gen_hold(37, 0, next_seq[37][0] + 100, 100, 54);
    gen_release(EL_RSOP_RELEASE, 37, 0, next_seq[37][0] + 100);
  endtask

  // Five and more records whose writes fail four times before any is
  // written afresh. Four fill the stale slots. From then on a hold of
  // another flow is refused before it writes, and a release, a skip or a
  // FREE of another flow writes its record until a write succeeds, so no
  // record is read after its writes failed and no block is listed twice.
  task automatic run_stale();
    bit [31:0] n;
    bit [31:0] m;

    // twelve flows hold four segments of direction 0 and one of direction 1
    for (int g = 40; g <= 51; g++) begin
      n = next_seq[g][0];
      m = next_seq[g][1];
      for (int k = 2; k <= 5; k++) gen_hold(g, 0, n + 32'(100 * k), 100, 54);
      gen_hold(g, 1, m + 100, 100, 54);
    end

    // four holds in front of the held segments fill the stale slots
    for (int g = 40; g <= 43; g++) begin
      list_write_fails(4);
      gen_hold(g, 0, next_seq[g][0] + 100, 100, 54, 0, -1, 0, -1, FAIL_LIST_WRITE);
    end

    // holds of other flows are refused and leave their armed errors unused
    list_write_fails(4);
    gen_hold(44, 0, next_seq[44][0] + 100, 100, 54, 0, -1, 0, -1, FAIL_LIST_WRITE);
    list_write_fails(4);
    gen_hold(52, 0, next_seq[52][0] + 100, 100, 54, 0, -1, 0, -1, FAIL_LIST_WRITE);
    list_write_fails(4);
    gen_hold(53, 1, next_seq[53][1] + 300, 100, 1990, 0, -1, 0, -1, FAIL_LIST_WRITE);
    wait_drained();
    list_write_fail_count = 0;
    gen_hold(45, 0, next_seq[45][0] + 550, 100, 54, 0, 10, 1);

    // a release, a skip and a FREE of other flows write until a write succeeds
    list_write_fails(5);
    gen_release(EL_RSOP_RELEASE, 47, 0, next_seq[47][0] + 200, FAIL_LIST_WRITE);
    list_write_fails(6);
    gen_release(EL_RSOP_SKIP, 48, 1, next_seq[48][1], FAIL_LIST_WRITE);
    list_write_fails(8);
    gen_release(EL_RSOP_FREE, 49, 0, next_seq[49][0], FAIL_LIST_WRITE);
    wait_drained();

    // later commands of those flows read records that were written
    gen_release(EL_RSOP_RELEASE, 44, 0, next_seq[44][0] + 200);
    gen_release(EL_RSOP_SKIP, 44, 1, next_seq[44][1]);
    gen_compare(45, 0, next_seq[45][0] + 150, 200);
    gen_hold(47, 0, next_seq[47][0] + 300, 100, 54);
    gen_release(EL_RSOP_FREE, 47, 1, next_seq[47][1]);
    gen_release(EL_RSOP_RELEASE, 48, 0, next_seq[48][0] + 200);
    gen_release(EL_RSOP_SKIP, 49, 1, next_seq[49][1]);
    wait_drained();

    // the stale flows drop their counts, and holds of them write afresh
    for (int g = 40; g <= 43; g++) begin
      gen_compare(g, 0, next_seq[g][0] + 150, 200);
      gen_release(EL_RSOP_FREE, g, 0, next_seq[g][0]);
      gen_release(EL_RSOP_FREE, g, 1, next_seq[g][1]);
      gen_hold(g, 1, next_seq[g][1] + 400, 100, 54);
    end
    wait_drained();
    if (stale_count() != 0) fail($sformatf("%0d stale flows left in the model", stale_count()));

    // holds of other flows are stored again, and a record given up is kept
    gen_hold(44, 0, next_seq[44][0] + 300, 100, 54);
    gen_hold(52, 0, next_seq[52][0] + 100, 100, 54);
    gen_hold(45, 0, next_seq[45][0] + 550, 100, 54, 0, 10, 1);
    list_write_fails(4);
    gen_hold(50, 0, next_seq[50][0] + 100, 100, 54, 0, -1, 0, -1, FAIL_LIST_WRITE);
    wait_drained();
    gen_release(EL_RSOP_FREE, 50, 0, next_seq[50][0]);
    gen_release(EL_RSOP_FREE, 50, 1, next_seq[50][1]);
    gen_hold(50, 0, next_seq[50][0] + 200, 100, 54);
    gen_release(EL_RSOP_RELEASE, 50, 0, next_seq[50][0] + 200);
  endtask

  // Every block is in the cache or on the DRAM stack exactly once
  task automatic check_blocks();
    int seen[int];
    int missing = 0;
    int cache = int'(dut.u_free.cache_count);
    int top = int'(dut.u_free.stack_top);
    for (int i = 0; i < cache; i++) seen[int'(dut.u_free.cache_block[i])]++;
    for (int k = 0; k < top; k++) begin
      longint beat = ((STACK_BASE + 4 * k) >> 5);
      bit [EL_AXI_DATA_W-1:0] word = mem.exists(beat) ? mem[beat] : '1;
      seen[int'(word[(k%8)*32+:32])]++;
    end
    if (cache + top != pool_size())
      fail($sformatf("%0d blocks free of %0d", cache + top, pool_size()));
    for (int b = 0; b < usable_blocks(); b++) begin
      if (!seen.exists(b)) missing++;
      else if (seen[b] != 1) fail($sformatf("block %0d free %0d times", b, seen[b]));
    end
    foreach (seen[b]) if (b >= usable_blocks()) fail($sformatf("block %0d above the pool", b));
    if (missing != pool_lost) fail($sformatf("%0d blocks missing, expected %0d", missing, pool_lost));
    if (free_cells.size() != CELLS)
      fail($sformatf("%0d cells still used", CELLS - free_cells.size()));
    if (in_use != 0) fail("model still holds segments");
    if (given_id.size() != 0) fail($sformatf("%0d frames written back and never sent", given_id.size()));
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int reset_points[$];
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("commands=%d", commands));
    void'($value$plusargs("blocks=%d", blocks_cfg));
    void'($value$plusargs("flows=%d", flows));
    void'($value$plusargs("unit=%d", unit_max));
    void'($value$plusargs("keep=%d", keep_pct));
    void'($value$plusargs("rderr=%d", read_error_pct));
    void'($value$plusargs("fin=%d", fin_pct));
    void'($value$plusargs("lerr=%d", list_error_pct));
    void'($value$plusargs("lwerr=%d", list_write_error_pct));
    void'($value$plusargs("sperr=%d", spill_error_pct));
    void'($value$plusargs("initerr=%d", init_fail_burst));
    void'($value$plusargs("valid=%d", valid_pct));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("bmin=%d", b_min));
    void'($value$plusargs("bmax=%d", b_max));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("rmin=%d", r_min));
    void'($value$plusargs("rmax=%d", r_max));
    void'($value$plusargs("watchdog=%d", watchdog));
    if (mode == MODE_SLOWB) begin
      b_min = 300;
      b_max = 700;
    end
    if (mode == MODE_AXIERR) stack_fail_count = 1;

    pb_reset();
    model_reset();
    for (int i = 0; i < resets; i++) reset_points.push_back($urandom_range(commands - 1, 1));
    reset_points.sort();
    start_block();

    if (mode == MODE_AXIERR) begin
      run_axierr();
    end else if (mode == MODE_LISTWR) begin
      run_listwr();
    end else if (mode == MODE_STALE) begin
      run_stale();
    end else if (mode != MODE_RANDOM) begin
      gen_directed();
    end else begin
      for (int i = 0; i < commands; i++) begin
        while (cmd_q.size() > 2) @(negedge clk);
        if (reset_points.size() != 0 && reset_points[0] == i) begin
          void'(reset_points.pop_front());
          repeat ($urandom_range(400, 1)) @(negedge clk);
          rst_n = 1'b0;
          $display("reset at cycle %0d", cycle);
          @(negedge clk);
          pb_reset();
          model_reset();
          start_block();
        end
        // Commands of different flows may run in any order, so a hold that
        // could meet an empty pool waits for the blocks of the releases sent
        // before it, and a hold refused for want of a block is not overtaken
        if (in_use + release_blocks_out >= pool_size()) wait_drained();
        gen_random();
        if (in_use >= pool_size()) wait_drained();
      end
    end
    wait_drained();
    gen_free_all();
    wait_drained();
    check_blocks();
    for (int i = 0; i < 3; i++) begin
      if (got_counts[i] != exp_counts[i]) begin
        fail($sformatf("counter %0d: %0d strobes, expected %0d", i, got_counts[i], exp_counts[i]));
      end
    end
    $display("frame bytes held %0d, released %0d, %0.2f bytes per busy cycle each way", bytes_held,
             bytes_released, real'(bytes_held + bytes_released) / real'(2 * busy_cycles));
    $display("held %0d, refused %0d, released %0d, cycles %0d", exp_counts[0], exp_counts[1],
             exp_counts[2], cycle);
    $display("refusals %0d and %0d with conflict, compares %0d and %0d with conflict, %0d empty releases, %0d kept conflicts (%0d all held)",
             answers[0], answers[1], answers[2], answers[3], voids, kept, kept_void);
    $display("conflicts with a held FIN %0d, commands failed by errors %0d, blocks left out %0d",
             fin_conflicts, failed_commands, pool_lost);
    $display("injected random list read errors %0d, stack write errors %0d", list_errors,
             spill_errors);
    $display("list write errors %0d, commands on stale records %0d", list_write_errors,
             stale_commands);
    $display("FIN holds %0d held and %0d refused, %0d lost records, %0d lost frames freed, %0d read and %0d write errors",
             fin_held, fin_refused, lost_records, lost_frees, read_errors, write_errors);
    if ((mode == MODE_FULL) && ((full_conflicts != 3) || (long_conflicts != 2)))
      fail($sformatf("%0d conflicts as the ninth entry and %0d above 2,016 bytes, expected 3 and 2",
                     full_conflicts, long_conflicts));
    if ((mode == MODE_VOID) && (voids != 3)) fail($sformatf("%0d empty releases, expected 3", voids));
    if ((mode == MODE_FINDATA) && (fin_conflicts != 16))
      fail($sformatf("%0d conflicts with a held FIN, expected 16", fin_conflicts));
    if ((mode == MODE_FIN) && ((fin_held != 5) || (fin_refused != 7)))
      fail($sformatf("%0d FINs held and %0d refused, expected 5 and 7", fin_held, fin_refused));
    // The blocks whose writes failed hold stale bytes, so their headers may or
    // may not give a frame to write back and free
    if ((mode == MODE_AXIERR) && ((lost_records != 3) || (lost_frees != 2) ||
                                  (failed_commands != 11) || (read_errors != 31) ||
                                  (write_errors != 8) || (spill_errors != 5)))
      fail("lost records, frees, failed commands or injected errors other than 3, 2, 11, 31, 8 and 5");
    if ((read_error_pct != 0) && (lost_records == 0))
      fail("no segment lost to an injected error");
    if ((list_error_pct != 0) && (list_errors == 0)) fail("no list read error injected");
    if ((spill_error_pct != 0) && (spill_errors == 0)) fail("no stack write error injected");
    if ((list_write_error_pct != 0) && (list_write_errors == 0))
      fail("no list write error injected");
    if ((mode == MODE_LISTWR) && ((list_write_errors != 44) || (failed_commands != 7) ||
                                  (stale_commands != 24) || (pool_lost != 16)))
      fail($sformatf({"list write errors %0d, failed commands %0d, stale commands %0d, ",
                      "blocks left out %0d, expected 44, 7, 24 and 16"},
                     list_write_errors, failed_commands, stale_commands, pool_lost));
    if ((init_fail_burst >= 0) && (write_errors != 1)) fail("no initialization write error injected");
    if ((mode == MODE_STALE) && ((list_write_errors != 39) || (failed_commands != 5) ||
                                 (pool_lost != 30) || (unkept_holds != 4) ||
                                 (repeated_writes != 3) || (kept != 1)))
      fail($sformatf({"list write errors %0d, failed commands %0d, blocks left out %0d, ",
                      "holds refused for a stale slot %0d, records written past four failures %0d, ",
                      "kept conflicts %0d, expected 39, 5, 30, 4, 3 and 1"},
                     list_write_errors, failed_commands, pool_lost, unkept_holds, repeated_writes,
                     kept));
    if ((mode == MODE_SPLIT) && ((split_conflicts != 4) || (kept != 4)))
      fail($sformatf("%0d conflicts refused past a held segment and %0d kept, expected 4 and 4",
                     split_conflicts, kept));
    if ((mode == MODE_KEEP) && ((kept < 8) || (kept_void != 4)))
      fail($sformatf("%0d kept conflicts and %0d all held, expected 8 or more and 4", kept, kept_void));
    if (errors == 0) $display("PASS: tb_el_rsm mode %0d", mode);
    else $display("FAIL: tb_el_rsm mode %0d (%0d errors)", mode, errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("FAIL: tb_el_rsm watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

endmodule
