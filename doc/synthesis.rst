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

2. RAM macros
=============

Every RAM wrapper instance above 4,096 bits is built from ASAP7 RAM macros
when the define ``SL_RAM_MACROS`` is given, as ``make synth`` does.
Smaller instances, and every instance without the define, keep the flop array
of the wrapper. Single-port wrappers (``sl_ram_1rw``) are tiled from the
fakeram7 macros and two-port wrappers (``sl_ram_1r1w``) from the fakeregfile
macros. The tiling is done by ``sl_ram_macro_1rw`` and ``sl_ram_macro_1r1w``.

Each instance takes one macro type. Words wider than the macro are split into
width slices, and deeper arrays into depth banks on the high address bits. A
register holds the bank of the last read and steers the read data, so the
latency stays one clock. Of the macro types, the one whose tiles cover the
least area is taken, with a halo of 2 um counted round each macro. The
register file's write mask is held high, and both of its clocks are the clock
of the wrapper.

The following table gives the mapping of the large build. Words and bits are
the depth and width of one instance, and macros are counted over all of its
copies.

===============================================  ==========  ======  =====  ==================  ================  ======
Instance                                         Kind        Words   Bits   Macro               Banks x slices    Macros
===============================================  ==========  ======  =====  ==================  ================  ======
u_buffer.u_banks.g_bank[0..31].u_data            1rw         256     256    fakeram7_256x256    1 x 1             32
u_buffer.u_banks.g_bank[0..31].u_link            1rw         256     20     fakeram7_256x32     1 x 1             32
u_buffer.u_free_list.u_words                     1r1w        2,048   64     fakeregfile_128x64  16 x 1            16
u_buffer.u_refcount.u_counts                     1r1w        8,192   3      fakeregfile_128x64  64 x 1            64
u_classifier.g_lane[0..1].u_lookup.u_table_a/b   1rw         64      272    fakeram7_64x28      1 x 10            40
u_classifier.g_lane[0..1].u_lookup.u_fwd         1r1w        256     22     fakeregfile_128x64  2 x 1             4
u_classifier.u_regs.u_key_lo                     1rw         256     32     fakeram7_256x32     1 x 1             1
u_classifier.u_regs.u_key_hi                     1rw         256     28     fakeram7_256x32     1 x 1             1
u_classifier.u_regs.u_fwd_committed              1rw         256     22     fakeram7_256x32     1 x 1             1
u_queue_mgr.g_port[0..7].u_rings.u_desc_ram      1r1w        512     63     fakeregfile_128x64  4 x 1             32
u_queue_mgr.g_port[0..7].u_rings.u_len_ram       1r1w        128     48     fakeregfile_128x64  1 x 1             8
===============================================  ==========  ======  =====  ==================  ================  ======

The instances of the table hold 231 macros. The classifier's ``u_fwd_stage``
(256 x 8) and ``u_install.u_slot`` (256 x 10) stay flop arrays. In the small build the data
banks, link RAMs, key RAMs, lookup tables (16 x 264, on ten fakeram7_64x28),
the free list (512 x 64, four fakeregfile_128x64) and the descriptor RAMs
(256 x 58, two fakeregfile_128x64) are macros, and the rest are flop arrays.

The reference counts use 3 of the 64 bits of each register file word, so 64
macros hold 24,576 bits. The length RAMs of the queue manager hold four
lengths of 12 bits in each word, so each port takes one macro. A length word
is written whole with its last length, and the three before it wait in flops
of their queue (288 flops a port). In the small build the length array
(64 x 48) stays in flops, and these flops are added to it.

The macros are simulated by models of their pins in ``syn/models``. A
model reads X in a write cycle of a single-port macro, and on a read of the
word being written in a two-port macro, and holds its read data while it is
not enabled. The test lists hold one buffer test and one switch test on these
models (``dv/buffer/tb_buffer_macros.f``, ``dv/tb/sl_tb_macros.f``).

3. What was run
===============

The settings of the runs are given in the following table.

=====================  ======================================================
Item                   Setting
=====================  ======================================================
Corner                 SS, 0.63 V, 100 C
Cell libraries         ASAP7 RVT: AO, INVBUF, OA, SEQ, SIMPLE (NLDM, SS)
Barred cells           the platform's list: ``*x1p*``, ``*xp*``, SDF, ICG
RAM arrays             ASAP7 RAM macros above 4,096 bits (``SL_RAM_MACROS``)
Register arrays        built from flops up to 16,384 bits
Timing                 setup only, ideal clocks, wires estimated by fan-out
=====================  ======================================================

The RAM wrappers are read with ``SL_RAM_MACROS`` defined, and the macros stay
cells that their own Liberty files time. These files exist at one corner only
(0.7 V, 25 C), so their timing is used unchanged at the slow corner. Every
macro gives read data 218 ps after the clock edge, and every input has a setup
and a hold time of 50 ps. Inputs load 5 fF and the clock pins 25 fF.

The following were not run: hold timing, a fast-corner check, placement,
clock tree synthesis and routing, and an equivalence check of the netlists.

4. Results
==========

The following table gives the results of ``make synth``. Slack is the worst
setup slack of the register endpoints of each clock, and of the output ports
("outputs"), in ps. Area is that of the cells and the RAM macros in um2.

===============  =======  =========  ======  =============================  =======
Unit             Cells    Area       Macros  Worst slack (ps)               Passes
===============  =======  =========  ======  =============================  =======
sl_rx_mac          7,579    1,117.9       0  clk_port 2,083, outputs 2,282  yes
sl_tx_mac          3,427      522.6       0  clk_port 2,168, outputs 927    yes
sl_classifier     50,939   12,640.8      47  clk_core 553, outputs 244      yes
sl_egress_sched    3,008      474.0       0  clk_core 643, outputs 880      yes
sl_regs            1,833      265.1       0  clk_core 543, outputs 1,412    yes
sl_port           55,000    8,254.6       0  clk_core 946, clk_port 2,933,  yes
                                             outputs 759
sl_buffer         68,329  130,767.1     144  clk_core 203, outputs 853      yes
sl_queue_mgr      63,645   27,884.9      64  clk_core 158, outputs 305      yes
sl_tsn_switch    548,372  218,335.0     223  clk_core 159, outputs 1,472,   yes
                                             port clocks 2,527 or more
===============  =======  =========  ======  =============================  =======

The switch holds 32 macros fewer than its units, because the descriptor length
RAMs of the queue manager (``u_len_ram``) are removed there. Their read data
reaches the scheduler's ``q_head_len_i``, which the scheduler does not read
yet.

Every path meets the core clock and the port clocks. The worst core-clock path
of the whole switch runs inside the queue manager's admission stage. The
figures rest on ideal clocks and on wire loads estimated by fan-out, so they
are not a sign-off figure. No path runs from the buffer writer's completion
batch into the free list, which earlier moved by more than 100 ps with changes
elsewhere in the design. Synthesis does not buffer nets of high fan-out, so
the register copies that keep such nets short in the queue manager and the
buffer are written in the RTL.

The table above was measured before the timing, stop, preemption, gate and
sequence features were added, and the whole switch has not been synthesized
again since. Each new or changed unit was synthesized alone with
``make synth-UNIT`` while it was built, before the units were joined. The
results are listed below.

=================  =======  =========  ======  ===============================
Unit               Cells    Area       Macros  Worst slack (ps)
=================  =======  =========  ======  ===============================
sl_rx_mac           12,431    1,825.5       0  clk_port 2,056
sl_tx_mac            5,429      769.5       0  clk_port 1,771, outputs 1,054
sl_egress_sched     55,626   11,033.8       8  clk_core 57
sl_estop           130,081   18,104.8       0  clk_core 89, outputs 486
sl_time_core             -    1,541.0       0  clk_core 11
sl_time_replica          -    1,174.0       0  clk_port 771, clk_core 859
sl_queue_mgr       110,907   30,798.5      50  clk_core 245
sl_watchdog        247,751   50,327.4      56  clk_core -119
=================  =======  =========  ======  ===============================

The queue manager includes the sequence unit. Cell counts of the time units
were not recorded.

The watchdog's row is from ``make synth-sl_watchdog SYNTH_UNITS=sl_watchdog``
on its present design, and it misses the core clock by 119 ps. The failing
paths all run in the counters, from the read forwarding select
(``b_fwd_q``) through the counter increment into ``last_new_q`` (119 ps) and
into the write data of the 16 RAM macros of the counters (38 ps), which one
cell drives without buffering.

Synthesis builds adders as ripple-carry chains, and it folds a carry select
formed within one stage back into one chain. The verdict lane's first-stage
sums (the high halves of stamp and correction, and the low-half offset from
the open) are therefore split into blocks whose upper parts are registered
for both carries and selected in the next stage. Before this change the same
target gave a worst slack of -634 ps, all in the counters, while the lane's
low-half offset was the worst path of the layout estimate. A split selected
within the first stage gave -286 ps (the service engine into the wheel
walker's cursor), and the lane's low-half offset still failed by 4 ps. With
the registered blocks no lane path fails. The counters and the wheel walker
did not change between these runs, and the arm unit's low-half sums, which
failed by 67 ps in an earlier run, pass in all three. Synthesis reports that
its own estimate of the layout meets the clock in every run, and it trades
the time left on a path for area, so paths near the clock, and paths through
nets of high fan-out, move by up to hundreds of picoseconds from run to run.

The queue manager's row was measured by ``make synth-sl_queue_mgr`` after its
length RAMs were packed four lengths to a word. Before, the same target gave
100,234 cells, 35,863.0 um2, 74 macros and a slack of 120 ps. The worst path
lies in the sequence unit in both runs.

5. Reports
==========

Each design has its own folder in ``build/synth/``, which holds the netlist,
the cell and area report, the worst path, every failing endpoint
(``failing_end.rpt``) and up to 200 failing paths in full
(``failing_paths.rpt``). ``make synth`` fails when any slack is negative or
any report is missing.
