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
     - the two load pipes (ewh_load_pipe, each correcting its word in
       ewh_load_check) and the macro scheduler (ewh_macro_sched), which
       accepts loads and grants the control port and the data macros
   * - ewh_tag_array
     - tag macros, state flops, flash commit, abort and release, victim
       selection with tree-PLRU (ewh_plru)
   * - ewh_data_array
     - the 16 data macros and their 16 check macros
   * - ewh_mshr
     - 16 miss entries with their targets (ewh_mshr_entries), allocation
       and merging (ewh_mshr_alloc), fabric requests (ewh_mshr_request),
       fill buffers (ewh_mshr_fill_buffer), target responses
       (ewh_mshr_respond) and CompAck (ewh_mshr_comp_ack), with the install
       path (ewh_fill)
   * - ewh_store_buffer
     - one per thread, 16 entries of one chunk each, merging, forwarding,
       ownership marks, transactional and committed marks
   * - ewh_drain
     - ownership lookups, store writes and WriteClean copies for both store
       buffers, with the request pick (ewh_drain_pick), the pending copies
       (ewh_drain_copy), the kept lines (ewh_drain_keep), stage C3
       (ewh_drain_late, with the correction and encoding of the data it
       reads and writes in ewh_drain_check) and the device writes
       (ewh_device_write)
   * - ewh_wb_buffer
     - 8 line entries for WriteBack and WriteClean, snoop lookup
   * - ewh_snoop
     - the snoop queue and pipeline, conflict decision and snoop answers
   * - ewh_scrub_queue
     - the scrub queue, 3 data entries and one kept for tag scrubs
   * - ewh_scrub
     - the data scrub, a control-port agent that reads, corrects and writes
       back one row
   * - ewh_tag_scrub
     - the tag scrub, which reads a way's tag from the control copy or a
       load port's copy and writes the corrected codeword to all three
   * - ewh_retire
     - the retire operation, which shares the data scrub's agent and flushes
       and invalidates a way whose error recurs
   * - ewh_retire_table
     - the retired-way table of 8 entries and its per-set view for victim
       selection
   * - ewh_tx_mgr
     - one per thread, nesting, commit point, abort, command responses
   * - ewh_age_fair
     - transaction timestamps and their registered order, consecutive-abort
       counts, refusal tracker
   * - ewh_retry_pred
     - one per thread, the retry run and hint, the average transaction
       length and the back-off hold of the next outer BEGIN
   * - ewh_signature
     - one per thread, two H3-hashed filters of 1,024 bits
   * - ewh_fabric
     - queues and arbitration between the internal agents and the six
       fabric channels
   * - ewh_apb_regs
     - mode registers, status, event counters and error registers

Shared primitives are ewh_fifo, ewh_rr_arb, ewh_rst_sync and ewh_h3_hash.
ewh_line_check decodes and corrects the eight words of a line read for the
fill path and the snoop unit.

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

Each data macro has a check macro of 256 rows by 32 bits (fakeram7_256x32)
beside it. The check macro takes the request, write enable and row of its
data macro, so claims, slots and conflicts are those of the data macros
alone. Its row holds the check bits and poison of the two words of the data
row (``chunk_meta_t``). The scheduler multiplexes an agent's meta
(``line_access_t.meta``) onto ``macro_wmeta`` exactly as it multiplexes the
data, and the read meta (``macro_rmeta``) appears with the read data.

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
cycle. The set of the control update and the sets of the two load read-set
events are each decoded once into a one-hot vector, and the way, valid and
hit terms are folded into one eight-entry vector per port, so the logic of
each line combines one set bit and one way entry per port.

=============  ========================================================
Operation      Effect for thread t
=============  ========================================================
commit         clears every R bit of t
abort          clears every R bit of t, invalidates every line with W of t
               and clears those W bits, including a W bit set in the same
               cycle
release        clears every W bit of t after a committed drain
=============  ========================================================

Each copy has one more register file that holds the 7 check bits of each of
the 8 ways of a set in bits 55:0 of the set's row. It is read with the tags
and written on every tag write under the mask of the written way. The tag is
encoded once, in the cycle of the control update, and all three copies take
the same codeword. A lookup port decodes the tag and check bits of all 8
ways where the register files' outputs appear in C2, with the tag written
in the C1 cycle taken, with its check bits, from the registered update as
for the compare. The C2 stage thus has one error bit per way. The port's
report (``report_o``, in the order load port 0, load port 1, control) is
registered and leaves the array in the cycle after C2. The raw tags still
drive the compare, so the decoders add no logic to the hit path.

The control port holds one pinned way (``pin_q``), which ewh_retire sets
through ``pin_o`` with the set, the way and the corrected tag. In the
control port's C2 the pinned way of the pinned set is compared against the
held tag by a second comparator, parallel to the raw one, and a multiplexer
selected from flops takes that result. The way's error bit is masked, so it
raises no ``tag_error`` and no report. The decoders still take the raw tag
and check bits, so the corrected tags that the retire operation and the tag
scrub read are unchanged. The pin also holds the thread whose W bit is on
the way, and it is cleared when the next state of the way lacks that bit,
after a release, an abort or an invalidation, and by an install into the
way. A W line is never a victim, so a pinned way is never evicted.

Each set has 7 tree-PLRU bits. Load hits and fill installs touch the way
they use. For a fill the tree bits of the set are read at the C1 lookup and
the touches of that cycle are applied in C2. The fill path gives the mask of
candidate ways, and a candidate that holds a W bit of either thread is not
evictable. Invalid evictable ways are preferred, and the tree walk then skips
every subtree without one. With no evictable way the victim is reported
invalid. Beside the victim the array reports, per thread, whether the thread
holds a W bit in a candidate way (``candidate_write_o``), which the fill
path needs for the capacity rule.

Error injection and backdoor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both arrays take the injection register's request (``ecc_inject_t``) and
answer with a done pulse in the cycle they apply it. The data array applies
a request with ``tag`` clear in the first cycle in which any macro is
written. It isolates the lowest written macro with a lowest-set-bit mask of
the write enables and XORs the chosen codeword bits into bits 63:0 of the
write data, the poison bit and the check bits of word 0 of that row. The
tag array applies a request with ``tag`` set to the next tag write and XORs
the chosen bits into the codeword after the encoder, ahead of the write data
of all three copies and of the registered bypass. The decoded bit masks come
from the register fields alone, so only an AND and an XOR sit on the write
data path.

The behavioural models behind ``ewh_sram_1rw`` and ``ewh_regfile_1r1w``
have backdoor functions for the testbench, outside synthesis:
``backdoor_flip``, ``backdoor_stick`` (the bit keeps its value through
every write until ``backdoor_release``) and ``backdoor_read``, each by row
and bit. ``dv/tb/ewh_backdoor.svh`` is included in the testbench top and
maps calls by meaning onto the models: ``backdoor_data_flip``,
``backdoor_data_stick`` and ``backdoor_data_release`` by core, set, way,
word of the line and codeword bit, ``backdoor_line_flip`` and
``backdoor_line_stick`` by core and line address, ``backdoor_tag_flip``,
``backdoor_tag_stick`` and ``backdoor_tag_release`` by core, copy, set, way
and codeword bit, and ``backdoor_data_code`` and ``backdoor_tag_code`` to
read a whole codeword. The tests call them as ``ewh_tb_top.backdoor_*``.

Code proofs
~~~~~~~~~~~

SymbiYosys proves each code at its full width (``formal/secded_data.sby``,
``formal/secded_tag.sby`` and ``formal/secded_tag_reduced.sby``, run by
``make formal``). The payload and two distinct codeword bit positions are
left free, and each proof is unbounded, by k-induction of depth 2. The
encoder's codeword decodes with a zero syndrome, the payload unchanged and
neither flag set. Every single flip is corrected (payload
restored, corrected set, uncorrectable clear), and every double flip is
detected (uncorrectable set, corrected clear). The properties are the same
in the Verilator run (``sim_secded``), which draws random payloads and bit
pairs of all three codes. The unit test ``dv/unit/secded`` checks every
single and double flip of 203 data and 202 tag payloads against a code that
it builds itself, at the full and at the reduced tag width.

The run times below were measured once each with ``formal/run.sh`` on the
8-core build machine while it was shared with other jobs, at a load average
of about 40. The sby time limit is 1,200 s.

===========================  ==========  ============  ==============
Proof                        Codeword    Solver        Wall-clock time
===========================  ==========  ============  ==============
secded_data                  65 + 8      bitwuzla      23 s
secded_tag                   27 + 7      bitwuzla      5 s
secded_tag_reduced           29 + 7      bitwuzla      5 s
===========================  ==========  ============  ==============

Load pipeline
-------------

Each load port has its own pipe. A hit accepted in C0 answers in C4.

=======  ==============================================================
Stage    Work
=======  ==============================================================
C0       accept (loads of an aborted thread are dropped here), claim of
         the data macro for C2
C1       tag-copy read for the set (not for device loads), store-buffer
         forwarding query of both threads, keeping the load's own thread,
         refusal-tracker query
C2       tag compare on the live state, update clash and local conflict
         decision, R bit set for a transactional hit, PLRU touch, macro
         read, refusal take or release
C3       macro output, correction of the load's word, alignment,
         forwarding merge, miss request to the MSHR file (accepted or
         refused in the same cycle)
C4       registered response (data, replay, or a miss response)
=======  ==============================================================

The macro scheduler computes ready at C0 from both ports' addresses. A
precedence flop toggles every cycle, and the port without precedence yields
when both ports would be accepted on one macro with different chunks. A
macro that a waiting agent has reserved, or that was granted last cycle for
an agent's second slot, drops the ready of a load that needs it. Both come
from flops, so ready depends on no agent's request of the same cycle. The
tag scrub and the retire operation drop a port's ready through
``load_block_i`` of ewh_lsu, also from flops of their own, in the cycle
before they take the port's lookup.
A macro claimed at C0 is used at C2, so an accepted load never loses its
data slot.

A load in C2 replays when the control port updates, in the same cycle, the
way it hits or writes its line's tag into its set. A transactional load also
replays when its line equals the line of the control port's operation in its
C2 (the set registered from the C1 lookup and the agent's tag), whether or
not that operation writes the state, and when its line is kept from its
thread (section Kept lines). A load whose lookup reports a tag error
(``tag_error`` of its result) replays as well, and decides no conflict, takes
no refusal and sends no miss. In each case it neither sets R nor returns
data. The tag array also gates the R set and the PLRU touch of a load port
with that port's ``tag_error``. Every transactional load carries its thread's abort epoch, and
a load whose thread aborts, or whose epoch is no longer current, is dropped
at the next stage.

In C3, ewh_load_check selects the load's word (address bit 3) from the
macro's chunk and its poison and check bits from the companion check macro,
decodes it and aligns the corrected word. Only that word is decoded, so the
path from the macro output to the response flops gains one decoder and no
more. The word is used when the load returns data from a hit and its own
store buffer does not supply all its bytes. A used word that is poisoned or
uncorrectable turns a plain load's response into ``LoadError`` with data
zero, and a transactional load's into ``LoadReplay`` with an abort request
of cause error for its own thread. A plain load whose word is uncorrectable
replays instead when C2 found its line clean (S, or E with no W bit), which
a flop carries from C2 to C3, because its scrub drops the line. That request is registered with the C2
decisions of the same cycle, so it reaches the transaction manager in C4,
and it replaces a C2 abort of the same thread because error ranks first.
``ewh_lsu`` merges the two ports' requests with the same rank. A used word
with a nonzero syndrome is reported from a register in C4 on the port's
``ecc_report_o`` (``ReportLoad0`` and ``ReportLoad1`` of ``ecc_reports`` in
ewh_l1d), with the set, way, word of the line, syndrome and line address.

A miss response from the MSHR file is taken in a cycle in which the port's
C3 holds nothing that answers, and is driven in the next cycle. A load in C3
keeps its response slot even when the MSHR file takes it, which keeps the
MSHR acknowledge off the path to the miss-response ready. A miss response
that has waited ``ReserveWait`` cycles holds off one load acceptance on its
port, which frees a slot four cycles later.

The MSHR file marks each miss response with the transactional flag of its
entry (``fill_rsp_tx_o``). A transactional response that the port takes in
its thread's abort cycle is dropped there and never driven, because it would
leave after the abort cycle. A plain response of the same thread is driven as
usual. The drop is registered in a flop of its own, which gates the response
valid output, so the abort pulse adds no logic to the input of the response
valid flop.

Local conflicts
~~~~~~~~~~~~~~~

A load that hits a line with the other thread's W bit replays, whatever
happens to the holder. A draining holder is left alone and no budget is
used. Under requester wins the holder aborts. Under older wins a plain load
is younger than every holder, and a transactional load is older when its
thread's transaction age is the smaller.

=========================================  ====================================
Case under older wins                      Outcome
=========================================  ====================================
requester older                            holder aborts
holder older, tracker allows the refusal   refused, ``refuse_take_o`` asserted
holder older, budget spent, plain load     holder aborts
holder older, budget spent, transactional  requester's own thread aborts
=========================================  ====================================

Aborts carry cause conflict and the line. They leave the pipe from a
register, so the transaction manager sees them in C3. A load that is
refused, or whose own thread aborts, is answered ``LoadReplay`` in C4 unless
the abort has dropped it.

The refusal query is made in C1 for every cacheable load while older wins
is selected and the other thread is active, because the W bit is not known
before the C2 compare. Its key is the local core ID, the load's thread and
its line, and the holder is the other thread. A transactional load gives
its thread's transaction age and a plain one the current ``time_i``. The
tracker answers in C2 from a register. A load that is answered with data
or sent to the MSHR file releases its thread's entry on the line, except
when the other thread holds the line's R bit, to avoid restarting the budget
of a store of the thread that may be refused there.

The C2 decision reads the live state flops of the hit way, as every
decision does, and otherwise only flops: the policy, the holder's draining
flag, the tracker answer and the age order of the two threads that
ewh_age_fair registers (section Age and fairness). The 55-bit age compare
therefore never follows the tag compare in one cycle.

Control port
------------

The snoop unit, the fill path, the store drain and the two scrubs share the
control port and use the data macros through the scheduler. An agent raises
a request (``ctrl_req_t``) in cycle t and is granted in the same cycle. The
data scrub asks for no tag lookup, and the tag scrub for no macro. The tag
scrub, the data scrub and the retire operation share the slot of
``AgentScrub``, and the tag scrub's request is presented when it asks.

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
cycle. Without a reservation the scrub goes first, then the snoop unit, the
fill path and the drain. An agent that has waited ``ReserveWait`` cycles reserves its
first-slot macros, which holds off loads to them and grants to the other
agents until it is served. When several agents have waited, the same order
applies. The reservation is registered at the end of the cycle in which the
wait reaches ``ReserveWait``, with the macros the agent asked for in that
cycle. An agent whose request changes macros while it waits can miss one
more grant, and its new macros are reserved from the next cycle. A
reservation whose agent has withdrawn its request still holds off loads for
that cycle but no other agent's grant. Agents drive zero outside their granted stages and the top level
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

Data scrub
----------

ewh_scrub_queue takes the data reports of load port 0, load port 1, the
drain and the snoop unit (``ReportLoad0``, ``ReportLoad1``, ``ReportDrain``
and ``ReportSnoop``). The drain's report is taken only when it comes from a
WriteClean push, which the drain flags with a flop beside its report
register. Every report leaves its unit from a register two cycles after the
macro read, so a report is never older than that.

Each of the 3 data entries holds the set, way, chunk, the line of the report
and four flags: lost (an uncorrectable word is known), busy (handed to
ewh_scrub or ewh_retire), stale (an install met the entry while it was busy)
and retire (the row's error recurs). A report whose set, way and chunk match an entry is
merged, and an uncorrectable report sets lost on an entry that is not busy.
Of the reports that match no entry, the one of lowest index is written into
the lowest free entry. Reports are compared with each other only through
that one write, so a second new report of the same row in the same cycle is
dropped. The fourth entry is kept for tag scrubs (section Tag scrub).

A fill install (a control update of the fill path with ``tag_write`` set,
which is the only update the queue and ewh_scrub take) drops every entry
of its set and way that is not busy and marks a busy one stale. Reports of
the old line can still arrive two cycles after the install, so the queue
keeps the set and way of the installs of the last two cycles and drops
matching reports as well.

The queue keeps the set, way and chunk of the last 4 entries freed by a pass
that was not a retire (``ScrubHistory``), data entries and the kept entry
alike, with a flag that tells a way whose tag was scrubbed from a row, and
for a way the mask of the lookup ports (``ReportTag0``, ``ReportTag1``,
``ReportTagControl``) whose reports the kept entry took or merged. A tag
report recurs only when its port is in that mask. A tag
scrub that ends with ``lost_o`` is left out, because the retire operation
invalidates that way without a table entry. The
freed entry is registered for one cycle before it joins the history, so it
is compared with the reports of the second cycle after the scrub's write,
the first that cannot come from a read before that write. A new report, or a
report merged into an entry that is not busy, whose row is in the history
sets the entry's retire flag, and the entry is then presented as
``ScrubRetire``. The history shifts by one entry per completion, by two when
a data entry and the kept entry are freed in the same cycle, and is cleared
by reset only.

The queue presents one entry at a time and keeps presenting it until the
scrub is granted, so a reservation is made for the macro that is asked for.
A retire of the kept entry (index 3 of ``op_entry_o``) is presented first.
The next data entry is chosen round-robin among the entries that are not
busy, starting after the last one granted, so a queued row waits behind at
most the two other data entries and one retire of the kept entry. A retire
entry is left out of the choice while ewh_retire's registered room flag
(``room_o``, at least 4 free write-back entries) is low, so a retire that
waits for the write-back buffer holds back no data scrub. A retire that is
presented when the room is lost keeps its turn until it is granted or the
room flag drops.

ewh_scrub is the fourth control-port agent (``AgentScrub``). It has one
operation in flight, from its grant until its C3, and asks again in the
cycle after C3. Its request names the row's macro ({chunk, set[1:0]}) for
both slots and no tag port.

=========  =================================================================
Cycle      Data scrub
=========  =================================================================
t          request, grant; the entry is marked busy. An install of the same
           set and way in this cycle cancels the operation
C1 (t+1)   no array access. An install of the same set and way in this
           cycle cancels the operation
C2 (t+2)   state, R and W bits of the way read from the state flops;
           decision, invalidation of a clean line with a known lost word
           and abort requests of its active R holders, or macro read of
           the row (first slot)
C3 (t+3)   both words decoded; the corrected row, with each uncorrectable
           word poisoned, is written back in the second slot when the
           decision of C2 allows it and a syndrome was nonzero; the outcome
           goes to the queue
=========  =================================================================

The C2 decision takes the way's state through a direct read of the state
flops by set and way (``probe_o`` of ewh_tag_array), with no tag compare and
no use of the tag check. The way is clean in S, or in E with no W bit, kept
in M, or with the W bit of a draining thread, and left with the W bit of a
thread that is not draining.

==========================  ==================  ============================
State in C2                 Lost word known     Otherwise
==========================  ==================  ============================
invalid, or cancelled       done                done
clean                       invalidate, abort   read; in C3 write, or again
                            the active R        when a word is uncorrectable
                            holders, done
kept                        read; in C3 write   read; in C3 write
left                        done                read; in C3 write, or done
                                                when a word is uncorrectable
==========================  ==================  ============================

"Again" sets lost and returns the entry to the queue, whose next pass
invalidates the line. The invalidation is a state update in C2 like any
other agent's (state I, the R bits of the way cleared, no W change), so the
load pipes and the control lookups see it through the usual clash and bypass
paths. Its abort requests (``abort_o``, source ``SourceScrub``) are
registered in C2 with each thread's epoch of that cycle and reach the
managers in C3. A thread that commits or aborts in C2 is no longer active in
C3, or has a new epoch, so its request is dropped. The scrub reads no
``committing`` input.

The write in C3 cannot meet another writer of the row. A fill install writes
its tag and state in its C2 and its data in C3 and claims all four macros of
the set in both slots, so a fill granted in the cycle after the scrub cannot
use the scrub's macro, and a fill granted in the cycle before the scrub
keeps the scrub's first slot off its second. An install that is decided in
the scrub's grant cycle or in its C1 lands before the scrub's C2 and cancels
it, and one decided later writes after the scrub's C3. The same two slots
keep every store write and every load off the row between the read and the
write.

The scrub goes first in the grant and the reservation order, so once it has
waited ``ReserveWait`` cycles its macro is reserved at the end of that cycle
and it is granted at most one cycle later, after the second slot of the
previous grant. A report raised in cycle r is in the queue in r+1, and the
scrub is granted by r+2+``ReserveWait`` and writes in C3, by
r+5+``ReserveWait``. Each of the two other data entries can go first, each
taking up to ``ReserveWait`` + 5 cycles from request to the next request.

Tag scrub
---------

A tag error found by any of the three lookup ports (``ReportTag0``,
``ReportTag1`` and ``ReportTagControl``) is taken into the kept entry of
ewh_scrub_queue as a ``ScrubTag`` operation with the set, the way and the
line of the lookup. Of the reports of one cycle the lowest index is taken.
A report of the way that the entry already holds is merged, and any other
report that meets a full entry is dropped, so it is only counted. An install
(a fill's control update with ``tag_write`` set) drops the entry when it is
not busy, and reports of the installed way from the installs of the last two
cycles are dropped as for data entries.

A tag report whose way is in the history (section Data scrub) is taken as a
``ScrubRetire`` of the way instead. A recurring report of the way that the
entry holds is merged and changes nothing, so a tag scrub that a demoted
retire left there still runs. The kept entry's
retire goes to ewh_retire through the queue's op output, with entry index 3,
and not to ewh_tag_scrub. Its outcome comes back on ``done_i`` with that
index: done frees the entry, again leaves it waiting, and demoted turns it
back into a tag scrub of the way. An install that meets the entry while its
retire is in flight marks it stale, and the pass then frees it whatever its
outcome.

Every consumer of a lookup checks ``tag_error`` in its C2 beside the hit,
as the last term of its decision, so the decoders stay off the compare path
into the state flops.

==========  ==================================================================
Consumer    Lookup with a tag error
==========  ==================================================================
load pipe   replay in C4, as a load that steps aside (see Load pipeline)
drain       the operation is neither live nor in conflict, so it changes no
            state, reads and writes no macro and is retried: an ownership
            lookup is picked again, a store write stays at the head and a
            WriteClean copy leaves its slot waiting
fill path   no install, eviction, abort or capacity decision and no backoff,
            and the fill is retried from its buffer at once
snoop unit  SnpRetry as for a committed W bit, with no state change, no
            tracker take or release, no line data and no write-back lookup
==========  ==================================================================

ewh_tag_scrub runs one operation at a time. It shares the control-port slot
of ``AgentScrub`` with the data scrub and goes first when both ask. Its
requests name the tag port and no macros, so they are granted in the cycle
they are made unless another agent holds a reservation. An operation is a
read pass and a write pass, each a grant of its own with a control-port
lookup of the set, and each ends in C2 with nothing in C3.

=============  ==============================================================
Cycle          Tag scrub
=============  ==============================================================
g              read pass requested and granted; the entry is marked busy
g+1 (C1)       set lookup on the control copy
g+2 (C2)       the way's tag and check bits decoded, the corrected tag, the
               uncorrectable flag and whether the way is valid registered
g+3            write pass requested when the corrected tag is good, or load
               port 0's ready held low when the control copy was
               uncorrectable
g+4            load port 0's lookup taken for the scrub's set
g+5            port 0's C2: its copy of the way decoded and registered; when
               it is uncorrectable too, load port 1 follows in g+6 to g+8
w              write pass granted
w+1 (C1)       set lookup on the control copy, for the way's live state
w+2 (C2)       the corrected tag is written to all three copies as a control
               update with ``tag_write`` set and no state change, when the
               way is valid and no install met the operation
w+3            the entry is freed
=============  ==============================================================

The reads of the scrub report nothing. Each copy is read by its own port,
and the register files' outputs are decoded in C2 by the same decoders as a
lookup's, so the scrub adds a way multiplexer behind each copy's decoders and
no logic to the compare path. A stolen load-port lookup finds that port's
pipe empty in C2, because no load was accepted in the cycle before. The
retire operation reads the load ports' copies through the same steal
inputs and way multiplexers (section Way retirement).

A scrub of a way that is invalid in the read pass ends there, and one whose
way is invalid in the write pass writes nothing. A fill install of the same
set and way at any time from the read grant to the write pass's C1 cancels
the operation, which then writes nothing. The install has written a fresh
codeword to all three copies, and the old tag read by the scrub is never
written back. When all three copies are uncorrectable, the scrub writes
nothing and raises ``lost_o`` for one cycle with the set, way and line of
the operation, which the retire operation takes.

The entry is freed in the cycle after the write. A lookup in C2 in the cycle
of the write has read the old codeword, and its report meets the busy entry
and is merged. A lookup in C1 in the cycle of the write takes the new
codeword from the registered update, as for any tag write. The write is a
tag write of the control port, so a load in C2 on its line replays, but it
is not an install and drops no data scrub.

An uncontended scrub of a report raised in cycle r is granted in r+1 and
writes in r+6 when the control copy is correctable. Each of its two requests
waits only while another agent holds a reservation, and after
``ReserveWait`` cycles the scrub takes the reservation itself, because it
ranks first, and is granted in the next cycle. The write therefore comes by
r+6+2 × ``ReserveWait``, and 3 cycles later for each load-port copy that is
read.

Way retirement
--------------

ewh_retire is the retire operation. It takes the queue's op when its kind is
``ScrubRetire`` and ewh_scrub takes it when it is ``ScrubData``. The queue's
busy output, which also counts a retire of the kept entry in flight, gates
both, so only one of them has an operation in flight, and their outputs are
ORed into ``AgentScrub`` behind the tag scrub, which goes first. ewh_retire
is offered the op only while ewh_tag_scrub has no operation (its
``busy_o``), so that the two do not take the load ports' copies together. A
retire of the kept entry never finds the tag scrub busy, because the entry
holds either a tag scrub or a retire. The retire operation asks for the tag port
and for the four macros of the set in the first slot, and only when the
write-back buffer has at least 4 free entries. The same count is registered
and sent to the queue as ``room_o``. It keeps the drain's push room low from
its request to its C2, so that no WriteClean copy takes the entry its
WriteBack needs. The 4 entries cover its own push, a push the drain decided
before the request and two pushes of the fill path, whose own room check
counts only its own.

=========  =================================================================
Cycle      Retire operation
=========  =================================================================
t-1        the op can start; ``block_q`` is set for the next cycle
t          both load ports' ready low (``load_block_o``); request, grant;
           the entry is marked busy
C1 (t+1)   set lookup on the control tag copy and on both load ports'
           copies (``steal_o``), which report nothing; the table is asked
           for room for the way, and its answer is registered
C2 (t+2)   state, R and W bits of the way from the state flops, and the
           way's tag: the corrected tag of the control copy, else of load
           port 0's copy, else of load port 1's; decision, state update to
           I with every R and W bit cleared, table entry, and the read of
           the line from the four macros when it is written back, or the
           pin of a way kept for a draining thread
C3 (t+3)   the eight words corrected, each uncorrectable word poisoned, and
           the WriteBack pushed on port 0 of the write-back buffer; aborts
           of the holders; the outcome goes to the queue
=========  =================================================================

The op can start when it is offered, ewh_retire has no pass in flight and no
lost way waiting, and the write-back buffer has at least 4 free entries.
``block_q`` is set at the end of every cycle in which the op can start and
is not granted, and drives ``load_block_o`` to both load ports. A request
that waits for its grant therefore keeps both readies low until the grant,
and an op that can no longer start leaves them low for one more cycle. The
request is raised only while ``block_q`` is set, so no load is accepted in
the grant cycle and both load pipes are empty in C1. ewh_l1d ORs the
retire's ``steal_o`` and ``load_block_o`` with those of the tag scrub, and
selects the retire's set in its C1 and its way (``load_way_o``) in its C2
for ewh_tag_array, whose ``scrub_tag_o`` and ``scrub_lost_o`` then carry the
way in each load-port copy. A tag scrub granted after the retire reads no
copy before its own C2, which comes after the retire's C2, and an assertion
in ewh_l1d checks that the two never steal a lookup together.

The C2 decision, in order:

============================================  ===========================
Case                                          Outcome
============================================  ===========================
the way is already in the table               done
pin of a way kept for a draining thread       done, pin (below)
no room in the table                          demoted, RETIRE_FULL
write-back or kept W line, three tags lost    demoted
W bit of a draining or committing thread      again (data entries only)
otherwise                                     retired, done
============================================  ===========================

A pass of the kept entry that finds the W bit of a draining or committing
thread drives ``pin_o`` in its C2 with the thread, the set, the way and the
way's tag, when one of the three copies gives it, and its outcome is done
whatever the table answers. The kept entry is then free for the tag
scrubs of other ways that the drain may need. The release of the thread's
W bits ends the pin, the stuck bit is reported again, and the queue turns
the report into a retire as for any recurrence.

A way whose three tag copies are lost comes from ewh_tag_scrub (``lost_o``)
and is kept in a register of ewh_retire until the agent is free, ahead of
the queue. Its pass asks for neither the tag port nor a macro. In C2 it
invalidates the way when it is valid, sends the holders' aborts with the
line of the operation, and raises ``fatal_o`` for a way in M without the W
bit of a thread that is active and not at its commit point, and for a way
with the W bit of a draining or committing thread. It enters
nothing in the table and returns nothing to the queue. The data scrub is
held off while the way waits, and a second lost way that arrives in that
time is dropped, because the next tag scrub of the way finds it again.

A demoted data entry clears its retire flag and stays queued, so its next
pass is a data scrub of the row, and a demoted kept entry becomes a tag
scrub of its way, which finds the three copies lost again and hands the way
to the lost-way pass above. "Again" leaves the entry queued as it is. The
line is written back when it is in M and no thread that is active and not
at its commit point holds its W bit. The holders are the threads with an R
or W bit on the way that are active and neither draining nor at their
commit point, and each is sent a ``CauseError`` abort with the line address
from the way's tag, or the report's line when the tag is lost in all three
copies. The aborts go out on ``SourceScrub``, ORed with the data scrub's,
because the two never have a pass in flight together.

The WriteBack shares push port 0 with the fill path's eviction. Both push in
their own C3, three cycles after their grants, and only one agent is granted
a cycle, so the two never push in the same cycle. A snoop whose C2 follows
the retire's C2 finds the line in the buffer or in the push of that cycle,
as after an eviction.

A recurring tag report raised in cycle r is in the kept entry in r+1 and
presented there. Its retire asks from r+2 and is granted by
r+3+``ReserveWait``, because the scrub agent ranks first for a reservation,
and invalidates the way in its C2, by r+5+``ReserveWait``.

ewh_retire_table keeps its entries in flops, filled in order and cleared by
reset only. Its room output is low when the table is full, when the way is
already in it, or when the way is the last of its set that is not retired.
Only the retire operation makes entries, so the answer of C1 still holds in
C2.
The per-set mask for victim selection is looked up with the control port's
set in C1 and registered for C2, with an entry made in the C1 cycle added,
so a fill in the C2 after the retire's C2 already leaves the way out. The
tag array takes the mask beside the fill's way mask, removes the retired
ways from the candidates and falls back to all the ways in service when the
mask has none left.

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
and a pending WriteClean copy goes ahead of everything. It has three kinds
of control-port operation.

=================  ==========================================================
Operation          Work
=================  ==========================================================
ownership lookup   tag port only, for the oldest entry neither owned nor
                   requested. A hit in E or M marks the entries of the line
                   owned and, for a transactional entry, sets W on an E
                   line. A transactional entry that finds an M line without
                   its W bit takes a copy slot and marks the entries of the
                   line requested. Otherwise the lookup registers an
                   ownership miss (MissOwn), which goes to the MSHR file in
                   C3 (section Ownership misses).
store write        for the head entry once its line is owned. The line
                   becomes M. A full chunk is written in C2. A partial chunk
                   is read in C2, corrected, merged and written in C3. A
                   line that was lost since the lookup sends the entry back
                   to a lookup. A committed entry that finds its line
                   without its thread's W bit is popped in C2 instead, with
                   no state change and no data write.
copy               claims the four macros of the line in its first slot. In
                   C2 an M line without the thread's W bit is read, becomes
                   E and gets W, and the read data is pushed to the
                   write-back buffer as WriteClean in C3. The entries of the
                   line are marked owned.
=================  ==========================================================

Lookups of one thread can be granted in consecutive cycles. Because marks
reach the store buffer only at the end of C3, the buffer's lookup candidate
skips every entry whose line has a lookup in C1 or C2, or a mark or an
ownership miss in C3, so that no line is looked up twice at once.

A committed entry keeps the W bit of its line until its write, and only the
invalidation of a way whose three tag copies are lost takes that bit away
(Interface, section Uncorrectable errors). Its store is then dropped, because
the store buffer offers no lookup for a committed entry, so sending it back
would leave it at the head for good. The drop is decided from the same hit
and W bit as the write and pops the head as a full-chunk write does, so it
adds no path.

Ownership lookups, copies and plain store writes check the other thread's R,
W and signature. A transactional store write needs no check, because the W
bit already keeps the other thread out. Every operation carries its
thread's abort epoch, and a write of an older epoch or in an abort cycle is
dropped.

The drain encodes every chunk it writes. The two words of a full chunk are
encoded in C2 with poison clear. In C3, ewh_drain_check in ewh_drain_late
decodes the eight words of the line from the four macros of its set[1:0],
which serves both the read-merge-write and the WriteClean push. A read-merge-write takes the
two corrected words of its chunk, merges the store's bytes and encodes both
words again. A word whose 8 bytes the store covers is written unpoisoned,
and any other keeps its poison, an uncorrectable word counting as poisoned.
The push carries the eight corrected words and their poison, an
uncorrectable word again counting as poisoned. Only one operation is in C3
in a cycle, so the drain raises at most one report a cycle, for the lowest
word of the chunk or line with a nonzero syndrome. It leaves from a register
in the next cycle on ``ecc_report_o`` (``ReportDrain``). Each operation
carries into C3 the R and W bits of its line from C2, with the W bit that it
sets there itself. An uncorrectable word that C3 uses raises an abort of
cause error for each of those threads that is active in C3, with its current
epoch. The request is registered with the C2 decisions of the same cycle,
replaces a C2 abort of the same thread and leaves in C4. The C3 path of a
read-merge-write now runs from the macro output through a decoder, the
merge and an encoder to the macro's write data, and has not been timed.

Device stores leave the head of a buffer through ewh_device_write, one at
a time, as a WriteDevice with ID 24 plus the thread and one data beat, and
pop at DeviceAck. When both heads are device stores that are not waiting for
a DeviceAck, the thread that did not send last goes first.

WriteClean copies
~~~~~~~~~~~~~~~~~

There are 7 copy slots, one for each write-back entry that the drain may
fill. A slot holds the thread, the store-buffer index, the chunk and the
epoch of the lookup that found the dirty line, and it serves that one entry
of that one transaction. Because its entries are marked requested, the
thread's next lookup goes on to the next entry while the copy waits, so the
copies of one transaction overlap with each other and with its lookups and
misses. A second lookup of the same line by the same thread, after a
requested entry has been asked again, finds a live slot and takes no other.
A slot that has ended is not found, and the lookup takes a new one.

Waiting slots are requested round-robin when the write-back buffer reports
room and no copy is in C1, which allows one copy every other cycle. A thread's
copy therefore never waits behind a stream of the other thread's copies in
lower slots. A copy in C2 that finds no room leaves its slot waiting. A copy
that finds the line in E or already with the thread's W bit marks the
entries owned without a push, and one that finds the line in S or absent
sends them back to a lookup. A slot is freed when its copy is decided.

A slot ends without any effect once its entry no longer needs the copy. The
store buffer reports every entry that is valid, transactional, uncommitted
and not owned (``tx_waiting_o``), and a slot ends when its entry leaves that
set. This covers an entry that is marked owned through another path, such as
a lookup that finds the W bit brought by a ReadUnique fill after a snoop took
the line to S, an entry that leaves the buffer and an entry whose
transaction commits. A slot also ends in the abort cycle of its thread and
once its epoch is no longer current. An ended slot is neither requested nor
found by a lookup, and it is freed at the end of the cycle. A copy that was
granted before its slot ended does nothing in C2: it changes no state, sets
no W bit, pushes nothing, marks no entry and decides no conflict. Every end
condition but the abort comes from registers, so the slots add no logic to
the path through the abort ranking.

The committed flag is set at the end of the commit cycle, so a slot sees the
commit one cycle late. This is never visible, because an outer COMMIT needs
every transactional entry owned, and the slots of the committing
transaction have all ended by the commit point. For the same reason an outer
COMMIT waits for each live copy of its transaction, but not for a copy whose
entry was given ownership another way.

The data is read in the same C2 that makes the line E with W, so no store
can reach the line between the read and the state change. The push follows
in C3, in the only cycle in which a snoop could meet the line between the
two, and the write-back buffer answers such a snoop from the push. The push
is made even when the thread aborts in C3, because the abort invalidates
the line.

Drain conflicts
~~~~~~~~~~~~~~~

A checked operation that meets the other thread's R, W or signature bit is
retried later and changes nothing. A draining holder is never aborted and
uses no budget. Under requester wins the holder aborts. Under older wins the
outcome is that of the load pipes (section Local conflicts), with a retried
operation in place of the replay. A plain lookup or store write is younger
than every holder. A transactional lookup or copy compares ages through the
registered age order of ewh_age_fair. The refusal query is made in C1 with
the thread, line and other thread as holder, and the answer is read in C2,
where the take strobe is driven without a register. The abort requests are
registered in C2 with the epoch of the aborted transaction and leave in C3.
A holder at its commit point in C2 counts as committed, like a draining one.
A holder in its abort cycle still has its R and W bits on the line until the
flash clear at the end of that cycle. An operation that meets it then is
retried without a decision, with no abort request, refusal or kept line.
Such an operation is typically the head write of the entry whose ownership
lookup aborted the holder one cycle earlier. The two are in flight together
when the fill's ownership grant arrives in the cycle that the lookup is
granted the control port, and a decision on the write would repeat the abort
of the same transaction.
Plain operations carry no epoch check, so an abort of their thread never
drops them.
An operation that is performed (an owned mark, an accepted ownership miss, a
store write or a decided copy) releases its thread's tracker entry on the
line in C3, so the drain sends at most one release a cycle. The release is
held back while C2 holds a checked operation of the same thread and line,
because the tracker would drop a refusal taken there in the same cycle. That
operation releases the entry once it is performed.

Ownership misses
~~~~~~~~~~~~~~~~

An ownership lookup that misses in C2 is registered with the operation and
presented to the MSHR file in C3, from flops. The file takes or refuses it
in the same cycle, and an accepted miss marks the entries of the line
requested at the end of C3 and releases the tracker entry. The register
keeps the tag compare and the conflict decision of C2 off the MSHR
allocation, and keeps the allocation's acceptance off the paths from the
tag compare to the drain's release and the tracker.

==========  ==============================================================
Cycle       Ownership lookup that misses
==========  ==============================================================
t           control-port grant
C1 (t+1)    set lookup, refusal query
C2 (t+2)    tag compare and conflict decision on the live state, miss
            registered
C3 (t+3)    MissOwn presented to the MSHR file and taken or refused, mark
            of the entries requested, tracker release
t+4         new entry requests, request register loaded
t+5         ReadUnique on ``fab_req_o`` at the earliest
==========  ==============================================================

The extra cycle opens these cases, each handled as follows:

* The line changes state in C3. Only the control-port operation in C2 of
  that cycle can change it. A fill install of the line comes from an MSHR
  entry of the line, which is no longer open, so the miss is refused and the
  next lookup finds the line owned. After a snoop that invalidates the line
  or takes it to S, the ReadUnique is still the right request, and its fill
  installs in a new way if the line is gone. Ownership is kept per line, so
  the other thread's lookup of the line in that C2 misses as well, and its
  miss joins the new entry, or is refused, one cycle later.
* The other thread sets R on the line in C3. A load in C2 compares its line
  with the control port's C2 operation only, so it can set R while the miss
  waits in C3. The conflict is not checked again in C3. A transactional
  ReadUnique install checks the other thread's R, W and signature, and a
  plain store write is checked when it is written.
* The thread aborts in C3. A transactional miss is dropped in C3 when its
  thread's abort lands there or its epoch is no longer current, so no
  ownership request of the aborted transaction reaches the MSHR file and no
  entry of it is marked. An abort decided in the lookup's C2 therefore
  allocates nothing. An abort decided in C3 lands after the allocation, and
  the entry is dead from the epoch step, so its fill lands as an ordinary
  line. A plain miss is never dropped by an abort.
* A load miss of the same line is presented in the same cycle. The file
  takes the misses of one cycle in the order port 0, port 1, store buffers
  and refuses a second miss to one line, so the ownership miss is refused
  and asked again. The next lookup joins the load's entry only when that
  entry is ReadUnique, and waits for the entry to end otherwise.
* The MSHR file is full, or the line's entry has no free target. The miss
  is refused, the entries of the line stay neither owned nor requested, and
  the store buffer asks again with a new lookup.

MSHR file and fill path
-----------------------

Each entry records the line, the request kind (shared, unique or device),
the timestamp of its age, the transactional flag, the thread, the epoch, a
dead flag and up to 8 targets (load ID, offset and size, or an ownership
request). A new entry takes the lowest free index. When two misses of one
cycle are to the same line, the later one is refused, so at most one miss
writes the targets of an entry in a cycle. An entry's request is chosen
round-robin and waits while the write-back buffer holds, or is taking in
that cycle, an entry of its line. The request register is loaded whenever
it is free, and only its valid bit depends on that choice.

A transactional entry is live while its epoch equals its thread's epoch
and its dead flag is clear. Because the epoch steps in the cycle after an
abort, no entry or target flop depends on the abort pulse. The dead flag is
set from the epoch compare, one flop per entry, and keeps the entry dead
after the 3-bit epoch wraps. The allocation does not look at the abort
pulse either. A transactional miss in its abort cycle is taken and is dead
from the next cycle. The store drain drops its own transactional ownership
miss in that cycle before it reaches the file (section Ownership misses). Only the fill path reads the abort of the current
cycle, for the R and W bits of an install. A transactional entry also dies
when its thread is no longer active, which covers a commit followed by a new
transaction in the same epoch. A Cancel of a live entry is registered with
the entry's epoch and raises its conflict in the next cycle. A request carries the
transactional flag of its entry's allocation, also after the transaction has
aborted.

Fill beats are gathered in 4 fill buffers, and a slot is taken by the first
beat of a fill. Complete fills are installed one at a time by ewh_fill, which
holds one control-port operation with the four line macros in both slots.
The fill buffer to install next, and the one whose targets are answered
next, are chosen round-robin, and CompAcks leave round-robin among the
entries. None of these choices looks at the thread.

==========  ==============================================================
Cycle       Work
==========  ==============================================================
request     waits until the write-back buffer can take a dirty victim
C1          tag lookup of the fill's set, staged signature query of the line
C2          hit way or victim, conflict check of a transactional ReadUnique
            install, state update, dirty victim read, signature insert in
            spill mode
C3          fill write, WriteBack push of a dirty victim, aborts raised
C4          error report of the victim read
==========  ==============================================================

Each fill buffer keeps the poison bits of its beats beside the data. The
fill write encodes all eight words of the line in C3, from the buffer's flops,
and writes each word's poison and check bits into the check macros with it.
The dirty victim read in C2 returns in C3, where ewh_line_check decodes the
eight words in parallel. The corrected data and the poison bits (the stored
poison, or an uncorrectable word) go straight into the WriteBack push. The
lowest word with a nonzero syndrome is reported from a register in C4 with
the victim's set, way and line. A clean victim is not read, so it is not
checked. An uncorrectable word of the victim aborts, with cause error and
the victim's line, each active thread whose R bit the victim had in C2. The
request leaves the fill path's abort register in C4, which holds no C2
decision then because one operation is in flight from grant to fill write.
In the MSHR file's merge it ranks behind a response register's error abort
and ahead of a Cancel.

The decoders sit between the macro outputs and the write-back buffer's entry
flops. The same path also reaches the snoop unit's data register when a snoop
of the victim line meets the push in that cycle, so it is one of the longer
paths of C3.

A response register takes the poison bit of the word that its target reads.
A target that reads a poisoned word gets no data. A plain target is answered
``LoadError``, and a transactional one ``LoadReplay``. The register keeps the
entry's line and epoch beside the response. In the cycle that a load port
takes a transactional replay, the thread's abort with cause error and that
line is registered, so the abort cycle is the cycle in which the port drives
the replay. The abort ranks ahead of a Cancel and of the fill path's aborts
of the same thread in the same cycle. A replay that is never taken, because
its thread aborts first for another cause, raises no abort.

The installed line takes the granted state, R for live transactional load
targets and W for a live transactional ownership target. Targets are then
answered, up to two a cycle on the two load response ports, and CompAck is
sent. The targets of an entry that is no longer live are cleared without a
response. A target taken into a response register in its transaction's abort
cycle is dropped there in the next cycle, because the register keeps the
entry's epoch. A response still held in the abort cycle is presented to its
port, which drops it if it takes it then (section Load pipeline). The abort
pulse stays out of the choice of ports, so no target flop depends on it. Both
ports read the targets of the chosen entry through one shared read.

A live transactional ReadUnique install checks the other thread for an R or
W bit on a hit way and for a signature hit, whether the line hits or goes to
a new way. A thread at its commit point counts as committed, and only its W
bit meets the install. Where the other thread is draining or committing, or
is older under older-wins, the requester aborts and the line is installed
without W. Otherwise the other thread aborts, and the install is not made.
It is retried at once, with no backoff, and meets the line after the abort
has cleared the holder's bits. Both aborts have cause conflict and are
registered in C2 with the current epoch of the aborted thread.

When the tag array reports no evictable way, a live transactional fill aborts
its own thread with cause capacity and a dead one is dropped. A plain fill
aborts, with cause capacity, the active threads that ``candidate_write_o``
names and leaves a draining thread alone. The fill is then retried after
``ReserveWait`` cycles, by which time the aborted threads' W lines are
invalid.

Behind the tag read, C2 holds one wide compare (the tag compare), which runs
beside the PLRU pick on the live state row. Three things are kept off that
path:

* The age order of the two threads comes registered from ewh_age_fair. A
  thread's age changes only at its outer BEGIN, and it holds no R, W or
  signature bit in the cycle after.
* The signature query is made in C1. Its answer in C2 comes from a register
  of the filter bits and a compare of two flops (the held insert line and
  the query line), so it counts the inserts and clears of the C1 cycle.
* The signature insert of an evicted line is hashed in the cycle after C2
  (section Signatures), because the line comes from the victim choice.

Write-back buffer
-----------------

The 8 entries hold a whole line each. Port 0 takes WriteBack pushes from the
fill path and port 1 WriteClean pushes from the drain, and the drain is
refused the last free entry. The drain decides on a push in C2 and makes it
in C3, so it reads ``push_room_o``, which is high while at least two entries
stay free after the pushes of the same cycle, and the push that follows
always finds port 1 ready. Entries are sent one at a time, request and two
beats, round-robin among those with no older unacknowledged entry of the
same line, so the copies of different lines leave back to back and two
write-backs of one line never overlap. WbAck frees an entry. A snoop lookup in C2 is answered from the
youngest entry of the line that is not stale, including one pushed in that
cycle, and older entries of the line are marked stale. When the snoop unit
answers from a valid cache line it raises ``wb_cached_o``, and every entry of
the line is marked stale. A stale entry never supplies data, but every entry
is still sent.

Each entry keeps the eight poison bits of its line beside the data, pushed
already corrected by the fill path or the drain. The beats of an entry and a
snoop lookup carry them unchanged.

Snoop pipeline
--------------

Snoops enter a queue of 4 entries, each holding the op, ID, line, requester
age and transactional flag, and are processed in order. Each runs one
control-port operation that reads the four line macros in C2. The age
compares and the refusal tracker lookup sit in C1, so the C2 decision only
combines registered results with the tag compare. The decision's aborts and
tracker take are registered and act in C3.

=========  ===================================================================
Cycle      Work
=========  ===================================================================
t          control-port request of the oldest entry not yet issued, granted
           in the same cycle
C1 (t+1)   set lookup on the control tag copy. For each thread, active and
           its transaction age older than the requester age (``age_older``
           on the 55-bit age), under older wins only. Tracker query when
           either thread is such a candidate. Signature query and MSHR
           probe of the line. Candidates and the threads whose own
           transactional miss of the line is in the MSHR file registered
           into C2
C2 (t+2)   tag compare, live state and R and W bits of the hit way, both
           signature answers, write-back lookup, live transaction state and
           committing flags, tracker answer for the C1 query, decision, state
           update, first read of the four line macros. Aborts, take and
           release registered
C3 (t+3)   aborts of the losing threads, tracker take or release, line data
           from the macros
=========  ===================================================================

The decision in C2 is made in this order.

* A W bit of a thread that is not active (a committed drain), or of a
  thread whose outer COMMIT takes effect in C2 (``committing_o`` of its
  manager), makes the answer SnpRetry. Nothing changes and the tracker is
  not touched. A committing thread is never met, so its R bits and
  signature hits count for nothing. A committing thread that the previous
  snoop's registered abort reaches in this cycle does not commit, and is
  decided as an active thread.
* A thread defends when it is active, the snoop meets it (W on the line, or
  R or a signature hit for SnpUnique) and it was a candidate in C1. When a
  thread defends and the tracker allows the refusal, the answer is SnpRetry
  and the take names the defending threads. When a thread defends without
  that and the snoop is transactional, the answer is SnpRefuse. A
  transactional snoop is also answered SnpRefuse, with no take, when a
  defending thread's own transactional miss of the line was in the MSHR
  file in C1, because the home node serves that miss only after the
  snoop's request ends. In every case nothing changes and no thread aborts.
* Otherwise every active thread that the snoop meets loses and aborts,
  which covers requester wins and a non-transactional requester whose
  budget is spent.
* A line whose losing holder had W is treated as invalid. A valid M line is
  answered with its data, taken from the macros in C3, and an invalid line
  with the write-back buffer's data when it has an entry.
* The M line's words are corrected in C3 by ewh_line_check before the data
  register, and a word that was poisoned or is uncorrectable is sent with its
  poison bit set. The lowest word with a nonzero syndrome is reported from a
  register in C4. An S or E line sends no data and is not checked. An
  uncorrectable word aborts, with cause error, each thread active in C3 whose
  R or W bit was on the line in C2 and that did not lose there. The request
  is registered in C3 beside the next snoop's C2 aborts, replaces that
  snoop's abort of the same thread and leaves in C4.
* SnpUnique invalidates the line and clears its R and W bits. SnpShared
  makes E and M lines S.

Every answer other than SnpRetry releases the requester's tracker entry from
a register in C3. Answers and data beats leave in snoop order, and the two
beats of one snoop are not separated.

The abort of a losing thread is registered in C2 with the thread's epoch and
taken by the transaction manager in C3 only while the thread is active in
that epoch, so a thread that another cause aborted in C2 never sees it. The abort therefore reaches the
transaction manager, the MSHR file, the tracker, the drain, the load pipes and
the flash clear one cycle after the decision. In C3 the losing thread is
still active. Its C3 is its abort cycle, which drops every operation of the
thread in flight, and whatever the thread completed in C2 (an R or W bit, a
fill install, a signature entry, a drained store) is state that the flash
clear of C3 removes. A load response sent in C2 read the line before the
snoop changed it. The outer COMMIT is ordered against the decision by
registered signals only. A COMMIT that takes effect in C2 counts as
committed, and one that takes effect in C3 meets the abort and is answered
``TxAborted``. Neither side waits for the other's late logic.

A thread's age register changes only at an outer BEGIN, and the new age is
seen from the next cycle, together with the active state. A thread that
begins in the C1 cycle is therefore no candidate in C1. It is active in C2
but can hold no R, W or signature bit there. Its first load sets R in its
own C2, three cycles after the BEGIN at the earliest, its store buffer was
empty and its signature was cleared when its last transaction ended. Such a
thread cannot meet the snoop and needs no age compare. A thread that is
active in both C1 and C2 runs the same transaction in both, with the age
compared in C1. The snoop unit asserts both facts.

Transaction manager
-------------------

Each thread's manager holds the nesting depth, the aborted and draining
flags, the cause, line and code of the last abort, and a 3-bit abort epoch.
The thread is active while the depth is nonzero. An accepted command is
registered and acts in the next cycle, so the commit pulse comes in the
cycle after the outer COMMIT is accepted, and the release pulse when no
committed store remains. Responses are registered and leave in the cycle
after the command or abort.

Every abort source drives its request from a flop, in the cycle after its
decision, with the cause, the line, the epoch of the aborted transaction and
the winner flag. The manager registers the interrupt input and the causes of
ABORT and of the eighth BEGIN in the same way. The abort pulse is the OR of
the requests of an active thread whose epoch equals the thread's, so it
comes from flops through one 3-bit compare, and the flash clear, the
store-buffer discard, the kills in the pipes and the MSHR dead marks all
follow it. The requests are ranked in parallel with the pulse, cause error
first and then by cause code, the first source winning a tie. An error
abort keeps its line address, like conflict, capacity and disallowed
access. ``abort_winner_tx_o`` follows the winner
flag of the reported conflict. A command accepted in the abort cycle, or
acting in it, is answered with the abort. After an ABORT or eighth BEGIN has
acted the command ready stays low for one cycle, so the abort cycle answers
that command. The epoch increments with each abort.

``committing_o`` is high in the commit point itself: the registered command
is an outer COMMIT of an active thread and no registered cause of its
transaction arrives. The snoop unit, the load pipes, the drain and the fill
path treat such a thread as committed.

The decision and abort cycles of each source can be found on these signals
(instance paths below ``ewh_l1d``).

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Signal
     - Cycle
   * - ``u_snoop.abort_o[t].valid``
     - snoop decision + 1 (the snoop's C3), or the snoop's C4 for cause
       error
   * - ``u_lsu.g_port[p].u_load_pipe.abort_o[t].valid``
     - load decision + 1 (the load's C3), or the load's C4 for cause error,
       ``u_lsu.abort_o`` merges both ports
   * - ``u_drain.abort_o[t].valid``
     - drain decision + 1 (the operation's C3), or the operation's C4 for
       cause error
   * - ``u_mshr.u_fill.abort_o[t].valid``
     - fill decision + 1 (the install's C3), or the install's C4 for cause
       error
   * - ``u_mshr.abort_o[t].valid``
     - Cancel acceptance + 1, the fill's request, or for cause error the
       take of a replay by a load port + 1
   * - ``u_scrub.abort_o[t].valid``
     - the scrub's state read + 1 (its C3)
   * - ``g_thread[t].u_store_buffer.abort_o.valid``
     - device-store acceptance + 1
   * - ``g_thread[t].u_tx_mgr.interrupt_q``
     - interrupt cycle + 1
   * - ``g_thread[t].u_tx_mgr.command_abort_q``
     - effect cycle of the ABORT or eighth BEGIN + 1
   * - ``g_thread[t].u_tx_mgr.abort_o``
     - the abort cycle, response on ``tx_rsp_o`` one cycle later
   * - ``g_thread[t].u_tx_mgr.committing_o``
     - the commit point

A source request that is valid while its thread is active, with the
thread's current epoch (``g_thread[t].u_tx_mgr.state_o.epoch``), marks the
abort cycle.

Kept lines
~~~~~~~~~~

Each unit whose operation aborts a holder and is then retried keeps the line
for that operation in a register of its own, one per aborted thread. The
register is loaded in the decision cycle together with the abort request,
so it is valid from the abort cycle on. Every kept line is collected in
``reserve`` of ewh_l1d (``reserve_t``, indexed by source and aborted
thread) and goes to both load pipes and the drain.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Source
     - Register and key
     - Cleared by
   * - fill path
     - ``u_mshr.u_fill.win_q[t]``, MSHR entry and line
     - the C2 of the same entry that installs the line or drops the fill
   * - store drain
     - ``u_drain.win_q[t]``, store-buffer index and line
     - the pop of that entry from the winner's store buffer with its data
       write (C2 for a full chunk, C3 for a merge) or, for a committed
       store whose line has lost its tag, without one, a decision of an older
       entry of the same buffer that aborts thread t again, or the abort
       pulse or an epoch change of the winner's transaction for a
       transactional operation
   * - load port p
     - ``u_lsu.g_port[p].u_load_pipe.win_q[t]``, thread, load ID and line
     - the C3 of a load with the same thread, ID and line on either port
       that answers with data or whose miss is acknowledged, the abort
       pulse or the aborted state of the winning thread, or for a
       transactional winner an epoch change or the end of its transaction

A load pipe in C2 replays a transactional load whose line matches a kept
line of its own thread, and the drain retries a transactional lookup, copy
or write of such a line without a state change, a request or a mark. Both
compare registered lines only, in parallel with the tag compare, so the
result joins the decision as one more term and adds no path from the
control port's tag compare.

A unit that already keeps a line from a thread does not decide a second
abort of that thread for another operation. The fill's C2 defers without a
conflict request, the drain's operation is retried without one, and the
load replays. The fill install picker is round-robin and the store buffer
offers its oldest lookup again, so the first operation returns and releases
its line. A load port relies on the core sending its replayed load again,
or on the abort of the winning thread. The retry of the operation that
keeps a line ignores the other thread's
signature hit on that line, and each of the three units asserts that an
operation never decides a second abort of the thread it keeps a line from
(``c2_win`` of the load pipe, ``win`` of the drain, ``c2_keep`` of the
fill).

The drain keeps its line until the entry's store is written, not until its
ownership lookup. After an ownership mark or a request to the home node the
aborted thread could read the line again, and the write or the ReadUnique
install would then abort it a second time. The store buffer writes its
entries in order, so the kept entry also waits for every older entry of its
buffer. An older entry whose operation meets the aborted thread on another
line is therefore decided. It aborts the thread and loads the register with
its own line, which releases the younger one. Were it retried instead, it
would wait for the thread to give up its line while the thread waited for
the kept line, which only a write behind the older entry releases. The age
test compares the two store-buffer indices relative to the buffer's head,
all three registered, so it joins the decision beside the tag compare. A
fill ignores a signature hit of a thread on a line that the drain keeps from
that thread, from the same registered compare, so the ReadUnique install of
the drain's ownership miss does not abort the thread again.

The load-pipe part of the COMMIT condition is registered so that the command
ready does not wait for the load acceptance of the same cycle, which depends
on the macro scheduler and the drain. A load of the thread presented at a
port stands in for its acceptance, so the condition stays conservative. The
COMMIT is accepted one cycle later than with the live signal.

Age and fairness
----------------

ewh_age_fair keeps one begin timestamp per thread. It loads ``time_i`` at an
outer BEGIN unless the thread's previous transaction ended by a conflict
abort. The keep flag is cleared by a commit and set or cleared by each abort
according to its cause. The transaction age is {timestamp, core ID, thread}.
A 16-bit consecutive-abort count per thread saturates and is cleared by a
commit. An ACK with the abandon flag clears the keep flag, so the thread's
next outer BEGIN takes a fresh timestamp.

The order of the two transaction ages (``thread0_older_o``, thread 0 older)
is a flop loaded every cycle from ``age_older`` and set by reset. The load
pipes, the drain and the fill path read it in their C2 decisions, so the
55-bit compare never follows a tag compare in one cycle. A transaction age
changes only at an outer BEGIN, and no access of that transaction reaches a
C2 decision within two cycles of it, so the order is current wherever it is
read. Two ages never compare equal, because the thread is part of the age,
so the one bit gives both directions.

The refusal tracker has 8 entries keyed by requester core, thread and line,
each with a holder mask and an elapsed-cycle count that starts at 1 in the
cycle after the entry is taken and saturates. It has four ports (snoop unit,
load pipe 0, load pipe 1, drain). A user that may refuse in cycle k+1
queries in cycle k with the requester age, the line and the holder thread.
The snoop unit takes in k+2 from a register.

=========  ===================================================================
Cycle      Work
=========  ===================================================================
k          key compares against the entries, against the other ports and
           against the keys reserved in cycle k-1. Budget check of a hit
           entry for cycle k+1. Reservation of a free entry for each new key.
           Results registered
k+1        allowed answer from the registered results and the live entry
           valid bits. Take of the refusing port, which records its holder
           and allocates the reserved entry when the key has none
=========  ===================================================================

A query that hits an entry is allowed while the entry's count in k+1 is
below the budget and the entry is still valid. A new key takes a reserved
entry. Entries that are neither valid nor reserved in k-1 are ranked, and
the new keys of a cycle take them in port order, so an allowed new key
always finds its entry free in k+1. Ports that ask for one key in one cycle
share its reservation. A key that finds its reservation of k-1 keeps it,
whether or not it was taken in k, so consecutive queries of a new key
neither waste an entry nor split across two. A port without a reservation
or a valid entry is answered as if the budget were spent. This is
conservative in two cases: an entry freed in cycle k leaves its key
without an answer in k+1, and a reservation that was not taken keeps its
entry from the ranking in the cycle after.

The snoop port's candidate entry (the hit entry, else the reservation) is
registered in k+1 with its key and stays reserved in k+2. A query in k+1 of
that key inherits it when it was a reservation. A take in k+2 allocates a
reservation with a count of 2, because the decision was a cycle earlier, and
joins an entry that is still valid. A take whose hit entry was freed in k+1
is dropped, so a refusal decided in the cycle of the entry's release or of
its holders' commit is not recorded.

The load pipes and the drain record the query's holder at a take, and flag
a take of a transactional access (``refuse_tx_i``). The snoop unit instead
names the threads that refused in C2 beside its take
(``snoop_refused_by_i``), because either or both threads can refuse one
snoop and only the tag compare in C2 tells which. An entry is freed by a
release with its key (any cycle), or when every recorded holder has
committed. A take and a commit of its holder in one cycle leave no holder,
so no entry is kept.

An entry also keeps a flag that is set when it is taken by a transactional
local access and cleared by any other take, including every snoop take. A
flagged entry is freed in the cycle after the abort of its requester thread.
The abort is registered to keep it off the entry update, which is safe
because the thread's next transaction cannot reach a decision in that
cycle. A holder's abort frees no entry.

The refusal bound is proved with SymbiYosys
(``formal/age_fair_refusal.sby``, run by ``make formal``) for one requester
and line and one budget between ``BudgetMin`` and ``BudgetMax``, all left
free to the solver. The followed requester is never refused once budget
cycles have passed since its first refusal, with a snoop's refusal counted
at its decision. Its first refusal always finds a free entry. It holds
exactly one entry while it is followed, and that entry is freed only at its
final answer, at the commits of its holders or at the abort of a local
transactional requester, never at a holder's abort. The proof is unbounded,
by k-induction of depth 2 with bitwuzla started afresh for each check. It is
made on a tracker of 4 entries, one per port, so that all four ports can
still take new entries in one cycle. The Verilator run of the same
properties (``sim_age_fair``) keeps the 8 entries of the shipped size.

The run times below were measured on the 8-core build machine while it was
shared with other jobs, three times for the tracker of 4 entries. No run was
made on a quiet machine. The sby time limit is 1,200 s.

=======  =============================  ==================  ============
Entries  Solver                         Wall-clock time     Load average
=======  =============================  ==================  ============
8        bitwuzla, incremental          time-out, 1,200 s   0.5 to 25
8        bitwuzla, afresh for each      366 s               29
         check
4        bitwuzla, afresh for each      83 s to 148 s       28 to 35
         check
=======  =============================  ==================  ============

Retry predictor
---------------

Each thread has an ewh_retry_pred beside the age unit. It watches the
thread's transaction manager (``begin_o``, ``commit_o``, ``abort_o`` with its
cause and ``abort_winner_tx_o``, ``ack_abandon_o``) and drives three inputs
of it: ``begin_hold_i``, which keeps the command ready low for an outer
BEGIN only, and the run and hint that the manager copies into every
response. The manager's aborted state still answers every command at once,
so only a BEGIN after the ACK can be held.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Register
     - Bits
     - Use
   * - ``run_q``
     - 8
     - conflict aborts lost to a transactional winner since the run last
       ended, saturating
   * - ``length_q``
     - 11
     - cycles since the outer BEGIN, saturating at 1,024
   * - ``unit_q``
     - 11
     - average committed length, 16 to 1,024, 64 after reset
   * - ``lfsr_q``, ``seeded_q``
     - 16, 1
     - the generator and the flag that loads its seed
   * - ``units_left_q``
     - 6
     - whole units of the hold still to wait
   * - ``unit_left_q``
     - 11
     - cycles left of the current unit
   * - ``cap_left_q``
     - 16
     - cycles left under the hold cap
   * - ``held_cycle_q``
     - 1
     - the previous cycle was a held cycle, for the BEGIN count

The run and the hint come from flops, and the run changes at the edge that
ends the abort cycle. The manager's response leaves in the next cycle, so
it carries the run that counts its own abort with no extra path.

The unit update is one subtract, an arithmetic shift by 3 and one add, all
on 12 bits, in the commit-point cycle. Because the shift floors, the unit
settles up to 7 cycles below a constant length from below and reaches it
exactly from above. The convex step keeps the unit between the clamped
length and its old value, so it never leaves 16 to 1,024.

The LFSR resets to a constant and loads its seed, which contains
``core_id_i``, in the first cycle after reset. This keeps a constant value
on the asynchronous reset of every flop. It steps in every later cycle, so
the draw depends on when the abort happens as well as on how many draws came
before.

No multiplier forms the hold. A draw loads the number of units, the current
unit and the cap into the three down-counters, and the hold is on while
both the units and the cap are nonzero. Each held cycle decrements the cap
and the current unit, and the last cycle of a unit decrements the units and
reloads the unit. The hold therefore lasts min(r · u, C) cycles. An
interrupt, a predictor mode of 0 or an abandoning ACK clears the units and
the cap. ``begin_hold_o`` is the hold masked by the mode and by
``interrupt_i`` of the same cycle, so an interrupt lets the BEGIN through in
the cycle it is raised.

The reset values of the back-off limit (K of 4) and of the cap (512 cycles)
keep a hold near the length of one competing transaction, because a thread
that has lost often already carries the oldest timestamp and will win once
it begins again. A hold that grows with the run instead lets the thread that
has just committed run unopposed while every loser waits, and the same
thread keeps winning. With the unit of the every-counter workload, about 200
cycles, most draws after the second abort of a run reach the cap. A smaller
K lets more draws fall short of the winner's transaction, which adds
conflict aborts at a budget of 16.

Held cycles and held BEGINs are single-cycle pulses to ewh_apb_regs, which
counts them beside the commit and abort counters. The module's assertions
check the hold against a product formed in simulation only: a hold never
lasts longer than its draw, a draw never exceeds the bound of its run, an
uninterrupted hold lasts exactly its draw, and no hold overlaps an active
transaction.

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

Every query line is presented in C1, hashed and looked up there, and the
answer is registered for the C2 decision, so no hash sits in a decision
cycle. The held insert is compared with the registered query line in C2,
and a clear in the C1 cycle empties the answer. The answer is the same as
a lookup made in C2 would give.

========  =========  ========================================================
Query     User       Line presented
========  =========  ========================================================
0         snoop      the C1 entry's line
1         drain      the C1 operation's line
2         fill path  the C1 fill's line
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
budget range, zero mask, back-off limit and threshold range) are made in the
access phase, and a failing access raises PSLVERR and changes nothing. A successful write to CONTROL, BUDGET,
WAY_MASK, PREDICTOR or HOLD_CAP pulses the mode-write signal, which holds off
an outer BEGIN in the same cycle. Commit and abort counters count the commit
and abort pulses of each thread, the latter by cause. The held counters of
the retry predictor are placed at 0x024 to 0x030, because each per-thread
counter block at 0x040 has one free slot only.

Reset
-----

ewh_rst_sync releases the internal reset on the second rising clock edge
after ``rst_ni`` rises, and asserts it at once when ``rst_ni`` falls. Every
control flop is reset asynchronously. Each unit whose ready faces the core,
APB or the fabric sets a running flop one cycle after the internal reset is
released and holds its readies low until then. The macros are not reset.
