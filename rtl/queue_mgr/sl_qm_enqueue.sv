// =============================================================================
// sl_qm_enqueue.sv: frame join, drop decision and admission pipeline
// =============================================================================

`include "sl_assert.svh"

module sl_qm_enqueue
  import sl_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_n_i,
    input  logic           [  NumPorts-1:0] port_up_i,
    // completed frames
    input  logic                            done_valid_i,
    input  sl_frame_done_t                  done_i,
    output logic                            done_ready_o,
    // result FIFO head of the joined context
    output logic           [      CtxW-1:0] res_ctx_o,
    // Only the assertions read the valid of the joined context
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                            res_valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sl_fwd_result_t                  res_i,
    input  logic           [    NumCtx-1:0] res_head_valid_i,
    input  logic           [ FrameNumW-1:0] res_head_num_i  [  NumCtx],
    output logic                            res_pop_o,
    output logic                            res_void_o,
    // release credit and stages in flight
    input  logic                            issue_ok_i,
    output logic           [           2:0] pipe_next_o,
    // queue state
    input  logic           [  DescCntW-1:0] ring_count_i    [NumPorts][NumQueues],
    input  logic           [  CellCntW-1:0] occupancy_i     [NumPorts][NumQueues],
    input  logic           [  CellCntW-1:0] limit_i         [NumPorts][NumQueues],
    // descriptor writes
    output logic           [  NumPorts-1:0] wr_valid_o,
    output logic           [    QueueW-1:0] wr_queue_o      [NumPorts],
    output sl_desc_t                        wr_desc_o       [NumPorts],
    output logic           [FrameCellW-1:0] wr_ncells_o     [NumPorts],
    // reference count and release
    output logic                            refset_valid_o,
    output logic           [     CellW-1:0] refset_head_o,
    output logic           [       PortW:0] refset_count_o,
    output logic                            free_valid_o,
    output sl_free_req_t                    free_o,
    // counting events
    output logic                            ev_valid_o,
    output logic           [     PortW-1:0] ev_ingress_o,
    output logic           [      LenW-1:0] ev_len_o,
    output sl_drop_e                        ev_reason_o,
    output logic           [    QueueW-1:0] ev_queue_o,
    output logic           [  NumPorts-1:0] ev_full_o,
    output logic           [  NumPorts-1:0] ev_down_o,
    // stream frame outcomes for the watchdog
    output logic                            oc_valid_o,
    output sl_wd_outcome_t                  oc_o,
    // sequence unit registers
    input  sl_cfg_req_t                     seq_cfg_req_i,
    output sl_cfg_rsp_t                     seq_cfg_rsp_o
);

  // ===========================================================================
  // Join stage
  // ===========================================================================

  logic                        j_valid_q;
  sl_frame_done_t              j_done_q;
  logic           [NumCtx-1:0] j_ctx_sel_q;
  logic           [NumCtx-1:0] j_head_match;
  logic                        j_head_valid;
  logic                        j_port_down;
  logic                        j_head_same;
  logic                        j_expect;
  logic                        j_match;
  logic                        j_stale;
  logic                        j_lost;
  logic                        j_fire;
  logic                        seq_hold;

  // The context is also held one-hot, which selects the head state of the
  // result FIFOs with little logic, because done_ready_o leaves the unit
  always_comb begin
    res_ctx_o = ctx_of(j_done_q.port, j_done_q.preemptable);
    for (int c = 0; c < NumCtx; c++) begin
      j_head_match[c] = j_ctx_sel_q[c] && res_head_valid_i[c] &&
          (res_head_num_i[c] == j_done_q.fend.frame_num);
    end
    j_head_valid = (j_ctx_sel_q & res_head_valid_i) != '0;
    j_head_same  = res_i.frame_num == j_done_q.fend.frame_num;
    j_port_down  = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      j_port_down = j_port_down || (j_ctx_sel_q[c] && !port_up_i[c/NumClasses]);
    end

    // An abort follows a port reset, after which any result waiting belongs to
    // a newer frame, so an abort neither waits for nor takes a result.
    j_expect   = !j_done_q.fend.hdr_lost && (j_done_q.fend.err != RxErrAbort);
    j_match    = j_expect && (j_head_match != '0);
    j_stale    = j_expect && j_head_valid && (j_head_match == '0);

    // A port that goes down while its result is awaited ends the wait. Its
    // results are voided, so the frame leaves without one.
    j_lost     = j_expect && !j_head_valid && j_port_down;

    // A register access of the sequence unit takes the slot behind a held join
    j_fire     = j_valid_q && issue_ok_i && !seq_hold && (!j_expect || j_match || j_lost);
    res_pop_o  = j_valid_q && j_match && j_fire;

    // A stale result is voided rather than popped, so that the result FIFO
    // still reports the outcome of an on-time frame that never completed
    res_void_o = j_valid_q && j_stale;
  end

  assign done_ready_o = !j_valid_q || j_fire;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      j_valid_q <= 1'b0;
    end else if (done_ready_o) begin
      j_valid_q <= done_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_ready_o && done_valid_i) begin
      j_done_q    <= done_i;
      j_ctx_sel_q <= NumCtx'(1) << ctx_of(done_i.port, done_i.preemptable);
    end
  end

  // ===========================================================================
  // Decision stage: reasons 1 to 4
  // ===========================================================================

  logic                          s1_valid_q;
  // The class bit and the frame number end at the join
  /* verilator lint_off UNUSEDSIGNAL */
  sl_frame_done_t                s1_done_q;
  sl_fwd_result_t                s1_res_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          s1_nores_q;

  logic                          s1_frame_err;
  logic                          s1_overflow;
  logic           [NumPorts-1:0] s1_dest;
  logic                          s1_watchdog;
  sl_drop_e                      s1_reason;
  sl_desc_t                      s1_desc;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= j_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (j_fire) begin
      s1_done_q  <= j_done_q;
      s1_res_q   <= j_match ? res_i : '0;
      s1_nores_q <= !j_match;
    end
  end

  always_comb begin
    unique case (s1_done_q.fend.err)
      RxErrRunt, RxErrOversize, RxErrCrc, RxErrXgmii, RxErrFragment, RxErrAbort:
      s1_frame_err = 1'b1;
      default: s1_frame_err = 1'b0;
    endcase

    s1_overflow = (s1_done_q.fend.err == RxErrOverflow) || s1_done_q.fend.hdr_lost || s1_nores_q;
    s1_dest = s1_res_q.egress_mask & ~(NumPorts'(1) << s1_done_q.port);
    s1_watchdog = s1_res_q.drop_on_verdict &&
        ((s1_res_q.verdict == VerdictEarly) || (s1_res_q.verdict == VerdictLate));

    if (s1_frame_err) s1_reason = DropFrameErr;
    else if (s1_overflow) s1_reason = DropOverflow;
    else if (s1_dest == '0) s1_reason = DropNoDest;
    else if (s1_watchdog) s1_reason = DropWatchdog;
    else s1_reason = DropNone;

    s1_desc.head         = s1_done_q.head;
    s1_desc.len          = s1_done_q.fend.len;
    s1_desc.multicast    = 1'b0;
    s1_desc.is_stream    = s1_res_q.is_stream;
    s1_desc.stream       = s1_res_q.stream;
    s1_desc.insert_tag   = 1'b0;
    s1_desc.seq          = s1_res_q.rtag_valid ? s1_res_q.rtag_seq : '0;
    s1_desc.ingress_port = s1_done_q.port;
  end

  // ===========================================================================
  // Recovery stage: reason 5 and generated numbers
  // ===========================================================================

  logic                      s2_valid_q;
  sl_drop_e                  s2_reason_q;
  logic     [  NumPorts-1:0] s2_dest_q;
  logic     [  NumPorts-1:0] s2_mask_q;
  logic     [    QueueW-1:0] s2_queue_q;
  logic     [FrameCellW-1:0] s2_ncells_q;
  logic     [  NumPorts-1:0] s2_tag_mask_q;
  logic                      s2_wd_pending_q;
  logic     [    WdWinW-1:0] s2_wd_window_q;
  sl_desc_t                  s2_desc_q;

  logic                      seq_discard;
  logic                      seq_gen_valid;
  logic     [      SeqW-1:0] seq_gen_seq;
  sl_drop_e                  s2_reason;
  sl_desc_t                  s2_desc;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_reason_q     <= s1_reason;
      s2_dest_q       <= (s1_reason == DropNone) ? s1_dest : '0;
      s2_mask_q       <= s1_res_q.egress_mask;
      s2_queue_q      <= s1_res_q.queue_id;
      s2_ncells_q     <= s1_done_q.ncells;
      s2_tag_mask_q   <= s1_res_q.tag_mask;
      s2_wd_pending_q <= s1_res_q.wd_pending;
      s2_wd_window_q  <= s1_res_q.wd_window;
      s2_desc_q       <= s1_desc;
    end
  end

  // The unit reads the stream's entry while the frame is in the decision stage
  // and judges it here. Frames dropped under reasons 1 to 4 pass it unchanged.
  sl_seq_unit u_seq (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .frame_valid_i  (s1_valid_q && s1_res_q.is_stream),
      .frame_drop_i   (s1_reason != DropNone),
      .frame_stream_i (s1_res_q.stream),
      .frame_gen_i    (s1_res_q.seq_gen),
      .frame_recover_i(s1_res_q.seq_recover),
      .frame_tagged_i (s1_res_q.rtag_valid),
      .frame_seq_i    (s1_res_q.rtag_seq),
      .discard_o      (seq_discard),
      .gen_valid_o    (seq_gen_valid),
      .gen_seq_o      (seq_gen_seq),
      .hold_o         (seq_hold),
      .cfg_req_i      (seq_cfg_req_i),
      .cfg_rsp_o      (seq_cfg_rsp_o)
  );

  // A discarded frame also takes the generator's number into its descriptor,
  // which no ring ever receives
  always_comb begin
    s2_reason = (s2_reason_q == DropNone && seq_discard) ? DropRecovery : s2_reason_q;
    s2_desc   = s2_desc_q;
    if (seq_gen_valid) s2_desc.seq = seq_gen_seq;
  end

  // ===========================================================================
  // Admission stage: reasons 6 and 7 per destination
  // ===========================================================================

  logic                      s3_valid_q;
  sl_drop_e                  s3_reason_q;
  logic     [  NumPorts-1:0] s3_dest_q;
  logic     [    QueueW-1:0] s3_queue_q;
  logic     [FrameCellW-1:0] s3_ncells_q;
  logic     [  FrameCellW:0] s3_pair_cells_q;
  logic                      s3_same_queue_q;
  logic     [ NumQueues-1:0] s3_queue_sel_q    [NumPorts];
  logic     [  NumPorts-1:0] s3_tag_mask_q;
  logic                      s3_wd_pending_q;
  logic     [    WdWinW-1:0] s3_wd_window_q;
  sl_desc_t                  s3_desc_q;

  logic     [  NumPorts-1:0] s3_accept;
  logic     [  NumPorts-1:0] s3_full;
  logic     [  NumPorts-1:0] s3_down;
  logic     [       PortW:0] s3_accept_count;

  logic                      s4_valid_q;
  sl_drop_e                  s4_reason_q;
  logic     [  NumPorts-1:0] s4_accept_q;
  logic     [  NumPorts-1:0] s4_full_q;
  logic     [  NumPorts-1:0] s4_down_q;
  logic                      s4_multicast_q;
  logic                      s4_refset_q;
  logic                      s4_free_q;
  logic     [       PortW:0] s4_accept_count_q;
  logic     [    QueueW-1:0] s4_queue_q;
  logic     [FrameCellW-1:0] s4_ncells_q;
  logic     [    QueueW-1:0] s4_wr_queue_q     [NumPorts];
  logic     [FrameCellW-1:0] s4_wr_ncells_q    [NumPorts];
  logic     [  NumPorts-1:0] s4_tag_mask_q;
  sl_desc_t                  s4_desc_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  // The frame in the admission stage now moves on to the write stage, so its
  // queue and cell count are paired with those of the next frame here
  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_reason_q     <= s2_reason;
      s3_dest_q       <= seq_discard ? '0 : s2_dest_q;
      s3_queue_q      <= s2_queue_q;
      s3_ncells_q     <= s2_ncells_q;
      s3_pair_cells_q <= (FrameCellW + 1)'(s2_ncells_q) + (FrameCellW + 1)'(s3_ncells_q);
      s3_same_queue_q <= s2_queue_q == s3_queue_q;
      s3_tag_mask_q   <= s2_tag_mask_q;
      s3_wd_pending_q <= s2_wd_pending_q;
      s3_wd_window_q  <= s2_wd_window_q;
      s3_desc_q       <= s2_desc;
    end
  end

  // Queue select per port
  // Each port takes its own one-hot copy of the queue, loaded only for the
  // ports that the result names, so the copies stay apart in synthesis and no
  // select net drives the muxes of every port.
  for (genvar p = 0; p < NumPorts; p++) begin : g_queue_sel
    always_ff @(posedge clk_i) begin
      if (s2_valid_q && s2_mask_q[p]) begin
        s3_queue_sel_q[p] <= NumQueues'(1) << s2_queue_q;
      end
    end
  end

  // The frame one stage ahead is written in this cycle and is not yet in the
  // ring and occupancy flops, so its share is added here. Two frames in a row
  // are then judged as if one after the other. Both outcomes are formed, and
  // the late forward flag only picks one.
  for (genvar p = 0; p < NumPorts; p++) begin : g_admit
    logic                 forward;
    logic [NumQueues-1:0] full_alone;
    logic [NumQueues-1:0] full_paired;
    logic                 ring_full;
    logic [ CellCntW-1:0] occupancy;
    logic [ CellCntW-1:0] limit;
    logic [   CellCntW:0] total_alone;
    logic [   CellCntW:0] total_paired;
    logic                 over_limit;

    always_comb begin
      occupancy = '0;
      limit     = '0;
      for (int q = 0; q < NumQueues; q++) begin
        full_alone[q]  = ring_count_i[p][q] >= DescCntW'(DescPerQueue);
        full_paired[q] = ring_count_i[p][q] >= DescCntW'(DescPerQueue - 1);
        occupancy      = occupancy | (s3_queue_sel_q[p][q] ? occupancy_i[p][q] : '0);
        limit          = limit | (s3_queue_sel_q[p][q] ? limit_i[p][q] : '0);
      end
    end

    assign forward = s4_accept_q[p] && s3_same_queue_q;
    assign ring_full    = forward ? ((full_paired & s3_queue_sel_q[p]) != '0)
                                  : ((full_alone & s3_queue_sel_q[p]) != '0);
    assign total_alone = (CellCntW + 1)'(occupancy) + (CellCntW + 1)'(s3_ncells_q);
    assign total_paired = (CellCntW + 1)'(occupancy) + (CellCntW + 1)'(s3_pair_cells_q);
    assign over_limit   = forward ? (total_paired > (CellCntW + 1)'(limit))
                                  : (total_alone > (CellCntW + 1)'(limit));

    // A port that is down takes every destination of it, whatever its queue
    // holds, because its rings are being flushed.
    assign s3_down[p] = s3_dest_q[p] && !port_up_i[p];
    assign s3_full[p] = s3_dest_q[p] && port_up_i[p] && (ring_full || over_limit);
    assign s3_accept[p] = s3_dest_q[p] && port_up_i[p] && !ring_full && !over_limit;
  end

  always_comb begin
    s3_accept_count = '0;
    for (int p = 0; p < NumPorts; p++) begin
      s3_accept_count = s3_accept_count + (PortW + 1)'(s3_accept[p]);
    end
  end

  // ===========================================================================
  // Write stage
  // ===========================================================================

  // The release and reference count flags are formed a stage early, so the
  // outputs and the release FIFO see flops
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      s4_valid_q  <= 1'b0;
      s4_accept_q <= '0;
      s4_refset_q <= 1'b0;
      s4_free_q   <= 1'b0;
    end else begin
      s4_valid_q  <= s3_valid_q;
      s4_accept_q <= s3_valid_q ? s3_accept : '0;
      s4_refset_q <= s3_valid_q && (s3_accept_count >= (PortW + 1)'(2));
      s4_free_q   <= s3_valid_q && (s3_accept == '0) && (s3_ncells_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_reason_q       <= s3_reason_q;
      s4_full_q         <= s3_full;
      s4_down_q         <= s3_down;
      s4_multicast_q    <= s3_accept_count >= (PortW + 1)'(2);
      s4_accept_count_q <= s3_accept_count;
      s4_queue_q        <= s3_queue_q;
      s4_ncells_q       <= s3_ncells_q;
      s4_tag_mask_q     <= s3_tag_mask_q;
      s4_desc_q         <= s3_desc_q;
    end
  end

  // Write copies per port
  // Every ring takes its queue and cell count from flops of its own, loaded
  // only for the ports that the frame may go to, so they stay apart.
  for (genvar p = 0; p < NumPorts; p++) begin : g_write
    always_ff @(posedge clk_i) begin
      if (s3_valid_q && s3_dest_q[p]) begin
        s4_wr_queue_q[p]  <= s3_queue_q;
        s4_wr_ncells_q[p] <= s3_ncells_q;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      wr_desc_o[p]            = s4_desc_q;
      wr_desc_o[p].multicast  = s4_multicast_q;
      wr_desc_o[p].insert_tag = s4_tag_mask_q[p];
    end
  end

  assign wr_valid_o       = s4_accept_q;
  assign wr_queue_o       = s4_wr_queue_q;
  assign wr_ncells_o      = s4_wr_ncells_q;

  assign refset_valid_o   = s4_refset_q;
  assign refset_head_o    = s4_desc_q.head;
  assign refset_count_o   = s4_accept_count_q;

  assign free_valid_o     = s4_free_q;
  assign free_o.head      = s4_desc_q.head;
  assign free_o.ncells    = s4_ncells_q;
  assign free_o.multicast = 1'b0;

  // Frames past the join in the next cycle
  assign pipe_next_o      = 3'(j_fire) + 3'(s1_valid_q) + 3'(s2_valid_q) + 3'(s3_valid_q);

  // ===========================================================================
  // Counting events
  // ===========================================================================

  // The outcome leaves from flops, once reason 5 is known
  assign oc_valid_o       = s3_valid_q && s3_desc_q.is_stream;
  assign oc_o.stream      = s3_desc_q.stream;
  assign oc_o.pending     = s3_wd_pending_q;
  assign oc_o.window      = s3_wd_window_q;
  assign oc_o.reason      = s3_reason_q;

  assign ev_valid_o       = s4_valid_q;
  assign ev_ingress_o     = s4_desc_q.ingress_port;
  assign ev_len_o         = s4_desc_q.len;
  assign ev_reason_o      = s4_reason_q;
  assign ev_queue_o       = s4_queue_q;
  assign ev_full_o        = s4_valid_q ? s4_full_q : '0;
  assign ev_down_o        = s4_valid_q ? s4_down_q : '0;

  // Per-stream watchdog drop events (reason 4). The stream counters take these
  // once their region is built. Reason 5 is counted by the sequence unit.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               stream_drop_watchdog;
  logic [StreamW-1:0] stream_drop_id;
  /* verilator lint_on UNUSEDSIGNAL */

  assign stream_drop_watchdog = s4_valid_q && (s4_reason_q == DropWatchdog);
  assign stream_drop_id       = s4_desc_q.stream;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_HANDSHAKE(a_done_hold, done_valid_i, done_ready_o, done_i, clk_i, rst_n_i)
  `SL_ASSERT(a_fire_result, j_fire && j_expect |-> j_match || j_lost, clk_i, rst_n_i)
  `SL_ASSERT(a_head_valid, j_valid_q |-> j_head_valid == res_valid_i, clk_i, rst_n_i)
  `SL_ASSERT(a_head_match, j_valid_q && j_head_valid |-> (j_head_match != '0) == j_head_same,
             clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_accept_dropped, s3_valid_q && (s3_reason_q != DropNone) && (s3_dest_q != '0),
                   clk_i, rst_n_i)
  `SL_ASSERT_NEVER(
      a_dest_once,
      s4_valid_q && |((s4_accept_q & s4_full_q) | (s4_accept_q & s4_down_q) | (s4_full_q & s4_down_q)),
      clk_i, rst_n_i)
  `SL_ASSERT(a_recovery_once, s2_valid_q && seq_discard |-> s2_reason_q == DropNone, clk_i, rst_n_i)
  `SL_ASSERT(a_seq_slot, seq_hold ##1 seq_hold |=> !seq_hold, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_wr_known, wr_valid_o, clk_i, rst_n_i)

endmodule
