// =============================================================================
// sl_tb_watchdog.svh: arrival watchdog model and its output monitor
// =============================================================================

localparam int VerdictBitNone    = 1 << 0;
localparam int VerdictBitEarly   = 1 << 1;
localparam int VerdictBitOnTime  = 1 << 2;
localparam int VerdictBitLate    = 1 << 3;
localparam int VerdictBitsAny    = 4'hF;

function automatic string sl_tb_verdict_name(int verdict);
  case (verdict)
    0:       return "none";
    1:       return "early";
    2:       return "on time";
    3:       return "late";
    4:       return "missing";
    default: return $sformatf("code %0d", verdict);
  endcase
endfunction

// =============================================================================
// Stream settings and windows
// =============================================================================

class sl_tb_wd_config;
  real start;
  real period;
  real window;
  bit  enable;
  bit  critical;
  int  threshold;
endclass

class sl_tb_wd_window;
  int      stream;
  longint  k;
  real     open;
  real     close;
  int      good;
  int      unsure;
  bit      maybe;
  bit      stale;
  bit      had_unsure;
  bit      settled;
  bit      missing;
  bit      late_possible;
  bit      pulse_seen;
  bit      event_seen;
  bit      quiet;
  bit      counted;
  bit      alarm_decided;
  bit      clear;
  bit      near_commit;
  sl_tb_wd_config cfg;
  realtime pulse_sim;
  realtime close_sim = -1.0;
  realtime deadline_ns = 80.0;
  realtime withdrawn_sim = -1.0;
  realtime created_sim;

  function string describe();
    if (clear) return $sformatf("stream %0d clear of a commit", stream);
    return $sformatf("stream %0d window %0d [%0.3f, %0.3f)", stream, k, open, close);
  endfunction
endclass

// An alarm the model expects
class sl_tb_wd_alarm;
  int        stream;
  realtime   at;
  realtime   by;
  sl_tb_stop stop;
endclass

// One frame judged by the model
class sl_tb_wd_judgement;
  sl_tb_frame     frame;
  int             stream;
  int             port;
  real            stamp;
  real            stamps[$];
  int             verdict;
  int             allowed;
  bit             edge_near;
  bit             matched;
  int             given = -1;
  real            given_stamp;
  bit             failed;
  bit             drop_sure;
  bit             drop_may;
  sl_tb_wd_window window;
endclass

// =============================================================================
// Watchdog model
// =============================================================================

class sl_tb_watchdog;
  localparam real StampTolerance = 0.8;
  localparam real LockedError = 0.25;
  localparam real MissingBound = 80.0;
  // The 2 us bound after the close, and the 80 ns in which a flag leaves
  localparam real LateMissingBound = 2080.0;
  // The alarm follows the flag that brings the count to the threshold once
  // the service engine has applied it, taken here as up to 16 core cycles.
  // A count decided by a good outcome waits for that outcome, which the
  // store provides for up to 134 ns after the frame's end.
  localparam real AlarmBound = 40.0;
  localparam real OutcomeBound = 134.0;
  localparam real EndTakenNs = 10.0;
  localparam real SlewSlack = 300.0;
  // A header is judged after its record is counted, 50.6 ns or more after
  // the delimiter, and early enough for a close flag 124 ns after it. The
  // new epoch of a step reaches the watchdog within three core cycles.
  localparam real JudgedFromNs = 50.6;
  localparam real JudgedByNs = 124.0;
  localparam real EpochDelayNs = 7.5;
  // Arming takes about 80 core cycles per stream after a commit or a re-arm,
  // taken here as up to 120
  localparam real ArmNsPerStream = 300.0;
  localparam real Horizon = 4000.0;
  // A close is declared 32 ns after it at the earliest, and once the records
  // of delimiters before it are judged, 124 ns after the last one at most
  localparam real DeclaredFromNs = 32.0;
  localparam real DeclaredByNs = JudgedByNs;

  virtual sl_tb_time_if vif;
  sl_tb_time            clock_model;
  sl_tb_estop           estop;
  sl_tb_model           model_down;

  // Settings: staged words and the committed stream
  bit [31:0]            stage_start_lo[NumStreams];
  bit [31:0]            stage_start_hi[NumStreams];
  bit [31:0]            stage_period[NumStreams];
  bit [31:0]            stage_window[NumStreams];
  sl_tb_wd_config       cfg[NumStreams];
  longint               first_k[NumStreams];
  real                  commit_lo[NumStreams];
  real                  commit_hi[NumStreams];
  realtime              commit_hi_sim[NumStreams];
  longint               next_k[NumStreams];
  bit                   log_on_time;
  longint               rearm_thresh = RearmThreshReset;
  bit                   inject_enable;

  // Windows and frames
  sl_tb_wd_window       windows[NumStreams][$];
  sl_tb_wd_judgement    judged[NumStreams][$];
  int                   enabled[$];
  bit                   touched[NumStreams];

  // Engine high-water marks left by small backward steps, and re-arms
  realtime              back_sim[$];
  real                  back_high[$];
  realtime              rearm_sim[$];
  int                   rearm_streams[$];
  int                   steps_seen;

  // Events as given on wd_event_o, for the event log
  sl_wd_event_t         events[$];
  int unsigned          event_count[NumStreams][5];
  sl_tb_range_t         no_verdict[NumStreams];
  sl_tb_range_t         drop_watchdog[NumStreams];

  // Alarm
  int                   consecutive[NumStreams];
  sl_tb_wd_alarm        alarms_due[$];
  int                   alarms_raised;
  int                   alarms_absorbed;
  bit                   alarm_expected;
  int                   alarm_stream = -1;
  realtime              alarm_due_sim;
  bit                   alarm_seen;
  realtime              alarm_rise_sim;
  bit                   alarm_level;

  // Figures
  real                  worst_missing_ns;
  real                  worst_late_missing_ns;
  int unsigned          pulses;
  int unsigned          late_pulses;
  real                  worst_stamp_error;
  int unsigned          stamps_checked;
  int unsigned          edge_verdicts;
  int unsigned          verdicts_checked;

  function new(virtual sl_tb_time_if vif, sl_tb_time clock_model);
    this.vif         = vif;
    this.clock_model = clock_model;
    for (int s = 0; s < NumStreams; s++) cfg[s] = new();
    reset_counters();
  endfunction

  function void reset_counters();
    for (int s = 0; s < NumStreams; s++) begin
      foreach (event_count[s][v]) event_count[s][v] = 0;
      no_verdict[s]    = '{0, 0};
      drop_watchdog[s] = '{0, 0};
      consecutive[s]   = 0;
    end
    events.delete();
  endfunction

  // Core reset clears settings and windows
  function void core_reset();
    for (int s = 0; s < NumStreams; s++) begin
      cfg[s] = new();
      windows[s].delete();
      judged[s].delete();
      stage_start_lo[s] = '0;
      stage_start_hi[s] = '0;
      stage_period[s]   = '0;
      stage_window[s]   = '0;
    end
    enabled.delete();
    log_on_time    = 1'b0;
    rearm_thresh   = RearmThreshReset;
    inject_enable  = 1'b0;
    alarm_expected = 1'b0;
    alarm_stream   = -1;
    alarms_due.delete();
    reset_counters();
  endfunction

  // ===========================================================================
  // Register writes
  // ===========================================================================

  // Commit with WD_CTRL_S. The commit lies between the request and the
  // response of the write.
  function void write_stream(int s, int offset, bit [31:0] data, realtime issued);
    case (offset)
      StreamWdStartLo: stage_start_lo[s] = data;
      StreamWdStartHi: stage_start_hi[s] = data;
      StreamWdPeriod:  stage_period[s]   = data;
      StreamWdWindow:  stage_window[s]   = data;
      StreamWdCtrl: begin
        sl_tb_wd_config next = new();
        next.start     = real'({stage_start_hi[s], stage_start_lo[s]});
        next.period    = real'(stage_period[s]);
        next.window    = real'(stage_window[s]);
        next.enable    = data[0];
        next.critical  = data[1];
        next.threshold = data[15:8];
        commit_clear(s, issued);
        cfg[s]       = next;
        commit_lo[s] = clock_model.at(issued);
        commit_hi[s] = clock_model.now();
        commit_hi_sim[s] = $realtime;
        touched[s] = 1'b1;
        if (next.enable) begin
          first_k[s] = first_after(s, commit_lo[s]);
          next_k[s]  = first_k[s];
          if (!(s inside {enabled})) enabled.push_back(s);
        end else begin
          foreach (enabled[i]) if (enabled[i] == s) begin
            enabled.delete(i);
            break;
          end
        end
        advance(s, $realtime);
      end
      default: ;
    endcase
  endfunction

  // The clear of a commit takes its place in window order behind the windows
  // whose close was declared before the commit, which keep theirs and count
  // when they end. The windows whose close cannot have been declared by the
  // response are dropped. One declared or dropped in the span of the commit
  // may be flagged, and then counts ahead of the clear, or else counts
  // neither way.
  function void commit_clear(int s, realtime issued);
    sl_tb_wd_window clear;
    real            response = clock_model.now();
    string          random_state;

    // A new object draws its seed from the calling test's random state, so
    // that state is restored to keep each seed's stimulus as it was
    random_state = process::self().get_randstate();
    clear = new();
    process::self().set_randstate(random_state);

    mark_closes(s);
    for (int i = windows[s].size() - 1; i >= 0; i--) begin
      sl_tb_wd_window w = windows[s][i];
      if (w.clear) continue;
      w.stale = 1'b1;
      if (w.counted) continue;
      if (w.close + DeclaredFromNs > response) begin
        windows[s].delete(i);
        continue;
      end
      if (w.close_sim + DeclaredByNs > issued) begin
        w.maybe       = 1'b1;
        w.near_commit = 1'b1;
      end
    end
    clear.stream    = s;
    clear.k         = -1;
    clear.open      = -1.0e18;
    clear.close     = -1.0e18;
    clear.clear     = 1'b1;
    clear.stale     = 1'b1;
    clear.settled   = 1'b1;
    clear.cfg       = cfg[s];
    clear.close_sim = $realtime;
    clear.created_sim = $realtime;
    windows[s].push_back(clear);
  endfunction

  // First window whose close lies after time t
  function longint first_after(int s, real t);
    longint k = longint'($floor((t - cfg[s].start - cfg[s].window) / cfg[s].period));
    while (cfg[s].start + k * cfg[s].period + cfg[s].window <= t) k++;
    while (k > 0 && cfg[s].start + (k - 1) * cfg[s].period + cfg[s].window > t) k--;
    if (k < 0) k = 0;
    return k;
  endfunction

  // ===========================================================================
  // Verdict from a stamp
  // ===========================================================================

  // Verdict of stamp t against the stream's windows and the window it names.
  // allowed adds the neighbouring verdict within the locked error of an edge:
  // the open, the close and the midpoint of the gap, which counts as early.
  function int verdict_of(int s, real t, output longint k, output int allowed,
                          output bit edge_near, output bit midpoint_near);
    sl_tb_wd_config c = cfg[s];
    real    rel = t - c.start;
    longint whole = longint'($floor(rel / c.period));
    real    offset = rel - whole * c.period;
    real    middle = c.window + (c.period - c.window) / 2.0;
    int     verdict;

    if (offset < c.window) begin
      k       = whole;
      verdict = VerdictOnTime;
    end else if (offset < middle) begin
      k       = whole;
      verdict = VerdictLate;
    end else begin
      k       = whole + 1;
      verdict = VerdictEarly;
    end
    allowed       = 1 << verdict;
    edge_near     = 1'b0;
    midpoint_near = 1'b0;
    if (offset < LockedError) begin
      allowed |= VerdictBitEarly;
      edge_near = 1'b1;
    end
    if (offset - c.window < LockedError && c.window - offset < LockedError) begin
      allowed |= VerdictBitOnTime | VerdictBitLate;
      edge_near = 1'b1;
    end
    if (c.period - offset < LockedError) begin
      allowed |= VerdictBitOnTime;
      edge_near = 1'b1;
    end
    if (offset - middle < LockedError && middle - offset < LockedError) begin
      allowed |= VerdictBitLate | VerdictBitEarly;
      midpoint_near = 1'b1;
    end
    return verdict;
  endfunction

  function sl_tb_wd_window window_of(int s, longint k);
    for (int i = windows[s].size() - 1; i >= 0; i--)
      if (windows[s][i].k == k && !windows[s][i].stale) return windows[s][i];
    if (k < next_k[s]) return null;
    extend(s, k);
    for (int i = windows[s].size() - 1; i >= 0; i--)
      if (windows[s][i].k == k && !windows[s][i].stale) return windows[s][i];
    return null;
  endfunction

  function void extend(int s, longint upto);
    while (next_k[s] <= upto) begin
      sl_tb_wd_window w = new();
      w.stream = s;
      w.k      = next_k[s];
      w.open   = cfg[s].start + w.k * cfg[s].period;
      w.close  = w.open + cfg[s].window;
      w.created_sim = $realtime;
      w.cfg    = cfg[s];
      if (w.close <= commit_hi[s]) w.maybe = 1'b1;
      windows[s].push_back(w);
      next_k[s]++;
    end
  endfunction

  // Close of the window ahead of the first armed window. Stamps below it get
  // no verdict, and below the close of the first armed window too when the
  // commit may have come after that close.
  function void first_armed_edges(int s, output real sure, output real unsure);
    sl_tb_wd_config c = cfg[s];
    sure   = c.start + (first_k[s] - 1) * c.period + c.window;
    unsure = sure;
    if (c.start + first_k[s] * c.period + c.window <= commit_hi[s])
      unsure = sure + c.period;
  endfunction

  // Verdicts that a corrected stamp can get, and the window it names
  function int stamp_allowed(sl_tb_wd_judgement j, real stamp, output int verdict);
    int     s = j.stream;
    longint k;
    int     allowed;
    bit     edge_near;
    bit     midpoint;
    real    sure_edge;
    real    unsure_edge;
    sl_tb_wd_window w;

    verdict     = verdict_of(s, stamp, k, allowed, edge_near, midpoint);
    j.edge_near = j.edge_near || edge_near || midpoint;

    // Before the window ahead of the first armed one. A schedule that starts
    // at window 0 has no window ahead.
    first_armed_edges(s, sure_edge, unsure_edge);
    if (first_k[s] == 0 && k < 0) return VerdictBitsAny;
    if (stamp < sure_edge - LockedError) return VerdictBitNone;
    if (stamp < sure_edge + LockedError) allowed |= VerdictBitNone;
    if (stamp < unsure_edge + LockedError && unsure_edge > sure_edge) allowed |= VerdictBitNone;
    if (k < first_k[s] - 1) return allowed;

    if (allowed & VerdictBitOnTime) begin
      w = window_of(s, k);
      if (w == null || w.maybe || (j.window != null && j.window != w)) return VerdictBitsAny;
      j.window = w;
    end
    return allowed;
  endfunction

  // Sum of the steps applied in (after, upto]
  function real steps_between(realtime after, realtime upto);
    real sum = 0.0;
    foreach (clock_model.step_at[i])
      if (clock_model.step_at[i] > after && clock_model.step_at[i] <= upto)
        sum += clock_model.step_size[i];
    return sum;
  endfunction

  // Engine time holds from a small backward step until core time passes the
  // mark again, or until a re-arm
  function bit holding(realtime t);
    foreach (back_sim[i]) begin
      realtime latest = crossing(back_high[i], back_sim[i]);
      foreach (rearm_sim[r]) if (rearm_sim[r] > back_sim[i] && rearm_sim[r] < latest) latest = rearm_sim[r];
      if (t >= back_sim[i] && t < latest) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every instant in [from, latest] at which a step, a hold or a re-arm
  // changes what the judging of a frame sees, and the instants just before
  function void judging_instants(realtime from, realtime latest, ref realtime instants[$]);
    realtime marks[$];
    instants = '{from, latest};
    foreach (clock_model.step_at[i]) marks.push_back(clock_model.step_at[i]);
    foreach (back_sim[i]) marks.push_back(crossing(back_high[i], back_sim[i]));
    foreach (rearm_sim[i]) marks.push_back(rearm_sim[i] + ArmNsPerStream * rearm_streams[i]);
    foreach (marks[i])
      if (marks[i] > from && marks[i] <= latest) begin
        instants.push_back(marks[i]);
        instants.push_back(marks[i] - 0.001);
      end
  endfunction

  // ===========================================================================
  // Frames
  // ===========================================================================

  // Called when a stream frame starts on the wire. Returns the verdicts the
  // watchdog may give it.
  function sl_tb_wd_judgement judge(sl_tb_frame frame, int s);
    sl_tb_wd_judgement j;

    sync_steps();
    if (!cfg[s].enable) begin
      if (touched[s]) no_verdict[s].hi++;
      return null;
    end
    j        = new();
    j.frame  = frame;
    j.stream = s;
    j.port   = frame.ingress;
    evaluate(j);
    judged[s].push_back(j);
    return j;
  endfunction

  // The verdicts a frame can get over the instants at which its header may
  // be judged. Every step applied after the delimiter and known to the
  // watchdog by then moves the stamp into the newest time base. A frame
  // judged while engine time holds, or while its stream is armed, gets none.
  function void evaluate(sl_tb_wd_judgement j);
    sl_tb_frame frame = j.frame;
    int         s = j.stream;
    real        raw = clock_model.at(frame.t_sfd) + 0.8 * frame.sfd_lane;
    realtime    from = frame.t_sfd + JudgedFromNs - EpochDelayNs;
    realtime    latest = frame.t_sfd + JudgedByNs;
    realtime    instants[$];
    int         lock;
    bit         first = 1'b1;

    j.stamps.delete();
    j.allowed   = 0;
    j.edge_near = 1'b0;
    j.window    = null;
    j.verdict   = VerdictNone;
    j.stamp     = raw + steps_between(frame.t_sfd, from);
    judging_instants(from, latest, instants);
    foreach (instants[i]) begin
      realtime at = instants[i];
      real     stamp = raw + steps_between(frame.t_sfd, at);
      bit      known = 1'b0;
      bit      before_rearm = 1'b0;
      int      verdict;
      int      allowed;
      if (holding(at)) begin
        j.allowed |= VerdictBitNone;
        continue;
      end
      foreach (j.stamps[m]) if (j.stamps[m] == stamp) known = 1'b1;
      if (!known) j.stamps.push_back(stamp);

      // Judged before a re-arm in the frame's own band, against settings the
      // model no longer keeps
      foreach (rearm_sim[r])
        if (at < rearm_sim[r] && rearm_sim[r] <= latest) before_rearm = 1'b1;
      if (before_rearm) begin
        j.allowed = VerdictBitsAny;
        continue;
      end
      foreach (rearm_sim[r])
        if (at >= rearm_sim[r] && at < rearm_sim[r] + ArmNsPerStream * rearm_streams[r])
          j.allowed |= VerdictBitNone;
      if (at < commit_hi_sim[s] + ArmNsPerStream) j.allowed |= VerdictBitNone;

      allowed = stamp_allowed(j, stamp, verdict);
      if (first) begin
        j.stamp   = stamp;
        j.verdict = verdict;
        first     = 1'b0;
      end
      j.allowed |= allowed;
    end
    if (j.allowed == VerdictBitNone) j.window = null;
    frame.stamp = j.stamp;

    // Lock
    lock = clock_model.lock_state(frame.ingress, frame.t_sfd);
    if (lock == 0) j.allowed = VerdictBitNone;
    else if (lock == 1) j.allowed |= VerdictBitNone;

    // A fast rate change starts an epoch every few cycles until the new rate
    // is measured, and a stamp taken up to SlewSlack after it, or judged
    // after it, can fall behind the epoch history
    if (clock_model.fast_change_near(frame.t_sfd, SlewSlack, JudgedByNs)) j.allowed |= VerdictBitNone;

    // Counts toward the window at once when surely on time
    if (j.window != null) begin
      if (j.failed) begin
        if (j.allowed & VerdictBitOnTime) j.window.late_possible = 1'b1;
        if (j.allowed != VerdictBitOnTime && (j.allowed & VerdictBitOnTime)) j.window.unsure++;
      end else if (j.allowed == VerdictBitOnTime) begin
        j.window.good++;
      end else if (j.allowed & VerdictBitOnTime) begin
        j.window.unsure++;
      end
    end
    if (j.allowed & VerdictBitNone) no_verdict[s].hi++;
    if (j.allowed == VerdictBitNone) no_verdict[s].lo++;
  endfunction

  // Takes back what evaluate counted, before a step changes it
  function void retract(sl_tb_wd_judgement j);
    int s = j.stream;
    if (j.window != null) begin
      if (j.allowed == VerdictBitOnTime) begin
        if (!j.failed) j.window.good--;
      end else if (j.allowed & VerdictBitOnTime) begin
        j.window.unsure--;
      end
    end
    if (j.allowed & VerdictBitNone) no_verdict[s].hi--;
    if (j.allowed == VerdictBitNone) no_verdict[s].lo--;
  endfunction

  // Frame cut before its header record was formed. It never reaches the
  // watchdog, so it has no verdict, no drop on a verdict, no WD_NO_VERDICT
  // count and no part in its window.
  function void forget(sl_tb_wd_judgement j);
    int s = j.stream;
    retract(j);
    if (j.drop_sure) drop_watchdog[s].lo--;
    if (j.drop_sure || j.drop_may) drop_watchdog[s].hi--;
    foreach (judged[s][i])
    if (judged[s][i] == j) begin
      judged[s].delete(i);
      break;
    end
  endfunction

  // A judged frame ended with a frame error or overflow, or was cut
  function void withdraw(sl_tb_wd_judgement j, bit certain);
    sl_tb_wd_window w = j.window;
    if (j.failed || w == null) return;
    j.failed = 1'b1;
    if (!certain) begin
      w.late_possible = 1'b1;
      return;
    end
    if (j.allowed == VerdictBitOnTime || j.given == VerdictOnTime) begin
      w.good--;
      if (w.good == 0 && w.unsure == 0 && clock_model.now() >= w.close) begin
        w.withdrawn_sim = $realtime;
        if (w.settled && !w.missing) begin
          w.missing     = 1'b1;
          w.settled     = 1'b0;
          w.deadline_ns = LateMissingBound;
        end
      end
    end else if (j.allowed & VerdictBitOnTime) begin
      w.late_possible = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Time steps
  // ===========================================================================

  // Frames whose header may be judged after a new step are judged again
  function void sync_steps();
    realtime earliest = -1.0;
    while (steps_seen < clock_model.step_at.size()) begin
      realtime at = clock_model.step_at[steps_seen];
      real     size = clock_model.step_size[steps_seen];
      real     prior = clock_model.step_before[steps_seen];
      steps_seen++;
      if (earliest < 0.0) earliest = at;
      if (size > rearm_thresh || -size > rearm_thresh) begin
        rearm(prior, prior + size);
        rearm_sim.push_back(at);
        rearm_streams.push_back(enabled.size());
      end else if (size < 0.0) begin
        back_sim.push_back(at);
        back_high.push_back(prior);
      end
    end
    if (earliest < 0.0) return;
    for (int s = 0; s < NumStreams; s++)
      foreach (judged[s][i]) begin
        sl_tb_wd_judgement j = judged[s][i];
        if (j.matched || j.frame.t_sfd + JudgedByNs < earliest) continue;
        retract(j);
        evaluate(j);
      end
  endfunction

  // Every enabled stream starts again from the new time. Windows open across
  // the step, and those the step passes over, are quiet: they may or may not
  // be declared and count neither way. Windows that closed before the step
  // keep their place in the count.
  function void rearm(real prior, real after);
    foreach (enabled[i]) begin
      int s = enabled[i];
      foreach (windows[s][j]) begin
        sl_tb_wd_window w = windows[s][j];
        if (w.close > prior && w.open < prior) begin
          w.maybe = 1'b1;
          w.quiet = 1'b1;
        end
      end
      first_k[s] = first_after(s, after);

      // Back in time, windows not yet open are made again in the new time
      // base, and closed ones are kept apart from their new namesakes
      if (after < prior) begin
        for (int j = windows[s].size() - 1; j >= 0; j--) begin
          sl_tb_wd_window w = windows[s][j];
          if (w.open >= prior) windows[s].delete(j);
          else w.stale = 1'b1;
        end
        next_k[s] = first_k[s];
      end
      extend(s, first_k[s]);
      foreach (windows[s][j]) begin
        sl_tb_wd_window w = windows[s][j];
        if (w.stale || w.settled || w.open >= after) continue;
        if (w.close > after || w.close > prior) begin
          w.maybe = 1'b1;
          w.quiet = 1'b1;
        end
      end
      advance(s, $realtime);
    end
  endfunction

  // First simulation instant after from at which time reached value
  function realtime crossing(real value, realtime from);
    for (int i = 0; i < clock_model.seg_sim.size(); i++) begin
      realtime seg_start = clock_model.seg_sim[i];
      realtime seg_end = i + 1 < clock_model.seg_sim.size() ? clock_model.seg_sim[i+1] : 1.0e15;
      real     v0 = clock_model.seg_value[i];
      real     slope = clock_model.seg_slope[i];
      realtime t;
      if (seg_end <= from) continue;
      if (seg_start < from) begin
        v0 = v0 + (from - seg_start) * slope;
        seg_start = from;
      end
      if (v0 >= value) return seg_start;
      t = seg_start + (value - v0) / slope;
      if (t < seg_end) return t;
    end
    return 1.0e15;
  endfunction

  // ===========================================================================
  // Outputs
  // ===========================================================================

  function void fail(string msg);
    sl_tb_log::error($sformatf("watchdog: %s", msg));
  endfunction

  // Events: a verdict names its frame by stream, port and stamp, a missing
  // window by its close
  function void event_in(sl_wd_event_t ev, realtime at);
    int  s = ev.stream;
    real stamp = sl_tb_time::decode(ev.stamp);
    events.push_back(ev);
    if (ev.verdict <= VerdictNone || ev.verdict > VerdictMissing) begin
      fail($sformatf("event of stream %0d with verdict code %0d", s, ev.verdict));
      return;
    end
    event_count[s][ev.verdict]++;
    if (ev.verdict == VerdictMissing) missing_event(s, stamp);
    else verdict_event(ev, s, stamp);
  endfunction

  // Windows of both sides of a backward step can share a close, so one
  // without its event is taken first
  function void missing_event(int s, real close);
    sl_tb_wd_window found;
    foreach (windows[s][i]) begin
      sl_tb_wd_window w = windows[s][i];
      if (w.close - close < StampTolerance && close - w.close < StampTolerance) begin
        if (found == null || (found.event_seen && !w.event_seen)) found = w;
      end
    end
    if (found == null) begin
      fail($sformatf("missing event of stream %0d closing at %0.3f names no window of the stream",
                     s, close));
      return;
    end
    if (found.event_seen) fail($sformatf("%s: second missing event", found.describe()));
    found.event_seen = 1'b1;
  endfunction

  function void verdict_event(sl_wd_event_t ev, int s, real stamp);
    sl_tb_wd_judgement best;
    real    best_error = 1.0e9;
    real    best_stamp;
    longint k;
    int     own_allowed;
    bit     edge_near;
    bit     midpoint;
    int     own;

    sync_steps();
    foreach (judged[s][i]) begin
      sl_tb_wd_judgement j = judged[s][i];
      if (j.matched || j.port != ev.port) continue;
      foreach (j.stamps[c]) begin
        real error = j.stamps[c] - stamp;
        if (error < 0) error = -error;
        if (error < best_error) begin
          best       = j;
          best_error = error;
          best_stamp = j.stamps[c];
        end
      end
    end
    if (best == null || best_error > 100.0) begin
      fail($sformatf("%s event of stream %0d, port %0d, stamp %0.3f, for no frame judged",
                     sl_tb_verdict_name(ev.verdict), s, ev.port, stamp));
      return;
    end
    best.matched     = 1'b1;
    best.given       = ev.verdict;
    best.given_stamp = stamp;
    stamps_checked++;
    if (best_error > worst_stamp_error) worst_stamp_error = best_error;
    if (best_error >= StampTolerance)
      fail($sformatf("%s: stamp %0.4f differs by %0.4f ns from the model's %0.4f (delimiter at %0.1f ns)",
                     best.frame.describe(), stamp, best_error, best_stamp, best.frame.t_sfd));
    if (!ev.locked) fail($sformatf("%s: verdict event without the lock flag", best.frame.describe()));

    // Own stamp decides within the locked error of an edge
    own = verdict_of(s, stamp, k, own_allowed, edge_near, midpoint);
    verdicts_checked++;
    if (best.edge_near) edge_verdicts++;
    if (!(best.allowed & (1 << ev.verdict)))
      fail($sformatf("%s: verdict %s, model %s (stamp %0.4f, allowed %b, delimiter at %0.1f ns)",
                     best.frame.describe(), sl_tb_verdict_name(ev.verdict),
                     sl_tb_verdict_name(best.verdict), best_stamp, best.allowed, best.frame.t_sfd));
    else if (best.edge_near && !midpoint && own != ev.verdict && best.allowed != VerdictBitsAny)
      fail($sformatf("%s: verdict %s differs from %s of its own stamp %0.4f at an edge",
                     best.frame.describe(), sl_tb_verdict_name(ev.verdict),
                     sl_tb_verdict_name(own), stamp));

    // An unsure on-time frame is now known
    if (best.window != null && best.allowed != VerdictBitOnTime && (best.allowed & VerdictBitOnTime)) begin
      best.window.unsure--;
      if (ev.verdict == VerdictOnTime) begin
        if (best.failed) best.window.late_possible = 1'b1;
        else best.window.good++;
      end
    end
  endfunction

  function void pulse_in(int s, realtime at);
    sl_tb_wd_window best;
    bit             best_must;
    pulses++;
    mark_closes(s);
    if (!(s inside {enabled}) && windows[s].size() == 0) begin
      fail($sformatf("wd_missing_o[%0d] pulsed for a stream without windows", s));
      return;
    end
    // The oldest open window that must be missing, else one that may be
    foreach (windows[s][i]) begin
      sl_tb_wd_window w = windows[s][i];
      bit must = w.good == 0 && w.unsure == 0 && !w.maybe && !w.late_possible;
      if (w.settled || w.pulse_seen || w.close_sim < 0.0 || w.close_sim > at) continue;
      if (w.good > 0 && !w.maybe && !w.late_possible) continue;
      if (best == null || (must && !best_must)) begin
        best      = w;
        best_must = must;
      end
    end
    if (best == null) begin
      fail($sformatf("wd_missing_o[%0d] pulsed at %0.1f ns with no window closed and unsatisfied",
                     s, at));
      return;
    end
    best.pulse_seen = 1'b1;
    best.pulse_sim  = at;
    if (best.withdrawn_sim >= 0.0) late_pulses++;
    advance(s, at);
  endfunction

  // ===========================================================================
  // Consecutive misses in window order
  // ===========================================================================

  localparam int EndUnknown   = 0;
  localparam int EndMissing   = 1;
  localparam int EndSatisfied = 2;
  localparam int EndNeutral   = 3;

  // A frame that may still satisfy its window has not ended yet. A frame end
  // reaches the model at a core edge after its Terminate, so the failure of
  // a frame that has just ended may not be known yet.
  function bit outcome_pending(sl_tb_wd_window w);
    foreach (judged[w.stream][i]) begin
      sl_tb_wd_judgement j = judged[w.stream][i];
      if (j.window != w || j.failed) continue;
      if (j.frame.ended && $realtime - j.frame.t_end > EndTakenNs) continue;
      if (!(j.allowed & VerdictBitOnTime)) continue;
      if (j.matched && j.given != VerdictOnTime) continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // An on-time frame of the window that ended good
  function bit good_ended(sl_tb_wd_window w);
    foreach (judged[w.stream][i]) begin
      sl_tb_wd_judgement j = judged[w.stream][i];
      if (j.window != w || j.failed || !j.frame.ended) continue;
      if ($realtime - j.frame.t_end <= EndTakenNs) continue;
      if (j.allowed == VerdictBitOnTime || (j.matched && j.given == VerdictOnTime)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A window is missing at its flag, and satisfied once it has closed and one
  // of its on-time frames has ended good, or once it got no flag by its
  // deadline. The clear of a commit counts as satisfied. A quiet window, and
  // one that a commit may have dropped and that got no flag, count neither
  // way.
  function int end_of(sl_tb_wd_window w);
    if (w.clear) return EndSatisfied;
    if (w.pulse_seen) return EndMissing;
    if (w.quiet) return EndNeutral;
    if (w.close_sim < 0.0) return EndUnknown;
    if (!w.maybe && good_ended(w)) return EndSatisfied;
    if (!w.settled || outcome_pending(w)) return EndUnknown;
    if (w.good == 0 && w.unsure == 0 && !w.maybe && !w.late_possible) return EndMissing;
    if (w.maybe) return EndNeutral;
    return EndSatisfied;
  endfunction

  function bit alarms(sl_tb_wd_config c);
    return c != null && c.critical && c.threshold != 0;
  endfunction

  // Applies the known ends in window order up to the first window still
  // waiting. Past it, a run of misses that follows a satisfied window or the
  // clear of a commit is known as well, so its alarm is decided there. The
  // alarm of a run that joins a waiting window waits for that window's end,
  // and comes only if the count crosses the threshold in the run. A run is
  // judged by the settings its windows closed under.
  function void advance(int s, realtime at);
    bit applying = 1'b1;
    bit known = 1'b1;
    int count = consecutive[s];
    for (int i = 0; i < windows[s].size(); i++) begin
      sl_tb_wd_window w = windows[s][i];
      int             outcome;
      if (w.counted) continue;
      outcome = end_of(w);
      if (outcome == EndUnknown) begin
        applying = 1'b0;
        known    = 1'b0;
        continue;
      end
      if (applying) w.counted = 1'b1;
      if (outcome == EndSatisfied) begin
        count = 0;
        known = 1'b1;
      end else if (outcome == EndMissing) begin
        int next = count < 255 ? count + 1 : 255;
        if (known && !w.alarm_decided) begin
          w.alarm_decided = 1'b1;
          if (alarms(w.cfg) && count < w.cfg.threshold && next >= w.cfg.threshold)
            raise_alarm(s, at, at > w.pulse_sim + 1.0 ? OutcomeBound + AlarmBound : AlarmBound);
        end
        count = next;
      end
      if (applying) consecutive[s] = count;
    end
  endfunction

  // wd_alarm_o rises unless it is still raised from an earlier alarm
  function void raise_alarm(int s, realtime at, real bound);
    sl_tb_wd_alarm alarm = new();
    alarm_expected = 1'b1;
    alarm_stream   = s;
    alarm_due_sim  = at;
    alarms_raised++;
    alarm.stream = s;
    alarm.at     = at;
    alarm.by     = at + bound;
    if (estop != null && model_down != null)
      alarm.stop = estop.injected_stop(s, model_down.down_mask(), model_down.unsure_mask());
    if (alarm_level) alarms_absorbed++;
    else alarms_due.push_back(alarm);
  endfunction

  // Every stream's ends known by now
  function void refresh_alarms(realtime at);
    for (int s = 0; s < NumStreams; s++)
      if (windows[s].size() > 0) begin
        mark_closes(s);
        advance(s, at);
      end
  endfunction

  // ===========================================================================
  // Window closes
  // ===========================================================================

  // Windows whose close has passed are given the instant of their close
  function void mark_closes(int s);
    realtime now = $realtime;
    real     t = clock_model.now();
    foreach (windows[s][i]) begin
      sl_tb_wd_window w = windows[s][i];
      if (w.close_sim >= 0.0 || w.close > t) continue;
      w.had_unsure = w.unsure > 0;
      w.close_sim = crossing(w.close, w.created_sim);
      if (w.close_sim > now) w.close_sim = now;
    end
  endfunction

  // Windows past their deadline are judged
  function void settle(int s);
    realtime now = $realtime;
    mark_closes(s);
    foreach (windows[s][i]) begin
      sl_tb_wd_window w = windows[s][i];
      realtime due;
      if (w.settled || w.close_sim < 0.0) continue;
      due = w.close_sim + w.deadline_ns;
      if (w.unsure > 0 || w.had_unsure || w.late_possible || (w.maybe && !w.near_commit) ||
          w.withdrawn_sim >= 0.0)
        due = w.close_sim + LateMissingBound;
      if (now <= due + 5.0) continue;
      judge_window(w);
    end
    advance(s, now);
    while (windows[s].size() > 64 && windows[s][0].settled && windows[s][0].counted &&
           windows[s][0].pulse_seen == windows[s][0].event_seen) void'(windows[s].pop_front());
  endfunction

  function void judge_window(sl_tb_wd_window w);
    bit must = w.good == 0 && w.unsure == 0 && !w.maybe && !w.late_possible;
    bit may = w.good == 0 || w.maybe || w.late_possible;
    real latency;
    w.settled = 1'b1;
    if (w.pulse_seen) begin
      latency = w.pulse_sim - w.close_sim;
      if (w.withdrawn_sim >= 0.0) begin
        if (latency > worst_late_missing_ns) worst_late_missing_ns = latency;
        if (latency > LateMissingBound)
          fail($sformatf("%s: late missing flag %0.1f ns after the close, bound %0.0f ns",
                         w.describe(), latency, LateMissingBound));
      end else if (!w.maybe && !w.had_unsure && w.unsure == 0 && !w.late_possible) begin
        if (latency > worst_missing_ns) worst_missing_ns = latency;
        if (latency > MissingBound)
          fail($sformatf("%s: missing flag %0.1f ns after the close, bound %0.0f ns",
                         w.describe(), latency, MissingBound));
      end
      if (!may)
        fail($sformatf("%s: declared missing with %0d on-time frames", w.describe(), w.good));
    end else begin
      if (must)
        fail($sformatf("%s: no missing flag within %0.0f ns of the close at %0.1f ns",
                       w.describe(),
                       w.withdrawn_sim >= 0.0 || w.had_unsure ? LateMissingBound : MissingBound,
                       w.close_sim));
    end
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================

  task run();
    longint  cycle;
    realtime prev_edge = 0.0;
    bit [NumStreams-1:0] last_missing;
    forever begin
      @(posedge vif.clk);
      cycle++;
      sample(prev_edge, last_missing);
      prev_edge = $realtime;
      if (cycle % 8 == 0) begin
        sync_steps();
        foreach (enabled[i]) begin
          int s = enabled[i];
          extend(s, longint'($floor((clock_model.now() + Horizon - cfg[s].start) / cfg[s].period)));
        end
        for (int s = 0; s < NumStreams; s++) if (windows[s].size() > 0) settle(s);
      end
    end
  endtask

  // Outputs registered at the previous edge
  function void sample(realtime at, ref bit [NumStreams-1:0] last_missing);
    if (vif.rst_n !== 1'b1) begin
      last_missing = '0;
      alarm_level  = 1'b0;
      return;
    end
    if ($isunknown({vif.wd_event_valid, vif.wd_alarm, vif.wd_missing})) begin
      fail("unknown value on wd_event_valid_o, wd_alarm_o or wd_missing_o");
      return;
    end
    if (vif.wd_event_valid) event_in(vif.wd_event, at);
    if (vif.wd_missing != '0) begin
      for (int s = 0; s < NumStreams; s++)
        if (vif.wd_missing[s]) begin
          if (last_missing[s]) fail($sformatf("wd_missing_o[%0d] high for two cycles", s));
          else pulse_in(s, at);
        end
    end
    last_missing = vif.wd_missing;
    if (vif.wd_alarm && !alarm_level) begin
      alarm_seen     = 1'b1;
      alarm_rise_sim = at;
      if (alarms_due.size() == 0) refresh_alarms(at);
      if (alarms_due.size() > 0) void'(alarms_due.pop_front());
      else fail("wd_alarm_o rose with no critical stream newly at its miss threshold");
    end
    while (alarms_due.size() > 0 && at > alarms_due[0].by) begin
      sl_tb_wd_alarm alarm = alarms_due.pop_front();
      fail($sformatf("stream %0d reached its miss threshold at %0.1f ns but wd_alarm_o stayed low for %0.0f ns",
                     alarm.stream, alarm.at, alarm.by - alarm.at));
    end
    alarm_level = vif.wd_alarm;
  endfunction

  // Every window closed by now is judged, every frame given its verdict
  function void close_all();
    for (int s = 0; s < NumStreams; s++) begin
      settle(s);
      foreach (windows[s][i]) begin
        sl_tb_wd_window w = windows[s][i];
        if (w.pulse_seen && !w.event_seen)
          fail($sformatf("%s: missing flag without a missing event", w.describe()));
        if (w.event_seen && !w.pulse_seen)
          fail($sformatf("%s: missing event without a missing flag", w.describe()));
      end
      foreach (judged[s][i]) begin
        sl_tb_wd_judgement j = judged[s][i];
        if (!j.matched && !(j.allowed & VerdictBitNone))
          fail($sformatf("%s: no verdict event, model %s (stamp %0.4f, allowed %b, delimiter at %0.1f ns)",
                         j.frame.describe(), sl_tb_verdict_name(j.verdict), j.stamp, j.allowed,
                         j.frame.t_sfd));
      end
    end
    foreach (alarms_due[i])
      fail($sformatf("stream %0d reached its miss threshold at %0.1f ns but wd_alarm_o stayed low",
                     alarms_due[i].stream, alarms_due[i].at));
  endfunction

  function void report(string test_name);
    if (stamps_checked == 0 && pulses == 0) return;
    $display("MEASURED %s: stamps checked %0d, worst stamp error %0.4f ns (bound %0.1f), verdicts checked %0d of which %0d at an edge",
             test_name, stamps_checked, worst_stamp_error, StampTolerance, verdicts_checked,
             edge_verdicts);
    $display("MEASURED %s: missing flags %0d, worst close to flag %0.1f ns (bound %0.0f), late missing flags %0d, worst %0.1f ns (bound %0.0f)",
             test_name, pulses, worst_missing_ns, MissingBound, late_pulses,
             worst_late_missing_ns, LateMissingBound);
    if (alarms_raised > 0)
      $display("MEASURED %s: alarms expected %0d, of which %0d while wd_alarm_o was still raised",
               test_name, alarms_raised, alarms_absorbed);
  endfunction
endclass
