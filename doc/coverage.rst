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

Every test then runs on its build with its own seed (``+verilator+seed+N``)
and plusargs, and passes by the same rule as in ``make test``: exit status 0,
``TEST PASSED`` in the log and no failure message. A test marked
``random-init=MODULE`` runs with ``+verilator+rand+reset+2``. Note that this
draws a random start value for every variable without an initializer in the
whole model, testbench included, where the simulator of record randomizes the
named module only.

The data of the passing tests are merged and exported as an lcov tracefile
by ``verilator_coverage --write merged.dat --write-info all.info``. lcov then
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
       each module parameterization and testbench in which it occurs

A line is therefore covered when any point that holds it was hit. Instances
of the same parameterization within one testbench share their points, but
branch records are not folded across parameterizations or testbenches, and
a statement block counts as a branch wherever its line holds another point.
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

The figures below come from ``make coverage BUILD=large COVER_TESTS='buf_*
cls_*'``, 40 tests of the buffer and classifier, all of which passed under
Verilator. lcov removed 101 points of simulation-only code (37 lines and 64
branch records). The run fails on the common unit, of which these tests
reach only the few primitives that the buffer and classifier use.

.. list-table:: Coverage per unit, buffer and classifier tests, large build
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
     - 495 of 498
     - 99.4
     - met
   * - classifier
     - 472 of 478
     - 98.7
     - 219 of 225
     - 97.3
     - met
   * - common
     - 14 of 40
     - 35.0
     - 100 of 160
     - 62.5
     - below
   * - All
     - 1202 of 1234
     - 97.4
     - 814 of 883
     - 92.2
     - met

The earlier script, which folded every point by its place in the source,
counted the same 40 tests as follows.

.. list-table:: Earlier count of the same tests
   :header-rows: 1
   :widths: 20 18 12 18 12 20

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
     - Target
   * - buffer
     - 317 of 317
     - 100.0
     - 227 of 230
     - 98.7
     - met
   * - classifier
     - 277 of 279
     - 99.3
     - 150 of 156
     - 96.2
     - met
   * - common
     - 4 of 24
     - 16.7
     - 10 of 14
     - 71.4
     - below
   * - All
     - 598 of 620
     - 96.5
     - 387 of 400
     - 96.8
     - met

lcov counts more of both, because a line is counted when any point holds it,
the statements of ``if`` arms included, where the earlier script took lines
from statement blocks only, and because every parameterization and testbench
adds its own branch records. The common unit shows this most, as its RAM
wrappers are built in several widths.

``make coverage`` over the whole list of 182 tests in both builds fails at
present. 36 tests fail under Verilator on the assertion ``a_cfg_hold`` of
``sl_regs`` (``rtl/regs/sl_regs.sv``, line 694): all 32 top-level tests and
the four tests of the register block. The units regs, port, top, estop, time
and watchdog are reached by those tests only, so they have no data. The 146
passing tests give the figures in the table below.

.. list-table:: Coverage per unit, passing tests of the whole list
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
     - 495 of 498
     - 99.4
     - met
   * - classifier
     - 473 of 478
     - 99.0
     - 219 of 225
     - 97.3
     - met
   * - common
     - 85 of 111
     - 76.6
     - 385 of 445
     - 86.5
     - below
   * - egress_sched
     - 70 of 71
     - 98.6
     - 33 of 33
     - 100.0
     - met
   * - queue_mgr
     - 451 of 451
     - 100.0
     - 216 of 217
     - 99.5
     - met
   * - rx_mac
     - 521 of 526
     - 99.0
     - 196 of 199
     - 98.5
     - met
   * - tx_mac
     - 273 of 278
     - 98.2
     - 94 of 96
     - 97.9
     - met
   * - All
     - 2589 of 2631
     - 98.4
     - 1638 of 1713
     - 95.6
     - met

4 Uncovered code
================

The common unit is below target in lines. Its misses are the function that
picks the tiling of the RAM macro wrappers (``sl_ram_macro_1rw`` and
``sl_ram_macro_1r1w``), which Verilator evaluates while it elaborates and
never at run time. The wrappers themselves are reached by the two tests on
the macro file lists only. The lines stay counted, because the requirements
allow no exclusion but simulation-only code.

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

Default arms of complete state machines cannot be reached and are expected
to stay uncovered. The annotated sources that genhtml writes to
``build/coverage/html`` show every line and branch record with its count.

5 Not measured
==============

Toggle, expression and state machine coverage are not measured, and neither
are the covergroups of the top-level testbench, whose coverage Verilator
reports as zero. Coverage does not run in CI yet. It joins CI once every
unit of the block runs at the top level.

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
fails, runs out of time or writes no data, lcov prints no line or branch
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
   * - ``merged.dat``, ``all.info``
     - Merged data of all passing tests, and its lcov export
   * - ``logs/``
     - Build and run log of each model and test

With the models already built, the 40 buffer and classifier tests of the
large build take about 10 seconds from start to summary.
