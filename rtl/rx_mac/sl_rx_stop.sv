// =============================================================================
// sl_rx_stop.sv: emergency-stop recognition and stop words
// =============================================================================

`include "sl_assert.svh"

module sl_rx_stop
  import sl_pkg::*;
  import sl_rx_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_n_i,
    // Only the stop address, its enable and the length limit are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  sl_port_cfg_t          cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  link_up_i,
    input  logic                  word_valid_i,
    // The word error arrives in the check, and of the start only the frame
    // kind is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  sl_rx_word_t           word_i,
    input  sl_rx_start_t          start_i,
    input  sl_rx_check_t          check_i,
    input  logic                  next_valid_i,
    input  sl_rx_word_t           next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [31:0] crc_base_i,
    output logic                  match_o,
    output logic                  estop_valid_o,
    output sl_estop_word_t        estop_o,
    input  logic                  estop_ready_i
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

  // Each word leaves in the cycle after decode. When the next word holds only
  // FCS bytes, this word is trimmed and ends the stop, judged ahead on the
  // next word's bytes, and the next word is dropped. The look-ahead compares
  // the FCS bytes with the CRC of this word's data bytes rather than running
  // the CRC on into the next word, to keep one CRC step in the cycle.
  logic           [    31:0] crc_data;
  logic           [    95:0] fcs_window;
  logic           [    31:0] fcs_wire;
  logic           [  LenW:0] len_sum;
  logic           [LenW-1:0] len_next;
  logic                      bad_next;
  logic                      next_short;
  logic                      in_frame_d;
  logic                      emit;
  sl_estop_word_t            emit_word;

  assign crc_data   = sl_crc_pkg::crc32_step(crc_base_i, word_i.data, 4'(next_i.nbytes) + 4'(Fcs));
  assign fcs_window = {next_i.data[31:0], word_i.data};

  always_comb begin
    fcs_wire = fcs_window[8*WordBytes+:32];
    for (int count = 0; count < FcsBytes; count++) begin
      if (next_i.nbytes == WordByteW'(count)) begin
        fcs_wire = fcs_window[8*(count+FcsBytes)+:32];
      end
    end
  end

  assign len_sum = {1'b0, check_i.wire_len} + (LenW + 1)'(next_i.nbytes);
  assign len_next = len_sum[LenW] ? LenMax : len_sum[LenW-1:0];
  assign bad_next = check_i.xgmii_err || next_i.err || (fcs_wire != ~crc_data) ||
      (len_next < MinFrame) || (len_next > cfg_i.max_frame_len);
  assign next_short = next_valid_i && next_i.last && (next_i.nbytes <= Fcs);

  always_comb begin
    in_frame_d       = in_frame_q;
    emit             = stop_word;
    emit_word        = '0;
    emit_word.data   = word_i.data;
    emit_word.nbytes = 4'(word_i.nbytes);
    emit_word.first  = word_i.first;
    if (stop_word) begin
      if (word_i.last) begin
        emit_word.nbytes = (word_i.nbytes > Fcs) ? 4'(word_i.nbytes - Fcs) : '0;
        emit_word.last   = 1'b1;
        emit_word.bad    = bad_now;
        in_frame_d       = 1'b0;
      end else if (next_short) begin
        emit_word.nbytes = 4'(word_i.nbytes - Fcs + next_i.nbytes);
        emit_word.last   = 1'b1;
        emit_word.bad    = bad_next;
        in_frame_d       = 1'b0;
      end else begin
        in_frame_d = 1'b1;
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
      in_frame_q  <= 1'b0;
      state_q     <= EstIdle;
      close_q     <= 1'b0;
      est_valid_q <= 1'b0;
      match_q     <= 1'b0;
    end else if (!link_up_i) begin
      in_frame_q  <= 1'b0;
      state_q     <= EstIdle;
      close_q     <= 1'b0;
      est_valid_q <= 1'b0;
      match_q     <= 1'b0;
    end else begin
      in_frame_q <= in_frame_d;
      state_q    <= state_d;
      close_q    <= close_d;
      match_q    <= hit;
      if (est_load) begin
        est_valid_q <= 1'b1;
      end else if (estop_ready_i) begin
        est_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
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

  `SL_ASSERT(FirstOnlyOutside, hit |-> !in_frame_q, clk_i, rst_n_i)
  `SL_ASSERT(NextInFrame, stop_word && !word_i.last |-> next_valid_i && !next_i.first, clk_i,
             rst_n_i)
  `SL_ASSERT(MiddleWordFull, emit && !emit_word.last |-> (emit_word.nbytes == 4'(WordBytes)),
             clk_i, rst_n_i)
  `SL_ASSERT(EstopHold, estop_valid_o && !estop_ready_i && link_up_i |=> $stable(est_q)
                        && (estop_valid_o || !link_up_i), clk_i, rst_n_i)
  `SL_ASSERT(EstopLoadWhenFree, est_load |-> est_can, clk_i, rst_n_i)
  `SL_ASSERT(EstopBytesRange, estop_valid_o |-> (estop_o.nbytes <= 4'(WordBytes)), clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(EstopValidKnown, estop_valid_o, clk_i, rst_n_i)

endmodule
