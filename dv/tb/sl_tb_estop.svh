// =============================================================================
// sl_tb_estop.svh: emergency-stop delivery model and checks
// =============================================================================

class sl_tb_stop;
  int unsigned  id;
  sl_tb_frame   frame;
  bit           injected;
  int           stream;
  int           ingress = -1;
  realtime      t_decided;
  sl_tb_bytes_t data;
  bit           bad_end;
  bit           may_cut;
  bit           too_long;
  bit           must[NumPorts];
  bit           may[NumPorts];
  bit           seen[NumPorts];
  bit           cut_seen[NumPorts];
  realtime      t_out[NumPorts];
  int           reason_seen = -1;

  // First DA byte on the receive line
  function realtime t_in();
    return frame != null ? frame.t_first_byte : t_decided;
  endfunction

  function string describe();
    if (injected) return $sformatf("injected stop of stream %0d", stream);
    return $sformatf("stop %0d (port %0d, %0d bytes)", id, ingress, frame.len);
  endfunction
endclass

class sl_tb_estop;
  localparam real IdleBound = 100.0;
  localparam real TieNs = 20.0;
  // Payload limit from the DA, 260 bytes on the wire
  localparam int  LengthLimit = 256;

  sl_tb_xgmii_monitor monitors[NumPorts];
  sl_tb_stop          stops[$];
  sl_tb_stop          by_id[int unsigned];
  sl_tb_stop          order[NumPorts][$];
  sl_tb_stop          seen_order[NumPorts][$];

  // Settings
  bit [NumPorts-1:0]  mask;
  bit                 inject_enable;
  bit [31:0]          template_words[InjTemplateWords];

  // Bound with preemptable frames on the line, set by the tests that load
  // every egress with them
  real                busy_bound;

  // Counters and figures
  longint             received;
  longint             cut_received;
  longint             injected;
  longint             copies;
  longint             copies_may;
  longint             bad_copies;
  longint             long_stops;
  longint             forwarded_lo;
  longint             forwarded_hi;
  longint             tx_extra[NumPorts];
  real                worst_idle;
  int unsigned        idle_count;
  real                worst_busy;
  int unsigned        busy_count;
  real                worst_blocked;
  int unsigned        blocked_count;
  real                worst_tail;
  int unsigned        tail_count;
  real                pair_worst[NumPorts][NumPorts];
  int unsigned        pair_count[NumPorts][NumPorts];
  int unsigned        delivered;

  function void reset_counters();
    received    = 0;
    cut_received = 0;
    injected    = 0;
    copies      = 0;
    copies_may  = 0;
    bad_copies  = 0;
    long_stops  = 0;
    forwarded_lo = 0;
    forwarded_hi = 0;
    foreach (tx_extra[p]) tx_extra[p] = 0;
  endfunction

  function void core_reset();
    mask          = '0;
    inject_enable = 1'b0;
    foreach (template_words[i]) template_words[i] = '0;
    foreach (stops[i])
      for (int p = 0; p < NumPorts; p++) if (!stops[i].seen[p]) stops[i].must[p] = 1'b0;
    reset_counters();
  endfunction

  function void fail(string msg);
    sl_tb_log::error($sformatf("emergency stop: %s", msg));
  endfunction

  // ===========================================================================
  // Expected stops
  // ===========================================================================

  // A received stop, bound to every port of the mask but its own, skipping
  // ports that are down
  function sl_tb_stop received_stop(sl_tb_frame frame, bit [NumPorts-1:0] down,
                                    bit [NumPorts-1:0] unsure);
    sl_tb_stop stop = new();
    stop.id        = frame.id;
    stop.frame     = frame;
    stop.ingress   = frame.ingress;
    stop.t_decided = $realtime;
    for (int i = 0; i < frame.data.size() - FcsBytes; i++) stop.data.push_back(frame.data[i]);
    stop.bad_end  = !sl_tb_crc::check(frame.data) || frame.xgmii_error_at >= 0 ||
        frame.preamble_ctl_at >= 0;
    stop.too_long = frame.len > LengthLimit + FcsBytes;
    stop.may_cut  = stop.too_long;
    if (stop.too_long) stop.bad_end = 1'b1;
    received++;
    if (stop.too_long) long_stops++;
    bind_ports(stop, down, unsure, frame.ingress);
    by_id[stop.id] = stop;
    frame.stop     = stop;
    return stop;
  endfunction

  function sl_tb_stop injected_stop(int stream, bit [NumPorts-1:0] down,
                                    bit [NumPorts-1:0] unsure);
    sl_tb_stop stop = new();
    if (!inject_enable) return null;
    stop.injected  = 1'b1;
    stop.stream    = stream;
    stop.t_decided = $realtime;
    for (int i = 0; i < 60; i++) stop.data.push_back(template_words[i/4][8*(i%4)+:8]);
    stop.data[14] = 8'(stream >> 8);
    stop.data[15] = 8'(stream);
    injected++;
    bind_ports(stop, down, unsure, -1);
    return stop;
  endfunction

  function void bind_ports(sl_tb_stop stop, bit [NumPorts-1:0] down, bit [NumPorts-1:0] unsure,
                           int ingress);
    bit any_must = 1'b0;
    bit any_may = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (!mask[p] || p == ingress || down[p]) continue;
      if (unsure[p]) begin
        stop.may[p] = 1'b1;
        copies_may++;
        any_may = 1'b1;
      end else begin
        stop.must[p] = 1'b1;
        copies++;
        any_must = 1'b1;
      end
      tx_extra[p]++;
      order[p].push_back(stop);
    end
    if (!stop.injected) begin
      if (any_must) forwarded_lo++;
      if (any_must || any_may) forwarded_hi++;
    end
    stops.push_back(stop);
  endfunction

  // The ingress port was reset during the stop
  // A stop whose end never reached the core is not counted as received
  function void ingress_cut(sl_tb_stop stop);
    stop.may_cut = 1'b1;
    cut_received++;
  endfunction

  // An egress port was reset: its stops in flight may be lost
  function void egress_reset(int port);
    foreach (order[port][i]) begin
      sl_tb_stop stop = order[port][i];
      if (stop.seen[port] || !stop.must[port]) continue;
      stop.must[port] = 1'b0;
      stop.may[port]  = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Stops at an egress port
  // ===========================================================================

  function bit template_match(sl_tb_bytes_t bytes);
    if (bytes.size() < 18) return 1'b0;
    for (int i = 0; i < 14; i++) if (bytes[i] != template_words[i/4][8*(i%4)+:8]) return 1'b0;
    return 1'b1;
  endfunction

  function bit is_stop(sl_tb_bytes_t bytes);
    int unsigned id = sl_tb_frame_id(bytes);
    if (id != 0 && by_id.exists(id)) return 1'b1;
    return template_match(bytes) && stops.size() > 0;
  endfunction

  function sl_tb_stop find(int port, sl_tb_bytes_t bytes);
    int unsigned id = sl_tb_frame_id(bytes);
    if (id != 0 && by_id.exists(id)) return by_id[id];
    foreach (order[port][i]) begin
      sl_tb_stop stop = order[port][i];
      if (stop.injected && !stop.seen[port] && bytes.size() >= 17 &&
          {bytes[14], bytes[15]} == 16'(stop.stream))
        return stop;
    end
    return null;
  endfunction

  function void cut(int port, sl_tb_bytes_t bytes);
    sl_tb_stop stop = find(port, bytes);
    if (stop == null) return;
    stop.cut_seen[port] = 1'b1;
    if (stop.must[port]) fail($sformatf("%s cut on egress port %0d", stop.describe(), port));
  endfunction

  function void egress(int port, sl_tb_tx_frame tx);
    sl_tb_stop    stop = find(port, tx.bytes);
    sl_tb_bytes_t body;
    int           length = tx.bytes.size() - FcsBytes;
    realtime      t_in;
    real          latency;

    if (stop == null) begin
      fail($sformatf("egress port %0d sent a stop of %0d bytes that matches none received",
                     port, tx.bytes.size()));
      return;
    end
    if (!stop.must[port] && !stop.may[port]) begin
      fail($sformatf("%s left egress port %0d, which is not bound to it", stop.describe(), port));
      return;
    end
    if (stop.seen[port]) begin
      fail($sformatf("%s left egress port %0d twice", stop.describe(), port));
      return;
    end
    stop.seen[port]  = 1'b1;
    stop.t_out[port] = tx.t_first_byte;
    seen_order[port].push_back(stop);
    delivered++;
    if (tx.preemptable) fail($sformatf("%s left egress port %0d as preemptable fragments",
                                       stop.describe(), port));

    // Contents: whole and good, or cut short with a complemented FCS
    for (int i = 0; i < length; i++) body.push_back(tx.bytes[i]);
    if (stop.injected && body.size() > 16) begin
      stop.reason_seen = body[16];
      body[16] = stop.data.size() > 16 ? stop.data[16] : body[16];
    end
    if (tx.fcs == FcsGood) begin
      if (stop.bad_end)
        fail($sformatf("%s left egress port %0d with a good FCS although its ingress FCS was bad",
                       stop.describe(), port));
      else if (!same(body, stop.data, 1'b1))
        fail($sformatf("%s left egress port %0d with %0d bytes that differ from the %0d received",
                       stop.describe(), port, body.size(), stop.data.size()));
    end else if (tx.fcs == FcsComplemented) begin
      if (!stop.bad_end && !stop.may_cut && !stop.may[port])
        fail($sformatf("%s left egress port %0d with a complemented FCS", stop.describe(), port));
      else if (stop.too_long && body.size() != LengthLimit)
        fail($sformatf("%s, too long, left egress port %0d with %0d bytes, expected its first %0d",
                       stop.describe(), port, body.size(), LengthLimit));
      else if (!same(body, stop.data, stop.bad_end && !stop.may_cut))
        fail($sformatf("%s left egress port %0d with bytes that differ from those received",
                       stop.describe(), port));
      bad_copies++;
    end else begin
      fail($sformatf("%s left egress port %0d with neither a good nor a complemented FCS",
                     stop.describe(), port));
    end

    check_order(port, stop);
    if (!stop.injected) begin
      t_in    = stop.t_in();
      latency = tx.t_first_byte - t_in;
      timing(port, stop, tx, t_in, latency);
    end
  endfunction

  // Equal bytes, or a prefix when whole is clear
  function bit same(sl_tb_bytes_t seen, sl_tb_bytes_t expected, bit whole);
    if (seen.size() > expected.size()) return 1'b0;
    if (whole && seen.size() != expected.size()) return 1'b0;
    foreach (seen[i]) if (seen[i] != expected[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Stops bound to a port leave in order of arrival, ties in either order
  function void check_order(int port, sl_tb_stop stop);
    foreach (order[port][i]) begin
      sl_tb_stop other = order[port][i];
      realtime   gap;
      if (other == stop) break;
      if (other.seen[port] || other.cut_seen[port] || !other.must[port]) continue;
      if (other.injected || stop.injected) continue;
      gap = stop.t_in() - other.t_in();
      if (gap < TieNs) continue;
      fail($sformatf("%s left egress port %0d ahead of %s, which arrived %0.1f ns earlier",
                     stop.describe(), port, other.describe(), gap));
    end
  endfunction

  // First byte out against first byte in. The bound depends on what the
  // egress line carried when the stop arrived.
  function void timing(int port, sl_tb_stop stop, sl_tb_tx_frame tx, realtime t_in, real latency);
    sl_tb_packet found[$];
    sl_tb_packet on_line = monitors[port].packet_at(t_in);
    bit          idle = on_line == null;
    bit          preempt_only = on_line == null || on_line.kind != PacketExpress;

    monitors[port].packets_between(t_in, tx.t_start, found);
    foreach (found[i]) begin
      if (found[i].t_start >= tx.t_start - 0.01) continue;
      idle = 1'b0;
      if (found[i].kind == PacketExpress) preempt_only = 1'b0;
      if (!found[i].is_stop && found[i].t_start > t_in + IdleBound)
        fail($sformatf("egress port %0d started a frame at %0.1f ns ahead of %s, which arrived at %0.1f ns",
                       port, found[i].t_start, stop.describe(), t_in));
    end
    if (on_line != null && on_line.is_stop) preempt_only = 1'b0;

    if (idle) begin
      idle_count++;
      if (latency > worst_idle) worst_idle = latency;
      if (stop.ingress >= 0) begin
        pair_count[stop.ingress][port]++;
        if (latency > pair_worst[stop.ingress][port]) pair_worst[stop.ingress][port] = latency;
      end
      if (latency > IdleBound)
        fail($sformatf("%s reached idle egress port %0d after %0.1f ns, bound %0.0f ns",
                       stop.describe(), port, latency, IdleBound));
    end else if (preempt_only && busy_bound > 0.0) begin
      busy_count++;
      if (latency > worst_busy) worst_busy = latency;

      // Arrived while the last fragment had at most the unsplittable tail,
      // its FCS included, left to send
      if (on_line != null && on_line.kind != PacketExpress && !on_line.is_stop &&
          on_line.t_end > 0.0 && on_line.t_end - t_in <= 131 * 0.8 &&
          on_line.last) begin
        tail_count++;
        if (latency > worst_tail) worst_tail = latency;
      end
      if (latency > busy_bound)
        fail($sformatf("%s reached egress port %0d busy with preemptable traffic after %0.1f ns, bound %0.0f ns",
                       stop.describe(), port, latency, busy_bound));
    end else begin
      blocked_count++;
      if (latency > worst_blocked) worst_blocked = latency;
    end
  endfunction

  // ===========================================================================
  // End of test
  // ===========================================================================

  function void close();
    int unsigned reported;
    foreach (stops[i])
      for (int p = 0; p < NumPorts; p++)
        if (stops[i].must[p] && !stops[i].seen[p] && reported++ < 10)
          fail($sformatf("%s never left egress port %0d", stops[i].describe(), p));

    // Every port saw the stops it shares with another in the same order
    for (int a = 0; a < NumPorts; a++)
      for (int b = a + 1; b < NumPorts; b++)
        foreach (seen_order[a][i])
          for (int j = i + 1; j < seen_order[a].size(); j++) begin
            int first = -1;
            int second = -1;
            foreach (seen_order[b][n]) begin
              if (seen_order[b][n] == seen_order[a][i]) first = n;
              if (seen_order[b][n] == seen_order[a][j]) second = n;
            end
            if (first >= 0 && second >= 0 && first > second)
              fail($sformatf("egress ports %0d and %0d sent %s and %s in opposite orders", a, b,
                             seen_order[a][i].describe(), seen_order[a][j].describe()));
          end
  endfunction

  function void report(string test_name);
    if (copies + copies_may + injected == 0) return;
    $display("MEASURED %s: stops %0d, copies delivered %0d, idle egress %0d worst %0.1f ns (bound %0.0f), busy with preemptable frames %0d worst %0.1f ns%s of which %0d in the tail worst %0.1f ns, behind other frames %0d worst %0.1f ns",
             test_name, stops.size(), delivered, idle_count, worst_idle, IdleBound, busy_count,
             worst_busy, busy_bound > 0.0 ? $sformatf(" (bound %0.0f)", busy_bound) : "",
             tail_count, worst_tail, blocked_count, worst_blocked);
  endfunction
endclass
