// ============================================================================
// tb_el_prs.sv : el_prs unit test
// ============================================================================

`include "el_defs.vh"
`include "el_prs_defs.vh"

module tb_el_prs;
  import tb_el_prs_pkg::*;

  localparam int CYCLE_LIMIT = 400000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk;
  // Checkers sample the asynchronous reset in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic                      s_axis_tvalid;
  logic                      s_axis_tready;
  logic [EL_AXIS_DATA_W-1:0] s_axis_tdata;
  logic [EL_AXIS_KEEP_W-1:0] s_axis_tkeep;
  logic                      s_axis_tlast;
  logic [    EL_TUSER_W-1:0] s_axis_tuser;
  logic                      pbuf_valid;
  logic                      pbuf_ready;
  logic [EL_AXIS_DATA_W-1:0] pbuf_data;
  logic [EL_AXIS_KEEP_W-1:0] pbuf_keep;
  logic                      pbuf_last;
  logic [     EL_PORT_W-1:0] pbuf_port;
  logic                      pbuf_id_valid;
  logic [   EL_PKT_ID_W-1:0] pbuf_id;
  logic                      pbuf_vd_valid;
  logic                      pbuf_vd_ready;
  logic [   EL_PKT_ID_W-1:0] pbuf_vd_pkt;
  logic [  EL_VERDICT_W-1:0] pbuf_vd_verdict;
  logic                      fkey_valid;
  logic                      fkey_ready;
  logic [ EL_PRS_DESC_W-1:0] fkey_desc;
  logic                      cfg_ingress_open;
  logic                      cfg_parse_err_fwd;
  logic [  EL_PRS_CNT_W-1:0] cnt_inc;
  logic [      EL_LEN_W-1:0] cnt_bytes;
  logic                      idle;

  el_prs u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tkeep     (s_axis_tkeep),
      .s_axis_tlast     (s_axis_tlast),
      .s_axis_tuser     (s_axis_tuser),
      .pbuf_valid       (pbuf_valid),
      .pbuf_ready       (pbuf_ready),
      .pbuf_data        (pbuf_data),
      .pbuf_keep        (pbuf_keep),
      .pbuf_last        (pbuf_last),
      .pbuf_port        (pbuf_port),
      .pbuf_id_valid    (pbuf_id_valid),
      .pbuf_id          (pbuf_id),
      .pbuf_vd_valid    (pbuf_vd_valid),
      .pbuf_vd_ready    (pbuf_vd_ready),
      .pbuf_vd_pkt      (pbuf_vd_pkt),
      .pbuf_vd_verdict  (pbuf_vd_verdict),
      .fkey_valid       (fkey_valid),
      .fkey_ready       (fkey_ready),
      .fkey_desc        (fkey_desc),
      .cfg_ingress_open (cfg_ingress_open),
      .cfg_parse_err_fwd(cfg_parse_err_fwd),
      .cnt_inc          (cnt_inc),
      .cnt_bytes        (cnt_bytes),
      .idle             (idle)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================
  int       cycle;
  int       errors;
  int       gap_percent;
  int       pbuf_percent;
  int       fkey_percent;
  int       verdict_percent;
  int       id_delay_max;
  bit       discard_pending;
  bit       mac_mid;
  int       serial;
  int       next_id;
  int       stall_cycles;
  bit       measure;

  prs_frame expect_pbuf     [           $];
  prs_frame expect_flow     [           $];
  prs_frame expect_verdict  [           $];
  prs_frame id_wait         [           $];
  int       id_due          [           $];

  // expected and observed counter totals
  longint   expect_count    [EL_PRS_CNT_W];
  longint   seen_count      [EL_PRS_CNT_W];
  longint   expect_bytes;
  longint   seen_bytes;
  int       outcome_total   [           3];
  int       reason_total    [           4];

  task automatic fail(string text);
    errors++;
    $display("[%0d] ERROR %s", cycle, text);
    if (errors > 20) begin
      $display("FAIL tb_el_prs: too many errors");
      $fatal(1);
    end
  endtask

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > CYCLE_LIMIT) begin
        $display("FAIL tb_el_prs: cycle watchdog");
        $fatal(1);
      end
    end
  end

  // ==========================================================================
  // MAC driver
  // ==========================================================================
  task automatic expect_frame(prs_frame frame);
    bit verdict_fwd;
    frame.serial = serial++;
    expect_pbuf.push_back(frame);
    outcome_total[frame.outcome]++;
    reason_total[frame.reason]++;
    expect_count[EL_PRS_CNT_RX]++;
    expect_bytes += (frame.length() > 4095) ? 64'd4095 : 64'(frame.length());
    if (frame.outcome == OUT_FLOW) begin
      expect_flow.push_back(frame);
    end else begin
      expect_verdict.push_back(frame);
      verdict_fwd = ((frame.outcome == OUT_UNINSPECTED) || cfg_parse_err_fwd) &&
                    (frame.length() <= 2048);
      if (verdict_fwd) expect_count[EL_PRS_CNT_UNINSP]++;
      case (frame.reason)
        WHY_MAC:       expect_count[EL_PRS_CNT_MAC]++;
        WHY_MALFORMED: expect_count[EL_PRS_CNT_MALF]++;
        WHY_CHECKSUM:  expect_count[EL_PRS_CNT_CSUM]++;
        default:       ;
      endcase
    end
  endtask

  task automatic send(prs_frame frame);
    int beats = (frame.length() + 15) / 16;
    for (int beat = 0; beat < beats; beat++) begin
      logic [EL_AXIS_DATA_W-1:0] data;
      logic [EL_AXIS_KEEP_W-1:0] keep;
      data = '0;
      keep = '0;
      for (int lane = 0; lane < 16; lane++) begin
        if (beat * 16 + lane < frame.length()) begin
          data[lane*8+:8] = frame.data[beat*16+lane];
          keep[lane] = 1'b1;
        end
      end
      // Inputs change at the falling edge; tready is stable until the next
      // rising edge, so a beat seen with tready high here is taken there.
      while ($urandom_range(
          99
      ) < gap_percent) begin
        @(negedge clk);
        s_axis_tvalid = 1'b0;
        s_axis_tdata  = 'x;
      end
      @(negedge clk);
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = data;
      s_axis_tkeep  = keep;
      s_axis_tlast  = (beat == beats - 1);
      s_axis_tuser  = {(beat == beats - 1) ? frame.error : 1'b0, frame.port};
      while (!s_axis_tready) @(negedge clk);
      if (beat == beats - 1) begin
        if (discard_pending) begin
          discard_pending = 1'b0;
          expect_count[EL_PRS_CNT_DISCARD]++;
        end else begin
          expect_frame(frame);
        end
        mac_mid = 1'b0;
      end else begin
        mac_mid = 1'b1;
      end
    end
    @(negedge clk);
    s_axis_tvalid = 1'b0;
  endtask

  // Ingress closed: no beat may be taken outside a frame or the discard
  // The block sees a change of cfg_ingress_open one cycle later
  bit open_before;

  initial
    forever begin
      @(negedge clk);
      if (rst_n && s_axis_tready && !discard_pending && !mac_mid && !open_before) begin
        fail("s_axis_tready high while ingress is closed at a frame boundary");
      end
      open_before = cfg_ingress_open;
      if (measure && s_axis_tvalid && !s_axis_tready) stall_cycles++;
    end

  // ==========================================================================
  // Packet buffer model
  // ==========================================================================
  byte unsigned pbuf_bytes[$];
  bit [3:0] pbuf_first_port;

  initial begin
    pbuf_ready = 1'b0;
    pbuf_id_valid = 1'b0;
    pbuf_id = '0;
  end

  initial
    forever begin
      prs_frame frame;
      @(negedge clk);
      pbuf_id_valid = 1'b0;
      if (rst_n) begin
        pbuf_ready = ($urandom_range(99) < pbuf_percent);
        if (pbuf_valid && pbuf_ready) begin
          if (pbuf_bytes.size() == 0) pbuf_first_port = pbuf_port;
          if (pbuf_port != pbuf_first_port) fail("pbuf port changed within a frame");
          for (int lane = 0; lane < 16; lane++) begin
            if (pbuf_keep[lane]) pbuf_bytes.push_back(pbuf_data[lane*8+:8]);
          end
          if (pbuf_last) begin
            if (expect_pbuf.size() == 0) begin
              fail("unexpected frame at the packet buffer");
            end else begin
              frame = expect_pbuf.pop_front();
              if (pbuf_bytes != frame.data) begin
                fail($sformatf(
                     "frame %0d bytes differ at the packet buffer (%0d vs %0d bytes)",
                     frame.serial,
                     pbuf_bytes.size(),
                     frame.length()
                     ));
              end
              if (pbuf_first_port != frame.port) fail($sformatf("frame %0d port", frame.serial));
              frame.id = next_id;
              next_id  = (next_id + 1 + $urandom_range(3)) % 2048;
              id_wait.push_back(frame);
              id_due.push_back(cycle + $urandom_range(id_delay_max));
            end
            pbuf_bytes.delete();
          end
        end
        if (id_wait.size() > 0 && id_due[0] <= cycle) begin
          frame = id_wait.pop_front();
          void'(id_due.pop_front());
          pbuf_id_valid = 1'b1;
          pbuf_id       = 11'(frame.id);
        end
      end
    end

  // ==========================================================================
  // Descriptor and verdict sinks
  // ==========================================================================
  initial begin
    fkey_ready = 1'b0;
    pbuf_vd_ready = 1'b0;
  end

  initial
    forever begin
      prs_frame frame;
      logic [EL_PRS_DESC_W-1:0] want;
      logic [1:0] want_verdict;
      @(negedge clk);
      if (rst_n) begin
        fkey_ready    = ($urandom_range(99) < fkey_percent);
        pbuf_vd_ready = ($urandom_range(99) < verdict_percent);
        if (fkey_valid && fkey_ready) begin
          if (expect_flow.size() == 0) begin
            fail("unexpected descriptor");
          end else begin
            frame = expect_flow.pop_front();
            want = '0;
            want[EL_PRS_PKT_ID_LSB+:EL_PKT_ID_W] = 11'(frame.id);
            want[EL_PRS_LEN_LSB+:EL_LEN_W] = 12'(frame.length());
            want[EL_PRS_PORT_LSB+:EL_PORT_W] = frame.port;
            want[EL_PRS_UDP_LSB] = frame.udp;
            want[EL_PRS_V6_LSB] = frame.ipv6;
            want[EL_PRS_SADDR_LSB+:128] = frame.saddr;
            want[EL_PRS_DADDR_LSB+:128] = frame.daddr;
            want[EL_PRS_SPORT_LSB+:16] = frame.sport;
            want[EL_PRS_DPORT_LSB+:16] = frame.dport;
            want[EL_PRS_POFF_LSB+:EL_OFF_W] = 11'(frame.payload_offset);
            want[EL_PRS_PLEN_LSB+:EL_LEN_W] = 12'(frame.payload_length);
            want[EL_PRS_SEQ_LSB+:32] = frame.seq;
            want[EL_PRS_ACK_LSB+:32] = frame.ack;
            want[EL_PRS_FLAGS_LSB+:8] = frame.flags;
            if (fkey_desc !== want) begin
              fail($sformatf(
                   "frame %0d descriptor\n  got  %h\n  want %h", frame.serial, fkey_desc, want));
            end
          end
        end
        if (pbuf_vd_valid && pbuf_vd_ready) begin
          if (expect_verdict.size() == 0) begin
            fail("unexpected verdict");
          end else begin
            frame = expect_verdict.pop_front();
            want_verdict = (((frame.outcome == OUT_UNINSPECTED) || cfg_parse_err_fwd) &&
                            (frame.length() <= 2048)) ?
              EL_VERDICT_FWD : EL_VERDICT_DROP;
            if (pbuf_vd_pkt !== 11'(frame.id) || pbuf_vd_verdict !== want_verdict) begin
              fail($sformatf(
                   "frame %0d verdict got id %0d/%0d want %0d/%0d (outcome %s %s)",
                   frame.serial,
                   pbuf_vd_pkt,
                   pbuf_vd_verdict,
                   frame.id,
                   want_verdict,
                   frame.outcome.name(),
                   frame.reason.name()
                   ));
            end
          end
        end
        for (int bit_index = 0; bit_index < EL_PRS_CNT_W; bit_index++) begin
          if (cnt_inc[bit_index]) seen_count[bit_index]++;
        end
        if (cnt_inc[EL_PRS_CNT_RX]) seen_bytes += longint'(cnt_bytes);
      end
    end

  // ==========================================================================
  // Phase helpers
  // ==========================================================================
  task automatic drain(string phase);
    int waited = 0;
    while (expect_pbuf.size() != 0 || expect_flow.size() != 0 || expect_verdict.size() != 0 ||
           id_wait.size() != 0 || !idle) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        fail($sformatf(
             "%s: no drain (pbuf %0d flow %0d verdict %0d idle %0d)",
             phase,
             expect_pbuf.size(),
             expect_flow.size(),
             expect_verdict.size(),
             idle
             ));
        return;
      end
    end
    repeat (4) @(posedge clk);
    for (int bit_index = 0; bit_index < EL_PRS_CNT_W; bit_index++) begin
      if (seen_count[bit_index] != expect_count[bit_index]) begin
        fail($sformatf(
             "%s: counter %0d is %0d, expected %0d",
             phase,
             bit_index,
             seen_count[bit_index],
             expect_count[bit_index]
             ));
      end
    end
    if (seen_bytes != expect_bytes) begin
      fail($sformatf("%s: byte count %0d, expected %0d", phase, seen_bytes, expect_bytes));
    end
    $display("[%0d] %s done: frames %0d flow %0d uninspected %0d error %0d", cycle, phase,
             expect_count[EL_PRS_CNT_RX], outcome_total[OUT_FLOW], outcome_total[OUT_UNINSPECTED],
             outcome_total[OUT_ERROR]);
  endtask

  task automatic clear_expectations();
    expect_pbuf.delete();
    expect_flow.delete();
    expect_verdict.delete();
    id_wait.delete();
    id_due.delete();
    pbuf_bytes.delete();
    for (int bit_index = 0; bit_index < EL_PRS_CNT_W; bit_index++) begin
      expect_count[bit_index] = 0;
      seen_count[bit_index]   = 0;
    end
    expect_bytes = 0;
    seen_bytes   = 0;
  endtask

  function automatic prs_builder random_builder(bit allow_bad);
    prs_builder builder = new();
    int pick;
    builder.tags = $urandom_range(2);
    pick = $urandom_range(99);
    builder.l3 = (pick < 8) ? L3_NONE : (pick < 55) ? L3_IPV4 : L3_IPV6;
    builder.v4_options = 4 * $urandom_range(0, 10);
    if ($urandom_range(2) == 0) builder.v4_options = 0;
    repeat ($urandom_range(
        0, 3
    ) == 0 ? $urandom_range(
        1, 4
    ) : 0) begin
      int types[3] = '{0, 43, 60};
      builder.ext_types.push_back(types[$urandom_range(2)]);
    end
    builder.fragment = ($urandom_range(15) == 0);
    pick = $urandom_range(99);
    builder.l4 = (pick < 55) ? L4_TCP : (pick < 92) ? L4_UDP : L4_OTHER;
    builder.tcp_options = ($urandom_range(1) == 0) ? 0 : 4 * $urandom_range(1, 10);
    pick = $urandom_range(99);
    builder.payload = (pick < 40) ? 0 : (pick < 70) ?
        $urandom_range(1, 32) : (pick < 95) ? $urandom_range(33, 1400) : $urandom_range(1800, 2100);
    builder.udp_trailer = ($urandom_range(7) == 0) ? $urandom_range(1, 9) : 0;
    builder.udp_zero = ($urandom_range(5) == 0);
    builder.tcp_flags = 8'($urandom);
    if (allow_bad && $urandom_range(2) == 0) builder.bad = bad_t'($urandom_range(1, BAD_COUNT - 1));
    return builder;
  endfunction

  // ==========================================================================
  // Directed header combinations
  // ==========================================================================
  task automatic directed_set(bit with_damage);
    int ext_sets[6][$];
    ext_sets[0] = '{};
    ext_sets[1] = '{0};
    ext_sets[2] = '{0, 60};
    ext_sets[3] = '{43};
    ext_sets[4] = '{0, 43, 60, 60};
    ext_sets[5] = '{0, 43, 60, 60, 60};
    for (int tags = 0; tags <= 3; tags++) begin
      for (int l3 = 0; l3 < 3; l3++) begin
        for (
            int variant = 0; variant < ((l3 == L3_IPV6) ? 6 : (l3 == L3_IPV4) ? 4 : 1); variant++
        ) begin
          for (int l4 = 0; l4 < 3; l4++) begin
            for (int fragment = 0; fragment < 2; fragment++) begin
              prs_builder builder = new();
              int options[4] = '{0, 4, 12, 40};
              builder.tags = tags;
              builder.l3   = l3_kind_t'(l3);
              if (l3 == L3_IPV4) builder.v4_options = options[variant];
              if (l3 == L3_IPV6) builder.ext_types = ext_sets[variant];
              builder.l4 = l4_kind_t'(l4);
              builder.fragment = fragment[0];
              builder.tcp_options = options[(variant+l4)%4];
              builder.payload = $urandom_range(0, 80);
              if (with_damage) builder.bad = bad_t'($urandom_range(1, BAD_COUNT - 1));
              send(builder.build());
            end
          end
        end
      end
    end
  endtask

  // ==========================================================================
  // Routing headers
  // ==========================================================================
  // One frame behind hop-by-hop headers of random length, which moves the
  // routing header and its addresses over every lane and beat boundary.
  task automatic send_route(int tags, int leading, int types[$], int lefts[$], l4_kind_t l4,
                            bit header_destination, int payload, bit fragment = 0);
    prs_builder builder = new();
    builder.tags = tags;
    builder.l3   = L3_IPV6;
    repeat (leading) builder.ext_types.push_back(0);
    foreach (types[index]) begin
      builder.ext_types.push_back(43);
      builder.route_type.push_back(types[index]);
      builder.route_left.push_back(lefts[index]);
    end
    builder.l4 = l4;
    builder.fragment = fragment;
    builder.payload = payload;
    builder.tcp_options = 4 * $urandom_range(0, 3);
    builder.csum_header_destination = header_destination;
    send(builder.build());
  endtask

  task automatic route_set();
    int kinds[6] = '{4, 4, 2, 4, 2, 0};
    int lefts[6] = '{1, 2, 1, 0, 0, 0};
    int bad_kinds[4] = '{0, 3, 253, 1};
    int before_flow;
    int before_csum;
    int before_malformed;

    // readable routing headers and segments left 0, TCP and UDP, checksum
    // over the final destination: every frame is tracked
    before_flow = outcome_total[OUT_FLOW];
    for (int tags = 0; tags <= 2; tags++) begin
      for (int leading = 0; leading <= 2; leading++) begin
        for (int variant = 0; variant < 6; variant++) begin
          for (int l4 = 0; l4 < 2; l4++) begin
            repeat (2) begin
              send_route(tags, leading, '{kinds[variant]}, '{lefts[variant]}, l4_kind_t'(l4), 0,
                         ($urandom_range(3) == 0) ? $urandom_range(200, 1400) : $urandom_range(0, 80));
            end
          end
        end
      end
    end
    if (outcome_total[OUT_FLOW] - before_flow != 3 * 3 * 6 * 2 * 2)
      fail($sformatf("%0d of %0d routed frames tracked", outcome_total[OUT_FLOW] - before_flow,
                     3 * 3 * 6 * 2 * 2));

    // the same with the checksum over the IPv6 destination: a checksum error
    // whenever segments are left
    before_csum = reason_total[WHY_CHECKSUM];
    for (int tags = 0; tags <= 2; tags++) begin
      for (int leading = 0; leading <= 2; leading++) begin
        for (int variant = 0; variant < 3; variant++) begin
          for (int l4 = 0; l4 < 2; l4++) begin
            send_route(tags, leading, '{kinds[variant]}, '{lefts[variant]}, l4_kind_t'(l4), 1,
                       $urandom_range(0, 300));
          end
        end
      end
    end
    if (reason_total[WHY_CHECKSUM] - before_csum != 3 * 3 * 3 * 2)
      fail("routed frames with the checksum over the IPv6 destination not all checksum errors");

    // types not read, and a header too short for an address, with segments left
    before_malformed = reason_total[WHY_MALFORMED];
    for (int tags = 0; tags <= 2; tags++) begin
      for (int variant = 0; variant < 4; variant++) begin
        for (int l4 = 0; l4 < 2; l4++) begin
          send_route(tags, $urandom_range(0, 2), '{bad_kinds[variant]}, '{$urandom_range(1, 3)},
                     l4_kind_t'(l4), 0, $urandom_range(0, 80));
          send_route(tags, $urandom_range(0, 2), '{bad_kinds[variant]}, '{0}, l4_kind_t'(l4), 0,
                     $urandom_range(0, 80));
        end
      end
      for (int l4 = 0; l4 < 2; l4++) begin
        prs_builder builder = new();
        builder.tags = tags;
        builder.l3 = L3_IPV6;
        builder.ext_types = '{43};
        builder.route_type = '{4};
        builder.route_left = '{1};
        builder.route_short = 1;
        builder.l4 = l4_kind_t'(l4);
        builder.payload = $urandom_range(0, 80);
        send(builder.build());
      end
    end
    if (reason_total[WHY_MALFORMED] - before_malformed != 3 * (4 * 2 + 2))
      fail("routing headers that cannot be read not all malformed");

    // two routing headers, and a routed fragment
    for (int tags = 0; tags <= 2; tags++) begin
      for (int l4 = 0; l4 < 2; l4++) begin
        send_route(tags, 0, '{4, 2}, '{1, 1}, l4_kind_t'(l4), 0, $urandom_range(0, 80));
        send_route(tags, 1, '{4, 4}, '{2, 0}, l4_kind_t'(l4), 0, $urandom_range(0, 80));
        send_route(tags, 0, '{0, 4}, '{0, 1}, l4_kind_t'(l4), 0, $urandom_range(0, 80));
        send_route(tags, 0, '{2, 4}, '{1, 2}, l4_kind_t'(l4), 1, $urandom_range(0, 80));
        send_route(tags, 0, '{4}, '{1}, l4_kind_t'(l4), 0, $urandom_range(0, 80), 1);
      end
    end
  endtask

  function automatic prs_builder random_route_builder();
    prs_builder builder = random_builder(1);
    int kinds[6] = '{4, 4, 2, 0, 3, 4};
    if (builder.l3 != L3_IPV6 || $urandom_range(1) == 0) return builder;
    if (builder.ext_types.size() == 0) builder.ext_types.push_back(43);
    foreach (builder.ext_types[index]) begin
      if (builder.ext_types[index] == 43) begin
        builder.route_type.push_back(kinds[$urandom_range(5)]);
        builder.route_left.push_back(($urandom_range(3) == 0) ? 0 : $urandom_range(1, 3));
      end
    end
    builder.csum_header_destination = ($urandom_range(7) == 0);
    return builder;
  endfunction

  // ==========================================================================
  // IPv4 protocols with IPv6 extension header numbers
  // ==========================================================================
  // Behind the IPv4 header sit bytes that read as extension headers and a
  // good TCP or UDP header. The IPv6 twin of each frame must be tracked and
  // the IPv4 frame must not.
  task automatic v4_ext_set();
    int ext_sets[5][$];
    int options[4] = '{0, 4, 12, 40};
    int before_uninspected;
    int before_flow;
    int v4_total = 0;
    int v6_total = 0;
    ext_sets[0] = '{0};
    ext_sets[1] = '{43};
    ext_sets[2] = '{60};
    ext_sets[3] = '{0, 60};
    ext_sets[4] = '{60, 43, 0};
    before_uninspected = outcome_total[OUT_UNINSPECTED];
    before_flow = outcome_total[OUT_FLOW];
    for (int tags = 0; tags <= 2; tags++) begin
      for (int variant = 0; variant < 5; variant++) begin
        for (int l4 = 0; l4 < 2; l4++) begin
          for (int l3 = L3_IPV4; l3 <= L3_IPV6; l3++) begin
            prs_builder builder = new();
            prs_frame frame;
            builder.tags = tags;
            builder.l3 = l3_kind_t'(l3);
            builder.v4_ext = (l3 == L3_IPV4);
            builder.v4_options = options[$urandom_range(3)];
            builder.ext_types = ext_sets[variant];
            if (variant == 1 && tags == 1) begin
              builder.route_type = '{2};
              builder.route_left = '{1};
            end
            builder.l4 = l4_kind_t'(l4);
            builder.tcp_options = 4 * $urandom_range(0, 3);
            builder.payload = $urandom_range(0, 120);
            frame = builder.build();
            if (l3 == L3_IPV4) v4_total++;
            else v6_total++;
            send(frame);
          end
        end
      end
    end
    if (outcome_total[OUT_UNINSPECTED] - before_uninspected != v4_total)
      fail($sformatf("%0d of %0d IPv4 frames expected uninspected",
                     outcome_total[OUT_UNINSPECTED] - before_uninspected, v4_total));
    if (outcome_total[OUT_FLOW] - before_flow != v6_total)
      fail($sformatf("%0d of %0d IPv6 twins expected tracked", outcome_total[OUT_FLOW] - before_flow,
                     v6_total));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    prs_builder builder;
    prs_frame frame;
    int start_cycle;

    // A real edge on rst_n resets the flops before the first clock
    rst_n = 1'b1;
    #0.25;
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = 1'b0;
    s_axis_tuser = '0;
    cfg_ingress_open = 1'b0;
    cfg_parse_err_fwd = 1'b0;
    errors = 0;
    gap_percent = 0;
    pbuf_percent = 100;
    fkey_percent = 100;
    verdict_percent = 100;
    id_delay_max = 3;
    discard_pending = 1'b1;
    mac_mid = 1'b0;
    serial = 0;
    next_id = 0;
    stall_cycles = 0;
    measure = 1'b0;

    clear_expectations();
    for (int kind = 0; kind < 3; kind++) outcome_total[kind] = 0;
    for (int why = 0; why < 4; why++) reason_total[why] = 0;

    // ------------------------------------------------------------------
    // Reset with the MAC in mid-frame, discard while closed
    // ------------------------------------------------------------------
    builder = new();
    builder.payload = 200;
    frame = builder.build();
    fork
      send(frame);
    join_none
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    repeat (40) @(posedge clk);
    if (discard_pending) fail("reset discard did not finish while ingress was closed");
    builder = new();
    frame   = builder.build();
    fork
      send(frame);
    join_none
    repeat (50) @(posedge clk);
    if (expect_count[EL_PRS_CNT_RX] != 0) fail("frame accepted while ingress closed");
    cfg_ingress_open <= 1'b1;
    wait (!mac_mid && s_axis_tvalid == 1'b0);
    drain("reset discard");
    if (seen_count[EL_PRS_CNT_DISCARD] != 1) fail("RESET_DISCARD not counted once");
    clear_expectations();

    if ($test$plusargs("route")) begin
      gap_percent = 20;
      pbuf_percent = 70;
      fkey_percent = 60;
      verdict_percent = 60;
      id_delay_max = 12;
      route_set();
      drain("routing headers");
      clear_expectations();
      for (int policy = 0; policy < 2; policy++) begin
        cfg_parse_err_fwd <= policy[0];
        @(posedge clk);
        repeat (1000) send(random_route_builder().build());
        drain($sformatf("random routing headers, policy %0d", policy));
        clear_expectations();
      end
      if (errors == 0) $display("PASS tb_el_prs: routing headers");
      else begin
        $display("FAIL tb_el_prs: %0d errors", errors);
        $fatal(1);
      end
      $finish;
    end

    if ($test$plusargs("v4ext")) begin
      gap_percent = 20;
      pbuf_percent = 70;
      fkey_percent = 60;
      verdict_percent = 60;
      id_delay_max = 12;
      for (int policy = 0; policy < 2; policy++) begin
        cfg_parse_err_fwd <= policy[0];
        @(posedge clk);
        repeat (2) v4_ext_set();
        drain($sformatf("IPv4 protocols 0, 43 and 60, policy %0d", policy));
        clear_expectations();
      end
      if (errors == 0) $display("PASS tb_el_prs: IPv4 protocols 0, 43 and 60");
      else begin
        $display("FAIL tb_el_prs: %0d errors", errors);
        $fatal(1);
      end
      $finish;
    end

    // ------------------------------------------------------------------
    // Header combinations, drop policy, random readies
    // ------------------------------------------------------------------
    gap_percent = 20;
    pbuf_percent = 70;
    fkey_percent = 60;
    verdict_percent = 60;
    id_delay_max = 12;
    directed_set(0);
    directed_set(1);
    drain("header combinations");
    for (int kind = 0; kind < 3; kind++) begin
      if (outcome_total[kind] == 0) fail($sformatf("no frame with outcome %0d", kind));
    end
    for (int why = 1; why < 4; why++) begin
      if (reason_total[why] == 0) fail($sformatf("no frame with reason %0d", why));
    end
    clear_expectations();

    // ------------------------------------------------------------------
    // Random frames under both policies
    // ------------------------------------------------------------------
    for (int policy = 0; policy < 2; policy++) begin
      cfg_parse_err_fwd <= policy[0];
      @(posedge clk);
      repeat (1500) send(random_builder(1).build());
      drain($sformatf("random policy %0d", policy));
      clear_expectations();
    end
    cfg_parse_err_fwd <= 1'b0;

    // ------------------------------------------------------------------
    // Back-to-back minimum frames at full rate
    // ------------------------------------------------------------------
    gap_percent = 0;
    pbuf_percent = 100;
    fkey_percent = 100;
    verdict_percent = 100;
    id_delay_max = 4;
    repeat (20) @(posedge clk);
    stall_cycles = 0;
    measure = 1'b1;
    start_cycle = cycle;
    for (int count = 0; count < 400; count++) begin
      builder = new();
      builder.l3 = ($urandom_range(3) == 0) ? L3_IPV6 : L3_IPV4;
      builder.l4 = ($urandom_range(1) == 0) ? L4_TCP : L4_UDP;
      builder.tags = $urandom_range(1);
      builder.payload = 0;
      frame = builder.build();
      send(frame);
    end
    measure = 1'b0;
    $display("[%0d] full rate: 400 frames in %0d cycles, %0d stall cycles", cycle,
             cycle - start_cycle, stall_cycles);
    if (stall_cycles != 0) fail("ingress stalled during back-to-back minimum frames");
    drain("full rate");
    clear_expectations();

    // same burst with random readies downstream
    pbuf_percent = 50;
    fkey_percent = 40;
    verdict_percent = 40;
    id_delay_max = 20;
    for (int count = 0; count < 600; count++) begin
      builder = random_builder(1);
      builder.payload = $urandom_range(0, 16);
      send(builder.build());
    end
    drain("backpressure burst");
    clear_expectations();

    // ------------------------------------------------------------------
    // Quiesce at a frame boundary
    // ------------------------------------------------------------------
    pbuf_percent = 100;
    fkey_percent = 100;
    verdict_percent = 100;
    builder = new();
    builder.payload = 300;
    frame = builder.build();
    fork
      send(frame);
    join_none
    wait (mac_mid);
    @(posedge clk);
    cfg_ingress_open <= 1'b0;
    wait (!mac_mid);
    builder = new();
    frame   = builder.build();
    fork
      send(frame);
    join_none
    repeat (60) @(posedge clk);
    if (expect_count[EL_PRS_CNT_RX] != 1) fail("quiesce did not stop at the frame boundary");
    cfg_ingress_open <= 1'b1;
    wait (!mac_mid && s_axis_tvalid == 1'b0);
    drain("quiesce");
    clear_expectations();

    // ------------------------------------------------------------------
    // Reset in mid-traffic
    // ------------------------------------------------------------------
    gap_percent = 10;
    pbuf_percent = 70;
    fkey_percent = 70;
    verdict_percent = 70;
    fork
      begin
        repeat (60) send(random_builder(1).build());
      end
      begin
        repeat (300) @(posedge clk);
        rst_n <= 1'b0;
        cfg_ingress_open <= 1'b0;
        @(posedge clk);
        clear_expectations();
        discard_pending = 1'b1;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        repeat (30) @(posedge clk);
        cfg_ingress_open <= 1'b1;
      end
    join
    drain("reset in traffic");
    if (seen_count[EL_PRS_CNT_DISCARD] != 1) fail("RESET_DISCARD after mid-traffic reset");

    if (errors == 0) $display("PASS tb_el_prs");
    else begin
      $display("FAIL tb_el_prs: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
