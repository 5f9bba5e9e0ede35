// =============================================================================
// sl_port_event_sync.sv: port events into the core, one a cycle
// =============================================================================

module sl_port_event_sync #(
    parameter int unsigned Width = 4
) (
    input  logic src_clk_i,
    input  logic src_rst_n_i,
    input  logic event_i,
    input  logic dst_clk_i,
    input  logic dst_rst_n_i,
    input  logic port_up_i,
    output logic event_o
);

  `include "sl_assert.svh"

  // ===========================================================================
  // Event count
  // ===========================================================================

  // The count's synchronizer is one stage deeper than the link's, so the core
  // sees the port go down no later than the jump to 0 that a port reset makes
  logic [Width-1:0] count;
  logic [Width-1:0] ref_q;

  sl_port_count_sync #(
      .Width(Width)
  ) u_count_sync (
      .src_clk_i  (src_clk_i),
      .src_rst_n_i(src_rst_n_i),
      .inc_i      (event_i),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_n_i(dst_rst_n_i),
      .count_o    (count)
  );

  // ===========================================================================
  // Events out
  // ===========================================================================

  // The reference follows the count while the port is down and takes one step
  // a cycle while it is up
  assign event_o = port_up_i && (count != ref_q);

  always_ff @(posedge dst_clk_i or negedge dst_rst_n_i) begin
    if (!dst_rst_n_i) begin
      ref_q <= '0;
    end else if (!port_up_i) begin
      ref_q <= count;
    end else if (event_o) begin
      ref_q <= ref_q + 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(EventWhileUp, event_o |-> port_up_i, dst_clk_i, dst_rst_n_i)
  `SL_ASSERT_KNOWN(EventKnown, event_o, dst_clk_i, dst_rst_n_i)

endmodule
