// =============================================================================
// sl_qm_rings.sv: descriptor rings and occupancy of one egress port
// =============================================================================

`include "sl_assert.svh"

module sl_qm_rings
  import sl_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_n_i,
    input  logic                          port_up_i,
    // enqueue
    input  logic                          wr_valid_i,
    input  logic         [    QueueW-1:0] wr_queue_i,
    input  sl_desc_t                      wr_desc_i,
    input  logic         [FrameCellW-1:0] wr_ncells_i,
    // dequeue
    input  logic                          deq_valid_i,
    input  logic         [    QueueW-1:0] deq_queue_i,
    input  logic                          deq_preemptable_i,
    output logic                          rd_start_valid_o,
    output sl_rd_start_t                  rd_start_o,
    // reader completion
    input  logic                          done_valid_i,
    input  logic         [    QueueW-1:0] done_queue_i,
    input  logic         [FrameCellW-1:0] done_ncells_i,
    // flush
    output logic                          flush_req_o,
    input  logic                          flush_grant_i,
    output logic                          flush_valid_o,
    output sl_desc_t                      flush_desc_o,
    output logic         [FrameCellW-1:0] flush_ncells_o,
    // queue state
    output logic         [  DescCntW-1:0] count_o          [NumQueues],
    output logic         [  CellCntW-1:0] occupancy_o      [NumQueues],
    output logic         [ NumQueues-1:0] nonempty_o,
    output logic         [      LenW-1:0] head_len_o       [NumQueues]
);

  localparam int unsigned DescW = $bits(sl_desc_t);
  localparam int unsigned WordW = DescW + FrameCellW;
  localparam int unsigned RamDepth = NumQueues * DescPerQueue;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned LenLanes = 4;
  localparam int unsigned LaneW = $clog2(LenLanes);
  localparam int unsigned LenWordW = LenLanes * LenW;
  localparam int unsigned LenDepth = RamDepth / LenLanes;

  // ===========================================================================
  // Ring state
  // ===========================================================================

  logic [ DescIdxW-1:0] head_q          [NumQueues];
  logic [ DescIdxW-1:0] tail_q          [NumQueues];
  logic [ DescCntW-1:0] count_q         [NumQueues];
  logic [ DescCntW-1:0] marked_q        [NumQueues];
  logic [ CellCntW-1:0] occ_q           [NumQueues];
  logic [     LenW-1:0] head_len_q      [NumQueues];

  logic [NumQueues-1:0] nonempty_q;
  logic                 flush_any_q;
  logic [   QueueW-1:0] flush_pick_q;
  logic [ DescCntW-1:0] count_next      [NumQueues];
  logic [ DescCntW-1:0] marked_next     [NumQueues];
  logic [NumQueues-1:0] marked_any_next;
  logic [NumQueues-1:0] nonempty_next;
  logic [   QueueW-1:0] flush_pick_next;
  logic                 deq_take;
  logic                 flush_take;
  logic                 pop_valid;
  logic [   QueueW-1:0] pop_queue;
  logic [ DescIdxW-1:0] head_next       [NumQueues];
  logic [ RamAddrW-1:0] flush_addr_q;
  logic [ RamAddrW-1:0] flush_next_addr;
  logic [ RamAddrW-1:0] deq_addr;
  logic [ RamAddrW-1:0] deq_next_addr;
  logic [ RamAddrW-1:0] pop_addr;
  logic [ RamAddrW-1:0] next_addr;
  logic [ RamAddrW-1:0] wr_addr;
  logic [NumQueues-1:0] refill_fwd;
  logic [NumQueues-1:0] refill_staged;
  logic                 refill_ram;
  logic                 deq_refill;
  logic                 flush_refill;
  logic                 refill;
  logic                 pop_keeps;

  // The flush grant comes late from the arbiter, so every read address and
  // enable is formed for the dequeue and for the flush apart, and the grant
  // only picks one of them
  always_comb begin
    // A dequeue on a port that is down or still flushing is ignored, because
    // the flush owns its rings
    deq_take = deq_valid_i && port_up_i && !flush_any_q && nonempty_q[deq_queue_i];
    flush_take = flush_grant_i;
    pop_valid = deq_take || flush_take;
    pop_queue = flush_take ? flush_pick_q : deq_queue_i;
    deq_addr = {deq_queue_i, head_q[deq_queue_i]};
    deq_next_addr = {deq_queue_i, head_q[deq_queue_i] + DescIdxW'(1)};
    flush_next_addr = {flush_pick_q, flush_addr_q[DescIdxW-1:0] + DescIdxW'(1)};
    pop_addr = flush_take ? flush_addr_q : deq_addr;
    next_addr = flush_take ? flush_next_addr : deq_next_addr;
    wr_addr = {wr_queue_i, tail_q[wr_queue_i]};

    // The entry behind the head is the one being written exactly when the ring
    // holds one entry
    for (int q = 0; q < NumQueues; q++) begin
      refill_fwd[q] = wr_valid_i && (wr_queue_i == QueueW'(q)) && (count_q[q] == DescCntW'(1));
    end

    // The entry behind the head still sits in the partial tail word when it
    // shares that word and comes before the tail
    for (int q = 0; q < NumQueues; q++) begin
      logic [DescIdxW-1:0] behind;
      behind = head_q[q] + DescIdxW'(1);
      refill_staged[q] = (behind[DescIdxW-1:LaneW] == tail_q[q][DescIdxW-1:LaneW]) &&
                         (behind[LaneW-1:0] < tail_q[q][LaneW-1:0]);
    end

    // The ring keeps a head after the pop, either an older entry or the one
    // written in this cycle
    deq_refill   = deq_take && ((count_q[deq_queue_i] > DescCntW'(1)) ||
                                (wr_valid_i && (wr_queue_i == deq_queue_i)));
    flush_refill = (count_q[flush_pick_q] > DescCntW'(1)) ||
                   (wr_valid_i && (wr_queue_i == flush_pick_q));
    refill = flush_take ? flush_refill : deq_refill;
    refill_ram = flush_take ?
        (flush_refill && !refill_fwd[flush_pick_q] && !refill_staged[flush_pick_q]) :
        (deq_refill && !refill_fwd[deq_queue_i] && !refill_staged[deq_queue_i]);
    pop_keeps = (count_q[pop_queue] > DescCntW'(1)) || (wr_valid_i && (wr_queue_i == pop_queue));
  end

  // Flush choice
  // The lowest queue with a marked entry is flushed first. It is chosen from
  // the marks of the next cycle and held in flops, because the flush grant
  // returns from the arbiter late and must reach the RAM read address.
  always_comb begin
    flush_pick_next = '0;
    for (int q = 0; q < NumQueues; q++) begin
      nonempty_next[q]   = count_next[q] != '0;
      marked_any_next[q] = marked_next[q] != '0;
    end
    for (int q = NumQueues - 1; q >= 0; q--) begin
      if (marked_any_next[q]) flush_pick_next = QueueW'(q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      nonempty_q   <= '0;
      flush_any_q  <= 1'b0;
      flush_pick_q <= '0;
      flush_addr_q <= '0;
    end else begin
      nonempty_q   <= nonempty_next;
      flush_any_q  <= marked_any_next != '0;
      flush_pick_q <= flush_pick_next;
      flush_addr_q <= {flush_pick_next, head_next[flush_pick_next]};
    end
  end

  // The scheduler sees no entry until the flush has taken every marked one
  assign flush_req_o = flush_any_q;
  assign nonempty_o  = flush_any_q ? '0 : nonempty_q;
  assign count_o     = count_q;
  assign occupancy_o = occ_q;
  assign head_len_o  = head_len_q;

  // ===========================================================================
  // Descriptor and length RAMs
  // ===========================================================================

  logic [   WordW-1:0] ram_wdata;
  logic [   WordW-1:0] ram_rdata;
  logic [    LenW-1:0] len_stage_q[NumQueues][LenLanes-1];
  logic [   LaneW-1:0] wr_lane;
  logic                len_we;
  logic [LenWordW-1:0] len_wdata;
  logic [LenWordW-1:0] len_rdata;

  assign ram_wdata = {wr_ncells_i, wr_desc_i};

  sl_ram_1r1w #(
      .Width(WordW),
      .Depth(RamDepth)
  ) u_desc_ram (
      .clk_i  (clk_i),
      .we_i   (wr_valid_i),
      .waddr_i(wr_addr),
      .wdata_i(ram_wdata),
      .re_i   (pop_valid),
      .raddr_i(pop_addr),
      .rdata_o(ram_rdata)
  );

  // Partial tail words
  // Four ring entries in a row share one length word. The word is written
  // whole with its last length, and its earlier lengths wait here. By then
  // the entries of the previous lap in that word have all been popped, while
  // a partial write would overwrite those still queued in a full ring.
  assign wr_lane = wr_addr[LaneW-1:0];
  assign len_we  = wr_valid_i && (wr_lane == LaneW'(LenLanes - 1));

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NumQueues; q++) begin
      for (int lane = 0; lane < LenLanes - 1; lane++) begin
        if (wr_valid_i && (wr_queue_i == QueueW'(q)) && (wr_lane == LaneW'(lane))) begin
          len_stage_q[q][lane] <= wr_desc_i.len;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LenLanes - 1; lane++) begin
      len_wdata[lane*LenW+:LenW] = len_stage_q[wr_queue_i][lane];
    end
    len_wdata[(LenLanes-1)*LenW+:LenW] = wr_desc_i.len;
  end

  // Lengths of every whole word, read at the entry behind a popped head to
  // refresh the head length
  sl_ram_1r1w #(
      .Width(LenWordW),
      .Depth(LenDepth)
  ) u_len_ram (
      .clk_i  (clk_i),
      .we_i   (len_we),
      .waddr_i(wr_addr[RamAddrW-1:LaneW]),
      .wdata_i(len_wdata),
      .re_i   (refill_ram),
      .raddr_i(next_addr[RamAddrW-1:LaneW]),
      .rdata_o(len_rdata)
  );

  // ===========================================================================
  // Read return
  // ===========================================================================

  logic                          deq_pending_q;
  logic                          flush_pending_q;
  logic         [    QueueW-1:0] pop_queue_q;
  logic                          pop_preempt_q;
  logic                          refill_q;
  logic                          refill_fwd_q;
  logic         [      LenW-1:0] refill_fwd_len_q;
  logic                          refill_staged_q;
  logic         [     LaneW-1:0] refill_lane_q;
  logic         [      LenW-1:0] refill_len;

  logic                          start_valid_q;
  sl_rd_start_t                  start_q;
  logic                          flush_valid_q;
  logic         [    QueueW-1:0] flush_queue_q;
  logic         [     WordW-1:0] flush_word_q;

  sl_desc_t                      ram_desc;
  sl_desc_t                      flush_desc;
  logic         [FrameCellW-1:0] flush_ncells;

  assign ram_desc = ram_rdata[DescW-1:0];

  // Head length source
  // A staged length is read a cycle after the pop. Its queue writes the tail
  // lane in the pop cycle, which lies past the lane read, so the value holds.
  always_comb begin
    refill_len = len_rdata[refill_lane_q*LenW+:LenW];
    if (refill_staged_q) begin
      for (int lane = 0; lane < LenLanes - 1; lane++) begin
        if (refill_lane_q == LaneW'(lane)) begin
          refill_len = len_stage_q[pop_queue_q][lane];
        end
      end
    end
    if (refill_fwd_q) begin
      refill_len = refill_fwd_len_q;
    end
  end
  assign {flush_ncells, flush_desc} = flush_word_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      deq_pending_q   <= 1'b0;
      flush_pending_q <= 1'b0;
      refill_q        <= 1'b0;
      start_valid_q   <= 1'b0;
      flush_valid_q   <= 1'b0;
    end else begin
      deq_pending_q   <= deq_take && !flush_take;
      flush_pending_q <= flush_take;
      refill_q        <= refill;
      start_valid_q   <= deq_pending_q;
      flush_valid_q   <= flush_pending_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_valid) begin
      pop_queue_q   <= pop_queue;
      pop_preempt_q <= deq_preemptable_i;
    end
    // Loaded in every cycle and read only behind refill_q, to keep the late
    // refill decision off their enables
    refill_fwd_q     <= flush_take ? refill_fwd[flush_pick_q] : refill_fwd[deq_queue_i];
    refill_fwd_len_q <= wr_desc_i.len;
    refill_staged_q  <= flush_take ? refill_staged[flush_pick_q] : refill_staged[deq_queue_i];
    refill_lane_q    <= next_addr[LaneW-1:0];
    if (deq_pending_q) begin
      start_q.desc        <= ram_desc;
      start_q.queue_id    <= pop_queue_q;
      start_q.preemptable <= pop_preempt_q;
    end
    if (flush_pending_q) begin
      flush_queue_q <= pop_queue_q;
      flush_word_q  <= ram_rdata;
    end
  end

  assign rd_start_valid_o = start_valid_q;
  assign rd_start_o       = start_q;
  assign flush_valid_o    = flush_valid_q;
  assign flush_desc_o     = flush_desc;
  assign flush_ncells_o   = flush_ncells;

  // ===========================================================================
  // Ring and occupancy update
  // ===========================================================================

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    logic                wr_here;
    logic                pop_here;
    logic [CellCntW-1:0] cells_in;
    logic [CellCntW-1:0] cells_read;
    logic [CellCntW-1:0] cells_flushed;
    logic [DescCntW-1:0] count_add;

    assign wr_here = wr_valid_i && (wr_queue_i == QueueW'(q));
    assign pop_here = pop_valid && (pop_queue == QueueW'(q));
    assign cells_in = wr_here ? CellCntW'(wr_ncells_i) : '0;
    assign cells_read    = (done_valid_i && (done_queue_i == QueueW'(q))) ?
                           CellCntW'(done_ncells_i) : '0;
    assign cells_flushed = (flush_valid_q && (flush_queue_q == QueueW'(q))) ?
                           CellCntW'(flush_ncells) : '0;

    // The pop comes late through the port state and the flush grant, so it
    // picks between sums formed without it
    assign count_add = count_q[q] + DescCntW'(wr_here);
    assign count_next[q] = pop_here ? count_add - DescCntW'(1) : count_add;
    assign head_next[q] = head_q[q] + DescIdxW'(pop_here);

    // Flush marks
    // While the port is down every entry is marked. Once it is up the marks
    // only fall with flush reads, so later writes queue behind them.
    assign marked_next[q] = !port_up_i ? count_next[q] :
                            marked_q[q] - DescCntW'(flush_take && (flush_pick_q == QueueW'(q)));

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        head_q[q]     <= '0;
        tail_q[q]     <= '0;
        count_q[q]    <= '0;
        marked_q[q]   <= '0;
        occ_q[q]      <= '0;
        head_len_q[q] <= '0;
      end else begin
        head_q[q] <= head_next[q];
        tail_q[q] <= tail_q[q] + DescIdxW'(wr_here);
        count_q[q] <= count_next[q];
        marked_q[q] <= marked_next[q];
        occ_q[q] <= occ_q[q] + cells_in - cells_read - cells_flushed;

        if (wr_here && (count_q[q] == '0)) begin
          head_len_q[q] <= wr_desc_i.len;
        end else if (refill_q && (pop_queue_q == QueueW'(q))) begin
          head_len_q[q] <= refill_len;
        end
      end
    end

    `SL_ASSERT(a_nonempty, nonempty_q[q] == (count_q[q] != '0), clk_i, rst_n_i)
    `SL_ASSERT(a_count_bound, count_q[q] <= DescCntW'(DescPerQueue), clk_i, rst_n_i)
    `SL_ASSERT(a_marked_bound, marked_q[q] <= count_q[q], clk_i, rst_n_i)
    `SL_ASSERT_NEVER(a_write_full, wr_here && (count_q[q] == DescCntW'(DescPerQueue)), clk_i,
                     rst_n_i)
    `SL_ASSERT_NEVER(a_pop_empty, pop_here && (count_q[q] == '0), clk_i, rst_n_i)
    `SL_ASSERT_NEVER(a_occ_negative,
                     (CellCntW + 1)'(cells_read) + (CellCntW + 1)'(cells_flushed) >
                     (CellCntW + 1)'(occ_q[q]) + (CellCntW + 1)'(cells_in),
                     clk_i, rst_n_i)
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_NEVER(a_pop_twice, deq_take && flush_take, clk_i, rst_n_i)
  `SL_ASSERT(a_grant_req, flush_grant_i |-> flush_req_o, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_read_write_same, wr_valid_i && pop_valid && (wr_addr == pop_addr), clk_i,
                   rst_n_i)
  `SL_ASSERT(a_refill_fwd,
             refill |-> refill_fwd[pop_queue] == (wr_valid_i && (wr_addr == next_addr)), clk_i,
             rst_n_i)
  `SL_ASSERT(a_refill_ram,
             refill_ram |-> refill && !refill_fwd[pop_queue] && !refill_staged[pop_queue], clk_i,
             rst_n_i)
  `SL_ASSERT_NEVER(
      a_len_read_write_same,
      refill_ram && len_we && (wr_addr[RamAddrW-1:LaneW] == next_addr[RamAddrW-1:LaneW]), clk_i,
      rst_n_i)
  `SL_ASSERT(a_staged_lane, refill_staged_q |-> refill_lane_q < LaneW'(LenLanes - 1), clk_i,
             rst_n_i)
  logic [NumQueues-1:0] marked_any;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) marked_any[q] = marked_q[q] != '0;
  end

  `SL_ASSERT(a_flush_any, flush_any_q == (marked_any != '0), clk_i, rst_n_i)
  `SL_ASSERT(a_flush_queue, flush_any_q |-> marked_q[flush_pick_q] != '0, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_deq_in_flush, deq_valid_i && port_up_i && flush_any_q, clk_i, rst_n_i)
  `SL_ASSERT(a_flush_addr, flush_addr_q == {flush_pick_q, head_q[flush_pick_q]}, clk_i, rst_n_i)
  `SL_ASSERT(a_refill, refill == (pop_valid && pop_keeps), clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_start_known, rd_start_valid_o, clk_i, rst_n_i)

  if (DescPerQueue % LenLanes != 0) begin : g_size_check
    $error("a ring must fill whole length words");
  end

endmodule
