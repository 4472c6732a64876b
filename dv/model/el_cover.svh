// ============================================================================
// el_cover.svh : test plan covergroups on model and ring records
// ============================================================================

class el_cover;
  // overlap kinds of a TCP segment
  localparam int NEW         = 0;
  localparam int CONSISTENT  = 1;
  localparam int CONFLICTING = 2;
  localparam int RETRANS     = 3;
  localparam int PARTIAL     = 4;

  // what the model did with the segment
  localparam int SCANNED   = 0;
  localparam int HELD      = 1;
  localparam int REFUSED   = 2;
  localparam int DROPPED   = 3;
  localparam int FORWARDED = 4;
  localparam int OTHER     = 5;

  // POLICY.EVASION_FWD adds this to a segment code
  localparam int FORWARD_POLICY = 64;

  // network layers
  localparam int NON_IP       = 0;
  localparam int IPV4         = 1;
  localparam int IPV4_OPTIONS = 2;
  localparam int IPV6         = 3;
  localparam int IPV6_HEADERS = 4;

  // transport layers
  localparam int TCP             = 0;
  localparam int UDP             = 1;
  localparam int OTHER_TRANSPORT = 2;

  // flow endings
  localparam int END_FIN         = 0;
  localparam int END_RST         = 1;
  localparam int END_RST_HELD    = 2;
  localparam int END_SYN_RESTART = 3;

  // FIN segments
  localparam int FIN_IN_ORDER = 0;
  localparam int FIN_HELD     = 1;
  localparam int FIN_REFUSED  = 2;
  localparam int FIN_RELEASED = 3;
  localparam int FIN_RETRANS  = 4;
  localparam int FIN_CROSSED  = 5;

  // rule loads
  localparam int LOAD_IDLE            = 0;
  localparam int LOAD_RUNNING         = 1;
  localparam int LOAD_REPLACE_RUNNING = 3;

  // ring record types, as in section 10.1
  localparam int RECORD_MATCH        = 1;
  localparam int RECORD_EVASION      = 2;
  localparam int RECORD_HOLD_TIMEOUT = 3;
  localparam int RECORD_TABLE_FULL   = 4;
  localparam int RECORD_FLOW_END     = 5;
  localparam int RECORD_RULE_LOADED  = 6;
  localparam int RECORD_AXI_ERROR    = 7;

  // counters the model does not keep
  localparam int CACHE_HIT   = 9;
  localparam int CACHE_MISS  = 10;
  localparam int CACHE_EVICT = 11;

  static el_cover single;

  // state of the frame being processed
  el_packet packet;
  int       overlap;
  bit       existed;
  int       held_before;
  int       held_fins_before;
  bit       crosses_fin;
  longint   counter_before [el_ref_model::COUNTERS];
  longint   dropped_before;
  int       events_before;

  // ==========================================================================
  // Frames at ingress
  // ==========================================================================

  covergroup frame_group with function sample(int length, int tags, int network, int extensions,
                                              int transport, int kind);
    length_point: coverpoint length {
      bins minimum  = {[0 : 64]};
      bins short    = {[65 : 127]};
      bins middle   = {[128 : 511]};
      bins long     = {[512 : 1023]};
      bins full     = {[1024 : 1522]};
      bins jumbo    = {[1523 : 2048]};
      bins oversize = {[2049 : $]};
    }
    tags_point: coverpoint tags {
      bins none = {0};
      bins one  = {1};
      bins two  = {2};
    }
    version_point: coverpoint network {
      bins ipv4 = {IPV4, IPV4_OPTIONS};
      bins ipv6 = {IPV6, IPV6_HEADERS};
    }
    network_point: coverpoint network {
      bins non_ip       = {NON_IP};
      bins ipv4_options = {IPV4_OPTIONS};
      bins ipv6_headers = {IPV6_HEADERS};
    }
    extensions_point: coverpoint extensions {
      bins one       = {1};
      bins two_three = {[2 : 3]};
      bins four      = {4};
      bins five      = {[5 : $]};
    }
    transport_point: coverpoint transport {
      bins tcp   = {TCP};
      bins udp   = {UDP};
      bins other = {OTHER_TRANSPORT};
    }
    class_point: coverpoint kind {
      bins tracked_tcp     = {el_packet::TRACKED_TCP};
      bins tracked_udp     = {el_packet::TRACKED_UDP};
      bins uninspected     = {el_packet::UNINSPECTED};
      bins error_mac       = {el_packet::ERROR_MAC};
      bins error_csum      = {el_packet::ERROR_CSUM};
      bins error_malformed = {el_packet::ERROR_MALFORMED};
    }
    tags_version_cross: cross tags_point, version_point;
  endgroup

  // PSH, URG, ECE and CWR are masked off
  covergroup flags_group with function sample(int flags, int data_flags);
    flags_point: coverpoint flags {
      bins syn     = {8'h02};
      bins syn_ack = {8'h12};
      bins ack     = {8'h10};
      bins fin_ack = {8'h11};
      bins rst     = {8'h04};
      bins rst_ack = {8'h14};
    }
    data_point: coverpoint data_flags {
      bins ack     = {8'h10};
      bins fin_ack = {8'h11};
    }
  endgroup

  // ==========================================================================
  // TCP segments
  // ==========================================================================

  // One bin per combination the specification allows. A plain cross of kind,
  // outcome and policy would count the combinations section 7.2 rules out,
  // because Verilator ignores binsof.
  covergroup segment_group with function sample(int code);
    segment_point: coverpoint code {
      bins new_scanned                 = {NEW * 8 + SCANNED, FORWARD_POLICY + NEW * 8 + SCANNED};
      bins new_held                    = {NEW * 8 + HELD, FORWARD_POLICY + NEW * 8 + HELD};
      bins new_refused                 = {NEW * 8 + REFUSED, FORWARD_POLICY + NEW * 8 + REFUSED};
      bins consistent_scanned_drop     = {CONSISTENT * 8 + SCANNED};
      bins consistent_held_drop        = {CONSISTENT * 8 + HELD};
      bins consistent_refused_drop     = {CONSISTENT * 8 + REFUSED};
      bins consistent_scanned_forward  = {FORWARD_POLICY + CONSISTENT * 8 + SCANNED};
      bins consistent_held_forward     = {FORWARD_POLICY + CONSISTENT * 8 + HELD};
      bins consistent_refused_forward  = {FORWARD_POLICY + CONSISTENT * 8 + REFUSED};
      bins conflicting_dropped_drop    = {CONFLICTING * 8 + DROPPED};
      bins conflicting_scanned_forward = {FORWARD_POLICY + CONFLICTING * 8 + SCANNED};
      bins conflicting_held_forward    = {FORWARD_POLICY + CONFLICTING * 8 + HELD};
      bins conflicting_refused_forward = {FORWARD_POLICY + CONFLICTING * 8 + REFUSED};
      bins retrans_forwarded_drop      = {RETRANS * 8 + FORWARDED};
      bins retrans_forwarded_forward   = {FORWARD_POLICY + RETRANS * 8 + FORWARDED};
      bins retrans_dropped_drop        = {RETRANS * 8 + DROPPED};
      bins partial_scanned_drop        = {PARTIAL * 8 + SCANNED};
      bins partial_scanned_forward     = {FORWARD_POLICY + PARTIAL * 8 + SCANNED};
    }
  endgroup

  covergroup fin_group with function sample(int outcome);
    fin_point: coverpoint outcome {
      bins in_order        = {FIN_IN_ORDER};
      bins held            = {FIN_HELD};
      bins refused         = {FIN_REFUSED};
      bins released        = {FIN_RELEASED};
      bins retransmission  = {FIN_RETRANS};
      bins crossed_drop    = {FIN_CROSSED};
      bins crossed_forward = {FORWARD_POLICY + FIN_CROSSED};
    }
  endgroup

  covergroup stream_group with function sample(bit wrap, bit gap_filled, bit blocked, int match_count,
                                               int live_flows);
    wrap_point: coverpoint wrap {bins sequence_wrap = {1};}
    release_point: coverpoint gap_filled {bins gap_filled = {1};}
    block_point: coverpoint blocked {bins block_verdict = {1};}
    matches_point: coverpoint match_count {
      bins one      = {1};
      bins two      = {2};
      bins three    = {3};
      bins four     = {4};
      bins overflow = {[5 : $]};
    }
    flows_point: coverpoint live_flows {bins beyond_cache = {[2049 : $]};}
  endgroup

  // ==========================================================================
  // Timers and flow endings
  // ==========================================================================

  covergroup hold_timeout_group with function sample(bit drop, int held);
    policy_point: coverpoint drop {
      bins skip = {0};
      bins drop = {1};
    }
    held_point: coverpoint held {
      bins one     = {1};
      bins several = {[2 : 7]};
      bins eight   = {[8 : $]};
    }
    policy_held_cross: cross policy_point, held_point;
  endgroup

  covergroup race_group with function sample(bit timeout_first, bit drop, bit deadline);
    order_point: coverpoint timeout_first {
      bins filler_first  = {0};
      bins timeout_first = {1};
    }
    policy_point: coverpoint drop {
      bins skip = {0};
      bins drop = {1};
    }
    timing_point: coverpoint deadline {
      bins spread   = {0};
      bins deadline = {1};
    }
    race_cross: cross order_point, policy_point, timing_point;
  endgroup

  covergroup teardown_group with function sample(int cause);
    cause_point: coverpoint cause {
      bins fin              = {END_FIN};
      bins rst              = {END_RST};
      bins rst_with_held    = {END_RST_HELD};
      bins syn_restart_held = {END_SYN_RESTART};
    }
  endgroup

  // ==========================================================================
  // Counters at the end of a run
  // ==========================================================================

  covergroup counter_group with function sample(int hits, int misses, int evictions, int kickouts,
                                                int aged, int refused, bit refused_drop);
    hit_point: coverpoint hits {bins some = {[1 : $]};}
    miss_point: coverpoint misses {bins some = {[1 : $]};}
    evict_point: coverpoint evictions {bins some = {[1 : $]};}
    kickout_point: coverpoint kickouts {
      bins one_or_two    = {[1 : 2]};
      bins three_or_more = {[3 : $]};
    }
    aged_point: coverpoint aged {bins some = {[1 : $]};}
    table_full_point: coverpoint refused {bins some = {[1 : $]};}
    table_policy_point: coverpoint refused_drop {
      bins forward = {0};
      bins drop    = {1};
    }
    table_full_cross: cross table_full_point, table_policy_point;
  endgroup

  // ==========================================================================
  // Event ring records and rule generations
  // ==========================================================================

  covergroup record_group with function sample(int kind, int flagged, int client);
    kind_point: coverpoint kind {
      bins match        = {RECORD_MATCH};
      bins evasion      = {RECORD_EVASION};
      bins hold_timeout = {RECORD_HOLD_TIMEOUT};
      bins table_full   = {RECORD_TABLE_FULL};
      bins flow_end     = {RECORD_FLOW_END};
      bins rule_loaded  = {RECORD_RULE_LOADED};
      bins axi_error    = {RECORD_AXI_ERROR};
    }
    // A bin of a bare product stops Verilator 5.052 with an internal fault,
    // so those values carry + 0.
    flag_point: coverpoint flagged {
      bins match_overflow    = {RECORD_MATCH * 4 + 2, RECORD_MATCH * 4 + 3};
      bins match_dropped     = {RECORD_MATCH * 4 + 1};
      bins evasion_forwarded = {RECORD_EVASION * 4 + 0};
      bins evasion_dropped   = {RECORD_EVASION * 4 + 1};
      bins timeout_skip      = {RECORD_HOLD_TIMEOUT * 4 + 0};
      bins timeout_drop      = {RECORD_HOLD_TIMEOUT * 4 + 1};
    }
    // an error of the ring's own writes writes no record (section 10.3)
    client_point: coverpoint client {
      bins flow_table = {0};
      bins reassembly = {1};
      bins rule_dma   = {3};
    }
  endgroup

  covergroup generation_group with function sample(int dfas);
    dfas_point: coverpoint dfas {
      bins one   = {1};
      bins two   = {2};
      bins three = {3};
      bins four  = {4};
    }
  endgroup

  covergroup load_group with function sample(int mode);
    mode_point: coverpoint mode {
      bins normal_idle     = {LOAD_IDLE};
      bins normal_running  = {LOAD_RUNNING};
      bins replace_running = {LOAD_REPLACE_RUNNING};
    }
  endgroup

  function new();
    frame_group        = new();
    flags_group        = new();
    segment_group      = new();
    fin_group          = new();
    stream_group       = new();
    hold_timeout_group = new();
    race_group         = new();
    teardown_group     = new();
    counter_group      = new();
    record_group       = new();
    generation_group   = new();
    load_group         = new();
  endfunction

  static function el_cover get();
    if (single == null) single = new();
    return single;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  static function int distance(bit [31:0] later, bit [31:0] earlier);
    return int'(later - earlier);
  endfunction

  static function int clamp(longint value);
    return value > 64'sd2147483647 ? 32'sd2147483647 : int'(value);
  endfunction

  // Tags, network layer, extension headers and transport, read from the bytes
  // apart from the model's parser.
  static function void layers(el_frame frame, output int tags, output int network,
                              output int extensions, output int transport);
    int position  = 12;
    int length    = frame.length();
    int ethertype;
    int next;
    tags       = 0;
    network    = NON_IP;
    extensions = 0;
    transport  = OTHER_TRANSPORT;
    if (length < 14) return;
    ethertype = int'({frame.data[position], frame.data[position+1]});
    while ((ethertype == 32'h8100 || ethertype == 32'h88A8) && tags < 2 && position + 6 <= length) begin
      position += 4;
      ethertype = int'({frame.data[position], frame.data[position+1]});
      tags++;
    end
    position += 2;
    if (ethertype == 32'h0800 && position + 20 <= length) begin
      network = (frame.data[position] & 8'h0F) > 5 ? IPV4_OPTIONS : IPV4;
      next    = int'(frame.data[position+9]);
    end else if (ethertype == 32'h86DD && position + 40 <= length) begin
      next = int'(frame.data[position+6]);
      position += 40;
      // hop-by-hop, routing and destination options
      while ((next == 0 || next == 43 || next == 60) && position + 2 <= length) begin
        extensions++;
        next = int'(frame.data[position]);
        position += (int'(frame.data[position+1]) + 1) * 8;
      end
      network = extensions > 0 ? IPV6_HEADERS : IPV6;
    end else begin
      return;
    end
    transport = next == 6 ? TCP : next == 17 ? UDP : OTHER_TRANSPORT;
  endfunction

  static function int held_fins(el_flow flow);
    int count = 0;
    foreach (flow.held[index])
      if ((flow.held[index].packet.flags & el_packet::FIN) != 0) count++;
    return count;
  endfunction

  // A payload byte at or beyond a FIN held in the segment's direction
  static function bit crosses_held_fin(el_flow flow, el_packet segment);
    if (segment.payload_length == 0) return 0;
    foreach (flow.held[index]) begin
      el_held entry = flow.held[index];
      if (entry.direction == segment.direction && entry.packet.fin_place() &&
          distance(segment.payload_end(), entry.packet.payload_end()) > 0)
        return 1;
    end
    return 0;
  endfunction

  // Overlap of a TCP segment with the held bytes of its direction, or with
  // the bytes behind the expected sequence number.
  static function int overlap_of(el_flow flow, el_packet segment);
    el_direction side = flow.side[segment.direction];
    bit   [31:0] start = segment.payload_seq();
    bit   [31:0] span  = segment.payload_end() + 32'(segment.fin_place());
    bit   [31:0] low;
    bit   [31:0] high;
    int          kind  = NEW;
    if (!side.known) return NEW;
    foreach (flow.held[index]) begin
      el_held entry = flow.held[index];
      if (entry.direction != segment.direction) continue;
      low  = distance(entry.start, start) > 0 ? entry.start : start;
      high = distance(entry.packet.payload_end(), segment.payload_end()) < 0 ?
             entry.packet.payload_end() : segment.payload_end();
      for (bit [31:0] position = low; distance(position, high) < 0; position++) begin
        if (segment.payload(int'(position - segment.payload_seq())) !=
            entry.packet.payload(int'(position - entry.packet.payload_seq())))
          return CONFLICTING;
        kind = CONSISTENT;
      end
    end
    if (kind != NEW) return kind;
    if (distance(span, side.next) <= 0) return RETRANS;
    if (distance(start, side.next) < 0) return PARTIAL;
    return NEW;
  endfunction

  // ==========================================================================
  // Sampling from the model
  // ==========================================================================

  static function void frame_begin(el_ref_model model, el_frame frame);
    el_cover self = get();
    int      tags;
    int      network;
    int      extensions;
    int      transport;
    bit [7:0] flags;
    el_flow  flow;
    self.packet = new();
    self.packet.parse(frame);
    layers(frame, tags, network, extensions, transport);
    self.frame_group.sample(frame.length(), tags, network, extensions, transport,
                            int'(self.packet.kind));
    self.counter_before   = model.counter;
    self.dropped_before   = model.dropped;
    self.events_before    = model.events.size();
    self.overlap          = NEW;
    self.existed          = model.flows.exists(self.packet.key);
    self.held_before      = 0;
    self.held_fins_before = 0;
    self.crosses_fin      = 0;
    if (self.packet.kind != el_packet::TRACKED_TCP) return;
    flags = self.packet.flags & 8'h17;
    self.flags_group.sample(int'(flags), self.packet.payload_length > 0 ? int'(flags) : -1);
    if (!self.existed) return;
    flow                  = model.flows[self.packet.key];
    self.held_before      = flow.held.size();
    self.held_fins_before = held_fins(flow);
    self.crosses_fin      = crosses_held_fin(flow, self.packet);
    if (self.packet.payload_length > 0 || self.packet.fin_place())
      self.overlap = overlap_of(flow, self.packet);
  endfunction

  static function void frame_end(el_ref_model model);
    el_cover self = get();
    longint  delta     [el_ref_model::COUNTERS];
    int      outcome;
    int      held_after = 0;
    int      fins_after = 0;
    bit      released;
    bit      blocked;
    bit      is_fin;
    bit      restarted;
    if (self.packet == null) return;
    foreach (delta[index]) delta[index] = model.counter[index] - self.counter_before[index];
    released = delta[el_ref_model::RELEASED] > 0;
    blocked  = model.flows.exists(self.packet.key) && model.flows[self.packet.key].blocked;
    if (model.flows.exists(self.packet.key)) begin
      held_after = model.flows[self.packet.key].held.size();
      fins_after = held_fins(model.flows[self.packet.key]);
    end
    if (self.packet.kind == el_packet::TRACKED_TCP || self.packet.kind == el_packet::TRACKED_UDP)
      self.stream_group.sample(self.packet.kind == el_packet::TRACKED_TCP &&
                               self.packet.payload_length > 0 &&
                               self.packet.payload_end() < self.packet.payload_seq(),
                               released, blocked && delta[el_ref_model::DROP_RULE] > 0,
                               clamp(delta[el_ref_model::MATCHES]), model.flows.size());
    if (self.packet.kind != el_packet::TRACKED_TCP) return;

    // what happened to the segment
    if (delta[el_ref_model::HELD] > 0) outcome = HELD;
    else if (delta[el_ref_model::HOLD_REFUSED] > 0) outcome = REFUSED;
    else if (delta[el_ref_model::RETRANS] > 0)
      outcome = model.dropped > self.dropped_before ? DROPPED : FORWARDED;
    else if (delta[el_ref_model::OUT_OF_WINDOW] > 0 || delta[el_ref_model::DROP_BLOCKED] > 0)
      outcome = OTHER;
    else if (delta[el_ref_model::EVASION] > 0 && model.dropped > self.dropped_before)
      outcome = DROPPED;
    else outcome = SCANNED;
    if (self.existed && (self.packet.payload_length > 0 || self.packet.fin_place()))
      self.segment_group.sample((model.evasion_forward ? FORWARD_POLICY : 0) + self.overlap * 8 +
                                outcome);

    // FIN segments and held FINs released by this frame
    is_fin = (self.packet.flags & el_packet::FIN) != 0;
    if (is_fin)
      self.fin_group.sample(outcome == HELD ? FIN_HELD : outcome == REFUSED ? FIN_REFUSED :
                            outcome == FORWARDED ? FIN_RETRANS : FIN_IN_ORDER);
    if (self.held_fins_before > fins_after && released) self.fin_group.sample(FIN_RELEASED);
    if (self.crosses_fin)
      self.fin_group.sample((model.evasion_forward ? FORWARD_POLICY : 0) + FIN_CROSSED);

    // a SYN that restarted a flow holding segments
    restarted = (self.packet.flags & el_packet::SYN) != 0 && self.existed && self.held_before > 0 &&
                held_after == 0 && delta[el_ref_model::FLOW_DELETE] == 0 && !released;
    if (restarted) self.teardown_group.sample(END_SYN_RESTART);
    self.packet = null;
  endfunction

  static function void flow_end(el_flow flow, el_packet segment);
    el_cover self = get();
    if ((segment.flags & el_packet::RST) == 0) self.teardown_group.sample(END_FIN);
    else self.teardown_group.sample(flow.held.size() > 0 ? END_RST_HELD : END_RST);
  endfunction

  static function void hold_timeout(el_flow flow, int direction, bit drop);
    el_cover self  = get();
    int      count = 0;
    foreach (flow.held[index]) if (flow.held[index].direction == 1'(direction)) count++;
    self.hold_timeout_group.sample(drop, count);
  endfunction

  static function void generation(int dfas);
    el_cover self = get();
    self.generation_group.sample(dfas);
  endfunction

  // ==========================================================================
  // Sampling from the testbench
  // ==========================================================================

  // The calibration filler of the deadline race is not counted.
  static function void hold_race(bit counted, bit timeout_first, bit drop, bit deadline);
    el_cover self = get();
    if (counted) self.race_group.sample(timeout_first, drop, deadline);
  endfunction

  static function void rule_load(bit replace, bit running);
    el_cover self = get();
    self.load_group.sample({30'h0, replace, running});
  endfunction

  static function void ring_records(el_event records[$]);
    el_cover self = get();
    foreach (records[index])
      self.record_group.sample(records[index].kind,
                               records[index].kind * 4 + (records[index].overflow ? 2 : 0) +
                               (records[index].dropped ? 1 : 0),
                               records[index].kind == el_event::AXI_ERROR ?
                               int'(records[index].aux) : -1);
  endfunction

  static function void counters(longint value[el_ref_model::COUNTERS], bit refused_drop);
    el_cover self = get();
    self.counter_group.sample(clamp(value[CACHE_HIT]), clamp(value[CACHE_MISS]),
                              clamp(value[CACHE_EVICT]),
                              clamp(value[el_ref_model::FLOW_KICKOUT]),
                              clamp(value[el_ref_model::FLOW_AGED]),
                              clamp(value[el_ref_model::TABLE_FULL]), refused_drop);
  endfunction
endclass
