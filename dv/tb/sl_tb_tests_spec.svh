// =============================================================================
// sl_tb_tests_spec.svh: tests of specification rules without an earlier test
// =============================================================================

virtual class sl_tb_test_spec extends sl_tb_test_gate;
  function new(sl_tb_env env, string name, int default_frames);
    super.new(env, name, default_frames);
  endfunction

  task wait_started(sl_tb_frame frame);
    while (!frame.started) env.axi.cycles(4);
  endtask

  // The model judges a queue's cell limit against the frame alone. A frame
  // that the ring or the cells already queued refuse is taken from the frames
  // owed here and counted under reason 6 instead.
  function void expect_queue_full(sl_tb_frame frame, int egress);
    sl_tb_expect entry = frame.dest[egress];
    int          list;
    if (entry == null) begin
      sl_tb_log::error($sformatf(
                       "%s is not owed to egress port %0d, so it cannot be refused there",
                       frame.describe(),
                       egress
                       ));
      return;
    end
    list = env.sb.index(egress, frame.ingress, entry.queue);
    env.sb.settle(entry);
    foreach (env.sb.pending[list][i])
    if (env.sb.pending[list][i] == entry) begin
      env.sb.pending[list].delete(i);
      break;
    end
    frame.dest[egress] = null;
    frame.certain_full[egress] = 1'b1;
    env.model.queue_full[egress][entry.queue].lo++;
    env.model.queue_full[egress][entry.queue].hi++;
  endfunction

  function int pick_stream(ref int used[$]);
    int s;
    do s = $urandom_range(NumStreams - 1, 0); while (s inside {used});
    used.push_back(s);
    return s;
  endfunction

  task check_irq_clear(int source, string what);
    bit [31:0] status;
    env.read_into(RegIrqStatus, status);
    if (status[source])
      sl_tb_log::error($sformatf("IRQ_STATUS bit %0d set after %s", source, what));
  endtask
endclass

// =============================================================================
// top_spec_queue_full: descriptor ring full and cell limit of a held queue
// =============================================================================

class sl_tb_test_spec_queue_full extends sl_tb_test_spec;
  localparam int Ingress = 0;
  localparam int Egress = 1;
  localparam int RingQueue = 2;
  localparam int LimitQueue = 3;
  localparam int Extra = 4;
  localparam longint Cycle = 10000;

  function new(sl_tb_env env);
    super.new(env, "top_spec_queue_full", 0);
  endfunction

  function sl_tb_frame queued_frame(int len, int queue);
    sl_tb_frame frame = make(len, unicast_da());
    vlan(frame, queue, 100);
    return frame;
  endfunction

  task check_queue(int queue, int depth, int cells, int refused);
    env.read_check(reg_queue_depth(Egress, queue), depth, '1, $sformatf(
                   "QUEUE_DEPTH[%0d] of the held queue", queue));
    env.read_check(reg_queue_occupancy(Egress, queue), cells, '1, $sformatf(
                   "QUEUE_OCCUPANCY[%0d] of the held queue", queue));
    env.read_check(reg_queue_full(Egress, queue), refused, '1, $sformatf(
                   "DROP_QUEUE_FULL[%0d] of the held queue", queue));
  endtask

  virtual task body();
    longint intervals[$] = '{Cycle};
    bit [8:0] bits[$] = '{9'h0FF & ~((9'h1 << RingQueue) | (9'h1 << LimitQueue))};
    sl_tb_frame ring[$];
    sl_tb_frame limited[$];
    int lengths[] = '{300, 300, 300, 64, 64};
    bit refused[] = '{1'b0, 1'b0, 1'b1, 1'b0, 1'b1};
    int held_cells;

    // Identity PCP map, so the PCP names the queue
    env.set_default_mask(Ingress, NumPorts'(1) << Egress);
    env.sb.priority_check[Egress] = 1'b1;
    schedule(Egress, start_after(env.clock_model.now() + 8000.0, Cycle), Cycle, intervals, bits);

    // Ring: minimum frames of two cells each, DescPerQueue of them admitted
    for (int i = 0; i < DescPerQueue + Extra; i++) begin
      sl_tb_frame frame = queued_frame(MinFrameBytes, RingQueue);
      send(Ingress, frame);
      ring.push_back(frame);
    end
    foreach (ring[i]) begin
      wait_started(ring[i]);
      if (i >= DescPerQueue) expect_queue_full(ring[i], Egress);
    end

    // Cell limit of 22: 10 and 10 cells admitted, 10 refused, 2 admitted at
    // the limit exactly, 2 refused
    env.set_queue_limit(Egress, LimitQueue, 22);
    foreach (lengths[i]) begin
      sl_tb_frame frame = queued_frame(lengths[i], LimitQueue);
      send(Ingress, frame);
      limited.push_back(frame);
    end
    foreach (limited[i]) begin
      wait_started(limited[i]);
      if (refused[i]) expect_queue_full(limited[i], Egress);
    end
    while (env.drivers_busy()) env.axi.cycles(40);
    wait_ns(3000.0);
    check_queue(RingQueue, DescPerQueue, 2 * DescPerQueue, Extra);
    check_queue(LimitQueue, 3, 22, 2);

    // A raised limit applies to the next frame judged: 2 cells admitted at
    // 24 exactly, the next 2 refused
    env.set_queue_limit(Egress, LimitQueue, 24);
    for (int i = 0; i < 2; i++) begin
      sl_tb_frame frame = queued_frame(MinFrameBytes, LimitQueue);
      send(Ingress, frame);
      wait_started(frame);
      if (i == 1) expect_queue_full(frame, Egress);
    end
    while (env.drivers_busy()) env.axi.cycles(40);
    wait_ns(3000.0);
    check_queue(LimitQueue, 4, 24, 3);
    held_cells = 2 * DescPerQueue + 24;
    env.read_check(RegFreeCells, NumCells - held_cells, '1, "FREE_CELLS with two queues held");

    // Opening the gates sends the higher queue first, each in arrival order
    env.set_queue_limit(Egress, LimitQueue, NumCells);
    env.write(reg_port(Egress, PortGateCtrl), 32'h0);
    env.drain();
    measured($sformatf(
             "ring of %0d descriptors held %0d frames and refused %0d, queue limit refused 3 of 7 frames, %0d cells held",
             DescPerQueue,
             DescPerQueue,
             Extra,
             held_cells
             ));
  endtask
endclass

// =============================================================================
// top_spec_same_cycle: frames ending in one cycle on several ports
// =============================================================================

class sl_tb_test_spec_same_cycle extends sl_tb_test_spec;
  localparam int Rounds = 16;
  localparam int Egress = 3;

  function new(sl_tb_env env);
    super.new(env, "top_spec_same_cycle", 0);
  endfunction

  // Ports 0 to 2 share one clock and phase, so their frames end together
  virtual function void clocks();
    int together[] = '{0, 1, 2};
    env.random_clocks();
    same_clock(together, int'($urandom_range(200, 0)) - 100, 0.0);
  endfunction

  // The order in which the frames of one round left, as ingress ports
  function string order_of(sl_tb_frame frames[3]);
    int    ports[$] = '{0, 1, 2};
    string text = "";
    ports.sort(p) with (frames[p].dest[Egress].t_out);
    foreach (ports[i]) text = {text, i > 0 ? ", " : "", $sformatf("%0d", ports[i])};
    return text;
  endfunction

  virtual task body();
    realtime last_out  [3] = '{0.0, 0.0, 0.0};
    int      orders    [string];
    string   seen = "";
    int      whole = 0;

    for (int p = 0; p < 3; p++) env.set_default_mask(p, NumPorts'(1) << Egress);
    for (int round = 0; round < Rounds; round++) begin
      int         len = round % 4 == 0 ? MinFrameBytes : $urandom_range(600, MinFrameBytes);
      int         lane = (round % 2) * 4;
      realtime    start_edge;
      sl_tb_frame frames                                                                    [3];
      bit         left = 1'b1;

      // Frames from single ports in between, so the rounds meet the ports'
      // paths through the core in different states
      repeat (round % 4) begin
        int         port = $urandom_range(2, 0);
        sl_tb_frame single = make($urandom_range(300, MinFrameBytes), unicast_da());
        send(port, single);
        env.wait_delivered(single);
        if (single.dest[Egress] != null && single.dest[Egress].done)
          last_out[port] = single.dest[Egress].t_out;
      end
      start_edge = next_edge(0, $realtime + 200.0);

      for (int p = 0; p < 3; p++) begin
        frames[p] = make(len, unicast_da());
        if (round % 3 == 1) vlan(frames[p], 5, 77);
        void'(send_at(p, frames[p], start_edge, lane));
      end
      env.wait_delivered(frames[2]);
      env.wait_delivered(frames[1]);
      env.wait_delivered(frames[0]);
      if (frames[0].t_end != frames[1].t_end || frames[1].t_end != frames[2].t_end) begin
        sl_tb_log::error($sformatf("round %0d: the three frames did not end at one edge", round));
        continue;
      end

      // Every frame of the round leaves, after the earlier frames of its port
      for (int p = 0; p < 3; p++) begin
        if (frames[p].dest[Egress] == null || !frames[p].dest[Egress].done) begin
          sl_tb_log::error(
              $sformatf(
              "round %0d: %s did not leave egress port %0d", round, frames[p].describe(), Egress));
          left = 1'b0;
          continue;
        end
        if (frames[p].dest[Egress].t_out <= last_out[p])
          sl_tb_log::error($sformatf(
                           "round %0d: %s left egress port %0d at %0.1f ns, not after the frame before it from port %0d at %0.1f ns",
                           round,
                           frames[p].describe(),
                           Egress,
                           frames[p].dest[Egress].t_out,
                           p,
                           last_out[p]
                           ));
        last_out[p] = frames[p].dest[Egress].t_out;
      end
      if (!left) continue;
      whole++;
      if (orders.exists(order_of(frames))) orders[order_of(frames)]++;
      else orders[order_of(frames)] = 1;
    end

    foreach (orders[order]) seen = {seen, $sformatf(" (%s) %0d", order, orders[order])};
    measured($sformatf(
             "%0d of %0d rounds of three frames ending together left egress port %0d, orders by ingress port:%s",
             whole,
             Rounds,
             Egress,
             seen
             ));
  endtask
endclass

// =============================================================================
// top_spec_seq_wrap: recovery resets at the sequence wrap, both replicas
// =============================================================================

class sl_tb_test_spec_seq_wrap extends sl_tb_test_spec;
  localparam int PathA = 1;
  localparam int PathB = 2;
  localparam int Dest = 3;
  localparam int History = 8;
  localparam int TimeoutTicks = 50;
  localparam int TickNs = 100;

  int stream;
  int pairs;
  int accepted_on[2];

  function new(sl_tb_env env);
    super.new(env, "top_spec_seq_wrap", 0);
  endfunction

  virtual function void clocks();
    int pair[] = '{PathA, PathB};
    env.random_clocks();
    same_clock(pair, int'($urandom_range(100, 0)) - 50, 0.0);
  endfunction

  // One number on the paths asked for, at one edge when both are asked
  task number(int seq, bit on_a, bit on_b);
    int         len = $urandom_range(200, MinFrameBytes);
    realtime    start_edge = next_edge(PathA, $realtime + 100.0);
    sl_tb_frame a = stream_frame(stream, seq, len);
    sl_tb_frame b = stream_frame(stream, seq, len);
    longint     passed = env.model.seq.passed[stream].lo;
    longint     duplicate = env.model.seq.duplicate[stream].lo;
    if (on_a) void'(send_at(PathA, a, start_edge, 0));
    if (on_b) void'(send_at(PathB, b, start_edge, 0));
    wait_ns(1000.0);
    if (on_a && on_b) check_pair(seq, a, b, passed, duplicate);
  endtask

  // Either replica of a pair may be taken first. Exactly one leaves, the
  // other is a duplicate, and the counters match the model.
  task check_pair(int seq, sl_tb_frame a, sl_tb_frame b, longint passed, longint duplicate);
    sl_tb_seq model = env.model.seq;
    env.wait_delivered(a);
    env.wait_delivered(b);
    pairs++;
    if (a.seen[Dest] == b.seen[Dest])
      sl_tb_log::error($sformatf(
                       "number %0d: %s of the replicas left egress port %0d, expected exactly one",
                       seq,
                       a.seen[Dest] ? "both" : "neither",
                       Dest
                       ));
    else accepted_on[b.seen[Dest]]++;
    if (model.passed[stream].lo != passed + 1 || model.duplicate[stream].lo != duplicate + 1)
      sl_tb_log::error($sformatf(
                       "number %0d: the model accepted %0d and discarded %0d as duplicates, expected one each",
                       seq,
                       model.passed[stream].lo - passed,
                       model.duplicate[stream].lo - duplicate
                       ));
    expect_counter($sformatf("SEQ_PASSED after the replicas of %0d", seq), CntSeqPassed,
                   int'(model.passed[stream].lo));
    expect_counter($sformatf("SEQ_DUPLICATE after the replicas of %0d", seq), CntSeqDuplicate,
                   int'(model.duplicate[stream].lo));
  endtask

  // Long enough for the timeout with a margin of the tick phase
  task expire();
    wait_ns(real'((TimeoutTicks + 30) * TickNs));
  endtask

  task expect_counter(string name, int offset, int value);
    env.read_check(reg_stream_counter(stream, offset), value, '1, name);
  endtask

  virtual task body();
    bit [31:0] status;

    stream = $urandom_range(NumStreams - 1, 0);
    tag_stream(stream, NumPorts'(1) << Dest, 0, NumPorts'(1) << Dest, 3'b010);
    env.write(RegSeqTick, TickNs);
    env.write(reg_stream(stream, StreamSeqCtrl), {16'(TimeoutTicks), 16'(History)});

    // Up to the wrap on both paths
    for (int n = 65531; n <= 65535; n++) number(n, 1'b1, 1'b1);

    // A timeout ends at the wrap. Number 0 starts a new history, so 65535
    // and 65534 are now accepted out of order instead of as duplicates.
    expire();
    number(0, 1'b1, 1'b1);
    number(65535, 1'b1, 1'b0);
    number(65534, 1'b1, 1'b0);
    number(1, 1'b1, 1'b1);
    expect_counter("SEQ_RESETS after a timeout at the wrap", CntSeqResets, 1);
    expect_counter("SEQ_DUPLICATE after a timeout at the wrap", CntSeqDuplicate, 7);
    expect_counter("SEQ_OUT_OF_ORDER after a timeout at the wrap", CntSeqOutOfOrder, 2);

    // A write of SEQ_CTRL at the wrap: 65535 is fresh, 0 follows it, and
    // 65535 again is a duplicate. A write is not counted as a reset.
    env.write(reg_stream(stream, StreamSeqCtrl), {16'(TimeoutTicks), 16'(History)});
    number(65535, 1'b1, 1'b1);
    number(0, 1'b1, 1'b1);
    number(65535, 1'b1, 1'b0);
    expect_counter("SEQ_RESETS after a write of SEQ_CTRL", CntSeqResets, 1);

    // A timeout across a jump of six: a new history, and nothing lost
    expire();
    number(6, 1'b1, 1'b1);
    number(5, 1'b1, 1'b0);
    number(7, 1'b1, 1'b1);
    env.drain();
    expect_counter("SEQ_RESETS at the end", CntSeqResets, 2);
    expect_counter("SEQ_LOST at the end", CntSeqLost, 0);
    env.read_into(reg_stream(stream, StreamSeqStatus), status);
    if (status[31:16] != 7)
      sl_tb_log::error($sformatf("SEQ_STATUS reads %08h, expected 7 as the latest accepted", status
                       ));
    measured($sformatf(
             "stream %0d: %0d pairs, replica of port %0d accepted in %0d and of port %0d in %0d, resets %s, duplicates %s, out of order %s, lost %s",
             stream,
             pairs,
             PathA,
             accepted_on[0],
             PathB,
             accepted_on[1],
             sl_tb_range_text(
                 env.model.seq.resets[stream]
             ),
             sl_tb_range_text(
                 env.model.seq.duplicate[stream]
             ),
             sl_tb_range_text(
                 env.model.seq.out_of_order[stream]
             ),
             sl_tb_range_text(
                 env.model.seq.lost[stream]
             )
             ));
  endtask
endclass

// =============================================================================
// top_spec_event_log: overflow of the event log and its read pointer
// =============================================================================

class sl_tb_test_spec_event_log extends sl_tb_test_spec;
  localparam int Streams = 32;
  localparam longint Period = 1024;
  localparam longint Window = 100;
  localparam int Lost = 150;

  int streams[$];

  function new(sl_tb_env env);
    super.new(env, "top_spec_event_log", 0);
  endfunction

  function int loggable(int from);
    int count = 0;
    for (int i = from; i < env.wd.events.size(); i++)
    if (env.wd.events[i].verdict != VerdictOnTime || env.wd.log_on_time) count++;
    return count;
  endfunction

  task disarm();
    foreach (streams[i]) env.write(reg_stream(streams[i], StreamWdCtrl), 32'h0);
    env.axi.cycles(int'(env.wd.LateMissingBound / 2.5) + 200);
  endtask

  task check_entry(int entry, sl_wd_event_t ev);
    bit [31:0] words[4];
    for (int w = 0; w < 4; w++) env.read_into(reg_event_log(entry, w), words[w]);
    if (words[0][15:0] != 16'(ev.stream) || words[0][18:16] != ev.verdict || !words[0][31] ||
        words[1] != ev.stamp.ns[31:0] || words[2] != ev.stamp.ns[63:32] ||
        words[3][15:0] != ev.stamp.frac)
      sl_tb_log::error($sformatf(
                       "event log entry %0d reads %08h %08h %08h %08h, expected stream %0d %s stamp %0d.%04h",
                       entry,
                       words[0],
                       words[1],
                       words[2],
                       words[3],
                       ev.stream,
                       sl_tb_verdict_name(
                           ev.verdict
                       ),
                       ev.stamp.ns,
                       ev.stamp.frac
                       ));
  endtask

  virtual task body();
    int entries[] = '{0, 1, 255, 511};
    int used[$];
    int logged;
    int later;
    real first_open;

    wait_locked();

    // Entries never written read 0
    foreach (entries[i])
      for (int w = 0; w < 4; w++)
        env.read_check(reg_event_log(entries[i], w), 0, '1, "event log entry never written");
    env.read_check(RegEvlogWptr, 0, '1, "EVLOG_WPTR before any event");
    env.read_check(RegEvlogRptr, 0, '1, "EVLOG_RPTR before any event");

    // Streams that never receive a frame give a missing event every window
    first_open = start_after(env.clock_model.now() + 4000.0, Period);
    for (int i = 0; i < Streams; i++) begin
      streams.push_back(pick_stream(used));
      watch_stream(streams[i], longint'(first_open) + i * 29, Period, Window);
    end
    while (loggable(0) < EventLogEntries + Lost) env.axi.cycles(40);
    disarm();
    logged = loggable(0);

    // Full log: the write pointer wraps to 0 with its full bit, and every
    // event past 512 is lost and raises interrupt bit 3
    env.read_check(RegEvlogWptr, 32'h0001_0000, '1, "EVLOG_WPTR of a full log");
    env.read_check(RegEvlogOverflow, logged - EventLogEntries, '1, "EVLOG_OVERFLOW");
    for (int i = 0; i < EventLogEntries; i++) check_entry(i, env.wd.events[i]);
    check_irq(IrqEvlogOvf, "an event lost to a full log");

    // Writing the read pointer unchanged frees nothing, and a full log is
    // freed in two writes
    env.write(RegEvlogRptr, 0);
    env.read_check(RegEvlogWptr, 32'h0001_0000, '1,
                   "EVLOG_WPTR after EVLOG_RPTR written unchanged");
    env.write(RegEvlogRptr, 300);
    env.read_check(RegEvlogRptr, 300, '1, "EVLOG_RPTR");
    env.read_check(RegEvlogWptr, 32'h0000_0000, '1, "EVLOG_WPTR after 300 entries freed");
    env.write(RegEvlogRptr, 0);
    env.read_check(RegEvlogWptr, 32'h0000_0000, '1, "EVLOG_WPTR after the log was freed");

    // New events are written from entry 0 again, and none is lost
    later = env.wd.events.size();
    streams.delete();
    streams.push_back(pick_stream(used));
    watch_stream(streams[0], start_after(env.clock_model.now() + 4000.0, Period), Period, Window);
    wait_ns(8.0 * Period + 4000.0);
    disarm();
    env.read_check(RegEvlogWptr, loggable(later), '1, "EVLOG_WPTR after new events");
    env.read_check(RegEvlogOverflow, logged - EventLogEntries, '1,
                   "EVLOG_OVERFLOW after new events");
    for (int i = later; i < env.wd.events.size(); i++) check_entry(i - later, env.wd.events[i]);
    check_irq_clear(IrqEvlogOvf, "new events in a freed log");
    measured($sformatf(
             "%0d events logged, %0d lost, %0d logged again after the log was freed",
             EventLogEntries,
             logged - EventLogEntries,
             loggable(
                 later
             )
             ));
    if (loggable(later) == 0) sl_tb_log::error("no event was logged after the log was freed");

    // The log was read out here, which the check at the end does not expect
    env.wd.events.delete();
  endtask
endclass

// =============================================================================
// top_spec_underrun: attempts on the transmit crossings at fast port clocks
// =============================================================================

class sl_tb_test_spec_underrun extends sl_tb_test_spec;
  function new(sl_tb_env env);
    super.new(env, "top_spec_underrun", 80);
  endfunction

  // Every port clock at the top of its tolerance drains its crossing
  // fastest. +PPM= sets another offset for every port.
  virtual function void clocks();
    int ppm;
    if (!$value$plusargs("PPM=%d", ppm)) ppm = 100;
    for (int p = 0; p < NumPorts; p++)
    env.set_port_clock(p, real'(ppm), $urandom_range(6399, 0) / 1000.0);
  endfunction

  function int underruns();
    int total = 0;
    foreach (env.sb.cut_unsure[p]) total += env.sb.cut_unsure[p];
    return total;
  endfunction

  virtual task body();
    int        map    [NumPorts];
    bit [31:0] status;
    int        cut;
    bit        chosen [      ];
    if (!pick_parts("PHASES", 3, chosen)) return;

    derangement(map);
    unicast_masks(map);
    for (int p = 0; p < NumPorts; p++) preempt_queue0(p);

    // Line rate with no egress oversubscribed: never an underrun
    if (chosen[0]) begin
      env.sb.line_rate_check = 1'b1;
      for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < frames_per_port; i++)
      send(p, $urandom_range(1, 0) ? express_frame(mixed_len()) : make(mixed_len(), unicast_da()));
      env.drain();
      env.sb.line_rate_check = 1'b0;
      check_irq_clear(IrqUnderrun, "line rate with no egress oversubscribed");
    end

    // Every port broadcasts at a seventh of line rate or less, so every
    // frame is read once per egress and no egress is oversubscribed
    if (chosen[1]) begin
      for (int p = 0; p < NumPorts; p++) env.set_default_mask(p, '1);
      for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < frames_per_port / 2; i++) begin
        sl_tb_frame frame = $urandom_range(
            1, 0
        ) ? express_frame(
            mixed_len()
        ) : make(
            mixed_len(), unicast_da()
        );
        frame.gap = gap_for_load(frame.len, 0.9 / (NumPorts - 1));
        send(p, frame);
      end
      env.drain();
      check_irq_clear(IrqUnderrun, "broadcast from every port with no egress oversubscribed");
    end

    // Every port broadcasts at line rate, so every egress is oversubscribed
    // seven times and the buffer runs out. An underrun, if any, must set
    // interrupt bit 6, and none may set it otherwise.
    if (!chosen[2]) return;
    for (int p = 0; p < NumPorts; p++) begin
      env.set_default_mask(p, '1);
      env.model.congested[p] = 1'b1;
      env.monitors[p].allow_abort = 1'b1;
    end
    env.model.exhausted = 1'b1;
    for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < frames_per_port / 2; i++)
        send(p, i % 2 ? express_frame(1518) : make(i % 4 == 0 ? MinFrameBytes : 1518, unicast_da()
             ));
    env.drain();
    foreach (env.monitors[p]) env.monitors[p].allow_abort = 1'b0;
    cut = underruns();
    env.read_into(RegIrqStatus, status);
    if (status[IrqUnderrun] != (cut > 0))
      sl_tb_log::error($sformatf(
                       "IRQ_STATUS bit %0d is %0d after %0d frames cut on the transmit line outside a reset",
                       IrqUnderrun,
                       status[IrqUnderrun],
                       cut
                       ));
    if (cut > 0) check_irq(IrqUnderrun, "a transmit underrun");
    measured($sformatf(
             "%0d frames cut by an underrun with every egress oversubscribed at +100 ppm", cut));
    for (int p = 0; p < NumPorts; p++) env.model.congested[p] = 1'b0;
    env.model.exhausted = 1'b0;
  endtask
endclass

// =============================================================================
// top_spec_broadcast: broadcast copies read together, one frame at a time
// =============================================================================

class sl_tb_test_spec_broadcast extends sl_tb_test_spec;
  function new(sl_tb_env env);
    super.new(env, "top_spec_broadcast", 24);
  endfunction

  // One frame in the switch at a time, then two ports together, so every
  // egress reads the same cells at once with no egress oversubscribed
  virtual task body();
    int lengths[] = '{64, 65, 127, 128, 256, 511, 512, 1024, 1500, 1518};
    for (int p = 0; p < NumPorts; p++) env.set_default_mask(p, '1);
    foreach (lengths[i]) begin
      sl_tb_frame frame = make(lengths[i], unicast_da());
      send(i % NumPorts, frame);
      env.wait_delivered(frame);
      wait_ns(500.0);
    end
    for (int i = 0; i < frames_per_port; i++) begin
      sl_tb_frame first = make(mixed_len(), unicast_da());
      sl_tb_frame second = make(mixed_len(), unicast_da());
      send(0, first);
      send(1, second);
      env.wait_delivered(first);
      env.wait_delivered(second);
      wait_ns(500.0);
    end
  endtask
endclass

// =============================================================================
// top_spec_fwd_change: forwarding entry rewritten while frames are classified
// =============================================================================

class sl_tb_test_spec_fwd_change extends sl_tb_test_spec;
  localparam int Ingress = 0;
  localparam int Changes = 8;

  // A frame started this long before the write was surely looked up before it
  localparam realtime LookupNs = 600.0;

  function new(sl_tb_env env);
    super.new(env, "top_spec_fwd_change", 160);
  endfunction

  virtual task body();
    int stream = $urandom_range(NumStreams - 1, 0);
    bit [NumPorts-1:0] masks[2] = '{NumPorts'(1) << 1, (NumPorts'(1) << 2) | (NumPorts'(1) << 3)};
    int queues[2] = '{0, 5};
    bit [NumPorts-1:0] tags[2] = '{NumPorts'(1) << 1, NumPorts'(1) << 3};
    sl_tb_frame sent[$];
    sl_tb_frame unsure[$];
    bit [NumPorts-1:0] old_masks[$];
    bit [NumPorts-1:0] new_masks[$];
    int entry = 0;
    int whole = 0;

    tag_stream(stream, masks[0], queues[0], tags[0], 3'b000);
    for (int i = 0; i < frames_per_port; i++) begin
      sl_tb_frame frame = stream_frame(stream, i, $urandom_range(200, MinFrameBytes));
      frame.gap = $urandom_range(200, 100);
      send(Ingress, frame);
      sent.push_back(frame);
    end

    // Each change is issued at a random point of the traffic. Frames that
    // started around it may take either entry, and are checked below.
    for (int c = 0; c < Changes; c++) begin
      realtime issued;
      realtime answered;
      wait_ns($urandom_range(4000, 1500));
      entry = 1 - entry;
      tag_stream(stream, masks[entry], queues[entry], tags[entry], 3'b000);
      issued   = env.model.write_issued;
      answered = $realtime;
      foreach (sent[i])
      if (sent[i].started && sent[i].t_start > issued - LookupNs &&
            sent[i].t_start <= answered) begin
        env.sb.relax(sent[i]);
        unsure.push_back(sent[i]);
        old_masks.push_back(masks[1-entry]);
        new_masks.push_back(masks[entry]);
      end
    end
    env.drain();

    // Each frame of the change used the whole old or the whole new entry
    foreach (unsure[i]) begin
      bit [NumPorts-1:0] seen = '0;
      for (int p = 0; p < NumPorts; p++) seen[p] = unsure[i].seen[p];
      if (seen == old_masks[i] || seen == new_masks[i]) whole++;
      else
        sl_tb_log::error($sformatf(
                         "%s left on ports %b, expected the old entry's %b or the new entry's %b",
                         unsure[i].describe(),
                         seen,
                         old_masks[i],
                         new_masks[i]
                         ));
    end
    measured($sformatf(
             "%0d changes of the forwarding entry, %0d frames looked up around a change, %0d of them on the ports of one entry",
             Changes,
             unsure.size(),
             whole
             ));
    if (unsure.size() == 0) sl_tb_log::error("no frame was looked up around a change");
  endtask
endclass

// =============================================================================
// top_spec_key_move: a key moved between streams while frames are looked up
// =============================================================================

class sl_tb_test_spec_key_move extends sl_tb_test_spec;
  localparam int Ingress = 0;
  localparam int Moves = 8;

  // A frame started this long before a key command was surely looked up
  // before it, and one started this long after its response after it
  localparam realtime LookupNs = 600.0;
  localparam realtime CommandNs = 200.0;

  function new(sl_tb_env env);
    super.new(env, "top_spec_key_move", 160);
  endfunction

  virtual task body();
    bit [47:0] da = multicast_da();
    int streams[2];
    bit [NumPorts-1:0] masks[2] = '{NumPorts'(1) << 1, NumPorts'(1) << 2};
    bit [NumPorts-1:0] default_mask = NumPorts'(1) << 3;
    bit [31:0] status;
    sl_tb_frame sent[$];
    sl_tb_frame unsure[$];
    int owner = 0;
    int whole = 0;

    streams[0] = $urandom_range(NumStreams / 2 - 1, 0);
    streams[1] = streams[0] + NumStreams / 2;
    env.set_default_mask(Ingress, default_mask);
    foreach (streams[i]) tag_stream(streams[i], masks[i], i, '0, 3'b000);
    env.install_key(streams[0], da, 12'h0, status);
    if (status[1:0] != 2'b01)
      sl_tb_log::error($sformatf("KEY_STATUS reads %08h after the first install", status));
    for (int i = 0; i < frames_per_port; i++) begin
      sl_tb_frame frame = make($urandom_range(200, MinFrameBytes), da);
      frame.gap = $urandom_range(200, 100);
      send(Ingress, frame);
      sent.push_back(frame);
    end

    // Each move removes the key from its stream and installs it on the
    // other. Frames around it may find either stream or no key at all.
    for (int m = 0; m < Moves; m++) begin
      realtime issued;
      realtime answered;
      wait_ns($urandom_range(4000, 1500));
      issued = $realtime;
      env.remove_key(streams[owner]);
      owner = 1 - owner;
      env.install_key(streams[owner], da, 12'h0, status);
      answered = $realtime;
      if (status[1:0] != 2'b01)
        sl_tb_log::error(
            $sformatf(
            "KEY_STATUS of stream %0d reads %08h after the key moved to it", streams[owner], status
            ));
      foreach (sent[i])
      if (sent[i].started && sent[i].t_start > issued - LookupNs &&
            sent[i].t_start <= answered + CommandNs) begin
        env.sb.relax(sent[i]);
        unsure.push_back(sent[i]);
      end
    end
    env.drain();

    // Each frame around a move left on the ports of one lookup result
    foreach (unsure[i]) begin
      bit [NumPorts-1:0] seen = '0;
      for (int p = 0; p < NumPorts; p++) seen[p] = unsure[i].seen[p];
      if (seen == masks[0] || seen == masks[1] || seen == default_mask) whole++;
      else
        sl_tb_log::error($sformatf(
                         "%s left on ports %b, expected %b, %b or %b alone",
                         unsure[i].describe(),
                         seen,
                         masks[0],
                         masks[1],
                         default_mask
                         ));
    end
    measured($sformatf(
             "%0d moves of a key between streams %0d and %0d, %0d frames looked up around a move, %0d of them on the ports of one result",
             Moves,
             streams[0],
             streams[1],
             unsure.size(),
             whole
             ));
    if (unsure.size() == 0) sl_tb_log::error("no frame was looked up around a move");
  endtask
endclass

// =============================================================================
// Test by name
// =============================================================================

function automatic sl_tb_test sl_tb_make_spec_test(string name, sl_tb_env env);
  sl_tb_test_spec_queue_full queue_full;
  sl_tb_test_spec_same_cycle same_cycle;
  sl_tb_test_spec_seq_wrap   seq_wrap;
  sl_tb_test_spec_event_log  event_log;
  sl_tb_test_spec_underrun   underrun;
  sl_tb_test_spec_broadcast  broadcast;
  sl_tb_test_spec_fwd_change fwd_change;
  sl_tb_test_spec_key_move   key_move;
  case (name)
    "top_spec_queue_full": begin
      queue_full = new(env);
      return queue_full;
    end
    "top_spec_same_cycle": begin
      same_cycle = new(env);
      return same_cycle;
    end
    "top_spec_seq_wrap": begin
      seq_wrap = new(env);
      return seq_wrap;
    end
    "top_spec_event_log": begin
      event_log = new(env);
      return event_log;
    end
    "top_spec_underrun": begin
      underrun = new(env);
      return underrun;
    end
    "top_spec_broadcast": begin
      broadcast = new(env);
      return broadcast;
    end
    "top_spec_fwd_change": begin
      fwd_change = new(env);
      return fwd_change;
    end
    "top_spec_key_move": begin
      key_move = new(env);
      return key_move;
    end
    default: return null;
  endcase
endfunction
