-- sizes and switches
const
  NUM_PEERS: 2;
  NUM_LINES: 2;
  EV_ID: NUM_PEERS;
  SN_ID: NUM_PEERS + 1;
  NO_ID: NUM_PEERS + 2;
  ROUND_BOUND: NUM_PEERS + 1;
  REQUEST_BUDGET: 3;
  NUM_ARRIVALS: 2 * NUM_PEERS * NUM_LINES;

  -- 0 no forwarding, 1 grants only, 2 grants and releases
  SEQ_FORWARD: 2;
  SF_UPDATE_BY_TAG: true;
  EVICT_WAITS_ON_SNOOP: true;

type
  Peer: 0..NUM_PEERS-1;
  Line: 0..NUM_LINES-1;
  Id: 0..NUM_PEERS+2;
  Unit: 0..NUM_PEERS+1;
  Pstate: enum { PI, PS, PM };
  Stage: enum { IDLE, CAM1, CAM2, PARKED, GO, HN_WAIT, SF_WAIT, SF_READ, SNOOP, ACK_WAIT, UPDATE };

  SfRecord: record
    valid: boolean;
    line: Line;
    present: array [Peer] of boolean;
    owner_valid: boolean;
    owner: Peer;
  end;

  Entry: record
    stage: Stage;
    line: Line;
    unique: boolean;
    busy_seen: boolean;
    rounds: 0..ROUND_BOUND+1;
    pending: array [Peer] of boolean;
    dirty: boolean;
    read_vb: boolean;
    snapshot: SfRecord;
  end;

var
  peer: array [Peer] of array [Line] of Pstate;
  memory_ok: array [Line] of boolean;
  bridge_holds: array [Line] of boolean;
  hn_snooping: array [Line] of boolean;
  unit: array [Unit] of Entry;
  way: SfRecord;
  vb: SfRecord;
  owner: array [Line] of Id;
  queue: array [Line] of array [0..NUM_PEERS] of Id;
  queued: array [Line] of 0..NUM_PEERS+1;
  budget: 0..REQUEST_BUDGET;

procedure ClearRecord(var r: SfRecord);
begin
  undefine r;
  r.valid := false;
end;

procedure ClearUnit(u: Unit);
begin
  undefine unit[u];
  unit[u].stage := IDLE;
end;

function Holds(r: SfRecord; l: Line): boolean;
begin
  return r.valid & r.line = l;
end;

function Past(stage: Stage): boolean;
begin
  return stage = GO | stage = HN_WAIT | stage = SF_WAIT | stage = SF_READ | stage = SNOOP
       | stage = ACK_WAIT | stage = UPDATE;
end;

-- sequencer
procedure Grant(u: Unit; l: Line);
begin
  owner[l] := u;
  unit[u].stage := GO;
  undefine unit[u].rounds;
  undefine unit[u].busy_seen;
end;

procedure Park(u: Unit; l: Line);
begin
  queue[l][queued[l]] := u;
  queued[l] := queued[l] + 1;
  unit[u].stage := PARKED;
  unit[u].rounds := 0;
end;

procedure Release(l: Line);
var next: Id;
begin
  owner[l] := NO_ID;
  if queued[l] > 0 then
    next := queue[l][0];
    for k := 1 to NUM_PEERS do
      if k < queued[l] then
        queue[l][k-1] := queue[l][k];
      endif;
    end;
    queued[l] := queued[l] - 1;
    undefine queue[l][queued[l]];
    Grant(next, l);

    -- every entry still parked has now been passed once more
    for k := 0 to NUM_PEERS do
      if k < queued[l] then
        unit[queue[l][k]].rounds := unit[queue[l][k]].rounds + 1;
        assert unit[queue[l][k]].rounds < ROUND_BOUND "parked request passed too often";
      endif;
    end;
  endif;
end;

-- snoop filter, one set of one way and a one-entry victim buffer
procedure Capture(u: Unit);
var l: Line;
begin
  l := unit[u].line;
  if Holds(vb, l) then
    unit[u].snapshot := vb;
    unit[u].read_vb := true;
  elsif Holds(way, l) then
    unit[u].snapshot := way;
    unit[u].read_vb := false;
  else
    ClearRecord(unit[u].snapshot);
    unit[u].read_vb := false;
  endif;
end;

procedure WriteBack(u: Unit; r: SfRecord);
var l: Line;
begin
  l := unit[u].line;
  if SF_UPDATE_BY_TAG then
    if Holds(vb, l) then
      vb := r;
    elsif Holds(way, l) then
      way := r;
    endif;
  else
    if unit[u].read_vb then
      vb := r;
    else
      way := r;
    endif;
  endif;
end;

function Current(l: Line): SfRecord;
var r: SfRecord;
begin
  if Holds(vb, l) then
    return vb;
  elsif Holds(way, l) then
    return way;
  else
    ClearRecord(r);
    return r;
  endif;
end;

-- rule 2: an on-die snoop waits only behind an entry that waits on peers
function SnoopBlocked(l: Line): boolean;
var o: Id;
begin
  o := owner[l];
  if o = NO_ID then
    return false;
  elsif o = EV_ID then
    return unit[o].stage = GO | unit[o].stage = SNOOP;
  elsif o < NUM_PEERS then
    return unit[o].stage = SF_WAIT | unit[o].stage = SF_READ | unit[o].stage = SNOOP
         | unit[o].stage = ACK_WAIT | unit[o].stage = UPDATE;
  else
    return false;
  endif;
end;

-- an on-die snoop past its wait owns the record until it writes it
function SnoopActive(l: Line): boolean;
begin
  return unit[SN_ID].stage != IDLE & unit[SN_ID].stage != PARKED & unit[SN_ID].line = l;
end;

-- the write that ends a read, an eviction or an on-die snoop
procedure Retire(u: Unit);
var l: Line;
    r: SfRecord;
begin
  l := unit[u].line;
  if u < NUM_PEERS then
    r := unit[u].snapshot;
    if unit[u].unique then
      for p: Peer do
        r.present[p] := p = u;
      end;
      r.owner_valid := true;
      r.owner := u;
    else
      r.present[u] := true;
      r.owner_valid := false;
      undefine r.owner;
    endif;
    WriteBack(u, r);
    ClearUnit(u);
    Release(l);
  elsif u = EV_ID then
    if Holds(vb, l) then
      ClearRecord(vb);
    endif;
    ClearUnit(u);
    Release(l);
  else
    r := Current(l);
    if r.valid then
      if Holds(vb, l) then
        for p: Peer do
          vb.present[p] := false;
        end;
        vb.owner_valid := false;
        undefine vb.owner;
      else
        ClearRecord(way);
      endif;
    endif;
    if unit[u].dirty then
      memory_ok[l] := true;
    elsif !memory_ok[l] then
      error "on-die snoop answered without the dirty data";
    endif;
    bridge_holds[l] := false;
    hn_snooping[l] := false;
    ClearUnit(u);
  endif;
end;

startstate
begin
  for p: Peer do
    for l: Line do
      peer[p][l] := PI;
    end;
  end;
  for l: Line do
    memory_ok[l] := true;
    bridge_holds[l] := false;
    hn_snooping[l] := false;
    owner[l] := NO_ID;
    undefine queue[l];
    queued[l] := 0;
  end;
  for u: Unit do
    ClearUnit(u);
  end;
  ClearRecord(way);
  ClearRecord(vb);
  budget := REQUEST_BUDGET;
end;

-- one clock; the rule parameters are what the outside world does this cycle
ruleset arrival: 0..NUM_ARRIVALS; hn_answers: boolean; peers_answer: boolean;
        acks_arrive: boolean; die_snoop: 0..NUM_LINES do
  rule "cycle"
    (arrival = 0 | budget > 0)
  ==>
  var port_used: boolean;
      p: Peer;
      l: Line;
      r: SfRecord;
      any: boolean;
      seen: array [Peer] of boolean;
  begin
    port_used := false;

    -- the compare stage sees the owners as the cycle starts
    for u: Unit do
      if u < NUM_PEERS & unit[u].stage = CAM1 then
        seen[u] := owner[unit[u].line] != NO_ID;
      endif;
    end;

    -- sf port: a record write wins over a lookup
    for u: Unit do
      if !port_used & unit[u].stage = UPDATE then
        port_used := true;
        Retire(u);
      endif;
    end;

    -- lookup results a cycle after the read
    for u: Unit do
      if unit[u].stage = SF_READ then
        l := unit[u].line;
        if u < NUM_PEERS then
          if !unit[u].snapshot.valid then
            if Holds(way, 1 - l) & Holds(vb, 1 - l) then
              error "record in two places";
            elsif Holds(way, 1 - l) & (vb.valid | unit[EV_ID].stage != IDLE) then
              -- victim buffer full: the allocation waits and reads again
              unit[u].stage := SF_WAIT;
            else
              if Holds(way, 1 - l) then
                vb := way;
                unit[EV_ID].line := 1 - l;
                if owner[1 - l] = NO_ID then
                  Grant(EV_ID, 1 - l);
                else
                  Park(EV_ID, 1 - l);
                endif;
              endif;
              ClearRecord(way);
              way.valid := true;
              way.line := l;
              for q: Peer do
                way.present[q] := false;
              end;
              way.owner_valid := false;
              unit[u].snapshot := way;
              unit[u].read_vb := false;
            endif;
          endif;
          if unit[u].stage = SF_READ then
            for q: Peer do
              unit[u].pending[q] := false;
              if q != u & unit[u].snapshot.present[q] then
                if unit[u].unique
                   | (unit[u].snapshot.owner_valid & unit[u].snapshot.owner = q) then
                  unit[u].pending[q] := true;
                endif;
              endif;
            end;
            unit[u].dirty := false;
            unit[u].stage := SNOOP;
          endif;
        elsif u = SN_ID then
          unit[u].dirty := false;
          for q: Peer do
            unit[u].pending[q] := unit[u].snapshot.valid & unit[u].snapshot.present[q];
          end;
          unit[u].stage := SNOOP;
        endif;
      endif;
    end;

    -- a lookup takes the port when no write needs it
    for u: Unit do
      if !port_used & unit[u].stage = SF_WAIT then
        port_used := true;
        Capture(u);
        unit[u].stage := SF_READ;
      endif;
    end;

    -- peer snoop responses
    if peers_answer then
      for u: Unit do
        if unit[u].stage = SNOOP then
          l := unit[u].line;
          for q: Peer do
            if unit[u].pending[q] then
              if peer[q][l] = PM then
                unit[u].dirty := true;
              endif;
              if u < NUM_PEERS & !unit[u].unique then
                if peer[q][l] != PI then
                  peer[q][l] := PS;
                endif;
              else
                peer[q][l] := PI;
              endif;
            endif;
          end;
          if u < NUM_PEERS then
            if !unit[u].dirty & !memory_ok[l] then
              error "grant carries stale memory data";
            endif;
            if unit[u].unique then
              peer[u][l] := PM;
              memory_ok[l] := false;
            else
              peer[u][l] := PS;
              if unit[u].dirty then
                memory_ok[l] := true;
              endif;
            endif;
            unit[u].stage := ACK_WAIT;
          elsif u = EV_ID then
            unit[u].stage := HN_WAIT;
          else
            unit[u].stage := UPDATE;
          endif;
        endif;
      end;
    endif;

    -- requester acks
    if acks_arrive then
      for u: Unit do
        if u < NUM_PEERS & unit[u].stage = ACK_WAIT then
          unit[u].stage := UPDATE;
        endif;
      end;
    endif;

    -- home node answers what it does not hold behind its own snoop
    if hn_answers then
      for u: Unit do
        if unit[u].stage = HN_WAIT & !hn_snooping[unit[u].line] then
          l := unit[u].line;
          if u < NUM_PEERS then
            bridge_holds[l] := true;
            unit[u].stage := SF_WAIT;
          else
            if unit[u].dirty & bridge_holds[l] then
              memory_ok[l] := true;
            endif;
            bridge_holds[l] := false;
            unit[u].stage := UPDATE;
          endif;
        endif;
      end;
    endif;

    -- owners start
    for u: Unit do
      if unit[u].stage = GO then
        l := unit[u].line;
        if u < NUM_PEERS then
          unit[u].stage := HN_WAIT;
        elsif !(EVICT_WAITS_ON_SNOOP & SnoopActive(l)) then
          r := Current(l);
          unit[u].dirty := false;
          any := false;
          for q: Peer do
            unit[u].pending[q] := r.valid & r.present[q];
            if unit[u].pending[q] then
              any := true;
            endif;
          end;
          if any then
            unit[u].stage := SNOOP;
          else
            unit[u].stage := HN_WAIT;
          endif;
        endif;
      endif;
    end;

    -- on-die snoop: starts when rule 2 lets it, or answers from an eviction buffer
    if unit[SN_ID].stage = PARKED & !SnoopBlocked(unit[SN_ID].line) then
      l := unit[SN_ID].line;
      if owner[l] = EV_ID & unit[EV_ID].stage = HN_WAIT then
        if unit[EV_ID].dirty then
          memory_ok[l] := true;
          unit[EV_ID].dirty := false;
        endif;
        bridge_holds[l] := false;
        hn_snooping[l] := false;
        ClearUnit(SN_ID);
      else
        unit[SN_ID].stage := SF_WAIT;
      endif;
    endif;

    -- sequencer lookup, compare then match
    for u: Unit do
      if u < NUM_PEERS & unit[u].stage = CAM2 then
        l := unit[u].line;
        -- the match stage must see grants and releases made since the compare
        if (SEQ_FORWARD = 2 & (owner[l] != NO_ID | queued[l] > 0))
           | (SEQ_FORWARD = 1 & (unit[u].busy_seen | owner[l] != NO_ID | queued[l] > 0))
           | (SEQ_FORWARD = 0 & unit[u].busy_seen) then
          undefine unit[u].busy_seen;
          Park(u, l);
        else
          Grant(u, l);
        endif;
      elsif u < NUM_PEERS & unit[u].stage = CAM1 then
        unit[u].busy_seen := seen[u];
        unit[u].stage := CAM2;
      endif;
    end;

    -- new work from the link and the home node
    if arrival > 0 then
      p := ((arrival - 1) / (2 * NUM_LINES)) % NUM_PEERS;
      l := ((arrival - 1) / 2) % NUM_LINES;
      if unit[p].stage = IDLE
         & (peer[p][l] = PI | ((arrival - 1) % 2 = 1 & peer[p][l] = PS)) then
        budget := budget - 1;
        unit[p].stage := CAM1;
        unit[p].line := l;
        unit[p].unique := (arrival - 1) % 2 = 1;
      endif;
    endif;
    if die_snoop < NUM_LINES then
      l := die_snoop;
      if unit[SN_ID].stage = IDLE & bridge_holds[l] & !hn_snooping[l] then
        hn_snooping[l] := true;
        unit[SN_ID].stage := PARKED;
        unit[SN_ID].line := l;
        unit[SN_ID].unique := true;
      endif;
    endif;
  end;
end;

-- single writer or many readers among peers
invariant "swmr"
  forall l: Line do
    forall p: Peer do
      peer[p][l] = PM -> forall q: Peer do q = p | peer[q][l] = PI endforall
    endforall
  endforall;

-- the record covers every peer copy
invariant "inclusive"
  forall l: Line do
    forall p: Peer do
      peer[p][l] != PI
      -> ((Holds(way, l) & way.present[p]) | (Holds(vb, l) & vb.present[p])
          | ((unit[p].stage = ACK_WAIT | unit[p].stage = UPDATE) & unit[p].line = l))
    endforall
  endforall;

-- one owner per line
invariant "owner"
  forall u: Unit do
    (u != SN_ID & Past(unit[u].stage)) -> owner[unit[u].line] = u
  endforall;

invariant "one place"
  !(way.valid & vb.valid & way.line = vb.line);

-- nothing stays stuck
liveness "drains"
  forall u: Unit do unit[u].stage = IDLE endforall;
