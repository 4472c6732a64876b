// ============================================================================
// el_tb_drain.svh : normal load into a slot with a range still queued
// ============================================================================

  // RULE_STATUS is read whole and only some of its fields are checked
  /* verilator lint_off UNUSEDSIGNAL */

  // ==========================================================================
  // Load behind a held intake
  // ==========================================================================

  // The old flow holds set A and ends right behind a burst of a set B flow,
  // so its last range is still queued ahead of el_disp when GEN_FLOWS of
  // A's slot reads zero. Set C is started into that slot at once. The load
  // must wait until the range has been scanned with A, so A's match of the
  // last frame is in the ring when DONE is read.
  localparam int DRAIN_RULE = 11;

  function automatic int ring_matches(int rule, bit [31:0] head);
    el_event record;
    int      count = 0;
    for (int index = 0; index < int'(head); index++) begin
      record = new();
      record.unpack(dram.peek(RING_BASE + 40'(index * 32)));
      if (record.kind == el_event::MATCH && record.rule == rule) count++;
    end
    return count;
  endfunction

  task automatic run_drain(string prefix, int dfas);
    string     folder_b;
    string     folder_c;
    el_frame   frames [$];
    int        slot_a;
    int        slot_b;
    int        slot_c;
    int        polls = 0;
    bit [31:0] count;
    bit [31:0] status;
    bit [31:0] head;
    if (!$value$plusargs("rules_b=%s", folder_b)) el_report::error("+rules_b missing");
    if (!$value$plusargs("rules_c=%s", folder_c)) el_report::error("+rules_c missing");
    start_generations(slot_a);

    push_phase(prefix, 0, frames);
    drain_egress(100000);
    start_load(folder_b, RULE_BASE + IMAGE_STEP, 0);
    finish_load("set B", slot_b);
    el_report::check(slot_b != slot_a, "set B went into the slot of the generation in use");
    generations.load(slot_b, rule_set(folder_b, dfas));

    // load C as soon as A counts no live flow
    push_phase(prefix, 1, frames);
    do begin
      read_register(REG_GEN_FLOWS + 12'(slot_a * 4), count);
      polls++;
      if (polls % 1000 == 0) watchdog.kick();
    end while (count != 0 && polls < 100000);
    el_report::check(count == 0, "GEN_FLOWS of set A never read zero");
    start_load(folder_c, RULE_BASE + 2 * IMAGE_STEP, 0);
    read_register(REG_RING_HEAD, head);
    el_report::check(ring_matches(DRAIN_RULE, head) == 0,
                     "drain test: the old flow's last range was not held behind the burst");

    wait_status(REG_RULE_STATUS, 1, 8000, "set C: RULE_STATUS.DONE");
    read_register(REG_RING_HEAD, head);
    el_report::check(ring_matches(DRAIN_RULE, head) == 1,
                     "set C loaded before the old flow's last range was scanned with set A");
    read_register(REG_RULE_STATUS, status);
    el_report::check(!status[2], "set C: RULE_STATUS.ERROR");
    slot_c = int'(status[4]);
    loaded_slots.push_back(slot_c);
    el_report::check(slot_c == slot_a, "set C did not go into the freed slot");
    generations.load(slot_c, rule_set(folder_c, dfas));
    drain_egress(100000);
    check_generation_flows("after set C");

    push_phase(prefix, 2, frames);
    finish_generations();
    check_generation_flows("at the end");
  endtask

  /* verilator lint_on UNUSEDSIGNAL */
