// ============================================================================
// tb_el_act.sv : match collection and verdict unit test
// ============================================================================

// Model variables update immediately inside clocked processes.
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */
// The testbench checks only the record fields this unit fills.
/* verilator lint_off UNUSEDSIGNAL */
module tb_el_act;

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam int PACKETS  = 3000;
  localparam int WATCHDOG = 1000000;
  localparam int FLOWS    = 8;
  localparam int OPEN_MAX = 256;
  localparam int RESET_AFTER = 600;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic         clk;
  logic         rst_n;
  logic         dfa_valid;
  logic         dfa_ready;
  logic [69:0]  dfa_match;
  logic         disp_valid;
  logic         disp_ready;
  logic [89:0]  disp_done;
  logic         pbuf_valid;
  logic         pbuf_ready;
  logic [10:0]  pbuf_pkt;
  logic [1:0]   pbuf_verdict;
  logic         fc_ctx_valid;
  logic         fc_ctx_ready;
  logic [10:0]  fc_ctx_flow;
  logic [7:0]   fc_ctx_epoch;
  logic [63:0]  fc_ctx_mask;
  logic [511:0] fc_ctx_data;
  logic         evq_valid;
  logic         evq_ready;
  logic [255:0] evq_event;
  logic         ald_valid;
  logic         ald_ready;
  logic         ald_gen;
  logic [5:0]   ald_addr;
  logic [255:0] ald_data;
  logic [3:0]   cnt_inc;
  logic         idle;
  logic         install_valid;
  logic [10:0]  install_flow;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  el_act dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .dfa_valid   (dfa_valid),
      .dfa_ready   (dfa_ready),
      .dfa_match   (dfa_match),
      .disp_valid  (disp_valid),
      .disp_ready  (disp_ready),
      .disp_done   (disp_done),
      .pbuf_valid  (pbuf_valid),
      .pbuf_ready  (pbuf_ready),
      .pbuf_pkt    (pbuf_pkt),
      .pbuf_verdict(pbuf_verdict),
      .fc_ctx_valid(fc_ctx_valid),
      .fc_ctx_ready(fc_ctx_ready),
      .fc_ctx_flow (fc_ctx_flow),
      .fc_ctx_epoch(fc_ctx_epoch),
      .fc_ctx_mask (fc_ctx_mask),
      .fc_ctx_data (fc_ctx_data),
      .evq_valid   (evq_valid),
      .evq_ready   (evq_ready),
      .evq_event   (evq_event),
      .fill_valid  (install_valid),
      .fill_flow   (install_flow),
      .ald_valid   (ald_valid),
      .ald_ready   (ald_ready),
      .ald_gen     (ald_gen),
      .ald_addr    (ald_addr),
      .ald_data    (ald_data),
      .cnt_inc     (cnt_inc),
      .idle        (idle)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  typedef struct {
    int          rule;
    int          dfa;
    logic [31:0] offset;
  } report_t;

  typedef struct {
    int        pkt;
    int        flow;
    int        dir;
    int        gen;
    int        slot;
    logic [31:0] seq;
    logic [7:0]  epoch;
    bit          start;
    report_t   reports[$];
  } packet_t;

  logic [3:0] actions[2][4096];
  packet_t    expected_verdicts[$];
  report_t    expected_reports[$];
  int         expected_block_flows[$];
  logic [63:0]  ctx_masks[$];
  logic [511:0] ctx_datas[$];
  logic [7:0]   ctx_epochs[$];
  int         errors;
  int         cycle;
  int         verdicts_seen;
  int         matches_counted;
  int         matches_sent;
  int         matches_expected;
  int         drops_counted;
  int         drops_expected;
  int         blocked_counted;
  int         blocked_expected;
  // block entry of each flow: set by a block verdict, matched by epoch
  bit         block_valid[16];
  logic [7:0] block_epoch[16];
  logic [7:0] flow_epoch[16];
  int         open_now;
  int         open_peak;
  bit         abort_traffic;
  bit         reset_mid;

  task automatic fail(input string what);
    $display("FAIL tb_el_act: %s (cycle %0d)", what, cycle);
    errors++;
  endtask

  function automatic int severity(input int gen, input int rule);
    case (actions[gen][rule])
      4'd2: return 2;
      4'd1: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit earlier(input report_t a, input report_t b);
    logic [31:0] difference;
    difference = a.offset - b.offset;
    if (difference != 0) return difference[31];
    if (a.dfa != b.dfa) return a.dfa < b.dfa;
    return a.rule < b.rule;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Inputs change at the falling edge; a handshake is recorded at the rising
  // edge and seen by the driver at the next falling edge.
  logic ald_taken;
  logic dfa_taken;
  logic disp_taken;

  always @(posedge clk) begin
    ald_taken  <= ald_valid && ald_ready;
    dfa_taken  <= dfa_valid && dfa_ready;
    disp_taken <= disp_valid && disp_ready;
  end
  task automatic load_actions();
    for (int g = 0; g < 2; g++) begin
      for (int w = 0; w < 64; w++) begin
        logic [255:0] word;
        for (int r = 0; r < 64; r++) begin
          int pick = $urandom_range(0, 19);
          word[r*4+:4] = (pick == 0) ? 4'd2 : (pick < 3) ? 4'd1 : (pick == 3) ? 4'd7 : 4'd0;
          actions[g][w*64+r] = word[r*4+:4];
        end
        @(negedge clk);
        ald_valid = 1'b1;
        ald_gen   = g[0];
        ald_addr  = w[5:0];
        ald_data  = word;
        // a reset still held ends with the first word waiting, which must be
        // taken in the first cycle after it
        if (!rst_n) begin
          rst_n = 1'b1;
          @(negedge clk);
          if (!ald_taken) fail("action load not taken in the first cycle after reset");
        end else begin
          do @(negedge clk); while (!ald_taken);
        end
        ald_valid = 1'b0;
      end
    end
  endtask

  task automatic send_match(input int pkt, input packet_t p, input report_t r);
    dfa_match = '0;
    dfa_match[10:0]  = 11'(pkt);
    dfa_match[21:11] = 11'(p.flow);
    dfa_match[22]    = p.dir[0];
    dfa_match[24:23] = 2'(r.dfa);
    dfa_match[25]    = p.gen[0];
    dfa_match[37:26] = 12'(r.rule);
    dfa_match[69:38] = r.offset;
    dfa_valid = 1'b1;
    do @(negedge clk); while (!dfa_taken && !abort_traffic);
    dfa_valid = 1'b0;
    if (dfa_taken) matches_sent++;
  endtask

  task automatic send_done(input packet_t p);
    disp_done = '0;
    disp_done[10:0]  = 11'(p.pkt);
    disp_done[21:11] = 11'(p.flow);
    disp_done[22]    = p.dir[0];
    disp_done[23]    = p.gen[0];
    disp_done[48:24] = 25'(p.slot);
    disp_done[80:49] = p.seq;
    disp_done[88:81] = p.epoch;
    disp_done[89]    = p.start;
    disp_valid = 1'b1;
    do @(negedge clk); while (!disp_taken && !abort_traffic);
    disp_valid = 1'b0;
  endtask

  // Packets overlap: up to OPEN_MAX packets are open at once, as many as
  // el_disp has slots, and the matches of the open packets interleave. A
  // packet's done record follows its last accepted match, in the order the
  // packets complete, and a packet id is reused only after its verdict.
  packet_t open_packets[$];
  int      open_left[$];
  packet_t done_ready_packets[$];
  int      free_ids[$];
  bit      matches_finished;

  task automatic match_driver();
    int made;
    int last_pkt;
    made = 0;
    last_pkt = -1;
    @(negedge clk);
    while ((made < PACKETS || open_packets.size() != 0) && !abort_traffic) begin
      if (made < PACKETS && open_packets.size() < OPEN_MAX && free_ids.size() != 0 &&
          (open_packets.size() == 0 || $urandom_range(0, 3) == 0)) begin
        packet_t p;
        int count;
        int pick;
        pick   = $urandom_range(0, free_ids.size() - 1);
        p.pkt  = free_ids[pick];
        free_ids.delete(pick);
        p.flow = $urandom_range(0, FLOWS - 1);
        p.dir  = $urandom_range(0, 1);
        p.gen  = $urandom_range(0, 1);
        p.slot = $urandom_range(0, (1 << 25) - 1);
        p.seq  = $urandom;
        // a flow's connection epoch moves on now and then, so block entries
        // meet frames of their own and of other epochs
        if ($urandom_range(0, 3) == 0) flow_epoch[p.flow] = flow_epoch[p.flow] + 8'd1;
        p.epoch = flow_epoch[p.flow];
        count  = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 9);
        for (int m = 0; m < count; m++) begin
          report_t r;
          r.rule   = $urandom_range(0, 4095);
          r.dfa    = $urandom_range(0, 3);
          r.offset = 32'hFFFF_FF00 + 32'($urandom_range(0, 511));
          p.reports.push_back(r);
        end
        made++;
        if (count == 0) begin
          done_ready_packets.push_back(p);
        end else begin
          open_packets.push_back(p);
          open_left.push_back(0);
          if (open_packets.size() > open_peak) open_peak = open_packets.size();
        end
      end else if (open_packets.size() != 0) begin
        int index;
        // half the time the packet of the previous match, back to back
        index = $urandom_range(0, open_packets.size() - 1);
        foreach (open_packets[i]) if (open_packets[i].pkt == last_pkt && $urandom_range(0, 1) == 0) index = i;
        last_pkt = open_packets[index].pkt;
        send_match(open_packets[index].pkt, open_packets[index], open_packets[index].reports[open_left[index]]);
        open_left[index]++;
        if (open_left[index] == open_packets[index].reports.size()) begin
          done_ready_packets.push_back(open_packets[index]);
          open_packets.delete(index);
          open_left.delete(index);
        end
        if ($urandom_range(0, 4) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
      end else begin
        @(negedge clk);
      end
    end
    matches_finished = 1'b1;
  endtask

  task automatic done_driver();
    while ((!matches_finished || done_ready_packets.size() != 0) && !abort_traffic) begin
      if (done_ready_packets.size() != 0 && expected_verdicts.size() < 300) begin
        packet_t p;
        p = done_ready_packets.pop_front();
        expected_verdicts.push_back(p);
        @(negedge clk);
        send_done(p);
      end else begin
        @(posedge clk);
      end
    end
  endtask

  task automatic run_packets();
    free_ids.delete();
    for (int id = 0; id < 2048; id++) free_ids.push_back(id);
    matches_finished = 1'b0;
    fork
      match_driver();
      done_driver();
    join
  endtask

  // Reset in mid-traffic: the packets open at the reset are forgotten by the
  // unit and by the model, their ids are used again, and the action table is
  // loaded again before the second run.
  task automatic reset_in_traffic();
    fork
      run_packets();
      begin
        wait (verdicts_seen >= RESET_AFTER);
        @(negedge clk);
        abort_traffic = 1'b1;
        rst_n = 1'b0;
      end
    join
    if (open_packets.size() < 100) fail($sformatf("only %0d packets open at the reset", open_packets.size()));
    repeat (3) @(negedge clk);
    open_packets.delete();
    open_left.delete();
    done_ready_packets.delete();
    expected_verdicts.delete();
    expected_reports.delete();
    expected_block_flows.delete();
    ctx_masks.delete();
    ctx_datas.delete();
    ctx_epochs.delete();
    overflow_expected.delete();
    worst_expected.delete();
    slot_expected.delete();
    reports_expected.delete();
    report_in_packet = 0;
    verdicts_seen = 0;
    matches_counted = 0;
    matches_sent = 0;
    matches_expected = 0;
    drops_counted = 0;
    drops_expected = 0;
    blocked_counted = 0;
    blocked_expected = 0;
    foreach (block_valid[f]) block_valid[f] = 1'b0;
    open_peak = 0;
    abort_traffic = 1'b0;
    load_actions();
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    pbuf_ready   <= ($urandom_range(0, 3) != 0);
    evq_ready    <= ($urandom_range(0, 2) != 0);
    fc_ctx_ready <= ($urandom_range(0, 1) != 0);
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_el_act: watchdog verdicts=%0d open=%0d sent=%0d idle=%0d dv=%0d dr=%0d pv=%0d", verdicts_seen, expected_verdicts.size(), matches_sent, idle, disp_valid, disp_ready, dfa_valid);
      $fatal(1);
    end
    if (rst_n) begin
      matches_counted += int'(cnt_inc[1:0]);
      drops_counted   += int'(cnt_inc[2]);
      blocked_counted += int'(cnt_inc[3]);
    end
    if (rst_n && install_valid) block_valid[int'(install_flow)] = 1'b0;
    if (rst_n && evq_valid && evq_ready) check_report();
    if (rst_n && fc_ctx_valid && fc_ctx_ready) begin
      expected_block_flows.push_back(int'(fc_ctx_flow));
      ctx_masks.push_back(fc_ctx_mask);
      ctx_datas.push_back(fc_ctx_data);
      ctx_epochs.push_back(fc_ctx_epoch);
    end
    if (rst_n && pbuf_valid && pbuf_ready) begin
      packet_t p;
      int worst;
      report_t sorted[$];
      if (expected_verdicts.size() == 0) begin
        fail("verdict without a packet");
      end else begin
        bit blocked;
        bit behind;
        p = expected_verdicts.pop_front();
        free_ids.push_back(p.pkt);
        worst = 0;
        foreach (p.reports[i]) if (severity(p.gen, p.reports[i].rule) > worst) worst = severity(p.gen, p.reports[i].rule);
        if (int'(pbuf_pkt) != p.pkt) fail($sformatf("verdict for packet %0d, expected %0d", pbuf_pkt, p.pkt));
        // a frame behind a block of its flow and epoch is dropped without
        // a drop record, reports or counted matches
        blocked = block_valid[p.flow] && (block_epoch[p.flow] == p.epoch);
        // the SYN of the next connection behind the block marks its payload
        behind = p.start && block_valid[p.flow] && (block_epoch[p.flow] + 8'd1 == p.epoch);
        if (blocked || behind) begin
          blocked_seen++;
          blocked_expected++;
          if (int'(pbuf_verdict) != 1) fail($sformatf("blocked frame verdict %0d", pbuf_verdict));
          p.reports.delete();
          worst = 0;
          if (behind) begin
            if (expected_block_flows.size() == 0 || expected_block_flows.pop_front() != p.flow) begin
              fail("SYN behind a block without a drop record");
            end else begin
              logic [63:0] mask;
              logic [511:0] data;
              mask = ctx_masks.pop_front();
              data = ctx_datas.pop_front();
              if (ctx_epochs.pop_front() !== p.epoch) fail("SYN drop record epoch");
              if (mask != ((64'h1 << 51) | (64'hF << (40 + 4 * p.dir)))) fail("SYN drop record mask");
              if (data[408] !== 1'b0) fail("SYN drop record sets the blocked bit");
              if (data[409 + p.dir] !== 1'b1) fail("SYN drop record rule-drop bit");
              if (data[320 + 32 * p.dir +: 32] !== p.seq) fail("SYN drop record sequence number");
            end
          end
        end else begin
          if (int'(pbuf_verdict) != worst) fail($sformatf("verdict %0d, expected %0d", pbuf_verdict, worst));
          matches_expected += p.reports.size();
          if (worst != 0) drops_expected++;
          if (worst == 2) begin
            block_valid[p.flow] = 1'b1;
            block_epoch[p.flow] = p.epoch;
          end
        end
        if (worst != 0) begin
          if (expected_block_flows.size() == 0 || expected_block_flows.pop_front() != p.flow) begin
            fail("drop verdict without a prior context write");
          end else begin
            logic [63:0] mask;
            logic [511:0] data;
            mask = ctx_masks.pop_front();
            data = ctx_datas.pop_front();
            if (ctx_epochs.pop_front() !== p.epoch) fail("drop record epoch");
            if (mask != ((64'h1 << 51) | (64'hF << (40 + 4 * p.dir)))) fail("drop write mask");
            if (data[408] !== (worst == 2)) fail("blocked bit");
            if (data[409 + p.dir] !== 1'b1) fail("rule-drop bit");
            if (data[320 + 32 * p.dir +: 32] !== p.seq) fail("dropped sequence number");
          end
        end
        sorted = p.reports;
        for (int i = 0; i < sorted.size(); i++) begin
          for (int j = i + 1; j < sorted.size(); j++) begin
            if (earlier(sorted[j], sorted[i])) begin
              automatic report_t t = sorted[i];
              sorted[i] = sorted[j];
              sorted[j] = t;
            end
          end
        end
        for (int i = 0; i < sorted.size() && i < 4; i++) begin
          automatic report_t r = sorted[i];
          expected_reports.push_back(r);
        end
        verdicts_seen++;
        overflow_expected.push_back(sorted.size() > 4);
        worst_expected.push_back(worst);
        slot_expected.push_back(p.slot);
        reports_expected.push_back(sorted.size() > 4 ? 4 : sorted.size());
      end
    end
  end

  bit overflow_expected[$];
  int worst_expected[$];
  int slot_expected[$];
  int reports_expected[$];
  int report_in_packet;
  int blocked_seen;

  task automatic check_counters();
    if (matches_counted != matches_expected)
      fail($sformatf("MATCHES %0d, expected %0d", matches_counted, matches_expected));
    if (drops_counted != drops_expected)
      fail($sformatf("DROP_RULE %0d, expected %0d", drops_counted, drops_expected));
    if (blocked_counted != blocked_expected)
      fail($sformatf("DROP_BLOCKED %0d, expected %0d", blocked_counted, blocked_expected));
  endtask

  // ==========================================================================
  // Directed: block entries
  // ==========================================================================
  // Flow 9 carries no random traffic. Its done records come in order, a
  // block first, then frames of the same epoch right behind it at distances
  // of one to three cycles, a frame of the next epoch, and after el_fcache
  // fills the handle again a frame of the old epoch, which is not blocked.
  function automatic packet_t directed_packet(input logic [7:0] epoch, input int rule, input int count);
    packet_t p;
    p.pkt   = free_ids.pop_front();
    p.flow  = 9;
    p.dir   = 0;
    p.gen   = 0;
    p.slot  = 9;
    p.seq   = 32'h100 * (p.pkt + 1);
    p.epoch = epoch;
    for (int m = 0; m < count; m++) begin
      report_t r;
      r.rule   = rule;
      r.dfa    = m % 4;
      r.offset = 32'h40 + 32'(m);
      p.reports.push_back(r);
    end
    return p;
  endfunction

  task automatic directed_run(input packet_t batch[$], input int gap);
    foreach (batch[i]) begin
      foreach (batch[i].reports[m]) send_match(batch[i].pkt, batch[i], batch[i].reports[m]);
    end
    // the last group allocation leaves the pipeline first, so the done
    // records can follow each other in consecutive cycles
    repeat (4) @(negedge clk);
    foreach (batch[i]) begin
      expected_verdicts.push_back(batch[i]);
      send_done(batch[i]);
      repeat (gap) @(negedge clk);
    end
    wait (expected_verdicts.size() == 0 && idle);
    @(negedge clk);
  endtask

  task automatic directed_blocks();
    int block_rule;
    int drop_rule;
    int report_rule;
    packet_t batch[$];
    free_ids.delete();
    for (int id = 0; id < 2048; id++) free_ids.push_back(id);
    block_rule  = -1;
    drop_rule   = -1;
    report_rule = -1;
    for (int r = 0; r < 4096; r++) begin
      if (block_rule < 0 && actions[0][r] == 4'd2) block_rule = r;
      if (drop_rule < 0 && actions[0][r] == 4'd1) drop_rule = r;
      if (report_rule < 0 && actions[0][r] == 4'd0) report_rule = r;
    end
    for (int gap = 0; gap < 3; gap++) begin
      batch.delete();
      batch.push_back(directed_packet(8'(3 + gap), block_rule, 1));
      batch.push_back(directed_packet(8'(3 + gap), drop_rule, 6));
      batch.push_back(directed_packet(8'(3 + gap), report_rule, 2));
      batch.push_back(directed_packet(8'(4 + gap), report_rule, 1));
      batch.push_back(directed_packet(8'(3 + gap), report_rule, 0));
      directed_run(batch, gap);
    end
    // SYN of the next connection behind a block: dropped, its payload
    // marked without the blocked bit, even with a block match of its own; a
    // later frame of that connection and a SYN two epochs on are not blocked
    batch.delete();
    batch.push_back(directed_packet(8'd7, block_rule, 1));
    batch.push_back(directed_packet(8'd8, block_rule, 2));
    batch[1].start = 1'b1;
    batch.push_back(directed_packet(8'd8, report_rule, 1));
    batch.push_back(directed_packet(8'd10, report_rule, 1));
    batch[3].start = 1'b1;
    directed_run(batch, 1);
    @(negedge clk);
    install_valid = 1'b1;
    install_flow  = 11'd9;
    @(negedge clk);
    install_valid = 1'b0;
    batch.delete();
    batch.push_back(directed_packet(8'd5, drop_rule, 3));
    directed_run(batch, 0);
    check_counters();
    if (blocked_seen != 10) fail($sformatf("%0d directed frames blocked, expected 10", blocked_seen));
  endtask

  task automatic check_report();
      report_t r;
      while (reports_expected.size() > 0 && reports_expected[0] == 0) begin
        void'(reports_expected.pop_front());
        void'(overflow_expected.pop_front());
        void'(worst_expected.pop_front());
        void'(slot_expected.pop_front());
      end
      if (expected_reports.size() == 0 || reports_expected.size() == 0) begin
        fail("report without a match");
      end else begin
        r = expected_reports.pop_front();
        if (evq_event[7:0] != 8'd1) fail("report type");
        if (int'(evq_event[27:16]) != r.rule) fail($sformatf("report rule %0d, expected %0d", evq_event[27:16], r.rule));
        if (evq_event[95:64] != r.offset) fail("report offset");
        if (int'(evq_event[129:128]) != r.dfa) fail("report DFA");
        if (int'(evq_event[56:32]) != slot_expected[0]) fail("report slot");
        if (evq_event[11] != (worst_expected[0] != 0)) fail("report dropped flag");
        report_in_packet++;
        if (evq_event[9] != (overflow_expected[0] && report_in_packet == 4)) fail("overflow flag");
        if (report_in_packet == reports_expected[0]) begin
          report_in_packet = 0;
          void'(reports_expected.pop_front());
          void'(overflow_expected.pop_front());
          void'(worst_expected.pop_front());
          void'(slot_expected.pop_front());
        end
      end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    rst_n      = 1'b0;
    dfa_valid  = 1'b0;
    disp_valid = 1'b0;
    ald_valid  = 1'b0;
    cycle      = 0;
    abort_traffic = 1'b0;
    install_valid = 1'b0;
    install_flow  = '0;
    blocked_seen  = 0;
    matches_expected = 0;
    drops_expected = 0;
    blocked_expected = 0;
    foreach (flow_epoch[f]) flow_epoch[f] = 8'($urandom);
    foreach (block_valid[f]) block_valid[f] = 1'b0;
    reset_mid = $test$plusargs("reset_mid");
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    load_actions();
    directed_blocks();
    verdicts_seen = 0;
    if (reset_mid) reset_in_traffic();
    run_packets();
    wait (expected_verdicts.size() == 0 && idle);
    repeat (20) @(posedge clk);
    if (verdicts_seen != PACKETS) fail($sformatf("%0d verdicts for %0d packets", verdicts_seen, PACKETS));
    if (expected_reports.size() != 0) fail($sformatf("%0d reports missing", expected_reports.size()));
    check_counters();
    if (blocked_seen < 50) fail($sformatf("only %0d frames behind a block", blocked_seen));
    if (open_peak < 200) fail($sformatf("only %0d packets open at once", open_peak));
    if (errors == 0)
      $display("PASS tb_el_act: %0d packets, %0d matches, %0d counted, %0d frames blocked, %0d open at most%s",
               PACKETS, matches_sent, matches_expected, blocked_seen, open_peak,
               reset_mid ? " after a reset in traffic" : "");
    else $fatal(1);
    $finish;
  end

endmodule
