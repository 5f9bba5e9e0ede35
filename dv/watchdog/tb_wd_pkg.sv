// =============================================================================
// tb_wd_pkg.sv: watchdog reference model
// =============================================================================

package tb_wd_pkg;

  import sl_pkg::*;

  // ===========================================================================
  // Time
  // ===========================================================================

  // Times are kept in units of 2^-16 ns in a longint, which covers 39 hours
  localparam longint Unit = 65536;
  localparam longint CycleUnits = 163840;

  function automatic longint ns(longint value);
    return value * Unit;
  endfunction

  function automatic sl_time_t to_time(longint amount);
    sl_time_t t;
    t.ns   = 64'(amount >>> 16);
    t.frac = 16'(amount & 64'hFFFF);
    return t;
  endfunction

  function automatic longint floor_div(longint a, longint b);
    longint q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [19:0] AddrCtrl = 20'h0_0100;
  localparam logic [19:0] AddrAlarm = 20'h0_0104;
  localparam logic [19:0] AddrWptr = 20'h0_0110;
  localparam logic [19:0] AddrRptr = 20'h0_0114;
  localparam logic [19:0] AddrOverflow = 20'h0_0118;

  localparam int OffStartLo = 'h20;
  localparam int OffStartHi = 'h24;
  localparam int OffPeriod = 'h28;
  localparam int OffWindow = 'h2C;
  localparam int OffCtrlS = 'h30;
  localparam int OffStatus = 'h34;

  localparam int LogEntries = 512;

  localparam int CntEarly = 0;
  localparam int CntOnTime = 1;
  localparam int CntLate = 2;
  localparam int CntMissing = 3;
  localparam int CntDrop = 4;
  localparam int CntNoVerdict = 5;

  function automatic logic [19:0] stream_reg(int stream, int offset);
    return 20'(32'h2_0000 + stream * 32'h40 + offset);
  endfunction

  function automatic logic [19:0] count_reg(int stream, int index);
    return 20'(32'h6_0000 + stream * 32'h40 + index * 4);
  endfunction

  function automatic logic [19:0] log_reg(int index, int word);
    return 20'(32'h7_0000 + index * 16 + word * 4);
  endfunction

  // ===========================================================================
  // Verdict rules
  // ===========================================================================

  typedef struct {
    sl_verdict_e verdict;
    longint      window;
  } judged_t;

  // One stream's schedule from the time it was armed. Windows before first
  // get no verdict, and the window quiet (after a step) neither.
  int sched_count;

  class wd_sched;
    int     id;
    longint start;
    longint period;
    longint width;
    longint first;
    longint quiet;
    longint valid_from;
    longint valid_to;
    longint armed_by;

    function new(longint start, longint period, longint width);
      this.id         = sched_count++;
      this.start      = start;
      this.period     = period;
      this.width      = width;
      this.first      = 0;
      this.quiet      = -1;
      this.valid_from = 0;
      this.valid_to   = 64'h7FFF_FFFF_FFFF_FFFF;
      this.armed_by   = 0;
    endfunction

    function longint open_of(longint k);
      return start + k * period;
    endfunction

    function longint close_of(longint k);
      return start + k * period + width;
    endfunction

    // First window whose close lies after a time, and the window open then
    function void arm_at(longint now_ns, bit step);
      longint age = now_ns - start - width;
      if (age < 0) first = 0;
      else first = age / period + 1;
      quiet = (step && open_of(first) < now_ns) ? first : -1;
    endfunction

    // A stamp in units: on time in [open, close), late in the first half of
    // the gap after a close, early in the second half
    function judged_t grid(longint t);
      judged_t r;
      longint  k;
      longint  gap;
      longint  past;
      k        = floor_div(t - ns(start), ns(period));
      r.window = k;
      if (t < ns(open_of(k) + width)) begin
        r.verdict = VerdictOnTime;
      end else begin
        gap  = ns(period - width);
        past = t - ns(close_of(k));
        if (2 * past < gap) begin
          r.verdict = VerdictLate;
        end else begin
          r.verdict = VerdictEarly;
          r.window  = k + 1;
        end
      end
      return r;
    endfunction

    function judged_t classify(longint t);
      judged_t r = grid(t);
      if (r.verdict == VerdictLate ? (r.window < first - 1) : (r.window < first)) begin
        r.verdict = VerdictNone;
      end
      if (quiet >= 0 && (r.window == quiet || (r.verdict == VerdictLate &&
                                               r.window == quiet - 1))) begin
        r.verdict = VerdictNone;
      end
      return r;
    endfunction
  endclass

  // ===========================================================================
  // Frames and windows
  // ===========================================================================

  typedef enum {
    OcNone,
    OcGood,
    OcFail
  } oc_kind_e;

  // What is known of one window: on-time frames and their outcomes
  class wd_window;
    int     stream;
    longint index;
    longint close;
    int     good;
    int     pending;
    bit     uncertain;
  endclass


  class wd_frame;
    int                       stream;
    int                       port;
    longint                   stamp;
    logic        [EpochW-1:0] epoch;
    bit                       locked;
    bit                       is_stream;
    bit                       void_rec;
    oc_kind_e                 outcome;
    int                       oc_delay;
    longint                   oc_cycle;
    longint                   oc_ns;
    bit                       drop_flag;
    // Filled on the way
    longint                   count_cycle;
    longint                   judge_at;
    int                       session;
    longint                   judge_cycle;
    int                       lane;
    sl_verdict_e              want;
    bit                       either;
    sl_verdict_e              grid;
    longint                   window;
    longint                   corrected;
    bit                       counted;
    bit                       judged;
    sl_verdict_e              got;
    wd_window                 win;
    int                       sched_id;
  endclass

  // ===========================================================================
  // Windows of the random order test
  // ===========================================================================

  typedef enum {
    FillGood,
    FillNone,
    FillPending,
    FillPair,
    FillLost
  } order_fill_e;

  class order_window;
    int          stream;
    longint      index;
    longint      close;
    order_fill_e fill;
    wd_frame     frames      [$];
    longint      planned_end;
    // Settings in force at the close, by which its run is judged
    bit          critical;
    int          thresh;
    // Known once every outcome has come
    longint      end_ns;
    bit          missing;
    longint      applied;
  endclass

endpackage
