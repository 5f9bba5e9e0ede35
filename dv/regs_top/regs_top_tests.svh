// =============================================================================
// regs_top_tests.svh: test phases of tb_regs_top
// =============================================================================

// ===========================================================================
// Resets
// ===========================================================================

realtime time_valid_since;
realtime port_release[NumPorts];

task automatic start_clocks();
  for (int p = 0; p < NumPorts; p++) begin
    int ppm = $urandom_range(200, 0) - 100;
    port_vif[p].period_ns = 6.4 / (1.0 + ppm * 1.0e-6);
    port_vif[p].phase_ns  = $urandom_range(6399, 0) / 1000.0;
  end

  // Each reset gets a falling edge before the first clock edge, so a design
  // that starts from a random state is reset as the hardware would be
  core_if.rst_n = 1'b1;
  for (int p = 0; p < NumPorts; p++) port_vif[p].rst_n = 1'b1;
  #0.1;
  core_if.rst_n = 1'b0;
  for (int p = 0; p < NumPorts; p++) port_vif[p].rst_n = 1'b0;
  axi.idle();
  core_if.running = 1'b1;
  for (int p = 0; p < NumPorts; p++) port_vif[p].running = 1'b1;
  for (int p = 0; p < NumPorts; p++) begin
    automatic int port = p;
    fork
      ports[port].run();
    join_none
  end

  axi.cycles(16);
  for (int p = 0; p < NumPorts; p++) set_port_reset(p, 1'b0);
  axi.cycles(8);
endtask

// The reset changes at an edge of the port clock. The task returns at the
// next falling core edge, where the AXI master drives its signals. The wait
// for the port clock is made by the port's agent, because Verilator cannot
// wait on an edge through an indexed array of virtual interfaces.
task automatic set_port_reset(int port, bit held);
  ports[port].set_reset(held);
  if (!held) port_release[port] = $realtime;
  @(negedge core_if.clk);
endtask

// The core reset is held for count cycles. A write and a read of SCRATCH are
// presented in the first cycle after its release, and the write goes first.
task automatic core_reset(int count, string when);
  bit [31:0] value = $urandom();
  bit [ 1:0] wresp;
  bit [ 1:0] rresp;
  bit [31:0] rdata;
  int        activity;

  if (core_if.rst_n === 1'b1) begin
    @(negedge core_if.clk);
    core_if.rst_n = 1'b0;
    axi.idle();
  end
  activity = reset_activity;
  axi.cycles(count);
  check(reset_activity == activity, "regs", $sformatf(
        "%s: ready or response raised while the core reset was held", when));

  @(negedge core_if.clk);
  core_if.rst_n = 1'b1;
  map.reset();
  void'(map.write(Scratch, value));
  axi.together(Scratch, value, Scratch, 0, wresp, rdata, rresp);
  check(wresp == Okay && rresp == Okay, "regs", $sformatf(
        "%s: first access after the core reset answered %s and %s", when, resp_name(wresp),
        resp_name(rresp)));
  check(rdata == value, "regs", $sformatf(
        "%s: read beside the first write returned %08h, the write %08h is served first", when,
        rdata, value));
  for (int p = 0; p < NumPorts; p++) port_release[p] = $realtime;
endtask

// No bound is given for the reconnection after a reset, so 10 us is allowed
task automatic wait_ports_up(string when);
  bit [31:0] data;
  poll(PortStatus, PortMask, PortMask, 10_000, "ports", $sformatf("%s: every port up", when),
       data);
endtask

// ===========================================================================
// Reset values
// ===========================================================================

task automatic check_reset_values(string when);
  foreach (listed[i]) rd_check(listed[i]);
  check(core_if.irq === 1'b0 && wd_alarm === 1'b0, "regs", $sformatf(
        "%s: irq_o %b and wd_alarm_o %b after reset", when, core_if.irq, wd_alarm));
  $display("[%0.1f ns] reset values %s: %0d registers read", $realtime, when, listed.size());
endtask

// ===========================================================================
// Access types
// ===========================================================================

// Write all ones and all zeros with a read after each, then restore. An RO
// register must read the same before and after the writes.
task automatic check_access_types();
  bit [31:0] earlier;
  bit [31:0] after;
  bit [31:0] saved;
  bit        restore;
  reg_t      r;

  foreach (listed[i]) begin
    r = map.decode(listed[i]);
    if (r.rule == RuleGateBits) continue;

    if (r.rule == RuleGateInterval) begin
      for (int round = 0; round < 2; round++) begin
        bit [31:0] data = round == 0 ? '1 : '0;
        wr(listed[i], data);
        wr(listed[i] + 4, data);
        rd_check(listed[i]);
        rd_check(listed[i] + 4);
      end
      continue;
    end

    restore = r.access == Rw && map.known(listed[i]) && r.rule != RuleKeyCtrl &&
              r.rule != RuleWdCtrl && r.rule != RuleGateCtrl;
    saved   = map.get(listed[i]);
    if (r.rule == RuleStage) restore = map.known(listed[i]);

    if (r.access == Ro) begin
      rd(listed[i], earlier);
      wr(listed[i], '1);
      wr(listed[i], '0);
      rd(listed[i], after);
      if (!map.known(listed[i]) && r.unit != "time")
        check(after == earlier, r.unit, $sformatf(
              "%s read %08h before writes and %08h after", r.name, earlier, after));
      continue;
    end

    rd_check(listed[i]);
    wr(listed[i], '1);
    rd_check(listed[i]);
    wr(listed[i], '0);
    rd_check(listed[i]);
    if (restore) begin
      wr(listed[i], saved);
      rd_check(listed[i]);
    end
  end
  check_irq("after the access-type pass");
  $display("[%0.1f ns] access types: %0d registers", $realtime, listed.size());
endtask

// ===========================================================================
// Clamps and range rules
// ===========================================================================

task automatic check_frame_len_clamp();
  bit [31:0] values[$] = '{
      32'd0, 32'd1, 32'd63, 32'd64, 32'd65, 32'd1518, 32'd2039, 32'd2040, 32'd2041, 32'd4095,
      32'h0001_0100, 32'h0000_1000, 32'hFFFF_FFFF
  };
  foreach (values[i]) begin
    wr(MaxFrameLen, values[i]);
    rd_check(MaxFrameLen);
  end
  wr(MaxFrameLen, 32'd1528);
  rd_check(MaxFrameLen);
endtask

// An enable with the period or window out of range stores enable 0. The
// start lies a second ahead, so no window closes.
task automatic check_watchdog_range(int stream);
  bit [31:0]       periods[$] = '{
      32'd1023, 32'd1024, 32'd1024, 32'd1024, 32'd1024, 32'h8000_0000, 32'h8000_0000,
      32'h8000_0001, 32'hFFFF_FFFF, 32'd5000, 32'd5000
  };
  bit [31:0]       windows[$] = '{
      32'd1, 32'd1, 32'd1023, 32'd1024, 32'd0, 32'h7FFF_FFFF, 32'h8000_0000, 32'd1, 32'd5,
      32'd6000, 32'd4999
  };
  longint unsigned start = now_ns() + 64'd1_000_000_000;

  foreach (periods[i]) begin
    wr(stream_address(stream, WdStartLo), start[31:0]);
    wr(stream_address(stream, WdStartHi), start[63:32]);
    wr(stream_address(stream, WdPeriod), periods[i]);
    wr(stream_address(stream, WdWindow), windows[i]);
    wr(stream_address(stream, WdCtrlS), 32'h0000_0303);
    rd_check(stream_address(stream, WdCtrlS));
    rd_check(stream_address(stream, WdStatus));
    rd_check(stream_address(stream, WdPeriod));
    rd_check(stream_address(stream, WdWindow));
    wr(stream_address(stream, WdCtrlS), 32'h0);
  end
endtask

// A change request with ADMIN_CYCLE or ADMIN_LEN out of range answers SLVERR
// and changes nothing
task automatic check_gate_refusals(int port);
  bit [31:0] cycles[$] = '{
      32'd0, 32'd1023, 32'd1024, 32'd1024, 32'h8000_0001, 32'hFFFF_FFFF, 32'd1024, 32'd2048
  };
  bit [31:0] lengths[$] = '{32'd1, 32'd1, 32'd0, 32'd65, 32'd1, 32'd64, 32'h7F, 32'h80};

  // The base lies far ahead, so a request that is wrongly taken stays pending
  wr(port_address(port, AdminBaseLo), 32'h0);
  wr(port_address(port, AdminBaseHi), 32'h0000_1000);
  wr(port_address(port, GateCtrl), 32'h1);
  foreach (cycles[i]) begin
    wr(port_address(port, AdminCycle), cycles[i]);
    wr(port_address(port, AdminLen), lengths[i]);
    wr(port_address(port, GateCtrl), 32'h0000_0003);
    rd_check(port_address(port, GateCtrl));
    rd_check(port_address(port, GateStatus));
    for (int offset = OperBaseLo; offset <= OperLen; offset += 4)
      rd_check(port_address(port, offset));
  end

  // A request with the engine disabled is refused even with valid settings
  wr(port_address(port, AdminCycle), 32'd1024);
  wr(port_address(port, AdminLen), 32'd1);
  wr(port_address(port, GateCtrl), 32'h0);
  wr(port_address(port, GateCtrl), 32'h0000_0002);
  rd_check(port_address(port, GateCtrl));
  rd_check(port_address(port, GateStatus));
  wr(port_address(port, AdminCycle), 32'h0);
  wr(port_address(port, AdminLen), 32'h0);
  wr(port_address(port, AdminBaseHi), 32'h0);
endtask

task automatic check_history_field(int stream);
  bit [31:0] values[$] = '{32'h0, 32'h1, 32'h20, 32'h21, 32'h3F, 32'hFFFF_FFFF, 32'h0001_0040};
  foreach (values[i]) begin
    wr(stream_address(stream, SeqCtrl), values[i]);
    rd_check(stream_address(stream, SeqCtrl));
  end
  wr(stream_address(stream, SeqCtrl), 32'h0);
endtask

task automatic check_log_pointer();
  bit [31:0] values[$] = '{32'h1FF, 32'h200, 32'hFFFF_FE01, 32'h0};
  foreach (values[i]) begin
    wr(EvlogRptr, values[i]);
    rd_check(EvlogRptr);
    rd_check(EvlogWptr);
  end
endtask

task automatic check_ranges();
  check_frame_len_clamp();
  check_watchdog_range(stream_sample[1]);
  check_gate_refusals($urandom_range(Ports - 1, 0));
  check_history_field(stream_sample[0]);
  check_log_pointer();
  $display("[%0.1f ns] clamps and range rules done, %0d written values left unchecked",
           $realtime, map.open_writes);
endtask

// ===========================================================================
// Commit of multi-word entries
// ===========================================================================

// Reads return the entry in effect, so a word written ahead of its commit
// word still reads the old value
task automatic check_commit(int stream_a, int stream_b);
  bit [31:0] data;
  bit [31:0] place;
  bit [ 1:0] wresp;
  bit [ 1:0] rresp;
  bit [31:0] key_lo = $urandom();
  bit [31:0] key_hi = {4'h0, 12'($urandom_range(4095, 1)), 16'h0200 | 16'($urandom())};

  // Key words
  wr(stream_address(stream_a, KeyDaLo), key_lo);
  rd_check(stream_address(stream_a, KeyDaLo));
  wr(stream_address(stream_a, KeyDaHi), key_hi);
  rd_check(stream_address(stream_a, KeyDaHi));
  wr(stream_address(stream_a, KeyCtrl), 32'h1);
  rd_check(stream_address(stream_a, KeyDaLo));
  rd_check(stream_address(stream_a, KeyDaHi));
  rd_check(stream_address(stream_a, KeyCtrl));
  rd(stream_address(stream_a, KeyStatus), place);
  check(place[3:2] != 2'd3, "classifier", $sformatf("KEY_STATUS place %0d", place[3:2]));

  // Reinstalling the same key keeps its place
  wr(stream_address(stream_a, KeyCtrl), 32'h1);
  rd(stream_address(stream_a, KeyStatus), data);
  check(data[3:2] == place[3:2], "classifier", $sformatf(
        "KEY_STATUS place %0d after reinstalling, was %0d", data[3:2], place[3:2]));

  // The same key on a second stream fails, and a status read presented
  // beside the install returns the finished result
  wr(stream_address(stream_b, KeyDaLo), key_lo);
  wr(stream_address(stream_b, KeyDaHi), key_hi);
  void'(map.write(stream_address(stream_b, KeyCtrl), 32'h1));
  axi.together(stream_address(stream_b, KeyCtrl), 32'h1, stream_address(stream_b, KeyStatus), 0,
               wresp, data, rresp);
  check(wresp == Okay && rresp == Okay && data[1:0] == 2'b10, "classifier", $sformatf(
        "install of a key held by another stream: %s, %s, KEY_STATUS %08h", resp_name(wresp),
        resp_name(rresp), data));
  rd_check(stream_address(stream_b, KeyStatus));
  rd_check(IrqStatus);

  // Removal frees the key for the second stream
  wr(stream_address(stream_a, KeyCtrl), 32'h0);
  rd_check(stream_address(stream_a, KeyStatus));
  wr(stream_address(stream_b, KeyDaLo), key_lo);
  wr(stream_address(stream_b, KeyDaHi), key_hi);
  wr(stream_address(stream_b, KeyCtrl), 32'h1);
  rd_check(stream_address(stream_b, KeyStatus));
  rd_check(stream_address(stream_b, KeyDaLo));
  wr(stream_address(stream_b, KeyCtrl), 32'h0);
  rd_check(stream_address(stream_b, KeyStatus));

  // Forwarding entry
  wr(stream_address(stream_a, FwdMask), 32'($urandom()) & PortMask);
  rd_check(stream_address(stream_a, FwdMask));
  wr(stream_address(stream_a, FwdCtrl), 32'h0000_0005);
  rd_check(stream_address(stream_a, FwdMask));
  rd_check(stream_address(stream_a, FwdCtrl));
  wr(stream_address(stream_a, FwdMask), 32'($urandom()) & PortMask);
  rd_check(stream_address(stream_a, FwdMask));
  wr(stream_address(stream_a, FwdCtrl), 32'h0);
  rd_check(stream_address(stream_a, FwdMask));

  // Watchdog entry, disabled so no window is judged
  for (int round = 0; round < 2; round++) begin
    for (int offset = WdStartLo; offset <= WdWindow; offset += 4)
      wr(stream_address(stream_a, offset), $urandom());
    for (int offset = WdStartLo; offset <= WdWindow; offset += 4)
      rd_check(stream_address(stream_a, offset));
    wr(stream_address(stream_a, WdCtrlS), 32'h0000_1202);
    for (int offset = WdStartLo; offset <= WdStatus; offset += 4)
      rd_check(stream_address(stream_a, offset));
  end
  wr(stream_address(stream_a, WdCtrlS), 32'h0);
  wr(IrqStatus, IrqBits);
  $display("[%0.1f ns] commit of multi-word entries done", $realtime);
endtask

// ===========================================================================
// SLVERR for every unlisted address
// ===========================================================================

int unsigned refused;

task automatic refuse(addr_t addr, bit write);
  if (write) wr(addr, $urandom());
  else rd_check(addr);
  refused++;
endtask

// Every unlisted word of [first, last] gets a read or a write, or both
task automatic refuse_range(int unsigned first, int unsigned last, bit both);
  for (int unsigned a = first; a <= last; a += 4) begin
    if (map.mapped(addr_t'(a))) continue;
    if (both) begin
      refuse(addr_t'(a), 1'b0);
      refuse(addr_t'(a), 1'b1);
    end else begin
      refuse(addr_t'(a), $urandom_range(1, 0));
    end
  end
endtask

// First, last and random words of a range that holds nothing
task automatic refuse_sampled(int unsigned first, int unsigned last, int count);
  if (first > last) return;
  refuse(addr_t'(first), 1'b0);
  refuse(addr_t'(first), 1'b1);
  refuse(addr_t'(last), 1'b0);
  refuse(addr_t'(last), 1'b1);
  repeat (count) refuse(addr_t'($urandom_range(last, first) & ~3), $urandom_range(1, 0));
endtask

task automatic check_refusals();
  addr_t targets[$];

  refused = 0;

  // Global region, its watchdog, emergency-stop and sequence pages included
  refuse_range(0, GlobalSize - 4, 1'b1);

  // Port pages, streams, gate lists and counters
  for (int p = 0; p < Ports; p++) begin
    refuse_range(port_address(p, 0), port_address(p, PortStride - 4), p == 0 || p == Ports - 1);
    refuse_range(gate_address(p, 0), gate_address(p, 0) + GateStride - 4, 1'b0);
    refuse_range(counter_address(p, 0), counter_address(p, CounterStride - 4), 1'b0);
    refuse_range(queue_drop_address(p, 0), queue_drop_address(p, 0) + CounterStride - 4, 1'b0);
  end
  for (int s = 0; s < Streams; s++) begin
    refuse_range(stream_address(s, 0), stream_address(s, StreamStride - 4), 1'b0);
    refuse_range(stream_counter_address(s, 0), stream_counter_address(s, StreamStride - 4),
                 1'b0);
  end

  // Beyond the last port, stream, gate list and entry, and between regions
  refuse_sampled(GlobalSize, PortBase - 4, 16);
  refuse_sampled(PortBase + Ports * PortStride, StreamBase - 4, 16);
  refuse_sampled(StreamBase + Streams * StreamStride, GateBase - 4, 16);
  refuse_sampled(GateBase + Ports * GateStride, CounterBase - 4, 16);
  refuse_sampled(CounterBase + Ports * CounterStride, QueueDropBase - 4, 16);
  refuse_sampled(QueueDropBase + Ports * CounterStride, StreamCounterBase - 4, 16);
  refuse_sampled(StreamCounterBase + Streams * StreamStride, LogBase - 4, 16);
  refuse_sampled(LogEnd, 'h7FFFC, 16);
  refuse_sampled('h80000, 'hFFFFC, 16);

  // Unaligned addresses of listed registers
  foreach (listed[i]) begin
    if (i % 3 != 0 && listed[i] >= GlobalSize) continue;
    for (int offset = 1; offset < 4; offset++) refuse(listed[i] + addr_t'(offset), offset == 2);
  end

  // Partial writes change nothing, W1C bits included
  targets = '{Scratch, IrqStatus, IrqEnable, MaxFrameLen, WdAlarm, InjTemplate, SeqTick,
              port_address(0, PcpMap), port_address(Ports - 1, QueueLimit),
              port_address(0, AdminCycle), stream_address(stream_sample[0], KeyDaLo),
              stream_address(stream_sample[0], FwdCtrl), stream_address(stream_sample[1], WdPeriod),
              stream_address(stream_sample[1], SeqCtrl), gate_address(0, entry_sample[1])};
  wr(Scratch, 32'hA5A5_5A5A);
  foreach (targets[i]) begin
    for (int strb = 0; strb < 15; strb++) begin
      wr(targets[i], $urandom(), 4'(strb));
      refused++;
    end
    rd_check(targets[i], unit_of(targets[i]));
  end

  // Nothing changed anywhere
  foreach (listed[i]) rd_check(listed[i]);
  $display("[%0.1f ns] refusals: %0d accesses", $realtime, refused);
endtask

// ===========================================================================
// Back-to-back accesses, stalls and a write beside a read
// ===========================================================================

// Registers that only store what is written
function automatic void plain_registers(ref addr_t list[$]);
  addr_t candidates[$];
  candidates = '{Scratch, TimeStepThresh, RearmThresh, EstopDaLo, SeqTick};
  for (int i = 0; i < TemplateWords; i++) candidates.push_back(InjTemplate + 4 * i);
  for (int p = 0; p < Ports; p++) begin
    candidates.push_back(port_address(p, PcpMap));
    candidates.push_back(port_address(p, QueuePreempt));
    candidates.push_back(port_address(p, 'h044));
    candidates.push_back(port_address(p, 'h048));
    candidates.push_back(port_address(p, AdminBaseLo));
    candidates.push_back(port_address(p, AdminBaseHi));
  end
  candidates.shuffle();
  list = candidates;
endfunction

task automatic check_back_to_back();
  addr_t     plain  [$];
  addr_t     waddrs [$];
  addr_t     raddrs [$];
  bit [31:0] wdata  [$];
  bit [31:0] rdata  [$];
  bit [ 1:0] wresps [$];
  bit [ 1:0] rresps [$];
  bit [31:0] expected;
  longint    start;

  plain_registers(plain);
  axi.max_delay = 0;
  axi.max_stall = 0;

  // Writes, then reads of the same words, every valid and ready held high
  for (int i = 0; i < 16; i++) begin
    waddrs.push_back(plain[i % 12]);
    wdata.push_back($urandom());
  end
  start = cycle;
  axi.burst(waddrs, wdata, raddrs, wresps, rdata, rresps);
  foreach (waddrs[i]) begin
    check(wresps[i] == map.write(waddrs[i], wdata[i]), unit_of(waddrs[i]), $sformatf(
          "back-to-back write %0d to %05h answered %s", i, waddrs[i], resp_name(wresps[i])));
  end
  raddrs = waddrs;
  waddrs.delete();
  wdata.delete();
  axi.burst(waddrs, wdata, raddrs, wresps, rdata, rresps);
  foreach (raddrs[i]) begin
    expected = map.get(raddrs[i]);
    check(rresps[i] == Okay && rdata[i] == expected, unit_of(raddrs[i]), $sformatf(
          "back-to-back read %0d of %05h: %s %08h, expected %08h", i, raddrs[i],
          resp_name(rresps[i]), rdata[i], expected));
  end
  $display("[%0.1f ns] back-to-back: 32 accesses in %0d core cycles", $realtime, cycle - start);

  // Writes and reads of other words at once
  raddrs.delete();
  for (int i = 0; i < 12; i++) begin
    waddrs.push_back(plain[i % 6]);
    wdata.push_back($urandom());
    raddrs.push_back(plain[6+i%6]);
  end
  axi.burst(waddrs, wdata, raddrs, wresps, rdata, rresps);
  foreach (waddrs[i]) begin
    check(wresps[i] == map.write(waddrs[i], wdata[i]), unit_of(waddrs[i]), $sformatf(
          "mixed burst write %0d to %05h answered %s", i, waddrs[i], resp_name(wresps[i])));
  end
  foreach (raddrs[i]) begin
    expected = map.get(raddrs[i]);
    check(rresps[i] == Okay && rdata[i] == expected, unit_of(raddrs[i]), $sformatf(
          "mixed burst read %0d of %05h: %s %08h, expected %08h", i, raddrs[i],
          resp_name(rresps[i]), rdata[i], expected));
  end
  foreach (plain[i]) if (i < 12) rd_check(plain[i]);
endtask

// A write and a read of one register presented in the same cycle, where the
// write is served first. Ready is held low for a few cycles in some rounds.
task automatic check_write_beside_read();
  addr_t     plain[$];
  bit [31:0] value;
  bit [31:0] data;
  bit [ 1:0] wresp;
  bit [ 1:0] rresp;

  plain_registers(plain);
  for (int round = 0; round < 16; round++) begin
    addr_t addr = plain[round % plain.size()];
    value = $urandom();
    void'(map.write(addr, value));
    axi.together(addr, value, addr, round % 4 == 3 ? 12 : round % 4, wresp, data, rresp);
    check(wresp == Okay && rresp == Okay && data == map.get(addr), unit_of(addr), $sformatf(
          "write and read of %05h in one cycle: %s, %s, read %08h, expected the new %08h", addr,
          resp_name(wresp), resp_name(rresp), data, map.get(addr)));
  end
endtask

// Random accesses over the map with random delays on every channel
task automatic check_random_traffic(int count);
  addr_t     choices[$];
  addr_t     addr;
  reg_t      r;
  bit [ 3:0] strb;

  foreach (listed[i]) begin
    r = map.decode(listed[i]);
    if (r.rule inside {RuleKeyCtrl, RuleWdCtrl, RuleGateCtrl} || r.name == "MAX_FRAME_LEN")
      continue;
    choices.push_back(listed[i]);
  end

  axi.max_delay = 6;
  axi.max_stall = 6;
  repeat (count) begin
    case ($urandom_range(9, 0))
      0:       addr = addr_t'($urandom_range('hFFFFF, 0));
      1:       addr = addr_t'($urandom_range(GlobalSize - 1, 0)) & ~addr_t'(3);
      default: addr = choices[$urandom_range(choices.size() - 1, 0)];
    endcase
    strb = $urandom_range(7, 0) == 0 ? 4'($urandom()) : 4'hF;
    if ($urandom_range(1, 0)) wr(addr, $urandom(), strb);
    else rd_check(addr);
  end
  axi.max_delay = 2;
  axi.max_stall = 2;
  check(axi.unstable == 0, "axi", $sformatf("%0d responses changed while ready was low",
                                            axi.unstable));
  $display("[%0.1f ns] random traffic: %0d accesses", $realtime, count);
endtask

// ===========================================================================
// Counters under traffic
// ===========================================================================

bit reader_stop;

// Reads a counter back to back while it moves. Every value must lie between
// the last one read and the final count.
task automatic read_moving(addr_t addr, bit [31:0] floor, bit [31:0] ceiling);
  bit   [31:0] data;
  bit   [31:0] last = floor;
  bit   [ 1:0] resp;
  reg_t        r = map.decode(addr);

  axi.max_delay = 0;
  axi.max_stall = 0;
  while (!reader_stop) begin
    axi.read(addr, data, resp);
    check(resp == Okay && data >= last && data <= ceiling, r.unit, $sformatf(
          "%s read %0d while counting, after %0d, final %0d", r.name, data, last, ceiling));
    last = data;
  end
  axi.max_delay = 2;
  axi.max_stall = 2;
endtask

task automatic check_counters_moving(int frames);
  int        lengths[NumPorts][$];
  addr_t     watched;
  bit [31:0] floor;
  int        watch_port = $urandom_range(Ports - 1, 0);
  int        sent       [NumPorts];

  for (int p = 0; p < Ports; p++) wr(port_address(p, DefaultMask), 32'h1 << ((p + 1) % Ports));

  // Every port sends to the next while one counter is read back to back
  for (int p = 0; p < Ports; p++) sent[p] = ports[(p + 1) % Ports].tx_frames;
  watched     = counter_address(watch_port, CntRxFrames);
  floor       = map.get(watched);
  reader_stop = 1'b0;
  fork
    read_moving(watched, floor, floor + frames);
    begin
      for (int i = 0; i < frames; i++) begin
        for (int p = 0; p < Ports; p++) begin
          int len = $urandom_range(200, 64);
          ports[p].send(make_frame(unicast(100 + p), len));
          lengths[p].push_back(len);
        end
      end
      wait_lines_idle();
      for (int p = 0; p < Ports; p++) wait_tx((p + 1) % Ports, sent[p] + frames);
      reader_stop = 1'b1;
    end
  join

  for (int p = 0; p < Ports; p++) begin
    for (int i = 0; i < lengths[p].size(); i++) begin
      map.count(counter_address(p, CntRxFrames), 1);
      map.count(counter_address(p, CntRxBytesLo), stored_length(lengths[p][i]));
      expect_tx((p + 1) % Ports, lengths[p][i]);
    end
  end
  for (int p = 0; p < Ports; p++) read_counters(p);

  // The same with a transmit counter
  watched     = counter_address((watch_port + 1) % Ports, CntTxFrames);
  floor       = map.get(watched);
  reader_stop = 1'b0;
  fork
    read_moving(watched, floor, floor + frames);
    begin
      for (int i = 0; i < frames; i++) begin
        bytes_t frame = make_frame(unicast(200), 64);
        send(watch_port, frame);
        expect_tx((watch_port + 1) % Ports, 64);
      end
      wait_lines_idle();
      wait_tx((watch_port + 1) % Ports, sent[watch_port] + 2 * frames);
      reader_stop = 1'b1;
    end
  join
  rd_check(watched);
  rd_check(counter_address((watch_port + 1) % Ports, CntTxBytesLo));
  rd_check(counter_address((watch_port + 1) % Ports, CntTxBytesHi));
  $display("[%0.1f ns] counters read while moving", $realtime);
endtask

task automatic check_drop_counters();
  int port = $urandom_range(Ports - 1, 0);
  int egress = (port + 1) % Ports;
  int queues[$] = '{0, 3, 7};
  int base;
  bit [31:0] floor;

  // Reason 3, with the ingress port as the only destination
  wr(port_address(port, DefaultMask), 32'h1 << port);
  floor       = map.get(counter_address(port, CntDropNoDest));
  reader_stop = 1'b0;
  fork
    read_moving(counter_address(port, CntDropNoDest), floor, floor + 4);
    begin
      repeat (4) send(port, make_frame(unicast(300), $urandom_range(120, 64)));
      wait_lines_idle();
      wait_ns(2000);
      reader_stop = 1'b1;
    end
  join
  map.count(counter_address(port, CntDropNoDest), 4);
  rd_check(counter_address(port, CntDropNoDest));
  rd_check(counter_address(port, CntRxFrames));
  rd_check(counter_address(port, CntRxBytesLo));

  // Reason 1 by a bad FCS. Whether the bytes of such a frame are counted is
  // left open.
  repeat (3) begin
    int len = $urandom_range(200, 64);
    ports[port].send(make_frame(unicast(301), len, 0, 0, 0, 0, 0, 1));
    map.count(counter_address(port, CntRxFrames), 1);
    map.count(counter_address(port, CntRxBytesLo), 0, stored_length(len));
    map.count(counter_address(port, CntDropFrameErr), 1);
  end
  wait_lines_idle();
  wait_ns(2000);
  read_counters(port);

  // Reason 6, as a queue limit of zero refuses every frame of its queue
  wr(port_address(port, DefaultMask), 32'h1 << egress);
  base = ports[egress].tx_frames;
  foreach (queues[i]) wr(port_address(egress, QueueLimit + 4 * queues[i]), 32'h0);
  for (int pcp = 0; pcp < Queues; pcp++) begin
    int len = $urandom_range(120, 68);
    int q = (map.get(port_address(port, PcpMap)) >> (3 * pcp)) & 7;
    bit refused_queue = 1'b0;
    foreach (queues[i]) refused_queue |= queues[i] == q;
    send(port, make_frame(unicast(302), len, 1'b1, 16'(pcp << 13)));
    if (refused_queue) map.count(queue_drop_address(egress, q), 1);
    else begin
      expect_tx(egress, len);
      base++;
    end
  end
  wait_lines_idle();
  wait_tx(egress, base);
  read_counters(port);
  read_counters(egress);
  foreach (queues[i]) wr(port_address(egress, QueueLimit + 4 * queues[i]), Cells);

  // Buffer and queues are empty again
  rd_check(FreeCells);
  for (int q = 0; q < Queues; q++) begin
    rd_check(port_address(egress, QueueOccupancy + 4 * q));
    rd_check(port_address(egress, QueueDepth + 4 * q));
  end
  $display("[%0.1f ns] drop counters done", $realtime);
endtask

// ===========================================================================
// Forwarding and key entries seen by the datapath
// ===========================================================================

// Frames sent while a word waits for its commit word take the old entry
task automatic check_commit_datapath(int stream);
  int        ingress = 0;
  int        first = 1;
  int        second = 2;
  int        fallback = Ports - 1;
  bit [47:0] key = unicast(32'h00AB_0000 | stream);
  bit [47:0] key_new = unicast(32'h00CD_0000 | stream);
  int        expected[NumPorts];

  for (int p = 0; p < Ports; p++) expected[p] = ports[p].tx_frames;
  wr(port_address(ingress, DefaultMask), 32'h1 << fallback);
  wr(stream_address(stream, KeyDaLo), key[31:0]);
  wr(stream_address(stream, KeyDaHi), 32'(key[47:32]));
  wr(stream_address(stream, KeyCtrl), 32'h1);
  wr(stream_address(stream, FwdMask), 32'h1 << first);
  wr(stream_address(stream, FwdCtrl), 32'h8000_0000);

  // Old forwarding entry while FWD_MASK waits, the new one after FWD_CTRL
  for (int step = 0; step < 3; step++) begin
    int target = step == 2 ? second : first;
    if (step == 1) wr(stream_address(stream, FwdMask), 32'h1 << second);
    if (step == 2) wr(stream_address(stream, FwdCtrl), 32'h8000_0000);
    send(ingress, make_frame(key, 80));
    expect_tx(target, 80);
    expected[target]++;
    wait_lines_idle();
    wait_tx(target, expected[target]);
    rd_check(stream_address(stream, FwdMask));
  end

  // Old key while KEY_DA_LO waits, the new one after KEY_CTRL
  wr(stream_address(stream, KeyDaLo), key_new[31:0]);
  for (int step = 0; step < 2; step++) begin
    if (step == 1) wr(stream_address(stream, KeyCtrl), 32'h1);
    send(ingress, make_frame(key, 90));
    expect_tx(step == 0 ? second : fallback, 90);
    expected[step == 0 ? second : fallback]++;
    send(ingress, make_frame(key_new, 90));
    expect_tx(step == 0 ? fallback : second, 90);
    expected[step == 0 ? fallback : second]++;
    wait_lines_idle();
    wait_tx(second, expected[second]);
    wait_tx(fallback, expected[fallback]);
  end

  wr(stream_address(stream, KeyCtrl), 32'h0);
  wr(stream_address(stream, FwdCtrl), 32'h0);
  for (int p = 0; p < Ports; p++) read_counters(p);
  $display("[%0.1f ns] commit seen by the datapath done", $realtime);
endtask

// ===========================================================================
// Sequence recovery and generation
// ===========================================================================

// Recovery counters of one stream, judged by the table of decisions
task automatic recover(int stream, int ingress, int egress, int history, bit [15:0] numbers[$],
                       ref int passed, ref int forwarded);
  int latest;
  int length = history == 0 ? 1 : history > 32 ? 32 : history;
  bit fresh = 1'b1;
  bit seen[int];

  wr(stream_address(stream, SeqCtrl), 32'(history));
  foreach (numbers[i]) begin
    int delta;
    int len = 100;
    bytes_t frame = make_frame(unicast(500), len, 0, 0, 1'b1, 16'(stream), numbers[i]);
    send(ingress, frame, 1'b1);
    delta = int'(16'(numbers[i] - 16'(latest)));
    if (delta >= 32768) delta -= 65536;
    if (fresh) begin
      fresh  = 1'b0;
      latest = numbers[i];
      seen.delete();
      seen[numbers[i]] = 1'b1;
      passed++;
    end else if (delta >= length || delta <= -length) begin
      map.count(stream_counter_address(stream, CntSeqRogue), 1);
      map.count(stream_counter_address(stream, CntDropRecovery), 1);
      continue;
    end else if (delta <= 0 && seen.exists(numbers[i])) begin
      map.count(stream_counter_address(stream, CntSeqDuplicate), 1);
      map.count(stream_counter_address(stream, CntDropRecovery), 1);
      continue;
    end else if (delta <= 0) begin
      seen[numbers[i]] = 1'b1;
      map.count(stream_counter_address(stream, CntSeqOutOfOrder), 1);
      passed++;
    end else begin
      // A jump ahead by more than one is out of order too
      map.count(stream_counter_address(stream, CntSeqLost), delta - 1);
      if (delta > 1) map.count(stream_counter_address(stream, CntSeqOutOfOrder), 1);
      latest = numbers[i];
      seen[numbers[i]] = 1'b1;
      passed++;
    end
    map.count(stream_counter_address(stream, CntSeqPassed), 1);
    forwarded++;
    expect_tx(egress, len, 1'b1);
  end
  wait_lines_idle();
  wait_ns(3000);
  rd_expect(stream_address(stream, SeqStatus), 32'(latest) << 16, 32'hFFFF_0000, "sequence",
            $sformatf("SEQ_STATUS latest after history %0d", history));
endtask

task automatic check_sequence(int stream, int generator);
  int        ingress = 1;
  int        egress = 2;
  int        passed = 0;
  int        forwarded = 0;
  int        earlier = ports[egress].tx_frames;
  bit [31:0] first;
  bit [31:0] last;

  wr(stream_address(stream, FwdMask), 32'h1 << egress);
  wr(stream_address(stream, FwdCtrl), 32'h8000_0200);

  // History 0 acts as 1, so a repeat is a duplicate and the next number rogue
  recover(stream, ingress, egress, 0, '{16'd100, 16'd100, 16'd101}, passed, forwarded);

  // History 63 acts as 32, so 31 behind is accepted out of order and 32 either
  // way is rogue
  recover(stream, ingress, egress, 63, '{16'd500, 16'd469, 16'd468, 16'd532, 16'd531}, passed,
          forwarded);

  // Whatever the recovery unit did, the port counters are taken as read
  // from here on, so the sequence unit alone carries the difference
  wait_tx(egress, earlier + forwarded, 5000, "sequence");
  for (int offset = 'h20; offset <= 'h38; offset += 4)
    if (offset != 'h34) rd_check(stream_counter_address(stream, offset));
  rd_check(counter_address(egress, CntTxFrames), "sequence");
  rd_check(counter_address(egress, CntTxBytesLo), "sequence");
  resync_counters(egress);
  wr(stream_address(stream, FwdCtrl), 32'h0);

  // Each frame that passes reasons 1 to 5 takes the next generated number
  wr(stream_address(generator, FwdMask), 32'h1 << egress);
  wr(stream_address(generator, FwdCtrl), 32'h8000_0100);
  rd_raw(stream_address(generator, SeqStatus), first, "sequence");
  repeat (3) begin
    send(ingress, make_frame(unicast(501), 80, 0, 0, 1'b1, 16'(generator), 16'h7777), 1'b1);
    expect_tx(egress, 80, 1'b1);
  end
  wait_lines_idle();
  wait_ns(3000);
  rd_raw(stream_address(generator, SeqStatus), last, "sequence");
  check(16'(last[15:0] - first[15:0]) == 16'd3, "sequence", $sformatf(
        "SEQ_STATUS next number went from %0d to %0d for three frames", first[15:0],
        last[15:0]));
  wr(stream_address(generator, FwdCtrl), 32'h0);
  rd_check(counter_address(egress, CntTxFrames));
  resync_counters(egress);
  $display("[%0.1f ns] sequence checks done", $realtime);
endtask

// Takes the transmit counters of a port as they read
task automatic resync_counters(int port);
  bit [31:0] data;
  rd_raw(counter_address(port, CntTxFrames), data);
  map.set(counter_address(port, CntTxFrames), data);
  rd_raw(counter_address(port, CntTxBytesLo), data);
  map.set(counter_address(port, CntTxBytesLo), data);
endtask

// ===========================================================================
// Port reset
// ===========================================================================

// The port's registers live in the core domain, so they keep their values and
// answer normally while the port is held in reset and right after it.
task automatic check_port_reset();
  int        port = $urandom_range(Ports - 1, 0);
  int        sender = (port + 1) % Ports;
  addr_t     page[$];
  bit [31:0] data;
  bit [31:0] value = 32'($urandom()) & 32'h00FF_FFFF;
  bit [ 1:0] wresp;
  bit [ 1:0] rresp;
  bit [31:0] rdata;
  bit [31:0] floor;
  int        earlier;
  bit        locked = time_locked_now();

  wr(IrqStatus, IrqBits);
  wr(port_address(sender, DefaultMask), 32'h1 << port);
  foreach (listed[i]) begin
    reg_t r = map.decode(listed[i]);
    if (r.index == port && (32'(listed[i]) >= PortBase && 32'(listed[i]) < StreamBase ||
                            32'(listed[i]) >= GateBase && 32'(listed[i]) < StreamCounterBase))
      page.push_back(listed[i]);
  end

  set_port_reset(port, 1'b1);
  poll(PortStatus, 32'h1 << port, 32'h0, 2000, "ports", $sformatf(
       "port %0d down in PORT_STATUS", port), data);
  map.set(PortStatus, PortMask & ~(32'h1 << port));
  map.set_irq(IrqBitPortDown);
  rd_check(IrqStatus);
  rd_check(PortStatus);
  if (locked)
    poll(TimeStatus, 32'h1 << port, 32'h0, 1000, "time", $sformatf(
         "replica of port %0d unlocked by its reset", port), data);

  // Registers of the port while it is held
  foreach (page[i]) rd_check(page[i]);
  wr(port_address(port, PcpMap), $urandom());
  wr(port_address(port, QueuePreempt), $urandom());
  for (int q = 0; q < Queues; q++)
    wr(port_address(port, QueueLimit + 4 * q), $urandom_range(Cells, 256));
  wr(port_address(port, DefaultMask), 32'($urandom()) & PortMask);

  // Frames toward the port are counted as port down, and its own receive
  // line is ignored
  floor       = map.get(counter_address(port, CntDropPortDown));
  reader_stop = 1'b0;
  fork
    read_moving(counter_address(port, CntDropPortDown), floor, floor + 4);
    begin
      repeat (4) begin
        send(sender, make_frame(unicast(600), $urandom_range(150, 64)));
        map.count(counter_address(port, CntDropPortDown), 1);
      end
      repeat (2) ports[port].send(make_frame(unicast(601), 64));
      wait_lines_idle();
      wait_ns(2000);
      reader_stop = 1'b1;
    end
  join
  foreach (page[i]) rd_check(page[i]);
  read_counters(sender);

  // Release, with a write and a read in the first core cycle after it
  set_port_reset(port, 1'b0);
  void'(map.write(port_address(port, PcpMap), value));
  axi.together(port_address(port, PcpMap), value, PortStatus, 0, wresp, rdata, rresp);
  check(wresp == Okay && rresp == Okay, "ports", $sformatf(
        "accesses in the first cycle after the port reset: %s and %s", resp_name(wresp),
        resp_name(rresp)));
  check(rdata[port] == 1'b0, "ports", $sformatf(
        "PORT_STATUS %08h in the first cycle after the port %0d reset", rdata, port));
  rd_check(port_address(port, PcpMap));

  poll(PortStatus, PortMask, PortMask, 10_000, "ports", $sformatf("port %0d up again", port),
       data);
  map.set(PortStatus, PortMask);
  foreach (page[i]) rd_check(page[i]);

  // Frames reach the port again
  earlier = ports[port].tx_frames;
  for (int q = 0; q < Queues; q++) wr(port_address(port, QueueLimit + 4 * q), Cells);
  wr(port_address(port, DefaultMask), PortMask);
  wr(port_address(port, PcpMap), 32'h00FA_C688);
  repeat (3) begin
    send(sender, make_frame(unicast(602), 100));
    expect_tx(port, 100);
  end
  wait_lines_idle();
  wait_tx(port, earlier + 3);
  read_counters(port);
  read_counters(sender);
  rd_check(IrqStatus);
  wr(IrqStatus, IrqBits);
  wr(port_address(sender, DefaultMask), PortMask);
  $display("[%0.1f ns] port %0d reset done", $realtime, port);
endtask

// ===========================================================================
// Interrupts
// ===========================================================================

task automatic check_interrupts(int stream_a, int stream_b);
  bit [31:0] data;
  int        port = $urandom_range(Ports - 1, 0);
  int        sender = (port + 2) % Ports;
  bit [47:0] stop = 48'h01_1B_19_00_00_00 | 48'($urandom_range(255, 0));

  wr(IrqEnable, 32'h0);
  wr(IrqStatus, IrqBits);
  check_irq("no status");

  // Bit 0 from a key held by another stream
  wr(stream_address(stream_a, KeyDaLo), 32'h1234_5678);
  wr(stream_address(stream_a, KeyDaHi), 32'h0001_0200);
  wr(stream_address(stream_a, KeyCtrl), 32'h1);
  wr(stream_address(stream_b, KeyDaLo), 32'h1234_5678);
  wr(stream_address(stream_b, KeyDaHi), 32'h0001_0200);
  wr(stream_address(stream_b, KeyCtrl), 32'h1);
  rd_check(stream_address(stream_b, KeyStatus));
  rd_check(IrqStatus);
  check_irq("install error, no enable");

  // Bit 5 from a port going down
  set_port_reset(port, 1'b1);
  poll(IrqStatus, 32'h1 << IrqBitPortDown, 32'h1 << IrqBitPortDown, 2000, "ports",
       "port-down interrupt", data);
  map.set_irq(IrqBitPortDown);
  wait_ns(130);
  set_port_reset(port, 1'b0);
  wait_ports_up("after a short port reset");

  // Bit 4 from an emergency stop
  wr(EstopDaLo, stop[31:0]);
  wr(EstopDaHi, 32'(stop[47:32]));
  wr(EstopCtrl, 32'h1);

  // The ports take the new settings within 100 ns of the write response
  wait_ns(150);
  ports[sender].send(make_frame(stop, 64));
  map.count(counter_address(sender, CntRxFrames), 0, 1);
  map.count(counter_address(sender, CntRxBytesLo), 0, 60);
  map.count(EstopReceived, 1);
  wait_lines_idle();
  poll(IrqStatus, 32'h1 << IrqBitEstop, 32'h1 << IrqBitEstop, 2000, "estop",
       "emergency-stop interrupt", data);
  map.set_irq(IrqBitEstop);
  wr(EstopCtrl, 32'h0);
  rd_check(EstopReceived);
  rd_check(IrqStatus);

  // irq_o is the OR of the enabled status bits
  for (int i = 0; i < 16; i++) begin
    bit [31:0] enable = i < 7 ? 32'h1 << i : 32'($urandom()) & IrqBits;
    wr(IrqEnable, enable);
    check_irq($sformatf("enable %02h", enable));
  end

  // Writing zero clears nothing, and each one clears only its bit
  wr(IrqEnable, IrqBits);
  wr(IrqStatus, 32'h0);
  rd_check(IrqStatus);
  for (int i = 0; i < 7; i++) begin
    wr(IrqStatus, 32'h1 << i);
    rd_check(IrqStatus);
    check_irq($sformatf("bit %0d cleared", i));
  end

  wr(stream_address(stream_a, KeyCtrl), 32'h0);
  wr(stream_address(stream_b, KeyCtrl), 32'h0);
  wr(IrqEnable, 32'h0);
  $display("[%0.1f ns] interrupts done", $realtime);
endtask

// ===========================================================================
// Watchdog alarm, event log and its overflow
// ===========================================================================

localparam int WdPeriodNs = 1024;
localparam int WdWindowNs = 512;

task automatic arm_stream(int stream, longint unsigned start, bit [31:0] control);
  wr(stream_address(stream, WdStartLo), start[31:0]);
  wr(stream_address(stream, WdStartHi), start[63:32]);
  wr(stream_address(stream, WdPeriod), WdPeriodNs);
  wr(stream_address(stream, WdWindow), WdWindowNs);
  wr(stream_address(stream, WdCtrlS), control);
endtask

// Windows of a stream whose close lies in [after, up_to]
function automatic int closes(longint unsigned start, longint unsigned after,
                              longint unsigned up_to);
  int count = 0;
  for (longint unsigned close = start + WdWindowNs; close <= up_to; close += WdPeriodNs)
    if (close > after) count++;
  return count;
endfunction

// Runs a stream with no frames until its alarm, then disables it and returns
// the number of missing windows it logged
task automatic run_alarm(int stream, int threshold, output int missed, output int first_entry,
                         output longint unsigned start);
  longint unsigned armed_at;
  longint unsigned stop_request;
  longint unsigned stop_response;
  bit [31:0]       data;
  bit [31:0]       pointer;
  int              pulses = missing_by_stream[stream];
  int              lowest;
  int              highest;

  rd_raw(EvlogWptr, pointer, "watchdog");
  first_entry = pointer[8:0];
  start       = now_ns() + 2000;
  arm_stream(stream, start, 32'h3 | (threshold << 8));
  armed_at = now_ns();
  wait_until(start + WdWindowNs + (threshold - 1) * WdPeriodNs + 200);

  check(wd_alarm === 1'b1, "watchdog", $sformatf("wd_alarm_o %b after %0d missing windows",
                                                 wd_alarm, threshold));
  map.set(WdAlarm, {16'(stream), 15'h0, 1'b1});
  rd_check(WdAlarm);
  map.set_irq(IrqBitMissing);
  map.set_irq(IrqBitAlarm);
  rd_check(IrqStatus, "watchdog");
  rd_raw(stream_address(stream, WdStatus), data, "watchdog");
  check(data[0] == 1'b1 && data[15:8] >= threshold, "watchdog", $sformatf(
        "WD_STATUS %08h with %0d windows missed", data, threshold));

  stop_request = now_ns();
  wr(stream_address(stream, WdCtrlS), 32'h0);
  stop_response = now_ns();
  wait_ns(3000);

  // Windows that closed around the disabling write may go either way
  lowest  = closes(start, armed_at, stop_request - 100);
  highest = closes(start, armed_at, stop_response + 100);
  rd_raw(stream_counter_address(stream, CntWdMissing), data, "watchdog");
  missed = data;
  check(missed >= lowest && missed <= highest, "watchdog", $sformatf(
        "WD_MISSING %0d, expected %0d to %0d", missed, lowest, highest));
  map.set(stream_counter_address(stream, CntWdMissing), missed);
  check(missing_by_stream[stream] - pulses == missed, "watchdog", $sformatf(
        "wd_missing_o pulsed %0d times for %0d missing windows", missing_by_stream[stream] -
        pulses, missed));
endtask

task automatic check_log_entries(int first_entry, int count, int stream, longint unsigned start);
  bit [31:0] info;
  bit [31:0] low;
  bit [31:0] high;
  bit [31:0] fraction;
  longint unsigned close = start + WdWindowNs;

  for (int i = 0; i < count; i++) begin
    int entry = (first_entry + i) % LogEntries;
    rd_raw(log_address(entry), info, "watchdog");
    rd_raw(log_address(entry) + 4, low, "watchdog");
    rd_raw(log_address(entry) + 8, high, "watchdog");
    rd_raw(log_address(entry) + 12, fraction, "watchdog");
    check(info[31] && info[18:16] == 3'd4 && info[15:0] == 16'(stream) &&
          {high, low} == close && fraction == 0, "watchdog", $sformatf(
          "event log entry %0d: %08h stamp %08h_%08h.%04h, expected a missing window of stream %0d closing at %0d",
          entry, info, high, low, fraction[15:0], stream, close));
    close += WdPeriodNs;
  end
endtask

task automatic check_watchdog(int stream_a, int stream_b, int egress);
  int              missed;
  int              first_entry;
  int              earlier = ports[egress].tx_frames;
  longint unsigned start;
  bit [31:0]       template[TemplateWords];

  wr(WdCtrl, 32'h0);
  wr(InjCtrl, 32'h0);
  wr(IrqStatus, IrqBits);

  // Alarm with injected stops off, so the request is dropped
  run_alarm(stream_a, 2, missed, first_entry, start);
  check_log_entries(first_entry, missed, stream_a, start);
  rd_expect(EvlogWptr, (first_entry + missed) % LogEntries, 32'h0001_01FF, "watchdog",
            "EVLOG_WPTR after the alarm");
  map.set(EvlogWptr, (first_entry + missed) % LogEntries);
  wr(EvlogRptr, (first_entry + missed) % LogEntries);

  // WD_ALARM clears only with bit 0 written as 1, and drops wd_alarm_o
  wr(WdAlarm, 32'h0);
  rd_check(WdAlarm);
  wr(WdAlarm, 32'hFFFF_FFFE);
  rd_check(WdAlarm);
  wr(WdAlarm, 32'h1);
  rd_check(WdAlarm);
  axi.cycles(4);
  check(wd_alarm === 1'b0, "watchdog", "wd_alarm_o still raised after WD_ALARM was cleared");
  rd_check(EstopInjected);
  wr(IrqStatus, IrqBits);

  // Alarm with injected stops on, toward one port
  for (int i = 0; i < TemplateWords; i++) begin
    template[i] = $urandom();
    wr(InjTemplate + 4 * i, template[i]);
  end
  wr(EstopMask, 32'h1 << egress);
  wr(InjCtrl, 32'h1);
  run_alarm(stream_b, 1, missed, first_entry, start);
  map.set(EvlogWptr, (first_entry + missed) % LogEntries);
  wr(EvlogRptr, (first_entry + missed) % LogEntries);
  wr(WdAlarm, 32'h1);
  map.count(EstopInjected, 1);
  rd_check(EstopInjected);
  check(ports[egress].tx_frames == earlier + 1, "estop", $sformatf(
        "port %0d sent %0d frames after one injected stop", egress, ports[egress].tx_frames -
        earlier));
  if (ports[egress].tx_frames == earlier + 1) begin
    bytes_t frame = ports[egress].received[$];
    bit     good = frame.size() == 64 && frame_fcs(frame, 60) ==
        {frame[63], frame[62], frame[61], frame[60]};
    for (int i = 0; i < 60 && good; i++)
      if (i == 14) good = frame[i] == 8'(stream_b >> 8);
      else if (i == 15) good = frame[i] == 8'(stream_b);
      else if (i != 16) good = frame[i] == template[i/4][8*(i%4)+:8];
    check(good, "estop", "injected stop differs from the template with the stream handle");
  end
  wr(InjCtrl, 32'h0);
  wr(EstopMask, 32'h0);
  map.count(counter_address(egress, CntTxFrames), 0, 1);
  map.count(counter_address(egress, CntTxBytesLo), 0, 60);
  rd_check(IrqStatus, "watchdog");
  wr(IrqStatus, IrqBits);
  $display("[%0.1f ns] watchdog alarm done", $realtime);
endtask

// 32 streams with no frames fill the 512-entry log in about 17 us
task automatic check_log_overflow();
  localparam int Count = 32;
  int              first = $urandom_range(Streams - Count, 0);
  longint unsigned start;
  bit [31:0]       pointer;
  bit [31:0]       lost;
  bit [31:0]       data;
  int              total = 0;
  longint unsigned pulses = missing_pulses;
  bit [31:0]       at_start[Count];

  // Counters keep the misses of earlier checks, so only their growth counts
  for (int i = 0; i < Count; i++)
    rd_raw(stream_counter_address(first + i, CntWdMissing), at_start[i], "watchdog");
  rd_raw(EvlogWptr, pointer, "watchdog");
  wr(EvlogRptr, pointer[8:0]);
  wr(IrqStatus, IrqBits);
  start = now_ns() + 6000;
  for (int i = 0; i < Count; i++) arm_stream(first + i, start + 32 * i, 32'h1);
  wait_until(start + 22_000);
  for (int i = 0; i < Count; i++) wr(stream_address(first + i, WdCtrlS), 32'h0);
  wait_ns(3000);

  rd_expect(EvlogWptr, {15'h0, 1'b1, 7'h0, pointer[8:0]}, 32'h0001_01FF, "watchdog",
            "EVLOG_WPTR with 512 unread entries");
  rd_raw(EvlogOverflow, lost, "watchdog");
  check(lost > 0, "watchdog", "EVLOG_OVERFLOW still zero with the log full");
  for (int i = 0; i < Count; i++) begin
    rd_raw(stream_counter_address(first + i, CntWdMissing), data, "watchdog");
    map.set(stream_counter_address(first + i, CntWdMissing), data);
    total += data - at_start[i];
  end
  check(total == LogEntries + lost, "watchdog", $sformatf(
        "%0d missing windows, expected the %0d logged plus the %0d lost", total, LogEntries,
        lost));
  check(missing_pulses - pulses == total, "watchdog", $sformatf(
        "wd_missing_o pulsed %0d times for %0d missing windows", missing_pulses - pulses, total));
  map.set(EvlogOverflow, lost);
  map.set_irq(IrqBitMissing);
  map.set_irq(IrqBitOverflow);
  rd_check(IrqStatus, "watchdog");

  // Reading ten entries clears the full flag
  for (int i = 0; i < 10; i++) begin
    rd_raw(log_address((pointer[8:0] + i) % LogEntries), data, "watchdog");
    check(data[31] && data[18:16] == 3'd4 && data[15:0] >= first &&
          data[15:0] < first + Count, "watchdog", $sformatf("event log entry %0d: %08h",
                                                            (pointer[8:0] + i) % LogEntries,
                                                            data));
  end
  wr(EvlogRptr, (pointer[8:0] + 10) % LogEntries);
  rd_expect(EvlogWptr, pointer[8:0], 32'h0001_01FF, "watchdog",
            "EVLOG_WPTR after ten entries were read");
  map.set(EvlogWptr, pointer[8:0]);
  wr(EvlogRptr, pointer[8:0]);
  wr(IrqStatus, IrqBits);
  $display("[%0.1f ns] event log overflow: %0d windows, %0d lost", $realtime, total, lost);
endtask

// ===========================================================================
// Time replicas
// ===========================================================================

// Each replica locks within 20 us after valid time and after its resets
task automatic check_time();
  bit [31:0] data;
  bit [31:0] epoch;
  realtime   since = time_valid_since;

  foreach (port_release[p]) if (port_release[p] > since) since = port_release[p];
  while ($realtime < since + 20_000 + 100) @(negedge core_if.clk);
  rd_expect(TimeStatus, PortMask, ~EpochBits, "time", "TIME_STATUS every replica locked");

  // A step reaches the replicas as an offset, which starts a new epoch
  for (int i = 0; i < 2; i++) begin
    rd_raw(TimeStatus, epoch, "time");
    step_time(i == 0 ? 64'sd5000 : -64'sd3000);
    wait_ns(200);
    rd_raw(TimeStatus, data, "time");
    check(data[23:16] != epoch[23:16], "time", $sformatf(
          "TIME_STATUS epoch %0d before and %0d after a step", epoch[23:16], data[23:16]));
  end

  // Unlocked while the time is not valid, and a new epoch when it rises
  rd_raw(TimeStatus, epoch, "time");
  time_valid_wanted = 1'b0;
  poll(TimeStatus, PortMask, 32'h0, 1000, "time", "replicas unlocked without valid time", data);
  time_valid_wanted = 1'b1;
  time_valid_since  = $realtime;
  wait_ns(20_100);
  rd_raw(TimeStatus, data, "time");
  check(data[Ports-1:0] == PortMask[Ports-1:0] && data[23:16] != epoch[23:16], "time",
        $sformatf("TIME_STATUS %08h after valid time returned, %08h before it was lost", data,
                  epoch));
  $display("[%0.1f ns] time replicas done", $realtime);
endtask

// ===========================================================================
// Gate engine
// ===========================================================================

// Gates and hold at a time in a 1024 ns cycle of three entries (300 ns
// 0x81, 400 ns 0x42, then 0x3C with hold, cut at the cycle end). Changes
// come up to 12.5 ns late and a read samples up to about ten cycles after
// it starts, so times near an edge are skipped and give -1.
function automatic int gates_at(longint unsigned now, longint unsigned base, output int entry,
                                output bit hold);
  longint unsigned phase = (now - base) % 1024;
  int              edges[4] = '{0, 300, 700, 1024};
  foreach (edges[i]) if (phase + 30 >= edges[i] && phase < edges[i] + 40) return -1;
  entry = phase < 300 ? 0 : phase < 700 ? 1 : 2;
  hold  = entry == 2;
  return entry == 0 ? 'h81 : entry == 1 ? 'h42 : 'h3C;
endfunction

task automatic check_gate(int port);
  longint unsigned base;
  bit [31:0]       data;
  bit [31:0]       intervals[4] = '{300, 400, 2000, 12345};
  bit [31:0]       bits[4] = '{'h081, 'h042, 'h13C, 'h1AB};
  int              entry;
  bit              hold;
  int              expected;
  int              compared = 0;
  longint unsigned read_at;

  wr(port_address(port, GateCtrl), 32'h0);
  wr(port_address(port, 'h048), 32'h0);
  for (int e = 0; e < GateEntries; e++) begin
    wr(gate_address(port, e, 0, 0), e < 3 ? intervals[e] : e == GateEntries - 1 ? intervals[3] :
                                     32'd100 + e);
    wr(gate_address(port, e, 0, 1), e < 3 ? bits[e] : e == GateEntries - 1 ? bits[3] : 32'hFF);
  end
  for (int e = 0; e < GateEntries; e += 7) begin
    rd_check(gate_address(port, e, 0, 0));
    rd_check(gate_address(port, e, 0, 1));
  end

  // An enabled engine with no list opens every gate
  wr(port_address(port, GateCtrl), 32'h1);
  rd_check(port_address(port, GateStatus));

  // A request waits for its base time. Meanwhile the administrative words
  // are refused and a second request has no effect.
  base = now_ns() + 6000;
  wr(port_address(port, AdminBaseLo), base[31:0]);
  wr(port_address(port, AdminBaseHi), base[63:32]);
  wr(port_address(port, AdminCycle), 32'd1024);
  wr(port_address(port, AdminLen), 32'd3);
  wr(port_address(port, GateCtrl), 32'h3);
  rd_expect(port_address(port, GateCtrl), 32'h3, '1, "gate engine", "GATE_CTRL while pending");
  rd_expect(port_address(port, GateStatus), 32'h00FF_0002, ~32'h0000_3F00, "gate engine",
            "GATE_STATUS while pending");
  wr(port_address(port, AdminLen), 32'd2);
  wr(port_address(port, AdminCycle), 32'd2048);
  wr(gate_address(port, 0, 0, 0), 32'd999);
  wr(gate_address(port, 0, 0, 1), 32'h0FF);
  rd_check(port_address(port, AdminLen));
  rd_check(port_address(port, AdminCycle));
  rd_check(gate_address(port, 0, 0, 0));
  rd_check(gate_address(port, 0, 0, 1));
  wr(port_address(port, GateCtrl), 32'h3);

  // The change takes effect at the base and stays pending about 70 cycles more
  wait_until(base + 400);
  map.gate_settled(port);
  rd_check(port_address(port, GateCtrl));
  rd_check(port_address(port, GateStatus));
  map.set(port_address(port, OperBaseLo), base[31:0]);
  map.set(port_address(port, OperBaseHi), base[63:32]);
  map.set(port_address(port, OperCycle), 32'd1024);
  map.set(port_address(port, OperLen), 32'd3);
  for (int offset = OperBaseLo; offset <= OperLen; offset += 4)
    rd_check(port_address(port, offset));
  for (int e = 0; e < 3; e++) begin
    rd_expect(gate_address(port, e, 1, 0), intervals[e], '1, "gate engine",
              $sformatf("operational entry %0d interval", e));
    rd_expect(gate_address(port, e, 1, 1), bits[e], '1, "gate engine",
              $sformatf("operational entry %0d gates", e));
  end

  // Current entry, gates and hold against the time of each read
  for (int i = 0; i < 60 && compared < 16; i++) begin
    axi.cycles($urandom_range(60, 0));
    read_at  = now_ns();
    rd_raw(port_address(port, GateStatus), data, "gate engine");
    expected = gates_at(read_at, base, entry, hold);
    if (expected < 0) continue;
    compared++;
    check(data[23:16] == expected && data[24] == hold && data[13:8] == entry, "gate engine",
          $sformatf("GATE_STATUS %08h at cycle phase %0d, expected gates %02h entry %0d hold %0d",
                    data, (read_at - base) % 1024, expected, entry, hold));
  end

  // Disabling cancels a pending change and leaves no active list. The
  // largest cycle is accepted and stays pending for seconds.
  wr(port_address(port, GateCtrl), 32'h0);
  rd_check(port_address(port, GateStatus));
  wr(port_address(port, AdminCycle), 32'h8000_0000);
  wr(port_address(port, AdminLen), GateEntries);
  wr(port_address(port, GateCtrl), 32'h1);
  wr(port_address(port, GateCtrl), 32'h3);
  wait_ns(2000);
  rd_expect(port_address(port, GateCtrl), 32'h3, '1, "gate engine",
            "GATE_CTRL with a change two seconds ahead");
  wr(port_address(port, GateCtrl), 32'h0);
  rd_check(port_address(port, GateCtrl));
  rd_check(port_address(port, GateStatus));

  // With a base in the past, the change comes at the first cycle start after the
  // request plus 512 ns
  wr(port_address(port, AdminCycle), 32'd1024);
  wr(port_address(port, AdminLen), 32'd1);
  wr(port_address(port, AdminBaseLo), 32'h0);
  wr(port_address(port, AdminBaseHi), 32'h0);
  wr(port_address(port, GateCtrl), 32'h1);
  wr(port_address(port, GateCtrl), 32'h3);
  wait_ns(1024 + 512 + 400);
  map.gate_settled(port);
  map.set(port_address(port, GateStatus), 32'h0081_0001);
  map.set(port_address(port, OperBaseLo), 32'h0);
  map.set(port_address(port, OperBaseHi), 32'h0);
  map.set(port_address(port, OperCycle), 32'd1024);
  map.set(port_address(port, OperLen), 32'd1);
  rd_check(port_address(port, GateStatus));
  for (int offset = OperBaseLo; offset <= OperLen; offset += 4)
    rd_check(port_address(port, offset));
  wr(port_address(port, GateCtrl), 32'h0);
  rd_check(port_address(port, GateStatus));
  $display("[%0.1f ns] gate engine done, %0d status reads compared with the time", $realtime,
           compared);
endtask

// ===========================================================================
// Sequence
// ===========================================================================

function automatic bit time_locked_now();
  realtime since = time_valid_since;
  if (!time_valid_wanted) return 1'b0;
  foreach (port_release[p]) if (port_release[p] > since) since = port_release[p];
  return $realtime > since + 20_000;
endfunction

task automatic finish();
  string units[$];

  check(late_responses == 0, "axi", $sformatf("%0d responses over the bound", late_responses));
  check(axi.hangs == 0, "axi", $sformatf("%0d handshakes never completed", axi.hangs));
  check(axi.unstable == 0, "axi", $sformatf("%0d responses changed while ready was low",
                                            axi.unstable));
  check(unknown_outputs == 0, "regs", $sformatf("%0d cycles with unknown irq or watchdog outputs",
                                                unknown_outputs));

  $display("AXI: %0d accesses, longest response %0d core cycles (bound %0d)", axi.accesses,
           longest_response, ResponseBound);
  foreach (checks_by_unit[unit]) units.push_back(unit);
  foreach (units[i])
    $display("UNIT %s: %0d checks, %0d failed", units[i], checks_by_unit[units[i]],
             fails_by_unit[units[i]]);
  if (total_fails == 0) begin
    $display("TEST PASSED");
    $finish;
  end else begin
    $display("TEST FAILED: %0d checks failed, first: %s", total_fails, first_fail);
    $fatal(1, "tb_regs_top failed");
  end
endtask

initial begin
  string test;
  int    streams;
  int    random_count;

  $timeformat(-9, 1, " ns", 12);
  #1;
  if (NumPorts != Ports || NumStreams != Streams || NumCells != Cells ||
      DescPerQueue != Descriptors)
    $fatal(1, "build sizes of sl_pkg differ from the register map model");
  if (!$value$plusargs("TEST=%s", test)) test = "all";
  if (!$value$plusargs("STREAMS=%d", streams)) streams = Streams > 64 ? 6 : 4;
  if (!$value$plusargs("RANDOM=%d", random_count)) random_count = 400;
  void'($value$plusargs("MAX_MESSAGES=%d", max_messages));

  map = new();
  axi = new(core_if);
  axi.max_delay = 2;
  axi.max_stall = 2;
  for (int p = 0; p < NumPorts; p++) ports[p] = new(p, port_vif[p]);
  add_sample(stream_sample, Streams, streams);
  add_sample(entry_sample, GateEntries, 2);
  add_sample(log_sample, LogEntries, 4);
  map.listed(listed, stream_sample, entry_sample, log_sample);
  $display("streams sampled: %p", stream_sample);
  $display("gate entries sampled: %p, event log entries sampled: %p", entry_sample, log_sample);

  start_clocks();
  core_reset(8, "power-up");
  wait_ports_up("after power-up");

  // Time is not valid yet, so no replica is locked
  map.set(TimeStatus, 32'h0, ~EpochBits);
  check_reset_values("after power-up");
  time_valid_wanted = 1'b1;
  time_valid_since  = $realtime;
  map.release_bits(TimeStatus, TimeStatusBits);

  if (test == "all" || test == "map") begin
    check_access_types();
    check_ranges();
    check_commit(stream_sample[0], stream_sample[1]);
    check_refusals();
    check_back_to_back();
    check_write_beside_read();
  end

  if (test == "all" || test == "units") begin
    check_counters_moving(8);
    check_drop_counters();
    check_commit_datapath(stream_sample[2]);
    check_port_reset();
    check_interrupts(stream_sample[1], stream_sample[3]);
    check_sequence(stream_sample[2], stream_sample[3]);
    check_watchdog(stream_sample[2], stream_sample[$], $urandom_range(Ports - 1, 0));
    check_log_overflow();
    check_time();
    check_gate(Ports - 1);
  end

  check_random_traffic(random_count);
  foreach (listed[i]) rd_check(listed[i]);

  // Every register returns to its reset value, with an access in the first
  // cycle after the reset
  core_reset(20, "mid-test");
  wait_ports_up("after the mid-test core reset");
  check_reset_values("after a core reset");
  finish();
end

// The whole run stays well inside 2 ms of simulated time
initial begin
  #2ms;
  $display("TEST FAILED: still running after 2 ms");
  $fatal(1, "time limit");
end
