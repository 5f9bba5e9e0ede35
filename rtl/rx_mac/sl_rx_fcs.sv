// =============================================================================
// sl_rx_fcs.sv: FCS and mCRC removal from the word stream
// =============================================================================

`include "sl_assert.svh"

module sl_rx_fcs
  import sl_pkg::*;
  import sl_rx_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_n_i,
    input  logic        link_up_i,
    input  logic        beat_valid_i,
    input  sl_rx_beat_t beat_i,
    output logic        beat_valid_o,
    output sl_rx_beat_t beat_o
);

  localparam logic [WordByteW-1:0] Fcs = WordByteW'(FcsBytes);
  localparam logic [WordByteW-1:0] FullWord = WordByteW'(WordBytes);

  // ===========================================================================
  // Held word
  // ===========================================================================

  // One word is held back so that FCS bytes split over two words can be
  // trimmed from both. A held word marked done leaves in the next cycle.
  logic        held_valid_q;
  logic        held_done_q;
  sl_rx_beat_t held_q;

  logic        held_valid_d;
  logic        held_done_d;
  sl_rx_beat_t held_d;
  logic        out_valid;
  sl_rx_beat_t out_beat;
  sl_rx_beat_t in_beat;
  logic        follow;

  always_comb begin
    in_beat       = beat_i;
    in_beat.route = route_gate(beat_i.route, link_up_i);
  end

  assign follow = held_valid_q && !held_done_q && beat_valid_i;

  always_comb begin
    held_valid_d = held_valid_q;
    held_done_d  = held_done_q;
    held_d       = held_q;
    held_d.route = route_gate(held_q.route, link_up_i);
    out_valid    = 1'b0;
    out_beat     = held_d;

    if (held_valid_q && held_done_q) begin
      out_valid    = 1'b1;
      held_valid_d = 1'b0;
    end

    if (follow) begin
      out_valid = 1'b1;
      if (in_beat.last && (in_beat.nbytes <= Fcs)) begin
        out_beat.last      = 1'b1;
        out_beat.nbytes    = FullWord - Fcs + in_beat.nbytes;
        out_beat.frag.more = in_beat.frag.more;
        out_beat.err       = in_beat.err;
        out_beat.hdr_lost  = in_beat.hdr_lost;
        held_valid_d       = 1'b0;
      end else if (in_beat.last) begin
        held_d        = in_beat;
        held_d.nbytes = in_beat.nbytes - Fcs;
        held_done_d   = 1'b1;
        held_valid_d  = 1'b1;
      end else begin
        held_d       = in_beat;
        held_done_d  = 1'b0;
        held_valid_d = 1'b1;
      end
    end else if (beat_valid_i && (!held_valid_q || held_done_q)) begin
      held_d       = in_beat;
      held_valid_d = 1'b1;
      held_done_d  = in_beat.last;
      if (in_beat.last) begin
        held_d.nbytes = (in_beat.nbytes > Fcs) ? in_beat.nbytes - Fcs : '0;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic        out_valid_q;
  sl_rx_beat_t out_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      held_valid_q <= 1'b0;
      held_done_q  <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      held_valid_q <= held_valid_d;
      held_done_q  <= held_done_d;
      out_valid_q  <= out_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    held_q <= held_d;
    out_q  <= out_beat;
  end

  assign beat_valid_o = out_valid_q;
  assign beat_o       = out_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(FirstOnlyAfterEnd, beat_valid_i && beat_i.first |-> !held_valid_q || held_done_q,
             clk_i, rst_n_i)
  `SL_ASSERT(NextOnlyInFrame, beat_valid_i && !beat_i.first |-> held_valid_q && !held_done_q,
             clk_i, rst_n_i)
  `SL_ASSERT(NonLastFull, out_valid_q && !out_q.last |-> (out_q.nbytes == FullWord), clk_i, rst_n_i)

endmodule
