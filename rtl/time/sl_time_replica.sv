// =============================================================================
// sl_time_replica.sv: port-domain copy of core time
// =============================================================================

`include "sl_assert.svh"

module sl_time_replica
  import sl_pkg::*;
(
    // Core domain
    input  logic         clk_core_i,
    input  logic         rst_core_n_i,
    input  sl_time_ctl_t ctl_i,
    output logic         locked_o,
    // Port domain
    input  logic         clk_port_i,
    input  logic         rst_port_n_i,
    output sl_tstamp_t   time_o
);

  assign time_o   = '0;
  assign locked_o = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{clk_core_i, rst_core_n_i, ctl_i, clk_port_i, rst_port_n_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
