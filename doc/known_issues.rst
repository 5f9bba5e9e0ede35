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
* Test ``top_wd_time_step_large_s2108``: a frame whose delimiter comes just
  before a servo step is logged in the time base after the step, 6 ns from
  the model's stamp, and two frames get no verdict where the model expects
  one. Whether such a stamp is corrected is not yet specified exactly.
* Test ``top_wd_time_step_small_s2208``: the same stamp-base question as the
  large build.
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

* The delivery invariant has two gaps. A port reset discards the cells held
  in its transmit crossings, at most eight cells per class, and those frames
  were already counted in ``TX_FRAMES``. A frame that finds the receive cell
  crossing without a free slot at its first word (two slots for a
  preemptable start fragment) is not taken and is not counted.
* The descriptor length RAMs of the queue manager still use 12 of 64 bits of
  each register-file word. The reference counts now pack 16 counts a word.
* The core clock is missed before layout at the slow corner by the paths
  below, in the report of ``make synth`` (``doc/synthesis.rst`` section 4).
  The synthesis program's own layout estimate meets the clock in each of
  these designs. The port clocks are met everywhere.

  * Time core alone (``make synth-sl_time_core``): the upper part of the
    offset, ``dep_cy_q`` to ``off_q``, misses by 36.5 ps after two changes
    to that path. In the whole switch it misses by 151.5 ps, and the
    departure carry behind it (``ptp_q`` to ``dep_cy_q``) by 140.4 ps.
  * Watchdog alone (``make synth-sl_watchdog``): the service stream of stage
    4 to the count rows of the due set (``u_due.count_q``) misses by
    91.1 ps, the arming adders (``u_arm.open_q``, ``u_arm.age_q``) by
    49.9 ps and 42.1 ps, and the fit compare of the verdict lanes
    (``s3_fits_q``) by 38.0 ps. These paths are left to the next change of
    the watchdog's RTL.
  * Scheduler, in the whole switch only: the remainder of the gate start
    (``u_start.state_q`` to ``u_start.rem_q``) misses by 462.7 ps, where the
    state's select fans out to about 35 loads ahead of a 32-bit carry chain.
    The scheduler alone meets the clock with 57 ps.
  * Whole switch (``make synth-sl_tsn_switch``): worst slack -462.7 ps,
    with 4,389 failing endpoints, 4,338 of them in the watchdog.
* Placement and routing (``make pnr``), hold timing, the fast corner and the
  equivalence check of the netlists have not been run.
* Coverage, formal proofs and the remaining mutants do not run in CI yet.
  ``make coverage`` runs outside CI with the coverage tool's own summary.
* Five mutants of the new units survive the tests tried for them and
  have not joined CI (``doc/mutants.rst``).
* No top-level test makes a transmit crossing run empty, so the underrun
  interrupt is checked only through its pulse in the transmit MAC's own
  testbench.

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
* A reassembly has no timeout, so a frame abandoned by its transmitter keeps
  a crossing slot and its cells until the next start fragment or a reset. A
  continuation without its start has its bytes stored before it is dropped.
* The RAM macro models have timing at one corner only, which synthesis also
  uses at the slow corner.
* The shared primitives reach less line coverage than the units, because the
  shape function of the RAM macro wrappers runs only during elaboration.
