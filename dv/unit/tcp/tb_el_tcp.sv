// ============================================================================
// tb_el_tcp.sv : el_tcp unit testbench
// ============================================================================

`timescale 1ns / 1ps

// Behavioral stubs update their models with blocking assignments in clocked processes.
/* verilator lint_off BLKSEQ */
// Stub queues are shared by the clocked processes that model one block.
/* verilator lint_off MULTIDRIVENPROC */
// The flow-cache stub shows records at the falling edge and takes them at the rising edge.
/* verilator lint_off MULTIDRIVEN */
// Testbench variables start from their declared values and are then driven procedurally.
/* verilator lint_off PROCASSINIT */
// Model helpers take whole integers and use only the sign or low bits of some.
/* verilator lint_off UNUSEDSIGNAL */
// The testbench samples the reset it drives.
/* verilator lint_off SYNCASYNCNET */

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_tcp_defs.vh"
`include "el_rsm_defs.vh"

module tb_el_tcp;

  // ==========================================================================
  // Sizes and settings
  // ==========================================================================
  localparam int FLOWS = 40;
  localparam int WATCHDOG = 400000;
  localparam int DELIVERY_DELAY = 3;
  localparam int DELIVERY_DEPTH = 4;
  localparam logic [31:0] WINDOW = 32'h0001_0000;

  string test_name;
  typedef string string_queue_t[$];
  int trace_flow = 0;
  int errors = 0;
  int checks = 0;
  int ready_percent = 70;
  // el_rsm takes commands slowly, so that parks pile up
  bit rsm_slow = 0;
  // delivery timing of the flow-cache stub
  int delivery_delay = DELIVERY_DELAY;
  int delivery_depth = DELIVERY_DEPTH;
  // PARK leaves the records already decided in the delivery queue, as
  // el_fcache does with lookups that passed its L2 stage before the PARK
  bit park_keeps_decided = 0;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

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
  logic                     fc_ctx_ready;
  logic [    EL_FLOW_W-1:0] fc_ctx_flow;
  logic [EL_CTX_MASK_W-1:0] fc_ctx_mask;
  logic [     EL_CTX_W-1:0] fc_ctx_data;
  logic                     fc_op_valid;
  logic                     fc_op_ready;
  logic [    EL_FCOP_W-1:0] fc_op;
  logic [    EL_FLOW_W-1:0] fc_op_flow;
  logic                     pbuf_valid;
  logic                     pbuf_ready;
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
  logic                     disp_ready;
  logic [     EL_RNG_W-1:0] disp_rng;
  logic                     rsm_valid;
  logic                     rsm_ready;
  logic [    EL_RSOP_W-1:0] rsm_op;
  logic [     EL_PKT_W-1:0] rsm_pkt;
  logic [    EL_FLOW_W-1:0] rsm_flow;
  logic [    EL_SLOT_W-1:0] rsm_slot;
  logic [             31:0] rsm_seq;
  logic                     rsm_holds_queued;
  logic                     evq_valid;
  logic                     evq_ready;
  logic [   EL_EVENT_W-1:0] evq_event;
  logic                     act_ctx_valid = 1'b0;
  logic                     act_ctx_ready = 1'b1;
  logic [    EL_FLOW_W-1:0] act_ctx_flow = '0;
  logic [   EL_EPOCH_W-1:0] act_ctx_epoch = '0;
  logic [     EL_CTX_W-1:0] act_ctx_data = '0;
  logic                     act_verdict_valid = 1'b0;
  logic                     act_verdict_ready = 1'b1;
  logic [  EL_PKT_ID_W-1:0] act_verdict_pkt = '0;
  logic                     cfg_table_full_drop = 1'b0;
  logic [              1:0] cfg_untracked = 2'd1;
  logic                     cfg_hold_drop = 1'b0;
  logic                     cfg_evasion_fwd = 1'b0;
  logic [             31:0] cfg_hold_window = WINDOW;
  logic [    EL_TIME_W-1:0] cfg_hold_timeout = 32'd100;
  logic [    EL_TIME_W-1:0] cfg_idle_timeout = 32'd1000;
  logic [    EL_TIME_W-1:0] now = 32'd5;
  logic [     EL_GEN_W-1:0] cur_gen = 1'b0;
  logic                     gen_inc_valid;
  logic [     EL_GEN_W-1:0] gen_inc_gen;
  logic                     gen_dec_valid;
  logic [     EL_GEN_W-1:0] gen_dec_gen;
  logic [              1:0] gen_queued;
  logic [              6:0] cnt_inc;
  logic                     idle;

  el_tcp dut (.*);

  // ==========================================================================
  // Frames
  // ==========================================================================
  typedef struct {
    int          flow;
    bit          dir;
    bit          udp;
    logic [31:0] seq;
    int          plen;
    logic [7:0]  flags;
    int          version;
    int          state;  // 0 live, 1 held, 2 finished
    bit          lost;   // re-injected without its frame after a block error
    logic [EL_PTYPE_W-1:0] ptype;
    logic [EL_AUX_W-1:0]   aux;
  } frame_t;

  localparam int POFF = 54;
  frame_t frames[int];
  int next_pkt = 0;
  // frames whose table lookup meets a DRAM error while their flow is refused
  bit lookup_error[int];

  function automatic int new_frame(int flow, bit dir, bit udp, logic [31:0] seq, int plen,
                                   logic [7:0] flags, int version);
    frame_t f;
    int id;
    id = next_pkt;
    next_pkt = (next_pkt + 1) % 2048;
    if (frames.exists(id) && frames[id].state != 2) begin
      $display("ERROR: %s", $sformatf("packet id reuse while live"));
      errors++;
    end
    f.flow = flow; f.dir = dir; f.udp = udp; f.seq = seq; f.plen = plen; f.flags = flags;
    f.version = version; f.state = 0; f.ptype = EL_PTYPE_PKT; f.aux = '0; f.lost = 0;
    frames[id] = f;
    lookup_error.delete(id);
    return id;
  endfunction

  function automatic logic [EL_PKT_W-1:0] make_pkt(int id);
    logic [EL_PKT_W-1:0] p;
    frame_t f;
    f = frames[id];
    p = '0;
    p[EL_PKT_ID_LSB+:EL_PKT_ID_W] = id[EL_PKT_ID_W-1:0];
    p[EL_PKT_LEN_LSB+:EL_LEN_W] = EL_LEN_W'(POFF + f.plen);
    p[EL_PKT_UDP_LSB] = f.udp;
    p[EL_PKT_DIR_LSB] = f.dir;
    p[EL_PKT_POFF_LSB+:EL_OFF_W] = EL_OFF_W'(POFF);
    p[EL_PKT_PLEN_LSB+:EL_LEN_W] = EL_LEN_W'(f.plen);
    p[EL_PKT_SEQ_LSB+:32] = f.seq;
    p[EL_PKT_FLAGS_LSB+:8] = f.flags;
    p[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = f.ptype;
    p[EL_PKT_AUX_LSB+:EL_AUX_W] = f.aux;
    if (f.lost) begin
      p = '0;
      p[EL_PKT_DIR_LSB] = f.dir;
      p[EL_PKT_PLEN_LSB+:EL_LEN_W] = EL_LEN_W'(f.plen);
      p[EL_PKT_SEQ_LSB+:32] = f.seq;
      p[EL_PKT_FLAGS_LSB+EL_TCPF_FIN] = f.flags[EL_TCPF_FIN];
      p[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = f.ptype;
      p[EL_PKT_AUX_LSB+:EL_AUX_W] = f.aux;
      p[EL_PKT_AUX_LSB+EL_TCP_AUX_LOST] = 1'b1;
    end
    return p;
  endfunction

  // ==========================================================================
  // Flow-cache stub: context store, lookup, park, pins
  // ==========================================================================
  typedef struct {
    int flow;
    int pkt;     // frame id, or -1 for a timer record
    logic [EL_PKT_W-1:0] rec;
    bit from_rsm;
    int ready_at;
  } entry_t;

  logic [EL_CTX_W-1:0] ctx_store[FLOWS];
  bit created[FLOWS];
  // the next lookup of the flow meets an entry whose context half el_ftbl
  // never wrote: NEW with the lost marks, whatever the record
  bit lost_next[FLOWS];
  bit lost_next_list[FLOWS];
  bit lost_next_gen[FLOWS];
  bit refused[FLOWS];
  bit parked[FLOWS];
  int pins[FLOWS];
  entry_t arrivals[$];
  entry_t priority_q[$];
  entry_t wait_list[FLOWS][$];
  entry_t pipe_q[$];
  int cycle = 0;

  function automatic void queue_packet(int id);
    entry_t e;
    e.flow = frames[id].flow; e.pkt = id; e.rec = make_pkt(id); e.from_rsm = 0; e.ready_at = 0;
    arrivals.push_back(e);
  endfunction

  function automatic void queue_timer(int flow, bit dir, logic [EL_PTYPE_W-1:0] ptype,
                                      logic [31:0] low);
    entry_t e;
    e.flow = flow; e.pkt = -1; e.rec = '0; e.from_rsm = 0; e.ready_at = 0;
    e.rec[EL_PKT_DIR_LSB] = dir;
    e.rec[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] = ptype;
    e.rec[EL_PKT_AUX_LSB+EL_AUX_LOWSEQ_LSB+:32] = low;
    arrivals.push_back(e);
  endfunction

  function automatic logic [EL_LKS_W-1:0] lookup_status(entry_t e);
    logic [7:0] fl;
    if (e.from_rsm) return EL_LKS_HIT;
    if (refused[e.flow]) return EL_LKS_FULL;
    if (created[e.flow]) return EL_LKS_HIT;
    fl = e.rec[EL_PKT_FLAGS_LSB+:8];
    if (e.rec[EL_PKT_UDP_LSB] || fl[EL_TCPF_SYN] || cfg_untracked == 2'd0) return EL_LKS_NEW;
    return EL_LKS_ABSENT;
  endfunction

  // A FULL delivery carries its cause in the flow field
  function automatic logic [EL_FLOW_W-1:0] delivered_flow(entry_t e, logic [EL_LKS_W-1:0] status);
    if (status != EL_LKS_FULL) return EL_FLOW_W'(e.flow);
    if (e.pkt >= 0 && lookup_error.exists(e.pkt)) return EL_FLOW_W'(EL_FTQ_FULL_ERROR);
    return EL_FLOW_W'(EL_FTQ_FULL_REFUSED);
  endfunction

  typedef struct {
    entry_t e;
    logic [EL_LKS_W-1:0] status;
    logic [EL_CTX_W-1:0] ctx;
    logic [EL_FLOW_W-1:0] handle;
  } delivery_t;
  delivery_t deliveries[$];
  delivery_t rsm_deliveries[$];

  // records from el_rsm have a delivery path of their own
  task automatic start_rsm_delivery();
    delivery_t d;
    d.e = priority_q.pop_front();
    d.status = EL_LKS_HIT;
    pins[d.e.flow]++;
    d.ctx = ctx_store[d.e.flow];
    d.handle = EL_FLOW_W'(d.e.flow);
    d.e.ready_at = cycle + delivery_delay;
    rsm_deliveries.push_back(d);
  endtask

  // start one delivery per cycle; parked flows wait
  task automatic start_delivery();
    entry_t e;
    delivery_t d;
    bit found;
    found = 0;
    if (arrivals.size() != 0) begin
      e = arrivals.pop_front();
      if (parked[e.flow] || wait_list[e.flow].size() != 0) begin
        wait_list[e.flow].push_back(e);
      end else begin
        found = 1;
      end
    end
    if (found) begin
      d.e = e;
      d.status = lookup_status(e);
      if (lost_next[e.flow] && !e.from_rsm) begin
        d.status = EL_LKS_NEW;
        lost_next[e.flow] = 0;
        refused[e.flow] = 0;
        created[e.flow] = 1;
        ctx_store[e.flow] = '0;
        ctx_store[e.flow][EL_CTX_SLOT_LSB+:32] = 32'(e.flow + 100);
        ctx_store[e.flow][EL_CTX_GEN_LSB] = lost_next_gen[e.flow];
        ctx_store[e.flow][EL_CTX_LOST] = 1'b1;
        ctx_store[e.flow][EL_CTX_LOST_LIST] = lost_next_list[e.flow];
      end else if (d.status == EL_LKS_NEW) begin
        created[e.flow] = 1;
        ctx_store[e.flow] = '0;
        ctx_store[e.flow][EL_CTX_SLOT_LSB+:32] = 32'(e.flow + 100);
      end
      if (d.status == EL_LKS_HIT || d.status == EL_LKS_NEW) pins[e.flow]++;
      d.ctx = (d.status == EL_LKS_HIT || d.status == EL_LKS_NEW) ? ctx_store[e.flow] : '0;
      d.handle = delivered_flow(e, d.status);
      d.e.ready_at = cycle + delivery_delay;
      deliveries.push_back(d);
    end
  endtask

  // output register of the stub
  bit presented = 0;
  delivery_t shown;
  bit rsm_presented = 0;
  delivery_t rsm_shown;
  // The unit samples the record at the rising edge; a new one is shown at the falling edge.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (fc_valid && fc_ready && fc_rsm_valid && fc_rsm_ready) begin
        $display("ERROR: %s", "two records taken in one cycle");
        errors++;
      end
      if (fc_valid && fc_ready) begin
        presented <= 0;
        observe_input(shown);
      end
      if (fc_rsm_valid && fc_rsm_ready) begin
        rsm_presented <= 0;
        observe_input(rsm_shown);
      end
      if ($urandom_range(99) < 85 && deliveries.size() < delivery_depth) start_delivery();
      if ($urandom_range(99) < 85 && rsm_deliveries.size() < delivery_depth &&
          priority_q.size() != 0)
        start_rsm_delivery();
    end
  end

  always @(negedge clk) begin
    if (rst_n && !presented && deliveries.size() != 0 && deliveries[0].e.ready_at <= cycle) begin
      shown = deliveries.pop_front();
      presented <= 1;
    end
    if (rst_n && !rsm_presented && rsm_deliveries.size() != 0 &&
        rsm_deliveries[0].e.ready_at <= cycle) begin
      rsm_shown = rsm_deliveries.pop_front();
      rsm_presented <= 1;
    end
  end
  assign fc_valid     = presented;
  assign fc_pkt       = shown.e.rec;
  assign fc_flow      = shown.handle;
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

  // Context writes taken from el_tcp reach the store after write_delay
  // cycles, as they wait in el_fcache's port and bank arbitration. Deliveries
  // read meanwhile miss them.
  typedef struct {
    int due;
    int flow;
    logic [EL_CTX_MASK_W-1:0] mask;
    logic [EL_CTX_W-1:0] data;
  } write_t;
  int write_delay = 0;
  write_t writes_on_way[$];

  function automatic void store_write(int flow, logic [EL_CTX_MASK_W-1:0] mask,
                                      logic [EL_CTX_W-1:0] data);
    for (int b = 0; b < 64; b++) begin
      if (mask[b]) ctx_store[flow][b*8+:8] = data[b*8+:8];
    end
    // queued deliveries follow the store, as in el_fcache
    foreach (deliveries[i]) forward_write(deliveries[i], flow, mask, data);
    foreach (rsm_deliveries[i]) forward_write(rsm_deliveries[i], flow, mask, data);
    forward_write(shown, flow, mask, data);
    forward_write(rsm_shown, flow, mask, data);
  endfunction

  // The context port can be held back, as el_fcache's bank arbitration and
  // the operations queued ahead of a write in el_tcp can hold it.
  bit ctx_hold = 0;

  // context writes and operations
  always @(posedge clk) begin
    fc_ctx_ready <= !ctx_hold && ($urandom_range(99) < ready_percent);
    // The flow cache takes operations at once: the side lane relies on a prompt park.
    fc_op_ready  <= 1'b1;
    while (writes_on_way.size() != 0 && writes_on_way[0].due <= cycle) begin
      store_write(writes_on_way[0].flow, writes_on_way[0].mask, writes_on_way[0].data);
      void'(writes_on_way.pop_front());
    end
    if (rst_n && fc_ctx_valid && fc_ctx_ready) begin
      if ((fc_ctx_mask & ~EL_TCP_OWNED_MASK) != '0) begin
        $display("ERROR: %s", $sformatf("context write outside el_tcp bytes: %h", fc_ctx_mask));
        errors++;
      end
      if (write_delay == 0 && writes_on_way.size() == 0) begin
        store_write(int'(fc_ctx_flow), fc_ctx_mask, fc_ctx_data);
      end else begin
        writes_on_way.push_back('{cycle + write_delay, int'(fc_ctx_flow), fc_ctx_mask, fc_ctx_data});
      end
    end
    if (rst_n && fc_op_valid && fc_op_ready) begin
      observe_op(int'(fc_op_flow), fc_op);
      if ($test$plusargs("trace")) $display("%0d op %0d flow %0d deliveries %0d wait %0d", cycle, fc_op, fc_op_flow, deliveries.size(), wait_list[int'(fc_op_flow)].size());
      case (fc_op)
        EL_FCOP_UNPIN: pins[int'(fc_op_flow)]--;
        EL_FCOP_PARK: begin
          entry_t keep[$];
          keep.delete();
          parked[int'(fc_op_flow)] = 1;
          // deliveries past the lookup but not shown go back to the wait list
          if (!park_keeps_decided) foreach (deliveries[i]) begin
            if (deliveries[i].e.flow == int'(fc_op_flow) && !deliveries[i].e.from_rsm) begin
              keep.push_back(deliveries[i].e);
              pins[int'(fc_op_flow)]--;
            end
          end
          if (!park_keeps_decided) deliveries = deliveries.find(x) with (
              !(x.e.flow == int'(fc_op_flow) && !x.e.from_rsm));
          for (int i = keep.size() - 1; i >= 0; i--) wait_list[int'(fc_op_flow)].push_front(keep[i]);
        end
        EL_FCOP_UNPARK: begin
          parked[int'(fc_op_flow)] = 0;
          for (int i = wait_list[int'(fc_op_flow)].size() - 1; i >= 0; i--) begin
            arrivals.push_front(wait_list[int'(fc_op_flow)][i]);
          end
          wait_list[int'(fc_op_flow)].delete();
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Reassembly stub
  // ==========================================================================
  typedef struct {
    int pkt;
    logic [31:0] seq;
    int plen;
  } held_t;
  held_t held[FLOWS][2][$];
  // a kept conflict finds no free block
  bit stub_no_block = 0;
  // a segment whose bytes are all held already, without a difference, is
  // refused and counts HOLD_REFUSED, as el_rsm does
  bit stub_refuse_held = 0;
  // the next compare cannot read the list or the held bytes
  bit stub_compare_fails = 0;
  // held segments, by first sequence number, whose block read-back fails
  bit lose_at[FLOWS][2][logic [31:0]];
  // stream spans lost that way, so the scan continuity check steps over them
  logic [31:0] lost_start[FLOWS][2][$];
  logic [31:0] lost_end[FLOWS][2][$];

  function automatic int release_copy(int flow, bit dir, held_t h);
    int copy;
    copy = new_frame(flow, dir, 0, h.seq, h.plen, frames[h.pkt].flags, frames[h.pkt].version);
    if (lose_at[flow][dir].exists(h.seq)) begin
      lose_at[flow][dir].delete(h.seq);
      frames[copy].lost = 1;
      lost_start[flow][dir].push_back(h.seq);
      lost_end[flow][dir].push_back(h.seq + 32'(h.plen) + 32'(frames[h.pkt].flags[EL_TCPF_FIN]));
    end
    return copy;
  endfunction

  function automatic bit conflicts(int id, int flow, bit dir);
    frame_t f;
    f = frames[id];
    foreach (held[flow][dir][i]) begin
      frame_t h;
      logic [31:0] a, b;
      h = frames[held[flow][dir][i].pkt];
      a = f.seq - h.seq;
      b = h.seq - f.seq;
      if ((a[31] == 0 && a < h.plen) || (b[31] == 0 && b < f.plen)) begin
        if (h.version != f.version) return 1;
      end
    end
    return 0;
  endfunction

  // a FIN without payload on a sequence number that is held already
  function automatic bit fin_held(int id, int flow, bit dir);
    frame_t f;
    f = frames[id];
    if (f.plen != 0 || !f.flags[EL_TCPF_FIN] || f.flags[EL_TCPF_SYN]) return 0;
    foreach (held[flow][dir][i]) begin
      logic [31:0] into;
      int span;
      into = f.seq - held[flow][dir][i].seq;
      span = held[flow][dir][i].plen + int'(frames[held[flow][dir][i].pkt].flags[EL_TCPF_FIN]);
      if (!into[31] && into < 32'(span)) return 1;
    end
    return 0;
  endfunction

  // a payload byte at or beyond the number of a held FIN
  function automatic bit past_fin(int id, int flow, bit dir);
    frame_t f;
    f = frames[id];
    if (f.plen == 0) return 0;
    foreach (held[flow][dir][i]) begin
      logic [31:0] beyond;
      held_t h;
      h = held[flow][dir][i];
      beyond = (f.seq + 32'(f.plen)) - (h.seq + 32'(h.plen));
      if (frames[h.pkt].flags[EL_TCPF_FIN] && (h.plen == frames[h.pkt].plen) && !beyond[31] &&
          (beyond != 0))
        return 1;
    end
    return 0;
  endfunction

  // a future segment whose payload bytes are all held already
  function automatic bit all_held(int id, int flow, bit dir);
    frame_t f;
    f = frames[id];
    if (f.plen == 0 || f.flags[EL_TCPF_FIN]) return 0;
    for (int i = 0; i < f.plen; i++) begin
      bit covered;
      covered = 0;
      foreach (held[flow][dir][k]) begin
        logic [31:0] into;
        into = f.seq + 32'(i) - held[flow][dir][k].seq;
        if (!into[31] && into < 32'(held[flow][dir][k].plen)) covered = 1;
      end
      if (!covered) return 0;
    end
    return 1;
  endfunction

  function automatic void rsm_answer(int id, logic [EL_PTYPE_W-1:0] ptype, bit last, bit origin,
                                     bit conflict, int flow, bit dir, bit kept = 0,
                                     bit fin_conflict = 0, bit failed = 0, bit counts_refused = 0);
    entry_t e;
    logic [EL_AUX_W-1:0] aux;
    aux = '0;
    aux[EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W] = EL_AUX_COUNT_W'(held[flow][dir].size());
    aux[EL_AUX_LOWSEQ_LSB+:32] = (held[flow][dir].size() != 0) ? held[flow][dir][0].seq : 32'd0;
    aux[EL_AUX_LAST_LSB] = last;
    aux[EL_TCP_AUX_ORIGIN] = origin;
    aux[EL_TCP_AUX_CONFLICT] = conflict;
    // FIN_CONFLICT shares its bit with LAST, which refusals and answers never carry
    if (fin_conflict) aux[EL_TCP_AUX_FIN_CONFLICT] = 1'b1;
    if (failed) aux[EL_TCP_AUX_FAILED] = 1'b1;
    // KEPT shares its bit with ORIGIN
    if (kept) aux[EL_TCP_AUX_KEPT] = 1'b1;
    if (counts_refused) aux[EL_TCP_AUX_REFUSED] = 1'b1;
    frames[id].ptype = ptype;
    frames[id].aux = aux;
    frames[id].state = 0;
    e.flow = flow; e.pkt = id; e.rec = make_pkt(id); e.from_rsm = 1; e.ready_at = 0;
    priority_q.push_back(e);
  endfunction

  function automatic void hold_insert(int id, int flow, bit dir, bit no_bytes = 0);
    held_t h;
    int at;
    h.pkt = id; h.seq = frames[id].seq; h.plen = no_bytes ? 0 : frames[id].plen;
    at = held[flow][dir].size();
    foreach (held[flow][dir][i]) begin
      logic [31:0] diff;
      diff = h.seq - held[flow][dir][i].seq;
      if (diff[31] && at == held[flow][dir].size()) at = i;
    end
    held[flow][dir].insert(at, h);
  endfunction

  task automatic rsm_command(logic [EL_RSOP_W-1:0] op, logic [EL_PKT_W-1:0] pkt, int flow,
                             logic [31:0] seq);
    int id;
    bit dir;
    id = int'(pkt[EL_PKT_ID_LSB+:EL_PKT_ID_W]);
    dir = pkt[EL_PKT_DIR_LSB];
    case (op)
      EL_RSOP_HOLD: begin
        pins[flow]--;
        // data over a held FIN comes first, then the compare, then the limit of eight
        if (past_fin(id, flow, dir)) begin
          rsm_answer(id, EL_PTYPE_HOLD_NAK, 0, 0, 1, flow, dir, 0, 1);
        end else if (!conflicts(id, flow, dir) &&
            (held[flow][dir].size() >= EL_HELD_MAX || fin_held(id, flow, dir) ||
             (stub_refuse_held && all_held(id, flow, dir)))) begin
          rsm_answer(id, EL_PTYPE_HOLD_NAK, 0, 0, 0, flow, dir, 0, 0, 0, 1);
        end else if (conflicts(id, flow, dir) && pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_KEEP] &&
                     !stub_no_block && (held[flow][dir].size() < EL_HELD_MAX)) begin
          // kept under EVASION_FWD with no byte of its own; only all-held ones are sent
          if (!all_held(id, flow, dir)) begin
            $display("ERROR: %s", $sformatf("stub keeps only all-held conflicts, frame %0d", id));
            errors++;
          end
          rsm_answer(id, EL_PTYPE_HOLD_NAK, 0, 0, 1, flow, dir, 1);
          frames[id].state = 1;
          hold_insert(id, flow, dir, 1);
        end else if (conflicts(id, flow, dir)) begin
          // a conflict that KEEP cannot keep counts HOLD_REFUSED
          rsm_answer(id, EL_PTYPE_HOLD_NAK, 0, 0, 1, flow, dir, 0, 0, 0,
                     pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_KEEP]);
        end else begin
          frames[id].state = 1;
          hold_insert(id, flow, dir);
        end
      end
      EL_RSOP_RELEASE: begin
        if (pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_COMPARE] && stub_compare_fails) begin
          stub_compare_fails = 0;
          rsm_answer(id, EL_PTYPE_REINJECT, 0, 1, 0, flow, dir, 0, 0, 1);
        end else if (pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_COMPARE]) begin
          rsm_answer(id, EL_PTYPE_REINJECT, 0, 1,
                     conflicts(id, flow, dir) || past_fin(id, flow, dir), flow, dir, 0,
                     past_fin(id, flow, dir));
        end else begin
          logic [31:0] edge_seq;
          int taken;
          edge_seq = seq;
          taken = 0;
          while (held[flow][dir].size() != 0 &&
                 !(pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_PACE] && taken == EL_RSM_RELEASE_MAX)) begin
            logic [31:0] diff;
            held_t h;
            int copy;
            diff = held[flow][dir][0].seq - edge_seq;
            if (diff != 0 && diff[31] == 0) break;
            h = held[flow][dir].pop_front();
            taken++;
            diff = (h.seq + 32'(h.plen) + 32'(frames[h.pkt].flags[EL_TCPF_FIN])) - edge_seq;
            if (diff[31] == 0) edge_seq = h.seq + 32'(h.plen) + 32'(frames[h.pkt].flags[EL_TCPF_FIN]);
            frames[h.pkt].state = 2;
            copy = release_copy(flow, dir, h);
            rsm_answer(copy, EL_PTYPE_REINJECT, 0, 0, 0, flow, dir);
          end
          mark_last(flow, dir);
        end
      end
      EL_RSOP_SKIP: begin
        while (held[flow][dir].size() != 0) begin
          held_t h;
          int copy;
          h = held[flow][dir].pop_front();
          frames[h.pkt].state = 2;
          copy = release_copy(flow, dir, h);
          rsm_answer(copy, EL_PTYPE_REINJECT, 0, 0, 0, flow, dir);
        end
        mark_last(flow, dir);
      end
      default: begin
        foreach (held[flow][dir][i]) frames[held[flow][dir][i].pkt].state = 2;
        held[flow][dir].delete();
      end
    endcase
  endtask

  // the last released segment carries the new summary
  function automatic void mark_last(int flow, bit dir);
    entry_t e;
    if (priority_q.size() == 0 || priority_q[$].flow != flow) begin
      $display("ERROR: %s", $sformatf("release with nothing to re-inject, flow %0d", flow));
      errors++;
      return;
    end
    e = priority_q.pop_back();
    rsm_answer(e.pkt, EL_PTYPE_REINJECT, 1, 0, 0, flow, dir);
  endfunction

  always @(posedge clk) begin
    rsm_ready <= ($urandom_range(199) < (rsm_slow ? 1 : 2 * ready_percent));
    if (rst_n && rsm_valid && rsm_ready) begin
      observe_rsm(int'(rsm_flow), rsm_op, rsm_pkt, rsm_seq);
      rsm_command(rsm_op, rsm_pkt, int'(rsm_flow), rsm_seq);
    end
  end

  // ==========================================================================
  // Packet buffer, dispatcher and event stubs
  // ==========================================================================
  always @(posedge clk) begin
    pbuf_ready <= ($urandom_range(99) < ready_percent);
    disp_ready <= ($urandom_range(99) < ready_percent);
    evq_ready  <= ($urandom_range(99) < ready_percent);
    if ($test$plusargs("trace") && dut.dp_valid && int'(dut.dp_flow) == trace_flow)
      $display("%0d dp flow pkt %0d divert %0d live %0d c0 %0d op %0d touch %0d hazard %0d",
               cycle, dut.dp_pkt[10:0], dut.dp_divert, dut.dispatch, dut.dp_c0_valid,
               dut.dp_c0_op, dut.dp_park_touch, dut.hazard);
    if (rst_n && pbuf_valid && pbuf_ready) begin
      observe_pbuf();
    end
    if (rst_n && disp_valid && disp_ready) begin
      observe_range(disp_rng);
      act_take_range(disp_rng);
      verdict_take_range(disp_rng);
      if (!gen_queued[disp_rng[EL_RNG_GEN_LSB+:EL_GEN_W]]) begin
        $display("ERROR: range of slot %0d handed over while gen_queued is %b",
                 disp_rng[EL_RNG_GEN_LSB+:EL_GEN_W], gen_queued);
        errors++;
      end
    end
    if (rst_n && evq_valid && evq_ready) begin
      observe_event(evq_event);
    end
    if (rst_n) begin
      for (int c = 0; c < 7; c++) if (cnt_inc[c]) counts_seen[c]++;
      if (gen_inc_valid) gen_live[gen_inc_gen]++;
      if (gen_dec_valid) gen_live[gen_dec_gen]--;
    end
  end

  // ==========================================================================
  // Drop-record stub
  // ==========================================================================
  // For act_flow, every range with bytes is scanned and dropped: a drop
  // record with the range's epoch and first sequence number reaches the
  // store act_delay cycles after el_disp took the range, and is applied by
  // el_fcache's rules (epoch compare, earliest mark kept). The model takes
  // the mark as the specification requires, whatever the store did.
  typedef struct {
    int due;
    int flow;
    bit dir;
    logic [7:0] epoch;
    logic [31:0] seq;
  } drop_record_t;
  int act_flow = -1;
  int act_delay = 8;
  int act_applied = 0;
  int act_discarded = 0;
  drop_record_t act_pending[$];

  function automatic void act_take_range(logic [EL_RNG_W-1:0] r);
    drop_record_t d;
    if (int'(r[EL_RNG_FLOW_LSB+:EL_FLOW_W]) != act_flow) return;
    if (r[EL_RNG_LEN_LSB+:EL_LEN_W] == '0) return;
    d.due = cycle + act_delay;
    d.flow = act_flow;
    d.dir = r[EL_RNG_DIR_LSB];
    d.epoch = 8'(r[EL_RNG_EPOCH_LSB+:EL_EPOCH_W]);
    d.seq = r[EL_RNG_SEQ_LSB+:32];
    act_pending.push_back(d);
  endfunction

  function automatic void act_apply(drop_record_t d);
    logic [EL_CTX_MASK_W-1:0] mask;
    logic [EL_CTX_W-1:0] data;
    logic [31:0] stored_seq;
    int seq_lsb;
    int rule_bit;
    bit marked;
    mark_drop(d.flow, d.dir, d.seq);
    if (ctx_store[d.flow][EL_CTX_EPOCH_LSB+:8] != d.epoch) begin
      act_discarded++;
      return;
    end
    act_applied++;
    seq_lsb = d.dir ? EL_CTX_DROPSEQ1_LSB : EL_CTX_DROPSEQ0_LSB;
    rule_bit = d.dir ? EL_TCP_CTXA_DROPV1 : EL_TCP_CTXA_DROPV0;
    stored_seq = ctx_store[d.flow][seq_lsb+:32];
    marked = ctx_store[d.flow][EL_CTX_ACT_LSB+rule_bit] ||
        ctx_store[d.flow][(d.dir ? EL_CTX_TCP1_LSB : EL_CTX_TCP0_LSB)+EL_TCPS_DROPV];
    mask = '0;
    data = ctx_store[d.flow];
    mask[EL_CTX_ACT_LSB/8] = 1'b1;
    data[EL_CTX_ACT_LSB+rule_bit] = 1'b1;
    if (!marked || after(stored_seq, d.seq)) begin
      for (int b = 0; b < 4; b++) mask[seq_lsb/8+b] = 1'b1;
      data[seq_lsb+:32] = d.seq;
    end
    store_write(d.flow, mask, data);
  endfunction

  // One drop record a cycle, shown on el_act's context port as it lands
  always @(posedge clk) begin
    act_ctx_valid <= 1'b0;
    if (rst_n && act_pending.size() != 0 && act_pending[0].due <= cycle) begin
      drop_record_t d;
      logic [EL_CTX_W-1:0] data;
      d = act_pending.pop_front();
      act_apply(d);
      data = '0;
      data[EL_CTX_ACT_LSB+(d.dir ? EL_TCP_CTXA_DROPV1 : EL_TCP_CTXA_DROPV0)] = 1'b1;
      data[(d.dir ? EL_CTX_DROPSEQ1_LSB : EL_CTX_DROPSEQ0_LSB)+:32] = d.seq;
      act_ctx_valid <= 1'b1;
      act_ctx_flow  <= EL_FLOW_W'(d.flow);
      act_ctx_epoch <= d.epoch;
      act_ctx_data  <= data;
    end
  end

  // ==========================================================================
  // Verdict stub
  // ==========================================================================
  // Every frame enqueued without a verdict gets one from el_act once its
  // last range has been taken, after its drop record for act_flow. The model
  // keeps the frames of each flow still without one, for the records that
  // wait for verdicts.
  typedef struct {
    int due;
    int pkt;
  } verdict_t;
  verdict_t verdict_pending[$];
  int verdict_delay = 0;
  bit model_open[FLOWS][int];
  int verdict_cycle[int];
  int range_cycle[int];

  function automatic void verdict_take_range(logic [EL_RNG_W-1:0] r);
    verdict_t v;
    int flow;
    flow = int'(r[EL_RNG_FLOW_LSB+:EL_FLOW_W]);
    range_cycle[int'(r[EL_RNG_PKT_LSB+:EL_PKT_ID_W])] = cycle;
    if (!r[EL_RNG_LAST_LSB]) return;
    v.pkt = int'(r[EL_RNG_PKT_LSB+:EL_PKT_ID_W]);
    v.due = cycle + ((flow == act_flow) ? act_delay + 2 :
                     (verdict_delay != 0) ? verdict_delay : $urandom_range(2, 24));
    verdict_pending.push_back(v);
    verdict_pending.sort(x) with (x.due);
  endfunction

  always @(posedge clk) begin
    act_verdict_valid <= 1'b0;
    if (rst_n && verdict_pending.size() != 0 && verdict_pending[0].due <= cycle) begin
      verdict_t v;
      v = verdict_pending.pop_front();
      act_verdict_valid <= 1'b1;
      act_verdict_pkt   <= EL_PKT_ID_W'(v.pkt);
      verdict_cycle[v.pkt] = cycle;
      if (frames.exists(v.pkt)) model_verdict(frames[v.pkt].flow, v.pkt);
    end
  end

  // cnt_inc bits, then HOLD_REFUSED and EVASION as el_pbuf settles them
  int counts_seen[9];
  int places_seen;
  int counts_expected[9];
  int gen_live[2];
  int gen_expected[2];

  // ==========================================================================
  // Observed and expected outputs, per flow
  // ==========================================================================
  // Per flow and direction: a refused hold may be applied ahead of parked packets of the flow.
  string seen_pbuf[2*FLOWS][$];
  string want_pbuf[2*FLOWS][$];
  string seen_rng[FLOWS][$];
  string want_rng[FLOWS][$];
  string seen_rsm[FLOWS][$];
  string want_rsm[FLOWS][$];
  string seen_op[FLOWS][$];
  string want_op[FLOWS][$];
  string seen_ev[FLOWS][$];
  string want_ev[FLOWS][$];
  // Refused holds are applied on arrival, ahead of packets waiting for their flow's release.
  string seen_refused[$];
  string want_refused[$];
  string untracked_pbuf[$];
  string untracked_want[$];
  int pending_last[int];

  function automatic void observe_pbuf();
    int id;
    string s;
    logic [EL_VERDICT_W-1:0] verdict;
    id = int'(pbuf_pkt);
    // el_pbuf settles the code of a frame that no block went ahead of
    verdict = pbuf_verdict;
    if (pbuf_tracked && pbuf_vd_valid && pbuf_verdict == EL_VERDICT_FWD) begin
      if (pbuf_retx == EL_RETX_OOW) counts_seen[1]++;
      if (pbuf_retx inside {EL_RETX_FULL, EL_RETX_COUNT, EL_RETX_DROP}) counts_seen[0]++;
      if (pbuf_retx inside {EL_RETX_OOW, EL_RETX_DROP, EL_RETX_CONFLICT})
        verdict = EL_VERDICT_DROP;
    end
    s = $sformatf("pkt %0d tracked %0d vd %0d verdict %0d", id, pbuf_tracked, pbuf_vd_valid,
                  pbuf_vd_valid ? verdict : 2'd0);
    // The place of a held frame: its pin has passed to el_rsm
    if (pbuf_tracked && pbuf_vd_valid && pbuf_verdict == EL_VERDICT_FREE) begin
      if (!frames.exists(id) || pbuf_evasion || pbuf_retx != EL_RETX_NONE) begin
        $display("ERROR: place of packet %0d not a live frame, or marked", id);
        errors++;
      end else begin
        places_seen++;
        seen_pbuf[2 * int'(pbuf_flow) + int'(frames[id].dir)].push_back(s);
      end
      return;
    end
    // A refusal answers the place, and el_pbuf settles its counts
    if (!pbuf_tracked && pbuf_vd_valid && pbuf_verdict == EL_VERDICT_FREE) begin
      if (pbuf_retx == EL_RETX_REFUSED) counts_seen[7]++;
      if (pbuf_evasion) counts_seen[8]++;
    end else if (pbuf_tracked && pbuf_evasion) begin
      counts_seen[8]++;
    end else if (pbuf_evasion) begin
      $display("ERROR: untracked packet %0d marked as a conflict", id);
      errors++;
    end
    if (!frames.exists(id) || frames[id].state != 0) begin
      $display("ERROR: %s", $sformatf("pbuf record for a frame that is not live: %0d state %0d",
                                      id, frames.exists(id) ? frames[id].state : -1));
      errors++;
    end else begin
      frames[id].state = 2;
      if (pbuf_dir != 1'(frames[id].dir)) begin
        $display("ERROR: pbuf record of packet %0d in direction %0d, sent in %0d", id, pbuf_dir,
                 frames[id].dir);
        errors++;
      end
    end
    // A code rides only on a frame that flow tracking forwards or scans, or
    // on the refusal of a held frame
    if (pbuf_retx != EL_RETX_NONE && pbuf_vd_valid && pbuf_verdict != EL_VERDICT_FWD &&
        !(!pbuf_tracked && pbuf_verdict == EL_VERDICT_FREE &&
          (pbuf_retx == EL_RETX_REFUSED || pbuf_retx == EL_RETX_CONFLICT))) begin
      $display("ERROR: packet %0d marked as a retransmission with verdict %0d", id, pbuf_verdict);
      errors++;
    end
    if (frames[id].ptype == EL_PTYPE_HOLD_NAK) begin
      seen_refused.push_back(s);
      pins[int'(pbuf_flow)]--;
    end else if (pbuf_tracked) begin
      seen_pbuf[2 * int'(pbuf_flow) + int'(frames[id].dir)].push_back(s);
      pins[int'(pbuf_flow)]--;
      if (!pbuf_vd_valid) pending_last[id] = pending_last.exists(id) ? pending_last[id] + 1 : 1;
    end else begin
      untracked_pbuf.push_back(s);
    end
  endfunction

  // scanned bytes, in stream order per direction
  logic [31:0] scan_next[FLOWS][2];
  bit scan_started[FLOWS][2];
  bit evasion_seen[FLOWS];

  function automatic void observe_range(logic [EL_RNG_W-1:0] r);
    int id, flow, len, off;
    bit dir, restart, last;
    logic [31:0] soff, first_seq;
    id = int'(r[EL_RNG_PKT_LSB+:EL_PKT_ID_W]);
    flow = int'(r[EL_RNG_FLOW_LSB+:EL_FLOW_W]);
    dir = r[EL_RNG_DIR_LSB];
    off = int'(r[EL_RNG_OFF_LSB+:EL_OFF_W]);
    len = int'(r[EL_RNG_LEN_LSB+:EL_LEN_W]);
    soff = r[EL_RNG_SOFF_LSB+:32];
    restart = r[EL_RNG_RESTART_LSB];
    last = r[EL_RNG_LAST_LSB];
    seen_rng[flow].push_back($sformatf("pkt %0d off %0d len %0d soff %0d restart %0d last %0d start %0d",
                                       id, off, len, soff, restart, last, r[EL_RNG_START_LSB]));
    if (r[EL_RNG_SLOT_LSB+:EL_SLOT_W] != EL_SLOT_W'(flow + 100)) begin
      $display("ERROR: %s", $sformatf("range slot wrong for flow %0d", flow));
      errors++;
    end
    if (!frames.exists(id) || frames[id].flow != flow || frames[id].dir != dir) begin
      $display("ERROR: %s", $sformatf("range for an unknown frame %0d", id));
      errors++;
      return;
    end
    if (off < POFF || off + len > POFF + frames[id].plen) begin
      $display("ERROR: %s", $sformatf("range outside the payload of frame %0d: off %0d len %0d plen %0d seq %0d ptype %0d", id, off, len, frames[id].plen, frames[id].seq, frames[id].ptype));
      errors++;
    end
    if (frames[id].version != 0 && !evasion_seen[flow] && len != 0) begin
      $display("ERROR: %s", $sformatf("bytes of a conflicting segment scanned, frame %0d", id));
      errors++;
    end
    // continuity of the scanned stream, stepping over spans lost to block errors
    if (!frames[id].udp && len != 0) begin
      first_seq = frames[id].seq + 32'(frames[id].flags[EL_TCPF_SYN]) + 32'(off - POFF);
      for (int k = 0; k < lost_start[flow][dir].size(); k++) begin
        if (scan_started[flow][dir] && lost_start[flow][dir][k] == scan_next[flow][dir]) begin
          scan_next[flow][dir] = lost_end[flow][dir][k];
          lost_start[flow][dir].delete(k);
          lost_end[flow][dir].delete(k);
          k = -1;
        end
      end
      if (scan_started[flow][dir] && !restart && first_seq != scan_next[flow][dir]) begin
        $display("ERROR: %s", $sformatf("scan gap or overlap flow %0d dir %0d: got %0d want %0d", flow, dir, first_seq,
               scan_next[flow][dir]));
        errors++;
      end
      if (scan_started[flow][dir] && restart) begin
        logic [31:0] ahead;
        ahead = first_seq - scan_next[flow][dir];
        if (ahead[31]) begin
          $display("ERROR: %s", $sformatf("restart went back in the stream flow %0d", flow));
          errors++;
        end
      end
      scan_started[flow][dir] = 1;
      scan_next[flow][dir] = first_seq + 32'(len);
    end
    if (last) begin
      pending_last[id] = pending_last.exists(id) ? pending_last[id] - 1 : -1;
    end
  endfunction

  function automatic void observe_rsm(int flow, logic [EL_RSOP_W-1:0] op,
                                      logic [EL_PKT_W-1:0] p, logic [31:0] seq);
    string s;
    s = $sformatf("op %0d dir %0d seq %0d cmp %0d", op, p[EL_PKT_DIR_LSB],
                  (op == EL_RSOP_FREE) ? 32'd0 : seq, p[EL_PKT_AUX_LSB+EL_TCP_AUX_COMPARE]);
    seen_rsm[flow].push_back(s);
    if ($test$plusargs("trace")) $display("%0d rsm flow %0d %s pkt %0d", cycle, flow, s, p[EL_PKT_ID_LSB+:EL_PKT_ID_W]);
  endfunction

  function automatic void observe_op(int flow, logic [EL_FCOP_W-1:0] op);
    seen_op[flow].push_back($sformatf("op %0d", op));
  endfunction

  function automatic void observe_event(logic [EL_EVENT_W-1:0] ev);
    int flow;
    flow = int'(ev[EL_EV_SLOT_LSB+:32]) - 100;
    if (flow < 0 || flow >= FLOWS) begin
      $display("ERROR: %s", $sformatf("event with a bad slot"));
      errors++;
      return;
    end
    seen_ev[flow].push_back($sformatf("type %0d dir %0d dropped %0d offset %0d",
                                      ev[EL_EV_TYPE_LSB+:8], ev[EL_EV_FLAGS_LSB+EL_EVF_DIR],
                                      ev[EL_EV_FLAGS_LSB+EL_EVF_DROPPED],
                                      ev[EL_EV_OFFSET_LSB+:32]));
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  typedef struct packed {
    bit valid;
    bit udp;
    bit evasion;
    bit closing;
    bit [1:0] restart;
    logic [1:0][31:0] next;
    logic [1:0][31:0] base;
    logic [1:0][31:0] low;
    logic [1:0][31:0] drop;
    bit [1:0] fin;
    bit [1:0] dropv;
    bit [1:0] seen;
    logic [1:0][31:0] count;
    int gen;
    int epoch;
    logic [31:0] seen_time;
    int park;
    bit tail;
    int tail_pkt;
    bit blocked;
  } model_t;

  model_t m[FLOWS];
  // record waiting for the verdicts of the frames ahead, per flow
  bit model_waited = 0;
  int wait_id[FLOWS];
  logic [EL_PKT_W-1:0] wait_rec[FLOWS];
  bit wait_open[FLOWS][int];
  int waits_started = 0;
  entry_t deferred[FLOWS][$];
  logic [EL_PKT_W-1:0] deferred_rec[FLOWS][$];

  function automatic bit after(logic [31:0] a, logic [31:0] b);
    logic [31:0] d;
    d = a - b;
    return (d != 0) && !d[31];
  endfunction

  function automatic void want_pb(int flow, int id, bit tracked, bit vd, int verdict);
    string s;
    if (model_lost) return;
    s = $sformatf("pkt %0d tracked %0d vd %0d verdict %0d", id, tracked, vd, vd ? verdict : 0);
    if (tracked && !vd) model_open[flow][id] = 1;
    if (frames[id].ptype == EL_PTYPE_HOLD_NAK) want_refused.push_back(s);
    else if (tracked) want_pbuf[2 * flow + int'(frames[id].dir)].push_back(s);
    else untracked_want.push_back(s);
  endfunction

  function automatic void want_range(int flow, int id, logic [31:0] first, logic [31:0] stop,
                                     bit restart, bit last, bit start = 0);
    frame_t f;
    logic [31:0] soff;
    int off;
    if (model_lost) return;
    f = frames[id];
    off = POFF + int'(first - (f.seq + 32'(f.flags[EL_TCPF_SYN])));
    soff = f.udp ? 32'd0 : first - m[flow].base[f.dir];
    want_rng[flow].push_back($sformatf("pkt %0d off %0d len %0d soff %0d restart %0d last %0d start %0d",
                                       id, f.udp ? POFF : off, int'(stop - first), soff,
                                       restart, last, start));
  endfunction

  function automatic void want_cmd(int flow, logic [EL_RSOP_W-1:0] op, bit dir, logic [31:0] seq, bit cmp);
    want_rsm[flow].push_back($sformatf("op %0d dir %0d seq %0d cmp %0d", op, dir,
                                       (op == EL_RSOP_FREE) ? 32'd0 : seq, cmp));
  endfunction

  function automatic void want_fcop(int flow, logic [EL_FCOP_W-1:0] op);
    want_op[flow].push_back($sformatf("op %0d", op));
    if ($test$plusargs("trace") && flow == trace_flow) $display("%0d want op %0d item %0d", cycle, op, want_op[flow].size() - 1);
  endfunction

  function automatic void want_event(int flow, logic [7:0] kind, bit dir, bit dropped, logic [31:0] off);
    want_ev[flow].push_back($sformatf("type %0d dir %0d dropped %0d offset %0d", kind, dir,
                                      dropped, off));
  endfunction

  function automatic void model_close(int flow, bit dir, bit aged = 0);
    m[flow].closing = 1;
    want_fcop(flow, aged ? EL_FCOP_AGE : EL_FCOP_CLOSE);
    if (m[flow].count[dir] != 0) want_cmd(flow, EL_RSOP_FREE, dir, 0, 0);
    if (m[flow].count[!dir] != 0) want_cmd(flow, EL_RSOP_FREE, !dir, 0, 0);
    m[flow].count[0] = 0;
    m[flow].count[1] = 0;
    if (!aged) want_event(flow, EL_EVT_FLOW_END, dir, 0, 0);
    gen_expected[m[flow].gen]--;
  endfunction

  function automatic void mark_drop(int flow, bit dir, logic [31:0] seq);
    if (!m[flow].dropv[dir]) begin
      m[flow].dropv[dir] = 1;
      m[flow].drop[dir] = seq;
    end
  endfunction

  // A context that el_ftbl answered for a flow whose state it lost: the
  // flow's generation is released and its segment list freed when the table
  // kept its held bit. A timeout or aged load closes the flow as aging does,
  // and a frame starts a new flow.
  bit model_ctx_lost = 0;
  bit model_ctx_list = 0;
  int model_ctx_gen = 0;

  function automatic bit model_lost_context(int flow, logic [2:0] ptype);
    if (!model_ctx_lost) return 0;
    if (model_ctx_list) begin
      want_cmd(flow, EL_RSOP_FREE, 0, 0, 0);
      want_cmd(flow, EL_RSOP_FREE, 1, 0, 0);
    end
    gen_expected[model_ctx_gen]--;
    m[flow] = '0;
    if (ptype == EL_PTYPE_PKT) return 0;
    m[flow].valid = 1;
    m[flow].closing = 1;
    m[flow].gen = model_ctx_gen;
    want_fcop(flow, EL_FCOP_AGE);
    want_fcop(flow, EL_FCOP_UNPIN);
    return 1;
  endfunction

  // A lost record enqueues no frame, scans nothing, applies no FIN and
  // returns its pin after any close it makes and before its park ends.
  bit model_lost = 0;
  bit lost_unpin_pending = 0;

  function automatic void lost_unpin(int flow);
    if (!lost_unpin_pending) return;
    lost_unpin_pending = 0;
    want_fcop(flow, EL_FCOP_UNPIN);
  endfunction

  // One record in the order the unit applies it
  function automatic void model_record(int flow, int id, logic [EL_PKT_W-1:0] rec,
                                       logic [EL_LKS_W-1:0] status, bit from_side);
    bit saved;
    bit lost;
    lost = status == EL_LKS_HIT && rec[EL_PKT_PTYPE_LSB+:EL_PTYPE_W] == EL_PTYPE_REINJECT &&
        rec[EL_PKT_AUX_LSB+EL_TCP_AUX_LOST] && !rec[EL_PKT_AUX_LSB+EL_TCP_AUX_ORIGIN];
    saved = model_lost;
    model_lost = lost;
    if (lost) lost_unpin_pending = 1;
    model_body(flow, id, rec, status, from_side);
    if (lost) lost_unpin(flow);
    model_lost = saved;
  endfunction

  function automatic void model_body(int flow, int id, logic [EL_PKT_W-1:0] rec,
                                     logic [EL_LKS_W-1:0] status, bit from_side);
    logic [2:0] ptype;
    bit dir, syn, fin, rst, udp, last, origin, conflict, syn_restart, conflict_drop, syn_stray;
    logic [31:0] seq, ds, dend, fe, aux_low;
    int plen, aux_count;
    model_t s;
    ptype = rec[EL_PKT_PTYPE_LSB+:EL_PTYPE_W];
    dir = rec[EL_PKT_DIR_LSB];
    udp = rec[EL_PKT_UDP_LSB];
    syn = rec[EL_PKT_FLAGS_LSB+EL_TCPF_SYN];
    fin = rec[EL_PKT_FLAGS_LSB+EL_TCPF_FIN];
    rst = rec[EL_PKT_FLAGS_LSB+EL_TCPF_RST];
    seq = rec[EL_PKT_SEQ_LSB+:32];
    plen = int'(rec[EL_PKT_PLEN_LSB+:EL_LEN_W]);
    // a SYN-ACK with a new ISN on an open flow whose other side is known starts nothing
    syn_stray = rec[EL_PKT_FLAGS_LSB+EL_TCPF_ACK] && m[flow].seen[!dir] && !m[flow].closing;
    ds = seq + 32'(syn);
    dend = ds + 32'(plen);
    fe = dend + 32'(fin);
    aux_low = rec[EL_PKT_AUX_LSB+EL_AUX_LOWSEQ_LSB+:32];
    aux_count = int'(rec[EL_PKT_AUX_LSB+EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W]);
    last = (ptype == EL_PTYPE_REINJECT) && rec[EL_PKT_AUX_LSB+EL_AUX_LAST_LSB];
    origin = (ptype == EL_PTYPE_REINJECT) && rec[EL_PKT_AUX_LSB+EL_TCP_AUX_ORIGIN];
    conflict = rec[EL_PKT_AUX_LSB+EL_TCP_AUX_CONFLICT];
    // a conflict with a held FIN is dropped under either EVASION_FWD value
    conflict_drop = conflict && (!cfg_evasion_fwd || rec[EL_PKT_AUX_LSB+EL_TCP_AUX_FIN_CONFLICT]);

    if (status == EL_LKS_FULL && id >= 0 && lookup_error.exists(id)) begin
      // a lookup error drops the frame under either policy and counts nothing here
      want_pb(flow, id, 0, 1, 1);
      return;
    end
    if (status == EL_LKS_FULL) begin
      if (id >= 0) want_pb(flow, id, 0, 1, cfg_table_full_drop ? 1 : 0);
      if (id >= 0 && cfg_table_full_drop) counts_expected[6]++;
      return;
    end
    if (status == EL_LKS_ABSENT) begin
      if (id >= 0) want_pb(flow, id, 0, 1, (cfg_untracked == 2) ? 1 : 0);
      if (id >= 0) counts_expected[2]++;
      return;
    end
    if ((ptype == EL_PTYPE_PKT || ptype == EL_PTYPE_HOLD_TMO || ptype == EL_PTYPE_IDLE_TMO) &&
        m[flow].park != 0 && !from_side) begin
      deferred[flow].push_back('{flow, id, rec, 0, 0});
      return;
    end
    if (model_lost_context(flow, ptype)) return;
    s = m[flow];

    if (ptype == EL_PTYPE_HOLD_TMO) begin
      if (s.valid && !s.closing && s.count[dir] != 0 && s.low[dir] == aux_low) begin
        want_event(flow, EL_EVT_HOLD_TMO, dir, cfg_hold_drop, s.next[dir]);
        counts_expected[3]++;
        if (cfg_hold_drop) begin
          want_cmd(flow, EL_RSOP_FREE, dir, 0, 0);
          m[flow].count[dir] = 0;
          mark_drop(flow, dir, s.low[dir]);
          want_fcop(flow, EL_FCOP_UNPIN);
        end else begin
          want_cmd(flow, EL_RSOP_SKIP, dir, s.next[dir], 0);
          mark_drop(flow, dir, s.next[dir]);
          m[flow].restart[dir] = 1;
          if (m[flow].park == 0) want_fcop(flow, EL_FCOP_PARK);
          want_fcop(flow, EL_FCOP_UNPIN);
          m[flow].park = 1;
          m[flow].tail = 0;
        end
      end else begin
        want_fcop(flow, EL_FCOP_UNPIN);
      end
      return;
    end

    if (ptype == EL_PTYPE_IDLE_TMO) begin
      logic [31:0] age;
      age = now - s.seen_time;
      if (s.valid && !s.closing && !after(cfg_idle_timeout, age) && !age[31]) begin
        model_close(flow, dir, 1);
        want_fcop(flow, EL_FCOP_UNPIN);
      end else begin
        want_fcop(flow, EL_FCOP_UNPIN);
      end
      return;
    end

    if (ptype == EL_PTYPE_HOLD_NAK && rec[EL_PKT_AUX_LSB+EL_TCP_AUX_KEPT]) begin
      // kept under EVASION_FWD: the held count stands, and el_pbuf counts
      // EVASION at the release
      m[flow].evasion = 1;
      evasion_seen[flow] = 1;
      want_event(flow, EL_EVT_EVASION, dir, 0, seq);
      want_fcop(flow, EL_FCOP_UNPIN);
      return;
    end

    if (ptype == EL_PTYPE_HOLD_NAK) begin
      if (rec[EL_PKT_AUX_LSB+EL_TCP_AUX_REFUSED]) counts_expected[7]++;
      if (m[flow].count[dir] != 0) m[flow].count[dir] = m[flow].count[dir] - 1;
      // a summary that misses queued holds keeps the refused segment as lowest
      if (seq == s.low[dir] && aux_count == m[flow].count[dir]) m[flow].low[dir] = aux_low;
      if (conflict) begin
        m[flow].evasion = 1;
        evasion_seen[flow] = 1;
        want_event(flow, EL_EVT_EVASION, dir, conflict_drop, seq);
        counts_expected[8]++;
        // a future segment never leaves ahead of its gap
        want_pb(flow, id, 0, 1, 3);
        if (conflict_drop) mark_drop(flow, dir, seq);
      end else begin
        want_pb(flow, id, 0, 1, 3);
      end
      return;
    end

    // every frame of the flow refreshes its last-seen time
    if (ptype == EL_PTYPE_PKT) m[flow].seen_time = now;

    // a SYN that starts a new connection leaves the blocked one behind
    syn_restart = (ptype == EL_PTYPE_PKT) && !udp && syn && !rst && s.valid &&
        (status != EL_LKS_NEW) && s.seen[dir] && (ds != s.base[dir]) && !syn_stray;
    // a released segment is scanned in order and left to el_pbuf to drop
    if (s.blocked && !s.closing && !syn_restart && !(ptype == EL_PTYPE_REINJECT && !origin)) begin
      want_pb(flow, id, 1, 1, 1);
      counts_expected[5]++;
      if (!udp && plen != 0) mark_drop(flow, dir, ds);
      if (origin) end_park(flow);
      // a blocked flow still ends on RST or FINs
      if (ptype == EL_PTYPE_PKT && !udp) begin
        logic [31:0] rel;
        rel = seq - s.next[dir];
        if (rst && !syn && (!s.seen[dir] || (!rel[31] && rel <= WINDOW))) begin
          model_close(flow, dir);
        end else if (fin) begin
          m[flow].fin[dir] = 1;
          if (m[flow].fin[!dir]) model_close(flow, dir);
        end
      end
      return;
    end

    if (udp) begin
      if (!s.valid || status == EL_LKS_NEW) begin
        m[flow] = '0;
        m[flow].valid = 1;
        m[flow].udp = 1;
        m[flow].gen = int'(cur_gen);
        m[flow].seen_time = now;
        gen_expected[cur_gen]++;
      end
      if (plen == 0) want_pb(flow, id, 1, 1, 0);
      else begin
        want_pb(flow, id, 1, 0, 0);
        want_range(flow, id, ds, dend, 1, 1);
      end
      return;
    end

    if (origin) begin
      if (conflict) begin
        m[flow].evasion = 1;
        evasion_seen[flow] = 1;
        want_event(flow, EL_EVT_EVASION, dir, conflict_drop, seq);
        counts_expected[8]++;
      end
      if (!conflict && rec[EL_PKT_AUX_LSB+EL_TCP_AUX_FAILED]) begin
        // held bytes unreadable: dropped as an error, no drop mark
        want_pb(flow, id, 1, 1, 1);
        end_park(flow);
      end else if (conflict_drop) begin
        want_pb(flow, id, 1, 1, 1);
        mark_drop(flow, dir, s.next[dir]);
        end_park(flow);
      end else if (s.count[dir] == 0 || !after(fe, s.low[dir])) begin
        // the held segment it ran into was refused meanwhile: in order as a whole
        if (s.next[dir] == dend) want_pb(flow, id, 1, 1, 0);
        else begin
          want_pb(flow, id, 1, 0, 0);
          want_range(flow, id, s.next[dir], dend, s.restart[dir], 1);
          m[flow].restart[dir] = 0;
        end
        m[flow].next[dir] = fe;
        if (m[flow].dropv[dir] && ((fe - m[flow].drop[dir]) >> 30) == 1) m[flow].dropv[dir] = 0;
        if (fin) begin
          m[flow].fin[dir] = 1;
          if (m[flow].fin[!dir]) begin
            model_close(flow, dir);
            end_park(flow);
            return;
          end
        end
        if (s.count[dir] != 0 && fe == s.low[dir]) want_cmd(flow, EL_RSOP_RELEASE, dir, s.low[dir], 0);
        else end_park(flow);
      end else begin
        want_pb(flow, id, 1, 0, 1);
        want_range(flow, id, s.next[dir], s.low[dir], s.restart[dir], 0);
        m[flow].restart[dir] = 0;
        m[flow].next[dir] = s.low[dir];
        want_cmd(flow, EL_RSOP_RELEASE, dir, s.low[dir], 0);
        m[flow].tail = 1;
        m[flow].tail_pkt = id;
      end
      return;
    end

    // TCP segments
    if (s.closing && !syn) begin
      want_pb(flow, id, 1, 1, (cfg_untracked == 2) ? 1 : 0);
      if (!model_lost) counts_expected[2]++;
      return;
    end
    // A RST at or ahead of N ends the flow after its in-order bytes are
    // scanned; one before N of a known direction is tracked like data.
    if (rst && !syn && (!s.seen[dir] || !s.valid || status == EL_LKS_NEW ||
                        !after(s.next[dir], seq))) begin
      logic [31:0] rel;
      bit unseen;
      rel = seq - s.next[dir];
      unseen = !s.seen[dir] || !s.valid || status == EL_LKS_NEW;
      if (unseen || rel <= WINDOW) begin
        if (!unseen && rel == 0 && plen != 0) begin
          want_pb(flow, id, 1, 0, 0);
          want_range(flow, id, s.next[dir], dend, s.restart[dir], 1);
          m[flow].restart[dir] = 0;
          m[flow].next[dir] = fe;
        end else begin
          want_pb(flow, id, 1, 1, 0);
        end
        if (s.valid && status != EL_LKS_NEW) model_close(flow, dir);
      end else begin
        want_pb(flow, id, 1, 1, 1);
        counts_expected[1]++;
      end
      return;
    end
    if (syn && ptype == EL_PTYPE_PKT && ds != s.base[dir] && syn_stray && s.valid &&
        status != EL_LKS_NEW && s.seen[dir]) begin
      if (plen == 0 && !fin) begin
        want_pb(flow, id, 1, 1, 0);
      end else begin
        want_pb(flow, id, 1, 1, 1);
        counts_expected[1]++;
      end
      return;
    end
    if (!s.valid || status == EL_LKS_NEW || !s.seen[dir] ||
        (syn && ptype == EL_PTYPE_PKT && ds != s.base[dir])) begin
      if (!s.valid || status == EL_LKS_NEW) begin
        m[flow] = '0;
        m[flow].valid = 1;
        m[flow].gen = int'(cur_gen);
        m[flow].seen_time = now;
        gen_expected[cur_gen]++;
      end else if (s.seen[dir]) begin
        if (s.count[dir] != 0) want_cmd(flow, EL_RSOP_FREE, dir, 0, 0);
        if (s.count[!dir] != 0) want_cmd(flow, EL_RSOP_FREE, !dir, 0, 0);
        if (s.closing) begin
          want_fcop(flow, EL_FCOP_REOPEN);
          gen_expected[cur_gen]++;
        end else if (s.gen != int'(cur_gen)) begin
          gen_expected[s.gen]--;
          gen_expected[cur_gen]++;
        end
        m[flow] = '0;
        m[flow].valid = 1;
        m[flow].gen = int'(cur_gen);
        m[flow].epoch = s.epoch + 1;
        m[flow].seen_time = now;
      end
      m[flow].seen[dir] = 1;
      m[flow].next[dir] = fe;
      m[flow].base[dir] = ds;
      m[flow].count[dir] = 0;
      m[flow].dropv[dir] = 0;
      m[flow].fin[dir] = 0;
      m[flow].restart[dir] = 1;
      if (s.blocked && !s.closing && syn_restart) begin
        // dropped like every frame of the blocked connection, payload unscanned
        want_pb(flow, id, 1, 1, 1);
        counts_expected[5]++;
        if (dend != ds) mark_drop(flow, dir, ds);
      end else if (dend != ds) begin
        want_pb(flow, id, 1, 0, 0);
        want_range(flow, id, ds, dend, 1, 1,
                   s.valid && status != EL_LKS_NEW && s.seen[dir] && !s.closing);
        m[flow].restart[dir] = 0;
      end else begin
        want_pb(flow, id, 1, 1, 0);
      end
      if (fin) begin
        m[flow].fin[dir] = 1;
        if (m[flow].fin[!dir]) model_close(flow, dir);
      end
      return;
    end
    // no payload and no FIN: a pure ACK or a retransmitted SYN, never RETRANS
    if (plen == 0 && !fin) begin
      want_pb(flow, id, 1, 1, 0);
      if (last) finish_release(flow, dir, s.next[dir], aux_count, aux_low, 0, id);
      return;
    end
    if (!after(fe, s.next[dir])) begin
      if (ptype == EL_PTYPE_REINJECT) want_pb(flow, id, 1, 1, 1);
      else begin
        want_pb(flow, id, 1, 1, (s.dropv[dir] && after(fe, s.drop[dir])) ? 1 : 0);
        counts_expected[0]++;
      end
      if (last) finish_release(flow, dir, s.next[dir], aux_count, aux_low, 0, id);
      return;
    end
    if (!after(seq, s.next[dir]) || ptype == EL_PTYPE_REINJECT) begin
      logic [31:0] first;
      bit restart;
      first = s.next[dir];
      restart = s.restart[dir];
      if (after(seq, s.next[dir])) begin
        mark_drop(flow, dir, s.next[dir]);
        first = ds;
        restart = 1;
        m[flow].restart[dir] = 1;
      end
      if (after(s.next[dir], seq) && s.dropv[dir] && after(s.next[dir], s.drop[dir]) &&
          ptype == EL_PTYPE_PKT) begin
        want_pb(flow, id, 1, 1, 1);
        counts_expected[0]++;
        return;
      end
      // a partial retransmission waits for the verdicts of the frames ahead
      if (after(s.next[dir], seq) && ptype == EL_PTYPE_PKT && !model_waited) begin
        if (m[flow].park == 0) want_fcop(flow, EL_FCOP_PARK);
        m[flow].park = 3;
        wait_id[flow] = id;
        wait_rec[flow] = rec;
        wait_open[flow] = model_open[flow];
        if (wait_open[flow].size() == 0) wait_end(flow);
        return;
      end
      if (ptype == EL_PTYPE_PKT && s.count[dir] != 0 && after(fe, s.low[dir])) begin
        want_cmd(flow, EL_RSOP_RELEASE, dir, s.low[dir], 1);
        if (m[flow].park == 0) want_fcop(flow, EL_FCOP_PARK);
        want_fcop(flow, EL_FCOP_UNPIN);
        m[flow].park = 1;
        m[flow].tail = 0;
        return;
      end
      if (first == dend || model_lost) want_pb(flow, id, 1, 1, 0);
      else begin
        want_pb(flow, id, 1, 0, 0);
        want_range(flow, id, first, dend, restart, 1);
        m[flow].restart[dir] = 0;
      end
      m[flow].next[dir] = fe;
      if (m[flow].dropv[dir] && ((fe - m[flow].drop[dir]) >> 30) == 1) m[flow].dropv[dir] = 0;
      if (last) begin
        finish_release(flow, dir, fe, aux_count, aux_low, fin && !model_lost, id);
        return;
      end
      if (fin && !model_lost) begin
        m[flow].fin[dir] = 1;
        if (m[flow].fin[!dir]) begin
          model_close(flow, dir);
          return;
        end
      end
      if (ptype == EL_PTYPE_PKT && s.count[dir] != 0 && fe == s.low[dir]) begin
        want_cmd(flow, EL_RSOP_RELEASE, dir, s.low[dir], 0);
        if (m[flow].park == 0) want_fcop(flow, EL_FCOP_PARK);
        m[flow].park = 1;
        m[flow].tail = 0;
      end
      return;
    end
    if ((seq - s.next[dir]) <= WINDOW) begin
      // the frame keeps its place in the flow queue while it is held
      want_pb(flow, id, 1, 1, 3);
      want_cmd(flow, EL_RSOP_HOLD, dir, seq, 0);
      if (s.count[dir] == 0 || after(s.low[dir], seq)) m[flow].low[dir] = seq;
      if (s.count[dir] < 15) m[flow].count[dir] = m[flow].count[dir] + 1;
      return;
    end
    want_pb(flow, id, 1, 1, 1);
    counts_expected[1]++;
  endfunction

  // last re-injected segment: summary, tail of the compared segment, more
  function automatic void finish_release(int flow, bit dir, logic [31:0] next_now, int aux_count,
                                         logic [31:0] aux_low, bit fin_here, int id);
    logic [31:0] next_after;
    bit fin_any;
    next_after = next_now;
    fin_any = fin_here;
    m[flow].count[dir] = aux_count;
    m[flow].low[dir] = aux_low;
    if (m[flow].tail) begin
      frame_t f;
      logic [31:0] f_ds, f_dend, f_fe;
      f = frames[m[flow].tail_pkt];
      f_ds = f.seq + 32'(f.flags[EL_TCPF_SYN]);
      f_dend = f_ds + 32'(f.plen);
      f_fe = f_dend + 32'(f.flags[EL_TCPF_FIN]);
      if (aux_count != 0 && after(f_fe, aux_low)) begin
        // A held segment starts before the tail's end, so the tail fills
        // the gap up to it, if any, and the rest waits for the next release.
        if (after(aux_low, next_after)) begin
          want_range(flow, m[flow].tail_pkt, next_after, aux_low, 0, 0);
          next_after = aux_low;
          m[flow].next[dir] = aux_low;
        end
      end else if (after(f_fe, next_after)) begin
        want_range(flow, m[flow].tail_pkt, next_after,
                   after(f_dend, next_after) ? f_dend : next_after, 0, 1);
        next_after = f_fe;
        fin_any = fin_any || f.flags[EL_TCPF_FIN];
        m[flow].next[dir] = f_fe;
        m[flow].tail = 0;
      end else begin
        want_range(flow, m[flow].tail_pkt, f_dend, f_dend, 0, 1);
        m[flow].tail = 0;
      end
    end
    if (fin_any) begin
      m[flow].fin[dir] = 1;
      if (m[flow].fin[!dir]) begin
        model_close(flow, dir);
        end_park(flow);
        return;
      end
    end
    if (aux_count != 0 && !after(aux_low, next_after)) begin
      want_cmd(flow, EL_RSOP_RELEASE, dir, aux_low, 0);
    end else begin
      end_park(flow);
    end
  endfunction

  // deferred records of the flow run first; a new park keeps the flow parked
  function automatic void end_park(int flow);
    lost_unpin(flow);
    m[flow].park = 2;
    m[flow].tail = 0;
    while (deferred[flow].size() != 0 && m[flow].park == 2) begin
      entry_t e;
      e = deferred[flow].pop_front();
      model_record(flow, e.pkt, e.rec, EL_LKS_HIT, 1);
    end
    if (m[flow].park == 2) begin
      m[flow].park = 0;
      want_fcop(flow, EL_FCOP_UNPARK);
    end
  endfunction

  // The waiting record is classified again once the frames ahead of it have
  // their verdicts, and the records deferred behind it follow.

  function automatic void wait_end(int flow);
    waits_started++;
    m[flow].park = 2;
    model_waited = 1;
    model_record(flow, wait_id[flow], wait_rec[flow], EL_LKS_HIT, 1);
    model_waited = 0;
    if (m[flow].park == 2) end_park(flow);
  endfunction

  function automatic void model_verdict(int flow, int id);
    if (flow < 0 || flow >= FLOWS) return;
    if (model_open[flow].exists(id)) model_open[flow].delete(id);
    if (m[flow].park == 3 && wait_open[flow].exists(id)) begin
      wait_open[flow].delete(id);
      if (wait_open[flow].size() == 0) wait_end(flow);
    end
  endfunction

  function automatic void observe_input(delivery_t d);
    if ($test$plusargs("trace")) $display("%0d in flow %0d pkt %0d ptype %0d status %0d seq %0d len %0d aux %h", cycle, d.e.flow, d.e.pkt, d.e.rec[EL_PKT_PTYPE_LSB+:3], d.status, d.e.rec[EL_PKT_SEQ_LSB+:32], d.e.rec[EL_PKT_PLEN_LSB+:12], d.e.rec[EL_PKT_AUX_LSB+:40]);
    model_ctx_lost = d.status == EL_LKS_NEW && d.ctx[EL_CTX_LOST];
    model_ctx_list = d.ctx[EL_CTX_LOST_LIST];
    model_ctx_gen  = int'(d.ctx[EL_CTX_GEN_LSB]);
    model_record(d.e.flow, d.e.pkt, d.e.rec, d.status, 0);
    model_ctx_lost = 0;
  endfunction

  // ==========================================================================
  // Traffic helpers
  // ==========================================================================
  function automatic int send(int flow, bit dir, logic [31:0] seq, int plen, logic [7:0] flags,
                              int version = 0);
    int id;
    id = new_frame(flow, dir, 0, seq, plen, flags, version);
    queue_packet(id);
    return id;
  endfunction

  localparam logic [7:0] F_SYN = 8'h02;
  localparam logic [7:0] F_SYNACK = 8'h12;
  localparam logic [7:0] F_ACK = 8'h10;
  localparam logic [7:0] F_FIN = 8'h11;
  localparam logic [7:0] F_RST = 8'h04;

  task automatic handshake(int flow, logic [31:0] isn0, logic [31:0] isn1);
    void'(send(flow, 0, isn0, 0, F_SYN));
    void'(send(flow, 1, isn1, 0, F_SYNACK));
    void'(send(flow, 0, isn0 + 1, 0, F_ACK));
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if (idle && arrivals.size() == 0 && priority_q.size() == 0 && deliveries.size() == 0 &&
          rsm_deliveries.size() == 0 && !presented && !rsm_presented &&
          writes_on_way.size() == 0 && act_pending.size() == 0 &&
          verdict_pending.size() == 0) quiet++;
      else quiet = 0;
    end
  endtask

  function automatic void set_blocked(int flow);
    ctx_store[flow][EL_CTX_ACT_LSB+EL_CTXA_BLOCKED] = 1'b1;
    m[flow].blocked = 1;
  endfunction

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      $display("ERROR: %s", $sformatf("check failed: %s", what));
      errors++;
    end
  endfunction

  // ==========================================================================
  // Directed sequences
  // ==========================================================================
  function automatic bit forwarded(int id, int flow, bit dir);
    string s;
    s = $sformatf("pkt %0d tracked 1 vd 1 verdict %0d", id, EL_VERDICT_FWD);
    foreach (seen_pbuf[2*flow+int'(dir)][i]) if (seen_pbuf[2*flow+int'(dir)][i] == s) return 1;
    return 0;
  endfunction

  task automatic run_directed();
    int f;
    int retrans_before, syn_again, synack_again;
    logic [7:0] epoch_before;
    logic [31:0] a;
    // handshake and in order, both directions
    f = 0;
    handshake(f, 32'd1000, 32'd5000);
    void'(send(f, 0, 1001, 100, F_ACK));
    void'(send(f, 0, 1101, 200, F_ACK));
    void'(send(f, 1, 5001, 300, F_ACK));
    // full and partial retransmission
    void'(send(f, 0, 1001, 100, F_ACK));
    void'(send(f, 0, 1201, 150, F_ACK));
    // future within and beyond the window, then the gap fill
    void'(send(f, 0, 1501, 100, F_ACK));
    void'(send(f, 0, 1351, 0, F_ACK));
    void'(send(f, 0, 1351 + WINDOW + 10, 100, F_ACK));
    void'(send(f, 0, 1401, 50, F_ACK));
    void'(send(f, 0, 1351, 50, F_ACK));
    void'(send(f, 0, 1601, 64, F_ACK));
    wait_idle();
    expect_true(want_rsm[f].size() != 0, "hold and release commands");

    // sequence wrap across 2^32
    f = 1;
    handshake(f, 32'hFFFF_FF00, 32'h7000_0000);
    a = 32'hFFFF_FF01;
    void'(send(f, 0, a, 200, F_ACK));
    void'(send(f, 0, a + 300, 100, F_ACK));
    void'(send(f, 0, a + 200, 100, F_ACK));
    void'(send(f, 0, a + 100, 150, F_ACK));
    wait_idle();

    // FIN from both sides, then a late ACK on the closing flow
    f = 2;
    handshake(f, 32'd10, 32'd20);
    void'(send(f, 0, 11, 40, F_ACK));
    void'(send(f, 0, 51, 0, F_FIN));
    void'(send(f, 1, 21, 10, F_FIN));
    void'(send(f, 0, 52, 0, F_ACK));
    // SYN reuse on the closing flow
    void'(send(f, 0, 9000, 0, F_SYN));
    void'(send(f, 1, 7000, 0, F_SYNACK));
    void'(send(f, 0, 9001, 30, F_ACK));
    wait_idle();

    // RST in and out of window
    f = 3;
    handshake(f, 32'd100, 32'd200);
    void'(send(f, 0, 101, 10, F_ACK));
    void'(send(f, 1, 201 + 2 * WINDOW, 0, F_RST));
    void'(send(f, 1, 101, 0, F_RST));
    void'(send(f, 1, 201, 0, F_RST));
    wait_idle();

    // SYN reuse on an established flow with held segments
    f = 4;
    handshake(f, 32'd300, 32'd400);
    void'(send(f, 0, 301, 10, F_ACK));
    void'(send(f, 0, 331, 10, F_ACK));
    // a SYN retransmitted after data changes nothing
    wait_idle();
    epoch_before = ctx_store[f][EL_CTX_EPOCH_LSB+:8];
    syn_again = send(f, 0, 300, 0, F_SYN);
    wait_idle();
    expect_true(forwarded(syn_again, f, 0) && ctx_next(f, 0) == 32'd311 && ctx_held(f, 0) == 1 &&
                ctx_store[f][EL_CTX_EPOCH_LSB+:8] == epoch_before,
                "SYN retransmitted after data keeps the connection");
    void'(send(f, 0, 3000, 0, F_SYN));
    void'(send(f, 0, 3001, 20, F_ACK));
    wait_idle();
    // a SYN whose new ISN lands on N starts a new connection
    epoch_before = ctx_store[f][EL_CTX_EPOCH_LSB+:8];
    void'(send(f, 0, 3020, 0, F_SYN));
    wait_idle();
    expect_true(ctx_store[f][EL_CTX_EPOCH_LSB+:8] == epoch_before + 8'd1 &&
                ctx_store[f][EL_CTX_BASE0_LSB+:32] == 32'd3021, "SYN with a new ISN at N restarts");

    // UDP datagrams
    f = 5;
    void'(queue_udp(f, 0, 80));
    void'(queue_udp(f, 1, 0));
    void'(queue_udp(f, 0, 20));
    wait_idle();

    // blocked flow
    f = 6;
    handshake(f, 32'd600, 32'd700);
    void'(send(f, 0, 601, 10, F_ACK));
    wait_idle();
    set_blocked(f);
    void'(send(f, 0, 611, 10, F_ACK));
    void'(send(f, 0, 601, 10, F_ACK));
    wait_idle();
    // FINs end the blocked flow, a new connection is not blocked
    void'(send(f, 0, 621, 0, F_FIN));
    void'(send(f, 1, 701, 0, F_FIN));
    void'(send(f, 0, 6000, 0, F_SYN));
    void'(send(f, 1, 7000, 0, F_SYNACK));
    void'(send(f, 0, 6001, 20, F_ACK));
    wait_idle();
    expect_true(!ctx_store[f][EL_CTX_ACT_LSB+EL_CTXA_BLOCKED], "new connection unblocked");

    // A SYN of a new connection on a blocked flow is dropped (DROP_BLOCKED)
    // and starts the connection, whose retransmitted SYN and data go on.
    set_blocked(f);
    void'(send(f, 0, 6021, 10, F_ACK));
    void'(send(f, 0, 9000, 0, F_SYN));
    wait_idle();
    expect_true(!ctx_store[f][EL_CTX_ACT_LSB+EL_CTXA_BLOCKED], "SYN on a blocked flow unblocks");
    retrans_before = counts_seen[0];
    syn_again = send(f, 0, 9000, 0, F_SYN);
    void'(send(f, 1, 9500, 0, F_SYNACK));
    synack_again = send(f, 1, 9500, 0, F_SYNACK);
    void'(send(f, 0, 9001, 20, F_ACK));
    wait_idle();
    expect_true(forwarded(syn_again, f, 0) && forwarded(synack_again, f, 1),
                "retransmitted SYN and SYN-ACK forwarded");
    expect_true(counts_seen[0] == retrans_before, "retransmitted SYN and SYN-ACK not RETRANS");
    // the same with payload on the SYN, which is not scanned
    set_blocked(f);
    void'(send(f, 0, 12000, 8, F_SYN));
    void'(send(f, 1, 12500, 0, F_SYNACK));
    void'(send(f, 0, 12009, 20, F_ACK));
    wait_idle();
    expect_true(!ctx_store[f][EL_CTX_ACT_LSB+EL_CTXA_BLOCKED], "SYN with payload unblocks");

    // A SYN-ACK with a new ISN once both directions are known starts nothing:
    // without payload it is forwarded, with payload dropped (OUT_OF_WINDOW),
    // and on a blocked flow it is dropped and the block stays.
    epoch_before = ctx_store[f][EL_CTX_EPOCH_LSB+:8];
    synack_again = send(f, 1, 30000, 0, F_SYNACK);
    void'(send(f, 1, 30000, 12, F_SYNACK));
    void'(send(f, 0, 12029, 10, F_ACK));
    wait_idle();
    expect_true(forwarded(synack_again, f, 1) && ctx_store[f][EL_CTX_EPOCH_LSB+:8] == epoch_before &&
                ctx_next(f, 0) == 32'd12039 && ctx_next(f, 1) == 32'd12501,
                "SYN-ACK with a new ISN starts no connection");
    set_blocked(f);
    void'(send(f, 1, 31000, 0, F_SYNACK));
    void'(send(f, 0, 12039, 10, F_ACK));
    wait_idle();
    expect_true(ctx_store[f][EL_CTX_ACT_LSB+EL_CTXA_BLOCKED] &&
                ctx_store[f][EL_CTX_EPOCH_LSB+:8] == epoch_before,
                "SYN-ACK with a new ISN leaves the block");

    // table full, forward then drop
    f = 7;
    refused[f] = 1;
    void'(send(f, 0, 1, 10, F_SYN));
    wait_idle();
    cfg_table_full_drop = 1'b1;
    void'(send(f, 0, 11, 10, F_ACK));
    wait_idle();
    cfg_table_full_drop = 1'b0;
    refused[f] = 0;

    // untracked TCP without SYN
    f = 8;
    void'(send(f, 0, 50, 10, F_ACK));
    wait_idle();
  endtask

  // ==========================================================================
  // Refused flows and lookup errors
  // ==========================================================================
  function automatic int send_error(int flow, bit dir, logic [31:0] seq, int plen,
                                    logic [7:0] flags);
    int id;
    id = new_frame(flow, dir, 0, seq, plen, flags, 0);
    lookup_error[id] = 1;
    queue_packet(id);
    return id;
  endfunction

  function automatic bit untracked_seen(int id, int verdict);
    string s;
    s = $sformatf("pkt %0d tracked 0 vd 1 verdict %0d", id, verdict);
    foreach (untracked_pbuf[i]) if (untracked_pbuf[i] == s) return 1;
    return 0;
  endfunction

  task automatic run_error();
    int f;
    int refused_forward, error_forward, error_drop, refused_drop, error_fin;
    int table_full_before;
    f = 7;
    refused[f] = 1;
    table_full_before = counts_seen[6];
    // TABLE_FULL_DROP clear: a refusal is forwarded, an error dropped
    cfg_table_full_drop = 1'b0;
    refused_forward = send(f, 0, 1, 10, F_SYN);
    error_forward = send_error(f, 0, 11, 10, F_ACK);
    wait_idle();
    expect_true(untracked_seen(refused_forward, 0), "refusal forwarded with the policy clear");
    expect_true(untracked_seen(error_forward, 1), "lookup error dropped with the policy clear");
    expect_true(counts_seen[6] == table_full_before, "no DROP_TABLE_FULL with the policy clear");
    // TABLE_FULL_DROP set: both dropped, only the refusal counted
    cfg_table_full_drop = 1'b1;
    error_drop = send_error(f, 1, 21, 0, F_ACK);
    refused_drop = send(f, 1, 21, 30, F_ACK);
    error_fin = send_error(f, 0, 21, 5, F_FIN);
    wait_idle();
    expect_true(untracked_seen(error_drop, 1), "lookup error dropped with the policy set");
    expect_true(untracked_seen(refused_drop, 1), "refusal dropped with the policy set");
    expect_true(untracked_seen(error_fin, 1), "lookup error of a FIN dropped");
    expect_true(counts_seen[6] == table_full_before + 1, "DROP_TABLE_FULL for the refusal only");
    expect_true(seen_ev[f].size() == 0, "no event for a refused flow");
    cfg_table_full_drop = 1'b0;
    refused[f] = 0;
  endtask

  // ==========================================================================
  // FIN without payload ahead of N
  // ==========================================================================
  function automatic logic [31:0] ctx_next(int flow, bit dir);
    return dir ? ctx_store[flow][EL_CTX_NEXT1_LSB+:32] : ctx_store[flow][EL_CTX_NEXT0_LSB+:32];
  endfunction

  function automatic int ctx_held(int flow, bit dir);
    logic [7:0] tcp;
    tcp = dir ? ctx_store[flow][EL_CTX_TCP1_LSB+:8] : ctx_store[flow][EL_CTX_TCP0_LSB+:8];
    return int'(tcp[EL_TCPS_HELD_LSB+:4]);
  endfunction

  function automatic bit ctx_fin(int flow, bit dir);
    return dir ? ctx_store[flow][EL_CTX_TCP1_LSB+EL_TCPS_FIN] :
        ctx_store[flow][EL_CTX_TCP0_LSB+EL_TCPS_FIN];
  endfunction

  function automatic bit ctx_closing(int flow);
    return ctx_store[flow][EL_CTX_FLAGS_LSB+EL_CTXF_CLOSING];
  endfunction

  task automatic run_fin();
    int f;
    int duplicate;
    int ends_before;
    // held, a duplicate refused, released by the gap fill, then the other FIN ends the flow
    f = 0;
    handshake(f, 32'd1000, 32'd5000);
    void'(send(f, 0, 1001, 100, F_ACK));
    void'(send(f, 0, 1201, 0, F_FIN));
    wait_idle();
    expect_true(ctx_held(f, 0) == 1, "held FIN counted once");
    expect_true(ctx_store[f][EL_CTX_LOWSEQ0_LSB+:32] == 32'd1201, "held FIN is the lowest");
    expect_true(!ctx_fin(f, 0), "held FIN not applied yet");
    duplicate = send(f, 0, 1201, 0, F_FIN);
    wait_idle();
    expect_true(ctx_held(f, 0) == 1, "refused duplicate FIN leaves one held");
    expect_true(frames[duplicate].ptype == EL_PTYPE_HOLD_NAK, "duplicate FIN refused");
    void'(send(f, 0, 1101, 100, F_ACK));
    wait_idle();
    expect_true(ctx_next(f, 0) == 32'd1202, "released FIN takes one sequence number");
    expect_true(ctx_held(f, 0) == 0, "nothing held after the FIN");
    expect_true(ctx_fin(f, 0) && !ctx_closing(f), "FIN applied, flow still open");
    void'(send(f, 1, 5001, 20, F_FIN));
    wait_idle();
    expect_true(ctx_closing(f), "FINs of both directions close the flow");

    // the released FIN is the second one and ends the flow
    f = 1;
    handshake(f, 32'd1000, 32'd5000);
    void'(send(f, 1, 5001, 0, F_FIN));
    void'(send(f, 0, 1101, 0, F_FIN));
    wait_idle();
    expect_true(!ctx_closing(f), "held FIN does not end the flow");
    ends_before = counts_flow_end(f);
    void'(send(f, 0, 1001, 100, F_ACK));
    wait_idle();
    expect_true(ctx_closing(f), "released FIN ends the flow");
    expect_true(counts_flow_end(f) == ends_before + 1, "one FLOW_END for the released FIN");

    // a hold timeout skips to the held FIN; the skipped bytes stay dropped
    f = 2;
    handshake(f, 32'd1000, 32'd5000);
    void'(send(f, 0, 1101, 0, F_FIN));
    wait_idle();
    queue_timer(f, 0, EL_PTYPE_HOLD_TMO, 32'd1101);
    wait_idle();
    expect_true(ctx_next(f, 0) == 32'd1102, "skip passes the FIN");
    expect_true(ctx_fin(f, 0) && ctx_held(f, 0) == 0, "skipped FIN applied");
    void'(send(f, 0, 1001, 100, F_ACK));
    void'(send(f, 1, 5001, 0, F_FIN));
    wait_idle();
    expect_true(ctx_closing(f), "flow ends after a skipped FIN");

    // a FIN held behind a held data segment, released in one chain
    f = 3;
    handshake(f, 32'd1000, 32'd5000);
    void'(send(f, 0, 1101, 100, F_ACK));
    void'(send(f, 0, 1201, 0, F_FIN));
    void'(send(f, 0, 1150, 0, F_FIN));
    wait_idle();
    expect_true(ctx_held(f, 0) == 2, "data and FIN held, FIN inside data refused");
    void'(send(f, 0, 1001, 100, F_ACK));
    wait_idle();
    expect_true(ctx_next(f, 0) == 32'd1202 && ctx_held(f, 0) == 0, "chain released through the FIN");

    // a FIN segment whose own FIN meets the held FIN is compared first
    f = 4;
    handshake(f, 32'd1000, 32'd5000);
    void'(send(f, 0, 1101, 0, F_FIN));
    void'(send(f, 0, 1001, 100, F_FIN));
    wait_idle();
    expect_true(ctx_next(f, 0) == 32'd1102 && ctx_held(f, 0) == 0, "held FIN released after compare");
    expect_true(scan_next[f][0] == 32'd1101, "payload before the FIN scanned");
  endtask

  // ==========================================================================
  // Hold refused while a segment that runs into it is compared
  // ==========================================================================
  function automatic bit compare_sent(int flow);
    foreach (seen_rsm[flow][i]) if (seen_rsm[flow][i].substr(seen_rsm[flow][i].len() - 5,
        seen_rsm[flow][i].len() - 1) == "cmp 1") return 1;
    return 0;
  endfunction

  task automatic run_refused();
    int f;
    // the refused segment was the only held byte in the frame
    f = 3;
    handshake(f, 32'd99, 32'd0);
    for (int i = 0; i < EL_HELD_MAX; i++) void'(send(f, 0, 32'(300 + 100 * i), 50, F_ACK));
    wait_idle();
    void'(send(f, 0, 200, 50, F_ACK));
    void'(send(f, 0, 100, 160, F_ACK));
    wait_idle();
    expect_true(compare_sent(f), "compare sent before the refusal arrived");
    expect_true(scan_next[f][0] == 32'd260, "frame scanned whole after the refusal");
    expect_true(ctx_next(f, 0) == 32'd260 && ctx_held(f, 0) == EL_HELD_MAX,
                "held list unchanged by the compare");
    void'(send(f, 0, 260, 40, F_ACK));
    wait_idle();
    expect_true(scan_next[f][0] == 32'd350 && ctx_held(f, 0) == EL_HELD_MAX - 1,
                "gap fill releases the lowest held segment");

    // the frame still runs into the next held segment
    f = 4;
    handshake(f, 32'd99, 32'd0);
    for (int i = 0; i < EL_HELD_MAX; i++) void'(send(f, 0, 32'(300 + 100 * i), 50, F_ACK));
    wait_idle();
    void'(send(f, 0, 200, 50, F_ACK));
    void'(send(f, 0, 100, 250, F_ACK));
    wait_idle();
    expect_true(compare_sent(f), "second compare sent before the refusal arrived");
    expect_true(scan_next[f][0] == 32'd350 && ctx_held(f, 0) == EL_HELD_MAX - 1,
                "frame scanned to the next held segment and past it");

    // the refused segment and a FIN: the frame ends where the held FIN sits
    f = 5;
    handshake(f, 32'd99, 32'd0);
    for (int i = 0; i < EL_HELD_MAX - 1; i++) void'(send(f, 0, 32'(400 + 100 * i), 50, F_ACK));
    void'(send(f, 0, 300, 0, F_FIN));
    wait_idle();
    void'(send(f, 0, 200, 50, F_ACK));
    void'(send(f, 0, 100, 200, F_ACK));
    wait_idle();
    expect_true(compare_sent(f), "third compare sent before the refusal arrived");
    expect_true(ctx_next(f, 0) == 32'd301 && ctx_fin(f, 0), "held FIN released after the frame");
  endtask

  // ==========================================================================
  // Conflicting future segments under EVASION_FWD
  // ==========================================================================
  task automatic run_evfwd();
    int f;
    cfg_evasion_fwd = 1'b1;
    // all held with a difference: kept, and released behind the held bytes
    f = 7;
    handshake(f, 32'd99, 32'd0);
    void'(send(f, 0, 200, 100, F_ACK));
    void'(send(f, 0, 300, 100, F_ACK));
    wait_idle();
    void'(send(f, 0, 250, 100, F_ACK, 1));
    wait_idle();
    expect_true(ctx_next(f, 0) == 32'd100 && ctx_held(f, 0) == 3,
                "conflicting segment kept while its gap is open");
    void'(send(f, 0, 100, 100, F_ACK));
    wait_idle();
    expect_true(ctx_next(f, 0) == 32'd400 && ctx_held(f, 0) == 0,
                "gap fill releases the kept segment behind the held ones");

    // no block to keep it: dropped, not forwarded ahead of its gap
    f = 8;
    handshake(f, 32'd99, 32'd0);
    void'(send(f, 0, 200, 100, F_ACK));
    wait_idle();
    stub_no_block = 1;
    void'(send(f, 0, 220, 50, F_ACK, 1));
    wait_idle();
    stub_no_block = 0;
    expect_true(ctx_held(f, 0) == 1, "conflicting segment without a block dropped");
    void'(send(f, 0, 100, 100, F_ACK));
    wait_idle();
    expect_true(ctx_next(f, 0) == 32'd300 && ctx_held(f, 0) == 0, "gap fill releases the held segment");
  endtask

  // ==========================================================================
  // Held segments around a block frame, in arrival order
  // ==========================================================================
  // Position of a packet's record among the frames sent to el_pbuf for a
  // flow and direction, or -1
  function automatic int pbuf_position(int flow, bit dir, int id);
    string prefix;
    prefix = $sformatf("pkt %0d ", id);
    foreach (seen_pbuf[2*flow+int'(dir)][i])
      if (seen_pbuf[2*flow+int'(dir)][i].substr(0, prefix.len() - 1) == prefix) return i;
    return -1;
  endfunction

  function automatic bit refusal_seen(int id, int code);
    string want;
    want = $sformatf("pkt %0d tracked 0 vd 1 verdict 3", id);
    foreach (seen_refused[i]) if (seen_refused[i] == want) return 1'b1;
    return 1'b0;
  endfunction

  // A held segment sent just before an in-order block frame takes its place
  // in the flow queue ahead of it, and its refusal answers that place
  // (a repeat of held bytes, a conflict and a ninth segment). A conflicting
  // segment kept under EVASION_FWD behind the block frame moves no counter
  // here, because el_pbuf counts it at its release.
  task automatic run_arrival();
    int f;
    int held_id;
    int late_id;
    int block_id;
    int refused_before;
    int evasion_before;
    int kept_before;
    stub_refuse_held = 1'b1;
    for (int variant = 0; variant < 3; variant++) begin
      f = 20 + variant;
      handshake(f, 32'd99, 32'd0);
      void'(send(f, 0, 100, 100, F_ACK));
      if (variant == 2) begin
        for (int i = 0; i < EL_HELD_MAX; i++) void'(send(f, 0, 32'(1600 + 50 * i), 40, F_ACK));
      end else begin
        held_id = send(f, 0, 1600, 40, F_ACK);
      end
      wait_idle();
      refused_before = counts_seen[7];
      evasion_before = counts_seen[8];
      // back to back: the refused segment, then the block frame
      if (variant == 2) late_id = send(f, 0, 2000, 40, F_ACK);
      else late_id = send(f, 0, 1600, 40, F_ACK, variant);
      block_id = send(f, 0, 200, 1200, F_ACK);
      wait_idle();
      expect_true(frames[late_id].ptype == EL_PTYPE_HOLD_NAK, "segment ahead of the block refused");
      expect_true(pbuf_position(f, 0, late_id) >= 0 && pbuf_position(f, 0, block_id) >= 0 &&
                  pbuf_position(f, 0, late_id) < pbuf_position(f, 0, block_id),
                  "refused segment placed ahead of the block frame");
      expect_true(refusal_seen(late_id, 0), "refusal answers the place");
      expect_true(counts_seen[7] == refused_before + ((variant == 1) ? 0 : 1),
                  "HOLD_REFUSED settled for a repeat and a ninth segment");
      expect_true(counts_seen[8] == evasion_before + ((variant == 1) ? 1 : 0),
                  "EVASION settled for the conflict");
    end
    stub_refuse_held = 1'b0;

    // kept conflict behind a block frame under EVASION_FWD
    cfg_evasion_fwd = 1'b1;
    f = 23;
    handshake(f, 32'd99, 32'd0);
    void'(send(f, 0, 100, 100, F_ACK));
    wait_idle();
    kept_before = counts_seen[4];
    evasion_before = counts_seen[8];
    block_id = send(f, 0, 200, 1200, F_ACK);
    held_id = send(f, 0, 1600, 40, F_ACK);
    late_id = send(f, 0, 1600, 40, F_ACK, 1);
    void'(send(f, 0, 1400, 200, F_ACK));
    wait_idle();
    expect_true((frames[late_id].ptype == EL_PTYPE_HOLD_NAK) &&
                frames[late_id].aux[EL_TCP_AUX_KEPT] && evasion_seen[f],
                "conflicting segment kept with its EVASION event");
    expect_true(pbuf_position(f, 0, block_id) < pbuf_position(f, 0, held_id) &&
                pbuf_position(f, 0, held_id) < pbuf_position(f, 0, late_id),
                "held segments placed behind the block frame");
    expect_true(counts_seen[4] == kept_before && counts_seen[8] == evasion_before,
                "kept conflict counts no EVASION in flow tracking");
    expect_true(ctx_next(f, 0) == 32'd1640 && ctx_held(f, 0) == 0,
                "gap fill releases the held and the kept segment");
    cfg_evasion_fwd = 1'b0;
  endtask

  // ==========================================================================
  // Ninth held segment under both EVASION_FWD values
  // ==========================================================================
  task automatic run_ninth();
    int f;
    int ninth;
    for (int forward = 0; forward < 2; forward++) begin
      cfg_evasion_fwd = forward[0];
      // over the last held bytes with a difference: a conflict, dropped
      f = 9 + 2 * forward;
      handshake(f, 32'd99, 32'd0);
      for (int i = 0; i < EL_HELD_MAX; i++) void'(send(f, 0, 32'(300 + 50 * i), 50, F_ACK));
      wait_idle();
      ninth = send(f, 0, 680, 60, F_ACK, 1);
      wait_idle();
      expect_true((frames[ninth].ptype == EL_PTYPE_HOLD_NAK) &&
                  frames[ninth].aux[EL_TCP_AUX_CONFLICT] && evasion_seen[f],
                  "ninth segment with a difference refused as a conflict");
      expect_true(ctx_held(f, 0) == EL_HELD_MAX, "eight held after the conflict");
      void'(send(f, 0, 100, 200, F_ACK));
      wait_idle();
      expect_true(ctx_next(f, 0) == 32'd700 && ctx_held(f, 0) == 0,
                  "gap fill releases the eight held segments");

      // over held bytes without a difference: refused without a conflict
      f = 10 + 2 * forward;
      handshake(f, 32'd99, 32'd0);
      for (int i = 0; i < EL_HELD_MAX; i++) void'(send(f, 0, 32'(300 + 50 * i), 50, F_ACK));
      wait_idle();
      ninth = send(f, 0, 680, 60, F_ACK);
      wait_idle();
      expect_true((frames[ninth].ptype == EL_PTYPE_HOLD_NAK) &&
                  !frames[ninth].aux[EL_TCP_AUX_CONFLICT] && !evasion_seen[f],
                  "ninth segment without a difference refused");
      void'(send(f, 0, 100, 200, F_ACK));
      wait_idle();
      expect_true(ctx_next(f, 0) == 32'd700 && ctx_held(f, 0) == 0,
                  "gap fill releases the eight held segments");
    end
    cfg_evasion_fwd = 1'b0;
  endtask

  // ==========================================================================
  // Payload over a held FIN under both EVASION_FWD values
  // ==========================================================================
  task automatic run_findata();
    int f;
    int id;
    for (int forward = 0; forward < 2; forward++) begin
      cfg_evasion_fwd = forward[0];
      // future segments over and beyond the held FIN, then an in-order one
      f = 1 + 3 * forward;
      handshake(f, 32'd99, 32'd0);
      void'(send(f, 0, 300, 0, F_FIN));
      wait_idle();
      id = send(f, 0, 250, 100, F_ACK);
      wait_idle();
      expect_true((frames[id].ptype == EL_PTYPE_HOLD_NAK) && frames[id].aux[EL_TCP_AUX_CONFLICT] &&
                  frames[id].aux[EL_TCP_AUX_FIN_CONFLICT] && evasion_seen[f],
                  "future segment over a held FIN refused as a conflict");
      expect_true(ctx_held(f, 0) == 1, "held FIN kept after the conflict");
      void'(send(f, 0, 400, 50, F_ACK));
      void'(send(f, 0, 100, 250, F_ACK));
      wait_idle();
      expect_true(ctx_next(f, 0) == 32'd100 && scan_next[f][0] != 32'd350,
                  "in-order segment over the held FIN dropped unscanned");
      expect_true(ctx_held(f, 0) == 1 && !ctx_fin(f, 0), "FIN still held");
      void'(send(f, 0, 100, 200, F_ACK));
      wait_idle();
      expect_true(ctx_next(f, 0) == 32'd301 && ctx_fin(f, 0) && ctx_held(f, 0) == 0,
                  "data up to the FIN releases it");

      // a FIN with payload held: the FIN's own number conflicts, data before it does not
      f = 2 + 3 * forward;
      handshake(f, 32'd99, 32'd0);
      void'(send(f, 0, 200, 100, F_FIN));
      wait_idle();
      void'(send(f, 0, 300, 20, F_ACK));
      void'(send(f, 0, 150, 100, F_ACK));
      wait_idle();
      expect_true(ctx_held(f, 0) == 2, "data before the FIN held beside it");
      void'(send(f, 0, 100, 201, F_ACK));
      wait_idle();
      expect_true(ctx_next(f, 0) == 32'd100 && ctx_held(f, 0) == 2,
                  "in-order segment one byte over the FIN dropped");
      void'(send(f, 0, 100, 50, F_ACK));
      wait_idle();
      expect_true(ctx_next(f, 0) == 32'd301 && ctx_fin(f, 0) && ctx_held(f, 0) == 0,
                  "gap fill releases the data and the FIN");

      // a FIN without payload beyond the held FIN is no conflict
      f = 3 + 3 * forward;
      handshake(f, 32'd99, 32'd0);
      void'(send(f, 0, 300, 0, F_FIN));
      void'(send(f, 0, 350, 0, F_FIN));
      wait_idle();
      expect_true(ctx_held(f, 0) == 2 && !evasion_seen[f], "two FINs held without a conflict");
      void'(send(f, 0, 100, 200, F_ACK));
      wait_idle();
      expect_true(ctx_next(f, 0) == 32'd301 && ctx_held(f, 0) == 1, "first FIN released");
    end
    cfg_evasion_fwd = 1'b0;
  endtask

  // ==========================================================================
  // Compare answered as failed by a DRAM read error
  // ==========================================================================
  task automatic run_cmperr();
    int f;
    for (int forward = 0; forward < 2; forward++) begin
      cfg_evasion_fwd = forward[0];
      f = 1 + forward;
      handshake(f, 32'd99, 32'd0);
      void'(send(f, 0, 200, 100, F_ACK));
      wait_idle();
      stub_compare_fails = 1;
      void'(send(f, 0, 100, 150, F_ACK));
      wait_idle();
      expect_true(ctx_next(f, 0) == 32'd100 && ctx_held(f, 0) == 1 && !evasion_seen[f],
                  "frame of a failed compare dropped without an evasion");
      void'(send(f, 0, 100, 150, F_ACK));
      wait_idle();
      expect_true(ctx_next(f, 0) == 32'd300 && ctx_held(f, 0) == 0,
                  "its retransmission scanned and the held segment released");
    end
    cfg_evasion_fwd = 1'b0;
  endtask

  // ==========================================================================
  // Held segments lost to block errors at release
  // ==========================================================================
  task automatic run_lost();
    int f;
    int retransmission;
    // the middle of three released segments is lost
    f = 6;
    handshake(f, 32'd99, 32'd0);
    void'(send(f, 0, 200, 100, F_ACK));
    void'(send(f, 0, 300, 100, F_ACK));
    void'(send(f, 0, 400, 100, F_ACK));
    wait_idle();
    lose_at[f][0][32'd300] = 1;
    void'(send(f, 0, 100, 100, F_ACK));
    wait_idle();
    expect_true(ctx_next(f, 0) == 32'd500 && ctx_held(f, 0) == 0, "release passes the lost segment");
    expect_true(scan_next[f][0] == 32'd500, "bytes after the lost segment scanned");
    retransmission = send(f, 0, 300, 100, F_ACK);
    wait_idle();
    expect_true(frames[retransmission].state == 2, "retransmission of lost bytes leaves");

    // the last released segment is lost and carries a FIN that ends nothing
    f = 7;
    handshake(f, 32'd99, 32'd0);
    void'(send(f, 1, 1, 0, F_FIN));
    void'(send(f, 0, 200, 50, F_FIN));
    wait_idle();
    lose_at[f][0][32'd200] = 1;
    void'(send(f, 0, 100, 100, F_ACK));
    wait_idle();
    expect_true(ctx_next(f, 0) == 32'd251 && !ctx_fin(f, 0), "lost FIN passed, not applied");
    expect_true(!ctx_closing(f), "lost FIN does not end the flow");

    // a lost segment of a blocked flow, released by a hold timeout, counts no drop
    f = 8;
    handshake(f, 32'd99, 32'd0);
    void'(send(f, 0, 200, 100, F_ACK));
    wait_idle();
    set_blocked(f);
    lose_at[f][0][32'd200] = 1;
    queue_timer(f, 0, EL_PTYPE_HOLD_TMO, 32'd200);
    wait_idle();
    expect_true(ctx_held(f, 0) == 0, "blocked flow ends the skip at the lost segment");

    // a hold timeout skips to a lost segment
    f = 9;
    handshake(f, 32'd99, 32'd0);
    void'(send(f, 0, 200, 100, F_ACK));
    void'(send(f, 0, 300, 100, F_ACK));
    wait_idle();
    lose_at[f][0][32'd200] = 1;
    queue_timer(f, 0, EL_PTYPE_HOLD_TMO, 32'd200);
    wait_idle();
    expect_true(ctx_next(f, 0) == 32'd400 && ctx_held(f, 0) == 0, "skip passes the lost segment");
  endtask

  // ==========================================================================
  // Reset in mid-traffic
  // ==========================================================================
  // The flow cache, the reassembly store and the other partners are reset
  // with the unit, so every stub and the model start again from nothing.
  function automatic void forget_all();
    arrivals.delete();
    priority_q.delete();
    deliveries.delete();
    rsm_deliveries.delete();
    presented = 0;
    rsm_presented = 0;
    foreach (frames[id]) frames[id].state = 2;
    for (int f = 0; f < FLOWS; f++) begin
      ctx_store[f] = '0;
      created[f] = 0;
      refused[f] = 0;
      parked[f] = 0;
      pins[f] = 0;
      wait_list[f].delete();
      deferred[f].delete();
      deferred_rec[f].delete();
      m[f] = '0;
      evasion_seen[f] = 0;
      seen_rng[f].delete();
      want_rng[f].delete();
      seen_rsm[f].delete();
      want_rsm[f].delete();
      seen_op[f].delete();
      want_op[f].delete();
      seen_ev[f].delete();
      want_ev[f].delete();
      for (int d = 0; d < 2; d++) begin
        held[f][d].delete();
        lose_at[f][d].delete();
        lost_start[f][d].delete();
        lost_end[f][d].delete();
        scan_started[f][d] = 0;
        seen_pbuf[2*f+d].delete();
        want_pbuf[2*f+d].delete();
      end
    end
    seen_refused.delete();
    want_refused.delete();
    untracked_pbuf.delete();
    untracked_want.delete();
    pending_last.delete();
    for (int c = 0; c < 9; c++) begin
      counts_seen[c] = 0;
      counts_expected[c] = 0;
    end
    gen_live = '{0, 0};
    gen_expected = '{0, 0};
    model_lost = 0;
    lost_unpin_pending = 0;
    verdict_pending.delete();
    model_waited = 0;
    for (int f = 0; f < FLOWS; f++) begin
      model_open[f].delete();
      wait_open[f].delete();
    end
  endfunction

  // Each call opens new connections above the sequence numbers of the last
  // one, so that the scan order check sees a restart move forward.
  int busy_base = 0;

  task automatic busy_flows(int first, int count);
    busy_base += 10000;
    for (int f = first; f < first + count; f++) begin
      logic [31:0] isn;
      isn = 32'(busy_base + 1000 * f);
      handshake(f, isn, isn + 500);
      void'(send(f, 0, isn + 201, 50, F_ACK));
      void'(send(f, 0, isn + 301, 50, F_ACK));
      void'(send(f, 1, isn + 501, 80, F_ACK));
      void'(send(f, 0, isn + 1, 200, F_ACK));
      void'(send(f, 0, isn + 251, 50, F_ACK));
      void'(send(f, 1, isn + 581, 0, F_FIN));
    end
  endtask

  task automatic run_reset();
    int first;
    bit quiet;
    int parked_at_reset;
    parked_at_reset = 0;
    for (int round = 0; round < 4; round++) begin
      busy_flows(0, 4);
      // even rounds reset while a release holds a park entry, odd ones early
      if (round % 2 == 0) begin
        for (int wait_cycles = 0; wait_cycles < 400 && dut.u_park.park_valid == '0; wait_cycles++)
          @(posedge clk);
        repeat ($urandom_range(0, 3)) @(posedge clk);
      end else begin
        repeat ($urandom_range(5, 40)) @(posedge clk);
      end

      // reset in mid-traffic: no output offers a transfer while it lasts
      @(negedge clk);
      expect_true(!idle, "unit busy when reset asserts");
      if (dut.u_park.park_valid != '0) parked_at_reset++;
      rst_n = 1'b0;
      quiet = 1;
      repeat (4) begin
        @(negedge clk);
        quiet &= !pbuf_valid && !disp_valid && !rsm_valid && !evq_valid && !fc_ctx_valid &&
            !fc_op_valid && idle;
      end
      expect_true(quiet, "outputs quiet and unit idle in reset");
      forget_all();

      // a SYN shown as reset ends is taken in the first cycle after it
      first = send(5, 0, 32'(77 + round), 0, F_SYN);
      start_delivery();
      shown = deliveries.pop_front();
      presented = 1;
      rst_n = 1'b1;
      @(posedge clk);
      expect_true(fc_valid && fc_ready, "record taken in the first cycle after reset");

      // fresh traffic after the reset agrees with the model
      void'(send(5, 1, 32'(900 + round), 0, F_SYNACK));
      void'(send(5, 0, 32'(78 + round), 40, F_ACK));
      busy_flows(0, 4);
      wait_idle();
      expect_true(frames[first].state == 2, "first record after reset finished");
      if (round != 3) begin
        final_check();
      end
    end
    expect_true(parked_at_reset != 0, "a reset met a parked flow");
  endtask

  function automatic int counts_flow_end(int flow);
    int n;
    string prefix;
    n = 0;
    prefix = $sformatf("type %0d ", EL_EVT_FLOW_END);
    foreach (seen_ev[flow][i]) if (seen_ev[flow][i].substr(0, prefix.len() - 1) == prefix) n++;
    return n;
  endfunction

  function automatic int queue_udp(int flow, bit dir, int plen);
    int id;
    id = new_frame(flow, dir, 1, 0, plen, 8'd0, 0);
    queue_packet(id);
    return id;
  endfunction

  // ==========================================================================
  // Review cases
  // ==========================================================================
  task automatic run_cases();
    int f;
    // 1: a dropped segment's retransmission is dropped, not forwarded
    f = 9;
    handshake(f, 32'd0, 32'd0);
    void'(send(f, 0, 1, 1000, F_ACK));
    void'(send(f, 0, 1500, 100, F_ACK));
    void'(send(f, 0, 1500, 100, F_ACK, 1));
    void'(send(f, 0, 1001, 499, F_ACK));
    void'(send(f, 0, 1500, 100, F_ACK));
    void'(send(f, 0, 1401, 100, F_ACK));
    void'(send(f, 0, 1001, 100, F_ACK));
    void'(send(f, 1, 1, 200, F_ACK));
    wait_idle();
    // a rule drop recorded in the context by el_act
    ctx_store[f][EL_CTX_DROPSEQ1_LSB+:32] = 32'd101;
    ctx_store[f][EL_CTX_ACT_LSB+EL_TCP_CTXA_DROPV1] = 1'b1;
    m[f].dropv[1] = 1;
    m[f].drop[1] = 32'd101;
    void'(send(f, 1, 101, 100, F_ACK));
    void'(send(f, 1, 1, 100, F_ACK));
    void'(send(f, 1, 51, 100, F_ACK));
    wait_idle();
    expect_true(counts_seen[0] >= 5, "case 1 retransmissions counted");

    // An own mark of el_tcp, then the earlier mark of a rule drop recorded
    // in the context while the flow is still in el_tcp's history: a
    // retransmission between the two marks is dropped.
    f = 15;
    handshake(f, 32'd99, 32'd0);
    void'(send(f, 0, 100, 100, F_ACK));
    void'(send(f, 0, 300, 100, F_ACK));
    void'(send(f, 0, 200, 200, F_ACK, 1));
    wait_idle();
    expect_true(ctx_store[f][EL_CTX_TCP0_LSB+EL_TCPS_DROPV] &&
                (ctx_store[f][EL_CTX_DROPSEQ0_LSB+:32] == 32'd200), "own mark at 200");
    ctx_store[f][EL_CTX_DROPSEQ0_LSB+:32] = 32'd100;
    ctx_store[f][EL_CTX_ACT_LSB+EL_TCP_CTXA_DROPV0] = 1'b1;
    m[f].drop[0] = 32'd100;
    void'(send(f, 0, 150, 50, F_ACK));
    wait_idle();

    // 2: expected 100, [200,300) held, [100,400) arrives, then [400,500) held released
    f = 10;
    handshake(f, 32'd99, 32'd0);
    void'(send(f, 0, 200, 100, F_ACK));
    void'(send(f, 0, 400, 100, F_ACK));
    void'(send(f, 0, 100, 300, F_ACK));
    void'(send(f, 0, 500, 20, F_ACK));
    wait_idle();
    expect_true(scan_next[f][0] == 32'd520, "case 2 stream scanned to 520");

    // 2 with a conflicting overlap: evasion, segment dropped
    f = 11;
    handshake(f, 32'd99, 32'd0);
    void'(send(f, 0, 200, 100, F_ACK));
    void'(send(f, 0, 100, 300, F_ACK, 1));
    void'(send(f, 0, 100, 300, F_ACK, 1));
    wait_idle();
    expect_true(evasion_seen[f], "case 2 evasion flagged");

    // 5: hold timeout with the skip policy, then the missing bytes
    f = 12;
    handshake(f, 32'd999, 32'd0);
    void'(send(f, 0, 1000, 100, F_ACK));
    void'(send(f, 0, 1200, 100, F_ACK));
    void'(send(f, 0, 1400, 100, F_ACK));
    wait_idle();
    queue_timer(f, 0, EL_PTYPE_HOLD_TMO, 32'd999);
    queue_timer(f, 0, EL_PTYPE_HOLD_TMO, 32'd1200);
    wait_idle();
    void'(send(f, 0, 1100, 100, F_ACK));
    void'(send(f, 0, 1300, 100, F_ACK));
    void'(send(f, 0, 1500, 100, F_ACK));
    wait_idle();
    // hold timeout with the drop policy
    cfg_hold_drop = 1'b1;
    void'(send(f, 0, 1700, 100, F_ACK));
    wait_idle();
    queue_timer(f, 0, EL_PTYPE_HOLD_TMO, 32'd1700);
    wait_idle();
    cfg_hold_drop = 1'b0;

    // idle timeout, stale then due
    f = 13;
    handshake(f, 32'd5, 32'd6);
    wait_idle();
    queue_timer(f, 0, EL_PTYPE_IDLE_TMO, 32'd0);
    wait_idle();
    now = now + cfg_idle_timeout + 1;
    queue_timer(f, 0, EL_PTYPE_IDLE_TMO, 32'd0);
    wait_idle();
  endtask

  // ==========================================================================
  // Own mark still on its way while a later rule mark lands
  // ==========================================================================
  // The hold timeout under the drop policy marks 300. Its context write
  // reaches the store 400 cycles late, while in-order frames carry N to 500
  // and the rule drop of the frame at 400 lands in the store. The
  // retransmission of [300,350) is delivered with the rule mark only, and
  // must be dropped for the earlier own mark that el_tcp keeps in its
  // history. Flow 17 repeats it in direction 1 with a mark across 2^32.
  task automatic run_marks();
    int f;
    int retrans_id;
    logic [31:0] b;
    for (int round = 0; round < 2; round++) begin
      bit d;
      f = 16 + round;
      d = round[0];
      b = (round == 0) ? 32'd100 : 32'hFFFF_FF00;
      handshake(f, round == 0 ? 32'd99 : 32'd7, round == 0 ? 32'd0 : b - 1);
      if (round == 1) void'(send(f, 0, 8, 10, F_ACK));
      void'(send(f, d, b, 100, F_ACK));
      void'(send(f, d, b + 200, 100, F_ACK));
      wait_idle();
      write_delay = 400;
      cfg_hold_drop = 1'b1;
      queue_timer(f, d, EL_PTYPE_HOLD_TMO, b + 200);
      void'(send(f, d, b + 100, 100, F_ACK));
      void'(send(f, d, b + 200, 100, F_ACK));
      void'(send(f, d, b + 300, 100, F_ACK));
      repeat (120) @(posedge clk);
      expect_true(writes_on_way.size() != 0, "own mark still on its way");
      expect_true(!ctx_store[f][(d ? EL_CTX_TCP1_LSB : EL_CTX_TCP0_LSB)+EL_TCPS_DROPV],
                  "own mark not yet in the store");
      // the rule drop of the frame at b + 300, as el_fcache records it
      ctx_store[f][(d ? EL_CTX_DROPSEQ1_LSB : EL_CTX_DROPSEQ0_LSB)+:32] = b + 300;
      ctx_store[f][EL_CTX_ACT_LSB+(d ? EL_TCP_CTXA_DROPV1 : EL_TCP_CTXA_DROPV0)] = 1'b1;
      retrans_id = send(f, d, b + 200, 50, F_ACK);
      repeat (60) @(posedge clk);
      expect_true(writes_on_way.size() != 0, "retransmission classified inside the window");
      write_delay = 0;
      wait_idle();
      cfg_hold_drop = 1'b0;
      expect_true(!forwarded(retrans_id, f, d), "retransmission between the marks dropped");
    end
  endtask

  // ==========================================================================
  // Drop record of a new connection against its epoch write
  // ==========================================================================
  // A SYN starts a new connection while the context port is held for 300
  // cycles. The first range of the new epoch, the SYN's payload in round 0
  // and the frame right behind a SYN without payload in round 1, is
  // scanned and dropped at once. Its drop record must find the new epoch
  // in the store, so the retransmission of the dropped bytes is dropped.
  task automatic run_epoch();
    int f;
    int retrans_id;
    int applied_before;
    logic [7:0] epoch_before;
    for (int round = 0; round < 2; round++) begin
      f = 18 + round;
      handshake(f, 32'd99, 32'd0);
      void'(send(f, 0, 32'd100, 100, F_ACK));
      void'(send(f, 1, 32'd1, 50, F_ACK));
      wait_idle();
      epoch_before = ctx_store[f][EL_CTX_EPOCH_LSB+:8];
      applied_before = act_applied;
      ready_percent = 100;
      act_flow = f;
      ctx_hold = 1;
      if (round == 0) begin
        void'(send(f, 0, 32'd5000, 100, F_SYN));
      end else begin
        void'(send(f, 0, 32'd5000, 0, F_SYN));
        void'(send(f, 0, 32'd5001, 100, F_ACK));
      end
      repeat (300) @(posedge clk);
      expect_true(ctx_store[f][EL_CTX_EPOCH_LSB+:8] == epoch_before,
                  "new epoch still held at the context port");
      ctx_hold = 0;
      wait_idle();
      act_flow = -1;
      expect_true(ctx_store[f][EL_CTX_EPOCH_LSB+:8] == epoch_before + 8'd1, "new epoch stored");
      expect_true(act_applied == applied_before + 1, "drop record applied in the new epoch");
      expect_true(act_discarded == 0, "no drop record discarded");
      retrans_id = send(f, 0, 32'd5001, 100, F_ACK);
      wait_idle();
      expect_true(!forwarded(retrans_id, f, 0), "retransmission of the dropped bytes dropped");
      ready_percent = 70;
    end
  endtask

  // ==========================================================================
  // Partial retransmissions ahead of verdicts
  // ==========================================================================
  function automatic bit op_seen(int flow, logic [EL_FCOP_W-1:0] op);
    foreach (seen_op[flow][i]) if (seen_op[flow][i] == $sformatf("op %0d", op)) return 1;
    return 0;
  endfunction

  task automatic run_retxwait();
    int f;
    int first;
    int dropped;
    int retx;
    int behind;
    // A rule drops [190,220) 300 cycles after its scan, and [200,260)
    // arrives at once: it waits, is dropped unscanned and leaves N at 220.
    f = 24;
    handshake(f, 32'd99, 32'd0);
    void'(send(f, 0, 32'd100, 90, F_ACK));
    wait_idle();
    act_flow = f;
    act_delay = 300;
    dropped = send(f, 0, 32'd190, 30, F_ACK);
    retx = send(f, 0, 32'd200, 60, F_ACK);
    repeat (150) @(posedge clk);
    expect_true(op_seen(f, EL_FCOP_PARK) && !range_cycle.exists(retx),
                "partial retransmission parked and not scanned before the drop verdict");
    wait_idle();
    expect_true(verdict_cycle.exists(dropped), "verdict of the dropped frame given");
    expect_true(!forwarded(retx, f, 0) && !range_cycle.exists(retx),
                "partial retransmission ahead of a drop verdict dropped unscanned");
    expect_true(ctx_next(f, 0) == 32'd220, "N left at the end of the dropped frame");

    // The same in direction 1 across 2^32, with an in-order segment right
    // behind the retransmission, which waits behind it and is scanned.
    act_flow = -1;
    f = 26;
    handshake(f, 32'd99, 32'hFFFF_FF00);
    void'(send(f, 1, 32'hFFFF_FF01, 90, F_ACK));
    wait_idle();
    act_flow = f;
    dropped = send(f, 1, 32'hFFFF_FF5B, 200, F_ACK);
    retx = send(f, 1, 32'hFFFF_FF70, 300, F_ACK);
    behind = send(f, 1, 32'h0000_0023, 40, F_ACK);
    wait_idle();
    expect_true(!forwarded(retx, f, 1) && !range_cycle.exists(retx),
                "direction 1: partial retransmission dropped unscanned");
    expect_true(range_cycle.exists(behind) && range_cycle[behind] > verdict_cycle[dropped],
                "direction 1: segment behind the waiting record scanned after the verdict");
    expect_true(ctx_next(f, 1) == 32'h0000_004B, "direction 1: N past the segment behind");
    act_flow = -1;
    act_delay = 8;

    // Frames ahead forwarded: [160,220) waits for the verdict of [100,190)
    // and is then scanned from N and forwarded.
    f = 25;
    handshake(f, 32'd99, 32'd0);
    wait_idle();
    verdict_delay = 200;
    first = send(f, 0, 32'd100, 90, F_ACK);
    retx = send(f, 0, 32'd160, 60, F_ACK);
    wait_idle();
    verdict_delay = 0;
    expect_true(op_seen(f, EL_FCOP_PARK), "partial retransmission parked");
    expect_true(range_cycle.exists(retx) && verdict_cycle.exists(first) &&
                range_cycle[retx] > verdict_cycle[first],
                "partial retransmission scanned after the verdict ahead of it");
    expect_true(ctx_next(f, 0) == 32'd220, "N past the partial retransmission");
  endtask

  // ==========================================================================
  // Back-to-back packets of one flow, then random traffic
  // ==========================================================================
  task automatic run_burst();
    int f;
    f = 14;
    ready_percent = 100;
    handshake(f, 32'd0, 32'd0);
    for (int i = 0; i < 40; i++) void'(send(f, 0, 32'(1 + 10 * i), 10, F_ACK));
    for (int i = 0; i < 10; i++) void'(send(f, 1, 32'(1 + 7 * i), 7, F_ACK));
    wait_idle();
    ready_percent = 70;
  endtask

  // Many flows hold segments and their gaps are filled back to back, more
  // than the park table holds, while el_rsm takes commands slowly. Some of
  // the last fillers have the next segment of their flow right behind them,
  // which the park diverts into the side lane.
  task automatic run_release(int flows_used);
    logic [31:0] isn[FLOWS];
    int held_count[FLOWS];
    int fill_len[FLOWS];
    int seg_len;
    for (int f = 0; f < flows_used; f++) begin
      isn[f] = $urandom();
      handshake(f, isn[f], $urandom());
    end
    wait_idle();
    seg_len = 200;
    for (int f = 0; f < flows_used; f++) begin
      held_count[f] = $urandom_range(5, 8);
      fill_len[f] = $urandom_range(1, 300);
      for (int k = 0; k < held_count[f]; k++) begin
        void'(send(f, 0, isn[f] + 1 + 32'(fill_len[f]) + 32'(k * seg_len), seg_len, F_ACK));
      end
    end
    wait_idle();
    rsm_slow = 1;
    for (int f = 0; f < flows_used; f++) begin
      void'(send(f, 0, isn[f] + 1, fill_len[f], F_ACK));
      if (f >= flows_used - 6 && $urandom_range(1) == 0) begin
        void'(send(f, 0, isn[f] + 1 + 32'(fill_len[f]) + 32'(held_count[f] * seg_len), 100,
                   F_ACK));
      end
    end
    repeat (8000) @(posedge clk);
    rsm_slow = 0;
    wait_idle();
    $display("release: park table full in %0d cycles, %0d records diverted, %0d paced releases",
             release_full_cycles, release_diverted, release_paced);
    checks++;
    if (release_full_cycles == 0 || release_diverted == 0 || release_paced == 0) begin
      $display("ERROR: release test missed a full park table, a diversion or a paced release");
      errors++;
    end
  endtask

  int release_full_cycles = 0;
  int release_diverted = 0;
  int release_paced = 0;
  always @(posedge clk) begin
    if (rst_n && dut.park_free == '0) release_full_cycles++;
    if (rst_n && dut.dispatch && dut.dp_divert) release_diverted++;
    if (rst_n && rsm_valid && rsm_ready && rsm_op == EL_RSOP_RELEASE &&
        rsm_pkt[EL_PKT_AUX_LSB+EL_TCP_AUX_PACE]) release_paced++;
  end

  task automatic run_random(int flows_used, int segments);
    logic [31:0] isn[FLOWS][2];
    logic [31:0] sent[FLOWS][2];
    int order[$];
    for (int f = 0; f < flows_used; f++) begin
      isn[f][0] = $urandom();
      isn[f][1] = $urandom();
      handshake(f, isn[f][0], isn[f][1]);
      sent[f][0] = isn[f][0] + 1;
      sent[f][1] = isn[f][1] + 1;
    end
    wait_idle();
    for (int i = 0; i < segments; i++) begin
      int f, len, kind;
      bit d;
      f = $urandom_range(flows_used - 1);
      d = 1'($urandom_range(1));
      len = $urandom_range(1, 300);
      kind = $urandom_range(99);
      if (kind < 70) begin
        // new data, displaced by up to three places
        int id;
        id = new_frame(f, d, 0, sent[f][d], len, F_ACK, 0);
        sent[f][d] += 32'(len);
        order.push_back(id);
        if (order.size() > 3 || $urandom_range(3) == 0) begin
          int pick;
          pick = $urandom_range(order.size() - 1);
          queue_packet(order[pick]);
          order.delete(pick);
        end
      end else if (kind < 85) begin
        // retransmission of earlier bytes, possibly straddling
        logic [31:0] back;
        back = 32'($urandom_range(1, 400));
        void'(send(f, d, sent[f][d] - back, len, F_ACK));
      end else if (kind < 95) begin
        void'(send(f, d, sent[f][d], 0, F_ACK));
      end else begin
        while (order.size() != 0) queue_packet(order.pop_front());
      end
      if ($urandom_range(7) == 0) repeat ($urandom_range(1, 20)) @(posedge clk);
    end
    while (order.size() != 0) queue_packet(order.pop_front());
    // fill every gap, then let timers clear what is left
    for (int f = 0; f < flows_used; f++) begin
      for (int d = 0; d < 2; d++) begin
        void'(send(f, d[0], isn[f][d] + 1, int'(sent[f][d] - isn[f][d] - 1) % 1400 + 1, F_ACK));
      end
    end
    wait_idle();
  endtask

  // ==========================================================================
  // Last-seen time of UDP and blocked flows
  // ==========================================================================
  // A UDP flow, a blocked TCP flow and a blocked UDP flow each get a frame
  // every half idle timeout for one and a half timeouts. The idle timeout
  // that follows finds each of them active, and one a whole timeout later
  // ages all three.
  task automatic run_aging();
    handshake(1, 32'd100, 32'd200);
    void'(send(1, 0, 101, 10, F_ACK));
    void'(queue_udp(2, 0, 20));
    wait_idle();
    set_blocked(1);
    set_blocked(2);
    void'(queue_udp(0, 0, 20));
    wait_idle();
    for (int round = 0; round < 3; round++) begin
      now = now + cfg_idle_timeout / 2;
      void'(queue_udp(0, 1, 20));
      void'(send(1, 0, 111 + 10 * round, 10, F_ACK));
      void'(queue_udp(2, 1, 20));
      wait_idle();
    end
    for (int f = 0; f < 3; f++) queue_timer(f, 0, EL_PTYPE_IDLE_TMO, 32'd0);
    wait_idle();
    for (int f = 0; f < 3; f++)
      expect_true(!ctx_closing(f), $sformatf("flow %0d with recent frames not aged", f));
    now = now + cfg_idle_timeout + 1;
    for (int f = 0; f < 3; f++) queue_timer(f, 0, EL_PTYPE_IDLE_TMO, 32'd0);
    wait_idle();
    for (int f = 0; f < 3; f++)
      expect_true(ctx_closing(f), $sformatf("flow %0d idle for the timeout aged", f));
  endtask

  // ==========================================================================
  // Payload of a RST
  // ==========================================================================
  task automatic run_rstdata();
    // at N: scanned with the verdict of the rules, then the flow ends
    handshake(0, 32'd1000, 32'd5000);
    void'(send(0, 0, 1001, 100, F_ACK));
    void'(send(0, 0, 1101, 20, F_RST));
    wait_idle();
    expect_true(ctx_closing(0) && scan_next[0][0] == 32'd1121, "RST payload at N scanned");

    // before N: a partial one is scanned from N and a full one is a
    // retransmission, and neither ends the flow
    handshake(1, 32'd1000, 32'd5000);
    void'(send(1, 0, 1001, 100, F_ACK));
    void'(send(1, 0, 1091, 30, F_RST));
    void'(send(1, 0, 1001, 50, F_RST));
    wait_idle();
    expect_true(!ctx_closing(1) && scan_next[1][0] == 32'd1121, "partial RST payload scanned");
    void'(send(1, 1, 5001, 10, F_RST));
    wait_idle();
    expect_true(ctx_closing(1) && scan_next[1][1] == 32'd5011, "RST payload of direction 1");

    // ahead of N inside the window ends the flow, beyond it is dropped
    handshake(2, 32'd1000, 32'd5000);
    void'(send(2, 0, 1001 + 2 * WINDOW, 20, F_RST));
    void'(send(2, 0, 1051, 20, F_RST));
    wait_idle();
    expect_true(ctx_closing(2), "RST ahead of N ends the flow");
  endtask

  // ==========================================================================
  // Held segments covered by a compared segment
  // ==========================================================================
  // N is at 100 and each flow holds segments that an in-order segment with
  // the same bytes covers: two adjacent ones, two with a gap that only the
  // new segment fills, four with the last running past its end, and three
  // with gaps that end before the new segment does.
  task automatic run_covered();
    for (int f = 0; f < 4; f++) handshake(f, 32'd99, 32'd0);
    void'(send(0, 0, 200, 100, F_ACK));
    void'(send(0, 0, 300, 100, F_ACK));
    void'(send(0, 0, 100, 300, F_ACK));
    void'(send(1, 0, 200, 100, F_ACK));
    void'(send(1, 0, 350, 50, F_ACK));
    void'(send(1, 0, 100, 300, F_ACK));
    void'(send(2, 0, 200, 100, F_ACK));
    void'(send(2, 0, 300, 100, F_ACK));
    void'(send(2, 0, 400, 100, F_ACK));
    void'(send(2, 0, 500, 50, F_ACK));
    void'(send(2, 0, 100, 420, F_ACK));
    void'(send(3, 0, 150, 100, F_ACK));
    void'(send(3, 0, 300, 50, F_ACK));
    void'(send(3, 0, 400, 50, F_ACK));
    void'(send(3, 0, 100, 500, F_ACK));
    wait_idle();
    expect_true(scan_next[0][0] == 32'd400, "two adjacent held segments scanned");
    expect_true(scan_next[1][0] == 32'd400, "gap between held segments scanned");
    expect_true(scan_next[2][0] == 32'd550, "four held segments scanned");
    expect_true(scan_next[3][0] == 32'd600, "held segments inside the new one scanned");
    for (int f = 0; f < 4; f++) expect_true(ctx_held(f, 0) == 0, $sformatf("flow %0d holds none", f));
  endtask

  // ==========================================================================
  // Final comparison
  // ==========================================================================
  function automatic void compare_lists(string what, int flow, string got[$], string want[$]);
    int n;
    n = (got.size() > want.size()) ? got.size() : want.size();
    for (int i = 0; i < n; i++) begin
      checks++;
      if (i >= got.size() || i >= want.size() || got[i] != want[i]) begin
        $display("ERROR: %s", $sformatf("%s flow %0d item %0d: got '%s' want '%s'", what, flow, i,
               (i < got.size()) ? got[i] : "none", (i < want.size()) ? want[i] : "none"));
        errors++;
        for (int k = (i > 3) ? i - 3 : 0; k < i + 3; k++) begin
          $display("  %0d: got '%s' want '%s'", k, (k < got.size()) ? got[k] : "none",
                   (k < want.size()) ? want[k] : "none");
        end
        break;
      end
    end
  endfunction

  // A release that overtakes its park request can leave the flow parked where the model
  // unparks and parks again; both orders hold the same packets back.
  function automatic string_queue_t collapse_parks(string ops[$]);
    string_queue_t out;
    string unpark;
    string park;
    unpark = $sformatf("op %0d", EL_FCOP_UNPARK);
    park = $sformatf("op %0d", EL_FCOP_PARK);
    foreach (ops[i]) begin
      if (ops[i] == park && out.size() != 0 && out[$] == unpark) void'(out.pop_back());
      else out.push_back(ops[i]);
    end
    return out;
  endfunction

  // SYN that reopens an open flow after a generation change
  // ==========================================================================
  // Contexts that the flow table lost
  // ==========================================================================
  function automatic bit scanned(int id, int flow);
    string prefix;
    prefix = $sformatf("pkt %0d ", id);
    foreach (seen_rng[flow][i]) if (seen_rng[flow][i].substr(0, prefix.len() - 1) == prefix) return 1;
    return 0;
  endfunction

  function automatic void lose_context(int flow, bit list);
    lost_next[flow] = 1;
    lost_next_list[flow] = list;
    lost_next_gen[flow] = 1'(m[flow].gen);
    created[flow] = 0;
  endfunction

  // A flow with held segments in both directions whose context the table
  // lost is freed by its aged load, one with held segments freed by its next
  // frame, which starts a new flow, and one without held segments closed by
  // its aged load without a FREE.
  task automatic run_lostctx();
    int id;
    handshake(0, 32'd1000, 32'd5000);
    void'(send(0, 0, 32'd1001, 10, F_ACK));
    void'(send(0, 0, 32'd1101, 50, F_ACK));
    void'(send(0, 0, 32'd1201, 50, F_ACK));
    void'(send(0, 1, 32'd5101, 50, F_ACK));
    cur_gen = 1'b1;
    handshake(1, 32'd2000, 32'd6000);
    void'(send(1, 0, 32'd2101, 40, F_ACK));
    handshake(2, 32'd3000, 32'd7000);
    void'(send(2, 0, 32'd3001, 20, F_ACK));
    wait_idle();
    expect_true(held[0][0].size() == 2 && held[0][1].size() == 1 && held[1][0].size() == 1,
                "segments held before the contexts are lost");

    lose_context(0, 1);
    lose_context(1, 1);
    lose_context(2, 0);
    queue_timer(0, 0, EL_PTYPE_AGE_LOAD, 32'd0);
    id = send(1, 0, 32'd2051, 30, F_ACK);
    queue_timer(2, 0, EL_PTYPE_AGE_LOAD, 32'd0);
    wait_idle();
    expect_true(held[0][0].size() == 0 && held[0][1].size() == 0, "segment list freed by the aged load");
    expect_true(ctx_closing(0), "lost flow closed by its aged load");
    expect_true(held[1][0].size() == 0, "segment list freed by the next frame");
    expect_true(!ctx_closing(1) && ctx_store[1][EL_CTX_FLAGS_LSB+EL_CTXF_VALID] &&
                ctx_store[1][EL_CTX_GEN_LSB] == cur_gen, "next frame starts a new flow");
    expect_true(scanned(id, 1), "frame of the lost flow scanned");
    expect_true(ctx_closing(2), "lost flow without segments closed by its aged load");
    for (int f = 0; f < 3; f++)
      expect_true(!ctx_store[f][EL_CTX_LOST] && !ctx_store[f][EL_CTX_LOST_LIST],
                  $sformatf("lost marks of flow %0d cleared", f));
  endtask

  task automatic run_gen();
    int f;
    f = 3;
    handshake(f, 32'd1000, 32'd5000);
    void'(send(f, 0, 1001, 100, F_ACK));
    wait_idle();
    cur_gen = 1'b1;
    void'(send(f, 0, 32'd90000, 0, F_SYN));
    wait_idle();
  endtask

  // Records that el_fcache decided before a PARK reach el_tcp after it, far
  // more than the side lane holds, while the re-injected record that ends
  // the park is still on its way. First one flow, then three parked flows
  // whose records are interleaved with those of an open flow.
  int lane_full_cycles = 0;
  always @(posedge clk) begin
    if (rst_n && dut.u_park.side_count == (EL_TCP_SIDE_W + 1)'(EL_TCP_SIDE)) lane_full_cycles++;
  end

  task automatic run_sidelane();
    logic [31:0] isn[4];
    int diverted;
    for (int k = 0; k < 4; k++) begin
      isn[k] = 32'(1000 + 100000 * k);
      handshake(20 + k, isn[k], 32'(5000 + 100000 * k));
    end
    for (int k = 0; k < 3; k++) begin
      void'(send(20 + k, 0, isn[k] + 101, 100, F_ACK));
      void'(send(20 + k, 0, isn[k] + 201, 100, F_ACK));
    end
    wait_idle();
    delivery_delay = 60;
    delivery_depth = 32;
    park_keeps_decided = 1;

    // one flow, 24 segments behind its filler
    diverted = release_diverted;
    void'(send(20, 0, isn[0] + 1, 100, F_ACK));
    for (int i = 0; i < 24; i++) void'(send(20, 0, isn[0] + 301 + 32'(50 * i), 50, F_ACK));
    wait_idle();
    expect_true(release_diverted - diverted > EL_TCP_SIDE,
                $sformatf("one park diverts more records than the lane holds (%0d)",
                          release_diverted - diverted));

    // three parks at once beside an open flow
    diverted = release_diverted;
    for (int k = 1; k < 3; k++) void'(send(20 + k, 0, isn[k] + 1, 100, F_ACK));
    for (int i = 0; i < 10; i++) begin
      for (int k = 1; k < 4; k++) begin
        void'(send(20 + k, 0, isn[k] + ((k == 3) ? 32'd1 : 32'd301) + 32'(40 * i), 40, F_ACK));
      end
      void'(send(20, 0, isn[0] + 1501 + 32'(40 * i), 40, F_ACK));
    end
    wait_idle();
    expect_true(release_diverted - diverted > EL_TCP_SIDE,
                $sformatf("two parks divert more records than the lane holds (%0d)",
                          release_diverted - diverted));
    expect_true(lane_full_cycles != 0, "side lane full");
    $display("sidelane: lane full in %0d cycles, %0d records diverted in all", lane_full_cycles,
             release_diverted);
    delivery_delay = DELIVERY_DELAY;
    delivery_depth = DELIVERY_DEPTH;
    park_keeps_decided = 0;
  endtask

  task automatic final_check();
    for (int f = 0; f < FLOWS; f++) begin
      compare_lists("pbuf", f, seen_pbuf[2*f], want_pbuf[2*f]);
      compare_lists("pbuf", f, seen_pbuf[2*f+1], want_pbuf[2*f+1]);
      compare_lists("range", f, seen_rng[f], want_rng[f]);
      compare_lists("rsm", f, seen_rsm[f], want_rsm[f]);
      compare_lists("fc op", f, collapse_parks(seen_op[f]), collapse_parks(want_op[f]));
      compare_lists("event", f, seen_ev[f], want_ev[f]);
      if (pins[f] != 0) begin
        $display("ERROR: %s", $sformatf("flow %0d ends with %0d pins", f, pins[f]));
        errors++;
      end
    end
    seen_refused.sort();
    want_refused.sort();
    compare_lists("refused", 0, seen_refused, want_refused);
    untracked_pbuf.sort();
    untracked_want.sort();
    compare_lists("untracked", 0, untracked_pbuf, untracked_want);
    for (int c = 0; c < 9; c++) begin
      checks++;
      if (counts_seen[c] != counts_expected[c]) begin
        $display("ERROR: %s", $sformatf("counter %0d: got %0d want %0d", c, counts_seen[c], counts_expected[c]));
        errors++;
      end
    end
    for (int g = 0; g < 2; g++) begin
      checks++;
      if (gen_live[g] != gen_expected[g]) begin
        $display("ERROR: %s", $sformatf("generation %0d live flows: got %0d want %0d", g, gen_live[g], gen_expected[g]));
        errors++;
      end
    end
    foreach (pending_last[id]) begin
      checks++;
      if (pending_last[id] != 0) begin
        $display("ERROR: %s", $sformatf("frame %0d: last ranges and pending verdicts differ by %0d",
                                        id, pending_last[id]));
        errors++;
      end
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    void'($value$plusargs("flow=%d", trace_flow));
    foreach (m[i]) m[i] = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    case (test_name)
      "directed": run_directed();
      "cases": run_cases();
      "marks": run_marks();
      "epoch": run_epoch();
      "burst": run_burst();
      "random": run_random(2, 1500);
      "release": run_release(FLOWS);
      "error": run_error();
      "fin": run_fin();
      "refused": run_refused();
      "lost": run_lost();
      "lostctx": run_lostctx();
      "evfwd": run_evfwd();
      "ninth": run_ninth();
      "arrival": run_arrival();
      "findata": run_findata();
      "cmperr": run_cmperr();
      "reset": run_reset();
      "gen": run_gen();
      "sidelane": run_sidelane();
      "aging": run_aging();
      "rstdata": run_rstdata();
      "covered": run_covered();
      "retxwait": run_retxwait();
      default: begin
        $display("ERROR: %s", $sformatf("unknown test %s", test_name));
        errors++;
      end
    endcase
    wait_idle();
    final_check();
    if (errors != 0) begin
      $display("FAIL tb_el_tcp %s: %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("PASS tb_el_tcp %s: %0d checks", test_name, checks);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL tb_el_tcp %s: watchdog (idle %0d arrivals %0d priority %0d deliveries %0d shown %0d)",
             test_name, idle, arrivals.size(), priority_q.size(), deliveries.size(), presented);
    foreach (parked[i]) if (parked[i]) $display("flow %0d parked, %0d waiting", i, wait_list[i].size());
    $display("in %0d/%0d cl %0d/%0d dp %0d/%0d side %0d park %b/%b unpark %0d",
             dut.in_valid, dut.in_flow, dut.cl_valid, dut.cl_flow, dut.dp_valid, dut.dp_flow,
             dut.u_park.side_count, dut.u_park.park_valid, dut.u_park.park_parked, dut.unpark_valid);
    $fatal(1);
  end

endmodule
