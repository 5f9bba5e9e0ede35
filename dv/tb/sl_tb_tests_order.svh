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

  // WD_STATUS against the model and against the expected count
  task check_count(int expected, string where);
    bit [31:0] value;
    int        model_count = env.wd.consecutive[stream];
    env.read_into(reg_stream(stream, StreamWdStatus), value);
    measured($sformatf("WD_STATUS %08h %s, model count %0d", value, where, model_count));
    if (model_count != expected)
      sl_tb_log::error($sformatf("the model counts %0d consecutive misses %s, expected %0d",
                                 model_count, where, expected));
    if (!value[0] || value[15:8] != expected)
      sl_tb_log::error($sformatf("WD_STATUS of stream %0d reads %08h %s, expected armed with %0d consecutive misses",
                                 stream, value, where, expected));
  endtask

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
// Windows in slots, some reached by re-arming steps
// =============================================================================

virtual class sl_tb_test_wd_slots extends sl_tb_test_wd_order;
  localparam longint SlotWindow = 200;
  localparam int     PathC = 3;
  // A window whose frame starts 30 ns before its close is declared once the
  // frame's record is judged, up to 124 ns after its delimiter, so the step
  // after it waits 150 ns. An empty window is declared within 46 ns.
  localparam real    StepAfterFrame = 150.0;
  localparam real    StepAfterEmpty = 110.0;
  // Arming after a step takes about 200 ns and the model allows 300 ns, so
  // the window after a step closes 300 ns or more after it, and its frames
  // start 280 ns or more after it
  localparam real    LeadEmpty = 100.0;
  localparam real    LeadLong = 130.0;
  localparam real    LeadShort = 260.0;
  localparam real    ShortAfterOpen = 20.0;
  localparam real    ReadAfterEnd = 100.0;
  localparam real    ReadAfterClose = 50.0;
  localparam real    LateFlagBound = sl_tb_watchdog::OutcomeBound + FlagBound;

  // Causes of an alarm
  localparam int     AlarmAtFlag = 0;
  localparam int     AlarmAtGood = 1;

  longint            period;
  longint            start;
  longint            first;
  int                threshold;
  int                injected;
  string             slot_name[$];
  longint            slot_k[$];
  real               slot_close[$];
  realtime           slot_close_sim[$];
  bit                slot_missing[$];
  sl_tb_frame        slot_frame[$];
  real               passed_closes[$];
  int                alarm_slot[$];
  int                alarm_cause[$];

  function new(sl_tb_env env, string name);
    super.new(env, name);
  endfunction

  function real close_of(longint k);
    return real'(start + k * period + SlotWindow);
  endfunction

  // Close of a window reached by a step after the close at from
  function realtime stepped_close(realtime from, real step_after, real lead);
    return from + step_after + lead + real'(SlotWindow);
  endfunction

  // ===========================================================================
  // Stream and slots
  // ===========================================================================

  // The schedule starts in the past, and window k closes at least 4 us ahead
  task setup(int alarm_threshold);
    int                used[$];
    real               now;
    realtime           issued;
    bit [NumPorts-1:0] stop_mask = NumPorts'(1) << StopPort;

    threshold = alarm_threshold;
    wait_locked();
    env.write(RegMaxFrameLen, 32'(MaxFrame));
    enable_stops(stop_mask);
    set_template();
    stream = pick_stream(used);
    tag_stream(stream, NumPorts'(1) << Dest, 0, '0, 3'b000);

    period = $urandom_range(1460, 1400);
    now    = env.clock_model.now();
    start  = longint'($floor(now)) - 40 * period - longint'($urandom_range(period - 1, 0));
    first  = longint'($ceil((now + 4000.0 - real'(start) - real'(SlotWindow)) / real'(period)));
    env.write(reg_stream(stream, StreamWdStartLo), start[31:0]);
    env.write(reg_stream(stream, StreamWdStartHi), start[63:32]);
    env.write(reg_stream(stream, StreamWdPeriod), 32'(period));
    env.write(reg_stream(stream, StreamWdWindow), 32'(SlotWindow));
    fork
      watch_outputs();
    join_none
    measured($sformatf("stream %0d, period %0d ns, window %0d ns, threshold %0d", stream, period,
                       SlotWindow, threshold));

    // The commit falls in the gap before window k, so k is the first window
    wait_until(sim_at(close_of(first) - SlotWindow - 400.0));
    issued = $realtime;
    env.write(reg_stream(stream, StreamWdCtrl), {16'h0, 8'(threshold), 8'h03});
    if (env.clock_model.at(issued) <= close_of(first) - period ||
        env.clock_model.now() >= close_of(first) - SlotWindow - 250.0)
      sl_tb_log::error("the commit of the stream left the gap before window k");
  endtask

  // The next window, or the one after it reached by a step larger than
  // REARM_THRESH that lands lead ns before its open
  task next_slot(string name, bit stepped, real step_after, real lead, output int j);
    longint k = slot_k.size() == 0 ? first : slot_k[$] + (stepped ? 2 : 1);
    if (stepped) begin
      real delta;
      wait_until(slot_close_sim[$] + step_after);
      delta = $floor(close_of(k) - real'(SlotWindow) - lead - env.clock_model.now());
      if (delta <= real'(RearmThreshReset))
        sl_tb_log::error($sformatf("the step to window %s of %0.0f ns is not above REARM_THRESH",
                                   name, delta));
      passed_closes.push_back(close_of(k - 1));
      env.clock_model.step(delta);
      do env.axi.cycles(1); while (env.clock_model.step_pending);
      measured($sformatf("time step of %0.0f ns %0.1f ns after the close of window %s, %0.1f ns before the open of window %s",
                         delta, $realtime - slot_close_sim[$], slot_name[$],
                         close_of(k) - real'(SlotWindow) - env.clock_model.now(), name));
      if (env.clock_model.now() >= close_of(k) - real'(SlotWindow))
        sl_tb_log::error($sformatf("the step to window %s landed in it", name));
    end
    j = slot_name.size();
    slot_name.push_back(name);
    slot_k.push_back(k);
    slot_close.push_back(close_of(k));
    slot_close_sim.push_back(sim_at(close_of(k)));
    slot_missing.push_back(1'b0);
    slot_frame.push_back(null);
  endtask

  function void empty_slot(int j);
    slot_missing[j] = 1'b1;
  endfunction

  // A good 64-byte frame that ends well before the close
  function void short_slot(int j, int port, real after_open);
    slot_frame[j] = frame_stamped(port, stream, slot_close[j] - real'(SlotWindow) + after_open,
                                  MinFrameBytes, 4 * $urandom_range(1, 0), j);
  endfunction

  // A frame with its delimiter 30 ns before the close and its end near end_sim
  function void long_slot(int j, int port, realtime end_sim, bit bad);
    real target = slot_close[j] - BeforeClose;
    int  len = int'((end_sim - sim_at(target)) / 0.8);
    if (len > MaxFrame) begin
      sl_tb_log::error($sformatf("the frame of window %s needs %0d bytes, above MAX_FRAME_LEN",
                                 slot_name[j], len));
      len = MaxFrame;
    end
    slot_frame[j]   = frame_stamped(port, stream, target, len, 4 * $urandom_range(1, 0), j, bad);
    slot_missing[j] = bad;
  endfunction

  function void expect_alarm(int j, int cause);
    alarm_slot.push_back(j);
    alarm_cause.push_back(cause);
  endfunction

  // ===========================================================================
  // Reads
  // ===========================================================================

  task settle_slot(int j, int expected);
    wait_until(slot_close_sim[j] + QuietAfterClose);
    check_count(expected, $sformatf("after the close of window %s", slot_name[j]));
  endtask

  // WD_ALARM names the stream and is then cleared, or reads 0
  task check_alarm(bit raised, string where);
    bit [31:0] value;
    env.read_into(RegWdAlarm, value);
    if (raised) begin
      if (!value[0] || value[31:16] != stream)
        sl_tb_log::error($sformatf("WD_ALARM reads %08h %s, expected raised by stream %0d", value,
                                   where, stream));
      env.write(RegWdAlarm, 32'h1);
    end else if (value != 0) begin
      sl_tb_log::error($sformatf("WD_ALARM reads %08h %s, expected no alarm", value, where));
    end
  endtask

  task check_injected(string where);
    bit [31:0] value;
    env.read_into(RegEstopInjected, value);
    measured($sformatf("ESTOP_INJECTED %0d %s, model %0d", value, where, env.model.estop.injected));
    if (value != injected)
      sl_tb_log::error($sformatf("ESTOP_INJECTED reads %0d %s, expected %0d", value, where,
                                 injected));
  endtask

  // Windows that wait together are decided in the order given, the oldest
  // last, after the close of window last. The count stays at held, that of
  // the window before the oldest, until the oldest ends, and is then ended.
  task wait_decisions(int order[$], int last, int held, int ended, string group);
    int oldest = order[$];
    wait_until(slot_close_sim[last] + ReadAfterClose);
    foreach (order[i])
      if (slot_frame[order[i]].ended && slot_frame[order[i]].t_end <= slot_close_sim[last])
        sl_tb_log::error($sformatf("the frame of window %s ended before the close of window %s",
                                   slot_name[order[i]], slot_name[last]));
    check_count(held, $sformatf("with %s waiting", group));
    foreach (order[i]) begin
      int j = order[i];
      if (j == oldest) check_alarm(1'b0, $sformatf("before window %s ends", slot_name[oldest]));
      while (!slot_frame[j].ended) env.axi.cycles(1);
      if (i > 0 && slot_frame[order[i-1]].t_end >= slot_frame[j].t_end)
        sl_tb_log::error($sformatf("the frame of window %s ended before that of window %s",
                                   slot_name[j], slot_name[order[i-1]]));
      if (j == oldest) break;
      wait_until(slot_frame[j].t_end + ReadAfterEnd);
      check_count(held, $sformatf("once window %s is decided and window %s waits", slot_name[j],
                                    slot_name[oldest]));
    end
    wait_until(slot_frame[oldest].t_end + QuietAfterClose);
    check_count(ended, $sformatf("once window %s has ended", slot_name[oldest]));
  endtask

  // ===========================================================================
  // Checks at the end
  // ===========================================================================

  function int slot_of_close(real close);
    foreach (slot_close[j]) if (slot_close[j] - close < 0.5 && close - slot_close[j] < 0.5) return j;
    return -1;
  endfunction

  function bit passed_over(real close);
    foreach (passed_closes[i])
      if (passed_closes[i] - close < 0.5 && close - passed_closes[i] < 0.5) return 1'b1;
    return 1'b0;
  endfunction

  task finish();
    bit [31:0] value;
    realtime   flag_of[];
    int        events_of[];

    // Later windows would miss, so the stream is disabled first
    env.write(reg_stream(stream, StreamWdCtrl), 32'h0);
    if (env.clock_model.now() >= close_of(slot_k[$] + 1) - 100.0)
      sl_tb_log::error("the stream was disabled too close to the close of the window after the last");
    wait_ns(LateBound + 500.0);
    check_injected("at the end");
    check_alarm(1'b0, "at the end");

    // Verdicts
    foreach (slot_frame[j]) begin
      sl_tb_frame frame = slot_frame[j];
      if (frame == null) continue;
      if (frame.wd == null || !frame.wd.matched || frame.wd.given != VerdictOnTime)
        sl_tb_log::error($sformatf("%s in window %s: verdict %s, expected on time", frame.describe(),
                                   slot_name[j], frame.wd == null || !frame.wd.matched ? "none" :
                                   sl_tb_verdict_name(frame.wd.given)));
    end

    // Missing events name their windows by the close, one for each flag in
    // the same order. A failed frame's window is flagged after its Terminate,
    // within the outcome's 134 ns and 80 ns more, an empty window within
    // 80 ns of its close.
    flag_of   = new[slot_name.size()];
    events_of = new[slot_name.size()];
    foreach (flag_of[j]) flag_of[j] = -1.0;
    if (flags.size() != missing_closes.size())
      sl_tb_log::error($sformatf("%0d flags on wd_missing_o[%0d] and %0d missing events", flags.size(),
                                 stream, missing_closes.size()));
    foreach (missing_closes[i]) begin
      int      j = slot_of_close(missing_closes[i]);
      realtime lo;
      realtime hi;
      if (j < 0) begin
        sl_tb_log::error($sformatf("missing event of stream %0d with close %0.3f names %s",
                                   stream, missing_closes[i], passed_over(missing_closes[i]) ?
                                   "a window that a step passed over" : "no window of the test"));
        continue;
      end
      events_of[j]++;
      if (!slot_missing[j]) begin
        sl_tb_log::error($sformatf("missing event of stream %0d for window %s, which was satisfied",
                                   stream, slot_name[j]));
        continue;
      end
      if (i >= flags.size()) continue;
      flag_of[j] = flags[i];
      lo = slot_frame[j] != null ? slot_frame[j].t_end : slot_close_sim[j];
      hi = lo + (slot_frame[j] != null ? LateFlagBound : FlagBound);
      measured($sformatf("flag of window %s %0.1f ns after %s", slot_name[j], flags[i] - lo,
                         slot_frame[j] != null ? "the end of its frame" : "its close"));
      if (flags[i] < lo || flags[i] > hi)
        sl_tb_log::error($sformatf("flag of window %s at %0.1f ns, %0.1f ns after %s, expected within %0.0f ns",
                                   slot_name[j], flags[i], flags[i] - lo, slot_frame[j] != null ?
                                   "the end of its frame" : "its close", hi - lo));
    end
    foreach (slot_missing[j])
      if (slot_missing[j] && events_of[j] != 1)
        sl_tb_log::error($sformatf("window %s has %0d missing events, expected 1", slot_name[j],
                                   events_of[j]));

    // Alarms: each from the flag that decides it to 40 ns after, or from the
    // end of the good frame that decides it to 174 ns after
    if (rises.size() != alarm_slot.size())
      sl_tb_log::error($sformatf("wd_alarm_o rose %0d times, expected %0d", rises.size(),
                                 alarm_slot.size()));
    foreach (rises[i]) begin
      int      j;
      realtime lo;
      realtime hi;
      if (i >= alarm_slot.size()) begin
        sl_tb_log::error($sformatf("wd_alarm_o rose at %0.1f ns with no alarm left to raise",
                                   rises[i]));
        continue;
      end
      j = alarm_slot[i];
      if (alarm_cause[i] == AlarmAtFlag) begin
        lo = flag_of[j];
        hi = lo + sl_tb_watchdog::AlarmBound;
      end else begin
        lo = slot_frame[j].t_end;
        hi = lo + sl_tb_watchdog::OutcomeBound + sl_tb_watchdog::AlarmBound;
      end
      measured($sformatf("wd_alarm_o rose %0.1f ns after %s window %s", rises[i] - lo,
                         alarm_cause[i] == AlarmAtFlag ? "the flag of" : "the good frame end of",
                         slot_name[j]));
      if (lo < 0.0 || rises[i] < lo || rises[i] > hi)
        sl_tb_log::error($sformatf("wd_alarm_o rose at %0.1f ns, expected from %0.1f to %0.1f ns, at the end of window %s",
                                   rises[i], lo, hi, slot_name[j]));
    end
    env.write(RegWdAlarm, 32'h1);
  endtask
endclass

// =============================================================================
// top_wd_order_three: three closed windows of a stream wait together
// =============================================================================

class sl_tb_test_wd_order_three extends sl_tb_test_wd_slots;
  function new(sl_tb_env env);
    super.new(env, "top_wd_order_three");
  endfunction

  // Windows A, B and C wait together, B and C reached by steps. B's frame
  // ends 100 ns after the close of C, C's 300 ns and A's 500 ns after it.
  task three_waiting(string suffix, bit [2:0] bad, output int a, output int b, output int c);
    realtime close_c;
    next_slot({"A", suffix}, 1'b0, 0.0, 0.0, a);
    close_c = stepped_close(stepped_close(slot_close_sim[a], StepAfterFrame, LeadLong),
                            StepAfterFrame, LeadLong);
    long_slot(a, PathA, close_c + 500.0, bad[0]);
    next_slot({"B", suffix}, 1'b1, StepAfterFrame, LeadLong, b);
    long_slot(b, PathB, close_c + 100.0, bad[1]);
    next_slot({"C", suffix}, 1'b1, StepAfterFrame, LeadLong, c);
    long_slot(c, PathC, close_c + 300.0, bad[2]);
  endtask

  virtual task body();
    int j;
    int a;
    int b;
    int c;

    setup(2);

    // Phase 1: A and C fail and B is good. A's miss follows that of window
    // k+1 and alarms when A ends. C's miss starts a run after B, which
    // window D completes.
    next_slot("k", 1'b0, 0.0, 0.0, j);
    short_slot(j, PathB, AfterOpen);
    settle_slot(j, 0);
    next_slot("k+1", 1'b0, 0.0, 0.0, j);
    empty_slot(j);
    settle_slot(j, 1);
    three_waiting("", 3'b101, a, b, c);
    expect_alarm(a, AlarmAtFlag);
    injected++;
    wait_decisions('{b, c, a}, c, 1, 1, "windows A, B and C");
    check_alarm(1'b1, "once window A has ended");
    next_slot("D", 1'b0, 0.0, 0.0, j);
    empty_slot(j);
    expect_alarm(j, AlarmAtFlag);
    injected++;
    settle_slot(j, 2);
    check_alarm(1'b1, "after the close of window D");
    next_slot("E", 1'b0, 0.0, 0.0, j);
    short_slot(j, PathB, AfterOpen);
    settle_slot(j, 0);
    check_injected("after phase 1");

    // Phase 2: A' is good and B' and C' fail. Their misses wait for A' and
    // then reach the threshold together.
    three_waiting("'", 3'b110, a, b, c);
    expect_alarm(a, AlarmAtGood);
    injected++;
    wait_decisions('{b, c, a}, c, 0, 2, "windows A', B' and C'");
    check_alarm(1'b1, "once window A' has ended");
    next_slot("D'", 1'b0, 0.0, 0.0, j);
    short_slot(j, PathB, AfterOpen);
    settle_slot(j, 0);
    check_injected("after phase 2");
    finish();
  endtask
endclass

// =============================================================================
// top_wd_order_summary: ends of miss, good and miss behind a waiting window
// =============================================================================

class sl_tb_test_wd_order_summary extends sl_tb_test_wd_slots;
  function new(sl_tb_env env);
    super.new(env, "top_wd_order_summary");
  endfunction

  // Window Y fails once M1, G and M2, reached by steps, have ended. Y's
  // frame ends 110 ns after the close of M2.
  task summary_behind(string suffix, output int y, output int j);
    realtime close_m2;
    next_slot({"Y", suffix}, 1'b0, 0.0, 0.0, y);
    close_m2 = stepped_close(stepped_close(stepped_close(slot_close_sim[y], StepAfterFrame, LeadEmpty),
                                           StepAfterEmpty, LeadShort), StepAfterEmpty, LeadEmpty);
    long_slot(y, PathA, close_m2 + 110.0, 1'b1);
    next_slot({"M1", suffix}, 1'b1, StepAfterFrame, LeadEmpty, j);
    empty_slot(j);
    next_slot({"G", suffix}, 1'b1, StepAfterEmpty, LeadShort, j);
    short_slot(j, PathB, ShortAfterOpen);
    next_slot({"M2", suffix}, 1'b1, StepAfterEmpty, LeadEmpty, j);
    empty_slot(j);
  endtask

  // Window X is good once M3 and G3 have ended and Z has failed. Z's frame
  // ends 30 ns after its close and X's 150 ns after that.
  task joined_behind(output int x, output int z);
    realtime close_z;
    int      j;
    next_slot("X", 1'b0, 0.0, 0.0, x);
    close_z = stepped_close(stepped_close(stepped_close(slot_close_sim[x], StepAfterFrame, LeadEmpty),
                                          StepAfterEmpty, LeadLong), StepAfterFrame, LeadLong);
    long_slot(x, PathA, close_z + 180.0, 1'b0);
    next_slot("M3", 1'b1, StepAfterFrame, LeadEmpty, j);
    empty_slot(j);
    next_slot("G3", 1'b1, StepAfterEmpty, LeadLong, j);
    slot_frame[j] = frame_stamped(PathB, stream, slot_close[j] - BeforeClose, MinFrameBytes,
                                  4 * $urandom_range(1, 0), j);
    next_slot("Z", 1'b1, StepAfterFrame, LeadLong, z);
    long_slot(z, PathC, close_z + 30.0, 1'b1);
  endtask

  virtual task body();
    int j;
    int y;

    setup(4);

    // Phase 1: Y's miss joins window k+1 and M1 for a run of 3, below the
    // threshold of 4. The count is then M2's 1, so N1 and N2 take it to 3.
    next_slot("k", 1'b0, 0.0, 0.0, j);
    short_slot(j, PathB, AfterOpen);
    settle_slot(j, 0);
    next_slot("k+1", 1'b0, 0.0, 0.0, j);
    empty_slot(j);
    settle_slot(j, 1);
    summary_behind("", y, j);
    wait_decisions('{y}, j, 1, 1, "window Y behind ends of M1, G and M2");
    next_slot("N1", 1'b0, 0.0, 0.0, j);
    empty_slot(j);
    settle_slot(j, 2);
    next_slot("N2", 1'b0, 0.0, 0.0, j);
    empty_slot(j);
    settle_slot(j, 3);
    next_slot("N3", 1'b0, 0.0, 0.0, j);
    short_slot(j, PathB, AfterOpen);
    settle_slot(j, 0);
    check_alarm(1'b0, "after phase 1");
    check_injected("after phase 1");

    // Phase 2: two misses before Y', so Y' and M1' reach the threshold when
    // Y' ends, and the count is then M2''s 1
    next_slot("P1", 1'b0, 0.0, 0.0, j);
    empty_slot(j);
    settle_slot(j, 1);
    next_slot("P2", 1'b0, 0.0, 0.0, j);
    empty_slot(j);
    settle_slot(j, 2);
    summary_behind("'", y, j);
    expect_alarm(y, AlarmAtFlag);
    injected++;
    wait_decisions('{y}, j, 2, 1, "window Y' behind ends of M1', G' and M2'");
    check_alarm(1'b1, "once window Y' has ended");
    next_slot("Q1", 1'b0, 0.0, 0.0, j);
    empty_slot(j);
    settle_slot(j, 2);
    next_slot("Q2", 1'b0, 0.0, 0.0, j);
    short_slot(j, PathB, AfterOpen);
    settle_slot(j, 0);
    check_injected("after phase 2");

    // Phase 3: X waits behind the ends of M3 and G3 when Z fails and joins
    // them after G3, whose frame ends after its close. X is good, so the
    // count is then the 1 of Z, and N4 and N5 take it to 3, below the
    // threshold.
    next_slot("R1", 1'b0, 0.0, 0.0, j);
    empty_slot(j);
    settle_slot(j, 1);
    joined_behind(y, j);
    wait_decisions('{j, y}, j, 1, 1, "window X behind ends of M3 and G3 and window Z");
    next_slot("N4", 1'b0, 0.0, 0.0, j);
    empty_slot(j);
    settle_slot(j, 2);
    next_slot("N5", 1'b0, 0.0, 0.0, j);
    empty_slot(j);
    settle_slot(j, 3);
    next_slot("N6", 1'b0, 0.0, 0.0, j);
    short_slot(j, PathB, AfterOpen);
    settle_slot(j, 0);
    finish();
  endtask
endclass

// =============================================================================
// Commits of a stream meeting windows that wait
// =============================================================================

virtual class sl_tb_test_wd_commit extends sl_tb_test_wd_order;
  localparam int  CaseWindows = 7;
  localparam real CommitAfterClose = 150.0;
  localparam real ClearAfterClose = 200.0;
  localparam real ReadAfterEnd = 300.0;
  localparam real LateFlagBound = sl_tb_watchdog::OutcomeBound + FlagBound;
  // A commit counts behind a close that the model takes as surely declared,
  // and frames of the first window it arms come after the arming
  localparam real DeclaredBy = sl_tb_watchdog::DeclaredByNs;
  localparam real ArmedBy = sl_tb_watchdog::ArmNsPerStream;

  // Causes of an alarm
  localparam int  AlarmAtFlag = 0;
  localparam int  AlarmAtGood = 1;

  int             used[$];
  string          case_name;
  longint         period;
  real            closes[$];
  sl_tb_frame     frames[CaseWindows];
  bit             missing[CaseWindows];
  int             alarm_window;
  int             alarm_cause;
  int             long_window;
  int             last_window;
  realtime        armed_sim;
  bit [31:0]      injected_before;

  function new(sl_tb_env env, string name);
    super.new(env, name);
  endfunction

  function realtime close_sim(int j);
    return sim_at(closes[j]);
  endfunction

  function real open_of(int j);
    return closes[j] - real'(Window);
  endfunction

  // ===========================================================================
  // Stream of a case
  // ===========================================================================

  // A new stream whose schedule starts in the past, armed in the gap before
  // window k, which closes at least 4 us ahead
  task arm_case(string name, int threshold);
    longint start;
    longint first;
    real    now;

    case_name = name;
    stream    = pick_stream(used);
    tag_stream(stream, NumPorts'(1) << Dest, 0, '0, 3'b000);
    period = $urandom_range(1060, 1024);
    now    = env.clock_model.now();
    start  = longint'($floor(now)) - 40 * period - longint'($urandom_range(period - 1, 0));
    first  = longint'($ceil((now + 4000.0 - real'(start) - real'(Window)) / real'(period)));
    closes.delete();
    for (int j = 0; j <= CaseWindows; j++) closes.push_back(real'(start + (first + j) * period + Window));
    foreach (frames[j]) begin
      frames[j]  = null;
      missing[j] = 1'b0;
    end
    alarm_window = -1;
    long_window  = -1;
    last_window  = CaseWindows - 1;
    flags.delete();
    missing_closes.delete();
    rises.delete();
    env.read_into(RegEstopInjected, injected_before);

    env.write(reg_stream(stream, StreamWdStartLo), start[31:0]);
    env.write(reg_stream(stream, StreamWdStartHi), start[63:32]);
    env.write(reg_stream(stream, StreamWdPeriod), 32'(period));
    env.write(reg_stream(stream, StreamWdWindow), 32'(Window));
    measured($sformatf("case %s: stream %0d, period %0d ns, window %0d ns, threshold %0d",
                       case_name, stream, period, Window, threshold));
    wait_until(sim_at(open_of(0) - 400.0));
    env.write(reg_stream(stream, StreamWdCtrl), ctrl_of(threshold));
    armed_sim = $realtime + ArmedBy;
    if (env.clock_model.now() >= open_of(0) - 250.0)
      sl_tb_log::error($sformatf("case %s: the commit that arms stream %0d left the gap before window k",
                                 case_name, stream));
  endtask

  function bit [31:0] ctrl_of(int threshold);
    return {16'h0, 8'(threshold), 8'h03};
  endfunction

  // WD_CTRL_S written again behind window j, in the gap before window j+1.
  // The commit comes after the model takes the close of j as declared, and
  // early enough for the arming to end before the frames of window j+1.
  task commit_after(int j, real after_close, int threshold);
    realtime issued;
    wait_until(close_sim(j) + after_close);
    issued = $realtime;
    env.write(reg_stream(stream, StreamWdCtrl), ctrl_of(threshold));
    armed_sim = $realtime + ArmedBy;
    measured($sformatf("case %s: WD_CTRL_S committed %0.1f to %0.1f ns after the close of window k+%0d, threshold %0d",
                       case_name, issued - close_sim(j), $realtime - close_sim(j), j, threshold));
    if (issued < close_sim(j) + DeclaredBy || armed_sim > sim_at(open_of(j + 1) + AfterOpen))
      sl_tb_log::error($sformatf("case %s: the commit behind window k+%0d left its place between %0.0f ns after the close and %0.0f ns before the first frame of window k+%0d",
                                 case_name, j, DeclaredBy, ArmedBy, j + 1));
  endtask

  // ===========================================================================
  // Frames
  // ===========================================================================

  function void short_frame(int j, int port, real after_open = AfterOpen);
    frames[j] = frame_stamped(port, stream, open_of(j) + after_open, MinFrameBytes,
                              4 * $urandom_range(1, 0), j);
  endfunction

  // A long frame with its delimiter 30 ns before the close, whose outcome
  // comes about 1.6 us after its delimiter
  function void long_frame(int j, bit bad);
    frames[j]   = frame_stamped(PathA, stream, closes[j] - BeforeClose, LongBytes,
                                4 * $urandom_range(1, 0), j, bad);
    missing[j]  = bad;
    long_window = j;
  endfunction

  function void expect_alarm(int j, int cause);
    alarm_window = j;
    alarm_cause  = cause;
  endfunction

  // ===========================================================================
  // Reads
  // ===========================================================================

  // A read after a commit waits for the stream to be armed
  task read_after_close(int j, int expected);
    wait_until(close_sim(j) + QuietAfterClose);
    wait_until(armed_sim);
    check_count(expected, $sformatf("in case %s after the close of window k+%0d", case_name, j));
  endtask

  // Right after a commit the stream may still be being armed, so only the
  // count is checked
  task read_while_arming(int expected, string where);
    bit [31:0] value;
    int        model_count = env.wd.consecutive[stream];
    env.read_into(reg_stream(stream, StreamWdStatus), value);
    measured($sformatf("WD_STATUS %08h %s, model count %0d", value, where, model_count));
    if (model_count != expected)
      sl_tb_log::error($sformatf("the model counts %0d consecutive misses %s, expected %0d",
                                 model_count, where, expected));
    if (value[15:8] != expected)
      sl_tb_log::error($sformatf("WD_STATUS of stream %0d reads %08h %s, expected %0d consecutive misses",
                                 stream, value, where, expected));
  endtask

  // The outcome of the long frame is known, and the alarm it decides raised
  task read_after_end(int expected, bit alarm);
    sl_tb_frame frame = frames[long_window];
    while (!frame.ended) env.axi.cycles(1);
    wait_until(frame.t_end + ReadAfterEnd);
    check_count(expected, $sformatf("in case %s %0.0f ns after the end of the frame of window k+%0d",
                                    case_name, ReadAfterEnd, long_window));
    if (alarm) alarm_raised($sformatf("the end of the frame of window k+%0d", long_window));
    else alarm_clear($sformatf("the end of the frame of window k+%0d", long_window));
  endtask

  // WD_ALARM names the stream, interrupt bit 2 is set, and both are cleared
  task alarm_raised(string where);
    bit [31:0] value;
    env.read_into(RegWdAlarm, value);
    if (!value[0] || value[31:16] != stream)
      sl_tb_log::error($sformatf("case %s: WD_ALARM reads %08h after %s, expected raised by stream %0d",
                                 case_name, value, where, stream));
    if (env.time_vif.wd_alarm !== 1'b1)
      sl_tb_log::error($sformatf("case %s: wd_alarm_o low after %s", case_name, where));
    check_irq(IrqWdAlarm, $sformatf("the alarm of case %s", case_name));
    env.write(RegWdAlarm, 32'h1);
    env.axi.cycles(4);
    if (env.time_vif.wd_alarm !== 1'b0)
      sl_tb_log::error($sformatf("case %s: wd_alarm_o high after WD_ALARM was cleared", case_name));
  endtask

  // No alarm so far in the case
  task alarm_clear(string where);
    bit [31:0] value;
    env.read_into(RegWdAlarm, value);
    if (value != 0)
      sl_tb_log::error($sformatf("case %s: WD_ALARM reads %08h after %s, expected no alarm",
                                 case_name, value, where));
    env.read_into(RegIrqStatus, value);
    if (value[IrqWdAlarm])
      sl_tb_log::error($sformatf("case %s: IRQ_STATUS reads %08h after %s, expected bit %0d clear",
                                 case_name, value, where, IrqWdAlarm));
  endtask

  // WD_ALARM and interrupt bit 2 start each case cleared
  task clear_alarm_after_k();
    wait_until(close_sim(0) + ClearAfterClose);
    env.write(RegWdAlarm, 32'h1);
    env.write(RegIrqStatus, 32'h1 << IrqWdAlarm);
  endtask

  // ===========================================================================
  // Checks at the end of a case
  // ===========================================================================

  function int window_of(real close);
    for (int j = 0; j <= last_window; j++)
      if (closes[j] - close < 0.5 && close - closes[j] < 0.5) return j;
    return -1;
  endfunction

  task finish_case();
    bit [31:0] value;
    realtime   flag_of[CaseWindows];
    int        events_of[CaseWindows];
    int        expected_flags[$];
    int        stops = 0;

    // Later windows would miss, so the stream is disabled first
    env.write(reg_stream(stream, StreamWdCtrl), 32'h0);
    if (env.clock_model.now() >= closes[last_window + 1] - 100.0)
      sl_tb_log::error($sformatf("case %s: the stream was disabled too close to the close of window k+%0d",
                                 case_name, last_window + 1));
    wait_ns(1000.0);

    // Verdicts
    foreach (frames[j]) begin
      if (frames[j] == null) continue;
      if (frames[j].wd == null || !frames[j].wd.matched || frames[j].wd.given != VerdictOnTime)
        sl_tb_log::error($sformatf("case %s: %s in window k+%0d: verdict %s, expected on time",
                                   case_name, frames[j].describe(), j,
                                   frames[j].wd == null || !frames[j].wd.matched ? "none" :
                                   sl_tb_verdict_name(frames[j].wd.given)));
    end

    // Missing events name their windows by the close, one for each flag in
    // window order. A failed frame's window is flagged after its Terminate
    // and within 214 ns of it, an empty window within 80 ns of its close.
    foreach (flag_of[j]) begin
      flag_of[j]   = -1.0;
      events_of[j] = 0;
      if (missing[j]) expected_flags.push_back(j);
    end
    foreach (missing_closes[i]) begin
      int j = window_of(missing_closes[i]);
      if (j < 0) begin
        sl_tb_log::error($sformatf("case %s: missing event of stream %0d with close %0.3f names no window k to k+%0d",
                                   case_name, stream, missing_closes[i], last_window));
        continue;
      end
      events_of[j]++;
      if (!missing[j])
        sl_tb_log::error($sformatf("case %s: missing event of stream %0d for window k+%0d, which was satisfied",
                                   case_name, stream, j));
    end
    foreach (missing[j])
      if (missing[j] && events_of[j] != 1)
        sl_tb_log::error($sformatf("case %s: window k+%0d has %0d missing events, expected 1",
                                   case_name, j, events_of[j]));
    if (flags.size() != expected_flags.size())
      sl_tb_log::error($sformatf("case %s: %0d flags on wd_missing_o[%0d], expected %0d",
                                 case_name, flags.size(), stream, expected_flags.size()));
    foreach (flags[i]) begin
      int      j;
      realtime lo;
      realtime hi;
      if (i >= expected_flags.size()) begin
        sl_tb_log::error($sformatf("case %s: wd_missing_o[%0d] pulsed at %0.1f ns with no window left missing",
                                   case_name, stream, flags[i]));
        continue;
      end
      j          = expected_flags[i];
      flag_of[j] = flags[i];
      lo = frames[j] != null ? frames[j].t_end : close_sim(j);
      hi = lo + (frames[j] != null ? LateFlagBound : FlagBound);
      measured($sformatf("case %s: flag of window k+%0d %0.1f ns after %s", case_name, j,
                         flags[i] - lo, frames[j] != null ? "the end of its frame" : "its close"));
      if (flags[i] < lo || flags[i] > hi)
        sl_tb_log::error($sformatf("case %s: flag of window k+%0d at %0.1f ns, %0.1f ns after %s, expected within %0.0f ns",
                                   case_name, j, flags[i], flags[i] - lo, frames[j] != null ?
                                   "the end of its frame" : "its close", hi - lo));
    end

    // One alarm, from the flag that decides it to 40 ns after, or from the
    // end of the good frame that decides it to 174 ns after
    if (rises.size() != 1)
      sl_tb_log::error($sformatf("case %s: wd_alarm_o rose %0d times, expected once", case_name,
                                 rises.size()));
    foreach (rises[i]) begin
      realtime lo;
      realtime hi;
      if (alarm_cause == AlarmAtFlag) begin
        lo = flag_of[alarm_window];
        hi = lo + sl_tb_watchdog::AlarmBound;
      end else begin
        lo = frames[alarm_window].t_end;
        hi = lo + sl_tb_watchdog::OutcomeBound + sl_tb_watchdog::AlarmBound;
      end
      measured($sformatf("case %s: wd_alarm_o rose %0.1f ns after %s window k+%0d", case_name,
                         rises[i] - lo, alarm_cause == AlarmAtFlag ? "the flag of" :
                         "the good frame end of", alarm_window));
      if (lo < 0.0 || rises[i] < lo || rises[i] > hi)
        sl_tb_log::error($sformatf("case %s: wd_alarm_o rose at %0.1f ns, expected from %0.1f to %0.1f ns, at the end of window k+%0d",
                                   case_name, rises[i], lo, hi, alarm_window));
    end

    // One injected stop carrying the stream and reason code 1
    foreach (env.model.estop.stops[i]) begin
      sl_tb_stop stop = env.model.estop.stops[i];
      if (!stop.injected || stop.stream != stream) continue;
      stops++;
      if (!stop.seen[StopPort])
        sl_tb_log::error($sformatf("case %s: the injected stop of stream %0d did not leave port %0d",
                                   case_name, stream, StopPort));
      else if (stop.reason_seen != 1)
        sl_tb_log::error($sformatf("case %s: the injected stop of stream %0d carries reason code %0d, expected 1",
                                   case_name, stream, stop.reason_seen));
    end
    if (stops != 1)
      sl_tb_log::error($sformatf("case %s: the model expects %0d injected stops of stream %0d, the case 1",
                                 case_name, stops, stream));
    env.read_into(RegEstopInjected, value);
    measured($sformatf("case %s: ESTOP_INJECTED up by %0d", case_name, value - injected_before));
    if (value - injected_before != 1)
      sl_tb_log::error($sformatf("case %s: ESTOP_INJECTED went up by %0d, expected 1", case_name,
                                 value - injected_before));
  endtask

  // Common settings of every case
  task setup_cases();
    wait_locked();
    env.write(RegMaxFrameLen, 32'(MaxFrame));
    enable_stops(NumPorts'(1) << StopPort);
    set_template();
    fork
      watch_outputs();
    join_none
  endtask
endclass

// =============================================================================
// top_wd_commit_order: a commit behind a window that waits
// =============================================================================

class sl_tb_test_wd_commit_order extends sl_tb_test_wd_commit;
  function new(sl_tb_env env);
    super.new(env, "top_wd_commit_order");
  endfunction

  // Window k+1 is empty and the frame of window k+2 fails 1.6 us after its
  // close. The miss of k+2 follows that of k+1, so the run of 2 alarms,
  // with or without the commit behind k+2.
  task case_a(string name, bit commit);
    arm_case(name, 2);
    last_window = 5;
    short_frame(0, PathA);
    missing[1] = 1'b1;
    long_frame(2, 1'b1);
    for (int j = 3; j <= last_window; j++) short_frame(j, PathB);
    expect_alarm(2, AlarmAtFlag);

    clear_alarm_after_k();
    read_after_close(0, 0);
    read_after_close(1, 1);
    if (commit) commit_after(2, CommitAfterClose, 2);
    read_after_close(2, 1);
    alarm_clear("the close of window k+2");
    read_after_close(3, 1);
    read_after_end(0, 1'b1);
    read_after_close(4, 0);
    read_after_close(5, 0);
    finish_case();
  endtask

  // The good frame of window k+1 ends about 540 ns after the close of k+2,
  // which is empty. Once k+1 is satisfied the miss of k+2 reaches the
  // threshold of 1 ahead of the commit's clear.
  task case_b();
    arm_case("B", 1);
    last_window = 5;
    short_frame(0, PathA);
    long_frame(1, 1'b0);
    missing[2] = 1'b1;
    for (int j = 3; j <= last_window; j++) short_frame(j, PathB);
    expect_alarm(1, AlarmAtGood);

    clear_alarm_after_k();
    read_after_close(0, 0);
    read_after_close(1, 0);
    commit_after(2, CommitAfterClose, 1);
    read_after_close(2, 0);
    alarm_clear("the close of window k+2");
    read_after_end(0, 1'b1);
    read_after_close(3, 0);
    read_after_close(4, 0);
    read_after_close(5, 0);
    finish_case();
  endtask

  virtual task body();
    setup_cases();
    case_a("A", 1'b1);
    case_a("A without the commit", 1'b0);
    case_b();
  endtask
endclass

// =============================================================================
// top_wd_commit_config: a run ahead of a commit keeps the old threshold
// =============================================================================

class sl_tb_test_wd_commit_config extends sl_tb_test_wd_commit;
  localparam int  OldThreshold = 3;
  localparam int  NewThreshold = 1;
  // Read behind a quiet window once its count is known, and commit after it
  localparam real ReadBeforeCommit = 250.0;
  localparam real QuietCommit = 300.0;
  localparam real LateAfterOpen = 200.0;

  function new(sl_tb_env env);
    super.new(env, "top_wd_commit_config");
  endfunction

  // Window k+1 is empty, and a commit with the same threshold behind it,
  // when nothing waits, clears the count at once. Window k+3 fails 1.6 us
  // after its close behind a commit that lowers the threshold to 1. Its
  // miss alone stays below the old threshold and raises no alarm, and the
  // empty window k+5 alarms by the new one.
  virtual task body();
    setup_cases();
    arm_case("T 3 to 1", OldThreshold);
    short_frame(0, PathA);
    missing[1] = 1'b1;
    short_frame(2, PathB, LateAfterOpen);
    long_frame(3, 1'b1);
    short_frame(4, PathB);
    missing[5] = 1'b1;
    short_frame(6, PathB);
    expect_alarm(5, AlarmAtFlag);

    clear_alarm_after_k();
    read_after_close(0, 0);
    wait_until(close_sim(1) + ReadBeforeCommit);
    check_count(1, "in case T 3 to 1 after the close of window k+1");
    commit_after(1, QuietCommit, OldThreshold);
    read_while_arming(0, "in case T 3 to 1 after the response of the commit behind window k+1, with no window waiting");
    read_after_close(2, 0);
    commit_after(3, CommitAfterClose, NewThreshold);
    read_after_close(3, 0);
    read_after_close(4, 0);
    read_after_end(0, 1'b0);
    read_after_close(5, 1);
    alarm_raised("the close of window k+5");
    read_after_close(6, 0);
    finish_case();
  endtask
endclass

// =============================================================================
// Test by name
// =============================================================================

function automatic sl_tb_test sl_tb_make_order_test(string name, sl_tb_env env);
  sl_tb_test_wd_order      wd_order;
  sl_tb_test_wd_order_step wd_order_step;
  sl_tb_test_wd_order_three wd_order_three;
  sl_tb_test_wd_order_summary wd_order_summary;
  sl_tb_test_wd_commit_order wd_commit_order;
  sl_tb_test_wd_commit_config wd_commit_config;
  case (name)
    "top_wd_order_two": begin
      wd_order = new(env);
      return wd_order;
    end
    "top_wd_order_step": begin
      wd_order_step = new(env);
      return wd_order_step;
    end
    "top_wd_order_three": begin
      wd_order_three = new(env);
      return wd_order_three;
    end
    "top_wd_order_summary": begin
      wd_order_summary = new(env);
      return wd_order_summary;
    end
    "top_wd_commit_order": begin
      wd_commit_order = new(env);
      return wd_commit_order;
    end
    "top_wd_commit_config": begin
      wd_commit_config = new(env);
      return wd_commit_config;
    end
    default: return null;
  endcase
endfunction
