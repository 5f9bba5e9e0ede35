.. =============================================================================
.. known_issues.rst: open issues and expected test failures
.. =============================================================================

============
Known issues
============

1. Expected test failures
=========================

A test that is expected to fail is listed as a bullet of the following form,
which the test runner reads::

    * Test ``name``: reason

The runner reports such a failure as KNOWN and does not count it as failed.
A listed test that passes is reported as XPASS.

2. Features not built
=====================

The features below are specified in the interface specification and are not
built in this release. Their outputs are held inactive and their register
regions answer SLVERR.

* Gate control lists, hold and the latency-compensation check of the egress
  scheduler (every gate is open and no port holds).
* Per-port time replicas and SFD timestamps (stamps are taken from a zero
  time and marked unlocked).
* The arrival watchdog, its event port, event log, alarm and
  ``wd_missing_o`` (held low).
* The emergency-stop path (emergency-stop frames are discarded and counted
  in ``ESTOP_RECEIVED``).
* Frame preemption, fragment reassembly and the mCRC (received fragments are
  dropped under reason 1, and preemptable queues are sent as whole frames).
* Sequence generation and recovery (a tag inserted on transmit carries the
  received sequence number, or zero).
* Per-stream counters (reasons 4 and 5, recovery counts).

3. Limits and open issues
=========================

* A port reset discards the cells held in its transmit crossings, at most
  eight cells per class. Those frames were already counted in
  ``TX_FRAMES``.
* A frame that finds the receive cell crossing without a free slot at its
  first word is not taken and is not counted. This can only happen while
  the core does not drain the crossing.
* Timing has been checked by synthesis only, at the slow corner with ideal
  clocks and wire loads estimated by fan-out. The core clock is met with
  159 ps to spare in the whole switch. Placement and routing
  (``make pnr``), hold timing, the fast corner and the equivalence check
  have not been run.
* The RAM macro models have timing at one corner only, which synthesis also
  uses at the slow corner. Some arrays fill their macros poorly (the
  reference counts use 3 of 64 bits of each register-file word).
* Coverage, formal proofs and the remaining mutants join CI once every unit
  of the block runs at the top level. ``make coverage`` runs outside CI. The
  shared primitives reach 72.6 percent of lines, because the shape function
  of the RAM macro wrappers runs only during elaboration, and six branch
  points that return from a function are never counted by the coverage
  tool.
* Agreement of watchdog verdicts at 0.8 ns resolution is read as a
  difference below 0.8 ns between stamp and model, because no crossing
  between asynchronous clocks can give identical values. Verdicts within the
  locked error of a window edge are checked against the logged stamp.

