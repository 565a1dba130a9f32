-- sizes and switches
const
  NUM_SOCKETS: 3;
  NUM_LINES: 2;
  NUM_VALUES: 3;
  NET_SLOTS: 10;
  HOME_OF_LINE1: 0;
  EV_ID: NUM_SOCKETS;
  SN_ID: NUM_SOCKETS + 1;
  KEY_MAX: 16777215;

  -- protocol fixes; false gives the flows as first written
  SNOOP_SEES_CD_WB: true;
  EVICT_WAITS_ON_SNOOP: true;
  CLEAN_UNIQUE_TAKES_M: true;
  SHARED_TAKES_OWNER: true;

  -- cd requests in one run
  REQUEST_BUDGET: 2;

type
  Socket: 0..NUM_SOCKETS-1;
  Line: 0..NUM_LINES-1;
  Value: 0..NUM_VALUES-1;
  Entry: 0..NUM_SOCKETS+1;
  Slot: 0..NET_SLOTS-1;
  Cstate: enum { I, S, E, O, M };
  Opcode: enum {
    RD_SHARED, RD_UNIQUE, CLEAN_UNIQUE, WB_DIRTY, WB_CLEAN,
    SNP_SHARED, SNP_UNIQUE, SNP_INV,
    GRANT, COMP, WR_GO, ACK, SNP_RESP, DATA
  };
  Port: enum { TO_CD, TO_RT, TO_HOME, TO_HN };

  Message: record
    opcode: Opcode;
    line: Line;
    src: Socket;
    dst: Socket;
    port: Port;
    entry: Entry;
    state: Cstate;
    data: Value;
  end;

  Cache: record
    state: Cstate;
    data: Value;
    read_pending: boolean;
    read_op: Opcode;
    wb_pending: boolean;
    wb_op: Opcode;
    wb_data: Value;
  end;

  RtState: enum { RT_IDLE, RT_RD_WAIT, RT_RD_ACK, RT_WB_GO, RT_WB_COMP, RT_WBC_COMP };
  Requester: record
    state: RtState;
    op: Opcode;
    data: Value;
  end;

  SfRecord: record
    valid: boolean;
    in_vb: boolean;
    present: array [Socket] of boolean;
    owner_valid: boolean;
    owner: Socket;
    bridge_state: Cstate;
  end;

  Gather: record
    pending: array [Socket] of boolean;
    keep: array [Socket] of boolean;
    dirty: boolean;
    data: Value;
    owner_o: boolean;
  end;

  HtState: enum { HT_IDLE, HT_PARKED, HT_GO, HT_HN_WAIT, HT_SNOOP, HT_ACK_WAIT, HT_WB_DATA, HT_WB_HN };
  Home: record
    state: HtState;
    op: Opcode;
    hn_state: Cstate;
    data: Value;
    gather: Gather;
    wb_state: Cstate;
  end;

  EvState: enum { EV_IDLE, EV_PARKED, EV_GO, EV_SNOOP, EV_HN };
  Eviction: record
    state: EvState;
    gather: Gather;
  end;

  SnState: enum { SN_IDLE, SN_WAIT, SN_GATHER };
  DieSnoop: record
    state: SnState;
    op: Opcode;
    gather: Gather;
  end;

  Sequencer: record
    busy: boolean;
    owner: Entry;
    queue: array [0..NUM_SOCKETS-1] of Entry;
    count: 0..NUM_SOCKETS;
  end;

  HomeNode: record
    memory: Value;
    bridge: Cstate;
    busy: boolean;
    op: Opcode;
    acks_owed: 0..NET_SLOTS;
  end;

var
  net: array [Slot] of Message;
  cache: array [Socket] of array [Line] of Cache;
  rt: array [Socket] of array [Line] of Requester;
  rec: array [Line] of SfRecord;
  ht: array [Socket] of array [Line] of Home;
  ev: array [Line] of Eviction;
  sn: array [Line] of DieSnoop;
  seq: array [Line] of Sequencer;
  hn: array [Line] of HomeNode;
  latest: array [Line] of Value;
  budget: 0..REQUEST_BUDGET;

-- helpers
function HomeOf(line: Line): Socket;
begin
  if line = 0 then
    return 0;
  else
    return HOME_OF_LINE1;
  endif;
end;

function IsRead(op: Opcode): boolean;
begin
  return op = RD_SHARED | op = RD_UNIQUE | op = CLEAN_UNIQUE;
end;

function IsRequest(op: Opcode): boolean;
begin
  return IsRead(op) | op = WB_DIRTY | op = WB_CLEAN;
end;

function IsSnoop(op: Opcode): boolean;
begin
  return op = SNP_SHARED | op = SNP_UNIQUE | op = SNP_INV;
end;

function Used(i: Slot): boolean;
begin
  return !isundefined(net[i].opcode);
end;

function Make(op: Opcode; line: Line; src: Socket; dst: Socket; port: Port): Message;
var m: Message;
begin
  undefine m;
  m.opcode := op;
  m.line := line;
  m.src := src;
  m.dst := dst;
  m.port := port;
  return m;
end;

-- the network is kept sorted, so one multiset of messages is one state
function OpIndex(op: Opcode): 0..15;
var n: 0..15;
begin
  n := 0;
  for x: Opcode do
    if x = op then
      return n;
    endif;
    n := n + 1;
  end;
  return n;
end;

function StateIndex(state: Cstate): 0..7;
var n: 0..7;
begin
  n := 0;
  for x: Cstate do
    if x = state then
      return n;
    endif;
    n := n + 1;
  end;
  return n;
end;

function PortIndex(port: Port): 0..3;
begin
  switch port
    case TO_CD: return 0;
    case TO_RT: return 1;
    case TO_HOME: return 2;
    else return 3;
  endswitch;
end;

function Key(m: Message): 0..KEY_MAX;
var k: 0..KEY_MAX;
begin
  if isundefined(m.opcode) then
    return KEY_MAX;
  endif;
  k := OpIndex(m.opcode);
  k := k * 2 + m.line;
  k := k * 4 + m.src;
  k := k * 4 + m.dst;
  k := k * 4 + PortIndex(m.port);
  if isundefined(m.entry) then
    k := k * 8;
  else
    k := k * 8 + m.entry + 1;
  endif;
  if isundefined(m.state) then
    k := k * 8;
  else
    k := k * 8 + StateIndex(m.state) + 1;
  endif;
  if isundefined(m.data) then
    k := k * 4;
  else
    k := k * 4 + m.data + 1;
  endif;
  return k;
end;

procedure Post(m: Message);
var key: 0..KEY_MAX;
    at: 0..NET_SLOTS;
begin
  if Used(NET_SLOTS-1) then
    error "network full";
  endif;
  key := Key(m);
  at := 0;
  while at < NET_SLOTS-1 & Used(at) & Key(net[at]) <= key do
    at := at + 1;
  end;
  for k := NET_SLOTS-1 to 1 by -1 do
    if k > at & Used(k-1) then
      net[k] := net[k-1];
    endif;
  end;
  net[at] := m;
end;

procedure Take(i: Slot);
begin
  for k := 0 to NET_SLOTS-2 do
    if k >= i then
      net[k] := net[k+1];
    endif;
  end;
  undefine net[NET_SLOTS-1];
end;

procedure PostData(op: Opcode; line: Line; src: Socket; dst: Socket; port: Port; entry: Entry;
                   state: Cstate; value: Value);
var m: Message;
begin
  m := Make(op, line, src, dst, port);
  m.entry := entry;
  m.state := state;
  m.data := value;
  Post(m);
end;

procedure PostState(op: Opcode; line: Line; src: Socket; dst: Socket; port: Port; entry: Entry;
                    state: Cstate);
var m: Message;
begin
  m := Make(op, line, src, dst, port);
  m.entry := entry;
  m.state := state;
  Post(m);
end;

procedure PostBare(op: Opcode; line: Line; src: Socket; dst: Socket; port: Port; entry: Entry);
var m: Message;
begin
  m := Make(op, line, src, dst, port);
  m.entry := entry;
  Post(m);
end;

procedure CheckFill(line: Line; value: Value);
begin
  assert value = latest[line] "read returned stale data";
end;

-- snoop answer of one moesi cache
function SnoopNext(op: Opcode; state: Cstate): Cstate;
begin
  if op = SNP_SHARED then
    switch state
      case M, O: return O;
      case E, S: return S;
      else return I;
    endswitch;
  else
    return I;
  endif;
end;

function SnoopGivesData(state: Cstate): boolean;
begin
  return state = M | state = O;
end;

-- sequencer
procedure SeqStart(line: Line; id: Entry);
begin
  if id = EV_ID then
    ev[line].state := EV_GO;
  else
    ht[id][line].state := HT_GO;
  endif;
end;

procedure SeqLookup(line: Line; id: Entry);
begin
  if !seq[line].busy then
    seq[line].busy := true;
    seq[line].owner := id;
    SeqStart(line, id);
  else
    seq[line].queue[seq[line].count] := id;
    seq[line].count := seq[line].count + 1;
    if id = EV_ID then
      ev[line].state := EV_PARKED;
    else
      ht[id][line].state := HT_PARKED;
    endif;
  endif;
end;

procedure SeqRelease(line: Line);
var next: Entry;
begin
  assert seq[line].busy "release of a free line";
  seq[line].busy := false;
  undefine seq[line].owner;
  if seq[line].count > 0 then
    next := seq[line].queue[0];
    for k := 1 to NUM_SOCKETS-1 do
      if k < seq[line].count then
        seq[line].queue[k-1] := seq[line].queue[k];
      endif;
    end;
    seq[line].count := seq[line].count - 1;
    undefine seq[line].queue[seq[line].count];
    seq[line].busy := true;
    seq[line].owner := next;
    SeqStart(line, next);
  endif;
end;

function OwnerIs(line: Line; id: Entry): boolean;
begin
  return seq[line].busy & seq[line].owner = id;
end;

-- snoop filter
function VictimBufferFull(home: Socket): boolean;
begin
  return exists l: Line do HomeOf(l) = home & rec[l].valid & rec[l].in_vb endexists;
end;

procedure RecordAlloc(line: Line);
begin
  if !rec[line].valid then
    rec[line].valid := true;
    rec[line].in_vb := false;
    for p: Socket do
      rec[line].present[p] := false;
    end;
    rec[line].owner_valid := false;
    undefine rec[line].owner;
    rec[line].bridge_state := I;
  endif;
end;

procedure RecordFree(line: Line);
begin
  undefine rec[line];
  rec[line].valid := false;
end;

procedure GatherClear(var g: Gather);
begin
  undefine g;
  for p: Socket do
    g.pending[p] := false;
    g.keep[p] := false;
  end;
  g.dirty := false;
  g.owner_o := false;
end;

function GatherDone(g: Gather): boolean;
begin
  return forall p: Socket do !g.pending[p] endforall;
end;

procedure GatherTake(var g: Gather; m: Message);
begin
  assert g.pending[m.src] "snoop response nobody waits for";
  g.pending[m.src] := false;
  g.keep[m.src] := m.state != I;
  if m.state = O then
    g.owner_o := true;
  endif;
  if !isundefined(m.data) then
    g.dirty := true;
    g.data := m.data;
  endif;
end;

-- home tracker read: snoops done, grant the requester
procedure HtGrant(r: Socket; line: Line);
var h: Socket;
    others: boolean;
    grant: Cstate;
    value: Value;
begin
  h := HomeOf(line);
  alias t: ht[r][line] do
    others := false;
    for p: Socket do
      if p != r & p != h & t.gather.keep[p] then
        others := true;
      endif;
    end;
    if t.gather.dirty then
      value := t.gather.data;
    else
      value := t.data;
    endif;

    if t.op = RD_SHARED then
      if !others & (t.hn_state = E | t.hn_state = M) then
        if t.gather.dirty then
          grant := M;
        else
          grant := E;
        endif;
      elsif SHARED_TAKES_OWNER & t.gather.dirty & !t.gather.owner_o then
        -- the old owner kept no copy, so the reader must take the dirty data as owner
        grant := O;
      else
        grant := S;
      endif;
    else
      if t.gather.dirty | t.hn_state = M then
        grant := M;
      else
        grant := E;
      endif;
    endif;

    if t.op = CLEAN_UNIQUE & rec[line].valid & rec[line].present[r] then
      if !CLEAN_UNIQUE_TAKES_M then
        grant := E;
      endif;
      PostState(COMP, line, h, r, TO_RT, r, grant);
    else
      PostData(GRANT, line, h, r, TO_RT, r, grant, value);
    endif;
    t.wb_state := grant;
    t.state := HT_ACK_WAIT;
  endalias;
end;

-- eviction: peers invalidated, tell the home node
procedure EvToHn(line: Line);
var h: Socket;
begin
  h := HomeOf(line);
  for p: Socket do
    rec[line].present[p] := false;
  end;
  rec[line].owner_valid := false;
  undefine rec[line].owner;
  if ev[line].gather.dirty then
    PostData(WB_DIRTY, line, h, h, TO_HN, EV_ID, I, ev[line].gather.data);
    ev[line].state := EV_HN;
  elsif rec[line].bridge_state != I then
    PostState(WB_CLEAN, line, h, h, TO_HN, EV_ID, I);
    ev[line].state := EV_HN;
  else
    RecordFree(line);
    undefine ev[line];
    ev[line].state := EV_IDLE;
    SeqRelease(line);
  endif;
end;

-- on-die snoop: peers answered, write the record and answer the home node
procedure SnFinish(line: Line);
var h: Socket;
    next: Cstate;
    m: Message;
begin
  h := HomeOf(line);
  alias g: sn[line].gather do
    if sn[line].op = SNP_UNIQUE then
      next := I;
      if rec[line].valid then
        if rec[line].in_vb then
          for p: Socket do
            rec[line].present[p] := false;
          end;
          rec[line].owner_valid := false;
          undefine rec[line].owner;
          rec[line].bridge_state := I;
        else
          RecordFree(line);
        endif;
      endif;
    else
      if !rec[line].valid then
        next := I;
      else
        for p: Socket do
          rec[line].present[p] := rec[line].present[p] & g.keep[p];
        end;
        if !g.owner_o then
          rec[line].owner_valid := false;
          undefine rec[line].owner;
        endif;
        if rec[line].bridge_state = I then
          next := I;
        elsif g.owner_o then
          next := O;
        else
          next := S;
        endif;
        rec[line].bridge_state := next;
      endif;
    endif;

    m := Make(SNP_RESP, line, h, h, TO_HN);
    m.state := next;
    if g.dirty then
      m.data := g.data;
    endif;
    Post(m);
  endalias;
  undefine sn[line];
  sn[line].state := SN_IDLE;
end;

-- an on-die snoop may not pass an entry that only waits on peers
function SnBlocked(line: Line): boolean;
var id: Entry;
begin
  if !seq[line].busy then
    return false;
  endif;
  id := seq[line].owner;
  if id = EV_ID then
    return ev[line].state = EV_GO | ev[line].state = EV_SNOOP;
  elsif id < NUM_SOCKETS then
    return ht[id][line].state = HT_SNOOP | ht[id][line].state = HT_ACK_WAIT
         | ht[id][line].state = HT_WB_DATA;
  else
    return false;
  endif;
end;

startstate
begin
  undefine net;
  budget := REQUEST_BUDGET;
  for l: Line do
    latest[l] := 0;
    for s: Socket do
      undefine cache[s][l];
      cache[s][l].state := I;
      cache[s][l].read_pending := false;
      cache[s][l].wb_pending := false;
      undefine rt[s][l];
      rt[s][l].state := RT_IDLE;
      undefine ht[s][l];
      ht[s][l].state := HT_IDLE;
    end;
    RecordFree(l);
    undefine ev[l];
    ev[l].state := EV_IDLE;
    undefine sn[l];
    sn[l].state := SN_IDLE;
    undefine seq[l];
    seq[l].busy := false;
    seq[l].count := 0;
    undefine hn[l];
    hn[l].memory := 0;
    hn[l].bridge := I;
    hn[l].busy := false;
    hn[l].acks_owed := 0;
  end;
end;

-- caching domains
ruleset s: Socket; l: Line do

  -- one write per exclusive grant is enough to age every other copy
  rule "cd write"
    cache[s][l].state = E
  ==>
  begin
    latest[l] := (latest[l] + 1) % NUM_VALUES;
    cache[s][l].data := latest[l];
    cache[s][l].state := M;
  end;

  rule "cd silent drop"
    (cache[s][l].state = S | cache[s][l].state = E) & !cache[s][l].read_pending
  ==>
  begin
    cache[s][l].state := I;
    undefine cache[s][l].data;
  end;

  -- remote lines go through the requester side
  ruleset op: Opcode do
    rule "cd read"
      s != HomeOf(l) & IsRead(op) & !cache[s][l].read_pending
      & ((op != CLEAN_UNIQUE & cache[s][l].state = I)
         | (op = CLEAN_UNIQUE & !cache[s][l].wb_pending
            & (cache[s][l].state = S | cache[s][l].state = O)))
    & budget > 0
  ==>
    begin
      budget := budget - 1;
      cache[s][l].read_pending := true;
      cache[s][l].read_op := op;
      PostBare(op, l, s, s, TO_RT, s);
    end;
  end;

  rule "cd writeback dirty"
    s != HomeOf(l) & (cache[s][l].state = M | cache[s][l].state = O)
    & !cache[s][l].read_pending & !cache[s][l].wb_pending
    & budget > 0
  ==>
  begin
    budget := budget - 1;
    cache[s][l].wb_pending := true;
    cache[s][l].wb_op := WB_DIRTY;
    cache[s][l].wb_data := cache[s][l].data;
    PostData(WB_DIRTY, l, s, s, TO_RT, s, I, cache[s][l].data);
    cache[s][l].state := I;
    undefine cache[s][l].data;
  end;

  rule "cd writeback clean"
    s != HomeOf(l) & (cache[s][l].state = S | cache[s][l].state = E)
    & !cache[s][l].read_pending & !cache[s][l].wb_pending
    & budget > 0
  ==>
  begin
    budget := budget - 1;
    cache[s][l].wb_pending := true;
    cache[s][l].wb_op := WB_CLEAN;
    PostBare(WB_CLEAN, l, s, s, TO_RT, s);
    cache[s][l].state := I;
    undefine cache[s][l].data;
  end;

  -- the home socket's own domain talks to its home node directly
  rule "home cd read shared"
    s = HomeOf(l) & cache[s][l].state = I & !hn[l].busy
    & !((hn[l].bridge = E | hn[l].bridge = O | hn[l].bridge = M) & hn[l].acks_owed > 0)
    & budget > 0
  ==>
  begin
    budget := budget - 1;
    if hn[l].bridge = E | hn[l].bridge = O | hn[l].bridge = M then
      hn[l].busy := true;
      hn[l].op := RD_SHARED;
      PostBare(SNP_SHARED, l, s, s, TO_HOME, SN_ID);
    else
      if hn[l].bridge = S then
        cache[s][l].state := S;
      else
        cache[s][l].state := E;
      endif;
      cache[s][l].data := hn[l].memory;
      CheckFill(l, hn[l].memory);
    endif;
  end;

  rule "home cd read unique"
    s = HomeOf(l) & (cache[s][l].state = I | cache[s][l].state = S) & !hn[l].busy
    & !(hn[l].bridge != I & hn[l].acks_owed > 0)
    & budget > 0
  ==>
  begin
    budget := budget - 1;
    if hn[l].bridge != I then
      hn[l].busy := true;
      hn[l].op := RD_UNIQUE;
      PostBare(SNP_UNIQUE, l, s, s, TO_HOME, SN_ID);
    else
      cache[s][l].state := E;
      cache[s][l].data := hn[l].memory;
      CheckFill(l, hn[l].memory);
    endif;
  end;

  rule "home cd writeback"
    s = HomeOf(l) & (cache[s][l].state = M | cache[s][l].state = O) & !hn[l].busy
  ==>
  begin
    hn[l].memory := cache[s][l].data;
    cache[s][l].state := I;
    undefine cache[s][l].data;
  end;

  -- requester side takes a parked request once its entry is free
  rule "rt start"
    s != HomeOf(l) & rt[s][l].state = RT_IDLE
    & exists i: Slot do
        Used(i) & net[i].port = TO_RT & net[i].src = s & net[i].dst = s & net[i].line = l
        & IsRequest(net[i].opcode)
      endexists
  ==>
  var h: Socket;
      m: Message;
      any: boolean;
  begin
    h := HomeOf(l);
    for i: Slot do
      if Used(i) & net[i].port = TO_RT & net[i].src = s & net[i].dst = s & net[i].line = l
         & IsRequest(net[i].opcode) then
        m := net[i];
      endif;
    end;
    any := false;
    for i: Slot do
      if !any & net[i] = m then
        Take(i);
        any := true;
      endif;
    end;
    rt[s][l].op := m.opcode;
    if m.opcode = WB_DIRTY then
      rt[s][l].data := m.data;
      rt[s][l].state := RT_WB_GO;
      undefine cache[s][l].wb_data;
    elsif m.opcode = WB_CLEAN then
      rt[s][l].state := RT_WBC_COMP;
    else
      rt[s][l].state := RT_RD_WAIT;
    endif;
    PostBare(m.opcode, l, s, h, TO_HOME, s);
  end;

  -- an allocation of another line in the set picks this record
  rule "sf evict"
    s = HomeOf(l) & rec[l].valid & !rec[l].in_vb & !VictimBufferFull(s)
  ==>
  begin
    rec[l].in_vb := true;
    SeqLookup(l, EV_ID);
  end;

end;

-- home side entries that own their line
ruleset r: Socket; l: Line do

  rule "ht go"
    ht[r][l].state = HT_GO
  ==>
  var h: Socket;
  begin
    h := HomeOf(l);
    alias t: ht[r][l] do
      if IsRead(t.op) then
        if t.op = RD_SHARED then
          PostBare(RD_SHARED, l, h, h, TO_HN, r);
        else
          PostBare(RD_UNIQUE, l, h, h, TO_HN, r);
        endif;
        t.state := HT_HN_WAIT;
      elsif t.op = WB_DIRTY then
        PostBare(WR_GO, l, h, r, TO_RT, r);
        t.state := HT_WB_DATA;
      else
        if rec[l].valid then
          rec[l].present[r] := false;
          if rec[l].owner_valid & rec[l].owner = r then
            rec[l].owner_valid := false;
            undefine rec[l].owner;
          endif;
        endif;
        PostBare(COMP, l, h, r, TO_RT, r);
        undefine t;
        t.state := HT_IDLE;
        SeqRelease(l);
      endif;
    endalias;
  end;

end;

ruleset l: Line do

  rule "ev go"
    ev[l].state = EV_GO & !(EVICT_WAITS_ON_SNOOP & sn[l].state = SN_GATHER)
  ==>
  var h: Socket;
      any: boolean;
  begin
    h := HomeOf(l);
    GatherClear(ev[l].gather);
    any := false;
    for p: Socket do
      if rec[l].present[p] then
        ev[l].gather.pending[p] := true;
        PostBare(SNP_INV, l, h, p, TO_RT, EV_ID);
        any := true;
      endif;
    end;
    if any then
      ev[l].state := EV_SNOOP;
    else
      EvToHn(l);
    endif;
  end;

  rule "sn go"
    sn[l].state = SN_WAIT & !SnBlocked(l)
  ==>
  var h: Socket;
      any: boolean;
      id: Entry;
      m: Message;
  begin
    h := HomeOf(l);
    GatherClear(sn[l].gather);
    if seq[l].busy then
      id := seq[l].owner;
    else
      id := SN_ID;
    endif;

    if id = EV_ID & ev[l].state = EV_HN then
      -- the eviction holds the only copy, the bridge ends up invalid
      m := Make(SNP_RESP, l, h, h, TO_HN);
      m.state := I;
      if ev[l].gather.dirty then
        m.data := ev[l].gather.data;
      endif;
      Post(m);
      rec[l].bridge_state := I;
      undefine sn[l];
      sn[l].state := SN_IDLE;
    else
      if id < NUM_SOCKETS then
        if ht[id][l].state = HT_WB_HN then
          sn[l].gather.dirty := true;
          sn[l].gather.data := ht[id][l].data;
        endif;
      endif;
      any := false;
      if rec[l].valid then
        for p: Socket do
          sn[l].gather.keep[p] := rec[l].present[p];
          if rec[l].present[p] then
            if sn[l].op = SNP_UNIQUE then
              sn[l].gather.pending[p] := true;
              PostBare(SNP_UNIQUE, l, h, p, TO_RT, SN_ID);
              any := true;
            elsif rec[l].owner_valid & rec[l].owner = p then
              sn[l].gather.pending[p] := true;
              PostBare(SNP_SHARED, l, h, p, TO_RT, SN_ID);
              any := true;
            endif;
          endif;
        end;
      endif;
      if any then
        sn[l].state := SN_GATHER;
      else
        SnFinish(l);
      endif;
    endif;
  end;

end;

-- message delivery
ruleset i: Slot do

  rule "deliver"
    Used(i) & !(net[i].port = TO_RT & net[i].src = net[i].dst & IsRequest(net[i].opcode))
    & !(net[i].port = TO_HN & IsRequest(net[i].opcode) & hn[net[i].line].busy)
    & !(net[i].port = TO_HOME & net[i].src != HomeOf(net[i].line) & IsRequest(net[i].opcode)
        & ht[net[i].src][net[i].line].state = HT_ACK_WAIT)
  ==>
  var m: Message;
      l: Line;
      h: Socket;
      r: Socket;
      value: Value;
      next: Cstate;
      given: boolean;
      any: boolean;
      grant: Cstate;
      holder: boolean;
  begin
    m := net[i];
    Take(i);
    l := m.line;
    h := HomeOf(l);

    switch m.port

    case TO_CD:
      alias c: cache[m.dst][l] do
        if m.opcode = GRANT then
          if !c.read_pending then error "grant without a read"; endif;
          CheckFill(l, m.data);
          c.state := m.state;
          c.data := m.data;
          c.read_pending := false;
          undefine c.read_op;
          PostBare(ACK, l, m.dst, m.dst, TO_RT, m.dst);
        elsif m.opcode = COMP & !isundefined(m.state) then
          if !(c.read_pending & c.read_op = CLEAN_UNIQUE) then error "comp without a clean unique"; endif;
          if c.state = O then
            c.state := M;
          elsif c.state = S then
            c.state := m.state;
          else
            error "clean unique completed on a line the domain lost";
          endif;
          c.read_pending := false;
          undefine c.read_op;
          PostBare(ACK, l, m.dst, m.dst, TO_RT, m.dst);
        elsif m.opcode = COMP then
          if !c.wb_pending then error "comp without a writeback"; endif;
          c.wb_pending := false;
          undefine c.wb_op;
          undefine c.wb_data;
        else
          error "unexpected message at a caching domain";
        endif;
      endalias;

    case TO_RT:
      r := m.dst;
      alias q: rt[r][l] do
        if m.src = r then
          if m.opcode != ACK then error "unexpected die message at the requester"; endif;
          if q.state != RT_RD_ACK then error "ack with no grant outstanding"; endif;
          PostBare(ACK, l, r, h, TO_HOME, r);
          undefine q;
          q.state := RT_IDLE;
        elsif IsSnoop(m.opcode) then
          -- incoming snoop answered at once from the domain
          alias c: cache[r][l] do
            given := SnoopGivesData(c.state);
            if given then
              value := c.data;
            endif;
            next := SnoopNext(m.opcode, c.state);
            c.state := next;
            if next = I then
              undefine c.data;
            endif;
            if !given & (q.state = RT_WB_GO | q.state = RT_WB_COMP) then
              given := true;
              value := q.data;
            endif;
            if !given & SNOOP_SEES_CD_WB & !isundefined(c.wb_data) then
              given := true;
              value := c.wb_data;
            endif;
          endalias;
          if given then
            PostData(SNP_RESP, l, r, h, TO_HOME, m.entry, next, value);
          else
            PostState(SNP_RESP, l, r, h, TO_HOME, m.entry, next);
          endif;
        elsif m.opcode = GRANT then
          if q.state != RT_RD_WAIT then error "grant at an idle requester"; endif;
          PostData(GRANT, l, r, r, TO_CD, r, m.state, m.data);
          q.state := RT_RD_ACK;
        elsif m.opcode = COMP then
          if q.state = RT_RD_WAIT then
            if q.op != CLEAN_UNIQUE then error "dataless comp for a read"; endif;
            PostState(COMP, l, r, r, TO_CD, r, m.state);
            q.state := RT_RD_ACK;
          elsif q.state = RT_WB_COMP | q.state = RT_WBC_COMP then
            PostBare(COMP, l, r, r, TO_CD, r);
            undefine q;
            q.state := RT_IDLE;
          else
            error "comp at an idle requester";
          endif;
        elsif m.opcode = WR_GO then
          if q.state != RT_WB_GO then error "wr_go without a writeback"; endif;
          PostData(DATA, l, r, h, TO_HOME, r, I, q.data);
          q.state := RT_WB_COMP;
        else
          error "unexpected link message at the requester";
        endif;
      endalias;

    case TO_HOME:
      if m.src = h then
        -- from the home node
        if IsSnoop(m.opcode) then
          if sn[l].state != SN_IDLE then error "second on-die snoop"; endif;
          sn[l].state := SN_WAIT;
          sn[l].op := m.opcode;
        elsif m.opcode = GRANT then
          r := m.entry;
          alias t: ht[r][l] do
            if t.state != HT_HN_WAIT then error "home node grant nobody waits for"; endif;
            PostBare(ACK, l, h, h, TO_HN, r);
            t.hn_state := m.state;
            t.data := m.data;
            RecordAlloc(l);
            GatherClear(t.gather);
            any := false;
            for p: Socket do
              if p != r & rec[l].present[p] then
                t.gather.keep[p] := true;
                if t.op = RD_SHARED then
                  if rec[l].owner_valid & rec[l].owner = p then
                    t.gather.pending[p] := true;
                    PostBare(SNP_SHARED, l, h, p, TO_RT, r);
                    any := true;
                  endif;
                else
                  t.gather.pending[p] := true;
                  PostBare(SNP_UNIQUE, l, h, p, TO_RT, r);
                  any := true;
                endif;
              endif;
            end;
            if any then
              t.state := HT_SNOOP;
            else
              HtGrant(r, l);
            endif;
          endalias;
        elsif m.opcode = COMP then
          if m.entry = EV_ID then
            if ev[l].state != EV_HN then error "home node comp nobody waits for"; endif;
            RecordFree(l);
            undefine ev[l];
            ev[l].state := EV_IDLE;
            SeqRelease(l);
          else
            r := m.entry;
            alias t: ht[r][l] do
              if t.state != HT_WB_HN then error "home node comp nobody waits for"; endif;
              if rec[l].valid then
                rec[l].present[r] := false;
                if rec[l].owner_valid & rec[l].owner = r then
                  rec[l].owner_valid := false;
                  undefine rec[l].owner;
                endif;
                if rec[l].bridge_state != I then
                  rec[l].bridge_state := t.wb_state;
                endif;
              endif;
              PostBare(COMP, l, h, r, TO_RT, r);
              undefine t;
              t.state := HT_IDLE;
              SeqRelease(l);
            endalias;
          endif;
        else
          error "unexpected home node message at the bridge";
        endif;
      else
        -- from a peer
        r := m.src;
        if IsRequest(m.opcode) then
          if ht[r][l].state != HT_IDLE then error "second request from one peer"; endif;
          ht[r][l].op := m.opcode;
          SeqLookup(l, r);
        elsif m.opcode = SNP_RESP then
          if m.entry = EV_ID then
            if ev[l].state != EV_SNOOP then error "snoop response nobody waits for"; endif;
            GatherTake(ev[l].gather, m);
            if GatherDone(ev[l].gather) then
              EvToHn(l);
            endif;
          elsif m.entry = SN_ID then
            if sn[l].state != SN_GATHER then error "snoop response nobody waits for"; endif;
            GatherTake(sn[l].gather, m);
            if GatherDone(sn[l].gather) then
              SnFinish(l);
            endif;
          else
            alias t: ht[m.entry][l] do
              if t.state != HT_SNOOP then error "snoop response nobody waits for"; endif;
              GatherTake(t.gather, m);
              if GatherDone(t.gather) then
                HtGrant(m.entry, l);
              endif;
            endalias;
          endif;
        elsif m.opcode = ACK then
          alias t: ht[r][l] do
            if t.state != HT_ACK_WAIT then error "ack nobody waits for"; endif;
            if !rec[l].valid then error "record lost under an active read"; endif;
            rec[l].present[r] := true;
            if t.op = RD_SHARED then
              if t.wb_state = E | t.wb_state = M | t.wb_state = O then
                rec[l].owner_valid := true;
                rec[l].owner := r;
              elsif !t.gather.owner_o then
                rec[l].owner_valid := false;
                undefine rec[l].owner;
              endif;
              for p: Socket do
                if p != r then
                  rec[l].present[p] := rec[l].present[p] & t.gather.keep[p];
                endif;
              end;
            else
              for p: Socket do
                rec[l].present[p] := p = r;
              end;
              rec[l].owner_valid := true;
              rec[l].owner := r;
            endif;
            if t.hn_state = E & t.gather.dirty then
              rec[l].bridge_state := M;
            else
              rec[l].bridge_state := t.hn_state;
            endif;
            undefine t;
            t.state := HT_IDLE;
            SeqRelease(l);
          endalias;
        elsif m.opcode = DATA then
          alias t: ht[r][l] do
            if t.state != HT_WB_DATA then error "writeback data nobody waits for"; endif;
            if rec[l].valid & rec[l].owner_valid & rec[l].owner = r then
              any := false;
              for p: Socket do
                if p != r & rec[l].present[p] then
                  any := true;
                endif;
              end;
              if any then
                t.wb_state := S;
              else
                t.wb_state := I;
              endif;
              t.data := m.data;
              PostData(WB_DIRTY, l, h, h, TO_HN, r, t.wb_state, m.data);
              t.state := HT_WB_HN;
            else
              -- overtaken by a snoop, the data is stale
              if rec[l].valid then
                rec[l].present[r] := false;
              endif;
              PostBare(COMP, l, h, r, TO_RT, r);
              undefine t;
              t.state := HT_IDLE;
              SeqRelease(l);
            endif;
          endalias;
        else
          error "unexpected peer message at the home side";
        endif;
      endif;

    case TO_HN:
      alias n: hn[l] do
        if m.opcode = ACK then
          if n.acks_owed = 0 then error "ack the home node did not expect"; endif;
          n.acks_owed := n.acks_owed - 1;
        elsif m.opcode = SNP_RESP then
          if !n.busy then error "snoop response the home node did not expect"; endif;
          alias c: cache[h][l] do
            if n.op = RD_SHARED then
              if !isundefined(m.data) then
                value := m.data;
                if m.state != O then
                  n.memory := m.data;
                endif;
              else
                value := n.memory;
              endif;
              if m.state = I then
                c.state := E;
              else
                c.state := S;
              endif;
            else
              if m.state != I then error "bridge kept a copy after snp_unique"; endif;
              if !isundefined(m.data) then
                value := m.data;
                c.state := M;
              else
                value := n.memory;
                c.state := E;
              endif;
            endif;
            CheckFill(l, value);
            c.data := value;
          endalias;
          n.bridge := m.state;
          n.busy := false;
          undefine n.op;
        elsif m.opcode = RD_SHARED | m.opcode = RD_UNIQUE then
          -- bridge read, the home domain is snooped in place
          alias c: cache[h][l] do
            given := SnoopGivesData(c.state);
            if given then
              value := c.data;
            endif;
            if m.opcode = RD_SHARED then
              c.state := SnoopNext(SNP_SHARED, c.state);
            else
              c.state := I;
              undefine c.data;
            endif;
            holder := c.state != I;
          endalias;
          if !given then
            value := n.memory;
          endif;
          if m.opcode = RD_SHARED then
            if given then
              grant := S;
            elsif holder then
              if n.bridge = O then grant := O; else grant := S; endif;
            elsif n.bridge = M | n.bridge = O then
              grant := M;
            else
              grant := E;
            endif;
          else
            if given | n.bridge = M | n.bridge = O then
              grant := M;
            else
              grant := E;
            endif;
          endif;
          n.bridge := grant;
          n.acks_owed := n.acks_owed + 1;
          PostData(GRANT, l, h, h, TO_HOME, m.entry, grant, value);
        elsif m.opcode = WB_DIRTY then
          if n.bridge = E | n.bridge = M | n.bridge = O then
            n.memory := m.data;
            n.bridge := m.state;
          elsif n.bridge = S then
            n.bridge := m.state;
          endif;
          PostBare(COMP, l, h, h, TO_HOME, m.entry);
        elsif m.opcode = WB_CLEAN then
          n.bridge := I;
          PostBare(COMP, l, h, h, TO_HOME, m.entry);
        else
          error "unexpected message at the home node";
        endif;
      endalias;

    endswitch;
  end;

end;

-- a finished run is not a deadlock
rule "quiescent"
  !Used(0)
  & forall l: Line do
      !hn[l].busy & sn[l].state = SN_IDLE & ev[l].state = EV_IDLE & !seq[l].busy
    endforall
==>
begin
end;

-- single writer or many readers
invariant "swmr"
  forall l: Line do
    forall s: Socket do
      (cache[s][l].state = M | cache[s][l].state = E)
      -> forall t: Socket do t = s | cache[t][l].state = I endforall
    endforall
    &
    forall s: Socket do
      cache[s][l].state = O
      -> forall t: Socket do t = s | cache[t][l].state = I | cache[t][l].state = S endforall
    endforall
  endforall;

-- every copy holds the latest write
invariant "data"
  forall l: Line do
    forall s: Socket do
      cache[s][l].state != I -> cache[s][l].data = latest[l]
    endforall
  endforall;

-- the record covers every remote copy
invariant "inclusive"
  forall l: Line do
    forall s: Socket do
      (s != HomeOf(l) & cache[s][l].state != I)
      -> ((rec[l].valid & rec[l].present[s]) | ht[s][l].state = HT_ACK_WAIT)
    endforall
  endforall;

-- every outstanding domain request is held exactly once
function ReadsHeld(s: Socket; l: Line): 0..NET_SLOTS+1;
var n: 0..NET_SLOTS+1;
begin
  n := 0;
  for i: Slot do
    if Used(i) & net[i].line = l & net[i].dst = s then
      if net[i].port = TO_RT & net[i].src = s & IsRead(net[i].opcode) then
        n := n + 1;
      elsif net[i].port = TO_CD & (net[i].opcode = GRANT
            | (net[i].opcode = COMP & !isundefined(net[i].state))) then
        n := n + 1;
      endif;
    endif;
  end;
  if rt[s][l].state = RT_RD_WAIT then
    n := n + 1;
  endif;
  return n;
end;

function WritebacksHeld(s: Socket; l: Line): 0..NET_SLOTS+1;
var n: 0..NET_SLOTS+1;
begin
  n := 0;
  for i: Slot do
    if Used(i) & net[i].line = l & net[i].dst = s then
      if net[i].port = TO_RT & net[i].src = s
         & (net[i].opcode = WB_DIRTY | net[i].opcode = WB_CLEAN) then
        n := n + 1;
      elsif net[i].port = TO_CD & net[i].opcode = COMP & isundefined(net[i].state) then
        n := n + 1;
      endif;
    endif;
  end;
  if rt[s][l].state = RT_WB_GO | rt[s][l].state = RT_WB_COMP | rt[s][l].state = RT_WBC_COMP then
    n := n + 1;
  endif;
  return n;
end;

invariant "requests held once"
  forall s: Socket do
    forall l: Line do
      s = HomeOf(l)
      | (((ReadsHeld(s, l) = 1) = cache[s][l].read_pending) & ReadsHeld(s, l) <= 1
         & ((WritebacksHeld(s, l) = 1) = cache[s][l].wb_pending) & WritebacksHeld(s, l) <= 1)
    endforall
  endforall;

-- every request finishes
liveness "requests complete"
  forall l: Line do
    !hn[l].busy
    & forall s: Socket do !cache[s][l].read_pending & !cache[s][l].wb_pending endforall
  endforall;
