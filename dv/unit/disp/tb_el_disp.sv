// ============================================================================
// tb_el_disp.sv : dispatcher unit test with engine and cache models
// ============================================================================

// Model variables update immediately inside clocked processes.
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off MULTIDRIVENPROC */
// The testbench checks only the record fields this unit fills.
/* verilator lint_off UNUSEDSIGNAL */
// Model arrays are indexed by port-width values.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_el_disp;

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam int ENGINES   = 16;
  localparam int JOB_W     = 115;
  localparam int END_W     = 59;
  localparam int RNG_W     = 147;
  localparam int FLOWS     = 24;
  localparam int PACKETS   = 1500;
  localparam int TABLE     = 3;
  localparam int WATCHDOG  = 300000;
  // the single-flow burst scans 45 ranges of 1,460 bytes in four DFAs on one engine
  localparam int BURST_WATCHDOG = 600000;
  // binding table row layout: 16 flows of 29 bits, hold count in the low 11
  localparam int BIND_W    = 29;
  localparam int HOLD_W    = 11;
  localparam int STORE     = 256 + 28;
  localparam int SPLITS    = 24;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic                     clk;
  logic                     rst_n;
  logic                     tcp_valid;
  logic                     tcp_ready;
  logic [RNG_W-1:0]         tcp_rng;
  logic                     fc_ctx_valid;
  logic                     fc_ctx_ready;
  logic                     fc_ctx_write;
  logic [10:0]              fc_ctx_flow;
  logic [63:0]              fc_ctx_mask;
  logic [511:0]             fc_ctx_data;
  logic                     fc_ctx_rvalid;
  logic [511:0]             fc_ctx_rdata;
  logic                     fc_op_valid;
  logic                     fc_op_ready;
  logic [2:0]               fc_op;
  logic [10:0]              fc_op_flow;
  logic [ENGINES-1:0]       dfa_valid;
  logic [ENGINES-1:0]       dfa_ready;
  logic [ENGINES*JOB_W-1:0] dfa_job;
  logic                     end_valid;
  logic                     end_ready;
  logic [END_W-1:0]         end_rec;
  logic                     act_valid;
  logic                     act_ready;
  logic [89:0]              act_done;
  logic [5:0]               gen_ndfa;
  logic [1:0]               gen_drain;
  logic [1:0]               gen_live;
  logic [1:0]               gen_busy;
  logic                     idle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  el_disp dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .tcp_valid    (tcp_valid),
      .tcp_ready    (tcp_ready),
      .tcp_rng      (tcp_rng),
      .fc_ctx_valid (fc_ctx_valid),
      .fc_ctx_ready (fc_ctx_ready),
      .fc_ctx_write (fc_ctx_write),
      .fc_ctx_flow  (fc_ctx_flow),
      .fc_ctx_mask  (fc_ctx_mask),
      .fc_ctx_data  (fc_ctx_data),
      .fc_ctx_rvalid(fc_ctx_rvalid),
      .fc_ctx_rdata (fc_ctx_rdata),
      .fc_op_valid  (fc_op_valid),
      .fc_op_ready  (fc_op_ready),
      .fc_op        (fc_op),
      .fc_op_flow   (fc_op_flow),
      .dfa_valid    (dfa_valid),
      .dfa_ready    (dfa_ready),
      .dfa_job      (dfa_job),
      .dfa_end_valid(end_valid),
      .dfa_end_ready(end_ready),
      .dfa_end      (end_rec),
      .act_valid    (act_valid),
      .act_ready    (act_ready),
      .act_done     (act_done),
      .gen_ndfa     (gen_ndfa),
      .gen_drain    (gen_drain),
      .gen_live     (gen_live),
      .gen_busy     (gen_busy),
      .idle         (idle)
  );

  // ==========================================================================
  // Model state
  // ==========================================================================
  typedef struct {
    int          pkt;
    int          flow;
    int          dir;
    int          dfa;
    int          tag;
    int          gen;
    int          epoch;
    int          engine;
    int          due;
    logic [15:0] end_state;
    int          len;
  } job_t;

  logic [511:0] ctx[2048];
  int           epoch_of[2048];
  // el_tcp restarts the first range of each direction of a new connection
  bit           restart_due[2048][2];
  int           pins[2048];
  // authoritative stream state: flow*8 + dir*4 + dfa
  logic [15:0]  latest[2048*8];
  bit           latest_known[2048*8];
  int           latest_epoch[2048*8];
  // engine tables
  int           resident[ENGINES][$];
  // evicted streams count as resident until their leave record is taken
  int           leaving[ENGINES][$];
  job_t         running[$];
  logic [END_W-1:0] end_queue[$];
  int           expected_jobs[int];
  int           packet_jobs_open[int];
  int           dones_expected;
  int           pkt_jobs_left[int];
  int           pkt_jobs_total[int];
  int           pkt_ranges[int];
  logic [31:0]  first_seq[int];
  int           packet_epoch[int];
  int           dones_seen;
  int           jobs_seen;
  int           errors;
  int           cycle;
  int           ctx_reads[$];
  // packets of each flow in the order their first range was taken
  int           flow_order[int][$];
  int           read_delay;
  // replace loads passed by a flow that stays idle
  localparam int IDLE_FLOW  = 500;
  localparam int IDLE_LOADS = 8;
  int           idle_checked;
  bit           idle_after;

  task automatic fail(input string what);
    if (errors < 10) $display("FAIL tb_el_disp: %s (cycle %0d)", what, cycle);
    errors++;
  endtask

  // The hot mode uses flow handles that a hash of the handle would put on
  // one engine, and long engine stalls.
  bit hot;
  int stall_left[ENGINES];

  function automatic int handle_of(input int index);
    return hot ? index * 17 : index;
  endfunction

  // Balance mode: cycles in which each engine holds a job
  bit balance;
  // Epochs mode: a new connection on one packet in four
  bit epochs;
  // Split mode: idle streams age out of the engines
  bit split_idle;
  // Reset mode: the stimulus stops for a reset in mid-traffic
  bit abort;
  int busy_cycles[ENGINES];
  int measured_cycles;

  always @(posedge clk) begin
    if (rst_n && balance && jobs_seen > 500 && tcp_valid) begin
      measured_cycles++;
      for (int e = 0; e < ENGINES; e++) if (eng_jobs[e] > 0) busy_cycles[e]++;
    end
  end

  // The hold count of a flow never wraps: it stays within what one flow
  // can hold, four jobs for the range being bound at the head, each range
  // in the store and the staged one, 12 jobs in the engine model, 2 end
  // records in the report queue and 8 resident streams, and a drop never
  // finds it zero.
  localparam int HOLD_MAX = 4 * (1 + STORE + 1) + 12 + 2 + 8;

  function automatic int holds_of(input int flow);
    logic [BIND_W*16-1:0] row;
    row = dut.u_bind.g_flop.ram_memory[flow / 16];
    return int'(row[(flow % 16)*BIND_W+:HOLD_W]);
  endfunction

  always @(posedge clk) begin
    if (rst_n && dut.bind_w_valid) begin
      if (dut.bind_w_drop && dut.bind_old_holds == 0) fail($sformatf("hold drop below zero for flow %0d", dut.bind_w_flow));
      if (dut.bind_new_holds > HOLD_MAX) fail($sformatf("flow %0d holds %0d", dut.bind_w_flow, dut.bind_new_holds));
    end
  end

  // Free-slot hand-out
  // Once a slot has been offered after reset, a packet never waits for one
  // while 18 or more slots are free: at most two sit in the prefetched pair,
  // so at least two groups of 16 keep the refill going every cycle.
  bit slot_offered;
  int slots_waited;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_offered <= 1'b0;
    end else begin
      if (dut.trk_slot_valid) slot_offered <= 1'b1;
      if (slot_offered && dut.dsp_in_valid && dut.bld_need_slot && !dut.trk_slot_valid) begin
        slots_waited++;
        if ($countones(dut.u_track.trk_used) <= 256 - 18)
          fail($sformatf("packet waited for a slot with %0d slots held", $countones(dut.u_track.trk_used)));
      end
    end
  end

  // An engine runs one job of a stream at a time, in the order taken
  function automatic bit queued_behind(input int index);
    for (int m = 0; m < index; m++) begin
      if (running[m].engine == running[index].engine && running[m].flow == running[index].flow &&
          running[m].dir == running[index].dir && running[m].dfa == running[index].dfa) return 1;
    end
    return 0;
  endfunction

  // engines on which a flow holds a job or a resident stream
  function automatic bit holds_on(input int flow, input int e);
    foreach (running[i]) if (running[i].flow == flow && running[i].engine == e) return 1;
    foreach (resident[e][i]) if (resident[e][i] / 8 == flow) return 1;
    foreach (leaving[e][i]) if (leaving[e][i] / 8 == flow) return 1;
    return 0;
  endfunction

  // ==========================================================================
  // Cache model
  // ==========================================================================
  // Reads return in order a few cycles later; writes merge by byte mask.
  always @(posedge clk) begin
    fc_ctx_ready  <= ($urandom_range(0, 3) != 0);
    fc_op_ready   <= ($urandom_range(0, 3) != 0);
    fc_ctx_rvalid <= 1'b0;
    if (rst_n && fc_ctx_valid && fc_ctx_ready) begin
      if (fc_ctx_write) begin
        for (int b = 0; b < 64; b++) begin
          if (fc_ctx_mask[b]) ctx[fc_ctx_flow][b*8+:8] = fc_ctx_data[b*8+:8];
        end
      end else begin
        ctx_reads.push_back(int'(fc_ctx_flow));
      end
    end
    if (ctx_reads.size() > 0 && $urandom_range(0, 2) == 0) begin
      fc_ctx_rvalid <= 1'b1;
      fc_ctx_rdata  <= ctx[ctx_reads.pop_front()];
    end
    if (rst_n && fc_op_valid && fc_op_ready) begin
      if (fc_op == 3'd0) pins[fc_op_flow]++;
      else if (fc_op == 3'd1) begin
        pins[fc_op_flow]--;
        if (pins[fc_op_flow] < 0) fail("unpin below zero");
      end else fail("unexpected cache operation");
    end
  end

  // ==========================================================================
  // Engine models
  // ==========================================================================
  // A job that finds its stream resident uses the live state. Otherwise its
  // start state must be the stream's latest end state, which is what the
  // last leave wrote back.
  // An engine holds a job from its take until its end record is taken: in
  // its window, a context or its output queue, twelve at most.
  int eng_jobs[ENGINES];
  int end_engine_queue[$];

  always @(posedge clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      if (eng_jobs[e] >= 12) begin
        dfa_ready[e] <= 1'b0;
      end else if (hot) begin
        // long stalls so that leaves meet jobs waiting at the engine
        if (stall_left[e] > 0) begin
          stall_left[e]--;
          dfa_ready[e] <= 1'b0;
        end else if ($urandom_range(0, 20) == 0) begin
          stall_left[e] = $urandom_range(5, 60);
          dfa_ready[e] <= 1'b0;
        end else begin
          dfa_ready[e] <= 1'b1;
        end
      end else begin
        dfa_ready[e] <= ($urandom_range(0, 2) != 0);
      end
    end
    if (rst_n) begin
      for (int e = 0; e < ENGINES; e++) begin
        if (dfa_valid[e] && dfa_ready[e]) begin
          logic [JOB_W-1:0] j;
          job_t r;
          int key;
          bit is_resident;
          j = dfa_job[e*JOB_W+:JOB_W];
          r.pkt   = int'(j[10:0]);
          r.flow  = int'(j[21:11]);
          r.dir   = int'(j[22]);
          r.dfa   = int'(j[24:23]);
          r.gen   = int'(j[80]);
          r.epoch = int'(j[88:81]);
          r.tag   = int'(j[114:107]);
          r.engine = e;
          r.len   = int'(j[47:36]);
          if (burst) begin
            // one byte a cycle, the jobs of an engine one after another
            r.due = ((eng_free[e] > cycle) ? eng_free[e] : cycle) + r.len;
            eng_free[e] = r.due;
          end else begin
            r.due = cycle + $urandom_range(2, 40);
          end
          r.end_state = 16'($urandom_range(1, 16383));
          key = r.flow * 8 + r.dir * 4 + r.dfa;
          jobs_seen++;
          for (int other = 0; other < ENGINES; other++) begin
            if (other != e && holds_on(r.flow, other)) begin
              fail($sformatf("flow %0d sent to engine %0d while it holds engine %0d", r.flow, e, other));
            end
          end
          is_resident = 0;
          foreach (resident[e][i]) if (resident[e][i] == key) is_resident = 1;
          foreach (leaving[e][i]) if (leaving[e][i] == key) is_resident = 1;
          // A job queued behind a running job of its stream starts from the
          // table entry that the running job's end writes.
          foreach (running[m]) begin
            if (running[m].engine == e && running[m].flow * 8 + running[m].dir * 4 + running[m].dfa == key) is_resident = 1;
          end
          if (j[89]) begin
            if (j[90]) fail("restart job with a saved state");
          end else if (!is_resident) begin
            if (idle_after && r.flow == IDLE_FLOW) idle_checked++;
            if (latest_known[key] && latest_epoch[key] == r.epoch) begin
              if (!j[90] || j[106:91] != latest[key]) begin
                fail($sformatf("stream %0d started from %h/%0d, latest %h", key, j[106:91], j[90], latest[key]));
              end
            end else if (j[90]) begin
              fail($sformatf("stream %0d has a saved state but none was written", key));
            end
          end
          if (!expected_jobs.exists(r.tag)) fail("job for an unknown slot");
          eng_jobs[e]++;
          pkt_jobs_left[r.pkt]++;
          pkt_jobs_total[r.pkt]++;
          running.push_back(r);
        end
      end
      // a draining slot's idle streams leave, as the engines age them out
      // Under the burst a stream leaves once idle for its engine's age
      // limit, as the engines age their tables.
      if (gen_drain[0] || split_idle || burst) begin
        for (int e = 0; e < ENGINES; e++) begin
          for (int k = 0; k < resident[e].size(); k++) begin
            bit busy_stream;
            int victim;
            logic [END_W-1:0] rec;
            victim = resident[e][k];
            busy_stream = 0;
            foreach (running[m]) begin
              if (running[m].engine == e && running[m].flow * 8 + running[m].dir * 4 + running[m].dfa == victim) busy_stream = 1;
            end
            if (!busy_stream && (burst ? (cycle - last_end[victim] > BURST_AGE) :
                                         ($urandom_range(0, 7) == 0))) begin
              rec = '0;
              rec[0] = 1'b1;
              rec[11:1] = 11'(victim / 8);
              rec[12] = 1'((victim / 4) % 2);
              rec[14:13] = 2'(victim % 4);
              rec[23:16] = 8'(latest_epoch[victim]);
              rec[39:24] = latest[victim];
              rec[47:40] = 8'(e);
              end_queue.push_back(rec);
              end_engine_queue.push_back(e);
              leaving[e].push_back(victim);
              resident[e].delete(k);
              break;
            end
          end
        end
      end
      // finish due jobs in order of due time, one stream's jobs in order
      for (int i = 0; i < running.size(); i++) begin
        if (running[i].due <= cycle && !queued_behind(i)) begin
          job_t r;
          int key;
          int e;
          bit is_resident;
          logic [END_W-1:0] rec;
          r = running[i];
          running.delete(i);
          e = r.engine;
          key = r.flow * 8 + r.dir * 4 + r.dfa;
          is_resident = 0;
          foreach (resident[e][k]) if (resident[e][k] == key) is_resident = 1;
          if (!is_resident) begin
            if (resident[e].size() >= TABLE) begin
              // Evict any stream with no job taken on this engine, starting
              // at a random entry: the engine's choice follows its table
              // index, not the age of the stream.
              int first;
              first = $urandom_range(0, resident[e].size() - 1);
              for (int n = 0; n < resident[e].size(); n++) begin
                bit busy_stream;
                int victim;
                int k;
                k = (first + n) % resident[e].size();
                victim = resident[e][k];
                busy_stream = 0;
                foreach (running[m]) begin
                  if (running[m].engine == e && running[m].flow * 8 + running[m].dir * 4 + running[m].dfa == victim) busy_stream = 1;
                end
                if (!busy_stream) begin
                  rec = '0;
                  rec[0] = 1'b1;
                  rec[11:1] = 11'(victim / 8);
                  rec[12] = 1'((victim / 4) % 2);
                  rec[14:13] = 2'(victim % 4);
                  rec[15] = 1'b0;
                  rec[23:16] = 8'(latest_epoch[victim]);
                  rec[39:24] = latest[victim];
                  rec[47:40] = 8'(e);
                  end_queue.push_back(rec);
                  end_engine_queue.push_back(e);
                  leaving[e].push_back(victim);
                  resident[e].delete(k);
                  break;
                end
              end
            end
            resident[e].push_back(key);
          end
          if (burst && r.flow != BURST_HEAVY_FLOW && cycle >= burst_start && cycle < burst_end)
            light_scanned += r.len;
          latest[key] = r.end_state;
          last_end[key] = cycle;
          latest_known[key] = 1;
          latest_epoch[key] = r.epoch;
          rec = '0;
          rec[0] = 1'b0;
          rec[11:1] = 11'(r.flow);
          rec[12] = 1'(r.dir);
          rec[14:13] = 2'(r.dfa);
          rec[15] = 1'(r.gen);
          rec[23:16] = 8'(r.epoch);
          rec[39:24] = r.end_state;
          rec[47:40] = 8'(r.tag);
          rec[58:48] = 11'(r.pkt);
          end_queue.push_back(rec);
              end_engine_queue.push_back(e);
          break;
        end
      end
    end
  end

  // end records: the stream's live state moves to the context only by a leave
  always @(posedge clk) begin
    if (!rst_n) begin
      end_valid <= 1'b0;
    end else begin
      if (end_valid && end_ready) begin
        if (!end_rec[0]) begin
          int tag;
          tag = int'(end_rec[47:40]);
          eng_jobs[end_engine_queue[0]]--;
          expected_jobs[tag]--;
          pkt_jobs_left[int'(end_rec[58:48])]--;
        end else begin
          int e;
          int key;
          e = int'(end_rec[43:40]);
          key = int'(end_rec[11:1]) * 8 + int'(end_rec[12]) * 4 + int'(end_rec[14:13]);
          foreach (leaving[e][i]) begin
            if (leaving[e][i] == key) begin
              leaving[e].delete(i);
              break;
            end
          end
        end
        void'(end_queue.pop_front());
        void'(end_engine_queue.pop_front());
        end_valid <= 1'b0;
      end else if (!end_valid && end_queue.size() > 0 && $urandom_range(0, 1) == 0) begin
        end_valid <= 1'b1;
        end_rec   <= end_queue[0];
      end
    end
  end

  // ==========================================================================
  // Done check
  // ==========================================================================
  int done_pkt_of_tag[int];

  always @(posedge clk) begin
    act_ready <= ($urandom_range(0, 2) != 0);
    if (rst_n && act_valid && act_ready) begin
      dones_seen++;
      if (!packet_jobs_open.exists(int'(act_done[10:0]))) begin
        fail("done for a packet not sent");
      end else begin
        int pkt;
        pkt = int'(act_done[10:0]);
        if (pkt_jobs_left[pkt] != 0) fail($sformatf("done for packet %0d with %0d jobs running", pkt, pkt_jobs_left[pkt]));
        if (pkt_jobs_total[pkt] != 4 * pkt_ranges[pkt]) fail($sformatf("packet %0d had %0d jobs for %0d ranges", pkt, pkt_jobs_total[pkt], pkt_ranges[pkt]));
        if (act_done[23] != 1'b0) fail("done generation");
        if (act_done[80:49] != first_seq[pkt]) fail("done sequence number");
        if (int'(act_done[88:81]) != packet_epoch[pkt]) fail("done epoch");
        if (!flow_order.exists(int'(act_done[21:11])) || flow_order[int'(act_done[21:11])].size() == 0) begin
          fail($sformatf("done for packet %0d of flow %0d, which has none open", pkt, act_done[21:11]));
        end else begin
          if (flow_order[int'(act_done[21:11])][0] != pkt)
            fail($sformatf("done for packet %0d of flow %0d before packet %0d", pkt, act_done[21:11],
                           flow_order[int'(act_done[21:11])][0]));
          void'(flow_order[int'(act_done[21:11])].pop_front());
        end
        pkt_jobs_total[pkt] = 0;
        packet_jobs_open.delete(pkt);
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  logic tcp_taken;
  always @(posedge clk) tcp_taken <= tcp_valid && tcp_ready;

  task automatic send_range(input int pkt, input int flow, input int dir, input logic [31:0] soff,
                            input bit restart, input bit last);
    @(negedge clk);
    tcp_rng = '0;
    tcp_rng[10:0]   = 11'(pkt);
    tcp_rng[21:11]  = 11'(flow);
    tcp_rng[22]     = 1'(dir);
    tcp_rng[33:23]  = 11'd54;
    tcp_rng[45:34]  = 12'(range_len);
    tcp_rng[77:46]  = soff;
    tcp_rng[78]     = 1'b0;
    tcp_rng[86:79]  = 8'(epoch_of[flow]);
    tcp_rng[87]     = restart || restart_due[flow][dir];
    restart_due[flow][dir] = 1'b0;
    tcp_rng[88]     = last;
    tcp_rng[113:89] = 25'(flow + 1000);
    tcp_rng[145:114] = soff + 32'h1000;
    tcp_valid = 1'b1;
    do @(negedge clk); while (!tcp_taken && !abort);
    tcp_valid = 1'b0;
  endtask

  task automatic run();
    for (int n = 0; n < PACKETS; n++) begin
      int flow;
      int dir;
      int pkt;
      int ranges;
      if (balance) begin
        // six heavy flows that a hash of the handle puts on engine 0, and
        // 120 light flows
        flow = ($urandom_range(0, 9) < 5) ? 17 * $urandom_range(1, 6) : 200 + $urandom_range(0, 119);
      end else begin
        flow = handle_of($urandom_range(0, hot ? 11 : FLOWS - 1));
      end
      dir  = $urandom_range(0, 1);
      pkt  = n % 2048;
      while (packet_jobs_open.exists(pkt) && !abort) @(posedge clk);
      if (abort) return;
      if ($urandom_range(0, epochs ? 3 : 60) == 0) begin
        epoch_of[flow] = (epoch_of[flow] + 1) % 64;
        restart_due[flow][0] = 1'b1;
        restart_due[flow][1] = 1'b1;
      end
      packet_jobs_open[pkt] = 1;
      ranges = ($urandom_range(0, 5) == 0) ? 2 : 1;
      pkt_ranges[pkt] = ranges;
      first_seq[pkt] = 32'(n * 100) + 32'h1000;
      packet_epoch[pkt] = epoch_of[flow];
      pkt_jobs_left[pkt] = 0;
      pkt_jobs_total[pkt] = 0;
      flow_order[flow].push_back(pkt);
      for (int r = 0; r < ranges; r++) begin
        send_range(pkt, flow, dir, 32'(n * 100), ($urandom_range(0, 30) == 0), r == ranges - 1);
      end
    end
  endtask

  // ==========================================================================
  // Split packets across an idle flow
  // ==========================================================================
  // The head range of a packet runs, its jobs end and the flow's streams age
  // out, so the flow holds nothing before the tail range comes. The tail is
  // then bound to the least-loaded engine, which may differ from the head's.
  // Light packets of other flows run meanwhile, so the loads differ.
  int split_moved;

  function automatic bit flow_idle(input int flow);
    foreach (running[i]) if (running[i].flow == flow) return 0;
    for (int e = 0; e < ENGINES; e++) if (holds_on(flow, e)) return 0;
    foreach (end_queue[i]) if (int'(end_queue[i][11:1]) == flow) return 0;
    return 1;
  endfunction

  task automatic send_light(input int pkt, input int flow);
    packet_jobs_open[pkt] = 1;
    pkt_ranges[pkt] = 1;
    first_seq[pkt] = 32'(pkt * 100) + 32'h1000;
    packet_epoch[pkt] = epoch_of[flow];
    pkt_jobs_left[pkt] = 0;
    pkt_jobs_total[pkt] = 0;
    flow_order[flow].push_back(pkt);
    send_range(pkt, flow, 0, 32'(pkt * 100), 1'b0, 1'b1);
  endtask

  task automatic split_packets();
    for (int i = 0; i < SPLITS; i++) begin
      int flow;
      int pkt;
      int head_engine;
      int tail_engine;
      int waited;
      flow = 300 + i % 6;
      pkt = 1000 + i;
      packet_jobs_open[pkt] = 1;
      pkt_ranges[pkt] = 2;
      first_seq[pkt] = 32'(pkt * 100) + 32'h1000;
      packet_epoch[pkt] = epoch_of[flow];
      pkt_jobs_left[pkt] = 0;
      pkt_jobs_total[pkt] = 0;
      flow_order[flow].push_back(pkt);
      send_range(pkt, flow, i % 2, 32'(pkt * 100), 1'b0, 1'b0);
      wait (pkt_jobs_total[pkt] == 4);
      head_engine = split_engine[pkt];
      waited = 0;
      while (!flow_idle(flow) || holds_of(flow) != 0) begin
        if (waited % 50 == 0) send_light(1100 + (i * 40 + waited / 50) % 900, 400 + $urandom_range(0, 40));
        @(posedge clk);
        waited++;
      end
      // the flow holds nothing while its packet is open
      if (holds_of(flow) != 0) fail($sformatf("flow %0d still holds %0d", flow, holds_of(flow)));
      send_range(pkt, flow, i % 2, 32'(pkt * 100 + 100), 1'b0, 1'b1);
      wait (pkt_jobs_total[pkt] == 8);
      tail_engine = split_engine[pkt];
      if (tail_engine != head_engine) split_moved++;
    end
  endtask

  // engine of the newest job of each packet
  int split_engine[int];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < ENGINES; e++) begin
        if (dfa_valid[e] && dfa_ready[e]) split_engine[int'(dfa_job[e*JOB_W+:11])] = e;
      end
    end
  end

  // ==========================================================================
  // Reset in mid-traffic
  // ==========================================================================
  // The stimulus stops while jobs run and flows hold their engines, the unit
  // and the models are reset, and the traffic starts again on the same flow
  // handles. A row of the binding table left from before the reset would
  // keep a hold that the end-of-test check of every flow's count finds.
  int held_at_reset;

  task automatic reset_mid();
    wait (jobs_seen > 300 && running.size() > 4);
    @(negedge clk);
    abort = 1'b1;
    held_at_reset = 0;
    for (int f = 0; f < FLOWS; f++) if (holds_of(f) != 0) held_at_reset++;
    rst_n = 1'b0;
    tcp_valid = 1'b0;
    @(negedge clk);
    running.delete();
    end_queue.delete();
    end_engine_queue.delete();
    ctx_reads.delete();
    for (int e = 0; e < ENGINES; e++) begin
      resident[e].delete();
      leaving[e].delete();
      eng_jobs[e] = 0;
    end
    for (int k = 0; k < 256; k++) expected_jobs[k] = 0;
    packet_jobs_open.delete();
    pkt_jobs_left.delete();
    pkt_jobs_total.delete();
    flow_order.delete();
    for (int f = 0; f < 2048; f++) begin
      ctx[f] = '0;
      pins[f] = 0;
      restart_due[f][0] = 1'b0;
      restart_due[f][1] = 1'b0;
    end
    for (int k = 0; k < 2048 * 8; k++) latest_known[k] = 0;
    repeat (5) @(negedge clk);
    abort = 1'b0;
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Replace load
  // ==========================================================================
  // Slot 0 is drained while jobs run and streams are resident. It must stay
  // busy until every job has ended and every stream has left, and after the
  // load no saved state of the old image may start a job.
  int replaces;
  bit drained_first;

  task automatic replace_load();
    int busy_seen;
    wait (jobs_seen > 40 * replaces + 60 && running.size() > 0);
    @(negedge clk);
    gen_drain = 2'b01;
    busy_seen = 0;
    do begin
      @(negedge clk);
      if (gen_busy[0]) busy_seen++;
    end while (gen_busy[0]);
    if (busy_seen == 0) fail("replace drain found the slot free while jobs were running");
    repeat (30) @(negedge clk);
    for (int k = 0; k < 2048 * 8; k++) latest_known[k] = 0;
    gen_drain = 2'b00;
    replaces++;
  endtask

  // Slot 0 is drained from the cycle after the first range is taken, when
  // nothing of the slot runs or is resident yet. The range may pass the
  // intake in the drain's first cycle and must keep the slot busy until its
  // jobs have ended (el_disp_chk).
  task automatic drain_first();
    wait (tcp_taken);
    @(negedge clk);
    gen_drain = 2'b01;
    do @(negedge clk); while (gen_busy[0]);
    repeat (30) @(negedge clk);
    for (int k = 0; k < 2048 * 8; k++) latest_known[k] = 0;
    gen_drain = 2'b00;
    drained_first = 1;
  endtask

  always @(negedge clk) begin
    if (rst_n && gen_drain[0] && !gen_busy[0]) begin
      int streams;
      streams = 0;
      for (int e = 0; e < ENGINES; e++) streams += resident[e].size() + leaving[e].size();
      if (running.size() != 0) fail("slot free with jobs running");
      if (streams != 0) fail($sformatf("slot free with %0d streams resident", streams));
      if (end_queue.size() != 0 || end_valid) fail("slot free with engine records waiting");
    end
  end

  // ==========================================================================
  // Single-flow burst
  // ==========================================================================
  // Fifteen light flows send ranges of 300 bytes, one every 160 cycles in
  // turn, and one heavy flow sends 45 ranges of 1,460 bytes back to back
  // after the first 16 light ones. The engine models scan one byte a cycle,
  // so the heavy flow's engine is busy for about 263,000 cycles. The light
  // ranges offered over 100,000 cycles from the burst on must be scanned in
  // that window, less what can still be in flight at its end.
  localparam int BURST_HEAVY_FLOW   = 290;
  localparam int BURST_LIGHT_FLOW   = 300;
  localparam int BURST_LIGHT_FLOWS  = 15;
  localparam int BURST_HEAVY_RANGES = 45;
  localparam int BURST_HEAVY_LEN    = 1460;
  localparam int BURST_LIGHT_LEN    = 300;
  localparam int BURST_LIGHT_RANGES = 640;
  localparam int BURST_GAP          = 160;
  localparam int BURST_DFAS         = 4;
  bit     burst;
  int     range_len;
  int     eng_free[ENGINES];
  int     burst_start;
  int     burst_end;
  int     burst_offered;
  int     burst_waits;
  longint light_scanned;
  int     last_end[2048*8];
  localparam int BURST_AGE = 768;

  task automatic send_sized(input int pkt, input int flow, input int len, input logic [31:0] soff);
    packet_jobs_open[pkt] = 1;
    pkt_ranges[pkt] = 1;
    first_seq[pkt] = soff + 32'h1000;
    packet_epoch[pkt] = epoch_of[flow];
    pkt_jobs_left[pkt] = 0;
    pkt_jobs_total[pkt] = 0;
    flow_order[flow].push_back(pkt);
    range_len = len;
    send_range(pkt, flow, 0, soff, 1'b0, 1'b1);
  endtask

  task automatic single_flow_burst();
    int start;
    int pkt;
    start = cycle;
    pkt = 0;
    burst_start = 1 << 30;
    burst_end = start + BURST_LIGHT_RANGES * BURST_GAP;
    for (int k = 0; k < BURST_LIGHT_RANGES; k++) begin
      while (cycle < start + k * BURST_GAP) @(negedge clk);
      if (cycle >= burst_start && start + k * BURST_GAP < burst_end) burst_offered++;
      send_sized(pkt, BURST_LIGHT_FLOW + k % BURST_LIGHT_FLOWS, BURST_LIGHT_LEN, 32'(k * BURST_LIGHT_LEN));
      pkt++;
      if (k == BURST_LIGHT_FLOWS) begin
        burst_start = cycle;
        burst_end = burst_start + 100000;
        for (int h = 0; h < BURST_HEAVY_RANGES; h++) begin
          send_sized(pkt, BURST_HEAVY_FLOW, BURST_HEAVY_LEN, 32'(h * BURST_HEAVY_LEN));
          pkt++;
        end
      end
    end
    range_len = 100;
  endtask

  always @(posedge clk) begin
    if (rst_n && burst && tcp_valid && !tcp_ready && cycle >= burst_start && cycle < burst_end)
      burst_waits++;
  end

  // ==========================================================================
  // Idle flow through replace loads
  // ==========================================================================
  // One flow sends in both directions, its streams leave under the first
  // image, and it then stays idle while slot 0 is drained eight times, with
  // other flows running under every image. Its next jobs must start from the
  // start state: the latest states known to the model are cleared at each
  // load, so a saved state of an older image fails the engine model.

  task automatic send_packet(input int pkt, input int flow, input int dir);
    packet_jobs_open[pkt] = 1;
    pkt_ranges[pkt] = 1;
    first_seq[pkt] = 32'(pkt * 100) + 32'h1000;
    packet_epoch[pkt] = epoch_of[flow];
    pkt_jobs_left[pkt] = 0;
    pkt_jobs_total[pkt] = 0;
    flow_order[flow].push_back(pkt);
    send_range(pkt, flow, dir, 32'(pkt * 100), 1'b0, 1'b1);
  endtask

  // other flows of slot 0 run under the current image
  task automatic image_traffic(inout int pkt);
    for (int n = 0; n < 12; n++) begin
      send_packet(pkt, 600 + n % 6, n / 6);
      pkt = (pkt + 1) % 2048;
    end
    wait (packet_jobs_open.size() == 0);
  endtask

  task automatic drain_slot();
    @(negedge clk);
    gen_drain = 2'b01;
    do @(negedge clk); while (gen_busy[0]);
    repeat (30) @(negedge clk);
    for (int k = 0; k < 2048 * 8; k++) latest_known[k] = 0;
    gen_drain = 2'b00;
    replaces++;
  endtask

  task automatic replace_idle();
    int pkt;
    pkt = 0;
    for (int n = 0; n < 4; n++) begin
      send_packet(pkt, IDLE_FLOW, n % 2);
      pkt++;
    end
    wait (packet_jobs_open.size() == 0);
    for (int load = 0; load < IDLE_LOADS; load++) begin
      image_traffic(pkt);
      drain_slot();
    end
    idle_after = 1'b1;
    for (int n = 0; n < 2; n++) begin
      send_packet(pkt, IDLE_FLOW, n);
      pkt++;
    end
    image_traffic(pkt);
  endtask

  // ==========================================================================
  // Image numbers in use
  // ==========================================================================
  // Slot 0 is drained after traffic under every one of its 64 image numbers
  // while its flows stay live. The last drain must keep the slot busy after
  // every stream has left, until the slot holds no live flow. The flows then
  // start new connections, and later drains go on as before.
  localparam int IMAGE_NUMBERS = 64;
  int full_held;

  function automatic int streams_in_engines();
    int streams;
    streams = 0;
    for (int e = 0; e < ENGINES; e++) streams += resident[e].size() + leaving[e].size();
    return streams;
  endfunction

  task automatic replace_full();
    int pkt;
    int waited;
    pkt = 0;
    for (int load = 1; load < IMAGE_NUMBERS; load++) begin
      image_traffic(pkt);
      drain_slot();
    end
    image_traffic(pkt);

    // every number has been used since the slot last held no flow
    @(negedge clk);
    gen_drain = 2'b01;
    waited = 0;
    while (running.size() != 0 || end_queue.size() != 0 || end_valid || streams_in_engines() != 0 ||
           waited < 100) begin
      @(negedge clk);
      waited++;
    end
    full_held = 0;
    repeat (500) begin
      @(negedge clk);
      if (gen_busy[0]) full_held++;
    end
    if (full_held != 500) fail($sformatf("slot read free in %0d cycles with every image number in use",
                                         500 - full_held));

    // the slot holds no live flow for a cycle: its flows have ended
    gen_live = 2'b10;
    @(negedge clk);
    gen_live = 2'b11;
    for (int f = 0; f < 2048; f++) begin
      epoch_of[f] = (epoch_of[f] + 1) % 64;
      restart_due[f][0] = 1'b1;
      restart_due[f][1] = 1'b1;
    end
    waited = 0;
    while (gen_busy[0] && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (gen_busy[0]) fail("slot still busy after its flows ended");
    repeat (30) @(negedge clk);
    for (int k = 0; k < 2048 * 8; k++) latest_known[k] = 0;
    gen_drain = 2'b00;
    replaces++;

    for (int load = 0; load < 4; load++) begin
      image_traffic(pkt);
      image_traffic(pkt);
      drain_slot();
    end
    image_traffic(pkt);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    rst_n     = 1'b0;
    tcp_valid = 1'b0;
    gen_ndfa  = 6'b011_100;
    gen_drain = 2'b00;
    gen_live  = 2'b11;
    cycle     = 0;
    hot = $test$plusargs("hot");
    balance = $test$plusargs("balance");
    epochs = $test$plusargs("epochs");
    split_idle = $test$plusargs("split_idle");
    burst = $test$plusargs("burst");
    range_len = 100;
    burst_offered = 0;
    burst_waits = 0;
    light_scanned = 0;
    burst_start = 1 << 30;
    burst_end = 1 << 30;
    abort = 1'b0;
    idle_after = 1'b0;
    idle_checked = 0;
    split_moved = 0;
    measured_cycles = 0;
    for (int e = 0; e < ENGINES; e++) busy_cycles[e] = 0;
    for (int f = 0; f < 2048; f++) begin
      ctx[f] = '0;
      epoch_of[f] = 0;
      restart_due[f][0] = 1'b0;
      restart_due[f][1] = 1'b0;
      pins[f] = 0;
    end
    for (int e = 0; e < ENGINES; e++) begin
      stall_left[e] = 0;
      eng_jobs[e] = 0;
      eng_free[e] = 0;
    end
    for (int k = 0; k < 256; k++) expected_jobs[k] = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    replaces = 0;
    if ($test$plusargs("replace")) begin
      fork
        run();
        begin
          replace_load();
          replace_load();
        end
      join
    end else if ($test$plusargs("reset_mid")) begin
      fork
        run();
        reset_mid();
      join
      run();
    end else if (split_idle) begin
      split_packets();
    end else if (burst) begin
      single_flow_burst();
    end else if ($test$plusargs("idle_loads")) begin
      replace_idle();
    end else if ($test$plusargs("image_numbers")) begin
      replace_full();
    end else if ($test$plusargs("drain_first")) begin
      fork
        run();
        drain_first();
      join
    end else begin
      run();
    end
    wait (packet_jobs_open.size() == 0);
    repeat (200) @(posedge clk);
    if (!idle) fail("not idle at the end");
    for (int f = 0; f < 2048; f++) begin
      int streams;
      streams = 0;
      for (int e = 0; e < ENGINES; e++) foreach (resident[e][i]) if (resident[e][i] / 8 == f) streams++;
      if (pins[f] != streams) fail($sformatf("flow %0d holds %0d pins for %0d resident streams", f, pins[f], streams));
    end
    // With no job in flight, a flow holds exactly its resident streams
    for (int f = 0; f < 2048; f++) begin
      int streams;
      streams = 0;
      for (int e = 0; e < ENGINES; e++) begin
        foreach (resident[e][i]) if (resident[e][i] / 8 == f) streams++;
        foreach (leaving[e][i]) if (leaving[e][i] / 8 == f) streams++;
      end
      if (holds_of(f) != streams) fail($sformatf("flow %0d holds %0d for %0d resident streams", f, holds_of(f), streams));
    end
    if (gen_busy != 2'b00 && !gen_drain[0]) begin
      int streams;
      streams = 0;
      for (int e = 0; e < ENGINES; e++) streams += resident[e].size();
      if (streams == 0) fail("generation slot busy with no stream resident");
    end
    if (jobs_seen == 0) fail("no job seen");
    if (balance) begin
      int least;
      longint total;
      least = measured_cycles;
      total = 0;
      for (int e = 0; e < ENGINES; e++) begin
        if (busy_cycles[e] < least) least = busy_cycles[e];
        total += busy_cycles[e];
      end
      $display("balance: %0d cycles measured, least busy engine holds a job in %0d (%0d%%)", measured_cycles,
               least, 100 * least / measured_cycles);
      for (int e = 0; e < ENGINES; e++) $write("%0d ", 100 * busy_cycles[e] / measured_cycles);
      $display("");
      if (measured_cycles < 1000) fail("balance window too short");
      // With flows bound by a hash of their handle, the heavy flows share
      // engine 0 and the other engines hold a job in 15 to 24% of the cycles.
      if (2 * least < measured_cycles) fail("an engine held no job in more than half of the cycles");
      // The offered load sets the mean busy share of the engines. Half of
      // the ranges belong to six flows, each bound to one engine, so the
      // engines of the heavy flows are busier than the rest. A spread by
      // load keeps the least busy engine within a quarter of the mean.
      $display("balance: mean busy share %0d%%, floor %0d%%", 100 * total / (ENGINES * measured_cycles),
               75 * total / (ENGINES * measured_cycles));
      if (4 * ENGINES * longint'(least) < 3 * total) fail("least busy engine below three quarters of the mean");
    end
    if ($test$plusargs("replace") && replaces != 2) fail($sformatf("%0d replace loads done", replaces));
    if ($test$plusargs("drain_first") && !drained_first) fail("drain at the first range not done");
    if ($test$plusargs("idle_loads")) begin
      $display("idle flow: %0d replace loads, %0d jobs checked after them", replaces, idle_checked);
      if (replaces != IDLE_LOADS) fail($sformatf("%0d replace loads done", replaces));
      if (idle_checked != 8) fail($sformatf("%0d jobs of the idle flow checked, expected 8", idle_checked));
    end
    if ($test$plusargs("image_numbers")) begin
      $display("image numbers: %0d replace loads, last held busy for %0d cycles", replaces, full_held);
      if (replaces != IMAGE_NUMBERS + 4) fail($sformatf("%0d replace loads done", replaces));
    end
    if (split_idle) begin
      $display("split packets: %0d of %0d tails bound to another engine than their head", split_moved, SPLITS);
      if (split_moved == 0) fail("no tail was bound to another engine than its head");
    end
    if ($test$plusargs("reset_mid")) begin
      $display("reset: %0d flows held an engine at the reset", held_at_reset);
      if (held_at_reset == 0) fail("no flow held an engine at the reset");
    end
    if (burst) begin
      longint offered_bytes;
      longint floor_bytes;
      // Each light engine can have one range scanning and one staged when
      // the window closes, so that much may still be unscanned.
      offered_bytes = longint'(burst_offered) * BURST_LIGHT_LEN * BURST_DFAS;
      floor_bytes = offered_bytes - 2 * BURST_LIGHT_FLOWS * BURST_LIGHT_LEN * BURST_DFAS;
      $display("burst: %0d light ranges offered in %0d cycles, %0d of %0d bytes scanned (floor %0d), intake waited %0d cycles",
               burst_offered, burst_end - burst_start, light_scanned, offered_bytes, floor_bytes, burst_waits);
      if (burst_offered < 600) fail("burst window holds too few light ranges");
      if (light_scanned < floor_bytes) fail("light flows not scanned at their offered rate during the burst");
    end
    if (slots_waited > 0) $display("slot hand-out: a packet waited %0d cycles with most slots held", slots_waited);
    if (errors == 0) $display("PASS tb_el_disp: %0d jobs, %0d done records", jobs_seen, dones_seen);
    else $fatal(1);
    $finish;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > (burst ? BURST_WATCHDOG : WATCHDOG)) begin
      $display("FAIL tb_el_disp: watchdog, %0d packets open, run=%0d endq=%0d ev=%0d er=%0d dv=%h tv=%0d tr=%0d av=%0d mirror_full=%0d opv=%0d", packet_jobs_open.size(), running.size(), end_queue.size(), end_valid, end_ready, dfa_valid, tcp_valid, tcp_ready, act_valid, dut.u_track.trk_mirror_full, fc_op_valid);
      $fatal(1);
    end
  end

endmodule
