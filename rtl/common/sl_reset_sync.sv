// =============================================================================
// sl_reset_sync.sv: reset synchronizer, asynchronous assert
// =============================================================================

module sl_reset_sync (
    input  logic clk_i,
    input  logic rst_n_i,
    output logic rst_n_o
);

  localparam int unsigned Stages = 2;

  sl_sync #(
      .Stages    (Stages),
      .ResetValue(1'b0)
  ) u_sync (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .d_i    (1'b1),
      .q_o    (rst_n_o)
  );

endmodule
