// =============================================================================
// sl_estop_lane.sv: ring read lane shared by two egresses
// =============================================================================

`include "sl_assert.svh"

module sl_estop_lane
  import sl_pkg::*;
  import sl_estop_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_n_i,
    input  logic                       phase_i,
    input  sl_estop_word_t             ring_i     [NumSrc][RingWords],
    input  logic           [      1:0] claim_i,
    input  logic           [      1:0] want_i,
    input  logic           [ SrcW-1:0] src_i      [     2],
    input  logic           [RingW-1:0] addr_i     [     2],
    input  logic           [      1:0] end_i,
    output logic           [      1:0] grant_o,
    output logic                       word_last_o,
    input  logic           [      1:0] issue_i,
    output logic           [      1:0] out_valid_o,
    output sl_estop_word_t             out_o
);

  // ===========================================================================
  // Grant
  // ===========================================================================

  // Each egress owns every other cycle and lends it when it has no copy under
  // way. The owner is picked by the claims, which come from the egresses'
  // state, and not by the wants, which wait on the ring's write pointer, so
  // the ring is addressed early in the cycle. A copy that waits for its next
  // word therefore keeps its slot.
  logic [1:0] grant;
  logic       pick;

  assign pick     = claim_i[1] && (phase_i || !claim_i[0]);
  assign grant[0] = want_i[0] && !pick;
  assign grant[1] = want_i[1] && pick;

  // ===========================================================================
  // Read
  // ===========================================================================

  logic           [ SrcW-1:0] src;
  logic           [RingW-1:0] addr;
  sl_estop_word_t             word;

  assign src  = src_i[pick];
  assign addr = addr_i[pick];

  always_comb begin
    word = '0;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (src == SrcW'(s)) begin
        word = ring_i[s][addr];
      end
    end
    if (end_i[pick]) begin
      word = EndWord;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic           valid_q;
  logic           owner_q;
  sl_estop_word_t word_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_q <= 1'b0;
      owner_q <= 1'b0;
    end else begin
      valid_q <= (issue_i != '0);
      owner_q <= pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i != '0) begin
      word_q <= word;
    end
  end

  assign grant_o     = grant;
  assign word_last_o = word.last;
  assign out_valid_o = {valid_q && owner_q, valid_q && !owner_q};
  assign out_o       = word_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(GrantOne, $onehot0(grant), clk_i, rst_n_i)
  `SL_ASSERT(IssueGranted, (issue_i & ~grant) == '0, clk_i, rst_n_i)
  `SL_ASSERT(SourceInRange, grant != '0 && !end_i[pick] |-> 32'(src) < NumSrc, clk_i, rst_n_i)

endmodule
