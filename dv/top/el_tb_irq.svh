// ============================================================================
// el_tb_irq.svh : holdoff restart with records left unread
// ============================================================================

  // ==========================================================================
  // Holdoff restart
  // ==========================================================================

  localparam int     IRQ_REARM_ROUNDS = 3;
  // Cycles allowed between the expected and the seen rise of irq. Both rises
  // come from timer expiries on the same tick divider and through the same
  // status path, so their distance is a whole number of ticks.
  localparam longint IRQ_REARM_SLACK = 2;

  // First cycle with irq high, watched every cycle; -1 when limit passes first.
  task automatic wait_irq_rise(longint limit, output longint rise);
    longint start = cycle;
    rise = -1;
    while (cycle - start < limit) begin
      @(posedge clk);
      watchdog.kick();
      if (irq === 1'b1) begin
        rise = cycle;
        break;
      end
    end
  endtask

  task automatic clear_event(string what);
    write_register(REG_IRQ_STATUS, 32'h1);
    repeat (2) @(posedge clk);
    el_report::check(irq === 1'b0, $sformatf("irq-rearm: irq high after the clear %s", what));
  endtask

  // Software clears EVENT and leaves the pending records unread. The holdoff
  // timer started again at its last expiry, so EVENT must return exactly
  // IRQ_HOLDOFF ticks after the previous rise and never earlier (interface
  // specification, section 10.2). The rise after the last clear is left set.
  task automatic check_rearm();
    bit [31:0] head;
    bit [31:0] tail;
    bit [31:0] head_after;
    int        pending;
    longint    ticks;
    longint    divider;
    longint    period;
    longint    previous;
    longint    rise;
    string     distances = "";

    read_register(REG_RING_HEAD, head);
    read_register(REG_RING_TAIL, tail);
    pending = int'((head - tail) & ((32'h1 << RING_LOG2) - 1));
    el_report::check(pending > 0 && (irq_threshold == 0 || pending < int'(irq_threshold)),
                     $sformatf("irq-rearm: %0d records pending, IRQ_THRESHOLD %0d", pending,
                               irq_threshold));
    ticks   = irq_holdoff == 0 ? 1 : longint'(irq_holdoff);
    divider = tick_div == 0 ? 1 : longint'(tick_div);
    period  = ticks * divider;

    if (irq === 1'b1) clear_event("before the first rise");
    wait_irq_rise(period + divider + 200, previous);
    el_report::check(previous >= 0, $sformatf("irq-rearm: no rise within %0d cycles of %0d records",
                                              period + divider + 200, pending));
    if (previous < 0) return;

    for (int round = 0; round < IRQ_REARM_ROUNDS; round++) begin
      clear_event($sformatf("in round %0d", round));
      wait_irq_rise(period + 2 * divider + 200, rise);
      el_report::check(rise >= 0, $sformatf("irq-rearm: EVENT not raised again within %0d cycles",
                                            period + 2 * divider + 200));
      if (rise < 0) return;
      el_report::check(rise - previous >= period - IRQ_REARM_SLACK,
                       $sformatf("irq-rearm: EVENT raised again %0d cycles after the previous rise, before the holdoff of %0d cycles",
                                 rise - previous, period));
      el_report::check(rise - previous <= period + IRQ_REARM_SLACK,
                       $sformatf("irq-rearm: EVENT raised again %0d cycles after the previous rise, holdoff %0d cycles",
                                 rise - previous, period));
      distances = {distances, $sformatf(" %0d", rise - previous)};
      previous  = rise;
    end

    read_register(REG_RING_HEAD, head_after);
    el_report::check(head_after == head, $sformatf("irq-rearm: RING_HEAD moved from %0d to %0d", head,
                                                   head_after));
    el_report::note($sformatf("irq-rearm: %0d records unread, EVENT raised again after%s cycles, holdoff %0d",
                              pending, distances, period));
  endtask
