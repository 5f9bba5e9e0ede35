// =============================================================================
// sl_tb_tests_tsn.svh: tests of the stop path, watchdog, preemption and sequences
// =============================================================================

virtual class sl_tb_test_tsn extends sl_tb_test;
  bit [47:0] stop_da = 48'h01_80_C2_00_00_0E;

  function new(sl_tb_env env, string name, int default_frames);
    super.new(env, name, default_frames);
  endfunction

  // ===========================================================================
  // Clocks and timing
  // ===========================================================================

  // Ports with one clock, each later by offset_ns than the one before
  function void same_clock(int ports[], int ppm, real offset_ns);
    real phase = $urandom_range(3000, 100) / 1000.0;
    foreach (ports[i]) env.set_port_clock(ports[i], ppm, phase + i * offset_ns);
  endfunction

  // First rising edge of a port at or after t
  function realtime next_edge(int port, realtime t);
    sl_tb_xgmii_driver driver = env.drivers[port];
    realtime           period = env.port_vif[port].period_ns;
    realtime           start_edge = driver.last_step;
    while (start_edge < t - 0.01) start_edge += period;
    return start_edge;
  endfunction

  // Stamp of a frame started at a port edge in the given lane
  function real stamp_for(int port, realtime start_edge, int lane);
    realtime period = env.port_vif[port].period_ns;
    return env.clock_model.at(start_edge + (lane == 0 ? 1 : 2) * period) +
        0.8 * (lane == 0 ? 7 : 3);
  endfunction

  // Queue a frame to start at the port edge at or after t, in a lane
  function realtime send_at(int port, sl_tb_frame frame, realtime t, int lane = 0);
    realtime start_edge = next_edge(port, t);
    frame.not_before = start_edge - 0.05;
    frame.force_lane = lane;
    frame.immediate  = 1'b1;
    send(port, frame);
    return start_edge;
  endfunction

  task wait_until(realtime t);
    while ($realtime < t) env.axi.cycles(1);
  endtask

  // Until the monitor of a port has sent more than bytes of a frame of the
  // kind asked for, or an error after timeout_ns
  task wait_sending(int port, int bytes, bit preemptable, string what,
                    realtime timeout_ns = 10000.0);
    realtime from = $realtime;
    sl_tb_xgmii_monitor monitor = env.monitors[port];
    while (!(preemptable ? monitor.sending_preemptable() && monitor.frame_bytes_sent() > bytes :
             monitor.in_frame() && monitor.bytes_in_frame() > bytes)) begin
      if ($realtime - from > timeout_ns) begin
        sl_tb_log::error($sformatf("egress port %0d sent no %s within %0.0f ns", port, what,
                                   timeout_ns));
        return;
      end
      @(posedge env.port_vif[port].clk);
    end
  endtask

  // Until every replica is surely locked, then TIME_STATUS shows them locked
  task wait_locked();
    bit [31:0] status;
    wait_until(env.clock_model.locked_from() + 200.0);
    env.read_into(RegTimeStatus, status);
    if (status[NumPorts-1:0] != '1)
      sl_tb_log::error($sformatf("TIME_STATUS reads %08h, expected every replica locked", status));
  endtask

  // Ptp time as a simulation instant, on the current segment
  function realtime sim_at(real ptp);
    return env.clock_model.when(ptp);
  endfunction

  // ===========================================================================
  // Stops
  // ===========================================================================

  task enable_stops(bit [NumPorts-1:0] mask);
    env.write(RegEstopDaLo, stop_da[31:0]);
    env.write(RegEstopDaHi, 32'(stop_da[47:32]));
    env.write(RegEstopCtrl, 32'h1);
    env.write(RegEstopMask, 32'(mask));
    wait_ns(port_setting_ns);
  endtask

  function sl_tb_frame make_stop(int len);
    return make(len, stop_da);
  endfunction

  // Injected frames carry their own source address and EtherType, so they
  // are told from ingress stops by their template
  task set_template();
    bit [7:0] bytes[60];
    for (int i = 0; i < 6; i++) bytes[i] = stop_da[8*(5-i)+:8];
    bytes[6]  = 8'h02;
    bytes[7]  = 8'h00;
    bytes[8]  = 8'h5E;
    bytes[9]  = 8'hEE;
    bytes[10] = 8'h00;
    bytes[11] = 8'h01;
    bytes[12] = 8'h88;
    bytes[13] = 8'hB7;
    for (int i = 14; i < 60; i++) bytes[i] = 8'(i * 37);
    for (int w = 0; w < InjTemplateWords; w++)
      env.write(RegInjTemplate + 4 * w, {bytes[4*w+3], bytes[4*w+2], bytes[4*w+1], bytes[4*w]});
    env.write(RegInjCtrl, 32'h1);
  endtask

  // ===========================================================================
  // Streams
  // ===========================================================================

  // Stream reached by its redundancy tag, with FWD_CTRL flags in bits 8 to 10
  task tag_stream(int stream, bit [NumPorts-1:0] mask, int queue, bit [NumPorts-1:0] tag_mask,
                  bit [2:0] flags);
    bit [31:0] ctrl = '0;
    ctrl[2:0]          = 3'(queue);
    ctrl[10:8]         = flags;
    ctrl[16+:NumPorts] = tag_mask;
    ctrl[31]           = 1'b1;
    env.write(reg_stream(stream, StreamFwdMask), 32'(mask));
    env.write(reg_stream(stream, StreamFwdCtrl), ctrl);
  endtask

  function sl_tb_frame stream_frame(int stream, int seq, int len);
    sl_tb_frame frame = make(len, unicast_da());
    rtag(frame, stream, seq);
    return frame;
  endfunction

  task watch_stream(int stream, longint start, longint period, longint window,
                    bit critical = 1'b0, int threshold = 0);
    env.write(reg_stream(stream, StreamWdStartLo), start[31:0]);
    env.write(reg_stream(stream, StreamWdStartHi), start[63:32]);
    env.write(reg_stream(stream, StreamWdPeriod), 32'(period));
    env.write(reg_stream(stream, StreamWdWindow), 32'(window));
    env.write(reg_stream(stream, StreamWdCtrl), {16'h0, 8'(threshold), 6'h0, critical, 1'b1});
  endtask

  // Start time that puts a window's open a whole number of periods after t
  function longint start_after(real t, longint period);
    return longint'($ceil(t / period)) * period;
  endfunction

  // ===========================================================================
  // Figures
  // ===========================================================================

  function void measured(string text);
    $display("MEASURED %s: %s", name, text);
  endfunction
endclass

// =============================================================================
// top_estop_latency: every port pair, both start lanes, idle egress
// =============================================================================

class sl_tb_test_estop_latency extends sl_tb_test_tsn;
  function new(sl_tb_env env);
    super.new(env, "top_estop_latency", 0);
  endfunction

  virtual task body();
    sl_tb_estop estop = env.model.estop;
    real        worst;
    string      line;

    enable_stops('1);
    for (int port = 0; port < NumPorts; port++)
      for (int lane = 0; lane <= 4; lane += 4) begin
        sl_tb_frame stop = make_stop($urandom_range(128, MinFrameBytes));
        void'(send_at(port, stop, $realtime + 100.0, lane));
        wait_ns(1500.0);
      end
    env.drain();
    check_irq(IrqEstop, "emergency stops");

    // Worst first-byte latency per pair, ingress by row
    for (int ingress = 0; ingress < NumPorts; ingress++) begin
      line = $sformatf("ingress port %0d to egress", ingress);
      for (int egress = 0; egress < NumPorts; egress++) begin
        if (egress == ingress) continue;
        line = {line, $sformatf(" %0d:%0.1f", egress, estop.pair_worst[ingress][egress])};
        if (estop.pair_count[ingress][egress] != 2)
          sl_tb_log::error($sformatf("port pair %0d to %0d measured %0d times on an idle egress, expected 2 (both start lanes)",
                                     ingress, egress, estop.pair_count[ingress][egress]));
      end
      measured({line, " ns"});
    end
    measured($sformatf("worst first byte out after first byte in on an idle egress %0.1f ns (bound %0.0f) over %0d copies",
                       estop.worst_idle, estop.IdleBound, estop.idle_count));
  endtask
endclass

// =============================================================================
// top_estop_busy: one egress busy with an express frame, one port in reset
// =============================================================================

class sl_tb_test_estop_busy extends sl_tb_test_tsn;
  localparam int Busy = 3;
  localparam int Feeder = 0;
  localparam int Stopper = 1;
  localparam int Held = 2;

  function new(sl_tb_env env);
    super.new(env, "top_estop_busy", 0);
  endfunction

  virtual task body();
    sl_tb_frame  long_frame = make(1518, unicast_da());
    sl_tb_frame  next_frame = make(200, unicast_da());
    sl_tb_frame  stop = make_stop(256);
    sl_tb_packet packets[$];
    realtime     long_end = -1.0;
    realtime     stop_start = -1.0;
    realtime     next_start = -1.0;

    enable_stops('1);
    env.set_default_mask(Feeder, NumPorts'(1) << Busy);

    // The held port stays in reset from before the stop until after it
    env.drivers[Held].request_reset(1500, 1'b1);
    wait_ns(200.0);

    send(Feeder, long_frame);
    next_frame.gap = 12;
    send(Feeder, next_frame);
    wait_sending(Busy, 400, 1'b0, "express frame");
    void'(send_at(Stopper, stop, $realtime, 0));
    wait_ns(3000.0);
    @(env.drivers[Held].reset_released);
    settle_port(Held);
    env.drain();

    // On the busy port the stop follows the express frame and precedes the
    // frame that had not started
    foreach (env.monitors[Busy].packets[i]) begin
      sl_tb_packet packet = env.monitors[Busy].packets[i];
      if (packet.id == long_frame.id && !packet.is_stop) long_end = packet.t_end;
      if (packet.id == next_frame.id && !packet.is_stop) next_start = packet.t_start;
      if (packet.is_stop && packet.id == stop.id) stop_start = packet.t_start;
    end
    if (long_end < 0.0 || stop_start < 0.0 || next_start < 0.0)
      sl_tb_log::error("busy port: the express frame, the stop or the next frame is missing");
    else begin
      if (stop_start < long_end)
        sl_tb_log::error("busy port: the stop started before the express frame ended");
      if (next_start < stop_start)
        sl_tb_log::error("busy port: the frame that had not started went ahead of the stop");
      measured($sformatf("busy port %0d: stop started %0.1f ns after the express frame ended, %0.1f ns after its first byte arrived",
                         Busy, stop_start - long_end, stop_start - stop.t_first_byte));
    end
    if (stop.stop != null && stop.stop.seen[Held])
      sl_tb_log::error("the stop left the port held in reset");
    measured($sformatf("idle egress worst %0.1f ns (bound %0.0f) over %0d copies",
                       env.model.estop.worst_idle, env.model.estop.IdleBound,
                       env.model.estop.idle_count));
    if (env.model.estop.idle_count < NumPorts - 3)
      sl_tb_log::error($sformatf("only %0d copies reached an idle egress", env.model.estop.idle_count));
  endtask
endclass

// =============================================================================
// top_estop_v1: stops 1 ns apart and together on two ports
// =============================================================================

class sl_tb_test_estop_v1 extends sl_tb_test_tsn;
  function new(sl_tb_env env);
    super.new(env, "top_estop_v1", 0);
  endfunction

  virtual function void clocks();
    int ports_apart[] = '{0, 1};
    int ports_together[] = '{2, 3};
    env.random_clocks();
    same_clock(ports_apart, int'($urandom_range(100, 0)) - 50, 1.0);
    same_clock(ports_together, int'($urandom_range(100, 0)) - 50, 0.0);
  endfunction

  // Stops from ports a and b, started at one edge of a
  task pair(int a, int b, real apart, bit lower_first);
    sl_tb_frame first = make_stop($urandom_range(128, MinFrameBytes));
    sl_tb_frame second = make_stop($urandom_range(128, MinFrameBytes));
    realtime    start_edge = next_edge(a, $realtime + 200.0);
    real        in_gap;

    void'(send_at(a, first, start_edge, 0));
    void'(send_at(b, second, start_edge + apart / 2.0, 0));
    wait_ns(3000.0);
    in_gap = second.t_first_byte - first.t_first_byte;
    if (first.stop == null || second.stop == null) begin
      sl_tb_log::error($sformatf("ports %0d and %0d: a stop was not recognised", a, b));
      return;
    end
    if (!first.stop.seen[b] || !second.stop.seen[a]) begin
      sl_tb_log::error($sformatf("ports %0d and %0d: a stop did not reach the other port", a, b));
      return;
    end
    measured($sformatf("stops on ports %0d and %0d %0.2f ns apart: %0.1f ns to port %0d, %0.1f ns to port %0d (bound 100)",
                       a, b, in_gap, first.stop.t_out[b] - first.t_first_byte, b,
                       second.stop.t_out[a] - second.t_first_byte, a));
    if (first.stop.t_out[b] - first.t_first_byte > 100.0 ||
        second.stop.t_out[a] - second.t_first_byte > 100.0)
      sl_tb_log::error($sformatf("ports %0d and %0d: a stop took over 100 ns to the other's idle egress",
                                 a, b));
    for (int p = 0; p < NumPorts; p++) begin
      if (p == a || p == b) continue;
      if (!first.stop.seen[p] || !second.stop.seen[p])
        sl_tb_log::error($sformatf("egress port %0d lost one of the stops of ports %0d and %0d", p,
                                   a, b));
      else if (lower_first && first.stop.t_out[p] > second.stop.t_out[p])
        sl_tb_log::error($sformatf("egress port %0d sent the stop of port %0d before that of port %0d, which tied with it",
                                   p, b, a));
    end
  endtask

  virtual task body();
    enable_stops('1);
    pair(0, 1, 1.0, 1'b0);
    pair(2, 3, 0.0, 1'b1);
    pair(1, 0, -1.0, 1'b0);
    pair(3, 2, 0.0, 1'b0);
  endtask
endclass

// =============================================================================
// top_estop_errors: bad FCS, resets in mid-stop, two stops at once, injection
// =============================================================================

class sl_tb_test_estop_errors extends sl_tb_test_tsn;
  function new(sl_tb_env env);
    super.new(env, "top_estop_errors", 0);
  endfunction

  virtual function void clocks();
    int together[] = '{2, 3};
    env.random_clocks();
    same_clock(together, int'($urandom_range(100, 0)) - 50, 0.0);
  endfunction

  virtual task body();
    sl_tb_frame stop;
    sl_tb_frame other;
    realtime    start_edge;
    int         stream = $urandom_range(NumStreams - 1, 0);
    longint     period = 20000;
    longint     start;

    enable_stops('1);
    set_template();

    // Ingress FCS found bad after forwarding started
    stop = make_stop(200);
    stop.bad_fcs = 1'b1;
    send(0, stop);
    wait_ns(2000.0);

    // Ingress port reset in mid-stop
    stop = make_stop(256);
    send(1, stop);
    while (env.drivers[1].current != stop || env.drivers[1].lane_index < 100)
      @(posedge env.port_vif[1].clk);
    reset_port(1, 8, 1'b1, null);
    settle_port(1);

    // Egress port reset while it sends a stop
    stop = make_stop(256);
    send(0, stop);
    wait_sending(2, 64, 1'b0, "stop");
    reset_port(2, 8, 1'b1, null);
    settle_port(2);
    env.drain();

    // Two stops in one cycle, lower port first everywhere
    stop  = make_stop(100);
    other = make_stop(120);
    start_edge  = next_edge(2, $realtime + 200.0);
    void'(send_at(2, stop, start_edge, 0));
    void'(send_at(3, other, start_edge, 0));
    wait_ns(3000.0);
    for (int p = 0; p < NumPorts; p++)
      if (p != 2 && p != 3 && stop.stop != null && other.stop != null &&
          stop.stop.seen[p] && other.stop.seen[p] && stop.stop.t_out[p] > other.stop.t_out[p])
        sl_tb_log::error($sformatf("egress port %0d sent the stop of port 3 before that of port 2 from the same cycle",
                                   p));

    // An ingress stop meeting an injected stop from a critical stream
    tag_stream(stream, NumPorts'(1), 0, '0, 3'b000);
    start = start_after(env.clock_model.now() + 3000.0, period);
    watch_stream(stream, start, period, 1000, 1'b1, 1);
    stop = make_stop(80);
    void'(send_at(0, stop, sim_at(real'(start + 1000)) + 20.0, 0));
    wait_until(sim_at(real'(start + 1000)) + 3000.0);
    env.write(reg_stream(stream, StreamWdCtrl), 32'h0);
    check_irq(IrqWdAlarm, "an alarm of a critical stream");
    env.write(RegWdAlarm, 32'h1);
    env.axi.cycles(4);
    if (env.time_vif.wd_alarm !== 1'b0) sl_tb_log::error("wd_alarm_o high after WD_ALARM was cleared");
    check_irq(IrqEstop, "emergency stops");
  endtask
endclass

// =============================================================================
// top_estop_preempt: stops against maximum-size preemptable frames everywhere
// =============================================================================

class sl_tb_test_estop_preempt extends sl_tb_test_tsn;
  localparam int Stops = 24;

  function new(sl_tb_env env);
    super.new(env, "top_estop_preempt", 60);
  endfunction

  virtual task body();
    sl_tb_estop estop = env.model.estop;

    // Port 0 sends only stops. Every other port loads the next one with
    // preemptable frames, and the last loads ports 0 and 1.
    for (int p = 0; p < NumPorts; p++) begin
      env.write(reg_port(p, PortQueuePreempt), 32'h01);
      env.sb.fragments_required[p] = 1'b1;
    end
    for (int p = 1; p < NumPorts; p++)
      env.set_default_mask(p, p == NumPorts - 1 ? NumPorts'(3) : NumPorts'(1) << (p + 1));
    enable_stops('1);
    estop.busy_bound = 250.0;
    for (int p = 1; p < NumPorts; p++)
      for (int i = 0; i < frames_per_port; i++) begin
        sl_tb_frame frame = make(1518, unicast_da());
        frame.gap = 16;
        send(p, frame);
      end
    wait_ns(4000.0);

    // Each stop is started so that it reaches one egress near the tail of
    // its frame, and every other egress at some point of theirs
    for (int i = 0; i < Stops; i++) begin
      int         target = 1 + i % (NumPorts - 1);
      int         remaining = 110 + (i * 37) % 200;
      sl_tb_frame stop = make_stop($urandom_range(128, MinFrameBytes));
      wait_sending(target, 1518 - remaining, 1'b1, "preemptable frame");
      void'(send_at(0, stop, $realtime, 0));
      wait_ns(2500.0);
    end
    env.drain();
    measured($sformatf("stops %0d, copies on a busy egress %0d worst %0.1f ns (bound 250), %0d arriving in the unsplittable tail worst %0.1f ns, %0d preempted frames",
                       Stops, estop.busy_count, estop.worst_busy, estop.tail_count, estop.worst_tail,
                       total_preempted()));
    if (estop.tail_count == 0)
      sl_tb_log::error("no stop arrived during the unsplittable tail of a preemptable frame");
  endtask

  function int total_preempted();
    int total = 0;
    foreach (env.monitors[p]) total += env.monitors[p].preempted_frames;
    return total;
  endfunction
endclass

// =============================================================================
// Watchdog tests
// =============================================================================

virtual class sl_tb_test_wd extends sl_tb_test_tsn;
  localparam int Dest = 0;

  function new(sl_tb_env env, string name, int default_frames);
    super.new(env, name, default_frames);
  endfunction

  function int pick_stream(ref int used[$]);
    int s;
    if (used.size() >= NumStreams) begin
      sl_tb_log::error("the test asks for more streams than the build has");
      return 0;
    end
    do s = $urandom_range(NumStreams - 1, 0); while (s inside {used});
    used.push_back(s);
    return s;
  endfunction

  // Frames of a stream at random instants from start to stop, spaced so
  // that the line is free for each
  function void random_frames(int port, int streams[$], realtime from, realtime stop_at,
                              int min_gap_ns = 150, int max_gap_ns = 700);
    realtime t = from;
    int      seq = 0;
    while (t < stop_at) begin
      int         len = $urandom_range(300, MinFrameBytes);
      sl_tb_frame frame = stream_frame(streams[$urandom_range(streams.size() - 1, 0)], seq++, len);
      void'(send_at(port, frame, t, $urandom_range(1, 0) * 4));
      t += len * 0.8 + 40.0 + $urandom_range(max_gap_ns, min_gap_ns);
    end
  endfunction

  // A frame whose stamp lands just after the ptp time target
  function sl_tb_frame frame_stamped(int port, int stream, real target, int len, int lane = 0,
                                     int seq = 0, bit bad_fcs = 1'b0);
    sl_tb_frame frame = stream_frame(stream, seq, len);
    realtime    period = env.port_vif[port].period_ns;
    realtime    start_edge = sim_at(target - 0.8 * (lane == 0 ? 7 : 3)) - (lane == 0 ? 1 : 2) * period;
    frame.bad_fcs = bad_fcs;
    void'(send_at(port, frame, start_edge, lane));
    return frame;
  endfunction
endclass

// =============================================================================
// top_wd_verdicts: early, on time, late and missing on both lanes
// =============================================================================

class sl_tb_test_wd_verdicts extends sl_tb_test_wd;
  localparam int EdgeCases = 12;

  function new(sl_tb_env env);
    super.new(env, "top_wd_verdicts", 0);
  endfunction

  virtual task body();
    int      used[$];
    int      streams[$];
    longint  periods[4] = '{2048, 4096, 3000, 10000};
    longint  windows[4] = '{512, 3000, 100, 5000};
    real     now;
    realtime stop_at;
    int      edge_port = NumPorts - 1;

    wait_locked();
    env.write(RegWdCtrl, 32'h1);
    now = env.clock_model.now();
    foreach (periods[i]) begin
      int s = pick_stream(used);
      streams.push_back(s);
      tag_stream(s, NumPorts'(1) << Dest, 0, '0, 3'b000);
      watch_stream(s, start_after(now + 4000.0, periods[i]) + $urandom_range(periods[i] - 1, 0),
                   periods[i], windows[i]);
    end

    // Random arrivals from every port but the destination and the edge port,
    // spaced so that together they stay below line rate at the destination
    stop_at = $realtime + 30000.0;
    for (int p = 1; p < edge_port; p++)
      random_frames(p, streams, $realtime + 2000.0, stop_at, 150 * edge_port / 2,
                    700 * edge_port / 2);

    // Frames within 0.2 ns before or after an open, a close or a midpoint,
    // each on its own stream placed around the frame's known stamp. The start
    // edge is chosen among the next ones for the fraction of its stamp.
    for (int c = 0; c < EdgeCases; c++) begin
      int      s = pick_stream(used);
      int      lane = (c % 2) * 4;
      bit      below = (c / 3) % 2;
      longint  period = 4096;
      longint  window = 1024;
      realtime start_edge = next_edge(edge_port, $realtime + 3000.0 + c * 1500.0);
      real     stamp = stamp_for(edge_port, start_edge, lane);
      longint  mark;
      longint  start;
      sl_tb_frame frame;
      for (int tries = 0; tries < 64; tries++) begin
        real fraction = stamp - $floor(stamp);
        if (below ? fraction > 0.8 : fraction < 0.2) break;
        start_edge += env.port_vif[edge_port].period_ns;
        stamp = stamp_for(edge_port, start_edge, lane);
      end
      mark = below ? longint'($ceil(stamp)) : longint'($floor(stamp));
      case (c % 3)
        0:       start = mark - period;
        1:       start = mark - window - period;
        default: start = mark - (period - window) / 2 - window - period;
      endcase
      tag_stream(s, NumPorts'(1) << Dest, 0, '0, 3'b000);
      watch_stream(s, start, period, window);
      frame = stream_frame(s, c, $urandom_range(200, MinFrameBytes));
      frame.not_before = start_edge - 0.05;
      frame.force_lane = lane;
      frame.immediate  = 1'b1;
      send(edge_port, frame);
      wait_until(start_edge + 1000.0);
    end
    wait_until(stop_at + 2000.0);
  endtask
endclass

// =============================================================================
// top_wd_missing_latency: 32 closes in one microsecond and 32 at one instant
// =============================================================================

class sl_tb_test_wd_missing_latency extends sl_tb_test_wd;
  localparam int     Group = 32;
  localparam longint Period = 32768;
  localparam longint Window = 1000;

  function new(sl_tb_env env);
    super.new(env, "top_wd_missing_latency", 0);
  endfunction

  // Every port's header arrives together, shortly before a close
  task headers_together(int stream, real close);
    realtime t = sim_at(close - 60.0);
    for (int p = 0; p < NumPorts; p++) void'(send_at(p, stream_frame(stream, p, 64), t, 0));
  endtask

  // The same 32 streams serve both groups, so the small build has room
  virtual task body();
    int     used[$];
    int     group[$];
    int     busy;
    real    spread_from;
    real    instant;
    int     before_count;

    wait_locked();
    spread_from = $ceil(env.clock_model.now() + 20000.0);
    busy = pick_stream(used);
    tag_stream(busy, NumPorts'(1) << Dest, 0, '0, 3'b000);
    watch_stream(busy, longint'(spread_from) - 3000, Period, 30000);
    for (int i = 0; i < Group; i++) begin
      group.push_back(pick_stream(used));
      watch_stream(group[i], longint'(spread_from) + longint'(i * 31.25) - Window, Period, Window);
    end
    before_count = env.wd.pulses;
    wait_until(sim_at(spread_from + 500.0) - 400.0);
    headers_together(busy, spread_from + 500.0);
    wait_until(sim_at(spread_from + 1500.0));

    // Then all 32 at one instant
    instant = $ceil(env.clock_model.now() + 12000.0);
    foreach (group[i]) watch_stream(group[i], longint'(instant) - Window, Period, Window);
    wait_until(sim_at(instant) - 400.0);
    headers_together(busy, instant);
    wait_until(sim_at(instant) + 2500.0);

    measured($sformatf("%0d missing flags, worst close to flag %0.1f ns (bound 80)",
                       env.wd.pulses - before_count, env.wd.worst_missing_ns));
    if (env.wd.pulses - before_count != 2 * Group)
      sl_tb_log::error($sformatf("%0d missing flags, expected %0d", env.wd.pulses - before_count,
                                 2 * Group));
    check_irq(IrqWdMissing, "missing windows");
  endtask
endclass

// =============================================================================
// top_wd_time_step: steps, a rate change and a slew with frames in flight
// =============================================================================

class sl_tb_test_wd_time_step extends sl_tb_test_wd;
  function new(sl_tb_env env);
    super.new(env, "top_wd_time_step", 0);
  endfunction

  // A step applied while port 1 is receiving a frame. The next request
  // waits for the core edge that applies this one, which it would replace.
  task step_in_flight(real delta);
    while (env.drivers[1].current == null) @(posedge env.port_vif[1].clk);
    env.clock_model.step(delta);
    sl_tb_log::info($sformatf("time step of %0.1f ns", delta));
    do env.axi.cycles(1); while (env.clock_model.step_pending);
  endtask

  // A step 20 ns after the delimiter of a frame on port 1, so the frame is
  // judged after the step and its stamp is moved into the new time base
  task step_after_delimiter(real delta);
    sl_tb_frame frame;
    while (env.drivers[1].current == null) @(posedge env.port_vif[1].clk);
    frame = env.drivers[1].current;
    wait_until(frame.t_sfd + 20.0);
    env.clock_model.step(delta);
    sl_tb_log::info($sformatf("time step of %0.1f ns, %0.1f ns after a delimiter", delta,
                              $realtime - frame.t_sfd));
    do env.axi.cycles(1); while (env.clock_model.step_pending);
  endtask

  virtual task body();
    int      used[$];
    int      streams[$];
    realtime from;

    wait_locked();
    streams.push_back(pick_stream(used));
    streams.push_back(pick_stream(used));
    foreach (streams[i]) tag_stream(streams[i], NumPorts'(1) << Dest, 0, '0, 3'b000);
    watch_stream(streams[0], start_after(env.clock_model.now() + 3000.0, 4096), 4096, 2048);
    watch_stream(streams[1], start_after(env.clock_model.now() + 3000.0, 3072), 3072, 1000);

    from = $realtime;
    for (int p = 1; p < NumPorts; p++)
      random_frames(p, streams, from + 1000.0, from + 60000.0, 100 * NumPorts, 450 * NumPorts);

    wait_until(from + 5000.0);
    step_in_flight(-100.0);
    wait_until(from + 10000.0);
    step_in_flight(6.0);
    wait_until(from + 13000.0);
    step_in_flight(0.2);
    wait_until(from + 15000.0);
    step_in_flight(-0.2);
    wait_until(from + 17000.0);
    step_in_flight(-6.0);
    wait_until(from + 19000.0);
    env.clock_model.set_rate(50.0e-6);
    sl_tb_log::info("rate change of 50 ppm");
    wait_until(from + 26000.0);
    env.clock_model.slew(0.05, 2000);
    sl_tb_log::info("slew of 0.05 ns per cycle for 2000 cycles");
    wait_until(from + 36000.0);
    step_in_flight(5000.0);
    wait_until(from + 46000.0);
    env.clock_model.set_rate(0.0);
    sl_tb_log::info("rate change back to 0 ppm");
    wait_until(from + 50000.0);
    step_after_delimiter(6.0);
    wait_until(from + 54000.0);
    step_after_delimiter(-6.0);
    wait_until(from + 62000.0);
    measured($sformatf("%0d stamps through steps of -100, +6, +0.2, -0.2, -6 and +5000 ns, a 50 ppm rate change, a slew of 0.05 ns per cycle and steps of +6 and -6 ns just after a delimiter, worst error %0.4f ns (bound 0.8)",
                       env.wd.stamps_checked, env.wd.worst_stamp_error));
  endtask
endclass

// =============================================================================
// top_wd_replicas: both replicas in one cycle, one failing its CRC
// =============================================================================

class sl_tb_test_wd_replicas extends sl_tb_test_wd;
  localparam int     Windows = 10;
  localparam longint Period = 8192;
  localparam longint Window = 2048;

  function new(sl_tb_env env);
    super.new(env, "top_wd_replicas", 0);
  endfunction

  virtual function void clocks();
    int pair[] = '{1, 2};
    env.random_clocks();
    same_clock(pair, int'($urandom_range(100, 0)) - 50, 0.0);
  endfunction

  virtual task body();
    int     used[$];
    int     s;
    longint start;

    wait_locked();
    s = pick_stream(used);
    tag_stream(s, NumPorts'(1) << 3, 0, '0, 3'b000);
    start = start_after(env.clock_model.now() + 4000.0, Period);
    watch_stream(s, start, Period, Window);

    // Window k gets both replicas at one edge. Odd windows lose one replica
    // to a bad FCS, the last loses both.
    for (int k = 0; k < Windows; k++) begin
      real        target = start + k * Period + 500.0 + $urandom_range(800, 0);
      int         lane = (k % 2) * 4;
      realtime    start_edge = next_edge(1, sim_at(target) - 20.0);
      sl_tb_frame first = stream_frame(s, k, $urandom_range(300, MinFrameBytes));
      sl_tb_frame second = stream_frame(s, k, first.len);
      if (k % 4 == 1) first.bad_fcs = 1'b1;
      if (k % 4 == 3) second.bad_fcs = 1'b1;
      if (k == Windows - 1) begin
        first.bad_fcs  = 1'b1;
        second.bad_fcs = 1'b1;
      end
      void'(send_at(1, first, start_edge, lane));
      void'(send_at(2, second, start_edge, lane));
      wait_until(sim_at(start + (k + 1) * Period) - 200.0);
    end
    wait_until(sim_at(start + Windows * Period + Window) + 2500.0);
    measured($sformatf("%0d windows with both replicas at one edge, %0d stamps checked, worst error %0.4f ns, missing flags %0d",
                       Windows, env.wd.stamps_checked, env.wd.worst_stamp_error, env.wd.pulses));
  endtask
endclass

// =============================================================================
// top_wd_drop: early and late frames dropped under reason 4
// =============================================================================

class sl_tb_test_wd_drop extends sl_tb_test_wd;
  localparam longint Period = 4096;
  localparam longint Window = 1024;

  function new(sl_tb_env env);
    super.new(env, "top_wd_drop", 0);
  endfunction

  virtual task body();
    int     used[$];
    int     s;
    longint start;
    int     kinds[3];

    wait_locked();
    s = pick_stream(used);
    tag_stream(s, NumPorts'(6), 0, '0, 3'b100);
    start = start_after(env.clock_model.now() + 4000.0, Period);
    watch_stream(s, start, Period, Window);

    // Early frames fall in the second half of a gap, late ones in the first
    for (int k = 1; k <= 12; k++) begin
      int  kind = k % 3;
      real open = start + k * Period;
      real target = kind == 0 ? open - 500.0 : kind == 1 ? open + 400.0 : open + Window + 500.0;
      void'(frame_stamped(k % 2 ? 0 : 3, s, target, $urandom_range(200, MinFrameBytes),
                          (k / 2) % 2 * 4, k));
      kinds[kind]++;
      wait_until(sim_at(open + Period) - 1000.0);
    end
    wait_until(sim_at(start + 13 * Period) + 2500.0);
    measured($sformatf("%0d early, %0d on-time and %0d late frames sent, DROP_WATCHDOG expected %s",
                       kinds[0], kinds[1], kinds[2],
                       sl_tb_range_text(env.wd.drop_watchdog[s])));
    if (env.wd.drop_watchdog[s].lo != kinds[0] + kinds[2])
      sl_tb_log::error($sformatf("the model drops %0d frames, %0d were sent early or late",
                                 env.wd.drop_watchdog[s].lo, kinds[0] + kinds[2]));
  endtask
endclass

// =============================================================================
// top_wd_port_reset: a port reset at each point of an on-time frame
// =============================================================================

class sl_tb_test_wd_port_reset extends sl_tb_test_wd;
  localparam longint Period = 16384;
  localparam longint Window = 6000;
  localparam int     Port = 1;
  localparam int     FrameBytes = 282;

  // Each reset lands this many port cycles after the delimiter. Up to 5 it
  // cuts the frame before its header record is formed.
  localparam int     EarlyOffsets[6] = '{1, 2, 3, 4, 5, 6};
  localparam int     Offsets[8] = '{7, 8, 10, 12, 16, 24, 30, 34};

  bit                early;

  function new(sl_tb_env env, bit early);
    super.new(env, early ? "top_wd_port_reset_early" : "top_wd_port_reset", 0);
    this.early = early;
  endfunction

  // One stream per case, each frame stamped 300 ns into a window. A reset
  // that cuts the frame leaves the window missing, flagged within 80 ns of
  // its close. A reset 2100 ns after the frame's end, when the frame has
  // surely been stored, leaves the window satisfied. One cycle after the end
  // either is allowed.
  virtual task body();
    int used[$];
    int offsets[$];
    int cases;

    if (early) foreach (EarlyOffsets[i]) offsets.push_back(EarlyOffsets[i]);
    else foreach (Offsets[i]) offsets.push_back(Offsets[i]);
    cases = early ? offsets.size() : offsets.size() + 2;

    for (int c = 0; c < cases; c++) begin
      int         s = pick_stream(used);
      longint     start;
      sl_tb_frame frame;

      // Each case waits for the replica of the port to lock again
      wait_locked();
      start = start_after(env.clock_model.now() + 3000.0, Period);
      tag_stream(s, NumPorts'(1) << Dest, 0, '0, 3'b000);
      watch_stream(s, start, Period, Window);
      frame = frame_stamped(Port, s, real'(start) + 300.0, FrameBytes, 0, c);
      wait (env.drivers[Port].current == frame);

      if (c < offsets.size()) begin
        repeat (offsets[c]) @(posedge env.port_vif[Port].clk);
      end else begin
        wait (env.drivers[Port].current != frame);
        @(posedge env.port_vif[Port].clk);
        if (c == cases - 1) wait_ns(2100.0);
      end
      reset_port(Port, 8, 1'b1, null);
      measured($sformatf(
               "case %0d: reset %0d port cycles after the delimiter, header record %s",
               c,
               int'((env.drivers[Port].reset_start - frame.t_sfd) / env.port_vif[Port].period_ns),
               frame.wd == null ? "cut" : "kept"
               ));
      settle_port(Port);
      wait_until(sim_at(real'(start + Window)) + 3000.0);
    end
    measured($sformatf("%0d resets of port %0d, each on a frame of its own watched stream", cases,
                       Port));
  endtask
endclass

// =============================================================================
// top_wd_alarm: a critical stream reaches its miss threshold
// =============================================================================

class sl_tb_test_wd_alarm extends sl_tb_test_wd;
  localparam longint Period = 4096;
  localparam longint Window = 1000;
  localparam int     Threshold = 3;

  function new(sl_tb_env env);
    super.new(env, "top_wd_alarm", 0);
  endfunction

  virtual task body();
    int        used[$];
    int        s;
    longint    start;
    bit [31:0] value;
    bit [NumPorts-1:0] mask = NumPorts'(6);

    wait_locked();
    enable_stops(mask);
    set_template();
    s = pick_stream(used);
    tag_stream(s, NumPorts'(1) << Dest, 0, '0, 3'b000);
    start = start_after(env.clock_model.now() + 3000.0, Period);
    watch_stream(s, start, Period, Window, 1'b1, Threshold);

    // One satisfied window first, then misses up to the threshold
    void'(frame_stamped(1, s, start + 300.0, 100));
    wait_until(sim_at(start + Threshold * Period + Window) + 600.0);
    env.read_into(reg_stream(s, StreamWdStatus), value);
    if (value[15:8] != Threshold || !value[0])
      sl_tb_log::error($sformatf("WD_STATUS reads %08h, expected armed with %0d misses", value,
                                 Threshold));
    env.write(reg_stream(s, StreamWdCtrl), 32'h0);
    if (env.time_vif.wd_alarm !== 1'b1) sl_tb_log::error("wd_alarm_o low after the threshold");
    env.read_into(RegWdAlarm, value);
    if (!value[0] || value[31:16] != s)
      sl_tb_log::error($sformatf("WD_ALARM reads %08h, expected stream %0d raised", value, s));
    wait_ns(2000.0);
    if (env.time_vif.wd_alarm !== 1'b1) sl_tb_log::error("wd_alarm_o fell before WD_ALARM was cleared");
    check_irq(IrqWdAlarm, "the alarm");
    env.write(RegWdAlarm, 32'h1);
    env.axi.cycles(4);
    if (env.time_vif.wd_alarm !== 1'b0) sl_tb_log::error("wd_alarm_o high after WD_ALARM was cleared");
    env.read_into(RegWdAlarm, value);
    if (value[0]) sl_tb_log::error($sformatf("WD_ALARM reads %08h after it was cleared", value));
    env.drain();

    foreach (env.model.estop.stops[i]) begin
      sl_tb_stop stop = env.model.estop.stops[i];
      if (!stop.injected) continue;
      for (int p = 0; p < NumPorts; p++)
        if (stop.seen[p])
          measured($sformatf("injected stop on port %0d %0.1f ns after the alarm, reason code %0d",
                             p, stop.t_out[p] - env.wd.alarm_rise_sim, stop.reason_seen));
    end
    if (env.wd.alarm_seen)
      measured($sformatf("alarm %0.1f ns after the flag of the window reaching the threshold",
                         env.wd.alarm_rise_sim - env.wd.alarm_due_sim));
    if (env.model.estop.injected != 1)
      sl_tb_log::error($sformatf("%0d injected stops expected, 1 wanted", env.model.estop.injected));
  endtask
endclass

// =============================================================================
// top_wd_v2: a short port reset while windows close
// =============================================================================

class sl_tb_test_wd_v2 extends sl_tb_test_wd;
  function new(sl_tb_env env);
    super.new(env, "top_wd_v2", 0);
  endfunction

  virtual task body();
    int      used[$];
    int      first[$];
    int      second[$];
    realtime from;

    wait_locked();
    for (int i = 0; i < 8; i++) begin
      int     s = pick_stream(used);
      longint period = 2048 + 256 * i;
      tag_stream(s, NumPorts'(1) << Dest, 0, '0, 3'b000);
      watch_stream(s, start_after(env.clock_model.now() + 3000.0, period) + 64 * i, period, 600);
      if (i < 4) first.push_back(s);
      else second.push_back(s);
    end
    from = $realtime;
    random_frames(1, first, from + 1000.0, from + 24000.0, 200, 600);
    random_frames(2, second, from + 1000.0, from + 24000.0, 200, 600);
    wait_until(from + 9000.0);
    reset_port(1, 20, 1'b1, null);
    settle_port(1);
    wait_until(from + 27000.0);
    measured($sformatf("missing flags %0d across a reset of port 1, worst close to flag %0.1f ns (bound 80)",
                       env.wd.pulses, env.wd.worst_missing_ns));
  endtask
endclass

// =============================================================================
// top_wd_v3: late missing events from a failed frame and from a port reset
// =============================================================================

class sl_tb_test_wd_v3 extends sl_tb_test_wd;
  localparam longint Period = 20000;
  localparam longint Window = 5000;

  function new(sl_tb_env env);
    super.new(env, "top_wd_v3", 0);
  endfunction

  virtual task body();
    int         used[$];
    int         s;
    longint     start;
    sl_tb_frame frame;

    wait_locked();
    s = pick_stream(used);
    tag_stream(s, NumPorts'(1) << 3, 0, '0, 3'b000);
    start = start_after(env.clock_model.now() + 4000.0, Period);
    watch_stream(s, start, Period, Window);

    // Window 0: a maximum-size frame 100 ns before the close fails its CRC
    void'(frame_stamped(1, s, start + Window - 100.0, 1518, 0, 0, 1'b1));

    // Window 1: a frame on time by its header is cut by a port reset after
    // the close
    frame = frame_stamped(2, s, start + Period + Window - 300.0, 1518, 0, 1);
    wait_until(sim_at(start + Period + Window) + 200.0);
    if (frame.wd == null || !frame.wd.matched || frame.wd.given != VerdictOnTime)
      sl_tb_log::error("the frame cut by the reset had no on-time verdict before the reset");
    reset_port(2, 10, 1'b1, null);
    settle_port(2);

    // Window 2 is satisfied
    void'(frame_stamped(1, s, start + 2 * Period + 1000.0, 300, 4, 2));
    wait_until(sim_at(start + 3 * Period) + 2500.0);
    measured($sformatf("late missing flags %0d, worst %0.1f ns after the close (bound 2000)",
                       env.wd.late_pulses, env.wd.worst_late_missing_ns));
    if (env.wd.late_pulses != 2)
      sl_tb_log::error($sformatf("%0d late missing flags, expected 2", env.wd.late_pulses));
  endtask
endclass

// =============================================================================
// top_wd_v5: a 1 us backward step with drop on verdict
// =============================================================================

class sl_tb_test_wd_v5 extends sl_tb_test_wd;
  localparam longint Period = 4096;
  localparam longint Window = 1024;

  function new(sl_tb_env env);
    super.new(env, "top_wd_v5", 0);
  endfunction

  virtual task body();
    int         used[$];
    int         s;
    longint     start;
    real        close;
    sl_tb_frame frames[$];

    wait_locked();
    s = pick_stream(used);
    tag_stream(s, NumPorts'(1) << 3, 0, '0, 3'b100);
    start = start_after(env.clock_model.now() + 4000.0, Period);
    watch_stream(s, start, Period, Window);

    // The step goes back from 1,500 ns after a close, so the time after it
    // runs through the late half of the gap again
    close = start + Window;
    void'(frame_stamped(1, s, start + 200.0, 100, 0, 0));
    wait_until(sim_at(close + 1500.0));
    env.clock_model.step(-1000.0);
    env.axi.cycles(2);
    for (int i = 0; i < 3; i++)
      frames.push_back(frame_stamped(1 + i % 2, s, close + 800.0 + 150.0 * i, 80, 4 * (i % 2),
                                     i + 1));
    wait_until($realtime + 3000.0);
    foreach (frames[i])
      if (frames[i].wd == null || frames[i].wd.allowed != VerdictBitNone)
        sl_tb_log::error($sformatf("%s: the model expects a verdict below engine time",
                                   frames[i].describe()));
    wait_until(sim_at(start + 3 * Period) + 2500.0);
    measured($sformatf("%0d frames below engine time after a 1,000 ns backward step, WD_NO_VERDICT expected %s",
                       frames.size(), sl_tb_range_text(env.wd.no_verdict[s])));
  endtask
endclass

// =============================================================================
// Preemption tests
// =============================================================================

virtual class sl_tb_test_preempt extends sl_tb_test_tsn;
  localparam real WaitBound = (127 + 4 + 15) * 0.8;
  localparam int  ExpressPcp = 7;

  function new(sl_tb_env env, string name, int default_frames);
    super.new(env, name, default_frames);
  endfunction

  // Queue 0 is preemptable and leaves as fragments
  task preempt_queue0(int port);
    env.write(reg_port(port, PortQueuePreempt), 32'h01);
    env.sb.fragments_required[port] = 1'b1;
  endtask

  // Express frames take queue 7 by their PCP, untagged frames queue 0
  function sl_tb_frame express_frame(int len);
    sl_tb_frame frame = make(len, unicast_da());
    vlan(frame, ExpressPcp, $urandom_range(4094, 1));
    return frame;
  endfunction

  function int preempted();
    int total = 0;
    foreach (env.monitors[p]) total += env.monitors[p].preempted_frames;
    return total;
  endfunction
endclass

// =============================================================================
// top_preempt_loopback: fragments looped into another port and reassembled
// =============================================================================

class sl_tb_test_preempt_loopback extends sl_tb_test_preempt;
  localparam int Source = 0;
  localparam int Looped = 1;
  localparam int Receiver = 2;
  localparam int Express = 3;

  function new(sl_tb_env env);
    super.new(env, "top_preempt_loopback", 40);
  endfunction

  // The looped receiver runs on the transmitter's clock, 1 ns later
  virtual function void clocks();
    int pair[] = '{Looped, Receiver};
    env.random_clocks();
    same_clock(pair, int'($urandom_range(100, 0)) - 50, 1.0);
  endfunction

  virtual task body();
    sl_tb_frame calibration[$];
    sl_tb_frame loaded[$];
    real        lowest = 1.0e9;
    real        highest = 0.0;
    real        worst = 0.0;
    int         waited = 0;

    env.drivers[Receiver].loop_from = env.port_vif[Looped];
    env.sb.loop_to[Looped] = Receiver;
    preempt_queue0(Looped);
    env.set_default_mask(Source, NumPorts'(1) << Looped);
    env.set_default_mask(Express, NumPorts'(1) << Looped);
    env.set_default_mask(Receiver, NumPorts'(1) << Express);

    // Latency of an express frame through an idle port, Terminate to Start
    for (int i = 0; i < 8; i++) begin
      sl_tb_frame frame = express_frame($urandom_range(200, MinFrameBytes));
      send(Express, frame);
      env.wait_delivered(frame);
      calibration.push_back(frame);
    end
    foreach (calibration[i]) begin
      real latency = calibration[i].dest[Looped].t_out - calibration[i].t_end;
      if (latency < lowest) lowest = latency;
      if (latency > highest) highest = latency;
    end

    // Maximum-size preemptable frames with express frames in between
    for (int i = 0; i < frames_per_port; i++) begin
      sl_tb_frame frame = make(i % 4 == 3 ? $urandom_range(1518, 128) : 1518, unicast_da());
      frame.gap = 100;
      send(Source, frame);
    end
    for (int i = 0; i < frames_per_port; i++) begin
      sl_tb_frame frame = express_frame($urandom_range(200, MinFrameBytes));
      frame.gap = gap_for_load(frame.len, 0.08);
      send(Express, frame);
      loaded.push_back(frame);
    end
    env.drain();

    // Wait from when the frame could have started, had the line been free
    foreach (loaded[i]) begin
      sl_tb_expect entry = loaded[i].dest[Looped];
      real         wait_ns;
      if (entry == null || !entry.done) continue;
      wait_ns = entry.t_out - (loaded[i].t_end + lowest);
      waited++;
      if (wait_ns > worst) worst = wait_ns;
    end
    measured($sformatf("express latency on an idle port %0.1f to %0.1f ns, worst express wait %0.1f ns over %0d frames (bound %0.1f plus the latency spread %0.1f), %0d preemptable frames sent in fragments",
                       lowest, highest, worst, waited, WaitBound, highest - lowest, preempted()));
    if (worst > WaitBound + (highest - lowest))
      sl_tb_log::error($sformatf("an express frame waited %0.1f ns behind preemptable traffic, bound %0.1f ns",
                                 worst, WaitBound + (highest - lowest)));
    if (env.monitors[Looped].preempted_frames == 0)
      sl_tb_log::error("no preemptable frame left the looped port in more than one fragment");
  endtask
endclass

// =============================================================================
// top_preempt_line_rate: express and preemptable frames at line rate
// =============================================================================

class sl_tb_test_preempt_line_rate extends sl_tb_test_preempt;
  function new(sl_tb_env env);
    super.new(env, "top_preempt_line_rate", 120);
  endfunction

  virtual task body();
    int    map[NumPorts];
    real   total = 0.0;
    string line = "";

    derangement(map);
    unicast_masks(map);
    for (int p = 0; p < NumPorts; p++) preempt_queue0(p);
    env.sb.line_rate_check = 1'b1;
    for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < frames_per_port; i++)
        send(p, $urandom_range(1, 0) ? express_frame(mixed_len()) : make(mixed_len(), unicast_da()));
    env.drain();

    for (int p = 0; p < NumPorts; p++) begin
      sl_tb_xgmii_monitor monitor = env.monitors[p];
      real span = monitor.last_end - monitor.first_start;
      real bits = 8.0 * (monitor.frame_bytes + 20.0 * monitor.frames - 12.0);
      real rate = span > 0.0 ? bits / span : 0.0;
      total += rate;
      line = {line, $sformatf(" port%0d %0.3f Gb/s", p, rate)};
    end
    measured($sformatf("%s total %0.2f Gb/s, %0d frames sent in fragments", line, total,
                       preempted()));
  endtask
endclass

// =============================================================================
// Gate tests
// =============================================================================

virtual class sl_tb_test_gate extends sl_tb_test_preempt;
  localparam int Target = 1;

  function new(sl_tb_env env, string name, int default_frames);
    super.new(env, name, default_frames);
  endfunction

  // Enable the engine, write a list and request the change, then wait until
  // it is in force, which is at its base since the base lies ahead
  task schedule(int port, longint base, longint cycle, longint intervals[$], bit [8:0] bits[$]);
    bit [31:0] status;
    env.write(reg_port(port, PortAdminBaseLo), base[31:0]);
    env.write(reg_port(port, PortAdminBaseHi), base[63:32]);
    env.write(reg_port(port, PortAdminCycle), 32'(cycle));
    env.write(reg_port(port, PortAdminLen), intervals.size());
    foreach (intervals[e]) begin
      env.write(reg_gate_entry(port, e, 0), 32'(intervals[e]));
      env.write(reg_gate_entry(port, e, 1), 32'(bits[e]));
    end
    env.write(reg_port(port, PortGateCtrl), 32'h1);
    env.write(reg_port(port, PortGateCtrl), 32'h3);
    env.read_check(reg_port(port, PortGateCtrl), 32'h3, '1, "GATE_CTRL with a change pending");

    // The change stays pending until the list is copied back, about 70
    // core cycles after it takes effect
    wait_until(sim_at(real'(base)) + 400.0);
    env.read_into(reg_port(port, PortGateStatus), status);
    if (!status[0] || status[1])
      sl_tb_log::error($sformatf("port %0d: GATE_STATUS %08h after the base of the new list", port,
                                 status));
    env.read_check(reg_port(port, PortOperBaseLo), base[31:0], '1, "OPER_BASE_LO");
    env.read_check(reg_port(port, PortOperBaseHi), base[63:32], '1, "OPER_BASE_HI");
    env.read_check(reg_port(port, PortOperCycle), 32'(cycle), '1, "OPER_CYCLE");
    env.read_check(reg_port(port, PortOperLen), intervals.size(), 32'h7F, "OPER_LEN");
    foreach (intervals[e]) begin
      env.read_check(reg_gate_entry(port, e, 0, 1'b1), 32'(intervals[e]), '1, "operational interval");
      env.read_check(reg_gate_entry(port, e, 1, 1'b1), 32'(bits[e]), 32'h1FF, "operational gates");
    end
  endtask
endclass

// =============================================================================
// top_gate_r2: preemptable traffic with no schedule and with express open
// =============================================================================

class sl_tb_test_gate_r2 extends sl_tb_test_gate;
  function new(sl_tb_env env);
    super.new(env, "top_gate_r2", 24);
  endfunction

  task traffic();
    for (int i = 0; i < frames_per_port; i++) begin
      sl_tb_frame frame = i % 3 == 0 ? express_frame(mixed_len()) : make(mixed_len(), unicast_da());
      frame.gap = gap_for_load(frame.len, 0.7);
      send(0, frame);
    end
    env.drain();
  endtask

  virtual task body();
    longint    intervals[$];
    bit [8:0]  bits[$];
    bit [31:0] status;
    int        before_count;

    preempt_queue0(Target);
    env.set_default_mask(0, NumPorts'(1) << Target);
    env.read_check(reg_port(Target, PortGateStatus), 0, 32'h3, "GATE_STATUS with no schedule");
    before_count = env.monitors[Target].frames;
    traffic();
    measured($sformatf("no schedule: %0d frames", env.monitors[Target].frames - before_count));

    // Express always open, the preemptable gate open in part of the cycle
    intervals = '{4000, 6000};
    bits      = '{9'h0FF, 9'h081};
    schedule(Target, start_after(env.clock_model.now() + 10000.0, 10000), 10000, intervals, bits);
    before_count = env.monitors[Target].frames;
    traffic();
    measured($sformatf("schedule with express always open: %0d frames", env.monitors[Target].frames - before_count));
    env.read_into(reg_port(Target, PortGateStatus), status);
    if (status[24]) sl_tb_log::error($sformatf("GATE_STATUS %08h shows hold with no hold entry", status));
  endtask
endclass

// =============================================================================
// top_gate_schedule: express start at its gate opening under hold
// =============================================================================

class sl_tb_test_gate_schedule extends sl_tb_test_gate;
  localparam longint Cycle = 20000;
  localparam longint Closed = 12000;
  localparam longint HoldAdvance = 250;

  // A gate or hold change is never early and at most 12.5 ns late
  localparam real    GateSlack = 12.5;
  localparam int     Cycles = 4;

  function new(sl_tb_env env);
    super.new(env, "top_gate_schedule", 0);
  endfunction

  virtual task body();
    longint    intervals[$] = '{Closed, Cycle - Closed};
    bit [8:0]  bits[$] = '{9'h001, 9'h180};
    longint    base;
    real       worst = 0.0;
    int        measured_cycles = 0;
    bit [31:0] status;
    real       first_start[int];

    preempt_queue0(Target);
    env.write(reg_port(Target, PortLatencyComp), 0);
    env.write(reg_port(Target, PortHoldAdvance), 32'(HoldAdvance));
    env.set_default_mask(0, NumPorts'(1) << Target);
    env.set_default_mask(2, NumPorts'(1) << Target);
    base = start_after(env.clock_model.now() + 12000.0, Cycle);
    schedule(Target, base, Cycle, intervals, bits);

    // Preemptable load through every cycle, express frames waiting in the
    // closed part
    for (int i = 0; i < Cycles * 16; i++) begin
      sl_tb_frame frame = make(1518, unicast_da());
      frame.gap = gap_for_load(frame.len, 0.4);
      send(0, frame);
    end
    for (int n = 1; n <= Cycles; n++) begin
      real cycle_start = base + n * Cycle;
      wait_until(sim_at(cycle_start + 3000.0));
      for (int i = 0; i < 3; i++) send(2, express_frame($urandom_range(300, MinFrameBytes)));
      wait_until(sim_at(cycle_start + Closed + 2000.0));
      env.read_into(reg_port(Target, PortGateStatus), status);
      if (!status[24] || status[23:16] != 8'h80 || status[13:8] != 1)
        sl_tb_log::error($sformatf("GATE_STATUS %08h in the express entry, expected entry 1, gates 80 and hold",
                                   status));
    end
    wait_until(sim_at(base + (Cycles + 1) * Cycle));
    env.drain();

    // Every packet against the gates of its class
    foreach (env.monitors[Target].packets[i]) begin
      sl_tb_packet packet = env.monitors[Target].packets[i];
      real         start = env.clock_model.at(packet.t_start);
      real         finish = env.clock_model.at(packet.t_end);
      real         offset = start - base - $floor((start - base) / Cycle) * Cycle;
      real         cycle_start = start - offset;
      real         open = cycle_start + Closed;
      if (start < base) continue;
      if (packet.kind == PacketExpress) begin
        if (offset < Closed - 0.01)
          sl_tb_log::error($sformatf("express frame started %0.1f ns into the cycle, its gate opens at %0d",
                                     offset, Closed));
        else if (finish > cycle_start + Cycle + GateSlack)
          sl_tb_log::error($sformatf("express frame ended %0.1f ns after its gate closed",
                                     finish - cycle_start - Cycle));
        else begin
          int index = int'((cycle_start - base) / Cycle);
          if (!first_start.exists(index) || offset < first_start[index]) first_start[index] = offset;
        end
      end else if (finish > open + GateSlack && start < cycle_start + Cycle) begin
        sl_tb_log::error($sformatf("preemptable fragment on the line from %0.1f to %0.1f ns into the cycle, its gate closes and hold rises by %0d",
                                   offset, finish - cycle_start, Closed));
      end
    end
    foreach (first_start[index]) begin
      measured_cycles++;
      if (first_start[index] - Closed > worst) worst = first_start[index] - Closed;
    end
    measured($sformatf("first express start after its gate opened, worst %0.1f ns (bound %0.1f) over %0d cycles, hold advance %0d ns",
                       worst, WaitBound, measured_cycles, HoldAdvance));
    if (worst > WaitBound)
      sl_tb_log::error($sformatf("an express frame started %0.1f ns after its gate opened", worst));
    if (measured_cycles == 0) sl_tb_log::error("no express frame started in an express entry");
  endtask
endclass

// =============================================================================
// top_seq_recovery: elimination of a stream sent on two paths
// =============================================================================

class sl_tb_test_seq_recovery extends sl_tb_test_tsn;
  localparam int PathA = 1;
  localparam int PathB = 2;
  localparam int Dest = 3;
  localparam int History = 8;

  int stream;

  function new(sl_tb_env env);
    super.new(env, "top_seq_recovery", 0);
  endfunction

  virtual function void clocks();
    int pair[] = '{PathA, PathB};
    env.random_clocks();
    same_clock(pair, int'($urandom_range(100, 0)) - 50, 0.0);
  endfunction

  // One sequence number on the paths asked for. The second path follows the
  // first by lag_ns, or takes the same edge when lag_ns is zero.
  task number(int seq, bit on_a, bit on_b, real lag_ns = 0.0, bit b_first = 1'b0);
    int         len = $urandom_range(200, MinFrameBytes);
    realtime    start_edge = next_edge(PathA, $realtime + 100.0);
    sl_tb_frame a = stream_frame(stream, seq, len);
    sl_tb_frame b = stream_frame(stream, seq, len);
    if (on_a) void'(send_at(PathA, a, b_first ? start_edge + lag_ns : start_edge, 0));
    if (on_b) void'(send_at(PathB, b, b_first ? start_edge : start_edge + lag_ns, 0));
    wait_ns(lag_ns + 1000.0);
  endtask

  virtual task body();
    sl_tb_seq seq = env.model.seq;
    bit [31:0] status;

    stream = $urandom_range(NumStreams - 1, 0);
    tag_stream(stream, NumPorts'(1) << Dest, 0, NumPorts'(1) << Dest, 3'b010);
    env.write(reg_stream(stream, StreamSeqCtrl), History);

    // Both paths in one cycle, then each path leading
    for (int n = 100; n < 110; n++) number(n, 1'b1, 1'b1);
    for (int n = 110; n < 116; n++) number(n, 1'b1, 1'b1, 600.0, n % 2);

    // Lost on one path only, then out of order on one path
    number(116, 1'b1, 1'b0);
    number(117, 1'b0, 1'b1);
    number(119, 1'b1, 1'b1, 600.0);
    number(118, 1'b1, 1'b0);

    // A rogue burst, then the stream resumes
    for (int i = 0; i < 5; i++) number(40000 + i, 1'b1, 1'b1, 600.0);
    number(120, 1'b1, 1'b1);

    // A reset of the recovery, and a wrap
    env.write(reg_stream(stream, StreamSeqCtrl), History);
    for (int n = 65533; n < 65539; n++) number(n % 65536, 1'b1, 1'b1, n % 2 ? 0.0 : 600.0);

    // Timeout after five ticks of 100 ns, with a number far off
    env.write(RegSeqTick, 100);
    env.write(reg_stream(stream, StreamSeqCtrl), {16'd5, 16'(History)});
    number(4, 1'b1, 1'b1);
    number(5, 1'b1, 1'b1);
    wait_ns(3000.0);
    number(30000, 1'b1, 1'b1);
    number(30001, 1'b1, 1'b0);
    env.drain();

    env.read_into(reg_stream(stream, StreamSeqStatus), status);
    measured($sformatf("stream %0d: passed %s, duplicates %s, rogue %s, out of order %s, lost %s, resets %s, DROP_RECOVERY %s, latest accepted %0d",
                       stream, sl_tb_range_text(seq.passed[stream]),
                       sl_tb_range_text(seq.duplicate[stream]), sl_tb_range_text(seq.rogue[stream]),
                       sl_tb_range_text(seq.out_of_order[stream]), sl_tb_range_text(seq.lost[stream]),
                       sl_tb_range_text(seq.resets[stream]),
                       sl_tb_range_text(seq.drop_recovery[stream]), status[31:16]));
  endtask
endclass

// =============================================================================
// top_seq_generation: generated numbers in the inserted tags
// =============================================================================

class sl_tb_test_seq_generation extends sl_tb_test_tsn;
  localparam int Frames = 40;

  function new(sl_tb_env env);
    super.new(env, "top_seq_generation", 0);
  endfunction

  virtual task body();
    int        stream = $urandom_range(NumStreams - 1, 0);
    bit [47:0] da = multicast_da();
    bit [31:0] status;
    bit [NumPorts-1:0] mask = NumPorts'(4'b1110);
    bit [NumPorts-1:0] tags = NumPorts'(4'b1010);
    int        bad = 0;

    env.install_key(stream, da, 12'h0, status);
    tag_stream(stream, mask, 2, tags, 3'b001);
    env.read_into(reg_stream(stream, StreamSeqStatus), status);
    env.model.seq.next_gen[stream] = status[15:0];

    // By key and by tag, from two ports, some failing their FCS
    for (int i = 0; i < Frames; i++) begin
      int         port = i % 5 == 4 ? 1 : 0;
      sl_tb_frame frame = make($urandom_range(300, MinFrameBytes), da);
      if (i % 3 == 1) rtag(frame, stream, $urandom_range(65535, 0));
      if (i % 3 == 2) vlan(frame, 3, 0);
      if (i % 7 == 6) begin
        frame.bad_fcs = 1'b1;
        bad++;
      end
      void'(send_at(port, frame, $realtime + 50.0, 4 * (i % 2)));
      wait_ns(frame.len * 0.8 + 400.0);
    end
    env.drain();
    env.read_into(reg_stream(stream, StreamSeqStatus), status);
    measured($sformatf("stream %0d: %0d frames, %0d failing, numbers from %0d to next %0d, tags on ports %b",
                       stream, Frames, bad, env.model.seq.next_gen[stream] - (Frames - bad),
                       status[15:0], tags));
  endtask
endclass

// =============================================================================
// top_resets_new: resets of each domain with the new units at work
// =============================================================================

class sl_tb_test_resets_new extends sl_tb_test_tsn;
  localparam int Dest = 3;

  int wd_stream;
  int seq_stream;
  int next_seq;
  int map[NumPorts];

  function new(sl_tb_env env);
    super.new(env, "top_resets_new", 30);
  endfunction

  task configure();
    longint intervals[$] = '{10000};
    bit [8:0] bits[$] = '{9'h0FF};
    wd_stream  = $urandom_range(NumStreams / 2 - 1, 0);
    seq_stream = wd_stream + NumStreams / 2;
    enable_stops('1);
    tag_stream(wd_stream, NumPorts'(1) << Dest, 1, '0, 3'b000);
    tag_stream(seq_stream, NumPorts'(1) << Dest, 2, NumPorts'(1) << Dest, 3'b010);
    env.write(reg_stream(seq_stream, StreamSeqCtrl), 16);
    watch_stream(wd_stream, start_after(env.clock_model.now() + 3000.0, 4096), 4096, 2048);
    env.write(reg_port(1, PortQueuePreempt), 32'h02);
  endtask

  // Frames of the watched stream and plain frames from every port, and the
  // recovery stream from port 0 alone, so its order is known
  function void traffic(int count);
    for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < count; i++) begin
        sl_tb_frame frame;
        if (i % 3 == 0) frame = stream_frame(wd_stream, i, $urandom_range(300, MinFrameBytes));
        else if (i % 3 == 1 && p == 0)
          frame = stream_frame(seq_stream, next_seq++, $urandom_range(300, MinFrameBytes));
        else frame = make(mixed_len(), unicast_da());
        frame.gap = gap_for_load(frame.len, 0.15);
        send(p, frame);
      end
  endfunction

  task core_reset();
    bit [1:0]  wresp;
    bit [1:0]  rresp;
    bit [31:0] rdata;
    realtime   released;

    foreach (env.drivers[p]) env.drivers[p].hold = 1'b1;
    foreach (env.monitors[p]) env.monitors[p].allow_abort = 1'b1;
    env.sb.core_reset();
    env.axi.core_reset(400, RegRearmThresh, 32'd2000, RegRearmThresh, wresp, rdata, rresp,
                       released);
    env.sb.core_release_time = released;
    if (wresp != RespOkay || rresp != RespOkay || rdata != 32'd2000)
      sl_tb_log::error($sformatf("REARM_THRESH written and read in the first cycle after the core reset gave %08h (%0d, %0d)",
                                 rdata, wresp, rresp));
    env.model.write(RegRearmThresh, 32'd2000);

    // The new units' registers are back at their reset values
    env.read_check(RegWdCtrl, 0, '1, "WD_CTRL after core reset");
    env.read_check(RegWdAlarm, 0, '1, "WD_ALARM after core reset");
    env.read_check(RegEvlogWptr, 0, '1, "EVLOG_WPTR after core reset");
    env.read_check(RegSeqTick, SeqTickReset, '1, "SEQ_TICK after core reset");
    env.read_check(RegInjCtrl, 0, '1, "INJ_CTRL after core reset");
    env.read_check(RegEstopMask, 0, '1, "ESTOP_MASK after core reset");
    env.read_check(RegEstopForwarded, 0, '1, "ESTOP_FORWARDED after core reset");
    env.read_check(reg_port(1, PortGateCtrl), 0, '1, "GATE_CTRL after core reset");
    env.read_check(reg_stream(wd_stream, StreamWdCtrl), 0, '1, "WD_CTRL_S after core reset");
    env.read_check(reg_stream(seq_stream, StreamSeqCtrl), 0, '1, "SEQ_CTRL after core reset");
    env.wait_ports_up();
    wait_ns(3000.0);
    foreach (env.monitors[p]) env.monitors[p].allow_abort = 1'b0;
    foreach (env.drivers[p]) begin
      env.drivers[p].queue.delete();
      env.drivers[p].hold = 1'b0;
    end
  endtask

  // A port reset, with an access presented in the first core cycle after
  // its release
  task port_reset(int port);
    bit [1:0]  wresp;
    bit [1:0]  rresp;
    bit [31:0] rdata;
    bit [31:0] value = 32'(1100 + port);
    fork
      reset_port(port, $urandom_range(20, 2), $urandom_range(1, 0), null);
      begin
        @(env.drivers[port].reset_released);
        env.axi.write_read(RegRearmThresh, value, RegRearmThresh, wresp, rdata, rresp);
        if (wresp != RespOkay || rresp != RespOkay || rdata != value)
          sl_tb_log::error($sformatf("REARM_THRESH access after the reset of port %0d gave %08h (%0d, %0d)",
                                     port, rdata, wresp, rresp));
        env.model.write(RegRearmThresh, value);
      end
    join
    settle_ingress(port);
  endtask

  // A port takes every frame that starts once it is up, so only frames started
  // before PORT_STATUS shows it up stay unknown. Frames queued for it keep the
  // margin of settle_port.
  task settle_ingress(int port);
    bit [31:0] status;
    int        polls = 0;
    do begin
      env.read_into(RegPortStatus, status);
      if (polls++ > 200) begin
        sl_tb_log::error($sformatf("port %0d not up again after its reset", port));
        break;
      end
    end while (!status[port]);
    env.model.ingress_unsure[port] = 1'b0;
    wait_ns(2000.0);
    env.model.egress_unsure[port] = 1'b0;
  endtask

  virtual task body();
    int order[NumPorts];

    derangement(map);
    unicast_masks(map);
    wait_locked();
    configure();
    traffic(frames_per_port);
    wait_ns(6000.0);
    void'(send_at(0, make_stop(100), $realtime + 100.0, 0));
    wait_ns(2000.0);
    core_reset();

    unicast_masks(map);
    wait_locked();
    configure();
    traffic(frames_per_port / 2);
    foreach (order[p]) order[p] = p;
    order.shuffle();
    foreach (order[i]) begin
      int port = order[i];
      wait (env.drivers[port].current != null);
      repeat ($urandom_range(40, 0)) @(posedge env.port_vif[port].clk);
      port_reset(port);
      traffic(3);
    end
    env.drain();
  endtask
endclass

// =============================================================================
// Test by name
// =============================================================================

function automatic sl_tb_test sl_tb_make_test(string name, sl_tb_env env);
  sl_tb_test                     test = sl_tb_make_base_test(name, env);
  sl_tb_test_estop_latency       estop_latency;
  sl_tb_test_estop_busy          estop_busy;
  sl_tb_test_estop_v1            estop_v1;
  sl_tb_test_estop_errors        estop_errors;
  sl_tb_test_estop_preempt       estop_preempt;
  sl_tb_test_wd_verdicts         wd_verdicts;
  sl_tb_test_wd_missing_latency  wd_missing_latency;
  sl_tb_test_wd_time_step        wd_time_step;
  sl_tb_test_wd_replicas         wd_replicas;
  sl_tb_test_wd_drop             wd_drop;
  sl_tb_test_wd_port_reset       wd_port_reset;
  sl_tb_test_wd_alarm            wd_alarm;
  sl_tb_test_wd_v2               wd_v2;
  sl_tb_test_wd_v3               wd_v3;
  sl_tb_test_wd_v5               wd_v5;
  sl_tb_test_preempt_loopback    preempt_loopback;
  sl_tb_test_preempt_line_rate   preempt_line_rate;
  sl_tb_test_gate_r2             gate_r2;
  sl_tb_test_gate_schedule       gate_schedule;
  sl_tb_test_seq_recovery        seq_recovery;
  sl_tb_test_seq_generation      seq_generation;
  sl_tb_test_resets_new          resets_new;

  if (test == null) test = sl_tb_make_balance_test(name, env);
  if (test == null) test = sl_tb_make_spec_test(name, env);
  if (test == null) test = sl_tb_make_mend_test(name, env);
  if (test == null) test = sl_tb_make_order_test(name, env);
  if (test == null) test = sl_tb_make_class_test(name, env);
  if (test != null) return test;
  case (name)
    "top_estop_latency": begin
      estop_latency = new(env);
      return estop_latency;
    end
    "top_estop_busy": begin
      estop_busy = new(env);
      return estop_busy;
    end
    "top_estop_v1": begin
      estop_v1 = new(env);
      return estop_v1;
    end
    "top_estop_errors": begin
      estop_errors = new(env);
      return estop_errors;
    end
    "top_estop_preempt": begin
      estop_preempt = new(env);
      return estop_preempt;
    end
    "top_wd_verdicts": begin
      wd_verdicts = new(env);
      return wd_verdicts;
    end
    "top_wd_missing_latency": begin
      wd_missing_latency = new(env);
      return wd_missing_latency;
    end
    "top_wd_time_step": begin
      wd_time_step = new(env);
      return wd_time_step;
    end
    "top_wd_replicas": begin
      wd_replicas = new(env);
      return wd_replicas;
    end
    "top_wd_drop": begin
      wd_drop = new(env);
      return wd_drop;
    end
    "top_wd_port_reset": begin
      wd_port_reset = new(env, 1'b0);
      return wd_port_reset;
    end
    "top_wd_port_reset_early": begin
      wd_port_reset = new(env, 1'b1);
      return wd_port_reset;
    end
    "top_wd_alarm": begin
      wd_alarm = new(env);
      return wd_alarm;
    end
    "top_wd_v2": begin
      wd_v2 = new(env);
      return wd_v2;
    end
    "top_wd_v3": begin
      wd_v3 = new(env);
      return wd_v3;
    end
    "top_wd_v5": begin
      wd_v5 = new(env);
      return wd_v5;
    end
    "top_preempt_loopback": begin
      preempt_loopback = new(env);
      return preempt_loopback;
    end
    "top_preempt_line_rate": begin
      preempt_line_rate = new(env);
      return preempt_line_rate;
    end
    "top_gate_r2": begin
      gate_r2 = new(env);
      return gate_r2;
    end
    "top_gate_schedule": begin
      gate_schedule = new(env);
      return gate_schedule;
    end
    "top_seq_recovery": begin
      seq_recovery = new(env);
      return seq_recovery;
    end
    "top_seq_generation": begin
      seq_generation = new(env);
      return seq_generation;
    end
    "top_resets_new": begin
      resets_new = new(env);
      return resets_new;
    end
    default: return null;
  endcase
endfunction
