// =============================================================================
// sl_cdc_link.sv: one side of a crossing's link handshake
// =============================================================================

`include "sl_assert.svh"

module sl_cdc_link #(
    parameter int unsigned Stages     = 2,
    parameter int unsigned HoldStages = 2
) (
    input  logic clk_i,
    input  logic rst_n_i,
    input  logic peer_rst_n_i,
    input  logic peer_link_i,
    output logic link_o,
    output logic connected_o
);

  logic                  link_rst_in_n;
  logic                  link_rst_n;
  logic                  link_q;
  logic                  link_self;
  logic                  link_peer;
  logic [HoldStages-1:0] hold_q;

  // Link flag
  assign link_rst_in_n = rst_n_i & peer_rst_n_i;

  sl_reset_sync u_link_rst (
      .clk_i  (clk_i),
      .rst_n_i(link_rst_in_n),
      .rst_n_o(link_rst_n)
  );

  always_ff @(posedge clk_i or negedge link_rst_n) begin
    if (!link_rst_n) begin
      link_q <= 1'b0;
    end else if (!link_self) begin
      link_q <= 1'b1;
    end
  end

  sl_sync #(
      .Stages(Stages)
  ) u_link_self (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .d_i    (link_q),
      .q_o    (link_self)
  );

  sl_sync #(
      .Stages(Stages)
  ) u_link_peer (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .d_i    (peer_link_i),
      .q_o    (link_peer)
  );

  // Peer link hold
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      hold_q <= '0;
    end else begin
      hold_q <= {hold_q[HoldStages-2:0], link_peer};
    end
  end

  assign link_o      = link_q;
  assign connected_o = link_self & link_peer & hold_q[HoldStages-1];

  `SL_ASSERT_KNOWN(ConnectedKnown, connected_o, clk_i, rst_n_i)

endmodule
