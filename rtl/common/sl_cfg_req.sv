// =============================================================================
// sl_cfg_req.sv: registered configuration request of a unit
// =============================================================================

`include "sl_assert.svh"

module sl_cfg_req
  import sl_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_n_i,
    input  sl_cfg_req_t cfg_req_i,
    input  logic        done_i,
    output sl_cfg_req_t req_o
);

  sl_cfg_req_t req_q;

  // The bus holds a request until done and lowers it in the cycle after, so
  // the valid seen in the cycle of done is dropped
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      req_q <= '0;
    end else begin
      req_q <= '{
          valid: cfg_req_i.valid && !done_i,
          write: cfg_req_i.write,
          addr: cfg_req_i.addr,
          wdata: cfg_req_i.wdata
      };
    end
  end

  assign req_o = req_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_NEVER(a_done_no_req, done_i && !cfg_req_i.valid, clk_i, rst_n_i)
  `SL_ASSERT(a_req_stable, cfg_req_i.valid && !done_i |=> cfg_req_i.valid && $stable(cfg_req_i),
             clk_i, rst_n_i)
  `SL_ASSERT(a_done_dropped, done_i |=> !req_q.valid, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_valid_known, req_q.valid, clk_i, rst_n_i)

endmodule
