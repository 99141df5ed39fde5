# Emiwarden-HTM

Emiwarden-HTM (ewh_l1d) is the L1 data cache of one two-thread core with hardware transactional memory.
It holds 64 KiB in 8 ways of 64-byte lines, keeps 16 misses in flight and tracks each thread's read and write sets in the tags, with two 1,024-bit signatures per thread for read sets that overflow.
Conflicts are resolved by requester-wins or by an older-wins policy with a bounded refusal budget, chosen at run time through APB.
A per-thread retry predictor can hold a thread's next transaction for a random back-off after it loses a conflict to another transaction.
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
 |   R/W, PLRU)     macros)        ewh_retry_pred x2, ewh_apb_regs  |
 |                                 ewh_signature x2                 |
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
| older-wins conflicts with refusal budgets, SnpRetry, SnpRefuse and Cancel, snoop and local | built, top-level tests, formal proof of the refusal bound on a tracker of 4 entries (Microarchitecture, section Age and fairness) |
| every abort cause registered with its epoch and applied a cycle after the decision, commit ordered before a conflict decided in its commit-point cycle | built, unit tests, formal proof of the transaction manager, top-level tests (hazard_snoop_commit, hazard_snoop_commit_older, abort_commit_load, abort_commit_drain and abort_commit_fill with their older-wins variants, abort_cycle_entries, abort_plain_work, abort_load_lookup, abort_stale_cancel, abort_two_causes) |
| requests of an aborted transaction keep their transactional flag and age | built, unit and top-level tests |
| read-set overflow: abort, or spill to two H3 1,024-bit filters, checked by snoops, stores and fills | built, top-level tests |
| age unit: 48-bit timestamps kept across conflict aborts, wrap-safe compare, one registered thread order for the load pipes, drain and fill path | built, top-level tests |
| per-thread way masks, capacity aborts limited to the write-set holders of the candidate ways | built, top-level tests |
| device (uncached) loads and stores | built, top-level tests, unit tests of the device-write path |
| per-thread retry predictor: outer BEGIN held after a conflict abort lost to a transactional winner, back-off from an LFSR in units of the thread's mean committed length, ACK with abandon, run and hint in every response, held counters | built, unit tests, formal proof of the hold bound, top-level tests (predictor_* and the random runs with `+predictor`); fairness target not met (known issues) |
| APB registers (ID, VERSION), per-thread commit and per-cause abort counters | built, top-level tests |
| reduced build (32 sets, 8 MSHR entries) for layout, `REDUCED=1` | built, lint, elab and top-level tests in CI |

## Measured results

Figures of the top-level tests come from `make test` on the RTL of this tree, with the seed of dv/tests/tests.list. Synthesis figures name the commit that was synthesized.

| figure | target | measured | measured by |
| --- | --- | --- | --- |
| load hit latency | 4 cycles | every hit 4 cycles | make test (perf_load_throughput_small, perf_load_throughput_full) |
| loads per cycle, random hits, store one cycle in four, 64-line set | 1.8 | 1.914 | make test (perf_load_throughput_small) |
| loads per cycle, random hits, store one cycle in four, 1,024 lines | 1.8 | 1.909 | make test (perf_load_throughput_full) |
| the same with a snoop of a line not held every 8 cycles at each core | 1.8 | 1.906 (1.912 without snoops in the same run, 1.910 expected from the claimed cycles) | make test (perf_load_throughput_snoops) |
| commit latency | 4 cycles | 2 cycles | make test (perf_tx_latency) |
| explicit and interrupt abort latency | 4 cycles | 3 and 2 cycles | make test (perf_tx_latency) |
| snoop conflict abort latency, snoop acceptance to abort response | none | 6 cycles | make test (hazard_snoop_commit) |
| fairness, one counter, budget 16, worst of 5 seeds: lowest over highest commit count | 0.8 | 0.921 (seed 63) | make test (fairness_single_16_1 to _5) |
| fairness, one counter, budget 16: most conflict aborts of one transaction | 16 | 5 | make test (fairness_single_16_1 to _5) |
| fairness, one counter, budget 1,024, worst of 5 seeds: commit ratio | 0.8 | 0.914 (seed 64) | make test (fairness_single_1024_1 to _5) |
| fairness, one counter, budget 1,024: most conflict aborts of one transaction | 16 | 5 | make test (fairness_single_1024_1 to _5) |
| fairness, every counter, budget 16: most conflict aborts of one transaction | 16 | 66, missed (known issues) | make test and make fairness (fairness_all_16_1 to _5) |
| fairness, every counter, budget 1,024: most conflict aborts of one transaction | 16 | 33, missed (known issues) | make test and make fairness (fairness_all_1024_1 to _5) |
| fairness with the retry predictor, one counter, budget 16, worst of 5 seeds: commit ratio and most conflict aborts | 0.8 and 16 | 0.856 (seed 63) and 4 | make test and make fairness (fairness_single_predictor_16_1 to _5) |
| fairness with the retry predictor, one counter, budget 1,024, worst of 5 seeds: commit ratio and most conflict aborts | 0.8 and 16 | 0.852 (seed 64) and 4 | make test and make fairness (fairness_single_predictor_1024_1 to _5) |
| fairness with the retry predictor, every counter, budget 16: commit ratio, most conflict aborts and lowest thread's commits | 0.8, 16 and 200 | 0.450 (seed 64), 13 (seed 63) and 58 (seed 64) in the 200,000-cycle window, ratio and floor missed (known issues) | make test and make fairness (fairness_all_predictor_16_1 to _5) |
| fairness with the retry predictor, every counter, budget 1,024: commit ratio, most conflict aborts and lowest thread's commits | 0.8, 16 and 200 | 0.446 (seed 65), 9 (seed 63) and 38 (seeds 62 and 63) in the 200,000-cycle window, ratio and floor missed (known issues) | make test and make fairness (fairness_all_predictor_1024_1 to _5) |
| one counter under requester wins, for contrast | none | 0.909 and 9 conflict aborts | make test (fairness_single_requester_wins) |
| load hit latency, loads per cycle, commit and abort latency with the retry predictor on | as above | every hit 4 cycles, 1.914 and 1.909 loads per cycle, commit 2 cycles, explicit and interrupt abort 3 and 2 cycles (these tests take no conflict abort, so no hold is drawn) | perf_load_throughput_small, perf_load_throughput_full and perf_tx_latency run with `+predictor` through dv/tests/run_tests.sh (no list holds these runs) |
| thread 0 capacity aborts, 24 KiB write sets with way masks while thread 1 streams 1 MiB | 0 | 0 (18 with shared ways, no target) | make test (isolation_way_masks, isolation_shared_ways) |
| cycles from the last of 16 stores to lines dirty before BEGIN to COMMIT acceptance | none | 46.9 mean, 52 most | make test (write_clean_commit) |
| cells after synthesis (tag array 83,991, MSHR 64,723, write-back buffer 39,396) | none | 382,304 | make synth (14bc6f1) |
| unit layouts: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | every unit | ewh_tx_mgr and ewh_apb_regs met on 9afa7e3 and ewh_signature on 5dc2594. ewh_store_buffer missed after two attempts and ewh_fabric once, in IO placement, and the others are not laid out on this RTL (known issues) | make pnr PNR_UNITS=<unit> |
| reduced netlist leaves reset with every control output known, from X under Icarus | every output | passed, 301,409 cells (9afa7e3) | make -C syn gate GATE_UNIT=ewh_l1d |
| reduced netlist passes one top-level test | smoke passes | not finished (known issues) | make -C syn gate-smoke GATE_ONE=1 REDUCED=1 |
| worst setup slack at 320 MHz, slow corner, after pre-placement buffering | 0 ps | -28.2 ps at one endpoint (load_req_ready_o[0]), missed (known issues); +84.1 ps on e3e15e1, before the drain kept its line until the write | make synth (14bc6f1) |
| RTL line and branch coverage (Verilator points) | 90% | 98.3% and 98.8% (572 of 582, 739 of 748) | make coverage |
| test plan cover points (covergroup bins) | every reachable bin | 110 of 110, 1 bin declared unreachable | make coverage |
| Murphi models of the messages and of the state-array pipeline | every run passes within five minutes | 7 of 7 runs pass, the longest 89 s. Three pipeline runs carry the kept lines of DR-34, and those with snoops or interrupts use requester wins | make model |
| mutants killed or proved equivalent (deliberate test bugs, dv/mutants/mutants.tsv) | every row | 49 rows: 45 killed, M39 and M47 proved equivalent by eqy, M22 and M36 waived and not run (known issues). M48 to M52 were drawn on the lines changed since 021d6db (the registered drain miss and the kept lines) | make mutants (dv/mutants/run.sh), in .ci/run |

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
| make fairness | the fairness runs at seeds 2 to 5 with the retry predictor on, and the every-counter runs at seeds 2 to 5 without it (outside CI; seed 1 of each runs in make test) |
| make synth, make pnr, make layouts | ASAP7 synthesis of the block, unit layouts and their table (outside CI), see doc/physical.rst |
| make -C syn gate, make -C syn gate-smoke | the synthesized netlist from X under Icarus and the smoke test on it, on every core or with GATE_ONE=1 on core 0 only (outside CI), see doc/physical.rst |

CI runs `.ci/run`, which runs `make lint test elab coverage formal mutants`, the reduced build's lint, elab and three top-level tests and `make cfg`, prints one line per check, counts the known failures below apart, and ends with the totals.
In CI the mutant runner takes the top-level and unit results of the same run as its unchanged runs, instead of running them a second time, when the tree and the test list have not changed since the builds began, and it leaves out the two waived rows. The CI run before that change took 7,065 s on 8 cores against a limit of 120 minutes. The run of 14bc6f1 took 93 minutes on the same machine, beside a synthesis, two layouts and fairness runs, and the run before it 45 minutes with nothing else running.
Tools come from the machine image (Verilator 5.052, slang, Yosys with read_slang, SymbiYosys); rumur comes from Debian's packages.

## Known issues

| issue | reason |
| --- | --- |
| The every-counter fairness runs miss the conflict-abort target and the 200-commit floor | With the retry predictor off, fairness_all_16_1 to _5 and fairness_all_1024_1 to _5 (every transaction increments all 8 counters) give up to 66 and 33 conflict aborts of one transaction against 16, and 14 to 47 commits for the lowest thread in the 200,000-cycle window, so the commit ratio (0.93 to 1.00) is no measurement. Every transaction needs all 8 lines, so transactions run one at a time and the oldest takes about 450 cycles for its 16 dependent accesses. A younger transaction waiting behind it aborts each time it is refused for good, and retries at once. The retry predictor is the mechanism for this workload (next row). |
| The retry predictor does not meet the fairness target on the every-counter workload | On this tree, with the predictor on at its reset values (K 5, HOLD_CAP 4,096), no transaction takes more than 13 conflict aborts and the one-counter runs meet the target on every seed (0.852 at worst), but over seeds 61 to 65 the every-counter runs give lowest over highest commit counts of 0.450 to 0.717 (budget 16) and 0.446 to 0.629 (budget 1,024), and the lowest thread commits only 58 to 81 and 38 to 46 transactions in the 200,000-cycle window (make test and make fairness). The cause is the capture effect of exponential back-off. It was found from runs of the RTL before the registered drain miss and the kept lines of DR-34, and the figures of the analysis below are from that RTL. A thread that commits begins its next transaction within 20 cycles, while each thread that lost a conflict sits out a hold that grows with its run, and a held thread holds no line, so the thread that just committed runs unopposed. At budget 16 and seed 61, all seven other threads were between a conflict abort and their next BEGIN at 600 of the 739 commits in the window, the mean time from a conflict abort to the next BEGIN was 851 to 1,081 cycles per thread against a mean committed length of 171 to 246 cycles, and 53% to 69% of each thread's commits followed its own previous commit directly (91 of the 131 of core 0 thread 0). The thread that has lost most often carries the oldest timestamp and would win at once, but it also draws the longest hold. The unit adds to the effect, because a thread that commits unopposed measures short transactions and then draws short holds (core 0 thread 0 averaged 171 cycles from BEGIN to commit, the others 187 to 246). Equal timestamps play no part (no BEGIN in the windows of seed 61 took the timestamp of another thread's transaction), and the workload is the same for every thread (the leading thread changes with the seed and the budget, and core 0 thread 0 leads only at budget 16, seed 61). A lower HOLD_CAP, written by the test (`+hold_cap`), trades commits for fairness. At seed 61 a cap of 1,024 gives ratios of 0.694 (budget 16) and 0.783 (budget 1,024), and a cap of 512 gives 0.833 and 0.889 with at most 13 conflict aborts, but the lowest thread then commits 50 and 32 transactions in the 200,000-cycle window against 76 and 47 at the reset cap. At that rate the 200-commit floor needs a window of about 800,000 cycles at budget 16 and 1,250,000 at budget 1,024. With a cap of 512, budget 16, seed 61 and an 800,000-cycle window (`+hold_cap=512 +window=800000 +max_cycles=2000000`), the run meets all three targets: ratio 0.901, lowest 219 and highest 243 commits, at most 13 conflict aborts of one transaction. That run takes about 20 minutes of CPU time, beyond what CI allows, and budget 1,024 and the other seeds were not run with a lower cap. No change of the RTL or of the reset values was made. |
| fairness_all_requester_wins fails its commit floor | The requester-wins contrast of the every-counter workload has no target, and requester wins gives no progress guarantee: one thread committed no transaction in the 200,000-cycle window (seed 61), so the run fails the 200-commit floor that every fairness run checks. In the CI run of 14bc6f1 it reached the 900 s wall-clock limit of one test before the end of its window, on a machine that also ran a synthesis and two layouts, so that run gave no figure. |
| Timing at 320 MHz misses by 28.2 ps at one output, and is shown before placement only | make synth on 14bc6f1, the RTL of this tree, leaves one failing endpoint after pre-placement buffering: load_req_ready_o[0] at -28.2 ps. The path starts at the thread of the drain's C2 operation, runs through the store buffer of that thread and back into the drain's write decision, and ends in the macro scheduler's load-port ready, which is an output of the block with 625 ps of output delay. e3e15e1, before the drain kept its line until the store is written and before a holder's abort cycle stopped its decisions, had no failing endpoint (+84.1 ps), and c28a3e0 failed by 63.8 ps over 307 endpoints. The path was not fixed in this tree. The whole block is not placed or routed, so wire delay after placement is not measured (doc/physical.rst). |
| Layout is unit by unit and partial | On 9afa7e3 ewh_tx_mgr and ewh_apb_regs meet every target (make pnr, doc/physical.rst), and ewh_signature did on 5dc2594. Input delays are taken from the clock at a flop of the design (syn/constraints.sdc), because the flops that drive a unit's inputs in the block sit on the same clock tree. ewh_store_buffer is a miss after two attempts and is not laid out again. Its layout of 021d6db routed globally without overflow and was stopped by hand at 40% of the second detailed-routing iteration with 9,811 router violations (10.4 GB, about 27 minutes an iteration), so no timing log was written. ewh_drain, ewh_fill, ewh_lsu and ewh_mshr were not laid out, because their RTL changed with the kept lines. ewh_fabric stopped in IO placement at 40% utilization (2,500 ports against 2,428 pin positions). syn/config.mk now gives it 30%, and its second layout passed global routing without a setup or hold violation and was still in detailed routing (2,432 router violations after the first iteration) when this was written. ewh_signature, ewh_snoop and ewh_wb_buffer were not started, because layouts run one at a time. The second ewh_age_fair layout was still in detailed routing when this was written, with 5 router violations after its sixth iteration (4,120 after the first) and no setup or hold violation after global routing. The reduced ewh_tag_array and ewh_mshr were not laid out on this RTL. |
| The top-level test on the netlist has not passed | make -C syn gate on the netlist of make synth REDUCED=1 of 9afa7e3 (301,409 cells, ASAP7 cell models and the macro models of syn/) leaves reset with every output known except the payloads that doc/interface.rst leaves undefined while their valid is low, and none of those is X under a high valid, as did the netlist of 021d6db. make -C syn gate-smoke with GATE_ONE=1 and REDUCED=1 (core 0 on the netlist) did not finish. Its Verilator build stays in verilation at about 3.1 GB for its first 30 minutes on the shared machine and was stopped twice on the 021d6db netlist when the available memory fell below 4 GB. The build on the 9afa7e3 netlist was still in verilation after 40 minutes, at 8.1 GB, when this was written. None of them reached the C++ compile, so whether that option builds is not known. |
| The pipeline model is cut down | The model carries the registered aborts of the load, drain, fill, snoop and interrupt decisions, and the lines kept for a winner's retry (DR-34) in three runs of their own, which leave out older wins with snoops or interrupts (they outran five minutes) and do not tell the winner's operations apart. Each run loads from one thread only, the snoop run has no interrupts (it outran five minutes with them), and budgets never run out by time. Explicit, capacity, nesting and disallowed-access causes, Cancel, the ranking of causes, the abort response and its latency, two loads accepted in one cycle and a load beside a transactional drain write are left out (doc/models.rst). The message model checks that the oldest transaction commits within a bound of 6 coherent requests, but a transaction beaten by a plain request or an interrupt is not required to commit. |
| Equal timestamps are ordered by core and thread | Threads that begin in the same cycle keep tied timestamps through their conflict retries, so the lower core, then thread 0, wins every conflict between them until one commits. In the every-counter runs at seed 61 this happens only at the start (three threads took the same timestamp in cycle 59), and no BEGIN in the measurement window took the timestamp of another thread's transaction, so ties are not a cause of the spread. |
| A response held on a stalled port could outlive eight aborts | The MSHR response registers compare a 3-bit epoch, so a response held across eight aborts of its thread would look live again. Found by reading; the load response ports are never stalled by the core. |
| Mutants M22 and M36 are waived | M36 is equivalent by inspection (c2_waits_q is read only with c2_valid_q), but eqy leaves partitions undecided because c2_valid_q reaches them through the output wb_lookup_o. M22 is an out-of-range select that Verilator does not model as X. A run of the whole table (make mutants, .ci/run) does not run the two waived rows, because they pass whatever their outcome and a survivor costs a run of the whole suite; `dv/mutants/run.sh M22 M36` runs them. M39 and M47 are proved equivalent by eqy. M23 left the table because its line is gone from the rewritten abort path of ewh_tx_mgr. |
| Snoops claim the four line macros even when the line misses | With a snoop of a missing line every 8 cycles at each core, loads per cycle fall from 1.912 to 1.906, which the claimed cycles explain (make test, perf_load_throughput_snoops), so the claim was kept. |
| A winning load's line is let go when its own thread aborts | A load that aborts the other thread keeps the line until the same load returns data or has its miss taken. The core may drop a load that is replayed while its thread is in the aborted state, so the line is also let go when the winning thread aborts (corner_same_core_conflict_2, seed 111, hung without this). The aborted thread can then take one more conflict abort from the same load after the winner's ACK. A core that never sends a replayed load again, outside the aborted state, would keep the line from the other thread's transactional accesses, which doc/interface.rst forbids. |
| Abort-cycle entries are not aligned for every source | abort_cycle_entries, abort_cycle_entries_device, abort_cycle_entries_capacity and abort_cycle_ownership present a store and a nested BEGIN in the abort cycle of the snoop, load-pipe, drain, fill, interrupt, device-load and capacity aborts, and an ownership request falling due in it for the snoop, load-pipe, drain, fill and interrupt aborts. In the drain case the abort is decided by the other thread's store write, which waits behind a store whose fill the test holds, because a lookup of the other thread would need the one store port in the cycle of the entry's store. The entry's lookup then asks for the control port in the cycle of that write and wins the round-robin unless a lookup of the victim was served in the cycle before, so abort_cycle_ownership aligns 3 of its 9 drain attempts (seed 83 and 8 other seeds), each of them with such a lookup. The ownership request of the device-load and capacity aborts, and every entry of the Cancel and device-store aborts, have no case. An abort by the thread's own ABORT or eighth BEGIN cannot meet a store or BEGIN in its abort cycle, because the core presents nothing else on the thread while its command awaits a response. |
