// =============================================================================
// sl_sync.sv: multi-flop synchronizer for one bit
// =============================================================================

module sl_sync #(
    parameter int unsigned Stages = 2,
    parameter logic ResetValue = 1'b0
) (
    input  logic clk_i,
    input  logic rst_n_i,
    input  logic d_i,
    output logic q_o
);

  logic [Stages-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      stage_q <= {Stages{ResetValue}};
    end else begin
      stage_q <= {stage_q[Stages-2:0], d_i};
    end
  end

  assign q_o = stage_q[Stages-1];

  // Parameter check
  if (Stages < 2) begin : g_stages_check
    $error("sl_sync needs at least two stages");
  end

endmodule
