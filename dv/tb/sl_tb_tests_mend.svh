// =============================================================================
// sl_tb_tests_mend.svh: pending outcomes, gate fit, time steps and class changes
// =============================================================================

// =============================================================================
// top_wd_pending_*: on-time frames whose outcome comes after the next close
// =============================================================================

class sl_tb_test_wd_pending extends sl_tb_test_wd;
  localparam longint Period = 1074;
  localparam longint Window = 400;
  localparam int     Frames = 10;
  localparam int     FrameBytes = 1518;
  localparam int     PathA = 1;
  localparam int     PathB = 2;
  localparam int     StopPort = 3;
  // A late missing flag comes within 80 ns of the 2 us bound at the latest
  localparam real    LateBound = 2080.0;

  // Kinds of run
  localparam int     Good = 0;
  localparam int     Critical = 1;
  localparam int     Failed = 2;

  int                kind;
  int                stream;

  // Outputs of the stream as seen on the ports
  realtime           flags[$];
  real               missing_closes[$];
  int                on_time_events;
  int                other_events;
  bit                alarm_seen;
  realtime           alarm_at;

  function new(sl_tb_env env, int kind);
    super.new(env, kind == Good ? "top_wd_pending_outcome" :
              kind == Critical ? "top_wd_pending_critical" : "top_wd_pending_failed", 0);
    this.kind = kind;
    sl_tb_log::max_errors = 60;
  endfunction

  // Outputs registered at the previous core edge
  task watch_outputs();
    realtime period = env.core_vif.period_ns;
    forever begin
      @(posedge env.time_vif.clk);
      if (env.time_vif.rst_n !== 1'b1) continue;
      if (env.time_vif.wd_missing[stream] === 1'b1) flags.push_back($realtime - period);
      if (env.time_vif.wd_event_valid === 1'b1 && env.time_vif.wd_event.stream == stream) begin
        if (env.time_vif.wd_event.verdict == VerdictMissing)
          missing_closes.push_back(sl_tb_time::decode(env.time_vif.wd_event.stamp));
        else if (env.time_vif.wd_event.verdict == VerdictOnTime) on_time_events++;
        else other_events++;
      end
      if (env.time_vif.wd_alarm === 1'b1 && !alarm_seen) begin
        alarm_seen = 1'b1;
        alarm_at   = $realtime - period;
      end
    end
  endtask

  // Window of the closes that a flag follows most closely
  function int window_before(real closes[$], realtime at);
    int found = -1;
    foreach (closes[i]) if (sim_at(closes[i]) <= at) found = i;
    return found;
  endfunction

  virtual task body();
    int                used[$];
    real               now;
    longint            start;
    longint            first;
    real               closes[$];
    sl_tb_frame        frames[$];
    sl_tb_frame        closing;
    realtime           issued;
    bit [31:0]         value;
    bit [NumPorts-1:0] stop_mask = NumPorts'(1) << StopPort;
    int                expected_missing = kind == Failed ? Frames : 0;
    int                bad_status;
    int                most_misses;
    string             first_status;

    wait_locked();
    if (kind == Critical) begin
      enable_stops(stop_mask);
      set_template();
    end
    stream = pick_stream(used);
    tag_stream(stream, NumPorts'(1) << Dest, 0, '0, 3'b000);

    // The schedule starts in the past. Window first closes at least 4 us ahead.
    now   = env.clock_model.now();
    start = longint'($floor(now)) - 40 * Period - longint'($urandom_range(Period - 1, 0));
    first = longint'($ceil((now + 4000.0 - real'(start) - real'(Window)) / real'(Period)));
    for (int i = 0; i <= Frames + 1; i++)
      closes.push_back(real'(start + (first + i) * Period + Window));
    env.write(reg_stream(stream, StreamWdStartLo), start[31:0]);
    env.write(reg_stream(stream, StreamWdStartHi), start[63:32]);
    env.write(reg_stream(stream, StreamWdPeriod), 32'(Period));
    env.write(reg_stream(stream, StreamWdWindow), 32'(Window));
    fork
      watch_outputs();
    join_none

    // The commit falls in the gap before window first, so it is the first
    // window of the stream
    wait_until(sim_at(closes[0] - 800.0));
    issued = $realtime;
    env.write(reg_stream(stream, StreamWdCtrl), kind == Critical ? 32'h0000_0103 : 32'h1);
    if (env.clock_model.at(issued) <= closes[0] - Period ||
        env.clock_model.now() >= closes[0] - 500.0)
      sl_tb_log::error("the commit of the stream left the gap before its first window");

    // Delimiter 17 to 40 ns before each close, the two paths in turn
    for (int i = 0; i < Frames; i++) begin
      real        ahead = real'($urandom_range(40, 17));
      sl_tb_frame frame = frame_stamped(i % 2 ? PathB : PathA, stream, closes[i] - ahead,
                                        FrameBytes, 4 * $urandom_range(1, 0), i, kind == Failed);
      frames.push_back(frame);
    end

    // A short frame early in the next window resolves before its close, so
    // the stream is disabled with no outcome outstanding
    closing = frame_stamped(PathA, stream, closes[Frames] - real'(Window) + 20.0, MinFrameBytes, 0,
                            Frames);

    // The consecutive-miss count after each close
    for (int i = 1; i <= Frames; i++) begin
      wait_until(sim_at(closes[i] + 300.0));
      if (kind == Failed) continue;
      env.read_into(reg_stream(stream, StreamWdStatus), value);
      if (value[15:8] > most_misses) most_misses = value[15:8];
      if (!value[0] || value[15:8] != 0) begin
        if (bad_status == 0) first_status = $sformatf("%08h after the close of window %0d", value, i);
        bad_status++;
      end
    end
    if (bad_status > 0)
      sl_tb_log::error($sformatf("WD_STATUS of stream %0d read 300 ns after each of %0d closes was not armed with no miss %0d times, first %s, at most %0d misses",
                                 stream, Frames, bad_status, first_status, most_misses));
    wait_until(sim_at(closes[Frames] + 800.0));
    env.write(reg_stream(stream, StreamWdCtrl), 32'h0);
    if (env.clock_model.now() >= closes[Frames+1] - 100.0)
      sl_tb_log::error("the stream was disabled too close to the close of the window after the last");
    wait_ns(LateBound + 500.0);

    // Events, flags and counters of the stream
    env.read_into(reg_stream_counter(stream, CntWdMissing), value);
    measured($sformatf("stream %0d: %0d on-time events, %0d missing events, %0d flags, WD_MISSING %0d",
                       stream, on_time_events, missing_closes.size(), flags.size(), value));
    if (value != expected_missing)
      sl_tb_log::error($sformatf("WD_MISSING of stream %0d is %0d, expected %0d", stream, value,
                                 expected_missing));
    if (on_time_events != Frames + 1)
      sl_tb_log::error($sformatf("%0d on-time events for stream %0d, expected %0d", on_time_events,
                                 stream, Frames + 1));
    if (other_events != 0)
      sl_tb_log::error($sformatf("%0d early or late events for stream %0d, expected none",
                                 other_events, stream));

    if (kind != Failed) begin
      foreach (flags[i]) begin
        int w = window_before(closes, flags[i]);
        sl_tb_log::error($sformatf(
                         "wd_missing_o[%0d] pulsed at %0.1f ns, %0.1f ns after the close of window %0d, although every window up to it had an on-time frame with a good FCS",
                         stream, flags[i], w >= 0 ? flags[i] - sim_at(closes[w]) : 0.0, w));
        if (i >= 2) break;
      end
      foreach (missing_closes[i]) begin
        sl_tb_log::error($sformatf("missing event of stream %0d for the window closing at %0.3f, whose on-time frame was good",
                                   stream, missing_closes[i]));
        if (i >= 2) break;
      end
    end else begin
      if (missing_closes.size() != Frames || flags.size() != Frames)
        sl_tb_log::error($sformatf("%0d missing events and %0d flags for stream %0d, expected %0d of each",
                                   missing_closes.size(), flags.size(), stream, Frames));
      for (int i = 0; i < Frames; i++) begin
        int count = 0;
        foreach (missing_closes[m])
          if (missing_closes[m] - closes[i] < 0.5 && closes[i] - missing_closes[m] < 0.5) count++;
        if (count != 1)
          sl_tb_log::error($sformatf("window %0d closing at %0.0f has %0d missing events, expected 1",
                                     i, closes[i], count));
      end

      // A pending frame fails at its outcome, which follows its Terminate
      foreach (flags[i]) begin
        realtime close_sim;
        if (i >= Frames) break;
        close_sim = sim_at(closes[i]);
        measured($sformatf("window %0d: flag %0.1f ns after the close, Terminate of its frame %0.1f ns after the close",
                           i, flags[i] - close_sim, frames[i].t_end - close_sim));
        if (flags[i] < frames[i].t_end)
          sl_tb_log::error($sformatf(
                           "window %0d flagged missing at %0.1f ns, %0.1f ns after its close and %0.1f ns before the Terminate of its pending on-time frame, so before the frame's outcome",
                           i, flags[i], flags[i] - close_sim, frames[i].t_end - flags[i]));
        else if (flags[i] > close_sim + LateBound)
          sl_tb_log::error($sformatf("window %0d flagged missing %0.1f ns after its close, bound %0.0f ns",
                                     i, flags[i] - close_sim, LateBound));
      end
    end

    if (kind == Critical) begin
      if (alarm_seen)
        sl_tb_log::error($sformatf("wd_alarm_o rose at %0.1f ns for a stream with no missing window",
                                   alarm_at));
      env.read_into(RegWdAlarm, value);
      if (value[0]) sl_tb_log::error($sformatf("WD_ALARM reads %08h, expected no alarm", value));
      env.read_into(RegEstopInjected, value);
      if (value != 0)
        sl_tb_log::error($sformatf("ESTOP_INJECTED reads %0d, expected no injected stop", value));
    end
  endtask
endclass

// =============================================================================
// top_gate_long_open: an express frame that needs more than three entries
// =============================================================================

class sl_tb_test_gate_long_open extends sl_tb_test_gate;
  localparam longint Entry = 110;
  localparam int     Entries = 10;
  localparam longint Cycle = Entry * Entries;
  localparam int     Queue = 5;
  localparam int     Source = 0;
  localparam int     LongStored = 600;
  localparam int     Shorts = 3;
  localparam int     WaitCycles = 20;
  localparam real    GateSlack = 12.5;

  // Terminate of the long frame against the opening of its gate: before it,
  // at it, and too late in the span for the frame to fit
  localparam real    Offsets[3] = '{-150.0, 0.0, 600.0};

  sl_tb_frame        sent[$];
  int                stuck_round = -1;

  function new(sl_tb_env env);
    super.new(env, "top_gate_long_open", 0);
    sl_tb_log::max_errors = 60;
  endfunction

  function bit delivered(sl_tb_frame round[$]);
    foreach (round[i]) if (round[i].dest[Target] == null || !round[i].dest[Target].done) return 1'b0;
    return 1'b1;
  endfunction

  function real phase(realtime t);
    real value = env.clock_model.at(t);
    return value - $floor(value / Cycle) * Cycle;
  endfunction

  // Each frame must start after an instant at which it was eligible, with
  // the fit of interface section 7.2 against the real close, and no later
  // than the first such instant after its admission plus the time to start
  function void check_starts();
    sl_tb_gates gates = env.gates;
    realtime    lead = WaitBound + GateSlack;
    realtime    prev_start = -1.0;
    realtime    prev_end = -1.0;
    int         checked = 0;

    foreach (sent[i]) begin
      sl_tb_frame  frame = sent[i];
      sl_tb_expect entry = frame.dest[Target];
      int          stored = frame.len - FcsBytes;
      bit          head = i % (Shorts + 1) == 0;
      realtime     start;
      realtime     lo;
      realtime     from;
      realtime     latest;
      realtime     fit;
      if (i / (Shorts + 1) == stuck_round) break;
      if (entry == null || !entry.done) continue;
      start = entry.t_out;
      lo    = frame.t_end;
      if (head && start - lead > lo) lo = start - lead;
      if (!head && prev_start - lead > lo) lo = prev_start - lead;
      latest = gates.last_eligible(Target, Queue, stored, 1'b1, lo - 1.0, start + 1.0);
      if (latest < 0.0)
        sl_tb_log::error($sformatf(
                         "%s of %0d stored bytes started at %0.1f ns, %0.1f ns into the cycle, with no instant since %0.1f ns at which its gate was open with %0.0f ns left to the close",
                         frame.describe(), stored, start, phase(start), lo,
                         0.8 * sl_tb_gates::fit_bytes(stored)));
      from = frame.t_end + sl_tb_scoreboard::AdmitNs;
      if (!head && prev_end > from) from = prev_end;
      fit = gates.first_eligible(Target, Queue, stored, 1'b1, from, from + 4.0 * Cycle);
      if (fit < 0.0 || start > fit + lead)
        sl_tb_log::error($sformatf(
                         "%s of %0d stored bytes started at %0.1f ns, %0.1f ns into the cycle, although it fit at %0.1f ns, %0.1f ns into the cycle",
                         frame.describe(), stored, start, phase(start), fit, phase(fit)));
      measured($sformatf("%s: Terminate %0.1f ns and Start %0.1f ns into the cycle",
                         frame.describe(), phase(frame.t_end), phase(start)));
      prev_start = start;
      prev_end   = start + (frame.len + 8) * 0.8;
      checked++;
    end
    measured($sformatf("%0d frames checked against the fit with the real close", checked));
  endfunction

  virtual task body();
    longint    intervals[$];
    bit [8:0]  bits[$];
    longint    base;
    bit [23:0] map;

    for (int pcp = 0; pcp < 8; pcp++) map[3*pcp+:3] = 3'(Queue);
    env.set_pcp_map(Source, map);
    env.set_default_mask(Source, NumPorts'(1) << Target);
    for (int e = 0; e < Entries; e++) begin
      intervals.push_back(Entry);
      bits.push_back(e < Entries - 1 ? 9'h0FF : 9'h0FF & ~(9'h1 << Queue));
    end
    base = start_after(env.clock_model.now() + 10000.0, Cycle);
    schedule(Target, base, Cycle, intervals, bits);

    // One frame of 600 stored bytes and three of 64 bytes behind it
    foreach (Offsets[r]) begin
      real        open = real'(base) + $ceil((env.clock_model.now() + 2000.0 - real'(base)) / Cycle) * Cycle;
      sl_tb_frame long_frame = make(LongStored + FcsBytes, unicast_da());
      sl_tb_frame round[$];
      realtime    limit;

      void'(send_at(Source, long_frame, sim_at(open + Offsets[r]) - (long_frame.len + 8) * 0.8));
      round.push_back(long_frame);
      for (int i = 0; i < Shorts; i++) begin
        sl_tb_frame short_frame = make(MinFrameBytes, unicast_da());
        send(Source, short_frame);
        round.push_back(short_frame);
      end
      foreach (round[i]) sent.push_back(round[i]);

      limit = sim_at(open + Offsets[r]) + WaitCycles * Cycle;
      while (!delivered(round) && $realtime < limit) env.axi.cycles(40);
      if (!delivered(round)) begin
        int left = 0;
        foreach (round[i]) if (round[i].dest[Target] != null && round[i].dest[Target].done) left++;
        sl_tb_log::error($sformatf(
                         "queue %0d of port %0d: %0d of %0d frames left in %0d cycles of %0d ns, with the frame of %0d stored bytes (%0.0f ns) at the head and the gate open %0d ns per cycle",
                         Queue, Target, left, round.size(), WaitCycles, Cycle, LongStored,
                         0.8 * sl_tb_gates::fit_bytes(LongStored), Cycle - Entry));
        stuck_round = r;
        env.write(reg_port(Target, PortGateCtrl), 32'h0);
        break;
      end
    end
    env.drain();
    check_starts();
  endtask
endclass

// =============================================================================
// top_gate_step_hold, top_gate_step_back: gates and hold across a time step
// =============================================================================

class sl_tb_test_gate_step extends sl_tb_test_gate;
  localparam longint Entry = 600;
  localparam longint Cycle = 2 * Entry;
  localparam real    StepNs = 50000.0;
  localparam real    StepPhase = 150.0;
  localparam int     Source = 0;
  localparam int     Loaded = 16;
  localparam real    IdleBound = 200.0;
  localparam real    Margin = 30.0;
  localparam real    GateSlack = 12.5;

  bit                backward;
  longint            hold_advance;
  bit                polling;
  realtime           poll_until = 1.0e15;
  realtime           step_sim = 1.0e15;
  int                reads_checked;
  int                reads_frozen;
  int                wrong_reads;
  string             first_wrong;
  realtime           last_wrong;

  function new(sl_tb_env env, bit backward);
    super.new(env, backward ? "top_gate_step_back" : "top_gate_step_hold", 0);
    this.backward = backward;
    hold_advance  = backward ? 100 : 0;
    sl_tb_log::max_errors = 60;
  endfunction

  // A list whose base lies far in the past, so that core time stays past
  // the base across the step. It takes effect at the first cycle start 512 ns
  // or more after the request.
  task schedule_now(longint intervals[$], bit [8:0] bits[$]);
    longint         base = start_after(env.clock_model.now() - 4.0 * StepNs, Cycle);
    sl_tb_gate_list list;
    bit [31:0]      status;
    env.write(reg_port(Target, PortAdminBaseLo), base[31:0]);
    env.write(reg_port(Target, PortAdminBaseHi), base[63:32]);
    env.write(reg_port(Target, PortAdminCycle), 32'(Cycle));
    env.write(reg_port(Target, PortAdminLen), intervals.size());
    foreach (intervals[e]) begin
      env.write(reg_gate_entry(Target, e, 0), 32'(intervals[e]));
      env.write(reg_gate_entry(Target, e, 1), 32'(bits[e]));
    end
    env.write(reg_port(Target, PortGateCtrl), 32'h1);
    env.write(reg_port(Target, PortGateCtrl), 32'h3);
    list = env.gates.oper[Target][$];
    wait_until(list.from_sim + 400.0);
    env.read_into(reg_port(Target, PortGateStatus), status);
    if (!status[0] || status[1])
      sl_tb_log::error($sformatf("port %0d: GATE_STATUS %08h after the new list took effect",
                                 Target, status));
  endtask

  // GATE_STATUS against the model wherever the model gives one value over the
  // read, allowing a change to come 12.5 ns late
  task poll_status();
    bit [31:0] value;
    while (polling) begin
      realtime  asked = $realtime;
      realtime  answered;
      bit [7:0] gates;
      bit       hold;
      env.read_into(reg_port(Target, PortGateStatus), value);
      answered = $realtime;
      if (answered > poll_until) break;
      gates = env.gates.gates_sim(Target, answered);
      hold  = env.gates.hold_sim(Target, answered);
      if (gates != env.gates.gates_sim(Target, asked - GateSlack) ||
          hold != env.gates.hold_sim(Target, asked - GateSlack)) continue;
      reads_checked++;
      if (asked >= step_sim) reads_frozen++;
      if (value[23:16] != gates || value[24] != hold || !value[0]) begin
        if (wrong_reads == 0)
          first_wrong = $sformatf("%08h at %0.1f ns (%0.1f ns after the step), expected gates %02h and %s",
                                  value, answered, answered - step_sim, gates,
                                  hold ? "hold" : "no hold");
        last_wrong = answered;
        wrong_reads++;
      end
    end
    if (wrong_reads > 0)
      sl_tb_log::error($sformatf("GATE_STATUS of port %0d read wrong %0d times, up to %0.1f ns after the time step, first %s",
                                 Target, wrong_reads, last_wrong - step_sim, first_wrong));
  endtask

  // From the step until hold is due again in the restarted list, the
  // preemptable frames of queue 0 must not be held: no fragment ends with an
  // mCRC and the line does not idle while frames wait
  function void check_line(realtime from, realtime upto);
    sl_tb_packet packets[$] = env.monitors[Target].packets;
    realtime     busy_until = from;
    int          cut = 0;
    foreach (packets[i]) begin
      sl_tb_packet packet = packets[i];
      if (packet.t_end <= from) continue;
      if (packet.t_start >= upto) break;
      if (packet.t_start - busy_until > IdleBound)
        sl_tb_log::error($sformatf("port %0d idled from %0.1f to %0.1f ns, %0.1f ns after the time step, with frames of queue 0 waiting and no hold due",
                                   Target, busy_until, packet.t_start, busy_until - from));
      if (packet.kind != PacketExpress && !packet.last && packet.t_end < upto) begin
        cut++;
        if (cut <= 3)
          sl_tb_log::error($sformatf("port %0d: a preemptable fragment ended with an mCRC at %0.1f ns, %0.1f ns after the time step, so hold was raised before the list restarted",
                                     Target, packet.t_end, packet.t_end - from));
      end
      if (packet.t_end > busy_until) busy_until = packet.t_end;
    end
    if (upto - busy_until > IdleBound)
      sl_tb_log::error($sformatf("port %0d idled from %0.1f ns, %0.1f ns after the time step, with frames of queue 0 waiting and no hold due",
                                 Target, busy_until, busy_until - from));
  endfunction

  virtual task body();
    longint           intervals[$] = '{Entry, Entry};
    bit [8:0]         bits[$] = '{9'h00F, 9'h1F0};
    real              step_cycle;
    realtime          upto;
    sl_tb_gate_freeze freeze;

    preempt_queue0(Target);
    env.write(reg_port(Target, PortHoldAdvance), 32'(hold_advance));
    env.set_default_mask(Source, NumPorts'(1) << Target);
    schedule_now(intervals, bits);

    // Preemptable frames of queue 0 at line rate, so frames wait throughout
    for (int i = 0; i < Loaded; i++) send(Source, make(1518, unicast_da()));

    // The step comes while entry 0 of a cycle runs
    step_cycle = env.gates.cycle_start_from(env.gates.oper[Target][$],
                                            env.clock_model.now() + 8000.0);
    wait_until(sim_at(step_cycle + 20.0));
    polling = 1'b1;
    fork
      poll_status();
    join_none
    wait_until(sim_at(step_cycle + StepPhase));
    env.clock_model.step(backward ? -StepNs : StepNs);
    do env.axi.cycles(1); while (env.clock_model.step_pending);
    step_sim = env.clock_model.step_at[$];
    sl_tb_log::info($sformatf("time step of %0.0f ns, %0.0f ns into entry 0", backward ? -StepNs :
                              StepNs, StepPhase));

    freeze = env.gates.freeze_at(Target, step_sim);
    if (freeze == null) begin
      sl_tb_log::error("the model does not hold the gates across the step");
      polling = 1'b0;
      env.drain();
      return;
    end
    if (!freeze.restart_known)
      sl_tb_log::error("the restart after the step falls near a cycle start, so it is not known");
    upto       = freeze.restart_sim + Entry - hold_advance - Margin;
    poll_until = upto;
    wait_until(upto + 100.0);
    polling = 1'b0;
    env.drain();
    check_line(step_sim, upto);
    measured($sformatf("step of %0.0f ns %0.0f ns into entry 0, restart %0.1f ns after it, hold advance %0d ns, %0d GATE_STATUS reads checked, %0d of them between the step and hold due after the restart",
                       backward ? -StepNs : StepNs, StepPhase, freeze.restart_sim - step_sim,
                       hold_advance, reads_checked, reads_frozen));
    if (reads_frozen < 10)
      sl_tb_log::error($sformatf("only %0d GATE_STATUS reads between the step and the restart",
                                 reads_frozen));
  endtask
endclass

// =============================================================================
// top_class_change_order: a queue's later frame after a class change
// =============================================================================

class sl_tb_test_class_change_order extends sl_tb_test_preempt;
  localparam int  Ingress = 0;
  localparam int  Egress = 1;
  localparam int  Queue = 2;
  localparam int  Rounds = 8;
  // The write of QUEUE_PREEMPT is issued from 20 ns after the first frame's
  // Start and answered by 300 ns after it
  localparam real FirstOffset = 20.0;
  localparam real LastOffset = 260.0;
  localparam real WriteBound = 300.0;

  function new(sl_tb_env env);
    super.new(env, "top_class_change_order", 0);
    sl_tb_log::max_errors = 60;
  endfunction

  function sl_tb_packet packet_of(int unsigned id);
    foreach (env.monitors[Egress].packets[i])
      if (env.monitors[Egress].packets[i].id == id) return env.monitors[Egress].packets[i];
    return null;
  endfunction

  virtual task body();
    bit [23:0] map;

    for (int pcp = 0; pcp < 8; pcp++) map[3*pcp+:3] = 3'(Queue);
    env.set_pcp_map(Ingress, map);
    env.set_default_mask(Ingress, NumPorts'(1) << Egress);
    env.sb.fragments_required[Egress] = 1'b1;

    for (int r = 0; r < Rounds; r++) begin
      realtime     offset = FirstOffset + (LastOffset - FirstOffset) * r / (Rounds - 1);
      sl_tb_frame  first = make(1518, unicast_da());
      sl_tb_frame  second = make(88, unicast_da());
      realtime     t0;
      realtime     issued;
      realtime     answered;
      sl_tb_packet first_end;
      sl_tb_packet second_start;

      env.write(reg_port(Egress, PortQueuePreempt), 32'h1 << Queue);
      send(Ingress, first);
      wait_sending(Egress, 0, 1'b1, "preemptable start of the first frame");
      t0 = env.monitors[Egress].packet.t_start;
      wait_until(t0 + offset);
      issued = $realtime;
      env.write(reg_port(Egress, PortQueuePreempt), 32'h0);
      answered = $realtime;
      if (issued < t0 + FirstOffset || answered > t0 + WriteBound)
        sl_tb_log::error($sformatf("QUEUE_PREEMPT was written from %0.1f to %0.1f ns after the first frame's Start, outside %0.0f to %0.0f ns",
                                   issued - t0, answered - t0, FirstOffset, WriteBound));
      void'(send_at(Ingress, second, $realtime));
      env.wait_delivered(first, 20000.0);
      env.wait_delivered(second, 20000.0);

      // Order on the line: the later frame starts after the last fragment
      // of the earlier one
      first_end    = packet_of(first.id);
      second_start = packet_of(second.id);
      if (first_end == null || second_start == null) begin
        sl_tb_log::error($sformatf("round %0d: the two frames were not both seen on port %0d", r,
                                   Egress));
        continue;
      end
      measured($sformatf("round %0d: write %0.1f to %0.1f ns after the first frame's Start, second frame from %0.1f ns, first frame's last fragment ends at %0.1f ns",
                         r, issued - t0, answered - t0, second_start.t_start - t0,
                         first_end.t_end - t0));
      if (second_start.t_start < first_end.t_end)
        sl_tb_log::error($sformatf(
                         "round %0d: %s of queue %0d started on port %0d at t0 + %0.1f ns, before the last fragment of %s, queued ahead of it, ended at t0 + %0.1f ns (QUEUE_PREEMPT written 0 at t0 + %0.1f ns)",
                         r, second.describe(), Queue, Egress, second_start.t_start - t0,
                         first.describe(), first_end.t_end - t0, answered - t0));
    end
    env.drain();
  endtask
endclass

// =============================================================================
// Test by name
// =============================================================================

function automatic sl_tb_test sl_tb_make_mend_test(string name, sl_tb_env env);
  sl_tb_test_wd_pending         wd_pending;
  sl_tb_test_gate_long_open     gate_long_open;
  sl_tb_test_gate_step          gate_step;
  sl_tb_test_class_change_order class_change;
  case (name)
    "top_wd_pending_outcome": begin
      wd_pending = new(env, sl_tb_test_wd_pending::Good);
      return wd_pending;
    end
    "top_wd_pending_critical": begin
      wd_pending = new(env, sl_tb_test_wd_pending::Critical);
      return wd_pending;
    end
    "top_wd_pending_failed": begin
      wd_pending = new(env, sl_tb_test_wd_pending::Failed);
      return wd_pending;
    end
    "top_gate_long_open": begin
      gate_long_open = new(env);
      return gate_long_open;
    end
    "top_gate_step_hold": begin
      gate_step = new(env, 1'b0);
      return gate_step;
    end
    "top_gate_step_back": begin
      gate_step = new(env, 1'b1);
      return gate_step;
    end
    "top_class_change_order": begin
      class_change = new(env);
      return class_change;
    end
    default: return null;
  endcase
endfunction
