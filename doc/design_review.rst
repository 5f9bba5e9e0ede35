.. ============================================================================
.. design_review.rst: faults found in the plan and their cover
.. ============================================================================

=============
Design review
=============

1 Method
========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding is a concrete case that fails on the
plan as written. The plan was fixed for every finding except where a reason is
given. A second reading of the plan against the requirements added the cases
of section 3, and the mechanisms revised after they were built were reviewed
in the same way (section 5). Each row names the test or run that covers the
case, says that its unit is not built yet, or gives None where the finding
was answered in the specification or left open.

2 First review
==============

The findings of the first review are listed below.

.. list-table:: First review
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - R1
     - Two readers of one multicast frame finish in adjacent cycles, both
       read a count of 2 and both write 1, so the cells leak. A set at
       enqueue and a decrement can also meet in one cycle.
     - high
     - One read-modify-write pipeline for sets and decrements with
       forwarding from every write in flight, sets first.
     - ``buf_r1_large``, ``buf_mcast_large_s3`` (set and decrement in one
       cycle), ``top_r1_mcast_large_s8``
   * - R2
     - An express gate open in every gate-list entry, or a port with no
       schedule, keeps hold raised, so preemptable queues never send.
     - high
     - Hold comes from a hold bit per gate-list entry.
     - ``sched_r2_large``, ``sched_r2_small``, ``top_gate_r2_large_s2117``
   * - R3
     - An emergency stop started on two buffered words runs dry before its
       end status arrives and goes out with a complemented FCS.
     - high
     - Start threshold of four words, or the whole frame, later three once
       the receive MAC sends stop words without gaps (margin 3.8 ns).
     - ``tx_mac_stop_start``, ``top_estop_latency_large_s2101`` (stops on idle
       egresses, port clocks at random offsets within 100 ppm)
   * - R4
     - The due set loads a stream before its window opens and its copy of the
       satisfied bit is stale at retirement, so an on-time frame is flagged
       missing.
     - high
     - Satisfied bits for the current and next window in flops, read at
       retirement, verdict first in a tie.
     - ``wd_same_cycle_large``, ``wd_same_cycle_small``
   * - R5
     - Verdicts and re-arms share one state port, so with 32 re-arms and
       eight headers a verdict arrives after its window retired.
     - high
     - Verdict lanes with their own state copies and priority, and closes
       retire only after every earlier SFD has its verdict.
     - ``wd_rearm_load_large``, ``wd_burst32_instant_large``,
       ``top_wd_missing_latency_large_s2107``
   * - L1
     - A critical stream's on-time frames all fail CRC, yet satisfied their
       windows, so no miss is counted.
     - high
     - Satisfaction is provisional until the frame ends (see also case S3).
     - ``wd_alarm_large``, ``wd_alarm_small``, ``top_wd_alarm_large_s2111``
   * - L2
     - A time step leaves the replicas in the old time base with lock set.
     - high
     - Steps are detected in the core and sent with a new epoch (see also
       case S6).
     - ``time_steps_large``, ``time_steps_rev_large``, ``wd_steps_large``,
       ``wd_steps_carry_large``, ``top_wd_time_step_large_s2108``
   * - L3
     - A short-period stream re-armed into a wheel slot already walked waits
       a whole wheel turn.
     - high
     - A close in a walked slot goes straight into the due set.
     - ``wd_short_period_large``, ``wd_short_period_small``
   * - L4
     - A port reset after the classifier popped a header lets its result
       reach the result FIFO after the flush, and every later frame takes
       the previous frame's result.
     - high
     - Frames numbered in header and end status, stale results and the
       results of a port that is down voided, and the outcome of an on-time
       frame among them sent to the watchdog as failed.
     - ``top_l4_port_reset_large_s9``, ``top_l4_port_reset_small_s29``,
       ``buf_ingress_down_large_s8``, ``top_wd_port_reset_large_s2122``,
       ``top_wd_port_reset_small_s2222``
   * - L5
     - An egress reset in mid-frame releases the frame from its head and
       frees cells twice.
     - high
     - Released from the reader's position, multicast only decrements.
     - ``buf_egress_down_large_s6``, ``top_l5_egress_reset_large_s10``
   * - B1
     - One verdict per cycle and late header extraction push the missing
       flag past 80 ns.
     - high
     - Two verdict lanes, early header extraction.
     - ``top_wd_missing_latency_large_s2107`` (measures close to flag),
       ``wd_burst64_instant_large`` (close to flag with eight records in
       flight against 80 ns)
   * - B2
     - The free list needs two returns and one allocation per cycle on a
       1R1W array, and the reference counts need two writes in one cycle.
     - high
     - Four indices per word with flop staging, one forwarding pipeline for
       the counts.
     - ``buf_free_list_large``, ``buf_free_list_small``
   * - B3
     - 256 streams in 256 four-way entries overflow about 24 sets.
     - high
     - Two tables with different hashes and a 16-entry overflow table.
     - ``cls_install_large_s1`` to ``_s6``, ``top_b3_install_large_s11``
       to ``_s13``
   * - B4
     - Minimum fragments of 192 and 256 bytes break the emergency-stop
       bound.
     - medium
     - The minimum fragment is fixed at 64 bytes (see case S5).
     - ``tx_mac_stop_tail``, ``top_estop_preempt_large_s2105``
   * - B5
     - A replica locked within 0.25 ns cannot give bit-identical stamps,
       and an arrival within that error of a window edge can get the other
       verdict.
     - medium
     - None exists for asynchronous clocks. Verdicts are compared exactly
       outside the locked-error band and against the logged stamp inside
       it, and the edge rule is tested exactly in the watchdog's own
       testbench.
     - ``wd_edges_large``, ``wd_edges_small``, ``top_wd_verdicts_large_s2106``,
       listed in the known issues

3 Second reading
================

The cases of the second reading are listed below.

.. list-table:: Second reading
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - S1
     - An emergency stop, a runt cut before byte 22 or a lost header counts
       an SFD that never gets a verdict, so every later window close waits
       for ever.
     - high
     - One header record per SFD, void where there is no header, numbered
       in SFD order. Closes wait for records numbered before them, and ports
       that are down are excluded.
     - ``rx_mac_errors_s1`` (void records), ``rx_mac_overflow_s1`` (the
       delimiter count against the records taken, with lost headers),
       ``wd_count_ahead_large``, ``wd_port_reset_large``. Each port counts
       a delimiter at the first word, where its record is pushed, so a
       record lost to a full crossing is never counted and never holds a
       close.
   * - S2
     - One egress port busy with a long express frame, or held in reset,
       stalls the emergency-stop channel, so idle ports run dry and send the
       stop with a complemented FCS.
     - high
     - Stop buffers per source and selection per egress (see case V1).
       Ports that are down are skipped and a slow egress truncates its own
       copy.
     - ``estop_busy_egress_large``, ``estop_egress_down_large``,
       ``top_estop_busy_large_s2102``
   * - S3
     - A corrupted replica withdraws a window that the good replica
       satisfied, so a false miss is declared.
     - high
     - Counts per window of good and of pending on-time frames.
     - ``wd_replicas_large``, ``wd_replicas_small``,
       ``top_wd_replicas_large_s2109``
   * - S4
     - 32 missing windows at one instant leave the block one event per
       cycle, the last about 147 ns after the close.
     - high
     - ``wd_missing_o`` carries one flag per stream in the cycle of the
       decision.
     - ``wd_burst64_instant_large``, ``top_wd_missing_latency_large_s2107``
   * - S5
     - With a 128-byte minimum fragment the unsplittable tail is 255 bytes,
       so an emergency stop waits about 305 ns against 250.
     - high
     - Only the 64-byte setting is kept. The bound on express waiting is a
       127-byte tail plus mCRC and gap.
     - ``tx_mac_tail_wait``, ``top_preempt_loopback_large_s2115``
   * - S6
     - A time step under the 8 ns threshold leaves each replica off by the
       step with lock set, so a frame just inside a window is judged late.
     - high
     - Every departure above 0.1 ns from the rate-adjusted increment is sent
       as a step.
     - ``time_steps_large``, ``time_steps_small`` (steps of 0.2, 6 and 100
       ns)

4 Review of the revised plan
============================

One reviewer with only the requirements and the revised plan worked cases
through the parts that were still to be built. The findings are listed below.

.. list-table:: Review of the revised plan
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - V1
     - Stops arrive 1 ns apart on ports 0 and 1, both for every port. A
       single channel forwards the first for about 90 ns while the second
       waits, so it reaches an idle egress after about 120 ns, and it is
       dropped if longer than its FIFO.
     - high
     - A stop buffer per source and selection per egress in order of
       arrival, so a stop waits only for stops bound to the same egress.
     - ``estop_same_cycle_large``, ``estop_same_cycle_small``,
       ``top_estop_v1_large_s2103``
   * - V2
     - A due entry records a port's count, the port is reset briefly and
       restarts its count at 0, and the entry waits for ever, so the stream
       is never re-armed.
     - high
     - A wait bit per port in each due entry, set only for ports that are
       up and cleared when a port goes down, and counts used again only
       after the port has been up for the synchronizer depth.
     - ``wd_port_reset_large``, ``wd_port_reset_small``,
       ``wd_port_reset_large_s38``, ``top_wd_v2_large_s2112``
   * - V3
     - A long on-time frame with its SFD 100 ns before the close fails its
       CRC after the window re-armed, and finds no count. A frame abandoned
       by a port reset never reports.
     - high
     - The verdict carries the window, a closed window with pending frames
       waits in a store shared by the streams until its frames resolve or
       2 us pass, and frames still pending then count as failed.
     - ``wd_alarm_large``, ``wd_port_reset_large``, ``wd_pending_large``,
       ``wd_pending_small``, ``top_wd_v3_large_s2113``
   * - V4
     - A 50 ppm rate change or a slew of 0.05 ns per cycle stays under the
       0.1 ns step test, and the phase loop leaves the replicas off by up to
       20 ns with lock set.
     - high
     - The rate is sent feed-forward, the core keeps a copy of the
       replicas' time and sends every departure above 0.1 ns, and the loop
       trims only the clock ratio.
     - ``time_rate_large``, ``time_slew_large``, ``time_slew_small``,
       ``top_wd_time_step_large_s2108``
   * - V5
     - After a 1 us backward step engine time holds, and a frame stamped in
       the new time base is judged against a re-armed window and dropped.
     - high
     - While engine time holds, a stamp below it gets no verdict and no
       drop.
     - ``wd_steps_large``, ``top_wd_v5_large_s2114``


5 Review of the revised watchdog store, gate fit and class change
=================================================================

The store of closed windows (interface section 9.2), the fit against the
real close of a gate (7.2) and the wait of a queue that changes class
(section 12) replaced parts of the plan after it was built. One reviewer
with only the requirements and the revised specification worked cases
through them and recomputed their budgets. The findings are listed below.
Findings that the design met already were answered in the specification.

.. list-table:: Review of the revised mechanisms
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - D1
     - A port goes down with its queues full, and its flush holds the
       outcomes of frames of other ports in the queue manager. Windows whose
       good frame is still pending 2 us after the close are declared
       missing, and the store runs short of records.
     - high
     - None in this release. Listed in ``doc/known_issues.rst``.
     - None
   * - D2
     - A preemptable stream frame whose continuation is held back for more
       than 2 us resolves after the bound, so a satisfied window is declared
       missing.
     - high
     - None in this release. The bound is the specification's. Listed in
       ``doc/known_issues.rst``.
     - None
   * - D3
     - A late outcome of window k is counted after window k+1 was judged,
       which gives a false alarm on miss, good, miss, and no alarm on two
       real misses in a row.
     - high
     - Fixed in full. Each waiting window's record keeps the ends of the
       windows after it, and the ends join in window order for any number
       of waiting windows and across re-arming steps. A run alarms once,
       when the count at its threshold is known (section 9.6).
     - ``wd_miss_order_large``, ``wd_miss_order_small``,
       ``wd_miss_order_two_large``, ``wd_miss_order_two_small``,
       ``wd_miss_order_step_large``, ``wd_miss_order_step_small``,
       ``wd_miss_order_alarm_large``, ``wd_miss_order_alarm_small``,
       ``wd_miss_order_random_*``, ``top_wd_order_two_*``,
       ``top_wd_order_step_*``, ``top_wd_order_three_*``,
       ``top_wd_order_summary_*``
   * - D4
     - A stream that waits for a free record gives no verdict to a frame of
       the window after next, which can then be declared missing.
     - high
     - None. The behaviour is stated in section 9.2 and listed in
       ``doc/known_issues.rst``.
     - None
   * - D5
     - The sizing of the store leaves out records held to their bound with
       no frame in flight, and assumes outcomes within 134 ns of frame end.
     - medium
     - Both stated in section 9.2. The store was not resized.
     - ``wd_pending_large`` (store filled)
   * - D6
     - A step restarts a record's bound, and the late missing event must
       still carry the window's close.
     - medium
     - No fault. The record keeps the close, stated in section 9.2.
     - ``wd_pending_large``, ``wd_pending_small`` (step phase)
   * - D7
     - Commits and steps advance a stream's window tag while a record of
       the stream waits, so a new window's outcome could match the record.
     - medium
     - A record ends as failed at the 16th commit or step of its stream,
       and the tag advances only for an armed stream.
     - ``wd_pending_moves_large``, ``wd_pending_moves_small``
   * - D8
     - No outcome stated for an outcome meeting the move into the store, a
       commit before a close is declared, a step in the cycle of a bound,
       and engine time after a large backward step.
     - medium
     - Four rows of section 12 and one sentence of section 9.4.
     - None
   * - D9
     - After a step larger than ``REARM_THRESH`` the streams are armed one
       at a time, so the last is unwatched for about 51 us.
     - high
     - None in this release. Listed in ``doc/known_issues.rst``.
     - None
   * - D10
     - With ``LATENCY_COMP`` at its reset value an express frame selected
       100 ns before the close behind a preemptable tail ends after the
       close.
     - high
     - Section 7.2 states what ``LATENCY_COMP`` must cover. The idle-egress
       time from selection to Start is not given.
     - None
   * - D11
     - A change takes effect 512 ns after its request, less than one long
       express frame, so a frame selected before the request runs past it.
     - high
     - None in this release. Listed in ``doc/known_issues.rst``.
     - None
   * - D12
     - Hold looks one entry ahead, so an entry with the hold bit behind a
       short entry gets less advance than ``HOLD_ADVANCE``.
     - high
     - None in this release. Listed in ``doc/known_issues.rst``.
     - None
   * - D13
     - A backward step to before the list's base holds the gates until the
       base.
     - high
     - None. Cycles start at base + n x cycle with n of zero or more, as
       section 7.2 states. Listed in ``doc/known_issues.rst``.
     - None
   * - D14
     - A step during a long pending change is not detected, so the running
       entry lasts for the length of the step.
     - high
     - None. Stated in section 7.2 and listed in ``doc/known_issues.rst``.
     - None
   * - D15
     - An entry that starts after the end of the cycle is taken as the
       close, 26 ns after the real one.
     - medium
     - No fault. Only entries that start before the cycle time run, as
       section 7.2 now states.
     - ``sched_close_cut_large``, ``sched_close_cut_small``
   * - D16
     - The latency of the close lookup was given only as about five cycles
       a gate, so eligibility could not be modelled.
     - medium
     - Section 7.2 gives the cycles of each lookup, its order and the close
       that applies until it ends.
     - ``sched_close_large``, ``sched_close_small``
   * - D17
     - An express frame longer than every open span of its gate never fits
       and blocks its queue.
     - high
     - None in this release. Listed in ``doc/known_issues.rst``.
     - None
   * - D18
     - A frame of the old class lost to a port reset might hold its queue's
       wait for ever.
     - high
     - No fault. A port going down ends every wait, as section 12 now
       states.
     - ``sched_order_large``, ``top_class_order_large_s2701``
   * - D19
     - Whether a queue that waits is eligible in its new class, and whether
       a write that keeps a queue's class makes it wait, were not stated.
     - medium
     - Stated in section 12. A waiting queue is not eligible, and only a
       queue whose class changed with frames in flight waits.
     - ``sched_order_large``, ``sched_order_small``
   * - D20
     - A change of a stream's queue under traffic lets its next frame leave
       ahead of its backlog.
     - medium
     - Section 6.5 states that order holds while the stream's queue stays
       the same.
     - None
   * - D21
     - The hold lateness after short entries and the least useful
       ``HOLD_ADVANCE`` were not given.
     - low
     - Both stated in section 7.2.
     - None
   * - D22
     - Sections 9.1 and 9.2 disagreed on whether an outcome finds a window
       that has closed.
     - low
     - Section 9.1 reworded.
     - None

6 Review of the miss count across commits and steps
===================================================

The count of consecutive misses was read again, in the RTL of the service
engine, the store of closed windows and the stream state, for every path by
which a window's end reaches the count, ``WD_STATUS`` or the alarm out of
window order, twice or not at all. The read covered commits, re-arming
steps, requests in flight at either, a window waiting before its move into
the store, and a record at its sixteenth move. Some cases were also run as
probes in the unit testbench, outside the test list. The findings are listed below, with the fix in the RTL that
replaced the one held sequence per stream.

.. list-table:: Review of the miss count
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - E1
     - A re-arming step dropped the ends of the windows that closed before
       it: those waiting for outcomes, the ends held behind them, and those
       whose re-arm was queued. A good window pending across the step was
       skipped, so misses on both sides of it alarmed.
     - high
     - A step keeps the lists and the count. Only a commit makes a window
       stale for counting, and a re-arm served across a step still applies
       its end (section 9.6).
     - ``wd_miss_order_step_*``, ``wd_miss_order_random_*``,
       ``top_wd_order_step_*``, ``top_wd_order_three_*``,
       ``top_wd_order_summary_*``
   * - E2
     - A run completed by a window that closed before a commit of its
       stream and ends after it raises no alarm.
     - low
     - None. The commit clears the count, and the specification states
       that such a window changes no count and raises no alarm. Listed in
       ``doc/known_issues.rst``.
     - None
   * - E3
     - A run of held ends alarmed as soon as it reached the threshold by
       itself. With a threshold of 1 one run alarmed twice, and a run that
       had alarmed and been cleared alarmed again.
     - high
     - A crossing is checked only where the count is known, once per run
       (section 9.6).
     - ``wd_miss_order_alarm_*``, ``wd_miss_order_random_*``
   * - E4
     - A good outcome reached the count as one flag per stream, without
       its window. A good before the re-arm was picked, during the re-arm
       or in the cycle of the move, and two goods of one stream, were taken
       as the end of the oldest waiting window.
     - high
     - Every window closed with pending frames takes a record, and each
       record is applied once with its index.
     - ``wd_miss_order_two_*``, ``wd_miss_order_random_*``
   * - E5
     - A record ended by its sixteenth move never counted, as a step had
       made it stale.
     - low
     - It counts as a miss in its place, as a step no longer makes a record
       stale.
     - None for steps. ``wd_pending_moves_*`` covers the sixteenth
       commit.
   * - E6
     - A window open across a step.
     - none
     - No fault. It counts neither way and stays out of the held ends.
     - None
   * - E7
     - A commit with requests of the stream in the pick, the pipeline or the
       move.
     - none
     - No fault. The clear wins over an action or a move in its cycle.
     - ``wd_miss_order_random_*`` commits while windows wait. No test aims
       a commit at a request in the pipeline.

7 Review of a commit's clear in window order
============================================

The clear of a commit now goes behind every window declared before it
(interface sections 9.6 and 12). It was reviewed in the RTL of the service
engine, the stream state, the store of closed windows and the watchdog top.
Each case below was worked through cycle by cycle, from the commit's clear
through the owed state of its stream to the action that applies it. The
cases that a test can place were then run in ``wd_commit_sweep_*``, which
moves a commit one core cycle at a time across the close of a window and
across the outcome of a waiting one, and counts the place in the service
engine where each commit finds its stream. No case failed, so every row has
severity none and gives the reason why the design meets it.

.. list-table:: Review of the clear in window order
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Cover
   * - F1
     - A commit with requests of the stream in the pick, the pipeline or the
       move. This is case E7 of section 6 under the new mechanism.
     - none
     - No fault. A re-arm requested before the commit is still requested,
       so the clear is owed behind it (pre). The re-arm gives its event and
       moves its window into the store but links nothing, and its end is
       applied ahead of the clear. A decided record or an owed clear in
       flight keeps its stream busy, and the new clear is owed behind it.
     - ``wd_commit_sweep_*``: commits found the re-arm waiting, in the
       pick, in each of the five stages and in the cycle of the link, and
       a decided record and an owed clear in the pick and in each stage.
   * - F2
     - A commit in the cycle the re-arm of its stream is picked.
     - none
     - No fault. The re-arm's request is still set, so the clear is owed
       with pre, and the pick takes the stream's drop bit a cycle later,
       when the commit has set it.
     - ``wd_commit_sweep_*``
   * - F3
     - A commit in the cycle the re-arm acts.
     - none
     - No fault. The clear of the last stage drops the link and the window
       write. The re-arm's action clears pre in the same cycle as the clear
       is owed, so the clear follows the re-arm's end.
     - ``wd_commit_sweep_*``
   * - F4
     - A commit in the cycle between a re-arm's hand-off and the link of
       its record.
     - none
     - No fault. The record being linked stops the direct clear, and the
       owed clear reads the stream's newest record at least three cycles
       after the link. The commit is no move of that record, which starts at 0 moves
       when linked. Its window's tag has then moved on by three, as
       interface section 9.2 allows before a window enters the store.
     - ``wd_commit_sweep_*``
   * - F5
     - A commit in the cycle an owed clear of its stream is picked or acts.
     - none
     - No fault. Before the clear acts, the commit shares it, as no window
       was declared between. In the cycle it acts, a second clear owed
       behind a waiting re-arm becomes the stream's owed clear with pre,
       and otherwise the commit owes a new clear behind any waiting re-arm.
     - ``wd_commit_sweep_*`` (kinds C and E)
   * - F6
     - Two commits a few cycles apart, with and without a window declared
       between them.
     - none
     - No fault. Without a window between them they owe one clear. A window
       cannot be declared between two commits a few cycles apart, because
       the stream is armed again only after its waiting re-arm has acted,
       and arming takes about 80 cycles. A second clear behind a re-arm
       (after) needs the first clear to stay owed across an arm and a
       close.
     - ``wd_commit_sweep_*`` (kinds C and E) and
       ``wd_commit_order_repeat_*`` without a window between. A probe over
       every watchdog test found no second clear owed (after) and no re-arm
       requested behind an owed clear, so that path is not covered.
   * - F7
     - A commit and a re-arming step in one cycle, and a step while a clear
       is owed or in the pipeline.
     - none
     - No fault. A step drops a picked re-arm, whose request stays set, so
       pre stays and the re-arm is picked again. A step drops no clear. A
       clear in the pick is taken, and one held by a stall stays.
     - None. No test aims a step at a commit or a clear.
   * - F8
     - A commit while the stream's re-arm waits for room in the store, or
       behind the re-arms of lower streams.
     - none
     - No fault. The clear is owed with pre, and a re-arm of a stream that
       owes a clear is picked only as the pre one.
     - ``wd_commit_order_repeat_*`` for the store, and kind W of
       ``wd_commit_sweep_*`` behind twelve lower streams.
   * - F9
     - A decided record of the stream in the pick at the commit, and the
       direct clear racing the offer of a record.
     - none
     - No fault. A record stays on its list until its end is applied, and
       the list and the busy register change in the same cycle after it,
       so a commit sees either the record or its applied end. The record is
       judged by the settings it took at its move.
     - ``wd_commit_sweep_*`` (kinds O, Q and E)
   * - F10
     - A waiting record at its sixteenth move, where the move is a commit.
     - none
     - No fault. The record ends as failed and stays on its list. Its flag
       goes out and its end counts in its place, ahead of the clear that
       the record on the list makes owed.
     - ``wd_pending_moves_*``
   * - F11
     - A threshold of 0, and a commit that changes the critical flag or
       the threshold while windows of the old settings wait.
     - none
     - No fault. A run is checked against the settings of its own windows,
       and a clear lies between any two windows of different settings. A
       clear gives no alarm, as its own ends hold no miss and an alarm
       needs a threshold other than 0.
     - ``wd_commit_order_config_*``, and kinds C and E of
       ``wd_commit_sweep_*``
