-- ============================================================================
-- flow_pipeline.m : el_fcache lookup pipeline cycle model
-- ============================================================================

-- ============================================================================
-- Sizes and pipeline rules
-- ============================================================================

const
  FLOWS     : 2;
  PACKETS   : 3;
  WAYS      : 2;
  MISSES    : 2;
  STAGES    : 3;
  CHANNEL   : 4;
  COUNT_MAX : 4;
  PINS_MAX  : 6;

  -- 1 = rule as specified, 0 = rule removed
  RULE_FORWARD_READ   : 1;
  RULE_FORWARD_DECIDE : 1;
  RULE_MISS_CREDIT    : 1;
  RULE_REPLAY_STATE   : 1;
  RULE_NEW_DIRTY      : 1;
  RULE_WRITTEN_BIT    : 1;

type
  Flow      : 0..FLOWS-1;
  Sequence  : 0..PACKETS;
  WayIndex  : 0..WAYS-1;
  MissIndex : 0..MISSES-1;
  Count     : 0..COUNT_MAX;
  Pins      : 0..PINS_MAX;
  Stage     : 1..STAGES;
  Index     : 0..1;

  WaitList : record
    count : 0..PACKETS;
    item  : array [0..PACKETS-1] of Sequence;
  end;

  TagState : enum { TAG_FREE, TAG_VALID, TAG_REPLAY };

  Tag : record
    state : TagState;
    flow  : Flow;
    pins  : Pins;
    list  : WaitList;
  end;

  MissState : enum { MISS_FREE, MISS_LOOKUP, MISS_HELD, MISS_NOFLOW };

  -- created: the fill answered NEW and installs dirty
  Miss : record
    state   : MissState;
    flow    : Flow;
    data    : Count;
    created : boolean;
    list    : WaitList;
  end;

  VictimState : enum { VICTIM_FREE, VICTIM_WRITING, VICTIM_DRAINED };

  Victim : record
    state : VictimState;
    flow  : Flow;
    data  : Count;
  end;

  SetState : record
    tag    : array [WayIndex] of Tag;
    miss   : array [MissIndex] of Miss;
    victim : Victim;
  end;

  -- field writes of one operation, applied in L3
  Write : record
    tag_valid    : boolean;
    tag_index    : WayIndex;
    tag_value    : Tag;
    miss_valid   : boolean;
    miss_index   : MissIndex;
    miss_value   : Miss;
    victim_valid : boolean;
    victim_value : Victim;
    evict_way    : boolean;
    install      : boolean;
    install_data : Count;
    install_new  : boolean;
    send_tcp     : boolean;
    tcp_seq      : Sequence;
    tcp_tracked  : boolean;
    send_lookup  : boolean;
    lookup_seq   : Sequence;
  end;

  OpKind : enum { OP_NONE, OP_LOOKUP, OP_FILL, OP_REFUSE, OP_RETRY, OP_REPLAY, OP_DELIVER,
                  OP_DONE, OP_ACK, OP_EVICT };

  Op : record
    kind    : OpKind;
    flow    : Flow;
    seq     : Sequence;
    miss    : MissIndex;
    way     : WayIndex;
    data    : Count;
    created : boolean;
    snap    : SetState;
    write   : Write;
  end;

  ResponseKind : enum { RSP_HIT, RSP_NEW, RSP_REFUSED, RSP_ACK };

  Response : record
    kind : ResponseKind;
    flow : Flow;
    miss : MissIndex;
    data : Count;
  end;

  RequestKind : enum { REQ_LOOKUP, REQ_WRITE_BACK };

  Request : record
    kind   : RequestKind;
    flow   : Flow;
    miss   : MissIndex;
    create : boolean;
    data   : Count;
  end;

  Packet : record
    flow    : Flow;
    seq     : Sequence;
    tracked : boolean;
    way     : WayIndex;
  end;

var
  table          : SetState;
  store          : array [WayIndex] of Count;
  dirty          : array [WayIndex] of boolean;
  victim_dirty   : boolean;
  stage          : array [Stage] of Op;

  request_count  : 0..CHANNEL;
  request_queue  : array [0..CHANNEL-1] of Request;
  response_count : 0..CHANNEL;
  response_queue : array [0..CHANNEL-1] of Response;
  tcp_count      : 0..FLOWS*PACKETS;
  tcp_queue      : array [0..FLOWS*PACKETS-1] of Packet;
  done_count     : 0..FLOWS*PACKETS;
  done_queue     : array [0..FLOWS*PACKETS-1] of WayIndex;

  dram_valid     : array [Flow] of boolean;
  dram_written   : array [Flow] of boolean;
  dram           : array [Flow] of Count;
  failed         : array [Flow] of boolean;
  fail_budget    : 0..1;

  arrived        : array [Flow] of Sequence;
  plain_budget   : 0..1;
  read_budget    : 0..1;
  create         : array [Flow] of array [0..PACKETS-1] of boolean;
  expected       : array [Flow] of Sequence;
  updates        : array [Flow] of Count;

-- ============================================================================
-- Lists
-- ============================================================================

procedure list_push(var l : WaitList; s : Sequence);
begin
  assert l.count < PACKETS "wait list overflow";
  l.item[l.count] := s;
  l.count := l.count + 1;
end;

procedure list_pop(var l : WaitList);
begin
  for i : 0..PACKETS-2 do
    if i + 1 < l.count then
      l.item[i] := l.item[i + 1];
    end;
  end;
  l.count := l.count - 1;
  undefine l.item[l.count];
end;

procedure list_clear(var l : WaitList);
begin
  l.count := 0;
  undefine l.item;
end;

procedure clear_tag(var t : Tag);
begin
  undefine t;
  t.state := TAG_FREE;
  t.pins := 0;
  list_clear(t.list);
end;

procedure clear_miss(var m : Miss);
begin
  undefine m;
  m.state := MISS_FREE;
  list_clear(m.list);
end;

procedure clear_victim(var v : Victim);
begin
  undefine v;
  v.state := VICTIM_FREE;
end;

procedure clear_write(var w : Write);
begin
  undefine w;
  w.tag_valid := false;
  w.miss_valid := false;
  w.victim_valid := false;
  w.evict_way := false;
  w.install := false;
  w.send_tcp := false;
  w.send_lookup := false;
end;

procedure push_lookup(f : Flow; m : MissIndex; s : Sequence);
var
  r : Request;
begin
  assert request_count < CHANNEL "request channel overflow";
  undefine r;
  r.kind := REQ_LOOKUP;
  r.flow := f;
  r.miss := m;
  r.create := create[f][s];
  request_queue[request_count] := r;
  request_count := request_count + 1;
end;

procedure clear_op(var o : Op);
begin
  undefine o;
  o.kind := OP_NONE;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "empty cache"
begin
  for w : WayIndex do
    clear_tag(table.tag[w]);
    undefine store[w];
    undefine dirty[w];
  end;
  undefine victim_dirty;
  for m : MissIndex do
    clear_miss(table.miss[m]);
  end;
  clear_victim(table.victim);
  for s : Stage do
    clear_op(stage[s]);
  end;
  request_count := 0;
  undefine request_queue;
  response_count := 0;
  undefine response_queue;
  tcp_count := 0;
  undefine tcp_queue;
  done_count := 0;
  undefine done_queue;
  for f : Flow do
    dram_valid[f] := false;
    dram_written[f] := false;
    undefine dram[f];
    failed[f] := false;
    arrived[f] := 0;
    undefine create[f];
    expected[f] := 0;
    updates[f] := 0;
  end;
  plain_budget := 1;
  read_budget := 1;
  fail_budget := 1;
end;

-- ============================================================================
-- L2 decision
-- ============================================================================

-- install the context of miss entry m, evicting an idle way when needed
procedure decide_install(var o : Op; m : MissIndex; data : Count; created : boolean);
var
  chosen : boolean;
  w      : WayIndex;
  s      : SetState;
begin
  s := o.snap;
  chosen := false;
  for i : WayIndex do
    if !chosen & s.tag[i].state = TAG_FREE then
      chosen := true;
      w := i;
    end;
  end;
  for i : WayIndex do
    if !chosen & s.tag[i].state = TAG_VALID & s.tag[i].pins = 0 & s.tag[i].list.count = 0
       & s.victim.state = VICTIM_FREE then
      chosen := true;
      w := i;
      o.write.evict_way := true;
      o.write.victim_valid := true;
      o.write.victim_value.state := VICTIM_WRITING;
      o.write.victim_value.flow := s.tag[i].flow;
    end;
  end;
  if chosen then
    o.write.tag_valid := true;
    o.write.tag_index := w;
    o.write.tag_value.flow := s.miss[m].flow;
    o.write.tag_value.pins := 0;
    o.write.tag_value.list := s.miss[m].list;
    if RULE_REPLAY_STATE = 1 then
      o.write.tag_value.state := TAG_REPLAY;
    else
      o.write.tag_value.state := TAG_VALID;
    end;
    o.write.install := true;
    o.write.install_data := data;
    o.write.install_new := RULE_NEW_DIRTY = 1 & created;
    o.write.miss_valid := true;
    o.write.miss_index := m;
    clear_miss(o.write.miss_value);
  else
    o.write.miss_valid := true;
    o.write.miss_index := m;
    o.write.miss_value := s.miss[m];
    o.write.miss_value.state := MISS_HELD;
    o.write.miss_value.data := data;
    o.write.miss_value.created := created;
  end;
end;

procedure decide(var o : Op);
var
  s    : SetState;
  done : boolean;
  t    : Tag;
  f    : Flow;
begin
  clear_write(o.write);
  s := o.snap;
  switch o.kind
  case OP_LOOKUP:
    f := o.flow;
    done := false;
    for w : WayIndex do
      if !done & s.tag[w].state != TAG_FREE & s.tag[w].flow = f then
        done := true;
        t := s.tag[w];
        if t.state = TAG_VALID then
          t.pins := t.pins + 1;
          o.write.send_tcp := true;
          o.write.tcp_seq := o.seq;
          o.write.tcp_tracked := true;
          o.way := w;
        else
          list_push(t.list, o.seq);
        end;
        o.write.tag_valid := true;
        o.write.tag_index := w;
        o.write.tag_value := t;
      end;
    end;
    for m : MissIndex do
      if !done & s.miss[m].state != MISS_FREE & s.miss[m].flow = f then
        done := true;
        o.write.miss_valid := true;
        o.write.miss_index := m;
        o.write.miss_value := s.miss[m];
        list_push(o.write.miss_value.list, o.seq);
      end;
    end;
    for m : MissIndex do
      if !done & s.miss[m].state = MISS_FREE then
        done := true;
        o.write.miss_valid := true;
        o.write.miss_index := m;
        clear_miss(o.write.miss_value);
        o.write.miss_value.flow := f;
        list_push(o.write.miss_value.list, o.seq);
        if s.victim.state = VICTIM_WRITING & s.victim.flow = f then
          -- take back from the victim buffer
          -- installs clean: the queued write-back carries the same context
          o.write.miss_value.state := MISS_HELD;
          o.write.miss_value.data := s.victim.data;
          o.write.miss_value.created := false;
          o.write.victim_valid := true;
          o.write.victim_value := s.victim;
          o.write.victim_value.state := VICTIM_DRAINED;
          undefine o.write.victim_value.data;
        else
          o.write.miss_value.state := MISS_LOOKUP;
          o.write.send_lookup := true;
          o.write.lookup_seq := o.seq;
          o.miss := m;
        end;
      end;
    end;
    if !done then
      error "lookup found no free miss entry";
    end;

  case OP_FILL:
    if s.miss[o.miss].state != MISS_LOOKUP | s.miss[o.miss].flow != o.flow then
      error "fill for a miss entry that is not waiting";
    end;
    decide_install(o, o.miss, o.data, o.created);

  case OP_REFUSE:
    if s.miss[o.miss].state != MISS_LOOKUP | s.miss[o.miss].flow != o.flow then
      error "refusal for a miss entry that is not waiting";
    end;
    o.write.miss_valid := true;
    o.write.miss_index := o.miss;
    o.write.miss_value := s.miss[o.miss];
    o.write.miss_value.state := MISS_NOFLOW;

  case OP_RETRY:
    if s.miss[o.miss].state = MISS_HELD then
      decide_install(o, o.miss, s.miss[o.miss].data, s.miss[o.miss].created);
    end;

  case OP_DELIVER:
    -- the refused head leaves, the next record repeats the lookup
    if s.miss[o.miss].state = MISS_NOFLOW & s.miss[o.miss].list.count > 0 then
      o.flow := s.miss[o.miss].flow;
      o.write.send_tcp := true;
      o.write.tcp_seq := s.miss[o.miss].list.item[0];
      o.write.tcp_tracked := false;
      o.write.miss_valid := true;
      o.write.miss_index := o.miss;
      o.write.miss_value := s.miss[o.miss];
      list_pop(o.write.miss_value.list);
      if o.write.miss_value.list.count = 0 then
        clear_miss(o.write.miss_value);
      else
        o.write.miss_value.state := MISS_LOOKUP;
        o.write.send_lookup := true;
        o.write.lookup_seq := o.write.miss_value.list.item[0];
      end;
    end;

  case OP_REPLAY:
    t := s.tag[o.way];
    if t.state = TAG_REPLAY & t.list.count > 0 then
      o.flow := t.flow;
      o.write.send_tcp := true;
      o.write.tcp_seq := t.list.item[0];
      o.write.tcp_tracked := true;
      list_pop(t.list);
      t.pins := t.pins + 1;
      if t.list.count = 0 then
        t.state := TAG_VALID;
      end;
      o.write.tag_valid := true;
      o.write.tag_index := o.way;
      o.write.tag_value := t;
    elsif RULE_REPLAY_STATE = 0 & t.state = TAG_VALID & t.list.count > 0 then
      o.flow := t.flow;
      o.write.send_tcp := true;
      o.write.tcp_seq := t.list.item[0];
      o.write.tcp_tracked := true;
      list_pop(t.list);
      t.pins := t.pins + 1;
      o.write.tag_valid := true;
      o.write.tag_index := o.way;
      o.write.tag_value := t;
    end;

  case OP_DONE:
    t := s.tag[o.way];
    if t.state = TAG_FREE | t.pins = 0 then
      error "unpin of a way that is not pinned";
    end;
    t.pins := t.pins - 1;
    o.write.tag_valid := true;
    o.write.tag_index := o.way;
    o.write.tag_value := t;

  case OP_EVICT:
    -- resident sweep
    t := s.tag[o.way];
    if t.state = TAG_VALID & t.pins = 0 & t.list.count = 0 & s.victim.state = VICTIM_FREE then
      o.write.evict_way := true;
      o.write.victim_valid := true;
      o.write.victim_value.state := VICTIM_WRITING;
      o.write.victim_value.flow := t.flow;
      o.write.tag_valid := true;
      o.write.tag_index := o.way;
      clear_tag(o.write.tag_value);
    end;

  case OP_ACK:
    if s.victim.state = VICTIM_FREE | s.victim.flow != o.flow then
      error "unexpected write-back acknowledge";
    end;
    o.write.victim_valid := true;
    clear_victim(o.write.victim_value);
  else
  end;
end;

-- ============================================================================
-- L3 write and forwarding
-- ============================================================================

procedure apply_write(var s : SetState; w : Write);
begin
  if w.victim_valid then
    s.victim := w.victim_value;
  end;
  if w.tag_valid then
    s.tag[w.tag_index] := w.tag_value;
  end;
  if w.miss_valid then
    s.miss[w.miss_index] := w.miss_value;
  end;
end;

procedure perform(var o : Op);
var
  r : Request;
  p : Packet;
  w : WayIndex;
begin
  if o.write.evict_way then
    -- the victim's data and dirty flag leave the context store in L3
    w := o.write.tag_index;
    o.write.victim_value.data := store[w];
    victim_dirty := dirty[w];
    assert request_count < CHANNEL "request channel overflow";
    undefine r;
    r.kind := REQ_WRITE_BACK;
    r.flow := o.write.victim_value.flow;
    r.data := store[w];
    request_queue[request_count] := r;
    request_count := request_count + 1;
  end;
  if o.write.install then
    store[o.write.tag_index] := o.write.install_data;
    dirty[o.write.tag_index] := o.write.install_new;
  elsif o.write.evict_way then
    undefine store[o.write.tag_index];
    undefine dirty[o.write.tag_index];
  end;
  if o.kind = OP_ACK then
    undefine victim_dirty;
  end;
  if o.write.send_lookup then
    push_lookup(o.flow, o.miss, o.write.lookup_seq);
  end;
  if o.write.send_tcp then
    assert tcp_count < FLOWS * PACKETS "el_tcp queue overflow";
    undefine p;
    p.flow := o.flow;
    p.seq := o.write.tcp_seq;
    p.tracked := o.write.tcp_tracked;
    if p.tracked then
      p.way := o.write.tag_index;
    end;
    tcp_queue[tcp_count] := p;
    tcp_count := tcp_count + 1;
  end;
  apply_write(table, o.write);
end;

-- ============================================================================
-- Operation sources
-- ============================================================================

function lookups_in_flight() : 0..STAGES;
var
  n : 0..STAGES;
begin
  n := 0;
  for s : Stage do
    if stage[s].kind = OP_LOOKUP then
      n := n + 1;
    end;
  end;
  return n;
end;

function free_misses() : 0..MISSES;
var
  n : 0..MISSES;
begin
  n := 0;
  for m : MissIndex do
    if table.miss[m].state = MISS_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

-- flow 1 sends one packet less
function packets_of(f : Flow) : Sequence;
begin
  if f = 0 then
    return PACKETS;
  end;
  return PACKETS - 1;
end;

function may_issue(k : OpKind; x : Index) : boolean;
begin
  switch k
  case OP_NONE:
    return x = 0;
  case OP_LOOKUP:
    return arrived[x] < packets_of(x)
         & (RULE_MISS_CREDIT = 0 | free_misses() > lookups_in_flight());
  case OP_FILL:
    return x = 0 & response_count > 0
         & (response_queue[0].kind = RSP_HIT | response_queue[0].kind = RSP_NEW);
  case OP_REFUSE:
    return x = 0 & response_count > 0 & response_queue[0].kind = RSP_REFUSED;
  case OP_ACK:
    return x = 0 & response_count > 0 & response_queue[0].kind = RSP_ACK;
  case OP_RETRY:
    return x < MISSES & table.miss[x].state = MISS_HELD;
  case OP_REPLAY:
    return table.tag[x].state != TAG_FREE & table.tag[x].list.count > 0;
  case OP_DELIVER:
    return x < MISSES & table.miss[x].state = MISS_NOFLOW;
  case OP_DONE:
    return x = 0 & done_count > 0;
  case OP_EVICT:
    return table.tag[x].state = TAG_VALID & table.tag[x].pins = 0;
  end;
  return false;
end;

procedure take_response();
begin
  for j : 0..CHANNEL-2 do
    if j + 1 < response_count then
      response_queue[j] := response_queue[j + 1];
    end;
  end;
  response_count := response_count - 1;
  undefine response_queue[response_count];
end;

procedure take_done();
begin
  for j : 0..FLOWS*PACKETS-2 do
    if j + 1 < done_count then
      done_queue[j] := done_queue[j + 1];
    end;
  end;
  done_count := done_count - 1;
  undefine done_queue[done_count];
end;

procedure make_op(var o : Op; k : OpKind; x : Index; c : boolean);
begin
  clear_op(o);
  o.kind := k;
  switch k
  case OP_LOOKUP:
    o.flow := x;
    o.seq := arrived[x];
    create[x][o.seq] := c;
    if !c then
      plain_budget := 0;
    end;
    arrived[x] := arrived[x] + 1;
  case OP_FILL:
    o.flow := response_queue[0].flow;
    o.miss := response_queue[0].miss;
    o.data := response_queue[0].data;
    o.created := response_queue[0].kind = RSP_NEW;
    take_response();
  case OP_REFUSE:
    o.flow := response_queue[0].flow;
    o.miss := response_queue[0].miss;
    take_response();
  case OP_DELIVER:
    o.miss := x;
  case OP_ACK:
    o.flow := response_queue[0].flow;
    take_response();
  case OP_RETRY:
    o.miss := x;
  case OP_REPLAY:
    o.way := x;
  case OP_EVICT:
    o.way := x;
  case OP_DONE:
    o.way := done_queue[0];
    take_done();
  else
  end;
end;

-- ============================================================================
-- Clock
-- ============================================================================

-- c is the create flag of a packet lookup: SYN or UDP
ruleset k : OpKind; x : Index; c : boolean do
  rule "cycle"
    may_issue(k, x) & ((k = OP_LOOKUP & (c | (x = 1 & plain_budget > 0))) | (k != OP_LOOKUP & !c))
  ==>
  var
    before : SetState;
    w      : Write;
    writes : boolean;
  begin
    before := table;

    -- L3 write
    writes := stage[3].kind != OP_NONE;
    if writes then
      perform(stage[3]);
      w := stage[3].write;
    end;

    -- L2 decision with forwarding
    if stage[2].kind != OP_NONE then
      if writes & RULE_FORWARD_DECIDE = 1 then
        apply_write(stage[2].snap, w);
      end;
      decide(stage[2]);
      undefine stage[2].snap;
    end;

    -- L1 read, the RAM returns old data in a write cycle
    if stage[1].kind != OP_NONE then
      stage[1].snap := before;
      if writes & RULE_FORWARD_READ = 1 then
        apply_write(stage[1].snap, w);
      end;
    end;

    -- advance
    stage[3] := stage[2];
    stage[2] := stage[1];
    make_op(stage[1], k, x, c);
  end;
end;

-- ============================================================================
-- el_tcp and the table
-- ============================================================================

-- writer: 0 none, 1 el_tcp, 2 el_disp, 3 el_act; a granted write sets the
-- way's dirty flag in the context store before the unpin is issued
ruleset writer : 0..3 do
rule "tcp packet"
  tcp_count > 0 & done_count < FLOWS * PACKETS
  & (tcp_queue[0].tracked & (writer > 0 | read_budget > 0) | !tcp_queue[0].tracked & writer = 0)
==>
var
  p : Packet;
begin
  p := tcp_queue[0];
  -- the create flag is kept only while the record may repeat a lookup
  undefine create[p.flow][p.seq];
  for j : 0..FLOWS*PACKETS-2 do
    if j + 1 < tcp_count then
      tcp_queue[j] := tcp_queue[j + 1];
    end;
  end;
  tcp_count := tcp_count - 1;
  undefine tcp_queue[tcp_count];

  if p.seq != expected[p.flow] then
    error "packet out of flow order";
  end;
  expected[p.flow] := expected[p.flow] + 1;
  if p.tracked then
    if table.tag[p.way].state = TAG_FREE | table.tag[p.way].flow != p.flow then
      error "flow handle does not hold the flow";
    end;
    if store[p.way] != updates[p.flow] then
      error "lost context update";
    end;
    switch writer
    case 1:
      store[p.way] := store[p.way] + 1;
      dirty[p.way] := true;
      updates[p.flow] := updates[p.flow] + 1;
    case 2:
      store[p.way] := store[p.way] + 1;
      dirty[p.way] := true;
      updates[p.flow] := updates[p.flow] + 1;
    case 3:
      store[p.way] := store[p.way] + 1;
      dirty[p.way] := true;
      updates[p.flow] := updates[p.flow] + 1;
    else
      read_budget := 0;
    end;
    done_queue[done_count] := p.way;
    done_count := done_count + 1;
  end;
end;
end;

-- the table serves requests in order; its own hazards are in the message model
rule "table serve"
  request_count > 0 & response_count < CHANNEL
  & !(request_queue[0].kind = REQ_WRITE_BACK & !victim_dirty)
==>
var
  r : Request;
  a : Response;
begin
  r := request_queue[0];
  for j : 0..CHANNEL-2 do
    if j + 1 < request_count then
      request_queue[j] := request_queue[j + 1];
    end;
  end;
  request_count := request_count - 1;
  undefine request_queue[request_count];

  undefine a;
  a.flow := r.flow;
  if r.kind = REQ_LOOKUP then
    a.miss := r.miss;
    if dram_valid[r.flow] & (dram_written[r.flow] | RULE_WRITTEN_BIT = 0) then
      a.kind := RSP_HIT;
      a.data := dram[r.flow];
    elsif dram_valid[r.flow] then
      -- the entry says that the context half was not written: the flow lost
      -- its state, which only a failed write-back may cause
      if !failed[r.flow] then
        error "context lost without a failed write";
      end;
      failed[r.flow] := false;
      a.kind := RSP_NEW;
      updates[r.flow] := 0;
      a.data := 0;
    elsif r.create then
      a.kind := RSP_NEW;
      -- the insert writes the key half alone
      dram_valid[r.flow] := true;
      dram_written[r.flow] := false;
      undefine dram[r.flow];
      updates[r.flow] := 0;
      a.data := 0;
    else
      a.kind := RSP_REFUSED;
    end;
  else
    if !victim_dirty then
      error "clean write-back sent to the table";
    end;
    a.kind := RSP_ACK;
    dram[r.flow] := r.data;
    dram_written[r.flow] := true;
    failed[r.flow] := false;
  end;
  response_queue[response_count] := a;
  response_count := response_count + 1;
end;

-- Every attempt of a write-back's context write failed: the entry keeps the
-- flow with the written bit clear, and the acknowledge is the same. Only a
-- first write-back of flow 1 fails, and only in a run that has neither a
-- record without the create flag nor a packet left unwritten, to keep the
-- run short.
rule "table write-back fails"
  request_count > 0 & response_count < CHANNEL & fail_budget > 0
  & request_queue[0].kind = REQ_WRITE_BACK & victim_dirty & request_queue[0].flow = 1
  & !dram_written[1] & plain_budget > 0 & read_budget > 0
==>
var
  a : Response;
begin
  undefine a;
  a.kind := RSP_ACK;
  a.flow := request_queue[0].flow;
  fail_budget := 0;
  plain_budget := 0;
  read_budget := 0;
  failed[a.flow] := true;
  dram_written[a.flow] := false;
  undefine dram[a.flow];
  for j : 0..CHANNEL-2 do
    if j + 1 < request_count then
      request_queue[j] := request_queue[j + 1];
    end;
  end;
  request_count := request_count - 1;
  undefine request_queue[request_count];
  response_queue[response_count] := a;
  response_count := response_count + 1;
end;

-- a clean write-back is not sent: its acknowledge enters the response queue
rule "clean write-back acknowledged on chip"
  request_count > 0 & request_queue[0].kind = REQ_WRITE_BACK & !victim_dirty
  & response_count < CHANNEL
==>
var
  a : Response;
begin
  undefine a;
  a.kind := RSP_ACK;
  a.flow := request_queue[0].flow;
  for j : 0..CHANNEL-2 do
    if j + 1 < request_count then
      request_queue[j] := request_queue[j + 1];
    end;
  end;
  request_count := request_count - 1;
  undefine request_queue[request_count];
  response_queue[response_count] := a;
  response_count := response_count + 1;
end;

-- ============================================================================
-- Properties
-- ============================================================================

function holders(f : Flow) : 0..5;
var
  n : 0..5;
begin
  n := 0;
  for w : WayIndex do
    if table.tag[w].state != TAG_FREE & table.tag[w].flow = f then
      n := n + 1;
    end;
  end;
  for m : MissIndex do
    if table.miss[m].state != MISS_FREE & table.miss[m].flow = f then
      n := n + 1;
    end;
  end;
  if table.victim.state = VICTIM_WRITING & table.victim.flow = f then
    n := n + 1;
  end;
  return n;
end;

invariant "single owner"
  forall f : Flow do holders(f) <= 1 end;

function quiet() : boolean;
begin
  return (forall f : Flow do expected[f] = packets_of(f) end)
       & (forall s : Stage do stage[s].kind = OP_NONE end)
       & request_count = 0 & response_count = 0 & tcp_count = 0 & done_count = 0
       & (forall m : MissIndex do table.miss[m].state = MISS_FREE end)
       & (forall w : WayIndex do table.tag[w].state != TAG_REPLAY & table.tag[w].pins = 0 end)
       & table.victim.state = VICTIM_FREE;
end;

invariant "drained context is current"
  quiet()
  -> forall f : Flow do
       (exists w : WayIndex do
          table.tag[w].state = TAG_VALID & table.tag[w].flow = f & store[w] = updates[f]
        end)
       | (!(exists w : WayIndex do table.tag[w].state = TAG_VALID & table.tag[w].flow = f end)
          & (!dram_valid[f] | (dram_written[f] & dram[f] = updates[f])
             | (!dram_written[f] & failed[f])))
     end;

-- off chip: no way, miss entry, victim entry, request, response or fill or
-- acknowledge in the pipeline holds the flow
function off_chip(f : Flow) : boolean;
begin
  return !(exists w : WayIndex do table.tag[w].state != TAG_FREE & table.tag[w].flow = f end)
       & !(exists m : MissIndex do table.miss[m].state != MISS_FREE & table.miss[m].flow = f end)
       & !(table.victim.state != VICTIM_FREE & table.victim.flow = f)
       & !(exists i : 0..CHANNEL-1 do i < request_count & request_queue[i].flow = f end)
       & !(exists i : 0..CHANNEL-1 do i < response_count & response_queue[i].flow = f end)
       & !(exists s : Stage do
             (stage[s].kind = OP_FILL | stage[s].kind = OP_ACK) & stage[s].flow = f
           end);
end;

invariant "resting context is current"
  forall f : Flow do
    (dram_valid[f] & off_chip(f))
      -> ((dram_written[f] & dram[f] = updates[f]) | (!dram_written[f] & failed[f]))
  end;

liveness "every packet is delivered and the pipeline drains"
  quiet();
