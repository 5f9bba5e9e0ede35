// =============================================================================
// sl_estop.sv: emergency-stop path through the core
// =============================================================================

`include "sl_assert.svh"

module sl_estop
  import sl_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_n_i,
    input  logic           [ NumPorts-1:0] port_up_i,
    input  logic           [ NumPorts-1:0] mask_i,
    // Stop words from the ingress crossings
    input  logic           [ NumPorts-1:0] in_valid_i,
    input  sl_estop_word_t                 in_i          [NumPorts],
    output logic           [ NumPorts-1:0] in_ready_o,
    // Stop words toward the egress crossings
    output logic           [ NumPorts-1:0] out_valid_o,
    output sl_estop_word_t                 out_o         [NumPorts],
    input  logic           [ NumPorts-1:0] out_ready_i,
    input  logic           [ FifoCntW-1:0] out_free_i    [NumPorts],
    // Injected stops
    input  logic                           inj_valid_i,
    input  sl_estop_inj_t                  inj_i,
    output logic                           inj_ready_o,
    // A stop frame ended on an ingress port
    output logic                           rx_event_o,
    input  sl_cfg_req_t                    cfg_req_i,
    output sl_cfg_rsp_t                    cfg_rsp_o
);

  // Until the path is built, one port is drained per cycle, lowest first, and
  // every frame is counted once
  logic [NumPorts-1:0] grant;

  always_comb begin
    grant = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (in_valid_i[p] && grant == '0) begin
        grant[p] = 1'b1;
      end
    end
  end

  assign in_ready_o = grant;

  always_comb begin
    rx_event_o = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (grant[p] && in_i[p].last) begin
        rx_event_o = 1'b1;
      end
    end
  end

  assign out_valid_o = '0;
  for (genvar p = 0; p < NumPorts; p++) begin : g_out
    assign out_o[p] = '0;
  end
  assign inj_ready_o = 1'b0;
  assign cfg_rsp_o   = '{done: cfg_req_i.valid, err: 1'b1, rdata: '0};

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{clk_i, rst_n_i, port_up_i, mask_i, out_ready_i, out_free_i[0], inj_valid_i,
                    inj_i, cfg_req_i};
  /* verilator lint_on UNUSEDSIGNAL */

  `SL_ASSERT(GrantOnehot, $onehot0(grant), clk_i, rst_n_i)

endmodule
