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
| make model | the Murphi models with rumur (outside CI) |

CI runs `.ci/run`, which runs `make lint test elab` and prints one line per check and the totals.
