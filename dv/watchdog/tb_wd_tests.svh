// ======================================================================// tb_wd_tests.svh: watchdog test sequences
// ======================================================================
// ====================================================================// Registers
// ====================================================================
task automatic test_regs();
  int stream;
  logic [31:0] word;

  $display("phase: reset values");
  reg_expect(AddrCtrl, '0);
  reg_expect(AddrAlarm, '0);
  reg_expect(AddrWptr, '0);
  reg_expect(AddrRptr, '0);
  reg_expect(AddrOverflow, '0);
  for (int i = 0; i < 4; i++) begin
    stream = (i == 0) ? 0 : (i == 3) ? NumStreams - 1 : $urandom_range(NumStreams - 1);
    for (int off = 'h20; off <= 'h34; off += 4) reg_expect(stream_reg(stream, off), '0);
    for (int c = 0; c < 6; c++) reg_expect(count_reg(stream, c), '0);
  end
  for (int w = 0; w < 4; w++) begin
    reg_expect(log_reg(0, w), '0);
    reg_expect(log_reg(LogEntries - 1, w), '0);
  end

  $display("phase: read and write");
  reg_write(AddrCtrl, 32'hFFFF_FFFF);
  reg_expect(AddrCtrl, 32'h1);
  reg_write(AddrCtrl, 32'h0);
  reg_expect(AddrCtrl, 32'h0);
  reg_write(AddrRptr, 32'hFFFF_FE05);
  reg_expect(AddrRptr, 32'h0000_0005);
  reg_write(AddrRptr, 32'h0);
  reg_write(AddrAlarm, 32'hFFFF_FFFF);
  reg_expect(AddrAlarm, '0);
  stream = $urandom_range(NumStreams - 1);
  for (int off = 'h20; off <= 'h2C; off += 4) begin
    word = $urandom;
    reg_write(stream_reg(stream, off), word);
    reg_expect(stream_reg(stream, off), word);
  end
  // Words are staged until the commit
  reg_expect(stream_reg(stream, OffCtrlS), '0);
  reg_expect(stream_reg(stream, OffStatus), '0);

  $display("phase: commits");
  // Periods and windows at and past their limits
  check_commit(stream, 1024, 1, 1);
  check_commit(stream, 1023, 1, 0);
  check_commit(stream, 1024, 0, 0);
  check_commit(stream, 1024, 1023, 1);
  check_commit(stream, 1024, 1024, 0);
  check_commit(stream, 64'h8000_0000, 64'h7FFF_FFFF, 1);
  check_commit(stream, 64'h8000_0001, 1000, 0);
  check_commit(stream, 64'hFFFF_FFFF, 1000, 0);
  // A stream that is not enabled is never armed
  configure(stream, engine + 5000, 5000, 100, 0, 1, 7);
  reg_expect(stream_reg(stream, OffCtrlS), 32'h0000_0702);
  run_cycles(300);
  reg_expect(stream_reg(stream, OffStatus), '0);

  $display("phase: errors");
  reg_expect_err(1'b1, AddrWptr);
  reg_expect_err(1'b1, AddrOverflow);
  reg_expect_err(1'b0, 20'h0_0108);
  reg_expect_err(1'b1, 20'h0_010C);
  reg_expect_err(1'b0, 20'h0_011C);
  reg_expect_err(1'b0, 20'h0_01FC);
  reg_expect_err(1'b1, 20'h0_0102);
  reg_expect_err(1'b1, stream_reg(stream, OffStatus));
  reg_expect_err(1'b0, stream_reg(stream, 'h00));
  reg_expect_err(1'b1, stream_reg(stream, 'h1C));
  reg_expect_err(1'b0, stream_reg(stream, 'h38));
  reg_expect_err(1'b0, stream_reg(NumStreams, OffStartLo));
  reg_expect_err(1'b1, stream_reg(NumStreams, OffCtrlS));
  reg_expect_err(1'b1, count_reg(stream, CntEarly));
  reg_expect_err(1'b0, count_reg(stream, 6));
  reg_expect_err(1'b0, count_reg(stream, 7));
  reg_expect_err(1'b0, count_reg(stream, 8));
  reg_expect_err(1'b0, count_reg(NumStreams, 0));
  reg_expect_err(1'b1, log_reg(3, 0));
  reg_expect_err(1'b0, 20'h7_2000);
  reg_expect_err(1'b0, 20'h5_0000);
  // Failed writes change nothing
  reg_expect(AddrCtrl, '0);
endtask

task automatic check_commit(int stream, longint period, longint width, bit valid);
  configure(stream, engine + 100_000, period, width, 1, 1, 3);
  reg_expect(stream_reg(stream, OffPeriod), period[31:0]);
  reg_expect(stream_reg(stream, OffWindow), width[31:0]);
  reg_expect(stream_reg(stream, OffCtrlS), {16'h0, 8'h03, 6'h0, 1'b1, valid});
  run_cycles(200);
  reg_expect(stream_reg(stream, OffStatus), 32'(valid));
endtask

// ====================================================================// Zone edges
// ====================================================================
// Stamps on the open and close edges and around the gap midpoint, for even and
// odd gaps, each in a window of its own so that the missing windows are known
task automatic test_edges();
  int count = (NumStreams >= 8) ? 8 : NumStreams;
  longint base = engine + 20_000;
  longint period[8] = '{2000, 2001, 1024, 1025, 5000, 3333, 20_000, 1500};
  longint width[8] = '{500, 500, 1, 1023, 4999, 1000, 10_000, 749};

  for (int s = 0; s < count; s++) begin
    configure(s, base + 37 * s, period[s], width[s]);
    drop_flag[s] = s[0];
  end
  run_cycles(300);
  for (int s = 0; s < count; s++) begin
    wd_sched sc = sched[s];
    longint gap = sc.period - sc.width;
    longint mid = ns(sc.width) + ns(gap) / 2;
    longint offsets[$];
    // Offsets from each window's open, in units
    offsets = '{
        0,
        1,
        ns(sc.width) - 1,
        ns(sc.width),
        ns(sc.width) + 1,
        mid - 1,
        mid,
        mid + 1,
        ns(sc.period) - 1,
        -1,
        -ns(gap) / 2 - 1,
        -ns(gap) / 2
    };
    for (int i = 0; i < offsets.size(); i++) begin
      longint  k = 2 + 2 * i;
      wd_frame f = make_frame(s, $urandom_range(NumPorts - 1), ns(sc.open_of(k)) + offsets[i]);
      send(f);
    end
    // Windows with only failed, only pending and no frames
    for (int k = 2 * offsets.size() + 2; k < 2 * offsets.size() + 8; k++) begin
      wd_frame f = make_frame(s, $urandom_range(NumPorts - 1), ns(sc.open_of(k)) + 1);
      f.outcome = (k % 3 == 0) ? OcFail : (k % 3 == 1) ? OcNone : OcGood;
      send(f);
    end
  end
  run_until(base + 32 * 20_000 + PendBound + 3000);
  finish_test();
  if (loaded_before == 0) fail("no on-time frame came after its close was loaded in the due set");
endtask

// ====================================================================// Many closes together
// ====================================================================
// Closes of many streams at one instant or spread over one microsecond. Even
// windows close with nothing in flight. Just before each odd close every port
// sees a delimiter, counted as late as the close delay allows and judged from
// record_lag ns after its stamp, so the closes wait for those eight records.
task automatic test_burst(int count, bit spread);
  longint base = engine + 20_000;
  longint period = 10_000;
  longint width = 2_000;
  int     windows = 12;

  if (count > NumStreams) count = NumStreams;
  for (int s = 0; s < count; s++) begin
    configure(s, base + (spread ? (1000 * s) / count : 0), period, width);
  end
  run_cycles(200);
  for (int k = 1; k <= windows; k += 2) begin
    longint close = sched[0].close_of(k);
    bit     busy                         [NumPorts];
    int     sent = 0;
    // A few streams are satisfied by a frame in the last nanosecond, only
    // where records are in flight anyway. A port carries one delimiter near
    // the close, and the records of one instant alternate between the lanes.
    for (int s = 0; s < count; s += 7) begin
      if ((k + s) % 3 != 0) begin
        longint near = sched[s].close_of(k) - close;
        int     port = s % NumPorts;
        for (int i = 0; i < NumPorts && busy[port] && near < 100; i++) port = (port + 1) % NumPorts;
        if (near < 100 && busy[port]) continue;
        begin
          wd_frame f = make_frame(s, port, ns(sched[s].close_of(k)) - 1);
          if (near < 100) begin
            busy[port] = 1'b1;
            f.lane     = sent % 2;
            sent++;
          end
          send(f, CloseDelay - 1, record_lag);
        end
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (!busy[p]) begin
        wd_frame f = make_frame(0, p, ns(close) - ns(4));
        f.is_stream = 1'b0;
        f.lane      = sent % 2;
        sent++;
        send(f, CloseDelay - 1, record_lag);
      end
    end
  end
  run_until(sched[0].close_of(windows) + PendBound + 3000);
  finish_test();
  measure_latency(0, 64'h7FFF_FFFF_FFFF_FFFF);
  report_latency(count, spread, period, base);
endtask

// Flag latency split by windows with and without records in flight
function automatic void report_latency(int count, bit spread, longint period, longint base);
  longint worst [2];
  longint cycles[2];
  for (int s = 0; s < count; s++) begin
    for (int i = 0; i < missing_at[s].size(); i++) begin
      longint flag = missing_at[s][i];
      wd_sched sc = history[s][0];
      longint k = floor_div(flag - sc.start - sc.width, sc.period);
      longint lat = flag - sc.close_of(k);
      int kind = int'(k % 2);
      if (lat > worst[kind]) worst[kind] = lat;
    end
  end
  for (int i = 0; i < 2; i++) cycles[i] = (worst[i] * 2 + 4) / 5;
  $display(
      "latency %0d closes %s: worst %0d ns (%0d cycles) with nothing in flight, %0d ns (%0d cycles) with eight records in flight",
      count, spread ? "within 1 us" : "at one instant", worst[0], cycles[0], worst[1], cycles[1]);
  if (worst[0] > 80) fail($sformatf("flag latency %0d ns with nothing in flight", worst[0]));
  if (worst[1] > 80) fail($sformatf("flag latency %0d ns with records in flight", worst[1]));
endfunction

// ====================================================================// Closes loaded after their close
// ====================================================================
// Sixty-four closes at one instant, 24 ns before the end of a wheel slot,
// fill the due set, so the closes of eight more streams 30 ns later, in the
// next slot, are loaded only once the first retire, after their own close.
// Each of the eight has an on-time frame in its last nanosecond whose
// delimiter is counted as late as the close delay allows, so its close must
// still wait for that record.
task automatic test_late_load();
  int     count = sl_wd_pkg::DueEntries;
  int     late = NumPorts;
  longint slot = 1024;
  longint width = 2_000;
  longint period = 10 * slot;
  longint base = ((engine + 20_000) / slot) * slot + slot - 24 - width;
  int     windows = 8;
  int     loaded = 0;

  if (count + late > NumStreams) begin
    fail("the test needs more streams than the due set has entries");
    return;
  end
  for (int s = 0; s < count; s++) configure(s, base, period, width);
  for (int s = count; s < count + late; s++) configure(s, base + 30, period, width);
  run_cycles(300);
  for (int k = 1; k <= windows; k++) begin
    for (int s = count; s < count + late; s++) begin
      wd_frame f = make_frame(s, s - count, ns(sched[s].close_of(k)) - 1);
      send(f, CloseDelay - 1);
    end
  end
  run_until(sched[0].close_of(windows) + PendBound + 3000);
  finish_test();
  for (int s = count; s < count + late; s++) loaded += late_loads[s];
  $display("closes with a frame in flight loaded after their close: %0d", loaded);
  if (loaded < windows * late) fail("the closes with a frame were loaded ahead of their close");
endtask

// ====================================================================// Shortest period with closes at slot ends
// ====================================================================
task automatic test_short_period();
  int     count = (NumStreams >= 24) ? 24 : NumStreams;
  longint base = ((engine + 20_000) / 1024) * 1024;
  int     windows = 150;
  longint width                                        [6] = '{1, 2, 511, 512, 1022, 1023};

  // Closes on the last nanosecond of a slot and on the first of the next
  for (int s = 0; s < count; s++) begin
    longint w = width[s%6];
    longint start = base - w + ((s % 2 == 0) ? 1023 : 1024) + 1024 * (s / 12);
    configure(s, start, 1024, w);
    drop_flag[s] = (s % 3 == 0);
  end
  run_cycles(300);
  random_frames(0, count, 2, windows, 60);
  run_until(sched[0].close_of(windows + 2) + PendBound + 3000);
  finish_test();
  measure_latency(0, 64'h7FFF_FFFF_FFFF_FFFF);
endtask

// Frames around each window of streams first to first + count - 1, from window
// k_from to k_to, each window getting a frame with the given percentage
function automatic void random_frames(int first, int count, longint k_from, longint k_to, int pct);
  for (int s = first; s < first + count; s++) begin
    wd_sched sc = sched[s];
    if (sc == null) continue;
    for (longint k = k_from; k <= k_to; k++) begin
      int frames = ($urandom_range(99) < pct) ? $urandom_range(2, 1) : 0;
      for (int i = 0; i < frames; i++) begin
        longint offset = longint'($urandom_range(
            32'(ns(sc.period)) - 1
        )) - ns(
            sc.period - sc.width
        ) / 2;
        wd_frame f;
        if ($urandom_range(3) == 0) offset = ns(sc.width) - 1 - $urandom_range(3);
        f = make_frame(s, $urandom_range(NumPorts - 1), ns(sc.open_of(k)) + offset);
        f.outcome = ($urandom_range(9) < 7) ? OcGood : ($urandom_range(1) ? OcFail : OcNone);
        send(f);
      end
    end
  end
endfunction

// ====================================================================// Verdict lanes under re-arm load
// ====================================================================
task automatic test_rearm_load();
  int     count = NumStreams / 2;
  longint base = engine + 20_000;
  longint stop;

  for (int s = 0; s < count; s++) begin
    configure(s, base + $urandom_range(2000), 1024 + $urandom_range(200), 200 + $urandom_range(600
              ));
    drop_flag[s] = $urandom_range(1);
  end
  run_cycles(300);
  stop = engine + 60_000;
  // Every port at line rate with the shortest frames: eight records at once
  // every 27 cycles, while every stream re-arms each microsecond
  while (engine < stop) begin
    for (int p = 0; p < NumPorts; p++) begin
      int s = $urandom_range(count - 1);
      wd_frame f = make_frame(s, p, now - ns($urandom_range(10)));
      f.outcome = ($urandom_range(9) < 8) ? OcGood : OcFail;
      send(f, CloseDelay - 1);
    end
    run_cycles(27);
  end
  run_cycles(4000);
  finish_test();
endtask

// ====================================================================// Failed frames, the miss threshold, alarm and injected stops
// ====================================================================
task automatic test_alarm();
  longint base = engine + 20_000;
  longint period = 4000;
  logic [31:0] word;
  int stream_a = 1;
  int stream_b = 2;
  int stream_c = 3;
  int stream_d = 5;

  inj_ready_pct = 5;
  configure(stream_a, base, period, 1000, 1, 1, 3);
  configure(stream_b, base + 10, period, 1000, 1, 0, 3);
  configure(stream_c, base + 20, period, 1000, 1, 1, 0);
  run_cycles(300);
  // Windows 0 to 2: on-time frames that fail, before and after the close
  for (int k = 0; k <= 2; k++) begin
    for (int i = 0; i < 3; i++) begin
      int      s = (i == 0) ? stream_a : (i == 1) ? stream_b : stream_c;
      wd_frame f = make_frame(s, i, ns(sched[s].open_of(k)) + ns(500));
      f.outcome  = OcFail;
      f.oc_delay = (k == 1) ? 600 : 20;
      send(f);
    end
  end
  run_until(sched[stream_a].close_of(2) + PendBound + 1000);
  if (!alarm) fail("alarm not raised after three misses of a critical stream");
  reg_expect(AddrAlarm, {16'(stream_a), 15'h0, 1'b1});
  reg_expect(stream_reg(stream_a, OffStatus), 32'h0000_0301);
  reg_expect(stream_reg(stream_b, OffStatus), 32'h0000_0301);
  reg_expect(stream_reg(stream_c, OffStatus), 32'h0000_0301);
  // Window 3 of stream A on time resets its count; D, armed now, misses its
  // first two windows and reaches its threshold while the alarm is raised
  begin
    wd_frame f = make_frame(stream_a, 0, ns(sched[stream_a].open_of(3)) + ns(10));
    send(f);
  end
  configure(stream_d, engine + 1000, period, 1000, 1, 1, 2);
  for (int k = 0; k < 3; k++) begin
    wd_frame f = make_frame(stream_a, 0, ns(sched[stream_a].open_of(4 + k)) + ns(10));
    send(f);
  end
  run_until(sched[stream_d].close_of(1) + 1000);
  reg_expect(stream_reg(stream_d, OffStatus), 32'h0000_0201);
  reg_expect(stream_reg(stream_a, OffStatus), 32'h0000_0001);
  reg_expect(AddrAlarm, {16'(stream_a), 15'h0, 1'b1});
  reg_write(AddrAlarm, 32'h0);
  reg_expect(AddrAlarm, {16'(stream_a), 15'h0, 1'b1});
  reg_write(AddrAlarm, 32'h1);
  run_cycles(2);
  if (alarm) fail("alarm not cleared by a write of 1");
  reg_expect(AddrAlarm, 32'h0);
  // D's next miss takes its count past the threshold, which raises nothing
  run_until(sched[stream_d].close_of(2) + 1000);
  reg_expect(stream_reg(stream_d, OffStatus), 32'h0000_0301);
  reg_read(AddrAlarm, word);
  if (word[0]) fail($sformatf("alarm raised again without a new threshold: %08h", word));
  inj_ready_pct = 100;
  run_cycles(200);
  drain();
  if (inj_got.size() != 2) fail($sformatf("%0d injected stops, want 2", inj_got.size()));
  foreach (inj_got[i]) begin
    if (inj_got[i].reason != 4'd1) fail($sformatf("stop reason %0d", inj_got[i].reason));
  end
  if (inj_got.size() == 2 && !(inj_got[0].stream == StreamW'(stream_d) &&
                               inj_got[1].stream == StreamW'(stream_a) ||
                               inj_got[0].stream == StreamW'(stream_a) &&
                               inj_got[1].stream == StreamW'(stream_d))) begin
    fail($sformatf("injected stops for streams %0d and %0d", inj_got[0].stream, inj_got[1].stream));
  end
  if (irq_alarm_count != 2) fail($sformatf("%0d alarm interrupts, want 2", irq_alarm_count));
  check_windows();
  check_events();
  check_counters();
endtask

// ====================================================================// Replicas, late missing and the pending bound
// ====================================================================
// Two replicas a window: one good and one failed in either order and time,
// both failed, failures after the close, and outcomes that never come
task automatic test_replicas();
  longint base = engine + 20_000;
  int     cases = 8;

  configure(0, base, 5000, 2000);
  configure(1, base + 2500, 5000, 2000);
  run_cycles(300);
  for (int k = 1; k <= 4 * cases; k++) begin
    for (int s = 0; s < 2; s++) begin
      wd_sched sc = sched[s];
      wd_frame a = make_frame(s, 0, ns(sc.open_of(k)) + ns(1990));
      wd_frame b = make_frame(s, 1, ns(sc.open_of(k)) + ns(1995));
      unique case (k % cases)
        0: begin
          a.outcome = OcGood;
          b.outcome = OcFail;
        end
        1: begin
          a.outcome = OcFail;
          b.outcome = OcGood;
        end
        2: begin
          a.outcome = OcFail;
          b.outcome = OcFail;
        end
        3: begin
          a.outcome  = OcGood;
          a.oc_delay = 700;
          b.outcome  = OcFail;
          b.oc_delay = 10;
        end
        4: begin
          a.outcome  = OcFail;
          a.oc_delay = 700;
          b.outcome  = OcFail;
          b.oc_delay = 300;
        end
        5: begin
          a.outcome  = OcNone;
          b.outcome  = OcFail;
          b.oc_delay = 400;
        end
        6: begin
          a.outcome = OcNone;
          b.outcome = OcNone;
        end
        default: begin
          a.outcome  = OcFail;
          a.oc_delay = 10;
          b.outcome  = OcGood;
          b.oc_delay = 700;
        end
      endcase
      send(a, CloseDelay - 1);
      send(b, CloseDelay - 1);
    end
  end
  run_until(sched[1].close_of(4 * cases) + PendBound + 3000);
  finish_test();
  // A missing flag of a window with pending frames comes after its close
  check_late_flags();
endtask

// Windows left pending at the close report missing only once their frames
// have failed or the bound has passed
function automatic void check_late_flags();
  for (int s = 0; s < 2; s++) begin
    for (int i = 0; i < missing_at[s].size(); i++) begin
      longint  flag = missing_at[s][i];
      wd_sched sc = history[s][0];
      longint  k = floor_div(flag - sc.start - sc.width, sc.period);
      longint  lat = flag - sc.close_of(k);
      if (k % 8 == 6 && lat < PendBound) begin
        fail($sformatf(
             "stream %0d window %0d flagged %0d ns after its close, before the bound", s, k, lat));
      end
      if (k % 8 == 6 && lat > PendBound + 500) begin
        fail($sformatf("stream %0d window %0d flagged %0d ns after its close", s, k, lat));
      end
    end
  end
endfunction

// ====================================================================// Ports that hold a close, and port resets
// ====================================================================
task automatic test_count_ahead();
  longint base = engine + 20_000;
  longint close;
  int     seen0;
  int     seen1;
  configure(0, base, 10_000, 1000);
  configure(1, base + 300, 10_000, 1000);
  run_cycles(300);
  // A record counted before the close but judged 4 us later holds both closes
  close = sched[0].close_of(1);
  run_until(close - 200);
  seen0 = missing_at[0].size();
  seen1 = missing_at[1].size();
  phantom(NumPorts - 1, 1600);
  run_until(close + 3000);
  if (missing_at[0].size() != seen0 || missing_at[1].size() != seen1) begin
    fail("a close retired while a counted record was not judged");
  end
  run_until(close + 5000);
  if (missing_at[0].size() != seen0 + 1 || missing_at[1].size() != seen1 + 1) begin
    fail("closes not retired after the record was judged");
  end
  // The same record again, released by its port going down instead
  close = sched[0].close_of(3);
  run_until(close - 200);
  seen0 = missing_at[0].size();
  seen1 = missing_at[1].size();
  phantom(2, 4000);
  run_until(close + 1000);
  if (missing_at[0].size() != seen0) fail("a close retired while a counted record was not judged");
  port_reset(2, 20);
  run_cycles(100);
  if (missing_at[0].size() != seen0 + 1 || missing_at[1].size() != seen1 + 1) begin
    fail("closes not retired after the holding port went down");
  end
  run_until(sched[1].close_of(6) + 3000);
  finish_test();
endtask

// Ports reset short and long while closes wait on them, at many offsets from
// the closes, with satisfying frames on a port that stays up
task automatic test_port_reset();
  longint base = engine + 20_000;
  int     count = (NumStreams >= 16) ? 16 : NumStreams;
  int     rounds = 24;

  for (int s = 0; s < count; s++) configure(s, base + 61 * s, 4000, 1500);
  run_cycles(300);
  for (int k = 1; k <= rounds; k++) begin
    for (int s = 0; s < count; s++) begin
      if ((s + k) % 2 == 0) begin
        wd_frame f = make_frame(s, 0, ns(sched[s].close_of(k)) - ns(3));
        send(f);
      end
      // Records of the other ports right at the close
      for (int p = 1; p < NumPorts; p++) begin
        if ($urandom_range(3) == 0) begin
          wd_frame f = make_frame(s, p, ns(sched[s].close_of(k)) - ns($urandom_range(30)));
          f.is_stream = 1'b0;
          send(f);
        end
      end
    end
  end
  for (int k = 1; k <= rounds; k++) begin
    int port = 1 + (k % (NumPorts - 1));
    run_until(sched[0].close_of(k) - 100 + 20 * k);
    port_reset(port, (k % 3 == 0) ? 1000 : 12 + k);
    if (k % 5 == 0) begin
      phantom(port, 3000);
    end
  end
  run_until(sched[count-1].close_of(rounds + 2) + 8000);
  // Windows with a frame of port 0 are satisfied; the others are missing
  finish_test(4000);
  measure_latency(0, 64'h7FFF_FFFF_FFFF_FFFF);
  if (latency_max > 12_000) fail($sformatf("a close waited %0d ns", latency_max));
endtask

// ====================================================================// Time steps, epochs and unlocked stamps
// ====================================================================
// Frames of every stream every 40 cycles, stamped a little before now
task automatic steady_traffic(int count, longint duration_ns);
  longint stop = engine + duration_ns;
  while (engine < stop) begin
    for (int s = 0; s < count; s++) begin
      wd_frame f = make_frame(s, $urandom_range(NumPorts - 1), now - ns($urandom_range(30)));
      f.outcome = ($urandom_range(9) < 8) ? OcGood : OcFail;
      send(f);
    end
    run_cycles(40);
  end
endtask

task automatic test_steps();
  int     count = 4;
  longint base = engine + 10_000;

  for (int s = 0; s < count; s++) begin
    configure(s, base + 2500 * s, 10_000, 3000);
    drop_flag[s] = 1'b1;
  end
  run_cycles(300);
  steady_traffic(count, 20_000);

  $display("phase: forward step below the threshold");
  time_step(500, 1'b0);
  steady_traffic(count, 20_000);

  $display("phase: backward step of 1 us, below the threshold");
  time_step(-1000, 1'b0);
  steady_traffic(count, 20_000);

  $display("phase: forward step above the threshold, new epoch");
  time_step(1_000_000, 1'b1);
  steady_traffic(count, 30_000);

  $display("phase: backward step above the threshold, new epoch");
  time_step(-2_000_000, 1'b1);
  steady_traffic(count, 30_000);

  $display("phase: stamps of older epochs and unlocked stamps");
  for (int i = 0; i < 40; i++) begin
    wd_frame f = make_frame(i % count, $urandom_range(NumPorts - 1), now - ns($urandom_range(30)));
    unique case (i % 4)
      0: f.epoch = epochs.epoch - 4'd5;
      1: f.epoch = epochs.epoch - 4'd3;
      2: f.locked = 1'b0;
      default: f.epoch = epochs.epoch - 4'd1;
    endcase
    send(f);
    run_cycles(30);
  end
  // A correction that is no longer valid
  epochs.hist_valid[0] <= 1'b0;
  run_cycles(2);
  for (int i = 0; i < 10; i++) begin
    wd_frame f = make_frame(i % count, 0, now - ns(20));
    f.epoch = epochs.epoch - 4'd1;
    send(f);
    run_cycles(30);
  end
  run_cycles(400);
  epochs.hist_valid[0] <= 1'b1;
  steady_traffic(count, 10_000);
  finish_test(3000);
endtask

// ====================================================================// Steps across 2^32 ns
// ====================================================================
// The step bounds are formed in two 32-bit halves. A backward step is taken
// while the low half of engine time lies below the threshold above 2^32 ns,
// so the lower bound needs the borrow into the high half.
task automatic test_steps_carry();
  int     count = 4;
  longint base = engine + 10_000;

  for (int s = 0; s < count; s++) begin
    configure(s, base + 2500 * s, 10_000, 3000);
    drop_flag[s] = 1'b1;
  end
  run_cycles(300);
  steady_traffic(count, 20_000);

  $display("phase: forward step to 200 ns past 2^32 ns, new epoch");
  time_step((longint'(1) << 32) + 200 - engine, 1'b1);
  run_cycles(100);
  if (engine < (longint'(1) << 32) || engine - (longint'(1) << 32) >= longint'(rearm_thresh))
    fail($sformatf("engine time %0d ns is not inside the threshold above 2^32 ns", engine));

  $display("phase: backward step of 50 us below 2^32 ns, new epoch");
  time_step(-50_000, 1'b1);
  steady_traffic(count, 30_000);

  $display("phase: forward step past 2^33 ns and back by 40 us");
  time_step((longint'(1) << 33) + 500 - engine, 1'b1);
  run_cycles(60);
  time_step(-40_000, 1'b1);
  steady_traffic(count, 30_000);
  finish_test(3000);
endtask

// ====================================================================// Re-arming step just before a window opens
// ====================================================================
// One on-time frame early in each window of the streams, leaving out the
// window of one stream whose close is given
task automatic window_traffic(int list[2], longint until_ns, int skip_stream = -1,
                              longint skip_close = -1);
  while (engine < until_ns) begin
    foreach (list[i]) begin
      int     s = list[i];
      longint k = floor_div(engine - sched[s].start, sched[s].period);
      longint into = engine - sched[s].open_of(k);
      bit     skip = (s == skip_stream) && (sched[s].close_of(k) == skip_close);
      if (into >= 100 && into < 200 && !skip) begin
        send(make_frame(s, $urandom_range(NumPorts - 1), now - ns(10)));
      end
    end
    run_cycles(40);
  end
endtask

// A step of about 5 us that lands 129 ns before a window of the long-window
// stream opens. That stream is armed after the one below it, later than the
// open, yet its window did not lie open across the step and is judged as any
// other: on time for a frame 2017 ns after the step, missing without one.
task automatic step_before_open(int list[2], bit with_frame);
  int      late = list[1];
  longint  target;
  longint  open;
  longint  close;
  longint  k;
  longint  stepped;
  wd_frame f;

  k      = floor_div(engine + 20_000 - sched[late].start, sched[late].period) + 1;
  open   = sched[late].open_of(k);
  close  = sched[late].close_of(k);
  target = open - 129;
  window_traffic(list, target - 5000 - 600);
  run_until(target - 5000 - 5);
  time_step(target - (now >>> 16) - 5, 1'b1);
  stepped = engine;

  // Only the arming time is left uncertain, so the window after the step is
  // held to the rule
  uncertain_to[uncertain_to.size()-1] = engine + 300;
  $display("step to %0d ns, %0d ns before the open of window %0d of stream %0d", stepped,
           open - stepped, k, late);
  if (open - stepped < 100 || open - stepped > 160) fail("step did not land before the open");
  if (sched[late].first != k || sched[late].quiet >= 0) fail("model armed the wrong window");

  if (with_frame) begin
    window_traffic(list, stepped + 1900, late, close);
    run_until(stepped + 2017);
    f = make_frame(late, NumPorts - 1, now);
    send(f);
  end
  window_traffic(list, close + 20_000, late, close);
  drain_frames();
  if (with_frame && f.got != VerdictOnTime) begin
    fail($sformatf("frame %0d ns after the step: verdict %s, want on time", 2017, f.got.name()));
  end
endtask

task automatic test_step_open();
  longint base = engine + 10_000;
  int     list                   [2];

  list[0] = 147 % NumStreams;
  list[1] = 232 % NumStreams;
  configure(list[0], base, 3072, 1000);
  configure(list[1], base, 4096, 2048);
  run_cycles(300);

  $display("phase: on-time frame in the first window after the step");
  step_before_open(list, 1'b1);

  $display("phase: no frame in the first window after the step");
  step_before_open(list, 1'b0);
  finish_test(3000);
endtask

// ====================================================================// Event log
// ====================================================================
// Events that enter the log, in the order they left the event port
function automatic void loggable(int from, bit on_time, ref sl_wd_event_t list[$]);
  list.delete();
  for (int i = from; i < events_got.size(); i++) begin
    if (on_time || events_got[i].verdict != VerdictOnTime) list.push_back(events_got[i]);
  end
endfunction

task automatic check_entry(int index, sl_wd_event_t ev);
  reg_expect(log_reg(index, 0), {
             1'b1, 6'h0, ev.locked, 1'b0, 3'(ev.port), 1'b0, ev.verdict, 16'(ev.stream)});
  reg_expect(log_reg(index, 1), ev.stamp.ns[31:0]);
  reg_expect(log_reg(index, 2), ev.stamp.ns[63:32]);
  reg_expect(log_reg(index, 3), {16'h0, ev.stamp.frac});
endtask

task automatic test_evlog();
  sl_wd_event_t        list  [$];
  logic         [31:0] word;
  int                  first;
  int                  lost;

  configure(0, engine + 5000, 2000, 500);
  configure(1, engine + 5300, 2000, 500);
  run_cycles(300);
  $display("phase: fill the log past full");
  // Early, late and on-time frames in every window; stream 1 misses
  for (int k = 0; k < 260; k++) begin
    wd_frame e = make_frame(0, 1, ns(sched[0].open_of(k)) - ns(100));
    wd_frame o = make_frame(0, 2, ns(sched[0].open_of(k)) + ns(100));
    wd_frame l = make_frame(0, 3, ns(sched[0].close_of(k)) + ns(100));
    send(e);
    send(o);
    send(l);
  end
  run_until(sched[0].close_of(260) + 1000);
  stop_streams();
  drain();
  loggable(0, 1'b0, list);
  lost = list.size() - LogEntries;
  $display("%0d events for the log, %0d lost", list.size(), lost);
  if (lost <= 0) fail("the log did not fill");
  reg_expect(AddrWptr, 32'h0001_0000);
  reg_expect(AddrOverflow, 32'(lost));
  if (irq_ovf_count != lost)
    fail($sformatf("%0d overflow interrupts, want %0d", irq_ovf_count, lost));
  for (int i = 0; i < LogEntries; i++) check_entry(i, list[i]);

  $display("phase: give back 100 entries, then log on-time verdicts as well");
  reg_write(AddrRptr, 32'd100);
  reg_expect(AddrWptr, 32'h0000_0000);
  reg_write(AddrCtrl, 32'h1);
  first = events_got.size();
  configure(0, engine + 5000, 2000, 500);
  run_cycles(300);
  for (int k = 0; k < 60; k++) begin
    wd_frame o = make_frame(0, 2, ns(sched[0].open_of(k)) + ns(100));
    wd_frame e = make_frame(0, 1, ns(sched[0].open_of(k)) - ns(100));
    send(o);
    send(e);
  end
  run_until(sched[0].close_of(60) + 1000);
  stop_streams();
  drain();
  loggable(first, 1'b1, list);
  reg_read(AddrWptr, word);
  if (list.size() >= 100) begin
    if (word != 32'h0001_0064) fail($sformatf("WPTR 0x%08h after 100 more entries", word));
    for (int i = 0; i < 100; i++) check_entry(i, list[i]);
  end else begin
    fail($sformatf("only %0d events after the pointer moved", list.size()));
  end
  reg_expect(AddrOverflow, 32'(lost + list.size() - 100));

  $display("phase: read everything");
  // The pointer written unchanged gives back nothing, so a full log is given
  // back in two writes
  reg_write(AddrRptr, 32'd100);
  reg_expect(AddrWptr, 32'h0001_0064);
  reg_write(AddrRptr, 32'd99);
  reg_expect(AddrWptr, 32'h0000_0064);
  reg_write(AddrRptr, 32'd100);
  reg_expect(AddrRptr, 32'd100);
  reg_expect(AddrWptr, 32'h0000_0064);
  check_windows();
  check_events();
  check_counters();
endtask

// ====================================================================// Counters read while they count
// ====================================================================
task automatic test_counter_race();
  logic   [31:0] value;
  logic   [31:0] last;
  int            tally_before;
  longint        start;

  configure(0, engine + 3000, 1024, 1000);
  run_cycles(300);
  last = 0;
  for (int i = 0; i < 400; i++) begin
    // A frame on time in most cycles of the window, and a read
    wd_frame f = make_frame(0, i % NumPorts, now - ns($urandom_range(4)));
    send(f, 20);
    tally_before = verdicts[0][VerdictOnTime];
    start = cyc;
    reg_read(count_reg(0, CntOnTime), value);
    if (value < last) fail($sformatf("on-time counter went back from %0d to %0d", last, value));
    if (int'(value) > verdicts[0][VerdictOnTime]) begin
      fail($sformatf("on-time counter %0d ahead of %0d verdicts", value, verdicts[0][VerdictOnTime]
           ));
    end
    if (int'(value) + 4 < tally_before) begin
      fail($sformatf("on-time counter %0d behind %0d verdicts", value, tally_before));
    end
    last = value;
  end
  $display("register reads in the cycle of a step of the same counter: %0d", same_cycle_hits);
  if (same_cycle_hits == 0) fail("no read met a step of its counter");
  finish_test();
endtask

// ====================================================================// Random traffic with register reads
// ====================================================================
task automatic test_random();
  int            count = (NumStreams >= 32) ? 32 : NumStreams;
  longint        stop;
  logic   [31:0] word;

  for (int s = 0; s < count; s++) begin
    longint period = 1024 + $urandom_range(20_000);
    configure(s, engine + 2000 + $urandom_range(20_000), period, 1 + $urandom_range(period - 2), 1,
              $urandom_range(1), $urandom_range(4));
    drop_flag[s] = $urandom_range(1);
  end
  run_cycles(300);
  stop = engine + 150_000;
  while (engine < stop) begin
    int s = $urandom_range(count - 1);
    wd_frame f;
    if (stream_on[s]) begin
      f = make_frame(s, $urandom_range(NumPorts - 1), now - ns($urandom_range(30)));
      f.is_stream = ($urandom_range(9) != 0);
      f.void_rec = ($urandom_range(19) == 0);
      f.outcome = ($urandom_range(9) < 7) ? OcGood : ($urandom_range(1) ? OcFail : OcNone);
      send(f);
    end
    // Register reads and, now and then, a new schedule for a stream
    unique case ($urandom_range(
        9
    ))
      0: reg_read(stream_reg(s, OffStatus), word);
      1: reg_read(count_reg(s, $urandom_range(5)), word);
      2: reg_read(AddrWptr, word);
      3: begin
        if ($urandom_range(19) == 0) begin
          longint period = 1024 + $urandom_range(20_000);
          drain_frames(s);
          configure(s, engine + 2000, period, 1 + $urandom_range(period - 2));
        end
      end
      default: run_cycles($urandom_range(20));
    endcase
  end
  run_cycles(1000);
  finish_test(3000);
endtask
// ====================================================================// A verdict in the cycle of its window's retirement
// ====================================================================
// On-time frames judged from eight cycles before to three after the cycle in
// which their window's close passes. Their records are never counted, so the
// close does not wait for them; no port gets more than 127 such records, as
// its count of judged records would then seem behind its delimiter count. A frame whose update comes in or before the
// retirement satisfies its window; one that comes later does not.
task automatic test_same_cycle();
  int     count = (NumStreams >= 16) ? 16 : NumStreams;
  int     windows = 12;
  longint base = engine + 20_000;
  int     hits                                         [3];

  for (int s = 0; s < count; s++) configure(s, base + 300 * s, 8000, 4000);
  run_cycles(300);
  for (int k = 0; k < windows; k++) begin
    for (int s = 0; s < count; s++) begin
      longint  c = sched[s].close_of(k);
      int      offset = (k * count + s) % 12 - 8;
      wd_frame f = make_frame(s, 1 + k % (NumPorts - 1), ns(c) - 1);
      f.oc_delay = 200;
      judge_only(f, cycle_of(c + CloseDelay) + offset);
    end
  end
  run_until(sched[count-1].close_of(windows) + 5000);
  drain_frames();
  stop_streams();
  drain();
  for (int s = 0; s < count; s++) begin
    longint closes[longint];
    foreach (events_got[i]) begin
      if (events_got[i].stream == StreamW'(s) && events_got[i].verdict == VerdictMissing) begin
        closes[longint'(events_got[i].stamp.ns)] = 1;
      end
    end
    if (retire_cycle[s].size() < windows || upd_cycle[s].size() < windows) begin
      fail(
          $sformatf(
          "stream %0d: %0d retirements, %0d updates", s, retire_cycle[s].size(), upd_cycle[s].size()
          ));
      continue;
    end
    for (int k = 0; k < windows; k++) begin
      longint r = retire_cycle[s][k];
      longint u = upd_cycle[s][k];
      bit     want_missing = (u > r);
      bit     got_missing = closes.exists(sched_close(s, k));
      hits[(u<r)?0 : (u==r)?1 : 2]++;
      if (want_missing != got_missing) begin
        fail($sformatf(
             "stream %0d window %0d: update in cycle %0d, retirement in %0d, missing %0d",
             s,
             k,
             u,
             r,
             got_missing
             ));
      end
    end
  end
  $display("updates before, in and after the retirement cycle: %0d, %0d, %0d", hits[0], hits[1],
           hits[2]);
  if (hits[1] == 0) fail("no update came in the cycle of its retirement");
  check_events();
endtask

function automatic longint sched_close(int stream, longint k);
  return history[stream][0].close_of(k);
endfunction

// ====================================================================// Windows closed with pending frames
// ====================================================================
// On-time frames early in windows k_from to k_to, each good a little after
// its verdict
function automatic void quick_frames(int stream, longint k_from, longint k_to);
  for (longint k = k_from; k <= k_to; k++) begin
    wd_frame f = make_frame(stream, 3 % NumPorts, ns(sched[stream].open_of(k)) + ns(100));
    f.oc_delay = 40;
    send(f);
  end
endfunction

// An on-time frame stamped a little before the close of window k, whose
// outcome comes a given time after its stamp, or never
function automatic wd_frame close_frame(int stream, longint k, longint before_ns, int port,
                                        oc_kind_e outcome, longint oc_after_ns);
  longint  stamp = sched[stream].close_of(k) - before_ns;
  wd_frame f = make_frame(stream, port, ns(stamp));
  f.outcome = outcome;
  if (oc_after_ns >= 0) f.oc_cycle = cycle_of(stamp + oc_after_ns);
  send(f);
  return f;
endfunction

function automatic int missing_count(int stream, longint close);
  int count = 0;
  foreach (events_got[i]) begin
    if (events_got[i].verdict == VerdictMissing && events_got[i].stream == StreamW'(stream) &&
        longint'(events_got[i].stamp.ns) == close) begin
      count++;
    end
  end
  return count;
endfunction

function automatic int flags_within(int stream, longint from_ns, longint to_ns);
  int count = 0;
  foreach (missing_at[stream][i]) begin
    if (missing_at[stream][i] >= from_ns && missing_at[stream][i] <= to_ns) count++;
  end
  return count;
endfunction

// One late missing event for the window with the given close, flagged once
// between two times
function automatic void expect_late(string name, int stream, longint close, longint from_ns,
                                    longint to_ns);
  int events = missing_count(stream, close);
  int flags = flags_within(stream, from_ns, to_ns);
  if (events != 1) begin
    fail($sformatf("%s: %0d missing events for close %0d of stream %0d, want 1", name, events,
                   close, stream));
  end
  if (flags != 1 || missing_at[stream].size() != 1) begin
    fail($sformatf("%s: stream %0d flagged %0d times, %0d of them from %0d to %0d ns, want one",
                   name, stream, missing_at[stream].size(), flags, from_ns, to_ns));
    show_missing(stream);
  end
endfunction

function automatic void expect_no_missing(string name, int stream);
  if (missing_at[stream].size() != 0 || missing_events[stream] != 0) begin
    fail($sformatf("%s: stream %0d has %0d missing flags and %0d missing events, want none",
                   name, stream, missing_at[stream].size(), missing_events[stream]));
    show_missing(stream);
  end
endfunction

function automatic void show_missing(int stream);
  foreach (missing_at[stream][i]) $display("  flag of stream %0d at %0d ns", stream,
                                           missing_at[stream][i]);
  foreach (events_got[i]) begin
    if (events_got[i].verdict == VerdictMissing && events_got[i].stream == StreamW'(stream)) begin
      $display("  missing event of stream %0d for close %0d", stream, events_got[i].stamp.ns);
    end
  end
endfunction

task automatic stop_stream(int stream);
  sched[stream].valid_to = engine;
  reg_write(stream_reg(stream, OffCtrlS), 32'h0);
  stream_on[stream] = 1'b0;
  sched[stream]     = null;
endtask

task automatic expect_misses(int stream, int want);
  logic [31:0] word;
  reg_read(stream_reg(stream, OffStatus), word);
  if (int'(word[15:8]) != want) begin
    fail($sformatf("stream %0d: %0d consecutive misses, want %0d", stream, word[15:8], want));
  end
endtask

task automatic test_pending();
  longint      period = 1074;
  longint      width = 400;
  longint      base;
  longint      close;
  longint      target;
  longint      stepped;
  logic [31:0] word;
  int          worst;
  bit          alarm_seen;
  wd_frame     failing;
  wd_frame     lost;
  longint      low_before;

  $display("phase: ten windows whose on-time frames turn good after the next close");
  // Critical stream with a threshold of 9. The frames alternate between two
  // ports and are judged good 1.3 to 1.7 us after their delimiters.
  base = engine + 5000;
  configure(0, base, period, width, 1, 1, 9);
  run_cycles(150);
  quick_frames(0, 0, 3);
  for (int i = 0; i < 10; i++) begin
    void'(close_frame(0, 4 + i, 10 + $urandom_range(50), i % 2, OcGood, 1300 + $urandom_range(400)
          ));
  end
  quick_frames(0, 14, 15);
  // Window 16 is not open yet when the stream is stopped
  worst      = 0;
  alarm_seen = 1'b0;
  while (engine < sched[0].close_of(13) + PendBound + 200) begin
    reg_read(stream_reg(0, OffStatus), word);
    if (int'(word[15:8]) > worst) worst = int'(word[15:8]);
    if (alarm) alarm_seen = 1'b1;
  end
  expect_no_missing("chain", 0);
  reg_expect(count_reg(0, CntMissing), 32'h0);
  reg_expect(count_reg(0, CntOnTime), 32'd16);
  if (worst != 0) fail($sformatf("chain: consecutive misses reached %0d, want 0", worst));
  if (alarm_seen || irq_alarm_count != 0) fail("chain: alarm raised");
  reg_expect(AddrAlarm, 32'h0);
  stop_stream(0);

  $display("phase: a window resolved after two later closes, across a commit");
  base = engine + 5000;
  configure(1, base, 2000, 500);
  run_cycles(150);
  quick_frames(1, 0, 1);
  void'(close_frame(1, 2, 20, 2 % NumPorts, OcGood, 1920));
  close = sched[1].close_of(2);
  run_until(close + 100);
  // The new schedule closes 700 and 1724 ns after that close, ahead of the
  // outcome 1900 ns after it
  configure(1, close + 500, 1024, 200);
  run_cycles(20);
  void'(close_frame(1, 0, 20, 3 % NumPorts, OcGood, 1500));
  quick_frames(1, 1, 4);
  run_until(sched[1].close_of(4) + 200);
  if (sched[1].close_of(1) >= close + 1900) fail("two closes: the schedule closes too late");
  expect_no_missing("two closes", 1);
  reg_expect(count_reg(1, CntMissing), 32'h0);
  expect_misses(1, 0);
  stop_stream(1);

  $display("phase: a window whose frame fails after the next close");
  base = engine + 5000;
  configure(2, base, period, width);
  run_cycles(150);
  quick_frames(2, 0, 2);
  failing = close_frame(2, 3, 30, 0, OcFail, 1500);
  void'(close_frame(2, 4, 30, 1, OcGood, 1500));
  quick_frames(2, 5, 7);
  close = sched[2].close_of(3);
  run_until(close + 1600);
  expect_misses(2, 1);
  run_until(sched[2].close_of(7) + 200);
  expect_late("fail", 2, close, failing.oc_ns, failing.oc_ns + 80);
  reg_expect(count_reg(2, CntMissing), 32'h1);
  expect_misses(2, 0);
  stop_stream(2);

  $display("phase: a window whose frame fails after a commit");
  base = engine + 5000;
  configure(3, base, period, width);
  run_cycles(150);
  quick_frames(3, 0, 1);
  failing = close_frame(3, 2, 30, 1, OcFail, 1500);
  close   = sched[3].close_of(2);
  run_until(close + 200);
  configure(3, engine + 50_000, period, width);
  run_until(close + PendBound + 500);
  expect_late("commit", 3, close, failing.oc_ns, failing.oc_ns + 80);
  reg_expect(count_reg(3, CntMissing), 32'h1);
  // The window closed before the commit counts its miss in its place, and
  // the commit's clear behind it leaves the count at 0
  expect_misses(3, 0);
  stop_stream(3);

  $display("phase: a window still pending at the bound");
  base = engine + 5000;
  configure(4, base, period, width);
  run_cycles(150);
  quick_frames(4, 0, 2);
  lost = close_frame(4, 3, 30, 0, OcNone, -1);
  void'(close_frame(4, 4, 30, 1, OcGood, 1500));
  quick_frames(4, 5, 7);
  close = sched[4].close_of(3);
  run_until(sched[4].close_of(7) + 200);
  expect_late("bound", 4, close, close + PendBound, close + PendBound + 80);
  reg_expect(count_reg(4, CntMissing), 32'h1);
  stop_stream(4);

  $display("phase: two windows of one stream fail a cycle apart");
  base = engine + 5000;
  configure(8, base, period, width);
  run_cycles(150);
  quick_frames(8, 0, 2);
  failing = close_frame(8, 3, 30, 0, OcFail, -1);
  lost    = close_frame(8, 4, 30, 1, OcFail, -1);
  failing.oc_cycle = cycle_of(sched[8].close_of(4) + 300);
  lost.oc_cycle    = failing.oc_cycle + 1;
  quick_frames(8, 5, 6);
  run_until(sched[8].close_of(4) + 400);
  expect_misses(8, 2);
  run_until(sched[8].close_of(6) + 200);
  if (missing_count(8, sched[8].close_of(3)) != 1 || missing_count(8, sched[8].close_of(4)) != 1 ||
      flags_within(8, failing.oc_ns, failing.oc_ns + 80) != 2 || missing_at[8].size() != 2) begin
    fail("two failures: want one event and one flag for each window");
    show_missing(8);
  end
  reg_expect(count_reg(8, CntMissing), 32'h2);
  expect_misses(8, 0);
  stop_stream(8);

  $display("phase: more closed windows with pending frames than the store keeps free");
  // Forty windows close at one instant, each with a frame that turns good
  // 1.5 us later, so the last re-arms wait for records. Each port carries a
  // frame every 70 ns.
  base = engine + 5000;
  for (int s = 16; s < 56; s++) configure(s, base, 10_000, 2000);
  run_cycles(150);
  low_before = kept_low_cycles;
  for (int s = 16; s < 56; s++) begin
    void'(close_frame(s, 1, 30 + 70 * ((s - 16) / NumPorts), s % NumPorts, OcGood, 1500));
  end
  run_until(sched[16].close_of(1) + 3000);
  for (int s = 16; s < 56; s++) begin
    if (missing_count(s, sched[s].close_of(1)) != 0) begin
      fail($sformatf("store full: window of stream %0d reported missing", s));
    end
  end
  $display("cycles in which a re-arm waited for records: %0d", kept_low_cycles - low_before);
  if (kept_low_cycles == low_before) fail("store full: no re-arm waited for records");
  // The next windows hold no frame and are missing, on time
  run_until(sched[16].close_of(2) + 500);
  for (int s = 16; s < 56; s++) begin
    if (missing_count(s, sched[s].close_of(2)) != 1 ||
        flags_within(s, sched[s].close_of(2), sched[s].close_of(2) + 80) != 1) begin
      fail($sformatf("store full: window 2 of stream %0d not flagged once on time", s));
    end
    stop_stream(s);
  end

  $display("phase: a re-arming step while windows are pending");
  // Stream 5 turns good, stream 6 fails and stream 7 never resolves. The
  // step lands 50 ns after a close of stream 5, so that no window of the
  // three is open across it, and the windows after it are satisfied.
  base = engine + 5000;
  for (int s = 5; s < 8; s++) configure(s, base + 20 * (s - 5), period, width);
  run_cycles(150);
  for (int s = 5; s < 8; s++) quick_frames(s, 0, 2);
  void'(close_frame(5, 3, 30, 0, OcGood, 1500));
  failing = close_frame(6, 3, 30, 1, OcFail, 1500);
  lost    = close_frame(7, 3, 30, 2 % NumPorts, OcNone, -1);
  run_until(sched[5].close_of(3) + 200);
  target = engine + 1_000_000;
  target = sched[5].close_of(floor_div(target - base - width, period) + 1) + 50;
  time_step(target - (now >>> 16), 1'b1);
  stepped = engine;
  $display("step to %0d ns", stepped);
  for (int s = 5; s < 8; s++) begin
    wd_sched sc = sched[s];
    if (sc.quiet >= 0 || sc.close_of(sc.first) < stepped + 900) fail("step landed in a window");
    for (longint k = sc.first; k < sc.first + 6; k++) begin
      wd_frame f = make_frame(s, 3 % NumPorts, ns(sc.close_of(k)) - ns(30));
      f.oc_delay = 40;
      send(f);
    end
  end
  run_until(stepped + 6000);
  expect_no_missing("step good", 5);
  expect_late("step fail", 6, history[6][0].close_of(3), failing.oc_ns, failing.oc_ns + 80);
  // The bound of a window closed before the step restarts at the step
  expect_late("step bound", 7, history[7][0].close_of(3), stepped + PendBound - 3,
              stepped + PendBound + 80);
  finish_test(3000);
endtask

// ====================================================================// Consecutive misses in window order
// ====================================================================
// Good frames just after the opens of windows k_from to k_to, each known
// good well before the close
function automatic void open_frames(int stream, longint k_from, longint k_to);
  for (longint k = k_from; k <= k_to; k++) begin
    wd_frame f = make_frame(stream, 4 % NumPorts, ns(sched[stream].open_of(k)) + ns(10));
    f.oc_delay = 20;
    send(f);
  end
endfunction

// Window 2 of each stream holds one frame whose outcome comes between the
// closes of windows 3 and 4. Critical streams with a threshold of 2.
task automatic test_miss_order();
  longint  period = 1024;
  longint  width = 200;
  longint  base;
  longint  stop_at;
  bit      alarm_seen;
  int      alarms_before;

  // The outcome comes 1290 ns after the close of window 2
  $display("phase: miss, good, miss with the first miss known last");
  base = engine + 5000;
  configure(9, base, period, width, 1, 1, 2);
  run_cycles(150);
  open_frames(9, 0, 1);
  void'(close_frame(9, 2, 10, 0, OcFail, 1300));
  open_frames(9, 3, 3);
  alarms_before = irq_alarm_count;
  alarm_seen    = 1'b0;
  stop_at         = sched[9].close_of(4) + 200;
  while (engine < stop_at) begin
    run_cycles(1);
    if (alarm) alarm_seen = 1'b1;
  end
  expect_misses(9, 1);
  if (alarm_seen || irq_alarm_count != alarms_before) fail("miss, good, miss: alarm raised");
  reg_expect(AddrAlarm, 32'h0);
  stop_stream(9);

  $display("phase: good, miss, miss with the good known last");
  base = engine + 5000;
  configure(10, base, period, width, 1, 1, 2);
  run_cycles(150);
  open_frames(10, 0, 1);
  void'(close_frame(10, 2, 10, 1, OcGood, 1300));
  run_until(sched[10].close_of(3) + 200);
  expect_misses(10, 0);
  run_until(sched[10].close_of(2) + 1500);
  expect_misses(10, 1);
  run_until(sched[10].close_of(4) + 200);
  expect_misses(10, 2);
  if (!alarm) fail("good, miss, miss: alarm not raised");
  reg_expect(AddrAlarm, {16'd10, 15'h0, 1'b1});
  stop_stream(10);
  reg_write(AddrAlarm, 32'h1);
  finish_test(3000);
endtask

// A window whose frame never resolves, with its stream committed sixteen
// times while it waits. It ends as failed at the sixteenth commit.
task automatic test_pending_moves();
  longint base;
  longint close;
  longint before_last;
  longint after_last;

  base = engine + 5000;
  configure(11, base, 1074, 400);
  run_cycles(150);
  open_frames(11, 0, 1);
  void'(close_frame(11, 2, 30, 0, OcNone, -1));
  close = sched[11].close_of(2);
  run_until(close + 100);
  stop_stream(11);
  for (int i = 1; i < 15; i++) reg_write(stream_reg(11, OffCtrlS), 32'h0);
  if (missing_at[11].size() != 0) fail("moves: window ended before the sixteenth commit");
  before_last = engine;
  reg_write(stream_reg(11, OffCtrlS), 32'h0);
  after_last = engine;
  if (after_last + 200 >= close + PendBound) fail("moves: the commits reach the bound");
  run_until(close + PendBound + 500);
  expect_late("moves", 11, close, before_last, after_last + 80);
  finish_test(2000);
endtask

// ====================================================================// Two closed windows of a stream waiting together
// ====================================================================
// A good frame of window k on a port, stamped 100 ns after the open and
// known good 100 ns later
function automatic void early_frame(int stream, longint k, int port);
  wd_frame f = make_frame(stream, port, ns(sched[stream].open_of(k)) + ns(100));
  f.oc_delay = 40;
  send(f);
endfunction

// Windows 0 to 12 of a critical stream with a threshold of 2, on ports A (0)
// and B (1). A 2,000-byte frame's outcome comes 1.7 us after its delimiter
// and a 64-byte frame's 200 ns after it, so windows 1 and 2, and windows 7
// and 8, wait for outcomes together and the later window of each pair is
// decided first.
task automatic test_miss_order_two();
  int          stream = 12;
  longint      period = 1040;
  longint      width = 400;
  longint      base;
  longint      close;
  longint      alarm_at;
  int          worst;
  int          alarms_before;
  bit          alarm_seen;
  logic [31:0] word;

  base = engine + 5000;
  configure(stream, base, period, width, 1, 1, 2);
  run_cycles(150);

  $display("phase: good, miss, good, miss, good with the first miss known last");
  early_frame(stream, 0, 0);
  void'(close_frame(stream, 1, 30, 0, OcFail, 1700));
  void'(close_frame(stream, 2, 30, 1, OcGood, 200));
  for (int k = 4; k <= 6; k++) early_frame(stream, k, 0);
  worst      = 0;
  alarm_seen = 1'b0;
  while (engine < sched[stream].close_of(6) + 200) begin
    reg_read(stream_reg(stream, OffStatus), word);
    if (int'(word[15:8]) > worst) worst = int'(word[15:8]);
    if (alarm) alarm_seen = 1'b1;
  end
  if (worst >= 2) fail($sformatf("first pair: consecutive misses reached %0d, want below 2", worst));
  if (alarm_seen || irq_alarm_count != 0) fail("first pair: alarm raised");
  reg_expect(AddrAlarm, 32'h0);
  reg_write(AddrAlarm, 32'h1);

  $display("phase: good, miss, miss with the good known last");
  void'(close_frame(stream, 7, 30, 0, OcGood, 1700));
  void'(close_frame(stream, 8, 30, 1, OcFail, 200));
  for (int k = 10; k <= 12; k++) early_frame(stream, k, 0);
  alarms_before = irq_alarm_count;
  alarm_at      = -1;
  close         = sched[stream].close_of(9);
  while (engine < close + 300) begin
    run_cycles(1);
    if (alarm && alarm_at < 0) alarm_at = engine;
  end
  if (alarm_at < 0) begin
    fail("second pair: alarm not raised at the close of window 9");
  end else begin
    $display("alarm %0d ns after the close of window 9", alarm_at - close);
  end
  if (alarm_at >= 0 && (alarm_at < close || alarm_at > close + 100)) begin
    fail($sformatf("second pair: alarm raised at %0d ns, window 9 closes at %0d ns", alarm_at,
                   close));
  end
  expect_misses(stream, 2);
  reg_expect(AddrAlarm, {16'(stream), 15'h0, 1'b1});
  if (irq_alarm_count != alarms_before + 1) begin
    fail($sformatf("second pair: %0d alarm interrupts, want 1", irq_alarm_count - alarms_before));
  end
  run_until(sched[stream].close_of(12) + 200);
  expect_misses(stream, 0);
  stop_stream(stream);
  reg_write(AddrAlarm, 32'h1);
  finish_test(3000);
endtask

// ====================================================================// Window order across a re-arming step
// ====================================================================
// A re-arming step of about 1 ms that lands a given time after a close of
// the stream, in the gap before its next window, so no window lies open
// across it. Returns the engine time after the step.
task automatic step_after_close(int stream, longint after_ns, output longint stepped);
  longint target = engine + 1_000_000;
  target = sched[stream].close_of(
      floor_div(target - sched[stream].start - sched[stream].width, sched[stream].period) + 1) +
      after_ns;
  time_step(target - (now >>> 16), 1'b1);
  stepped = engine;
  $display("step to %0d ns, %0d ns after a close of stream %0d", stepped, after_ns, stream);
endtask

// Reads the consecutive misses of a stream until a time and returns the
// largest value seen
task automatic worst_misses(int stream, longint until_ns, output int worst);
  logic [31:0] word;
  worst = 0;
  while (engine < until_ns) begin
    reg_read(stream_reg(stream, OffStatus), word);
    if (int'(word[15:8]) > worst) worst = int'(word[15:8]);
  end
endtask

// Injected stops of a stream, from a place in the list of those taken
function automatic int stops_of(int stream, int from = 0);
  int count = 0;
  for (int i = from; i < inj_got.size(); i++) if (inj_got[i].stream == StreamW'(stream)) count++;
  return count;
endfunction

// Case C: window 3 closes with a good frame pending across the step, and the
// first window after the step is missing. Stream 14 learns the good 1290 ns
// after the close, behind that miss, and stream 15 410 ns after the step,
// ahead of it. Case D: many streams close together, the step comes while
// their re-arms are queued or in the service pipeline, and some of the
// windows wait for outcomes across it.
task automatic test_miss_order_step();
  longint period = 1024;
  longint width = 200;
  longint base;
  longint stepped;
  longint close;
  int     worst;
  int     alarms_before;
  int     pending;
  int     queued;
  int     stops_before;
  int     list                    [2];
  longint delays                  [2] = '{60, 90};

  $display("phase: good window pending across a step, then a miss");
  list[0] = 14;
  list[1] = 15;
  base = engine + 5000;
  foreach (list[i]) configure(list[i], base, period, width, 1, 1, 2);
  run_cycles(300);
  foreach (list[i]) open_frames(list[i], 0, 1);
  void'(close_frame(14, 3, 10, 0, OcGood, 1300));
  void'(close_frame(15, 3, 10, 1, OcGood, 620));
  close = sched[14].close_of(3);
  run_until(sched[14].close_of(2) + 200);
  foreach (list[i]) expect_misses(list[i], 1);
  alarms_before = irq_alarm_count;
  run_until(close + 200);
  step_after_close(14, 50, stepped);
  foreach (list[i]) begin
    wd_sched sc = sched[list[i]];
    if (sc.quiet >= 0 || sc.close_of(sc.first) < stepped + 900) fail("step landed in a window");
    open_frames(list[i], sc.first + 1, sc.first + 4);
  end
  run_until(stepped + 600);
  expect_misses(14, 1);
  expect_misses(15, 0);
  worst_misses(14, stepped + 1400, worst);
  if (worst != 1) fail($sformatf("step: stream 14 reached %0d consecutive misses, want 1", worst));
  foreach (list[i]) expect_misses(list[i], 1);
  run_until(sched[14].close_of(sched[14].first + 2) + 200);
  foreach (list[i]) expect_misses(list[i], 0);
  if (irq_alarm_count != alarms_before || alarm) fail("step: alarm raised");
  foreach (list[i]) begin
    if (stops_of(list[i]) != 0) fail($sformatf("step: stop injected for stream %0d", list[i]));
    stop_stream(list[i]);
  end
  reg_write(AddrAlarm, 32'h1);

  // Thirty-two critical streams with a threshold of 2 close windows 1 and 2
  // together. Window 1 misses. Window 2 is good on the streams 4n and 4n+2
  // and missing on 4n+1 and 4n+3, and waits for its outcome on 4n+2 and 4n+3
  // below 16. The step comes 60 ns after the close of window 2, and then
  // 90 ns after it.
  foreach (delays[d]) begin
    $display("phase: re-arms queued at a step %0d ns after the close keep their ends", delays[d]);
    base = engine + 30_000;
    for (int s = 0; s < 32; s++) configure(s, base, 40_000, 2000, 1, 1, 2);
    run_cycles(200);
    pending = 0;
    for (int s = 0; s < 32; s++) begin
      open_frames(s, 0, 0);
      if (s % 4 == 0 || (s % 4 == 2 && s >= 16)) open_frames(s, 2, 2);
      if (s % 4 >= 2 && s < 16) begin
        void'(close_frame(s, 2, 30 + 70 * (pending / NumPorts), pending % NumPorts,
                          (s % 4 == 2) ? OcGood : OcFail, 800));
        pending++;
      end
    end
    alarms_before = irq_alarm_count;
    stops_before  = inj_got.size();
    close         = sched[0].close_of(2);
    run_until(close + delays[d]);
    queued = $countones(u_dut.u_streams.svc_rearm_q);
    $display("re-arms not yet served at the step: %0d of 32", queued);
    if (queued == 0 && d == 0) fail("queued: the step found no re-arm waiting");
    step_after_close(0, 1000, stepped);
    run_until(stepped + 20_000);
    for (int s = 0; s < 32; s++) begin
      bit miss2 = (s % 4 == 1) || (s % 4 == 3);
      int stops = stops_of(s, stops_before);
      int events = missing_count(s, close);
      expect_misses(s, miss2 ? 2 : 0);
      if (stops != (miss2 ? 1 : 0)) begin
        fail($sformatf("queued: %0d stops injected for stream %0d, want %0d", stops, s,
                       miss2 ? 1 : 0));
      end
      if (events != (miss2 ? 1 : 0)) begin
        fail($sformatf("queued: %0d missing events of window 2 of stream %0d", events, s));
      end
    end
    if (irq_alarm_count - alarms_before != 16) begin
      fail($sformatf("queued: %0d alarm interrupts, want 16", irq_alarm_count - alarms_before));
    end
    for (int s = 0; s < 32; s++) stop_stream(s);
    reg_write(AddrAlarm, 32'h1);
    run_cycles(400);
  end
  finish_test(3000);
endtask

// ====================================================================// Alarm of a run that waits for a window ahead of it
// ====================================================================
// Cases A and B with a threshold of 1: a window whose frame fails 1290 ns
// after its close, followed by a missing window. Then runs held behind two
// waiting windows across a step, with a threshold of 2.
task automatic test_miss_order_alarm();
  longint  period = 1024;
  longint  width = 200;
  longint  base;
  longint  stepped;
  longint  fail_at;
  longint  alarm_at;
  longint  good_at;
  int      alarms_before;
  wd_frame f;

  $display("phase: miss known last, then a miss, threshold 1");
  base = engine + 5000;
  configure(9, base, period, width, 1, 1, 1);
  run_cycles(150);
  open_frames(9, 0, 1);
  f = close_frame(9, 2, 10, 0, OcFail, 1300);
  open_frames(9, 4, 6);
  fail_at       = sched[9].close_of(2) + 1290;
  alarms_before = irq_alarm_count;
  alarm_at      = -1;
  while (engine < sched[9].close_of(6) + 200) begin
    run_cycles(1);
    if (alarm && alarm_at < 0) alarm_at = engine;
  end
  if (irq_alarm_count - alarms_before != 1 || stops_of(9) != 1) begin
    fail($sformatf("threshold 1: %0d alarm interrupts and %0d stops, want one each",
                   irq_alarm_count - alarms_before, stops_of(9)));
  end
  if (alarm_at >= 0 && alarm_at < fail_at) begin
    fail($sformatf("threshold 1: alarm %0d ns before the failure of window 2", fail_at - alarm_at));
  end
  expect_misses(9, 0);
  stop_stream(9);
  reg_write(AddrAlarm, 32'h1);

  $display("phase: a run that has alarmed, joined after the clear, threshold 1");
  base = engine + 5000;
  configure(13, base, period, width, 1, 1, 1);
  run_cycles(150);
  open_frames(13, 0, 0);
  f = close_frame(13, 2, 10, 1, OcFail, 1300);
  open_frames(13, 4, 6);
  alarms_before = irq_alarm_count;
  run_until(sched[13].close_of(1) + 200);
  expect_misses(13, 1);
  if (!alarm || irq_alarm_count - alarms_before != 1) fail("cleared run: window 1 raised no alarm");
  reg_write(AddrAlarm, 32'h1);
  alarms_before = irq_alarm_count;
  run_until(sched[13].close_of(2) + 1500);
  expect_misses(13, 3);
  run_until(sched[13].close_of(6) + 200);
  expect_misses(13, 0);
  if (alarm || irq_alarm_count != alarms_before) fail("cleared run: alarm raised again");
  reg_expect(AddrAlarm, 32'h0);
  if (stops_of(13) != 1) fail($sformatf("cleared run: %0d stops, want 1", stops_of(13)));
  stop_stream(13);

  $display("phase: runs held behind two waiting windows across a step, threshold 2");
  // Windows 3 and 4 wait, the frame of window 3 never resolves and fails at
  // the bound that the step restarts, and the two windows after the step are
  // missing. Stream 20 counts 0 before window 3 and its window 4 turns good
  // after both misses, so its run alarms when that good is known. Stream 21
  // has alarmed at window 2, which was cleared, and its window 4 fails.
  base = engine + 5000;
  configure(20, base, period, 100, 1, 1, 2);
  configure(21, base, period, 100, 1, 1, 2);
  run_cycles(300);
  open_frames(20, 0, 2);
  open_frames(21, 0, 0);
  // The outcome of window 4 comes 1830 ns after the step, which comes 150 ns
  // after the close of window 4
  void'(close_frame(20, 3, 10, 0, OcNone, -1));
  void'(close_frame(21, 3, 10, 2, OcNone, -1));
  void'(close_frame(20, 4, 10, 1, OcGood, 1990));
  void'(close_frame(21, 4, 10, 3, OcFail, 1990));
  good_at = sched[20].close_of(4) + 1980;
  run_until(sched[21].close_of(2) + 300);
  expect_misses(21, 2);
  if (!alarm) fail("held runs: window 2 of stream 21 raised no alarm");
  reg_write(AddrAlarm, 32'h1);
  alarms_before = irq_alarm_count;
  run_until(sched[20].close_of(4) + 150);
  step_after_close(20, 324, stepped);
  good_at = good_at - sched[20].close_of(4) - 150 + stepped;
  for (int s = 20; s <= 21; s++) begin
    wd_sched sc = sched[s];
    if (sc.quiet >= 0 || sc.close_of(sc.first + 1) > stepped + 1800) fail("step landed late");
    open_frames(s, sc.first + 2, sc.first + 5);
  end
  alarm_at = -1;
  while (engine < stepped + 2300) begin
    run_cycles(1);
    if (alarm && alarm_at < 0) alarm_at = engine;
  end
  if (alarm_at < 0) begin
    fail("held runs: stream 20 raised no alarm");
  end else if (alarm_at < good_at) begin
    fail($sformatf("held runs: alarm %0d ns before the good outcome of window 4",
                   good_at - alarm_at));
  end else begin
    $display("alarm %0d ns after the good outcome of window 4", alarm_at - good_at);
  end
  reg_expect(AddrAlarm, {16'd20, 15'h0, 1'b1});
  if (irq_alarm_count - alarms_before != 1) begin
    fail($sformatf("held runs: %0d alarm interrupts, want 1", irq_alarm_count - alarms_before));
  end
  expect_misses(20, 2);
  expect_misses(21, 6);
  if (stops_of(20) != 1 || stops_of(21) != 1) begin
    fail($sformatf("held runs: %0d and %0d stops for streams 20 and 21, want 1 each", stops_of(20),
                   stops_of(21)));
  end
  run_until(sched[20].close_of(sched[20].first + 3) + 200);
  expect_misses(20, 0);
  expect_misses(21, 0);
  stop_stream(20);
  stop_stream(21);
  reg_write(AddrAlarm, 32'h1);
  finish_test(3000);
endtask

// ====================================================================// Consecutive misses in window order, random
// ====================================================================
// An alarm and its stop request must follow the end that makes the count of
// its run known within OrderAlarmTolerance, and a missing flag its window's end
// within OrderFlagTolerance. Both exceed the 80 ns flag target because this
// testbench judges a record up to 71 ns after its delimiter, where the
// switch takes 42 ns, and a close waits for every record counted before it.
localparam longint OrderAlarmTolerance = 120;
localparam longint OrderFlagTolerance = 120;
localparam int OrderStreams = 6;

order_window order_windows     [int] [$];
bit          order_critical    [int];
int          order_thresh      [int];
// Commits and re-arming steps of a stream, at order_break_at. A commit
// clears the count in window order, behind every window that closed before
// order_break_close, the time of the commit. A step restarts the bound of
// every window still waiting that closed before order_break_close, the time
// before the step.
longint      order_break_at    [int] [$];
longint      order_break_close [int] [$];
bit          order_break_clear [int] [$];
// Per stream: the close after which it is committed again, the close after
// which it is stopped, and the last close checked at a quiet point
longint      order_commit_close[int];
longint      order_stop_close  [int];
longint      order_checked     [int];
int          order_quiet_reads;
int          order_commits;
bit          order_watch;
longint      order_rises       [$];
longint      order_falls       [$];
int          order_stop_stream [$];
longint      order_stop_at     [$];
longint      order_field_at    [$];
int          order_field       [$];

// Rises and falls of wd_alarm_o and the stop requests, with their times
task automatic order_monitor();
  bit raised = 1'b0;
  while (order_watch) begin
    @(posedge clk);
    if (alarm && !raised) order_rises.push_back(now >>> 16);
    if (!alarm && raised) order_falls.push_back(now >>> 16);
    raised = alarm;
    if (inj_valid && inj_ready) begin
      order_stop_stream.push_back(int'(inj.stream));
      order_stop_at.push_back(now >>> 16);
    end
  end
endtask

function automatic void order_break(int stream, longint at, longint close, bit clear);
  order_break_at[stream].push_back(at);
  order_break_close[stream].push_back(close);
  order_break_clear[stream].push_back(clear);
endfunction

// End of a window from its frames' outcomes. The first good outcome
// satisfies it. It is missing once every frame has failed, or at the bound
// while one is still pending. A re-arming step restarts the bound.
function automatic void order_end(order_window w);
  longint first_good = -1;
  longint last_fail = -1;
  bit     lost = 1'b0;
  int     pending = 0;
  longint bound = w.close + PendBound;

  foreach (w.frames[i]) begin
    wd_frame f = w.frames[i];
    if (f.judged && f.got != VerdictOnTime) continue;
    pending++;
    if (f.outcome == OcNone || f.oc_ns < 0) begin
      lost = 1'b1;
    end else if (f.outcome == OcGood) begin
      if (first_good < 0 || f.oc_ns < first_good) first_good = f.oc_ns;
    end else if (f.oc_ns > last_fail) begin
      last_fail = f.oc_ns;
    end
  end
  foreach (order_break_at[w.stream][b]) begin
    if (!order_break_clear[w.stream][b] && order_break_close[w.stream][b] > w.close &&
        order_break_close[w.stream][b] < bound) begin
      bound = order_break_at[w.stream][b] + PendBound;
    end
  end
  w.missing = 1'b0;
  w.end_ns  = w.close;
  if (w.fill == FillGood) return;
  if (pending == 0) begin
    w.missing = 1'b1;
  end else if (first_good >= 0) begin
    if (first_good > w.close) w.end_ns = first_good;
  end else if (lost) begin
    w.missing = 1'b1;
    w.end_ns  = bound;
  end else begin
    w.missing = 1'b1;
    if (last_fail > w.close) w.end_ns = last_fail;
  end
endfunction

// The count of a stream replayed in window order up to a time. Each end is
// applied once every earlier end is known, and so is the clear of a commit,
// which follows every window that closed before it. The alarm of a run is
// due once the window at which the count reaches the threshold, and every
// window back to the last satisfied one or the commit, has ended, although
// an earlier window may still wait. The run is judged by the settings in
// force at its closes. A step keeps every window in its place. It lands in
// a gap, so no window is open across it.
function automatic void order_replay(int stream, longint upto, ref longint at[$], ref int value[$],
                                     ref longint alarm_at[$], ref longint alarm_index[$]);
  int     count = 0;
  longint chain = 0;
  longint known = 0;
  int     next = 0;

  at.delete();
  value.delete();
  alarm_at.delete();
  alarm_index.delete();
  foreach (order_windows[stream][i]) begin
    order_window w = order_windows[stream][i];
    if (w.close > upto) break;

    // Clears of the commits before this close
    while (next < order_break_at[stream].size() && order_break_close[stream][next] <= w.close) begin
      if (order_break_clear[stream][next]) begin
        if (order_break_at[stream][next] > chain) chain = order_break_at[stream][next];
        count = 0;
        known = order_break_at[stream][next];
        at.push_back(chain);
        value.push_back(0);
      end
      next++;
    end

    order_end(w);
    w.applied = (w.end_ns > chain) ? w.end_ns : chain;
    if (!w.missing) begin
      count = 0;
      known = w.end_ns;
    end else begin
      if (w.end_ns > known) known = w.end_ns;
      if (count < 255) count++;
      if (w.critical && w.thresh != 0 && count == w.thresh) begin
        alarm_at.push_back(known);
        alarm_index.push_back(w.index);
      end
    end
    at.push_back(w.applied);
    value.push_back(count);
    chain = w.applied;
  end
  while (next < order_break_at[stream].size() && order_break_at[stream][next] <= upto) begin
    if (order_break_clear[stream][next]) begin
      if (order_break_at[stream][next] > chain) chain = order_break_at[stream][next];
      at.push_back(chain);
      value.push_back(0);
    end
    next++;
  end
endfunction

function automatic int order_count_at(int stream, longint time_ns);
  longint at         [$];
  int     value      [$];
  longint alarm_at   [$];
  longint alarm_index[$];
  int     count = 0;
  order_replay(stream, time_ns, at, value, alarm_at, alarm_index);
  foreach (at[i]) if (at[i] <= time_ns) count = value[i];
  return count;
endfunction

// A stream is quiet when its last close and every end before it lie 300 ns
// back, with every outcome in, its next close lies 200 ns ahead, and it has
// been armed again after its last commit or step
function automatic bit order_quiet(int stream, longint time_ns, output longint last_close);
  longint latest = -1;
  longint next_close = -1;
  last_close = -1;
  foreach (order_windows[stream][i]) begin
    order_window w = order_windows[stream][i];
    if (w.close > time_ns) begin
      next_close = w.close;
      break;
    end
    last_close = w.close;
    if (w.planned_end > latest) latest = w.planned_end;
    foreach (w.frames[j]) begin
      wd_frame f = w.frames[j];
      if (f.outcome != OcNone && f.oc_ns < 0) return 1'b0;
      if (f.oc_ns > latest) latest = f.oc_ns;
    end
  end
  if (last_close < 0 || latest + 300 > time_ns) return 1'b0;
  if (next_close >= 0 && next_close < time_ns + 200) return 1'b0;
  if (order_break_at[stream].size() > 0 && order_break_at[stream][$] + 600 > time_ns) return 1'b0;
  return 1'b1;
endfunction

// No planned end of the stream lies near a time, so that a commit or step
// there falls clearly before or after every end
function automatic bit order_clear(int stream, longint time_ns);
  foreach (order_windows[stream][i]) begin
    order_window w = order_windows[stream][i];
    if (w.planned_end >= time_ns - 150 && w.planned_end <= time_ns + 100) return 1'b0;
    if (w.close >= time_ns - 200 && w.close <= time_ns + 200) return 1'b0;
  end
  return 1'b1;
endfunction

// Windows k_from to k_to of the streams, filled in close order. A window is
// left good or missing while the store already holds as many waiting
// windows as the limit, so that no re-arm waits for a record. The window
// after which a stream is committed waits past the commit. With a step
// time, the last two windows of each stream wait past it and every earlier
// one ends 400 ns before it.
function automatic void order_plan(int streams[$], longint k_from[$], longint k_to[$],
                                   longint commit_at[$], longint step_at);
  order_window all      [$];
  longint      wait_from[$];
  longint      wait_to  [$];
  int          limit = int'(sl_wd_pkg::KeptEntries) - 9 - 4;

  foreach (streams[i]) begin
    for (longint k = k_from[i]; k <= k_to[i]; k++) begin
      order_window w = new();
      w.stream = streams[i];
      w.index  = k;
      w.close  = sched[streams[i]].close_of(k);
      w.critical = order_critical[streams[i]];
      w.thresh = order_thresh[streams[i]];
      order_windows[streams[i]].push_back(w);
      for (int j = 0; j <= all.size(); j++) begin
        if (j == all.size() || all[j].close > w.close) begin
          all.insert(j, w);
          break;
        end
      end
    end
  end

  foreach (all[n]) begin
    order_window w = all[n];
    int          s = w.stream;
    int          busy = 0;
    int          pick = $urandom_range(99);
    bit          forced = 1'b0;
    bit          slow = 1'b0;
    longint      finish = w.close;
    // Latest outcome, from the close
    longint      room = 1790;
    longint      after_step = step_at + 200 + $urandom_range(600);
    foreach (streams[i]) begin
      if (streams[i] == s && commit_at[i] == w.index) forced = 1'b1;
      if (streams[i] == s && step_at > 0 && w.index > k_to[i] - 2) slow = 1'b1;
    end
    if (step_at > 0 && !slow && step_at - 400 - w.close < room) room = step_at - 400 - w.close;
    foreach (wait_from[i]) if (wait_from[i] <= w.close && wait_to[i] > w.close) busy++;
    if (forced) w.fill = FillPending;
    else if (busy >= limit || room < 150) w.fill = (pick < 55) ? FillGood : FillNone;
    else if (pick < 30) w.fill = FillGood;
    else if (pick < 55) w.fill = FillNone;
    else if (pick < 80) w.fill = FillPending;
    else if (pick < 92) w.fill = FillPair;
    else w.fill = FillLost;
    if (w.fill == FillLost && step_at > 0 && w.close + PendBound > step_at - 400) begin
      w.fill = FillPending;
    end
    if (slow) begin
      if (after_step - w.close <= 1840) w.fill = (pick < 50) ? FillPending : FillPair;
      else if (w.close + PendBound >= step_at + 200) w.fill = FillLost;
      else w.fill = FillNone;
    end

    unique case (w.fill)
      FillGood: open_frames(s, w.index, w.index);
      FillNone: ;
      FillPending: begin
        longint   lead = 10 + $urandom_range(50);
        longint   done = w.close + 90 + $urandom_range(room - 90);
        oc_kind_e kind = $urandom_range(1) ? OcGood : OcFail;
        if (forced) done = w.close + 950 + $urandom_range(800);
        if (slow) done = after_step;
        w.frames.push_back(close_frame(s, w.index, lead, $urandom_range(NumPorts - 1), kind,
                                       done - w.close + lead));
        finish = done;
      end
      FillPair: begin
        int     port_a = $urandom_range(NumPorts - 1);
        int     port_b = (port_a + 1 + $urandom_range(NumPorts - 2)) % NumPorts;
        longint first_good = -1;
        longint last_fail = -1;
        for (int j = 0; j < 2; j++) begin
          longint   lead = 10 + $urandom_range(50);
          longint   done = w.close + 90 + $urandom_range(room - 90);
          oc_kind_e kind = $urandom_range(1) ? OcGood : OcFail;
          if (slow && j == 0) kind = OcFail;
          if (slow && j == 0) begin
            if (step_at - 400 - w.close >= 150) begin
              done = w.close + 90 + $urandom_range(step_at - 490 - w.close);
            end else begin
              done = after_step + 100;
            end
          end
          if (slow && j == 1) done = after_step;
          w.frames.push_back(close_frame(s, w.index, lead, (j == 0) ? port_a : port_b, kind,
                                         done - w.close + lead));
          if (kind == OcGood && (first_good < 0 || done < first_good)) first_good = done;
          if (kind == OcFail && done > last_fail) last_fail = done;
        end
        finish = (first_good >= 0) ? first_good : last_fail;
      end
      FillLost: begin
        w.frames.push_back(close_frame(s, w.index, 10 + $urandom_range(50), $urandom_range(
                                       NumPorts - 1), OcNone, -1));
        if ($urandom_range(1) && !slow) begin
          longint lead = 10 + $urandom_range(50);
          longint done = w.close + 90 + $urandom_range(room - 90);
          w.frames.push_back(close_frame(s, w.index, lead, $urandom_range(NumPorts - 1), OcFail,
                                         done - w.close + lead));
        end
        finish = w.close + PendBound;
      end
    endcase
    w.planned_end = (finish > w.close) ? finish : w.close;
    if (w.planned_end > w.close) begin
      wait_from.push_back(w.close);
      wait_to.push_back(w.planned_end + 100);
    end
  end
endfunction

// Whether a window of the stream closed in a span with its frames pending
// while an earlier window still waited
function automatic bit order_together(int stream, longint from_ns, longint to_ns);
  foreach (order_windows[stream][a]) begin
    order_window w = order_windows[stream][a];
    for (int b = a + 1; b < order_windows[stream].size(); b++) begin
      order_window v = order_windows[stream][b];
      if (v.close >= w.end_ns) break;
      if (v.close >= from_ns && v.close <= to_ns && v.end_ns > v.close) return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Whether a later window closed in a span while an earlier window waited
// after one of its frames had failed
function automatic bit order_part_failed(int stream, longint from_ns, longint to_ns);
  foreach (order_windows[stream][a]) begin
    order_window w = order_windows[stream][a];
    foreach (w.frames[j]) begin
      wd_frame f = w.frames[j];
      if (f.outcome != OcFail || f.oc_ns < 0 || f.oc_ns >= w.end_ns) continue;
      for (int b = a + 1; b < order_windows[stream].size(); b++) begin
        order_window v = order_windows[stream][b];
        if (v.close >= w.end_ns) break;
        if (v.close >= from_ns && v.close <= to_ns && v.close > f.oc_ns) return 1'b1;
      end
    end
  end
  return 1'b0;
endfunction

function automatic void order_show(int stream, longint from_ns, longint to_ns);
  $display("  stream %0d: two windows waited together from %0d to %0d ns: %s", stream, from_ns,
           to_ns, order_together(stream, from_ns, to_ns) ? "yes" : "no");
  $display("  stream %0d: a window closed after a frame of a waiting one failed: %s", stream,
           order_part_failed(stream, from_ns, to_ns) ? "yes" : "no");
  foreach (order_windows[stream][i]) begin
    order_window w = order_windows[stream][i];
    if ((w.close < from_ns || w.close > to_ns) && (w.end_ns < from_ns || w.end_ns > to_ns)) begin
      continue;
    end
    $display("  stream %0d window %0d: close %0d, %s, %s at %0d, applied %0d", stream, w.index,
             w.close, w.fill.name(), w.missing ? "missing" : "good", w.end_ns, w.applied);
    foreach (w.frames[j]) begin
      $display("    frame on port %0d, %s outcome at %0d", w.frames[j].port,
               w.frames[j].outcome.name(), w.frames[j].oc_ns);
    end
  end
  foreach (order_break_at[stream][i]) begin
    $display("  stream %0d %s at %0d, for windows closed before %0d", stream,
             order_break_clear[stream][i] ? "committed" : "stepped", order_break_at[stream][i],
             order_break_close[stream][i]);
  end
endfunction

// Index of the alarm due whose tolerance holds a rise of wd_alarm_o, or -1
function automatic int order_due_of_rise(longint rise, longint due_at[$]);
  foreach (due_at[d]) begin
    if (rise >= due_at[d] - 3 && rise <= due_at[d] + OrderAlarmTolerance) return d;
  end
  return -1;
endfunction

function automatic bit order_alarm_high(longint from_ns, longint to_ns);
  foreach (order_rises[i]) begin
    longint fall = (i < order_falls.size()) ? order_falls[i] : 64'h7FFF_FFFF_FFFF_FFFF;
    if (order_rises[i] <= to_ns && fall > from_ns) return 1'b1;
  end
  return 1'b0;
endfunction

// Clears each alarm after reading the stream that raised it, reads
// WD_STATUS at quiet points, commits streams again and stops each after its
// last window, until a time
task automatic order_run(int streams[$], longint end_at);
  logic [31:0] word;

  while (engine < end_at) begin
    bit acted = 1'b0;

    // Alarm raised
    if (alarm) begin
      reg_read(AddrAlarm, word);
      order_field_at.push_back(engine);
      order_field.push_back(word[0] ? int'(word[31:16]) : -1);
      reg_write(AddrAlarm, 32'h1);
      continue;
    end

    foreach (streams[i]) begin
      int     s = streams[i];
      longint last_close;
      if (acted || !stream_on[s]) continue;

      // Commit while a window waits
      if (order_commit_close[s] >= 0) begin
        longint close = order_commit_close[s];
        longint next_open = close + sched[s].period - sched[s].width;
        if (engine >= close + 200 && engine < next_open - 300 && order_clear(s, engine)) begin
          configure(s, sched[s].start, sched[s].period, sched[s].width, 1, order_critical[s],
                    order_thresh[s]);
          order_break(s, engine, engine, 1'b1);
          order_commit_close[s] = -1;
          order_commits++;
          acted = 1'b1;
          continue;
        end else if (engine >= next_open - 300) begin
          $display("stream %0d: no room for the commit after the close at %0d", s, close);
          order_commit_close[s] = -1;
        end
      end

      // Stop after the last window, before the next one opens
      if (order_stop_close[s] >= 0) begin
        longint close = order_stop_close[s];
        longint next_open = close + sched[s].period - sched[s].width;
        if (engine >= close + 200 && (order_clear(s, engine) || engine >= next_open - 200)) begin
          stop_stream(s);
          order_break(s, engine, engine, 1'b1);
          order_stop_close[s] = -1;
          acted = 1'b1;
          continue;
        end
      end

      // Count at a quiet point
      if (order_quiet(s, engine, last_close) && last_close != order_checked[s]) begin
        int want = order_count_at(s, engine);
        reg_read(stream_reg(s, OffStatus), word);
        if (int'(word[15:8]) != want || !word[0]) begin
          fail($sformatf("stream %0d at %0d ns: WD_STATUS 0x%08h, want %0d consecutive misses",
                         s, engine, word, want));
          order_show(s, engine - 6000, engine);
        end
        order_checked[s] = last_close;
        order_quiet_reads++;
        acted = 1'b1;
      end
    end
    if (!acted) run_cycles(1);
  end
endtask

// Whether a time lies in the gap of every stream, given times after a close
// and before the next open
function automatic bit order_in_gaps(int streams[$], longint time_ns, longint after,
                                     longint ahead);
  foreach (streams[i]) begin
    wd_sched sc = sched[streams[i]];
    longint  k = floor_div(time_ns - sc.start, sc.period);
    if (time_ns < sc.close_of(k) + after || time_ns > sc.open_of(k + 1) - ahead) return 1'b0;
  end
  return 1'b1;
endfunction

// Alarms, stop requests, WD_ALARM reads and missing flags against the model.
// The random test must also see a window end ahead of an earlier one.
function automatic void order_check(int list[$], bit need_overtaken = 1'b1);
  int     due_stream[$];
  longint due_at    [$];
  longint due_index [$];
  bit     stop_used [$];
  longint worst = -1;
  longint flag_worst = -1;
  int     together = 0;
  int     overtaken = 0;
  int     part_failed = 0;
  int     shared = 0;
  int     fills     [5];

  foreach (order_stop_at[j]) stop_used.push_back(1'b0);
  foreach (list[i]) begin
    int          s = list[i];
    longint      at         [$];
    int          value      [$];
    longint      alarm_at   [$];
    longint      alarm_index[$];
    order_window missed     [$];
    bit          used       [$];

    order_replay(s, 64'h7FFF_FFFF_FFFF_FFFF, at, value, alarm_at, alarm_index);
    foreach (alarm_at[j]) begin
      int place = 0;
      while (place < due_at.size() && due_at[place] <= alarm_at[j]) place++;
      due_stream.insert(place, s);
      due_at.insert(place, alarm_at[j]);
      due_index.insert(place, alarm_index[j]);
    end

    // Windows that waited together, and later ones that ended first
    foreach (order_windows[s][a]) begin
      order_window w = order_windows[s][a];
      fills[w.fill]++;
      for (int b = a + 1; b < order_windows[s].size(); b++) begin
        order_window v = order_windows[s][b];
        if (v.close >= w.end_ns) break;
        if (v.end_ns > v.close) begin
          together++;
          if (v.end_ns < w.end_ns) overtaken++;
        end
      end
      foreach (w.frames[j]) begin
        wd_frame f = w.frames[j];
        if (f.outcome != OcFail || f.oc_ns < 0 || f.oc_ns >= w.end_ns) continue;
        for (int b = a + 1; b < order_windows[s].size(); b++) begin
          if (order_windows[s][b].close >= w.end_ns) break;
          if (order_windows[s][b].close > f.oc_ns) part_failed++;
        end
      end
    end

    // One flag per missing window within the tolerance of its end
    foreach (order_windows[s][a]) begin
      order_window w = order_windows[s][a];
      if (!w.missing) continue;
      for (int j = 0; j <= missed.size(); j++) begin
        if (j == missed.size() || missed[j].end_ns > w.end_ns) begin
          missed.insert(j, w);
          break;
        end
      end
    end
    foreach (missing_at[s][j]) used.push_back(1'b0);
    foreach (missed[m]) begin
      bit found = 1'b0;
      foreach (missing_at[s][j]) begin
        if (!used[j] && missing_at[s][j] >= missed[m].end_ns - 3 &&
            missing_at[s][j] <= missed[m].end_ns + OrderFlagTolerance) begin
          used[j] = 1'b1;
          found   = 1'b1;
          if (missing_at[s][j] - missed[m].end_ns > flag_worst) begin
            flag_worst = missing_at[s][j] - missed[m].end_ns;
          end
          break;
        end
      end
      if (!found) begin
        fail($sformatf("stream %0d window %0d (close %0d, %s): no missing flag from %0d to %0d ns",
                       s, missed[m].index, missed[m].close, missed[m].fill.name(),
                       missed[m].end_ns, missed[m].end_ns + OrderFlagTolerance));
        show_missing(s);
      end
    end
    foreach (used[j]) begin
      if (!used[j]) fail($sformatf("stream %0d: missing flag at %0d ns of no missing window", s,
                                   missing_at[s][j]));
    end
  end

  // Every alarm due gives its stop request and a raised wd_alarm_o, in the
  // order of their moments. An alarm of a stream whose earlier request has
  // not left yet adds no request, so it may share that one.
  foreach (due_at[d]) begin
    bit found = 1'b0;
    foreach (order_stop_at[j]) begin
      if (!stop_used[j] && order_stop_stream[j] == due_stream[d] &&
          order_stop_at[j] >= due_at[d] - 3 && order_stop_at[j] <= due_at[d] + OrderAlarmTolerance)
          begin
        stop_used[j] = 1'b1;
        found        = 1'b1;
        if (order_stop_at[j] - due_at[d] > worst) worst = order_stop_at[j] - due_at[d];
        break;
      end
    end
    foreach (order_stop_at[j]) begin
      if (!found && stop_used[j] && order_stop_stream[j] == due_stream[d] &&
          order_stop_at[j] >= due_at[d] - 3 && order_stop_at[j] <= due_at[d] + OrderAlarmTolerance)
          begin
        found = 1'b1;
        shared++;
      end
    end
    if (!found) begin
      fail($sformatf("stream %0d window %0d: alarm due at %0d ns, no stop request by %0d ns",
                     due_stream[d], due_index[d], due_at[d], due_at[d] + OrderAlarmTolerance));
      order_show(due_stream[d], due_at[d] - 6000, due_at[d] + 1000);
    end
    if (!order_alarm_high(due_at[d] - 3, due_at[d] + OrderAlarmTolerance)) begin
      fail($sformatf("stream %0d window %0d: alarm due at %0d ns, wd_alarm_o low", due_stream[d],
                     due_index[d], due_at[d]));
    end
  end
  foreach (order_stop_at[j]) begin
    if (!stop_used[j]) begin
      fail($sformatf("stream %0d: alarm and stop request at %0d ns, none due",
                     order_stop_stream[j], order_stop_at[j]));
      if (order_windows.exists(order_stop_stream[j])) begin
        order_show(order_stop_stream[j], order_stop_at[j] - 6000, order_stop_at[j] + 1000);
      end
    end
  end
  foreach (order_rises[r]) begin
    if (order_due_of_rise(order_rises[r], due_at) < 0)
      fail($sformatf("wd_alarm_o rose at %0d ns, no alarm due", order_rises[r]));
  end
  foreach (order_field_at[r]) begin
    bit found = 1'b0;
    foreach (due_at[d]) begin
      if (due_stream[d] == order_field[r] && due_at[d] - 3 <= order_field_at[r] &&
          due_at[d] + OrderAlarmTolerance + 300 >= order_field_at[r]) begin
        found = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf("WD_ALARM read at %0d ns names stream %0d, which had no alarm due",
                     order_field_at[r], order_field[r]));
    end
  end

  $display("windows: %0d good, %0d missing, %0d pending, %0d with two frames, %0d lost",
           fills[FillGood], fills[FillNone], fills[FillPending], fills[FillPair], fills[FillLost]);
  $display("windows closed while an earlier one waited: %0d, of which %0d ended first", together,
           overtaken);
  $display("windows closed after a frame of a waiting one failed: %0d", part_failed);
  $display("alarms due %0d, stop requests %0d, wd_alarm_o rises %0d, worst latency %0d ns",
           due_at.size(), order_stop_at.size(), order_rises.size(), worst);
  $display("alarms sharing the stop request of an earlier one: %0d", shared);
  $display("missing flags: worst latency %0d ns from the window's end", flag_worst);
  if (need_overtaken && overtaken == 0) begin
    fail("no window ended ahead of an earlier one of its stream");
  end
endfunction

// Six streams of periods 1,024 to 1,200 ns, each window good at once, empty,
// pending for up to 1.8 us, pending on two ports or never resolved. Three
// streams are committed again while a window waits. Then two of the streams
// start again, and a re-arming step comes while their windows wait.
task automatic test_miss_order_random();
  int     list     [OrderStreams];
  bit     crit     [OrderStreams] = '{1, 1, 1, 1, 0, 1};
  int     limit    [OrderStreams] = '{1, 2, 3, 4, 2, 0};
  int     windows = 48;
  int     streams  [$];
  longint k_from   [$];
  longint k_to     [$];
  longint commit_at[$];
  longint base = engine + 5000;
  longint end_at = 0;
  longint stepped_from;
  longint stepped;
  longint target;

  $display("phase: six streams, three committed again while windows wait");
  foreach (list[i]) begin
    bit taken;
    do begin
      list[i] = $urandom_range(NumStreams - 1);
      taken   = 1'b0;
      for (int j = 0; j < i; j++) if (list[j] == list[i]) taken = 1'b1;
    end while (taken);
  end
  foreach (list[i]) begin
    longint period = 1024 + $urandom_range(176);
    longint width = 200 + $urandom_range(200);
    int     s = list[i];
    configure(s, base + $urandom_range(1000), period, width, 1, crit[i], limit[i]);
    order_critical[s] = crit[i];
    order_thresh[s]   = limit[i];
    order_checked[s]  = -1;
    order_break(s, engine, engine, 1'b1);
    streams.push_back(s);
    k_from.push_back(0);
    k_to.push_back(windows - 1);
    commit_at.push_back((i % 2 == 0) ? $urandom_range(windows - 6, windows / 2) : -1);
    $display("stream %0d: period %0d, window %0d, critical %0d, threshold %0d", s, period, width,
             crit[i], limit[i]);
  end
  run_cycles(150);
  order_plan(streams, k_from, k_to, commit_at, 0);
  foreach (streams[i]) begin
    int s = streams[i];
    order_commit_close[s] = (commit_at[i] >= 0) ? sched[s].close_of(commit_at[i]) : -1;
    order_stop_close[s]   = sched[s].close_of(windows - 1);
    if (order_stop_close[s] > end_at) end_at = order_stop_close[s];
  end

  order_watch = 1'b1;
  fork
    order_monitor();
  join_none
  order_run(streams, end_at + PendBound + 600);

  $display("phase: a re-arming step while windows wait");
  // Two streams start again, and the step comes in a gap of both
  streams = '{list[0], list[1]};
  base    = engine + 3000;
  foreach (streams[i]) begin
    int s = streams[i];
    configure(s, base + $urandom_range(1000), 1024 + $urandom_range(176), 200 + $urandom_range(200
              ), 1, order_critical[s], order_thresh[s]);
    order_break(s, engine, engine, 1'b1);
    order_checked[s] = -1;
    $display("stream %0d: period %0d, window %0d", s, sched[s].period, sched[s].width);
  end
  run_cycles(150);
  target = base + 12_000;
  while (!order_in_gaps(streams, target, 300, 100)) target++;
  k_from    = '{0, 0};
  k_to      = '{0, 0};
  commit_at = '{-1, -1};
  foreach (streams[i]) begin
    k_to[i] = floor_div(target - sched[streams[i]].start, sched[streams[i]].period);
  end
  order_plan(streams, k_from, k_to, commit_at, target);
  order_run(streams, target - 100);
  run_until(target);
  if (!(order_in_gaps(streams, engine, 300, 100) && order_clear(streams[0], engine) &&
        order_clear(streams[1], engine))) begin
    fail($sformatf("step: missed its instant at %0d ns", target));
  end

  // The new time lies in a gap of both streams, 450 ns before the next open
  // so that both are armed again by then
  target = engine + 1_000_000;
  while (!order_in_gaps(streams, target, 50, 450) && target < engine + 3_000_000) target++;
  stepped_from = engine;
  time_step(target - (now >>> 16), 1'b1);
  stepped = engine;
  $display("step from %0d to %0d ns", stepped_from, stepped);
  foreach (streams[i]) begin
    int      s = streams[i];
    wd_sched sc = sched[s];
    if (sc.quiet >= 0 || sc.open_of(sc.first) < stepped + 400) fail("step landed in a window");
    // Waiting windows move to the new time base
    foreach (order_windows[s][j]) begin
      order_window w = order_windows[s][j];
      if (w.planned_end + 150 < stepped_from) continue;
      if (w.fill == FillLost) w.planned_end = stepped + PendBound;
      else w.planned_end += stepped - stepped_from;
    end
    order_break(s, stepped, stepped_from, 1'b0);
    k_from[i] = sc.first;
    k_to[i]   = sc.first + 11;
  end
  order_plan(streams, k_from, k_to, commit_at, 0);
  end_at = 0;
  foreach (streams[i]) begin
    int s = streams[i];
    order_stop_close[s] = sched[s].close_of(k_to[i]);
    if (order_stop_close[s] > end_at) end_at = order_stop_close[s];
  end
  order_run(streams, end_at + PendBound + 600);
  order_watch = 1'b0;
  run_cycles(2);
  begin
    int across = 0;
    foreach (streams[i]) begin
      foreach (order_windows[streams[i]][j]) begin
        order_window w = order_windows[streams[i]][j];
        order_end(w);
        if (w.close < stepped_from && w.end_ns >= stepped) across++;
      end
    end
    $display("windows waiting across the step: %0d", across);
    if (across == 0) fail("step: no window waited across it");
  end

  $display("quiet reads of WD_STATUS: %0d, commits while windows waited: %0d", order_quiet_reads,
           order_commits);
  if (order_quiet_reads < windows) begin
    fail($sformatf("only %0d quiet reads of WD_STATUS", order_quiet_reads));
  end
  streams.delete();
  foreach (list[i]) streams.push_back(list[i]);
  order_check(streams);
  finish_test(3000);
endtask

// ====================================================================
// Three waiting windows and the ends held between them
// ====================================================================
// A phase runs one critical stream through a row of marks, one per window
// from window 0 on: G for a frame known good before the close, M for no
// frame, and 0, 1 or 2 for a window whose on-time frame waits for an outcome
// given at the end. A bar is a re-arming step about 200 ns after the last
// close, which restarts the bound of every waiting window. After the last
// window comes a step, and each outcome is then given in the quiet gap after
// a step of its own, so that no close falls between the outcomes and the
// reads.
localparam longint GapPeriod = 1024;
localparam longint GapWidth = 200;
localparam longint GapNever = 64'h7FFF_FFFF_FFFF_FFFF;

// Windows of the phase in window order, with their ends
bit          gap_miss  [$];
longint      gap_end   [$];
wd_frame     gap_goods [$];
longint      gap_checked;

// A good frame of window k, known good before the close
function automatic wd_frame gap_good(int stream, longint k);
  wd_frame f = make_frame(stream, 4 % NumPorts, ns(sched[stream].open_of(k)) + ns(10));
  f.oc_delay = 20;
  send(f);
  return f;
endfunction

// Count of consecutive misses with the ends known by a time applied in
// window order
function automatic int gap_count(longint time_ns);
  int count = 0;
  foreach (gap_miss[i]) begin
    if (gap_end[i] < 0 || gap_end[i] > time_ns) break;
    count = gap_miss[i] ? count + 1 : 0;
  end
  return count;
endfunction

// Moments at which a run reaches the threshold and its count is known: the
// latest end of the window that reaches it and of every window back to the
// last satisfied one
function automatic void gap_alarms(int thresh, ref longint due[$]);
  int     count = 0;
  longint known = 0;
  due.delete();
  foreach (gap_miss[i]) begin
    longint at = (gap_end[i] < 0) ? GapNever : gap_end[i];
    if (!gap_miss[i]) begin
      count = 0;
      known = at;
      continue;
    end
    if (at > known) known = at;
    count++;
    if (count == thresh) due.push_back(known);
  end
endfunction

// WD_STATUS against the model, and WD_ALARM against the alarms due since
// the last check, which it then clears
task automatic gap_check(string name, int stream, int thresh);
  longint      due     [$];
  longint      at = engine;
  int          want = 0;
  logic [31:0] word;

  gap_alarms(thresh, due);
  foreach (due[i]) if (due[i] > gap_checked && due[i] <= at) want++;
  reg_read(stream_reg(stream, OffStatus), word);
  if (int'(word[15:8]) != gap_count(at)) begin
    fail($sformatf("%s at %0d ns: %0d consecutive misses, want %0d", name, at, word[15:8],
                   gap_count(at)));
  end
  reg_read(AddrAlarm, word);
  if (want > 0 && word != {16'(stream), 15'h0, 1'b1}) begin
    fail($sformatf("%s at %0d ns: WD_ALARM 0x%08h, want an alarm of stream %0d", name, at, word,
                   stream));
  end
  if (want == 0 && word != 32'h0) begin
    fail($sformatf("%s at %0d ns: WD_ALARM 0x%08h, no alarm due", name, at, word));
  end
  if (word[0]) reg_write(AddrAlarm, 32'h1);
  gap_checked = at;
endtask

// Sends the outcome of a waiting frame in the next cycle and returns its time
task automatic gap_decide(string name, wd_frame f, oc_kind_e kind, output longint at);
  bit found = 1'b0;
  int guard = 0;
  foreach (oc_queue[i]) begin
    if (oc_queue[i] == f) begin
      f.outcome = kind;
      oc_at[i]  = cyc;
      found     = 1'b1;
    end
  end
  if (!found) fail($sformatf("%s: a waiting frame has no outcome queued", name));
  while (found && f.oc_ns < 0 && guard++ < 100) run_cycles(1);
  at = f.oc_ns;
endtask

task automatic gap_phase(string name, int stream, int thresh, string marks, string order,
                         string kinds);
  wd_frame held       [3];
  int      place      [3];
  longint  bound      [3] = '{-1, -1, -1};
  longint  k = 0;
  longint  last_close = -1;
  longint  stepped;
  longint  due        [$];
  int      rises_from = order_rises.size();
  int      stops_from = order_stop_at.size();
  int      rises = 0;
  int      stops = 0;

  $display("phase %s: stream %0d, windows %s, threshold %0d, outcomes %s decided in order %s",
           name, stream, marks, thresh, kinds, order);
  gap_miss.delete();
  gap_end.delete();
  gap_goods.delete();
  gap_checked = 0;
  configure(stream, engine + 5000, GapPeriod, GapWidth, 1, 1, thresh);
  run_cycles(150);

  // Windows and steps
  for (int i = 0; i < marks.len(); i++) begin
    byte    mark = marks[i];
    longint close;
    int     record;
    if (mark == " ") continue;
    if (mark == "|") begin
      run_until(last_close + 150);
      gap_check(name, stream, thresh);
      step_after_close(stream, GapPeriod - GapWidth - 300, stepped);
      if (sched[stream].quiet >= 0 || sched[stream].open_of(sched[stream].first) < stepped + 250)
        fail($sformatf("%s: step landed in a window", name));
      foreach (bound[r]) if (bound[r] >= 0) bound[r] = stepped + PendBound;
      k = sched[stream].first;
      continue;
    end
    close = sched[stream].close_of(k);
    foreach (bound[r]) begin
      if (bound[r] >= 0 && close + 300 > bound[r]) begin
        fail($sformatf("%s: window %0d closes at %0d ns, too near the bound of record %0d", name,
                       k, close, r));
      end
    end
    gap_end.push_back(close);
    unique case (mark)
      "G": begin
        gap_goods.push_back(gap_good(stream, k));
        gap_miss.push_back(1'b0);
      end
      "M": gap_miss.push_back(1'b1);
      default: begin
        record        = mark - "0";
        held[record]  = close_frame(stream, k, 10, record % NumPorts, OcFail, 50_000_000);
        place[record] = gap_miss.size();
        bound[record] = close + PendBound;
        gap_miss.push_back(kinds[record] == "f");
        gap_end[$] = -1;
      end
    endcase
    last_close = close;
    k++;
  end
  run_until(last_close + 150);
  gap_check(name, stream, thresh);
  foreach (gap_goods[i]) begin
    if (!gap_goods[i].judged || gap_goods[i].got != VerdictOnTime) begin
      fail($sformatf("%s: good frame at %0d ns not on time", name, gap_goods[i].stamp >>> 16));
    end
  end
  for (int r = 0; r < order.len(); r++) begin
    if (!held[r].judged || held[r].got != VerdictOnTime) begin
      fail($sformatf("%s: frame of record %0d not on time", name, r));
    end
  end

  // Outcomes, each after a step of its own
  for (int i = 0; i < order.len(); i++) begin
    int     r = order[i] - "0";
    longint at;
    step_after_close(stream, 50, stepped);
    run_until(stepped + 300);
    gap_check(name, stream, thresh);
    gap_decide(name, held[r], (kinds[r] == "f") ? OcFail : OcGood, at);
    gap_end[place[r]] = at;
    $display("record %0d %s at %0d ns: %0d consecutive misses", r,
             (kinds[r] == "f") ? "failed" : "good", at, gap_count(at));
    run_until(at + 130);
    gap_check(name, stream, thresh);
  end
  if (engine + 40 > sched[stream].open_of(sched[stream].first)) begin
    fail($sformatf("%s: no room to stop the stream before its next window", name));
  end
  stop_stream(stream);

  // Each alarm due rises once and requests one stop, and no other comes
  gap_alarms(thresh, due);
  for (int j = rises_from; j < order_rises.size(); j++) begin
    int d = order_due_of_rise(order_rises[j], due);
    if (d < 0) fail($sformatf("%s: wd_alarm_o rose at %0d ns, no alarm due", name, order_rises[j]));
    else $display("alarm %0d ns after the end that made its count known", order_rises[j] - due[d]);
    rises++;
  end
  for (int j = stops_from; j < order_stop_at.size(); j++) begin
    if (order_stop_stream[j] == stream) stops++;
  end
  foreach (due[d]) $display("alarm due at %0d ns", due[d]);
  if (rises != due.size() || stops != due.size()) begin
    fail($sformatf("%s: %0d alarms due, wd_alarm_o rose %0d times, %0d stops requested", name,
                   due.size(), rises, stops));
  end
  run_cycles(200);
endtask

// Three windows of a stream wait together, and their outcomes come middle
// first, newest first, and middle then oldest. Then the older of two waiting
// windows is decided first.
task automatic test_miss_order_three();
  order_watch = 1'b1;
  fork
    order_monitor();
  join_none
  gap_phase("middle, newest, oldest", 30, 2, "G M 0 M | 1 G | 2 M", "120", "gff");
  gap_phase("newest, middle, oldest", 31, 4, "G M M 0 G | 1 M | G M | M 2 | M", "210", "fgf");
  gap_phase("middle, oldest, newest", 32, 3, "G 0 M | 1 M | 2 M", "102", "fgf");
  gap_phase("older, newer", 33, 4, "G M 0 M | 1 M", "01", "ff");
  order_watch = 1'b0;
  run_cycles(2);
  finish_test(3000);
endtask

// A waiting window with misses on both sides of a good window held behind
// it, and a newer waiting window decided ahead of it
task automatic test_miss_order_summary();
  order_watch = 1'b1;
  fork
    order_monitor();
  join_none
  gap_phase("miss, good, miss behind a failed window", 40, 3, "G M 0 M | G M", "0", "f");
  gap_phase("two misses each side of a good, behind a good window", 41, 2, "G M 0 M | M G | M M",
            "0", "g");
  gap_phase("miss, good, two misses behind a failed window", 42, 4, "G M 0 M | G M | M", "0",
            "f");
  gap_phase("two misses, good, miss behind a failed window", 43, 3, "G M 0 M | M G | M", "0",
            "f");
  gap_phase("newer decided ahead of miss, good, two misses", 44, 4, "G 0 M | G M | M 1 | M", "10",
            "gf");
  gap_phase("newer decided ahead of two misses, good, miss", 45, 2, "G 0 M | M G | M 1 | M", "10",
            "ff");
  order_watch = 1'b0;
  run_cycles(2);
  finish_test(3000);
endtask

// ====================================================================
// A commit's clear in window order
// ====================================================================
// Each phase runs streams of its own through the order model, with a period
// of 1,024 ns and windows of 200 ns unless given. A waiting window holds an
// on-time frame stamped 10 ns before its close, whose outcome comes
// CommitLong after the close unless given. The streams are committed again
// in the gap after a close, and stopped in the gap after their last window.
localparam longint CommitPeriod = 1024;
localparam longint CommitWidth = 200;
localparam longint CommitLong = 1500;

// Starts a stream for the order model, its windows from 3 us on
task automatic commit_start(int stream, bit crit, int limit, longint period = CommitPeriod,
                            longint width = CommitWidth, longint start = -1);
  if (start < 0) start = engine + 3000;
  configure(stream, start, period, width, 1, crit, limit);
  order_break(stream, engine, engine, 1'b1);
  order_checked[stream]      = -1;
  order_commit_close[stream] = -1;
  order_stop_close[stream]   = -1;
endtask

// Window k of a stream in the order model, with the settings in force now:
// G holds a frame known good before the close, M no frame, and F or P a
// waiting frame that fails or turns good after_ns after the close
function automatic order_window commit_window(int stream, longint k, byte mark,
                                              longint after_ns = CommitLong);
  order_window w = new();
  w.stream      = stream;
  w.index       = k;
  w.close       = sched[stream].close_of(k);
  w.critical    = critical[stream];
  w.thresh      = thresh[stream];
  w.planned_end = w.close;
  unique case (mark)
    "G": begin
      w.fill = FillGood;
      open_frames(stream, k, k);
    end
    "M": w.fill = FillNone;
    default: begin
      w.fill = FillPending;
      w.frames.push_back(close_frame(stream, k, 10, stream % NumPorts, (mark == "F") ? OcFail :
                                     OcGood, after_ns + 10));
      w.planned_end = w.close + after_ns;
    end
  endcase
  order_windows[stream].push_back(w);
  return w;
endfunction

// Windows from k on, one mark each
function automatic void commit_windows(int stream, longint k, string marks);
  for (int i = 0; i < marks.len(); i++) void'(commit_window(stream, k + i, marks[i]));
endfunction

// Commits a stream again with its schedule and new settings, and enters the
// clear in the model at the write's response
task automatic commit_again(int stream, bit crit, int limit, output longint at);
  wd_sched sc = sched[stream];
  configure(stream, sc.start, sc.period, sc.width, 1, crit, limit);
  at = engine;
  order_break(stream, at, at, 1'b1);
  $display("stream %0d committed at %0d ns, critical %0d, threshold %0d", stream, at, crit, limit);
endtask

task automatic commit_stop(int stream);
  stop_stream(stream);
  order_break(stream, engine, engine, 1'b1);
endtask

// WD_STATUS against the model. The model must give the count that the
// phase names, which guards the model itself.
task automatic commit_status(string name, int stream, int named);
  logic   [31:0] word;
  longint        at = engine;
  int            want = order_count_at(stream, at);
  if (want != named) begin
    fail($sformatf("%s at %0d ns: the model counts %0d misses, the phase %0d", name, at, want,
                   named));
  end
  reg_read(stream_reg(stream, OffStatus), word);
  if (int'(word[15:8]) != want) begin
    fail($sformatf("%s at %0d ns: WD_STATUS 0x%08h, want %0d consecutive misses", name, at, word,
                   want));
    order_show(stream, at - 6000, at);
  end
endtask

// Alarms due in the model against the moments that the phase names
function automatic void commit_dues(string name, int stream, longint named[$]);
  longint at         [$];
  int     value      [$];
  longint alarm_at   [$];
  longint alarm_index[$];
  order_replay(stream, 64'h7FFF_FFFF_FFFF_FFFF, at, value, alarm_at, alarm_index);
  if (alarm_at != named) begin
    fail($sformatf("%s: the model has alarms due at %p ns, the phase at %p ns", name, alarm_at,
                   named));
  end
  foreach (alarm_at[i]) begin
    $display("%s: alarm due at %0d ns", name, alarm_at[i]);
    commit_named(name, stream, alarm_at[i]);
  end
endfunction

// A read of WD_ALARM that names the stream soon after an alarm's moment
function automatic void commit_named(string name, int stream, longint due);
  foreach (order_field_at[i]) begin
    if (order_field_at[i] >= due - 3 && order_field_at[i] <= due + OrderAlarmTolerance + 300 &&
        order_field[i] == stream) begin
      return;
    end
  end
  fail($sformatf("%s: no read of WD_ALARM named stream %0d after the alarm due at %0d ns", name,
                 stream, due));
endfunction

// One missing event per missing window of the model, carrying its close
function automatic void commit_events(int list[$]);
  foreach (list[i]) begin
    int s = list[i];
    int want = 0;
    foreach (order_windows[s][j]) begin
      order_window w = order_windows[s][j];
      int          got = missing_count(s, w.close);
      order_end(w);
      if (got != int'(w.missing)) begin
        fail($sformatf("stream %0d window %0d (close %0d): %0d missing events, want %0d", s,
                       w.index, w.close, got, w.missing));
      end
      want += int'(w.missing);
    end
    if (missing_events[s] != want) begin
      fail($sformatf("stream %0d: %0d missing events, want %0d", s, missing_events[s], want));
    end
  end
endfunction

// Case A, threshold 2: window 1 good, 2 empty, and 3 waits for a failure
// that comes after a commit with the same settings in the gap after its
// close. The run of 2 and 3 alarms at the failure, and the count starts
// from 0 at window 4, which is held behind 3.
task automatic commit_case_a(int stream, bit recommit);
  string       name = recommit ? "case A" : "case A without a commit";
  int          list   [$] = '{stream};
  longint      close;
  longint      at;
  order_window held;

  $display("phase: %s, stream %0d", name, stream);
  commit_start(stream, 1, 2);
  run_cycles(150);
  commit_windows(stream, 0, "GGM");
  held  = commit_window(stream, 3, "F");
  close = sched[stream].close_of(3);
  order_run(list, close + 150);
  commit_status(name, stream, 1);
  if (recommit) begin
    commit_again(stream, 1, 2, at);
    commit_status(name, stream, 1);
  end
  commit_windows(stream, 4, "GGG");
  order_run(list, sched[stream].close_of(4) + 150);
  commit_status(name, stream, 1);
  order_run(list, close + CommitLong + 150);
  commit_status(name, stream, 0);
  order_run(list, sched[stream].close_of(6) + 150);
  commit_status(name, stream, 0);
  commit_stop(stream);
  order_run(list, engine + 300);
  commit_dues(name, stream, '{held.frames[0].oc_ns});
endtask

// Case B, threshold 1: window 1 good, 2 waits for a good outcome that comes
// 600 ns after the close of 3, which is empty, and the stream is committed
// in the gap after that close. The run of window 3 alarms at the good
// outcome of window 2.
task automatic commit_case_b(int stream, bit recommit);
  string       name = recommit ? "case B" : "case B without a commit";
  int          list   [$] = '{stream};
  longint      close;
  longint      at;
  order_window held;

  $display("phase: %s, stream %0d", name, stream);
  commit_start(stream, 1, 1);
  run_cycles(150);
  commit_windows(stream, 0, "GG");
  held = commit_window(stream, 2, "P", CommitPeriod + 600);
  void'(commit_window(stream, 3, "M"));
  close = sched[stream].close_of(3);
  order_run(list, close + 150);
  commit_status(name, stream, 0);
  if (recommit) begin
    commit_again(stream, 1, 1, at);
    commit_status(name, stream, 0);
  end
  commit_windows(stream, 4, "GGG");
  order_run(list, close + 600 + 150);
  commit_status(name, stream, recommit ? 0 : 1);
  order_run(list, sched[stream].close_of(4) + 150);
  commit_status(name, stream, 0);
  order_run(list, sched[stream].close_of(6) + 150);
  commit_stop(stream);
  order_run(list, engine + 300);
  commit_dues(name, stream, '{held.frames[0].oc_ns});
endtask

task automatic commit_begin();
  order_watch = 1'b1;
  fork
    order_monitor();
  join_none
endtask

task automatic commit_end(int list[$]);
  order_watch = 1'b0;
  run_cycles(2);
  order_check(list, 1'b0);
  commit_events(list);
  finish_test(3000);
endtask

task automatic test_commit_order_cases();
  commit_begin();
  commit_case_a(1, 1'b1);
  commit_case_a(2, 1'b0);
  commit_case_b(3, 1'b1);
  commit_case_b(4, 1'b0);
  commit_end('{1, 2, 3, 4});
endtask

// Window 1 is empty and window 2 waits for a failure, under the old
// settings. The stream is committed with new ones in the gap after the close
// of window 2, and windows 3 and 4 are empty. Each run of two misses alarms
// only where its own settings give a threshold of 2 on a critical stream.
task automatic commit_config(string name, int stream, bit crit_old, int limit_old, bit crit_new,
                             int limit_new);
  int          list   [$] = '{stream};
  longint      close;
  longint      at;
  longint      named  [$];
  order_window held;

  $display("phase: %s, stream %0d, critical %0d and threshold %0d, then %0d and %0d", name,
           stream, crit_old, limit_old, crit_new, limit_new);
  commit_start(stream, crit_old, limit_old);
  run_cycles(150);
  commit_windows(stream, 0, "GM");
  held  = commit_window(stream, 2, "F");
  close = sched[stream].close_of(2);
  order_run(list, close + 150);
  commit_status(name, stream, 1);
  commit_again(stream, crit_new, limit_new, at);
  commit_status(name, stream, 1);
  commit_windows(stream, 3, "MMG");
  order_run(list, sched[stream].close_of(3) + 150);
  commit_status(name, stream, 1);
  order_run(list, close + CommitLong + 150);
  commit_status(name, stream, 1);
  order_run(list, sched[stream].close_of(4) + 150);
  commit_status(name, stream, 2);
  order_run(list, sched[stream].close_of(5) + 150);
  commit_status(name, stream, 0);
  commit_stop(stream);
  order_run(list, engine + 300);
  if (crit_old && limit_old == 2) named.push_back(held.frames[0].oc_ns);
  if (crit_new && limit_new == 2) named.push_back(sched_close(stream, 4));
  commit_dues(name, stream, named);
endtask

task automatic test_commit_order_config();
  commit_begin();
  commit_config("critical, then not critical", 5, 1, 2, 0, 2);
  commit_config("not critical, then critical", 6, 0, 2, 1, 2);
  commit_config("threshold 3, then 2", 7, 1, 3, 1, 2);
  commit_config("threshold 2, then 3", 8, 1, 2, 1, 3);
  commit_end('{5, 6, 7, 8});
endtask

// Threshold 2: window 1 empty and window 2 waiting for a failure, committed
// a given number of times in the gap after its close, then window 3 empty.
// The run of 1 and 2 alarms at the failure, and window 3 starts a new run.
task automatic commit_repeat_together(int stream, int commits);
  string       name = $sformatf("%0d commits with no window between", commits);
  int          list   [$] = '{stream};
  longint      close;
  longint      at;
  order_window held;

  $display("phase: %s, stream %0d", name, stream);
  commit_start(stream, 1, 2);
  run_cycles(150);
  commit_windows(stream, 0, "GM");
  held  = commit_window(stream, 2, "F");
  close = sched[stream].close_of(2);
  order_run(list, close + 150);
  commit_status(name, stream, 1);
  for (int i = 0; i < commits; i++) begin
    commit_again(stream, 1, 2, at);
    commit_status(name, stream, 1);
  end
  if (at + 300 > sched[stream].open_of(3)) fail($sformatf("%s: the commits reach window 3", name));
  commit_windows(stream, 3, "MGG");
  order_run(list, sched[stream].close_of(3) + 150);
  commit_status(name, stream, 1);
  order_run(list, close + CommitLong + 150);
  commit_status(name, stream, 1);
  order_run(list, sched[stream].close_of(4) + 150);
  commit_status(name, stream, 0);
  order_run(list, sched[stream].close_of(5) + 150);
  commit_stop(stream);
  order_run(list, engine + 300);
  commit_dues(name, stream, '{held.frames[0].oc_ns});
endtask

// Threshold 2: window 2 waits for a failure across two commits, the first
// after its close and the second after the close of window 3, which is
// empty. Window 3 counts after the first clear and before the second, so
// the empty windows 4 and 5 form a run of their own.
task automatic commit_repeat_between(int stream);
  string       name = "two commits with a window between";
  int          list   [$] = '{stream};
  longint      close;
  longint      at;
  order_window held;

  $display("phase: %s, stream %0d", name, stream);
  commit_start(stream, 1, 2);
  run_cycles(150);
  commit_windows(stream, 0, "GM");
  held  = commit_window(stream, 2, "F");
  close = sched[stream].close_of(2);
  order_run(list, close + 150);
  commit_status(name, stream, 1);
  commit_again(stream, 1, 2, at);
  commit_status(name, stream, 1);
  void'(commit_window(stream, 3, "M"));
  order_run(list, sched[stream].close_of(3) + 150);
  commit_status(name, stream, 1);
  commit_again(stream, 1, 2, at);
  commit_status(name, stream, 1);
  if (at + 100 > close + CommitLong) begin
    fail($sformatf("%s: the failure came before the commit", name));
  end
  commit_windows(stream, 4, "MMG");
  order_run(list, close + CommitLong + 150);
  commit_status(name, stream, 0);
  order_run(list, sched[stream].close_of(4) + 150);
  commit_status(name, stream, 1);
  order_run(list, sched[stream].close_of(5) + 150);
  commit_status(name, stream, 2);
  order_run(list, sched[stream].close_of(6) + 150);
  commit_status(name, stream, 0);
  commit_stop(stream);
  order_run(list, engine + 300);
  commit_dues(name, stream, '{held.frames[0].oc_ns, sched_close(stream, 5)});
endtask

// Threshold 1: window 2 waits for a good outcome across two commits with the
// empty window 3 between them. The run of window 3 follows the first commit,
// so it alarms at its close while window 2 still waits.
task automatic commit_repeat_run_between(int stream);
  string  name = "a run between two commits, ahead of a waiting window";
  int     list [$] = '{stream};
  longint close;
  longint at;

  $display("phase: %s, stream %0d", name, stream);
  commit_start(stream, 1, 1);
  run_cycles(150);
  commit_windows(stream, 0, "GG");
  void'(commit_window(stream, 2, "P"));
  close = sched[stream].close_of(2);
  order_run(list, close + 150);
  commit_status(name, stream, 0);
  commit_again(stream, 1, 1, at);
  commit_status(name, stream, 0);
  void'(commit_window(stream, 3, "M"));
  order_run(list, sched[stream].close_of(3) + 150);
  commit_status(name, stream, 0);
  commit_again(stream, 1, 1, at);
  commit_status(name, stream, 0);
  commit_windows(stream, 4, "GG");
  order_run(list, close + CommitLong + 150);
  commit_status(name, stream, 0);
  order_run(list, sched[stream].close_of(5) + 150);
  commit_status(name, stream, 0);
  commit_stop(stream);
  order_run(list, engine + 300);
  commit_dues(name, stream, '{sched_close(stream, 3)});
endtask

// Eight more streams than the store has records close a window at one
// instant, from stream 16 on, each with a frame that turns good 1.5 us
// later, so the re-arms of the last wait for records. The stream under test
// closes 30 ns later, with window 1 empty and window 2 waiting for a failure
// 1,850 ns after its close, and is committed while its re-arm waits. Window
// 2 still moves into the store and completes the run.
task automatic commit_repeat_store(int stream);
  string       name = "a commit while the re-arm waits for a record";
  int          list   [$] = '{stream};
  int          fillers = int'(sl_wd_pkg::KeptEntries) + 8;
  longint      base = engine + 5000;
  longint      close;
  longint      at;
  longint      low_before = kept_low_cycles;
  order_window held;

  $display("phase: %s, stream %0d behind %0d streams", name, stream, fillers);
  if (16 + fillers > stream) fail($sformatf("%s: too few streams for the fillers", name));
  for (int s = 16; s < 16 + fillers; s++) configure(s, base, 10_000, 2000);
  commit_start(stream, 1, 2, 10_000, 2000, base + 30);
  run_cycles(150);
  for (int s = 16; s < 16 + fillers; s++) begin
    void'(close_frame(s, 2, 30 + 70 * ((s - 16) / NumPorts), s % NumPorts, OcGood, 1500));
  end
  commit_windows(stream, 0, "GM");
  held  = commit_window(stream, 2, "F", 1850);
  close = sched[stream].close_of(2);
  order_run(list, close + 150);
  commit_status(name, stream, 1);
  if (!u_dut.u_streams.svc_rearm_q[stream]) begin
    fail($sformatf("%s: the re-arm of stream %0d was not waiting at the commit", name, stream));
  end
  commit_again(stream, 1, 2, at);
  commit_status(name, stream, 1);
  $display("cycles in which a re-arm waited for records: %0d", kept_low_cycles - low_before);
  if (kept_low_cycles == low_before) fail($sformatf("%s: no re-arm waited for records", name));
  commit_windows(stream, 3, "GMG");
  order_run(list, close + 1850 + 150);
  commit_status(name, stream, 0);
  for (int s = 16; s < 16 + fillers; s++) begin
    if (missing_count(s, sched[s].close_of(2)) != 0) begin
      fail($sformatf("%s: window of stream %0d reported missing", name, s));
    end
    stop_stream(s);
  end
  order_run(list, sched[stream].close_of(3) + 150);
  commit_status(name, stream, 0);
  order_run(list, sched[stream].close_of(4) + 150);
  commit_status(name, stream, 1);
  order_run(list, sched[stream].close_of(5) + 150);
  commit_status(name, stream, 0);
  commit_stop(stream);
  order_run(list, engine + 300);
  commit_dues(name, stream, '{held.frames[0].oc_ns});
endtask

// A stream with three misses and nothing waiting reads 0 right after the
// write's response of a commit, and again after it is stopped
task automatic commit_repeat_idle(int stream);
  string  name = "a commit of an idle stream";
  int     list [$] = '{stream};
  longint at;
  longint none [$];

  $display("phase: %s, stream %0d", name, stream);
  commit_start(stream, 0, 0);
  run_cycles(150);
  commit_windows(stream, 0, "GMMM");
  order_run(list, sched[stream].close_of(3) + 300);
  commit_status(name, stream, 3);
  commit_again(stream, 0, 0, at);
  commit_status(name, stream, 0);
  commit_windows(stream, 4, "MM");
  order_run(list, sched[stream].close_of(4) + 150);
  commit_status(name, stream, 1);
  order_run(list, sched[stream].close_of(5) + 300);
  commit_status(name, stream, 2);
  commit_stop(stream);
  commit_status(name, stream, 0);
  order_run(list, engine + 300);
  commit_dues(name, stream, none);
endtask

task automatic test_commit_order_repeat();
  commit_begin();
  commit_repeat_together(9, 2);
  commit_repeat_together(10, 3);
  commit_repeat_between(11);
  commit_repeat_run_between(12);
  commit_repeat_idle(13);
  commit_repeat_store(NumStreams - 1);
  commit_end('{9, 10, 11, 12, 13, NumStreams - 1});
endtask

// ====================================================================
// A commit swept across a close
// ====================================================================
// Each run starts a stream of its own at S, with a period of 1,024 ns and
// windows of 200 ns, and commits it again with one write of WD_CTRL_S at a
// chosen core cycle. Runs start 600 ns apart and share a pool of streams.
// The kinds of run are given by their windows, window 1 being the one the
// commit is swept across:
//   M  threshold 2, windows 0 and 1 empty
//   G  threshold 1, windows 0 and 1 good
//   F  threshold 1, window 0 good, window 1 with a frame stamped 10 ns
//      before its close that fails 1,500 ns after the close
//   P  as F, but the frame turns good
//   S  threshold 2, window 0 waits in the store for a failure 1,550 ns
//      after its close, window 1 empty
//   C  as S, committed twice, the second write 0 to 7 cycles after the
//      first one's response, first not critical with threshold 0, then
//      critical with threshold 1
//   O  threshold 2, window 0 empty, window 1 fails 250 ns after its close,
//      and the commit is swept across that outcome
//   Q  as O, but window 1 turns good
//   E  as O, but window 0 waits for a failure 1,800 ns after its close,
//      and committed twice as C is, the second time not critical with
//      threshold 3, so that both windows must be judged by their own
//      settings
//   W  as M, while the streams 1 to SweepFillers, which are lower and so
//      picked first, close a good window in the same instant as window 1,
//      so that its re-arm waits behind theirs
// Windows 2 and 3 follow the commit, window 2 empty. The commit's write is
// started at one core cycle after another, from 2.5 ns after the close of
// window 1 (kinds M to C) or 20 ns before the outcome of window 1 (O, Q, E),
// over SweepSteps cycles. WD_STATUS is read at quiet points, and the
// events, flags, alarms and stop requests are held against the order model.
//
// The model cannot know from the outside in which cycle the close of window
// 1 is declared. It lies between CloseDelay after the close and SweepSlack
// after the latest verdict of a record counted before then. Where the span
// of the commit's write, from its request to a cycle after its response,
// meets that interval, the run may count window 1 ahead of the clear or
// drop it, and both results are accepted, but each run must match one of
// them in every check. Everywhere else only one result is accepted.
localparam int SweepSteps = 60;
localparam int SweepKinds = 10;
localparam longint SweepSpacing = 600;
localparam longint SweepLead = 2200;
localparam longint SweepSlack = 20;
localparam longint SweepWindow = 250;
localparam int SweepCountLag = 20;
localparam int SweepPool = 24;
localparam int SweepFirst = 33;
localparam int SweepFillers = 12;
localparam string SweepKindNames = "MGFPSCOQEW";

// Places in the service engine where some commit must find its stream
localparam string SweepCover[16] = '{
    "direct clear", "re-arm waiting", "re-arm in the pick", "re-arm in stage 0",
    "re-arm in stage 1", "re-arm in stage 2", "re-arm in stage 3", "re-arm in stage 4",
    "record being linked", "clear in the pick", "clear in stage 0", "clear in stage 2",
    "clear in stage 4", "failed record in the pick", "good record in the pick",
    "failed record in stage 4"
};

byte     sweep_kind    [$];
int      sweep_stream  [$];
int      sweep_step    [$];
longint  sweep_start   [$];
longint  sweep_close   [$];
longint  sweep_commit  [$];
int      sweep_state   [$];
longint  sweep_begin   [$];
longint  sweep_end     [$];
longint  sweep_req     [$];
longint  sweep_rsp     [$];
order_window sweep_target[$];
longint  sweep_read_from[int][$];
longint  sweep_read_to [int][$];
longint  sweep_read_at [int][$];
int      sweep_read_got[int][$];
wd_frame sweep_frames  [$];
longint  sweep_count_ns[$];
int      sweep_runs_of [SweepKinds][3];
int      sweep_both;
int      sweep_seen    [string];

function automatic longint sweep_cycle_ns(longint cycle);
  return (now >>> 16) - (cyc - cycle) * 5 / 2;
endfunction

// A frame with fixed lags, kept for the bound of the close's declaration
function automatic wd_frame sweep_frame(int stream, int port, longint stamp_ns, oc_kind_e kind,
                                        longint oc_ns, int judge_lag);
  wd_frame f = make_frame(stream, port, ns(stamp_ns));
  f.outcome = kind;
  if (oc_ns >= 0) f.oc_cycle = cycle_of(oc_ns);
  send(f, SweepCountLag, judge_lag);
  sweep_frames.push_back(f);
  sweep_count_ns.push_back(stamp_ns + SweepCountLag);
  return f;
endfunction

// Window k of a run in the order model, not yet listed: G holds a frame
// known good well before the close, M none, F or P a frame stamped 10 ns
// before the close that fails or turns good after_ns after it
function automatic order_window sweep_window(int run, longint k, byte mark, longint after_ns = 0);
  int          s = sweep_stream[run];
  int          port = run % NumPorts;
  order_window w = new();
  w.stream      = s;
  w.index       = k;
  w.close       = sched[s].close_of(k);
  w.critical    = critical[s];
  w.thresh      = thresh[s];
  w.planned_end = w.close;
  unique case (mark)
    "G": begin
      w.fill = FillGood;
      void'(sweep_frame(s, port, sched[s].open_of(k) + 10, OcGood, sched[s].open_of(k) + 80, 40));
    end
    "M": w.fill = FillNone;
    default: begin
      w.fill = FillPending;
      w.frames.push_back(sweep_frame(s, port, w.close - 10, (mark == "F") ? OcFail : OcGood,
                                     w.close + after_ns, 60));
      w.planned_end = w.close + after_ns;
    end
  endcase
  return w;
endfunction

// Lists window w of its stream in close order, or takes it off the list
function automatic void sweep_list(order_window w, bit listed);
  int s = w.stream;
  foreach (order_windows[s][i]) begin
    if (order_windows[s][i] == w) begin
      order_windows[s].delete(i);
      break;
    end
  end
  if (!listed) return;
  for (int i = 0; i <= order_windows[s].size(); i++) begin
    if (i == order_windows[s].size() || order_windows[s][i].close > w.close) begin
      order_windows[s].insert(i, w);
      break;
    end
  end
endfunction

function automatic void sweep_quiet(int r, longint from_ns, longint span_ns);
  sweep_read_from[r].push_back(from_ns);
  sweep_read_to[r].push_back(from_ns + span_ns);
endfunction

// Starts run r: its stream, windows 0 and 1, and the times of its reads
task automatic sweep_configure(int r);
  int     s = sweep_stream[r];
  byte    kind = sweep_kind[r];
  longint c1;
  bit     crit = 1'b1;
  int     limit = (kind == "G" || kind == "F" || kind == "P") ? 1 : 2;

  configure(s, sweep_start[r], CommitPeriod, CommitWidth, 1, crit, limit);
  order_break(s, engine, engine, 1'b1);
  sweep_begin[r] = engine;
  c1 = sched[s].close_of(1);
  sweep_close[r] = c1;
  unique case (kind)
    "M", "W": begin
      order_windows[s].push_back(sweep_window(r, 0, "M"));
      sweep_target[r] = sweep_window(r, 1, "M");
    end
    "G": begin
      order_windows[s].push_back(sweep_window(r, 0, "G"));
      sweep_target[r] = sweep_window(r, 1, "G");
    end
    "F", "P": begin
      order_windows[s].push_back(sweep_window(r, 0, "G"));
      sweep_target[r] = sweep_window(r, 1, kind, 1500);
    end
    "S", "C": begin
      order_windows[s].push_back(sweep_window(r, 0, "F", 1550));
      sweep_target[r] = sweep_window(r, 1, "M");
    end
    default: begin
      order_windows[s].push_back((kind == "E") ? sweep_window(r, 0, "F", 1800) :
                                                 sweep_window(r, 0, "M"));
      sweep_target[r] = sweep_window(r, 1, (kind == "Q") ? "P" : "F", 250);
    end
  endcase
  sweep_list(sweep_target[r], 1'b1);
  if (kind == "O" || kind == "Q" || kind == "E") begin
    sweep_commit[r] = cycle_of(c1 + 250) - 8 + sweep_step[r];
  end else begin
    sweep_commit[r] = cycle_of(c1) + 1 + sweep_step[r];
  end

  // Quiet points: after the commit's service, after the close of window 2,
  // after the outcome of window 1 and after the close of window 3
  if (kind == "S" || kind == "C") begin
    sweep_quiet(r, c1 + 330, 150);
    sweep_quiet(r, c1 + 750, SweepWindow);
  end else if (kind == "E") begin
    sweep_quiet(r, c1 + 900, 100);
  end else if (kind == "O" || kind == "Q") begin
    sweep_quiet(r, c1 + 600, SweepWindow);
  end else begin
    sweep_quiet(r, c1 + 450, SweepWindow);
  end
  sweep_quiet(r, c1 + 1180, SweepWindow);
  sweep_quiet(r, c1 + 1700, SweepWindow);
  sweep_quiet(r, c1 + 2210, SweepWindow);
  sweep_state[r] = 1;
endtask

// The commit of run r at its cycle, with the clear behind window 1 in the
// model, then the windows of the new settings
task automatic sweep_commit_run(int r);
  int      s = sweep_stream[r];
  byte     kind = sweep_kind[r];
  longint  c1 = sweep_close[r];
  bit      twice = kind == "C" || kind == "E";
  bit      crit = twice ? 1'b0 : critical[s];
  int      limit = twice ? 0 : thresh[s];

  if (cyc + 1 > sweep_commit[r]) begin
    fail($sformatf("sweep run %0d: commit placed %0d cycles late", r, cyc + 1 - sweep_commit[r]));
  end
  sweep_req[r] = engine;
  sweep_recommit(s, crit, limit);
  sweep_rsp[r] = engine;
  order_break(s, engine, c1 + 1, 1'b1);
  if (twice) begin
    run_cycles(sweep_step[r] % 8);
    if (kind == "E") sweep_recommit(s, 1'b0, 3);
    else sweep_recommit(s, 1'b1, 1);
    order_break(s, engine, c1 + 1, 1'b1);
  end
  order_windows[s].push_back(sweep_window(r, 2, "M"));
  order_windows[s].push_back(sweep_window(r, 3, (kind == "S" || kind == "O" || kind == "Q" ||
                                                 kind == "E") ? "M" : "G"));
  sweep_state[r] = 2;
endtask

// One write of WD_CTRL_S with the schedule in force, kept as configure does
task automatic sweep_recommit(int stream, bit crit, int limit);
  wd_sched sc = sched[stream];
  sc.valid_to = engine;
  reg_write(stream_reg(stream, OffCtrlS), {16'h0, 8'(limit), 6'h0, crit, 1'b1});
  critical[stream] = crit;
  thresh[stream] = limit;
  sched[stream] = new(sc.start, sc.period, sc.width);
  sched[stream].arm_at(engine, 1'b0);
  sched[stream].valid_from = engine;
  history[stream].push_back(sched[stream]);
  arm_busy_until = ((arm_busy_until > cyc) ? arm_busy_until : cyc) + 100;
  settle_until[stream] = arm_busy_until + 20;
  sched[stream].armed_by = engine + (settle_until[stream] - cyc) * 5 / 2 + 100;
endtask

// Latest time by which the close of window 1 of run r is declared: the
// close delay, or the verdict of the last record counted before it ends
function automatic longint sweep_declared(int r);
  longint gate = sweep_close[r] + CloseDelay;
  longint last = gate;
  foreach (sweep_frames[i]) begin
    wd_frame f = sweep_frames[i];
    longint  judged;
    if (sweep_count_ns[i] > gate + 3 || !f.judged) continue;
    judged = sweep_cycle_ns(f.judge_cycle) + Latency * 5 / 2;
    if (judged > last) last = judged;
  end
  return last + SweepSlack;
endfunction

// Whether run r's results match the model with window 1 counted or dropped
function automatic bit sweep_match(int r, bit counted, bit report);
  int     s = sweep_stream[r];
  longint at         [$];
  int     value      [$];
  longint alarm_at   [$];
  longint alarm_index[$];
  longint due        [$];
  int     stops = 0;
  bit     ok = 1'b1;
  int     want;
  int     got;
  string  name;

  name = $sformatf("sweep run %0d (kind %c, step %0d, stream %0d, window 1 %s)", r, sweep_kind[r],
                   sweep_step[r], s, counted ? "counted" : "dropped");
  sweep_list(sweep_target[r], counted);

  order_end(sweep_target[r]);
  want = counted ? int'(sweep_target[r].missing) : 0;
  got  = missing_count(s, sweep_close[r]);
  if (got != want) begin
    ok = 1'b0;
    if (report) fail($sformatf("%s: %0d missing events for window 1, want %0d", name, got, want));
  end

  foreach (sweep_read_at[r][i]) begin
    want = order_count_at(s, sweep_read_at[r][i]);
    if (sweep_read_got[r][i] != want) begin
      ok = 1'b0;
      if (report) begin
        fail($sformatf("%s: WD_STATUS at %0d ns counts %0d misses, want %0d", name,
                       sweep_read_at[r][i], sweep_read_got[r][i], want));
      end
    end
  end

  order_replay(s, 64'h7FFF_FFFF_FFFF_FFFF, at, value, alarm_at, alarm_index);
  foreach (alarm_at[i]) begin
    if (alarm_at[i] >= sweep_begin[r] && alarm_at[i] <= sweep_end[r]) due.push_back(alarm_at[i]);
  end
  foreach (order_stop_at[j]) begin
    if (order_stop_stream[j] == s && order_stop_at[j] >= sweep_begin[r] &&
        order_stop_at[j] <= sweep_end[r] + OrderAlarmTolerance) begin
      bit found = 1'b0;
      stops++;
      foreach (due[d]) begin
        if (order_stop_at[j] >= due[d] - 3 &&
            order_stop_at[j] <= due[d] + OrderAlarmTolerance) begin
          found = 1'b1;
        end
      end
      if (!found) begin
        ok = 1'b0;
        if (report) fail($sformatf("%s: stop request at %0d ns, none due", name, order_stop_at[j]));
      end
    end
  end
  if (stops != due.size()) begin
    ok = 1'b0;
    if (report) fail($sformatf("%s: %0d stop requests, alarms due at %p ns", name, stops, due));
  end
  return ok;
endfunction

// Settles run r on the result it matches, or fails it
function automatic void sweep_resolve(int r);
  longint declared = sweep_declared(r);
  longint lo = sweep_close[r] + CloseDelay;
  bit     ambiguous = !(sweep_rsp[r] + 3 < lo || sweep_req[r] > declared);
  bit     after = sweep_req[r] > declared;
  bit     fit  [2];
  int     kind = 0;

  while (SweepKindNames[kind] != sweep_kind[r]) kind++;
  fit[0] = sweep_match(r, 1'b0, 1'b0);
  fit[1] = sweep_match(r, 1'b1, 1'b0);
  if (ambiguous) begin
    sweep_runs_of[kind][2]++;
    if (fit[0] && fit[1]) sweep_both++;
    if (fit[1]) void'(sweep_match(r, 1'b1, 1'b0));
    else if (fit[0]) void'(sweep_match(r, 1'b0, 1'b0));
    else begin
      $display("sweep run %0d: commit %0d to %0d ns, close %0d, declared by %0d ns, either", r,
               sweep_req[r], sweep_rsp[r], sweep_close[r], declared);
      void'(sweep_match(r, 1'b1, 1'b1));
      void'(sweep_match(r, 1'b0, 1'b1));
      order_show(sweep_stream[r], sweep_begin[r], sweep_end[r]);
    end
  end else begin
    sweep_runs_of[kind][after]++;
    if (!fit[after]) begin
      $display("sweep run %0d: commit %0d to %0d ns, close %0d, declared by %0d ns", r,
               sweep_req[r], sweep_rsp[r], sweep_close[r], declared);
      void'(sweep_match(r, after, 1'b1));
      order_show(sweep_stream[r], sweep_begin[r], sweep_end[r]);
    end else begin
      void'(sweep_match(r, after, 1'b0));
    end
  end
  sweep_state[r] = 4;
endfunction

// Where a commit of a swept stream finds the stream in the service engine,
// counted for the cover report of the test
task automatic sweep_cover();
  while (order_watch) begin
    @(posedge clk);
    if (u_dut.clear_valid && u_dut.clear_stream >= SweepFirst &&
        u_dut.clear_stream < SweepFirst + SweepPool) begin
      int s = int'(u_dut.clear_stream);
      if (u_dut.u_service.direct) sweep_seen["direct clear"]++;
      if (u_dut.u_service.svc_rearm_i[s] && !u_dut.u_service.busy_q[s]) begin
        sweep_seen["re-arm waiting"]++;
      end
      if (u_dut.u_service.clear_req_q[s] && !u_dut.u_service.busy_q[s]) begin
        sweep_seen["clear owed"]++;
      end
      if (u_dut.u_service.pick_valid_q && u_dut.u_service.pick_stream_q == s) begin
        sweep_seen[{sweep_op(int'(u_dut.u_service.pick_op_q)), " in the pick"}]++;
      end
      for (int i = 0; i < 5; i++) begin
        if (u_dut.u_service.stage_valid[i] && u_dut.u_service.stage_stream[i] == s) begin
          sweep_seen[$sformatf("%s in stage %0d", sweep_op(int'(u_dut.u_service.op_q[i])), i)]++;
        end
      end
      if (u_dut.u_service.alloc_valid_i && u_dut.u_service.alloc_stream_i == s) begin
        sweep_seen["record being linked"]++;
      end
    end
  end
endtask

function automatic string sweep_op(int op);
  unique case (op)
    0: return "failed record";
    1: return "good record";
    2: return "re-arm";
    default: return "clear";
  endcase
endfunction

// Whether a commit of a run is due within a time
function automatic bit sweep_commit_near(int first, longint within_ns);
  for (int r = first; r < sweep_kind.size() && sweep_start[r] - SweepLead - 400 <= engine;
       r++) begin
    if (sweep_state[r] == 1 && (sweep_commit[r] - cyc) * 5 / 2 < within_ns) return 1'b1;
  end
  return 1'b0;
endfunction

task automatic test_commit_sweep();
  int          runs = SweepKinds * SweepSteps;
  int          first = 0;
  int          list   [$];
  logic [31:0] word;
  longint      base;
  longint      fill_open;

  commit_begin();
  fork
    sweep_cover();
  join_none
  base = engine + SweepLead + 400;
  for (int r = 0; r < runs; r++) begin
    sweep_kind.push_back(byte'(SweepKindNames[r % SweepKinds]));
    sweep_step.push_back(r / SweepKinds);
    sweep_stream.push_back(SweepFirst + r % SweepPool);
    sweep_start.push_back(base + longint'(r) * SweepSpacing);
    sweep_close.push_back(0);
    sweep_commit.push_back(0);
    sweep_state.push_back(0);
    sweep_begin.push_back(0);
    sweep_end.push_back(0);
    sweep_req.push_back(0);
    sweep_rsp.push_back(0);
    sweep_target.push_back(null);
  end
  for (int s = SweepFirst; s < SweepFirst + SweepPool; s++) begin
    list.push_back(s);
    order_checked[s] = -1;
  end
  $display("sweep: %0d runs over %0d streams, %0d cycles each", runs, SweepPool, SweepSteps);

  // The fillers' period is the distance between runs of kind W, and their
  // windows close with window 1 of each
  for (int s = 1; s <= SweepFillers; s++) begin
    configure(s, sweep_start[SweepKinds - 1] + CommitPeriod, SweepKinds * SweepSpacing,
              CommitWidth);
  end
  fill_open = sweep_start[SweepKinds - 1] + CommitPeriod;

  while (first < runs) begin
    bit acted = 1'b0;

    // Good frames of the fillers, a window ahead
    while (fill_open < engine + 400) begin
      for (int s = 1; s <= SweepFillers; s++) begin
        void'(sweep_frame(s, s % NumPorts, fill_open + 10, OcGood, fill_open + 80, 40));
      end
      fill_open += SweepKinds * SweepSpacing;
    end

    // A commit at its cycle comes first
    for (int r = first; r < runs && sweep_start[r] - SweepLead - 400 <= engine; r++) begin
      if (sweep_state[r] == 1 && sweep_commit[r] <= cyc + 1) begin
        sweep_commit_run(r);
        acted = 1'b1;
        break;
      end
    end
    if (acted) continue;

    // Other accesses keep clear of the commits
    if (!sweep_commit_near(first, 100)) begin
      if (alarm) begin
        reg_read(AddrAlarm, word);
        order_field_at.push_back(engine);
        order_field.push_back(word[0] ? int'(word[31:16]) : -1);
        reg_write(AddrAlarm, 32'h1);
        continue;
      end
      for (int r = first; r < runs && sweep_start[r] - SweepLead - 400 <= engine; r++) begin
        int s = sweep_stream[r];
        if (sweep_state[r] == 0 && engine >= sweep_start[r] - SweepLead) begin
          if (engine > sweep_start[r] - SweepLead + 400 || stream_on[s]) begin
            fail($sformatf("sweep run %0d: stream %0d not free to start at %0d ns", r, s, engine));
          end
          sweep_configure(r);
          acted = 1'b1;
        end else if (sweep_state[r] == 2 && sweep_read_from[r].size() > 0 &&
                     engine >= sweep_read_from[r][0]) begin
          if (engine > sweep_read_to[r][0]) begin
            fail($sformatf("sweep run %0d: WD_STATUS read at %0d ns, wanted by %0d ns", r, engine,
                           sweep_read_to[r][0]));
          end
          void'(sweep_read_from[r].pop_front());
          void'(sweep_read_to[r].pop_front());
          reg_read(stream_reg(s, OffStatus), word);
          sweep_read_at[r].push_back(engine);
          sweep_read_got[r].push_back(int'(word[15:8]));
          acted = 1'b1;
        end else if (sweep_state[r] == 2 && sweep_read_from[r].size() == 0 &&
                     engine >= sweep_close[r] + 2520) begin
          commit_stop(s);
          sweep_end[r] = engine;
          sweep_state[r] = 3;
          acted = 1'b1;
        end
        if (acted) break;
      end
      if (acted) continue;
    end

    // Runs settle once their alarms and flags are in
    for (int r = first; r < runs && sweep_state[r] >= 3; r++) begin
      if (sweep_state[r] == 3 && engine > sweep_end[r] + 2 * OrderAlarmTolerance) sweep_resolve(r);
    end
    while (first < runs && sweep_state[first] == 4) first++;
    run_cycles(1);
  end

  for (int k = 0; k < SweepKinds; k++) begin
    $display("sweep kind %c: %0d runs dropped window 1, %0d counted it, %0d either", SweepKindNames[
             k], sweep_runs_of[k][0], sweep_runs_of[k][1], sweep_runs_of[k][2]);
  end
  $display("sweep: %0d runs where either result fits the checks", sweep_both);
  foreach (sweep_seen[k]) $display("sweep: commits with %s: %0d", k, sweep_seen[k]);
  foreach (SweepCover[i]) begin
    if (!sweep_seen.exists(SweepCover[i])) begin
      fail($sformatf("sweep: no commit with %s", SweepCover[i]));
    end
  end
  commit_end(list);
endtask

// ====================================================================// Dispatch
// ====================================================================
task automatic run_test(string name);
  case (name)
    "regs":           test_regs();
    "edges":          test_edges();
    "burst32":        test_burst(32, 1'b0);
    "burst64":        test_burst(64, 1'b0);
    "burst32_spread": test_burst(32, 1'b1);
    "burst64_spread": test_burst(64, 1'b1);
    "short_period":   test_short_period();
    "late_load":      test_late_load();
    "rearm_load":     test_rearm_load();
    "alarm":          test_alarm();
    "replicas":       test_replicas();
    "count_ahead":    test_count_ahead();
    "port_reset":     test_port_reset();
    "steps":          test_steps();
    "steps_carry":    test_steps_carry();
    "step_open":      test_step_open();
    "evlog":          test_evlog();
    "counter_race":   test_counter_race();
    "random":         test_random();
    "same_cycle":     test_same_cycle();
    "pending":        test_pending();
    "miss_order":     test_miss_order();
    "pending_moves":  test_pending_moves();
    // Two closed windows waiting together
    "miss_order_two": test_miss_order_two();
    // Window order across a step, and the alarm of a held run
    "miss_order_step":  test_miss_order_step();
    "miss_order_alarm": test_miss_order_alarm();
    "miss_order_random": test_miss_order_random();
    "miss_order_three": test_miss_order_three();
    "miss_order_summary": test_miss_order_summary();
    // A commit's clear in window order
    "commit_order_cases":  test_commit_order_cases();
    "commit_order_config": test_commit_order_config();
    "commit_order_repeat": test_commit_order_repeat();
    "commit_sweep":        test_commit_sweep();
    default:          fail($sformatf("unknown test '%s'", name));
  endcase
endtask
