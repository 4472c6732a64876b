// ============================================================================
// el_tb_top.sv : top-level testbench around el_top
// ============================================================================

module el_tb_top #(
    parameter int FLOWS_LOG2 = 16
);
  import el_tb_pkg::*;
  import el_model_pkg::*;

  // registers
  localparam bit [11:0] REG_ID            = 12'h000;
  localparam bit [11:0] REG_CTRL          = 12'h008;
  localparam bit [11:0] REG_STATUS        = 12'h00C;
  localparam bit [11:0] REG_POLICY        = 12'h010;
  localparam bit [11:0] REG_HOLD_WINDOW   = 12'h020;
  localparam bit [11:0] REG_HOLD_TIMEOUT  = 12'h024;
  localparam bit [11:0] REG_IDLE_TIMEOUT  = 12'h028;
  localparam bit [11:0] REG_TICK_DIV      = 12'h02C;
  localparam bit [11:0] REG_SWEEP_RATE    = 12'h030;
  localparam bit [11:0] REG_SIG_BASE      = 12'h040;
  localparam bit [11:0] REG_SLOT_BASE     = 12'h048;
  localparam bit [11:0] REG_LIST_BASE     = 12'h050;
  localparam bit [11:0] REG_BLOCK_BASE    = 12'h058;
  localparam bit [11:0] REG_STACK_BASE    = 12'h060;
  localparam bit [11:0] REG_BLOCKS        = 12'h068;
  localparam bit [11:0] REG_RING_BASE     = 12'h070;
  localparam bit [11:0] REG_RING_SIZE     = 12'h078;
  localparam bit [11:0] REG_RING_HEAD     = 12'h07C;
  localparam bit [11:0] REG_RING_TAIL     = 12'h080;
  localparam bit [11:0] REG_IRQ_THRESHOLD = 12'h084;
  localparam bit [11:0] REG_IRQ_HOLDOFF   = 12'h088;
  localparam bit [11:0] REG_IRQ_STATUS    = 12'h08C;
  localparam bit [11:0] REG_IRQ_MASK      = 12'h090;
  localparam bit [11:0] REG_RULE_SRC      = 12'h0A0;
  localparam bit [11:0] REG_RULE_CTRL     = 12'h0A8;
  localparam bit [11:0] REG_RULE_STATUS   = 12'h0AC;
  localparam bit [11:0] REG_ERR_STATUS    = 12'h0C0;
  localparam bit [11:0] REG_ERR_CLIENT    = 12'h0C4;
  localparam bit [11:0] REG_COUNTERS      = 12'h100;
  localparam bit [31:0] ID_VALUE          = 32'h454C5354;

  // DRAM layout, every base 4 KiB aligned; large tables and pools move above 4 GiB
  localparam bit        WIDE       = FLOWS_LOG2 > 16;
  localparam bit [39:0] SIG_BASE   = WIDE ? 40'h10_0000_0000 : 40'h00_0010_0000;
  localparam bit [39:0] SLOT_BASE  = WIDE ? 40'h20_0000_0000 : 40'h00_0100_0000;
  localparam bit [39:0] LIST_BASE  = WIDE ? 40'h30_0000_0000 : 40'h00_0200_0000;
  localparam bit [39:0] SMALL_POOL = 40'h00_0300_0000;
  localparam bit [39:0] LARGE_POOL = 40'h40_0000_0000;
  localparam bit [39:0] STACK_BASE = 40'h00_0400_0000;
  localparam bit [39:0] RING_BASE  = 40'h00_0500_0000;
  localparam bit [39:0] RULE_BASE  = 40'h00_0600_0000;
  localparam int        RING_LOG2  = 16;
  localparam int        BUCKETS    = 1 << (FLOWS_LOG2 - 1);

  // configuration of the run, from plusargs
  int        blocks;
  bit [39:0] block_base;
  bit [31:0] policy;
  bit [31:0] hold_window;
  bit [31:0] hold_timeout;
  bit [31:0] idle_timeout;
  bit [31:0] tick_div;
  bit [31:0] sweep_rate;
  bit [31:0] irq_threshold;
  bit [31:0] irq_holdoff;
  int        compare_extra [$];
  longint    cycle;
  el_frame   egress_log    [$];
  bit        keep_egress;
  longint    quiet_longest;
  longint    egress_last;
  // AXI_ERROR records the model does not write but the ring may hold
  longint    error_records_spare;

  logic clk;
  // the bound checkers read the asynchronous reset inside disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Ports
  // ==========================================================================

  el_clock_if clock_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  el_axis_if ingress (
      .clk  (clk),
      .rst_n(rst_n)
  );
  el_axis_if egress (
      .clk  (clk),
      .rst_n(rst_n)
  );
  el_axi_if memory_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  el_apb_if apb_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  logic irq;

  el_top #(
      .FLOWS_LOG2(FLOWS_LOG2)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(ingress.tvalid),
      .s_axis_tready(ingress.tready),
      .s_axis_tdata (ingress.tdata),
      .s_axis_tkeep (ingress.tkeep),
      .s_axis_tlast (ingress.tlast),
      .s_axis_tuser (ingress.tuser),
      .m_axis_tvalid(egress.tvalid),
      .m_axis_tready(egress.tready),
      .m_axis_tdata (egress.tdata),
      .m_axis_tkeep (egress.tkeep),
      .m_axis_tlast (egress.tlast),
      .m_axis_tuser (egress.tuser),
      .m_axi_awvalid(memory_bus.awvalid),
      .m_axi_awready(memory_bus.awready),
      .m_axi_awid   (memory_bus.awid),
      .m_axi_awaddr (memory_bus.awaddr),
      .m_axi_awlen  (memory_bus.awlen),
      .m_axi_awsize (memory_bus.awsize),
      .m_axi_awburst(memory_bus.awburst),
      .m_axi_wvalid (memory_bus.wvalid),
      .m_axi_wready (memory_bus.wready),
      .m_axi_wdata  (memory_bus.wdata),
      .m_axi_wstrb  (memory_bus.wstrb),
      .m_axi_wlast  (memory_bus.wlast),
      .m_axi_bvalid (memory_bus.bvalid),
      .m_axi_bready (memory_bus.bready),
      .m_axi_bid    (memory_bus.bid),
      .m_axi_bresp  (memory_bus.bresp),
      .m_axi_arvalid(memory_bus.arvalid),
      .m_axi_arready(memory_bus.arready),
      .m_axi_arid   (memory_bus.arid),
      .m_axi_araddr (memory_bus.araddr),
      .m_axi_arlen  (memory_bus.arlen),
      .m_axi_arsize (memory_bus.arsize),
      .m_axi_arburst(memory_bus.arburst),
      .m_axi_rvalid (memory_bus.rvalid),
      .m_axi_rready (memory_bus.rready),
      .m_axi_rid    (memory_bus.rid),
      .m_axi_rdata  (memory_bus.rdata),
      .m_axi_rresp  (memory_bus.rresp),
      .m_axi_rlast  (memory_bus.rlast),
      .apb_psel     (apb_bus.psel),
      .apb_penable  (apb_bus.penable),
      .apb_pwrite   (apb_bus.pwrite),
      .apb_paddr    (apb_bus.paddr),
      .apb_pwdata   (apb_bus.pwdata),
      .apb_pstrb    (apb_bus.pstrb),
      .apb_pprot    (apb_bus.pprot),
      .apb_pready   (apb_bus.pready),
      .apb_prdata   (apb_bus.prdata),
      .apb_pslverr  (apb_bus.pslverr),
      .irq          (irq)
  );

  bind el_top el_top_chk port_checks (.*);

  // ==========================================================================
  // Components
  // ==========================================================================

  el_mac_driver   mac;
  el_host_monitor host;
  el_dram_model   dram;
  el_apb_driver   apb;
  el_watchdog     watchdog;
  el_rule_set     rules;
  el_ref_model    model;
  el_scoreboard   scoreboard;

  // ==========================================================================
  // Register access
  // ==========================================================================

  task automatic write_register(bit [11:0] address, bit [31:0] value);
    bit slverr;
    apb.write(address, value, slverr);
    el_report::check(!slverr, $sformatf("pslverr on write of %h", address));
  endtask

  task automatic read_register(bit [11:0] address, output bit [31:0] value);
    bit slverr;
    apb.read(address, value, slverr);
    el_report::check(!slverr, $sformatf("pslverr on read of %h", address));
  endtask

  task automatic write_base(bit [11:0] address, bit [39:0] value);
    write_register(address, value[31:0]);
    write_register(address + 12'h4, {24'h0, value[39:32]});
  endtask

  task automatic read_counter(int index, output longint value);
    bit [31:0] low;
    bit [31:0] high;
    read_register(REG_COUNTERS + 12'(index * 8), low);
    read_register(REG_COUNTERS + 12'(index * 8 + 4), high);
    value = longint'({high, low});
  endtask

  task automatic wait_status(bit [11:0] address, bit [4:0] bit_index, int limit, string what);
    bit [31:0] value;
    int        polls = 0;
    do begin
      read_register(address, value);
      repeat (50) @(posedge clk);
      polls++;
      watchdog.kick();
    end while (!value[bit_index] && polls < limit);
    el_report::check(value[bit_index], {what, " never set"});
  endtask

  // ==========================================================================
  // Bring-up
  // ==========================================================================

  task automatic configure();
    write_base(REG_SIG_BASE, SIG_BASE);
    write_base(REG_SLOT_BASE, SLOT_BASE);
    write_base(REG_LIST_BASE, LIST_BASE);
    write_base(REG_BLOCK_BASE, block_base);
    write_base(REG_STACK_BASE, STACK_BASE);
    write_register(REG_BLOCKS, blocks);
    write_base(REG_RING_BASE, RING_BASE);
    write_register(REG_RING_SIZE, RING_LOG2);
    write_register(REG_IRQ_THRESHOLD, irq_threshold);
    write_register(REG_IRQ_HOLDOFF, irq_holdoff);
    write_register(REG_IRQ_MASK, 32'h3);
    write_register(REG_POLICY, policy);
    write_register(REG_HOLD_WINDOW, hold_window);
    write_register(REG_HOLD_TIMEOUT, hold_timeout);
    write_register(REG_IDLE_TIMEOUT, idle_timeout);
    write_register(REG_TICK_DIV, tick_div);
    write_register(REG_SWEEP_RATE, sweep_rate);
    model.parse_error_forward = policy[0];
    model.table_full_drop     = policy[1];
    model.untracked_policy    = int'(policy[3:2]);
    model.hold_drop           = policy[4];
    model.evasion_forward     = policy[5];
    model.hold_window         = hold_window;
    model.flows_log2          = FLOWS_LOG2;
  endtask

  function automatic void read_configuration();
    string compare_text;
    int    value;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 1024;
    block_base = blocks > 4096 ? LARGE_POOL : SMALL_POOL;
    if (!$value$plusargs("policy=%h", policy)) policy = 32'h0;
    if (!$value$plusargs("hold_window=%d", hold_window)) hold_window = 32'h0010_0000;
    if (!$value$plusargs("hold_timeout=%d", hold_timeout)) hold_timeout = 32'h1000;
    if (!$value$plusargs("idle_timeout=%d", idle_timeout)) idle_timeout = 32'h0010_0000;
    if (!$value$plusargs("tick_div=%d", tick_div)) tick_div = 32'h258;
    if (!$value$plusargs("sweep_rate=%d", sweep_rate)) sweep_rate = 32'h100;
    if (!$value$plusargs("irq_threshold=%d", irq_threshold)) irq_threshold = 32'h1;
    if (!$value$plusargs("irq_holdoff=%d", irq_holdoff)) irq_holdoff = 32'h10;
    keep_egress = $test$plusargs("dump=");
    // extra counters compared exactly, as a list of counter indexes
    if ($value$plusargs("compare=%s", compare_text)) begin
      value = 0;
      for (int position = 0; position <= compare_text.len(); position++) begin
        if (position == compare_text.len() || compare_text[position] == ",") begin
          compare_extra.push_back(value);
          value = 0;
        end else begin
          value = value * 10 + int'(compare_text[position]) - 48;
        end
      end
    end
  endfunction

  task automatic load_rules(string folder);
    el_event record = new();
    void'(dram.load_image({folder, "/image.hex"}, RULE_BASE));
    write_base(REG_RULE_SRC, RULE_BASE);
    write_register(REG_RULE_CTRL, 32'h1);
    `EL_COVER(rule_load(0, 0))
    `EL_COVER(generation(rules.dfas.size()))
    wait_status(REG_RULE_STATUS, 1, 400, "RULE_STATUS.DONE");
    record.kind = el_event::RULE_LOADED;
    model.events.push_back(record);
  endtask

  // The signature clear writes F/2 blocks of 32 bytes, about 580,000 cycles at
  // FLOWS_LOG2 = 20, so the wait scales with the table.
  task automatic enable();
    write_register(REG_CTRL, 32'h1);
    wait_status(REG_STATUS, 0, 4000 << (FLOWS_LOG2 > 16 ? FLOWS_LOG2 - 16 : 0), "STATUS.READY");
  endtask

  task automatic start_components(longint cycle_limit);
    int latency;
    int jitter;
    mac        = new(ingress);
    host       = new(egress);
    dram       = new(memory_bus);
    apb        = new(apb_bus);
    if ($value$plusargs("latency=%d", latency)) dram.latency = latency;
    if ($value$plusargs("jitter=%d", jitter)) dram.jitter = jitter;
    // wire-rate ingress
    if ($test$plusargs("line_rate")) begin
      mac.gap_percent = 0;
      mac.set_rate(125, 12);
    end
    // ingress as fast as s_axis takes it, or one frame start every so many cycles
    if ($test$plusargs("back_to_back")) mac.gap_percent = 0;
    if ($value$plusargs("spacing=%d", mac.spacing)) mac.gap_percent = 0;
    void'($value$plusargs("host_ready=%d", host.ready_percent));
    watchdog   = new(clock_bus, cycle_limit, 100000);
    watchdog.watch(mac, host);
    apb.reset_outputs();
    fork
      mac.run();
      host.run();
      dram.run();
      watchdog.run();
    join_none
  endtask

  // A falling edge starts every reset, so the asynchronous reset takes hold
  // at once even when the run starts with it.
  task automatic reset_block(int cycles);
    rst_n = 1'b1;
    #0.1;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n = 1'b1;
  endtask

  // After every reset the block discards ingress up to the first tlast (interface
  // specification, section 5.1), so bring-up gives it one frame outside the model.
  task automatic discard_after_reset();
    el_frame filler = new();
    longint  discard;
    repeat (6) filler.data.push_back(8'hFF);
    repeat (6) filler.data.push_back(8'h02);
    filler.data.push_back(8'h88);
    filler.data.push_back(8'hB5);
    repeat (46) filler.data.push_back(8'($urandom()));
    mac.push(filler);
    while (mac.busy) begin
      @(posedge clk);
      watchdog.kick();
    end
    repeat (4) @(posedge clk);
    read_counter(el_ref_model::RESET_DISCARD, discard);
    el_report::check(discard == 1, $sformatf("RESET_DISCARD %0d after bring-up, expected 1", discard));
  endtask

  function automatic void new_model(string folder, int dfas);
    rules = new();
    void'(rules.load(folder, dfas));
    model      = new(rules);
    scoreboard = new(model);
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  function automatic void take_frame(el_frame frame);
    if (keep_egress) egress_log.push_back(frame);
    if (frame.last_cycle > egress_last) egress_last = frame.last_cycle;
    scoreboard.check_frame(frame);
  endfunction

  // The drain gives up after idle_limit cycles in which no frame was taken at
  // ingress and none left at egress. Egress alone is not enough, because held
  // frames keep it quiet for as long as their gaps stay open.
  task automatic drain_egress(int idle_limit);
    el_frame frame;
    int      idle = 0;
    longint  sent = mac.frames_sent;
    while (scoreboard.pending() > 0 && idle < idle_limit) begin
      if (host.frames.size() > 0) begin
        frame = host.frames.pop_front();
        take_frame(frame);
        watchdog.kick();
        idle = 0;
      end else begin
        @(posedge clk);
        idle++;
        if (mac.frames_sent != sent) idle = 0;
        sent = mac.frames_sent;
      end
      if (longint'(idle) > quiet_longest) quiet_longest = longint'(idle);
    end
    if (idle >= idle_limit)
      el_report::note($sformatf({"no progress for %0d cycles with %0d frames expected: ingress ",
                                 "sent %0d frames with %0d queued, s_axis tready %0d, %0d DRAM ",
                                 "transactions open"}, idle, scoreboard.pending(), mac.frames_sent,
                                mac.queue.size(), ingress.tready, dram.outstanding()));
    if (idle >= idle_limit && dram.outstanding() > 0) el_report::note({"DRAM: ", dram.describe()});
    repeat (200) @(posedge clk);
    while (host.frames.size() > 0) take_frame(host.frames.pop_front());
    scoreboard.check_drained();
  endtask

  task automatic check_counters();
    longint value;
    longint slack;
    int     exact[$] = '{
        el_ref_model::RX_FRAMES,
        el_ref_model::RX_BYTES,
        el_ref_model::TX_FRAMES,
        el_ref_model::TX_BYTES,
        el_ref_model::DROP_MAC_ERR,
        el_ref_model::DROP_CSUM,
        el_ref_model::DROP_MALFORMED,
        el_ref_model::UNINSPECTED,
        el_ref_model::RETRANS,
        el_ref_model::OUT_OF_WINDOW,
        el_ref_model::HELD,
        el_ref_model::HOLD_REFUSED,
        el_ref_model::EVASION,
        el_ref_model::MATCHES,
        el_ref_model::DROP_RULE,
        el_ref_model::DROP_BLOCKED,
        el_ref_model::SCAN_BYTES,
        el_ref_model::RELEASED
    };
    foreach (exact[index]) begin
      read_counter(exact[index], value);
      slack = 0;
      if (exact[index] == el_ref_model::SCAN_BYTES) slack = model.blocked_scan_slack;
      if (exact[index] == el_ref_model::HELD || exact[index] == el_ref_model::RELEASED)
        slack = model.blocked_hold_slack;
      if (slack > 0) begin
        el_report::check(value >= model.counter[exact[index]] &&
                         value <= model.counter[exact[index]] + slack,
                         $sformatf("counter %0d reads %0d, outside %0d to %0d", exact[index], value,
                                   model.counter[exact[index]], model.counter[exact[index]] + slack));
      end else begin
        scoreboard.check_counter(exact[index], value, $sformatf("index %0d", exact[index]));
      end
    end
    foreach (compare_extra[index]) begin
      read_counter(compare_extra[index], value);
      scoreboard.check_counter(compare_extra[index], value, $sformatf("index %0d", compare_extra[index]));
    end
  endtask

  task automatic check_events();
    bit      [31:0] head;
    bit      [31:0] status;
    el_event        seen   [$];
    el_event        record;
    read_register(REG_IRQ_STATUS, status);
    el_report::check(status[31:2] == '0, "IRQ_STATUS reserved bits set");
    el_report::check(status[1] == 1'b0, "IRQ_STATUS.ERROR set without an error response");
    if (model.events.size() > 0) begin
      el_report::check(status[0], "IRQ_STATUS.EVENT clear with events pending");
      el_report::check(irq === 1'b1, "irq low with an event pending and unmasked");
    end
    read_register(REG_RING_HEAD, head);
    for (int index = 0; index < int'(head); index++) begin
      record = new();
      record.unpack(dram.peek(RING_BASE + 40'(index * 32)));
      seen.push_back(record);
    end
    scoreboard.check_events(seen, dram.slverr_beats - dram.slverr_count + error_records_spare);
    write_register(REG_RING_TAIL, head);
    write_register(REG_IRQ_STATUS, 32'h1);
    repeat (4) @(posedge clk);
    el_report::check(irq === 1'b0, "irq still high after the ring was drained and cleared");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // ==========================================================================
  // Phases and actions
  // ==========================================================================

  // A frame file may carry phases; +before<p> and +after<p> name an action run
  // before and after the frames of phase p are pushed.
  function automatic string phase_action(string when, int phase);
    string action;
    if (!$value$plusargs($sformatf("%s%0d=%%s", when, phase), action)) action = "";
    return action;
  endfunction

  task automatic wait_counter(int index, longint target, longint limit_cycles, string what);
    longint value;
    longint start = cycle;
    do begin
      repeat (500) @(posedge clk);
      watchdog.kick();
      read_counter(index, value);
    end while (value < target && cycle - start < limit_cycles);
    el_report::check(value == target, $sformatf("%s: counter %0d read %0d, model %0d after %0d cycles",
                                                what, index, value, target, cycle - start));
  endtask

  // Signature entry i of bucket b, as laid out in the interface specification, section 3.2.
  function automatic bit [63:0] signature_entry(int bucket, int entry);
    logic [255:0] block = dram.peek(SIG_BASE + 40'(bucket) * 32);
    return block[entry*64+:64];
  endfunction

  function automatic void set_signature(int bucket, int entry, bit [63:0] value);
    logic [255:0] block = dram.peek(SIG_BASE + 40'(bucket) * 32);
    block[entry*64+:64] = value;
    dram.poke(SIG_BASE + 40'(bucket) * 32, block);
  endfunction

  // A fingerprint whose second-bucket offset moves bucket b to bucket target.
  function automatic bit [47:0] fingerprint_towards(int bucket, int target);
    bit [47:0] value = 48'({$urandom(), $urandom()});
    bit [22:0] wanted = 23'(bucket ^ target);
    value[22:0] = wanted ^ value[46:24];
    return value;
  endfunction

  // Fills every free slot of the table with a stored flow that software could
  // have left there; targets[b] names the bucket its entries move to, -1 for any,
  // and keep[b] the number of slots left free in bucket b.
  task automatic fill_table(int targets[int], int keep[int]);
    bit [63:0] entry;
    bit [7:0]  age = 8'h0;
    int        free;
    int        stored = 0;
    int        filled = 0;
    for (int bucket = 0; bucket < BUCKETS; bucket++)
      for (int index = 0; index < 4; index++) begin
        entry = signature_entry(bucket, index);
        if (entry[63]) begin
          age = entry[55:48];
          stored++;
        end
      end
    for (int bucket = 0; bucket < BUCKETS; bucket++) begin
      free = keep.exists(bucket) ? keep[bucket] : 0;
      for (int index = 0; index < 4; index++) begin
        entry = signature_entry(bucket, index);
        if (entry[63]) continue;
        if (free > 0) begin
          free--;
          continue;
        end
        entry        = '0;
        entry[63]    = 1'b1;
        entry[55:48] = age;
        if (targets.exists(bucket)) entry[47:0] = fingerprint_towards(bucket, targets[bucket]);
        else entry[47:0] = 48'({$urandom(), $urandom()});
        set_signature(bucket, index, entry);
        filled++;
      end
      if (bucket % 4096 == 0) begin
        @(posedge clk);
        watchdog.kick();
      end
    end
    el_report::note($sformatf("table fill: %0d flows stored by the block, %0d slots filled", stored,
                              filled));
  endtask

  function automatic void buckets_of(el_frame frame, output int first, output int second);
    el_packet  packet = new();
    bit [22:0] one;
    bit [22:0] two;
    bit [47:0] fingerprint;
    packet.parse(frame);
    el_flow_hash::buckets(packet.key_bits(), model.hash_seed_low, model.hash_seed_high, FLOWS_LOG2,
                          one, two, fingerprint);
    first  = int'(one);
    second = int'(two);
    el_report::check(fingerprint != 48'h0 || one != two, "hash of a flow key");
  endfunction

  // Slot of a stored flow, found by its fingerprint in the signature entries of
  // its two buckets (interface specification, section 3.2); -1 when not stored.
  function automatic int stored_slot(el_frame frame);
    el_packet  packet = new();
    bit [22:0] buckets [2];
    bit [47:0] fingerprint;
    bit [63:0] entry;
    packet.parse(frame);
    el_flow_hash::buckets(packet.key_bits(), model.hash_seed_low, model.hash_seed_high, FLOWS_LOG2,
                          buckets[0], buckets[1], fingerprint);
    foreach (buckets[choice])
      for (int index = 0; index < 4; index++) begin
        entry = signature_entry(int'(buckets[choice]), index);
        if ((entry & 64'h8000_FFFF_FFFF_FFFF) == {16'h8000, fingerprint})
          return int'(buckets[choice]) * 4 + index;
      end
    return -1;
  endfunction

  // L1: the first two new flows of the phase each need a kick-out through the
  // other's buckets to reach the only bucket with free slots.
  task automatic arrange_kickout(el_frame frames[$]);
    int        x1, x2, y1, y2;
    int        spare;
    int        targets [int];
    int        keep    [int];
    el_frame   first   = null;
    el_frame   second  = null;
    el_packet  packet;
    string     first_key;
    foreach (frames[index]) begin
      packet = new();
      packet.parse(frames[index]);
      if (first == null) begin
        first     = frames[index];
        first_key = packet.key;
      end else if (second == null && packet.key != first_key) begin
        second = frames[index];
      end
    end
    buckets_of(first, x1, x2);
    buckets_of(second, y1, y2);
    spare = (x1 + BUCKETS / 2) % BUCKETS;
    while (spare == x1 || spare == x2 || spare == y1 || spare == y2) spare = (spare + 1) % BUCKETS;
    el_report::check(x1 != y1 && x1 != y2 && x2 != y1 && x2 != y2,
                     "kick-out case: the two flows share a bucket");
    if ($test$plusargs("kick_once")) begin
      // the first flow moves one entry to the spare slot, the second finds a free slot
      targets[x1] = spare;
      targets[x2] = spare;
      keep[spare] = 1;
      keep[y1]    = 1;
      model.counter[el_ref_model::FLOW_KICKOUT] += 1;
    end else begin
      targets[x1] = y1;
      targets[x2] = y2;
      targets[y1] = spare;
      targets[y2] = spare;
      keep[spare] = 2;
      // the first flow moves two entries, the second one
      model.counter[el_ref_model::FLOW_KICKOUT] += 3;
    end
    el_report::note($sformatf("kick-out case: buckets %0d/%0d and %0d/%0d, free slots in %0d",
                              x1, x2, y1, y2, spare));
    fill_table(targets, keep);
  endtask

  task automatic check_error_registers(int client, bit write = 0);
    bit [31:0] value;
    longint    errors;
    read_register(REG_ERR_STATUS, value);
    el_report::check(value[1:0] == (write ? 2'b10 : 2'b01),
                     $sformatf("ERR_STATUS %h, expected %s", value, write ? "AXI_WRITE" : "AXI_READ"));
    read_register(REG_ERR_CLIENT, value);
    el_report::check(value[2:0] == 3'(client), $sformatf("ERR_ADDR_CLIENT %0d, expected %0d", value,
                                                          client));
    read_register(REG_IRQ_STATUS, value);
    el_report::check(value[1], "IRQ_STATUS.ERROR clear after an error response");
    el_report::check(irq === 1'b1, "irq low with an error pending and unmasked");
    // Every read beat carries its own response, and the specification does not say whether
    // AXI_ERRORS counts bursts or beats, so either count is accepted.
    read_counter(el_ref_model::AXI_ERRORS, errors);
    el_report::check(errors >= dram.slverr_count && errors <= dram.slverr_beats,
                     $sformatf("AXI_ERRORS %0d, expected %0d error responses (%0d beats)", errors,
                               dram.slverr_count, dram.slverr_beats));
    write_register(REG_ERR_STATUS, 32'h3);
    write_register(REG_IRQ_STATUS, 32'h2);
  endtask

  // A write whose command needs no frame to leave, such as a hold, can still
  // wait for its response when the drain ends, and a failed list write is
  // written again, so the check waits until every injected error has been
  // answered and counted in AXI_ERRORS.
  task automatic wait_write_error(int limit_cycles);
    bit [31:0] value;
    longint    errors;
    longint    start;
    mac.wait_idle();
    start = cycle;
    do begin
      repeat (50) @(posedge clk);
      watchdog.kick();
      read_register(REG_ERR_STATUS, value);
      read_counter(el_ref_model::AXI_ERRORS, errors);
    end while (((value & 32'h3) == 0 || dram.errors_armed() > 0 ||
                dram.slverr_count < dram.slverr_chosen || errors < dram.slverr_count) &&
               cycle - start < longint'(limit_cycles));
    el_report::check(dram.errors_armed() == 0,
                     $sformatf("%0d injected write errors not taken %0d cycles after the last frame",
                               dram.errors_armed(), cycle - start));
  endtask

  // ==========================================================================
  // Error responses on rule loads and ring writes, interrupt moderation
  // ==========================================================================

  // A second generation image whose header read fails; the current generation stays.
  task automatic fail_rule_load();
    string     folder;
    bit [31:0] previous;
    bit [31:0] status;
    if (!$value$plusargs("rules_b=%s", folder)) el_report::error("+rules_b missing");
    read_register(REG_RULE_STATUS, previous);
    void'(dram.load_image({folder, "/image.hex"}, RULE_BASE + 40'h10_0000));
    dram.inject_error(RULE_BASE + 40'h10_0000, RULE_BASE + 40'h10_0000 + 31, 0, 1);
    write_register(REG_RULE_STATUS, 32'h6);
    write_base(REG_RULE_SRC, RULE_BASE + 40'h10_0000);
    `EL_COVER(rule_load(0, 0))
    write_register(REG_RULE_CTRL, 32'h1);
    wait_status(REG_RULE_STATUS, 2, 400, "RULE_STATUS.ERROR");
    read_register(REG_RULE_STATUS, status);
    el_report::check(!status[1] && !status[0], $sformatf("RULE_STATUS %h after a failed load", status));
    el_report::check(status[4] == previous[4] && status[9:8] == previous[9:8],
                     $sformatf("RULE_STATUS %h after a failed load, %h previous", status, previous));
    model.axi_error(3);
    check_error_registers(3);
  endtask

  // A second generation image whose action count is one above ceil(rules / 64)
  // (rule image format, section 7) is rejected and the current generation stays.
  task automatic reject_action_count();
    string          folder;
    bit      [31:0] previous;
    bit      [31:0] status;
    logic   [255:0] header;
    if (!$value$plusargs("rules_b=%s", folder)) el_report::error("+rules_b missing");
    read_register(REG_RULE_STATUS, previous);
    void'(dram.load_image({folder, "/image.hex"}, RULE_BASE + 40'h10_0000));
    header = dram.peek(RULE_BASE + 40'h10_0000);
    header[102:96] = header[102:96] + 7'd1;
    dram.poke(RULE_BASE + 40'h10_0000, header);
    write_register(REG_RULE_STATUS, 32'h6);
    write_base(REG_RULE_SRC, RULE_BASE + 40'h10_0000);
    write_register(REG_RULE_CTRL, 32'h1);
    wait_status(REG_RULE_STATUS, 2, 400, "RULE_STATUS.ERROR after an image with one action word too many");
    read_register(REG_RULE_STATUS, status);
    el_report::check(!status[1] && !status[0],
                     $sformatf("RULE_STATUS %h after an image with a wrong action count", status));
    el_report::check(status[4] == previous[4] && status[9:8] == previous[9:8],
                     $sformatf("RULE_STATUS %h after a rejected image, %h previous", status, previous));
    write_register(REG_RULE_STATUS, 32'h6);
  endtask

  // A hold timeout comes at most 32,768 cycles and one tick after it falls due
  // (specification, section 8.7). The bound counts from the held frame's last
  // beat and allows 1,024 cycles more for the frame to reach the store.
  task automatic check_hold_bound();
    longint held_cycle = 0;
    longint bound;
    longint value;
    longint target;
    foreach (model.flows[key])
      foreach (model.flows[key].held[index])
        if (model.flows[key].held[index].packet.frame.last_cycle > held_cycle)
          held_cycle = model.flows[key].held[index].packet.frame.last_cycle;
    held_cycle += cycle - mac.cycle;
    while (model.hold_timeout_all() > 0);
    target = model.counter[el_ref_model::HOLD_TIMEOUT];
    el_report::check(target > 0, "hold bound: the model holds nothing");
    bound = (longint'(hold_timeout) + 1) * longint'(tick_div) + 32768 + 1024;
    do begin
      repeat (100) @(posedge clk);
      watchdog.kick();
      read_counter(el_ref_model::HOLD_TIMEOUT, value);
    end while (value < target && cycle - held_cycle < bound);
    el_report::check(value == target,
                     $sformatf("hold bound: HOLD_TIMEOUT %0d, model %0d, %0d cycles after the held frame (bound %0d)",
                               value, target, cycle - held_cycle, bound));
    if (value == target)
      el_report::note($sformatf("hold bound: HOLD_TIMEOUT within %0d cycles of the held frame",
                                cycle - held_cycle));
    drain_egress(50000);
  endtask

  // ==========================================================================
  // Hold timeout of a flow outside the flow cache
  // ==========================================================================

  localparam int CACHE_EVICT = 11;
  int        watched_slot;

  // Context bytes of the next frame's slot (interface specification, section 3.2),
  // so that the write-back that takes the flow out of the flow cache is seen.
  task automatic watch_context(el_frame frame);
    watched_slot = stored_slot(frame);
    el_report::check(watched_slot >= 0, "context watch: the flow is not in the table");
    if (watched_slot < 0) return;
    dram.watch(SLOT_BASE + 40'(watched_slot) * 128 + 64, SLOT_BASE + 40'(watched_slot) * 128 + 127);
    el_report::note($sformatf("context watch: slot %0d", watched_slot));
  endtask

  // The only held segment of the run meets the hold policy no earlier than
  // HOLD_TIMEOUT ticks and at most 32,768 cycles and one tick after it falls due
  // (specification, section 8.7), although its flow left the flow cache first.
  // Times count from the held frame's last beat at s_axis. The lower bound
  // gives one tick for the phase of the tick counter, the upper bound 1,024
  // cycles for the frame to reach the store, and the released frame 1,024
  // cycles more for its read-back.
  task automatic check_hold_evict();
    el_frame held_frame = null;
    el_frame seen       [$];
    longint  held_cycle;
    longint  earliest;
    longint  due;
    longint  bound;
    longint  applied    = -1;
    longint  released   = -1;
    longint  write_back = -1;
    longint  value      = 0;
    longint  evicted;
    el_frame frame;
    mac.wait_idle();
    foreach (model.flows[key])
      foreach (model.flows[key].held[index]) begin
        el_report::check(held_frame == null, "hold evict: the model holds more than one segment");
        held_frame = model.flows[key].held[index].packet.frame;
      end
    el_report::check(held_frame != null, "hold evict: the model holds nothing");
    if (held_frame == null) return;
    held_cycle = held_frame.last_cycle + (cycle - mac.cycle);
    earliest   = (longint'(hold_timeout) - 1) * longint'(tick_div);
    due        = longint'(hold_timeout) * longint'(tick_div);
    bound      = (longint'(hold_timeout) + 1) * longint'(tick_div) + 32768 + 1024;

    // counter and egress until the timeout and its frame are seen or the bound has passed
    do begin
      repeat (100) @(posedge clk);
      watchdog.kick();
      while (host.frames.size() > 0) begin
        frame = host.frames.pop_front();
        if (released < 0 && frame.same(held_frame))
          released = frame.last_cycle + (cycle - host.cycle);
        seen.push_back(frame);
      end
      if (applied < 0) begin
        read_counter(el_ref_model::HOLD_TIMEOUT, value);
        if (value > 0) applied = cycle;
      end
    end while ((applied < 0 || released < 0) && cycle - held_cycle <= bound + 1024);

    foreach (dram.watch_cycles[index])
      if (write_back < 0 && dram.watch_cycles[index] + (cycle - dram.cycle) > held_cycle)
        write_back = dram.watch_cycles[index] + (cycle - dram.cycle);
    read_counter(CACHE_EVICT, evicted);
    el_report::note($sformatf({"hold evict: context written back %0d cycles after the held frame, ",
                               "CACHE_EVICT %0d, HOLD_TIMEOUT %0d seen %0d cycles after it, ",
                               "held frame left %0d cycles after it (due %0d, bound %0d)"},
                              write_back < 0 ? -1 : write_back - held_cycle, evicted, value,
                              applied < 0 ? -1 : applied - held_cycle,
                              released < 0 ? -1 : released - held_cycle, due, bound));
    el_report::check(write_back >= 0 && write_back - held_cycle < due,
                     "hold evict: no context write-back of the held flow before its timeout fell due");
    el_report::check(value == 1,
                     $sformatf("hold evict: HOLD_TIMEOUT %0d at %0d cycles after the held frame, expected 1 by %0d",
                               value, cycle - held_cycle, bound));
    if (applied >= 0)
      el_report::check(applied - held_cycle >= earliest,
                       $sformatf("hold evict: HOLD_TIMEOUT counted %0d cycles after the held frame, before %0d",
                                 applied - held_cycle, earliest));
    el_report::check(released >= 0,
                     $sformatf("hold evict: the held frame has not left m_axis %0d cycles after its hold",
                               cycle - held_cycle));
    if (released >= 0)
      el_report::check(released - held_cycle >= earliest && released - held_cycle <= bound + 1024,
                       $sformatf("hold evict: the held frame left %0d cycles after its hold, outside %0d to %0d",
                                 released - held_cycle, earliest, bound + 1024));

    // the model's outcome of the skip, then every frame seen in arrival order; a
    // held frame reported missing is not awaited again, so the counters and
    // records are still compared
    while (model.hold_timeout_all() > 0);
    foreach (seen[index]) take_frame(seen[index]);
    drain_egress(50000);
    if (released < 0) scoreboard.forget_pending();
  endtask

  // CTRL.QUIESCE with nothing in flight: STATUS.IDLE must come and stay for
  // 300 reads in a row (interface specification, section 5.3).
  task automatic check_quiesce();
    localparam bit [31:0] STATUS_IDLE = 32'h2;
    bit [31:0] value;
    int        polls = 0;
    int        idle  = 0;
    write_register(REG_CTRL, 32'h3);
    do begin
      read_register(REG_STATUS, value);
      polls++;
    end while ((value & STATUS_IDLE) == 0 && polls < 2000);
    el_report::check((value & STATUS_IDLE) != 0, $sformatf("quiesce: STATUS.IDLE clear in %0d reads", polls));
    for (int read = 0; read < 300; read++) begin
      read_register(REG_STATUS, value);
      if ((value & STATUS_IDLE) != 0) idle++;
    end
    watchdog.kick();
    el_report::check(idle == 300, $sformatf("quiesce: STATUS.IDLE read 1 in %0d of 300 reads", idle));
    if (idle == 300) el_report::note($sformatf("quiesce: STATUS.IDLE set after %0d reads and held", polls));
    write_register(REG_CTRL, 32'h1);
  endtask

  // The failed record and those accepted up to the error response are lost and
  // counted; they are the first records of the phase, written in offset order.
  bit [31:0] ring_failed;
  int        ring_before;

  task automatic check_ring_error();
    bit [31:0] head;
    longint    lost;
    int        written;
    read_counter(27, lost);
    read_register(REG_RING_HEAD, head);
    written = model.events.size() - ring_before;
    el_report::check(lost >= 1 && lost <= longint'(written),
                     $sformatf("EVENTS_LOST %0d after a failed ring write, %0d records due", lost, written));
    el_report::check(head == ring_failed + 32'(written) - 32'(lost),
                     $sformatf("RING_HEAD %0d, expected %0d records after %0d with %0d lost", head,
                               written, ring_failed, lost));
    repeat (int'(lost)) model.events.delete(ring_before);
    check_error_registers(2, 1);
  endtask

  // irq-low and irq-high expect IRQ_STATUS.EVENT now; irq-wait and irq-holdoff
  // expect it within IRQ_HOLDOFF ticks, irq-holdoff low at first. irq-service
  // waits as long and expects nothing. irq-high, irq-wait and irq-service then
  // service the ring.
  task automatic check_interrupt(string action);
    bit [31:0] status;
    bit [31:0] head;
    longint    start;
    longint    span;
    read_register(REG_IRQ_STATUS, status);
    el_report::check(status[31:1] == '0, $sformatf("%s: IRQ_STATUS %h, only EVENT expected", action, status));
    if (action == "irq-low" || action == "irq-holdoff")
      el_report::check(!status[0], $sformatf("%s: IRQ_STATUS.EVENT set early", action));
    if (action == "irq-high")
      el_report::check(status[0] && irq === 1'b1, "irq-high: IRQ_STATUS.EVENT clear at IRQ_THRESHOLD");
    if (action == "irq-holdoff" || action == "irq-wait" || action == "irq-service") begin
      start = cycle;
      span  = (longint'(irq_holdoff) + 1) * longint'(tick_div) + 200;
      while (!status[0] && cycle - start < span) begin
        repeat (20) @(posedge clk);
        read_register(REG_IRQ_STATUS, status);
      end
      watchdog.kick();
      read_register(REG_RING_HEAD, head);
      if (action != "irq-service")
        el_report::check(status[0] && irq === 1'b1,
                       $sformatf("%s: IRQ_STATUS.EVENT clear %0d cycles on, RING_HEAD %0d", action,
                                 cycle - start, head));
    end
    if (action == "irq-low" || action == "irq-holdoff") return;
    read_register(REG_RING_HEAD, head);
    write_register(REG_RING_TAIL, head);
    write_register(REG_IRQ_STATUS, 32'h1);
    repeat (4) @(posedge clk);
    el_report::check(irq === 1'b0, $sformatf("%s: irq high after the ring was serviced", action));
  endtask

  task automatic run_action(string action, el_frame next_frames[$], ref bit lose_first);
    int     applied;
    longint value;
    int     targets [int];
    int     keep    [int];
    int     first;
    int     second;
    int     pause;
    int     attempts;
    if (action == "") return;
    if (action == "drain") begin
      drain_egress(50000);
    end else if (action == "hold") begin
      // every direction holding segments times out, released gaps may hold again
      drain_egress(50000);
      applied = 0;
      while (model.hold_timeout_all() > 0) applied++;
      el_report::note($sformatf("hold timeout applied in %0d rounds", applied));
      wait_counter(el_ref_model::HOLD_TIMEOUT, model.counter[el_ref_model::HOLD_TIMEOUT],
                   longint'(hold_timeout) * longint'(tick_div) * 8 + 400000, "hold timeout");
      drain_egress(50000);
    end else if (action == "age") begin
      drain_egress(50000);
      void'(model.age_all());
      wait_counter(el_ref_model::FLOW_AGED, model.counter[el_ref_model::FLOW_AGED],
                   longint'(idle_timeout) * longint'(tick_div) * 4 + 100000, "aging");
      read_counter(el_ref_model::FLOW_DELETE, value);
      el_report::note($sformatf("aging: FLOW_DELETE reads %0d, teardowns in the model %0d", value,
                                model.counter[el_ref_model::FLOW_DELETE]));
    end else if (action == "fill") begin
      drain_egress(50000);
      fill_table(targets, keep);
      model.refuse_new = 1;
    end else if (action == "refused") begin
      // dropped frames of refused flows leave nothing at egress, so the
      // refusals are awaited by their counter
      wait_counter(el_ref_model::TABLE_FULL, model.counter[el_ref_model::TABLE_FULL], 1000000,
                   "table full");
    end else if (action == "kick") begin
      drain_egress(50000);
      arrange_kickout(next_frames);
    end else if (action == "sigerr") begin
      // read error on the first signature block of the next frame's flow
      drain_egress(50000);
      buckets_of(next_frames[0], first, second);
      dram.inject_error(SIG_BASE + 40'(first) * 32, SIG_BASE + 40'(first) * 32 + 31, 0, 1);
      el_report::note($sformatf("read error on bucket %0d of buckets %0d and %0d", first, first,
                                second));
      model.axi_error(0);
      lose_first = 1;
    end else if (action == "blockerr") begin
      drain_egress(50000);
      dram.inject_error(block_base, block_base + 40'(blocks) * 2048 - 1, 0, 1);
      model.axi_error(1);
      model.lose_next_release = 1;
    end else if (action == "error0" || action == "error1") begin
      drain_egress(50000);
      check_error_registers(action == "error0" ? 0 : 1);
    end else if (action == "sigwerr") begin
      // the next flow-table write fails; the flow stays in the flow cache, so no frame changes
      drain_egress(50000);
      dram.inject_error(SIG_BASE, LIST_BASE - 1, 1, 1);
      model.axi_error(0);
    end else if (action == "blockwerr") begin
      // the next hold's block write fails, so its frame is dropped and never listed
      drain_egress(50000);
      dram.inject_error(block_base, block_base + 40'(blocks) * 2048 - 1, 1, 1);
      model.axi_error(1);
      model.lose_next_hold = 1;
    end else if (action == "listwerr" || action == "listwerr4") begin
      // the next write of the list record of the next frame's flow fails once, or
      // on all four attempts
      drain_egress(50000);
      attempts = action == "listwerr4" ? 4 : 1;
      first = stored_slot(next_frames[0]);
      el_report::check(first >= 0, "list error: the flow is not in the table");
      if (first >= 0) begin
        dram.inject_error(LIST_BASE + 40'(first) * 64, LIST_BASE + 40'(first) * 64 + 63, 1,
                          attempts);
        el_report::note($sformatf("%0d write errors on the list record of slot %0d", attempts,
                                  first));
      end
      // Errors that meet a waiting AXI_ERROR record share one further record
      // (section 10.3), so several attempts write two records at least.
      model.axi_error(1);
      if (attempts > 1) model.axi_error(1);
      model.fail_list_writes(next_frames[0], attempts);
      error_records_spare += longint'(attempts) - (attempts > 1 ? 2 : 1);
    end else if (action == "werror0" || action == "werror1") begin
      drain_egress(50000);
      wait_write_error(50000);
      check_error_registers(action == "werror0" ? 0 : 1, 1);
    end else if (action == "ruleerr") begin
      drain_egress(50000);
      fail_rule_load();
    end else if (action == "rulecount") begin
      drain_egress(50000);
      reject_action_count();
    end else if (action == "watch-context") begin
      drain_egress(50000);
      watch_context(next_frames[0]);
    end else if (action == "hold-evict") begin
      check_hold_evict();
    end else if (action == "hold-bound") begin
      drain_egress(50000);
      check_hold_bound();
    end else if (action == "quiesce") begin
      mac.wait_idle();
      drain_egress(50000);
      check_quiesce();
    end else if (action == "ringerr") begin
      drain_egress(50000);
      read_register(REG_RING_HEAD, ring_failed);
      dram.inject_error(RING_BASE + 40'(ring_failed) * 32, RING_BASE + 40'(ring_failed) * 32 + 31, 1, 1);
      ring_before = model.events.size();
    end else if (action == "ringlost") begin
      drain_egress(50000);
      check_ring_error();
    end else if (action == "irq-rearm") begin
      drain_egress(50000);
      check_rearm();
    end else if (action.substr(0, 2) == "irq") begin
      drain_egress(50000);
      check_interrupt(action);
    end else if ($sscanf(action, "counters%d", pause) == 1) begin
      // the counters so far, once the verdicts of the phase are known
      repeat (pause) @(posedge clk);
      watchdog.kick();
      drain_egress(50000);
      check_counters();
    end else if ($sscanf(action, "wait%d", pause) == 1) begin
      repeat (pause) @(posedge clk);
      watchdog.kick();
    end else begin
      el_report::error({"unknown action ", action});
    end
  endtask

  task automatic run_trace(string frames_name);
    static el_frame_file trace = new();
    el_frame phase_frames [$];
    int      last_phase = 0;
    int      bound_percent;
    bit      lose_first;
    if (!trace.load(frames_name)) el_report::error({"cannot read ", frames_name});
    foreach (trace.frames[index])
      if (trace.frames[index].phase > last_phase) last_phase = trace.frames[index].phase;
    mac.clear_statistics();
    mac.measuring = 1;
    for (int phase = 0; phase <= last_phase; phase++) begin
      phase_frames.delete();
      foreach (trace.frames[index])
        if (trace.frames[index].phase == phase) phase_frames.push_back(trace.frames[index]);
      lose_first = 0;
      run_action(phase_action("before", phase), phase_frames, lose_first);
      foreach (phase_frames[index]) begin
        if (lose_first && index == 0) model.lose(phase_frames[index]);
        else model.process(phase_frames[index]);
        mac.push(phase_frames[index]);
      end
      run_action(phase_action("after", phase), phase_frames, lose_first);
    end
    drain_egress(50000);
    mac.measuring = 0;
    el_report::note($sformatf("ingress: %0d frames in %0d cycles, s_axis stalled %0d cycles",
                              mac.frames_sent, mac.cycle - mac.window_start, mac.stall_cycles));
    if ($value$plusargs("scan_bound=%d", bound_percent))
      check_scan_bound(trace.frames, rules.dfas.size(), bound_percent);
    wait_held();
    check_kept("kept_freed", model.kept_freed, "freed without a release");
    check_kept("kept_blocked", model.kept_blocked, "released behind a block");
    check_counters();
    check_events();
    dump_results();
  endtask

  // +kept_freed=<n> and +kept_blocked=<n>: the model must have freed n or more
  // conflicting segments held under EVASION_FWD without a release, or released
  // them behind a block, or the trace does not test that case.
  function automatic void check_kept(string name, longint count, string outcome);
    int least;
    if (!$value$plusargs({name, "=%d"}, least)) return;
    el_report::note($sformatf("model: %0d conflicting segments held and %s", count, outcome));
    el_report::check(count >= longint'(least),
                     $sformatf("the model held %0d conflicting segments and %s, fewer than %0d",
                               count, outcome, least));
  endfunction

  // A segment held behind a gap that stays open leaves no egress, so the drain
  // does not wait for it, and a refused or conflicting segment is counted at
  // its place in its flow, which can come after the last frame that leaves.
  // The counters are read once HELD and the counts made at those places have
  // caught up with the model or 100,000 cycles have passed.
  task automatic wait_held();
    int     settled[$] = '{el_ref_model::HELD, el_ref_model::HOLD_REFUSED, el_ref_model::EVASION,
                           el_ref_model::DROP_BLOCKED};
    longint value;
    longint start = cycle;
    bit     behind;
    do begin
      behind = 0;
      foreach (settled[index]) begin
        read_counter(settled[index], value);
        if (value < model.counter[settled[index]]) behind = 1;
      end
      if (behind) begin
        repeat (500) @(posedge clk);
        watchdog.kick();
      end
    end while (behind && cycle - start < 100000);
  endtask

  // Egress frames in arrival order and the scan results, for the tshark comparison.
  task automatic dump_results();
    string     name;
    int        handle;
    longint    value;
    bit [31:0] head;
    el_event   record;
    if (!$value$plusargs("dump=%s", name)) return;
    handle = $fopen({name, ".hex"}, "w");
    foreach (egress_log[index]) begin
      $fdisplay(handle, "%032x", {32'h454C4652, 32'(egress_log[index].flow), 32'(index), 11'h0,
                                  egress_log[index].error, egress_log[index].port,
                                  16'(egress_log[index].length())});
      for (int position = 0; position < egress_log[index].length(); position += 16) begin
        logic [127:0] word = '0;
        for (int lane = 0; lane < 16 && position + lane < egress_log[index].length(); lane++)
          word[lane*8+:8] = egress_log[index].data[position+lane];
        $fdisplay(handle, "%032x", word);
      end
    end
    $fdisplay(handle, "%032x", {32'h454C4652, 96'h0});
    $fclose(handle);
    handle = $fopen({name, ".txt"}, "w");
    read_counter(el_ref_model::SCAN_BYTES, value);
    $fdisplay(handle, "scan_bytes %0d", value);
    read_counter(el_ref_model::MATCHES, value);
    $fdisplay(handle, "matches %0d", value);
    $fdisplay(handle, "dfas %0d", rules.dfas.size());
    read_register(REG_RING_HEAD, head);
    for (int index = 0; index < int'(head); index++) begin
      record = new();
      record.unpack(dram.peek(RING_BASE + 40'(index * 32)));
      if (record.kind == el_event::MATCH)
        $fdisplay(handle, "match %0d %0d %0d %0d", record.slot, record.direction, record.rule,
                  record.offset);
    end
    $fclose(handle);
  endtask

  // ==========================================================================
  // Hold timeout against the gap filler
  // ==========================================================================

  // Phase 0 holds segments in every flow; the gap fillers of phase 1 are sent
  // spread from 0.5 to 3 hold timeouts later, so that some meet the timeout
  // in the same cycle or close to it. Either order is allowed (interface
  // specification, section 12); the egress shows which one the block took,
  // and the model then follows that order for the flow.
  //
  // With +race_edge=<cycles> phase 0 holds one flow, phase 1 the others and
  // phase 2 carries the fillers. The first flow calibrates: the cycles from
  // its held frame to the HOLD_TIMEOUT count give the delay the block takes.
  // Every other filler is due that delay after its own flow's held frame,
  // shifted across a window of the given cycles centred on it, because the
  // sweep visit that applies each timeout is not seen at the ports. Both
  // orders must then be seen.
  task automatic run_hold_race(string frames_name);
    static el_frame_file trace = new();
    el_frame  setup   [$];
    el_frame  fillers [$];
    el_frame  seen    [$];
    el_frame  held_frames [string][$];
    el_packet packet;
    longint   start;
    longint   span;
    longint   delay;
    longint   last_egress;
    longint   count;
    bit       timeout_first;
    bit       present;
    int       last_phase = 0;
    int       edge_window = 0;
    int       orders  [2] = '{0, 0};
    longint   due     [$];
    if (!trace.load(frames_name)) el_report::error({"cannot read ", frames_name});
    void'($value$plusargs("race_edge=%d", edge_window));
    foreach (trace.frames[index])
      if (trace.frames[index].phase > last_phase) last_phase = trace.frames[index].phase;
    foreach (trace.frames[index])
      if (trace.frames[index].phase < last_phase) setup.push_back(trace.frames[index]);
      else fillers.push_back(trace.frames[index]);
    span = longint'(hold_timeout) * longint'(tick_div);
    delay = span;

    foreach (setup[index]) begin
      if (edge_window > 0 && setup[index].phase == 1 && setup[index - 1].phase == 0) begin
        // calibration flow: wait for its timeout, keeping what leaves for later
        mac.wait_idle();
        drain_egress(50000);
        foreach (model.flows[key])
          if (model.flows[key].held.size() > 0)
            start = model.flows[key].held[0].packet.frame.last_cycle + (cycle - mac.cycle);
        do begin
          repeat (50) @(posedge clk);
          watchdog.kick();
          while (host.frames.size() > 0) seen.push_back(host.frames.pop_front());
          read_counter(el_ref_model::HOLD_TIMEOUT, count);
        end while (count == 0 && cycle - start < span * 8);
        el_report::check(count == 1, "race edge: the calibration flow never timed out");
        delay = cycle - start;
        el_report::note($sformatf("hold race: timeout applied %0d cycles after the held frame (%0d timeout cycles)",
                                  delay, span));
      end
      model.process(setup[index]);
      mac.push(setup[index]);
    end
    mac.wait_idle();
    start = cycle;
    if (edge_window == 0) drain_egress(50000);

    // held frames per flow, before any filler
    foreach (model.flows[key])
      foreach (model.flows[key].held[index]) held_frames[key].push_back(model.flows[key].held[index].packet.frame);

    foreach (fillers[index]) begin
      packet = new();
      packet.parse(fillers[index]);
      if (edge_window > 0) begin
        el_report::check(held_frames.exists(packet.key), "race edge: a filler's flow holds nothing");
        due.push_back(held_frames[packet.key][0].last_cycle + (cycle - mac.cycle) + delay -
                      longint'(edge_window) / 2 +
                      longint'(edge_window) * longint'(index) / longint'(fillers.size()));
      end else begin
        due.push_back(start + span / 2 + span * 5 * longint'(index) / (2 * longint'(fillers.size())));
      end
    end
    foreach (fillers[index]) begin
      while (cycle < due[index]) begin
        @(posedge clk);
        while (host.frames.size() > 0) seen.push_back(host.frames.pop_front());
      end
      watchdog.kick();
      mac.push(fillers[index]);
    end
    mac.wait_idle();

    // collect egress until every timeout has passed and the port is quiet
    last_egress = cycle;
    while (cycle < start + span * 5 + 20000 || cycle - last_egress < 20000) begin
      @(posedge clk);
      while (host.frames.size() > 0) begin
        seen.push_back(host.frames.pop_front());
        last_egress = cycle;
      end
      if (cycle % 1000 == 0) watchdog.kick();
    end

    // the order the block took, per flow
    foreach (fillers[index]) begin
      packet = new();
      packet.parse(fillers[index]);
      present = 0;
      if (model.hold_drop) begin
        if (held_frames.exists(packet.key))
          foreach (seen[position]) if (seen[position].same(held_frames[packet.key][0])) present = 1;
      end else begin
        foreach (seen[position]) if (seen[position].same(fillers[index])) present = 1;
      end
      timeout_first = !present;
      `EL_COVER(hold_race(edge_window == 0 || index > 0, timeout_first, model.hold_drop, edge_window > 0))
      if (edge_window == 0 || index > 0) orders[timeout_first]++;
      if (edge_window > 0)
        el_report::note($sformatf("hold race: flow %0d filler sent %0d cycles after its held frame, %s",
                                  fillers[index].flow,
                                  fillers[index].first_cycle - held_frames[packet.key][0].last_cycle,
                                  timeout_first ? "timeout first" : "filler first"));
      else
        el_report::note($sformatf("hold race: flow %0d filler sent at %0d of %0d timeout cycles, %s",
                                  fillers[index].flow, fillers[index].first_cycle - start, span,
                                  timeout_first ? "timeout first" : "filler first"));
      if (timeout_first) void'(model.hold_timeout(packet.key));
      model.process(fillers[index]);
    end
    el_report::note($sformatf("hold race: %0d flows filler first, %0d timeout first", orders[0],
                              orders[1]));
    if (edge_window > 0)
      el_report::check(orders[0] > 0 && orders[1] > 0,
                       "race edge: the window did not bracket the timeout (one order only)");
    foreach (seen[index]) take_frame(seen[index]);
    scoreboard.check_drained();
    check_counters();
    check_events();
  endtask

  // ==========================================================================
  // Target 3
  // ==========================================================================

  // Offered at 50 Gb/s with displaced and duplicated segments; the accepted
  // bytes per cycle over the window must reach 45 Gb/s (75/8 bytes per cycle).
  task automatic run_target_three(string frames_name, int window);
    static el_frame_file trace = new();
    int     warm;
    int     next;
    bit     feeding;
    bit     checking;
    real    accepted;
    if (!trace.load(frames_name)) el_report::error({"cannot read ", frames_name});
    warm = trace.frames.size() / 3;
    mac.gap_percent = 0;
    mac.keep_sent = 0;
    mac.set_rate(125, 12);
    host.ready_percent = 100;
    next     = 0;
    feeding  = 1;
    checking = 1;
    fork
      while (checking) begin
        el_frame frame;
        host.next(frame, 1000);
        if (frame != null) begin
          take_frame(frame);
          watchdog.kick();
        end
      end
    join_none
    fork
      while (feeding && next < trace.frames.size()) begin
        if (mac.queue.size() < 64) begin
          model.process(trace.frames[next]);
          mac.push(trace.frames[next]);
          next++;
        end else begin
          @(posedge clk);
        end
      end
    join_none
    while (mac.frames_sent < longint'(warm)) @(posedge clk);
    watchdog.kick();
    mac.clear_statistics();
    mac.measuring = 1;
    repeat (window) @(posedge clk);
    mac.measuring = 0;
    feeding = 0;
    accepted = real'(mac.bytes_sent) / real'(window);
    el_report::note($sformatf("target 3: %0d bytes accepted in %0d cycles, %f bytes per cycle (%f Gb/s at 600 MHz), tready low %0d, stalled %0d",
                              mac.bytes_sent, window, accepted, accepted * 4.8, mac.ready_low_cycles,
                              mac.stall_cycles));
    el_report::check(next < trace.frames.size(), "target 3 ran out of offered traffic");
    el_report::check(mac.bytes_sent * 8 >= longint'(window) * 75,
                     "target 3 missed: below 45 Gb/s (9.375 bytes per cycle) accepted");
    mac.wait_idle();
    checking = 0;
    repeat (1100) @(posedge clk);
    drain_egress(100000);
    check_counters();
    check_events();
  endtask

  // Reset in mid-traffic, then an access on every port in the first cycle after it.
  task automatic run_reset(string frames_name, string folder, int dfas);
    static el_frame_file trace = new();
    bit      [31:0] value;
    bit             slverr;
    longint         sent_before;
    int             split;
    longint         discard;
    if (!trace.load(frames_name)) el_report::error({"cannot read ", frames_name});
    split = trace.frames.size() / 2;
    for (int index = 0; index < split; index++) begin
      model.process(trace.frames[index]);
      mac.push(trace.frames[index]);
    end
    while (mac.frames_sent < longint'(split) / 2) @(posedge clk);
    repeat ($urandom_range(20)) @(posedge clk);

    // reset under traffic; the MAC finishes the frame it is in and starts no other
    mac.set_start_budget(0);
    rst_n = 1'b0;
    host.cut();
    while (host.frames.size() > 0) scoreboard.check_frame(host.frames.pop_front());
    scoreboard.forget_pending();
    repeat ($urandom_range(12, 3)) @(posedge clk);
    el_report::check(ingress.tready === 1'b0 && egress.tvalid === 1'b0, "ports active in reset");
    sent_before = mac.frames_sent;
    if (!mac.in_frame) mac.set_start_budget(1);
    rst_n = 1'b1;

    // APB in the first cycle; the MAC and host ports are already active
    apb.read(REG_ID, value, slverr);
    el_report::check(value == ID_VALUE && !slverr, "first APB read after reset");
    el_report::check(dram.outstanding() == 0, "DRAM transactions survived the reset");

    // the frame that ends the discard is lost; later frames go through a fresh model
    while (mac.frames_sent == sent_before) begin
      @(posedge clk);
      watchdog.kick();
    end
    new_model(folder, dfas);
    for (int index = split; index < trace.frames.size(); index++) mac.push(trace.frames[index]);
    foreach (mac.queue[index]) model.process(mac.queue[index]);
    configure();
    load_rules(folder);
    enable();
    mac.set_start_budget(-1);
    drain_egress(50000);
    read_counter(el_ref_model::RESET_DISCARD, discard);
    el_report::check(discard == 1, $sformatf("RESET_DISCARD %0d, expected 1", discard));
  endtask

  // Target 1: 50 Gb/s of a 7:4:1 mix over 4,096 warm flows without ingress backpressure.
  task automatic run_target_one(string frames_name, int window);
    static el_frame_file trace = new();
    int     warm;
    longint sent;
    if (!trace.load(frames_name)) el_report::error({"cannot read ", frames_name});
    warm = trace.frames.size() / 3;
    mac.gap_percent = 0;
    mac.set_rate(125, 12);
    host.ready_percent = 100;
    foreach (trace.frames[index]) model.process(trace.frames[index]);
    for (int index = 0; index < warm; index++) mac.push(trace.frames[index]);

    // The warm-up opens every flow of the trace and can outlast the watchdog,
    // so every frame taken on s_axis counts as progress.
    sent = mac.frames_sent;
    while (!mac.idle()) begin
      @(posedge clk);
      if (mac.frames_sent != sent) watchdog.kick();
      sent = mac.frames_sent;
    end
    watchdog.kick();
    mac.clear_statistics();
    mac.measuring = 1;
    for (int index = warm; index < trace.frames.size(); index++) mac.push(trace.frames[index]);
    fork
      begin
        el_frame frame;
        forever begin
          host.next(frame, 1000);
          if (frame != null) begin
            scoreboard.check_frame(frame);
            watchdog.kick();
          end
        end
      end
    join_none
    repeat (window) @(posedge clk);
    mac.measuring = 0;
    el_report::note($sformatf("target 1: %0d bytes offered in %0d cycles, tready low %0d, stalled %0d",
                              mac.bytes_sent, window, mac.ready_low_cycles, mac.stall_cycles));
    el_report::check(mac.bytes_sent * 100 >= longint'(window) * 1000,
                     "offered load below 10 bytes per cycle");
    el_report::check(mac.stall_cycles == 0,
                     $sformatf("target 1 missed: s_axis stalled %0d cycles", mac.stall_cycles));
  endtask


  `include "el_tb_rules.svh"
  `include "el_tb_reload.svh"
  `include "el_tb_drain.svh"
  `include "el_tb_load.svh"
  `include "el_tb_irq.svh"
  `include "el_tb_holdmany.svh"
  `include "el_tb_holdrate.svh"
  `include "el_tb_wbfail.svh"
  `include "el_tb_regs.svh"
`ifdef EL_COVERAGE
  `include "el_tb_cover.svh"
`endif

  initial begin
    string  test;
    string  frames_name;
    string  folder;
    int     dfas;
    int     window;
    longint limit;

    if (!$value$plusargs("test=%s", test)) test = "trace";
    if (!$value$plusargs("frames=%s", frames_name)) frames_name = "dv/tests/cases/traces/inorder.hex";
    if (!$value$plusargs("rules=%s", folder)) folder = "build/tb/rules_basic";
    if (!$value$plusargs("dfas=%d", dfas)) dfas = 2;
    if (!$value$plusargs("window=%d", window)) window = 200000;
    if (!$value$plusargs("limit=%d", limit)) limit = 3000000;
    void'($value$plusargs("error_limit=%d", el_report::error_limit));
    el_report::test_name = {"top-", test};
    quiet_longest       = 0;
    egress_last         = 0;
    error_records_spare = 0;
    read_configuration();

    start_components(limit);
    new_model(folder, dfas);
    reset_block($urandom_range(8, 3));
    repeat (2) @(posedge clk);
    if (test == "regs") check_resets_before_enable();
    discard_after_reset();
    configure();
    load_rules(folder);
    enable();

    case (test)
      "trace":   run_trace(frames_name);
      "reset":   run_reset(frames_name, folder, dfas);
      "target1": run_target_one(frames_name, window);
      "target3": run_target_three(frames_name, window);
      "race":    run_hold_race(frames_name);
      "swap":    run_swap(frames_name, dfas);
      "replace": run_replace(frames_name, dfas);
      "reload":  run_reload(frames_name, dfas);
      "drain":   run_drain(frames_name, dfas);
      "target2": run_target_two(frames_name, window, dfas);
      "flood":   run_flood(frames_name);
      "holdmany": run_hold_many(frames_name);
      "holdrate": run_hold_rate(frames_name);
      "wbreuse": run_write_back_reuse(frames_name);
      "wbblocks": run_write_back_blocks(frames_name);
      "wbentry-reuse": run_write_back_reuse(frames_name, 1);
      "wbentry-blocks": run_write_back_blocks(frames_name, 1);
      "regs":    run_register_resets(frames_name);
      default:   el_report::error({"unknown test ", test});
    endcase
`ifdef EL_COVERAGE
    cover_counters();
`endif
    el_report::check(dram.protocol_errors == 0, "AXI protocol errors");
    el_report::check(dram.hazards == 0, $sformatf("%0d reads of unacknowledged writes", dram.hazards));
    scoreboard.check_pending();
    el_report::note($sformatf("longest drain stretch without progress: %0d cycles", quiet_longest));
    el_report::finish();
  end
endmodule
