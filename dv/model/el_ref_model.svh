// ============================================================================
// el_ref_model.svh : transaction-level reference model of the block
// ============================================================================

class el_ref_model;
  // counter index: register offset 0x100 + 8 * index
  localparam int RX_FRAMES       = 0;
  localparam int RX_BYTES        = 1;
  localparam int TX_FRAMES       = 2;
  localparam int TX_BYTES        = 3;
  localparam int DROP_MAC_ERR    = 4;
  localparam int DROP_CSUM       = 5;
  localparam int DROP_MALFORMED  = 6;
  localparam int RESET_DISCARD   = 7;
  localparam int UNINSPECTED     = 8;
  localparam int FLOW_INSERT     = 12;
  localparam int FLOW_KICKOUT    = 13;
  localparam int TABLE_FULL      = 14;
  localparam int FLOW_DELETE     = 15;
  localparam int FLOW_AGED       = 16;
  localparam int RETRANS         = 17;
  localparam int OUT_OF_WINDOW   = 18;
  localparam int UNTRACKED       = 19;
  localparam int HELD            = 20;
  localparam int HOLD_REFUSED    = 21;
  localparam int HOLD_TIMEOUT    = 22;
  localparam int EVASION         = 23;
  localparam int MATCHES         = 24;
  localparam int DROP_RULE       = 25;
  localparam int DROP_BLOCKED    = 26;
  localparam int AXI_ERRORS      = 28;
  localparam int SCAN_BYTES      = 29;
  localparam int RELEASED        = 30;
  localparam int DROP_TABLE_FULL = 31;
  localparam int COUNTERS        = 32;
  localparam int HELD_LIMIT      = 8;
  localparam int REPORT_LIMIT    = 4;

  // policies
  bit    [31:0] hold_window;
  int           untracked_policy;
  bit           evasion_forward;
  bit           parse_error_forward;
  bit           table_full_drop;
  bit           hold_drop;

  // table state the test arranged: new flows are refused while refuse_new is set
  bit           refuse_new;
  bit    [31:0] hash_seed_low;
  bit    [31:0] hash_seed_high;
  int           flows_log2;
  // the next released held segment is lost to a reassembly read error
  bit           lose_next_release;
  // the next hold is lost to a failed block write and never listed
  bit           lose_next_hold;
  // Segment list records after four failed writes (interface specification, 10.3):
  // the next list write of an armed flow fails every attempt, and the record of a
  // kept flow is treated as unreadable until a hold of the flow writes it afresh.
  bit           list_armed   [string];
  bit           list_kept    [string];

  el_rule_set   rules;
  el_flow       flows        [string];
  bit           ended        [string];
  el_flow_queue expected     [string];
  el_frame      unordered    [$];
  el_event      events       [$];
  string        match_log    [$];
  longint       counter      [COUNTERS];
  longint       dropped;
  // Payload bytes of frames dropped on a blocked flow, once per DFA. The block may
  // have scanned them before the verdict reached it (interface specification,
  // section 12: later queued frames are dropped), so SCAN_BYTES may exceed the
  // model's count by up to this amount.
  longint       blocked_scan_slack;
  // Future segments dropped on a flow blocked in the same phase. Flow tracking may
  // have held such a segment while the verdict was on its way and released it
  // later, so HELD and RELEASED may exceed the model's counts by up to this amount.
  longint       blocked_hold_slack;
  // Frames dropped on a flow blocked in the same phase. Flow tracking may have
  // found a conflict in them before the verdict reached it, and then writes
  // their EVASION record all the same (interface specification, 11).
  longint       blocked_event_slack;
  // Conflicting segments held under EVASION_FWD and then freed without a
  // release, so that a test can show that it reached the case.
  longint       kept_freed;
  // Conflicting segments held under EVASION_FWD and released behind a block.
  longint       kept_blocked;
  // Trace phase of the frame in process. A drop verdict is taken to be known to
  // flow tracking from the next phase on, because a test that sends a retransmission
  // behind a pending verdict waits for the verdicts before its next phase.
  int           phase;


  function new(el_rule_set rule_set);
    rules               = rule_set;
    hold_window         = 32'h0010_0000;
    untracked_policy    = 0;
    evasion_forward     = 0;
    parse_error_forward = 0;
    table_full_drop     = 0;
    hold_drop           = 0;
    refuse_new          = 0;
    hash_seed_low       = 32'h9E37_79B9;
    hash_seed_high      = 32'h7F4A_7C15;
    flows_log2          = 16;
    lose_next_release   = 0;
    lose_next_hold      = 0;
    dropped             = 0;
    blocked_scan_slack  = 0;
    blocked_hold_slack  = 0;
    blocked_event_slack = 0;
    kept_freed          = 0;
    kept_blocked        = 0;
    phase               = 0;
    foreach (counter[index]) counter[index] = 0;
  endfunction

  // ==========================================================================
  // Serial arithmetic
  // ==========================================================================

  local function int distance(bit [31:0] later, bit [31:0] earlier);
    return int'(later - earlier);
  endfunction

  // ==========================================================================
  // Output
  // ==========================================================================

  local function void forward_ordered(string key, el_frame frame);
    if (!expected.exists(key)) expected[key] = new();
    expected[key].frames.push_back(frame);
    counter[TX_FRAMES]++;
    counter[TX_BYTES] += longint'(frame.length());
  endfunction

  local function void forward_free(el_frame frame);
    unordered.push_back(frame);
    counter[TX_FRAMES]++;
    counter[TX_BYTES] += longint'(frame.length());
  endfunction

  local function void drop(int reason);
    counter[reason]++;
    dropped++;
  endfunction

  // A held segment freed without a release is counted by no drop counter.
  local function void free_held(el_held entry);
    dropped++;
    if (entry.conflict) kept_freed++;
  endfunction

  local function void free_flow_held(el_flow flow);
    foreach (flow.held[index]) free_held(flow.held[index]);
  endfunction

  // ==========================================================================
  // Scanning
  // ==========================================================================

  // Scans count payload bytes from index; offset is the stream offset of the first.
  local function void scan(el_direction side, el_packet packet, int index, int count,
                           bit [31:0] offset, el_scan_result result);
    int accepted[$];
    foreach (rules.dfas[dfa]) begin
      for (int position = 0; position < count; position++) begin
        side.state[dfa] = rules.dfas[dfa].step(side.state[dfa], packet.payload(index + position));
        rules.dfas[dfa].accepts(side.state[dfa], accepted);
        foreach (accepted[entry])
          result.add(offset + 32'(position), dfa, accepted[entry],
                     rules.severity(accepted[entry]));
      end
    end
    counter[SCAN_BYTES] += longint'(count) * longint'(rules.dfas.size());
  endfunction

  // Writes the frame's reports and returns its verdict: 0 forward, 1 drop, 2 block.
  local function int finish_frame(el_flow flow, el_packet packet, bit direction,
                                  el_scan_result result);
    el_event record;
    int      reports;
    result.sort();
    counter[MATCHES] += longint'(result.offset.size());
    foreach (result.offset[index])
      match_log.push_back($sformatf("%s %0d %0d %0d", flow.key, direction, result.rule[index],
                                    result.offset[index]));
    reports = result.offset.size() < REPORT_LIMIT ? result.offset.size() : REPORT_LIMIT;
    for (int index = 0; index < reports; index++) begin
      record           = new();
      record.kind      = el_event::MATCH;
      record.direction = direction;
      record.overflow  = (index == REPORT_LIMIT - 1) && result.offset.size() > REPORT_LIMIT;
      record.dropped   = result.severity > 0;
      record.rule      = result.rule[index];
      record.offset    = result.offset[index];
      record.aux       = 32'(result.dfa[index]);
      record.port      = packet.frame.port;
      record.key       = flow.key;
      events.push_back(record);
    end
    return result.severity;
  endfunction

  // Applies a verdict to a tracked frame.
  local function void apply(el_flow flow, el_packet packet, bit direction, int verdict,
                            bit [31:0] first_seq);
    el_direction side = flow.side[direction];
    if (verdict == 0) begin
      forward_ordered(flow.key, packet.frame);
      return;
    end
    drop(DROP_RULE);
    mark_drop(side, first_seq, 1);
    if (verdict == 2 && !flow.blocked) begin
      flow.blocked     = 1;
      flow.block_phase = phase;
    end
  endfunction

  // ==========================================================================
  // Frames
  // ==========================================================================

  // Refused by a full table: each frame is looked up again and refused again
  // (interface specification, section 8.3).
  local function void refuse(el_packet packet);
    el_event         record = new();
    bit       [22:0] first_bucket;
    bit       [22:0] second_bucket;
    bit       [47:0] fingerprint;
    el_flow_hash::buckets(packet.key_bits(), hash_seed_low, hash_seed_high, flows_log2,
                          first_bucket, second_bucket, fingerprint);
    counter[TABLE_FULL]++;
    record.kind = el_event::TABLE_FULL;
    record.aux  = 32'(first_bucket);
    record.port = packet.frame.port;
    record.key  = packet.key;
    events.push_back(record);
    if (table_full_drop) drop(DROP_TABLE_FULL);
    else forward_free(packet.frame);
  endfunction

  // A frame whose flow-table read failed: accepted, then dropped without a verdict.
  function void lose(el_frame frame);
    counter[RX_FRAMES]++;
    counter[RX_BYTES] += longint'(frame.length());
    dropped++;
  endfunction

  function void axi_error(int client);
    el_event record = new();
    record.kind = el_event::AXI_ERROR;
    record.aux  = 32'(client);
    events.push_back(record);
    counter[AXI_ERRORS]++;
  endfunction

  // The next list record write of the frame's flow fails on every attempt. Fewer
  // failures are written again and change nothing.
  function void fail_list_writes(el_frame frame, int attempts);
    el_packet packet = new();
    if (attempts < 4) return;
    packet.parse(frame);
    list_armed[packet.key] = 1;
  endfunction

  // A write-back whose four context writes failed clears the flow's entry: the
  // flow loses its state, its held frames are freed without a count, and its
  // next frame meets POLICY.UNTRACKED as a frame of an unknown flow
  // (interface specification, section 10.3).
  function void fail_write_back(string key);
    if (!flows.exists(key)) return;
    free_flow_held(flows[key]);
    flows.delete(key);
    ended.delete(key);
    list_armed.delete(key);
    list_kept.delete(key);
  endfunction

  function void process(el_frame frame);
    `EL_COVER(frame_begin(this, frame))
    process_frame(frame);
    `EL_COVER(frame_end(this))
  endfunction

  local function void process_frame(el_frame frame);
    el_packet packet = new();
    el_flow   flow;
    counter[RX_FRAMES]++;
    counter[RX_BYTES] += longint'(frame.length());
    phase = frame.phase;
    packet.parse(frame);
    case (packet.kind)
      el_packet::ERROR_MAC, el_packet::ERROR_CSUM, el_packet::ERROR_MALFORMED: begin
        el_frame forwarded = frame.copy();
        // the packet buffer keeps 2,048 bytes, so a longer frame is dropped under either policy
        if (parse_error_forward && !(packet.kind == el_packet::ERROR_MALFORMED && frame.length() > 2048)) begin
          counter[packet.kind == el_packet::ERROR_MAC ? DROP_MAC_ERR :
                  packet.kind == el_packet::ERROR_CSUM ? DROP_CSUM : DROP_MALFORMED]++;
          counter[UNINSPECTED]++;
          // m_axis_tuser bit 4 is always zero
          forwarded.error = 0;
          forward_free(forwarded);
        end else begin
          drop(packet.kind == el_packet::ERROR_MAC ? DROP_MAC_ERR :
               packet.kind == el_packet::ERROR_CSUM ? DROP_CSUM : DROP_MALFORMED);
        end
        return;
      end
      el_packet::UNINSPECTED: begin
        counter[UNINSPECTED]++;
        forward_free(frame);
        return;
      end
      default: ;
    endcase

    // A frame without payload after its flow ended meets the closing flow or the
    // untracked policy, and is forwarded either way (interface specification, 8.4).
    if (!flows.exists(packet.key) && ended.exists(packet.key) && packet.kind == el_packet::TRACKED_TCP &&
        (packet.flags & el_packet::SYN) == 0 && packet.payload_length == 0) begin
      forward_ordered(packet.key, frame);
      return;
    end

    // flow lookup and creation
    if (!flows.exists(packet.key)) begin
      if (packet.kind == el_packet::TRACKED_TCP && (packet.flags & el_packet::SYN) == 0) begin
        counter[UNTRACKED]++;
        if (untracked_policy == 1) begin
          counter[UNINSPECTED]++;
          forward_free(frame);
          return;
        end
        if (untracked_policy == 2) begin
          dropped++;
          return;
        end
      end
      if (refuse_new) begin
        refuse(packet);
        return;
      end
      flow = new(packet.key, packet.kind == el_packet::TRACKED_UDP);
      flows[packet.key] = flow;
      counter[FLOW_INSERT]++;
    end
    flow = flows[packet.key];

    if (packet.kind == el_packet::TRACKED_UDP) process_udp(flow, packet);
    else process_tcp(flow, packet);
  endfunction

  local function void process_udp(el_flow flow, el_packet packet);
    el_direction   side = flow.side[packet.direction];
    el_scan_result result;
    if (flow.blocked) begin
      drop(DROP_BLOCKED);
      blocked_scan_slack += longint'(packet.payload_length) * longint'(rules.dfas.size());
      return;
    end
    if (packet.payload_length == 0) begin
      forward_ordered(flow.key, packet.frame);
      return;
    end
    result = new();
    foreach (side.state[index]) side.state[index] = 0;
    scan(side, packet, 0, packet.payload_length, 0, result);
    apply(flow, packet, packet.direction, finish_frame(flow, packet, packet.direction, result), 0);
  endfunction

  local function void end_flow(el_flow flow, el_packet packet);
    el_event record = new();
    `EL_COVER(flow_end(flow, packet))
    record.kind      = el_event::FLOW_END;
    record.direction = packet.direction;
    record.port      = packet.frame.port;
    record.key  = flow.key;
    events.push_back(record);
    counter[FLOW_DELETE]++;
    free_flow_held(flow);
    flows.delete(flow.key);
    ended[flow.key] = 1;
    list_armed.delete(flow.key);
    list_kept.delete(flow.key);
  endfunction

  local function void process_tcp(el_flow flow, el_packet packet);
    bit          direction = packet.direction;
    el_direction side      = flow.side[direction];
    el_direction other     = flow.side[!direction];
    bit   [31:0] start;
    bit   [31:0] span;
    int          offset_distance;
    bit          behind_block;
    bit          stray_syn;
    bit   [31:0] arrival_next;

    // connection start
    behind_block = 0;
    stray_syn    = 0;
    if ((packet.flags & el_packet::SYN) != 0) begin
      // A SYN-ACK with a new ISN once both directions are known starts nothing
      // (interface specification, 8.4).
      stray_syn = side.known && packet.seq + 32'd1 != side.base &&
                  (packet.flags & el_packet::ACK) != 0 && other.known;
      if (side.known && packet.seq + 32'd1 != side.base &&
          ((packet.flags & el_packet::ACK) == 0 || other.known == 0)) begin
        behind_block = flow.blocked;
        free_flow_held(flow);
        // the FREE of the old connection's segments is a list write
        if (flow.held.size() > 0 && list_armed.exists(flow.key)) begin
          list_armed.delete(flow.key);
          list_kept[flow.key] = 1;
        end
        flow.restart();
        side  = flow.side[direction];
        other = flow.side[!direction];
      end
      if (!side.known) begin
        side.known = 1;
        side.next  = packet.seq + 32'd1;
        side.base  = packet.seq + 32'd1;
      end
    end else if (!side.known) begin
      side.known = 1;
      side.next  = packet.seq;
      side.base  = packet.seq;
    end

    if (flow.blocked) begin
      drop(DROP_BLOCKED);
      blocked_scan_slack += longint'(packet.payload_length) * longint'(rules.dfas.size());
      if (flow.block_phase == phase && packet.payload_length != 0 &&
          distance(packet.payload_seq(), side.next) > 0)
        blocked_hold_slack++;
      if (flow.block_phase == phase && packet.payload_length != 0) blocked_event_slack++;
      track_teardown(flow, packet);
      return;
    end

    // A SYN behind a block is dropped with the old connection, but the new
    // connection it started is not blocked (interface specification, 7.2).
    // Its payload has no match reports and is marked dropped in the new
    // connection, so N passes it and a retransmission of it is dropped. The
    // block may have scanned it when the verdict was still on its way.
    if (behind_block) begin
      drop(DROP_BLOCKED);
      if (packet.payload_length != 0) begin
        mark_drop(side, packet.payload_seq());
        side.next = packet.payload_end();
        blocked_scan_slack += longint'(packet.payload_length) * longint'(rules.dfas.size());
      end
      return;
    end

    // a stray SYN-ACK carries no stream bytes (interface specification, 8.4)
    if (stray_syn) begin
      if (packet.payload_length == 0 && (packet.flags & el_packet::FIN) == 0) begin
        forward_ordered(flow.key, packet.frame);
      end else begin
        drop(OUT_OF_WINDOW);
      end
      return;
    end

    start  = packet.payload_seq();
    span   = packet.payload_end() + 32'(packet.fin_place());

    // a RST beyond the window never reaches the host (interface specification, 8.4)
    if ((packet.flags & el_packet::RST) != 0 && packet.payload_length == 0 &&
        distance(packet.seq, side.next) > 0 && 32'(distance(packet.seq, side.next)) > hold_window) begin
      drop(OUT_OF_WINDOW);
      return;
    end

    offset_distance = distance(start, side.next);

    // nothing new to scan
    if (packet.payload_length == 0 && !packet.fin_place()) begin
      forward_ordered(flow.key, packet.frame);
      track_teardown(flow, packet);
      return;
    end

    // A FIN takes one sequence number after the payload. A copy behind a pending drop
    // verdict of its direction is dropped even when all its bytes lie before the
    // dropped ones (interface specification, 8.4).
    if (distance(span, side.next) <= 0) begin
      if ((side.drop_valid && distance(span, side.drop_mark) > 0) || verdict_pending(side))
        drop(RETRANS);
      else begin
        counter[RETRANS]++;
        forward_ordered(flow.key, packet.frame);
      end
      track_teardown(flow, packet);
      return;
    end

    // a FIN without payload ahead of N is held (interface specification, 8.5)
    if (offset_distance > 0) begin
      if (32'(offset_distance) > hold_window) begin
        drop(OUT_OF_WINDOW);
        return;
      end
      hold(flow, packet, direction, start, span);
      return;
    end
    if (offset_distance < 0 && side.drop_valid && distance(span, side.drop_mark) > 0) begin
      drop(RETRANS);
      return;
    end
    // a RST is judged against N before its own bytes moved it (interface specification, 8.4)
    arrival_next = side.next;
    if (!in_order(flow, packet, direction, start, span)) return;
    track_teardown(flow, packet, 1, arrival_next);
  endfunction

  local function void track_teardown(el_flow flow, el_packet packet, bit use_arrival = 0,
                                     bit [31:0] arrival_next = 0);
    el_direction side = flow.side[packet.direction];
    bit   [31:0] next = use_arrival ? arrival_next : side.next;
    if (!flows.exists(flow.key)) return;
    if ((packet.flags & el_packet::RST) != 0 && side.known &&
        distance(packet.seq, next) >= 0 &&
        32'(distance(packet.seq, next)) <= hold_window) begin
      end_flow(flow, packet);
      return;
    end
    if ((packet.flags & el_packet::FIN) != 0) side.fin = 1;
    if (flow.side[0].fin && flow.side[1].fin) end_flow(flow, packet);
  endfunction

  // ==========================================================================
  // Reassembly
  // ==========================================================================

  // Compares payload bytes of a packet from start on with held payload bytes; returns 1
  // on a difference. A held FIN has no byte to compare.
  local function bit conflicts(el_flow flow, el_packet packet, bit direction, bit [31:0] start);
    bit [31:0] low;
    bit [31:0] high;
    foreach (flow.held[index]) begin
      el_held entry = flow.held[index];
      if (entry.direction != direction) continue;
      low  = distance(entry.start, start) > 0 ? entry.start : start;
      high = distance(entry.packet.payload_end(), packet.payload_end()) < 0 ?
             entry.packet.payload_end() : packet.payload_end();
      for (bit [31:0] position = low; distance(position, high) < 0; position++) begin
        if (packet.payload(int'(position - packet.payload_seq())) !=
            entry.packet.payload(int'(position - entry.packet.payload_seq())))
          return 1;
      end
    end
    return 0;
  endfunction

  // True when the packet carries a data byte at or beyond a FIN the direction holds.
  local function bit crosses_held_fin(el_flow flow, el_packet packet, bit direction);
    if (packet.payload_length == 0) return 0;
    foreach (flow.held[index]) begin
      el_held entry = flow.held[index];
      if (entry.direction == direction && entry.packet.fin_place() &&
          distance(packet.payload_end(), entry.packet.payload_end()) > 0)
        return 1;
    end
    return 0;
  endfunction

  // Writes the EVASION record of a conflict and counts EVASION. A conflicting
  // segment held under EVASION_FWD is counted here as well, whatever later
  // happens to it (interface specification, 8.5 and 11).
  local function void evasion(el_flow flow, el_packet packet, bit direction, bit [31:0] start,
                              bit forced = 0);
    el_event record = new();
    flow.evasion     = 1;
    counter[EVASION]++;
    record.kind      = el_event::EVASION;
    record.direction = direction;
    record.offset    = start;
    record.port      = packet.frame.port;
    record.key       = flow.key;
    record.dropped   = forced || !evasion_forward;
    events.push_back(record);
  endfunction

  // Keeps the earliest dropped byte of a direction (interface specification, 8.4).
  // A verdict drop is the drop of a scanned frame. Flow tracking learns of it only
  // with its drop record, and it decides every other drop itself.
  local function void mark_drop(el_direction side, bit [31:0] first, bit verdict = 0);
    if (!side.drop_valid || distance(first, side.drop_mark) < 0) begin
      side.drop_valid = 1;
      side.drop_mark  = first;
    end
    if (!verdict) begin
      side.tracking_drop = 1;
    end else if (!side.verdict_drop) begin
      side.verdict_drop  = 1;
      side.verdict_phase = phase;
    end
  endfunction

  // A scanned frame of the direction was dropped ahead of the frame in process, and
  // no drop of the direction is known to flow tracking yet.
  local function bit verdict_pending(el_direction side);
    return side.verdict_drop && !side.tracking_drop && side.verdict_phase == phase;
  endfunction

  // True when position is covered by a held segment of the direction.
  local function bit is_held(el_flow flow, bit direction, bit [31:0] position);
    foreach (flow.held[index])
      if (flow.held[index].direction == direction &&
          distance(position, flow.held[index].start) >= 0 &&
          distance(position, flow.held[index].finish) < 0)
        return 1;
    return 0;
  endfunction

  // True when [start, span) covers a byte held in the direction.
  local function bit overlaps_held(el_flow flow, bit direction, bit [31:0] start, bit [31:0] span);
    foreach (flow.held[index])
      if (flow.held[index].direction == direction &&
          distance(flow.held[index].start, span) < 0 &&
          distance(flow.held[index].finish, start) > 0)
        return 1;
    return 0;
  endfunction

  // The held range of a segment runs to span, one past its FIN when it carries one.
  local function void hold(el_flow flow, el_packet packet, bit direction, bit [31:0] start,
                           bit [31:0] span);
    el_held    entry;
    bit [31:0] position;
    int        place;
    bit        conflict;
    // A kept list record cannot be read, so the hold drops its frame, unless the flow
    // holds nothing and the hold writes the record afresh (interface specification, 10.3).
    if (list_kept.exists(flow.key)) begin
      if (flow.held.size() > 0) begin
        dropped++;
        return;
      end
      list_kept.delete(flow.key);
    end
    // data over a held FIN is dropped under either EVASION_FWD (interface specification, 8.5)
    if (crosses_held_fin(flow, packet, direction)) begin
      evasion(flow, packet, direction, start, 1);
      mark_drop(flow.side[direction], start);
      dropped++;
      return;
    end
    conflict = conflicts(flow, packet, direction, start);
    if (conflict) begin
      evasion(flow, packet, direction, start);
      if (!evasion_forward) begin
        mark_drop(flow.side[direction], start);
        dropped++;
        return;
      end
    end
    if (flow.held.size() >= HELD_LIMIT || packet.frame.length() > 2016) begin
      drop(HOLD_REFUSED);
      return;
    end
    entry           = new();
    entry.packet    = packet;
    entry.start     = start;
    entry.finish    = span;
    entry.direction = direction;
    position        = start;
    while (distance(position, span) < 0) begin
      if (is_held(flow, direction, position)) position++;
      else begin
        entry.kept_start.push_back(position);
        while (distance(position, span) < 0 && !is_held(flow, direction, position)) position++;
        entry.kept_finish.push_back(position);
      end
    end
    // A segment whose bytes and FIN are all held already is refused. A conflicting one
    // is held under EVASION_FWD all the same, because the conflict rule comes first.
    if (entry.kept_start.size() == 0 && !conflict) begin
      drop(HOLD_REFUSED);
      return;
    end
    // A conflicting segment that reaches past a later held segment is refused like a
    // ninth one (interface specification, 8.5).
    if (conflict && reaches_past_held(flow, direction, start, span)) begin
      drop(HOLD_REFUSED);
      return;
    end
    // A failed block write drops the frame before it is listed, without a drop counter,
    // and its bytes stay a gap (interface specification, section 10.3).
    if (lose_next_hold) begin
      lose_next_hold = 0;
      dropped++;
      return;
    end
    if (list_armed.exists(flow.key)) begin
      list_armed.delete(flow.key);
      list_kept[flow.key] = 1;
      dropped++;
      return;
    end
    entry.conflict = conflict;
    place = 0;
    while (place < flow.held.size() && distance(flow.held[place].start, start) <= 0) place++;
    flow.held.insert(place, entry);
    counter[HELD]++;
  endfunction

  // A held segment of the direction that starts after the first byte of [start, span)
  // and ends before its last byte.
  local function bit reaches_past_held(el_flow flow, bit direction, bit [31:0] start,
                                       bit [31:0] span);
    bit [31:0] first;
    bit [31:0] last;
    foreach (flow.held[index]) begin
      if (flow.held[index].direction != direction) continue;
      first = flow.held[index].kept_start.size() != 0 ? flow.held[index].kept_start[0] :
          flow.held[index].start;
      last = flow.held[index].kept_finish.size() != 0 ? flow.held[index].kept_finish[$] :
          flow.held[index].finish;
      if (distance(first, start) > 0 && distance(last, span) < 0) return 1;
    end
    return 0;
  endfunction

  // Scans an in-order range of a frame; held segments reached on the way are released and
  // scanned in stream order, and leave after the frame that filled their gap. Returns 0
  // when the frame is dropped for a conflict with held bytes.
  local function bit in_order(el_flow flow, el_packet packet, bit direction, bit [31:0] start,
                              bit [31:0] span);
    el_direction   side   = flow.side[direction];
    el_scan_result result = new();
    el_held        released[$];
    el_scan_result released_result[$];
    bit     [31:0] position;
    bit     [31:0] first;
    bit     [31:0] last;
    int            verdict;

    if (crosses_held_fin(flow, packet, direction)) begin
      evasion(flow, packet, direction, start, 1);
      mark_drop(side, start);
      dropped++;
      return 0;
    end
    // the compare of a kept list record fails and drops the frame (interface specification, 10.3)
    if (list_kept.exists(flow.key) && overlaps_held(flow, direction, side.next, span)) begin
      dropped++;
      return 0;
    end
    if (conflicts(flow, packet, direction, side.next)) begin
      evasion(flow, packet, direction, start);
      if (!evasion_forward) begin
        mark_drop(side, start);
        dropped++;
        return 0;
      end
    end

    position = side.next;
    while (distance(position, span) < 0) begin
      if (is_held(flow, direction, position)) begin
        side.next = position;
        release_held(flow, direction, released, released_result);
        position = side.next;
        continue;
      end
      first = position;
      while (distance(position, span) < 0 && !is_held(flow, direction, position)) position++;
      last = distance(position, packet.payload_end()) < 0 ? position : packet.payload_end();
      if (distance(last, first) > 0)
        scan(side, packet, int'(first - packet.payload_seq()), int'(last - first),
             first - side.base, result);
      side.next = position;
    end
    release_held(flow, direction, released, released_result);

    verdict = finish_frame(flow, packet, direction, result);
    apply(flow, packet, direction, verdict, packet.payload_seq());
    send_released(flow, direction, released, released_result);
    return 1;
  endfunction

  // Released segments leave in stream order after the frame or timeout that released them.
  local function void send_released(el_flow flow, bit direction, ref el_held released[$],
                                    ref el_scan_result released_result[$]);
    int verdict;
    foreach (released[index]) begin
      if (released[index].lost) begin
        dropped++;
        continue;
      end
      counter[RELEASED]++;
      verdict = finish_frame(flow, released[index].packet, direction, released_result[index]);
      if (flow.blocked && verdict == 0) begin
        drop(DROP_BLOCKED);
        if (released[index].conflict) kept_blocked++;
      end else apply(flow, released[index].packet, direction, verdict, released[index].start);
      track_teardown(flow, released[index].packet);
      // segments released behind the FIN that ended the flow are freed with it
      if (!flows.exists(flow.key)) begin
        dropped += longint'(released.size()) - longint'(index) - 1;
        break;
      end
    end
  endfunction

  // ==========================================================================
  // Timers
  // ==========================================================================

  // Applies the hold policy to every direction that holds segments; returns the
  // number of timeouts applied (interface specification, section 8.7).
  function int hold_timeout_all();
    string keys[$];
    int    applied = 0;
    foreach (flows[key]) keys.push_back(key);
    foreach (keys[index])
      if (flows.exists(keys[index])) applied += hold_timeout(keys[index]);
    return applied;
  endfunction

  function bit holds(string key);
    return flows.exists(key) && flows[key].held.size() > 0;
  endfunction

  // Finds the lowest held sequence number of a direction; returns 0 when none is held.
  local function bit lowest_held(el_flow flow, bit direction, output bit [31:0] lowest);
    bit found = 0;
    lowest = 0;
    foreach (flow.held[index])
      if (flow.held[index].direction == direction &&
          (!found || distance(flow.held[index].start, lowest) < 0)) begin
        lowest = flow.held[index].start;
        found  = 1;
      end
    return found;
  endfunction

  // A timeout applies to every segment the direction holds: the skip policy releases
  // them all and restarts the DFA states at each gap it skips, the drop policy drops
  // them all. One HOLD_TIMEOUT is counted and written per direction.
  function int hold_timeout(string key);
    el_flow        flow;
    el_direction   side;
    el_held        released[$];
    el_scan_result released_result[$];
    el_event       record;
    bit     [31:0] lowest;
    int            applied = 0;
    if (!flows.exists(key)) return 0;
    flow = flows[key];
    for (int direction = 0; direction < 2; direction++) begin
      if (!flows.exists(key)) break;
      side = flow.side[direction];
      if (!lowest_held(flow, 1'(direction), lowest)) continue;
      if (list_armed.exists(key) || list_kept.exists(key))
        el_report::error("model: a hold timeout after failed list writes is not modelled");
      applied++;
      counter[HOLD_TIMEOUT]++;
      `EL_COVER(hold_timeout(flow, direction, hold_drop))
      // The specification names the event for the skip policy only; the drop policy is
      // taken to write it as well, with the dropped flag set.
      record           = new();
      record.kind      = el_event::HOLD_TIMEOUT;
      record.direction = 1'(direction);
      record.offset    = side.next;
      record.dropped   = hold_drop;
      record.key       = key;
      events.push_back(record);
      if (hold_drop) begin
        for (int index = flow.held.size() - 1; index >= 0; index--)
          if (flow.held[index].direction == 1'(direction)) begin
            free_held(flow.held[index]);
            flow.held.delete(index);
          end
        mark_drop(side, lowest);
        continue;
      end
      mark_drop(side, side.next);
      released.delete();
      released_result.delete();
      while (lowest_held(flow, 1'(direction), lowest)) begin
        if (distance(lowest, side.next) > 0) begin
          side.next = lowest;
          foreach (side.state[index]) side.state[index] = 0;
        end
        release_held(flow, 1'(direction), released, released_result);
      end
      send_released(flow, 1'(direction), released, released_result);
    end
    return applied;
  endfunction

  // Ages out every flow; returns the number deleted.
  function int age_all();
    string keys[$];
    foreach (flows[key]) keys.push_back(key);
    foreach (keys[index]) begin
      free_flow_held(flows[keys[index]]);
      flows.delete(keys[index]);
      list_armed.delete(keys[index]);
      list_kept.delete(keys[index]);
      counter[FLOW_AGED]++;
    end
    return keys.size();
  endfunction

  // First held segment of a direction that starts at or before the expected number;
  // -1 when there is none.
  local function int releasable(el_flow flow, bit direction);
    foreach (flow.held[index])
      if (flow.held[index].direction == direction &&
          distance(flow.held[index].start, flow.side[direction].next) <= 0)
        return index;
    return -1;
  endfunction

  // Releases held segments that start at or before the expected number and scans their
  // kept bytes in stream order. The lowest kept range is scanned one at a time and N
  // moves past it before the next is chosen, because a kept segment can start with a
  // held one and still reach past a later held segment that is released only then.
  // The released segments leave in the order of their first kept byte.
  local function void release_held(el_flow flow, bit direction, ref el_held released[$],
                                   ref el_scan_result released_result[$]);
    el_direction   side  = flow.side[direction];
    bit     [31:0] entry_next = side.next;
    el_held        batch[$];
    el_scan_result batch_result[$];
    int            cursor[$];
    int            order[$];
    el_held        owner;
    el_scan_result fresh;
    int            index;
    int            chosen;
    int            range;
    int            place;
    bit     [31:0] low;
    bit     [31:0] last;

    // A release whose list write fails four times, or whose kept record cannot be read,
    // takes nothing, and the direction holds nothing afterwards (interface specification,
    // 10.3). Its segments are never scanned or sent.
    if (releasable(flow, direction) >= 0 &&
        (list_armed.exists(flow.key) || list_kept.exists(flow.key))) begin
      list_armed.delete(flow.key);
      list_kept[flow.key] = 1;
      for (int entry = flow.held.size() - 1; entry >= 0; entry--)
        if (flow.held[entry].direction == direction) begin
          free_held(flow.held[entry]);
          flow.held.delete(entry);
        end
      return;
    end

    forever begin
      // release what N has reached
      index = releasable(flow, direction);
      while (index >= 0) begin
        fresh = new();
        batch.push_back(flow.held[index]);
        batch_result.push_back(fresh);
        cursor.push_back(0);
        flow.held.delete(index);
        index = releasable(flow, direction);
      end

      // lowest kept range not yet scanned
      chosen = -1;
      foreach (batch[entry])
        if (cursor[entry] < batch[entry].kept_start.size() &&
            (chosen < 0 || distance(batch[entry].kept_start[cursor[entry]], low) < 0)) begin
          chosen = entry;
          low    = batch[entry].kept_start[cursor[entry]];
        end

      // every kept range scanned: N passes the released segments and their FINs
      if (chosen < 0) begin
        foreach (batch[entry])
          if (distance(batch[entry].finish, side.next) > 0) side.next = batch[entry].finish;
        if (releasable(flow, direction) < 0) break;
        continue;
      end

      owner = batch[chosen];
      range = cursor[chosen];
      cursor[chosen]++;
      if (lose_next_release && range == 0) begin
        owner.lost        = 1;
        lose_next_release = 0;
      end
      if (!owner.lost) begin
        // a held FIN takes the place after the payload and has no byte to scan
        last = distance(owner.kept_finish[range], owner.packet.payload_end()) < 0 ?
               owner.kept_finish[range] : owner.packet.payload_end();
        if (distance(last, owner.kept_start[range]) > 0)
          scan(side, owner.packet, int'(owner.kept_start[range] - owner.packet.payload_seq()),
               int'(last - owner.kept_start[range]), owner.kept_start[range] - side.base,
               batch_result[chosen]);
      end
      if (distance(owner.kept_finish[range], side.next) > 0) side.next = owner.kept_finish[range];
    end

    // sending order: first kept byte, or the start of a segment that keeps none
    foreach (batch[entry]) begin
      place = 0;
      while (place < order.size() &&
             distance(first_kept(batch[order[place]]), entry_next) <=
             distance(first_kept(batch[entry]), entry_next))
        place++;
      order.insert(place, entry);
    end
    foreach (order[position]) begin
      released.push_back(batch[order[position]]);
      released_result.push_back(batch_result[order[position]]);
    end
  endfunction

  local function bit [31:0] first_kept(el_held entry);
    return entry.kept_start.size() > 0 ? entry.kept_start[0] : entry.start;
  endfunction
endclass
