// =============================================================================
// regs_top_map.svh: model of the register map
// =============================================================================

typedef enum int {
  Rw,
  Ro,
  W1c,
  Rw1c
} access_e;

typedef enum int {
  RulePlain,
  RuleCounter,
  RuleW1c,
  RuleAlarm,
  RuleFrameLen,
  RuleStage,
  RuleKeyCtrl,
  RuleFwdCtrl,
  RuleWdCtrl,
  RuleGateCtrl,
  RuleGateAdmin,
  RuleGateInterval,
  RuleGateBits,
  RuleSeqCtrl
} rule_e;

typedef struct {
  bit        mapped;
  addr_t     addr;
  string     name;
  string     unit;
  access_e   access;
  rule_e     rule;
  bit        reset_known;
  bit [31:0] reset;
  bit [31:0] writable;
  bit [31:0] readable;
  bit [31:0] unsure;
  int        index;
} reg_t;

class regs_top_map;

  // ===========================================================================
  // Tables, by offset inside their page
  // ===========================================================================

  reg_t        global_table        [int];
  reg_t        port_table          [int];
  reg_t        stream_table        [int];
  reg_t        counter_table       [int];
  reg_t        queue_drop_table    [int];
  reg_t        stream_counter_table[int];
  reg_t        gate_table          [int];
  reg_t        log_table           [int];

  // ===========================================================================
  // Expected state
  // ===========================================================================

  // Bits of compare are checked on a read, and a counter may read up to slack
  // above its value
  bit   [31:0] value               [addr_t];
  bit   [31:0] compare             [addr_t];
  int unsigned slack               [addr_t];

  // Words of multi-word entries written but not yet committed
  bit   [31:0] staged              [addr_t];
  bit   [31:0] staged_compare      [addr_t];

  // Stream keys {VID, DA} held by each stream
  bit   [59:0] key_of              [int];
  int          key_owner           [bit [59:0]];
  bit          gate_pending        [int];
  bit          gate_active         [int];
  bit          interval_written    [addr_t];

  int unsigned open_writes;

  function new();
    build_global();
    build_port();
    build_stream();
    build_counters();
    build_gate_and_log();
  endfunction

  static function reg_t entry(string name, string unit, access_e access, rule_e rule,
                              bit reset_known, bit [31:0] reset, bit [31:0] writable,
                              bit [31:0] readable, bit [31:0] unsure = '0);
    reg_t r;
    r.mapped      = 1'b1;
    r.name        = name;
    r.unit        = unit;
    r.access      = access;
    r.rule        = rule;
    r.reset_known = reset_known;
    r.reset       = reset;
    r.writable    = writable;
    r.readable    = readable;
    r.unsure      = unsure;
    return r;
  endfunction

  static function reg_t rw(string name, string unit, bit [31:0] reset, bit [31:0] writable,
                           rule_e rule = RulePlain, bit reset_known = 1'b1);
    return entry(name, unit, Rw, rule, reset_known, reset, writable, writable);
  endfunction

  static function reg_t ro(string name, string unit, bit [31:0] reset, bit [31:0] readable,
                           bit reset_known = 1'b1, bit [31:0] unsure = '0);
    return entry(name, unit, Ro, RulePlain, reset_known, reset, '0, readable, unsure);
  endfunction

  // The width of QUEUE_LIMIT is not given, so only the bits that a limit of
  // NumCells needs are checked
  localparam bit [31:0] LimitOpen = ~((32'(Cells) << 1) - 1);

  static function reg_t counter(string name, string unit);
    return entry(name, unit, Ro, RuleCounter, 1'b1, '0, '0, '1);
  endfunction

  // ===========================================================================
  // Global region with the watchdog, emergency-stop and sequence pages
  // ===========================================================================

  function void build_global();
    global_table['h000] = ro("ID", "regs", 32'h534C_5453, '1);
    global_table['h004] = ro("VERSION", "regs", 32'h0001_0000, '1);
    global_table['h008] = ro("BUILD0", "regs", (Streams << 8) | Ports, 32'h00FF_FFFF);
    global_table['h00C] = ro("BUILD1", "regs", (Descriptors << 16) | Cells, 32'h00FF_FFFF);
    global_table['h010] = rw("SCRATCH", "regs", '0, '1);
    global_table['h020] = entry("IRQ_STATUS", "regs", W1c, RuleW1c, 1'b1, '0, IrqBits, IrqBits);
    global_table['h024] = rw("IRQ_ENABLE", "regs", '0, IrqBits);
    global_table['h030] = rw("MAX_FRAME_LEN", "regs", 32'd1528, 32'h0000_0FFF, RuleFrameLen);
    global_table['h034] = rw("ESTOP_DA_LO", "regs", '0, '1);
    global_table['h038] = rw("ESTOP_DA_HI", "regs", '0, 32'h0000_FFFF);
    global_table['h03C] = rw("ESTOP_CTRL", "regs", '0, 32'h0000_0001);
    global_table['h040] = rw("ESTOP_MASK", "regs", '0, PortMask);
    global_table['h044] = ro("FREE_CELLS", "queues", Cells, '1);
    global_table['h048] = ro("PORT_STATUS", "ports", PortMask, PortMask);
    global_table['h04C] = counter("ESTOP_RECEIVED", "estop");
    global_table['h050] = rw("TIME_STEP_THRESH", "regs", 32'd8, '1);
    global_table['h054] = rw("REARM_THRESH", "regs", 32'd1024, '1);
    global_table['h058] = ro("TIME_STATUS", "time", '0, TimeStatusBits, 1'b1, TimeStatusBits);

    global_table['h100] = rw("WD_CTRL", "watchdog", '0, 32'h0000_0001);
    global_table['h104] = entry("WD_ALARM", "watchdog", Rw1c, RuleAlarm, 1'b1, '0, 32'h0000_0001,
                                32'hFFFF_0001);
    global_table['h110] = ro("EVLOG_WPTR", "watchdog", '0, 32'h0001_01FF);
    global_table['h114] = rw("EVLOG_RPTR", "watchdog", '0, 32'h0000_01FF);
    global_table['h118] = counter("EVLOG_OVERFLOW", "watchdog");

    global_table['h200] = counter("ESTOP_FORWARDED", "estop");
    global_table['h204] = counter("ESTOP_INJECTED", "estop");
    global_table['h208] = counter("ESTOP_TRUNCATED", "estop");
    global_table['h20C] = counter("ESTOP_TOO_LONG", "estop");
    global_table['h210] = counter("ESTOP_BAD_END", "estop");
    global_table['h220] = rw("INJ_CTRL", "estop", '0, 32'h0000_0001);
    for (int i = 0; i < TemplateWords; i++)
      global_table['h240+4*i] = rw($sformatf("INJ_TEMPLATE[%0d]", i), "estop", '0, '1);

    global_table['h300] = rw("SEQ_TICK", "sequence", 32'd1000, '1);
  endfunction

  // ===========================================================================
  // Port pages, gate registers included
  // ===========================================================================

  function void build_port();
    port_table['h000] = rw("DEFAULT_MASK", "classifier", PortMask, PortMask);
    port_table['h004] = rw("PCP_MAP", "classifier", 32'h00FA_C688, 32'h00FF_FFFF);
    port_table['h040] = rw("QUEUE_PREEMPT", "scheduler", '0, 32'h0000_00FF);
    port_table['h044] = rw("LATENCY_COMP", "gate engine", '0, '1);
    port_table['h048] = rw("HOLD_ADVANCE", "gate engine", '0, '1);
    for (int q = 0; q < Queues; q++) begin
      port_table['h080+4*q] = entry($sformatf("QUEUE_LIMIT[%0d]", q), "queues", Rw, RulePlain,
                                    1'b1, Cells, '1, '1, LimitOpen);
      port_table['h0C0+4*q] = ro($sformatf("QUEUE_OCCUPANCY[%0d]", q), "queues", '0, '1);
      port_table['h0E0+4*q] = ro($sformatf("QUEUE_DEPTH[%0d]", q), "queues", '0, '1);
    end
    port_table['h100] = rw("GATE_CTRL", "gate engine", '0, 32'h0000_0003, RuleGateCtrl);
    port_table['h104] = ro("GATE_STATUS", "gate engine", 32'h00FF_0000, 32'h01FF_3F03);
    port_table['h108] = rw("ADMIN_BASE_LO", "gate engine", '0, '1, RuleGateAdmin);
    port_table['h10C] = rw("ADMIN_BASE_HI", "gate engine", '0, '1, RuleGateAdmin);
    port_table['h110] = rw("ADMIN_CYCLE", "gate engine", '0, '1, RuleGateAdmin);
    port_table['h114] = rw("ADMIN_LEN", "gate engine", '0, 32'h0000_007F, RuleGateAdmin);
    port_table['h120] = ro("OPER_BASE_LO", "gate engine", '0, '1);
    port_table['h124] = ro("OPER_BASE_HI", "gate engine", '0, '1);
    port_table['h128] = ro("OPER_CYCLE", "gate engine", '0, '1);
    port_table['h12C] = ro("OPER_LEN", "gate engine", '0, 32'h0000_007F);
  endfunction

  // ===========================================================================
  // Stream pages
  // ===========================================================================

  function void build_stream();
    reg_t fwd_ctrl;

    stream_table['h00] = rw("KEY_DA_LO", "classifier", '0, '1, RuleStage);
    stream_table['h04] = rw("KEY_DA_HI", "classifier", '0, 32'h0FFF_FFFF, RuleStage);
    stream_table['h08] = rw("KEY_CTRL", "classifier", '0, 32'h0000_0001, RuleKeyCtrl);
    stream_table['h0C] = ro("KEY_STATUS", "classifier", '0, 32'h0000_000F, 1'b1, 32'h0000_000C);
    stream_table['h10] = rw("FWD_MASK", "classifier", '0, PortMask, RuleStage);

    // The tag mask is eight bits wide in both builds, and the bits of ports
    // that the small build lacks are left unchecked
    fwd_ctrl = rw("FWD_CTRL", "classifier", '0, 32'h80FF_0707, RuleFwdCtrl);
    fwd_ctrl.unsure = 32'h00FF_0000 & ~(PortMask << 16);
    stream_table['h14] = fwd_ctrl;

    stream_table['h20] = rw("WD_START_LO", "watchdog", '0, '1, RuleStage, 1'b0);
    stream_table['h24] = rw("WD_START_HI", "watchdog", '0, '1, RuleStage, 1'b0);
    stream_table['h28] = rw("WD_PERIOD", "watchdog", '0, '1, RuleStage, 1'b0);
    stream_table['h2C] = rw("WD_WINDOW", "watchdog", '0, '1, RuleStage, 1'b0);
    stream_table['h30] = rw("WD_CTRL_S", "watchdog", '0, 32'h0000_FF03, RuleWdCtrl);
    stream_table['h34] = ro("WD_STATUS", "watchdog", '0, 32'h0000_FF01);
    stream_table['h38] = rw("SEQ_CTRL", "sequence", '0, 32'hFFFF_003F, RuleSeqCtrl, 1'b0);
    stream_table['h3C] = ro("SEQ_STATUS", "sequence", '0, '1, 1'b0);
  endfunction

  // ===========================================================================
  // Counters
  // ===========================================================================

  function void build_counters();
    counter_table['h00] = counter("RX_FRAMES", "counters");
    counter_table['h04] = counter("RX_BYTES_LO", "counters");
    counter_table['h08] = counter("RX_BYTES_HI", "counters");
    counter_table['h10] = counter("DROP_FRAME_ERR", "counters");
    counter_table['h14] = counter("DROP_OVERFLOW", "counters");
    counter_table['h18] = counter("DROP_NO_DEST", "counters");
    counter_table['h20] = counter("TX_FRAMES", "counters");
    counter_table['h24] = counter("TX_BYTES_LO", "counters");
    counter_table['h28] = counter("TX_BYTES_HI", "counters");
    counter_table['h30] = counter("DROP_PORT_DOWN", "counters");
    for (int q = 0; q < Queues; q++)
      queue_drop_table[4*q] = counter($sformatf("DROP_QUEUE_FULL[%0d]", q), "counters");

    stream_counter_table['h00] = counter("WD_EARLY", "watchdog");
    stream_counter_table['h04] = counter("WD_ON_TIME", "watchdog");
    stream_counter_table['h08] = counter("WD_LATE", "watchdog");
    stream_counter_table['h0C] = counter("WD_MISSING", "watchdog");
    stream_counter_table['h10] = counter("DROP_WATCHDOG", "watchdog");
    stream_counter_table['h14] = counter("WD_NO_VERDICT", "watchdog");
    stream_counter_table['h20] = counter("SEQ_PASSED", "sequence");
    stream_counter_table['h24] = counter("SEQ_DUPLICATE", "sequence");
    stream_counter_table['h28] = counter("SEQ_OUT_OF_ORDER", "sequence");
    stream_counter_table['h2C] = counter("SEQ_ROGUE", "sequence");
    stream_counter_table['h30] = counter("SEQ_LOST", "sequence");
    stream_counter_table['h34] = counter("SEQ_RESETS", "sequence");
    stream_counter_table['h38] = counter("DROP_RECOVERY", "sequence");
  endfunction

  // ===========================================================================
  // Gate lists and event log entries, RAM without reset values
  // ===========================================================================

  function void build_gate_and_log();
    gate_table['h000] = rw("ADMIN_INTERVAL", "gate engine", '0, '1, RuleGateInterval, 1'b0);
    gate_table['h004] = rw("ADMIN_GATES", "gate engine", '0, 32'h0000_01FF, RuleGateBits, 1'b0);
    gate_table['h400] = ro("OPER_INTERVAL", "gate engine", '0, '1, 1'b0);
    gate_table['h404] = ro("OPER_GATES", "gate engine", '0, 32'h0000_01FF, 1'b0);

    log_table['h0] = ro("EVLOG_INFO", "watchdog", '0, 32'h8177_FFFF, 1'b0);
    log_table['h4] = ro("EVLOG_STAMP_LO", "watchdog", '0, '1, 1'b0);
    log_table['h8] = ro("EVLOG_STAMP_HI", "watchdog", '0, '1, 1'b0);
    log_table['hC] = ro("EVLOG_STAMP_FRAC", "watchdog", '0, 32'h0000_FFFF, 1'b0);
  endfunction

  // ===========================================================================
  // Decode
  // ===========================================================================

  static function reg_t unmapped(addr_t addr, string why);
    reg_t r;
    r.mapped = 1'b0;
    r.addr   = addr;
    r.name   = $sformatf("%s address %05h", why, addr);
    r.unit   = "map";
    return r;
  endfunction

  static function reg_t place(reg_t r, addr_t addr, string where, int index);
    r.addr  = addr;
    r.name  = $sformatf("%s %s %0d", r.name, where, index);
    r.index = index;
    return r;
  endfunction

  function reg_t decode(addr_t addr);
    int unsigned a = 32'(addr);
    int unsigned index;
    int unsigned offset;
    reg_t        r;

    if (a % 4 != 0) return unmapped(addr, "unaligned");

    if (a < GlobalSize) begin
      if (!global_table.exists(a)) return unmapped(addr, "unlisted");
      r      = global_table[a];
      r.addr = addr;
      return r;
    end

    if (a >= PortBase && a < StreamBase) begin
      index  = (a - PortBase) / PortStride;
      offset = (a - PortBase) % PortStride;
      if (index >= Ports || !port_table.exists(offset)) return unmapped(addr, "unlisted");
      return place(port_table[offset], addr, "port", index);
    end

    if (a >= StreamBase && a < GateBase) begin
      index  = (a - StreamBase) / StreamStride;
      offset = (a - StreamBase) % StreamStride;
      if (index >= Streams || !stream_table.exists(offset)) return unmapped(addr, "unlisted");
      return place(stream_table[offset], addr, "stream", index);
    end

    if (a >= GateBase && a < CounterBase) begin
      index  = (a - GateBase) / GateStride;
      offset = (a - GateBase) % GateStride;
      if (index >= Ports) return unmapped(addr, "unlisted");
      if (offset % 'h400 >= 8 * GateEntries) return unmapped(addr, "unlisted");
      r = place(gate_table[(offset & 'h400) | (offset & 'h4)], addr, "port", index);
      r.name = $sformatf("%s entry %0d", r.name, (offset % 'h400) / 8);
      return r;
    end

    if (a >= CounterBase && a < QueueDropBase) begin
      index  = (a - CounterBase) / CounterStride;
      offset = (a - CounterBase) % CounterStride;
      if (index >= Ports || !counter_table.exists(offset)) return unmapped(addr, "unlisted");
      return place(counter_table[offset], addr, "port", index);
    end

    if (a >= QueueDropBase && a < StreamCounterBase) begin
      index  = (a - QueueDropBase) / CounterStride;
      offset = (a - QueueDropBase) % CounterStride;
      if (index >= Ports || !queue_drop_table.exists(offset)) return unmapped(addr, "unlisted");
      return place(queue_drop_table[offset], addr, "port", index);
    end

    if (a >= StreamCounterBase && a < LogBase) begin
      index  = (a - StreamCounterBase) / StreamStride;
      offset = (a - StreamCounterBase) % StreamStride;
      if (index >= Streams || !stream_counter_table.exists(offset))
        return unmapped(addr, "unlisted");
      return place(stream_counter_table[offset], addr, "stream", index);
    end

    if (a >= LogBase && a < LogBase + LogEntries * 16)
      return place(log_table[a % 16], addr, "entry", (a - LogBase) / 16);

    return unmapped(addr, "unlisted");
  endfunction

  function bit mapped(addr_t addr);
    reg_t r = decode(addr);
    return r.mapped;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  // The core reset returns every register to its reset value
  function void reset();
    value.delete();
    compare.delete();
    slack.delete();
    staged.delete();
    staged_compare.delete();
    key_of.delete();
    key_owner.delete();
    gate_pending.delete();
    gate_active.delete();
    interval_written.delete();
  endfunction

  function void touch(addr_t addr);
    reg_t r;
    if (value.exists(addr)) return;
    r = decode(addr);
    value[addr]   = r.reset_known ? r.reset : '0;
    compare[addr] = (r.reset_known ? '1 : ~r.readable) & ~r.unsure;
    slack[addr]   = 0;
  endfunction

  function bit [31:0] get(addr_t addr);
    touch(addr);
    return value[addr];
  endfunction

  // Every bit with a defined value is predicted
  function bit known(addr_t addr);
    reg_t r = decode(addr);
    touch(addr);
    return (compare[addr] | r.unsure) == '1;
  endfunction

  // A value the test knows from its own stimulus
  function void set(addr_t addr, bit [31:0] data, bit [31:0] mask = '1);
    touch(addr);
    value[addr]   = data;
    compare[addr] = mask;
    slack[addr]   = 0;
  endfunction

  // Bits that may change by themselves are no longer compared
  function void release_bits(addr_t addr, bit [31:0] mask);
    touch(addr);
    compare[addr] &= ~mask;
  endfunction

  function void count(addr_t addr, int unsigned increase, int unsigned extra = 0);
    touch(addr);
    value[addr] += increase;
    slack[addr] += extra;
  endfunction

  function void set_irq(int bit_index);
    touch(IrqStatus);
    value[IrqStatus][bit_index] = 1'b1;
  endfunction

  // ===========================================================================
  // Accesses
  // ===========================================================================

  function void expect_read(addr_t addr, output bit [1:0] resp, output bit [31:0] data,
                            output bit [31:0] mask, output int unsigned range);
    reg_t r = decode(addr);
    if (!r.mapped) begin
      resp  = SlvErr;
      data  = '0;
      mask  = '0;
      range = 0;
      return;
    end
    touch(addr);
    resp  = Okay;
    data  = value[addr];
    mask  = compare[addr];
    // Staged words read back the value last written, committed or not,
    // except FWD_MASK, which reads the mask in effect
    if (staged.exists(addr) && !(32'(addr) >= 'h20000 && 32'(addr) < 'h40000 &&
                                 (32'(addr) % 'h40) == 'h10)) begin
      data = staged[addr];
      mask = staged_compare[addr];
    end
    range = slack[addr];
  endfunction

  function bit [1:0] write(addr_t addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    reg_t r = decode(addr);
    if (!r.mapped || strb != 4'hF) return SlvErr;
    touch(addr);
    // Read-only registers ignore writes, answering OKAY in the global page
    // and among the gate registers and SLVERR elsewhere
    if (r.access == Ro) return ro_write_okay(addr) ? Okay : SlvErr;

    // The administrative settings and list are refused while a change is pending
    if (r.rule inside {RuleGateAdmin, RuleGateInterval, RuleGateBits} &&
        gate_pending.exists(r.index))
      return SlvErr;

    case (r.rule)
      RuleW1c: value[addr] &= ~(data & r.writable);
      RuleAlarm: if (data[0]) value[addr] = '0;
      RuleFrameLen: write_frame_len(addr, data);
      RuleStage: begin
        staged[addr]         = data & r.writable;
        staged_compare[addr] = ~r.unsure;
      end
      RuleKeyCtrl: commit_key(r, data);
      RuleFwdCtrl: begin
        commit(addr - 'h04);
        store(r, data);
      end
      RuleWdCtrl: commit_watchdog(r, data);
      RuleGateCtrl: return gate_request(r, data);
      RuleGateInterval: begin
        // Left unchecked until the entry's second word is written
        value[addr]            = data;
        compare[addr]          = '0;
        interval_written[addr] = 1'b1;
      end
      RuleGateBits: begin
        store(r, data);
        if (interval_written.exists(addr - 4)) begin
          compare[addr-4] = '1;
          interval_written.delete(addr - 4);
        end
      end
      // A history length above 32 is stored as 32
      RuleSeqCtrl: store(r, (data[5:0] > 6'd32) ? {data[31:6], 6'd32} : data);
      default: store(r, data);
    endcase
    return Okay;
  endfunction

  function bit ro_write_okay(addr_t addr);
    int unsigned a = 32'(addr);
    if (a < 'h100) return 1'b1;
    if (a >= 'h10000 && a < 'h20000 && (a % 'h400) >= 'h100) return 1'b1;
    if (a >= 'h40000 && a < 'h50000) return 1'b1;
    return 1'b0;
  endfunction

  function void store(reg_t r, bit [31:0] data);
    value[r.addr]   = data & r.writable;
    compare[r.addr] = ~r.unsure;
  endfunction

  function void commit(addr_t addr);
    touch(addr);
    if (!staged.exists(addr)) return;
    value[addr]   = staged[addr];
    compare[addr] = staged_compare[addr];
    staged.delete(addr);
    staged_compare.delete(addr);
  endfunction

  // A value outside 64 to 2040 is stored as the nearer limit. Whether the
  // limit applies to the written word or to bits 11:0 is left open, and a
  // value where the two differ is not checked.
  static function bit [31:0] clamp_length(bit [31:0] data);
    if (data < 64) return 32'd64;
    if (data > 2040) return 32'd2040;
    return data;
  endfunction

  function void write_frame_len(addr_t addr, bit [31:0] data);
    value[addr]   = clamp_length(data);
    compare[addr] = '1;
    if (clamp_length(data) != clamp_length(32'(data[11:0]))) begin
      compare[addr] = 32'hFFFF_F000;
      open_writes++;
    end
  endfunction

  // KEY_CTRL commits the key words and installs or removes the key
  function void commit_key(reg_t r, bit [31:0] data);
    addr_t     base = r.addr - 'h08;
    addr_t     status = base + 'h0C;
    int        stream = r.index;
    bit [59:0] key;

    commit(base);
    commit(base + 'h04);
    store(r, data);
    touch(status);
    if (key_of.exists(stream)) begin
      key_owner.delete(key_of[stream]);
      key_of.delete(stream);
    end

    if (!data[0]) begin
      value[status]   = '0;
      compare[status] = 32'hFFFF_FFF3;
      return;
    end

    key = {value[base+'h04][27:0], value[base]};
    if (key_owner.exists(key)) begin
      // Refused for no room, and what the key words read back is left open
      value[status]   = 32'h2;
      compare[status] = 32'hFFFF_FFF3;
      value[IrqStatus][IrqBitInstall] = 1'b1;
      compare[base]        = '0;
      compare[base+'h04]   = 32'hF000_0000;
      open_writes++;
    end else begin
      key_owner[key]  = stream;
      key_of[stream]  = key;
      value[status]   = 32'h1;
      compare[status] = 32'hFFFF_FFF3;
    end
  endfunction

  static function bit watchdog_range(bit [31:0] period, bit [31:0] window);
    return period >= 1024 && period <= 32'h8000_0000 && window >= 1 && window < period;
  endfunction

  // WD_CTRL_S commits the four words before it and arms the stream
  function void commit_watchdog(reg_t r, bit [31:0] data);
    addr_t     base = r.addr - 'h30;
    addr_t     period = base + 'h28;
    addr_t     window = base + 'h2C;
    addr_t     status = base + 'h34;
    bit [31:0] stored = data & r.writable;
    bit [31:0] mask = '1;

    for (int offset = 'h20; offset < 'h30; offset += 4) commit(base + offset);
    touch(status);
    if (stored[0]) begin
      if (!known(period) || !known(window)) mask[0] = 1'b0;
      else if (!watchdog_range(value[period], value[window])) stored[0] = 1'b0;
    end
    value[r.addr]   = stored;
    compare[r.addr] = mask;

    // Armed when enabled. The miss count, and the armed bit of a disabled
    // stream are not given
    value[status]   = {31'h0, stored[0]};
    compare[status] = 32'hFFFF_00FE | {31'h0, stored[0] & mask[0]};
  endfunction

  // A change request is refused with ADMIN_CYCLE or ADMIN_LEN out of range
  // and with the engine disabled, and has no effect while a change is
  // pending. Clearing the enable cancels a pending change and opens every gate.
  function bit [1:0] gate_request(reg_t r, bit [31:0] data);
    addr_t     base = r.addr - 'h100;
    int        port = r.index;
    bit [31:0] cycle = get(base + 'h110);
    bit [31:0] length = get(base + 'h114);
    bit        enabled = value[r.addr][0];

    if (data[1]) begin
      if (cycle < 1024 || cycle > 32'h8000_0000 || length < 1 || length > GateEntries)
        return SlvErr;
      if (!data[0] && !enabled) return SlvErr;
      if (gate_pending.exists(port) && data[0]) return Okay;
      gate_pending[port] = 1'b1;
      value[r.addr]      = 32'h3;
      compare[r.addr]    = ~32'h2;
      release_bits(base + 'h104, 32'h01FF_3F03);
      for (int offset = 'h120; offset < 'h130; offset += 4) release_bits(base + offset, '1);

      // Whether "disabled" means before or after this write is not given
      if (data[0] != enabled) begin
        compare[r.addr] = '0;
        open_writes++;
        return Either;
      end
      return Okay;
    end

    value[r.addr] = {30'h0, 1'(gate_pending.exists(port)), data[0]};
    if (!data[0]) begin
      gate_pending.delete(port);
      gate_active.delete(port);
      value[r.addr]   = '0;
      compare[r.addr] = '1;
      set(base + 'h104, 32'h00FF_0000, ~32'h0000_3F00);
    end else if (!gate_pending.exists(port) && !gate_active.exists(port)) begin
      set(base + 'h104, 32'h00FF_0000, ~32'h0000_3F00);
    end
    return Okay;
  endfunction

  // The test saw a change take effect. The list is active, and its entry and
  // gates follow the time
  function void gate_settled(int port);
    addr_t base = port_address(port, 0);
    gate_pending.delete(port);
    gate_active[port] = 1'b1;
    set(base + 'h100, 32'h1);
    set(base + 'h104, 32'h1, 32'hFE00_C0FF);
  endfunction

  // ===========================================================================
  // Address lists
  // ===========================================================================

  // Every listed register, with the streams, gate entries and log entries given
  function void listed(ref addr_t list[$], input int streams[$], input int entries[$],
                       input int log_entries[$]);
    list.delete();
    foreach (global_table[offset]) list.push_back(addr_t'(offset));
    for (int p = 0; p < Ports; p++)
      foreach (port_table[offset]) list.push_back(port_address(p, offset));
    foreach (streams[i])
      foreach (stream_table[offset]) list.push_back(stream_address(streams[i], offset));
    for (int p = 0; p < Ports; p++)
      foreach (entries[i])
        foreach (gate_table[offset])
          list.push_back(gate_address(p, 0) + addr_t'(offset + 8 * entries[i]));
    for (int p = 0; p < Ports; p++) begin
      foreach (counter_table[offset]) list.push_back(counter_address(p, offset));
      foreach (queue_drop_table[offset]) list.push_back(queue_drop_address(p, offset / 4));
    end
    foreach (streams[i])
      foreach (stream_counter_table[offset])
        list.push_back(stream_counter_address(streams[i], offset));
    foreach (log_entries[i])
      foreach (log_table[offset]) list.push_back(log_address(log_entries[i]) + addr_t'(offset));
  endfunction
endclass
