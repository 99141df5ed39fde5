Protocol models
===============

Two Murphi models check the fabric protocol and the state-array pipeline of
the block. The message model (``model/ewh_msg.m``) covers the messages
between three caches and a directory home node, with transactions, retries,
refusal and cancel. The pipeline model (``model/ewh_pipe.m``) covers the
state flops of one cache cycle by cycle, with the load pipes, the control
port, fill install, the snoop decision, commit and abort. The rules that the
models settle are stated in the specification (chapter Interface, sections
Fabric protocol and Conflicts). Each counterexample below is also a directed
top-level test.

``make model`` runs both models outside CI. It translates each model with
rumur, compiles the verifier with ``cc -O2 -mcx16`` and runs it with a limit
of 300 seconds. A run fails on an error, a deadlock, a cover that is never
reached, or the time limit. Generated C, verifiers and logs are written to
``build/model``.

==============  ==============  ==============================================
Target          Model           Checks
==============  ==============  ==============================================
``make model``  both            runs ``msg`` and ``pipe``
``msg``         ``ewh_msg.m``   single writer, data value, no speculative data
                                outside a cache, deadlock, oldest transaction
``pipe``        ``ewh_pipe.m``  read set kept, no aborted store in a valid
                                line, write set held by one cache
==============  ==============  ==============================================

The targets ``msg`` and ``pipe`` are in ``model/Makefile`` (``make -C model
msg``), which takes the build folder in ``BUILD`` and the limit in
``LIMIT``.

Results
-------

The figures below are from ``make model`` on the 8-core build machine, which
was running other jobs at the time. The time is wall-clock time, with the
verifier using every core.

==========  ===========================================  ==========  ===========  ======
Model       Configuration                                States      Rules fired  Time
==========  ===========================================  ==========  ===========  ======
ewh_msg     requester-wins with 6 steps, older-wins      2,316,771   9,786,167    75 s
            with 5 steps
ewh_pipe    one set, one way, two lines, two threads     982,422     29,650,522   115 s
==========  ===========================================  ==========  ===========  ======

Both runs end with no error and no deadlock, and the message model reaches
every cover. The message model was also run once with 6 steps under both
policies, outside ``make model``. That run found no error, reached every
cover and took 277 seconds for 9,451,630 states, which is too close to the
limit for every run.

Message model
-------------

Contents
~~~~~~~~

The model has three caches, two lines and one home node. Each cache runs
one thread, so it has at most one transaction at a time. Caches and lines
are scalarsets, and the run is reduced by symmetry.

Every channel is one slot per cache, line and message class: request
(ReadShared, ReadUnique, WriteBack, WriteClean), snoop, snoop response
(SnpAck, SnpAckData, SnpRetry, SnpRefuse), CompAck, fill, WbAck and Cancel.
A slot may be delivered in any state, so messages of different classes and
lines overtake each other in every order. Requests of one cache to one line
stay in order because a cache has at most one request of a line in flight,
which the model asserts.

The home node keeps memory, the owner and the sharer list of each line. It
takes one coherent request of a line at a time and keeps the line blocked
from receipt until CompAck or Cancel. It snoops the owner for ReadShared,
and the owner and every sharer for ReadUnique, never the requester. A snoop
answered SnpRetry is sent again with the same age, which blocks only its own
line.

Each cache has MESI state, R and W bits per line, one MSHR entry per line, a
write-back buffer of two entries, one store-buffer entry and a refusal
tracker entry per line. The R bit of an evicted line stays set, which stands
for the signature in spill mode. A cache runs plain loads and stores, BEGIN,
transactional loads and stores, COMMIT, evictions and interrupts.

* A transactional load sets R on a hit, or when its ReadShared fill installs.
* A transactional store sets W on a hit in E, or on a hit in M after the line
  is copied to the write-back buffer as WriteClean and made E, or when its
  ReadUnique fill installs. The store is written after that.
* COMMIT waits until the transaction has no live MSHR entry and its store
  is owned. W stays set until the committed drain ends.
* An abort invalidates the W lines, clears R and the transactional store,
  and marks the transaction's MSHR entries dead, so that their fills install
  as ordinary lines. A conflict abort keeps the timestamp and an interrupt
  does not.

Both conflict policies are run, one start state each. Under older-wins the
budget is two refusals per requester and line. After that a
non-transactional requester wins and a transactional one gets SnpRefuse.
Ages are timestamps that the model renumbers after every change, so only
their order is part of the state. A non-transactional request takes a fresh
timestamp at allocation.

Data is tracked by tags instead of values. Every copy of a line (cache,
memory, write-back entry, message) is current, old or speculative. A
committed write makes every other copy old, and a transactional write makes
the cache copy speculative until COMMIT.

A run has a fixed number of program steps shared by the three caches. A
load, a store, BEGIN, an eviction and an interrupt take one step each.
Fills, snoops, messages, COMMIT and the committed drain take none. Every
path therefore ends in a quiescent state (nothing in flight, no
transaction) unless it deadlocks. An idle rule is enabled only in quiescent
states, so rumur's deadlock check reports any other state that has no rule
left.

Left out
~~~~~~~~

* The second thread of a core and local conflicts, which the pipeline model
  covers.
* Sets, victim choice and capacity aborts. A line leaves a cache only by an
  eviction step, and a fill never waits for write-back space.
* Device requests, nesting, ABORT codes and the aborted state until ACK. The
  interrupt step stands for every abort cause other than conflict.
* Signature false positives, and read-set overflow in abort mode.
* The tracker's eight entries. One entry per holder and line is kept, and an
  entry held by another requester counts as a spent budget.
* Budgets in cycles. The budget is a count of refusals.
* SnpRetry round trips of a committed drain. The snoop waits in its slot
  until the drain ends, which stands for any number of round trips and
  keeps the state graph free of cycles.
* The cycles between the install of a plain store's ReadUnique fill and the
  store's write. The store is written in the install step.
* Programs of more than 6 steps (5 under older-wins in ``make model``).
* A liveness property. Rumur's liveness check did not finish at this size,
  so progress rests on the deadlock check within the step bound.

Properties
~~~~~~~~~~

==============================  ==========  =================================================
Property                        Kind        Meaning
==============================  ==========  =================================================
single writer                   invariant   A line in E or M, or with a W bit, in one cache
                                            is invalid in every other cache.
write set owned                 invariant   A W line is in E or M and its cache is in a
                                            transaction or a committed drain.
data value                      invariant   Every valid line without W holds current data.
fill value                      invariant   Every fill in flight carries current data.
no speculative data outside     invariant   Memory, write-back entries, requests and snoop
                                            responses never hold speculative data.
write under a live read set     assertion   A committed write never makes a line old while a
                                            running transaction of another cache has it in
                                            its read set.
oldest transaction              assertion   The transaction older than every timestamp
                                            alive is never refused and never loses a
                                            conflict to a transactional request.
budget                          assertion   One request is refused at most twice by one
                                            holder.
unexpected message              assertion   A fill, Cancel or WbAck without its request, a
                                            snoop response without a snoop, or a CompAck
                                            without a fill is an error.
deadlock                        rumur       No state other than a quiescent one is without
                                            an enabled rule.
scenarios                       cover       Each is reached: two write-backs of one line, a
                                            snoop answered from the write-back buffer, a
                                            stale write-back, a snoop of a line with a fill
                                            pending, a snoop held by a committed drain, a
                                            fill of an aborted transaction, SnpRetry,
                                            SnpRefuse, Cancel of a running and of an ended
                                            transaction.
==============================  ==========  =================================================

Decisions
~~~~~~~~~

The model fixes the following rules.

1. A snoop of a line that is valid in the cache is answered from the cache,
   and every write-back entry of the line becomes stale (Case MSG-1).
   A snoop of an invalid line is answered with the data of the youngest
   entry of the line that is not stale, and the older entries become stale.
   With no such entry the answer is SnpAck. A stale entry never supplies
   snoop data.
2. An entry whose data went to a snoop is still sent and is freed by its
   WbAck. The home node drops it, because by then the cache no longer owns
   the line. A coherent request of the line waits for that WbAck.
3. A snoop of a line with an MSHR entry (a fill pending) is answered from
   the cache and the write-back buffer as if the entry did not exist. It is
   never held or retried because of the fill, which would deadlock
   (Case MSG-3).
4. The home node takes the data of every SnpAckData into memory. For
   SnpShared the snooped cache becomes a sharer, not the owner, and the
   requester is granted S. A ReadShared is granted E only when no other
   cache is owner or sharer of the line.
5. The home node processes a WriteBack or WriteClean of a line at once when
   the line is free or waiting for CompAck, and holds it while snoops of the
   line are outstanding. From the owner, WriteBack writes memory and leaves
   the cache a sharer, and WriteClean writes memory and leaves the owner
   unchanged. From any other cache either one is acknowledged and dropped.
6. After SnpRefuse the home node goes on resending the request's other
   snoops that were answered SnpRetry, until each has been answered
   otherwise, and only then sends Cancel. Every holder's tracker entry for
   the request is therefore freed by a final answer.
7. Cancel ends the request at the home node when it is sent, and no
   CompAck follows. At the requester it frees the MSHR entry without a fill.
   If the entry belongs to the running transaction, the thread aborts with
   cause conflict and keeps its timestamp. If the transaction has already
   ended, nothing else happens. A request sent with ``tx`` 0 is never
   cancelled.
8. A request whose transaction ended before it was sent goes out with
   ``tx`` 0 and keeps its age.
9. A snoop of a line with the W bit of a committed drain waits (SnpRetry and
   resend) until the drain ends, using no budget.
10. The oldest transaction can still be cancelled once for a request that
    was refused while an older transaction held the line, if that holder
    commits before the Cancel arrives (Case MSG-2). After the abort it keeps
    its timestamp and is then refused by no one.

Counterexamples
~~~~~~~~~~~~~~~

Case MSG-1, stale WriteClean entry answers a snoop. Found in the plan.

* Initial state: line X is invalid in cores A, B and C. Either policy.
* A stores to X (ReadUnique, fill E, X becomes M with v1). A begins a
  transaction and stores v2 to X: X is copied to the write-back buffer as
  WriteClean (v1), W is set, the store makes X M. A commits and drains.
* The home node processes the WriteClean (A is owner, memory takes v1) and
  sends WbAck. The testbench holds this WbAck back until A has answered the
  SnpUnique below.
* B loads X. The home node sends SnpShared to A, and A answers SnpAckData
  (v2) from the cache and keeps X in S. B gets S and sends CompAck.
* A evicts X silently.
* C stores v3 to X. The home node sends SnpUnique to A and B. Then WbAck
  reaches A.
* Plan outcome: A's X is invalid, so the WriteClean entry (v1) answers with
  data, memory takes v1, and C's fill carries v1. The committed v2 is lost.
* Expected: A answers SnpAck without data. C's fill carries v2, and X reads
  v3 after C's store.

Case MSG-2, the oldest transaction cancelled. Found against the first form
of the oldest-transaction property, which is narrowed in decision 10.

* Initial state: older-wins. B holds X in E from a plain load. A begins a
  transaction, then B begins one, so A is older.
* A loads X transactionally. SnpShared to B is answered SnpAck, B keeps S,
  A gets S with its R bit.
* B stores to X in its transaction and sends ReadUnique. The home node
  snoops A. A refuses until B's budget is spent, then answers SnpRefuse.
* A commits before the home node sees SnpRefuse. The home node sends
  Cancel to B.
* Expected: B, now the oldest transaction, aborts with cause conflict and
  line X and keeps its timestamp. Its retry of the same store completes
  without a refusal from any younger transaction.

Case MSG-3, snoop of a line with a fill pending. Not a fault in the plan.
It shows why decision 3 is needed. In a variant that holds the snoop until
the fill, the model reports a deadlock after 184,889 states.

* Initial state: A loaded X and got E, then evicted it silently, so the
  home node still lists A as owner.
* A loads X again and sends ReadShared. C loads X, and the home node takes
  C's request first and sends SnpShared to A.
* Expected: A answers SnpAck at once, with its own miss of X outstanding.
  C gets S, then A's request is served and A gets S.

Pipeline model
--------------

Contents
~~~~~~~~

The model has one set with one way, two lines that compete for it and two
threads. The way holds a tag, the MESI state and R and W bits per thread.
Ghost state records whether the contents are committed or speculative of
one thread, whether committed data exists only in the way (dirty), and which
lines each running transaction has read. The tag copies return the tag
before a write of the same cycle.

=============  ==============================================================
Stage          Action in the model
=============  ==============================================================
C1             load tag-copy read
C2             tag compare with the registered tag, hit on the live state,
               local conflict check (the other thread's W), R set
K1             control-port tag lookup of an ownership lookup or a drain
               write
K2             ownership and local conflict check on the live flops, then
               the W set of an ownership lookup (with the WriteClean copy of
               an M line), the write of a full chunk, or the read slot of a
               partial chunk
K3             write slot of a read-merge-write
fill install   victim chosen on the live flops, R of an evicted line into
               the signature, tag, state and R or W of the fill's target
               written in one cycle
snoop          lookup and decision in one cycle on the live flops. A conflict
               aborts the holder in the same cycle or refuses the snoop, and
               a W line of a committed drain is answered SnpRetry
commit point   R and the signature cleared, speculative contents become
               committed, W kept until the drain ends
abort pulse    W lines invalidated (W set in the same cycle included), R and
               signature cleared, epoch incremented, the thread's operations
               of the old epoch dropped at their next state stage
=============  ==============================================================

Every transactional operation carries its thread's abort epoch. A state or
data write of an operation whose epoch is no longer its thread's is dropped,
and so is one made in the abort cycle itself. The model keeps for each
operation whether its epoch is still current, which is exact while fewer than
eight aborts of a thread fall within one operation's life. In the model an
operation lives at most three cycles after the cycle it is accepted in, and
two aborts of a thread are at least two cycles apart because a BEGIN comes
between them.

The other caches are one flag per line that is set when a snoop is answered
and cleared by an E fill. Misses are one MSHR entry per line, holding its
target (transactional load, transactional store, plain store) and epoch.

Each cycle takes at most one new event (a load, two loads on the two ports,
a snoop, a fill, an ownership lookup, a drain write, BEGIN, COMMIT or the end
of a committed drain) and optionally the abort pulse of a thread. A
conflict is resolved by replaying the access, or by a free choice between
the two outcomes where nothing can be replayed (a snoop, a fill).

Left out
~~~~~~~~

* Data macros, claims and the C3 and C4 stages. The claims keep a write and
  a load's read off one macro in one cycle, and a load's value is fixed at
  C2.
* Non-transactional loads, which set no state.
* Byte contents. The model follows which thread's data a line holds, so a
  read-merge-write is checked for its line and not for its bytes.
* More sets and ways, PLRU and way masks.
* Store-buffer order, coalescing and forwarding. Drain writes are issued in
  any order to lines that their thread owns.
* Accepting a load or a store in the abort cycle. An operation of the
  aborting thread would be stale at once, and one of the other thread is
  moved a cycle.
* Refusal budgets and ages. A refusal is a free choice.
* The write-back buffer and snoop data, which the message model covers.
* Liveness.

Properties
~~~~~~~~~~

================================  ==========  ==============================================
Property                          Kind        Meaning
================================  ==========  ==============================================
read set kept                     invariant   A line from which a running transaction's load
                                              returned data has that thread's R bit or is in
                                              its signature.
read-set line taken               assertion   A SnpUnique that saw no conflict never takes
                                              such a line, including one whose load is in C2
                                              in the snoop's cycle.
speculative data in write set     invariant   A valid line with speculative contents has the
                                              W bit of that thread, which is in a
                                              transaction.
store written in place            assertion   A drain write lands only on its own line in E
                                              or M, and a transactional one only where its
                                              thread has W.
write set owned here only         invariant   A W line is in E or M, valid in no other cache,
                                              and has one thread's W bit.
write set apart from read set     invariant   No line has one thread's W and the other
                                              thread's R.
single writer                     invariant   A line in E or M is valid in no other cache.
owned entries pinned              invariant   An owned store entry's line is present with its
                                              thread's W bit.
load hit checks                   assertion   A load never hits with a tag that is no longer
                                              the way's, and never returns the other thread's
                                              speculative data.
plain store under a read set      assertion   A plain store never lands on a line from which
                                              the other thread's running transaction has
                                              read.
committed data kept               assertion   An abort never invalidates a line whose
                                              committed data exists only in the way.
================================  ==========  ==============================================

Decisions
~~~~~~~~~

1. A load in C2, or a control-port operation in K2 or K3, whose line has a
   snoop decision in the same cycle is replayed. The write slot K3 of a
   read-merge-write counts as a state stage.
2. A load in C1 or C2, or a control-port operation in K1, K2 or K3, whose set
   has a fill install in the same cycle is replayed (Case PIPE-1).
3. A fill of a line that is still present (an upgrade) installs into the way
   that holds it and keeps both threads' R bits (Case PIPE-2).
4. W of one thread and R or the signature of the other never cover one
   line. The ownership lookup is checked against the other thread's R bit
   and signature, and a conflict replays it or aborts the holder. The
   install of a transactional ReadUnique fill that meets the other thread's
   read set aborts the holder, or aborts the requester and installs the
   line without W (Case PIPE-3).
5. A load in C2 whose line has a control-port operation of the other thread
   in K2 or K3 in the same cycle is replayed (Case PIPE-4). The check in
   K2 cannot see an R bit that is set in its own cycle, and K3 does not check
   again.
6. A control-port operation in K2 whose line is written from K3 in the same
   cycle is replayed (Case PIPE-5). This also keeps a read-merge-write
   from reading a chunk that the write slot ahead of it is writing.
7. An operation accepted in the abort cycle of its thread carries the old
   epoch and is dropped.
8. The flash invalidate of the abort pulse acts on the W bits including
   those set in the same cycle, so an ownership lookup or fill that sets W
   in the abort cycle leaves an invalid line.

With rule 8 in place, dropping the writes made in the abort cycle itself
is not needed by any property of the model. A run that compares only the
epoch and lets same-cycle writes through ends with no error
(983,298 states). The drop is kept because it keeps the data macros free
of aborted bytes, which the model does not follow. Without any epoch
compare, an ownership lookup that was in K1 in its thread's abort cycle sets
W for a thread that is no longer in a transaction in the next cycle, which
the model reports.

Counterexamples
~~~~~~~~~~~~~~~

Case PIPE-1, tag read in the cycle of a fill install. Found in the plan.

* Initial state: line A valid in way w of set s. Thread 0 is in a
  transaction. A miss of line B of set s is outstanding and w is its only
  evictable way (the other ways of s hold W lines, or a way mask).
* Cycle t: thread 0's load of A is accepted. Cycle t+1: the load reads the
  tag copies (C1) and B's fill installs into w. Cycle t+2: the load is in C2.
* Plan outcome: C2 compares A with the tag read in t+1 (A), finds w valid
  (now holding B), hits, sets R on B's line and returns B's data for A.
* Expected: the load is answered replay, and when reissued it misses. The
  same holds with the install in cycle t+2 and for a drain write or an
  ownership lookup in K1 to K3.

Case PIPE-2, upgrade fill clears R. Found in the plan.

* Trace found: line A in S, thread 1 in a transaction loads A (R1). Thread
  1 stores to A, and its ownership lookup finds S and sends ReadUnique. The
  E fill installs over A and clears R1 as a fresh install does. W1 is set in
  the same step, so in this trace the line stays covered by W1.
* Directed test, where the loss shows: A in S from a plain load. Thread 0
  begins and stores to A (ReadUnique sent). Thread 1 begins and loads A,
  a hit in S that sets R1. Older-wins with thread 1 older, so at the fill
  thread 0 aborts and A is installed without W.
* Expected: A is E and R1 is still set. A remote SnpUnique of A is then a
  conflict with thread 1 (refused, or thread 1 aborts). With R1 cleared the
  snoop takes A without a conflict and thread 1 can commit a stale read.

Case PIPE-3, W set on the other thread's read set. Found in the plan.

* Trace found: a ReadUnique fill of thread 1 set W1 on line A, which was in
  S with R0, and an abort of thread 1 in the same cycle invalidated A with
  R0. The directed test reaches the same state through the ownership
  lookup.
* Initial state: requester-wins, or older-wins with thread 0 older.
* Thread 0 begins and loads A (miss, fill E, R0). Thread 1 begins and stores
  to A, and its ownership lookup hits E.
* Plan outcome: W1 is set on A beside R0. An interrupt aborts thread 1, and
  the flash invalidate drops A together with R0, which is not put in the
  signature. A remote store to A then meets no conflict, and thread 0
  commits having read the old A.
* Expected: the ownership lookup is a local conflict with R0. Under
  requester-wins thread 0 aborts with cause conflict. Under older-wins
  thread 1's store is retried. W1 is never set while R0 is set.

Case PIPE-4, plain store and transactional load in one cycle. Found in
the plan.

* Initial state: line A in E in the cache. Thread 1 is in a transaction,
  thread 0 is not.
* Cycle t: thread 0's plain store to A (a partial chunk) enters the control
  port. Cycle t+1: thread 1's load of A is accepted. Cycle t+2: the store is
  in K2, sees no R bit of thread 1 and reads the chunk. Cycle t+3: the store
  writes from K3 and the load is in C2.
* Plan outcome: the load sees no W bit (a plain store sets none), returns
  the data before the store and sets R1. The store lands in the same cycle.
  Thread 1's read set holds a line that was overwritten without a conflict,
  and its transaction can commit with the old value.
* Expected: the load is answered replay. Reissued, it returns the stored
  data and sets R1. The same holds with the store's K2 in the load's C2
  cycle and with a full-chunk store.

Case PIPE-5, ownership lookup beside a write slot. Found in the plan.

* Initial state: line A in E. Thread 1 is in a transaction.
* Thread 0's plain store to A (a partial chunk) is in K3 in cycle t, and
  thread 1's ownership lookup of A is in K2 in cycle t.
* Plan outcome: the lookup sees A in E, sets W1 and takes no WriteClean
  copy. The store makes A M with thread 0's bytes in the same cycle. An
  interrupt then aborts thread 1 and the flash invalidate drops A together
  with thread 0's committed store.
* Expected: the ownership lookup is retried. It then finds A in M, copies
  it to the write-back buffer as WriteClean and sets W1. After the abort,
  A reads with thread 0's store.

Case PIPE-6, snoop in the C2 cycle of a load. This is the failing case of
DR-2 in the design review, and the model reproduces it when rule 1 is
removed.

* Initial state: line A valid in the cache. Thread 0 is in a transaction.
* Cycle t: thread 0's load of A is accepted. Cycle t+2 (C2): a SnpUnique of
  A is decided.
* Expected: the load is answered replay. The snoop sees no R bit and takes
  A, and the reissued load misses.
