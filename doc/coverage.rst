Code coverage
=============

Code coverage is measured on the top-level testbench with Verilator's line
and branch coverage. The testbench is built a second time, from the same
sources and with the same flags as the top-level test, with
``--coverage-line`` and ``--coverage-user`` added. Toggle coverage is not
used. The sources and flags are read from ``dv/Makefile`` when the build
starts, so the two builds cannot drift apart.

``make coverage`` runs ``make -C dv/coverage all``. Every test of the test
list runs with its own seed and plusargs, as in ``make test``, and writes
its own coverage data file. Tests on the known-failures list run as well,
and a failing test still contributes the points it reached before it
stopped. The data files are merged with ``verilator_coverage``, which also
writes the annotated sources. The figures are then computed over the files
under ``rtl/`` only, after the exclusions below.

=========  ========================  =========================================
Variable   Default                   Meaning
=========  ========================  =========================================
``BUILD``  ``/work/build/coverage``  build folder for the model, logs and data
``JOBS``   8                         tests run in parallel
``TESTS``  ``dv/tests/tests.list``   test list (name, seed, plusargs)
=========  ========================  =========================================

The build folder holds ``merged.dat`` (all tests), ``merged.info`` (the same
data for lcov), ``annotated/`` (each source with its counts, a point never
reached marked ``%000000``), ``missed.txt`` (every point never reached, by
file and line) and ``logs/``.

Measures
--------

Verilator places a line point on each statement block (a process body, an
``if`` or ``else`` arm, a ``case`` arm) and a branch point on each arm of an
``if``, including the implicit ``else``, and of a conditional operator. A
point counts as covered when any instance of its module reaches it once, so
the figures are per source line, not per instance. Cover points are the
covergroup bins and ``cover property`` statements of the testbench and the
RTL.

Each measure passes at 90% or more. A measure without points cannot be
computed and fails. The report prints one line per measure and ends with
the count of measures passed and failed, and ``make coverage`` fails unless
every measure passes.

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

Exclusions
----------

``dv/coverage/exclusions.txt`` lists every exclusion on a line of its own:
a file pattern, the lines and the reason. The lines are a range (``N`` or
``N-M``) or a preprocessor condition (``ifndef:SYNTHESIS``). A range carries
a word after a slash that its first line must contain, so a range left
behind by an edit of the file is reported as stale and not applied. Code is
excluded only when it cannot be reached by design or belongs to a feature
that is later work, never to reach the target.

==========================  ==============================  ======  ==========================================
File                        Lines                           Points  Reason
==========================  ==============================  ======  ==========================================
``rtl/*.sv``                ```ifndef SYNTHESIS`` regions   74      assertion-only code, whose failure arms
                                                                    are reached only by a design fault
``ewh_age_fair.sv``         refusal tracker                 64      older-wins refusal is later work, and
                                                                    every agent ties its query and release
                                                                    ports to zero
``ewh_fifo.sv``             flush arm                       2       every instance ties ``flush_i`` low
``ewh_h3_hash.sv``          ``make_matrix``                 3       constant function evaluated by the
                                                                    elaborator for ``Matrix``
==========================  ==============================  ======  ==========================================

Code that is never elaborated carries no points and needs no exclusion.
This is the case for the macro branch under ``EWH_ASAP7_MACROS`` in
``ewh_sram_1rw`` and ``ewh_regfile_1r1w``. No ``default`` arm of a full
``case`` statement is excluded at present.

Results
-------

The figures below were measured with ``make coverage`` on a test list of 39
tests, 36 of which passed (the other three are known failures). The whole run (build, tests on 8 jobs and report)
took about four minutes on 8 cores.

================  =======  =====  =======  =======
Measure           Covered  Total  Percent  Verdict
================  =======  =====  =======  =======
Line              444      455    97.6     pass
Branch            567      578    98.1     pass
Cover points      0        0      none     fail
================  =======  =====  =======  =======

The testbench has no covergroup or ``cover property`` yet, so the cover
points cannot be computed and that measure fails.

The least covered files, lines and branches together:

=========================  =======  =====  =======
File                       Covered  Total  Percent
=========================  =======  =====  =======
``ewh_mshr_respond.sv``    30       35     85.7
``ewh_wb_buffer.sv``       63       68     92.6
``ewh_load_pipe.sv``       55       59     93.2
``ewh_tx_mgr.sv``          63       66     95.5
``ewh_mshr.sv``            126      129    97.7
``ewh_fill.sv``            73       74     98.6
``ewh_drain.sv``           123      124    99.2
``ewh_age_fair.sv``        15       15     100.0
``ewh_apb_regs.sv``        46       46     100.0
``ewh_fabric.sv``          55       55     100.0
=========================  =======  =====  =======

The points never reached, apart from the ``return`` arms above:

====================  ===================================================
File                  Case not reached
====================  ===================================================
``ewh_wb_buffer``     a snoop that matches a push of the same cycle, a
                      snoop that marks older entries stale, two pushes of
                      one line in one cycle
``ewh_mshr``          a send held by a same-cycle write-back push of its
                      line, a cancel of a request whose thread is in a
                      transaction
``ewh_mshr_respond``  a fill response with neither load response slot free
``ewh_tx_mgr``        an acknowledge while a transaction runs without a
                      pending abort, a COMMIT, ABORT or acknowledge to an
                      idle thread
``ewh_fill``          a fill that loses to a holder (draining, or older
                      under older-wins)
``ewh_drain``         a commit copy with the write-back buffer full
====================  ===================================================
