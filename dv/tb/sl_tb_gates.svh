// =============================================================================
// sl_tb_gates.svh: gate control lists and hold of the egress ports
// =============================================================================

class sl_tb_gate_list;
  bit  enable;
  real from;
  real base;
  real cycle;
  int  length;
  real interval[GateEntries];
  bit [7:0] gates[GateEntries];
  bit  hold[GateEntries];
endclass

class sl_tb_gates;
  localparam real ChangeDelay = 512.0;

  sl_tb_time      clock_model;

  // Administrative words and the operational lists in order of effect
  bit [31:0]      admin_base_lo[NumPorts];
  bit [31:0]      admin_base_hi[NumPorts];
  bit [31:0]      admin_cycle[NumPorts];
  bit [31:0]      admin_len[NumPorts];
  bit [31:0]      admin_interval[NumPorts][GateEntries];
  bit [8:0]       admin_bits[NumPorts][GateEntries];
  sl_tb_gate_list oper[NumPorts][$];
  longint         latency_comp[NumPorts];
  longint         hold_advance[NumPorts];
  bit             scheduled[NumPorts];

  function new(sl_tb_time clock_model);
    this.clock_model = clock_model;
    core_reset();
  endfunction

  function void core_reset();
    for (int p = 0; p < NumPorts; p++) begin
      admin_base_lo[p] = '0;
      admin_base_hi[p] = '0;
      admin_cycle[p]   = '0;
      admin_len[p]     = '0;
      latency_comp[p]  = 0;
      hold_advance[p]  = 0;
      scheduled[p]     = 1'b0;
      oper[p].delete();
      for (int e = 0; e < GateEntries; e++) begin
        admin_interval[p][e] = '0;
        admin_bits[p][e]     = '0;
      end
    end
  endfunction

  function void write(bit [19:0] addr, bit [31:0] data);
    int port;
    int offset;
    if (addr >= 20'h1_0000 && addr < 20'h1_0000 + NumPorts * 20'h400) begin
      port   = (addr - 20'h1_0000) / 20'h400;
      offset = (addr - 20'h1_0000) % 20'h400;
      case (offset)
        PortLatencyComp: latency_comp[port] = data;
        PortHoldAdvance: hold_advance[port] = data;
        PortAdminBaseLo: admin_base_lo[port] = data;
        PortAdminBaseHi: admin_base_hi[port] = data;
        PortAdminCycle:  admin_cycle[port] = data;
        PortAdminLen:    admin_len[port] = data;
        PortGateCtrl:    control(port, data);
        default: ;
      endcase
    end else if (addr >= 20'h4_0000 && addr < 20'h4_0000 + NumPorts * 20'h800) begin
      port   = (addr - 20'h4_0000) / 20'h800;
      offset = (addr - 20'h4_0000) % 20'h800;
      if (offset < 20'h400) begin
        if (offset % 8 == 0) admin_interval[port][offset/8] = data;
        else admin_bits[port][offset/8] = data[8:0];
      end
    end
  endfunction

  // A change takes effect at the first cycle start of the administrative
  // list at or after the later of its base and 512 ns after the request
  function void control(int port, bit [31:0] data);
    sl_tb_gate_list list;
    real            now = clock_model.now();
    if (!data[1]) begin
      if (!data[0]) begin
        list        = new();
        list.enable = 1'b0;
        list.from   = now;
        oper[port].push_back(list);
        scheduled[port] = 1'b0;
      end
      return;
    end
    list        = new();
    list.enable = data[0];
    list.base   = real'({admin_base_hi[port], admin_base_lo[port]});
    list.cycle  = real'(admin_cycle[port]);
    list.length = admin_len[port];
    for (int e = 0; e < GateEntries; e++) begin
      list.interval[e] = real'(admin_interval[port][e]);
      list.gates[e]    = admin_bits[port][e][7:0];
      list.hold[e]     = admin_bits[port][e][8];
    end
    list.from = list.base;
    if (list.cycle > 0.0 && list.from < now + ChangeDelay)
      list.from = list.base + $ceil((now + ChangeDelay - list.base) / list.cycle) * list.cycle;
    oper[port].push_back(list);
    scheduled[port] = data[0];
  endfunction

  function sl_tb_gate_list list_at(int port, real t);
    for (int i = oper[port].size() - 1; i >= 0; i--)
      if (oper[port][i].from <= t) return oper[port][i];
    return null;
  endfunction

  // Entry in force at time t, with its start and end. Past the last entry
  // the last one holds until the cycle ends.
  function int entry_at(int port, real t, output real entry_start, output real entry_end);
    sl_tb_gate_list list = list_at(port, t);
    real            cycle_start;
    real            at;
    if (list == null || !list.enable || list.cycle <= 0.0) begin
      entry_start = -1.0e18;
      entry_end   = 1.0e18;
      return -1;
    end
    cycle_start = list.base + $floor((t - list.base) / list.cycle) * list.cycle;
    at = cycle_start;
    for (int e = 0; e < list.length; e++) begin
      real next = at + list.interval[e];
      if (e == list.length - 1 || next > cycle_start + list.cycle) next = cycle_start + list.cycle;
      if (t < next) begin
        entry_start = at;
        entry_end   = next;
        return e;
      end
      at = next;
    end
    entry_start = at;
    entry_end   = cycle_start + list.cycle;
    return list.length - 1;
  endfunction

  function bit [7:0] gates_at(int port, real t);
    real            from;
    real            to;
    int             e = entry_at(port, t, from, to);
    sl_tb_gate_list list = list_at(port, t);
    if (e < 0) return 8'hFF;
    return list.gates[e];
  endfunction

  function bit open_at(int port, int queue, real t);
    bit [7:0] gates = gates_at(port, t);
    return gates[queue];
  endfunction

  // Hold rises HOLD_ADVANCE ahead of an entry with its hold bit and falls
  // when an entry without it begins
  function bit hold_at(int port, real t);
    real            from;
    real            to;
    int             e = entry_at(port, t, from, to);
    sl_tb_gate_list list = list_at(port, t);
    int             next;
    if (e < 0) return 1'b0;
    if (list.hold[e]) return 1'b1;
    next = entry_at(port, t + hold_advance[port], from, to);
    return next >= 0 && list.hold[next] && from > t;
  endfunction

  // Start of the next interval in which the gate of queue q is open, from t
  function real next_open(int port, int queue, real t, output real close);
    real from;
    real to;
    real at = t;
    for (int i = 0; i < 4 * GateEntries; i++) begin
      int e = entry_at(port, at, from, to);
      if (e < 0) begin
        close = 1.0e18;
        return t;
      end
      if (open_at(port, queue, at)) begin
        close = to;
        while (open_at(port, queue, close) && close < at + 1.0e9) begin
          real next_from;
          real next_to;
          void'(entry_at(port, close, next_from, next_to));
          close = next_to;
        end
        return at;
      end
      at = to;
    end
    close = -1.0;
    return -1.0;
  endfunction
endclass
