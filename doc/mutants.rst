.. ============================================================================
.. mutants.rst: one-line RTL faults and the tests that catch them
.. ============================================================================

=======
Mutants
=======

1 Method
========

Each mutant is a one-line fault in the RTL. The lines were drawn once with
``shuf`` across the units whose own tests pass, half of them from control
logic and half from data paths, and each line's fault is the first operator
of a fixed list that applies to it (``scripts/mutants.py``). The table was
committed before any mutant was run. A row leaves the table only if its
mutant does not build or its line is gone, and later draws only add rows.

``make mutants`` applies each mutant of a unit that has joined to a copy of
the source tree under ``build/mutants`` and runs the test that its row names.
The product never carries a mutant or a switch for one. A mutant is killed
when its test fails, including by the testbench's cycle watchdog. A build
error or a wall-clock time-out is not a kill.

The first draw took 30 lines across the units of the forwarding path. Three
of its rows left the table because their lines were removed: M17 (a flag of
the release walker that never changed a choice) and M03 and M24 (lines of the
receive packer whose stop handling moved to its own module). A later draw
added 22 rows for the time replicas, the watchdog, the emergency-stop path
and the sequence unit (four each) and for the new logic of the gate engine,
the receive MAC and the transmit MAC (two each). Of these, 16 were killed by
the tests named in their rows and joined CI. Five survived every test tried
so far (the tests are named in their rows) and have not joined CI until a
test that kills them is written. A sixth survivor, M39 (the carry into the
high half of the time copy), left the table when that sum was rebuilt as a
carry-select adder to meet the core clock. M20 stays waived with its reason.

2 Table
=======

The table lists each mutant with its line, its old and new text and the
test that catches it.

.. csv-table:: Mutants
   :file: ../dv/mutants/mutants.tsv
   :delim: tab
   :header-rows: 1
