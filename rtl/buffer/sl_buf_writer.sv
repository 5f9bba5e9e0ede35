// =============================================================================
// sl_buf_writer.sv: writer contexts and cell write arbiter
// =============================================================================

module sl_buf_writer
  import sl_pkg::*;
  import sl_buf_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_n_i,
    input  logic           [NumPorts-1:0] port_up_i,
    // ingress cells
    input  logic           [NumPorts-1:0] cell_valid_i,
    input  sl_rx_cell_t                   cell_i         [NumPorts],
    output logic           [NumPorts-1:0] cell_ready_o,
    // bank of the cell read in the same cycle
    input  logic                          rd_busy_valid_i,
    input  logic           [   BankW-1:0] rd_busy_bank_i,
    // allocation
    input  logic                          alloc_valid_i,
    input  logic           [   CellW-1:0] alloc_cell_i,
    output logic                          alloc_take_o,
    input  logic                          free_empty_i,
    // cell writes
    output sl_buf_wr_req_t                wr_req_o,
    // completions
    output logic                          done_valid_o,
    output sl_frame_done_t                done_o,
    input  logic                          done_ready_i,
    // unused cells of abandoned frames
    output logic                          rel_valid_o,
    output sl_buf_rel_t                   rel_o,
    input  logic                          rel_ready_i
);

  `include "sl_assert.svh"

  localparam int unsigned SkidDepth = 2;
  localparam int unsigned SkidIdxW = $clog2(SkidDepth);
  localparam int unsigned SkidCntW = SkidIdxW + 1;
  localparam int unsigned DoneDepth = 2;
  localparam int unsigned DoneIdxW = $clog2(DoneDepth);
  localparam int unsigned DoneCntW = DoneIdxW + 1;

  typedef struct packed {
    logic                 first;
    logic [FrameNumW-1:0] fnum;
  } skid_tag_t;

  // ===========================================================================
  // Ingress staging per context
  // ===========================================================================

  // The staging buffer is a ring with a read pointer, so the late write grant
  // only steps the pointer and moves no cell data.
  logic        [NumPorts-1:0] port_up_q;
  sl_rx_cell_t                skid_q      [NumCtx] [SkidDepth];
  skid_tag_t                  skid_tag_q  [NumCtx] [SkidDepth];
  logic        [SkidCntW-1:0] skid_cnt_q  [NumCtx];
  logic        [SkidIdxW-1:0] skid_rd_q   [NumCtx];
  logic        [SkidIdxW-1:0] skid_wr     [NumCtx];
  logic        [  NumCtx-1:0] head_last_q;
  logic        [  NumCtx-1:0] head_last_d;
  logic        [  NumCtx-1:0] push;
  logic        [  NumCtx-1:0] pop;
  logic        [  NumCtx-1:0] ctx_up;
  sl_rx_cell_t                head_cell   [NumCtx];
  skid_tag_t                  head_tag    [NumCtx];
  skid_tag_t                  next_tag    [NumCtx];
  logic        [  NumCtx-1:0] has;
  logic        [  NumCtx-1:0] abort_q;

  // A port takes no cell while one of its contexts still owes an abort
  // completion. Frames that arrive meanwhile stay in the receive crossing, so
  // a second port-down cannot strand them in the staging buffer.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      cell_ready_o[p] = !port_up_q[p] || (!abort_q[2*p] && !abort_q[2*p+1] &&
          skid_cnt_q[2*p] < SkidCntW'(SkidDepth) && skid_cnt_q[2*p+1] < SkidCntW'(SkidDepth));
    end
    for (int c = 0; c < NumCtx; c++) begin
      ctx_up[c] = port_up_q[c>>1];
      push[c] = cell_valid_i[c>>1] && cell_ready_o[c>>1] && ctx_up[c] &&
          cell_i[c>>1].preemptable == c[0];
      skid_wr[c] = skid_rd_q[c] + SkidIdxW'(skid_cnt_q[c]);
      head_cell[c] = skid_q[c][skid_rd_q[c]];
      head_tag[c] = skid_tag_q[c][skid_rd_q[c]];
      next_tag[c] = skid_tag_q[c][skid_rd_q[c]+1'b1];
    end
  end

  // Last flag of the head cell
  //
  // The flag has its own register for the arbiters, because the read pointer
  // that selects the head cell drives every bit of both staged cells.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      head_last_d[c] = head_last_q[c];
      if (pop[c] || skid_cnt_q[c] == '0) begin
        head_last_d[c] = (skid_cnt_q[c] == SkidCntW'(SkidDepth)) ?
            skid_q[c][skid_rd_q[c]+1'b1].last : cell_i[c>>1].last;
      end
    end
  end

  // ===========================================================================
  // Frame numbering
  // ===========================================================================

  // Only the last cell carries the frame number, so frame starts of both
  // classes are counted per port to number aborted frames. The count restarts
  // at zero when the port goes down, as only a port reset does that while the
  // core runs, and each last cell of the port's latest frame sets it again
  // after a core reset alone.
  logic      [FrameNumW-1:0] port_fnum_q    [NumPorts];
  logic      [ NumPorts-1:0] latest_class_q;
  logic      [   NumCtx-1:0] start_q;
  logic      [FrameNumW-1:0] arrive_fnum_q  [  NumCtx];
  logic      [FrameNumW-1:0] port_fnum_d    [NumPorts];
  logic      [ NumPorts-1:0] latest_class_d;
  logic      [   NumCtx-1:0] start_d;
  logic      [FrameNumW-1:0] arrive_fnum_d  [  NumCtx];
  skid_tag_t                 push_tag       [  NumCtx];
  logic      [   NumCtx-1:0] resync;

  always_comb begin
    port_fnum_d    = port_fnum_q;
    latest_class_d = latest_class_q;
    start_d        = start_q;
    arrive_fnum_d  = arrive_fnum_q;
    for (int c = 0; c < NumCtx; c++) begin
      push_tag[c].first = start_q[c];
      push_tag[c].fnum = start_q[c] ? port_fnum_q[c>>1] : arrive_fnum_q[c];
      resync[c] = cell_i[c>>1].last && (start_q[c] || latest_class_q[c>>1] == c[0]);
      if (push[c]) begin
        start_d[c] = cell_i[c>>1].last;
        if (start_q[c]) begin
          arrive_fnum_d[c]     = port_fnum_q[c>>1];
          port_fnum_d[c>>1]    = port_fnum_q[c>>1] + 1'b1;
          latest_class_d[c>>1] = c[0];
        end
        if (resync[c]) begin
          port_fnum_d[c>>1] = cell_i[c>>1].fend.frame_num + 1'b1;
        end
      end
      if (!ctx_up[c]) begin
        start_d[c]        = 1'b1;
        port_fnum_d[c>>1] = '0;
      end
    end
  end

  // ===========================================================================
  // Context state
  // ===========================================================================

  logic           [    NumCtx-1:0] cur_valid_q;
  logic           [     CellW-1:0] cur_q            [   NumCtx];
  logic           [     CellW-1:0] head_q           [   NumCtx];
  logic           [FrameCellW-1:0] ncells_q         [   NumCtx];
  logic           [      LenW-1:0] bytes_q          [   NumCtx];
  logic           [ CellByteW-1:0] bytes_add_q      [   NumCtx];
  logic           [ FrameNumW-1:0] open_fnum_q      [   NumCtx];
  logic           [    NumCtx-1:0] drop_q;
  logic           [    NumCtx-1:0] open_q;
  logic           [ FrameNumW-1:0] abort_fnum_q     [   NumCtx];
  logic           [    NumCtx-1:0] abort_next_q;
  logic           [ FrameNumW-1:0] abort_next_fnum_q[   NumCtx];

  // ===========================================================================
  // Completion batch
  // ===========================================================================

  // Completions of one cycle wait in a batch and leave it lowest context
  // first. New completions are only allowed when the batch will be empty, so
  // frames of later cycles never overtake.
  logic           [    NumCtx-1:0] batch_q;
  sl_frame_done_t                  batch_rec_q      [   NumCtx];
  sl_frame_done_t                  done_fifo_q      [DoneDepth];
  logic           [  DoneCntW-1:0] done_cnt_q;
  logic                            drain;
  logic           [      CtxW-1:0] drain_ctx;
  logic                            can_complete_q;
  logic           [    NumCtx-1:0] last_ok_q;
  logic           [    NumCtx-1:0] batch_free;

  // A batch entry is rewritten every cycle that it holds no completion, so
  // that its write enable does not wait for the grants.
  always_comb begin
    drain = (batch_q != '0) && (done_cnt_q < DoneCntW'(DoneDepth));
    drain_ctx = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (batch_q[c]) begin
        drain_ctx = CtxW'(c);
      end
    end
    batch_free = ~batch_q | (drain ? first_hot(batch_q) : '0);
  end

  // ===========================================================================
  // Eligibility
  // ===========================================================================

  logic              exhausted;
  logic [NumCtx-1:0] wr_ok;
  logic [NumCtx-1:0] head_ok;
  logic [NumCtx-1:0] drop_now;
  logic [NumCtx-1:0] bank_busy;

  assign exhausted = free_empty_i;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      has[c] = skid_cnt_q[c] != '0 && ctx_up[c] && !abort_q[c];
      bank_busy[c] = rd_busy_valid_i && bank_of(cur_q[c]) == rd_busy_bank_i;
      wr_ok[c] = has[c] && !drop_q[c] && cur_valid_q[c] && !bank_busy[c] &&
          (head_last_q[c] ? last_ok_q[c] : (alloc_valid_i || exhausted));
      head_ok[c] = has[c] && !drop_q[c] && !cur_valid_q[c] && alloc_valid_i;
      drop_now[c] = has[c] && (drop_q[c] || (!cur_valid_q[c] && exhausted)) && last_ok_q[c];
    end
  end

  // ===========================================================================
  // Write and head arbiters
  // ===========================================================================

  // The grants are one-hot and select by AND-OR, so that no encoded index
  // sits between the arbiters and the wide muxes.
  logic                     wr_any;
  logic        [NumCtx-1:0] wr_hot;
  logic        [  CtxW-1:0] wr_grant;
  logic        [  CtxW-1:0] wr_ptr_q;
  logic                     wr_last;
  logic                     wr_need_alloc;
  logic                     wr_overflow;
  logic        [NumCtx-1:0] head_pick;
  logic        [NumCtx-1:0] head_hot;
  logic                     head_any;
  logic        [  CtxW-1:0] head_grant;
  logic        [  CtxW-1:0] head_ptr_q;
  logic        [ CellW-1:0] wr_index;
  sl_rx_cell_t              wr_cell;

  always_comb begin
    wr_any   = |wr_ok;
    wr_hot   = rr_pick_hot(wr_ok, wr_ptr_q);
    wr_grant = hot_index(wr_hot);
    wr_last  = 1'b0;
    wr_index = '0;
    wr_cell  = '0;
    for (int c = 0; c < NumCtx; c++) begin
      wr_last  = wr_last | (wr_hot[c] & head_last_q[c]);
      wr_index = wr_index | (wr_hot[c] ? cur_q[c] : '0);
      wr_cell  = wr_cell | (wr_hot[c] ? head_cell[c] : '0);
    end
    wr_need_alloc = !wr_last && alloc_valid_i;
    wr_overflow   = !wr_last && !alloc_valid_i;

    head_pick     = rr_pick_hot(head_ok, head_ptr_q);
    head_grant    = hot_index(head_pick);
    head_any      = (|head_ok) && !(wr_any && wr_need_alloc);
    head_hot      = head_any ? head_pick : '0;
    alloc_take_o  = (wr_any && wr_need_alloc) || head_any;
  end

  always_comb begin
    wr_req_o.valid       = wr_any;
    wr_req_o.index       = wr_index;
    wr_req_o.data        = wr_cell.data;
    wr_req_o.link.next   = wr_need_alloc ? alloc_cell_i : '0;
    wr_req_o.link.nbytes = wr_cell.nbytes;
    wr_req_o.link.last   = wr_last || wr_overflow;
  end

  // ===========================================================================
  // Abort
  // ===========================================================================

  // Aborts are taken one per cycle because each may give back one unused
  // cell through a single release register. In the first cycle that a port
  // is down, each context counts the frames whose cells it holds: the open
  // frame and every frame that starts in the staging buffer, at most two.
  // Each of them gets its own completion.
  logic [NumCtx-1:0] abort_start;
  logic [NumCtx-1:0] second_frame;
  logic [FrameNumW-1:0] first_frame_fnum[NumCtx];

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      abort_start[c] = !ctx_up[c] && !abort_q[c] && (open_q[c] || skid_cnt_q[c] != '0);
      first_frame_fnum[c] = open_q[c] ? open_fnum_q[c] : head_tag[c].fnum;
      second_frame[c] = skid_cnt_q[c] == SkidCntW'(SkidDepth) && next_tag[c].first;
    end
  end

  logic              rel_free;
  logic [NumCtx-1:0] abort_ok;
  logic              abort_go;
  logic [  CtxW-1:0] abort_ctx;

  assign rel_free = !rel_valid_o || rel_ready_i;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      abort_ok[c] = abort_q[c] && can_complete_q && (!cur_valid_q[c] || rel_free);
    end
    abort_go  = |abort_ok;
    abort_ctx = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (abort_ok[c]) begin
        abort_ctx = CtxW'(c);
      end
    end
  end

  // ===========================================================================
  // Context updates
  // ===========================================================================

  logic           [    NumCtx-1:0] cur_valid_d;
  logic           [     CellW-1:0] cur_d        [NumCtx];
  logic           [     CellW-1:0] head_d       [NumCtx];
  logic           [FrameCellW-1:0] ncells_d     [NumCtx];
  logic           [      LenW-1:0] bytes_d      [NumCtx];
  logic           [ CellByteW-1:0] bytes_add_d  [NumCtx];
  logic           [    NumCtx-1:0] drop_d;
  logic           [    NumCtx-1:0] open_d;
  logic           [    NumCtx-1:0] abort_d;
  logic           [    NumCtx-1:0] abort_next_d;
  logic           [ FrameNumW-1:0] abort_fnum_d [NumCtx];
  logic           [ FrameNumW-1:0] open_fnum_d  [NumCtx];
  logic           [    NumCtx-1:0] complete;
  sl_frame_done_t                  comp_rec     [NumCtx];
  logic           [FrameCellW-1:0] ncells_inc   [NumCtx];
  logic           [      LenW-1:0] bytes_sum    [NumCtx];

  // Sums ahead of the grant
  //
  // The byte count takes the cell written in the previous cycle, so the grant
  // only loads the byte count of the written cell and never feeds the adder.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ncells_inc[c] = ncells_q[c] + 1'b1;
      bytes_sum[c]  = bytes_q[c] + LenW'(bytes_add_q[c]);
    end
  end

  // Completion records
  //
  // The kind of completion a context can make follows from its registers
  // alone, because a write, a drop and an abort exclude each other. The record
  // is therefore built before any grant, and it is only used once complete is
  // set.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      comp_rec[c]             = '0;
      comp_rec[c].port        = PortW'(c >> 1);
      comp_rec[c].preemptable = c[0];
      comp_rec[c].head        = head_q[c];
      comp_rec[c].ncells      = ncells_q[c];
      comp_rec[c].fend        = head_cell[c].fend;
      if (abort_q[c]) begin
        comp_rec[c].fend.frame_num = abort_fnum_q[c];
        comp_rec[c].fend.len       = bytes_sum[c];
        comp_rec[c].fend.err       = RxErrAbort;
        comp_rec[c].fend.hdr_lost  = 1'b0;
      end else if (cur_valid_q[c] && !drop_q[c]) begin
        comp_rec[c].ncells = ncells_inc[c];
      end else if (head_cell[c].fend.err == RxErrNone) begin
        comp_rec[c].fend.err = RxErrOverflow;
      end
    end
  end

  always_comb begin
    cur_valid_d  = cur_valid_q;
    cur_d        = cur_q;
    head_d       = head_q;
    ncells_d     = ncells_q;
    bytes_d      = bytes_sum;
    bytes_add_d  = '{default: '0};
    drop_d       = drop_q;
    open_d       = open_q;
    abort_d      = abort_q;
    abort_next_d = abort_next_q;
    abort_fnum_d = abort_fnum_q;
    open_fnum_d  = open_fnum_q;
    complete     = '0;
    pop          = '0;
    for (int c = 0; c < NumCtx; c++) begin
      // cell written
      if (wr_hot[c]) begin
        pop[c]         = 1'b1;
        ncells_d[c]    = ncells_inc[c];
        bytes_add_d[c] = head_cell[c].nbytes;
        if (head_last_q[c]) begin
          complete[c]    = 1'b1;
          cur_valid_d[c] = 1'b0;
          open_d[c]      = 1'b0;
        end else if (!alloc_valid_i) begin
          cur_valid_d[c] = 1'b0;
          drop_d[c]      = 1'b1;
        end
      end

      // head cell allocated
      if (head_hot[c]) begin
        cur_valid_d[c] = 1'b1;
        open_d[c]      = 1'b1;
      end

      // A context without a cell, or whose cell is written, loads the cell on
      // offer, and one without a frame loads it as its head. Both copies are
      // only used once the allocation is made, so the grants never select
      // these registers.
      if (!cur_valid_q[c] || wr_hot[c]) begin
        cur_d[c] = alloc_cell_i;
      end
      if (!open_q[c]) begin
        head_d[c] = alloc_cell_i;
      end

      // rest of an overflowed frame dropped
      if (drop_now[c]) begin
        pop[c]    = 1'b1;
        drop_d[c] = 1'b1;
        open_d[c] = 1'b1;
        if (head_last_q[c]) begin
          complete[c] = 1'b1;
          drop_d[c]   = 1'b0;
          open_d[c]   = 1'b0;
        end
      end

      // number of the frame in the context
      if (!open_q[c]) begin
        open_fnum_d[c] = head_tag[c].fnum;
      end

      // port down
      if (abort_start[c]) begin
        abort_d[c]      = 1'b1;
        abort_fnum_d[c] = first_frame_fnum[c];
        abort_next_d[c] = second_frame[c];
      end
      if (abort_go && abort_ctx == CtxW'(c)) begin
        complete[c]     = 1'b1;
        abort_d[c]      = abort_next_q[c];
        abort_next_d[c] = 1'b0;
        abort_fnum_d[c] = abort_next_fnum_q[c];
        cur_valid_d[c]  = 1'b0;
        drop_d[c]       = 1'b0;
        open_d[c]       = 1'b0;
      end

      if (complete[c]) begin
        ncells_d[c]    = '0;
        bytes_d[c]     = '0;
        bytes_add_d[c] = '0;
      end
    end
  end

  // ===========================================================================
  // Completion permission of the next cycle
  // ===========================================================================

  // Whether the batch can take completions in the next cycle is registered,
  // so that the batch and the done count never feed the arbiters or the
  // allocation. Each context has its own copy (last_ok_q) that also admits a
  // cell that is not the last, to keep the load on each register small.
  //
  // Completions other than a granted last cell follow from registers, so the
  // late write grant only enters through wr_done. Completions are only made
  // while can_complete_q is set, and the batch then drains to empty, so what
  // remains of the batch only counts while can_complete_q is clear.
  logic [  NumCtx-1:0] batch_rest;
  logic [  NumCtx-1:0] early_done;
  logic                wr_done;
  logic                early_zero;
  logic                batch_zero_d;
  logic                batch_one_d;
  logic [DoneCntW-1:0] done_cnt_d;
  logic                can_complete_d;
  logic [  NumCtx-1:0] last_ok_d;

  always_comb begin
    batch_rest = batch_q & ~(drain ? first_hot(batch_q) : '0);
    for (int c = 0; c < NumCtx; c++) begin
      early_done[c] = (drop_now[c] && head_last_q[c]) || (abort_go && abort_ctx == CtxW'(c));
    end
    wr_done = wr_any && wr_last;
    early_zero = early_done == '0;

    if (can_complete_q) begin
      batch_zero_d = early_zero && !wr_done;
      batch_one_d  = early_zero ? wr_done : ($onehot(early_done) && !wr_done);
    end else begin
      batch_zero_d = 1'b0;
      batch_one_d  = $onehot(drain ? batch_q & (batch_q - 1'b1) : batch_q);
    end
    done_cnt_d = done_cnt_q + DoneCntW'(drain) - DoneCntW'(done_valid_o && done_ready_i);
    can_complete_d = batch_zero_d || (batch_one_d && done_cnt_d < DoneCntW'(DoneDepth));
    last_ok_d = ~head_last_d | {NumCtx{can_complete_d}};
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      port_up_q      <= '0;
      head_last_q    <= '0;
      cur_valid_q    <= '0;
      drop_q         <= '0;
      open_q         <= '0;
      abort_q        <= '0;
      abort_next_q   <= '0;
      start_q        <= '1;
      latest_class_q <= '0;
      batch_q        <= '0;
      done_cnt_q     <= '0;
      can_complete_q <= 1'b1;
      last_ok_q      <= '1;
      wr_ptr_q       <= '0;
      head_ptr_q     <= '0;
      rel_valid_o    <= 1'b0;
      for (int c = 0; c < NumCtx; c++) begin
        skid_cnt_q[c] <= '0;
        skid_rd_q[c]  <= '0;
        ncells_q[c]   <= '0;
        bytes_q[c]    <= '0;
        bytes_add_q[c] <= '0;
      end
      for (int p = 0; p < NumPorts; p++) begin
        port_fnum_q[p] <= '0;
      end
    end else begin
      port_up_q      <= port_up_i;
      head_last_q    <= head_last_d;
      cur_valid_q    <= cur_valid_d;
      drop_q         <= drop_d;
      open_q         <= open_d;
      abort_q        <= abort_d;
      abort_next_q   <= abort_next_d;
      start_q        <= start_d;
      latest_class_q <= latest_class_d;
      port_fnum_q    <= port_fnum_d;
      ncells_q       <= ncells_d;
      bytes_q        <= bytes_d;
      bytes_add_q    <= bytes_add_d;
      if (wr_any) begin
        wr_ptr_q <= wr_grant + 1'b1;
      end
      if (head_any) begin
        head_ptr_q <= head_grant + 1'b1;
      end
      for (int c = 0; c < NumCtx; c++) begin
        if (pop[c]) begin
          skid_rd_q[c] <= skid_rd_q[c] + 1'b1;
        end
        if (!ctx_up[c]) begin
          skid_cnt_q[c] <= '0;
        end else begin
          skid_cnt_q[c] <= skid_cnt_q[c] + SkidCntW'(push[c]) - SkidCntW'(pop[c]);
        end
      end
      batch_q        <= batch_rest | complete;
      done_cnt_q     <= done_cnt_d;
      can_complete_q <= can_complete_d;
      last_ok_q      <= last_ok_d;
      if (rel_free) begin
        rel_valid_o <= abort_go && cur_valid_q[abort_ctx];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cur_q         <= cur_d;
    head_q        <= head_d;
    arrive_fnum_q <= arrive_fnum_d;
    open_fnum_q   <= open_fnum_d;
    abort_fnum_q  <= abort_fnum_d;
    for (int c = 0; c < NumCtx; c++) begin
      if (abort_start[c]) begin
        abort_next_fnum_q[c] <= next_tag[c].fnum;
      end
      if (push[c]) begin
        skid_q[c][skid_wr[c]]     <= cell_i[c>>1];
        skid_tag_q[c][skid_wr[c]] <= push_tag[c];
      end
      if (batch_free[c]) begin
        batch_rec_q[c] <= comp_rec[c];
      end
    end
    if (done_valid_o && done_ready_i) begin
      done_fifo_q[0] <= done_fifo_q[1];
    end
    if (drain) begin
      done_fifo_q[DoneIdxW'(done_cnt_q - DoneCntW'(done_valid_o && done_ready_i))] <=
          batch_rec_q[drain_ctx];
    end
    if (rel_free && abort_go) begin
      rel_o.head   <= cur_q[abort_ctx];
      rel_o.ncells <= FrameCellW'(1);
    end
  end

  assign done_valid_o = done_cnt_q != '0;
  assign done_o       = done_fifo_q[0];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The hold check compares with a registered copy rather than $stable,
  // because one simulator samples array elements late in $stable.
  for (genvar p = 0; p < NumPorts; p++) begin : g_port_check
    sl_rx_cell_t held_cell_q;
    logic        held_q;

    always_ff @(posedge clk_i) begin
      held_cell_q <= cell_i[p];
      held_q      <= cell_valid_i[p] && !cell_ready_o[p];
    end

    // a port that goes down may take its cell back
    `SL_ASSERT(a_cell_hs, held_q |-> !port_up_i[p] || (cell_valid_i[p] && cell_i[p] == held_cell_q),
               clk_i, rst_n_i)
  end
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_check
    `SL_ASSERT(a_skid_bound, skid_cnt_q[c] <= SkidCntW'(SkidDepth), clk_i, rst_n_i)
    `SL_ASSERT_NEVER(a_skid_over, push[c] && !pop[c] && skid_cnt_q[c] == SkidCntW'(SkidDepth),
                     clk_i, rst_n_i)
    `SL_ASSERT(a_cur_open, cur_valid_q[c] |-> open_q[c], clk_i, rst_n_i)
    // the first cell of an open frame stays staged until its cell is written
    `SL_ASSERT(a_head_first, skid_cnt_q[c] != '0 && !open_q[c] |-> head_tag[c].first, clk_i,
               rst_n_i)
    `SL_ASSERT(a_head_open,
               skid_cnt_q[c] != '0 && open_q[c] && head_tag[c].first |->
               cur_valid_q[c] && ncells_q[c] == '0,
               clk_i, rst_n_i)
    `SL_ASSERT_NEVER(a_ready_abort, push[c] && abort_q[c], clk_i, rst_n_i)
    `SL_ASSERT(a_head_last, skid_cnt_q[c] != '0 |-> head_last_q[c] == head_cell[c].last, clk_i,
               rst_n_i)
    // Checked only where last_ok_q is read, for a context with a staged cell.
    // An empty context loads its flag from the cell input in every cycle, and
    // that input is unknown while the port offers no cell.
    `SL_ASSERT(a_last_ok_match,
               skid_cnt_q[c] != '0 |-> last_ok_q[c] == (!head_last_q[c] || can_complete_q), clk_i,
               rst_n_i)
  end

  // Frame numbers counted here must match the number on every last cell
  // once the count is known, that is after the port has gone down or after
  // a last cell of the port's latest frame.
  logic [NumPorts-1:0] fnum_known_q;
  logic [  NumCtx-1:0] arrive_known_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      fnum_known_q   <= '0;
      arrive_known_q <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (push[c] && start_q[c]) begin
          arrive_known_q[c] <= fnum_known_q[c>>1];
        end
        if (push[c] && resync[c]) begin
          fnum_known_q[c>>1] <= 1'b1;
        end
        if (port_up_q[c>>1] && !port_up_i[c>>1]) begin
          fnum_known_q[c>>1] <= 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_fnum_check
    logic known;
    assign known = start_q[c] ? fnum_known_q[c>>1] : arrive_known_q[c];
    `SL_ASSERT(
        a_fnum_match,
        push[c] && cell_i[c>>1].last && known |-> push_tag[c].fnum == cell_i[c>>1].fend.frame_num,
        clk_i, rst_n_i)
  end
  `SL_ASSERT(a_take_valid, alloc_take_o |-> alloc_valid_i, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_wr_rd_bank, wr_req_o.valid && rd_busy_valid_i && bank_of(wr_req_o.index
                   ) == rd_busy_bank_i, clk_i, rst_n_i)
  `SL_ASSERT(a_complete_match, can_complete_q == ((batch_q == '0) || ($onehot(batch_q) && drain)),
             clk_i, rst_n_i)
  `SL_ASSERT(a_complete_allowed, complete != '0 |-> can_complete_q, clk_i, rst_n_i)
  `SL_ASSERT(a_early_done, complete == ((wr_hot & head_last_q) | early_done), clk_i, rst_n_i)
  `SL_ASSERT(a_done_bound, done_cnt_q <= DoneCntW'(DoneDepth), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_batch_overrun,
                   (complete & batch_q & ~(drain ? NumCtx'(1) << drain_ctx : '0)) != '0, clk_i,
                   rst_n_i)
  `SL_ASSERT_HANDSHAKE(a_done_hs, done_valid_o, done_ready_i, done_o, clk_i, rst_n_i)
  `SL_ASSERT_HANDSHAKE(a_rel_hs, rel_valid_o, rel_ready_i, rel_o, clk_i, rst_n_i)
`endif

endmodule
