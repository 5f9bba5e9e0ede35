// =============================================================================
// sl_watchdog.sv: stream arrival watchdog
// =============================================================================

`include "sl_assert.svh"

module sl_watchdog
  import sl_pkg::*;
  import sl_wd_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_n_i,
    input  sl_time_t                         ptp_time_i,
    input  logic                             ptp_time_valid_i,
    input  sl_time_epochs_t                  epochs_i,
    input  logic            [          31:0] rearm_thresh_i,
    input  logic            [  NumPorts-1:0] port_up_i,
    input  logic            [ FrameNumW-1:0] sfd_count_i     [NumPorts],
    // Judge requests of the two classifier lanes and their verdicts
    input  logic            [           1:0] jq_valid_i,
    input  sl_wd_judge_t                     jq_i            [       2],
    output sl_wd_verdict_t                   jv_o            [       2],
    // Frame outcomes from the enqueue decision
    input  logic                             oc_valid_i,
    input  sl_wd_outcome_t                   oc_i,
    // Events, flags and the injected-stop request
    output logic                             event_valid_o,
    output sl_wd_event_t                     event_o,
    output logic                             alarm_o,
    output logic            [NumStreams-1:0] missing_o,
    output logic                             inj_valid_o,
    output sl_estop_inj_t                    inj_o,
    input  logic                             inj_ready_i,
    output logic                             irq_missing_o,
    output logic                             irq_alarm_o,
    output logic                             irq_evlog_ovf_o,
    input  sl_cfg_req_t                      cfg_req_i,
    output sl_cfg_rsp_t                      cfg_rsp_o
);

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  logic                          started;
  logic         [   TimeNsW-1:0] engine_time;
  logic         [   TimeNsW-1:0] gate_time;
  logic                          step;
  logic                          amb_valid;
  logic         [   TimeNsW-1:0] amb_lo;
  logic         [   TimeNsW-1:0] amb_hi;

  logic         [NumStreams-1:0] enable;
  logic         [NumStreams-1:0] critical;
  logic         [   ThreshW-1:0] thresh          [NumStreams];
  logic         [NumStreams-1:0] armed;
  logic         [    WdWinW-1:0] stream_tag      [NumStreams];
  logic                          commit_valid;
  logic         [   StreamW-1:0] commit_stream;
  logic                          commit_enable;
  logic                          clear_valid;
  logic         [   StreamW-1:0] clear_stream;
  logic                          clear_enable;
  sl_wd_sched_t                  commit_sched;

  logic                          win_we;
  logic         [   StreamW-1:0] win_waddr;
  sl_wd_win_t                    win_wdata;

  logic         [           1:0] upd_valid;
  logic         [   StreamW-1:0] upd_stream      [         2];
  logic         [    WdWinW-1:0] upd_tag         [         2];
  logic         [           1:0] taken_valid;
  logic         [     PortW-1:0] taken_port      [         2];
  logic         [           1:0] taken_session;
  logic         [           1:0] lane_ev_valid;
  sl_wd_event_t                  lane_ev         [         2];
  logic         [           3:0] cnt_valid;
  sl_wd_cnt_t                    cnt_step        [         4];
  logic         [  NumPorts-1:0] session;

  logic         [NumStreams-1:0] retire;
  logic         [NumStreams-1:0] svc_rearm;
  logic         [NumStreams-1:0] svc_pending;
  logic         [   StreamW-1:0] svc_stream;
  sl_wd_end_e                    svc_end;
  logic                          svc_drop;
  logic                          ack_valid;
  logic         [NumStreams-1:0] ack_hot;
  logic                          ack_rearm;
  logic         [NumStreams-1:0] missing;
  logic                          any_missing;

  logic                          handoff_valid;
  logic         [   StreamW-1:0] handoff_stream;
  logic         [   TimeNsW-1:0] handoff_close;
  logic                          alloc_next;
  logic                          alloc_valid;
  logic         [   StreamW-1:0] alloc_stream;
  logic         [    WdWinW-1:0] alloc_tag;
  logic         [     PendW-1:0] alloc_pend;
  logic                          alloc_ended;
  logic                          alloc_good;
  logic         [  KeptIdxW-1:0] alloc_index;
  logic                          alloc_stepped;
  logic         [   TimeNsW-1:0] alloc_close;
  logic                          kept_oc_valid;
  logic         [   StreamW-1:0] kept_oc_stream;
  logic         [    WdWinW-1:0] kept_oc_window;
  logic                          kept_oc_good;
  logic                          kept_room;
  logic         [           1:0] kept_flag_valid;
  logic         [   StreamW-1:0] kept_flag_stream[         2];
  logic         [           1:0] kept_flag_ready;
  logic                          late_valid;
  logic         [   StreamW-1:0] late_stream;
  logic         [  KeptIdxW-1:0] late_index;
  logic                          late_good;
  logic                          late_take;
  logic                          late_done;
  logic         [  KeptIdxW-1:0] late_done_index;
  logic         [   TimeNsW-1:0] late_close;

  logic                          arm_ack_valid;
  logic         [   StreamW-1:0] arm_ack_stream;
  logic                          arm_win_req;
  logic         [   StreamW-1:0] arm_win_addr;
  sl_wd_win_t                    arm_win_data;
  logic                          arm_link_valid;
  logic         [   StreamW-1:0] arm_link_stream;
  logic         [   TimeNsW-1:0] arm_link_close;
  logic                          armed_valid;
  logic         [   StreamW-1:0] armed_stream;
  logic                          armed_quiet;

  logic                          svc_win_req;
  logic         [   StreamW-1:0] svc_win_addr;
  sl_wd_win_t                    svc_win_data;
  logic                          svc_link_req;
  logic                          svc_link_valid;
  logic         [   StreamW-1:0] svc_link_stream;
  logic         [   TimeNsW-1:0] svc_link_close;
  logic                          svc_ev_valid;
  sl_wd_event_t                  svc_ev;
  logic                          svc_ev_ready;
  logic                          svc_cnt_ready;
  logic                          alarm_valid;
  logic         [   StreamW-1:0] alarm_stream;
  logic         [   StreamW-1:0] miss_raddr;
  logic         [     MissW-1:0] miss_rdata;

  logic                          link_valid;
  logic         [   StreamW-1:0] link_stream;
  logic         [   TimeNsW-1:0] link_close;
  logic                          link_ready;
  logic                          due_valid;
  logic         [   StreamW-1:0] due_stream;
  logic         [   TimeNsW-1:0] due_close;
  logic                          due_ready;

  logic                          cnt_rd_valid;
  sl_wd_cnt_t                    cnt_rd_addr;
  logic                          cnt_rd_done;
  logic         [          31:0] cnt_rd_data;
  logic                          log_on_time;
  logic                          rptr_we;
  logic         [   LogIdxW-1:0] rptr_wdata;
  logic         [   LogIdxW-1:0] wptr;
  logic         [   LogIdxW-1:0] rptr;
  logic                          log_full;
  logic         [          31:0] log_overflow;
  logic                          log_lost;
  logic                          log_rd_valid;
  logic         [   LogIdxW-1:0] log_rd_index;
  logic                          log_rd_done;
  logic         [         127:0] log_rd_data;

  // ===========================================================================
  // Commits
  // ===========================================================================

  // A commit clears its stream's windows a cycle after its schedule is
  // written, which keeps the register decode off the deadline engine
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      clear_valid  <= 1'b0;
      clear_stream <= '0;
      clear_enable <= 1'b0;
    end else begin
      clear_valid  <= commit_valid;
      clear_stream <= commit_stream;
      clear_enable <= commit_enable;
    end
  end

  // ===========================================================================
  // Engine time
  // ===========================================================================

  sl_wd_time u_time (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .ptp_time_i      (ptp_time_i),
      .ptp_time_valid_i(ptp_time_valid_i),
      .rearm_thresh_i  (rearm_thresh_i),
      .started_o       (started),
      .engine_o        (engine_time),
      .gate_o          (gate_time),
      .step_o          (step),
      .amb_valid_o     (amb_valid),
      .amb_lo_o        (amb_lo),
      .amb_hi_o        (amb_hi)
  );

  // ===========================================================================
  // Verdict lanes
  // ===========================================================================

  for (genvar l = 0; l < 2; l++) begin : g_lane
    sl_wd_lane u_lane (
        .clk_i          (clk_i),
        .rst_n_i        (rst_n_i),
        .jq_valid_i     (jq_valid_i[l]),
        .jq_i           (jq_i[l]),
        .jv_o           (jv_o[l]),
        .epochs_i       (epochs_i),
        .amb_valid_i    (amb_valid),
        .amb_lo_i       (amb_lo),
        .amb_hi_i       (amb_hi),
        .enable_i       (enable),
        .armed_i        (armed),
        .session_i      (session),
        .win_we_i       (win_we),
        .win_waddr_i    (win_waddr),
        .win_wdata_i    (win_wdata),
        .upd_valid_o    (upd_valid[l]),
        .upd_stream_o   (upd_stream[l]),
        .upd_tag_o      (upd_tag[l]),
        .taken_valid_o  (taken_valid[l]),
        .taken_port_o   (taken_port[l]),
        .taken_session_o(taken_session[l]),
        .ev_valid_o     (lane_ev_valid[l]),
        .ev_o           (lane_ev[l]),
        .cnt_valid_o    (cnt_valid[l]),
        .cnt_o          (cnt_step[l])
    );
  end

  // ===========================================================================
  // Stream state
  // ===========================================================================

  sl_wd_streams u_streams (
      .clk_i             (clk_i),
      .rst_n_i           (rst_n_i),
      .upd_valid_i       (upd_valid),
      .upd_stream_i      (upd_stream),
      .upd_tag_i         (upd_tag),
      .oc_valid_i        (oc_valid_i),
      .oc_i              (oc_i),
      .retire_i          (retire),
      .arm_valid_i       (armed_valid),
      .arm_stream_i      (armed_stream),
      .arm_quiet_i       (armed_quiet),
      .clear_valid_i     (clear_valid),
      .clear_stream_i    (clear_stream),
      .clear_all_i       (step),
      .ack_valid_i       (ack_valid),
      .ack_hot_i         (ack_hot),
      .ack_rearm_i       (ack_rearm),
      .svc_rearm_o       (svc_rearm),
      .svc_pending_o     (svc_pending),
      .svc_stream_i      (svc_stream),
      .svc_end_o         (svc_end),
      .svc_drop_o        (svc_drop),
      .handoff_valid_i   (handoff_valid),
      .handoff_stream_i  (handoff_stream),
      .handoff_close_i   (handoff_close),
      .alloc_next_o      (alloc_next),
      .alloc_valid_o     (alloc_valid),
      .alloc_stream_o    (alloc_stream),
      .alloc_tag_o       (alloc_tag),
      .alloc_pend_o      (alloc_pend),
      .alloc_ended_o     (alloc_ended),
      .alloc_good_o      (alloc_good),
      .alloc_stepped_o   (alloc_stepped),
      .alloc_close_o     (alloc_close),
      .oc_valid_o        (kept_oc_valid),
      .oc_stream_o       (kept_oc_stream),
      .oc_window_o       (kept_oc_window),
      .oc_good_o         (kept_oc_good),
      .kept_flag_valid_i (kept_flag_valid),
      .kept_flag_stream_i(kept_flag_stream),
      .kept_flag_ready_o (kept_flag_ready),
      .armed_o           (armed),
      .tag_o             (stream_tag),
      .missing_o         (missing),
      .any_missing_o     (any_missing)
  );

  // ===========================================================================
  // Closed windows with pending frames
  // ===========================================================================

  sl_wd_kept u_kept (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .now_i          (engine_time[DeadlineW-1:0]),
      .step_i         (step),
      .clear_valid_i  (clear_valid),
      .clear_stream_i (clear_stream),
      .oc_valid_i     (kept_oc_valid),
      .oc_stream_i    (kept_oc_stream),
      .oc_window_i    (kept_oc_window),
      .oc_good_i      (kept_oc_good),
      .alloc_next_i   (alloc_next),
      .alloc_valid_i  (alloc_valid),
      .alloc_stream_i (alloc_stream),
      .alloc_tag_i    (alloc_tag),
      .alloc_pend_i   (alloc_pend),
      .alloc_ended_i  (alloc_ended),
      .alloc_good_i   (alloc_good),
      .alloc_stepped_i(alloc_stepped),
      .alloc_close_i  (alloc_close),
      .room_o         (kept_room),
      .alloc_index_o  (alloc_index),
      .flag_valid_o   (kept_flag_valid),
      .flag_stream_o  (kept_flag_stream),
      .flag_ready_i   (kept_flag_ready),
      .late_valid_o   (late_valid),
      .late_stream_o  (late_stream),
      .late_index_o   (late_index),
      .late_good_o    (late_good),
      .late_take_i    (late_take),
      .done_valid_i   (late_done),
      .done_index_i   (late_done_index),
      .close_index_i  (late_done_index),
      .close_o        (late_close)
  );

  // ===========================================================================
  // Deadline engine
  // ===========================================================================

  // Delimiter counts from the time each port came up. The count while the
  // port is down is taken as its base, so no count left from before a reset
  // holds a close.
  logic [FrameNumW-1:0] sfd_base_q[NumPorts];
  logic [FrameNumW-1:0] sfd_since [NumPorts];

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        sfd_base_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (!port_up_i[p]) begin
          sfd_base_q[p] <= sfd_count_i[p];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      sfd_since[p] = sfd_count_i[p] - sfd_base_q[p];
    end
  end

  sl_wd_due u_due (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .engine_lo_i    (engine_time[CloseLoW-1:0]),
      .gate_time_i    (gate_time),
      .port_up_i      (port_up_i),
      .sfd_count_i    (sfd_since),
      .session_o      (session),
      .taken_valid_i  (taken_valid),
      .taken_port_i   (taken_port),
      .taken_session_i(taken_session),
      .ins_valid_i    (due_valid),
      .ins_stream_i   (due_stream),
      .ins_close_i    (due_close),
      .ins_ready_o    (due_ready),
      .remove_valid_i (clear_valid),
      .remove_stream_i(clear_stream),
      .clear_all_i    (step),
      .retire_o       (retire)
  );

  // The service engine's links go first
  assign link_valid  = svc_link_valid || (arm_link_valid && !svc_link_req);
  assign link_stream = svc_link_req ? svc_link_stream : arm_link_stream;
  assign link_close  = svc_link_req ? svc_link_close : arm_link_close;

  sl_wd_wheel u_wheel (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .started_i      (started),
      .now_slot_i     (engine_time[TimeNsW-1:SlotShift]),
      .restart_i      (step),
      .link_req_i     (svc_link_req || arm_link_valid),
      .link_valid_i   (link_valid),
      .link_stream_i  (link_stream),
      .link_close_i   (link_close),
      .link_ready_o   (link_ready),
      .unlink_valid_i (clear_valid),
      .unlink_stream_i(clear_stream),
      .due_valid_o    (due_valid),
      .due_stream_o   (due_stream),
      .due_close_o    (due_close),
      .due_ready_i    (due_ready)
  );

  // ===========================================================================
  // Service engine
  // ===========================================================================

  sl_wd_service u_service (
      .clk_i            (clk_i),
      .rst_n_i          (rst_n_i),
      .time_valid_i     (started),
      .svc_rearm_i      (svc_rearm),
      .svc_pending_i    (svc_pending),
      .svc_stream_o     (svc_stream),
      .svc_end_i        (svc_end),
      .svc_drop_i       (svc_drop),
      .ack_valid_o      (ack_valid),
      .ack_hot_o        (ack_hot),
      .ack_rearm_o      (ack_rearm),
      .late_valid_i     (late_valid),
      .late_stream_i    (late_stream),
      .late_index_i     (late_index),
      .late_good_i      (late_good),
      .late_take_o      (late_take),
      .late_done_o      (late_done),
      .late_done_index_o(late_done_index),
      .late_close_i     (late_close),
      .room_i           (kept_room),
      .handoff_valid_o  (handoff_valid),
      .handoff_stream_o (handoff_stream),
      .handoff_close_o  (handoff_close),
      .alloc_valid_i    (alloc_valid),
      .alloc_stream_i   (alloc_stream),
      .alloc_index_i    (alloc_index),
      .clear_valid_i    (clear_valid),
      .clear_stream_i   (clear_stream),
      .clear_all_i      (step),
      .win_we_i         (win_we),
      .win_waddr_i      (win_waddr),
      .win_wdata_i      (win_wdata),
      .win_req_o        (svc_win_req),
      .win_req_addr_o   (svc_win_addr),
      .win_req_data_o   (svc_win_data),
      .link_req_o       (svc_link_req),
      .link_valid_o     (svc_link_valid),
      .link_stream_o    (svc_link_stream),
      .link_close_o     (svc_link_close),
      .link_ready_i     (link_ready),
      .ev_valid_o       (svc_ev_valid),
      .ev_o             (svc_ev),
      .ev_ready_i       (svc_ev_ready),
      .cnt_valid_o      (cnt_valid[2]),
      .cnt_o            (cnt_step[2]),
      .cnt_ready_i      (svc_cnt_ready),
      .alarm_valid_o    (alarm_valid),
      .alarm_stream_o   (alarm_stream),
      .miss_raddr_i     (miss_raddr),
      .miss_rdata_o     (miss_rdata)
  );

  // Window writes of the service engine go first, those of the arm unit wait
  // The service engine's re-arm is registered before it is written. The
  // lanes judge against the retired window meanwhile, which covers the next
  // window's zones as well.
  logic                     svc_win_q;
  logic       [StreamW-1:0] svc_win_addr_q;
  sl_wd_win_t               svc_win_data_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      svc_win_q <= 1'b0;
    end else begin
      svc_win_q <= svc_win_req;
    end
  end

  always_ff @(posedge clk_i) begin
    if (svc_win_req) begin
      svc_win_addr_q <= svc_win_addr;
      svc_win_data_q <= svc_win_data;
    end
  end

  assign win_we    = svc_win_q || arm_win_req;
  assign win_waddr = svc_win_q ? svc_win_addr_q : arm_win_addr;
  assign win_wdata = svc_win_q ? svc_win_data_q : arm_win_data;

  // ===========================================================================
  // Arming
  // ===========================================================================

  // A commit arms its stream when enabled; a step arms every enabled stream
  // again from the new time. The arm waits while the stream's re-arm is
  // requested, because that re-arm still reads the settings of the window
  // that closed before the commit.
  logic [NumStreams-1:0] arm_pend_q;
  logic [NumStreams-1:0] arm_step_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      arm_pend_q <= '0;
      arm_step_q <= '0;
    end else begin
      if (arm_ack_valid) begin
        arm_pend_q[arm_ack_stream] <= 1'b0;
        arm_step_q[arm_ack_stream] <= 1'b0;
      end
      if (step) begin
        arm_pend_q <= enable;
        arm_step_q <= enable;
      end
      if (clear_valid) begin
        arm_pend_q[clear_stream] <= clear_enable;
        arm_step_q[clear_stream] <= 1'b0;
      end
    end
  end

  sl_wd_arm u_arm (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .now_i         (engine_time),
      .pend_i        (arm_pend_q & ~svc_rearm & {NumStreams{started}}),
      .step_i        (arm_step_q),
      .ack_valid_o   (arm_ack_valid),
      .ack_stream_o  (arm_ack_stream),
      .clear_valid_i (clear_valid),
      .clear_stream_i(clear_stream),
      .clear_all_i   (step),
      .sched_we_i    (commit_valid),
      .sched_waddr_i (commit_stream),
      .sched_wdata_i (commit_sched),
      .critical_i    (critical),
      .thresh_i      (thresh),
      .tag_i         (stream_tag),
      .win_req_o     (arm_win_req),
      .win_req_addr_o(arm_win_addr),
      .win_req_data_o(arm_win_data),
      .win_gnt_i     (!svc_win_q),
      .link_valid_o  (arm_link_valid),
      .link_stream_o (arm_link_stream),
      .link_close_o  (arm_link_close),
      .link_ready_i  (link_ready && !svc_link_req),
      .armed_valid_o (armed_valid),
      .armed_stream_o(armed_stream),
      .armed_quiet_o (armed_quiet)
  );

  // ===========================================================================
  // Counters, events and registers
  // ===========================================================================

  assign cnt_valid[3] = oc_valid_i && (oc_i.reason == DropWatchdog);
  assign cnt_step[3]  = '{stream: oc_i.stream, index: CntDrop};

  sl_wd_counters u_counters (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .step_valid_i   (cnt_valid),
      .step_i         (cnt_step),
      .service_ready_o(svc_cnt_ready),
      .rd_valid_i     (cnt_rd_valid),
      .rd_addr_i      (cnt_rd_addr),
      .rd_done_o      (cnt_rd_done),
      .rd_data_o      (cnt_rd_data)
  );

  sl_wd_events u_events (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .lane_valid_i    (lane_ev_valid),
      .lane_ev_i       (lane_ev),
      .svc_valid_i     (svc_ev_valid),
      .svc_ev_i        (svc_ev),
      .svc_ready_o     (svc_ev_ready),
      .event_valid_o   (event_valid_o),
      .event_o         (event_o),
      .log_on_time_i   (log_on_time),
      .rptr_we_i       (rptr_we),
      .rptr_i          (rptr_wdata),
      .wptr_o          (wptr),
      .rptr_o          (rptr),
      .full_o          (log_full),
      .overflow_o      (log_overflow),
      .overflow_event_o(log_lost),
      .rd_valid_i      (log_rd_valid),
      .rd_index_i      (log_rd_index),
      .rd_done_o       (log_rd_done),
      .rd_data_o       (log_rd_data)
  );

  sl_wd_regs u_regs (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .cfg_req_i      (cfg_req_i),
      .cfg_rsp_o      (cfg_rsp_o),
      .enable_o       (enable),
      .critical_o     (critical),
      .thresh_o       (thresh),
      .armed_i        (armed),
      .miss_raddr_o   (miss_raddr),
      .miss_rdata_i   (miss_rdata),
      .commit_valid_o (commit_valid),
      .commit_stream_o(commit_stream),
      .commit_enable_o(commit_enable),
      .commit_sched_o (commit_sched),
      .alarm_set_i    (alarm_valid),
      .alarm_stream_i (alarm_stream),
      .alarm_o        (alarm_o),
      .cnt_rd_valid_o (cnt_rd_valid),
      .cnt_rd_addr_o  (cnt_rd_addr),
      .cnt_rd_done_i  (cnt_rd_done),
      .cnt_rd_data_i  (cnt_rd_data),
      .log_on_time_o  (log_on_time),
      .rptr_we_o      (rptr_we),
      .rptr_o         (rptr_wdata),
      .wptr_i         (wptr),
      .rptr_i         (rptr),
      .full_i         (log_full),
      .overflow_i     (log_overflow),
      .log_rd_valid_o (log_rd_valid),
      .log_rd_index_o (log_rd_index),
      .log_rd_done_i  (log_rd_done),
      .log_rd_data_i  (log_rd_data)
  );

  // ===========================================================================
  // Injected stops
  // ===========================================================================

  // Each stream that reaches its threshold asks once; requests wait in a bit
  // per stream and leave lowest stream first, each held until taken. The
  // lowest request is found by a two-level tree: the first request of each
  // group is registered, and the first group is picked in the next cycle.
  localparam int unsigned InjGroupSize = 16;
  localparam int unsigned InjGroups = NumStreams / InjGroupSize;
  localparam int unsigned InjMemberW = $clog2(InjGroupSize);
  localparam int unsigned InjGroupW = $clog2(InjGroups);

  if (InjGroups > InjGroupSize) begin : g_inj_groups_fit
    $error("more injection groups than one group pick covers");
  end

  // Lowest set bit of a group, alone, by a prefix tree
  function automatic logic [InjGroupSize-1:0] lowest_member(logic [InjGroupSize-1:0] bits);
    logic [InjGroupSize-1:0] below;
    below = bits << 1;
    for (int unsigned span = 1; span < InjGroupSize; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  logic          [  NumStreams-1:0] inj_pend_q;
  logic          [   InjGroups-1:0] inj_group_any_q;
  logic          [  InjMemberW-1:0] inj_group_first_q [InjGroups];
  logic          [  InjMemberW-1:0] inj_group_first   [InjGroups];
  logic          [InjGroupSize-1:0] inj_group_hot;
  logic          [   InjGroupW-1:0] inj_pick_group;
  logic          [  InjMemberW-1:0] inj_pick_member;
  logic                             inj_cand_q;
  logic          [     StreamW-1:0] inj_cand_stream_q;
  logic                             inj_valid_q;
  sl_estop_inj_t                    inj_q;
  logic          [       StreamW:0] inj_pick;

  // First level
  always_comb begin
    for (int unsigned g = 0; g < InjGroups; g++) begin
      logic [InjGroupSize-1:0] hot;
      hot = lowest_member(inj_pend_q[g*InjGroupSize+:InjGroupSize]);
      inj_group_first[g] = '0;
      for (int unsigned i = 0; i < InjGroupSize; i++) begin
        if (hot[i]) begin
          inj_group_first[g] |= InjMemberW'(i);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      inj_group_any_q <= '0;
      for (int unsigned g = 0; g < InjGroups; g++) begin
        inj_group_first_q[g] <= '0;
      end
    end else begin
      for (int unsigned g = 0; g < InjGroups; g++) begin
        inj_group_any_q[g]   <= |inj_pend_q[g*InjGroupSize+:InjGroupSize];
        inj_group_first_q[g] <= inj_group_first[g];
      end
    end
  end

  // Second level
  always_comb begin
    inj_group_hot   = lowest_member(InjGroupSize'(inj_group_any_q));
    inj_pick_group  = '0;
    inj_pick_member = '0;
    for (int unsigned g = 0; g < InjGroups; g++) begin
      if (inj_group_hot[g]) begin
        inj_pick_group |= InjGroupW'(g);
        inj_pick_member |= inj_group_first_q[g];
      end
    end
    inj_pick = {|inj_group_any_q, inj_pick_group, inj_pick_member};
  end

  // The group registers trail the pending bits by a cycle. A pick comes at
  // least two cycles after the previous request's bit is cleared, because
  // the request is held valid for a cycle in between, so a taken stream is
  // never picked again from the stale copy.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      inj_pend_q        <= '0;
      inj_cand_q        <= 1'b0;
      inj_cand_stream_q <= '0;
      inj_valid_q       <= 1'b0;
      inj_q             <= '0;
    end else begin
      if (inj_valid_q && inj_ready_i) begin
        inj_valid_q <= 1'b0;
      end else if (!inj_valid_q && inj_cand_q) begin
        inj_valid_q <= 1'b1;
        inj_q       <= '{stream: inj_cand_stream_q, reason: InjReasonMisses};
      end
      if (!inj_cand_q && !inj_valid_q) begin
        inj_cand_q        <= inj_pick[StreamW];
        inj_cand_stream_q <= inj_pick[StreamW-1:0];
      end else if (!inj_valid_q && inj_cand_q) begin
        inj_cand_q                    <= 1'b0;
        inj_pend_q[inj_cand_stream_q] <= 1'b0;
      end
      if (alarm_valid) begin
        inj_pend_q[alarm_stream] <= 1'b1;
      end
    end
  end

  assign inj_valid_o = inj_valid_q;
  assign inj_o       = inj_q;

  // ===========================================================================
  // Flags and interrupts
  // ===========================================================================

  logic irq_alarm_q;
  logic irq_ovf_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      irq_alarm_q <= 1'b0;
      irq_ovf_q   <= 1'b0;
    end else begin
      irq_alarm_q <= alarm_valid;
      irq_ovf_q   <= log_lost;
    end
  end

  assign missing_o       = missing;
  assign irq_missing_o   = any_missing;
  assign irq_alarm_o     = irq_alarm_q;
  assign irq_evlog_ovf_o = irq_ovf_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_HANDSHAKE(a_inj_hold, inj_valid_o, inj_ready_i, inj_o, clk_i, rst_n_i)
  `SL_ASSERT(a_inj_cand_pending, !inj_cand_q || inj_pend_q[inj_cand_stream_q], clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_event_valid_known, event_valid_o, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_missing_known, missing_o, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_cfg_done_known, cfg_rsp_o.done, clk_i, rst_n_i)

endmodule
