// =============================================================================
// tb_tx_mac_rx.svh: XGMII decoder, fragment receiver and scoreboard
// =============================================================================

  // ===========================================================================
  // Fragment record
  // ===========================================================================

  localparam int KindNone = 0;
  localparam int KindExpress = 1;
  localparam int KindStart = 2;
  localparam int KindCont = 3;
  localparam int KindBad = 4;

  localparam int TrailerNone = 0;
  localparam int TrailerFcs = 1;
  localparam int TrailerMcrc = 2;
  localparam int TrailerInverted = 3;

  class frag_rec;
    int           kind;
    int           frame_count;
    int           frag_count;
    byte unsigned data      [$];
    logic  [31:0] trailer;
    bit           err;
  endclass

  // ===========================================================================
  // Decoder and gap model state
  // ===========================================================================

  bit           mon_in_frame = 0;
  int           mon_pre = 0;
  int           mon_kind = KindNone;
  byte unsigned mon_preamble         [7];
  byte unsigned mon_bytes            [$];
  longint       mon_start_pos = 0;
  longint       mon_term_pos = 0;
  bit           mon_have_term = 0;
  int           mon_prev_len = 0;
  longint       mon_first_start = -1;
  longint       mon_last_start = -1;
  longint       mon_last_term = -1;
  int           mon_frames = 0;
  int           mon_lane_count       [2] = '{0, 0};
  int           gap_deficit = 0;
  int           gap_exact = 0;
  int           gap_late = 0;
  longint       gap_sum = 0;
  int           gap_min = 1000;
  int           gap_max = 0;
  int           underruns_seen = 0;
  int           src_seq              [$];

  // Express-format frames on the wire, for the wait monitor
  longint       hi_term_pos = -1000;
  longint       hi_prev_term = -1000;
  int           hi_starts = 0;

  // Counts of what the wire carried
  int           frag_mcrc = 0;
  int           frag_split_frames = 0;
  int           frag_whole_frames = 0;
  int           frag_max_per_frame = 0;

  // Truncated fragments and abandoned reassemblies are legal only around a
  // reset of the MAC
  bit           trunc_ok = 0;
  bit           abandon_ok = 0;
  int           rx_truncated = 0;
  int           rx_abandoned = 0;

  // With hold chopping every fragment, each one must end at the earliest cut
  bit           chop_check = 0;

  // No preemptable fragment starts after hold has been raised for a while
  bit           hold_check = 0;
  longint       hold_low_pos = 0;

  // The first start of a test follows an idle line
  function automatic void gap_reset_stats();
    mon_have_term = 0;
    gap_deficit = 0;
    gap_exact = 0;
    gap_late = 0;
    gap_sum = 0;
    gap_min = 1000;
    gap_max = 0;
    mon_first_start = -1;
    mon_frames = 0;
    mon_lane_count = '{0, 0};
    src_seq.delete();
  endfunction

  // Expected idle gap: 12 bytes, rounded to put the next start in lane 0 or 4,
  // rounding down while the deficit stays at 3 or below
  function automatic void check_gap(longint start_pos);
    int gap;
    int t;
    int want;
    int next_deficit;
    gap = int'(start_pos - mon_term_pos);
    t   = mon_prev_len % 4;
    if (t == 0) begin
      want = 12;
      next_deficit = gap_deficit;
    end else if (gap_deficit + t <= 3) begin
      want = 12 - t;
      next_deficit = gap_deficit + t;
    end else begin
      want = 16 - t;
      next_deficit = gap_deficit + t - 4;
    end
    if (gap < int'(GapMin)) fail($sformatf("gap of %0d bytes", gap));
    if (gap == want) begin
      gap_deficit = next_deficit;
      gap_exact++;
    end else if (gap > want) begin
      gap_deficit = 0;
      gap_late++;
    end else begin
      fail($sformatf(
           "gap %0d bytes, model wants %0d (deficit %0d, length %0d)",
           gap,
           want,
           gap_deficit,
           mon_prev_len
           ));
    end
    if (gap_deficit < 0 || gap_deficit > 3) fail("deficit out of range");
    if (gap == want) begin
      gap_sum += gap;
      if (gap < gap_min) gap_min = gap;
      if (gap > gap_max) gap_max = gap;
    end
  endfunction

  // ===========================================================================
  // Frame matching
  // ===========================================================================

  function automatic bit match(exp_frame e, const ref byte unsigned got[$]);
    int n;
    logic [31:0] crc;
    logic [31:0] fcs;
    n = got.size() - 4;
    if (n < 0) return 0;
    if (!e.bad) begin
      if (n != e.data.size()) return 0;
    end else begin
      if (e.exact_len >= 0 && n != e.exact_len) return 0;
      if (n > e.data.size()) return 0;
    end
    for (int i = 0; i < n; i++) if (got[i] != e.data[i]) return 0;
    crc = ref_crc(got, n);
    fcs = {got[n+3], got[n+2], got[n+1], got[n]};
    return e.bad ? (fcs == crc) : (fcs == ~crc);
  endfunction

  // Match a delivered or counted frame against the heads of the sources of
  // its class. A frame cut at a disconnect before it was started may never
  // appear.
  function automatic int frame_done(const ref byte unsigned got[$], input bit preemptable);
    for (int s = 0; s < NumSources; s++) begin
      if ((s == SrcPreempt) != preemptable) continue;
      for (int i = 0; i < expect_q[s].size(); i++) begin
        if (match(expect_q[s][i], got)) begin
          int id = expect_q[s][i].id;
          src_seq.push_back(s);
          repeat (i + 1) void'(expect_q[s].pop_front());
          if (s != SrcPreempt) record_wait(s, id);
          return s;
        end
        if (!expect_q[s][i].optional) break;
      end
    end
    begin
      string heads = "";
      for (int s = 0; s < NumSources; s++) begin
        if (expect_q[s].size() != 0) begin
          heads = {
            heads,
            $sformatf(
                " src%0d id %0d len %0d bad %0d;",
                s,
                expect_q[s][0].id,
                expect_q[s][0].data.size(),
                expect_q[s][0].bad
            )
          };
        end
      end
      fail($sformatf(
           "unexpected %s frame of %0d bytes (expected heads:%s)",
           preemptable ? "preemptable" : "express",
           got.size(),
           heads
           ));
    end
    return -1;
  endfunction

  // ===========================================================================
  // Wait monitor
  // ===========================================================================

  // The wait of an express frame or a stop is the time from the cycle it is
  // ready to its Start character, less the same time on an idle line. Frames
  // that became ready while express-format traffic or its gap was on the
  // line waited on that, not on preemptable traffic, and are left out.
  longint wait_cal        [NumSources];
  bit     wait_cal_ok     [NumSources] = '{0, 0, 0};
  longint wait_last_raw   [NumSources];
  longint wait_last       [NumSources];
  bit     wait_last_ok    [NumSources] = '{0, 0, 0};
  longint wait_max        [NumSources] = '{0, 0, 0};
  int     wait_count      [NumSources] = '{0, 0, 0};

  function automatic void record_wait(int s, int id);
    longint raw;
    longint w;
    if (!ready_pos.exists(id)) return;
    if (ready_pos[id] < hi_prev_term + longint'(GapMax) + 1) begin
      ready_pos.delete(id);
      return;
    end
    raw = mon_start_pos - ready_pos[id];
    ready_pos.delete(id);
    wait_last_raw[s] = raw;
    wait_last_ok[s] = 1'b1;
    if (!wait_cal_ok[s]) return;
    w = raw - wait_cal[s];
    wait_last[s] = w;
    wait_count[s]++;
    if (w < 0) fail($sformatf("source %0d frame %0d started %0d bytes early", s, id, -w));
    if (w > longint'(WaitBound)) begin
      fail($sformatf("source %0d frame %0d waited %0d bytes, bound %0d", s, id, w, WaitBound));
    end
    if (w > wait_max[s]) wait_max[s] = w;
  endfunction

  function automatic void report_waits(string test);
    $display("%s: worst express wait %0d bytes (%0.1f ns) over %0d frames", test,
             wait_max[SrcExpress], NsPerByte * real'(wait_max[SrcExpress]),
             wait_count[SrcExpress]);
    $display("%s: worst stop wait %0d bytes (%0.1f ns) over %0d frames, bound %0d bytes", test,
             wait_max[SrcEstop], NsPerByte * real'(wait_max[SrcEstop]), wait_count[SrcEstop],
             WaitBound);
  endfunction

  // ===========================================================================
  // Transmitter rules
  // ===========================================================================

  int          tx_next_count = 0;
  bit          tx_open = 0;
  int          tx_open_count = 0;
  int          tx_next_frag = 0;
  int          tx_frags = 0;
  logic [31:0] tx_crc;

  function automatic int trailer_kind(logic [31:0] crc, logic [31:0] trailer);
    if (trailer == ~crc) return TrailerFcs;
    if (trailer == (~crc ^ McrcMask)) return TrailerMcrc;
    if (trailer == crc) return TrailerInverted;
    return TrailerNone;
  endfunction

  function automatic void tx_check(frag_rec f);
    int kind;
    int len;
    len = f.data.size() + TrailerBytes;
    if (f.err) begin
      if (!trunc_ok) fail("preemptable fragment truncated or carrying a control character");
      tx_open = 0;
      return;
    end

    if (f.kind == KindStart) begin
      if (tx_open) fail($sformatf("start fragment while frame count %0d is open", tx_open_count));
      if (f.frame_count != tx_next_count) begin
        fail($sformatf("start fragment with frame count %0d, want %0d", f.frame_count,
                       tx_next_count));
      end
      tx_next_count = (f.frame_count + 1) % 4;
      tx_crc = crc_bytes(32'hFFFF_FFFF, f.data, 0, f.data.size());
      tx_frags = 1;
    end else begin
      if (!tx_open) begin
        fail("continuation fragment with no frame open");
        return;
      end
      if (f.frame_count != tx_open_count) begin
        fail($sformatf("continuation with frame count %0d, want %0d", f.frame_count,
                       tx_open_count));
      end
      if (f.frag_count != tx_next_frag) begin
        fail($sformatf("continuation with fragment count %0d, want %0d", f.frag_count,
                       tx_next_frag));
      end
      tx_crc = crc_bytes(tx_crc, f.data, 0, f.data.size());
      tx_frags++;
    end

    kind = trailer_kind(tx_crc, f.trailer);
    case (kind)
      TrailerMcrc: begin
        frag_mcrc++;
        if (len < int'(MinFrag)) fail($sformatf("fragment of %0d bytes ends with an mCRC", len));
        if (chop_check && len > int'(MinFrag) + 7) begin
          fail($sformatf("held fragment of %0d bytes passed its earliest cut", len));
        end
        tx_open = 1;
        tx_open_count = f.frame_count;
        tx_next_frag = (f.kind == KindStart) ? 1 : (f.frag_count + 1) % 4;
      end
      TrailerFcs: begin
        if (f.kind == KindCont) begin
          if (len < int'(MinFrag)) fail($sformatf("last fragment of %0d bytes", len));
          if (chop_check && len > int'(TailMax)) begin
            fail($sformatf("held last fragment of %0d bytes could have been split", len));
          end
          frag_split_frames++;
        end else begin
          frag_whole_frames++;
        end
        if (tx_frags > frag_max_per_frame) frag_max_per_frame = tx_frags;
        tx_open = 0;
      end
      TrailerInverted: begin
        tx_open = 0;
      end
      default: begin
        fail($sformatf("fragment of %0d bytes with a trailer that matches no rule", len));
        tx_open = 0;
      end
    endcase
  endfunction

  // ===========================================================================
  // Link faults
  // ===========================================================================

  // Faults on preemptable fragments, by their number since the last clear
  localparam int FaultLose = 1;
  localparam int FaultCorrupt = 2;

  int fault_at   [int];
  int frag_index = 0;

  // ===========================================================================
  // Receiver model
  // ===========================================================================

  localparam int RxIdle = 0;
  localparam int RxAssembling = 1;
  localparam int RxDiscarding = 2;
  localparam int RxResync = 3;

  localparam int CountBad = 0;
  localparam int CountTrunc = 1;
  localparam int CountAbandon = 2;
  localparam int CountLost = 3;

  int           rx_state = RxResync;
  int           rx_count = 0;
  int           rx_expect = 0;
  byte unsigned rx_bytes          [$];
  logic  [31:0] rx_crc;

  // Outcomes, kept for the protocol cases
  bit           record_only = 0;
  int           rx_delivered_ids  [$];
  int           rx_counts = 0;

  function automatic int frame_id(const ref byte unsigned got[$]);
    return (got.size() > 19) ? int'({got[18], got[19]}) : -1;
  endfunction

  function automatic void rx_deliver(byte unsigned got[$]);
    if (record_only) begin
      rx_delivered_ids.push_back(frame_id(got));
      return;
    end
    void'(frame_done(got, 1'b1));
  endfunction

  function automatic void rx_count_frame(int why, byte unsigned got[$]);
    rx_counts++;
    if (record_only) return;
    case (why)
      CountBad: void'(frame_done(got, 1'b1));
      CountTrunc: begin
        if (!trunc_ok) fail("preemptable frame counted for an XGMII error");
        rx_truncated++;
      end
      CountAbandon: begin
        if (!abandon_ok) fail("open reassembly abandoned");
        rx_abandoned++;
      end
      default: fail("continuation counted without its start");
    endcase
  endfunction

  function automatic void rx_discard(int count);
    rx_state = RxDiscarding;
    rx_count = count;
    rx_bytes.delete();
  endfunction

  // The open reassembly with this fragment and its trailer, as one frame
  function automatic void rx_whole(frag_rec f, ref byte unsigned got[$]);
    got = rx_bytes;
    foreach (f.data[i]) got.push_back(f.data[i]);
    for (int b = 0; b < 4; b++) got.push_back(f.trailer[8*b+:8]);
  endfunction

  function automatic void rx_fragment(frag_rec f);
    logic [31:0] crc;
    int          kind;
    byte unsigned got[$];

    if (f.kind == KindStart) begin
      crc  = crc_bytes(32'hFFFF_FFFF, f.data, 0, f.data.size());
      kind = f.err ? TrailerNone : trailer_kind(crc, f.trailer);
      if (rx_state == RxAssembling) rx_count_frame(CountAbandon, rx_bytes);
      rx_bytes.delete();
      rx_whole(f, got);
      case (kind)
        TrailerFcs: begin
          rx_deliver(got);
          rx_state = RxIdle;
        end
        TrailerMcrc: begin
          rx_state = RxAssembling;
          rx_count = f.frame_count;
          rx_expect = 1;
          rx_bytes = f.data;
          rx_crc = crc;
        end
        default: begin
          rx_count_frame(f.err ? CountTrunc : CountBad, got);
          rx_discard(f.frame_count);
        end
      endcase
      return;
    end

    case (rx_state)
      RxIdle: begin
        rx_count_frame(CountLost, got);
        rx_discard(f.frame_count);
      end
      RxResync: begin
        rx_discard(f.frame_count);
      end
      RxDiscarding: begin
        if (f.frame_count != rx_count) begin
          rx_count_frame(CountLost, got);
          rx_discard(f.frame_count);
        end
      end
      default: begin
        if (f.frame_count != rx_count) begin
          rx_count_frame(CountAbandon, rx_bytes);
          rx_count_frame(CountLost, got);
          rx_discard(f.frame_count);
        end else if (f.frag_count != rx_expect) begin
          rx_count_frame(CountAbandon, rx_bytes);
          rx_discard(f.frame_count);
        end else begin
          crc  = crc_bytes(rx_crc, f.data, 0, f.data.size());
          kind = f.err ? TrailerNone : trailer_kind(crc, f.trailer);
          rx_whole(f, got);
          case (kind)
            TrailerMcrc: begin
              foreach (f.data[i]) rx_bytes.push_back(f.data[i]);
              rx_crc = crc;
              rx_expect = (rx_expect + 1) % 4;
            end
            TrailerFcs: begin
              rx_deliver(got);
              rx_bytes.delete();
              rx_state = RxIdle;
            end
            default: begin
              rx_count_frame(f.err ? CountTrunc : CountBad, got);
              rx_discard(f.frame_count);
            end
          endcase
        end
      end
    endcase
  endfunction

  // ===========================================================================
  // Fragment end
  // ===========================================================================

  function automatic int classify(output int frame_count, output int frag_count);
    frame_count = 0;
    frag_count  = 0;
    for (int i = 0; i < 5; i++) if (mon_preamble[i] != CodePreamble) return KindBad;
    if (mon_preamble[6] == CodeExpress && mon_preamble[5] == CodePreamble) return KindExpress;
    for (int k = 0; k < 4; k++) begin
      if (mon_preamble[6] == CodeStart[k] && mon_preamble[5] == CodePreamble) begin
        frame_count = k;
        return KindStart;
      end
    end
    for (int k = 0; k < 4; k++) begin
      if (mon_preamble[6] == CodeCont[k]) begin
        frame_count = k;
        for (int j = 0; j < 4; j++) begin
          if (mon_preamble[5] == CodeFrag[j]) begin
            frag_count = j;
            return KindCont;
          end
        end
      end
    end
    return KindBad;
  endfunction

  function automatic void fragment_end(bit err, longint end_pos);
    frag_rec f;
    int n;
    f = new();
    f.err = err;
    f.kind = (mon_pre < 7) ? KindBad : classify(f.frame_count, f.frag_count);
    n = mon_bytes.size();
    if (!err && n >= 4) begin
      for (int i = 0; i < n - 4; i++) f.data.push_back(mon_bytes[i]);
      f.trailer = {mon_bytes[n-1], mon_bytes[n-2], mon_bytes[n-3], mon_bytes[n-4]};
    end else begin
      f.data = mon_bytes;
      f.trailer = '0;
      f.err = 1'b1;
    end

    if (f.kind == KindBad) begin
      if (!(err && trunc_ok)) fail("fragment with an unknown preamble or delimiter");
      return;
    end

    if (f.kind == KindExpress) begin
      hi_term_pos = end_pos;
      if (f.err) begin
        if (!trunc_ok) fail("express frame truncated or carrying a control character");
        rx_truncated++;
        return;
      end
      void'(frame_done(mon_bytes, 1'b0));
      return;
    end

    tx_check(f);
    frag_index++;
    if (fault_at.exists(frag_index - 1)) begin
      int middle;
      if (fault_at[frag_index-1] == FaultLose) return;
      middle = f.data.size() / 2;
      f.data[middle] = f.data[middle] ^ 8'h01;
    end
    rx_fragment(f);
  endfunction

  // ===========================================================================
  // Lane decoder
  // ===========================================================================

  // Hold modes
  localparam int HoldOff = 0;
  localparam int HoldOn = 1;
  localparam int HoldRandom = 2;
  localparam int HoldChop = 3;

  int hold_mode = HoldOff;
  int hold_left = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      if (mon_in_frame) fragment_end(1'b1, mon_pos);
      mon_in_frame  = 0;
      mon_have_term = 0;
      gap_deficit   = 0;
      tx_open       = 0;
      tx_next_count = 0;
      if (txd != {8{XgmiiIdle}} || txc != 8'hFF) fail("output not idle in reset");
      if (cell_ready != '0 || estop_ready) fail("input taken in reset");
    end else begin
      if (underrun) underruns_seen++;

      // An express frame is ready once it is whole or two of its cells are in
      if (cell_valid[SrcExpress] && cell_head[SrcExpress].first
          && !cell_head[SrcExpress].aborted && !taken_open[SrcExpress]
          && (cell_head[SrcExpress].last || cell_count[SrcExpress] >= 2)
          && fifo_id[SrcExpress].size() != 0) begin
        if (!ready_pos.exists(fifo_id[SrcExpress][0])) ready_pos[fifo_id[SrcExpress][0]] = mon_pos;
      end

      for (int l = 0; l < XgmiiLanes; l++) begin
        byte unsigned b;
        bit c;
        longint pos;
        b   = txd[8*l+:8];
        c   = txc[l];
        pos = mon_pos + l;
        if (!mon_in_frame) begin
          if (c && b == XgmiiStart) begin
            if (l != 0 && l != 4) fail($sformatf("start in lane %0d", l));
            mon_lane_count[l/4]++;
            if (mon_have_term) check_gap(pos);
            if (mon_first_start < 0) mon_first_start = pos;
            mon_last_start = pos;
            mon_start_pos = pos;
            mon_in_frame = 1;
            mon_pre = 0;
            mon_kind = KindNone;
            mon_bytes.delete();
          end else if (!(c && b == XgmiiIdle)) begin
            fail($sformatf("byte %02x ctl %0d between frames", b, c));
          end
        end else if (mon_pre < 7) begin
          if (c) begin
            fragment_end(1'b1, pos);
            mon_in_frame = 0;
          end else begin
            mon_preamble[mon_pre] = b;
            mon_pre++;
            if (mon_pre == 7) begin
              int fc;
              int gc;
              mon_kind = classify(fc, gc);
              if (mon_kind == KindExpress) begin
                hi_prev_term = hi_term_pos;
                hi_starts++;
              end
              if (hold_check && (mon_kind == KindStart || mon_kind == KindCont)
                  && mon_start_pos - hold_low_pos > 40) begin
                fail("preemptable fragment started while hold was raised");
              end
            end
          end
        end else if (!c) begin
          mon_bytes.push_back(b);
        end else begin
          if (b != XgmiiTerminate) fail($sformatf("control %02x inside a frame", b));
          mon_in_frame  = 0;
          mon_have_term = 1;
          mon_term_pos  = pos;
          mon_last_term = pos;
          mon_prev_len  = mon_bytes.size();
          mon_frames++;
          fragment_end(b != XgmiiTerminate, pos);
        end
      end
    end
    if (hold !== 1'b1) hold_low_pos = mon_pos;
    mon_pos += 8;

    // Hold, driven from here only
    case (hold_mode)
      HoldOn: hold = 1'b1;
      HoldChop: hold = rst_n && mon_in_frame && (mon_kind == KindStart || mon_kind == KindCont);
      HoldRandom: begin
        if (hold_left <= 0) begin
          hold = !hold;
          hold_left = hold ? 1 + $urandom % 120 : 1 + $urandom % 300;
        end else begin
          hold_left--;
        end
      end
      default: hold = 1'b0;
    endcase
  end
