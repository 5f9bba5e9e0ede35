// =============================================================================
// sl_wd_arm.sv: first window of a stream after a commit or a step
// =============================================================================

`include "sl_assert.svh"

module sl_wd_arm
  import sl_pkg::*;
  import sl_wd_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_n_i,
    input  logic         [   TimeNsW-1:0] now_i,
    // Streams waiting to be armed, and those armed after a step
    input  logic         [NumStreams-1:0] pend_i,
    input  logic         [NumStreams-1:0] step_i,
    output logic                          ack_valid_o,
    output logic         [   StreamW-1:0] ack_stream_o,
    input  logic                          clear_valid_i,
    input  logic         [   StreamW-1:0] clear_stream_i,
    input  logic                          clear_all_i,
    // Committed schedules and settings
    input  logic                          sched_we_i,
    input  logic         [   StreamW-1:0] sched_waddr_i,
    input  sl_wd_sched_t                  sched_wdata_i,
    input  logic         [NumStreams-1:0] critical_i,
    input  logic         [   ThreshW-1:0] thresh_i      [NumStreams],
    input  logic         [    WdWinW-1:0] tag_i         [NumStreams],
    // Window write, link and the armed stream
    output logic                          win_req_o,
    output logic         [   StreamW-1:0] win_req_addr_o,
    output sl_wd_win_t                    win_req_data_o,
    input  logic                          win_gnt_i,
    output logic                          link_valid_o,
    output logic         [   StreamW-1:0] link_stream_o,
    output logic         [   TimeNsW-1:0] link_close_o,
    input  logic                          link_ready_i,
    output logic                          armed_valid_o,
    output logic         [   StreamW-1:0] armed_stream_o,
    output logic                          armed_quiet_o
);

  typedef enum logic [3:0] {
    ArmIdle,
    ArmFetch,
    ArmRead,
    ArmEndSum,
    ArmEnd,
    ArmAgeSum,
    ArmAge,
    ArmDivide,
    ArmGap,
    ArmCloseSum,
    ArmClose,
    ArmOpenSum,
    ArmOpen,
    ArmQuiet,
    ArmWrite,
    ArmLink
  } state_e;

  localparam int unsigned StepW = $clog2(TimeNsW);
  localparam int unsigned RemW = 33;
  localparam int unsigned SignCopies = 3;
  localparam int unsigned SignSpan = RemW / SignCopies;

  // ===========================================================================
  // Committed schedules
  // ===========================================================================

  logic         [  StreamW:0] pick;
  logic                       sched_re;
  sl_wd_sched_t               sched_rdata;

  logic         [StreamW-1:0] stream_q;
  logic         [       31:0] late_q;
  logic         [       32:0] width_late_q;

  assign pick = first_stream(pend_i);

  sl_ram_1r1w #(
      .Width($bits(sl_wd_sched_t)),
      .Depth(NumStreams)
  ) u_sched (
      .clk_i  (clk_i),
      .we_i   (sched_we_i),
      .waddr_i(sched_waddr_i),
      .wdata_i(sched_wdata_i),
      .re_i   (sched_re),
      .raddr_i(stream_q),
      .rdata_o(sched_rdata)
  );

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // The first window is the one whose close lies after the time taken at the
  // start: close = S + W when that is still ahead, else
  // now - ((now - S - W) mod P) + P. The remainder comes from a
  // non-restoring division over the 64 bits of the age, one bit a cycle. The
  // partial remainder lies in [-P, P) and its sign picks whether the period
  // is added or subtracted in the next cycle, so no sum waits on the sign of
  // its own carry chain. A negative final remainder is P short of the true
  // one. The sign has a register copy for every 11 bits of the sum.
  state_e                        state_q;
  logic                          step_arm_q;
  logic         [   TimeNsW-1:0] step_time_q;
  logic         [   TimeNsW-1:0] now_q;
  sl_wd_sched_t                  sched_q;
  logic         [   TimeNsW-1:0] end_q;
  logic         [   TimeNsW-1:0] age_q;
  logic         [          32:0] rem_q;
  logic         [     StepW-1:0] bit_q;
  logic         [   TimeNsW-1:0] close_q;
  logic         [   TimeNsW-1:0] open_q;
  logic                          abort;
  logic         [          32:0] rem_shift;
  logic         [      RemW-1:0] period_ext;
  logic         [      RemW-1:0] rem_operand;
  logic         [          31:0] gap_base;
  logic         [          31:0] gap_sum;
  logic         [          32:0] rem_step;
  logic         [SignCopies-1:0] rem_neg_q;

  assign sched_re = (state_q == ArmFetch);
  assign abort = clear_all_i || (clear_valid_i && clear_stream_i == stream_q);
  assign rem_shift = {rem_q[31:0], age_q[TimeNsW-1]};
  assign period_ext = RemW'(sched_q.period);
  assign gap_base = rem_q[32] ? 32'd0 : sched_q.period;
  assign gap_sum = 32'(fast_sum(TimeNsW'(gap_base), TimeNsW'(~rem_q[31:0]), 1'b1));

  always_comb begin
    for (int unsigned b = 0; b < RemW; b++) begin
      rem_operand[b] = period_ext[b] ^ !rem_neg_q[b/SignSpan];
    end
  end

  assign rem_step = RemW'(fast_sum(TimeNsW'(rem_shift), TimeNsW'(rem_operand), !rem_neg_q[0]));

  // Sums are registered in every cycle from operands that were settled a
  // cycle before, and each state takes the sum it needs. Each adder then has
  // its own register, so synthesis cannot share one carry chain behind an
  // operand select on the state.
  logic [32:0] end_lo_q;
  logic [32:0] age_lo_q;
  logic [31:0] age_hi_q;
  logic [31:0] gap_q;
  logic [32:0] close_lo_q;
  logic [32:0] open_lo_q;
  logic        quiet_q;

  always_ff @(posedge clk_i) begin
    end_lo_q     <= {1'b0, sched_q.start[31:0]} + {1'b0, sched_q.width};
    late_q       <= (sched_q.period - sched_q.width) >> 1;
    width_late_q <= {1'b0, sched_q.width} + {1'b0, late_q};
    age_lo_q     <= {1'b0, now_q[31:0]} + {1'b0, ~end_q[31:0]} + 33'd1;
    age_hi_q     <= now_q[63:32] + ~end_q[63:32];
    gap_q        <= gap_sum;
    close_lo_q   <= {1'b0, now_q[31:0]} + {1'b0, gap_q};
    open_lo_q    <= {1'b0, close_q[31:0]} + {1'b0, ~sched_q.width} + 33'd1;
    quiet_q      <= step_arm_q && time_below(open_q, step_time_q);
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q <= ArmIdle;
    end else if (abort && state_q != ArmIdle) begin
      state_q <= ArmIdle;
    end else begin
      unique case (state_q)
        ArmIdle:     if (pick[StreamW] && !clear_all_i) state_q <= ArmFetch;
        ArmFetch:    state_q <= ArmRead;
        ArmRead:     state_q <= ArmEndSum;
        ArmEndSum:   state_q <= ArmEnd;
        ArmEnd:      state_q <= ArmAgeSum;
        ArmAgeSum:   state_q <= ArmAge;
        ArmAge:      state_q <= ArmDivide;
        ArmDivide: begin
          // A close still ahead of the start time needs no remainder. The age
          // shifts out at the top, so its sign shows in the first cycle only.
          if (bit_q == StepW'(TimeNsW - 1) && age_q[TimeNsW-1]) begin
            state_q <= ArmOpenSum;
          end else if (bit_q == '0) begin
            state_q <= ArmGap;
          end
        end
        ArmGap:      state_q <= ArmCloseSum;
        ArmCloseSum: state_q <= ArmClose;
        ArmClose:    state_q <= ArmOpenSum;
        ArmOpenSum:  state_q <= ArmOpen;
        ArmOpen:     state_q <= ArmQuiet;
        ArmQuiet:    state_q <= ArmWrite;
        ArmWrite:    if (win_gnt_i) state_q <= ArmLink;
        ArmLink:     if (link_ready_i) state_q <= ArmIdle;
        default:     state_q <= ArmIdle;
      endcase
    end
  end

  // A step re-arms from the time at the step. A window that opened before it
  // is quiet, while one that opened later is judged as any other, also when
  // its stream is armed after the open.
  always_ff @(posedge clk_i) begin
    if (clear_all_i) begin
      step_time_q <= now_i;
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      ArmIdle: begin
        stream_q   <= pick[StreamW-1:0];
        step_arm_q <= step_i[pick[StreamW-1:0]];
        now_q      <= now_i;
      end
      ArmRead: begin
        sched_q <= sched_rdata;
      end
      ArmEnd: begin
        end_q <= {sched_q.start[63:32] + 32'(end_lo_q[32]), end_lo_q[31:0]};
      end
      ArmAge: begin
        age_q     <= {age_hi_q + 32'(age_lo_q[32]), age_lo_q[31:0]};
        rem_q     <= '0;
        rem_neg_q <= '0;
        bit_q     <= StepW'(TimeNsW - 1);
        close_q   <= end_q;
      end
      ArmDivide: begin
        rem_q     <= rem_step;
        rem_neg_q <= {SignCopies{rem_step[RemW-1]}};
        bit_q     <= bit_q - StepW'(1);
        age_q     <= age_q << 1;
      end
      ArmClose: begin
        close_q <= {now_q[63:32] + 32'(close_lo_q[32]), close_lo_q[31:0]};
      end
      ArmOpen: begin
        open_q <= {close_q[63:32] - 32'(!open_lo_q[32]), open_lo_q[31:0]};
      end
      default: begin
      end
    endcase
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    win_req_o                   = (state_q == ArmWrite) && !abort;
    win_req_addr_o              = stream_q;
    win_req_data_o.open         = open_q;
    win_req_data_o.width        = sched_q.width;
    win_req_data_o.period       = sched_q.period;
    win_req_data_o.width_late   = width_late_q;
    win_req_data_o.tag          = tag_i[stream_q];
    win_req_data_o.quiet        = quiet_q;
    win_req_data_o.quiet_before = 1'b0;
    win_req_data_o.critical     = critical_i[stream_q];
    win_req_data_o.thresh       = thresh_i[stream_q];
  end

  assign link_valid_o   = (state_q == ArmLink) && !abort;
  assign link_stream_o  = stream_q;
  assign link_close_o   = close_q;
  assign armed_valid_o  = link_valid_o && link_ready_i;
  assign armed_stream_o = stream_q;
  assign armed_quiet_o  = quiet_q;
  assign ack_valid_o    = armed_valid_o;
  assign ack_stream_o   = stream_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(a_period_valid, !(state_q == ArmDivide) || sched_q.period >= PeriodMin, clk_i, rst_n_i)
  `SL_ASSERT(a_rem_sign_copies, state_q == ArmDivide |-> rem_neg_q == {SignCopies{rem_q[RemW-1]}},
             clk_i, rst_n_i)
  `SL_ASSERT(a_rem_below_period, !(state_q == ArmGap) || $signed(rem_q) < $signed
             ({1'b0, sched_q.period}), clk_i, rst_n_i)
  `SL_ASSERT(a_rem_above_period, !(state_q == ArmGap) || $signed(rem_q) >= -$signed
             ({1'b0, sched_q.period}), clk_i, rst_n_i)

endmodule
