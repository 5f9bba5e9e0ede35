.. ============================================================================
.. coverage.rst: line and branch coverage of the RTL
.. ============================================================================

=============
Code coverage
=============

1 Measurement
=============

Line and branch coverage of the RTL is measured with Verilator 5.052, because
the simulator of record counts neither. ``make coverage`` builds each
testbench once for every combination of file list, top, build and parameter
override that ``dv/*/tests.list`` uses, with the following options::

    verilator --binary --timing --assert --coverage-line --coverage-user
              -Wno-fatal --timescale 1ns/1ps --x-initial unique

Every test then runs on its build with its own seed (``+verilator+seed+N``)
and plusargs, and passes by the same rule as in ``make test``: exit status 0,
``TEST PASSED`` in the log and no failure message. A test marked
``random-init=MODULE`` runs with ``+verilator+rand+reset+2``. Note that this
draws a random start value for every variable without an initializer in the
whole model, testbench included, where the simulator of record randomizes the
named module only. The data of the passing tests are merged with
``verilator_coverage``, and only files under ``rtl/`` are counted.

Verilator 5.052 places both kinds of point with ``--coverage-line`` and has
no separate option for branches. The kinds are listed in the table below.

.. list-table:: Coverage points
   :header-rows: 1
   :widths: 15 85

   * - Kind
     - Placed on
   * - Line
     - Each block of statements (process body, ``begin``-``end``, case item,
       ``else if`` arm), together with the source lines that the block holds
   * - Branch
     - Each arm of an ``if`` (taken and not taken) and of a conditional
       operator (``?:``)

A source line is covered when a line point that holds it was hit in any
instance by any test. A branch point is counted once per place in the
source, with its hits summed over instances and builds. Continuous
assignments carry no point, so a wrapper made of assignments and instances
(``sl_buffer``, ``sl_tsn_switch``) shows few lines. Cover properties
(``--coverage-user``) are listed in the report but are not part of the
figures.

2 Target and exclusions
=======================

Every unit must reach 90 % of its lines and 90 % of its branches, and every
exclusion is listed with its reason. The only exclusion is code that
synthesis never sees: the lines under ```ifndef SYNTHESIS`` and the lines
that call the ``SL_ASSERT`` and ``SL_COVER`` macros. Verilator places points
in the statements of the simulation-only checkers, which are excluded as
counted in the table below.

.. list-table:: Excluded points
   :header-rows: 1
   :widths: 45 15 15 25

   * - File
     - Lines
     - Branches
     - Code
   * - ``rtl/buffer/sl_buf_free_list.sv``
     - 4
     - 6
     - checker state
   * - ``rtl/buffer/sl_buf_walker.sv``
     - 4
     - 0
     - checker state
   * - ``rtl/buffer/sl_buf_writer.sv``
     - 6
     - 10
     - checker state
   * - ``rtl/common/sl_ram_1r1w.sv``
     - 0
     - 2
     - X on read during write
   * - ``rtl/egress_sched/sl_egress_sched.sv``
     - 10
     - 8
     - checker state
   * - ``rtl/tx_mac/sl_tx_mac.sv``
     - 21
     - 16
     - XGMII line monitor
   * - ``rtl/tx_mac/sl_tx_src.sv``
     - 1
     - 2
     - checker state

3 Results
=========

The figures below come from all 182 tests of ``dv/*/tests.list`` in both
builds, all of which passed under Verilator.

.. list-table:: Coverage per unit
   :header-rows: 1
   :widths: 20 18 12 18 12 20

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
     - Target
   * - buffer
     - 314 of 314
     - 100.0
     - 227 of 230
     - 98.7
     - met
   * - classifier
     - 278 of 279
     - 99.6
     - 150 of 156
     - 96.2
     - met
   * - common
     - 53 of 73
     - 72.6
     - 46 of 50
     - 92.0
     - lines below
   * - egress_sched
     - 41 of 42
     - 97.6
     - 20 of 20
     - 100.0
     - met
   * - port
     - 8 of 8
     - 100.0
     - 4 of 4
     - 100.0
     - met
   * - queue_mgr
     - 209 of 210
     - 99.5
     - 152 of 152
     - 100.0
     - met
   * - regs
     - 97 of 99
     - 98.0
     - 66 of 68
     - 97.1
     - met
   * - rx_mac
     - 279 of 281
     - 99.3
     - 149 of 152
     - 98.0
     - met
   * - top
     - 12 of 12
     - 100.0
     - 6 of 6
     - 100.0
     - met
   * - tx_mac
     - 129 of 133
     - 97.0
     - 63 of 64
     - 98.4
     - met
   * - All
     - 1420 of 1451
     - 97.9
     - 883 of 902
     - 97.9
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
to stay uncovered. The annotated sources in ``build/coverage/annotated`` mark
every missed point with ``%000000``.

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
builds and tests. A model is rebuilt only when its options or sources have
changed, and the reports are refused when a source was saved after its model
was built, because its annotation would no longer match. The target fails when a model does not build, a test fails or
writes no data, or a report is missing. The reports are listed in the table
below.

.. list-table:: Reports in ``build/coverage``
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``summary.txt``
     - Tests with their results, exclusions, figures per unit and per file,
       and the uncovered points of each file
   * - ``annotated/``
     - Every RTL source with the hits of each of its points
   * - ``merged.dat``
     - Merged data of all passing tests
   * - ``logs/``
     - Build and run log of each model and test

A run from scratch takes about 25 minutes with four jobs on a loaded
machine, nearly all of it spent building the 28 models (3 to 9 minutes for
each top-level model). The 182 tests take about 7 minutes of run time
together.
