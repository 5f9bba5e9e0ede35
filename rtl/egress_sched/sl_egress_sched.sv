// =============================================================================
// sl_egress_sched.sv: egress queue selection per port and class
// =============================================================================

`include "sl_assert.svh"

module sl_egress_sched
  import sl_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_n_i,
    input  logic         [ NumPorts-1:0] port_up_i,
    input  sl_time_t                     time_i,
    input  logic         [NumQueues-1:0] q_nonempty_i     [NumPorts],
    input  logic         [     LenW-1:0] q_head_len_i     [NumPorts][NumQueues],
    input  logic         [   NumCtx-1:0] rd_idle_i,
    input  logic         [ FifoCntW-1:0] eg_free_i        [  NumCtx],
    output logic         [ NumPorts-1:0] deq_valid_o,
    output logic         [   QueueW-1:0] deq_queue_o      [NumPorts],
    output logic         [ NumPorts-1:0] deq_preemptable_o,
    input  logic         [ NumPorts-1:0] rd_start_valid_i,
    input  sl_rd_start_t                 rd_start_i       [NumPorts],
    output logic         [ NumPorts-1:0] hold_o,
    input  sl_cfg_req_t                  cfg_req_i,
    output sl_cfg_rsp_t                  cfg_rsp_o
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam int unsigned RegW = 32;
  localparam int unsigned PortOffsetW = 10;
  localparam int unsigned PortIndexW = 6;
  localparam logic [3:0] RegionPort = 4'h1;
  localparam logic [PortOffsetW-1:0] OffQueuePreempt = 10'h040;
  localparam logic [PortOffsetW-1:0] OffLatencyComp = 10'h044;
  localparam logic [PortOffsetW-1:0] OffHoldAdvance = 10'h048;

  // A class may dequeue while its egress FIFO holds at most TxDeqMaxCells
  localparam logic [FifoCntW-1:0] FreeMin = FifoCntW'(TxCellFifoDepth - TxDeqMaxCells);

  logic         [NumQueues-1:0] queue_preempt_q[NumPorts];
  logic         [     RegW-1:0] latency_comp_q [NumPorts];
  logic         [     RegW-1:0] hold_advance_q [NumPorts];

  // The gate engine will use the time, the head lengths and the two latency
  // registers. Until it is built they have no reader.
  /* verilator lint_off UNUSEDSIGNAL */
  sl_time_t                     time_unused;
  logic         [     LenW-1:0] head_len_unused[NumPorts] [NumQueues];
  logic         [     RegW-1:0] latency_unused [NumPorts];
  logic         [     RegW-1:0] hold_adv_unused[NumPorts];
  sl_rd_start_t                 rd_start_unused[NumPorts];
  /* verilator lint_on UNUSEDSIGNAL */

  assign time_unused     = time_i;
  assign head_len_unused = q_head_len_i;
  assign latency_unused  = latency_comp_q;
  assign hold_adv_unused = hold_advance_q;
  assign rd_start_unused = rd_start_i;

  // ===========================================================================
  // Selection
  // ===========================================================================

  logic [  NumCtx-1:0] inflight_q;
  logic [  NumCtx-1:0] inflight_d;
  logic [  QueueW-1:0] inflight_queue_q[  NumCtx];
  logic [  QueueW-1:0] inflight_queue_d[  NumCtx];

  logic [NumPorts-1:0] deq_valid_q;
  logic [NumPorts-1:0] deq_valid_d;
  logic [  QueueW-1:0] deq_queue_q     [NumPorts];
  logic [  QueueW-1:0] deq_queue_d     [NumPorts];
  logic [NumPorts-1:0] deq_pre_q;
  logic [NumPorts-1:0] deq_pre_d;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    // Every gate is open until the gate engine is built. It will drive this
    // vector from the gate state and, for express queues, clear a queue whose
    // head frame cannot end before its gate closes at time plus LATENCY_COMP.
    logic [NumQueues-1:0] gate_open;
    assign gate_open = '1;

    logic [ NumQueues-1:0] eligible[NumClasses];
    logic [    QueueW-1:0] pick    [NumClasses];
    logic [NumClasses-1:0] ready;
    logic [NumClasses-1:0] want;
    logic [NumClasses-1:0] issue;

    for (genvar c = 0; c < NumClasses; c++) begin : g_class
      localparam int unsigned Ctx = p * NumClasses + c;
      localparam int unsigned OtherCtx = p * NumClasses + (NumClasses - 1 - c);

      logic [NumQueues-1:0] class_mask;
      logic [NumQueues-1:0] other_busy;

      assign class_mask = (c == ClassPreempt) ? queue_preempt_q[p] : ~queue_preempt_q[p];

      // A queue whose dequeue by the other class still waits for its read
      // start is left alone, in case QUEUE_PREEMPT changed in between.
      always_comb begin
        other_busy = '0;
        if (inflight_q[OtherCtx]) begin
          other_busy[inflight_queue_q[OtherCtx]] = 1'b1;
        end
      end

      assign eligible[c] = q_nonempty_i[p] & class_mask & gate_open & ~other_busy;

      assign ready[c] = port_up_i[p] && rd_idle_i[Ctx] && (eg_free_i[Ctx] >= FreeMin)
                        && !inflight_q[Ctx];

      assign want[c] = ready[c] && (|eligible[c]);

      // Highest-numbered queue wins
      always_comb begin
        pick[c] = '0;
        for (int q = 0; q < NumQueues; q++) begin
          if (eligible[c][q]) begin
            pick[c] = QueueW'(q);
          end
        end
      end
    end

    // The preemptable class selects only once the express class has nothing
    // waiting and at most the tail of a frame in its FIFO. A selection made
    // earlier could sit behind express traffic while a higher preemptable
    // queue fills.
    logic express_quiet;

    assign express_quiet = ready[ClassExpress] && !(|eligible[ClassExpress]);

    // Express first when both classes can go
    assign issue[ClassExpress] = want[ClassExpress];
    assign issue[ClassPreempt] = want[ClassPreempt] && express_quiet;

    assign deq_valid_d[p] = |issue;
    assign deq_queue_d[p] = issue[ClassExpress] ? pick[ClassExpress] : pick[ClassPreempt];
    assign deq_pre_d[p] = !issue[ClassExpress];

    // In-flight tracking
    for (genvar c = 0; c < NumClasses; c++) begin : g_flight
      localparam int unsigned Ctx = p * NumClasses + c;
      logic started;

      assign started = rd_start_valid_i[p] && (rd_start_i[p].preemptable == (c == ClassPreempt));

      always_comb begin
        inflight_d[Ctx] = inflight_q[Ctx];
        inflight_queue_d[Ctx] = inflight_queue_q[Ctx];
        if (!port_up_i[p]) begin
          inflight_d[Ctx] = 1'b0;
        end else if (issue[c]) begin
          inflight_d[Ctx] = 1'b1;
          inflight_queue_d[Ctx] = pick[c];
        end else if (started) begin
          inflight_d[Ctx] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      inflight_q  <= '0;
      deq_valid_q <= '0;
      deq_pre_q   <= '0;
      for (int x = 0; x < NumCtx; x++) begin
        inflight_queue_q[x] <= '0;
      end
      for (int p = 0; p < NumPorts; p++) begin
        deq_queue_q[p] <= '0;
      end
    end else begin
      inflight_q       <= inflight_d;
      inflight_queue_q <= inflight_queue_d;
      deq_valid_q      <= deq_valid_d;
      deq_queue_q      <= deq_queue_d;
      deq_pre_q        <= deq_pre_d;
    end
  end

  // A port that went down since the decision issues nothing
  assign deq_valid_o       = deq_valid_q & port_up_i;
  assign deq_queue_o       = deq_queue_q;
  assign deq_preemptable_o = deq_pre_q;

  assign hold_o            = '0;

  // ===========================================================================
  // Configuration access
  // ===========================================================================

  logic                          cfg_accept;
  logic                          cfg_port_hit;
  logic        [ PortIndexW-1:0] cfg_port_index;
  logic        [      PortW-1:0] cfg_port;
  logic        [PortOffsetW-1:0] cfg_offset;
  logic                          cfg_hit;
  logic        [       RegW-1:0] cfg_rdata;
  sl_cfg_rsp_t                   cfg_rsp_q;

  assign cfg_accept = cfg_req_i.valid && !cfg_rsp_q.done;
  assign cfg_port_index = cfg_req_i.addr[PortOffsetW+:PortIndexW];
  assign cfg_port = cfg_port_index[PortW-1:0];
  assign cfg_offset = cfg_req_i.addr[PortOffsetW-1:0];
  assign cfg_port_hit   = (cfg_req_i.addr[CfgAddrW-1-:4] == RegionPort)
                          && (int'(cfg_port_index) < NumPorts);

  always_comb begin
    cfg_hit   = 1'b0;
    cfg_rdata = '0;
    if (cfg_port_hit) begin
      unique case (cfg_offset)
        OffQueuePreempt: begin
          cfg_hit   = 1'b1;
          cfg_rdata = RegW'(queue_preempt_q[cfg_port]);
        end
        OffLatencyComp: begin
          cfg_hit   = 1'b1;
          cfg_rdata = latency_comp_q[cfg_port];
        end
        OffHoldAdvance: begin
          cfg_hit   = 1'b1;
          cfg_rdata = hold_advance_q[cfg_port];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cfg_rsp_q <= '0;
      for (int p = 0; p < NumPorts; p++) begin
        queue_preempt_q[p] <= '0;
        latency_comp_q[p]  <= '0;
        hold_advance_q[p]  <= '0;
      end
    end else begin
      cfg_rsp_q.done  <= cfg_accept;
      cfg_rsp_q.err   <= cfg_accept && !cfg_hit;
      cfg_rsp_q.rdata <= (cfg_accept && cfg_hit && !cfg_req_i.write) ? cfg_rdata : '0;
      if (cfg_accept && cfg_hit && cfg_req_i.write) begin
        unique case (cfg_offset)
          OffQueuePreempt: queue_preempt_q[cfg_port] <= cfg_req_i.wdata[NumQueues-1:0];
          OffLatencyComp: latency_comp_q[cfg_port] <= cfg_req_i.wdata;
          OffHoldAdvance: hold_advance_q[cfg_port] <= cfg_req_i.wdata;
          default: ;
        endcase
      end
    end
  end

  assign cfg_rsp_o = cfg_rsp_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions' disable condition reads the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  // Dequeues given out and not yet matched by a read start, kept apart from
  // the design's own tracking
  logic [1:0] outstanding_q[NumCtx];

  // A read start may answer a dequeue in the cycle it is given out
  function automatic logic [1:0] outstanding_next(logic [1:0] count, logic deq, logic started);
    logic [1:0] sum;
    sum = count + 2'(deq);
    return (started && sum != '0) ? sum - 2'd1 : sum;
  endfunction

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int x = 0; x < NumCtx; x++) begin
        outstanding_q[x] <= '0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int c = 0; c < NumClasses; c++) begin
          if (!port_up_i[p]) begin
            outstanding_q[p*NumClasses+c] <= '0;
          end else begin
            outstanding_q[p*NumClasses+c] <= outstanding_next(
                outstanding_q[p*NumClasses+c],
                deq_valid_o[p] && (deq_preemptable_o[p] == (c == ClassPreempt)),
                rd_start_valid_i[p] && (rd_start_i[p].preemptable == (c == ClassPreempt))
            );
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_check
    // Queue state as the decision saw it, one cycle before the output. The
    // queue may show empty at the output when its read start comes at once.
    logic [NumQueues-1:0] preempt_seen_q;
    logic [NumQueues-1:0] nonempty_seen_q;

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        preempt_seen_q  <= '0;
        nonempty_seen_q <= '0;
      end else begin
        preempt_seen_q  <= queue_preempt_q[p];
        nonempty_seen_q <= q_nonempty_i[p];
      end
    end

    for (genvar c = 0; c < NumClasses; c++) begin : g_ctx
      `SL_ASSERT(a_one_in_flight, outstanding_q[p*NumClasses+c] <= 2'd1, clk_i, rst_n_i)
    end

    `SL_ASSERT(a_deq_nonempty, deq_valid_o[p] |-> nonempty_seen_q[deq_queue_o[p]], clk_i, rst_n_i)
    `SL_ASSERT(a_deq_class,
               deq_valid_o[p] |-> preempt_seen_q[deq_queue_o[p]] == deq_preemptable_o[p], clk_i,
               rst_n_i)
    `SL_ASSERT(a_deq_port_up, deq_valid_o[p] |-> port_up_i[p], clk_i, rst_n_i)
  end

  `SL_ASSERT(a_cfg_done_pulse, cfg_rsp_o.done |=> !cfg_rsp_o.done, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_deq_known, deq_valid_o, clk_i, rst_n_i)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
