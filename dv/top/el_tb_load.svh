// ============================================================================
// el_tb_load.svh : scan-time bound and table-full flood tests
// ============================================================================

  // ==========================================================================
  // Scan-time bound of a trace
  // ==========================================================================

  // In-sequence stream bytes per flow, from the raw sequence numbers of the
  // trace: each TCP direction counts the bytes covered without a hole from its
  // SYN, each UDP datagram its payload. Returns 0 when a direction keeps a hole
  // that later data lies behind, because the bound then needs the timeouts.
  function automatic bit stream_bytes(el_frame frames[$], output longint total,
                                      output longint longest);
    el_packet  packet;
    bit [31:0] base      [string];
    longint    starts    [string][$];
    longint    lengths   [string][$];
    string     flow_of   [string];
    longint    flow_bytes[string];
    string     side;
    longint    covered;
    longint    order     [$];
    bit        exact = 1;
    total   = 0;
    longest = 0;

    foreach (frames[index]) begin
      packet = new();
      packet.parse(frames[index]);
      if (packet.kind == el_packet::TRACKED_UDP) begin
        if (!flow_bytes.exists(packet.key)) flow_bytes[packet.key] = 0;
        flow_bytes[packet.key] += longint'(packet.payload_length);
        continue;
      end
      if (packet.kind != el_packet::TRACKED_TCP) continue;
      side = $sformatf("%s/%0d", packet.key, packet.direction);
      if ((packet.flags & el_packet::SYN) != 0 && !base.exists(side)) begin
        base[side]    = packet.seq + 32'd1;
        flow_of[side] = packet.key;
      end
      if (packet.payload_length == 0) continue;
      if (!base.exists(side)) begin
        el_report::error($sformatf("scan bound: data of frame %0d before its SYN", index));
        return 0;
      end
      starts[side].push_back(longint'(32'(packet.payload_seq() - base[side])));
      lengths[side].push_back(longint'(packet.payload_length));
    end

    // contiguous cover from offset 0 of each direction
    foreach (starts[key]) begin
      order.delete();
      foreach (starts[key][index]) order.push_back(longint'(index));
      order.sort() with (starts[key][item]);
      covered = 0;
      foreach (order[position]) begin
        if (starts[key][order[position]] > covered) begin
          exact = 0;
          break;
        end
        if (starts[key][order[position]] + lengths[key][order[position]] > covered)
          covered = starts[key][order[position]] + lengths[key][order[position]];
      end
      if (!flow_bytes.exists(flow_of[key])) flow_bytes[flow_of[key]] = 0;
      flow_bytes[flow_of[key]] += covered;
    end

    foreach (flow_bytes[key]) begin
      total += flow_bytes[key];
      if (flow_bytes[key] > longest) longest = flow_bytes[key];
    end
    return exact;
  endfunction

  // Cycles that the scan of a trace needs at the scan target: its in-sequence
  // bytes times DFAs spread over 16 engines, or its longest flow scanned
  // serially on one engine, whichever is longer, both at 0.75 bytes a cycle.
  function automatic longint scan_bound(el_frame frames[$], int dfas);
    longint total;
    longint longest;
    longint spread;
    longint serial;
    if (!stream_bytes(frames, total, longest))
      el_report::error("scan bound: a direction keeps a hole, so the trace has no bound");
    el_report::check(total * longint'(dfas) == model.counter[el_ref_model::SCAN_BYTES],
                     $sformatf("scan bound: %0d bytes times %0d DFAs, model SCAN_BYTES %0d", total,
                               dfas, model.counter[el_ref_model::SCAN_BYTES]));
    spread = (total * longint'(dfas) * 4 + 47) / 48;
    serial = (longest * longint'(dfas) * 4 + 2) / 3;
    el_report::note($sformatf({"scan bound: %0d in-sequence bytes, longest flow %0d, %0d DFAs; ",
                               "%0d cycles over 16 engines, %0d serial, bound %0d cycles"}, total,
                              longest, dfas, spread, serial, spread > serial ? spread : serial));
    return spread > serial ? spread : serial;
  endfunction

  // Completion of a trace against its scan bound, from the first beat taken at
  // s_axis to the last beat sent on m_axis.
  function automatic void check_scan_bound(el_frame frames[$], int dfas, int percent);
    longint bound = scan_bound(frames, dfas);
    longint first = frames[0].first_cycle;
    longint completion;
    foreach (frames[index])
      if (frames[index].first_cycle < first) first = frames[index].first_cycle;
    completion = egress_last - first + 1;
    el_report::note($sformatf({"scan bound: trace complete after %0d cycles, %0d.%02d times the ",
                               "bound of %0d, limit %0d.%02d; s_axis stalled %0d cycles"},
                              completion, completion / bound, completion * 100 / bound % 100,
                              bound, percent / 100,
                              percent % 100, mac.stall_cycles));
    el_report::check(completion * 100 <= bound * longint'(percent),
                     $sformatf("trace took %0d cycles, above %0d percent of its scan bound of %0d",
                               completion, percent, bound));
  endfunction

  // ==========================================================================
  // New flows flooding a full table
  // ==========================================================================

  // Phase 0 opens the established flows, the table is then filled, and phase 1
  // mixes their frames with new flows at the minimum-frame rate. A 64-byte
  // frame takes 84 bytes of wire time, so pacing at 10.5 bytes a cycle sends
  // one every 8 cycles. From the first frame of phase 1 to the last, s_axis
  // tready must never be low.
  task automatic run_flood(string frames_name);
    static el_frame_file trace = new();
    el_frame  setup [$];
    el_frame  flood [$];
    int       targets [int];
    int       keep    [int];
    longint   new_flows = 0;
    longint   known_frames = 0;
    longint   elapsed;
    el_packet packet;
    if (!trace.load(frames_name)) el_report::error({"cannot read ", frames_name});
    foreach (trace.frames[index])
      if (trace.frames[index].phase == 0) setup.push_back(trace.frames[index]);
      else flood.push_back(trace.frames[index]);

    // established flows, then the fill
    foreach (setup[index]) begin
      model.process(setup[index]);
      mac.push(setup[index]);
    end
    mac.wait_idle();
    drain_egress(50000);
    if (!$test$plusargs("no_fill")) begin
      fill_table(targets, keep);
      model.refuse_new = 1;
    end

    // Flood at the line rate, egress never stalled. With +wire_rate a 64-byte
    // frame takes the 8.06 cycles of a 50 Gb/s wire instead of 8.
    mac.gap_percent   = 0;
    mac.stall_percent = 0;
    if ($test$plusargs("wire_rate")) mac.set_rate(125, 12, 20);
    else mac.set_rate(21, 2, 20);
    host.ready_percent = 100;
    foreach (flood[index]) begin
      packet = new();
      packet.parse(flood[index]);
      if (!model.flows.exists(packet.key)) begin
        if (new_flows == 0) known_frames = longint'(index);
        new_flows++;
      end
      model.process(flood[index]);
    end
    repeat (20) @(posedge clk);
    mac.clear_statistics();
    mac.measuring = 1;
    if ($test$plusargs("new_flow_phase")) fork watch_new_flow_phase(known_frames); join_none
    foreach (flood[index]) mac.push(flood[index]);
    mac.wait_idle();
    mac.measuring = 0;
    if ($test$plusargs("new_flow_phase")) check_new_flow_phase(longint'(flood.size()) - known_frames);
    elapsed = mac.cycle - mac.window_start;
    el_report::note($sformatf({"flood: %0d frames of %0d new flows and %0d established frames, ",
                               "%0d bytes in %0d cycles (%0d.%02d bytes a cycle), s_axis tready ",
                               "low %0d cycles, stalled %0d"}, mac.frames_sent, new_flows,
                              longint'(flood.size()) - new_flows, mac.bytes_sent, elapsed,
                              mac.bytes_sent / elapsed, mac.bytes_sent * 100 / elapsed % 100,
                              mac.ready_low_cycles, mac.stall_cycles));
    el_report::check(mac.ready_low_cycles == 0,
                     $sformatf("flood: s_axis tready low in %0d cycles", mac.ready_low_cycles));

    // refusals under the drop policy leave nothing at egress
    drain_egress(50000);
    if (model.table_full_drop)
      wait_counter(el_ref_model::TABLE_FULL, model.counter[el_ref_model::TABLE_FULL], 8000000,
                   "table full");
    check_counters();
    check_events();
    dump_results();
  endtask

  // ==========================================================================
  // New-flow phase of a flood
  // ==========================================================================

  // A flood whose frames of known flows all come before those of new flows is
  // split at the last beat of the last known frame, so that s_axis tready is
  // counted for the new flows alone.
  longint new_phase_start;
  longint new_phase_ready_low;

  task automatic watch_new_flow_phase(longint known_frames);
    new_phase_start = -1;
    while (mac.frames_sent < known_frames) @(posedge clk);
    new_phase_start     = mac.cycle;
    new_phase_ready_low = mac.ready_low_cycles;
  endtask

  task automatic check_new_flow_phase(longint new_frames);
    longint known_cycles;
    longint new_cycles;
    longint new_ready_low;
    el_report::check(new_frames > 0 && new_phase_start >= 0,
                     "flood: no frame of a new flow, or the new-flow phase never started");
    if (new_frames == 0 || new_phase_start < 0) return;
    known_cycles  = new_phase_start - mac.window_start;
    new_cycles    = mac.cycle - new_phase_start;
    new_ready_low = mac.ready_low_cycles - new_phase_ready_low;
    el_report::note($sformatf({"flood phases: known flows %0d cycles, s_axis tready low %0d; new ",
                               "flows %0d frames in %0d cycles (%0d.%02d cycles a frame), s_axis ",
                               "tready low %0d"}, known_cycles, new_phase_ready_low, new_frames,
                              new_cycles, new_cycles / new_frames,
                              new_cycles * 100 / new_frames % 100, new_ready_low));
    el_report::check(new_ready_low == 0,
                     $sformatf("flood: s_axis tready low in %0d cycles of the new-flow phase",
                               new_ready_low));
  endtask
