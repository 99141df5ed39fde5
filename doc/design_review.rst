Design review
=============

Before design work started, the architecture plan was reviewed by reviewers
who had no part in it and were given only the requirements and the plan.
They tried to break it by working concrete cases through it step by step
(operations that meet on the same state, full queues, errors and resets in
mid-operation) and by recomputing its budgets, and they reported only faults
they could show with a failing case. A second pass over the corrected plan
found DR-14 to DR-19. Every finding was fixed in the plan before the RTL was
written, and the specification states the fixed behaviour. The last column
names the test or run that covers each finding.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 34 16

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - critical
     - A snoop aborts a thread that holds line L in its write set. The snoop
       had found L valid and answered with the cache copy, which held the
       aborted transaction's data.
     - A snoop that aborts a write-set holder of its line answers as if the
       line were invalid, from the youngest write-back entry or with no data.
     - dr1_snoop_aborts_writer
   * - DR-2
     - critical
     - A snoop reads L with no R bit, a transactional load then sets R and
       returns the old value, and the snoop invalidates L a few cycles later
       without a conflict. An increment is lost. A store write setting W in
       the same window fails the same way.
     - Every read, decision and write of line state is made on the live state
       flops in one cycle. A load or store write whose line is changed by a
       snoop in flight replays.
     - dr2_snoop_alignment; the pipeline model (case PIPE-6)
   * - DR-3
     - critical
     - An interrupt aborts a thread while its partial transactional store is
       between read and write in the drain pipe. The write lands after the
       invalidate and the aborted bytes become visible later.
     - Loads and store writes carry the thread's abort epoch, and a write of
       an older epoch is dropped, also in the abort cycle. A W bit set in the
       abort cycle is covered by the invalidate.
     - dr3_abort_sweep; formal proof tag_array_flash
   * - DR-4
     - critical
     - L has an unacknowledged write-back with v1 and a waiting one with v2.
       A snoop takes v1 from the older entry, v2 is later dropped as stale
       and a store is lost.
     - The youngest entry of the line, sent or waiting, supplies snoop data,
       and older entries of the line are marked stale.
     - dr4_two_writebacks; the message model
   * - DR-5
     - critical
     - A snoop aborts thread 0, and before the core sees it a nested BEGIN
       arrives at depth 0 and starts a new transaction. The fallback path's
       stores become transactional and are discarded.
     - From the abort until ACK every command other than ACK is answered
       aborted and changes nothing.
     - dr5_commands_after_abort; dv/unit/tx_mgr
   * - DR-6
     - critical
     - A holder aborts and reads line X again every thousand cycles. Its
       tracker entry was freed at each abort, so a non-transactional
       requester was refused forever.
     - Tracker entries are freed only at the request's final answer or at
       the holder's commit. The timestamp is kept only across conflict
       aborts.
     - formal proof age_fair_refusal; dr6_looping_holder,
       older_wins_holder_rereads
   * - DR-7
     - major
     - With all 8 tracker entries in use, a younger transactional request
       found no entry, was not refused and aborted the oldest transaction on
       every retry.
     - A request that finds no free entry is handled as if its budget were
       spent.
     - formal proof age_fair_refusal (no free entry, tracker of 4
       entries); dr7_tracker_full, older_wins_tracker_full
   * - DR-8
     - major
     - The oldest thread merges into the other thread's younger transactional
       MSHR entry. The snoop carries the younger age, is refused for the whole
       budget and then cancelled, and the oldest transaction aborts or its
       load hangs.
     - Transactional targets merge only into an entry of their own thread and
       transaction, non-transactional targets only into non-transactional
       entries, which keep the older age. Other misses replay.
     - merge rules in dv/unit/mshr; dr8_cross_thread_merge
   * - DR-9
     - major
     - Data macros were chosen by way. After reset a small working set lay
       in way 0, every load met on one macro per bank and throughput fell to
       1.48 loads per cycle.
     - The macro is chosen by address bits [7:4] and addressed by set[6:2]
       and way, so two accesses meet with probability 1/16 whatever the
       placement.
     - perf_load_throughput_small, perf_load_throughput_full
   * - DR-10
     - major
     - A load that lost its data macro in its third cycle delayed itself and
       the two loads behind it by a cycle, so about a fifth of the hits
       missed the latency target.
     - Macros are claimed at acceptance. Port 1's ready drops for a macro
       conflict with port 0 or a reserved macro, and other agents use
       unclaimed macros and reserve after a short wait.
     - perf_load_throughput_small and perf_load_throughput_full check every hit at 4 cycles
   * - DR-11
     - major
     - A COMMIT with 16 buffered partial stores to lines dirty before BEGIN
       took 36 cycles plus a home round trip.
     - W is set when a transactional entry gains ownership, with the
       WriteClean taken then. COMMIT waits until every entry is owned, the
       commit point marks them committed, and they drain afterwards with
       priority while snoops to their lines get SnpRetry. Each thread has
       its own command ready.
     - perf_tx_latency, dr11_commit_full_buffer, write_clean_commit
   * - DR-12
     - major
     - A thread whose transactions always overflow and fall back to a lock
       kept its first timestamp for ever and aborted other tenants without
       bound.
     - The timestamp is kept only across conflict aborts.
     - dr12_timestamps
   * - DR-13
     - minor
     - With 4 MSHR entries kept for each thread, a thread running alone could
       have only 12 misses in flight.
     - The reservation applies only while the other thread holds an entry or
       has allocated one in the last 64 cycles.
     - dr13_sixteen_misses; dv/unit/mshr
   * - DR-14
     - critical
     - A store from before BEGIN waits in the store buffer while a
       transactional store to the same line sets W. The older store is then
       written into the write-set line, and an abort invalidates the line
       with it.
     - An outer BEGIN is accepted only when the thread's store buffer is
       empty, so every entry of an active thread is transactional.
     - sr_begin_waits_stores
   * - DR-15
     - critical
     - A dirty line is evicted and its WriteBack waits behind another
       write-back of the same line. A new miss to the line reaches the home
       node first and returns the stale memory copy.
     - A ReadShared or ReadUnique is held in the MSHR until every write-back
       entry of its line has its WbAck.
     - sr_miss_waits_writeback
   * - DR-16
     - critical
     - Both threads hold committed stores behind older non-transactional
       stores. Each older store needs a line in the other thread's committed
       write set, which refuses it until that thread drains, so neither
       drain moves.
     - An outer BEGIN is accepted only when the thread's store buffer is
       empty, so committed entries are never behind older stores.
     - sr_commits_behind_stores
   * - DR-17
     - critical
     - Every allowed way of a set holds a write-set line or an S line with an
       upgrade in flight. A fill cannot pick a victim, and the upgrades'
       fills wait behind it.
     - An S line with an upgrade in flight is evictable, and ReadUnique
       always returns data so its fill can use a new way. The victim choice
       excludes only write-set lines and ways outside the thread's mask.
     - sr_fills_with_upgrades
   * - DR-18
     - major
     - One thread offers a load hit on both ports every cycle. Its loads
       claim the store's macro in every cycle and fill every response slot,
       so the other thread's stores and miss responses wait without bound.
     - A store drain that has waited a few cycles reserves its macro like a
       fill, and a miss response that has waited a few cycles holds off one
       load acceptance to free a response slot.
     - sr_load_stream_fairness
   * - DR-19
     - major
     - Ages compared as plain 48-bit numbers reverse order when the time
       base wraps, which happens after about 10.2 days at 320 MHz. A
       transaction that begins just after the wrap looks older than every
       running one.
     - Timestamps compare by the sign of their difference modulo 2^48, then
       by core ID and thread.
     - sr_age_wrap, sr_age_wrap_older_wins

Later changes to the snoop timing, the refusal tracker and the request flag
added the findings below. DR-20 and DR-23 were found by working the change
through concrete cases before its RTL was written. DR-21 was found by a
failing top-level test and DR-22 by the fairness runs.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 34 16

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-20
     - critical
     - The snoop's abort leaves a cycle after its decision. A snoop decides
       in the cycle in which the holder's outer COMMIT executes that the
       holder loses, so the abort lands after the commit point. The
       committed read set was invalidated without a conflict.
     - The transaction manager tells the snoop unit, from flops, that an
       outer COMMIT executes in this cycle. The snoop treats that thread as
       committed: an R or signature hit is no conflict and a W hit is
       answered SnpRetry.
     - hazard_snoop_commit, hazard_snoop_commit_older; the pipeline model
   * - DR-21
     - major
     - A snoop aborts a thread and, in the next cycle, a second snoop meets
       the same thread while its outer COMMIT executes. Treated as committed,
       the thread is answered SnpRetry, but the first snoop's abort stops
       the commit.
     - A committing thread whose snoop abort lands in the cycle is decided
       as an active thread.
     - sr_age_wrap; the pipeline model (fault "counted as committed")
   * - DR-22
     - major
     - A transaction aborts while its ReadUnique waits in the L1. The
       request went out with ``tx`` 0 and its transaction's age, counted as
       non-transactional, and once its budget was spent it aborted every
       older holder of the line, the oldest transaction among them. One
       transaction took 420 conflict aborts.
     - A request keeps the transactional flag of its allocation. An older
       holder refuses it, and its Cancel aborts nothing.
     - hazard_tx_flag_abort, dv/unit/mshr (tx flag), fairness_all_16_1 to
       fairness_all_16_5
   * - DR-23
     - minor
     - A transactional local requester that is refused and then aborts keeps
       its tracker entry until the holder commits, so aborted requesters can
       fill the 8 entries.
     - The entry of a transactional local requester is freed in the cycle
       after the requester's abort.
     - hazard_tracker_aborted; formal proof age_fair_refusal

The abort-timing change decides every abort cause in one cycle and applies it
in the next, from a register of the deciding unit. Working the change through
concrete cases before its RTL was written added the findings below. The
commit-point rule of the change (a thread whose outer COMMIT executes in a
decision cycle counts as committed in that decision) is covered for the load
pipes, the store drain and the fill path by abort_commit_load,
abort_commit_drain and abort_commit_fill and their ``_older`` variants.

The retry predictor, built after the first release, was reviewed in the same
way before its RTL was written, and its fixes are part of the specification
(Interface, section Retry predictor). The core driver checks the run and the
hint of every response against the reference model, and the bound of every
hold on the outer BEGIN that follows a conflict abort.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 34 16

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-24
     - critical
     - An abort of thread 0 is decided in cycle D and applied in D+1. In
       D+1 the thread still reads as active, so a store accepted then is
       taken as transactional after the discard, gets the new epoch, sets W
       and is written later. The aborted store becomes visible and the stale
       W bit pins the line. An ownership request first issued in D+1 and a
       nested BEGIN accepted in D+1 fail the same way.
     - In the abort cycle the thread's store, load and command acceptances
       follow the registered abort. A store or BEGIN accepted then is
       discarded, and no ownership request of a discarded entry is issued.
       An abort by the thread's own command (ABORT or the eighth BEGIN)
       cannot meet a store or BEGIN in its abort cycle, because the core
       sends nothing else on that thread while its command awaits an answer.
     - abort_cycle_entries (snoop, load pipe, store drain, fill path and
       interrupt), abort_cycle_entries_device (device load),
       abort_cycle_entries_capacity (fill with no evictable way),
       abort_cycle_ownership (ownership request in the abort cycle of the
       snoop, store drain and fill path)
   * - DR-25
     - critical
     - A plain partial store of thread 0, entered before BEGIN, is in its
       read-merge-write when the thread aborts. The epoch check drops it and
       nothing retries it, so a plain store is lost. A plain miss issued
       before BEGIN has its target marked dead and is never answered.
     - The epoch check, the kills and the dead marks apply to transactional
       operations and targets only.
     - abort_plain_work (the miss in flight; the store is written just
       before the BEGIN, because an outer BEGIN waits for an empty store
       buffer)
   * - DR-26
     - critical
     - In one cycle thread 1's ownership lookup sets W on line A on the
       control port while thread 0's transactional load of A sets R on load
       port 0. Neither sees the other on the state flops. Thread 1 commits,
       then thread 0 commits with the old value.
     - The load compares its line with the control port's operation of the
       same cycle, from registered addresses, and replays without setting R
       on a match.
     - abort_load_lookup; the pipeline model; lsu unit testbench case
       control_port_meet (the load's C2 one cycle before, in and one cycle
       after the operation's C2)
   * - DR-27
     - major
     - Thread 0's refused ReadUnique stays at the home node after the thread
       aborts on an interrupt. The thread begins again, and the Cancel that
       arrives later raises a conflict in the current epoch. The new
       transaction aborts on a line it never touched.
     - A cause raised from an MSHR entry carries the epoch in which the
       entry was allocated.
     - abort_stale_cancel
   * - DR-28
     - minor
     - An interrupt is registered in D and a snoop conflict decided in D+1
       reaches the transaction manager in D+2, when the thread is no longer
       active in that epoch. A rule that ranks the later cause with the first
       cannot be met.
     - Only causes decided in one cycle rank against each other. A cause
       decided in the abort cycle carries the old epoch and is dropped.
     - abort_two_causes
   * - DR-29
     - major
     - A transaction loses to a plain store of a neighbour every 800
       cycles. After a back-off it starts again at a random point of the
       neighbour's period, fits only about one time in three, and its
       commit rate falls about fifteen-fold.
     - A conflict abort lost to a non-transactional request draws no hold
       and leaves the run unchanged.
     - predictor_plain_writer_on, predictor_plain_writer_off
   * - DR-30
     - major
     - The core follows the fall-back hint and takes a lock. Its next,
       unrelated BEGIN keeps the abandoned transaction's timestamp, older
       than every live transaction, and aborts younger holders again.
     - ACK has an abandon flag that ends the run and the hold and makes the
       next outer BEGIN take a fresh timestamp.
     - predictor_abandon
   * - DR-31
     - major
     - The LFSR of core 0 thread 0 is seeded with zero. Every draw is zero,
       so that thread is never held and retries through older transactions
       as before.
     - The reset value of the LFSR mixes core ID and thread into a constant
       whose bit 0 is set, so it is never zero.
     - predictor_core0_thread0
   * - DR-32
     - major
     - A nested BEGIN sent before the core saw the abort is taken as the next
       outer BEGIN and held, with the ACK queued behind it, so the thread
       stays in the aborted state for the whole hold. A hold of 255 units of
       4,096 cycles froze the thread for 3.3 ms.
     - Commands in the aborted state are answered at once and only an outer
       BEGIN after the ACK is held. K is 1 to 6, the unit at most 1,024
       cycles, and HOLD_CAP caps the hold.
     - predictor_before_ack; the hold bound on every outer BEGIN after a
       conflict abort
   * - DR-33
     - minor
     - After 3 conflict aborts, 1 capacity abort and 2 conflict aborts the
       response's consecutive-abort count reads 6, while the run is 2 and
       the hint says retry, so the hold cannot be derived from what the core
       sees.
     - The abort response and STATUS carry the run that drives the hint and
       the hold.
     - predictor_run_capacity; the run and hint of every response
   * - DR-34
     - major
     - Thread 1 holds R on line X. Thread 0's fill (or drained store) for X
       wins, defers and aborts thread 1. Thread 1 sends ACK, begins again
       and loads X before the winner's retry, which waits for the control
       port. The retry meets the new R bit and aborts thread 1 again,
       without bound, so thread 1 exceeds 16 conflict aborts and the
       install never lands. A load that wins and replays has the same
       window.
     - Until the winner's retry has performed, the line is kept for it. A
       transactional load of the aborted thread to the line replays
       without setting R, and a transactional lookup, copy or write of it
       is retried without setting W. The fill path, the drain and each load
       port keep one line per aborted thread, and another operation of the
       same unit that would abort that thread waits without a decision,
       except an operation of an older entry of the drain's store buffer,
       which takes the line over. The drain keeps its line until the
       entry's store is written. The retry ignores a signature hit of the
       aborted thread on the line, and so does a fill of a line that the
       drain keeps.
     - dr34_fill_requester_wins, dr34_fill_older_wins,
       dr34_drain_requester_wins, dr34_drain_older_wins,
       dr34_load_requester_wins, dr34_load_older_wins,
       dr34_drain_store_retouch, dr34_abort_cycle_write; lsu unit testbench
       case kept_lines and the drain unit testbench; assertions in
       ewh_fill, ewh_drain and ewh_load_pipe that one operation aborts a
       holder at most once.

Error protection and the capture effect
---------------------------------------

The error-protection plan and the capture-effect rule of the retry predictor
were reviewed in the same way, by one reviewer given only the requirements
and the plan. Rows marked not built describe parts of
the fix that this release does not contain; the README lists them as known
issues. DR-43 was not found by the review but by a random top-level test,
and DR-44 by a directed one, and both are listed here beside the retirement
findings.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 34 16

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-35
     - critical
     - Thread 0 stores to line L outside a transaction, so L is M and the
       home node holds older data. A transaction loads L and sets R. A
       double-bit error in one word of L aborts the transaction and
       invalidates L, so the store and seven good words are lost and another
       core later reads the home node's stale copy without poison.
     - R and W decide which transactions abort, and where the data lives
       decides the line's fate. A dirty line without W of an active
       transaction keeps its place with the word poisoned. A lost tag of
       such a way raises the fatal bit (not built).
     - ecc_dirty_line_kept, ecc_uncorrected_tx, ecc_poison_writeback,
       ecc_dr35_own_load, ecc_dr35_other_thread, ecc_dr35_other_thread_older
   * - DR-36
     - critical
     - A stuck bit in a tag copy of a valid way makes every lookup of its
       set report a correctable error for ever, so snoops are retried, fills
       never install and loads replay without end.
     - A way or row whose error recurs after its scrub is flushed,
       invalidated and entered in an 8-entry retired-way table that victim
       selection excludes. A recurring tag error is retired through the
       queue entry kept for tag scrubs, so a queue full of data scrubs does
       not keep it out, and the retire takes the tag from the control copy.
     - unit testbenches retire_table, retire (passes of the kept entry),
       scrub_queue (tag recurrences), tag_array and regs;
       retire_tag_stuck_clean, retire_tag_stuck_dirty,
       retire_tag_stuck_read_set
   * - DR-37
     - critical
     - Four data scrubs of one set fill the scrub queue, each looks its line
       up by tag and is retried on a tag error in another way of the set,
       and the tag scrub that would clear it cannot be queued. A data scrub
       of a macro that loads claim every cycle never gets its slots.
     - Data scrubs address their row by set and way and ignore tag errors,
       one queue entry is kept for tag scrubs, and a waiting scrub reserves
       its macro and goes first in the grant order. The tag scrub takes its
       way from the kept entry and asks for no macro.
     - scrub_queue (unit, kept entry), ecc_scrub_load_stream,
       ecc_scrub_queue_full
   * - DR-38
     - critical
     - A tag scrub reads a way's old tag before a fill's tag write to that way
       and writes it back after, so the new line sits under the old tag. A
       data scrub of the victim's rows has the same race.
     - An install drops the queued scrubs of its way and the reports of the
       old line still on their way to the queue, and cancels a data scrub
       granted before it that has not yet read the state. The scrub's two
       macro slots keep the install's data write after the scrub's. A tag
       scrub is a read pass and a write pass, and an install of its set and
       way from the read grant to the write pass's C1 cancels it, so it
       writes nothing. The queue frees the tag scrub's entry a cycle after
       the write, so a report of the old codeword from the write cycle is
       merged.
     - scrub_queue (unit, installs and the kept entry); tag_scrub (unit,
       an install in every cycle of the operation); tag_scrub_array (unit,
       an install of a new tag at 16 offsets from the lookup that finds a
       tag error, with the array and the queue); the assertion of
       ewh_scrub that no install meets a scrub between its read and its
       write, in every ecc_* run; tag_scrub_install (top level, 20 offsets of
       a fill into the way around its tag scrub);
       ecc_scrub_install_corrected, ecc_scrub_install_lost_clean and
       ecc_scrub_install_lost_dirty (16 alignments each); make model
       (pipe-scrub, pipe-tagscrub, pipe-tagscrub-remote, pipe-retire and the
       planted faults pipe-scrub-fault and pipe-tagscrub-fault)
   * - DR-39
     - major
     - A double-bit error in the control copy's tag of an M way is taken as a
       lost address although both load-port copies are intact.
     - The tag scrub takes the way from load port 0's copy, then load port
       1's, when the control copy is uncorrectable, taking that port's lookup
       for one cycle. Only when all three copies are uncorrectable is the way
       reported lost (``lost_o`` of ewh_tag_scrub, for the retire operation).
     - tag_array (unit, scrub_read); tag_scrub (unit, control copy lost,
       both control and port 0 lost, all three lost); tag_scrub_array (unit,
       the same cases on the array's copies through the backdoor, every copy
       clean afterwards); tag_control_uncorrectable and
       tag_two_copies_uncorrectable (top level, line recovered, one cycle of
       low load ready on the port whose copy is read)
   * - DR-40
     - minor
     - A data scrub run as a partial store meets the drain's conflict check
       and aborts or is refused, and on an S line issues a ReadUnique.
     - The scrub runs no ownership or conflict check and changes state only
       under the uncorrectable rules.
     - ecc_scrub_read_sets, ecc_scrub_read_sets_older, ecc_dr40_read_sets,
       ecc_dr40_read_sets_older
   * - DR-41
     - minor
     - A transaction stores all 8 bytes of a poisoned word and commits, but
       the word stays poisoned and a later load gets status error.
     - Any store, plain or transactional, that covers all 8 bytes of a
       poisoned word clears its poison.
     - ecc_store_clears_poison (plain, committed and aborted stores); drain
       unit testbench
   * - DR-42
     - minor
     - The capture-effect rule set the hold cap in units, but the cap field
       counts cycles and the unit ranges from 16 to 1,024 cycles, so "a few
       units" has no single reset value.
     - The cap's reset value is given in cycles (512, about two and a half
       units of the every-counter workload), and K's reset value (4) sets
       how often a draw falls below it.
     - fairness_all_predictor_16_1 to _5 and fairness_all_predictor_1024_1
       to _5 at the reset values (make fairness)
   * - DR-43
     - critical
     - A thread commits with a store still to write to a way whose control
       tag copy has a stuck bit. The store write retries on the tag error,
       and the retire of the way waits for the draining thread's W bit, so
       the thread never leaves the drain and every snoop of the line is
       answered SnpRetry.
     - A retire of a recurring tag error that finds the W bit of a draining
       thread pins the way under its corrected control tag, also when the
       table is full, and frees the kept entry, so that a tag scrub of
       another way that the drain needs is not kept out. The control copy
       compares that way under the pinned tag and does not count its check
       bits, so the stores drain. The pin ends with the thread's W bit, and
       the error found again then retires the way.
     - tag_array (unit, pinned_way and pins in the random cases); retire
       (unit, pins of the kept entry, none for a data retire or an
       uncorrectable control tag); retire_random_control_drain (reduced
       build, seed 3018, and full build, seeds 2004 and 2011);
       tag_stuck_control_drain
   * - DR-44
     - critical
     - A thread commits with stores still to write to a way whose control
       tag copy has two stuck bits, so it is uncorrectable after every
       write, while both load ports' copies hold the tag. The retire took
       the tag from the control copy only and was demoted to a tag scrub at
       every recurrence, so the drain wrote one store per rewrite, the way
       was never pinned or retired, and every snoop of the line was answered
       SnpRetry. A dirty way without a W bit was never written back for the
       same reason.
     - The retire pass takes both load ports' lookups of the set in its C1
       and takes the way's tag from the control copy, else from load port
       0's copy, else from load port 1's. The pin, the WriteBack and the
       abort line use that tag, and only a way whose three copies are lost
       is demoted.
     - retire (unit, every way state against each tag source);
       tag_lost_control_drain, tag_lost_control_snoop,
       tag_lost_control_dirty, tag_lost_all_copies, retire_lost_control_tag;
       pipeline model runs pipe-retire-stuck, pipe-retire-stuck-remote and
       the planted fault pipe-retire-stuck-fault (Case PIPE-14)

Tags of the retire operation
----------------------------

The retire operation's reading of the load ports' copies (DR-44) was
reviewed by one reviewer given the requirements, the specification and the
change.

.. list-table::
   :header-rows: 1
   :widths: 6 9 35 34 16

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-45
     - medium
     - The retire pass lowers both load ports' ready in the cycle before
       its request and keeps it low while the request waits for its grant,
       for example behind a fill install that claimed the same macros.
       Section Load port ready named only the tag scrub's one-cycle hold of
       one port.
     - Section Load port ready lists the retire pass as a cause of low
       ready on both ports, with its exact condition. The wait is bounded by
       the reservation of the scrub agent, and no control-port agent needs a
       load acceptance to be granted, so nothing waits on the held ports.
     - retire (unit, the block against the bench's own model, a block held
       while the request waits)
   * - DR-46
     - medium
     - The block cycle delays the retire's grant by one cycle, so a way is
       invalidated in l'+6 at the earliest, not in l'+5, and a snoop looked
       up in l'+5 is answered SnpRetry where section Scrubbing promised it
       would complete.
     - The bounds of section Scrubbing are l'+7+``ReserveWait`` (l'+6 with
       an immediate grant) and l+16+3 × ``ReserveWait``, and the
       microarchitecture's retire timing is r+5+``ReserveWait``.
     - tag_stuck_bound_load_port0, tag_stuck_bound_load_port1,
       tag_stuck_bound_snoop
