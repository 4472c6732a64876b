// ============================================================================
// tb_el_fcache_run.svh : test modes, traffic, watchdog and end checks
// ============================================================================

  // ==========================================================================
  // Timers seen by el_tcp
  // ==========================================================================
  int hold_timers;
  int idle_timers;

  task automatic timer_record(delivery_t item);
    int ptype;
    int flow;
    int slot;
    ptype = field(item.record, EL_PKT_PTYPE_LSB, EL_PTYPE_W);
    flow  = flow_of_handle.exists(item.handle) ? flow_of_handle[item.handle] : -1;
    // a timeout delivered after a fill names its flow by the slot only
    slot  = int'(item.ctx[EL_CTX_SLOT_LSB+:EL_SLOT_W]);
    if (hold_release && slot_flow.exists(slot)) flow = slot_flow[slot];
    if (ptype == int'(EL_PTYPE_HOLD_TMO)) begin
      hold_timers++;
      if (flow < 0 || flow % 2 != 1) fail("hold timeout for a flow without held segments");
      else if (field(item.record, EL_PKT_AUX_LSB + EL_AUX_LOWSEQ_LSB, 32) != flow * 1000 + 7)
        fail($sformatf("flow %0d: hold timeout with a wrong lowest sequence", flow));
      else if (!hold_first_cycle.exists(flow)) begin
        hold_first_cycle[flow] = cycle;
        hold_first_now[flow]   = int'(now);
      end
    end else begin
      idle_timers++;
    end
  endtask

  // el_tcp ends a hold at a timeout of the segment it holds: the stub
  // clears the held count, and later timeouts of that segment are stale
  task automatic hold_end(delivery_t item);
    int flow;
    int slot;
    slot = int'(item.ctx[EL_CTX_SLOT_LSB+:EL_SLOT_W]);
    if (!slot_flow.exists(slot)) begin
      fail("hold timeout with a context of no known slot");
      return;
    end
    flow = slot_flow[slot];
    if (!hold_start_cycle.exists(flow) || hold_released.exists(flow)) return;
    if (item.ctx[EL_CTX_TCP0_LSB+EL_TCPS_HELD_LSB+:4] == 4'd0)
      fail($sformatf("flow %0d: hold timeout delivered with a context holding nothing", flow));
    hold_accepts[flow] = 1;
    hold_released[flow] = 1'b1;
    tcp_ctx_send(flow, item.handle, tcp_count[flow]);
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================
  task automatic send_packet(int flow, bit syn);
    lookup_item_t item;
    item.flow   = flow;
    item.record = make_record(flow, flow_sent[flow], KIND_PKT, EL_PTYPE_PKT, syn);
    flow_sent[flow]++;
    lookup_queue.push_back(item);
  endtask

  task automatic random_traffic(int count);
    int flow;
    int burst;
    int sent;
    sent = 0;
    while (sent < count) begin
      flow  = $urandom_range(0, flows_used - 1);
      burst = $urandom_range(1, 4);
      for (int index = 0; index < burst && sent < count; index++) begin
        send_packet(flow, (flow_sent[flow] == 0) || (flow_closing[flow] && $urandom_range(0, 3) == 0)
                    || ($urandom_range(0, 19) == 0));
        sent++;
      end
      while (lookup_queue.size() > 8) @(negedge clk);
    end
  endtask

  // ==========================================================================
  // Line rate: one new flow offered every LINE_RATE_CYCLES
  // ==========================================================================
  bit rate_on;
  int rate_start;
  int rate_last_accept;
  int rate_lookups;
  int rate_waits;
  int rate_waits_entry;
  int rate_waits_command;

  always @(posedge clk) begin
    if (rst_n && rate_on && fkey_valid) begin
      if (fkey_ready) begin
        rate_last_accept = cycle;
        rate_lookups++;
      end else begin
        rate_waits++;
        if (!u_dut.lookup_room) rate_waits_entry++;
        if (!u_dut.ctx_room) rate_waits_command++;
      end
    end
  end

  task automatic paced_flows(int first, int count, bit syn);
    for (int flow = first; flow < first + count; flow++) begin
      send_packet(flow, syn);
      repeat (LINE_RATE_CYCLES) @(negedge clk);
    end
  endtask

  // Every way is filled by the warm-up, so each later lookup misses and
  // evicts a written way. The returning flows come back with a HIT fill whose
  // context the stub el_tcp checks against every write accepted before.
  task automatic line_rate_run();
    int ways;
    int writes_before;
    real cycles_per_flow;
    ways = EL_FC_WAYS * EL_FC_SETS;
    paced_flows(0, ways, 1'b1);
    wait_delivered();
    writes_before = writes_seen;
    rate_start    = cycle;
    rate_on       = 1'b1;
    paced_flows(ways, 2 * ways, 1'b1);
    paced_flows(0, ways, 1'b0);
    while (lookup_queue.size() != 0 || fkey_valid) @(negedge clk);
    rate_on = 1'b0;
    cycles_per_flow = real'(rate_last_accept - rate_start + 1) / real'(rate_lookups);
    $display("line rate: %0d new-flow lookups in %0d cycles, %0.2f cycles per new flow, ",
             rate_lookups, rate_last_accept - rate_start + 1, cycles_per_flow,
             "lookups waited %0d cycles, %0d write-backs", rate_waits, writes_seen - writes_before);
    $display("  waits without a free miss entry %0d, without command queue room %0d",
             rate_waits_entry, rate_waits_command);
    if (rate_lookups != 3 * ways) fail($sformatf("%0d lookups measured, %0d sent", rate_lookups,
                                                 3 * ways));
    if (cycles_per_flow > real'(LINE_RATE_CYCLES))
      fail($sformatf("%0.2f cycles per new flow, at most %0d required", cycles_per_flow,
                     LINE_RATE_CYCLES));
    wait_delivered();
    // the last write-backs can leave after the last record is delivered
    for (int settle = 0; settle < 2000 && writes_seen - writes_before < 3 * ways; settle++)
      @(negedge clk);
    if (writes_seen - writes_before < 3 * ways)
      fail($sformatf("%0d write-backs for %0d evictions of written ways",
                     writes_seen - writes_before, 3 * ways));
  endtask

  // ==========================================================================
  // Progress and watchdog
  // ==========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "FAIL: tb_el_fcache %s, cycle limit", case_name);
    end
    if (!traffic_done && cycle - last_progress > PROGRESS_LIMIT) begin
      $display("FAIL: tb_el_fcache %s, no delivery for %0d cycles", case_name, PROGRESS_LIMIT);
      dump_state();
      $fatal(1, "FAIL: tb_el_fcache %s, watchdog", case_name);
    end
  end

  task automatic dump_state();
    for (int owner = 0; owner < EL_FC_OWNERS; owner++) begin
      if (u_dut.u_pipe.view_state[owner*EL_FCM_W+:EL_FCM_W] != 0)
        $display("  owner %0d state %0d count %0d due %0d", owner,
                 u_dut.u_pipe.view_state[owner*EL_FCM_W+:EL_FCM_W],
                 u_dut.u_pipe.view_count[owner*EL_FC_COUNT_W+:EL_FC_COUNT_W],
                 u_dut.u_pipe.u_own.own_due[owner]);
    end
    for (int victim = 0; victim < EL_FC_VICTIMS; victim++)
      $display("  victim %0d state %0d lent %0d ready %0d", victim,
               u_dut.u_pipe.vview_state[victim*2+:2], u_dut.u_pipe.vview_lent[victim],
               u_dut.u_pipe.victim_data_ready[victim]);
    $display("  cmdq %0d reqq %0d answers %0d lookups queued %0d inbox %0d free nodes %0d",
             u_dut.cmd_count, u_dut.reqq_count, answers.size(), lookup_queue.size(),
             tcp_inbox.size(), u_dut.u_pipe.free_nodes);
    foreach (handle_pins[handle]) if (handle_pins[handle] != 0)
      $display("  handle %0d pins %0d flow %0d", handle, handle_pins[handle],
               flow_of_handle[handle]);
  endtask

  // Counters
  int hits_counted;
  int misses_counted;
  int evicts_counted;
  always @(posedge clk) begin
    if (rst_n) begin
      hits_counted   <= hits_counted + int'(cnt_inc[0]);
      misses_counted <= misses_counted + int'(cnt_inc[1]);
      evicts_counted <= evicts_counted + int'(cnt_inc[2]);
    end
  end

  // Time base
  initial begin : time_base
    int divider;
    tick = 1'b0;
    now  = '0;
    divider = 0;
    forever begin
      @(negedge clk);
      divider++;
      tick = (divider % 4) == 0;
      if (tick) now = now + 1'b1;
    end
  end

  // ==========================================================================
  // Hold timeouts at the stated pace
  // ==========================================================================
  // A pass of the resident sweep over the 2,048 entries takes at most 16,384
  // cycles whatever SWEEP_RATE is, and a hold timeout is raised at most two
  // passes and one tick after it falls due. Issue, delivery and the stub's
  // inbox may add HOLD_MARGIN cycles.
  localparam int HOLD_PASS_CYCLES = 16384;
  localparam int TICK_CYCLES = 4;
  localparam int HOLD_MARGIN = 200;
  localparam int HOLD_LATE = 2 * HOLD_PASS_CYCLES + TICK_CYCLES + HOLD_MARGIN;

  function automatic int hold_deadline(int flow);
    return hold_start_cycle[flow] + int'(cfg_hold_timeout) * TICK_CYCLES + HOLD_LATE;
  endfunction

  // Waits until every holding flow has had its first hold timeout or has
  // passed its deadline. Timers alone leave long gaps between deliveries, so
  // the wait keeps the watchdog quiet and bounds itself.
  task automatic hold_wait();
    int last_deadline;
    bit waiting;
    last_deadline = 0;
    foreach (hold_start_cycle[flow])
      if (hold_deadline(flow) > last_deadline) last_deadline = hold_deadline(flow);
    do begin
      @(negedge clk);
      last_progress = cycle;
      waiting = 1'b0;
      foreach (hold_start_cycle[flow]) if (!hold_first_cycle.exists(flow)) waiting = 1'b1;
    end while (waiting && cycle <= last_deadline);
  endtask

  task automatic hold_check();
    int late;
    int latest;
    latest = 0;
    if (hold_start_cycle.size() == 0) fail("no flow held a segment");
    foreach (hold_start_cycle[flow]) begin
      if (!hold_first_cycle.exists(flow)) begin
        fail($sformatf("flow %0d: no hold timeout %0d cycles after the hold began", flow,
                       cycle - hold_start_cycle[flow]));
        continue;
      end
      if (hold_first_now[flow] - hold_start_now[flow] < int'(cfg_hold_timeout))
        fail($sformatf("flow %0d: hold timeout after %0d ticks, HOLD_TIMEOUT is %0d", flow,
                       hold_first_now[flow] - hold_start_now[flow], cfg_hold_timeout));
      late = hold_first_cycle[flow] - hold_start_cycle[flow] - int'(cfg_hold_timeout) * TICK_CYCLES;
      if (late > latest) latest = late;
      if (hold_first_cycle[flow] > hold_deadline(flow))
        fail($sformatf("flow %0d: hold timeout %0d cycles late, at most %0d allowed", flow, late,
                       HOLD_LATE));
    end
    $display("hold timeouts: %0d flows, SWEEP_RATE %0d, latest %0d cycles after it fell due",
             hold_start_cycle.size(), cfg_sweep_rate, latest);
  endtask

  // ==========================================================================
  // Hold timers of evicted flows
  // ==========================================================================
  // Holding flows are evicted by flows that hold nothing and do not return,
  // or return once and are evicted again. Each must have its hold ended by
  // exactly one timeout, within the bound of the resident timers, and most
  // of those timeouts come through a lookup of the flow. With more holding
  // flows than ways, every flow that holds nothing still passes the cache
  // within FILL_WAIT_LIMIT cycles, far below the hold timeout.
  localparam int CACHE_WAYS = EL_FC_SETS * EL_FC_WAYS;
  localparam int FILL_WAIT_LIMIT = 4000;
  int hold_sets;
  int hold_flows;
  int evict_rounds;
  int offchip_peak;

  task automatic paced_wait();
    while (packets_left() != 0 || lookup_queue.size() != 0) begin
      @(negedge clk);
      last_progress = cycle;
    end
  endtask

  task automatic evict_stream(int first, int per_set);
    for (int round = 0; round < per_set; round++)
      for (int set_index = 0; set_index < hold_sets; set_index++) begin
        int flow;
        flow = first + 2 * (round * hold_sets + set_index);
        flow_create(flow, set_index);
        send_packet(flow, 1'b1);
      end
    paced_wait();
  endtask

  // holding flows whose context is in the table only, sampled
  always @(posedge clk) begin
    if (hold_release && rst_n && cycle % 32 == 0) begin
      int off;
      off = 0;
      foreach (hold_start_cycle[flow])
        if (!hold_released.exists(flow) && !(table_onchip.exists(flow) && table_onchip[flow]))
          off++;
      if (off > offchip_peak) offchip_peak <= off;
    end
  end

  // Flows that return after their eviction and end their hold on chip give
  // up their off-chip entries at the resident sweep's next visits, so no
  // hold load names their slot later than two passes after the hold ended.
  int hold_end_cycle[int];

  task automatic hold_end_on_chip();
    int last_due;
    int ended;
    for (int index = 0; index < hold_flows; index++) begin
      ended = 2 * index + 1;
      hold_released[ended]  = 1'b1;
      hold_accepts[ended]   = 1;
      hold_end_cycle[ended] = cycle;
      send_packet(ended, 1'b0);
    end
    paced_wait();
    last_due = 0;
    foreach (hold_start_cycle[flow])
      if (hold_deadline(flow) > last_due) last_due = hold_deadline(flow);
    while (cycle <= last_due) begin
      @(negedge clk);
      last_progress = cycle;
    end
    foreach (hold_request_last[slot]) begin
      if (!slot_flow.exists(slot) || !hold_end_cycle.exists(slot_flow[slot])) continue;
      ended = slot_flow[slot];
      if (hold_request_last[slot] > hold_end_cycle[ended] + 2 * HOLD_PASS_CYCLES + HOLD_MARGIN)
        fail($sformatf("flow %0d: hold load %0d cycles after its hold ended on chip", ended,
                       hold_request_last[slot] - hold_end_cycle[ended]));
    end
    $display("hold_evict_end: %0d hold loads, %0d flows ended on chip", hold_loads + hold_drops,
             hold_end_cycle.size());
  endtask

  // While the holds begin, el_tcp takes a packet record only every
  // STALL_PACE cycles for STALL_CYCLES, as when el_rsm holds it back, and
  // flows that hold nothing keep the delivery queue full meanwhile. The
  // hold timers must still start within a resident pass.
  localparam int STALL_PACE = 150;
  localparam int STALL_CYCLES = 50000;
  localparam int STALL_FLOWS = 128;
  int stall_steps;
  bit stall_on;

  always @(posedge clk) if (stall_on && u_dut.u_sweep.step_valid && u_dut.u_sweep.step_ready) stall_steps++;

  task automatic hold_stall();
    int start;
    for (int index = 0; index < STALL_FLOWS; index++) begin
      flow_create(300000 + 2 * index, index % hold_sets);
      send_packet(300000 + 2 * index, 1'b1);
    end
    paced_wait();
    tcp_pace = STALL_PACE;
    stall_on = 1'b1;
    start = cycle;
    while (cycle - start < STALL_CYCLES) begin
      if (lookup_queue.size() < 8) send_packet(300000 + 2 * $urandom_range(0, STALL_FLOWS - 1), 1'b0);
      @(negedge clk);
      last_progress = cycle;
    end
    stall_on = 1'b0;
    tcp_pace = 0;
    paced_wait();
    $display("hold_evict_stall: %0d resident sweep steps in %0d cycles with el_tcp held back",
             stall_steps, STALL_CYCLES);
    if (stall_steps < STALL_CYCLES / (2 * HOLD_PASS_CYCLES / EL_FC_SETS / EL_FC_WAYS))
      fail($sformatf("the resident sweep took %0d steps in %0d cycles", stall_steps, STALL_CYCLES));
  endtask

  task automatic hold_evict_run();
    int lookups;
    for (int index = 0; index < hold_flows; index++) begin
      flow_create(2 * index + 1, index % hold_sets);
      send_packet(2 * index + 1, 1'b1);
    end
    paced_wait();
    if (test_name == "hold_evict_stall") hold_stall();
    evict_stream(100000, evict_rounds);
    if (test_name == "hold_evict_end") begin
      hold_end_on_chip();
      return;
    end
    if (test_name == "hold_evict_return") begin
      // half the flows come back with the same segment held, then leave again
      for (int index = 0; index < hold_flows; index += 2) send_packet(2 * index + 1, 1'b0);
      paced_wait();
      evict_stream(200000, evict_rounds);
    end
    hold_wait();
    hold_check();
    lookups = 0;
    foreach (hold_start_cycle[flow]) begin
      if (!hold_accepts.exists(flow))
        fail($sformatf("flow %0d: hold never ended by a timeout", flow));
      foreach (lookup_creates[flow][index]) if (!lookup_creates[flow][index]) lookups++;
    end
    if (hold_start_cycle.size() != hold_flows)
      fail($sformatf("%0d of %0d flows held a segment", hold_start_cycle.size(), hold_flows));
    $display("hold_evict: %0d flows, %0d lookups without create, at most %0d held off chip at once",
             hold_flows, lookups, offchip_peak);
    $display("hold_evict: longest wait of a packet record %0d cycles", fill_wait_max);
    if (lookups < hold_flows / 2) fail($sformatf("only %0d lookups without create", lookups));
    if (test_name == "hold_evict_many" && offchip_peak < hold_flows - CACHE_WAYS)
      fail($sformatf("at most %0d holding flows off chip at once", offchip_peak));
    if (fill_wait_max > FILL_WAIT_LIMIT)
      fail($sformatf("a packet record waited %0d cycles, at most %0d allowed", fill_wait_max,
                     FILL_WAIT_LIMIT));
    if (test_name == "hold_evict_rate0" && idle_timers != 0)
      fail($sformatf("%0d idle timeouts with SWEEP_RATE 0", idle_timers));
  endtask

  // ==========================================================================
  // Quiesce of the resident sweep
  // ==========================================================================
  // Once drained under quiesce the unit must stay idle, with no sweep step,
  // no context read for the sweep and no timer record, and the cursor must
  // hold. After the quiesce clears, the sweep resumes at the entry where it
  // stopped and the hold timeouts that fell due meanwhile are raised.
  localparam int QUIESCE_HOLD = 20000;

  task automatic quiesce_run();
    int stop_flow;
    int timers_before;
    int holds_before;
    int reads;
    int steps;
    int busy;
    int resume_wait;
    random_traffic(packets_total);
    wait_delivered();
    repeat (20000) begin
      @(negedge clk);
      last_progress = cycle;
    end
    if (hold_timers == 0) fail("no hold timeout before the quiesce");
    drain();
    stop_flow     = int'(u_dut.u_sweep.step_flow);
    timers_before = timers_seen;
    holds_before  = hold_timers;
    reads = 0;
    steps = 0;
    busy  = 0;
    repeat (QUIESCE_HOLD) begin
      @(negedge clk);
      last_progress = cycle;
      if (u_dut.u_sweep.read_valid) reads++;
      if (u_dut.u_sweep.step_valid) steps++;
      if (!idle) busy++;
    end
    if (reads != 0 || steps != 0 || busy != 0)
      fail($sformatf("%0d sweep reads, %0d step cycles and %0d busy cycles while quiesced", reads,
                     steps, busy));
    if (timers_seen != timers_before) fail("timer record delivered while quiesced");
    if (int'(u_dut.u_sweep.step_flow) != stop_flow) fail("sweep cursor moved while quiesced");

    quiesce = 1'b0;
    resume_wait = 0;
    while (!(u_dut.u_sweep.step_valid && u_dut.u_sweep.step_ready) && resume_wait < 100) begin
      @(posedge clk);
      resume_wait++;
    end
    if (resume_wait >= 100) fail("sweep did not resume after the quiesce");
    else if (int'(u_dut.u_sweep.step_flow) != stop_flow)
      fail($sformatf("sweep resumed at entry %0d, stopped at entry %0d", u_dut.u_sweep.step_flow,
                     stop_flow));
    repeat (2 * HOLD_PASS_CYCLES) begin
      @(negedge clk);
      last_progress = cycle;
      if (hold_timers > holds_before) break;
    end
    if (hold_timers == holds_before) fail("no hold timeout after the quiesce");
    $display("quiesce: stopped at entry %0d, resumed after %0d cycles", stop_flow, resume_wait);
  endtask

  // ==========================================================================
  // Drain and end checks
  // ==========================================================================
  function automatic int packets_left();
    int total;
    total = 0;
    foreach (flow_sent[flow]) total += flow_sent[flow] - flow_next[flow];
    return total;
  endfunction

  function automatic int pins_held();
    int total;
    total = 0;
    foreach (handle_pins[handle]) total += handle_pins[handle];
    return total;
  endfunction

  task automatic drain();
    int quiet;
    quiet = 0;
    quiesce = 1'b1;
    while (quiet < 200) begin
      @(negedge clk);
      if (packets_left() == 0 && pins_held() == 0 && chains_open == 0 && idle &&
          lookup_queue.size() == 0 && reinject_queue.size() == 0 && unpin_queue.size() == 0 &&
          disp_op_queue.size() == 0 && act_job_queue.size() == 0 && disp_job_queue.size() == 0)
        quiet++;
      else quiet = 0;
    end
  endtask

  task automatic finish_test();
    traffic_done = 1'b1;
    if (hits_counted + misses_counted == 0) fail("no lookup counted");
    // a refused AGE_LOAD names no flow, so it is counted in total only
    begin
      int owed;
      owed = 0;
      foreach (refusals_owed[flow]) owed += refusals_owed[flow];
      if (owed != age_refused)
        fail($sformatf("%0d refusals never delivered, %0d AGE_LOAD refusals", owed, age_refused));
    end
    // every error answer fails exactly the record whose lookup it answers
    begin
      int owed;
      owed = 0;
      foreach (errors_owed[flow]) owed += errors_owed[flow];
      if (owed != age_errors)
        fail($sformatf("%0d error answers never delivered, %0d AGE_LOAD errors", owed, age_errors));
    end
    $display("tb_el_fcache %s: %0d delivered, %0d hits, %0d misses, %0d evictions", case_name,
             delivered, hits_counted, misses_counted, evicts_counted);
    $display("  parks %0d, closes %0d, refused %0d, timers %0d, hold %0d, idle %0d", parks_done,
             closes_done, refused_seen, timers_seen, hold_timers, idle_timers);
    $display("  write-backs %0d, evictions without a write-back %0d", writes_seen, clean_drops);
    begin
      int answers_failed;
      int records_failed;
      answers_failed = 0;
      records_failed = age_errors;
      foreach (error_answers[flow]) answers_failed += error_answers[flow];
      foreach (error_records[flow]) records_failed += error_records[flow];
      $display("  error answers %0d, records failed %0d", answers_failed, records_failed);
    end
    if (errors != 0) $fatal(1, "FAIL: tb_el_fcache %s, %0d errors", case_name, errors);
    $display("PASS: tb_el_fcache %s", case_name);
    $finish;
  endtask

  // ==========================================================================
  // Coverage of the directed cases, seen inside the pipeline
  // ==========================================================================
  int cover_fill_l1;
  int cover_fill_l2;
  int cover_replay_join;
  int cover_park_join;
  int cover_take_back;
  int cover_held;
  int cover_miss_full;
  int cover_pass_miss;
  int cover_side_lane;
  int miss_open[int];

  always @(posedge clk) begin
    if (rst_n && u_dut.u_pipe.l3_valid) begin
      if (u_dut.u_pipe.u_credit.l3_kind == EL_FCO_FILL && u_dut.u_pipe.w_tag_we) begin
        if (u_dut.u_pipe.l2_valid && u_dut.u_pipe.l2_kind == EL_FCO_LOOKUP &&
            u_dut.u_pipe.l2_set == u_dut.u_pipe.l3_set)
          cover_fill_l2++;
        if (u_dut.l1_valid && u_dut.l1_op[EL_FCP_KIND_LSB+:EL_FCO_W] == EL_FCO_LOOKUP &&
            u_dut.l1_op[EL_FCP_SET_LSB+:EL_CACHE_SET_W] == u_dut.u_pipe.l3_set)
          cover_fill_l1++;
      end
      if (u_dut.u_pipe.w_vic_we && u_dut.u_pipe.w_vic_state == EL_FCV_DRAINED) cover_take_back++;
      if (u_dut.u_pipe.w_own_we && u_dut.u_pipe.w_own_state == EL_FCM_HELD &&
          u_dut.u_pipe.u_credit.l3_kind != EL_FCO_LOOKUP)
        cover_held++;
      if (u_dut.u_pipe.u_credit.l3_kind == EL_FCO_LOOKUP && u_dut.u_pipe.w_push &&
          u_dut.u_pipe.w_own_state == EL_FCM_REPLAY)
        cover_replay_join++;
      if (u_dut.u_pipe.u_credit.l3_kind == EL_FCO_LOOKUP && u_dut.u_pipe.w_push &&
          u_dut.u_pipe.w_own_state == EL_FCM_PARKED)
        cover_park_join++;
    end
    if (rst_n && fkey_valid && !u_dut.lookup_room) cover_miss_full++;
    if (rst_n && ftbl_req_valid && ftbl_req_ready && ftbl_req_kind == EL_FTQ_LOOKUP)
      miss_open[int'(ftbl_req_fp[EL_CACHE_SET_W-1:0])] =
          (miss_open.exists(int'(ftbl_req_fp[EL_CACHE_SET_W-1:0])) ?
           miss_open[int'(ftbl_req_fp[EL_CACHE_SET_W-1:0])] : 0) + 1;
    if (rst_n && ftbl_rsp_valid && ftbl_rsp_ready && ftbl_rsp_kind == EL_FTQ_LOOKUP) begin
      for (int index = 0; index < 1; index++) begin
        int set_index;
        set_index = int'(u_dut.u_pipe.own_set[int'(ftbl_rsp_tag[EL_FC_OWNER_W-1:0]) *
                                              EL_CACHE_SET_W+:EL_CACHE_SET_W]);
        if (miss_open.exists(set_index) && miss_open[set_index] > 0) miss_open[set_index]--;
      end
    end
    if (rst_n && tcp_valid && tcp_ready && tcp_status == EL_LKS_HIT &&
        miss_open.exists(int'(tcp_flow[EL_FLOW_W-1:EL_FC_WAY_W])) &&
        miss_open[int'(tcp_flow[EL_FLOW_W-1:EL_FC_WAY_W])] > 0)
      cover_pass_miss++;
  end

  task automatic require(string name, int count);
    if (count == 0) fail($sformatf("case %s not reached", name));
    else $display("  %s reached %0d times", name, count);
  endtask

  // ==========================================================================
  // Reset in mid-traffic: on-chip state is lost, the table keeps its slots
  // ==========================================================================
  task automatic block_reset();
    logic [EL_CTX_W-1:0] ctx;
    in_reset = 1'b1;
    epoch++;
    resets_done++;
    rst_n = 1'b0;
    tcp_inbox.delete();
    repeat (4) @(negedge clk);
    lookup_queue.delete();
    reinject_queue.delete();
    disp_op_queue.delete();
    rsm_op_queue.delete();
    unpin_queue.delete();
    disp_job_queue.delete();
    act_job_queue.delete();
    tcp_inbox.delete();
    answers.delete();
    age_queue.delete();
    hold_queue.delete();
    probe_expect.delete();
    side_lane.delete();
    reinjects_left.delete();
    handle_pins.delete();
    flow_of_handle.delete();
    refusals_owed.delete();
    error_answers.delete();
    errors_owed.delete();
    error_records.delete();
    age_refused = 0;
    age_errors = 0;
    chains_open = 0;
    parks_active = 0;
    disp_read_seen = 1'b0;
    foreach (flow_sent[flow]) begin
      flow_next[flow]    = flow_sent[flow];
      flow_parked[flow]  = 1'b0;
      flow_closing[flow] = 1'b0;
      flow_handle[flow]  = -1;
      table_onchip[flow] = 1'b0;
      ctx = (table_live.exists(flow) && table_live[flow]) ? table_ctx[flow] : '0;
      tcp_count[flow]     = int'(ctx[31:0]);
      tcp_accepted[flow]  = int'(ctx[31:0]);
      act_count[flow]     = int'(ctx[EL_CTX_ACT_LSB+:6]);
      act_accepted[flow]  = int'(ctx[EL_CTX_ACT_LSB+:6]);
      disp_count[flow]    = int'(ctx[EL_CTX_STATES0_LSB+:32]);
      disp_accepted[flow] = int'(ctx[EL_CTX_STATES0_LSB+:32]);
    end
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    last_progress = cycle;
  endtask

  int resets_done;

  // ==========================================================================
  // Held pins for the all-ways-pinned case
  // ==========================================================================
  bit pins_frozen;

  // ==========================================================================
  // Test body
  // ==========================================================================
  string test_name;

  task automatic setup_flows(int count, int sets);
    for (int flow = 0; flow < count; flow++) begin
      flow_create(flow, (sets >= EL_FC_SETS) ? $urandom_range(0, EL_FC_SETS - 1) :
                  (7 + 37 * (flow % sets)) % EL_FC_SETS);
    end
    flows_used = count;
  endtask

  task automatic wait_delivered();
    while (packets_left() != 0) @(negedge clk);
  endtask

  // ==========================================================================
  // Refusal of a lookup with later records waiting behind it
  // ==========================================================================
  // Each case sends four records of an unknown flow back to back, so that
  // the last three wait behind the first lookup. Every record takes its own
  // outcome: a refused record is delivered without a flow, and the record
  // after it repeats the lookup with its own create flag.
  task automatic refuse_case(int flow, int refusals, bit syn0, bit syn1, bit syn2, bit syn3,
                             logic [EL_LKS_W-1:0] status0, logic [EL_LKS_W-1:0] status1,
                             logic [EL_LKS_W-1:0] status2, logic [EL_LKS_W-1:0] status3,
                             bit create0, bit create1, bit create2);
    int expect_status[4];
    bit expect_create[$];
    int first;
    expect_status = '{int'(status0), int'(status1), int'(status2), int'(status3)};
    expect_create = '{create0, create1};
    if (status2 != EL_LKS_HIT) expect_create.push_back(create2);
    force_full[flow] = refusals;
    first = delivered_log.size();
    send_packet(flow, syn0);
    send_packet(flow, syn1);
    send_packet(flow, syn2);
    send_packet(flow, syn3);
    wait_delivered();
    for (int index = first; index < delivered_log.size(); index++) begin
      if (delivered_log[index].flow == flow) begin
        if (delivered_log[index].serial > 3) continue;
        if (delivered_log[index].status != expect_status[delivered_log[index].serial])
          fail($sformatf("flow %0d: record %0d delivered with status %0d, %0d expected", flow,
                         delivered_log[index].serial, delivered_log[index].status,
                         expect_status[delivered_log[index].serial]));
        refuse_checked++;
      end
    end
    if (lookup_creates[flow] != expect_create)
      fail($sformatf("flow %0d: %0d table lookups with create flags %p, %p expected", flow,
                     lookup_creates[flow].size(), lookup_creates[flow], expect_create));
  endtask

  int refuse_checked;

  task automatic refuse_cases();
    // untracked record, then a SYN: the SYN inserts the flow
    refuse_case(1, 0, 1'b0, 1'b1, 1'b0, 1'b0, EL_LKS_ABSENT, EL_LKS_NEW, EL_LKS_HIT,
                EL_LKS_HIT, 1'b0, 1'b1, 1'b0);
    // table full, then an untracked record, then a SYN
    refuse_case(2, 1, 1'b1, 1'b0, 1'b1, 1'b0, EL_LKS_FULL, EL_LKS_ABSENT, EL_LKS_NEW,
                EL_LKS_HIT, 1'b1, 1'b0, 1'b1);
    // table full twice, then the third SYN inserts
    refuse_case(3, 2, 1'b1, 1'b1, 1'b1, 1'b0, EL_LKS_FULL, EL_LKS_FULL, EL_LKS_NEW,
                EL_LKS_HIT, 1'b1, 1'b1, 1'b1);
    if (refuse_checked != 12) fail($sformatf("%0d refusal outcomes checked, 12 expected",
                                             refuse_checked));
  endtask

  // ==========================================================================
  // DRAM error answer for a miss with records waiting
  // ==========================================================================
  // The outcome, cause and create flag of records sent back to back to one
  // flow; each list is indexed by the record's serial from first_serial on.
  task automatic outcome_case(int flow, int first_serial, int forced[$], bit syn[$],
                              int status[$], int cause[$], bit create[$]);
    int first;
    int checked;
    int lookups_before;
    bit creates_seen[$];
    force_answer[flow] = forced;
    first = delivered_log.size();
    lookups_before = lookup_creates.exists(flow) ? lookup_creates[flow].size() : 0;
    foreach (syn[index]) send_packet(flow, syn[index]);
    wait_delivered();
    checked = 0;
    for (int index = first; index < delivered_log.size(); index++) begin
      int serial;
      if (delivered_log[index].flow != flow) continue;
      serial = delivered_log[index].serial - first_serial;
      if (serial < 0 || serial >= status.size()) continue;
      if (delivered_log[index].status != status[serial] ||
          (status[serial] == int'(EL_LKS_FULL) && delivered_log[index].cause != cause[serial]))
        fail($sformatf("flow %0d: record %0d delivered with status %0d cause %0d, %0d cause %0d expected",
                       flow, delivered_log[index].serial, delivered_log[index].status,
                       delivered_log[index].cause, status[serial], cause[serial]));
      checked++;
    end
    if (checked != status.size())
      fail($sformatf("flow %0d: %0d outcomes checked, %0d sent", flow, checked, status.size()));
    for (int index = lookups_before; index < lookup_creates[flow].size(); index++)
      creates_seen.push_back(lookup_creates[flow][index]);
    if (creates_seen != create)
      fail($sformatf("flow %0d: %0d table lookups with create flags %p, %p expected", flow,
                     creates_seen.size(), creates_seen, create));
    outcome_checked += checked;
  endtask

  int outcome_checked;

  task automatic error_cases();
    // an error fails the SYN only; the record behind it looks up again without create
    outcome_case(1, 0, '{FORCE_ERROR}, '{1'b1, 1'b0}, '{int'(EL_LKS_FULL), int'(EL_LKS_ABSENT)},
                 '{EL_FTQ_FULL_ERROR, 0}, '{1'b1, 1'b0});
    // the entry is free afterwards: the next SYN of the flow inserts it
    outcome_case(1, 2, '{}, '{1'b1, 1'b0}, '{int'(EL_LKS_NEW), int'(EL_LKS_HIT)},
                 '{0, 0}, '{1'b1});
    // a refusal with a SYN behind it: the refusal cause, then the SYN inserts
    outcome_case(2, 0, '{FORCE_FULL}, '{1'b1, 1'b1}, '{int'(EL_LKS_FULL), int'(EL_LKS_NEW)},
                 '{EL_FTQ_FULL_REFUSED, 0}, '{1'b1, 1'b1});
    // an error behind a refusal fails the second SYN only, the third record finds no flow
    outcome_case(3, 0, '{FORCE_FULL, FORCE_ERROR}, '{1'b1, 1'b1, 1'b0}, '{int'(EL_LKS_FULL),
                 int'(EL_LKS_FULL), int'(EL_LKS_ABSENT)}, '{EL_FTQ_FULL_REFUSED,
                 EL_FTQ_FULL_ERROR, 0}, '{1'b1, 1'b1, 1'b0});
    // an error with a SYN behind it: the second SYN inserts the flow
    outcome_case(4, 0, '{FORCE_ERROR}, '{1'b1, 1'b1, 1'b0}, '{int'(EL_LKS_FULL),
                 int'(EL_LKS_NEW), int'(EL_LKS_HIT)}, '{EL_FTQ_FULL_ERROR, 0, 0},
                 '{1'b1, 1'b1});
    // two errors in a row, each failing one SYN, then the third SYN inserts
    outcome_case(5, 0, '{FORCE_ERROR, FORCE_ERROR}, '{1'b1, 1'b1, 1'b1}, '{int'(EL_LKS_FULL),
                 int'(EL_LKS_FULL), int'(EL_LKS_NEW)}, '{EL_FTQ_FULL_ERROR, EL_FTQ_FULL_ERROR,
                 0}, '{1'b1, 1'b1, 1'b1});
    if (outcome_checked != 15) fail($sformatf("%0d outcomes checked, 15 expected", outcome_checked));
  endtask

  initial begin : main
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    case_name = test_name;
    case (test_name)
      "unpark_in_flight", "park_return_order": test_name = "park";
      "fill_lookup_same_cycle", "fill_lookup_back_to_back", "hit_during_replay":
      test_name = "fill_lookup";
      "miss_entries_exhausted": test_name = "miss_entries";
      "evict_after_update": test_name = "victim";
      default: ;
    endcase
    valid_percent  = 90;
    ready_percent  = 80;
    park_percent   = 0;
    close_percent  = 0;
    disp_percent   = 30;
    act_percent    = 30;
    table_latency  = 60;
    ack_latency    = 60;
    latency_fixed  = 1'b0;
    unpin_delay    = 40;
    refuse_percent = 0;
    error_percent  = 0;
    sweep_rate     = 0;
    packets_total  = 4000;
    cycle          = 0;
    slot_next      = 100;
    // an edge on the reset, whatever its random initial value
    rst_n          = 1'b1;
    #1 rst_n       = 1'b0;
    fkey_valid     = 1'b0;
    ftbl_probe_valid = 1'b0;
    cfg_hold_timeout = 32'd200;
    cfg_idle_timeout = 32'd100000;
    cfg_sweep_rate = 16'd0;
    quiesce        = 1'b0;
    held_contexts  = 1'b0;

    case (test_name)
      "random": begin
        setup_flows(3000, EL_FC_SETS);
        packets_total  = 20000;
        park_percent   = 1;
        close_percent  = 1;
        refuse_percent = 2;
        error_percent  = 1;
      end
      "hit_under_miss": begin
        setup_flows(6, 1);
        table_latency = 400;
        packets_total = 1500;
      end
      "wait_list": begin
        setup_flows(40, 8);
        table_latency = 600;
        packets_total = 3000;
      end
      "victim": begin
        setup_flows(9, 1);
        ack_latency   = 1500;
        table_latency = 30;
        unpin_delay   = 4;
        packets_total = 3000;
      end
      "pinned": begin
        setup_flows(12, 2);
        packets_total = 1200;
      end
      "park": begin
        setup_flows(16, 3);
        park_percent  = 25;
        packets_total = 3000;
      end
      "close": begin
        setup_flows(16, 3);
        close_percent = 20;
        packets_total = 3000;
      end
      "fill_lookup": begin
        setup_flows(7, 1);
        valid_percent = 100;
        ready_percent = 100;
        table_latency = 12;
        unpin_delay   = 2;
        disp_percent  = 0;
        act_percent   = 0;
        packets_total = 4000;
      end
      "miss_entries": begin
        setup_flows(200, EL_FC_SETS);
        table_latency = 900;
        valid_percent = 100;
        packets_total = 2000;
      end
      "reset": begin
        setup_flows(300, 64);
        packets_total = 6000;
        park_percent  = 2;
        close_percent = 2;
      end
      "refuse_list": begin
        setup_flows(8, 4);
        table_latency = 400;
        packets_total = 600;
      end
      "error_outcome": begin
        setup_flows(8, 4);
        table_latency = 400;
        packets_total = 600;
      end
      "clean_evict": begin
        setup_flows(10, 1);
        table_latency = 40;
        ack_latency   = 80;
        unpin_delay   = 8;
        packets_total = 4000;
      end
      "line_rate": begin
        // two dependent 60-cycle reads per lookup and a 60-cycle write, each
        // with queueing, arbitration and bursts in el_ftbl
        for (int flow = 0; flow < 3 * EL_FC_WAYS * EL_FC_SETS; flow++)
          flow_create(flow, flow % EL_FC_SETS);
        flows_used    = 1;
        valid_percent = 100;
        ready_percent = 100;
        table_latency = 140;
        ack_latency   = 140;
        latency_fixed = 1'b1;
      end
      "sweep": begin
        setup_flows(40, 10);
        held_contexts  = 1'b1;
        packets_total  = 600;
        cfg_sweep_rate = 16'd4;
        cfg_idle_timeout = 32'd6000;
        cfg_hold_timeout = 32'd300;
      end
      "hold_rate0", "hold_rate256": begin
        setup_flows(16, 8);
        held_contexts    = 1'b1;
        packets_total    = 400;
        cfg_hold_timeout = 32'd300;
        cfg_sweep_rate   = (test_name == "hold_rate0") ? 16'd0 : 16'd256;
        // SWEEP_RATE 0 stops aging, so no idle timeout may come at all
        cfg_idle_timeout = (test_name == "hold_rate0") ? 32'd2000 : 32'd1000000;
      end
      "hold_evict_rate0", "hold_evict_rate256", "hold_evict_return", "hold_evict_many",
      "hold_evict_end", "hold_evict_stall": begin
        // flows of 64 sets hold one segment each, eight new flows per set follow
        held_contexts    = 1'b1;
        hold_release     = 1'b1;
        table_latency    = 60;
        ack_latency      = 60;
        disp_percent     = 0;
        act_percent      = 0;
        valid_percent    = 100;
        hold_sets        = 64;
        hold_flows       = 64;
        evict_rounds     = 8;
        cfg_hold_timeout = 32'd4000;
        cfg_idle_timeout = 32'd1000000;
        cfg_sweep_rate   = (test_name == "hold_evict_rate0") ? 16'd0 : 16'd256;
        if (test_name == "hold_evict_many") begin
          // 4,400 holding flows, more than twice the ways, then 2,560 new flows
          hold_sets        = EL_FC_SETS;
          hold_flows       = 4400;
          evict_rounds     = 5;
          cfg_hold_timeout = 32'd30000;
        end
        // holds end on chip long before the off-chip timers fall due
        if (test_name == "hold_evict_end") cfg_hold_timeout = 32'd30000;
        // the holds fall due after the stall
        if (test_name == "hold_evict_stall") cfg_hold_timeout = 32'd16000;
        flows_used = 0;
      end
      "quiesce": begin
        setup_flows(16, 8);
        held_contexts    = 1'b1;
        packets_total    = 400;
        cfg_hold_timeout = 32'd300;
        cfg_sweep_rate   = 16'd4;
      end
      default: begin
        $fatal(1, "FAIL: tb_el_fcache, unknown test %s", case_name);
      end
    endcase

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    // first access right after reset ends
    if (test_name == "refuse_list" || test_name == "error_outcome") begin
      flows_used = 1;
      random_traffic(1);
      flows_used = 8;
    end else if (hold_release) begin
      flow_create(0, 0);
      flows_used = 1;
      random_traffic(1);
    end else begin
      random_traffic(1);
    end

    case (test_name)
      "hit_under_miss": begin
        // warm flows 1..5, then flow 0 misses while they hit
        for (int flow = 1; flow < 6; flow++) send_packet(flow, 1'b1);
        wait_delivered();
        for (int round = 0; round < 200; round++) begin
          send_packet(0, 1'b1);
          for (int flow = 1; flow < 4; flow++) send_packet(flow, 1'b0);
          while (lookup_queue.size() > 8) @(negedge clk);
        end
        random_traffic(packets_total - 1000);
      end
      "wait_list": begin
        for (int round = 0; round < 60; round++) begin
          for (int burst = 0; burst < 4; burst++) send_packet(round % 3, 1'b1);
          send_packet(3 + $urandom_range(0, 36), 1'b1);
          while (lookup_queue.size() > 8) @(negedge clk);
        end
        random_traffic(packets_total - 300);
      end
      "pinned": begin
        // four flows of set 0 keep their pins while a fifth misses
        pins_frozen = 1'b1;
        for (int flow = 0; flow < 8; flow += 2) send_packet(flow, 1'b1);
        wait_delivered();
        send_packet(8, 1'b1);
        for (int round = 0; round < 100; round++) send_packet(1 + 2 * (round % 5), 1'b1);
        repeat (3000) @(negedge clk);
        if (flow_next[8] != 0) fail("fill installed into a set with four pinned ways");
        pins_frozen = 1'b0;
        random_traffic(packets_total - 110);
      end
      "refuse_list": begin
        refuse_cases();
        random_traffic(packets_total);
      end
      "error_outcome": begin
        error_cases();
        random_traffic(packets_total);
      end
      "reset": begin
        fork
          random_traffic(packets_total);
          begin
            repeat (4000) @(negedge clk);
            block_reset();
            random_traffic(2);
            repeat (5000) @(negedge clk);
            block_reset();
          end
        join
      end
      "line_rate": line_rate_run();
      "hold_rate0", "hold_rate256": begin
        random_traffic(packets_total);
        wait_delivered();
        hold_wait();
        hold_check();
        if (test_name == "hold_rate0" && idle_timers != 0)
          fail($sformatf("%0d idle timeouts with SWEEP_RATE 0", idle_timers));
      end
      "quiesce": quiesce_run();
      "hold_evict_rate0", "hold_evict_rate256", "hold_evict_return", "hold_evict_many",
      "hold_evict_end", "hold_evict_stall":
        hold_evict_run();
      "sweep": begin
        random_traffic(packets_total);
        wait_delivered();
        repeat (60000) @(negedge clk);
        cfg_sweep_rate = 16'd0;
      end
      default: begin
        fork
          random_traffic(packets_total);
          begin
            if (test_name == "random") begin
              for (int probe = 0; probe < 200; probe++) begin
                int flow;
                repeat ($urandom_range(20, 200)) @(negedge clk);
                flow = $urandom_range(0, flows_used - 1);
                if (flow_sent[flow] == 0) probe_send(flow_fp[flow], 1, 0);
                else probe_send(flow_fp[flow], 1, -1);
                if (probe % 4 == 0) age_send(flow);
              end
            end
          end
        join
      end
    endcase

    drain();
    case (case_name)
      "unpark_in_flight": require("packet past the lookup returned to the side lane", cover_side_lane);
      "park_return_order": require("lookup joining a parked way", cover_park_join);
      "fill_lookup_same_cycle": require("fill in L3 with a lookup of its set in L1", cover_fill_l1);
      "fill_lookup_back_to_back": require("fill in L3 with a lookup of its set in L2", cover_fill_l2);
      "hit_during_replay": require("lookup joining a replaying way", cover_replay_join);
      "miss_entries_exhausted": require("lookup stalled without a free miss entry", cover_miss_full);
      "evict_after_update": require("eviction of an updated way", evicts_counted);
      default: ;
    endcase
    if (case_name == test_name)
    case (test_name)
      "hit_under_miss": require("hit under a miss of the same set", cover_pass_miss);
      "wait_list": require("hit under a miss of the same set", cover_pass_miss);
      "victim": require("take-back from the victim buffer", cover_take_back);
      "pinned": require("fill held with four pinned ways", cover_held);
      "park": begin
        require("lookup joining a parked way", cover_park_join);
        require("packet past the lookup returned to the side lane", cover_side_lane);
      end
      "close": require("delete after close", deletes_seen);
      "fill_lookup": begin
        require("fill in L3 with a lookup of its set in L1", cover_fill_l1);
        require("fill in L3 with a lookup of its set in L2", cover_fill_l2);
        require("lookup joining a replaying way", cover_replay_join);
      end
      "miss_entries": require("lookup stalled without a free miss entry", cover_miss_full);
      "reset": require("reset in mid-traffic", resets_done);
      "clean_evict": begin
        require("write-back of an updated way", writes_seen);
        require("eviction without a write-back", clean_drops);
      end
      "sweep": begin
        require("hold timeout", hold_timers);
        require("idle timeout", idle_timers);
      end
      "hold_rate0", "hold_rate256", "quiesce": require("hold timeout", hold_timers);
      "random": begin
        require("eviction", evicts_counted);
        require("probe answered", probes_answered);
        if (probes_answered != probes_sent) fail("probe answers lost");
      end
      default: ;
    endcase
    finish_test();
  end

  // ==========================================================================
  // Trace of one flow
  // ==========================================================================
  int trace_flow = -1;
  initial void'($value$plusargs("trace=%d", trace_flow));
  always @(posedge clk) begin
    if (trace_flow >= 0 && rst_n) begin
      if (fkey_valid && fkey_ready && int'(fkey_key[31:0]) == trace_flow)
        $display("[%0d] trace: lookup %0d set %0d", cycle, fkey_pkt[EL_PKT_SEQ_LSB+:32],
                 fkey_fp[8:0]);
      if (tcp_valid && tcp_ready && tag_flow.exists(int'(tcp_pkt[EL_PKT_ACK_LSB+:32])) &&
          tag_flow[int'(tcp_pkt[EL_PKT_ACK_LSB+:32])] == trace_flow)
        $display("[%0d] trace: deliver %0d handle %0d status %0d", cycle,
                 tcp_pkt[EL_PKT_SEQ_LSB+:32], tcp_flow, tcp_status);
      if (ftbl_req_valid && ftbl_req_ready && ftbl_req_kind == EL_FTQ_LOOKUP &&
          int'(ftbl_req_key[31:0]) == trace_flow)
        $display("[%0d] trace: table lookup tag %0d", cycle, ftbl_req_tag);
      if (u_dut.u_pipe.l3_valid && int'(u_dut.u_pipe.l3_op[EL_FCP_KEY_LSB+:32]) == trace_flow &&
          u_dut.u_pipe.u_credit.l3_kind == EL_FCO_LOOKUP)
        $display("[%0d] trace: L3 lookup %0d push %0d owner %0d state %0d count %0d cmd %0d",
                 cycle, u_dut.u_pipe.l3_op[EL_FCP_PKT_LSB+EL_PKT_SEQ_LSB+:32],
                 u_dut.u_pipe.w_push, u_dut.u_pipe.w_own, u_dut.u_pipe.w_own_state,
                 u_dut.u_pipe.w_own_count, u_dut.u_pipe.w_cmd);
    end
  end
  always @(posedge clk) begin
    if (trace_flow >= 0 && rst_n && u_dut.u_pipe.l3_valid &&
        (u_dut.u_pipe.u_credit.l3_kind == EL_FCO_REPLAY || u_dut.u_pipe.u_credit.l3_kind == EL_FCO_FILL ||
         u_dut.u_pipe.u_credit.l3_kind == EL_FCO_RETRY) &&
        u_dut.u_pipe.u_credit.l3_owner == u_dut.u_pipe.w_own && u_dut.u_pipe.w_own_we &&
        int'(u_dut.u_pipe.w_own_fp[8:0]) == int'(flow_fp[trace_flow][8:0]))
      $display("[%0d] trace: L3 kind %0d owner %0d state %0d count %0d head %0d pop %0d cmd %0d rec %0d",
               cycle, u_dut.u_pipe.u_credit.l3_kind, u_dut.u_pipe.w_own, u_dut.u_pipe.w_own_state,
               u_dut.u_pipe.w_own_count, u_dut.u_pipe.w_own_head, u_dut.u_pipe.w_pop_node,
               u_dut.u_pipe.w_cmd, u_dut.u_pipe.u_records.replay_record[EL_PKT_SEQ_LSB+:32]);
  end
  always @(posedge clk) begin
    if (trace_flow == -2 && rst_n) begin
      if (disp_ctx_valid && disp_ctx_ready)
        $display("[%0d] disp %s handle %0d data %0d", cycle, disp_ctx_write ? "write" : "read",
                 disp_ctx_flow, disp_ctx_data[EL_CTX_STATES0_LSB+:32]);
      if (disp_ctx_rvalid)
        $display("[%0d] disp rvalid %0d", cycle, disp_ctx_rdata[EL_CTX_STATES0_LSB+:32]);
      if (tcp_ctx_valid && tcp_ctx_ready && tcp_ctx_flow[3:2] == 2'd0)
        $display("[%0d] tcp write handle %0d", cycle, tcp_ctx_flow);
    end
  end
