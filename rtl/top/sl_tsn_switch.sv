// =============================================================================
// sl_tsn_switch.sv: eight-port time-sensitive Ethernet switch
// =============================================================================

`include "sl_assert.svh"

module sl_tsn_switch
  import sl_pkg::*;
(
    input  logic                          clk_core_i,
    input  logic                          rst_core_n_i,
    input  logic         [  NumPorts-1:0] port_clk_i,
    input  logic         [  NumPorts-1:0] port_rst_n_i,
    input  logic         [XgmiiDataW-1:0] xgmii_rxd_i     [NumPorts],
    input  logic         [ XgmiiCtlW-1:0] xgmii_rxc_i     [NumPorts],
    output logic         [XgmiiDataW-1:0] xgmii_txd_o     [NumPorts],
    output logic         [ XgmiiCtlW-1:0] xgmii_txc_o     [NumPorts],
    input  logic         [  AxiAddrW-1:0] s_axil_awaddr_i,
    input  logic         [           2:0] s_axil_awprot_i,
    input  logic                          s_axil_awvalid_i,
    output logic                          s_axil_awready_o,
    input  logic         [          31:0] s_axil_wdata_i,
    input  logic         [           3:0] s_axil_wstrb_i,
    input  logic                          s_axil_wvalid_i,
    output logic                          s_axil_wready_o,
    output logic         [           1:0] s_axil_bresp_o,
    output logic                          s_axil_bvalid_o,
    input  logic                          s_axil_bready_i,
    input  logic         [  AxiAddrW-1:0] s_axil_araddr_i,
    input  logic         [           2:0] s_axil_arprot_i,
    input  logic                          s_axil_arvalid_i,
    output logic                          s_axil_arready_o,
    output logic         [          31:0] s_axil_rdata_o,
    output logic         [           1:0] s_axil_rresp_o,
    output logic                          s_axil_rvalid_o,
    input  logic                          s_axil_rready_i,
    input  sl_time_t                      ptp_time_i,
    input  logic                          ptp_time_valid_i,
    output logic                          irq_o,
    output logic                          wd_event_valid_o,
    output sl_wd_event_t                  wd_event_o,
    output logic                          wd_alarm_o,
    output logic         [NumStreams-1:0] wd_missing_o
);

  // ===========================================================================
  // Core reset
  // ===========================================================================

  logic rst_n;

  sl_reset_sync u_core_reset (
      .clk_i  (clk_core_i),
      .rst_n_i(rst_core_n_i),
      .rst_n_o(rst_n)
  );

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  sl_cfg_req_t                     cfg_req         [NumCfgTargets];
  sl_cfg_rsp_t                     cfg_rsp         [NumCfgTargets];
  sl_port_cfg_t                    port_cfg;
  logic            [ NumPorts-1:0] estop_mask;
  logic            [         31:0] rearm_thresh;
  logic            [ NumPorts-1:0] port_up;
  sl_time_ctl_t                    time_ctl;
  sl_time_epochs_t                 time_epochs;
  logic            [ NumPorts-1:0] time_locked;
  logic            [FrameNumW-1:0] sfd_count       [     NumPorts];
  logic            [ NumPorts-1:0] underrun;
  sl_sent_count_t                  tx_sent_count   [       NumCtx];
  logic            [  TxSentW-1:0] tx_sent_frames  [     NumPorts];
  logic            [       LenW:0] tx_sent_bytes   [     NumPorts];
  logic            [  TxLostW-1:0] tx_lost         [     NumPorts];
  logic            [ NumPorts-1:0] rx_refused;
  logic            [ NumPorts-1:0] rx_lost;

  logic            [ NumPorts-1:0] estop_out_valid;
  sl_estop_word_t                  estop_out       [     NumPorts];
  logic            [ NumPorts-1:0] estop_out_ready;
  logic            [ FifoCntW-1:0] estop_out_free  [     NumPorts];
  logic                            estop_rx_event;
  logic                            inj_valid;
  sl_estop_inj_t                   inj;
  logic                            inj_ready;

  logic            [          1:0] jq_valid;
  sl_wd_judge_t                    jq              [            2];
  sl_wd_verdict_t                  jv              [            2];
  logic                            oc_valid;
  sl_wd_outcome_t                  oc;
  logic                            irq_wd_missing;
  logic                            irq_wd_alarm;
  logic                            irq_evlog_ovf;

  logic            [ NumPorts-1:0] hdr_valid;
  sl_hdr_rec_t                     hdr             [     NumPorts];
  logic            [ NumPorts-1:0] hdr_ready;
  logic            [ NumPorts-1:0] cell_valid;
  sl_rx_cell_t                     rx_cell         [     NumPorts];
  logic            [ NumPorts-1:0] cell_ready;
  logic            [ NumPorts-1:0] estop_in_valid;
  sl_estop_word_t                  estop_in        [     NumPorts];
  logic            [ NumPorts-1:0] estop_in_ready;

  logic            [          1:0] res_valid;
  sl_cls_out_t                     res             [            2];
  logic            [          1:0] res_ready;
  logic                            install_err;

  logic                            done_valid;
  sl_frame_done_t                  done;
  logic                            done_ready;
  logic                            refset_valid;
  logic            [    CellW-1:0] refset_head;
  logic            [      PortW:0] refset_count;
  logic                            free_valid;
  sl_free_req_t                    free_req;
  logic                            free_ready;
  logic            [ NumPorts-1:0] rd_start_valid;
  sl_rd_start_t                    rd_start        [     NumPorts];
  logic            [   NumCtx-1:0] rd_idle;
  logic                            rd_done_valid;
  sl_rd_done_t                     rd_done;
  logic            [   NumCtx-1:0] eg_valid;
  sl_tx_cell_t                     eg_cell         [       NumCtx];
  logic            [   NumCtx-1:0] eg_ready;
  logic            [ FifoCntW-1:0] eg_free         [       NumCtx];
  logic            [   NumCtx-1:0] tx_want;
  logic            [ CellCntW-1:0] free_count;

  logic            [NumQueues-1:0] q_nonempty      [     NumPorts];
  logic            [     LenW-1:0] q_head_len      [     NumPorts] [NumQueues];
  logic            [ NumPorts-1:0] deq_valid;
  logic            [   QueueW-1:0] deq_queue       [     NumPorts];
  logic            [ NumPorts-1:0] deq_preemptable;
  logic            [ NumPorts-1:0] hold;

  logic            [   NumIrq-1:0] irq_event;

  // ===========================================================================
  // Core time
  // ===========================================================================

  sl_time_core u_time_core (
      .clk_i           (clk_core_i),
      .rst_n_i         (rst_n),
      .ptp_time_i      (ptp_time_i),
      .ptp_time_valid_i(ptp_time_valid_i),
      .ctl_o           (time_ctl),
      .epochs_o        (time_epochs)
  );

  // ===========================================================================
  // Ports
  // ===========================================================================

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic           [NumClasses-1:0] port_eg_valid;
    sl_tx_cell_t                     port_eg_cell  [NumClasses];
    logic           [NumClasses-1:0] port_eg_ready;
    logic           [  FifoCntW-1:0] port_eg_free  [NumClasses];
    sl_sent_count_t                  port_sent     [NumClasses];

    for (genvar c = 0; c < NumClasses; c++) begin : g_class
      assign port_eg_valid[c]              = eg_valid[NumClasses*p+c];
      assign port_eg_cell[c]               = eg_cell[NumClasses*p+c];
      assign eg_ready[NumClasses*p+c]      = port_eg_ready[c];
      assign eg_free[NumClasses*p+c]       = port_eg_free[c];
      assign tx_sent_count[NumClasses*p+c] = port_sent[c];
    end

    sl_port u_port (
        .clk_core_i       (clk_core_i),
        .rst_core_n_i     (rst_n),
        .cfg_i            (port_cfg),
        .port_up_o        (port_up[p]),
        .hdr_valid_o      (hdr_valid[p]),
        .hdr_o            (hdr[p]),
        .hdr_ready_i      (hdr_ready[p]),
        .cell_valid_o     (cell_valid[p]),
        .cell_o           (rx_cell[p]),
        .cell_ready_i     (cell_ready[p]),
        .estop_in_valid_o (estop_in_valid[p]),
        .estop_in_o       (estop_in[p]),
        .estop_in_ready_i (estop_in_ready[p]),
        .eg_valid_i       (port_eg_valid),
        .eg_cell_i        (port_eg_cell),
        .eg_ready_o       (port_eg_ready),
        .eg_free_o        (port_eg_free),
        .estop_out_valid_i(estop_out_valid[p]),
        .estop_out_i      (estop_out[p]),
        .estop_out_ready_o(estop_out_ready[p]),
        .estop_out_free_o (estop_out_free[p]),
        .hold_i           (hold[p]),
        .time_ctl_i       (time_ctl),
        .time_locked_o    (time_locked[p]),
        .sfd_count_o      (sfd_count[p]),
        .underrun_o       (underrun[p]),
        .tx_want_o        (tx_want[NumClasses*p+:NumClasses]),
        .tx_sent_count_o  (port_sent),
        .tx_sent_frames_o (tx_sent_frames[p]),
        .tx_sent_bytes_o  (tx_sent_bytes[p]),
        .tx_lost_o        (tx_lost[p]),
        .rx_refused_o     (rx_refused[p]),
        .rx_lost_o        (rx_lost[p]),
        .clk_port_i       (port_clk_i[p]),
        .rst_port_n_i     (port_rst_n_i[p]),
        .xgmii_rxd_i      (xgmii_rxd_i[p]),
        .xgmii_rxc_i      (xgmii_rxc_i[p]),
        .xgmii_txd_o      (xgmii_txd_o[p]),
        .xgmii_txc_o      (xgmii_txc_o[p])
    );
  end

  // ===========================================================================
  // Classifier
  // ===========================================================================

  sl_classifier u_classifier (
      .clk_i        (clk_core_i),
      .rst_n_i      (rst_n),
      .port_up_i    (port_up),
      .hdr_valid_i  (hdr_valid),
      .hdr_i        (hdr),
      .hdr_ready_o  (hdr_ready),
      .res_valid_o  (res_valid),
      .res_o        (res),
      .res_ready_i  (res_ready),
      .cfg_req_i    (cfg_req[CfgTgtClassifier]),
      .cfg_rsp_o    (cfg_rsp[CfgTgtClassifier]),
      .install_err_o(install_err),
      .jq_valid_o   (jq_valid),
      .jq_o         (jq),
      .jv_i         (jv)
  );

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  sl_watchdog u_watchdog (
      .clk_i           (clk_core_i),
      .rst_n_i         (rst_n),
      .ptp_time_i      (ptp_time_i),
      .ptp_time_valid_i(ptp_time_valid_i),
      .epochs_i        (time_epochs),
      .rearm_thresh_i  (rearm_thresh),
      .port_up_i       (port_up),
      .sfd_count_i     (sfd_count),
      .jq_valid_i      (jq_valid),
      .jq_i            (jq),
      .jv_o            (jv),
      .oc_valid_i      (oc_valid),
      .oc_i            (oc),
      .event_valid_o   (wd_event_valid_o),
      .event_o         (wd_event_o),
      .alarm_o         (wd_alarm_o),
      .missing_o       (wd_missing_o),
      .inj_valid_o     (inj_valid),
      .inj_o           (inj),
      .inj_ready_i     (inj_ready),
      .irq_missing_o   (irq_wd_missing),
      .irq_alarm_o     (irq_wd_alarm),
      .irq_evlog_ovf_o (irq_evlog_ovf),
      .cfg_req_i       (cfg_req[CfgTgtWatchdog]),
      .cfg_rsp_o       (cfg_rsp[CfgTgtWatchdog])
  );

  // ===========================================================================
  // Emergency-stop path
  // ===========================================================================

  sl_estop u_estop (
      .clk_i      (clk_core_i),
      .rst_n_i    (rst_n),
      .port_up_i  (port_up),
      .mask_i     (estop_mask),
      .in_valid_i (estop_in_valid),
      .in_i       (estop_in),
      .in_ready_o (estop_in_ready),
      .out_valid_o(estop_out_valid),
      .out_o      (estop_out),
      .out_ready_i(estop_out_ready),
      .out_free_i (estop_out_free),
      .inj_valid_i(inj_valid),
      .inj_i      (inj),
      .inj_ready_o(inj_ready),
      .rx_event_o (estop_rx_event),
      .cfg_req_i  (cfg_req[CfgTgtEstop]),
      .cfg_rsp_o  (cfg_rsp[CfgTgtEstop])
  );

  // ===========================================================================
  // Buffer manager
  // ===========================================================================

  sl_buffer u_buffer (
      .clk_i           (clk_core_i),
      .rst_n_i         (rst_n),
      .port_up_i       (port_up),
      .cell_valid_i    (cell_valid),
      .cell_i          (rx_cell),
      .cell_ready_o    (cell_ready),
      .done_valid_o    (done_valid),
      .done_o          (done),
      .done_ready_i    (done_ready),
      .refset_valid_i  (refset_valid),
      .refset_head_i   (refset_head),
      .refset_count_i  (refset_count),
      .free_valid_i    (free_valid),
      .free_i          (free_req),
      .free_ready_o    (free_ready),
      .rd_start_valid_i(rd_start_valid),
      .rd_start_i      (rd_start),
      .rd_idle_o       (rd_idle),
      .rd_done_valid_o (rd_done_valid),
      .rd_done_o       (rd_done),
      .eg_valid_o      (eg_valid),
      .eg_cell_o       (eg_cell),
      .eg_ready_i      (eg_ready),
      .eg_free_i       (eg_free),
      .eg_want_i       (tx_want),
      .free_count_o    (free_count)
  );

  // ===========================================================================
  // Queue manager
  // ===========================================================================

  sl_queue_mgr u_queue_mgr (
      .clk_i            (clk_core_i),
      .rst_n_i          (rst_n),
      .port_up_i        (port_up),
      .res_valid_i      (res_valid),
      .res_i            (res),
      .res_ready_o      (res_ready),
      .done_valid_i     (done_valid),
      .done_i           (done),
      .done_ready_o     (done_ready),
      .refset_valid_o   (refset_valid),
      .refset_head_o    (refset_head),
      .refset_count_o   (refset_count),
      .free_valid_o     (free_valid),
      .free_o           (free_req),
      .free_ready_i     (free_ready),
      .rd_done_valid_i  (rd_done_valid),
      .rd_done_i        (rd_done),
      .tx_frames_i      (tx_sent_frames),
      .tx_bytes_i       (tx_sent_bytes),
      .tx_lost_i        (tx_lost),
      .rx_refused_i     (rx_refused),
      .rx_lost_i        (rx_lost),
      .q_nonempty_o     (q_nonempty),
      .q_head_len_o     (q_head_len),
      .deq_valid_i      (deq_valid),
      .deq_queue_i      (deq_queue),
      .deq_preemptable_i(deq_preemptable),
      .rd_start_valid_o (rd_start_valid),
      .rd_start_o       (rd_start),
      .cfg_req_i        (cfg_req[CfgTgtQueueMgr]),
      .cfg_rsp_o        (cfg_rsp[CfgTgtQueueMgr]),
      .seq_cfg_req_i    (cfg_req[CfgTgtSeq]),
      .seq_cfg_rsp_o    (cfg_rsp[CfgTgtSeq]),
      .oc_valid_o       (oc_valid),
      .oc_o             (oc)
  );

  // ===========================================================================
  // Egress scheduler
  // ===========================================================================

  sl_egress_sched u_egress_sched (
      .clk_i            (clk_core_i),
      .rst_n_i          (rst_n),
      .port_up_i        (port_up),
      .time_i           (ptp_time_i),
      .q_nonempty_i     (q_nonempty),
      .q_head_len_i     (q_head_len),
      .rd_idle_i        (rd_idle),
      .eg_free_i        (eg_free),
      .deq_valid_o      (deq_valid),
      .deq_queue_o      (deq_queue),
      .deq_preemptable_o(deq_preemptable),
      .rd_start_valid_i (rd_start_valid),
      .rd_start_i       (rd_start),
      .sent_count_i     (tx_sent_count),
      .hold_o           (hold),
      .cfg_req_i        (cfg_req[CfgTgtSched]),
      .cfg_rsp_o        (cfg_rsp[CfgTgtSched])
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  sl_regs u_regs (
      .clk_i           (clk_core_i),
      .rst_n_i         (rst_n),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .cfg_req_o       (cfg_req),
      .cfg_rsp_i       (cfg_rsp),
      .port_cfg_o      (port_cfg),
      .estop_mask_o    (estop_mask),
      .rearm_thresh_o  (rearm_thresh),
      .free_count_i    (free_count),
      .port_up_i       (port_up),
      .time_locked_i   (time_locked),
      .time_epoch_i    (time_epochs.epoch),
      .irq_event_i     (irq_event),
      .estop_received_i(estop_rx_event),
      .irq_o           (irq_o)
  );

  // ===========================================================================
  // Interrupt events
  // ===========================================================================

  logic [NumPorts-1:0] port_up_q;

  always_ff @(posedge clk_core_i or negedge rst_n) begin
    if (!rst_n) begin
      port_up_q <= '0;
    end else begin
      port_up_q <= port_up;
    end
  end

  always_comb begin
    irq_event                = '0;
    irq_event[IrqInstallErr] = install_err;
    irq_event[IrqWdMissing]  = irq_wd_missing;
    irq_event[IrqWdAlarm]    = irq_wd_alarm;
    irq_event[IrqEvlogOvf]   = irq_evlog_ovf;
    irq_event[IrqEstop]      = estop_rx_event;
    irq_event[IrqPortDown]   = |(port_up_q & ~port_up);
    irq_event[IrqUnderrun]   = |underrun;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_KNOWN(irq_known_a, irq_o, clk_core_i, rst_n)

endmodule
