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
A listed test that passes is reported as XPASS. The tests below are expected
to fail in this release.

* Test ``sched_cut_place_large``: after a run of gate-list entries shorter
  than 12.5 ns or of zero length, mostly right after a list change, gate and
  hold changes come later than the 37.5 ns of interface section 7.2. One
  case examined had a gate change 52 ns late and hold 60 ns late.
* Test ``sched_cut_place_small``: the lateness of ``sched_cut_place_large``.
  Cases examined had a gate change 43 ns late and hold 40 ns late.


2. Features not finished
========================

Every feature of the specification is built. The items below are not done
in this release.

* Placement and routing was run unit by unit (``make pnr-UNIT``) on the
  seven units without RAM macros: ``sl_regs``, ``sl_tx_mac``,
  ``sl_rx_mac``, ``sl_time_core``, ``sl_time_replica``, ``sl_port`` and
  ``sl_estop`` (``doc/layout.rst``). Each is fully routed with no design
  rule violation, meets setup and hold at the slow and fast corners and its
  crossing bounds, and its routed netlist was proved equal to its RTL
  (``make equiv-UNIT``). The units with RAM macros (classifier, scheduler,
  sequence unit, watchdog, buffer and queue manager) were not run, because
  their macros need macro placement, which the layout configuration does
  not give yet. The whole switch is not laid out, as it is far past the size
  of a single layout. No gate-level simulation of a routed netlist and no
  GDS merge were run.
* Gate-level simulation (``make gatesim``, ``doc/test_plan.rst`` section 8)
  runs with zero delay. On the large build's netlist of this release the
  target's ``idle`` and ``smoke`` runs passed, and so did ``resets`` and
  ``errors``, each with one seed. ``line_rate`` and ``multicast`` passed on
  the netlist of the previous release and were not run on this one. The
  small build's netlist of this release was not simulated, and that of the
  previous release passed ``idle`` and ``smoke``. The other top-level tests
  and a netlist with the delays of placement and routing have not been
  simulated. The target does not run in CI, because it needs
  the netlist of ``make synth-sl_tsn_switch``.
* Line and branch coverage has no figures since the tiling functions of
  the RAM macro wrappers were left out of it. The last whole figure, from
  ``make coverage BUILD=large`` over the whole list of the large build on an
  earlier state of this release, is 98.7 % of lines and 88.1 % of branches,
  where every unit but common met the target and common missed it only
  through the tiling functions. ``top_wd_time_step_large_s2108`` fails
  under Verilator alone, and the small build was not measured. Coverage
  stays out of CI because of its run time (``doc/coverage.rst``).
* Mutant M38 of the replica loop survives and has not joined CI. Its fault
  stays inside the specification's locked error (``doc/mutants.rst``).
* The two-clock FIFO and the free list are checked formally only to a bound,
  33 global clock steps and 14 cycles (``doc/formal.rst``).
* Interrupt bit 6 (transmit underrun) is checked at the top level only in
  ``top_spec_underrun``, where it must be set exactly when a transmit line
  shows a frame cut outside a reset. The specification names no load that
  must cause an underrun. With the listed seeds no load of the test caused
  one in either build, not even the broadcast at line rate with every egress
  oversubscribed, so the bit was seen to stay clear but never set at the top
  level.

3. Limits and open issues
=========================

* The whole switch meets the core clock before layout with 63.9 ps, and the
  layout estimate of synthesis with 3.3 ps (``make synth-sl_tsn_switch``,
  ``doc/synthesis.rst`` section 4). Synthesis is flat and trades the time
  left on a path for area, so paths near the clock move between runs. Run
  11 failed in the buffer's free list, which run 9 had met, and run 12 in
  the time core, which run 11 had met, with no change to either meanwhile.
* Agreement of watchdog verdicts at 0.8 ns resolution is read as a
  difference below 0.8 ns between stamp and model, because no crossing
  between asynchronous clocks can give identical values. Verdicts within the
  locked error of a window edge are checked against the logged stamp.
* The watchdog's store of closed windows with pending frames is sized for
  two ended frames per port that wait for their outcome (interface section
  9.2). A completion held long in the queue manager, as while the queues of
  a port that went down are flushed, can keep more frames in flight. The
  re-arms of the streams concerned then wait for records, and their next
  windows can be flagged late. The watchdog's own testbench fills the store
  (``wd_pending_large``, ``wd_pending_small``). How full the store gets in
  the top-level tests has not been measured.
* A re-arming step drops a window whose close time has passed but whose
  close is not yet declared, which is the case for at least 32 ns after the
  close (interface section 9.3), as it drops the windows still open. Its end
  is then lost to the miss count, so misses on both sides of it join into
  one run when it had a good on-time frame. The windows declared closed
  before the step keep their place. No test checks the count of a window
  in that interval.
* A re-arm that waits longer than 2P - W for a record in the watchdog's
  store leaves frames of the window after the next one without verdicts,
  and that window is then reported missing although it had a good on-time
  frame (interface section 9.2). Such a wait needs the store held nearly
  full by records that wait for their bound. No test reaches it.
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
  all. The gate engine takes about 88,000 cells in eight copies.
* A gate or hold change comes up to 12.5 ns late, and up to 25 ns more after
  an entry shorter than 40 ns. After a run of entries shorter than 12.5 ns or
  of zero length it can come later (section 1).
* The scheduler testbench's model takes a close beyond the window as known
  75 ns after an entry begins, and allows the extra 25 ns of lateness only
  within 25 ns of an entry shorter than 40 ns. Interface section 7.2 gives
  120 ns for the lookup of eight gates and no span for the extra lateness.
  Lists with runs of short entries need more, so the ``cut_place`` tests
  take 150 ns and 40 ns more. Section 7.2 also does not say whether hold
  looks ahead to an entry of zero length with its hold bit, or through
  entries of zero length to the entry after them. The lists of these tests
  give such entries no hold bit. The model looks through them, and some
  failures of ``sched_cut_place_large`` and ``sched_cut_place_small`` come
  from that reading alone.
* Hold rises ``HOLD_ADVANCE`` before the next entry only, so an entry with
  the hold bit that follows an entry shorter than ``HOLD_ADVANCE`` gets less
  advance, and none after an entry of zero length. Its express frame can
  then start up to one unsplittable fragment late.
* A change of the gate list takes effect 512 ns after its request at the
  earliest, which is shorter than a long express frame. A frame selected
  just before the change is judged against the change time, but one
  selected before the request can run past it.
* An express frame longer than every open span of its gate never fits, so
  it stays at the head of its queue and the frames behind it are refused
  under reason 6 until the list changes.
* A time step is not detected while a list change is pending (interface
  section 7.2), so the running entry can last for the length of the step.
  After a backward step to before the base, the list restarts at the base
  and holds its gates until then.
* An on-time frame still pending 2 us after its window closed counts as
  failed (interface section 9.2). A preemptable stream frame whose
  continuation is held back for longer, or an outcome held in the queue
  manager for longer, as while the queues of a port that went down are
  flushed, gives a missing window although the frame turns good.
* An express frame can be held back past its gate opening when entries
  shorter than 40 ns come before it and several gates open at once, because
  the engine looks up each gate's close beyond the next two entries one gate
  at a time. It is never sent to overrun its close.
* Hold crosses into each port from a flop. The RTL simulator shows no pulse
  of zero width at an output, so no test can show a pulse from logic there.
  In the netlist of ``make synth-sl_egress_sched`` each bit of ``hold_o`` is
  the output of its hold flop, through the single inverter that the
  library's flops need for a true output.
* At a port reset a frame whose Terminate arrived less than 80 ns before it
  may be counted in ``RX_FRAMES`` or lost. In the port testbench
  (``port_rx_resets_s1``, ``port_rx_resets_s2`` and
  ``port_rx_resets_small_s3``) a frame of one cell was still lost with its
  Terminate 60.1 ns before the reset, and the rest of the 80 ns is margin
  for the synchronizers.
* At a port reset a frame whose Terminate left less than 10 ns before it may
  be counted as sent or as lost. In the port testbench (``port_counts_s1``,
  ``port_counts_s2`` and ``port_counts_small_s3``) the outcome changes
  between 3.0 and 4.5 ns before the reset, and the rest of the 10 ns is
  margin for the synchronizers.
* The order of frames of different ingress ports is free when their ends
  on the wire lie within 40 ns (interface section 6.5), the window in which
  the scoreboard accepts either order. The design's own bound has not been
  derived. The receive crossing's synchronizers and the round-robin of 16
  writer contexts can together take longer in the worst case, which no test
  has reached.
* The receive decoder begins at most one frame per XGMII word, so a Start
  in lane 4 of a word whose lane 0 holds a Start begins no frame, even when
  a Terminate in the preamble has already ended the lane-0 frame (interface
  section 4.1). The bytes of such a lane-4 frame are ignored up to the next
  Start, and it is not counted.
* A reassembly has no timeout, so a frame abandoned by its transmitter keeps
  a crossing slot and its cells until the next start fragment or a reset. A
  continuation without its start has its bytes stored before it is dropped.
* The RAM macro models have timing at one corner only, which synthesis also
  uses at the slow corner.
* The longest rows are ``regs_top_large_s1`` (123 s) and the four large
  rows of ``top_rx_overflow`` (111 to 121 s each) in a run of ``.ci/run``
  with eight tests running together, against the runner's limit of 600 s
  (``TEST_TIMEOUT``). Only the flush round of ``top_rx_overflow`` reaches a
  refusal alone, so every row runs it with one or two other rounds and no
  row can be shorter than that. Their times alone have not been measured.
* ``.ci/run`` took 18 minutes on a machine of eight cores with nothing else
  running. The run of the release before took 41 minutes under the same
  conditions, so the time of a run can vary by a factor of two, and a run
  can exceed the half hour that CI aims at.
* The crossing bounds ignore clock latency, so they limit the data path of
  each bit and not the skew of the clock tree between the registers that
  launch the bits of one pointer, or between the first synchronizer stages.
  The flow's final report of the port gives a worst clock skew of 71 ps
  for setup and 44 ps for hold over both clocks, against a bound of 2.5 ns
  of which the port's worst pointer path takes 227 ps. The whole switch is not
  laid out, so its bounds have not been timed after layout.
* The top-level reference model takes the end of a window from the design's
  missing flag, from the end of one of its on-time frames with a good FCS,
  or from no flag by the window's deadline. Where it cannot know an end
  exactly it accepts either result. The clear of a commit of a stream is
  placed in window order behind the windows whose close the model takes as
  declared before the commit, those that closed 124 ns or more before the
  write's request, and their ends are taken exactly. A window still open, or
  closed less than 32 ns before the write's response, is dropped and may not
  be flagged. A window that closed between these two instants may or may not
  be flagged. With a flag it counts as a miss ahead of the clear, and
  without one it counts neither way, so the model's count stands before it
  until its deadline has passed. A window of the new settings whose close
  lies between the request and the response of the commit may or may not be
  armed, and without a flag it counts neither way. Each window is judged by
  the critical flag and threshold of the commit that armed it. A window that
  a re-arming step passes over or finds open counts neither way, and a flag
  for it is accepted and changes no count. Because the model takes a good
  outcome at the end of its frame, an alarm that such an outcome decides is
  allowed up to 174 ns after that end, and any other alarm up to 40 ns after
  the flag that decides it. No test has a backward re-arming step while a
  stream is enabled, so the model's handling of the windows that closed
  before such a step is not exercised. The model runs the 2 us bound of a
  waiting window from its close and does not restart it at a re-arming step.
  A frame that fails later than 2 us after the close of its window, after a
  step, would therefore be reported as a flag overdue. No test has such a
  frame. The model also expects a verdict for a frame whose stamp, in the
  time base after a re-arming step, is early, on time or late for a window
  open across the step, or late for the window before it, where interface
  section 9.1 gives none. With frame instants other than those of its listed
  seed, ``top_wd_time_step_small_s2208`` had two frames late for such a
  window 1.2 and 2.0 us after a step of 5,000 ns, which the switch left
  without a verdict as section 9.1 requires, and the model failed them. The
  listed rows put no frame there. The windows that wait together across
  forward steps in ``top_wd_order_three`` and ``top_wd_order_summary``, and
  those ahead of the commits in ``top_wd_commit_order`` and
  ``top_wd_commit_config``, which come 150 ns or more after the close before
  them, fall in none of the permissive cases above, and the model takes
  their ends exactly.
* The watchdog testbench cannot see in which cycle a close is declared, so
  ``wd_commit_sweep_large`` and ``wd_commit_sweep_small`` accept either
  result for a commit whose write, from its request to a cycle after its
  response, meets the span from the close delay's end to 20 ns after the
  later of that instant and the last verdict that the close waits for. The
  window is then either counted ahead of the clear or dropped, and the run
  must match one of the two in every check. That span takes 16 to 28 of the
  60 cycles of each kind swept across a close in the listed rows. For a
  window that closes good the two results differ in nothing the test reads,
  so in those cycles the test checks only that the clear and the windows
  after it count in order.
* No test reaches the state in which a stream owes a second clear behind a
  re-arm, or has a re-arm requested behind an owed clear (two commits with a
  window declared between them while the first clear is still owed,
  interface section 9.6). A probe over every watchdog test found neither.
  It needs the first clear to stay owed across the arming of the stream and
  a close, which takes a service engine held back for about 80 cycles or
  more.
