// =============================================================================
// sl_time_add.sv: carry-select adder for the wide time sums
// =============================================================================

// Each piece above the first is summed for every carry it can take, and the
// carry of the piece below picks one, so no carry chain is longer than a piece.
// The carry in and each carry out lie in 0 to 2.
module sl_time_add #(
    parameter int unsigned Width  = 48,
    parameter int unsigned PieceW = 16
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic [      1:0] carry_i,
    output logic [Width-1:0] sum_o,
    output logic [      1:0] carry_o
);

  localparam int unsigned NumPieces = (Width + PieceW - 1) / PieceW;

  logic [1:0] carry[NumPieces+1];

  assign carry[0] = carry_i;

  for (genvar p = 0; p < NumPieces; p++) begin : g_piece
    localparam int unsigned Low = p * PieceW;
    localparam int unsigned Bits = (Width - Low < PieceW) ? Width - Low : PieceW;

    logic [Bits+1:0] sum  [3];
    logic [Bits+1:0] pick;

    for (genvar c = 0; c < 3; c++) begin : g_carry
      assign sum[c] = (Bits + 2)'(a_i[Low+:Bits]) + (Bits + 2)'(b_i[Low+:Bits]) + (Bits + 2)'(c);
    end

    assign pick             = (carry[p] == 2'd0) ? sum[0] : (carry[p] == 2'd1) ? sum[1] : sum[2];

    assign sum_o[Low+:Bits] = pick[Bits-1:0];
    assign carry[p+1]       = pick[Bits+1:Bits];
  end

  assign carry_o = carry[NumPieces];

  // Parameter check
  if (PieceW < 2) begin : g_piece_check
    $error("sl_time_add needs pieces of at least two bits");
  end

endmodule
