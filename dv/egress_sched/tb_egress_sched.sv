// =============================================================================
// tb_egress_sched.sv: egress scheduler testbench
// =============================================================================

module tb_egress_sched;

  import sl_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned RandomCycles = 60_000;
  localparam int unsigned PortBase = 32'h10000;
  localparam int unsigned PortStride = 32'h400;
  localparam int unsigned OffPreempt = 32'h040;
  localparam int unsigned OffLatency = 32'h044;
  localparam int unsigned OffHold = 32'h048;
  localparam int unsigned FreeMin = TxCellFifoDepth - TxDeqMaxCells;

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  logic         [ NumPorts-1:0] port_up;
  sl_time_t                     time_now;
  logic         [NumQueues-1:0] q_nonempty     [NumPorts];
  logic         [     LenW-1:0] q_head_len     [NumPorts] [NumQueues];
  logic         [   NumCtx-1:0] rd_idle;
  logic         [ FifoCntW-1:0] eg_free        [  NumCtx];
  logic         [ NumPorts-1:0] deq_valid;
  logic         [   QueueW-1:0] deq_queue      [NumPorts];
  logic         [ NumPorts-1:0] deq_pre;
  logic         [ NumPorts-1:0] rd_start_valid;
  sl_rd_start_t                 rd_start       [NumPorts];
  logic         [ NumPorts-1:0] hold;
  sl_cfg_req_t                  cfg_req;
  sl_cfg_rsp_t                  cfg_rsp;

  sl_egress_sched dut (
      .clk_i            (clk),
      .rst_n_i          (rst_n),
      .port_up_i        (port_up),
      .time_i           (time_now),
      .q_nonempty_i     (q_nonempty),
      .q_head_len_i     (q_head_len),
      .rd_idle_i        (rd_idle),
      .eg_free_i        (eg_free),
      .deq_valid_o      (deq_valid),
      .deq_queue_o      (deq_queue),
      .deq_preemptable_o(deq_pre),
      .rd_start_valid_i (rd_start_valid),
      .rd_start_i       (rd_start),
      .hold_o           (hold),
      .cfg_req_i        (cfg_req),
      .cfg_rsp_o        (cfg_rsp)
  );

  // ===========================================================================
  // Failure reporting
  // ===========================================================================

  int errors = 0;
  string first_error = "";
  int cycle = 0;

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("ERROR at %0t: %s", $time, msg);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Queue manager, reader and FIFO model
  // ===========================================================================

  int                   q_frames         [  NumPorts] [ NumQueues];
  int                   start_wait       [  NumPorts] [NumClasses];  // -1: none scheduled
  int                   start_queue      [  NumPorts] [NumClasses];
  int                   busy             [    NumCtx];
  int                   fifo_level       [    NumCtx];
  bit                   traffic = 0;
  int                   enqueue_pct = 20;
  int                   queue_cap = 0;  // frames per queue, 0: no cap
  int                   idle_pct = 0;
  int                   low_free_pct = 0;
  int                   down_pct = 0;

  // Reference decision state
  logic [NumQueues-1:0] model_preempt    [  NumPorts];
  bit                   model_flight     [    NumCtx];
  int                   model_fqueue     [    NumCtx];
  bit                   want_valid       [  NumPorts];
  int                   want_queue       [  NumPorts];
  bit                   want_pre         [  NumPorts];

  // Scenario counters
  int                   n_deq            [NumClasses];
  int                   n_both;
  int                   n_blocked_idle;
  int                   n_blocked_free;
  int                   n_blocked_flight;
  int                   n_down_with_work;
  int                   n_top_queue;

  function automatic int ctx(int p, int c);
    return p * NumClasses + c;
  endfunction

  // Independent selection: highest eligible queue of each class, express first
  function automatic void decide();
    for (int p = 0; p < NumPorts; p++) begin
      int pick[NumClasses];
      bit can [NumClasses];
      bit has [NumClasses];
      want_valid[p] = 0;
      want_queue[p] = 0;
      want_pre[p]   = 0;
      for (int c = 0; c < NumClasses; c++) begin
        int other;
        other   = ctx(p, 1 - c);
        pick[c] = -1;
        for (int q = NumQueues - 1; q >= 0 && pick[c] < 0; q--) begin
          if (q_nonempty[p][q] && model_preempt[p][q] == c
              && !(model_flight[other] && model_fqueue[other] == q)) begin
            pick[c] = q;
          end
        end
        has[c] = (pick[c] >= 0);
        can[c] = port_up[p] && rd_idle[ctx(p, c)] && eg_free[ctx(p, c)] >= FreeMin &&
            !model_flight[ctx(p, c)];
        if (has[c] && port_up[p]) begin
          if (!rd_idle[ctx(p, c)]) n_blocked_idle++;
          else if (eg_free[ctx(p, c)] < FreeMin) n_blocked_free++;
          else if (model_flight[ctx(p, c)]) n_blocked_flight++;
        end
      end
      if (!port_up[p] && (q_nonempty[p] != '0)) n_down_with_work++;
      if (can[0] && has[0] && can[1] && has[1]) n_both++;
      if (can[0] && has[0]) begin
        want_valid[p] = 1;
        want_queue[p] = pick[0];
        want_pre[p]   = 0;
      end else if (can[1] && has[1] && can[0] && !has[0]) begin
        // preemptable only while the express class is idle with nothing waiting
        want_valid[p] = 1;
        want_queue[p] = pick[1];
        want_pre[p]   = 1;
      end
      if (want_valid[p] && want_queue[p] == NumQueues - 1) n_top_queue++;
    end
  endfunction

  function automatic void update_flight();
    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < NumClasses; c++) begin
        bit started;
        started = rd_start_valid[p] && (rd_start[p].preemptable == c);
        if (!port_up[p]) begin
          model_flight[ctx(p, c)] = 0;
        end else if (want_valid[p] && want_pre[p] == c) begin
          model_flight[ctx(p, c)] = 1;
          model_fqueue[ctx(p, c)] = want_queue[p];
        end else if (started) begin
          model_flight[ctx(p, c)] = 0;
        end
      end
    end
  endfunction

  // Expected outputs for this cycle, decided on the previous cycle's inputs
  bit exp_valid[NumPorts];
  int exp_queue[NumPorts];
  bit exp_pre  [NumPorts];

  function automatic void check_outputs();
    for (int p = 0; p < NumPorts; p++) begin
      bit v;
      v = exp_valid[p] && port_up[p];
      if (deq_valid[p] !== v) begin
        fail($sformatf("port %0d: dequeue valid %b, model %b", p, deq_valid[p], v));
      end else if (v && (int'(deq_queue[p]) != exp_queue[p] || deq_pre[p] != exp_pre[p])) begin
        fail($sformatf(
             "port %0d: dequeue of queue %0d class %0d, model queue %0d class %0d",
             p,
             deq_queue[p],
             deq_pre[p],
             exp_queue[p],
             exp_pre[p]
             ));
      end
      if (hold[p] !== 1'b0) fail("hold raised");
    end
  endfunction

  // Queue manager answer to a dequeue seen on the outputs
  function automatic void take_dequeues();
    for (int p = 0; p < NumPorts; p++) begin
      if (deq_valid[p]) begin
        int c;
        c = deq_pre[p];
        n_deq[c]++;
        if (start_wait[p][c] >= 0) fail("dequeue while the class still waits for a read start");
        if (q_frames[p][deq_queue[p]] == 0) fail("dequeue of an empty queue");
        start_wait[p][c]  = $urandom % 4;
        start_queue[p][c] = deq_queue[p];
      end
    end
  endfunction

  function automatic void drive_inputs();
    for (int p = 0; p < NumPorts; p++) begin
      // port state
      if (down_pct > 0 && ($urandom % 1000) < down_pct) port_up[p] = ~port_up[p];
      rd_start_valid[p] = 1'b0;
      rd_start[p] = '0;
      // a port that is down keeps its queued frames and gets no read start
      if (!port_up[p]) begin
        for (int c = 0; c < NumClasses; c++) start_wait[p][c] = -1;
      end
      // one read start per port and cycle
      for (int c = 0; c < NumClasses; c++) begin
        if (start_wait[p][c] > 0) begin
          start_wait[p][c]--;
        end else if (start_wait[p][c] == 0 && !rd_start_valid[p]) begin
          rd_start_valid[p] = 1'b1;
          rd_start[p].preemptable = 1'(c);
          rd_start[p].queue_id = QueueW'(start_queue[p][c]);
          q_frames[p][start_queue[p][c]]--;
          busy[ctx(p, c)] = 1 + $urandom % 6;
          fifo_level[ctx(p, c)] = $urandom % 4;
          start_wait[p][c] = -1;
        end
      end
      // arrivals
      if (traffic) begin
        for (int q = 0; q < NumQueues; q++) begin
          if (($urandom % 100) < enqueue_pct && (queue_cap == 0 || q_frames[p][q] < queue_cap)) begin
            q_frames[p][q]++;
          end
        end
      end
      for (int q = 0; q < NumQueues; q++) q_nonempty[p][q] = (q_frames[p][q] != 0);
      // readers and egress FIFOs
      for (int c = 0; c < NumClasses; c++) begin
        int x;
        x = ctx(p, c);
        if (busy[x] > 0) busy[x]--;
        if (fifo_level[x] > 0 && ($urandom % 2) == 0) fifo_level[x]--;
        rd_idle[x] = (busy[x] == 0) && !(($urandom % 100) < idle_pct);
        eg_free[x] = FifoCntW'(TxCellFifoDepth - fifo_level[x]);
        if (($urandom % 100) < low_free_pct) eg_free[x] = FifoCntW'($urandom % FreeMin);
      end
      for (int q = 0; q < NumQueues; q++) q_head_len[p][q] = LenW'(64 + $urandom % 1465);
    end
    time_now.ns = time_now.ns + 2;
  endfunction

  // ===========================================================================
  // Configuration bus
  // ===========================================================================

  bit cfg_busy = 0;
  bit cfg_write_preempt = 0;
  int cfg_write_port = 0;
  logic [31:0] cfg_write_value = '0;

  // One access, returns the response; the lines are driven on falling edges
  task automatic cfg_access(input bit write, input int addr, input logic [31:0] wdata,
                            output bit err, output logic [31:0] rdata);
    int waited = 0;
    wait (!cfg_busy);
    cfg_busy = 1;
    @(negedge clk);
    cfg_req.valid = 1'b1;
    cfg_req.write = write;
    cfg_req.addr  = CfgAddrW'(addr);
    cfg_req.wdata = wdata;
    if (write && (addr % PortStride) == OffPreempt && addr >= PortBase
        && (addr - PortBase) / PortStride < NumPorts) begin
      cfg_write_preempt = 1;
      cfg_write_port = (addr - PortBase) / PortStride;
      cfg_write_value = wdata;
    end
    do begin
      @(negedge clk);
      waited++;
    end while (!cfg_rsp.done && waited < CfgTimeoutCycles);
    if (!cfg_rsp.done) fail($sformatf("no answer at 0x%05x", addr));
    err = cfg_rsp.err;
    rdata = cfg_rsp.rdata;
    cfg_req = '0;
    @(negedge clk);
    if (cfg_rsp.done) fail("done held for more than one cycle");
    cfg_busy = 0;
  endtask

  task automatic cfg_expect(input bit write, input int addr, input logic [31:0] wdata,
                            input bit want_err, input logic [31:0] want_rdata);
    bit err;
    logic [31:0] rdata;
    cfg_access(write, addr, wdata, err, rdata);
    if (err != want_err)
      fail($sformatf("access at 0x%05x: err %0d, want %0d", addr, err, want_err));
    if (!write && !want_err && rdata !== want_rdata) begin
      fail($sformatf("read at 0x%05x: 0x%08x, want 0x%08x", addr, rdata, want_rdata));
    end
  endtask

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  always @(negedge clk) begin
    if (rst_n) begin
      check_outputs();
      take_dequeues();
      drive_inputs();
      // a write answered now was taken at the last rising edge
      if (cfg_write_preempt && cfg_rsp.done) begin
        model_preempt[cfg_write_port] = cfg_write_value[NumQueues-1:0];
        cfg_write_preempt = 0;
      end
      decide();
      update_flight();
      for (int p = 0; p < NumPorts; p++) begin
        exp_valid[p] = want_valid[p];
        exp_queue[p] = want_queue[p];
        exp_pre[p]   = want_pre[p];
      end
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_registers();
    // reset values
    for (int p = 0; p < NumPorts; p++) begin
      cfg_expect(0, PortBase + p * PortStride + OffPreempt, 0, 0, 0);
      cfg_expect(0, PortBase + p * PortStride + OffLatency, 0, 0, 0);
      cfg_expect(0, PortBase + p * PortStride + OffHold, 0, 0, 0);
    end
    // write and read back, reserved bits read 0
    for (int p = 0; p < NumPorts; p++) begin
      cfg_expect(1, PortBase + p * PortStride + OffPreempt, 32'hFFFF_FF00 | (p * 37), 0, 0);
      cfg_expect(1, PortBase + p * PortStride + OffLatency, 32'h1234_0000 + p, 0, 0);
      cfg_expect(1, PortBase + p * PortStride + OffHold, 32'hABCD_0000 + p, 0, 0);
    end
    for (int p = 0; p < NumPorts; p++) begin
      cfg_expect(0, PortBase + p * PortStride + OffPreempt, 0, 0, (p * 37) & 8'hFF);
      cfg_expect(0, PortBase + p * PortStride + OffLatency, 0, 0, 32'h1234_0000 + p);
      cfg_expect(0, PortBase + p * PortStride + OffHold, 0, 0, 32'hABCD_0000 + p);
    end
    // offsets of the scheduler ranges that are not built
    for (int p = 0; p < NumPorts; p++) begin
      int base = PortBase + p * PortStride;
      cfg_expect(0, base + 32'h04C, 0, 1, 0);
      cfg_expect(1, base + 32'h07C, 1, 1, 0);
      cfg_expect(0, base + 32'h100, 0, 1, 0);
      cfg_expect(1, base + 32'h3FC, 1, 1, 0);
    end
    cfg_expect(0, 32'h40000, 0, 1, 0);
    cfg_expect(1, 32'h4FFFC, 1, 1, 0);
    cfg_expect(0, 32'h40800, 0, 1, 0);
    if (NumPorts < 64) cfg_expect(0, PortBase + NumPorts * PortStride + OffPreempt, 0, 1, 0);
    // writes that answered err changed nothing
    for (int p = 0; p < NumPorts; p++) begin
      cfg_expect(0, PortBase + p * PortStride + OffPreempt, 0, 0, (p * 37) & 8'hFF);
      cfg_expect(1, PortBase + p * PortStride + OffPreempt, 0, 0, 0);
    end
  endtask

  task automatic test_priority();
    // every queue of port 0 holds one frame, all express
    traffic = 0;
    repeat (4) @(negedge clk);
    for (int q = 0; q < NumQueues; q++) q_frames[0][q] = 1;
    for (int i = 0; i < 200; i++) @(negedge clk);
    if (n_deq[0] != NumQueues)
      fail($sformatf("%0d express dequeues, want %0d", n_deq[0], NumQueues));
    if (n_top_queue == 0) fail("queue 7 never chosen first");
    // queues 4..7 preemptable: both classes ready in one cycle
    cfg_expect(1, PortBase + OffPreempt, 32'hF0, 0, 0);
    for (int q = 0; q < NumQueues; q++) q_frames[0][q] = 2;
    for (int i = 0; i < 300; i++) @(negedge clk);
    if (n_deq[1] != 8) fail($sformatf("%0d preemptable dequeues, want 8", n_deq[1]));
    if (n_deq[0] != NumQueues + 8) fail("express dequeues missing");
    if (n_both == 0) fail("both classes never ready in one cycle");
  endtask

  task automatic test_random();
    traffic = 1;
    // Offered load changes with every preemption write, and the queues are
    // capped, so that the express class drains at times and the preemptable
    // class is served. Unbounded queues at a fixed load starve it.
    enqueue_pct = 3;
    queue_cap = 4;
    idle_pct = 15;
    low_free_pct = 10;
    down_pct = 2;
    fork
      begin
        for (int i = 0; i < 40; i++) begin
          int p = $urandom % NumPorts;
          repeat (RandomCycles / 50) @(negedge clk);
          cfg_expect(1, PortBase + p * PortStride + OffPreempt, $urandom, 0, 0);
          enqueue_pct = $urandom_range(1, 3);
        end
      end
      begin
        for (int i = 0; i < RandomCycles; i++) @(negedge clk);
      end
    join
    traffic  = 0;
    down_pct = 0;
    $display("random: %0d express and %0d preemptable dequeues", n_deq[0], n_deq[1]);
    $display("blocked: reader %0d, FIFO %0d, in flight %0d; both ready %0d; down with work %0d",
             n_blocked_idle, n_blocked_free, n_blocked_flight, n_both, n_down_with_work);
    if (n_blocked_idle == 0 || n_blocked_free == 0 || n_blocked_flight == 0) begin
      fail("a dequeue threshold was never exercised");
    end
    if (n_down_with_work == 0) fail("no port went down with frames queued");
    if (n_deq[0] < 100 || n_deq[1] < 100) fail("too few dequeues in the random run");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";
    cfg_req = '0;
    time_now = '0;
    port_up = '1;
    rd_start_valid = '0;
    rd_idle = '1;
    for (int p = 0; p < NumPorts; p++) begin
      q_nonempty[p] = '0;
      rd_start[p] = '0;
      model_preempt[p] = '0;
      want_valid[p] = 0;
      exp_valid[p] = 0;
      for (int q = 0; q < NumQueues; q++) begin
        q_frames[p][q]   = 0;
        q_head_len[p][q] = '0;
      end
      for (int c = 0; c < NumClasses; c++) begin
        start_wait[p][c]  = -1;
        start_queue[p][c] = 0;
      end
    end
    for (int x = 0; x < NumCtx; x++) begin
      busy[x] = 0;
      fifo_level[x] = 0;
      eg_free[x] = FifoCntW'(TxCellFifoDepth);
      model_flight[x] = 0;
      model_fqueue[x] = 0;
    end
    for (int c = 0; c < NumClasses; c++) n_deq[c] = 0;
    n_both = 0;
    n_blocked_idle = 0;
    n_blocked_free = 0;
    n_blocked_flight = 0;
    n_down_with_work = 0;
    n_top_queue = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (test == "all" || test == "registers") test_registers();
    if (test == "all" || test == "priority") test_priority();
    if (test == "all" || test == "random") test_random();

    repeat (10) @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", first_error, errors);
      $fatal(1, "test %s failed", test);
    end
  end

  // Cycle watchdog
  initial begin
    wait (cycle >= MaxCycles);
    $display("TEST FAILED: watchdog after %0d cycles", MaxCycles);
    $fatal(1, "watchdog");
  end

endmodule
