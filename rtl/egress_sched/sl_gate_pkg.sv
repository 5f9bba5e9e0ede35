// =============================================================================
// sl_gate_pkg.sv: gate engine sizes and types
// =============================================================================

package sl_gate_pkg;

  import sl_pkg::*;

  // ===========================================================================
  // Lists
  // ===========================================================================

  localparam int unsigned MaxEntries = 64;
  localparam int unsigned EntryW = $clog2(MaxEntries);
  localparam int unsigned ListLenW = EntryW + 1;
  localparam int unsigned IntervalW = 32;
  localparam int unsigned CycleW = 32;
  localparam int unsigned NumLists = 2;
  localparam int unsigned RamAddrW = EntryW + 1;
  localparam int unsigned RamDepth = NumLists * MaxEntries;

  // Cycle times accepted by a change request, in ns
  localparam logic [CycleW-1:0] MinCycleNs = 32'd1024;
  localparam logic [CycleW-1:0] MaxCycleNs = 32'h8000_0000;

  // The offset and the closes are filled in when a change is requested. The
  // offset is the entry's start in its cycle. For each queue, close names the
  // first entry after this one, in this cycle or the next, that is shown and
  // shuts the queue's gate, and it names the entry itself when no shown entry
  // shuts it.
  typedef struct packed {
    logic [NumQueues-1:0][EntryW-1:0] close;
    logic [CycleW-1:0]                offset;
    logic                             hold;
    logic [NumQueues-1:0]             gates;
    logic [IntervalW-1:0]             interval;
  } gate_entry_t;

  localparam int unsigned GateWordW = $bits(gate_entry_t);

  // ===========================================================================
  // Schedule window
  // ===========================================================================

  // The current entry and the two that follow it
  localparam int unsigned NumSlots = 3;

  // Time left to a slot's end, signed. Ends in the window, the closes and the
  // change time are kept modulo 2^RemW, which is exact while the time left
  // lies within half that range. A close lies at most two cycles ahead, which
  // fits with room to spare, and a time jump that could leave it is caught
  // apart.
  localparam int unsigned RemW = 35;
  localparam int unsigned EndW = RemW;

  // The window subtracts the low part in one cycle and the high part in the
  // next
  localparam int unsigned RemLoW = 18;
  localparam int unsigned RemHiW = RemW - RemLoW;

  // An entry as placed in the window, with the low bits of its end time
  typedef struct packed {
    logic [EndW-1:0]      end_ns;
    logic [NumQueues-1:0] gates;
    logic                 hold;
    logic [EntryW-1:0]    index;
    logic                 half;
    logic                 first;
    logic                 endless;
  } gate_slot_t;

  // Time left after LATENCY_COMP, clamped, and five times that value. Five
  // times the clamp exceeds four times the wire bytes of any length that
  // LenW holds, so the clamp never changes a fit decision.
  localparam int unsigned AvailW = 12;
  localparam int unsigned Avail5W = AvailW + 3;

  // ===========================================================================
  // Changes
  // ===========================================================================

  // The new list starts at the first cycle start at or after the request time
  // plus this lead, which covers the computation and the window refill
  localparam logic [31:0] ChangeLeadNs = 32'd512;

  // ===========================================================================
  // Wire time of a frame
  // ===========================================================================

  // Bytes on the wire besides the stored frame: redundancy tag (always
  // counted), FCS, preamble with delimiter, and the mean gap
  localparam int unsigned WireExtraBytes = RtagBytes + FcsBytes + 8 + 12;

  // A stored frame shorter than this is padded
  localparam int unsigned PadToBytes = MinPayloadBytes - RtagBytes;

  localparam int unsigned WireBytesW = LenW + 1;
  localparam int unsigned Need4W = WireBytesW + 2;

  // Four times the wire bytes, compared with five times the ns left, so that
  // 0.8 ns per byte needs no divide
  function automatic logic [Need4W-1:0] need4_of(logic [LenW-1:0] len);
    logic [WireBytesW-1:0] bytes;
    bytes = (len < LenW'(PadToBytes)) ? WireBytesW'(PadToBytes) : WireBytesW'(len);
    bytes = bytes + WireBytesW'(WireExtraBytes);
    return {bytes, 2'b00};
  endfunction

endpackage
