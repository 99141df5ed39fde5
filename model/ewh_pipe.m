const
  Entries: 1;
  Pin: 1;
  Nearest: 1;
  Scope: 2;
  Older: 1;
  Keep: 1;
  Interrupts: 1;
  Scrub: 0;
  Tags: 0;
  Turn: 0;
  Pending: 1;
  Drain: 0;
  Pinned: 1;
  StuckBits: 1;
  LoadTags: 1;
  ScrubBound: 11;
  RetireBound: 13;
  CopyRead: 3;

type
  Thread: 0..1;
  AbortIn: 0..2;
  Line: scalarset(2);
  Port: 0..0;
  -- thread stamps older than a snoop's requester, from Nearest up
  Position: 0..2;

  -- Scope picks the run. Local conflicts (0) take loads of thread 0, plain
  -- stores of thread 1 and transactional stores of both. Snoops (1) come
  -- beside transactional loads of thread 0 and stores of thread 1, without
  -- interrupts. Scope 2 takes everything and does not finish within the
  -- limit. Older 0 is requester wins, which keeps no tracker and no ages.
  -- Keep 0 leaves out the lines kept for a winner's retry, and Interrupts 0
  -- the interrupts of the local run. Scrub 1 adds bit flips in one row of
  -- the way, and the data scrub, to the local run. Tags 1 adds errors in
  -- the way's tag copies and the tag scrub, and Tags 2 also the retire
  -- operation. Turn 1 lets a recurring report turn a demoted entry back
  -- into a retire. Pending 1 leaves the WriteClean copy of a dirty line
  -- waiting in its slot for a grant, where 0 makes it in the lookup's K2.
  -- Drain 1 ends a committed drain only after its store is written and
  -- presents a retire while a drain holds the way, with a stuck bit in the
  -- control copy as the only tag error, the table's room fixed for the run
  -- and no loads. Drain 2 also lets the stuck copy take a second bit. Pinned 0
  -- leaves out the retire's pinned tag, and the pass that would pin it is
  -- freed all the same. StuckBits 2 lets the stuck control copy hold one or
  -- two stuck bits, and two leave it uncorrectable after every write while
  -- the load copies stay clean. LoadTags 0 takes the retire's tag from the
  -- control copy alone, without the cycle in which a retire holds the load
  -- ports.
  StuckCount: 0..2;
  PassCount: 0..2;
  EntryIndex: 0..Entries - 1;
  EntryFind: 0..Entries;
  PinCount: 0..2;

  -- requester key of the refusal tracker: loads of thread 0 and 1, stores of
  -- thread 0 and 1, the remote core
  Requester: 0..4;

  CState: enum {I, S, E, M};
  TxState: enum {Idle, Active, Committed};
  Target: enum {TxLoad, PlainStore, TxStore};
  EventKind: enum {Nothing, Load, Snoop, Fill, Own, Write, LoadAndStore, BeginTx, CommitTx,
                   DrainEnd, CopyGrant};

  -- the way's row: clean, a single-bit error, or an uncorrectable word
  RowError: enum {Good, Flip, Lost};

  -- tag copies of load port 0, load port 1 and the control port
  Copy: 0..2;

  -- raw is the line that the stored tag of a copy in error matches, and is
  -- undefined when it matches neither
  TagCopy: record
    err: RowError;
    raw: Line;
  end;

  -- ghost contents of the way: committed data or the speculative data of a
  -- thread, and in the scrub run the line that the row was written for
  Content: record
    spec: boolean;
    thread: Thread;
    line: Line;
  end;

  -- err and poison belong to the one row that the scrub run follows
  Way: record
    tag: Line;
    state: CState;
    r: array[Thread] of boolean;
    w: array[Thread] of boolean;
    data: Content;
    err: RowError;
    poison: boolean;
  end;

  -- older and allowed are the registered age compare and tracker answer of C1
  LoadOp: record
    valid: boolean;
    thread: Thread;
    line: Line;
    current: boolean;
    tagHit: boolean;
    queried: boolean;
    pinned: boolean;
    older: boolean;
    allowed: boolean;
    other: boolean;
    tagError: boolean;
  end;

  -- age[t] is the live order of a snoop's requester against thread t
  CtlOp: record
    valid: boolean;
    snoop: boolean;
    own: boolean;
    thread: Thread;
    line: Line;
    tx: boolean;
    partial: boolean;
    current: boolean;
    tagHit: boolean;
    unique: boolean;
    age: array[Thread] of boolean;
    queried: boolean;
    pinned: boolean;
    older: array[Thread] of boolean;
    allowed: boolean;
    miss: boolean;
    tagError: boolean;
    copy: boolean;
  end;

  -- A WriteClean copy of a line dirty before BEGIN waits in its slot for
  -- room in the write-back buffer. entry is a ghost: the store-buffer entry
  -- that the slot was taken for is still in the buffer.
  CopySlot: record
    valid: boolean;
    thread: Thread;
    line: Line;
    entry: boolean;
  end;

  -- The scrub queue's entry of the row, and the scrub from its grant to C2
  -- and in C3. old is a ghost: an install of the way came after the lost
  -- flag was set. fresh is a ghost: no store was written into the row
  -- after the read.
  ScrubEntry: record
    valid: boolean;
    lost: boolean;
    busy: boolean;
    stale: boolean;
    old: boolean;
  end;

  ScrubOp: record
    valid: boolean;
    cancel: boolean;
    lost: boolean;
    old: boolean;
  end;

  ScrubLate: record
    valid: boolean;
    read: boolean;
    kept: boolean;
    clean: boolean;
    line: Line;
    err: RowError;
    poison: boolean;
    fresh: boolean;
  end;

  -- The queue's tag entry of the way, and the tag scrub or retire operation
  -- in flight. The stage is the one that the operation is in for the
  -- cycle. err and line are the registered decode of the last copy read,
  -- and for a retire those of the copy that gave the tag, named by source.
  -- room is the table's answer of C1, and outcome is the retire's decision
  -- of C2, which the queue takes in C3. age counts the cycles since the
  -- entry was written. stale marks a retire in flight met by an install,
  -- and demoted a tag scrub that a retire was turned back into.
  TagEntry: record
    valid: boolean;
    busy: boolean;
    retire: boolean;
    stale: boolean;
    demoted: boolean;
    age: 0..RetireBound + CopyRead;
  end;

  TagStage: enum {ReadC1, ReadC2, Hold0, Port0C1, Port0C2, Hold1, Port1C1, Port1C2,
                  WriteGrant, WriteC1, WriteC2, RetireC1, RetireC2, RetireC3};
  TagOutcome: enum {Retired, Done, Demoted};

  -- the corrected tag that the retire pins for the way, and the draining
  -- thread whose W bit keeps it
  PinnedTag: record
    valid: boolean;
    thread: Thread;
    line: Line;
  end;

  TagOp: record
    valid: boolean;
    stage: TagStage;
    retire: boolean;
    cancel: boolean;
    err: RowError;
    line: Line;
    source: Copy;
    room: boolean;
    outcome: TagOutcome;
  end;

  Miss: record
    valid: boolean;
    thread: Thread;
    target: Target;
    current: boolean;
  end;

  Entry: record
    valid: boolean;
    requester: Requester;
    line: Line;
    pins: PinCount;
    holder: array[Thread] of boolean;
  end;

  -- the winning operation that keeps a line from the thread it aborted
  Winner: enum {WonByLoad, WonByLookup, WonByStore, WonByFill};

  Kept: record
    valid: boolean;
    line: Line;
    winner: Winner;
  end;

  Event: record
    kind: EventKind;
    port: Port;
    thread: Thread;
    line: Line;
    unique: boolean;
    position: Position;
    partial: boolean;
    own: boolean;
    other: boolean;
    scrub: boolean;
    hold: boolean;
  end;

var
  way: Way;
  tx: array[Thread] of TxState;
  signature: array[Thread] of array[Line] of boolean;
  remote: array[Line] of boolean;
  miss: array[Line] of Miss;

  -- the thread with the older stamp
  first: Thread;

  -- every abort cause is registered in its decision cycle and applied in the
  -- next one, the abort cycle
  abortReg: array[Thread] of boolean;

  -- the snoop's refusal, taken into its kept tracker entry in the next cycle
  lateTake: record
    valid: boolean;
    line: Line;
    holder: array[Thread] of boolean;
  end;

  tracker: array[EntryIndex] of Entry;

  -- indexed by the aborted thread
  kept: array[Thread] of Kept;

  copySlot: CopySlot;

  -- load pipes: C1 tag-copy read and tracker query, C2 compare and decision
  c1: array[Port] of LoadOp;
  c2: array[Port] of LoadOp;

  -- control pipe: K1 tag lookup and tracker query, K2 decision and write or
  -- read slot, K3 write slot of a read-merge-write
  k1: CtlOp;
  k2: CtlOp;
  k3: CtlOp;

  -- data scrubs of the row: one queue entry, since every report of it
  -- merges, and one scrub in flight
  scrubEntry: ScrubEntry;
  sc1: ScrubOp;
  sc2: ScrubOp;
  sc3: ScrubLate;

  -- tag copies of the way, the queue's tag entry, one tag operation in
  -- flight, the completed tag scrub that the queue remembers, the
  -- retired-way table's entry of the way, a tag pass held off for one
  -- cycle by another agent's reservation, and a retire that holds the load
  -- ports before its request
  copies: array[Copy] of TagCopy;
  tagEntry: TagEntry;
  tg: TagOp;
  remembered: boolean;
  retired: boolean;
  tagWaited: boolean;
  tagBlocked: boolean;
  pin: PinnedTag;

  -- stuck bits of the control copy, which every tag write of a valid way
  -- leaves in error, and a retired-way table without room for the way
  stuck: StuckCount;
  tableFull: boolean;

  -- tag passes ended since the way last held no error, none of which
  -- retired, pinned or found no room
  passes: PassCount;

  -- the store of the thread's owned entry is still to be written
  unwritten: array[Thread] of boolean;

  -- a pin has ended with the release of its thread's W bit
  released: boolean;

  -- ghosts
  dirty: boolean;
  consumed: array[Thread] of array[Line] of boolean;
  owned: array[Thread] of array[Line] of boolean;
  stale: array[Thread] of boolean;
  scrubbedOut: array[Line] of boolean;
  flipSinceScrub: boolean;
  loadRetry: array[Thread] of boolean;
  snoopRetry: array[Line] of boolean;
  strayMark: boolean;

function Present(l: Line): boolean;
begin
  return way.state != I & !isundefined(way.tag) & way.tag = l;
end;

-- the raw compare of a copy, which a port makes beside the check
function CopyHit(c: array[Copy] of TagCopy; k: Copy; l: Line): boolean;
begin
  if c[k].err = Good then
    return !isundefined(way.tag) & way.tag = l;
  else
    return !isundefined(c[k].raw) & c[k].raw = l;
  end;
end;

-- A control-port lookup of the pinned way compares with the pinned tag and
-- counts no syndrome of the way. The decode of the copy itself is unchanged.
function PinnedHit(p: PinnedTag; op: CtlOp): boolean;
begin
  if p.valid then
    return p.line = op.line;
  else
    return op.tagHit;
  end;
end;

function PinnedError(p: PinnedTag; op: CtlOp): boolean;
begin
  return Tags >= 1 & op.tagError & !p.valid;
end;

function Other(t: Thread): Thread;
begin
  return 1 - t;
end;

-- An operation carries its thread's abort epoch. The model keeps only whether
-- that epoch is still the thread's own, which is exact while fewer aborts than
-- the epoch range can fit in an operation's life.
function Live(t: Thread; current: boolean; abortNow: array[Thread] of boolean): boolean;
begin
  return current & !abortNow[t];
end;

-- kept lines

function KeptFrom(k: array[Thread] of Kept; t: Thread; l: Line): boolean;
begin
  return Keep = 1 & k[t].valid & k[t].line = l;
end;

-- A winner that finds a line already kept from the holder replays or retries
-- without a decision. A winner that would abort the holder again on the line
-- it keeps is an error, except in the holder's abort cycle, where the cause is
-- dropped.
procedure Win(u: Thread; l: Line; w: Winner; abortNow: array[Thread] of boolean;
              var cause: array[Thread] of boolean);
begin
  if Keep = 0 then
    cause[u] := true;
  elsif !kept[u].valid then
    cause[u] := true;
    kept[u].valid := true;
    kept[u].line := l;
    kept[u].winner := w;
  elsif kept[u].line = l & kept[u].winner = w & !abortNow[u] then
    error "one operation aborted a holder twice";
  end;
end;

procedure LetGo(u: Thread; l: Line; w: Winner);
begin
  if kept[u].valid & kept[u].line = l & kept[u].winner = w then
    undefine kept[u];
    kept[u].valid := false;
  end;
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

procedure ClearSlot(var c: CopySlot);
begin
  undefine c;
  c.valid := false;
end;

-- the slot that a copy in K2 was granted for
function SlotHolds(op: CtlOp): boolean;
begin
  return copySlot.valid & copySlot.thread = op.thread & copySlot.line = op.line;
end;

procedure ClearScrubEntry(var e: ScrubEntry);
begin
  undefine e;
  e.valid := false;
end;

procedure ClearScrubOp(var op: ScrubOp);
begin
  undefine op;
  op.valid := false;
end;

procedure ClearScrubLate(var op: ScrubLate);
begin
  undefine op;
  op.valid := false;
end;

procedure ClearTagOp(var op: TagOp);
begin
  undefine op;
  op.valid := false;
end;

procedure ClearTagEntry(var e: TagEntry);
begin
  undefine e;
  e.valid := false;
end;

procedure TagsWritten();
begin
  for k: Copy do
    undefine copies[k];
    copies[k].err := Good;
  end;
end;

procedure RowWritten();
begin
  if Scrub = 1 then
    way.err := Good;
    way.poison := false;
  end;
end;

procedure RowGone();
begin
  undefine way.err;
  undefine way.poison;
end;

-- an ownership miss decided in K2 goes to the MSHR file from K3
procedure RegisterMiss(var next: CtlOp; op: CtlOp);
begin
  undefine next;
  next.valid := true;
  next.miss := true;
  next.thread := op.thread;
  next.line := op.line;
  next.tx := op.tx;
  next.current := op.current;
end;

function ThreadBusy(t: Thread; txOnly: boolean): boolean;
begin
  return (exists p: Port do
            (c1[p].valid & c1[p].thread = t) |
            (c2[p].valid & c2[p].thread = t)
          end) |
         (k1.valid & !k1.snoop & k1.thread = t & (k1.tx | !txOnly)) |
         (k2.valid & !k2.snoop & k2.thread = t & (k2.tx | !txOnly)) |
         (k3.valid & k3.thread = t & (k3.tx | !txOnly));
end;

function CtlBusy(t: Thread): boolean;
begin
  return (k1.valid & !k1.snoop & k1.thread = t) |
         (k2.valid & !k2.snoop & k2.thread = t) |
         (k3.valid & k3.thread = t);
end;

-- refusal tracker

function Find(q: Requester; l: Line): EntryFind;
var
  found: EntryFind;
begin
  found := Entries;
  for i: EntryIndex do
    if tracker[i].valid & tracker[i].requester = q & tracker[i].line = l then
      found := i;
    end;
  end;
  return found;
end;

function FreeEntry(): EntryFind;
var
  found: EntryFind;
begin
  found := Entries;
  for i: EntryIndex do
    if !tracker[i].valid & found = Entries then
      found := i;
    end;
  end;
  return found;
end;

procedure Allocate(i: EntryIndex; q: Requester; l: Line);
begin
  alias e: tracker[i] do
    e.valid := true;
    e.requester := q;
    e.line := l;
    e.pins := 0;
    for t: Thread do
      e.holder[t] := false;
    end;
  end;
end;

-- a refusal given in C2 is recorded against its requester and line
procedure Take(q: Requester; l: Line; holder: Thread);
var
  i: EntryFind;
begin
  i := Find(q, l);
  if i = Entries & Pin = 0 then
    i := FreeEntry();
    if i != Entries then
      Allocate(i, q, l);
    end;
  end;
  if i = Entries then
    error "refusal not counted by the tracker";
  end;
  tracker[i].holder[holder] := true;
end;

procedure Unpin(q: Requester; l: Line; pinned: boolean);
var
  i: EntryFind;
begin
  if pinned then
    i := Find(q, l);
    assert i != Entries "pinned entry lost";
    assert tracker[i].pins > 0 "pin count";
    tracker[i].pins := tracker[i].pins - 1;
  end;
end;

-- The query of C1. With Pin 1 it pins the entry it finds or allocates until
-- the decision in C2, and without it the answer reads the entries of the
-- start of the cycle and allocation waits for the refusal.
procedure Query(q: Requester; l: Line; var before: array[EntryIndex] of Entry;
                var allowed: boolean; var pinned: boolean);
var
  i: EntryFind;
  hit: boolean;
  free: boolean;
begin
  -- requester wins keeps no tracker
  if Older = 0 then
    allowed := false;
    pinned := false;
  elsif Pin = 1 then
    i := Find(q, l);
    if i = Entries then
      i := FreeEntry();
      if i != Entries then
        Allocate(i, q, l);
      end;
    end;
    if i = Entries then
      allowed := false;
      pinned := false;
    else
      allowed := true;
      pinned := true;
      tracker[i].pins := tracker[i].pins + 1;
    end;
  else
    pinned := false;
    hit := false;
    free := false;
    allowed := false;
    for j: EntryIndex do
      if before[j].valid & before[j].requester = q & before[j].line = l then
        hit := true;
        allowed := true;
      end;
      if !before[j].valid then
        free := true;
      end;
    end;
    if !hit then
      allowed := free;
    end;
  end;
end;

-- A committed drain holds W on the way until its end.
function DrainHolds(): boolean;
begin
  return exists t: Thread do way.w[t] & tx[t] = Committed end;
end;

-- the W bit of a thread that is draining or at its commit point
function KeptWrite(committing: array[Thread] of boolean): boolean;
begin
  return way.state != I &
         exists t: Thread do way.w[t] & (tx[t] = Committed | committing[t]) end;
end;

function KeptThread(committing: array[Thread] of boolean): Thread;
var
  found: Thread;
begin
  undefine found;
  for t: Thread do
    if way.w[t] & (tx[t] = Committed | committing[t]) then
      found := t;
    end;
  end;
  return found;
end;

-- A demoted retire's scrub reads load port 1's copy only in the local
-- two-bit run, which takes one more copy read.
function EntryBound(): 0..RetireBound + CopyRead;
begin
  if Tags = 1 then
    return ScrubBound;
  elsif StuckBits = 2 & Scope != 1 then
    return RetireBound + CopyRead;
  else
    return RetireBound;
  end;
end;

function TagIn(s: TagStage): boolean;
begin
  return tg.valid & tg.stage = s;
end;

-- The queue presents its tag entry. With Drain 0 a retire waits for a
-- committed drain of the way to end.
function TagAsk(): boolean;
begin
  return Tags >= 1 & tagEntry.valid & !tagEntry.busy &
         (tagEntry.retire -> (Drain >= 1 | !DrainHolds()));
end;

-- A tag scrub is granted in the cycle it is presented. A retire first holds
-- the load ports for a cycle and is granted from the next one. It claims
-- the line's macros, so it waits for the second slot of a read-merge-write
-- granted in the cycle before.
function TagReady(): boolean;
begin
  return TagAsk() &
         (tagEntry.retire ->
          ((tagBlocked | LoadTags = 0) & !(k1.valid & !k1.snoop & !k1.own & k1.partial)));
end;

-- the read grant, or the write pass granted in its request cycle
function CtlFree(): boolean;
begin
  return !TagReady() & !TagIn(WriteGrant);
end;

-- In the retire run another agent can hold a reservation in the cycle in
-- which the entry is presented, so the tag pass waits one cycle and that
-- agent's operation takes the control port.
function TagHold(): boolean;
begin
  return Tags = 2 & TagReady() & !tagWaited;
end;

function CtlGrant(hold: boolean): boolean;
begin
  return hold ? TagHold() : CtlFree();
end;

-- no install in the C2 of a tag pass on the control port
function FillFree(): boolean;
begin
  return !TagIn(ReadC2) & !TagIn(WriteC2) & !TagIn(RetireC2);
end;

-- a pass that reads load port 0's copy holds that port's ready low in the
-- cycle before it takes the lookup
function LoadReady(): boolean;
begin
  return !TagIn(Hold0) & !tagBlocked;
end;

-- one clock edge

procedure Clock(ev: Event; abortIn: AbortIn);
var
  abortNow: array[Thread] of boolean;
  cause: array[Thread] of boolean;
  snoopLine: boolean;
  snoopAnswers: boolean;
  snoopPresent: boolean;
  snoopUnique: boolean;
  snoopAt: Line;
  fillNow: boolean;
  setR: array[Thread] of boolean;
  setW: array[Thread] of boolean;
  newConsumed: array[Thread] of array[Line] of boolean;
  writeNow: boolean;
  writeTx: boolean;
  writeThread: Thread;
  writeLine: Line;
  k3Next: CtlOp;
  cleanCopy: boolean;
  copyEnds: boolean;
  victim: boolean;
  keepR: boolean;
  conflict: boolean;
  hit: boolean;
  tagRead: Line;
  txAccept: array[Thread] of TxState;
  before: array[EntryIndex] of Entry;
  release: array[Requester] of array[Line] of boolean;
  holderOlder: boolean;
  u: Thread;
  loadOlder: array[Port] of boolean;
  loadQuery: array[Port] of boolean;
  ctlOlder: array[Thread] of boolean;
  ctlQuery: boolean;
  retry: boolean;
  refused: boolean;
  beaten: boolean;
  committing: array[Thread] of boolean;
  loser: array[Thread] of boolean;
  speculative: boolean;
  meets: boolean;
  held: boolean;
  commitPoint: array[Thread] of boolean;
  keptNow: array[Thread] of Kept;
  installNow: boolean;
  interlock: boolean;
  report: boolean;
  reportLost: boolean;
  sc3Next: ScrubLate;
  scrubInvalidate: boolean;
  scrubWrite: boolean;
  scrubAgain: boolean;
  lostWord: boolean;
  activeW: boolean;
  writeMerge: boolean;
  causeBefore: array[Thread] of boolean;
  scrubAborts: array[Thread] of boolean;
  rBefore: array[Thread] of boolean;
  wBefore: array[Thread] of boolean;
  copiesBefore: array[Copy] of TagCopy;
  tagGrant: boolean;
  tagReport: boolean;
  tagInterlock: boolean;
  tagWrite: boolean;
  tagDone: boolean;
  tagNext: TagStage;
  tagInvalidate: boolean;
  captured: array[Copy] of TagCopy;
  reportMerged: boolean;
  retireNow: boolean;
  turnable: boolean;
  writeBack: boolean;
  fillWaits: boolean;
  drainWait: boolean;
  pinBefore: PinnedTag;
  retireAsk: boolean;
  passEnded: boolean;
  passResolved: boolean;
begin
  txAccept := tx;
  before := tracker;
  keptNow := kept;
  fillNow := ev.kind = Fill;

  -- late take of the last snoop's refusal, ahead of this cycle's commits
  if lateTake.valid then
    for t: Thread do
      if lateTake.holder[t] then
        Take(4, lateTake.line, t);
      end;
    end;
    Unpin(4, lateTake.line, Pin = 1);
    undefine lateTake;
    lateTake.valid := false;
  end;

  -- the tag copies return this cycle's contents before its writes
  undefine tagRead;
  if !isundefined(way.tag) then
    tagRead := way.tag;
  end;
  copiesBefore := copies;
  tagGrant := TagReady() & !ev.hold;
  retireAsk := LoadTags = 1 & TagAsk() & tagEntry.retire;

  -- A retire that stopped asking for a committed drain asks again, without
  -- holding the load ports, once the drain has ended. That cycle is part of
  -- the wait.
  drainWait := Tags = 2 & Drain = 0 & tagEntry.valid & !tagEntry.busy & tagEntry.retire &
               (DrainHolds() | (LoadTags = 1 & !tagBlocked & tagEntry.age > 0));
  pinBefore := pin;
  tagReport := false;
  tagWrite := false;
  tagDone := false;
  undefine tagNext;
  tagInvalidate := false;
  retireNow := false;
  writeBack := false;
  fillWaits := false;

  -- a tag pass takes a load port's lookup only in a cycle without a load
  if c1[0].valid & (TagIn(Port0C1) | (LoadTags = 1 & TagIn(RetireC1))) then
    error "load port lookup taken beside a load";
  end;

  for t: Thread do
    abortNow[t] := tx[t] = Active & abortReg[t];
    cause[t] := abortIn = t;
    commitPoint[t] := false;

    -- Every decision sees the COMMIT of its cycle as done, except when a
    -- registered abort lands now and the commit cannot happen.
    committing[t] := ev.kind = CommitTx & ev.thread = t & tx[t] = Active &
                     !abortReg[t];
    loser[t] := false;
    setR[t] := false;
    setW[t] := false;
    for l: Line do
      newConsumed[t][l] := consumed[t][l];
    end;
  end;
  for q: Requester do
    for l: Line do
      release[q][l] := false;
    end;
  end;
  writeNow := false;
  cleanCopy := false;
  ClearCtl(k3Next);
  installNow := false;
  report := false;
  reportLost := false;
  scrubInvalidate := false;
  scrubWrite := false;
  scrubAgain := false;
  ClearScrubLate(sc3Next);
  causeBefore := cause;
  for t: Thread do
    scrubAborts[t] := false;
  end;
  rBefore := way.r;
  wBefore := way.w;

  -- Scrub C2: the way's state, R and W bits read from the flops, then the
  -- invalidation of a clean line with a known lost word, which aborts every
  -- active thread with R on it, or the read of the row
  if sc2.valid then
    alias op: sc2 do
      sc3Next.valid := true;
      sc3Next.read := false;
      sc3Next.kept := false;
      sc3Next.clean := false;
      if !op.cancel & way.state != I then
        activeW := exists t: Thread do way.w[t] & tx[t] = Active end;
        sc3Next.kept := !activeW & (way.state = M | exists t: Thread do way.w[t] end);
        sc3Next.clean := !activeW & !sc3Next.kept;
        if op.lost & op.old then
          error "scrub applied an error found before an install of its way";
        end;
        if op.lost & sc3Next.clean then
          scrubInvalidate := true;
          for t: Thread do
            if way.r[t] & tx[t] = Active & !committing[t] then
              cause[t] := true;
              scrubAborts[t] := true;
            end;
          end;
        elsif !(op.lost & activeW) then
          sc3Next.read := true;
          sc3Next.line := way.tag;
          sc3Next.err := way.err;
          sc3Next.poison := way.poison;
          sc3Next.fresh := true;
        end;
      end;
      if !sc3Next.read then
        undefine sc3Next.kept;
        undefine sc3Next.clean;
      end;
    end;
  end;

  -- Scrub C3: both words decoded, the row written back when C2 allowed it
  -- and a syndrome was nonzero, and the outcome returned to the queue
  if sc3.valid then
    lostWord := sc3.read & sc3.err = Lost;
    scrubWrite := sc3.read & sc3.err != Good & (!lostWord | sc3.kept);
    scrubAgain := lostWord & sc3.clean;
  end;
  for t: Thread do
    if cause[t] != causeBefore[t] & !scrubAborts[t] then
      error "scrub aborted a transaction that holds no R on a dropped line";
    end;
  end;

  -- Tag operation: the decode of a pass's C2, the write of all three
  -- copies, and the retire's decision and state update in C2
  if tg.valid then
    alias op: tg do
      switch op.stage
      case ReadC2:
        if way.state = I then
          tagDone := true;
        elsif op.err = Lost then
          tagNext := Hold0;
        else
          tagNext := WriteGrant;
        end;
      case Port0C2:
        tagNext := op.err = Lost ? Hold1 : WriteGrant;
      case Port1C2:
        if op.err = Lost then
          error "tag lost in every copy";
        end;
        tagNext := WriteGrant;
      case WriteC2:
        if !op.cancel & way.state != I then
          if way.tag != op.line then
            error "tag scrub wrote back a tag read before an install";
          end;
          tagWrite := true;
        end;
        tagDone := true;
      case RetireC2:
        activeW := exists t: Thread do way.w[t] & tx[t] = Active & !committing[t] end;
        writeBack := way.state = M & !activeW;

        -- A draining W bit pins the corrected tag and frees the entry,
        -- whatever the table answers, so that the drain's store write is
        -- not retried on the error. A tag lost in every copy read leaves
        -- nothing to pin or write back under, and goes to the tag scrub
        -- first.
        if KeptWrite(committing) & op.err != Lost then
          op.outcome := Done;
          writeBack := false;
          if Pinned = 1 then
            pin.valid := true;
            pin.thread := KeptThread(committing);
            pin.line := op.line;
          end;
        elsif !op.room | ((writeBack | KeptWrite(committing)) & op.err = Lost) then
          op.outcome := Demoted;
          writeBack := false;
        elsif way.state = I then
          op.outcome := Retired;
          retireNow := true;
        else
          if op.err != Lost & way.tag != op.line then
            error "retire flushed a line installed after its tag read";
          end;
          for t: Thread do
            if (way.r[t] | way.w[t]) & tx[t] = Active & !committing[t] then
              cause[t] := true;
            end;
          end;
          tagInvalidate := true;
          retireNow := true;
          op.outcome := Retired;
        end;
        tagNext := RetireC3;
      case RetireC3:
        tagDone := true;
      end;
    end;
  end;

  -- age compares of C1 and K1, registered for the decision of the next cycle
  for p: Port do
    loadQuery[p] := false;
    loadOlder[p] := false;
    if c1[p].valid then
      u := Other(c1[p].thread);
      loadQuery[p] := tx[u] = Active;
      loadOlder[p] := Older = 1 & first = u;
    end;
  end;
  ctlQuery := false;
  for t: Thread do
    ctlOlder[t] := false;
  end;
  if k1.valid then
    if k1.snoop then
      ctlQuery := exists t: Thread do tx[t] = Active end;
      for t: Thread do
        ctlOlder[t] := Older = 1 & !k1.age[t];
      end;
    else
      u := Other(k1.thread);
      ctlQuery := tx[u] = Active;

      -- a plain store takes the time of its check and is younger than any
      -- transaction
      ctlOlder[u] := Older = 1 & (!k1.tx | first = u);
    end;
  end;


  -- snoop decision in K2 on the live flops, with the registered age compare
  -- and tracker answer
  snoopLine := k2.valid & k2.snoop;
  snoopAnswers := false;
  snoopPresent := false;
  if snoopLine then
    alias op: k2 do
      snoopAt := op.line;
      snoopUnique := op.unique;
      snoopPresent := Present(op.line);
      if Tags >= 1 then
        snoopPresent := PinnedHit(pinBefore, op) & way.state != I;
      end;
      if fillNow then
        -- the fill takes the control port, and the snoop asks again
        snoopLine := false;
        Unpin(4, op.line, op.pinned);
      elsif PinnedError(pinBefore, op) & way.state != I then
        -- SnpRetry with no state change and no budget used
        snoopLine := false;
        Unpin(4, op.line, op.pinned);
        tagReport := true;
        snoopRetry[op.line] := true;
      elsif exists t: Thread do
              (tx[t] = Committed | committing[t]) & snoopPresent & way.w[t]
            end then
        -- SnpRetry for a committed drain, no budget used
        Unpin(4, op.line, op.pinned);
      else
        if snoopPresent != Present(op.line) then
          error "snoop looked up a wrong tag";
        end;
        refused := false;
        beaten := false;
        for t: Thread do
          if tx[t] = Active & !committing[t] &
             ((snoopPresent & way.w[t]) |
              (op.unique & ((snoopPresent & way.r[t]) | signature[t][op.line]))) then
            if !op.queried then
              error "conflict with a holder that was not active at the query";
            end;
            if op.older[t] then
              if op.age[t] then
                error "refused by a younger holder";
              end;
              if op.allowed then
                refused := true;
              else
                beaten := true;
              end;
            end;
          end;
        end;
        if refused then
          -- SnpRetry, neither thread aborts, and the refusal is taken in the
          -- next cycle through the entry that stays pinned until then
          lateTake.valid := true;
          lateTake.line := op.line;
          for t: Thread do
            lateTake.holder[t] :=
              tx[t] = Active & !committing[t] & op.older[t] &
              ((snoopPresent & way.w[t]) |
               (op.unique & ((snoopPresent & way.r[t]) | signature[t][op.line])));
          end;
        elsif beaten then
          -- SnpRefuse, a final answer
          Unpin(4, op.line, op.pinned);
          release[4][op.line] := true;
          snoopRetry[op.line] := false;
        else
          for t: Thread do
            if tx[t] = Active & !committing[t] &
               ((snoopPresent & way.w[t]) |
                (op.unique & ((snoopPresent & way.r[t]) | signature[t][op.line]))) then
              if !op.age[t] then
                error "older holder aborted by a younger transaction";
              end;
              loser[t] := true;
            end;
          end;
          snoopAnswers := true;
          Unpin(4, op.line, op.pinned);
          release[4][op.line] := true;
          snoopRetry[op.line] := false;
        end;
      end;
    end;
  end;

  -- load C2
  for p: Port do
    alias op: c2[p] do
      if op.valid then
        u := Other(op.thread);
        if !Live(op.thread, op.current, abortNow) then
          -- dropped, no response
          Unpin(op.thread, op.line, op.pinned);
        elsif (snoopLine & snoopAt = op.line) | fillNow | scrubInvalidate | tagInvalidate |
              (tagWrite & way.tag = op.line) |
              (k2.valid & !k2.snoop & k2.thread != op.thread & k2.line = op.line) |
              (k3.valid & !k3.miss & k3.thread != op.thread & k3.line = op.line) |
              KeptFrom(keptNow, op.thread, op.line) then
          -- replay, also for the other thread's store to the line in K2 or K3
          -- and on a line kept from the thread
          Unpin(op.thread, op.line, op.pinned);
        elsif Tags >= 1 & op.tagError & way.state != I then
          -- LoadReplay with no R bit, no miss and no abort
          Unpin(op.thread, op.line, op.pinned);
          tagReport := true;
          loadRetry[op.thread] := true;
        else
          hit := op.tagHit & way.state != I;
          if Tags >= 1 & !hit & Present(op.line) then
            error "load missed a line that is present";
          end;
          if hit then
            if way.tag != op.line then
              error "load hit with a stale tag";
            end;
            if way.w[u] & (tx[u] = Committed | committing[u]) then
              -- the committed drain holds the line, no budget used
              Unpin(op.thread, op.line, op.pinned);
            elsif way.w[u] then
              if !op.queried then
                error "conflict with a holder that was not active at the query";
              end;
              holderOlder := Older = 1 & first = u;
              if op.older & op.allowed then
                if !holderOlder then
                  error "refused by a younger holder";
                end;
                Take(op.thread, op.line, u);
              elsif op.older then
                -- budget spent, the transactional requester aborts
                if !holderOlder then
                  error "refused by a younger holder";
                end;
                cause[op.thread] := true;
              else
                -- the load replays until the holder's abort has landed
                if holderOlder then
                  error "older holder aborted by a younger transaction";
                end;
                Win(u, op.line, WonByLoad, abortNow, cause);
              end;
              Unpin(op.thread, op.line, op.pinned);
            elsif Scrub = 1 & !op.other & (way.err = Lost | way.poison) then
              -- a lost word: LoadReplay and an abort of cause error, and an
              -- uncorrectable word is reported
              cause[op.thread] := true;
              report := way.err != Good;
              reportLost := way.err = Lost;
              Unpin(op.thread, op.line, op.pinned);
            else
              if way.data.spec & way.data.thread != op.thread then
                error "load returned speculative data of the other thread";
              end;
              if Scrub = 1 & !op.other & way.err = Flip then
                report := true;
              end;
              setR[op.thread] := true;
              newConsumed[op.thread][op.line] := true;
              Unpin(op.thread, op.line, op.pinned);
              release[op.thread][op.line] := true;
              LetGo(u, op.line, WonByLoad);
              loadRetry[op.thread] := false;
            end;
          else
            if !miss[op.line].valid then
              miss[op.line].valid := true;
              miss[op.line].thread := op.thread;
              miss[op.line].current := true;
              miss[op.line].target := TxLoad;
            end;
            Unpin(op.thread, op.line, op.pinned);
            release[op.thread][op.line] := true;
            LetGo(u, op.line, WonByLoad);
            loadRetry[op.thread] := false;
          end;
        end;
      end;
    end;
  end;

  -- control K3: ownership miss, taken after the load misses of the cycle, and
  -- its release unless K2 holds an operation of the same key
  if k3.valid & k3.miss then
    if k3.tx & !Live(k3.thread, k3.current, abortNow) then
      -- stale epoch or abort cycle, dropped
    elsif !miss[k3.line].valid then
      miss[k3.line].valid := true;
      miss[k3.line].thread := k3.thread;
      miss[k3.line].target := k3.tx ? TxStore : PlainStore;
      miss[k3.line].current := true;
      if !(k2.valid & !k2.snoop & k2.thread = k3.thread & k2.line = k3.line) then
        release[k3.thread + 2][k3.line] := true;
      end;
    else
      -- refused, the lookup is made again
    end;
  end;

  -- control K3: write slot of a read-merge-write
  if k3.valid & !k3.miss then
    if k3.tx & !Live(k3.thread, k3.current, abortNow) then
      -- stale epoch, dropped
    elsif (snoopLine & snoopAt = k3.line) | fillNow then
      -- replay
    else
      writeNow := true;
      writeMerge := true;
      writeTx := k3.tx & tx[k3.thread] = Active;
      writeThread := k3.thread;
      writeLine := k3.line;
    end;
  end;

  -- control K2: ownership check on the live flops
  if k2.valid & !k2.snoop then
    alias op: k2 do
      u := Other(op.thread);
      if op.tx & !Live(op.thread, op.current, abortNow) then
        -- stale epoch, dropped
        Unpin(op.thread + 2, op.line, op.pinned);
      elsif op.copy & !SlotHolds(op) then
        -- the slot ended after its grant, and the copy has no effect
        Unpin(op.thread + 2, op.line, op.pinned);
      elsif fillNow | (writeNow & writeLine = op.line) |
            (op.tx & KeptFrom(keptNow, op.thread, op.line)) then
        -- replay, also behind a K3 write of the same line, whose data and
        -- dirty state the check could not see, and on a line kept from the
        -- thread
        Unpin(op.thread + 2, op.line, op.pinned);
      elsif PinnedError(pinBefore, op) & way.state != I then
        -- no state change and no data write, and the operation is retried
        Unpin(op.thread + 2, op.line, op.pinned);
        tagReport := true;
      else
        hit := PinnedHit(pinBefore, op) & way.state != I;
        if Tags >= 1 & hit != Present(op.line) then
          error "store looked up a wrong tag";
        end;
        if committing[u] then
          conflict := hit & way.w[u];
        else
          conflict := (hit & (way.w[u] | way.r[u])) | signature[u][op.line];
        end;
        retry := false;
        if conflict & (tx[u] = Committed | committing[u]) then
          -- the committed drain holds the line, no budget used
          retry := true;
        elsif conflict & abortNow[u] then
          -- The holder's bits stay until the flash clear at the end of its abort
          -- cycle, so the operation is retried without a decision or kept line.
          retry := true;
        elsif conflict & tx[u] = Active then
          if !op.queried then
            error "conflict with a holder that was not active at the query";
          end;
          holderOlder := Older = 1 & (!op.tx | first = u);
          retry := true;
          if op.older[u] & op.allowed then
            if !holderOlder then
              error "refused by a younger holder";
            end;
            Take(op.thread + 2, op.line, u);
          elsif op.older[u] & op.tx then
            -- budget spent, the transactional requester aborts
            if !holderOlder then
              error "refused by a younger holder";
            end;
            cause[op.thread] := true;
          else
            if op.tx & holderOlder then
              error "older holder aborted by a younger transaction";
            end;
            Win(u, op.line, op.own ? WonByLookup : WonByStore, abortNow, cause);
          end;
        elsif conflict then
          -- the signature of an idle thread is empty
          error "conflict with an idle thread";
        end;
        Unpin(op.thread + 2, op.line, op.pinned);

        if retry then
          -- refused, or the holder aborts and the store is retried once
        elsif op.copy then
          -- copy performed: slot freed, entry marked
          if !copySlot.entry then
            strayMark := true;
          end;
          ClearSlot(copySlot);
          release[op.thread + 2][op.line] := true;
          if hit & (way.state = E | way.state = M) then
            setW[op.thread] := true;
            owned[op.thread][op.line] := true;
            unwritten[op.thread] := Drain >= 1;
            cleanCopy := way.state = M & !way.w[op.thread];
            LetGo(u, op.line, WonByLookup);
          else
            -- the line was lost meanwhile, and the entry goes back to a lookup
          end;
        elsif op.own then
          if hit & (way.state = E | way.state = M) &
             (Pending = 0 | way.state = E | way.w[op.thread]) then
            setW[op.thread] := true;
            owned[op.thread][op.line] := true;
            unwritten[op.thread] := Drain >= 1;
            cleanCopy := way.state = M & !way.w[op.thread];
            release[op.thread + 2][op.line] := true;
            LetGo(u, op.line, WonByLookup);
          elsif hit & way.state = M then
            -- A dirty line is copied before its first W, and the entry waits
            -- as requested. A lookup that finds the slot taken by another
            -- line or thread is made again.
            if !copySlot.valid then
              copySlot.valid := true;
              copySlot.thread := op.thread;
              copySlot.line := op.line;
              copySlot.entry := true;
            end;
          else
            RegisterMiss(k3Next, op);
          end;
        elsif hit & (way.state = E | way.state = M) &
              (!op.tx | way.w[op.thread]) then
          if op.partial then
            k3Next := op;
            k3Next.miss := false;
            release[op.thread + 2][op.line] := true;
          elsif !writeNow then
            writeNow := true;
            writeMerge := false;
            writeTx := op.tx & tx[op.thread] = Active;
            writeThread := op.thread;
            writeLine := op.line;
            release[op.thread + 2][op.line] := true;
          else
            -- the data slot is taken by K3 this cycle, replay
          end;
        elsif !op.tx then
          RegisterMiss(k3Next, op);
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
      for t: Thread do
        if t != writeThread & tx[t] = Active & !abortNow[t] & !committing[t] &
           newConsumed[t][writeLine] then
          error "plain store written under a live read set";
        end;
        if t != writeThread & tx[t] = Active & !committing[t] &
           newConsumed[t][writeLine] then
          stale[t] := true;
        end;
      end;
      dirty := true;
    end;
    way.state := M;
    unwritten[writeThread] := false;
    LetGo(Other(writeThread), writeLine, WonByStore);
    if Scrub = 1 then
      -- a merge corrects the row and writes an uncorrectable word poisoned
      if writeMerge then
        way.poison := way.poison | way.err = Lost;
        way.err := Good;
      else
        RowWritten();
      end;
      if sc3.valid & sc3.read then
        sc3.fresh := false;
      end;
    end;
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

  -- the scrub's invalidation in C2 and its write in C3
  if scrubInvalidate then
    if dirty then
      error "dirty line invalidated by a scrub";
    end;
    if way.data.spec | exists t: Thread do way.w[t] end then
      error "write set invalidated by a scrub";
    end;
    way.state := I;
    for t: Thread do
      way.r[t] := false;
    end;
    scrubbedOut[way.tag] := true;
    undefine way.data;
    RowGone();
  end;
  if scrubWrite then
    if !sc3.fresh then
      error "scrub wrote back a row older than a store";
    end;

    -- the abort of a transaction with W may have invalidated the line since
    if way.state != I then
      if way.tag != sc3.line then
        error "scrub wrote back a row read before an install";
      end;
      way.err := Good;
      way.poison := sc3.poison | lostWord;
      way.data.line := sc3.line;
    end;
  end;
  -- only the drop of a clean line clears its R bits, whose holders abort
  if (way.r != rBefore & !scrubInvalidate) | way.w != wBefore then
    error "scrub changed an R or W bit";
  end;

  -- the tag scrub's write of all three copies, and the retire's flush and
  -- invalidation in C2
  if tagWrite then
    TagsWritten();
    flipSinceScrub := false;
  end;
  if tagInvalidate then
    if writeBack & way.data.spec then
      error "speculative data written back by a retire";
    end;
    if dirty & !writeBack then
      error "committed data lost by a retire";
    end;
    way.state := I;
    dirty := false;
    undefine way.data;
    for t: Thread do
      way.r[t] := false;
      way.w[t] := false;
    end;
  end;
  if retireNow then
    if !flipSinceScrub & stuck = 0 then
      error "way retired without an error after its tag scrub";
    end;
    retired := true;
  end;

  -- snoop state change in the decision cycle, a loser's W line answered as
  -- invalid and cleared at once
  if snoopAnswers & snoopPresent then
    speculative := exists t: Thread do loser[t] & way.w[t] end;
    if !speculative & way.data.spec then
      error "speculative data answered to a snoop";
    end;
    if speculative & dirty then
      error "committed data lost by a snoop";
    end;
    dirty := false;
    if snoopUnique | speculative then
      way.state := I;
      undefine way.data;
      RowGone();
      for t: Thread do
        way.r[t] := false;
        way.w[t] := false;
      end;
    elsif way.state = E | way.state = M then
      way.state := S;
    end;
  end;
  if snoopAnswers then
    remote[snoopAt] := true;
  end;

  -- fill install, victim chosen now
  if fillNow & Tags >= 1 & copiesBefore[2].err != Good & way.state != I & !pinBefore.valid then
    -- no install, and the line waits in its fill buffer
    fillWaits := true;
    tagReport := true;
  end;
  if fillNow & !fillWaits then
    alias m: miss[ev.line] do
      -- W never joins the other thread's read set on a line. The fill cannot
      -- be refused, so the younger of requester and holder aborts. A fill
      -- that wins waits in its buffer until the holder's abort has landed,
      -- and one that loses installs without W.
      held := false;
      meets := false;
      if m.target = TxStore & Live(m.thread, m.current, abortNow) &
         tx[m.thread] = Active then
        u := Other(m.thread);
        meets := tx[u] = Active & !committing[u] &
                 ((Present(ev.line) & way.r[u]) | signature[u][ev.line]);
        if meets & Older = 1 & first = u then
          cause[m.thread] := true;
        elsif meets then
          Win(u, ev.line, WonByFill, abortNow, cause);
          held := true;
        end;
      end;

      if !held & retired then
        -- The victim is another way of the set, which the model does not
        -- follow. An R bit set there is kept as a signature bit.
        if m.target = TxLoad & Live(m.thread, m.current, abortNow) &
           tx[m.thread] = Active then
          signature[m.thread][ev.line] := true;
          newConsumed[m.thread][ev.line] := true;
        end;
        for t: Thread do
          LetGo(t, ev.line, WonByFill);
        end;
        undefine m;
        m.valid := false;
      elsif !held then
        victim := way.state != I & way.tag != ev.line;
        keepR := Present(ev.line);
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
        installNow := true;
        if Tags >= 1 then
          TagsWritten();
        end;
        if Scrub = 1 then
          way.data.line := ev.line;
          scrubbedOut[ev.line] := false;
          RowWritten();
        end;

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
        if m.target = TxLoad & Live(m.thread, m.current, abortNow) &
           tx[m.thread] = Active then
          setR[m.thread] := true;
          newConsumed[m.thread][ev.line] := true;
        end;
        if m.target = TxStore & Live(m.thread, m.current, abortNow) &
           tx[m.thread] = Active & !meets then
          setW[m.thread] := true;
          owned[m.thread][ev.line] := true;
          unwritten[m.thread] := Drain >= 1;
          LetGo(Other(m.thread), ev.line, WonByLookup);
        end;
        for t: Thread do
          LetGo(t, ev.line, WonByFill);
        end;
        undefine m;
        m.valid := false;
      end;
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
        RowGone();
        way.w[t] := false;
      end;
      way.r[t] := false;
      for l: Line do
        signature[t][l] := false;
        newConsumed[t][l] := false;
        owned[t][l] := false;
      end;
      stale[t] := false;
      unwritten[t] := false;
      tx[t] := Idle;
    end;
  end;

  -- a read-set line taken by a snoop that saw no conflict
  if snoopAnswers & snoopUnique then
    for t: Thread do
      if tx[t] = Active & !committing[t] & !loser[t] & newConsumed[t][snoopAt] then
        error "read-set line taken without a conflict";
      end;
      if tx[t] = Active & !committing[t] & newConsumed[t][snoopAt] then
        stale[t] := true;
      end;
    end;
  end;
  consumed := newConsumed;

  -- commands
  if ev.kind = CommitTx & abortNow[ev.thread] then
    -- the abort goes first, and the COMMIT is answered TxAborted
  else
  switch ev.kind
  case BeginTx:
    tx[ev.thread] := Active;

    -- a fresh stamp is younger than every age in flight
    if Older = 1 then
      first := Other(ev.thread);
    end;
    if k1.valid & k1.snoop then
      k1.age[ev.thread] := true;
    end;
    if k2.valid & k2.snoop then
      k2.age[ev.thread] := true;
    end;
  case CommitTx:
    if abortReg[ev.thread] then
      error "thread with a registered abort committed";
    end;
    way.r[ev.thread] := false;
    for l: Line do
      signature[ev.thread][l] := false;
      consumed[ev.thread][l] := false;
    end;
    if way.state != I then
      if way.data.spec & way.data.thread = ev.thread then
        u := Other(ev.thread);
        if tx[u] = Active & consumed[u][way.tag] then
          stale[u] := true;
        end;
        way.data.spec := false;
        undefine way.data.thread;
        dirty := true;
      end;
    end;
    commitPoint[ev.thread] := true;
    if way.w[ev.thread] then
      tx[ev.thread] := Committed;
    else
      tx[ev.thread] := Idle;
      for l: Line do
        owned[ev.thread][l] := false;
      end;
      if copySlot.valid & copySlot.thread = ev.thread then
        copySlot.entry := false;
      end;
    end;

    -- the commit lets go of the thread's refusals
    for i: EntryIndex do
      if tracker[i].valid then
        tracker[i].holder[ev.thread] := false;
      end;
    end;
  case DrainEnd:
    way.w[ev.thread] := false;
    for l: Line do
      owned[ev.thread][l] := false;
    end;
    tx[ev.thread] := Idle;
    if copySlot.valid & copySlot.thread = ev.thread then
      copySlot.entry := false;
    end;
  end;
  end;

  -- A waiting copy ends without effect at its thread's abort, once its entry
  -- is owned another way, and at the commit point. The entry leaves the store
  -- buffer only after one of these in the model.
  if copySlot.valid then
    copyEnds := owned[copySlot.thread][copySlot.line] | commitPoint[copySlot.thread];
    if abortNow[copySlot.thread] | copyEnds then
      ClearSlot(copySlot);
    end;
  end;

  -- The scrub queue: the grant, the outcome of C3, the install, then the
  -- report.
  if Scrub = 1 then
    -- An install cancels a scrub granted in its cycle or in C1, before it
    -- reads the state (DR-38).
    interlock := installNow;

    ClearScrubOp(sc2);
    if sc1.valid then
      sc2 := sc1;
      if installNow then
        sc2.old := true;
        sc2.cancel := sc2.cancel | interlock;
      end;
    end;
    ClearScrubOp(sc1);
    if ev.scrub then
      sc1.valid := true;
      sc1.lost := scrubEntry.lost;
      sc1.old := scrubEntry.old | installNow;
      sc1.cancel := interlock;
      scrubEntry.busy := true;
    end;
    if sc3.valid then
      scrubEntry.busy := false;
      if scrubEntry.stale | !scrubAgain then
        ClearScrubEntry(scrubEntry);
      else
        scrubEntry.lost := true;
      end;
    end;
    sc3 := sc3Next;
    if scrubEntry.valid then
      if installNow then
        if scrubEntry.busy then
          scrubEntry.stale := true;
          scrubEntry.old := true;
        else
          ClearScrubEntry(scrubEntry);
        end;
      end;
    end;
    if report then
      if scrubEntry.valid then
        if reportLost & !scrubEntry.busy then
          scrubEntry.lost := true;
        end;
      else
        scrubEntry.valid := true;
        scrubEntry.lost := reportLost;
        scrubEntry.busy := false;
        scrubEntry.stale := false;
        scrubEntry.old := false;
      end;
    end;
  end;

  -- The tag entry: the report, the end of the operation, the stage of the
  -- next cycle with the reads of C1, the grant, then the install.
  if Tags >= 1 then
    -- An install cancels a tag scrub at any time from its read grant to the
    -- C1 of its write pass (DR-38).
    tagInterlock := installNow;

    -- a report of the way is merged into the entry it holds
    reportMerged := tagReport & tagEntry.valid;

    -- a retire that retires or pins its way, or finds no room, ends the
    -- count of passes
    passEnded := tg.valid & tagDone;
    passResolved := passEnded & tg.retire & (tg.outcome != Demoted | !tg.room);

    if tg.valid then
      if tagDone then
        if tg.retire & tagEntry.stale then
          ClearTagEntry(tagEntry);
        elsif tg.retire then
          switch tg.outcome
          case Retired, Done:
            ClearTagEntry(tagEntry);
          case Demoted:
            tagEntry.busy := false;
            tagEntry.retire := false;
            tagEntry.demoted := true;
          end;
        else
          ClearTagEntry(tagEntry);
          flipSinceScrub := false;
          if Tags = 2 then
            remembered := true;
          end;
        end;
        ClearTagOp(tg);
      else
        if !isundefined(tagNext) then
          tg.stage := tagNext;
        else
          switch tg.stage
          case ReadC1:
            tg.stage := ReadC2;
          case Hold0:
            tg.stage := Port0C1;
          case Port0C1:
            tg.stage := Port0C2;
          case Hold1:
            tg.stage := Port1C1;
          case Port1C1:
            tg.stage := Port1C2;
          case WriteGrant:
            tg.stage := WriteC1;
          case WriteC1:
            tg.stage := WriteC2;
          case RetireC1:
            tg.stage := RetireC2;
          end;
        end;
        if tagInterlock & !tg.retire then
          tg.cancel := true;
        end;

        -- A C1 read in the cycle of an install takes the new tag from the
        -- update, in every copy.
        switch tg.stage
        case ReadC2:
          tg.err := installNow ? Good : copiesBefore[2].err;
          undefine tg.line;
          if tg.err != Lost then
            tg.line := way.tag;
          end;
        case RetireC2:
          tg.room := !tableFull;

          -- the control copy's tag, else load port 0's, else load port 1's
          tg.err := installNow ? Good : copiesBefore[2].err;
          tg.source := 2;
          if LoadTags = 1 then
            for k: Copy do
              if k != 2 & tg.err = Lost & copiesBefore[k].err != Lost then
                tg.err := copiesBefore[k].err;
                tg.source := k;
              end;
            end;
          end;
          undefine tg.line;
          if tg.err != Lost then
            tg.line := way.tag;
          end;
        case Port0C2, Port1C2:
          tg.err := copiesBefore[tg.stage = Port0C2 ? 0 : 1].err;
          undefine tg.line;
          if tg.err != Lost then
            tg.line := way.tag;
          end;
        end;
      end;
    end;
    if tagGrant then
      tg.valid := true;
      tg.retire := tagEntry.retire;
      tg.stage := tg.retire ? RetireC1 : ReadC1;
      tg.cancel := !tg.retire & tagInterlock;
      tagEntry.busy := true;
    end;

    -- A recurring report turns a waiting tag scrub into a retire. A demoted
    -- entry stays a tag scrub until its pass has rewritten the tag.
    if Tags = 2 & reportMerged & !tagDone & tagEntry.valid & !tagEntry.busy &
       !tagEntry.retire & remembered then
      turnable := Turn = 1 | !tagEntry.demoted;
      if turnable then
        tagEntry.retire := true;
      end;
    end;

    -- The age counts every cycle except those in which a retire waits for a
    -- committed drain or a pass is held off.
    if tagEntry.valid & !drainWait & !ev.hold then
      if tagEntry.age = EntryBound() then
        error "tag entry not done within the bound";
      end;
      tagEntry.age := tagEntry.age + 1;
    end;

    if tagReport & !reportMerged & !tagEntry.valid then
      tagEntry.valid := true;
      tagEntry.busy := false;
      tagEntry.retire := Tags = 2 & remembered;
      tagEntry.stale := false;
      tagEntry.demoted := false;
      tagEntry.age := 0;
    end;
    if installNow & tagEntry.valid & !tagEntry.busy then
      ClearTagEntry(tagEntry);
    elsif installNow & tagEntry.valid & tagEntry.retire then
      tagEntry.stale := true;
    end;
    tagWaited := ev.hold;
    tagBlocked := retireAsk & !tagGrant;

    -- A stuck bit shows again in every tag written to a valid way.
    if stuck > 0 & (tagWrite | installNow) & way.state != I then
      copies[2].err := stuck = 2 ? Lost : Flip;
      flipSinceScrub := true;
    end;

    -- The pin ends with its thread's W bit or at an install. A tag scrub
    -- writes the same tag and leaves it.
    if pin.valid & (installNow | !way.w[pin.thread]) then
      released := released | !installNow;
      undefine pin;
      pin.valid := false;
    end;

    -- the errors of an invalid way no longer count
    if way.state = I then
      TagsWritten();
    end;

    -- With room in the table a tag error that one copy still holds is gone
    -- after one scrub and one retire of its way.
    if Tags = 2 then
      if way.state = I | installNow | passResolved |
         forall k: Copy do copies[k].err = Good end then
        passes := 0;
      elsif passEnded then
        if passes = 2 then
          error "tag error outlived one scrub and one retire";
        end;
        passes := passes + 1;
      end;
    end;
  end;

  -- A transactional load or ownership lookup is not retried once its
  -- transaction has ended, so its line is let go.
  for t: Thread do
    if kept[t].valid & tx[Other(t)] != Active &
       (kept[t].winner = WonByLoad | kept[t].winner = WonByLookup) then
      undefine kept[t];
      kept[t].valid := false;
    end;
  end;

  -- A thread that the decisions counted as committed reaches its commit
  -- point now, and none of them aborts it.
  for t: Thread do
    if committing[t] & !commitPoint[t] then
      error "decision counted a thread as committed that does not commit";
    end;
    if cause[t] & commitPoint[t] then
      error "abort decided for a thread at its commit point";
    end;
  end;

  -- A cause decided in the abort cycle carries the old epoch and is dropped.
  for t: Thread do
    abortReg[t] := (cause[t] | loser[t]) & tx[t] = Active & !abortNow[t];
  end;

  -- pipeline registers
  -- a lookup in C1 in the cycle of a tag scrub's write takes the new
  -- codeword from the update
  captured := copiesBefore;
  if tagWrite then
    captured := copies;
  end;
  -- a tag read in the cycle of a fill install of its set returns the old tag,
  -- so the operation replays
  for p: Port do
    c2[p] := c1[p];
    if c2[p].valid then
      c2[p].tagHit := !isundefined(tagRead) & tagRead = c2[p].line;
      if Tags >= 1 then
        c2[p].tagHit := CopyHit(captured, p, c2[p].line);
        c2[p].tagError := captured[p].err != Good;
      end;
      if fillNow then
        ClearLoad(c2[p]);
      end;
    end;
    ClearLoad(c1[p]);
  end;
  k3 := k3Next;
  k2 := k1;
  if k2.valid & !k2.snoop then
    k2.tagHit := !isundefined(tagRead) & tagRead = k2.line;
  end;
  if k2.valid & Tags >= 1 then
    k2.tagHit := CopyHit(captured, 2, k2.line);
    k2.tagError := captured[2].err != Good;
  end;
  if k2.valid then
    if fillNow then
      ClearCtl(k2);
    end;
  end;
  ClearCtl(k1);

  -- tracker queries of C1 and K1 in port order: snoop or drain, then the load
  if k2.valid then
    k2.queried := ctlQuery;
    k2.pinned := false;
    if ctlQuery then
      k2.older := ctlOlder;
      if k2.snoop then
        Query(4, k2.line, before, k2.allowed, k2.pinned);
      else
        Query(k2.thread + 2, k2.line, before, k2.allowed, k2.pinned);
      end;
    end;
  end;
  for p: Port do
    if c2[p].valid then
      c2[p].queried := loadQuery[p];
      c2[p].pinned := false;
      if loadQuery[p] then
        c2[p].older := loadOlder[p];
        Query(c2[p].thread, c2[p].line, before, c2[p].allowed, c2[p].pinned);
      end;
    end;
  end;

  -- entries freed by a final answer or once no holder is left, never while
  -- pinned by a query
  for i: EntryIndex do
    alias e: tracker[i] do
      if e.valid then
        if e.pins = 0 &
           (release[e.requester][e.line] | forall t: Thread do !e.holder[t] end) then
          undefine e;
          e.valid := false;
        end;
      end;
    end;
  end;

  -- accepted this cycle
  switch ev.kind
  case Load, LoadAndStore:
    alias op: c1[ev.port] do
      op.valid := true;
      op.thread := ev.thread;
      op.line := ev.line;
      op.current := true;
      if Scrub = 1 then
        op.other := ev.other;
      end;
    end;
  end;
  switch ev.kind
  case Own, Write, LoadAndStore:
    u := ev.thread;
    if ev.kind = LoadAndStore then
      u := Other(ev.thread);
    end;
    k1.valid := true;
    k1.snoop := false;
    k1.own := ev.kind = Own | (ev.kind = LoadAndStore & ev.own);
    k1.thread := u;
    k1.line := ev.line;
    k1.tx := txAccept[u] != Idle;
    k1.partial := ev.partial;
    k1.current := true;
    k1.copy := false;
  case CopyGrant:
    k1.valid := true;
    k1.snoop := false;
    k1.own := true;
    k1.copy := true;
    k1.thread := ev.thread;
    k1.line := ev.line;
    k1.tx := true;
    k1.partial := false;
    k1.current := true;
  case Snoop:
    k1.valid := true;
    k1.snoop := true;
    k1.copy := false;
    k1.line := ev.line;
    k1.unique := ev.unique;
    k1.current := true;
    for t: Thread do
      -- position counts the thread stamps older than the requester
      k1.age[t] := ev.position = 0 | (ev.position = 1 & t != first);
    end;
  end;

  -- A thread that is not running takes a fresh stamp at its next BEGIN, so
  -- its place in the age order is known and is not kept in the state.
  for t: Thread do
    if tx[t] != Active then
      if k1.valid & k1.snoop then
        k1.age[t] := true;
      end;
      if k2.valid & k2.snoop then
        k2.age[t] := true;
      end;
    end;
  end;
  if Older = 0 | (tx[0] != Active & tx[1] != Active) then
    first := 0;
  elsif tx[0] != Active then
    first := 1;
  elsif tx[1] != Active then
    first := 0;
  end;

  -- epoch increment: the transactional work in flight of an aborted thread is
  -- now stale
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
      if k1.valid & !k1.snoop & k1.thread = t then
        k1.current := false;
      end;
      if k2.valid & !k2.snoop & k2.thread = t then
        k2.current := false;
      end;
      if k3.valid & k3.thread = t then
        k3.current := false;
      end;
      for l: Line do
        if miss[l].valid & miss[l].thread = t & miss[l].target != PlainStore then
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
  ev.other := false;
  ev.scrub := false;
  ev.hold := false;
  return ev;
end;

-- The queue presents its entry to the scrub, which has one operation in
-- flight. A read-merge-write granted in the cycle before holds the row's
-- macro in its second slot, which is the scrub's first.
function ScrubReady(): boolean;
begin
  return Scrub = 1 & scrubEntry.valid & !scrubEntry.busy &
         !sc1.valid & !sc2.valid & !sc3.valid &
         !(k1.valid & !k1.snoop & !k1.own & k1.partial);
end;

-- The scrub granted in the cycle before holds the row's macro in the first
-- slot of a load or drain write accepted now, or in the second.
function RowFree(): boolean;
begin
  return !sc1.valid;
end;

-- the store buffer holds the line of a lookup in K2 and of a miss in K3
function Held(t: Thread; l: Line): boolean;
begin
  return (k2.valid & !k2.snoop & k2.own & !k2.copy & k2.thread = t & k2.line = l) |
         (k3.valid & k3.miss & k3.thread = t & k3.line = l);
end;

-- a copy granted to the control port and not yet through K2
function CopyBusy(): boolean;
begin
  return (k1.valid & !k1.snoop & k1.copy) | (k2.valid & !k2.snoop & k2.copy);
end;

-- an entry that waits for its copy keeps the COMMIT off until it is owned
function Requested(t: Thread): boolean;
begin
  return copySlot.valid & copySlot.thread = t & !owned[t][copySlot.line];
end;

function LiveMiss(t: Thread): boolean;
begin
  return exists l: Line do
           miss[l].valid & miss[l].thread = t & miss[l].current &
           miss[l].target != PlainStore
         end;
end;

-- Without interrupts a transaction that holds W in the way takes no new access
-- to the other line, which the block would end with a capacity abort.
function Overflows(t: Thread; l: Line): boolean;
begin
  return Interrupts = 0 & way.state != I & way.tag != l & way.w[t];
end;

-- A transactional fill whose only way holds a W line of its own thread never
-- installs, and the thread aborts with cause capacity.
function CapacityAbort(t: Thread): boolean;
begin
  return way.state != I & way.w[t] &
         exists l: Line do
           miss[l].valid & miss[l].thread = t & miss[l].current &
           miss[l].target != PlainStore & way.tag != l
         end;
end;

-- With Drain 1 or 2 the table's room is fixed for the run, because a full
-- table stays full and a retire that finds room finds it at every pass. The
-- snoop run keeps room in the table, because with the table full a stuck bit
-- of the control copy has every snoop of the set answered SnpRetry.
ruleset full: boolean do
startstate "reset"
begin
  undefine way;
  way.state := I;
  dirty := false;
  first := 0;
  undefine lateTake;
  lateTake.valid := false;
  for t: Thread do
    abortReg[t] := false;
    stale[t] := false;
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
  for i: EntryIndex do
    undefine tracker[i];
    tracker[i].valid := false;
  end;
  for t: Thread do
    undefine kept[t];
    kept[t].valid := false;
  end;
  for p: Port do
    ClearLoad(c1[p]);
    ClearLoad(c2[p]);
  end;
  ClearCtl(k1);
  ClearCtl(k2);
  ClearCtl(k3);
  ClearScrubEntry(scrubEntry);
  ClearScrubOp(sc1);
  ClearScrubOp(sc2);
  ClearScrubLate(sc3);
  for l: Line do
    scrubbedOut[l] := false;
  end;
  TagsWritten();
  ClearTagEntry(tagEntry);
  ClearTagOp(tg);
  remembered := false;
  retired := false;
  tagWaited := false;
  flipSinceScrub := false;
  for l: Line do
    snoopRetry[l] := false;
  end;
  for t: Thread do
    loadRetry[t] := false;
  end;
  ClearSlot(copySlot);
  strayMark := false;
  undefine pin;
  pin.valid := false;
  stuck := 0;
  tagBlocked := false;
  passes := 0;
  tableFull := Drain >= 1 & Scope != 1 & full;
  for t: Thread do
    unwritten[t] := false;
  end;
  released := false;
end;
end;

-- Each cycle takes at most one new event, or a load beside a store of the
-- other thread. An interrupt of either thread (a = 2 is none) is decided in
-- an idle cycle or with a fill install, and like every other cause it lands
-- in the next cycle beside any event. Without interrupts the same input
-- carries the capacity abort of a fill that cannot install, which the
-- interrupts otherwise stand for. The control port takes one new
-- operation a cycle, and only a snoop of the other line may follow a snoop,
-- because the home node never has two snoops of one line at this cache. The
-- snoop run takes no interrupts, which the local run covers, to stay within
-- the time limit.

ruleset a: AbortIn do

  rule "idle cycle"
    a = 2 |
    (tx[a] = Active & !abortReg[a] &
     ((Scope != 1 & Interrupts = 1) | (Interrupts = 0 & CapacityAbort(a))))
  ==>
  begin
    Clock(NoEvent(), a);
  end;

  -- In the scrub run a load reads the followed row, or another chunk of the
  -- line, whose macro the scrub does not claim, so a scrub may be granted in
  -- the cycle of that load.
  ruleset t: Thread; l: Line; other: boolean; scrub: boolean do
    rule "load"
      a = 2 & tx[t] = Active & (Scope = 2 | t = 0) & !Overflows(t, l) &
      (other -> Scrub = 1) & (other | RowFree()) & (scrub -> (other & ScrubReady())) &
      LoadReady() & Drain = 0
    ==>
    var
      ev: Event;
    begin
      ev := NoEvent();
      ev.kind := Load;
      ev.port := 0;
      ev.thread := t;
      ev.line := l;
      ev.other := other;
      ev.scrub := scrub;
      Clock(ev, a);
    end;
  end;

  rule "scrub"
    a = 2 & ScrubReady()
  ==>
  var
    ev: Event;
  begin
    ev := NoEvent();
    ev.scrub := true;
    Clock(ev, a);
  end;

  ruleset l: Line; unique: boolean; position: Position; hold: boolean do
    rule "snoop"
      a = 2 & (!k1.valid | (k1.snoop & k1.line != l & unique)) & Scope != 0 & CtlGrant(hold) &
      ((Older = 1 & position >= Nearest) | (Older = 0 & position = 0)) &
      (exists t: Thread do tx[t] = Active end) &
      (Present(l) | miss[l].valid | exists t: Thread do signature[t][l] end)
    ==>
    var
      ev: Event;
    begin
      ev := NoEvent();
      ev.kind := Snoop;
      ev.line := l;
      ev.unique := unique;
      ev.position := position;
      ev.hold := hold;
      Clock(ev, a);
    end;
  end;

  -- A fill takes the four macros of the set in both slots, so its install
  -- never comes in the scrub's C2 or C3. It may come in the scrub's grant
  -- cycle.
  ruleset l: Line; scrub: boolean do
    rule "fill"
      (a = 2 | (tx[a] = Active & !abortReg[a] & Scope != 1 & Interrupts = 1)) &
      miss[l].valid &
      (way.state = I | way.tag = l | !(exists t: Thread do way.w[t] end)) &
      !sc2.valid & !sc3.valid & FillFree() & (scrub -> ScrubReady())
    ==>
    var
      ev: Event;
    begin
      ev := NoEvent();
      ev.kind := Fill;
      ev.line := l;
      ev.scrub := scrub;
      Clock(ev, a);
    end;
  end;

  ruleset t: Thread; l: Line; hold: boolean do
    rule "ownership lookup"
      a = 2 & tx[t] = Active & !owned[t][l] & !Held(t, l) & !k1.valid & CtlGrant(hold) &
      (Scope != 1 | t = 1) & !Overflows(t, l)
    ==>
    var
      ev: Event;
    begin
      ev := NoEvent();
      ev.kind := Own;
      ev.thread := t;
      ev.line := l;
      ev.partial := false;
      ev.hold := hold;
      Clock(ev, a);
    end;
  end;

  ruleset t: Thread; l: Line; partial: boolean; hold: boolean do
    rule "store drain"
      a = 2 & (tx[t] = Idle | owned[t][l]) & !k1.valid & RowFree() & CtlGrant(hold) &
      ((tx[t] = Idle & Interrupts = 1) | !partial) &
      (tx[t] != Idle | Scope = 2 | (Scope = 0 & t = 1))
    ==>
    var
      ev: Event;
    begin
      ev := NoEvent();
      ev.kind := Write;
      ev.thread := t;
      ev.line := l;
      ev.partial := partial;
      ev.hold := hold;
      Clock(ev, a);
    end;
  end;

  -- A load accepted beside the other thread's ownership lookup or plain store
  -- of the same line meets it with C2 in the cycle of K2.
  ruleset t: Thread; l: Line; own: boolean; partial: boolean; hold: boolean do
    rule "load and store"
      a = 2 & tx[t] = Active & (Scope = 2 | t = 0) & !k1.valid & !Overflows(t, l) & Drain = 0 &
      CtlGrant(hold) & LoadReady() &
      (Interrupts = 1 | !partial) & RowFree() &
      (own -> (!partial & tx[Other(t)] = Active & !owned[Other(t)][l] &
               !Held(Other(t), l) & !Overflows(Other(t), l))) &
      (!own -> (tx[Other(t)] = Idle & Scope != 1))
    ==>
    var
      ev: Event;
    begin
      ev := NoEvent();
      ev.kind := LoadAndStore;
      ev.port := 0;
      ev.thread := t;
      ev.line := l;
      ev.own := own;
      ev.partial := partial;
      ev.hold := hold;
      Clock(ev, a);
    end;
  end;

  -- The write-back buffer's room is an input, so a waiting copy may be
  -- granted in any cycle in which the control port takes a new operation.
  ruleset hold: boolean do
    rule "copy grant"
      a = 2 & copySlot.valid & !CopyBusy() & !k1.valid & RowFree() & CtlGrant(hold)
    ==>
    var
      ev: Event;
    begin
      ev := NoEvent();
      ev.kind := CopyGrant;
      ev.thread := copySlot.thread;
      ev.line := copySlot.line;
      ev.hold := hold;
      Clock(ev, a);
    end;
  end;

  ruleset t: Thread do
    rule "begin"
      a = 2 & tx[t] = Idle & !CtlBusy(t) & ((Scrub = 1 | (Tags >= 1 & Scope = 0)) -> t = 0) &
      !(exists l: Line do
          owned[t][l] | (miss[l].valid & miss[l].thread = t & miss[l].target = PlainStore)
        end) &
      !(kept[Other(t)].valid & kept[Other(t)].winner = WonByStore)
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
      a = 2 & tx[t] = Active & !ThreadBusy(t, true) & !LiveMiss(t) & !Requested(t)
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
      a = 2 & tx[t] = Committed & !CtlBusy(t) & !unwritten[t]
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

-- A single-bit or double-bit flip in the followed row of a valid line,
-- between two cycles, as the testbench backdoor makes it. A row takes a
-- second flip only after a single one.
ruleset e: RowError do
  rule "bit flip"
    Scrub = 1 & way.state != I & e != Good & way.err != Lost &
    !(way.err = Flip & e = Flip)
  ==>
  begin
    way.err := e;
  end;
end;

-- A single-bit or double-bit flip in one tag copy of a valid way, as the
-- backdoor makes it. The stored tag of load port 0's copy can match the
-- other line, and every other copy in error matches neither. A copy takes a
-- second bit only after a single one. A flip starts only when every copy
-- holds the tag and no tag operation is queued, except that in the tag
-- scrub run and the local two-bit run load port 0's copy can lose its tag
-- beside a lost control copy, which sends the pass on to load port 1's
-- copy. The snoop run flips one bit of the control copy only, and the other
-- drain runs flip only a second bit of the stuck copy, with Drain 2.
ruleset k: Copy; e: RowError; matches: boolean do
  rule "tag flip"
    Tags >= 1 & way.state != I & e != Good & copies[k].err != Lost &
    !(copies[k].err = Flip & e = Flip) & (matches -> (k = 0 & copies[k].err = Good)) &
    (Scope = 1 -> (k = 2 & e = Flip)) &
    (Drain >= 1 -> ((Drain = 2 & stuck = 1 & k = 2) | (StuckBits = 2 & stuck = 2 & k = 0))) &
    (copies[k].err = Good ->
     ((!tagEntry.valid & forall j: Copy do copies[j].err = Good end) |
      ((Tags = 1 | StuckBits = 2) & k = 0 & e = Lost & copies[2].err = Lost &
       copies[1].err = Good)))
  ==>
  begin
    if copies[k].err = Good then
      undefine copies[k].raw;
      if matches then
        for l: Line do
          if l != way.tag then
            copies[k].raw := l;
          end;
        end;
      end;
    end;
    copies[k].err := e;
    flipSinceScrub := true;
  end;
end;

-- Stuck bits of the control copy, which a tag scrub's write leaves in error.
-- They start like a flip and stay with the way when its line changes.
ruleset bits: 1..StuckBits do
  rule "stuck bit"
    Drain >= 1 & stuck = 0 & way.state != I & !tagEntry.valid &
    forall j: Copy do copies[j].err = Good end
  ==>
  begin
    stuck := bits;
    copies[2].err := bits = 2 ? Lost : Flip;
    flipSinceScrub := true;
  end;
end;

-- The table's answer registered in a retire's C1 can be that it has no
-- room, because other ways fill it or the way is the last of its set. The
-- answer is chosen for each retire, which also lets a later retire find
-- room that the block's table would not give back.
rule "table without room"
  Tags = 2 & Drain = 0 & TagIn(RetireC2) & tg.room
==>
begin
  tg.room := false;
end;

-- properties

invariant "W bit of a running or draining transaction"
  forall t: Thread do
    way.w[t] -> tx[t] != Idle
  end;

invariant "marks name live entries"
  !strayMark;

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
    (consumed[t][l] & tx[t] = Active & !abortReg[t]) ->
    ((Present(l) & way.r[t]) | signature[t][l])
  end end;

invariant "owned entries pinned"
  forall t: Thread do forall l: Line do
    (owned[t][l] & !abortReg[t]) -> (Present(l) & way.w[t])
  end end;

invariant "registered abort lands in the next cycle"
  forall t: Thread do
    abortReg[t] -> tx[t] = Active
  end;

-- A transaction whose read value another agent has overwritten has its abort
-- registered and never commits, so committed transactions serialize in commit
-- order.
invariant "committed reads current"
  forall t: Thread do
    stale[t] -> (tx[t] = Active & abortReg[t])
  end;

invariant "no R or W bit after the abort cycle"
  forall t: Thread do
    tx[t] = Idle ->
    (!way.r[t] & !way.w[t] & forall l: Line do !signature[t][l] end)
  end;

-- once its abort has landed, a thread has no R, W or signature bit on a line
-- kept from it
invariant "kept line untouched"
  forall t: Thread do
    (kept[t].valid & !abortReg[t]) ->
    (!signature[t][kept[t].line] & !(Present(kept[t].line) & (way.r[t] | way.w[t])))
  end;

liveness "kept lines end"
  forall t: Thread do !kept[t].valid end;

-- the row of a valid way holds that line's data
invariant "row of the installed line"
  Scrub = 1 -> (way.state != I -> way.data.line = way.tag);

invariant "tracker entries held"
  forall i: EntryIndex do
    tracker[i].valid ->
    (tracker[i].pins > 0 | exists t: Thread do tracker[i].holder[t] end)
  end;

-- scenarios the run must reach, where a snoop's holds at once in a run of
-- local conflicts
cover "snoop refused"
  Scope = 0 | Older = 0 |
  k2.valid & k2.snoop & k2.queried & k2.allowed &
  exists t: Thread do k2.older[t] & tx[t] = Active & signature[t][k2.line] end;

cover "local refusal"
  Older = 0 |
  c2[0].valid & c2[0].queried & c2[0].older & c2[0].allowed &
  Present(c2[0].line) & way.w[Other(c2[0].thread)] & tx[Other(c2[0].thread)] = Active;

cover "full tracker"
  Older = 0 |
  (k2.valid & k2.queried & !k2.allowed &
   exists t: Thread do tx[t] = Active & k2.older[t] end) |
  (c2[0].valid & c2[0].queried & !c2[0].allowed & c2[0].older);

cover "load beside a store of the same line"
  Drain >= 1 |
  c2[0].valid & k2.valid & !k2.snoop & k2.thread != c2[0].thread &
  k2.line = c2[0].line;

-- A fill meets the other thread's R bit only as an upgrade of a line in S,
-- and only snoops leave a line in S.
cover "fill held for a registered abort"
  Scope = 0 | Drain >= 1 |
  exists l: Line do
    miss[l].valid & miss[l].target = TxStore & miss[l].current &
    tx[miss[l].thread] = Active & abortReg[Other(miss[l].thread)] &
    ((Present(l) & way.r[Other(miss[l].thread)]) |
     signature[Other(miss[l].thread)][l])
  end;

cover "commit under a pending refusal"
  Older = 0 |
  exists i: EntryIndex do
    tracker[i].valid & tracker[i].pins > 0 &
    exists t: Thread do tracker[i].holder[t] & tx[t] != Active end
  end;

cover "ownership miss in K3 beside the abort of its transaction"
  Scope = 1 | Interrupts = 0 |
  k3.valid & k3.miss & k3.tx & abortReg[k3.thread];

cover "ownership miss in K3 meets an MSHR entry of its line"
  k3.valid & k3.miss & miss[k3.line].valid;

cover "copy of a dirty line in K2"
  Pending = 0 |
  k2.valid & !k2.snoop & k2.copy & SlotHolds(k2) & Present(k2.line) & way.state = M &
  !way.w[k2.thread];

cover "copy in K2 after its slot ended"
  Pending = 0 |
  k2.valid & !k2.snoop & k2.copy & k2.current & !SlotHolds(k2);

-- the fill that gives the entry of a waiting copy its W bit
cover "ownership miss of a line whose copy waits"
  Pending = 0 |
  copySlot.valid & miss[copySlot.line].valid & miss[copySlot.line].thread = copySlot.thread &
  miss[copySlot.line].target = TxStore & miss[copySlot.line].current;

cover "load on a line kept from its thread"
  Keep = 0 |
  (c2[0].valid & c2[0].current & tx[c2[0].thread] = Active & !abortReg[c2[0].thread] &
   KeptFrom(kept, c2[0].thread, c2[0].line));

cover "ownership lookup on a line kept from its thread"
  Keep = 0 |
  (k2.valid & !k2.snoop & k2.own & k2.current & tx[k2.thread] = Active &
   !abortReg[k2.thread] & KeptFrom(kept, k2.thread, k2.line));

cover "line kept by a load"
  Keep = 0 | exists t: Thread do kept[t].valid & kept[t].winner = WonByLoad end;

cover "line kept by an ownership lookup"
  Keep = 0 | exists t: Thread do kept[t].valid & kept[t].winner = WonByLookup end;

cover "line kept by a plain store"
  Keep = 0 | Scope = 1 | exists t: Thread do kept[t].valid & kept[t].winner = WonByStore end;

-- as with the held fill, only a snoop leaves the line in S that a fill meets
cover "line kept by a fill"
  Keep = 0 | Scope = 0 | exists t: Thread do kept[t].valid & kept[t].winner = WonByFill end;

-- the scrub run's collisions, each in the cycle before it happens
cover "install in the cycle of a scrub grant"
  Scrub = 0 |
  (ScrubReady() &
   exists l: Line do
     miss[l].valid & (way.state = I | way.tag = l | !(exists t: Thread do way.w[t] end))
   end);

cover "install in the C1 cycle of a scrub"
  Scrub = 0 |
  (sc1.valid &
   exists l: Line do
     miss[l].valid & (way.state = I | way.tag = l | !(exists t: Thread do way.w[t] end))
   end);

cover "ownership lookup in the C3 cycle of a scrub"
  Scrub = 0 | (sc2.valid & !sc2.cancel & k1.valid & !k1.snoop & k1.own & Present(k1.line));

cover "store write before a scrub's read"
  Scrub = 0 | (sc1.valid & k2.valid & !k2.snoop & !k2.own & Present(k2.line));

cover "load in the C2 cycle of a scrub's invalidation"
  Scrub = 0 |
  (sc1.valid & !sc1.cancel & sc1.lost & c1[0].valid & Present(c1[0].line) &
   (way.state = S | way.state = E) & !(exists t: Thread do way.w[t] | way.r[t] end));

cover "abort in the C2 or C3 cycle of a scrub"
  Scrub = 0 |
  ((sc2.valid | sc3.valid) & exists t: Thread do abortReg[t] & way.w[t] end);

cover "clean line invalidated by a scrub"
  Scrub = 0 |
  (sc2.valid & !sc2.cancel & sc2.lost & (way.state = S | way.state = E) &
   !(exists t: Thread do way.w[t] | way.r[t] end));

cover "clean line dropped under an active R holder"
  Scrub = 0 |
  (sc2.valid & !sc2.cancel & sc2.lost & (way.state = S | way.state = E) &
   !(exists t: Thread do way.w[t] end) &
   exists t: Thread do way.r[t] & tx[t] = Active end);

cover "second pass of a scrub"
  Scrub = 0 | (sc3.valid & sc3.read & sc3.err = Lost & sc3.clean);

cover "lost word of a dirty line poisoned by a scrub"
  Scrub = 0 | (sc3.valid & sc3.read & sc3.err = Lost & sc3.kept);

cover "lost word of a write set left by a scrub"
  Scrub = 0 |
  (sc2.valid & !sc2.cancel & way.state != I &
   exists t: Thread do way.w[t] & tx[t] = Active end);

cover "refetch after a scrub"
  Scrub = 0 |
  exists l: Line do c2[0].valid & c2[0].line = l & scrubbedOut[l] & !Present(l) end;

-- the tag runs

invariant "retired way holds no line"
  retired -> way.state = I;

invariant "pinned tag of the way's line"
  (pin.valid & way.state != I) -> way.tag = pin.line;

invariant "pin held by a committed drain"
  pin.valid -> (way.state != I & way.w[pin.thread] & tx[pin.thread] = Committed);

liveness "committed drains end"
  Drain = 0 | forall t: Thread do tx[t] != Committed end;

liveness "tag entries end"
  !tagEntry.valid;

liveness "loads retried on a tag error complete"
  forall t: Thread do !loadRetry[t] end;

liveness "snoops retried on a tag error complete"
  forall l: Line do !snoopRetry[l] end;

cover "load replayed on a tag error"
  Tags = 0 | Scope = 1 | Drain >= 1 | (c2[0].valid & c2[0].tagError & way.state != I);

cover "load beside a load copy that matches the other line"
  Tags = 0 | Scope = 1 | Drain >= 1 |
  (c2[0].valid & c2[0].tagError & c2[0].tagHit & way.state != I & way.tag != c2[0].line);

cover "store drain retried on a tag error"
  Tags = 0 | (k2.valid & !k2.snoop & k2.tagError & way.state != I);

cover "snoop answered SnpRetry on a tag error"
  Tags = 0 | Scope = 0 | (k2.valid & k2.snoop & k2.tagError & way.state != I);

cover "fill held on a tag error"
  Tags = 0 |
  (copies[2].err != Good & way.state != I & FillFree() & exists l: Line do miss[l].valid end);

cover "install in the grant cycle of a tag scrub"
  Tags = 0 |
  (TagReady() & !tagEntry.retire &
   exists l: Line do
     miss[l].valid & (way.state = I | way.tag = l | !(exists t: Thread do way.w[t] end))
   end);

cover "install in the write grant cycle of a tag scrub"
  Tags = 0 |
  (TagIn(WriteGrant) &
   exists l: Line do
     miss[l].valid & (way.state = I | way.tag = l | !(exists t: Thread do way.w[t] end))
   end);

cover "install in the C1 cycle of a retire"
  Tags < 2 |
  (TagIn(RetireC1) &
   exists l: Line do
     miss[l].valid & (way.state = I | way.tag = l | !(exists t: Thread do way.w[t] end))
   end);

cover "tag scrub written"
  Tags = 0 | (TagIn(WriteC2) & !tg.cancel & way.state != I);

-- In the drain snoop run the stuck bit holds every fill of a valid way until
-- the pin, and neither an interrupt nor a snoop invalidates the way.
cover "tag scrub cancelled by an install"
  Tags = 0 | (Drain >= 1 & Scope = 1) | (TagIn(WriteC2) & tg.cancel);

cover "tag read from load port 0's copy"
  Tags = 0 | Scope = 1 | (Drain = 1 & StuckBits = 1) | TagIn(Port0C2);

cover "tag read from load port 1's copy"
  Tags != 1 | Scope = 1 | TagIn(Port1C2);

cover "tag scrub of an invalid way"
  Tags = 0 | (Drain >= 1 & Scope = 1) | (TagIn(ReadC2) & way.state = I);

cover "load in C2 beside a tag write of its line"
  Tags = 0 | Drain >= 1 | (TagIn(WriteC2) & !tg.cancel & c2[0].valid & Present(c2[0].line));

cover "retire of a dirty line"
  Tags < 2 | (TagIn(RetireC2) & tg.err != Lost & dirty & !DrainHolds());

cover "retire aborts a transaction"
  Tags < 2 |
  (TagIn(RetireC2) & way.state != I &
   exists t: Thread do (way.r[t] | way.w[t]) & tx[t] = Active & !abortReg[t] end);

cover "retire of a line with the W bit of an active transaction"
  Tags < 2 |
  (TagIn(RetireC2) & way.state != I & exists t: Thread do way.w[t] & tx[t] = Active end);

cover "retire waits for a committed drain"
  Tags < 2 | (tagEntry.valid & tagEntry.retire & DrainHolds());

cover "retire of a dirty line under a load copy's tag"
  Tags < 2 | (Drain = 1 & StuckBits = 1) |
  (TagIn(RetireC2) & tg.err != Lost & tg.source != 2 & dirty & !DrainHolds());

cover "load in C1 in the grant cycle of a retire"
  Tags < 2 | Drain >= 1 | (TagReady() & tagEntry.retire & c1[0].valid);

cover "retire demoted with no room in the table"
  Tags < 2 | (Drain >= 1 & Scope = 1) | (TagIn(RetireC2) & !tg.room);

-- In the drain snoop run the stuck bit holds every fill of a valid way, and
-- only the retire invalidates the way.
cover "retire met by an install"
  Tags < 2 | (Drain >= 1 & Scope = 1) | (tg.valid & tg.retire & tagEntry.stale);

cover "tag pass held off by a reservation"
  Tags < 2 | (tagWaited & TagReady());

cover "fill after the retire"
  Tags < 2 | (retired & exists l: Line do miss[l].valid end);

cover "retire meets a committed store still to write"
  Drain = 0 |
  (TagIn(RetireC2) & tg.err != Lost &
   exists t: Thread do way.w[t] & tx[t] = Committed & unwritten[t] end);

cover "store write on a pinned tag"
  Drain = 0 | Pinned = 0 |
  (k2.valid & !k2.snoop & !k2.own & k2.tagError & pin.valid & way.state != I &
   tx[k2.thread] = Committed);

cover "pass pinned with no room in the table"
  Drain = 0 | Pinned = 0 | Scope = 1 |
  (TagIn(RetireC2) & !tg.room & tg.err != Lost & DrainHolds());

cover "pass pinned under a load copy's tag"
  Drain = 0 | Pinned = 0 | (Drain = 1 & StuckBits = 1) |
  (TagIn(RetireC2) & tg.err != Lost & tg.source != 2 & DrainHolds());

cover "way retired after its pin"
  Drain = 0 | Pinned = 0 | (retired & released);

cover "snoop on a pinned tag"
  Drain = 0 | Scope != 1 | (k2.valid & k2.snoop & k2.tagError & pin.valid & way.state != I);

cover "snoop after the retire"
  Drain = 0 | Scope != 1 | (retired & k2.valid & k2.snoop);

cover "retire under load port 1's tag"
  Tags < 2 | StuckBits = 1 | Scope = 1 | (TagIn(RetireC2) & tg.source = 1);
