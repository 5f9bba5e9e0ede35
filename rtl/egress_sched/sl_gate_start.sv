// =============================================================================
// sl_gate_start.sv: first cycle start at or after a time
// =============================================================================

`include "sl_assert.svh"

module sl_gate_start
  import sl_pkg::*;
  import sl_gate_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_n_i,
    input  logic               start_i,
    input  logic               abort_i,
    input  logic [TimeNsW-1:0] now_i,
    input  logic [TimeNsW-1:0] base_i,
    input  logic [ CycleW-1:0] cycle_i,
    output logic               done_o,
    output logic [TimeNsW-1:0] time_o
);

  localparam int unsigned HalfW = TimeNsW / 2;
  localparam int unsigned StepW = $clog2(TimeNsW + 1);

  // States are kept one-hot, so that every step's operand select comes
  // straight from a flop instead of a decoder ahead of the adders
  typedef enum int unsigned {
    StIdle,
    StLeadLo,
    StLeadHi,
    StDiffLo,
    StDiffHi,
    StSign,
    StDivide,
    StFill,
    StSumLo,
    StSumHi,
    StDone,
    NumStates
  } state_e;

  function automatic logic [NumStates-1:0] onehot(state_e state);
    return NumStates'(1) << state;
  endfunction

  localparam logic [NumStates-1:0] IdleOneHot = onehot(StIdle);

  logic [NumStates-1:0] state_q;
  logic [NumStates-1:0] state_d;
  logic [  TimeNsW-1:0] time_q;
  logic [  TimeNsW-1:0] time_d;
  logic [  TimeNsW-1:0] diff_q;
  logic [  TimeNsW-1:0] diff_d;
  logic [   CycleW-1:0] rem_q;
  logic [   CycleW-1:0] rem_d;
  logic [    StepW-1:0] step_q;
  logic [    StepW-1:0] step_d;
  logic                 carry_q;
  logic                 carry_d;

  // Trial subtraction
  // Each division step subtracts the cycle time in two halves. The low half of
  // the next step is formed alongside the high half of this one, once for each
  // outcome, so that no carry chain spans the whole remainder. Both low halves
  // are registered and the outcome picks one in the next cycle. Selecting
  // them ahead of the register lets synthesis share one adder behind an
  // operand select, which chains the two halves again.
  localparam int unsigned TrialLowW = HalfW / 2;
  localparam int unsigned TrialHighW = HalfW - TrialLowW;

  logic [  TrialLowW:0] low_fits_q;
  logic [  TrialLowW:0] low_fits_d;
  logic [  TrialLowW:0] low_keeps_q;
  logic [  TrialLowW:0] low_keeps_d;
  logic                 fitted_q;
  logic                 fitted_d;

  // ===========================================================================
  // Adders
  // ===========================================================================

  // Each step has its own adder, so that no operand passes a wide select
  // ahead of the carry chain. A subtraction adds the inverted operand and a
  // carry of one.
  logic [      HalfW:0] low_sum;
  logic [    HalfW-1:0] high_sum;
  logic [      HalfW:0] diff_low;
  logic [      HalfW:0] diff_high;
  logic [TrialLowW-1:0] trial_low;
  logic                 trial_carry;
  logic [ TrialHighW:0] trial_high;
  logic [  TrialLowW:0] low_if_fits;
  logic [  TrialLowW:0] low_if_keeps;
  logic [TrialLowW-1:0] next_if_fits;
  logic [TrialLowW-1:0] next_if_keeps;
  logic                 fits;
  logic [    HalfW-1:0] fill;
  logic [    HalfW-1:0] partial;

  // The remainder stays below the cycle time, at most 2^31, so shifting in the
  // next dividend bit still fits 32 bits
  assign partial = {rem_q[HalfW-2:0], diff_q[TimeNsW-1]};

  // Low half plus the lead or the fill, both held in rem_q, and high half
  // plus the carry
  assign low_sum = {1'b0, time_q[HalfW-1:0]} + {1'b0, rem_q};
  assign high_sum = time_q[TimeNsW-1:HalfW] + HalfW'(carry_q);

  // Target minus base
  assign diff_low = {1'b0, time_q[HalfW-1:0]} + {1'b0, ~base_i[HalfW-1:0]} + (HalfW + 1)'(1);
  assign diff_high = {1'b0, time_q[TimeNsW-1:HalfW]} + {1'b0, ~base_i[TimeNsW-1:HalfW]}
                     + (HalfW + 1)'(carry_q);

  // High half of this division step, with the low half taken by the outcome of
  // the last step
  assign trial_low = fitted_q ? low_fits_q[TrialLowW-1:0] : low_keeps_q[TrialLowW-1:0];
  assign trial_carry = fitted_q ? low_fits_q[TrialLowW] : low_keeps_q[TrialLowW];
  assign trial_high = {1'b0, partial[HalfW-1:TrialLowW]} + {1'b0, ~cycle_i[HalfW-1:TrialLowW]}
                      + (TrialHighW + 1)'(trial_carry);
  assign fits = trial_high[TrialHighW];

  // Low half of the next step, for a remainder that took the difference and
  // for one that kept the partial
  assign next_if_fits = {trial_low[TrialLowW-2:0], diff_q[TimeNsW-2]};
  assign next_if_keeps = {partial[TrialLowW-2:0], diff_q[TimeNsW-2]};
  assign low_if_fits = {1'b0, next_if_fits} + {1'b0, ~cycle_i[TrialLowW-1:0]} + (TrialLowW + 1)'(1);
  assign low_if_keeps = {1'b0, next_if_keeps} + {1'b0, ~cycle_i[TrialLowW-1:0]}
                        + (TrialLowW + 1)'(1);

  // Distance to the next cycle start
  assign fill = cycle_i - rem_q;

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // The next state is written as one-hot terms, not as a unique case on the
  // state bits. Several bits may be set before the asynchronous reset, and a
  // unique case would then fail in simulation.
  logic leaving_idle;
  logic base_ahead;
  logic last_bit;
  logic on_cycle;

  assign leaving_idle = state_q[StIdle] && start_i;
  assign base_ahead = state_q[StSign] && !carry_q;
  assign last_bit = step_q == StepW'(1);
  assign on_cycle = rem_q == '0;

  // State
  always_comb begin
    state_d = '0;
    state_d[StIdle] = (state_q[StIdle] && !start_i) || state_q[StDone] || (state_q == '0);
    state_d[StLeadLo] = leaving_idle;
    state_d[StLeadHi] = state_q[StLeadLo];
    state_d[StDiffLo] = state_q[StLeadHi];
    state_d[StDiffHi] = state_q[StDiffLo];
    state_d[StSign] = state_q[StDiffHi];
    state_d[StDivide] = (state_q[StSign] && carry_q) || (state_q[StDivide] && !last_bit);
    state_d[StFill] = state_q[StDivide] && last_bit;
    state_d[StSumLo] = state_q[StFill] && !on_cycle;
    state_d[StSumHi] = state_q[StSumLo];
    state_d[StDone] = base_ahead || (state_q[StFill] && on_cycle) || state_q[StSumHi];

    if (abort_i) begin
      state_d = IdleOneHot;
    end
  end

  // Target time: request time plus the lead, then up to the next cycle start.
  // A base still ahead is itself the answer, and the borrow is taken from a
  // flop, so that it does not select the result behind the adder.
  always_comb begin
    time_d = time_q;
    if (leaving_idle) begin
      time_d = now_i;
    end
    if (state_q[StLeadLo] || state_q[StSumLo]) begin
      time_d[HalfW-1:0] = low_sum[HalfW-1:0];
    end
    if (state_q[StLeadHi] || state_q[StSumHi]) begin
      time_d[TimeNsW-1:HalfW] = high_sum;
    end
    if (base_ahead) begin
      time_d = base_i;
    end
  end

  // Time since the base, then shifted out one dividend bit per cycle
  always_comb begin
    diff_d = diff_q;
    if (state_q[StDiffLo]) begin
      diff_d[HalfW-1:0] = diff_low[HalfW-1:0];
    end
    if (state_q[StDiffHi]) begin
      diff_d[TimeNsW-1:HalfW] = diff_high[HalfW-1:0];
    end
    if (state_q[StDivide]) begin
      diff_d = {diff_q[TimeNsW-2:0], 1'b0};
    end
  end

  // Dividend bits left
  always_comb begin
    step_d = step_q;
    if (state_q[StDiffHi]) begin
      step_d = StepW'(TimeNsW);
    end
    if (state_q[StDivide]) begin
      step_d = step_q - StepW'(1);
    end
  end

  // Carry between the halves
  always_comb begin
    carry_d = carry_q;
    if (state_q[StLeadLo] || state_q[StSumLo]) begin
      carry_d = low_sum[HalfW];
    end
    if (state_q[StDiffLo]) begin
      carry_d = diff_low[HalfW];
    end
    if (state_q[StDiffHi]) begin
      carry_d = diff_high[HalfW];
    end
  end

  // Remainder
  always_comb begin
    rem_d = rem_q;
    if (state_q[StIdle] && start_i) begin
      rem_d = ChangeLeadNs[CycleW-1:0];
    end
    if (state_q[StDiffHi]) begin
      rem_d = '0;
    end
    if (state_q[StDivide]) begin
      rem_d = fits ? {trial_high[TrialHighW-1:0], trial_low} : partial;
    end
    if (state_q[StFill]) begin
      rem_d = fill;
    end
  end

  // Low halves of the next trial. Outside the division the outcome and the
  // carry are cleared, so the first step keeps its partial without a low half
  // formed. That partial is one dividend bit, below any cycle time, so keeping
  // it is correct.
  always_comb begin
    low_fits_d  = low_if_fits;
    low_keeps_d = low_if_keeps;
    fitted_d    = state_q[StDivide] && fits;
    if (!state_q[StDivide]) begin
      low_keeps_d[TrialLowW] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      low_fits_q  <= '0;
      low_keeps_q <= '0;
      fitted_q    <= 1'b0;
    end else begin
      low_fits_q  <= low_fits_d;
      low_keeps_q <= low_keeps_d;
      fitted_q    <= fitted_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q <= IdleOneHot;
      time_q  <= '0;
      diff_q  <= '0;
      rem_q   <= '0;
      step_q  <= '0;
      carry_q <= 1'b0;
    end else begin
      state_q <= state_d;
      time_q  <= time_d;
      diff_q  <= diff_d;
      rem_q   <= rem_d;
      step_q  <= step_d;
      carry_q <= carry_d;
    end
  end

  assign done_o = state_q[StDone];
  assign time_o = time_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The base and cycle are read from the difference on
  logic reading;

  assign reading = |(state_q & (onehot(
      StDiffLo
  ) | onehot(
      StDiffHi
  ) | onehot(
      StSign
  ) | onehot(
      StDivide
  ) | onehot(
      StFill
  ) | onehot(
      StSumLo
  ) | onehot(
      StSumHi
  )));

  `SL_ASSERT(a_start_idle, start_i |-> state_q[StIdle], clk_i, rst_n_i)
  `SL_ASSERT(a_state_onehot, $onehot(state_q), clk_i, rst_n_i)
  `SL_ASSERT(a_cycle_range, reading |-> (cycle_i >= MinCycleNs) && (cycle_i <= MaxCycleNs), clk_i,
             rst_n_i)
  `SL_ASSERT(a_inputs_stable, reading && !state_q[StDiffLo] |-> $stable({base_i, cycle_i}), clk_i,
             rst_n_i)
  `SL_ASSERT(a_rem_below_cycle, state_q[StFill] |-> rem_q < cycle_i, clk_i, rst_n_i)

  // The split trial agrees with one subtraction of the whole width
  `SL_ASSERT(a_trial_fits, state_q[StDivide] |-> fits == (partial >= cycle_i), clk_i, rst_n_i)
  `SL_ASSERT(
      a_trial_diff,
      state_q[StDivide] && fits |-> {trial_high[TrialHighW-1:0], trial_low} == partial - cycle_i,
      clk_i, rst_n_i)
  `SL_ASSERT(a_step_below_cycle, state_q[StDivide] |-> rem_d < cycle_i, clk_i, rst_n_i)
`endif

endmodule
