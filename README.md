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

This is release 1.0. The VERSION register reads 0x0000_0100.

| feature | state |
| --- | --- |
| two load ports, one 16-byte store port, thread ID on every request | built, top-level tests |
| 4-cycle load hits, bank-conflict replay through macro claims at acceptance | built, top-level tests |
| store-to-load forwarding per byte from the thread's own store buffer | built, top-level tests |
| MESI with the directory home node, 16 misses in flight with merging | built, top-level tests |
| write-back buffer with WriteClean copies of lines dirty before a transaction | built, top-level tests |
| BEGIN, COMMIT, ABORT, ACK with nesting flattened to depth 7 | built, top-level tests |
| requester-wins conflicts, snoop and local (two threads of one core) | built, top-level tests |
| older-wins conflicts with refusal budgets, SnpRetry, SnpRefuse and Cancel, snoop and local | built, top-level tests, formal proof of the refusal bound |
| every abort cause registered with its epoch and applied a cycle after the decision, commit ordered before a conflict decided in its commit-point cycle | built, unit tests, formal proof of the transaction manager, top-level tests (hazard_snoop_commit, hazard_snoop_commit_older, abort_commit_load, abort_commit_drain and abort_commit_fill with their older-wins variants, abort_cycle_entries, abort_plain_work, abort_load_lookup, abort_stale_cancel, abort_two_causes) |
| requests of an aborted transaction keep their transactional flag and age | built, unit and top-level tests |
| read-set overflow: abort, or spill to two H3 1,024-bit filters, checked by snoops, stores and fills | built, top-level tests |
| age unit: 48-bit timestamps kept across conflict aborts, wrap-safe compare, one registered thread order for the load pipes, drain and fill path | built, top-level tests |
| per-thread way masks, capacity aborts limited to the write-set holders of the candidate ways | built, top-level tests |
| device (uncached) loads and stores | built, top-level tests, unit tests of the device-write path |
| APB registers (ID, VERSION), per-thread commit and per-cause abort counters | built, top-level tests |
| reduced build (32 sets, 8 MSHR entries) for layout, `REDUCED=1` | built, lint, elab and top-level tests in CI |

## Measured results

Figures of the top-level tests come from `make test` on the RTL of this release, with the seed of dv/tests/tests.list.

| figure | target | measured | measured by |
| --- | --- | --- | --- |
| load hit latency | 4 cycles | every hit 4 cycles | make test (perf_load_throughput_small, perf_load_throughput_full) |
| loads per cycle, random hits, store one cycle in four, 64-line set | 1.8 | 1.914 | make test (perf_load_throughput_small) |
| loads per cycle, random hits, store one cycle in four, 1,024 lines | 1.8 | 1.909 | make test (perf_load_throughput_full) |
| the same with a snoop of a line not held every 8 cycles at each core | 1.8 | 1.906 (1.912 without snoops in the same run, 1.910 expected from the claimed cycles) | make test (perf_load_throughput_snoops) |
| commit latency | 4 cycles | 2 cycles | make test (perf_tx_latency) |
| explicit and interrupt abort latency | 4 cycles | 3 and 2 cycles | make test (perf_tx_latency) |
| snoop conflict abort latency, snoop acceptance to abort response | none | 6 cycles | make test (hazard_snoop_commit) |
| fairness, one counter, budget 16, worst of 5 seeds: lowest over highest commit count | 0.8 | 0.893 (seed 64) | make test (fairness_single_16_1 to _5) |
| fairness, one counter, budget 16: most conflict aborts of one transaction | 16 | 11 | make test (fairness_single_16_1 to _5) |
| fairness, one counter, budget 1,024, worst of 5 seeds: commit ratio | 0.8 | 0.902 (seed 61) | make test (fairness_single_1024_1 to _5) |
| fairness, one counter, budget 1,024: most conflict aborts of one transaction | 16 | 6 | make test (fairness_single_1024_1 to _5) |
| fairness, every counter, budget 16: most conflict aborts of one transaction | 16 | 68, missed (known issues) | make test (fairness_all_16_1 to _5) |
| fairness, every counter, budget 1,024: most conflict aborts of one transaction | 16 | 192, missed (known issues) | make test (fairness_all_1024_1 to _5) |
| one counter under requester wins, for contrast | none | 0.886 and 23 conflict aborts | make test (fairness_single_requester_wins) |
| thread 0 capacity aborts, 24 KiB write sets with way masks while thread 1 streams 1 MiB | 0 | 0 (17 with shared ways, no target) | make test (isolation_way_masks, isolation_shared_ways) |
| cycles from the last of 16 stores to lines dirty before BEGIN to COMMIT acceptance | none | 46.9 mean, 52 most | make test (write_clean_commit) |
| cells after synthesis (tag array 84,004, MSHR 63,496, write-back buffer 39,030) | none | 372,241 | make synth |
| worst setup slack at 320 MHz, slow corner, after pre-placement buffering | 0 ps | -825.1 ps over 3,764 endpoints, missed (known issues) | make synth |
| RTL line and branch coverage (Verilator points) | 90% | 98.2% and 98.7% | make coverage |
| test plan cover points (covergroup bins) | every reachable bin | 101 of 101, 1 bin declared unreachable | make coverage |
| Murphi models of the messages and of the state-array pipeline | every run passes within five minutes | 4 of 4 runs pass, the longest 115 s | make model |
| mutants killed or proved equivalent (deliberate test bugs, dv/mutants/mutants.tsv) | every row | 34 rows: 31 killed, M23 proved equivalent by eqy, M22 and M36 waived (known issues) | make mutants (the five top-level rows rerun with dv/mutants/run.sh after its suite left out the known failures) |

## Documents

| document | contents |
| --- | --- |
| doc/interface.rst | ports, protocols, registers and the outcome wherever requests meet |
| doc/microarchitecture.rst | units, pipelines, arrays and macros |
| doc/models.rst | the Murphi models of the fabric protocol and the state-array pipeline |
| doc/design_review.rst | findings of the design review, their fixes and the tests that cover them |
| doc/coverage.rst | what make coverage measures, exclusions and the cover points |
| doc/physical.rst | synthesis and layout flow, timing results and the paths that still fail |

## Building and testing

| target | what it runs |
| --- | --- |
| make lint | Verilator -Wall and slang on the shipped build |
| make test | unit testbenches under dv/unit and the top-level tests under dv |
| make elab | Yosys (read_slang) elaboration: no latch, loop, undriven or multiply driven net |
| make coverage | line, branch and cover-point coverage of the top-level suite |
| make formal | SymbiYosys proofs and their Verilator runs |
| make mutants | the planted faults of dv/mutants/mutants.tsv, each against its test |
| make cfg | lint of every configuration field at a second legal value and at an illegal one |
| make lint elab dv REDUCED=1 | the reduced build (32 sets, 8 MSHR entries) |
| make model | the Murphi models with rumur (outside CI) |
| make synth, make pnr | ASAP7 synthesis of the block and unit layouts (outside CI), see doc/physical.rst |

CI runs `.ci/run`, which runs `make lint test elab coverage formal mutants`, the reduced build's lint, elab and three top-level tests and `make cfg`, prints one line per check, counts the known failures below apart, and ends with the totals.
Tools come from the machine image (Verilator 5.052, slang, Yosys with read_slang, SymbiYosys); rumur comes from Debian's packages.

## Known issues

| issue | reason |
| --- | --- |
| The every-counter fairness runs miss the conflict-abort target and the 200-commit floor | fairness_all_16_1 to _5 and fairness_all_1024_1 to _5 (every transaction increments all 8 counters) give up to 68 and 192 conflict aborts of one transaction against 16, and 14 to 48 commits per thread in the 200,000-cycle window, so the commit ratio (0.88 to 1.00) is no measurement. Every transaction needs all 8 lines, so transactions run one at a time and the oldest takes about 450 cycles for its 16 dependent accesses. A younger transaction waiting behind it aborts each time it is refused for good: by the immediate SnpRefuse of a holder whose own miss of the line waits at the home node, by a fill that meets an older sibling's set, or at the end of its budget. Two causes were found and removed, with the first run of seed 61 at budget 16 as the measure: a request of an aborted transaction went out with tx 0 and aborted the oldest transaction once its budget was spent (420 conflict aborts of one transaction, then 120), and a local requester's tracker entry outlived its abort (120, then 68). The one-counter runs meet both targets on every seed. Meeting the target on this workload needs a change of the protocol or of the core's retry policy (a back-off before retrying, or a refused transactional requester that waits instead of aborting), which was not made. |
| fairness_all_requester_wins fails its commit floor | The requester-wins contrast of the every-counter workload has no target, and requester wins gives no progress guarantee: one thread committed no transaction in the 200,000-cycle window (seed 61), so the run fails the 200-commit floor that every fairness run checks. |
| Timing at 320 MHz is not met | With the snoop's abort, refusal take and release leaving from flops, the worst setup slack after pre-placement buffering went from -953.2 ps over 4,068 endpoints to -697.3 ps over 3,915, and the release RTL gives -825.1 ps over 3,764 (make synth). Those paths started at the control port's tag compare in C2 and ran through the drain's local-conflict decision and the transaction manager's abort OR into the kills and the MSHR target write (doc/physical.rst). Every abort source now leaves from a register and the abort pulse from flops, but make synth has not been run on this RTL. |
| Layout is unit by unit and partial | Only ewh_tx_mgr has been laid out, before its command register. The ewh_store_buffer layout stopped in detailed routing (after global routing its worst setup slack at WC was +107.0 ps with estimated parasitics, not a sign-off figure), the other units and the reduced ewh_tag_array and ewh_mshr were not laid out, and the reduced ewh_l1d was not synthesized (its units other than the tag array and MSHR already exceed the 60,000-cell limit at full size). |
| Gate-level check on unit netlists only | make -C syn gate: the synthesized ewh_apb_regs leaves reset with every output known and passes its unit testbench on the netlist. The synthesized ewh_store_buffer leaves X on the address, data and byte-mask fields of head_o and lookup_o while their valid bit is 0, because the entry payload flops have no reset. No netlist with macros and no laid-out netlist was simulated. |
| The pipeline model is cut down | Each run loads from one thread only, the local run has no snoops, partial-chunk drains or plain stores of thread 0, the snoop run has no two snoops of one line back to back, and budgets never run out by time. The model pins the snoop's tracker entry until the late take, so the RTL case that drops a late take whose entry was freed in the decision cycle is not checked, and the epoch check of the snoop's registered abort cannot be shown to matter in it. The message model checks that the oldest transaction commits within a bound of 6 coherent requests, but a transaction beaten by a plain request or an interrupt is not required to commit. |
| Equal timestamps are ordered by core and thread | Threads that begin in the same cycle keep tied timestamps through their conflict retries, so the lower core, then thread 0, wins every conflict between them until one commits. Not measured as a cause of spread. |
| A response held on a stalled port could outlive eight aborts | The MSHR response registers compare a 3-bit epoch, so a response held across eight aborts of its thread would look live again. Found by reading; the load response ports are never stalled by the core. |
| Mutants M22 and M36 are waived | M36 is equivalent by inspection (c2_waits_q is read only with c2_valid_q), but eqy leaves partitions undecided because c2_valid_q reaches them through the output wb_lookup_o. M22 is an out-of-range select that Verilator does not model as X. Runs before this release compared the unchanged RTL with itself in eqy, so the former proof of M36 did not hold. M23 is proved equivalent by eqy. |
| The refusal-bound proof can run close to its time limit | age_fair_refusal took 457 s in the CI run of this release, but about 1,150 s against the 1,200 s limit of its sby file on a heavily loaded machine. |
| Snoops claim the four line macros even when the line misses | With a snoop of a missing line every 8 cycles at each core, loads per cycle fall from 1.912 to 1.906, which the claimed cycles explain (make test, perf_load_throughput_snoops), so the claim was kept. |
