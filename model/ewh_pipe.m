type
  Thread: 0..1;
  AbortIn: 0..2;
  Line: scalarset(2);
  Port: 0..1;

  CState: enum {I, S, E, M};
  TxState: enum {Idle, Active, Committed};
  Target: enum {TxLoad, PlainStore, TxStore};
  EventKind: enum {Nothing, Load, DualLoad, Snoop, Fill, Own, Write, BeginTx, CommitTx, DrainEnd};

  -- ghost contents of the way: committed data or the speculative data of a thread
  Content: record
    spec: boolean;
    thread: Thread;
  end;

  Way: record
    tag: Line;
    state: CState;
    r: array[Thread] of boolean;
    w: array[Thread] of boolean;
    data: Content;
  end;

  LoadOp: record
    valid: boolean;
    thread: Thread;
    line: Line;
    current: boolean;
    tagHit: boolean;
  end;

  CtlOp: record
    valid: boolean;
    own: boolean;
    thread: Thread;
    line: Line;
    tx: boolean;
    partial: boolean;
    current: boolean;
    tagHit: boolean;
  end;

  Miss: record
    valid: boolean;
    thread: Thread;
    target: Target;
    current: boolean;
  end;

  Event: record
    kind: EventKind;
    port: Port;
    thread: Thread;
    other: Thread;
    line: Line;
    unique: boolean;
    refuse: boolean;
    partial: boolean;
  end;

var
  way: Way;
  tx: array[Thread] of TxState;
  signature: array[Thread] of array[Line] of boolean;
  remote: array[Line] of boolean;
  miss: array[Line] of Miss;

  -- load pipes: C1 tag-copy read, C2 compare and state decision
  c1: array[Port] of LoadOp;
  c2: array[Port] of LoadOp;

  -- control pipe: K1 tag lookup, K2 ownership check and write or read slot,
  -- K3 write slot of a read-merge-write
  k1: CtlOp;
  k2: CtlOp;
  k3: CtlOp;

  -- ghosts
  dirty: boolean;
  consumed: array[Thread] of array[Line] of boolean;
  owned: array[Thread] of array[Line] of boolean;

function Present(l: Line): boolean;
begin
  return way.state != I & !isundefined(way.tag) & way.tag = l;
end;

-- An operation carries its thread's abort epoch. The model keeps only whether
-- that epoch is still the thread's own, which is exact while fewer aborts than
-- the epoch range can fit in an operation's life.
function Live(t: Thread; current: boolean; abortNow: array[Thread] of boolean): boolean;
begin
  return current & !abortNow[t];
end;

procedure ClearLoad(var op: LoadOp);
begin
  undefine op;
  op.valid := false;
end;

procedure ClearCtl(var op: CtlOp);
begin
  undefine op;
  op.valid := false;
end;

function ThreadBusy(t: Thread; txOnly: boolean): boolean;
begin
  return (exists p: Port do
            (c1[p].valid & c1[p].thread = t) |
            (c2[p].valid & c2[p].thread = t)
          end) |
         (k1.valid & k1.thread = t & (k1.tx | !txOnly)) |
         (k2.valid & k2.thread = t & (k2.tx | !txOnly)) |
         (k3.valid & k3.thread = t & (k3.tx | !txOnly));
end;

function CtlBusy(t: Thread): boolean;
begin
  return (k1.valid & k1.thread = t) | (k2.valid & k2.thread = t) |
         (k3.valid & k3.thread = t);
end;

-- one clock edge

procedure Clock(ev: Event; abortIn: AbortIn);
var
  abortNow: array[Thread] of boolean;
  snoopLine: boolean;
  snoopAnswers: boolean;
  snoopPresent: boolean;
  fillNow: boolean;
  setR: array[Thread] of boolean;
  setW: array[Thread] of boolean;
  newConsumed: array[Thread] of array[Line] of boolean;
  writeNow: boolean;
  writeTx: boolean;
  writeThread: Thread;
  writeLine: Line;
  k2Next: CtlOp;
  k3Next: CtlOp;
  cleanCopy: boolean;
  victim: boolean;
  keepR: boolean;
  conflict: boolean;
  hit: boolean;
  tagRead: Line;
  txAccept: array[Thread] of TxState;
begin
  txAccept := tx;

  -- the tag copies return this cycle's contents before its writes
  undefine tagRead;
  if !isundefined(way.tag) then
    tagRead := way.tag;
  end;

  for t: Thread do
    abortNow[t] := abortIn = t & tx[t] = Active;
    setR[t] := false;
    setW[t] := false;
    for l: Line do
      newConsumed[t][l] := consumed[t][l];
    end;
  end;
  writeNow := false;
  cleanCopy := false;
  ClearCtl(k2Next);
  ClearCtl(k3Next);

  fillNow := ev.kind = Fill;

  -- snoop: lookup and decision in one cycle on the live flops
  snoopLine := ev.kind = Snoop;
  snoopAnswers := false;
  snoopPresent := false;
  if snoopLine then
    snoopPresent := Present(ev.line);
    if exists t: Thread do tx[t] = Committed & snoopPresent & way.w[t] end then
      snoopAnswers := false;
    else
      conflict := false;
      for t: Thread do
        if tx[t] = Active &
           ((snoopPresent & way.w[t]) |
            (ev.unique & ((snoopPresent & way.r[t]) | signature[t][ev.line]))) then
          conflict := true;
          if !ev.refuse then
            abortNow[t] := true;
          end;
        end;
      end;
      snoopAnswers := !(conflict & ev.refuse);
    end;
  end;

  -- load C2
  for p: Port do
    alias op: c2[p] do
      if op.valid then
        if !Live(op.thread, op.current, abortNow) then
          -- dropped, no response
        elsif (snoopLine & ev.line = op.line) | fillNow |
              (k2.valid & k2.thread != op.thread & k2.line = op.line) |
              (k3.valid & k3.thread != op.thread & k3.line = op.line) then
          -- replay, also for the other thread's store to the line in K2 or K3
        else
          hit := op.tagHit & way.state != I;
          if hit then
            if way.tag != op.line then
              error "load hit with a stale tag";
            end;
            conflict := exists u: Thread do u != op.thread & way.w[u] end;
            if !conflict then
              if way.data.spec & way.data.thread != op.thread then
                error "load returned speculative data of the other thread";
              end;
              setR[op.thread] := true;
              newConsumed[op.thread][op.line] := true;
            end;
          elsif !miss[op.line].valid then
            miss[op.line].valid := true;
            miss[op.line].thread := op.thread;
            miss[op.line].current := true;
            miss[op.line].target := TxLoad;
          end;
        end;
      end;
    end;
  end;

  -- control K3: write slot of a read-merge-write
  if k3.valid then
    if k3.tx & !Live(k3.thread, k3.current, abortNow) then
      -- stale epoch, dropped
    elsif (snoopLine & ev.line = k3.line) | fillNow then
      -- replay
    else
      writeNow := true;
      writeTx := k3.tx & tx[k3.thread] = Active;
      writeThread := k3.thread;
      writeLine := k3.line;
    end;
  end;

  -- control K2: ownership check on the live flops
  if k2.valid then
    alias op: k2 do
      if op.tx & !Live(op.thread, op.current, abortNow) then
        -- stale epoch, dropped
      elsif (snoopLine & ev.line = op.line) | fillNow |
            (writeNow & writeLine = op.line) then
        -- replay, also behind a K3 write of the same line, whose data and
        -- dirty state the check could not see
      else
        hit := op.tagHit & way.state != I;
        conflict := exists u: Thread do
                      u != op.thread &
                      ((hit & (way.w[u] | way.r[u])) | signature[u][op.line])
                    end;
        if conflict then
          -- local conflict, replay
        elsif op.own then
          if hit & (way.state = E | way.state = M) then
            setW[op.thread] := true;
            owned[op.thread][op.line] := true;
            cleanCopy := way.state = M & !way.w[op.thread];
          elsif !miss[op.line].valid then
            miss[op.line].valid := true;
            miss[op.line].thread := op.thread;
            miss[op.line].target := TxStore;
            miss[op.line].current := true;
          end;
        elsif hit & (way.state = E | way.state = M) &
              (!op.tx | way.w[op.thread]) then
          if op.partial then
            k3Next := op;
          elsif !writeNow then
            writeNow := true;
            writeTx := op.tx & tx[op.thread] = Active;
            writeThread := op.thread;
            writeLine := op.line;
          else
            -- the data slot is taken by K3 this cycle, replay
          end;
        elsif !op.tx & !miss[op.line].valid then
          miss[op.line].valid := true;
          miss[op.line].thread := op.thread;
          miss[op.line].target := PlainStore;
          miss[op.line].current := true;
        end;
      end;
    end;
  end;

  -- store written into the way
  if writeNow then
    if !Present(writeLine) then
      error "store written into a line that is not there";
    end;
    if way.state != E & way.state != M then
      error "store written into a line that is not owned";
    end;
    if writeTx & !way.w[writeThread] then
      error "transactional store written outside the write set";
    end;
    if !writeTx then
      for u: Thread do
        if u != writeThread & tx[u] = Active & !abortNow[u] & newConsumed[u][writeLine] then
          error "plain store written under a live read set";
        end;
      end;
      dirty := true;
    end;
    way.state := M;
    way.data.spec := writeTx;
    if writeTx then
      way.data.thread := writeThread;
    else
      undefine way.data.thread;
    end;
  end;

  -- ownership taken on a dirty line keeps a clean copy in the write-back buffer
  if cleanCopy then
    way.state := E;
    dirty := false;
  end;

  -- snoop state change
  if snoopAnswers & snoopPresent then
    dirty := false;
    if ev.unique then
      way.state := I;
      undefine way.data;
    elsif way.state = E | way.state = M then
      way.state := S;
    end;
  end;
  if snoopAnswers then
    remote[ev.line] := true;
  end;

  -- fill install, victim chosen now
  if fillNow then
    alias m: miss[ev.line] do
      victim := way.state != I & way.tag != ev.line;
      keepR := way.state != I & way.tag = ev.line;
      if victim then
        for t: Thread do
          if way.r[t] then
            signature[t][way.tag] := true;
          end;
        end;
      end;
      way.tag := ev.line;
      undefine way.data;
      way.data.spec := false;
      dirty := false;

      -- an upgrade lands on the way that holds the line and keeps its R bits
      for t: Thread do
        way.r[t] := keepR & way.r[t];
        way.w[t] := false;
      end;
      if m.target = TxStore | m.target = PlainStore | !remote[ev.line] then
        way.state := E;
        remote[ev.line] := false;
      else
        way.state := S;
      end;
      if m.target = TxLoad & m.current & tx[m.thread] = Active then
        setR[m.thread] := true;
        newConsumed[m.thread][ev.line] := true;
      end;

      -- W never joins the other thread's read set on a line. The fill cannot
      -- be retried, so either the holder or the requester aborts.
      if m.target = TxStore & m.current & tx[m.thread] = Active then
        conflict := false;
        for u: Thread do
          if u != m.thread & tx[u] = Active & (way.r[u] | signature[u][ev.line]) then
            conflict := true;
            if ev.refuse then
              abortNow[m.thread] := true;
            else
              abortNow[u] := true;
            end;
          end;
        end;
        if !(conflict & ev.refuse) then
          setW[m.thread] := true;
          owned[m.thread][ev.line] := true;
        end;
      end;
      undefine m;
      m.valid := false;
    end;
  end;

  for t: Thread do
    if setR[t] then
      way.r[t] := true;
    end;
    if setW[t] then
      way.w[t] := true;
    end;
  end;

  -- abort pulse: flash invalidate of the write set, which covers a W bit set
  -- in this same cycle, and the read set cleared
  for t: Thread do
    if abortNow[t] then
      if way.w[t] then
        if dirty then
          error "committed data lost by an abort";
        end;
        way.state := I;
        dirty := false;
        undefine way.data;
        way.w[t] := false;
      end;
      way.r[t] := false;
      for l: Line do
        signature[t][l] := false;
        newConsumed[t][l] := false;
        owned[t][l] := false;
      end;
      tx[t] := Idle;
    end;
  end;

  -- a read-set line taken by a snoop that saw no conflict
  if snoopAnswers & ev.unique then
    for t: Thread do
      if tx[t] = Active & newConsumed[t][ev.line] then
        error "read-set line taken without a conflict";
      end;
    end;
  end;
  consumed := newConsumed;

  -- commands
  switch ev.kind
  case BeginTx:
    tx[ev.thread] := Active;
  case CommitTx:
    way.r[ev.thread] := false;
    for l: Line do
      signature[ev.thread][l] := false;
      consumed[ev.thread][l] := false;
    end;
    if way.state != I then
      if way.data.spec & way.data.thread = ev.thread then
        way.data.spec := false;
        undefine way.data.thread;
        dirty := true;
      end;
    end;
    if way.w[ev.thread] then
      tx[ev.thread] := Committed;
    else
      tx[ev.thread] := Idle;
      for l: Line do
        owned[ev.thread][l] := false;
      end;
    end;
  case DrainEnd:
    way.w[ev.thread] := false;
    for l: Line do
      owned[ev.thread][l] := false;
    end;
    tx[ev.thread] := Idle;
  end;

  -- pipeline registers
  -- a tag read in the cycle of a fill install of its set returns the old tag,
  -- so the operation replays
  for p: Port do
    c2[p] := c1[p];
    if c2[p].valid then
      c2[p].tagHit := !isundefined(tagRead) & tagRead = c2[p].line;
      if fillNow then
        ClearLoad(c2[p]);
      end;
    end;
    ClearLoad(c1[p]);
  end;
  k3 := k3Next;
  k2 := k1;
  if k2.valid then
    k2.tagHit := !isundefined(tagRead) & tagRead = k2.line;
    if fillNow then
      ClearCtl(k2);
    end;
  end;
  ClearCtl(k1);

  -- accepted this cycle
  switch ev.kind
  case Load, DualLoad:
    for p: Port do
      if ev.kind = DualLoad | p = ev.port then
        alias op: c1[p] do
          op.valid := true;
          if ev.kind = DualLoad & p = 1 then
            op.thread := ev.other;
          else
            op.thread := ev.thread;
          end;
          op.line := ev.line;
          op.current := true;
        end;
      end;
    end;
  case Own, Write:
    k1.valid := true;
    k1.own := ev.kind = Own;
    k1.thread := ev.thread;
    k1.line := ev.line;
    k1.tx := txAccept[ev.thread] != Idle;
    k1.partial := ev.partial;
    k1.current := true;
  end;

  -- epoch increment: everything in flight of an aborted thread is now stale
  for t: Thread do
    if abortNow[t] then
      for p: Port do
        if c1[p].valid & c1[p].thread = t then
          c1[p].current := false;
        end;
        if c2[p].valid & c2[p].thread = t then
          c2[p].current := false;
        end;
      end;
      if k1.valid & k1.thread = t then
        k1.current := false;
      end;
      if k2.valid & k2.thread = t then
        k2.current := false;
      end;
      if k3.valid & k3.thread = t then
        k3.current := false;
      end;
      for l: Line do
        if miss[l].valid & miss[l].thread = t then
          miss[l].current := false;
        end;
      end;
    end;
  end;
end;

function NoEvent(): Event;
var
  ev: Event;
begin
  undefine ev;
  ev.kind := Nothing;
  return ev;
end;

function SnoopConflict(l: Line; unique: boolean): boolean;
begin
  return exists t: Thread do
           tx[t] = Active &
           ((Present(l) & way.w[t]) | (unique & ((Present(l) & way.r[t]) | signature[t][l])))
         end;
end;

function FillConflict(l: Line): boolean;
begin
  return miss[l].target = TxStore & miss[l].current & tx[miss[l].thread] = Active &
         exists u: Thread do
           u != miss[l].thread & tx[u] = Active &
           ((Present(l) & way.r[u]) | signature[u][l])
         end;
end;

function LiveMiss(t: Thread): boolean;
begin
  return exists l: Line do
           miss[l].valid & miss[l].thread = t & miss[l].current &
           miss[l].target != PlainStore
         end;
end;

startstate "reset"
begin
  undefine way;
  way.state := I;
  dirty := false;
  for t: Thread do
    way.r[t] := false;
    way.w[t] := false;
    tx[t] := Idle;
    for l: Line do
      signature[t][l] := false;
      consumed[t][l] := false;
      owned[t][l] := false;
    end;
  end;
  for l: Line do
    remote[l] := false;
    undefine miss[l];
    miss[l].valid := false;
  end;
  for p: Port do
    ClearLoad(c1[p]);
    ClearLoad(c2[p]);
  end;
  ClearCtl(k1);
  ClearCtl(k2);
  ClearCtl(k3);
end;

-- Each cycle takes at most one new event, and an abort pulse of either thread
-- (a = 2 is no abort). An operation accepted in the abort cycle of its own
-- thread is stale at once, so accepting loads and stores is not combined with
-- an abort pulse.

ruleset a: AbortIn do

  rule "idle cycle"
    a = 2 | tx[a] = Active
  ==>
  begin
    Clock(NoEvent(), a);
  end;

  ruleset t: Thread; l: Line do
    rule "load"
      a = 2 & tx[t] = Active
    ==>
    var
      ev: Event;
    begin
      ev := NoEvent();
      ev.kind := Load;
      ev.port := 0;
      ev.thread := t;
      ev.line := l;
      Clock(ev, a);
    end;
  end;

  -- the ports are alike, so the pair is taken in one order only
  ruleset l: Line do
    rule "two loads"
      a = 2 & tx[0] = Active & tx[1] = Active
    ==>
    var
      ev: Event;
    begin
      ev := NoEvent();
      ev.kind := DualLoad;
      ev.thread := 0;
      ev.other := 1;
      ev.line := l;
      Clock(ev, a);
    end;
  end;

  ruleset l: Line; unique: boolean; refuse: boolean do
    rule "snoop"
      (a = 2 | tx[a] = Active) & (!refuse | SnoopConflict(l, unique))
    ==>
    var
      ev: Event;
    begin
      ev := NoEvent();
      ev.kind := Snoop;
      ev.line := l;
      ev.unique := unique;
      ev.refuse := refuse;
      Clock(ev, a);
    end;
  end;

  ruleset l: Line; refuse: boolean do
    rule "fill"
      (a = 2 | tx[a] = Active) & miss[l].valid &
      (way.state = I | way.tag = l | !(exists t: Thread do way.w[t] end)) &
      (!refuse | FillConflict(l))
    ==>
    var
      ev: Event;
    begin
      ev := NoEvent();
      ev.kind := Fill;
      ev.line := l;
      ev.refuse := refuse;
      Clock(ev, a);
    end;
  end;

  ruleset t: Thread; l: Line do
    rule "ownership lookup"
      a = 2 & tx[t] = Active & !owned[t][l]
    ==>
    var
      ev: Event;
    begin
      ev := NoEvent();
      ev.kind := Own;
      ev.thread := t;
      ev.line := l;
      ev.partial := false;
      Clock(ev, a);
    end;
  end;

  ruleset t: Thread; l: Line; partial: boolean do
    rule "store drain"
      a = 2 &
      (tx[t] = Idle | owned[t][l])
    ==>
    var
      ev: Event;
    begin
      ev := NoEvent();
      ev.kind := Write;
      ev.thread := t;
      ev.line := l;
      ev.partial := partial;
      Clock(ev, a);
    end;
  end;

  ruleset t: Thread do
    rule "begin"
      (a = 2 | tx[a] = Active) & tx[t] = Idle & !CtlBusy(t) &
      !(exists l: Line do
          owned[t][l] | (miss[l].valid & miss[l].thread = t & miss[l].target = PlainStore)
        end)
    ==>
    var
      ev: Event;
    begin
      ev := NoEvent();
      ev.kind := BeginTx;
      ev.thread := t;
      Clock(ev, a);
    end;

    rule "commit"
      (a = 2 | (tx[a] = Active & a != t)) &
      tx[t] = Active & !ThreadBusy(t, true) & !LiveMiss(t)
    ==>
    var
      ev: Event;
    begin
      ev := NoEvent();
      ev.kind := CommitTx;
      ev.thread := t;
      Clock(ev, a);
    end;

    rule "drain end"
      (a = 2 | tx[a] = Active) & tx[t] = Committed & !CtlBusy(t)
    ==>
    var
      ev: Event;
    begin
      ev := NoEvent();
      ev.kind := DrainEnd;
      ev.thread := t;
      Clock(ev, a);
    end;
  end;

end;

-- properties

invariant "speculative data only in the write set"
  (way.state != I & way.data.spec) ->
  (tx[way.data.thread] = Active & way.w[way.data.thread]);

invariant "write set owned here only"
  forall t: Thread do
    way.w[t] ->
    ((way.state = E | way.state = M) & !remote[way.tag] & tx[t] != Idle &
     forall u: Thread do u = t | !way.w[u] end)
  end;

invariant "write set apart from the other read set"
  forall t: Thread do forall u: Thread do
    (t != u & way.state != I) -> !(way.w[t] & way.r[u])
  end end;

invariant "single writer"
  (way.state = E | way.state = M) -> !remote[way.tag];

invariant "read set kept"
  forall t: Thread do forall l: Line do
    (consumed[t][l] & tx[t] = Active) ->
    ((Present(l) & way.r[t]) | signature[t][l])
  end end;

invariant "owned entries pinned"
  forall t: Thread do forall l: Line do
    owned[t][l] -> (Present(l) & way.w[t])
  end end;

