// ============================================================================
// el_gen_model.svh : reference model with two rule-set generations
// ============================================================================

class el_gen_model extends el_ref_model;
  el_rule_set slot_rules [2];
  int         current;
  int         slot_of    [string];
  el_flow     handle_of  [string];
  int         epoch_of   [string];

  // per-flow frame ledger
  longint     frames_in  [string];
  longint     drops_of   [string];

  // in-sequence stream bytes times DFAs, counted apart from the tracking above
  longint     stream_bytes;
  bit         stream_exact;
  bit  [31:0] stream_edge  [string];
  bit  [31:0] stream_base  [string];

  function new(el_rule_set first, int slot);
    super.new(first);
    slot_rules[slot] = first;
    current          = slot;
    stream_bytes     = 0;
    stream_exact     = 1;
  endfunction

  // Policies and events of the bring-up model.
  function void take_setup(el_ref_model setup);
    hold_window         = setup.hold_window;
    untracked_policy    = setup.untracked_policy;
    evasion_forward     = setup.evasion_forward;
    parse_error_forward = setup.parse_error_forward;
    events              = setup.events;
  endfunction

  // ==========================================================================
  // Generations
  // ==========================================================================

  local function void loaded(int slot, el_rule_set set);
    el_event record = new();
    `EL_COVER(generation(set.dfas.size()))
    slot_rules[slot]  = set;
    current           = slot;
    record.kind       = el_event::RULE_LOADED;
    record.generation = 1'(slot);
    events.push_back(record);
  endfunction

  // Normal load: new flows and new connections take the set.
  function void load(int slot, el_rule_set set);
    loaded(slot, set);
  endfunction

  // Replace mode: flows of the slot move to the new set at their next job with
  // their DFA states restarted; no job of the slot runs between, so the states
  // are restarted here.
  function void replace(int slot, el_rule_set set);
    loaded(slot, set);
    foreach (flows[key])
      if (owned(key) && slot_of[key] == slot)
        for (int direction = 0; direction < 2; direction++)
          for (int index = 0; index < 4; index++) flows[key].side[direction].state[index] = 0;
  endfunction

  // The block chose the generation of a new connection (either order is allowed).
  function void set_slot(string key, int slot);
    slot_of[key] = slot;
  endfunction

  function bit owned(string key);
    return flows.exists(key) && handle_of.exists(key) && handle_of[key] == flows[key];
  endfunction

  function int slot_of_flow(string key);
    return owned(key) ? slot_of[key] : -1;
  endfunction

  function longint live_flows(int slot);
    longint count = 0;
    foreach (flows[key]) if (owned(key) && slot_of[key] == slot) count++;
    return count;
  endfunction

  // ==========================================================================
  // Frames
  // ==========================================================================

  function void process(el_frame frame);
    el_packet packet  = new();
    bit       tracked;
    bit       known;
    bit       blocked;
    int       slot;
    longint   dropped_before;
    packet.parse(frame);
    tracked = packet.kind == el_packet::TRACKED_TCP || packet.kind == el_packet::TRACKED_UDP;
    if (!tracked) begin
      super.process(frame);
      return;
    end

    known   = owned(packet.key);
    slot    = known ? slot_of[packet.key] : current;
    blocked = known && flows[packet.key].blocked;
    rules   = slot_rules[slot];
    dropped_before = dropped;
    super.process(frame);

    frames_in[packet.key] = (frames_in.exists(packet.key) ? frames_in[packet.key] : 0) + 1;
    drops_of[packet.key]  = (drops_of.exists(packet.key) ? drops_of[packet.key] : 0) +
                            dropped - dropped_before;
    if (flows.exists(packet.key)) begin
      if (!known) begin
        slot_of[packet.key] = current;
      end else if (flows[packet.key].epoch != epoch_of[packet.key]) begin
        // the generation of a new connection applies from the frame after its SYN
        el_report::check(packet.payload_length == 0,
                         "model: a SYN that starts a new connection carries payload");
        slot_of[packet.key] = current;
      end
      handle_of[packet.key] = flows[packet.key];
      epoch_of[packet.key]  = flows[packet.key].epoch;
    end
    if (!blocked) count_stream(packet, slot_rules[slot].dfas.size());
  endfunction

  // ==========================================================================
  // In-sequence bytes
  // ==========================================================================

  // Bytes past the highest byte of the direction seen so far, from the raw
  // sequence numbers. A segment past a gap makes the count inexact.
  local function void count_stream(el_packet packet, int dfas);
    string     side  = $sformatf("%s/%0d", packet.key, packet.direction);
    string     other = $sformatf("%s/%0d", packet.key, !packet.direction);
    bit [31:0] start;
    bit [31:0] finish;
    if (packet.kind == el_packet::TRACKED_UDP) begin
      stream_bytes += longint'(packet.payload_length) * longint'(dfas);
      return;
    end
    if ((packet.flags & el_packet::SYN) != 0) begin
      if (!stream_base.exists(side) || packet.seq + 32'd1 != stream_base[side]) begin
        if (stream_base.exists(side)) begin
          stream_base.delete(other);
          stream_edge.delete(other);
        end
        stream_base[side] = packet.seq + 32'd1;
        stream_edge[side]      = packet.seq + 32'd1;
      end
    end else if (!stream_base.exists(side)) begin
      stream_base[side] = packet.seq;
      stream_edge[side]      = packet.seq;
    end
    start  = (packet.flags & el_packet::SYN) != 0 ? packet.seq + 32'd1 : packet.seq;
    finish = start + 32'(packet.payload_length);
    if (packet.payload_length == 0 || int'(finish - stream_edge[side]) <= 0) return;
    if (int'(start - stream_edge[side]) > 0) begin
      stream_exact = 0;
      return;
    end
    stream_bytes += longint'(32'(finish - stream_edge[side])) * longint'(dfas);
    stream_edge[side]   = finish;
  endfunction
endclass
