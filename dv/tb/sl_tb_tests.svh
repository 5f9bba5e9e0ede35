// =============================================================================
// sl_tb_tests.svh: test base class and top-level tests
// =============================================================================

virtual class sl_tb_test;
  sl_tb_env env;
  string    name;
  int       frames_per_port;

  function new(sl_tb_env env, string name, int default_frames);
    this.env  = env;
    this.name = name;
    if (!$value$plusargs("FRAMES=%d", frames_per_port)) frames_per_port = default_frames;
  endfunction

  pure virtual task body();

  // Parts of a test named by +KEY=LIST, numbers from 0 separated by commas.
  // Without the plusarg every part is chosen, and a list that does not parse
  // fails the test.
  function bit pick_parts(string key, int count, output bit chosen[]);
    string list;
    int    number = -1;
    chosen = new[count];
    if (!$value$plusargs({key, "=%s"}, list)) begin
      foreach (chosen[i]) chosen[i] = 1'b1;
      return 1'b1;
    end
    for (int i = 0; i <= list.len(); i++) begin
      byte character = i < list.len() ? list[i] : ",";
      if (character >= "0" && character <= "9" && number < count)
        number = (number < 0 ? 0 : number * 10) + (character - "0");
      else if (character == "," && number >= 0 && number < count) begin
        chosen[number] = 1'b1;
        number = -1;
      end
      else begin
        sl_tb_log::error($sformatf("+%s=%s is not a list of parts 0 to %0d separated by commas",
                                   key, list, count - 1));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  virtual function void clocks();
    env.random_clocks();
  endfunction

  task run();
    clocks();
    env.start();
    body();
    env.finish(name);
  endtask

  // ===========================================================================
  // Frame helpers
  // ===========================================================================

  function bit [47:0] unicast_da();
    return {8'h02, 8'h5C, 32'($urandom())};
  endfunction

  function bit [47:0] multicast_da();
    return {8'h01, 8'h1B, 8'h19, 24'($urandom())};
  endfunction

  function sl_tb_frame make(int len, bit [47:0] da);
    sl_tb_frame frame = new();
    frame.len = len;
    frame.da  = da;
    return frame;
  endfunction

  function void vlan(sl_tb_frame frame, int pcp, int vid);
    frame.has_vlan = 1'b1;
    frame.tci      = {3'(pcp), 1'b0, 12'(vid)};
  endfunction

  function void rtag(sl_tb_frame frame, int handle, int seq);
    frame.has_rtag = 1'b1;
    frame.handle   = 16'(handle);
    frame.seq      = 16'(seq);
  endfunction

  // Source address names the ingress port
  function void send(int port, sl_tb_frame frame);
    frame.sa = {8'h02, 8'h00, 8'h5E, 8'h10, 8'h00, 8'(port)};
    frame.build();
    env.send(port, frame);
  endfunction

  // A quarter minimum, a quarter maximum, the rest uniform
  function int mixed_len();
    case ($urandom_range(3, 0))
      0:       return MinFrameBytes;
      1:       return 1518;
      default: return $urandom_range(1518, MinFrameBytes);
    endcase
  endfunction

  // Idle bytes that bring a port to the given share of line rate
  function int gap_for_load(int len, real load);
    int gap = int'((len + 20) / load) - len - 8;
    gap = $urandom_range(gap + gap / 2, gap / 2);
    return gap < 12 ? 12 : gap;
  endfunction

  // Permutation of the ports without a fixed point
  function void derangement(output int map[NumPorts]);
    bit fixed;
    do begin
      for (int p = 0; p < NumPorts; p++) map[p] = p;
      map.shuffle();
      fixed = 1'b0;
      for (int p = 0; p < NumPorts; p++) if (map[p] == p) fixed = 1'b1;
    end while (fixed);
  endfunction

  task unicast_masks(int map[NumPorts]);
    for (int p = 0; p < NumPorts; p++) env.set_default_mask(p, NumPorts'(1) << map[p]);
  endtask

  // Settings copied into the port domains are given this long to arrive
  realtime port_setting_ns = 1000.0;

  task wait_ns(realtime span);
    realtime start = $realtime;
    while ($realtime - start < span) env.axi.cycles(40);
  endtask

  // Port reset with the first frame started right after the release
  task reset_port(int port, int cycles, bit cut, sl_tb_frame first);
    if (first != null) begin
      first.sa = {8'h02, 8'h00, 8'h5E, 8'h10, 8'h00, 8'(port)};
      first.build();
    end
    env.drivers[port].request_reset(cycles, cut, first);
    @(env.drivers[port].reset_released);
  endtask

  // Until the port reads up and a margin for frames enqueued while it was down
  task settle_port(int port);
    bit [31:0] status;
    int        polls = 0;
    do begin
      env.read_into(RegPortStatus, status);
      if (polls++ > 200) begin
        sl_tb_log::error($sformatf("port %0d not up again after its reset", port));
        break;
      end
    end while (!status[port]);
    wait_ns(2000.0);
    env.model.egress_unsure[port]  = 1'b0;
    env.model.ingress_unsure[port] = 1'b0;
  endtask

  // Interrupt status bit set, irq_o follows the enable, write one clears
  task check_irq(int source, string what);
    bit [31:0] status;
    env.read_into(RegIrqStatus, status);
    if (!status[source])
      sl_tb_log::error($sformatf("IRQ_STATUS bit %0d not set after %s", source, what));
    env.write(RegIrqEnable, 32'h1 << source);
    env.axi.cycles(4);
    if (env.core_vif.irq !== 1'b1)
      sl_tb_log::error($sformatf("irq_o low with IRQ_STATUS bit %0d set and enabled", source));
    env.write(RegIrqStatus, 32'h1 << source);
    env.read_into(RegIrqStatus, status);
    if (status[source])
      sl_tb_log::error($sformatf("IRQ_STATUS bit %0d still set after a write of one", source));
    env.axi.cycles(4);
    if (env.core_vif.irq !== 1'b0)
      sl_tb_log::error($sformatf("irq_o high after IRQ_STATUS bit %0d was cleared", source));
    env.write(RegIrqEnable, 32'h0);
  endtask
endclass

// =============================================================================
// smoke: registers and a few unicast frames
// =============================================================================

class sl_tb_test_smoke extends sl_tb_test;
  bit [19:0] unmapped[] = '{20'h0_0014, 20'h0_005C, 20'h0_0FFC, 20'h4_0200, 20'h7_2000,
                            20'h6_0018, 20'h0_01FC, reg_port(0, 'h0A0),
                            reg_port(NumPorts - 1, 'h1FC), reg_port(0, 'h3FC)};

  function new(sl_tb_env env, string name = "smoke", int default_frames = 4);
    super.new(env, name, default_frames);
  endfunction

  task check_registers();
    bit [31:0] data;
    bit [1:0]  resp;
    bit [1:0]  read_resp;

    env.read_check(RegId, IdValue, '1, "ID");
    env.read_check(RegVersion, VersionValue, '1, "VERSION");
    env.read_check(RegBuild0, {8'h0, 16'(NumStreams), 8'(NumPorts)}, '1, "BUILD0");
    env.read_check(RegBuild1, {8'h0, 8'(DescPerQueue), 16'(NumCells)}, '1, "BUILD1");
    env.read_check(RegMaxFrameLen, MaxFrameDefault, '1, "MAX_FRAME_LEN");
    env.read_check(RegFreeCells, NumCells, '1, "FREE_CELLS");
    env.read_check(RegPortStatus, (1 << NumPorts) - 1, '1, "PORT_STATUS");
    env.read_check(RegScratch, 0, '1, "SCRATCH");
    for (int p = 0; p < NumPorts; p++) begin
      env.read_check(reg_default_mask(p), (1 << NumPorts) - 1, '1, "DEFAULT_MASK");
      env.read_check(reg_pcp_map(p), PcpMapIdentity, '1, "PCP_MAP");
      env.read_check(reg_queue_limit(p, $urandom_range(NumQueues - 1, 0)), NumCells, '1,
                     "QUEUE_LIMIT");
    end

    // Read and write, reserved bits, refused accesses
    env.write(RegScratch, 32'hC0DE_5A17);
    env.read_check(RegScratch, 32'hC0DE_5A17, '1, "SCRATCH");
    env.write_expect(RegScratch, 32'h1234_5678, 4'b0011, RespSlvErr);
    env.read_check(RegScratch, 32'hC0DE_5A17, '1, "SCRATCH after a partial write");
    env.write(reg_default_mask(0), 32'hFFFF_FFFF);
    env.read_check(reg_default_mask(0), (1 << NumPorts) - 1, '1, "DEFAULT_MASK reserved bits");
    env.write(reg_pcp_map(0), 32'hFFFF_FFFF);
    env.read_check(reg_pcp_map(0), 32'h00FF_FFFF, '1, "PCP_MAP reserved bits");
    env.write(reg_pcp_map(0), PcpMapIdentity);
    env.axi.write_read(RegScratch, 32'h600D_F00D, RegScratch, resp, data, read_resp);
    if (resp != RespOkay || read_resp != RespOkay || data != 32'h600D_F00D)
      sl_tb_log::error($sformatf("write and read of SCRATCH in one cycle gave %08h (%0d, %0d)",
                                 data, resp, read_resp));
    foreach (unmapped[i]) begin
      env.read_resp(unmapped[i], data, resp);
      if (resp != RespSlvErr)
        sl_tb_log::error($sformatf("read of unmapped %05h answered %0d", unmapped[i], resp));
      env.write_expect(unmapped[i], 32'hFFFF_FFFF, 4'hF, RespSlvErr);
    end
  endtask

  // Emergency stops with an empty ESTOP_MASK go nowhere and are counted
  task estop_frames();
    bit [47:0] da = {8'h01, 8'h80, 8'hC2, 24'($urandom())};
    env.write(RegEstopDaLo, da[31:0]);
    env.write(RegEstopDaHi, 32'(da[47:32]));
    env.write(RegEstopCtrl, 32'h1);
    env.write(RegEstopMask, '0);
    wait_ns(port_setting_ns);
    for (int i = 0; i < 2; i++) begin
      sl_tb_frame frame = make(MinFrameBytes, da);
      frame.gap = 200;
      send(0, frame);
    end
    env.drain();
    check_irq(IrqEstop, "an emergency-stop frame");
    env.write(RegEstopCtrl, 32'h0);
  endtask

  task unicast_traffic(int count);
    int map[NumPorts];
    derangement(map);
    unicast_masks(map);
    for (int p = 0; p < NumPorts; p++) begin
      int sizes[] = '{64, 65, 127, 1518};
      for (int i = 0; i < count; i++) begin
        sl_tb_frame frame = make(i < sizes.size() ? sizes[i] : mixed_len(), unicast_da());
        if (i % 3 == 2) vlan(frame, $urandom_range(7, 0), $urandom_range(4094, 1));
        frame.gap = gap_for_load(frame.len, 0.5);
        send(p, frame);
      end
    end
  endtask

  // Core reset with a write and a read of SCRATCH in the first cycle after it
  task access_after_core_reset();
    bit [1:0]  wresp;
    bit [1:0]  rresp;
    bit [31:0] rdata;
    realtime   released;
    env.sb.core_reset();
    env.axi.core_reset(16, RegScratch, 32'h0BAD_CAFE, RegScratch, wresp, rdata, rresp, released);
    if (wresp != RespOkay || rresp != RespOkay || rdata != 32'h0BAD_CAFE)
      sl_tb_log::error($sformatf("write and read of SCRATCH in the first cycle after the core reset gave %08h (%0d, %0d)",
                                 rdata, wresp, rresp));
    env.write(RegScratch, 32'h0);
    env.wait_ports_up();
  endtask

  virtual task body();
    access_after_core_reset();
    check_registers();
    unicast_traffic(frames_per_port);
    env.drain();
    estop_frames();
  endtask
endclass

// =============================================================================
// random_init: the smoke test from a random register state
// =============================================================================

class sl_tb_test_random_init extends sl_tb_test_smoke;
  function new(sl_tb_env env);
    super.new(env, "random_init", 24);
  endfunction
endclass

// =============================================================================
// idle: reset, then no traffic for IDLE_CYCLES core cycles
// =============================================================================

class sl_tb_test_idle extends sl_tb_test;
  int idle_cycles;

  function new(sl_tb_env env);
    super.new(env, "idle", 0);
    if (!$value$plusargs("IDLE_CYCLES=%d", idle_cycles)) idle_cycles = 10000;
  endfunction

  virtual task body();
    env.axi.cycles(idle_cycles);
    env.read_check(RegPortStatus, (1 << NumPorts) - 1, '1, "PORT_STATUS");
    env.read_check(RegFreeCells, NumCells, '1, "FREE_CELLS");
  endtask
endclass

// =============================================================================
// line_rate: every port at line rate into a permutation of the ports
// =============================================================================

class sl_tb_test_line_rate extends sl_tb_test;
  function new(sl_tb_env env);
    super.new(env, "line_rate", 120);
  endfunction

  virtual task body();
    int      map[NumPorts];
    real     total = 0.0;
    string   line = "MEASURED line_rate:";

    derangement(map);
    unicast_masks(map);
    env.sb.line_rate_check = 1'b1;
    for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < frames_per_port; i++) send(p, make(mixed_len(), unicast_da()));
    env.drain();

    // Throughput counts preamble and a 12-byte gap with every frame
    for (int p = 0; p < NumPorts; p++) begin
      sl_tb_xgmii_monitor monitor = env.monitors[p];
      sl_tb_xgmii_driver  driver = env.drivers[map.find_first_index(x) with (x == p)[0]];
      real                span = monitor.last_end - monitor.first_start;
      real                offered = driver.last_end - driver.first_start;
      real                bits = 8.0 * (monitor.frame_bytes + 20.0 * monitor.frames - 12.0);
      real                offered_bits = 8.0 * (driver.wire_bytes + 12.0 * driver.frames_sent - 12.0);
      real                rate = span > 0.0 ? bits / span : 0.0;
      total += rate;
      line = {line, $sformatf(" port%0d %0.3f Gb/s (%0.4f, offered %0.3f)", p, rate, rate / 10.0,
                              offered > 0.0 ? offered_bits / offered : 0.0)};
    end
    line = {line, $sformatf(" total %0.2f Gb/s (%0.4f of %0d x 10 Gb/s)", total,
                            total / (10.0 * NumPorts), NumPorts)};
    $display("%s", line);
    for (int p = 0; p < NumPorts; p++)
      $display("egress port %0d: %0d frames, gaps mean %0.2f min %0d, %0d starts in lane 4", p,
               env.monitors[p].frames,
               env.monitors[p].gap_count ? real'(env.monitors[p].gap_sum) / env.monitors[p].gap_count : 0.0,
               env.monitors[p].min_gap, env.monitors[p].lane4_starts);
  endtask
endclass

// =============================================================================
// multicast: default masks, PCP maps, streams, R-tags and tag insertion
// =============================================================================

class sl_tb_test_multicast extends sl_tb_test;
  localparam int KeyedStreams = 16;
  localparam int TagStreams = 8;

  int        keyed[$];
  int        tag_streams[$];
  int        idle_streams[$];
  bit [47:0] key_da[int];
  bit [11:0] key_vid[int];

  function new(sl_tb_env env);
    super.new(env, "multicast", 40);
  endfunction

  function bit [NumPorts-1:0] random_mask(int min_bits);
    bit [NumPorts-1:0] mask;
    do mask = NumPorts'($urandom()); while ($countones(mask) < min_bits);
    return mask;
  endfunction

  task configure();
    int        streams[$];
    bit [31:0] status;

    for (int p = 0; p < NumPorts; p++) begin
      int queues[NumQueues];
      bit [23:0] map;
      foreach (queues[q]) queues[q] = q;
      queues.shuffle();
      foreach (queues[q]) map[3*q+:3] = 3'(queues[q]);
      env.set_pcp_map(p, map);
      env.set_default_mask(p, p == 1 ? NumPorts'(1 << 1) : random_mask(2));
    end

    for (int s = 0; s < NumStreams; s++) streams.push_back(s);
    streams.shuffle();
    for (int i = 0; i < KeyedStreams + TagStreams + 2; i++) begin
      int s = streams[i];
      if (i < KeyedStreams) begin
        keyed.push_back(s);
        key_da[s]  = multicast_da();
        key_vid[s] = (i % 4 == 0) ? 12'h0 : 12'($urandom_range(4094, 1));
        env.install_key(s, key_da[s], key_vid[s], status);
        if (!status[0] || status[1])
          sl_tb_log::error($sformatf("stream %0d: KEY_STATUS %h after install", s, status));
      end else if (i < KeyedStreams + TagStreams) begin
        tag_streams.push_back(s);
      end else begin
        idle_streams.push_back(s);
      end
      env.set_stream(s, random_mask(1), $urandom_range(NumQueues - 1, 0),
                     NumPorts'($urandom()), i < KeyedStreams + TagStreams);
    end
  endtask

  function sl_tb_frame random_frame();
    sl_tb_frame frame;
    int         len = $urandom_range(400, MinFrameBytes);
    int         s;
    case ($urandom_range(6, 0))
      0: frame = make(len, unicast_da());
      1: begin
        frame = make(len, unicast_da());
        vlan(frame, $urandom_range(7, 0), $urandom_range(4094, 1));
      end
      2: begin
        frame = make(len, 48'hFFFF_FFFF_FFFF);
        if ($urandom_range(1, 0)) vlan(frame, $urandom_range(7, 0), $urandom_range(4094, 1));
      end
      3: begin
        s     = keyed[$urandom_range(keyed.size() - 1, 0)];
        frame = make(len, key_da[s]);
        if (key_vid[s] != 0 || $urandom_range(1, 0)) vlan(frame, $urandom_range(7, 0), key_vid[s]);
      end
      4: begin
        s     = tag_streams[$urandom_range(tag_streams.size() - 1, 0)];
        frame = make(len, unicast_da());
        if ($urandom_range(1, 0)) vlan(frame, $urandom_range(7, 0), $urandom_range(4094, 1));
        rtag(frame, s, $urandom_range(65535, 0));
      end
      5: begin
        frame = make(len, multicast_da());
        rtag(frame, $urandom_range(1, 0) ? idle_streams[0] : NumStreams + $urandom_range(1000, 0),
             $urandom_range(65535, 0));
      end
      default: begin
        s     = keyed[$urandom_range(keyed.size() - 1, 0)];
        frame = make(len, key_da[s]);
        if (key_vid[s] != 0) vlan(frame, $urandom_range(7, 0), key_vid[s]);
        rtag(frame, keyed[0] == s ? tag_streams[0] : s, $urandom_range(65535, 0));
      end
    endcase
    return frame;
  endfunction

  virtual task body();
    configure();
    for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < frames_per_port; i++) begin
        sl_tb_frame frame = random_frame();
        frame.gap = gap_for_load(frame.len, 0.6 / NumPorts);
        send(p, frame);
      end
  endtask
endclass

// =============================================================================
// oversubscribe: queue limits, full rings, buffer exhaustion and recovery
// =============================================================================

class sl_tb_test_oversubscribe extends sl_tb_test;
  function new(sl_tb_env env);
    super.new(env, "oversubscribe", 60);
  endfunction

  virtual task body();
    int map[NumPorts];
    int target;

    // Limits that refuse every frame of a queue
    derangement(map);
    unicast_masks(map);
    target = map[0];
    env.set_queue_limit(target, 3, 0);
    env.set_queue_limit(target, 5, 4);
    for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < 16; i++) begin
        int         pcp = (p == 0 && i % 2 == 0) ? 3 + 2 * (i % 4 / 2) : $urandom_range(7, 0);
        sl_tb_frame frame = make(pcp == 5 ? 1518 : mixed_len(), unicast_da());
        vlan(frame, pcp, 100);
        frame.gap = gap_for_load(frame.len, 0.3);
        send(p, frame);
      end
    env.drain();
    env.set_queue_limit(target, 3, NumCells);
    env.set_queue_limit(target, 5, NumCells);

    // Every port into port 0 at line rate: rings fill, then the buffer
    for (int p = 0; p < NumPorts; p++) env.set_default_mask(p, NumPorts'(1));
    env.model.congested[0] = 1'b1;
    env.model.exhausted    = 1'b1;
    for (int p = 1; p < NumPorts; p++) begin
      for (int i = 0; i < frames_per_port; i++) begin
        sl_tb_frame frame = make(i < 8 ? MinFrameBytes : 1518, unicast_da());
        vlan(frame, i < 8 ? 7 : $urandom_range(7, 0), 200);
        send(p, frame);
      end
    end
    env.drain();
    env.model.congested[0] = 1'b0;
    env.model.exhausted    = 1'b0;
    env.check_idle_levels();

    // Recovery at line rate
    derangement(map);
    unicast_masks(map);
    for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < frames_per_port / 2; i++) send(p, make(mixed_len(), unicast_da()));
  endtask
endclass

// =============================================================================
// errors: CRC, runt, oversize and XGMII error frames
// =============================================================================

class sl_tb_test_errors extends sl_tb_test;
  // Frame count each receiver discards, or -1 while it resynchronizes. Only
  // fragments that are counted under reason 1 in every receiver state are
  // sent: start fragments with a bad trailer, and continuations of another
  // frame count than the one discarded.
  int discarding[NumPorts];

  function new(sl_tb_env env);
    super.new(env, "errors", 40);
    foreach (discarding[p]) discarding[p] = -1;
  endfunction

  function sl_tb_frame faulty(int kind, int max_len, int port);
    sl_tb_frame frame;
    int         count;
    if (kind == 9 && discarding[port] < 0) kind = 8;
    case (kind)
      0: frame = make(mixed_len(), unicast_da());
      1: begin
        frame = make(mixed_len(), unicast_da());
        frame.bad_fcs = 1'b1;
      end
      2: frame = make($urandom_range(MinFrameBytes - 1, 32), unicast_da());
      3: frame = make(MinFrameBytes - 1, unicast_da());
      4: frame = make($urandom_range(MaxFrameLimit, max_len + 1), unicast_da());
      5: frame = make(max_len + 1, unicast_da());
      6: frame = make(max_len, unicast_da());
      7: frame = make(MinFrameBytes, unicast_da());
      8: begin
        count = $urandom_range(3, 0);
        frame = make(mixed_len(), unicast_da());
        frame.delimiter = SmdStart[count];
        frame.bad_fcs   = 1'b1;
        discarding[port] = count;
      end
      9: begin
        count = (discarding[port] + $urandom_range(3, 1)) % 4;
        frame = make(mixed_len(), unicast_da());
        frame.delimiter = SmdCont[count];
        frame.preamble6 = FragCount[$urandom_range(3, 0)];
        discarding[port] = count;
      end
      default: begin
        frame = make(mixed_len(), unicast_da());
        frame.xgmii_error_at = $urandom_range(frame.len - 1, 0);
      end
    endcase
    if ($urandom_range(3, 0) == 0) vlan(frame, $urandom_range(7, 0), $urandom_range(4094, 1));
    return frame;
  endfunction

  virtual task body();
    int map[NumPorts];
    derangement(map);
    unicast_masks(map);

    for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < frames_per_port; i++) begin
        sl_tb_frame frame = faulty($urandom_range(10, 0), MaxFrameDefault, p);
        frame.gap = gap_for_load(frame.len, 0.5);
        send(p, frame);
      end
    env.drain();

    // Clamping and a shorter limit
    env.write(RegMaxFrameLen, 10);
    env.read_check(RegMaxFrameLen, MinFrameBytes, '1, "MAX_FRAME_LEN clamped low");
    env.write(RegMaxFrameLen, 4000);
    env.read_check(RegMaxFrameLen, MaxFrameLimit, '1, "MAX_FRAME_LEN clamped high");
    env.write(RegMaxFrameLen, 1000);
    env.read_check(RegMaxFrameLen, 1000, '1, "MAX_FRAME_LEN");
    wait_ns(port_setting_ns);
    for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < 8; i++) begin
        sl_tb_frame frame = faulty(4 + i % 4, 1000, p);
        if (frame.len > MaxFrameLimit) frame.len = MaxFrameLimit;
        frame.gap = gap_for_load(frame.len, 0.5);
        send(p, frame);
      end
    env.drain();
    env.write(RegMaxFrameLen, MaxFrameDefault);
  endtask
endclass

// =============================================================================
// resets: core and every port in mid-traffic
// =============================================================================

class sl_tb_test_resets extends sl_tb_test;
  int map[NumPorts];

  function new(sl_tb_env env);
    super.new(env, "resets", 30);
  endfunction

  task traffic(int count);
    for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < count; i++) begin
        sl_tb_frame frame = make(mixed_len(), unicast_da());
        frame.gap = gap_for_load(frame.len, 0.5);
        send(p, frame);
      end
  endtask

  task core_reset();
    bit [1:0]  wresp;
    bit [1:0]  rresp;
    bit [31:0] rdata;
    realtime   released;

    foreach (env.drivers[p]) env.drivers[p].hold = 1'b1;
    foreach (env.monitors[p]) env.monitors[p].allow_abort = 1'b1;
    env.sb.core_reset();
    env.axi.core_reset(800, RegScratch, 32'h0BAD_CAFE, RegScratch, wresp, rdata, rresp, released);
    env.sb.core_release_time = released;
    if (wresp != RespOkay)
      sl_tb_log::error($sformatf("first write after core reset answered %0d", wresp));
    if (rresp != RespOkay || rdata != 32'h0BAD_CAFE)
      sl_tb_log::error($sformatf("first read after core reset gave %08h (%0d), expected the write's 0badcafe",
                                 rdata, rresp));
    env.read_check(RegId, IdValue, '1, "ID after core reset");
    env.read_check(RegMaxFrameLen, MaxFrameDefault, '1, "MAX_FRAME_LEN after core reset");
    env.read_check(reg_default_mask(0), (1 << NumPorts) - 1, '1, "DEFAULT_MASK after core reset");
    env.wait_ports_up();
    unicast_masks(map);
    wait_ns(3000.0);
    foreach (env.monitors[p]) env.monitors[p].allow_abort = 1'b0;
    foreach (env.drivers[p]) env.drivers[p].hold = 1'b0;
  endtask

  virtual task body();
    int order[NumPorts];

    derangement(map);
    unicast_masks(map);
    traffic(frames_per_port);
    wait_ns(5000.0);
    core_reset();
    traffic(frames_per_port / 2);

    foreach (order[p]) order[p] = p;
    order.shuffle();
    foreach (order[i]) begin
      int         port = order[i];
      sl_tb_frame first = make(mixed_len(), unicast_da());
      traffic(4);
      wait (env.drivers[port].current != null);
      repeat ($urandom_range(40, 0)) @(posedge env.port_vif[port].clk);
      reset_port(port, $urandom_range(20, 2), $urandom_range(1, 0), first);
      settle_port(port);
      check_irq(IrqPortDown, $sformatf("a reset of port %0d", port));
    end
  endtask
endclass

// =============================================================================
// mcast_two_readers: copies of one frame finished in adjacent cycles
// =============================================================================

class sl_tb_test_mcast_two_readers extends sl_tb_test;
  function new(sl_tb_env env);
    super.new(env, "top_r1_mcast", 160);
  endfunction

  // Ports 1 and 2 drift through a whole clock period against each other
  virtual function void clocks();
    int ppm = $urandom_range(60, 0) - 80;
    env.random_clocks();
    env.set_port_clock(1, ppm, 0.0);
    env.set_port_clock(2, ppm + 40, $urandom_range(100, 0) / 1000.0);
  endfunction

  virtual task body();
    env.set_default_mask(0, NumPorts'('b110));
    env.set_default_mask(3 % NumPorts, '1);
    for (int i = 0; i < frames_per_port; i++) begin
      int         port = (i % 8 == 7) ? 3 % NumPorts : 0;
      sl_tb_frame frame = make(MinFrameBytes + (i * 7) % 400, unicast_da());
      frame.gap = $urandom_range(64, 12);
      send(port, frame);
      if (i % 4 == 3) env.wait_delivered(frame);
    end
  endtask
endclass

// =============================================================================
// port_reset_offsets: ingress reset at offsets around the header
// =============================================================================

class sl_tb_test_port_reset_offsets extends sl_tb_test;
  bit [47:0] keys[$];

  function new(sl_tb_env env);
    super.new(env, "top_l4_port_reset", 0);
  endfunction

  // Each key sends to its own port and queue, so a result given to the wrong
  // frame shows as a misrouted frame
  task configure();
    bit [31:0] status;
    for (int s = 0; s < NumPorts - 1; s++) begin
      keys.push_back({8'h01, 8'h1B, 8'h19, 8'hA0, 16'(s)});
      env.install_key(s, keys[s], 12'h0, status);
      if (!status[0]) sl_tb_log::error($sformatf("stream %0d: KEY_STATUS %h after install", s, status));
      env.set_stream(s, NumPorts'(1) << (s + 1), s % NumQueues, '0, 1'b1);
    end
  endtask

  function sl_tb_frame keyed(int min_len, int max_len);
    return make($urandom_range(max_len, min_len), keys[$urandom_range(keys.size() - 1, 0)]);
  endfunction

  virtual task body();
    configure();
    for (int cut = 0; cut < 2; cut++)
      for (int offset = 0; offset < 14; offset++) begin
        sl_tb_frame victim = keyed(MinFrameBytes, 160);
        sl_tb_frame first = keyed(MinFrameBytes, 300);
        send(0, victim);
        @(env.drivers[0].frame_started);
        repeat (offset) @(posedge env.port_vif[0].clk);
        reset_port(0, $urandom_range(6, 1), cut[0], first);
        settle_port(0);

        // Frame by frame afterwards
        for (int i = 0; i < 3; i++) begin
          sl_tb_frame check = keyed(MinFrameBytes, 600);
          send(0, check);
          env.wait_delivered(check);
        end
        if ($test$plusargs("VERBOSE"))
          sl_tb_log::info($sformatf("offset %0d cut %0d: victim %0d, first %0d", offset, cut,
                                    victim.id, first.id));
      end
  endtask
endclass

// =============================================================================
// egress_reset: transmit port reset in mid-frame, unicast and multicast
// =============================================================================

class sl_tb_test_egress_reset extends sl_tb_test;
  function new(sl_tb_env env);
    super.new(env, "top_l5_egress_reset", 12);
  endfunction

  virtual task body();
    int victim_port = 1;
    int other_port = 3 % NumPorts;
    env.set_default_mask(0, NumPorts'(1) << victim_port);
    env.set_default_mask(2, (NumPorts'(1) << victim_port) | (NumPorts'(1) << other_port));

    for (int i = 0; i < frames_per_port; i++) begin
      int source = (i % 2 == 0) ? 0 : 2;
      int depth = $urandom_range(1400, 0);
      for (int n = 0; n < 3; n++) begin
        sl_tb_frame frame = make(1518 - 200 * n, unicast_da());
        send(source, frame);
      end
      // Polled, because one simulator does not wake a wait on method calls
      while (!env.monitors[victim_port].in_frame() ||
             env.monitors[victim_port].bytes_in_frame() < depth)
        @(posedge env.port_vif[victim_port].clk);
      reset_port(victim_port, $urandom_range(30, 2), 1'b1, null);
      settle_port(victim_port);
      env.drain();
    end

    // Normal traffic through the port afterwards
    for (int i = 0; i < 8; i++) send(i % 2 == 0 ? 0 : 2, make(mixed_len(), unicast_da()));
  endtask
endclass

// =============================================================================
// stream_table: every stream installed with a random key
// =============================================================================

class sl_tb_test_stream_table extends sl_tb_test;
  function new(sl_tb_env env);
    super.new(env, "top_b3_install", 0);
  endfunction

  virtual task body();
    bit [47:0] das[NumStreams];
    bit [11:0] vids[NumStreams];
    bit [31:0] ctrl[NumStreams];
    bit [31:0] status;
    bit [31:0] ctrl_fields;
    int        removed[$];
    int        places[4];

    ctrl_fields = 32'h8000_0707 | ((32'(1) << NumPorts) - 1) << 16;
    env.set_default_mask(0, NumPorts'('b10));
    for (int s = 0; s < NumStreams; s++) begin
      bit unique_key;
      bit [NumPorts-1:0] mask;
      do begin
        das[s]  = {8'h01, 8'h1B, 8'h19, 24'($urandom())} ^ (48'($urandom()) << 24);
        das[s][40] = 1'b1;
        vids[s] = 12'($urandom_range(4094, 0));
        unique_key = 1'b1;
        for (int t = 0; t < s; t++) if (das[t] == das[s] && vids[t] == vids[s]) unique_key = 1'b0;
      end while (!unique_key);
      do mask = NumPorts'($urandom()); while (mask == '0);
      env.install_key(s, das[s], vids[s], status);
      if (!status[0] || status[1] || status[3:2] == 2'd3)
        sl_tb_log::error($sformatf("stream %0d: KEY_STATUS %h after install", s, status));
      places[status[3:2]]++;
      env.set_stream(s, mask, $urandom_range(NumQueues - 1, 0), NumPorts'($urandom()), 1'b1);
      ctrl[s] = env.model.fwd_ctrl[s];
      env.read_check(reg_stream(s, StreamKeyDaLo), das[s][31:0], '1, "KEY_DA_LO");
      env.read_check(reg_stream(s, StreamKeyDaHi), {4'h0, vids[s], das[s][47:32]}, '1,
                     "KEY_DA_HI");
      env.read_check(reg_stream(s, StreamFwdMask), 32'(mask), '1, "FWD_MASK");
      env.read_check(reg_stream(s, StreamFwdCtrl), ctrl[s] & ctrl_fields, '1, "FWD_CTRL");
    end
    $display("top_b3_install: keys placed %0d in table A, %0d in table B, %0d in overflow",
             places[0], places[1], places[2]);

    // One frame per stream from a random port
    for (int s = 0; s < NumStreams; s++) begin
      sl_tb_frame frame = make($urandom_range(200, MinFrameBytes), das[s]);
      if (vids[s] != 0 || $urandom_range(1, 0)) vlan(frame, $urandom_range(7, 0), vids[s]);
      frame.gap = gap_for_load(frame.len, 0.1);
      send($urandom_range(NumPorts - 1, 0), frame);
    end
    env.drain();

    // Removed keys fall back to the default mask
    for (int i = 0; i < 8; i++) begin
      int s = $urandom_range(NumStreams - 1, 0);
      env.remove_key(s);
      env.read_check(reg_stream(s, StreamKeyStat), 0, 32'h1, "KEY_STATUS.installed after removal");
      removed.push_back(s);
    end
    foreach (removed[i]) begin
      sl_tb_frame frame = make(MinFrameBytes, das[removed[i]]);
      if (vids[removed[i]] != 0) vlan(frame, 0, vids[removed[i]]);
      send(0, frame);
    end
    env.drain();

    // A key held by another stream is refused
    begin
      sl_tb_frame frame;
      int         holder;
      do holder = $urandom_range(NumStreams - 1, 0);
      while (holder inside {removed});
      env.install_key(removed[0], das[holder], vids[holder], status);
      env.model.key_installed[removed[0]] = 1'b0;
      if (!status[1] || status[0])
        sl_tb_log::error($sformatf("stream %0d: KEY_STATUS %h after installing the key of stream %0d",
                                   removed[0], status, holder));
      check_irq(IrqInstallErr, "a refused key");
      frame = make(MinFrameBytes, das[holder]);
      if (vids[holder] != 0) vlan(frame, 0, vids[holder]);
      send(1, frame);
    end
  endtask
endclass

// =============================================================================
// priority: strict priority at one congested egress port
// =============================================================================

class sl_tb_test_priority extends sl_tb_test;
  int        target;
  int        streams[NumQueues];
  bit [47:0] stream_da[NumQueues];
  bit [11:0] stream_vid[NumQueues];
  int        queue_frames[NumQueues];

  function new(sl_tb_env env);
    super.new(env, "priority", 24);
  endfunction

  // Every other port sends to the target, each with its own PCP map, and one
  // stream per queue is reached by key and by redundancy tag
  task configure();
    int        ids[$];
    bit [31:0] status;

    target = $urandom_range(NumPorts - 1, 0);
    for (int p = 0; p < NumPorts; p++) begin
      int        queues[NumQueues];
      bit [23:0] map;
      if (p == target) continue;
      foreach (queues[q]) queues[q] = q;
      queues.shuffle();
      foreach (queues[q]) map[3*q+:3] = 3'(queues[q]);
      env.set_pcp_map(p, map);
      env.set_default_mask(p, NumPorts'(1) << target);
    end

    for (int s = 0; s < NumStreams; s++) ids.push_back(s);
    ids.shuffle();
    for (int q = 0; q < NumQueues; q++) begin
      streams[q]    = ids[q];
      stream_da[q]  = multicast_da();
      stream_vid[q] = (q % 2 == 0) ? 12'h0 : 12'($urandom_range(4094, 1));
      env.install_key(streams[q], stream_da[q], stream_vid[q], status);
      if (!status[0] || status[1])
        sl_tb_log::error($sformatf("stream %0d: KEY_STATUS %h after install", streams[q], status));
      env.set_stream(streams[q], NumPorts'(1) << target, q, NumPorts'($urandom()), 1'b1);
    end
  endtask

  // A frame for queue q by PCP, by key or by redundancy tag
  function sl_tb_frame frame_for(int port, int queue);
    sl_tb_frame frame;
    int         len;
    case ($urandom_range(7, 0))
      0:       len = MinFrameBytes;
      1:       len = 1518;
      default: len = $urandom_range(900, MinFrameBytes);
    endcase
    case ($urandom_range(3, 0))
      0: begin
        frame = make(len, stream_da[queue]);
        if (stream_vid[queue] != 0 || $urandom_range(1, 0))
          vlan(frame, $urandom_range(7, 0), stream_vid[queue]);
      end
      1: begin
        frame = make(len, unicast_da());
        if ($urandom_range(1, 0)) vlan(frame, $urandom_range(7, 0), $urandom_range(4094, 1));
        rtag(frame, streams[queue], $urandom_range(65535, 0));
      end
      default: begin
        int pcp = 0;
        for (int n = 0; n < 8; n++) if (env.model.pcp_map[port][3*n+:3] == queue) pcp = n;
        frame = make(len, unicast_da());
        if (pcp != 0 || $urandom_range(1, 0)) vlan(frame, pcp, $urandom_range(4094, 1));
      end
    endcase
    return frame;
  endfunction

  // Every other port at line rate into the target. The burst is kept inside
  // one ring per queue and inside the buffer, so nothing may be dropped.
  task burst(bit [NumQueues-1:0] preempt);
    int cells = 0;
    int ring_cap = DescPerQueue - 2;
    int cell_cap = NumCells * 3 / 4;

    env.write(reg_port(target, 'h040), 32'(preempt));
    foreach (queue_frames[q]) queue_frames[q] = 0;
    for (int i = 0; i < frames_per_port; i++)
      for (int p = 0; p < NumPorts; p++) begin
        sl_tb_frame frame;
        int         queue = $urandom_range(NumQueues - 1, 0);
        if (p == target) continue;
        for (int n = 0; n < NumQueues && queue_frames[queue] >= ring_cap; n++)
          queue = (queue + 1) % NumQueues;
        if (queue_frames[queue] >= ring_cap) continue;
        frame = frame_for(p, queue);
        if (cells + (frame.len + CellBytes - 1) / CellBytes > cell_cap) continue;
        cells += (frame.len + CellBytes - 1) / CellBytes;
        queue_frames[queue]++;
        frame.gap = 12;
        send(p, frame);
      end
    env.drain();
    $display("priority: QUEUE_PREEMPT %08b, frames per queue %p", preempt, queue_frames);
  endtask

  virtual task body();
    bit                 chosen[];
    bit [NumQueues-1:0] split;
    if (!pick_parts("BURSTS", 4, chosen)) return;

    configure();
    env.sb.priority_check[target] = 1'b1;
    do split = NumQueues'($urandom()); while (split == '0 || split == '1);
    if (chosen[0]) burst(split);
    if (chosen[1]) burst('0);
    if (chosen[2]) burst('1);
    if (chosen[3]) burst(NumQueues'($urandom()));
    $display("priority: egress port %0d, %0d starts checked, %0d with a lower queue waiting, %0d with a higher queue inside the margin, %0d preemptable selections bounded before an express wait",
             target, env.sb.priority_starts, env.sb.priority_contested, env.sb.priority_close,
             env.sb.priority_early);
    if (env.sb.priority_contested == 0)
      sl_tb_log::error("priority: no start had a competing queue, so nothing was checked");
  endtask
endclass

// =============================================================================
// Test by name
// =============================================================================

function automatic sl_tb_test sl_tb_make_base_test(string name, sl_tb_env env);
  sl_tb_test_smoke              smoke;
  sl_tb_test_random_init        random_init;
  sl_tb_test_idle               idle;
  sl_tb_test_line_rate          line_rate;
  sl_tb_test_multicast          multicast;
  sl_tb_test_oversubscribe      oversubscribe;
  sl_tb_test_errors             errors;
  sl_tb_test_resets             resets;
  sl_tb_test_mcast_two_readers  two_readers;
  sl_tb_test_port_reset_offsets reset_offsets;
  sl_tb_test_egress_reset       egress_reset;
  sl_tb_test_stream_table       stream_table;
  sl_tb_test_priority           priority_test;
  case (name)
    "smoke": begin
      smoke = new(env);
      return smoke;
    end
    "random_init": begin
      random_init = new(env);
      return random_init;
    end
    "idle": begin
      idle = new(env);
      return idle;
    end
    "line_rate": begin
      line_rate = new(env);
      return line_rate;
    end
    "multicast": begin
      multicast = new(env);
      return multicast;
    end
    "oversubscribe": begin
      oversubscribe = new(env);
      return oversubscribe;
    end
    "errors": begin
      errors = new(env);
      return errors;
    end
    "resets": begin
      resets = new(env);
      return resets;
    end
    "top_r1_mcast": begin
      two_readers = new(env);
      return two_readers;
    end
    "top_l4_port_reset": begin
      reset_offsets = new(env);
      return reset_offsets;
    end
    "top_l5_egress_reset": begin
      egress_reset = new(env);
      return egress_reset;
    end
    "top_b3_install": begin
      stream_table = new(env);
      return stream_table;
    end
    "priority": begin
      priority_test = new(env);
      return priority_test;
    end
    default: return null;
  endcase
endfunction
