Physical design
===============

ewh_l1d is synthesized and laid out with the OpenROAD flow scripts on the
ASAP7 PDK, at one clock of 320 MHz. The 16 data RAMs map to fakeram_256x128
macros and the 12 tag register files to fakeregfile_128x64 macros. The RAM
wrappers select the macros when ``EWH_ASAP7_MACROS`` is defined, so every
other build keeps the behavioural models. Synthesis and layout use one flow
configuration (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``).

Running the flow
----------------

Both targets run the flow's own makefile with its work folders under
``BUILD`` (``build/syn`` from the top-level makefile, ``/work/build/syn`` when
``syn/Makefile`` is called directly). ``FLOW_HOME`` must point to the flow.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - What it runs
   * - make synth
     - Yosys synthesis of the full-size ewh_l1d with the macros, then
       OpenSTA on the synthesized netlist at the slow corner (WC Liberty
       files and the two macro Liberty files). The timing report is
       ``ewh_l1d_synth_wc.rpt`` in ``BUILD``. It lists the worst paths, the
       worst and total negative slack, and the failing endpoints counted by
       unit.
   * - make pnr
     - the whole flow (floorplan, placement, clock tree, routing, final
       reports) for each unit in ``PNR_UNITS`` in turn, then a timing run
       of the routed unit with extracted parasitics at both corners. The
       result is ``logs/asap7/<unit>/base/7_signoff.log``. It gives the worst
       setup and hold slack per corner, the unrouted nets and the router DRC
       violations.

A single unit is laid out with, for example,
``make pnr PNR_UNITS=ewh_store_buffer``.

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
     - fakeram_256x128 and fakeregfile_128x64
   * - ``CORNER``, ``CORNERS``
     - WC, then WC and BC, each with the NLDM standard-cell files and the
       macro Liberty files
   * - ``ADDER_MAP_FILE``
     - empty
   * - ``MACRO_PLACE_HALO``
     - 2 µm by 2 µm
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40 %, 0.55

Synthesis is hierarchical by default because the flat mapping of the whole
block did not finish. With ``SYNTH_HIERARCHICAL`` set, the units are kept
apart while they are mapped and flattened afterwards, so each mapping step
sees one unit. The setting may be overridden on the command line.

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
     - 625 maximum, 50 minimum
   * - output delay on every output
     - 625 maximum, 0 minimum

``rst_ni`` is timed like any other input. At the top level it only reaches
the two flops of the reset synchronizer.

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

The reduced data RAMs have 64 rows and the reduced tag register files 32
rows. With ``EWH_ASAP7_MACROS`` they still map to fakeram_256x128 and
fakeregfile_128x64, with the upper rows unused, so the macro count is that of
the full-size block.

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
   * - ``make synth REDUCED=1``, ``make pnr REDUCED=1``
     - the flow on the reduced build

Unit layouts
------------

ewh_tag_array and ewh_mshr are each above the 40,000-cell limit of a layout
and have no layout of their own. The state flops of the tag array and the
fill buffers and target lists of the MSHR make up most of their cells. The
units that stand alone are laid out one at a time: ewh_store_buffer,
ewh_wb_buffer, ewh_lsu, ewh_signature, ewh_snoop, ewh_age_fair, ewh_drain,
ewh_fill, ewh_fabric, ewh_apb_regs and ewh_tx_mgr.

Results
-------

Figures are in picoseconds and square micrometres. Each row names the make
target that measured it. The ewh_l1d and ewh_tx_mgr figures were measured
before the command register of ewh_tx_mgr was added and have not been
measured again.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Value
     - Measured by
   * - ewh_l1d cells after synthesis
     - 356,286
     - make synth
   * - ewh_l1d cell area after synthesis
     - 69,182.5
     - make synth
   * - ewh_l1d synthesis wall-clock time and peak memory
     - 34 min 24 s and 1.32 GB
     - make synth
   * - ewh_l1d worst setup slack after synthesis, WC, register and port paths
     - -22,413.0
     - make synth
   * - ewh_l1d worst recovery slack after synthesis, WC
     - -104,564.5
     - make synth
   * - ewh_tx_mgr cells after synthesis
     - 1,021
     - make pnr PNR_UNITS=ewh_tx_mgr
   * - ewh_tx_mgr cell area after synthesis
     - 127.7
     - make pnr PNR_UNITS=ewh_tx_mgr
   * - ewh_tx_mgr routed design area
     - 155 (50 % utilization)
     - make pnr PNR_UNITS=ewh_tx_mgr
   * - ewh_tx_mgr worst setup slack, WC and BC
     - 624.3 and 1282.3
     - make pnr PNR_UNITS=ewh_tx_mgr
   * - ewh_tx_mgr worst hold slack, WC and BC
     - 7.2 and 14.3
     - make pnr PNR_UNITS=ewh_tx_mgr
   * - ewh_tx_mgr unrouted nets, router DRC violations
     - 0 and 0
     - make pnr PNR_UNITS=ewh_tx_mgr
   * - ewh_store_buffer cells after synthesis
     - 29,824
     - make pnr PNR_UNITS=ewh_store_buffer
   * - ewh_store_buffer cell area after synthesis
     - 3,772.5
     - make pnr PNR_UNITS=ewh_store_buffer

The synthesized netlist has no buffers on its high-fanout nets, so the two
ewh_l1d slack figures measure fanout rather than logic depth. The worst
register path ends in the tag array after two nets of 331 loads, and the
worst recovery path is the synchronized reset with 17,809 loads.

Not run
-------

The reduced build has not been run through the flow. The layout of ewh_store_buffer has
figures up to synthesis only. ewh_wb_buffer, ewh_lsu, ewh_signature,
ewh_snoop, ewh_age_fair, ewh_drain, ewh_fill, ewh_fabric and ewh_apb_regs
have not been laid out. The synthesized netlist has not been simulated.
