.. ============================================================================
.. protocols.rst: model-checked preemption and sequence recovery
.. ============================================================================

===============================
Protocol models and their rules
===============================

1 Design
========

Two protocols of sl_tsn_switch are checked in Murphi before their RTL is
written: the fragment protocol between a transmit MAC (``sl_tx_mac``) and a
receive MAC (``sl_rx_mac``), and the read-modify-write pipeline of the
sequence unit (``sl_seq_unit``) in the enqueue pipeline. The models are
``model/preemption.m`` and ``model/recovery.m``. ``make model`` builds them
with rumur, compiles each verifier with ``cc -O2 -mcx16`` and runs it into
``build/model/``. The target installs the ``rumur`` package when the program
is missing, and fails when a model reports an error, a deadlock or a liveness
failure, gives no state count, or runs past 300 s. It is not part of CI.

The rules that the models forced are given in sections 2.4 and 3.4. They
complete sections 4.3, 6.3 and 8.3 of the interface specification, which
leaves reassembly and recovery unbuilt in this release.

2 Preemption fragment protocol
==============================

2.1 Model
---------

The transmitter sends preemptable frames as a start fragment and zero or more
continuation fragments, with express frames between fragments. Every fragment
carries its frame id and index as data, the frame count and fragment count of
its delimiters (modulo 4), and a flag that it ends with the FCS rather than
the mCRC. The transmitter may end any fragment, which covers every legal cut
point that the 64-byte minimum allows. The link is a FIFO of two messages.
A fault budget allows one corruption (bad mCRC, CRC or XGMII error), one loss
of a whole message (its Start character corrupted), one transmitter reset and
one receiver reset, each at any point.

The receiver keeps one reassembly context and passes express frames straight
through. The running CRC is modelled by its effect: a fragment's mCRC or FCS
matches only when the held fragments and the new one are the leading
fragments of one frame in order, and the FCS form matches only on that
frame's last fragment.

The sizes are listed below.

.. list-table:: Preemption model size
   :header-rows: 1

   * - Parameter
     - Value
   * - Preemptable frames
     - 5 (frame count wraps once)
   * - Express frames
     - 2
   * - Fragments per frame
     - 1 to 5 (fragment count wraps once)
   * - Messages in flight
     - 2
   * - Faults
     - 1 corruption, 1 loss, 1 reset of each MAC

A second configuration (2 preemptable frames of up to 6 fragments, 1 express
frame, 4 losses, no other fault) is run twice: with the running CRC it must
pass, and with a receiver that relies on the counts alone it must find a
damaged frame delivered.

2.2 Properties
--------------

The properties below are checked in every reachable state or at the end of
traffic.

.. list-table:: Preemption properties
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Check
   * - Data
     - A delivered frame was sent whole by the transmitter, has no lost,
       corrupted or truncated fragment and was not cut by a reset.
   * - Exclusive
     - Every frame is delivered at most once and counted at most once, never
       both.
   * - Order
     - Preemptable frames are delivered in the order sent, and so are express
       frames.
   * - Drop and count
     - At the end of traffic, every frame whose start fragment was received is
       delivered, counted or still held in the open reassembly. Every frame
       sent without a fault is delivered. Every corrupted express frame is
       counted.
   * - Deadlock
     - Some rule can always fire until traffic has ended, and while frames
       remain to be sent the receiver can always return to idle.

2.3 Result
----------

The results of ``make model`` on eight threads are listed below. The whole
target takes about 2 min 20 s.

.. list-table:: Preemption results
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Verifier time
     - Result
   * - Main configuration
     - 5,016,045
     - 10,951,015
     - 16 s plus the liveness pass
     - pass
   * - Four losses, running CRC
     - 4,978
     - 10,880
     - below 1 s
     - pass
   * - Four losses, counts only
     - 2,447
     - 4,789
     - below 1 s
     - damaged frame delivered, as expected

Reachable outcomes are confirmed by cover properties: a frame held open at
the end of traffic, a frame with a lost start left uncounted, and a
fragment count that wraps to 0 within one frame.

The frame count and fragment count detect one to three consecutive lost
fragments and any start or continuation that arrives out of place. Four
consecutive lost continuation fragments, or a lost tail followed by three
lost frames and a lost start, bring the counts back to the expected values.
The counts-only run delivers such a frame. The mCRC of the next fragment and
the FCS of the last one cover every byte from the start of the frame, so they
catch it, and the frame is dropped and counted.

2.4 Receiver rules
------------------

The receive MAC has four states: idle, assembling (frame count, expected
fragment count), discarding (frame count) and resynchronizing, which is
entered at reset. Express frames never change the state. A good express frame
is delivered and a bad one is counted under reason 1. A start fragment is
taken in every state. The actions on each fragment are listed below. "Count"
means one frame counted under reason 1 (``DROP_FRAME_ERR``).

.. list-table:: Receiver actions
   :header-rows: 1
   :widths: 22 34 44

   * - State
     - Fragment
     - Action
   * - Any
     - Start, FCS matches
     - Abandon and count an open reassembly, deliver the frame, go idle
   * - Any
     - Start, mCRC matches
     - Abandon and count an open reassembly, open a new one with the
       fragment's frame count, expect fragment count 1
   * - Any
     - Start, neither matches or XGMII error
     - Abandon and count an open reassembly, count the frame, discard its
       frame count
   * - Assembling
     - Continuation, both counts expected, mCRC matches
     - Append, advance the expected fragment count
   * - Assembling
     - Continuation, both counts expected, FCS matches
     - Deliver the frame, go idle
   * - Assembling
     - Continuation, both counts expected, neither matches or XGMII error
     - Count the frame, discard its frame count
   * - Assembling
     - Continuation, same frame count, other fragment count
     - Count the frame, discard its frame count
   * - Assembling
     - Continuation, other frame count
     - Count the open frame and the new one, discard the new frame count
   * - Idle
     - Continuation
     - Count the frame, discard its frame count
   * - Discarding
     - Continuation, same frame count
     - Drop without a count
   * - Discarding
     - Continuation, other frame count
     - Count the frame, discard the new frame count
   * - Resynchronizing
     - Continuation
     - Drop without a count, discard its frame count

The other rules are as follows.

* The last fragment is recognized by its trailer matching the FCS. A trailer
  that matches neither the mCRC nor the FCS is a CRC error of the fragment.
* A receiver reset with a reassembly open drops that frame and counts it once
  under reason 1, as for any frame cut by a reset of its ingress port. The
  continuations that follow are dropped without a count until the next start.
* A transmitter reset truncates the fragment on the wire, abandons the frame
  in progress for good and restarts the frame count at 0.
* A reassembly has no timeout. A frame abandoned by the transmitter stays open
  until the next start fragment or a receiver reset, which then count it. It
  holds at most one frame's cells.
* A frame whose start fragment was lost is counted once when its
  continuations reach an idle receiver or one discarding another frame count.
  It is not counted when they reach a receiver that is resynchronizing or
  discarding the same frame count. This is the only loss that is not counted.

3 Sequence recovery pipeline
============================

3.1 Model
---------

The recovery state of a stream is the latest accepted sequence number and a
history bit per sequence number behind it, bit 0 standing for the latest. A
frame with signed distance d from the latest (modulo the sequence space) is
judged as follows.

.. list-table:: Recovery decisions
   :header-rows: 1
   :widths: 30 40 30

   * - Condition
     - Decision
     - Counter incremented
   * - Stream timed out
     - Accept, restart the history at this number
     - none
   * - ``|d| >= history length``
     - Discard (rogue)
     - rogue
   * - ``d <= 0``, history bit set
     - Discard (duplicate)
     - duplicate
   * - ``d <= 0``, history bit clear
     - Accept, set the bit
     - out-of-order
   * - ``d = 1``
     - Accept, shift the history by 1
     - none
   * - ``d > 1``
     - Accept, shift the history by d
     - out-of-order

The pipeline is modelled cycle by cycle. One frame per cycle enters stage 1
in enqueue order, which reads the stream's entry from the 1R1W state RAM.
Stage 2 selects the state, judges the frame and updates the stream's timer.
Stage 3 writes the new state back. A write-back register holds the entry
written in the previous cycle. A read of the entry that is written in the
same cycle returns an undefined value, as the RAM does, and the RAM is
undefined after reset, so any use of such a value is an error. Every frame
is also judged by a sequential reference in stage-2 order, with its own
timers and the same tick.

The sizes are listed below.

.. list-table:: Recovery model size
   :header-rows: 1

   * - Parameter
     - Model
     - Design
   * - Sequence number
     - 3 bits, wrapping
     - 16 bits
   * - History length
     - 4
     - up to 32
   * - Streams
     - 2, the second limited to sequence numbers 0 and 1
     - 64 or 256
   * - Reset timeout
     - 2 ticks
     - set per design
   * - Input per cycle
     - idle or any frame, tick or no tick
     - one frame end per cycle

3.2 Properties
--------------

The properties below are checked in every cycle.

.. list-table:: Recovery properties
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Check
   * - Data
     - Every frame gets the same decision class as the sequential reference,
       so the same accept or discard and the same counter increment.
   * - Exclusive
     - No sequence number is accepted twice while it is within the history
       since the last reset of the stream, checked against a record of
       accepted numbers kept apart from the history bits.
   * - Order
     - Holds by construction, since the pipeline has one frame per stage and
       no stall. The reference judges the frames in the same order, so any
       reordering would show as a different decision.
   * - Defined state
     - No stage uses the undefined RAM data of a same-cycle write or of a
       stream that never took a frame.
   * - Deadlock
     - The pipeline takes a new frame in every cycle and never stalls.

3.3 Result
----------

The run of ``make model`` explored 3,421,825 states and fired 75,280,150
rules in 109 s, with no error.

3.4 Pipeline rules
------------------

The rules below were forced by the model.

* The pipeline never stalls. Both replicas of a frame, in consecutive cycles
  or as two frame ends taken in one cycle, enter in enqueue order one cycle
  apart.
* Stage 2 takes the stream's state from stage 3 when stage 3 holds a frame of
  the same stream, else from the write-back register when it holds the same
  stream, else from the RAM read.
* Stage 3 writes the entry for every judged frame, discarded ones included,
  so that the bypass never depends on the decision.
* The timer of every stream is a saturating age count in flops, advanced by
  the tick and cleared by stage 2 when it accepts a frame. The next frame of
  the stream therefore sees the restarted timer without forwarding.
* A frame in stage 2 is judged on the age before the tick of its own cycle.
  An accepted frame restarts the age, and a tick in the same cycle then counts
  toward the next timeout.
* Only accepted frames restart the timer. Duplicates and rogue frames do not.
* A timed-out stream does not read its stored state. Its next frame is
  accepted and starts a new history at its own number, whatever the wrap.
* The distance is taken modulo the sequence space, so a wrap needs no special
  case, also when it coincides with a reset.
* A frame dropped under reasons 1 to 4 passes the sequence unit without
  changing the recovery state, so that a corrupted replica never makes the good
  one a duplicate.

3.5 Left out
------------

The recovery model does not keep the counters, since their increments follow
from the decision class that is checked for every frame. It does not model
configuration writes to a stream, sequence generation or lost-frame counting.
The preemption model leaves out byte lengths, the delimiter byte values, lane
positions, hold and emergency stops, and a CRC collision of a damaged frame,
which the running CRC misses with probability 2^-32. A corruption keeps the
delimiter codes intact. More than one fault of a kind is checked only for
losses, in the four-loss configuration.

4 Test cases
============

Every counterexample met while the rules were decided is a test case for the
RTL. The cases are listed below with their expected behaviour.

.. list-table:: Test cases from the models
   :header-rows: 1
   :widths: 6 44 50

   * - Id
     - Case
     - Expected behaviour
   * - P1
     - Start fragment lost, its continuation arrives at an idle receiver
     - Continuation dropped, frame counted once under reason 1
   * - P2
     - Start fragment with a CRC error, followed by its continuations
     - Frame counted once, the continuations dropped without a count
   * - P3
     - Transmitter reset in mid-frame, then a start fragment of the next
       frame (frame count 0) during the reassembly
     - Open frame counted once, the new frame delivered
   * - P4
     - One continuation fragment lost, the next arrives with a fragment
       count one too high
     - Frame counted once, its later fragments dropped without a count
   * - P5
     - While the receiver discards a frame, a continuation of another frame
       count arrives after a lost start
     - New frame counted once, its later fragments dropped without a count
   * - P6
     - Continuation fragment with an mCRC error, followed by the next
       fragment of the frame
     - Frame counted once, never delivered
   * - P7
     - Transmitter reset in mid-frame and the next start fragment lost, so a
       continuation of another frame count arrives during the reassembly
     - Both frames counted once each
   * - P8
     - Four consecutive continuation fragments lost, the fifth carries the
       expected fragment count
     - mCRC or FCS error, frame counted once, never delivered
   * - S1
     - Two frames of one stream in consecutive cycles, the first the first
       frame of the stream
     - Second frame judged on the state from stage 3
   * - S2
     - Two frames of one stream with one idle cycle between them
     - Second frame judged on the write-back register, never on the RAM read
       of the same-cycle write
   * - S3
     - Both replicas of one sequence number as the first two frames after a
       reset or a timeout, in consecutive cycles
     - First accepted with a new history, second discarded as a duplicate

Test P8 needs a frame of at least six fragments, so a frame of at least 384
bytes cut at every legal point.
