// =============================================================================
// sl_tx_src.sv: egress source arbitration and cell unpacking
// =============================================================================

`include "sl_assert.svh"

module sl_tx_src
  import sl_pkg::*;
  import sl_tx_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_n_i,
    input  logic           [NumClasses-1:0] cell_valid_i,
    input  sl_tx_cell_t                     cell_i          [NumClasses],
    output logic           [NumClasses-1:0] cell_ready_o,
    input  logic           [  FifoCntW-1:0] cell_count_i    [NumClasses],
    input  logic           [NumClasses-1:0] cell_connected_i,
    input  logic                            estop_valid_i,
    input  sl_estop_word_t                  estop_i,
    output logic                            estop_ready_o,
    input  logic                            estop_start_ok_i,
    input  logic                            hold_i,
    input  logic                            slot_i,
    output logic                            word_valid_o,
    output sl_tx_word_t                     word_o,
    input  logic                            word_ready_i,
    output logic                            underrun_o,
    output logic           [NumClasses-1:0] discard_end_o,
    output logic           [NumClasses-1:0] want_o
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  localparam int unsigned TagW = 8 * RtagBytes;
  localparam int unsigned WordCntW = 4;
  localparam int unsigned ShiftBytes = RtagBytes;

  // 60 bytes = seven full words and four bytes
  localparam logic [WordCntW-1:0] PadFullWords = WordCntW'(MinPayloadBytes / WordBytes);
  localparam logic [WordByteW-1:0] PadLastBytes = WordByteW'(MinPayloadBytes % WordBytes);

  localparam logic [WordByteW-1:0] FullWord = WordByteW'(WordBytes);
  localparam logic [CellByteW-1:0] FullCell = CellByteW'(CellBytes);
  localparam logic [FifoCntW-1:0] StartCells = FifoCntW'(2);

  // Fragment limits in frame bytes, the trailer left out. A fragment is cut
  // after a whole word, so it needs eight words, and the word that ends it
  // must leave at least 60 bytes behind it.
  localparam int unsigned FragMinData = MinFragBytes - FcsBytes;
  localparam int unsigned FragMinWords = (FragMinData + WordBytes - 1) / WordBytes;
  localparam int unsigned FragWordW = $clog2(FragMinWords + 1);
  localparam logic [LenW-1:0] CutLeftMin = LenW'(FragMinData + WordBytes);
  localparam logic [LenW-1:0] PadLen = LenW'(MinPayloadBytes);
  localparam logic [LenW-1:0] TagLen = LenW'(RtagBytes);

  typedef enum logic [1:0] {
    PhIdle,
    PhData,
    PhExtra,
    PhPad
  } phase_e;

  typedef enum logic [1:0] {
    SrcNone,
    SrcEstop,
    SrcExpress,
    SrcPreempt
  } source_e;

  // Unpacking state of one class's frame
  typedef struct packed {
    phase_e                phase;
    logic                  estop;
    logic                  cut;
    logic [CellWordW-1:0]  word_idx;
    logic                  past_first;
    logic                  insert;
    logic                  shift;
    logic [TagW-1:0]       tag;
    logic [XgmiiDataW-1:0] prev;
    logic [WordByteW-1:0]  extra_n;
    logic [WordCntW-1:0]   out_words;
  } unpack_t;

  function automatic logic [XgmiiDataW-1:0] keep_bytes(logic [XgmiiDataW-1:0] data,
                                                       logic [WordByteW-1:0] n);
    logic [XgmiiDataW-1:0] kept;
    for (int b = 0; b < WordBytes; b++) begin
      kept[8*b+:8] = (b < int'(n)) ? data[8*b+:8] : 8'h00;
    end
    return kept;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  logic                         run_q;
  unpack_t                      ctx_q         [NumClasses];
  unpack_t                      ctx_d         [NumClasses];
  source_e                      active_q;
  source_e                      active_d;
  logic                         out_valid_q;
  logic                         out_valid_d;
  sl_tx_word_t                  out_q;
  sl_tx_word_t                  out_d;
  logic                         underrun_q;
  logic                         underrun_d;
  logic        [NumClasses-1:0] cell_ready;
  logic        [NumClasses-1:0] discard_end;
  logic                         estop_ready;

  // The preemptable frame in progress: paused between fragments, its frame
  // count, the fragment count of its next continuation, the wire bytes not
  // yet read and the words of its current fragment
  logic                         pause_q;
  logic                         pause_d;
  logic        [    CountW-1:0] next_count_q;
  logic        [    CountW-1:0] next_count_d;
  logic        [    CountW-1:0] frame_count_q;
  logic        [    CountW-1:0] frame_count_d;
  logic        [    CountW-1:0] frag_count_q;
  logic        [    CountW-1:0] frag_count_d;
  logic        [      LenW-1:0] left_q;
  logic        [      LenW-1:0] left_d;
  logic        [ FragWordW-1:0] frag_words_q;
  logic        [ FragWordW-1:0] frag_words_d;

  // ===========================================================================
  // Frame starts
  // ===========================================================================

  logic        [NumClasses-1:0] cell_start;
  logic        [NumClasses-1:0] cell_stray;
  logic                         estop_start;
  logic                         estop_stray;

  // A frame starts once it is whole or two of its cells are in, so the wire
  // never waits on the next cell.
  for (genvar c = 0; c < NumClasses; c++) begin : g_start
    assign cell_start[c] = (ctx_q[c].phase == PhIdle) && cell_valid_i[c] && cell_i[c].first
                           && !cell_i[c].aborted
                           && (cell_i[c].last || (cell_count_i[c] >= StartCells));
    assign cell_stray[c] = (ctx_q[c].phase == PhIdle) && cell_valid_i[c]
                           && (!cell_i[c].first || cell_i[c].aborted);
  end

  assign estop_start = (ctx_q[ClassExpress].phase == PhIdle) && estop_valid_i && estop_i.first
                       && estop_start_ok_i;
  assign estop_stray = (ctx_q[ClassExpress].phase == PhIdle) && estop_valid_i && !estop_i.first;

  // ===========================================================================
  // Preemption
  // ===========================================================================

  // An express frame or a stop ready to start, or hold, ends the preemptable
  // fragment at its next legal cut. Hold also keeps preemptable traffic from
  // starting or resuming.
  logic preempt_req;
  logic pre_resume;
  logic pre_start;

  assign preempt_req = estop_start || cell_start[ClassExpress] || hold_i;
  assign pre_resume  = pause_q && !hold_i;
  assign pre_start   = cell_start[ClassPreempt] && !hold_i;

  // ===========================================================================
  // Source disconnects
  // ===========================================================================

  // A crossing whose core side resets drops its cells at once. A frame whose
  // source went away while it was being read is marked cut and ends at its
  // next word, even when the output stalled through the whole disconnect, so
  // that cells of a later frame are never read into it.
  logic [NumClasses-1:0] cell_cut;

  for (genvar c = 0; c < NumClasses; c++) begin : g_cut
    assign cell_cut[c] = (ctx_q[c].phase == PhData) && !ctx_q[c].estop
                         && (ctx_q[c].cut || !cell_connected_i[c]);
  end

  // ===========================================================================
  // Unpacking
  // ===========================================================================

  logic                         adv;
  source_e                      src;
  logic                         starting;
  logic                         cls;
  unpack_t                      cx;
  // The start flag of the selected head is read per class above
  /* verilator lint_off UNUSEDSIGNAL */
  sl_tx_cell_t                  head_cell;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         fetch_valid;
  logic        [XgmiiDataW-1:0] orig;
  logic        [ WordByteW-1:0] orig_n;
  logic        [ CellByteW-1:0] rem;
  logic                         last_in_cell;
  logic                         frame_last;
  logic                         aborted;
  logic                         bad_word;
  logic                         vlan;
  logic                         extra;
  logic                         finish;
  logic        [XgmiiDataW-1:0] data_w;
  logic        [ WordByteW-1:0] n_w;
  logic                         resuming;
  logic        [      LenW-1:0] tagged_len;
  logic        [      LenW-1:0] wire_len;
  logic        [      LenW-1:0] left_now;
  logic        [ FragWordW-1:0] frag_words_now;
  logic                         cut_legal;

  assign adv = run_q && (!out_valid_q || word_ready_i);

  // A frame or fragment is offered only when the framer can start it in the
  // next cycle, so that nothing waits in the output register while a stop or
  // an express frame becomes ready.
  always_comb begin
    if (active_q != SrcNone) begin
      src = active_q;
    end else if (!slot_i) begin
      src = SrcNone;
    end else if (estop_start) begin
      src = SrcEstop;
    end else if (cell_start[ClassExpress]) begin
      src = SrcExpress;
    end else if (pre_resume || pre_start) begin
      src = SrcPreempt;
    end else begin
      src = SrcNone;
    end
  end

  assign starting = (active_q == SrcNone) && (src != SrcNone);
  assign cls = (src == SrcPreempt);
  assign head_cell = cell_i[cls];

  // Current source word
  always_comb begin
    rem = head_cell.nbytes - {ctx_q[cls].word_idx, 3'b000};
    last_in_cell = (rem <= CellByteW'(WordBytes));
    if (src == SrcEstop) begin
      fetch_valid = estop_valid_i && (starting || !estop_i.first);
      orig = estop_i.data;
      orig_n = estop_i.nbytes;
      frame_last = estop_i.last || estop_i.bad;
      aborted = 1'b0;
      bad_word = estop_i.bad;
    end else begin
      fetch_valid = cell_valid_i[cls];
      orig = head_cell.data[XgmiiDataW*ctx_q[cls].word_idx+:XgmiiDataW];
      orig_n = last_in_cell ? rem[WordByteW-1:0] : FullWord;
      frame_last = last_in_cell && head_cell.last;
      aborted = head_cell.aborted;
      bad_word = 1'b0;
    end
    vlan = (orig[39:32] == EtherTypeVlan[15:8]) && (orig[47:40] == EtherTypeVlan[7:0]);
  end

  // Fragment position of the word read now. The frame's wire length is its
  // stored length with the tag, padded to 60 bytes.
  assign resuming = starting && cls && pause_q;
  assign tagged_len = head_cell.meta.len + (head_cell.meta.insert_tag ? TagLen : '0);
  assign wire_len = (tagged_len < PadLen) ? PadLen : tagged_len;
  assign left_now = (starting && !resuming) ? wire_len : left_q;
  assign frag_words_now = starting ? '0 : frag_words_q;
  assign cut_legal = (frag_words_now >= FragWordW'(FragMinWords - 1)) && (left_now >= CutLeftMin);

  always_comb begin
    ctx_d         = ctx_q;
    active_d      = active_q;
    out_valid_d   = out_valid_q && !word_ready_i;
    out_d         = out_q;
    underrun_d    = 1'b0;
    cell_ready    = '0;
    discard_end   = '0;
    estop_ready   = 1'b0;
    cx            = ctx_q[cls];
    data_w        = '0;
    n_w           = '0;
    extra         = 1'b0;
    finish        = 1'b0;
    pause_d       = pause_q;
    next_count_d  = next_count_q;
    frame_count_d = frame_count_q;
    frag_count_d  = frag_count_q;
    left_d        = left_q;
    frag_words_d  = frag_words_q;

    // Leftover cells of an ended frame
    for (int c = 0; c < NumClasses; c++) begin
      if (run_q && cell_stray[c]) begin
        cell_ready[c]  = 1'b1;
        discard_end[c] = cell_i[c].last;
      end
    end
    if (run_q && estop_stray) begin
      estop_ready = 1'b1;
    end

    // Cut frames waiting on the output
    for (int c = 0; c < NumClasses; c++) begin
      if (cell_cut[c]) begin
        ctx_d[c].cut = 1'b1;
      end
    end
    cx.cut = cx.cut || cell_cut[cls];

    if (adv && src != SrcNone) begin
      if (starting && !resuming) begin
        cx.phase = PhData;
        cx.estop = (src == SrcEstop);
        cx.cut = 1'b0;
        cx.word_idx = '0;
        cx.past_first = 1'b0;
        cx.insert = (src != SrcEstop) && head_cell.meta.insert_tag;
        cx.shift = 1'b0;
        cx.tag = {
          head_cell.meta.seq[7:0],
          head_cell.meta.seq[15:8],
          head_cell.meta.handle[7:0],
          head_cell.meta.handle[15:8],
          EtherTypeRtag[7:0],
          EtherTypeRtag[15:8]
        };
        cx.prev = '0;
        cx.extra_n = '0;
        cx.out_words = '0;
      end

      out_valid_d       = 1'b1;
      out_d             = '0;
      out_d.sof         = starting;
      out_d.stop        = (src == SrcEstop);
      out_d.preemptable = cls;

      // Counts of a new frame or a continuation
      if (starting && cls) begin
        if (resuming) begin
          pause_d      = 1'b0;
          frag_count_d = frag_count_q + 1'b1;
        end else begin
          frame_count_d = next_count_q;
          next_count_d  = next_count_q + 1'b1;
          frag_count_d  = CountW'(1);
        end
      end
      out_d.cont        = resuming;
      out_d.frame_count = resuming ? frame_count_q : next_count_q;
      out_d.frag_count  = frag_count_q;

      unique case (cx.phase)
        PhData: begin
          if (!fetch_valid || cx.cut) begin
            // Underrun or cut: end the frame here, leftovers are dropped as strays
            out_d.eof  = 1'b1;
            out_d.bad  = 1'b1;
            underrun_d = 1'b1;
            cx.phase   = PhIdle;
          end else if (aborted) begin
            cell_ready[cls] = 1'b1;
            discard_end[cls] = head_cell.last;
            out_d.eof = 1'b1;
            out_d.bad = 1'b1;
            cx.phase = PhIdle;
          end else begin
            if (cx.estop) begin
              estop_ready = 1'b1;
            end else if (last_in_cell) begin
              cell_ready[cls] = 1'b1;
            end
            cx.word_idx = last_in_cell ? '0 : cx.word_idx + 1'b1;

            // Tag insertion: six bytes after SA, or after the VLAN tag
            if (cx.shift) begin
              data_w = {orig[2*8-1:0], cx.prev[XgmiiDataW-1:16]};
              n_w = (frame_last && orig_n <= WordByteW'(2)) ? orig_n + WordByteW'(ShiftBytes)
                                                            : FullWord;
              extra = frame_last && (orig_n > WordByteW'(2));
              cx.prev = orig;
            end else if (cx.insert && cx.past_first) begin
              if (vlan) begin
                data_w  = orig;
                cx.prev = {cx.tag, 16'h0000};
              end else begin
                data_w  = {cx.tag[31:0], orig[31:0]};
                cx.prev = {orig[63:32], cx.tag[47:32], 16'h0000};
              end
              n_w       = FullWord;
              extra     = frame_last;
              cx.insert = 1'b0;
              cx.shift  = 1'b1;
            end else begin
              data_w = orig;
              n_w    = orig_n;
            end
            cx.past_first = 1'b1;

            if (extra) begin
              cx.phase   = PhExtra;
              cx.extra_n = orig_n - WordByteW'(2);
            end else if (frame_last && bad_word) begin
              // A stop the ingress gave up on keeps its bytes and is not padded
              out_d.data   = keep_bytes(data_w, n_w);
              out_d.nbytes = n_w;
              out_d.eof    = 1'b1;
              out_d.bad    = 1'b1;
              cx.phase     = PhIdle;
            end else begin
              finish = frame_last;
            end
          end
        end

        PhExtra: begin
          data_w = {16'h0000, cx.prev[XgmiiDataW-1:16]};
          n_w    = cx.extra_n;
          finish = 1'b1;
        end

        PhPad: begin
          data_w = '0;
          n_w    = '0;
          finish = 1'b1;
        end

        default: ;
      endcase

      // Last data word, padded up to 60 bytes
      if (!out_d.eof) begin
        out_d.data   = keep_bytes(data_w, n_w);
        out_d.nbytes = n_w;
        if (finish) begin
          if (cx.out_words > PadFullWords || (cx.out_words == PadFullWords && n_w >= PadLastBytes)) begin
            out_d.eof = 1'b1;
            cx.phase  = PhIdle;
          end else if (cx.out_words == PadFullWords) begin
            out_d.nbytes = PadLastBytes;
            out_d.eof    = 1'b1;
            cx.phase     = PhIdle;
          end else begin
            out_d.nbytes = FullWord;
            cx.phase     = PhPad;
          end
        end
      end

      if (cx.out_words <= PadFullWords) begin
        cx.out_words = cx.out_words + 1'b1;
      end

      // Earliest legal cut: end the fragment with its mCRC after this word
      if (cls) begin
        left_d = (left_now > LenW'(out_d.nbytes)) ? left_now - LenW'(out_d.nbytes) : '0;
        frag_words_d = (frag_words_now == FragWordW'(FragMinWords)) ? frag_words_now
                                                                    : frag_words_now + 1'b1;
        if (preempt_req && cut_legal && cx.phase == PhData && !out_d.eof
            && out_d.nbytes == FullWord) begin
          out_d.eof  = 1'b1;
          out_d.mcrc = 1'b1;
          pause_d    = 1'b1;
        end
      end

      // An underrun or abort can end a frame inside a cell. Clear the unpacking
      // state then, because the next frame's first word is read at word_idx.
      if (cx.phase == PhIdle) begin
        cx.word_idx = '0;
        cx.cut      = 1'b0;
      end

      active_d   = out_d.eof ? SrcNone : src;
      ctx_d[cls] = cx;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      run_q         <= 1'b0;
      active_q      <= SrcNone;
      out_valid_q   <= 1'b0;
      out_q         <= '0;
      underrun_q    <= 1'b0;
      pause_q       <= 1'b0;
      next_count_q  <= '0;
      frame_count_q <= '0;
      frag_count_q  <= '0;
      left_q        <= '0;
      frag_words_q  <= '0;
      for (int c = 0; c < NumClasses; c++) begin
        ctx_q[c] <= '0;
      end
    end else begin
      run_q         <= 1'b1;
      active_q      <= active_d;
      out_valid_q   <= out_valid_d;
      out_q         <= out_d;
      underrun_q    <= underrun_d;
      pause_q       <= pause_d;
      next_count_q  <= next_count_d;
      frame_count_q <= frame_count_d;
      frag_count_q  <= frag_count_d;
      left_q        <= left_d;
      frag_words_q  <= frag_words_d;
      ctx_q         <= ctx_d;
    end
  end

  assign cell_ready_o  = cell_ready;
  assign estop_ready_o = estop_ready;
  assign word_valid_o  = out_valid_q;
  assign word_o        = out_q;
  assign underrun_o    = underrun_q;
  assign discard_end_o = discard_end;

  // ===========================================================================
  // Classes that want the line
  // ===========================================================================

  // The express class wants the line while it is sent or ready to start. The
  // preemptable class wants it while it is sent, or on a free line when it
  // can start or resume and no express frame or stop is ready.
  logic express_wants;
  logic preempt_wants;

  assign express_wants = (active_q == SrcExpress) || cell_start[ClassExpress];
  assign preempt_wants = (active_q == SrcPreempt) || ((active_q == SrcNone) && (pre_resume || pre_start)
                         && !cell_start[ClassExpress] && !estop_start);
  assign want_o[ClassExpress] = express_wants;
  assign want_o[ClassPreempt] = preempt_wants;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions' disable condition reads the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  for (genvar c = 0; c < NumClasses; c++) begin : g_check
    // Head offered and not taken in the previous cycle
    logic        held_q;
    sl_tx_cell_t held_cell_q;

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        held_q      <= 1'b0;
        held_cell_q <= '0;
      end else begin
        held_q      <= cell_valid_i[c] && !cell_ready_o[c];
        held_cell_q <= cell_i[c];
      end
    end

    // A head is held until taken, unless its crossing disconnects and flushes
    `SL_ASSERT(a_cell_taken_valid, cell_ready_o[c] |-> cell_valid_i[c], clk_i, rst_n_i)
    `SL_ASSERT(a_cell_held,
               held_q |-> !cell_connected_i[c] || (cell_valid_i[c] && cell_i[c] == held_cell_q),
               clk_i, rst_n_i)
    `SL_ASSERT(a_cell_invalid_down, !cell_connected_i[c] |-> !cell_valid_i[c], clk_i, rst_n_i)
    `SL_ASSERT(a_cell_size,
               cell_valid_i[c] |-> (cell_i[c].nbytes != '0) && (cell_i[c].nbytes <= FullCell)
               && (cell_i[c].last || cell_i[c].nbytes == FullCell),
               clk_i, rst_n_i)
    `SL_ASSERT(a_cell_head_kept,
               ctx_q[c].phase == PhData && !ctx_q[c].estop && ctx_q[c].word_idx != '0
               |-> cell_valid_i[c] || cell_cut[c],
               clk_i, rst_n_i)

    // Frames are never spliced, and each starts at the head of its first cell
    `SL_ASSERT(a_cell_no_splice,
               ctx_q[c].phase == PhData && !ctx_q[c].estop && ctx_q[c].word_idx == '0
               && !cell_cut[c] && cell_valid_i[c] |-> !cell_i[c].first,
               clk_i, rst_n_i)
    `SL_ASSERT(a_cut_ends,
               cell_cut[c] && adv && active_q != SrcNone && cls == 1'(c) |=>
               ctx_q[c].phase == PhIdle && word_o.eof && word_o.bad,
               clk_i, rst_n_i)
    `SL_ASSERT(a_idle_word_zero,
               ctx_q[c].phase == PhIdle |-> ctx_q[c].word_idx == '0 && !ctx_q[c].cut, clk_i,
               rst_n_i)
  end

  // Preemptable words read while an express frame or a stop is ready. The
  // tail that cannot be split holds at most 127 bytes with its FCS.
  localparam int unsigned TailMaxWords = (2 * MinFragBytes - 1 - FcsBytes + WordBytes - 1)
                                         / WordBytes;
  localparam int unsigned TailCntW = $clog2(TailMaxWords + 2);

  logic [TailCntW-1:0] tail_words_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      tail_words_q <= '0;
    end else if (!(estop_start || cell_start[ClassExpress])) begin
      tail_words_q <= '0;
    end else if (adv && active_q == SrcPreempt && tail_words_q != '1) begin
      tail_words_q <= tail_words_q + 1'b1;
    end
  end

  `SL_ASSERT(a_tail_bound, tail_words_q <= TailCntW'(TailMaxWords), clk_i, rst_n_i)
  `SL_ASSERT(
      a_mcrc_cut,
      word_valid_o && word_o.mcrc |-> word_o.preemptable && word_o.eof && !word_o.bad && word_o.nbytes == FullWord,
      clk_i, rst_n_i)
  `SL_ASSERT(a_cont_preemptable, word_valid_o && word_o.sof && word_o.cont |-> word_o.preemptable,
             clk_i, rst_n_i)
  `SL_ASSERT(a_pause_idle,
             pause_q |-> active_q != SrcPreempt && ctx_q[ClassPreempt].phase == PhData, clk_i,
             rst_n_i)
  `SL_ASSERT(a_hold_no_start, hold_i && starting |-> src != SrcPreempt, clk_i, rst_n_i)
  `SL_ASSERT(a_start_wanted, starting && src != SrcEstop |-> want_o[cls], clk_i, rst_n_i)
  `SL_ASSERT(a_discard_taken, (discard_end_o & ~cell_ready_o) == '0, clk_i, rst_n_i)

  `SL_ASSERT(a_estop_taken_valid, estop_ready_o |-> estop_valid_i, clk_i, rst_n_i)
  `SL_ASSERT(
      a_estop_size,
      estop_valid_i |-> (estop_i.nbytes != '0 || (estop_i.last && !estop_i.first)) && estop_i.nbytes <= FullWord,
      clk_i, rst_n_i)
  `SL_ASSERT_HANDSHAKE(a_word_held, word_valid_o, word_ready_i, word_o, clk_i, rst_n_i)
  `SL_ASSERT(a_word_size, word_valid_o |-> word_o.nbytes <= FullWord, clk_i, rst_n_i)
  `SL_ASSERT(a_word_full_mid, word_valid_o && !word_o.eof |-> word_o.nbytes == FullWord, clk_i,
             rst_n_i)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
