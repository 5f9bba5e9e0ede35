.. =============================================================================
.. layout.rst: placement and routing of the units in ASAP7
.. =============================================================================

=================
Layout in ASAP7
=================

1. Design and flow
==================

The large build of the switch holds 1.28 million cells, far more than the
40,000 cells up to which a block is laid out whole. It is therefore laid out
unit by unit. Each unit of the large build is synthesized again by
``make synth-UNIT``, and its netlist is placed and routed by the stock
OpenROAD flow scripts, from one configuration (``pnr/config.mk``) that takes
the unit as ``UNIT``. The tools behind each step are listed in
``tools/README.rst``.

The flow runs the following steps on each unit: floorplan, tap cells and
power grid, global placement, pin placement, resizing, detailed placement,
clock tree synthesis with hold repair, global routing with repair of setup
and hold, detailed routing, fill cells, and a final report after extraction
of the routed wires with the platform's extraction rules. The hook
``pnr/report.tcl`` runs at the end of the final report and writes the figures
of section 4.

``make pnr`` lays out every unit of ``PNR_UNITS``, and ``make pnr-UNIT`` one
unit. The units with RAM macros are not laid out yet (section 6).

2. Configuration
================

The settings of ``pnr/config.mk`` are given in the following table. Settings
that the table does not list are the defaults of the flow's asap7 platform.

======================  =====================================================
Setting                 Value
======================  =====================================================
Platform                ASAP7, RVT cells, NLDM libraries
Corners                 WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C)
Netlist                 ``build/synth/UNIT/netlist.v`` of synthesis
Core utilization        40 %, core area set from the synthesized cells
Core margin             2 um
Placement density       0.60
Routing layers          M2 to M7, clock nets from M4
Setup repair            every failing end (``TNS_END_PERCENT`` 100)
Hold repair             the flow's own, with a margin of 10 ps
Extraction              the platform's rules, after detailed routing
======================  =====================================================

Hold is repaired on wires estimated from the global route. The margin of
10 ps covers the change of short paths after extraction, which left hold
0.4 ps short at the fast corner in a run without it.

3. Constraints
==============

The clocks, port delays, drive and load are those of synthesis
(``syn/unit.sdc``). That file finds a unit's clock arrangement by the name
of the design, which it reads with ``get_name [current_design]``. The
router's timer returns the name itself from ``current_design`` and refuses
``get_name`` on it, so the layout reads one plain variant for each clock
arrangement, as given in the following table.

====================  ============  ===========================  ==========================
File                  Clocks        Clock ports                  Units
====================  ============  ===========================  ==========================
syn/layout_core.sdc   2.5 ns        ``clk_i``                    sl_regs, sl_time_core,
                                                                 sl_estop
syn/layout_port.sdc   6.4 ns        ``clk_i``                    sl_rx_mac, sl_tx_mac
syn/layout_dual.sdc   2.5, 6.4 ns   ``clk_core_i``,              sl_time_replica, sl_port
                                    ``clk_port_i``
====================  ============  ===========================  ==========================

Every input and output has a maximum delay of 30 % of its clock's period and
a separate minimum delay (20 ps at inputs, 0 at outputs). In the two-clock
units the XGMII lanes, the port reset and the replica's time belong to the
port clock, as in synthesis.

The layout files differ from synthesis in the uncertainty of hold, and they
time and report the crossing bounds of synthesis (``doc/synthesis.rst``
section 1) at both corners. The following table gives the layout's clock
exceptions and uncertainties, each with its reason.

======================  =================  ==================================================
Constraint              Value              Reason
======================  =================  ==================================================
Setup uncertainty       50 ps              Period jitter and clock skew that the timer does
                                           not model.
Hold uncertainty        20 ps              Hold compares a launch and a capture on the same
                                           edge, so period jitter does not count against it.
                                           The margin covers clock skew that the timer does
                                           not model and the drift of extraction after hold
                                           repair.
Crossing bounds         as in synthesis    The crossing scheme rests on every pointer bit
                                           arriving within one source period of the others,
                                           and on each storage, snapshot or message path
                                           being shorter than its pointer or request path
                                           and the synchronizer.
Hold across the clocks  false path         Hold between edges of unrelated clocks means
                                           nothing, and a synchronizer's first stage may go
                                           metastable by design.
======================  =================  ==================================================

The time replica has the bounds of levels both ways and of its message to
the port clock, three in all. The port has all eight. The units with one
clock have no crossing. The registers of the MACs that start a crossing (the
delimiter count and the classes that want the line) are bounded in the port,
which holds both MACs. Every bound and its path group are found by the names
of registers, which are the same in the netlist of synthesis and in the
routed netlist. A bound that finds no register stops the constraints with an
error, and the final report counts the paths of each bound with the router's
timer.

4. Results
==========

A unit passes when every signal net of two or more pins is routed, the
design rule check of the final layout reports no violation, the worst setup
and hold slack is not negative at either corner, and in a unit with two
clocks every crossing bound times at least one path, meets it at both
corners, and leaves no path between the clocks without a bound. ``make pnr``
fails otherwise, and also when a report is missing or cannot be read.

The following table gives the size of each routed unit. Cells are those of
the final layout without fill cells, so they include tap cells, clock
buffers and the buffers of timing repair. Hold buffers are those that hold
repair inserted. Utilization is the area of these cells over the core area.
The run time is that of the flow alone on three cores, on a shared machine
whose load varied between the runs.

===============  ===============  ============  ============  =========  =========  ==================  ===  ========  ============================
Unit             Synthesis cells  Layout cells  Hold buffers  Die (um2)  Util. (%)  Routed nets         DRC  Time (s)  Make target
===============  ===============  ============  ============  =========  =========  ==================  ===  ========  ============================
sl_regs                    3,007         4,838           536    1,397.3       51.9  4,863 of 4,863        0       317  ``make pnr-sl_regs``
sl_tx_mac                  5,469         7,574           598    2,301.6       47.7  7,890 of 7,890        0        56  ``make pnr-sl_tx_mac``
sl_time_replica            7,759         9,967           862    3,406.7       45.7  10,645 of 10,645      0       308  ``make pnr-sl_time_replica``
sl_time_core              10,834        13,901           839    5,412.8       44.4  14,089 of 14,089      0        46  ``make pnr-sl_time_core``
sl_rx_mac                 12,930        16,578         1,640    5,235.4       45.8  16,089 of 16,089      0        68  ``make pnr-sl_rx_mac``
sl_port                   74,613        94,194        10,069   29,591.6       45.9  93,293 of 93,293      0       299  ``make pnr-sl_port``
sl_estop                 131,189       179,020        28,972   46,994.0       48.7  175,317 of 175,317    0     1,358  ``make pnr-sl_estop``
===============  ===============  ============  ============  =========  =========  ==================  ===  ========  ============================

The worst slacks of each unit after extraction, in ps, are given in the
following table. Setup includes the crossing bounds.

===============  ========  =======  ========  =======  ============================
Unit             WC setup  WC hold  BC setup  BC hold  Make target
===============  ========  =======  ========  =======  ============================
sl_regs             879.7     54.5   1,325.0     15.6  ``make pnr-sl_regs``
sl_tx_mac         1,394.6     52.4   2,008.4     13.2  ``make pnr-sl_tx_mac``
sl_time_replica   1,244.2     45.9   1,509.7      9.6  ``make pnr-sl_time_replica``
sl_time_core        476.0     41.2   1,490.7      8.8  ``make pnr-sl_time_core``
sl_rx_mac         2,030.0     45.1   2,279.7      9.5  ``make pnr-sl_rx_mac``
sl_port             751.9     39.4   1,220.4      8.5  ``make pnr-sl_port``
sl_estop            239.1     66.8     618.7     17.0  ``make pnr-sl_estop``
===============  ========  =======  ========  =======  ============================

Every listed unit is fully routed with no design rule violation, and meets
setup and hold at both corners. The stop path (``sl_estop``) and the port
(``sl_port``) are past 40,000 cells, and each was laid out whole as a unit.
The smallest setup slacks are those of the stop path and the time core.

The crossing bounds of the two-clock units are given in the following table,
with the number of paths that each bound times (one for each endpoint) and
its worst slack in ps. No path between the two clocks is left without a
bound in either unit. The worst pointer path of the port takes 227 ps
against its bound of 2.5 ns.

===============  ========================  =====  ========  ========  ================================
Unit             Bound                     Paths  WC slack  BC slack  Make target
===============  ========================  =====  ========  ========  ================================
sl_time_replica  crossing_level_to_port        1   6,256.9   6,336.5  ``make pnr-sl_time_replica``
sl_time_replica  crossing_level_to_core        2   2,320.9   2,421.6  ``make pnr-sl_time_replica``
sl_time_replica  crossing_data_to_port       210   6,230.4   6,322.2  ``make pnr-sl_time_replica``
sl_port          crossing_pointer_to_port     27   2,272.6   2,400.4  ``make pnr-sl_port``
sl_port          crossing_pointer_to_core     57   6,213.8   6,321.0  ``make pnr-sl_port``
sl_port          crossing_level_to_port       10   5,559.6   5,609.0  ``make pnr-sl_port``
sl_port          crossing_level_to_core       12   2,287.3   2,407.4  ``make pnr-sl_port``
sl_port          crossing_reset_to_port       14   5,107.6   5,383.0  ``make pnr-sl_port``
sl_port          crossing_reset_to_core       14   2,167.8   2,341.8  ``make pnr-sl_port``
sl_port          crossing_data_to_port       913   3,908.9   5,202.3  ``make pnr-sl_port``
sl_port          crossing_data_to_core       570   1,369.4   1,571.6  ``make pnr-sl_port``
===============  ========================  =====  ========  ========  ================================

Hold repair aims at the hold uncertainty of 20 ps and the margin of 10 ps
at the fast corner. Its buffers are about half of the growth from synthesis
to layout in the port and 60 % of it in the stop path, which took 28,972 hold
buffers for 22,607 registers.

5. Equivalence of the routed netlists
=====================================

The routed netlist of a unit (``6_final.v`` of the flow, without fill and
tap cells) is proved equal to its RTL by ``make equiv-UNIT``, and to every
listed unit by ``make equiv``. The reference is the RTL written as
word-level cells, and the steps of the unit's synthesis guide the search.
Registers are matched freely, as timing repair may copy or move them. Only a
proof passes, and a check that ends without an answer fails.

Where the RTL leaves a value open, the reference holds an x, which may
take any value in the netlist. This is the case in every checked unit but
the receive MAC and the stop path, at a vector read past its end (``drain_q`` in the register
unit, the frame check sequence in the transmit MAC) or at a case with no
matching arm. In the two-clock units the check of glitches on clocks and
resets is turned off, so the check says nothing about the crossings, which
the crossing bounds of section 3 time.

The following table gives the results for the routed netlists of section 4.
The time is the wall time of the check on a shared machine.

===============  ======  =======  ========  ==============================
Unit             Clocks  Result   Time (s)  Make target
===============  ======  =======  ========  ==============================
sl_regs               1  equal          27  ``make equiv-sl_regs``
sl_tx_mac             1  equal          58  ``make equiv-sl_tx_mac``
sl_time_replica       2  equal          21  ``make equiv-sl_time_replica``
sl_time_core          1  equal           3  ``make equiv-sl_time_core``
sl_rx_mac             1  equal          62  ``make equiv-sl_rx_mac``
sl_port               2  equal         103  ``make equiv-sl_port``
sl_estop              1  equal         392  ``make equiv-sl_estop``
===============  ======  =======  ========  ==============================

6. Not run
==========

The following parts of the layout were not run in this release.

* The units with RAM macros: the classifier, the scheduler, the sequence
  unit, the watchdog, the buffer and the queue manager. Their fakeram7 and
  fakeregfile macros need macro placement, halos and a power grid for the
  blocks, which the configuration does not yet give.
* The whole switch, which is only synthesized and timed before layout
  (``make synth-sl_tsn_switch``).
* The GDS merge and a design rule check of the merged GDS, and a
  gate-level simulation of the routed netlists.

7. Reports
==========

Each unit has its own folder ``build/pnr/UNIT``. It holds ``summary.txt``
with the figures of section 4, ``flow.log``, and the flow's own folders of
logs, reports and results. The hook's reports are in
``reports/asap7/UNIT/base``: the design rule report (``pnr_drc.rpt``), the
five worst setup and hold paths of each path group at each corner
(``pnr_setup_WC.rpt`` and so on), every failing end
(``pnr_setup_failing_WC.rpt`` and so on), and the three worst paths of each
crossing bound at each corner (``pnr_crossing_WC.rpt`` and
``pnr_crossing_BC.rpt``). An equivalence check keeps its
job, log and report in ``build/equiv/UNIT``.
