// =============================================================================
// sl_tb_time.svh: time-sync model driving ptp_time_i
// =============================================================================

class sl_tb_time;
  localparam real     CycleNs = 2.5;
  // A rate change above this is measured over 8 core cycles
  localparam real     FastRateNs = 1.0 / 4096.0;
  localparam real     FracPerNs = 65536.0;
  localparam realtime LockNs = 20000.0;
  localparam realtime Forever = 1.0e15;

  virtual sl_tb_time_if vif;

  // True time in segments: from seg_sim[i] on it is seg_value[i] plus
  // seg_slope[i] ns for every ns of simulation
  realtime     seg_sim[$];
  real         seg_value[$];
  real         seg_slope[$];

  // Servo requests, applied at the next core edge
  real         rate;
  real         rate_request;
  bit          rate_pending;
  real         step_request;
  bit          step_pending;
  real         slew_per_cycle;
  int          slew_left;
  bit          slew_pending;
  int          slew_request_cycles;
  real         slew_request_ns;
  bit          valid = 1'b1;
  bit          started;

  // Steps as applied: the edge after which the new value is presented, and
  // the size. Rate changes and slews are kept apart.
  realtime     step_at[$];
  real         step_size[$];
  real         step_before[$];
  realtime     slope_changes[$];
  real         slope_jumps[$];

  // Lock: stamps are surely unlocked in [from, release) and may be unlocked
  // until release + LockNs
  realtime     unlock_from[NumPorts][$];
  realtime     unlock_release[NumPorts][$];
  bit          core_in_reset;
  bit          valid_low;
  bit          port_held[NumPorts];

  function new(virtual sl_tb_time_if vif);
    this.vif = vif;
  endfunction

  // ===========================================================================
  // True time
  // ===========================================================================

  function real slope_now();
    return 1.0 + rate + (slew_left > 0 ? slew_per_cycle / CycleNs : 0.0);
  endfunction

  // Time at any simulation instant, the segments extended both ways
  function real at(realtime t);
    for (int i = seg_sim.size() - 1; i >= 0; i--)
      if (seg_sim[i] <= t || i == 0) return seg_value[i] + (t - seg_sim[i]) * seg_slope[i];
    return 0.0;
  endfunction

  function real now();
    return at($realtime);
  endfunction

  // Simulation instant at which the time reaches value, on the last segment
  function realtime when(real value);
    int last = seg_sim.size() - 1;
    return seg_sim[last] + (value - seg_value[last]) / seg_slope[last];
  endfunction

  static function sl_time_t encode(real ns);
    sl_time_t   value;
    longint     whole = longint'($floor(ns));
    longint     frac = longint'((ns - whole) * FracPerNs + 0.5);
    if (frac >= 65536) begin
      whole++;
      frac -= 65536;
    end
    value.ns   = 64'(whole);
    value.frac = 16'(frac);
    return value;
  endfunction

  static function real decode(sl_time_t value);
    return real'(value.ns) + real'(value.frac) / FracPerNs;
  endfunction

  function void add_segment(realtime from, real value, real slope);
    seg_sim.push_back(from);
    seg_value.push_back(value);
    seg_slope.push_back(slope);
  endfunction

  // ===========================================================================
  // Servo requests
  // ===========================================================================

  function void step(real delta);
    step_request = delta;
    step_pending = 1'b1;
  endfunction

  function void set_rate(real offset);
    rate_request = offset;
    rate_pending = 1'b1;
  endfunction

  function void slew(real ns_per_cycle, int cycles);
    slew_request_ns     = ns_per_cycle;
    slew_request_cycles = cycles;
    slew_pending        = 1'b1;
  endfunction

  function void set_valid(bit value);
    valid     = value;
    valid_low = !value;
    for (int p = 0; p < NumPorts; p++) update_lock(p);
  endfunction

  // ===========================================================================
  // Lock
  // ===========================================================================

  // A replica is unlocked while its port or the core is in reset or the time
  // is not valid, and may stay so for LockNs after the last of them ends
  function void update_lock(int port);
    bit down = port_held[port] || core_in_reset || valid_low;
    bit open = unlock_release[port].size() > 0 && unlock_release[port][$] == Forever;
    if (down && !open) begin
      unlock_from[port].push_back($realtime);
      unlock_release[port].push_back(Forever);
    end else if (!down && open) begin
      unlock_release[port][$] = $realtime;
    end
  endfunction

  function void port_reset(int port, bit asserted);
    port_held[port] = asserted;
    update_lock(port);
  endfunction

  // 0 surely unlocked, 1 possibly unlocked, 2 locked
  function int lock_state(int port, realtime t);
    int state = 2;
    for (int i = 0; i < unlock_from[port].size(); i++) begin
      if (t < unlock_from[port][i]) continue;
      if (t < unlock_release[port][i]) return 0;
      if (t < unlock_release[port][i] + LockNs) state = 1;
    end
    return state;
  endfunction

  // Earliest simulation time from which every port is surely locked
  function realtime locked_from();
    realtime latest = 0.0;
    for (int p = 0; p < NumPorts; p++)
      foreach (unlock_release[p][i])
        if (unlock_release[p][i] + LockNs > latest) latest = unlock_release[p][i] + LockNs;
    return latest;
  endfunction

  // ===========================================================================
  // Drive
  // ===========================================================================

  task run();
    vif.ptp_time_valid <= 1'b0;
    forever begin
      @(posedge vif.clk);
      on_edge();
    end
  endtask

  // The value presented after an edge is the time of that edge. Requests
  // take effect at the edge that follows them.
  function void on_edge();
    realtime now = $realtime;
    bit      change = 1'b0;
    real     value;

    // Core reset counts as a loss of lock for every port
    if ((vif.rst_n !== 1'b1) != core_in_reset) begin
      core_in_reset = vif.rst_n !== 1'b1;
      for (int p = 0; p < NumPorts; p++) update_lock(p);
    end

    if (!started) begin
      started = 1'b1;
      add_segment(now, real'($urandom()), slope_now());
    end else begin
      value = at(now);
      if (step_pending) begin
        step_pending = 1'b0;
        step_at.push_back(now);
        step_size.push_back(step_request);
        step_before.push_back(value);
        value += step_request;
        change = 1'b1;
      end
      if (rate_pending) begin
        rate_pending = 1'b0;
        rate         = rate_request;
        change       = 1'b1;
      end
      if (slew_pending) begin
        slew_pending   = 1'b0;
        slew_per_cycle = slew_request_ns;
        slew_left      = slew_request_cycles + 1;
        change         = 1'b1;
      end
      if (slew_left > 0 && --slew_left == 0) change = 1'b1;
      if (change) begin
        real previous = seg_slope[$];
        add_segment(now, value, slope_now());
        if (!step_at.size() || step_at[$] != now) begin
          slope_changes.push_back(now);
          slope_jumps.push_back((slope_now() - previous) * CycleNs);
        end
      end
    end

    vif.ptp_time       <= encode(at(now));
    vif.ptp_time_valid <= valid;
  endfunction

  // True when the rate changed by more than FastRateNs per cycle within
  // [t - ahead, t + after]
  function bit fast_change_near(realtime t, realtime ahead, realtime after);
    foreach (slope_changes[i])
      if (slope_changes[i] >= t - ahead && slope_changes[i] <= t + after &&
          (slope_jumps[i] > FastRateNs || -slope_jumps[i] > FastRateNs)) return 1'b1;
    return 1'b0;
  endfunction
endclass
