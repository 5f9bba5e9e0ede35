// =============================================================================
// sl_rx_frag.sv: fragment receiver rules and frame errors
// =============================================================================

`include "sl_assert.svh"

module sl_rx_frag
  import sl_pkg::*;
  import sl_rx_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_n_i,
    input  logic         [LenW-1:0] max_frame_len_i,
    input  logic                    link_up_i,
    input  logic                    word_valid_i,
    input  logic                    first_i,
    input  logic                    last_i,
    // Only the kind and the counts are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  sl_rx_start_t            start_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sl_rx_check_t            check_i,
    output sl_rx_plan_e             plan_o,
    output logic                    close_o,
    output logic                    more_o,
    output sl_rx_err_e              err_o
);

  typedef enum logic [1:0] {
    AsmResync,
    AsmIdle,
    AsmOpen,
    AsmDiscard
  } asm_state_e;

  localparam logic [LenW-1:0] MinFrame = LenW'(MinFrameBytes);
  localparam logic [LenW-1:0] MinFrag = LenW'(MinFragBytes);
  localparam logic [LenW-1:0] McrcLen = LenW'(FcsBytes);

  // ===========================================================================
  // State
  // ===========================================================================

  // The frame count is that of the open frame in AsmOpen and of the frame
  // being discarded in AsmDiscard. open_len counts the frame bytes of the
  // open frame without its mCRCs.
  asm_state_e             state_q;
  asm_state_e             state_d;
  logic        [     1:0] frame_count_q;
  logic        [     1:0] frame_count_d;
  logic        [     1:0] expect_q;
  logic        [     1:0] expect_d;
  logic        [LenW-1:0] open_len_q;
  logic        [LenW-1:0] open_len_d;
  sl_rx_plan_e            plan_q;

  // ===========================================================================
  // Plan at the first word
  // ===========================================================================

  sl_rx_plan_e            plan_new;
  logic                   close_new;
  logic                   same_frame;
  logic                   count_expected;

  assign same_frame = (start_i.frame_count == frame_count_q);
  assign count_expected = start_i.fragment_count_ok && (start_i.fragment_count == expect_q);

  always_comb begin
    plan_new  = PlanExpress;
    close_new = 1'b0;
    unique case (start_i.kind)
      FramePreStart: begin
        plan_new  = PlanStart;
        close_new = (state_q == AsmOpen);
      end
      FramePreCont: begin
        unique case (state_q)
          AsmOpen: begin
            close_new = !(same_frame && count_expected);
            if (!same_frame) begin
              plan_new = PlanOrphan;
            end else if (count_expected) begin
              plan_new = PlanAppend;
            end else begin
              plan_new = PlanDrop;
            end
          end
          AsmIdle: plan_new = PlanOrphan;
          AsmDiscard: plan_new = same_frame ? PlanDrop : PlanOrphan;
          default: plan_new = PlanDrop;
        endcase
      end
      default: plan_new = PlanExpress;
    endcase
  end

  assign plan_o  = first_i ? plan_new : plan_q;
  assign close_o = word_valid_i && first_i && close_new;

  // ===========================================================================
  // Outcome at the last word
  // ===========================================================================

  // Lengths are wire bytes from the DA, and the running total saturates like
  // the length of a single frame. A fragment below the 64-byte minimum is a
  // fragment error, except a start fragment that ends with the FCS, which is
  // a whole frame under the runt rule. A frame already past the length limit
  // at an mCRC is counted there, so a reassembly never grows without bound.
  // The trailer alone decides the next state.
  logic [LenW-1:0] base_len;
  logic [  LenW:0] total_sum;
  logic [LenW-1:0] total_len;
  logic            short_frag;
  logic            frame_oversize;

  assign base_len = (plan_o == PlanAppend) ? open_len_q : '0;
  assign total_sum = {1'b0, base_len} + {1'b0, check_i.wire_len};
  assign total_len = total_sum[LenW] ? LenMax : total_sum[LenW-1:0];
  assign frame_oversize = (total_len > max_frame_len_i);
  assign short_frag = (check_i.wire_len < MinFrag);

  always_comb begin
    more_o = 1'b0;
    err_o  = RxErrNone;
    unique case (plan_o)
      PlanStart, PlanAppend: begin
        if (check_i.xgmii_err) begin
          err_o = RxErrXgmii;
        end else if (check_i.fcs_ok) begin
          if (total_len < MinFrame) begin
            err_o = RxErrRunt;
          end else if (frame_oversize) begin
            err_o = RxErrOversize;
          end else if (short_frag && (plan_o == PlanAppend)) begin
            err_o = RxErrFragment;
          end
        end else if (!check_i.mcrc_ok) begin
          err_o = RxErrCrc;
        end else if (frame_oversize) begin
          err_o = RxErrOversize;
        end else if (short_frag) begin
          err_o = RxErrFragment;
        end else begin
          more_o = 1'b1;
        end
      end
      PlanOrphan, PlanDrop: err_o = RxErrFragment;
      default: begin
        if (check_i.xgmii_err) begin
          err_o = RxErrXgmii;
        end else if (!check_i.fcs_ok) begin
          err_o = RxErrCrc;
        end else if (check_i.wire_len < MinFrame) begin
          err_o = RxErrRunt;
        end else if (check_i.wire_len > max_frame_len_i) begin
          err_o = RxErrOversize;
        end
      end
    endcase
  end

  // ===========================================================================
  // Next state
  // ===========================================================================

  // Express frames leave the state alone. Every fragment that is not
  // delivered and does not leave the frame open discards its frame count.
  logic frag_end;
  logic frame_done;

  assign frag_end   = word_valid_i && last_i && (plan_o != PlanExpress);
  assign frame_done = !check_i.xgmii_err && check_i.fcs_ok;

  always_comb begin
    state_d       = state_q;
    frame_count_d = frame_count_q;
    expect_d      = expect_q;
    open_len_d    = open_len_q;
    if (frag_end) begin
      frame_count_d = start_i.frame_count;
      if ((plan_o == PlanStart || plan_o == PlanAppend) && more_o) begin
        state_d    = AsmOpen;
        expect_d   = (plan_o == PlanStart) ? 2'd1 : start_i.fragment_count + 2'd1;
        open_len_d = total_len - McrcLen;
      end else if ((plan_o == PlanStart || plan_o == PlanAppend) && frame_done) begin
        state_d = AsmIdle;
      end else begin
        state_d = AsmDiscard;
      end
    end
    if (!link_up_i) begin
      state_d = AsmResync;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q       <= AsmResync;
      frame_count_q <= '0;
      expect_q      <= '0;
      open_len_q    <= '0;
      plan_q        <= PlanExpress;
    end else begin
      state_q       <= state_d;
      frame_count_q <= frame_count_d;
      expect_q      <= expect_d;
      open_len_q    <= open_len_d;
      if (word_valid_i && first_i) begin
        plan_q <= plan_new;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(CloseOnlyOpen, close_o |-> (state_q == AsmOpen), clk_i, rst_n_i)
  `SL_ASSERT(AppendOnlyOpen,
             word_valid_i && first_i && (plan_new == PlanAppend) |-> (state_q == AsmOpen), clk_i,
             rst_n_i)
  `SL_ASSERT(MoreOnlyFragment,
             word_valid_i && last_i && more_o |-> (plan_o == PlanStart || plan_o == PlanAppend),
             clk_i, rst_n_i)
  `SL_ASSERT(OpenLenCoversFragment, state_q == AsmOpen |-> (open_len_q >= MinFrag - McrcLen),
             clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(StateKnown, state_q, clk_i, rst_n_i)

endmodule
