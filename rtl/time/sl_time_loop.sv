// =============================================================================
// sl_time_loop.sv: replica accumulator, phase detector and loop filter
// =============================================================================

`include "sl_assert.svh"

module sl_time_loop
  import sl_pkg::*;
  import sl_time_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_n_i,
    input  logic         arrive_i,
    input  sl_time_msg_t msg_i,
    output sl_tstamp_t   time_o,
    output logic         locked_o
);

  localparam int unsigned IncSumW = RateW + 1;
  localparam int unsigned PhaseProdW = ErrW + PhaseGainW + 1;
  localparam int unsigned FreqProdW = ErrW + FreqGainW + 1;
  localparam int unsigned FactorW = 16;
  localparam int unsigned FactorFracW = 12;
  localparam int unsigned CatchProdW = RateStepW + FactorW;

  // 6.4 ns per port period, the rate until the first sample
  localparam logic [RateW-1:0] RatePortNominal = RateW'(64'd27487790694);

  // Catch-up of a rate step. The copy changes rate SwitchLag core cycles, or
  // SwitchLag/2.56 port periods, after the launch edge of the strobe that
  // carries the new rate. The replica changes 7 + u/Tp port periods after it,
  // where u is the launch phase and u/Tp is 0.5 + e/6.4 ns for the sample
  // error e. The factor, the port periods between the two, is in 2^-12.
  localparam logic signed [FactorW-1:0] CatchBase = FactorW'(30720 - 1600 * SwitchLag);

  typedef logic signed [ErrW-1:0] err_t;

  // Fields of a message that the later stages still need
  typedef struct packed {
    logic              valid;
    logic [RateW-1:0]  rate;
    logic              rate_step;
    logic [EpochW-1:0] epoch;
  } msg_tail_t;

  // ===========================================================================
  // Accumulator
  // ===========================================================================

  // After edge k the accumulator holds time of edge k+1, the edge at which the
  // receive MAC registers it beside the word it samples
  logic        [   AccW-1:0] acc_q;
  logic        [   AccW-1:0] acc_d;
  logic        [   AccW-1:0] adj_q;
  logic        [  RateW-1:0] rate_q;
  logic signed [  TrimW-1:0] trim_q;
  logic        [IncSumW-1:0] inc_q;
  logic        [ EpochW-1:0] epoch_q;
  logic                      locked_q;

  assign acc_d = acc_q + AccW'(inc_q) + adj_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      acc_q <= '0;
      inc_q <= IncSumW'(RatePortNominal);
    end else begin
      acc_q <= acc_d;
      inc_q <= IncSumW'(rate_q) + IncSumW'(signed'(trim_q));
    end
  end

  assign time_o.stamp  = acc_q[AccW-1:TimeFineW-16];
  assign time_o.epoch  = epoch_q;
  assign time_o.locked = locked_q;
  assign locked_o      = locked_q;

  // ===========================================================================
  // Stage 0: capture
  // ===========================================================================

  // A sample that arrives while the one before is still in the stages is
  // dropped. That happens only for the first two after a reset of either
  // side, whose requests can come closer than the strobe stride.
  logic                    s0_q;
  logic                    busy;
  logic                    take;
  sl_time_msg_t            msg_q;
  logic         [AccW-1:0] acap_q;

  assign take = arrive_i && !busy;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      s0_q <= 1'b0;
    end else begin
      s0_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      msg_q  <= msg_i;
      acap_q <= acc_d;
    end
  end

  // ===========================================================================
  // Stage 1: offset step and raw difference
  // ===========================================================================

  logic                    s1_q;
  logic      [  TimeW-1:0] off_seen_q;
  logic      [  TimeW-1:0] delta_q;
  logic      [   AccW-1:0] diff_q;
  logic      [IncSumW+2:0] mean_lag_q;
  logic      [    RateW:0] rate_diff_q;
  msg_tail_t               msg1_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      s1_q       <= 1'b0;
      off_seen_q <= '0;
    end else begin
      s1_q <= s0_q;
      if (s0_q) begin
        off_seen_q <= msg_q.word.offset;
      end
    end
  end

  // Mean lag of a sample: 3 port periods and half of one, 3.5 increments
  always_ff @(posedge clk_i) begin
    if (s0_q) begin
      delta_q <= msg_q.word.offset - off_seen_q;
      diff_q <= acap_q - {msg_q.word.sample, 16'h0000};
      mean_lag_q <= ((IncSumW + 3)'(inc_q) << 2) - ((IncSumW + 3)'(inc_q) >> 1);
      rate_diff_q <= {1'b0, msg_q.word.rate} - {1'b0, rate_q};
      msg1_q <= '{
          valid: msg_q.valid,
          rate: msg_q.word.rate,
          rate_step: msg_q.word.rate_step,
          epoch: msg_q.word.epoch
      };
    end
  end

  // ===========================================================================
  // Stage 2: sample error
  // ===========================================================================

  logic                      s2_q;
  logic      [     AccW-1:0] err_q;
  logic                      rate_change_q;
  logic                      rate_small_q;
  msg_tail_t                 msg2_q;
  logic      [RateStepW-1:0] rate_step_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      s2_q <= 1'b0;
    end else begin
      s2_q <= s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_q) begin
      err_q <= diff_q + {delta_q, 16'h0000} - AccW'(mean_lag_q);
      rate_change_q <= (rate_diff_q != '0);
      rate_small_q  <= (rate_diff_q[RateW:RateStepW-1] == '0) ||
          (rate_diff_q[RateW:RateStepW-1] == '1);
      rate_step_q <= rate_diff_q[RateStepW-1:0];
      msg2_q <= msg1_q;
    end
  end

  // ===========================================================================
  // Stage 3: acquisition, slips and the window envelopes
  // ===========================================================================

  logic need_hard_q;
  logic err_fits;
  err_t err_small;
  logic hard;
  logic track;
  logic catch_up;

  assign err_small = err_q[TimeFineW-16+:ErrW];
  assign err_fits  = ((err_q[AccW-1:TimeFineW-16+ErrW-1] == '0) ||
                      (err_q[AccW-1:TimeFineW-16+ErrW-1] == '1)) &&
      (err_small <= SlipLimit) && (err_small >= -SlipLimit);

  // A rate change in tracking is caught up only at the strobe that made it and
  // when it is small; otherwise the replica starts over
  assign track    = s2_q && msg2_q.valid && !need_hard_q && err_fits &&
      (!rate_change_q || (msg2_q.rate_step && rate_small_q));
  assign hard = s2_q && msg2_q.valid && !track;
  assign catch_up = track && rate_change_q;

  // Envelopes of the current and the previous half window
  logic        [ HalfCntW-1:0] half_cnt_q;
  logic                        cur_any_q;
  err_t                        cur_lo_q;
  err_t                        cur_hi_q;
  logic                        prev_any_q;
  err_t                        prev_lo_q;
  err_t                        prev_hi_q;
  err_t                        new_lo;
  err_t                        new_hi;
  err_t                        win_lo;
  err_t                        win_hi;
  logic signed [       ErrW:0] win_sum;
  logic                        half_done;
  logic                        half_done_q;
  err_t                        win_err_q;
  logic signed [  FactorW-1:0] factor_q;
  logic                        catch_q;
  logic        [RateStepW-1:0] catch_step_q;

  assign new_lo    = (cur_any_q && (cur_lo_q < err_small)) ? cur_lo_q : err_small;
  assign new_hi    = (cur_any_q && (cur_hi_q > err_small)) ? cur_hi_q : err_small;
  assign win_lo    = (prev_any_q && (prev_lo_q < new_lo)) ? prev_lo_q : new_lo;
  assign win_hi    = (prev_any_q && (prev_hi_q > new_hi)) ? prev_hi_q : new_hi;
  assign win_sum   = (ErrW + 1)'(win_lo) + (ErrW + 1)'(win_hi);
  assign half_done = track && (half_cnt_q == HalfCntW'(HalfSamples - 1));

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      half_done_q <= 1'b0;
      catch_q     <= 1'b0;
      half_cnt_q  <= '0;
      cur_any_q   <= 1'b0;
      cur_lo_q    <= '0;
      cur_hi_q    <= '0;
      win_err_q   <= '0;
    end else begin
      half_done_q <= half_done;
      catch_q     <= catch_up;
      if (hard) begin
        half_cnt_q <= '0;
        cur_any_q  <= 1'b0;
      end else if (track) begin
        half_cnt_q <= half_cnt_q + 1'b1;
        cur_any_q  <= !half_done;
        cur_lo_q   <= new_lo;
        cur_hi_q   <= new_hi;
        win_err_q  <= err_t'(win_sum >>> 1);
      end
    end
  end

  // Factor of the catch-up, 7.5 - SwitchLag/2.56 + e * 5/32 in 2^-12
  always_ff @(posedge clk_i) begin
    if (catch_up) begin
      factor_q     <= CatchBase + FactorW'(((ErrW + 3)'(err_small) <<< 2) + (ErrW + 3)'(err_small) >>>
                                          (5 + 16 - FactorFracW));
      catch_step_q <= rate_step_q;
    end
  end

  // ===========================================================================
  // Stage 4: loop filter
  // ===========================================================================

  logic        [     StepW-1:0] step_q;
  logic signed [PhaseProdW-1:0] phase_prod;
  logic signed [ FreqProdW-1:0] freq_prod;
  logic signed [CatchProdW-1:0] catch_prod;
  logic        [      AccW-1:0] phase_adj;
  logic        [      AccW-1:0] catch_adj;
  err_t                         phase_err;
  logic signed [       TrimW:0] trim_next;
  logic                         win_err_small;
  logic                         win_err_large;

  // Gains of the current step; the step never passes the last entry
  logic        [PhaseGainW-1:0] phase_gain;
  logic        [ FreqGainW-1:0] freq_gain;

  always_comb begin
    phase_gain = PhaseGain[GainSteps-1];
    freq_gain  = FreqGain[GainSteps-1];
    for (int step = 0; step < GainSteps - 1; step++) begin
      if (step_q == StepW'(step)) begin
        phase_gain = PhaseGain[step];
        freq_gain  = FreqGain[step];
      end
    end
  end

  assign phase_prod = PhaseProdW'(win_err_q) * signed'(PhaseProdW'({1'b0, phase_gain}));
  assign freq_prod = FreqProdW'(win_err_q) * signed'(FreqProdW'({1'b0, freq_gain}));
  assign catch_prod = CatchProdW'(signed'(catch_step_q)) * CatchProdW'(factor_q);

  // Phase correction in 2^-32 ns and in window units of 2^-16 ns
  assign phase_adj = AccW'(signed'(phase_prod)) << (TimeFineW - 16 - 6);
  assign phase_err = err_t'(phase_prod >>> 6);
  assign catch_adj = AccW'(signed'(catch_prod >>> FactorFracW));

  assign trim_next = (TrimW + 1)'(trim_q) - (TrimW + 1)'(freq_prod >>> FreqGainFracW);

  assign busy = s0_q || s1_q || s2_q || half_done_q || catch_q;

  assign win_err_small = (win_err_q <= LockLimit) && (win_err_q >= -LockLimit);
  assign win_err_large = (win_err_q > UnlockLimit) || (win_err_q < -UnlockLimit);

  logic [TimeoutW-1:0] idle_cnt_q;
  logic                timeout;

  assign timeout = (idle_cnt_q == TimeoutW'(SampleTimeout));

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      idle_cnt_q <= '0;
    end else if (arrive_i) begin
      idle_cnt_q <= '0;
    end else if (!timeout) begin
      idle_cnt_q <= idle_cnt_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      adj_q       <= '0;
      rate_q      <= RatePortNominal;
      trim_q      <= '0;
      epoch_q     <= '0;
      need_hard_q <= 1'b1;
      locked_q    <= 1'b0;
      step_q      <= '0;
      prev_any_q  <= 1'b0;
      prev_lo_q   <= '0;
      prev_hi_q   <= '0;
    end else begin
      adj_q <= '0;

      // Offset step with the epoch that it starts, at stage 2
      if (s1_q) begin
        adj_q <= {delta_q, 16'h0000};
      end
      if (s2_q) begin
        epoch_q <= msg2_q.epoch;
      end

      // Invalid time, a slip or a rate change that cannot be caught up
      if (s2_q && !msg2_q.valid) begin
        need_hard_q <= 1'b1;
        locked_q    <= 1'b0;
      end else if (hard) begin
        adj_q       <= -err_q;
        rate_q      <= msg2_q.rate;
        need_hard_q <= 1'b0;
        locked_q    <= 1'b0;
        step_q      <= '0;
        prev_any_q  <= 1'b0;
      end else if (catch_up) begin
        rate_q <= msg2_q.rate;
      end

      // Window update at stage 4
      if (half_done_q) begin
        adj_q      <= (catch_q ? catch_adj : '0) - phase_adj;
        prev_any_q <= 1'b1;
        prev_lo_q  <= cur_lo_q - phase_err;
        prev_hi_q  <= cur_hi_q - phase_err;
        if (trim_next > (TrimW + 1)'(signed'({1'b0, {(TrimW - 1) {1'b1}}}))) begin
          trim_q <= {1'b0, {(TrimW - 1) {1'b1}}};
        end else if (trim_next < -(TrimW + 1)'(signed'({1'b0, {(TrimW - 1) {1'b1}}}))) begin
          trim_q <= -{1'b0, {(TrimW - 1) {1'b1}}};
        end else begin
          trim_q <= TrimW'(trim_next);
        end
        if (step_q != StepW'(GainSteps - 1)) begin
          step_q <= step_q + 1'b1;
        end
        if (win_err_large) begin
          locked_q <= 1'b0;
          if (step_q > StepW'(RelockStep)) begin
            step_q <= StepW'(RelockStep);
          end
        end else if ((step_q >= StepW'(LockStep - 1)) && win_err_small) begin
          locked_q <= 1'b1;
        end
      end else if (catch_q) begin
        adj_q <= catch_adj;
      end

      if (timeout) begin
        need_hard_q <= 1'b1;
        locked_q    <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_NEVER(AdjustOverlap, s1_q && (hard || half_done_q || catch_q), clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(LockedKnown, locked_q, clk_i, rst_n_i)
  `SL_ASSERT(StampKnown, locked_q |-> !$isunknown(acc_q), clk_i, rst_n_i)
  `SL_COVER(CatchUpCover, catch_q, clk_i, rst_n_i)
  `SL_COVER(SlipCover, hard && !need_hard_q, clk_i, rst_n_i)
  `SL_COVER(DropCover, arrive_i && busy, clk_i, rst_n_i)

endmodule
