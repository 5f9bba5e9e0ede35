// =============================================================================
// sl_tb_tests_class.svh: queue order across a change of QUEUE_PREEMPT
// =============================================================================

virtual class sl_tb_test_class extends sl_tb_test_preempt;
  function new(sl_tb_env env, string name, int default_frames);
    super.new(env, name, default_frames);
  endfunction

  task set_preempt(int port, bit [NumQueues-1:0] bits);
    env.write(reg_port(port, PortQueuePreempt), 32'(bits));
  endtask

  // Every PCP of an ingress port to one queue
  task map_all(int port, int queue);
    bit [23:0] map;
    for (int pcp = 0; pcp < 8; pcp++) map[3*pcp+:3] = 3'(queue);
    env.set_pcp_map(port, map);
  endtask

  // Last packet of a frame on an egress line, which carries its id, or null
  function sl_tb_packet last_packet(int port, sl_tb_frame frame);
    sl_tb_xgmii_monitor monitor = env.monitors[port];
    for (int i = monitor.packets.size() - 1; i >= 0; i--)
      if (monitor.packets[i].id == frame.id) return monitor.packets[i];
    return null;
  endfunction

  // First packet of a frame: its start fragment, the last packet of its frame
  // count before the last packet
  function sl_tb_packet first_packet(int port, sl_tb_frame frame);
    sl_tb_xgmii_monitor monitor = env.monitors[port];
    int                 last = -1;
    for (int i = monitor.packets.size() - 1; i >= 0; i--)
      if (monitor.packets[i].id == frame.id) begin
        last = i;
        break;
      end
    if (last < 0) return null;
    if (monitor.packets[last].kind != PacketCont) return monitor.packets[last];
    for (int i = last - 1; i >= 0; i--)
      if (monitor.packets[i].kind == PacketStart &&
          monitor.packets[i].frame_count == monitor.packets[last].frame_count)
        return monitor.packets[i];
    return null;
  endfunction

  function string class_name(bit preemptable);
    return preemptable ? "preemptable" : "express";
  endfunction
endclass

// =============================================================================
// top_class_order: a later frame of a queue waits for the frame that kept the
// queue's old class
// =============================================================================

class sl_tb_test_class_order extends sl_tb_test_class;
  localparam int      Rounds = 8;
  localparam realtime WriteFromNs = 20.0;
  localparam realtime WriteToNs = 300.0;

  int      ingress;
  int      egress;
  int      queue;
  realtime wait_min = 1.0e9;
  realtime wait_max = 0.0;
  realtime write_latest = 0.0;

  function new(sl_tb_env env);
    super.new(env, "top_class_order", 0);
  endfunction

  // Frame a of the old class starts on the line at t0, the queue moves to the
  // other class between t0 + 20 ns and t0 + 300 ns, then frame b arrives
  task move_under_frame(bit old_preempt, int len_a, int len_b, output sl_tb_frame a,
                        output sl_tb_frame b, output realtime t0);
    bit [NumQueues-1:0] old_bits = old_preempt ? NumQueues'(1) << queue : '0;
    realtime            write_at;

    set_preempt(egress, old_bits);
    a = make(len_a, unicast_da());
    send(ingress, a);
    wait_sending(egress, 0, old_preempt, "first frame");
    t0 = env.monitors[egress].t_start;

    // The write is issued early enough for its response to come by t0 + 300 ns
    write_at = t0 + WriteFromNs + $urandom_range(200, 0);
    wait_until(write_at);
    set_preempt(egress, ~old_bits & (NumQueues'(1) << queue));
    if ($realtime - t0 > write_latest) write_latest = $realtime - t0;
    if ($realtime > t0 + WriteToNs)
      sl_tb_log::error($sformatf("QUEUE_PREEMPT write answered %0.1f ns after the frame started, later than %0.0f ns",
                                 $realtime - t0, WriteToNs));

    b = make(len_b, unicast_da());
    send(ingress, b);
  endtask

  // Each frame leaves in its own class and b starts after the end of a
  task check_wire(sl_tb_frame a, sl_tb_frame b, bit old_preempt);
    sl_tb_packet a_last;
    sl_tb_packet b_first;
    sl_tb_packet b_last;
    env.wait_delivered(a);
    env.wait_delivered(b);
    a_last  = last_packet(egress, a);
    b_first = first_packet(egress, b);
    b_last  = last_packet(egress, b);
    if (a_last == null || b_first == null || b_last == null) begin
      sl_tb_log::error($sformatf("egress port %0d: %s or %s not found on the line", egress,
                                 a.describe(), b.describe()));
      return;
    end
    if ((a_last.kind != PacketExpress) != old_preempt)
      sl_tb_log::error($sformatf("egress port %0d: %s left as %s, expected %s, the class at its selection",
                                 egress, a.describe(), class_name(a_last.kind != PacketExpress),
                                 class_name(old_preempt)));
    if ((b_last.kind != PacketExpress) == old_preempt)
      sl_tb_log::error($sformatf("egress port %0d: %s left as %s, expected %s, the class after the write",
                                 egress, b.describe(), class_name(b_last.kind != PacketExpress),
                                 class_name(!old_preempt)));
    if (b_first.t_start < a_last.t_end) begin
      sl_tb_log::error($sformatf("egress port %0d: %s started at %0.1f ns, before %s of the same queue ended at %0.1f ns",
                                 egress, b.describe(), b_first.t_start, a.describe(),
                                 a_last.t_end));
      return;
    end
    if (b_first.t_start - a_last.t_end < wait_min) wait_min = b_first.t_start - a_last.t_end;
    if (b_first.t_start - a_last.t_end > wait_max) wait_max = b_first.t_start - a_last.t_end;
  endtask

  virtual task body();
    sl_tb_frame a;
    sl_tb_frame b;
    sl_tb_frame after;
    realtime    t0;

    ingress = $urandom_range(NumPorts - 1, 0);
    egress  = (ingress + $urandom_range(NumPorts - 1, 1)) % NumPorts;
    queue   = $urandom_range(NumQueues - 1, 0);
    env.set_default_mask(ingress, NumPorts'(1) << egress);
    map_all(ingress, queue);

    // Preemptable to express and back, the first round as the case of the
    // specification's order rule, the others with random lengths
    for (int round = 0; round < Rounds; round++) begin
      bit old_preempt = (round % 2 == 0);
      int len_a = (round < 2) ? 1518 : $urandom_range(1518, 400);
      int len_b = (round < 2) ? 88 : $urandom_range(200, MinFrameBytes);
      move_under_frame(old_preempt, len_a, len_b, a, b, t0);
      check_wire(a, b, old_preempt);
    end

    // A reset of the egress port while the later frame waits leaves the
    // queue free for the next frame
    move_under_frame(1'b1, 1518, 88, a, b, t0);
    while (!b.ended) env.axi.cycles(4);
    wait_ns(200.0);
    if (!env.monitors[egress].sending_preemptable())
      sl_tb_log::error($sformatf("egress port %0d: %s no longer on the line at the reset", egress,
                                 a.describe()));
    reset_port(egress, 8, 1'b0, null);
    settle_port(egress);
    after = make(88, unicast_da());
    send(ingress, after);
    env.wait_delivered(after);

    measured($sformatf("ingress %0d, egress %0d, queue %0d: %0d rounds, write answered by %0.1f ns after the start of the first frame, later frame started %0.1f to %0.1f ns after its end",
                       ingress, egress, queue, Rounds, write_latest, wait_min, wait_max));
  endtask
endclass

// =============================================================================
// top_class_random: QUEUE_PREEMPT rewritten at random under traffic
// =============================================================================

class sl_tb_test_class_random extends sl_tb_test_class;
  localparam real Load = 0.7;

  function new(sl_tb_env env);
    super.new(env, "top_class_random", 150);
  endfunction

  virtual task body();
    int map[NumPorts];
    int writes = 0;
    bit traffic = 1'b1;

    derangement(map);
    unicast_masks(map);
    for (int p = 0; p < NumPorts; p++) set_preempt(p, NumQueues'($urandom()));

    // Queue by PCP, every queue used on every port
    for (int p = 0; p < NumPorts; p++)
      for (int i = 0; i < frames_per_port; i++) begin
        sl_tb_frame frame = make(mixed_len(), unicast_da());
        vlan(frame, $urandom_range(NumQueues - 1, 0), $urandom_range(4094, 1));
        frame.gap = gap_for_load(frame.len, Load);
        send(p, frame);
      end

    fork
      while (traffic) begin
        wait_ns($urandom_range(1500, 100));
        set_preempt($urandom_range(NumPorts - 1, 0), NumQueues'($urandom()));
        writes++;
      end
      begin
        while (env.drivers_busy()) env.axi.cycles(40);
        traffic = 1'b0;
      end
    join

    env.drain();
    measured($sformatf("%0d QUEUE_PREEMPT writes under traffic, %0d frames left in the class their queue had before a write, %0d changes of class within an ingress port and queue, %0d frames sent in fragments",
                       writes, env.sb.class_kept, env.sb.class_switches, preempted()));
    if (env.sb.class_kept == 0)
      sl_tb_log::error("no frame left in the class its queue had before a write");
    if (env.sb.class_switches == 0)
      sl_tb_log::error("no ingress port and queue changed class between two frames");
  endtask
endclass

// =============================================================================
// Test names
// =============================================================================

function automatic sl_tb_test sl_tb_make_class_test(string name, sl_tb_env env);
  sl_tb_test_class_order  order_test;
  sl_tb_test_class_random random_test;
  case (name)
    "top_class_order": begin
      order_test = new(env);
      return order_test;
    end
    "top_class_random": begin
      random_test = new(env);
      return random_test;
    end
    default: return null;
  endcase
endfunction
