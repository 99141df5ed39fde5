# Emiwarden-HTM

Emiwarden-HTM (ewh_l1d) is the L1 data cache of one two-thread core with hardware transactional memory.
It holds 64 KiB in 8 ways of 64-byte lines, keeps 16 misses in flight and tracks each thread's read and write sets in the tags, with two 1,024-bit signatures per thread for read sets that overflow.
Conflicts are resolved by requester-wins or by an older-wins policy with a bounded refusal budget, chosen at run time through APB.
The core and the L2 home node are outside the block and are modelled in the testbench.

```
              core (2 threads)
   load 0   load 1   store   tx cmd/rsp   irq
     |        |        |         |         |
 +---v--------v--------v---------v---------v-----------------------+
 |  ewh_lsu: load pipes C0..C4, macro and control-port scheduler    |
 |     |            |               |                               |
 |  ewh_tag_array  ewh_data_array  ewh_store_buffer x2 -> ewh_drain |
 |  (tags, MESI,   (16 SRAM        ewh_tx_mgr x2, ewh_age_fair      |
 |   R/W, PLRU)     macros)        ewh_signature x2, ewh_apb_regs   |
 |     |                                                             |
 |  ewh_mshr + ewh_fill    ewh_wb_buffer    ewh_snoop               |
 |        \                    |             /                       |
 |         +------------- ewh_fabric -------+                        |
 +--------------------------------|-----------------------------------+
        request  snoop  response out/in  data out/in (256 bit)
                         L2 home node
```

## Features

| feature | state |
| --- | --- |
| two load ports, one 16-byte store port, thread ID on every request | built, top-level tests |
| 4-cycle load hits, bank-conflict replay through macro claims at acceptance | built, top-level tests |
| store-to-load forwarding per byte from the thread's own store buffer | built, top-level tests |
| MESI with the directory home node, 16 misses in flight with merging | built, top-level tests |
| write-back buffer with WriteClean copies of lines dirty before a transaction | built, top-level tests |
| BEGIN, COMMIT, ABORT, ACK with nesting flattened to depth 7 | built, top-level tests |
| requester-wins conflicts, snoop and local (two threads of one core) | built, top-level tests |
| read-set overflow: abort, or spill to two H3 1,024-bit filters | built, top-level tests |
| age unit: 48-bit timestamps kept across conflict aborts, wrap-safe compare | built, top-level tests |
| refusal tracker (8 entries, budget 16 to 1,024 cycles) | built, formal proof; not yet used by the conflict decisions |
| older-wins conflict decisions | not built (register field only) |
| per-thread way masks | built in victim choice; no top-level test |
| device (uncached) loads and stores | built; no dedicated top-level test |
| APB registers, per-thread commit and per-cause abort counters | built, top-level tests |

## Measured results

| figure | target | measured | measured by |
| --- | --- | --- | --- |
| load hit latency | 4 cycles | every hit 4 cycles | make test (perf_load_throughput_small, perf_load_throughput_full) |
| loads per cycle, random hits, store one cycle in four, 64-line set | 1.8 | 1.916 | make test (perf_load_throughput_small) |
| loads per cycle, random hits, store one cycle in four, 1,024 lines | 1.8 | 1.907 | make test (perf_load_throughput_full) |
| commit latency | 4 cycles | 1 cycle | make test (perf_tx_latency) |
| explicit and interrupt abort latency | 4 cycles | 1 cycle | make test (perf_tx_latency) |
| lowest over highest commit count, 8 threads on 8 counters | 0.8 | 0.825 | make test (fairness_older_wins), see known issues |
| most conflict aborts of one transaction | 16 | 9 | make test (fairness_older_wins), see known issues |
| isolation with way masks | no capacity abort | not measured | none |
| RTL line and branch coverage (Verilator points) | 90% | see doc/coverage.rst | make coverage |
| test plan cover points (covergroup bins) | every bin | see doc/coverage.rst | make coverage |

## Documents

| document | contents |
| --- | --- |
| doc/interface.rst | ports, protocols, registers and the outcome wherever requests meet |
| doc/microarchitecture.rst | units, pipelines, arrays and macros |
| doc/models.rst | the Murphi models of the fabric protocol and the state-array pipeline |
| doc/design_review.rst | findings of the design review, their fixes and the tests that cover them |

## Building and testing

| target | what it runs |
| --- | --- |
| make lint | Verilator -Wall and slang on the shipped build |
| make test | unit testbenches under dv/unit and the top-level tests under dv |
| make elab | Yosys (read_slang) elaboration: no latch, loop, undriven or multiply driven net |
| make coverage | line, branch and cover-point coverage of the top-level suite |
| make formal | SymbiYosys proofs and their Verilator runs |
| make mutants | the 30 planted faults of dv/mutants/mutants.tsv, each against its test |
| make model | the Murphi models with rumur (outside CI) |
| make synth, make pnr | ASAP7 synthesis of the block and unit layouts (outside CI), see doc/physical.rst |

CI runs `.ci/run`, which runs `make lint test elab coverage formal mutants`, prints one line per check, counts the known failures below apart, and ends with the totals.
Tools come from the machine image (Verilator 5.052, slang, Yosys with read_slang, SymbiYosys); rumur comes from Debian's packages.

## Known issues

| issue | reason |
| --- | --- |
| Older-wins conflict decisions are not built | The snoop unit, load pipes and drain resolve every conflict as requester-wins, whatever the policy register says. The refusal tracker in ewh_age_fair is built and formally proven but unused, and only the fill path compares ages. |
| dr7_tracker_full and older_wins_same_core fail | Both exercise older-wins, which is not built; two writers of one line abort each other until the cycle limit. |
| fairness_older_wins, dr6_looping_holder and sr_age_wrap_older_wins pass without refusals | With older-wins not built they run requester-wins resolution (0 refusals), so their fairness figures say nothing about older-wins. |
| reset_first_cycle fails | The test expects transfers in the cycle after the one the specification (Interface, section Reset) names as the first cycle after reset. The design follows the specification; the test's count is disputed and not yet settled. |
| dr11_commit_full_buffer fails | Transactional stores are written as soon as their line is owned, so few stores remain at the commit point and the test's own check that a snoop met a committed drain is not reached by its stimulus. |
| W beside another thread's signature entry after a fill | A transactional ReadUnique fill that installs into a new way checks the other thread's R and W bits but not its signature, so in spill mode a line whose read-set entry was spilled can get the other thread's W bit. A serializability failure is possible; no test shows it yet. |
| A plain fill with no evictable way aborts every active transaction of the core | Including a thread that holds no line in that set (seen with tx_capacity_abort at seed 402, not in the list). The specification states this rule; it weakens isolation. |
| Way masks and device accesses have no dedicated top-level test | The isolation target (24 KiB write set while the other thread streams 1 MiB) is not measured. |
| 32 of the 102 cover-point bins are not hit | Eight conflict-table cells need the older-wins decisions. The others need stimulus that no test gives: way-mask mode, aborts other than conflicts under older wins, signature hits and a full write-back buffer. dv/coverage/known.txt names each bin, and make coverage reports them as KNOWN. |
| Mutants M22 and M23 are waived | M23 is equivalent by inspection and M22 is an out-of-range select that Verilator does not model as X; neither is proved with eqy. |
| Full-size synthesis timing is not reported | make synth runs the flow, but its ABC step did not finish within this work; no slack figure exists. ewh_tag_array (about 69,000 cells) and ewh_mshr (about 81,000 generic cells) are too large for the unit-by-unit layout, and only ewh_tx_mgr has been laid out. The gate-level Icarus check has not been run. |
| Reduced-size configurations do not elaborate | The package fixes the set, way and thread widths, so pnr cannot run the whole block at a smaller Cfg. |
| Snoops claim the four line macros even when the line misses | This costs load bandwidth under heavy snoop traffic; the throughput figures above had no snoops. |
| Liveness is not model-checked | The Murphi models check deadlock freedom on bounded programs; rumur's liveness check did not finish at this size (doc/models.rst). |
| WriteClean copies are taken one at a time | Each waits for a home round trip, so with 16 transactional stores to lines dirty before BEGIN the COMMIT is accepted about 150 cycles after the last store (the commit itself still completes in 1 cycle). |
| ewh_tx_mgr has a combinational path from the command input to the commit pulse | It meets timing in the unit layout (ewh_tx_mgr, +624 ps at the slow corner), but it crosses from a port into the whole block; it has not been timed in the full block. |
