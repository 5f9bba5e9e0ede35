// =============================================================================
// sl_estop_pkg.sv: emergency-stop path sizes and constants
// =============================================================================

package sl_estop_pkg;

  import sl_pkg::*;

  // ===========================================================================
  // Sources
  // ===========================================================================

  // Ingress ports first, then the injected-frame generator, so that the
  // generator loses every tie of arrival
  localparam int unsigned NumSrc = NumPorts + 1;
  localparam int unsigned SrcW = $clog2(NumSrc);
  localparam int unsigned GenSrc = NumPorts;

  // ===========================================================================
  // Stop buffers
  // ===========================================================================

  localparam int unsigned StopWordBytes = XgmiiDataW / 8;
  localparam int unsigned StopMaxBytes = 256;
  localparam int unsigned StopMaxWords = StopMaxBytes / StopWordBytes;
  localparam int unsigned StopCntW = $clog2(StopMaxWords + 1);

  // Every source has one ring that holds the longest stop
  localparam int unsigned RingWords = StopMaxWords;
  localparam int unsigned RingW = $clog2(RingWords);
  localparam int unsigned PtrW = RingW + 1;

  // Stop entries: four per source, one for each minimum-size stop the ring holds
  localparam int unsigned EntriesPerSrc = 4;
  localparam int unsigned EntryLocalW = $clog2(EntriesPerSrc);
  localparam int unsigned NumEntries = NumSrc * EntriesPerSrc;
  localparam int unsigned EntryW = $clog2(NumEntries);

  // ===========================================================================
  // Injected stops
  // ===========================================================================

  localparam int unsigned InjBytes = 60;
  localparam int unsigned InjWords = (InjBytes + StopWordBytes - 1) / StopWordBytes;
  localparam int unsigned InjWordW = $clog2(InjWords);
  localparam int unsigned InjLastBytes = InjBytes - (InjWords - 1) * StopWordBytes;
  localparam int unsigned TemplateRegs = InjBytes / 4;
  localparam int unsigned HandleByte = 14;
  localparam int unsigned ReasonByte = 16;

  // A generator slot that has waited this long for a slow egress may be taken
  // back by a waiting request
  localparam int unsigned HoldCycles = 2048;
  localparam int unsigned HoldW = $clog2(HoldCycles + 1);

  // ===========================================================================
  // Read lanes
  // ===========================================================================

  // Each lane serves two egresses, one word per core cycle between them
  localparam int unsigned ReadLanes = NumPorts / 2;

  // ===========================================================================
  // Counters
  // ===========================================================================

  localparam int unsigned IncW = $clog2(NumEntries * NumPorts + NumPorts + 1);
  localparam int unsigned EventCntW = 8;

  // ===========================================================================
  // Words
  // ===========================================================================

  // Closes a stop that the core cut, so the egress MAC sends a complemented FCS
  localparam sl_estop_word_t EndWord = '{
      data: '0,
      nbytes: '0,
      first: 1'b0,
      last: 1'b1,
      bad: 1'b1
  };

endpackage
