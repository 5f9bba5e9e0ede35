// =============================================================================
// sl_assert.svh: assertion macros
// =============================================================================

`ifndef SL_ASSERT_SVH
`define SL_ASSERT_SVH

// Concurrent assertions are left out of synthesis, which sees SYNTHESIS.
`ifndef SYNTHESIS

`define SL_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");

`define SL_ASSERT_NEVER(name, expr, clk, rst_n) \
  `SL_ASSERT(name, !(expr), clk, rst_n)

`define SL_ASSERT_KNOWN(name, expr, clk, rst_n) \
  `SL_ASSERT(name, !$isunknown(expr), clk, rst_n)

// A valid that is not taken holds, and its payload with it
`define SL_ASSERT_HANDSHAKE(name, valid, ready, data, clk, rst_n) \
  `SL_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(data), clk, rst_n)

`define SL_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define SL_ASSERT(name, prop, clk, rst_n)
`define SL_ASSERT_NEVER(name, expr, clk, rst_n)
`define SL_ASSERT_KNOWN(name, expr, clk, rst_n)
`define SL_ASSERT_HANDSHAKE(name, valid, ready, data, clk, rst_n)
`define SL_COVER(name, prop, clk, rst_n)

`endif

`endif
