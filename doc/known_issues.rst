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

The failures below come from the watchdog at the top level. Its own
testbench passes, so each needs a closer look at the watchdog or at the
top-level model.

* Test ``top_wd_missing_latency_large_s2107``: missing flags leave up to
  97.0 ns after the close against the 80 ns target. The close waits 64 ns
  for the header record count, which is pushed only at byte 22 of a frame,
  and then for the records counted to be judged (up to 124 ns in the
  watchdog's own testbench with eight records in flight at the close).
* Test ``top_wd_missing_latency_small_s2207``: the same missed target as the
  large build.
* Test ``top_wd_verdicts_large_s2106``: missing flags up to 88.5 ns after the
  close, and a flag that comes after 80 ns is then taken as a spurious flag.
* Test ``top_wd_verdicts_small_s2206``: the same late flags as the large
  build.
* Test ``top_wd_v2_large_s2112``: the flags after a short port reset are
  right but up to 88.5 ns after the close.
* Test ``top_wd_v2_small_s2212``: the same late flags as the large build.
* Test ``top_wd_time_step_large_s2108``: after a re-arming step of +5000 ns
  stream 232 is not armed at the first window whose close lies after the new
  time. A frame on time in that window 2 us after the step gets no verdict,
  the window is not flagged missing, and the next window is.
* Test ``top_resets_new_large_s2121``: around a core reset in mid-traffic a
  window is flagged about 1.5 us after its close, and later flags of the same
  stream come with no window closed.
* Test ``top_resets_new_small_s2221``: a flag with no window closed after the
  resets, and one more recovery pass than the model counts.
* Test ``regs_top_random_init_small_s4``: from a random start state the
  watchdog counts two more missing windows than the test's model expects.

2. Features not finished
========================

Every feature of the specification is built. The items below are not done
in this release.

* The watchdog missed the core clock by 42 ps alone at its last synthesis.
* The whole switch with every feature has not been synthesized, and
  ``doc/synthesis.rst`` holds the figures of each unit alone. Placement and
  routing (``make pnr``), hold timing, the fast corner and the equivalence
  check have not been run.
* Formal proofs and the remaining mutants do not run in CI yet.
* Line and branch coverage misses its 90 % target in branches. The best
  figure, from ``make coverage BUILD=large`` over the whole list of the
  large build, is 98.7 % of lines and 88.1 % of branches, and every unit
  but common meets the target. The common unit reaches 78.3 % of lines and
  59.3 % of branches, because the tiling function of the RAM macro wrappers
  runs at elaboration only. Six tests fail under Verilator and the small
  build was not measured, so coverage does not run in CI
  (``doc/coverage.rst``).
* Six mutants of the new units survive the tests tried for them and
  have not joined CI (``doc/mutants.rst``).
* No top-level test makes a transmit crossing run empty, so the underrun
  interrupt is checked only up to the port's event into the core, in the
  port testbench (``port_counts_s1``), and through its pulse in the transmit
  MAC's own testbench.

3. Limits and open issues
=========================

* Agreement of watchdog verdicts at 0.8 ns resolution is read as a
  difference below 0.8 ns between stamp and model, because no crossing
  between asynchronous clocks can give identical values. Verdicts within the
  locked error of a window edge are checked against the logged stamp.
* The watchdog loses one late missing event if a second one of the same
  stream arises before the first is served, which needs two failing
  outcomes within a few cycles. An assertion flags it and no test reaches it.
* A forward time step below ``REARM_THRESH`` retires the closes inside the
  jump at once, before records counted just ahead of the step are judged.
  After a small backward step, a window whose only on-time frames fall in
  the held interval is reported missing.
* The watchdog arms 256 streams after a step in about 20,000 core cycles,
  during which those streams give no verdicts.
* The locked error of a replica leaves little margin: 0.188 ns at worst
  under a 0.05 ns per cycle slew against 0.25 ns. During such a slew stamps
  can fall more than four epochs behind and then get no verdict.
* The emergency-stop latency on an idle egress leaves 4.3 ns of margin
  (95.7 ns against 100 ns). Most of the rest is the egress crossing.
* The emergency-stop path keeps each source's 256-byte buffer in flops, and
  its four read lanes each select from 289 words, about 130,000 cells in
  all. The gate engine takes about 55,600 cells in eight copies.
* A gate or hold change comes up to 12.5 ns late, and up to 25 ns more after
  an entry shorter than 40 ns.
* A frame still in a port's receive MAC or receive crossings when the port
  resets is lost without a count (section 6.4 of the specification). The
  core would need a count of the frames that entered the crossing, taken
  against the frames it has started, to count them under reason 1.
* At a port reset a frame whose Terminate left less than 10 ns before it may
  be counted as sent or as lost. In the port testbench (``port_counts_s1``,
  ``port_counts_s2`` and ``port_counts_small_s3``) the outcome changes
  between 3.0 and 4.5 ns before the reset, and the rest of the 10 ns is
  margin for the synchronizers.
* A reassembly has no timeout, so a frame abandoned by its transmitter keeps
  a crossing slot and its cells until the next start fragment or a reset. A
  continuation without its start has its bytes stored before it is dropped.
* The RAM macro models have timing at one corner only, which synthesis also
  uses at the slow corner.
* The shared primitives reach less line coverage than the units, because the
  shape function of the RAM macro wrappers runs only during elaboration.
