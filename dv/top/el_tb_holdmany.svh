// ============================================================================
// el_tb_holdmany.svh : thousands of flows holding segments at once
// ============================================================================

  // ==========================================================================
  // Held flows at scale
  // ==========================================================================

  // At the line rate of one minimum frame every 8 cycles, each with a flow
  // miss, 5,000 cycles take 625 frames, many times the 32 miss entries that
  // may be ahead of a frame. A longer wait at s_axis can only come from a
  // resource held for something other than the frames in flight, such as a
  // fill that waits for a hold to end. The 1,000 new UDP flows are allowed
  // twice their line-rate time of 8,000 cycles.
  localparam longint HOLD_MANY_WAIT  = 5000;
  localparam longint HOLD_MANY_UDP   = 16000;
  // a stall this long ends the run, because nothing frees s_axis before a hold timeout
  localparam longint HOLD_MANY_STALL = 50000;

  task automatic run_hold_many(string frames_name);
    static el_frame_file trace = new();
    el_packet packet;
    el_frame  longest_frame = null;
    longint   previous;
    longint   wait_cycles;
    longint   longest       = 0;
    longint   stall         = 0;
    longint   sent          = 0;
    longint   udp_first     = -1;
    longint   udp_last      = -1;
    longint   held_sent     = 0;
    longint   udp_sent      = 0;
    longint   held;
    longint   inserted;
    if (!trace.load(frames_name)) el_report::error({"cannot read ", frames_name});

    // the whole trace back to back, as s_axis takes it
    foreach (trace.frames[index]) begin
      packet = new();
      packet.parse(trace.frames[index]);
      if (trace.frames[index].phase == 0 && packet.payload_length > 0) held_sent++;
      if (trace.frames[index].phase == 1) udp_sent++;
      model.process(trace.frames[index]);
    end
    mac.clear_statistics();
    mac.measuring = 1;
    previous      = mac.cycle;
    foreach (trace.frames[index]) mac.push(trace.frames[index]);

    while (!mac.idle() && stall < HOLD_MANY_STALL) begin
      @(posedge clk);
      while (host.frames.size() > 0) take_frame(host.frames.pop_front());
      if (ingress.tvalid === 1'b1 && ingress.tready !== 1'b1) stall++;
      else stall = 0;
      if (mac.frames_sent != sent) watchdog.kick();
      sent = mac.frames_sent;
    end
    mac.measuring = 0;

    // stopped: report how far the run came
    if (stall >= HOLD_MANY_STALL) begin
      read_counter(el_ref_model::HELD, held);
      read_counter(el_ref_model::FLOW_INSERT, inserted);
      el_report::error($sformatf({"hold many: s_axis tready low for %0d cycles in a row after %0d of ",
                                  "%0d frames, HELD %0d, FLOW_INSERT %0d; the first hold timeout ",
                                  "falls due %0d cycles after its segment"}, stall, mac.frames_sent,
                                 trace.frames.size(), held, inserted,
                                 longint'(hold_timeout) * longint'(tick_div)));
      scoreboard.forget_pending();
      return;
    end

    // wait of every frame at s_axis: the cycles its beats were refused
    foreach (trace.frames[index]) begin
      wait_cycles = trace.frames[index].last_cycle - previous - longint'(trace.frames[index].beats());
      if (wait_cycles > longest) begin
        longest       = wait_cycles;
        longest_frame = trace.frames[index];
      end
      previous = trace.frames[index].last_cycle;
      if (trace.frames[index].phase == 1) begin
        if (udp_first < 0) udp_first = trace.frames[index].first_cycle;
        udp_last = trace.frames[index].last_cycle;
      end
    end
    el_report::note($sformatf({"hold many: %0d frames in %0d cycles, s_axis tready low %0d cycles, ",
                               "longest wait of a frame %0d cycles (%s), %0d UDP flows through ",
                               "s_axis in %0d cycles"}, mac.frames_sent, mac.cycle - mac.window_start,
                              mac.ready_low_cycles, longest,
                              longest_frame == null ? "none" : longest_frame.describe(), udp_sent,
                              udp_last - udp_first + 1));
    el_report::check(longest <= HOLD_MANY_WAIT,
                     $sformatf("hold many: a frame waited %0d cycles at s_axis, bound %0d", longest,
                               HOLD_MANY_WAIT));
    el_report::check(udp_last - udp_first + 1 <= HOLD_MANY_UDP,
                     $sformatf("hold many: the %0d UDP flows took %0d cycles at s_axis, bound %0d",
                               udp_sent, udp_last - udp_first + 1, HOLD_MANY_UDP));

    // every segment held, then sent behind its filler
    drain_egress(50000);
    read_counter(el_ref_model::HELD, held);
    el_report::check(held == held_sent,
                     $sformatf("hold many: HELD %0d for %0d future segments sent", held, held_sent));
    check_counters();
    check_events();
    dump_results();
  endtask
