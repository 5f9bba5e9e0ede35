.. =============================================================================
.. synthesis.rst: synthesis and timing results in ASAP7
.. =============================================================================

===================
Synthesis in ASAP7
===================

1. Design and clocks
====================

The switch and each of its units are synthesized and timed at the slow corner
of ASAP7 by ``make synth``. The large build is used (eight ports, 256
streams, 8,192 cells). The clocks are those of the specification.

=============  ==============  =========  ======================================
Clock          Port            Period     Domain
=============  ==============  =========  ======================================
clk_core       clk_core_i      2.5 ns     classifier, buffer, queue manager,
                                          scheduler, registers
port_clk_0..7  port_clk_i[p]   6.4 ns     receive and transmit MACs of port p
=============  ==============  =========  ======================================

The constraints are ``syn/constraints.sdc`` for the switch and
``syn/unit.sdc`` for a unit. The core clock and the eight port clocks are
asynchronous clock groups, because every path between them crosses through a
synchronizer, a Gray-coded FIFO pointer or a snapshot handshake. Every input
and output has a maximum delay of 30 % of its clock's period and a separate
minimum delay (20 ps at inputs, 0 at outputs). The raw reset pins of the
switch are false paths, because they are asserted asynchronously and released
through reset synchronizers. A clock uncertainty of 50 ps is applied.

2. What was run
===============

=====================  ======================================================
Item                   Setting
=====================  ======================================================
Corner                 SS, 0.63 V, 100 C
Cell libraries         ASAP7 RVT: AO, INVBUF, OA, SEQ, SIMPLE (NLDM, SS)
Barred cells           the platform's list: ``*x1p*``, ``*xp*``, SDF, ICG
RAM arrays             boxes above 4,096 bits, timed by the RAM macro model
Register arrays        built from flops up to 16,384 bits
Timing                 setup only, ideal clocks, wires estimated by fan-out
=====================  ======================================================

Every RAM wrapper instance above 4,096 bits is replaced by a box for its
width and depth, whose area is that of the smallest tiling of one ASAP7 RAM
macro (fakeram7 or fakeregfile) and whose pins have the macros' timing. The
macro models give 218 ps from clock to read data and 50 ps of setup. They
exist at one corner only, so the boxes take that timing at the slow corner
too. Wrapper instances of 4,096 bits or fewer keep their flop arrays. The
boxes and their macros are listed in ``build/synth/ram/boxes.tsv``.

The following were not run: hold timing, a fast-corner check, placement,
clock tree synthesis and routing, and an equivalence check of the netlists.

3. Results
==========

The following table gives the results of ``make synth``. Slack is the worst
setup slack of the register endpoints of each clock, and of the output ports
("outputs"), in ps. Area is that of the cells and the RAM boxes in um2.

===============  =======  =========  =====  =============================  =======
Unit             Cells    Area       RAMs   Worst slack (ps)               Passes
===============  =======  =========  =====  =============================  =======
sl_rx_mac          7,579    1,117.9      0  clk_port 2,083, outputs 2,282  yes
sl_tx_mac          3,455      524.9      0  clk_port 2,430, outputs 1,140  yes
sl_classifier     50,769   21,726.1      9  clk_core 171, outputs 72       yes
sl_egress_sched    2,983      472.8      0  clk_core 649, outputs 866      yes
sl_regs            1,833      265.1      0  clk_core 543, outputs 1,412    yes
sl_port           54,946    8,245.6      0  clk_core 929, clk_port 2,990,  yes
                                            outputs 821
sl_buffer         62,285  130,063.0     66  clk_core -20, outputs 855      no
sl_queue_mgr      60,622   27,387.2     16  clk_core -35, outputs 318      no
sl_tsn_switch    536,396  226,023.1     83  clk_core -57, outputs 1,471,   no
                                            port clocks 2,176 or more
===============  =======  =========  =====  =============================  =======

The paths with negative slack are given in the next table. Depth counts the
cells between the launching and the capturing register.

===============  ====================================  ====================================  ======  =====
Unit             Start                                 End                                   Slack   Depth
===============  ====================================  ====================================  ======  =====
sl_buffer        u_free_list.init_q[13]                u_free_list.out_q[2][*],              -20     32
                                                       28 endpoints
sl_queue_mgr     port res_i[122]                       u_results.mem_q[12][*],               -35     14
                                                       112 endpoints
sl_tsn_switch    u_buffer.u_writer.batch_q[8]          u_buffer.u_free_list.free_cnt_q[12]   -57     42
===============  ====================================  ====================================  ======  =====

The buffer and queue manager were changing while these runs were made, so
their figures hold for the sources of that run only.

4. Reports
==========

Each design has its own folder in ``build/synth/``, which holds the netlist,
the cell and area report, the worst path, every failing endpoint
(``failing_end.rpt``) and up to 200 failing paths in full
(``failing_paths.rpt``). ``make synth`` fails when any slack is negative or
any report is missing.
