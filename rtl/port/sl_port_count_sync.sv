// =============================================================================
// sl_port_count_sync.sv: event count into another clock domain
// =============================================================================

module sl_port_count_sync #(
    parameter int unsigned Width  = 4,
    // One stage more than the crossings' link synchronizers by default, so the
    // destination sees a port go down no later than the jump of the count that
    // the port's reset makes
    parameter int unsigned Stages = 3
) (
    input  logic             src_clk_i,
    input  logic             src_rst_n_i,
    input  logic             inc_i,
    input  logic             dst_clk_i,
    input  logic             dst_rst_n_i,
    output logic [Width-1:0] count_o
);

  `include "sl_assert.svh"

  // ===========================================================================
  // Source count
  // ===========================================================================

  logic [Width-1:0] count_q;
  logic [Width-1:0] count_next;
  logic [Width-1:0] gray_q;

  assign count_next = count_q + Width'(inc_i);

  always_ff @(posedge src_clk_i or negedge src_rst_n_i) begin
    if (!src_rst_n_i) begin
      count_q <= '0;
      gray_q  <= '0;
    end else begin
      count_q <= count_next;
      gray_q  <= count_next ^ (count_next >> 1);
    end
  end

  // ===========================================================================
  // Destination
  // ===========================================================================

  sl_gray_sync #(
      .Width (Width),
      .Stages(Stages)
  ) u_gray_sync (
      .clk_i  (dst_clk_i),
      .rst_n_i(dst_rst_n_i),
      .gray_i (gray_q),
      .count_o(count_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(GrayStep, ##1 $onehot0(gray_q ^ $past(gray_q)), src_clk_i, src_rst_n_i)
  `SL_ASSERT_KNOWN(CountKnown, count_o, dst_clk_i, dst_rst_n_i)

  if (Width < 2) begin : g_width_check
    $error("sl_port_count_sync needs a count of at least two bits");
  end

  if (Stages < 3) begin : g_stages_check
    $error("sl_port_count_sync needs at least three synchronizer stages");
  end

endmodule
