.. ============================================================================
.. formal.rst: formal proofs of FIFOs, the free list and the arbitration
.. ============================================================================

=============
Formal proofs
=============

1 Method
========

The proofs cover the properties that simulation misses most easily: words
kept in order without loss or duplication, cells owned by one user at a
time, and progress within a bound. Each property set is one file
``formal/*.sby``, run by SymbiYosys on a small harness module
(``formal/fv_*.sv``) that instantiates the block unchanged, drives its inputs
freely and constrains them only by the assumptions listed in section 3. The
properties themselves sit in checker modules under ``dv/``, which the
harnesses instantiate and the unit testbenches bind to the same blocks, so
the simulator runs each property as a concurrent assertion (section 4).

A proof by induction or by PDR holds for every reachable state. A bounded
check holds for every input sequence up to its depth, counted in clock
cycles, or in steps of the global clock for the two-clock FIFO. Each bounded
set also carries a cover task that must reach the checked event within the
depth, so that the bound is known to include it. ``make formal`` fails when
any task of a set fails, errs, ends undecided or runs past its time limit
(``FORMAL_TIMEOUT``, 600 s).

2 Properties
============

The table lists the property sets with their mode and result. All sets pass
in about three minutes on one core.

.. list-table:: Property sets
   :header-rows: 1
   :widths: 14 20 34 16 16

   * - Set
     - Target, size
     - Property
     - Mode, depth
     - Result
   * - ``res_fifo``
     - ``sl_cls_res_fifo``, depth 4, small build
     - A tracked word pushed at count n is the head at pop count n, and pops
       never pass pushes nor trail them by more than the depth
     - k-induction, depth 4
     - proved
   * - ``cdc_fifo``
     - ``sl_cdc_fifo``, depth 4, 2-bit words, two free clocks
     - The same tracked-word and level properties across the crossing
     - bounded, 33 global steps; cover reached at step 21
     - passed to the bound
   * - ``free_list``
     - ``sl_buf_free_list``, 8 cells
     - A cell is handed out only while nobody holds it, and the free count
       equals the cells not held
     - bounded, 14 cycles; cover of a returned cell handed out again
       reached at cycle 9
     - passed to the bound
   * - ``cls_arb``
     - ``sl_cls_arb``, 4 ports, small build
     - An offered header is taken after at most NumPorts - 2 cycles of
       waiting (2 cycles)
     - PDR, unbounded
     - proved, and 1 cycle fails
   * - ``cls_arb_large``
     - ``sl_cls_arb``, 8 ports, large build
     - The same bound (6 cycles)
     - PDR, unbounded
     - proved, and 5 cycles fails

The tracked-word sets leave the tracked count free and hold it constant, so
one proof covers every count. Because the n-th pop must return the n-th
push, a lost, repeated or reordered word is caught whatever the data.

The free list proof runs on a copy of ``sl_pkg`` that ``make formal`` cuts
down to 8 cells in 2 banks. The checker tracks every cell with one flag
each, so the property covers all cells at once. PDR gave no result within
ten minutes on the two-clock FIFO or within seven on the free list, which is
why both are bounded.

3 Assumptions
=============

Every harness starts its block in reset and releases it once, at a free
cycle. The further assumptions of each set are listed below.

.. list-table:: Harness assumptions
   :header-rows: 1
   :widths: 18 82

   * - Set
     - Assumptions
   * - ``res_fifo``
     - No push while full and no pop while empty.
   * - ``cdc_fifo``
     - Each side leaves reset once at a free edge of its own clock and is not
       reset again. The clocks, valid, ready and data are free.
   * - ``free_list``
     - A take only while a cell is offered, returns only of held cells, and
       two lanes never return the same cell in one cycle.
   * - ``cls_arb``, ``cls_arb_large``
     - Every port up, no lane stolen, every result released in the cycle
       after its grant, and an offered header held until it is taken.

The result FIFO harness also asserts how its pointers and count follow the
checker's counts, which the induction needs. These helper assertions are
proved with the rest.

4 Simulation
============

The same properties run as concurrent assertions in the unit testbenches,
where the checker modules are bound to every instance of their block. The
table lists them.

.. list-table:: Concurrent assertions
   :header-rows: 1
   :widths: 24 28 48

   * - Checker
     - Bound to, testbench
     - Assertions
   * - ``dv/common/tb_fifo_track.sv``
     - ``sl_cdc_fifo`` in ``tb_cdc_fifo``, ``sl_cls_res_fifo`` in
       ``tb_classifier``
     - ``TrackedInOrder``, ``LevelInRange``
   * - ``dv/buffer/tb_free_list_own.sv``
     - ``sl_buf_free_list`` in ``tb_buf_free_list``
     - ``AllocNotHeld``, ``FreeCountMatch``
   * - ``dv/classifier/tb_cls_arb_wait.sv``
     - ``sl_cls_arb`` in ``tb_classifier``
     - ``WaitBound``

In simulation the tracked word re-arms on the next push after each check,
and the counts restart whenever a side of the crossing is not connected, so
resets in the middle of a test are allowed. The testbench environments are
not those of the proofs. The arbitration bound is therefore checked only in
cycles in which both lanes are open and the port has no result pending on
either lane, the conditions that the proof's environment keeps. All tests
of the three testbenches pass with the checkers bound.
