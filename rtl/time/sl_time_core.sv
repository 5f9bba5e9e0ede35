// =============================================================================
// sl_time_core.sv: core time tracking for the port replicas
// =============================================================================

`include "sl_assert.svh"

module sl_time_core
  import sl_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_n_i,
    input  sl_time_t        ptp_time_i,
    input  logic            ptp_time_valid_i,
    output sl_time_ctl_t    ctl_o,
    output sl_time_epochs_t epochs_o
);

  assign ctl_o    = '{sample: ptp_time_i, rate: '0, offset: '0, epoch: '0, valid: ptp_time_valid_i};
  assign epochs_o = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{clk_i, rst_n_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
