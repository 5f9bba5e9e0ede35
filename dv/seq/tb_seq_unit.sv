// =============================================================================
// tb_seq_unit.sv: sequence unit testbench
// =============================================================================

module tb_seq_unit;
  import sl_pkg::*;
  import seq_ref_pkg::*;
  import tb_verdict_pkg::*;

  localparam int CfgTimeout = 64;
  localparam int MaxErrors = 100;

  // One stage-1 input of the unit. An entry with valid clear is an idle cycle.
  typedef struct {
    bit valid;
    bit drop;
    int stream;
    bit gen;
    bit recover;
    bit has_tag;
    int seq;
  } frame_t;

  typedef enum int {
    AccError,
    AccTick,
    AccCtrl,
    AccStatus,
    AccCount
  } acc_kind_e;

  // A frame end on its way to the unit, with the cycle and port it ends on
  typedef struct {
    int     at;
    int     port;
    bit     pre;
    frame_t f;
  } arrival_t;

  typedef struct {
    logic [CfgAddrW-1:0] addr;
    bit                  write;
    logic [31:0]         wdata;
  } acc_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                      clk;
  logic                      rst_n;
  logic                      frame_valid;
  logic                      frame_drop;
  logic        [StreamW-1:0] frame_stream;
  logic                      frame_gen;
  logic                      frame_recover;
  logic                      frame_tagged;
  logic        [   SeqW-1:0] frame_seq;
  logic                      discard;
  logic                      gen_valid;
  logic        [   SeqW-1:0] gen_seq;
  logic                      hold;
  sl_cfg_req_t               cfg_req;
  sl_cfg_rsp_t               cfg_rsp;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sl_seq_unit dut (
      .clk_i          (clk),
      .rst_n_i        (rst_n),
      .frame_valid_i  (frame_valid),
      .frame_drop_i   (frame_drop),
      .frame_stream_i (frame_stream),
      .frame_gen_i    (frame_gen),
      .frame_recover_i(frame_recover),
      .frame_tagged_i (frame_tagged),
      .frame_seq_i    (frame_seq),
      .discard_o      (discard),
      .gen_valid_o    (gen_valid),
      .gen_seq_o      (gen_seq),
      .hold_o         (hold),
      .cfg_req_i      (cfg_req),
      .cfg_rsp_o      (cfg_rsp)
  );

  // ===========================================================================
  // Testbench state
  // ===========================================================================

  int               errors;
  int               cycle;
  int               max_cycles;
  string            test_name;
  seq_ref           sref;

  // stimulus
  frame_t           sched      [        $];
  frame_t           in_now;
  bit               hold_seen;
  int               honor_hold;

  // stage 2 of the unit as the reference sees it
  bit               st2_frame;
  bit               st2_op;
  frame_t           st2;

  // configuration access in flight
  acc_t             cfg_q      [        $];
  bit               cfg_busy;
  bit               cfg_drop;
  int               cfg_next;
  acc_t             cur;
  acc_kind_e        cur_kind;
  int               cur_stream;
  int               cur_count;
  int               cur_start;
  bit               cur_wait;
  bit               cur_judged;
  logic      [31:0] cur_data;
  logic      [31:0] read_log   [        $];

  // tallies
  int               n_cls      [ref_cls_e];
  int               n_numbers;
  int               n_reads;
  int               n_held;
  ref_cls_e         last_cls;

  // Classes of the frames judged since the last directed check
  ref_cls_e         cls_log    [        $];

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  // ===========================================================================
  // Register map, from the specification
  // ===========================================================================

  function automatic logic [CfgAddrW-1:0] ctrl_reg(int s);
    return CfgAddrW'(32'h20000 + s * 32'h40 + 32'h38);
  endfunction

  function automatic logic [CfgAddrW-1:0] status_reg(int s);
    return CfgAddrW'(32'h20000 + s * 32'h40 + 32'h3C);
  endfunction

  function automatic logic [CfgAddrW-1:0] count_reg(int s, int c);
    return CfgAddrW'(32'h60000 + s * 32'h40 + 32'h20 + 4 * c);
  endfunction

  localparam logic [CfgAddrW-1:0] TickReg = 20'h00300;

  function automatic acc_kind_e decode(acc_t a, output int s, output int c);
    int off;
    s   = 0;
    c   = 0;
    off = int'(a.addr[5:0]);
    if (a.addr[1:0] != 0) return AccError;
    if (a.addr == TickReg) return AccTick;
    if (a.addr >= 20'h20000 && a.addr < 20'h40000) begin
      s = int'((a.addr - 20'h20000) >> 6);
      if (s >= NumStreams) return AccError;
      if (off == 'h38) return AccCtrl;
      if (off == 'h3C && !a.write) return AccStatus;
      return AccError;
    end
    if (a.addr >= 20'h60000 && a.addr < 20'h64000) begin
      s = int'((a.addr - 20'h60000) >> 6);
      c = (off - 'h20) / 4;
      if (s >= NumStreams || off < 'h20 || off > 'h38 || a.write) return AccError;
      return AccCount;
    end
    return AccError;
  endfunction

  function automatic bit is_op(frame_t f);
    return f.valid && !f.drop && (f.gen || (f.recover && f.has_tag));
  endfunction

  // ===========================================================================
  // Drive, at the falling edge of each cycle
  // ===========================================================================

  function automatic void drive();
    frame_t f;
    f = '{default: 0};
    if (sched.size() > 0) begin
      // The enqueue pipeline leaves the cycle after a held one free
      if (hold_seen && sched[0].valid && $urandom_range(0, 99) < honor_hold) begin
        n_held++;
      end else begin
        f = sched.pop_front();
      end
    end
    in_now        = f;
    frame_valid   = f.valid;
    frame_drop    = f.drop;
    frame_stream  = StreamW'(f.stream);
    frame_gen     = f.gen;
    frame_recover = f.recover;
    frame_tagged  = f.has_tag;
    frame_seq     = SeqW'(f.seq);
    if (!f.valid) begin
      frame_stream = StreamW'($urandom);
      frame_seq    = SeqW'($urandom);
    end

    if (cfg_drop) begin
      cfg_req.valid = 1'b0;
      cfg_drop = 1'b0;
    end else if (!cfg_busy && cfg_q.size() > 0 && cycle >= cfg_next) begin
      cur = cfg_q.pop_front();
      cur_kind = decode(cur, cur_stream, cur_count);
      cur_start = cycle;
      cur_wait = (cur_kind inside {AccCtrl, AccStatus, AccCount});
      cur_judged = 1'b0;
      cfg_busy = 1'b1;
      cfg_req.valid = 1'b1;
      cfg_req.write = cur.write;
      cfg_req.addr = cur.addr;
      cfg_req.wdata = cur.wdata;
      if (cur_kind == AccError) cur_data = '0;
      if (cur_kind == AccTick) cur_data = cur.write ? '0 : 32'(sref.tick_ns);
    end
  endfunction

  // ===========================================================================
  // Observe, once the inputs of the cycle have settled
  // ===========================================================================

  function automatic void observe_cfg();
    if (cfg_rsp.done && !cfg_busy) fail("answer without an access");
    if (!cfg_busy) return;
    if (!cfg_rsp.done) begin
      if (cycle - cur_start > CfgTimeout) begin
        fail($sformatf("no answer for address 0x%05h", cur.addr));
        cfg_busy = 1'b0;
        cfg_drop = 1'b1;
      end
      return;
    end
    cfg_busy = 1'b0;
    cfg_drop = 1'b1;
    cfg_next = cycle + 2;
    if (cur_wait || (cur_kind inside {AccCtrl, AccStatus, AccCount} && !cur_judged)) begin
      fail($sformatf("address 0x%05h answered before its stage 2", cur.addr));
      return;
    end
    if (cfg_rsp.err !== (cur_kind == AccError)) begin
      fail($sformatf("address 0x%05h write %0d: err %0b", cur.addr, cur.write, cfg_rsp.err));
    end else if (cfg_rsp.rdata !== cur_data) begin
      fail($sformatf(
           "address 0x%05h write %0d: data 0x%08h, expected 0x%08h",
           cur.addr,
           cur.write,
           cfg_rsp.rdata,
           cur_data
           ));
    end
    if (!cur.write && cur_kind != AccError) begin
      n_reads++;
      read_log.push_back(cfg_rsp.rdata);
    end
    // The answer cycle is the first of the new tick period
    if (cur_kind == AccTick && cur.write) sref.set_tick_ns(longint'(cur.wdata));
  endfunction

  function automatic void judge_stage2();
    bit       exp_discard;
    bit       exp_gen;
    int       exp_number;
    ref_cls_e cls;
    exp_discard = 1'b0;
    exp_gen = 1'b0;
    exp_number = 0;
    cls = RefNone;
    if (st2_frame) begin
      if (st2.recover && st2.has_tag) cls = sref.judge(st2.stream, st2.seq);
      exp_discard = ref_discards(cls);
      // A discarded frame is shown the number without taking it
      exp_gen = st2.gen;
      if (st2.gen && !exp_discard) begin
        exp_number = sref.take_number(st2.stream);
        n_numbers++;
      end else if (st2.gen) begin
        exp_number = sref.gen[st2.stream];
      end
      n_cls[cls]++;
      last_cls = cls;
      if (cls != RefNone) cls_log.push_back(cls);
    end else if (st2_op) begin
      case (cur_kind)
        AccCtrl: begin
          if (cur.write) begin
            sref.write_ctrl(cur_stream, cur.wdata);
            cur_data = '0;
          end else begin
            cur_data = sref.read_ctrl(cur_stream);
          end
        end
        AccStatus: cur_data = sref.read_status(cur_stream);
        default:   cur_data = sref.read_count(cur_stream, cur_count);
      endcase
      cur_judged = 1'b1;
    end
    if (discard !== exp_discard || gen_valid !== exp_gen ||
        (exp_gen && gen_seq !== SeqW'(exp_number))) begin
      fail($sformatf(
           "stream %0d seq %0d (%s): discard %b gen %b number %0d, expected %b %b %0d",
           st2.stream,
           st2.seq,
           cls.name(),
           discard,
           gen_valid,
           gen_seq,
           exp_discard,
           exp_gen,
           exp_number
           ));
    end
  endfunction

  function automatic void observe();
    bit tick;
    bit pending;
    observe_cfg();
    tick = sref.tick_of_cycle();

    // The frame or access that entered stage 1 last cycle is judged now, on
    // the ages before this cycle's tick
    judge_stage2();
    sref.advance(tick);

    // What enters stage 1 in this cycle. An access waits from the cycle after
    // the one that took its request.
    pending = cur_wait && cycle > cur_start;
    if (hold !== pending) fail($sformatf("hold %b with an access pending %b", hold, pending));
    st2_frame = is_op(in_now);
    st2_op = 1'b0;
    st2 = in_now;
    if (!st2_frame && pending) begin
      st2_op   = 1'b1;
      cur_wait = 1'b0;
    end
    hold_seen = hold;
  endfunction

  bit engine_on;

  initial begin
    engine_on = 1'b0;
    wait (engine_on);
    forever begin
      @(negedge clk);
      cycle++;
      drive();
      #1;
      observe();
      if (cycle > max_cycles) begin
        $display("TEST FAILED: cycle limit %0d reached", max_cycles);
        $fatal(1, "cycle limit reached");
      end
    end
  end

  // ===========================================================================
  // Scenario helpers
  // ===========================================================================

  // Returns after the observation of the next cycle
  task automatic step();
    @(negedge clk);
    #2;
  endtask

  task automatic run(int n);
    repeat (n) step();
  endtask

  function automatic frame_t rec_frame(int s, int seq);
    frame_t f;
    f = '{valid: 1, drop: 0, stream: s, gen: 0, recover: 1, has_tag: 1, seq: seq % SeqSpace};
    return f;
  endfunction

  function automatic frame_t idle_frame();
    frame_t f;
    f = '{default: 0};
    return f;
  endfunction

  function automatic void send(frame_t f);
    sched.push_back(f);
  endfunction

  function automatic void idle(int n);
    repeat (n) sched.push_back(idle_frame());
  endfunction

  function automatic void cfg(logic [CfgAddrW-1:0] addr, bit write, logic [31:0] wdata);
    acc_t a;
    a.addr  = addr;
    a.write = write;
    a.wdata = wdata;
    cfg_q.push_back(a);
  endfunction

  // Every frame, access and answer is through the pipeline
  task automatic settle();
    int t0;
    t0 = cycle;
    while (sched.size() > 0 || cfg_q.size() > 0 || cfg_busy || cfg_drop) begin
      step();
      if (cycle - t0 > 200000) begin
        $display("TEST FAILED: stimulus does not drain");
        $fatal(1);
      end
    end
    run(4);
  endtask

  task automatic set_ctrl(int s, int len, int timeout);
    cfg(ctrl_reg(s), 1, {16'(timeout), 10'h0, 6'(len)});
    settle();
  endtask

  task automatic set_tick(int ns);
    cfg(TickReg, 1, ns);
    settle();
  endtask

  // Reads every register of a stream and compares in the answer
  task automatic check_stream(int s);
    cfg(ctrl_reg(s), 0, 0);
    cfg(status_reg(s), 0, 0);
    for (int c = 0; c < NumRefCounters; c++) cfg(count_reg(s, c), 0, 0);
    settle();
  endtask

  // A directed outcome, besides the reference's own checks
  function automatic void expect_cls(ref_cls_e cls, string what);
    if (last_cls != cls) fail($sformatf("%s: %s, expected %s", what, last_cls.name(), cls.name()));
  endfunction

  // Sends one frame and returns once it has been judged
  task automatic judge_one(frame_t f);
    send(f);
    settle();
  endtask

  function automatic void expect_log(ref_cls_e exp[$], string what);
    string got;
    string want;
    bit    same;
    same = cls_log.size() == exp.size();
    got  = "";
    want = "";
    foreach (cls_log[i]) got = {got, " ", cls_log[i].name()};
    foreach (exp[i]) begin
      want = {want, " ", exp[i].name()};
      if (same && cls_log[i] != exp[i]) same = 1'b0;
    end
    if (!same) fail($sformatf("%s: judged%s, expected%s", what, got, want));
    cls_log.delete();
  endfunction

  // Whether cycle (now + ahead) carries a tick, by the reference's period
  function automatic bit tick_ahead(int ahead);
    int phase;
    bit tick;
    phase = sref.tick_phase;
    tick  = 1'b0;
    if (sref.tick_cycles == 0) return 1'b0;
    for (int j = 1; j <= ahead; j++) begin
      phase++;
      tick = phase > sref.tick_cycles;
      if (tick) phase = 1;
    end
    return tick;
  endfunction

  // Age of stream s at stage 2 for a frame sent now, which is driven in the
  // next cycle and judged in the one after
  function automatic int age_at_judge(int s);
    int a;
    a = sref.age[s] + int'(tick_ahead(1));
    return (a > MaxAge) ? MaxAge : a;
  endfunction

  // Waits until a frame sent now is judged on the given age, and tells
  // whether that cycle also ticks
  task automatic wait_age(int s, int target, bit tick_in_cycle);
    int t0;
    t0 = cycle;
    while (!(age_at_judge(
        s
    ) == target && tick_ahead(
        2
    ) == tick_in_cycle)) begin
      if (age_at_judge(s) > target) begin
        fail($sformatf("stream %0d is past age %0d", s, target));
        return;
      end
      step();
      if (cycle - t0 > 100000) begin
        fail($sformatf("stream %0d never reaches age %0d", s, target));
        return;
      end
    end
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  // S1 to S3 of the protocol model
  task automatic test_s_cases();
    int s;
    int n;
    frame_t f;

    // S1, where the second frame takes the state from stage 3
    s = 3;
    set_ctrl(s, 8, 0);
    send(rec_frame(s, 100));
    send(rec_frame(s, 101));
    settle();
    expect_log('{RefReset, RefInOrder}, "S1 in order");
    for (int k = 0; k < 4; k++) begin
      int d[4] = '{0, 3, -2, 8};
      set_ctrl(s, 8, 0);
      cls_log.delete();
      send(rec_frame(s, 7000));
      send(rec_frame(s, 7000 + d[k]));
      settle();
      case (k)
        0: expect_log('{RefReset, RefDuplicate}, "S1 duplicate");
        1: expect_log('{RefReset, RefAhead}, "S1 ahead");
        2: expect_log('{RefReset, RefLate}, "S1 late");
        default: expect_log('{RefReset, RefRogue}, "S1 rogue");
      endcase
    end

    // S1 with a generating stream, which gives numbers 0 and 1
    f = rec_frame(NumStreams - 1, 0);
    f.recover = 0;
    f.gen = 1;
    send(f);
    send(f);
    settle();
    cls_log.delete();

    // S2 with one idle cycle between, so the write-back register is used
    s = 5;
    set_ctrl(s, 8, 0);
    send(rec_frame(s, 200));
    idle(1);
    send(rec_frame(s, 201));
    settle();
    expect_log('{RefReset, RefInOrder}, "S2 in order");
    set_ctrl(s, 8, 0);
    send(rec_frame(s, 300));
    idle(1);
    send(rec_frame(s, 300));
    idle(1);
    send(rec_frame(s, 299));
    idle(2);
    send(rec_frame(s, 299));
    settle();
    expect_log('{RefReset, RefDuplicate, RefLate, RefDuplicate}, "S2 duplicates");

    // S3 after reset, both replicas as the first two frames of the stream
    s = NumStreams / 2;
    send(rec_frame(s, 4242));
    send(rec_frame(s, 4242));
    settle();
    expect_log('{RefReset, RefDuplicate}, "S3 after reset");

    // S3 after a SEQ_CTRL write
    set_ctrl(s, 4, 0);
    send(rec_frame(s, 4243 + 100));
    send(rec_frame(s, 4243 + 100));
    settle();
    expect_log('{RefReset, RefDuplicate}, "S3 after a SEQ_CTRL write");

    // S3 after a timeout
    set_tick(25);
    set_ctrl(s, 4, 2);
    send(rec_frame(s, 10));
    settle();
    wait_age(s, 2, 1'b0);
    send(rec_frame(s, 11));
    send(rec_frame(s, 11));
    settle();
    expect_log('{RefReset, RefReset, RefDuplicate}, "S3 after a timeout");

    // The same with one idle cycle between the replicas
    n = 60000;
    wait_age(s, 3, 1'b1);
    send(rec_frame(s, n));
    idle(1);
    send(rec_frame(s, n));
    settle();
    expect_log('{RefReset, RefDuplicate}, "S3 after a timeout, one cycle apart");
  endtask

  // Two paths deliver every number once each
  task automatic test_replicas();
    int streams[3];
    int next[3];
    int t;
    arrival_t arrivals[$];
    int    pairs;
    int    same_cycle;

    streams = '{1, NumStreams - 2, 9};
    set_ctrl(streams[0], 16, 0);
    set_ctrl(streams[1], 32, 0);
    set_ctrl(streams[2], 8, 0);
    foreach (next[i]) next[i] = $urandom_range(0, 65535);
    t = cycle + 10;
    pairs = 0;
    same_cycle = 0;

    // Each number arrives on two ports. A pair that ends in one cycle is taken
    // lower port first, express before preemptable.
    for (int i = 0; i < 600; i++) begin
      int       k;
      int       gap;
      frame_t   f;
      arrival_t a;
      arrival_t b;
      k = $urandom_range(0, 2);
      f = rec_frame(streams[k], next[k]);
      f.gen = (k != 0);
      next[k] = (next[k] + 1) % SeqSpace;
      gap = $urandom_range(0, 3);
      a = '{at: t, port: $urandom_range(0, NumPorts - 1), pre: 1'($urandom), f: f};
      b = '{at: t + gap, port: 0, pre: 1'($urandom), f: f};
      b.port = (a.port + $urandom_range(1, NumPorts - 1)) % NumPorts;
      arrivals.push_back(a);
      arrivals.push_back(b);
      pairs++;
      if (gap == 0) same_cycle++;
      t += $urandom_range(1, 2);
    end
    arrivals.sort() with (item.at * 2 * NumPorts + item.port * 2 + int'(item.pre));
    foreach (arrivals[i]) send(arrivals[i].f);
    settle();
    for (int k = 0; k < 3; k++) check_stream(streams[k]);
    if (n_cls[RefDuplicate] != pairs) begin
      fail($sformatf("%0d pairs gave %0d duplicates", pairs, n_cls[RefDuplicate]));
    end
    if (n_cls[RefRogue] != 0) fail($sformatf("%0d rogue frames", n_cls[RefRogue]));
    $display("%0d pairs, %0d of them ending in one cycle", pairs, same_cycle);
    cls_log.delete();
  endtask

  // Number wrap and generator wrap in the cycle of a recovery reset
  task automatic test_wrap();
    int     s;
    int     g;
    frame_t f;
    s = 2;
    g = NumStreams - 1;
    set_tick(25);

    // Timed out as the tag wraps, so a reset and not the next number
    set_ctrl(s, 4, 2);
    send(rec_frame(s, 65534));
    send(rec_frame(s, 65535));
    settle();
    wait_age(s, 2, 1'b0);
    send(rec_frame(s, 0));
    send(rec_frame(s, 1));
    settle();
    expect_log('{RefReset, RefInOrder, RefReset, RefInOrder}, "tag wrap at a timeout");

    // One tick short, with the tick in the frame's own cycle, so in order
    set_ctrl(s, 4, 2);
    send(rec_frame(s, 65535));
    settle();
    wait_age(s, 1, 1'b1);
    send(rec_frame(s, 0));
    settle();
    expect_log('{RefReset, RefInOrder}, "tag wrap one tick short of the timeout");

    // The generator reaches 0xFFFF on the frame that resets recovery
    set_ctrl(g, 8, 3);
    for (int n = 1; n < 65536; n++) begin
      f = rec_frame(g, n);
      f.gen = 1;
      send(f);
    end
    settle();
    if (sref.gen[g] != 65535) fail($sformatf("generator at %0d before the wrap", sref.gen[g]));
    cls_log.delete();
    wait_age(g, 3, 1'b1);
    f = rec_frame(g, 0);
    f.gen = 1;
    send(f);
    // SEQ_PASSED passes 65535 here, and is read in the gap behind it
    cfg(count_reg(g, RefPassed), 0, 0);
    idle(1);
    f.seq = 1;
    send(f);
    settle();
    if (read_log[$] !== 32'd65536) fail($sformatf("SEQ_PASSED 0x%08h at 65536", read_log[$]));
    expect_log('{RefReset, RefInOrder}, "generator wrap at a timeout");
    if (sref.gen[g] != 1) fail($sformatf("generator at %0d after the wrap", sref.gen[g]));
    check_stream(g);
    check_stream(s);
  endtask

  // Distances at the edge of the history, for lengths 1 to 32 and clamped ones
  task automatic test_edge();
    int lens [] = '{1, 2, 3, 7, 16, 31, 32, 0, 33, 40, 63};
    int bases[] = '{0, 5, 65535, 65520, 32768, 12345};
    int s;
    s = 4;
    foreach (lens[i]) begin
      int L;
      L = (lens[i] == 0) ? 1 : (lens[i] > 32 ? 32 : lens[i]);
      foreach (bases[j]) begin
        int b;
        b = bases[j];
        // +(L-1) and back to the old latest at -(L-1), then -L
        set_ctrl(s, lens[i], 0);
        send(rec_frame(s, b));
        send(rec_frame(s, b + L - 1));
        send(rec_frame(s, b));
        send(rec_frame(s, b + SeqSpace - 1));
        settle();
        if (L == 1) begin
          expect_log('{RefReset, RefDuplicate, RefDuplicate, RefRogue}, $sformatf(
                     "length %0d base %0d ahead", lens[i], b));
        end else begin
          expect_log('{RefReset, (L == 2) ? RefInOrder : RefAhead, RefDuplicate, RefRogue},
                     $sformatf("length %0d base %0d ahead", lens[i], b));
        end
        // +L, -(L-1) and -L
        set_ctrl(s, lens[i], 0);
        send(rec_frame(s, b));
        send(rec_frame(s, b + L));
        send(rec_frame(s, b + SeqSpace - (L - 1)));
        send(rec_frame(s, b + SeqSpace - L));
        settle();
        expect_log('{RefReset, RefRogue, (L == 1) ? RefDuplicate : RefLate, RefRogue}, $sformatf(
                   "length %0d base %0d behind", lens[i], b));
      end
      check_stream(s);
    end
  endtask

  // Timeouts that expire around frames in the pipeline
  task automatic test_timeout();
    int s;
    s = 6;
    set_tick(25);
    set_ctrl(s, 8, 3);
    send(rec_frame(s, 1000));
    settle();

    // Judged on the age before the tick of its own cycle
    wait_age(s, 2, 1'b1);
    send(rec_frame(s, 1001));
    settle();
    expect_log('{RefReset, RefInOrder}, "age one short with a tick");
    wait_age(s, 3, 1'b0);
    send(rec_frame(s, 1002));
    settle();
    expect_log('{RefReset}, "age at the timeout");

    // Replicas every cycle while the timer runs out: the first one judged
    // after the timeout starts a new history
    for (int i = 0; i < 45; i++) send(rec_frame(s, 1002));
    settle();
    if (cls_log[$] != RefDuplicate || cls_log[0] != RefDuplicate) begin
      fail("replicas across a timeout");
    end
    begin
      int resets;
      resets = 0;
      foreach (cls_log[i]) if (cls_log[i] == RefReset) resets++;
      if (resets != 1) fail($sformatf("replicas across a timeout: %0d resets", resets));
    end
    cls_log.delete();

    // Accepted frames keep the timer short of the timeout
    for (int i = 0; i < 30; i++) begin
      send(rec_frame(s, 1003 + i));
      idle(3);
    end
    settle();
    check_stream(s);
    foreach (cls_log[i]) if (cls_log[i] != RefInOrder) fail("timer ran out between frames");
    cls_log.delete();

    // A tick every cycle and a timeout of one, so the next cycle has expired
    set_tick(1);
    set_ctrl(s, 8, 1);
    send(rec_frame(s, 5));
    send(rec_frame(s, 6));
    send(rec_frame(s, 6));
    idle(1);
    send(rec_frame(s, 7));
    settle();
    expect_log('{RefReset, RefReset, RefReset, RefReset}, "timeout of one tick");

    // A stopped timer never expires, and the age saturates
    set_ctrl(s, 8, 65535);
    send(rec_frame(s, 100));
    settle();
    set_tick(0);
    run(500);
    send(rec_frame(s, 101));
    settle();
    expect_log('{RefReset, RefInOrder}, "stopped timer");
    set_tick(1);
    run(66000);
    send(rec_frame(s, 102));
    settle();
    expect_log('{RefReset}, "saturated age");
    set_ctrl(s, 8, 0);
    send(rec_frame(s, 103));
    settle();
    run(70000);
    send(rec_frame(s, 104));
    settle();
    expect_log('{RefReset, RefInOrder}, "no timeout");
    check_stream(s);
    set_tick(1000);
  endtask

  // Path A and path B lose different frames
  task automatic test_lost_path();
    int s;
    int delivered;
    int twice;
    int next;
    s = 7;
    set_ctrl(s, 16, 0);
    next = 65500;
    delivered = 0;
    twice = 0;
    for (int i = 0; i < 400; i++) begin
      bit lost_a;
      bit lost_b;
      lost_a = ($urandom_range(0, 99) < 10);
      lost_b = ($urandom_range(0, 99) < 10) || (i % 50 == 7);
      if (i % 50 == 7) lost_a = 1'b0;
      if (!lost_a) send(rec_frame(s, next));
      if (!lost_b) begin
        if ($urandom_range(0, 1)) idle(1);
        send(rec_frame(s, next));
      end
      if (!lost_a || !lost_b) delivered++;
      if (!lost_a && !lost_b) twice++;
      next = (next + 1) % SeqSpace;
    end
    settle();
    check_stream(s);
    if (sref.count[s][RefPassed] - 1 > delivered || sref.count[s][RefDuplicates] != twice) begin
      fail($sformatf(
           "passed %0d duplicates %0d for %0d delivered, %0d twice",
           sref.count[s][RefPassed],
           sref.count[s][RefDuplicates],
           delivered,
           twice
           ));
    end
    cls_log.delete();
  endtask

  // Far numbers back to back change nothing, and do not restart the timer
  task automatic test_rogue();
    int s;
    s = 8;
    set_ctrl(s, 8, 0);
    send(rec_frame(s, 500));
    for (int i = 0; i < 24; i++) begin
      int d;
      d = $urandom_range(8, 32768);
      if ($urandom_range(0, 1)) d = -d;
      if (i == 5) d = 32768;
      if (i == 6) d = 8;
      if (i == 7) d = -8;
      send(rec_frame(s, 500 + d + SeqSpace));
    end
    send(rec_frame(s, 501));
    settle();
    if (n_cls[RefRogue] != 24) fail($sformatf("%0d rogue frames of 24", n_cls[RefRogue]));
    if (cls_log[$] != RefInOrder) fail("in-order frame after the rogue burst");
    cls_log.delete();

    // A rogue burst across a timeout, after which the first frame resets
    set_tick(5);
    set_ctrl(s, 8, 4);
    send(rec_frame(s, 600));
    for (int i = 0; i < 40; i++) send(rec_frame(s, 600 + 100 + i));
    settle();
    begin
      int resets;
      resets = 0;
      foreach (cls_log[i]) if (cls_log[i] == RefReset) resets++;
      if (cls_log[1] != RefRogue || cls_log[$] != RefInOrder || resets != 2) begin
        fail("rogue burst across a timeout");
      end
    end
    cls_log.delete();
    check_stream(s);
    set_tick(1000);
  endtask

  // Frames dropped under reasons 1 to 4 change no state and take no number
  task automatic test_port_reset();
    int     s;
    frame_t f;
    frame_t d;
    s = 10;
    set_ctrl(s, 8, 0);
    for (int n = 0; n < 200; n++) begin
      f = rec_frame(s, n);
      f.gen = 1;
      d = f;
      d.drop = 1;
      // the replica on the port being reset arrives cut, ahead of the good one
      if (n % 20 >= 5 && n % 20 < 12) begin
        send(d);
        if (n % 3 == 0) send(d);
        send(f);
      end else begin
        send(f);
        send(f);
      end
      if (n % 7 == 0) begin
        d.seq = $urandom_range(0, 65535);
        send(d);
      end
    end
    settle();
    if (sref.gen[s] != 200) fail($sformatf("generator at %0d after 200 numbers", sref.gen[s]));
    if (n_cls[RefRogue] != 0 || n_cls[RefLate] != 0 || n_cls[RefAhead] != 0) begin
      fail("dropped frames changed the state");
    end
    check_stream(s);
    cls_log.delete();
  endtask

  // Counters read in the cycles around their increment
  task automatic test_counters();
    int s;
    int other;
    s = 11;
    other = 12;
    honor_hold = 0;
    set_tick(1);
    for (int c = 0; c < NumRefCounters; c++) begin
      for (int slot = 0; slot < 4; slot++) begin
        int base;
        base = (c * 4 + slot) * 100;
        // a timeout of one tick makes every frame after an idle cycle a reset
        set_ctrl(s, 8, (c == RefResets) ? 1 : 0);
        send(rec_frame(s, base));
        settle();
        cfg(count_reg(s, c), 0, 0);
        for (int i = 0; i < 8; i++) begin
          frame_t f;
          case (c)
            RefDuplicates, RefDropRecovery: f = rec_frame(s, base);
            RefOutOfOrder: f = rec_frame(s, base - 1 - i % 3 + SeqSpace);
            RefRogues: f = rec_frame(s, base + 100);
            RefLost: f = rec_frame(s, base + 3 * (i + 1));
            default: f = rec_frame(s, base + i + 1);
          endcase
          if (i == slot) begin
            send(idle_frame());
            if (c == RefResets) send(rec_frame(other, i));
          end
          send(f);
        end
        settle();
        cfg(count_reg(s, c), 0, 0);
        cfg(status_reg(s), 0, 0);
        settle();
      end
    end
    honor_hold = 100;
    set_tick(1000);
    cls_log.delete();
  endtask

  // A SEQ_CTRL write that meets frames of its stream in the pipeline. Frames
  // ahead of its slot are judged on the old state, and the first one behind
  // it starts a new history under the new length.
  task automatic test_ctrl_meet();
    int s;
    s = 13;
    honor_hold = 0;
    for (int slot = 0; slot < 5; slot++) begin
      int       base;
      ref_cls_e want [$];
      base = 1000 * (slot + 1);
      set_ctrl(s, 8, 0);
      send(rec_frame(s, base));
      settle();
      cls_log.delete();
      cfg(ctrl_reg(s), 1, 32'(4));
      // The number just ahead of the first frame behind the write is a probe.
      // The new history has not seen it, so it is accepted once more.
      for (int i = 0; i < 8; i++) begin
        if (i == slot && slot > 0) idle(1);
        send(rec_frame(s, base + 1 + i));
        want.push_back((i == slot && slot > 0) ? RefReset : RefInOrder);
        if (i == slot && slot > 0) begin
          send(rec_frame(s, base + i));
          want.push_back(RefLate);
        end
      end
      // with no free cycle among them, the write waits for the gap after them
      if (slot == 0) idle(1);
      send(rec_frame(s, base + 9));
      want.push_back((slot == 0) ? RefReset : RefInOrder);
      send(rec_frame(s, base + 8));
      want.push_back((slot == 0) ? RefLate : RefDuplicate);
      settle();
      expect_log(want, $sformatf("SEQ_CTRL write in slot %0d", slot));
      check_stream(s);
    end
    honor_hold = 100;
  endtask

  // Register map, reset values and refused accesses
  task automatic test_regs();
    cfg(TickReg, 0, 0);
    cfg(ctrl_reg(0), 0, 0);
    cfg(status_reg(NumStreams - 1), 0, 0);
    cfg(count_reg(0, 0), 0, 0);
    cfg(count_reg(NumStreams - 1, 6), 0, 0);
    settle();
    foreach (read_log[i]) begin
      logic [31:0] want;
      want = (i == 0) ? 32'd1000 : 32'd0;
      if (read_log[i] !== want) fail($sformatf("reset value %0d: 0x%08h", i, read_log[i]));
    end

    // clamped lengths and reserved bits
    foreach (read_log[i]) read_log.delete(i);
    read_log.delete();
    cfg(ctrl_reg(1), 1, 32'hFFFF_FFFF);
    cfg(ctrl_reg(1), 0, 0);
    cfg(ctrl_reg(2), 1, 32'h0001_0021);
    cfg(ctrl_reg(2), 0, 0);
    cfg(ctrl_reg(3), 1, 32'h1234_0020);
    cfg(ctrl_reg(3), 0, 0);
    cfg(ctrl_reg(4), 1, 32'h0000_FFC0);
    cfg(ctrl_reg(4), 0, 0);
    cfg(TickReg, 1, 32'hFFFF_FFFF);
    cfg(TickReg, 0, 0);
    cfg(TickReg, 1, 0);
    cfg(TickReg, 0, 0);
    cfg(TickReg, 1, 7);
    cfg(TickReg, 0, 0);
    settle();
    begin
      logic [31:0] want[$] = '{
          32'hFFFF_0020,
          32'h0001_0020,
          32'h1234_0020,
          32'h0000_0000,
          32'hFFFF_FFFF,
          32'h0,
          32'd7
      };
      foreach (want[i]) begin
        if (i >= read_log.size() || read_log[i] !== want[i]) begin
          fail($sformatf(
               "read back %0d: 0x%08h, expected 0x%08h",
               i,
               (i < read_log.size()) ? read_log[i] : 32'hx,
               want[i]
               ));
        end
      end
    end

    // refused: every one answers SLVERR and changes nothing
    cfg(status_reg(0), 1, 32'h1);
    cfg(count_reg(0, 0), 1, 32'h1);
    cfg(CfgAddrW'(32'h60000 + 32'h3C), 0, 0);
    cfg(CfgAddrW'(32'h60000 + 32'h1C), 0, 0);
    cfg(CfgAddrW'(32'h20000 + 32'h30), 0, 0);
    cfg(CfgAddrW'(32'h20000 + 32'h34), 1, 1);
    cfg(CfgAddrW'(32'h2003A), 0, 0);
    cfg(CfgAddrW'(32'h00304), 0, 0);
    cfg(CfgAddrW'(32'h003FC), 1, 0);
    cfg(CfgAddrW'(32'h00302), 0, 0);
    cfg(CfgAddrW'(32'h20000 + NumStreams * 32'h40 + 32'h38), 0, 0);
    cfg(CfgAddrW'(32'h60000 + NumStreams * 32'h40 + 32'h20), 0, 0);
    cfg(CfgAddrW'(32'h70000), 0, 0);
    settle();
    for (int s = 0; s < 5; s++) check_stream(s);
    set_tick(1000);
  endtask

  // Several streams at up to one frame per cycle, with register traffic
  task automatic test_random(int nframes);
    int streams[8];
    bit gen_of[8];
    bit rec_of[8];
    int next[8];
    int t;
    int sent;
    arrival_t arrivals[$];

    foreach (streams[i]) begin
      bit dup;
      do begin
        streams[i] = $urandom_range(0, NumStreams - 1);
        dup = 1'b0;
        for (int j = 0; j < i; j++) if (streams[j] == streams[i]) dup = 1'b1;
      end while (dup);
      gen_of[i] = 1'($urandom);
      rec_of[i] = ($urandom_range(0, 3) != 0);
      next[i]   = $urandom_range(0, 65535);
      cfg(ctrl_reg(streams[i]), 1, {16'($urandom_range(0, 12)), 10'h0, 6'($urandom_range(0, 40))});
    end
    cfg(TickReg, 1, $urandom_range(1, 40));
    settle();
    honor_hold = 70;
    sent = 0;
    while (sent < nframes) begin
      int chunk;
      chunk = (nframes - sent > 400) ? 400 : nframes - sent;
      t = 0;
      arrivals.delete();
      for (int i = 0; i < chunk; i++) begin
        int     k;
        frame_t f;
        k = $urandom_range(0, 7);
        f = rec_frame(streams[k], next[k]);
        f.gen = gen_of[k];
        f.recover = rec_of[k];
        f.has_tag = ($urandom_range(0, 99) >= 3);
        next[k] = (next[k] + (($urandom_range(0, 99) < 3) ? $urandom_range(2, 40) : 1)) % SeqSpace;
        if ($urandom_range(0, 99) < 2) f.seq = $urandom_range(0, 65535);
        for (int path = 0; path < 2; path++) begin
          frame_t r;
          r = f;
          if ($urandom_range(0, 99) < 6) continue;
          r.drop = ($urandom_range(0, 99) < 5);
          arrivals.push_back('{at: t + $urandom_range(0, 6), port: path, pre: 1'b0, f: r});
        end
        t += $urandom_range(0, 2);
      end
      arrivals.sort() with (item.at);
      foreach (arrivals[i]) begin
        send(arrivals[i].f);
        if ($urandom_range(0, 99) < 10) idle(1);
      end
      sent += chunk;

      // register traffic while the frames go through
      for (int i = 0; i < 6; i++) begin
        int k;
        int pick;
        k = $urandom_range(0, 7);
        pick = $urandom_range(0, 99);
        if (pick < 5) begin
          cfg(ctrl_reg(streams[k]), 1, {16'($urandom_range(0, 12)), 10'h0, 6'($urandom_range(0, 40))
              });
        end else if (pick < 8) begin
          cfg(TickReg, 1, ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(1, 40));
        end else if (pick < 30) begin
          cfg(status_reg(streams[k]), 0, 0);
        end else if (pick < 40) begin
          cfg(ctrl_reg(streams[k]), 0, 0);
        end else begin
          cfg(count_reg(streams[k], $urandom_range(0, NumRefCounters - 1)), 0, 0);
        end
      end
      while (sched.size() > 50) step();
    end
    settle();
    cls_log.delete();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int nframes;
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("frames=%d", nframes)) nframes = 20000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;

    sref = new();
    honor_hold = 100;
    hold_seen = 1'b0;
    st2_frame = 1'b0;
    st2_op = 1'b0;
    cfg_busy = 1'b0;
    cfg_drop = 1'b0;
    cfg_next = 0;
    cur_wait = 1'b0;
    n_numbers = 0;
    n_reads = 0;
    n_held = 0;
    last_cls = RefNone;
    for (int c = RefNone; c <= RefRogue; c++) n_cls[ref_cls_e'(c)] = 0;

    rst_n = 1'b0;
    frame_valid = 1'b0;
    frame_drop = 1'b0;
    frame_stream = '0;
    frame_gen = 1'b0;
    frame_recover = 1'b0;
    frame_tagged = 1'b0;
    frame_seq = '0;
    cfg_req = '0;

    // The cycle in which reset is released is the first of the tick period
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    engine_on = 1'b1;
    #2;

    case (test_name)
      "s_cases":    test_s_cases();
      "replicas":   test_replicas();
      "wrap":       test_wrap();
      "edge":       test_edge();
      "timeout":    test_timeout();
      "lost_path":  test_lost_path();
      "rogue":      test_rogue();
      "port_reset": test_port_reset();
      "counters":   test_counters();
      "ctrl_meet":  test_ctrl_meet();
      "regs":       test_regs();
      "random":     test_random(nframes);
      default:      fail($sformatf("unknown test %s", test_name));
    endcase

    // Every stream that was reached, read in full against the reference
    settle();
    for (int s = 0; s < NumStreams; s++) if (sref.touched[s]) check_stream(s);
    cfg(TickReg, 0, 0);
    settle();

    $display("cycles %0d, numbers %0d, reads %0d, held cycles %0d", cycle, n_numbers, n_reads,
             n_held);
    for (int c = RefNone; c <= RefRogue; c++) begin
      ref_cls_e cls;
      cls = ref_cls_e'(c);
      $display("  %-12s %0d", cls.name(), n_cls[cls]);
    end
    end_test(errors, $sformatf("%0d errors", errors));
  end

endmodule
