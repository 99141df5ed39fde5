Interface
=========

ewh_l1d is the level-one data cache of one core that runs two hardware
threads. It holds 64 KiB in 8 ways of 128 sets with 64-byte lines, is
non-blocking and supports hardware transactions with per-thread read and
write sets. The core side has two load ports, one store port, a
transaction command port and per-thread interrupt inputs. The fabric side
speaks a MESI protocol with a home node over six channels. Run-time modes and
counters are reached through an APB slave.

This chapter specifies everything seen at the ports of ewh_l1d. It is written
so that the block can be verified without reading its RTL. Where the
chapter leaves an order free, any order is correct and a testbench must accept
all of them.

Conventions
-----------

The block has one clock (``clk_i``) and every input is sampled at its rising
edge. A cycle is the interval between two rising edges. A transfer on a
valid/ready pair happens in a cycle in which both are high. Cycle numbers in
this chapter count such cycles. An address is a byte address of
``ewh_pkg::PaddrWidth`` (40) bits. Bytes are little-endian on every data
field, so byte *i* of a field is bits ``[8*i+7:8*i]``.

A payload output is undefined while its valid is low and may then carry any
value, X included in a gate-level simulation. This holds for each element of
``load_rsp_o`` and ``tx_rsp_o`` while its bit of ``load_rsp_valid_o`` or
``tx_rsp_valid_o`` is low, for ``fab_req_o``, ``fab_rsp_out_o`` and
``fab_dat_out_o`` while their valid is low, and for ``apb_prdata_o`` outside
the access phase of a read. Every other output (every valid and ready,
``apb_pslverr_o``, ``store_buffer_empty_o`` and ``err_irq_o``) is known in
every cycle from the end of reset.

The address of a line splits into the following fields.

============  ===========  ===============================================
Field         Bits         Use
============  ===========  ===============================================
offset        [5:0]        byte within the line
chunk         [5:4]        16-byte chunk within the line, also the bank
set           [12:6]       one of 128 sets
tag           [39:13]      27 bits
line address  [39:6]       34 bits (``line_addr_t``)
============  ===========  ===============================================

Sizes that the widths of ``ewh_pkg`` fix, such as the sets, ways, threads and
the 16 store-buffer entries per thread (``ewh_pkg::SbEntries``), are package
constants. The sizes that may be changed are the fields of ``ewh_cfg_t``, and
the default configuration ``ewh_pkg::DefaultCfg`` is the one specified here.
A value outside the range given below stops elaboration with an error that
names the field. The fields marked internal change no rule of this chapter.

=====================  =======  =================  ===============================================
Cfg field              Value    Range              Meaning at the ports
=====================  =======  =================  ===============================================
``MshrEntries``        16       2 to 16            misses in flight, shared by both threads
``MshrTargets``        8        2 to 16            loads or ownership requests waiting on one miss
``MshrReserved``       4        below MshrEntries  entries kept for an active other thread
``MshrActiveWindow``   64       1 to 1024          cycles a thread stays active after a miss
``FillBuffers``        4        1 to MshrEntries   fills gathered at one time
``WbEntries``          8        1 to 8             write-back buffer entries
``TrackerEntries``     8        2 to 64            refusal tracker entries
``MaxNesting``         7        1 to 7             deepest transaction nesting
``ReserveWait``        4        1 to 255           cycles before a waiting agent reserves a macro
``BudgetMin``          16       1 to 256           smallest refusal budget
``BudgetMax``          1024     256 to 2047        largest refusal budget
``SigBits``            1024     64 to 65536        bits of one signature filter, a power of two
                                                   (internal)
``SigFilters``         2        1 to 8             filters per signature (internal)
``CounterWidth``       32       1 to 32            width of the event counters (internal)
=====================  =======  =================  ===============================================

Ports
-----

Every struct type comes from ``ewh_pkg``, and the channel structs are also
type parameters of ewh_l1d with the same names. ``T`` is the number of
threads (2).

.. list-table::
   :header-rows: 1
   :widths: 24 8 22 46

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - logic
     - clock
   * - ``rst_ni``
     - in
     - logic
     - asynchronous reset, active low (section Reset)
   * - ``core_id_i``
     - in
     - ``core_id_t`` (6)
     - this core's ID, static after reset and unique in the system
   * - ``time_i``
     - in
     - ``timestamp_t`` (48)
     - chip-wide time base, the same in every L1 in a cycle, counting up by
       at most one a cycle and wrapping modulo 2^48
   * - ``load_req_valid_i``
     - in
     - logic [1:0]
     - a load is presented on port p
   * - ``load_req_ready_o``
     - out
     - logic [1:0]
     - port p accepts its load in this cycle
   * - ``load_req_i``
     - in
     - ``load_req_t`` [1:0]
     - load of port p
   * - ``load_rsp_valid_o``
     - out
     - logic [1:0]
     - a load response is on port p
   * - ``load_rsp_o``
     - out
     - ``load_rsp_t`` [1:0]
     - load response of port p
   * - ``store_req_valid_i``
     - in
     - logic
     - a store is presented
   * - ``store_req_ready_o``
     - out
     - logic [T-1:0]
     - a store of thread t would be accepted in this cycle
   * - ``store_req_i``
     - in
     - ``store_req_t``
     - the store
   * - ``store_buffer_empty_o``
     - out
     - logic [T-1:0]
     - thread t has no store in its store buffer
   * - ``tx_cmd_valid_i``
     - in
     - logic
     - a transaction command is presented
   * - ``tx_cmd_ready_o``
     - out
     - logic [T-1:0]
     - the command presented is accepted if it belongs to thread t
   * - ``tx_cmd_i``
     - in
     - ``tx_cmd_t``
     - the command
   * - ``tx_rsp_valid_o``
     - out
     - logic [T-1:0]
     - a transaction response for thread t
   * - ``tx_rsp_o``
     - out
     - ``tx_rsp_t`` [T-1:0]
     - transaction response of thread t
   * - ``interrupt_i``
     - in
     - logic [T-1:0]
     - an interrupt is pending for thread t (level)
   * - ``err_irq_o``
     - out
     - logic
     - error interrupt, a level (section Error registers)
   * - ``apb_psel_i``
     - in
     - logic
     - APB select
   * - ``apb_penable_i``
     - in
     - logic
     - APB enable (access phase)
   * - ``apb_pwrite_i``
     - in
     - logic
     - APB write
   * - ``apb_paddr_i``
     - in
     - logic [11:0]
     - APB byte address
   * - ``apb_pwdata_i``
     - in
     - logic [31:0]
     - APB write data
   * - ``apb_prdata_o``
     - out
     - logic [31:0]
     - APB read data
   * - ``apb_pready_o``
     - out
     - logic
     - APB ready
   * - ``apb_pslverr_o``
     - out
     - logic
     - APB error
   * - ``fab_req_valid_o``
     - out
     - logic
     - request channel valid
   * - ``fab_req_ready_i``
     - in
     - logic
     - request channel ready
   * - ``fab_req_o``
     - out
     - ``fab_req_t``
     - request to the home node
   * - ``fab_snp_valid_i``
     - in
     - logic
     - snoop channel valid
   * - ``fab_snp_ready_o``
     - out
     - logic
     - snoop channel ready
   * - ``fab_snp_i``
     - in
     - ``fab_snp_t``
     - snoop from the home node
   * - ``fab_rsp_out_valid_o``
     - out
     - logic
     - outgoing response channel valid
   * - ``fab_rsp_out_ready_i``
     - in
     - logic
     - outgoing response channel ready
   * - ``fab_rsp_out_o``
     - out
     - ``fab_rsp_out_t``
     - snoop response or CompAck
   * - ``fab_rsp_in_valid_i``
     - in
     - logic
     - incoming response channel valid
   * - ``fab_rsp_in_ready_o``
     - out
     - logic
     - incoming response channel ready
   * - ``fab_rsp_in_i``
     - in
     - ``fab_rsp_in_t``
     - WbAck, DeviceAck or Cancel
   * - ``fab_dat_out_valid_o``
     - out
     - logic
     - outgoing data channel valid
   * - ``fab_dat_out_ready_i``
     - in
     - logic
     - outgoing data channel ready
   * - ``fab_dat_out_o``
     - out
     - ``fab_dat_out_t``
     - write-back, snoop or device-write data beat
   * - ``fab_dat_in_valid_i``
     - in
     - logic
     - incoming data channel valid
   * - ``fab_dat_in_ready_o``
     - out
     - logic
     - incoming data channel ready
   * - ``fab_dat_in_i``
     - in
     - ``fab_dat_in_t``
     - fill or device-read data beat

Core interface
--------------

Handshakes
~~~~~~~~~~

The load ports, the store port and the command port use valid and ready. The
ready of a load port may depend on both load ports' valid and request in the
same cycle, and the ready of the command port may depend on the command
presented. The core must therefore never derive a load's or a command's valid
or fields from a ready in the same cycle. ``store_req_ready_o`` depends on no
input of the same cycle, so the core may pick the thread whose store it
presents from it. A request that is not accepted may be withdrawn or replaced
in the next cycle. Responses (``load_rsp_valid_o``, ``tx_rsp_valid_o``) are
valid only and cannot be stalled.

While a transaction command of a thread is presented or awaits its response,
the core presents no load or store of that thread. It may present them again
from the cycle after the response.

Loads
~~~~~

.. list-table:: ``load_req_t``
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Type
     - Meaning
   * - ``thread``
     - ``thread_t`` (1)
     - issuing thread
   * - ``id``
     - ``load_id_t`` (6)
     - load ID, echoed in the response
   * - ``addr``
     - ``paddr_t`` (40)
     - byte address, naturally aligned to ``size``
   * - ``size``
     - ``access_size_e``
     - ``SizeByte`` 0 (1 byte), ``SizeHalf`` 1 (2), ``SizeWord`` 2 (4),
       ``SizeDouble`` 3 (8)
   * - ``device``
     - logic
     - device (non-cacheable) access

.. list-table:: ``load_rsp_t``
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Type
     - Meaning
   * - ``thread``
     - ``thread_t``
     - thread of the load
   * - ``id``
     - ``load_id_t``
     - load ID of the load
   * - ``data``
     - logic [63:0]
     - the loaded bytes in bytes 0 up to size minus one and zero above, with
       no meaning for a replay
   * - ``status``
     - ``load_status_e``
     - ``LoadOk`` 0, ``LoadReplay`` 1 (the core must reissue the load with
       the same load ID),
       ``LoadError`` 2 (the data is lost, section Data errors)

Load IDs are per thread. The core must not reuse a load ID of a thread while
a load of that thread with that ID awaits its response. A load whose address
is not naturally aligned is not allowed.

A load accepted in cycle t is answered in one of three ways:

* A hit answers with ``LoadOk`` in cycle t+4 on the port that accepted it. A
  load hits when its line is valid in the cache (S, E or M) or when its own
  thread's store buffer covers all its bytes. A plain hit that reads a lost
  word answers with ``LoadError`` instead (section Data errors).
* A replay answers with ``LoadReplay`` in cycle t+4 on the port that accepted
  it. The cases are listed below.
* A miss is answered later with ``LoadOk`` on either response port, in any
  order against other misses and hits, and matched by thread and load ID.

Hits and replays are never answered earlier or later than that, with one
exception: a transactional miss whose fill brings a poisoned word of the load
is answered with ``LoadReplay`` when the fill arrives (section Poison). A response
port carries at most one response a cycle. Miss responses use cycles in which the port has no hit
or replay due.

A load is replayed when:

* it misses and the MSHR file cannot take it (section Misses and the MSHR
  file), which covers the entries available to its thread being exhausted,
  the target list of the line's entry being full, an entry for the line
  that it may not merge into and a miss of port 1 to the line that port 0
  sends to the MSHR file in the same cycle;
* its own thread's store buffer covers some but not all of its bytes and the
  line misses;
* it meets a local conflict (section Conflicts), whatever the outcome for the
  holder;
* its line hits and the other thread is draining a committed transaction
  with the W bit on the line;
* in cycle t+2 the snoop unit, the fill path, the store drain or a data
  scrub writes the state of the set and way that the load hits (a snoop, a
  fill that installs into that way or evicts it, a store write, an ownership
  change or the invalidation of a clean line by a scrub), or a fill installs
  the load's line into its set;
* it is a device load and its own thread's store buffer holds a store to any
  of its bytes;
* it is a transactional hit that reads a lost word, which also aborts its
  thread (section Data errors).

The case of a state write in cycle t+2 is the only one that depends on
internal timing. A testbench that cannot see it must accept a replay of a
load whose line is snooped, filled, evicted, written by a store drain or
invalidated by a scrub within two cycles of the load's acceptance.

No response is given for:

* a load of a thread in the aborted state (section Aborts), which is accepted
  and discarded;
* a transactional load after its thread's abort cycle, whether it hit or
  missed. A hit accepted in cycle t whose thread aborts in a cycle from t to
  t+3 gets no response. A transactional load response in the abort cycle
  itself is allowed.

A load is transactional when its thread is in a transaction in the cycle the
load is accepted. A transactional load that hits sets its thread's R bit on
the line. A transactional load that misses sets R when its fill installs,
unless its thread has aborted by then.

The data of a load is the youngest value of each byte in this order: its own
thread's store buffer (youngest entry first), then the cache line. A load
sees every store of its thread accepted before it or in the same cycle, so
the core must not present in one cycle a load and a younger store of the same
thread with overlapping bytes. A load never reads the other thread's store
buffer.

Load port ready
~~~~~~~~~~~~~~~

Each 16-byte chunk lives in one of 16 data macros, ``macro_of(addr) =
{addr[5:4], addr[7:6]}``, and a load uses its macro two cycles after
acceptance. One of the two ports has precedence in a cycle. Port 1 has it in
the first cycle after reset and the ports swap it in every cycle after that,
whatever the traffic.

The port without precedence has its ready low when the port with precedence
accepts a load in the same cycle that needs the same macro and reads a
different chunk (address bits [39:4] differ). Two loads of the same chunk of
the same line share one read and are both accepted, whatever their threads.

Either port may also have its ready low in a cycle because

* the snoop unit, the fill path, the store drain or a data scrub has
  waited ``ReserveWait`` cycles for the macro and reserves it,
* an agent was granted the macro for its second access slot in the previous
  cycle, or
* a miss response has waited ``ReserveWait`` cycles for that port, which
  holds off one load acceptance there,
* a tag scrub reads that port's tag copy in the next cycle (section
  Scrubbing), or
* a retire pass is about to ask for the control port or waits for its
  grant (below).

A retire pass takes the lookups of both load ports in the cycle after its
grant (section Way retirement), so no load is accepted in the cycle of the
grant. Both ports have their ready low in a cycle when, in the previous
cycle, a retire pass could start and was not granted. The pass asks for the
control port only in such a cycle of low ready, so a pass that is granted
as soon as it asks costs each port one accepting cycle, the cycle of its
grant, and each cycle that it waits for the grant costs one more.

With no snoop, fill, eviction, store, scrub, retire or miss response
pending, ready follows the precedence rule alone. Ready never depends on a
thread's state, on the MSHR file or on the load's hit or miss, so one
thread's misses never hold off the other thread's hits. Device loads claim
their macro like any other load.

Stores
~~~~~~

.. list-table:: ``store_req_t``
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Type
     - Meaning
   * - ``thread``
     - ``thread_t``
     - issuing thread
   * - ``addr``
     - ``paddr_t``
     - address of the 16-byte chunk, bits [3:0] zero
   * - ``data``
     - logic [127:0]
     - byte i is written to ``addr`` plus i
   * - ``mask``
     - logic [15:0]
     - byte enables, at least one set
   * - ``device``
     - logic
     - device (non-cacheable) store

A store is accepted when ``store_req_valid_i`` and
``store_req_ready_o[store_req_i.thread]`` are both high. Ready for thread t is
high whenever its store buffer has a free entry or thread t is in the aborted
state. A store has no response.

An accepted store enters its thread's store buffer. A non-transactional
store merges into the youngest entry of the buffer when that entry holds the
same chunk, so plain stores keep their order. A transactional store merges
into the youngest transactional entry of its chunk that is not committed.
Device stores never merge, and the oldest entry takes no merge. A store is transactional when its thread
is in a transaction in the cycle it is accepted. Stores are written into the
cache in the order they were accepted, each once its line is owned (E or M).
A store of a thread in the aborted state is accepted and discarded.

``store_buffer_empty_o[t]`` is high when thread t's store buffer holds no
entry. It falls in the cycle after a store of t is accepted (unless the store
is discarded) and rises in the cycle after the last entry has been written
into the cache or, for a device store, two cycles after its DeviceAck is
accepted. When it is high, every non-transactional or committed store of t
accepted before that cycle is visible to every other thread and core. It
serves as the fence. A transactional store is written into its write-set
line once the line is owned, so the buffer can empty while the transaction
is still active. Such a store becomes visible at the commit point.

Data errors
~~~~~~~~~~~

Every 64-bit word of the data array is stored with a poison bit and 8 check
bits of a SECDED code over both. A poisoned word holds data known to be lost.
It carries a clean code with its poison bit set, so a later single-bit error
in it is still corrected. A word is lost to a load or a store when it is
poisoned or has an uncorrectable (double-bit) error. A single-bit error is
corrected wherever the word is used, and a load that reads a corrected word
answers with the corrected data in cycle t+4, like any other hit.

A load uses the one word that holds its bytes, unless its own thread's store
buffer supplies all of them. A load whose bytes all come from the store
buffer uses no word of the cache and never meets an error. The outcome of a
load that uses a lost word depends on the word and, for a plain load, on the
state of the line in cycle t+2. A line is clean when it is in S, or in E with
no W bit of either thread.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Load that uses a lost word
     - Outcome
   * - plain, word poisoned, or uncorrectable in a line that is not clean
     - ``LoadError`` with data zero in cycle t+4, also when the store buffer
       supplies some of its bytes
   * - plain, word uncorrectable and not poisoned, line clean
     - ``LoadReplay`` in cycle t+4. The data scrub queued by the load
       invalidates the line, so the load sent again misses and refetches the
       line from the home node.
   * - transactional
     - ``LoadReplay`` in cycle t+4, and the thread aborts with
       ``CauseError`` and the load's line, so the abort cycle is t+4 and the
       abort is answered in t+5. The replayed load belongs to the aborted
       state and need not be sent again.

Stores are written with these rules when the store drain writes them into
the cache.

* A store that covers all 8 bytes of a word clears the word's poison, whether
  it is plain or transactional.
* A store that covers part of a word leaves its poison as it was.
* A store of a partial chunk reads both words of the chunk, corrects them
  and merges the store into them. A word that had an uncorrectable error and
  that the store does not cover completely is written back poisoned, so it
  counts as lost from then on.
* A store of a whole chunk writes both words unpoisoned without a read.

The WriteClean copy of a line that was dirty before BEGIN corrects every word
and sends each lost word poisoned (section Fabric interface).

An uncorrectable word in a valid line also aborts the transactions that hold
the line. A word counts where one of these operations uses it:

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Operation
     - Words used
     - Abort cycle
   * - load hit accepted in cycle t, either port, answered with data,
       ``LoadError`` or the ``LoadReplay`` of a lost word
     - the load's word, unless its own store buffer supplies all its bytes
     - t+4
   * - read-merge-write of a partial store by the store drain
     - both words of the chunk
     - r+2
   * - WriteClean copy
     - the 8 words of the line
     - r+2
   * - eviction of a dirty line
     - the 8 words of the line
     - r+2
   * - snoop answered with data from the cache (line in M)
     - the 8 words of the line
     - r+2

Cycle r is the cycle of the operation's macro read, its C2 on the control
port. For a load it is t+2, and for a snoop it is at the earliest four
cycles after the snoop's acceptance on ``fab_snp_valid_i``, so the abort
cycle comes six cycles after that acceptance at the earliest, in the cycle
in which the snoop's answer can first leave. A load that replays for another
reason (a local conflict, a state write in its cycle t+2, a kept line) uses
no word.

Every thread whose transaction has its R or W bit on the line aborts with
``CauseError`` and the line address, under both conflict policies, so one
word can abort both threads in the same abort cycle. The bits are those of
the way in the operation's lookup in cycle r, together with the bits that the
operation sets itself: the R bit of a transactional load hit and the W bit
that a WriteClean copy or a transactional store write gives its own thread.
A read-set line held only in a signature does not count. The operation is
not retried for the error and keeps no line. The load is answered as in the
table above, the store is written with the word poisoned and a line that
leaves is sent with the word poisoned.

The abort follows the rules of section Aborts with cycle r+1, in which the
word is checked, as its decision cycle. A thread whose outer COMMIT reaches
its commit point in cycle r+1 or earlier counts as committed and does not
abort. A cause decided in cycle r+1 lands in the same abort cycle and ranks
behind ``CauseError``, and a transaction that an earlier decision has already
aborted keeps that cause. This covers the decisions of the operation itself
in cycle r: a SnpUnique that meets a transaction's R bit aborts it with
``CauseConflict``, and the eviction of a read-set line under overflow mode
abort aborts it with ``CauseCapacity``, in both cases one cycle before the
error would.

A poisoned word with a clean code is data and not an error. It aborts only
the thread of a transactional load that uses it (the table of loads above)
and of a transactional miss whose fill brings it (section Poison).

Each load port and the store drain report every error they use, corrected or
not, to the error registers, one report a cycle from each. The drain reports
the lowest word of the chunk or line in error. A poisoned word with a clean
code is data and is not reported.

A data scrub rewrites one row of the data array, the 16-byte chunk of one
way of a set, with its corrected value. It is queued by every data error
report, correctable or not, of a load port, of a WriteClean copy (store
drain) and of a snoop answer with data (snoop unit). The row is the chunk
that holds the reported word, so a line read queues the row of its lowest
word in error only. An eviction queues no scrub, because its line leaves the
cache, and neither does a read-merge-write, which writes its chunk back
corrected.

The scrub queue holds 4 scrubs. One entry is kept for tag scrubs, so at most
3 data scrubs are queued at a time. A report of a row that is already queued
is merged with the queued scrub. The queue takes at most one new row a
cycle, from load port 0, load port 1, the store drain and the snoop unit in
that order. A report that is neither merged nor taken, because the data
entries are full or another report was taken in its cycle, is counted and
logged as usual and is not queued. The next use of the word finds the error
again.

A data scrub addresses its row by set and way, not by tag. It reads the
state, R and W bits of that way directly, so a tag error in the set does not
hold it back. It makes no ownership or conflict check, so it is never
refused, uses no refusal budget, sends no request to the home node and never
sets an R or W bit, whatever the R and W bits of the line are. It reads both
words of the row, corrects them and, when either had an error, writes them
back with a clean code, unless the line's state calls for another outcome
below. A scrub raises no error report of its own.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - State of the way when the scrub reads it
     - Correctable errors only
     - An uncorrectable word in the row
   * - invalid
     - nothing
     - nothing
   * - clean (S, or E with no W bit)
     - row corrected
     - line invalidated with nothing written, and every active transaction
       with an R bit on it aborts; the next load refetches the line from the
       home node, so no data is lost
   * - M with no W bit, or with the W bit of a thread that is draining a
       committed transaction
     - row corrected
     - line kept in its state; the lost word is written back poisoned with
       a clean code and the other word corrected
   * - W bit of a thread whose transaction is active
     - row corrected
     - nothing is written and the scrub ends; the line is left to that
       transaction (section Uncorrectable errors)

When a scrub of a clean line finds an uncorrectable word that its reports
did not show (a second bit failed after a correctable report), it writes
nothing and stays queued, and its next pass invalidates the line.

The invalidation of a clean line is the only case in which a scrub aborts a
transaction. Every thread whose transaction has its R bit on the line in
cycle s, the scrub's read of the state, aborts with ``CauseError`` and the
line address, under both conflict policies. A clean line has no W bit. The
abort follows the rules of section Aborts with cycle s as its decision
cycle, so the abort cycle is s+1. A thread whose outer COMMIT reaches its
commit point in cycle s or earlier counts as committed and does not abort.
The R bits of the line are cleared with the invalidation.

A fill that installs a line into a way drops every queued data scrub of that
set and way, and the reports of the old line that are still on their way to
the queue. A scrub that has been started on that way when the install is
decided is cancelled before it reads the state, so a scrub never writes back
data read before an install, and never applies an error of the old line to
the new one.

Scrubs are served one at a time, the queued rows in turn. A scrub waits for
its data macro like the snoop unit, the fill path and the store drain, goes
ahead of them, and once it has waited ``ReserveWait`` cycles reserves the
macro (section Load port ready). For a report raised in cycle r (r = t+4 for
a load accepted in cycle t), the row is rewritten, or the line invalidated,
no later than cycle r+5+``ReserveWait`` when no other data scrub is queued,
and no later than cycle r+15+3 × ``ReserveWait`` in any case, except for a
scrub that needs a second pass. A tag scrub goes ahead of a data scrub
(section Scrubbing), so the bound grows by the cycles of a tag scrub that is
running in that time. A load accepted after that cycle no longer finds the
error.

Transaction commands
~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``tx_cmd_t``
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Type
     - Meaning
   * - ``thread``
     - ``thread_t``
     - thread the command belongs to
   * - ``op``
     - ``tx_op_e``
     - ``TxBegin`` 0, ``TxCommit`` 1, ``TxAbort`` 2, ``TxAck`` 3
   * - ``code``
     - logic [7:0]
     - code of an explicit abort, ignored for other ops
   * - ``abandon``
     - logic
     - with ACK, the core gives the aborted transaction up (section Retry
       predictor), ignored for other ops

.. list-table:: ``tx_rsp_t``
   :header-rows: 1
   :widths: 22 14 64

   * - Field
     - Type
     - Meaning
   * - ``thread``
     - ``thread_t``
     - thread of the response
   * - ``op``
     - ``tx_rsp_op_e``
     - ``RspBegin`` 0, ``RspCommit`` 1, ``RspAbort`` 2 and ``RspAck`` 3
       answer the command of that op. ``RspAbortEvent`` 4 reports an abort
       that no command caused.
   * - ``result``
     - ``tx_result_e``
     - ``TxOk`` 0, ``TxAborted`` 1, ``TxError`` 2
   * - ``cause``
     - ``abort_cause_e``
     - abort cause with result ``TxAborted``, else ``CauseNone``
   * - ``code``
     - logic [7:0]
     - the code with cause explicit, else 0
   * - ``line``
     - ``line_addr_t``
     - line address with causes error, conflict, capacity and disallowed
       access, else 0
   * - ``depth``
     - logic [2:0]
     - nesting depth after the command or event, 0 after an abort
   * - ``consecutive_aborts``
     - logic [15:0]
     - aborts of the thread since its last commit, counting this one,
       saturating
   * - ``hint``
     - ``retry_hint_e``
     - ``HintRetry`` 0 or ``HintFallBack`` 1, from ``run`` and the fall-back
       threshold
   * - ``run``
     - logic [7:0]
     - the thread's run of conflict aborts lost to a transactional winner,
       after this command or event, saturating at 255 (section Retry
       predictor)

A command is accepted when ``tx_cmd_valid_i`` and
``tx_cmd_ready_o[tx_cmd_i.thread]`` are both high. Each thread has its own
ready, so a command held off for one thread never holds off the other
thread's. The ready of the other thread carries no meaning in that cycle.

Every accepted command gets exactly one response on ``tx_rsp_o`` of its
thread, one to four cycles after acceptance. A thread's responses come in the
order of the commands and events that cause them, at most one a cycle.

A command takes effect in the cycle after its acceptance, its effect cycle,
and is answered in the cycle after that. An outer BEGIN whose effect cycle
would meet a mode write (section Registers) takes effect one cycle later
instead. An ABORT or an eighth BEGIN of an active thread decides its abort
in its effect cycle and is answered from the abort cycle that follows. The
thread accepts no other command until the accepted one has taken effect, and
after an ABORT or an eighth BEGIN until its abort cycle has passed, so
``tx_cmd_ready_o`` of the thread is low in the effect cycle and, for an ABORT
or an eighth BEGIN, also in its abort cycle. A command is therefore answered
two cycles after its acceptance, three when a mode write delays it or it
decides an abort, and one when it is accepted in an abort cycle.

A thread is in one of four states. It is idle outside a transaction, active
in a transaction from the cycle after the effect cycle of its outer BEGIN,
aborted from its abort cycle until its ACK is accepted, and draining from its
commit point until the stores of the committed transaction are written. A
draining thread answers commands as an idle one, except that an outer BEGIN
waits until the drain has ended. The drain lasts at least the cycle after the
commit point, so an outer BEGIN is accepted two cycles after the commit point
at the earliest.

The table gives when each command is accepted and what it does. Depth is the
nesting depth before the command.

.. list-table::
   :header-rows: 1
   :widths: 16 22 26 36

   * - Command
     - State
     - Accepted
     - Effect and response
   * - BEGIN
     - idle, depth 0
     - when the store buffer of the thread is empty, the thread is not
       draining and its retry hold is off
     - starts a transaction (the outer BEGIN), depth 1, ``TxOk``
   * - BEGIN
     - active, depth 1 to 6
     - at once
     - depth plus one, ``TxOk``
   * - BEGIN
     - active, depth 7
     - at once
     - abort with cause nesting overflow, ``TxAborted``
   * - COMMIT
     - active, depth 2 to 7
     - at once
     - depth minus one, ``TxOk``
   * - COMMIT
     - active, depth 1
     - once every transactional store of the thread is owned, no
       transactional load of the thread is in a load pipe in this or the
       previous cycle or awaits its response from the MSHR file, and no load
       of the thread is presented at a load port, or in an abort cycle of
       the thread
     - commit point in the effect cycle, depth 0, ``TxOk``
   * - COMMIT
     - idle
     - at once
     - nothing, ``TxError``
   * - ABORT
     - active
     - at once
     - abort with cause explicit and the command's code, ``TxAborted``
   * - ABORT
     - idle
     - at once
     - nothing, ``TxError``
   * - ACK
     - aborted
     - at once
     - leaves the aborted state, ``TxOk``. With ``abandon`` set it also
       ends the run and the hold, and the next outer BEGIN takes a fresh
       timestamp.
   * - ACK
     - idle or active
     - at once
     - nothing, ``TxError``
   * - BEGIN, COMMIT, ABORT
     - aborted
     - at once
     - nothing, ``TxAborted`` with the cause, code and line of the pending
       abort

A transaction may nest to depth 7, and a BEGIN at depth 7 would be the
eighth level, so it aborts the transaction. Only the outer BEGIN and the outer COMMIT act on the cache, and
inner commits only count down.

In the effect cycle of the outer BEGIN the thread takes its age (section
Age). A thread whose previous transaction ended by a conflict abort keeps
its earlier timestamp, unless its ACK of that abort had ``abandon`` set, in
which case it takes a fresh one. From the next cycle its loads and stores
are transactional. Because the store buffer is empty at the outer BEGIN,
every store-buffer entry of an active thread is transactional.

At the commit point the thread's read set and signature are cleared and its
buffered stores are marked committed. The thread then drains them into the
cache with priority over loads and no longer aborts. The W bits of the
committed lines stay set until the last committed store is written, and the
lines are protected until then (section Requests that meet). The commit
counter of the thread counts the commit in that cycle.

A command accepted in the abort cycle of its thread (section Aborts) does
not take effect, and neither does a command whose effect cycle is an abort
cycle. A waiting outer COMMIT is accepted in an abort cycle for this reason.
Such a command is answered ``TxAborted`` with the abort's cause and reports
that abort, so no ``RspAbortEvent`` is given for it. This covers an outer
COMMIT whose effect cycle is an abort cycle, which aborts instead of
committing.

Aborts
~~~~~~

Every abort is decided in one cycle and applied in the next, the abort cycle.
The unit that decides it registers the cause, the line, the epoch of the
transaction it aborts and, for a conflict, whether the winner is
transactional. In the abort cycle the thread's transaction manager takes
every registered cause of the thread that is still active in that epoch.
Causes registered in one cycle rank by the table below. A cause decided in
an abort cycle carries the old epoch and is dropped, as is a cause for a
thread that is not active (idle, draining or already aborted), so the first
abort wins and only causes decided in one cycle rank against each other.

.. list-table::
   :header-rows: 1
   :widths: 8 20 44 28

   * - Rank
     - Cause
     - Decided by
     - Extra field
   * - 1
     - ``CauseError`` 7
     - a transactional load that reads a lost word, in the load pipe's C3,
       or an uncorrectable word of a valid line, in the C3 of a load pipe,
       the store drain, the fill path or the snoop unit (section Data
       errors)
     - line
   * - 2
     - ``CauseConflict`` 1
     - a snoop or the other thread's access that the holder loses, decided
       in the C2 stage of the snoop unit, a load pipe, the store drain or
       the fill path, or a Cancel of the thread's miss in the cycle after
       it arrives
     - line
   * - 3
     - ``CauseCapacity`` 2
     - a fill that finds no evictable way, or the eviction of a read-set line
       with overflow mode abort, in the fill path's C2
     - line
   * - 4
     - ``CauseExplicit`` 3
     - the ABORT command in its effect cycle
     - code
   * - 5
     - ``CauseInterrupt`` 4
     - ``interrupt_i`` high while the thread is active
     - none
   * - 6
     - ``CauseNesting`` 5
     - the eighth nested BEGIN in its effect cycle
     - none
   * - 7
     - ``CauseDisallowed`` 6
     - a device load of an active thread in a load pipe's C2, or a device
       store at its acceptance
     - line

The line of a capacity abort is the line being filled when no way is
evictable, and the evicted line when a read-set line leaves the cache. When
one cause comes from several places in one cycle, the line and the winner
flag are taken from the first of the snoop unit, the load pipes, the store
drain, the MSHR file (a poisoned fill, then the fill path for an error, and
Cancel, then the fill path for a conflict) and the store port. A
Cancel carries the epoch its MSHR entry was allocated in, and a
transactional entry dies when its transaction commits or aborts, so a Cancel
that arrives later raises nothing, also when the thread has begun a new
transaction.

The abort is answered on ``tx_rsp_o`` in the cycle after the abort cycle.
Measured from the cause, the latencies are as follows.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Cause
     - Abort response
   * - conflict or capacity of the snoop unit, a load pipe, the store drain
       or the fill path, device load
     - two cycles after the C2 decision
   * - error of a load pipe, the store drain, the fill path or the snoop
       unit
     - two cycles after the C3 that checks the word, so one cycle after a
       load's ``LoadReplay`` or ``LoadError``, and seven cycles after a
       snoop's acceptance at the earliest
   * - poisoned fill word of a transactional miss
     - one cycle after its ``LoadReplay``
   * - Cancel
     - three cycles after the Cancel is accepted
   * - device store
     - two cycles after the store is accepted
   * - interrupt
     - two cycles after ``interrupt_i`` is first high in the transaction
   * - ABORT, eighth BEGIN
     - three cycles after the command is accepted
   * - snoop conflict, from the snoop's acceptance on ``fab_snp_valid_i``
     - six cycles at the earliest, because the snoop is decided four cycles
       after its acceptance at the earliest

The cycle between the decision and the abort cycle is handled in the same
way for every cause:

* A thread whose outer COMMIT reaches its commit point in a decision cycle
  counts as committed in that decision. A thread with a registered cause of
  its transaction never reaches its commit point.
* The winning access writes nothing that the abort will clear. A load
  replays, a drained store or ownership lookup is retried, and a fill waits
  in its buffer and installs after the abort, on the new state. The line is
  kept for the winner until its retry has performed (below).
* Transactional operations of the losing thread that complete between the
  decision and the abort carry the old epoch and are dropped. A
  transactional miss allocated then is marked dead by the abort and its
  fill lands as an ordinary line.
* In the abort cycle the thread's loads, stores and commands are handled
  from the registered abort. A store accepted then is discarded and no
  ownership request is made for it, and a BEGIN accepted then is answered
  ``TxAborted``.

In the abort cycle the thread's write-set lines are invalidated, its R bits
and signature are cleared, its transactional buffered stores are discarded,
its transactional loads and store writes in flight are dropped and its
transactional miss targets are marked dead. Non-transactional work of the
thread is never dropped, so a plain store entered before BEGIN and a plain
miss issued before it complete normally. Write-set lines that were dirty
before the transaction keep their old data in a WriteClean (section Fabric
interface), so no committed data is lost.

An abort that no command caused is reported by an ``RspAbortEvent`` with
result ``TxAborted``. The abort counter of its cause and the
consecutive-abort count of the thread count it in the abort cycle.

A snoop changes the line's state and gives its answer as decided, and the
holder is still active in the decision cycle. Operations of the holder that
complete in the decision cycle stand as if the snoop came after them: a load
response of that cycle reaches the core, and an R or W bit, a signature
entry or a fill installed in that cycle is removed by the abort in the next
cycle. The snoop's own answer leaves on ``fab_rsp_out_o`` two cycles after
the decision at the earliest, so the holder's abort response appears no
later than the snoop's answer, and in the same cycle when the response
channel does not hold the answer back.

A local access that aborts the other thread and is then retried (a load, a
drained store or ownership lookup, or a fill) keeps the line from the aborted
thread, from the cycle after its decision until its retry has performed.
While the line is kept, a transactional load of that thread to the line is
answered ``LoadReplay`` without setting R, whether it hits or misses, and a
transactional store of the thread is refused ownership of the line (its
lookup is retried and neither sets W nor sends a request). Non-transactional
accesses of the thread and all accesses of the winning thread are not
affected. A holder that begins again at once therefore cannot meet the same
winner a second time, and one winning access aborts a given thread at most
once. A drained store or ownership lookup that meets a thread in that
thread's abort cycle is retried without a decision, because the R and W bits
of the aborted transaction are still on the line until the end of that
cycle. A snoop keeps no line, because it is answered and not retried.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Winner
     - Line kept until
   * - fill
     - The fill is installed, or dropped because its transaction has ended
       and no way is evictable. A fill that waits after a capacity abort
       keeps the line.
   * - drained store or ownership lookup
     - The store of the same store-buffer entry is written to the cache and
       the entry leaves the buffer. An ownership mark, an ownership request
       or a WriteClean copy of the entry does not release the line. The line
       is also released when the winner's transaction aborts, or when an
       older entry of the winner's store buffer aborts the same thread on
       another line (below).
   * - load
     - A load of the winning thread with the same load ID and line returns
       data or has its miss taken, the winning thread aborts or is in the
       aborted state, or, for a transactional winner, its transaction
       commits. Because a replayed load is reissued with its load ID, a
       non-transactional winner always releases the line. A load replayed
       while its thread is in the aborted state need not be sent again,
       because the loads of that state are discarded, so the abort releases
       the line too. The aborted thread can then meet the same load a second
       time after the winner's ACK.

The fill path, the store drain and each load port keep at most one line per
aborted thread. An access of one of them that would abort a thread from
which it already keeps a line for another access is not decided. The load
replays and the store or fill is retried until the first line is released.
The store drain makes one exception. Stores are written in order, so the
kept entry cannot be written before the older entries of its buffer. An
operation of an older entry that would abort the same thread is therefore
decided. It aborts the thread and keeps its own line, and the younger
entry's line is released. Were it retried instead, the older entry could
wait for the thread while the thread waited for the kept line. The retry of
a winning fill or drain operation ignores a signature hit of the thread it
aborted on the kept line, because that thread has not read the line since
its abort and the hit is a false positive. A fill also ignores a signature
hit of a thread on a line that the drain keeps from it.

From the abort cycle until its ACK is accepted the thread is in the aborted
state. Its loads and stores are accepted and discarded and every command
other than ACK is answered ``TxAborted`` without effect. A store or a nested
BEGIN that the core issued before it saw the abort therefore never takes
effect.

Interrupts
~~~~~~~~~~

``interrupt_i[t]`` is a level. In every cycle in which it is high and thread
t is active, an interrupt cause is registered for t, and t aborts in the next
cycle. It has no effect on a thread that is idle, draining or aborted. A
BEGIN is accepted while the interrupt is high, and the transaction aborts two
cycles after the BEGIN takes effect.

Device accesses
~~~~~~~~~~~~~~~

An address is either always accessed as a device or never. A device access
of a thread outside a transaction is performed on the fabric without
allocating in the cache.

* A device load takes an MSHR entry of its own, never merges and is answered
  later like a miss. It is replayed when its thread may not take an entry, its
  line already has an entry or a buffered store of its thread covers any of
  its bytes. It passes buffered stores to other addresses, so the core must
  wait for ``store_buffer_empty_o`` before a device load that must follow
  all its thread's stores.
* A device store enters the store buffer like any store and leaves it in
  order as a WriteDevice. It stays the oldest entry until its DeviceAck, so
  every later store of the thread is written after it.

Device loads of one thread are not ordered against each other by the L1.

A device load or store of an active thread aborts the transaction with cause
disallowed access and its line, and is not performed. The load gets no
response and the store is discarded.

Memory ordering
~~~~~~~~~~~~~~~

Stores of one thread become visible to other threads and cores in the order
they were accepted, and every core sees the writes to one location in one
order. A load may complete before an older load or store of its thread to a
different address, and the L1 does not order loads against each other.

A transaction sees its own stores, through forwarding and then in the
cache, and stores of other threads that were committed or non-transactional
and written into the cache before its loads read them. It never sees another
transaction's store that has not reached its commit point.

Three invariants hold at the ports and are what the scoreboard checks:

1. Committed transactions are serializable in commit order against a golden
   memory.
2. No store of an aborted transaction is ever visible to another thread or
   core, or in memory.
3. A line in one thread's write set is valid nowhere else, neither in the
   other thread's view of the same cache nor in any other cache.

Misses and the MSHR file
------------------------

A cacheable load that misses, and a store whose line is not owned, takes or
joins an MSHR entry. An entry holds one line, its request type (ReadShared
for loads, ReadUnique for ownership, ReadDevice), its age, its transactional
flag, the thread that allocated it and up to 8 targets.

A thread may allocate an entry while the free entries outnumber those kept
for the other thread. The other thread is active while it holds an entry or
has sent a miss to the MSHR file (a load that missed or a store asking for
ownership) in the current cycle or the last ``MshrActiveWindow`` cycles.
While it is active it keeps ``MshrReserved`` entries less those it holds,
and none otherwise. A thread running alone can therefore use all 16 entries.
When several misses allocate in one cycle, port 0 goes first, then port 1,
then the store buffers.

A miss joins an existing entry of its line as a new target only when all of
these hold:

* the entry is ReadShared or ReadUnique and the miss is a load, or the entry
  is ReadUnique and the miss is an ownership request;
* a transactional miss joins an entry of its own thread and transaction, and
  a non-transactional miss joins a non-transactional entry of either thread,
  which keeps its age;
* the entry has fewer than 8 targets.

Any other miss to a line with an entry is refused until the entry ends, which
replays a load and makes the store buffer ask again later.

A store buffer's ownership miss is decided in the C2 stage of its lookup on
the control port and reaches the MSHR file from a register in the next
cycle (Microarchitecture, section Ownership misses). Its ReadUnique is
therefore on ``fab_req_o`` three cycles after that decision at the earliest,
when the request register is free and no write-back of the line is pending.
A transactional ownership miss whose thread aborts in that cycle is dropped
and never sent.

An entry's request is not sent while the write-back buffer holds an entry of
the same line. It waits for the WbAck of every such entry, so a miss never
overtakes a write-back of its own line. Its targets are answered after the
fill is installed.

Fabric interface
----------------

Channels
~~~~~~~~

Every channel uses valid and ready. A sender holds its valid and payload
until the transfer, and neither side derives valid from ready. The request,
outgoing response and outgoing data channels carry messages from the L1, the
snoop, incoming response and incoming data channels messages from the home
node.

.. list-table:: ``fab_req_t``
   :header-rows: 1
   :widths: 16 18 66

   * - Field
     - Type
     - Meaning
   * - ``op``
     - ``fab_req_op_e``
     - ``ReqReadShared`` 0, ``ReqReadUnique`` 1, ``ReqWriteBack`` 2,
       ``ReqWriteClean`` 3, ``ReqReadDevice`` 4, ``ReqWriteDevice`` 5
   * - ``source``
     - ``core_id_t``
     - ``core_id_i``
   * - ``txn``
     - logic [4:0]
     - transaction ID (below)
   * - ``addr``
     - ``paddr_t``
     - line address with offset zero for coherent requests and write-backs,
       the byte address for ReadDevice, the chunk address for WriteDevice
   * - ``size``
     - ``access_size_e``
     - size of a ReadDevice, ignored otherwise
   * - ``age``
     - ``age_t``
     - requester age of a ReadShared or ReadUnique (section Age), ignored
       otherwise
   * - ``tx``
     - logic
     - the ReadShared or ReadUnique was allocated by a transactional miss,
       whether or not its transaction has aborted since, 0 for other requests

.. list-table:: ``age_t``
   :header-rows: 1
   :widths: 16 18 66

   * - Field
     - Type
     - Meaning
   * - ``timestamp``
     - ``timestamp_t`` (48)
     - time of the age
   * - ``core``
     - ``core_id_t``
     - core of the requester
   * - ``thread``
     - ``thread_t``
     - thread of the requester

.. list-table:: ``fab_snp_t``
   :header-rows: 1
   :widths: 16 18 66

   * - Field
     - Type
     - Meaning
   * - ``op``
     - ``fab_snp_op_e``
     - ``SnpShared`` 0 (the requester reads), ``SnpUnique`` 1 (the requester
       takes ownership)
   * - ``id``
     - logic [7:0]
     - snoop ID, chosen by the home node and unique among this L1's
       unanswered snoops
   * - ``line``
     - ``line_addr_t``
     - line address
   * - ``age``
     - ``age_t``
     - requester age, copied from the request
   * - ``tx``
     - logic
     - the request is transactional, copied from the request

.. list-table:: ``fab_rsp_out_t``
   :header-rows: 1
   :widths: 16 18 66

   * - Field
     - Type
     - Meaning
   * - ``op``
     - ``fab_rsp_out_op_e``
     - ``RspSnpAck`` 0, ``RspSnpAckData`` 1, ``RspSnpRetry`` 2,
       ``RspSnpRefuse`` 3, ``RspCompAck`` 4
   * - ``source``
     - ``core_id_t``
     - ``core_id_i``
   * - ``id``
     - logic [7:0]
     - the snoop ID for a snoop response, the MSHR transaction ID (zero
       extended) for CompAck

.. list-table:: ``fab_rsp_in_t``
   :header-rows: 1
   :widths: 16 18 66

   * - Field
     - Type
     - Meaning
   * - ``op``
     - ``fab_rsp_in_op_e``
     - ``RspWbAck`` 0, ``RspDeviceAck`` 1, ``RspCancel`` 2
   * - ``txn``
     - logic [4:0]
     - transaction ID of the request answered

.. list-table:: ``fab_dat_out_t``
   :header-rows: 1
   :widths: 16 18 66

   * - Field
     - Type
     - Meaning
   * - ``snoop``
     - logic
     - 1 for snoop data, 0 for write-back and device-write data
   * - ``source``
     - ``core_id_t``
     - ``core_id_i``
   * - ``id``
     - logic [7:0]
     - the snoop ID for snoop data, else the transaction ID zero extended
   * - ``beat``
     - logic
     - beat number, beat 0 holds bytes 0 to 31 of the line and beat 1 bytes
       32 to 63
   * - ``data``
     - logic [255:0]
     - the 32 bytes of the beat
   * - ``mask``
     - logic [31:0]
     - valid bytes, all ones for line data, the store's byte enables for a
       WriteDevice
   * - ``poison``
     - logic [3:0]
     - bit w marks word w of the beat (bits 64w+63:64w) as poisoned, for
       line data; zero for a WriteDevice

.. list-table:: ``fab_dat_in_t``
   :header-rows: 1
   :widths: 16 18 66

   * - Field
     - Type
     - Meaning
   * - ``txn``
     - logic [4:0]
     - transaction ID of the ReadShared, ReadUnique or ReadDevice
   * - ``beat``
     - logic
     - beat number, as for outgoing data
   * - ``grant``
     - ``mesi_e``
     - state granted by a fill, ``MesiS`` 1 or ``MesiE`` 2, equal in both
       beats and ignored for ReadDevice
   * - ``data``
     - logic [255:0]
     - the 32 bytes of the beat
   * - ``poison``
     - logic [3:0]
     - bit w marks word w of the beat as poisoned, as for outgoing data

``mesi_e`` encodes ``MesiI`` 0, ``MesiS`` 1, ``MesiE`` 2 and ``MesiM`` 3.

Transaction IDs
~~~~~~~~~~~~~~~

=========  ========================================================
ID         Owner
=========  ========================================================
0 to 15    MSHR entry of that number (ReadShared, ReadUnique, ReadDevice)
16 to 23   write-back buffer entry 0 to 7 (WriteBack, WriteClean)
24 to 31   device writes
=========  ========================================================

An ID is reused only after its request has ended. A ReadShared or ReadUnique
ends with CompAck or Cancel, a ReadDevice with its data beat, a write-back
with WbAck and a WriteDevice with DeviceAck.

Messages
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Request
     - Sequence
   * - ReadShared
     - The home node answers with a fill of two beats granting S or E, then
       the L1 installs the line and sends CompAck. The home node may instead
       end it with Cancel.
   * - ReadUnique
     - As ReadShared, always with data and granting E, also when the L1 still
       holds the line in S.
   * - WriteBack
     - A dirty line leaves the cache. The L1 sends two data beats and the
       home node answers WbAck.
   * - WriteClean
     - A copy of a dirty line taken when a transaction first writes it, while
       the line stays in the cache as E. Two data beats, then WbAck. It is
       taken only while the store that needs it is uncommitted and without
       ownership, so none is taken after its transaction commits. A copy
       taken before the commit point may be sent after it.
   * - ReadDevice
     - The home node answers with one data beat numbered ``addr[5]`` that
       holds the loaded bytes at their byte positions in the beat. No
       CompAck.
   * - WriteDevice
     - One data beat numbered ``addr[5]`` holds the 16 bytes at bytes
       ``16*addr[4]`` up to plus 15, with the store's mask there and zero
       mask elsewhere. The home node answers DeviceAck.

The data beats of a write-back or WriteDevice may come before, with or after
its request, and the home node matches them by source and ID. The two beats
of a line on the outgoing data channel are sent beat 0 first and beat 1 next
with no other beat between them. The home node sends the two beats of a fill
in either order but with no beat of another fill between them, because the
L1 gathers fills in ``FillBuffers`` buffers and holds off the first beat
of a new fill while they are full. Clean lines leave the cache silently.

A snoop is answered by exactly one response with the snoop's ID. SnpAckData
comes with two beats with ``snoop`` set on the outgoing data channel, before,
with or after the response, and the home node matches them by source and
snoop ID. Snoops of different lines may be answered in any order.

Obligations of the home node
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The L1 relies on the following behaviour of the home node. The testbench's
home-node model must obey it, and the fabric's model check assumes it.

1. It processes one coherent request per line at a time, from its receipt
   until its CompAck or until it sends Cancel, and requests of one cache to
   one line in arrival order. It never snoops the requester of the request it
   is processing.
2. It answers ReadUnique with data.
3. Its fills are clean and grant S or E. It absorbs dirty data itself and
   takes the data of every SnpAckData into memory. A ReadShared is granted E
   only when no other cache is owner or sharer of the line. A cache that
   answers SnpShared stays a sharer, not the owner.
4. It keeps a cache that evicted a line silently, or by WriteBack, on the
   line's sharer list, so a read-set line that has left the cache is still
   snooped.
5. It processes a WriteBack or WriteClean at once when no request of its
   line is in progress or the one in progress waits only for CompAck, and
   holds it while snoops of the line are outstanding. From the owner, a WriteBack writes memory and leaves the
   cache a sharer, and a WriteClean writes memory and leaves the cache the
   owner. From a cache that is not the owner, either one is stale and is
   acknowledged with its data dropped.
6. It resends a snoop answered SnpRetry, with the same op, line, age and
   transactional flag, until the snoop is answered otherwise. It never
   holds requests for other lines behind a retried snoop.
7. On SnpRefuse it sends no fill. It goes on resending the request's other
   snoops that were answered SnpRetry until each has been answered
   otherwise, and only then ends the request with Cancel to the requester.
   Every refusal tracker entry held for the request is thereby freed by a
   final answer. No CompAck follows a Cancel. A request with ``tx`` 0 is
   never cancelled.
8. It accepts every request, snoop response, CompAck and data beat of the
   L1 without waiting for the L1 to accept a snoop or fill beat. In
   particular write-backs are accepted without waiting on a fill.
9. It answers every WriteBack and WriteClean with one WbAck, every
   WriteDevice with one DeviceAck and every ReadDevice with one data beat.

The L1 accepts WbAck, DeviceAck and Cancel in every cycle after reset. It
may hold off a fill beat while its fill buffers are full and accepts it once
a fill has been installed, which needs nothing from the home node except
obligation 8.

Poison
~~~~~~

A poisoned word is a 64-bit word whose data is known to be lost. Line data
carries one poison bit per word in both directions, so a lost word stays
marked as it moves between caches and memory. The data bits of a poisoned
word have no meaning.

Fills install each word with the poison bit of its beat. A load that misses
and reads a poisoned word of its fill is answered as a hit on a lost word
(section Data errors): a plain load gets ``LoadError`` with data zero, and a
transactional load gets ``LoadReplay``, on the response ports like a miss
response, while its thread aborts with ``CauseError`` and the line address.
The ``LoadReplay`` is given in the abort cycle, so the abort is answered on
``tx_rsp_o`` one cycle after it. The same holds for a ReadDevice beat with a
poison bit set on the word of the load.

Every line that leaves the cache with data (WriteBack of a dirty victim,
WriteClean copy, SnpAckData from the cache or from the write-back buffer) is
read with each word corrected. A word with a single-bit error is sent
corrected and unpoisoned. A word that was poisoned, or that has an
uncorrectable error, is sent with its poison bit set. The write-back buffer
keeps the poison bits of each entry with its data.

The fill path and the snoop unit report the errors of the lines they send,
one report per unit and cycle (section Error registers). The report names the
lowest word of the line with a nonzero syndrome, with its set, way, syndrome
and line address, and is raised in the cycle after the line is read. Only a
dirty line that is written back or sent is checked. An eviction of a clean
line sends nothing and a snoop of a clean line answers without data, so
neither reads the line's words, and an error in them is not seen. A snoop
of a clean line with an uncorrectable word is therefore answered SnpAck
without data, the answer of an invalid line with no write-back entry, and
its state changes as the table of section Snoop answers gives. An
uncorrectable word of a dirty line that is written back or sent aborts the
transactions that hold the line (section Data errors).

The home node must keep the poison bits with the data it stores, and return
them with the fill of every later request. It must clear a word's poison only
when that word is written unpoisoned.

A snoop of a clean line reads none of its words, because clean data is never
sent, so an uncorrectable word of a clean line never reaches a snoop answer.
The snoop answers as for any clean line, and the line keeps its state until
a load, the drain or a scrub finds the word. A cache that answers SnpShared
stays a sharer, so a later writer's SnpUnique still invalidates the line.

Snoop answers
~~~~~~~~~~~~~

A snoop is decided in one cycle on the live state of its line, the R and W
bits and signatures of both threads and the write-back buffer. A thread whose
outer COMMIT takes effect in the decision cycle counts as committed (section
Requests that meet). When it meets
no transaction, or the transactions it meets lose (section Conflicts), it is
answered as follows. A line whose holder lost with its W bit on the line is
answered as invalid, because the cache copy holds speculative data.

==========  =========  =============================================
Snoop       State      Answer and new state
==========  =========  =============================================
SnpShared   I          SnpAck, or SnpAckData from the write-back buffer
SnpShared   S          SnpAck, stays S
SnpShared   E          SnpAck, becomes S
SnpShared   M          SnpAckData, becomes S
SnpUnique   I          SnpAck, or SnpAckData from the write-back buffer
SnpUnique   S          SnpAck, becomes I
SnpUnique   E          SnpAck, becomes I
SnpUnique   M          SnpAckData, becomes I
==========  =========  =============================================

For a line that is invalid, the youngest write-back buffer entry of the
line that is not stale, whether its data has been sent or not, supplies the
data, and older entries of the line are marked stale. A snoop answered from
a valid line marks every write-back entry of the line stale, because the
cache copy is newer than any of them. A stale entry never supplies snoop
data, so an invalid line whose entries are all stale is answered without
data, as is one without an entry. Every entry, stale or not, is still sent
and freed by its WbAck. The home node drops the data of an entry whose line
the cache no longer owns (obligation 5).

When the snoop is refused the state does not change, no thread aborts and
the answer is SnpRetry, or SnpRefuse when the requester's budget is spent
(section Conflict policy). A snoop of a line with the W bit of a thread that
is draining a committed transaction is answered SnpRetry, whatever the
policy. Such a retry is not a refusal and uses no budget.

An MSHR entry of the snooped line takes no part in the state change or the
data of the answer. The home node has ordered the snooped request before
that entry's request (obligation 1), so the answer is given from the cache
state as it is, and the entry's fill arrives later with data that includes
the snooping requester's write.

For the same reason a holder whose own transaction has an MSHR entry of the
snooped line cannot make progress on that line until the snooped request
ends. Under older wins, when such a holder refuses a transactional
requester, the answer is SnpRefuse at once, whatever budget is left, and no
tracker entry is taken. A non-transactional requester is refused within its
budget as usual. The entry is looked up one cycle before the decision, so an
entry allocated in the decision cycle is not seen.

Requester age and transactional flag
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A transactional ReadShared or ReadUnique carries ``tx`` 1 and its thread's
transaction age. A non-transactional one carries ``tx`` 0 and the age
{``time_i`` at allocation, ``core_id_i``, allocating thread}, kept for the
life of the entry and across every retry of its snoops. An entry whose
transaction has aborted, before or after its request was sent, still
carries ``tx`` 1 and its transaction's age. An older holder therefore
refuses it and its home node cancels it, as for the live transaction, and
it never aborts an older holder once the budget is spent. Its Cancel aborts
nothing. A snoop carries the age and flag of the request that caused it.

Conflicts
---------

A conflict is an access by another agent that meets a transaction's set. The
holder is the thread whose set is met and the requester is the agent whose
access meets it.

==============================  ==========================================
Access of the requester         Meets the holder's
==============================  ==========================================
SnpShared                       W
SnpUnique                       R, signature or W
load of the other thread        W
store of the other thread       R, signature or W
==============================  ==========================================

A store meets a set at its ownership lookup and, for a non-transactional
store, again when it is written. The W bit of one thread and the R bit or
signature of the other never cover one line. The install of a
transactional ReadUnique fill is therefore checked against the other
thread's R bit, signature and W bit before it sets the requester's W bit,
whether the line is still present (an upgrade) or is installed into a new
way. A signature hit counts whether or not the line is in the cache, and
also when it is a false positive. The fill cannot be refused and retried.
Where the holder is draining, or is older than the requester under older
wins (whatever the budget), the requester's transaction aborts with cause
conflict and the line, and the fill is installed without the W bit.
Otherwise the holder aborts with cause conflict and the line, and the W bit
is set. An upgrade fill is installed into the way that holds the line and
keeps the R bits of both threads.

A conflict between the two threads of one core is a local conflict and
follows the same rules as a snoop, with a replay of the load or a later
retry of the store in place of SnpRetry.

Conflict policy
~~~~~~~~~~~~~~~

=========================  =================================  ==============
Policy                     Holder older than requester        Requester older
=========================  =================================  ==============
requester wins             holder aborts                      holder aborts
older wins, budget left    refused                            holder aborts
older wins, budget spent   see below                          holder aborts
=========================  =================================  ==============

With the budget spent, a non-transactional requester wins and the holder
aborts. A transactional requester loses. A remote one is answered
SnpRefuse and its home node cancels its request, and a local one aborts its
own thread with cause conflict.

Under older wins, the transaction that is older than every other in the
system is never refused and never loses to a transactional requester, with
one exception. A request of it that was refused while a still older
transaction held the line is cancelled once if every older holder that
refused it ends its transaction (a commit, or an abort that drops its
timestamp) before the Cancel arrives. The transaction then aborts with cause
conflict and the line, keeps its timestamp and is refused by no one on its
retry.

A holder that aborts does so with cause conflict and the line. When a snoop
meets both threads, each is decided alone, and if either refuses, the snoop
is refused and neither thread aborts. Both threads use the one budget of the
requester, so they never split into a SnpRetry and a SnpRefuse. A local
access that wins over a holder that aborts is still replayed (load) or
retried (store) once, and goes ahead on its next attempt. A thread draining a
committed transaction is never aborted and refuses every access to its W
lines until it has drained. That refusal uses no budget and goes before
every other outcome. A snoop that meets such a line is answered SnpRetry
even when the other thread would refuse it with SnpRefuse or lose to it, and
neither thread aborts.

Refusal budget
~~~~~~~~~~~~~~

The budget (register BUDGET) is a number of cycles. The refusal tracker has
8 entries, each for one requester (core and thread) on one line. The first
refusal of a requester on a line takes an entry and records the cycle of
that decision. The requester is refused again only in decisions made fewer
than budget cycles after it, and from then on its budget is spent. A
requester that finds no free entry is handled as if its budget were spent.

An entry records every holder thread that refused through it. It is freed
when its request is finally answered (any snoop answer other than SnpRetry,
or the local access performed) or when every recorded holder has committed,
never when a holder aborts. A refused requester is therefore refused for at
most the budget, however often the holder aborts and reads the line again.
The entry of a local requester whose every refusal on the line was of a
transactional access is also freed in the cycle after the requester's
transaction aborts, so that a transaction that gives up keeps no entry. The
entries of remote requesters and those with a refusal of a non-transactional
local access are kept. A refusal after the entry was freed is a first
refusal again. The tracker
is looked up one cycle before the decision, so an entry freed in that cycle
is not yet free for a new requester, and a requester whose own entry is
freed in that cycle is handled as if its budget were spent.

The snoop unit records its refusal in the cycle after the decision, and the
entry's count still starts at the decision. A snoop refusal decided in the
cycle in which the requester's entry is freed is not recorded, so the
requester's next refusal on the line is a first refusal again.

For snoops the budget is met at the ports as follows. From the first refusal
of a requester on a line, its snoops of the line are answered SnpRetry only
in decisions made fewer than budget cycles after the first refusal, leaving
aside the retries of a committed drain. On the outgoing response channel the
last of these SnpRetry answers leaves at most budget + 16 cycles after the
first one, plus every cycle between them in which the channel is held off
(``fab_rsp_out_valid_o`` high and ``fab_rsp_out_ready_i`` low).

Age
~~~

An age is {timestamp, core ID, thread}, and the smaller age is the older.
Ages compare by the sign of the difference of the timestamps taken modulo
2^48, then by core ID, then by thread (``ewh_pkg::age_older``). The
comparison stays correct across a wrap of the time base as long as the two
timestamps are less than 2^47 cycles apart (about 5.1 days at 320 MHz).

A thread's transaction age takes a fresh timestamp (``time_i`` in that cycle)
at an outer BEGIN, unless the thread's previous transaction ended by a
conflict abort, in which case it keeps the earlier timestamp so that a
retried transaction ages. Any other abort cause, a commit and reset make the
next outer BEGIN take a fresh timestamp. A local non-transactional access
takes ``time_i`` of the cycle it is checked, so it is younger than every
transaction in progress.

Capacity and way masks
~~~~~~~~~~~~~~~~~~~~~~

The victim of a fill is chosen when the fill is installed, on the live state
of its set. The candidate ways of a fill are every way in shared mode and the
ways in the mask of the thread that allocated the MSHR entry in way-mask mode,
leaving out the retired ways of the set (section Way retirement). When every
way of the mask is retired in the set, the candidates are all the ways of the
set that are not retired. A set always keeps one way that is not retired, so
every fill has a candidate way.
A candidate way is evictable when it holds no write-set line of either
thread. An S line with an upgrade in flight is evictable. An invalid
evictable way is taken first, else the tree-PLRU choice among the evictable
ways. Which valid way the PLRU picks is not part of this interface. Hits are
allowed in every way in either mode.

The two masks may overlap. A way in both masks is a candidate for the fills
of both threads, and a W line in it is never evicted, whichever thread holds
it.

When no candidate way is evictable, every candidate way holds a W line and
the fill is handled as follows:

* A live transactional entry aborts its own thread with cause capacity and
  the line being filled. No other thread is aborted.
* A non-transactional entry aborts, with cause capacity and the line being
  filled, exactly those active transactions that hold a W line in a
  candidate way. This includes the entry's own thread when it holds one. A
  thread with no W line among the candidate ways is not aborted. W lines of
  a draining thread are waited for, and the entry is installed once a way
  is evictable.
* An entry whose transaction has aborted is not installed. The line is
  dropped like a silent clean eviction and CompAck is sent.

Read-set overflow
~~~~~~~~~~~~~~~~~

When a line with a thread's R bit is evicted, overflow mode abort aborts
that thread with cause capacity and the evicted line. Overflow mode spill
inserts the line into the thread's signature instead. The signature is two
1,024-bit filters with H3 hashes of the line address, cleared at commit and
abort. The evicted line is a member for every decision made after the
eviction, so a spilled line meets the same conflicts as a line with its R
bit (section Conflicts). The signature has false positives, which can abort
a transaction with cause conflict but never give wrong data. A testbench
must accept a conflict abort of a thread that has spilled as long as its
data checks pass.

Retry predictor
---------------

Each thread has a retry predictor. After the thread loses a conflict to a
transactional winner, the predictor holds the thread's next outer BEGIN for
a random back-off, so that a transaction retried against a long holder waits
for it instead of being refused again. The predictor is enabled by the
predictor field of CONTROL and is off after reset. The run, the hint, the
unit and the counters are kept whether or not it is enabled, and only the
hold depends on it.

Run
~~~

The run of a thread counts its consecutive conflict aborts lost to a
transactional winner. It is 8 bits wide and saturates at 255. The events
below change it in their cycle, and the new value is seen from the next
cycle.

.. list-table::
   :header-rows: 1
   :widths: 46 18 36

   * - Event of thread t
     - Run
     - Hold
   * - abort cycle, cause conflict, transactional winner
     - plus one
     - a new hold is drawn when the predictor is enabled
   * - abort cycle, cause conflict, non-transactional winner
     - unchanged
     - none
   * - abort cycle, any other cause
     - 0
     - none
   * - commit point
     - 0
     - none
   * - effect cycle of an ACK with ``abandon`` set
     - 0
     - ends
   * - effect cycle of an ACK with ``abandon`` clear
     - unchanged
     - unchanged
   * - reset
     - 0
     - ends

A conflict abort has a transactional winner when the thread loses to a
transactional request: a snoop of an older transaction (or of any
transaction under requester wins), a SnpRefuse or Cancel of the thread's
own request, and a local conflict lost to the other thread's transaction or
to the other thread's transactional fill. It has a non-transactional winner
when it loses to a plain load or store, local or snooped. Such a winner holds
no lines, so a back-off would not help.

Unit
~~~~

The unit *u* estimates how long a competing transaction holds its lines. It
is a running average of the thread's own committed transaction lengths. The
length *L* of a committed transaction is the commit-point cycle minus the
effect cycle of its outer BEGIN, clamped to 16 to 1,024. In the commit-point
cycle the unit becomes

.. math::

   u' = u + \lfloor (L - u) / 8 \rfloor

with the floor taken towards minus infinity (an arithmetic shift right by 3
of the signed difference). *u* is 64 after reset and stays within 16 to
1,024. Aborted transactions and the other thread's transactions do not
change it.

Draw
~~~~

Each thread has a 16-bit Galois LFSR. Its state in the first cycle after
reset (section Reset) is the seed ``16'hACE1 ^ {1'b0, t, core_id_i, 8'h00}``,
which differs by core and thread and is never zero, because bit 0 is always
set. In every later cycle it steps by ``s' = (s >> 1) ^ (s[0] ? 16'hB400 :
16'h0000)``.

In an abort cycle that draws a hold, with *k* the run counting this abort,
*K* the back-off limit of PREDICTOR, *C* the HOLD_CAP value and *s* the LFSR
state of that cycle:

* *n* = min(*k*, *K*), so 1 to 6;
* *r* = ``s[n-1:0]``, a number of units in [0, 2^n);
* the hold lasts *H* = min(*r* · *u*, *C*) cycles.

The hold is on in cycles c+1 to c+H of an abort cycle c, and off from c+H+1.
*H* may be 0. A checker that does not model the LFSR can test the bound:
the hold drawn in abort cycle c is on in at most

.. math::

   H_{max} = \min((2^{\min(k, K)} - 1) \cdot u, C)

consecutive cycles, starting at c+1, with *k*, *u*, *K* and *C* of cycle
c. *k* is the ``run`` of that abort's response.

Hold
~~~~

While the hold of thread t is on, an outer BEGIN of t is not accepted
(``tx_cmd_ready_o[t]`` is low for it). Nothing else is held: every command in
the aborted state is answered at once as before, so only a BEGIN presented
after the ACK waits, and loads, stores and commands of the other thread run
as before. Because the hold starts in the cycle after the abort, the time
the core takes to send its ACK counts against it.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Hold meets
     - Outcome
   * - ``interrupt_i[t]`` high
     - The hold ends in that cycle. An outer BEGIN presented in that cycle
       is accepted as without the predictor, and the transaction aborts
       with cause interrupt in the cycle after the BEGIN takes effect.
   * - a CONTROL write that clears the predictor field
     - The hold is off from the cycle after the write's access phase and
       does not resume.
   * - any other mode write (CONTROL with the predictor set, BUDGET,
       WAY_MASK, PREDICTOR, HOLD_CAP)
     - The hold keeps the length drawn at the abort. A new K, threshold or
       cap applies to later draws and hints.
   * - an ACK of t with ``abandon`` set
     - The hold ends after the ACK's effect cycle.
   * - an ACK of t with ``abandon`` clear, BEGIN, COMMIT or ABORT in the
       aborted state
     - No change. The command is answered at once.
   * - reset
     - The hold ends, and the run, the unit and the LFSR take their reset
       values.
   * - traffic of the other thread, snoops, fills
     - No change. A hold never holds the other thread and never changes its
       run or unit.

A hold never overlaps an active transaction of its thread, because the
BEGIN that starts one is accepted only when the hold is off, and the hold
ends whenever a BEGIN is let through early.

Hint
~~~~

Every response carries the thread's run (``tx_rsp_t.run``) as it stands
after the command or event that the response answers, and a hint
(``tx_rsp_t.hint``) that is ``HintFallBack`` when that run is at least the
fall-back threshold of PREDICTOR and ``HintRetry`` otherwise. On an abort
response the run counts the abort itself (or is 0 when the abort ended the
run). The hint binds nothing, and the core may retry or fall back as it
chooses. A core that falls back sends its ACK with ``abandon`` set.

Counters
~~~~~~~~

A cycle is a held cycle of thread t when t is idle, a BEGIN of t is presented
on the command port and the hold of t is on. HELD_CYCLES of t counts held
cycles, and HELD_BEGINS of t counts the held cycles whose previous cycle was
not a held cycle of t (one for each BEGIN held, when the core keeps its BEGIN
presented until it is accepted).

Error protection
----------------

Tags and data are protected by SECDED codes of the Hsiao type. The state,
R and W bits, PLRU bits, signatures and every buffer are flops and carry no
code.

Codes and storage
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 22 12 52

   * - Code
     - Payload
     - Check bits
     - Stored in
   * - data
     - a 64-bit word and its poison bit, 65 bits
     - 8
     - the words in the 16 data macros (fakeram_256x128), and the check bits
       and poison of both words of a row in a check macro
       (fakeram7_256x32) beside each data macro, at the same row
   * - tag
     - the tag, 27 bits (29 in the reduced build)
     - 7
     - the tags in the 12 tag register files (fakeregfile_128x64), and the
       check bits of the 8 ways of a set in one more register file of each
       of the three copies

Column j of the parity-check matrix is the j-th value of odd weight 3 or
more over the check width, taken by weight and then by value
(``DataCodeColumns`` and ``TagCodeColumns`` in ``ewh_pkg``). The check bits
are the XOR of the columns of the payload bits that are set. A syndrome of
zero is a clean read, a syndrome equal to one column or to one check bit is a
single error and is corrected, and every other syndrome is uncorrectable.

A check macro row holds ``chunk_meta_t``, 18 of its 32 bits, with word 0
(chunk bits 63:0) in bits 8:0 and word 1 in bits 17:9. In each 9-bit field
bit 8 is the poison bit and bits 7:0 are the check bits. Bits 31:18 are
written as zero and never read. A tag-check row holds way w's check bits in
bits 7w+6:7w, and bits 63:56 are unused.

The codeword bit order below is used by ERR_INJECT and by the testbench
backdoor.

.. list-table::
   :header-rows: 1
   :widths: 14 28 58

   * - Code
     - Codeword bit
     - Holds
   * - data
     - 0 to 63
     - data bits 0 to 63 of the word
   * - data
     - 64
     - the poison bit
   * - data
     - 65 to 72
     - check bits 0 to 7
   * - tag
     - 0 to 26 (0 to 28 reduced)
     - tag bits
   * - tag
     - 27 to 33 (29 to 35 reduced)
     - check bits 0 to 6

Every data write carries the check bits and poison of the rows it writes,
encoded by its writer. Every tag write is encoded once in the tag array and
the same codeword goes to all three copies, under the way mask of the tag.
Neither the macros nor the check RAMs are reset, so a way or word holds
anything until it is written.

Tag checks
~~~~~~~~~~

Each lookup port decodes the tag of every way of its set in C2, beside the
raw compare. A way counts only when its state is not invalid. The control
copy also leaves out a pinned way (section Way retirement), which it
compares under the corrected tag held for it instead of the stored one.
The port reports the lowest such way with a nonzero syndrome, one report
per port and cycle, in the cycle after C2 (``ecc_report_t`` with ``tag``
set, ``copy`` the port, ``set``, ``way``, the syndrome in
``syndrome[6:0]``, and ``line_known`` set with the line address of the
lookup). The load-port lookups that a tag scrub or a retire pass takes, and
the control-copy lookups of a tag scrub, report nothing.

A lookup that finds a tag error in any counted way of its set is not used,
because the way in error may be the one that holds the line
(``tag_error`` of ``lookup_result_t``). The operation behind it is repeated
after the way has been scrubbed:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Operation with a tag error
     - Outcome
   * - load, either port
     - ``LoadReplay`` in cycle t+4, with no R bit set, no PLRU touch, no miss
       and no abort; the core sends the load again
   * - store drain (ownership lookup, store write, read-merge-write,
       WriteClean copy)
     - no state change and no data write; the operation is retried
   * - fill install
     - no install; the line waits in its fill buffer and tries again
   * - snoop
     - SnpRetry with no state change; this is not a refusal and uses no
       budget

Every tag error queues a tag scrub of its way (section Scrubbing). A load
or snoop that retries on a tag error therefore completes once the scrub has
rewritten the way, or once the way has been retired. The bound is given in
section Scrubbing.

Injection
~~~~~~~~~

An armed injection with TAG clear flips codeword bit FIRST, and bit SECOND
as well when TWO is set, of word 0 of the lowest-numbered data macro written
in the first cycle with a data write. Word 0 is bits 63:0 of the chunk that
the macro holds, so the word flipped is word 2b of the line written to bank
b. An armed injection with TAG set flips the same bits of the codeword of
the next tag write, in all three copies. The flip is applied to what is
stored, so the writer's own value is unchanged. Each array signals the
injection in the cycle of that write, and the register then clears.

Scrubbing
~~~~~~~~~

A scrub rewrites a way's tag, or one row of a way's data, with its
corrected value. Data scrubs, their queue and their bound are specified in
section Data errors. Of the 4 entries of the scrub queue, one is kept for
tag scrubs, so a queue full of data scrubs never keeps a tag scrub out.

A tag scrub reads the way's tag and check bits from the control copy and
writes the corrected codeword to all three copies. When the control copy is
uncorrectable, the scrub reads the way from load port 0's copy, and then
from load port 1's, taking that port's lookup for one cycle (section Load
port ready). A scrub of a way that is invalid by then writes nothing. A fill
install writes the tags of all three copies, so it drops a queued tag scrub
of its set and way, and a tag scrub already started on that way is ordered
with the install so that it never writes back a tag read before it.

The kept entry holds one way. A tag error of the way it holds is merged,
and a tag error of another way while it is in use is counted and logged but
not queued, so the next lookup that finds it queues it again. A tag scrub
uses no data macro. It goes ahead of every other control-port operation and
waits only while another operation holds a reservation, until it has waited
``ReserveWait`` cycles and reserves the control port itself.

With the kept entry free, a way that is scrubbed once is rewritten no later
than the cycle given below, counted from the cycle l of the first lookup
that found the error (l = t+1 for a load accepted in cycle t). Every lookup
of the set that reads the tags in that cycle or later finds the rewritten
codeword, so a load accepted in the cycle before it or later, and a snoop
whose lookup comes in it or later, complete. Each lookup before that finds
the error again, is answered as in section Tag checks and is reported.

=================================  ===================================
Copy the tag is taken from         Way rewritten by cycle
=================================  ===================================
control copy                       l+8+2 × ``ReserveWait``
load port 0's copy                 l+11+2 × ``ReserveWait``
load port 1's copy                 l+14+2 × ``ReserveWait``
=================================  ===================================

With the default ``ReserveWait`` of 4 these are l+16, l+19 and l+22.

A stuck bit brings the error back after the rewrite, and the way is then
retired (section Way retirement), so a retry on a tag error is bounded by
one scrub and one retire. Let l' be the first lookup after the rewrite that
finds the error again, in the copy that holds the stuck bit. The way is
invalidated no later than cycle l'+7+``ReserveWait``, or l'+6 when the
retire is granted as soon as it asks. Every lookup of the set that reads
the tags in the cycle of the invalidation or later leaves the way out, so a
load accepted in the cycle before it or later, and a snoop whose lookup
comes in it or later, complete. This holds when all of the following hold
from cycle l'+2 until the invalidation:

- the write-back buffer has at least 4 free entries,
- no data scrub or data retire is in flight or presented by the queue,
- no way whose three tag copies are lost waits for the retire operation,
- the way is not written back, or one of its three tag copies is
  correctable.

When the copy with the stuck bit is looked up in every cycle, l' is the
cycle after the rewrite, and a way whose tag the scrub takes from the
control copy is invalidated no later than l+16+3 × ``ReserveWait`` (l+28
with the default ``ReserveWait``).

These bounds do not hold for a way with the W bit of a thread that is
draining or at its commit point. The retire pass pins such a way instead of
invalidating it, when one of its three tag copies is correctable (section
Way retirement). For a pass granted in cycle g, which would invalidate the
way in g+2, every control-copy lookup of the set that reads the tags in
cycle g+2 or later finds the way under its corrected tag, and one that reads
them in g+1 or earlier still finds the error. The store writes, fill
installs, WriteClean copies and snoops of the set are thus bounded as above
with cycle g+2 in place of the invalidation, and the committed stores drain.
After the release of the thread's W bits the error is found again, and the
way is retired within one more scrub and one retire.

Way retirement
~~~~~~~~~~~~~~

The queue remembers the set, way and row of the last 4 scrubs it has
completed, tag scrubs and data scrubs alike, and for a tag scrub the tag
copies whose lookups reported the way. A tag error found again in a way
whose tag was scrubbed, by a lookup of one of those copies, or an error found
again in a row that was scrubbed, is taken as a stuck bit, and the way is
retired instead of being scrubbed again. A stuck bit stays in its copy, so a
tag error that another copy reports after the scrub is scrubbed again. The
retire operation reads the way's tag (below) and the line's 8 words, both
corrected. A line in M is written back with a WriteBack under that tag,
each lost word poisoned. Every active transaction with an R or W bit on the
line aborts with ``CauseError`` and the line address. The way is invalidated
and its set and way enter the retired-way table of 8 entries.

Victim selection never picks a retired way, and the way masks of the
capacity mode exclude it. A retired way never holds a line again, so its
tag and data syndromes no longer count. The table is cleared by reset only.
When the table is full, ERR_STATUS.RETIRE_FULL is set, and a recurring error
is then scrubbed again, counted and logged, but its way is not retired.

Entries are filled in order from entry 0. RETIRED_COUNT gives the number in
use, and RETIRED_WAY i reads the set and way of entry i with VALID set once
the entry is filled, and zero before. A way enters the table in the cycle in
which the retire operation invalidates it, and from the next cycle no victim
selection picks it. A read whose access phase is in the next cycle sees the
new entry.

A completed scrub is one whose queue entry is freed after its pass, whatever
the pass found, except a tag scrub that finds all three copies uncorrectable,
whose way is invalidated without a table entry (section Uncorrectable
errors). An error report is compared with the completed scrubs from
the second cycle after the scrub's write, so a report of a read made before
that write never counts as a recurrence. The history is not cleared by
installs, because a stuck bit stays with the way when its line changes.

A data report that recurs is queued, or merged into the queued scrub of its
row, as a retire operation in place of a data scrub. The retire operation
takes the queue's turn like a data scrub and the same entry, and the two
are never in flight together.

A tag report that recurs is taken into the entry kept for tag scrubs as a
retire operation of its way, so a queue full of data scrubs never keeps it
out. A recurring report that meets a tag scrub of its way waiting there is
merged, and the scrub runs.
It goes ahead of the data entries and waits only for a data scrub or data
retire that is in flight or already presented. A tag report of another way
that meets the kept entry in use is counted and logged but not queued, as
for a tag scrub.

A retire pass can start when the queue presents it, no data scrub, retire
pass or tag scrub operation is in flight, no way whose three tag copies are
lost waits for the retire operation, and the write-back buffer has at least
4 free entries. While a retire waits for the write-back buffer, the queue
presents the data scrubs behind it, so a full write-back buffer holds back
no data scrub. A pass that can start holds the ready of both load ports low
for one cycle before it asks for the control port (section Load port
ready).

The table never takes the last way of a set that is not retired, so with
seven ways of a set retired the eighth stays in service. A retire operation
that the table cannot take, because it is full or because the way is the
last of its set, sets ERR_STATUS.RETIRE_FULL and goes back to the queue as a
data scrub of its row, or for a tag error as a tag scrub of its way in the
kept entry. Such a way is scrubbed again at each recurrence, and its errors
are counted and logged. RETIRE_FULL is set in the same update as a report
raised in the cycle of that decision (section Error registers). A retire of
a way that is already in the table does nothing.

The retire operation acts on the state of the way as it finds it:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - State of the way
     - Retire
   * - invalid
     - the way enters the table, nothing else
   * - S or E, or M with the W bit of an active transaction
     - invalidated; no data leaves, because the home node holds the line
       (for a W line its data from before the transaction)
   * - M with no W bit
     - written back and invalidated
   * - W bit of a thread that is draining or at its commit point
     - not retired yet, because the committed stores still to drain need
       the line. A tag retire pins the way under its tag and frees its
       entry. A data retire returns to the queue and is tried again.

A pinned way is compared by the control copy's lookups under the corrected
tag of the pinning pass, and its check bits do not count, as long as it
holds the W bit of its thread. The committed stores therefore drain, and
snoops of the set are answered as for a clean tag. The pin ends with the
release of that thread's W bits after its drain, with an abort or with an
invalidation of the way, and reset clears it. A tag scrub writes the same
tag and leaves it in place. The stuck bit is then found again and the way is
retired as above. The pinning pass frees the kept entry so that the tag
scrub of another way, which the same drain may need, is not kept out. One
way is pinned at a time and a new pin replaces the old one, so two stuck
ways under one thread's committed stores take one more scrub and retire
each time the drain moves from one to the other.

Every active transaction that is not at its commit point and has an R or W
bit on the way aborts with ``CauseError`` in the cycle after the
invalidation, under both conflict policies. The WriteBack leaves through
the write-back buffer as an eviction, so a snoop of the line that follows
the invalidation is answered from the buffer.

The retire pass looks up the way's set on the control copy and on the
copies of both load ports in the cycle after its grant. The way's tag is
the corrected tag of the control copy. When the control copy is
uncorrectable, it is the corrected tag of load port 0's copy, and when that
is uncorrectable too, of load port 1's. The pin, the WriteBack and the line
address of the aborts use that tag.

When all three copies are uncorrectable in the pass, the tag is lost. A way
that needs no WriteBack and has no W bit of a thread that is draining or at
its commit point is then retired, and the aborts carry the line address of
the report. Any other way is not retired in that pass, and its retire is
demoted. A data retire goes back to the queue as a data scrub of its row,
and the tag is left to its own scrub. A tag retire goes back to the kept
entry as a tag scrub, which finds the three copies uncorrectable, and the
way is invalidated as in section Uncorrectable errors.

Uncorrectable errors
~~~~~~~~~~~~~~~~~~~~

The R and W bits of a line decide which transactions abort, and where the
line's data lives decides what becomes of the line. A transactional load
that reads a lost word aborts its own thread at once (section Data errors).
The line's fate is decided by the data scrub that the error queues, with the
outcomes of section Data errors: a clean line is invalidated and refetched,
a dirty line without a W bit of an active transaction keeps its place with
the lost word poisoned, and a line with a W bit of an active transaction is
left to that transaction, whose abort invalidates it. The home node then
holds the data from before the transaction (WriteClean rule). A data scrub
that invalidates a clean line also aborts every active transaction with an R
bit on it, for example one that read another word of the line after the
error was found.

A tag whose three copies are all uncorrectable has lost its line address.
The tag scrub then invalidates the way and aborts every active transaction
with R or W on it with ``CauseError`` and the address of the access that
found the error. A clean way loses nothing, because the home node keeps the
cache on its sharer list as after a silent eviction. A way in M without W of
an active transaction also sets ERR_STATUS.FATAL, because the home node
still records the cache as the owner of a line whose data is lost. So does
a way with W of a committed transaction, in E or M, because the stores that
the transaction has still to drain to it are dropped (below).

The invalidation is made by the retire operation, which takes the way from
the tag scrub ahead of its queued work and without entering it in the table.
It is granted no earlier than the cycle after the tag scrub ends, and once
the data scrub or retire pass in flight has ended. The way is invalidated in
its C2, the aborts land in the next cycle, and FATAL is set in the same
update as a report raised in that C2. The way is invalidated even when a
committed transaction still has stores to drain to it, because every lookup
of its set fails until then.

The committed stores of such a line that are still in the store buffer are
dropped. Each is popped without a data write or a state change when it
reaches the head of its buffer and its store write finds the line without
its thread's W bit, either absent or fetched again by another request. The
line's data is known lost and FATAL reports it, so writing the rest of the
transaction's stores over the home node's copy would only hide the loss.
Committed stores of other lines drain as usual, and the thread's W bits are
released when its last committed store has left. Later stores of the line
look it up again like any store whose line is not in the cache.

Registers
---------

The APB slave decodes ``apb_paddr_i[11:0]``. Every access takes zero wait
states. ``apb_pready_o`` is high in every access phase after reset, and
``apb_prdata_o`` and ``apb_pslverr_o`` are valid in the access phase. A write
takes effect at the end of its access phase, and the new value is used from
the next cycle. Registers are 32 bits. Bits not listed read as zero and
ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 14 18 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4557_4801
     - identification
   * - 0x004
     - VERSION
     - RO
     - 0x0000_0102
     - [15:8] major release, [7:0] minor release (release 1.2)
   * - 0x008
     - CONTROL
     - RW
     - 0
     - [0] policy (0 requester wins, 1 older wins), [1] capacity (0 shared
       ways, 1 way masks), [2] overflow (0 abort, 1 spill to signature),
       [3] retry predictor (0 off, 1 on)
   * - 0x00C
     - BUDGET
     - RW
     - 256
     - [10:0] refusal budget in cycles, 16 to 1,024
   * - 0x010
     - WAY_MASK
     - RW
     - 0x0000_FFFF
     - [7:0] thread 0 mask, [15:8] thread 1 mask, each nonzero
   * - 0x014
     - STATUS
     - RO
     - 0
     - per thread t at bit 16*t: [2:0] depth, [3] active, [4] aborted
       (awaiting ACK), [5] draining committed stores, [15:8] retry run
   * - 0x018
     - ABORT_RUN
     - RO
     - 0
     - [15:0] thread 0 and [31:16] thread 1 consecutive aborts since the
       last commit, saturating
   * - 0x01C
     - PREDICTOR
     - RW
     - 0x0000_1004
     - [2:0] back-off limit K, 1 to 6, [15:8] fall-back threshold of the
       run, 1 to 255
   * - 0x020
     - HOLD_CAP
     - RW
     - 0x0000_0200
     - [15:0] longest hold in cycles, 0 to 65,535 (0 holds nothing)
   * - 0x024 + 0x8*t
     - HELD_BEGINS
     - RO
     - 0
     - outer BEGINs of thread t held by the retry predictor
   * - 0x028 + 0x8*t
     - HELD_CYCLES
     - RO
     - 0
     - held cycles of thread t
   * - 0x040 + 0x20*t
     - COMMITS
     - RO
     - 0
     - commits of thread t
   * - 0x044 + 0x20*t
     - ABORTS_CONFLICT
     - RO
     - 0
     - aborts of thread t with cause conflict
   * - 0x048 + 0x20*t
     - ABORTS_CAPACITY
     - RO
     - 0
     - with cause capacity
   * - 0x04C + 0x20*t
     - ABORTS_EXPLICIT
     - RO
     - 0
     - with cause explicit
   * - 0x050 + 0x20*t
     - ABORTS_INTERRUPT
     - RO
     - 0
     - with cause interrupt
   * - 0x054 + 0x20*t
     - ABORTS_NESTING
     - RO
     - 0
     - with cause nesting overflow
   * - 0x058 + 0x20*t
     - ABORTS_DISALLOWED
     - RO
     - 0
     - with cause disallowed access
   * - 0x05C + 0x20*t
     - ABORTS_ERROR
     - RO
     - 0
     - with cause error
   * - 0x080
     - ERR_STATUS
     - W1C
     - 0
     - [0] CORRECTED, [1] UNCORRECTED, [2] FATAL, [3] LOG_OVERFLOW,
       [4] RETIRE_FULL
   * - 0x084
     - ERR_IRQ_ENABLE
     - RW
     - 0
     - interrupt enable of each ERR_STATUS bit, at the same position
   * - 0x088
     - ERR_LOG
     - RO, [31] W1C
     - 0
     - [0] TAG, [2:1] COPY, [3] UNCORRECTABLE, [4] LINE_KNOWN, [11:5] SET,
       [14:12] WAY, [17:15] WORD, [25:18] SYNDROME, [31] VALID
   * - 0x08C
     - ERR_LOG_LINE
     - RO
     - 0
     - bits [31:0] of the logged line address
   * - 0x090
     - ERR_LOG_LINE_HI
     - RO
     - 0
     - [1:0] bits [33:32] of the logged line address
   * - 0x094
     - ERR_TAG_CORRECTED
     - RO
     - 0
     - correctable tag errors, saturating
   * - 0x098
     - ERR_TAG_UNCORRECTED
     - RO
     - 0
     - uncorrectable tag errors, saturating
   * - 0x09C
     - ERR_DATA_CORRECTED
     - RO
     - 0
     - correctable data errors, saturating
   * - 0x0A0
     - ERR_DATA_UNCORRECTED
     - RO
     - 0
     - uncorrectable data errors, saturating
   * - 0x0A4
     - ERR_INJECT
     - RW
     - 0
     - [0] ARMED, [1] TAG, [2] TWO, [14:8] FIRST, [22:16] SECOND
   * - 0x0A8
     - RETIRED_COUNT
     - RO
     - 0
     - [3:0] entries of the retired-way table in use, 0 to 8
   * - 0x0C0 + 0x4*i
     - RETIRED_WAY
     - RO
     - 0
     - entry i of the retired-way table, i from 0 to 7: [6:0] SET, [10:8]
       WAY, [31] VALID

The commit, abort and held counters are 32 bits and wrap. A commit counts at
its commit point and an abort at its abort cycle, so a read whose access
phase is the next cycle or later sees it. The held counters count in
the held cycle (section Retry predictor). They sit at 0x024 to 0x030, outside
the per-thread blocks at 0x040, which are full. The STATUS fields of a thread
follow its state (section Transaction commands), with active and aborted never
both set. The aborted field is set from the cycle after the abort cycle and
the draining field from the cycle after the commit point.

An access is answered with PSLVERR, and changes nothing, in these cases:

* a write to a read-only register;
* a read or write of an offset not in the table, which includes every offset
  with bits [1:0] nonzero and the gaps at 0x034 to 0x03C, 0x0AC to 0x0BC
  and 0x0E0 to 0xFFC;
* a write to CONTROL, BUDGET, WAY_MASK, PREDICTOR or HOLD_CAP while either
  thread is active;
* a write to BUDGET whose bits [10:0] are below 16 or above 1,024;
* a write to WAY_MASK with bits [7:0] or bits [15:8] zero;
* a write to PREDICTOR whose bits [2:0] are zero or above 6, or whose
  bits [15:8] are zero;
* a write to ERR_INJECT whose FIRST, or whose SECOND with TWO set, is not
  below the codeword width of the array that TAG chooses (section Error
  registers).

A read answered with PSLVERR returns zero. Whether a thread is active is
taken from its state at the start of the access cycle. A write to CONTROL,
BUDGET, WAY_MASK, PREDICTOR or HOLD_CAP that takes effect is a mode write, and no outer BEGIN
takes effect in its access cycle (section Transaction commands). A mode write
therefore always sees both threads outside transactions. The error registers
are not modes. They take writes at any time, also while a thread is active,
and a write to them is not a mode write.

Error registers
~~~~~~~~~~~~~~~

Errors found by the SECDED checks of the tag and data arrays are counted and
logged in the registers at 0x080 to 0x0A4, and can raise ``err_irq_o``. Each
error is reported by the unit that uses the value, at most once per unit and
cycle, and one report is one error. Several units can report in one cycle.
They are ranked as follows, and the log takes the report of the lowest index.

=====  ============================================
Index  Reporter
=====  ============================================
0      load port 0
1      load port 1
2      tag lookup of the copy of load port 0
3      tag lookup of the copy of load port 1
4      tag lookup of the control-port copy
5      store drain
6      fill path
7      snoop unit
=====  ============================================

Data reports of the load ports and the store drain carry the line address
(LINE_KNOWN 1), as those of the fill path and the snoop unit do.

A report raised in cycle n is taken into the counters, ERR_STATUS and ERR_LOG
at the end of cycle n+1, so a read whose access phase is cycle n+2 or later
sees it. A write whose access phase is cycle n+1 meets the report in the same
update, as described below.

Each error counter adds every report of its kind in a cycle, up to eight at
once. The error counters stop at 2^32-1 and are cleared by reset only.

ERR_STATUS bits are set by reports and cleared by writing 1 to them. A report
sets CORRECTED when it is correctable and UNCORRECTED when it is not. Every
report that is not logged sets LOG_OVERFLOW, whether it meets VALID set or
comes beside the logged report of its cycle. When a write clears a bit in the
cycle in which a report sets it, the bit stays set. RETIRE_FULL is set by a
retire operation that the table cannot take (section Way retirement). FATAL is
set when a way in M loses all three copies of its tag (section Uncorrectable
errors).

``err_irq_o`` is a registered level. It is high in a cycle exactly when
ERR_STATUS AND ERR_IRQ_ENABLE was nonzero in the previous cycle, and low from
reset until then. A report in cycle n therefore raises it in cycle n+3 when
its bit is enabled, and a write of ERR_STATUS or ERR_IRQ_ENABLE in access
cycle m changes it in cycle m+2. Software clears the interrupt by clearing the
status bits.

ERR_LOG holds one error while VALID is set. With VALID clear, the first cycle
with a report loads the fields from the report of the lowest index and sets
VALID. Writing 1 to bit 31 clears VALID and re-arms the log, and a report
taken in the cycle of that write is logged, without LOG_OVERFLOW. Writes to
the other bits of ERR_LOG are ignored. The fields keep their values after
VALID is cleared.

=============  ===============================================================
Field          Value
=============  ===============================================================
TAG            1 for a tag error, 0 for a data error
COPY           tag errors: the copy that was read (0 load port 0, 1 load port
               1, 2 control port); zero for data errors
UNCORRECTABLE  1 when the error could not be corrected
LINE_KNOWN     1 when ERR_LOG_LINE and ERR_LOG_LINE_HI hold the line address
               of the error; with 0 both read zero
SET, WAY       set and way of the line or tag
WORD           data errors: the word of the line, 0 to 7 (bits [5:3] of the
               byte offset); zero for tag errors
SYNDROME       data errors: the 8-bit syndrome; tag errors: the 7-bit
               syndrome in [24:18], with bit 25 zero
=============  ===============================================================

ERR_INJECT flips one or two bits of a codeword as it is written, to test the
checks. A write with ARMED set arms it. TAG chooses the array (0 data, 1 tag),
FIRST is the bit flipped, and with TWO set SECOND is flipped as well. Codeword
bits are numbered from the payload up, then the check bits:

=====  ================================================================
Array  Codeword bits
=====  ================================================================
data   0 to 63 the word, 64 its poison bit, 65 to 72 the check bits
       (width 73)
tag    0 to 26 the tag, 27 to 33 the check bits (width 34); in the
       reduced build of 32 sets 0 to 28 and 29 to 35 (width 36)
=====  ================================================================

The data array applies an armed injection in the first cycle with a data
write, to word 0 of the lowest-numbered macro written in that cycle. The tag
array applies it to the next tag write, in the codeword of the written way in
all three copies. ARMED reads 1 until the chosen array has applied the
injection, and clears itself at the end of that cycle. A write with ARMED
clear withdraws an injection that has not been applied. A write in the cycle
in which the injection is applied replaces the register. SECOND is stored
but not checked when TWO is clear.

Performance targets
-------------------

Fairness under older wins is measured on one workload. Four cores, and so
eight threads, share 8 counters of 64 bits, each on a line of its own. Every
thread runs the same program, a transaction followed by a think time drawn
uniformly from 0 to 20 cycles, over and over. The transaction has one of
two shapes:

===============  ============================================================
Shape            Transaction
===============  ============================================================
one counter      one of the 8 counters, chosen at random, is loaded, stored
                 back plus one, and the transaction commits
every counter    each of the 8 counters, in a random order, is loaded and
                 stored back plus one, and the transaction commits
===============  ============================================================

Both shapes run under older wins with budgets of 16 and 1,024 cycles,
against the testbench's home node with fabric latencies of 2 to 10 cycles.
Commit counts are compared over a fixed window that follows a warm-up of
5,000 cycles. The window is 60,000 cycles for one counter. Every-counter
transactions run one at a time, so their window is 1,000,000 cycles at a
budget of 16 and 1,500,000 cycles at 1,024, and a run in which the lowest
thread commits fewer than 200 transactions in its window is not a
measurement. Each combination runs on five seeds, and its figure is that of
the worst seed. The targets are met when,
in every run, the lowest thread's commit count is at least 80% of the
highest and no transaction takes more than 16 conflict aborts. At the end of
a run every counter holds its starting value plus the number of committed
transactions that incremented it.

Reset
-----

The block has one reset domain. ``rst_ni`` is asserted asynchronously and
released through a two-stage synchronizer, so the logic leaves reset at the
second rising edge of ``clk_i`` at which ``rst_ni`` is sampled high. Every
ready output is enabled by a register that is set one cycle later. The first
cycle after reset is therefore the cycle that begins at the third rising edge
at which ``rst_ni`` is sampled high.

Counting from 1 the rising edges at which ``rst_ni`` is sampled high, the
logic leaves reset at edge 2 and the ready registers are set at edge 3. The
first cycle after reset runs from edge 3 to edge 4, so the first transfer on
any port is taken at edge 4. A request offered in an earlier cycle is not
taken and must be held or offered again.

While ``rst_ni`` is low, and until the first cycle after reset, every ready
output (``load_req_ready_o``, ``store_req_ready_o``, ``tx_cmd_ready_o``,
``apb_pready_o``, ``fab_snp_ready_o``, ``fab_rsp_in_ready_o``,
``fab_dat_in_ready_o``) and every valid output (``load_rsp_valid_o``,
``tx_rsp_valid_o``, ``fab_req_valid_o``, ``fab_rsp_out_valid_o``,
``fab_dat_out_valid_o``) is low, and ``apb_pslverr_o`` is low.
``store_buffer_empty_o`` is high. No port accepts a transfer.

In the first cycle after reset the block accepts a load on
each port (subject to the precedence rule, with port 1 first), a store of
either thread, any command of either thread including an outer BEGIN, a
snoop, an incoming response or data beat and an APB access.

After reset every line is invalid, no R, W or signature bit is set, every
buffer and MSHR entry is free, every counter and consecutive-abort count is
zero, no thread is in a transaction, no timestamp is kept and the registers
hold their reset values. The data and tag macros are not reset, and nothing
depends on their contents before they are written.

A reset forgets every request in flight, dirty line and buffered store.
The core and the home node must be reset with the block, and memory contents
after a reset in mid-traffic are those the home node keeps.

Requests that meet
------------------

Every decision that reads the state of a line and changes it (a load's tag
compare, a store write or ownership lookup, a fill install, a snoop) is made
on the live state in one cycle, and these decisions are ordered one after
another. The table gives the outcome wherever requests meet on one address
or resource. "Free" means that either order is correct and a testbench must
accept both.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Meeting
     - Outcome
   * - Two loads in one cycle to one chunk of one line
     - Both accepted, one read serves both.
   * - Two loads in one cycle to one macro, different chunks
     - The port with precedence is accepted, the other port's ready is low.
   * - Two loads to one line in different chunks and banks
     - Both accepted.
   * - Load and a buffered store of its own thread
     - Forwarded per byte, youngest store first. All bytes covered answers
       like a hit even when the line misses. Some bytes covered answers with
       merged data when the line hits and replays when it misses.
   * - Load and a buffered store of the other thread
     - No forwarding. The load reads the cache and sees the store only after
       it is written. Free.
   * - Load and a store drain write to its line
     - Free. The load returns the old or new bytes, or replays when the write
       changes the line's state in the load's tag-compare cycle.
   * - Transactional load and a control-port operation (ownership lookup,
       drain, fill or snoop) on its line in one cycle
     - The load compares its line with the control port's line of that cycle
       and replays without setting R on a match, whichever thread the
       operation belongs to.
   * - Store drain and snoop on one line
     - Free. With the snoop first the store loses ownership and asks again.
       With the drain first the store is written and the snoop takes the new
       data. A drain whose line was snooped between its lookup and its write
       repeats its lookup.
   * - Snoop and a pending fill of the same line
     - The snoop is answered from the cache state without regard to the
       MSHR entry, also when the entry is a transactional read. The fill
       installs later with the snooping requester's data. An S line with an
       upgrade in flight is invalidated by SnpUnique, and the ReadUnique fill
       brings data.
   * - Snoop and a write-back or WriteClean of the line
     - A line valid in the cache is answered from the cache, and every
       write-back entry of the line becomes stale. A line invalid in the
       cache is answered from the youngest entry of the line that is not
       stale. The write-back is still sent and the home node drops it as
       stale.
   * - Two write-backs of one line
     - At most one is sent and unacknowledged, the second waits for the
       WbAck. A snoop takes the youngest entry's data and marks the older
       stale.
   * - Miss and a waiting write-back of its line
     - The entry is allocated and its request held until every write-back
       of the line has its WbAck.
   * - Snoop decided before the commit point (up to the cycle in which the
       outer COMMIT is accepted)
     - The thread is active. A snoop that the thread loses aborts it in the
       cycle after the decision, at the latest in the COMMIT's effect cycle.
       The commit does not happen and the COMMIT is answered ``TxAborted``
       with cause conflict and the snoop's line.
   * - Snoop decided in the commit-point cycle (the outer COMMIT's effect
       cycle)
     - The thread counts as committed. A line with its W bit is answered
       SnpRetry. A line with its R bit, or a signature hit, is no conflict
       and is answered from the line's state, and SnpUnique invalidates the
       line. No abort and no refusal come from the thread, and the commit
       happens. A thread with a cause registered in the cycle
       before does not reach its commit point (the previous row). It counts
       as active and is decided as in any other cycle, and it is already
       aborting, so the snoop's own conflict is dropped.
   * - Snoop decided after the commit point
     - A line with the committed W bit gets SnpRetry until the last committed
       store is written. Each committed store takes at most two data-macro
       slots, so the wait is bounded by the store-buffer depth. The read set
       and signature were cleared at the commit point.
   * - Local conflict (load pipe, store drain, fill) decided in the holder's
       commit-point cycle
     - The holder counts as committed. The load replays and the drained
       store retries, and they find the committed W bit later. A fill whose
       line holds the committed W bit aborts its own transaction and
       installs the line without W. An R bit or signature hit of the holder
       is no conflict for the fill.
   * - Winning access and the losing thread's abort in the next cycle
     - The load replays and the drained store or ownership lookup is
       retried. A fill that aborts a holder is not installed, and its install
       is tried again at once, after the abort has landed.
   * - Transactional access of an aborted thread and a line kept by the
       access that aborted it
     - The load replays without setting R, hit or miss. The store's
       ownership lookup is retried without W and without a request. Both
       go ahead once the winner's retry has performed (section Aborts).
   * - Retry of a winning access and the thread it aborted
     - The retry goes ahead and aborts nobody on that line, because the
       thread cannot have touched it. A signature hit of the thread on the
       line is ignored by a retried fill or drain operation.
   * - Access of the fill path, the drain or a load port that would abort a
       thread from which that unit keeps a line for another access
     - No decision and no abort. The load replays and the store or fill is
       retried until the first access has performed.
   * - Other thread's access and a committed drain
     - The load replays and the store retries until the drain ends.
   * - Abort and transactional loads in flight
     - No response after the abort cycle, no R bit set.
   * - Abort and transactional store writes in flight
     - Dropped, including a write in the abort cycle. A W bit set in the
       abort cycle is cleared with the invalidate.
   * - Abort and non-transactional work of the thread
     - Unaffected. A plain partial store in its read-merge-write is written,
       and a plain miss issued before BEGIN is answered.
   * - Abort and a pending fill
     - The targets of the thread's transaction are dead. The fill installs
       as an ordinary line with the granted state and no R or W bit, and
       CompAck is sent. A Cancel of the entry aborts nothing.
   * - Abort and a request of its transaction, sent or not
     - The request carries ``tx`` 1 and its transaction's age (section
       Requester age and transactional flag), so an older holder refuses it
       and it never aborts an older holder. A Cancel of it after the abort
       cycle ends the entry without a fill or CompAck and aborts nothing.
       Every target of such an entry is dead, because a non-transactional
       miss never joins a transactional entry and replays until the entry
       ends.
   * - Abort and a transactional miss in the abort cycle
     - Free. The miss is refused and replays, or it is taken into the MSHR
       file as a dead target. Either way it gets no response. An ownership
       miss of the store buffers in the abort cycle is dropped and sends no
       ReadUnique.
   * - Abort and a write-back
     - Unaffected. A WriteClean keeps the data from before the transaction.
   * - Conflict between the two threads of one core
     - Local check with the rules of section Conflicts.
   * - Mode write and outer BEGIN
     - The mode write takes effect and the BEGIN waits for the next cycle.
       A mode write while a thread is active gets PSLVERR.
   * - Abort causes of one thread in one or adjacent cycles
     - Causes decided in one cycle land together and the highest-ranked
       wins. A cause decided in the abort cycle of another carries the old
       epoch and is dropped, so the abort reports the first cause, in either
       order of two causes in adjacent cycles.
   * - Abort cycle and a command of the thread
     - The abort answers a command accepted in the abort cycle or acting in
       it. An ABORT or eighth BEGIN acting in the abort cycle is answered with
       the registered cause, also when that ranks lower, because its own
       cause is decided in the abort cycle.
   * - Fill with no evictable way
     - See section Capacity and way masks.
   * - Miss and an MSHR entry of the line
     - Joins it when the merge rules allow, else replays until the entry
       ends.
   * - Two misses to one line in one cycle
     - The miss of port 0 is taken, and the miss of port 1 replays. An
       ownership miss of the store buffers in that cycle is asked again
       later.
   * - Ownership miss and a fill or snoop of its line between its lookup
       and the MSHR file
     - A fill install of the line leaves the miss refused, and the next
       lookup finds the line owned. After a snoop the ReadUnique is sent as
       decided.
   * - Cancel and an MSHR entry
     - The entry ends without a fill or CompAck. If it belongs to the
       thread's running transaction, the thread aborts with cause conflict
       and the line and keeps its timestamp. If that transaction has
       already ended, committed or aborted, nothing else happens, also when
       the thread has begun a new transaction since.
   * - Store or BEGIN and an abort in the same cycle
     - A store accepted in the abort cycle is transactional and discarded,
       and no ownership request is made for it. A BEGIN accepted in the abort
       cycle is answered ``TxAborted``.
   * - Two snoops to different lines
     - Independent, answered in any order.
