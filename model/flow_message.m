-- ============================================================================
-- flow_message.m : flow-context ownership message model
-- ============================================================================

-- ============================================================================
-- Sizes and protocol rules
-- ============================================================================

const
  FLOWS      : 2;
  PACKETS    : 3;
  BUCKETS    : 3;
  WAYS       : 2;
  MISSES     : 2;
  VICTIMS    : 1;
  CHANNEL    : 4;
  OPERATIONS : 2;
  COUNT_MAX  : 4;
  PINS_MAX   : 4;

  -- 1 = rule as specified, 0 = rule removed
  RULE_LOCK_UNTIL_ACK  : 1;
  RULE_IN_ORDER_ACCEPT : 1;
  RULE_PROBE_MISSES    : 1;
  RULE_SWEEP_PROBE     : 1;
  RULE_UNPARK_DRAINED  : 1;
  RULE_RETURN_LIST     : 1;
  RULE_KICK_PROBE      : 1;
  RULE_NEW_DIRTY       : 1;
  RULE_WRITTEN_BIT     : 1;
  RULE_FAILED_KEEPS    : 1;

type
  Flow      : 0..FLOWS-1;
  Owner     : 0..FLOWS;
  Sequence  : 0..PACKETS;
  Bucket    : 0..BUCKETS-1;
  WayIndex  : 0..WAYS-1;
  MissIndex : 0..MISSES-1;
  VictimIndex : 0..VICTIMS-1;
  Count     : 0..COUNT_MAX;
  Pins      : 0..PINS_MAX;
  OpIndex   : 0..OPERATIONS-1;
  Side      : 0..1;
  Position  : 0..CHANNEL-1;

  WaitList : record
    count : 0..PACKETS;
    item  : array [0..PACKETS-1] of Sequence;
  end;

  Packet : record
    flow    : Flow;
    seq     : Sequence;
    tracked : boolean;
    way     : WayIndex;
  end;

  WayState : enum { WAY_FREE, WAY_VALID, WAY_PARKED, WAY_CLOSING, WAY_DELETING };

  Way : record
    state    : WayState;
    flow     : Flow;
    slot     : Bucket;
    data     : Count;
    dirty    : boolean;
    pins     : Pins;
    waiting  : WaitList;
    returned : WaitList;
  end;

  MissState : enum { MISS_FREE, MISS_LOOKUP, MISS_HELD, MISS_NOFLOW };

  Miss : record
    state   : MissState;
    flow    : Flow;
    slot    : Bucket;
    data    : Count;
    dirty   : boolean;
    waiting : WaitList;
  end;

  VictimState : enum { VICTIM_FREE, VICTIM_WRITING, VICTIM_DRAINED };

  Victim : record
    state : VictimState;
    flow  : Flow;
    slot  : Bucket;
    data  : Count;
    dirty : boolean;
  end;

  RequestKind : enum { REQ_LOOKUP, REQ_WRITE_BACK, REQ_DELETE };

  Request : record
    kind   : RequestKind;
    flow   : Flow;
    miss   : MissIndex;
    entry  : VictimIndex;
    slot   : Bucket;
    data   : Count;
  end;

  ResponseKind : enum { RSP_FOUND, RSP_NEW, RSP_REFUSED, RSP_WRITE_ACK, RSP_DELETE_ACK };

  Response : record
    kind  : ResponseKind;
    flow  : Flow;
    miss  : MissIndex;
    entry : VictimIndex;
    slot  : Bucket;
    data  : Count;
  end;

  OpPhase : enum { OP_FREE, OP_SIGNATURE, OP_SLOT, OP_INSERT, OP_KICK, OP_WRITE };

  -- pending DRAM accesses of one operation
  Access : record
    read_signature  : boolean;
    read_slot       : boolean;
    write_signature : boolean;
    write_slot      : boolean;
  end;

  Operation : record
    phase   : OpPhase;
    request : Request;
    locked  : boolean;
    slot    : Bucket;
    access  : Access;
  end;

  KickPhase : enum { KICK_IDLE, KICK_READ, KICK_WRITE };

  Kick : record
    phase   : KickPhase;
    op      : OpIndex;
    victim  : Owner;
    source  : Bucket;
    target  : Bucket;
    data    : Count;
    written : boolean;
    access  : Access;
  end;

  SweepPhase : enum { SWEEP_IDLE, SWEEP_READ, SWEEP_WRITE };

  Sweep : record
    phase  : SweepPhase;
    flow   : Flow;
    slot   : Bucket;
    access : Access;
  end;

  -- written: the context half holds a context that the owner wrote
  Signature : record
    valid   : boolean;
    owner   : Owner;
    written : boolean;
  end;

var
  -- cache
  way         : array [WayIndex] of Way;
  miss        : array [MissIndex] of Miss;
  victim      : array [VictimIndex] of Victim;

  -- channels
  request_count  : 0..CHANNEL;
  request_queue  : array [0..CHANNEL-1] of Request;
  response_count : 0..CHANNEL;
  response_queue : array [0..CHANNEL-1] of Response;
  tcp_count      : 0..FLOWS*PACKETS;
  tcp_queue      : array [0..FLOWS*PACKETS-1] of Packet;

  -- table
  operation   : array [OpIndex] of Operation;
  kick        : Kick;
  sweep       : Sweep;
  signature   : array [Bucket] of Signature;
  context     : array [Bucket] of Count;

  -- traffic and budgets
  arrived        : array [Flow] of Sequence;
  park_budget    : array [Flow] of 0..1;
  close_budget   : array [Flow] of 0..1;
  sweep_budget   : 0..1;
  read_budget    : 0..1;
  fail_budget    : 0..1;
  release_wanted : array [Flow] of boolean;

  -- reference state
  expected    : array [Flow] of Sequence;
  updates     : array [Flow] of Count;
  alive       : array [Flow] of boolean;
  failed      : array [Flow] of boolean;

-- ============================================================================
-- Flow placement and traffic
-- ============================================================================

-- flow 0 carries one packet more, enough to leave one behind a park
function packets_of(f : Flow) : Sequence;
begin
  if f = 0 then
    return PACKETS;
  end;
  return PACKETS - 1;
end;

function bucket_of(f : Owner; s : Side) : Bucket;
begin
  if f = FLOWS then
    return BUCKETS - 1;
  end;
  return f + s;
end;

function other_bucket(f : Owner; b : Bucket) : Bucket;
begin
  if bucket_of(f, 0) = b then
    return bucket_of(f, 1);
  end;
  return bucket_of(f, 0);
end;

-- ============================================================================
-- Lists and channels
-- ============================================================================

procedure list_push(var l : WaitList; s : Sequence);
begin
  assert l.count < PACKETS "wait list overflow";
  l.item[l.count] := s;
  l.count := l.count + 1;
end;

procedure list_clear(var l : WaitList);
begin
  l.count := 0;
  undefine l.item;
end;

procedure send_request(r : Request);
begin
  assert request_count < CHANNEL "request channel overflow";
  request_queue[request_count] := r;
  request_count := request_count + 1;
end;

procedure take_request(i : Position);
begin
  for j : 0..CHANNEL-2 do
    if j >= i & j + 1 < request_count then
      request_queue[j] := request_queue[j + 1];
    end;
  end;
  request_count := request_count - 1;
  undefine request_queue[request_count];
end;

procedure send_response(kind : ResponseKind; r : Request; slot : Bucket; data : Count);
var
  m : Response;
begin
  assert response_count < CHANNEL "response channel overflow";
  undefine m;
  m.kind := kind;
  m.flow := r.flow;
  if kind = RSP_FOUND | kind = RSP_NEW | kind = RSP_REFUSED then
    m.miss := r.miss;
  end;
  if kind = RSP_FOUND | kind = RSP_NEW then
    m.slot := slot;
    m.data := data;
  end;
  if kind = RSP_WRITE_ACK then
    m.entry := r.entry;
  end;
  response_queue[response_count] := m;
  response_count := response_count + 1;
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

procedure send_tcp(f : Flow; s : Sequence; tracked : boolean; w : WayIndex);
var
  p : Packet;
begin
  assert tcp_count < FLOWS * PACKETS "el_tcp queue overflow";
  p.flow := f;
  p.seq := s;
  p.tracked := tracked;
  if tracked then
    p.way := w;
  else
    undefine p.way;
  end;
  tcp_queue[tcp_count] := p;
  tcp_count := tcp_count + 1;
end;

procedure take_tcp();
begin
  for j : 0..FLOWS*PACKETS-2 do
    if j + 1 < tcp_count then
      tcp_queue[j] := tcp_queue[j + 1];
    end;
  end;
  tcp_count := tcp_count - 1;
  undefine tcp_queue[tcp_count];
end;

-- packets of a list go to el_tcp in list order
procedure replay(var l : WaitList; f : Flow; w : WayIndex);
begin
  for i : 0..PACKETS-1 do
    if i < l.count then
      send_tcp(f, l.item[i], true, w);
      way[w].pins := way[w].pins + 1;
    end;
  end;
  list_clear(l);
end;

-- ============================================================================
-- Cache entries
-- ============================================================================

procedure free_way(w : WayIndex);
begin
  undefine way[w];
  way[w].state := WAY_FREE;
  way[w].pins := 0;
  list_clear(way[w].waiting);
  list_clear(way[w].returned);
end;

procedure free_miss(m : MissIndex);
begin
  undefine miss[m];
  miss[m].state := MISS_FREE;
  list_clear(miss[m].waiting);
end;

procedure free_victim(v : VictimIndex);
begin
  undefine victim[v];
  victim[v].state := VICTIM_FREE;
end;

procedure send_lookup(f : Flow; m : MissIndex);
var
  r : Request;
begin
  undefine r;
  r.kind := REQ_LOOKUP;
  r.flow := f;
  r.miss := m;
  send_request(r);
end;

function live_way(w : WayIndex) : boolean;
begin
  return way[w].state = WAY_VALID | way[w].state = WAY_PARKED | way[w].state = WAY_CLOSING;
end;

-- probe port answer
function on_chip(f : Owner) : boolean;
begin
  if f = FLOWS then
    return false;
  end;
  return (exists w : WayIndex do way[w].state != WAY_FREE & way[w].flow = f end)
       | (RULE_PROBE_MISSES = 1 & (exists m : MissIndex do miss[m].state != MISS_FREE & miss[m].flow = f end))
       | (RULE_PROBE_MISSES = 0 & (exists m : MissIndex do miss[m].state = MISS_HELD & miss[m].flow = f end))
       | (exists v : VictimIndex do victim[v].state != VICTIM_FREE & victim[v].flow = f end);
end;

-- live copies of a context outside DRAM
function copies(f : Flow) : 0..8;
var
  n : 0..8;
begin
  n := 0;
  for w : WayIndex do
    if live_way(w) & way[w].flow = f then
      n := n + 1;
    end;
  end;
  for m : MissIndex do
    if miss[m].state = MISS_HELD & miss[m].flow = f then
      n := n + 1;
    end;
  end;
  for v : VictimIndex do
    if victim[v].state = VICTIM_WRITING & victim[v].flow = f then
      n := n + 1;
    end;
  end;
  for i : 0..CHANNEL-1 do
    if i < response_count then
      if (response_queue[i].kind = RSP_FOUND | response_queue[i].kind = RSP_NEW) & response_queue[i].flow = f then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- ============================================================================
-- Table locks
-- ============================================================================

-- lookups lock both buckets of the flow, write-backs and deletes the bucket
-- of their slot
function request_locks(r : Request; b : Bucket) : boolean;
begin
  if r.kind = REQ_LOOKUP then
    return bucket_of(r.flow, 0) = b | bucket_of(r.flow, 1) = b;
  end;
  return r.slot = b;
end;

function locked(b : Bucket) : boolean;
begin
  return (exists o : OpIndex do
            operation[o].phase != OP_FREE & operation[o].locked & request_locks(operation[o].request, b)
          end)
       | (kick.phase != KICK_IDLE & kick.target = b)
       | (sweep.phase != SWEEP_IDLE & sweep.slot = b);
end;

function request_blocked(i : Position) : boolean;
begin
  return exists b : Bucket do request_locks(request_queue[i], b) & locked(b) end;
end;

-- An earlier request that needs one of the same buckets waits in a lock wait
-- of its own, so the later one waits for it.
function request_behind(i : Position) : boolean;
begin
  return exists j : Position do
           j < i & exists b : Bucket do
             request_locks(request_queue[j], b) & request_locks(request_queue[i], b)
           end
         end;
end;

procedure free_op(o : OpIndex);
begin
  undefine operation[o];
  operation[o].phase := OP_FREE;
end;

procedure clear_access(var a : Access);
begin
  a.read_signature := false;
  a.read_slot := false;
  a.write_signature := false;
  a.write_slot := false;
end;

function access_idle(a : Access) : boolean;
begin
  return !a.read_signature & !a.read_slot & !a.write_signature & !a.write_slot;
end;

-- ============================================================================
-- Start states
-- ============================================================================

procedure reset_common();
begin
  for w : WayIndex do
    free_way(w);
  end;
  for m : MissIndex do
    free_miss(m);
  end;
  for v : VictimIndex do
    free_victim(v);
  end;
  request_count := 0;
  undefine request_queue;
  response_count := 0;
  undefine response_queue;
  tcp_count := 0;
  undefine tcp_queue;
  for o : OpIndex do
    free_op(o);
  end;
  undefine kick;
  kick.phase := KICK_IDLE;
  undefine sweep;
  sweep.phase := SWEEP_IDLE;
  for b : Bucket do
    signature[b].valid := false;
    undefine signature[b].owner;
    undefine signature[b].written;
    undefine context[b];
  end;
  for f : Flow do
    arrived[f] := 0;
    park_budget[f] := 1 - f;
    close_budget[f] := 1;
    release_wanted[f] := false;
    expected[f] := 0;
    updates[f] := 0;
    alive[f] := false;
    failed[f] := false;
  end;
  sweep_budget := 1;
  read_budget := 1;
  fail_budget := 1;
end;

startstate "empty table"
begin
  reset_common();
end;

-- write-backs fail only from the empty table, to keep the run short
startstate "shared bucket taken, kick-out needed"
begin
  reset_common();
  fail_budget := 0;
  signature[1].valid := true;
  signature[1].owner := 0;
  signature[1].written := true;
  context[1] := 0;
  alive[0] := true;
  signature[BUCKETS-1].valid := true;
  signature[BUCKETS-1].owner := FLOWS;
  signature[BUCKETS-1].written := true;
  context[BUCKETS-1] := 0;
end;

-- ============================================================================
-- Cache: packet lookup
-- ============================================================================

-- every record is a SYN or UDP packet and may insert its flow
ruleset f : Flow do
  rule "packet lookup"
    arrived[f] < packets_of(f)
  ==>
  var
    s    : Sequence;
    done : boolean;
  begin
    s := arrived[f];
    done := false;

    -- hit
    for w : WayIndex do
      if !done & (way[w].state = WAY_VALID | way[w].state = WAY_CLOSING) & way[w].flow = f then
        send_tcp(f, s, true, w);
        way[w].pins := way[w].pins + 1;
        done := true;
      elsif !done & way[w].state = WAY_PARKED & way[w].flow = f then
        list_push(way[w].waiting, s);
        done := true;
      end;
    end;

    -- outstanding miss
    for m : MissIndex do
      if !done & miss[m].state != MISS_FREE & miss[m].flow = f then
        list_push(miss[m].waiting, s);
        done := true;
      end;
    end;

    -- Take back from the victim buffer. The way installs dirty: the
    -- write-back of the entry, queued ahead, carries the same context, but
    -- it can fail, and the next eviction then writes the context again.
    for v : VictimIndex do
      if !done & victim[v].state = VICTIM_WRITING & victim[v].flow = f then
        for m : MissIndex do
          if !done & miss[m].state = MISS_FREE then
            miss[m].state := MISS_HELD;
            miss[m].flow := f;
            miss[m].slot := victim[v].slot;
            miss[m].data := victim[v].data;
            miss[m].dirty := true;
            list_push(miss[m].waiting, s);
            victim[v].state := VICTIM_DRAINED;
            undefine victim[v].data;
            done := true;
          end;
        end;
      end;
    end;

    -- new miss
    if !done & request_count < CHANNEL then
      for m : MissIndex do
        if !done & miss[m].state = MISS_FREE then
          miss[m].state := MISS_LOOKUP;
          miss[m].flow := f;
          list_push(miss[m].waiting, s);
          send_lookup(f, m);
          done := true;
        end;
      end;
    end;

    -- no miss entry: the lookup stalls
    if done then
      arrived[f] := arrived[f] + 1;
    end;
  end;
end;

-- ============================================================================
-- Cache: responses from the table
-- ============================================================================

rule "table response"
  response_count > 0
==>
var
  r     : Response;
  m     : MissIndex;
  found : boolean;
begin
  r := response_queue[0];
  take_response();
  switch r.kind
  case RSP_FOUND, RSP_NEW:
    m := r.miss;
    if miss[m].state != MISS_LOOKUP | miss[m].flow != r.flow then
      error "unexpected lookup response";
    end;
    -- a NEW slot in DRAM holds no context yet, so a NEW fill installs dirty
    miss[m].state := MISS_HELD;
    miss[m].slot := r.slot;
    miss[m].data := r.data;
    miss[m].dirty := RULE_NEW_DIRTY = 1 & r.kind = RSP_NEW;
  case RSP_REFUSED:
    m := r.miss;
    if miss[m].state != MISS_LOOKUP | miss[m].flow != r.flow then
      error "unexpected refusal";
    end;
    miss[m].state := MISS_NOFLOW;
  case RSP_WRITE_ACK:
    if victim[r.entry].state = VICTIM_FREE | victim[r.entry].flow != r.flow then
      error "unexpected write-back acknowledge";
    end;
    free_victim(r.entry);
  case RSP_DELETE_ACK:
    found := false;
    for w : WayIndex do
      if !found & way[w].state = WAY_DELETING & way[w].flow = r.flow then
        free_way(w);
        found := true;
      end;
    end;
    if !found then
      error "unexpected delete acknowledge";
    end;
  end;
end;

-- Only the record whose lookup was refused is delivered without a flow; the
-- next record repeats the lookup.
ruleset m : MissIndex do
  rule "deliver refused record"
    miss[m].state = MISS_NOFLOW
    & (miss[m].waiting.count = 1 | request_count < CHANNEL)
  ==>
  var
    f : Flow;
  begin
    f := miss[m].flow;
    send_tcp(f, miss[m].waiting.item[0], false, 0);
    if miss[m].waiting.count = 1 then
      free_miss(m);
    else
      for i : 0..PACKETS-2 do
        if i + 1 < miss[m].waiting.count then
          miss[m].waiting.item[i] := miss[m].waiting.item[i + 1];
        end;
      end;
      miss[m].waiting.count := miss[m].waiting.count - 1;
      undefine miss[m].waiting.item[miss[m].waiting.count];
      miss[m].state := MISS_LOOKUP;
      send_lookup(f, m);
    end;
  end;
end;

-- ============================================================================
-- Cache: fill, eviction, close
-- ============================================================================

ruleset m : MissIndex; w : WayIndex do
  rule "install"
    miss[m].state = MISS_HELD & way[w].state = WAY_FREE
  ==>
  begin
    way[w].state := WAY_VALID;
    way[w].flow := miss[m].flow;
    way[w].slot := miss[m].slot;
    way[w].data := miss[m].data;
    way[w].dirty := miss[m].dirty;
    way[w].pins := 0;
    replay(miss[m].waiting, miss[m].flow, w);
    free_miss(m);
  end;
end;

-- A clean victim takes an entry too, so that a lookup can take it back, and
-- its write-back request is acknowledged on chip at the head of the queue.
ruleset w : WayIndex do
  rule "evict"
    way[w].state = WAY_VALID & way[w].pins = 0 & request_count < CHANNEL
    & (exists v : VictimIndex do victim[v].state = VICTIM_FREE end)
  ==>
  var
    r    : Request;
    done : boolean;
  begin
    done := false;
    for v : VictimIndex do
      if !done & victim[v].state = VICTIM_FREE then
        done := true;
        victim[v].state := VICTIM_WRITING;
        victim[v].flow := way[w].flow;
        victim[v].slot := way[w].slot;
        victim[v].data := way[w].data;
        victim[v].dirty := way[w].dirty;
        undefine r;
        r.kind := REQ_WRITE_BACK;
        r.flow := way[w].flow;
        r.entry := v;
        r.slot := way[w].slot;
        r.data := way[w].data;
        send_request(r);
      end;
    end;
    free_way(w);
  end;

  rule "close drained"
    way[w].state = WAY_CLOSING & way[w].pins = 0 & request_count < CHANNEL
  ==>
  var
    r : Request;
  begin
    way[w].state := WAY_DELETING;
    undefine way[w].data;
    way[w].dirty := false;
    alive[way[w].flow] := false;
    undefine r;
    r.kind := REQ_DELETE;
    r.flow := way[w].flow;
    r.slot := way[w].slot;
    send_request(r);
  end;
end;

rule "clean write-back acknowledged on chip"
  request_count > 0 & request_queue[0].kind = REQ_WRITE_BACK
  & !victim[request_queue[0].entry].dirty & response_count < CHANNEL
==>
var
  r : Request;
begin
  r := request_queue[0];
  take_request(0);
  send_response(RSP_WRITE_ACK, r, 0, 0);
end;

-- ============================================================================
-- el_tcp and el_rsm
-- ============================================================================

-- choice: 0 update, 1 update and park, 2 update and close, 3 reopen
-- writer: 0 none, 1 el_tcp, 2 el_disp, 3 el_act; each writes under the pin of
-- the packet, before its unpin
ruleset choice : 0..3; writer : 0..3 do
  rule "tcp packet"
    tcp_count > 0
    & (tcp_queue[0].tracked & (choice = 0 | writer = 1)
       & (writer > 0 | (tcp_queue[0].flow = 0 & read_budget > 0))
       | !tcp_queue[0].tracked & choice = 0 & writer = 0)
    & (choice = 0
       | (tcp_queue[0].tracked & choice = 1 & park_budget[tcp_queue[0].flow] > 0
          & way[tcp_queue[0].way].state = WAY_VALID)
       | (tcp_queue[0].tracked & choice = 2 & close_budget[tcp_queue[0].flow] > 0
          & way[tcp_queue[0].way].state = WAY_VALID)
       | (tcp_queue[0].tracked & choice = 3 & way[tcp_queue[0].way].state = WAY_CLOSING))
  ==>
  var
    p : Packet;
    w : WayIndex;
  begin
    p := tcp_queue[0];
    take_tcp();
    if p.tracked then
      w := p.way;
      if !live_way(w) | way[w].flow != p.flow then
        error "flow handle does not hold the flow";
      end;
      way[w].pins := way[w].pins - 1;
      if way[w].state = WAY_PARKED then
        if RULE_RETURN_LIST = 1 then
          list_push(way[w].returned, p.seq);
        else
          list_push(way[w].waiting, p.seq);
        end;
      else
        if p.seq != expected[p.flow] then
          error "packet out of flow order";
        end;
        expected[p.flow] := expected[p.flow] + 1;
        if way[w].data != updates[p.flow] then
          error "lost context update";
        end;
        switch writer
        case 1:
          way[w].data := way[w].data + 1;
          way[w].dirty := true;
          updates[p.flow] := updates[p.flow] + 1;
        case 2:
          way[w].data := way[w].data + 1;
          way[w].dirty := true;
          updates[p.flow] := updates[p.flow] + 1;
        case 3:
          way[w].data := way[w].data + 1;
          way[w].dirty := true;
          updates[p.flow] := updates[p.flow] + 1;
        else
          read_budget := 0;
        end;
        switch choice
        case 1:
          way[w].state := WAY_PARKED;
          park_budget[p.flow] := 0;
          release_wanted[p.flow] := true;
        case 2:
          way[w].state := WAY_CLOSING;
          close_budget[p.flow] := 0;
        case 3:
          way[w].state := WAY_VALID;
        else
        end;
      end;
    else
      if p.seq != expected[p.flow] then
        error "untracked packet out of flow order";
      end;
      expected[p.flow] := expected[p.flow] + 1;
    end;
  end;
end;

-- held segments return through el_tcp, then the flow unparks
ruleset w : WayIndex do
  rule "release held segments"
    way[w].state = WAY_PARKED & release_wanted[way[w].flow]
    & (RULE_UNPARK_DRAINED = 0 | way[w].pins = 0)
  ==>
  var
    f : Flow;
  begin
    f := way[w].flow;
    if way[w].data != updates[f] then
      error "lost context update at release";
    end;
    way[w].data := way[w].data + 1;
    updates[f] := updates[f] + 1;
    way[w].dirty := true;
    release_wanted[f] := false;
    way[w].state := WAY_VALID;
    replay(way[w].returned, f, w);
    replay(way[w].waiting, f, w);
  end;
end;

-- ============================================================================
-- Table: request acceptance
-- ============================================================================

ruleset i : Position; o : OpIndex do
  rule "table accept"
    i < request_count & operation[o].phase = OP_FREE
    & (RULE_IN_ORDER_ACCEPT = 0 | !request_behind(i))
    & !(request_queue[i].kind = REQ_WRITE_BACK & !victim[request_queue[i].entry].dirty)
    & !request_blocked(i)
  ==>
  var
    r : Request;
  begin
    r := request_queue[i];
    take_request(i);
    operation[o].request := r;
    operation[o].locked := true;
    clear_access(operation[o].access);
    switch r.kind
    case REQ_LOOKUP:
      operation[o].phase := OP_SIGNATURE;
      operation[o].access.read_signature := true;
    case REQ_WRITE_BACK:
      if !signature[r.slot].valid | signature[r.slot].owner != r.flow then
        error "write-back to a slot the flow does not own";
      end;
      operation[o].phase := OP_WRITE;
      operation[o].access.write_slot := true;
    case REQ_DELETE:
      if !signature[r.slot].valid | signature[r.slot].owner != r.flow then
        error "delete of a slot the flow does not own";
      end;
      operation[o].phase := OP_WRITE;
      operation[o].access.write_signature := true;
    end;
    if RULE_LOCK_UNTIL_ACK = 0 & r.kind != REQ_LOOKUP then
      operation[o].locked := false;
    end;
  end;
end;

-- ============================================================================
-- Table: DRAM accesses, served in any order
-- ============================================================================

procedure finish_op(o : OpIndex; kind : ResponseKind; slot : Bucket; data : Count);
begin
  send_response(kind, operation[o].request, slot, data);
  free_op(o);
end;

ruleset o : OpIndex do
  rule "dram read signatures"
    operation[o].phase = OP_SIGNATURE & operation[o].access.read_signature
  ==>
  var
    f     : Flow;
    hit   : boolean;
    space : boolean;
    b     : Bucket;
  begin
    f := operation[o].request.flow;
    operation[o].access.read_signature := false;
    hit := false;
    space := false;
    for s : Side do
      b := bucket_of(f, s);
      if !hit & signature[b].valid & signature[b].owner = f then
        hit := true;
        operation[o].slot := b;
      end;
    end;
    if hit then
      operation[o].phase := OP_SLOT;
      operation[o].access.read_slot := true;
    else
      for s : Side do
        b := bucket_of(f, s);
        if !space & !signature[b].valid then
          space := true;
          operation[o].slot := b;
        end;
      end;
      if space then
        operation[o].phase := OP_INSERT;
        operation[o].access.write_signature := true;
        operation[o].access.write_slot := true;
      else
        operation[o].phase := OP_KICK;
      end;
    end;
  end;

  -- An entry whose context half was not written answers NEW in place with a
  -- zero context: the flow lost its state, which only a failed write-back
  -- may cause.
  rule "dram read slot"
    operation[o].phase = OP_SLOT & operation[o].access.read_slot & response_count < CHANNEL
  ==>
  var
    f : Flow;
    b : Bucket;
  begin
    f := operation[o].request.flow;
    b := operation[o].slot;
    if RULE_WRITTEN_BIT = 1 & !signature[b].written then
      if !failed[f] then
        error "context lost without a failed write";
      end;
      failed[f] := false;
      updates[f] := 0;
      finish_op(o, RSP_NEW, b, 0);
    else
      finish_op(o, RSP_FOUND, b, context[b]);
    end;
  end;

  rule "dram insert signature"
    operation[o].phase = OP_INSERT & operation[o].access.write_signature
  ==>
  begin
    signature[operation[o].slot].valid := true;
    signature[operation[o].slot].owner := operation[o].request.flow;
    signature[operation[o].slot].written := false;
    operation[o].access.write_signature := false;
  end;

  rule "dram insert slot"
    operation[o].phase = OP_INSERT & operation[o].access.write_slot
  ==>
  begin
    -- key half only, the context half keeps what an earlier flow left
    operation[o].access.write_slot := false;
  end;

  rule "insert acknowledged"
    operation[o].phase = OP_INSERT & access_idle(operation[o].access) & response_count < CHANNEL
  ==>
  var
    f : Flow;
  begin
    f := operation[o].request.flow;
    updates[f] := 0;
    alive[f] := true;
    failed[f] := false;
    finish_op(o, RSP_NEW, operation[o].slot, 0);
  end;

  -- The entry write follows the context write and sets the written bit.
  rule "dram write-back"
    operation[o].phase = OP_WRITE & operation[o].access.write_slot & response_count < CHANNEL
  ==>
  var
    r : Request;
  begin
    r := operation[o].request;
    context[r.slot] := r.data;
    signature[r.slot].written := true;
    failed[r.flow] := false;
    finish_op(o, RSP_WRITE_ACK, 0, 0);
  end;

  -- Every attempt of the context write failed: the entry is written with
  -- the written bit clear and keeps its slot, and the context half holds
  -- anything. The acknowledge is the same. Only a first write-back fails,
  -- whose context half holds an earlier flow's data, and only in a run in
  -- which every packet is written and flow 1 is never closed, to keep the
  -- run short.
  rule "dram write-back fails"
    operation[o].phase = OP_WRITE & operation[o].access.write_slot & response_count < CHANNEL
    & fail_budget > 0 & operation[o].request.flow = 1
    & !signature[operation[o].request.slot].written & read_budget > 0
    & close_budget[1] > 0
  ==>
  var
    r : Request;
  begin
    r := operation[o].request;
    fail_budget := 0;
    read_budget := 0;
    close_budget[1] := 0;
    failed[r.flow] := true;
    undefine context[r.slot];
    if RULE_FAILED_KEEPS = 1 then
      signature[r.slot].written := false;
    else
      signature[r.slot].valid := false;
      undefine signature[r.slot].owner;
      undefine signature[r.slot].written;
    end;
    finish_op(o, RSP_WRITE_ACK, 0, 0);
  end;

  rule "dram delete"
    operation[o].phase = OP_WRITE & operation[o].access.write_signature & response_count < CHANNEL
  ==>
  var
    r : Request;
  begin
    r := operation[o].request;
    signature[r.slot].valid := false;
    undefine signature[r.slot].owner;
    undefine signature[r.slot].written;
    undefine context[r.slot];
    finish_op(o, RSP_DELETE_ACK, 0, 0);
  end;
end;

-- ============================================================================
-- Table: kick-out engine
-- ============================================================================

-- Path search, path lock and probe form one step: the engine locks the path
-- buckets first and reads their signatures and probes the cache under the lock.
ruleset o : OpIndex do
  rule "kick-out start"
    operation[o].phase = OP_KICK & kick.phase = KICK_IDLE & response_count < CHANNEL
  ==>
  var
    f     : Flow;
    b     : Bucket;
    a     : Bucket;
    v     : Owner;
    found : boolean;
  begin
    f := operation[o].request.flow;
    found := false;
    for s : Side do
      b := bucket_of(f, s);
      if !found & signature[b].valid then
        v := signature[b].owner;
        a := other_bucket(v, b);
        if a != b & !signature[a].valid & !locked(a) & (RULE_KICK_PROBE = 0 | !on_chip(v)) then
          found := true;
          kick.phase := KICK_READ;
          kick.op := o;
          kick.victim := v;
          kick.source := b;
          kick.target := a;
          clear_access(kick.access);
          kick.access.read_slot := true;
        end;
      end;
    end;
    if !found then
      finish_op(o, RSP_REFUSED, 0, 0);
    end;
  end;
end;

rule "kick-out read victim"
  kick.phase = KICK_READ
==>
begin
  -- a move copies the slot and the entry whole, the written bit with them
  kick.written := signature[kick.source].written;
  if kick.written then
    kick.data := context[kick.source];
  end;
  kick.access.read_slot := false;
  kick.phase := KICK_WRITE;
  kick.access.write_signature := true;
  kick.access.write_slot := true;
end;

rule "kick-out write signature"
  kick.phase = KICK_WRITE & kick.access.write_signature
==>
begin
  signature[kick.target].valid := true;
  signature[kick.target].owner := kick.victim;
  signature[kick.target].written := kick.written;
  kick.access.write_signature := false;
end;

rule "kick-out write slot"
  kick.phase = KICK_WRITE & kick.access.write_slot
==>
begin
  if kick.written then
    context[kick.target] := kick.data;
  else
    undefine context[kick.target];
  end;
  kick.access.write_slot := false;
end;

-- the freed source slot is taken by the waiting insert
rule "kick-out done"
  kick.phase = KICK_WRITE & access_idle(kick.access)
==>
var
  o : OpIndex;
begin
  o := kick.op;
  operation[o].slot := kick.source;
  operation[o].phase := OP_INSERT;
  operation[o].access.write_signature := true;
  operation[o].access.write_slot := true;
  undefine kick;
  kick.phase := KICK_IDLE;
end;

-- ============================================================================
-- Table: aging sweep
-- ============================================================================

ruleset b : Bucket do
  rule "sweep start"
    sweep.phase = SWEEP_IDLE & sweep_budget > 0 & !locked(b)
  ==>
  begin
    sweep_budget := 0;
    sweep.phase := SWEEP_READ;
    sweep.slot := b;
    clear_access(sweep.access);
    sweep.access.read_signature := true;
  end;
end;

-- an expired entry without held segments is deleted when the probe misses
rule "sweep read signature"
  sweep.phase = SWEEP_READ
==>
var
  b : Bucket;
begin
  b := sweep.slot;
  if signature[b].valid & signature[b].owner != FLOWS then
    sweep.flow := signature[b].owner;
    if RULE_SWEEP_PROBE = 0 | !on_chip(sweep.flow) then
      sweep.phase := SWEEP_WRITE;
      sweep.access.read_signature := false;
      sweep.access.write_signature := true;
      return;
    end;
  end;
  undefine sweep;
  sweep.phase := SWEEP_IDLE;
end;

rule "sweep delete"
  sweep.phase = SWEEP_WRITE
==>
begin
  signature[sweep.slot].valid := false;
  undefine signature[sweep.slot].owner;
  undefine signature[sweep.slot].written;
  undefine context[sweep.slot];
  alive[sweep.flow] := false;
  failed[sweep.flow] := false;
  undefine sweep;
  sweep.phase := SWEEP_IDLE;
end;

-- ============================================================================
-- Completion
-- ============================================================================

function quiet() : boolean;
begin
  return (forall f : Flow do expected[f] = packets_of(f) end)
       & request_count = 0 & response_count = 0 & tcp_count = 0
       & (forall o : OpIndex do operation[o].phase = OP_FREE end)
       & kick.phase = KICK_IDLE & sweep.phase = SWEEP_IDLE
       & (forall m : MissIndex do miss[m].state = MISS_FREE end)
       & (forall w : WayIndex do way[w].state = WAY_FREE | way[w].state = WAY_VALID end)
       & (forall v : VictimIndex do victim[v].state = VICTIM_FREE end);
end;

rule "idle"
  quiet()
==>
begin
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "single owner"
  forall f : Flow do copies(f) <= 1 end;

invariant "owner slot holds the flow"
  forall w : WayIndex do
    live_way(w) -> (signature[way[w].slot].valid & signature[way[w].slot].owner = way[w].flow)
  end
  & forall m : MissIndex do
    miss[m].state = MISS_HELD
      -> (signature[miss[m].slot].valid & signature[miss[m].slot].owner = miss[m].flow)
  end
  & forall v : VictimIndex do
    victim[v].state = VICTIM_WRITING
      -> (signature[victim[v].slot].valid & signature[victim[v].slot].owner = victim[v].flow)
  end;

invariant "one slot per flow"
  forall f : Flow do
    forall a : Bucket do
      forall b : Bucket do
        (a != b & signature[a].valid & signature[b].valid & signature[a].owner = f & signature[b].owner = f)
          -> ((kick.phase != KICK_IDLE & kick.victim = f)
              | exists o : OpIndex do
                  operation[o].phase = OP_INSERT & operation[o].access.write_signature
                  & (operation[o].slot = a | operation[o].slot = b)
                end)
      end
    end
  end;

invariant "resting context is current"
  forall f : Flow do
    (alive[f] & copies(f) = 0
     & !(exists v : VictimIndex do victim[v].state != VICTIM_FREE & victim[v].flow = f end)
     & !(exists o : OpIndex do operation[o].phase = OP_WRITE & operation[o].request.flow = f end))
      -> (exists b : Bucket do
            signature[b].valid & signature[b].owner = f
            & ((signature[b].written & !isundefined(context[b]) & context[b] = updates[f])
               | (!signature[b].written & failed[f]))
          end)
  end;

liveness "every packet is delivered and the block drains"
  quiet();
