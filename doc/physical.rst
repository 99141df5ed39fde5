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
target that measured it. The ewh_l1d figures come from the RTL as it stood
before the snoop unit's immediate refusal (Interface, section Snoop answers)
was added, which adds one registered MSHR probe to the snoop's C1 stage and
has not been synthesized since. The ewh_tx_mgr and ewh_store_buffer figures
predate the command register of ewh_tx_mgr.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Value
     - Measured by
   * - ewh_l1d cells after synthesis
     - 384,568
     - make synth
   * - ewh_l1d cell area after synthesis
     - 72,182.4
     - make synth
   * - ewh_l1d synthesis wall-clock time and peak memory
     - 43 min 45 s and 1.29 GB
     - make synth
   * - ewh_l1d worst setup slack, WC, clock group, synthesized netlist
     - -23,082.8
     - make synth
   * - ewh_l1d worst and total setup slack, WC, clock group, after
       pre-placement buffering
     - -914.6 and -2,912,768.0 (3,916 failing endpoints)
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

Yosys leaves nets with hundreds of loads unbuffered, so the slack of the
synthesized netlist measures wire-load delays on those nets rather than
logic depth. make synth therefore also times the netlist after OpenROAD's
pre-placement gain buffering (``repair_design -pre_placement``), with no
placement and no wire parasitics. That figure is an estimate of what the
layout would start from, not a sign-off figure. The recovery checks of the
unbuffered reset net are left to the layout and are not reported.

Timing closure
--------------

The block does not meet 320 MHz. The first synthesis ran on the RTL before
the changes below (flat mapping had not finished, so it used the
hierarchical setting). Its netlist, timed with the buffering step that make
synth now runs, gave a worst slack of -1,760.0 and a total of -13,180,489.6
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

The remaining failing paths, from the second report after pre-placement
buffering, all start at the snoop unit's C2 stage: the tag compare, the
conflict decision and the abort, then the abort's fan-out in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 18 20 40

   * - Endpoint unit
     - Failing endpoints
     - Worst slack
     - Path
   * - u_mshr
     - 3,882
     - -914.6
     - snoop C2 to the dead marks of the MSHR targets
   * - u_age_fair
     - 24
     - -799.0
     - snoop C2 to the tracker entry valid bits
   * - u_drain
     - 3
     - -547.2
     - snoop C2 to the drain's C3 register
   * - u_lsu
     - 1
     - -202.7
     - snoop C2 to a load pipe's response valid
   * - tx_cmd_ready_o
     - 2
     - -22.4
     - drain hold line to the command ready output
   * - u_tag_array
     - 4
     - -15.5
     - snoop C2 to the PLRU state

Closing them needs the abort to reach the MSHR file, the tracker and the
pipes one cycle after the decision, with the epoch checks covering that
cycle. That changes the state-array pipeline that the Murphi model checks
and was not done.

Not run
-------

The reduced build has not been run through the flow. The layout of ewh_store_buffer has
figures up to synthesis only. ewh_wb_buffer, ewh_lsu, ewh_signature,
ewh_snoop, ewh_age_fair, ewh_drain, ewh_fill, ewh_fabric and ewh_apb_regs
have not been laid out. The synthesized netlist has not been simulated.
