// =============================================================================
// sl_tb_pkg.sv: testbench classes
// =============================================================================

// Class arithmetic mixes int, longint and field widths on purpose, and a few
// member names match C++ words that Verilator renames anyway.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off SYMRSVDWORD */
package sl_tb_pkg;
  import sl_pkg::*;

  `include "sl_tb_frame.svh"
  `include "sl_tb_coverage.svh"
  `include "sl_tb_regs.svh"
  `include "sl_tb_time.svh"
  `include "sl_tb_seq.svh"
  `include "sl_tb_gates.svh"
  `include "sl_tb_xgmii_driver.svh"
  `include "sl_tb_xgmii_monitor.svh"
  `include "sl_tb_estop.svh"
  `include "sl_tb_watchdog.svh"
  `include "sl_tb_axil_master.svh"
  `include "sl_tb_model.svh"
  `include "sl_tb_scoreboard.svh"
  `include "sl_tb_env.svh"
  `include "sl_tb_tests.svh"
  `include "sl_tb_tests_balance.svh"
  `include "sl_tb_tests_tsn.svh"
  `include "sl_tb_tests_spec.svh"
  `include "sl_tb_tests_rx.svh"
  `include "sl_tb_tests_mend.svh"
  `include "sl_tb_tests_order.svh"
  `include "sl_tb_tests_class.svh"
endpackage
/* verilator lint_on SYMRSVDWORD */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
