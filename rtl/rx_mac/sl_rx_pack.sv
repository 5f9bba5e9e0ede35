// =============================================================================
// sl_rx_pack.sv: cell packing and overflow
// =============================================================================

`include "sl_assert.svh"

module sl_rx_pack
  import sl_pkg::*;
  import sl_rx_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_n_i,
    input  logic                       link_up_i,
    input  logic                       beat_valid_i,
    input  sl_rx_beat_t                beat_i,
    input  sl_rx_rest_t                rest_i,
    input  logic        [         1:0] reserve_i,
    output logic                       cell_room_o,
    output logic                       cell_room_pair_o,
    output logic                       cell_valid_o,
    output sl_rx_cell_t                cell_o,
    input  logic                       cell_ready_i,
    input  logic        [FifoCntW-1:0] cell_free_i
);

  localparam int unsigned SpareW = FifoCntW + 2;
  localparam logic [WordIdxW-1:0] LastSlot = WordIdxW'(WordsPerCell - 1);

  sl_rx_beat_t in_beat;
  logic        cell_beat;
  logic        ctx;

  always_comb begin
    in_beat       = beat_i;
    in_beat.route = route_gate(beat_i.route, link_up_i);
  end

  assign cell_beat = beat_valid_i && in_beat.route.to_cell;
  assign ctx       = in_beat.route.preemptable;

  // ===========================================================================
  // Cell slots
  // ===========================================================================

  // Every frame in the cell path holds one reserved slot from its first word
  // until its last cell, so a frame cut by a full FIFO can still be closed. A
  // preemptable frame that starts with a start fragment also holds one for
  // its first cell.
  logic                       cell_valid_q;
  sl_rx_cell_t                cell_q;
  logic                       spare_valid_q;
  sl_rx_cell_t                spare_q;
  logic        [ReserveW-1:0] reserved_q;
  logic        [ReserveW-1:0] released;
  logic        [  SpareW-1:0] committed;
  logic        [  SpareW-1:0] free_slots;
  logic                       room_after;
  logic                       drain;
  logic                       one_free;

  // Slots in use or promised: the output registers and the reservations
  assign committed = SpareW'(cell_valid_q) + SpareW'(spare_valid_q) + SpareW'(reserved_q);
  assign free_slots = SpareW'(cell_free_i);
  assign cell_room_o = (free_slots > committed);
  assign cell_room_pair_o = (free_slots > committed + SpareW'(1));
  assign room_after = (free_slots > committed + SpareW'(reserve_i));
  assign drain = cell_valid_q && cell_ready_i;
  assign one_free = !spare_valid_q && (!cell_valid_q || cell_ready_i);

  // ===========================================================================
  // Packing contexts, express and preemptable
  // ===========================================================================

  logic        [NumClasses-1:0] in_frame_q;
  logic        [NumClasses-1:0] cut_q;
  logic        [NumClasses-1:0] first_q;
  logic        [  WordIdxW-1:0] slot_q      [NumClasses];
  logic        [      LenW-1:0] len_q       [NumClasses];
  logic        [XgmiiDataW-1:0] buf_q       [NumClasses] [WordsPerCell];
  logic        [ FrameNumW-1:0] open_num_q;
  logic                         open_lost_q;

  logic                         closing;
  logic                         accept;
  logic                         cut_cur;
  logic                         first_cur;
  logic        [  WordIdxW-1:0] slot_cur;
  logic        [      LenW-1:0] len_cur;
  logic        [        LenW:0] len_sum;
  logic        [      LenW-1:0] len_new;
  logic        [  CellBits-1:0] cell_data;
  logic        [ CellByteW-1:0] cell_bytes;
  logic                         full_slot;
  logic                         first_load;
  logic                         cell_load;
  logic                         cell_last;
  logic                         cut_now;
  sl_rx_err_e                   final_err;
  sl_rx_cell_t                  cell_new;

  // A close ends the open preemptable frame before the word is taken
  assign closing = beat_valid_i && in_beat.frag.close && in_frame_q[ClassPreempt];

  assign accept = cell_beat &&
      (in_beat.first || (in_frame_q[ctx] && !(closing && ctx == 1'(ClassPreempt))));
  assign cut_cur = !in_beat.first && cut_q[ctx];
  assign first_cur = in_beat.first ? (ctx == 1'(ClassPreempt)) && !in_beat.frag.cont : first_q[ctx];
  assign slot_cur = in_beat.first ? '0 : slot_q[ctx];
  assign len_cur = in_beat.first ? '0 : len_q[ctx];
  assign len_sum = {1'b0, len_cur} + (LenW + 1)'(in_beat.nbytes);
  assign len_new = cut_cur ? len_cur : (len_sum[LenW] ? LenMax : len_sum[LenW-1:0]);

  always_comb begin
    for (int j = 0; j < WordsPerCell; j++) begin
      cell_data[XgmiiDataW*j+:XgmiiDataW] =
          (!cut_cur && (slot_cur == WordIdxW'(j))) ? in_beat.data : buf_q[ctx][j];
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

  // The first cell of a start fragment uses its own reservation and is never
  // cut. Other full cells need a free slot beyond every reservation.
  always_comb begin
    cell_last  = accept && in_beat.last;
    full_slot  = accept && !in_beat.last && !cut_cur && (slot_cur == LastSlot);
    first_load = full_slot && first_cur;
    cut_now    = full_slot && !first_cur && !(room_after && one_free && !closing);
    cell_load  = cell_last || (full_slot && !cut_now);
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
  // Closing cell of an abandoned frame
  // ===========================================================================

  // The bytes that the join still held for the frame fill its open slot
  logic        [LenW:0] close_sum;
  sl_rx_cell_t          close_cell;

  assign close_sum = {1'b0, len_q[ClassPreempt]} + (LenW + 1)'(rest_i.nbytes);

  always_comb begin
    close_cell             = '0;
    close_cell.preemptable = 1'b1;
    close_cell.last        = 1'b1;
    for (int j = 0; j < WordsPerCell; j++) begin
      close_cell.data[XgmiiDataW*j+:XgmiiDataW] =
          (!cut_q[ClassPreempt] && (slot_q[ClassPreempt] == WordIdxW'(j))) ? rest_i.data :
          buf_q[ClassPreempt][j];
    end
    if (cut_q[ClassPreempt]) begin
      close_cell.nbytes   = CellByteW'(CellBytes);
      close_cell.fend.len = len_q[ClassPreempt];
    end else begin
      close_cell.nbytes   = CellByteW'({slot_q[ClassPreempt], 3'b000}) + CellByteW'(rest_i.nbytes);
      close_cell.fend.len = close_sum[LenW] ? LenMax : close_sum[LenW-1:0];
    end
    if (close_cell.nbytes == '0) begin
      close_cell.nbytes = CellByteW'(1);
    end
    close_cell.fend.frame_num = open_num_q;
    close_cell.fend.err       = RxErrFragment;
    close_cell.fend.hdr_lost  = open_lost_q;
  end

  // ===========================================================================
  // Output queue
  // ===========================================================================

  // A close and the last cell of a one-word frame behind it can load in the
  // same cycle. The second waits in the spare register, which has drained by
  // the next close because a frame must first open again.
  logic        cell_valid_d;
  sl_rx_cell_t cell_d;
  logic        spare_valid_d;
  sl_rx_cell_t spare_d;
  logic        queue_over;

  always_comb begin
    cell_valid_d  = cell_valid_q;
    cell_d        = cell_q;
    spare_valid_d = spare_valid_q;
    spare_d       = spare_q;
    queue_over    = 1'b0;
    if (drain) begin
      cell_valid_d  = spare_valid_q;
      cell_d        = spare_q;
      spare_valid_d = 1'b0;
    end
    if (closing) begin
      if (!cell_valid_d) begin
        cell_valid_d = 1'b1;
        cell_d       = close_cell;
      end else begin
        queue_over    = spare_valid_d;
        spare_valid_d = 1'b1;
        spare_d       = close_cell;
      end
    end
    if (cell_load) begin
      if (!cell_valid_d) begin
        cell_valid_d = 1'b1;
        cell_d       = cell_new;
      end else begin
        queue_over    = queue_over || spare_valid_d;
        spare_valid_d = 1'b1;
        spare_d       = cell_new;
      end
    end
  end

  // Slots given back: the last cell of a frame frees its own and, with the
  // first cell still unsent, the first cell's
  always_comb begin
    released = '0;
    if (closing) begin
      released = ReserveW'(1) + ReserveW'(first_q[ClassPreempt]);
    end
    if (cell_last) begin
      released = released + ReserveW'(1) + ReserveW'(first_cur);
    end else if (first_load) begin
      released = released + ReserveW'(1);
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      reserved_q    <= '0;
      in_frame_q    <= '0;
      cut_q         <= '0;
      first_q       <= '0;
      cell_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      open_lost_q   <= 1'b0;
      for (int c = 0; c < NumClasses; c++) begin
        slot_q[c] <= '0;
        len_q[c]  <= '0;
      end
    end else if (!link_up_i) begin
      reserved_q    <= '0;
      in_frame_q    <= '0;
      cut_q         <= '0;
      first_q       <= '0;
      cell_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      reserved_q    <= reserved_q + ReserveW'(reserve_i) - released;
      cell_valid_q  <= cell_valid_d;
      spare_valid_q <= spare_valid_d;
      if (closing) begin
        in_frame_q[ClassPreempt] <= 1'b0;
        first_q[ClassPreempt]    <= 1'b0;
      end
      if (accept) begin
        in_frame_q[ctx] <= !in_beat.last;
        cut_q[ctx]      <= cut_cur || cut_now;
        first_q[ctx]    <= first_cur && !first_load && !in_beat.last;
        len_q[ctx]      <= len_new;
        slot_q[ctx]     <= (cut_cur || cut_now) ? slot_cur : slot_cur + WordIdxW'(1);
        if (ctx == 1'(ClassPreempt)) begin
          open_lost_q <= in_beat.hdr_lost;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && !cut_cur) begin
      buf_q[ctx][slot_cur] <= in_beat.data;
    end
    if (accept && ctx == 1'(ClassPreempt)) begin
      open_num_q <= in_beat.route.frame_num;
    end
    cell_q  <= cell_d;
    spare_q <= spare_d;
  end

  assign cell_valid_o = cell_valid_q && link_up_i;
  assign cell_o       = cell_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_NEVER(QueueOverrun, queue_over, clk_i, rst_n_i)
  `SL_ASSERT(CloseNotCut, closing |-> !cut_now, clk_i, rst_n_i)
  `SL_ASSERT(LastCellReserved, (cell_last || closing) && link_up_i |-> (reserved_q != '0), clk_i,
             rst_n_i)
  `SL_ASSERT(ReleaseCovered, link_up_i |-> (released <= reserved_q), clk_i, rst_n_i)
  `SL_ASSERT(ReserveCovered, link_up_i && $past(link_up_i) |-> (committed <= free_slots), clk_i,
             rst_n_i)
  `SL_ASSERT(ReserveNoWrap, (reserve_i != '0) |-> (reserved_q < ReserveW'('1) - ReserveW'(1)),
             clk_i, rst_n_i)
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

endmodule
