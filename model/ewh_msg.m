const
  WbDepth: 2;
  Budget: 2;
  TrackerSize: 1;
  AgeMax: 11;
  Steps: 5;
  Runs: 2;
  WaitMax: 6;

type
  Cache: scalarset(3);
  Line: scalarset(2);
  AgeVal: 0..AgeMax;
  WbIndex: 0..WbDepth - 1;
  WbCount: 0..WbDepth;
  Refusals: 0..Budget;
  TrackerCount: 0..TrackerSize;
  StepCount: 0..Steps;
  WaitCount: 0..WaitMax;

  CState: enum {I, S, E, M};
  Datum: enum {Old, Cur, Spec};
  ReqKind: enum {ReadShared, ReadUnique, WriteBack, WriteClean};
  RspKind: enum {SnpAck, SnpAckData, SnpRetry, SnpRefuse};
  TxState: enum {Idle, Active, Draining};
  Policy: enum {RequesterWins, OlderWins};
  HomePhase: enum {Free, Snooping, WaitAck};

  Mshr: record
    valid: boolean;
    unique: boolean;
    sent: boolean;
    tx: boolean;
    live: boolean;
    load: boolean;
    age: AgeVal;
  end;

  WbEntry: record
    line: Line;
    data: Datum;
    clean: boolean;
    sent: boolean;
    stale: boolean;
  end;

  StoreEntry: record
    valid: boolean;
    line: Line;
    tx: boolean;
  end;

  L1: record
    state: array[Line] of CState;
    data: array[Line] of Datum;
    r: array[Line] of boolean;
    w: array[Line] of boolean;
    tx: TxState;
    stamp: AgeVal;
    mshr: array[Line] of Mshr;
    wb: array[WbIndex] of WbEntry;
    wbCount: WbCount;
    store: StoreEntry;
    refusals: array[Cache] of array[Line] of Refusals;
  end;

  Home: record
    mem: Datum;
    owner: Cache;
    sharer: array[Cache] of boolean;
    phase: HomePhase;
    requester: Cache;
    unique: boolean;
    tx: boolean;
    age: AgeVal;
    snoop: array[Cache] of boolean;
    retries: array[Cache] of Refusals;
    refused: boolean;
  end;

  Request: record
    valid: boolean;
    kind: ReqKind;
    data: Datum;
    tx: boolean;
  end;

  Response: record
    valid: boolean;
    kind: RspKind;
    data: Datum;
  end;

  Fill: record
    valid: boolean;
    exclusive: boolean;
    data: Datum;
  end;

var
  policy: Policy;
  steps: StepCount;
  cache: array[Cache] of L1;
  home: array[Line] of Home;

  -- one slot per cache, line and message class
  request: array[Cache] of array[Line] of Request;
  snoop: array[Cache] of array[Line] of boolean;
  response: array[Cache] of array[Line] of Response;
  compAck: array[Cache] of array[Line] of boolean;
  fill: array[Cache] of array[Line] of Fill;
  wbAck: array[Cache] of array[Line] of boolean;
  cancel: array[Cache] of array[Line] of boolean;

  -- ghosts of the oldest-transaction check
  refusedBy: array[Cache] of array[Line] of array[Cache] of boolean;
  refuserGone: array[Cache] of array[Line] of boolean;
  cancelledOldest: array[Cache] of boolean;

  -- ghosts of the progress check: the oldest transaction under watch, the
  -- rules fired since it became the oldest, and a retry owed after its Cancel
  watched: Cache;
  wait: WaitCount;
  owed: array[Cache] of boolean;
  owedLine: array[Cache] of Line;
  owedStore: array[Cache] of boolean;

-- ages

-- Stamps are renumbered densely after every change so that two states that
-- differ only in absolute time are one state.
procedure Compact();
var
  used: array[AgeVal] of boolean;
  rank: array[AgeVal] of AgeVal;
  next: AgeVal;
begin
  for a: AgeVal do
    used[a] := false;
  end;
  for c: Cache do
    if !isundefined(cache[c].stamp) then
      used[cache[c].stamp] := true;
    end;
    for l: Line do
      if !isundefined(cache[c].mshr[l].age) then
        used[cache[c].mshr[l].age] := true;
      end;
    end;
  end;
  for l: Line do
    if !isundefined(home[l].age) then
      used[home[l].age] := true;
    end;
  end;

  next := 0;
  for a: AgeVal do
    if used[a] then
      rank[a] := next;
      if next < AgeMax then
        next := next + 1;
      end;
    end;
  end;

  for c: Cache do
    if !isundefined(cache[c].stamp) then
      cache[c].stamp := rank[cache[c].stamp];
    end;
    for l: Line do
      if !isundefined(cache[c].mshr[l].age) then
        cache[c].mshr[l].age := rank[cache[c].mshr[l].age];
      end;
    end;
  end;
  for l: Line do
    if !isundefined(home[l].age) then
      home[l].age := rank[home[l].age];
    end;
  end;
end;

function Fresh(): AgeVal;
var
  top: AgeVal;
  any: boolean;
begin
  any := false;
  top := 0;
  for c: Cache do
    if !isundefined(cache[c].stamp) then
      if !any | cache[c].stamp > top then
        top := cache[c].stamp;
      end;
      any := true;
    end;
    for l: Line do
      if !isundefined(cache[c].mshr[l].age) then
        if !any | cache[c].mshr[l].age > top then
          top := cache[c].mshr[l].age;
        end;
        any := true;
      end;
    end;
  end;
  for l: Line do
    if !isundefined(home[l].age) then
      if !any | home[l].age > top then
        top := home[l].age;
      end;
      any := true;
    end;
  end;
  if !any then
    return 0;
  end;
  assert top < AgeMax "age range exhausted";
  return top + 1;
end;

-- older than every other stamp alive, requests of ended transactions included
function Oldest(c: Cache): boolean;
begin
  return cache[c].tx = Active &
         (forall d: Cache do
            d = c |
            ((isundefined(cache[d].stamp) | cache[c].stamp < cache[d].stamp) &
             forall l: Line do
               isundefined(cache[d].mshr[l].age) | cache[c].stamp < cache[d].mshr[l].age
             end)
          end) &
         (forall l: Line do
            isundefined(home[l].age) | home[l].requester = c | cache[c].stamp < home[l].age
          end);
end;

-- write-back buffer

function WbOldest(c: Cache; l: Line): WbCount;
var
  found: WbCount;
begin
  found := WbDepth;
  for i: WbIndex do
    if i < cache[c].wbCount then
      if cache[c].wb[i].line = l & found = WbDepth then
        found := i;
      end;
    end;
  end;
  return found;
end;

function WbSource(c: Cache; l: Line): WbCount;
var
  found: WbCount;
begin
  found := WbDepth;
  for i: WbIndex do
    if i < cache[c].wbCount then
      if cache[c].wb[i].line = l & !cache[c].wb[i].stale then
        found := i;
      end;
    end;
  end;
  return found;
end;

function WbSent(c: Cache; l: Line): WbCount;
var
  found: WbCount;
begin
  found := WbDepth;
  for i: WbIndex do
    if i < cache[c].wbCount then
      if cache[c].wb[i].line = l & cache[c].wb[i].sent then
        found := i;
      end;
    end;
  end;
  return found;
end;

procedure WbSend(c: Cache; i: WbIndex);
begin
  alias e: cache[c].wb[i] do
  alias q: request[c][e.line] do
    e.sent := true;
    q.valid := true;
    q.data := e.data;
    if e.clean then
      q.kind := WriteClean;
    else
      q.kind := WriteBack;
    end;
  end;
  end;
end;

procedure WbPush(c: Cache; l: Line; v: Datum; clean: boolean);
begin
  assert cache[c].wbCount < WbDepth "write-back buffer overflow";
  alias e: cache[c].wb[cache[c].wbCount] do
    e.line := l;
    e.data := v;
    e.clean := clean;
    e.sent := false;
    e.stale := false;
  end;
  cache[c].wbCount := cache[c].wbCount + 1;
  if WbOldest(c, l) = cache[c].wbCount - 1 & !request[c][l].valid then
    WbSend(c, cache[c].wbCount - 1);
  end;
end;

procedure WbRemove(c: Cache; i: WbIndex);
begin
  for j: WbIndex do
    if j >= i & j + 1 < cache[c].wbCount then
      cache[c].wb[j] := cache[c].wb[j + 1];
    end;
  end;
  cache[c].wbCount := cache[c].wbCount - 1;
  undefine cache[c].wb[cache[c].wbCount];
end;

-- a committed write makes every other copy of the line old

procedure Supersede(writer: Cache; l: Line);
begin
  if home[l].mem = Cur then
    home[l].mem := Old;
  end;
  for c: Cache do
    if cache[c].state[l] != I & cache[c].data[l] = Cur then
      cache[c].data[l] := Old;
    end;
    if c != writer & cache[c].tx = Active & cache[c].r[l] then
      error "write made visible under a live read set";
    end;
    for i: WbIndex do
      if i < cache[c].wbCount then
        if cache[c].wb[i].line = l & cache[c].wb[i].data = Cur then
          cache[c].wb[i].data := Old;
        end;
      end;
    end;
    if request[c][l].valid & !isundefined(request[c][l].data) then
      if request[c][l].data = Cur then
        request[c][l].data := Old;
      end;
    end;
    if response[c][l].valid & !isundefined(response[c][l].data) then
      if response[c][l].data = Cur then
        response[c][l].data := Old;
      end;
    end;
    if fill[c][l].valid & fill[c][l].data = Cur then
      fill[c][l].data := Old;
    end;
  end;
end;

-- l1 state

procedure FreeMshr(c: Cache; l: Line);
begin
  undefine cache[c].mshr[l];
  cache[c].mshr[l].valid := false;
  Compact();
end;

procedure Send(c: Cache; l: Line);
begin
  cache[c].mshr[l].sent := true;
  request[c][l].valid := true;
  undefine request[c][l].data;

  -- an entry whose transaction ended before the send keeps its flag
  request[c][l].tx := cache[c].mshr[l].tx;
  if cache[c].mshr[l].unique then
    request[c][l].kind := ReadUnique;
  else
    request[c][l].kind := ReadShared;
  end;
end;

procedure Allocate(c: Cache; l: Line; unique: boolean; load: boolean);
begin
  alias m: cache[c].mshr[l] do
    m.valid := true;
    m.unique := unique;
    m.sent := false;
    m.tx := cache[c].tx = Active;
    m.live := m.tx;
    m.load := load;
    if WbOldest(c, l) = WbDepth & !request[c][l].valid then
      Send(c, l);
    end;
    if policy = OlderWins then
      if m.tx then
        m.age := cache[c].stamp;
      else
        m.age := Fresh();
        Compact();
      end;
    end;
  end;
end;

procedure Abort(c: Cache; conflict: boolean);
begin
  assert cache[c].tx = Active "abort outside a transaction";
  for l: Line do
    if cache[c].w[l] then
      cache[c].state[l] := I;
      undefine cache[c].data[l];
      cache[c].w[l] := false;
    end;
    cache[c].r[l] := false;
    if cache[c].mshr[l].valid & cache[c].mshr[l].tx then
      cache[c].mshr[l].live := false;
      cache[c].mshr[l].load := false;
    end;
  end;
  if cache[c].store.valid & cache[c].store.tx then
    undefine cache[c].store;
    cache[c].store.valid := false;
  end;
  cache[c].tx := Idle;

  -- the stamp survives a conflict abort only
  if !conflict then
    owed[c] := false;
    undefine owedLine[c];
    undefine owedStore[c];
    undefine cache[c].stamp;
    Compact();
    cancelledOldest[c] := false;
    for r: Cache do
      for l: Line do
        if refusedBy[r][l][c] then
          refuserGone[r][l] := true;
          refusedBy[r][l][c] := false;
        end;
      end;
    end;
  end;
end;

-- A loss to a plain request ends the oldest transaction without its commit,
-- which the progress check allows like an interrupt.
procedure Lose(c: Cache);
begin
  Abort(c, true);
  owed[c] := false;
  undefine owedLine[c];
  undefine owedStore[c];
end;

procedure Tick(request: boolean);
var
  found: boolean;
begin
  found := false;
  for c: Cache do
    if policy = OlderWins & (Oldest(c) | owed[c]) then
      found := true;
      if isundefined(watched) then
        watched := c;
        wait := 0;
      elsif watched != c then
        watched := c;
        wait := 0;
      elsif request then
        if wait = WaitMax then
          error "oldest transaction not committed within the bound";
        end;
        wait := wait + 1;
      end;
    end;
  end;
  if !found then
    undefine watched;
    undefine wait;
  end;
end;

function TrackerUsed(c: Cache): TrackerCount;
var
  used: TrackerCount;
begin
  used := 0;
  for r: Cache do
    for l: Line do
      if cache[c].refusals[r][l] > 0 then
        assert used < TrackerSize "tracker overflow";
        used := used + 1;
      end;
    end;
  end;
  return used;
end;

-- snoop answer from the cache or the write-back buffer

procedure Answer(c: Cache; l: Line; unique: boolean);
var
  i: WbCount;
begin
  alias l1: cache[c] do
  alias out: response[c][l] do
    out.valid := true;
    undefine out.data;
    i := WbDepth;
    if l1.state[l] != I then
      if l1.state[l] = M then
        out.kind := SnpAckData;
        out.data := l1.data[l];
      else
        out.kind := SnpAck;
        assert WbSource(c, l) = WbDepth "clean line beside a live write-back";
      end;
      if unique then
        l1.state[l] := I;
        undefine l1.data[l];
      else
        l1.state[l] := S;
      end;
    else
      i := WbSource(c, l);
      if i != WbDepth then
        out.kind := SnpAckData;
        out.data := l1.wb[i].data;
      else
        out.kind := SnpAck;
      end;
    end;
  end;
  end;

  -- entries older than the data given are stale, and after an answer from
  -- the cache that is every entry of the line
  for j: WbIndex do
    if j < cache[c].wbCount then
      if cache[c].wb[j].line = l & (i = WbDepth | j < i) then
        cache[c].wb[j].stale := true;
      end;
    end;
  end;
end;

procedure Respond(c: Cache; l: Line; kind: RspKind);
begin
  assert !response[c][l].valid "response slot busy";
  response[c][l].valid := true;
  response[c][l].kind := kind;
  undefine response[c][l].data;
end;

-- home

procedure Finish(l: Line);
begin
  alias h: home[l] do
    h.phase := Free;
    undefine h.requester;
    undefine h.unique;
    undefine h.tx;
    undefine h.age;
    h.refused := false;
    for d: Cache do
      h.retries[d] := 0;
    end;
  end;
  Compact();
end;

procedure Grant(l: Line);
var
  others: boolean;
begin
  alias h: home[l] do
  alias f: fill[h.requester][l] do
    assert !f.valid "fill slot busy";
    f.valid := true;
    f.data := h.mem;
    if h.unique then
      for d: Cache do
        h.sharer[d] := false;
      end;
      h.owner := h.requester;
      f.exclusive := true;
    else
      others := exists d: Cache do
                  d != h.requester & h.sharer[d]
                end |
                (!isundefined(h.owner) & h.owner != h.requester);
      if others then
        if !isundefined(h.owner) then
          h.sharer[h.owner] := true;
          undefine h.owner;
        end;
        h.sharer[h.requester] := true;
        f.exclusive := false;
      else
        h.owner := h.requester;
        h.sharer[h.requester] := false;
        f.exclusive := true;
      end;
    end;
    h.phase := WaitAck;
    undefine h.unique;
    undefine h.tx;
    undefine h.age;
    for d: Cache do
      h.retries[d] := 0;
    end;
  end;
  end;
  Compact();
end;

procedure SnoopDone(l: Line);
begin
  alias h: home[l] do
    if forall d: Cache do !h.snoop[d] end then
      if h.refused then
        assert !cancel[h.requester][l] "cancel slot busy";
        cancel[h.requester][l] := true;
        Finish(l);
      else
        Grant(l);
      end;
    end;
  end;
end;

-- reset

ruleset p: Policy do
startstate "reset"
begin
  policy := p;
  steps := Steps;

  -- a run of one policy leaves the other start state without steps
  if (Runs = 0 & p = OlderWins) | (Runs = 1 & p = RequesterWins) then
    steps := 0;
  end;
  for l: Line do
    undefine home[l];
    home[l].mem := Cur;
    home[l].phase := Free;
    home[l].refused := false;
    for c: Cache do
      home[l].sharer[c] := false;
      home[l].snoop[c] := false;
      home[l].retries[c] := 0;
    end;
  end;
  for c: Cache do
    undefine cache[c];
    cache[c].tx := Idle;
    cache[c].wbCount := 0;
    cache[c].store.valid := false;
    for l: Line do
      cache[c].state[l] := I;
      cache[c].r[l] := false;
      cache[c].w[l] := false;
      cache[c].mshr[l].valid := false;
      undefine request[c][l];
      request[c][l].valid := false;
      snoop[c][l] := false;
      undefine response[c][l];
      response[c][l].valid := false;
      compAck[c][l] := false;
      undefine fill[c][l];
      fill[c][l].valid := false;
      wbAck[c][l] := false;
      cancel[c][l] := false;
      for r: Cache do
        cache[c].refusals[r][l] := 0;
        refusedBy[c][l][r] := false;
      end;
      refuserGone[c][l] := false;
    end;
    cancelledOldest[c] := false;
    owed[c] := false;
    undefine owedLine[c];
    undefine owedStore[c];
  end;
  undefine watched;
  undefine wait;
end;
end;

-- core side

ruleset c: Cache; l: Line do

  rule "load miss"
    steps > 0 &
    cache[c].tx != Active & cache[c].state[l] = I &
    !cache[c].mshr[l].valid
  ==>
  begin
    steps := steps - 1;
    Allocate(c, l, false, false);
    Tick(false);
  end;

  rule "transactional load"
    steps > 0 &
    cache[c].tx = Active & !cache[c].r[l] &
    (cache[c].state[l] != I | !cache[c].mshr[l].valid |
     (cache[c].mshr[l].live & !cache[c].mshr[l].load))
  ==>
  begin
    steps := steps - 1;
    if cache[c].state[l] != I then
      cache[c].r[l] := true;
    elsif cache[c].mshr[l].valid then
      cache[c].mshr[l].load := true;
    else
      Allocate(c, l, false, true);
    end;
    Tick(false);
  end;

  rule "store"
    steps > 0 &
    !cache[c].store.valid & cache[c].tx != Draining
  ==>
  begin
    steps := steps - 1;
    cache[c].store.valid := true;
    cache[c].store.line := l;
    cache[c].store.tx := cache[c].tx = Active;
    Tick(false);
  end;

  -- ownership for the store entry
  rule "transactional store ownership"
    cache[c].store.valid & cache[c].store.tx & cache[c].store.line = l &
    cache[c].tx = Active & !cache[c].w[l] &
    (cache[c].state[l] = E |
     (cache[c].state[l] = M & cache[c].wbCount < WbDepth) |
     (cache[c].state[l] != E & cache[c].state[l] != M & !cache[c].mshr[l].valid))
  ==>
  begin
    if cache[c].state[l] = E then
      cache[c].w[l] := true;
    elsif cache[c].state[l] = M then
      WbPush(c, l, cache[c].data[l], true);
      cache[c].state[l] := E;
      cache[c].w[l] := true;
    else
      Allocate(c, l, true, false);
    end;
    Tick(false);
  end;

  rule "store ownership"
    cache[c].store.valid & !cache[c].store.tx & cache[c].store.line = l &
    cache[c].state[l] != E & cache[c].state[l] != M & !cache[c].mshr[l].valid
  ==>
  begin
    Allocate(c, l, true, false);
    Tick(false);
  end;

  rule "store write"
    cache[c].store.valid & cache[c].store.line = l &
    ((cache[c].store.tx & cache[c].tx = Active & cache[c].w[l]) |
     (!cache[c].store.tx & (cache[c].state[l] = E | cache[c].state[l] = M)))
  ==>
  begin
    if cache[c].store.tx then
      cache[c].data[l] := Spec;
    else
      Supersede(c, l);
      cache[c].data[l] := Cur;
    end;
    cache[c].state[l] := M;
    undefine cache[c].store;
    cache[c].store.valid := false;
    Tick(false);
  end;

  rule "evict"
    steps > 0 &
    cache[c].state[l] != I & !cache[c].w[l] &
    (cache[c].state[l] != M | cache[c].wbCount < WbDepth)
  ==>
  begin
    steps := steps - 1;
    if cache[c].state[l] = M then
      WbPush(c, l, cache[c].data[l], false);
    end;
    cache[c].state[l] := I;
    undefine cache[c].data[l];
    Tick(false);
  end;

  -- fabric side of the l1

  rule "send request"
    cache[c].mshr[l].valid & !cache[c].mshr[l].sent &
    WbOldest(c, l) = WbDepth & !request[c][l].valid
  ==>
  begin
    Send(c, l);
    Tick(false);
  end;

  rule "fill"
    fill[c][l].valid
  ==>
  begin
    alias m: cache[c].mshr[l] do
    alias f: fill[c][l] do
      if !m.valid | !m.sent then
        error "fill without a request";
      end;
      if m.unique & !f.exclusive then
        error "ReadUnique answered shared";
      end;
      if f.exclusive then
        cache[c].state[l] := E;
      else
        cache[c].state[l] := S;
      end;
      cache[c].data[l] := f.data;
      if m.load & m.live then
        cache[c].r[l] := true;
      end;
      if m.unique & m.live & cache[c].store.valid & cache[c].store.tx &
         cache[c].store.line = l then
        cache[c].w[l] := true;
      end;

      -- a plain store is written in the install step, so that two waiting
      -- stores cannot take the line from each other for ever
      if m.unique & !m.tx & cache[c].store.valid & !cache[c].store.tx &
         cache[c].store.line = l then
        Supersede(c, l);
        cache[c].data[l] := Cur;
        cache[c].state[l] := M;
        undefine cache[c].store;
        cache[c].store.valid := false;
      end;
      if compAck[c][l] then
        error "CompAck slot busy";
      end;
      compAck[c][l] := true;
      undefine f;
      f.valid := false;
    end;
    end;
    FreeMshr(c, l);
    Tick(false);
  end;

  rule "cancel"
    cancel[c][l]
  ==>
  begin
    cancel[c][l] := false;
    if !cache[c].mshr[l].valid | !cache[c].mshr[l].sent then
      error "Cancel without a request";
    end;
    if !cache[c].mshr[l].tx then
      error "Cancel for a non-transactional request";
    end;
    if cache[c].mshr[l].live then
      if policy = OlderWins & Oldest(c) then
        if cancelledOldest[c] then
          error "oldest transaction cancelled twice";
        end;
        cancelledOldest[c] := true;

        -- the retry of the cancelled access must commit
        owed[c] := true;
        owedLine[c] := l;
        owedStore[c] := cache[c].mshr[l].unique;
      end;
      Abort(c, true);
    end;
    for d: Cache do
      refusedBy[c][l][d] := false;
    end;
    refuserGone[c][l] := false;
    FreeMshr(c, l);
    Tick(false);
  end;

  rule "WbAck"
    wbAck[c][l]
  ==>
  var
    i: WbCount;
  begin
    wbAck[c][l] := false;
    i := WbSent(c, l);
    if i = WbDepth then
      error "WbAck without a write-back";
    end;
    WbRemove(c, i);
    Tick(false);
  end;

  -- A snoop to a line of a committed drain is answered SnpRetry and resent
  -- until the drain ends. The snoop waits here instead, which stands for any
  -- number of those round trips and keeps the state graph free of cycles.
  rule "snoop"
    snoop[c][l] & !(cache[c].tx = Draining & cache[c].w[l])
  ==>
  var
    unique: boolean;
    conflict: boolean;
    requester: Cache;
    older: boolean;
    left: boolean;
    eldest: boolean;
    waits: boolean;
    kept: boolean;
  begin
    snoop[c][l] := false;
    if home[l].phase != Snooping | !home[l].snoop[c] then
      error "snoop outside a request";
    end;
    unique := home[l].unique;
    requester := home[l].requester;

    conflict := cache[c].tx = Active & (cache[c].w[l] | (unique & cache[c].r[l]));
    kept := false;
    if conflict then
      if policy = OlderWins then
        older := home[l].age < cache[c].stamp;
        if !older then
          alias n: cache[c].refusals[requester][l] do

            -- a requester without an entry and no entry free has spent its budget
            if n > 0 then
              left := n < Budget;
            else
              left := TrackerUsed(c) < TrackerSize;
            end;
            eldest := home[l].tx & cache[requester].mshr[l].live & Oldest(requester);

            -- The holder's own request of the line waits at the home node
            -- behind this one, so a transactional requester is refused at once.
            waits := home[l].tx & cache[c].mshr[l].valid & cache[c].mshr[l].tx &
                     cache[c].mshr[l].live;
            if left & !waits then
              if eldest then
                error "oldest transaction refused";
              end;
              n := n + 1;
              Respond(c, l, SnpRetry);
              kept := true;
            elsif home[l].tx then
              if eldest then
                error "oldest transaction refused";
              end;
              n := 0;
              refusedBy[requester][l][c] := true;
              Respond(c, l, SnpRefuse);
              kept := true;
            end;
          end;
        end;
        if !kept & home[l].tx & Oldest(c) then
          error "oldest transaction lost to a transactional request";
        end;
      end;
      if !kept then
        Lose(c);
      end;
    end;

    if !kept then
      cache[c].refusals[requester][l] := 0;
      Answer(c, l, unique);
    end;
    Tick(false);
  end;

end;

ruleset c: Cache; i: WbIndex do
  rule "send write-back"
    i < cache[c].wbCount & !cache[c].wb[i].sent &
    WbOldest(c, cache[c].wb[i].line) = i &
    !request[c][cache[c].wb[i].line].valid
  ==>
  begin
    WbSend(c, i);
    Tick(false);
  end;
end;

ruleset c: Cache do

  rule "begin"
    steps > 0 & cache[c].tx = Idle & !cache[c].store.valid
  ==>
  begin
    steps := steps - 1;
    cache[c].tx := Active;
    if policy = OlderWins & isundefined(cache[c].stamp) then
      cache[c].stamp := Fresh();
      Compact();
    end;
    Tick(false);
  end;

  -- the retry after a Cancel of the oldest transaction takes no step
  rule "retry"
    owed[c] & cache[c].tx = Idle & !cache[c].store.valid &
    !cache[c].mshr[owedLine[c]].valid
  ==>
  begin
    cache[c].tx := Active;
    alias l: owedLine[c] do
      if owedStore[c] then
        cache[c].store.valid := true;
        cache[c].store.line := l;
        cache[c].store.tx := true;
      elsif cache[c].state[l] != I then
        cache[c].r[l] := true;
      elsif cache[c].mshr[l].valid then
        error "retried load beside a request of its line";
      else
        Allocate(c, l, false, true);
      end;
    end;
    Tick(false);
  end;

  rule "commit"
    cache[c].tx = Active &
    (forall l: Line do !(cache[c].mshr[l].valid & cache[c].mshr[l].live) end) &
    (!cache[c].store.valid | cache[c].w[cache[c].store.line])
  ==>
  begin
    for l: Line do
      if cache[c].w[l] then
        Supersede(c, l);
        cache[c].data[l] := Cur;
      end;
      cache[c].r[l] := false;
      for r: Cache do
        cache[c].refusals[r][l] := 0;
        refusedBy[r][l][c] := false;
      end;
    end;
    undefine cache[c].stamp;
    Compact();
    cancelledOldest[c] := false;
    owed[c] := false;
    undefine owedLine[c];
    undefine owedStore[c];
    if exists l: Line do cache[c].w[l] end then
      cache[c].tx := Draining;
    else
      cache[c].tx := Idle;
    end;
    Tick(false);
  end;

  rule "committed drain"
    cache[c].tx = Draining
  ==>
  begin
    if cache[c].store.valid then
      cache[c].state[cache[c].store.line] := M;
      undefine cache[c].store;
      cache[c].store.valid := false;
    end;
    for l: Line do
      cache[c].w[l] := false;
    end;
    cache[c].tx := Idle;
    Tick(false);
  end;

  rule "interrupt"
    steps > 0 & cache[c].tx = Active
  ==>
  begin
    steps := steps - 1;
    Abort(c, false);
    Tick(false);
  end;

end;

-- home node

ruleset c: Cache; l: Line do

  rule "home coherent request"
    request[c][l].valid &
    (request[c][l].kind = ReadShared | request[c][l].kind = ReadUnique) &
    home[l].phase = Free
  ==>
  begin
    alias h: home[l] do
      if !cache[c].mshr[l].valid then
        error "request without an MSHR entry";
      end;
      h.phase := Snooping;
      h.requester := c;
      h.unique := request[c][l].kind = ReadUnique;
      h.tx := request[c][l].tx;
      if policy = OlderWins then
        h.age := cache[c].mshr[l].age;
      end;
      undefine request[c][l];
      request[c][l].valid := false;
      for d: Cache do
        if d != c &
           ((!isundefined(h.owner) & h.owner = d) | (h.unique & h.sharer[d])) then
          if snoop[d][l] then
            error "snoop slot busy";
          end;
          h.snoop[d] := true;
          snoop[d][l] := true;
        end;
      end;
    end;
    SnoopDone(l);
    Tick(true);
  end;

  rule "home write-back"
    request[c][l].valid &
    (request[c][l].kind = WriteBack | request[c][l].kind = WriteClean) &
    home[l].phase != Snooping
  ==>
  begin
    alias h: home[l] do
      if !isundefined(h.owner) then
        if h.owner = c then
          h.mem := request[c][l].data;
          if request[c][l].kind = WriteBack then
            undefine h.owner;
            h.sharer[c] := true;
          end;
        end;
      end;
      if wbAck[c][l] then
        error "WbAck slot busy";
      end;
      wbAck[c][l] := true;
      undefine request[c][l];
      request[c][l].valid := false;
    end;
    Tick(false);
  end;

  rule "home snoop response"
    response[c][l].valid
  ==>
  begin
    alias h: home[l] do
    alias rsp: response[c][l] do
      if h.phase != Snooping | !h.snoop[c] then
        error "snoop response without a snoop";
      end;
      switch rsp.kind
      case SnpRetry:
        if h.retries[c] = Budget then
          error "refused beyond the budget";
        end;
        h.retries[c] := h.retries[c] + 1;
        snoop[c][l] := true;
      case SnpRefuse:
        h.snoop[c] := false;
        h.refused := true;
      else
        h.snoop[c] := false;
        if rsp.kind = SnpAckData then
          h.mem := rsp.data;
        end;
        if !isundefined(h.owner) then
          if h.owner = c then
            undefine h.owner;
            h.sharer[c] := !h.unique;
          end;
        end;
        if h.unique then
          h.sharer[c] := false;
        end;
      end;
      undefine rsp;
      rsp.valid := false;
    end;
    end;
    SnoopDone(l);
    Tick(false);
  end;

  rule "home CompAck"
    compAck[c][l]
  ==>
  begin
    compAck[c][l] := false;
    if home[l].phase != WaitAck | home[l].requester != c then
      error "CompAck without a fill";
    end;
    Finish(l);
    Tick(false);
  end;

end;

function Quiescent(): boolean;
begin
  return forall l: Line do
    home[l].phase = Free &
    forall c: Cache do
      cache[c].tx = Idle & !owed[c] & !cache[c].mshr[l].valid & cache[c].wbCount = 0 &
      !cache[c].store.valid & !request[c][l].valid & !snoop[c][l] &
      !response[c][l].valid & !compAck[c][l] & !fill[c][l].valid &
      !wbAck[c][l] & !cancel[c][l]
    end
  end;
end;

-- finished programs idle here, so that a state with no rule left is a deadlock
rule "idle"
  Quiescent()
==>
begin
end;

-- properties

invariant "single writer"
  forall l: Line do forall c: Cache do
    (cache[c].state[l] = E | cache[c].state[l] = M | cache[c].w[l]) ->
    forall d: Cache do d = c | cache[d].state[l] = I end
  end end;

invariant "write set owned"
  forall l: Line do forall c: Cache do
    cache[c].w[l] ->
    ((cache[c].state[l] = E | cache[c].state[l] = M) & cache[c].tx != Idle)
  end end;

invariant "data value"
  forall l: Line do forall c: Cache do
    (cache[c].state[l] != I & !cache[c].w[l]) -> cache[c].data[l] = Cur
  end end;

invariant "fill value"
  forall l: Line do forall c: Cache do
    fill[c][l].valid -> fill[c][l].data = Cur
  end end;

-- speculative data never leaves its cache
invariant "no speculative data outside"
  forall l: Line do
    home[l].mem != Spec &
    forall c: Cache do
      (!request[c][l].valid | isundefined(request[c][l].data) | request[c][l].data != Spec) &
      (!response[c][l].valid | isundefined(response[c][l].data) | response[c][l].data != Spec) &
      forall i: WbIndex do
        i >= cache[c].wbCount | cache[c].wb[i].data != Spec
      end
    end
  end;


-- scenarios the run must reach, where those of refusal hold at once in a
-- run of requester wins, which never refuses

cover "two write-backs of one line"
  exists c: Cache do
    cache[c].wbCount = 2 & cache[c].wb[0].line = cache[c].wb[1].line
  end;

cover "snoop answered from the write-back buffer"
  exists c: Cache do exists l: Line do
    response[c][l].valid & response[c][l].kind = SnpAckData & cache[c].state[l] = I
  end end;

cover "write-back dropped as stale"
  exists c: Cache do exists l: Line do
    request[c][l].valid &
    (request[c][l].kind = WriteBack | request[c][l].kind = WriteClean) &
    home[l].phase != Snooping &
    (isundefined(home[l].owner) | home[l].owner != c)
  end end;

cover "snoop to a line with a fill pending"
  exists c: Cache do exists l: Line do
    snoop[c][l] & cache[c].mshr[l].valid & cache[c].mshr[l].sent
  end end;

cover "snoop held by a committed drain"
  exists c: Cache do exists l: Line do
    snoop[c][l] & cache[c].tx = Draining & cache[c].w[l]
  end end;

cover "fill of an aborted transaction"
  exists c: Cache do exists l: Line do
    fill[c][l].valid & cache[c].mshr[l].tx & !cache[c].mshr[l].live
  end end;

cover "refusal retried"
  Runs = 0 |
  exists c: Cache do exists l: Line do
    response[c][l].valid & response[c][l].kind = SnpRetry
  end end;

cover "refusal spent"
  Runs = 0 |
  exists c: Cache do exists l: Line do
    response[c][l].valid & response[c][l].kind = SnpRefuse
  end end;

cover "cancel of a running transaction"
  Runs = 0 |
  exists c: Cache do exists l: Line do
    cancel[c][l] & cache[c].mshr[l].live
  end end;

cover "cancel of an ended transaction"
  Runs = 0 |
  exists c: Cache do exists l: Line do
    cancel[c][l] & !cache[c].mshr[l].live
  end end;

cover "oldest transaction cancelled"
  Runs = 0 |
  exists c: Cache do exists l: Line do
    cancel[c][l] & cache[c].mshr[l].live & Oldest(c)
  end end;

cover "oldest transaction cancelled after its refuser aborted"
  Runs = 0 |
  exists c: Cache do exists l: Line do
    cancel[c][l] & cache[c].mshr[l].live & Oldest(c) & refuserGone[c][l]
  end end;

cover "no free tracker entry"
  Runs = 0 |
  exists c: Cache do exists r: Cache do exists l: Line do
    policy = OlderWins & cache[c].tx = Active & home[l].phase = Snooping &
    home[l].requester = r & snoop[c][l] & cache[c].stamp < home[l].age &
    cache[c].refusals[r][l] = 0 & TrackerUsed(c) = TrackerSize &
    (cache[c].w[l] | (home[l].unique & cache[c].r[l]))
  end end end;
