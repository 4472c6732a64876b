// ============================================================================
// el_tb_reload.svh : repeated replace loads of one generation slot
// ============================================================================

  // ==========================================================================
  // Replace loads past an idle flow
  // ==========================================================================

  // Set B goes into the free slot and set C replaces A, both in replace mode.
  // The idle flow then sends under C, ending on pattern heads, and stays idle
  // while C is loaded over its slot eight more times, each after a replace of
  // B's slot. The model restarts the flow's states at every replace, so its
  // last frames must match nothing across the loads. The active flow sends
  // a pattern in two frames a pause apart before every load, and must match
  // through the state saved under the image that is current at the time.
  localparam int RELOADS     = 8;
  localparam int RELOAD_WAIT = 3000;

  task automatic replace_into(string folder, bit [39:0] address, int slot, string what);
    int taken;
    drain_egress(100000);
    start_load(folder, address, 1);
    generations.replace(slot, rule_set(folder, 2));
    finish_load(what, taken);
    el_report::check(taken == slot, $sformatf("%s went into slot %0d, expected %0d", what, taken, slot));
  endtask

  task automatic run_reload(string prefix, int dfas);
    string   folder_b;
    string   folder_c;
    el_frame frames [$];
    int      slot_a;
    int      slot_b;
    int      match_count = 0;
    if (!$value$plusargs("rules_b=%s", folder_b)) el_report::error("+rules_b missing");
    if (!$value$plusargs("rules_c=%s", folder_c)) el_report::error("+rules_c missing");
    el_report::check(dfas == 2, "reload test: the rule sets have two DFAs");
    start_generations(slot_a);
    slot_b = 1 - slot_a;

    push_phase(prefix, 0, frames);
    replace_into(folder_b, RULE_BASE + IMAGE_STEP, slot_b, "set B");
    replace_into(folder_c, RULE_BASE + 2 * IMAGE_STEP, slot_a, "set C");
    push_phase(prefix, 1, frames);

    for (int load = 0; load < RELOADS; load++) begin
      drain_egress(100000);
      push_phase(prefix, 2 + 2 * load, frames);
      drain_egress(100000);
      repeat (RELOAD_WAIT) @(posedge clk);
      watchdog.kick();
      push_phase(prefix, 3 + 2 * load, frames);
      replace_into(folder_b, RULE_BASE + IMAGE_STEP, slot_b, $sformatf("set B, load %0d", load + 1));
      replace_into(folder_c, RULE_BASE + 2 * IMAGE_STEP, slot_a,
                   $sformatf("set C, load %0d", load + 2));
    end
    write_register(REG_RULE_CTRL, 32'h0);

    push_phase(prefix, 2 + 2 * RELOADS, frames);
    finish_generations();
    check_generation_flows("at the end");

    // the active flow's split patterns are in the expected records
    foreach (model.events[index]) if (model.events[index].kind == el_event::MATCH) match_count++;
    el_report::note($sformatf("reload: %0d MATCH records in the model", match_count));
    el_report::check(match_count >= 2 * RELOADS, "reload: the model holds fewer matches than split patterns");
  endtask
