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
                                          sequence unit, scheduler, stop path,
                                          time core, watchdog, registers
port_clk_0..7  port_clk_i[p]   6.4 ns     receive and transmit MACs and time
                                          replica of port p
=============  ==============  =========  ======================================

The constraints are ``syn/constraints.sdc`` for the switch and
``syn/unit.sdc`` for a unit. Every input and output has a maximum delay of
30 % of its clock's period and a separate minimum delay (20 ps at inputs, 0 at
outputs). The raw reset pins of the switch are false paths, because they are
asserted asynchronously and released through reset synchronizers. A clock
uncertainty of 50 ps is applied.

In a unit that has both clocks (the port and the time replica) the XGMII
lanes, the port reset and the replica's time are timed to the port clock, and
every other port to the core clock. A unit with one clock times all its ports
to that clock.

The core clock and the port clocks have no phase relation. Every path between
them ends at the first stage of a synchronizer, or starts at a register that
is read only after a synchronized pointer or request has passed. Such a path
is not timed against an edge of the other clock. It is bounded instead by a
maximum delay with clock latency ignored, from every register or input of the
source clock to the first stages named, or from the registers named to every
end of the target clock. The bounds are given in the following table, with
the source clock's period for pointers and the target clock's period for the
rest. Each bound is also a path group of its name, with the direction
(``to_port`` or ``to_core``) added.

=================  ===============================  ==========  ==========  ==========================================
Bound              Paths                            Core to     Port to     Reason
                                                    port (ns)   core (ns)
=================  ===============================  ==========  ==========  ==========================================
crossing_pointer   into the first stage of each     2.5         6.4         Every bit of a Gray pointer or count
                   Gray pointer and count                                   arrives within one source period of the
                   synchronizer                                             others, so a sample is the old or the new
                                                                            value.
crossing_level     into the first stage of each     6.4         2.5         A level reaches its synchronizer within
                   link, request, acknowledge,                              one target cycle, as the stage counts of
                   echo, hold, lock and want                                the link and pointer synchronizers assume.
                   synchronizer
crossing_reset     into the reset synchronizer of   6.4         2.5         A reset of the other side clears the link
                   each crossing's link                                     within one target cycle, so the link drops
                                                                            no later than the pointer jump of that
                                                                            reset.
crossing_data      from FIFO storage, the           6.4         2.5         The value settles within one target
                   configuration snapshot and the                           cycle, well before its pointer or request
                   replica's message to every end                           has passed a synchronizer of two stages
                   of the target clock                                      or more.
=================  ===============================  ==========  ==========  ==========================================

Hold between the core clock and a port clock is a false path both ways,
because hold between edges of unrelated clocks means nothing and the first
stage of a synchronizer may go metastable by design. No clock groups are set,
as they would also cut the bounds. No path runs between two port clocks, and
none is cut. A bound whose registers are not found stops the constraints with
an error. A constraint that synthesis cannot run is only a warning in its
log, so ``make synth`` fails on any warning of the constraints.

2. RAM macros
=============

Every RAM wrapper instance above 4,096 bits is built from ASAP7 RAM macros
when the define ``SL_RAM_MACROS`` is given, as ``make synth`` does.
Smaller instances, and every instance without the define, keep the flop array
of the wrapper. Single-port wrappers (``sl_ram_1rw``) are tiled from the
fakeram7 macros and two-port wrappers (``sl_ram_1r1w``) from the fakeregfile
macros. The tiling is done by ``sl_ram_macro_1rw`` and ``sl_ram_macro_1r1w``,
which take the macro outlines and the choice of macro type from the package
``sl_ram_shape_pkg``.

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
u_buffer.u_refcount.u_counts                     1r1w        512     48     fakeregfile_128x64  4 x 1             4
u_classifier.g_lane[0..1].u_lookup.u_table_a/b   1rw         64      272    fakeram7_64x28      1 x 10            40
u_classifier.g_lane[0..1].u_lookup.u_fwd         1r1w        256     22     fakeregfile_128x64  2 x 1             4
u_classifier.u_regs.u_key_lo                     1rw         256     32     fakeram7_256x32     1 x 1             1
u_classifier.u_regs.u_key_hi                     1rw         256     28     fakeram7_256x32     1 x 1             1
u_classifier.u_regs.u_fwd_committed              1rw         256     22     fakeram7_256x32     1 x 1             1
u_queue_mgr.g_port[0..7].u_rings.u_desc_ram      1r1w        512     63     fakeregfile_128x64  4 x 1             32
u_queue_mgr.g_port[0..7].u_rings.u_len_ram       1r1w        128     48     fakeregfile_128x64  1 x 1             8 
===============================================  ==========  ======  =====  ==================  ================  ======

The whole switch holds 251 macros (``make synth-sl_tsn_switch``). The
classifier's ``u_fwd_stage`` (256 x 8) and ``u_install.u_slot`` (256 x 10)
stay flop arrays. In the small build the data
banks, link RAMs, key RAMs, lookup tables (16 x 264, on ten fakeram7_64x28),
the free list (512 x 64, four fakeregfile_128x64) and the descriptor RAMs
(256 x 58, two fakeregfile_128x64) are macros, and the rest are flop arrays.

The reference counts are packed 16 to a word, so four macros hold them. The
length RAMs of the queue manager hold four lengths of 12 bits in each word,
so each port takes one macro. A length word is written whole with its last
length, and the three before it wait in flops of their queue (288 flops a
port). In the small build the length array (64 x 48) stays in flops.

The table above covers the forwarding path. The units added since take the
macros of the following table, counted by ``make synth`` for each unit alone.

=================  ==================  ====================  ======
Unit               Macro               RAMs                  Macros
=================  ==================  ====================  ======
sl_seq_unit        fakeregfile_128x64  stream entries        10
sl_egress_sched    fakeregfile_128x64  gate lists            16
sl_watchdog        fakeregfile_128x64  window copies         18
sl_watchdog        fakeregfile_128x64  counters              16
sl_watchdog        fakeregfile_128x64  event log             8
sl_watchdog        fakeregfile_128x64  schedule, close       6
                                       wheel
sl_watchdog        fakeram7_256x32     register stage        4
=================  ==================  ====================  ======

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
Clock crossings        maximum delays of section 1, where section 4 says so,
                       else asynchronous clock groups
Units                  each alone, with ``syn/unit.sdc``
Whole switch           flat, in one run, with ``syn/constraints.sdc``
Threads                3 for every run
=====================  ======================================================

The RAM wrappers are read with ``SL_RAM_MACROS`` defined, and the macros stay
cells that their own Liberty files time. These files exist at one corner only
(0.7 V, 25 C), so their timing is used unchanged at the slow corner. Every
macro gives read data 218 ps after the clock edge, and every input has a setup
and a hold time of 50 ps. Inputs load 5 fF and the clock pins 25 fF.

The whole switch was synthesized flat, as one design, and was not split into
units. With three threads a run took 7 to 30 minutes, as the load of the
machine varied, and at most 4.4 GB of memory.

Besides its report, the synthesis program gives an estimate of the layout
(wires, clock tree and buffers at the ports), and it builds every path just
fast enough for that estimate, trading the rest for area. The slacks of the
report rest on ideal clocks and on wires by fan-out, so a path that the
estimate meets can show a small negative slack in the report. The report's
slack is the figure of record, and ``make synth`` fails on it. The estimate
is given beside it in the results.

The following were not run in synthesis: hold timing, a fast-corner check,
placement, clock tree synthesis and routing, and an equivalence check of the
netlists. The layout of the units without RAM macros, with these checks, is
described in ``doc/layout.rst``.

4. Results
==========

The following table gives the results of ``make synth``, measured on the
large build. Each row is measured by the make target in its last column.
Slack is the worst setup slack of the register endpoints of the core clock,
of the port clocks and of the output ports, in ps, and the estimate is the
slack of the synthesis program's layout estimate. Area is that of the cells
and the RAM macros in um2.

===============  =========  =========  ======  ======  ======  =======  ========  ============================
Unit                 Cells       Area  Macros    Core    Port  Outputs  Estimate  Make target
===============  =========  =========  ======  ======  ======  =======  ========  ============================
sl_rx_mac           12,930    1,869.1       0       -   2,568    2,007     1,961  ``make synth-sl_rx_mac``
sl_tx_mac            5,469      773.5       0       -   1,795      813       380  ``make synth-sl_tx_mac``
sl_time_core        10,834    1,936.1       0   246.7       -    1,530       249  ``make synth-sl_time_core``
sl_time_replica      7,759    1,182.3       0     857     766    1,576       863  ``make synth-sl_time_replica``
sl_classifier       61,378   14,092.6      47     558       -      263       164  ``make synth-sl_classifier``
sl_egress_sched     99,140   19,716.0      16   148.1       -      567       101  ``make synth-sl_egress_sched``
sl_regs              3,007      445.7       0     567       -    1,224       692  ``make synth-sl_regs``
sl_port             74,613   11,292.6       0     672     638      884       580  ``make synth-sl_port``
sl_seq_unit         31,646    7,445.4      10     247       -      313        73  ``make synth-sl_seq_unit``
sl_estop           131,189   18,110.5       0    58.8       -      431        25  ``make synth-sl_estop``
sl_watchdog        283,145   54,846.6      52   100.2       -    556.9      26.5  ``make synth-sl_watchdog``
sl_buffer           68,227  114,303.9      84   292.6       -      831       206  ``make synth-sl_buffer``
sl_queue_mgr       113,775   31,251.8      50    28.5       -      237        85  ``make synth-sl_queue_mgr``
sl_tsn_switch    1,364,448  345,570.4     249    63.9     343      444       3.3  ``make synth-sl_tsn_switch``
===============  =========  =========  ======  ======  ======  =======  ========  ============================

The port slack of the whole switch is the worst of its eight port clocks.
Every unit alone and the whole switch meet the core clock, the port clocks
and the output delays. The whole switch meets the core clock with 63.9 ps to
spare, at an endpoint of the watchdog's store, and its layout estimate with
3.3 ps. The rows of the time core, the scheduler, the watchdog, the buffer
and the whole switch were measured on the RTL of this release. The rows of
the receive MAC, the replica, the port, the register block, the transmit MAC
and the stop path were measured on RTL that has not changed since, with the
crossing bounds of section 1. The rows of the queue manager and the sequence
unit come from earlier runs on RTL that has not changed since, and the
classifier's row predates one gate added to its result output. The worst
core path of the scheduler alone (148.1 ps) runs from its list RAM.

Synthesis of the whole switch is flat, and the program trades the time left
on a path for area, so paths that pass alone with 100 ps to spare can fail in
the whole switch, and paths near the clock move between runs with no change
of their RTL. The whole switch was run thirteen times while the paths it
showed were fixed. Its results are listed in the following table. Run 12
used four threads and every other run three.

===  ===================================================  ========  =========
Run  RTL                                                  Core      Endpoints
===  ===================================================  ========  =========
1    before the fixes below                               -180.2    44
2    time core departure, rate and offset paths, stop     -142.6    41
     lane owner
3    watchdog wheel, lane, service, arm and time paths,   -41.4     6
     scheduler division step
4    scheduler window, time core slope, walker slots      -75.1     6
5    watchdog stop pick and late-tag decode, buffer read  -94.7     4
     order, voided results
6    fit against the real gate close, step hold, class    -62.1     19
     wait, watchdog store of closed windows, receive
     decoder, crossing bounds
7    watchdog miss counts in window order for one         -68.2     70
     waiting window, and tag bound
8    watchdog miss counts in window order for any number  -115.6    86
     of waiting windows and across steps
9    one record select in the watchdog's service engine    -218.5    122
     and one lowest-bit tree in its store
10   scheduler's gate window decided from registered       -28.1     41
     terms, without the watchdog change of run 12
11   gate closes from the walker's valid, without the      -86.6     13
     watchdog change of run 12
12   watchdog's clear of a commit in window order          -62.6     5
13   buffer free list's input stage from registered        63.9      0
     terms, time core sums as prefix trees (this
     release)
===  ===================================================  ========  =========

The paths that failed in the last three runs are listed in the following
table, with the worst slack in ps of each group of endpoints. "Met" marks a
path that does not fail in that run.

===========  ==========================================================  =======  =======  =======
Unit         Path (start to end)                                         Run 11   Run 12   Run 13
===========  ==========================================================  =======  =======  =======
buffer       ``u_free_list.in_cnt_q`` to ``u_free_list.in_q``            -86.6    met      met
time core    ``rate_q`` to ``slope_q``                                   met      -62.6    met
time core    ``off_q`` to ``copy_cy_q``                                  met      -1.6     met
===========  ==========================================================  =======  =======  =======

The gate window of the scheduler, which failed in five of runs 3 to 9 by up
to 218.5 ps, decides its slot update from registered terms formed a cycle
ahead, and copies of them each drive the selects of one share of the slot
words, so that no select net drives the whole window. The free list of the
buffer forms the decisions of its input stage a cycle ahead as one-hot codes,
with a register copy of its shift and landing selects for each group of
entries. The time core forms its slope and the parts of its time copy as
carry-save rows and prefix sums. Each of these changes was proved equal at
the ports of the changed module to the RTL before it, by proofs with the open
tools that are not kept in the project.

The fixes of this release follow three rules, because synthesis builds
every adder and comparison as a ripple chain, folds a carry select formed
within one stage back into one chain, and does not buffer nets of high
fan-out. Long sums are split into blocks whose upper parts are registered
for both carries and selected in the next stage, or are built as prefix
trees in the RTL (the watchdog's ``fast_sum`` and ``time_below``). Nets of
high fan-out are driven by register copies written in the RTL, one per
group of loads. Wide picks and decodes (the first pending stop over 256
streams, the service engine's stream decode) are split into two registered
levels.

5. Reports
==========

Each design has its own folder in ``build/synth/``, which holds the netlist,
the cell and area report, the worst path, every failing endpoint
(``failing_end.rpt``) and up to 200 failing paths in full
(``failing_paths.rpt``). ``make synth`` fails when any slack is negative or
any report is missing.
