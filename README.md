# Emiwarden-HTM

Emiwarden-HTM (ewh_l1d) is the L1 data cache of one two-thread core with hardware transactional memory.
It holds 64 KiB in 8 ways of 64-byte lines, keeps 16 misses in flight and tracks each thread's read and write sets in the tags, with two 1,024-bit signatures per thread for read sets that overflow.
Tags and data carry SECDED codes, and a word whose data is lost travels as a poisoned word between the cache, the core and the home node.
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
 |  (tags, MESI,   (32 SRAM        ewh_tx_mgr x2, ewh_age_fair      |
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

This is release 1.2. The VERSION register reads 0x0000_0102.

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
| per-thread retry predictor: outer BEGIN held after a conflict abort lost to a transactional winner, back-off from an LFSR in units of the thread's mean committed length, ACK with abandon, run and hint in every response, held counters | built, unit tests, formal proof of the hold bound, top-level tests (predictor_* and the random runs with `+predictor`); fairness target met on five seeds at both budgets |
| APB registers (ID, VERSION), per-thread commit and per-cause abort counters | built, top-level tests |
| SECDED codes: a Hsiao code over each 64-bit word and its poison bit in 16 check macros beside the data macros, and 7 check bits per tag in one more register file per tag copy, encoded on every write | built, unit test of the codec, formal proofs of both codes at full width, top-level tests (ecc_*) |
| data correction where a word is used: the load port in C3 (hits still return in 4 cycles), the drain's read-merge-write, evictions, WriteClean copies and snoop data | built, unit tests (lsu, store_buffer, mshr), top-level tests (ecc_corrected_load_port0, ecc_corrected_load_port1, ecc_flip_coherence_random, ecc_flip_tx_random) |
| poison: load status error for a plain load of a lost word, abort with cause error for a transactional one, poison per word on both fabric data channels, stores of all 8 bytes clear it | built, unit tests, top-level tests (ecc_uncorrected_plain, ecc_uncorrected_tx, ecc_poison_*, ecc_store_clears_poison, ecc_dirty_line_kept) |
| abort with cause error of every transaction with R or W on a line whose uncorrectable word a load port, the drain's read-merge-write, a WriteClean copy, an eviction or a snoop uses | built, unit tests of the load pipes and the drain, top-level tests (ecc_dr35_*, ecc_two_threads_*) |
| tag checks on every lookup port; a lookup with a tag error is not used: the load replays without setting R, the drain operation and the fill install are retried, the snoop is answered SnpRetry | built, unit tests (tag_array, lsu, store_buffer), top-level tests (ecc_tag_flip, tag_load_port0, tag_load_port1, tag_read_bit_port0, tag_read_bit_port1, tag_drain, tag_fill, tag_snoop, tag_snoop_older, and the random runs tag_flip_coherence_random, tag_flip_tx_random and tag_flip_tx_random_2 with single-bit flips in all three copies) |
| error registers: ERR_STATUS with interrupt enables and err_irq_o, first-error log with line address, saturating tag and data error counters, ERR_INJECT, per-thread abort counter of cause error | built, unit tests (dv/unit/regs), top-level tests (ecc_inject_register, ecc_log_overflow, apb_registers) |
| data scrub: a queue of 4 (one entry kept for tag scrubs), read-correct-write of a row by set and way, a clean line with an uncorrectable word dropped and refetched with every active R holder aborted with cause error, a dirty one kept with the word poisoned, install interlock | built, unit tests (scrub, scrub_queue), top-level tests (ecc_scrub_*, ecc_clean_line_*, ecc_dr40_*, lost_scrub_holder_*, and the ecc_* tests that read a scrubbed word), pipeline model run pipe-scrub |
| tag scrub: the kept entry of the scrub queue, read from the control copy or, when it is uncorrectable, from a load port's copy, corrected codeword written to all three copies, install interlock, a stated bound on the retries of a load or snoop | built, unit tests (tag_scrub, tag_scrub_array, scrub_queue, tag_array), top-level tests (tag_control_uncorrectable, tag_two_copies_uncorrectable, tag_scrub_install, tag_inject, tag_retry_bound_load, tag_retry_bound_snoop), pipeline model runs pipe-tagscrub, pipe-tagscrub-remote and pipe-tagscrub-fault |
| retired-way table of 8 entries: a data row whose error recurs after its scrub, or a way whose tag error recurs after its tag scrub (through the queue's kept entry), retires its way (dirty line written back with lost words poisoned, active R and W holders aborted with cause error, way invalidated and excluded from victim selection and the way masks), RETIRE_FULL, RETIRED_COUNT and RETIRED_WAY; a way whose three tag copies are uncorrectable is invalidated, its holders abort, the committed stores still to drain to it are dropped, and FATAL is set for a dirty way or one with W of a committed transaction; the retire takes the way's tag from the control copy or, when that copy is uncorrectable, from a load port's copy, whose lookups it takes in its C1; a tag retire that finds the W bit of a draining thread pins the way's tag for the control copy's lookups until that thread's W bit is released, so the committed stores drain, and the way is retired afterwards | built, unit tests (retire_table, retire, scrub_queue, store_buffer, tag_array, regs), top-level tests (retire_data_*, retire_table_full, retire_last_way, retire_way_masks, retire_isolation, retire_registers, retire_random, retire_random_data, retire_random_control, retire_random_control_drain, retire_random_control_lost*, retire_tag_stuck_*, retire_way_twice, retire_lost_control_tag, tag_stuck_bound_*, tag_stuck_control_drain*, tag_lost_*, tag_fatal_*), pipeline model runs pipe-retire, pipe-retire-drain* and pipe-retire-stuck* |
| reduced build (32 sets, 8 MSHR entries) for layout, `REDUCED=1` | built, lint, elab and top-level tests in CI |

## Measured results

Figures of the top-level tests come from the suite of the .ci/run of c90f9c0 (232 passed, no known failure; the .ci/run of 48d6ff7, whose RTL is that of this tree, passed the same 232 tests with the same load-throughput figures, and its other test figures were not compared), which gives the same figures as `make test`, with the seed of dv/tests/tests.list, unless a row says otherwise. Each figure of this table that the suite measures equals that of the .ci/run of 3f5700e, b8cb3f7 and c46a7cd, apart from the stuck tag bit's bound on the load ports (below), and each load, latency, isolation and write-clean figure also that of 8896978. The make fairness run was repeated on 8b88ab9 and stopped after its first six tests, because the others could not end in the time available. Those six (the five every-counter runs with the retry predictor at budget 16 and the one at budget 1,024 with seed 61) gave the same figures as on 8896978. The other make fairness figures were measured on 8896978 and were not measured again on this tree, whose RTL changes since lie in the scrub queue, the retire operation, the drain's drop of a lost line's stores, the end of a WriteClean copy slot with its entry, the drop of a miss response taken in its thread's abort cycle, the pinned control-copy way and the retire's reading of the load ports' tag copies. In the CI runs of this tree the one-counter seed-1 runs gave 0.934 and 0.939 at budgets 16 and 1,024 (5 conflict aborts each), so the worst-of-five figures below may change when make fairness is run again. Synthesis figures name the commit that was synthesized.

| figure | target | measured | measured by |
| --- | --- | --- | --- |
| load hit latency | 4 cycles | every hit 4 cycles | make test (perf_load_throughput_small, perf_load_throughput_full) |
| loads per cycle, random hits, store one cycle in four, 64-line set | 1.8 | 1.914 | make test (perf_load_throughput_small) |
| loads per cycle, random hits, store one cycle in four, 1,024 lines | 1.8 | 1.910 | make test (perf_load_throughput_full) |
| the same with a snoop of a line not held every 8 cycles at each core | 1.8 | 1.902 (1.913 without snoops in the same run, 1.911 expected from the claimed cycles) | make test (perf_load_throughput_snoops) |
| commit latency | 4 cycles | 2 cycles | make test (perf_tx_latency) |
| explicit and interrupt abort latency | 4 cycles | 3 and 2 cycles | make test (perf_tx_latency) |
| snoop conflict abort latency, snoop acceptance to abort response | none | 6 cycles | make test (hazard_snoop_commit) |
| cycles from the first lookup that meets a single-bit tag error to the rewrite of the way, with ReserveWait 4 | the specification's bound: 16 from the control copy, 19 or 22 from a load port's copy (Interface, section Scrubbing) | 9 after a load's lookup and 5 to 6 after a snoop's, over 8 trials each | make test (tag_retry_bound_load, tag_retry_bound_snoop) |
| cycles from the first lookup that meets a stuck single-bit tag error to the first lookup from which every lookup of the set completes (one tag scrub, then one retire), with a lookup every cycle and ReserveWait 4 | the specification's bound: the way invalidated by l+16+3 × ReserveWait (l+28), so every lookup completes from l+29 (Interface, section Scrubbing) | 15 on load port 0 and on load port 1 (18 on 3f5700e, before the retire's block cycle); a snoop completes 20 cycles after the first was accepted, after 2 SnpRetry | make test (tag_stuck_bound_load_port0, tag_stuck_bound_load_port1, tag_stuck_bound_snoop) |
| fairness, one counter, budget 16, worst of 5 seeds: lowest over highest commit count | 0.8 | 0.921 (seed 63) | make test (fairness_single_16_1) and make fairness (_1 to _5) |
| fairness, one counter, budget 16: most conflict aborts of one transaction | 16 | 5 | make test (fairness_single_16_1) and make fairness (_1 to _5) |
| fairness, one counter, budget 1,024, worst of 5 seeds: commit ratio | 0.8 | 0.914 (seed 64) | make test (fairness_single_1024_1) and make fairness (_1 to _5) |
| fairness, one counter, budget 1,024: most conflict aborts of one transaction | 16 | 5 | make test (fairness_single_1024_1) and make fairness (_1 to _5) |
| fairness, every counter, budget 16: most conflict aborts of one transaction | 16 | 61 at seed 61, 66 over seeds 61 to 65 (seed 65), missed (known issues) | make fairness (fairness_all_16_1 to _5) |
| fairness, every counter, budget 1,024: most conflict aborts of one transaction | 16 | 29 at seed 61, 33 over seeds 61 to 65 (seed 64), missed (known issues) | make fairness (fairness_all_1024_1 to _5) |
| fairness with the retry predictor, one counter, budget 16, worst of 5 seeds: commit ratio and most conflict aborts | 0.8 and 16 | 0.890 and 4 at seed 61; 0.867 (seed 62) and 4 over five seeds | make test (fairness_single_predictor_16_1) and make fairness (_1 to _5) |
| fairness with the retry predictor, one counter, budget 1,024, worst of 5 seeds: commit ratio and most conflict aborts | 0.8 and 16 | 0.900 and 3 at seed 61; 0.806 (seed 62) and 5 over five seeds (seeds 62 and 63) | make test (fairness_single_predictor_1024_1) and make fairness (_1 to _5) |
| fairness with the retry predictor at its reset values, every counter, budget 16, 1,000,000-cycle window: commit ratio, most conflict aborts and lowest thread's commits | 0.8, 16 and 200 | 0.914 (lowest 265, highest 290) and 13 at seed 61; worst of 5 seeds 0.888 (seed 63), 14 (seed 64) and 260 (seed 62), on 8b88ab9 | make fairness (fairness_all_predictor_16_1 to _5) |
| fairness with the retry predictor at its reset values, every counter, budget 1,024, 1,500,000-cycle window: commit ratio, most conflict aborts and lowest thread's commits | 0.8, 16 and 200 | 0.951 (lowest 251, highest 264) and 13 at seed 61 on 8b88ab9; worst of 5 seeds 0.951 (seed 61), 16 (seed 65) and 247 (seeds 62 and 63) on 8896978 | make fairness (fairness_all_predictor_1024_1 to _5) |
| the same workload in CI, 200,000-cycle window at seed 61, predictor on: most conflict aborts of one transaction at budgets 16 and 1,024 (the window is too short for the 200-commit floor, so its commit ratio is printed and not checked; the ratio and floor are checked by make fairness alone) | 16 | 12 and 13 (commit ratios 0.860 and 0.941, no target) | make test (fairness_all_predictor_16_short, fairness_all_predictor_1024_short) |
| one counter under requester wins, for contrast | none | 0.909 and 9 conflict aborts | make test (fairness_single_requester_wins) |
| load hit latency, loads per cycle, commit and abort latency with the retry predictor on at its reset values | as above | every hit 4 cycles, 1.914 and 1.910 loads per cycle, commit 2 cycles, explicit and interrupt abort 3 and 2 cycles, on 8896978 (these tests take no conflict abort, so no hold is drawn) | perf_load_throughput_small, perf_load_throughput_full and perf_tx_latency run with `+predictor` through dv/tests/run_tests.sh (no list holds these runs) |
| thread 0 capacity aborts, 24 KiB write sets with way masks while thread 1 streams 1 MiB | 0 | 0 (18 with shared ways, no target) | make test (isolation_way_masks, isolation_shared_ways) |
| cycles from the last of 16 stores to lines dirty before BEGIN to COMMIT acceptance | none | 51.75 mean, 60 most | make test (write_clean_commit) |
| cells after synthesis, with error protection, the data and tag scrubs, way retirement, the pinned control-copy way and the retire's load-port tags (tag array 106,061, MSHR 77,858, drain 23,334, store buffers 32,806 and 32,733, load pipes 28,307) | none | 470,488 | make synth (7031d41, the RTL of this tree) |
| unit layouts: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | every unit | missed: ewh_data_array and ewh_fill have no routed layout (known issues). Every other unit meets every target: ewh_drain, ewh_wb_buffer, ewh_store_buffer, ewh_fabric, ewh_retire, ewh_scrub, ewh_scrub_queue, ewh_tag_scrub, ewh_retire_table, ewh_retry_pred and ewh_rst_sync in layouts of this tree, and the eight units not laid out again on the earlier commits named under Unit layouts, with their RTL unchanged since. ewh_drain (WC setup +23.1 ps, hold +18.7 ps) and ewh_wb_buffer (+385.6 ps, +9.3 ps) have their first routed layouts | make pnr, make layouts |
| reduced netlist leaves reset with every control output known, from X under Icarus | every output | passed on 7031d41, whose RTL is that of this tree: 380,327 cells after a synthesis of 26 min 5 s at 1.6 GB peak, with no failing endpoint after pre-placement buffering (+143.2 ps) | make -C syn synth REDUCED=1, then make -C syn gate GATE_UNIT=ewh_l1d REDUCED=1 |
| reduced netlist passes one top-level test | smoke passes | passed on the netlist of 7031d41 (380,327 cells), 214 checks in 293 cycles, every step in the same cycle as on its RTL; Icarus compile 58 s at 4.3 GB and run 1 min 40 s. A copy of the d25ac41 netlist with data bits 8 and 9 of the port 0 load response swapped failed 6 checks of its port 0 load data. A copy of the ee678b7 netlist with the high status bit and data bit 0 swapped passed, because the program never drives them apart (Physical design, section Gate-level check) | make -C syn gate-smoke GATE_UNIT=ewh_l1d REDUCED=1, and make -C syn gate-smoke-rtl REDUCED=1 |
| worst setup slack at 320 MHz, slow corner, after pre-placement buffering | 0 ps | -187.8 ps over 3,586 failing endpoints, missed (known issues); -160.6 ps over 3,268 on 8e138e7, -32.0 ps over 29 on 0a25519, -36.1 ps over 30 on 59d3ed7, -42.6 ps over 34 on 09c09ea, and +14.3 ps with no failing endpoint on 8896978 | make synth (7031d41, the RTL of this tree) |
| RTL line and branch coverage (Verilator points) | 90% | 98.4% and 98.5% (783 of 796, 1,040 of 1,056) | make coverage, in the .ci/run of 48d6ff7 |
| test plan cover points (covergroup bins) | every reachable bin | 146 of 147, 1 bin declared unreachable; the bin of a queued tag scrub dropped by an install is not hit (known issues) | make coverage, in the .ci/run of 48d6ff7 |
| SymbiYosys proofs and their Verilator runs | every proof | 12 of 12: age_fair_refusal, retry_pred_hold, secded_data, secded_tag, secded_tag_reduced, tag_array_flash and tx_mgr_abort proved unbounded, and their five Verilator runs of 50,000 cycles pass | make formal, in the .ci/run of 48d6ff7 |
| Murphi models of the messages and of the state-array pipeline | every run passes within five minutes | 23 runs on the model of this tree: the 18 checks pass and the planted-fault runs of the data scrub's and the tag scrub's install cancel, of a WriteClean copy slot ended only by an abort, of the retire without the pinned control-copy way and of the retire that takes the tag from the control copy only stop at their checks. The longest are pipe-scrub (1,325,174 states, 207 s), pipe-tagscrub-remote (902,220 states, 187 s) and pipe-retire (974,829 states, 157 s), two runs at a time with two verifier threads each at a load average of 3 to 6. pipe-retire leaves out the pin, which took it past five minutes, and the pipe-retire-drain and pipe-retire-stuck runs carry it, with committed drains that end only after their store write and one or two stuck bits in the control copy; in the stuck runs the retire takes the tag from a load port's copy (doc/models.rst). Three pipeline runs carry the kept lines of DR-34, and those with snoops or interrupts use requester wins. Three runs (pipe-copy-local, pipe-copy-remote, pipe-copy-fault) carry the pending WriteClean copy slot | make model |
| mutants killed or proved equivalent (deliberate test bugs, dv/mutants/mutants.tsv) | every row | 76 rows: 74 run, of which 70 killed and M36, M39, M47 and M68 proved equivalent by eqy. M22 and M60 are waived and not run (known issues). M71 to M82 are drawn on the lines of the tag scrub, the retired-way table, the tag checks, the retire operation and the scrub queue, and are all killed by unit benches. M70 left the table with the line of the scrub queue's hold, M56 with the line that raised the error abort of a poisoned fill replay when the response register was loaded, and M80 with the retire's condition on a dirty way with a lost control tag, which now reads the tag of all three copies | make mutants (dv/mutants/run.sh), in the .ci/run of 48d6ff7 |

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
| make fairness | the fairness runs at seeds 61 to 65 with the retry predictor on at its reset values, the every-counter runs at seeds 61 to 65 without it and the requester-wins contrast run (outside CI); the every-counter commit floor and ratio are measured here only |
| make synth, make pnr, make layouts | ASAP7 synthesis of the block, unit layouts and their table (outside CI), see doc/physical.rst |
| make -C syn gate, make -C syn gate-smoke, make -C syn gate-smoke-rtl | the reset check of a synthesized netlist and a directed program on the ewh_l1d netlist, both from X under Icarus, and the same program on the RTL under Verilator (outside CI), see doc/physical.rst |

CI runs `.ci/run`, which runs `make lint test elab coverage formal mutants`, the reduced build's lint, elab and the top-level tests of dv/tests/reduced.list and `make cfg`, prints one line per check, counts the known failures below apart, and ends with the totals. A test named in dv/tests/known_failures.txt is reported as KNOWN only when every ERROR line it prints matches the expected error given there. Any other failure of it is FAIL, and a listed test that passes is reported as passing.
In CI the top-level tests run once, on the coverage model, longest first: the instrumentation changes no result, so that one run gives both the test results and the coverage figures. Lint, elaboration, the configuration sweep and the proofs run beside it from the start, and the reduced build, the unit testbenches and the mutant rows run at lower priority. The mutant runner takes the top-level and unit results of the same run as its unchanged runs when the tree and the test list have not changed since the builds began, and it leaves out the two waived rows. Each mutant row builds at one fixed path under ccache, which .ci/run installs, and the unit testbenches and a plain top-level model build at that path first, so that a row compiles again only the files that its line reaches. One test may take up to 1,200 s of wall clock (dv/tests/run_tests.sh). The every-counter fairness runs in their 1,000,000 and 1,500,000-cycle windows, the every-counter runs without the predictor and the requester-wins contrast run are measurement runs of make fairness, which alone checks the every-counter commit floor and ratio. CI keeps one every-counter run with the predictor at each budget in a 200,000-cycle window, which checks the counters, the scoreboard and the bound of 16 conflict aborts of one transaction, and seed 1 of each one-counter run. `bash .ci/run` with an empty HOME on a clean clone of c90f9c0, on eight cores with little else running, passed (1,217 passed, 0 failed, 1 known failure: the cover bin of a queued tag scrub dropped by an install) in 2,053 s (34 minutes). On 3f5700e, beside a layout that reached 16.7 GB and a make synth, it took 6,233 s (104 minutes). `taskset -c 0,1 bash .ci/run` with an empty HOME on a clean clone of db0b86d, with the other six cores idle, passed (1,217 passed, 0 failed, the same known failure) in 6,392 s (107 minutes), within the 120-minute limit and above the 90-minute aim (known issues). Its suite ended at 28 minutes, the unit testbenches at 32, the coverage report at 74 and the mutant rows at 107.
Tools come from the machine image (Verilator 5.052, slang, Yosys with read_slang, SymbiYosys); rumur comes from Debian's packages.

## Known issues

| issue | reason |
| --- | --- |
| CI on two cores is above its 90-minute aim | `taskset -c 0,1 bash .ci/run` on a clean clone of db0b86d, with the other cores of the machine idle, passed in 107 minutes, within the 120-minute limit but above the 90-minute aim. The suite took 28 minutes and the coverage report ended at 74, and the mutant rows took the remaining 33 minutes. The slowest row, M03, took 1,473 s of its 30-minute limit, because a top-level row compiles its model again, so a slower 2-core machine may fail the row. The ccache warm-up build does not serve the top-level rows: Verilator's DFG optimizer declares numbered temporaries in the class headers that every C++ file includes, and a one-line change renumbers them, so every file of the row misses the cache. The earlier run of b8cb3f7 under `taskset -c 0,1`, beside a second .ci/run on the other six cores and a 13 GB layout, failed after 147 minutes when mutant row M03 reached its 30-minute limit while its model was still building. The levers left are a warm-up build invoked exactly as a row's build, cheaper builds of the reduced model and of the rows, and fewer top-level rows in CI with all of them in make mutants. |
| An abort-storm stress test is not yet in the suite | A random test that aborts both threads by interrupt every few tens of cycles while the home node holds fills, WbAcks and the outgoing channels for hundreds of cycles (so that misses, WriteClean copies and write-backs outlive 8 or more aborts of their thread), with new checks that no R or W bit and no refusal belongs to a thread without a transaction, was written and run at 13 seeds outside this tree. Its R, W and refusal checks never fired. Seeds 401 and 412 failed the WriteClean data check with the testbench's history of 16 transactions per thread and pass with a history of 64. Seed 407 ends with a final memory byte that differs from the model (line 140878, byte 0x5021e20 holds 0x07 where 0xa1 is the only legal value), which has not been traced and may be a design fault. The test changes general checks of the core driver (the interrupt deadline and the history lengths), so it waits for a run of the whole suite and the triage of these three seeds before it joins the suite. |
| The refusal bound of the mode tests is checked against the reset budget | coverage_modes_random and coverage_older_wins_random write BUDGET themselves without telling the testbench's configuration, so the refusal monitor checks them against the reset budget of 256 (budget + 2 and budget + 16 cycles). At their budget of 16 that bound is 240 cycles too loose, and a budget above 256 gives a false failure (seen at seed 2004 with `+budget=1024`). |
| Limits of error protection | With the retired-way table full, every recurrence of a way costs one scrub and one refused retire, so a stuck tag bit keeps every lookup of its set retrying for as long as the table is full (the pipeline model's snoop runs keep table room for this reason). The queue's history of the last 4 completed scrubs is not cleared by installs, so that a stuck bit follows its way, and a second, unrelated soft error in a recently scrubbed row or tag of a new line also retires the way. A tag error recurs only in a copy that reported the way before its scrub, so flips in two copies of one way are not taken for a stuck bit. The data scrub, the tag scrub and the retire operation share one control-port agent slot, the tag scrub first. The data scrub is a control-port agent rather than an operation of the store drain, so that its request, reservation and C2 decision never wait behind or hold back drain work, at the cost of its own pair of decoders and encoders. The retire operation's gather of a line around ewh_line_check repeats the fill path's eviction gather. The tag tests hold ERR_TAG_CORRECTED and ERR_TAG_UNCORRECTED between bounds rather than at exact counts, and the retire tests with an uncorrectable control copy do not check ERR_TAG_UNCORRECTED, because the control-port lookups that report cannot be seen from outside. tag_scrub_queued_install does not reach its case (no install lands while a tag scrub of its way is queued and not yet taken, over 48 offsets), so the drop of a queued tag scrub by an install is not exercised. The test passes on its outcome checks and prints how many offsets reached the case, and its cover bin is declared not hit (dv/coverage/known.txt). The pipeline model leaves out the write-back buffer's room, RETIRE_FULL, the loss of all three copies and the line address of the retire's aborts in its retire runs, and it has one tag operation in flight, so that a retire never meets a busy tag scrub there by construction (doc/models.rst). The checker of the stuck-bit tests (dv/tests/ewh_tag_stuck.svh) ends an error span 467 cycles after the first SnpRetry it excused. A random run with two stuck control-copy bits tripped it at seed 1 (core 1, set 75, way 4), where a resent snoop was answered while the stuck bits were still there, as for a pinned way, and after the drain nothing looked the set up until the way was retired in cycle 8,700, so retire_random_control_lost uses a checker of its own, and the same false alarm may lie in retire_random_control, which passes at its seeds. |
| The store-buffer unit testbench misses a case at seed 3 | tb_store_buffer fails its coverage check at seed 3 (the 127-cycle grant wait it requires never happens there); seeds 1, 2 and 4 to 16 pass, and CI runs seed 1. The drain bench (tb_drain) runs seeds 1 to 8. |
| Random error runs count loosely | ecc_flip_coherence_random and ecc_flip_tx_random flip single data bits at random, at most one per word, and tag_flip_coherence_random, tag_flip_tx_random and tag_flip_tx_random_2 flip single tag bits in all three copies, at most one per way and run, with the scoreboard unchanged. The data runs check that ERR_DATA_CORRECTED is at least 1 on each core where a hit surely read a flipped word, and zero where no flip was made. The tag runs hold ERR_TAG_CORRECTED between the loads that surely met a flip and an upper bound that adds the loads that may have met one and the cycles in which a control-copy flip may meet a snoop, fill or store of its set, because control-port lookups cannot be seen from outside. retire_random and retire_random_data make bits stuck in tags of the load ports' copies and in data, and check that every retired way names a stuck place. |
| The MSHR split is not proved equivalent | ewh_mshr was split into ewh_mshr, ewh_mshr_entries, ewh_mshr_request, ewh_mshr_fill_buffer and ewh_mshr_comp_ack. eqy did not decide the split against the unsplit module: its partitioning ran out of memory or time at full and reduced size, and it did not accept the unchanged submodules as black boxes. The split passed lint, elab, the MSHR unit tests, 24 miss-heavy top-level tests and the MSHR mutant rows before error protection was added, and the drain split was proved equivalent by eqy (1,816 of 1,816 partitions). |
| The register unit test does not run on a netlist | Its error-counter saturation case forces an internal flop and is left out only under EWH_GATE, which the gate-test rule of syn/Makefile does not define. |
| The every-counter fairness runs miss the conflict-abort target and the 200-commit floor | With the retry predictor off, fairness_all_16_1 to _5 and fairness_all_1024_1 to _5 (every transaction increments all 8 counters) give up to 66 and 33 conflict aborts of one transaction against 16, and 14 to 47 commits for the lowest thread in the 200,000-cycle window, so the commit ratio (0.93 to 1.00) is no measurement. make fairness on the RTL of this tree gave the same figures at every seed. Every transaction needs all 8 lines, so transactions run one at a time and the oldest takes about 450 cycles for its 16 dependent accesses. A younger transaction waiting behind it aborts each time it is refused for good, and retries at once. The retry predictor is the mechanism for this workload (next row). dv/tests/known_failures.txt accepts only the commit-floor and conflict-abort errors from these runs, so any other error fails make fairness. |
| K resets to 4, not to 1 or 2 | With the retry predictor at its reset values (K 4, HOLD_CAP 512 cycles), every-counter runs at both budgets meet all three targets on all five seeds (Measured results). The former reset values (K 5, HOLD_CAP 4,096) gave ratios of 0.446 to 0.717, because of the capture effect of exponential back-off. A thread that commits begins again at once while every thread that lost to it sits out a hold that grows with its run, and a held thread holds no line, so the winner runs unopposed, although the thread that has lost most often carries the oldest timestamp. The reset values were chosen from runs at seed 61 in the 200,000-cycle window with `+backoff_limit` and `+hold_cap`, given here as ratio and most conflict aborts. At budget 16, K 1 with a cap of 512 gave 0.955 and 35, K 2 with 512 gave 0.808 and 22, K 3 with 512 gave 0.868 and 16, K 3 with 768 gave 0.738 and 18, and K 4 with 512 gave 0.814 and 13. At budget 1,024, K 1 with 512 gave 0.963 and 24 and K 2 with 512 gave 0.969 and 15. A hold that falls short of the winner's transaction lets the loser meet it again, which adds conflict aborts at budget 16, so K is 4 rather than 1 or 2, and the cap of 512 cycles (about two and a half units of this workload) keeps every hold near one winner's transaction. The lowest thread commits about 53 transactions per 200,000 cycles at budget 16 and 33 at budget 1,024, so the windows are longer than the 800,000 and 1,250,000 cycles first estimated. |
| fairness_all_requester_wins fails its commit floor and cycle limit | The requester-wins contrast of the every-counter workload has no target, and requester wins gives no progress guarantee. At seed 61 no thread committed a transaction in the 200,000-cycle window (1,499 to 2,619 conflict aborts per thread), so the run fails the 200-commit floor that every fairness run checks. Because its programs never finish, it ends at its 600,000-cycle limit and its counters are not checked. It is a run of make fairness, outside CI, and dv/tests/known_failures.txt accepts only those two errors from it. |
| Timing at 320 MHz is missed before placement | make synth on 7031d41, whose RTL is that of this tree, leaves 3,586 failing endpoints after pre-placement buffering (-187.8 ps), all on the path from a load pipe's registered abort through the abort ranking of ewh_tx_mgr, the drain's late stage and the MSHR allocation to the target flops of the MSHR entries, the ownership-request flops of the store buffers and the transaction flops of ewh_age_fair. The same path failed by -160.6 ps over 3,268 endpoints on 8e138e7, by -32.0 ps over 29 on 0a25519 (and again on db9a3ee on this machine), by -36.1 ps on 59d3ed7 and by -42.6 ps on 09c09ea, and had +14.3 ps on 8896978. Neither the retire's reading of the load ports' copies (8e138e7) nor the drain's new check-bit encoding (7031d41) adds logic to the path, whose units have unchanged RTL, but their mapping changed with each (on 8e138e7 the MSHR allocation's share of the worst path grew from 28 to 37 cells), and how was not traced (doc/physical.rst). The path is to be cut in the RTL. The whole block is not placed or routed, so wire delay after placement is not measured. |
| ewh_data_array has no routed layout, so make pnr fails | ewh_data_array holds the 32 data and check macros and no flop. Its first two layouts, with the inputs timed from the ideal clock, stopped in clock tree synthesis at the flow's limit of hold buffers, because its 2,656 macro inputs failed hold by up to 710 ps (one with the flow's macro placement at 40 % utilization, one with a hand placement of the macros on a larger die). With the inputs timed from a macro's clock pin, as every other unit's are from a flop's, the third layout met setup (+539.9 ps) and hold at WC after clock tree synthesis with 1,503 hold buffers, and its global routing on the 270 µm die was still removing overflow (iteration 17 of 30 after about an hour) when this was written. make layouts fails until the unit has a finished layout that meets every target. |
| ewh_fill has no routed layout, so make pnr fails | ewh_fill, laid out alone although it sits inside ewh_mshr, has 6,459 ports and stopped in IO placement at 40 % utilization. At 25 % with pins one track apart and the clock pin kept clear (syn/config.mk) its layout of this tree passed IO placement, clock tree synthesis and global routing (+258.7 ps at WC), and its detailed routing, killed once for memory beside other layouts and resumed, had not ended when this was written. |
| Not every unit was laid out again on this tree | ewh_lsu, ewh_tx_mgr, ewh_apb_regs, ewh_signature, ewh_age_fair, ewh_snoop and the reduced ewh_tag_array and ewh_mshr were not laid out again. Their RTL and settings are those of the layouts named under Unit layouts, and the units that were laid out again with unchanged RTL gave the same slack to 0.1 ps. make pnr was not run as one run on this tree, so its wall-clock time is not measured. Its layouts run one after another, and the longest, the reduced ewh_mshr, took 3 h 47 min and 19.9 GB alone. |
| The netlist has run one directed program only | make -C syn gate-smoke runs the gate-level smoke program (syn/gate_smoke_tb.sv) on the reduced netlist of make synth REDUCED=1 under Icarus, from X. It drives thread 0 of one ewh_l1d with a scripted home node and covers misses, hits, a partial store, an eviction with WriteBack, a snoop, a committed and an explicitly aborted transaction and APB reads. On the netlists of d25ac41, 0a25519 and 8e138e7 it passes its 214 checks, and every step begins in the same cycle as on the RTL (make -C syn gate-smoke-rtl REDUCED=1). A copy of that netlist with two data bits of the port 0 load response swapped failed 6 checks of its port 0 load data. No error is injected, so the error paths, poison, the scrubs and way retirement are not exercised on the netlist. The top-level tests of dv have not run on a netlist, because their Verilator build with the reduced netlist did not finish (still in verilation after 40 minutes at 8.1 GB on 9afa7e3). Thread 1, conflicts, older wins, device accesses and interrupts are not exercised on the netlist, the full-size netlist has not run the program, and Icarus runs the cells without delays. |
| The pipeline model is cut down | The model carries the registered aborts of the load, drain, fill, snoop and interrupt decisions, and the lines kept for a winner's retry (DR-34) in three runs of their own, which leave out older wins with snoops or interrupts (they outran five minutes) and do not tell the winner's operations apart. Each run loads from one thread only, the snoop run has no interrupts (it outran five minutes with them), and budgets never run out by time. Explicit, capacity, nesting and disallowed-access causes, Cancel, the ranking of causes, the abort response and its latency, two loads accepted in one cycle and a load beside a transactional drain write are left out (doc/models.rst). The message model checks that the oldest transaction commits within a bound of 6 coherent requests, but a transaction beaten by a plain request or an interrupt is not required to commit. The data scrub run (pipe-scrub) leaves out snoops, reports from line reads, more than one queue entry, the reservation and its bound, older wins, kept lines and plain loads, and lets thread 1 make plain stores only (doc/models.rst). The pending WriteClean copy slot is in the three copy runs only, which leave out older wins and kept lines (they reached the 300 s limit at about 400,000 states), and the other pipeline runs make the copy in the ownership lookup itself (doc/models.rst). |
| Equal timestamps are ordered by core and thread | Threads that begin in the same cycle keep tied timestamps through their conflict retries, so the lower core, then thread 0, wins every conflict between them until one commits. In the every-counter runs at seed 61 this happens only at the start (three threads took the same timestamp in cycle 59), and no BEGIN in the measurement window took the timestamp of another thread's transaction, so ties are not a cause of the spread. |
| Mutant M60 is waived | M60 (drawn on the error-protection lines) sets the reset value of update_check_q in ewh_tag_array to ones. The register is read only for a lookup that matches the registered tag write, and update_tag_write_q is low in the first cycle after reset, so the value never reaches an output and no test can kill the row. eqy, with the RAM wrappers as black boxes and abc pdr per partition, proved 277 of its 278 partitions and did not decide the line-state bank lines_q within the 30-minute limit of one row, so the row is waived (dv/mutants/waived.txt). |
| Mutant M22 is waived | M22 is an out-of-range select that Verilator does not model as X. A run of the whole table (make mutants, .ci/run) does not run the two waived rows (M22 and M60), because they pass whatever their outcome and a survivor costs a run of the whole suite; `dv/mutants/run.sh M22 M60` runs them. M36, M39, M47 and M68 are proved equivalent by eqy. M23 left the table because its line is gone from the rewritten abort path of ewh_tx_mgr. |
| Snoops claim the four line macros even when the line misses | With a snoop of a missing line every 8 cycles at each core, loads per cycle fall from 1.913 to 1.902, which the claimed cycles explain (make test, perf_load_throughput_snoops), so the claim was kept. |
| A winning load's line is let go when its own thread aborts | A load that aborts the other thread keeps the line until the same load returns data or has its miss taken. The core may drop a load that is replayed while its thread is in the aborted state, so the line is also let go when the winning thread aborts (corner_same_core_conflict_2, seed 111, hung without this). The aborted thread can then take one more conflict abort from the same load after the winner's ACK. A core that never sends a replayed load again, outside the aborted state, would keep the line from the other thread's transactional accesses, which doc/interface.rst forbids. |
| Abort-cycle entries are not aligned for every source | abort_cycle_entries, abort_cycle_entries_device, abort_cycle_entries_capacity and abort_cycle_ownership present a store and a nested BEGIN in the abort cycle of the snoop, load-pipe, drain, fill, interrupt, device-load and capacity aborts, and an ownership request falling due in it for the snoop, load-pipe, drain, fill and interrupt aborts. In the drain case the abort is decided by the other thread's store write, which waits behind a store whose fill the test holds, because a lookup of the other thread would need the one store port in the cycle of the entry's store. The entry's lookup then asks for the control port in the cycle of that write and wins the round-robin unless a lookup of the victim was served in the cycle before, so abort_cycle_ownership aligns 3 of its 9 drain attempts (seed 83 and 8 other seeds), each of them with such a lookup. The ownership request of the device-load and capacity aborts, and every entry of the Cancel and device-store aborts, have no case. An abort by the thread's own ABORT or eighth BEGIN cannot meet a store or BEGIN in its abort cycle, because the core presents nothing else on the thread while its command awaits a response. |

### Unit layouts

ewh_l1d is above the 40,000 cells of one layout, so make pnr lays out every unit that it instantiates directly, and ewh_fill from inside ewh_mshr, one at a time, each with its own floorplan from syn/config.mk and the one SDC, syn/constraints.sdc. ewh_tag_array and ewh_mshr are above 40,000 cells at full size and are laid out from the reduced build (32 sets, 8 MSHR entries); every other unit is laid out at full size. make layouts fails unless each of these units has a finished layout that meets every target. doc/physical.rst (Unit layouts) gives each unit's figures.

| unit | build | laid out on | WC setup and hold (ps) | result |
| --- | --- | --- | --- | --- |
| ewh_lsu | full size | 8b88ab9, RTL unchanged since | 429.2 and 6.6 | met at 18 % utilization |
| ewh_tag_array | reduced | 0a25519, RTL unchanged since | 115.5 and 28.7 | met at 30 % utilization |
| ewh_data_array | full size | this tree | 539.9 and 0.03 after clock tree synthesis | no routed layout (known issues) |
| ewh_mshr | reduced | d5669f7, RTL unchanged since | 18.5 and 17.2 | met |
| ewh_fill | full size | this tree | 258.7 after global routing | no routed layout (known issues) |
| ewh_wb_buffer | full size | this tree | 385.6 and 9.3 | met |
| ewh_store_buffer | full size | this tree | 29.5 and 17.0 | met at 28 % utilization |
| ewh_drain | full size | this tree | 23.1 and 18.7 | met at 30 % utilization, pins one track apart |
| ewh_fabric | full size | this tree | 1,268.8 and 18.1 | met at 30 % utilization |
| ewh_retire | full size | this tree | 371.5 and 18.3 | met at 10 % utilization |
| ewh_scrub | full size | this tree | 46.0 and 29.0 | met at 12 % utilization |
| ewh_scrub_queue | full size | this tree | 809.5 and 17.9 | met |
| ewh_tag_scrub | full size | this tree | 1,442.0 and 24.7 | met |
| ewh_retire_table | full size | this tree | 1,037.6 and 30.3 | met |
| ewh_retry_pred | full size | this tree | 1,322.4 and 32.0 | met |
| ewh_rst_sync | full size | this tree | 2,266.7 and 16.3 | met |
| ewh_tx_mgr | full size | 8b88ab9, RTL unchanged since | 847.9 and 16.8 | met |
| ewh_apb_regs | full size | 8b88ab9, RTL unchanged since | 496.9 and 6.2 | met |
| ewh_signature | full size | c026056, RTL unchanged since | 1,152.6 and 17.2 | met |
| ewh_age_fair | full size | c026056, RTL unchanged since | 1,111.1 and 19.0 | met |
| ewh_snoop | full size | c026056, RTL unchanged since | 489.9 and 29.5 | met at 28 % utilization |

The units laid out on this tree were read by one make layouts run over their work folders. The others were not laid out again after their last change of RTL or settings; their rows name the commit of that layout.
