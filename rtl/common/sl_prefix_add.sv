// =============================================================================
// sl_prefix_add.sv: sum with carries from a prefix tree
// =============================================================================

// Synthesis builds a + b as one ripple chain through every bit, so the carries
// are formed here by a Kogge-Stone tree of log2(Width) levels instead.
module sl_prefix_add #(
    parameter int unsigned Width = 32
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic             carry_i,
    output logic [Width-1:0] sum_o,
    output logic             carry_o
);

  localparam int unsigned Levels = $clog2(Width);

  logic [ Width-1:0]            half;
  logic [  Levels:0][Width-1:0] gen;
  logic [Levels-1:0][Width-1:0] prop;

  // Bit terms, the carry in folded into bit 0
  assign half    = a_i ^ b_i;
  assign gen[0]  = (a_i & b_i) | {{(Width - 1) {1'b0}}, half[0] & carry_i};
  assign prop[0] = half;

  // Prefix levels
  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Span = 1 << level;

    for (genvar i = 0; i < Width; i++) begin : g_bit
      if (i >= Span) begin : g_join
        assign gen[level+1][i] = gen[level][i] | (prop[level][i] & gen[level][i-Span]);
      end else begin : g_pass
        assign gen[level+1][i] = gen[level][i];
      end

      // The last level needs no propagate term
      if (level + 1 < Levels) begin : g_prop
        if (i >= Span) begin : g_join
          assign prop[level+1][i] = prop[level][i] & prop[level][i-Span];
        end else begin : g_pass
          assign prop[level+1][i] = prop[level][i];
        end
      end
    end
  end

  // Sum bits
  assign sum_o   = half ^ {gen[Levels][Width-2:0], carry_i};
  assign carry_o = gen[Levels][Width-1];

  // Parameter check
  if (Width < 2) begin : g_width_check
    $error("sl_prefix_add needs at least two bits");
  end

endmodule
