Physical design
===============

ewh_l1d is synthesized and laid out with the OpenROAD flow scripts on the
ASAP7 PDK, at one clock of 320 MHz. The 16 data RAMs map to fakeram_256x128
macros, their 16 check RAMs to fakeram7_256x32 macros, and the 12 tag
register files and 3 tag-check register files to fakeregfile_128x64 macros,
47 macros in all. The RAM wrappers select the macros when
``EWH_ASAP7_MACROS`` is defined, so every other build keeps the behavioural
models. Synthesis and layout use one flow
configuration (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``).

Running the flow
----------------

make synth and make pnr run the flow's own makefile with its work folders
under ``BUILD`` (``build/syn`` by default). ``FLOW_HOME`` must point to the
flow. make cells, make layouts, make gate, make gate-smoke and make
gate-smoke-rtl are targets of ``syn/Makefile`` only, so they are run as, for example, ``make -C syn gate``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - What it runs
   * - make synth
     - Yosys synthesis of the full-size ewh_l1d with the macros, then
       OpenSTA on the synthesized netlist at the slow corner (WC Liberty
       files and the three macro Liberty files). The timing report is
       ``ewh_l1d_synth_wc.rpt`` in ``BUILD``. It lists the worst paths, the
       worst and total negative slack, and the failing endpoints counted by
       unit. make synth ends with make cells.
   * - make cells
     - the cells and cell area of each unit of ewh_l1d, read from the
       hierarchical netlist and the WC Liberty files, in
       ``ewh_l1d_cells_by_unit.txt``. ``CELLS_NETLIST`` and ``CELLS_REPORT``
       select another netlist and report file.
   * - make pnr
     - the whole flow (floorplan, placement, clock tree, routing, final
       reports) for each unit in ``PNR_UNITS`` in turn, in ``build/syn``,
       then for each unit in ``PNR_REDUCED_UNITS`` from the reduced build,
       in ``build/reduced/syn`` (``REDUCED_BUILD``). Every routed unit gets
       a timing run with extracted parasitics at both corners, and make
       layouts ends the run. The timing run writes
       ``logs/asap7/<unit>/base/7_signoff.log``, which gives the worst setup
       and hold slack per corner, the unrouted nets and the router DRC
       violations. make pnr fails when a unit's flow stops or when make
       layouts fails.
   * - make layouts
     - one table of every layout in the work folders of ``LAYOUT_BUILDS``
       (``BUILD`` and ``REDUCED_BUILD`` by default), written to
       ``layouts.txt``, with the cells after synthesis, the routed area, the
       setup and hold slack at WC and BC, the unrouted nets and the router
       DRC violations, followed by the list of units of ewh_l1d (Unit
       layouts, below). A layout without a signoff log is listed as
       unfinished. It fails on a missing log, a missing line or a value
       that is not a number, on any finished layout that misses a target,
       and on any unit of ewh_l1d without a finished layout.
   * - make gate
     - the reset check of one netlist under Icarus (Gate-level check, below)
   * - make gate-smoke
     - a directed program on the ewh_l1d netlist under Icarus (Gate-level
       check, below)
   * - make gate-smoke-rtl
     - the same program on the RTL under Verilator

A single unit is laid out with, for example,
``make -C syn pnr PNR_UNITS=ewh_store_buffer PNR_REDUCED_UNITS=``. The table
at the end of such a run fails unless every other unit has a finished layout
in ``LAYOUT_BUILDS``, so the work folders of earlier runs are named there.
``NUM_CORES`` sets the threads of each step (all cores by default).

make synth runs the synthesis step under ``/usr/bin/time -v`` and keeps its
output in ``synth_time.txt`` of the report folder
(``reports/asap7/ewh_l1d/base`` under ``BUILD``). The wall-clock time and the
peak resident memory of the run are read from that file.

Flow configuration
------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Setting
     - Value
   * - ``DESIGN_NAME``
     - ewh_l1d for synth, the unit name for pnr
   * - ``VERILOG_FILES``
     - the files of ``rtl/ewh_l1d.f``
   * - ``SYNTH_HDL_FRONTEND``, ``SYNTH_ARGS``
     - slang, ``-noabc``
   * - ``SYNTH_HIERARCHICAL``
     - 1
   * - ``VERILOG_DEFINES``
     - ``-DEWH_ASAP7_MACROS -DSYNTHESIS``, and ``-DEWH_REDUCED`` with
       ``REDUCED=1``
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - fakeram_256x128, fakeram7_256x32 and fakeregfile_128x64
   * - ``CORNER``, ``CORNERS``
     - WC, then WC and BC, each with the NLDM standard-cell files and the
       macro Liberty files
   * - ``ADDER_MAP_FILE``
     - empty
   * - ``MACRO_PLACE_HALO``
     - 2 µm by 2 µm
   * - ``CORE_UTILIZATION``
     - 40 %. The die is made larger for the port count of ewh_fabric
       (30 %), ewh_drain (30 %, pins one track apart), ewh_snoop (28 %),
       ewh_lsu (18 %, pins one track apart), ewh_scrub (12 %) and
       ewh_retire (10 %), for the routing of ewh_store_buffer (28 %) and for
       the clock tree of the reduced ewh_tag_array (30 %). ewh_rst_sync and
       ewh_data_array have a fixed die (Unit layouts, below).
   * - ``PLACE_DENSITY``
     - 0.55, and 0.45 for ewh_store_buffer

Synthesis is hierarchical by default because the flat mapping of the whole
block did not finish. With ``SYNTH_HIERARCHICAL`` set, each unit is mapped
on its own and the netlist keeps one module per unit instance, which is what
make cells reads. The setting may be overridden on the command line.

Constraints
-----------

All times are in picoseconds. There is no timing exception.

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Constraint
     - Value
   * - clock ``clk`` on ``clk_i``
     - period 3125
   * - clock uncertainty
     - 50 setup, 20 hold
   * - input delay on every input but ``clk_i``
     - 625 maximum, 50 minimum, from the clock at the reference flop (a
       macro in ewh_data_array)
   * - output delay on every output
     - 625 maximum, 0 minimum, from the ideal clock

``rst_ni`` is timed like any other input. At the top level it only reaches
the two flops of the reset synchronizer.

The input delays are taken from the clock pin of one flop of the design
(``set_input_delay -reference_pin``), the flop of the DFF cells whose name
sorts first. ewh_data_array has no flop, so its inputs take the clock pin of
the macro whose name sorts first. In the block every input of a unit is driven by flops on the
same clock tree as the unit's own flops, so an input changes about one clock
insertion delay after the ideal edge. Timed from the ideal clock, every path
from an input straight into a flop of a unit laid out alone failed hold by
the whole insertion delay, which the hold repair had to fill with delay
buffers. Before clock tree synthesis the clock is ideal and the reference
flop adds nothing, so the synthesized netlist is timed as before. The
outputs stay on the ideal clock. For setup that is pessimistic by the
insertion delay, and the hold of a path between two units is covered by the
minimum input delay of the receiving unit. A path from an input straight to
an output pays the insertion delay once.

Before placement the synchronized reset drives every flop with no buffer, so
the synth report gives the clock path group (register and port paths) and
leaves recovery and removal checks to the routed layouts.

Reduced build
-------------

The full-size block is the product and the default of every target. For a
layout of the whole block on machines that cannot route the full size, the
block can also be built with 32 sets and 8 MSHR entries. Defining
``EWH_REDUCED`` sets ``ewh_pkg::SetWidth`` to 5 and ``MshrEntries`` of
``DefaultCfg`` to 8, so the tag, set and macro row widths follow from the
package. Every other size and every port width is unchanged, and the tag
field grows to 29 bits.

The reduced data and check RAMs have 64 rows and the reduced tag and
tag-check register files 32 rows. With ``EWH_ASAP7_MACROS`` they still map to
fakeram_256x128, fakeram7_256x32 and fakeregfile_128x64, with the upper rows
unused, so the macro count is that of the full-size block.

The make variable ``REDUCED=1`` selects the reduced build. It is passed on by
the top-level makefile, and the results are placed in build folders of their
own (``reduced`` below ``BUILD`` and ``rtl_reduced`` below the testbench
build folder).

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Command
     - What it runs
   * - ``make lint elab REDUCED=1``
     - Verilator, slang and Yosys on the reduced build
   * - ``make -C dv REDUCED=1 TESTS=<list> test``
     - the top-level testbench on the reduced build
   * - ``make synth REDUCED=1``
     - synthesis of the reduced block

Cells by unit
-------------

The table gives the cells of each unit instance of ewh_l1d in the netlist of
the RTL before the snoop abort was registered (make cells on the netlist of
make synth). Area includes the macros, and flops are the sequential cells.

.. list-table::
   :header-rows: 1
   :widths: 34 16 12 18 20

   * - Instance
     - Cells
     - Share
     - Area (µm²)
     - Flops
   * - u_tag_array
     - 86,327
     - 22.5 %
     - 13,438.5
     - 7,297
   * - u_mshr
     - 70,713
     - 18.4 %
     - 8,522.5
     - 6,414
   * - u_wb_buffer
     - 39,471
     - 10.3 %
     - 4,838.1
     - 4,486
   * - g_thread[0].u_store_buffer
     - 32,577
     - 8.5 %
     - 4,142.3
     - 2,992
   * - g_thread[1].u_store_buffer
     - 32,569
     - 8.5 %
     - 4,131.0
     - 2,992
   * - u_snoop
     - 23,306
     - 6.1 %
     - 2,744.2
     - 2,594
   * - g_thread[1].u_signature
     - 19,950
     - 5.2 %
     - 2,524.4
     - 2,188
   * - g_thread[0].u_signature
     - 19,547
     - 5.1 %
     - 2,485.8
     - 2,188
   * - u_lsu
     - 19,211
     - 5.0 %
     - 2,249.8
     - 998
   * - u_drain
     - 12,076
     - 3.1 %
     - 1,227.4
     - 491
   * - u_age_fair
     - 11,191
     - 2.9 %
     - 1,501.2
     - 813
   * - u_fabric
     - 8,628
     - 2.2 %
     - 1,258.9
     - 1,646
   * - u_apb_regs
     - 2,758
     - 0.7 %
     - 415.2
     - 479
   * - g_thread[1].u_tx_mgr
     - 2,637
     - 0.7 %
     - 293.2
     - 120
   * - g_thread[0].u_tx_mgr
     - 2,417
     - 0.6 %
     - 273.4
     - 120
   * - cells of ewh_l1d itself
     - 1,001
     - 0.3 %
     - 100.7
     - 0
   * - u_data_array
     - 16
     - 0.0 %
     - 22,015.1
     - 0
   * - u_rst_sync
     - 2
     - 0.0 %
     - 0.8
     - 2

In each of the three largest units the flops are about a tenth of the cells,
and the rest is the logic around wide state arrays:

* u_tag_array keeps the per-line state in flops, 6,144 of them (128 sets by
  8 ways by the MESI state and the read and write bit of each thread), and
  896 PLRU flops. Every state flop has its own next-state logic, which
  compares the set of both load ports and of the control update and applies
  the commit and abort clears, and three ports read a 48-bit row out of 128
  through multiplexers. The 12 tag macros add 3,302 µm² of the area.
* u_mshr holds 2,048 flops of fill-buffer data (4 slots of 512 bits), 1,552
  flops of entry state (16 entries) and 2,176 flops of target lists (16
  entries by 8 targets of ID, offset, size, thread and valid). Its three
  children are u_fill (9,908 cells), u_respond (8,612) and u_alloc (4,362).
* u_wb_buffer holds 4,096 flops of line data (8 entries of 512 bits) and a
  272-bit output register. The rest is the write multiplexers of the data
  flops, the OR of every entry's data onto the snoop data output and the
  beat multiplexer of the send path.

The release RTL synthesizes to 372,241 cells (make synth). Against the
table above, u_mshr went from 70,713 to 63,496 cells, because each target
is written through one selection per entry instead of one per source and
both response ports read the chosen entry through one shared read, and
u_tag_array went from 86,327 to 84,004, because each port's set and way are
decoded once and shared by the next-state logic of every line. In the
write-back buffer and the PLRU no waste was found: the snoop read is already
one select-and-OR read, two pushes can land in different entries in one
cycle, and the PLRU's three ordered touches need about nine cells a tree
bit. The full table of the release netlist is written by make synth to
``ewh_l1d_cells_by_unit.txt`` in ``BUILD``.

Commit f900bf8 synthesizes to 372,714 cells (make synth), with u_tag_array
and u_mshr at the cell counts of the release netlist.

.. list-table::
   :header-rows: 1
   :widths: 34 16 12 18 20

   * - Instance
     - Cells
     - Share
     - Area (µm²)
     - Flops
   * - u_tag_array
     - 84,004
     - 22.5 %
     - 13,240.7
     - 7,297
   * - u_mshr
     - 63,496
     - 17.0 %
     - 7,823.4
     - 6,406
   * - u_wb_buffer
     - 39,030
     - 10.5 %
     - 4,816.5
     - 4,486
   * - g_thread[1].u_store_buffer
     - 32,647
     - 8.8 %
     - 4,142.4
     - 2,992
   * - g_thread[0].u_store_buffer
     - 32,418
     - 8.7 %
     - 4,127.4
     - 2,992
   * - u_snoop
     - 23,351
     - 6.3 %
     - 2,762.1
     - 2,639
   * - g_thread[1].u_signature
     - 19,950
     - 5.4 %
     - 2,524.4
     - 2,188
   * - g_thread[0].u_signature
     - 19,547
     - 5.2 %
     - 2,485.8
     - 2,188
   * - u_lsu
     - 19,338
     - 5.2 %
     - 2,242.1
     - 997
   * - u_age_fair
     - 11,574
     - 3.1 %
     - 1,589.1
     - 875
   * - u_drain
     - 11,391
     - 3.1 %
     - 1,172.6
     - 496
   * - u_fabric
     - 8,355
     - 2.2 %
     - 1,236.7
     - 1,646
   * - u_apb_regs
     - 2,707
     - 0.7 %
     - 408.0
     - 479
   * - g_thread[1].u_tx_mgr
     - 2,429
     - 0.7 %
     - 289.1
     - 121
   * - g_thread[0].u_tx_mgr
     - 2,163
     - 0.6 %
     - 253.9
     - 121
   * - cells of ewh_l1d itself
     - 296
     - 0.1 %
     - 28.5
     - 0
   * - u_data_array
     - 16
     - 0.0 %
     - 22,015.1
     - 0
   * - u_rst_sync
     - 2
     - 0.0 %
     - 0.8
     - 2

Unit layouts
------------

The block is above the 40,000 cells of one layout, so it is laid out unit by
unit. Every module that ewh_l1d instantiates directly is laid out alone, as
make layouts reads them from ``rtl/ewh_l1d.sv``, with its own floorplan from
``syn/config.mk`` and its ports placed by the flow. ewh_tag_array and
ewh_mshr are above 40,000 cells at full size, so they are laid out from the
reduced build (Reduced build, above). ewh_fill, which sits inside ewh_mshr,
is also laid out alone at full size. The whole block is not placed or
routed.

The units that are not sized by the set or MSHR count are laid out at full
size only. The reduced build changes no more than two bits of the set and
tag fields in their ports and entries.

ewh_data_array holds the 16 data and 16 check macros, which the flow's
macro placer places on a die sized at 40 % utilization, and the
error-injection gating of their write data. It has no flop, so its input
delays are taken from the clock pin of a macro (Constraints, above). Timed
from the ideal clock, its 2,656 macro inputs failed hold by up to 710 ps
after clock tree synthesis, more than the hold repair may buffer.

ewh_rst_sync has a fixed die of 14 µm by 14 µm with a 10 µm core, because a
die sized for two flops leaves no room for the power grid.

The input delays are taken from a reference flop (Constraints, above), so
an input-to-flop path of a unit laid out alone needs no hold buffers for the
clock insertion delay.

Results
-------

Figures are in picoseconds and square micrometres. Each row names the make
target that measured it. A layout meets its targets when the setup and hold
slack at WC and BC are not negative and there is no unrouted net and no
router DRC violation.

The first ewh_l1d figures are those of the RTL before the snoop abort was
registered, with the immediate refusal (Interface, section Snoop answers)
and its MSHR probe in the snoop unit's C1 stage. The release figures are
those of the RTL of release 1.0. The f900bf8 figures are those of commit
f900bf8, on a machine shared with layout runs, which explains its longer
synthesis time. The c28a3e0 figures are those of the RTL with every abort
cause registered and the retry predictor. The 8c57c4e figures are those of
the same RTL with the drain's ownership miss registered, and the e3e15e1
figures add the kept lines of DR-34 (the RTL of this tree).
The reduced figures are those of the reduced builds of commits 021d6db and
9afa7e3, whose netlists are those of the gate-level checks below. The
9afa7e3 synthesis ran on a machine shared with layout and test runs, which
explains its longer time. The ewh_tx_mgr figures
predate the command register of ewh_tx_mgr.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Value
     - Measured by
   * - ewh_l1d cells after synthesis
     - 384,397
     - make synth
   * - ewh_l1d cell area after synthesis
     - 72,162.4
     - make synth
   * - ewh_l1d synthesis wall-clock time and peak memory
     - 41 min 31 s and 1.30 GB
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, synthesized netlist
     - -23,126.2 (12,175 failing endpoints)
     - make synth
   * - ewh_l1d worst and total setup slack, WC, clock group, after
       pre-placement buffering
     - -953.2 and -3,065,122.8 (4,068 failing endpoints)
     - make synth
   * - ewh_l1d cells after synthesis, release
     - 372,241
     - make synth
   * - ewh_l1d cell area after synthesis, release
     - 71,103.0
     - make synth
   * - ewh_l1d synthesis wall-clock time and peak memory, release
     - 37 min 22 s and 1.24 GB
     - make synth
   * - ewh_l1d worst and total setup slack, WC, clock group, after
       pre-placement buffering, release
     - -825.1 and -2,469,414.3 (3,764 failing endpoints)
     - make synth
   * - ewh_l1d cells after synthesis, f900bf8
     - 372,714
     - make synth
   * - ewh_l1d cell area after synthesis, f900bf8
     - 71,158.5
     - make synth
   * - ewh_l1d synthesis wall-clock time and peak memory, f900bf8
     - 1 h 29 min 11 s and 1.24 GB
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, synthesized netlist,
       f900bf8
     - -20,421.8 (12,025 failing endpoints)
     - make synth
   * - ewh_l1d worst and total setup slack, WC, clock group, after
       pre-placement buffering, f900bf8
     - -647.2 and -1,798,951.9 (3,763 failing endpoints)
     - make synth
   * - ewh_l1d cells after synthesis, c28a3e0
     - 376,176
     - make synth
   * - ewh_l1d cell area after synthesis, c28a3e0
     - 71,588.1
     - make synth
   * - ewh_l1d synthesis wall-clock time and peak memory, c28a3e0
     - 58 min 21 s and 1.25 GB
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, synthesized netlist,
       c28a3e0
     - -20,016.5 (8,310 failing endpoints)
     - make synth
   * - ewh_l1d worst and total setup slack, WC, clock group, after
       pre-placement buffering, c28a3e0
     - -63.8 and -4,385.5 (307 failing endpoints)
     - make synth
   * - ewh_l1d cells after synthesis, 8c57c4e
     - 376,880
     - make synth
   * - ewh_l1d cell area after synthesis, 8c57c4e
     - 71,605.8
     - make synth
   * - ewh_l1d synthesis wall-clock time and peak memory, 8c57c4e
     - 35 min 50 s and 1.25 GB
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, synthesized netlist,
       8c57c4e
     - -20,030.8 (8,310 failing endpoints)
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, after pre-placement
       buffering, 8c57c4e
     - +208.6 (no failing endpoint)
     - make synth
   * - ewh_l1d cells after synthesis, e3e15e1
     - 380,959
     - make synth
   * - ewh_l1d cell area after synthesis, e3e15e1
     - 72,235.4
     - make synth
   * - ewh_l1d synthesis wall-clock time and peak memory, e3e15e1
     - 37 min 22 s and 1.27 GB
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, synthesized netlist,
       e3e15e1
     - -20,001.9 (8,494 failing endpoints)
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, after pre-placement
       buffering, e3e15e1
     - +84.1 (no failing endpoint)
     - make synth
   * - ewh_l1d cells after synthesis, 14bc6f1
     - 382,304
     - make synth
   * - ewh_l1d cell area after synthesis, 14bc6f1
     - 72,321.5
     - make synth
   * - ewh_l1d synthesis wall-clock time and peak memory, 14bc6f1
     - 1 h 18 min 44 s and 1.64 GB, beside a CI run and two layouts
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, synthesized netlist,
       14bc6f1
     - -20,004.6 (8,494 failing endpoints)
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, after pre-placement
       buffering, 14bc6f1
     - -28.2 (1 failing endpoint)
     - make synth
   * - ewh_l1d cells after synthesis, with error protection, ee678b7
     - 419,966
     - make synth
   * - ewh_l1d cell area after synthesis, with error protection, ee678b7
     - 83,268.6
     - make synth
   * - ewh_l1d synthesis wall-clock time and peak memory, ee678b7
     - 38 min 26 s and 1.77 GB, beside test builds and equivalence runs
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, synthesized netlist,
       ee678b7
     - -22,499.6 (8,662 failing endpoints)
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, after pre-placement
       buffering, ee678b7
     - +150.9 (no failing endpoint)
     - make synth
   * - ewh_l1d cells after synthesis, with the data scrub and the aborts of
       every holder of a lost line, 00fc282
     - 446,777
     - make synth
   * - ewh_l1d cell area after synthesis, 00fc282
     - 85,834.5
     - make synth
   * - ewh_l1d synthesis wall-clock time and peak memory, 00fc282
     - 39 min 59 s and 1.84 GB, beside fairness runs and test builds
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, synthesized netlist,
       00fc282
     - -43,667.1 (8,865 failing endpoints)
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, after pre-placement
       buffering, 00fc282
     - +38.4 (no failing endpoint)
     - make synth
   * - ewh_l1d cells after synthesis, with the tag scrub, the retire
       operation and the retired-way table, 8896978
     - 465,094
     - make synth
   * - ewh_l1d cell area after synthesis, 8896978
     - 87,977.8
     - make synth
   * - ewh_l1d synthesis wall-clock time and peak memory, 8896978
     - 15 min 54 s and 1.91 GB, beside a CI run and fairness runs
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, synthesized netlist,
       8896978
     - -22,630.7 (8,662 failing endpoints)
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, after pre-placement
       buffering, 8896978
     - +14.3 (no failing endpoint)
     - make synth
   * - ewh_l1d cells after synthesis, with the retire of a recurring tag
       error and the drop of a lost line's committed stores, 3ef4600
     - 464,329
     - make synth
   * - ewh_l1d cell area after synthesis, 3ef4600
     - 87,957.4
     - make synth
   * - ewh_l1d synthesis wall-clock time and peak memory, 3ef4600
     - 15 min 38 s and 1.91 GB, on four cores beside test runs and a layout
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, synthesized netlist,
       3ef4600
     - -22,627.1 (8,662 failing endpoints)
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, after pre-placement
       buffering, 3ef4600
     - -42.6 (34 failing endpoints)
     - make synth
   * - ewh_l1d cells after synthesis, with the end of a WriteClean copy
       slot with its entry and the drop of a miss response taken in its
       thread's abort cycle, 59d3ed7
     - 465,525
     - make synth
   * - ewh_l1d cell area after synthesis, 59d3ed7
     - 88,088.1
     - make synth
   * - ewh_l1d synthesis wall-clock time and peak memory, 59d3ed7
     - 49 min 34 s and 1.91 GB, beside test runs, a CI run and layouts
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, synthesized netlist,
       59d3ed7
     - -22,620.0 (8,663 failing endpoints)
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, after pre-placement
       buffering, 59d3ed7
     - -36.1 (30 failing endpoints)
     - make synth
   * - ewh_l1d cells after synthesis, with the pinned control-copy way,
       0a25519
     - 469,201
     - make synth
   * - ewh_l1d cell area after synthesis, 0a25519
     - 88,397.7
     - make synth
   * - ewh_l1d synthesis wall-clock time and peak memory, 0a25519
     - 1 h 0 min 19 s and 1.92 GB, beside a CI run and layouts
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, synthesized netlist,
       0a25519
     - -15,931.0 (8,702 failing endpoints)
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, after pre-placement
       buffering, 0a25519
     - -32.0 (29 failing endpoints)
     - make synth
   * - ewh_l1d cells after synthesis, with the load-port tags of the retire,
       8e138e7
     - 468,358
     - make synth
   * - ewh_l1d cell area after synthesis, 8e138e7
     - 88,364.2
     - make synth
   * - ewh_l1d synthesis wall-clock time and peak memory, 8e138e7
     - 34 min 16 s and 1.93 GB, beside two unit layouts
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, synthesized netlist,
       8e138e7
     - -17,732.5 (8,701 failing endpoints)
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, after pre-placement
       buffering, 8e138e7
     - -160.6 (3,268 failing endpoints)
     - make synth
   * - ewh_l1d cells after synthesis, reduced, 021d6db
     - 296,583
     - make synth REDUCED=1
   * - ewh_l1d cell area after synthesis, reduced, 021d6db
     - 62,070.4
     - make synth REDUCED=1
   * - ewh_l1d synthesis wall-clock time and peak memory, reduced, 021d6db
     - 28 min 54 s and 1.33 GB
     - make synth REDUCED=1
   * - ewh_l1d worst setup slack, WC, clock group, synthesized netlist,
       reduced, 021d6db
     - -48,058.9 (3,078 failing endpoints)
     - make synth REDUCED=1
   * - ewh_l1d worst setup slack, WC, clock group, after pre-placement
       buffering, reduced, 021d6db
     - 48.7 (no failing endpoint)
     - make synth REDUCED=1
   * - ewh_l1d cells after synthesis, reduced, 9afa7e3
     - 301,409
     - make synth REDUCED=1
   * - ewh_l1d cell area after synthesis, reduced, 9afa7e3
     - 62,692.1
     - make synth REDUCED=1
   * - ewh_l1d synthesis wall-clock time and peak memory, reduced, 9afa7e3
     - 1 h 8 min 27 s and 1.35 GB
     - make synth REDUCED=1
   * - ewh_l1d worst setup slack, WC, clock group, synthesized netlist,
       reduced, 9afa7e3
     - -48,036.9 (3,262 failing endpoints)
     - make synth REDUCED=1
   * - ewh_l1d worst setup slack, WC, clock group, after pre-placement
       buffering, reduced, 9afa7e3
     - 79.0 (no failing endpoint)
     - make synth REDUCED=1
   * - ewh_tx_mgr cells after synthesis
     - 1,021
     - make pnr PNR_UNITS=ewh_tx_mgr
   * - ewh_tx_mgr routed design area
     - 155 (50 % utilization)
     - make pnr PNR_UNITS=ewh_tx_mgr
   * - ewh_tx_mgr worst setup slack, WC and BC
     - 624.3 and 1,282.3
     - make pnr PNR_UNITS=ewh_tx_mgr
   * - ewh_tx_mgr worst hold slack, WC and BC
     - 7.2 and 14.3
     - make pnr PNR_UNITS=ewh_tx_mgr
   * - ewh_tx_mgr unrouted nets, router DRC violations
     - 0 and 0
     - make pnr PNR_UNITS=ewh_tx_mgr

The table gives the latest layout of each unit. Figures are in picoseconds,
cells are counted after synthesis, and the time is the sum of the flow's
step logs as make layouts gives it, with the peak memory of the largest
step where it was recorded. The layouts of this tree were made from commits
whose RTL of the unit and whose settings for it are those of this tree, and
were read by one make layouts run over their work folders, on a machine of
8 cores where several layouts and a CI run ran at once with ``NUM_CORES`` of
2 to 4. The other units were not laid out again on this tree. Their RTL and
their settings are those of the commit named, and the flow is repeatable:
ewh_retry_pred, ewh_retire_table, ewh_scrub_queue and ewh_scrub of
09c09ea and ewh_retire and ewh_tag_scrub of 8e138e7, laid
out again on this tree, gave the same slack to 0.1 ps.

.. list-table::
   :header-rows: 1
   :widths: 18 10 9 16 16 31

   * - Unit
     - RTL
     - Cells
     - Setup WC, BC
     - Hold WC, BC
     - Result
   * - ewh_lsu
     - 8b88ab9
     - 28,887
     - 429.2 and 1,239.4
     - 6.6 and 7.2
     - met at 18 % utilization, pins one track apart, 13.7 GB
   * - ewh_tag_array, reduced
     - 0a25519
     - 37,041
     - 115.5 and 981.5
     - 28.7 and 23.6
     - met at 30 % utilization, 17.4 GB
   * - ewh_data_array
     - this tree
     - 2,838
     - 539.9 at WC after clock tree synthesis
     - met at WC after clock tree synthesis, with 1,503 hold buffers
     - no routed result: global routing was still removing overflow (iteration 17 of 30) when this was written, so make pnr fails for it (README, Known issues)
   * - ewh_mshr, reduced
     - d5669f7
     - 55,347
     - 18.5 and 970.9
     - 17.2 and 5.2
     - met, 3 h 47 min, 19.9 GB
   * - ewh_fill
     - this tree
     - 16,498
     - 258.7 at WC after global routing
     - met at WC after clock tree synthesis
     - no routed result: at 25 % utilization with pins one track apart it passed IO placement and global routing, and its detailed routing (3,802 violations after the first iteration) had not ended when this was written (README, Known issues)
   * - ewh_wb_buffer
     - this tree
     - 39,972
     - 385.6 and 1,125.0
     - 9.3 and 16.3
     - met, 110 min, 13.6 GB
   * - ewh_store_buffer
     - this tree
     - 32,644
     - 29.5 and 929.5
     - 17.0 and 21.7
     - met at 28 % utilization, 102 min, 13.4 GB
   * - ewh_drain
     - this tree
     - 23,085
     - 23.1 and 958.0
     - 18.7 and 3.5
     - met at 30 % utilization, pins one track apart, 131 min, 9.1 GB
   * - ewh_fabric
     - this tree
     - 8,586
     - 1,268.8 and 1,551.7
     - 18.1 and 21.0
     - met at 30 % utilization, 27 min, 5.0 GB
   * - ewh_retire
     - this tree
     - 10,882
     - 371.5 and 1,236.8
     - 18.3 and 5.9
     - met at 10 % utilization, 55 min, 7.4 GB
   * - ewh_scrub
     - this tree
     - 7,893
     - 46.0 and 977.0
     - 29.0 and 0.5
     - met at 12 % utilization, 43 min, 5.2 GB
   * - ewh_scrub_queue
     - this tree
     - 3,403
     - 809.5 and 1,363.2
     - 17.9 and 9.4
     - met, 18 min
   * - ewh_tag_scrub
     - this tree
     - 780
     - 1,442.0 and 1,646.7
     - 24.7 and 10.5
     - met, 5 min
   * - ewh_retire_table
     - this tree
     - 917
     - 1,037.6 and 1,467.7
     - 30.3 and 17.1
     - met, 7 min
   * - ewh_retry_pred
     - this tree
     - 591
     - 1,322.4 and 1,591.4
     - 32.0 and 11.3
     - met, 4 min
   * - ewh_rst_sync
     - this tree
     - 5
     - 2,266.7 and 2,365.3
     - 16.3 and 13.8
     - met, fixed 14 µm die, 2 min
   * - ewh_tx_mgr
     - 8b88ab9
     - 2,782
     - 847.9 and 1,382.9
     - 16.8 and 10.8
     - met, 1.9 GB
   * - ewh_apb_regs
     - 8b88ab9
     - 6,565
     - 496.9 and 1,185.1
     - 6.2 and 11.4
     - met
   * - ewh_signature
     - c026056
     - not recorded
     - 1,152.6 at WC
     - 17.2 at WC
     - met
   * - ewh_age_fair
     - c026056
     - not recorded
     - 1,111.1 at WC
     - 19.0 at WC
     - met
   * - ewh_snoop
     - c026056
     - not recorded
     - 489.9 at WC
     - 29.5 at WC
     - met at 28 % utilization

Yosys leaves nets with hundreds of loads unbuffered, so the slack of the
synthesized netlist measures wire-load delays on those nets rather than
logic depth. make synth therefore also times the netlist after OpenROAD's
pre-placement gain buffering (``repair_design -pre_placement``), with no
placement and no wire parasitics. That figure is an estimate of what the
layout would start from, not a sign-off figure. The recovery checks of the
unbuffered reset net are left to the layout and are not reported.

Timing closure
--------------

After pre-placement buffering the block meets 320 MHz at the slow corner on
commit 00fc282 (end of this section). It is not placed or routed as a whole,
so wire delay after placement is not measured. The first synthesis ran on
the RTL before the changes below (flat mapping had not finished, so it used
the hierarchical setting). Its netlist, timed with the buffering step that
make synth now runs, gave a worst slack of -1,760.0 and a total of -13,180,489.6
over 21,490 endpoints. Every unit's
worst path started in the snoop unit's C2 stage and ran through the H3 hash
of the signature lookup, the abort ranking of ewh_tx_mgr and the abort's
fan-out into the MSHR file, the store drain and the load pipes. The changes:

* Signature queries are hashed and looked up one cycle before their answer
  is used, for the snoop unit, the store drain and the fill path.
* The age compares of the snoop unit, the load pipes, the store drain and
  the fill path, and the refusal-tracker lookups, are made one cycle early
  and registered.
* ewh_tx_mgr registers the accepted command and ranks abort causes in
  parallel, so the abort pulse is an OR of the causes and the command port
  no longer reaches the flash clear.

The failing paths of the RTL before the snoop abort was registered, after
pre-placement buffering, all start at the snoop unit's C2 stage: the tag
compare, the conflict decision and the abort, then the abort's fan-out in
one cycle. The two command-ready outputs fail from the drain's hold line.

.. list-table::
   :header-rows: 1
   :widths: 22 18 20 40

   * - Endpoint unit
     - Failing endpoints
     - Worst slack
     - Path
   * - u_mshr
     - 3,883
     - -953.2
     - snoop C2 to the MSHR entry state
   * - u_age_fair
     - 71
     - -837.6
     - snoop C2 to the tracker entry valid bits
   * - u_drain
     - 3
     - -585.8
     - snoop C2 to the drain's C3 register
   * - u_lsu
     - 1
     - -241.3
     - snoop C2 to a load pipe's response valid
   * - u_tag_array
     - 108
     - -41.5
     - snoop C2 to the PLRU state
   * - tx_cmd_ready_o
     - 2
     - -22.4
     - drain hold line to the command ready output

The snoop unit's abort, refusal take and release now leave from flops a
cycle after its C2 decision (Interface, section Requests that meet). With
that change alone the worst slack after pre-placement buffering went from
-953.2 to -697.3 over 3,915 endpoints (make synth). The release RTL, which
adds the MSHR, tracker and tag-array changes of the same release, gives
-825.1 over 3,764 endpoints.

.. list-table::
   :header-rows: 1
   :widths: 22 18 20 40

   * - Endpoint unit
     - Failing endpoints
     - Worst slack
     - Path
   * - u_mshr
     - 3,728
     - -825.1
     - control-port tag compare in C2, the drain's local-conflict decision
       and abort, the abort OR of ewh_tx_mgr, the drain's kill of the
       thread's operations, the MSHR allocation and the target write
   * - u_age_fair
     - 32
     - -762.9
     - the same start to the tracker's entry holders
   * - u_drain
     - 3
     - -421.4
     - the same start to the drain's C3 register
   * - u_lsu
     - 1
     - -111.8
     - the same start to a load pipe's response valid

Commit f900bf8 gives -647.2 over 3,763 endpoints on the same path (make
synth). The load pipes no longer fail.

.. list-table::
   :header-rows: 1
   :widths: 22 18 20 40

   * - Endpoint unit
     - Failing endpoints
     - Worst slack
     - Path
   * - u_mshr
     - 3,728
     - -647.2
     - control-port tag compare in C2 to the MSHR target offsets, through
       the same units as above
   * - u_age_fair
     - 32
     - -558.7
     - the same start to the tracker's entry holders
   * - u_drain
     - 3
     - -211.1
     - the same start to the drain's C3 register

The startpoint named in the report is the snoop unit's C2 entry index,
because the snoop's tag drives the shared control-port compare. The same
compare serves the drain's own lookup, so the path is real for the drain.
The command-ready outputs and the PLRU no longer fail.

Every abort cause now leaves from a register of the unit that decides it,
and the transaction manager's abort pulse comes from flops (Interface,
section Aborts). On commit c28a3e0 the worst slack after pre-placement
buffering is -63.8 over 307 endpoints (make synth). No path runs through an
abort any more. The remaining paths start at the same control-port compare
and run through the drain's ownership lookup into the MSHR allocation (the
free-entry and merge compares of ewh_mshr_alloc), whose acceptance returns
to the drain and, through the drain's refusal release, reaches the refusal
tracker.

.. list-table::
   :header-rows: 1
   :widths: 22 18 20 40

   * - Endpoint unit
     - Failing endpoints
     - Worst slack
     - Path
   * - u_age_fair
     - 7
     - -63.8
     - control-port tag compare in C2, the drain's miss request, the MSHR
       allocation and its acceptance, the drain's refusal release, the
       tracker's entry holders
   * - u_mshr
     - 300
     - -26.8
     - the same start through the MSHR allocation to the target offsets

The drain's ownership miss is now registered after its C2 lookup and
leaves for the MSHR file from C3, and the drain's refusal releases leave
from C3 with it (Microarchitecture, section Store drain). On commit 8c57c4e,
whose only RTL change over c28a3e0 is that one, no endpoint fails after
pre-placement buffering (make synth). The worst path, +208.6, runs from the
drain's registered refusal release to the load-request ready output, and
the next ones, +240.3, end at the MSHR target offsets. The kept lines of
DR-34 (Design review) came later. With them, on commit e3e15e1, whose RTL is
that of an earlier tree, no endpoint fails either. The worst path, +84.1,
runs from the drain's C2 thread register through the kept-line compare to
the drain's C1 register.

On commit 14bc6f1 the drain keeps its line until the store is written, an
older entry can take a kept line over, and a drain operation makes no
decision in a holder's abort cycle. One endpoint fails after pre-placement
buffering, load_req_ready_o[0] at -28.2. The path starts at the drain's C2
thread register, which selects the line that the store buffer of that thread
skips for its next ownership lookup. It returns into the drain's choice
between a head write and a lookup, and the chosen write's macro reached the
macro scheduler's reservation and the ready of load port 0, an output with
625 of output delay.

The scheduler now registers its reservation, with the first-slot macros that
the waiting agent asked for in the cycle its wait reached ``ReserveWait``
(Microarchitecture, section Control port). The load-port ready then depends
only on flops, the load addresses and the holds of waiting miss responses,
and no drain operation takes an extra cycle. Before the SECDED checks were added, no endpoint
failed after pre-placement buffering with the registered reservation (make synth), and a timing
run of that netlist gave +1,480.6 for load_req_ready_o[0] and +1,506.7 for load_req_ready_o[1],
both from the load address inputs. That revision is not kept in this history.

Commit ee678b7 has the SECDED checks: the load ports correct the word of a
load in C3, the drain corrects the row of a read-merge-write between its read
and its write, the fill path and the snoop unit correct each word of a line
they send, and each tag lookup port decodes the tags of its set. Its make
synth leaves no failing endpoint after pre-placement buffering (+150.9). The
worst path runs from a load pipe's registered abort to the target flops of
the MSHR entries. The check macros and tag-check register files add 19
macros, and the block has 419,966 cells.

Commit 00fc282 adds the data scrub, with its own decoders and encoders beside
the control port, and the aborts of every holder of a line with a lost word.
Its make synth leaves no failing endpoint after pre-placement buffering
(+38.4), with 446,777 cells. The worst path still starts at a load pipe's
registered abort and now runs through the abort ranking of ewh_tx_mgr and
the drain's late stage to the target flops of the MSHR entries. Before
buffering, the worst endpoint is an input of a tag-check register file
(-43,667.1), reached from the same registered abort.

Commit 8896978 adds the tag scrub, the use of the tag error bit in the C2
decisions of the load pipes, the drain, the fill path and the snoop unit,
the retire operation and the retired-way table. Its make synth leaves no
failing endpoint after pre-placement buffering (+14.3), with 465,094 cells
(ewh_retire 10,957, ewh_retire_table 887, ewh_tag_scrub 756, ewh_tag_array
101,576). The worst path is the same as on 00fc282, from a load pipe's
registered abort through the abort ranking of ewh_tx_mgr and the drain's
late stage, and ends at the ownership-request flops of a store buffer. An
earlier run on 19b26a8, with the tag scrub but before the retire operation,
gave +55.0 with 452,273 cells.

Commit 3ef4600 adds the retire of a way whose tag error recurs, through the
scrub queue's kept entry, and the drain's drop of the committed stores of a
line whose three tag copies are lost. Its make synth leaves 34 failing
endpoints after pre-placement buffering, the worst at -42.6, with 464,329
cells (ewh_retire 10,848, ewh_scrub_queue 3,254, ewh_retire_table 948,
ewh_tag_scrub 756, ewh_drain 20,781). Every failing endpoint lies on the
same path as on 8896978: from a load pipe's registered abort through the
abort ranking of ewh_tx_mgr, the drain's late stage and the allocation of
the MSHR file to the ownership-request flops of a store buffer (21 and 10
endpoints in the two store buffers) and the transaction flops of ewh_age_fair
(3). Neither the queue nor the retire operation is on it. The drop adds a
term to the drain's C2 pop and not to the late stage, so the loss of 56.9 ps
on this path was not traced to one change. The path is to be cut in the RTL.
A second make synth of 09c09ea, whose RTL is that of 3ef4600 apart from the
scrub queue's copy mask, gave the same -42.6 over 34 endpoints.

Commit 59d3ed7 ends a waiting WriteClean copy slot once its store-buffer
entry has ownership, has left the buffer or is committed, and drops a
transactional miss response that a load port takes in its thread's abort
cycle. The slot's end is taken from store-buffer flops, and the port's drop
is held in a flop of its own, so neither adds logic to the failing path. Its
make synth leaves 30 failing endpoints after pre-placement buffering, the
worst at -36.1, with 465,525 cells (ewh_drain 21,501). They lie on the same
path, ending at the transaction flops of ewh_age_fair (3) and the
ownership-request flops of the two store buffers (14 and 13).

Commit 0a25519 adds the pinned control-copy way of a retire that waits for a
drain. The pin is a flop register in ewh_tag_array, and its compare runs
beside the raw tag compare of the control port and selects its result, so
it adds no logic to the failing path. Its make synth leaves 29 failing
endpoints after pre-placement buffering, the worst at -32.0, with 469,201
cells (ewh_tag_array 105,531, ewh_retire 10,894). They lie on the same path,
ending at the transaction flops of ewh_age_fair (3) and the ownership-request
flops of the two store buffers (13 and 13).

Commit 8e138e7 lets the retire operation take the way's tag from a load
port's copy. Its new logic lies in ewh_retire (the tag choice, a block flop)
and in the glue of ewh_l1d (the stolen lookups' set and way multiplexers,
the load ports' block), and none of it is on the failing path. Its make
synth leaves 3,268 failing endpoints after pre-placement buffering, the
worst at -160.6, with 468,358 cells (ewh_retire 11,242, ewh_tag_scrub 780).
The path starts at the same registered abort of a load pipe and runs
through the abort ranking of ewh_tx_mgr, the drain's late stage and the
MSHR allocation, and most failing endpoints are now the target flops of
the MSHR entries (3,177), beside the ownership-request flops of the two
store buffers (32 and 32, -153.7) and the transaction flops of ewh_age_fair
(27, -67.4). The RTL of every unit on it is unchanged, yet their mapping
changed: the MSHR allocation has 4,251 cells against 4,174 on 0a25519 and
its part of the worst path 37 cells against 28, and ewh_wb_buffer, also
unchanged, has 38,775 cells against 40,514. make synth of db9a3ee, whose
RTL is that of 0a25519, was run again on the same machine and gave -32.0
over 29 endpoints, and a copy of 8e138e7 with one net of ewh_l1d renamed
gave -160.6 over 3,268 again, so the flow is repeatable and the loss comes
with the change. How the change reaches the mapping of those units was not
traced. make synth of 7031d41, whose only RTL change is the drain's check-bit
encoding, gave 470,488 cells and -187.8 over 3,586 endpoints on the same
path (3,492 at the MSHR entries, 32 in each store buffer and 30 in
ewh_age_fair), in 35 min 57 s at 1.93 GB beside layouts. The path is to be
cut in the RTL.

The read-merge-write of ewh_drain runs from ``macro_rdata_i`` straight to
``access_o``, so each of its ends takes a fifth of the period for the port
delays, and the input end also pays the clock insertion delay (Constraints,
above). The check bits of the merged word are encoded from the store bytes
and the raw kept bytes, with the syndrome added where the decoder corrects a
kept bit. The code is linear, so this gives the code of the merged word, and
the decoder's correction no longer feeds the encoder (the two forms of
ewh_drain_check were proved equal by Yosys's equiv_induct). In the layout of this tree at 30 % utilization
this path has +23.1 of setup slack at WC.

Gate-level check
----------------

The gate-level targets simulate one netlist with the platform's RVT cell
models, its empty filler and tap models, and behavioural models of the three
macros with the macro port names (``syn/fakeram_256x128.sv``,
``syn/fakeram7_256x32.sv`` and ``syn/fakeregfile_128x64.sv``). ``GATE_UNIT`` names the unit and
``GATE_NETLIST`` the netlist, by default the synthesized ``1_2_yosys.v``
for ewh_l1d and the routed ``6_final.v`` for a unit.
The targets are outside CI. The platform's own Verilog model of
fakeregfile_128x64 has the ports of the one-port RAM, so it cannot be used.

A macro model drives its read data only in the cycle after a read and X in
every other cycle, because the macros guarantee no more. A netlist that uses
held read data therefore fails.

make gate is the reset check. It runs under Icarus and starts from X. Every
input other than the clock and reset is held at zero, reset is asserted for
8 cycles, and 4 cycles after its release every output must be free of X and
Z (``syn/gate_reset_tb.sv``, with the port list taken from the netlist). A
payload output named in ``GATE_PAYLOADS_<unit>`` is split into one field per
bit of its valid, and a field is checked only while its valid bit is not
low, which is the rule of Interface, section Conventions. For ewh_l1d these
are load_rsp_o, tx_rsp_o, fab_req_o, fab_rsp_out_o, fab_dat_out_o and
apb_prdata_o (checked during the access phase of a read). For ewh_apb_regs
(with ewh_age_fair in RTL), ewh_store_buffer and ewh_tx_mgr, make gate then
runs make gate-test, which builds the unit testbench with the netlist under
Verilator and requires every test to pass. The C++ of a netlist is compiled
without optimization, because the optimized build of the ewh_l1d netlist
did not finish within hours.

make gate-smoke runs a directed program on the ewh_l1d netlist under Icarus,
from X, and needs ``GATE_UNIT=ewh_l1d``. The testbench
(``syn/gate_smoke_tb.sv``) drives the core ports of one ewh_l1d and plays
the home node for exactly the messages that the program causes. Its expected
values are written in the program and follow from the Interface chapter.
Everything runs on thread 0, with core ID 5 and a time base that counts
cycles from zero. Until a line is written back or snooped, the home node's
memory holds at each byte address the exclusive or of address bits [7:0]
and [15:8].

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Step
     - Program and checks
   * - registers
     - ID and VERSION are read. CONTROL is written with way masks on and
       WAY_MASK with 0xFE01, and both are read back. Thread 0 then fills
       way 0 only, so each of its fills replaces the line of its set.
   * - miss, hit
     - A load of line 0x1000 sends ReadShared, is filled with E, sends
       CompAck and returns the home node's bytes. Two loads of the line then
       hit on the port that accepted them, 4 cycles after acceptance.
   * - partial store
     - A store of bytes 4 to 7 of the first chunk, with the other 12 data
       bytes not enabled, is written without a fabric message, and a hit
       returns the merged bytes.
   * - eviction
     - A load of line 0x3000, in the same set, is filled with S and evicts
       the dirty line. Its WriteBack carries a write-back buffer ID and two
       beats with the stored bytes and is answered with WbAck. A load of
       line 0x1000 then misses and reads the written-back bytes from the home
       node.
   * - snoop
     - A second store makes the line M, and SnpUnique is answered
       SnpAckData with two snoop beats that hold both stores. A load of the
       line then misses and reads the snooped bytes.
   * - commit
     - BEGIN is answered after 2 cycles at depth 1. A store to the absent
       line 0x2040 sends a transactional ReadUnique with the timestamp of the
       BEGIN's effect cycle. A load of the stored bytes is forwarded from the
       store buffer as a hit, COMMIT is answered at depth 0, and a hit after
       the drain returns the committed bytes.
   * - abort
     - BEGIN, a store to the absent line 0x4080 and its ReadUnique, then
       ABORT with code 0x5A, answered 3 cycles after acceptance with
       TxAborted, cause explicit, the code and one consecutive abort. ACK is
       answered TxOk, the store buffer is empty, and a load of the line
       misses and reads the home node's bytes.
   * - counters
     - COMMITS and ABORTS_EXPLICIT of thread 0 read 1, and ABORTS_CONFLICT
       of thread 0, COMMITS of thread 1 and STATUS read 0.

Every check prints its expected and seen value. From 4 cycles after reset
every valid and ready output must be known, and when the program ends it
must have taken every message of the block. A watchdog fails the test when
the program has not ended within 3,000 cycles. The last line is ``gate
smoke: PASS`` or ``gate smoke: FAIL``, and a failure ends vvp with a
non-zero exit status. make gate-smoke prints the wall-clock time and peak
memory of the Icarus compile and of the run. Icarus runs the cell models
without delays, so the run checks function and the X of the macro models
and of flops without reset, not timing.

make gate-smoke-rtl runs the same program on the RTL under Verilator, with
``EWH_REDUCED`` when ``REDUCED=1``, so that the program and its expected
values are known to pass before a netlist is simulated.

The top-level testbench of dv is not run on a netlist. Its Verilator build
with the reduced netlist in place of one core did not finish on this
machine. On the 9afa7e3 netlist it was still in verilation after 40 minutes
at 8.1 GB, and on the 021d6db netlist it was stopped twice at 3.1 GB when
the available memory fell below 4 GB. The build with the full-size netlist
in every core was stopped after 25 minutes at 7.3 GB.

The netlist and the testbench must come from one commit, because the ports
follow the package. Each run below names that commit, and ``<work>`` is
the build folder of its synthesis. The times of d25ac41 were taken beside
test builds and a layout.

.. list-table::
   :header-rows: 1
   :widths: 40 22 38

   * - Command
     - Netlist
     - Result
   * - ``make -C syn gate GATE_UNIT=ewh_apb_regs GATE_NETLIST=<work>/results/asap7/ewh_apb_regs/base/1_2_yosys.v``
     - ewh_apb_regs after synthesis, 2,728 cells
     - every output known after reset, tb_regs 17 passed and 0 failed
   * - ``make -C syn gate GATE_UNIT=ewh_store_buffer GATE_NETLIST=<work>/results/asap7/ewh_store_buffer/base/1_2_yosys.v``
     - ewh_store_buffer after synthesis, 32,447 cells, commit f900bf8
     - failed: head_o and lookup_o are X in the chunk address, and head_o
       also in the data and byte mask, while their valid bit is 0. These
       fields come from the entry flops that have no reset.
   * - ``make -C syn gate-test GATE_UNIT=ewh_store_buffer GATE_NETLIST=<work>/results/asap7/ewh_store_buffer/base/1_2_yosys.v``
     - the same
     - tb_store_buffer 7 passed and 0 failed (6 min)
   * - ``make -C syn gate GATE_UNIT=ewh_l1d GATE_NETLIST=<work>/results/asap7/ewh_l1d/base/1_2_yosys.v``
     - ewh_l1d of make synth, 372,714 cells with the 28 macros, commit
       f900bf8
     - passed: every output other than the six payloads known 4 cycles
       after reset, and no payload field X while its valid is high (6 min
       under Icarus)
   * - ``make -C syn gate GATE_UNIT=ewh_l1d GATE_PAYLOADS_ewh_l1d= GATE_NETLIST=<work>/results/asap7/ewh_l1d/base/1_2_yosys.v``
     - the same, with every output checked in full
     - failed, as expected from the rule: fab_req_o, fab_rsp_out_o and
       fab_dat_out_o are X in every bit and load_rsp_o in 8 bits of each
       port, all with their valid at 0. tx_rsp_o and apb_prdata_o are
       known.
   * - ``make -C syn synth REDUCED=1``
     - ewh_l1d reduced, 377,744 cells with 47 macros, area 77,827.9,
       commit d25ac41
     - 26 min 34 s and 1.59 GB peak. Worst setup slack at WC +191.8 after
       pre-placement buffering with no failing endpoint, from a load
       pipe's registered abort to the transaction flops of ewh_age_fair.
   * - ``make -C syn gate GATE_UNIT=ewh_l1d REDUCED=1``
     - the same
     - passed: every output other than the six payloads known 4 cycles
       after reset, and no payload field X while its valid is high (1 min
       35 s and 4.2 GB under Icarus)
   * - ``make -C syn gate GATE_UNIT=ewh_l1d REDUCED=1 GATE_PAYLOADS_ewh_l1d=``
     - the same, with every output checked in full
     - failed, as expected from the rule: fab_req_o, fab_rsp_out_o and
       fab_dat_out_o are X in every bit and load_rsp_o in bits 9 to 1 of
       each port, all with their valid at 0. tx_rsp_o and apb_prdata_o are
       known.
   * - ``make -C syn gate-smoke-rtl REDUCED=1``
     - none, the reduced RTL of d25ac41 under Verilator
     - passed, 214 checks in 293 cycles
   * - ``make -C syn gate-smoke GATE_UNIT=ewh_l1d REDUCED=1``
     - ewh_l1d reduced, 377,744 cells, commit d25ac41
     - passed, 214 checks in 293 cycles, and every step begins in the same
       cycle as on the RTL (registers 12, miss 30, hit 48, partial store
       58, eviction 74, refill 95, snoop 113, commit 151, abort 197,
       counters 262, quiet 277, end 293). The Icarus compile took 3 min
       18 s at 4.2 GB and the run 5 min 18 s at 1.5 GB.
   * - ``make -C syn synth REDUCED=1``
     - ewh_l1d reduced, 379,900 cells, commit 0a25519
     - 31 min 34 s and 1.60 GB peak, beside a layout. Worst setup slack at
       WC +188.2 after pre-placement buffering with no failing endpoint.
   * - ``make -C syn gate GATE_UNIT=ewh_l1d REDUCED=1``
     - the same
     - passed: every output other than the six payloads known after reset,
       and no payload field X while its valid is high
   * - ``make -C syn gate-smoke-rtl REDUCED=1`` and
       ``make -C syn gate-smoke GATE_UNIT=ewh_l1d REDUCED=1``
     - the reduced RTL of 0a25519, and its netlist
     - both passed, 214 checks in 293 cycles, every step in the same cycle
       as on d25ac41. The Icarus compile took 56 s at 4.2 GB and the run
       1 min 47 s at 1.5 GB.
   * - ``make -C syn synth REDUCED=1``
     - ewh_l1d reduced, 379,358 cells, commit 8e138e7
     - 14 min 18 s and 1.60 GB peak, beside a full synthesis. Worst setup slack at
       WC +143.1 after pre-placement buffering with no failing endpoint.
   * - ``make -C syn gate GATE_UNIT=ewh_l1d REDUCED=1``
     - the same
     - passed: every output other than the six payloads known after reset,
       and no payload field X while its valid is high
   * - ``make -C syn gate-smoke-rtl REDUCED=1`` and
       ``make -C syn gate-smoke GATE_UNIT=ewh_l1d REDUCED=1``
     - the reduced RTL of 8e138e7, and its netlist
     - both passed, 214 checks in 293 cycles, every step in the same cycle
       as on 0a25519. The Icarus compile took 37 s at 4.2 GB and the run
       1 min 5 s at 1.5 GB.
   * - ``make -C syn synth REDUCED=1``
     - ewh_l1d reduced, 380,327 cells, commit 7031d41
     - 26 min 5 s and 1.60 GB peak, beside layouts and a CI run. Worst
       setup slack at WC +143.2 after pre-placement buffering with no
       failing endpoint.
   * - ``make -C syn gate GATE_UNIT=ewh_l1d REDUCED=1``,
       ``make -C syn gate-smoke-rtl REDUCED=1`` and
       ``make -C syn gate-smoke GATE_UNIT=ewh_l1d REDUCED=1``
     - the same, and the reduced RTL of 7031d41
     - the reset check passed, and both smoke runs passed, 214 checks in
       293 cycles, every step in the same cycle as on 8e138e7. The Icarus
       compile took 58 s at 4.3 GB and the run 1 min 40 s at 1.5 GB.
   * - ``make -C syn gate-smoke GATE_UNIT=ewh_l1d REDUCED=1`` on a copy of
       the netlist of d25ac41 with one connection changed by sed
     - bits 10 and 11 of port 0's load response (data bits 8 and 9)
       swapped at the outputs of the load pipe's response flops
     - failed with 6 errors, each in the data of a load on port 0 (this
       run expected VERSION of release 1.1 and also failed that check)
   * - ``make -C syn gate-smoke GATE_UNIT=ewh_l1d GATE_NETLIST=<work>/reduced/syn/results/asap7/ewh_l1d/base/1_2_yosys.v``
       on a copy of the netlist with one connection changed by sed
     - ewh_l1d reduced, 342,051 cells, commit ee678b7, with bits 1 and 2
       of port 0's load response (the high status bit and data bit 0)
       swapped where the load pipe's response register meets the output
     - passed, so not caught: every load of the program is answered
       ``LoadOk`` with data bit 0 clear, so the swap changes nothing seen
