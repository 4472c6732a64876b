// ============================================================================
// el_tb_wbfail.svh : flow-table write-backs that fail four times
// ============================================================================

  // ==========================================================================
  // Write error windows
  // ==========================================================================

  localparam int ENTRY_WRITTEN = 57;

  // Every write burst that touches an open window is answered SLVERR, however
  // often, until the windows close.
  el_dram_error error_windows   [$];
  longint       window_failures [$];
  int           window_limit;

  function automatic void open_write_window(bit [39:0] low, bit [39:0] high);
    window_limit = 32'h7FFF_FFFF;
    dram.inject_error(low, high, 1, window_limit);
    error_windows.push_back(dram.errors[dram.errors.size()-1]);
  endfunction

  // One-beat writes of entry i of bucket b, with the strobe on its eight bytes
  // (interface specification, sections 2.3 and 3.2). With pass set, the first
  // of them that sets the written bit is answered OKAY and every other SLVERR.
  function automatic el_dram_error open_entry_window(int bucket, int entry, bit pass);
    el_dram_error window;
    window_limit = 32'h7FFF_FFFF;
    window = dram.inject_strobe_error(SIG_BASE + 40'(bucket) * 32, SIG_BASE + 40'(bucket) * 32 + 31,
                                      32'hFF << (8 * entry), 64 * entry + ENTRY_WRITTEN, pass ? 1 : 0,
                                      window_limit);
    error_windows.push_back(window);
    return window;
  endfunction

  // Closes the windows once no failed write has come for a while, waits for the
  // responses, and returns how many writes they failed, also per window.
  task automatic close_write_windows(output longint failed);
    longint earlier;
    longint taken;
    mac.wait_idle();
    drain_egress(50000);
    do begin
      earlier = 0;
      foreach (error_windows[index]) earlier += longint'(window_limit) - longint'(error_windows[index].count);
      repeat (10000) @(posedge clk);
      watchdog.kick();
      taken = 0;
      foreach (error_windows[index]) taken += longint'(window_limit) - longint'(error_windows[index].count);
    end while (taken != earlier);
    window_failures.delete();
    foreach (error_windows[index])
      window_failures.push_back(longint'(window_limit) - longint'(error_windows[index].count));
    foreach (error_windows[index]) error_windows[index].count = 0;
    error_windows.delete();
    failed = taken;
    while (dram.slverr_count < failed) begin
      @(posedge clk);
      watchdog.kick();
    end
  endtask

  // The model's AXI_ERROR records for failed flow-table writes. Errors that meet
  // a waiting record share one further record (interface specification, 10.3),
  // so failed writes give two records at least and one each at most.
  function automatic void expect_write_errors(longint failed);
    if (failed == 0) return;
    model.axi_error(0);
    if (failed > 1) model.axi_error(0);
    model.counter[el_ref_model::AXI_ERRORS] += failed - (failed > 1 ? 2 : 1);
    error_records_spare += failed - (failed > 1 ? 2 : 1);
  endfunction

  function automatic void frames_of_phase(el_frame_file trace, int phase, ref el_frame frames[$]);
    frames.delete();
    foreach (trace.frames[index])
      if (trace.frames[index].phase == phase) frames.push_back(trace.frames[index]);
  endfunction

  task automatic send_phase(el_frame frames[$]);
    foreach (frames[index]) begin
      model.process(frames[index]);
      mac.push(frames[index]);
    end
    mac.wait_idle();
    drain_egress(50000);
  endtask

  function automatic string key_of(el_frame frame);
    el_packet packet = new();
    packet.parse(frame);
    return packet.key;
  endfunction

  // ==========================================================================
  // A new connection on the slot of a blocked flow
  // ==========================================================================

  // Phase 0 blocks flow X, phase 1 writes its context back, and phase 2 ends
  // it with a RST. Phase 3 opens connection Y on the same 5-tuple, whose slot
  // then holds the context of X until Y is first written back (interface
  // specification, section 3.2). Every write to that slot and to its bucket's
  // signature block fails while phase 4 evicts Y. Y's segment of phase 5 must
  // be handled with Y's own state or, once its entry is cleared, as a frame of
  // an unknown flow, and never with the block of X (section 10.3).
  //
  // With entry_writes, only the one-beat writes of Y's own signature entry
  // fail besides the slot writes, and the first of them that sets the written
  // bit passes. Y's segment follows 20,000 cycles after the errors stop.
  task automatic run_write_back_reuse(string frames_name, bit entry_writes = 0);
    static el_frame_file trace = new();
    el_frame      frames    [$];
    el_frame      seen      [$];
    el_frame      last_frame;
    string        how;
    logic [255:0] context_lines [2];
    int           slot_x;
    int           slot_y;
    int           bucket;
    int           first;
    int           second;
    int           shared    = 0;
    int           neighbours = 0;
    longint       failed;
    longint       inserted  [2];
    longint       blocked   [2];
    el_dram_error entry_window;
    if (!trace.load(frames_name)) el_report::error({"cannot read ", frames_name});
    mac.clear_statistics();

    // X blocked, written back and ended
    frames_of_phase(trace, 0, frames);
    send_phase(frames);
    slot_x = stored_slot(frames[0]);
    el_report::check(slot_x >= 0, "write-back reuse: flow X is not in the table");
    if (slot_x < 0) return;
    dram.watch(SLOT_BASE + 40'(slot_x) * 128 + 64, SLOT_BASE + 40'(slot_x) * 128 + 127);
    frames_of_phase(trace, 1, frames);
    send_phase(frames);
    el_report::check(dram.watch_cycles.size() > 0,
                     "write-back reuse: the context of X was never written back");
    frames_of_phase(trace, 2, frames);
    send_phase(frames);
    repeat (5000) @(posedge clk);
    watchdog.kick();
    el_report::check(stored_slot(frames[0]) < 0, "write-back reuse: X stays in the table after its RST");

    // Y takes a slot whose context half is still that of X
    frames_of_phase(trace, 3, frames);
    send_phase(frames);
    slot_y = stored_slot(frames[0]);
    el_report::check(slot_y >= 0, "write-back reuse: connection Y is not in the table");
    if (slot_y < 0) return;
    if (slot_y != slot_x) begin
      // any earlier flow's data may stand there, so X's context is copied in
      context_lines[0] = dram.peek(SLOT_BASE + 40'(slot_x) * 128 + 64);
      context_lines[1] = dram.peek(SLOT_BASE + 40'(slot_x) * 128 + 96);
      dram.poke(SLOT_BASE + 40'(slot_y) * 128 + 64, context_lines[0]);
      dram.poke(SLOT_BASE + 40'(slot_y) * 128 + 96, context_lines[1]);
    end
    how = slot_y == slot_x ? "" : ", context of X copied to it";
    el_report::note($sformatf("write-back reuse: X in slot %0d, Y in slot %0d%s", slot_x, slot_y, how));

    // Y evicted while its slot and signature block take no writes
    bucket = slot_y / 4;
    frames_of_phase(trace, 4, frames);
    foreach (frames[index]) begin
      buckets_of(frames[index], first, second);
      if (first == bucket || second == bucket) shared++;
    end
    el_report::check(shared == 0,
                     $sformatf("write-back reuse: %0d new flows of phase 4 hash to bucket %0d", shared,
                               bucket));
    // valid entries, bit 63, of the other slots of the bucket
    for (int index = 0; index < 4; index++)
      if (signature_entry(bucket, index) >= 64'h8000_0000_0000_0000 && bucket * 4 + index != slot_y)
        neighbours++;
    open_write_window(SLOT_BASE + 40'(slot_y) * 128, SLOT_BASE + 40'(slot_y) * 128 + 127);
    if (entry_writes) entry_window = open_entry_window(bucket, slot_y % 4, 1);
    else open_write_window(SIG_BASE + 40'(bucket) * 32, SIG_BASE + 40'(bucket) * 32 + 31);
    foreach (frames[index]) begin
      model.process(frames[index]);
      mac.push(frames[index]);
    end
    close_write_windows(failed);
    el_report::note($sformatf({"write-back reuse: %0d writes to slot %0d and bucket %0d failed, ",
                               "%0d other flows stored in the bucket"}, failed, slot_y, bucket,
                              neighbours));
    el_report::check(failed >= 4, $sformatf("write-back reuse: %0d failed writes, Y not written back",
                                            failed));
    if (entry_writes) begin
      el_report::note($sformatf({"write-back reuse: %0d failed writes to slot %0d, entry %0d of ",
                                 "bucket %0d written %0d times with written set and OKAY, %0d ",
                                 "times with SLVERR"}, window_failures[0], slot_y, slot_y % 4,
                                bucket, entry_window.passed, window_failures[1]));
      el_report::check(window_failures[0] >= 4,
                       $sformatf("write-back reuse: %0d failed context writes, Y not written back",
                                 window_failures[0]));
    end
    expect_write_errors(failed);
    check_error_registers(0, 1);
    if (entry_writes) begin
      repeat (20000) @(posedge clk);
      watchdog.kick();
    end

    // Y's next segment, as Y's own or as a frame of an unknown flow, which
    // POLICY.UNTRACKED 0 inserts as a new flow (section 8.3)
    frames_of_phase(trace, 5, frames);
    last_frame = frames[0];
    read_counter(el_ref_model::FLOW_INSERT, inserted[0]);
    read_counter(el_ref_model::DROP_BLOCKED, blocked[0]);
    mac.push(last_frame);
    mac.wait_idle();
    repeat (5000) begin
      @(posedge clk);
      while (host.frames.size() > 0) seen.push_back(host.frames.pop_front());
    end
    watchdog.kick();
    read_counter(el_ref_model::FLOW_INSERT, inserted[1]);
    read_counter(el_ref_model::DROP_BLOCKED, blocked[1]);
    how = inserted[1] > inserted[0] ? "met as a frame of an unknown flow" : "handled as Y's own";
    el_report::note($sformatf("write-back reuse: Y's segment %s, DROP_BLOCKED +%0d, FLOW_INSERT +%0d", how,
                              blocked[1] - blocked[0], inserted[1] - inserted[0]));
    el_report::check(blocked[1] == blocked[0],
                     "write-back reuse: Y's segment dropped as blocked, with the state of flow X");
    if (inserted[1] > inserted[0]) model.fail_write_back(key_of(last_frame));
    model.process(last_frame);
    foreach (seen[index]) take_frame(seen[index]);
    drain_egress(50000);
    check_counters();
    check_events();
  endtask

  // ==========================================================================
  // Blocks of a flow removed by failed write-backs
  // ==========================================================================

  // Phase 0 holds eight segments in flow H. Every write to H's slot fails
  // while phase 1 evicts it, so its four context writes fail and the clear of
  // its entry removes it (interface specification, section 10.3). Its blocks
  // must return to the pool, so the sixteen holds of the two flows of phase 2
  // all find a block among the sixteen (sections 3.3 and 8.5).
  //
  // With entry_writes, every one-beat write of H's signature entry fails as
  // well, so its entry keeps the value of the insert. H has lost its state
  // all the same, and its next segment, ahead of the two flows, is the first
  // frame of a new flow.
  task automatic run_write_back_blocks(string frames_name, bit entry_writes = 0);
    static el_frame_file trace = new();
    el_frame frames    [$];
    el_frame held_frame = null;
    string   held_key;
    int      slot;
    longint  failed;
    longint  held      [2];
    longint  refused   [2];
    longint  start;
    if (!trace.load(frames_name)) el_report::error({"cannot read ", frames_name});
    mac.clear_statistics();

    // H holds eight segments
    frames_of_phase(trace, 0, frames);
    send_phase(frames);
    foreach (model.flows[key])
      if (model.flows[key].held.size() > 0) begin
        held_frame = model.flows[key].held[0].packet.frame;
        held_key   = key;
      end
    el_report::check(held_frame != null, "write-back blocks: the model holds nothing");
    if (held_frame == null) return;
    slot = stored_slot(held_frame);
    el_report::check(slot >= 0, "write-back blocks: flow H is not in the table");
    if (slot < 0) return;

    // H evicted while its slot takes no writes
    open_write_window(SLOT_BASE + 40'(slot) * 128, SLOT_BASE + 40'(slot) * 128 + 127);
    if (entry_writes) void'(open_entry_window(slot / 4, slot % 4, 0));
    frames_of_phase(trace, 1, frames);
    foreach (frames[index]) begin
      model.process(frames[index]);
      mac.push(frames[index]);
    end
    close_write_windows(failed);
    el_report::note($sformatf("write-back blocks: %0d writes to slot %0d failed", failed, slot));
    el_report::check(failed >= 4, $sformatf("write-back blocks: %0d failed writes, H not written back",
                                            failed));
    if (entry_writes) begin
      el_report::note($sformatf({"write-back blocks: %0d failed writes to slot %0d, %0d failed ",
                                 "writes of entry %0d of bucket %0d"}, window_failures[0], slot,
                                window_failures[1], slot % 4, slot / 4));
      el_report::check(window_failures[0] >= 4 && window_failures[1] > 0,
                       $sformatf({"write-back blocks: %0d failed context writes and %0d failed ",
                                  "entry writes, H's entry not written back"},
                                 window_failures[0], window_failures[1]));
    end else begin
      el_report::check(stored_slot(held_frame) < 0,
                       "write-back blocks: H's entry stays in the table after four failed context writes");
    end
    model.fail_write_back(held_key);
    expect_write_errors(failed);
    check_error_registers(0, 1);

    // two new flows hold eight segments each
    read_counter(el_ref_model::HELD, held[0]);
    read_counter(el_ref_model::HOLD_REFUSED, refused[0]);
    frames_of_phase(trace, 2, frames);
    send_phase(frames);
    start = cycle;
    do begin
      repeat (500) @(posedge clk);
      watchdog.kick();
      read_counter(el_ref_model::HELD, held[1]);
      read_counter(el_ref_model::HOLD_REFUSED, refused[1]);
    end while (held[1] - held[0] + refused[1] - refused[0] < 16 && cycle - start < 50000);
    el_report::note($sformatf("write-back blocks: HELD +%0d, HOLD_REFUSED +%0d for 16 future segments",
                              held[1] - held[0], refused[1] - refused[0]));
    el_report::check(held[1] - held[0] == 16 && refused[1] == refused[0],
                     $sformatf({"write-back blocks: HELD +%0d and HOLD_REFUSED +%0d for the 16 holds ",
                                "of the new flows; the blocks of H never returned to the pool"},
                               held[1] - held[0], refused[1] - refused[0]));
    check_counters();
    check_events();
  endtask
