// =============================================================================
// tb_watchdog.sv: arrival watchdog unit testbench
// =============================================================================

module tb_watchdog;

  import sl_pkg::*;
  import tb_wd_pkg::*;

  localparam int unsigned MaxReports = 20;
  localparam int Latency = WdJudgeLatency;
  // Close delay of the specification: a delimiter is counted in the core
  // within this time of its stamp
  localparam longint CloseDelay = 32;
  localparam longint PendBound = 2000;

  // ===========================================================================
  // Clock, reset and the unit under test
  // ===========================================================================

  logic                             clk;
  logic                             rst_n;
  sl_time_t                         ptp_time;
  logic                             ptp_valid;
  sl_time_epochs_t                  epochs;
  logic            [          31:0] rearm_thresh;
  logic            [  NumPorts-1:0] port_up;
  logic            [ FrameNumW-1:0] sfd_count    [NumPorts];
  logic            [           1:0] jq_valid;
  sl_wd_judge_t                     jq           [       2];
  sl_wd_verdict_t                   jv           [       2];
  logic                             oc_valid;
  sl_wd_outcome_t                   oc;
  logic                             event_valid;
  sl_wd_event_t                     event_out;
  logic                             alarm;
  logic            [NumStreams-1:0] missing;
  logic                             inj_valid;
  sl_estop_inj_t                    inj;
  logic                             inj_ready;
  logic                             irq_missing;
  logic                             irq_alarm;
  logic                             irq_ovf;
  sl_cfg_req_t                      cfg_req;
  sl_cfg_rsp_t                      cfg_rsp;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  sl_watchdog u_dut (
      .clk_i           (clk),
      .rst_n_i         (rst_n),
      .ptp_time_i      (ptp_time),
      .ptp_time_valid_i(ptp_valid),
      .epochs_i        (epochs),
      .rearm_thresh_i  (rearm_thresh),
      .port_up_i       (port_up),
      .sfd_count_i     (sfd_count),
      .jq_valid_i      (jq_valid),
      .jq_i            (jq),
      .jv_o            (jv),
      .oc_valid_i      (oc_valid),
      .oc_i            (oc),
      .event_valid_o   (event_valid),
      .event_o         (event_out),
      .alarm_o         (alarm),
      .missing_o       (missing),
      .inj_valid_o     (inj_valid),
      .inj_o           (inj),
      .inj_ready_i     (inj_ready),
      .irq_missing_o   (irq_missing),
      .irq_alarm_o     (irq_alarm),
      .irq_evlog_ovf_o (irq_ovf),
      .cfg_req_i       (cfg_req),
      .cfg_rsp_o       (cfg_rsp)
  );

  // ===========================================================================
  // Testbench state
  // ===========================================================================

  longint        cyc;
  longint        now;
  longint        engine;
  longint        step_pending;
  int            errors;
  string         first_failure;
  string         test;

  // Streams: the schedule in force, earlier ones kept for the window check
  wd_sched       sched               [NumStreams];
  wd_sched       history             [NumStreams] [$];
  bit            stream_on           [NumStreams];
  bit            critical            [NumStreams];
  int            thresh              [NumStreams];
  bit            drop_flag           [NumStreams];
  longint        settle_until        [NumStreams];
  wd_window      windows             [NumStreams] [int]     [longint];

  // Ports and frames
  int            session             [  NumPorts];
  int            delimiters          [  NumPorts];
  longint        last_judge          [  NumPorts];
  wd_frame       waiting             [         $];
  wd_frame       lane_queue          [         2] [$];
  wd_frame       in_flight           [         2] [$];
  wd_frame       oc_queue            [         $];
  longint        oc_at               [         $];
  // Delimiters are counted within the close delay of their stamps
  int            count_lag_min = 16;
  int            count_lag_max = 31;
  int            cls_lag_min = 4;
  int            cls_lag_max = 16;
  int            oc_lag_min = 20;
  int            oc_lag_max = 300;
  int            inj_ready_pct = 100;
  // First judge request of eight records that arrive together, from their
  // delimiters: the header reaches a lookup lane within 40 ns and the lookup
  // takes 7.5 ns more. The eight then leave over the two lanes in four cycles.
  int            record_lag = 48;

  // Time held after a small backward step
  bit            amb_valid;
  longint        amb_lo;
  longint        amb_hi;
  // Times around steps where a window or verdict may go either way
  longint        uncertain_from      [         $];
  longint        uncertain_to        [         $];

  // What came out
  int            frames_sent;
  int            frames_judged;
  int            verdicts            [NumStreams] [8];
  int            drops               [NumStreams];
  sl_wd_event_t  events_want         [         $];
  sl_wd_event_t  events_got          [         $];
  longint        missing_at          [NumStreams] [$];
  int            missing_events      [NumStreams];
  longint        latency_max;
  longint        latency_sum;
  int            latency_count;
  int            irq_missing_count;
  int            irq_alarm_count;
  int            irq_ovf_count;
  sl_estop_inj_t inj_got             [         $];
  int            window_tag          [NumStreams] [longint];
  longint        arm_busy_until;
  longint        step_floor;

  // Probes of the ordering of a verdict and a retirement in one cycle
  longint        retire_cycle        [NumStreams] [$];
  longint        same_cycle_hits;
  longint        upd_cycle           [NumStreams] [$];
  longint        loaded_before;
  int            late_loads          [NumStreams];
  int            kept_peak;
  longint        kept_low_cycles;

  function automatic void fail(string text);
    errors++;
    if (first_failure == "") first_failure = text;
    if (errors <= MaxReports) $error("cycle %0d: %s", cyc, text);
  endfunction

  // ===========================================================================
  // Model of a verdict at the time of its request
  // ===========================================================================

  function automatic void judge(wd_frame f);
    judged_t r;
    int      age;
    longint  t;

    f.want      = VerdictNone;
    f.either    = 1'b0;
    f.counted   = f.is_stream && !f.void_rec && stream_on[f.stream];
    f.corrected = f.stamp;
    f.window    = 0;
    if (!f.counted) return;
    if (!f.locked) return;
    age = int'(EpochW'(epochs.epoch - f.epoch));
    if (age != 0) begin
      if (age > EpochHist || !epochs.hist_valid[age-1]) return;
      f.corrected = f.stamp + longint'($signed(epochs.corr[age-1]));
    end
    t = f.corrected;
    if (amb_valid && (t >>> 16) >= amb_lo + 10 && (t >>> 16) < amb_hi - 10) return;
    r        = sched[f.stream].classify(t);
    f.want   = r.verdict;
    f.grid   = sched[f.stream].grid(t).verdict;
    f.window = r.window;
    // A stream still being armed may give no verdict
    if (cyc < settle_until[f.stream]) f.either = 1'b1;
    if (in_uncertain(t >>> 16, 0)) f.either = 1'b1;
    if (amb_valid && (t >>> 16) >= amb_lo - 10 && (t >>> 16) < amb_hi + 10) f.either = 1'b1;
  endfunction

  function automatic bit in_uncertain(longint time_ns, longint guard_ns);
    for (int i = 0; i < uncertain_from.size(); i++) begin
      if (time_ns >= uncertain_from[i] && time_ns < uncertain_to[i] + guard_ns) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic wd_window window_of(int stream, longint index);
    wd_sched  sc = sched[stream];
    wd_window w;
    if (!windows[stream].exists(sc.id) || !windows[stream][sc.id].exists(index)) begin
      w                             = new();
      w.stream                      = stream;
      w.index                       = index;
      w.close                       = sc.close_of(index);
      windows[stream][sc.id][index] = w;
    end
    return windows[stream][sc.id][index];
  endfunction

  function automatic void check_verdict(int lane, wd_frame f, sl_wd_verdict_t got);
    sl_wd_event_t ev;
    f.judged = 1'b1;
    f.got    = got.verdict;
    frames_judged++;
    if (got.verdict != f.want &&
        !(f.either && (got.verdict == VerdictNone || got.verdict == f.grid))) begin
      fail($sformatf(
           "lane %0d stream %0d port %0d stamp %0d.%05h: verdict %s, want %s",
           lane,
           f.stream,
           f.port,
           f.stamp >>> 16,
           f.stamp & 'hFFFF,
           got.verdict.name(),
           f.want.name()
           ));
    end
    if (got.pending != (got.verdict == VerdictOnTime)) begin
      fail($sformatf(
           "stream %0d: pending %0d with verdict %s", f.stream, got.pending, got.verdict.name()));
    end
    if (f.counted) verdicts[f.stream][got.verdict]++;
    if (got.verdict == VerdictOnTime) begin
      longint key = longint'(sched[f.stream].id) * 64'h1_0000_0000 + f.window;
      if (window_tag[f.stream].exists(key)) begin
        if (window_tag[f.stream][key] != int'(got.window)) begin
          fail($sformatf(
               "stream %0d window %0d: tag %0d, earlier %0d",
               f.stream,
               f.window,
               got.window,
               window_tag[f.stream][key]
               ));
        end
      end else begin
        window_tag[f.stream][key] = int'(got.window);
      end
      void'(window_of(f.stream, f.window));
    end
    if (got.verdict != VerdictNone) begin
      ev.stream  = StreamW'(f.stream);
      ev.verdict = got.verdict;
      ev.port    = PortW'(f.port);
      ev.stamp   = to_time(f.corrected);
      ev.locked  = 1'b1;
      events_want.push_back(ev);
    end
    // Every stream frame reaches the enqueue decision unless it is dropped
    if (f.is_stream && !f.void_rec) begin
      if (got.verdict == VerdictOnTime && f.outcome == OcNone) return;
      oc_queue.push_back(f);
      if (f.oc_cycle >= 0) begin
        oc_at.push_back(f.oc_cycle);
      end else begin
        oc_at.push_back(cyc + ((f.oc_delay >= 0) ? longint'(f.oc_delay) : longint'($urandom_range(
                        oc_lag_max, oc_lag_min))));
      end
      if (got.verdict == VerdictOnTime) begin
        f.win      = window_of(f.stream, f.window);
        f.sched_id = sched[f.stream].id;
        f.window   = got.window;
      end else begin
        f.window = 0;
      end
      f.want = got.verdict;
    end
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cyc++;

      // Time
      now = now + CycleUnits + step_pending;
      step_pending = 0;
      ptp_time <= to_time(now);
      if ((now >>> 16) > engine) engine = now >>> 16;

      // Delimiters are counted in the core, then their records reach a lane
      while (waiting.size() > 0 && waiting[0].count_cycle <= cyc) begin
        automatic wd_frame f = waiting.pop_front();
        if (!port_up[f.port]) continue;
        delimiters[f.port]++;
        f.session = session[f.port];
        if (f.lane < 0) f.lane = $urandom_range(1);
        // A port's records are judged in the order they were counted
        if (f.judge_at > 0) f.judge_cycle = f.judge_at;
        else f.judge_cycle = cyc + longint'($urandom_range(cls_lag_max, cls_lag_min));
        if (f.judge_cycle <= last_judge[f.port]) f.judge_cycle = last_judge[f.port] + 1;
        last_judge[f.port] = f.judge_cycle;
        queue_judge(f);
      end

      // Verdicts come back Latency cycles after their request
      for (int l = 0; l < 2; l++) begin
        if (in_flight[l].size() > 0 && in_flight[l][0].judge_cycle + Latency + 1 == cyc) begin
          automatic wd_frame f = in_flight[l].pop_front();
          check_verdict(l, f, jv[l]);
        end
      end

      // Judge requests
      for (int l = 0; l < 2; l++) begin
        jq_valid[l] <= 1'b0;
        while (lane_queue[l].size() > 0 && lane_queue[l][0].judge_cycle <= cyc) begin
          automatic wd_frame f = lane_queue[l][0];
          // Records of a port that went down are flushed
          if (!port_up[f.port] || f.session != session[f.port]) begin
            void'(lane_queue[l].pop_front());
            continue;
          end
          void'(lane_queue[l].pop_front());
          judge(f);
          f.judge_cycle = cyc;
          jq_valid[l]     <= 1'b1;
          jq[l].port      <= PortW'(f.port);
          jq[l].frame_num <= FrameNumW'(frames_sent);
          jq[l].void_rec  <= f.void_rec;
          jq[l].is_stream <= f.is_stream && !f.void_rec;
          jq[l].stream    <= StreamW'(f.stream);
          jq[l].ts.stamp  <= to_time(f.stamp);
          jq[l].ts.epoch  <= f.epoch;
          jq[l].ts.locked <= f.locked;
          in_flight[l].push_back(f);
          break;
        end
      end

      // Outcomes, one a cycle
      oc_valid <= 1'b0;
      for (int i = 0; i < oc_queue.size(); i++) begin
        if (oc_at[i] <= cyc) begin
          automatic wd_frame f = oc_queue[i];
          f.oc_ns = now >>> 16;
          oc_valid   <= 1'b1;
          oc.stream  <= StreamW'(f.stream);
          oc.pending <= (f.want == VerdictOnTime);
          oc.window  <= WdWinW'(f.window);
          // A good outcome counts for its window unless the stream changed
          // schedule or time stepped meanwhile, which ends the window early
          if (f.want == VerdictOnTime && f.outcome == OcGood) begin
            if (stream_on[f.stream] && sched[f.stream].id == f.sched_id) f.win.good++;
            else f.win.uncertain = 1'b1;
          end
          if (f.want == VerdictOnTime) begin
            oc.reason <= (f.outcome == OcGood) ? (($urandom_range(1)) ? DropNone : DropRecovery) :
                ($urandom_range(1) ? DropFrameErr : DropOverflow);
          end else if (f.drop_flag && (f.want == VerdictEarly || f.want == VerdictLate)) begin
            oc.reason <= DropWatchdog;
            drops[f.stream]++;
          end else begin
            oc.reason <= DropNone;
          end
          oc_queue.delete(i);
          oc_at.delete(i);
          break;
        end
      end

      // Flags, events and stop requests
      for (int s = 0; s < NumStreams; s++) begin
        if (missing[s]) missing_at[s].push_back(now >>> 16);
        if (u_dut.u_streams.retire_i[s]) retire_cycle[s].push_back(cyc);
      end
      if (u_dut.u_counters.b_read_q && u_dut.u_counters.b_src_q[0].sum_old) same_cycle_hits++;
      if (u_dut.u_due.ins_valid_i && u_dut.u_due.ins_ready_o &&
          longint'(u_dut.u_due.ins_close_i) <= (now >>> 16)) begin
        late_loads[u_dut.u_due.ins_stream_i]++;
      end
      // On-time frames of windows whose due entry was loaded ahead of them
      for (int l = 0; l < 2; l++) begin
        if (u_dut.upd_valid[l]) begin
          upd_cycle[u_dut.upd_stream[l]].push_back(cyc);
          for (int e = 0; e < sl_wd_pkg::DueEntries; e++) begin
            if (u_dut.u_due.valid_q[e] && u_dut.u_due.stream_q[e] == u_dut.upd_stream[l] &&
                !u_dut.u_due.passed_q[e]) begin
              loaded_before++;
            end
          end
        end
      end
      // Records of the store of closed windows
      if ($countones(u_dut.u_kept.valid_q) > kept_peak) begin
        kept_peak = $countones(u_dut.u_kept.valid_q);
      end
      if (!u_dut.u_kept.room_o) kept_low_cycles++;
      if (irq_missing) irq_missing_count++;
      if (irq_missing !== (|missing)) fail("irq_missing differs from the missing flags");
      if (irq_alarm) irq_alarm_count++;
      if (irq_ovf) irq_ovf_count++;
      if (event_valid) begin
        events_got.push_back(event_out);
        if (event_out.verdict == VerdictMissing) missing_events[event_out.stream]++;
      end
      for (int p = 0; p < NumPorts; p++) sfd_count[p] <= FrameNumW'(delimiters[p]);
      if (inj_valid && inj_ready) inj_got.push_back(inj);
      inj_ready <= ($urandom_range(99) < inj_ready_pct);
    end
  end

  // ===========================================================================
  // Frames
  // ===========================================================================

  function automatic wd_frame make_frame(int stream, int port, longint stamp);
    wd_frame f = new();
    // No start delimiter can be stamped before the time a step went back to
    if (stamp < step_floor && stamp > now - ns(100)) stamp = step_floor;
    f.stream    = stream;
    f.port      = port;
    f.stamp     = stamp;
    f.epoch     = epochs.epoch;
    f.locked    = 1'b1;
    f.is_stream = 1'b1;
    f.void_rec  = 1'b0;
    f.outcome   = OcGood;
    f.drop_flag = drop_flag[stream];
    f.oc_delay  = -1;
    f.oc_cycle  = -1;
    f.oc_ns     = -1;
    f.judge_at  = -1;
    f.lane      = -1;
    return f;
  endfunction

  // A frame whose start delimiter was at stamp: the delimiter is counted in
  // the core within the close delay of the stamp, and its record is judged a
  // few cycles later, or judge_lag ns after the stamp when that is given
  function automatic void send(wd_frame f, int count_lag = -1, int judge_lag = -1);
    longint lag_units;
    int     lag;
    lag           = (count_lag >= 0) ? count_lag : $urandom_range(count_lag_max, count_lag_min);
    lag_units     = ns(lag);
    f.count_cycle = cyc + (f.stamp + lag_units - now + CycleUnits - 1) / CycleUnits;
    if (f.count_cycle <= cyc) f.count_cycle = cyc + 1;
    if (judge_lag >= 0) begin
      f.judge_at = cyc + (f.stamp + ns(judge_lag) - now + CycleUnits - 1) / CycleUnits;
      if (f.judge_at <= f.count_cycle) f.judge_at = f.count_cycle + 1;
    end
    frames_sent++;
    for (int i = 0; i <= waiting.size(); i++) begin
      if (i == waiting.size() || waiting[i].count_cycle > f.count_cycle) begin
        waiting.insert(i, f);
        break;
      end
    end
  endfunction

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic run_until(longint time_ns);
    while ((now >>> 16) < time_ns) @(posedge clk);
  endtask

  // ===========================================================================
  // Configuration bus
  // ===========================================================================

  task automatic cfg_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int waited = 0;
    @(posedge clk);
    cfg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    forever begin
      @(posedge clk);
      if (cfg_rsp.done) break;
      waited++;
      if (waited > CfgTimeoutCycles) begin
        fail($sformatf("no answer to access of 0x%05h", addr));
        break;
      end
    end
    rdata = cfg_rsp.rdata;
    err   = cfg_rsp.err;
    cfg_req <= '0;
  endtask

  task automatic reg_write(input logic [19:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          err;
    cfg_access(1'b1, addr, data, rdata, err);
    if (err) fail($sformatf("write of 0x%05h answered err", addr));
  endtask

  task automatic reg_read(input logic [19:0] addr, output logic [31:0] rdata);
    bit err;
    cfg_access(1'b0, addr, '0, rdata, err);
    if (err) fail($sformatf("read of 0x%05h answered err", addr));
  endtask

  task automatic reg_expect(input logic [19:0] addr, input logic [31:0] want);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    if (rdata !== want) fail($sformatf("read of 0x%05h: 0x%08h, want 0x%08h", addr, rdata, want));
  endtask

  task automatic reg_expect_err(input bit write, input logic [19:0] addr);
    logic [31:0] rdata;
    bit          err;
    cfg_access(write, addr, 32'hFFFF_FFFF, rdata, err);
    if (!err) fail($sformatf("%s of 0x%05h not answered err", write ? "write" : "read", addr));
  endtask

  // Writes and commits a stream's schedule; the stream is armed a little later
  task automatic configure(int stream, longint start, longint period, longint width, bit enable = 1,
                           bit crit = 0, int miss_thresh = 0);
    logic [31:0] ctrl;
    reg_write(stream_reg(stream, OffStartLo), start[31:0]);
    reg_write(stream_reg(stream, OffStartHi), start[63:32]);
    reg_write(stream_reg(stream, OffPeriod), period[31:0]);
    reg_write(stream_reg(stream, OffWindow), width[31:0]);
    ctrl = {16'h0, 8'(miss_thresh), 6'h0, crit, enable};
    if (sched[stream] != null) sched[stream].valid_to = engine;
    reg_write(stream_reg(stream, OffCtrlS), ctrl);
    stream_on[stream] = enable && period >= 1024 && period <= 64'h8000_0000 && width >= 1 &&
        width < period;
    critical[stream] = crit;
    thresh[stream] = miss_thresh;
    if (stream_on[stream]) begin
      sched[stream] = new(start, period, width);
      sched[stream].arm_at(engine, 1'b0);
      sched[stream].valid_from = engine;
      history[stream].push_back(sched[stream]);
      arm_busy_until = ((arm_busy_until > cyc) ? arm_busy_until : cyc) + 100;
      settle_until[stream] = arm_busy_until + 20;
      sched[stream].armed_by = engine + (settle_until[stream] - cyc) * 5 / 2 + 100;
    end else begin
      sched[stream] = null;
    end
  endtask

  // ===========================================================================
  // End checks
  // ===========================================================================

  // Every window that closed unsatisfied gives one missing event with its
  // close. Windows near a change of schedule may go either way.
  task automatic check_windows(longint guard_ns = 400);
    sl_wd_event_t got_missing                         [NumStreams][$];
    int           want_count;
    int           got_count;
    longint       horizon = engine - PendBound - 1000;

    foreach (events_got[i]) begin
      if (events_got[i].verdict == VerdictMissing) begin
        got_missing[events_got[i].stream].push_back(events_got[i]);
      end
    end
    for (int s = 0; s < NumStreams; s++) begin
      longint closes_seen[longint];
      for (int i = 0; i < got_missing[s].size(); i++) begin
        closes_seen[longint'(got_missing[s][i].stamp.ns)] = 1;
      end
      for (int h = 0; h < history[s].size(); h++) begin
        wd_sched sc = history[s][h];
        for (
            longint k = sc.first; sc.close_of(k) < horizon && sc.close_of(k) < sc.valid_to; k++
        ) begin
          longint c = sc.close_of(k);
          bit     maybe;
          bit     want;
          maybe = (c + guard_ns >= sc.valid_to) || (k == sc.quiet) || in_uncertain(c, guard_ns) ||
              (c < sc.armed_by + guard_ns);
          want = !(windows[s].exists(sc.id) && windows[s][sc.id].exists(k) &&
                   windows[s][sc.id][k].good > 0);
          if (windows[s].exists(
                  sc.id
              ) && windows[s][sc.id].exists(
                  k
              ) && windows[s][sc.id][k].uncertain) begin
            maybe = 1'b1;
          end
          if (closes_seen.exists(c)) begin
            closes_seen.delete(c);
            if (!want && !maybe)
              fail($sformatf("stream %0d window %0d (close %0d) missing, but satisfied", s, k, c));
          end else if (want && !maybe) begin
            fail($sformatf("stream %0d window %0d (close %0d) not reported missing", s, k, c));
          end
          if (want && !maybe) want_count++;
        end
      end
      foreach (closes_seen[c]) begin
        if (c < horizon)
          fail($sformatf("stream %0d: missing event for close %0d of no window", s, c));
      end
      if (missing_at[s].size() != missing_events[s]) begin
        fail($sformatf(
             "stream %0d: %0d missing flags, %0d missing events",
             s,
             missing_at[s].size(),
             missing_events[s]
             ));
      end
      got_count += got_missing[s].size();
    end
    $display("windows: %0d missing expected, %0d missing events", want_count, got_count);
  endtask

  // Verdict events match the verdicts given, one for one
  function automatic void check_events();
    int want[string];
    foreach (events_want[i]) want[$sformatf("%p", events_want[i])]++;
    foreach (events_got[i]) begin
      string key;
      if (events_got[i].verdict == VerdictMissing) continue;
      key = $sformatf("%p", events_got[i]);
      if (!want.exists(key) || want[key] == 0) begin
        fail($sformatf("event not expected: %p", events_got[i]));
      end else begin
        want[key]--;
      end
    end
    foreach (want[k]) if (want[k] != 0) fail($sformatf("event not seen: %s", k));
  endfunction

  task automatic check_counters();
    logic [31:0] value;
    for (int s = 0; s < NumStreams; s++) begin
      if (history[s].size() == 0 && drops[s] == 0) continue;
      reg_expect(count_reg(s, CntEarly), 32'(verdicts[s][VerdictEarly]));
      reg_expect(count_reg(s, CntOnTime), 32'(verdicts[s][VerdictOnTime]));
      reg_expect(count_reg(s, CntLate), 32'(verdicts[s][VerdictLate]));
      reg_expect(count_reg(s, CntMissing), 32'(missing_events[s]));
      reg_expect(count_reg(s, CntDrop), 32'(drops[s]));
      reg_expect(count_reg(s, CntNoVerdict), 32'(verdicts[s][VerdictNone]));
    end
  endtask

  // Flag latency from each missing window's close
  function automatic void measure_latency(longint from_ns, longint to_ns);
    for (int s = 0; s < NumStreams; s++) begin
      for (int i = 0; i < missing_at[s].size(); i++) begin
        longint flag = missing_at[s][i];
        longint best = -1;
        for (int h = 0; h < history[s].size(); h++) begin
          wd_sched sc = history[s][h];
          longint  k = floor_div(flag - CloseDelay - sc.start - sc.width, sc.period);
          if (k >= sc.first && sc.close_of(k) <= flag) begin
            if (best < 0 || sc.close_of(k) > best) best = sc.close_of(k);
          end
        end
        if (best >= from_ns && best < to_ns) begin
          latency_count++;
          latency_sum += flag - best;
          if (flag - best > latency_max) latency_max = flag - best;
        end
      end
    end
  endfunction

  // Disables every stream, so that no window closes while the results are read
  task automatic stop_streams();
    for (int s = 0; s < NumStreams; s++) begin
      if (stream_on[s]) begin
        sched[s].valid_to = engine;
        reg_write(stream_reg(s, OffCtrlS), 32'h0);
        stream_on[s] = 1'b0;
        sched[s]     = null;
      end
    end
  endtask

  task automatic finish_test(int cycles = 2000);
    drain_frames();
    stop_streams();
    drain(cycles);
    check_windows();
    check_events();
    check_counters();
  endtask

  // Waits until no frame is on its way to a verdict
  task automatic drain_frames(int stream = -1);
    int guard = 0;
    forever begin
      bit busy = 1'b0;
      foreach (waiting[i]) if (stream < 0 || waiting[i].stream == stream) busy = 1'b1;
      for (int l = 0; l < 2; l++) begin
        foreach (lane_queue[l][i]) if (stream < 0 || lane_queue[l][i].stream == stream) busy = 1'b1;
        foreach (in_flight[l][i]) if (stream < 0 || in_flight[l][i].stream == stream) busy = 1'b1;
      end
      if (!busy) break;
      @(posedge clk);
      if (++guard > 100_000) begin
        fail("frames did not drain");
        break;
      end
    end
    run_cycles(4);
  endtask

  task automatic drain(int cycles = 2000);
    run_cycles(cycles);
    if (waiting.size() != 0 || lane_queue[0].size() != 0 || lane_queue[1].size() != 0 ||
        in_flight[0].size() != 0 || in_flight[1].size() != 0 || oc_queue.size() != 0) begin
      fail("frames left in the testbench after the drain");
    end
  endtask

  // ===========================================================================
  // Ports and time
  // ===========================================================================

  // Lane queues are kept in order of their judge cycles
  function automatic void queue_judge(wd_frame f);
    for (int i = 0; i <= lane_queue[f.lane].size(); i++) begin
      if (i == lane_queue[f.lane].size() || lane_queue[f.lane][i].judge_cycle > f.judge_cycle) begin
        lane_queue[f.lane].insert(i, f);
        break;
      end
    end
  endfunction

  // A record judged at a given cycle that was never counted, so that no close
  // waits for it
  function automatic void judge_only(wd_frame f, longint at);
    f.session     = session[f.port];
    f.lane        = $urandom_range(1);
    f.judge_cycle = at;
    if (f.judge_cycle <= last_judge[f.port]) f.judge_cycle = last_judge[f.port] + 1;
    last_judge[f.port] = f.judge_cycle;
    queue_judge(f);
    frames_sent++;
  endfunction

  function automatic longint cycle_of(longint time_ns);
    return cyc + (ns(time_ns) - now + CycleUnits - 1) / CycleUnits;
  endfunction

  // A record that is counted now and judged later, as when the classifier is
  // slow to take it
  function automatic void phantom(int port, int delay);
    wd_frame f = make_frame(0, port, now);
    f.is_stream   = 1'b0;
    f.session     = session[port];
    f.lane        = $urandom_range(1);
    f.judge_cycle = cyc + delay;
    if (f.judge_cycle <= last_judge[port]) f.judge_cycle = last_judge[port] + 1;
    last_judge[port] = f.judge_cycle;
    delimiters[port]++;
    queue_judge(f);
    frames_sent++;
  endfunction

  // The port goes down, its records are flushed and its count starts again
  task automatic port_reset(int port, int cycles);
    @(posedge clk);
    port_up[port] <= 1'b0;
    session[port]++;
    run_cycles(3);
    delimiters[port] = 0;
    run_cycles(cycles);
    port_up[port] <= 1'b1;
  endtask

  // A step of core time. A step larger than the threshold starts a new epoch
  // whose correction brings stamps of the old one across.
  task automatic time_step(longint delta_ns, bit new_epoch);
    longint old_engine = engine;
    @(posedge clk);
    step_pending = ns(delta_ns);
    if (new_epoch) begin
      epochs.epoch      <= epochs.epoch + 4'd1;
      epochs.hist_valid <= {epochs.hist_valid[EpochHist-2:0], 1'b1};
      for (int a = EpochHist - 1; a > 0; a--) epochs.corr[a] <= epochs.corr[a-1];
      epochs.corr[0] <= TimeW'(ns(delta_ns));
    end
    @(posedge clk);
    step_floor = now;
    // Closes passed by a small forward step retire at once, before records
    // counted just ahead of the step are judged
    if (delta_ns > 0 && delta_ns <= longint'(rearm_thresh)) begin
      uncertain_from.push_back(old_engine - 200);
      uncertain_to.push_back(old_engine + delta_ns + 100);
    end
    if (delta_ns < 0 && -delta_ns <= longint'(rearm_thresh)) begin
      amb_valid = 1'b1;
      amb_lo    = now >>> 16;
      amb_hi    = old_engine + 1;
    end
    if (delta_ns > longint'(rearm_thresh) || -delta_ns > longint'(rearm_thresh)) begin
      amb_valid = 1'b0;
      engine    = now >>> 16;
      uncertain_from.push_back(engine - 500);
      uncertain_to.push_back(engine + 6000);
      for (int s = 0; s < NumStreams; s++) begin
        if (stream_on[s]) begin
          sched[s].valid_to = old_engine;
          sched[s] = new(sched[s].start, sched[s].period, sched[s].width);
          sched[s].arm_at(engine, 1'b1);
          sched[s].valid_from = engine;
          history[s].push_back(sched[s]);
          arm_busy_until = ((arm_busy_until > cyc) ? arm_busy_until : cyc) + 100;
          settle_until[s] = arm_busy_until + 20;
          sched[s].armed_by = engine + (settle_until[s] - cyc) * 5 / 2 + 100;
        end
      end
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  `include "tb_wd_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "edges";
    rst_n        = 1'b0;
    ptp_valid    = 1'b0;
    ptp_time     = '0;
    epochs       = '0;
    rearm_thresh = 32'd1024;
    port_up      = '1;
    jq_valid     = '0;
    oc_valid     = 1'b0;
    oc           = '0;
    inj_ready    = 1'b1;
    cfg_req      = '0;
    for (int p = 0; p < NumPorts; p++) sfd_count[p] = '0;
    for (int l = 0; l < 2; l++) jq[l] = '0;
    now    = ns(64'd1_000_000);
    engine = 1_000_000;
    repeat (5) @(posedge clk);
    rst_n     <= 1'b1;
    ptp_valid <= 1'b1;
    repeat (20) @(posedge clk);

    $display("test %s, %0d ports, %0d streams", test, NumPorts, NumStreams);
    run_test(test);

    begin
      int total[8];
      for (int s = 0; s < NumStreams; s++) for (int v = 0; v < 8; v++) total[v] += verdicts[s][v];
      $display("verdicts: none %0d, early %0d, on time %0d, late %0d; %0d verdict events",
               total[VerdictNone], total[VerdictEarly], total[VerdictOnTime], total[VerdictLate],
               events_want.size());
    end
    $display("on-time frames judged while their close waited in the due set: %0d", loaded_before);
    $display("closed windows in the store: peak %0d of %0d, %0d cycles without room", kept_peak,
             sl_wd_pkg::KeptEntries, kept_low_cycles);
    $display("frames: %0d sent, %0d judged; missing flags %0d; irq alarm %0d, overflow %0d",
             frames_sent, frames_judged, irq_missing_count, irq_alarm_count, irq_ovf_count);
    if (latency_count > 0) begin
      $display("flag latency: worst %0d ns, mean %0d ns over %0d windows", latency_max,
               latency_sum / latency_count, latency_count);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s", first_failure);
      $fatal(1, "%0d checks failed", errors);
    end
  end

endmodule
