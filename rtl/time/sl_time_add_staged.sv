// =============================================================================
// sl_time_add_staged.sv: wide sum over two edges by pieces
// =============================================================================

`include "sl_assert.svh"

// Each piece is summed with and without a carry at the load, and the carries
// of the pieces pick their sums after it, so the sum is valid one edge after
// the load and stays so until the next load.
module sl_time_add_staged #(
    parameter int unsigned Width  = 80,
    parameter int unsigned PieceW = 20
) (
    input  logic             clk_i,
    input  logic             rst_n_i,
    input  logic             load_i,
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    output logic [Width-1:0] sum_o
);

  localparam int unsigned NumPieces = (Width + PieceW - 1) / PieceW;

  logic carry[NumPieces];

  assign carry[0] = 1'b0;

  for (genvar p = 0; p < NumPieces; p++) begin : g_piece
    localparam int unsigned Low = p * PieceW;
    localparam int unsigned Bits = (Width - Low < PieceW) ? Width - Low : PieceW;

    // The last piece keeps no carry
    localparam int unsigned SumW = (p + 1 < NumPieces) ? Bits + 1 : Bits;

    logic [SumW-1:0] plain_q;
    logic [SumW-1:0] plus_q;

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        plain_q <= '0;
        plus_q  <= '0;
      end else if (load_i) begin
        plain_q <= SumW'(a_i[Low+:Bits]) + SumW'(b_i[Low+:Bits]);
        plus_q  <= SumW'(a_i[Low+:Bits]) + SumW'(b_i[Low+:Bits]) + SumW'(1);
      end
    end

    assign sum_o[Low+:Bits] = carry[p] ? plus_q[Bits-1:0] : plain_q[Bits-1:0];

    if (p + 1 < NumPieces) begin : g_carry
      assign carry[p+1] = carry[p] ? plus_q[Bits] : plain_q[Bits];
    end
  end

  // Parameter check
  if (PieceW < 2) begin : g_piece_check
    $error("sl_time_add_staged needs pieces of at least two bits");
  end

  `SL_ASSERT_KNOWN(LoadKnown, load_i, clk_i, rst_n_i)

endmodule
