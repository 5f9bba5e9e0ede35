// =============================================================================
// tb_tx_mac_tests.svh: egress MAC test sequences
// =============================================================================

  task automatic test_sweep();
    gap_reset_stats();
    for (int len = 60; len <= 1528; len++) send_frame((len / 3) % 2, len, len % 3);
    wait_drain();
    check_line_rate("sweep");
    if (mon_lane_count[0] == 0 || mon_lane_count[1] == 0) fail("a start lane was never used");
  endtask

  task automatic test_short();
    gap_reset_stats();
    for (int mode = 0; mode < 3; mode++) begin
      for (int len = 20; len <= 75; len++) send_frame(len % 2, len, mode);
    end
    wait_drain();
    check_line_rate("short and padded");
  endtask

  task automatic test_line_rate();
    int  n = 400;
    real rate;
    real want;
    gap_reset_stats();
    for (int i = 0; i < n; i++) send_frame(0, 60, ModeNone);
    wait_drain();
    check_line_rate("64-byte frames");
    if (mon_last_start - mon_first_start != 84 * (n - 1)) begin
      fail($sformatf(
           "%0d starts span %0d bytes, want %0d", n, mon_last_start - mon_first_start, 84 * (n - 1)
           ));
    end
    rate = real'(n - 1) / (real'(mon_last_start - mon_first_start) / 8.0 * 6.4e-9);
    want = 10.0e9 / (84.0 * 8.0);
    $display("64-byte frame rate %0.1f frames/s, theoretical %0.1f", rate, want);
    if (rate < want * 0.999999 || rate > want * 1.000001) fail("frame rate is not line rate");
  endtask

  task automatic test_errors();
    int frames;
    gap_reset_stats();
    underruns_expected = 0;
    underruns_seen = 0;
    for (int r = 0; r < 6; r++) begin
      int mode = r % 3;
      send_frame(0, 200, mode);
      send_frame(0, 300, mode, ErrUnderrun, 2, 60);
      send_frame(0, 100, mode);
      send_frame(1, 250, mode, ErrUnderrun, 3, 80);
      send_frame(0, 160, mode, ErrAbortMid, 2);
      send_frame(1, 97, mode, ErrAbortLast, 3);
      send_frame(0, 130, mode, ErrAbortFirst);
      send_frame(1, 61, mode);
    end
    frames = next_id;
    wait_drain();
    if (underruns_seen != underruns_expected) begin
      fail($sformatf("%0d underrun pulses, want %0d", underruns_seen, underruns_expected));
    end
    $display("errors: %0d frames on the wire, %0d underruns", mon_frames, underruns_seen);
  endtask

  task automatic test_priority();
    gap_reset_stats();
    for (int i = 0; i < 8; i++) send_frame(1, 60 + i, ModeNone);
    for (int i = 0; i < 8; i++) send_frame(0, 60 + i, ModeTag);
    wait_drain();
    for (int i = 0; i < src_seq.size(); i++) begin
      if (src_seq[i] != (i < 8 ? 0 : 1)) fail("preemptable frame sent ahead of an express frame");
    end
    if (src_seq.size() != 16) fail("priority: frames missing");
  endtask

  // Stops go ahead of every frame not yet started. A stop needs three words in
  // its crossing to start, so the others are queued once it has them.
  task automatic test_estop();
    int first = next_id;
    gap_reset_stats();
    for (int i = 0; i < 4; i++) send_frame(SrcEstop, 40 + 17 * i, ModeNone);
    do @(posedge clk); while (stop_pushed[first] < StopStartWords);
    for (int i = 0; i < 4; i++) send_frame(1, 100 + i, ModeNone);
    for (int i = 0; i < 4; i++) send_frame(0, 90 + i, ModeNone);
    wait_drain();
    for (int i = 0; i < src_seq.size(); i++) begin
      if (i < 4 && src_seq[i] != SrcEstop) fail("estop frame not sent first");
    end
  endtask

  task automatic test_reset();
    trunc_ok   = 1;
    abandon_ok = 1;
    for (int r = 0; r < 6; r++) begin
      for (int i = 0; i < 6; i++) send_frame(i % 2, 200 + 37 * i, i % 3);
      // assert reset part way into a frame
      do @(negedge clk); while (!mon_in_frame);
      repeat (r * 3) @(negedge clk);
      #1;
      rst_n = 1'b0;
      flush_req = 1'b1;
      #0.1;
      if (txd != {8{XgmiiIdle}} || txc != 8'hFF) fail("output not idle at once in reset");
      for (int s = 0; s < NumSources; s++) expect_q[s].delete();
      @(posedge clk);
      #0.1;
      flush_req = 1'b0;
      // a frame waits at the FIFO head while the port is still in reset
      send_frame(r % 2, 64 + r, r % 3);
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      wait_drain();
    end
    trunc_ok   = 0;
    abandon_ok = 0;
  endtask

  // Crossings drop out part way into frames and come back at once with new
  // frames queued, so a cut frame that missed its disconnect would carry
  // cells of the next frame
  task automatic test_disconnect();
    int rounds = 80;
    gap_reset_stats();
    underruns_seen = 0;
    cuts_expected  = 0;
    cuts_possible  = 0;
    for (int r = 0; r < rounds; r++) begin
      int c = r % 2;
      int mode = (r / 2) % 3;
      int hold = (r % 4 < 2) ? 1 + $urandom % 2 : 1 + $urandom % 12;
      logic [NumClasses-1:0] mask = (r % 5 == 4) ? '1 : NumClasses'(1 << c);

      send_frame(c, 60 + $urandom % 40, mode);
      send_frame(c, 200 + $urandom % 600, mode);
      send_frame(c, 60 + $urandom % 100, mode);
      send_frame(1 - c, 100 + $urandom % 200, mode);
      do @(negedge clk); while (!mon_in_frame);
      if (r % 4 == 1) begin
        // the next frame waits on the idle gap at the end of this one
        do @(negedge clk); while (!(cell_ready[c] && cell_head[c].last));
        repeat ($urandom % 4) @(negedge clk);
      end else begin
        repeat ($urandom % 60) @(negedge clk);
      end

      disconnect = mask;
      @(negedge clk);
      for (int k = 0; k < NumClasses; k++) begin
        if (mask[k]) begin
          send_frame(k, 60 + $urandom % 70, mode);
          send_frame(k, 100 + $urandom % 400, mode);
        end
      end
      repeat (hold - 1) @(negedge clk);
      disconnect = '0;
      wait_drain();
    end
    if (underruns_seen < cuts_expected || underruns_seen > cuts_expected + cuts_possible) begin
      fail($sformatf(
           "%0d underrun pulses, want %0d to %0d",
           underruns_seen,
           cuts_expected,
           cuts_expected + cuts_possible
           ));
    end
    if (cuts_expected == 0) fail("no frame was cut in mid-frame");
    $display("disconnect: %0d frames on the wire, %0d cut, %0d more may be", mon_frames,
             cuts_expected, cuts_possible);
  endtask

  task automatic test_random();
    gap_reset_stats();
    for (int i = 0; i < 600; i++) begin
      int len = 60 + ($urandom % 1469);
      if ($urandom % 4 == 0) len = 14 + ($urandom % 60);
      send_frame($urandom % 2, len, (len < 20) ? ModeNone : $urandom % 3);
      if ($urandom % 8 == 0) begin
        wait_drain();
        repeat ($urandom % 5) @(posedge clk);
      end
    end
    wait_drain();
    $display("random: %0d exact and %0d late starts", gap_exact, gap_late);
  endtask

  // ===========================================================================
  // Helpers for the preemption tests
  // ===========================================================================

  // Until a fragment of this kind is on the wire, past its delimiter
  task automatic wait_wire(int kind, int limit = 200_000);
    int waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(mon_in_frame && mon_kind == kind) && waited < limit);
    if (waited >= limit) fail($sformatf("no fragment of kind %0d on the wire", kind));
  endtask

  // Until the first cell of a frame has been taken
  task automatic wait_taken(int c, int id, int limit = 200_000);
    int waited = 0;
    while (taken_id[c] != id && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("frame %0d never started", id));
  endtask

  // Until the crossings are empty and the wire has been idle for a while
  task automatic wait_quiet(int limit = 400_000);
    int waited = 0;
    int idle = 0;
    while (idle < 100 && waited < limit) begin
      @(negedge clk);
      waited++;
      if (pend[0].size() + pend[1].size() + fifo[0].size() + fifo[1].size() + estop_pend.size()
          + estop_fifo.size() != 0 || mon_in_frame) begin
        idle = 0;
      end else begin
        idle++;
      end
    end
    if (waited >= limit) fail("traffic never ended");
  endtask

  // Start latency of an express frame and of a stop on an idle line, from
  // which the waits are measured
  task automatic calibrate();
    wait_drain();
    repeat (30) @(posedge clk);
    for (int s = 0; s < NumSources; s++) wait_last_ok[s] = 1'b0;
    send_frame(SrcExpress, 100, ModeNone);
    wait_drain();
    repeat (30) @(posedge clk);
    send_frame(SrcEstop, 100, ModeNone);
    wait_drain();
    for (int s = 0; s < NumSources; s++) begin
      if (s == SrcPreempt) continue;
      if (!wait_last_ok[s]) fail($sformatf("no start latency measured for source %0d", s));
      wait_cal[s] = wait_last_raw[s];
      wait_cal_ok[s] = 1'b1;
    end
    $display("start latency on an idle line: express %0d bytes, stop %0d bytes",
             wait_cal[SrcExpress], wait_cal[SrcEstop]);
  endtask

  task automatic reset_mac();
    #1;
    rst_n = 1'b0;
    flush_req = 1'b1;
    #0.1;
    if (txd != {8{XgmiiIdle}} || txc != 8'hFF) fail("output not idle at once in reset");
    for (int s = 0; s < NumSources; s++) expect_q[s].delete();
    @(posedge clk);
    #0.1;
    flush_req = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Preemption tests
  // ===========================================================================

  // Every stored length from 60 to 1514 bytes, each preempted at a random
  // moment by an express frame or a stop
  task automatic test_frag_sweep();
    int first_split;
    calibrate();
    gap_reset_stats();
    first_split = frag_split_frames;
    for (int len = 60; len <= 1514; len++) begin
      int id = next_id;
      send_frame(SrcPreempt, len, len % 3);
      wait_taken(SrcPreempt, id);
      repeat ($urandom % (len / 8 + 8)) @(posedge clk);
      if ($urandom % 3 == 0) send_frame(SrcEstop, 40 + $urandom % 200, ModeNone);
      else send_frame(SrcExpress, 60 + $urandom % 300, $urandom % 3);
    end
    wait_drain();
    $display("frag_sweep: %0d frames split, %0d mCRC fragments, up to %0d fragments a frame",
             frag_split_frames - first_split, frag_mcrc, frag_max_per_frame);
    if (frag_split_frames - first_split < 500) fail("too few preemptable frames were split");
  endtask

  // Hold raised and dropped at random under mixed traffic
  task automatic test_hold();
    calibrate();
    gap_reset_stats();
    hold_check = 1;
    hold_mode  = HoldRandom;
    for (int i = 0; i < 500; i++) begin
      int len = 60 + $urandom % 1455;
      if ($urandom % 5 == 0) len = 20 + $urandom % 120;
      send_frame(SrcPreempt, len, (len < 20) ? ModeNone : $urandom % 3);
      if ($urandom % 3 == 0) send_frame(SrcExpress, 60 + $urandom % 400, $urandom % 3);
      if ($urandom % 20 == 0) send_frame(SrcEstop, 60 + $urandom % 100, ModeNone);
      repeat ($urandom % 150) @(posedge clk);
      while (outstanding() > 12) @(posedge clk);
    end
    wait_drain();
    hold_mode  = HoldOff;
    hold_check = 0;
    repeat (10) @(posedge clk);
    $display("hold: %0d mCRC fragments so far", frag_mcrc);
  endtask

  // An express frame that becomes ready just after a continuation started.
  // With 255 bytes left the continuation is cut at 64 bytes. With 123 bytes
  // left it cannot be cut, and the express frame's readiness is stepped over
  // the continuation's start to find the worst wait.
  task automatic test_tail_wait();
    longint worst = 0;
    calibrate();
    gap_reset_stats();

    send_frame(SrcPreempt, 64 + 255, ModeNone);
    wait_wire(KindStart);
    send_frame(SrcExpress, 200, ModeNone);
    wait_wire(KindCont);
    send_frame(SrcExpress, 100, ModeNone);
    wait_drain();
    if (!wait_last_ok[SrcExpress]) fail("255 bytes left: no wait measured");
    $display("tail_wait: 255 bytes left, express waited %0d bytes (%0.1f ns)",
             wait_last[SrcExpress], NsPerByte * real'(wait_last[SrcExpress]));

    for (int step = 0; step < 8; step++) step_tail_race(SrcExpress, step, worst);
    $display("tail_wait: 123 bytes left, worst express wait %0d bytes (%0.1f ns)", worst,
             NsPerByte * real'(worst));
    whole_races(SrcExpress, worst);
    $display("tail_wait: worst express wait %0d bytes (%0.1f ns)", worst, NsPerByte * real'(worst));
  endtask

  // One race of an express frame or a stop against a continuation of 123
  // bytes. The frame is cut once at 64 bytes by a first express frame, and
  // the racer becomes ready a number of cycles after that express frame's
  // last cell was taken.
  function automatic longint longer(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  task automatic step_tail_race(input int src, input int step, inout longint worst);
    int first_id;
    wait_drain();
    repeat (20) @(posedge clk);
    wait_last_ok[src] = 0;
    send_frame(SrcPreempt, 64 + 123, ModeNone);
    wait_wire(KindStart);
    first_id = next_id;
    send_frame(SrcExpress, 60, ModeNone);
    while (pend[SrcExpress].size() != 0) @(posedge clk);

    // The racer waits for its third word or second cell
    if (src == SrcEstop) begin
      estop_allow = StopStartWords - 1;
      send_frame(SrcEstop, 100, ModeNone);
    end else begin
      cell_allow[SrcExpress] = 1;
      send_frame(SrcExpress, 100, ModeNone);
    end
    while (!(taken_id[SrcExpress] == first_id && !taken_open[SrcExpress])) @(posedge clk);
    repeat (step) @(posedge clk);
    estop_allow = -1;
    cell_allow[SrcExpress] = -1;
    wait_drain();
    if (wait_last_ok[src]) worst = longer(worst, wait_last[src]);
    $display("race step %0d: %s waited %0d bytes", step, (src == SrcEstop) ? "stop" : "express",
             wait_last_ok[src] ? wait_last[src] : -1);
  endtask

  // A racer that becomes ready while a whole preemptable frame of 123 bytes
  // starts. A shorter preemptable frame ahead of it moves its start lane and
  // the deficit, and the racer's readiness is stepped over its start.
  task automatic whole_race(input int src, input int lead, input int delay,
                            inout longint worst);
    int lead_id;
    wait_drain();
    repeat (20) @(posedge clk);
    wait_last_ok[src] = 0;
    if (src == SrcEstop) begin
      estop_allow = StopStartWords - 1;
      send_frame(SrcEstop, 80, ModeNone);
    end else begin
      cell_allow[SrcExpress] = 1;
      send_frame(SrcExpress, 100, ModeNone);
    end
    repeat (4) @(posedge clk);
    lead_id = next_id;
    if (lead > 0) send_frame(SrcPreempt, lead, ModeNone);
    send_frame(SrcPreempt, 123, ModeNone);
    if (lead > 0) begin
      while (!(taken_id[SrcPreempt] == lead_id && !taken_open[SrcPreempt])) @(posedge clk);
    end
    repeat (delay) @(posedge clk);
    estop_allow = -1;
    cell_allow[SrcExpress] = -1;
    wait_drain();
    if (wait_last_ok[src]) worst = longer(worst, wait_last[src]);
  endtask

  task automatic whole_races(input int src, inout longint worst);
    for (int lead = 59; lead <= 67; lead++) begin
      longint lead_worst = 0;
      for (int delay = 0; delay < 8; delay++) begin
        whole_race(src, (lead < 60) ? 0 : lead, delay, lead_worst);
      end
      $display("whole frame after a preemptable frame of %0d bytes: %s waited up to %0d bytes",
               (lead < 60) ? 0 : lead, (src == SrcEstop) ? "stop" : "express", lead_worst);
      worst = longer(worst, lead_worst);
    end
  endtask

  // A stop that becomes ready during the tail that cannot be split: behind
  // a continuation of 123 bytes, and behind a whole preemptable frame of 123
  // bytes that has just started
  task automatic test_stop_tail();
    longint worst = 0;
    calibrate();
    gap_reset_stats();
    for (int step = 0; step < 8; step++) step_tail_race(SrcEstop, step, worst);
    whole_races(SrcEstop, worst);
    $display("stop_tail: worst stop wait %0d bytes (%0.1f ns)", worst, NsPerByte * real'(worst));
  endtask

  // Start threshold, a short whole stop, stops that run dry and stops with bad
  task automatic test_stop_start();
    int starts;
    int id;
    calibrate();
    gap_reset_stats();
    underruns_expected = 0;
    underruns_seen = 0;

    // Two words wait for the third
    estop_allow = StopStartWords - 1;
    starts = hi_starts;
    id = next_id;
    send_frame(SrcEstop, 90, ModeNone);
    repeat (60) @(posedge clk);
    if (hi_starts != starts) fail("stop started with two of its words");
    wait_last_ok[SrcEstop] = 0;
    estop_allow = -1;
    wait_drain();
    if (!wait_last_ok[SrcEstop] || wait_last[SrcEstop] > 8) begin
      fail("stop did not start with its third word");
    end

    // A whole stop of two or three words starts without waiting
    for (int len = 9; len <= 24; len += 5) begin
      wait_last_ok[SrcEstop] = 0;
      send_frame(SrcEstop, len, ModeNone);
      wait_drain();
      if (!wait_last_ok[SrcEstop] || wait_last[SrcEstop] > 8) begin
        fail($sformatf("whole stop of %0d bytes did not start", len));
      end
    end

    // Runs dry after six words, the rest arrives later and is dropped
    for (int r = 0; r < 4; r++) begin
      estop_allow = 6;
      send_frame(SrcEstop, 96 + 8 * r, ModeNone, ErrUnderrun, 6);
      repeat (40) @(posedge clk);
      estop_allow = -1;
      send_frame(SrcExpress, 70, ModeNone);
      wait_drain();
    end

    // Bad on the last word, and bad ending a truncated stop
    send_frame(SrcEstop, 100, ModeNone, ErrStopBad, 12);
    send_frame(SrcEstop, 100, ModeNone, ErrStopBad, 5);
    send_frame(SrcEstop, 100, ModeNone, ErrStopBad, 1);
    send_frame(SrcEstop, 100, ModeNone, ErrStopBad, 0);
    send_frame(SrcExpress, 64, ModeNone);
    wait_drain();

    // Stops with bad while preemptable traffic runs
    for (int i = 0; i < 20; i++) begin
      id = next_id;
      send_frame(SrcPreempt, 400 + $urandom % 600, ModeNone);
      wait_taken(SrcPreempt, id);
      repeat ($urandom % 40) @(posedge clk);
      send_frame(SrcEstop, 64 + $urandom % 100, ModeNone, ErrStopBad, $urandom % 12);
    end
    wait_drain();
    if (underruns_seen != underruns_expected) begin
      fail($sformatf("%0d underrun pulses, want %0d", underruns_seen, underruns_expected));
    end
  endtask

  // Stops that end with an empty bad word behind full words: the frame ends
  // at once with the complemented FCS and no padding
  int StopEmptyLens[] = '{8, 16, 24, 40, 56, 64, 72, 104};

  task automatic test_stop_empty_end();
    calibrate();
    gap_reset_stats();
    underruns_expected = 0;
    underruns_seen = 0;

    // Whole stops, short ones that would otherwise be padded
    foreach (StopEmptyLens[i]) begin
      send_frame(SrcEstop, StopEmptyLens[i], ModeNone, ErrStopEmpty, 1000);
      wait_drain();
    end

    // Cut after a few words, as the core ends a stop that is too long
    for (int cut = 0; cut < 10; cut++) begin
      send_frame(SrcEstop, 200, ModeNone, ErrStopEmpty, cut);
      send_frame(SrcExpress, 64, ModeNone);
      wait_drain();
    end

    // Behind preemptable traffic
    for (int i = 0; i < 10; i++) begin
      int id = next_id;
      send_frame(SrcPreempt, 400 + $urandom % 600, ModeNone);
      wait_taken(SrcPreempt, id);
      repeat ($urandom % 40) @(posedge clk);
      send_frame(SrcEstop, 64 + 8 * ($urandom % 12), ModeNone, ErrStopEmpty, $urandom % 14);
    end
    wait_drain();
    if (underruns_seen != underruns_expected) begin
      fail($sformatf("%0d underrun pulses, want %0d", underruns_seen, underruns_expected));
    end
  endtask

  // Line rate with express frames arriving at random while preemptable
  // frames are always waiting
  task automatic test_mixed_rate();
    int     n_pre = 700;
    int     n_exp = 0;
    int     elapsed = 0;
    int     split_base;
    longint span;
    real    seconds;
    calibrate();
    gap_reset_stats();
    split_base = frag_split_frames;
    for (int i = 0; i < n_pre; i++) send_frame(SrcPreempt, 60 + $urandom % 1455, $urandom % 3);
    // express traffic stops well before the preemptable backlog runs out
    while (elapsed < 60_000) begin
      int pause = 20 + $urandom % 400;
      repeat (pause) @(posedge clk);
      elapsed += pause;
      send_frame(SrcExpress, 60 + $urandom % 500, $urandom % 3);
      n_exp++;
    end
    if (pend[SrcPreempt].size() == 0) fail("mixed_rate: preemptable backlog ran out");
    wait_drain(800_000);
    check_line_rate("mixed_rate");
    span = mon_last_term - mon_first_start;
    seconds = real'(span) * NsPerByte * 1.0e-9;
    $display("mixed_rate: %0d express and %0d preemptable frames in %0.3f us, %0.0f and %0.0f frames/s, %0d split",
             n_exp, n_pre, seconds * 1.0e6, real'(n_exp) / seconds, real'(n_pre) / seconds,
             frag_split_frames - split_base);
    if (frag_split_frames - split_base < n_exp / 4) fail("mixed_rate: too few frames split");
  endtask

  // 64-byte frames of both classes: preemptable frames always waiting and an
  // express frame arriving every 17 cycles must still fill the line
  task automatic test_linerate_mixed();
    int  n_pre = 600;
    int  n_exp = 250;
    int  n;
    real rate;
    real want;
    gap_reset_stats();
    for (int i = 0; i < n_pre; i++) send_frame(SrcPreempt, 60, ModeNone);
    for (int i = 0; i < n_exp; i++) begin
      send_frame(SrcExpress, 60, ModeNone);
      repeat (17) @(posedge clk);
    end
    if (pend[SrcPreempt].size() == 0) fail("linerate_mixed: preemptable backlog ran out");
    wait_drain();
    n = n_pre + n_exp;
    check_line_rate("linerate_mixed");
    if (mon_last_start - mon_first_start != 84 * (n - 1)) begin
      fail($sformatf(
           "%0d starts span %0d bytes, want %0d", n, mon_last_start - mon_first_start, 84 * (n - 1)
           ));
    end
    rate = real'(n - 1) / (real'(mon_last_start - mon_first_start) * NsPerByte * 1.0e-9);
    want = 10.0e9 / (84.0 * 8.0);
    $display("linerate_mixed: %0d express and %0d preemptable 64-byte frames at %0.1f frames/s, theoretical %0.1f",
             n_exp, n_pre, rate, want);
    if (rate < want * 0.999999 || rate > want * 1.000001) fail("frame rate is not line rate");
  endtask

  // Reset of the MAC in mid-fragment and between fragments
  task automatic test_frag_reset();
    int trunc_base;
    int abandon_base;
    gap_reset_stats();
    trunc_ok   = 1;
    abandon_ok = 1;
    hold_mode  = HoldChop;
    for (int r = 0; r < 4; r++) begin
      // in mid-fragment: the continuation on the wire is cut short
      trunc_base = rx_truncated;
      abandon_base = rx_abandoned;
      send_frame(SrcPreempt, 700, r % 3);
      wait_wire(KindCont);
      repeat (2 + r) @(negedge clk);
      reset_mac();
      send_frame(SrcPreempt, 300, ModeNone);
      send_frame(SrcExpress, 80, ModeNone);
      wait_drain();
      if (rx_truncated != trunc_base + 1 || rx_abandoned != abandon_base) begin
        fail($sformatf("reset in mid-fragment: %0d truncated, %0d abandoned, want 1 and 0",
                       rx_truncated - trunc_base, rx_abandoned - abandon_base));
      end

      // between fragments: the reassembly stays open until the next start
      trunc_base = rx_truncated;
      abandon_base = rx_abandoned;
      send_frame(SrcPreempt, 500, r % 3);
      wait_wire(KindStart);
      hold_mode = HoldOn;
      do @(negedge clk); while (mon_in_frame);
      repeat (10) @(negedge clk);
      reset_mac();
      hold_mode = HoldChop;
      send_frame(SrcPreempt, 200, ModeNone);
      wait_drain();
      if (rx_truncated != trunc_base || rx_abandoned != abandon_base + 1) begin
        fail($sformatf("reset between fragments: %0d truncated, %0d abandoned, want 0 and 1",
                       rx_truncated - trunc_base, rx_abandoned - abandon_base));
      end
    end
    hold_mode  = HoldOff;
    trunc_ok   = 0;
    abandon_ok = 0;
  endtask

  // ===========================================================================
  // Protocol cases
  // ===========================================================================

  // Every fragment is cut at its earliest point by hold. Faults are applied to
  // the fragments on their way to the receiver model, which keeps what it
  // delivers and counts.
  task automatic protocol_case(string name, int lens[$], int faults[int], bit reset_after_start,
                               int want_counts, int want_ids[$]);
    int ids[$];
    int delivered[$];
    fault_at = faults;
    frag_index = 0;
    rx_delivered_ids.delete();
    rx_counts = 0;

    // A whole frame first, so the receiver is idle
    ids.push_back(next_id);
    send_frame(SrcPreempt, 60, ModeNone);
    wait_quiet();
    foreach (lens[i]) begin
      ids.push_back(next_id);
      send_frame(SrcPreempt, lens[i], ModeNone);
      if (reset_after_start && i == 0) begin
        // the transmitter resets while the first frame is between fragments
        wait_wire(KindStart);
        hold_mode = HoldOn;
        do @(negedge clk); while (mon_in_frame);
        repeat (10) @(negedge clk);
        reset_mac();
        hold_mode = HoldChop;
      end
      wait_quiet();
    end
    for (int s = 0; s < NumSources; s++) expect_q[s].delete();

    foreach (want_ids[i]) delivered.push_back(ids[want_ids[i]]);
    if (rx_delivered_ids != delivered || rx_counts != want_counts) begin
      string got_s = "";
      string want_s = "";
      foreach (rx_delivered_ids[i]) got_s = {got_s, $sformatf(" %0d", rx_delivered_ids[i])};
      foreach (delivered[i]) want_s = {want_s, $sformatf(" %0d", delivered[i])};
      fail($sformatf("%s: delivered%s with %0d counted, want%s with %0d", name, got_s, rx_counts,
                     want_s, want_counts));
    end else begin
      $display("%s: delivered%s, %0d counted", name, want_s_of(delivered), rx_counts);
    end
  endtask

  function automatic string want_s_of(int ids[$]);
    string s = "";
    foreach (ids[i]) s = {s, $sformatf(" %0d", ids[i])};
    return s;
  endfunction

  task automatic test_protocol();
    int none[int];
    int f[int];
    gap_reset_stats();
    record_only = 1;
    trunc_ok    = 1;
    hold_mode   = HoldChop;
    chop_check  = 1;

    // P1: start lost, continuation reaches an idle receiver
    f.delete();
    f[1] = FaultLose;
    protocol_case("P1", '{300, 200}, f, 0, 1, '{0, 2});

    // P2: start with a CRC error, its continuations dropped without a count
    f.delete();
    f[1] = FaultCorrupt;
    protocol_case("P2", '{300, 200}, f, 0, 1, '{0, 2});

    // P3: transmitter reset between fragments, next start has frame count 0
    protocol_case("P3", '{400, 200}, none, 1, 1, '{0, 2});

    // P4: one continuation lost, the next has a fragment count one too high
    f.delete();
    f[2] = FaultLose;
    protocol_case("P4", '{400, 200}, f, 0, 1, '{0, 2});

    // P5: while the receiver discards one frame, a continuation of another
    // frame count arrives after a lost start
    f.delete();
    f[1] = FaultCorrupt;
    f[5] = FaultLose;
    protocol_case("P5", '{300, 300, 200}, f, 0, 2, '{0, 3});

    // P6: continuation with an mCRC error, then the next fragment
    f.delete();
    f[2] = FaultCorrupt;
    protocol_case("P6", '{400, 200}, f, 0, 1, '{0, 2});

    // P7: transmitter reset between fragments and the next start lost. The
    // open frame must not have frame count 0.
    if (tx_next_count == 3) begin
      send_frame(SrcPreempt, 60, ModeNone);
      wait_quiet();
    end
    f.delete();
    f[2] = FaultLose;
    protocol_case("P7", '{400, 300, 200}, f, 1, 2, '{0, 3});

    // P8: four continuations lost, the fifth has the expected fragment count
    f.delete();
    for (int k = 2; k <= 5; k++) f[k] = FaultLose;
    protocol_case("P8", '{600, 200}, f, 0, 1, '{0, 2});

    fault_at.delete();
    hold_mode   = HoldOff;
    chop_check  = 0;
    record_only = 0;
    trunc_ok    = 0;
    repeat (20) @(posedge clk);
  endtask

  // Random mix of every kind of traffic, with hold now and then
  task automatic test_frag_random();
    calibrate();
    gap_reset_stats();
    hold_check = 1;
    for (int i = 0; i < 800; i++) begin
      int len = 60 + ($urandom % 1469);
      int r = $urandom % 16;
      if ($urandom % 4 == 0) len = 14 + ($urandom % 120);
      if (r < 8) send_frame(SrcPreempt, len, (len < 20) ? ModeNone : $urandom % 3);
      else if (r < 14) send_frame(SrcExpress, len, (len < 20) ? ModeNone : $urandom % 3);
      else if (r == 14) send_frame(SrcEstop, 20 + $urandom % 200, ModeNone);
      else send_frame(SrcEstop, 20 + $urandom % 200, ModeNone, ErrStopBad, $urandom % 20);
      if (i % 200 == 100) hold_mode = HoldRandom;
      if (i % 200 == 150) hold_mode = HoldOff;
      repeat ($urandom % 60) @(posedge clk);
      while (outstanding() > 16) @(posedge clk);
    end
    hold_mode = HoldOff;
    wait_drain();
    hold_check = 0;
    $display("frag_random: %0d split frames, %0d mCRC fragments", frag_split_frames, frag_mcrc);
  endtask
