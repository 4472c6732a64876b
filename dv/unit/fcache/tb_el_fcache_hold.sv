// ============================================================================
// tb_el_fcache_hold.sv : off-chip hold timers at full table
// ============================================================================

`include "el_defs.vh"
`include "el_ftbl_defs.vh"
`include "el_fcache_defs.vh"

// The record queue is updated in program order
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module tb_el_fcache_hold;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // Every entry is taken by a holding victim, records then keep coming in
  // four cycles of six, the highest rate of evictions and sweep steps that
  // the context port gives, and each hold load must leave within one scan
  // pass of its timeout falling due, plus AHEAD_CYCLES for each hold load
  // that left meanwhile. The specification's bound leaves the scan 16,384
  // cycles, and a load ahead costs the unit one more read of its word; the
  // table serves the loads at once here. PIPE_MARGIN covers the read,
  // decision and queue. A second round takes every entry again, from the
  // free list.
  localparam int HOLDS = EL_FC_HOLDS;
  localparam int TICK_CYCLES = 4;
  localparam int HOLD_TICKS = 16000;
  localparam int SCAN_PASS = 16384;
  localparam int PIPE_MARGIN = 16;
  localparam int AHEAD_CYCLES = 6;
  localparam int NOHOLD_SLOT = 1 << 20;
  localparam int ROUNDS = 2;
  localparam int CYCLE_LIMIT = 800000;
  // each victim's write-back is acknowledged this long after its stamp, and
  // the victims are taken in turn, so none is reused before its acknowledge
  localparam int ACK_CYCLES = 20;

  int errors;
  int cycle;

  // ==========================================================================
  // Clock, reset and time
  // ==========================================================================
  logic clk;
  initial clk = 1'b0;
  always #1 clk = ~clk;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  logic [EL_TIME_W-1:0] now;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL: tb_el_fcache_hold, cycle limit");
  end

  // now advances at every cycle divisible by TICK_CYCLES
  always @(negedge clk) now <= EL_TIME_W'(cycle / TICK_CYCLES);

  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
    if (errors > 10) $fatal(1, "FAIL: tb_el_fcache_hold, too many errors");
  endfunction

  // ==========================================================================
  // Unit under test
  // ==========================================================================
  logic                      install_valid;
  logic [     EL_FLOW_W-1:0] install_flow;
  logic [  EL_FC_HOLD_W-1:0] install_stamp;
  logic                      index_read_valid;
  logic [     EL_FLOW_W-1:0] index_read_flow;
  logic                      off_valid;
  logic [EL_FC_VICTIM_W-1:0] off_victim;
  logic                      off_hold;
  logic [     EL_SLOT_W-1:0] off_slot;
  logic [      EL_FCE_W-1:0] off_word;
  logic                      stamp_valid;
  logic [EL_FC_VICTIM_W-1:0] stamp_victim;
  logic [  EL_FC_HOLD_W-1:0] stamp_index;
  logic                      stamp_dirty;
  logic                      load_valid;
  logic                      load_ready;
  logic [     EL_SLOT_W-1:0] load_slot;
  logic                      load_dir;
  logic [      EL_AUX_W-1:0] load_aux;
  logic                      idle;
  logic                      written_valid;
  logic [EL_FC_VICTIM_W-1:0] written_victim;

  el_fcache_hold u_hold (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_hold_timeout(EL_TIME_W'(HOLD_TICKS)),
      .now             (now),
      .quiesce         (1'b0),
      .install_valid   (install_valid),
      .install_flow    (install_flow),
      .install_stamp   (install_stamp),
      .index_read_valid(index_read_valid),
      .index_read_flow (index_read_flow),
      .off_valid       (off_valid),
      .off_evict       (1'b1),
      .off_victim      (off_victim),
      .off_hold        (off_hold),
      .off_slot        (off_slot),
      .off_word        (off_word),
      .written_valid   (written_valid),
      .written_victim  (written_victim),
      .stamp_valid     (stamp_valid),
      .stamp_victim    (stamp_victim),
      .stamp_index     (stamp_index),
      .stamp_dirty     (stamp_dirty),
      .load_valid      (load_valid),
      .load_ready      (load_ready),
      .load_slot       (load_slot),
      .load_dir        (load_dir),
      .load_aux        (load_aux),
      .idle            (idle)
  );

  // ==========================================================================
  // Records
  // ==========================================================================
  // A record's way is read three cycles before its timer word arrives, as
  // in the cache. The ways carry whatever index the RAM starts with, which
  // names no entry of the record's slot.
  typedef struct {
    bit hold;
    int slot;
  } record_t;

  record_t pipe_record[3];
  bit      pipe_valid  [3];
  int      holds_sent;
  int      holds_limit;
  int      others_sent;
  int      since_of    [int];
  bit      loaded      [int];
  int      loads_seen;
  int      latest;
  bit      index_taken [int];
  int      stamps_new;
  int      victim_next;
  int      ack_victim[$];
  int      ack_cycle[$];
  int      loads_by_cycle[CYCLE_LIMIT+2];

  function automatic logic [EL_FCE_W-1:0] timer_of(int slot, int since);
    logic [EL_FCE_W-1:0] word;
    word = '0;
    word[EL_FCE_DIR] = slot[0];
    word[EL_FCE_LOW_LSB+:32] = 32'(slot * 3 + 1);
    word[EL_FCE_COUNT_LSB+:4] = 4'd1;
    word[EL_FCE_SINCE_LSB+:32] = 32'(since);
    return word;
  endfunction

  task automatic drive();
    bit issue;
    forever begin
      @(negedge clk);
      issue = (cycle % 6 == 0) || (cycle % 6 == 1) || (cycle % 6 == 3) || (cycle % 6 == 4);
      off_valid = pipe_valid[2];
      off_hold  = pipe_record[2].hold;
      off_slot  = EL_SLOT_W'(pipe_record[2].slot);
      off_victim = EL_FC_VICTIM_W'(victim_next % EL_FC_VICTIMS);
      if (pipe_valid[2]) victim_next++;
      off_word  = timer_of(pipe_record[2].slot, int'(now));
      if (pipe_valid[2] && pipe_record[2].hold) since_of[pipe_record[2].slot] = int'(now);
      pipe_valid[2]  = pipe_valid[1];
      pipe_record[2] = pipe_record[1];
      pipe_valid[1]  = pipe_valid[0];
      pipe_record[1] = pipe_record[0];
      pipe_valid[0]  = issue;
      if (issue && holds_sent < holds_limit) begin
        pipe_record[0].hold = 1'b1;
        pipe_record[0].slot = holds_sent;
        holds_sent++;
      end else if (issue) begin
        pipe_record[0].hold = 1'b0;
        pipe_record[0].slot = NOHOLD_SLOT + others_sent;
        others_sent++;
      end
      index_read_valid = issue;
      index_read_flow  = EL_FLOW_W'($urandom);
    end
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  // Every holding victim is given an entry of its own, and every hold load
  // names a holding slot once, with its aux, no earlier than HOLD_TIMEOUT
  // and within one scan pass of falling due.
  always @(negedge clk) begin
    written_valid = 1'b0;
    if (ack_cycle.size() != 0 && ack_cycle[0] <= cycle) begin
      written_valid  = 1'b1;
      written_victim = EL_FC_VICTIM_W'(ack_victim.pop_front());
      void'(ack_cycle.pop_front());
    end
  end

  always @(posedge clk) begin
    int allowed;
    loads_by_cycle[cycle] = loads_seen;
    if (rst_n && stamp_valid) begin
      ack_victim.push_back(int'(stamp_victim));
      ack_cycle.push_back(cycle + ACK_CYCLES);
    end
    if (rst_n && stamp_valid && stamp_dirty) begin
      if (index_taken.exists(int'(stamp_index)))
        fail($sformatf("entry %0d given twice", stamp_index));
      index_taken[int'(stamp_index)] = 1'b1;
      stamps_new++;
    end
    if (rst_n && load_valid && load_ready) begin
      int slot;
      int due;
      slot = int'(load_slot);
      loads_seen++;
      if (!since_of.exists(slot)) begin
        fail($sformatf("hold load of slot %0d, which never held", slot));
      end else if (loaded.exists(slot)) begin
        fail($sformatf("second hold load of slot %0d", slot));
      end else begin
        loaded[slot] = 1'b1;
        due = (since_of[slot] + HOLD_TICKS) * TICK_CYCLES;
        if (int'(now) - since_of[slot] < HOLD_TICKS)
          fail($sformatf("slot %0d: hold load after %0d ticks", slot, int'(now) - since_of[slot]));
        if (cycle - due > latest) latest = cycle - due;
        allowed = SCAN_PASS + PIPE_MARGIN;
        if (due >= 0 && due <= cycle) allowed += AHEAD_CYCLES * (loads_seen - 1 - loads_by_cycle[due]);
        if (cycle - due > allowed)
          fail($sformatf("slot %0d: hold load %0d cycles after it fell due, at most %0d", slot,
                         cycle - due, allowed));
        if (load_aux[EL_AUX_LOWSEQ_LSB+:32] != 32'(slot * 3 + 1) || load_dir != slot[0] ||
            load_aux[EL_AUX_COUNT_LSB+:EL_AUX_COUNT_W] != EL_AUX_COUNT_W'(1))
          fail($sformatf("slot %0d: hold load with the wrong direction or aux", slot));
      end
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    int deadline;
    errors        = 0;
    cycle         = 0;
    holds_limit   = 0;
    rst_n         = 1'b0;
    install_valid = 1'b0;
    install_flow  = '0;
    install_stamp = '0;
    load_ready    = 1'b1;
    off_valid     = 1'b0;
    index_read_valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      drive();
    join_none
    // the second round takes every entry from the free list
    for (int round = 1; round <= ROUNDS; round++) begin
      index_taken.delete();
      holds_limit = round * HOLDS;
      wait (holds_sent == round * HOLDS);
      deadline = (int'(now) + HOLD_TICKS) * TICK_CYCLES + SCAN_PASS + HOLDS * AHEAD_CYCLES;
      while (loads_seen < round * HOLDS && cycle < deadline) @(negedge clk);
      if (stamps_new != round * HOLDS)
        fail($sformatf("round %0d: %0d of %0d holding victims given an entry", round,
                       stamps_new, round * HOLDS));
      if (loads_seen != round * HOLDS)
        fail($sformatf("round %0d: %0d of %0d hold loads", round, loads_seen, round * HOLDS));
    end
    $display("off-chip timers: %0d entries, %0d hold loads, latest %0d cycles after due",
             stamps_new, loads_seen, latest);
    if (errors == 0) $display("PASS: tb_el_fcache_hold full_table");
    else $fatal(1, "FAIL: tb_el_fcache_hold full_table");
    $finish;
  end

endmodule
