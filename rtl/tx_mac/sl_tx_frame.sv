// =============================================================================
// sl_tx_frame.sv: preamble, FCS, lane alignment and idle gap
// =============================================================================

`include "sl_assert.svh"

module sl_tx_frame
  import sl_pkg::*;
  import sl_tx_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_n_i,
    input  logic                         word_valid_i,
    input  sl_tx_word_t                  word_i,
    output logic                         word_ready_o,
    output logic                         slot_o,
    output logic        [XgmiiDataW-1:0] xgmii_txd_o,
    output logic        [ XgmiiCtlW-1:0] xgmii_txc_o,
    output logic        [NumClasses-1:0] sent_o
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  localparam int unsigned HalfW = XgmiiDataW / 2;
  localparam int unsigned HalfCtlW = XgmiiCtlW / 2;
  localparam int unsigned CrcW = 32;
  localparam int unsigned GapW = 3;
  localparam int unsigned DeficitW = 2;

  localparam logic [CrcW-1:0] CrcInit = '1;
  localparam logic [XgmiiDataW-1:0] IdleWord = {XgmiiLanes{XgmiiIdle}};
  localparam logic [HalfW-1:0] IdleHalf = {(XgmiiLanes / 2) {XgmiiIdle}};

  localparam logic [XgmiiCtlW-1:0] PreambleCtl = 8'h01;

  typedef enum logic [1:0] {
    FrIdle,
    FrData,
    FrTail
  } state_e;

  // ===========================================================================
  // State
  // ===========================================================================

  state_e                  state_q;
  state_e                  state_d;
  logic                    lane4_q;
  logic                    lane4;
  logic   [     HalfW-1:0] pend_data_q;
  logic   [  HalfCtlW-1:0] pend_ctl_q;
  logic   [     HalfW-1:0] pend_data_d;
  logic   [  HalfCtlW-1:0] pend_ctl_d;
  logic   [      GapW-1:0] gap_q;
  logic   [      GapW-1:0] gap_d;
  logic                    late_q;
  logic                    late_d;
  logic   [  DeficitW-1:0] deficit_q;
  logic   [  DeficitW-1:0] deficit_d;
  logic   [  DeficitW-1:0] deficit_plan_q;
  logic   [  DeficitW-1:0] deficit_plan_d;
  logic   [      CrcW-1:0] crc_q          [NumClasses];
  logic   [      CrcW-1:0] crc_d          [NumClasses];
  logic   [XgmiiDataW-1:0] tail_data_q;
  logic   [ XgmiiCtlW-1:0] tail_ctl_q;
  logic   [XgmiiDataW-1:0] tail_data_d;
  logic   [ XgmiiCtlW-1:0] tail_ctl_d;
  logic   [XgmiiDataW-1:0] txd_q;
  logic   [ XgmiiCtlW-1:0] txc_q;
  logic   [XgmiiDataW-1:0] txd_d;
  logic   [ XgmiiCtlW-1:0] txc_d;

  // ===========================================================================
  // CRC and frame end
  // ===========================================================================

  logic                    start;
  logic                    start_lane4;
  logic   [      CrcW-1:0] crc_in;
  logic   [      CrcW-1:0] crc_next;
  logic   [      CrcW-1:0] fcs;
  logic   [ WordByteW-1:0] n;
  logic   [XgmiiDataW-1:0] end_data;
  logic   [ XgmiiCtlW-1:0] end_ctl;
  logic                    has_tail;
  logic                    term_hi;
  logic   [           1:0] term_lane;
  logic                    round_up;
  logic   [  DeficitW-1:0] plan;
  logic   [      GapW-1:0] gap_plan;
  logic   [           7:0] delimiter;
  logic   [           7:0] preamble6;
  logic   [XgmiiDataW-1:0] preamble_word;

  assign start = (state_q == FrIdle) && word_valid_i && word_i.sof && (gap_q <= GapW'(1));
  assign start_lane4 = (gap_q == GapW'(1));
  assign lane4 = start ? start_lane4 : lane4_q;
  assign word_ready_o = (state_q == FrData);

  assign n = word_i.nbytes;
  assign crc_in = crc_q[word_i.preemptable];
  assign crc_next = (n == '0) ? crc_in : sl_crc_pkg::crc32_step(crc_in, word_i.data, n);

  // Trailer: FCS, mCRC, or the complemented FCS of a frame that went wrong
  always_comb begin
    if (word_i.bad) begin
      fcs = crc_next;
    end else if (word_i.mcrc) begin
      fcs = ~crc_next ^ McrcXor;
    end else begin
      fcs = ~crc_next;
    end
  end

  // Delimiters of express frames, start fragments and continuations
  always_comb begin
    if (!word_i.preemptable) begin
      delimiter = SfdExpress;
      preamble6 = PreambleByte;
    end else if (word_i.cont) begin
      delimiter = SmdCont[word_i.frame_count];
      preamble6 = FragCount[word_i.frag_count];
    end else begin
      delimiter = SmdStart[word_i.frame_count];
      preamble6 = PreambleByte;
    end
  end

  assign preamble_word = {delimiter, preamble6, {5{PreambleByte}}, XgmiiStart};

  // Data, FCS, Terminate and Idle over this word and the tail word
  always_comb begin
    for (int pos = 0; pos < 2 * XgmiiLanes; pos++) begin
      logic [7:0] lane_byte;
      logic       lane_ctl;
      if (pos < int'(n)) begin
        lane_byte = word_i.data[8*(pos%XgmiiLanes)+:8];
        lane_ctl  = 1'b0;
      end else if (pos < int'(n) + FcsBytes) begin
        lane_byte = fcs[8*(pos-int'(n))+:8];
        lane_ctl  = 1'b0;
      end else if (pos == int'(n) + FcsBytes) begin
        lane_byte = XgmiiTerminate;
        lane_ctl  = 1'b1;
      end else begin
        lane_byte = XgmiiIdle;
        lane_ctl  = 1'b1;
      end
      if (pos < XgmiiLanes) begin
        end_data[8*pos+:8] = lane_byte;
        end_ctl[pos] = lane_ctl;
      end else begin
        tail_data_d[8*(pos-XgmiiLanes)+:8] = lane_byte;
        tail_ctl_d[pos-XgmiiLanes] = lane_ctl;
      end
    end
  end

  // Terminate position: in the tail word when four or more bytes end the frame
  assign has_tail = (n >= WordByteW'(4));
  assign term_hi = has_tail ? (n == WordByteW'(WordBytes)) : 1'b1;
  assign term_lane = n[1:0];

  // Deficit idle count. The gap after the Terminate is 12 bytes, rounded so
  // the next Start falls in lane 0 or 4: down by the frame's length mod 4 when
  // the deficit stays within 3, else up to the next lane, so the deficit
  // becomes (deficit + length) mod 4 and the carry rounds up. The gap counter
  // holds the half words still to wait, counted from the next cycle.
  assign {round_up, plan} = {1'b0, deficit_q} + {1'b0, term_lane};
  assign gap_plan = GapW'(lane4_q) + GapW'(term_hi) + (round_up ? GapW'(2) : GapW'(1));

  // ===========================================================================
  // Word sequence
  // ===========================================================================

  logic [XgmiiDataW-1:0] w_data;
  logic [ XgmiiCtlW-1:0] w_ctl;

  always_comb begin
    state_d        = state_q;
    gap_d          = gap_q;
    late_d         = late_q;
    deficit_d      = deficit_q;
    deficit_plan_d = deficit_plan_q;
    crc_d          = crc_q;
    w_data         = IdleWord;
    w_ctl          = '1;

    if (start) begin
      w_data = preamble_word;
      w_ctl = PreambleCtl;
      state_d = FrData;
      deficit_d = late_q ? '0 : deficit_plan_q;
      if (!word_i.cont) begin
        crc_d[word_i.preemptable] = CrcInit;
      end
    end else begin
      unique case (state_q)
        FrData: begin
          crc_d[word_i.preemptable] = crc_next;
          if (!word_i.eof) begin
            w_data = word_i.data;
            w_ctl  = '0;
          end else begin
            w_data = end_data;
            w_ctl = end_ctl;
            state_d = has_tail ? FrTail : FrIdle;
            gap_d = gap_plan;
            late_d = 1'b0;
            deficit_plan_d = plan;
          end
        end
        FrTail: begin
          w_data  = tail_data_q;
          w_ctl   = tail_ctl_q;
          state_d = FrIdle;
        end
        default: begin
          // A slot passed without a start: the next one is late
          if (gap_q <= GapW'(1)) begin
            late_d = 1'b1;
          end
          gap_d = (gap_q >= GapW'(2)) ? gap_q - GapW'(2) : '0;
        end
      endcase
    end
  end

  // A first word offered now starts in the next cycle
  assign slot_o = (state_d == FrIdle) && (gap_d <= GapW'(1));

  // Frames starting in lane 4 run half a word behind
  always_comb begin
    if (lane4) begin
      txd_d = {w_data[HalfW-1:0], pend_data_q};
      txc_d = {w_ctl[HalfCtlW-1:0], pend_ctl_q};
      pend_data_d = w_data[XgmiiDataW-1:HalfW];
      pend_ctl_d = w_ctl[XgmiiCtlW-1:HalfCtlW];
    end else begin
      txd_d = w_data;
      txc_d = w_ctl;
      pend_data_d = IdleHalf;
      pend_ctl_d = '1;
    end
  end

  // ===========================================================================
  // Frame ends
  // ===========================================================================

  // A frame counts as sent in the cycle before its Terminate reaches the
  // output register, so that a count taken at the same edge never runs ahead
  // of the line. Fragments ending with an mCRC, stops and frames that went
  // wrong are not counted here.
  logic                  end_word;
  logic                  end_counted;
  logic                  term_next;
  logic                  sent_pend_q;
  logic                  sent_pend_d;
  logic                  sent_class_q;
  logic                  sent_class;
  logic [NumClasses-1:0] sent;

  assign end_word    = (state_q == FrData) && word_i.eof;
  assign end_counted = end_word && !word_i.mcrc && !word_i.bad && !word_i.stop;
  assign sent_class  = end_word ? word_i.preemptable : sent_class_q;

  always_comb begin
    term_next = 1'b0;
    for (int l = 0; l < XgmiiLanes; l++) begin
      if (txc_d[l] && (txd_d[8*l+:8] == XgmiiTerminate)) begin
        term_next = 1'b1;
      end
    end
    sent = '0;
    if (term_next && (end_word ? end_counted : sent_pend_q)) begin
      sent[sent_class] = 1'b1;
    end
    sent_pend_d = term_next ? 1'b0 : (sent_pend_q || end_counted);
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sent_pend_q  <= 1'b0;
      sent_class_q <= 1'b0;
    end else begin
      sent_pend_q <= sent_pend_d;
      if (end_word) begin
        sent_class_q <= word_i.preemptable;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q        <= FrIdle;
      lane4_q        <= 1'b0;
      pend_data_q    <= IdleHalf;
      pend_ctl_q     <= '1;
      gap_q          <= '0;
      late_q         <= 1'b1;
      deficit_q      <= '0;
      deficit_plan_q <= '0;
      tail_data_q    <= IdleWord;
      tail_ctl_q     <= '1;
      txd_q          <= IdleWord;
      txc_q          <= '1;
      for (int c = 0; c < NumClasses; c++) begin
        crc_q[c] <= CrcInit;
      end
    end else begin
      state_q        <= state_d;
      lane4_q        <= lane4;
      pend_data_q    <= pend_data_d;
      pend_ctl_q     <= pend_ctl_d;
      gap_q          <= gap_d;
      late_q         <= late_d;
      deficit_q      <= deficit_d;
      deficit_plan_q <= deficit_plan_d;
      crc_q          <= crc_d;
      txd_q          <= txd_d;
      txc_q          <= txc_d;
      if (state_q == FrData && word_i.eof) begin
        tail_data_q <= tail_data_d;
        tail_ctl_q  <= tail_ctl_d;
      end
    end
  end

  assign xgmii_txd_o = txd_q;
  assign xgmii_txc_o = txc_q;
  assign sent_o      = sent;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions' disable condition reads the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  `SL_ASSERT(a_word_in_time, state_q == FrData |-> word_valid_i, clk_i, rst_n_i)
  `SL_ASSERT(a_pending_idle, start && !start_lane4 |-> pend_data_q == IdleHalf && pend_ctl_q == '1,
             clk_i, rst_n_i)
  `SL_ASSERT(a_gap_bound, gap_q <= GapW'(4), clk_i, rst_n_i)
  `SL_ASSERT(a_start_at_once, word_valid_i && word_i.sof && state_q == FrIdle |-> start, clk_i,
             rst_n_i)
  `SL_ASSERT(a_sent_one_end, end_word |-> !sent_pend_q, clk_i, rst_n_i)
  `SL_ASSERT(a_sent_before_start, start |-> !sent_pend_q, clk_i, rst_n_i)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
