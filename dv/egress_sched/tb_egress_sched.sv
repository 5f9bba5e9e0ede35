// =============================================================================
// tb_egress_sched.sv: egress scheduler testbench
// =============================================================================

module tb_egress_sched;

  import sl_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned MaxCycles = 900_000;
  localparam int unsigned RandomCycles = 60_000;
  localparam int unsigned GateCycles = 120_000;
  localparam int unsigned PortBase = 32'h10000;
  localparam int unsigned PortStride = 32'h400;
  localparam int unsigned GateBase = 32'h40000;
  localparam int unsigned GateStride = 32'h800;
  localparam int unsigned OffPreempt = 32'h040;
  localparam int unsigned OffLatency = 32'h044;
  localparam int unsigned OffHold = 32'h048;
  localparam int unsigned OffGateCtrl = 32'h100;
  localparam int unsigned OffGateStatus = 32'h104;
  localparam int unsigned OffAdminBaseLo = 32'h108;
  localparam int unsigned OffAdminBaseHi = 32'h10C;
  localparam int unsigned OffAdminCycle = 32'h110;
  localparam int unsigned OffAdminLen = 32'h114;
  localparam int unsigned OffOperBaseLo = 32'h120;
  localparam int unsigned OffOperBaseHi = 32'h124;
  localparam int unsigned OffOperCycle = 32'h128;
  localparam int unsigned OffOperLen = 32'h12C;
  localparam int unsigned OffOperList = 32'h400;
  localparam int unsigned FreeMin = TxCellFifoDepth - TxDeqMaxCells;
  localparam int unsigned MaxEntries = 64;

  // Rules of the gate engine, written from its description
  localparam longint unsigned ChangeLeadNs = 512;
  localparam longint unsigned MinCycleNs = 1024;
  localparam longint unsigned MaxCycleNs = 64'h8000_0000;
  localparam longint unsigned NoEnd = 64'hFFFF_FFFF_FFFF_FFFF;

  // The gate state after core clock edge m may be that of any time after the
  // time sampled at edge m - LagEdges, and never of a later time than edge m
  localparam int unsigned LagEdges = 5;

  // Express fit check: judged with the time sampled this many edges before
  // the decision's own edge
  localparam int unsigned FitEdges = 5;

  // An entry shorter than this, such as one cut by a change or by the cycle
  // end, may delay the entries behind it by up to ShortSlackNs
  localparam longint unsigned MinEntryNs = 40;
  localparam longint unsigned ShortSlackNs = 25;

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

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
  sl_sent_count_t               sent_count     [  NumCtx] = '{default: '0};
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
      .sent_count_i     (sent_count),
      .hold_o           (hold),
      .cfg_req_i        (cfg_req),
      .cfg_rsp_o        (cfg_rsp)
  );

  // Gate state of each port, read from inside the design
  logic [NumQueues-1:0] dut_gates  [NumPorts];
  logic [          5:0] dut_index  [NumPorts];

  logic                 dut_restart[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_probe
    assign dut_gates[p]   = dut.port_gates[p];
    assign dut_index[p]   = dut.port_index[p];
    assign dut_restart[p] = dut.g_engine[p].u_engine.restart_q;
  end

  // Restarts after a time step, counted per port
  int n_restarts = 0;
  bit last_restart[NumPorts];

  always @(negedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (dut_restart[p] && !last_restart[p]) n_restarts++;
      last_restart[p] = dut_restart[p];
    end
  end

  // ===========================================================================
  // Failure reporting
  // ===========================================================================

  int errors = 0;
  string first_error = "";
  int cycle = 0;

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    if (errors <= 50) $display("ERROR at %0t: %s", $time, msg);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Core time
  // ===========================================================================

  // 2.5 ns per core cycle from a start time, and the value each clock edge saw
  longint unsigned time_start = 64'd1_000_000;
  int unsigned     time_ticks = 0;
  int              edge_count = 0;
  longint unsigned edge_time                  [int];

  function automatic void advance_time();
    longint unsigned half_ns;
    time_ticks++;
    half_ns = longint'(time_ticks) * 5;
    time_now.ns = time_start + half_ns / 2;
    time_now.frac = (half_ns % 2 != 0) ? 16'h8000 : 16'h0000;
  endfunction

  function automatic longint unsigned time_at(int edge_index);
    if (edge_index < 1) return edge_time[1];
    return edge_time[edge_index];
  endfunction

  // ===========================================================================
  // Gate schedule model
  // ===========================================================================

  typedef struct {
    longint unsigned start;
    longint unsigned requested;
    longint unsigned cycle;
    int              len;
    longint unsigned interval[MaxEntries];
    bit [7:0]        gates[MaxEntries];
    bit              hold[MaxEntries];
  } sched_t;

  typedef struct {
    bit              scheduled;
    int              index;
    longint unsigned start;
    longint unsigned stop;
    bit [7:0]        gates;
    bit              hold;
  } entry_t;

  // Operational schedules of each port in order of their start, and the
  // administrative list as written
  sched_t          segs          [NumPorts] [$];
  sched_t          admin         [NumPorts];
  bit              model_enable  [NumPorts];
  longint unsigned model_hold_adv[NumPorts];
  longint unsigned hold_adv_old  [NumPorts];
  int              hold_adv_edge [NumPorts];
  longint unsigned model_latency [NumPorts];

  // Entries found lately, dropped whenever the schedules change
  localparam int unsigned CacheSize = 4;
  entry_t cache     [NumPorts] [CacheSize];
  bit     cache_used[NumPorts] [CacheSize];
  int     cache_next[NumPorts];

  function automatic void cache_clear(int p);
    for (int i = 0; i < CacheSize; i++) cache_used[p][i] = 0;
  endfunction

  function automatic entry_t entry_at(int p, longint unsigned t);
    entry_t e;
    for (int i = 0; i < CacheSize; i++) begin
      if (cache_used[p][i] && cache[p][i].start <= t && t < cache[p][i].stop) return cache[p][i];
    end
    e = entry_find(p, t);
    cache[p][cache_next[p]] = e;
    cache_used[p][cache_next[p]] = 1;
    cache_next[p] = (cache_next[p] + 1) % CacheSize;
    return e;
  endfunction

  // Entry in effect at time t
  function automatic entry_t entry_find(int p, longint unsigned t);
    entry_t          e;
    int              s = -1;
    longint unsigned n;
    longint unsigned c;
    longint unsigned off;
    longint unsigned cum;
    longint unsigned st;
    longint unsigned en;
    for (int i = 0; i < segs[p].size(); i++) if (segs[p][i].start <= t) s = i;
    e.index = 0;
    e.gates = '1;
    e.hold  = 0;
    e.start = 0;
    if (s < 0) begin
      e.scheduled = 0;
      e.stop = (segs[p].size() > 0) ? segs[p][0].start : NoEnd;
      return e;
    end
    e.scheduled = 1;
    n = (t - segs[p][s].start) / segs[p][s].cycle;
    c = segs[p][s].start + n * segs[p][s].cycle;
    off = t - c;
    cum = 0;
    st = 0;
    for (int i = 0; i < segs[p][s].len; i++) begin
      cum += segs[p][s].interval[i];
      en = (i == segs[p][s].len - 1 || cum >= segs[p][s].cycle) ? segs[p][s].cycle : cum;
      if (off >= st && off < en) begin
        e.index = i;
        e.start = c + st;
        e.stop  = c + en;
        e.gates = segs[p][s].gates[i];
        e.hold  = segs[p][s].hold[i];
        break;
      end
      st = en;
    end
    if (s + 1 < segs[p].size() && segs[p][s+1].start < e.stop) e.stop = segs[p][s+1].start;
    return e;
  endfunction

  function automatic bit hold_with(int p, longint unsigned t, longint unsigned advance);
    entry_t e;
    entry_t n;
    e = entry_at(p, t);
    if (e.hold) return 1;
    if (e.stop == NoEnd) return 0;
    n = entry_at(p, e.stop);
    return n.hold && (t + advance >= e.stop);
  endfunction

  function automatic bit hold_at(int p, longint unsigned t);
    return hold_with(p, t, model_hold_adv[p]);
  endfunction

  // First cycle start of a schedule at or after the request time plus the lead
  function automatic longint unsigned swap_time(longint unsigned request, longint unsigned base,
                                                longint unsigned cycle_ns);
    longint unsigned target;
    longint unsigned r;
    target = request + ChangeLeadNs;
    if (target <= base) return base;
    r = (target - base) % cycle_ns;
    return (r == 0) ? target : target + cycle_ns - r;
  endfunction

  // ===========================================================================
  // Gate and hold check
  // ===========================================================================

  int n_gate_checks = 0;
  int n_gate_changes = 0;
  int n_hold_cycles = 0;
  int n_hold_rises = 0;
  bit [7:0] last_gates[NumPorts];
  bit last_hold[NumPorts];

  // How long after the end of an entry shorter than MinEntryNs a change may
  // still come ShortSlackNs later. The spec gives no such span. cut_place,
  // whose lists have runs of short entries, takes 40 ns.
  longint unsigned short_reach_ns = 0;

  // True when an entry shorter than MinEntryNs begins shortly before lo or
  // in the window
  function automatic bit short_entry_near(int p, longint unsigned lo, longint unsigned hi);
    entry_t e;
    e = entry_at(p, lo - ShortSlackNs);
    forever begin
      if (e.scheduled && e.stop - e.start < MinEntryNs) return 1;
      if (e.stop == NoEnd || e.stop > hi) return 0;
      e = entry_at(p, e.stop);
    end
  endfunction

  // The design's state after edge m must be one the model passes through
  // between the times of edges m - LagEdges (exclusive) and m (inclusive)
  function automatic void check_gates(int m);
    for (int p = 0; p < NumPorts; p++) begin
      longint unsigned lo;
      longint unsigned hi;
      entry_t          e;
      bit              gate_ok = 0;
      bit              hold_seen   [2];
      longint unsigned points      [$];
      lo = time_at(m - LagEdges) + 1;
      hi = time_at(m);
      // entries shorter than the walker's pace may hold up those behind them
      if (short_entry_near(p, lo - short_reach_ns, hi)) lo = lo - ShortSlackNs;
      hold_seen[0] = 0;
      hold_seen[1] = 0;
      e = entry_at(p, lo);
      points.push_back(lo);
      forever begin
        if (e.gates == dut_gates[p] && (!e.scheduled || e.index == int'(dut_index[p]))) begin
          gate_ok = 1;
        end
        if (e.stop != NoEnd && e.stop >= model_hold_adv[p] && e.stop - model_hold_adv[p] > lo &&
            e.stop - model_hold_adv[p] <= hi) begin
          points.push_back(e.stop - model_hold_adv[p]);
        end
        if (e.stop == NoEnd || e.stop > hi) break;
        points.push_back(e.stop);
        e = entry_at(p, e.stop);
      end
      foreach (points[i]) hold_seen[hold_at(p, points[i])] = 1;
      // a new HOLD_ADVANCE reaches hold through the same pipeline as the time
      if (m <= hold_adv_edge[p] + LagEdges) begin
        foreach (points[i]) hold_seen[hold_with(p, points[i], hold_adv_old[p])] = 1;
      end
      n_gate_checks++;
      if (!gate_ok) begin
        entry_t want;
        want = entry_at(p, time_at(m - LagEdges + 1));
        fail($sformatf(
             "port %0d at %0d ns: gates %02h entry %0d, model gates %02h entry %0d (%0d to %0d)",
             p,
             hi,
             dut_gates[p],
             dut_index[p],
             want.gates,
             want.index,
             want.start,
             want.stop
             ));
      end
      if (hold[p] !== 1'b0 && hold[p] !== 1'b1) begin
        fail($sformatf("port %0d: hold unknown", p));
      end else if (!hold_seen[hold[p]]) begin
        fail($sformatf(
             "port %0d at %0d ns: hold %0d, model %0d",
             p,
             hi,
             hold[p],
             hold_at(
                 p, time_at(m - LagEdges + 1)
             )
             ));
      end
      if (dut_gates[p] != last_gates[p]) n_gate_changes++;
      if (hold[p]) n_hold_cycles++;
      if (hold[p] && !last_hold[p]) n_hold_rises++;
      last_gates[p] = dut_gates[p];
      last_hold[p]  = hold[p];
    end
  endfunction

  // ===========================================================================
  // Queue manager, reader and FIFO model
  // ===========================================================================

  int q_len[NumPorts][NumQueues][$];
  int start_wait[NumPorts][NumClasses];  // -1: none scheduled
  int start_queue[NumPorts][NumClasses];
  int busy[NumCtx];
  int fifo_level[NumCtx];
  bit traffic = 0;
  int enqueue_pct = 20;
  int queue_cap = 0;  // frames per queue, 0: no cap
  int idle_pct = 0;
  int low_free_pct = 0;
  int down_pct = 0;
  int len_min = 64;
  int len_max = 1528;

  // Reference decision state, following the design's dequeues
  logic [NumQueues-1:0] model_preempt[NumPorts];
  bit model_flight[NumCtx];
  logic [NumQueues-1:0] nonempty_prev[NumPorts];
  int len_prev[NumPorts][NumQueues];

  // Expected dequeue for this cycle: a class, and the queues it may take.
  // Queues whose fit is uncertain widen the set.
  bit exp_must[NumPorts];
  bit exp_may[NumPorts][NumClasses];
  bit [NumQueues-1:0] exp_set[NumPorts][NumClasses];
  bit exp_pre_first[NumPorts];

  // Scenario counters
  int n_deq[NumClasses];
  int n_deq_port[NumPorts][NumClasses];
  int n_both;
  int n_blocked_idle;
  int n_blocked_free;
  int n_blocked_flight;
  int n_down_with_work;
  int n_top_queue;
  int n_pre_beside_express;
  int n_held_back;
  int n_fit_blocked;
  int n_fit_uncertain;

  function automatic int ctx(int p, int c);
    return p * NumClasses + c;
  endfunction

  function automatic int wire_bytes(int len);
    return ((len < 54) ? 54 : len) + 30;
  endfunction

  // A change pending at time t bounds the close at its change time. Until
  // the engine has computed that time, about ComputeNs after the request, the
  // request time plus the lead stands for it.
  localparam longint unsigned ComputeNs = 400;

  // Time after an entry begins during which the engine may still judge a
  // gate open in its whole window against the window's last entry. A run of
  // short entries places entries right after a long one begins, and the
  // eight lookups that follow take up to 120 ns, so cut_place widens it.
  longint unsigned fit_settle_ns = 75;

  // Close of queue q from time t as the schedules before change i have it,
  // NoEnd when it lies at or past the horizon
  function automatic longint unsigned close_before(int p, int q, longint unsigned t,
                                                   longint unsigned horizon, int i);
    sched_t          later[$];
    entry_t          e;
    longint unsigned close;
    while (segs[p].size() > i) later.push_front(segs[p].pop_back());
    cache_clear(p);
    e = entry_at(p, t);
    close = NoEnd;
    if (e.gates[q]) begin
      while (e.stop < horizon) begin
        e = entry_at(p, e.stop);
        if (!e.gates[q]) begin
          close = e.start;
          break;
        end
      end
    end else begin
      close = t;
    end
    foreach (later[j]) segs[p].push_back(later[j]);
    cache_clear(p);
    return close;
  endfunction

  // Fit of an express head frame: 0, 1, or 2 when the rules leave it open
  function automatic int fit_of(int p, int q, int len, longint unsigned t);
    entry_t          run          [$];
    entry_t          e;
    longint unsigned closes       [$];
    longint unsigned horizon;
    longint unsigned exact;
    int              verdict = -1;
    e = entry_at(p, t);
    if (!e.gates[q]) return 0;
    // the row of entries that keep the gate open, as far as any frame reaches
    horizon = t + model_latency[p] + (4 * wire_bytes(len) + 4) / 5 + 1;
    run.push_back(e);
    while (run[$].stop < horizon) begin
      entry_t n;
      n = entry_at(p, run[$].stop);
      if (!n.gates[q]) break;
      run.push_back(n);
    end
    exact = (run[$].stop >= horizon) ? NoEnd : run[$].stop;
    closes.push_back(exact);
    // shortly after an entry begins the engine may not yet know a close past
    // the entries it holds, and takes the last of them
    if (run[0].start + fit_settle_ns > t || !run[0].scheduled) begin
      for (int i = 0; i < 3 && i < run.size(); i++) closes.push_back(run[i].stop);
    end
    // an entry boundary right at the judging time
    if (run[0].start + 4 > t || run[0].stop <= t + 4) return 2;
    // A pending change closes the gate at its change time at the latest, and
    // at the request plus the lead until that time is computed. A frame may
    // be held back while the engine takes the request. Around the request
    // and the change the engine may or may not apply the bound yet.
    for (int i = 0; i < segs[p].size(); i++) begin
      longint unsigned req;
      longint unsigned change;
      longint unsigned early;
      longint unsigned found[$];
      req    = segs[p][i].requested;
      change = segs[p][i].start;
      early  = req + ChangeLeadNs - 10;
      if (req <= t + 20 && t < change + 25) begin
        found = closes;
        if (t >= req + 10 && t < change) closes.delete();
        foreach (found[c]) begin
          closes.push_back((found[c] > change) ? change : found[c]);
          if (t < req + ComputeNs) closes.push_back((found[c] > early) ? early : found[c]);
        end
        if (t < req + 25) begin
          closes.push_back(t);
          closes.push_back(close_before(p, q, t, horizon, i));
        end
        break;
      end
    end
    foreach (closes[i]) begin
      longint signed room;
      int            fits;
      room = (closes[i] == NoEnd) ? 64'sd1_000_000 :
          longint'(closes[i]) - longint'(t) - longint'(model_latency[p]);
      fits = (4 * longint'(wire_bytes(len)) <= 5 * room) ? 1 : 0;
      if (verdict < 0) verdict = fits;
      else if (verdict != fits) verdict = 2;
    end
    return verdict;
  endfunction

  // Dequeue expectations for the decision the design makes in this cycle
  function automatic void decide(int m);
    for (int p = 0; p < NumPorts; p++) begin
      int def_pick[NumClasses];
      bit can     [NumClasses];
      bit has_def [NumClasses];
      bit has_any [NumClasses];
      for (int c = 0; c < NumClasses; c++) begin
        int other;
        other = ctx(p, 1 - c);
        def_pick[c] = -1;
        has_def[c] = 0;
        has_any[c] = 0;
        exp_set[p][c] = '0;
        for (int q = NumQueues - 1; q >= 0; q--) begin
          int elig;
          elig = 0;
          if (q_nonempty[p][q] && model_preempt[p][q] == c && other_class_holds(p, c, q) != 1
              && dut_gates[p][q]) begin
            elig = (other_class_holds(p, c, q) == 2) ? 2 : 1;
            if (c == ClassExpress) begin
              if (!nonempty_prev[p][q]) begin
                elig = 0;
              end else begin
                int fit;
                fit = fit_of(p, q, len_prev[p][q], time_at(m - FitEdges));
                if (fit == 0) n_fit_blocked++;
                if (fit == 2) n_fit_uncertain++;
                elig = (fit == 0) ? 0 : (fit == 2) ? 2 : elig;
              end
            end
          end
          if (elig != 0 && !has_def[c]) begin
            exp_set[p][c][q] = 1;
            has_any[c] = 1;
          end
          if (elig == 1 && !has_def[c]) begin
            has_def[c]  = 1;
            def_pick[c] = q;
          end
        end
        can[c] = port_up[p] && rd_idle[ctx(p, c)] && eg_free[ctx(p, c)] >= FreeMin &&
            !model_flight[ctx(p, c)];
        if (has_any[c] && port_up[p]) begin
          if (!rd_idle[ctx(p, c)]) n_blocked_idle++;
          else if (eg_free[ctx(p, c)] < FreeMin) n_blocked_free++;
          else if (model_flight[ctx(p, c)]) n_blocked_flight++;
        end
      end
      if (!port_up[p] && (q_nonempty[p] != '0)) n_down_with_work++;
      if (can[0] && has_def[0] && can[1] && has_def[1]) n_both++;
      // Each class on its own, express first, no new preemptable frame
      // while hold is raised
      exp_may[p][ClassExpress] = can[0] && has_any[0];
      exp_may[p][ClassPreempt] = can[1] && has_any[1] && !hold[p] && !(can[0] && has_def[0]);
      exp_must[p] = (can[0] && has_def[0]) || (can[1] && has_def[1] && !hold[p] && !exp_may[p][0]);
      exp_pre_first[p] = 0;
      if (can[1] && has_any[1] && hold[p]) n_held_back++;
      if (can[1] && has_def[1] && !hold[p] && !(can[0] && has_any[0]) && q_nonempty[p] != '0
          && (q_nonempty[p] & ~model_preempt[p]) != '0)
        n_pre_beside_express++;
      dbg_t[p] = time_at(m - FitEdges);
      dbg_fit[p] = dut.port_fit[p];
      dbg_gates[p] = dut_gates[p];
      dbg_index[p] = dut_index[p];
      for (int q = 0; q < NumQueues; q++) dbg_len[p][q] = len_prev[p][q];
      for (int q = 0; q < NumQueues; q++) begin
        len_prev[p][q] = q_head_len[p][q];
      end
      nonempty_prev[p] = q_nonempty[p];
    end
  endfunction

  longint unsigned dbg_t[NumPorts];
  // Printed for the first failures alone, as fail() does, so that a broken
  // design leaves a short log
  function automatic void debug_port(int p);
    entry_t e;
    if (errors > 50) return;
    e = entry_at(p, dbg_t[p]);
    $display("  T_j %0d entry %0d gates %02h %0d..%0d lat %0d; dut fit %08b gates %08b idx %0d",
             dbg_t[p], e.index, e.gates, e.start, e.stop, model_latency[p], dbg_fit[p],
             dbg_gates[p], dbg_index[p]);
    for (int q = 0; q < NumQueues; q++)
    if (!model_preempt[p][q])
      $display("  q%0d len %0d fit %0d", q, dbg_len[p][q], fit_of(p, q, dbg_len[p][q], dbg_t[p]));
    for (int i = 0; i < 12 && e.stop != NoEnd; i++) begin
      e = entry_at(p, e.stop);
      $display("  then entry %0d gates %02h %0d..%0d", e.index, e.gates, e.start, e.stop);
    end
    foreach (segs[p][i]) $display("  seg %0d start %0d requested %0d cycle %0d len %0d", i, segs[p][i].start, segs[p][i].requested, segs[p][i].cycle, segs[p][i].len);
  endfunction
  logic [7:0] dbg_fit[NumPorts];
  logic [7:0] dbg_gates[NumPorts];
  int dbg_index[NumPorts];
  int dbg_len[NumPorts][NumQueues];

  // Dequeues given after this edge, against the expectation of the last one
  function automatic void check_outputs();
    if (!check_gates_on) return;
    for (int p = 0; p < NumPorts; p++) begin
      if (deq_valid[p] === 1'b1) begin
        int c;
        c = deq_pre[p];
        if (!port_up[p]) begin
          fail($sformatf("port %0d: dequeue while down", p));
        end else if (!exp_may[p][c]) begin
          fail($sformatf(
               "port %0d: dequeue of queue %0d class %0d, not allowed now", p, deq_queue[p], c));
          debug_port(p);
        end else if (!exp_set[p][c][deq_queue[p]]) begin
          fail($sformatf(
               "port %0d: dequeue of queue %0d class %0d, model queues %08b",
               p,
               deq_queue[p],
               c,
               exp_set[p][c]
               ));
          debug_port(p);
        end
        if (deq_queue[p] == NumQueues - 1) n_top_queue++;
      end else if (deq_valid[p] !== 1'b0) begin
        fail($sformatf("port %0d: dequeue valid unknown", p));
      end else if (exp_must[p] && port_up[p]) begin
        fail($sformatf(
             "port %0d: no dequeue, model expects one (express %08b, preemptable %08b)",
             p,
             exp_set[p][0],
             exp_set[p][1]
             ));
        debug_port(p);
      end
    end
  endfunction

  // In-flight state as the design holds it after this edge
  bit           last_start_valid[NumPorts];
  sl_rd_start_t last_start      [NumPorts];
  bit           last_up         [NumPorts];

  function automatic void update_flight();
    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < NumClasses; c++) begin
        bit started;
        started = last_start_valid[p] && (last_start[p].preemptable == c);
        if (!last_up[p]) begin
          model_flight[ctx(p, c)] = 0;
        end else if (deq_valid[p] && deq_pre[p] == c) begin
          model_flight[ctx(p, c)] = 1;
        end else if (started) begin
          model_flight[ctx(p, c)] = 0;
        end
      end
    end
  endfunction

  // Dequeues of port 0 with the time of their edge and the frame's length
  typedef struct {
    longint unsigned t;
    int              queue;
    int              len;
  } deq_rec_t;

  deq_rec_t deq_log[$];

  // Queue manager answer to a dequeue seen on the outputs
  function automatic void take_dequeues();
    for (int p = 0; p < NumPorts; p++) begin
      if (deq_valid[p]) begin
        int c;
        c = deq_pre[p];
        n_deq[c]++;
        n_deq_port[p][c]++;
        if (p == 0 && q_len[p][deq_queue[p]].size() != 0) begin
          deq_log.push_back('{t: edge_time[edge_count], queue: deq_queue[p],
                              len: q_len[p][deq_queue[p]][0]});
        end
        if (start_wait[p][c] >= 0) fail("dequeue while the class still waits for a read start");
        if (q_len[p][deq_queue[p]].size() == 0) fail("dequeue of an empty queue");
        note_dequeue(p, c, deq_queue[p]);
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
        drop_outbound(p);
      end
      // one read start per port and cycle
      for (int c = 0; c < NumClasses; c++) begin
        if (start_wait[p][c] > 0) begin
          start_wait[p][c]--;
        end else if (start_wait[p][c] == 0 && !rd_start_valid[p]) begin
          rd_start_valid[p] = 1'b1;
          rd_start[p].preemptable = 1'(c);
          rd_start[p].queue_id = QueueW'(start_queue[p][c]);
          void'(q_len[p][start_queue[p][c]].pop_front());
          note_start(p, c);
          busy[ctx(p, c)] = 1 + $urandom % 6;
          fifo_level[ctx(p, c)] = $urandom % 4;
          start_wait[p][c] = -1;
        end
      end
      // arrivals
      if (traffic) begin
        for (int q = 0; q < NumQueues; q++) begin
          if (($urandom % 100) < enqueue_pct &&
              (queue_cap == 0 || q_len[p][q].size() < queue_cap)) begin
            q_len[p][q].push_back($urandom_range(len_max, len_min));
          end
        end
      end
      for (int q = 0; q < NumQueues; q++) begin
        q_nonempty[p][q] = (q_len[p][q].size() != 0);
        q_head_len[p][q] = q_nonempty[p][q] ? LenW'(q_len[p][q][0]) : '0;
      end
      // readers and egress FIFOs
      for (int c = 0; c < NumClasses; c++) begin
        int x;
        x = ctx(p, c);
        if (busy[x] > 0) busy[x]--;
        if (fifo_level[x] > 0 && ($urandom % 2) == 0) fifo_level[x]--;
        rd_idle[x] = (busy[x] == 0) && !(($urandom % 100) < idle_pct);
        eg_free[x] = FifoCntW'(TxCellFifoDepth - fifo_level[x]);
        if (($urandom % 100) < low_free_pct) eg_free[x] = FifoCntW'($urandom % FreeMin);
        if (outbound_full(x)) eg_free[x] = FifoCntW'(FreeMin - 1);
      end
      drive_sends(p);
      last_start_valid[p] = rd_start_valid[p];
      last_start[p] = rd_start[p];
      last_up[p] = port_up[p];
    end
    advance_time();
  endfunction

  // ===========================================================================
  // Configuration bus
  // ===========================================================================

  bit cfg_busy = 0;

  // A write that the model must apply in the cycle its answer arrives
  typedef enum {
    PendNone,
    PendPreempt,
    PendGateCtrl,
    PendLatency,
    PendHold
  } pend_e;

  pend_e        cfg_pend = PendNone;
  int           cfg_pend_port = 0;
  logic  [31:0] cfg_pend_value = '0;
  int           n_changes = 0;
  int           n_refused_changes = 0;

  function automatic int port_of(int addr);
    return (addr - PortBase) / PortStride;
  endfunction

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
    if (write && addr >= PortBase && addr < PortBase + NumPorts * PortStride) begin
      cfg_pend_port  = port_of(addr);
      cfg_pend_value = wdata;
      case (addr % PortStride)
        OffPreempt:  cfg_pend = PendPreempt;
        OffGateCtrl: cfg_pend = PendGateCtrl;
        OffLatency:  cfg_pend = PendLatency;
        OffHold:     cfg_pend = PendHold;
        default:     cfg_pend = PendNone;
      endcase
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

  task automatic cfg_read(input int addr, output logic [31:0] rdata);
    bit err;
    cfg_access(0, addr, 0, err, rdata);
    if (err) fail($sformatf("read at 0x%05x refused", addr));
  endtask

  function automatic int port_reg(int p, int off);
    return PortBase + p * PortStride + off;
  endfunction

  function automatic int gate_reg(int p, int off);
    return GateBase + p * GateStride + off;
  endfunction

  // A write answered now was taken at the last rising edge, whose time the
  // engine took as the request time
  function automatic void apply_cfg(longint unsigned edge_ns);
    int p;
    if (cfg_pend == PendNone || !cfg_rsp.done) return;
    p = cfg_pend_port;
    if (cfg_rsp.err) begin
      if (cfg_pend == PendGateCtrl) n_refused_changes++;
      cfg_pend = PendNone;
      return;
    end
    case (cfg_pend)
      PendPreempt: model_preempt[p] = cfg_pend_value[NumQueues-1:0];
      PendLatency: model_latency[p] = cfg_pend_value;
      PendHold: begin
        hold_adv_old[p]   = model_hold_adv[p];
        hold_adv_edge[p]  = edge_count;
        model_hold_adv[p] = cfg_pend_value;
      end
      PendGateCtrl: begin
        bit pending;
        pending = dut.port_pending[p];
        if (!cfg_pend_value[0]) begin
          model_enable[p] = 0;
          segs[p].delete();
          cache_clear(p);
        end else begin
          model_enable[p] = 1;
          if (cfg_pend_value[1] && !pending) begin
            sched_t s;
            s = admin[p];
            s.start = swap_time(edge_ns, admin[p].start, admin[p].cycle);
            s.requested = edge_ns;
            // a later change replaces every schedule not yet started
            while (segs[p].size() > 0 && segs[p][$].start >= s.start) void'(segs[p].pop_back());
            segs[p].push_back(s);
            cache_clear(p);
            n_changes++;
          end
        end
      end
      default: ;
    endcase
    cfg_pend = PendNone;
  endfunction

  // ===========================================================================
  // Gate list programming
  // ===========================================================================

  // Writes the administrative list and settings of port p from admin[p]
  task automatic write_admin(int p);
    cfg_expect(1, port_reg(p, OffAdminBaseLo), admin[p].start[31:0], 0, 0);
    cfg_expect(1, port_reg(p, OffAdminBaseHi), admin[p].start[63:32], 0, 0);
    cfg_expect(1, port_reg(p, OffAdminCycle), admin[p].cycle[31:0], 0, 0);
    cfg_expect(1, port_reg(p, OffAdminLen), admin[p].len, 0, 0);
    for (int e = 0; e < admin[p].len; e++) begin
      cfg_expect(1, gate_reg(p, 8 * e), admin[p].interval[e][31:0], 0, 0);
      cfg_expect(1, gate_reg(p, 8 * e + 4), {23'b0, admin[p].hold[e], admin[p].gates[e]}, 0, 0);
    end
  endtask

  // Waits until no change of port p is pending
  task automatic wait_settled(int p);
    logic [31:0] status;
    for (int i = 0; i < 20000; i++) begin
      cfg_read(port_reg(p, OffGateStatus), status);
      if (!status[1]) return;
      repeat (20) @(negedge clk);
    end
    fail($sformatf("port %0d: change still pending", p));
  endtask

  // A random list: short and long entries, some of zero length, a cycle
  // that cuts the list or leaves room after it
  function automatic void random_list(int p, int max_len, bit hold_bits, bit [7:0] always_open);
    longint unsigned total = 0;
    admin[p].len = $urandom_range(max_len, 1);
    for (int e = 0; e < admin[p].len; e++) begin
      case ($urandom_range(
          9, 0
      ))
        0:       admin[p].interval[e] = 0;
        1, 2:    admin[p].interval[e] = $urandom_range(80, 40);
        3:       admin[p].interval[e] = $urandom_range(3000, 1000);
        default: admin[p].interval[e] = $urandom_range(600, 60);
      endcase
      admin[p].gates[e] = 8'($urandom) | always_open;
      admin[p].hold[e]  = hold_bits && ($urandom_range(2, 0) == 0);
      total += admin[p].interval[e];
    end
    case ($urandom_range(
        3, 0
    ))
      0: admin[p].cycle = (total > MinCycleNs) ? total : MinCycleNs;
      1: admin[p].cycle = MinCycleNs + $urandom_range(2000, 0);
      default:
      admin[p].cycle = ((total > MinCycleNs) ? total : MinCycleNs) + $urandom_range(800, 0);
    endcase
    // base in the past, near now, or a little ahead
    case ($urandom_range(
        2, 0
    ))
      0: admin[p].start = time_now.ns - $urandom_range(100000, 0);
      1: admin[p].start = time_now.ns + $urandom_range(3000, 0);
      default: admin[p].start = $urandom_range(5000, 0);
    endcase
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  bit check_gates_on = 1;
  bit cut_on = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      longint unsigned edge_ns;
      edge_count++;
      edge_ns = time_now.ns;
      edge_time[edge_count] = edge_ns;
      if (edge_count > 64) edge_time.delete(edge_count - 64);
      apply_cfg(edge_ns);
      if (check_gates_on && edge_count > LagEdges + 1) check_gates(edge_count);
      check_outputs();
      if (cut_on) cut_observe(edge_count);
      update_flight();
      take_dequeues();
      drive_inputs();
      decide(edge_count);
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_registers();
    logic [31:0] value;
    // reset values
    for (int p = 0; p < NumPorts; p++) begin
      cfg_expect(0, port_reg(p, OffPreempt), 0, 0, 0);
      cfg_expect(0, port_reg(p, OffLatency), 0, 0, 0);
      cfg_expect(0, port_reg(p, OffHold), 0, 0, 0);
      cfg_expect(0, port_reg(p, OffGateCtrl), 0, 0, 0);
      cfg_expect(0, port_reg(p, OffGateStatus), 0, 0, 32'h00FF_0000);
      for (int off = OffAdminBaseLo; off <= OffAdminLen; off += 4) begin
        cfg_expect(0, port_reg(p, off), 0, 0, 0);
      end
      for (int off = OffOperBaseLo; off <= OffOperLen; off += 4) begin
        cfg_expect(0, port_reg(p, off), 0, 0, 0);
      end
    end
    // write and read back, reserved bits read 0
    for (int p = 0; p < NumPorts; p++) begin
      cfg_expect(1, port_reg(p, OffPreempt), 32'hFFFF_FF00 | (p * 37), 0, 0);
      cfg_expect(1, port_reg(p, OffLatency), 32'h1234_0000 + p, 0, 0);
      cfg_expect(1, port_reg(p, OffHold), 32'hABCD_0000 + p, 0, 0);
      cfg_expect(1, port_reg(p, OffAdminBaseLo), 32'h8765_4321 + p, 0, 0);
      cfg_expect(1, port_reg(p, OffAdminBaseHi), 32'h0000_0100 + p, 0, 0);
      cfg_expect(1, port_reg(p, OffAdminCycle), 32'hFFFF_FFFF - p, 0, 0);
      cfg_expect(1, port_reg(p, OffAdminLen), 32'hFFFF_FF80 | p, 0, 0);
    end
    for (int p = 0; p < NumPorts; p++) begin
      cfg_expect(0, port_reg(p, OffPreempt), 0, 0, (p * 37) & 8'hFF);
      cfg_expect(0, port_reg(p, OffLatency), 0, 0, 32'h1234_0000 + p);
      cfg_expect(0, port_reg(p, OffHold), 0, 0, 32'hABCD_0000 + p);
      cfg_expect(0, port_reg(p, OffAdminBaseLo), 0, 0, 32'h8765_4321 + p);
      cfg_expect(0, port_reg(p, OffAdminBaseHi), 0, 0, 32'h0000_0100 + p);
      cfg_expect(0, port_reg(p, OffAdminCycle), 0, 0, 32'hFFFF_FFFF - p);
      cfg_expect(0, port_reg(p, OffAdminLen), 0, 0, p);
    end
    // read-only registers ignore writes
    for (int p = 0; p < NumPorts; p++) begin
      cfg_expect(1, port_reg(p, OffGateStatus), 32'hFFFF_FFFF, 0, 0);
      for (int off = OffOperBaseLo; off <= OffOperLen; off += 4) begin
        cfg_expect(1, port_reg(p, off), 32'hFFFF_FFFF, 0, 0);
        cfg_expect(0, port_reg(p, off), 0, 0, 0);
      end
      cfg_expect(0, port_reg(p, OffGateStatus), 0, 0, 32'h00FF_0000);
    end
    // change requests: out of range, without enable, and a write of 0
    for (int p = 0; p < NumPorts; p++) begin
      cfg_expect(1, port_reg(p, OffAdminLen), 0, 0, 0);
      cfg_expect(1, port_reg(p, OffAdminCycle), 2000, 0, 0);
      cfg_expect(1, port_reg(p, OffGateCtrl), 3, 1, 0);
      cfg_expect(1, port_reg(p, OffAdminLen), 65, 0, 0);
      cfg_expect(1, port_reg(p, OffGateCtrl), 3, 1, 0);
      cfg_expect(1, port_reg(p, OffAdminLen), 64, 0, 0);
      cfg_expect(1, port_reg(p, OffAdminCycle), 1023, 0, 0);
      cfg_expect(1, port_reg(p, OffGateCtrl), 3, 1, 0);
      cfg_expect(1, port_reg(p, OffAdminCycle), 32'h8000_0001, 0, 0);
      cfg_expect(1, port_reg(p, OffGateCtrl), 3, 1, 0);
      cfg_expect(1, port_reg(p, OffAdminCycle), 1024, 0, 0);
      cfg_expect(1, port_reg(p, OffGateCtrl), 2, 1, 0);
      cfg_expect(0, port_reg(p, OffGateCtrl), 0, 0, 0);
      cfg_expect(0, port_reg(p, OffGateStatus), 0, 0, 32'h00FF_0000);
      cfg_expect(1, port_reg(p, OffGateCtrl), 1, 0, 0);
      cfg_expect(0, port_reg(p, OffGateCtrl), 0, 0, 1);
      cfg_expect(1, port_reg(p, OffGateCtrl), 0, 0, 0);
      cfg_expect(0, port_reg(p, OffGateCtrl), 0, 0, 0);
    end
    // list entries: administrative read and write, operational copy read-only
    for (int p = 0; p < NumPorts; p++) begin
      for (int e = 0; e < MaxEntries; e += 9) begin
        cfg_expect(1, gate_reg(p, 8 * e), 32'h0101_0000 * e + p, 0, 0);
        cfg_expect(1, gate_reg(p, 8 * e + 4), 32'hFFFF_FE00 | (e * 5), 0, 0);
      end
      cfg_expect(1, gate_reg(p, OffOperList), 32'h1234, 0, 0);
      cfg_expect(1, gate_reg(p, OffOperList + 4), 32'h1234, 0, 0);
      for (int e = 0; e < MaxEntries; e += 9) begin
        cfg_expect(0, gate_reg(p, 8 * e), 0, 0, 32'h0101_0000 * e + p);
        cfg_expect(0, gate_reg(p, 8 * e + 4), 0, 0, (e * 5) & 32'h1FF);
      end
      cfg_expect(1, gate_reg(p, 8 * 3 + 4), 32'h155, 0, 0);
      cfg_expect(0, gate_reg(p, 8 * 3 + 4), 0, 0, 32'h155);
      cfg_expect(1, gate_reg(p, 8 * 3), 32'hCAFE_F00D, 0, 0);
      cfg_expect(0, gate_reg(p, 8 * 3 + 4), 0, 0, 32'h155);
      cfg_expect(0, gate_reg(p, 8 * 3), 0, 0, 32'hCAFE_F00D);
    end
    // offsets that hold no register
    for (int p = 0; p < NumPorts; p++) begin
      cfg_expect(0, port_reg(p, 32'h04C), 0, 1, 0);
      cfg_expect(1, port_reg(p, 32'h07C), 1, 1, 0);
      cfg_expect(0, port_reg(p, 32'h118), 0, 1, 0);
      cfg_expect(1, port_reg(p, 32'h11C), 1, 1, 0);
      cfg_expect(0, port_reg(p, 32'h130), 0, 1, 0);
      cfg_expect(1, port_reg(p, 32'h3FC), 1, 1, 0);
      cfg_expect(0, gate_reg(p, 32'h200), 0, 1, 0);
      cfg_expect(1, gate_reg(p, 32'h3FC), 1, 1, 0);
      cfg_expect(0, gate_reg(p, 32'h600), 0, 1, 0);
      cfg_expect(1, gate_reg(p, 32'h7FC), 1, 1, 0);
    end
    if (NumPorts < 64) cfg_expect(0, port_reg(NumPorts, OffPreempt), 0, 1, 0);
    if (NumPorts < 32) cfg_expect(0, gate_reg(NumPorts, 0), 0, 1, 0);
    // writes that answered err changed nothing
    for (int p = 0; p < NumPorts; p++) begin
      cfg_expect(0, port_reg(p, OffPreempt), 0, 0, (p * 37) & 8'hFF);
      cfg_expect(1, port_reg(p, OffPreempt), 0, 0, 0);
      cfg_expect(0, port_reg(p, OffAdminCycle), 0, 0, 1024);
      cfg_expect(0, port_reg(p, OffAdminLen), 0, 0, 64);
    end
    // a change locks the administrative list until it completes, and a
    // second request in that time has no effect
    for (int p = 0; p < NumPorts; p++) begin
      admin[p].start = 0;
      admin[p].cycle = 2048;
      admin[p].len = 2;
      admin[p].interval[0] = 1000;
      admin[p].gates[0] = 8'h0F;
      admin[p].hold[0] = 0;
      admin[p].interval[1] = 1000;
      admin[p].gates[1] = 8'hF0;
      admin[p].hold[1] = 1;
      write_admin(p);
      cfg_expect(1, port_reg(p, OffGateCtrl), 3, 0, 0);
      cfg_read(port_reg(p, OffGateCtrl), value);
      if (value != 3) fail($sformatf("GATE_CTRL 0x%08x while pending, want 3", value));
      cfg_expect(1, port_reg(p, OffAdminBaseLo), 5, 1, 0);
      cfg_expect(1, port_reg(p, OffAdminBaseHi), 5, 1, 0);
      cfg_expect(1, port_reg(p, OffAdminCycle), 5000, 1, 0);
      cfg_expect(1, port_reg(p, OffAdminLen), 1, 1, 0);
      cfg_expect(1, gate_reg(p, 0), 5, 1, 0);
      cfg_expect(1, gate_reg(p, 4), 5, 1, 0);
      cfg_expect(1, port_reg(p, OffGateCtrl), 3, 0, 0);
      cfg_expect(0, gate_reg(p, 0), 0, 0, 1000);
      wait_settled(p);
      cfg_expect(0, port_reg(p, OffGateCtrl), 0, 0, 1);
      cfg_expect(0, port_reg(p, OffOperCycle), 0, 0, 2048);
      cfg_expect(0, port_reg(p, OffOperLen), 0, 0, 2);
      cfg_expect(0, port_reg(p, OffOperBaseLo), 0, 0, 0);
      cfg_expect(0, gate_reg(p, OffOperList), 0, 0, 1000);
      cfg_expect(0, gate_reg(p, OffOperList + 12), 0, 0, 32'h1F0);
      cfg_expect(0, gate_reg(p, 12), 0, 0, 32'h1F0);
      cfg_read(port_reg(p, OffGateStatus), value);
      if (value[0] != 1 || value[1] != 0) fail($sformatf("GATE_STATUS 0x%08x", value));
      // disabling keeps the operational registers and opens every gate
      cfg_expect(1, port_reg(p, OffGateCtrl), 0, 0, 0);
      cfg_expect(0, port_reg(p, OffGateStatus), 0, 0, 32'h00FF_0000);
      cfg_expect(0, port_reg(p, OffOperCycle), 0, 0, 2048);
    end
  endtask

  // Dequeue rule with every gate open: each class on its own
  task automatic test_priority();
    traffic = 0;
    repeat (4) @(negedge clk);
    // every queue of port 0 holds one frame, all express
    for (int q = 0; q < NumQueues; q++) q_len[0][q].push_back(100);
    repeat (200) @(negedge clk);
    if (n_deq[0] != NumQueues)
      fail($sformatf("%0d express dequeues, want %0d", n_deq[0], NumQueues));
    if (n_top_queue == 0) fail("queue 7 never chosen first");
    // queues 4..7 preemptable: the preemptable class starts beside the
    // express class as soon as its own reader is free
    cfg_expect(1, port_reg(0, OffPreempt), 32'hF0, 0, 0);
    for (int q = 0; q < NumQueues; q++) begin
      q_len[0][q].push_back(100);
      q_len[0][q].push_back(100);
    end
    repeat (300) @(negedge clk);
    if (n_deq[1] != 8) fail($sformatf("%0d preemptable dequeues, want 8", n_deq[1]));
    if (n_deq[0] != NumQueues + 8) fail("express dequeues missing");
    if (n_pre_beside_express == 0)
      fail("the preemptable class never selected while express frames waited");
  endtask

  task automatic test_random();
    traffic = 1;
    check_gates_on = 1;
    // Offered load changes with every preemption write, and the queues are
    // capped, so that the express class drains at times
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
          cfg_expect(1, port_reg(p, OffPreempt), $urandom, 0, 0);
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
    if (n_pre_beside_express == 0) fail("the class rule was never exercised");
  endtask

  // Random lists on every port with traffic, changes in mid-traffic, and
  // the occasional disable
  task automatic test_gates();
    traffic = 1;
    check_gates_on = 1;
    enqueue_pct = 4;
    queue_cap = 3;
    idle_pct = 10;
    low_free_pct = 5;
    len_min = 40;
    len_max = 1500;
    for (int p = 0; p < NumPorts; p++) begin
      cfg_expect(1, port_reg(p, OffPreempt), $urandom, 0, 0);
      cfg_expect(1, port_reg(p, OffLatency), $urandom_range(200, 0), 0, 0);
      cfg_expect(1, port_reg(p, OffHold), $urandom_range(250, 0), 0, 0);
    end
    fork
      begin
        for (int i = 0; i < 6 * NumPorts; i++) begin
          int p = $urandom % NumPorts;
          random_list(p, ($urandom_range(3, 0) == 0) ? 64 : 8, 1, '0);
          if (dut.port_pending[p]) wait_settled(p);
          write_admin(p);
          cfg_expect(1, port_reg(p, OffGateCtrl), 3, 0, 0);
          if ($urandom_range(5, 0) == 0) begin
            repeat ($urandom_range(3000, 100)) @(negedge clk);
            cfg_expect(1, port_reg(p, OffGateCtrl), 0, 0, 0);
          end
          if ($urandom_range(3, 0) == 0) begin
            cfg_expect(1, port_reg(p, OffHold), $urandom_range(250, 0), 0, 0);
          end
          repeat (GateCycles / (6 * NumPorts)) @(negedge clk);
        end
      end
      begin
        repeat (GateCycles) @(negedge clk);
      end
    join
    traffic = 0;
    $display("gates: %0d changes (%0d refused), %0d gate changes, %0d hold rises, %0d hold cycles",
             n_changes, n_refused_changes, n_gate_changes, n_hold_rises, n_hold_cycles);
    $display("gates: %0d express and %0d preemptable dequeues, %0d fit refusals, %0d uncertain",
             n_deq[0], n_deq[1], n_fit_blocked, n_fit_uncertain);
    if (n_changes < 2 * NumPorts) fail("too few list changes");
    if (n_hold_rises == 0) fail("hold never raised");
    if (n_fit_blocked == 0) fail("the fit check never held a frame back");
    if (n_held_back == 0) fail("hold never kept a preemptable frame back");
    if (n_deq[0] < 100 || n_deq[1] < 100) fail("too few dequeues in the gate run");
  endtask

  // An administrative list replaces the running one in mid-traffic; the
  // model check at every cycle sees that no state outside the two lists shows
  task automatic test_swap();
    logic [31:0] value;
    int          seen_first[NumPorts];
    traffic = 1;
    check_gates_on = 1;
    enqueue_pct = 5;
    queue_cap = 3;
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < NumPorts; p++) begin
        admin[p].len   = 4;
        admin[p].cycle = 2400 + 100 * round;
        for (int e = 0; e < 4; e++) begin
          admin[p].interval[e] = 600;
          admin[p].gates[e] = 8'(1 << (2 * e + (round % 2)));
          admin[p].hold[e] = (e == 3);
        end
        admin[p].start = time_now.ns + 20000 + 37 * p;
        write_admin(p);
        cfg_expect(1, port_reg(p, OffGateCtrl), 3, 0, 0);
        cfg_read(port_reg(p, OffGateStatus), value);
        if (!value[1]) fail($sformatf("port %0d: change not pending", p));
      end
      for (int p = 0; p < NumPorts; p++) begin
        wait_settled(p);
        cfg_expect(0, port_reg(p, OffOperCycle), 0, 0, 2400 + 100 * round);
        cfg_expect(0, port_reg(p, OffOperBaseLo), 0, 0, admin[p].start[31:0]);
        cfg_expect(0, port_reg(p, OffOperBaseHi), 0, 0, admin[p].start[63:32]);
        for (int e = 0; e < 4; e++) begin
          cfg_expect(0, gate_reg(p, OffOperList + 8 * e + 4), 0, 0, {
                     23'b0, admin[p].hold[e], admin[p].gates[e]});
          cfg_expect(0, gate_reg(p, 8 * e + 4), 0, 0, {23'b0, admin[p].hold[e], admin[p].gates[e]});
        end
      end
      repeat (3000) @(negedge clk);
    end
    traffic = 0;
    $display("swap: %0d changes, %0d gate changes, %0d hold rises", n_changes, n_gate_changes,
             n_hold_rises);
    if (n_changes != 4 * NumPorts) fail("changes missing");
  endtask

  // Hold rises HOLD_ADVANCE ahead of the first hold entry and drops when an
  // entry without it begins; measured on port 0
  task automatic test_hold();
    longint unsigned rise       [$];
    longint unsigned fall       [$];
    longint unsigned hold_start;
    longint unsigned hold_stop;
    bit              prev = 0;
    traffic = 0;
    check_gates_on = 1;
    cfg_expect(1, port_reg(0, OffHold), 300, 0, 0);
    admin[0].len = 5;
    admin[0].cycle = 6000;
    admin[0].interval[0] = 2000;
    admin[0].interval[1] = 1000;
    admin[0].interval[2] = 500;
    admin[0].interval[3] = 1500;
    admin[0].interval[4] = 1000;
    admin[0].gates = '{default: 8'hFF};
    admin[0].hold = '{default: 0};
    admin[0].hold[1] = 1;
    admin[0].hold[2] = 1;
    admin[0].start = 0;
    write_admin(0);
    cfg_expect(1, port_reg(0, OffGateCtrl), 3, 0, 0);
    wait_settled(0);
    for (int i = 0; i < 20000; i++) begin
      @(negedge clk);
      if (hold[0] && !prev) rise.push_back(time_now.ns);
      if (!hold[0] && prev) fall.push_back(time_now.ns);
      prev = hold[0];
    end
    if (rise.size() < 3 || rise.size() != fall.size() && rise.size() != fall.size() + 1)
      fail($sformatf("hold rose %0d and fell %0d times", rise.size(), fall.size()));
    foreach (fall[i]) begin
      entry_t e;
      longint signed early;
      longint signed late;
      e = entry_at(0, rise[i] - 20);
      hold_start = e.stop;
      e = entry_at(0, hold_start);
      if (!e.hold || e.index != 1) fail("hold rose ahead of the wrong entry");
      early = longint'(hold_start) - 300 - longint'(rise[i]);
      e = entry_at(0, fall[i] - 20);
      hold_stop = e.stop;
      late = longint'(fall[i]) - longint'(hold_stop);
      if (early > 0 || early < -20) fail($sformatf("hold rose %0d ns after its time", -early));
      if (late < 0 || late > 20) fail($sformatf("hold fell %0d ns after its time", late));
      if (i == 0) $display("hold: rose %0d ns late, fell %0d ns late", -early, late);
    end
  endtask

  // A port without a schedule, and one whose express gates are open in every
  // entry, both carry preemptable traffic and never hold
  task automatic test_r2();
    int pre_before[NumPorts];
    traffic = 1;
    check_gates_on = 1;
    enqueue_pct = 6;
    queue_cap = 4;
    idle_pct = 10;
    for (int p = 0; p < NumPorts; p++) begin
      cfg_expect(1, port_reg(p, OffPreempt), 32'h0F, 0, 0);
      cfg_expect(1, port_reg(p, OffHold), 200, 0, 0);
      cfg_expect(1, port_reg(p, OffLatency), 50, 0, 0);
    end
    for (int p = 1; p < NumPorts; p += 2) begin
      random_list(p, 8, 0, 8'hF0);
      admin[p].start = 0;
      write_admin(p);
      cfg_expect(1, port_reg(p, OffGateCtrl), 3, 0, 0);
    end
    for (int p = 0; p < NumPorts; p++) pre_before[p] = n_deq_port[p][ClassPreempt];
    repeat (30000) @(negedge clk);
    traffic = 0;
    for (int p = 0; p < NumPorts; p++) begin
      int got;
      got = n_deq_port[p][ClassPreempt] - pre_before[p];
      if (got < 50) fail($sformatf("port %0d: only %0d preemptable dequeues", p, got));
    end
    if (n_hold_cycles != 0) fail("hold raised without a hold entry");
  endtask

  // An express frame is dequeued only when it ends before its gate closes
  task automatic test_fit();
    traffic = 0;
    check_gates_on = 1;
    idle_pct = 0;
    cfg_expect(1, port_reg(0, OffPreempt), 0, 0, 0);
    cfg_expect(1, port_reg(0, OffLatency), 100, 0, 0);
    admin[0].len = 3;
    admin[0].cycle = 5000;
    admin[0].interval[0] = 3000;
    admin[0].gates[0] = 8'h80;
    admin[0].hold[0] = 0;
    admin[0].interval[1] = 800;
    admin[0].gates[1] = 8'h81;
    admin[0].hold[1] = 0;
    admin[0].interval[2] = 1200;
    admin[0].gates[2] = 8'h01;
    admin[0].hold[2] = 0;
    admin[0].start = 0;
    write_admin(0);
    cfg_expect(1, port_reg(0, OffGateCtrl), 3, 0, 0);
    wait_settled(0);
    // queue 7 always holds frames of 1000 bytes, 824 ns on the wire
    for (int i = 0; i < 40000; i++) begin
      @(negedge clk);
      while (q_len[0][7].size() < 2) q_len[0][7].push_back(1000);
      while (q_len[0][0].size() < 2) q_len[0][0].push_back($urandom_range(1500, 60));
    end
    $display("fit: %0d refusals, %0d uncertain, %0d express dequeues", n_fit_blocked,
             n_fit_uncertain, n_deq[0]);
    if (n_fit_blocked == 0) fail("no frame was held back by its gate close");
    if (n_deq[0] < 100) fail("too few express dequeues");
  endtask

  // A step of the core time forward and back: the engine restarts its list at
  // the first cycle start after the step and follows the schedule again
  task automatic test_step();
    logic            [31:0] value;
    longint unsigned        longest = 0;
    traffic = 1;
    check_gates_on = 1;
    enqueue_pct = 4;
    queue_cap = 3;
    for (int p = 0; p < NumPorts; p++) begin
      cfg_expect(1, port_reg(p, OffHold), $urandom_range(250, 0), 0, 0);
      random_list(p, 8, 1, '0);
      write_admin(p);
      cfg_expect(1, port_reg(p, OffGateCtrl), 3, 0, 0);
      if (admin[p].cycle > longest) longest = admin[p].cycle;
    end
    for (int p = 0; p < NumPorts; p++) wait_settled(p);
    repeat (2000) @(negedge clk);
    for (int step = 0; step < 4; step++) begin
      // forward by several cycles, or back
      check_gates_on = 0;
      if (step % 2 == 0) time_start += 50 * longest + $urandom_range(999, 0);
      else time_start -= 30 * longest + $urandom_range(999, 0);
      // the restart waits for the first cycle start after the lead
      repeat (int'((longest + ChangeLeadNs + 200) * 2 / 5) + 200) @(negedge clk);
      check_gates_on = 1;
      repeat (4000) @(negedge clk);
      for (int p = 0; p < NumPorts; p++) begin
        cfg_read(port_reg(p, OffGateStatus), value);
        if (value[1:0] != 2'b01)
          fail($sformatf("port %0d: GATE_STATUS 0x%08x after a step", p, value));
      end
    end
    traffic = 0;
    $display("step: %0d restarts, %0d gate changes, %0d hold rises", n_restarts, n_gate_changes,
             n_hold_rises);
    if (n_restarts < 4 * NumPorts) fail($sformatf("%0d restarts for 4 steps", n_restarts));
  endtask

  // ===========================================================================
  // Directed gate-list cases on port 0
  // ===========================================================================

  // Writes a list to port p, requests it and waits until it is in force
  task automatic run_list(int p, longint unsigned base, longint unsigned cycle_ns,
                          longint unsigned interval[$], bit [7:0] gates[$], bit holds[$]);
    admin[p].start = base;
    admin[p].cycle = cycle_ns;
    admin[p].len   = interval.size();
    foreach (interval[e]) begin
      admin[p].interval[e] = interval[e];
      admin[p].gates[e]    = gates[e];
      admin[p].hold[e]     = holds[e];
    end
    write_admin(p);
    cfg_expect(1, port_reg(p, OffGateCtrl), 3, 0, 0);
    wait_settled(p);
  endtask

  // First cycle start of the newest schedule of port p at or after t
  function automatic longint unsigned cycle_start_after(int p, longint unsigned t);
    sched_t          s;
    longint unsigned n;
    s = segs[p][$];
    if (t <= s.start) return s.start;
    n = (t - s.start + s.cycle - 1) / s.cycle;
    return s.start + n * s.cycle;
  endfunction

  task automatic wait_until_ns(longint unsigned t);
    while (time_now.ns < t) @(negedge clk);
  endtask

  function automatic longint unsigned need_ns(int len);
    return (4 * wire_bytes(len) + 4) / 5;
  endfunction

  // Queues one frame on port 0 and returns the place of its dequeue in the log
  function automatic int enqueue(int q, int len);
    q_len[0][q].push_back(len);
    return deq_log.size();
  endfunction

  // The frames of queue q dequeued from log place mark on must be exactly
  // count, all at or after lo and at or before hi
  function automatic void expect_deqs(int mark, int q, int count, longint unsigned lo,
                                      longint unsigned hi, string what);
    int seen = 0;
    for (int i = mark; i < deq_log.size(); i++) begin
      if (deq_log[i].queue != q) continue;
      seen++;
      if (deq_log[i].t < lo || deq_log[i].t > hi) begin
        fail($sformatf("%s: frame of %0d bytes dequeued at %0d ns, expected from %0d to %0d ns",
                       what, deq_log[i].len, deq_log[i].t, lo, hi));
      end
    end
    if (seen != count) fail($sformatf("%s: %0d dequeues, expected %0d", what, seen, count));
  endfunction

  // Ten 110 ns entries with the queue open in entries 0 to 8 and shut in 9
  // (case of the fit check), then a close in the next cycle, a gate open in
  // every entry and a pending change
  task automatic test_close();
    localparam int Q = 3;
    localparam longint unsigned Slack = 50;
    longint unsigned iv  [$];
    bit        [7:0] g   [$];
    bit              h   [$];
    longint unsigned cs;
    longint unsigned base;
    int              mark;
    traffic = 0;
    check_gates_on = 1;
    idle_pct = 0;
    low_free_pct = 0;
    cfg_expect(1, port_reg(0, OffPreempt), 0, 0, 0);
    cfg_expect(1, port_reg(0, OffLatency), 0, 0, 0);

    // One frame of 600 bytes (504 ns) and three of 64 leave in the open span
    for (int e = 0; e < 10; e++) begin
      iv.push_back(110);
      g.push_back((e < 9) ? 8'h08 : 8'h00);
      h.push_back(0);
    end
    run_list(0, 0, 1100, iv, g, h);
    cs = cycle_start_after(0, time_now.ns + 300);
    wait_until_ns(cs + 10);
    mark = enqueue(Q, 600);
    void'(enqueue(Q, 64));
    void'(enqueue(Q, 64));
    void'(enqueue(Q, 64));
    wait_until_ns(cs + 1100);
    expect_deqs(mark, Q, 4, cs + 10, cs + 990 - need_ns(64), "four frames in 990 ns");

    // A frame that cannot end before the close waits for the next opening
    wait_until_ns(cs + 2200 + 560);
    mark = enqueue(Q, 600);
    wait_until_ns(cs + 3300 + 200);
    expect_deqs(mark, Q, 1, cs + 3300, cs + 3300 + Slack, "frame after the close");

    // Queue open from entry 5 to entry 2 of the next cycle
    for (int e = 0; e < 10; e++) g[e] = (e == 3 || e == 4) ? 8'h00 : 8'h08;
    run_list(0, 0, 1100, iv, g, h);
    cs = cycle_start_after(0, time_now.ns + 300);
    wait_until_ns(cs + 780);
    mark = enqueue(Q, 600);
    wait_until_ns(cs + 1100);
    expect_deqs(mark, Q, 1, cs + 780, cs + 780 + Slack, "close in the next cycle");
    wait_until_ns(cs + 2200 + 1000);
    mark = enqueue(Q, 600);
    wait_until_ns(cs + 3300 + 700);
    expect_deqs(mark, Q, 1, cs + 3300 + 550, cs + 3300 + 550 + Slack, "wait across the cycle end");

    // Open in every entry: a frame longer than the cycle leaves at once
    for (int e = 0; e < 10; e++) g[e] = (e % 2 == 0) ? 8'h28 : 8'h08;
    run_list(0, 0, 1100, iv, g, h);
    cs = cycle_start_after(0, time_now.ns + 300);
    wait_until_ns(cs + 390);
    mark = enqueue(Q, 1500);
    wait_until_ns(cs + 1100 + 400);
    expect_deqs(mark, Q, 1, cs + 390, cs + 390 + Slack, "gate open in every entry");

    // Two long entries open, then a change at base: a frame that would
    // cross the change time waits for it although the new list keeps the
    // gate open
    iv.delete();
    g.delete();
    h.delete();
    iv = '{550, 550};
    g = '{8'h28, 8'h08};
    h = '{0, 0};
    run_list(0, 0, 1100, iv, g, h);
    base = time_now.ns + 4000;
    admin[0].start = base;
    admin[0].cycle = 3000;
    admin[0].len = 2;
    admin[0].interval[0] = 2000;
    admin[0].gates[0] = 8'h08;
    admin[0].hold[0] = 0;
    admin[0].interval[1] = 1000;
    admin[0].gates[1] = 8'h00;
    admin[0].hold[1] = 0;
    write_admin(0);
    cfg_expect(1, port_reg(0, OffGateCtrl), 3, 0, 0);
    if (segs[0][$].start != base) fail("change time is not the base");
    wait_until_ns(base - 1000);
    mark = enqueue(Q, 1000);
    wait_until_ns(base - 700);
    expect_deqs(mark, Q, 1, base - 1000, base - 1000 + Slack, "frame before the change");
    mark = enqueue(Q, 1000);
    wait_until_ns(base + 300);
    expect_deqs(mark, Q, 1, base, base + Slack, "frame across the change");
    wait_settled(0);
    repeat (200) @(negedge clk);
    $display("close: %0d express dequeues, %0d fit refusals, %0d uncertain", n_deq[0],
             n_fit_blocked, n_fit_uncertain);
  endtask

  // Cycle of 1,024 ns with entries 200 ns shut, 900 ns open and 100 ns shut
  // for queue 7. The last entry starts past the cycle end and never runs, so
  // the gate closes at the cycle end. Then a last entry that ends before the
  // cycle end keeps its gates open up to it.
  task automatic test_close_cut();
    localparam int Q = 7;
    localparam longint unsigned Slack = 50;
    localparam int Len = 158;
    longint unsigned iv  [$];
    bit        [7:0] g   [$];
    bit              h   [$];
    longint unsigned cs;
    int              mark;
    traffic = 0;
    check_gates_on = 1;
    idle_pct = 0;
    low_free_pct = 0;
    cfg_expect(1, port_reg(0, OffPreempt), 0, 0, 0);
    cfg_expect(1, port_reg(0, OffLatency), 0, 0, 0);
    if (need_ns(Len) <= 124 || need_ns(Len) >= 200) fail("frame length does not suit the case");

    // Entry past the cycle end
    iv = '{200, 900, 100};
    g = '{8'h00, 8'h80, 8'h00};
    h = '{0, 0, 0};
    run_list(0, 0, 1024, iv, g, h);
    cs = cycle_start_after(0, time_now.ns + 300);
    wait_until_ns(cs + 700);
    mark = enqueue(Q, Len);
    wait_until_ns(cs + 900);
    expect_deqs(mark, Q, 1, cs + 700, cs + 700 + Slack, "frame before the cut close");
    mark = enqueue(Q, Len);
    wait_until_ns(cs + 1024 + 400);
    expect_deqs(mark, Q, 1, cs + 1024 + 200, cs + 1024 + 200 + Slack, "frame across the cut close");
    wait_until_ns(cs + 2048 + 900);
    mark = enqueue(Q, 64);
    wait_until_ns(cs + 2048 + 950);
    expect_deqs(mark, Q, 1, cs + 2048 + 900, cs + 2048 + 900 + Slack, "short frame before the cut");
    wait_until_ns(cs + 2048 + 960);
    mark = enqueue(Q, 64);
    wait_until_ns(cs + 3072 + 400);
    expect_deqs(mark, Q, 1, cs + 3072 + 200, cs + 3072 + 200 + Slack, "short frame across the cut");

    // Last entry ending before the cycle end
    iv = '{200, 500};
    g = '{8'h00, 8'h80};
    h = '{0, 0};
    run_list(0, 0, 1024, iv, g, h);
    cs = cycle_start_after(0, time_now.ns + 300);
    wait_until_ns(cs + 750);
    mark = enqueue(Q, Len);
    wait_until_ns(cs + 1000);
    expect_deqs(mark, Q, 1, cs + 750, cs + 750 + Slack, "frame after the last entry's length");
    wait_until_ns(cs + 1024 + 900);
    mark = enqueue(Q, Len);
    wait_until_ns(cs + 2048 + 400);
    expect_deqs(mark, Q, 1, cs + 2048 + 200, cs + 2048 + 200 + Slack,
                "frame across the extended close");
    wait_settled(0);
    repeat (200) @(negedge clk);
    $display("close_cut: %0d express dequeues, %0d fit refusals, %0d uncertain", n_deq[0],
             n_fit_blocked, n_fit_uncertain);
  endtask

  // Steps the time by amount at a phase of entry 0 of port 0 (two entries of
  // 600 ns, 0x0F, then 0xF0 with hold). Gates and hold stay as they were
  // until the list restarts at the first cycle start after the step plus
  // 512 ns.
  task automatic step_and_hold(longint unsigned phase, longint unsigned amount, string what);
    longint unsigned cs;
    longint unsigned t_new;
    longint unsigned restart;
    int              n_checked = 0;
    cs = cycle_start_after(0, time_now.ns + 100);
    wait_until_ns(cs + phase);
    check_gates_on = 0;
    time_start += amount;
    @(negedge clk);
    t_new   = time_now.ns;
    restart = cycle_start_after(0, t_new + ChangeLeadNs);
    if (cycle_start_after(0, t_new + ChangeLeadNs + 40) != restart)
      fail($sformatf("%s: restart time not settled by the test", what));
    fork
      begin
        logic [31:0] status;
        wait_until_ns(t_new + 100);
        cfg_read(port_reg(0, OffGateStatus), status);
        if (status != 32'h000F_0001)
          fail($sformatf("%s: GATE_STATUS 0x%08x after the step, want 0x000F0001", what, status));
      end
      begin
        // entry 0 of the restarted list keeps the same gates, and hold may
        // rise no earlier than HOLD_ADVANCE before its entry 1
        while (time_now.ns < restart + 500) begin
          if (dut_gates[0] != 8'h0F || hold[0] !== 1'b0) begin
            fail($sformatf("%s: at %0d ns gates %02h hold %0d, restart at %0d ns", what,
                           time_now.ns, dut_gates[0], hold[0], restart));
          end
          n_checked++;
          @(negedge clk);
        end
      end
    join
    check_gates_on = 1;
    repeat (3000) @(negedge clk);
    $display("%s: held %0d cycles until the restart at %0d ns", what, n_checked, restart);
  endtask

  // A forward step and a jump too large for the window's arithmetic
  task automatic test_step_hold();
    longint unsigned iv[$];
    bit        [7:0] g [$];
    bit              h [$];
    traffic = 0;
    check_gates_on = 1;
    iv = '{600, 600};
    g  = '{8'h0F, 8'hF0};
    h  = '{0, 1};
    cfg_expect(1, port_reg(0, OffHold), 50, 0, 0);
    run_list(0, 0, 1200, iv, g, h);
    repeat (1000) @(negedge clk);
    // the jump leaves the window's arithmetic where it was, and comes where
    // hold would look ahead to entry 1
    step_and_hold(100, 64'd50_000, "forward step");
    step_and_hold(520, 64'd1 << 35, "jump");
  endtask

  // Hold of port 0 as seen on the output, every change with its time
  typedef struct {
    realtime t;
    logic    value;
  } hold_rec_t;

  hold_rec_t hold_log[$];

  always @(hold[0]) hold_log.push_back('{t: $realtime, value: hold[0]});

  // GATE_CTRL[0] is cleared at each of 24 edges around the rise of hold
  // ahead of an entry with its hold bit. Hold must drop at the edge of the
  // write and never rise after it, not even for no time.
  task automatic test_hold_drop();
    longint unsigned iv        [$];
    bit        [7:0] g         [$];
    bit              h         [$];
    longint unsigned cs;
    realtime         accepted;
    int              rose_before = 0;
    int              quiet_before = 0;
    traffic = 0;
    check_gates_on = 1;
    iv = '{500, 524};
    g  = '{8'h0F, 8'hF0};
    h  = '{0, 1};
    cfg_expect(1, port_reg(0, OffHold), 100, 0, 0);
    run_list(0, 0, 1024, iv, g, h);
    for (int k = 0; k < 24; k++) begin
      bit rose = 0;
      if (k > 0) begin
        cfg_expect(1, port_reg(0, OffGateCtrl), 3, 0, 0);
        wait_settled(0);
      end
      cs = cycle_start_after(0, time_now.ns + 200);
      wait_until_ns(cs + 500 - 100 - 30);
      repeat (k) @(negedge clk);
      hold_log.delete();
      rose = hold[0];
      // the write is driven at the next falling edge and taken at the rising
      // edge after it
      fork
        cfg_expect(1, port_reg(0, OffGateCtrl), 0, 0, 0);
        begin
          @(negedge clk);
          @(posedge clk);
          accepted = $realtime;
        end
      join
      repeat (20) @(negedge clk);
      foreach (hold_log[i]) begin
        if (hold_log[i].t >= accepted && hold_log[i].value !== 1'b0) begin
          fail($sformatf("trial %0d: hold rose at %0.3f ns, enable cleared at %0.3f ns", k,
                         hold_log[i].t, accepted));
        end
        if (i > 0 && hold_log[i].t == hold_log[i-1].t) begin
          fail($sformatf("trial %0d: hold changed twice at %0.3f ns", k, hold_log[i].t));
        end
        if (hold_log[i].t < accepted && hold_log[i].value === 1'b1) rose = 1;
      end
      if (hold[0] !== 1'b0) fail($sformatf("trial %0d: hold high after the disable", k));
      if (rose) rose_before++;
      else quiet_before++;
    end
    $display("hold_drop: hold raised before the write in %0d trials, not in %0d", rose_before,
             quiet_before);
    if (rose_before == 0 || quiet_before == 0) fail("the writes did not straddle the rise of hold");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";
    cfg_req = '0;
    time_now = '0;
    time_now.ns = time_start;
    port_up = '1;
    rd_start_valid = '0;
    rd_idle = '1;
    for (int p = 0; p < NumPorts; p++) begin
      q_nonempty[p] = '0;
      nonempty_prev[p] = '0;
      rd_start[p] = '0;
      model_preempt[p] = '0;
      model_enable[p] = 0;
      model_hold_adv[p] = 0;
      hold_adv_old[p] = 0;
      hold_adv_edge[p] = -100;
      model_latency[p] = 0;
      cache_clear(p);
      cache_next[p] = 0;
      exp_must[p] = 0;
      last_gates[p] = '1;
      last_hold[p] = 0;
      last_start_valid[p] = 0;
      last_start[p] = '0;
      last_up[p] = 1;
      n_deq_port[p][0] = 0;
      n_deq_port[p][1] = 0;
      for (int c = 0; c < NumClasses; c++) begin
        exp_may[p][c] = 0;
        exp_set[p][c] = '0;
      end
      for (int q = 0; q < NumQueues; q++) begin
        q_head_len[p][q] = '0;
        len_prev[p][q]   = 0;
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
    end
    for (int c = 0; c < NumClasses; c++) n_deq[c] = 0;
    n_both = 0;
    n_blocked_idle = 0;
    n_blocked_free = 0;
    n_blocked_flight = 0;
    n_down_with_work = 0;
    n_top_queue = 0;
    n_pre_beside_express = 0;
    n_held_back = 0;
    n_fit_blocked = 0;
    n_fit_uncertain = 0;

    // The reset falls after time zero, so that every flop sees its edge
    #0.5 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (test == "all" || test == "registers") test_registers();
    if (test == "all" || test == "priority") test_priority();
    if (test == "all" || test == "random") test_random();
    if (test == "all" || test == "gates") test_gates();
    if (test == "swap") test_swap();
    if (test == "hold") test_hold();
    if (test == "r2") test_r2();
    if (test == "fit") test_fit();
    if (test == "step") test_step();
    if (test == "order") test_order();
    if (test == "close") test_close();
    if (test == "close_cut") test_close_cut();
    if (test == "step_hold") test_step_hold();
    if (test == "hold_drop") test_hold_drop();
    if (test == "cut_place") test_cut_place();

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

  // ===========================================================================
  // Frames of a class on their way to the line
  // ===========================================================================

  // Each class keeps its dequeued frames in order until the port counts them
  // as sent, some cycles after their read start. A queue moved to the other
  // class by QUEUE_PREEMPT must wait there until its frames of the old class
  // have been sent. A send frees the queue within SendSettleEdges edges.
  localparam int unsigned SendMaxCycles = 24;
  localparam int unsigned OutboundMax = 5;
  localparam int SendSettleEdges = 4;

  typedef struct {
    int queue;
    bit started;
    int delay;
  } outbound_t;

  outbound_t outbound        [NumCtx][$];
  int        freed_edge      [NumCtx][NumQueues] = '{default: '{default: -100}};
  int        send_quota      [NumCtx] = '{default: -1};
  int        n_class_waits = 0;
  int        n_deq_queue     [NumPorts][NumClasses][NumQueues] = '{default: '{default: '{default: 0}}};

  // 1: the other class still has a frame of the queue, 2: it sent the last
  // one so lately that the queue may still show busy
  function automatic int other_class_holds(int p, int c, int q);
    int other;
    other = ctx(p, 1 - c);
    for (int i = 0; i < outbound[other].size(); i++) if (outbound[other][i].queue == q) return 1;
    if (edge_count - freed_edge[other][q] < SendSettleEdges) return 2;
    return 0;
  endfunction

  function automatic void note_dequeue(int p, int c, int q);
    outbound_t frame;
    if (other_class_holds(p, c, q) == 1)
      fail($sformatf("port %0d: queue %0d dequeued by class %0d while the other class still has a frame of it on its way",
                     p, q, c));
    frame.queue = q;
    frame.started = 0;
    frame.delay = 0;
    outbound[ctx(p, c)].push_back(frame);
    n_deq_queue[p][c][q]++;
  endfunction

  function automatic void note_start(int p, int c);
    int x;
    x = ctx(p, c);
    for (int i = 0; i < outbound[x].size(); i++) begin
      if (!outbound[x][i].started) begin
        outbound[x][i].started = 1;
        outbound[x][i].delay = $urandom_range(SendMaxCycles, 0);
        return;
      end
    end
    fail($sformatf("port %0d: read start of class %0d without a dequeue", p, c));
  endfunction

  // A port reset loses the frames on their way and restarts the sent count
  function automatic void drop_outbound(int p);
    for (int c = 0; c < NumClasses; c++) begin
      int x;
      x = ctx(p, c);
      if (outbound[x].size() != 0 || ($urandom % 4) == 0) sent_count[x] = sl_sent_count_t'($urandom);
      outbound[x].delete();
    end
  endfunction

  function automatic bit outbound_full(int x);
    return outbound[x].size() >= OutboundMax;
  endfunction

  // Frames are sent in dequeue order, each once its own delay has passed
  function automatic void drive_sends(int p);
    for (int c = 0; c < NumClasses; c++) begin
      int x;
      x = ctx(p, c);
      for (int i = 0; i < outbound[x].size(); i++)
        if (outbound[x][i].started && outbound[x][i].delay > 0) outbound[x][i].delay--;
      if (outbound[x].size() != 0 && outbound[x][0].started && outbound[x][0].delay == 0 &&
          send_quota[x] != 0) begin
        freed_edge[x][outbound[x][0].queue] = edge_count;
        void'(outbound[x].pop_front());
        sent_count[x] = sent_count[x] + 1'b1;
        if (send_quota[x] > 0) send_quota[x]--;
      end
      for (int q = 0; q < NumQueues; q++) begin
        if (port_up[p] && q_nonempty[p][q] && model_preempt[p][q] == c &&
            other_class_holds(p, c, q) == 1)
          n_class_waits++;
      end
    end
  endfunction

  // ===========================================================================
  // Test: queue order across a change of QUEUE_PREEMPT
  // ===========================================================================

  localparam int OrderQueue = 3;
  localparam int OtherQueue = 5;
  localparam int OrderWaitCycles = 300;

  task automatic wait_dequeue(int p, int c, int q, int count, string what);
    for (int i = 0; i < 200; i++) begin
      if (n_deq_queue[p][c][q] >= count) return;
      @(negedge clk);
    end
    fail($sformatf("port %0d: %s, no dequeue of queue %0d by class %0d", p, what, q, c));
  endtask

  task automatic wait_sent(int x);
    for (int i = 0; i < 200; i++) begin
      if (outbound[x].size() == 0) return;
      @(negedge clk);
    end
    fail($sformatf("context %0d: frames still on their way", x));
  endtask

  // The queue stays away from the new class while frames of the old class are
  // on their way, and other queues of the new class are served meanwhile
  task automatic check_kept_out(int p, int c, int q, string what);
    int taken;
    int other_taken;
    taken = n_deq_queue[p][c][q];
    other_taken = n_deq_queue[p][c][OtherQueue];
    q_len[p][OtherQueue].push_back(200);
    repeat (OrderWaitCycles) @(negedge clk);
    if (n_deq_queue[p][c][q] != taken)
      fail($sformatf("port %0d: %s, queue %0d dequeued by class %0d before the old class sent its frame",
                     p, what, q, c));
    if (n_deq_queue[p][c][OtherQueue] == other_taken)
      fail($sformatf("port %0d: %s, queue %0d of the same class was not served meanwhile", p, what,
                     OtherQueue));
  endtask

  task automatic move_queue(int p, bit preemptable);
    cfg_expect(1, port_reg(p, OffPreempt),
               preemptable ? (32'h1 << OrderQueue) | (32'h1 << OtherQueue) : 32'h0, 0, 0);
  endtask

  task automatic test_order();
    int p;
    int x_e;
    int x_p;
    traffic = 0;
    check_gates_on = 1;
    idle_pct = 0;
    p = $urandom % NumPorts;
    x_e = ctx(p, ClassExpress);
    x_p = ctx(p, ClassPreempt);

    // Preemptable frame on its way, queue made express, later frame waits
    move_queue(p, 1);
    send_quota[x_p] = 0;
    q_len[p][OrderQueue].push_back(1500);
    wait_dequeue(p, ClassPreempt, OrderQueue, 1, "first frame");
    move_queue(p, 0);
    q_len[p][OrderQueue].push_back(84);
    check_kept_out(p, ClassExpress, OrderQueue, "to express");
    send_quota[x_p] = 1;
    wait_dequeue(p, ClassExpress, OrderQueue, 1, "after the preemptable frame was sent");

    // Express frame on its way, queue made preemptable, later frame waits
    send_quota[x_e] = 0;
    repeat (20) @(negedge clk);
    move_queue(p, 1);
    q_len[p][OrderQueue].push_back(84);
    check_kept_out(p, ClassPreempt, OrderQueue, "to preemptable");
    send_quota[x_e] = -1;
    wait_sent(x_e);
    wait_dequeue(p, ClassPreempt, OrderQueue, 2, "after the express frame was sent");
    send_quota[x_p] = -1;
    wait_sent(x_p);

    // Two preemptable frames on their way: the queue waits for the second
    send_quota[x_p] = 0;
    q_len[p][OrderQueue].push_back(600);
    q_len[p][OrderQueue].push_back(600);
    wait_dequeue(p, ClassPreempt, OrderQueue, 4, "two frames");
    move_queue(p, 0);
    q_len[p][OrderQueue].push_back(84);
    send_quota[x_p] = 1;
    check_kept_out(p, ClassExpress, OrderQueue, "one of two sent");
    send_quota[x_p] = 1;
    wait_sent(x_p);
    wait_dequeue(p, ClassExpress, OrderQueue, 2, "after both frames were sent");
    wait_sent(x_e);

    // A port reset while the queue waits leaves nothing stuck
    move_queue(p, 1);
    send_quota[x_p] = 0;
    q_len[p][OrderQueue].push_back(1500);
    wait_dequeue(p, ClassPreempt, OrderQueue, 5, "frame before the reset");
    move_queue(p, 0);
    q_len[p][OrderQueue].push_back(84);
    repeat (50) @(negedge clk);
    port_up[p] = 1'b0;
    repeat (12) @(negedge clk);
    port_up[p] = 1'b1;
    wait_dequeue(p, ClassExpress, OrderQueue, 3, "after the port reset");
    send_quota[x_p] = -1;
    repeat (100) @(negedge clk);

    $display("order: port %0d, %0d express and %0d preemptable dequeues of queue %0d, %0d cycles of queues held for the other class",
             p, n_deq_queue[p][ClassExpress][OrderQueue], n_deq_queue[p][ClassPreempt][OrderQueue],
             OrderQueue, n_class_waits);
  endtask

  // ===========================================================================
  // Test: where a list change cuts the running list
  // ===========================================================================

  localparam int unsigned CutCycles = 400_000;
  localparam longint unsigned CutLookNs = 7000;
  localparam longint unsigned CutWriteNs = 100;
  localparam longint unsigned RefillNs = 400;
  localparam int ShortEdges = 10;
  localparam int ProbeQueue = 7;

  // Shortest nonzero entry of the lists (+short_min=N), and whether the
  // lists have entries of zero length (+zero_entries=0 or 1)
  int short_min = 1;
  int zero_entries = 1;

  // Places of the change time in the entry it cuts
  localparam int PlaceInside = 0;
  localparam int PlaceOnEnd = 1;
  localparam int PlaceNear = 2;
  localparam int PlaceRemnant = 3;
  localparam int NumPlaces = 4;

  // Cases that every run must reach
  localparam int CaseRunning = 0;
  localparam int CaseNext = 1;
  localparam int CaseSecondNext = 2;
  localparam int CaseBeyond = 3;
  localparam int CaseOnEnd = 4;
  localparam int CaseSameCycle = 5;
  localparam int CaseRefill = 6;
  localparam int CaseShortCut = 7;
  localparam int CaseShortBefore = 8;
  localparam int CaseShortNew = 9;
  localparam int CaseSingleOld = 10;
  localparam int CaseSingleNew = 11;
  localparam int CaseHoldNone = 12;
  localparam int CaseHoldOld = 13;
  localparam int CaseHoldNew = 14;
  localparam int CaseHoldBoth = 15;
  localparam int CaseLead = 16;
  localparam int CaseFrame = 17;
  localparam int NumCutCases = 18;

  string case_names[NumCutCases] = '{
      "change time in the running entry",
      "change time in the next entry",
      "change time in the second next entry",
      "change time past the window",
      "change time on an entry end",
      "change time in the cycle of an entry end",
      "request while the window refills",
      "cut entry shorter than 40 ns",
      "entry shorter than 40 ns before the cut entry",
      "first new entry shorter than 40 ns",
      "old list of one entry",
      "new list of one entry",
      "no hold on either side",
      "hold on the cut entry only",
      "hold on the first new entry only",
      "hold on both sides",
      "change time set by the request",
      "express frame held for the change time"
  };
  int case_hits[NumCutCases] = '{default: 0};
  int place_hits[4][NumPlaces] = '{default: '{default: 0}};
  int late_hist[2][16] = '{default: '{default: 0}};
  int n_cut_trials = 0;
  int n_gate_edges = 0;
  int n_hold_edges = 0;
  int n_ambiguous = 0;
  int n_plan_moved = 0;
  int n_late_requests = 0;
  int n_hold_cut_away = 0;

  // Edge of the gate state or of hold that a change must give, with the
  // values allowed before it
  typedef struct {
    int              port;
    bit              is_hold;
    longint unsigned at;
    int              allow;
    int              next_values[3];
    int              n_next;
    int              prior[8];
    int              n_prior;
    longint unsigned last_until;
    int              edge_at;
    int              seen;
    bit              done;
  } cut_watch_t;

  cut_watch_t watches[$];

  // Express frame of ProbeQueue that must wait for the change time
  bit              probe_on    [NumPorts];
  longint unsigned probe_change[NumPorts];

  // Old entries of each port from the time of the plan on
  entry_t          cut_old     [NumPorts] [$];
  longint unsigned plan_r      [NumPorts];
  longint unsigned plan_t      [NumPorts];

  // Configuration bus shared by the ports' threads. Waiters for an urgent
  // access go first, so that a request is written within a few cycles of
  // its planned time.
  bit bus_taken = 0;
  int bus_urgent = 0;

  task automatic cut_write(int addr, logic [31:0] value, bit urgent);
    if (urgent) bus_urgent++;
    while (bus_taken || (!urgent && bus_urgent != 0)) @(posedge clk);
    bus_taken = 1;
    if (urgent) bus_urgent--;
    cfg_expect(1, addr, value, 0, 0);
    bus_taken = 0;
  endtask

  function automatic int gate_value(int index, bit [7:0] gates);
    return index * 256 + int'(gates);
  endfunction

  function automatic int entry_value(entry_t e);
    return gate_value(e.scheduled ? e.index : 0, e.gates);
  endfunction

  // Index of the first edge whose time is at or after t
  function automatic longint cycle_of(longint unsigned t);
    return longint'((2 * (t - time_start) + 4) / 5);
  endfunction

  function automatic longint unsigned entry_len(entry_t e);
    return (e.stop == NoEnd) ? NoEnd : e.stop - e.start;
  endfunction

  // Drops schedules that ended long ago
  function automatic void prune_segs(int p);
    while (segs[p].size() > 2 && segs[p][1].start + 20_000 < time_now.ns)
      void'(segs[p].pop_front());
    cache_clear(p);
  endfunction

  // ---------------------------------------------------------------------------
  // Edge checks, once per cycle
  // ---------------------------------------------------------------------------

  // Recent gate state of each port, printed with the first failures
  localparam int TraceLen = 48;
  longint unsigned trace_t   [NumPorts] [TraceLen];
  int              trace_v   [NumPorts] [TraceLen];
  int              trace_next[NumPorts];

  function automatic void cut_trace(int p);
    entry_t e;
    for (int i = 0; i < TraceLen; i++) begin
      int k;
      k = (trace_next[p] + i) % TraceLen;
      if (i == 0 || trace_v[p][k] != trace_v[p][(k + TraceLen - 1) % TraceLen])
        $display("  %0d ns: entry %0d gates %02h hold %0d", trace_t[p][k], trace_v[p][k] / 512,
                 trace_v[p][k] % 256, (trace_v[p][k] / 256) % 2);
    end
    e = entry_at(p, trace_t[p][trace_next[p]] - 100);
    for (int i = 0; i < 12 && e.stop != NoEnd; i++) begin
      $display("  model entry %0d gates %02h hold %0d %0d..%0d", e.index, e.gates, e.hold, e.start,
               e.stop);
      e = entry_at(p, e.stop);
    end
    foreach (segs[p][i]) begin
      string line;
      line = $sformatf("  seg %0d start %0d requested %0d cycle %0d:", i, segs[p][i].start,
                       segs[p][i].requested, segs[p][i].cycle);
      for (int e = 0; e < segs[p][i].len; e++)
        line = {line, $sformatf(" %0d/%02h/%0d", segs[p][i].interval[e], segs[p][i].gates[e],
                                segs[p][i].hold[e])};
      $display("%s", line);
    end
    $display("  hold advance %0d", model_hold_adv[p]);
  endfunction

  int errors_traced = 0;
  int dump_at = -1;

  function automatic void cut_observe(int m);
    longint unsigned t;
    int              errors_before;
    errors_before = errors_traced;
    errors_traced = errors;
    t = edge_time[m];
    for (int p = 0; p < NumPorts; p++) begin
      trace_t[p][trace_next[p]] = t;
      trace_v[p][trace_next[p]] = int'(dut_index[p]) * 512 + int'(hold[p]) * 256 +
          int'(dut_gates[p]);
      trace_next[p] = (trace_next[p] + 1) % TraceLen;
    end
    while (watches.size() > 0 && watches[0].done) void'(watches.pop_front());
    for (int i = 0; i < watches.size(); i++) begin
      int p;
      int v;
      bit is_next;
      bit is_prior;
      string what;
      if (watches[i].done) continue;
      p = watches[i].port;
      v = watches[i].is_hold ? int'(hold[p]) : gate_value(int'(dut_index[p]), dut_gates[p]);
      what = watches[i].is_hold ? "hold" : "gates";
      is_next = 0;
      for (int a = 0; a < watches[i].n_next; a++) if (watches[i].next_values[a] == v) is_next = 1;
      is_prior = 0;
      for (int b = 0; b < watches[i].n_prior; b++) if (watches[i].prior[b] == v) is_prior = 1;

      // never early
      if (t < watches[i].at) begin
        if (v == watches[i].next_values[0] &&
            (!watches[i].is_hold || t + 12 >= watches[i].at)) begin
          fail($sformatf("port %0d: %s %03h at %0d ns, due at the change of %0d ns", p, what, v,
                         t, watches[i].at));
          watches[i].done = 1;
        end
        continue;
      end

      // at most the allowed lateness, with no state between the old and the new
      if (watches[i].edge_at < 0) watches[i].edge_at = m;
      if (watches[i].seen < 0) begin
        if (is_next) begin
          int late;
          late = m - watches[i].edge_at;
          watches[i].seen = m;
          late_hist[watches[i].is_hold][(late > 15) ? 15 : late]++;
          if (watches[i].is_hold) n_hold_edges++;
          else n_gate_edges++;
          if (late > watches[i].allow) begin
            fail($sformatf("port %0d: %s %03h came %0d cycles after %0d ns, allowed %0d", p, what,
                           v, late, watches[i].at, watches[i].allow));
          end
        end else if (!is_prior) begin
          fail($sformatf("port %0d: %s %03h at %0d ns, neither before nor after the edge at %0d ns",
                         p, what, v, t, watches[i].at));
          watches[i].done = 1;
        end else if (m - watches[i].edge_at > watches[i].allow) begin
          fail($sformatf("port %0d: %s still %03h at %0d ns, edge to %03h due at %0d ns", p, what,
                         v, t, watches[i].next_values[0], watches[i].at));
          watches[i].done = 1;
        end
      end else if (t < watches[i].last_until) begin
        if (v != watches[i].next_values[0]) begin
          fail($sformatf("port %0d: %s %03h at %0d ns, %03h due from %0d to %0d ns", p, what, v, t,
                         watches[i].next_values[0], watches[i].at, watches[i].last_until));
          watches[i].done = 1;
        end
      end else begin
        watches[i].done = 1;
      end
    end

    // express frames held for the change time
    for (int p = 0; p < NumPorts; p++) begin
      if (!probe_on[p]) continue;
      if (deq_valid[p] === 1'b1 && deq_queue[p] == ProbeQueue) begin
        if (t < probe_change[p]) begin
          fail($sformatf("port %0d: express frame dequeued at %0d ns, past its close at %0d ns", p,
                         t, probe_change[p]));
        end else begin
          case_hits[CaseFrame]++;
        end
        probe_on[p] = 0;
      end else if (t > probe_change[p] + 1500) begin
        fail($sformatf("port %0d: express frame not dequeued after the change at %0d ns", p,
                       probe_change[p]));
        probe_on[p] = 0;
      end
    end
    if (errors != errors_before && errors <= 100 && dump_at < 0) dump_at = m + TraceLen / 2;
    if (m == dump_at) begin
      for (int p = 0; p < NumPorts; p++) begin
        $display("  port %0d:", p);
        cut_trace(p);
      end
      dump_at = -1;
    end
  endfunction

  // Watches for the change of port p at T, requested at R
  function automatic void cut_watches(int p, longint unsigned t_change, longint unsigned r);
    cut_watch_t w;
    entry_t     e;
    entry_t     first;
    bit         clash;

    // gates and entry: the cut entry ends and the new list's first entry
    // starts at the change time
    w.port = p;
    w.is_hold = 0;
    w.at = t_change;
    w.allow = LagEdges +
        (short_entry_near(p, t_change - short_reach_ns, t_change + 15) ? ShortEdges : 0);
    w.edge_at = -1;
    w.seen = -1;
    w.done = 0;
    first = entry_at(p, t_change);
    w.next_values[0] = entry_value(first);
    w.n_next = 1;
    if (entry_len(first) >= MinEntryNs) begin
      w.last_until = first.stop;
    end else begin
      // a short first entry may pass unseen
      w.last_until = 0;
      e = first;
      while (w.n_next < 3 && e.stop != NoEnd && e.stop < t_change + MinEntryNs) begin
        e = entry_at(p, e.stop);
        w.next_values[w.n_next] = entry_value(e);
        w.n_next++;
      end
    end
    // a later change ends the span that earlier watches of the port check
    foreach (watches[i]) begin
      if (watches[i].port == p && watches[i].last_until > t_change)
        watches[i].last_until = t_change;
    end
    w.n_prior = 0;
    e = entry_at(p, (t_change > 100) ? t_change - 100 : 0);
    while (e.start < t_change && w.n_prior < 8) begin
      w.prior[w.n_prior] = entry_value(e);
      w.n_prior++;
      if (e.stop >= t_change) break;
      e = entry_at(p, e.stop);
    end
    clash = 0;
    e = entry_at(p, r);
    while (e.start < t_change) begin
      if (entry_value(e) == w.next_values[0]) clash = 1;
      if (e.stop >= t_change) break;
      e = entry_at(p, e.stop);
    end
    if (clash) n_ambiguous++;
    else watches.push_back(w);

    // hold: every edge of the model near the change where hold is steady on
    // both sides
    for (longint unsigned x = t_change - 300; x < t_change + 40; x++) begin
      bit ha;
      bit hb;
      bit steady;
      ha = hold_at(p, x - 1);
      hb = hold_at(p, x);
      if (ha == hb) continue;
      steady = 1;
      for (longint unsigned y = x - 50; y < x + 40; y++) begin
        if (hold_at(p, y) != ((y < x) ? ha : hb)) begin
          steady = 0;
          break;
        end
      end
      if (!steady) continue;
      w.is_hold = 1;
      w.at = x;
      w.allow = LagEdges + (short_entry_near(p, x - short_reach_ns, x + 15) ? ShortEdges : 0);
      w.next_values[0] = hb;
      w.n_next = 1;
      w.prior[0] = ha;
      w.n_prior = 1;
      w.last_until = x + 40;
      w.edge_at = -1;
      w.seen = -1;
      w.done = 0;
      watches.push_back(w);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Lists and plans
  // ---------------------------------------------------------------------------

  function automatic longint unsigned cut_interval(bit allow_zero);
    case ($urandom_range(9, 0))
      0:             return (allow_zero && zero_entries) ? 0 : $urandom_range(39, short_min);
      1, 2:          return $urandom_range(39, short_min);
      3, 4, 5:       return $urandom_range(300, 40);
      default:       return $urandom_range(1500, 600);
    endcase
  endfunction

  // A new administrative list for port p. Entry 0's gates and the base are
  // set by the plan. With short_head the list begins with short entries, so
  // that the walker is still busy when the next request comes.
  function automatic void cut_list(int p, bit probe, bit short_head);
    longint unsigned total = 0;
    case ($urandom_range(6, 0))
      0:       admin[p].len = 1;
      1:       admin[p].len = $urandom_range(16, 9);
      default: admin[p].len = $urandom_range(8, 2);
    endcase
    if (short_head && admin[p].len < 4) admin[p].len = 4;
    for (int e = 0; e < admin[p].len; e++) begin
      admin[p].interval[e] = cut_interval(e != 0);
      if (short_head && e < 3) begin
        admin[p].interval[e] = $urandom_range(39, short_min);
        if (e != 0 && zero_entries && $urandom_range(3, 0) == 0) admin[p].interval[e] = 0;
      end
      admin[p].gates[e] = 8'($urandom) | (probe ? 8'h80 : 8'h00);
      // Section 7.2 does not say whether hold looks ahead to an entry of zero
      // length, so such an entry never has its hold bit here
      admin[p].hold[e] = ($urandom_range(4, 0) < 2) && admin[p].interval[e] != 0;
      total += admin[p].interval[e];
    end
    if (admin[p].len == 1 && $urandom_range(1, 0) == 0)
      admin[p].interval[0] = $urandom_range(39, short_min);
    case ($urandom_range(3, 0))
      0: admin[p].cycle = (total > MinCycleNs) ? total : MinCycleNs;
      1: begin
        if (total > MinCycleNs + 50) admin[p].cycle = total - $urandom_range(40, 1);
        else admin[p].cycle = MinCycleNs + $urandom_range(300, 0);
      end
      default:
      admin[p].cycle = ((total > MinCycleNs) ? total : MinCycleNs) + $urandom_range(400, 1);
    endcase
  endfunction

  // Old entries of port p from now to the horizon
  function automatic void cut_scan(int p, longint unsigned now);
    entry_t e;
    cut_old[p].delete();
    e = entry_at(p, now);
    cut_old[p].push_back(e);
    while (cut_old[p].size() < 400 && e.stop != NoEnd && e.stop < now + CutLookNs) begin
      e = entry_at(p, e.stop);
      cut_old[p].push_back(e);
    end
  endfunction

  // Chooses a change time T in the old list and a request time R such that T
  // lies slot entries after the entry running at R (slot 3: three or more).
  // With asap the earliest R of any slot is taken. Returns 0 when no entry
  // within the horizon suits.
  function automatic bit cut_plan(int p, longint unsigned earliest, int want_slot, int place,
                                  bit lead, longint unsigned new_cycle, bit asap);
    longint unsigned cand_t  [$];
    longint unsigned cand_lo [$];
    longint unsigned cand_hi [$];
    int              pick;
    for (int j = 0; j < cut_old[p].size(); j++) begin
      entry_t          e;
      longint unsigned t;
      longint unsigned len;
      int              jt;
      e   = cut_old[p][j];
      len = entry_len(e);
      if (e.stop == NoEnd) begin
        t = earliest + ChangeLeadNs + $urandom_range(1500, 20);
      end else begin
        case (place)
          PlaceOnEnd: t = e.start;
          PlaceNear: begin
            int delta;
            delta = $urandom_range(12, 1) - 7;
            if (delta >= 0) delta++;
            t = longint'(e.start) + delta;
          end
          PlaceRemnant: begin
            if (len < 2) continue;
            t = e.start + $urandom_range((len > 40) ? 39 : len - 1, 1);
          end
          default: begin
            if (len < 20) continue;
            t = e.start + $urandom_range(len - 8, 8);
          end
        endcase
      end
      if (t < earliest + ChangeLeadNs + 8) continue;
      jt = (t < e.start) ? j - 1 : j;
      for (int slot = 0; slot < 4; slot++) begin
        longint unsigned lo;
        longint unsigned hi;
        int              r;
        if (!asap && slot != want_slot) continue;
        r = jt - slot;
        if (slot == 3 && r >= 0) r = r - $urandom_range(r < 3 ? r : 3, 0);
        if (r < 0) continue;
        lo = cut_old[p][r].start + 4;
        if (lo < earliest) lo = earliest;
        hi = t - ChangeLeadNs - 4;
        if (cut_old[p][r].stop != NoEnd && cut_old[p][r].stop < hi + 4) hi = cut_old[p][r].stop - 4;
        if (lead) begin
          if (t - ChangeLeadNs - new_cycle + 20 > lo) lo = t - ChangeLeadNs - new_cycle + 20;
          if (t - ChangeLeadNs - 20 < hi) hi = t - ChangeLeadNs - 20;
        end
        if (lo > hi) continue;
        cand_t.push_back(t);
        cand_lo.push_back(lo);
        cand_hi.push_back(hi);
      end
      if (!asap && cand_t.size() >= 4) break;
    end
    if (cand_t.size() == 0) return 0;
    if (asap) begin
      pick = 0;
      foreach (cand_lo[i]) if (cand_lo[i] < cand_lo[pick]) pick = i;
      plan_r[p] = cand_lo[pick];
    end else begin
      pick = $urandom_range(cand_t.size() - 1, 0);
      plan_r[p] = cand_lo[pick] + $urandom_range(
          (cand_hi[pick] - cand_lo[pick] > 200) ? 200 : cand_hi[pick] - cand_lo[pick], 0);
    end
    plan_t[p] = cand_t[pick];
    return 1;
  endfunction

  // Counts the cases that the change at T, requested at R, reached
  function automatic void cut_classify(int p, longint unsigned t_change, longint unsigned r,
                                       longint unsigned last_change, bit lead, int old_len);
    int              jt = -1;
    int              jr = -1;
    int              slot;
    int              place;
    entry_t          cut;
    entry_t          first;
    bit              hold_old;
    foreach (cut_old[p][i]) begin
      if (cut_old[p][i].start <= t_change && t_change < cut_old[p][i].stop) jt = i;
      if (cut_old[p][i].start <= r && r < cut_old[p][i].stop) jr = i;
    end
    if (jt < 0 || jr < 0) return;
    n_cut_trials++;
    cut = cut_old[p][jt];
    slot = jt - jr;
    if (slot > 3) slot = 3;
    case_hits[CaseRunning + slot]++;

    place = PlaceInside;
    if (t_change == cut.start) begin
      place = PlaceOnEnd;
      case_hits[CaseOnEnd]++;
    end else if (cycle_of(t_change) == cycle_of(cut.start) ||
                 (cut.stop != NoEnd && cycle_of(t_change) == cycle_of(cut.stop))) begin
      place = PlaceNear;
      case_hits[CaseSameCycle]++;
    end else if (t_change - cut.start < MinEntryNs) begin
      place = PlaceRemnant;
    end
    place_hits[slot][place]++;

    if (last_change != 0 && r < last_change + RefillNs) case_hits[CaseRefill]++;
    if (entry_len(cut) < MinEntryNs || (t_change > cut.start && t_change - cut.start < MinEntryNs))
      case_hits[CaseShortCut]++;
    for (int i = jt - 2; i < jt; i++) begin
      if (i >= 0 && entry_len(cut_old[p][i]) < MinEntryNs &&
          cut_old[p][i].stop + MinEntryNs >= t_change)
        case_hits[CaseShortBefore]++;
    end
    first = entry_at(p, t_change);
    if (entry_len(first) < MinEntryNs) case_hits[CaseShortNew]++;
    if (old_len == 1) case_hits[CaseSingleOld]++;
    if (admin[p].len == 1) case_hits[CaseSingleNew]++;

    // the entry that runs up to the change time
    hold_old = entry_at(p, t_change - 1).hold;
    case ({hold_old, first.hold})
      2'b00: case_hits[CaseHoldNone]++;
      2'b10: case_hits[CaseHoldOld]++;
      2'b01: case_hits[CaseHoldNew]++;
      default: case_hits[CaseHoldBoth]++;
    endcase
    if (!cut.hold && !first.hold && jt + 1 < cut_old[p].size() && cut_old[p][jt+1].hold &&
        cut.stop < t_change + model_hold_adv[p])
      n_hold_cut_away++;
    if (lead) case_hits[CaseLead]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Trials of one port
  // ---------------------------------------------------------------------------

  task automatic cut_trials(int p, int stop_cycle);
    bit              first = 1;
    bit              asap = 0;
    bit              probe_old = 0;
    longint unsigned last_change = 0;
    while (cycle < stop_cycle) begin
      bit              lead;
      bit              probe_new;
      bit              next_asap;
      bit              found;
      int              old_len;
      longint unsigned asked;
      longint unsigned now;
      longint unsigned base;
      longint unsigned t_change;
      longint unsigned r;
      bit        [7:0] g;
      int              taken       [$];

      while (dut.port_pending[p]) @(negedge clk);
      prune_segs(p);
      old_len = (segs[p].size() > 0) ? segs[p][$].len : 0;

      // new list, all but entry 0's gates and the base
      next_asap = !first && ($urandom_range(3, 0) == 0);
      lead = !first && ($urandom_range(3, 0) == 0);
      if (asap) begin
        probe_new = probe_old;
      end else begin
        probe_new = $urandom_range(1, 0);
        cut_list(p, probe_new, next_asap);
        cut_write(port_reg(p, OffAdminCycle), admin[p].cycle[31:0], 0);
        cut_write(port_reg(p, OffAdminLen), admin[p].len, 0);
        cut_write(gate_reg(p, 0), admin[p].interval[0][31:0], 0);
        for (int e = 1; e < admin[p].len; e++) begin
          cut_write(gate_reg(p, 8 * e), admin[p].interval[e][31:0], 0);
          cut_write(gate_reg(p, 8 * e + 4), {23'b0, admin[p].hold[e], admin[p].gates[e]}, 0);
        end
      end

      // plan, falling back to a place inside the entry and then to any slot
      now = time_now.ns;
      cut_scan(p, now);
      begin
        int want_slot;
        int place;
        want_slot = $urandom_range(3, 0);
        place = $urandom_range(NumPlaces - 1, 0);
        found = cut_plan(p, now + CutWriteNs, want_slot, place, lead, admin[p].cycle, asap);
        if (!found) found = cut_plan(p, now + CutWriteNs, want_slot, PlaceInside, lead,
                                     admin[p].cycle, asap);
        if (!found) found = cut_plan(p, now + CutWriteNs, want_slot, PlaceInside, lead,
                                     admin[p].cycle, 1);
      end
      if (!found) begin
        repeat (200) @(negedge clk);
        asap = 0;
        continue;
      end
      t_change = plan_t[p];
      base = lead ? t_change - admin[p].cycle * $urandom_range(3, 1) : t_change;

      // entry 0's gates differ from every old entry's state until the change
      foreach (cut_old[p][i]) begin
        if (cut_old[p][i].start < t_change + 50) taken.push_back(entry_value(cut_old[p][i]));
      end
      do begin
        bit clash;
        g = 8'($urandom) | (probe_new ? 8'h80 : 8'h00);
        clash = 0;
        foreach (taken[i]) if (taken[i] == gate_value(0, g)) clash = 1;
        if (!clash) break;
      end while (1);
      admin[p].gates[0] = g;
      admin[p].hold[0] = ($urandom_range(4, 0) < 2);
      admin[p].start = base;
      cut_write(port_reg(p, OffAdminBaseLo), base[31:0], 1);
      cut_write(port_reg(p, OffAdminBaseHi), base[63:32], 1);
      cut_write(gate_reg(p, 4), {23'b0, admin[p].hold[0], admin[p].gates[0]}, 1);

      // request at the planned time
      if (time_now.ns + 5 > plan_r[p]) n_late_requests++;
      while (time_now.ns + 5 < plan_r[p]) @(negedge clk);
      asked = time_now.ns;
      cut_write(port_reg(p, OffGateCtrl), 3, 1);
      if (segs[p].size() == 0 || segs[p][$].requested < asked) begin
        fail($sformatf("port %0d: change request at %0d ns had no effect", p, asked));
        break;
      end
      t_change = segs[p][$].start;
      r = segs[p][$].requested;
      if (t_change != plan_t[p]) n_plan_moved++;
      if (!first) begin
        cut_classify(p, t_change, r, last_change, lead, old_len);
        cut_watches(p, t_change, r);
      end

      // an express frame that would end after the change time waits for it
      if (!first && probe_old && probe_new && $urandom_range(1, 0) == 0) begin
        longint unsigned t_enq;
        int              len;
        t_enq = t_change - $urandom_range(400, 80);
        if (t_enq < r + 30) t_enq = r + 30;
        len = 64;
        while (need_ns(len) < t_change - t_enq + 20) len += 8;
        while (time_now.ns < t_enq) @(negedge clk);
        q_len[p][ProbeQueue].push_back(len);
        probe_change[p] = t_change;
        probe_on[p] = 1;
      end

      last_change = t_change;
      probe_old = probe_new;
      asap = next_asap;
      first = 0;
      while (time_now.ns < t_change + 20) @(negedge clk);
    end
  endtask

  task automatic test_cut_place();
    int stop_cycle;
    int missing = 0;
    traffic = 0;
    check_gates_on = 1;
    idle_pct = 0;
    low_free_pct = 0;
    fit_settle_ns = 150;
    short_reach_ns = MinEntryNs;
    if (!$value$plusargs("short_min=%d", short_min)) short_min = 1;
    if (!$value$plusargs("zero_entries=%d", zero_entries)) zero_entries = 1;
    $display("cut_place: nonzero entries of %0d ns or more, entries of zero length %0s", short_min,
             zero_entries ? "included" : "left out");
    for (int p = 0; p < NumPorts; p++) begin
      probe_on[p] = 0;
      cfg_expect(1, port_reg(p, OffPreempt), 0, 0, 0);
      cfg_expect(1, port_reg(p, OffLatency), 0, 0, 0);
      // look-ahead into a new list needs HOLD_ADVANCE below 280 ns
      cfg_expect(1, port_reg(p, OffHold), ($urandom_range(3, 0) == 0) ? 0 : $urandom_range(270, 1),
                 0, 0);
      cfg_expect(1, port_reg(p, OffGateCtrl), 1, 0, 0);
    end
    repeat (20) @(negedge clk);
    cut_on = 1;
    stop_cycle = cycle + CutCycles;
    for (int p = 0; p < NumPorts; p++) begin
      automatic int port = p;
      fork
        cut_trials(port, stop_cycle);
      join_none
    end
    wait fork;
    repeat (2000) @(negedge clk);
    foreach (watches[i]) begin
      if (!watches[i].done && watches[i].seen < 0)
        fail($sformatf("port %0d: edge at %0d ns never checked", watches[i].port, watches[i].at));
    end
    cut_on = 0;

    $display("cut_place: %0d trials, %0d changes, %0d gate edges and %0d hold edges checked",
             n_cut_trials, n_changes, n_gate_edges, n_hold_edges);
    $display("cut_place: %0d watches left out as ambiguous, %0d plans moved, %0d requests late",
             n_ambiguous, n_plan_moved, n_late_requests);
    $display("cut_place: %0d hold look-aheads of the old list cut away", n_hold_cut_away);
    for (int c = 0; c < NumCutCases; c++) begin
      $display("cut_place: %6d  %s", case_hits[c], case_names[c]);
      if (case_hits[c] == 0) missing++;
    end
    for (int s = 0; s < 4; s++) begin
      $display("cut_place: slot %0d  inside %5d  on end %5d  same cycle %5d  short remnant %5d", s,
               place_hits[s][PlaceInside], place_hits[s][PlaceOnEnd], place_hits[s][PlaceNear],
               place_hits[s][PlaceRemnant]);
    end
    for (int k = 0; k < 2; k++) begin
      string line;
      line = k ? "cut_place: hold lateness in cycles " : "cut_place: gate lateness in cycles ";
      for (int l = 0; l < 16; l++) line = {line, $sformatf(" %0d", late_hist[k][l])};
      $display("%s", line);
    end
    if (missing != 0) fail($sformatf("%0d cases of list changes never reached", missing));
    if (n_gate_edges < n_cut_trials / 2) fail("too few gate edges checked");
    if (n_hold_edges == 0) fail("no hold edge checked");
  endtask

endmodule
