// =============================================================================
// seq_ref_pkg.sv: reference of sequence generation and vector recovery
// =============================================================================

package seq_ref_pkg;
  import sl_pkg::*;

  localparam int MaxHistory = 32;
  localparam int SeqSpace = 65536;
  localparam int MaxAge = 65535;

  // Decision of one frame, as named in the recovery table
  typedef enum int {
    RefNone,
    RefReset,
    RefInOrder,
    RefAhead,
    RefLate,
    RefDuplicate,
    RefRogue
  } ref_cls_e;

  // Counters in register order from offset 0x20
  typedef enum int {
    RefPassed,
    RefDuplicates,
    RefOutOfOrder,
    RefRogues,
    RefLost,
    RefResets,
    RefDropRecovery
  } ref_cnt_e;

  localparam int NumRefCounters = 7;

  function automatic bit ref_accepts(ref_cls_e cls);
    return cls == RefReset || cls == RefInOrder || cls == RefAhead || cls == RefLate;
  endfunction

  function automatic bit ref_discards(ref_cls_e cls);
    return cls == RefDuplicate || cls == RefRogue;
  endfunction

  // Written from the decision table. A stream remembers its latest accepted
  // number and, for k = 0 to 31, whether number latest - k was accepted.
  class seq_ref;
    int     hist_len    [NumStreams];
    int     timeout     [NumStreams];
    bit     started     [NumStreams];
    int     latest      [NumStreams];
    bit     seen        [NumStreams] [    MaxHistory];
    int     age         [NumStreams];
    int     gen         [NumStreams];
    longint count       [NumStreams] [NumRefCounters];
    bit     touched     [NumStreams];

    // Period of the timer tick in cycles, 0 when stopped
    longint tick_ns;
    int     tick_cycles;
    int     tick_phase;

    function new();
      reset();
    endfunction

    function void reset();
      for (int s = 0; s < NumStreams; s++) begin
        hist_len[s] = 0;
        timeout[s]  = 0;
        started[s]  = 1'b0;
        latest[s]   = 0;
        age[s]      = 0;
        gen[s]      = 0;
        touched[s]  = 1'b0;
        for (int k = 0; k < MaxHistory; k++) seen[s][k] = 1'b0;
        for (int c = 0; c < NumRefCounters; c++) count[s][c] = 0;
      end
      set_tick_ns(1000);
    endfunction

    // -------------------------------------------------------------------------
    // Settings
    // -------------------------------------------------------------------------

    function int length(int s);
      if (hist_len[s] == 0) return 1;
      return hist_len[s];
    endfunction

    function void write_ctrl(int s, logic [31:0] value);
      int len;
      len = int'(value[5:0]);
      hist_len[s] = (len > MaxHistory) ? MaxHistory : len;
      timeout[s] = int'(value[31:16]);
      started[s] = 1'b0;
      touched[s] = 1'b1;
    endfunction

    function logic [31:0] read_ctrl(int s);
      return {16'(timeout[s]), 10'h0, 6'(hist_len[s])};
    endfunction

    function logic [31:0] read_status(int s);
      return {started[s] ? 16'(latest[s]) : 16'h0, 16'(gen[s])};
    endfunction

    function logic [31:0] read_count(int s, int c);
      return 32'(count[s][c]);
    endfunction

    // round(ns / 2.5) cycles and at least one. The period restarts with the
    // cycle that the caller names as its first.
    function void set_tick_ns(longint ns);
      longint half;
      tick_ns = ns;
      if (ns == 0) begin
        tick_cycles = 0;
      end else begin
        half = 2 * ns;
        tick_cycles = int'((half + 2) / 5);
        if (tick_cycles == 0) tick_cycles = 1;
      end
      tick_phase = 0;
    endfunction

    // Called once per cycle, with the first cycle of a period as 1
    function bit tick_of_cycle();
      if (tick_cycles == 0) return 1'b0;
      tick_phase++;
      if (tick_phase > tick_cycles) begin
        tick_phase = 1;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Decisions
    // -------------------------------------------------------------------------

    function int distance(int s, int seq);
      int d;
      d = (seq - latest[s] + SeqSpace) % SeqSpace;
      if (d >= SeqSpace / 2) d -= SeqSpace;
      return d;
    endfunction

    function bit expired(int s);
      return timeout[s] != 0 && age[s] >= timeout[s];
    endfunction

    // One tagged frame of a recovery stream
    function ref_cls_e judge(int s, int seq);
      int d;
      int len;
      bit shifted[MaxHistory];
      ref_cls_e cls;
      touched[s] = 1'b1;
      if (!started[s] || expired(s)) begin
        if (started[s]) count[s][RefResets]++;
        started[s] = 1'b1;
        latest[s]  = seq;
        for (int k = 0; k < MaxHistory; k++) seen[s][k] = (k == 0);
        cls = RefReset;
      end else begin
        d   = distance(s, seq);
        len = length(s);
        if (d >= len || d <= -len) begin
          cls = RefRogue;
        end else if (d <= 0) begin
          if (seen[s][-d]) begin
            cls = RefDuplicate;
          end else begin
            seen[s][-d] = 1'b1;
            cls = RefLate;
          end
        end else begin
          for (int k = 0; k < MaxHistory; k++) shifted[k] = (k >= d) ? seen[s][k-d] : 1'b0;
          shifted[0] = 1'b1;
          for (int k = 0; k < MaxHistory; k++) seen[s][k] = shifted[k];
          latest[s] = seq;
          if (d == 1) begin
            cls = RefInOrder;
          end else begin
            cls = RefAhead;
            count[s][RefLost] += d - 1;
          end
        end
      end
      if (ref_accepts(cls)) begin
        count[s][RefPassed]++;
        age[s] = 0;
      end
      if (cls == RefAhead || cls == RefLate) count[s][RefOutOfOrder]++;
      if (cls == RefDuplicate) count[s][RefDuplicates]++;
      if (cls == RefRogue) count[s][RefRogues]++;
      if (ref_discards(cls)) count[s][RefDropRecovery]++;
      return cls;
    endfunction

    // Number given to a frame of a generating stream that passed reasons 1 to 5
    function int take_number(int s);
      int n;
      touched[s] = 1'b1;
      n = gen[s];
      gen[s] = (gen[s] + 1) % SeqSpace;
      return n;
    endfunction

    // Ages advance at the end of every cycle in which the tick is seen, after
    // the frame of that cycle was judged
    function void advance(bit tick);
      if (!tick) return;
      for (int s = 0; s < NumStreams; s++) if (age[s] < MaxAge) age[s]++;
    endfunction

  endclass

endpackage
