// =============================================================================
// sl_rx_pack.sv: cell packing, overflow and emergency-stop words
// =============================================================================

`include "sl_assert.svh"

module sl_rx_pack
  import sl_pkg::*;
  import sl_rx_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_n_i,
    input  logic                          link_up_i,
    input  logic                          beat_valid_i,
    input  sl_rx_beat_t                   beat_i,
    input  logic                          reserve_i,
    output logic                          cell_room_o,
    output logic                          cell_valid_o,
    output sl_rx_cell_t                   cell_o,
    input  logic                          cell_ready_i,
    input  logic           [FifoCntW-1:0] cell_free_i,
    output logic                          estop_valid_o,
    output sl_estop_word_t                estop_o,
    input  logic                          estop_ready_i
);

  localparam int unsigned SpareW = FifoCntW + 2;
  localparam logic [WordIdxW-1:0] LastSlot = WordIdxW'(WordsPerCell - 1);

  sl_rx_beat_t in_beat;
  logic        cell_beat;
  logic        estop_beat;

  always_comb begin
    in_beat       = beat_i;
    in_beat.route = route_gate(beat_i.route, link_up_i);
  end

  assign cell_beat  = beat_valid_i && in_beat.route.to_cell;
  assign estop_beat = beat_valid_i && in_beat.route.estop;

  // ===========================================================================
  // Cell slots
  // ===========================================================================

  // Every frame in the cell path holds one reserved slot from its first word
  // until its last cell, so a frame cut by a full FIFO can still be closed.
  logic                       cell_valid_q;
  sl_rx_cell_t                cell_q;
  logic        [ReserveW-1:0] reserved_q;
  logic        [  SpareW-1:0] committed;
  logic        [  SpareW-1:0] free_slots;
  logic                       room_after;
  logic                       cell_reg_free;

  // Slots in use or promised: the output register and the reservations
  assign committed = SpareW'(cell_valid_q) + SpareW'(reserved_q);
  assign free_slots = SpareW'(cell_free_i);
  assign cell_room_o = (free_slots > committed);
  assign room_after = (free_slots > committed + SpareW'(reserve_i));
  assign cell_reg_free = !cell_valid_q || cell_ready_i;

  // ===========================================================================
  // Packing
  // ===========================================================================

  logic                         in_frame_q;
  logic                         cut_q;
  logic        [  WordIdxW-1:0] slot_q;
  logic        [      LenW-1:0] len_q;
  logic        [XgmiiDataW-1:0] buf_q      [WordsPerCell];

  logic                         accept;
  logic                         cut_cur;
  logic        [  WordIdxW-1:0] slot_cur;
  logic        [      LenW-1:0] len_cur;
  logic        [        LenW:0] len_sum;
  logic        [      LenW-1:0] len_new;
  logic        [  CellBits-1:0] cell_data;
  logic        [ CellByteW-1:0] cell_bytes;
  logic                         cell_load;
  logic                         cell_last;
  logic                         cut_now;
  sl_rx_err_e                   final_err;
  sl_rx_cell_t                  cell_new;

  assign accept   = cell_beat && (in_beat.first || in_frame_q);
  assign cut_cur  = !in_beat.first && cut_q;
  assign slot_cur = in_beat.first ? '0 : slot_q;
  assign len_cur  = in_beat.first ? '0 : len_q;
  assign len_sum  = {1'b0, len_cur} + (LenW + 1)'(in_beat.nbytes);
  assign len_new  = cut_cur ? len_cur : (len_sum[LenW] ? LenMax : len_sum[LenW-1:0]);

  always_comb begin
    for (int j = 0; j < WordsPerCell; j++) begin
      cell_data[XgmiiDataW*j+:XgmiiDataW] =
          (!cut_cur && (slot_cur == WordIdxW'(j))) ? in_beat.data : buf_q[j];
    end
    if (cut_cur) begin
      cell_bytes = CellByteW'(CellBytes);
    end else begin
      cell_bytes = CellByteW'({slot_cur, 3'b000}) + CellByteW'(in_beat.nbytes);
    end
    // A frame with no stored byte still needs a last cell
    if (cell_bytes == '0) begin
      cell_bytes = CellByteW'(1);
    end
  end

  always_comb begin
    cell_last = accept && in_beat.last;
    cut_now   = accept && !in_beat.last && !cut_cur && (slot_cur == LastSlot) &&
        !(room_after && cell_reg_free);
    cell_load = cell_last ||
        (accept && !in_beat.last && !cut_cur && (slot_cur == LastSlot) && !cut_now);
  end

  always_comb begin
    if (in_beat.err != RxErrNone) begin
      final_err = in_beat.err;
    end else if (cut_cur || cut_now || in_beat.hdr_lost) begin
      final_err = RxErrOverflow;
    end else begin
      final_err = RxErrNone;
    end
    cell_new                = '0;
    cell_new.data           = cell_data;
    cell_new.nbytes         = cell_bytes;
    cell_new.preemptable    = in_beat.route.preemptable;
    cell_new.last           = in_beat.last;
    cell_new.fend.frame_num = in_beat.route.frame_num;
    if (in_beat.last) begin
      cell_new.fend.len      = len_new;
      cell_new.fend.err      = final_err;
      cell_new.fend.hdr_lost = in_beat.hdr_lost;
    end
  end

  // ===========================================================================
  // Cell registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      reserved_q   <= '0;
      in_frame_q   <= 1'b0;
      cut_q        <= 1'b0;
      slot_q       <= '0;
      len_q        <= '0;
      cell_valid_q <= 1'b0;
    end else if (!link_up_i) begin
      reserved_q   <= '0;
      in_frame_q   <= 1'b0;
      cut_q        <= 1'b0;
      cell_valid_q <= 1'b0;
    end else begin
      reserved_q <= reserved_q + ReserveW'(reserve_i) - ReserveW'(cell_last);
      if (cell_load) begin
        cell_valid_q <= 1'b1;
      end else if (cell_ready_i) begin
        cell_valid_q <= 1'b0;
      end
      if (accept) begin
        in_frame_q <= !in_beat.last;
        cut_q      <= cut_cur || cut_now;
        len_q      <= len_new;
        slot_q     <= (cut_cur || cut_now) ? slot_cur : slot_cur + WordIdxW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && !cut_cur) begin
      buf_q[slot_cur] <= in_beat.data;
    end
    if (cell_load) begin
      cell_q <= cell_new;
    end
  end

  assign cell_valid_o = cell_valid_q && link_up_i;
  assign cell_o       = cell_q;

  // ===========================================================================
  // Emergency-stop words
  // ===========================================================================

  typedef enum logic [1:0] {
    EstIdle,
    EstFrame,
    EstCut,
    EstSkip
  } est_state_e;

  // A word that finds the output busy ends the frame early with a bad empty
  // word, because the wire cannot wait.
  est_state_e     est_state_q;
  est_state_e     est_state_d;
  logic           est_close_q;
  logic           est_close_d;
  logic           est_valid_q;
  sl_estop_word_t est_q;
  logic           est_load;
  sl_estop_word_t est_new;
  logic           est_can;

  assign est_can = !est_valid_q || estop_ready_i;

  always_comb begin
    est_state_d = est_state_q;
    est_close_d = est_close_q;
    est_load    = 1'b0;
    est_new     = '0;

    if (est_close_q && est_can) begin
      est_load       = 1'b1;
      est_new.last   = 1'b1;
      est_new.bad    = 1'b1;
      est_new.nbytes = '0;
      est_close_d    = 1'b0;
    end

    if (estop_beat) begin
      if (in_beat.first) begin
        if (est_can && !est_close_q) begin
          est_load       = 1'b1;
          est_new.data   = in_beat.data;
          est_new.nbytes = 4'(in_beat.nbytes);
          est_new.first  = 1'b1;
          est_new.last   = in_beat.last;
          est_new.bad    = in_beat.last && (in_beat.err != RxErrNone);
          est_state_d    = in_beat.last ? EstIdle : EstFrame;
        end else begin
          est_state_d = in_beat.last ? EstIdle : EstSkip;
        end
      end else begin
        unique case (est_state_q)
          EstFrame: begin
            if (est_can) begin
              est_load       = 1'b1;
              est_new.data   = in_beat.data;
              est_new.nbytes = 4'(in_beat.nbytes);
              est_new.last   = in_beat.last;
              est_new.bad    = in_beat.last && (in_beat.err != RxErrNone);
              est_state_d    = in_beat.last ? EstIdle : EstFrame;
            end else if (in_beat.last) begin
              est_state_d = EstIdle;
              est_close_d = 1'b1;
            end else begin
              est_state_d = EstCut;
            end
          end
          EstCut: begin
            if (in_beat.last) begin
              est_state_d = EstIdle;
              est_close_d = 1'b1;
            end
          end
          EstSkip: begin
            if (in_beat.last) begin
              est_state_d = EstIdle;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      est_state_q <= EstIdle;
      est_close_q <= 1'b0;
      est_valid_q <= 1'b0;
    end else if (!link_up_i) begin
      est_state_q <= EstIdle;
      est_close_q <= 1'b0;
      est_valid_q <= 1'b0;
    end else begin
      est_state_q <= est_state_d;
      est_close_q <= est_close_d;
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

  assign estop_valid_o = est_valid_q && link_up_i;
  assign estop_o       = est_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(CellLoadWhenFree, cell_load |-> cell_reg_free, clk_i, rst_n_i)
  `SL_ASSERT(LastCellReserved, cell_last && link_up_i |-> (reserved_q != '0), clk_i, rst_n_i)
  `SL_ASSERT(ReserveCovered, link_up_i && $past(link_up_i) |-> (committed <= free_slots), clk_i,
             rst_n_i)
  `SL_ASSERT(ReserveNoWrap, reserve_i |-> (reserved_q != '1), clk_i, rst_n_i)
  `SL_ASSERT(
      CellBytesRange,
      cell_valid_o |-> (cell_o.nbytes >= CellByteW'(1)) && (cell_o.nbytes <= CellByteW'(CellBytes)),
      clk_i, rst_n_i)
  `SL_ASSERT(CellNonLastFull,
             cell_valid_o && !cell_o.last |-> (cell_o.nbytes == CellByteW'(CellBytes)), clk_i,
             rst_n_i)
  `SL_ASSERT(CellHold, cell_valid_o && !cell_ready_i && link_up_i |=> $stable(cell_q)
                       && (cell_valid_o || !link_up_i), clk_i, rst_n_i)
  `SL_ASSERT(CellNotWhileDown, cell_valid_o |-> link_up_i, clk_i, rst_n_i)
  `SL_ASSERT(EstopHold, estop_valid_o && !estop_ready_i && link_up_i |=> $stable(est_q)
                        && (estop_valid_o || !link_up_i), clk_i, rst_n_i)
  `SL_ASSERT(EstopLoadWhenFree, est_load |-> est_can, clk_i, rst_n_i)
  `SL_ASSERT(EstopBytesRange, estop_valid_o |-> (estop_o.nbytes <= 4'(WordBytes)), clk_i, rst_n_i)

endmodule
