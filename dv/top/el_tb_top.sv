// ============================================================================
// el_tb_top.sv : top-level testbench around el_top
// ============================================================================

module el_tb_top;
  import el_tb_pkg::*;
  import el_model_pkg::*;

  localparam int FLOWS_LOG2 = 16;

  // registers
  localparam bit [11:0] REG_ID            = 12'h000;
  localparam bit [11:0] REG_CTRL          = 12'h008;
  localparam bit [11:0] REG_STATUS        = 12'h00C;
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
  localparam bit [11:0] REG_IRQ_STATUS    = 12'h08C;
  localparam bit [11:0] REG_IRQ_MASK      = 12'h090;
  localparam bit [11:0] REG_RULE_SRC      = 12'h0A0;
  localparam bit [11:0] REG_RULE_CTRL     = 12'h0A8;
  localparam bit [11:0] REG_RULE_STATUS   = 12'h0AC;
  localparam bit [11:0] REG_COUNTERS      = 12'h100;
  localparam bit [31:0] ID_VALUE          = 32'h454C5354;

  // DRAM layout, every base 4 KiB aligned
  localparam bit [39:0] SIG_BASE   = 40'h00_0010_0000;
  localparam bit [39:0] SLOT_BASE  = 40'h00_0100_0000;
  localparam bit [39:0] LIST_BASE  = 40'h00_0200_0000;
  localparam bit [39:0] BLOCK_BASE = 40'h00_0300_0000;
  localparam bit [39:0] STACK_BASE = 40'h00_0400_0000;
  localparam bit [39:0] RING_BASE  = 40'h00_0500_0000;
  localparam bit [39:0] RULE_BASE  = 40'h00_0600_0000;
  localparam int        BLOCKS     = 1024;
  localparam int        RING_LOG2  = 16;

  logic clk;
  // the bound checkers read the asynchronous reset inside disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  initial clk = 1'b0;
  always #1 clk = ~clk;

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
    write_base(REG_BLOCK_BASE, BLOCK_BASE);
    write_base(REG_STACK_BASE, STACK_BASE);
    write_register(REG_BLOCKS, BLOCKS);
    write_base(REG_RING_BASE, RING_BASE);
    write_register(REG_RING_SIZE, RING_LOG2);
    write_register(REG_IRQ_THRESHOLD, 1);
    write_register(REG_IRQ_MASK, 32'h3);
  endtask

  task automatic load_rules(string folder);
    el_event record = new();
    void'(dram.load_image({folder, "/image.hex"}, RULE_BASE));
    write_base(REG_RULE_SRC, RULE_BASE);
    write_register(REG_RULE_CTRL, 32'h1);
    wait_status(REG_RULE_STATUS, 1, 400, "RULE_STATUS.DONE");
    record.kind = el_event::RULE_LOADED;
    model.events.push_back(record);
  endtask

  task automatic enable();
    write_register(REG_CTRL, 32'h1);
    wait_status(REG_STATUS, 0, 4000, "STATUS.READY");
  endtask

  task automatic start_components(longint cycle_limit);
    mac        = new(ingress);
    host       = new(egress);
    dram       = new(memory_bus);
    apb        = new(apb_bus);
    watchdog   = new(clock_bus, cycle_limit, 100000);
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

  task automatic drain_egress(int idle_limit);
    el_frame frame;
    int      idle = 0;
    while (scoreboard.pending() > 0 && idle < idle_limit) begin
      if (host.frames.size() > 0) begin
        frame = host.frames.pop_front();
        scoreboard.check_frame(frame);
        watchdog.kick();
        idle = 0;
      end else begin
        @(posedge clk);
        idle++;
      end
    end
    repeat (200) @(posedge clk);
    while (host.frames.size() > 0) scoreboard.check_frame(host.frames.pop_front());
    scoreboard.check_drained();
  endtask

  task automatic check_counters();
    longint value;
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
      if (exact[index] == el_ref_model::SCAN_BYTES && model.blocked_scan_slack > 0) begin
        el_report::check(value >= model.counter[el_ref_model::SCAN_BYTES] &&
                         value <= model.counter[el_ref_model::SCAN_BYTES] + model.blocked_scan_slack,
                         $sformatf("SCAN_BYTES %0d outside %0d to %0d", value,
                                   model.counter[el_ref_model::SCAN_BYTES],
                                   model.counter[el_ref_model::SCAN_BYTES] + model.blocked_scan_slack));
      end else begin
        scoreboard.check_counter(exact[index], value, $sformatf("index %0d", exact[index]));
      end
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
    scoreboard.check_events(seen);
    write_register(REG_RING_TAIL, head);
    write_register(REG_IRQ_STATUS, 32'h1);
    repeat (4) @(posedge clk);
    el_report::check(irq === 1'b0, "irq still high after the ring was drained and cleared");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic run_trace(string frames_name);
    static el_frame_file trace = new();
    if (!trace.load(frames_name)) el_report::error({"cannot read ", frames_name});
    foreach (trace.frames[index]) begin
      model.process(trace.frames[index]);
      mac.push(trace.frames[index]);
    end
    drain_egress(50000);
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

  // Target 2: every engine busy averages at least 0.75 bytes per cycle.
  task automatic run_target_two(string frames_name, int window, int dfas);
    static el_frame_file trace = new();
    longint scanned_before;
    longint scanned_after;
    real    per_engine;
    if (!trace.load(frames_name)) el_report::error({"cannot read ", frames_name});
    mac.gap_percent = 0;
    host.ready_percent = 100;
    foreach (trace.frames[index]) mac.push(trace.frames[index]);
    fork
      forever begin
        @(posedge clk);
        while (host.frames.size() > 0) void'(host.frames.pop_front());
        if (host.frames_received > 0) watchdog.kick();
      end
    join_none
    repeat (window / 4) @(posedge clk);
    read_counter(el_ref_model::SCAN_BYTES, scanned_before);
    repeat (window) @(posedge clk);
    read_counter(el_ref_model::SCAN_BYTES, scanned_after);
    per_engine = real'(scanned_after - scanned_before) / (16.0 * real'(window));
    el_report::note($sformatf("target 2: %0d bytes scanned by %0d DFAs in %0d cycles, %f per engine",
                              scanned_after - scanned_before, dfas, window, per_engine));
    el_report::check(!mac.idle(), "target 2 ran out of offered traffic");
    el_report::check(per_engine >= 0.75, "target 2 missed: below 0.75 bytes per cycle per engine");
  endtask

  `include "el_tb_rules.svh"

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
    el_report::test_name = {"top-", test};

    start_components(limit);
    new_model(folder, dfas);
    reset_block($urandom_range(8, 3));
    repeat (2) @(posedge clk);
    discard_after_reset();
    configure();
    load_rules(folder);
    enable();

    case (test)
      "trace":   run_trace(frames_name);
      "reset":   run_reset(frames_name, folder, dfas);
      "target1": run_target_one(frames_name, window);
      "target2": run_target_two(frames_name, window, dfas);
      "swap":    run_swap(frames_name, dfas);
      "replace": run_replace(frames_name, dfas);
      default:   el_report::error({"unknown test ", test});
    endcase
    el_report::check(dram.protocol_errors == 0, "AXI protocol errors");
    el_report::check(dram.hazards == 0, $sformatf("%0d reads of unacknowledged writes", dram.hazards));
    el_report::finish();
  end
endmodule
