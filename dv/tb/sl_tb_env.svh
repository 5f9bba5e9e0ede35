// =============================================================================
// sl_tb_env.svh: agents, model and end-of-test checks
// =============================================================================

class sl_tb_env;
  sl_tb_xgmii_driver     drivers[NumPorts];
  sl_tb_xgmii_monitor    monitors[NumPorts];
  sl_tb_axil_master      axi;
  sl_tb_model            model;
  sl_tb_scoreboard       sb;
  sl_tb_coverage         cov;
  sl_tb_time             clock_model;
  sl_tb_watchdog         wd;
  sl_tb_gates            gates;
  virtual sl_tb_xgmii_if port_vif[NumPorts];
  virtual sl_tb_axil_if  core_vif;
  virtual sl_tb_time_if  time_vif;

  bit                    check_levels = 1'b1;

  function new(virtual sl_tb_xgmii_if port_vif[NumPorts], virtual sl_tb_axil_if core_vif,
               virtual sl_tb_time_if time_vif);
    this.port_vif = port_vif;
    this.core_vif = core_vif;
    this.time_vif = time_vif;
    clock_model   = new(time_vif);
    wd            = new(time_vif, clock_model);
    gates         = new(clock_model);
    model         = new();
    model.attach(clock_model, wd, gates);
    wd.estop      = model.estop;
    wd.model_down = model;
    sb            = new(model);
    axi           = new(core_vif);
    cov           = new();
    sb.cov        = cov;
    for (int p = 0; p < NumPorts; p++) begin
      drivers[p]      = new(p, port_vif[p]);
      monitors[p]     = new(p, port_vif[p]);
      drivers[p].sb   = sb;
      monitors[p].sb  = sb;
      drivers[p].cov  = cov;
      monitors[p].cov = cov;
      drivers[p].clock_model = clock_model;
      model.estop.monitors[p] = monitors[p];
    end
  endfunction

  // ===========================================================================
  // Clocks, resets and agents
  // ===========================================================================

  // Port clocks within 100 ppm of 156.25 MHz and at random phases
  function void random_clocks();
    for (int p = 0; p < NumPorts; p++) begin
      int ppm = $urandom_range(200, 0) - 100;
      set_port_clock(p, ppm, $urandom_range(6399, 0) / 1000.0);
    end
  endfunction

  function void set_port_clock(int port, real ppm, real phase_ns);
    port_vif[port].period_ns = 6.4 / (1.0 + ppm * 1.0e-6);
    port_vif[port].phase_ns  = phase_ns;
  endfunction

  task start();
    // Each reset gets a falling edge before the first clock edge, so a design
    // that starts from random state is reset as the hardware would be
    core_vif.rst_n = 1'b1;
    for (int p = 0; p < NumPorts; p++) port_vif[p].rst_n = 1'b1;
    #0.1;
    core_vif.rst_n = 1'b0;
    axi.idle_outputs();
    for (int p = 0; p < NumPorts; p++) begin
      port_vif[p].rst_n = 1'b0;
      port_vif[p].rxd   = {XgmiiLanes{XgmiiIdle}};
      port_vif[p].rxc   = '1;
    end
    core_vif.running = 1'b1;
    for (int p = 0; p < NumPorts; p++) port_vif[p].running = 1'b1;

    for (int p = 0; p < NumPorts; p++) begin
      automatic int port = p;
      fork
        drivers[port].run();
        monitors[port].run();
      join_none
    end
    fork
      axi.watch();
      clock_model.run();
      wd.run();
      take_ends();
    join_none

    // Release every reset after a few cycles of its own clock
    axi.cycles(16);
    for (int p = 0; p < NumPorts; p++) drivers[p].request_reset(4, 1'b1);
    axi.cycles(8);
    @(posedge core_vif.clk);
    core_vif.rst_n <= 1'b1;
    axi.cycles(4);
    wait_ports_up();

    // The first resets meet no traffic, so every frame is owed again
    for (int p = 0; p < NumPorts; p++) begin
      model.egress_unsure[p]  = 1'b0;
      model.ingress_unsure[p] = 1'b0;
    end
  endtask

  task take_ends();
    forever begin
      @(posedge core_vif.clk);
      sb.take_ends();
    end
  endtask

  task wait_ports_up(int timeout_cycles = 4000);
    bit [31:0] status;
    int        waited = 0;
    bit [NumPorts-1:0] all_up = '1;
    do begin
      read_into(RegPortStatus, status);
      if (waited++ > timeout_cycles / 16) begin
        sl_tb_log::error($sformatf("PORT_STATUS is %h, expected every port up", status));
        return;
      end
      axi.cycles(16);
    end while (status[NumPorts-1:0] != all_up);
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================

  task write(bit [19:0] addr, bit [31:0] data);
    bit [1:0] resp;
    model.write_issued = $realtime;
    axi.write(addr, data, resp);
    if (resp != RespOkay)
      sl_tb_log::error($sformatf("write %05h = %08h answered %0d", addr, data, resp));
    else model.write(addr, data);
  endtask

  task write_expect(bit [19:0] addr, bit [31:0] data, bit [3:0] strb, bit [1:0] expected);
    bit [1:0] resp;
    model.write_issued = $realtime;
    axi.write(addr, data, resp, strb);
    if (resp != expected)
      sl_tb_log::error($sformatf("write %05h = %08h (strobes %b) answered %0d, expected %0d", addr,
                                 data, strb, resp, expected));
    else if (resp == RespOkay) model.write(addr, data);
  endtask

  task automatic read_resp(bit [19:0] addr, output bit [31:0] data, output bit [1:0] resp);
    axi.read(addr, data, resp);
  endtask

  task automatic read_into(bit [19:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    axi.read(addr, data, resp);
    if (resp != RespOkay) sl_tb_log::error($sformatf("read %05h answered %0d", addr, resp));
  endtask

  task automatic read_check(bit [19:0] addr, bit [31:0] expected, bit [31:0] mask = '1,
                            string name = "");
    bit [31:0] data;
    read_into(addr, data);
    if ((data & mask) != (expected & mask))
      sl_tb_log::error($sformatf("%s (%05h) reads %08h, expected %08h", name == "" ? "register" :
                                 name, addr, data & mask, expected & mask));
  endtask

  task automatic read_64(bit [19:0] addr_lo, output longint value);
    bit [31:0] lo;
    bit [31:0] hi;
    read_into(addr_lo, lo);
    read_into(addr_lo + 4, hi);
    value = {hi, lo};
  endtask

  // ===========================================================================
  // Configuration
  // ===========================================================================

  task set_default_mask(int port, bit [NumPorts-1:0] mask);
    write(reg_default_mask(port), 32'(mask));
  endtask

  task set_pcp_map(int port, bit [23:0] map);
    write(reg_pcp_map(port), 32'(map));
  endtask

  task set_queue_limit(int port, int queue, int cells);
    write(reg_queue_limit(port, queue), cells);
  endtask

  // Install a key and wait for the install to finish
  task install_key(int stream, bit [47:0] da, bit [11:0] vid, output bit [31:0] status);
    write(reg_stream(stream, StreamKeyDaLo), da[31:0]);
    write(reg_stream(stream, StreamKeyDaHi), {4'h0, vid, da[47:32]});
    write(reg_stream(stream, StreamKeyCtrl), 32'h1);
    read_into(reg_stream(stream, StreamKeyStat), status);
    if (status[0]) cov.key_placed(status[3:2]);
  endtask

  task remove_key(int stream);
    write(reg_stream(stream, StreamKeyCtrl), 32'h0);
  endtask

  task set_stream(int stream, bit [NumPorts-1:0] mask, int queue, bit [NumPorts-1:0] tag_mask,
                  bit valid);
    bit [31:0] ctrl = '0;
    ctrl[2:0]            = 3'(queue);
    ctrl[16+:NumPorts]   = tag_mask;
    ctrl[31]             = valid;
    write(reg_stream(stream, StreamFwdMask), 32'(mask));
    write(reg_stream(stream, StreamFwdCtrl), ctrl);
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  function void send(int port, sl_tb_frame frame);
    drivers[port].send(frame);
  endfunction

  function bit drivers_busy();
    foreach (drivers[p]) if (drivers[p].busy()) return 1'b1;
    return 1'b0;
  endfunction

  // Frames that leave nowhere (drops, emergency stops) still have counter and
  // interrupt updates in flight shortly after their Terminate
  function bit drivers_quiet(realtime span);
    foreach (drivers[p]) if ($realtime - drivers[p].last_end < span) return 1'b0;
    return 1'b1;
  endfunction

  function bit monitors_quiet(realtime span);
    foreach (monitors[p]) if (!monitors[p].quiet(span)) return 1'b0;
    return 1'b1;
  endfunction

  // Wait for the drivers to finish and every expected frame to leave
  task drain(realtime quiet_ns = 4000.0, realtime timeout_ns = 2.0e6);
    realtime start = $realtime;
    while (drivers_busy()) begin
      axi.cycles(40);
      if ($realtime - start > timeout_ns) begin
        foreach (drivers[p])
          if (drivers[p].busy())
            sl_tb_log::info($sformatf("port %0d: %0d frames queued, %s, gap %0d, reset %0d", p,
                                      drivers[p].queue.size(),
                                      drivers[p].current == null ? "idle" : "sending",
                                      drivers[p].gap, drivers[p].reset_cycles));
        sl_tb_log::error("drivers still busy at the drain time-out");
        return;
      end
    end
    while (sb.outstanding != 0 || !monitors_quiet(quiet_ns) || !drivers_quiet(quiet_ns)) begin
      axi.cycles(40);
      if ($realtime - start > timeout_ns) begin
        sl_tb_log::error($sformatf("%0d frames still expected at the drain time-out",
                                   sb.outstanding));
        return;
      end
    end
  endtask

  // Wait until one frame has left, for frame-by-frame checks
  task wait_delivered(sl_tb_frame frame, realtime timeout_ns = 100000.0);
    realtime start = $realtime;
    forever begin
      bit done = 1'b1;
      foreach (frame.dest[e]) if (frame.dest[e] != null && !frame.dest[e].done) done = 1'b0;
      if (done && frame.started) return;
      if ($realtime - start > timeout_ns) begin
        sl_tb_log::error($sformatf("%s not delivered within %0.0f ns", frame.describe(),
                                   timeout_ns));
        return;
      end
      axi.cycles(8);
    end
  endtask

  // ===========================================================================
  // Checks at the end of a test
  // ===========================================================================

  task check_range(string name, int port, longint actual, sl_tb_range_t range);
    if (actual < range.lo || actual > range.hi)
      sl_tb_log::error($sformatf("%s of port %0d is %0d, expected %s", name, port, actual,
                                 sl_tb_range_text(range)));
  endtask

  task check_counters();
    bit [31:0]    value;
    longint       value64;
    longint       queue_full_may = 0;
    longint       port_down_may = 0;
    longint       overflow_total = 0;
    longint       missing_total = 0;
    longint       missing_unsure = 0;
    longint       race_down_lo = 0;
    longint       race_down_hi = 0;
    int unsigned  race_total = 0;
    sl_tb_range_t range;

    for (int p = 0; p < NumPorts; p++) begin
      int unsigned race = sb.race_frames(p, port_vif[p].period_ns);
      longint      delivered = sb.delivered[p];
      longint      stops = model.estop.tx_extra[p];
      longint      unsure = sb.delivered_core_reset[p];
      longint      shortfall;

      read_into(reg_counter(p, CntRxFrames), value);
      check_range("RX_FRAMES", p, value, model.rx_frames[p]);
      if (model.rx_bytes_known[p]) begin
        read_64(reg_counter(p, CntRxBytesLo), value64);
        check_range("RX_BYTES", p, value64, '{model.rx_bytes[p], model.rx_bytes[p]});
      end
      read_into(reg_counter(p, CntFrameErr), value);
      check_range("DROP_FRAME_ERR", p, value, model.frame_err[p]);
      cov.drops(DropFrameErr, value);
      read_into(reg_counter(p, CntOverflow), value);
      check_range("DROP_OVERFLOW", p, value, model.overflow[p]);
      cov.drops(DropOverflow, value);
      overflow_total += value;
      read_into(reg_counter(p, CntNoDest), value);
      check_range("DROP_NO_DEST", p, value, model.no_dest[p]);
      cov.drops(DropNoDest, value);

      // Frames that left whole, less those of a race window counted under
      // reason 7, and frames that a core reset or an underrun left in doubt
      range = '{delivered - race - unsure, delivered + stops + sb.cut_unsure[p]};
      read_into(reg_counter(p, CntTxFrames), value);
      if (value < range.lo || value > range.hi)
        sl_tb_log::error($sformatf("TX_FRAMES of port %0d is %0d, %0d frames left whole%s", p,
                                   value, delivered, race + unsure + stops + sb.cut_unsure[p] > 0 ?
                                   $sformatf(" (%0d in a race window of a port reset, %0d around a core reset, %0d cut, %0d emergency-stop copies)",
                                             race, unsure, sb.cut_unsure[p], stops) : ""));
      shortfall = delivered - value;
      race_total += race;
      race_down_lo += shortfall - unsure > 0 ? shortfall - unsure : 0;
      race_down_hi += shortfall + stops + sb.cut_unsure[p] < race ?
          (shortfall + stops + sb.cut_unsure[p] > 0 ? shortfall + stops + sb.cut_unsure[p] : 0) :
          race;
      read_64(reg_counter(p, CntTxBytesLo), value64);
      if (race == 0 && unsure == 0 && sb.cut_unsure[p] == 0)
        check_range("TX_BYTES", p, value64, '{sb.delivered_bytes[p], sb.delivered_bytes[p]});

      // A frame of a race window counted under reason 7 has left all the same
      range = model.port_down[p];
      range.hi += race;
      read_into(reg_counter(p, CntPortDown), value);
      check_range("DROP_PORT_DOWN", p, value, range);
      cov.drops(DropPortDown, value);
      port_down_may += value - model.port_down[p].lo;
      for (int q = 0; q < NumQueues; q++) begin
        read_into(reg_queue_full(p, q), value);
        check_range($sformatf("DROP_QUEUE_FULL[%0d]", q), p, value, model.queue_full[p][q]);
        cov.drops(DropQueueFull, value);
        queue_full_may += value - model.queue_full[p][q].lo;
        if (sb.uncertain_frames == 0 && value - model.queue_full[p][q].lo > sb.missing[p][q])
          sl_tb_log::error($sformatf("DROP_QUEUE_FULL[%0d] of port %0d is %0d, but only %0d frames are missing there",
                                     q, p, value, sb.missing[p][q]));
        missing_total += sb.missing[p][q];
      end
      missing_unsure += sb.missing_unsure[p];
    end

    read_into(RegEstopReceived, value);
    check_range("ESTOP_RECEIVED", 0, value, '{model.estop.received - model.estop.cut_received,
                                              model.estop.received});

    $display("counters: %0d destinations missing, %0d of them of uncertain frames, %0d frames in a race window of a port reset, %0d to %0d of those counted under reason 7",
             missing_total - sb.wd_may_missing, missing_unsure, race_total, race_down_lo,
             race_down_hi);

    // Every missing destination is counted once under reason 2, 6 or 7. A
    // destination of a frame that a port reset made uncertain may be counted
    // nowhere, because the frame may never have reached the core.
    missing_total -= sb.wd_may_missing;
    if (!model.multicast_may_drop) begin
      longint counted = queue_full_may + port_down_may + overflow_total;
      longint certain = missing_total - missing_unsure;
      if (counted < certain + race_down_lo || counted > missing_total + race_down_hi)
        sl_tb_log::error($sformatf(
                         "%0d destinations missing (%0d of frames made uncertain by a reset) and %0d frames of a race window counted under reason 7 (%0d in the window), but %0d queue-full, %0d port-down and %0d overflow drops counted",
                         missing_total, missing_unsure, race_down_lo, race_total, queue_full_may,
                         port_down_may, overflow_total));
    end else if (missing_total + race_down_hi < queue_full_may + port_down_may) begin
      sl_tb_log::error($sformatf(
                       "%0d destinations missing, fewer than %0d queue-full and port-down drops counted",
                       missing_total, queue_full_may + port_down_may));
    end
  endtask

  // Counters of the emergency-stop path, the watchdog and the sequence unit
  task check_unit_counters();
    bit [31:0]     value;
    sl_tb_estop    estop = model.estop;
    sl_tb_seq      seq = model.seq;

    // The page of the stop path is read where a test gave the path work
    if (estop.copies + estop.copies_may + estop.injected > 0) begin
      read_into(RegEstopForwarded, value);
      check_range("ESTOP_FORWARDED", 0, value, '{estop.forwarded_lo, estop.forwarded_hi});
      read_into(RegEstopInjected, value);
      check_range("ESTOP_INJECTED", 0, value, '{estop.injected, estop.injected});
      read_into(RegEstopTruncated, value);
      check_range("ESTOP_TRUNCATED", 0, value, '{0, estop.copies_may});
      read_into(RegEstopTooLong, value);
      check_range("ESTOP_TOO_LONG", 0, value, '{estop.long_stops, estop.long_stops});
      read_into(RegEstopBadEnd, value);
      check_range("ESTOP_BAD_END", 0, value, '{estop.bad_copies, estop.bad_copies + estop.copies_may});
    end

    for (int s = 0; s < NumStreams; s++) begin
      if (wd.touched[s]) begin
        check_counter("WD_EARLY", s, reg_stream_counter(s, CntWdEarly),
                      '{wd.event_count[s][VerdictEarly], wd.event_count[s][VerdictEarly]});
        check_counter("WD_ON_TIME", s, reg_stream_counter(s, CntWdOnTime),
                      '{wd.event_count[s][VerdictOnTime], wd.event_count[s][VerdictOnTime]});
        check_counter("WD_LATE", s, reg_stream_counter(s, CntWdLate),
                      '{wd.event_count[s][VerdictLate], wd.event_count[s][VerdictLate]});
        check_counter("WD_MISSING", s, reg_stream_counter(s, CntWdMissing),
                      '{wd.event_count[s][VerdictMissing], wd.event_count[s][VerdictMissing]});
        check_counter("DROP_WATCHDOG", s, reg_stream_counter(s, CntDropWatchdog),
                      wd.drop_watchdog[s]);
        check_counter("WD_NO_VERDICT", s, reg_stream_counter(s, CntWdNoVerdict),
                      wd.no_verdict[s]);
      end
      if (seq.touched[s]) begin
        check_counter("SEQ_PASSED", s, reg_stream_counter(s, CntSeqPassed), seq.passed[s]);
        check_counter("SEQ_DUPLICATE", s, reg_stream_counter(s, CntSeqDuplicate), seq.duplicate[s]);
        check_counter("SEQ_OUT_OF_ORDER", s, reg_stream_counter(s, CntSeqOutOfOrder), seq.out_of_order[s]);
        check_counter("SEQ_ROGUE", s, reg_stream_counter(s, CntSeqRogue), seq.rogue[s]);
        check_counter("SEQ_LOST", s, reg_stream_counter(s, CntSeqLost), seq.lost[s]);
        check_counter("SEQ_RESETS", s, reg_stream_counter(s, CntSeqResets), seq.resets[s]);
        check_counter("DROP_RECOVERY", s, reg_stream_counter(s, CntDropRecovery), seq.drop_recovery[s]);
        read_into(reg_stream(s, StreamSeqStatus), value);
        if (model.fwd_ctrl[s][8] && value[15:0] != seq.next_gen[s])
          sl_tb_log::error($sformatf("SEQ_STATUS of stream %0d gives %0d as the next number, expected %0d",
                                     s, value[15:0], seq.next_gen[s]));
        if (model.fwd_ctrl[s][9] && !seq.fresh[s] && value[31:16] != seq.latest[s])
          sl_tb_log::error($sformatf("SEQ_STATUS of stream %0d gives %0d as the latest accepted, expected %0d",
                                     s, value[31:16], seq.latest[s]));
      end
    end
  endtask

  task automatic check_counter(string name, int stream, bit [19:0] addr, sl_tb_range_t range);
    bit [31:0] data;
    read_into(addr, data);
    if (data < range.lo || data > range.hi)
      sl_tb_log::error($sformatf("%s of stream %0d is %0d, expected %s", name, stream, data,
                                 sl_tb_range_text(range)));
  endtask

  // The event log holds the early, late and missing events given on
  // wd_event_o, and the on-time ones when WD_CTRL[0] is set
  task check_event_log();
    sl_wd_event_t logged[$];
    bit [31:0]    value;
    bit [31:0]    words[4];

    foreach (wd.events[i])
      if (wd.events[i].verdict != VerdictOnTime || wd.log_on_time) logged.push_back(wd.events[i]);
    if (logged.size() == 0 && wd.events.size() == 0) return;
    // Nothing is read out during a test, so the log fills from entry 0 and
    // events past 512 are lost without moving the write pointer
    read_into(RegEvlogWptr, value);
    if (value[8:0] != (logged.size() >= EventLogEntries ? 0 : logged.size()) ||
        value[16] != (logged.size() >= EventLogEntries))
      sl_tb_log::error($sformatf("EVLOG_WPTR reads %08h after %0d logged events", value,
                                 logged.size()));
    read_into(RegEvlogOverflow, value);
    if (value != (logged.size() > EventLogEntries ? logged.size() - EventLogEntries : 0))
      sl_tb_log::error($sformatf("EVLOG_OVERFLOW reads %0d after %0d logged events", value,
                                 logged.size()));
    foreach (logged[i]) begin
      sl_wd_event_t ev = logged[i];
      if (i >= EventLogEntries) break;
      for (int w = 0; w < 4; w++) read_into(reg_event_log(i, w), words[w]);
      if (words[0][15:0] != 16'(ev.stream) || words[0][18:16] != ev.verdict || !words[0][31] ||
          (ev.verdict != VerdictMissing && (words[0][22:20] != 3'(ev.port) ||
                                            words[0][24] != ev.locked)) ||
          words[1] != ev.stamp.ns[31:0] || words[2] != ev.stamp.ns[63:32] ||
          words[3][15:0] != ev.stamp.frac)
        sl_tb_log::error($sformatf("event log entry %0d reads %08h %08h %08h %08h, expected stream %0d %s port %0d stamp %0d.%04h",
                                   i, words[0], words[1], words[2], words[3], ev.stream,
                                   sl_tb_verdict_name(ev.verdict), ev.port, ev.stamp.ns,
                                   ev.stamp.frac));
    end
  endtask

  // Streams still armed would keep closing windows while the counters are
  // read, so they are disarmed first
  task disarm_watchdog();
    int streams[$] = wd.enabled;
    foreach (streams[i]) write(reg_stream(streams[i], StreamWdCtrl), 32'h0);
    if (streams.size() > 0) axi.cycles(int'(wd.LateMissingBound / 2.5) + 200);
  endtask

  // Buffer and queues are empty once traffic has drained
  task check_idle_levels();
    bit [31:0] value;
    read_check(RegFreeCells, NumCells, '1, "FREE_CELLS");
    for (int p = 0; p < NumPorts; p++)
      for (int q = 0; q < NumQueues; q++) begin
        read_check(reg_queue_occupancy(p, q), 0, '1, $sformatf("QUEUE_OCCUPANCY[%0d][%0d]", p, q));
        read_check(reg_queue_depth(p, q), 0, '1, $sformatf("QUEUE_DEPTH[%0d][%0d]", p, q));
      end
  endtask

  task finish(string test_name);
    disarm_watchdog();
    drain();
    sb.close();
    wd.close_all();
    model.estop.close();
    check_counters();
    check_unit_counters();
    check_event_log();
    if (check_levels) check_idle_levels();
    report(test_name);
  endtask

  function void report(string test_name);
    int unsigned total = 0;
    foreach (monitors[p]) total += monitors[p].frames;
    cov.report(test_name);
    wd.report(test_name);
    model.estop.report(test_name);
    $display("%s: AXI responses checked %0d, longest %0d core cycles (bound %0d)", test_name,
             axi.responses_checked, axi.longest_response, axi.ResponseBound);
    $display("%s: %0d frames started, %0d frames left, %0d AXI accesses, %0d errors", test_name,
             sb.started, total, axi.accesses, sl_tb_log::errors);
    if (sl_tb_log::errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s", sl_tb_log::first_reason);
      $fatal(1, "%0d errors", sl_tb_log::errors);
    end
  endfunction
endclass
