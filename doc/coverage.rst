Coverage
========

Coverage is measured on the top-level testbench. Verilator's line and branch
points measure the RTL, and covergroups bound to ewh_l1d measure the cover
points of the test plan. The testbench is built a second time for this, from
the same sources and with the same flags as the top-level test, with
``--coverage-line`` and ``--coverage-user`` added. Toggle coverage is not
used. The sources and flags are read from ``dv/Makefile`` when the build
starts, so the two builds cannot drift apart.

``make coverage`` runs ``make -C dv/coverage all``. Every test of the test
list runs with its own seed and plusargs through ``dv/tests/run_tests.sh``,
as in ``make test``, and writes its own coverage data file. Because the
instrumentation changes no result, ``.ci/run`` runs the top-level suite once,
on this model, and takes both the test results and the coverage figures
from that run. Tests on the known-failures list run as well,
and a failing test still contributes the points it reached before it
stopped. The data files are merged with ``verilator_coverage``, which also
writes the annotated sources. Line and branch figures are then computed over
the files under ``rtl/`` only, after the exclusions below.

==============  ========================  ==========================================
Variable        Default                   Meaning
==============  ========================  ==========================================
``BUILD``       ``build/coverage``        build folder for the model, logs and data
``BUILD_JOBS``  8                         C++ compile jobs of the model
``JOBS``        8                         tests run in parallel
``TESTS``       ``dv/tests/tests.list``   test list (name, seed, plusargs)
==============  ========================  ==========================================

The build folder holds ``merged.dat`` (all tests), ``merged.info`` (the same
data for lcov), ``annotated/`` (each source with its counts, a point never
reached marked ``%000000``), ``missed.txt`` (every point and bin never
reached, by file and line) and ``logs/``.

Line and branch points
----------------------

Verilator places a line point on each statement block (a process body, an
``if`` or ``else`` arm, a ``case`` arm) and a branch point on each arm of an
``if``, including the implicit ``else``, and of a conditional operator. A
point counts as covered when any instance of its module reaches it once, so
the figures are per source line, not per instance. Each of the two measures
passes at 90% or more, and a measure without points fails.

Counts inside ``always_comb`` blocks count evaluations, not clock cycles. A
transient input value during evaluation can mark an arm of a combinational
block as reached although no clock edge saw it (the response arm for a
command to an idle thread in ``ewh_tx_mgr`` is reached, the matching arm of
its state register is not). The arms of clocked processes are the better
evidence for such a case.

Verilator 5.052 never counts a ``case`` arm whose body is a bare ``return``
(the calls of the function are counted, its arms are not). This affects
``size_mask`` in ``ewh_load_pipe`` and ``extract`` in ``ewh_mshr_respond``,
eight line points in all. They are left in the figures as missed, because
they are not unreachable.

Cover points
------------

The cover points are the covergroups of ``ewh_cover`` (``dv/tb/ewh_cover.sv``),
which the testbench binds into every ewh_l1d instance. The module reads the
ports of ewh_l1d and the nets that connect its units, and never a signal
inside a unit. It samples on the rising clock edge while the internal reset
is released. A bin is named group, coverpoint and bin (for example
``merge_cover.merge.refused``) and counts as hit when any instance has hit
it. Crosses are plain crosses of all bins of their coverpoints, because
Verilator 5.052 ignores ``binsof``. Every covergroup takes its values as
arguments of ``sample()``, because Verilator 5.052 counts all samples of one
time step with the last value of a variable that a coverpoint reads.

===================  ====  ==========================================================
Group                Bins  Sampled at
===================  ====  ==========================================================
conflict_cover       18    a conflict abort from the snoop unit, a load pipe or the
                           drain, a refusal take, and an SnpRefuse answer
drain_retry_cover    2     an SnpRetry answer that took no refusal budget, by policy
abort_cover          48    every abort pulse: cause, policy, capacity mode and
                           overflow mode, and the cause crossed with each mode
merge_cover          4     a miss to a line that has an MSHR entry
merge_refused_cover  2     such a miss that is refused, by kind (load or ownership)
mshr_full_cover      2     a cycle with every MSHR request outstanding, and a miss
                           refused in such a cycle
store_full_cover     2     a store held because its thread's buffer is full
wb_full_cover        1     a cycle with all write-back entries busy (a held WriteClean
                           push of the drain is an unreachable bin)
victim_cover         11    C2 of a fill that misses in its set: invalid way, PLRU
                           choice or no evictable way, with and without masked ways
signature_cover      11    a spill insert, a snoop query hit and a drain query hit,
                           per thread
hold_cover           9     the retry hold of either thread: its start, and its end by
                           expiry, interrupt, the predictor turned off, an ACK with
                           abandon or reset, and a hold that lasted HOLD_CAP cycles
error_cover          2     a fill beat that carries a poisoned word, and an abort of
                           cause error
tag_error_cover      5     a lookup that meets a tag error, by source (load port 0,
                           load port 1, drain, fill path, snoop unit)
tag_scrub_cover      7     the end of a tag scrub: rewritten from the control copy,
                           from load port 0's or from load port 1's copy, its way
                           found invalid, cancelled by an install, all copies lost,
                           and dropped by an install while still queued
tag_queue_cover      2     a tag report while the kept entry is in use, merged into it
                           or, for another way, not queued
retire_cover         10    a retire decision: an invalid way, a clean line, a W line
                           of an active transaction, a dirty line written back, a
                           refusal by a full table or for the last way of a set, the
                           retire of a recurring tag error, a retire deferred by a
                           draining W line, a way already in the table, and a dirty
                           line whose control tag copy is uncorrectable
retire_abort_cover   8     an error abort of an R or a W holder by a retire or by the
                           invalidation of a lost tag, and their cross
tag_lost_cover       3     the invalidation of a way whose three tag copies are lost:
                           clean, a W line of an active transaction, or dirty (FATAL)
===================  ====  ==========================================================

The hold is the transaction manager's ``begin_hold_i`` of each thread. Its
end is put down to an interrupt when ``interrupt_i`` is high in the cycle it
falls, to the predictor when the field was cleared in the cycle before, and to
an abandon when the transaction manager's ``ack_o`` and ``ack_abandon_o``
were high in the cycle before. A hold that reset cuts is seen from a copy of
the hold kept without reset, sampled at the falling edge of ``rst_ni``.

The conflict table (Interface, section Conflict policy) is covered cell by
cell. A cell is the policy, the locality of the requester, its kind
(transactional or not), which of requester and holder is older, and the
outcome. The requester and its age are found as follows.

* A remote requester is a snoop. Its kind and age are those the snoop
  carries, taken from the snoop unit's input channel and held by snoop ID
  until its answer.
* A local requester is the other thread of the core. It counts as
  transactional when its thread is active, with the thread's transaction
  age. Otherwise it is younger than every transaction.

The outcome is taken from these nets:

* holder aborts: a conflict abort request of the snoop unit (remote), or of
  the load pipes or the drain (local), for the holder's thread;
* refused: ``refuse_take`` of a tracker port;
* requester loses: an SnpRefuse answer (remote), or a conflict abort of the
  requesting thread itself within three cycles of a refusal query in which
  it is the requester (local).

Under older wins, a holder that aborts although it is older than the
requester is counted only when the tracker was queried for the conflict in
the last three cycles, because with budget left it must refuse. Cells that
the policy rules out carry no bin: a refusal or a losing requester under
requester wins, a non-transactional requester that loses, and a local
non-transactional requester that is older than the holder. A snoop answered
SnpRetry without a refusal take is the retry of a draining holder's W line
and is counted in drain_retry_cover.

The MSHR entries are followed from the miss ports and the fabric. An entry
starts when a miss to a line without an entry is acknowledged, takes the
kind of that miss (a load gives ReadShared, an ownership request
ReadUnique) and ends at its CompAck or Cancel. A miss of a line with an entry
is a merge when it is acknowledged and a refused merge when it is not.
Device loads take no part. The MSHR counts as full when each of the 16
MSHR transaction IDs has a request on the fabric that has received neither
a data beat nor a Cancel.

The victim case is read from the tag array's victim output in the cycle
after the fill path's control-port lookup, when that lookup missed. Ways are
masked when the victim mask of the fill is not all ones. A signature hit of
the snoop unit is counted in the cycle of its write-back lookup, which is
its decision cycle, and one of the drain in the cycle after the drain's
control-port lookup.

A tag error of a load port is read from that port's lookup result in C2, except
in the cycle after a lookup that the tag scrub took from the port. A tag error
of the control copy is read from the control result in the cycle after a
lookup of the drain, the fill path or the snoop unit. Lookups of the scrub
agent are not counted.

A tag scrub is followed from its take to its done, both from the scrub queue's
kept entry. The copy it rewrote from is the last load port whose lookup it took
before its tag write, and the control copy when it took none. A scrub that
writes nothing counts as cancelled when the fill path installs its set and way
between the take and the end of its last pass, and as finding its way invalid
when one of its own lookups reports the way not present. A tag report of any
copy counts as merged when the kept entry, queued or in flight, holds its set
and way, and as not queued when the entry holds another way. A queued tag scrub
counts as dropped when the fill path installs its set and way in a cycle in
which the kept entry holds it, before its take.

The retire operation decides in its C2. A way that enters the table is classed
by the state and W bits of the scrub probe in that cycle, as invalid, S or E,
or M with a W bit. A dirty line is counted at its WriteBack push in the next
cycle. A refusal is put down to a full table when the table's full flag is set,
and to the last way of the set otherwise. A state update of the retire
operation without a table entry is the invalidation of a way whose tag is
lost. It counts as dirty when FATAL is raised with it, as a W line when the way
is otherwise in M, and as clean in every other state. An error abort of the
retire operation in the next cycle counts as one of a W holder when the probe
showed the thread's W bit, and of an R holder otherwise.

A pass of the retire operation is seen in the C2 that follows a lookup of
the scrub agent that was not the tag scrub's. A pass that neither enters its
way nor is refused is classed as follows. It met a way already in the table
when the testbench saw that set and way enter the table earlier. It was
deferred when the probe shows the W bit of a thread that is draining and the
control lookup of that C2 found no tag error. It was demoted for its tag when
the probe shows the way in M and the control lookup found a tag error.

A retire counts as the retire of a recurring tag error when the latest error
report that named its set and way was a tag report. The tests
retire_tag_stuck_clean, retire_tag_stuck_dirty and retire_tag_stuck_read_set
reach ``retire_cover.retire_seen.tag_error_recurs``.

Some events of the tag scrub and way retirement show only inside a unit and
carry no bin. These are the reservation that the tag scrub makes after waiting
``ReserveWait`` cycles (made by the macro scheduler inside ewh_lsu), a tag
report that the scrub queue drops because an install of its way followed the
read, the comparison of a data report with the scrub history, and a retire
deferred by the W line of a thread at its commit point, which is active in
``tx_state`` like any other. The bins of a deferred retire, a way already
retired and a retire demoted for its tag are reached by retire_data_draining,
retire_way_twice and retire_lost_control_tag. The bin of a queued tag scrub
dropped by an install is meant for tag_scrub_queued_install. That test checks
the outcome of each of its 48 offsets and prints how many of them put an
install on a queued tag scrub of its way, but it does not fail when none
does. Whether the case was reached is left to the bin, which
``dv/coverage/known.txt`` names because it has not been hit.

Unreachable bins
----------------

A bin that the design cannot reach is declared as an ``ignore_bins`` in its
covergroup, with the reason in the comment lines right above it. Verilator
writes such a bin to the data files with the bin type ``ignore``. The report
takes it out of the cover points, so it is counted neither as hit nor as
missed, and lists it with its hit count and the reason read from the
source. A declared bin fails the coverage check when it is hit, because the
reason is then wrong, and when no comment gives a reason. Illegal bins are
treated the same way.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bin
     - Reason
   * - wb_full_cover ``full.drain_push_held``
     - The drain pushes a WriteClean only while two entries stay free after
       the pushes of its cycle (Microarchitecture, section Write-back
       buffer), so its push is never held. coverage_writeback_full keeps all
       eight entries busy and does not reach it.

Verdicts
--------

Each of the two RTL measures is one check. Every reachable bin of the cover
points must be hit, and each bin is a check of its own. The cover-point
figure is the share of reachable bins that were hit. The report lists every
bin with its hit count by group, then every bin never hit on a line of its
own. An uncovered bin fails unless ``dv/coverage/known.txt`` names it with
a reason, in which case it is reported as KNOWN. The same file can name the
``line`` and ``branch`` measures. The report notes a name in the file that
is no bin or whose bin is now hit. The report ends with the count of checks
passed and failed, and ``make coverage`` fails when a check fails that is
not known.

Exclusions
----------

``dv/coverage/exclusions.txt`` lists every exclusion of line and branch
points on a line of its own: a file pattern, the lines and the reason. The
lines are a range (``N`` or ``N-M``) or a preprocessor condition
(``ifndef:SYNTHESIS``). A range carries a word after a slash that its first
line must contain, so a range left behind by an edit of the file is reported
as stale and not applied. Code is excluded only when it cannot be reached by
design, never to reach the target. Cover-point bins are excluded only as
unreachable bins in their covergroup (section Unreachable bins).

==========================  ==============================  ==========================================
File                        Lines                           Reason
==========================  ==============================  ==========================================
``rtl/*.sv``                ```ifndef SYNTHESIS`` regions   assertion-only code, whose failure arms
                                                            are reached only by a design fault
``ewh_fifo.sv``             flush arm                       every instance ties ``flush_i`` low
``ewh_h3_hash.sv``          ``make_matrix``                 constant function evaluated by the
                                                            elaborator for ``Matrix``
==========================  ==============================  ==========================================

Code that is never elaborated carries no points and needs no exclusion.
This is the case for the macro branch under ``EWH_ASAP7_MACROS`` in
``ewh_sram_1rw`` and ``ewh_regfile_1r1w``. No ``default`` arm of a full
``case`` statement is excluded at present.

Results
-------

The figures below come from the .ci/run of c46a7cd, which ran the 208 tests
of the test list once, on the coverage model.

================  =======  =====  =======  ==================
Measure           Covered  Total  Percent  Verdict
================  =======  =====  =======  ==================
Line              774      787    98.3     pass
Branch            1,021    1,036  98.6     pass
Cover-point bins  146      147    99.3     pass, 1 unreachable
================  =======  =====  =======  ==================

``full.drain_push_held`` is excluded as unreachable and was not hit
(section Unreachable bins). ``tag_scrub_cover.scrub_end.dropped_by_install``
is not hit and is listed as known, because tag_scrub_queued_install, the
test written for it, puts no install in a cycle in which a queued tag scrub
of its way waits (over its 48 offsets the scrub waited at most one cycle).
Every other group is hit in full, among them the six groups of the
tag checks, the tag scrub and way retirement, with ``tag_error_recurs``
reached by the retire_tag_stuck tests.

The least covered files, lines and branches together:

=============================  =======  =====  =======
File                           Covered  Total  Percent
=============================  =======  =====  =======
``ewh_mshr_respond.sv``        34       39     87.2
``ewh_wb_buffer.sv``           60       64     93.8
``ewh_lsu.sv``                 17       18     94.4
``ewh_load_pipe.sv``           83       87     95.4
``ewh_mshr_request.sv``        22       23     95.7
``ewh_scrub_queue.sv``         114      119    95.8
``ewh_scrub.sv``               43       44     97.7
``ewh_tx_mgr.sv``              86       88     97.7
``ewh_drain.sv``               102      104    98.1
``ewh_apb_regs.sv``            121      123    98.4
=============================  =======  =====  =======

The report lists ten files, and files past the tenth are not shown.

Mutants
-------

Of the seven rows of ``dv/mutants/mutants.tsv`` drawn on the lines of the
data scrub and the lost-word aborts (M63 to M69), six are killed and M68
is proved equivalent by eqy. M70 left the table with the hold path of the
scrub queue that it was drawn on. M68 is equivalent because the default
of ``new_source`` in ``ewh_scrub_queue`` is read only when a report has
replaced it. M65 and M69
in ``ewh_scrub`` are killed by ecc_scrub_load_stream within seconds, but
each needs a top-level build of its own, because no unit bench holds the
scrub. The rows M71 to M78 (the tag scrub, the retired-way table and the
tag checks) and M79 to M82 (the retire operation and the scrub queue) are
all killed by unit benches.
