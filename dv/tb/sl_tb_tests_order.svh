// =============================================================================
// sl_tb_tests_order.svh: consecutive misses counted in window order
// =============================================================================

// =============================================================================
// top_wd_order_two: two closed windows of a stream wait together
// =============================================================================

class sl_tb_test_wd_order extends sl_tb_test_wd;
  localparam longint Window = 400;
  localparam int     Threshold = 2;
  localparam int     Windows = 13;
  localparam int     MaxFrame = 2040;
  localparam int     LongBytes = 2000;
  localparam real    BeforeClose = 30.0;
  localparam real    AfterOpen = 100.0;
  localparam real    QuietAfterClose = 300.0;
  localparam int     PathA = 1;
  localparam int     PathB = 2;
  localparam int     StopPort = 3;
  // Flag within 80 ns of the close, late flag within 2 us and 80 ns of it
  localparam real    FlagBound = 80.0;
  localparam real    LateBound = 2080.0;
  // The alarm follows the flag of window k+9 once the service engine has
  // counted it, allowed here up to 8 core cycles past the flag's bound
  localparam real    AlarmSlack = 20.0;

  // Window k+j by j: missing or not, and the count once its end is known
  localparam bit     Missing[Windows] = '{0, 1, 0, 1, 0, 0, 0, 0, 1, 1, 0, 0, 0};
  localparam int     Count[Windows] = '{0, 1, 0, 1, 0, 0, 0, 0, 1, 2, 0, 0, 0};
  // Closes after which no window of the stream waits for an outcome
  localparam bit     Quiet[Windows] = '{1, 0, 0, 1, 1, 1, 1, 0, 0, 1, 1, 1, 1};
  localparam int     LastOfFirst = 6;
  localparam int     AlarmWindow = 9;

  int                stream;
  realtime           flags[$];
  real               missing_closes[$];
  realtime           rises[$];

  function new(sl_tb_env env, string name = "top_wd_order_two");
    super.new(env, name, 0);
    sl_tb_log::max_errors = 60;
  endfunction

  // Outputs registered at the previous core edge
  task watch_outputs();
    realtime period = env.core_vif.period_ns;
    bit      level = 1'b0;
    forever begin
      @(posedge env.time_vif.clk);
      if (env.time_vif.rst_n !== 1'b1) continue;
      if (env.time_vif.wd_missing[stream] === 1'b1) flags.push_back($realtime - period);
      if (env.time_vif.wd_event_valid === 1'b1 && env.time_vif.wd_event.stream == stream &&
          env.time_vif.wd_event.verdict == VerdictMissing)
        missing_closes.push_back(sl_tb_time::decode(env.time_vif.wd_event.stamp));
      if (env.time_vif.wd_alarm === 1'b1 && !level) rises.push_back($realtime - period);
      level = env.time_vif.wd_alarm === 1'b1;
    end
  endtask

  // Window of the sequence whose close lies before the instant
  function string after_close(real closes[$], realtime at);
    int found = -1;
    foreach (closes[i]) if (sim_at(closes[i]) <= at) found = i;
    if (found < 0) return "before the close of window k";
    return $sformatf("%0.1f ns after the close of window k+%0d", at - sim_at(closes[found]), found);
  endfunction

  function int window_of_close(real closes[$], real close);
    foreach (closes[i]) if (closes[i] - close < 0.5 && close - closes[i] < 0.5) return i;
    return -1;
  endfunction

  // WD_STATUS against the model and against the count the sequence gives
  task check_status(int j);
    bit [31:0] value;
    int        model_count = env.wd.consecutive[stream];
    env.read_into(reg_stream(stream, StreamWdStatus), value);
    measured($sformatf("WD_STATUS %08h after the close of window k+%0d, model count %0d", value, j,
                       model_count));
    if (model_count != Count[j])
      sl_tb_log::error($sformatf("the model counts %0d consecutive misses after the close of window k+%0d, the sequence %0d",
                                 model_count, j, Count[j]));
    if (!value[0] || value[15:8] != model_count)
      sl_tb_log::error($sformatf("WD_STATUS of stream %0d reads %08h %0.0f ns after the close of window k+%0d, expected armed with %0d consecutive misses",
                                 stream, value, QuietAfterClose, j, model_count));
  endtask

  virtual task body();
    int                used[$];
    longint            period;
    longint            start;
    longint            first;
    real               now;
    real               closes[$];
    sl_tb_frame        frames[Windows];
    realtime           issued;
    realtime           second_from;
    bit [31:0]         value;
    bit [NumPorts-1:0] stop_mask = NumPorts'(1) << StopPort;
    int                expected_flags[$];

    wait_locked();
    env.write(RegMaxFrameLen, 32'(MaxFrame));
    enable_stops(stop_mask);
    set_template();
    stream = pick_stream(used);
    tag_stream(stream, NumPorts'(1) << Dest, 0, '0, 3'b000);

    // The schedule starts in the past, and window k closes at least 4 us ahead
    period = $urandom_range(1060, 1024);
    now    = env.clock_model.now();
    start  = longint'($floor(now)) - 40 * period - longint'($urandom_range(period - 1, 0));
    first  = longint'($ceil((now + 4000.0 - real'(start) - real'(Window)) / real'(period)));
    for (int j = 0; j <= Windows; j++) closes.push_back(real'(start + (first + j) * period + Window));
    env.write(reg_stream(stream, StreamWdStartLo), start[31:0]);
    env.write(reg_stream(stream, StreamWdStartHi), start[63:32]);
    env.write(reg_stream(stream, StreamWdPeriod), 32'(period));
    env.write(reg_stream(stream, StreamWdWindow), 32'(Window));
    fork
      watch_outputs();
    join_none
    measured($sformatf("stream %0d, period %0d ns, window %0d ns, threshold %0d", stream, period,
                       Window, Threshold));

    // The commit falls in the gap before window k, so k is the first window
    wait_until(sim_at(closes[0] - Window - 400.0));
    issued = $realtime;
    env.write(reg_stream(stream, StreamWdCtrl), {16'h0, 8'(Threshold), 8'h03});
    if (env.clock_model.at(issued) <= closes[0] - period ||
        env.clock_model.now() >= closes[0] - Window - 250.0)
      sl_tb_log::error("the commit of the stream left the gap before window k");

    // Sequence 1
    frames[0] = frame_stamped(PathA, stream, closes[0] - Window + AfterOpen, MinFrameBytes,
                              4 * $urandom_range(1, 0), 0);
    frames[1] = frame_stamped(PathA, stream, closes[1] - BeforeClose, LongBytes,
                              4 * $urandom_range(1, 0), 1, 1'b1);
    frames[2] = frame_stamped(PathB, stream, closes[2] - BeforeClose, MinFrameBytes,
                              4 * $urandom_range(1, 0), 2);
    for (int j = 4; j <= LastOfFirst; j++)
      frames[j] = frame_stamped(PathA, stream, closes[j] - Window + AfterOpen, MinFrameBytes,
                                4 * $urandom_range(1, 0), j);

    // Sequence 2
    frames[7] = frame_stamped(PathA, stream, closes[7] - BeforeClose, LongBytes,
                              4 * $urandom_range(1, 0), 7);
    frames[8] = frame_stamped(PathB, stream, closes[8] - BeforeClose, MinFrameBytes,
                              4 * $urandom_range(1, 0), 8, 1'b1);
    for (int j = 10; j < Windows; j++)
      frames[j] = frame_stamped(PathA, stream, closes[j] - Window + AfterOpen, MinFrameBytes,
                                4 * $urandom_range(1, 0), j);

    // Counts at quiet points, and WD_ALARM cleared after windows k and k+6
    for (int j = 0; j < Windows; j++) begin
      if (j == 0) begin
        wait_until(sim_at(closes[j] + 150.0));
        env.write(RegWdAlarm, 32'h1);
      end
      wait_until(sim_at(closes[j] + QuietAfterClose));
      if (Quiet[j]) check_status(j);
      if (j == LastOfFirst) begin
        env.read_into(RegWdAlarm, value);
        if (value != 0)
          sl_tb_log::error($sformatf("WD_ALARM reads %08h after the close of window k+%0d, expected no alarm in sequence 1",
                                     value, j));
        env.read_into(RegEstopInjected, value);
        if (value != 0)
          sl_tb_log::error($sformatf("ESTOP_INJECTED reads %0d after sequence 1, expected no injected stop",
                                     value));
        env.write(RegWdAlarm, 32'h1);
        second_from = $realtime;
      end
      if (j == AlarmWindow) begin
        env.read_into(RegWdAlarm, value);
        if (!value[0] || value[31:16] != stream)
          sl_tb_log::error($sformatf("WD_ALARM reads %08h after the close of window k+%0d, expected raised by stream %0d",
                                     value, j, stream));
      end
    end

    // Later windows would miss, so the stream is disabled first
    env.write(reg_stream(stream, StreamWdCtrl), 32'h0);
    if (env.clock_model.now() >= closes[Windows] - 100.0)
      sl_tb_log::error("the stream was disabled too close to the close of window k+13");
    wait_ns(LateBound + 500.0);
    env.read_into(RegEstopInjected, value);
    measured($sformatf("ESTOP_INJECTED %0d at the end, model %0d", value, env.model.estop.injected));
    if (value != 1)
      sl_tb_log::error($sformatf("ESTOP_INJECTED reads %0d at the end, expected the one stop of sequence 2",
                                 value));

    // Verdicts
    foreach (frames[j]) begin
      if (frames[j] == null) continue;
      if (frames[j].wd == null || !frames[j].wd.matched || frames[j].wd.given != VerdictOnTime)
        sl_tb_log::error($sformatf("%s in window k+%0d: verdict %s, expected on time", frames[j].describe(),
                                   j, frames[j].wd == null || !frames[j].wd.matched ? "none" :
                                   sl_tb_verdict_name(frames[j].wd.given)));
    end

    // Missing events name their windows by the close
    foreach (missing_closes[i]) begin
      int j = window_of_close(closes, missing_closes[i]);
      if (j < 0 || j >= Windows)
        sl_tb_log::error($sformatf("missing event of stream %0d with close %0.3f names no window k to k+12",
                                   stream, missing_closes[i]));
      else if (!Missing[j])
        sl_tb_log::error($sformatf("missing event of stream %0d for window k+%0d, which was satisfied",
                                   stream, j));
    end
    for (int j = 0; j < Windows; j++) begin
      int events = 0;
      if (!Missing[j]) continue;
      expected_flags.push_back(j);
      foreach (missing_closes[i]) if (window_of_close(closes, missing_closes[i]) == j) events++;
      if (events != 1)
        sl_tb_log::error($sformatf("window k+%0d has %0d missing events, expected 1", j, events));
    end

    // Flags in window order: a failed frame's window after its Terminate and
    // within the late bound, an empty window within 80 ns of its close
    if (flags.size() != expected_flags.size())
      sl_tb_log::error($sformatf("%0d flags on wd_missing_o[%0d], expected %0d, for windows k+1, k+3, k+8 and k+9",
                                 flags.size(), stream, expected_flags.size()));
    foreach (flags[i]) begin
      int      j;
      realtime close_sim;
      realtime lo;
      realtime hi;
      if (i >= expected_flags.size()) begin
        sl_tb_log::error($sformatf("wd_missing_o[%0d] pulsed at %0.1f ns, %s, with no window left missing",
                                   stream, flags[i], after_close(closes, flags[i])));
        continue;
      end
      j         = expected_flags[i];
      close_sim = sim_at(closes[j]);
      lo        = frames[j] != null ? frames[j].t_end : close_sim;
      hi        = close_sim + (frames[j] != null ? LateBound : FlagBound);
      measured($sformatf("flag %0d %0.1f ns after the close of window k+%0d", i, flags[i] - close_sim, j));
      if (flags[i] < lo || flags[i] > hi)
        sl_tb_log::error($sformatf("flag %0d of stream %0d at %0.1f ns, %s, expected for window k+%0d from %0.1f to %0.1f ns after its close",
                                   i, stream, flags[i], after_close(closes, flags[i]), j,
                                   lo - close_sim, hi - close_sim));
    end

    // Alarm: none in sequence 1, one at the end of window k+9
    foreach (rises[i]) begin
      realtime due_lo = flags.size() > 3 ? flags[3] : sim_at(closes[AlarmWindow]);
      realtime due_hi = sim_at(closes[AlarmWindow]) + FlagBound + AlarmSlack;
      if (rises[i] < second_from) begin
        sl_tb_log::error($sformatf("wd_alarm_o rose at %0.1f ns, %s, in sequence 1, where no two misses of stream %0d are consecutive in window order",
                                   rises[i], after_close(closes, rises[i]), stream));
        continue;
      end
      measured($sformatf("wd_alarm_o rose %s", after_close(closes, rises[i])));
      if (rises[i] < due_lo || rises[i] > due_hi)
        sl_tb_log::error($sformatf("wd_alarm_o rose at %0.1f ns, %s, expected from the flag of window k+%0d to %0.0f ns after its close",
                                   rises[i], after_close(closes, rises[i]), AlarmWindow,
                                   FlagBound + AlarmSlack));
    end
    begin
      int second = 0;
      foreach (rises[i]) if (rises[i] >= second_from) second++;
      if (second != 1)
        sl_tb_log::error($sformatf("wd_alarm_o rose %0d times in sequence 2, expected once at the end of window k+%0d, whose miss follows that of window k+8",
                                   second, AlarmWindow));
    end
    env.write(RegWdAlarm, 32'h1);
  endtask
endclass

// =============================================================================
// top_wd_order_step: a window ends after a re-arming step
// =============================================================================

class sl_tb_test_wd_order_step extends sl_tb_test_wd_order;
  localparam int  StepWindows = 15;
  localparam real StepAfterClose = 200.0;
  // Read between the outcome of the long frame and the next close
  localparam real ReadAfterStep = 1900.0;

  // Window k+j by j: missing or not, the count once its end is known, and
  // the windows that the two steps pass over
  localparam bit  StepMissing[StepWindows] = '{0, 1, 0, 0, 0, 1, 0, 0, 1, 1, 0, 0, 1, 0, 0};
  localparam int  StepCount[StepWindows] = '{0, 1, 0, 0, 0, 1, 0, 0, 1, 2, 0, 0, 3, 0, 0};
  localparam bit  PassedOver[StepWindows] = '{0, 0, 0, 1, 1, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0};
  localparam int  FirstStep = 2;
  localparam int  SecondStep = 9;
  localparam int  LastOfFirst = 7;

  realtime        steps_sim[$];
  realtime        close_sims[StepWindows];

  function new(sl_tb_env env);
    super.new(env, "top_wd_order_step");
  endfunction

  // Closes as simulation instants, taken in the time base they lie in
  function void note_closes(real closes[$], int from, int upto);
    for (int j = from; j <= upto; j++) close_sims[j] = sim_at(closes[j]);
  endfunction

  // WD_STATUS against the model and against the count the sequence gives
  task check_count(int expected, string where);
    bit [31:0] value;
    int        model_count = env.wd.consecutive[stream];
    env.read_into(reg_stream(stream, StreamWdStatus), value);
    measured($sformatf("WD_STATUS %08h %s, model count %0d", value, where, model_count));
    if (model_count != expected)
      sl_tb_log::error($sformatf("the model counts %0d consecutive misses %s, the sequence %0d",
                                 model_count, where, expected));
    if (!value[0] || value[15:8] != expected)
      sl_tb_log::error($sformatf("WD_STATUS of stream %0d reads %08h %s, expected armed with %0d consecutive misses",
                                 stream, value, where, expected));
  endtask

  // A step larger than REARM_THRESH, applied at the next core edge
  task step_forward(real delta, int j, real close);
    env.clock_model.step(delta);
    do env.axi.cycles(1); while (env.clock_model.step_pending);
    steps_sim.push_back($realtime);
    measured($sformatf("time step of %0.0f ns %0.1f ns after the close of window k+%0d", delta,
                       env.clock_model.now() - delta - close, j));
  endtask

  virtual task body();
    int                used[$];
    longint            period;
    longint            start;
    longint            first;
    real               now;
    real               closes[$];
    real               delta;
    sl_tb_frame        frames[StepWindows];
    realtime           issued;
    realtime           second_from;
    bit [31:0]         value;
    bit [NumPorts-1:0] stop_mask = NumPorts'(1) << StopPort;
    int                expected_flags[$];
    realtime           alarm_lo;
    realtime           alarm_hi;

    wait_locked();
    env.write(RegMaxFrameLen, 32'(MaxFrame));
    enable_stops(stop_mask);
    set_template();
    stream = pick_stream(used);
    tag_stream(stream, NumPorts'(1) << Dest, 0, '0, 3'b000);

    // The period leaves room for the outcome of the long frame and a read
    // of the count between a step and the next close
    period = $urandom_range(2600, 2500);
    delta  = real'(2 * period - 100);
    now    = env.clock_model.now();
    start  = longint'($floor(now)) - 40 * period - longint'($urandom_range(period - 1, 0));
    first  = longint'($ceil((now + 4000.0 - real'(start) - real'(Window)) / real'(period)));
    for (int j = 0; j <= StepWindows; j++) closes.push_back(real'(start + (first + j) * period + Window));
    env.write(reg_stream(stream, StreamWdStartLo), start[31:0]);
    env.write(reg_stream(stream, StreamWdStartHi), start[63:32]);
    env.write(reg_stream(stream, StreamWdPeriod), 32'(period));
    env.write(reg_stream(stream, StreamWdWindow), 32'(Window));
    fork
      watch_outputs();
    join_none
    measured($sformatf("stream %0d, period %0d ns, window %0d ns, threshold %0d, steps of %0.0f ns",
                       stream, period, Window, Threshold, delta));

    // The commit falls in the gap before window k, so k is the first window
    wait_until(sim_at(closes[0] - Window - 400.0));
    issued = $realtime;
    env.write(reg_stream(stream, StreamWdCtrl), {16'h0, 8'(Threshold), 8'h03});
    if (env.clock_model.at(issued) <= closes[0] - period ||
        env.clock_model.now() >= closes[0] - Window - 250.0)
      sl_tb_log::error("the commit of the stream left the gap before window k");

    // Phase 1: a good window, a missing one, and a good long frame that
    // ends after the step
    note_closes(closes, 0, FirstStep);
    frames[0] = frame_stamped(PathA, stream, closes[0] - Window + AfterOpen, MinFrameBytes,
                              4 * $urandom_range(1, 0), 0);
    frames[2] = frame_stamped(PathA, stream, closes[2] - BeforeClose, LongBytes,
                              4 * $urandom_range(1, 0), 2);
    wait_until(sim_at(closes[0] + QuietAfterClose));
    check_count(StepCount[0], "after the close of window k");
    env.write(RegWdAlarm, 32'h1);
    wait_until(sim_at(closes[1] + QuietAfterClose));
    check_count(StepCount[1], "after the close of window k+1");

    wait_until(sim_at(closes[FirstStep] + StepAfterClose));
    step_forward(delta, FirstStep, closes[FirstStep]);
    note_closes(closes, FirstStep + 3, SecondStep);
    if (frames[FirstStep].ended)
      sl_tb_log::error("the long frame of window k+2 ended before the step");
    frames[6] = frame_stamped(PathB, stream, closes[6] - Window + AfterOpen, MinFrameBytes,
                              4 * $urandom_range(1, 0), 6);
    frames[7] = frame_stamped(PathA, stream, closes[7] - Window + AfterOpen, MinFrameBytes,
                              4 * $urandom_range(1, 0), 7);
    wait_until(steps_sim[0] + ReadAfterStep);
    if (!frames[FirstStep].ended)
      sl_tb_log::error("the long frame of window k+2 had not ended at the read after the step");
    check_count(0, $sformatf("%0.0f ns after the step, once the long frame of window k+2 is good",
                             ReadAfterStep));
    for (int j = 5; j <= LastOfFirst; j++) begin
      wait_until(sim_at(closes[j] + QuietAfterClose));
      check_count(StepCount[j], $sformatf("after the close of window k+%0d", j));
    end
    env.read_into(RegWdAlarm, value);
    if (value != 0)
      sl_tb_log::error($sformatf("WD_ALARM reads %08h after the close of window k+%0d, expected no alarm in phase 1",
                                 value, LastOfFirst));
    env.read_into(RegEstopInjected, value);
    if (value != 0)
      sl_tb_log::error($sformatf("ESTOP_INJECTED reads %0d after phase 1, expected no injected stop",
                                 value));
    env.write(RegWdAlarm, 32'h1);
    second_from = $realtime;

    // Phase 2: a missing window, and a long frame that fails after the step
    frames[SecondStep] = frame_stamped(PathB, stream, closes[SecondStep] - BeforeClose, LongBytes,
                                       4 * $urandom_range(1, 0), SecondStep, 1'b1);
    wait_until(sim_at(closes[8] + QuietAfterClose));
    check_count(StepCount[8], "after the close of window k+8");
    wait_until(sim_at(closes[SecondStep] + StepAfterClose));
    step_forward(delta, SecondStep, closes[SecondStep]);
    note_closes(closes, SecondStep + 3, StepWindows - 1);
    if (frames[SecondStep].ended)
      sl_tb_log::error("the long frame of window k+9 ended before the step");
    frames[13] = frame_stamped(PathA, stream, closes[13] - Window + AfterOpen, MinFrameBytes,
                               4 * $urandom_range(1, 0), 13);
    frames[14] = frame_stamped(PathB, stream, closes[14] - Window + AfterOpen, MinFrameBytes,
                               4 * $urandom_range(1, 0), 14);
    wait_until(steps_sim[1] + ReadAfterStep);
    check_count(StepCount[SecondStep],
                $sformatf("%0.0f ns after the step, once the long frame of window k+9 has failed",
                          ReadAfterStep));
    env.read_into(RegWdAlarm, value);
    if (!value[0] || value[31:16] != stream)
      sl_tb_log::error($sformatf("WD_ALARM reads %08h %0.0f ns after the second step, expected raised by stream %0d",
                                 value, ReadAfterStep, stream));
    for (int j = 12; j < StepWindows; j++) begin
      wait_until(sim_at(closes[j] + QuietAfterClose));
      check_count(StepCount[j], $sformatf("after the close of window k+%0d", j));
    end

    // Later windows would miss, so the stream is disabled first
    env.write(reg_stream(stream, StreamWdCtrl), 32'h0);
    if (env.clock_model.now() >= closes[StepWindows] - 100.0)
      sl_tb_log::error("the stream was disabled too close to the close of window k+15");
    wait_ns(LateBound + 500.0);
    env.read_into(RegEstopInjected, value);
    measured($sformatf("ESTOP_INJECTED %0d at the end, model %0d", value, env.model.estop.injected));
    if (value != 1)
      sl_tb_log::error($sformatf("ESTOP_INJECTED reads %0d at the end, expected the one stop of phase 2",
                                 value));

    // Verdicts
    foreach (frames[j]) begin
      if (frames[j] == null) continue;
      if (frames[j].wd == null || !frames[j].wd.matched || frames[j].wd.given != VerdictOnTime)
        sl_tb_log::error($sformatf("%s in window k+%0d: verdict %s, expected on time", frames[j].describe(),
                                   j, frames[j].wd == null || !frames[j].wd.matched ? "none" :
                                   sl_tb_verdict_name(frames[j].wd.given)));
    end

    // Missing events name their windows by the close, and the windows that
    // a step passed over give none
    foreach (missing_closes[i]) begin
      int j = window_of_close(closes, missing_closes[i]);
      if (j < 0 || j >= StepWindows)
        sl_tb_log::error($sformatf("missing event of stream %0d with close %0.3f names no window k to k+14",
                                   stream, missing_closes[i]));
      else if (PassedOver[j])
        sl_tb_log::error($sformatf("missing event of stream %0d for window k+%0d, which a step passed over",
                                   stream, j));
      else if (!StepMissing[j])
        sl_tb_log::error($sformatf("missing event of stream %0d for window k+%0d, which was satisfied",
                                   stream, j));
    end
    for (int j = 0; j < StepWindows; j++) begin
      int events = 0;
      if (!StepMissing[j]) continue;
      expected_flags.push_back(j);
      foreach (missing_closes[i]) if (window_of_close(closes, missing_closes[i]) == j) events++;
      if (events != 1)
        sl_tb_log::error($sformatf("window k+%0d has %0d missing events, expected 1", j, events));
    end

    // Flags in window order: the failed long frame's window after its
    // Terminate and within the late bound, an empty window within 80 ns of
    // its close. Closes after a step lie in the time base after it.
    if (flags.size() != expected_flags.size())
      sl_tb_log::error($sformatf("%0d flags on wd_missing_o[%0d], expected %0d, for windows k+1, k+5, k+8, k+9 and k+12",
                                 flags.size(), stream, expected_flags.size()));
    foreach (flags[i]) begin
      int      j;
      realtime close_sim;
      realtime lo;
      realtime hi;
      if (i >= expected_flags.size()) begin
        sl_tb_log::error($sformatf("wd_missing_o[%0d] pulsed at %0.1f ns with no window left missing",
                                   stream, flags[i]));
        continue;
      end
      j         = expected_flags[i];
      close_sim = close_sims[j];
      lo        = frames[j] != null ? frames[j].t_end : close_sim;
      hi        = close_sim + (frames[j] != null ? LateBound : FlagBound);
      measured($sformatf("flag %0d %0.1f ns after the close of window k+%0d", i, flags[i] - close_sim, j));
      if (flags[i] < lo || flags[i] > hi)
        sl_tb_log::error($sformatf("flag %0d of stream %0d at %0.1f ns, %0.1f ns after the close of window k+%0d, expected from %0.1f to %0.1f ns after it",
                                   i, stream, flags[i], flags[i] - close_sim, j, lo - close_sim,
                                   hi - close_sim));
    end

    // Alarm: none in phase 1, one in phase 2 at the failure of window k+9,
    // which takes the count to the threshold
    alarm_lo = frames[SecondStep].t_end;
    alarm_hi = close_sims[SecondStep] + LateBound + sl_tb_watchdog::AlarmBound;
    foreach (flags[i]) if (i < expected_flags.size() && expected_flags[i] == SecondStep) begin
      alarm_lo = flags[i];
      alarm_hi = flags[i] + sl_tb_watchdog::AlarmBound;
    end
    foreach (rises[i]) begin
      if (rises[i] < second_from) begin
        sl_tb_log::error($sformatf("wd_alarm_o rose at %0.1f ns in phase 1, %0.1f ns after the first step, where no two misses of stream %0d are consecutive in window order",
                                   rises[i], rises[i] - steps_sim[0], stream));
        continue;
      end
      measured($sformatf("wd_alarm_o rose %0.1f ns after the flag of window k+9", rises[i] - alarm_lo));
      if (rises[i] < alarm_lo || rises[i] > alarm_hi)
        sl_tb_log::error($sformatf("wd_alarm_o rose at %0.1f ns, %0.1f ns after the second step, expected from %0.1f to %0.1f ns, from the flag of the failed window k+%0d to %0.0f ns after it",
                                   rises[i], rises[i] - steps_sim[1], alarm_lo, alarm_hi,
                                   SecondStep, sl_tb_watchdog::AlarmBound));
    end
    begin
      int second = 0;
      foreach (rises[i]) if (rises[i] >= second_from) second++;
      if (second != 1)
        sl_tb_log::error($sformatf("wd_alarm_o rose %0d times in phase 2, expected once at the failure of window k+%0d",
                                   second, SecondStep));
    end
    env.write(RegWdAlarm, 32'h1);
  endtask
endclass

// =============================================================================
// Test by name
// =============================================================================

function automatic sl_tb_test sl_tb_make_order_test(string name, sl_tb_env env);
  sl_tb_test_wd_order      wd_order;
  sl_tb_test_wd_order_step wd_order_step;
  case (name)
    "top_wd_order_two": begin
      wd_order = new(env);
      return wd_order;
    end
    "top_wd_order_step": begin
      wd_order_step = new(env);
      return wd_order_step;
    end
    default: return null;
  endcase
endfunction
