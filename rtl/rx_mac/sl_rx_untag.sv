// =============================================================================
// sl_rx_untag.sv: redundancy tag removal from the word stream
// =============================================================================

`include "sl_assert.svh"

module sl_rx_untag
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

  localparam int unsigned ShiftBits = 8 * RtagBytes;
  localparam int unsigned HalfW = XgmiiDataW / 2;
  localparam int unsigned TagTailBits = ShiftBits - HalfW;
  localparam logic [WordByteW-1:0] TagInWord2 = WordByteW'(RtagBytes);
  localparam logic [WordByteW-1:0] FullWord = WordByteW'(WordBytes);
  localparam logic [1:0] IdxVlan = 2'd1;
  localparam logic [1:0] IdxShift = 2'd2;

  // ===========================================================================
  // Held word and its successor
  // ===========================================================================

  // The held word is emitted once the next word shows where its bytes go.
  // A held word marked done is already complete and leaves in the next cycle.
  logic                        held_valid_q;
  logic                        held_done_q;
  sl_rx_beat_t                 held_q;
  logic        [          1:0] idx_q;
  logic                        shift_q;

  logic                        held_valid_d;
  logic                        held_done_d;
  sl_rx_beat_t                 held_d;
  logic        [          1:0] idx_d;
  logic                        shift_d;
  logic                        out_valid;
  sl_rx_beat_t                 out_beat;

  sl_rx_beat_t                 in_beat;
  logic                        follow;
  logic                        no_tag;
  logic                        tag_at12;
  logic                        tag_at16;
  logic                        shift_now;
  logic                        rem_after_tag;
  logic        [WordByteW-1:0] rem_bytes;
  logic        [WordByteW-1:0] take_bytes;

  always_comb begin
    in_beat       = beat_i;
    in_beat.route = route_gate(beat_i.route, link_up_i);
  end

  assign follow = held_valid_q && !held_done_q && beat_valid_i;

  assign no_tag = held_q.route.estop || held_q.frag.cont;
  assign tag_at12 = (idx_q == IdxVlan) && !no_tag && (field16(
      held_q.data, 4
  ) == EtherTypeRtag) && (in_beat.nbytes >= TagInWord2);
  assign tag_at16 = (idx_q == IdxVlan) && !no_tag && (field16(
      held_q.data, 4
  ) == EtherTypeVlan) && (field16(
      in_beat.data, 0
  ) == EtherTypeRtag) && (in_beat.nbytes >= TagInWord2);
  assign shift_now = (idx_q == IdxShift) && shift_q;

  // Bytes of the incoming word left over after this output
  always_comb begin
    rem_after_tag = tag_at12 || tag_at16 || shift_now;
    take_bytes    = (in_beat.nbytes > TagInWord2) ? TagInWord2 : in_beat.nbytes;
    if (rem_after_tag) begin
      rem_bytes = (in_beat.nbytes > TagInWord2) ? in_beat.nbytes - TagInWord2 : '0;
    end else begin
      rem_bytes = in_beat.nbytes;
    end
  end

  always_comb begin
    held_valid_d   = held_valid_q;
    held_done_d    = held_done_q;
    held_d         = held_q;
    idx_d          = idx_q;
    shift_d        = shift_q;
    out_valid      = 1'b0;
    out_beat       = held_q;
    held_d.route   = route_gate(held_q.route, link_up_i);
    out_beat.route = route_gate(held_q.route, link_up_i);

    if (held_valid_q && held_done_q) begin
      out_valid    = 1'b1;
      held_valid_d = 1'b0;
    end

    if (follow) begin
      out_valid = 1'b1;
      if (tag_at12) begin
        out_beat.data = {in_beat.data[ShiftBits-1:TagTailBits], held_q.data[HalfW-1:0]};
      end else if (shift_now) begin
        out_beat.data = {in_beat.data[ShiftBits-1:0], held_q.data[XgmiiDataW-1:ShiftBits]};
      end
      out_beat.nbytes = shift_now ? WordByteW'(WordBytes - RtagBytes) + take_bytes : FullWord;

      if (in_beat.last && (rem_bytes == '0)) begin
        out_beat.last      = 1'b1;
        out_beat.frag.more = in_beat.frag.more;
        out_beat.err       = in_beat.err;
        out_beat.hdr_lost  = in_beat.hdr_lost;
        held_valid_d       = 1'b0;
      end else if (in_beat.last) begin
        held_d        = in_beat;
        held_d.first  = 1'b0;
        held_d.nbytes = rem_bytes;
        if (rem_after_tag) begin
          held_d.data = {{ShiftBits{1'b0}}, in_beat.data[XgmiiDataW-1:ShiftBits]};
        end
        held_done_d  = 1'b1;
        held_valid_d = 1'b1;
      end else begin
        held_d       = in_beat;
        held_done_d  = 1'b0;
        held_valid_d = 1'b1;
        idx_d        = (idx_q == IdxShift) ? IdxShift : idx_q + 2'd1;
        if (idx_q == IdxVlan) begin
          shift_d = tag_at12 || tag_at16;
        end
      end
    end else if (beat_valid_i && (!held_valid_q || held_done_q)) begin
      held_d       = in_beat;
      held_valid_d = 1'b1;
      held_done_d  = in_beat.last;
      idx_d        = '0;
      shift_d      = 1'b0;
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
      idx_q        <= '0;
      shift_q      <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      held_valid_q <= held_valid_d;
      held_done_q  <= held_done_d;
      idx_q        <= idx_d;
      shift_q      <= shift_d;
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
  `SL_ASSERT(OutBytesRange, out_valid_q |-> (out_q.nbytes <= FullWord), clk_i, rst_n_i)

endmodule
