// =============================================================================
// tb_estop_tests.svh: emergency-stop path test cases
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================

function automatic int other_port(int p, int k);
  return (p + k) % NumPorts;
endfunction

// Copies the rules bind to egress e, over every stop so far
function automatic int bound_count(int e);
  int count;
  count = 0;
  foreach (all_stops[i]) count += all_stops[i].bound[e];
  return count;
endfunction

task automatic expect_copies(int e, int want, string what);
  if (n_copies_at[e] != want) begin
    fail($sformatf("%s: egress %0d sent %0d copies, want %0d", what, e, n_copies_at[e], want));
  end
endtask

// Stops arrive on ports a and b with their first words offset by delta core
// cycles (delta 0: the same cycle)
task automatic arrive_offset(int a, int b, int delta, sl_estop_word_t words[$]);
  @(negedge clk);
  for (int p = 0; p < NumPorts; p++) tick_phase_set[p] = 0;
  tick_phase_set[b] = -int'(CoreTenths) * delta;
  tick_phase_req = 1;
  @(negedge clk);
  send_words(a, words);
  send_words(b, words);
endtask

// ===========================================================================
// One stop from every port to every other port
// ===========================================================================

task automatic test_all_ports();
  for (int p = 0; p < NumPorts; p++) begin
    void'(send_stop(p, 64 + 24 * p));
    wait_quiet(60);
  end
  wait_quiet();
  for (int e = 0; e < NumPorts; e++) expect_copies(e, NumPorts - 1, "all ports");
  if (n_trunc_seen != 0) fail("a copy was truncated with every egress idle");
  if (lat_checked != NumPorts * (NumPorts - 1)) begin
    fail($sformatf("latency checked on %0d copies, want %0d", lat_checked, NumPorts * (NumPorts - 1)
         ));
  end
endtask

// ===========================================================================
// Two stops in the same cycle and one cycle apart
// ===========================================================================

task automatic test_same_cycle();
  sl_estop_word_t words      [$];
  stop_rec        first_a;
  stop_rec        first_b;
  int             lat_before;

  // The replicas of one stop on ports 0 and 1 in the same cycle
  build_stop(96, KindGood, 11, words);
  lat_before = lat_checked;
  arrive_offset(0, 1, 0, words);
  wait_quiet(80);
  first_a = src_stops[0][$];
  first_b = src_stops[1][$];
  if (first_a.arrival != first_b.arrival) begin
    fail($sformatf("same-cycle stops arrived %0d cycles apart", first_b.arrival - first_a.arrival));
  end
  // Egress 0 takes only the stop of port 1 and egress 1 only that of port 0,
  // and each must find it at once
  if (!first_a.idle[1] || !first_b.idle[0]) fail("the egresses of the replicas were not idle");
  if (lat_checked < lat_before + 2) fail("latency of the replicas not measured");

  // One cycle apart, in both orders
  for (int order = 0; order < 2; order++) begin
    build_stop(64 + 8 * order, KindGood, 12 + order, words);
    if (order == 0) arrive_offset(2, 3, 1, words);
    else arrive_offset(3, 2, 1, words);
    wait_quiet(80);
    first_a = src_stops[order==0?2 : 3][$];
    first_b = src_stops[order==0?3 : 2][$];
    if (first_b.arrival - first_a.arrival != 1) begin
      fail($sformatf(
           "stops meant one cycle apart arrived %0d cycles apart", first_b.arrival - first_a.arrival
           ));
    end
  end

  // Different stops on every port at once, taken lower port first
  @(negedge clk);
  for (int p = 0; p < NumPorts; p++) tick_phase_set[p] = 0;
  tick_phase_req = 1;
  @(negedge clk);
  for (int p = 0; p < NumPorts; p++) begin
    build_stop(80, KindGood, 20 + p, words);
    send_words(p, words);
  end
  wait_quiet();
  for (int e = 0; e < NumPorts; e++) expect_copies(e, bound_count(e), "same cycle");
endtask

// ===========================================================================
// A busy egress
// ===========================================================================

task automatic test_busy_egress();
  int busy;
  busy = 2;

  // One stop fits the ring, so the busy egress sends it whole when it drains
  stall[busy] = 1;
  void'(send_stop(0, StopMaxBytes));
  wait_quiet(200);
  stall[busy] = 0;
  wait_quiet();
  if (n_trunc_at[busy] != 0) fail("a stop that fits the ring was truncated");
  for (int e = 1; e < NumPorts; e++) expect_copies(e, 1, "one stop");

  // Three longest stops back to back: the busy egress falls a ring behind on
  // the first, loses the second and sends the third
  stall[busy] = 1;
  for (int k = 0; k < 3; k++) void'(send_stop(0, StopMaxBytes));
  wait_quiet(300);
  for (int e = 1; e < NumPorts; e++) begin
    if (e != busy) expect_copies(e, 4, "busy egress, others");
  end
  stall[busy] = 0;
  wait_quiet();
  if (n_trunc_at[busy] != 1) begin
    fail($sformatf("busy egress truncated %0d copies, want 1", n_trunc_at[busy]));
  end
  if (n_drops != 1) fail($sformatf("%0d copies dropped, want 1", n_drops));
  expect_copies(busy, 3, "busy egress");
  for (int e = 1; e < NumPorts; e++) begin
    if (e != busy && n_trunc_at[e] != 0) fail($sformatf("egress %0d truncated a copy", e));
  end
endtask

// ===========================================================================
// Egress ports down
// ===========================================================================

task automatic test_egress_down();
  int down_before;
  int down_mid;
  int words_before;
  down_before = 2;
  down_mid = NumPorts - 1;

  // A port down when the stop arrives takes nothing
  port_down(down_before);
  cycles(20);
  void'(send_stop(0, 128));
  wait_quiet();
  expect_copies(down_before, 0, "port down");
  expect_copies(down_mid, 1, "port up");

  // A port that goes down in mid-stop gives up that copy alone
  words_before = n_words_at[down_mid];
  void'(send_stop(0, StopMaxBytes));
  while (n_words_at[down_mid] < words_before + 6) @(negedge clk);
  port_down(down_mid);
  wait_quiet();
  for (int e = 1; e < NumPorts; e++) begin
    if (e != down_before && e != down_mid) expect_copies(e, 2, "other ports");
  end
  if (n_abandoned == 0) fail("no copy was abandoned");

  // Both come back and take the next stop whole
  port_up_after(down_before, 5);
  port_up_after(down_mid, 2);
  wait_port_up(down_before);
  wait_port_up(down_mid);
  cycles(4);
  void'(send_stop(0, 100));
  wait_quiet();
  expect_copies(down_before, 1, "port back up");
  expect_copies(down_mid, 2, "port back up");
endtask

// ===========================================================================
// Bad ends from the ingress
// ===========================================================================

task automatic test_ingress_bad();
  int bad_before;
  bad_before = n_bad_end;
  void'(send_stop(1, 100, KindBad));
  void'(send_stop(1, 64, KindClose));
  void'(send_stop(2, 14, KindBad));
  void'(send_stop(2, 8, KindClose));
  void'(send_stop(3, 61, KindGood));
  wait_quiet();
  if (n_bad_end - bad_before != 4 * (NumPorts - 1)) begin
    fail($sformatf("%0d copies ended bad, want %0d", n_bad_end - bad_before, 4 * (NumPorts - 1)));
  end
endtask

// ===========================================================================
// Ingress port down in mid-stop
// ===========================================================================

task automatic test_ingress_down();
  int src;
  int taken;
  src = 2;
  void'(send_stop(src, 240));
  while (wcyc[src].size() < 12) @(negedge clk);
  port_down(src);
  wait_quiet();
  if (n_bad_end != NumPorts - 1) begin
    fail($sformatf("%0d copies ended bad, want %0d", n_bad_end, NumPorts - 1));
  end
  taken = wcyc[src].size();
  if (src_stops[src][0].words[$] !== CutWord) fail("the cut stop does not end with the cut word");

  port_up_after(src, 3);
  wait_port_up(src);
  void'(send_stop(src, 80));
  wait_quiet();
  for (int e = 0; e < NumPorts; e++) begin
    if (e != src) expect_copies(e, 2, "ingress down");
  end
  if (wcyc[src].size() != taken + 10) fail("the stop after the port came back is not whole");
endtask

// ===========================================================================
// Stops above the length limit
// ===========================================================================

task automatic test_too_long();
  void'(send_stop(3, StopMaxBytes + 1));
  void'(send_stop(3, StopMaxBytes + 44));
  void'(send_stop(3, StopMaxBytes));
  void'(send_stop(3, StopMaxBytes, KindClose));
  void'(send_stop(3, StopMaxBytes - 8, KindClose));
  void'(send_stop(3, 600));
  void'(send_stop(3, StopMaxBytes - 1, KindBad));
  void'(send_stop(3, StopMaxBytes + 8, KindClose));
  wait_quiet();
  if (n_too_long != 4) fail($sformatf("%0d stops cut for length, want 4", n_too_long));
  for (int e = 0; e < NumPorts; e++) begin
    if (e != 3) expect_copies(e, 8, "too long");
  end
  if (n_trunc_seen != 0) fail("a copy was truncated");
endtask

// ===========================================================================
// Injected stops
// ===========================================================================

task automatic test_inject();
  sl_estop_word_t words     [$];
  stop_rec        port_stop;
  stop_rec        gen_stop;
  enable_injection(1);

  // An ingress stop and an injected stop in the same cycle: the port goes first
  build_stop(72, KindGood, 31, words);
  @(negedge clk);
  foreach (words[j]) direct_q[1].push_back(words[j]);
  inj_q.push_back('{stream: StreamW'(5), reason: InjReasonW'(3)});
  wait_quiet();
  port_stop = src_stops[1][$];
  gen_stop  = src_stops[GenSrc][$];
  if (port_stop.arrival != gen_stop.arrival) begin
    fail($sformatf("stop and request taken %0d cycles apart", gen_stop.arrival - port_stop.arrival
         ));
  end

  // Two requests back to back
  inj_q.push_back('{stream: StreamW'(NumStreams - 1), reason: InjReasonW'(15)});
  inj_q.push_back('{stream: StreamW'(1), reason: InjReasonW'(0)});
  wait_quiet();
  if (src_stops[GenSrc].size() != 3) fail("a request was lost");
  else if (src_stops[GenSrc][2].arrival - src_stops[GenSrc][1].arrival != 1) begin
    fail("back-to-back requests were not taken in consecutive cycles");
  end

  // More requests than slots, with ingress stops among them
  for (int k = 0; k < 7; k++) begin
    inj_q.push_back('{stream: StreamW'(k * 3), reason: InjReasonW'(k)});
    if (k % 3 == 0) void'(send_stop(k % NumPorts, 64));
  end
  wait_quiet();
  if (src_stops[GenSrc].size() != 10) fail("a request of the burst was lost");
  for (int e = 0; e < NumPorts; e++) begin
    if (n_trunc_at[e] != 0) fail($sformatf("egress %0d truncated an injected stop", e));
  end
endtask

// ===========================================================================
// A slow egress holding the generator's slots
// ===========================================================================

task automatic test_inj_hold();
  int slow;
  int refused;
  slow = 1;
  enable_injection(0);
  stall[slow] = 1;
  refused = 0;
  for (int k = 0; k < 8; k++) inj_q.push_back('{stream: StreamW'(k + 1), reason: InjReasonW'(k)});
  while (inj_q.size() > 0) begin
    @(negedge clk);
    if (inj_valid && !inj_ready) refused++;
  end
  if (refused < HoldCycles / 2) fail($sformatf("requests waited only %0d cycles", refused));
  wait_quiet(100);
  for (int e = 0; e < NumPorts; e++) begin
    if (e != slow) expect_copies(e, 8, "other egresses");
  end
  stall[slow] = 0;
  wait_quiet();
  if (n_drops != 2) fail($sformatf("slow egress lost %0d stops, want 2", n_drops));
  expect_copies(slow, 6, "slow egress");
endtask

// ===========================================================================
// Back-to-back stops on one port
// ===========================================================================

task automatic test_b2b();
  int sizes[8] = '{64, StopMaxBytes, 64, 64, 64, 128, 60, 200};
  foreach (sizes[k]) void'(send_stop(1, sizes[k], KindGood, GapTicks));
  wait_quiet();
  for (int e = 0; e < NumPorts; e++) begin
    if (e != 1) expect_copies(e, 8, "back to back");
  end
  if (n_trunc_seen != 0 || n_drops != 0) fail("a back-to-back stop was cut");
endtask

// ===========================================================================
// Core reset in mid-stop
// ===========================================================================

task automatic test_core_reset();
  logic [31:0] value;
  enable_injection(1);
  void'(send_stop(0, StopMaxBytes));
  void'(send_stop(1, StopMaxBytes));
  inj_q.push_back('{stream: StreamW'(2), reason: InjReasonW'(1)});
  cycles(40);
  @(negedge clk);
  rst_n = 1'b0;
  model_reset();
  for (int p = 0; p < NumPorts; p++) wire_q[p].delete();
  inj_q.delete();
  cycles(20);
  @(negedge clk);
  rst_n = 1'b1;
  for (int p = 0; p < NumPorts; p++) wait_port_up(p);
  cycles(4);

  // Everything returned to its reset value
  cfg_expect(0, RegForwarded, 0, 0, 0);
  cfg_expect(0, RegBadEnd, 0, 0, 0);
  cfg_expect(0, RegInjCtrl, 0, 0, 0);
  cfg_read(RegTemplate, value);
  if (value != 0) fail("template kept through the core reset");

  enable_injection(1);
  void'(send_stop(0, 128));
  void'(send_stop(2, 64));
  inj_q.push_back('{stream: StreamW'(3), reason: InjReasonW'(2)});
  wait_quiet();
  for (int e = 0; e < NumPorts; e++) begin
    expect_copies(e, (e == 0 || e == 2) ? 2 : 3, "after reset");
  end
endtask

// ===========================================================================
// Registers
// ===========================================================================

task automatic test_registers();
  logic [19:0] bad_addr[12] = '{
      20'h00214,
      20'h00218,
      20'h0021C,
      20'h00224,
      20'h00228,
      20'h0023C,
      20'h0027C,
      20'h00280,
      20'h002FC,
      20'h00201,
      20'h00222,
      20'h00243
  };
  logic [31:0] value;
  logic [31:0] last_value;
  int bad_before;

  // Reset values
  for (int c = 0; c < 5; c++) cfg_expect(0, RegForwarded + 20'(4 * c), 0, 0, 0);
  cfg_expect(0, RegInjCtrl, 0, 0, 0);
  for (int r = 0; r < TemplateRegs; r++) cfg_expect(0, RegTemplate + 20'(4 * r), 0, 0, 0);

  // Read and write, reserved bits
  cfg_expect(1, RegInjCtrl, 32'hFFFF_FFFF, 0, 0);
  cfg_expect(0, RegInjCtrl, 0, 0, 32'h1);
  cfg_expect(1, RegInjCtrl, 32'hFFFF_FFFE, 0, 0);
  cfg_expect(0, RegInjCtrl, 0, 0, 32'h0);
  for (int r = 0; r < TemplateRegs; r++) begin
    cfg_expect(1, RegTemplate + 20'(4 * r), 32'hA5C3_0000 + 32'(r * 257), 0, 0);
  end
  for (int r = 0; r < TemplateRegs; r++) begin
    cfg_expect(0, RegTemplate + 20'(4 * r), 0, 0, 32'hA5C3_0000 + 32'(r * 257));
  end

  // Counters are read-only, other addresses of the page answer an error
  for (int c = 0; c < 5; c++) cfg_expect(1, RegForwarded + 20'(4 * c), 32'h55, 1, 0);
  for (int c = 0; c < 5; c++) cfg_expect(0, RegForwarded + 20'(4 * c), 0, 0, 0);
  foreach (bad_addr[i]) begin
    cfg_expect(0, bad_addr[i], 0, 1, 0);
    cfg_expect(1, bad_addr[i], 32'hFFFF_FFFF, 1, 0);
  end
  cfg_expect(0, RegTemplate + 20'(4 * (TemplateRegs - 1)), 0, 0,
             32'hA5C3_0000 + 32'((TemplateRegs - 1) * 257));
  cfg_expect(0, RegInjCtrl, 0, 0, 32'h0);

  // Requests while injection is off are taken and dropped
  for (int k = 0; k < 3; k++) inj_q.push_back('{stream: StreamW'(k), reason: InjReasonW'(k)});
  wait_quiet(50);
  if (all_stops.size() != 0) fail("the model built a stop while injection is off");
  if (out_valid != '0 || n_words_at[0] != 0) fail("a stop left while injection is off");
  cfg_expect(0, RegInjected, 0, 0, 0);

  // The template is copied when a request is taken
  enable_injection(1);
  inj_q.push_back('{stream: StreamW'(9), reason: InjReasonW'(4)});
  while (inj_q.size() > 0) @(negedge clk);
  for (int r = 0; r < TemplateRegs; r++) cfg_expect(1, RegTemplate + 20'(4 * r), $urandom, 0, 0);
  inj_q.push_back('{stream: StreamW'(10), reason: InjReasonW'(5)});
  wait_quiet();
  for (int e = 0; e < NumPorts; e++) expect_copies(e, 2, "template");

  // Counter reads in the cycles of increments return values in order
  bad_before = n_bad_end;
  last_value = 0;
  fork
    begin
      for (int k = 0; k < 12; k++) void'(send_stop(k % NumPorts, 64, KindBad));
    end
    begin
      repeat (150) begin
        cfg_read(RegBadEnd, value);
        if (value < last_value) fail("ESTOP_BAD_END went back");
        if (value > n_bad_end) fail("ESTOP_BAD_END ahead of the copies");
        last_value = value;
      end
    end
  join
  wait_quiet();
  if (n_bad_end - bad_before != 12 * (NumPorts - 1)) fail("bad copies missing");
endtask

// ===========================================================================
// Random traffic
// ===========================================================================

task automatic test_random();
  int run_cycles;
  int down_left  [NumPorts];
  int stall_left [NumPorts];
  if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 150_000;
  enable_injection(1);
  jitter_pct = 15;
  for (int p = 0; p < NumPorts; p++) begin
    down_left[p]  = 0;
    stall_left[p] = 0;
  end

  for (int t = 0; t < run_cycles; t++) begin
    @(negedge clk);
    for (int p = 0; p < NumPorts; p++) begin
      int pick;
      // New stops, mostly short, some at and past the limit, some bad
      if (wire_q[p].size() < 4 && ($urandom % 1000) < 2) begin
        int size;
        int kind;
        pick = $urandom % 100;
        if (pick < 50) size = 60 + $urandom % 40;
        else if (pick < 75) size = 100 + $urandom % 150;
        else if (pick < 88) size = StopMaxBytes - 8 + $urandom % 17;
        else if (pick < 94) size = StopMaxBytes + $urandom % 200;
        else size = 8 + $urandom % 50;
        pick = $urandom % 100;
        kind = (pick < 80) ? KindGood : (pick < 92) ? KindBad : KindClose;
        void'(send_stop(p, size, kind, GapTicks + $urandom % 4));
      end

      // Ports go down and come back
      if (down_left[p] > 0) begin
        down_left[p]--;
        if (down_left[p] == 0) begin
          up_delay[p]  = $urandom % 10;
          link_want[p] = 1'b1;
        end
      end else if (($urandom % 100_000) < 8) begin
        down_left[p] = 20 + $urandom % 400;
        link_want[p] = 1'b0;
        wire_q[p].delete();
      end

      // Slow egresses
      if (stall_left[p] > 0) begin
        stall_left[p]--;
        if (stall_left[p] == 0) stall[p] = 0;
      end else if (($urandom % 100_000) < 20) begin
        stall_left[p] = 50 + $urandom % 1500;
        stall[p] = 1;
      end
    end

    if (inj_q.size() < 3 && ($urandom % 1000) < 3) begin
      inj_q.push_back('{stream: StreamW'($urandom), reason: InjReasonW'($urandom)});
    end
    if (($urandom % 100_000) < 5) mask_want = NumPorts'($urandom) | NumPorts'(1);
  end

  for (int p = 0; p < NumPorts; p++) begin
    stall[p] = 0;
    link_want[p] = 1'b1;
  end
  jitter_pct = 0;
  $display("random: %0d stops, %0d words out, truncated %0d, dropped %0d, abandoned %0d",
           all_stops.size(), n_words_at.sum(), n_trunc_seen, n_drops, n_abandoned);
  if (all_stops.size() < run_cycles / 1000) fail("too few stops in the random run");
endtask

// ===========================================================================
// Dispatch
// ===========================================================================

task automatic run_test(string name);
  case (name)
    "all_ports":    test_all_ports();
    "same_cycle":   test_same_cycle();
    "busy_egress":  test_busy_egress();
    "egress_down":  test_egress_down();
    "ingress_bad":  test_ingress_bad();
    "ingress_down": test_ingress_down();
    "too_long":     test_too_long();
    "inject":       test_inject();
    "inj_hold":     test_inj_hold();
    "b2b":          test_b2b();
    "core_reset":   test_core_reset();
    "registers":    test_registers();
    "random":       test_random();
    default:        fail($sformatf("unknown test %s", name));
  endcase
endtask
