// ============================================================================
// tb_el_evq.sv : event ring writer unit test
// ============================================================================

// Model variables update immediately inside clocked processes.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off SYNCASYNCNET */
module tb_el_evq;

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam int SOURCES     = 5;
  localparam int EVENTS      = 600;
  // one write response in ERROR_RATE is SLVERR with +errors
  localparam int ERROR_RATE  = 12;
  localparam int RING_LOG2   = 4;
  localparam int RING        = 1 << RING_LOG2;
  localparam int WATCHDOG    = 400000;
  localparam int IRQ_LAG     = 1;
  localparam logic [39:0] BASE = 40'h12_3456_7000;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic clk;
  logic rst_n = 1'b0;

  logic [SOURCES-1:0] src_valid;
  logic [SOURCES-1:0] src_ready;
  logic [255:0]       src_event [SOURCES];

  logic         axi_awvalid;
  logic         axi_awready;
  logic [4:0]   axi_awtag;
  logic [39:0]  axi_awaddr;
  logic [7:0]   axi_awlen;
  logic         axi_wvalid;
  logic         axi_wready;
  logic [255:0] axi_wdata;
  logic         axi_wlast;
  logic         axi_bvalid;
  logic         axi_bready;
  logic [4:0]   axi_btag;
  logic [1:0]   axi_bresp;

  logic [19:0]  ring_tail;
  logic [19:0]  irq_threshold;
  logic [15:0]  irq_holdoff;
  logic         tick;
  logic [31:0]  now;
  logic [19:0]  ring_head;
  logic         irq_set;
  logic [1:0]   cnt_inc;
  logic         idle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  el_evq dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .act_valid         (src_valid[0]),
      .act_ready         (src_ready[0]),
      .act_event         (src_event[0]),
      .tcp_valid         (src_valid[1]),
      .tcp_ready         (src_ready[1]),
      .tcp_event         (src_event[1]),
      .ftbl_valid        (src_valid[2]),
      .ftbl_ready        (src_ready[2]),
      .ftbl_event        (src_event[2]),
      .rsm_valid         (src_valid[3]),
      .rsm_ready         (src_ready[3]),
      .rsm_event         (src_event[3]),
      .csr_valid         (src_valid[4]),
      .csr_ready         (src_ready[4]),
      .csr_event         (src_event[4]),
      .axi_awvalid       (axi_awvalid),
      .axi_awready       (axi_awready),
      .axi_awtag         (axi_awtag),
      .axi_awaddr        (axi_awaddr),
      .axi_awlen         (axi_awlen),
      .axi_wvalid        (axi_wvalid),
      .axi_wready        (axi_wready),
      .axi_wdata         (axi_wdata),
      .axi_wlast         (axi_wlast),
      .axi_bvalid        (axi_bvalid),
      .axi_bready        (axi_bready),
      .axi_btag          (axi_btag),
      .axi_bresp         (axi_bresp),
      .cfg_ring_base     (BASE[39:0]),
      .cfg_ring_size_log2(5'(RING_LOG2)),
      .cfg_ring_tail     (ring_tail),
      .cfg_irq_threshold (irq_threshold),
      .cfg_irq_holdoff   (irq_holdoff),
      .tick              (tick),
      .now               (now),
      .ring_head         (ring_head),
      .irq_set           (irq_set),
      .cnt_inc           (cnt_inc),
      .idle              (idle)
  );

  // ==========================================================================
  // Model state
  // ==========================================================================
  // A taken record is pending until its write response. An OKAY response
  // makes it readable by software. An error response loses it together with
  // every record taken up to that cycle, whose responses are then ignored,
  // and frees their ring positions.
  logic [255:0] pending[$];
  logic [255:0] confirmed[$];
  logic [255:0] ring_mem[RING];
  bit           error_mode;
  int           lost;
  int           errors;
  int           sent;
  int           kept;
  int           expected_lost;
  int           full_lost;
  int           error_lost;
  int           discard_left;
  int           bresp_errors;
  int           cycle;
  bit           irq_mode;
  int           events_total;
  int           tick_div;
  logic [39:0]  aw_queue[$];
  logic [255:0] w_queue[$];
  logic [1:0]   b_queue[$];

  // The first ten faults are printed, the rest only counted.
  task automatic fail(input string what);
    if (errors < 10) $display("FAIL tb_el_evq: %s (cycle %0d)", what, cycle);
    errors++;
  endtask

  // ==========================================================================
  // Time base
  // ==========================================================================
  // Random ticks by default; +irq ticks every tick_div cycles as the divider does.
  int tick_phase;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (irq_mode) begin
      tick       <= (tick_phase == tick_div - 1);
      tick_phase <= (tick_phase == tick_div - 1) ? 0 : tick_phase + 1;
    end else begin
      tick <= ($urandom_range(0, 7) == 0);
    end
    if (tick) now <= now + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_el_evq: watchdog sent=%0d checked=%0d lost=%0d head=%0d tail=%0d idle=%0d",
               sent, checked, lost, ring_head, ring_tail, idle);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Source bursts
  // ==========================================================================
  // With +irq the sources stop now and then, so the ring empties and the
  // holdoff starts again from an empty ring.
  bit source_on;
  int source_left;

  always @(posedge clk) begin
    if (!rst_n || !irq_mode) begin
      source_on   <= 1'b1;
      source_left <= 0;
    end else if (source_left == 0) begin
      source_on   <= !source_on;
      source_left <= source_on ? $urandom_range(100, 3000) : $urandom_range(5, 60);
    end else begin
      source_left <= source_left - 1;
    end
  end

  // ==========================================================================
  // Sources and write responses, in one process so that a record taken in
  // the cycle of an error response is lost with it
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      src_valid <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if (src_valid[s] && src_ready[s]) begin
          logic [255:0] expected;
          expected = src_event[s];
          expected[127:96] = now;
          if ((((kept & (RING - 1)) - int'(ring_tail)) & (RING - 1)) == RING - 1) begin
            expected_lost++;
            full_lost++;
          end else begin
            pending.push_back(expected);
            kept++;
          end
          src_valid[s] <= 1'b0;
        end else if (!src_valid[s] && sent < events_total && source_on && $urandom_range(0, 3) == 0) begin
          src_valid[s] <= 1'b1;
          src_event[s] <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                           $urandom};
          src_event[s][7:0] <= 8'(s + 1);
          sent = sent + 1;
        end
      end
      if (axi_bvalid && axi_bready) begin
        if (discard_left > 0) begin
          discard_left--;
        end else if (axi_bresp != 2'b00) begin
          if (pending.size() == 0) fail("write response without a record");
          expected_lost += pending.size();
          error_lost += pending.size();
          discard_left = pending.size() - 1;
          kept -= pending.size();
          pending.delete();
        end else if (pending.size() == 0) begin
          fail("write response without a record");
        end else begin
          confirmed.push_back(pending.pop_front());
        end
      end
    end
  end

  always @(posedge clk) if (rst_n) lost <= lost + int'(cnt_inc);

  // ==========================================================================
  // DRAM write model
  // ==========================================================================
  // A write answered with an error leaves the record position unchanged.
  always @(posedge clk) begin
    if (!rst_n) begin
      axi_awready <= 1'b0;
      axi_wready  <= 1'b0;
      axi_bvalid  <= 1'b0;
    end else begin
      axi_awready <= ($urandom_range(0, 2) != 0);
      axi_wready  <= ($urandom_range(0, 2) != 0);
      if (axi_awvalid && axi_awready) begin
        if (axi_awlen != 0) fail("burst longer than one beat");
        if (axi_awtag != 0) fail("unexpected tag");
        if (axi_awaddr[4:0] != 0) fail("unaligned record address");
        aw_queue.push_back(axi_awaddr);
      end
      if (axi_wvalid && axi_wready) begin
        if (!axi_wlast) fail("wlast missing");
        w_queue.push_back(axi_wdata);
      end
      if (aw_queue.size() > 0 && w_queue.size() > 0) begin
        logic [39:0] address;
        logic [255:0] data;
        logic [1:0] response;
        int index;
        address  = aw_queue.pop_front();
        data     = w_queue.pop_front();
        response = (error_mode && $urandom_range(1, ERROR_RATE) == 1) ? 2'b10 : 2'b00;
        index    = int'((address - BASE) >> 5);
        if (index < 0 || index >= RING) fail("record outside the ring");
        else if (response == 2'b00) ring_mem[index] = data;
        b_queue.push_back(response);
      end
      if (axi_bvalid && axi_bready) begin
        axi_bvalid <= 1'b0;
      end else if (!axi_bvalid && b_queue.size() > 0 && $urandom_range(0, 4) == 0) begin
        axi_bvalid <= 1'b1;
        axi_bresp  <= b_queue.pop_front();
        if (axi_bresp != 2'b00) bresp_errors++;
      end
    end
  end

  assign axi_btag = '0;

  // ==========================================================================
  // Software model
  // ==========================================================================
  // By default software reads the ring slowly so it fills and drops records.
  // With +irq it answers IRQ_STATUS.EVENT after a random delay, clears it and
  // reads none, some or all of the pending records, and now and then moves
  // RING_TAIL over several records without an interrupt.
  int checked;
  bit event_status;
  int service_delay;
  int event_clears;
  int clears_unread;

  task automatic read_records(int count);
    logic [255:0] expected;
    for (int index = 0; index < count; index++) begin
      if (confirmed.size() == 0) begin
        fail("record in the ring that was not written");
        return;
      end
      expected = confirmed.pop_front();
      if (ring_mem[(int'(ring_tail) + index) & (RING - 1)] !== expected)
        fail($sformatf("ring record %0d differs", (int'(ring_tail) + index) & (RING - 1)));
    end
  endtask

  always @(posedge clk) begin
    automatic int waiting = int'(20'((ring_head - ring_tail) & 20'(RING - 1)));
    automatic int take = 0;
    automatic bit clear = 1'b0;
    if (!rst_n) begin
      ring_tail     <= '0;
      event_status  <= 1'b0;
      service_delay <= 0;
    end else if (!irq_mode) begin
      if (waiting > 0 && $urandom_range(0, 9) == 0) take = 1;
    end else begin
      if (event_status && service_delay > 0) begin
        service_delay <= service_delay - 1;
      end else if (event_status) begin
        clear = 1'b1;
        case ($urandom_range(0, 9))
          0, 1, 2, 3: take = 0;
          4, 5, 6, 7: take = (waiting == 0) ? 0 : $urandom_range(1, waiting);
          default:    take = waiting;
        endcase
        event_clears++;
        if (take < waiting) clears_unread++;
        service_delay <= $urandom_range(0, 40);
      end else if (waiting > 0 && $urandom_range(0, 299) == 0) begin
        take = $urandom_range(1, waiting);
      end
      // a set in the cycle of the clear wins
      event_status <= irq_set || (event_status && !clear);
    end
    if (rst_n && take > 0) begin
      read_records(take);
      ring_tail <= (ring_tail + 20'(take)) & 20'(RING - 1);
      checked   <= checked + take;
    end
  end

  // ==========================================================================
  // Interrupt model
  // ==========================================================================
  // Written from the interrupt rule of the specification. irq_set must be
  // high once the pending count has been at least IRQ_THRESHOLD (not zero)
  // for two cycles. Below the threshold the holdoff expires at the
  // IRQ_HOLDOFF-th tick after its start and starts again. Whether a tick in
  // the start cycle counts is left open, and the start and irq_set may each
  // lag by IRQ_LAG cycles, so an expiry is accepted between the tick ending
  // the early count and IRQ_LAG cycles after the tick ending the late count.
  // Any other cycle of irq_set below the threshold is a fault. With +irq the
  // ticks are regular, so two expiries of one run must lie exactly
  // IRQ_HOLDOFF ticks apart.
  int  over_cycles;
  int  holdoff_ticks;
  bit  level_before;
  int  pending_before;
  int  tail_before;
  bit  timer_on;
  int  early_ticks;
  int  late_ticks;
  int  early_from;
  int  late_from;
  int  late_done;
  int  ticks_since;
  int  grace_until;
  bit  grace_open;
  bit  pulse_in_run;
  int  level_checks;
  int  expiries;
  int  restarts;
  int  starts_empty;
  int  starts_tail;
  int  stop_expiries;

  always @(posedge clk) begin
    automatic int count   = int'(20'((ring_head - ring_tail) & 20'(RING - 1)));
    automatic bit level   = irq_threshold != 0 && count >= int'(irq_threshold);
    automatic bit waiting = count > 0 && !level;
    if (!rst_n) begin
      timer_on       = 1'b0;
      grace_open     = 1'b0;
      level_before   = 1'b0;
      pending_before = 0;
      tail_before    = 0;
    end else begin
      // threshold
      if (level && !irq_set) over_cycles++;
      if (level && level_before) begin
        level_checks++;
        if (!irq_set) fail($sformatf("pending %0d at IRQ_THRESHOLD %0d without irq_set", count,
                                     irq_threshold));
      end

      // holdoff start and stop
      if (waiting && !timer_on) begin
        timer_on     = 1'b1;
        pulse_in_run = 1'b0;
        early_from   = cycle;
        late_from    = cycle + IRQ_LAG + 1;
        early_ticks  = 0;
        late_ticks   = 0;
        if (pending_before == 0) starts_empty++;
        else if (level_before && tail_before != int'(ring_tail)) starts_tail++;
      end else if (!waiting && timer_on) begin
        timer_on    = 1'b0;
        grace_open  = 1'b1;
        grace_until = cycle + IRQ_LAG;
      end
      if (grace_open && cycle > grace_until) grace_open = 1'b0;

      // tick count
      if (timer_on && tick) begin
        ticks_since++;
        if (cycle >= early_from) early_ticks++;
        if (cycle >= late_from) begin
          late_ticks++;
          if (late_ticks == holdoff_ticks) late_done = cycle;
        end
      end

      // expiry
      if (irq_set && !level && !level_before) begin
        if (timer_on && early_ticks >= holdoff_ticks) begin
          expiries++;
          if (pulse_in_run) begin
            restarts++;
            if (irq_mode && ticks_since != holdoff_ticks)
              fail($sformatf("holdoff expired again %0d ticks after the previous expiry, not %0d",
                             ticks_since, holdoff_ticks));
          end
          pulse_in_run = 1'b1;
          ticks_since  = 0;
          early_from   = cycle;
          late_from    = cycle + IRQ_LAG + 1;
          early_ticks  = tick ? 1 : 0;
          late_ticks   = 0;
        end else if (grace_open && early_ticks >= holdoff_ticks) begin
          stop_expiries++;
          grace_open = 1'b0;
        end else begin
          fail($sformatf("irq_set with %0d pending below IRQ_THRESHOLD %0d, %0d of %0d holdoff ticks",
                         count, irq_threshold, timer_on ? early_ticks : 0, holdoff_ticks));
        end
      end else if (timer_on && late_ticks >= holdoff_ticks && cycle >= late_done + IRQ_LAG) begin
        fail($sformatf("holdoff of %0d ticks passed with %0d pending and no irq_set", holdoff_ticks,
                       count));
        early_from  = cycle;
        late_from   = cycle + IRQ_LAG + 1;
        early_ticks = 0;
        late_ticks  = 0;
      end

      level_before   = level;
      pending_before = count;
      tail_before    = int'(ring_tail);
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    error_mode    = $test$plusargs("errors");
    irq_mode      = $test$plusargs("irq");
    src_valid     = '0;
    cycle         = 0;
    now           = 0;
    tick          = 0;
    tick_phase    = 0;
    axi_bresp     = 2'b00;
    irq_threshold = 20'd6;
    irq_holdoff   = 16'd3;
    tick_div      = 1;
    events_total  = EVENTS;
    void'($value$plusargs("irq_threshold=%d", irq_threshold));
    void'($value$plusargs("irq_holdoff=%d", irq_holdoff));
    void'($value$plusargs("tick_div=%d", tick_div));
    void'($value$plusargs("events=%d", events_total));
    if (tick_div < 1) tick_div = 1;
    holdoff_ticks = (irq_holdoff == 0) ? 1 : int'(irq_holdoff);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (sent >= events_total);
    repeat (2000) @(posedge clk);
    wait (idle && ring_head == ring_tail);
    repeat (5) @(posedge clk);
    if (confirmed.size() != 0 || pending.size() != 0)
      fail($sformatf("%0d written records never read", confirmed.size() + pending.size()));
    if (full_lost == 0) fail("ring never filled, full handling not exercised");
    if (error_mode && error_lost == 0) fail("no record lost by an error response");
    if (!error_mode && bresp_errors != 0) fail("error response without +errors");
    if (over_cycles > 1) fail($sformatf("threshold met for %0d cycles without irq_set", over_cycles));
    if (irq_threshold != 1 && expiries == 0) fail("holdoff never expired");
    if (irq_mode && irq_threshold != 1 && restarts == 0) fail("holdoff never started again");
    if (irq_mode && irq_threshold != 1 && clears_unread == 0) fail("EVENT never cleared with records unread");
    if (irq_mode && starts_empty == 0) fail("holdoff never started from an empty ring");
    if (irq_mode && irq_threshold > 1 && starts_tail == 0)
      fail("holdoff never started by a RING_TAIL write below the threshold");
    if (irq_threshold != 0 && level_checks == 0) fail("threshold never held for two cycles");
    if (lost != expected_lost) fail($sformatf("lost %0d, expected %0d", lost, expected_lost));
    if (checked + lost != events_total)
      fail($sformatf("checked %0d + lost %0d != %0d", checked, lost, events_total));
    $display("tb_el_evq: IRQ_THRESHOLD %0d IRQ_HOLDOFF %0d, %0d threshold cycles, %0d expiries, %0d restarts",
             irq_threshold, irq_holdoff, level_checks, expiries, restarts);
    $display("tb_el_evq: %0d expiries at a stop, holdoff started %0d times from empty and %0d by RING_TAIL",
             stop_expiries, starts_empty, starts_tail);
    $display("tb_el_evq: EVENT cleared %0d times, %0d with records left unread", event_clears,
             clears_unread);
    if (errors > 10) $display("FAIL tb_el_evq: %0d faults in all", errors);
    if (errors == 0)
      $display("PASS tb_el_evq: %0d records checked, %0d lost on a full ring, %0d by %0d error responses",
               checked, full_lost, error_lost, bresp_errors);
    else $fatal(1);
    $finish;
  end

endmodule
