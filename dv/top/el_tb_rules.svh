// ============================================================================
// el_tb_rules.svh : rule-generation tests of the top-level testbench
// ============================================================================

  // RULE_STATUS is read whole and only some of its fields are checked
  /* verilator lint_off UNUSEDSIGNAL */

  localparam bit [11:0] REG_GEN_FLOWS = 12'h0B0;
  localparam int        DROP_FULL     = 31;
  localparam bit [39:0] IMAGE_STEP    = 40'h10_0000;

  el_gen_model generations;
  int          loaded_slots [$];

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic el_rule_set rule_set(string folder, int dfas);
    el_rule_set set = new();
    if (!set.load(folder, dfas)) el_report::error({"cannot read rule set ", folder});
    return set;
  endfunction

  // Swaps the bring-up model for one that follows generations; the first
  // generation sits in the slot the block reports.
  task automatic start_generations(output int slot);
    bit [31:0] status;
    read_register(REG_RULE_STATUS, status);
    slot = int'(status[4]);
    el_report::check(status[9:8] == 2'(1 << slot),
                     $sformatf("RULE_STATUS %h after the first load, expected slot %0d valid", status, slot));
    generations = new(rules, slot);
    generations.take_setup(model);
    model      = generations;
    scoreboard = new(generations);
    loaded_slots.delete();
    loaded_slots.push_back(slot);
  endtask

  task automatic push_phase(string prefix, int phase, output el_frame frames[$]);
    static el_frame_file trace = new();
    if (!trace.load($sformatf("%s_p%0d.hex", prefix, phase)))
      el_report::error($sformatf("cannot read phase %0d of %s", phase, prefix));
    frames = trace.frames;
    foreach (frames[index]) begin
      generations.process(frames[index]);
      mac.push(frames[index]);
    end
  endtask

  task automatic start_load(string folder, bit [39:0] address, bit replace);
    void'(dram.load_image({folder, "/image.hex"}, address));
    write_register(REG_RULE_STATUS, 32'h6);
    write_base(REG_RULE_SRC, address);
    `EL_COVER(rule_load(replace, scoreboard.pending() > 0))
    write_register(REG_RULE_CTRL, {30'h0, replace, 1'b1});
  endtask

  // Waits for DONE; returns the slot the load went to.
  task automatic finish_load(string what, output int slot);
    bit [31:0] status;
    wait_status(REG_RULE_STATUS, 1, 2000, {what, ": RULE_STATUS.DONE"});
    read_register(REG_RULE_STATUS, status);
    el_report::check(!status[2], {what, ": RULE_STATUS.ERROR"});
    el_report::check(!status[0], {what, ": RULE_STATUS.BUSY with DONE"});
    el_report::check(status[9:8] == 2'b11, $sformatf("%s: RULE_STATUS.VALID %b, expected 11", what,
                                                     status[9:8]));
    slot = int'(status[4]);
    loaded_slots.push_back(slot);
    el_report::note($sformatf("%s: loaded into slot %0d", what, slot));
  endtask

  // GEN_FLOWS against the model, after the flows' frames have left; a flow that
  // ended leaves the count once its delete has landed, so the read is retried.
  task automatic check_generation_flows(string when);
    bit [31:0] value [2];
    longint    wanted[2];
    int        tries = 0;
    do begin
      repeat (200) @(posedge clk);
      watchdog.kick();
      for (int slot = 0; slot < 2; slot++) begin
        read_register(REG_GEN_FLOWS + 12'(slot * 4), value[slot]);
        wanted[slot] = generations.live_flows(slot);
      end
      tries++;
    end while ((longint'(value[0]) != wanted[0] || longint'(value[1]) != wanted[1]) && tries < 50);
    for (int slot = 0; slot < 2; slot++)
      el_report::check(longint'(value[slot]) == wanted[slot],
                       $sformatf("%s: GEN_FLOWS%0d %0d, model %0d live flows", when, slot,
                                 value[slot], wanted[slot]));
  endtask

  // The generation slot of every RULE_LOADED record, in ring order.
  task automatic check_loaded_records();
    bit [31:0] head;
    el_event   record;
    int        seen [$];
    read_register(REG_RING_HEAD, head);
    for (int index = 0; index < int'(head); index++) begin
      record = new();
      record.unpack(dram.peek(RING_BASE + 40'(index * 32)));
      if (record.kind == el_event::RULE_LOADED) seen.push_back(int'(record.generation));
    end
    el_report::check(seen.size() == loaded_slots.size(),
                     $sformatf("%0d RULE_LOADED records for %0d loads", seen.size(), loaded_slots.size()));
    foreach (seen[index])
      if (index < loaded_slots.size())
        el_report::check(seen[index] == loaded_slots[index],
                         $sformatf("RULE_LOADED record %0d names slot %0d, the load went to slot %0d",
                                   index, seen[index], loaded_slots[index]));
  endtask

  // Counters, events, frame accounting and the in-sequence byte count.
  task automatic finish_generations();
    longint rx_frames;
    longint tx_frames;
    longint scanned;
    drain_egress(100000);
    repeat (2000) @(posedge clk);
    while (host.frames.size() > 0) scoreboard.check_frame(host.frames.pop_front());
    check_counters();
    read_counter(el_ref_model::RX_FRAMES, rx_frames);
    read_counter(el_ref_model::TX_FRAMES, tx_frames);
    scoreboard.check_accounting(rx_frames, tx_frames, host.frames_received);
    check_drop_counters(rx_frames, tx_frames);
    scoreboard.check_flow_ledger(generations.frames_in, generations.drops_of);
    el_report::check(generations.stream_exact, "in-sequence byte count: a segment left a gap");
    read_counter(el_ref_model::SCAN_BYTES, scanned);
    el_report::check(scanned == generations.stream_bytes &&
                     model.counter[el_ref_model::SCAN_BYTES] == generations.stream_bytes,
                     $sformatf("SCAN_BYTES %0d, model %0d, in-sequence bytes times DFAs %0d", scanned,
                               model.counter[el_ref_model::SCAN_BYTES], generations.stream_bytes));
    check_loaded_records();
    list_match_differences();
    check_events();
  endtask

  // Without parse errors forwarded, and with RETRANS, EVASION and UNTRACKED at
  // zero, every frame that did not leave must be counted by exactly one drop
  // counter (interface specification, section 11), whatever the model says.
  task automatic check_drop_counters(longint rx_frames, longint tx_frames);
    int     only_drops[$] = '{el_ref_model::DROP_MAC_ERR, el_ref_model::DROP_CSUM,
                              el_ref_model::DROP_MALFORMED, DROP_FULL,
                              el_ref_model::DROP_RULE, el_ref_model::DROP_BLOCKED,
                              el_ref_model::OUT_OF_WINDOW, el_ref_model::HOLD_REFUSED};
    int     shared[$] = '{el_ref_model::RETRANS, el_ref_model::EVASION, el_ref_model::UNTRACKED};
    longint value;
    longint counted = 0;
    bit     exact   = !model.parse_error_forward;
    foreach (shared[index]) begin
      read_counter(shared[index], value);
      if (value != 0) exact = 0;
    end
    foreach (only_drops[index]) begin
      read_counter(only_drops[index], value);
      counted += value;
    end
    if (exact)
      el_report::check(rx_frames - tx_frames == counted,
                       $sformatf("%0d frames did not leave, drop counters add up to %0d",
                                 rx_frames - tx_frames, counted));
    else
      el_report::note("drop counters not summed: a shared counter is non-zero or errors are forwarded");
  endtask

  // MATCH records of the ring and of the model that have no partner, with the
  // slot or flow they belong to.
  task automatic list_match_differences();
    bit [31:0] head;
    el_event   record;
    int        model_count [string];
    string     name;
    int        shown = 0;
    foreach (model.events[index])
      if (model.events[index].kind == el_event::MATCH) begin
        name = model.events[index].signature();
        model_count[name] = (model_count.exists(name) ? model_count[name] : 0) + 1;
      end
    read_register(REG_RING_HEAD, head);
    for (int index = 0; index < int'(head); index++) begin
      record = new();
      record.unpack(dram.peek(RING_BASE + 40'(index * 32)));
      if (record.kind != el_event::MATCH) continue;
      name = record.signature();
      if (model_count.exists(name) && model_count[name] > 0) model_count[name]--;
      else if (shown++ < 12)
        el_report::note($sformatf("ring record %0d without model partner: slot %0d generation %0d %s",
                                  index, record.slot, record.generation, name));
    end
    foreach (model.events[index])
      if (model.events[index].kind == el_event::MATCH) begin
        name = model.events[index].signature();
        if (model_count[name] > 0 && shown++ < 24) begin
          model_count[name]--;
          el_report::note($sformatf("model record without ring partner: flow %s %s",
                                    model.events[index].key, name));
        end
      end
  endtask

  // The job of the phase's last frame (a long one) is in an engine when this returns.
  task automatic wait_job_running();
    mac.wait_idle();
    repeat (200) @(posedge clk);
    watchdog.kick();
  endtask

  // ==========================================================================
  // Normal load in mid-traffic
  // ==========================================================================

  // Slot 1 of the test is the bring-up set A. Set B is loaded while the old
  // flows send; they keep A, and flows and connections opened after the load
  // take B. A third set C must wait while A holds flows and goes into A's slot
  // once the old flows have ended.
  task automatic run_swap(string prefix, int dfas);
    string     folder_b;
    string     folder_c;
    el_frame   frames [$];
    int        slot_a;
    int        slot_b;
    int        slot_c;
    bit [31:0] status;
    if (!$value$plusargs("rules_b=%s", folder_b)) el_report::error("+rules_b missing");
    if (!$value$plusargs("rules_c=%s", folder_c)) el_report::error("+rules_c missing");
    start_generations(slot_a);

    push_phase(prefix, 0, frames);
    wait_job_running();
    start_load(folder_b, RULE_BASE + IMAGE_STEP, 0);
    push_phase(prefix, 1, frames);
    finish_load("set B", slot_b);
    el_report::check(slot_b != slot_a, "set B went into the slot of the generation in use");
    generations.load(slot_b, rule_set(folder_b, dfas));
    drain_egress(100000);
    check_generation_flows("after set B");

    push_phase(prefix, 2, frames);
    drain_egress(100000);
    check_generation_flows("after the new flows");

    // both slots hold live flows, so the load waits
    start_load(folder_c, RULE_BASE + 2 * IMAGE_STEP, 0);
    repeat (20000) @(posedge clk);
    watchdog.kick();
    read_register(REG_RULE_STATUS, status);
    el_report::check(status[0] && !status[1] && !status[2],
                     $sformatf("RULE_STATUS %h while both generations hold flows, expected BUSY", status));
    push_phase(prefix, 3, frames);
    finish_load("set C", slot_c);
    el_report::check(slot_c == slot_a, "set C did not go into the freed slot");
    generations.load(slot_c, rule_set(folder_c, dfas));
    drain_egress(100000);
    check_generation_flows("after set C");

    push_phase(prefix, 4, frames);
    finish_generations();
    check_generation_flows("at the end");
  endtask

  // ==========================================================================
  // Replace mode in mid-traffic
  // ==========================================================================

  // Set B is loaded normally, so both slots hold flows. Set C then replaces A
  // while a long job of old flow 0 runs, and a SYN reusing old flow 0's
  // 5-tuple arrives at once. Old flows move to C with their states restarted.
  // The new connection takes the current generation when its SYN is tracked,
  // B before the replace ends and C after it; GEN_FLOWS shows which, and the
  // model follows it.
  task automatic run_replace(string prefix, int dfas);
    string     folder_b;
    string     folder_c;
    el_frame   frames [$];
    el_packet  packet;
    string     reused;
    int        slot_a;
    int        slot_b;
    int        slot_c;
    bit [31:0] count;
    if (!$value$plusargs("rules_b=%s", folder_b)) el_report::error("+rules_b missing");
    if (!$value$plusargs("rules_c=%s", folder_c)) el_report::error("+rules_c missing");
    start_generations(slot_a);

    push_phase(prefix, 0, frames);
    drain_egress(100000);
    start_load(folder_b, RULE_BASE + IMAGE_STEP, 0);
    finish_load("set B", slot_b);
    el_report::check(slot_b != slot_a, "set B went into the slot of the generation in use");
    generations.load(slot_b, rule_set(folder_b, dfas));

    push_phase(prefix, 1, frames);
    wait_job_running();
    start_load(folder_c, RULE_BASE + 2 * IMAGE_STEP, 1);
    generations.replace(slot_a, rule_set(folder_c, dfas));
    push_phase(prefix, 2, frames);
    finish_load("set C", slot_c);
    el_report::check(slot_c == slot_a, "replace did not overwrite the older generation");
    write_register(REG_RULE_CTRL, 32'h0);
    drain_egress(100000);

    // generation of the new connection, from GEN_FLOWS of slot B
    reused = "";
    foreach (frames[index]) begin
      packet = new();
      packet.parse(frames[index]);
      if ((packet.flags & el_packet::SYN) != 0) reused = packet.key;
    end
    el_report::check(reused != "", "replace trace: no SYN in phase 2");
    repeat (500) @(posedge clk);
    read_register(REG_GEN_FLOWS + 12'(slot_b * 4), count);
    if (longint'(count) == generations.live_flows(slot_b) + 1) begin
      generations.set_slot(reused, slot_b);
      el_report::note("reused 5-tuple took set B: its SYN was tracked before the replace ended");
    end else begin
      el_report::note("reused 5-tuple took set C: its SYN was tracked after the replace ended");
    end
    check_generation_flows("after the replace");

    push_phase(prefix, 3, frames);
    finish_generations();
    check_generation_flows("at the end");
  endtask

  // ==========================================================================
  // Target 2 through the whole block
  // ==========================================================================

  // Every flow's SYN comes first in the target trace, so the window starts
  // once a third of the trace has been accepted and the engines have data
  // frames to scan; the rest of the trace keeps them loaded through the window.
  task automatic run_target_two(string frames_name, int window, int dfas);
    static el_frame_file trace = new();
    longint scanned_before;
    longint scanned_after;
    longint sent_before;
    longint start;
    int     warm;
    real    per_engine;
    if (!trace.load(frames_name)) el_report::error({"cannot read ", frames_name});
    warm = trace.frames.size() / 3;
    mac.gap_percent = 0;
    host.ready_percent = 100;
    foreach (trace.frames[index]) mac.push(trace.frames[index]);
    fork
      forever begin
        @(posedge clk);
        while (host.frames.size() > 0) void'(host.frames.pop_front());
      end
    join_none
    start       = 0;
    sent_before = 0;
    while (mac.frames_sent < longint'(warm)) begin
      @(posedge clk);
      start++;
      if (mac.frames_sent > sent_before) watchdog.kick();
      sent_before = mac.frames_sent;
    end
    read_counter(el_ref_model::SCAN_BYTES, scanned_before);
    sent_before = mac.frames_sent;
    repeat (window) @(posedge clk);
    watchdog.kick();
    read_counter(el_ref_model::SCAN_BYTES, scanned_after);
    per_engine = real'(scanned_after - scanned_before) / (16.0 * real'(window));
    el_report::note($sformatf("target 2: warm-up of %0d frames took %0d cycles; %0d frames accepted and %0d bytes scanned by %0d DFAs in %0d cycles, %f bytes per cycle per engine",
                              warm, start, mac.frames_sent - sent_before,
                              scanned_after - scanned_before, dfas, window, per_engine));
    el_report::check(!mac.idle(), "target 2 ran out of offered traffic");
    el_report::check(per_engine >= 0.75, "target 2 missed: below 0.75 bytes per cycle per engine");
  endtask

  /* verilator lint_on UNUSEDSIGNAL */
