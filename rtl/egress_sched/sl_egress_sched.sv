// =============================================================================
// sl_egress_sched.sv: egress queue selection per port and class
// =============================================================================

`include "sl_assert.svh"

module sl_egress_sched
  import sl_pkg::*;
  import sl_gate_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_n_i,
    input  logic           [ NumPorts-1:0] port_up_i,
    input  sl_time_t                       time_i,
    input  logic           [NumQueues-1:0] q_nonempty_i     [NumPorts],
    input  logic           [     LenW-1:0] q_head_len_i     [NumPorts][NumQueues],
    input  logic           [   NumCtx-1:0] rd_idle_i,
    input  logic           [ FifoCntW-1:0] eg_free_i        [  NumCtx],
    output logic           [ NumPorts-1:0] deq_valid_o,
    output logic           [   QueueW-1:0] deq_queue_o      [NumPorts],
    output logic           [ NumPorts-1:0] deq_preemptable_o,
    input  logic           [ NumPorts-1:0] rd_start_valid_i,
    input  sl_rd_start_t                   rd_start_i       [NumPorts],
    input  sl_sent_count_t                 sent_count_i     [  NumCtx],
    output logic           [ NumPorts-1:0] hold_o,
    input  sl_cfg_req_t                    cfg_req_i,
    output sl_cfg_rsp_t                    cfg_rsp_o
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam int unsigned RegW = 32;
  localparam int unsigned PortOffsetW = 10;
  localparam int unsigned PortIndexW = 6;
  localparam int unsigned GateOffsetW = 11;
  localparam int unsigned GateIndexW = 5;
  localparam logic [3:0] RegionPort = 4'h1;
  localparam logic [3:0] RegionGates = 4'h4;

  localparam logic [PortOffsetW-1:0] OffQueuePreempt = 10'h040;
  localparam logic [PortOffsetW-1:0] OffLatencyComp = 10'h044;
  localparam logic [PortOffsetW-1:0] OffHoldAdvance = 10'h048;
  localparam logic [PortOffsetW-1:0] OffGateCtrl = 10'h100;
  localparam logic [PortOffsetW-1:0] OffGateStatus = 10'h104;
  localparam logic [PortOffsetW-1:0] OffAdminBaseLo = 10'h108;
  localparam logic [PortOffsetW-1:0] OffAdminBaseHi = 10'h10C;
  localparam logic [PortOffsetW-1:0] OffAdminCycle = 10'h110;
  localparam logic [PortOffsetW-1:0] OffAdminLen = 10'h114;
  localparam logic [PortOffsetW-1:0] OffOperBaseLo = 10'h120;
  localparam logic [PortOffsetW-1:0] OffOperBaseHi = 10'h124;
  localparam logic [PortOffsetW-1:0] OffOperCycle = 10'h128;
  localparam logic [PortOffsetW-1:0] OffOperLen = 10'h12C;

  // GATE_CTRL fields
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlChange = 1;

  // A class may dequeue while its egress FIFO holds at most TxDeqMaxCells
  localparam logic [FifoCntW-1:0] FreeMin = FifoCntW'(TxCellFifoDepth - TxDeqMaxCells);

  logic         [NumQueues-1:0] queue_preempt_q[NumPorts];
  logic         [     RegW-1:0] latency_comp_q [NumPorts];
  logic         [     RegW-1:0] hold_advance_q [NumPorts];
  logic         [ NumPorts-1:0] gate_enable_q;
  logic         [  TimeNsW-1:0] admin_base_q   [NumPorts];
  logic         [   CycleW-1:0] admin_cycle_q  [NumPorts];
  logic         [ ListLenW-1:0] admin_len_q    [NumPorts];
  logic         [ NumPorts-1:0] change_q;

  // The read starts are only counted by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  sl_rd_start_t                 rd_start_unused[NumPorts];
  sl_time_t                     time_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_start_unused = rd_start_i;
  assign time_unused     = time_i;

  // ===========================================================================
  // Core time
  // ===========================================================================

  // Registered once for every port. The windows take the bits above their
  // low part one cycle after the low part.
  localparam int unsigned UpperW = TimeNsW / 2;

  logic [TimeNsW-1:0] now_q;
  logic [ RemHiW-1:0] now_mid_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      now_q     <= '0;
      now_mid_q <= '0;
    end else begin
      now_q     <= time_i.ns;
      now_mid_q <= now_q[RemW-1:RemLoW];
    end
  end

  // Upper half of the last time and its neighbours. A change time within one
  // step of it is near enough for the windows' arithmetic, and a time whose
  // upper half moved further than that has jumped.
  logic [UpperW-1:0] upper_q;
  logic [UpperW-1:0] upper_inc_q;
  logic [UpperW-1:0] upper_dec_q;
  logic              time_jump_q;
  logic [UpperW-1:0] upper;

  assign upper = now_q[TimeNsW-1:UpperW];

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      upper_q     <= '0;
      upper_inc_q <= UpperW'(1);
      upper_dec_q <= '1;
      time_jump_q <= 1'b0;
    end else begin
      upper_q     <= upper;
      upper_inc_q <= upper + UpperW'(1);
      upper_dec_q <= upper - UpperW'(1);
      time_jump_q <= (upper != upper_q) && (upper != upper_inc_q) && (upper != upper_dec_q);
    end
  end

  // ===========================================================================
  // Gate engines
  // ===========================================================================

  logic [NumQueues-1:0] port_gates     [NumPorts];
  logic [NumQueues-1:0] port_fit       [NumPorts];
  logic [ NumPorts-1:0] port_hold;
  logic [ NumPorts-1:0] port_active;
  logic [ NumPorts-1:0] port_pending;
  logic [   EntryW-1:0] port_index     [NumPorts];
  logic [  TimeNsW-1:0] port_oper_base [NumPorts];
  logic [   CycleW-1:0] port_oper_cycle[NumPorts];
  logic [ ListLenW-1:0] port_oper_len  [NumPorts];
  logic [ NumPorts-1:0] acc_req_q;
  logic [ NumPorts-1:0] acc_data;
  logic [ NumPorts-1:0] acc_done;
  logic [     RegW-1:0] acc_rdata      [NumPorts];
  logic [   EntryW-1:0] acc_entry;
  logic                 acc_oper;
  logic                 acc_gates;
  logic [ NumPorts-1:0] enable_keep;

  for (genvar p = 0; p < NumPorts; p++) begin : g_engine
    sl_gate_engine u_engine (
        .clk_i         (clk_i),
        .rst_n_i       (rst_n_i),
        .now_i         (now_q),
        .now_mid_i     (now_mid_q),
        .upper_i       (upper_q),
        .upper_inc_i   (upper_inc_q),
        .upper_dec_i   (upper_dec_q),
        .time_jump_i   (time_jump_q),
        .enable_i      (gate_enable_q[p]),
        .enable_keep_i (enable_keep[p]),
        .change_i      (change_q[p]),
        .admin_base_i  (admin_base_q[p]),
        .admin_cycle_i (admin_cycle_q[p]),
        .admin_len_i   (admin_len_q[p]),
        .hold_advance_i(hold_advance_q[p]),
        .latency_comp_i(latency_comp_q[p]),
        .acc_req_i     (acc_req_q[p]),
        .acc_write_i   (cfg_req_i.write),
        .acc_oper_i    (acc_oper),
        .acc_entry_i   (acc_entry),
        .acc_gates_i   (acc_gates),
        .acc_wdata_i   (cfg_req_i.wdata),
        .acc_data_o    (acc_data[p]),
        .acc_done_o    (acc_done[p]),
        .acc_rdata_o   (acc_rdata[p]),
        .head_len_i    (q_head_len_i[p]),
        .gates_o       (port_gates[p]),
        .hold_o        (port_hold[p]),
        .fit_o         (port_fit[p]),
        .active_o      (port_active[p]),
        .pending_o     (port_pending[p]),
        .index_o       (port_index[p]),
        .oper_base_o   (port_oper_base[p]),
        .oper_cycle_o  (port_oper_cycle[p]),
        .oper_len_o    (port_oper_len[p])
    );
  end

  assign hold_o = port_hold;

  // ===========================================================================
  // Selection
  // ===========================================================================

  logic [   NumCtx-1:0] inflight_q;
  logic [   NumCtx-1:0] inflight_d;
  logic [NumQueues-1:0] queue_busy_q   [  NumCtx];

  logic [ NumPorts-1:0] deq_valid_q;
  logic [ NumPorts-1:0] deq_valid_d;
  logic [   QueueW-1:0] deq_queue_q    [NumPorts];
  logic [   QueueW-1:0] deq_queue_d    [NumPorts];
  logic [ NumPorts-1:0] deq_pre_q;
  logic [ NumPorts-1:0] deq_pre_d;

  // A head length reaches the fit check a cycle after the queue shows it
  logic [NumQueues-1:0] nonempty_prev_q[NumPorts];

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      for (int p = 0; p < NumPorts; p++) begin
        nonempty_prev_q[p] <= '0;
      end
    end else begin
      nonempty_prev_q <= q_nonempty_i;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic [ NumQueues-1:0] eligible[NumClasses];
    logic [    QueueW-1:0] pick    [NumClasses];
    logic [NumClasses-1:0] ready;
    logic [NumClasses-1:0] want;
    logic [NumClasses-1:0] issue;

    for (genvar c = 0; c < NumClasses; c++) begin : g_class
      localparam int unsigned Ctx = p * NumClasses + c;
      localparam int unsigned OtherCtx = p * NumClasses + (NumClasses - 1 - c);

      logic [NumQueues-1:0] class_mask;
      logic [NumQueues-1:0] gate_ok;

      assign class_mask = (c == ClassPreempt) ? queue_preempt_q[p] : ~queue_preempt_q[p];

      // An express frame must also end before its gate closes
      if (c == ClassExpress) begin : g_express
        assign gate_ok = port_gates[p] & port_fit[p] & nonempty_prev_q[p];
      end else begin : g_preempt
        assign gate_ok = port_gates[p];
      end

      // A queue with frames of the other class not yet sent waits for them,
      // because QUEUE_PREEMPT may have moved it since their dequeue
      assign eligible[c] = q_nonempty_i[p] & class_mask & gate_ok & ~queue_busy_q[OtherCtx];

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

    // Each class selects on its own, and the transmit MAC decides which is on
    // the wire. Hold keeps new preemptable frames back, so that none is chosen
    // only to wait behind the hold while a higher queue fills. One dequeue is
    // given per cycle, express first.
    assign issue[ClassExpress] = want[ClassExpress];
    assign issue[ClassPreempt] = want[ClassPreempt] && !port_hold[p] && !want[ClassExpress];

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
        if (!port_up_i[p]) begin
          inflight_d[Ctx] = 1'b0;
        end else if (issue[c]) begin
          inflight_d[Ctx] = 1'b1;
        end else if (started) begin
          inflight_d[Ctx] = 1'b0;
        end
      end

      // Frames on their way to the line. Dequeues are numbered in step with
      // the port's count of frames sent in this class, and each queue keeps
      // the number of its last dequeue. The frames of a class are sent in the
      // order of their dequeues, so the queue is busy until the count passes
      // that number.
      sl_sent_count_t                 sent_seen_q;
      sl_sent_count_t                 deq_num_q;
      sl_sent_count_t                 sent_num_q;
      sl_sent_count_t [NumQueues-1:0] last_num_q;
      logic                           sent;

      assign sent = (sent_seen_q != sent_num_q);

      always_ff @(posedge clk_i or negedge rst_n_i) begin
        if (!rst_n_i) begin
          sent_seen_q       <= '0;
          deq_num_q         <= '0;
          sent_num_q        <= '0;
          last_num_q        <= '0;
          queue_busy_q[Ctx] <= '0;
        end else if (!port_up_i[p]) begin
          // The port's reset restarts its count, which holds still while
          // the port is down
          sent_seen_q       <= sent_count_i[Ctx];
          deq_num_q         <= sent_count_i[Ctx];
          sent_num_q        <= sent_count_i[Ctx];
          queue_busy_q[Ctx] <= '0;
        end else begin
          sent_seen_q <= sent_count_i[Ctx];
          if (sent) begin
            sent_num_q <= sent_num_q + 1'b1;
          end
          for (int q = 0; q < NumQueues; q++) begin
            if (issue[c] && pick[c] == QueueW'(q)) begin
              last_num_q[q]        <= deq_num_q;
              queue_busy_q[Ctx][q] <= 1'b1;
            end else if (sent && last_num_q[q] == sent_num_q) begin
              queue_busy_q[Ctx][q] <= 1'b0;
            end
          end
          if (issue[c]) begin
            deq_num_q <= deq_num_q + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      inflight_q  <= '0;
      deq_valid_q <= '0;
      deq_pre_q   <= '0;
      for (int p = 0; p < NumPorts; p++) begin
        deq_queue_q[p] <= '0;
      end
    end else begin
      inflight_q  <= inflight_d;
      deq_valid_q <= deq_valid_d;
      deq_queue_q <= deq_queue_d;
      deq_pre_q   <= deq_pre_d;
    end
  end

  // A port that went down since the decision issues nothing
  assign deq_valid_o       = deq_valid_q & port_up_i;
  assign deq_queue_o       = deq_queue_q;
  assign deq_preemptable_o = deq_pre_q;

  // ===========================================================================
  // Configuration access
  // ===========================================================================

  logic                          cfg_accept;
  logic                          cfg_busy_q;
  logic        [ PortIndexW-1:0] cfg_port_index;
  logic        [      PortW-1:0] cfg_port;
  logic        [PortOffsetW-1:0] cfg_offset;
  logic                          cfg_port_hit;
  logic        [ GateIndexW-1:0] cfg_gate_index;
  logic        [      PortW-1:0] cfg_gate_port;
  logic        [GateOffsetW-1:2] cfg_gate_offset;
  logic                          cfg_gate_hit;
  logic                          cfg_hit;
  logic                          cfg_refuse;
  logic                          cfg_ram;
  logic        [       RegW-1:0] cfg_rdata;
  sl_cfg_rsp_t                   cfg_rsp_q;

  assign cfg_accept = cfg_req_i.valid && !cfg_rsp_q.done && !cfg_busy_q;

  // Port region
  assign cfg_port_index = cfg_req_i.addr[PortOffsetW+:PortIndexW];
  assign cfg_port = cfg_port_index[PortW-1:0];
  assign cfg_offset = cfg_req_i.addr[PortOffsetW-1:0];
  assign cfg_port_hit   = (cfg_req_i.addr[CfgAddrW-1-:4] == RegionPort)
                          && (int'(cfg_port_index) < NumPorts);

  // Gate region: entry e of the administrative list at 8e, the operational
  // copy at 0x400 + 8e, interval then gates
  assign cfg_gate_index = cfg_req_i.addr[GateOffsetW+:GateIndexW];
  assign cfg_gate_port = cfg_gate_index[PortW-1:0];
  assign cfg_gate_offset = cfg_req_i.addr[GateOffsetW-1:2];
  assign cfg_gate_hit   = (cfg_req_i.addr[CfgAddrW-1-:4] == RegionGates)
                          && (int'(cfg_gate_index) < NumPorts) && !cfg_gate_offset[9];
  assign acc_oper = cfg_gate_offset[10];
  assign acc_entry = cfg_gate_offset[8:3];
  assign acc_gates = cfg_gate_offset[2];

  function automatic logic cycle_ok(logic [CycleW-1:0] cycle);
    return (cycle >= MinCycleNs) && (cycle <= MaxCycleNs);
  endfunction

  function automatic logic len_ok(logic [ListLenW-1:0] len);
    return (len != '0) && (len <= ListLenW'(MaxEntries));
  endfunction

  // Decode, read data and refusals
  always_comb begin
    cfg_hit    = 1'b0;
    cfg_refuse = 1'b0;
    cfg_ram    = 1'b0;
    cfg_rdata  = '0;
    if (cfg_port_hit) begin
      cfg_hit = 1'b1;
      unique case (cfg_offset)
        OffQueuePreempt: cfg_rdata = RegW'(queue_preempt_q[cfg_port]);
        OffLatencyComp: cfg_rdata = latency_comp_q[cfg_port];
        OffHoldAdvance: cfg_rdata = hold_advance_q[cfg_port];
        OffGateCtrl: begin
          cfg_rdata = RegW'({port_pending[cfg_port], gate_enable_q[cfg_port]});
          // A change needs the engine enabled in the same write and an
          // administrative schedule in range
          if (cfg_req_i.wdata[CtrlChange] && !port_pending[cfg_port]) begin
            cfg_refuse = !cfg_req_i.wdata[CtrlEnable] || !cycle_ok(admin_cycle_q[cfg_port]) ||
                !len_ok(admin_len_q[cfg_port]);
          end else if (cfg_req_i.wdata[CtrlChange]) begin
            cfg_refuse = !cfg_req_i.wdata[CtrlEnable];
          end
        end
        OffGateStatus: begin
          cfg_rdata = {
            7'b0,
            port_hold[cfg_port],
            port_gates[cfg_port],
            2'b0,
            port_index[cfg_port],
            6'b0,
            port_pending[cfg_port],
            port_active[cfg_port]
          };
        end
        OffAdminBaseLo: begin
          cfg_rdata  = admin_base_q[cfg_port][RegW-1:0];
          cfg_refuse = port_pending[cfg_port];
        end
        OffAdminBaseHi: begin
          cfg_rdata  = admin_base_q[cfg_port][TimeNsW-1:RegW];
          cfg_refuse = port_pending[cfg_port];
        end
        OffAdminCycle: begin
          cfg_rdata  = admin_cycle_q[cfg_port];
          cfg_refuse = port_pending[cfg_port];
        end
        OffAdminLen: begin
          cfg_rdata  = RegW'(admin_len_q[cfg_port]);
          cfg_refuse = port_pending[cfg_port];
        end
        OffOperBaseLo: cfg_rdata = port_oper_base[cfg_port][RegW-1:0];
        OffOperBaseHi: cfg_rdata = port_oper_base[cfg_port][TimeNsW-1:RegW];
        OffOperCycle: cfg_rdata = port_oper_cycle[cfg_port];
        OffOperLen: cfg_rdata = RegW'(port_oper_len[cfg_port]);
        default: cfg_hit = 1'b0;
      endcase
      // Only writes are refused
      cfg_refuse = cfg_refuse && cfg_req_i.write;
    end else if (cfg_gate_hit) begin
      cfg_hit = 1'b1;
      if (!cfg_req_i.write) begin
        cfg_ram = 1'b1;
      end else if (!acc_oper) begin
        cfg_ram    = !port_pending[cfg_gate_port];
        cfg_refuse = port_pending[cfg_gate_port];
      end
    end
  end

  // A write of GATE_CTRL with both bits clear drops the enable at the next
  // edge, and hold with it
  always_comb begin
    enable_keep = gate_enable_q;
    if (cfg_accept && cfg_port_hit && cfg_req_i.write && (cfg_offset == OffGateCtrl)
        && (cfg_req_i.wdata[CtrlChange:CtrlEnable] == 2'b00)) begin
      enable_keep[cfg_port] = 1'b0;
    end
  end

  // Register writes
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      gate_enable_q <= '0;
      change_q      <= '0;
      for (int p = 0; p < NumPorts; p++) begin
        queue_preempt_q[p] <= '0;
        latency_comp_q[p]  <= '0;
        hold_advance_q[p]  <= '0;
        admin_base_q[p]    <= '0;
        admin_cycle_q[p]   <= '0;
        admin_len_q[p]     <= '0;
      end
    end else begin
      change_q <= '0;
      if (cfg_accept && cfg_port_hit && cfg_hit && !cfg_refuse && cfg_req_i.write) begin
        unique case (cfg_offset)
          OffQueuePreempt: queue_preempt_q[cfg_port] <= cfg_req_i.wdata[NumQueues-1:0];
          OffLatencyComp: latency_comp_q[cfg_port] <= cfg_req_i.wdata;
          OffHoldAdvance: hold_advance_q[cfg_port] <= cfg_req_i.wdata;
          OffGateCtrl: begin
            gate_enable_q[cfg_port] <= cfg_req_i.wdata[CtrlEnable];
            change_q[cfg_port] <= cfg_req_i.wdata[CtrlChange] && !port_pending[cfg_port];
          end
          OffAdminBaseLo: admin_base_q[cfg_port][RegW-1:0] <= cfg_req_i.wdata;
          OffAdminBaseHi: admin_base_q[cfg_port][TimeNsW-1:RegW] <= cfg_req_i.wdata;
          OffAdminCycle: admin_cycle_q[cfg_port] <= cfg_req_i.wdata;
          OffAdminLen: admin_len_q[cfg_port] <= cfg_req_i.wdata[ListLenW-1:0];
          default: ;
        endcase
      end
    end
  end

  // Responses. List accesses wait for a free cycle of the port's list RAM,
  // and the entry read is kept here until the answer.
  logic [RegW-1:0] acc_rdata_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cfg_rsp_q   <= '0;
      cfg_busy_q  <= 1'b0;
      acc_req_q   <= '0;
      acc_rdata_q <= '0;
    end else begin
      if (|(acc_data & acc_req_q)) begin
        acc_rdata_q <= acc_rdata[cfg_gate_port];
      end
      cfg_rsp_q <= '0;
      if (cfg_accept && cfg_ram) begin
        cfg_busy_q <= 1'b1;
        acc_req_q[cfg_gate_port] <= 1'b1;
      end else if (cfg_accept) begin
        cfg_rsp_q.done  <= 1'b1;
        cfg_rsp_q.err   <= !cfg_hit || cfg_refuse;
        cfg_rsp_q.rdata <= (cfg_hit && !cfg_req_i.write) ? cfg_rdata : '0;
      end
      if (cfg_busy_q && |(acc_done & acc_req_q)) begin
        cfg_busy_q      <= 1'b0;
        acc_req_q       <= '0;
        cfg_rsp_q.done  <= 1'b1;
        cfg_rsp_q.rdata <= cfg_req_i.write ? '0 : acc_rdata_q;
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
    // Queue and gate state as the decision saw it, one cycle before the
    // output. The queue may show empty at the output when its read start
    // comes at once.
    logic [NumQueues-1:0] preempt_seen_q;
    logic [NumQueues-1:0] nonempty_seen_q;
    logic [NumQueues-1:0] gates_seen_q;
    logic                 hold_seen_q;

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        preempt_seen_q  <= '0;
        nonempty_seen_q <= '0;
        gates_seen_q    <= '0;
        hold_seen_q     <= 1'b0;
      end else begin
        preempt_seen_q  <= queue_preempt_q[p];
        nonempty_seen_q <= q_nonempty_i[p];
        gates_seen_q    <= port_gates[p];
        hold_seen_q     <= port_hold[p];
      end
    end

    for (genvar c = 0; c < NumClasses; c++) begin : g_ctx
      `SL_ASSERT(a_one_in_flight, outstanding_q[p*NumClasses+c] <= 2'd1, clk_i, rst_n_i)

      // Every frame sent was dequeued, and the numbers in flight never wrap
      `SL_ASSERT(a_sent_dequeued,
                 port_up_i[p] && g_port[p].g_flight[c].sent
                 |-> g_port[p].g_flight[c].deq_num_q != g_port[p].g_flight[c].sent_num_q,
                 clk_i, rst_n_i)
      `SL_ASSERT(a_numbers_apart,
                 port_up_i[p] && g_port[p].issue[c]
                 |-> g_port[p].g_flight[c].deq_num_q + 1'b1 != g_port[p].g_flight[c].sent_num_q,
                 clk_i, rst_n_i)
    end

    `SL_ASSERT(a_busy_one_class, (queue_busy_q[p*NumClasses] & queue_busy_q[p*NumClasses+1]) == '0,
               clk_i, rst_n_i)

    `SL_ASSERT(a_deq_nonempty, deq_valid_o[p] |-> nonempty_seen_q[deq_queue_o[p]], clk_i, rst_n_i)
    `SL_ASSERT(a_deq_class,
               deq_valid_o[p] |-> preempt_seen_q[deq_queue_o[p]] == deq_preemptable_o[p], clk_i,
               rst_n_i)
    `SL_ASSERT(a_deq_port_up, deq_valid_o[p] |-> port_up_i[p], clk_i, rst_n_i)
    `SL_ASSERT(a_deq_gate_open, deq_valid_o[p] |-> gates_seen_q[deq_queue_o[p]], clk_i, rst_n_i)
    `SL_ASSERT(a_deq_not_held, deq_valid_o[p] && deq_preemptable_o[p] |-> !hold_seen_q, clk_i,
               rst_n_i)
    `SL_ASSERT(a_open_when_disabled, !gate_enable_q[p] |=> port_gates[p] == '1 && !port_hold[p],
               clk_i, rst_n_i)
  end

  `SL_ASSERT(a_cfg_done_pulse, cfg_rsp_o.done |=> !cfg_rsp_o.done, clk_i, rst_n_i)
  `SL_ASSERT(a_acc_one_port, $onehot0(acc_req_q), clk_i, rst_n_i)
  `SL_ASSERT(a_acc_busy, cfg_busy_q |-> cfg_req_i.valid, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_deq_known, deq_valid_o, clk_i, rst_n_i)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
