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
a separate minimum delay (20 ps at inputs, 0 at outputs). A clock uncertainty
of 50 ps is applied. In the two-clock units the XGMII lanes, the port reset
and the replica's time belong to the port clock, and the two clocks are
asynchronous groups, as in synthesis.

4. Results
==========

A unit passes when every signal net of two or more pins is routed, the
design rule check of the final layout reports no violation, and the worst
setup and hold slack is not negative at either corner. ``make pnr`` fails
otherwise, and also when a report is missing or cannot be read.

The following table gives the size of each routed unit. Cells are those of
the final layout without fill cells, so they include tap cells, clock
buffers and the buffers of timing repair. Utilization is the area of these
cells over the core area. The run time is that of the flow alone on three
cores, on a shared machine.

===============  ===============  ============  ============  =========  =========  ==================  ===  ========  ============================
Unit             Synthesis cells  Layout cells  Hold buffers  Die (um2)  Util. (%)  Routed nets         DRC  Time (s)  Make target
===============  ===============  ============  ============  =========  =========  ==================  ===  ========  ============================
sl_regs                    3,007         6,066         1,759    1,397.3       60.4  6,091 of 6,091        0       137  ``make pnr-sl_regs``
sl_tx_mac                  5,469         8,906         1,927    2,301.6       53.5  9,222 of 9,222        0        69  ``make pnr-sl_tx_mac``
sl_time_replica            7,701        11,800         2,760    3,403.0       50.5  12,479 of 12,479      0       151  ``make pnr-sl_time_replica``
sl_time_core              10,509        16,512         3,800    5,334.5       49.8  16,795 of 16,795      0        94  ``make pnr-sl_time_core``
sl_rx_mac                 12,725        20,310         5,552    5,182.8       53.4  19,841 of 19,841      0       200  ``make pnr-sl_rx_mac``
sl_port                   75,056       121,712        37,198   29,462.3       53.8  120,834 of 120,834    0       433  ``make pnr-sl_port``
sl_estop                 131,189       219,363        64,980   46,994.0       56.3  215,656 of 215,656    0     1,209  ``make pnr-sl_estop``
===============  ===============  ============  ============  =========  =========  ==================  ===  ========  ============================

The worst slacks of each unit after extraction, in ps, are given in the
following table.

===============  ========  =======  ========  =======  ============================
Unit             WC setup  WC hold  BC setup  BC hold  Make target
===============  ========  =======  ========  =======  ============================
sl_regs             696.8     76.9   1,235.8      9.4  ``make pnr-sl_regs``
sl_tx_mac         1,389.2     58.0   1,997.3      9.8  ``make pnr-sl_tx_mac``
sl_time_replica   1,253.6     72.7   1,492.1      8.9  ``make pnr-sl_time_replica``
sl_time_core        344.6     73.1   1,418.2      7.2  ``make pnr-sl_time_core``
sl_rx_mac         1,971.3     66.5   2,254.2      5.6  ``make pnr-sl_rx_mac``
sl_port             572.8     53.2   1,187.8     -1.4  ``make pnr-sl_port``
sl_estop            200.1     70.5     606.2      7.5  ``make pnr-sl_estop``
===============  ========  =======  ========  =======  ============================

Every listed unit is fully routed with no design rule violation. Every
unit but the port meets setup and hold at both corners. The port misses
hold at the fast corner by 1.4 ps, at the flop arrays of its crossing
FIFOs (``u_hdr_fifo.mem_q``, ``u_cell_fifo.mem_q``, ``u_estop_in_fifo.mem_q``)
and the replica's loop registers, 492 endpoints in all, most of them by
less than 0.05 ps. On the RTL before the last change of the transmit MAC
it met hold there with 4.0 ps. A second run with a hold margin of 20 ps in
place of 10 ps missed by 4.5 ps, so the setting was kept and the miss is
open. The stop path (``sl_estop``) and the
port (``sl_port``) are past 40,000 cells, and each was laid out whole as a
unit. The smallest setup slacks are those of the stop path and the time
core. The time core's synthesis in the same run met the core clock with
144.7 ps at the slow corner.

Hold buffers make up most of the growth from synthesis to layout. The
uncertainty of 50 ps counts against hold, and the fast corner's
clock-to-output delay of a register is about 37 ps, so nearly every
register-to-register path of the fast corner is padded, as is every input
that meets its register with 20 ps of minimum delay. The port took
37,198 hold buffers for 19,850 registers, and the stop path 64,980 for
22,607. A separate hold uncertainty in the constraints would remove most of
them.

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
the constraints also cut.

The following table gives the results. The port's routed netlist of the
run in section 4 was not checked, because the run missed hold and time ran
out. Its netlist on the RTL before the last change of the transmit MAC was
proved equal in 86 s.

===============  ======  =======  ========  ==============================
Unit             Clocks  Result   Time (s)  Make target
===============  ======  =======  ========  ==============================
sl_regs               1  equal           5  ``make equiv-sl_regs``
sl_tx_mac             1  equal          13  ``make equiv-sl_tx_mac``
sl_time_replica       2  equal          31  ``make equiv-sl_time_replica``
sl_time_core          1  equal           9  ``make equiv-sl_time_core``
sl_rx_mac             1  equal          15  ``make equiv-sl_rx_mac``
sl_port               2  not run         -  ``make equiv-sl_port``
sl_estop              1  equal         262  ``make equiv-sl_estop``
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
(``pnr_setup_WC.rpt`` and so on), and every failing end
(``pnr_setup_failing_WC.rpt`` and so on). An equivalence check keeps its
job, log and report in ``build/equiv/UNIT``.
