// =============================================================================
// sl_tb_tests_balance.svh: exact counter balance around resets and overflow
// =============================================================================

// =============================================================================
// Balance base: round ledger, reset points and counter checks
// =============================================================================

virtual class sl_tb_test_balance extends sl_tb_test;
  typedef enum int {
    PointExpressMid,
    PointPreemptMid,
    PointBeforeEnd,
    PointAfterEnd,
    PointBacklog
  } point_e;

  // Counters of one port
  typedef struct {
    longint rx_frames;
    longint frame_err;
    longint overflow;
    longint no_dest;
    longint tx_frames;
    longint tx_bytes;
    longint port_down;
    longint queue_full;
  } counts_t;

  // A frame whose Terminate is on the transmit output less than this before
  // a reset of its egress port may be counted under reason 7 instead of
  // TX_FRAMES
  realtime           race_window_ns = 10.0;

  bit [NumPorts-1:0] route[NumPorts];
  sl_tb_frame        ledger[$];
  bit [NumPorts-1:0] ledger_mask[$];
  int unsigned       round_first;
  string             round_name;
  int unsigned       rounds;
  int unsigned       rounds_failed;
  int unsigned       race_total;
  int unsigned       race_as_down;
  realtime           egress_resets[NumPorts][$];

  counts_t           start_counts[NumPorts];

  // Destinations that reasons 1 to 3 removed per egress port, when the round
  // can tell them from its own counter readings
  bit                known_removed;
  longint            removed[NumPorts];
  int unsigned       start_delivered[NumPorts];
  longint            start_delivered_bytes[NumPorts];

  function new(sl_tb_env env, string name, int default_frames);
    super.new(env, name, default_frames);
  endfunction

  // ===========================================================================
  // Routes and frames
  // ===========================================================================

  task set_route(int port, bit [NumPorts-1:0] mask);
    route[port] = mask;
    env.set_default_mask(port, mask);
  endtask

  // Frame with a VLAN tag whose PCP picks the queue
  function sl_tb_frame queued_frame(int len, int queue);
    sl_tb_frame frame = make(len, unicast_da());
    vlan(frame, queue, 100 + queue);
    return frame;
  endfunction

  function void send_counted(int port, sl_tb_frame frame);
    bit [NumPorts-1:0] mask = route[port];
    mask[port] = 1'b0;
    ledger.push_back(frame);
    ledger_mask.push_back(mask);
    send(port, frame);
  endfunction

  // ===========================================================================
  // Reset points on a transmit line
  // ===========================================================================

  // Length on the wire of the express frame the monitor is receiving, or 0
  function int frame_on_wire_len(int port);
    sl_tb_xgmii_monitor monitor = env.monitors[port];
    int unsigned        id;
    if (!monitor.in_frame() || monitor.packet == null || monitor.packet.kind != PacketExpress)
      return 0;
    id = sl_tb_frame_id(monitor.buffer);
    if (id == 0 || !env.sb.frames.exists(id)) return 0;
    return env.sb.frames[id].len;
  endfunction

  // Until the transmit line of port reaches the point, or 0 after timeout_ns
  task automatic wait_point(int port, point_e point, int arg, output bit reached,
                            input realtime timeout_ns = 200000.0);
    sl_tb_xgmii_monitor monitor = env.monitors[port];
    realtime            from = $realtime;
    int unsigned        frames_at = monitor.frames;
    reached = 1'b0;
    forever begin
      @(posedge env.port_vif[port].clk);
      if ($realtime - from > timeout_ns) return;
      case (point)
        PointExpressMid: begin
          if (frame_on_wire_len(port) > arg + 64 && monitor.bytes_in_frame() >= arg) break;
        end
        PointPreemptMid: begin
          if (monitor.sending_preemptable() && monitor.frame_bytes_sent() > arg) break;
        end
        PointBeforeEnd: begin
          int len = frame_on_wire_len(port);
          if (len > 0 && monitor.bytes_in_frame() >= len - arg) break;
        end
        PointAfterEnd: begin
          if (monitor.frames != frames_at) begin
            repeat (arg) @(posedge env.port_vif[port].clk);
            break;
          end
        end
        default: begin
          if (monitor.frames >= frames_at + arg) break;
        end
      endcase
    end
    reached = 1'b1;
  endtask

  function string point_name(point_e point, int arg);
    case (point)
      PointExpressMid: return $sformatf("%0d bytes into an express frame", arg);
      PointPreemptMid: return $sformatf("%0d bytes into a preemptable frame", arg);
      PointBeforeEnd:  return $sformatf("%0d bytes before the end of an express frame", arg);
      PointAfterEnd:   return $sformatf("%0d port cycles after the Terminate of a frame", arg);
      default:         return $sformatf("after %0d frames of a backlog", arg);
    endcase
  endfunction

  // Reset of an egress port, with the instant kept for the race window
  task reset_egress(int port, int cycles);
    reset_port(port, cycles, 1'b1, null);
    egress_resets[port].push_back(env.drivers[port].reset_start);
    settle_port(port);
  endtask

  // ===========================================================================
  // Counters
  // ===========================================================================

  task automatic read_counts(int port, output counts_t counts);
    bit [31:0] value;
    env.read_into(reg_counter(port, CntRxFrames), value);
    counts.rx_frames = value;
    env.read_into(reg_counter(port, CntFrameErr), value);
    counts.frame_err = value;
    env.read_into(reg_counter(port, CntOverflow), value);
    counts.overflow = value;
    env.read_into(reg_counter(port, CntNoDest), value);
    counts.no_dest = value;
    env.read_into(reg_counter(port, CntTxFrames), value);
    counts.tx_frames = value;
    env.read_64(reg_counter(port, CntTxBytesLo), counts.tx_bytes);
    env.read_into(reg_counter(port, CntPortDown), value);
    counts.port_down = value;
    counts.queue_full = 0;
    for (int q = 0; q < NumQueues; q++) begin
      env.read_into(reg_queue_full(port, q), value);
      counts.queue_full += value;
    end
  endtask

  task begin_round(string name);
    round_name    = name;
    round_first   = ledger.size();
    known_removed = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      read_counts(p, start_counts[p]);
      start_delivered[p] = env.sb.delivered[p];
      start_delivered_bytes[p] = env.sb.delivered_bytes[p];
    end
  endtask

  // Frames delivered on the transmit line of port whose Terminate was on the
  // output within the race window of one of its resets. The monitor samples
  // a word one port cycle after the edge that drives it.
  function int unsigned race_frames(int port, realtime since);
    int unsigned count = 0;
    realtime     period = env.port_vif[port].period_ns;
    foreach (egress_resets[port][r]) begin
      realtime reset_at = egress_resets[port][r];
      if (reset_at < since) continue;
      foreach (env.monitors[port].packets[i]) begin
        sl_tb_packet packet = env.monitors[port].packets[i];
        realtime     driven = packet.t_end - period;
        if (packet.last && !packet.is_stop && driven < reset_at - 0.001 &&
            driven > reset_at - race_window_ns + 0.001)
          count++;
      end
    end
    return count;
  endfunction

  // Overflow drops that the round allows on an ingress port
  virtual function bit overflow_allowed(int port);
    return 1'b0;
  endfunction

  // Exact balance of the round. Per ingress port every frame that reached the
  // core is counted in RX_FRAMES, and per egress port every destination has
  // left once or is counted under exactly one reason.
  task end_round(realtime since);
    counts_t           delta[NumPorts];
    counts_t           now;
    int unsigned       sent[NumPorts];
    int unsigned       owed[NumPorts];
    bit [NumPorts-1:0] sources[NumPorts];
    longint            forwarded[NumPorts];
    longint            forwarded_total = 0;
    longint            settled_total = 0;
    int unsigned       errors_before = sl_tb_log::errors;

    for (int p = 0; p < NumPorts; p++) begin
      read_counts(p, now);
      delta[p].rx_frames  = now.rx_frames - start_counts[p].rx_frames;
      delta[p].frame_err  = now.frame_err - start_counts[p].frame_err;
      delta[p].overflow   = now.overflow - start_counts[p].overflow;
      delta[p].no_dest    = now.no_dest - start_counts[p].no_dest;
      delta[p].tx_frames  = now.tx_frames - start_counts[p].tx_frames;
      delta[p].tx_bytes   = now.tx_bytes - start_counts[p].tx_bytes;
      delta[p].port_down  = now.port_down - start_counts[p].port_down;
      delta[p].queue_full = now.queue_full - start_counts[p].queue_full;
      sent[p]    = 0;
      owed[p]    = 0;
      sources[p] = '0;
    end

    // Ledger of the round
    for (int i = round_first; i < ledger.size(); i++) begin
      sl_tb_frame frame = ledger[i];
      if (!frame.started || !frame.ended || frame.cut) begin
        sl_tb_log::error($sformatf("%s: %s never ended on its receive line", round_name,
                                   frame.describe()));
        continue;
      end
      sent[frame.ingress]++;
      for (int e = 0; e < NumPorts; e++)
        if (ledger_mask[i][e]) begin
          owed[e]++;
          sources[e][frame.ingress] = 1'b1;
        end
    end

    // Ingress ports
    for (int p = 0; p < NumPorts; p++) begin
      if (delta[p].rx_frames != sent[p])
        sl_tb_log::error($sformatf("%s: RX_FRAMES of port %0d rose by %0d for %0d frames received",
                                   round_name, p, delta[p].rx_frames, sent[p]));
      if (delta[p].frame_err != 0 || delta[p].no_dest != 0)
        sl_tb_log::error($sformatf("%s: port %0d counted %0d frame errors and %0d without destination, expected none",
                                   round_name, p, delta[p].frame_err, delta[p].no_dest));
      if (delta[p].overflow != 0 && !overflow_allowed(p))
        sl_tb_log::error($sformatf("%s: DROP_OVERFLOW of port %0d rose by %0d, expected no overflow",
                                   round_name, p, delta[p].overflow));
      forwarded[p] = delta[p].rx_frames - delta[p].frame_err - delta[p].overflow - delta[p].no_dest;
      if (forwarded[p] < 0)
        sl_tb_log::error($sformatf("%s: port %0d counted %0d drops under reasons 1 to 3 for %0d frames received",
                                   round_name, p, delta[p].rx_frames - forwarded[p],
                                   delta[p].rx_frames));
    end

    // Egress ports
    for (int e = 0; e < NumPorts; e++) begin
      longint      delivered = env.sb.delivered[e] - start_delivered[e];
      longint      counted = delta[e].tx_frames + delta[e].port_down + delta[e].queue_full;
      longint      expected = owed[e];
      int unsigned race = race_frames(e, since);
      bit          exact = 1'b1;

      // Destinations that reasons 1 to 3 may have removed
      if (known_removed) expected = owed[e] - removed[e];
      else begin
        for (int p = 0; p < NumPorts; p++)
          if (sources[e][p] && delta[p].rx_frames - forwarded[p] != 0) exact = 1'b0;
        if (!exact && $countones(sources[e]) == 1) begin
          for (int p = 0; p < NumPorts; p++) if (sources[e][p]) expected = forwarded[p];
          exact = 1'b1;
        end
      end
      settled_total += counted;

      race_total += race;
      if (!exact) continue;
      if (race > 0 && delivered + delta[e].port_down + delta[e].queue_full > expected)
        race_as_down += delivered + delta[e].port_down + delta[e].queue_full - expected;
      if (counted != expected)
        sl_tb_log::error($sformatf("%s: egress port %0d owed %0d frames, counted %0d (TX_FRAMES %0d, DROP_PORT_DOWN %0d, DROP_QUEUE_FULL %0d)",
                                   round_name, e, expected, counted, delta[e].tx_frames,
                                   delta[e].port_down, delta[e].queue_full));
      if (delivered + delta[e].port_down + delta[e].queue_full < expected ||
          delivered + delta[e].port_down + delta[e].queue_full > expected + race)
        sl_tb_log::error($sformatf("%s: egress port %0d owed %0d frames, %0d left on the wire and %0d were dropped (%0d under reason 7, %0d under reason 6)%s",
                                   round_name, e, expected, delivered,
                                   delta[e].port_down + delta[e].queue_full, delta[e].port_down,
                                   delta[e].queue_full,
                                   race > 0 ? $sformatf(", %0d frames in the race window", race) : ""));
      if (race == 0 && delta[e].tx_bytes != env.sb.delivered_bytes[e] - start_delivered_bytes[e])
        sl_tb_log::error($sformatf("%s: TX_BYTES of egress port %0d rose by %0d, the frames that left hold %0d bytes",
                                   round_name, e, delta[e].tx_bytes,
                                   env.sb.delivered_bytes[e] - start_delivered_bytes[e]));
      if (delta[e].tx_frames > delivered || delta[e].tx_frames < delivered - race)
        sl_tb_log::error($sformatf("%s: TX_FRAMES of egress port %0d rose by %0d, %0d frames left on the wire%s",
                                   round_name, e, delta[e].tx_frames, delivered,
                                   race > 0 ? $sformatf(" (%0d in the race window)", race) : ""));
    end

    // Every forwarded frame once per destination of its route
    for (int p = 0; p < NumPorts; p++) begin
      bit [NumPorts-1:0] mask = route[p];
      mask[p] = 1'b0;
      if (sent[p] != 0) forwarded_total += forwarded[p] * $countones(mask);
    end
    if (forwarded_total != settled_total)
      sl_tb_log::error($sformatf("%s: %0d destinations of frames that passed reasons 1 to 3, but %0d counted in TX_FRAMES, DROP_PORT_DOWN and DROP_QUEUE_FULL",
                                 round_name, forwarded_total, settled_total));

    rounds++;
    if (sl_tb_log::errors != errors_before) rounds_failed++;
    if ($test$plusargs("VERBOSE") || sl_tb_log::errors != errors_before)
      for (int p = 0; p < NumPorts; p++)
        sl_tb_log::info($sformatf("%s: port %0d sent %0d owed %0d left %0d, RX %0d ERR %0d OVF %0d NODEST %0d TX %0d DOWN %0d FULL %0d",
                                  round_name, p, sent[p], owed[p],
                                  env.sb.delivered[p] - start_delivered[p], delta[p].rx_frames,
                                  delta[p].frame_err, delta[p].overflow, delta[p].no_dest,
                                  delta[p].tx_frames, delta[p].port_down, delta[p].queue_full));
  endtask

  // Until RX_FRAMES of every port has taken the frames of the round so far
  task automatic wait_counted(realtime timeout_ns = 50000.0);
    realtime from = $realtime;
    forever begin
      bit done = 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        bit [31:0]   value;
        int unsigned sent = 0;
        for (int i = round_first; i < ledger.size(); i++) if (ledger[i].ingress == p) sent++;
        env.read_into(reg_counter(p, CntRxFrames), value);
        if (value - start_counts[p].rx_frames < sent) done = 1'b0;
      end
      if (done) return;
      if ($realtime - from > timeout_ns) begin
        sl_tb_log::error($sformatf("%s: RX_FRAMES has not taken every long frame %0.0f ns after the last ended",
                                   round_name, timeout_ns));
        return;
      end
      env.axi.cycles(40);
    end
  endtask

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  // irq_o with only the underrun source enabled stays low
  bit      watch_underrun;
  int      underrun_cycles;
  realtime underrun_first;

  task watch_irq_underrun();
    env.write(RegIrqEnable, 32'h1 << IrqUnderrun);
    watch_underrun = 1'b1;
    fork
      while (watch_underrun) begin
        @(posedge env.core_vif.clk);
        if (env.core_vif.irq === 1'b1) begin
          if (underrun_cycles++ == 0) begin
            underrun_first = $realtime;
            sl_tb_log::error("irq_o raised with only the transmit-underrun source enabled");
          end
        end
      end
    join_none
  endtask

  task stop_irq_watch();
    watch_underrun = 1'b0;
    env.axi.cycles(2);
    env.write(RegIrqEnable, 32'h0);
  endtask

  // IRQ_STATUS after a reset: port down set, underrun clear, then cleared
  task check_reset_irq(string what);
    bit [31:0] status;
    env.read_into(RegIrqStatus, status);
    if (!status[IrqPortDown])
      sl_tb_log::error($sformatf("IRQ_STATUS reads %08h after %s, port-down bit %0d clear", status,
                                 what, IrqPortDown));
    if (status[IrqUnderrun])
      sl_tb_log::error($sformatf("IRQ_STATUS reads %08h after %s, transmit-underrun bit %0d set",
                                 status, what, IrqUnderrun));
    env.write(RegIrqStatus, status & ((32'h1 << IrqPortDown) | (32'h1 << IrqUnderrun)));
    env.read_into(RegIrqStatus, status);
    if (status[IrqPortDown] || status[IrqUnderrun])
      sl_tb_log::error($sformatf("IRQ_STATUS reads %08h after the port-down and underrun bits were cleared",
                                 status));
  endtask
endclass

// =============================================================================
// top_reset_tx_balance: egress reset with a full transmit crossing
// =============================================================================

// Two ports send to one port at twice its rate, express and preemptable
// queues, so frames are queued and both classes hold cells in the transmit
// crossing when the port is reset at each point.
class sl_tb_test_reset_tx_balance extends sl_tb_test_balance;
  localparam int Target = 1;
  localparam int SourceA = 0;
  localparam int SourceB = 2;

  function new(sl_tb_env env);
    super.new(env, "top_reset_tx_balance", 10);
  endfunction

  task burst(int count);
    for (int i = 0; i < count; i++) begin
      int queue = $urandom_range(NumQueues - 1, 0);
      int len = queue < 4 ? $urandom_range(1518, 300) : $urandom_range(1518, MinFrameBytes);
      if (i % 5 == 1) len = MinFrameBytes;
      if (i % 5 == 3) len = 1518;
      send_counted(i % 2 == 0 ? SourceA : SourceB, queued_frame(len, queue));
      send_counted(i % 2 == 0 ? SourceB : SourceA, queued_frame(len, NumQueues - 1 - queue));
    end
  endtask

  task round(point_e point, int arg);
    bit    reached;
    string name = point_name(point, arg);
    begin_round(name);
    burst(frames_per_port);
    wait_point(Target, PointBacklog, 3, reached);
    if (reached) wait_point(Target, point, arg, reached);
    if (!reached) sl_tb_log::error($sformatf("egress port %0d never reached the reset point: %s",
                                             Target, name));
    reset_egress(Target, $urandom_range(12, 2));
    check_reset_irq($sformatf("a reset of port %0d %s", Target, name));
    env.drain();
    end_round(env.drivers[Target].reset_start - 1.0);
  endtask

  virtual task body();
    realtime from;
    set_route(SourceA, NumPorts'(1) << Target);
    set_route(SourceB, NumPorts'(1) << Target);
    set_route(Target, NumPorts'(1) << SourceA);
    env.write(reg_port(Target, PortQueuePreempt), 32'h0F);
    env.model.queue_preempt[Target] = 8'h0F;

    round(PointExpressMid, 100);
    round(PointPreemptMid, 200);
    for (int bytes = 7; bytes <= 31; bytes += 8) round(PointBeforeEnd, bytes);
    round(PointBeforeEnd, 3);
    for (int cycles = 0; cycles <= 2; cycles++) round(PointAfterEnd, cycles);
    round(PointAfterEnd, 5);
    round(PointBacklog, 6);

    // Traffic through the port afterwards
    begin_round("traffic after the resets");
    from = $realtime;
    burst(4);
    env.drain();
    end_round(from);
    $display("%s: %0d rounds, %0d with a balance error, %0d frames in the race window, %0d of them counted under reason 7",
             name, rounds, rounds_failed, race_total, race_as_down);
  endtask
endclass

// =============================================================================
// top_rx_overflow: frames refused by a full receive crossing
// =============================================================================

// Bursts at line rate into a congested core. Every frame is counted in
// RX_FRAMES of its port, and each one the crossing refuses under reason 2, so
// the balance of every port closes.
class sl_tb_test_rx_overflow extends sl_tb_test_balance;
  longint overflow_seen;

  function new(sl_tb_env env);
    super.new(env, "top_rx_overflow", 40);
  endfunction

  virtual function bit overflow_allowed(int port);
    return 1'b1;
  endfunction

  // Drops anywhere while the core is congested
  function void congest(bit on);
    env.model.exhausted = on;
    for (int p = 0; p < NumPorts; p++) begin
      env.model.congested[p] = on;
      if (on) env.model.rx_bytes_known[p] = 1'b0;
    end
  endfunction

  task count_overflow(longint at_start[NumPorts]);
    bit [31:0] value;
    for (int p = 0; p < NumPorts; p++) begin
      env.read_into(reg_counter(p, CntOverflow), value);
      overflow_seen += value - at_start[p];
    end
  endtask

  task automatic overflow_now(output longint values[NumPorts]);
    bit [31:0] value;
    for (int p = 0; p < NumPorts; p++) begin
      env.read_into(reg_counter(p, CntOverflow), value);
      values[p] = value;
    end
  endtask

  // A refused frame adds nothing to RX_BYTES, unlike a frame dropped when
  // the buffer runs out, so the shortfall of RX_BYTES shows refusals
  longint refused_bytes;

  task automatic rx_bytes_now(output longint values[NumPorts]);
    for (int p = 0; p < NumPorts; p++) env.read_64(reg_counter(p, CntRxBytesLo), values[p]);
  endtask

  task count_refused(string what, longint at_start[NumPorts]);
    longint now[NumPorts];
    rx_bytes_now(now);
    for (int p = 0; p < NumPorts; p++) begin
      longint expected = 0;
      for (int i = round_first; i < ledger.size(); i++)
        if (ledger[i].ingress == p && ledger[i].ended) expected += ledger[i].len - FcsBytes;
      if (now[p] - at_start[p] > expected)
        sl_tb_log::error($sformatf("%s: RX_BYTES of port %0d rose by %0d for %0d bytes received",
                                   what, p, now[p] - at_start[p], expected));
      else if (now[p] - at_start[p] < expected) begin
        refused_bytes += expected - (now[p] - at_start[p]);
        sl_tb_log::info($sformatf("%s: RX_BYTES of port %0d is %0d bytes short of the frames received, so frames were refused",
                                  what, p, expected - (now[p] - at_start[p])));
      end
    end
  endtask

  task round(string what, int kind);
    longint  at_start[NumPorts];
    longint  bytes_at_start[NumPorts];
    realtime from = $realtime;
    overflow_now(at_start);
    rx_bytes_now(bytes_at_start);
    begin_round(what);
    congest(1'b1);
    case (kind)
      // Minimum frames back to back from every port to every port
      0: begin
        for (int p = 0; p < NumPorts; p++) set_route(p, '1);
        for (int i = 0; i < frames_per_port; i++)
          for (int p = 0; p < NumPorts; p++) send_counted(p, make(MinFrameBytes, unicast_da()));
      end
      // Every port into port 0 with long frames in every queue until the
      // buffer runs out
      1: begin
        for (int p = 0; p < NumPorts; p++) set_route(p, p == 0 ? NumPorts'(2) : NumPorts'(1));
        for (int i = 0; i < 2 * frames_per_port; i++)
          for (int p = 0; p < NumPorts; p++) send_counted(p, queued_frame(1518, i % NumQueues));
      end
      // Whole preemptable frames, which need two slots, back to back on
      // port 0 while the others fill the buffer toward port 1
      3: begin
        for (int p = 0; p < NumPorts; p++) set_route(p, p == 1 ? NumPorts'(1) : NumPorts'(2));
        set_route(0, NumPorts'(1) << (NumPorts - 1));
        for (int i = 0; i < 2 * frames_per_port; i++)
          for (int p = 2; p < NumPorts; p++) send_counted(p, queued_frame(1518, i % NumQueues));
        for (int i = 0; i < 6 * frames_per_port; i++) begin
          sl_tb_frame frame = make(MinFrameBytes + 8 * (i % 4), unicast_da());
          frame.delimiter = SmdStart[i % 4];
          send_counted(0, frame);
        end
      end
      // Long and minimum frames from every port to every port, so the
      // buffer runs out while every port receives at line rate
      4: begin
        for (int p = 0; p < NumPorts; p++) set_route(p, '1);
        for (int i = 0; i < 2 * frames_per_port; i++)
          for (int p = 0; p < NumPorts; p++)
            send_counted(p, queued_frame(i % 2 == 0 ? 1518 : MinFrameBytes, i % NumQueues));
      end
      // A burst of minimum frames on port 0 toward an idle port while the
      // others fill the buffer toward port 1
      default: begin
        for (int p = 0; p < NumPorts; p++) set_route(p, p == 1 ? NumPorts'(1) : NumPorts'(2));
        set_route(0, NumPorts'(1) << (NumPorts - 1));
        for (int i = 0; i < 2 * frames_per_port; i++)
          for (int p = 2; p < NumPorts; p++) send_counted(p, queued_frame(1518, i % NumQueues));
        for (int i = 0; i < 6 * frames_per_port; i++)
          send_counted(0, make(MinFrameBytes, unicast_da()));
      end
    endcase
    env.drain();
    congest(1'b0);
    end_round(from);
    count_overflow(at_start);
    count_refused(what, bytes_at_start);
  endtask

  // Until every queue of port is empty, with the time it took
  task automatic wait_queues_empty(int port, output realtime at);
    realtime from = $realtime;
    forever begin
      longint depth = 0;
      for (int q = 0; q < NumQueues; q++) begin
        bit [31:0] value;
        env.read_into(reg_queue_depth(port, q), value);
        depth += value;
      end
      at = $realtime;
      if (depth == 0) return;
      if (at - from > 500000.0) begin
        sl_tb_log::error($sformatf("queues of port %0d still hold %0d frames 500 us after its reset",
                                   port, depth));
        return;
      end
    end
  endtask

  // Port 0's queues are filled with long frames from every other port, with
  // limits that keep the buffer from running out. Port 0 is then reset, and
  // while its queues are flushed the other ports receive minimum express
  // frames back to back, each toward the next of them. The completions of
  // those frames wait behind the flush, so their crossings fill and refuse
  // frames. Every long frame has been counted before the short ones start,
  // so the drops of each phase are known per egress port.
  task flush_round();
    string             what = "minimum frames on every port while the queues of port 0 are flushed";
    int                limit = (NumCells - NumCells / 8) / NumQueues / 48 * 48;
    int                long_frames = limit / 48 * NumQueues / (NumPorts - 2) + 4;
    int                short_frames = limit * NumQueues / 16;
    int                reset_cycles = limit * NumQueues;
    int                stored = MinFrameBytes - FcsBytes;
    longint            at_start[NumPorts];
    longint            bytes_at_start[NumPorts];
    longint            long_dropped[NumPorts];
    longint            bytes_now[NumPorts];
    counts_t           now;
    realtime           from = $realtime;
    realtime           empty_at;
    bit [NumPorts-1:0] ring[NumPorts];
    int unsigned       short_first;
    int unsigned       queued = 0;
    int unsigned       in_flush = 0;
    int unsigned       after_reset = 0;
    realtime           latency;
    realtime           latency_max = 0.0;
    realtime           flush_ns;
    longint            shortfall_total = 0;
    longint            overflow_total = 0;

    overflow_now(at_start);
    rx_bytes_now(bytes_at_start);
    begin_round(what);
    congest(1'b1);
    for (int q = 0; q < NumQueues; q++) env.set_queue_limit(0, q, limit);

    // Long frames into port 0
    for (int p = 0; p < NumPorts; p++) set_route(p, p == 0 ? NumPorts'(2) : NumPorts'(1));
    for (int i = 0; i < long_frames; i++)
      for (int p = 1; p < NumPorts; p++) send_counted(p, queued_frame(1518, i % NumQueues));
    while (env.drivers_busy()) env.axi.cycles(40);
    wait_counted();
    for (int p = 0; p < NumPorts; p++) begin
      read_counts(p, now);
      long_dropped[p] = now.frame_err - start_counts[p].frame_err + now.overflow -
          start_counts[p].overflow + now.no_dest - start_counts[p].no_dest;
    end

    // Minimum frames around a ring of the other ports, port 0 reset
    for (int p = 1; p < NumPorts; p++) begin
      ring[p] = NumPorts'(1) << (p % (NumPorts - 1) + 1);
      set_route(p, ring[p]);
    end
    short_first = ledger.size();
    for (int i = 0; i < short_frames; i++)
      for (int p = 1; p < NumPorts; p++) send_counted(p, make(MinFrameBytes, unicast_da()));
    wait_ns(300.0);

    // The reset is held for one port cycle per cell the queues can hold, so
    // that the flush ends while the port is down
    for (int q = 0; q < NumQueues; q++) begin
      bit [31:0] value;
      env.read_into(reg_queue_depth(0, q), value);
      queued += value;
    end
    env.drivers[0].request_reset(reset_cycles, 1'b1, null);
    wait (env.drivers[0].reset_active);
    egress_resets[0].push_back(env.drivers[0].reset_start);
    wait_queues_empty(0, empty_at);
    flush_ns = empty_at - env.drivers[0].reset_start;
    if (env.drivers[0].reset_active) @(env.drivers[0].reset_released);
    else sl_tb_log::error($sformatf("%s: port 0 was released %0.1f ns after its reset, before its queues were empty",
                                    what, env.sb.release_time[0] - env.drivers[0].reset_start));
    settle_port(0);

    // A reset while the core is congested can flush any long frame still
    // owed to port 0
    env.model.port_down[0].hi += long_frames * (NumPorts - 1);
    env.drain();
    congest(1'b0);
    for (int q = 0; q < NumQueues; q++) env.set_queue_limit(0, q, NumCells);

    // Drops of the long frames remove port 0, later ones the next port of
    // the ring
    known_removed = 1'b1;
    for (int p = 0; p < NumPorts; p++) removed[p] = 0;
    for (int p = 1; p < NumPorts; p++) begin
      longint dropped;
      read_counts(p, now);
      dropped = now.frame_err - start_counts[p].frame_err + now.overflow -
          start_counts[p].overflow + now.no_dest - start_counts[p].no_dest;
      removed[0] += long_dropped[p];
      for (int e = 0; e < NumPorts; e++) if (ring[p][e]) removed[e] += dropped - long_dropped[p];
    end
    end_round(from);

    // Each refused frame is short by its stored length in RX_BYTES and is
    // counted once under reason 2
    rx_bytes_now(bytes_now);
    for (int p = 1; p < NumPorts; p++) begin
      bit [31:0] value;
      longint    expected = 0;
      longint    shortfall;
      longint    overflow;
      for (int i = round_first; i < ledger.size(); i++)
        if (ledger[i].ingress == p && ledger[i].ended) expected += ledger[i].len - FcsBytes;
      shortfall = expected - (bytes_now[p] - bytes_at_start[p]);
      env.read_into(reg_counter(p, CntOverflow), value);
      overflow = value - at_start[p];
      if (shortfall > stored * overflow)
        sl_tb_log::error($sformatf("%s: RX_BYTES of port %0d is %0d bytes short, more than the %0d frames counted under reason 2 hold",
                                   what, p, shortfall, overflow));
      shortfall_total += shortfall;
      overflow_total += overflow;
    end
    if (shortfall_total == 0)
      sl_tb_log::error($sformatf("%s: RX_BYTES counts every minimum frame, so none was refused during the flush",
                                 what));
    count_overflow(at_start);
    count_refused(what, bytes_at_start);

    // Time from the Terminate of a minimum frame to its start on the transmit
    // line, for the frames received during the flush
    for (int i = short_first; i < ledger.size(); i++) begin
      sl_tb_frame frame = ledger[i];
      if (frame.t_end < env.drivers[0].reset_start || frame.t_end > empty_at) continue;
      in_flush++;
      foreach (frame.dest[e])
        if (frame.dest[e] != null && frame.dest[e].done) begin
          latency = frame.dest[e].t_out - frame.t_end;
          if (latency > latency_max) latency_max = latency;
        end
    end

    // No frame is sent to port 0 after its reset, so every frame queued
    // there is flushed and none leaves it afterwards
    foreach (env.monitors[0].packets[i]) begin
      sl_tb_packet packet = env.monitors[0].packets[i];
      if (packet.t_start > env.drivers[0].reset_start && packet.last && !packet.is_stop)
        after_reset++;
    end
    if (after_reset != 0)
      sl_tb_log::error($sformatf("%s: %0d frames left port 0 after its reset, although every frame queued for it is flushed",
                                 what, after_reset));
    read_counts(0, now);
    $display("%s: %0d long frames per port, %0d cells per queue of port 0, %0d frames queued at the reset, flush %0.1f ns",
             name, long_frames, limit, queued, flush_ns);
    $display("%s: port 0 sent %0d frames and counted %0d under reason 7 in the round",
             name, now.tx_frames - start_counts[0].tx_frames, now.port_down - start_counts[0].port_down);
    $display("%s: %0d minimum frames per port, %0d received during the flush, longest transit %0.1f ns",
             name, short_frames, in_flush, latency_max);
    $display("%s: %0d minimum frames counted under reason 2, RX_BYTES %0d bytes short (%0d stored minimum frames)",
             name, overflow_total, shortfall_total, shortfall_total / stored);
  endtask

  virtual task body();
    bit chosen[];
    if (!pick_parts("ROUNDS", 6, chosen)) return;

    if (chosen[0]) round("minimum frames from every port to every port", 0);
    if (chosen[1]) round("every port into port 0 in every queue", 1);
    if (chosen[2]) round("a burst of minimum frames on port 0 while the buffer runs out", 2);
    if (chosen[3]) round("preemptable frames on port 0 while the buffer runs out", 3);
    if (chosen[4]) round("long and minimum frames from every port to every port", 4);
    if (chosen[5]) flush_round();
    $display("%s: %0d rounds, %0d with a balance error, %0d frames counted under reason 2, RX_BYTES %0d bytes short",
             name, rounds, rounds_failed, overflow_seen, refused_bytes);
    if (overflow_seen == 0)
      sl_tb_log::error("no frame was counted under reason 2");
    if (refused_bytes == 0)
      sl_tb_log::error("RX_BYTES counts every frame received, so no receive crossing refused a frame and the case was not reached");
  endtask
endclass

// =============================================================================
// top_reset_no_underrun: port resets never raise the underrun interrupt
// =============================================================================

// Every port sends to another at about 70 % load with express and
// preemptable queues, and each port is reset at several points on its
// transmit line. irq_o is watched with only the underrun source enabled.
class sl_tb_test_reset_no_underrun extends sl_tb_test_balance;
  int map[NumPorts];

  function new(sl_tb_env env);
    super.new(env, "top_reset_no_underrun", 6);
  endfunction

  task traffic(int count);
    for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < count; i++) begin
        int         queue = $urandom_range(NumQueues - 1, 0);
        sl_tb_frame frame = queued_frame(i % 3 == 0 ? 1518 : mixed_len(), queue);
        frame.gap = gap_for_load(frame.len, 0.7);
        send(p, frame);
      end
  endtask

  virtual task body();
    point_e points[5] = '{PointExpressMid, PointPreemptMid, PointBeforeEnd, PointAfterEnd,
                          PointBacklog};
    int     args[5] = '{120, 150, 8, 0, 2};
    int     order[NumPorts];

    derangement(map);
    unicast_masks(map);
    for (int p = 0; p < NumPorts; p++) begin
      env.write(reg_port(p, PortQueuePreempt), 32'h0F);
      env.model.queue_preempt[p] = 8'h0F;
    end
    watch_irq_underrun();

    foreach (order[p]) order[p] = p;
    order.shuffle();
    foreach (order[i]) begin
      int port = order[i];
      foreach (points[k]) begin
        bit    reached;
        string what = $sformatf("a reset of port %0d %s", port, point_name(points[k], args[k]));
        traffic(frames_per_port);
        wait_point(port, points[k], args[k], reached, 60000.0);
        if (!reached) sl_tb_log::info($sformatf("reset point not reached, port reset anyway: %s",
                                                what));
        reset_port(port, $urandom_range(20, 2), $urandom_range(1, 0), null);
        settle_port(port);
        check_reset_irq(what);
      end
    end
    env.drain();
    stop_irq_watch();
    $display("%s: %0d port resets, irq_o high for %0d core cycles with only the underrun source enabled",
             name, NumPorts * 5, underrun_cycles);
  endtask
endclass

// =============================================================================
// top_short_reset_flush: short egress resets flush every queued frame
// =============================================================================

// Port 0's queues are filled with long frames from every other port and
// port 0 is reset for 1, 8 and 64 port cycles while they are queued. Once
// PORT_STATUS shows it up again, every other port sends it a few frames.
class sl_tb_test_short_reset_flush extends sl_tb_test_balance;
  localparam int Target = 0;
  localparam int AfterFrames = 4;

  // A port down for a few core cycles can fall between two PORT_STATUS
  // reads, so a read that shows it up and began this long after the reset
  // also counts as up
  localparam realtime UpMarginNs = 1000.0;

  int unsigned queued_total;
  int unsigned flushed_total;
  int unsigned left_after_total;
  int unsigned sent_after_total;
  int unsigned refused_total;

  function new(sl_tb_env env);
    super.new(env, "top_short_reset_flush", 8);
  endfunction

  // Only the frames sent while the flush runs may be refused, and those
  // drops are read back per round
  virtual function bit overflow_allowed(int port);
    return port != Target;
  endfunction

  task automatic queue_depth(int port, output int unsigned depth);
    depth = 0;
    for (int q = 0; q < NumQueues; q++) begin
      bit [31:0] value;
      env.read_into(reg_queue_depth(port, q), value);
      depth += value;
    end
  endtask

  task automatic overflow_sum(output longint total);
    bit [31:0] value;
    total = 0;
    for (int p = 0; p < NumPorts; p++) begin
      env.read_into(reg_counter(p, CntOverflow), value);
      total += value - start_counts[p].overflow;
    end
  endtask

  // Until a PORT_STATUS read that began after the port was seen down shows
  // it up again
  task automatic wait_up(int port, output realtime up_at, output bit down_seen);
    bit [31:0] status;
    realtime   from = $realtime;
    down_seen = 1'b0;
    forever begin
      realtime started = $realtime;
      env.read_into(RegPortStatus, status);
      up_at = $realtime;
      if (!status[port]) down_seen = 1'b1;
      else if (down_seen || started - env.drivers[port].reset_start > UpMarginNs) return;
      if (up_at - from > 100000.0) begin
        sl_tb_log::error($sformatf("port %0d not up again 100 us after its reset", port));
        return;
      end
    end
  endtask

  // Frames of every other port toward the target, one queue per ingress port
  function void send_after();
    for (int i = 0; i < AfterFrames; i++)
      for (int p = 0; p < NumPorts; p++)
        if (p != Target)
          send_counted(p, queued_frame(i % 2 == 0 ? MinFrameBytes : $urandom_range(1518, MinFrameBytes),
                                       p % NumQueues));
  endfunction

  // Frames of the round on the transmit line of the target. Those queued
  // before the reset either left before it or are counted under reason 7.
  // Those sent after the port showed up leave once each, in order per
  // ingress port, unless a receive crossing refused them during the flush.
  task check_flush(string what, int unsigned split, int unsigned settled, realtime reset_at,
                   realtime up_at, int unsigned depth, longint refused);
    sl_tb_xgmii_monitor monitor = env.monitors[Target];
    realtime            period = env.port_vif[Target].period_ns;
    realtime            release_at = env.sb.release_time[Target];
    realtime            first_after = -1.0;
    int unsigned        index[int unsigned];
    int unsigned        order[NumPorts][$];
    int unsigned        last_out[NumPorts];
    int unsigned        queued = split - round_first;
    int unsigned        left_before = 0;
    int unsigned        left_after = 0;
    int unsigned        race = 0;
    int unsigned        late = 0;
    int unsigned        repeated = 0;
    int unsigned        missing_flush = 0;
    int unsigned        missing_settled = 0;
    counts_t            now;
    longint             down;

    for (int i = round_first; i < ledger.size(); i++) index[ledger[i].id] = i;
    for (int i = split; i < ledger.size(); i++) order[ledger[i].ingress].push_back(ledger[i].id);
    foreach (last_out[p]) last_out[p] = split;

    foreach (monitor.packets[k]) begin
      sl_tb_packet packet = monitor.packets[k];
      realtime     driven = packet.t_end - period;
      int unsigned i;
      int          ingress;
      int          found;
      if (!packet.last || packet.is_stop || !index.exists(packet.id)) continue;
      i = index[packet.id];

      // Queued before the reset
      if (i < split) begin
        if (driven < reset_at) begin
          left_before++;
          if (driven > reset_at - race_window_ns) race++;
        end else begin
          left_after++;
          if (first_after < 0.0) first_after = packet.t_start;
        end
        continue;
      end

      // Sent after the port showed up
      ingress = ledger[i].ingress;
      found = -1;
      for (int n = 0; n < order[ingress].size(); n++) if (order[ingress][n] == packet.id) begin
        found = n;
        break;
      end
      if (found < 0) repeated++;
      else order[ingress].delete(found);
      if (i < last_out[ingress]) late++;
      else last_out[ingress] = i;
    end
    foreach (order[p])
      foreach (order[p][n]) begin
        if (index[order[p][n]] < settled) missing_flush++;
        else missing_settled++;
      end

    if (depth == 0)
      sl_tb_log::error($sformatf("%s: the queues of port %0d were empty before the reset, so the case was not reached",
                                 what, Target));
    if (left_after != 0)
      sl_tb_log::error($sformatf("%s: %0d of the %0d frames queued before the reset left port %0d after it, the first %0.1f ns after the release",
                                 what, left_after, queued, Target, first_after - release_at));
    if (missing_flush != refused)
      sl_tb_log::error($sformatf("%s: %0d of the frames sent to port %0d after PORT_STATUS showed it up never left it, and %0d were refused under reason 2",
                                 what, missing_flush, Target, refused));
    if (missing_settled != 0)
      sl_tb_log::error($sformatf("%s: %0d of the frames sent to port %0d after its flush had ended never left it",
                                 what, missing_settled, Target));
    if (repeated != 0)
      sl_tb_log::error($sformatf("%s: %0d frames sent to port %0d after it showed up left it more than once",
                                 what, repeated, Target));
    if (late != 0)
      sl_tb_log::error($sformatf("%s: %0d frames sent to port %0d after it showed up left it after a later frame of their ingress port and queue",
                                 what, late, Target));

    // Reason 7 once per queued copy that had not left, and a frame in the
    // race window in TX_FRAMES or under reason 7
    read_counts(Target, now);
    down = now.port_down - start_counts[Target].port_down;
    if (down < queued - left_before || down > queued - left_before + race)
      sl_tb_log::error($sformatf("%s: %0d frames were owed to port %0d before the reset and %0d left before it, but DROP_PORT_DOWN rose by %0d, expected %0d%s",
                                 what, queued, Target, left_before, down, queued - left_before,
                                 race > 0 ? $sformatf(" to %0d", queued - left_before + race) : ""));
    if (now.queue_full != start_counts[Target].queue_full)
      sl_tb_log::error($sformatf("%s: DROP_QUEUE_FULL of port %0d rose by %0d, expected none",
                                 what, Target, now.queue_full - start_counts[Target].queue_full));

    queued_total += queued - left_before;
    flushed_total += down;
    left_after_total += left_after;
    sent_after_total += ledger.size() - split;
    refused_total += refused;
    $display("MEASURED %s: %s at %0.1f ns, %0d frames in the queues before the reset, %0d owed, %0d left before it, %0d counted under reason 7, %0d left after it, up %0.1f ns after the release, %0d of %0d frames refused during the flush",
             name, what, reset_at, depth, queued, left_before, down, left_after, up_at - release_at, refused,
             settled - split);
  endtask

  task round(int cycles);
    string       what = $sformatf("a reset of port %0d for %0d port cycles", Target, cycles);
    int unsigned split;
    int unsigned settled;
    int unsigned depth;
    realtime     reset_at;
    realtime     up_at;
    bit          down_seen;
    longint      refused;
    longint      refused_late;

    begin_round(what);
    for (int p = 0; p < NumPorts; p++)
      set_route(p, p == Target ? NumPorts'(1) << (Target + 1) : NumPorts'(1) << Target);

    // Long frames into every queue of the target
    for (int i = 0; i < frames_per_port; i++)
      for (int p = 0; p < NumPorts; p++)
        if (p != Target) send_counted(p, queued_frame(1518, i % NumQueues));
    while (env.drivers_busy()) env.axi.cycles(40);
    wait_counted();
    split = ledger.size();
    overflow_sum(refused);
    if (refused != 0)
      sl_tb_log::error($sformatf("%s: %0d long frames were counted under reason 2 with no flush running",
                                 what, refused));

    // Short reset while they are queued
    queue_depth(Target, depth);
    env.drivers[Target].request_reset(cycles, 1'b1, null);
    wait (env.drivers[Target].reset_active);
    reset_at = env.drivers[Target].reset_start;
    egress_resets[Target].push_back(reset_at);
    wait_up(Target, up_at, down_seen);
    if (!down_seen)
      sl_tb_log::info($sformatf("%s: PORT_STATUS never read port %0d down, up taken %0.0f ns after the reset",
                                what, Target, UpMarginNs));
    env.model.egress_unsure[Target]  = 1'b0;
    env.model.ingress_unsure[Target] = 1'b0;

    // Frames sent as soon as the port shows up. The flush still runs, and
    // while it lasts a receive crossing can fill and refuse frames under
    // reason 2, which the model takes as a buffer that may run out.
    env.model.exhausted = 1'b1;
    for (int p = 0; p < NumPorts; p++) if (p != Target) env.model.rx_bytes_known[p] = 1'b0;
    send_after();
    while (env.drivers_busy()) env.axi.cycles(40);
    env.model.exhausted = 1'b0;
    env.drain();
    overflow_sum(refused);
    settled = ledger.size();

    // Frames sent once the flush has ended
    send_after();
    env.drain();
    overflow_sum(refused_late);
    if (refused_late != refused)
      sl_tb_log::error($sformatf("%s: %0d frames sent after the flush had ended were counted under reason 2",
                                 what, refused_late - refused));

    // Every drop under reason 2 removes the target
    known_removed = 1'b1;
    for (int p = 0; p < NumPorts; p++) removed[p] = 0;
    removed[Target] = refused_late;
    end_round(reset_at - 1.0);
    check_flush(what, split, settled, reset_at, up_at, depth, refused);
  endtask

  virtual task body();
    int lengths[3] = '{1, 8, 64};
    foreach (lengths[i]) round(lengths[i]);
    $display("MEASURED %s: %0d rounds, %0d with a balance error, %0d frames owed at the resets, %0d counted under reason 7, %0d queued frames left after a reset, %0d frames sent after the port showed up, %0d refused during a flush",
             name, rounds, rounds_failed, queued_total, flushed_total, left_after_total,
             sent_after_total, refused_total);
  endtask
endclass

// =============================================================================
// Test by name
// =============================================================================

function automatic sl_tb_test sl_tb_make_balance_test(string name, sl_tb_env env);
  sl_tb_test_reset_tx_balance  reset_tx_balance;
  sl_tb_test_reset_no_underrun reset_no_underrun;
  sl_tb_test_rx_overflow       rx_overflow;
  sl_tb_test_short_reset_flush short_reset_flush;
  case (name)
    "top_rx_overflow": begin
      rx_overflow = new(env);
      return rx_overflow;
    end
    "top_reset_tx_balance": begin
      reset_tx_balance = new(env);
      return reset_tx_balance;
    end
    "top_short_reset_flush": begin
      short_reset_flush = new(env);
      return short_reset_flush;
    end
    "top_reset_no_underrun": begin
      reset_no_underrun = new(env);
      return reset_no_underrun;
    end
    default: return null;
  endcase
endfunction
