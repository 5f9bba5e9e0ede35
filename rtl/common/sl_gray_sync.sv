// =============================================================================
// sl_gray_sync.sv: Gray-coded count into another clock domain
// =============================================================================

module sl_gray_sync #(
    parameter int unsigned Width  = 4,
    parameter int unsigned Stages = 2
) (
    input  logic             clk_i,
    input  logic             rst_n_i,
    input  logic [Width-1:0] gray_i,
    output logic [Width-1:0] count_o
);

  // ===========================================================================
  // Synchronizers
  // ===========================================================================

  // The source changes one bit at a time, so each bit is synchronized alone
  logic [Width-1:0] gray_sync;

  for (genvar b = 0; b < Width; b++) begin : g_sync
    sl_sync #(
        .Stages(Stages)
    ) u_sync (
        .clk_i  (clk_i),
        .rst_n_i(rst_n_i),
        .d_i    (gray_i[b]),
        .q_o    (gray_sync[b])
    );
  end

  // ===========================================================================
  // Gray to binary
  // ===========================================================================

  always_comb begin
    count_o[Width-1] = gray_sync[Width-1];
    for (int b = Width - 2; b >= 0; b--) begin
      count_o[b] = count_o[b+1] ^ gray_sync[b];
    end
  end

  // Parameter check
  if (Width < 2) begin : g_width_check
    $error("sl_gray_sync needs a count of at least two bits");
  end

endmodule
