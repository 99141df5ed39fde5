Protocol models
===============

Two Murphi models check the fabric protocol and the state-array pipeline of
the block. The message model (``model/ewh_msg.m``) covers the messages
between three caches and a directory home node, with transactions, retries,
refusal under a bounded budget and Cancel. The pipeline model
(``model/ewh_pipe.m``) covers the state flops of one cache cycle by cycle,
with a load pipe, the control port, fill install, the snoop decision,
commit, abort, and the age compare and refusal-tracker answer that are
registered one cycle ahead of the decision. Every abort cause is decided in
one cycle and applied in the next, and a winning load, drain operation or
fill keeps its line from the thread it aborted until its retry has
performed. One run adds bit errors in a row of the way and the data
scrub, three add errors in the way's tag copies, the tag scrub and the
retire operation, three follow a committed drain to a way whose control
copy has a stuck bit, two follow it with two stuck bits, which leave the
control copy uncorrectable for good, and three keep the WriteClean copy of
a dirty line in its slot until the write-back buffer has room. The rules
that the models settle are stated in the specification (chapter Interface,
sections Fabric protocol and Conflicts). Each counterexample below is also
a directed top-level test, except Cases PIPE-13 and PIPE-14, which have
none.

``make model`` runs the models outside CI. It translates each model with
rumur, compiles the verifier with ``cc -O2 -mcx16`` and runs it with a limit
of 300 seconds. A run fails on an error, a deadlock, a cover that is never
reached, a failed liveness property, or the time limit. Generated C,
verifiers and logs are written to ``build/model``.

============================  ==============  ============================================
Target                        Model           Checks
============================  ==============  ============================================
``make model``                both            runs ``msg`` and ``pipe``
``msg-requester``             ``ewh_msg.m``   requester wins: single writer, data value,
                                              no speculative data outside a cache,
                                              deadlock
``msg-older``                 ``ewh_msg.m``   older wins: the same, with the refusal
                                              budget, the immediate refusal, Cancel
                                              and the commit of the oldest transaction
``pipe-local``                ``ewh_pipe.m``  local conflicts: read set kept, no aborted
                                              store in a valid line, write set held by
                                              one cache, older wins on registered ages
                                              and tracker answers, registered aborts,
                                              committed reads current
``pipe-remote``               ``ewh_pipe.m``  the same for snoops beside a reading and a
                                              writing thread, with the snoop's tracker
                                              take one cycle after its decision
``pipe-kept-local``           ``ewh_pipe.m``  local conflicts under requester wins with
                                              kept lines: the checks of ``pipe-local``,
                                              the aborted thread off its kept line, one
                                              abort of a holder per winning operation,
                                              and every kept line can end
``pipe-kept-remote``          ``ewh_pipe.m``  the same for snoops beside a reading and a
                                              writing thread
``pipe-kept-older``           ``ewh_pipe.m``  local conflicts under older wins with kept
                                              lines and without interrupts
``pipe-scrub``                ``ewh_pipe.m``  the data scrub beside installs, drain
                                              writes, loads and aborts: no value read
                                              before an install written back (DR-38),
                                              no dirty or W line dropped, R and W
                                              untouched except by the drop of a clean
                                              line, whose active R holders alone
                                              abort, and the checks of ``pipe-local``
``pipe-scrub-fault``          ``ewh_pipe.m``  ``pipe-scrub`` without the install's
                                              cancel of a scrub, which must stop at the
                                              DR-38 check
``pipe-tagscrub``             ``ewh_pipe.m``  tag errors in the three copies beside
                                              loads, drain operations and installs: no
                                              answer from a wrong tag, no tag written
                                              back over an install (DR-38), every
                                              retried load and every tag entry ends,
                                              the entry's bound, and the checks of
                                              ``pipe-local``
``pipe-tagscrub-remote``      ``ewh_pipe.m``  the same for snoops beside a reading and a
                                              writing thread, with SnpRetry on a tag
                                              error
``pipe-tagscrub-fault``       ``ewh_pipe.m``  ``pipe-tagscrub`` without the install's
                                              cancel of a tag scrub, which must stop at
                                              the DR-38 check
``pipe-retire``               ``ewh_pipe.m``  a recurring tag error retires the way
                                              through the kept entry, without the
                                              pinned tag: no flush under a wrong tag,
                                              no committed or speculative data lost or
                                              written back, holders aborted, a demoted
                                              retire scrubbed within the bound, the
                                              retired way never holds a line again,
                                              and the checks of ``pipe-tagscrub``
``pipe-retire-drain``         ``ewh_pipe.m``  a stuck bit of the control copy under a
                                              committed store still to be written, with
                                              the pinned tag: every committed drain
                                              ends, the pin is the way's and is held
                                              by a committed drain, and the checks of
                                              ``pipe-retire``
``pipe-retire-drain-remote``  ``ewh_pipe.m``  the same for snoops beside a writing
                                              thread, with room in the table and every
                                              snoop retried on the tag error answered
                                              otherwise in the end
``pipe-retire-drain-lost``    ``ewh_pipe.m``  ``pipe-retire-drain`` with a second bit
                                              in the stuck copy, which the tag scrub
                                              clears, and a pin under load port 0's
                                              tag while it holds (Case PIPE-13)
``pipe-retire-drain-fault``   ``ewh_pipe.m``  ``pipe-retire-drain`` without the pinned
                                              tag, which must stop at the check that
                                              every committed drain ends
``pipe-retire-stuck``         ``ewh_pipe.m``  ``pipe-retire-drain`` with one or two
                                              stuck bits in the control copy and a
                                              lost load port 0 copy beside two: the
                                              drain pinned under a load port's tag, a
                                              dirty way retired with its WriteBack,
                                              and every tag error gone after one
                                              scrub and one retire
``pipe-retire-stuck-remote``  ``ewh_pipe.m``  ``pipe-retire-drain-remote`` with one or
                                              two stuck bits: every snoop retried on
                                              the tag error answered otherwise in the
                                              end, while pinned and after the retire
``pipe-retire-stuck-fault``   ``ewh_pipe.m``  ``pipe-retire-stuck`` with the retire's
                                              tag taken from the control copy alone,
                                              which must stop at the bound of one
                                              scrub and one retire (Case PIPE-14)
``pipe-copy-local``           ``ewh_pipe.m``  local conflicts under requester wins with
                                              waiting copies: no W bit outside a
                                              running or draining transaction, no mark
                                              of a freed entry, and the checks of
                                              ``pipe-local``
``pipe-copy-remote``          ``ewh_pipe.m``  the same for snoops beside a reading and a
                                              writing thread
``pipe-copy-fault``           ``ewh_pipe.m``  ``pipe-copy-remote`` with a waiting copy
                                              ended only by an abort, which must stop
                                              at the check of W bits
============================  ==============  ============================================

The targets are in ``model/Makefile`` (``make -C model msg``), which takes
the build folder in ``BUILD``, the limit in ``LIMIT`` and the number of
verifier threads in ``THREADS`` (2 by default, 0 uses every core). Each model
is one source with constants that select the run (``Runs`` in the message
model, and ``Scope``, ``Older``, ``Keep``, ``Interrupts``, ``Scrub``,
``Tags``, ``Pending``, ``Drain`` and ``StuckBits`` in the pipeline model),
and the Makefile sets them in a copy placed in the build folder. The planted
faults of ``pipe-scrub-fault``, ``pipe-tagscrub-fault`` and
``pipe-copy-fault`` are each one line of such a copy changed by ``sed``.
``pipe-retire-drain-fault`` sets the constant ``Pinned`` to 0 in the same
way, as ``pipe-retire`` does to stay within the limit, and
``pipe-retire-stuck-fault`` sets ``LoadTags`` to 0. A fault target passes
only if the run stops at the named error.

Results
-------

The figures below are from ``make model`` (two runs at a time, two
verifier threads each, limit 300 seconds), run beside other jobs on the
8-core build machine at a one-minute load average of 3 to 6. The time is
wall-clock time, and for the runs with liveness properties it includes the
liveness check.

============================  ==============================================  ==========  ===========  ======  ======
Run                           Configuration                                   States      Rules fired  Time    Result
============================  ==============================================  ==========  ===========  ======  ======
``msg-requester``             three caches, two lines, 5 steps                234,767     950,581      11 s    passed
``msg-older``                 as above, budget 2, tracker of one entry,       1,001,752   3,591,377    50 s    passed
                              progress bound 6
``pipe-local``                one set, one way, two lines, two threads, one   725,402     7,270,931    102 s   passed
                              load pipe, tracker of one entry, no snoops,
                              loads of thread 0, plain stores of thread 1,
                              registered aborts, load beside a store,
                              ownership miss from K3, no kept lines
``pipe-remote``               as above with snoops and no interrupts, loads   819,093     7,750,469    121 s   passed
                              of thread 0 and stores of thread 1, late
                              tracker take, back-to-back snoops
``pipe-kept-local``           as ``pipe-local`` under requester wins, with    260,276     2,575,248    74 s    passed
                              kept lines
``pipe-kept-remote``          as ``pipe-remote`` under requester wins, with   104,545     764,677      20 s    passed
                              kept lines
``pipe-kept-older``           as ``pipe-local`` with kept lines, no           740,646     4,780,505    146 s   passed
                              interrupts other than the capacity abort, no
                              partial chunks
``pipe-scrub``                as ``pipe-kept-local`` without kept lines,      1,325,174   16,691,508   207 s   passed
                              with one row's bit flips and the data scrub,
                              transactions of thread 0 only
``pipe-scrub-fault``          as ``pipe-scrub`` without the install's         106,552     752,298      10 s    fault
                              cancel                                                                           found
``pipe-tagscrub``             as ``pipe-scrub`` without the data scrub and    740,514     4,533,690    139 s   passed
                              interrupts, with flips in the three tag
                              copies and the tag scrub
``pipe-tagscrub-remote``      as ``pipe-remote`` under requester wins,        902,220     6,734,457    187 s   passed
                              with single-bit flips in the control copy
                              and the tag scrub
``pipe-tagscrub-fault``       as ``pipe-tagscrub`` without the install's      116,226     507,018      6 s     fault
                              cancel                                                                           found
``pipe-retire``               as ``pipe-tagscrub`` with the retire            974,829     5,977,329    157 s   passed
                              operation without the pinned tag, one copy
                              in error at a time, the table's answer and a
                              tag pass held off one cycle
``pipe-retire-drain``         as ``pipe-retire`` with the pinned tag and      15,545      57,838       2 s     passed
                              without loads, with drains that end after
                              their store write, a stuck bit as the only
                              tag error, and the table's room fixed for
                              the run
``pipe-retire-drain-remote``  as ``pipe-tagscrub-remote`` with the retire     57,904      295,954      8 s     passed
                              operation and the pinned tag, without loads,
                              with the drains and the stuck bit of
                              ``pipe-retire-drain`` and room in the table
``pipe-retire-drain-lost``    as ``pipe-retire-drain`` with a second bit in   33,465      132,089      4 s     passed
                              the stuck copy
``pipe-retire-drain-fault``   as ``pipe-retire-drain`` without the pinned     14,650      53,975       2 s     fault
                              tag                                                                              found
``pipe-retire-stuck``         as ``pipe-retire-drain`` with one or two stuck  75,750      307,687      9 s     passed
                              bits in the control copy and a lost copy of
                              load port 0 beside two
``pipe-retire-stuck-remote``  as ``pipe-retire-drain-remote`` with one or     127,094     658,320      21 s    passed
                              two stuck bits
``pipe-retire-stuck-fault``   as ``pipe-retire-stuck`` with the tag from      51,490      200,027      2 s     fault
                              the control copy alone                                                           found
``pipe-copy-local``           as ``pipe-local`` under requester wins, with    258,509     2,588,218    26 s    passed
                              the copy slot
``pipe-copy-remote``          as ``pipe-remote`` under requester wins, with   125,716     930,190      10 s    passed
                              the copy slot
``pipe-copy-fault``           as ``pipe-copy-remote`` with a slot ended only  113,156     760,374      8 s     fault
                              by an abort                                                                      found
============================  ==============================================  ==========  ===========  ======  ======

Every run ends with no error, every cover reached and the liveness check
met, and the five fault runs stop at their planted faults. The pass of
``make -j2 model`` took 1,280 seconds, compilation included, and the fault
runs stop at a count that depends on the timing of the verifier threads.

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
tracker. The R bit of an evicted line stays set, which stands for the
signature in spill mode. A cache runs plain loads and stores, BEGIN,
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

Ages are timestamps that the model renumbers after every change, so only
their order is part of the state. A non-transactional request takes a fresh
timestamp at allocation.

The refusal tracker of a cache has one entry. An entry is keyed by requester
cache and line and counts the refusals given through it, up to the budget of
two. The first refusal of a requester on a line allocates the entry.
A holder whose running transaction has an MSHR entry of the snooped line
refuses a transactional requester with SnpRefuse at once, whatever its
budget, and takes no entry. Its own request waits at the home node behind
the refused one, so a SnpRetry would only hold both until the budget ran
out. A non-transactional requester is refused within its budget as
usual. A
requester whose key has no entry while the entry is taken has spent its
budget. After the budget a non-transactional requester wins and the holder
aborts, and a transactional one is answered SnpRefuse. The home node then
resends the request's other retried snoops until each is answered otherwise
and ends the request with Cancel. The entry is freed by any answer to its
requester other than SnpRetry, or by the holder's commit, and never by an
abort.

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
* The tracker's eight entries. A holder's entries belong to requests that
  its cache is being snooped for, and the home node has at most one request
  of a line in progress, so a cache never needs more than two entries here.
  With one entry the full tracker is reached.
* Budgets in cycles. The budget is a count of refusals.
* SnpRetry round trips of a committed drain. The snoop waits in its slot
  until the drain ends, which stands for any number of round trips and
  keeps the state graph free of cycles.
* The cycles between the install of a plain store's ReadUnique fill and the
  store's write. The store is written in the install step.
* Programs of more than 5 steps. Earlier runs took 6 steps under requester
  wins, which no longer finished within the limit on the loaded build
  machine.
* Progress beyond the program. A transaction that loses to a plain
  request or is interrupted is not required to commit, and it retries only
  if the program has a step left. The oldest transaction's retry after its
  one Cancel is the exception (see Decisions).
* Fairness of the home node between caches. The home node may take the
  requests of a line in any order, and the progress bound counts every
  coherent request it takes.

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
oldest transaction              assertion   The running transaction older than every
                                            timestamp alive is never answered SnpRetry or
                                            SnpRefuse for a request of its own, never loses
                                            a conflict to a transactional request, and is
                                            cancelled at most once while it stays the
                                            oldest.
oldest transaction commits      progress    The running transaction that is the oldest
                                            commits before the home node has taken
                                            more than 6 coherent requests, unless an
                                            interrupt or a plain request ends it. After
                                            its one Cancel it retries the cancelled access
                                            at once, and the retry counts toward the same
                                            bound.
budget                          assertion   One request is refused at most twice by one
                                            holder.
tracker size                    assertion   A cache never holds more entries than the
                                            tracker has.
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
                                            transaction, Cancel of the oldest transaction,
                                            also after its refuser aborted, and a snoop that
                                            meets a full tracker.
==============================  ==========  =================================================

Requester wins never refuses, so in its run the covers of refusal, Cancel
and the tracker hold from the start state and the progress bound is not
followed.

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
8. A request whose transaction ended before it was sent keeps its
   ``tx`` flag and its age.
9. A snoop of a line with the W bit of a committed drain waits (SnpRetry and
   resend) until the drain ends, using no budget.
10. The oldest transaction can still be cancelled once for a request that
    was refused while an older transaction held the line, if every such
    holder ends its transaction before the Cancel arrives. A holder ends it
    by a commit (Case MSG-2) or by an abort that drops its timestamp
    (Case MSG-4). After the abort the requester keeps its timestamp and is
    then refused by no one.
11. A requester whose key has no tracker entry while none is free is
    answered as if its budget were spent, also on its first refusal. The
    holder's tracker is not searched for an entry of another line.
12. A refusal counts against the oldest transaction only when the request
    belongs to its running transaction. A request left over from a
    transaction that has ended is refused like any other, and its Cancel
    aborts nothing (decision 7).
13. The progress property replaces the earlier liveness check (from every
    state some state is reachable in which no running transaction is the
    oldest), which a Cancel of the oldest transaction satisfied without a
    commit. The oldest transaction is followed from the rule in which it
    becomes the oldest, across its Cancel and retry, until it commits or an
    interrupt or a plain request ends it, and every coherent request that
    the home node takes in that time is counted. A count above 6 is an
    error. Every program step makes at most one request, so the bound is
    passed only by requests that the protocol repeats by itself, which is
    the loop that a refusal or a Cancel without end would cause. With a
    bound of 3 the run stops with that error after 550,667 states, on a
    trace of 13 rules in which the home node takes plain loads of other
    caches while one transaction is the oldest, which shows that the check
    can fire.
14. The retry after the Cancel of the oldest transaction takes no program
    step and waits only for its MSHR entry of the line to be freed. It
    begins with the kept timestamp and issues the cancelled load or store
    again, and the run is quiescent only after it has committed.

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

* Initial state: older wins. B holds X in E from a plain load. A begins a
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

Case MSG-4, the oldest transaction cancelled after its refuser aborted.
Found against the form of the exception that names only a commit. The run,
then with both policies in one verifier and 6 steps under requester wins,
stopped at the error after 2,303,091 states.

* Initial state: older wins, X invalid everywhere.
* A begins a transaction and stores to X (ReadUnique with ``tx`` 1, fill
  E, W set, the store written). B begins a transaction, so A is older.
* B loads X transactionally and sends ReadShared. The home node snoops A,
  which holds X with W. A answers SnpRetry twice and then SnpRefuse.
* An interrupt aborts A before the Cancel reaches B. A drops its timestamp
  and X is invalidated with the W bit.
* The home node sends Cancel to B.
* Expected: B, now the oldest transaction, aborts with cause conflict and
  line X and keeps its timestamp. It is cancelled only this once, and its
  retry of the load gets X with no refusal.

Pipeline model
--------------

Contents
~~~~~~~~

The model has one set with one way, two lines that compete for it, two
threads and one load pipe. The way holds a tag, the MESI state and R and W
bits per thread. Ghost state records whether the contents are committed or
speculative of one thread, whether committed data exists only in the way
(dirty), and which lines each running transaction has read. The tag copies
return the tag before a write of the same cycle.

=============  ==============================================================
Stage          Action in the model
=============  ==============================================================
C1             load tag-copy read, age compare against the other thread and
               tracker query, both registered for C2
C2             tag compare with the registered tag, hit on the live state,
               local conflict check (the other thread's W) on the live flops
               with the registered age compare and tracker answer, R set
K1             control-port tag lookup of an ownership lookup, a drain write
               or a snoop, age compare and tracker query
K2             snoop decision, or ownership and local conflict check, on the
               live flops with the registered age compare and tracker
               answer, then the W set of an ownership lookup (with the
               WriteClean copy of an M line, or its copy slot in the copy
               runs), the registered ownership miss of a lookup or plain
               store that misses, the write of a full chunk, or the read
               slot of a partial chunk
K3             write slot of a read-merge-write, or the ownership miss
               presented to the MSHR file
fill install   victim chosen on the live flops, R of an evicted line into
               the signature, tag, state and R or W of the fill's target
               written in one cycle, a transactional ReadUnique fill checked
               against the other thread's R bit and signature on live ages
commit point   R and the signature cleared, speculative contents become
               committed, W kept until the drain ends, the thread's tracker
               holder marks cleared
abort cycle    one cycle after the decision: W lines invalidated, R and
               signature cleared, epoch incremented, the thread's
               transactional operations of the old epoch dropped at their
               next state stage and its transactional miss targets marked
               dead
=============  ==============================================================

Every abort leaves from a register. A decision in cycle d (a load in C2,
an ownership lookup or drain write in K2, a fill install, a snoop in K2, or
an interrupt) registers the abort of a thread, and the abort lands in cycle
d+1, the abort cycle, if the thread is still active in the same epoch. A
cause decided in the abort cycle itself is dropped. Causes of one cycle give
one abort, because the model keeps no cause.

In cycle d the snoop is answered and the line's state is changed, and a
line with the W bit of a losing thread is answered as invalid and
invalidated with its R and W bits cleared. A local winner does nothing in d
that the abort would undo. A load replays without setting R, an ownership
lookup or store is retried, and a fill that beats the other thread installs
nothing and is presented again in a later cycle. A fill whose own thread
loses installs the line without W.

A COMMIT whose effect cycle is d is seen by every decision of d, which
treats the thread as committed. A W hit is a committed drain (replay,
retry or SnpRetry without budget), and the thread's R bits and signature
meet nothing, so the other thread's plain store or ownership lookup can take
effect in the cycle of the commit point. A COMMIT whose effect cycle is d+1
meets the abort and has no effect. A load or fill decision in d+1 therefore
treats the thread as active. It may refuse the access or lose to it again,
and a second loss adds no abort. An ownership lookup or drain write in K2
that meets the thread in d+1 is retried without a decision, a refusal or a
kept line, because the bits it sees are cleared at the end of that cycle. Loads, drain writes and fills of the losing thread in
cycle d still set R, W or M, and the flash clear of d+1 removes them. An
MSHR entry that the thread allocates in d is marked dead in d+1. Loads and
stores of the thread accepted in d+1 carry the old epoch and are dropped,
and a fill of one of its transactional targets in d+1 installs as an
ordinary line.

The outer COMMIT takes effect only in a cycle in which no load of its thread
is in C1 or C2. The acceptance rule, under which a load of the thread
presented in the acceptance cycle, or in a load pipe in that cycle or the
one before, holds the COMMIT off, keeps every such load out. It also holds
off some COMMITs that the model lets through, so the model runs a superset
of the commit timings.

Every transactional operation carries its thread's abort epoch. A state or
data write of an operation whose epoch is no longer its thread's is dropped,
and so is one made in the abort cycle itself. Plain stores and their miss
targets carry no epoch and are never dropped or marked dead by an abort.
The model keeps for each operation whether its epoch is still current, which
is exact while fewer than eight aborts of a thread fall within one
operation's life. In the model an
operation lives at most three cycles after the cycle it is accepted in, and
two aborts of a thread are at least two cycles apart because a BEGIN comes
between them.

The other caches are one flag per line that is set when a snoop is answered
and cleared by an E fill. A snoop is a control-port operation, so it never
meets a drain operation in K2. Its requester is transactional, and the snoop
carries the requester's place among the two thread stamps (older than both,
between them, or younger than both). Misses are one MSHR entry per line,
holding its target (transactional load, transactional store, plain store)
and epoch.

The policy is older wins, except in ``pipe-kept-local`` and
``pipe-kept-remote``. The model keeps which thread has the older stamp.
An outer BEGIN makes the thread younger than every age in flight, the
snoop's requester included. A plain store is younger than every
transaction. Under requester wins every conflict with an active holder
aborts the holder, and the model keeps no tracker and no stamp order, and
every snoop's requester is older than both threads.

The refusal tracker has one entry, keyed by requester and line. The
requester is the loads of a thread, the stores of a thread, or the remote
core. The query of C1 or K1 finds the entry of its key or allocates the free
one, and pins it until the decision of the next cycle. A query that finds
neither is answered as a spent budget. A refusal in C2 or K2 marks the
refusing thread as a holder of the entry. A snoop's refusal is taken one
cycle after its decision, and the entry stays pinned until then, so a query
of the same key in the decision cycle finds it. The take comes ahead of the
commits of its cycle, and a holder that commits in that cycle is cleared
again at once. The entry is freed at the end of a cycle in which it is not
pinned and either its key was finally answered (the load performed, the
ownership taken or the miss accepted in K3, the store written, or a snoop
answered other than SnpRetry) or no holder is left after the holders'
commits. The release of an accepted ownership miss is held back while K2
holds a drain operation of the same thread and line.

A conflict with an active holder is decided as follows. A W line of a
committed drain is retried and uses no budget.

======================  ================================================
Registered inputs       Outcome
======================  ================================================
holder older, allowed   refused (replay, retry or SnpRetry), the entry
                        records the holder
holder older, spent     a transactional requester loses (a local one
                        aborts with cause conflict, a snoop is answered
                        SnpRefuse), a plain requester wins and the holder
                        aborts
requester older         the holder aborts, a local access is replayed
======================  ================================================

When a snoop meets both threads and either refuses, the snoop is refused and
neither aborts. A fill cannot be refused, so at a conflict the younger of
requester and holder aborts, on the live ages.

A load, ownership lookup, plain store or fill that aborts the other thread
keeps its line from that thread until its retry has performed. The model
holds one kept line per aborted thread, with the kind of its winner. From
the cycle after the decision, a load of the aborted thread on the line is
replayed and a transactional control-port operation of that thread on the
line is retried, ahead of every conflict check and without setting R or W.
A winner that meets a thread from which a line is already kept is replayed,
retried or left in its buffer without a decision, and no abort is
registered. A load or fill decision in the holder's abort cycle keeps the
line, although its cause is dropped, as in the block. The control port
makes no decision there and keeps no line.

=================  ==========================================================
Winner             The kept line ends when
=================  ==========================================================
load               a load of the winning thread on the line returns data or
                   its miss is taken, or the winning transaction ends
ownership lookup   the winning thread's W bit is set on the line, by a lookup
                   hit or by the install of its ReadUnique fill, or the
                   winning transaction ends
plain store        a store of the winning thread is written into the line
fill               the fill of the line installs
=================  ==========================================================

The transaction's end stands for the retry of a transactional load or
lookup, because the model does not issue that retry once the transaction
has committed or aborted. In the block a COMMIT waits for both. A thread
whose plain store keeps a line does not begin a transaction until a store
of the line is written, as it does not while a plain store miss is
outstanding.

Each cycle takes at most one new event (a load, a snoop, a fill, an
ownership lookup, a drain write, BEGIN, COMMIT or the end of a committed
drain). The exception is a load accepted together with the other thread's
ownership lookup or plain store of the same line, so that the load is in C2
in the cycle of the store's K2. An interrupt is decided in an idle cycle
or, in the local runs, in the cycle of a fill install. In
``pipe-kept-older`` the interrupt input carries only the capacity abort of a
transaction whose fill finds the way held by its own W line. Conflict causes come
from the decisions in any cycle, and every abort lands beside any event of
the next cycle. The control port takes a new operation only when K1
is free, except that a snoop may follow a snoop, so snoop decisions can come
in back-to-back cycles. An idle cycle is always possible, so rumur's deadlock check cannot fail on this
model, and the progress of a refused access rests on the budget, which the
message model checks. The runs with kept lines check instead that a state
without kept lines can be reached from every state.

Left out
~~~~~~~~

* Loads of thread 1, and snoops and local conflicts in one run. The local
  run has no snoops, and takes loads of thread 0, plain stores of thread 1
  and transactional stores of both threads. The remote run has snoops
  beside transactional loads of thread 0 and transactional stores of
  thread 1, no snoop whose requester is older than both threads, and no
  interrupts. The two threads are alike apart from their number, so each
  conflict between them is run in one direction. Traces in which both threads load are not
  run, and Case PIPE-8 is reached only with a holder's W bit.
* Plain stores of thread 0 and transactional drains of a partial chunk in
  the local run. The write slot K3 is reached by the plain stores of
  thread 1. A local run with loads and plain stores of both threads was
  stopped after 1,640,000 states and 401 seconds, and one without
  transactional partial chunks after 1,230,000 states and 343 seconds, each
  with three verifier threads and states still queued. A run with
  everything and every snoop age was stopped earlier after 3,650,000 states
  and 286 seconds.
* A snoop that follows a snoop of the same line, or follows it as
  SnpShared. The home node has one request of a line in progress and sends
  a snoop again only after its answer, so two snoops of one line are never
  decided in back-to-back cycles. A SnpUnique meets every bit that a
  SnpShared meets. A remote run with every back-to-back snoop was stopped
  after 1,020,000 states and 300 seconds with its queue still growing.
* Interrupts in the remote run. Its aborts come from snoops and from the
  local decisions between the loads of thread 0 and the ownership lookups
  of thread 1, so a second cause can still meet a snoop's registered abort.
  The local run has interrupts, also in the cycle of a fill install. With
  interrupts, a remote run reached the 300-second limit after more than
  820,000 states, and one without the load accepted beside a store was
  stopped after 900,000 states and 378 seconds with one verifier thread,
  each with states still queued.
* Snoops while no thread is in a transaction, and snoops of a line that is
  neither present, nor missed, nor in a signature. Such a snoop changes no
  state that a later decision reads, other than the flag of the other
  caches, which a snoop during the miss also sets.
* The second load pipe and budgets that run out. The budget never runs out
  on its own, so a spent budget comes only from a full tracker, which the
  decision treats alike. With both load pipes and a free event for the
  budget running out, a run was stopped after 1,220,000 states and 362
  seconds, and with one pipe after 2,020,000 states and 450 seconds, each
  with its queue still growing.
* Kept lines in ``pipe-local`` and ``pipe-remote``, and kept lines beside
  snoops under older wins. The runs below were made before decision 23.
  The local run under older wins with kept lines and interrupts explored 1,635,856 states in about 260 seconds and needed
  about 175 seconds more for its liveness check (436 seconds in all, three
  verifier threads, load average 20 to 27). It found no error but is over
  the limit, so ``pipe-kept-older`` leaves out the interrupts, and the
  runs with snoops and with interrupts use requester wins. The remote run
  under older wins with kept lines explored 1,064,880 states and then
  reported a state from which no kept line can end. There a transaction's
  ReadUnique fill is kept out of the one way by its own W line, and the
  remote run has neither interrupts nor a capacity abort, nor a snoop older
  than the transaction. With the capacity abort of ``pipe-kept-older`` added
  it explored 1,477,570 states in 194 seconds with no error (load average 5
  to 10), which would exceed the limit at the usual load.
* Interrupts and partial chunks in ``pipe-kept-older``, and there also a
  transaction's new loads and ownership lookups of the other line while
  it holds W in the way, which the block would end with a capacity abort.
  A transactional fill whose only way holds a W line of its own thread
  aborts that thread with cause capacity through the interrupt input, and
  a thread has no other capacity abort in that run. Without the capacity
  abort the run reported a state from which no kept line can end, in which
  the thread waits for its own fill. Before decision 23, with the capacity
  abort and every access, it explored 1,155,291 states in 199 seconds (load average 12 to
  14), so the partial chunks and the accesses above were taken out to keep
  the run within the limit under heavier load.
* One kept line per unit and aborted thread. The model keeps one line per
  aborted thread, so a winner of another unit that meets a thread with a
  kept line is replayed, retried or held without a decision, where the
  block lets it abort the thread and keep a second line.
* The identity of the winning operation. Any load of the winning thread on
  the kept line that performs, any store of that thread written into it,
  and any W bit that thread takes on it counts as the retry. A kept line can
  therefore end earlier in the model than in the block, and a later meeting
  of the real retry with the holder is then not checked as a second abort.
* The release of a drain operation's kept line when its ownership miss is
  taken in C3. The model keeps the line until the W bit is set or the store
  is written. The checks cannot tell the two rules apart. A copy of
  ``pipe-kept-local`` that lets the line go when the miss is taken passed
  (232,201 states). A second abort by the store after its fill would there
  be decided with no line kept, which no check can tell from a first one.
* Data macros, claims and the C3 and C4 stages. The claims keep a write and
  a load's read off one macro in one cycle, and a load's value is fixed at
  C2.
* Non-transactional loads, which set no state and are refused like a plain
  store.
* Byte contents. The model follows which thread's data a line holds, so a
  read-merge-write is checked for its line and not for its bytes.
* More sets and ways, PLRU and way masks.
* Store-buffer order, coalescing and forwarding. Drain writes are issued in
  any order to lines that their thread owns.
* Requester wins in ``pipe-local`` and ``pipe-remote``. Its outcome is the
  requester-older row, which those runs reach whenever the requester is
  older. The runs with kept lines under requester wins do not check ages
  or refusals.
* The tracker's eight entries and its other requesters. One entry and one
  remote requester per line reach the full tracker and the port race.
* The release of a performed drain operation other than an ownership miss
  is made in K2, one cycle before the block sends it from C3. Carrying
  every performed operation into K3 would add a K3 state to most drain
  operations, and was not run.
* Non-transactional snoops. A plain store of the other thread takes the
  outcomes of a non-transactional requester.
* Stamps kept after a conflict abort. Every outer BEGIN takes a fresh stamp,
  so a retried transaction is the younger one. Every order of the two
  stamps is still reached.
* The write-back buffer and snoop data, which the message model covers.
* Interrupts decided in the cycle of a snoop, a load, a store, a BEGIN, a
  COMMIT or the end of a drain. Those operations do their work in later
  cycles, which can carry an interrupt, and every abort lands beside any
  event.
* The other abort causes (explicit, capacity, nesting overflow, disallowed
  access) and Cancel, the ranking of causes of one cycle, and the abort
  response and its latency. The interrupt stands for every cause that is
  not decided against a line.
* Data errors. The abort of cause error that an uncorrectable word raises,
  in the C3 of a load pipe, the store drain, the fill path or the snoop
  unit, for every thread with R or W on the line is not modelled.
* Two loads accepted in one cycle, and a load accepted together with a
  drain write of the other thread's transaction. Such a drain write needs
  W, which the load sees on the live flops.
* Liveness other than the end of kept lines. That check asks that a state
  without kept lines can be reached from every state. The path may end
  the winning transaction by its commit or an interrupt, so for a load or
  lookup winner it does not show that the retry itself performs. A plain
  store's kept line ends only when a store of the line is written.
* The drop of a snoop's late take whose entry was freed in the decision
  cycle, and the count of a late allocation starting at 2. The model keeps
  the entry pinned from the query to the take, so it is never freed under a
  pending take, and it counts no cycles of budget.
* A cover for a local decision in cycle d+1 that sees the losing thread
  as still active. It can refuse the other thread's access, or abort the
  other thread, for a holder that aborts in the same cycle. No property is
  broken by that.

Properties
~~~~~~~~~~

================================  ==========  ==============================================
Property                          Kind        Meaning
================================  ==========  ==============================================
read set kept                     invariant   A line from which a running transaction's load
                                              returned data has that thread's R bit or is in
                                              its signature, unless the thread has a
                                              registered abort.
registered abort lands            invariant   A thread with a registered abort is still
                                              active, so the abort lands in the next cycle.
committed reads current           invariant   A running transaction whose read has been
                                              overwritten since (by a plain store, a
                                              SnpUnique or the other thread's commit point)
                                              has a registered abort, so committed
                                              transactions serialize in commit order.
loser never commits               assertion   A COMMIT takes no effect for a thread with a
                                              registered abort.
counted as committed              assertion   A thread that the decisions of a cycle treat as
                                              committed reaches its commit point in that
                                              cycle, and none of them registers its abort.
no bits after the abort           invariant   An idle thread has no R or W bit and no
                                              signature bit.
snoop answer clean                assertion   A snoop is never answered from a line with
                                              speculative data, and a loser's W line is never
                                              dirty with committed data.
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
                                              read, unless that thread aborts or reaches its
                                              commit point in the same cycle.
committed data kept               assertion   An abort never invalidates a line whose
                                              committed data exists only in the way.
holder active at the query        assertion   A decision never meets a conflict with a thread
                                              that was not active in the query cycle.
refused by an older holder        assertion   A refusal, a SnpRefuse and the abort of a local
                                              requester for a spent budget are given only
                                              while the holder is older on the live ages.
older holder kept                 assertion   A transactional requester that is younger on
                                              the live ages never aborts the holder.
refusal counted                   assertion   Every refusal finds its tracker entry, a
                                              snoop's in the cycle after its decision.
tracker entries held              invariant   A valid entry is pinned or has a holder.
kept line untouched               invariant   Once its abort has landed, a thread has no R
                                              or W bit and no signature bit on a line kept
                                              from it.
one abort per winner              assertion   A winner never decides the abort of a holder
                                              from which its kind of winner already keeps
                                              the same line, except in the holder's abort
                                              cycle.
kept lines end                    liveness    From every state a state without kept lines
                                              can be reached (runs with kept lines).
scenarios                         cover       Each is reached: a load in C2 beside the
                                              other thread's store of its line in K2, an
                                              ownership miss in K3 whose line has an MSHR
                                              entry, and in the remote runs a
                                              transactional fill held while the holder's
                                              abort is registered. Under older wins, a
                                              refused snoop (remote runs), a refused load,
                                              a decision on a full tracker and a commit of
                                              a holder while its entry is pinned. With
                                              interrupts, an ownership miss in K3 beside
                                              the registered abort of its transaction.
                                              With kept lines, a line kept by each kind of
                                              winner (by a fill only in the remote run, by
                                              a plain store only in the local runs), and a
                                              load and an ownership lookup of the aborted
                                              thread on its kept line.
================================  ==========  ==============================================

Planted faults
~~~~~~~~~~~~~~

The checks of the snoop's late abort, the committing thread and the late
tracker take were shown to fire by planting one fault at a time in a copy of
the model built for the remote run, before the load, drain, fill and
interrupt aborts were registered. A fill that beats the holder was then made
to install with W at once in a copy of the remote run. The compare of a load with the control
port (decision 5) was then removed from the K2 stage in copies of the local
run, and the checks that fire first were removed one at a time to show that
the new invariant also fires on its own. The copies are not kept.

=====================================  ====================================  ==========
Fault                                  Check that fires                      States
=====================================  ====================================  ==========
a committing thread whose snoop abort  counted as committed                  21,972
lands in the cycle counts as
committed
a COMMIT takes effect in the cycle of  loser never commits                   21,722
a pending snoop abort
the snoop's entry is unpinned at its   refusal counted                       4,454
decision instead of at the take
no pin at the query (``Pin`` 0)        refusal counted (Case PIPE-7)         10,148
the registered abort kept without      none, 842,253 states explored         (passed)
its epoch compare
a winning fill installs with W         write set apart from read set         53,608
beside the registered abort
no compare of a load with K2           plain store under a read set          3,388
the same, with that check and the W    committed reads current               3,389
and R invariant removed
the same, with only ownership lookups  committed reads current               204,877
beside loads and the read set kept
invariant also removed
no replay of a load on a line kept     kept line untouched                   55,087
from its thread
the same, with that invariant removed  one abort per winner                  77,317
no retry of a control-port operation   kept line untouched                   61,868
on a line kept from its thread
the same, with that invariant removed  one abort per winner                  95,945
a plain store's kept line is not let   kept lines end                        260,765
go when the store is written
=====================================  ====================================  ==========

The last five faults were planted in copies of ``pipe-kept-local``. Their
traces are Case PIPE-9.

The first trace is 11 rules long. Thread 0 begins, then thread 1, so thread
0 is older. Thread 0 loads B and thread 1 takes ownership of A, whose fill
sets W1. A SnpShared of A, from a requester between the two stamps, is
followed at once by a SnpUnique of B. Thread 1 loses to the first snoop,
and an interrupt aborts thread 0 in the same cycle. Thread 1's COMMIT comes
in the decision cycle of the second snoop, in which the registered abort
lands, so that snoop counts thread 1 as committed and the commit does not
happen.

In the fill trace thread 1 is older and sends ReadUnique for line B, which
is in S after a SnpShared. Thread 0 then loads B and sets R0. The upgrade
fill of thread 1 registers thread 0's abort and sets W1 in the same cycle,
so W1 and R0 cover B until the abort lands.

In the first DR-26 trace thread 0's load and thread 1's plain store of
line B are accepted in one cycle. The load in C2 sees no W bit and sets R0,
while the store in K2 sees no R bit and writes B, so thread 0 keeps running
on a value that was overwritten in its read cycle. In the last trace
thread 0 is older. Its load and thread 1's ownership lookup of B meet in C2
and K2, and W1 is set beside R0. An interrupt of thread 1 decided in that
cycle lands in the next, and its flash invalidate drops B together with R0. Thread 1's later
plain store of B then misses, fills and lands without a conflict while
thread 0 still runs.

The epoch compare of the snoop's registered abort could not be shown to
matter in the earlier form of the model. A thread that another cause aborts
in the decision cycle is idle in the next cycle, and the registered abort
acts only on an active thread, so the fault changed no outcome. The same
holds for every registered cause now, which follows from the model and was
not run as a planted fault. The block behaves alike, because the thread
stays in the aborted state until its ACK.

Decisions
~~~~~~~~~

1. A load in C2, or a control-port operation in K2 or the write slot K3,
   whose line has a snoop decision in the same cycle is replayed. The write slot K3 of a
   read-merge-write counts as a state stage.
2. A load in C1 or C2, or a control-port operation in K1, K2 or K3, whose set
   has a fill install in the same cycle is replayed (Case PIPE-1).
3. A fill of a line that is still present (an upgrade) installs into the way
   that holds it and keeps both threads' R bits (Case PIPE-2).
4. W of one thread and R or the signature of the other never cover one
   line. The ownership lookup is checked against the other thread's R bit
   and signature. The install of a transactional ReadUnique fill that meets
   the other thread's R bit or signature aborts the younger of the two, and
   when the requester aborts the line is installed without W (Case PIPE-3).
5. A load in C2 whose line has a control-port operation of the other thread
   in K2, or a write slot in K3, in the same cycle is replayed without
   setting R (Case PIPE-4
   and finding DR-26 of the design review). The compare uses the registered
   addresses of the two stages. The check in K2 cannot see an R bit that is
   set in its own cycle, and K3 does not check again. The model accepts a
   load together with the other thread's store of the same line to reach
   the K2 case.
6. A control-port operation in K2 whose line is written from K3 in the same
   cycle is replayed (Case PIPE-5). This also keeps a read-merge-write
   from reading a chunk that the write slot ahead of it is writing.
7. An operation accepted in the abort cycle of its thread carries the old
   epoch and is dropped.
8. The flash invalidate of the abort cycle acts on the W bits including
   those set in the same cycle. In the model nothing sets W for the aborting
   thread in that cycle, because its ownership lookups are dropped by the
   epoch and a fill of its transactional target installs as an ordinary
   line.
9. The age compare may be registered in C1 and K1. A stamp changes only at
   the outer BEGIN of a thread that is not active, and such a thread has no
   R, W or signature bit in the next cycle, which the model asserts. The
   query is made only against a thread that is active in the query cycle.
10. A tracker query pins its entry until the decision, and a query that
    finds no entry and no free one is answered as a spent budget (Case
    PIPE-7). The answer is then never made stale by another port, and a
    commit in the query cycle does not free an entry that the decision
    still uses.
11. Loads and stores of one thread have separate tracker keys. A load that
    is performed frees only the load's entry (Case PIPE-8).
12. A budget that runs out between the query and the decision does not
    change the decision, so a refusal can come one cycle after the budget
    has run out. This follows from the registered answer and is not run in
    the model (see Left out).
13. The load pipe, the drain's K2 decision and the fill path register their
    aborts as the snoop unit does, and an interrupt is registered in the
    same way. The abort lands in the next cycle only if the thread is still
    active, and a cause decided in the abort cycle is dropped.
14. Every decision treats a thread whose COMMIT takes effect in its cycle
    as committed, and none of them registers an abort against it. A plain
    store of the other thread may therefore land on a line of the
    committing thread's read set in the commit-point cycle. The first form
    of the new timing reported that store as written under a live read set,
    which was a fault of the check, not of the timing.
15. A thread with a registered abort does not reach its commit point in the
    abort cycle, and its COMMIT is answered as aborted.
16. A winning load replays and a winning ownership lookup or store is
    retried, so the winner writes nothing that the pending abort would
    clear. A fill that beats the other thread takes its cycle on the port,
    installs nothing and stays in its buffer. Presented again in the abort
    cycle it decides again, its cause is dropped and it waits once more, so
    it installs only after the abort has landed.
17. A fill decision and a fill target carry the epoch of the MSHR entry, so
    a fill of a dead target neither aborts the other thread nor sets R or W.
18. The epoch check, the kills and the dead marks apply to transactional
    operations and targets only. A plain store or plain miss of the thread
    goes on across its abort.
19. An ownership miss decided in K2 is presented to the MSHR file from K3.
    It reads no line state there, so a snoop or fill install of that cycle
    does not replay it, and it does not replay a load. It is refused when
    its line already has an MSHR entry, also one that a load allocates in
    the same cycle, and the lookup is made again. A transactional miss
    whose thread aborts in K3, or whose epoch is stale, is dropped.
20. The store buffer holds the line of an ownership lookup in K2 and of an
    ownership miss in K3, so a thread's line is never looked up twice at
    once. The hold of lines in C1 needs no rule, because K1 takes a new
    operation only when it is free.
21. A winner keeps its line from the thread it aborted until its retry has
    performed, and the aborted thread's loads and transactional
    control-port operations on the line are replayed or retried without
    touching R or W. Without the replay a holder that begins again and
    reaches the line before the retry sets R or W on it, and the retry
    aborts it a second time (Case PIPE-9).
22. An access replayed on a kept line makes no conflict decision, so it
    neither refuses the winner nor aborts it. A winner that meets a thread
    which already has a kept line makes no decision either, which bounds
    the aborts of a thread to one per kept line.
23. An ownership lookup or drain write that meets a holder in the holder's
    abort cycle is retried without a decision. The holder's R and W bits
    are cleared only at the end of that cycle, so a decision there would
    meet the holder that the operation's own earlier decision is aborting.

The drop of writes made in the abort cycle itself also keeps the data
macros free of aborted bytes, which the model does not follow. Without any
epoch compare, an ownership lookup that was in K1 in
its thread's abort cycle sets W for a thread that is no longer in a
transaction in the next cycle, which an earlier form of the model reported.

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
  a hit in S that sets R1. Older wins with thread 1 older, so at the fill
  thread 0 aborts and A is installed without W.
* Expected: A is E and R1 is still set. A remote SnpUnique of A is then a
  conflict with thread 1 (refused, or thread 1 aborts). With R1 cleared the
  snoop takes A without a conflict and thread 1 can commit a stale read.

Case PIPE-3, W set on the other thread's read set. Found in the plan.

* Trace found: a ReadUnique fill of thread 1 set W1 on line A, which was in
  S with R0, and an abort of thread 1 in the same cycle invalidated A with
  R0. The directed test reaches the same state through the ownership
  lookup.
* Initial state: requester wins, or older wins with thread 0 older.
* Thread 0 begins and loads A (miss, fill E, R0). Thread 1 begins and stores
  to A, and its ownership lookup hits E.
* Plan outcome: W1 is set on A beside R0. An interrupt aborts thread 1, and
  the flash invalidate drops A together with R0, which is not put in the
  signature. A remote store to A then meets no conflict, and thread 0
  commits having read the old A.
* Expected: the ownership lookup is a local conflict with R0. Under
  requester wins thread 0 aborts with cause conflict. Under older wins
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

Case PIPE-7, another port takes the last free entry. Found with the
tracker answer read in C1 and the entry allocated by the refusal in C2. With
``Pin`` set to 0 the remote run reports it after 10,148 states.

* Initial state: older wins, one tracker entry free, line A invalid.
* Thread 1 begins a transaction and stores to A (ownership miss, fill E,
  W1 set). Thread 0 begins, so thread 1 is older.
* Cycle t: thread 0's load of A is in C1 and queries the tracker. Its key
  has no entry and one is free, so the answer is allowed. A SnpShared of A
  from a transactional remote requester, younger than thread 1, is granted
  the control port.
* Cycle t+1: the load in C2 meets W1 with thread 1 older and the answer
  allowed. It is replayed, and its refusal takes the free entry. The snoop
  in K1 queries in the same cycle and is also answered allowed, because
  the entry was free at the start of the cycle.
* Cycle t+2: the snoop in K2 meets W1 and is answered SnpRetry on its
  registered answer, but no entry is left to count the refusal.
* Plan outcome: the requester is refused with no budget running. A
  requester that meets the same race on its resends is refused without its
  budget ever starting.
* Expected: the load's query in cycle t allocates the entry and holds it
  until the decision. The snoop's query finds no free entry and is answered
  as a spent budget, so the snoop is answered SnpRefuse and thread 1 keeps
  A. With a non-transactional requester thread 1 aborts with cause conflict
  and line A, and A is answered as invalid.

Case PIPE-8, a load frees the entry of a refused store. Found with the
tracker keyed by thread and line only, against a check that an entry through
which an older, running holder refused a store is freed only by that store.
With the keys split the check could no longer fail and was dropped to keep
the run within the limit.

* Initial state: older wins, the tracker empty, line A invalid.
* Thread 1 begins a transaction and loads A (miss, fill E, R1). Thread 0
  begins a transaction, so thread 1 is older.
* Cycle t: thread 0's transactional ownership lookup of A is in K1 and
  allocates the tracker entry of thread 0 and A. Thread 0's load of A is
  accepted in the same cycle.
* Cycle t+1: the lookup in K2 meets R1 with budget left and is refused, and
  the entry records thread 1 as holder. The load in C1 queries the same
  entry.
* Cycle t+2: the load in C2 finds no W bit of thread 1, hits, sets R0 and
  is performed, which frees the entry.
* Plan outcome: thread 1 still holds R1 and is older, and the next
  ownership lookup of thread 0 starts a new budget. While thread 0 keeps
  loading A between lookups, its store is refused without bound. With a
  plain store of thread 0 (a flag that thread 1's transaction waits for),
  neither thread makes progress until an interrupt.
* Expected: the load frees only the load entry of thread 0 and A. The
  store's budget runs out, and the store wins or thread 0 aborts with cause
  conflict.

Case PIPE-9, a holder aborted twice by one plain store. This is the failing
case of DR-34 in the design review. The model reproduces it when the replay
of decision 21 is removed from the load pipe or from the control port in
copies of ``pipe-kept-local``.

* Initial state: requester wins, or older wins with the store's budget
  spent. Line B is in E. Thread 0 is in a transaction and has loaded B
  (R0). Thread 1 is not in a transaction.
* Cycle t: thread 1's plain store to B is in K2, meets R0 and wins. Thread
  0's abort is registered and the store is retried.
* Cycle t+1: thread 0's abort lands. Thread 0 then begins again and loads B,
  or takes ownership of B for a store, before the store's retry is in K2.
* Outcome without the replay: the load sets R0 on B, or the lookup sets W0,
  and the store's retry meets thread 0 and aborts it a second time. Each
  retry can meet the same race, so thread 0 can be aborted without bound
  and the store is never written.
* Expected: thread 0's load is replayed and its lookup retried while B is
  kept, and neither touches R or W. The store's retry is written, and thread
  0's reissued load then hits B, returns the stored data and sets R0. One
  conflict abort is counted.
* With the replay removed from the control port, thread 0's lookup sets W0
  and thread 1's retried store aborts it again. The same holds when thread
  1 is in a transaction and its ownership lookup of B is the winner, which
  a form of the model without decision 23 reported.
* In the traces found, an interrupt of thread 0 is also decided in cycle t,
  which adds nothing, because the causes of one cycle give one abort.

Scrub run
---------

Contents
~~~~~~~~

``pipe-scrub`` adds the data scrub to the local run under requester wins,
with interrupts and without kept lines. It follows the scrub of the
specification (chapter Interface, section Data errors) and of the
microarchitecture (chapter Microarchitecture, section Data scrub). Thread 0
begins transactions, loads and takes ownership, and thread 1 makes plain
stores only, of a whole or a partial chunk.

The model follows one row of the way, the chunk that the scrub rewrites. A
flip rule puts a single-bit or an uncorrectable error into the row of a
valid line between two cycles, one unscrubbed flip at a time, and a second
bit only after a single one, as a test's backdoor does. The row also holds
a poison bit. An install and a whole-chunk write leave the row clean and
unpoisoned, and a read-merge-write corrects it and writes an uncorrectable
word back poisoned. A load reads the followed row or another chunk of the
line. A load of the row reports a single-bit error and returns corrected
data, and a load of a lost word (uncorrectable or poisoned) is answered
``LoadReplay`` and aborts its thread with cause error, reporting the
uncorrectable word. A load of another chunk meets no error and is not kept
off the scrub's macro.

The scrub queue has one entry, because every report of the row merges, with
the flags lost, busy and stale of ``ewh_scrub_queue``. The scrub uses
the stages of the control port.

=========  ====================================================================
Stage      Action in the model
=========  ====================================================================
grant      entry marked busy, its lost flag taken; an install in this cycle
           cancels the scrub
C1         an install in this cycle cancels the scrub
C2         state, R and W bits of the way read from the flops; a clean line
           (S, or E without W) with a known lost word is invalidated with its
           R bits cleared, and every thread with R on it that is active and
           not at its commit point aborts with cause error; the row is read
           unless the word
           is known lost and the line is clean or has the W bit of an active
           transaction
C3         the row written back corrected, an uncorrectable word poisoned,
           when a syndrome was nonzero and no word was lost or the line was
           kept (M, or W of a draining thread) in C2; a lost word of a clean
           line sends the entry round again with lost set; the outcome frees
           or keeps the entry
=========  ====================================================================

No pass holds its entry on an R bit. A clean line with a known lost word
is dropped at once, and its R holders abort. An install drops the entry when it is not busy and marks it stale when it is, and a
stale entry is dropped at the end of its pass. The slots of the control
port are kept as follows: no install comes in the scrub's C2 or C3, no load
of the row or drain write is accepted in the cycle after the grant, and no
scrub is granted in the cycle after a read-merge-write. A scrub can be
granted in the cycle of an install and in the cycle of a load of another
chunk, and a control-port operation can be granted right behind a scrub and
ahead of it, which the other runs do not allow.

Rules taken
~~~~~~~~~~~

The run follows the microarchitecture's cycle rules for the queue and the
scrub, with these readings.

1. The C2 decision reads the flops at the start of its cycle. A thread at
   its commit point or in its abort cycle still counts as active there,
   because the draining flag of the block comes from a register.
2. The invalidation is a C2 state update, so a load in C2 whose line it
   invalidates is replayed whatever its chunk, as for any control-port
   update of the way it hits.
3. A thread whose COMMIT takes effect in the C2 cycle counts as committed
   and is not aborted by the drop. The block drops such an abort request
   in C3 by its epoch, and the model asserts that no decision aborts a
   thread at its commit point.

The scrub has no path to the conflict check, the refusal tracker or the MSHR
file, so it makes no request. Aborts of cause error come from the load that
reads a lost word and from the drop of a clean line.

Left out
~~~~~~~~

* Reports of WriteClean copies and snoop answers, snoops, tag scrubs and way
  retirement, the queue's three data entries and its full case, the
  reservation after ``ReserveWait`` cycles and the bound. A scrub is granted
  in any cycle in which it may be.
* The report's two cycles to the queue. A load's report reaches the entry in
  the load's C2, and an install in those two cycles drops the entry, where
  the block drops the report by its window of installs, so the outcome is
  the same.
* The cycle of a transactional load's error abort, which lands in the cycle
  after C2 in the model and one cycle later in the block.
* Plain loads, loads and transactions of thread 1, older wins and kept
  lines. With transactions of thread 1 the run was stopped after 2,030,000
  states and 600 seconds with its queue still draining (three verifier
  threads, load average 14 to 37).
* The aborts of the other holders of a line whose lost word an operation
  uses (specification, chapter Interface, section Data errors). In this run
  only thread 0 is transactional, so a load of a lost word aborts every
  holder. The WriteClean copy of a transactional ownership lookup does not
  look at the row, so the abort of its own thread when the row holds a lost
  word is not followed. A read-merge-write of thread 1 meets no R or W bit
  of thread 0, which its conflict check or the replay of a load beside it
  keeps off the line.
* A second row, and a store write to another chunk of the line in the
  scrub's C3 cycle, which the slots allow and the model's one row cannot
  tell apart from the scrub's own.
* A word that the home node still holds can be poisoned. A read-merge-write
  into a clean line poisons an uncorrectable word that the store does not
  cover, and a scrub poisons the lost word of a line in E with the W bit of
  a draining transaction, whose stores then make it M. Both follow the
  specification, and no check is made of them.

Properties
~~~~~~~~~~

================================  ==========  ==============================================
Property                          Kind        Meaning
================================  ==========  ==============================================
error found before an install     assertion   A scrub never decides in C2 on a lost flag set
                                              before an install of its way (DR-38).
row read before an install        assertion   A scrub never writes back a row of a line that
                                              the way no longer holds.
row of the installed line         invariant   The row of a valid way holds that line's data.
row written since the read        assertion   No store is written into the row between the
                                              scrub's read and its write.
dirty line invalidated            assertion   A scrub invalidates no line whose committed
                                              data exists only in the way, and no line with
                                              a W bit or speculative data.
R and W untouched                 assertion   The scrub's stages change no W bit, and no R
                                              bit except those of a dropped clean line.
aborts of a drop                  assertion   The scrub aborts only threads with R on a
                                              clean line that it drops, active and not at
                                              their commit point.
checks of ``pipe-local``          as above    Read set kept (also for a load in C2 beside
                                              the invalidation), owned entries pinned, write
                                              set owned here only and the others.
scenarios                         cover       Each is reached: an install in a scrub's grant
                                              cycle and in its C1, an ownership lookup in
                                              its C3 cycle, a store write just before its
                                              read, a load of another chunk in the C2 cycle
                                              of an invalidation, an abort in its C2 or C3
                                              cycle, a clean line invalidated, one
                                              dropped under an active R holder, a second
                                              pass, a lost word of a dirty line poisoned,
                                              a write set left, and a load that misses on
                                              a line that a scrub invalidated.
================================  ==========  ==============================================

Planted faults
~~~~~~~~~~~~~~

``pipe-scrub-fault`` is the scrub run with the install's cancel of a granted
scrub removed (the line ``interlock := installNow;`` made ``false`` in the
copy). In the trace found, a load reports a lost word of line A, the scrub
is granted, line B is installed into the way in the scrub's C1 cycle, and
the scrub's C2 would invalidate B on A's lost flag. The run stops at
the check "error found before an install".

Case PIPE-10, a scrub held after its R bit had gone, belonged to the hold
of a clean line under an R bit, which the block no longer has. The drop
that replaced it aborts the R holders in its own decision cycle, so a
commit or abort in that cycle needs no release. With the hold removed
from the model ``pipe-scrub`` explores the same number of states, because
no pass had set the held flag.

Tag scrub and retire runs
-------------------------

Contents
~~~~~~~~

``pipe-tagscrub``, ``pipe-tagscrub-remote`` and ``pipe-retire`` add the
way's three tag copies and their errors to the pipeline model under
requester wins, without kept lines and without the data scrub. They follow
the specification (chapter Interface, sections Tag checks, Scrubbing and Way
retirement) and the cycles of the tag scrub in the microarchitecture
(chapter Microarchitecture, section Tag scrub). ``pipe-tagscrub`` and
``pipe-retire`` are local runs without interrupts, in which thread 0 begins
transactions, loads and takes ownership and thread 1 makes plain stores of
whole chunks. ``pipe-tagscrub-remote`` is the snoop run, with transactional
loads of thread 0 and transactional stores of thread 1.

Each copy holds the way's tag with a state of its own: clean, a single-bit
error or uncorrectable. A flip rule puts an error into one copy of a valid
way between two cycles, as the testbench backdoor does. A flip starts only
when every copy is clean and no tag entry is queued, and a copy takes a
second bit only after a single one. In ``pipe-tagscrub`` load port 0's copy
can also lose its tag beside an uncorrectable control copy, so that a scrub
reads all three copies in turn. The stored tag of load port 0's copy in
error can match the other line, so that its raw compare hits a line that
the way does not hold. Every other copy in error matches no line.

Load port 0 reads its own copy in C1 and the control port reads the
control copy in K1, each registering the raw compare and whether the
way's codeword is in error. A lookup whose way is valid in C2 and in error
is not used, with the outcomes of section Tag checks:

=====================  =====================================================
Operation              Outcome of a tag error
=====================  =====================================================
load                   replayed, with no R bit, no miss and no abort
ownership lookup or    no state change and no data write, and the drain
store write            may send it again
fill install           no install, the fill stays in its buffer
snoop                  SnpRetry, no state change and no budget used
=====================  =====================================================

Every such lookup reports the way to the queue's tag entry in its C2 cycle,
and a report of a way that the entry holds is merged. The tag scrub and the
retire operation use the stages below. The control port grants a tag scrub
in the first cycle in which the entry is presented, ahead of every other
agent, and takes no other control-port operation in that cycle, except in
``pipe-retire`` when another agent holds a reservation (see below). A
retire asks for the control port from the cycle after it is presented.
From that cycle to its grant no load is accepted, so its C1 can take the
lookups of both load ports.

==============  ============================================================
Stage           Action in the model
==============  ============================================================
read grant      entry marked busy
read C1         control copy read
read C2         an invalid way ends the scrub, an uncorrectable control copy
                sends it to load port 0's copy, otherwise the write pass is
                requested
port 0          no load accepted in the first cycle, the copy read in the
                second, decoded in the third, and an uncorrectable copy sends
                the scrub on to load port 1's copy in the same three cycles
write grant     granted in its request cycle
write C1        lookup for the way's live state
write C2        the corrected tag written to all three copies when the way
                is valid and no install met the scrub, and the entry freed
retire ask      no request, and no load accepted from the next cycle
retire grant    entry marked busy
retire C1       control copy and both load ports' copies read, with the tag
                of an install of that cycle
retire C2       tag taken from the control copy, else from load port 0's
                copy, else from load port 1's, then the decision and state
                update on the live state flops
retire C3       outcome to the queue
==============  ============================================================

An install of the way in any cycle from the read grant to the write pass's
C1 cancels the scrub, which then writes nothing. No install comes in the C2
of a pass on the control port. An install drops an entry that is not busy.

In ``pipe-retire`` the queue remembers a completed tag scrub of the way,
whatever the pass found, and a report that makes a new entry after that is
taken into the kept entry as a retire. The retire registers the table's
answer in C1 and decides in C2, in this order:

===============================================  ==========================
State of the way in C2                           Retire
===============================================  ==========================
W bit of a draining thread or of one at its      tag pinned and entry freed
commit point, tag in one of the three copies     (done)
no room in the table                             demoted
W bit of a draining thread or of one at its      demoted
commit point, tag lost in all three copies
M with no W bit of an active transaction and     demoted
the tag lost in all three copies
invalid                                          retired
otherwise                                        written back when in M with
                                                 no W bit of an active
                                                 transaction, invalidated
                                                 with its R and W bits
                                                 cleared, and retired
===============================================  ==========================

Every active thread that is not at its commit point and holds an R or W
bit on the way is sent an abort of cause error, which lands in C3. From the
cycle after C2 the way is in the retired-way table, and every later fill
installs into another way of the set, which the model does not follow. A
transactional load's R bit there is kept as a signature bit.

The load ports' lookups that the retire takes report nothing. The model has
one tag operation in flight, so a retire is never taken while a tag scrub
has a pass, and the two never take the load ports' lookups together.

A demoted entry becomes a tag scrub of the way, which reads load port 0's
copy when the control copy is uncorrectable and writes the tag to all three
copies. The table's answer, registered in the retire's C1, can be that it
has no room, because other ways fill it or the way is the last of its set.
The answer is chosen for each retire, so a later retire can find room that
the block's table would not give back, which adds behaviour and leaves none
out. An install that meets the entry
while its retire is in flight marks it stale, and the pass then frees it
whatever its outcome. Another agent can hold a reservation in the first
cycle in which the entry asks for the control port, so the read grant or
the retire's grant waits one cycle and an ownership lookup or a drain write
takes the control port in its place. A retire holds the load ports in that
cycle as well.

Committed drains
~~~~~~~~~~~~~~~~

In the other runs a committed drain may end in any cycle, and in
``pipe-retire`` a retire is presented only once the drain has ended. The
drain runs (``pipe-retire-drain``, ``pipe-retire-drain-remote`` and
``pipe-retire-drain-lost``) follow the drain as the block makes it. A
thread's owned entry holds a store until a store of that thread is written
into its line, and the committed drain ends only after that write. The
retire is presented while the drain holds the way.

The control copy of the way can take a stuck bit, which starts like a flip
and shows again in every tag written to a valid way, by a tag scrub or by
an install. The tag scrub's rewrite therefore leaves the error in place,
and the next report of the way is taken as a retire. The stuck bit is the
only tag error of the drain runs, except that in ``pipe-retire-drain-lost``
the stuck copy can take a second bit, which leaves it uncorrectable until
the next rewrite. In ``pipe-retire-stuck`` and ``pipe-retire-stuck-remote``
the control copy takes one stuck bit or two. Two leave it uncorrectable
after every write while the load ports' copies stay clean, except that in
``pipe-retire-stuck`` load port 0's copy can also lose its tag, so that the
scrub and the retire read load port 1's copy. Whether the retired-way table
has room is chosen once for each run, because a full table stays full and
a retire that finds room finds it at every pass. ``pipe-retire-drain``,
``pipe-retire-drain-lost`` and ``pipe-retire-stuck`` are local runs without
loads, in which thread 0 makes transactions and thread 1 plain stores.
``pipe-retire-drain-remote`` and ``pipe-retire-stuck-remote`` are the snoop
runs without loads, in which thread 1's transactions drain to the stuck
way, and the table always has room.

A retire pass whose C2 finds the W bit of a draining thread, or of one at
its commit point, with the tag in one of the copies pins the way for that
thread under that corrected tag. The pass is then done and frees the kept
entry, whatever the table answers, and the history keeps the earlier tag
scrub of the way. From the next cycle every
control-port lookup of the way (store write, ownership lookup, WriteClean
copy, snoop and fill install) compares with the pinned tag and counts no
syndrome of the way. The loads and the tag scrub read the copies as
before. The pin ends when the way no longer holds the W bit of its thread
(the end of the drain, an abort or an invalidation) and at an install into
the way. A tag scrub writes the same tag and leaves the pin, and a new pin
replaces the old one. The drain's store write therefore finds its line and
the drain ends. The stuck bit is then found again by the control-port
lookups, and the retire that their report starts finds no draining W bit
and retires the way when the table has room.

With an uncorrectable control copy the pass pins the way under load port
0's tag, which its C1 read beside the control copy. Two stuck bits leave
the control copy uncorrectable after every write, so this pin is what lets
the drain end. The retire that follows the drain takes the same tag, and a
line in M leaves with its WriteBack under it. While the pin holds, a snoop
of the line is answered as for a clean tag, and once the way is retired it
is answered as a miss.

Rules taken
~~~~~~~~~~~

1. A report reaches the entry in the lookup's C2 cycle, one cycle ahead of
   the block, and the entry is freed at the end of the write cycle instead
   of the cycle after it. A lookup in C2 in the write cycle therefore still
   merges its report into the busy entry, and a lookup in C1 in the write
   cycle registers the new codeword, as in the block.
2. A cancelled scrub runs its remaining stages and writes nothing.
3. A recurring report merged into a tag scrub that was demoted from a
   retire leaves it a tag scrub until its pass, as in the block. An
   earlier form of the design turned it back into a retire, and its loop
   is Case PIPE-11 (``Turn`` set to 1). A waiting tag scrub of a
   remembered way is always a demoted one in the model.
4. In ``pipe-retire`` a retire is presented only after a committed drain
   of the way has ended, and the drain may end before its stores are
   written. A retire granted before the commit point can still meet the
   drain in its C2. Together the two readings hide a drain whose store
   write waits for the retire (Case PIPE-12), so the drain runs take
   neither.
5. The pin is taken in the retire's C2 and used from the next cycle. It is
   cleared at the end of the cycle in which its thread's W bit goes, so a
   lookup in K2 in that cycle still uses it.
6. In ``pipe-retire`` a retire stops asking while a committed drain holds
   the way, and asks again without holding the load ports once the drain
   has ended. That cycle is counted with the wait, outside the entry's
   bound.

Left out
~~~~~~~~

* The loss of all three copies (FATAL) and the retire of a way so lost,
  tag injection and the tag entry's full case. A retire therefore always
  finds the tag in one copy, and its demotion of a dirty or draining way
  whose tag is lost in every copy is not reached. A tag pass is held off
  by another agent only in ``pipe-retire``, for one cycle of each
  presentation of the entry (``ReserveWait`` of 1), and the write pass is
  never held off.
* The data scrub beside the tag scrub, and retires that a recurring data
  error starts. The history of completed scrubs is the one way's, and it is
  never pushed out by other scrubs.
* A retire of a way already in the table, which never arises with one way
  followed, RETIRE_FULL, and the write-back buffer's room. A retire always finds
  room in the buffer, so the queue's data scrubs past a waiting retire are
  not followed.
* Interrupts and partial chunks in the local runs, and transactions of
  thread 1 there. Without partial chunks the retire's wait for the second
  slot of a read-merge-write never arises. With interrupts
  ``pipe-tagscrub`` explored about 2,000,000 states in 150 seconds and had
  not finished its liveness check at 240 seconds (two verifier threads,
  load average about 10).
* Loads of load port 1, whose copy is read only by the tag scrub and the
  retire, a copy that matches the other line outside load port 0's copy,
  and in ``pipe-retire`` a second copy in error. The retire takes load port
  1's tag only in ``pipe-retire-stuck``. The snoop run flips one bit of the
  control copy only. With uncorrectable control copies as well it explored
  1,650,000 states in 165 seconds and had not finished its liveness check
  at 290 seconds (three verifier threads, load average about 17).
* The lines that fills install into the other ways after a retire. Their W
  bits, data and state are not followed, and snoops are not run beside a
  retire except in ``pipe-retire-drain-remote``.
* Loads, and every tag error other than the stuck bits in the drain runs,
  except the lost copy of load port 0 in ``pipe-retire-stuck``. A load
  reads only its own copy, and neither the control-port lookups nor the pin
  read a load port's copy. With loads,
  an earlier form of ``pipe-retire-drain`` explored 206,777 states in 67 seconds and
  ``pipe-retire-drain-lost`` 593,007 states in 268 seconds. The snoop run
  with loads and both answers of the table was stopped after 820,000
  states and 180 seconds with states still queued (two verifier threads,
  load average about 25).
* The pinned tag in ``pipe-retire``, which sets ``Pinned`` to 0. With the
  first design of the pin it explored 1,319,485 states in 354 seconds. A
  pass that meets the W
  bit of a thread at its commit point is freed there without a pin, so the
  control-port lookups of the way go on finding its error until the next
  recurrence. The drain runs check the pin and its end.
* A tag scrub while a pin holds. The pin hides the error from the control
  port, so only a load's report could start one, and the drain runs have
  no loads. That its write leaves the pin is therefore not checked.
* A full table in ``pipe-retire-drain-remote``, the run that checks that
  retried snoops are answered, because the specification scrubs a way
  that cannot enter the table again at each recurrence, so with a stuck
  bit every snoop of the set is answered SnpRetry for good.
* Stuck bits in a load port's copy, and a second way of the set. The
  pinning pass frees the kept entry, so a tag error of another way can be
  queued while the drain holds the pinned way, but only one way is
  followed.
* The line address that the aborts of a retire carry, and the data of its
  WriteBack. The model checks that the line written back is the way's own
  under the tag the pass read.

Properties
~~~~~~~~~~

======================================  ==========  ========================================
Property                                Kind        Meaning
======================================  ==========  ========================================
load hit with a stale tag, load         assertion   A load that is used hits exactly when
missed a line that is present                       the way holds its line.
store looked up a wrong tag             assertion   The same for a drain operation in K2.
snoop looked up a wrong tag             assertion   The same for a snoop that is answered.
tag scrub wrote back a tag read before  assertion   A scrub's write never puts back a tag
an install                                          that an install has replaced (DR-38).
retire flushed a line installed after   assertion   A retire flushes and invalidates the
its tag read                                        line whose tag it read.
committed data lost by a retire         assertion   A retire never invalidates a dirty line
                                                    without its WriteBack.
speculative data written back by a      assertion   A retire's WriteBack never carries
retire                                              speculative data.
way retired without an error after its  assertion   A retire follows a flip made after the
tag scrub                                           last completed tag scrub, so a report
                                                    of a read made before the scrub's write
                                                    never retires a way.
tag lost in every copy                  assertion   A scrub finds the tag in one copy.
load port lookup taken beside a load    assertion   A tag scrub or retire takes load port
                                                    0's lookup only in a cycle in which
                                                    no load of that port is in C1.
tag error outlived one scrub and one    assertion   With room in the table, a tag error
retire                                              that a copy of a valid way still
                                                    holds is gone after at most one scrub
                                                    and one retire of the way. A retire
                                                    that retires or pins the way or finds
                                                    no room, an install, and a clean or
                                                    invalid way end the count (retire
                                                    runs).
retired way holds no line               invariant   The retired way stays invalid.
tag entry not done within the bound     assertion   The entry is freed within 11 cycles of
                                                    its report in ``pipe-tagscrub``, 16 in
                                                    ``pipe-retire-stuck`` and its fault
                                                    run, and 13 in the other retire runs,
                                                    leaving out the cycles in which a
                                                    retire waits for a committed drain in
                                                    ``pipe-retire`` and those in which a
                                                    pass is held off.
tag entries end                         liveness    Every tag entry can end.
committed drains end                    liveness    From every state a state can be
                                                    reached in which no thread is in its
                                                    committed drain (drain runs).
pinned tag of the way's line            invariant   A pinned tag names the line of its
                                                    way while the way is valid.
pin held by a committed drain           invariant   A pin names a valid way that holds the
                                                    W bit of its thread, which is in its
                                                    committed drain.
loads retried on a tag error complete   liveness    A thread whose load was replayed on a
                                                    tag error can complete a load.
snoops retried on a tag error complete  liveness    A line whose snoop was answered
                                                    SnpRetry on a tag error can have a
                                                    snoop answered otherwise.
checks of ``pipe-local``                as above    Read set kept, owned entries pinned,
                                                    write set owned here only, committed
                                                    data lost by an abort or a snoop, and
                                                    the others.
scenarios                               cover       Each is reached: a load replayed, a
                                                    load beside a copy that matches the
                                                    other line, a drain operation retried,
                                                    a snoop answered SnpRetry, a fill held,
                                                    an install in the read grant and the
                                                    write grant cycles, a scrub written,
                                                    a scrub cancelled, reads of load port
                                                    0's and 1's copies, a scrub of an
                                                    invalid way, a load in C2 beside a tag
                                                    write of its line, and in
                                                    ``pipe-retire`` a retire of a dirty
                                                    line, of a W line, one that aborts, one
                                                    that waits for a drain, one of a dirty
                                                    line under load port 0's tag, one
                                                    demoted with no room in the table, one
                                                    beside an install in its C1, one met by
                                                    an install, a load in C1 in a retire's
                                                    grant cycle, a pass held off, and a
                                                    fill after a retire. In the drain runs,
                                                    a retire that meets a committed store
                                                    still to be written, a store write on a
                                                    pinned tag, a pass pinned with no room
                                                    in the table (local runs), a way
                                                    retired after its pin, and in
                                                    ``pipe-retire-drain-lost`` and the
                                                    two-bit runs a pass pinned under a load
                                                    port's tag and a dirty line retired
                                                    under it. In ``pipe-retire-stuck``, a
                                                    retire under load port 1's tag, and in
                                                    the drain snoop runs a snoop on a
                                                    pinned tag and a snoop after the
                                                    retire.
======================================  ==========  ========================================

The bounds follow from the stages. A report in cycle r is granted in r+1,
and the write comes in r+6, or 3 cycles later for each load-port copy read,
so the entry is freed by r+12. A retire asks in r+1 and is granted in r+2.
One demoted in its C3 at r+5 is granted again as a scrub in r+6, and with
one load-port copy to read it writes by r+14, or by r+17 with both, which
only ``pipe-retire-stuck`` reaches.
A cycle in which a pass is held off adds one to each of these and is not
counted. The liveness properties hold when the loads, snoops, fills and
store writes are sent again, which the model leaves to its inputs. A count of the replays of one
load is not bounded in ``pipe-tagscrub``, because the flip rule can put a new
error into the way after every scrub, so the bound is checked on the entry
only.

Planted faults
~~~~~~~~~~~~~~

``pipe-tagscrub-fault`` is ``pipe-tagscrub`` with the install's cancel of a
tag scrub removed (the line ``tagInterlock := installNow;`` made ``false``
in the copy). In the trace found, line B is in the way and load port 0's
copy takes a single-bit error. A load of B is replayed and reports it, and
the scrub's read grant comes in the cycle in which a fill installs line A.
The scrub reads A's tag, and B is installed again in the C1 cycle of the
scrub's write pass. The write pass then writes A's tag over B, and the run
stops at the check "tag scrub wrote back a tag read before an install".
``pipe-retire-drain-fault`` is ``pipe-retire-drain`` with ``Pinned`` set to
0, so the pass that meets the drain frees the entry without a pin. Its
trace is Case PIPE-12 with that outcome. Each store write is retried on
the stuck bit, its report starts a new retire and the pass is freed again,
so the run stops at the liveness check "committed drains end".
``pipe-retire-stuck-fault`` is ``pipe-retire-stuck`` with ``LoadTags`` set
to 0, so the retire takes the tag from the control copy alone and asks
without holding the load ports, as the block did before it read the load
ports' copies. Its trace is Case PIPE-14, and the run stops at "tag error
outlived one scrub and one retire". With that check taken out of a copy,
together with the three covers that only the load ports' tags reach, the
run stops at the liveness check "committed drains end" after 68,447
states. The other faults were run on copies that are not kept.

=======================================  ======================================  ==========
Fault                                    Check that fires                        States
=======================================  ======================================  ==========
no cancel of a tag scrub by an install   tag scrub wrote back a tag read         see Results
(``pipe-tagscrub-fault``)                before an install
no pinned tag                            committed drains end                    see Results
(``pipe-retire-drain-fault``)
tag from the control copy alone          tag error outlived one scrub and one    see Results
(``pipe-retire-stuck-fault``)            retire
no bypass of an install in the retire's  retire flushed a line installed after   398,726
C1, in ``pipe-retire``                   its tag read
a load's tag error ignored in C2, in     load missed a line that is present      4,617
``pipe-tagscrub``
every line in M written back by a        speculative data written back by a      367,750
retire, in ``pipe-retire``               retire
no wait for a committed drain, in        owned entries pinned                    301,951
``pipe-retire``
a demoted entry turned back into a       tag entry not done within the bound     1,182,276
retire by a recurring report
(``Turn`` 1), in ``pipe-retire``
a load accepted beside a store while a   load port lookup taken beside a load    69,564
tag scrub holds load port 0, in
``pipe-tagscrub``
=======================================  ======================================  ==========

In the second, a retire is granted for line B and line A is installed into
the way in the retire's C1 cycle. The retire's C2 would flush A under B's
tag, so the block's C1 bypass of the control copy is what keeps a retire
off a line installed under it. The third and fourth faults, run on an
earlier form of ``pipe-retire``, show why a line with the W bit of an
active transaction is not written back and why a retire waits for a
committed drain, which the specification now states. The sixth is the
design's rule for a recurring report as written (Case PIPE-11). The last
is the model's own rule for a load beside a store before it waited for the
cycle in which a tag pass holds the load port. Its load reached C1 in the
cycle of the scrub's stolen lookup of load port 0's copy, which the block
never allows.

Counterexamples
~~~~~~~~~~~~~~~

Case PIPE-11, a demoted retire turned back into a retire. Found against the
design of the retire through the kept entry (specification, chapter
Interface, section Way retirement, and chapter Microarchitecture, sections
Tag scrub and Way retirement), with ``Turn`` set to 1 in a copy of
``pipe-retire``.

* Initial state: line B in the way. A single-bit error in load port 0's
  copy is scrubbed, and the completed tag scrub is in the history. Thread
  1's plain store makes B M, so a retire must write it back.
* The control copy takes a double-bit error. A fill of line A meets it, is
  held, and its report is taken into the kept entry as a retire.
* Cycle t: the retire is granted. In t+2 (C2) it finds B in M with an
  uncorrectable control copy and is demoted, and in t+3 (C3) the kept
  entry becomes a tag scrub of the way. Thread 0's ownership lookup of B is
  granted in t+2.
* Cycle t+4: another agent holds a reservation, so the tag scrub waits.
  The ownership lookup finds the tag error in its K2, and its report,
  which recurs on a way in the history, turns the waiting tag scrub back
  into a retire.
* The retire is granted in t+5, reads the uncorrectable control copy again
  and is demoted in t+7. The run stops at the bound of the tag entry,
  during the tag scrub that follows.
* Block outcome: each pass needs only one cycle of reservation and one
  report of the way, and the drain's retried lookup and the held fill give
  a report in every such window. The tag scrub that would rewrite the
  control copy can be put off without bound, and the lookups of the set
  replay meanwhile. A retire demoted on a full table loops in the same way.
* Expected: the demoted entry stays a tag scrub until its pass has written
  the tag to all three copies, and the next recurrence retires the way.
  In the design the turn of a waiting tag scrub is reached only by a
  demoted entry, because a new report of a way in the history is already
  taken as a retire. The specification and the block now follow this
  rule: a recurring report that meets a waiting tag scrub of its way is
  merged, and the scrub runs.

Case PIPE-12, a retire and a committed drain that wait for each other.
Found with an earlier form of ``pipe-retire-drain-fault``, which was the
design of the retire before the pinned tag. The directed top-level test is
``tag_stuck_control_drain``.

* Initial state: line A in the way. The control copy has a stuck bit, a
  tag scrub of the way has completed, and the stuck bit has come back with
  the scrub's write.
* Thread 0's transaction takes A (E with W0). It commits while its store
  to A is still in the store buffer.
* The store write's lookup finds the tag error, and the write is retried
  with no state change. Its report recurs on a scrubbed way and is taken
  into the kept entry as a retire.
* The retire's C2 finds the W bit of the draining thread 0, and the pass
  goes back to the entry.
* From then on every store write is retried on the tag error and every
  retire pass finds W0 again. Thread 0 never leaves its drain, the
  committed store is never written, and in the block every snoop of A is
  answered SnpRetry. The run stops at the liveness checks "committed
  drains end" and "tag entries end".
* Expected: the retire pass pins the way for thread 0 under the corrected
  tag of the control copy and frees the kept entry, with or without room
  in the table. The next store write compares with the pinned tag, finds A
  and is written, and the drain ends and releases W0, which ends the pin.
  The next store or lookup of A finds the stuck bit again, and the retire
  that its report starts finds no draining W bit and retires the way.

Case PIPE-13, an uncorrectable control copy under a committed drain.
Found with ``pipe-retire-drain-lost`` against the first design of the
pinned tag. The run now passes, and the case has no directed test.

* Initial state: line A in the way, a completed tag scrub of the way in the
  history, and a stuck bit in the control copy.
* Thread 0's transaction takes A with a ReadUnique fill (E with W0) and
  commits while its store to A is still in the store buffer. A second bit
  then flips in the control copy, which is now uncorrectable.
* The store write's lookup finds the tag error and is retried, and its
  report is taken into the kept entry as a retire.
* The retire's C2 finds A in E with the W bit of the draining thread. The
  line is not written back, so the uncorrectable control copy does not
  demote the pass, and it goes back to the kept entry. No tag is pinned,
  because the control copy is uncorrectable.
* Nothing rewrites the control copy while the kept entry holds the retire,
  so the store write and the retire wait for each other as in Case
  PIPE-12. The run stops at "committed drains end" and "tag entries end".
  The same steps need no stuck bit, because a double-bit soft error of the
  control copy in a way that the history holds is also taken as a retire.
* Expected: the pass pins the way under A's tag from load port 0's copy,
  which the retire's C1 reads beside the control copy, and the drain ends
  as in Case PIPE-12. The first fix demoted the pass, and its tag scrub
  rewrote the control copy so that the next recurrence could pin the way.
  That fix left two stuck bits waiting for ever (Case PIPE-14).

Case PIPE-14, two stuck bits in the control copy under a committed drain.
Found with ``pipe-retire-stuck-fault``, which keeps the retire as it was
designed before it read the load ports' copies (the tag from the control
copy alone). The case has no directed test.

* Initial state: line A in the way, taken by thread 0's transaction with a
  ReadUnique fill (E with W0), its store to A still in the store buffer.
* Two bits of the control copy stick, which leaves the copy uncorrectable
  while the load ports' copies stay clean. The store write's lookup finds
  the tag error and is retried, and its report queues a tag scrub.
* The tag scrub finds the control copy uncorrectable, takes A's tag from
  load port 0's copy and writes all three copies. The stuck bits bring the
  error back at once, and the completed scrub enters the history.
* The retried store write finds the error again, and its report is taken
  into the kept entry as a retire. Thread 0 commits in the cycle of the
  retire's C2, which finds the W bit of a thread at its commit point and
  an uncorrectable control copy, so the pass is demoted to a tag scrub.
* The scrub rewrites the way from load port 0's copy and the error comes
  back. The run stops at "tag error outlived one scrub and one retire"
  when that scrub ends. Beyond it every store write of the drain is
  retried, each recurrence is demoted again and the drain never ends, and
  in the block every snoop of A is answered SnpRetry. By the same rule a
  dirty way without a W bit is demoted at every recurrence and never
  written back.
* Expected: the retire's C1 also reads both load ports' copies of the set,
  and its C2 takes the control copy's corrected tag, else load port 0's,
  else load port 1's. The pass pins the way under load port 0's tag, the
  drain ends, and the next recurrence retires the way, with its WriteBack
  when it is in M. The block now follows this rule, and
  ``pipe-retire-stuck`` and ``pipe-retire-stuck-remote`` pass with it.

Copy runs
---------

Contents
~~~~~~~~

``pipe-copy-local`` and ``pipe-copy-remote`` follow the WriteClean copy of a
line that is dirty before BEGIN through its copy slot (chapter
Microarchitecture, section WriteClean copies). ``pipe-copy-local`` is the
local run under requester wins with interrupts, and ``pipe-copy-remote`` the
snoop run under requester wins, both without kept lines. The other runs make
the copy in the K2 cycle of the lookup that finds the line, as if the
write-back buffer always had room.

A transactional ownership lookup that finds its line in M without its
thread's W bit takes the slot, and the entry waits as requested. A later
lookup of the same entry that finds the line in M again relies on that slot.
The copy is a control-port operation of its own. It can be granted in any
cycle in which the control port takes a new operation, because the room in
the write-back buffer is an input of the model. In K1 it reads the tag and
queries the tracker, and in K2 it is checked against the other thread like
an ownership lookup and then decided on the live flops.

======================  ===================================================
Line in the copy's K2   Outcome
======================  ===================================================
M without the W bit     made E with W, clean copy pushed, entry owned
E, or M with the W bit  W set, entry owned, no push
S or absent             entry sent back to a lookup
======================  ===================================================

A copy that is refused, retried or replayed in K2 leaves its slot waiting,
and a copy that is decided frees it. The COMMIT waits while its thread has a
requested entry that is not owned.

A waiting slot ends without effect at the end of a cycle in which one of the
following occurs:

* the abort cycle of its thread,
* its entry is marked owned another way, by a lookup that finds the line in
  E or with the W bit, or by the install of the entry's ReadUnique fill,
* its thread reaches its commit point.

These are taken from the state at the end of the cycle, as the block takes
them from registers. A copy whose slot ended between its grant and K2
makes no decision and has no effect. An entry leaves the store buffer only
at an abort or after the commit point, so a slot never outlives its entry
under this rule.

Rules taken
~~~~~~~~~~~

1. The install of a transactional ReadUnique fill marks the entry owned,
   where the block marks it at the next lookup that finds the W bit. The
   slot therefore ends a few cycles earlier in the model.
2. A copy whose slot has ended also makes no conflict decision, so it aborts
   no other thread and takes no refusal.
3. A slot that has ended is freed at once, so the lookup that relies on a
   valid slot of its own thread and line always finds a live slot of the
   same transaction and entry.
4. The drop at the commit point is part of the rule, but because the COMMIT
   waits for a requested entry, a slot is never still waiting there in the
   model.

Left out
~~~~~~~~

* Every slot but one. A lookup that finds the slot taken by another line or
  thread is made again, as in the block when no slot is free.
* The room check in the copy's K2. A copy that finds no room there goes back
  to its slot, which the model reaches by not granting it.
* The write-back buffer, the push and its WbAck, which the message model
  covers, and the wait of a requested entry before its next lookup, which
  may come in any cycle.
* Older wins and kept lines. With the tracker and ages, the local run
  without interrupts and the snoop run each reached the 300-second limit
  with about 400,000 states explored and states still queued (two verifier
  threads, load average about 20). With the slot, ``pipe-local`` passed
  1,230,000 states in 305 seconds without finishing (load average about
  12), against 725,402 states without it.

Properties
~~~~~~~~~~

The two invariants below are checked in every pipeline run.

================================  ==========  ==============================================
Property                          Kind        Meaning
================================  ==========  ==============================================
W bit of a running or draining    invariant   A thread's W bit is on the way only while
transaction                                   the thread is in a transaction or in its
                                              committed drain.
marks name live entries           invariant   A copy never marks a store-buffer entry that
                                              has left the buffer.
checks of ``pipe-local``          as above    Read set kept, owned entries pinned, write
                                              set owned here only, committed data lost by
                                              an abort or a snoop, and the others.
scenarios                         cover       Each is reached: a copy in K2 on a line in M
                                              without the W bit, a copy in K2 whose slot
                                              ended after its grant, and an ownership miss
                                              of the entry of a waiting copy.
================================  ==========  ==============================================

Planted faults
~~~~~~~~~~~~~~

``pipe-copy-fault`` is ``pipe-copy-remote`` with a slot that ends only at
its thread's abort, the rule that the block had before (the line
``copyEnds := ...`` made ``false`` in the copy). In the trace found, the
run stops at the check "W bit of a running or draining transaction":

* Thread 1's transaction takes line A through a ReadUnique fill, stores to
  it, commits and drains, which leaves A in M without a W bit.
* Thread 1 begins again. Its lookup of A finds M without W, takes the slot
  and leaves the entry requested.
* A SnpShared of A is answered, and A goes to S.
* The entry's next lookup misses, and its ReadUnique fill installs A in E
  with thread 1's W bit and marks the entry owned. The slot stays.
* Thread 1 commits. The end of its drain clears its W bit, and the entry
  leaves the store buffer.
* The copy is granted. In K2 it finds A in E without a W bit and sets the
  W bit of the idle thread 1.

In the block the stray W bit makes every remote snoop of the line SnpRetry
until the thread ends another transaction, and the copy's mark names the
freed entry. The other faults were run on copies that are not kept.

=========================================  ==============================  ==========
Fault                                      Check that fires                States
=========================================  ==============================  ==========
slot ended only by an abort                W bit of a running or draining  see Results
(``pipe-copy-fault``)                      transaction
the same, with that check removed          marks name live entries         107,010
the same in ``pipe-copy-local``            W bit of a running or draining  155,379
                                           transaction
=========================================  ==============================  ==========

In the local trace the line leaves the way as the victim of a fill of the
other line, in place of the snoop.
