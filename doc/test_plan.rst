.. ============================================================================
.. test_plan.rst: top-level testbench and tests
.. ============================================================================

=============================
sl_tsn_switch top-level tests
=============================

1 Testbench
===========

1.1 Parts
---------

The top-level testbench (``dv/tb``) drives ``sl_tsn_switch`` through its ports
only. It is written in class-based SystemVerilog without a methodology
library. One package, ``sl_tb_pkg``, holds the classes, and ``tb_top``
instantiates the design, the interfaces and the test named by ``+TEST=``.

The testbench parts are listed in the table below.

.. list-table:: Testbench parts
   :header-rows: 1
   :widths: 25 75

   * - Part
     - Function
   * - Clocks and resets
     - Core clock of 400 MHz. One clock per port at 156.25 MHz with an
       offset drawn from -100 to +100 ppm and a random phase. Each port
       reset is owned by that port's driver, the core reset by the AXI master.
   * - XGMII driver
     - One per port. Start in lane 0 or 4, six preamble bytes and the
       delimiter, FCS from the testbench's own CRC-32 or corrupted on
       request, optional VLAN and redundancy tags, Error characters in
       mid-frame, fragment delimiters, gaps with a mean of 12 bytes by the
       deficit idle count or longer on request.
   * - XGMII monitor
     - One per port. Checks Start lane, preamble, delimiter, Terminate, idle
       fill, FCS, minimum length, gaps of at least 9 bytes and a deficit of at
       most 3 bytes against the 12-byte mean.
   * - AXI4-Lite master
     - Random delays of 0 to 4 cycles on every channel, one access at a
       time, and a write and read together in one cycle where a test asks.
       Checks the response time of every access (section 1.2).
   * - Time source
     - ``ptp_time_i`` from a random start, 2.5 ns per core cycle.
   * - Reference model
     - Mirrors every register write answered OKAY, and decides each frame
       when it starts on the wire: frame errors, stream identification by
       redundancy tag or {DA, VID} key, destination mask, queue, drop reason
       and the bytes expected at every destination. Its gate lists give the
       gates, hold and eligibility of section 7.2 of the specification, with
       the fit taken against the time at which a gate really closes and the
       gates and hold kept from a time step until the list restarts.
   * - Scoreboard
     - Matches every egress frame to its frame by an identifier in the
       payload, checks it byte for byte, checks order per ingress port and
       queue, and keeps bounds for every counter. Checks strict priority at
       the ports a test names (section 1.3).
   * - Coverage
     - Covergroups and hit counters for the cover points of section 3. The
       counters are the printed figures.
   * - Watchdog
     - Ends the test as failed after a number of core cycles (2,000,000
       unless ``+MAX_CYCLES=`` is given).

The resets at the start of a test meet no traffic, so every frame sent
afterwards is owed at its destinations until a test resets a port again. A
drain ends once the scoreboard expects no frame, and neither a receive line
nor a transmit line has carried a frame for 4 us, so that counter and
interrupt updates of frames that leave nowhere have arrived.

Every test ends with the scoreboard closed, every counter read over AXI and
compared with the model, and ``FREE_CELLS``, ``QUEUE_OCCUPANCY`` and
``QUEUE_DEPTH`` read back as empty. It prints the coverage summary, the
longest AXI response, and ``TEST PASSED`` or ``TEST FAILED:`` with the first
reason, and calls ``$fatal`` on failure. The design's own assertions make the
simulator exit non-zero on their own, so a test passes only when the line
reads ``TEST PASSED`` and the simulator exits with 0.

1.2 Register response time
--------------------------

The AXI master times every access from the cycle in which the slave has
taken it to the first cycle of ``bvalid`` or ``rvalid``. A write is taken
with the later of its address and data handshakes. A read taken while a
write is pending is timed from the write response, because the write is
served first. The bound is the 64 cycles that a unit may take plus 4 cycles
of the register block (request register, decode, answer register and
response channel), so 68 core cycles. An access to ``KEY_CTRL`` or
``KEY_STATUS`` waits for the previous key command, which may take 64 cycles
after its write response, and is timed from the later of the two.

1.3 Strict priority
-------------------

At a checked port, every frame start on the transmit line is compared with
the frames that the model has admitted for that port and that have not left.
The start is an error when one of them was waiting in a queue that is
served first. A queue is served first when it is express and the started
frame is preemptable, or when both are of one class and its number is
higher.

A waiting frame is one that ended on its receive line at least 400 ns
before the started frame can have been selected. The 400 ns cover
reception, classification and enqueue, where an idle switch takes about
150 ns from Terminate to Start. A bound that follows the end of a frame on
the line is taken 200 ns before that end, for four cells (102.4 ns at line
rate), gap, preamble and the crossing.

The earliest selection of an express frame is bounded by the frame sent
before it on the same port, as listed in the table below.

.. list-table:: Earliest selection of an express frame
   :header-rows: 1
   :widths: 45 55

   * - Frame sent before
     - Earliest selection
   * - None, or the line idle for more than 40 ns
     - Its own start
   * - Express, more than four cells
     - End of that frame, because its class dequeues only once four cells
       of it are left
   * - Express, four cells or fewer
     - The earliest selection of that frame, or its end if sooner
   * - Preemptable
     - Start of that frame

A preemptable frame can be selected long before it starts, because express
frames that arrive after the selection are still sent first. Its earliest
selection is the first moment that follows all of the events listed below.

* The frame ended on its receive line.
* The previous preemptable frame left four cells, bounded as for an express
  frame by its end or by its own earliest selection.
* Its own start less 200 ns, when the line was idle for more than 40 ns.

Each class selects on its own, so the moment is not moved past express
frames, and an express frame waiting at a preemptable start is no error.

Express frames sent inside the previous preemptable frame delay its end but
not the moment its last four cells were read. For the next preemptable frame
that moment is taken 200 ns of the previous frame's own time on the line
before its end, counted back past those express frames. Interface section 7.1
allows one such early selection per port, so where a bound follows from the
earliest selection of a frame of four cells or fewer, that selection is taken
without the allowance.

2 Tests

Each test runs in the large and the small build. The tests are listed in the
table below with the seeds given in ``dv/tb/tests.list``.

.. list-table:: Tests
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - ``smoke``
     - Reset values of ``ID``, ``VERSION``, ``BUILD0``, ``BUILD1``,
       ``MAX_FRAME_LEN``, ``FREE_CELLS``, ``PORT_STATUS`` and the port
       registers. ``SCRATCH`` read and write, reserved bits, SLVERR for
       unlisted addresses and partial strobes, a write and a read of one
       register in the same cycle. Four unicast frames per port to a
       permutation of the ports. Two emergency-stop frames discarded and
       counted, with their interrupt.
   * - ``line_rate``
     - Every port at line rate, 120 frames of 64 to 1,518 bytes each, into a
       permutation of the ports. Nothing may be dropped, and an egress port
       may not idle for more than 15 bytes while a frame for it has been in
       the switch for 2 us. Prints per port and total throughput on the line
       ``MEASURED line_rate:``.
   * - ``multicast``
     - Random ``PCP_MAP`` and ``DEFAULT_MASK`` per port (one port with no
       destination), 16 keyed streams, 8 streams used by redundancy tag, 2
       streams with ``FWD_CTRL.valid`` clear, tag masks, broadcast frames and
       handles at or above ``NumStreams``. Load is 60 % of line rate into any
       egress port.
   * - ``oversubscribe``
     - ``QUEUE_LIMIT`` of 0 and of 4 cells refuse every frame of two queues.
       Then every port sends to port 0 at line rate, so rings fill and the
       buffer runs out. Then ``FREE_CELLS`` returns to ``NumCells`` and a
       permutation at line rate loses nothing.
   * - ``errors``
     - CRC errors, runts (including 63 bytes), oversize frames (including
       ``MAX_FRAME_LEN`` + 1), Error characters at any byte, start and
       continuation fragments, mixed with good frames of 64 bytes and
       ``MAX_FRAME_LEN`` bytes. All are counted under reason 1. Clamping of
       ``MAX_FRAME_LEN`` and a limit of 1,000 bytes.
   * - ``resets``
     - A core reset in mid-traffic with a write and a read of ``SCRATCH``
       in the first cycle after it, registers back at reset values, and no
       frame received before it leaving after it. Then a reset of every port
       in mid-frame, with a frame started in the first cycle after the
       release (ignored, because the port is still down), traffic into the
       port while it is down, and the port-down interrupt.
   * - ``random_init``
     - The smoke test with 24 frames per port, started from a random state
       of every register of the design.
   * - ``top_r1_mcast``
     - 160 frames to ports 1 and 2, whose clocks differ by 40 ppm so that
       the two readers of each frame finish at every offset in turn, with
       every eighth frame sent to all ports. Buffer recovery at the end.
   * - ``top_l4_port_reset``
     - Resets of port 0 at 0 to 13 cycles after a frame start, with the frame
       cut or continued through the reset, each followed by three frames
       checked one at a time. Every frame uses a key that sends it to its own
       port and queue, so a result taken by the wrong frame is seen.
   * - ``top_l5_egress_reset``
     - Port 1 reset in mid-frame at a random byte, alternately while sending
       a unicast frame and a multicast frame that also goes to port 3. The
       copies at port 3 must arrive intact, and the buffer must recover.
   * - ``top_b3_install``
     - Every stream of the table installed with a random key, with
       ``KEY_STATUS`` checked after each install and the entry read back, one
       frame per stream, 8 keys removed, and a key held by another stream
       refused with its interrupt. Three seeds in the large build and two in
       the small build.
   * - ``priority``
     - Every port but one sends to that port at line rate, with its own
       random ``PCP_MAP`` and one stream per queue reached by key and by
       redundancy tag, so frames of all eight queues meet. Four bursts with
       ``QUEUE_PREEMPT`` split at random, all express, all preemptable and
       random. Each burst fits the descriptor rings and three quarters of the
       buffer, so nothing may be dropped. Strict priority is checked at the
       port (section 1.3), and the test fails when no start had a waiting
       frame of a lower queue. ``+BURSTS=`` takes a list of the bursts,
       numbered 0 to 3 in this order, and every burst runs without it.
       ``top_priority_large_s1002`` runs bursts 0 and 1,
       ``top_priority_large_s1003`` bursts 2 and 3, and the other rows all
       four.

3 Cover points
==============

The testbench counts every cover point and prints the counts at the end of
each test, followed by the number of bins hit. The same points are sampled
in covergroups. A bin that is not hit does not fail a test. The points and
the tests built to reach them are listed in the table below.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 22 43 35

   * - Point
     - Bins
     - Test
   * - Start lane
     - Lane 0 and lane 4, receive and transmit
     - ``line_rate``
   * - Frame length
     - 64, 65 to 127, 128 to 511, 512 to 1,023, 1,024 to 1,518 and 1,519
       to 2,040 bytes, receive and transmit. Runts are counted apart.
     - ``errors``, ``line_rate``
   * - Drop reason
     - 1, 2, 3, 6 and 7, from the counters read at the end
     - ``errors``, ``oversubscribe``, ``multicast``, ``resets``
   * - Tag insertion
     - Into a frame without and with a VLAN tag
     - ``multicast``, ``priority``
   * - Multicast fan-out
     - Each count of destinations from 1 to ``NumPorts`` - 1
     - ``multicast``
   * - Key place
     - Table A, table B and the overflow table
     - ``top_b3_install``
   * - Port reset
     - Receive line idle, in the preamble, in the first 22 frame bytes, and
       later in the frame
     - ``top_l4_port_reset``, ``resets``

Random keys did not reach the overflow table in 20 seeds of
``top_b3_install``, because the testbench does not know the placement
functions. That bin needs keys chosen with the table's hash functions.

The points below are reached by construction and are not counted.

.. list-table:: Points reached by construction
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Test
   * - Gaps of 9 to 15 bytes in receive
     - ``line_rate``, ``oversubscribe``
   * - Frame lengths 63, ``MAX_FRAME_LEN`` and ``MAX_FRAME_LEN`` + 1
     - ``errors``
   * - Padding after tag removal (frames below 60 bytes stored)
     - ``multicast``
   * - Ring full and queue cell limit
     - ``oversubscribe``

4 Relaxations
=============

The model cannot know buffer timing, so some outcomes are accepted within
bounds. They are listed in the table below.

.. list-table:: Relaxations
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Rule
   * - Congested egress port (``oversubscribe``)
     - Each frame may be dropped. Every missing destination must be counted
       exactly once under reason 2, 6 or 7, and no queue may count more drops
       than frames are missing from it.
   * - Frame that may be dropped with more than one destination
     - Reason 2 counts a frame once for all its destinations (interface
       section 6.4), so reasons 6 and 7 must count no more drops than
       destinations are missing.
   * - Frame on the receive line at a port reset, or ended less than 2 us
       before it
     - Counted at most once, under reason 1 when the core was storing it,
       under reason 2 when the receive crossing refused it, and otherwise
       not at all (interface section 6.4). Its missing destinations may
       therefore be counted nowhere. A copy that leaves whole is counted in
       ``TX_FRAMES``.
   * - Frames started between a port's release and ``PORT_STATUS`` showing
       it up
     - May be lost without a count.
   * - Frames queued for a port at its reset, and sent to it until
       ``PORT_STATUS`` shows it up again (plus 2 us)
     - May be dropped under reason 7, once per copy. ``TX_FRAMES`` counts
       exactly the frames that left whole on the transmit line. A frame whose
       Terminate was on the output less than 10 ns before the reset may be
       counted under reason 7 instead, never in both (interface section 6.4),
       and ``TX_BYTES`` is not compared on a port with such a frame.
   * - Frames in the switch at a core reset
     - May be lost. A frame cut on the wire by the core reset may end with
       a bad FCS or an Error character. A frame that leaves or is cut around
       the core reset may or may not be counted in ``TX_FRAMES``, because the
       counters return to their reset values (interface section 2.2), and
       ``TX_BYTES`` is then not compared for its port.
   * - Emergency-stop copies
     - ``TX_FRAMES`` may count each copy bound to the port, because the
       specification does not say whether stop copies are counted there.
   * - ``RX_BYTES``
     - Compared only for ports whose frames were all free of errors.
   * - Settings copied into the port domains (``MAX_FRAME_LEN``,
       ``ESTOP_*``)
     - Given 1 us after the write response before frames rely on them.
   * - Class of a frame whose queue's ``QUEUE_PREEMPT`` bit was written
       while it was in the switch
     - Either setting that the bit held from the start of the frame on its
       receive line to its start on the transmit line, because the frame
       keeps the class of its selection (interface section 12). A write
       may apply from its issue and surely applies from its response.
   * - Strict priority (``priority``)
     - A frame of a lower queue may start while a frame of a queue served
       first waits, if that frame ended on its receive line less than 400 ns
       before the started frame can have been selected (section 1.3).
   * - Replicas of one number of a recovery stream that end on two ports
       within 40 ns of each other
     - Either may be accepted (interface section 12). The model accepts the
       one it takes first, and the two change places when the other leaves
       first. Exactly one of the two must leave each destination, and the
       recovery counters are compared exactly. Other frames of a sequence
       stream that end on two ports within 40 ns are reported as an error,
       because their order would decide the counters.

5 Run time
==========

Traffic is kept short so that the whole suite runs in about 5 minutes on 8
cores. The frame counts per test can be raised with ``+FRAMES=``.

A long test made of independent rounds or phases takes a plusarg with a list
of their numbers, and its rounds are split over several rows of
``tests.list``. A list that does not parse fails the test, and every round
runs when the plusarg is left out. The splits are given with each test
below.

6 Tests of the timing, stop, preemption and sequence features
=============================================================

The tests below run in both builds. Each prints its measured figures on
lines that begin with ``MEASURED`` and the test name.

.. list-table:: Tests of the new features
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``top_estop_latency``
     - A stop from every port in both start lanes, first byte out against
       100 ns on every idle egress
   * - ``top_estop_busy``
     - A 256-byte stop while port 3 sends a 1,518-byte express frame and a
       masked port is held in reset
   * - ``top_estop_v1``
     - Stops 1 ns apart and in one cycle on two ports, each within 100 ns on
       the other's idle egress
   * - ``top_estop_errors``
     - Bad ingress FCS, ingress and egress resets in mid-stop, two stops in
       one cycle, a stop meeting an injected stop
   * - ``top_estop_preempt``
     - Stops against maximum-size preemptable frames and in the unsplittable
       tail, against 250 ns
   * - ``top_wd_verdicts``
     - Stamps within 0.8 ns, verdicts against the model away from an edge
       and against the logged stamp near one, missing flags, event log
   * - ``top_wd_missing_latency``
     - 32 closes in one microsecond and 32 at one instant with eight headers
       together, close to flag against 80 ns
   * - ``top_wd_time_step``
     - Forward and backward steps, a 50 ppm rate change and a slew with
       frames in flight, and steps just after a delimiter, whose frame is
       logged in the time base after the step
   * - ``top_wd_replicas``, ``top_wd_drop``, ``top_wd_alarm``
     - Replicas in one cycle and a failing replica, drop on verdict under
       reason 4, alarm and injected stop
   * - ``top_wd_v2``, ``top_wd_v3``, ``top_wd_v5``
     - The review cases V2, V3 and V5
   * - ``top_wd_port_reset``
     - A reset of the receiving port at eight points of an on-time frame
       after its header record has reached the core, one cycle after its end
       and 2.1 us after it, each on its own stream, missing flags against
       80 ns of the close
   * - ``top_wd_port_reset_early``
     - The same, with the reset 1 to 6 port cycles after the frame's
       delimiter. A reset up to 5 cycles after it cuts the frame before its
       header record is formed, so the frame must get no verdict and no
       ``WD_NO_VERDICT`` count, and its window must be flagged within 80 ns
       of the close. A reset 6 cycles after it leaves the on-time verdict.
   * - ``top_preempt_loopback``, ``top_preempt_line_rate``
     - Fragments looped from one port into another and reassembled, express
       waits, and line rate with mixed classes
   * - ``top_gate_r2``, ``top_gate_schedule``
     - Preemptable traffic with no schedule and with express always open,
       and express starts against their gate opening under hold
   * - ``top_seq_recovery``, ``top_seq_generation``
     - Elimination over two paths with losses, rogue bursts, wraps and
       timeouts, and generated numbers in inserted tags
   * - ``top_resets_new``
     - A reset of each domain in mid-traffic with every feature on, and an
       access in the first cycle after each reset
   * - ``top_reset_tx_balance``
     - Resets of a port fed at twice its rate in express and preemptable
       queues, in mid-frame, up to 31 bytes before and 5 cycles after a
       Terminate and in a backlog, each with the exact balance of every port
   * - ``top_rx_overflow``
     - Line-rate bursts into a congested core and an exhausted buffer, and
       minimum frames on every other port while port 0's queues of long
       frames are flushed under a reset, with the exact balance of every
       port, refusals read from the shortfall of ``RX_BYTES``, and no frame
       queued before the reset leaving port 0. The rounds are split over
       four rows per build (table below).
   * - ``top_short_reset_flush``
     - Resets of port 0 for 1, 8 and 64 port cycles while its queues hold
       long frames from every other port, then frames sent to it once
       ``PORT_STATUS`` shows it up. Every frame queued before the reset that
       had not left is counted once under reason 7 and never leaves after
       it, every later frame leaves once in order per ingress port, and the
       balance of every port is exact
   * - ``top_reset_no_underrun``
     - Resets of every port at five points under traffic in both classes,
       with ``irq_o`` watched while only the underrun source is enabled
   * - ``regs_top_*``
     - Every register of the map through the AXI port: reset values, access
       types, refusals, back-to-back and simultaneous accesses, counters read
       as they count (``dv/regs_top``). In the large build
       ``regs_top_large_s1`` runs the register phases (``+TEST=map``) and
       ``regs_top_units_large_s5`` the phases with traffic
       (``+TEST=units``). The other rows run every phase.

The balance tests read the counters of every port before and after each
reset or burst, once traffic has drained. Per ingress port, ``RX_FRAMES``
must rise by the frames sent, and the frames that pass reasons 1 to 3 must
equal, once per destination, the rise of ``TX_FRAMES``, ``DROP_QUEUE_FULL``
and ``DROP_PORT_DOWN`` at the egress ports. Per egress port, ``TX_FRAMES``
must equal the frames that left whole on the transmit line, and the frames
that left plus those dropped must equal the frames owed. A frame whose
Terminate was on the output less than 10 ns before the reset may be counted
under reason 7 instead, and then only one of the two. ``TX_BYTES`` is
compared where no frame fell in that window. In the flush round of
``top_rx_overflow`` every long frame is counted before the minimum frames
start, so the drops of each phase are known per egress port and the balance
of port 0 stays exact.

The rounds of ``top_rx_overflow`` are numbered as in the table below.
``+ROUNDS=`` takes a list of them, and every round runs without it.

.. list-table:: Rounds of top_rx_overflow
   :header-rows: 1
   :widths: 8 62 30

   * - Round
     - Traffic
     - Rows
   * - 0
     - Minimum frames from every port to every port
     - ``top_rx_overflow_large_s2302``, ``top_rx_overflow_small_s2402``
   * - 1
     - Every port into port 0 with long frames in every queue
     - ``top_rx_overflow_large_s2304``, ``top_rx_overflow_small_s2404``
   * - 2
     - A burst of minimum frames on port 0 toward an idle port while the
       other ports fill the buffer toward port 1
     - ``top_rx_overflow_large_s2305``, ``top_rx_overflow_small_s2405``
   * - 3
     - Preemptable frames back to back on port 0 while the other ports fill
       the buffer toward port 1
     - ``top_rx_overflow_large_s2306``, ``top_rx_overflow_small_s2406``
   * - 4
     - Long and minimum frames from every port to every port
     - ``top_rx_overflow_large_s2302``, ``top_rx_overflow_small_s2402``
   * - 5
     - Minimum frames on every other port while the queues of port 0 are
       flushed under a reset
     - Every row

Each row must count at least one frame under reason 2 and find ``RX_BYTES``
short of the frames received, which shows a refusal. Run alone, none of
rounds 0 to 4 reached a refusal in either build, so every row also runs
round 5.

7 Tests of specification rules
==============================

The tests below check rules of the interface specification that no earlier
top-level test checked with an exact expected value. Each runs in both
builds, and each expected value is taken from the specification or the
reference model.

.. list-table:: Tests of specification rules
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``top_spec_queue_full``
     - Two queues of one egress port held by a closed gate. The ring takes
       exactly ``DescPerQueue`` minimum frames and refuses four more under
       reason 6. A cell limit of 22 admits 10, 10 and 2 cells and refuses
       frames of 10 and 2 cells judged back to back, and a limit raised to
       24 admits the next frame of 2 cells and refuses the one after it.
       ``QUEUE_DEPTH``, ``QUEUE_OCCUPANCY``, ``DROP_QUEUE_FULL`` and
       ``FREE_CELLS`` are read while the queues are held. Once the gates
       open, the higher queue leaves first and every admitted frame leaves
       in order.
   * - ``top_spec_same_cycle``
     - Sixteen rounds of three frames of one length that end at one edge of
       ports 0, 1 and 2, which share a clock, with single frames from these
       ports in between. Every frame of a round must leave egress port 3
       once, after the earlier frames of its own port. The order across the
       ports is free (interface section 6.5), and the count of each order is
       printed.
   * - ``top_spec_seq_wrap``
     - A recovery stream on two paths of one clock. A timeout ends at the
       wrap of the sequence numbers, so 65535 and 65534 are accepted out of
       order after 0, a write of ``SEQ_CTRL`` at the wrap is not counted as
       a reset, and a timeout across a jump counts nothing lost.
       ``SEQ_RESETS``, ``SEQ_DUPLICATE``, ``SEQ_OUT_OF_ORDER``, ``SEQ_LOST``
       and ``SEQ_STATUS`` are read at each step. Of two replicas that end at
       one edge either may be accepted, exactly one must leave, and
       ``SEQ_PASSED`` and ``SEQ_DUPLICATE`` must each rise by one as in the
       model.
   * - ``top_spec_event_log``
     - Entries never written read 0. Missing windows of 32 streams fill the
       log: ``EVLOG_WPTR`` shows it full, ``EVLOG_OVERFLOW`` counts every
       later event and interrupt bit 3 is set. ``EVLOG_RPTR`` written
       unchanged frees nothing, and two writes free the full log, after
       which new events are written from entry 0 and none is lost.
   * - ``top_spec_underrun``
     - Every port clock at +100 ppm (``+PPM=`` sets another offset).
       A permutation at line rate and a broadcast from every port at 0.9 / 7
       of line rate must leave interrupt bit 6 clear. Then every port
       broadcasts at line rate, and bit 6 must be set exactly when a frame
       was cut on a transmit line outside a reset. ``+PHASES=`` takes a list
       of the three phases, numbered 0 to 2 in this order, and every phase
       runs without it. ``top_spec_underrun_large_s2609`` runs phases 0 and
       1, ``top_spec_underrun_large_s2617`` phase 2, and the small build all
       three.
   * - ``top_spec_broadcast``
     - Broadcast frames of 64 to 1,518 bytes one at a time, then from two
       ports at once, so every egress reads the same cells together. Every
       copy must leave whole.
   * - ``top_spec_fwd_change``
     - A stream's ``FWD_MASK`` and ``FWD_CTRL`` rewritten eight times between
       two entries with other ports, queue and tag mask while its frames
       arrive. Frames that started 600 ns or more before a write follow the
       old entry and frames that started after its response the new one,
       checked by the scoreboard. Each frame in between must leave on the
       ports of exactly one of the two entries.
   * - ``top_spec_key_move``
     - A key {DA, VID} moved eight times between two streams, by a removal
       and an install, while frames with that key arrive. Frames that started
       600 ns or more before a move or 200 ns after its install was read
       back are checked by the scoreboard. Each frame in between must leave
       on the ports of exactly one stream or of the default mask.
   * - ``top_errors_preamble``
     - Frames of 100 bytes from port 0, each with one control character in
       its preamble, behind a Start in lane 0 and in lane 4: 0x9C in
       positions 1, 3 and 5 and in the delimiter, and Idle, Start, Terminate
       and Error in position 3 and in the delimiter. Each must raise
       ``RX_FRAMES`` and ``DROP_FRAME_ERR`` by one and leave nowhere, and a
       good frame must leave afterwards.
   * - ``top_wd_pending_outcome``
     - A stream with a period of 1,074 ns and a window of 400 ns gets ten
       frames of 1,518 bytes from two ports in turn, each with its delimiter
       17 to 40 ns before a close, so that each outcome arrives after the next
       close, and a 64-byte frame early in the window after. Every frame must
       be judged on time, no window may be flagged or counted missing, and
       ``WD_STATUS`` must show no miss 300 ns after any close.
   * - ``top_wd_pending_critical``
     - The same on a critical stream with a threshold of 1 and injected
       stops enabled. No alarm may be raised and no stop injected.
   * - ``top_wd_pending_failed``
     - The same with a bad FCS on the ten long frames. Each of their windows
       must be flagged missing once, after the Terminate of its frame and
       within 2,080 ns of its close, with one missing event.
   * - ``top_wd_order_two``
     - A critical stream with a threshold of 2, a period of 1,024 to 1,060 ns
       and a window of 400 ns gets frames from ports 1 and 2, with
       ``MAX_FRAME_LEN`` at 2,040 and injected stops enabled. In the first
       sequence a 2,000-byte frame with a bad FCS fails window k+1 after a
       64-byte frame has satisfied window k+2, and window k+3 is empty. In
       the second a good 2,000-byte frame satisfies window k+7 after a
       64-byte frame with a bad FCS has failed window k+8, and window k+9 is
       empty. These four frames have their delimiter 30 ns before the close,
       and every other window holds a good 64-byte frame 100 ns after its
       open. Every frame must be judged on time, and only windows k+1, k+3,
       k+8 and k+9 may be flagged, each once with one missing event. The
       first sequence must raise no alarm and inject no stop. In the second,
       ``wd_alarm_o`` must rise from the flag of window k+9 to 100 ns after
       its close, ``WD_ALARM`` must name the stream, and one stop must be
       injected. ``WD_STATUS`` is read 300 ns after every close at which no
       window of the stream waits, and must show the model's count.
   * - ``top_wd_order_step``
     - A critical stream with a threshold of 2, a period of 2,500 to 2,600 ns
       and a window of 400 ns, with ``MAX_FRAME_LEN`` at 2,040 and injected
       stops enabled. In the first phase window k+1 is empty, and a good
       2,000-byte frame with its delimiter 30 ns before the close of window
       k+2 is still being received when a step of two periods less 100 ns
       comes 200 ns after that close. The step passes over windows k+3 and
       k+4, window k+5 is empty and windows k+6 and k+7 are good. Window k+2
       must be satisfied in its place, so the count reads 1, 0 and 1 and no
       alarm is raised and no stop injected. The second phase has the same
       steps with an empty window k+8 and a 2,000-byte frame with a bad FCS
       in window k+9, which fails after the step, and an empty window k+12.
       The count must read 1, 2 and 3, and ``wd_alarm_o`` must rise once,
       within 40 ns of the flag of window k+9, with ``WD_ALARM`` naming the
       stream and one stop injected. Every frame must be judged on time, and
       only windows k+1, k+5, k+8, k+9 and k+12 may be flagged, each once
       with one missing event. ``WD_STATUS`` is read 300 ns after the
       closes and 1,900 ns after each step, once the long frame has its
       outcome, and must show both the sequence's and the model's count.
   * - ``top_wd_order_three``
     - A critical stream with a threshold of 2, a period of 1,400 to 1,460 ns
       and a window of 200 ns gets frames from ports 1, 2 and 3, with
       ``MAX_FRAME_LEN`` at 2,040 and injected stops enabled. Windows B and
       C are each reached by a re-arming step 150 ns after the close before
       them, which passes over one window and lands 130 ns before their
       open. Windows A, B and C get long frames with their delimiters 30 ns
       before the close, sized so that the frame of B ends 100 ns after the
       close of C, that of C 300 ns and that of A 500 ns after it. The three
       windows therefore wait together, and B is decided first and A last.
       In the first phase window k+1 is empty, A and C fail, B is good and
       the window D after C is empty. ``wd_alarm_o`` must rise within 40 ns
       of the flag of A and again within 40 ns of the flag of D, and the
       count must read 1 while A waits, 1 once it has ended and 2 after D.
       In the second phase A' is good and B' and C' fail. The count must
       stay at 0 while A' waits and read 2 once it has ended, and
       ``wd_alarm_o`` must rise within 174 ns of the end of the frame of
       A'. The other windows hold a good 64-byte frame 100 ns after their
       open. ``WD_STATUS`` is read after the close of C, 100 ns after each
       decision of B and C, 300 ns after the end of A and 300 ns after
       every other close, and must show both the rule's and the model's
       count. ``WD_ALARM`` must read 0 before each oldest window ends and
       name the stream after each alarm, and one stop must be injected for
       each alarm. Every frame must be judged on time. Each failed or empty
       window must be flagged once with one missing event that names its
       close, an empty window within 80 ns of its close and a failed one
       within 214 ns of the end of its frame, and no window that a step
       passed over may be named.
   * - ``top_wd_order_summary``
     - The stream of ``top_wd_order_three`` with a threshold of 4. Window Y
       gets a long frame with a bad FCS, and re-arming steps reach the
       empty window M1, the window G with a good 64-byte frame and the
       empty window M2. Their ends are known when the frame of Y fails,
       110 ns after the close of M2. In the first phase window k+1 is
       empty, so the miss of Y joins it and M1 in a run of 3, below the
       threshold. The count must read 1 while Y waits, and 1, 2, 3 and 0
       after Y and the windows N1 and N2 (empty) and N3 (good), with no
       alarm and no stop. In the second phase two empty windows come
       before Y', so the run reaches 4 at M1'. ``wd_alarm_o`` must rise
       within 40 ns of the flag of Y', one stop must be injected and the
       count must then read 1. In the third phase window X, after one empty
       window, gets a good long frame, and steps reach the empty window M3,
       the window G3, whose 64-byte frame ends after its close, and the
       window Z, whose frame fails 30 ns after its close. The frame of X
       ends 150 ns after that of Z, so Z joins the held ends of M3 and G3
       while X waits. The count must stay at 1 while X waits and read 1, 2,
       3 and 0 after X and the windows N4, N5 (empty) and N6 (good), with no
       alarm. The reads and the checks of verdicts, flags, events and stops
       are those of ``top_wd_order_three``.
   * - ``top_wd_commit_order``
     - Each case has a critical stream of its own with a period of 1,024 to
       1,060 ns and a window of 400 ns, with ``MAX_FRAME_LEN`` at 2,040 and
       injected stops enabled. Window k is the first that the stream's
       commit arms, and ``WD_ALARM`` and interrupt bit 2 are cleared 200 ns
       after its close. In case A, with a threshold of 2, window k holds a
       good 64-byte frame, window k+1 is empty and window k+2 gets a
       2,000-byte frame with a bad FCS and its delimiter 30 ns before the
       close. ``WD_CTRL_S`` is written again with the same value 150 ns
       after that close, and windows k+3 to k+5 hold a good 64-byte frame
       100 ns after their open. The miss of k+2 follows that of k+1 ahead
       of the commit's clear, so ``wd_alarm_o`` must rise within 40 ns of
       the flag of k+2, and the count must read 1 while k+2 waits, also
       after the commit, and 0 once it has ended. Case A is run again
       without the write as a control. In case B, with a threshold of 1,
       window k+1 gets a good 2,000-byte frame with its delimiter 30 ns
       before the close, window k+2 is empty and the same write follows its
       close. Once k+1 is satisfied the miss of k+2 reaches the threshold,
       so ``wd_alarm_o`` must rise within 174 ns of the end of the frame of
       k+1. In every case ``WD_ALARM`` must read 0 until the alarm and then
       name the stream, interrupt bit 2 must be set, and one stop carrying
       the stream and reason code 1 must be injected. Every frame must be
       judged on time, and each failed or empty window must be flagged once
       with one missing event, an empty window within 80 ns of its close
       and a failed one within 214 ns of the end of its frame.
       ``WD_STATUS`` is read 300 ns after every close, once the stream is
       armed, and 300 ns after the end of the long frame, and must show
       both the rule's and the model's count.
   * - ``top_wd_commit_config``
     - The stream of ``top_wd_commit_order`` with a threshold of 3. Window
       k+1 is empty, and ``WD_CTRL_S`` is written again with the same value
       300 ns after its close, when no window of the stream waits, so the
       count must read 0 right after the write's response. Window k+3 gets
       a 2,000-byte frame with a bad FCS, and a write 150 ns after its close
       lowers the threshold to 1. The miss of k+3 is judged by the
       threshold of 3 and may raise no alarm, and the empty window k+5 must
       raise it by the threshold of 1, within 40 ns of its flag. Windows k,
       k+2, k+4 and k+6 hold a good 64-byte frame. The reads and the checks
       of verdicts, flags, events and stops are those of
       ``top_wd_commit_order``.
   * - ``top_gate_long_open``
     - A list of ten 110 ns entries in which express queue 5 is shut in the
       last entry only. A frame of 600 stored bytes, followed by three of 64
       bytes, ends 150 ns before its gate opens, as it opens and 600 ns after.
       Each frame must start after an instant at which it was eligible by the
       fit of interface section 7.2 against the real close, and at most
       129.3 ns after the first such instant following its admission, which
       is taken as 400 ns after its Terminate.
   * - ``top_gate_step_hold``, ``top_gate_step_back``
     - A list of two 600 ns entries, gates 0F and gates F0 with hold, and
       preemptable frames of queue 0 waiting. A step of +50 us with
       ``HOLD_ADVANCE`` 0, or of -50 us with ``HOLD_ADVANCE`` 100, comes
       150 ns into entry 0. ``GATE_STATUS`` is read throughout and must show
       the model's gates and hold, which stay as they were from the step
       until the restart. Until hold is due in the restarted list, no
       fragment may end with an mCRC and the line may not idle for more than
       200 ns.
   * - ``top_class_change_order``
     - Egress port 1 sends a 1,518-byte frame of preemptable queue 2.
       ``QUEUE_PREEMPT`` is cleared 20 to 300 ns after its Start, and an
       88-byte frame of the same queue follows it from the same port. In each
       of eight rounds the later frame must start after the last fragment of
       the earlier one ends, and the scoreboard checks their order.
   * - ``top_class_order``
     - One ingress port maps every PCP to one queue of one egress port. A
       1,518-byte frame of the queue starts on the line in one class, the
       queue is moved to the other class between 20 and 300 ns after that
       start, and a frame of 88 bytes follows. Each frame must leave in the
       class of its selection, the later one only after the end of the
       earlier one, checked on the line and by the scoreboard's order. Four
       rounds in each direction, the later ones with random lengths, and a
       reset of the egress port while the later frame waits, after which the
       next frame of the queue must leave.
   * - ``top_class_random``
     - Every port sends to another at 70 % of line rate, on all eight
       queues by PCP, while ``QUEUE_PREEMPT`` of a random port is rewritten
       every 0.1 to 1.5 us. Order per ingress port and queue and every
       frame's delivery are checked by the scoreboard. The test fails when
       no frame left in the class its queue had before a write.

The rules below have no top-level test with an exact expected value.

* An interrupt event in the cycle its status bit is cleared, a frame
  outcome in the cycle its window's bound expires, and a verdict in the
  cycle its window retires. The cycle of the internal event cannot be
  placed from the ports.
* A write of ``WD_CTRL_S`` or ``SEQ_CTRL`` while frames of the stream are
  judged. The tests write these registers only between frames.
* A template written in the cycle an injected stop is requested.
* Enqueue and dequeue on one queue in one cycle, and a reference count set
  and decremented in one cycle, which the ports cannot aim at.
* Gate change requests while a change is pending are checked only through
  the register port (``regs_top_*``), not with traffic.

8 Gate-level simulation
=======================

``make gatesim`` runs the top-level testbench on the netlist that
``make synth-sl_tsn_switch`` writes to ``build/synth/sl_tsn_switch/netlist.v``,
with the ASAP7 RVT cell models and the RAM macro models of ``syn/models``.
The target fails when the netlist or a cell model is missing. It runs
outside CI, because the netlist takes 7 to 30 minutes to synthesize.

The simulator runs in four states with the cells' timing paths and checks
off, so the netlist is simulated with zero delay. No state is given a start
value, and the run is refused unless the control outputs are unknown before
the first reset. The define ``SL_GATE_NETLIST`` of ``dv/tb/sl_tb_netlist.f``
connects ``tb_top`` to the netlist's ports, in which every port array is
flattened with element 0 in the top bits. The testbench reaches the design
through its ports only, so nothing else changes. Synthesis drops the
design's assertions, so only the testbench's own checks apply.

Under the same define, every control output is checked on every edge of its
clock once its reset has first been released. An unknown bit fails the test
with the name of the output. The checked outputs are listed in the table
below.

.. list-table:: Outputs checked known after reset
   :header-rows: 1
   :widths: 60 40

   * - Outputs
     - Clock
   * - ``s_axil_awready_o``, ``s_axil_wready_o``, ``s_axil_bvalid_o``,
       ``s_axil_arready_o``, ``s_axil_rvalid_o``
     - Core
   * - ``irq_o``, ``wd_event_valid_o``, ``wd_alarm_o``, ``wd_missing_o``
     - Core
   * - ``xgmii_txc_o[p]``, ``xgmii_txd_o[p]``
     - Port p

The target makes two runs. The ``idle`` test resets the switch, sends no
traffic for ``GATESIM_IDLE_CYCLES`` core cycles (10,000), and reads
``PORT_STATUS`` and ``FREE_CELLS``. A run passes only when at least that
many core cycles were checked. The ``smoke`` test (``GATESIM_TEST``) then
sends frames end to end through the scoreboard as in section 2. Both runs
must end in ``TEST PASSED`` with no unknown output.

The results on the large build are given in the table below. The netlist
was written by ``make synth-sl_tsn_switch`` from the RTL of this release
and passed to the target with ``GATESIM_NETLIST``. The times are
wall-clock times of ``make gatesim`` with three simulator threads on a
shared machine, where this release's ``idle``, ``smoke``, ``resets`` and
``errors`` runs started together. In a separate run on an earlier release's netlist of
1,278,181 cells, the simulator's elaboration of the testbench and the
netlist alone took 34 s and 3.1 GB.

.. list-table:: Results of make gatesim, large build
   :header-rows: 1
   :widths: 16 14 35 35

   * - Run
     - Time
     - Cycles checked known
     - Result
   * - ``idle``
     - 118 s
     - 12,515 core, at least 4,887 of each port
     - Passed, 328 output bits unknown before reset
   * - ``smoke``
     - 145 s
     - 8,826 core, at least 3,446 of each port
     - Passed, 34 frames started, 0 errors

The small build's netlist of an earlier release, 737,359 cells, was
synthesized by the same flow
with ``make synth-sl_tsn_switch SYNTH_DEFINES='SL_RAM_MACROS SL_BUILD_SMALL'
SYNTH_DIR=build/synth_small`` in 418 s, and simulated with
``make gatesim GATESIM_BUILD=small`` and that netlist. The results are given
in the table below.

.. list-table:: Results of make gatesim, small build
   :header-rows: 1
   :widths: 16 14 35 35

   * - Run
     - Time
     - Cycles checked known
     - Result
   * - ``idle``
     - 40 s
     - 11,313 core, at least 4,417 of each port
     - Passed, 104 output bits unknown before reset
   * - ``smoke``
     - 60 s
     - 7,490 core, at least 2,924 of each port
     - Passed, 18 frames started, 0 errors

Four more tests were run on the large build's netlist, each by itself with
``make gatesim-test GATESIM_TEST=NAME`` and seed 1. ``resets`` and
``errors`` ran on the netlist of this release, and ``line_rate`` and
``multicast`` on that of an earlier release. They are listed in the table
below, and each passed with no unknown output.

.. list-table:: Further tests on the netlist, large build
   :header-rows: 1
   :widths: 16 14 35 35

   * - Test
     - Time
     - Cycles checked known
     - Frames
   * - ``line_rate``
     - 564 s
     - 38,062 core, at least 14,866 of each port
     - 960 started, 960 left
   * - ``multicast``
     - 658 s
     - 51,943 core, at least 20,288 of each port
     - 320 started, 1,049 left
   * - ``resets``
     - 324 s
     - 53,153 core, at least 20,760 of each port
     - 624 started, 593 left
   * - ``errors``
     - 256 s
     - 33,539 core, at least 13,099 of each port
     - 384 started, 121 left

9 Watchdog unit tests
=====================

The watchdog's own testbench (``dv/watchdog``) feeds ``sl_watchdog`` with
delimiter counts, judge requests and frame outcomes, and compares its
verdicts, flags, events, registers and stop requests with the testbench's
own model. Its tests and seeds are given in ``dv/watchdog/tests.list``.
The tests that check the count of consecutive misses in window order with
random windows are listed in the table below.

.. list-table:: Random tests of the miss count
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``wd_miss_order_random_large_s64``,
       ``wd_miss_order_random_large_s65``,
       ``wd_miss_order_random_large_s66``,
       ``wd_miss_order_random_small_s67``,
       ``wd_miss_order_random_small_s68``,
       ``wd_miss_order_random_small_s69``
     - Six streams with periods of 1,024 to 1,200 ns and windows of 200 to
       400 ns, four of them critical with thresholds 1 to 4, one not
       critical and one with threshold 0, over 48 windows each. A window
       holds a good frame known before its close, no frame, an on-time frame
       just before the close whose good or failed outcome comes 90 to 1,790
       ns after the close, two such frames on two ports, or a frame whose
       outcome never comes. Up to three windows of a stream wait at once and
       end in any order. The model applies each window's end in window order
       (interface section 9.6). Every alarm must rise, and its stop request
       come, within 120 ns of the moment that the count of its run becomes
       known, and no other may come. That is the latest end among the window
       at which the count reaches the threshold and every window back to the
       last satisfied one or the commit, so a run that follows a satisfied
       window alarms while an earlier window still waits. An alarm may
       share the stop request of an earlier one of its stream that has not
       left yet, as the interface allows one waiting request per stream.
       ``WD_ALARM`` is read and cleared after each rise. ``WD_STATUS`` is
       read whenever a stream has had no close or end for 300 ns. Every
       missing window must be flagged within 120 ns of its end. Three
       streams are committed again while a window waits, and every stream
       is stopped after its last window. The clear of each commit follows
       the windows closed before it, which count when they end, and a run
       that they complete alarms. Two of the streams then start again, and
       a re-arming step of about 1 ms lands in a gap of both while their
       last two windows wait. The count keeps its value across the step,
       the windows closed before it count in their places when they end,
       and the bound of a window still pending ends 2 us after the step.

The directed tests in the table below make several closed windows of one
stream wait for their outcomes at once. Each phase runs one critical stream
with a period of 1,024 ns and windows of 200 ns. A waiting window holds an
on-time frame stamped 10 ns before its close, and the other windows are
either good before their close or empty. Re-arming steps of about 1 ms come
about 200 ns after a close and restart the bound of every waiting window, so
a window can wait behind several later closes. Each outcome is then given
300 ns after a step of its own, in a gap with no close near it. After every
step and every outcome ``WD_STATUS`` must equal the count of the ends known
so far applied in window order, and ``WD_ALARM`` must name the stream
exactly when an alarm is due, and is then cleared. Every alarm must rise,
and its stop request come, within 120 ns of the moment that the count of its
run becomes known (interface section 9.6), and no other may come.

.. list-table:: Directed tests of the miss count's lists
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``wd_miss_order_three_large``,
       ``wd_miss_order_three_small``
     - Three windows of a stream wait together, with ends known at their
       close between them and behind the newest. Their outcomes come middle,
       newest, oldest (threshold 2), newest, middle, oldest (threshold 4)
       and middle, oldest, newest (threshold 3), with good and failed
       outcomes mixed, so that an end joined to the wrong window or lost
       changes the count or an alarm. Alarms come both while the oldest
       window still waits and at its outcome. A fourth phase decides the
       older of two waiting windows first and then the newer, which
       completes a run of four.
   * - ``wd_miss_order_summary_large``,
       ``wd_miss_order_summary_small``
     - A waiting window has misses on both sides of a good window held
       behind it: one on each side, two on each side, one before and two
       after, and two before and one after. It then ends missing or
       satisfied. In two more phases such uneven ends are held behind an
       older waiting window, and a newer waiting window is decided first, so
       that its end joins the misses after the good window while the older
       one still waits. Wherever the two sides differ, the threshold (2 to
       4) is chosen so that the misses of one side taken for those of the
       other would raise a false alarm, lose one, or change the count.

The directed tests in the table below commit a stream again while windows
that closed before the commit wait for their outcomes (interface sections
9.6 and 12). Each phase runs a stream of its own with a period of 1,024 ns
and windows of 200 ns. A waiting window holds an on-time frame stamped 10 ns
before its close, whose outcome comes 1,500 ns after the close unless given.
Each commit keeps the schedule and lands in the gap 150 ns or more after a
close. ``WD_STATUS`` is read before and right after every commit and after
each close and outcome, and must equal the model's count, in which the clear
of a commit follows every window that closed before it. The phase also
names each of these counts and each alarm's moment, which the model must
give too. Every alarm must rise, and its stop request come, within 120 ns of
that moment, and ``WD_ALARM`` must name the stream. Every missing window
must give one missing event with its close and one flag within 120 ns of
its end, and no other may come.

.. list-table:: Directed tests of a commit's clear
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``wd_commit_order_cases_large``,
       ``wd_commit_order_cases_small``
     - Case A, threshold 2: window k good, k+1 empty and k+2 waiting for a
       failure. The stream is committed about 150 ns after the close of
       k+2. The alarm must rise at the failure, ``WD_STATUS`` must read 1
       until then and 0 after it, and windows k+3 to k+5 are good. Case B,
       threshold 1: window k good, k+1 waiting for a good outcome 600 ns
       after the close of k+2, which is empty, and the commit about 150 ns
       after that close. The alarm must rise at the good outcome, and
       ``WD_STATUS`` must read 0. Both cases run again without the commit,
       where the alarm rises at the same moment and case B reads 1 after
       the outcome.
   * - ``wd_commit_order_config_large``,
       ``wd_commit_order_config_small``
     - Window 1 empty and window 2 waiting for a failure, then a commit
       with new settings, then windows 3 and 4 empty. The settings change
       from critical to not critical, from not critical to critical, from
       threshold 3 to 2 and from threshold 2 to 3. Each run of two misses
       must alarm exactly when the settings in force at its closes make
       it critical with a threshold of 2, at the failure for the first run
       and at the close of window 4 for the second.
   * - ``wd_commit_order_repeat_large``,
       ``wd_commit_order_repeat_small``
     - Two and three commits with no window between them, after window 1
       empty and window 2 waiting for a failure, clear the count once, and
       the run of 1 and 2 alarms at the failure. Two commits with the empty
       window 3 between them, the second before the failure: window 3
       counts between the two clears, so windows 4 and 5 alarm on their own
       at the close of 5. With threshold 1 and window 2 waiting for a good
       outcome, the run of window 3 between two commits must alarm at its
       close, while window 2 still waits. A stream with three misses and no
       window waiting must read 0 right after the write's response of a
       commit, and again after it is stopped. Last, eight more streams than
       the store has records close a window at one instant with pending
       frames, the stream under test closes 30 ns later with window 2
       waiting for a failure 1,850 ns after its close, and it is committed
       while its re-arm waits for a record, which the test confirms. The
       window must still complete the run and alarm at the failure.

The sweep test in the table below moves a commit one core cycle at a time
over 60 cycles, from 2.5 ns after the close of window 1 of a stream, or from
20 ns before the outcome of window 1 when it waits in the store. Each of its
600 runs takes one of 24 streams, starts it with a period of 1,024 ns and
windows of 200 ns, commits it again with one write of ``WD_CTRL_S`` at its
cycle, and stops it after window 3. Runs start 600 ns apart. ``WD_STATUS`` is read at
four or five quiet points of each run, and the count, the missing events
and flags, the alarms, the stop requests and ``WD_ALARM`` must match the
order model. The model takes window 1 as dropped when the commit's write
ends before the close delay has passed, and as counted ahead of the clear
when the write starts more than 20 ns after the later of that instant and
the last verdict that the close waits for. Between the two it accepts either
result, but the run must match one of them in every check. The test also counts where each commit finds
its stream in the service engine, and fails if no commit finds the re-arm
waiting, in the pick or in any stage, a record being linked, an owed clear
in the pick or in stages 0, 2 or 4, a decided record in the pick, or a
direct clear.

.. list-table:: Commit sweep test
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``wd_commit_sweep_large``,
       ``wd_commit_sweep_small``
     - Ten kinds of run, 60 of each. Window 1 empty after an empty window
       (threshold 2). Window 1 good after a good window (threshold 1).
       Window 1 with a frame stamped 10 ns before its close that fails or
       turns good 1,500 ns later (threshold 1). Window 1 empty while window
       0 waits for a failure (threshold 2). The same committed twice, 0 to
       7 cycles after the first write's response, first not critical with
       threshold 0, then critical with threshold 1. The commit swept
       across the failure or good outcome of window 1, 250 ns after its
       close, and once more with window 0 waiting for a failure and two
       commits, the second not critical with threshold 3. Last, window 1
       empty while twelve lower streams close a good window at the same
       instant, so that its re-arm waits behind theirs. In each kind window
       2 is empty, and must count after the clear by the settings of the
       last commit.

10 Scheduler unit tests
=======================

The scheduler's own testbench (``dv/egress_sched``) drives
``sl_egress_sched`` with the core time, the queue and reader state and
register accesses. At every core cycle it compares the gate state, the
current entry and hold of every port with its model of interface section
7.2. The state after a clock edge must be one that the lists pass through
between the time of that edge and that of the fifth edge before it, or up
to 25 ns earlier after an entry shorter than 40 ns. Its tests and seeds are
given in ``dv/egress_sched/tests.list``. The tests that place list changes
against the entries of the running list are listed in the table below.

.. list-table:: Tests of list changes
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``sched_cut_place_large``,
       ``sched_cut_place_small``
     - Every port runs its own chain of list changes for 400,000 core
       cycles, each new list becoming the old list of the next change.
       Lists have 1 to 16 entries of zero length, 1 to 39 ns, 40 to 300 ns
       or 600 to 1,500 ns, with random gates and hold, and cycles that end
       after the last entry or cut it. ``HOLD_ADVANCE`` is 0 to 270 ns per
       port. Before each request the test picks a change time and a request
       time in the old list, so that the change time falls in the entry
       running at the request, the next one, the second next or a later
       one. It lies on an entry end, within 6 ns of one, less than 40 ns
       into the entry it cuts, or inside it. A quarter of the changes take
       their time from the request plus 512 ns with a base in the past, and
       a quarter are requested as soon as the previous change is no longer
       pending, after a list that begins with short entries. Entry 0 of the
       new list gets gates that no old entry shows from the request to the
       change time. The gate state must pass from the old list to that entry
       never before the change time and at most 5 core cycles after it, or
       15 after an entry shorter than 40 ns, with no other state between,
       and then stay until the entry ends. Every edge of hold from 300 ns
       before the change time to 40 ns after it, with hold steady for 50 ns
       before the edge and 40 ns after it, is checked the same way.
       Where both lists keep queue 7 open in every entry, an express frame
       that cannot end before the change time is queued 80 to 400 ns ahead
       of it and must not be dequeued before it. Each case of the table
       below must be reached, and the counts are printed.
   * - ``sched_cut_paced_large``,
       ``sched_cut_paced_small``
     - The same with nonzero entries of 13 ns or more (``+short_min=13``)
       and no entry of zero length (``+zero_entries=0``), so that no run of
       entries is shorter than the five core cycles in which the walker
       places an entry

The cases that each of these tests must reach are listed in the table
below. The slot of the change time is counted from the entry running at
the request.

.. list-table:: Cases of list changes
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Reached when
   * - Slot
     - The change time falls in the running entry, the next one, the second
       next one or a later one, each counted apart
   * - Entry end
     - The change time equals the end of an entry of the old list, so the
       entry that starts there never runs
   * - Same cycle
     - The change time differs from an entry end but falls in the same core
       cycle, so the window would advance in that cycle
   * - Refill
     - The request comes less than 400 ns after the previous change time
   * - Short entries
     - The cut entry, the entry before it or the first new entry is shorter
       than 40 ns, each counted apart
   * - Single entry
     - The old list or the new list has a single entry, each counted apart
   * - Hold
     - Hold bits of the entry that runs up to the change time and of the
       first new entry, all four combinations
   * - Time from the request
     - The change time is the first cycle start at or after the request
       plus 512 ns
   * - Held frame
     - An express frame held back by the change time is dequeued after it

Two rules of the model are widened in these tests because their lists have
runs of short entries. A change up to 40 ns after the end of an entry
shorter than 40 ns may come 25 ns later, and a gate open in the whole window
is judged against either the window or its real close for 150 ns after an
entry begins (75 ns in the other tests), as eight lookups take 120 ns.
Entries of zero length carry no hold bit, since section 7.2 does not say
whether hold looks ahead to one.
