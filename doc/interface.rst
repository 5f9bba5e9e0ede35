.. ============================================================================
.. interface.rst: ports, frame formats, behaviour and registers
.. ============================================================================

=====================================
sl_tsn_switch interface specification
=====================================

1 Design
========

sl_tsn_switch is a shared-buffer, store-and-forward Ethernet switch with eight
10 Gb/s ports in its large build and four in its small build. Each port has a
receive and a transmit MAC in its own 156.25 MHz clock domain behind a 64-bit
XGMII-class interface. Classification, the arrival watchdog, the cell
buffer, the queues, the sequence unit and the egress scheduler run in one
400 MHz core domain. Frames are stored as linked lists of 32-byte cells and
leave from eight queues per egress port, under time-aware gate lists, with
preemptable traffic sent as fragments. Emergency stops bypass the buffer and
every queue. Software reaches the block through an AXI4-Lite slave on the
core clock.

This document specifies what is seen at the ports and in the registers. It is
the reference for the transaction-level model of the testbench. The features
of a release that are not built yet are listed with the known issues.

The two builds are selected by the define ``SL_BUILD_SMALL`` and differ only
in the sizes below.

.. list-table:: Build sizes
   :header-rows: 1

   * - Parameter
     - Large build
     - Small build
   * - Ports (``NumPorts``)
     - 8
     - 4
   * - Streams (``NumStreams``)
     - 256
     - 64
   * - Buffer cells of 32 bytes (``NumCells``)
     - 8,192 (256 KiB)
     - 2,048 (64 KiB)
   * - Queues per egress port
     - 8
     - 8
   * - Descriptors per queue (``DescPerQueue``)
     - 64
     - 32

2 Clocks and resets
===================

2.1 Domains
-----------

The block has one core domain (``clk_core_i``, 400 MHz) and one domain per
port (``port_clk_i[p]``, 156.25 MHz within 100 ppm). The port clocks are
asynchronous to the core and to each other. The AXI4-Lite port, the time
input, the interrupt and the watchdog outputs belong to the core domain. The
XGMII signals of a port belong to that port's domain.

2.2 Resets
----------

Every reset input is active low, asserted asynchronously and released
synchronously inside its domain two clock edges later. All control state is
reset. RAM contents are not reset and are never read before they are
written.

A port is up when its reset is released, the core reset is released, and every
crossing between the port and the core has reconnected. ``PORT_STATUS`` shows
which ports are up. A port is down for at least 8 core cycles after either
side's reset.

The effect of each reset alone is listed in the table below.

.. list-table:: Reset of one domain alone
   :header-rows: 1
   :widths: 20 80

   * - Reset
     - Effect
   * - Port p
     - The port's MACs stop at once and its transmit output is idle. A
       frame from port p that the core was storing when the port went down
       is dropped and counted under reason 1 (frame error) for port p. The
       frames in the port's receive crossing are discarded and counted the
       same way, and a frame still in the receive MAC is counted by the rule
       of section 6.4. Every frame queued for port p when the core sees the
       port go down is flushed and counted under reason 7 (port down) once
       per queued copy, however short the reset (section 6.3). Frames still
       arriving for port p are counted the same way until the port is up
       again. A frame that the core was reading for
       port p is abandoned and counted under reason 7. The frames held in the
       port's transmit crossings (at most eight cells per class) and a frame
       cut on its transmit line are lost and counted under reason 7 by the
       rule of section 6.4. The port takes no frame until it is up again, and
       then only from the next frame start on the wire. Other ports are not
       affected.
   * - Core
     - Every port discards received frames and sends idle. All queues,
       counters, tables and registers return to their reset values. No
       emergency stop is forwarded while the core is in reset. After the core
       reset ends, each port comes up once its crossings have reconnected.

No port accepts a transfer while the logic behind it is in reset: XGMII
receive data is ignored, the AXI port holds ``s_axil_awready_o``,
``s_axil_wready_o`` and ``s_axil_arready_o`` low, and no response is given.
The first AXI access in the cycle after the core reset ends is served
normally.

3 Top-level ports
=================

Per-port signals are unpacked arrays indexed by port. Types are those of the
package ``sl_pkg``. The ports are listed in the table below.

.. list-table:: Top-level ports
   :header-rows: 1
   :widths: 25 8 12 55

   * - Signal
     - Dir
     - Domain
     - Description
   * - ``clk_core_i``
     - in
     -
     - Core clock, 400 MHz
   * - ``rst_core_n_i``
     - in
     - async
     - Core reset
   * - ``port_clk_i[P]``
     - in
     -
     - Port clocks, 156.25 MHz
   * - ``port_rst_n_i[P]``
     - in
     - async
     - Port resets
   * - ``xgmii_rxd_i[P]`` (64), ``xgmii_rxc_i[P]`` (8)
     - in
     - port
     - Receive data and control. Lane 0 (bits 7:0, control bit 0) is first
       on the wire.
   * - ``xgmii_txd_o[P]``, ``xgmii_txc_o[P]``
     - out
     - port
     - Transmit data and control, same lane order
   * - ``s_axil_*``
     - 
     - core
     - AXI4-Lite slave, 20-bit byte address, 32-bit data (section 13)
   * - ``ptp_time_i``
     - in
     - core
     - Time from the time-sync block (``sl_time_t``, 64-bit ns and 16-bit
       fraction), presented every core cycle
   * - ``ptp_time_valid_i``
     - in
     - core
     - Time is valid
   * - ``irq_o``
     - out
     - core
     - Level interrupt, OR of the enabled status bits
   * - ``wd_event_valid_o``, ``wd_event_o``
     - out
     - core
     - Watchdog events (``sl_wd_event_t``), at most one per cycle, no
       backpressure (section 9.5)
   * - ``wd_alarm_o``
     - out
     - core
     - A critical stream reached its miss threshold, held until
       ``WD_ALARM`` is cleared (section 9.6)
   * - ``wd_missing_o[NumStreams]``
     - out
     - core
     - One-cycle pulse per stream in the cycle its window is declared
       missing (section 9.3)

4 Frame formats
===============

4.1 XGMII framing
-----------------

A frame starts with the Start character (0xFB, control) in lane 0 or lane 4,
six preamble bytes of 0x55 and a delimiter byte, then the frame from the
destination address to the FCS, then the Terminate character (0xFD, control)
in any lane. Idle (0x07, control) fills every other lane. The Error character
(0xFE, control) inside a frame, or any other control character inside a
frame, makes the frame an XGMII error. The FCS is the Ethernet CRC-32 over
the frame from the destination address to the last byte before the FCS.

After the delimiter, a frame ends at the first control character other than
Error. In the preamble and the delimiter, a control character other than
Terminate counts as an Error character, and the frame goes on. A Terminate
there ends the frame before its first byte. Such a frame is an express frame
with an XGMII error and a void header record, stamped with the time at which
its delimiter byte would have arrived. A word starts at most one frame, so a
Start in lane 4 begins no frame when lane 0 of the same word holds a Start.

The delimiter byte, in preamble position 7, gives the kind of frame.

.. list-table:: Delimiter codes
   :header-rows: 1

   * - Kind
     - Position 7
     - Position 6
   * - Express frame
     - 0xD5
     - 0x55
   * - Preemptable start fragment, frame count 0 to 3
     - 0xE6, 0x4C, 0x7F, 0xB3
     - 0x55
   * - Continuation fragment, frame count 0 to 3
     - 0x61, 0x52, 0x9E, 0x2A
     - fragment count 0 to 3: 0xE6, 0x4C, 0x7F, 0xB3

4.2 Redundancy tag
------------------

Stream frames may carry a redundancy tag of six bytes. It follows the VLAN
tag when the frame has one (bytes 16 to 21) and the source address otherwise
(bytes 12 to 17). A VLAN tag has the TPID 0x8100. All fields are big-endian.

.. list-table:: Redundancy tag
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 1
     - EtherType 0x88B5
   * - 2 to 3
     - Stream handle
   * - 4 to 5
     - Sequence number

The receive MAC removes the tag, so stored frames never contain it. The
transmit MAC inserts it where the stream's tag mask names the egress port,
with the stream index as handle and the frame's sequence number
(section 11.1).

4.3 Fragment marking
--------------------

Preemptable traffic is sent as fragments. The first fragment of a frame
carries a start delimiter with the frame count (the frame number modulo 4),
and each later fragment carries a continuation delimiter with the same frame
count and a fragment count (1 for the first continuation, then incrementing
modulo 4). Every fragment but the last ends with an mCRC instead of the FCS.
The mCRC is the CRC-32 register over all frame bytes sent so far in the frame,
complemented as for an FCS and then XORed with 0x0000FFFF. It is sent in the
byte order of the FCS, so its first two bytes on the wire are those of the FCS
inverted and its last two are those of the FCS. The last fragment ends with
the normal FCS of the whole frame. Every fragment except the last holds at
least 64 bytes counting its mCRC, and the last holds at least 64 bytes
counting its FCS, so a frame shorter than 124 bytes on the wire is never
split. The minimum fragment is fixed at 64 bytes.

The transmit MAC sends every preemptable frame with a start delimiter, split
or not. It cuts a fragment only after a whole 8-byte word of the frame
(counted after tag insertion and padding) and only where at least 60 frame
bytes remain, so every fragment but the last carries a multiple of 8 frame
bytes, at least 64, and the last at least 60. The frame count is 0 after a
reset of the port and advances with every preemptable frame.

Neither the redundancy tag nor the fragment marking claims conformance to a
public standard.

4.4 Emergency-stop frames
-------------------------

A frame whose destination address equals ``ESTOP_DA`` while
``ESTOP_CTRL.enable`` is set is an emergency stop. Its DA is complete in the
first or second XGMII data word. It is always an express frame, never enters
the buffer or the queues, and is forwarded by the emergency-stop path
(section 10). Each stop whose end reaches the core is counted in
``ESTOP_RECEIVED``, so a stop cut by a reset of its ingress port may not be.

5 Reception
===========

5.1 Checks
----------

The wire length of a frame runs from the destination address to the FCS
inclusive, redundancy tag included. Each frame is checked as it arrives, and
the first error that applies in the order below decides how it is counted.

.. list-table:: Receive errors, in order of precedence
   :header-rows: 1

   * - Error
     - Condition
   * - XGMII error
     - Error or unexpected control character between Start and Terminate
   * - CRC error
     - FCS does not match
   * - Runt
     - Wire length below 64 bytes
   * - Oversize
     - Wire length above ``MAX_FRAME_LEN``
   * - Fragment
     - A fragment out of place by the reassembly rules (section 5.2), or an
       mCRC that matches neither form
   * - Overflow
     - The receive crossing or the buffer could not take the frame

The stored frame runs from the destination address to the byte before the
FCS with any redundancy tag removed. Its length is the frame's length in every
counter and in the cell count, ``cells = ceil(length / 32)``. A frame with an
XGMII error, an oversize, a fragment error or a cell that found the buffer full
adds between 0 and its wire length less the FCS to ``RX_BYTES``.

5.2 Reassembly
--------------

The receive MAC keeps one reassembly of a preemptable frame per port, and
express frames pass between its fragments with their own records. The start
fragment opens a reassembly, each continuation with the expected frame count
and fragment count is appended, and the fragment whose trailer matches the FCS
of the whole frame ends it. A fragment whose trailer matches the running mCRC
is followed by more fragments. The full rule table, with its outcome for every
fragment out of place, is in the protocol models (``doc/protocols.rst``,
section 2.4). A frame that the rules count is dropped under reason 1, and a
reassembly has no timeout. The receiver rules that the models leave open are
listed below.

* When the port's link drops, as at a reset, the receiver resynchronizes.
  Express frames never change its state.
* A start fragment whose DA equals ``ESTOP_DA`` is an ordinary preemptable
  frame, never an emergency stop.
* A continuation whose preamble byte 6 is not a fragment count code has an
  unexpected count, and is also an XGMII error.
* A fragment shorter than 64 bytes with its mCRC or FCS is a fragment error,
  except a start fragment that ends with the FCS, which is a whole frame and
  falls under the runt rule.
* ``MAX_FRAME_LEN`` applies to the running wire length of the frame, from the
  DA to the trailer without the mCRCs. A frame that exceeds it at an mCRC is
  counted there as oversize.
* The frame end of a frame that ends with an error carries the first of
  XGMII error, CRC error (a trailer that matches neither form), runt,
  oversize and fragment error (a frame abandoned by a start fragment or a
  count mismatch, an orphan continuation, a short fragment) that applies.

A reassembled frame has one header record, sent from its start fragment, and
is stored as one frame whose length is the sum of its fragments' stored
bytes. Continuations produce no record. A continuation that the rules drop
without a count reaches the core as nothing at all.

5.3 Receive cell crossing
-------------------------

Each port passes its cells to the core through a crossing of 16 cells, which
its express and preemptable cells share, and its header records through a
crossing of eight records. The buffer writer in the core drains the cell
crossings of all ports.

An express frame or a counted orphan continuation needs one free slot in the
cell crossing at its first word, and a start fragment needs two. The receive
MAC counts as used every cell in the crossing, the cells that it holds for
the crossing (at most two) and one slot for every frame open in the cell
path, two for a start fragment until its first cell has entered. The port
sees a slot come free three port cycles and one core cycle after the core has
taken the cell. A frame that finds no room is refused. It is counted in
``RX_FRAMES`` and under reason 2 (overflow) for its port, whatever other
errors it has, because it is refused before its checks end. Its
continuations are dropped with it and counted no further. A refused frame
adds nothing to ``RX_BYTES``. A frame whose later cell finds no room is cut
and counted under reason 2 at its end.

The writer stores one cell per core cycle for all ports together. The table
below compares that rate with the cells that eight ports bring at line rate,
with a gap of 12 bytes on average.

.. list-table:: Receive cell rate at line rate
   :header-rows: 1

   * - Wire length
     - Cells per frame
     - Time per frame
     - Cells per core cycle, eight ports
   * - 64 bytes
     - 2
     - 67.2 ns
     - 0.60
   * - 69 bytes (densest)
     - 3
     - 71.2 ns
     - 0.84
   * - 1518 bytes
     - 48
     - 1230.4 ns
     - 0.78

Preemption adds a preamble, a gap and an mCRC to every continuation and no
cell, so it lowers the rate.

The writer takes a port's next cell in every core cycle in which each of the
port's two writer contexts holds fewer than two staged cells and neither owes
the completion of a frame cut by a port reset. While the core sees the port
down, every cell is taken and discarded. A staged cell waits for the
conditions in the table below.

.. list-table:: Waits of a staged cell
   :header-rows: 1
   :widths: 45 55

   * - Condition
     - Wait
   * - The write port is shared by 16 contexts in round-robin order
     - At most 15 cycles
   * - A cell of the same bank is read in that cycle
     - One cycle per read
   * - The frame's first cell needs a cell allocated, and the contexts that
       write a cell and need its successor take the one allocation of a cycle
       first
     - One cycle per such write
   * - A last cell needs the completion path to take its completion
     - As long as an earlier completion is held (below)

Completions leave the writer one per cycle through a queue of two to the
queue manager. The queue manager holds a completion until the frame's
classification result has arrived, until two of the eight slots of the
release queue are free, and for a cycle in which the sequence unit's
registers are accessed. A frame whose header record was lost, a frame cut by
a port reset and a frame whose port has gone down need no result. While a
completion is held, every context whose next cell is a last cell waits, and
every other cell is still stored.

A crossing fills only while the core takes none of its port's cells. With
express frames alone, a frame is refused when 15 cells are unread in the
port's view and the MAC holds a cell for the crossing. The core must then
have held the port back for the time in which the port delivers those
cells, at least 300 ns (120 core cycles) at line rate, reached with frames
of 69 bytes, and about 500 ns with frames of 64 bytes.

The writer's rate exceeds every load in the table above, so the round robin,
the banks and the allocation hold a port back only briefly. A hold of that
length can come from the completion path. Frames that the queue manager drops and
frames flushed from the queues of a port that has gone down share the
release queue, and a flush read is issued in every cycle in which the queue
has room. While the queues of a down port holding long frames are flushed,
the queue manager therefore takes a completion only as fast as the release
walker frees those frames' cells. A port that receives short frames at line
rate meanwhile can fill its crossing, and its frames can be refused while the
flush lasts.

5.4 Timestamps
--------------

Each frame is stamped with the time of its delimiter byte (section 8.3).

6 Forwarding
============

6.1 Stream identification
-------------------------

A frame is a stream frame when either of the following holds:

* It carries a redundancy tag whose handle is below ``NumStreams`` and names a
  stream whose forwarding entry is valid (``FWD_CTRL.valid``).
* It carries no redundancy tag, and its key {DA, VID} matches a key
  installed for a stream whose forwarding entry is valid. VID is the VLAN
  identifier, or 0 for a frame without a VLAN tag (section 4.2).

Every other frame is a non-stream frame. A redundancy tag with any other
handle is still removed.

Keys are installed by stream over the register port (section 13.5). The
hardware places each key in one of two four-way tables or in a 16-entry
overflow table. A key finds no room only when its set in table A, its set in
table B and the overflow table are all full. A key is unique:
installing a key that another stream holds fails with ``KEY_STATUS.no_room``.

6.2 Destinations and queue
--------------------------

A stream frame goes to ``FWD_MASK`` of its stream and to queue
``FWD_CTRL.queue``. A non-stream frame goes to ``DEFAULT_MASK`` of its
ingress port and to the queue that ``PCP_MAP`` of its ingress port gives for
its priority code point (PCP 0 for an untagged frame). The ingress port is
always removed from the mask.

6.3 Drop reasons
----------------

A frame is dropped under the first reason that applies, in the order of the
table below. Reasons 6 and 7 are judged per destination, so one frame can be
delivered to some ports and counted as dropped for others. A destination whose
port is down is counted under reason 7 whatever the state of its queue,
because that queue is being flushed.

.. list-table:: Drop reasons
   :header-rows: 1
   :widths: 8 52 20 20

   * - Order
     - Reason
     - Counted per
     - Counter
   * - 1
     - Frame error: XGMII, CRC, runt, oversize, fragment, or cut or
       discarded by a reset of its ingress port
     - ingress port
     - ``DROP_FRAME_ERR``
   * - 2
     - Overflow: no room in the receive crossing at the frame's first word
       (section 5.3), buffer exhausted mid-frame, header record lost
     - ingress port
     - ``DROP_OVERFLOW``
   * - 3
     - No destination left after removing the ingress port
     - ingress port
     - ``DROP_NO_DEST``
   * - 4
     - Watchdog drop: an early or late frame of a stream with
       ``FWD_CTRL[10]`` set
     - stream
     - ``DROP_WATCHDOG``
   * - 5
     - Recovery discard: duplicate or rogue (section 11.2)
     - stream
     - ``DROP_RECOVERY``
   * - 6
     - Descriptor ring full, or queue cell limit exceeded
     - egress queue
     - ``DROP_QUEUE_FULL``
   * - 7
     - Egress port down: at enqueue, flushed from a queue, abandoned while
       read, or lost in the transmit crossing or on the line (section 6.4)
     - egress port
     - ``DROP_PORT_DOWN``

A frame is admitted to queue q of egress port e when the ring has a free
descriptor and ``QUEUE_OCCUPANCY[q] + cells <= QUEUE_LIMIT[q]``. Occupancy
rises when a frame is admitted and falls when the frame has been read out or
flushed.

When the core sees port p go down, every frame in a queue of port p is marked
for the flush, and so is every frame written to those queues while the port
stays down. The flush takes the marked frames from the heads of the queues,
lowest queue first, releases their cells through the release queue shared
with drops, and counts each copy under reason 7. It goes on after the port is
up again until every marked frame has been taken, so a reset of any length
flushes them all. Until then no queue of port p is offered to the scheduler
and no frame is sent on the port.

A frame enqueued for port p between the core seeing the port up again and the
end of the flush is not marked. It is admitted by the rule above, with the
marked frames still counted in the ring and in ``QUEUE_OCCUPANCY``, placed
behind them, and sent after the flush has ended in the order of section 6.5.
It is never flushed unless the port goes down again. A new reset of port p
during the flush marks every frame then queued for the port.

6.4 Delivery invariant
----------------------

Every frame whose Terminate character is received while its port is up is
counted once in ``RX_FRAMES`` of that port, unless the port resets within
80 ns after it (rule below). For every frame counted there, and for every destination in its mask
after removing the ingress port, the frame either leaves that port exactly
once or is counted under exactly one reason. Frames dropped under reasons 1
to 3 count once in total, not per destination. The counters that close the
balance per ingress port are ``RX_FRAMES``, ``DROP_FRAME_ERR``,
``DROP_OVERFLOW`` and ``DROP_NO_DEST``, and per egress port ``TX_FRAMES``,
``DROP_QUEUE_FULL`` and ``DROP_PORT_DOWN``. Emergency stops (section 4.4)
are counted in ``ESTOP_RECEIVED`` alone, never in ``RX_FRAMES``,
``TX_FRAMES`` or ``TX_BYTES``, and are not part of this balance.

A frame is counted in ``RX_FRAMES`` when its end reaches the core, when the
receive crossing refuses it (section 5.3), or when a reset of its port
discards it from the receive crossing. The port counts every frame whose
first cell enters its receive crossing, and that count crosses into the
core. When the core sees the port go down, each frame of the count that the
buffer has not begun to store is counted in ``RX_FRAMES`` and under reason 1
as a frame discarded by a reset of its ingress port. It adds nothing to
``RX_BYTES``. A frame that the buffer has begun to store is counted under
reason 1 by the buffer (section 2.2). A frame therefore counts however long
the core has held the receive crossing back. For a reset of port p asserted
at time R, the rule is as follows:

* A frame whose Terminate character is received at R - 80 ns or earlier is
  counted in ``RX_FRAMES``.
* A frame whose Terminate character is received after R - 80 ns, or that
  the reset cuts on the receive line, is counted in ``RX_FRAMES`` once or not
  at all. If it is counted and the reset discarded it, it is counted under
  reason 1, or under reason 2 if the receive crossing refused it.
* A refused frame whose Terminate character is received before R is always
  counted.

The 80 ns cover the time from a Terminate character until the receive MAC
passes the frame's first cell into the crossing, longest for a frame of one
cell, and the synchronizers of the count.

A frame leaves an egress port when the Terminate character of its last
fragment is on the port's transmit output. The egress MAC counts each frame
then, the count crosses into the core, and ``TX_FRAMES`` and ``TX_BYTES``
take the frame at most 20 ns after its Terminate character. A frame that has
been read in full toward the port and has not been counted so when the core
sees the port go down is counted under reason 7. Those are the frames held
in the port's transmit crossings and a frame cut on the transmit line by
the reset. For a reset of port p asserted at time R, the rule is as follows:

* A frame whose Terminate character is on the transmit output at R - 10 ns or
  earlier is counted in ``TX_FRAMES``.
* A frame whose Terminate character is not on the transmit output before R
  is counted under reason 7. It ends in Idle on the line or is not sent.
* A frame whose Terminate character appears after R - 10 ns and before R is
  counted either in ``TX_FRAMES`` or under reason 7, never in both.

A frame that runs its transmit crossing empty (section 7.3) is counted in
``TX_FRAMES`` once the rest of its cells have reached the port and been
discarded there, or under reason 7 if the port resets before then.

6.5 Ordering
------------

Each queue is a FIFO. Frames enter the queues in the order in which the
buffer writes their last cells. The buffer writes one cell per cycle and
serves the writer contexts round-robin, so the order of frames from
different ingress ports whose last bytes end on their wires within 40 ns of
each other is free. Frames of one ingress port enter in the order in
which they ended on its wire. Frames of one stream from one ingress port
therefore leave every egress port in the order they arrived, as long as the
stream's queue stays the same. When a write of ``FWD_CTRL`` moves a stream
to another queue, its later frames can leave ahead of its frames still
waiting in the old queue.

7 Transmission
==============

7.1 Selection
-------------

Each egress port has an express class and a preemptable class. A queue
belongs to the preemptable class when its ``QUEUE_PREEMPT`` bit is set. Each
class selects its next frame on its own when its previous frame has been read
out, its transmit crossing holds at most four cells and it has no selection
still waiting for its read to start. The frame selected is the head of the
highest-numbered eligible queue of the class at that moment (section 7.2).
While hold is raised the preemptable class selects no new frame. When both
classes select in one cycle, the express class goes first and the
preemptable class in the next cycle.

Both classes can therefore be in flight on one port, and the transmit MAC
decides which is on the wire (section 7.4). A preemptable frame selected early
can wait behind express traffic while a higher preemptable queue fills, at
most one such frame per port.

7.2 Gate lists and hold
-----------------------

Each port has a gate control list of up to 64 entries, each an interval in ns,
eight gate bits (one per queue) and a hold bit, with a base time and a cycle
time. Cycles start at base + n x cycle for every n >= 0, and none starts
before the base. The entries run in order from each cycle start. An entry is
cut at the end of the cycle, and when the entries end before it, the gates of
the last entry stay until the cycle ends. A port whose gate engine is disabled
(``GATE_CTRL[0]`` clear, the reset state) has every gate open and never holds.

A queue is eligible when it is non-empty, its gate is open and, for an
express queue, its head frame can end before the gate closes. The frame's
wire bytes are taken as max(length, 54) + 30, which counts a redundancy tag
whether or not one is inserted, padding to 60 bytes, the FCS, the preamble
with its delimiter and a 12-byte gap. It fits when 4 x bytes <= 5 x (close -
T - ``LATENCY_COMP``), with T the core time in whole ns. The close is the
start of the first later entry that shuts the gate, however many entries
ahead, and in the next cycle when no later entry of the current cycle shuts
it. Only entries that start before the cycle time run, so an entry that
starts at or past it shuts nothing, and a gate open up to the cycle end
closes at the first entry of the next cycle that shuts it. An entry of zero
length shuts no gate, and a gate that no entry shuts never closes.

``LATENCY_COMP`` must cover the time from the selection of a frame to its
Start character, or an express frame selected just in time can still end
after its close. That time is the selection-to-Start time of an idle egress
plus the wait of section 7.4 behind a preemptable frame, up to 129.6 ns
(116.8 ns and two port cycles), or the rest of an earlier express frame,
whose last four cells can still be in the transmit crossing when the next
frame is selected. With ``LATENCY_COMP`` at its reset value of 0 the fit
check counts none of this.

The engine holds the running entry and the next two in a window. A close that
falls in the window is the end of the entry before the one that shuts the
gate, and until the four-stage arithmetic of that end has settled, the end of
an earlier entry in the window stands for it. The list walker reads an entry
when a place in the window is free and places it four core cycles later. In
the next core cycle the engine starts to look up, beyond the window, the close
of each gate that the placed entry keeps open and whose close is not already
known, one gate at a time from queue 0 up. Each lookup takes six core cycles,
or three for a gate that no entry shuts, plus one for each cycle in which the
walker reads the list, and the fit check uses the close from the second core
cycle after the lookup ends. A close stays known while the entries placed
later keep the gate open. Placing an entry abandons a lookup that has not yet
asked for the closing entry's offset, and the close of every gate that the
placed entry shuts, and such lookups start again for the placed entry. Looking
up all eight gates takes 48 core cycles (120 ns). A gate open in every entry
of the window whose close is not yet known is judged against the end of the
second next entry, or of the next or the running entry while the later ones
have been in the window for less than four core cycles, so that a frame can
wait but never overruns its close. The offsets of a list's entries and their
closing entries are computed when the list's change is requested.

Hold is high during an entry with its hold bit, and from ``HOLD_ADVANCE`` ns
before the start of the next entry when that entry has its hold bit. It drops
when an entry without the hold bit begins, so a port with no schedule never
holds. An enabled port with no operational list has every gate open and never
holds either. While hold is raised the transmit MAC preempts a preemptable
frame at the earliest legal point and starts no new one, so an express frame
starts on time at its gate opening.

The administrative list and settings replace the operational ones when
software requests a change in ``GATE_CTRL``. The change takes effect at the
first cycle start of the administrative schedule at or after the later of
``ADMIN_BASE`` and the time of the request plus 512 ns, and cuts the entry
running at that moment. Until the change takes effect, every gate closes at
the change time at the latest, and until the engine has computed that time,
within 80 core cycles of the request, at the request time plus 512 ns. The
change stays pending until the new list has also been copied back into the
administrative half, about 70 core cycles after it took effect.

A gate or hold change never comes early and comes at most 12.5 ns late, when
every entry lasts at least 40 ns. A shorter entry, such as one cut by the end
of a cycle or by a change, can delay the entries after it by up to 25 ns more.
The transmit MAC sees hold through the port's synchronizer, so a preemptable
fragment can still start up to 38.1 ns after hold rises in the list, or up to
63.1 ns after an entry shorter than 40 ns. The figure is the sum of the 12.5
ns or 37.5 ns above, up to three port cycles in the synchronizer and one port
cycle to the Start character. For the line to be free at the gate opening,
``HOLD_ADVANCE`` must be at least this lateness plus the 123.2 ns that such a
fragment can take from its Start character to the end of its gap (8 preamble
bytes, an unsplittable 127 bytes, the mCRC and a 15-byte gap), which is 161.3
ns, or 186.3 ns when an entry shorter than 40 ns comes before the hold. Hold
can look ahead into a new list only when ``HOLD_ADVANCE`` is below 280 ns.

When core time jumps so that the current entry ended more than one cycle ago
or ends more than one cycle ahead, or bits 63:32 of the time move by more
than one, the engine holds the current entry with its gates and hold from
the cycle in which it sees the jump and restarts the list at the first cycle
start at or after the time of detection plus 512 ns. No express frame fits
until the restart. Smaller forward steps are caught up entry by entry. A step
is not detected while a change is pending.

7.3 Frame form
--------------

A transmitted frame consists of the stored frame with the redundancy tag
inserted where the descriptor asks for it, padded with zero bytes to 60 bytes
when shorter, and followed by a newly computed FCS. It starts in lane 0 or
lane 4 after the preamble and the delimiter.

The gap from the Terminate character (inclusive) to the next Start character
(exclusive) is between 9 and 15 bytes. A deficit idle count keeps the mean
gap at 12 bytes, so a port carries line rate for every frame length, also when
frames are sent as fragments.

If the transmit crossing runs empty in mid-frame, the frame ends at once with
the complement of the correct FCS, so that every receiver discards it. The
rest of its cells are discarded as they arrive. This never happens at line
rate with no egress oversubscribed.

The buffer reads one cell per core cycle for all transmit crossings together.
A crossing is served first when its class is being sent or is ready to take
the line, and also when the other class of its port is neither. The other
crossings share the reads that are left.

7.4 Preemption
--------------

The transmit MAC serves emergency stops first, then express frames, then
preemptable frames. A preemptable frame is sent as fragments (section 4.3).
When an express frame or an emergency stop is ready, or while hold is raised,
the current fragment ends with its mCRC at the earliest point where the
fragment and the rest of the frame both hold at least 64 bytes. A remaining
tail of up to 127 bytes is therefore never split. The frame resumes with a
continuation fragment once no express frame or stop is waiting and hold is
low.

An express frame never waits on a preemptable one for longer than the
unsplittable tail of 127 bytes, its mCRC and one gap of at most 15 bytes, 146
bytes or 116.8 ns in all. The wait is measured from the port cycle in which
the express frame is ready (whole, or two cells in its crossing) to its Start
character, less the 16 bytes that a frame takes from ready to Start on an idle
line. At the ports, an express frame's Start character comes at most 116.8 ns
plus two port cycles later than on an idle egress. A frame is committed one
port cycle before its Start character, and
anything that becomes ready after that waits for it.

A reset of the port truncates the fragment on the wire, which ends in Idle
rather than Terminate, abandons the frame for good, counts it under reason 7
and restarts the frame count at 0. If the crossing runs empty inside a
fragment, the fragment ends at once with the complemented FCS, which matches
neither the mCRC nor the FCS.

8 Time and timestamps
=====================

8.1 Core time
-------------

The time-sync block presents its time on ``ptp_time_i`` in every core cycle,
and the value presented after core clock edge n is the time of edge n. The
core uses it as it is for watchdog windows, gate lists and event timestamps. Each port has a time replica in its own clock domain, which is
used only to stamp frames.

The core measures the rate of ``ptp_time_i`` and sends it to every replica as
a feed-forward term, and it keeps a copy of the time that the replicas run.
In every core cycle it compares ``ptp_time_i`` with that copy. A departure of
more than 0.1 ns is sent to the replicas as an offset, exact to 2^-16 ns,
which they apply at once, at most one offset every three core cycles. A rate
change, a slew or a step of any size therefore reaches the stamps without
waiting for the replicas' phase loop. The rate is measured over 8 core cycles
when it changes by more than 2^-12 ns per cycle, and over 1,024 cycles
otherwise, and offsets carry the departure while a new rate takes effect.

Each offset starts a new epoch, numbered modulo 256. Every stamp carries the
epoch of its replica. The core keeps the offsets of the last four epochs, so
the watchdog can move a stamp of an earlier epoch into the current time base.
The corrected stamp is the stamp plus the offsets of every later epoch up to
the newest one known to the watchdog when the frame is judged.
A stamp older than four epochs gets no verdict. During a fast slew, which
starts an epoch every few cycles until the new rate is measured, stamps can
fall behind that history and then get no verdict. When ``ptp_time_valid_i``
rises, and when the core reset ends, the copy is loaded from ``ptp_time_i``,
a new epoch starts and the history is cleared.

8.2 Replicas
------------

A replica adds its rate word to its time in every port cycle. A phase loop
compares the replica with samples of the core's copy taken every 17 core
cycles, with a gap of 1 to 63 extra cycles drawn by a pseudo-random sequence
after every 64 samples, so the sample instants sweep the phase between the
two clocks. The phase error is taken as the midpoint of the highest and lowest
errors of 64 samples, which removes the uncertainty of one port period that a
single crossing has. The loop trims only the ratio of the port clock to the
core clock. The error of a locked replica is at most 0.25 ns with both clocks
anywhere within 100 ppm of nominal, and it does not depend on how any single
crossing between the clocks resolved.

A replica locks within 20 us after its port or the core leaves reset and
after ``ptp_time_valid_i`` rises. It unlocks while ``ptp_time_valid_i`` is low,
when its port or the core is reset, when no sample arrives for 64 port cycles,
and when its error exceeds 1 ns over a window of samples or 8 ns in a single
sample. Lock is shown per port in ``TIME_STATUS``. While unlocked, a replica
runs free, and a stamp carries the epoch of its last sample and lock 0.

8.3 Timestamps
--------------

The stamp of a frame is the time at the rising port-clock edge at which the
receive MAC samples the XGMII word that holds the delimiter byte, plus 0.8 ns
for each lane before the delimiter's lane. The delimiter is in lane 7 for a
start in lane 0 and in lane 3 of the next word for a start in lane 4. A
preemptable frame is stamped at the delimiter of its start fragment. Stamps
have a resolution of 2^-16 ns.

No crossing between asynchronous clocks can give a stamp identical to the
time-sync block's own time at the delimiter. A stamp agrees with that time at
0.8 ns resolution when the two differ by less than 0.8 ns, which the locked
error of 0.25 ns meets. A stamp taken while its replica is unlocked carries
lock 0 and gets no verdict.

9 Arrival watchdog
==================

9.1 Windows and verdicts
------------------------

Each stream has a start time S, a period P, a window length W, an enable, a
critical flag and a miss threshold (section 13.5). Window k of the stream,
for k >= 0, opens at S + kP and closes at S + kP + W. A stream frame whose
stamp t lies in
[open, close) of a window is on time for that window. A frame in the first
half of the gap after a close is late for that window, and a frame in the
second half is early for the next window. The midpoint is close + (P - W) / 2
exactly, so for an odd gap it falls on a half nanosecond, and a stamp exactly
on it is early. Every comparison uses the stamp after its epoch correction
(section 8.1). A frame whose delimiter comes before a step and whose header is
judged after it is therefore compared in the time base after the step. A
window that closes without a good or pending on-time frame is missing.

The first window that a stream considers after its configuration is committed
is the first window whose close lies after the commit, or window 0 when S lies
after the commit. Replicas are judged one by one, so both replicas of a frame
can be on time for the same window.

A stream frame gets no verdict, and is never dropped by the watchdog, when
any of the following holds:

* Its stream is not enabled in the watchdog.
* Its stamp was taken while the replica was unlocked, or in an epoch older
  than the offset history.
* Its stamp lies below engine time (section 9.4).
* Its stamp is early, on time or late for a window that was open across a
  re-arming step, or late for the window before it, also after that window
  has closed.
* Its stamp lies before the close of the window ahead of the first armed
  window, or two periods or more past the open of the current window.
* Its stream is still being armed after a commit or a step. Arming takes
  about 80 core cycles per stream, one stream at a time.

Such frames of an enabled stream are counted in ``WD_NO_VERDICT``. A frame
whose port was reset before its header record was formed (section 9.3) does
not reach the watchdog at all, so it gets no verdict and is not counted. An
on-time verdict carries the tag of its window, and the frame's outcome finds
that window by it: the stream's current or next window, or a closed window
that still waits for outcomes (section 9.2). A verdict or outcome of a window
that a commit or step dropped while it was open matches nothing.

9.2 Pending frames and outcomes
-------------------------------

An on-time frame satisfies its window only provisionally, because its FCS and
its storage are checked after its header. Each window keeps a count of good
frames and a count of pending frames. An on-time verdict adds a pending frame.
When the frame's outcome is known at enqueue, a frame dropped under reason 1
or 2 is removed, and any other frame becomes good. A frame whose
classification result is discarded before its frame end arrives is removed as
well. That happens to a frame cut by a reset of its port, because the results
of a port are discarded while it is down, and to a result found stale at the
join. The queue manager sends the outcome of such a frame within a few core
cycles, so the window of a frame cut before the close is flagged within 80 ns
of the close.

A window that closes with pending frames and no good frame stays open for
outcomes. Its first good outcome satisfies it. It is missing once every
pending frame has been removed, or when 2 us have passed after its close,
because frames still pending at that bound are taken as failed. It then
raises a late missing event, flagged on ``wd_missing_o`` within 80 ns of the
frame's outcome or of the bound. An outcome carries the window tag of its
verdict, so it finds its window also after later windows of the stream have
closed. A commit of the stream or a re-arming step drops only
the windows still open. A window that closed before it goes on waiting for
its outcomes, and a re-arming step restarts its bound, which then ends 2 us
after the step. The window keeps its close, and its late missing event
carries that close as its stamp, also when its bound ran from a step.

The window tag is 8 bits wide. It advances by one at every close of the
stream, and by two at every commit of the stream and every step that finds
the stream armed. A stream is not armed again while a closed window waits
for its re-arm, so its tag moves on by at most three before the window
enters the store. A window in the store that sees sixteen commits of its
stream or steps ends as failed at the sixteenth, as at its bound. Its bound
therefore ends at most 32 us after its close, and with P of at least
1,024 ns the tag moves on by less than 128 while the window waits, so no
later window of the stream can carry its tag.

A window satisfied by one replica therefore stays satisfied when the other
replica fails. A window counts at most 15 pending frames, and one that
reaches 15 waits for a good outcome or the bound.

Closed windows that wait for outcomes are held in a store of records shared by
all streams. A window enters the store when the service engine re-arms its
stream after the close, and outcomes that arrive before then apply to it in
its stream's entry. A window that these outcomes have already decided enters
the store all the same. Each record holds the stream, the window tag, the
count of pending frames and the close, from which its bound runs. Once its
window is decided, good or failed, the record is offered to the service
engine, which applies the window's end to the miss count (section 9.6) and
then frees the record, about 25 ns after the decision when the stream is not
busy. A record that waits for outcomes holds at least one frame between its
verdict and its outcome, unless it waits for its bound. The store is sized as
in the table below. Frames of 64 bytes end every 67.2 ns at line rate, so two
ended frames per port allow an outcome and its application up to 134 ns after
its frame's end. The table does not provide for records that wait for their
bound with no frame in flight, as a window whose count reached 15 or whose
frames' outcomes never come. Each such record keeps its place up to 2 us after
its close, or after the last re-arming step.

.. list-table:: Records of the store
   :header-rows: 1
   :widths: 60 20 20

   * - Use
     - Large build
     - Small build
   * - Frames being received, one express and one preemptable per port
     - 16
     - 8
   * - Frames that have ended and wait for their outcome, two per port
     - 16
     - 8
   * - Re-arms between the pick of the service engine and the count of free
       records
     - 9
     - 9
   * - Total
     - 41
     - 25

The service engine starts a re-arm that moves a window into the store only
while at least nine records are free, so every such window finds a record.
While fewer are free, those re-arms wait until outcomes, bounds and late
missing events free records, and the re-arms of other streams go on. The next
close of a waiting stream is then loaded late and flagged late but correctly
(section 9.3). Frames judged meanwhile are judged against the closed window,
so frames of the next window get their verdicts, while a frame stamped two
periods or more past the open of the closed window gets no verdict. A re-arm
that waits less than 2P - W after the close therefore loses no verdict. A
longer wait, which takes records held to their bound, can leave a window
after the next one without the verdict of its on-time frame, and that window
is then reported missing.
A completion held in the queue manager (section 5.3) can keep more frames of
a port between verdict and outcome than the table allows for.

9.3 Missing flags
-----------------

Closing windows are found by a timing wheel, never by a scan of the stream
table. A close is declared only when every frame whose delimiter came before
it has its verdict. For this each receive MAC counts the delimiters that will
give a header record, at the first word of the frame, where the record is
formed and pushed toward the core. Every counted delimiter gives exactly one
record, numbered in delimiter order, and the record is void for a frame that
ends before byte 22 and for an orphan continuation. The delimiters listed
below give no record and are not counted.

* Continuations appended to a reassembly or dropped by the fragment rules
* Emergency stops
* Frames that find no room in the receive cell crossing
* Frames whose record finds the header crossing full, which are dropped
  under reason 2
* Delimiters that arrive while the port's link to the core is down
* Frames cut by a port reset before their first word is formed, which is
  the case for a reset up to 5 port cycles after the start delimiter

The count is kept in Gray code and crosses into the core through a
synchronizer. It restarts at 0 while the port's link to the core is down, so
after a reset of either side, and the watchdog counts from the value it saw
while the port was down, so no delimiter counted before the port last came up
is waited for. The watchdog takes the counts 32 ns after the
close, and the close then waits until the records counted by every port that
is up have been judged. A port is waited on only after it has been up for
four core cycles, and a port that is down or goes down never holds a close.
Closes that come faster than the due set's 64 entries over two slots of the
wheel load late, and their flags are late but correct.

The close delay covers the longest time from a delimiter's stamp to its count
in the watchdog, which is built up as in the table below.

.. list-table:: Close delay
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Worst time
   * - Delimiter stamp to the count register, at the first word after a
       lane-4 start
     - 23.2 ns
   * - Synchronizer, two core cycles after the count changes
     - 5.0 ns
   * - First synchronizer stage resolving a cycle late
     - 2.5 ns
   * - Count register of the watchdog
     - 2.5 ns
   * - Total
     - 33.2 ns

The watchdog's engine time trails core time by at least one core cycle, so
the close delay of 32 ns leaves 1.3 ns, which covers the locked error of a
replica (0.25 ns) and the 100 ppm of the port clocks (below 0.01 ns over four
port cycles). Without the late synchronizer stage the delay was measured at
25.0 to 30.6 ns by ``wd_rx_delay_large``.

When a window is declared missing, ``wd_missing_o`` pulses for its stream in
that core cycle, and interrupt bit 1 is set. The target is a flag within
80 ns of the close, also when 32 windows close in the same microsecond or at
one instant and eight header records arrive together. A late missing event
pulses ``wd_missing_o`` as well. With no record in flight the flag rises
within 46 ns of the close, as measured below. A record whose delimiter lies
just before the close holds the close until the record is judged. The path
of the last of eight such records is given in the table below.

.. list-table:: Delimiter to flag, eight records together
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Worst time
   * - Delimiter stamp to the header record in a lookup lane (39.5 ns
       measured by ``wd_rx_delay_large``, and one core cycle for a late
       synchronizer stage)
     - 42.0 ns
   * - Seven more records over the two lanes
     - 7.5 ns
   * - Hash, table read and compare, to the judge request
     - 7.5 ns
   * - Window read, verdict and the count of judged records
     - 12.5 ns
   * - Retirement and flag
     - 2.5 ns
   * - Total
     - 72.0 ns

The watchdog's own testbench measures the flag latency with its closes
waiting for nothing and for eight records, the first of which it judges
48 ns after their delimiters. Its worst figures are listed below.

.. list-table:: Close to flag in the watchdog testbench
   :header-rows: 1
   :widths: 50 25 25

   * - Test
     - Nothing in flight
     - Eight records
   * - ``wd_burst32_instant_large``
     - 45 ns
     - 70 ns
   * - ``wd_burst32_spread_large``
     - 46 ns
     - 70 ns
   * - ``wd_burst64_instant_large``
     - 45 ns
     - 73 ns
   * - ``wd_burst64_instant_small``
     - 45 ns
     - 68 ns
   * - ``wd_burst64_spread_large``
     - 46 ns
     - 70 ns

The top-level tests measure every flag of the switch against the close of
its window. Their worst figures are listed below.

.. list-table:: Close to flag at the top level
   :header-rows: 1
   :widths: 60 40

   * - Test
     - Worst
   * - ``top_wd_missing_latency_large_s2107``
     - 51.0 ns
   * - ``top_wd_missing_latency_small_s2207``
     - 46.0 ns
   * - ``top_wd_verdicts_large_s2106``
     - 44.0 ns
   * - ``top_wd_verdicts_small_s2206``
     - 71.5 ns
   * - ``top_wd_v2_large_s2112``
     - 61.0 ns
   * - ``top_wd_v2_small_s2212``
     - 44.0 ns

9.4 Time steps
--------------

Engine time is the largest core time seen since the last step larger than
``REARM_THRESH``. After a small backward step engine time holds until core
time passes it again, and a frame judged while it holds gets no verdict,
because its corrected stamp lies below engine time. A step larger than
``REARM_THRESH`` in either direction loads the new core time into engine
time, also when it lies behind. It re-arms every enabled stream at the first
window whose close lies after the new time, and the windows that were open
across the step get no verdict.

9.5 Events and the log
----------------------

Every verdict (early, on time, late) and every missing window, late ones
included, is an event on ``wd_event_o``. An event carries the stream, the
verdict, the ingress port, the stamp (the window close for a missing window)
and the lock flag. The stamp of a verdict is the corrected stamp that was
judged, so the event port and the event log show a frame whose delimiter came
before a step in the time base after the step. At most one event leaves in
each core cycle. Events are queued when several arise together.

The event log holds 512 entries. It takes early, late and missing events,
and on-time events as well while ``WD_CTRL[0]`` is set. Software reads entries
between ``EVLOG_RPTR`` and ``EVLOG_WPTR`` and then advances ``EVLOG_RPTR``. A
write of ``EVLOG_RPTR`` frees (new - old) mod 512 entries, so writing it
unchanged frees none, and a full log is freed in two writes. Entries never
written read 0. An event that finds 512 unread entries is lost, counted in
``EVLOG_OVERFLOW`` and raises interrupt bit 3. A missing event carries port 0,
the window close with a zero fraction as its stamp, and the time-valid state
as its lock flag.

9.6 Alarm
---------

Each stream counts its consecutive missing windows in window order. Every
missing window increments the count, which saturates at 255, and every
satisfied window clears it. A window counts when its end is known, so a
window that closed with pending frames counts at its outcome or its bound
(section 9.2). While such a window waits, the ends of the stream's later
windows are held back and applied after its own end. Any number of a
stream's windows can wait together, and they can be decided in any order.
Their ends and the ends held behind each of them still reach the count in
window order. The count in ``WD_STATUS`` stands at the window before the
oldest waiting one.

A re-arming step neither clears the count nor changes the order. Every window
whose close was declared before the step (section 9.3) keeps its place and
counts when it ends. This holds for a window that waits for outcomes, for the
ends held behind it, and for a window whose re-arm was still waiting to be
served at the step. The windows still open at the step are dropped (section
9.2), and so is a window whose close time has passed but whose close is not
yet declared. They count neither as satisfied nor as missing, and the same
holds for a window that lies open across the step in the new time (section
9.1). A waiting window that ends as failed at its sixteenth step counts as a
miss in its place.

A commit of the stream clears its count in window order, as a satisfied
window does, behind every window whose close was declared before the commit.
As at a step, each such window keeps its place and counts when it ends,
whether it waits for outcomes, is held behind one that waits, or had its
re-arm still waiting to be served at the commit. A run that these windows
complete alarms once, in the cycle its count becomes known, and the count
starts from 0 at the first window that the commit arms. The windows still
open at the commit, and one whose close time has passed but whose close is
not yet declared, are dropped and count neither way. A run is judged by the
critical flag and threshold in force when its windows closed, so new values
committed with ``WD_CTRL_S`` apply from the first window that the commit
arms. Commits with no declared window between them clear the count once.

When none of the stream's windows waits for outcomes and no re-arm of the
stream is waiting or under way, the clear takes effect with the commit, and
``WD_STATUS`` reads 0 after the write's response. Otherwise the service
engine applies it once the windows ahead of it have been served, and until
then ``WD_STATUS`` stands at the window before the oldest waiting one.

Only a critical stream with a threshold T other than 0 alarms. A run of
consecutive missing windows alarms once, for the window at which the count
reaches T in window order. The alarm is raised in the cycle that this count
becomes known, which is when that window and every window after the last
satisfied window or commit before it have ended. A run that follows a
satisfied window among the held ends therefore alarms as soon as its T-th
miss is known. Misses held behind a waiting window alarm only once that
window has ended. When it is satisfied they are counted from 0, and when it
is missing they join the run before it, which alarms only if its count was
below T before the join. A run never alarms a second time, also when it
grows on after ``WD_ALARM`` has been cleared.

When a run reaches the stream's miss threshold, ``wd_alarm_o`` is raised and
held until software clears ``WD_ALARM``, interrupt bit 2 is set, and an
emergency stop carrying the stream handle and reason code 1 is injected
(section 10.3). Requests for injected stops are queued, one per stream, served
lowest stream first, and never lost. A stream that reaches its threshold again
while its request waits adds no second request. An alarm in the cycle that
``WD_ALARM`` is cleared keeps the alarm raised with the new stream, and a
clear also zeroes the stream field.

10 Emergency-stop path
======================

10.1 Forwarding
---------------

An emergency stop (section 4.4) is taken into a stop buffer of its ingress
port in the core as it arrives and is copied to the ports bound to it: those
of ``ESTOP_MASK`` that are up when its first word reaches the core, except
its ingress port. A later change of the mask or of a port's state does not
change that set. The stop bypasses the buffer and every queue. Each egress
takes the stops bound to it in order of arrival, lower port first on a tie
and an injected stop after the ports, and copies each stop cut-through with
its own read pointer. Arrival and ties are seen in the core, so stops whose
first bytes arrive on different ports within 20 ns of each other can leave in
either order. A stop therefore waits only for stops bound to the same
egress, and no stop is dropped because another is in flight. Each source
keeps up to four stops. A fifth stop on a source whose four stops are all
still being copied takes the place of the oldest, whose remaining copies are
cut as for a slow egress.

The egress MAC starts a stop once three words, or the whole frame, are in its
crossing, ahead of any frame that has not started. Words of a stop cross at
one per port cycle without gaps, so three words cover the jitter of both
crossings and 200 ppm between the port clocks over the longest stop, and the
crossing never runs dry on an idle network. An ingress error (section 10.2)
ends every copy after the last word of the stop that reached the core, with
the complemented FCS and without padding. A stop waits
for an express frame already on the wire and preempts a preemptable frame at
the earliest legal point. The FCS is regenerated.

The first byte of the DA of a stop leaves within 100 ns of its arrival when
the egress is idle, and within 250 ns with maximum-size preemptable frames on
every egress. Both instants are timed as in section 8.3, at the port-clock
edge of the XGMII word that holds the byte (sampled on receive, launched on
transmit), plus 0.8 ns for each lane before it.

10.2 Errors
-----------

A stop copy ends with the complement of the correct FCS, so that every
receiver discards it, in the cases below:

* The ingress FCS was bad, or the ingress port went down during the stop. All
  copies end this way.
* The stop had an XGMII error. All copies end this way. A control character
  other than Error ends them at its word, and an Error character is carried
  as a data byte to the end of the stop.
* The stop is shorter than 64 bytes on the wire. Its copies keep its length,
  without padding.
* The stop is longer on the wire than ``MAX_FRAME_LEN``. All copies end this
  way, which matters only when ``MAX_FRAME_LEN`` is set below 260 bytes.
* The stop is longer than 256 bytes from the DA to the end of its payload
  (260 bytes on the wire). Its first 256 bytes are sent, and it is counted in
  ``ESTOP_TOO_LONG``.
* One egress fell a whole stop buffer (256 bytes) behind. That copy alone is
  cut and counted in ``ESTOP_TRUNCATED``. A copy cut before its first word
  was sent is not sent at all.
* The egress crossing ran empty before the last word.

Every copy ended this way is counted in ``ESTOP_BAD_END``. An egress port
that goes down during a stop abandons its copy without a count, and the other
ports continue. No stop is forwarded while the core is in reset.
``ESTOP_FORWARDED`` and ``ESTOP_INJECTED`` count a stop once, when the first
word of its first copy leaves the core.

10.3 Injected stops
-------------------

The watchdog's requests are served by an injected-stop generator while
``INJ_CTRL[0]`` is set. An injected stop is the 60 bytes of ``INJ_TEMPLATE``
with bytes 14 and 15 replaced by the stream handle (big-endian) and byte 16 by
the reason code, followed by the FCS. The template is copied when the request
is taken, so a template write in that cycle is not seen by the stop. The
egresses select an injected stop like an ingress stop, and it is sent to every
port of ``ESTOP_MASK`` that is up. The generator keeps four requests. A
request that finds all four still being copied waits, and after 5.12 us
(2,048 core cycles) takes the place of the oldest, whose remaining copies are
cut.

11 Sequence generation and recovery
===================================

11.1 Generation
---------------

A stream with ``FWD_CTRL[8]`` set numbers its frames. Every frame of the
stream that passes drop reasons 1 to 5 takes the next 16-bit number, which
starts at 0 after the core reset and wraps. A frame dropped later under reason
6 or 7 keeps its number, so numbers on the wire can skip. The transmit MAC
inserts a redundancy tag with that number on every egress port named in the
stream's tag mask, so all replicas of a frame carry the same number. Other
streams keep the number of their received tag, or 0. Software cannot set the
generator, and writes of ``SEQ_CTRL`` leave it as it is.

11.2 Recovery
-------------

A stream with ``FWD_CTRL[9]`` set eliminates duplicate frames. Its state is
the latest accepted sequence number and a history bit for each of the last L
numbers, where L is the history length of ``SEQ_CTRL`` (1 to 32). A frame
with signed distance d from the latest accepted number, modulo 2^16, is
judged as in the table below.

.. list-table:: Recovery decisions
   :header-rows: 1
   :widths: 34 36 30

   * - Condition
     - Decision
     - Counter
   * - The stream has timed out or was reset
     - Accept and start a new history at this number
     - ``SEQ_PASSED``, ``SEQ_RESETS`` for a timeout
   * - \|d\| >= L
     - Discard under reason 5 (rogue)
     - ``SEQ_ROGUE``
   * - d <= 0, history bit set
     - Discard under reason 5 (duplicate)
     - ``SEQ_DUPLICATE``
   * - d <= 0, history bit clear
     - Accept and set the bit
     - ``SEQ_PASSED``, ``SEQ_OUT_OF_ORDER``
   * - d = 1
     - Accept and shift the history by 1
     - ``SEQ_PASSED``
   * - d > 1
     - Accept and shift the history by d
     - ``SEQ_PASSED``, ``SEQ_OUT_OF_ORDER``, and ``SEQ_LOST`` by d - 1

A stream times out when its timeout in ``SEQ_CTRL[31:16]`` is not 0 and it
has accepted no frame for that many ticks. The age of a stream counts ticks,
saturates at 65,535 and is cleared only by an accepted frame. A frame is
judged on the age before the tick of its own cycle. The tick period is
max(1, floor((2 x ``SEQ_TICK`` + 2) / 5)) core cycles, and a write of
``SEQ_TICK`` restarts it. ``SEQ_RESETS`` counts histories restarted by a
timeout, not the first frame after the core reset or a ``SEQ_CTRL`` write.

A frame dropped under reasons 1 to 4 passes without changing the state, so a
corrupted replica never makes the good one a duplicate. A frame without a
redundancy tag on a recovery stream passes without a decision, changes no
state and counts in no sequence counter. Frames are judged in enqueue order,
one per core cycle, including both replicas of a frame that complete in one
cycle. ``DROP_RECOVERY`` equals ``SEQ_DUPLICATE`` plus ``SEQ_ROGUE``. A frame
dropped under reason 5 still counts in ``RX_FRAMES`` of its ingress port.

A history of one number accepts no new number, because every jump ahead is
rogue, so a recovery stream needs a history of at least two. The reset value
of ``SEQ_CTRL`` gives a history of one number and no timeout, with which a
recovery stream discards every frame after its first as rogue.
Software must write ``SEQ_CTRL`` before it sets ``FWD_CTRL[9]``. Clearing and
setting ``FWD_CTRL[8]`` or ``FWD_CTRL[9]`` keeps the generator, history and
age.

The rules were checked in the recovery model (``doc/protocols.rst``,
section 3).

12 Concurrent requests
======================

The outcome wherever two requests meet on one address or resource is listed
in the table below.

.. list-table:: Requests that meet
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - AXI read and write pending in the same cycle
     - The write is served first, then the read. AXI gives no order between
       the two channels, so software must not rely on it.
   * - AXI write to a stream's forwarding entry while its frames are
       classified
     - Each frame uses either the whole old or the whole new entry. The new
       entry applies to frames looked up after the cycle of the write of
       ``FWD_CTRL``.
   * - Key install or removal while frames are looked up
     - Each lookup sees the tables before or after the change, never a
       partial entry.
   * - Two frames of different ingress ports complete in one cycle
     - The order is free. Their last cells are written one per cycle,
       round-robin over the writer contexts, and the frames enter the queues
       in the order of those writes (section 6.5).
   * - Header records of several ports in one cycle
     - Up to two are classified per cycle, round-robin. The order does not
       affect forwarding because each result is matched to its frame by
       frame number.
   * - Two frames judged back to back against one queue's limit
     - Judged in enqueue order as if one after the other
   * - Enqueue and dequeue on one queue in one cycle
     - Both take effect. The dequeue sees the ring as it stood at the start
       of the cycle.
   * - Two readers finish one multicast frame in the same or adjacent cycles
     - Both decrements take effect, and the frame's cells return to the free
       list exactly once
   * - Reference count set and decrement of one frame in one cycle
     - The set is applied first
   * - Counter incremented in the cycle it is read
     - The read returns the value before that cycle's increment, and no
       increment is lost
   * - ``QUEUE_LIMIT`` written while frames are admitted
     - The new limit applies to frames judged after the write completes
   * - ``QUEUE_PREEMPT`` written while frames are sent
     - Applies from the next dequeue decision. A frame already selected keeps
       its class, and the later frames of its queue wait until it has left
       the port, which is when its Terminate character has been sent or,
       for a frame cut short, when its last cell has been discarded. Only a
       queue whose class changed while frames of the old class were in
       flight waits. A waiting queue is not eligible in its new class, so
       the other queues of that class are selected meanwhile. A port that
       goes down ends every wait, and a frame lost to the port's reset never
       blocks its queue.
   * - Egress port goes down while a frame for it is being enqueued
     - Counted under reason 7 for that port
   * - Interrupt event in the cycle its status bit is cleared
     - The bit stays set
   * - Two emergency stops at once, or a stop and an injected stop
     - Each egress takes them in the order of section 10.1. Neither waits
       for an egress that the other does not use.
   * - A stream frame is judged in the cycle its window retires
     - The verdict is applied first, then the retirement
   * - A frame outcome arrives in the cycle its window's bound expires
     - The outcome is applied first
   * - Two windows of one stream are declared missing in one cycle
     - Each pulses ``wd_missing_o`` in a cycle of its own and gives its own
       event
   * - A frame outcome arrives in the cycle the service engine moves its
       window into the store
     - The outcome is applied to the window first, and the window moves as
       it stands after it. A window made good moves in as good, and one whose
       last pending frame failed moves in as missing.
   * - ``WD_CTRL_S`` committed after a window's close time but before the
       close is declared
     - The window still counts as open and is dropped. It gives no missing
       event and changes no count.
   * - A re-arming step after a window's close time but before the close
       is declared
     - The window still counts as open and is dropped. It gives no missing
       event and changes no count.
   * - ``WD_CTRL_S`` committed after a window closed with pending frames
       and before it moves into the store, also while its re-arm waits for
       a record
     - The window still moves into the store and waits for its outcomes. It
       counts when it ends, ahead of the commit's clear, and a missing one
       gives its flag and event.
   * - ``WD_CTRL_S`` committed while windows of the stream wait for
       outcomes
     - The windows and the ends held behind them keep their places ahead of
       the clear, which is applied once they have ended. A run they complete
       alarms by the critical flag and threshold in force at their closes.
   * - ``WD_CTRL_S`` committed again before the clear of an earlier commit
       has been applied
     - Each clear keeps its place in window order. A window declared between
       the two commits counts after the first clear and before the second.
   * - A re-arming step in the cycle a waiting window's bound expires
     - The bound is applied first, so the window ends as missing. It gives
       its flag and event and counts as a miss in its place.
   * - Both replicas of a frame complete in one cycle
     - Judged by recovery in enqueue order, one after the other. Which
       replica is enqueued first is free (section 6.5). That one is accepted
       and the other is discarded as a duplicate.
   * - ``WD_CTRL_S`` or ``SEQ_CTRL`` written while frames of the stream are
       judged
     - Frames judged after the write's response use the new entry
   * - Gate change request while a change is pending
     - The later request has no effect. It answers SLVERR if it clears the
       enable bit (section 13.10).
   * - Template written while an injected stop is requested
     - A stop uses the template as it stood when its request was taken

13 Registers
============

13.1 Access
-----------

Registers are 32 bits wide at byte addresses aligned to four. The AXI4-Lite
slave serves one access at a time. A write completes when both its address
and its data have arrived, and its response is given after the register or
table has taken the value. An access to an address not listed, and a write
whose ``wstrb`` is not 0xF, answers SLVERR (0b10) and changes nothing. Other
accesses answer OKAY, except the writes to read-only registers and the refused
writes that this section and the register tables name. Reserved bits read as zero and ignore writes.
``awprot`` and ``arprot`` are ignored. An access to a unit's registers is
answered within 64 core cycles, counted from the cycle in which the last
handshake of the access completes to the first cycle of its response, or with
SLVERR if the unit does not answer.
The unit keeps such a request until it answers, and that late answer is
dropped. A write answered with SLVERR this way can still take effect. A later
access to the same unit waits until the late answer has arrived, and answers
SLVERR without reaching the unit if it has not arrived within 64 cycles.
Accesses to other units are not delayed.

Counters are 32 bits and wrap, except the byte counters, which are 64 bits.
Reading the low word of a 64-bit counter latches its high word, which the
next read of the high word returns.

Multi-word table entries take effect with the write of their commit word, so
the datapath sees either the old or the new entry. The words written ahead of
the commit (``KEY_DA_LO``, ``KEY_DA_HI``, ``WD_START_LO``, ``WD_START_HI``,
``WD_PERIOD`` and ``WD_WINDOW``) read back the value last written to them,
whether or not it has been committed. ``FWD_MASK`` reads back the mask in
effect.

A write to a read-only register changes nothing. It answers OKAY in the
global page (0x000 to 0x0FF) and among the gate registers (section 13.10),
and SLVERR everywhere else.

The settings that the port domains use (``MAX_FRAME_LEN``, ``ESTOP_DA_LO``,
``ESTOP_DA_HI`` and ``ESTOP_CTRL``) reach every port within 100 ns of the
write response. A frame in progress at that moment may be judged by either
value.

13.2 Map
--------

The address map is divided into the regions below.

.. list-table:: Regions
   :header-rows: 1

   * - Base
     - Size
     - Region
   * - 0x00000
     - 4 KiB
     - Global settings and interrupts
   * - 0x10000
     - 1 KiB per port
     - Port settings and queues
   * - 0x20000
     - 64 bytes per stream
     - Stream table
   * - 0x40000
     - 2 KiB per port
     - Gate lists
   * - 0x50000
     - 
     - Counters
   * - 0x70000
     - 8 KiB
     - Event log

Within the global region, the pages 0x100, 0x200 and 0x300 belong to the
watchdog, the emergency-stop path and the sequence unit. Every address not
listed answers SLVERR.

13.3 Global registers
---------------------

The global registers are listed below.

.. list-table:: Global registers (base 0x00000)
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x534C5453
     -
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     -
   * - 0x008
     - ``BUILD0``
     - RO
     -
     - [7:0] ports, [23:8] streams
   * - 0x00C
     - ``BUILD1``
     - RO
     -
     - [15:0] cells, [23:16] descriptors per queue
   * - 0x010
     - ``SCRATCH``
     - RW
     - 0
     -
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - One bit per source (table below)
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x030
     - ``MAX_FRAME_LEN``
     - RW
     - 1528
     - [11:0] largest wire length in bytes. A write below 64 stores 64 and
       a write above 2040 stores 2040.
   * - 0x034
     - ``ESTOP_DA_LO``
     - RW
     - 0
     - DA[31:0]. DA[47:40] is the first byte on the wire.
   * - 0x038
     - ``ESTOP_DA_HI``
     - RW
     - 0
     - [15:0] DA[47:32]
   * - 0x03C
     - ``ESTOP_CTRL``
     - RW
     - 0
     - [0] enable
   * - 0x040
     - ``ESTOP_MASK``
     - RW
     - 0
     - [P-1:0] egress ports of emergency stops
   * - 0x044
     - ``FREE_CELLS``
     - RO
     -
     - Free cells in the buffer
   * - 0x048
     - ``PORT_STATUS``
     - RO
     -
     - [P-1:0] port up
   * - 0x04C
     - ``ESTOP_RECEIVED``
     - RO
     - 0
     - Emergency-stop frames received on any port
   * - 0x050
     - ``TIME_STEP_THRESH``
     - RW
     - 8
     - Kept for software of earlier releases. The core sends every step
       above 0.1 ns to the replicas whatever its value.
   * - 0x054
     - ``REARM_THRESH``
     - RW
     - 1024
     - Re-arm threshold of the watchdog in ns (section 9.4)
   * - 0x058
     - ``TIME_STATUS``
     - RO
     - 0
     - [P-1:0] time replica locked, per port. [23:16] current time epoch

The interrupt sources are listed below. A status bit is set by its event and
cleared by writing one to it.

.. list-table:: Interrupt sources
   :header-rows: 1

   * - Bit
     - Source
   * - 0
     - A stream key could not be installed
   * - 1
     - A window was declared missing
   * - 2
     - Watchdog alarm
   * - 3
     - Event log overflow
   * - 4
     - An emergency-stop frame was received
   * - 5
     - A port went down
   * - 6
     - A transmit crossing ran empty in mid-frame. For a reset of the port
       asserted at time R, an underrun at R - 30 ns or earlier sets this
       bit, and a later one either sets it or is lost. A port reset never
       sets it.

13.4 Port registers
-------------------

Port p has the registers below at 0x10000 + p x 0x400. The gate engine's
registers are listed in section 13.10.

.. list-table:: Port registers
   :header-rows: 1
   :widths: 12 22 8 16 42

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``DEFAULT_MASK``
     - RW
     - all ports
     - [P-1:0] egress ports of non-stream frames
   * - 0x004
     - ``PCP_MAP``
     - RW
     - 0xFAC688
     - [3n+2:3n] queue for PCP n
   * - 0x040
     - ``QUEUE_PREEMPT``
     - RW
     - 0
     - [7:0] queue q belongs to the preemptable class
   * - 0x044
     - ``LATENCY_COMP``
     - RW
     - 0
     - ns added to the time when judging a gate close
   * - 0x048
     - ``HOLD_ADVANCE``
     - RW
     - 0
     - ns of hold ahead of a gate-list entry with its hold bit
   * - 0x080 + 4q
     - ``QUEUE_LIMIT[q]``
     - RW
     - ``NumCells``
     - Cell limit of queue q
   * - 0x0C0 + 4q
     - ``QUEUE_OCCUPANCY[q]``
     - RO
     - 0
     - Cells held by queue q
   * - 0x0E0 + 4q
     - ``QUEUE_DEPTH[q]``
     - RO
     - 0
     - Descriptors held by queue q

13.5 Stream table
-----------------

Stream s has the registers below at 0x20000 + s x 0x40. Offsets 0x20 to 0x37
belong to the watchdog (section 13.7) and 0x38 to 0x3F to the sequence unit
(section 13.9).

.. list-table:: Stream registers
   :header-rows: 1
   :widths: 10 16 8 66

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``KEY_DA_LO``
     - RW
     - DA[31:0] of the key
   * - 0x04
     - ``KEY_DA_HI``
     - RW
     - [15:0] DA[47:32], [27:16] VID
   * - 0x08
     - ``KEY_CTRL``
     - RW
     - [0] valid. A write commits the key: with valid set the key is
       installed in place of the stream's earlier key, with valid clear the
       stream's key is removed. The write is answered once the command is
       taken, and the change completes within 64 cycles. A later access to
       ``KEY_CTRL`` or ``KEY_STATUS`` of any stream waits for it, so a status
       read always returns the finished result.
   * - 0x0C
     - ``KEY_STATUS``
     - RO
     - [0] installed, [1] no room (or key held by another stream), [3:2]
       place: 0 table A, 1 table B, 2 overflow table. A failed install leaves
       the stream without a key. Reinstalling the key a stream already holds
       keeps its place.
   * - 0x10
     - ``FWD_MASK``
     - RW
     - [P-1:0] egress ports
   * - 0x14
     - ``FWD_CTRL``
     - RW
     - [2:0] queue, [8] sequence generation, [9] recovery, [10] drop on
       verdict, [15+P:16] tag mask (ports that get a redundancy tag), [31]
       valid. A write commits ``FWD_MASK`` and ``FWD_CTRL`` together.

The key and forwarding registers reset to zero, so no stream is valid after
reset.

13.6 Counters
-------------

Port p has the counters below at 0x50000 + p x 0x100.

.. list-table:: Port counters
   :header-rows: 1
   :widths: 14 24 62

   * - Offset
     - Name
     - Counts
   * - 0x00
     - ``RX_FRAMES``
     - Frames received on port p that reached the core, were refused by the
       receive crossing or were discarded from it by a reset of the port,
       whatever their outcome (section 6.4)
   * - 0x04, 0x08
     - ``RX_BYTES_LO``, ``_HI``
     - Stored length of the frames that reached the core (section 5.1)
   * - 0x10
     - ``DROP_FRAME_ERR``
     - Reason 1, ingress port p
   * - 0x14
     - ``DROP_OVERFLOW``
     - Reason 2, ingress port p
   * - 0x18
     - ``DROP_NO_DEST``
     - Reason 3, ingress port p
   * - 0x20
     - ``TX_FRAMES``
     - Frames sent on egress port p up to their Terminate character
       (section 6.4)
   * - 0x24, 0x28
     - ``TX_BYTES_LO``, ``_HI``
     - Stored length of those frames
   * - 0x30
     - ``DROP_PORT_DOWN``
     - Reason 7, egress port p, once per frame copy

Queue q of port p has ``DROP_QUEUE_FULL`` (reason 6) at 0x58000 + p x 0x100 +
q x 4. The per-stream counters are listed in section 13.11.

13.7 Watchdog registers
-----------------------

The watchdog's global registers are listed below.

.. list-table:: Watchdog global registers (base 0x00000)
   :header-rows: 1
   :widths: 10 22 8 10 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x100
     - ``WD_CTRL``
     - RW
     - 0
     - [0] the event log takes on-time events too
   * - 0x104
     - ``WD_ALARM``
     - RW1C
     - 0
     - [0] alarm raised, cleared by writing 1, which also drops
       ``wd_alarm_o``. [31:16] stream that raised it first (RO, kept until
       cleared)
   * - 0x110
     - ``EVLOG_WPTR``
     - RO
     - 0
     - [8:0] index of the next entry written, [16] log full
   * - 0x114
     - ``EVLOG_RPTR``
     - RW
     - 0
     - [8:0] index of the oldest unread entry
   * - 0x118
     - ``EVLOG_OVERFLOW``
     - RO
     - 0
     - Events lost because the log held 512 unread entries

Stream s has the watchdog registers below at 0x20000 + s x 0x40. A write of
``WD_CTRL_S`` commits the four words before it together with it and arms the
stream. An enable with P or W out of range stores enable 0. ``WD_START_LO``,
``WD_START_HI``, ``WD_PERIOD``, ``WD_WINDOW`` and ``WD_CTRL_S`` reset to 0.

.. list-table:: Watchdog stream registers
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x20
     - ``WD_START_LO``
     - RW
     - S[31:0] in ns
   * - 0x24
     - ``WD_START_HI``
     - RW
     - S[63:32] in ns
   * - 0x28
     - ``WD_PERIOD``
     - RW
     - P in ns, from 1,024 to 2^31
   * - 0x2C
     - ``WD_WINDOW``
     - RW
     - W in ns, from 1 to P - 1
   * - 0x30
     - ``WD_CTRL_S``
     - RW
     - [0] enable, [1] critical, [15:8] miss threshold (0 never alarms)
   * - 0x34
     - ``WD_STATUS``
     - RO
     - [0] armed, [15:8] consecutive misses

Each entry of the event log takes 16 bytes at 0x70000 + i x 0x10, laid out as
in the table below.

.. list-table:: Event log entry
   :header-rows: 1

   * - Offset
     - Fields
   * - 0x0
     - [15:0] stream, [18:16] verdict (1 early, 2 on time, 3 late, 4 missing),
       [22:20] ingress port, [24] lock, [31] valid
   * - 0x4
     - Stamp ns [31:0]
   * - 0x8
     - Stamp ns [63:32]
   * - 0xC
     - [15:0] stamp fraction in 2^-16 ns

13.8 Emergency-stop registers
-----------------------------

The emergency-stop registers are listed below. The template bytes are numbered
from the first byte of the DA, and byte 4i is in bits [7:0] of word i.

.. list-table:: Emergency-stop registers (base 0x00000)
   :header-rows: 1
   :widths: 14 22 8 8 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x200
     - ``ESTOP_FORWARDED``
     - RO
     - 0
     - Stops from ingress ports that were forwarded
   * - 0x204
     - ``ESTOP_INJECTED``
     - RO
     - 0
     - Injected stops sent
   * - 0x208
     - ``ESTOP_TRUNCATED``
     - RO
     - 0
     - Copies cut on an egress that fell a whole buffer behind
   * - 0x20C
     - ``ESTOP_TOO_LONG``
     - RO
     - 0
     - Stops cut because they exceeded 256 bytes
   * - 0x210
     - ``ESTOP_BAD_END``
     - RO
     - 0
     - Copies ended with a complemented FCS
   * - 0x220
     - ``INJ_CTRL``
     - RW
     - 0
     - [0] enable injected stops. Requests taken while clear are dropped.
   * - 0x240 + 4i
     - ``INJ_TEMPLATE[i]``
     - RW
     - 0
     - Bytes 4i to 4i + 3 of the injected frame, i from 0 to 14

13.9 Sequence registers
-----------------------

The sequence unit has one global register, ``SEQ_TICK`` at 0x300 (RW, reset
1000). It holds the tick period of the recovery timers in ns, counted in whole
core cycles, and 0 stops the timers. Stream s has the registers below at
0x20000 + s x 0x40. The reset value of ``SEQ_CTRL`` is 0. A write of
``SEQ_CTRL`` resets the stream's recovery
state, so its next frame is accepted, and leaves its generator as it is.

.. list-table:: Sequence stream registers
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x38
     - ``SEQ_CTRL``
     - RW
     - [5:0] history length from 1 to 32. A written value above 32 is
       stored as 32, and 0 is stored as 0 and acts as 1. [15:6] read as 0.
       [31:16] reset timeout in ticks (0 never times out)
   * - 0x3C
     - ``SEQ_STATUS``
     - RO
     - [15:0] next generated number, [31:16] latest accepted number (0 until
       the first frame accepted after the core reset or a ``SEQ_CTRL``
       write)

13.10 Gate registers
--------------------

Port p has the gate registers below at 0x10000 + p x 0x400. A change request
with ``ADMIN_CYCLE`` or ``ADMIN_LEN`` out of range answers SLVERR and changes
nothing. While a change is pending, writes to the administrative settings and
list answer SLVERR. Writes to the read-only registers are ignored.

.. list-table:: Gate registers
   :header-rows: 1
   :widths: 10 20 8 8 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x100
     - ``GATE_CTRL``
     - RW
     - 0
     - [0] enable the gate engine. Clearing it opens every gate, drops hold,
       cancels a pending change and leaves no active list. [1] change
       request, written 1 to request and read 1 while pending. A write that
       sets the request bit and clears the enable bit answers SLVERR and
       changes nothing. A request while a change is pending has no effect.
   * - 0x104
     - ``GATE_STATUS``
     - RO
     - 0x00FF0000
     - [0] operational list active, [1] change pending, [13:8] current entry,
       [23:16] current gates, [24] hold
   * - 0x108
     - ``ADMIN_BASE_LO``
     - RW
     - 0
     - Base time ns [31:0]
   * - 0x10C
     - ``ADMIN_BASE_HI``
     - RW
     - 0
     - Base time ns [63:32]
   * - 0x110
     - ``ADMIN_CYCLE``
     - RW
     - 0
     - Cycle time in ns, from 1,024 to 2^31
   * - 0x114
     - ``ADMIN_LEN``
     - RW
     - 0
     - [6:0] entries, from 1 to 64
   * - 0x120 to 0x12C
     - ``OPER_BASE_LO``, ``OPER_BASE_HI``, ``OPER_CYCLE``, ``OPER_LEN``
     - RO
     - 0
     - The operational settings

The gate lists of port p are at 0x40000 + p x 0x800. Administrative entry e
is at offset 8e (interval in ns) and 8e + 4 ([7:0] gate bits, [8] hold). The
operational list is readable at offset 0x400 + 8e in the same layout. Entries
have no reset value and must be written before a change request uses them.
Offsets 0x200 to 0x3FF and 0x600 to 0x7FF answer SLVERR.

13.11 Stream counters
---------------------

Stream s has the counters below at 0x60000 + s x 0x40.

.. list-table:: Stream counters
   :header-rows: 1
   :widths: 12 24 64

   * - Offset
     - Name
     - Counts
   * - 0x00
     - ``WD_EARLY``
     - Early verdicts
   * - 0x04
     - ``WD_ON_TIME``
     - On-time verdicts
   * - 0x08
     - ``WD_LATE``
     - Late verdicts
   * - 0x0C
     - ``WD_MISSING``
     - Missing windows, late ones included
   * - 0x10
     - ``DROP_WATCHDOG``
     - Reason 4
   * - 0x14
     - ``WD_NO_VERDICT``
     - Frames of an enabled stream that got no verdict
   * - 0x20
     - ``SEQ_PASSED``
     - Frames accepted by recovery
   * - 0x24
     - ``SEQ_DUPLICATE``
     - Duplicates discarded
   * - 0x28
     - ``SEQ_OUT_OF_ORDER``
     - Frames accepted out of order
   * - 0x2C
     - ``SEQ_ROGUE``
     - Rogue frames discarded
   * - 0x30
     - ``SEQ_LOST``
     - Numbers skipped by a jump ahead
   * - 0x34
     - ``SEQ_RESETS``
     - History resets by timeout
   * - 0x38
     - ``DROP_RECOVERY``
     - Reason 5
