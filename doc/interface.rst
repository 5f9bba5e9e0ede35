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
XGMII-class interface. Classification, the cell buffer, the queues and the
egress scheduler run in one 400 MHz core domain. Frames are stored as linked
lists of 32-byte cells and leave from eight queues per egress port. Software
reaches the block through an AXI4-Lite slave on the core clock.

This document specifies what is seen at the ports and in the registers. It is
the reference for the transaction-level model of the testbench. Features that
are not built in this release are specified where their registers or formats
are already fixed, and are marked as not built.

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
     - The port's MACs stop at once and its transmit output is idle. Frames
       held in the port's receive crossings are discarded without a count.
       A frame from port p that the core was storing when the port went down
       is dropped and counted under reason 1 (frame error) for port p. Every
       frame queued for port p is flushed and counted under reason 7 (port
       down) once per queued copy, and frames still arriving for port p are
       counted the same way until the port is up again. A frame that the
       core was reading for port p is abandoned and counted under reason 7.
       Cells already handed to the port's transmit crossing are lost with the
       crossing's contents (at most eight cells per class, already counted in
       ``TX_FRAMES``). The port takes no frame until it is up again, and then
       only from the next frame start on the wire. Other ports are not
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
     - AXI4-Lite slave, 20-bit byte address, 32-bit data (section 10)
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
       backpressure. Not built: held low.
   * - ``wd_alarm_o``
     - out
     - core
     - A critical stream reached its miss threshold, held until cleared.
       Not built: held low.
   * - ``wd_missing_o[NumStreams]``
     - out
     - core
     - One-cycle pulse per stream in the cycle its window is declared
       missing. Not built: held low.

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
(bytes 12 to 17). All fields are big-endian.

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
with the stream index as handle and the frame's sequence number. Until the
sequence unit is built, that number is the one received in the frame's own
tag, or zero for a frame that arrived without one.

4.3 Fragment marking
--------------------

Preemptable traffic is sent as fragments. The first fragment of a frame
carries a start delimiter with the frame count (the frame number modulo 4),
and each later fragment carries a continuation delimiter with the same frame
count and a fragment count (1 for the first continuation, then incrementing
modulo 4). Every fragment but the last ends with an mCRC instead of the FCS.
The mCRC is the CRC-32 register over all frame bytes sent so far in the frame,
complemented as for an FCS and then XORed with 0x0000FFFF. The last fragment
ends with the normal FCS of the whole frame. Every fragment except the last
holds at least 64 bytes counting its mCRC, and the last holds at least 64
bytes counting its FCS, so a frame shorter than 128 bytes is never split.
The minimum fragment is fixed at 64 bytes.

Reassembly of preemptable frames and fragmentation on transmit are not built
in this release. A received start or continuation fragment is dropped under
reason 1, and preemptable queues are sent as whole express-format frames.

Neither the redundancy tag nor the fragment marking claims conformance to a
public standard.

4.4 Emergency-stop frames
-------------------------

A frame whose destination address equals ``ESTOP_DA`` while
``ESTOP_CTRL.enable`` is set is an emergency stop. It never enters the buffer
or the queues. The emergency-stop path is not built in this release: such
frames are discarded and counted in ``ESTOP_DISCARDED``.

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
     - Start or continuation delimiter (until reassembly is built)
   * - Overflow
     - The receive crossing or the buffer could not take the frame

The stored frame runs from the destination address to the byte before the
FCS with any redundancy tag removed. Its length is the frame's length in every
counter and in the cell count, ``cells = ceil(length / 32)``.

5.2 Timestamps
--------------

Each frame is stamped with the time of its delimiter byte: the port's time
for the word holding that byte plus 0.8 ns for each lane before it, at a
resolution of 2^-16 ns. The per-port time replica is not built in this
release, so stamps are not yet used.

6 Forwarding
============

6.1 Stream identification
-------------------------

A frame is a stream frame when either of the following holds:

* It carries a redundancy tag whose handle is below ``NumStreams`` and names a
  stream whose forwarding entry is valid (``FWD_CTRL.valid``).
* It carries no redundancy tag, and its key {DA, VID} matches a key
  installed for a stream whose forwarding entry is valid. VID is the VLAN
  identifier, or 0 for an untagged frame.

Every other frame is a non-stream frame. A redundancy tag with any other
handle is still removed.

Keys are installed by stream over the register port (section 10.4). The
hardware places each key in one of two four-way tables or in a 16-entry
overflow table, so every stream of the table can hold a key. A key is unique:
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
     - Frame error: XGMII, CRC, runt, oversize, fragment, or cut by a reset
       of its ingress port
     - ingress port
     - ``DROP_FRAME_ERR``
   * - 2
     - Overflow: receive crossing full, buffer exhausted mid-frame, header
       record lost
     - ingress port
     - ``DROP_OVERFLOW``
   * - 3
     - No destination left after removing the ingress port
     - ingress port
     - ``DROP_NO_DEST``
   * - 4
     - Watchdog drop (not built)
     - stream
     - not built
   * - 5
     - Recovery discard (not built)
     - stream
     - not built
   * - 6
     - Descriptor ring full, or queue cell limit exceeded
     - egress queue
     - ``DROP_QUEUE_FULL``
   * - 7
     - Egress port down, at enqueue or flushed from a queue
     - egress port
     - ``DROP_PORT_DOWN``

A frame is admitted to queue q of egress port e when the ring has a free
descriptor and ``QUEUE_OCCUPANCY[q] + cells <= QUEUE_LIMIT[q]``. Occupancy
rises when a frame is admitted and falls when the frame has been read out or
flushed.

6.4 Delivery invariant
----------------------

For every frame received while its port was up, and for every destination in
its mask after removing the ingress port, the frame either leaves that port
exactly once or is counted under exactly one reason. Frames dropped under
reasons 1 to 3 count once in total, not per destination. The counters that
close the balance per ingress port are ``RX_FRAMES``, ``DROP_FRAME_ERR``,
``DROP_OVERFLOW`` and ``DROP_NO_DEST``, and per egress port ``TX_FRAMES``,
``DROP_QUEUE_FULL`` and ``DROP_PORT_DOWN``.

6.5 Ordering
------------

Each queue is a FIFO. Frames enter the queues in the order in which their
last bytes reach the core. Two frames completing in one core cycle enter
lower ingress port first, express before preemptable. Frames of one stream
from one ingress port therefore leave every egress port in the order they
arrived.

7 Transmission
==============

Each egress port serves its express class, then its preemptable class. A
queue belongs to the preemptable class when its ``QUEUE_PREEMPT`` bit is set.
Until the gate engine is built every gate is open and the port never holds.

A class selects its next frame when its previous frame has been read out and
its transmit crossing holds at most four cells. The preemptable class selects
only while the express class is also ready to select and has nothing waiting.
The frame selected is the head of the highest-numbered non-empty queue of the
class at that moment. A selected preemptable frame is sent after every express
frame that starts before it, so express traffic that arrives after the
selection delays it.

A transmitted frame consists of the stored frame with the redundancy tag
inserted where the descriptor asks for it, padded with zero bytes to 60 bytes
when shorter, and followed by a newly computed FCS. It starts in lane 0 or
lane 4 after the preamble and the express delimiter 0xD5.

The gap from the Terminate character (inclusive) to the next Start character
(exclusive) is between 9 and 15 bytes. A deficit idle count keeps the mean
gap at 12 bytes, so a port carries line rate for every frame length.

If the transmit crossing runs empty in mid-frame, the frame ends at once with
the complement of the correct FCS, so that every receiver discards it. This
never happens at line rate with no egress oversubscribed.

8 Features not built in this release
====================================

The rules below are fixed for the units that are built later. They are given
so that the register map and the frame formats need not change.

8.1 Emergency-stop path
-----------------------

The core channel forwards one emergency stop at a time, from ingress
emergency-stop FIFOs in order of arrival (lower port first on a tie) and from
the injected-frame generator, to the emergency-stop FIFO of every port in
``ESTOP_MASK`` except the ingress port. A port that is down is skipped. A port
whose emergency-stop FIFO is full never stalls the channel: each egress FIFO
holds at least the words of every stop that can arrive during one
maximum-size express frame, and a stop that still finds no room is truncated
on that port only and ends with a complemented FCS. The egress MAC starts a
stop once four words or the whole frame are present, and ends it with a
complemented FCS when the ingress reports an error, a truncation or a reset
after forwarding started, or when its FIFO runs dry before the end.

8.2 Arrival watchdog
--------------------

Window k of a stream opens at S + kP and closes W later. A frame whose
timestamp t lies in [open, close) is on time. A frame in the first half of the
gap after a close is late for that window, and one in the second half is early
for the next. A window without an on-time frame is missing, and
``wd_missing_o`` pulses for its stream in the cycle it is declared missing,
within 80 ns of the close.

Each window keeps a count of on-time frames that are good or still pending.
A frame that ends with a frame error or overflow decrements it. The window is
missing only if the count is zero at the close, or if it falls to zero after
the close, which raises a late missing event. A window satisfied by one
replica therefore stays satisfied when the other replica fails.

Every SFD of a port, including those of emergency stops, runts cut before byte
22 and frames whose header record was lost, produces exactly one header
record (void when it carries no header), numbered in SFD order. A window close
waits only for the verdicts of records numbered before the close, and ports
that are down are excluded, so a port that goes idle never holds a close.

The core compares every step of ``ptp_time_i`` with the increment expected
from the current rate. Any departure above 0.1 ns is sent to the port time
replicas as a step with a new epoch, so a stamp is never off by a step that
was too small to count.

8.3 Preemption
--------------

The minimum fragment is 64 bytes. The longest wait of an express frame or an
emergency stop behind a preemptable frame is therefore the tail that cannot
be split, at most 127 bytes plus the mCRC and one gap.

9 Concurrent requests
=====================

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
   * - Two frames complete in one cycle
     - Lower ingress port first, express before preemptable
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
       its class.
   * - Egress port goes down while a frame for it is being enqueued
     - Counted under reason 7 for that port
   * - Interrupt event in the cycle its status bit is cleared
     - The bit stays set
   * - Two emergency stops at once
     - Served in order of arrival, lower port first on a tie. Until the path
       is built both are discarded and counted.
   * - A stream frame arrives as its window retires (not built)
     - The verdict is applied first, then the retirement

10 Registers
============

10.1 Access
-----------

Registers are 32 bits wide at byte addresses aligned to four. The AXI4-Lite
slave serves one access at a time. A write completes when both its address
and its data have arrived, and its response is given after the register or
table has taken the value. An access to an address not listed, and a write
whose ``wstrb`` is not 0xF, answers SLVERR (0b10) and changes nothing. Every
other access answers OKAY. Reserved bits read as zero and ignore writes.
``awprot`` and ``arprot`` are ignored. An access to a unit's registers is
answered within 64 core cycles, or with SLVERR if the unit does not answer.

Counters are 32 bits and wrap, except the byte counters, which are 64 bits.
Reading the low word of a 64-bit counter latches its high word, which the
next read of the high word returns.

Multi-word table entries take effect with the write of their last word, so the
datapath sees either the old or the new entry. Reads return the entry in
effect.

The settings that the port domains use (``MAX_FRAME_LEN``, ``ESTOP_DA_LO``,
``ESTOP_DA_HI`` and ``ESTOP_CTRL``) reach every port within 100 ns of the
write response. A frame in progress at that moment may be judged by either
value.

10.2 Map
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
     - Gate lists (not built)
   * - 0x50000
     - 
     - Counters
   * - 0x70000
     - 8 KiB
     - Event log (not built)

Addresses in a region that is not built answer SLVERR.

10.3 Global registers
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
     - ``ESTOP_DISCARDED``
     - RO
     - 0
     - Emergency-stop frames discarded
   * - 0x050
     - ``TIME_STEP_THRESH``
     - RW
     - 8
     - Step threshold of the time replicas in ns (not built)
   * - 0x054
     - ``REARM_THRESH``
     - RW
     - 1024
     - Re-arm threshold of the watchdog in ns (not built)

The interrupt sources are listed below. A status bit is set by its event and
cleared by writing one to it.

.. list-table:: Interrupt sources
   :header-rows: 1

   * - Bit
     - Source
   * - 0
     - A stream key could not be installed
   * - 1
     - A window was declared missing (not built)
   * - 2
     - Watchdog alarm (not built)
   * - 3
     - Event log overflow (not built)
   * - 4
     - An emergency-stop frame was received
   * - 5
     - A port went down
   * - 6
     - A transmit crossing ran empty in mid-frame (not built)

10.4 Port registers
-------------------

Port p has the registers below at 0x10000 + p x 0x400. Offsets 0x100 to
0x3FF are reserved for the gate engine and answer SLVERR.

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
     - ns added to the time when judging a gate close (not built)
   * - 0x048
     - ``HOLD_ADVANCE``
     - RW
     - 0
     - ns of hold ahead of a gate-list entry with its hold bit (not built)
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

10.5 Stream table
-----------------

Stream s has the registers below at 0x20000 + s x 0x40. Offsets 0x20 to 0x3F
belong to the watchdog and the sequence unit and answer SLVERR until built.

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
       verdict, [23:16] tag mask (ports that get a redundancy tag), [31]
       valid. A write commits ``FWD_MASK`` and ``FWD_CTRL`` together.

The key and forwarding registers reset to zero, so no stream is valid after
reset.

10.6 Counters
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
     - Frames received on port p that reached the core, whatever their
       outcome
   * - 0x04, 0x08
     - ``RX_BYTES_LO``, ``_HI``
     - Stored length of those frames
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
     - Frames read in full toward egress port p
   * - 0x24, 0x28
     - ``TX_BYTES_LO``, ``_HI``
     - Stored length of those frames
   * - 0x30
     - ``DROP_PORT_DOWN``
     - Reason 7, egress port p, once per frame copy

Queue q of port p has ``DROP_QUEUE_FULL`` (reason 6) at 0x58000 + p x 0x100 +
q x 4. The per-stream counters at 0x60000 are not built.
