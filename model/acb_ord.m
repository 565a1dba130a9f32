-- sizes and switches
const
  NUM_SOURCES: 1;
  NUM_HOMES: 2;
  STAMP_MOD: 4;
  ORD_WINDOW: 2;
  ICB_DEPTH: 3;
  ICB_FLOOR: 1;
  RT_ENTRIES: 2;
  LINK_CREDITS: 2;
  PLAIN_HOME: 0;
  HN_ERRORS: true;
  MAX_FENCES: 1;
  PLAIN_AGENT: true;

  -- true brings back the rules as first written, with their hang and starvation
  PENDING_UNTIL_LINK: false;
  GRANT_TAKES_ENTRY: false;

  ICB_CAP: ICB_DEPTH - (NUM_HOMES - 1) * ICB_FLOOR;
  ICB_SHARED: ICB_DEPTH - NUM_HOMES * ICB_FLOOR;
  SHARED: NUM_HOMES;
  PLAIN: NUM_SOURCES;
  QUEUE_LEN: NUM_SOURCES + 1;

type
  Source: 0..NUM_SOURCES-1;
  Agent: 0..NUM_SOURCES;
  Home: 0..NUM_HOMES-1;
  SlotClass: 0..NUM_HOMES;
  Stamp: 0..STAMP_MOD-1;
  Kind: enum { WRITE, FENCE };
  CdState: enum { SENT, ORDER_RETRIED, ENTRY_RETRIED };
  Outcome: enum { TOO_FAR, RETRY_ORDER, ACCEPT, ACCEPT_ROUTE_ERROR, HOLD, RETRY_ENTRY };
  Grant: enum { NOT_GRANTED, ORDER_GRANT, CREDIT_GRANT };
  Phase: enum { ACCEPTED, LINKED, AT_HOME, AT_HN, ENDING, DONE };

  Ordered: record
    kind: Kind;
    home: Home;
    cd: CdState;
    sending: boolean;
    granted: Grant;
    retry: Outcome;
    grant: Grant;
    early: boolean;
    recorded: boolean;
    record_error: boolean;
    queued: boolean;
    slot: SlotClass;
    entry: boolean;
    phase: Phase;
    number: Stamp;
    failed: boolean;
    owed: boolean;
  end;

  Plain: record
    cd: CdState;
    sending: boolean;
    granted: boolean;
    retry: boolean;
    grant: boolean;
    early: boolean;
    queued: boolean;
    accepted: boolean;
  end;

  SourceState: record
    expected: Stamp;
    outstanding: 0..ORD_WINDOW;
    out_home: Home;
    previous: boolean;
    previous_stamp: Stamp;
    number: array [Home] of Stamp;
    failed: boolean;
    next: Stamp;
    owed: boolean;
  end;

  LinkItem: record
    source: Source;
    stamp: Stamp;
  end;

  HomeState: record
    fenced: boolean;
    link: array [0..LINK_CREDITS-1] of LinkItem;
    count: 0..LINK_CREDITS;
    expected: array [Source] of Stamp;
    used: 0..RT_ENTRIES;
    queue: array [0..QUEUE_LEN-1] of Agent;
    queued: 0..QUEUE_LEN;
    reserved: array [Agent] of 0..RT_ENTRIES;
  end;

var
  ordered: array [Source] of array [Stamp] of Ordered;
  plain: Plain;
  source: array [Source] of SourceState;
  home: array [Home] of HomeState;
  slots: array [SlotClass] of 0..ICB_DEPTH;
  fences: 0..MAX_FENCES;

-- stamps
function Distance(a: Stamp; b: Stamp): Stamp;
begin
  return (a + STAMP_MOD - b) % STAMP_MOD;
end;

function Idle(s: Source; k: Stamp): boolean;
begin
  return isundefined(ordered[s][k].kind);
end;

function Live(s: Source): 0..ORD_WINDOW;
var n: 0..STAMP_MOD;
begin
  n := 0;
  for k: Stamp do
    if !Idle(s, k) then
      n := n + 1;
    endif;
  end;
  return n;
end;

-- the cd waits for a resend after any retry
function Blocked(s: Source): boolean;
begin
  return exists k: Stamp do
    !Idle(s, k) & (ordered[s][k].cd = ORDER_RETRIED | ordered[s][k].cd = ENTRY_RETRIED)
  endexists;
end;

-- stamps are kept relative to the oldest outstanding one, which is 0
function Earlier(a: Stamp; b: Stamp): boolean;
begin
  return a < b;
end;

function At(s: Source; k: Stamp; phase: Phase): boolean;
begin
  return !Idle(s, k) & !isundefined(ordered[s][k].phase) & ordered[s][k].phase = phase;
end;

function RouteError(s: Source; k: Stamp): boolean;
begin
  return ordered[s][k].kind = WRITE & home[ordered[s][k].home].fenced;
end;

function Toward(phase: Phase): boolean;
begin
  return phase = ACCEPTED | phase = LINKED | phase = AT_HOME | phase = AT_HN | phase = ENDING;
end;

-- commit buffer
function SharedUsed(): 0..ICB_DEPTH;
var n: 0..ICB_DEPTH;
begin
  n := slots[SHARED];
  for h: Home do
    if slots[h] > ICB_FLOOR then
      n := n + slots[h] - ICB_FLOOR;
    endif;
  end;
  return n;
end;

-- a recorded request keeps the form it had when it was recorded
function RecordedError(s: Source; k: Stamp): boolean;
begin
  return ordered[s][k].recorded & ordered[s][k].record_error;
end;

function ClassOf(s: Source; k: Stamp): SlotClass;
begin
  if ordered[s][k].kind = FENCE | RecordedError(s, k)
     | (!ordered[s][k].recorded & RouteError(s, k)) then
    return SHARED;
  else
    return ordered[s][k].home;
  endif;
end;

function SlotFree(class: SlotClass): boolean;
begin
  if class = SHARED then
    return SharedUsed() < ICB_SHARED;
  else
    return slots[class] < ICB_FLOOR | (slots[class] < ICB_CAP & SharedUsed() < ICB_SHARED);
  endif;
end;

procedure TakeSlot(s: Source; k: Stamp);
var class: SlotClass;
begin
  if isundefined(ordered[s][k].slot) then
    class := ClassOf(s, k);
    assert SlotFree(class) "commit-buffer slot taken beyond its floor, pool or cap";
    slots[class] := slots[class] + 1;
    ordered[s][k].slot := class;
  endif;
end;

-- requester entries and retry records
function EntryFree(h: Home): boolean;
begin
  return home[h].used < RT_ENTRIES & home[h].queued = 0;
end;

procedure TakeEntry(h: Home);
begin
  assert home[h].queued = 0 "requester entry taken ahead of a retried requester";
  assert home[h].used < RT_ENTRIES "requester entry taken beyond the quota";
  home[h].used := home[h].used + 1;
end;

procedure FreeEntry(h: Home);
begin
  assert home[h].used > 0 "requester entry freed twice";
  home[h].used := home[h].used - 1;
end;

procedure Enqueue(h: Home; a: Agent);
begin
  assert home[h].queued < QUEUE_LEN "retry records overflow";
  home[h].queue[home[h].queued] := a;
  home[h].queued := home[h].queued + 1;
end;

function Pending(s: Source): boolean;
begin
  if PENDING_UNTIL_LINK then
    return source[s].previous;
  else
    return source[s].previous & source[s].outstanding > 0;
  endif;
end;

function OtherHomeBusy(s: Source; h: Home): boolean;
begin
  return source[s].outstanding > 0 & source[s].out_home != h;
end;

-- acceptance table, first row that applies
function Admission(s: Source; k: Stamp): Outcome;
var d: Stamp;
begin
  alias r: ordered[s][k] do
    d := Distance(k, source[s].expected);
    if d >= ORD_WINDOW then
      return TOO_FAR;
    elsif d > 0 then
      return RETRY_ORDER;
    elsif r.granted != NOT_GRANTED & !isundefined(r.slot)
          & (r.kind = FENCE | r.entry | (r.granted = CREDIT_GRANT & home[r.home].reserved[s] > 0)) then
      return ACCEPT;
    elsif isundefined(r.slot) & !SlotFree(ClassOf(s, k)) then
      return RETRY_ORDER;
    elsif r.kind = FENCE then
      return ACCEPT;
    elsif RouteError(s, k) then
      return ACCEPT_ROUTE_ERROR;
    elsif OtherHomeBusy(s, r.home) then
      return RETRY_ORDER;
    elsif Pending(s) then
      return HOLD;
    elsif !EntryFree(r.home) then
      return RETRY_ENTRY;
    else
      return ACCEPT;
    endif;
  endalias;
end;

-- the first fence after a failed write owes RESP_ERR
procedure Owe(s: Source; k: Stamp);
var found: boolean;
begin
  found := false;
  for j: Stamp do
    if !found & j > k & !Idle(s, j) then
      if ordered[s][j].kind = FENCE then
        ordered[s][j].owed := true;
        found := true;
      endif;
    endif;
  end;
  if !found then
    source[s].owed := true;
  endif;
end;

procedure OrderRetry(s: Source; k: Stamp);
begin
  alias r: ordered[s][k] do
    r.sending := false;
    undefine r.granted;
    r.recorded := true;
    r.record_error := RouteError(s, k);
    r.retry := RETRY_ORDER;
  endalias;
end;

procedure Accept(s: Source; k: Stamp; route_error: boolean);
var h: Home;
begin
  alias r: ordered[s][k] do
    assert r.granted != CREDIT_GRANT | route_error | r.entry | home[r.home].reserved[s] > 0
      "granted resend without a reservation";
    r.sending := false;
    undefine r.granted;
    TakeSlot(s, k);
    source[s].expected := (source[s].expected + 1) % STAMP_MOD;

    if r.kind = FENCE then
      r.phase := DONE;
      r.failed := false;
    elsif route_error then
      r.phase := DONE;
      r.failed := true;
      Owe(s, k);
      if PENDING_UNTIL_LINK then
        source[s].previous := true;
        source[s].previous_stamp := k;
      endif;
    else
      h := r.home;
      if r.entry then
        r.entry := false;
      elsif home[h].reserved[s] > 0 then
        home[h].reserved[s] := home[h].reserved[s] - 1;
      else
        TakeEntry(h);
      endif;
      assert source[s].outstanding = 0 | source[s].out_home = h "writes of a source outstanding at two homes";
      source[s].outstanding := source[s].outstanding + 1;
      source[s].out_home := h;
      source[s].previous := true;
      source[s].previous_stamp := k;
      -- a resend that holds a reservation for a fenced home ends as an entry not yet answered
      if home[h].fenced then
        r.phase := ENDING;
      else
        r.phase := ACCEPTED;
        r.number := source[s].number[h];
        source[s].number[h] := (source[s].number[h] + 1) % STAMP_MOD;
      endif;
    endif;
  endalias;
end;

-- a write leaves its home, with or without an answer
procedure EndWrite(s: Source; k: Stamp; failed: boolean);
begin
  alias r: ordered[s][k] do
    r.phase := DONE;
    r.failed := failed;
    if failed then
      Owe(s, k);
    endif;
    FreeEntry(r.home);
    assert source[s].outstanding > 0 "write completed twice";
    source[s].outstanding := source[s].outstanding - 1;
    if source[s].outstanding = 0 then
      undefine source[s].out_home;
    endif;
  endalias;
end;

function Quiescent(): boolean;
begin
  return forall s: Source do forall k: Stamp do Idle(s, k) endforall endforall
       & isundefined(plain.cd)
       & forall h: Home do home[h].count = 0 & home[h].queued = 0 & home[h].used = 0 endforall;
end;

-- at most one fence per run, because a second one would end any hang of the other home
ruleset budget: 0..MAX_FENCES do
  startstate
  begin
    fences := budget;
    undefine ordered;
    undefine plain;
    for s: Source do
      undefine source[s];
      source[s].expected := 0;
      source[s].outstanding := 0;
      source[s].previous := false;
      for h: Home do
        source[s].number[h] := 0;
      end;
      source[s].failed := false;
      source[s].next := 0;
      source[s].owed := false;
    end;
    for h: Home do
      undefine home[h];
      home[h].fenced := false;
      home[h].count := 0;
      for s: Source do
        home[h].expected[s] := 0;
      end;
      home[h].used := 0;
      home[h].queued := 0;
      for a: Agent do
        home[h].reserved[a] := 0;
      end;
    end;
    for c: SlotClass do
      slots[c] := 0;
    end;
  end;
end;

-- ordering sources on die
ruleset s: Source do

  ruleset kind: Kind; h: Home do
    rule "cd issue"
      Live(s) < ORD_WINDOW & !Blocked(s) & (kind = WRITE | h = 0)
    ==>
    begin
      alias r: ordered[s][source[s].next] do
        r.kind := kind;
        if kind = WRITE then
          r.home := h;
        endif;
        r.cd := SENT;
        r.sending := true;
        r.granted := NOT_GRANTED;
        if kind = FENCE then
          r.owed := source[s].owed;
          source[s].owed := false;
        endif;
        r.early := false;
        r.recorded := false;
        r.queued := false;
        r.entry := false;
      endalias;
      source[s].next := (source[s].next + 1) % STAMP_MOD;
    end;
  end;

  ruleset k: Stamp do

    -- the cd keeps a grant that overtakes its retry on another lane
    rule "cd takes retry"
      !Idle(s, k) & !isundefined(ordered[s][k].retry)
    ==>
    begin
      alias r: ordered[s][k] do
        assert r.cd = SENT "retry of a request the cd did not send";
        if r.early then
          r.early := false;
          r.sending := true;
          if r.retry = RETRY_ORDER then
            r.granted := ORDER_GRANT;
          else
            r.granted := CREDIT_GRANT;
          endif;
        elsif r.retry = RETRY_ORDER then
          r.cd := ORDER_RETRIED;
        else
          r.cd := ENTRY_RETRIED;
        endif;
        undefine r.retry;
      endalias;
    end;

    rule "cd takes grant"
      !Idle(s, k) & !isundefined(ordered[s][k].grant)
    ==>
    begin
      alias r: ordered[s][k] do
        if r.cd = SENT then
          assert !r.early "second grant before the retry";
          r.early := true;
        else
          assert (r.cd = ORDER_RETRIED) = (r.grant = ORDER_GRANT) "grant of the wrong kind";
          r.cd := SENT;
          r.sending := true;
          r.granted := r.grant;
        endif;
        undefine r.grant;
      endalias;
    end;

    -- requester side
    rule "admit"
      !Idle(s, k) & ordered[s][k].sending & Admission(s, k) != HOLD
    ==>
    var outcome: Outcome;
    begin
      outcome := Admission(s, k);
      alias r: ordered[s][k] do
        switch outcome
          case TOO_FAR:
            error "stamp too far from the expected one";
          case RETRY_ORDER:
            OrderRetry(s, k);
          case ACCEPT:
            Accept(s, k, false);
          case ACCEPT_ROUTE_ERROR:
            Accept(s, k, true);
          case RETRY_ENTRY:
            TakeSlot(s, k);
            r.sending := false;
            undefine r.granted;
            r.queued := true;
            Enqueue(r.home, s);
            r.retry := RETRY_ENTRY;
        endswitch;
      endalias;
    end;

    rule "admission hold expires"
      !Idle(s, k) & ordered[s][k].sending & Admission(s, k) = HOLD
    ==>
    begin
      OrderRetry(s, k);
    end;

    rule "order grant"
      !Idle(s, k) & ordered[s][k].recorded & k = source[s].expected
      & isundefined(ordered[s][k].grant)
      & SlotFree(ClassOf(s, k))
      & (ordered[s][k].kind = FENCE | RecordedError(s, k)
         | (!OtherHomeBusy(s, ordered[s][k].home) & !Pending(s)
            & (!GRANT_TAKES_ENTRY | home[ordered[s][k].home].used < RT_ENTRIES)))
    ==>
    var h: Home;
    begin
      alias r: ordered[s][k] do
        TakeSlot(s, k);
        if r.kind = WRITE & !r.record_error then
          h := r.home;
          if GRANT_TAKES_ENTRY | EntryFree(h) then
            TakeEntry(h);
            r.entry := true;
          endif;
        endif;
        r.recorded := false;
        undefine r.record_error;
        r.grant := ORDER_GRANT;
      endalias;
    end;

    rule "enter link"
      At(s, k, ACCEPTED)
      & home[ordered[s][k].home].count < LINK_CREDITS
    ==>
    var h: Home;
    begin
      alias r: ordered[s][k] do
        h := r.home;
        assert forall j: Stamp do
            Idle(s, j) | j = k | ordered[s][j].kind = FENCE | ordered[s][j].home != h
            | isundefined(ordered[s][j].phase) | ordered[s][j].phase != ACCEPTED
            | !Earlier(j, k)
          endforall "writes of a source enter the link out of number order";
        home[h].link[home[h].count].source := s;
        home[h].link[home[h].count].stamp := k;
        home[h].count := home[h].count + 1;
        r.phase := LINKED;
        if source[s].previous & !isundefined(source[s].previous_stamp)
           & source[s].previous_stamp = k then
          source[s].previous := false;
          undefine source[s].previous_stamp;
        endif;
      endalias;
    end;

    -- home side
    rule "release to hn"
      At(s, k, AT_HOME)
      & ordered[s][k].number = home[ordered[s][k].home].expected[s]
    ==>
    var h: Home;
    begin
      alias r: ordered[s][k] do
        h := r.home;
        assert forall j: Stamp do
            Idle(s, j) | j = k | ordered[s][j].kind = FENCE | ordered[s][j].home != h
            | isundefined(ordered[s][j].phase) | !Earlier(j, k)
            | !(ordered[s][j].phase = ACCEPTED | ordered[s][j].phase = LINKED
                | ordered[s][j].phase = AT_HOME)
          endforall "writes of a source reach the hn out of stamp order";
        home[h].expected[s] := (home[h].expected[s] + 1) % STAMP_MOD;
        r.phase := AT_HN;
        undefine r.number;

        -- only number differences matter, so numbering starts again when none is waiting
        if forall j: Stamp do
            Idle(s, j) | ordered[s][j].kind = FENCE | ordered[s][j].home != h
            | isundefined(ordered[s][j].phase)
            | !(ordered[s][j].phase = ACCEPTED | ordered[s][j].phase = LINKED
                | ordered[s][j].phase = AT_HOME)
          endforall then
          assert home[h].expected[s] = source[s].number[h] "number given twice or skipped";
          home[h].expected[s] := 0;
          source[s].number[h] := 0;
        endif;
      endalias;
    end;

    ruleset failed: boolean do
      rule "hn completes"
        At(s, k, AT_HN) & (HN_ERRORS | !failed)
      ==>
      begin
        EndWrite(s, k, failed);
      end;
    end;

    rule "fenced write ends"
      At(s, k, ENDING)
    ==>
    begin
      EndWrite(s, k, true);
    end;

  end;

  -- completions leave in stamp order
  rule "return comp"
    At(s, 0, DONE)
  ==>
  var failed: boolean;
  begin
    alias r: ordered[s][0] do
      if r.kind = FENCE then
        failed := source[s].failed;
        source[s].failed := false;
        assert failed = r.owed "fence response does not follow the writes before it";
      else
        failed := r.failed;
        if failed then
          source[s].failed := true;
        endif;
      endif;
      slots[r.slot] := slots[r.slot] - 1;
    endalias;

    -- the next stamp becomes 0
    for k := 0 to STAMP_MOD-2 do
      ordered[s][k] := ordered[s][k+1];
    end;
    undefine ordered[s][STAMP_MOD-1];
    assert source[s].expected > 0 & source[s].next > 0 "comp of a request not accepted";
    source[s].expected := source[s].expected - 1;
    source[s].next := source[s].next - 1;
    if source[s].previous & !isundefined(source[s].previous_stamp) then
      if source[s].previous_stamp = 0 then
        undefine source[s].previous_stamp;
      else
        source[s].previous_stamp := source[s].previous_stamp - 1;
      endif;
    endif;
    for h: Home do
      for i := 0 to LINK_CREDITS-1 do
        if i < home[h].count then
          if home[h].link[i].source = s then
            assert home[h].link[i].stamp > 0 "comp of a write still on the link";
            home[h].link[i].stamp := home[h].link[i].stamp - 1;
          endif;
        endif;
      end;
    end;
  end;

end;

-- the ordinary agent
rule "plain issue"
  PLAIN_AGENT & isundefined(plain.cd)
==>
begin
  plain.cd := SENT;
  plain.sending := true;
  plain.granted := false;
  plain.retry := false;
  plain.grant := false;
  plain.early := false;
  plain.queued := false;
  plain.accepted := false;
end;

rule "plain takes retry"
  !isundefined(plain.cd) & plain.retry
==>
begin
  plain.retry := false;
  if plain.early then
    plain.early := false;
    plain.sending := true;
    plain.granted := true;
  else
    plain.cd := ENTRY_RETRIED;
  endif;
end;

rule "plain takes grant"
  !isundefined(plain.cd) & plain.grant
==>
begin
  plain.grant := false;
  if plain.cd = SENT then
    plain.early := true;
  else
    plain.cd := SENT;
    plain.sending := true;
    plain.granted := true;
  endif;
end;

rule "plain admit"
  !isundefined(plain.cd) & plain.sending
==>
begin
  alias h: home[PLAIN_HOME] do
    plain.sending := false;
    if plain.granted then
      assert h.reserved[PLAIN] > 0 "granted resend without a reservation";
      h.reserved[PLAIN] := h.reserved[PLAIN] - 1;
      if h.fenced then
        h.used := h.used - 1;
        undefine plain;
      else
        plain.accepted := true;
      endif;
    elsif h.fenced then
      undefine plain;
    elsif EntryFree(PLAIN_HOME) then
      TakeEntry(PLAIN_HOME);
      plain.accepted := true;
    else
      plain.queued := true;
      Enqueue(PLAIN_HOME, PLAIN);
      plain.retry := true;
    endif;
  endalias;
end;

-- its way over the link and back is one step
rule "plain completes"
  !isundefined(plain.cd) & plain.accepted
==>
begin
  FreeEntry(PLAIN_HOME);
  undefine plain;
end;

ruleset h: Home do

  -- the home takes the head of the request vc and returns its credit
  rule "home takes request"
    home[h].count > 0
  ==>
  var item: LinkItem;
  begin
    item := home[h].link[0];
    for i := 0 to LINK_CREDITS-1 do
      if i + 1 < home[h].count then
        home[h].link[i] := home[h].link[i+1];
      endif;
    end;
    home[h].count := home[h].count - 1;
    undefine home[h].link[home[h].count];
    ordered[item.source][item.stamp].phase := AT_HOME;
  end;

  -- oldest record first
  rule "credit grant"
    home[h].queued > 0 & home[h].used < RT_ENTRIES
  ==>
  var a: Agent;
  begin
    a := home[h].queue[0];
    for i := 1 to QUEUE_LEN-1 do
      if i < home[h].queued then
        home[h].queue[i-1] := home[h].queue[i];
      endif;
    end;
    home[h].queued := home[h].queued - 1;
    undefine home[h].queue[home[h].queued];
    home[h].used := home[h].used + 1;
    home[h].reserved[a] := home[h].reserved[a] + 1;
    if a = PLAIN then
      plain.queued := false;
      plain.grant := true;
    else
      for k: Stamp do
        if !Idle(a, k) & ordered[a][k].queued & ordered[a][k].home = h then
          ordered[a][k].queued := false;
          ordered[a][k].grant := CREDIT_GRANT;
        endif;
      end;
    endif;
  end;

  rule "containment fence"
    fences > 0 & !home[h].fenced
  ==>
  begin
    fences := fences - 1;
    home[h].fenced := true;
    undefine home[h].link;
    home[h].count := 0;
    undefine home[h].expected;
    for s: Source do
      source[s].number[h] := 0;
    end;
    for s: Source do
      for k: Stamp do
        if !Idle(s, k) & !isundefined(ordered[s][k].phase)
           & ordered[s][k].kind = WRITE & ordered[s][k].home = h & ordered[s][k].phase != DONE
           & ordered[s][k].phase != ENDING then
          assert Toward(ordered[s][k].phase) "write of a fenced home in no known phase";
          ordered[s][k].phase := ENDING;
        endif;
      end;
    end;
    if h = PLAIN_HOME & !isundefined(plain.cd) & plain.accepted then
      FreeEntry(h);
      undefine plain;
    endif;
  end;

end;

-- a finished run is not a deadlock
rule "quiescent"
  Quiescent()
==>
begin
end;

-- every slot and entry has one holder
function SlotsHeld(c: SlotClass): 0..NUM_SOURCES*STAMP_MOD;
var n: 0..NUM_SOURCES*STAMP_MOD;
begin
  n := 0;
  for s: Source do
    for k: Stamp do
      if !Idle(s, k) & !isundefined(ordered[s][k].slot) then
        if ordered[s][k].slot = c then
          n := n + 1;
        endif;
      endif;
    end;
  end;
  return n;
end;

function EntriesHeld(h: Home): 0..NUM_SOURCES*STAMP_MOD+QUEUE_LEN+1;
var n: 0..NUM_SOURCES*STAMP_MOD+QUEUE_LEN+1;
begin
  n := 0;
  for s: Source do
    for k: Stamp do
      if !Idle(s, k) & ordered[s][k].kind = WRITE then
        if ordered[s][k].home = h then
          if ordered[s][k].entry then
            n := n + 1;
          endif;
          if !isundefined(ordered[s][k].phase) then
            if Toward(ordered[s][k].phase) then
              n := n + 1;
            endif;
          endif;
        endif;
      endif;
    end;
  end;
  if h = PLAIN_HOME & !isundefined(plain.cd) then
    if plain.accepted then
      n := n + 1;
    endif;
  endif;
  for a: Agent do
    n := n + home[h].reserved[a];
  end;
  return n;
end;

function RecordsHeld(h: Home): 0..QUEUE_LEN+NUM_SOURCES*STAMP_MOD;
var n: 0..QUEUE_LEN+NUM_SOURCES*STAMP_MOD;
begin
  n := 0;
  for s: Source do
    for k: Stamp do
      if !Idle(s, k) then
        if ordered[s][k].queued then
          if ordered[s][k].home = h then
            n := n + 1;
          endif;
        endif;
      endif;
    end;
  end;
  if h = PLAIN_HOME & !isundefined(plain.cd) then
    if plain.queued then
      n := n + 1;
    endif;
  endif;
  return n;
end;

function HomesOf(s: Source): 0..NUM_HOMES;
var n: 0..NUM_HOMES;
begin
  n := 0;
  for h: Home do
    if exists k: Stamp do
        (At(s, k, ACCEPTED) | At(s, k, LINKED) | At(s, k, AT_HOME) | At(s, k, AT_HN)
         | At(s, k, ENDING))
        & ordered[s][k].home = h
      endexists then
      n := n + 1;
    endif;
  end;
  return n;
end;

invariant "slots"
  forall c: SlotClass do slots[c] = SlotsHeld(c) endforall
  & forall h: Home do slots[h] <= ICB_CAP endforall
  & SharedUsed() <= ICB_SHARED;

invariant "entries"
  forall h: Home do home[h].used = EntriesHeld(h) & home[h].queued = RecordsHeld(h) endforall;

invariant "one home per source"
  forall s: Source do HomesOf(s) <= 1 endforall;

liveness "drains"
  Quiescent();
