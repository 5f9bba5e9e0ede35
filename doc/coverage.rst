.. ============================================================================
.. coverage.rst: line and branch coverage of the RTL
.. ============================================================================

=============
Code coverage
=============

1 Measurement
=============

Line and branch coverage of the RTL is measured with Verilator 5.052 and
counted with lcov 2.0, because the simulator of record counts neither.
``make coverage`` builds each testbench once for every combination of file
list, top, build and parameter override that ``dv/*/tests.list`` uses, with
the following options::

    verilator --binary --timing --assert --coverage-line --coverage-user
              -Wno-fatal --timescale 1ns/1ps --x-initial unique
              -MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0'

The C++ of the models is compiled unoptimized. The top-level model is about
50 MB of C++ in two units, and optimizing the first of them alone took
longer than the whole unoptimized build.

Every test then runs on its build with its own seed (``+verilator+seed+N``)
and plusargs, and passes by the same rule as in ``make test``: exit status 0,
``TEST PASSED`` in the log and no failure message. A test listed in
``doc/known_issues.rst`` section 1 that fails is reported as known, as in
``make test``, and does not fail the run. The data of every failing test is
deleted, so only passing tests count. A test marked
``random-init=MODULE`` runs with ``+verilator+rand+reset+2``. Note that this
draws a random start value for every variable without an initializer in the
whole model, testbench included, where the simulator of record randomizes the
named module only.

The data of the passing tests of each model are merged and exported as an
lcov tracefile by ``verilator_coverage --write-info``, and lcov merges the
tracefiles of all models into one (``lcov --add-tracefile``). lcov then
keeps the files under ``rtl/`` (``lcov --extract``), removes the
simulation-only code and prints the summary of the whole RTL and of each unit
(``lcov --summary --include 'rtl/UNIT/*'``). The figures are lcov's own, and
the script only compares them with the target. The records of the export are
listed in the table below.

.. list-table:: Records of the Verilator export
   :header-rows: 1
   :widths: 15 85

   * - Record
     - Written for
   * - Line (``DA``)
     - Every source line that a point holds, statement blocks and the arms
       of ``if`` and ``?:`` included, with the highest count of those points
   * - Branch (``BRDA``)
     - Every point on a source line that holds two or more points, once for
       each module parameterization in which it occurs within a testbench

A line is therefore covered when any point that holds it was hit. Instances
of the same parameterization within one testbench share their points. lcov
adds up the records of the same line and branch from different testbenches,
so a branch of a unit counts once whether its own testbench or the top-level
testbench took it. Branch records of different parameterizations within one
testbench are not folded, and a statement block counts as a branch wherever
its line holds another point. A single export of all data by
``verilator_coverage`` would keep one branch record for each testbench, and
a branch taken in one testbench would count as missed in every other.
Continuous assignments carry no point, so a wrapper made of assignments and
instances (``sl_buffer``, ``sl_tsn_switch``) shows few lines. The cover
properties of the RTL (``--coverage-user``) sit on the ``SL_COVER`` lines,
which are removed, so they are not part of the figures.

2 Target and exclusions
=======================

Every unit and the RTL as a whole must reach 90 % of its lines and 90 % of
its branches, and ``make coverage`` fails when any of them is below. A unit
that no passing test reached has no figures and counts as below. The only
exclusion is code that synthesis never sees: the lines under
```ifndef SYNTHESIS`` and the lines that call the ``SL_ASSERT`` and
``SL_COVER`` macros. They are removed by lcov's region filter, whose start
and stop markers are set to ```ifndef SYNTHESIS`` and to the next ```else``
or ```endif``, and whose line marker is set to the macro names, because the
RTL must carry no comments for a particular tool. lcov applies the filter to
the languages it knows only, so ``.sv`` and ``.svh`` are declared as C for
it. The ```else`` and ```endif`` of other conditionals (``SL_RAM_MACROS``)
end no region and are reported by lcov as mismatches. Those are accepted,
and any other mismatch fails the run. The number of points removed is
written to ``summary.txt``. The rule assumes that no conditional is nested
inside an ```ifndef SYNTHESIS`` block, which holds for the RTL today.

3 Results
=========

The figures below come from ``make coverage BUILD=large JOBS=3`` over the
whole list of the large build, 256 tests on 23 models, on the sources of
the main branch at the point where this measurement branched from it. 246
tests passed, four known failures were left out and six tests failed under
Verilator (listed below), so their data are not counted. lcov removed 181
regions and 337 points of simulation-only code. The small build (162 tests)
was not run, because the large build alone took 57 minutes of wall time on
a shared machine with three jobs, after 24 minutes of building.

.. list-table:: Coverage per unit, whole list of the large build
   :header-rows: 1
   :widths: 20 18 12 18 12 20

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
     - Target
   * - buffer
     - 716 of 716
     - 100.0
     - 343 of 346
     - 99.1
     - met
   * - classifier
     - 479 of 485
     - 98.8
     - 225 of 231
     - 97.4
     - met
   * - common
     - 94 of 120
     - 78.3
     - 532 of 897
     - 59.3
     - below
   * - egress_sched
     - 556 of 565
     - 98.4
     - 212 of 216
     - 98.1
     - met
   * - estop
     - 347 of 347
     - 100.0
     - 191 of 191
     - 100.0
     - met
   * - port
     - 98 of 98
     - 100.0
     - 40 of 40
     - 100.0
     - met
   * - queue_mgr
     - 497 of 497
     - 100.0
     - 251 of 251
     - 100.0
     - met
   * - regs
     - 248 of 252
     - 98.4
     - 91 of 93
     - 97.8
     - met
   * - rx_mac
     - 832 of 844
     - 98.6
     - 298 of 306
     - 97.4
     - met
   * - seq
     - 243 of 243
     - 100.0
     - 107 of 107
     - 100.0
     - met
   * - time
     - 469 of 475
     - 98.7
     - 148 of 151
     - 98.0
     - met
   * - top
     - 14 of 14
     - 100.0
     - 2 of 2
     - 100.0
     - met
   * - tx_mac
     - 385 of 386
     - 99.7
     - 150 of 150
     - 100.0
     - met
   * - watchdog
     - 1068 of 1083
     - 98.6
     - 474 of 498
     - 95.2
     - met
   * - All
     - 6046 of 6125
     - 98.7
     - 3064 of 3479
     - 88.1
     - below in branches

Every unit but common meets the target, and so do the lines of the whole
RTL. The branches of the whole RTL miss it because of the common unit alone,
whose RAM macro wrappers hold 365 of its 365 missed branch records (see
section 4). Without the common unit the other units hold 2532 of 2582
branch records (98.1 %).

The tests that failed under Verilator pass in ``make test`` and are listed
in the table below. They fail the run, so the target reports an error.

.. list-table:: Tests that fail under Verilator only
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Failure
   * - ``top_random_init_large_s7``, ``regs_top_random_init_large_s3``,
       ``sched_all_random_state``
     - The ``unique case`` on the one-hot state of ``sl_gate_start``
       (line 106) finds several states at 0 ns. Verilator draws every
       state at random before reset, and the check is not held off during
       reset.
   * - ``regs_top_large_s1``
     - The testbench prints ``TEST PASSED`` and then ``TEST FAILED: 0
       checks failed`` at its end.
   * - ``rx_mac_p5_s1``
     - Check P5 reports frame 57 ending with 5 where 3 is expected.
   * - ``wd_rx_delay_large``
     - The final check of the testbench fails with 0 errors counted.

Of the known failures, ``top_wd_time_step_large_s2108`` passed under
Verilator, and its data are counted.

The cover points of the test plan (section 3) are counted by the top-level
tests. The passing top-level tests of the large build hit 36 of the 37
bins together. The bin not hit is the overflow table of the key place, as
the test plan expects.

4 Uncovered code
================

The common unit is below target in lines and branches. Its misses are the
function ``best_shape`` that picks the tiling of the RAM macro wrappers
(``sl_ram_macro_1rw`` and ``sl_ram_macro_1r1w``), which Verilator evaluates
while it elaborates and never at run time. It holds 26 of the 26 missed
lines and all 365 missed branch records of the unit, one set for each
parameterization of the wrappers. The wrappers themselves are reached by
the two tests on the macro file lists only. The function cannot be reached
at run time by design, so it may be excluded with that reason by adding
``best_shape`` up to ``endfunction`` to the region filter of section 2. That
exclusion has not been made, and the figures of section 3 count the lines.

Verilator 5.052 never counts the taken arm of an ``if`` whose body is a
``return`` in a function, as a small test case showed. Six branch points
are lost this way, in ``step`` of ``sl_cls_arb``, ``first_way`` and
``first_ovf`` of ``sl_cls_install`` and ``clamp_frame_len`` of ``sl_regs``.
They are counted as missed, and this measurement cannot tell whether the
tests take them.

The remaining uncovered code is listed per unit in the table below.

.. list-table:: Uncovered code per unit
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Uncovered
   * - buffer
     - The release and decrement outputs of ``sl_buf_reader`` are never
       found still occupied, so the reader is never held by them.
   * - classifier
     - The install wait ending in a state other than probe or write
       (``sl_cls_install``), a key status that is not ready in the first
       cycle (``sl_cls_regs``), and the default state arm.
   * - egress_sched
     - The default arm of the decoded register write, which a decoded
       offset cannot reach.
   * - queue_mgr
     - The recovery drop reason, whose condition is tied low because
       recovery is not built.
   * - regs
     - The default state arm.
   * - rx_mac
     - Saturation of the length count at its maximum (``sl_rx_crc``,
       ``sl_rx_pack``), a one-beat frame on the express skip path, and the
       default arms of the decoder and the express state machine.
   * - tx_mac
     - A bad word on the last word of a frame that needs no extra word, and
       a leftover express cell while a frame is running (``sl_tx_src``).

The table was written from an earlier run of the unit tests. The few
lines and branch records missed in egress_sched, time and watchdog at the
top level (for example 12 branch records of ``sl_wd_fifo``) have not yet
been examined line by line. Default arms of complete state machines cannot
be reached and are expected to stay uncovered. The annotated sources that genhtml writes to
``build/coverage/html`` show every line and branch record with its count.

5 Not measured
==============

Toggle, expression and state machine coverage are not measured, and neither
are the covergroups of the top-level testbench, whose coverage Verilator
reports as zero.

Coverage does not run in CI. It misses the target in the branches of the
whole RTL and of the common unit, six tests fail under Verilator, and the
small build has not been measured. It would also not fit in CI as it
stands. The 256 tests of the large build used 99 minutes of processor time
after the models were built, about 12 minutes on eight cores at best, and
each top-level model took about 14 minutes to build on a loaded machine.
With the small build and the 17 minutes of today's CI, the estimate is past
the half hour that CI may take. To join CI, the tiling function must be excluded
or reached, the six tests must pass under Verilator, the small build must
be measured, and the run must be cut to fit, for example by the top-level
tests of one build.

6 Running
=========

``make coverage`` runs the whole list with ``nproc`` jobs. ``COVER_TESTS``
takes names or patterns as ``TESTS`` does for ``make test``, ``BUILD=large``
or ``BUILD=small`` keeps one build, and ``JOBS`` sets the number of parallel
builds and tests. Each build and test is stopped after ``COVER_TIMEOUT``
seconds (1800), and ``COVER_TARGET`` holds the target (90). The target
installs the Debian package lcov when ``lcov`` or ``genhtml`` is missing.
Verilator rebuilds a model only when its options or sources have changed.
The target fails when a tool is missing, a model does not build, a test
that is not a known failure fails, runs out of time or writes no data, lcov prints no line or branch
summary, or any unit is below target or has no data. The reports are listed
in the table below.

.. list-table:: Reports in ``build/coverage``
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``summary.txt``
     - lcov's summary of the RTL, the number of points removed, and the
       figures of each unit against the target
   * - ``html/``
     - Every RTL source annotated by genhtml
   * - ``rtl.info``
     - Tracefile of the RTL after the exclusions
   * - ``all.info``
     - Data of all passing tests, merged by lcov
   * - ``data/``
     - Data of each passing test, and the tracefile of each model
   * - ``logs/``
     - Build and run log of each model and test

Building the 23 models of the large build took about 24 minutes with three
jobs on a loaded machine, the two top-level models about 14 minutes each.
