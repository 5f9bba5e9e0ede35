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
of section 3. Each row names the test or run that covers the case, or says
that its unit is not built yet.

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
     - Gate engine not built yet
   * - R3
     - An emergency stop started on two buffered words runs dry before its
       end status arrives and goes out with a complemented FCS.
     - high
     - Start threshold of four words.
     - Emergency-stop path not built yet
   * - R4
     - The due set loads a stream before its window opens and its copy of the
       satisfied bit is stale at retirement, so an on-time frame is flagged
       missing.
     - high
     - Satisfied bits for the current and next window in flops, read at
       retirement, verdict first in a tie.
     - Watchdog not built yet
   * - R5
     - Verdicts and re-arms share one state port, so with 32 re-arms and
       eight headers a verdict arrives after its window retired.
     - high
     - Verdict lanes with their own state copies and priority, and closes
       retire only after every earlier SFD has its verdict.
     - Watchdog not built yet
   * - L1
     - A critical stream's on-time frames all fail CRC, yet satisfied their
       windows, so no miss is counted.
     - high
     - Satisfaction is provisional until the frame ends (see also case S3).
     - Watchdog not built yet
   * - L2
     - A time step leaves the replicas in the old time base with lock set.
     - high
     - Steps are detected in the core and sent with a new epoch (see also
       case S6).
     - Time replica not built yet
   * - L3
     - A short-period stream re-armed into a wheel slot already walked waits
       a whole wheel turn.
     - high
     - A close in a walked slot goes straight into the due set.
     - Watchdog not built yet
   * - L4
     - A port reset after the classifier popped a header lets its result
       reach the result FIFO after the flush, and every later frame takes
       the previous frame's result.
     - high
     - Frames numbered in header and end status, stale results discarded,
       result FIFOs flushed while the port is down.
     - ``top_l4_port_reset_large_s9``, ``top_l4_port_reset_small_s29``,
       ``buf_ingress_down_large_s8``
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
     - Watchdog not built yet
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
     - Preemption not built yet
   * - B5
     - A replica locked within 0.25 ns cannot give bit-identical stamps,
       and an arrival within that error of a window edge can get the other
       verdict.
     - medium
     - None exists for asynchronous clocks. Verdicts are compared exactly
       outside the locked-error band and against the logged stamp inside
       it, and the edge rule is tested exactly in the watchdog's own
       testbench.
     - Watchdog not built yet, listed in the known issues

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
     - Void records for runts are built in the receive MAC
       (``rx_mac_errors_s1``). Records for emergency stops and lost headers,
       and the watchdog, are not built yet.
   * - S2
     - One egress port busy with a long express frame, or held in reset,
       stalls the emergency-stop channel, so idle ports run dry and send the
       stop with a complemented FCS.
     - high
     - The channel never waits for one egress. Ports that are down are
       skipped and each egress FIFO holds the stops that can arrive during
       one maximum-size express frame.
     - Emergency-stop path not built yet
   * - S3
     - A corrupted replica withdraws a window that the good replica
       satisfied, so a false miss is declared.
     - high
     - A count per window of on-time frames that are good or pending.
     - Watchdog not built yet
   * - S4
     - 32 missing windows at one instant leave the block one event per
       cycle, the last about 147 ns after the close.
     - high
     - ``wd_missing_o`` carries one flag per stream in the cycle of the
       decision.
     - Port present and held low, watchdog not built yet
   * - S5
     - With a 128-byte minimum fragment the unsplittable tail is 255 bytes,
       so an emergency stop waits about 305 ns against 250.
     - high
     - Only the 64-byte setting is kept. The bound on express waiting is a
       127-byte tail plus mCRC and gap.
     - Preemption not built yet
   * - S6
     - A time step under the 8 ns threshold leaves each replica off by the
       step with lock set, so a frame just inside a window is judged late.
     - high
     - Every departure above 0.1 ns from the rate-adjusted increment is sent
       as a step.
     - Time replica not built yet
