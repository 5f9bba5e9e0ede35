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
that no passing test reached has no figures and counts as below. Two kinds
of code are excluded: code that builds no hardware, and code that synthesis
never sees.

The package ``sl_ram_shape_pkg`` holds the outlines of the RAM macros and the
constant functions that choose the tiling of the macro wrappers
(``sl_ram_macro_1rw`` and ``sl_ram_macro_1r1w``). The functions run only
while the design is elaborated, and no test can reach them, so the file is
left out by name (``ELABORATION_ONLY`` in ``scripts/coverage.py``). Verilator
5.052 writes no points for the file, and lcov refuses a pattern that matches
no file, so the exclusion is passed only when the file holds points. The
summary names the files left out.

Code that synthesis never sees consists of the lines under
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

No figures have been recorded since the tiling functions were left out.
``make coverage BUILD=large JOBS=3 COVER_TESTS='sched_* common_* buf_*
regs_top_* wd_rx_delay_large'``, the tests of the units and testbenches
changed for this measurement (54 tests on 11 models, with every fix of
section 3.1), passed all 54 tests. lcov then refused to merge the models,
because line 235 of ``sl_cdc_fifo.sv`` is hit in one model's data with
none of its branches evaluated (an ``inconsistent`` error), so the run
wrote no figures. The cause has not been examined.

The whole list of the large build (268 tests on 23 models) was started
with ``make coverage BUILD=large JOBS=3`` on the sources before the fixes
to the receive MAC, CRC and buffer testbenches. It built all 23 models in
about 35 minutes and was stopped after 87 minutes, with 71 tests run, to
report in time. Of those, 69 passed, ``buf_idle_hold_large_s52`` failed
(fixed since, see section 3.1) and ``top_wd_time_step_large_s2108`` failed
(section 3.2). Its figures were not written, because the script reports
only at the end, so the figures of the whole RTL are still those of the
previous measurement (98.7 % of lines and 88.1 % of branches, with the
tiling function counted, from ``make coverage BUILD=large``). In that
measurement every unit but common met the target. The small build (171
tests) was not run.

3.1 Failures under Verilator
----------------------------

The previous measurement had six tests that passed in ``make test`` and
failed under Verilator, and a test added since then failed in the same way.
Their causes and fixes are listed in the table below. Every fixed test
passes in ``make test``. Under Verilator, ``sched_all_random_state``,
``top_random_init_large_s7``, ``wd_rx_delay_large`` and
``buf_idle_hold_large_s52`` have passed since their fixes. The fix of the
receive MAC testbench was checked under Verilator on a small case only.

.. list-table:: Failures under Verilator and their fixes
   :header-rows: 1
   :widths: 26 40 34

   * - Test
     - Cause
     - Fix
   * - ``top_random_init_large_s7``, ``regs_top_random_init_large_s3``,
       ``sched_all_random_state``
     - The ``unique case`` on the one-hot state of ``sl_gate_start`` found
       several state bits set at 0 ns, before the asynchronous reset was
       applied. Verilator stops on the violation, and the simulator of
       record printed it as a warning.
     - The next state of ``sl_gate_start`` is built from one-hot terms with
       no ``unique case``. The state is reset as before, and
       ``a_state_onehot`` still checks it after reset.
   * - ``regs_top_large_s1``, ``wd_rx_delay_large``
     - Verilator runs the rest of the time step after ``$finish``, so the
       testbench went on to print ``TEST FAILED`` and call ``$fatal`` after
       ``TEST PASSED``.
     - The failure branch is taken only when a check failed.
   * - ``rx_mac_p5_s1``
     - Verilator evaluates the index of a compound assignment to a queue
       element twice. The trailer fault copied a neighbouring byte with one
       bit flipped, and when that matched the byte already there, the
       fragment kept its good check and the frame ended as a fragment error.
       With the seed of the list the test passed in the measured state,
       because the testbench draws differently since the previous
       measurement, but seeds 2 to 40 failed in 10 cases.
     - The index is drawn into a variable first, in the receive MAC
       testbench and in the same pattern of the CRC testbench.
   * - ``buf_idle_hold_large_s52``
     - The test requires held completions with unknown head flags, and
       Verilator has no unknown values.
     - The count is required only when a never driven signal reads as
       unknown. Otherwise the log says that it was not required.

3.2 Open failure under Verilator
--------------------------------

``top_wd_time_step_large_s2108`` passes in ``make test`` and failed under
Verilator in the stopped run of the whole list. After a time step of
+5000 ns at 57.8 us, three frames of stream 167 whose delimiters came at
59.0 us to 59.3 us (frames 19, 68 and 165 of ports 1, 3 and 7) are expected
by the model to get a verdict event, and none came. ``WD_NO_VERDICT`` of
stream 167 then read 10 where 0 to 9 was expected. The watchdog and time
units and their testbench are outside this measurement, and the cause has
not been found.

3.3 Cover points
----------------

The cover points of the test plan (section 3) are counted by the top-level
tests. The 27 top-level tests that passed in the stopped run of the whole
list hit 36 of the 37 bins together. The bin not hit is the overflow table
of the key place, as the test plan expects.

4 Uncovered code
================

The tiling functions of the RAM macro wrappers, which held all the misses of
the common unit in the previous measurement, now sit in
``sl_ram_shape_pkg`` and are left out (section 2). The wrappers themselves
are reached by the two tests on the macro file lists only.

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

Coverage does not run in CI, because of its run time. The whole list of
the large build took 99 minutes of processor time for its tests in the
previous measurement, after about 24 minutes of building, and each
top-level model took about 14 minutes to build on a loaded machine. With
the small build and the 17 minutes of today's CI, the estimate is past the
half hour that CI may take. To join CI, the run must be cut to fit, for
example to the top-level tests of one build, and the whole list of both
builds must first be measured with every test passing under Verilator.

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
