// =============================================================================
// tb_cls_arb_wait.sv: progress checker of the header arbitration
// =============================================================================

// Counts, per port, the consecutive cycles in which its header is offered and
// the port may be granted on an open lane, yet is not taken. The count must
// stay within WaitLimit, the bound that the formal proof establishes.
module tb_cls_arb_wait #(
    parameter int unsigned NumPorts  = 4,
    parameter int unsigned WaitLimit = 1
) (
    input logic                clk_i,
    input logic                rst_n_i,
    input logic [NumPorts-1:0] offered_i,
    input logic [NumPorts-1:0] open_i,
    input logic [NumPorts-1:0] taken_i
);

  localparam int unsigned WaitW = $clog2(WaitLimit + 2);

  logic [WaitW-1:0] wait_q[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        wait_q[p] <= '0;
      end else if (!offered_i[p] || !open_i[p] || taken_i[p]) begin
        wait_q[p] <= '0;
      end else if (wait_q[p] != '1) begin
        wait_q[p] <= wait_q[p] + 1'b1;
      end
    end

`ifdef FORMAL
    always_comb begin
      if (rst_n_i) begin
        assert (wait_q[p] <= WaitW'(WaitLimit));
      end
    end
`else
    WaitBound :
    assert property (@(posedge clk_i) disable iff (!rst_n_i) wait_q[p] <= WaitW'(WaitLimit))
    else $error("assertion WaitBound failed for port %0d", p);
`endif
  end

endmodule
