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
| snoop conflict aborts from a register a cycle after the decision, commit ordered before a snoop decided in its commit-point cycle | built, top-level tests (hazard_snoop_commit, hazard_snoop_commit_older), pipeline model |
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
| explicit and interrupt abort latency | 4 cycles | 2 and 1 cycles | make test (perf_tx_latency) |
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
| cells after synthesis | none | 383,207 | make synth (registered snoop abort, before the MSHR, tag-array and tracker changes) |
| worst setup slack at 320 MHz, slow corner, after pre-placement buffering | 0 ps | -697.3 ps over 3,915 endpoints, missed (known issues) | make synth (same RTL as the row above) |
| RTL line and branch coverage (Verilator points) | 90% | COVERAGE_LINE | make coverage |
| test plan cover points (covergroup bins) | every reachable bin | COVERAGE_BINS | make coverage |
| mutants killed or proved equivalent | every row | MUTANTS | make mutants |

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
| fairness_older_wins and fairness_older_wins_1024 miss the commit-ratio target | The conflict-abort target is met, the commit ratio is not (figures above). Every conflict was checked to go to the older side. The home node serves one request per line, so an older holder's own upgrade waits behind every younger request that it refuses. The immediate SnpRefuse of a holder whose own miss of the line is in the MSHR file (Interface, section Snoop answers) removed the waits of a whole budget and the long abort runs, but not the spread of commit counts, whose cause is not known. The ratio is taken when the first thread finishes its 40 transactions, and on requester-wins the same measure ranged from 0.600 to 0.825 over six seeds. |
| Timing at 320 MHz is not met | After two rounds of pipelining the worst setup slack after pre-placement buffering is -914.6 ps over 3,916 endpoints. Every failing path starts at the snoop unit's C2 decision and ends where its abort lands in the same cycle (MSHR target marks, refusal tracker, drain, load pipes). doc/physical.rst lists them. The figure predates the immediate refusal, which has not been synthesized. |
| Layout is unit by unit and partial | Only ewh_tx_mgr has been laid out, before its command register. The reduced build has not been run through the flow, and the gate-level check of the synthesized netlist has not been run. |
| The pipeline model is cut down and the message model lacks the immediate refusal | The pipeline model fits five minutes only with one load pipe, budgets that never run out by time and no non-transactional snoops, and it checks no liveness. The message model's liveness check is the weak form (the oldest transaction can always still end). Neither model has the immediate SnpRefuse of a holder whose own miss waits at the home node. |
| A request's tx flag is fixed when it enters the MSHR output register | A transaction that aborts while its request waits there or in the fabric queue still sends tx 1. The effect found is a Cancel of a dead entry, which only ends the entry. |
| A local requester's tracker entry outlives its abort | The entry is freed by the holder's commit or the access performed. A requester that aborts and never retries keeps the entry until the holder commits, and meanwhile the entry counts against the 8. Found by reading; no test shows a requester treated as out of budget for it. |
| The refusal monitor times remote refusals only | Local refusals show as replays and retries at the ports, which the monitor cannot tell from other replays. It also frees a requester's budget at a commit of either thread of the holder core, which is looser than the specification. |
| One cover-point bin is not hit | wb_full_cover.full.drain_push_held: the drain pushes a WriteClean only while two write-back entries are free, so its push is never held (dv/coverage/known.txt). |
| Mutants M22 and M23 are waived | M23 is equivalent by inspection and M22 is an out-of-range select that Verilator does not model as X; neither is proved with eqy. M36 is proved equivalent by eqy in every run. |
| ewh_drain is over the split size | It has about 800 lines of logic against the house limit of about 600; the device-write path should move to a module of its own. |
| Two lowest-set-bit helpers remain | ewh_mshr_respond and ewh_rr_arb keep their own, beside the shared ewh_find_first. |
| Snoops claim the four line macros even when the line misses | This costs load bandwidth under heavy snoop traffic; the throughput figures above had no snoops. |
