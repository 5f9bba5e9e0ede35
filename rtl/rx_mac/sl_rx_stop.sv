// =============================================================================
// sl_rx_stop.sv: emergency-stop recognition and stop words
// =============================================================================

`include "sl_assert.svh"

module sl_rx_stop
  import sl_pkg::*;
  import sl_rx_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_n_i,
    // Only the stop address, its enable and the length limit are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  sl_port_cfg_t   cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           link_up_i,
    input  logic           word_valid_i,
    // The word error arrives in the check, and of the start only the frame
    // kind is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  sl_rx_word_t    word_i,
    input  sl_rx_start_t   start_i,
    input  sl_rx_check_t   check_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           match_o,
    output logic           estop_valid_o,
    output sl_estop_word_t estop_o,
    input  logic           estop_ready_i
);

  localparam int unsigned DaBytes = 6;
  localparam logic [WordByteW-1:0] Fcs = WordByteW'(FcsBytes);
  localparam logic [LenW-1:0] MinFrame = LenW'(MinFrameBytes);

  typedef enum logic [1:0] {
    EstIdle,
    EstFrame,
    EstCut,
    EstSkip
  } est_state_e;

  // ===========================================================================
  // Recognition
  // ===========================================================================

  // A stop is an express frame whose first word carries the stop address. The
  // match is taken straight from the decoded word, ahead of the header stage,
  // and handed to that stage a cycle later so both see the same decision.
  logic [47:0] first_da;
  logic        hit;
  logic        in_frame_q;
  logic        stop_word;
  logic        bad_now;

  always_comb begin
    for (int b = 0; b < DaBytes; b++) begin
      first_da[8*(DaBytes-1-b)+:8] = word_i.data[8*b+:8];
    end
  end

  assign hit = word_valid_i && word_i.first && link_up_i && cfg_i.estop_enable &&
      (start_i.kind == FrameExpress) && (word_i.nbytes >= WordByteW'(DaBytes)) &&
      (first_da == cfg_i.estop_da);
  assign stop_word = hit || (word_valid_i && !word_i.first && in_frame_q);

  // The express frame rules on the check of the word now entering the CRC
  // stage, so the end status leaves with the last word and not a cycle later
  assign bad_now = check_i.xgmii_err || !check_i.fcs_ok || (check_i.wire_len < MinFrame) ||
      (check_i.wire_len > cfg_i.max_frame_len);

  // ===========================================================================
  // FCS removal
  // ===========================================================================

  // One word is held until the next shows whether the FCS reaches back into
  // it. A held word marked end is the trimmed last word and leaves next cycle.
  logic                            held_valid_q;
  logic                            held_end_q;
  logic                            held_bad_q;
  logic                            held_first_q;
  logic           [ WordByteW-1:0] held_bytes_q;
  logic           [XgmiiDataW-1:0] held_data_q;

  logic                            held_valid_d;
  logic                            held_end_d;
  logic                            held_bad_d;
  logic                            held_first_d;
  logic           [ WordByteW-1:0] held_bytes_d;
  logic           [XgmiiDataW-1:0] held_data_d;
  logic                            in_frame_d;

  logic                            emit;
  sl_estop_word_t                  emit_word;

  always_comb begin
    held_valid_d     = held_valid_q;
    held_end_d       = held_end_q;
    held_bad_d       = held_bad_q;
    held_first_d     = held_first_q;
    held_bytes_d     = held_bytes_q;
    held_data_d      = held_data_q;
    in_frame_d       = in_frame_q;
    emit             = 1'b0;
    emit_word        = '0;

    emit_word.data   = held_data_q;
    emit_word.nbytes = 4'(held_bytes_q);
    emit_word.first  = held_first_q;

    // Trimmed last word
    if (held_valid_q && held_end_q) begin
      emit           = 1'b1;
      emit_word.last = 1'b1;
      emit_word.bad  = held_bad_q;
      held_valid_d   = 1'b0;
      held_end_d     = 1'b0;
    end

    if (stop_word && word_i.first) begin
      held_valid_d = 1'b1;
      held_first_d = 1'b1;
      held_data_d = word_i.data;
      in_frame_d = !word_i.last;
      held_end_d = word_i.last;
      held_bad_d = bad_now;
      held_bytes_d = word_i.last ? ((word_i.nbytes > Fcs) ? word_i.nbytes - Fcs : '0)
                                 : word_i.nbytes;
    end else if (stop_word) begin
      emit = 1'b1;
      if (word_i.last && (word_i.nbytes <= Fcs)) begin
        // The FCS starts in the held word, which becomes the last
        emit_word.nbytes = 4'(held_bytes_q - Fcs + word_i.nbytes);
        emit_word.last   = 1'b1;
        emit_word.bad    = bad_now;
        held_valid_d     = 1'b0;
        in_frame_d       = 1'b0;
      end else begin
        held_first_d = 1'b0;
        held_data_d  = word_i.data;
        held_end_d   = word_i.last;
        held_bad_d   = bad_now;
        held_bytes_d = word_i.last ? word_i.nbytes - Fcs : word_i.nbytes;
        in_frame_d   = !word_i.last;
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  // A word that finds the output busy ends the stop early with a bad empty
  // word, because the wire cannot wait. A stop whose first word finds it busy
  // is dropped whole.
  est_state_e     state_q;
  est_state_e     state_d;
  logic           close_q;
  logic           close_d;
  logic           est_valid_q;
  sl_estop_word_t est_q;
  logic           est_load;
  sl_estop_word_t est_new;
  logic           est_can;
  logic           close_load;

  assign est_can = !est_valid_q || estop_ready_i;
  assign close_load = close_q && est_can;

  always_comb begin
    state_d  = state_q;
    close_d  = close_q;
    est_load = 1'b0;
    est_new  = emit_word;

    if (close_load) begin
      est_load     = 1'b1;
      est_new      = '0;
      est_new.last = 1'b1;
      est_new.bad  = 1'b1;
      close_d      = 1'b0;
    end

    if (emit) begin
      if (emit_word.first) begin
        state_d = EstFrame;
      end
      unique case (emit_word.first ? EstFrame : state_q)
        EstFrame: begin
          if (est_can && !close_load) begin
            est_load = 1'b1;
          end else if (emit_word.first) begin
            state_d = EstSkip;
          end else if (emit_word.last) begin
            close_d = 1'b1;
          end else begin
            state_d = EstCut;
          end
        end
        EstCut: begin
          if (emit_word.last) begin
            close_d = 1'b1;
          end
        end
        default: ;
      endcase
      if (emit_word.last) begin
        state_d = EstIdle;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic match_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      in_frame_q   <= 1'b0;
      held_valid_q <= 1'b0;
      held_end_q   <= 1'b0;
      state_q      <= EstIdle;
      close_q      <= 1'b0;
      est_valid_q  <= 1'b0;
      match_q      <= 1'b0;
    end else if (!link_up_i) begin
      in_frame_q   <= 1'b0;
      held_valid_q <= 1'b0;
      held_end_q   <= 1'b0;
      state_q      <= EstIdle;
      close_q      <= 1'b0;
      est_valid_q  <= 1'b0;
      match_q      <= 1'b0;
    end else begin
      in_frame_q   <= in_frame_d;
      held_valid_q <= held_valid_d;
      held_end_q   <= held_end_d;
      state_q      <= state_d;
      close_q      <= close_d;
      match_q      <= hit;
      if (est_load) begin
        est_valid_q <= 1'b1;
      end else if (estop_ready_i) begin
        est_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    held_bad_q   <= held_bad_d;
    held_first_q <= held_first_d;
    held_bytes_q <= held_bytes_d;
    held_data_q  <= held_data_d;
    if (est_load) begin
      est_q <= est_new;
    end
  end

  assign match_o       = match_q;
  assign estop_valid_o = est_valid_q && link_up_i;
  assign estop_o       = est_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(FirstOnlyOutside, hit |-> !in_frame_q && (!held_valid_q || held_end_q), clk_i, rst_n_i)
  `SL_ASSERT(HeldWhileInFrame, in_frame_q |-> held_valid_q && !held_end_q, clk_i, rst_n_i)
  `SL_ASSERT(MiddleWordFull, emit && !emit_word.last |-> (emit_word.nbytes == 4'(WordBytes)),
             clk_i, rst_n_i)
  `SL_ASSERT(EstopHold, estop_valid_o && !estop_ready_i && link_up_i |=> $stable(est_q)
                        && (estop_valid_o || !link_up_i), clk_i, rst_n_i)
  `SL_ASSERT(EstopLoadWhenFree, est_load |-> est_can, clk_i, rst_n_i)
  `SL_ASSERT(EstopBytesRange, estop_valid_o |-> (estop_o.nbytes <= 4'(WordBytes)), clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(EstopValidKnown, estop_valid_o, clk_i, rst_n_i)

endmodule
