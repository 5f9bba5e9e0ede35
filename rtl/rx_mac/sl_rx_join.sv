// =============================================================================
// sl_rx_join.sv: fragments of a preemptable frame joined into words
// =============================================================================

`include "sl_assert.svh"

module sl_rx_join
  import sl_pkg::*;
  import sl_rx_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_n_i,
    input  logic        link_up_i,
    input  logic        beat_valid_i,
    input  sl_rx_beat_t beat_i,
    output logic        beat_valid_o,
    output sl_rx_beat_t beat_o,
    output sl_rx_rest_t rest_o
);

  localparam int unsigned CarryBytes = WordBytes - 1;
  localparam int unsigned CarryW = 8 * CarryBytes;
  localparam int unsigned MergedW = XgmiiDataW + CarryW;
  localparam logic [WordByteW-1:0] FullWord = WordByteW'(WordBytes);

  typedef struct packed {
    sl_rx_beat_t beat;
    sl_rx_rest_t rest;
  } join_item_t;

  // ===========================================================================
  // Input classes
  // ===========================================================================

  // Express words pass unchanged. Words of the preemptable frame are packed
  // behind the bytes that its earlier fragments left over, so that every word
  // but the frame's last is full again.
  sl_rx_beat_t in_beat;
  logic        pre_word;
  logic        pass_word;
  logic        frame_start;
  logic        frame_end;

  always_comb begin
    in_beat       = beat_i;
    in_beat.route = route_gate(beat_i.route, link_up_i);
  end

  assign pre_word = beat_valid_i && in_beat.route.to_cell && in_beat.route.preemptable;
  assign pass_word = beat_valid_i && !in_beat.route.preemptable && in_beat.route.to_cell;
  assign frame_start = in_beat.first && !in_beat.frag.append;
  assign frame_end = in_beat.last && !in_beat.frag.more;

  // ===========================================================================
  // Carry of the preemptable frame
  // ===========================================================================

  logic [   CarryW-1:0] carry_q;
  logic [WordByteW-1:0] carry_bytes_q;
  logic                 open_q;
  logic                 sent_q;
  logic                 closing;

  logic [   CarryW-1:0] carry_d;
  logic [WordByteW-1:0] carry_bytes_d;
  logic                 open_d;
  logic                 sent_d;

  logic [WordByteW-1:0] base_bytes;
  logic [   CarryW-1:0] base_data;
  logic [WordByteW+2:0] base_shift;
  logic [   CarryW-1:0] base_mask;
  logic [          4:0] total;
  logic [  MergedW-1:0] merged;

  assign closing = beat_valid_i && in_beat.frag.close && open_q;
  assign base_bytes = (frame_start || closing) ? '0 : carry_bytes_q;
  assign base_data = (frame_start || closing) ? '0 : carry_q;
  assign total = 5'(base_bytes) + 5'(in_beat.nbytes);

  // Bytes above the carry count are stale, so they are masked off
  assign base_shift = {base_bytes, 3'b000};
  assign base_mask = ~({CarryW{1'b1}} << base_shift);
  assign merged = MergedW'(base_data & base_mask) | (MergedW'(in_beat.data) << base_shift);

  // ===========================================================================
  // New words of this cycle
  // ===========================================================================

  join_item_t new_item[2];
  logic [1:0] new_valid;

  always_comb begin
    carry_d                     = carry_q;
    carry_bytes_d               = carry_bytes_q;
    open_d                      = open_q;
    sent_d                      = sent_q;
    new_valid                   = '0;
    new_item[0]                 = '0;
    new_item[1]                 = '0;

    new_item[0].beat            = in_beat;
    new_item[1].beat            = in_beat;
    new_item[0].beat.frag.close = 1'b0;
    new_item[1].beat.frag.close = 1'b0;

    if (closing) begin
      open_d        = 1'b0;
      sent_d        = 1'b0;
      carry_bytes_d = '0;
    end

    if (pass_word) begin
      new_valid[0] = 1'b1;
    end else if (pre_word) begin
      new_item[0].beat.first = frame_start || !sent_q || closing;
      new_item[0].beat.data  = merged[XgmiiDataW-1:0];
      if (frame_end && (total <= 5'(WordBytes))) begin
        new_valid[0]            = 1'b1;
        new_item[0].beat.last   = 1'b1;
        new_item[0].beat.nbytes = WordByteW'(total);
        open_d                  = 1'b0;
        sent_d                  = 1'b0;
        carry_bytes_d           = '0;
      end else if (frame_end) begin
        new_valid               = 2'b11;
        new_item[0].beat.last   = 1'b0;
        new_item[0].beat.nbytes = FullWord;
        new_item[1].beat.first  = 1'b0;
        new_item[1].beat.last   = 1'b1;
        new_item[1].beat.nbytes = WordByteW'(total - 5'(WordBytes));
        new_item[1].beat.data   = XgmiiDataW'(merged[MergedW-1:XgmiiDataW]);
        open_d                  = 1'b0;
        sent_d                  = 1'b0;
        carry_bytes_d           = '0;
      end else if (total >= 5'(WordBytes)) begin
        new_valid[0]            = 1'b1;
        new_item[0].beat.last   = 1'b0;
        new_item[0].beat.nbytes = FullWord;
        open_d                  = 1'b1;
        sent_d                  = 1'b1;
        carry_d                 = merged[XgmiiDataW+:CarryW];
        carry_bytes_d           = WordByteW'(total - 5'(WordBytes));
      end else begin
        open_d        = 1'b1;
        sent_d        = sent_q && !frame_start && !closing;
        carry_d       = merged[CarryW-1:0];
        carry_bytes_d = WordByteW'(total);
      end
    end

    // The abandoned frame's bytes go with the first word that follows, or
    // with a word of their own when this fragment sends none
    if (closing) begin
      new_item[0].beat.frag.close = 1'b1;
      new_item[0].rest.nbytes     = carry_bytes_q;
      new_item[0].rest.data       = XgmiiDataW'(carry_q);
      if (new_valid == '0) begin
        new_valid[0]                       = 1'b1;
        new_item[0].beat.route             = '0;
        new_item[0].beat.route.preemptable = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Output and spare registers
  // ===========================================================================

  // A frame end can need two words in one cycle. The second waits in the spare
  // register. Only a frame whose carry is not empty makes two, and its carry
  // began with a fragment end that made none, so the spare has drained by the
  // next such end.
  logic       out_valid_q;
  join_item_t out_q;
  logic       spare_valid_q;
  join_item_t spare_q;
  logic       out_valid_d;
  join_item_t out_d;
  logic       spare_valid_d;
  join_item_t spare_d;
  logic       spare_over;

  always_comb begin
    out_valid_d   = 1'b0;
    out_d         = new_item[0];
    spare_valid_d = 1'b0;
    spare_d       = new_item[1];
    spare_over    = 1'b0;
    if (spare_valid_q) begin
      out_valid_d   = 1'b1;
      out_d         = spare_q;
      spare_valid_d = new_valid[0];
      spare_d       = new_item[0];
      spare_over    = new_valid[1];
    end else begin
      out_valid_d   = new_valid[0];
      spare_valid_d = new_valid[1];
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      carry_bytes_q <= '0;
      open_q        <= 1'b0;
      sent_q        <= 1'b0;
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (!link_up_i) begin
      carry_bytes_q <= '0;
      open_q        <= 1'b0;
      sent_q        <= 1'b0;
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      carry_bytes_q <= carry_bytes_d;
      open_q        <= open_d;
      sent_q        <= sent_d;
      out_valid_q   <= out_valid_d;
      spare_valid_q <= spare_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    carry_q <= carry_d;
    out_q   <= out_d;
    spare_q <= spare_d;
  end

  assign beat_valid_o = out_valid_q;
  assign beat_o       = out_q.beat;
  assign rest_o       = out_q.rest;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_NEVER(SpareOverrun, spare_over, clk_i, rst_n_i)
  `SL_ASSERT(CarryBelowWord, carry_bytes_q < FullWord, clk_i, rst_n_i)
  `SL_ASSERT(AppendOnlyOpen, pre_word && in_beat.frag.append |-> open_q, clk_i, rst_n_i)
  `SL_ASSERT(OpenHasSent, open_q |-> sent_q, clk_i, rst_n_i)
  `SL_ASSERT(StartClosesOpen, pre_word && frame_start |-> !open_q || closing, clk_i, rst_n_i)
  `SL_ASSERT(
      NonLastFull,
      out_valid_q && out_q.beat.route.to_cell && !out_q.beat.last |-> (out_q.beat.nbytes == FullWord),
      clk_i, rst_n_i)
  `SL_ASSERT(OutBytesRange, out_valid_q |-> (out_q.beat.nbytes <= FullWord), clk_i, rst_n_i)

endmodule
