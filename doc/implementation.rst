Gerygone-DBA implementation
===========================

Gerygone-DBA is implemented on the ASAP7 platform of the OpenROAD flow scripts, which
``FLOW_HOME`` names. The targets of ``syn/syn.mk`` call the flow's own makefile with
``syn/config.mk`` as the design configuration and ``build/syn`` as its work folder. They
run it one step at a time (``-j1``), because the copy rules of the flow name files that
only the step before writes. Synthesis reads the whole block, and the layout takes one
unit at a time. Besides the flow you need ``openroad`` and ``yosys`` on the path, and
``make gl`` needs Icarus Verilog (``iverilog`` and ``vvp``).

Builds
------

Two builds share the one configuration. ``GD_BUILD`` picks the build, and ``GD_UNIT``
the module at the top of the run (``gd_top`` for synthesis). Both builds define
``GD_ASAP7_MACROS`` and ``SYNTHESIS``, read the files of ``rtl/gd_top.f`` through
``syn/flist.py`` and take their timing from ``syn/constraints.sdc``.

=========  =====  ====  ======  ===================================================
Build      Ports  ONUs  Allocs  Used by
=========  =====  ====  ======  ===================================================
``full``   4      256   1,024   ``make synth``
``pnr``    1      64    256     ``make synth-pnr``, ``make pnr``, ``make gl``,
                                ``make gl-top``
=========  =====  ====  ======  ===================================================

Each run writes its logs, reports and results under
``build/syn/{logs,reports,results}/asap7/gerygone_dba/<build>_<unit>``, for example
``full_gd_top`` for ``make synth``, ``pnr_gd_top`` for ``make synth-pnr`` and
``pnr_gd_alloc`` for ``make pnr UNIT=gd_alloc``. The runs of different units therefore
sit side by side in one tree.

Memory macros
~~~~~~~~~~~~~

When ``GD_ASAP7_MACROS`` is defined, every array above 512 bits behind ``gd_ram_1rw``,
``gd_ram_1r1w`` or ``gd_fifo`` is held in a register-file or RAM macro of the platform
(``fakeregfile`` and ``fakeram``). Half a kilobit of flip-flops with their enables and
read multiplexer already costs more cells than the smallest register file. The macros
get a halo of 2 um (``MACRO_PLACE_HALO``) and have no GDS of their own
(``GDS_ALLOW_EMPTY``).

Each level histogram of ``gd_alloc`` sits in one register file. ``gd_cal`` keeps its
sort slots and its alloc fields in two register files, and ``gd_qwin`` keeps its delay
words in one. Of the 4,661 flip-flops of ``gd_cal`` in the layout build, 1,024 are the
hint flags and 1,984 hold the alloc-ID, maximum and low-latency bit of each entry, which ``gd_hint``
compares with a hint in one cycle.

The weight reciprocal of the commit copy stays a constant table of 256 entries, about
510 cells. A divider that keeps up with one copy beat a cycle needs one stage per
quotient bit with the beat carried beside it, which takes more than the table.

Note that each macro has one timing library, characterized at one typical (TT)
condition at 25 C. ``syn/config.mk`` adds it to the slow and the fast corner alike, so
the macro pins are not timed with corner data.

Constraints
-----------

``syn/constraints.sdc`` serves synthesis and every unit layout alike.

=======================  ==========================================================
Constraint               Value
=======================  ==========================================================
Clock                    ``clk_i``, 2,353 ps
Input delay              30% of the clock at most (705.9 ps) and 2% at least
                         (47.1 ps), on every input but the clock
Output delay             The same, on every output
=======================  ==========================================================

In a unit layout these delays stand for the units around it, so the paths between units
are not timed after placement. The port delays carry no clock latency, while the
flip-flops and macros inside a unit sit behind its clock tree. The hold repair therefore
puts a chain of buffers behind every input that reaches a register directly, the reset
among them. Where such an input also feeds a long path, the chain sits on that path too.
In the whole block the driving units sit on the same clock tree, so most of these buffers
would not be needed there.

``syn/config.mk`` gives the flow the slow (``WC``) and the fast (``BC``) corner
(``CORNERS``), and the flow repairs setup and hold at both. ``WC`` is the corner of the
synthesis reports.

Synthesis
---------

``make synth`` synthesizes the full-size build and ``make synth-pnr`` the layout build.
Each runs the flow's ``synth`` step with ``GD_UNIT=gd_top`` and then ``syn/report.tcl``.

Synthesis is hierarchical (``SYNTH_HIERARCHICAL``) and keeps the units as
modules of their own (``SYNTH_KEEP_MODULES``): ``gd_cfg``, ``gd_alloc``, ``gd_hint``, the
wake intake ``gd_pwr_wake``, and ``gd_rpt``, ``gd_est``, ``gd_cal``, ``gd_pwr``,
``gd_qwin``, ``gd_burst`` and ``gd_out`` of every port. ``SYNTH_MINIMUM_KEEP_SIZE`` is
set beyond any module, so nothing else is kept. Each unit is therefore counted apart and
can be laid out alone. The front end is slang (``SYNTH_HDL_FRONTEND``).

The cells are mapped with the area script of the flow (``ABC_AREA``). The timing-driven
script takes hours on the full-size build and had not finished mapping the allocator of
the layout build after 14 minutes.

``syn/report.tcl`` loads the synthesized netlist and writes two files to the run's
report folder.

===================  ==============================================================
File                 Contents
===================  ==============================================================
``gd_units.txt``     Cells, flip-flops and macros under each unit instance, the rest
                     as ``top``, and the total. The worst setup slack at ``WC`` of the
                     ``clk_i`` path group and of the ``asynchronous`` group, each with
                     its start and end point.
``gd_paths.txt``     The five worst ``clk_i`` paths at ``WC``, with the clock
                     expanded.
===================  ==============================================================

The slacks are with ideal clocks and no wire load. The ``asynchronous`` group holds the
recovery checks of the reset, which is one unbuffered net until the layout flow buffers
it, so it fails by far before placement. Read the data paths from the ``clk_i`` group.

On an 8-core machine with 23 GB and unit layouts running beside it, ``make synth`` took
37.7 minutes and at most 5.3 GB with ``NUM_CORES=2``, and ``make synth-pnr`` 5.8 minutes
and at most 1.4 GB with ``NUM_CORES=1``.

Layout
------

``make pnr UNIT=<unit>`` lays out one unit of the layout build, through the flow's
``finish`` step. The unit is one of ``gd_cfg``, ``gd_alloc`` (the default), ``gd_hint``,
``gd_est``, ``gd_cal``, ``gd_pwr``, ``gd_qwin``, ``gd_burst``, ``gd_rpt``, ``gd_out`` and
``gd_pwr_wake``. The layout build has 240,038 cells after ``make synth-pnr``, far more
than one run of the stock flow holds in the 23 GB of an 8-core machine. The routers of
``gd_alloc`` and ``gd_est`` alone, about 62,000 cells each after layout, peaked at
20.2 GB and 21.9 GB. The block is therefore laid out unit by unit.

Each unit is laid out with the parameters it has in the layout build, and a per-port unit
as port 0. The other parameters keep their defaults.

=================================  ===============================================
Unit                               Parameters
=================================  ===============================================
``gd_cfg``, ``gd_alloc``           ``NUM_PORTS`` 1, ``NUM_ONUS`` 64, ``NUM_ALLOCS`` 256
``gd_hint``                        ``NUM_PORTS`` 1
``gd_est``, ``gd_pwr``             ``NUM_ONUS`` 64, ``NUM_ALLOCS`` 256
``gd_cal``                         ``NUM_ALLOCS`` 256
``gd_qwin``                        ``NUM_ONUS`` 64
``gd_burst``                       ``PORT`` 0, ``NUM_ONUS`` 64, ``NUM_ALLOCS`` 256
``gd_rpt``, ``gd_out``             ``PORT`` 0
``gd_pwr_wake``                    ``NUM_PORTS`` 1, ``NUM_ONUS`` 64
=================================  ===============================================

Settings
~~~~~~~~

``syn/config.mk`` sets the floorplan, placement and repair of every unit. You can
override each of the settings below on the make command line.

=========================  ==================================  ==========================
Setting                    Value                               Units
=========================  ==================================  ==========================
``CORE_UTILIZATION``       30                                  Every other unit
``PLACE_DENSITY``          0.60                                Every other unit
``CORE_UTILIZATION``       20                                  ``gd_cal``
``PLACE_DENSITY``          0.45                                ``gd_cal``
``CORE_UTILIZATION``       25                                  ``gd_alloc``
``PLACE_DENSITY``          0.45                                ``gd_alloc``
``CORE_UTILIZATION``       27                                  ``gd_burst``
``PLACE_DENSITY``          0.50                                ``gd_burst``
``DETAIL_PLACEMENT_ARGS``  ``-max_displacement {2000 400}``    Every unit
``SETUP_SLACK_MARGIN``     80 (ps)                             ``gd_est``
``SETUP_SLACK_MARGIN``     40 (ps)                             ``gd_burst``
``NUM_CORES``              every core                          Every unit
=========================  ==================================  ==========================

``gd_cal`` is spread out because its router ran out of memory in its second pass, with
6,440 violations, at the defaults. ``gd_alloc`` is spread out because a layout of this
RTL at the defaults stopped in global routing with 1,098 overflows around its macros, and
``gd_burst`` because its router, with an 80 ps setup margin, left one violation that 33
passes did not clear.

The displacement limit of detailed placement is in microns, beyond any die here
(``GD_MAX_DISPLACEMENT``). In ``gd_burst``, three flip-flops that global placement left
in the narrow channel between two macros found no free site within the default 500 sites
and 100 rows. The search goes outward from each cell, so a unit that legalizes within
the default gets the same placement.

The setup margin asks every timing repair of the flow (at floorplan, after clock tree
synthesis and after global routing) for setup slack to spare, 80 ps in ``gd_est`` and
40 ps in ``gd_burst``. ``syn/config.mk`` sets it per unit, in ``GD_SETUP_MARGIN_gd_est``
and ``GD_SETUP_MARGIN_gd_burst``, for the two units whose worst paths run from their
input ports through the hold buffers described under *Constraints*. A layout of
``gd_est`` without it met setup after global routing, and detailed routing then took
35.5 ps from such paths. The first layout of ``gd_burst``, also without it, missed setup
at ``WC`` by 27.0 ps on such paths, and its router stalled with 80 ps.

Power grid
~~~~~~~~~~

``syn/pdn.tcl`` takes the platform's grid (M1, M2, M5 and M6) and adds two steps.

* It removes every row piece narrower than 1 um, with the tap cells in it, before the
  grid is built. The macro halos of ``gd_est`` left one such piece, 0.486 um wide,
  between two RAMs and a register file. No core stripe crosses it and no strap fits, and
  the grid step failed on it.
* It puts M5 straps over every macro narrower than 6 um and joins them to the macro's M4
  rails and to the core M6 stripes. The core M5 stripes repeat every 5.4 um, so the
  4.18 um wide 512-word RAM of ``gd_burst`` fell between two of them, and the grid step
  failed with no via to its M4 rails. No other unit uses a macro that narrow.

Repairs
~~~~~~~

The flow sources ``syn/repair.tcl`` before clock tree synthesis and before global
routing. It raises the buffer limit of the timing repairs from 20% to 60% of the
instances, because a unit sees its reset and many data inputs straight from its ports
and needs hold buffers behind every one of them. ``gd_burst``, with its macros spread
around the die, needs more than the default allows. It also gives the legalization after
each repair the displacement limit of detailed placement, because the hold buffers of
``gd_burst`` crowd the data pins of its macros. The flow drops
``DETAIL_PLACEMENT_ARGS`` after placement, so the limit comes from
``GD_MAX_DISPLACEMENT``. A unit that repairs and legalizes within the defaults gets the
same result from both steps.

Memory and cores
~~~~~~~~~~~~~~~~

A layout uses every core of the machine unless you set ``NUM_CORES``. The table gives
what the layouts of the layout table used on an 8-core machine with 23 GB, those of
``gd_alloc``, ``gd_cfg``, ``gd_est`` and ``gd_out`` on the RTL of this version and the
others on release 1.0, and what the two stopped layouts of ``gd_burst`` on this RTL used. Their wall times were taken with other work on the machine and are only a
guide. The router of
``gd_alloc``, ``gd_est``, ``gd_cal`` or ``gd_burst`` needs 19 GB or more, so run no other
layout beside one of them.

.. list-table::
   :header-rows: 1
   :widths: 24 16 12 22 18

   * - Unit
     - ``NUM_CORES``
     - Flow (s)
     - Detailed routing (s)
     - Router peak (GB)
   * - ``gd_cfg``
     - 2, 7 from detailed routing
     - 2,565
     - 1,506
     - 12.9
   * - ``gd_alloc``
     - 7
     - 3,309
     - 1,873
     - 22.9
   * - ``gd_hint``
     - 2
     - 10,303
     -
     - 3.6
   * - ``gd_est``
     - 5, 6 from detailed routing
     - 5,608
     - 3,225
     - 21.1
   * - ``gd_cal``
     - 6
     - 3,408
     - 1,596
     - 19.3
   * - ``gd_pwr``
     - 3
     - 7,041
     - 4,975
     - 6.8
   * - ``gd_qwin``
     - 3
     - 1,120
     - 732
     - 5.3
   * - ``gd_burst``, without the setup margin
     - 6
     - 3,937
     - 2,487
     - 20.8
   * - ``gd_burst``, with the setup margin
     - 6
     - stopped after 9,060
     - stopped after 7,900
     - 20.2
   * - ``gd_burst``, this RTL, 40 ps setup margin
     - 4, 6 from detailed routing
     - stopped after about 4,600
     - stopped after about 2,200
     - 22.0
   * - ``gd_burst``, this RTL, 20 ps setup margin
     - 6
     - stopped after about 9,100
     - stopped after about 6,800
     - 22.9
   * - ``gd_rpt``
     - 1
     - 399
     -
     - 1.2
   * - ``gd_out``
     - 1
     - 968
     - 751
     - 2.5
   * - ``gd_pwr_wake``
     - 4
     -
     -
     -

Blank cells were not recorded. The ``gd_est`` layout ran to global routing beside the
``gd_cfg`` and ``gd_out`` layouts, and its flow time leaves out the 22 minutes that it then
waited for the machine. A ``gd_cfg`` layout with ``NUM_CORES=2`` was stopped in the
second pass of detailed routing after 35 minutes, with its router at 10.2 GB, and laid out
again from global routing. The first ``gd_burst`` row is its first layout, without the setup margin, and
the second its layout with the 80 ps margin, which was stopped in detailed routing. Its
router took the count of violations from 13,805 after the first pass to 1 after the
20th, then spent 33 more passes on the last one without clearing it, and single passes grew to 26 minutes.
It was stopped in the 54th of 64 passes, so that layout has no routed figures. The third
``gd_burst`` row ran to global routing beside the ``gd_out`` layout and then alone. Its
router took 10 and 20 minutes for its first two passes (14,349 and 5,138 violations), and
it was stopped in the third. The fourth row ran alone with ``SETUP_SLACK_MARGIN`` set to
20 in a copy of ``syn/config.mk``. Its router took the count of violations from 17,699
after the first pass to 65 after the 13th and 2 after the 22nd, which the next three
passes did not clear, and it was stopped in the 26th pass with 2 left. Allow
about four hours for a ``gd_burst`` layout with the margin. The ``gd_alloc`` layout ran
with simulations beside it and no other layout.

Report
~~~~~~

``make pnr-report`` tables the finished layouts of ``PNR_REPORT_UNITS``, every unit by
default. For each unit it first runs ``syn/pnr_corners.tcl`` in the flow. The script
loads the final database with its extracted parasitics and propagated clocks, and
writes ``gd_corners.txt`` to the unit's report folder. It fails unless the flow defines
both corners. ``scripts/pnr_report.py`` then reads every unit and writes one table to
``build/syn/pnr_report.md``.

======================  ===================================================================
Column                  Source
======================  ===================================================================
Cells, Macros           Instances of the final database, without fill, tap and other
                        physical-only cells
Core area               Core of the final database, in um^2
Utilization             The design area line of the flow's final report
Setup and hold WNS      Worst slack at each corner, from the corner script
WC setup TNS            Total negative setup slack at ``WC``
Router DRC              Violations of detailed routing, from the route metrics
Unrouted nets           Signal nets with two or more pins and no routed wire
Met                     yes when no setup or hold slack is negative at either corner, the
                        router reports no violation and no net is unrouted
======================  ===================================================================

The script fails on a missing or unreadable report, on corner figures older than the
final database, on a violation count that differs between the route metrics and the
route's violation report, and on a worst slack more than 0.5 ps from the flow's own. It
also fails when a unit has not met, after it has written the table.

Gate-level simulation
---------------------

Both targets simulate the netlist of the layout build's ``gd_top`` that
``make synth-pnr`` writes (``1_2_yosys.v`` of ``pnr_gd_top``, or ``GL_NETLIST``), and
run ``make synth-pnr`` first when there is none. They take the macro models of
``rtl/lib/sim`` and the ASAP7 cell models (``*RVT*.v`` and ``empty.v`` of the platform),
which the first run copies to ``build/gl/cells``. *Gate-level simulation* in
*Gerygone-DBA verification* gives the checks of each target.

make gl
~~~~~~~

``make gl`` compiles the netlist, the bench ``dv/gl/gd_gl_tb.sv``, the macro models and
the cell models in Icarus (``iverilog -g2012``) and runs the bench. Nothing is given an
initial value, so every flip-flop and every macro word starts unknown. The bench holds
reset for 8 cycles with every input quiet, checks every control output through reset
and the initialization sweep, and then reads ``ID`` and ``STATUS``. Any unknown or
floating output fails the run. On the final RTL it took 343 s.

Every stream input stays quiet, so an unknown that only traffic reaches is not looked
for at gate level.

make gl-top
~~~~~~~~~~~

``make gl-top`` builds the top-level harness of ``make test-top-pnr`` (one port,
64 ONUs, 256 allocs, no probes) in Verilator against the netlist and runs ``main_full``
on it. ``GL_TOP_TEST`` names another test, for example
``make gl-top GL_TOP_TEST=main_small``. Every grant is compared with the model, as in the
RTL runs.

The build goes in three steps.

1. Each of the 11 units that synthesis keeps apart is verilated on its own into a
   library with a wrapper module (``--lib-create``), one unit at a time, because a unit
   takes up to 1.7 GB to verilate. Each is compiled with ``GL_TOP_CC_JOBS`` jobs (3).
2. ``gd_top`` is taken alone from the netlist, with its unit instances renamed to the
   wrapper modules.
3. The harness is built on ``gd_top``, the unit libraries and the cell models.

Every generated file is a compile unit of its own, compiled at ``-O1`` for the code of
every cycle and at ``-O0`` for the rest. Inlining the whole netlist into one model had
not finished after 45 minutes, and the last pass of Verilator's own hierarchical build
(``--hierarchical``) had not finished after 36 minutes and 6.1 GB. On the final RTL,
``make gl-top GL_TOP_TEST=main_small`` took 1,014 s with the build (``main_small`` ran
212.6 s), and ``make gl-top`` then took 50 s on the same build (``main_full`` ran
49.6 s).

The flip-flops are simulated with ``dv/gl/gd_gl_flops.v`` in place of the sequential
cells of the library, which are built on table primitives. In Verilator 5.052 those let
data pass through more than one flip-flop on one clock edge. A chain of three
``DFFHQx4_ASAP7_75t_R`` driven from a low input that rises before the second clock edge
shows the rise at its output after the third edge, one edge early, and after the fourth
edge with ``dv/gl/gd_gl_flops.v``. The two flip-flop cells of the netlist,
``DFFHQx4_ASAP7_75t_R`` and ``DFFASRHQNx1_ASAP7_75t_R``, are written there with the
function of their tables. The combinational cells are the library's own. With the
library's flip-flop models, the harness failed from the first boundary that applied a
commit (``hint_tready_o`` high in the cycle after it, then maps not complete at their
deadlines).

Note the limits of this run.

* Verilator has two states and starts every flip-flop and macro word from a random
  value, as in the RTL runs, and one seed of a test is run. An unknown that traffic
  reaches is not looked for.
* A mistake in ``dv/gl/gd_gl_flops.v`` would not be found by ``make gl-top``.
  ``make gl`` uses the library's models.
* The harness of the layout build runs the per-port settings of the first port only
  (10G, N = 1, no FEC). Tests written for four ports or for 256 ONUs stop on it, for
  example ``activity``, whose provisioning of ONU 64 is refused and which then stops on
  port 1. ``main_full`` and ``main_small`` are the tests that run on it.
