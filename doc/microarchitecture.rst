Microarchitecture
=================

ewh_l1d is built around one set of state flops that hold the MESI state and
the per-thread read (R) and write (W) bits of every line. Every unit that
reads a line's state and changes it does both in one cycle on those flops,
so the flops are the single point of order for loads, store writes, fills
and snoops. Tags sit in register-file macros and data in SRAM macros, both
behind wrappers (ewh_regfile_1r1w, ewh_sram_1rw). The block runs on one clock
of 320 MHz.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Role
   * - ewh_lsu
     - the two load pipes (ewh_load_pipe) and the macro scheduler
       (ewh_macro_sched), which accepts loads and grants the control port
       and the data macros
   * - ewh_tag_array
     - tag macros, state flops, flash commit, abort and release, victim
       selection with tree-PLRU (ewh_plru)
   * - ewh_data_array
     - the 16 data macros
   * - ewh_mshr
     - 16 miss entries, allocation and merging, fabric requests, fill
       buffers, target responses and CompAck, with the install path
       (ewh_fill)
   * - ewh_store_buffer
     - one per thread, 16 entries of one chunk each, merging, forwarding,
       ownership marks, transactional and committed marks
   * - ewh_drain
     - ownership lookups, store writes and WriteClean copies for both store
       buffers, and device writes
   * - ewh_wb_buffer
     - 8 line entries for WriteBack and WriteClean, snoop lookup
   * - ewh_snoop
     - the snoop queue and pipeline, conflict decision and snoop answers
   * - ewh_tx_mgr
     - one per thread, nesting, commit point, abort, command responses
   * - ewh_age_fair
     - transaction timestamps, consecutive-abort counts, refusal tracker
   * - ewh_signature
     - one per thread, two H3-hashed filters of 1,024 bits
   * - ewh_fabric
     - queues and arbitration between the internal agents and the six
       fabric channels
   * - ewh_apb_regs
     - mode registers, status and event counters

Shared primitives are ewh_fifo, ewh_rr_arb, ewh_rst_sync and ewh_h3_hash.

Arrays
------

Data
~~~~

The data array is 16 single-port macros of 256 rows by 128 bits
(fakeram_256x128). Each row holds one 16-byte chunk. The chunk's bank
(address bits [5:4]) and the low set bits (address bits [7:6]) choose the
macro, and the row is {set[6:2], way}. The macro an access needs follows
from its address alone, whatever way holds the line, and two random accesses
meet on one macro with probability 1/16.

==============  ============================  ===========================
Item            Index                         Bits
==============  ============================  ===========================
macro           {bank, set[1:0]}              address [5:4], [7:6]
row             {set[6:2], way}               address [12:8], way
line            4 macros {b, set[1:0]}        b = 0 to 3, one row
==============  ============================  ===========================

A whole line is read or written in one cycle on the four macros of its
set[1:0]. A macro's read data appears in the cycle after the read. The
macros have no byte enables, so a store of a partial chunk is read, merged
and written back.

Tags and state
~~~~~~~~~~~~~~

Tags are held in 1R1W register-file macros of 128 rows by 64 bits
(fakeregfile_128x64) with a bit mask on writes. A row is a set and holds the
27-bit tags of two ways in 32-bit slots, so four macros make one copy. There
are three copies, one for each lookup port: load port 0, load port 1 and the
control port, 12 macros in all. Every tag write goes to all three copies. A
read of a row in the cycle it is written returns the old tag, so a tag
written in the cycle of a lookup is taken from the update at the compare.

The MESI state and the R and W bits of both threads are flops, 6 bits for
each of the 1,024 lines. Each lookup port copies its set's row of state in
C1 and brings it up to date in C2 with the updates of the C1 cycle, so the
C2 compare and decision see the flops as they are in C2 without a set
multiplexer on that path. The flash operations act on every line in one
cycle.

=============  ========================================================
Operation      Effect for thread t
=============  ========================================================
commit         clears every R bit of t
abort          clears every R bit of t, invalidates every line with W of t
               and clears those W bits, including a W bit set in the same
               cycle
release        clears every W bit of t after a committed drain
=============  ========================================================

Each set has 7 tree-PLRU bits. Load hits and fill installs touch the way
they use. For a fill the tree bits of the set are read at the C1 lookup and
the touches of that cycle are applied in C2. The fill path gives the mask of
candidate ways, and a candidate that holds a W bit of either thread is not
evictable. Invalid evictable ways are preferred, and the tree walk then skips
every subtree without one. With no evictable way the victim is reported
invalid. Beside the victim the array reports, per thread, whether the thread
holds a W bit in a candidate way (``candidate_write_o``), which the fill
path needs for the capacity rule.

Load pipeline
-------------

Each load port has its own pipe. A hit accepted in C0 answers in C4.

=======  ==============================================================
Stage    Work
=======  ==============================================================
C0       accept (loads of an aborted thread are dropped here), claim of
         the data macro for C2
C1       tag-copy read for the set (not for device loads), store-buffer
         forwarding query of both threads, keeping the load's own thread
C2       tag compare on the live state, update clash and local conflict
         checks, R bit set for a transactional hit, PLRU touch, macro read
C3       macro output, alignment, forwarding merge, miss request to the
         MSHR file (accepted or refused in the same cycle)
C4       registered response (data, replay, or a miss response)
=======  ==============================================================

The macro scheduler computes ready at C0 from both ports' addresses. A
precedence flop toggles every cycle, and the port without precedence yields
when both ports would be accepted on one macro with different chunks. A
macro that a waiting agent reserves for this cycle, or that was granted last
cycle for an agent's second slot, drops the ready of a load that needs it.
A macro claimed at C0 is used at C2, so an accepted load never loses its
data slot.

A load in C2 replays when the control port updates, in the same cycle, the
way it hits or writes its line's tag into its set. It neither sets R nor
returns data. A load that hits a line with the other thread's W bit replays
as well and raises a conflict abort of that thread unless it is draining.
Every transactional load carries its thread's abort epoch, and a load whose
thread aborts, or whose epoch is no longer current, is dropped at the next
stage.

A miss response from the MSHR file is taken in a cycle in which the port's
C3 holds nothing that answers, and is driven in the next cycle. A load in C3
keeps its response slot even when the MSHR file takes it, which keeps the
MSHR acknowledge off the path to the miss-response ready. A miss response
that has waited ``ReserveWait`` cycles holds off one load acceptance on its
port, which frees a slot four cycles later.

Control port
------------

The snoop unit, the fill path and the store drain share the control tag copy
and use the data macros through the scheduler. An agent raises a request
(``ctrl_req_t``) in cycle t and is granted in the same cycle.

=========  =================================================================
Cycle      Granted agent
=========  =================================================================
t          request with tag port and the macros wanted in C2 and C3
C1 (t+1)   set lookup on the control tag copy
C2 (t+2)   tag compare, live state and R and W bits of the hit way, victim
           (fill only), decision and state update, first macro slot
C3 (t+3)   second macro slot
=========  =================================================================

One agent is granted a cycle. Its first-slot macros must be free of loads
accepted in the same cycle and of the second slot granted in the previous
cycle. Without a reservation the snoop unit goes first, then the fill path,
then the drain. An agent that has waited ``ReserveWait`` cycles reserves its
first-slot macros, which holds off loads to them and grants to the other
agents until it is served. When several agents have waited, the same order
applies. Agents drive zero outside their granted stages and the top level
ORs them, with assertions that at most one agent drives at a time.

Every state, R and W update of the control port is made in C2, and only one
agent is in C2 in a cycle. A lookup that is in C1 in the cycle of an update
of its set takes the update from the registered copy in C2, so a fill
installed under a load or an ownership lookup in C1 is seen as it is and
needs no replay. A read-merge-write changes the line's state in C2 and
writes only data in C3. An ownership lookup in C2 behind it therefore sees
the line in M and takes the WriteClean copy, and the copy read, a later
write of the chunk and a load of the chunk are all kept off the macro that
C3 writes by the second-slot claim. A load of another chunk of the line in
that cycle reads bytes that the write does not touch.

Store buffer and drain
----------------------

Each thread's store buffer holds 16 entries, each a 16-byte chunk with mask,
device flag, transactional flag, committed flag and ownership marks. A plain
store merges only into the youngest entry of the buffer, so plain stores keep
their order. A transactional store merges into the youngest uncommitted
transactional entry of its chunk. Neither merges into the head entry or a
device entry. Forwarding to the load pipes is combinational, per byte,
youngest entry first.

The drain picks, round-robin, among the head writes and the ownership
lookups of both buffers. A committed head write goes ahead of the others,
and the steps of a WriteClean copy go ahead of everything. It has four kinds
of control-port operation.

=================  ==========================================================
Operation          Work
=================  ==========================================================
ownership lookup   tag port only, for the oldest entry neither owned nor
                   requested. A hit in E or M marks the entries of the line
                   owned and, for a transactional entry, sets W on an E
                   line. An M line starts a WriteClean copy. Otherwise an
                   ownership miss (MissOwn) goes to the MSHR file.
store write        for the head entry once its line is owned. The line
                   becomes M. A full chunk is written in C2. A partial chunk
                   is read in C2, merged and written in C3. A line that was
                   lost since the lookup sends the entry back to a lookup.
copy read          reads the four macros of an M line in C2
copy commit        tag port only. Pushes the copy to the write-back buffer as
                   WriteClean, makes the line E and sets W in one cycle.
=================  ==========================================================

Ownership lookups, copy steps and plain store writes check the other
thread's R, W and signature. A conflict raises an abort of the other thread unless it is
draining, and the operation is retried. A transactional store write needs no
check, because the W bit already keeps the other thread out. Every operation
carries its thread's abort epoch, and a write of an older epoch or in an
abort cycle is dropped. Marks reach the store buffer in C3.

Device stores leave the head of a buffer on a separate path, one at a time,
as a WriteDevice with ID 24 plus the thread and one data beat, and pop at
DeviceAck.

MSHR file and fill path
-----------------------

Each entry records the line, the request kind (shared, unique or device),
the timestamp of its age, the transactional flag, the thread, the epoch, a
dead flag and up to 8 targets (load ID, offset and size, or an ownership
request). A new entry takes the lowest free index. When two misses of one
cycle are to the same line, the later one is refused. An entry's request is
chosen round-robin and waits while the write-back buffer holds, or is taking
in that cycle, an entry of its line.

Fill beats are gathered in 4 fill buffers, and a slot is taken by the first
beat of a fill. Complete fills are installed one at a time by ewh_fill, which
holds one control-port operation with the four line macros in both slots.

==========  ==============================================================
Cycle       Work
==========  ==============================================================
request     waits until the write-back buffer can take a dirty victim
C1          tag lookup of the fill's set, staged signature query of the line
C2          hit way or victim, conflict check of a transactional ReadUnique
            install, state update, dirty victim read, signature insert in
            spill mode
C3          fill write, WriteBack push of a dirty victim, aborts raised
==========  ==============================================================

The installed line takes the granted state, R for live transactional load
targets and W for a live transactional ownership target. Targets are then
answered, up to two a cycle on the two load response ports, and CompAck is
sent. Responses of dead transactional targets are dropped, also in the abort
cycle.

A live transactional ReadUnique install checks the other thread for an R or
W bit on a hit way and for a signature hit, whether the line hits or goes to
a new way. Where the other thread is draining, or is older under older-wins,
the requester aborts and the line is installed without W. Otherwise the
other thread aborts. Both aborts have cause conflict.

When the tag array reports no evictable way, a live transactional fill aborts
its own thread with cause capacity and a dead one is dropped. A plain fill
aborts, with cause capacity, the active threads that ``candidate_write_o``
names and leaves a draining thread alone. The fill is then retried after
``ReserveWait`` cycles, by which time the aborted threads' W lines are
invalid.

Behind the tag read, C2 holds one wide compare (the tag compare), which runs
beside the PLRU pick on the live state row. Three things are kept off that
path:

* The age order of the two threads is registered. A thread's age changes
  only at its outer BEGIN, and it holds no R, W or signature bit in the
  cycle after.
* The signature query is made in C1. Its answer in C2 comes from a register
  of the filter bits and a compare of two flops (the held insert line and
  the query line), so it counts the inserts and clears of the C1 cycle.
* The signature insert of an evicted line is hashed in the cycle after C2
  (section Signatures), because the line comes from the victim choice.

Write-back buffer
-----------------

The 8 entries hold a whole line each. Port 0 takes WriteBack pushes from the
fill path and port 1 WriteClean pushes from the drain, and the drain is
refused the last free entry. Entries are sent one at a time, request and two
beats, round-robin among those with no older unacknowledged entry of the
same line. WbAck frees an entry. A snoop lookup in C2 is answered from the
youngest entry of the line that is not stale, including one pushed in that
cycle, and older entries of the line are marked stale. When the snoop unit
answers from a valid cache line it raises ``wb_cached_o``, and every entry of
the line is marked stale. A stale entry never supplies data, but every entry
is still sent.

Snoop pipeline
--------------

Snoops enter a queue of 4 entries and are processed in order. Each runs one
control-port operation that reads the four line macros in C2. In C2 the unit
reads the live state, both threads' R and W bits, both signatures, the
write-back buffer and the transaction state, and decides.

* A W bit of a thread that is not active (a committed drain) makes the
  answer SnpRetry and changes nothing.
* Otherwise every active thread with W on the line, or with R or a
  signature hit for SnpUnique, loses and aborts.
* A line whose losing holder had W is treated as invalid. A valid M line is
  answered with its data, taken from the macros in C3, and an invalid line
  with the write-back buffer's data when it has an entry.
* SnpUnique invalidates the line and clears its R and W bits. SnpShared
  makes E and M lines S.

Answers and data beats leave in snoop order, and the two beats of one snoop
are not separated.

Transaction manager
-------------------

Each thread's manager holds the nesting depth, the aborted and draining
flags, the cause, line and code of the last abort, and a 3-bit abort epoch.
The thread is active while the depth is nonzero. The manager ranks the abort
requests of its sources (snoop unit, load pipes, drain, fill path, store
port) and the interrupt by cause code, the first source winning a tie, and
pulses abort in the cycle a cause arrives. A command accepted in that cycle
is answered with the abort. The epoch increments with each abort. The commit
pulse comes in the cycle the outer COMMIT is accepted, and the release pulse
when no committed store remains. Responses are registered and leave in the
cycle after the command or abort.

Age and fairness
----------------

ewh_age_fair keeps one begin timestamp per thread. It loads ``time_i`` at an
outer BEGIN unless the thread's previous transaction ended by a conflict
abort. The keep flag is cleared by a commit and set or cleared by each abort
according to its cause. The transaction age is {timestamp, core ID, thread}.
A 16-bit consecutive-abort count per thread saturates and is cleared by a
commit.

The refusal tracker has 8 entries keyed by requester core, thread and line.
It is queried by the snoop unit, the load pipes and the drain. A query that
hits its entry may be refused while the entry's elapsed-cycle count is below
the budget. A query without an entry allocates one and may be refused, and a
query that finds no free entry is answered as if its budget were spent.
Queries with the same key in one cycle share an entry. Each entry records
which holder threads refused through it. It is freed when its request is
released, or when every such holder has committed, and never by an abort.

Signatures
----------

Each thread has two filters of 1,024 bits. Each filter is indexed by its own
H3 hash of the line address, built from a constant matrix with a different
seed per filter. A line is a member when its bit is set in both filters. An
insert sets both bits, and a clear at commit or abort empties the filters. A
clear wins over an insert in the same cycle.

An inserted line is held in a register for one cycle and written into the
filters from there, so the hash starts from a flop. While it is held, the
queries compare it with their line, so a line is a member from the cycle
after its insert.

========  =========  ========================================================
Query     User       Answer
========  =========  ========================================================
0         snoop      same cycle
1         drain      same cycle
staged    fill path  next cycle, on the filters and held line of that cycle
========  =========  ========================================================

Fabric engine
-------------

ewh_fabric stages every channel in a two-entry queue, so the ready and valid
signals toward the fabric come from flops. The request channel arbitrates
round-robin among the MSHR file, the write-back buffer and device writes.
The outgoing response channel arbitrates between snoop answers and CompAck.
The outgoing data channel arbitrates among write-back data, snoop data and
device-write data, and a source that has sent beat 0 of a line keeps the
grant until its beat 1 is queued. Incoming WbAck, DeviceAck and Cancel are
taken in every cycle after reset and pass one register stage. Fill beats and
snoops go through their queues to the MSHR file and the snoop unit.

Registers
---------

ewh_apb_regs decodes the register map of the specification with zero wait
states. Write checks (read-only target, unmapped offset, a thread active,
budget range, zero mask) are made in the access phase, and a failing access
raises PSLVERR and changes nothing. A successful write to CONTROL, BUDGET or
WAY_MASK pulses the mode-write signal, which holds off an outer BEGIN in the
same cycle. Commit and abort counters count the commit and abort pulses of
each thread, the latter by cause.

Reset
-----

ewh_rst_sync releases the internal reset on the second rising clock edge
after ``rst_ni`` rises, and asserts it at once when ``rst_ni`` falls. Every
control flop is reset asynchronously. Each unit whose ready faces the core,
APB or the fabric sets a running flop one cycle after the internal reset is
released and holds its readies low until then. The macros are not reset.
