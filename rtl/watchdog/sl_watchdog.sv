// =============================================================================
// sl_watchdog.sv: stream arrival watchdog
// =============================================================================

`include "sl_assert.svh"

module sl_watchdog
  import sl_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_n_i,
    input  sl_time_t                          ptp_time_i,
    input  logic                              ptp_time_valid_i,
    input  sl_time_epochs_t                   epochs_i,
    input  logic            [           31:0] rearm_thresh_i,
    input  logic            [   NumPorts-1:0] port_up_i,
    input  logic            [  FrameNumW-1:0] rec_count_i     [NumPorts],
    // Judge requests of the two classifier lanes and their verdicts
    input  logic            [            1:0] jq_valid_i,
    input  sl_wd_judge_t                      jq_i            [       2],
    output sl_wd_verdict_t                    jv_o            [       2],
    // Frame outcomes from the enqueue decision
    input  logic                              oc_valid_i,
    input  sl_wd_outcome_t                    oc_i,
    // Events, flags and the injected-stop request
    output logic                              event_valid_o,
    output sl_wd_event_t                      event_o,
    output logic                              alarm_o,
    output logic            [ NumStreams-1:0] missing_o,
    output logic                              inj_valid_o,
    output sl_estop_inj_t                     inj_o,
    input  logic                              inj_ready_i,
    output logic                              irq_missing_o,
    output logic                              irq_alarm_o,
    output logic                              irq_evlog_ovf_o,
    input  sl_cfg_req_t                       cfg_req_i,
    output sl_cfg_rsp_t                       cfg_rsp_o
);

  assign jv_o[0]         = '0;
  assign jv_o[1]         = '0;
  assign event_valid_o   = 1'b0;
  assign event_o         = '0;
  assign alarm_o         = 1'b0;
  assign missing_o       = '0;
  assign inj_valid_o     = 1'b0;
  assign inj_o           = '0;
  assign irq_missing_o   = 1'b0;
  assign irq_alarm_o     = 1'b0;
  assign irq_evlog_ovf_o = 1'b0;
  assign cfg_rsp_o       = '{done: cfg_req_i.valid, err: 1'b1, rdata: '0};

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{clk_i, rst_n_i, ptp_time_i, ptp_time_valid_i, epochs_i, rearm_thresh_i, port_up_i,
                    rec_count_i[0], jq_valid_i, jq_i[0], jq_i[1], oc_valid_i, oc_i, inj_ready_i,
                    cfg_req_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
