// =============================================================================
// sl_time_rate.sv: rate measurement of ptp time
// =============================================================================

`include "sl_assert.svh"

module sl_time_rate
  import sl_pkg::*;
  import sl_time_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_n_i,
    input  logic [ IncW-1:0] time_lo_i,
    input  logic             time_valid_i,
    input  logic [RateW-1:0] rate_i,
    output logic             update_o,
    output logic [RateW-1:0] rate_o
);

  localparam int unsigned FastSumW = IncMaxW + FastWinW;
  localparam int unsigned FineSumW = IncMaxW + FineWinW;

  // ===========================================================================
  // Increments
  // ===========================================================================

  logic [IncW-1:0] prev_q;
  logic            prev_valid_q;
  logic [IncW-1:0] inc;
  logic [IncW-1:0] inc_q;
  logic            inc_valid_q;
  logic [IncW-1:0] inc_d_q;
  logic            inc_d_valid_q;
  logic [IncW-1:0] jump_q;
  logic            jump_valid_q;

  assign inc = time_lo_i - prev_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      prev_q        <= '0;
      prev_valid_q  <= 1'b0;
      inc_q         <= '0;
      inc_valid_q   <= 1'b0;
      inc_d_q       <= '0;
      inc_d_valid_q <= 1'b0;
      jump_q        <= '0;
      jump_valid_q  <= 1'b0;
    end else begin
      prev_q        <= time_lo_i;
      prev_valid_q  <= time_valid_i;
      inc_q         <= inc;
      inc_valid_q   <= time_valid_i && prev_valid_q && (inc[IncW-1:IncMaxW] == '0);
      inc_d_q       <= inc_q;
      inc_d_valid_q <= inc_valid_q;
      jump_q        <= inc_q - inc_d_q;
      jump_valid_q  <= inc_valid_q && inc_d_valid_q;
    end
  end

  // An increment that differs from the one before by more than the jump limit
  // marks a step, and the windows that hold it are dropped
  logic regular;

  assign regular = jump_valid_q && ((jump_q + IncJumpLimit) <= (IncJumpLimit << 1));

  // ===========================================================================
  // Windows
  // ===========================================================================

  logic [FastWinW-1:0] fast_cnt_q;
  logic [FastSumW-1:0] fast_sum_q;
  logic [FastSumW-1:0] fast_sum;
  logic                fast_done;
  logic [FineWinW-1:0] fine_cnt_q;
  logic [FineSumW-1:0] fine_sum_q;
  logic [FineSumW-1:0] fine_sum;
  logic                fine_done;

  logic                fast_done_q;
  logic [FastSumW-1:0] fast_mean_q;
  logic [FastSumW-1:0] rate_above_q;
  logic [FastSumW-1:0] rate_below_q;
  logic                fast_take;

  assign fast_sum  = fast_sum_q + FastSumW'(inc_d_q[IncMaxW-1:0]);
  assign fine_sum  = fine_sum_q + FineSumW'(inc_d_q[IncMaxW-1:0]);
  assign fast_done = regular && (fast_cnt_q == '1);
  assign fine_done = regular && (fine_cnt_q == '1);

  // Bounds of the rate in use in units of the fast sum, 2^-(16+FastWinW) ns
  // per core cycle, registered because the rate changes rarely
  logic [FastSumW-1:0] rate_fast_units;

  assign rate_fast_units = FastSumW'(rate_i >> (TimeFineW - 16 - FastWinW));

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rate_above_q <= '0;
      rate_below_q <= '0;
    end else begin
      rate_above_q <= rate_fast_units + FastSumW'(FastLimit);
      rate_below_q <= (rate_fast_units > FastSumW'(FastLimit)) ?
          rate_fast_units - FastSumW'(FastLimit) : '0;
    end
  end

  assign fast_take = fast_done_q && ((fast_mean_q > rate_above_q) || (fast_mean_q < rate_below_q));

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      fast_cnt_q  <= '0;
      fast_sum_q  <= '0;
      fast_done_q <= 1'b0;
      fast_mean_q <= '0;
    end else begin
      fast_done_q <= fast_done;
      if (fast_done) begin
        fast_mean_q <= fast_sum;
      end
      if (!regular) begin
        fast_cnt_q <= '0;
        fast_sum_q <= '0;
      end else begin
        fast_cnt_q <= fast_cnt_q + 1'b1;
        fast_sum_q <= fast_done ? '0 : fast_sum;
      end
    end
  end

  // A fast update restarts the fine window, so that no fine mean mixes two
  // rates that differ by more than the fast limit
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      fine_cnt_q <= '0;
      fine_sum_q <= '0;
    end else if (!regular || fine_done || fast_take) begin
      fine_cnt_q <= '0;
      fine_sum_q <= '0;
    end else begin
      fine_cnt_q <= fine_cnt_q + 1'b1;
      fine_sum_q <= fine_sum;
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      update_o <= 1'b0;
      rate_o   <= '0;
    end else begin
      update_o <= fast_take || fine_done;
      if (fast_take) begin
        rate_o <= RateW'(fast_mean_q) << (TimeFineW - 16 - FastWinW);
      end else if (fine_done) begin
        rate_o <= RateW'(fine_sum) << (TimeFineW - 16 - FineWinW);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_KNOWN(UpdateKnown, update_o, clk_i, rst_n_i)
  `SL_ASSERT(UpdateRateKnown, update_o |-> !$isunknown(rate_o), clk_i, rst_n_i)

endmodule
