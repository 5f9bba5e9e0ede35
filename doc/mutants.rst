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
the tests named in their rows and joined CI, and six survived the tests
first tried.

Four of the six were killed later and joined CI. M46 keeps a sequence
stream's recovery state known when a ``SEQ_CTRL`` write to that stream is one
stage ahead of its frame, and ``seq_ctrl_meet_large``, which places the write
in every slot among the frames, catches it. M51 marks the word that carries
the close of an abandoned preemptable frame as express when that word goes
to no cell. The receive packer ignores the class of such a word, so the
fault does not reach the MAC's outputs. The receive MAC testbench therefore
checks at the join's output that every close is of the preemptable class,
and ``rx_mac_drop_close_s1`` sends continuations with a wrong fragment
count, each of which closes the open frame on a word of its own. M32 drops
the borrow of the watchdog's lower time limit, and the step test across
2^32 ns (``wd_steps_carry_large``) catches it. M34 moves the watchdog's
close delay later, and ``wd_late_load_large``, which checks closes loaded
after their close, catches it.

M39 was shown equivalent to the design by a formal check and waived. It
left the table when the sum it changed was rebuilt as a carry-select adder
to meet the core clock. M20 stays the one waiver, with its reason.

M38 survives. It drops the sample-error term from the catch-up of a rate
change in the replica loop, which moves the replica by the error times the
rate step. The core changes the rate by at most 2^-6 ns per core cycle at one
strobe, which is 0.04 ns per port period, and the error term is at most half
a port period, so the fault moves a stamp by at most 0.02 ns until the phase
loop removes it. That stays inside the specification's locked error of
0.25 ns (``time_slew_large`` gives 0.190 ns worst with the mutant and
0.188 ns without), so no test with expected values from the specification
can catch it.

M50 was drawn on the line of M11, because the draw compared recorded line
numbers and M11's line had moved since the first draw. M11 keeps the line.
M50 was moved by hand to the line of the receive header stage that keeps the
route of an open preemptable frame for its continuation. The fault lets every
word overwrite that route, so a continuation resumes with the route of the
frame before it, and ``rx_mac_frag_s1`` kills it.

Rows M54 to M58 were not drawn. They were chosen by hand for the frame
counts that cross from the ports into the core, after the port testbench
was written, and are killed by the tests in their rows. M57 survived its
first run and was killed once the port testbench checked that no frame is
refused while none is received. M57 moved with its line when refused frames
and underruns came to share one event crossing (``sl_port_event_sync``), and
M56 left the table because the underrun's own gating was removed then.

Rows M59 and M60 were not drawn either. They were chosen by hand for the
count of frames that a port reset discards from the receive crossing, after
its port test was written, and are killed by the test in their rows.

2 Table
=======

The table lists each mutant with its line, its old and new text and the
test that catches it.

.. csv-table:: Mutants
   :file: ../dv/mutants/mutants.tsv
   :delim: tab
   :header-rows: 1
