// =============================================================================
// sl_queue_mgr.sv: queue manager top level
// =============================================================================

`include "sl_assert.svh"

module sl_queue_mgr
  import sl_pkg::*;
(
    input  logic                           clk_i,
    // Only the assertions' disable clause reads the reset outside the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           [ NumPorts-1:0] port_up_i,
    input  logic           [          1:0] res_valid_i,
    input  sl_cls_out_t                    res_i            [       2],
    output logic           [          1:0] res_ready_o,
    input  logic                           done_valid_i,
    input  sl_frame_done_t                 done_i,
    output logic                           done_ready_o,
    output logic                           refset_valid_o,
    output logic           [    CellW-1:0] refset_head_o,
    output logic           [      PortW:0] refset_count_o,
    output logic                           free_valid_o,
    output sl_free_req_t                   free_o,
    input  logic                           free_ready_i,
    input  logic                           rd_done_valid_i,
    input  sl_rd_done_t                    rd_done_i,
    input  logic           [  TxSentW-1:0] tx_frames_i      [NumPorts],
    input  logic           [       LenW:0] tx_bytes_i       [NumPorts],
    input  logic           [  TxLostW-1:0] tx_lost_i        [NumPorts],
    input  logic           [ NumPorts-1:0] rx_refused_i,
    input  logic           [ NumPorts-1:0] rx_lost_i,
    output logic           [NumQueues-1:0] q_nonempty_o     [NumPorts],
    output logic           [     LenW-1:0] q_head_len_o     [NumPorts][NumQueues],
    input  logic           [ NumPorts-1:0] deq_valid_i,
    input  logic           [   QueueW-1:0] deq_queue_i      [NumPorts],
    input  logic           [ NumPorts-1:0] deq_preemptable_i,
    output logic           [ NumPorts-1:0] rd_start_valid_o,
    output sl_rd_start_t                   rd_start_o       [NumPorts],
    input  sl_cfg_req_t                    cfg_req_i,
    output sl_cfg_rsp_t                    cfg_rsp_o,
    input  sl_cfg_req_t                    seq_cfg_req_i,
    output sl_cfg_rsp_t                    seq_cfg_rsp_o,
    output logic                           oc_valid_o,
    output sl_wd_outcome_t                 oc_o
);

  // ===========================================================================
  // Result FIFOs
  // ===========================================================================

  logic           [     CtxW-1:0] res_ctx;
  logic                           res_head_valid;
  sl_fwd_result_t                 res_head;
  logic                           res_pop;
  logic                           res_void;
  logic                           failed_valid;
  sl_wd_outcome_t                 failed_oc;
  logic                           failed_ready;
  logic                           enq_oc_valid;
  sl_wd_outcome_t                 enq_oc;
  logic           [   NumCtx-1:0] res_head_valid_all;
  logic           [FrameNumW-1:0] res_head_num       [NumCtx];

  sl_qm_results u_results (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .port_up_i     (port_up_i),
      .res_valid_i   (res_valid_i),
      .res_i         (res_i),
      .res_ready_o   (res_ready_o),
      .rd_ctx_i      (res_ctx),
      .rd_valid_o    (res_head_valid),
      .rd_result_o   (res_head),
      .head_valid_o  (res_head_valid_all),
      .head_num_o    (res_head_num),
      .rd_pop_i      (res_pop),
      .rd_void_i     (res_void),
      .failed_valid_o(failed_valid),
      .failed_o      (failed_oc),
      .failed_ready_i(failed_ready)
  );

  // ===========================================================================
  // Port state
  // ===========================================================================

  // The join, admission and rings act on the port state one cycle late, which
  // keeps the input off the ring read addresses. The result FIFOs take the
  // input itself, so that no result is dropped after the port comes up.
  logic [NumPorts-1:0] port_up_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      port_up_q <= '0;
    end else begin
      port_up_q <= port_up_i;
    end
  end

  // ===========================================================================
  // Enqueue pipeline
  // ===========================================================================

  logic                          issue_ok;
  logic         [           2:0] pipe_next;
  logic         [  DescCntW-1:0] ring_count     [NumPorts] [NumQueues];
  logic         [  CellCntW-1:0] occupancy      [NumPorts] [NumQueues];
  logic         [  CellCntW-1:0] limit          [NumPorts] [NumQueues];
  logic         [  NumPorts-1:0] wr_valid;
  logic         [    QueueW-1:0] wr_queue       [NumPorts];
  sl_desc_t                      wr_desc        [NumPorts];
  logic         [FrameCellW-1:0] wr_ncells      [NumPorts];
  logic                          enq_free_valid;
  sl_free_req_t                  enq_free;
  logic                          ev_valid;
  logic         [     PortW-1:0] ev_ingress;
  logic         [      LenW-1:0] ev_len;
  sl_drop_e                      ev_reason;
  logic         [    QueueW-1:0] ev_queue;
  logic         [  NumPorts-1:0] ev_full;
  logic         [  NumPorts-1:0] ev_down;

  sl_qm_enqueue u_enqueue (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .port_up_i       (port_up_q),
      .done_valid_i    (done_valid_i),
      .done_i          (done_i),
      .done_ready_o    (done_ready_o),
      .res_ctx_o       (res_ctx),
      .res_valid_i     (res_head_valid),
      .res_i           (res_head),
      .res_head_valid_i(res_head_valid_all),
      .res_head_num_i  (res_head_num),
      .res_pop_o       (res_pop),
      .res_void_o      (res_void),
      .issue_ok_i      (issue_ok),
      .pipe_next_o     (pipe_next),
      .ring_count_i    (ring_count),
      .occupancy_i     (occupancy),
      .limit_i         (limit),
      .wr_valid_o      (wr_valid),
      .wr_queue_o      (wr_queue),
      .wr_desc_o       (wr_desc),
      .wr_ncells_o     (wr_ncells),
      .refset_valid_o  (refset_valid_o),
      .refset_head_o   (refset_head_o),
      .refset_count_o  (refset_count_o),
      .free_valid_o    (enq_free_valid),
      .free_o          (enq_free),
      .ev_valid_o      (ev_valid),
      .ev_ingress_o    (ev_ingress),
      .ev_len_o        (ev_len),
      .ev_reason_o     (ev_reason),
      .ev_queue_o      (ev_queue),
      .ev_full_o       (ev_full),
      .ev_down_o       (ev_down),
      .oc_valid_o      (enq_oc_valid),
      .oc_o            (enq_oc),
      .seq_cfg_req_i   (seq_cfg_req_i),
      .seq_cfg_rsp_o   (seq_cfg_rsp_o)
  );

  // ===========================================================================
  // Watchdog outcomes
  // ===========================================================================

  // The enqueue pipeline's outcome goes first, a voided result's waits
  assign failed_ready = !enq_oc_valid;
  assign oc_valid_o   = enq_oc_valid || failed_valid;
  assign oc_o         = enq_oc_valid ? enq_oc : failed_oc;

  // ===========================================================================
  // Reader completions
  // ===========================================================================

  logic        rd_done_valid_q;
  sl_rd_done_t rd_done_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rd_done_valid_q <= 1'b0;
    end else begin
      rd_done_valid_q <= rd_done_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_done_valid_i) rd_done_q <= rd_done_i;
  end

  // ===========================================================================
  // Rings per egress port
  // ===========================================================================

  logic     [  NumPorts-1:0] flush_req;
  logic     [  NumPorts-1:0] flush_grant;
  logic     [  NumPorts-1:0] flush_valid;
  sl_desc_t                  flush_desc  [NumPorts];
  logic     [FrameCellW-1:0] flush_ncells[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    sl_qm_rings u_rings (
        .clk_i            (clk_i),
        .rst_n_i          (rst_n_i),
        .port_up_i        (port_up_q[p]),
        .wr_valid_i       (wr_valid[p]),
        .wr_queue_i       (wr_queue[p]),
        .wr_desc_i        (wr_desc[p]),
        .wr_ncells_i      (wr_ncells[p]),
        .deq_valid_i      (deq_valid_i[p]),
        .deq_queue_i      (deq_queue_i[p]),
        .deq_preemptable_i(deq_preemptable_i[p]),
        .rd_start_valid_o (rd_start_valid_o[p]),
        .rd_start_o       (rd_start_o[p]),
        .done_valid_i     (rd_done_valid_q && (rd_done_q.port == PortW'(p))),
        .done_queue_i     (rd_done_q.queue_id),
        .done_ncells_i    (rd_done_q.ncells),
        .flush_req_o      (flush_req[p]),
        .flush_grant_i    (flush_grant[p]),
        .flush_valid_o    (flush_valid[p]),
        .flush_desc_o     (flush_desc[p]),
        .flush_ncells_o   (flush_ncells[p]),
        .count_o          (ring_count[p]),
        .occupancy_o      (occupancy[p]),
        .nonempty_o       (q_nonempty_o[p]),
        .head_len_o       (q_head_len_o[p])
    );
  end

  // ===========================================================================
  // Release requests
  // ===========================================================================

  sl_qm_free u_free (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .enq_valid_i   (enq_free_valid),
      .enq_i         (enq_free),
      .pipe_next_i   (pipe_next),
      .issue_ok_o    (issue_ok),
      .flush_req_i   (flush_req),
      .flush_grant_o (flush_grant),
      .flush_valid_i (flush_valid),
      .flush_desc_i  (flush_desc),
      .flush_ncells_i(flush_ncells),
      .free_valid_o  (free_valid_o),
      .free_o        (free_o),
      .free_ready_i  (free_ready_i)
  );

  // ===========================================================================
  // Counters and registers
  // ===========================================================================

  sl_qm_counters u_counters (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .ev_valid_i     (ev_valid),
      .ev_ingress_i   (ev_ingress),
      .ev_len_i       (ev_len),
      .ev_reason_i    (ev_reason),
      .ev_queue_i     (ev_queue),
      .ev_full_i      (ev_full),
      .ev_down_i      (ev_down),
      .flush_valid_i  (flush_valid),
      .rd_done_valid_i(rd_done_valid_q),
      .rd_done_i      (rd_done_q),
      .tx_frames_i    (tx_frames_i),
      .tx_bytes_i     (tx_bytes_i),
      .tx_lost_i      (tx_lost_i),
      .rx_refused_i   (rx_refused_i),
      .rx_lost_i      (rx_lost_i),
      .ring_count_i   (ring_count),
      .occupancy_i    (occupancy),
      .limit_o        (limit),
      .cfg_req_i      (cfg_req_i),
      .cfg_rsp_o      (cfg_rsp_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_KNOWN(a_outputs_known, {done_ready_o, free_valid_o, refset_valid_o, rd_start_valid_o,
                                     res_ready_o, cfg_rsp_o.done}, clk_i, rst_n_i)
  `SL_ASSERT(a_refset_count, refset_valid_o |-> refset_count_o >= (PortW + 1)'(2), clk_i, rst_n_i)

endmodule
