// =============================================================================
// sl_buf_reader.sv: reader contexts and cell read arbiter
// =============================================================================

module sl_buf_reader
  import sl_pkg::*;
  import sl_buf_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_n_i,
    input  logic            [NumPorts-1:0] port_up_i,
    // starts
    input  logic            [NumPorts-1:0] rd_start_valid_i,
    input  sl_rd_start_t                   rd_start_i      [NumPorts],
    output logic            [  NumCtx-1:0] rd_idle_o,
    output logic                           rd_done_valid_o,
    output sl_rd_done_t                    rd_done_o,
    // cell reads
    output sl_buf_rd_req_t                 rd_req_o,
    input  sl_buf_rd_resp_t                rd_resp_i,
    // egress
    output logic            [  NumCtx-1:0] eg_valid_o,
    output sl_tx_cell_t                    eg_cell_o       [  NumCtx],
    input  logic            [  NumCtx-1:0] eg_ready_i,
    input  logic            [FifoCntW-1:0] eg_free_i       [  NumCtx],
    input  logic            [  NumCtx-1:0] eg_want_i,
    // releases
    output logic                           ret_valid_o,
    output logic            [   CellW-1:0] ret_cell_o,
    output logic                           rel_valid_o,
    output sl_buf_rel_t                    rel_o,
    input  logic                           rel_ready_i,
    output logic                           dec_valid_o,
    output sl_buf_rel_t                    dec_o,
    input  logic                           dec_ready_i
);

  `include "sl_assert.svh"

  typedef enum logic [1:0] {
    StIdle   = 2'd0,
    StActive = 2'd1,
    StFinish = 2'd2
  } state_e;

  // ===========================================================================
  // Context state
  // ===========================================================================

  state_e                    st_q      [NumCtx];
  logic     [    NumCtx-1:0] pend_q;
  logic     [    NumCtx-1:0] first_q;
  logic     [    NumCtx-1:0] abandon_q;
  logic     [    NumCtx-1:0] pushed_q;
  logic     [     CellW-1:0] cur_q     [NumCtx];
  logic     [FrameCellW-1:0] left_q    [NumCtx];
  logic     [FrameCellW-1:0] ncells_q  [NumCtx];
  sl_desc_t                  desc_q    [NumCtx];
  logic     [    QueueW-1:0] queue_q   [NumCtx];
  logic     [  NumPorts-1:0] port_up_q;

  state_e                    st_d      [NumCtx];
  logic     [    NumCtx-1:0] pend_d;
  logic     [    NumCtx-1:0] first_d;
  logic     [    NumCtx-1:0] abandon_d;
  logic     [     CellW-1:0] cur_d     [NumCtx];
  logic     [FrameCellW-1:0] left_d    [NumCtx];

  logic     [    NumCtx-1:0] start;
  logic     [    NumCtx-1:0] ctx_up;

  always_comb begin
    start = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (rd_start_valid_i[p]) begin
        start[ctx_of(PortW'(p), rd_start_i[p].preemptable)] = 1'b1;
      end
    end
    for (int c = 0; c < NumCtx; c++) begin
      ctx_up[c] = port_up_q[c>>1];
    end
  end

  // ===========================================================================
  // Read arbiter
  // ===========================================================================

  // A read is issued only with a free egress slot beyond the cell still on its
  // way and the one pushed last cycle, because the slot count lags a push.
  logic [NumCtx-1:0] eligible;
  logic [NumCtx-1:0] lead;
  logic [NumCtx-1:0] lead_eligible;
  logic [  CtxW-1:0] rr_ptr_q;
  logic [  CtxW-1:0] grant;
  logic              grant_valid;
  logic              rd_req_valid_q;
  logic [  CtxW-1:0] rd_req_ctx_q;
  logic [ CellW-1:0] rd_req_cell_q;

  // A context leads when its class wants the line or the other class of its
  // port does not, and leading contexts are served first. A context that
  // fills behind the class on the line then takes only spare reads, because
  // with both classes busy on every port a plain round robin over 16
  // contexts falls below line rate.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      eligible[c] = st_q[c] == StActive && !pend_q[c] && !abandon_q[c] && ctx_up[c] &&
          left_q[c] != '0 &&
          eg_free_i[c] > FifoCntW'(eg_valid_o[c]) + FifoCntW'(pushed_q[c]);
      lead[c] = eg_want_i[c] || !eg_want_i[c^1];
    end
    lead_eligible = eligible & lead;
    grant_valid = |eligible;
    grant = (|lead_eligible) ? rr_pick(lead_eligible, rr_ptr_q) : rr_pick(eligible, rr_ptr_q);
  end

  assign rd_req_o.valid = rd_req_valid_q;
  assign rd_req_o.ctx   = rd_req_ctx_q;
  assign rd_req_o.index = rd_req_cell_q;

  // ===========================================================================
  // Read response
  // ===========================================================================

  logic        resp_mine [NumCtx];
  logic        push;
  sl_tx_cell_t eg_cell_q;
  sl_tx_cell_t eg_cell_d;
  logic        resp_last;

  always_comb begin
    resp_last = left_q[rd_resp_i.ctx] == FrameCellW'(1);
    push = rd_resp_i.valid && !abandon_q[rd_resp_i.ctx] && ctx_up[rd_resp_i.ctx];
    eg_cell_d = '0;
    eg_cell_d.data = rd_resp_i.data;
    eg_cell_d.nbytes = rd_resp_i.link.nbytes;
    eg_cell_d.first = first_q[rd_resp_i.ctx];
    eg_cell_d.last = resp_last;
    eg_cell_d.aborted = 1'b0;
    if (first_q[rd_resp_i.ctx]) begin
      eg_cell_d.meta.insert_tag = desc_q[rd_resp_i.ctx].insert_tag;
      eg_cell_d.meta.handle     = HandleW'(desc_q[rd_resp_i.ctx].stream);
      eg_cell_d.meta.seq        = desc_q[rd_resp_i.ctx].seq;
      eg_cell_d.meta.len        = desc_q[rd_resp_i.ctx].len;
    end
    for (int c = 0; c < NumCtx; c++) begin
      resp_mine[c] = rd_resp_i.valid && rd_resp_i.ctx == CtxW'(c);
    end
  end

  // ===========================================================================
  // Finish arbiter
  // ===========================================================================

  // Finishing contexts are served one per cycle, lowest first. A context waits
  // until its last push has been seen by the egress FIFO.
  logic [NumCtx-1:0] need_rel;
  logic [NumCtx-1:0] need_dec;
  logic [NumCtx-1:0] can_finish;
  logic              fin_valid;
  logic [  CtxW-1:0] fin_ctx;
  logic              rel_free;
  logic              dec_free;

  assign rel_free = !rel_valid_o || rel_ready_i;
  assign dec_free = !dec_valid_o || dec_ready_i;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      need_rel[c] = !desc_q[c].multicast && abandon_q[c] && left_q[c] != '0;
      need_dec[c] = desc_q[c].multicast;
      can_finish[c] = st_q[c] == StFinish && !eg_valid_o[c] && (!need_rel[c] || rel_free) &&
          (!need_dec[c] || dec_free);
    end
    fin_valid = |can_finish;
    fin_ctx   = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (can_finish[c]) begin
        fin_ctx = CtxW'(c);
      end
    end
  end

  // ===========================================================================
  // Context updates
  // ===========================================================================

  always_comb begin
    st_d      = st_q;
    pend_d    = pend_q;
    first_d   = first_q;
    abandon_d = abandon_q;
    cur_d     = cur_q;
    left_d    = left_q;
    for (int c = 0; c < NumCtx; c++) begin
      if (st_q[c] == StActive && !ctx_up[c]) begin
        abandon_d[c] = 1'b1;
      end
      if (eg_valid_o[c] && !eg_ready_i[c]) begin
        abandon_d[c] = 1'b1;
      end
      if (grant_valid && grant == CtxW'(c)) begin
        pend_d[c] = 1'b1;
      end
      if (resp_mine[c]) begin
        pend_d[c]  = 1'b0;
        first_d[c] = 1'b0;
        cur_d[c]   = rd_resp_i.link.next;
        left_d[c]  = left_q[c] - 1'b1;
      end
      if (st_q[c] == StActive && !pend_d[c] && (left_d[c] == '0 || abandon_d[c])) begin
        st_d[c] = StFinish;
      end
      if (fin_valid && fin_ctx == CtxW'(c)) begin
        st_d[c] = StIdle;
      end
      if (start[c]) begin
        st_d[c]      = StActive;
        pend_d[c]    = 1'b0;
        first_d[c]   = 1'b1;
        abandon_d[c] = 1'b0;
        cur_d[c]     = rd_start_i[c>>1].desc.head;
        left_d[c]    = cells_of_len(rd_start_i[c>>1].desc.len);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int c = 0; c < NumCtx; c++) begin
        st_q[c] <= StIdle;
      end
      pend_q          <= '0;
      first_q         <= '0;
      abandon_q       <= '0;
      pushed_q        <= '0;
      port_up_q       <= '0;
      rr_ptr_q        <= '0;
      rd_req_valid_q  <= 1'b0;
      rd_idle_o       <= '0;
      eg_valid_o      <= '0;
      ret_valid_o     <= 1'b0;
      rel_valid_o     <= 1'b0;
      dec_valid_o     <= 1'b0;
      rd_done_valid_o <= 1'b0;
    end else begin
      st_q           <= st_d;
      pend_q         <= pend_d;
      first_q        <= first_d;
      abandon_q      <= abandon_d;
      pushed_q       <= eg_valid_o & eg_ready_i;
      port_up_q      <= port_up_i;
      rd_req_valid_q <= grant_valid;
      if (grant_valid) begin
        rr_ptr_q <= grant + 1'b1;
      end
      for (int c = 0; c < NumCtx; c++) begin
        rd_idle_o[c]  <= st_q[c] == StIdle && !start[c];
        eg_valid_o[c] <= push && rd_resp_i.ctx == CtxW'(c);
      end
      ret_valid_o <= rd_resp_i.valid && !desc_q[rd_resp_i.ctx].multicast;
      if (rel_free) begin
        rel_valid_o <= fin_valid && need_rel[fin_ctx];
      end
      if (dec_free) begin
        dec_valid_o <= fin_valid && need_dec[fin_ctx];
      end
      rd_done_valid_o <= fin_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    cur_q  <= cur_d;
    left_q <= left_d;
    if (grant_valid) begin
      rd_req_ctx_q  <= grant;
      rd_req_cell_q <= cur_q[grant];
    end
    for (int c = 0; c < NumCtx; c++) begin
      if (start[c]) begin
        desc_q[c]   <= rd_start_i[c>>1].desc;
        queue_q[c]  <= rd_start_i[c>>1].queue_id;
        ncells_q[c] <= cells_of_len(rd_start_i[c>>1].desc.len);
      end
    end
    if (push) begin
      eg_cell_q <= eg_cell_d;
    end
    ret_cell_o <= rd_resp_i.index;
    if (fin_valid) begin
      rd_done_o.port      <= PortW'(fin_ctx >> 1);
      rd_done_o.queue_id  <= queue_q[fin_ctx];
      rd_done_o.ncells    <= ncells_q[fin_ctx];
      rd_done_o.len       <= desc_q[fin_ctx].len;
      rd_done_o.abandoned <= abandon_q[fin_ctx];
      if (rel_free) begin
        rel_o.head   <= cur_q[fin_ctx];
        rel_o.ncells <= left_q[fin_ctx];
      end
      if (dec_free) begin
        dec_o.head   <= desc_q[fin_ctx].head;
        dec_o.ncells <= ncells_q[fin_ctx];
      end
    end
  end

  // One cell register feeds every egress FIFO, because at most one cell is
  // read per cycle.
  for (genvar c = 0; c < NumCtx; c++) begin : g_eg
    assign eg_cell_o[c] = eg_cell_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_check
    `SL_ASSERT(a_start_idle, start[c] |-> st_q[c] == StIdle, clk_i, rst_n_i)
    `SL_ASSERT(a_eg_ready, eg_valid_o[c] && port_up_q[c>>1] && port_up_i[c>>1] |-> eg_ready_i[c],
               clk_i, rst_n_i)
  end
  `SL_ASSERT(a_resp_pending, rd_resp_i.valid |-> pend_q[rd_resp_i.ctx], clk_i, rst_n_i)
  `SL_ASSERT(a_resp_last, rd_resp_i.valid |-> rd_resp_i.link.last == resp_last, clk_i, rst_n_i)
  `SL_ASSERT(a_eg_onehot, $onehot0(eg_valid_o), clk_i, rst_n_i)
  `SL_ASSERT(a_lead_first, grant_valid && |lead_eligible |-> lead[grant], clk_i, rst_n_i)
  `SL_ASSERT_HANDSHAKE(a_rel_hs, rel_valid_o, rel_ready_i, rel_o, clk_i, rst_n_i)
  `SL_ASSERT_HANDSHAKE(a_dec_hs, dec_valid_o, dec_ready_i, dec_o, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_start_known, rd_start_valid_i, clk_i, rst_n_i)
`endif

endmodule
