// ============================================================================
// el_tb_holdrate.svh : off-chip hold timeouts at the rate of holds
// ============================================================================

  // ==========================================================================
  // Hold timeouts of many flows off chip
  // ==========================================================================

  // Times count from the held frame's last beat at s_axis. A hold is stored
  // through a flow lookup, the block write, the list record read and the list
  // write, each answered after 60 cycles of DRAM latency or more (specification,
  // section 10.3), behind the holds of the frames taken before it, so the upper
  // bound allows 3,000 cycles for it. A timeout is seen by its HOLD_TIMEOUT
  // record, once RING_HEAD has passed it, or by the released segment at m_axis,
  // each one DRAM access after it was applied, so a sighting may come 1,024
  // cycles after the bound.
  localparam longint HOLD_RATE_STORE = 3000;
  localparam longint HOLD_RATE_SEEN  = 1024;
  localparam int     HOLD_RATE_POLL  = 200;

  // Segments are held once two DRAM writes have been answered, more than one
  // tick after their last beat, so a timeout seen before HOLD_TIMEOUT ticks from
  // that beat was applied early under any phase of the tick counter.
  task automatic run_hold_rate(string frames_name);
    static el_frame_file trace = new();
    el_packet  packet;
    el_frame   frame;
    el_frame   seen          [$];
    el_event   record;
    string     held_key      [$];
    el_frame   held_frame    [$];
    longint    taken         [$];
    longint    released      [$];
    longint    recorded      [$];
    longint    applied       [$];
    int        segment_of    [string];
    int        slot_segment  [int];
    longint    poll_before   [$];
    longint    poll_after    [$];
    longint    poll_count    [$];
    longint    record_cycle  [$];
    bit [31:0] head;
    longint    count         = 0;
    longint    holders;
    longint    due;
    longint    late_bound;
    longint    horizon       = -1;
    longint    taken_first   = -1;
    longint    taken_last    = -1;
    longint    applied_first = -1;
    longint    applied_last  = -1;
    longint    delay;
    longint    delay_sum     = 0;
    longint    delay_low     = -1;
    longint    delay_worst   = -1;
    int        worst         = -1;
    int        measured      = 0;
    int        late          = 0;
    int        early         = 0;
    int        unseen        = 0;
    int        by_record     = 0;
    int        by_egress     = 0;
    int        slot;
    int        index;
    int        overdue;
    int        allowed;
    bit        complete;
    bit        counted;
    longint    held;
    if (!trace.load(frames_name)) el_report::error({"cannot read ", frames_name});
    if (!$value$plusargs("holders=%d", holders)) el_report::error("+holders missing");
    due        = longint'(hold_timeout) * longint'(tick_div);
    late_bound = due + 32768 + longint'(tick_div) + HOLD_RATE_STORE;

    // the model's held segments; every one meets the skip policy
    foreach (trace.frames[position]) model.process(trace.frames[position]);
    foreach (model.flows[key])
      foreach (model.flows[key].held[position]) begin
        segment_of[key] = held_key.size();
        held_key.push_back(key);
        held_frame.push_back(model.flows[key].held[position].packet.frame);
        released.push_back(-1);
        recorded.push_back(-1);
      end
    el_report::check(longint'(held_key.size()) == holders,
                     $sformatf("hold rate: the trace leaves %0d segments held, expected %0d",
                               held_key.size(), holders));
    while (model.hold_timeout_all() > 0);

    // the whole trace back to back, then the counter, RING_HEAD and egress polled
    mac.clear_statistics();
    mac.measuring = 1;
    foreach (trace.frames[position]) mac.push(trace.frames[position]);
    read_register(REG_RING_HEAD, head);
    while (record_cycle.size() < int'(head)) record_cycle.push_back(0);
    do begin
      repeat (HOLD_RATE_POLL) @(posedge clk);
      while (host.frames.size() > 0) begin
        frame = host.frames.pop_front();
        seen.push_back(frame);
        packet = new();
        packet.parse(frame);
        if (segment_of.exists(packet.key)) begin
          index = segment_of[packet.key];
          if (released[index] < 0 && frame.same(held_frame[index]))
            released[index] = frame.first_cycle + (cycle - host.cycle);
        end
      end
      poll_before.push_back(cycle);
      read_counter(el_ref_model::HOLD_TIMEOUT, count);
      read_register(REG_RING_HEAD, head);
      poll_after.push_back(cycle);
      poll_count.push_back(count);
      while (record_cycle.size() < int'(head)) record_cycle.push_back(cycle);

      if (horizon < 0 && mac.idle()) begin
        mac.measuring = 0;
        foreach (held_frame[position]) begin
          taken.push_back(held_frame[position].last_cycle + (cycle - mac.cycle));
          if (taken_first < 0 || taken[position] < taken_first) taken_first = taken[position];
          if (taken[position] > taken_last) taken_last = taken[position];
        end
        horizon = taken_last + 2 * (late_bound + HOLD_RATE_SEEN);
      end
      if (horizon >= 0) watchdog.kick();
      complete = count >= longint'(held_key.size()) && int'(head) >= model.events.size();
      foreach (released[position]) if (released[position] < 0) complete = 0;
    end while (horizon < 0 || (!complete && cycle < horizon));

    // records of the ring by slot; the held flows stay in the table
    foreach (held_frame[position]) begin
      slot = stored_slot(held_frame[position]);
      if (slot >= 0) slot_segment[slot] = position;
    end
    for (int entry = 0; entry < int'(head); entry++) begin
      record = new();
      record.unpack(dram.peek(RING_BASE + 40'(entry * 32)));
      if (record.kind != el_event::HOLD_TIMEOUT) continue;
      if (!slot_segment.exists(int'(record.slot))) continue;
      index = slot_segment[int'(record.slot)];
      if (recorded[index] < 0) recorded[index] = record_cycle[entry];
    end

    // per segment: the first sighting of its timeout against the bounds
    foreach (held_key[position]) begin
      applied.push_back(-1);
      if (recorded[position] >= 0) applied[position] = recorded[position];
      if (released[position] >= 0 && (applied[position] < 0 || released[position] < applied[position]))
        applied[position] = released[position];
      if (applied[position] < 0) begin
        unseen++;
        continue;
      end
      if (applied[position] == recorded[position]) by_record++;
      else by_egress++;
      measured++;
      delay = applied[position] - taken[position];
      delay_sum += delay;
      if (delay_low < 0 || delay < delay_low) delay_low = delay;
      if (delay > delay_worst) begin
        delay_worst = delay;
        worst       = position;
      end
      if (applied_first < 0 || applied[position] < applied_first) applied_first = applied[position];
      if (applied[position] > applied_last) applied_last = applied[position];
      if (delay > late_bound + HOLD_RATE_SEEN) late++;
      if (delay < due) early++;
    end
    el_report::note($sformatf({"hold rate: %0d segments taken at s_axis from cycle %0d to %0d, ",
                               "one every %0d cycles; timeouts seen from cycle %0d to %0d"},
                              held_key.size(), taken_first, taken_last,
                              held_key.size() > 1 ? (taken_last - taken_first) /
                                                    longint'(held_key.size()) - 1 : 0,
                              applied_first, applied_last));
    el_report::note($sformatf({"hold rate: delay from the last beat to the timeout seen, ",
                               "least %0d, mean %0d, worst %0d cycles (%s), due %0d, bound %0d; ",
                               "%0d seen first by the record, %0d by the egress"},
                              delay_low, measured > 0 ? delay_sum / longint'(measured) : 0,
                              delay_worst, worst < 0 ? "none" : held_frame[worst].describe(), due,
                              late_bound + HOLD_RATE_SEEN, by_record, by_egress));
    el_report::check(longint'(measured) == holders,
                     $sformatf("hold rate: %0d hold timeouts seen, expected %0d (%0d never seen by cycle %0d)",
                               measured, holders, unseen, cycle));
    el_report::check(late == 0,
                     $sformatf("hold rate: %0d of %0d timeouts seen more than %0d cycles after the held frame, the latest %0d",
                               late, measured, late_bound + HOLD_RATE_SEEN, delay_worst));
    el_report::check(early == 0,
                     $sformatf("hold rate: %0d of %0d timeouts seen less than %0d cycles after the held frame, the earliest %0d",
                               early, measured, due, delay_low));

    // HOLD_TIMEOUT over time: every timeout due before a read is counted in it,
    // and none whose segment had not been held for HOLD_TIMEOUT ticks after it
    counted = 1;
    foreach (poll_count[poll]) begin
      overdue = 0;
      allowed = 0;
      foreach (taken[position]) begin
        if (taken[position] + late_bound < poll_before[poll]) overdue++;
        if (taken[position] + due <= poll_after[poll]) allowed++;
      end
      if (counted && (poll_count[poll] < longint'(overdue) || poll_count[poll] > longint'(allowed))) begin
        el_report::error($sformatf({"hold rate: HOLD_TIMEOUT read %0d at cycle %0d, where %0d ",
                                    "timeouts were overdue and %0d allowed"}, poll_count[poll],
                                   poll_before[poll], overdue, allowed));
        counted = 0;
      end
    end

    // egress, records and counters against the model
    foreach (seen[position]) take_frame(seen[position]);
    drain_egress(50000);
    read_counter(el_ref_model::HELD, held);
    el_report::check(held == holders, $sformatf("hold rate: HELD %0d, expected %0d", held, holders));
    check_counters();
    check_events();
  endtask
