// =============================================================================
// sl_tb_gates.svh: gate control lists and hold of the egress ports
// =============================================================================

class sl_tb_gate_list;
  bit       enable;
  bit       change;
  real      from;
  realtime  from_sim;
  realtime  request_sim;
  real      base;
  real      cycle;
  int       length;
  real      interval[GateEntries];
  bit [7:0] gates[GateEntries];
  bit       hold[GateEntries];
endclass

// Gates and hold that the engine keeps from a time step until its list
// restarts
class sl_tb_gate_freeze;
  realtime  from_sim;
  real      restart;
  realtime  restart_sim;
  bit       restart_known;
  bit [7:0] gates;
  bit       hold;
endclass

class sl_tb_gates;
  localparam real ChangeDelay = 512.0;
  localparam real RestartDelay = 512.0;
  // A step is detected within a few core cycles, taken here as up to ten
  localparam real DetectNs = 25.0;
  // A change stays pending until the new list is copied back, about 70 core
  // cycles after it took effect
  localparam real CopyBackNs = 250.0;
  // Wire bytes of the fit: max(length, 54) + 30
  localparam int  FitFloor = 54;
  localparam int  FitExtra = 30;

  sl_tb_time        clock_model;

  // Administrative words and the operational lists in order of effect
  bit [31:0]        admin_base_lo[NumPorts];
  bit [31:0]        admin_base_hi[NumPorts];
  bit [31:0]        admin_cycle[NumPorts];
  bit [31:0]        admin_len[NumPorts];
  bit [31:0]        admin_interval[NumPorts][GateEntries];
  bit [8:0]         admin_bits[NumPorts][GateEntries];
  sl_tb_gate_list   oper[NumPorts][$];
  longint           latency_comp[NumPorts];
  longint           hold_advance[NumPorts];
  bit               scheduled[NumPorts];

  // Time steps seen, and the freezes they caused
  sl_tb_gate_freeze freezes[NumPorts][$];
  int               steps_seen;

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
      freezes[p].delete();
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
    sync_steps();
    if (!data[1]) begin
      if (!data[0]) begin
        list             = new();
        list.enable      = 1'b0;
        list.from        = now;
        list.from_sim    = $realtime;
        list.request_sim = $realtime;
        oper[port].push_back(list);
        scheduled[port] = 1'b0;
      end
      return;
    end
    list             = new();
    list.enable      = data[0];
    list.change      = 1'b1;
    list.request_sim = $realtime;
    list.base        = real'({admin_base_hi[port], admin_base_lo[port]});
    list.cycle       = real'(admin_cycle[port]);
    list.length      = admin_len[port];
    for (int e = 0; e < GateEntries; e++) begin
      list.interval[e] = real'(admin_interval[port][e]);
      list.gates[e]    = admin_bits[port][e][7:0];
      list.hold[e]     = admin_bits[port][e][8];
    end
    list.from = list.base;
    if (list.cycle > 0.0 && list.from < now + ChangeDelay)
      list.from = list.base + $ceil((now + ChangeDelay - list.base) / list.cycle) * list.cycle;
    list.from_sim = clock_model.when(list.from);
    oper[port].push_back(list);
    scheduled[port] = data[0];
  endfunction

  // ===========================================================================
  // Entries by core time
  // ===========================================================================

  function bit running(sl_tb_gate_list list);
    return list != null && list.enable && list.cycle > 0.0 && list.length > 0;
  endfunction

  // Entry of a running list at time t, with its start and end. Past the last
  // entry the last one holds until the cycle ends.
  function int entry_in(sl_tb_gate_list list, real t, output real entry_start,
                        output real entry_end);
    real cycle_start = list.base + $floor((t - list.base) / list.cycle) * list.cycle;
    real at = cycle_start;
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

  // First cycle start of a list at or after time t
  function real cycle_start_from(sl_tb_gate_list list, real t);
    return list.base + $ceil((t - list.base) / list.cycle) * list.cycle;
  endfunction

  // Hold rises HOLD_ADVANCE ahead of an entry with its hold bit and falls
  // when an entry without it begins
  function bit hold_in(int port, sl_tb_gate_list list, real t);
    real from;
    real to;
    int  e = entry_in(list, t, from, to);
    int  next;
    if (list.hold[e]) return 1'b1;
    next = entry_in(list, t + hold_advance[port], from, to);
    return list.hold[next] && from > t;
  endfunction

  // Time at which the gate of a queue, open at t, really closes: the end of
  // its open span, across entries and cycle ends
  function real close_in(sl_tb_gate_list list, int queue, real t);
    real at = t;
    real from;
    real to;
    for (int i = 0; i <= 2 * GateEntries + 2; i++) begin
      int e = entry_in(list, at, from, to);
      if (!list.gates[e][queue]) return at;
      at = to;
    end
    return 1.0e18;
  endfunction

  // ===========================================================================
  // Entries by core time, lists in order of their start
  // ===========================================================================

  function sl_tb_gate_list list_at(int port, real t);
    for (int i = oper[port].size() - 1; i >= 0; i--)
      if (oper[port][i].from <= t) return oper[port][i];
    return null;
  endfunction

  function int entry_at(int port, real t, output real entry_start, output real entry_end);
    sl_tb_gate_list list = list_at(port, t);
    if (!running(list)) begin
      entry_start = -1.0e18;
      entry_end   = 1.0e18;
      return -1;
    end
    return entry_in(list, t, entry_start, entry_end);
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

  function bit hold_at(int port, real t);
    sl_tb_gate_list list = list_at(port, t);
    if (!running(list)) return 1'b0;
    return hold_in(port, list, t);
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

  // ===========================================================================
  // Gates and hold by simulation time, across time steps
  // ===========================================================================

  // When core time jumps so that the running entry ended more than one cycle
  // ago or ends more than one cycle ahead, the engine keeps its gates and
  // hold and restarts the list at the first cycle start at or after the time
  // of detection plus 512 ns. A step is not detected while a change is
  // pending. Smaller steps are followed from the new time, which is exact
  // only once the entries have caught up.
  function void sync_steps();
    while (steps_seen < clock_model.step_at.size()) begin
      realtime at = clock_model.step_at[steps_seen];
      real     prior = clock_model.step_before[steps_seen];
      real     after = prior + clock_model.step_size[steps_seen];
      steps_seen++;
      for (int p = 0; p < NumPorts; p++) step_port(p, at, prior, after);
    end
  endfunction

  function void step_port(int port, realtime at, real prior, real after);
    sl_tb_gate_list   list = list_sim(port, at - 0.001);
    sl_tb_gate_freeze freeze;
    real              from;
    real              to;
    real              first;
    real              last;
    int               e;
    if (!running(list) || change_pending(port, at) || freeze_at(port, at) != null) return;
    e = entry_in(list, prior, from, to);
    if (to >= after - list.cycle && to <= after + list.cycle) return;
    freeze               = new();
    freeze.from_sim      = at;
    freeze.gates         = list.gates[e];
    freeze.hold          = hold_in(port, list, prior);
    first                = cycle_start_from(list, after + RestartDelay);
    last                 = cycle_start_from(list, after + RestartDelay + DetectNs);
    freeze.restart       = first;
    freeze.restart_known = first == last;
    freeze.restart_sim   = at + (first - after) / slope_after(at);
    freezes[port].push_back(freeze);
  endfunction

  function real slope_after(realtime at);
    for (int i = clock_model.seg_sim.size() - 1; i >= 0; i--)
      if (clock_model.seg_sim[i] <= at) return clock_model.seg_slope[i];
    return 1.0;
  endfunction

  function bit change_pending(int port, realtime t);
    foreach (oper[port][i])
      if (oper[port][i].change && oper[port][i].request_sim <= t &&
          t < oper[port][i].from_sim + CopyBackNs) return 1'b1;
    return 1'b0;
  endfunction

  function sl_tb_gate_list list_sim(int port, realtime t);
    for (int i = oper[port].size() - 1; i >= 0; i--)
      if (oper[port][i].from_sim <= t) return oper[port][i];
    return null;
  endfunction

  function sl_tb_gate_freeze freeze_at(int port, realtime t);
    sync_steps();
    foreach (freezes[port][i])
      if (t >= freezes[port][i].from_sim && t < freezes[port][i].restart_sim)
        return freezes[port][i];
    return null;
  endfunction

  function bit [7:0] gates_sim(int port, realtime t);
    sl_tb_gate_freeze freeze = freeze_at(port, t);
    sl_tb_gate_list   list = list_sim(port, t);
    real              from;
    real              to;
    if (freeze != null) return freeze.gates;
    if (!running(list)) return 8'hFF;
    return list.gates[entry_in(list, clock_model.at(t), from, to)];
  endfunction

  function bit hold_sim(int port, realtime t);
    sl_tb_gate_freeze freeze = freeze_at(port, t);
    sl_tb_gate_list   list = list_sim(port, t);
    if (freeze != null) return freeze.hold;
    if (!running(list)) return 1'b0;
    return hold_in(port, list, clock_model.at(t));
  endfunction

  // ===========================================================================
  // Eligibility of a queue's head frame
  // ===========================================================================

  static function int fit_bytes(int stored_len);
    return (stored_len > FitFloor ? stored_len : FitFloor) + FitExtra;
  endfunction

  // An express head frame fits when 4 x bytes <= 5 x (close - T -
  // LATENCY_COMP), with T the core time in whole ns and close the time at
  // which its gate really closes. A preemptable head needs its gate open.
  function bit eligible_sim(int port, int queue, int stored_len, bit express, realtime t);
    sl_tb_gate_list list = list_sim(port, t);
    bit [7:0]       gates = gates_sim(port, t);
    real            now = clock_model.at(t);
    real            close;
    if (!gates[queue]) return 1'b0;
    if (!express || !running(list) || freeze_at(port, t) != null) return 1'b1;
    close = close_in(list, queue, now);
    return 4.0 * fit_bytes(stored_len) <= 5.0 * (close - $floor(now) - real'(latency_comp[port]));
  endfunction

  // First instant at or after from, in steps of 1 ns, at which the head frame
  // is eligible, or -1 when there is none up to limit
  function realtime first_eligible(int port, int queue, int stored_len, bit express,
                                   realtime from, realtime limit);
    for (realtime t = from; t <= limit; t += 1.0)
      if (eligible_sim(port, queue, stored_len, express, t)) return t;
    return -1.0;
  endfunction

  // Last instant at or before upto, in steps of 1 ns, at which the head frame
  // is eligible, or -1 when there is none down to from
  function realtime last_eligible(int port, int queue, int stored_len, bit express,
                                  realtime from, realtime upto);
    for (realtime t = upto; t >= from; t -= 1.0)
      if (eligible_sim(port, queue, stored_len, express, t)) return t;
    return -1.0;
  endfunction
endclass
