// ============================================================================
// el_tb_regs.svh : reset values of every register at the APB port of el_top
// ============================================================================

  // Every register resets to the value listed in the register table and bits
  // that no field covers read as zero (interface specification, section 4).
  // The expected values come from the table's CSV source, never from the RTL.
  el_reg_table reg_table;

  function automatic void load_register_table();
    string path;
    if (!$value$plusargs("reg_table=%s", path)) path = "sw/el_regs.csv";
    reg_table = new();
    el_report::check(reg_table.load(path), {"no register in the register table ", path});
    el_report::note($sformatf("register table: %0d words from %s", reg_table.words.size(), path));
  endfunction

  // Reads every word of the table and compares it with its reset value.
  task automatic check_register_resets(string when);
    bit [31:0] value;
    int        wrong = 0;
    foreach (reg_table.words[index]) begin
      el_reg_word word = reg_table.words[index];
      read_register(word.offset, value);
      if (value != word.reset) wrong++;
      el_report::check(value == word.reset,
                       $sformatf("%s: %s (offset %03h) reads %08h, reset value %08h", when, word.name,
                                 word.offset, value, word.reset));
    end
    watchdog.kick();
    el_report::note($sformatf("%s: %0d of %0d register words differ from their reset values",
                              when, wrong, reg_table.words.size()));
  endtask

  // Counts the words that read other than their reset values, and checks
  // that the words named in must_change are among them.
  task automatic count_register_changes(bit [11:0] must_change[$], output int changed);
    bit [31:0] value;
    changed = 0;
    foreach (reg_table.words[index]) begin
      el_reg_word word = reg_table.words[index];
      read_register(word.offset, value);
      if (value != word.reset) changed++;
      if (word.offset inside {must_change})
        el_report::check(value != word.reset,
                         $sformatf("%s (offset %03h) reads its reset value %08h before the reset",
                                   word.name, word.offset, value));
    end
    watchdog.kick();
  endtask

  // Writes the inverse of its reset value into every RW field, so that every
  // stored bit leaves its reset value, and reads each word back. CTRL.ENABLE
  // stays 0: it starts initialization at whatever bases are written, and the
  // reset after traffic covers it. W1C and W1S bits are written 0 and so
  // cleared or left alone.
  task automatic write_register_inverses();
    bit [31:0] value;
    bit [31:0] pattern;
    foreach (reg_table.words[index]) begin
      el_reg_word word = reg_table.words[index];
      if (word.writable == 32'd0) continue;
      pattern = ~word.reset & word.writable;
      if (word.offset == REG_CTRL) pattern[0] = 1'b0;
      write_register(word.offset, pattern);
    end
    foreach (reg_table.words[index]) begin
      el_reg_word word = reg_table.words[index];
      if (word.writable == 32'd0) continue;
      read_register(word.offset, value);
      el_report::check(value != word.reset,
                       $sformatf("%s (offset %03h) still reads its reset value %08h after a write",
                                 word.name, word.offset, value));
      el_report::check((value & ~word.covered) == 32'd0,
                       $sformatf("%s (offset %03h) reads %08h, bits no field covers set", word.name,
                                 word.offset, value));
    end
    watchdog.kick();
  endtask

  // Before initialization: the register table after the power-on reset, then
  // every RW field written away from its reset value, then a second reset that
  // must bring back every listed value. The power-on values of the flops are
  // random (+verilator+rand+reset+2), the second check holds whatever they were.
  task automatic check_resets_before_enable();
    load_register_table();
    check_register_resets("after the power-on reset");
    write_register_inverses();
    reset_block($urandom_range(8, 3));
    repeat (2) @(posedge clk);
    check_register_resets("after a reset that follows writes of every RW field");
  endtask

  // After traffic: the trace has run against the model, so counters, the ring
  // head, the generation counts and the rule status are away from their reset
  // values; a reset with the block idle must bring back every listed value.
  task automatic run_register_resets(string frames_name);
    int changed;
    run_trace(frames_name);
    // enabled, configured, a rule set loaded, records written, frames counted
    count_register_changes('{REG_CTRL, REG_STATUS, REG_STACK_BASE, REG_RING_BASE, REG_RING_HEAD,
                             REG_RULE_STATUS, REG_COUNTERS, REG_COUNTERS + 12'h010},
                           changed);
    el_report::note($sformatf("after traffic: %0d register words differ from their reset values",
                              changed));
    rst_n = 1'b0;
    host.cut();
    repeat ($urandom_range(8, 3)) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    el_report::check(dram.outstanding() == 0, "DRAM transactions survived the reset");
    check_register_resets("after a reset that follows traffic");
  endtask
