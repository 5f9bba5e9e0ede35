// =============================================================================
// sl_wd_pkg.sv: watchdog sizes and internal types
// =============================================================================

package sl_wd_pkg;

  import sl_pkg::*;

  // ===========================================================================
  // Deadline engine
  // ===========================================================================

  localparam int unsigned SlotShift = 10;
  localparam int unsigned NumSlots = 64;
  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned SlotNumW = TimeNsW - SlotShift;
  localparam int unsigned DueEntries = 64;
  localparam int unsigned DueIdxW = $clog2(DueEntries);

  // Time from a window close until its due entry records the port delimiter
  // counts. A delimiter reaches the count register at most 23.2 ns after its
  // stamp (first word after a lane-4 start), and the synchronizer and the
  // count register of the due set add up to 10 ns with a late metastable
  // stage. Engine time trails core time by a cycle, which leaves 1.3 ns for
  // the replica's locked error of 0.25 ns.
  localparam int unsigned CloseDelayNs = 32;

  // A closed window waits this long after its close for the outcomes of its
  // pending frames: one frame of 2,040 bytes at 10 Gb/s plus the pipeline
  localparam int unsigned PendBoundNs = 2000;

  // Store of closed windows with pending frames. Each port can hold four
  // frames between verdict and the service engine's use of their outcome:
  // one express and one preemptable frame being received and two that have
  // ended. A window moves into the store when its stream is re-armed, and
  // such a re-arm is picked only while enough records are free for every
  // re-arm picked in the cycles that the free count trails: the pick, the
  // service stages, the hand-off register, the record write and the count
  // register. Only these re-arms take records, and a record is freed only
  // once its end is applied, so the guard holds however long that takes.
  localparam int unsigned KeptPerPort = 4;
  localparam int unsigned KeptGuard = 9;
  localparam int unsigned KeptEntries = KeptPerPort * NumPorts + KeptGuard;
  localparam int unsigned KeptIdxW = $clog2(KeptEntries);
  localparam int unsigned KeptCountW = $clog2(KeptEntries + 1);

  // A record of the store ends as failed at the sixteenth commit of its
  // stream or step, so that its stream's window tag cannot come round to its
  // own while it waits
  localparam int unsigned MoveW = 4;

  // Engine time bits that the due entries and pending bounds compare
  localparam int unsigned CloseLoW = 20;
  localparam int unsigned DeadlineW = 24;

  // A port's delimiter count is used once the port has been up this many
  // cycles
  localparam int unsigned UpSettle = 4;
  localparam int unsigned UpAgeW = $clog2(UpSettle + 1);

  // ===========================================================================
  // Stream configuration
  // ===========================================================================

  localparam logic [31:0] PeriodMin = 32'd1024;
  localparam logic [31:0] PeriodMax = 32'h8000_0000;
  localparam int unsigned ThreshW = 8;
  localparam int unsigned MissW = 8;
  localparam int unsigned PendW = 4;

  // Committed stream words
  typedef struct packed {
    logic [TimeNsW-1:0] start;
    logic [31:0]        period;
    logic [31:0]        width;
  } sl_wd_sched_t;

  // Window state of one stream, one copy per verdict lane and one for the
  // service engine. The late span is half the gap rounded down, kept added to
  // the width. A window open across a step is quiet, and the window after it
  // keeps that as quiet_before, so late stamps of the quiet window get no
  // verdict after it has retired.
  typedef struct packed {
    logic [TimeNsW-1:0] open;
    logic [31:0]        width;
    logic [31:0]        period;
    logic [32:0]        width_late;
    logic [WdWinW-1:0]  tag;
    logic               quiet;
    logic               quiet_before;
    logic               critical;
    logic [ThreshW-1:0] thresh;
  } sl_wd_win_t;

  localparam int unsigned WinW = $bits(sl_wd_win_t);

  // ===========================================================================
  // Counters
  // ===========================================================================

  localparam int unsigned NumCounters = 8;
  localparam int unsigned CntIdxW = $clog2(NumCounters);

  localparam logic [CntIdxW-1:0] CntEarly = 3'd0;
  localparam logic [CntIdxW-1:0] CntOnTime = 3'd1;
  localparam logic [CntIdxW-1:0] CntLate = 3'd2;
  localparam logic [CntIdxW-1:0] CntMissing = 3'd3;
  localparam logic [CntIdxW-1:0] CntDrop = 3'd4;
  localparam logic [CntIdxW-1:0] CntNoVerdict = 3'd5;
  localparam int unsigned CntUsed = 6;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [CntIdxW-1:0] index;
  } sl_wd_cnt_t;

  // ===========================================================================
  // Service requests and the event log
  // ===========================================================================

  // How a retired window ended
  typedef enum logic [1:0] {
    EndGood    = 2'd0,
    EndMissing = 2'd1,
    EndPending = 2'd2
  } sl_wd_end_e;

  localparam int unsigned LogDepth = 512;
  localparam int unsigned LogIdxW = $clog2(LogDepth);

  localparam logic [InjReasonW-1:0] InjReasonMisses = 4'd1;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Lowest set bit of a vector, alone. The bits below each bit are ORed in
  // a prefix tree of log2 levels.
  function automatic logic [NumStreams-1:0] lowest_one(logic [NumStreams-1:0] bits);
    logic [NumStreams-1:0] below;
    below = bits << 1;
    for (int unsigned span = 1; span < NumStreams; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  // Lowest set bit of a vector, with a found flag, its index taken by an OR
  // tree
  function automatic logic [StreamW:0] first_stream(logic [NumStreams-1:0] bits);
    logic [NumStreams-1:0] lowest;
    logic [   StreamW-1:0] index;
    lowest = lowest_one(bits);
    index  = '0;
    for (int unsigned i = 0; i < NumStreams; i++) begin
      if (lowest[i]) begin
        index |= StreamW'(i);
      end
    end
    return {|bits, index};
  endfunction

  // Unsigned a < b over the width of time. Synthesis builds a comparison as
  // one carry chain, so each of eight blocks is compared alone and the blocks
  // are combined by a tree. Narrower values are zero-extended.
  localparam int unsigned CmpBlocks = 8;
  localparam int unsigned CmpBlockW = TimeNsW / CmpBlocks;

  function automatic logic time_below(logic [TimeNsW-1:0] a, logic [TimeNsW-1:0] b);
    logic [CmpBlocks-1:0] block_lt;
    logic [CmpBlocks-1:0] block_eq;
    for (int unsigned k = 0; k < CmpBlocks; k++) begin
      block_lt[k] = a[k*CmpBlockW+:CmpBlockW] < b[k*CmpBlockW+:CmpBlockW];
      block_eq[k] = a[k*CmpBlockW+:CmpBlockW] == b[k*CmpBlockW+:CmpBlockW];
    end
    for (int unsigned span = 1; span < CmpBlocks; span = span * 2) begin
      for (int unsigned k = 0; k + span < CmpBlocks; k = k + 2 * span) begin
        block_lt[k] = block_lt[k+span] || (block_eq[k+span] && block_lt[k]);
        block_eq[k] = block_eq[k+span] && block_eq[k];
      end
    end
    return block_lt[0];
  endfunction

  // Sum a + b + carry_in over the width of time, with the carry out on top.
  // The carries come from a prefix tree of log2 levels, as synthesis would
  // build a chain through every bit. Narrower sums take the low bits of
  // zero-extended operands, and their carry out is the bit above them.
  function automatic logic [TimeNsW:0] fast_sum(logic [TimeNsW-1:0] a, logic [TimeNsW-1:0] b,
                                                logic carry_in);
    logic [TimeNsW-1:0] half;
    logic [TimeNsW-1:0] generate_bits;
    logic [TimeNsW-1:0] propagate_bits;
    half = a ^ b;
    generate_bits = a & b;
    propagate_bits = half;
    generate_bits[0] = generate_bits[0] || (propagate_bits[0] && carry_in);
    for (int unsigned span = 1; span < TimeNsW; span = span * 2) begin
      for (int unsigned i = TimeNsW - 1; i >= span; i--) begin
        generate_bits[i]  = generate_bits[i] || (propagate_bits[i] && generate_bits[i-span]);
        propagate_bits[i] = propagate_bits[i] && propagate_bits[i-span];
      end
    end
    return {generate_bits[TimeNsW-1], half ^ {generate_bits[TimeNsW-2:0], carry_in}};
  endfunction

endpackage
