// =============================================================================
// sl_rx_decode.sv: XGMII receive decode and lane alignment
// =============================================================================

`include "sl_assert.svh"

module sl_rx_decode
  import sl_pkg::*;
  import sl_rx_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_n_i,
    input  logic         [XgmiiDataW-1:0] xgmii_rxd_i,
    input  logic         [ XgmiiCtlW-1:0] xgmii_rxc_i,
    input  sl_tstamp_t                    time_i,
    output logic                          word_valid_o,
    output sl_rx_word_t                   word_o,
    output sl_rx_start_t                  start_o,
    output logic                          next_valid_o,
    output sl_rx_word_t                   next_o
);

  localparam int unsigned LaneW = $clog2(XgmiiLanes);
  localparam int unsigned HalfW = XgmiiDataW / 2;
  localparam int unsigned HalfLanes = XgmiiLanes / 2;
  localparam logic [XgmiiLanes-1:0] LanesAboveZero = 8'hFE;
  localparam logic [XgmiiLanes-1:0] LanesAboveFour = 8'hE0;
  localparam logic [XgmiiLanes-1:0] LanesUpperHalf = 8'hF0;
  localparam logic [XgmiiLanes-1:0] LanesLowerHalf = 8'h0F;

  typedef enum logic [1:0] {
    DecIdle,
    DecPre4,
    DecData0,
    DecData4
  } dec_state_e;

  typedef struct packed {
    logic             found;
    logic [LaneW-1:0] lane;
  } lane_hit_t;

  typedef struct packed {
    sl_frame_kind_e kind;
    logic [1:0]     frame_count;
    logic [1:0]     fragment_count;
    logic           fragment_count_ok;
    logic           ok;
  } sfd_t;

  // A tail with late_start set ends a lane-4 frame that a Terminate cut in
  // its first word, and takes the start information of its own cycle
  typedef struct packed {
    logic                 valid;
    logic                 first;
    logic [WordByteW-1:0] nbytes;
    logic                 err;
    logic                 late_start;
  } tail_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic lane_hit_t first_lane(logic [XgmiiLanes-1:0] mask);
    lane_hit_t hit;
    hit = '0;
    for (int i = XgmiiLanes - 1; i >= 0; i--) begin
      if (mask[i]) begin
        hit.found = 1'b1;
        hit.lane  = LaneW'(i);
      end
    end
    return hit;
  endfunction

  function automatic logic [XgmiiLanes-1:0] lanes_below(lane_hit_t hit);
    return hit.found ? ((XgmiiLanes'(1) << hit.lane) - XgmiiLanes'(1)) : '1;
  endfunction

  // Delimiter byte and the preamble byte before it. A control character
  // there is no code, whatever its value.
  function automatic sfd_t sfd_decode(logic [7:0] sfd, logic sfd_ctl, logic [7:0] pos6,
                                      logic pos6_ctl);
    sfd_t result;
    result                   = '0;
    result.kind              = FrameExpress;
    result.fragment_count_ok = 1'b0;
    for (int c = 0; c < 4; c++) begin
      if (!pos6_ctl && (pos6 == FragCount[c])) begin
        result.fragment_count    = 2'(c);
        result.fragment_count_ok = 1'b1;
      end
    end
    result.ok = (sfd == SfdExpress) && (pos6 == PreambleByte);
    for (int c = 0; c < 4; c++) begin
      if (!sfd_ctl && (sfd == SmdStart[c])) begin
        result.kind        = FramePreStart;
        result.frame_count = 2'(c);
        result.ok          = (pos6 == PreambleByte);
      end
      if (!sfd_ctl && (sfd == SmdCont[c])) begin
        result.kind        = FramePreCont;
        result.frame_count = 2'(c);
        result.ok          = result.fragment_count_ok;
      end
    end
    result.ok &= !sfd_ctl && !pos6_ctl;
    return result;
  endfunction

  // Start of a frame that a Terminate ended inside its preamble
  function automatic sl_rx_start_t cut_start(sl_rx_start_t start);
    sl_rx_start_t cut;
    cut         = start;
    cut.kind    = FrameExpress;
    cut.pre_err = 1'b1;
    return cut;
  endfunction

  function automatic tail_t empty_tail(logic late_start);
    tail_t tail;
    tail            = '0;
    tail.valid      = 1'b1;
    tail.first      = 1'b1;
    tail.err        = 1'b1;
    tail.late_start = late_start;
    return tail;
  endfunction

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic       [XgmiiDataW-1:0] rxd_q;
  logic       [ XgmiiCtlW-1:0] rxc_q;
  sl_tstamp_t                  time_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rxd_q <= {XgmiiLanes{XgmiiIdle}};
      rxc_q <= '1;
    end else begin
      rxd_q <= xgmii_rxd_i;
      rxc_q <= xgmii_rxc_i;
    end
  end

  always_ff @(posedge clk_i) begin
    time_q <= time_i;
  end

  // ===========================================================================
  // Lane classes
  // ===========================================================================

  logic [XgmiiLanes-1:0] lane_start;
  logic [XgmiiLanes-1:0] lane_term;
  logic [XgmiiLanes-1:0] lane_error;
  logic [XgmiiLanes-1:0] lane_end;
  logic [XgmiiLanes-1:0] lane_pre;

  always_comb begin
    for (int i = 0; i < XgmiiLanes; i++) begin
      lane_start[i] = rxc_q[i] && (rxd_q[8*i+:8] == XgmiiStart);
      lane_term[i]  = rxc_q[i] && (rxd_q[8*i+:8] == XgmiiTerminate);
      lane_error[i] = rxc_q[i] && (rxd_q[8*i+:8] == XgmiiError);
      lane_end[i]   = rxc_q[i] && (rxd_q[8*i+:8] != XgmiiError);
      lane_pre[i]   = !rxc_q[i] && (rxd_q[8*i+:8] == PreambleByte);
    end
  end

  // After the delimiter the first control character other than Error ends
  // the frame. Inside the preamble only a Terminate does, and every other
  // control character there is an error of the frame.
  lane_hit_t                  hit_all;
  logic      [XgmiiLanes-1:0] below_all;
  logic                       term_at_hit;
  lane_hit_t                  hit_hi;
  logic      [XgmiiLanes-1:0] below_hi;
  logic                       term_at_hi;
  logic                       cut_pre0;
  logic                       cut_pre4_lo;
  logic                       cut_pre4_hi;

  assign hit_all     = first_lane(lane_end);
  assign below_all   = lanes_below(hit_all);
  assign term_at_hit = lane_term[hit_all.lane];
  assign hit_hi      = first_lane(lane_end & LanesUpperHalf);
  assign below_hi    = lanes_below(hit_hi);
  assign term_at_hi  = lane_term[hit_hi.lane];
  assign cut_pre0    = |(lane_term & LanesAboveZero);
  assign cut_pre4_lo = |(lane_term & LanesLowerHalf);
  assign cut_pre4_hi = |(lane_term & LanesAboveFour);

  // ===========================================================================
  // Start information
  // ===========================================================================

  dec_state_e               state_q;
  dec_state_e               state_d;
  logic                     pre_hi_ok_q;
  logic                     pre_hi_ok_d;
  logic         [HalfW-1:0] prev_hi_q;

  sfd_t                     sfd_lane7;
  sfd_t                     sfd_lane3;
  sl_rx_start_t             start_lane0;
  sl_rx_start_t             start_lane4;

  assign sfd_lane7 = sfd_decode(rxd_q[63:56], rxc_q[7], rxd_q[55:48], rxc_q[6]);
  assign sfd_lane3 = sfd_decode(rxd_q[31:24], rxc_q[3], rxd_q[23:16], rxc_q[2]);

  // Each start lane has a stamp adder of its own, because a lane-0 start can
  // come in the cycle in which a lane-4 frame cut in its first word is stamped
  always_comb begin
    start_lane0.ts.epoch          = time_q.epoch;
    start_lane0.ts.locked         = time_q.locked;
    start_lane0.ts.stamp          = time_q.stamp + $bits(sl_time_t)'(SfdFracLane7);
    start_lane0.kind              = sfd_lane7.kind;
    start_lane0.frame_count       = sfd_lane7.frame_count;
    start_lane0.fragment_count    = sfd_lane7.fragment_count;
    start_lane0.fragment_count_ok = sfd_lane7.fragment_count_ok;
    start_lane0.lane4             = 1'b0;
    start_lane0.pre_err           = !((&lane_pre[5:1]) && sfd_lane7.ok);
  end

  always_comb begin
    start_lane4.ts.epoch          = time_q.epoch;
    start_lane4.ts.locked         = time_q.locked;
    start_lane4.ts.stamp          = time_q.stamp + $bits(sl_time_t)'(SfdFracLane3);
    start_lane4.kind              = sfd_lane3.kind;
    start_lane4.frame_count       = sfd_lane3.frame_count;
    start_lane4.fragment_count    = sfd_lane3.fragment_count;
    start_lane4.fragment_count_ok = sfd_lane3.fragment_count_ok;
    start_lane4.lane4             = 1'b1;
    start_lane4.pre_err           = !(pre_hi_ok_q && lane_pre[0] && lane_pre[1] && sfd_lane3.ok);
  end

  // ===========================================================================
  // Frame state
  // ===========================================================================

  logic         first_pend_q;
  logic         first_pend_d;
  logic         err_carry_q;
  logic         err_carry_d;
  sl_rx_start_t start_pend_q;
  sl_rx_start_t start_pend_d;
  tail_t        tail_q;
  tail_t        tail_d;
  logic         lane4_check;
  logic         out_valid;
  sl_rx_word_t  out_word;
  sl_rx_start_t out_start;
  logic         err_in_frame;
  logic         err_in_upper;

  assign err_in_frame = |(lane_error & below_all) | (hit_all.found & !term_at_hit);
  assign err_in_upper = |(lane_error & LanesUpperHalf & below_hi) | (hit_hi.found & !term_at_hi);

  always_comb begin
    state_d      = state_q;
    pre_hi_ok_d  = pre_hi_ok_q;
    first_pend_d = first_pend_q;
    err_carry_d  = err_carry_q;
    start_pend_d = start_pend_q;
    tail_d       = '0;
    lane4_check  = 1'b0;
    out_valid    = 1'b0;
    out_word     = '0;
    out_start    = start_pend_q;

    // Tail of a lane-4 frame that ended in the upper half
    if (tail_q.valid) begin
      out_valid       = 1'b1;
      out_word.first  = tail_q.first;
      out_word.last   = 1'b1;
      out_word.nbytes = tail_q.nbytes;
      out_word.data   = {{HalfW{1'b0}}, prev_hi_q};
      out_word.err    = tail_q.err;
      if (tail_q.late_start) begin
        out_start = cut_start(start_lane4);
      end
    end

    unique case (state_q)
      DecIdle: begin
        // A word with a Start in lane 0 begins no second frame. A frame cut
        // by a Terminate in its preamble leaves in the next cycle, behind
        // any tail leaving now.
        if (lane_start[0] && cut_pre0) begin
          tail_d       = empty_tail(1'b0);
          start_pend_d = cut_start(start_lane0);
        end else if (lane_start[0]) begin
          state_d      = DecData0;
          start_pend_d = start_lane0;
          first_pend_d = 1'b1;
          err_carry_d  = 1'b0;
        end else begin
          lane4_check = 1'b1;
        end
      end

      DecPre4: begin
        state_d = DecIdle;
        if (cut_pre4_lo || (hit_hi.found && (hit_hi.lane == LaneW'(HalfLanes)))) begin
          out_valid       = 1'b1;
          out_word.first  = 1'b1;
          out_word.last   = 1'b1;
          out_word.nbytes = '0;
          out_word.err    = cut_pre4_lo || !term_at_hi;
          out_start       = cut_pre4_lo ? cut_start(start_lane4) : start_lane4;
          lane4_check     = 1'b1;
        end else if (hit_hi.found) begin
          tail_d.valid  = 1'b1;
          tail_d.first  = 1'b1;
          tail_d.nbytes = WordByteW'(hit_hi.lane) - WordByteW'(HalfLanes);
          tail_d.err    = err_in_upper;
          start_pend_d  = start_lane4;
        end else begin
          state_d      = DecData4;
          start_pend_d = start_lane4;
          first_pend_d = 1'b1;
          err_carry_d  = |(lane_error & LanesUpperHalf);
        end
      end

      DecData0: begin
        out_valid       = 1'b1;
        out_word.first  = first_pend_q;
        out_word.last   = hit_all.found;
        out_word.nbytes = hit_all.found ? WordByteW'(hit_all.lane) : WordByteW'(WordBytes);
        out_word.data   = rxd_q;
        out_word.err    = err_carry_q | err_in_frame;
        first_pend_d    = 1'b0;
        err_carry_d     = 1'b0;
        if (hit_all.found) begin
          state_d     = DecIdle;
          lane4_check = (hit_all.lane <= LaneW'(HalfLanes));
        end
      end

      DecData4: begin
        out_valid      = 1'b1;
        out_word.first = first_pend_q;
        out_word.data  = {rxd_q[HalfW-1:0], prev_hi_q};
        out_word.err   = err_carry_q | err_in_frame;
        first_pend_d   = 1'b0;
        err_carry_d    = 1'b0;
        if (!hit_all.found) begin
          out_word.nbytes = WordByteW'(WordBytes);
        end else if (hit_all.lane <= LaneW'(HalfLanes)) begin
          out_word.last   = 1'b1;
          out_word.nbytes = WordByteW'(hit_all.lane) + WordByteW'(HalfLanes);
          state_d         = DecIdle;
          lane4_check     = 1'b1;
        end else begin
          out_word.nbytes = WordByteW'(WordBytes);
          tail_d.valid    = 1'b1;
          tail_d.nbytes   = WordByteW'(hit_all.lane) - WordByteW'(HalfLanes);
          state_d         = DecIdle;
        end
      end

      default: state_d = DecIdle;
    endcase

    // Start in lane 4, possibly right behind a frame end in the lower half.
    // A Terminate in its first word ends the frame, which leaves next cycle
    // with the stamp that its delimiter would have had.
    if (lane4_check && lane_start[HalfLanes]) begin
      if (cut_pre4_hi) begin
        tail_d = empty_tail(1'b1);
      end else begin
        state_d     = DecPre4;
        pre_hi_ok_d = &lane_pre[XgmiiLanes-1:HalfLanes+1];
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic         word_valid_q;
  sl_rx_word_t  word_q;
  sl_rx_start_t start_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q      <= DecIdle;
      pre_hi_ok_q  <= 1'b0;
      first_pend_q <= 1'b0;
      err_carry_q  <= 1'b0;
      tail_q       <= '0;
      word_valid_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      pre_hi_ok_q  <= pre_hi_ok_d;
      first_pend_q <= first_pend_d;
      err_carry_q  <= err_carry_d;
      tail_q       <= tail_d;
      word_valid_q <= out_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    prev_hi_q    <= rxd_q[XgmiiDataW-1:HalfW];
    start_pend_q <= start_pend_d;
    word_q       <= out_word;
    if (out_valid && out_word.first) begin
      start_q <= out_start;
    end
  end

  assign word_valid_o = word_valid_q;
  assign word_o       = word_q;
  assign start_o      = start_q;

  // Word of the next cycle, for the stop path's look-ahead
  assign next_valid_o = out_valid;
  assign next_o       = out_word;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(TailOnlyWhenIdle, tail_q.valid |-> (state_q == DecIdle), clk_i, rst_n_i)
  `SL_ASSERT(LateStartEmpty,
             tail_q.late_start |-> tail_q.valid && tail_q.first && (tail_q.nbytes == '0), clk_i,
             rst_n_i)
  `SL_ASSERT(WordBytesRange, word_valid_q |-> (word_q.nbytes <= WordByteW'(WordBytes)), clk_i,
             rst_n_i)
  `SL_ASSERT(NonLastWordFull,
             word_valid_q && !word_q.last |-> (word_q.nbytes == WordByteW'(WordBytes)), clk_i,
             rst_n_i)

endmodule
