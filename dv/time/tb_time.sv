// =============================================================================
// tb_time.sv: testbench of the core time logic and the port time replicas
// =============================================================================

module tb_time;
  import sl_pkg::*;
  import sl_rx_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned NumRep = 2;
  localparam int unsigned FxFracW = 48;
  localparam int unsigned Ring = 64;
  localparam real LockLimitNs = 20000.0;
  localparam real ErrLimitNs = 0.25;
  localparam real CheckDelayNs = 200.0;
  localparam real WatchdogNs = 2_000_000.0;

  // Times of the model in 2^-48 ns
  typedef logic signed [127:0] fx_t;

  localparam fx_t FxOne = fx_t'(1) <<< FxFracW;

  function automatic fx_t ns_to_fx(real ns);
    fx_t result;
    real whole;
    real part;
    whole = $floor(ns);
    part = ns - whole;
    result = (fx_t'(longint'(whole)) <<< FxFracW) +
        fx_t'(longint'($floor(part * 281474976710656.0)));
    return result;
  endfunction

  function automatic real fx_to_ns(fx_t value);
    return real'(longint'(value >>> 16)) / 4294967296.0;
  endfunction

  // A time value of the design, 2^-16 ns in 80 bits, two's complement
  function automatic fx_t time_to_fx(logic [TimeW-1:0] value);
    return fx_t'(signed'({{(128 - TimeW) {value[TimeW-1]}}, value})) <<< 32;
  endfunction

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                         core_clk = 1'b0;
  logic            [NumRep-1:0] port_clk = '0;
  logic                         core_rst_in_n = 1'b1;
  logic            [NumRep-1:0] port_rst_in_n = '1;
  logic                         core_rst_n;
  logic            [NumRep-1:0] port_rst_n;

  sl_time_t                     ptp_time;
  logic                         ptp_valid;
  sl_time_ctl_t                 ctl;
  sl_time_epochs_t              epochs;
  logic            [NumRep-1:0] locked_core;
  sl_tstamp_t                   stamp                [NumRep];

  real                          core_period;
  real                          port_period          [NumRep];

  // ===========================================================================
  // Device under test
  // ===========================================================================

  sl_reset_sync u_core_rst (
      .clk_i  (core_clk),
      .rst_n_i(core_rst_in_n),
      .rst_n_o(core_rst_n)
  );

  sl_time_core u_core (
      .clk_i           (core_clk),
      .rst_n_i         (core_rst_n),
      .ptp_time_i      (ptp_time),
      .ptp_time_valid_i(ptp_valid),
      .ctl_o           (ctl),
      .epochs_o        (epochs)
  );

  for (genvar p = 0; p < NumRep; p++) begin : g_rep
    sl_reset_sync u_port_rst (
        .clk_i  (port_clk[p]),
        .rst_n_i(port_rst_in_n[p]),
        .rst_n_o(port_rst_n[p])
    );

    sl_time_replica u_replica (
        .clk_core_i  (core_clk),
        .rst_core_n_i(core_rst_n),
        .ctl_i       (ctl),
        .locked_o    (locked_core[p]),
        .clk_port_i  (port_clk[p]),
        .rst_port_n_i(port_rst_n[p]),
        .time_o      (stamp[p])
    );
  end

  // The receive decoder of port 0 takes the stamps as the MAC does
  logic         [XgmiiDataW-1:0] xgmii_rxd = {XgmiiLanes{XgmiiIdle}};
  logic         [ XgmiiCtlW-1:0] xgmii_rxc = '1;
  logic                          mac_word_valid;
  sl_rx_word_t                   mac_word;
  sl_rx_start_t                  mac_start;

  sl_rx_decode u_decode (
      .clk_i       (port_clk[0]),
      .rst_n_i     (port_rst_n[0]),
      .xgmii_rxd_i (xgmii_rxd),
      .xgmii_rxc_i (xgmii_rxc),
      .time_i      (stamp[0]),
      .word_valid_o(mac_word_valid),
      .word_o      (mac_word),
      .start_o     (mac_start)
  );

  // ===========================================================================
  // Reporting
  // ===========================================================================

  int unsigned errors = 0;
  string       test;
  bit          verbose = 1'b0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $error("%t: %s", $realtime, msg);
  endfunction

  // ===========================================================================
  // Clocks
  // ===========================================================================

  initial begin
    int  ppm;
    real phase;
    if (!$value$plusargs("core_ppm=%d", ppm)) ppm = 0;
    core_period = 2.5 / (1.0 + ppm * 1.0e-6);
    phase = $urandom_range(0, 1_000_000) / 1_000_000.0 * core_period;
    #(phase);
    forever #(core_period / 2.0) core_clk = ~core_clk;
  end

  for (genvar p = 0; p < NumRep; p++) begin : g_clk
    initial begin
      int    ppm;
      real   phase;
      string name;
      name = $sformatf("port%0d_ppm=%%d", p);
      if (!$value$plusargs(name, ppm)) ppm = 0;
      port_period[p] = 6.4 / (1.0 + ppm * 1.0e-6);
      phase = $urandom_range(0, 1_000_000) / 1_000_000.0 * port_period[p];
      #(phase);
      forever #(port_period[p] / 2.0) port_clk[p] = ~port_clk[p];
    end
  end

  // ===========================================================================
  // Time source
  // ===========================================================================

  // ptp time of the last core edge and the increment of the interval after it;
  // between edges time runs linearly
  fx_t     ptp_fx;
  fx_t     rate_fx;
  fx_t     slew_fx;
  fx_t     inc_now;
  realtime edge_t;
  longint  cyc = 0;
  realtime edge_times          [Ring];
  bit      valid_now = 1'b1;
  bit      step_pending = 1'b0;
  fx_t     step_fx;

  typedef struct {
    longint at_edge;
    fx_t    value;
    bit     done;
  } step_t;

  step_t steps[$];

  function automatic fx_t true_time(realtime t);
    real frac;
    frac = (t - edge_t) / core_period;
    return ptp_fx + fx_t'(longint'($floor(real'(longint'(inc_now)) * frac)));
  endfunction

  // ===========================================================================
  // Epoch history of the design
  // ===========================================================================

  typedef struct {
    longint  idx;
    bit      seed;
    fx_t     value;
    realtime eff;
    realtime shown;
  } epoch_rec_t;

  epoch_rec_t                             epoch_list              [$];
  logic        [   EpochW-1:0]            epoch_last;
  longint                                 epoch_idx = 0;
  longint                                 offsets_since_seed = 0;
  fx_t                                    dep_bound;
  longint                                 dep_release = 0;
  longint                                 valid_rise_edge = -1000;
  int unsigned                            offsets_seen = 0;
  int unsigned                            steps_matched = 0;
  logic        [EpochHist-1:0][TimeW-1:0] hist_model;

  task automatic reset_epochs();
    epoch_rec_t rec;
    epoch_list.delete();
    rec = '{idx: 0, seed: 1'b1, value: '0, eff: $realtime, shown: $realtime};
    epoch_list.push_back(rec);
    epoch_last = '0;
    epoch_idx = 0;
    offsets_since_seed = 0;
    hist_model = '0;
  endtask

  // A new epoch shown on the history: check it against the steps and keep it
  task automatic new_epoch(longint shown_edge);
    epoch_rec_t             rec;
    longint                 eff_edge;
    fx_t                    diff;
    bit                     matched;
    logic       [TimeW-1:0] sum;

    if (epochs.epoch != EpochW'(epoch_last + 1'b1)) begin
      fail($sformatf("epoch went from %0d to %0d", epoch_last, epochs.epoch));
    end
    epoch_last = epochs.epoch;
    epoch_idx++;
    eff_edge  = shown_edge - 5;
    rec.idx   = epoch_idx;
    rec.shown = $realtime;
    rec.eff   = edge_times[eff_edge%Ring];

    if (epochs.hist_valid == '0) begin
      rec.seed = 1'b1;
      rec.value = '0;
      offsets_since_seed = 0;
      hist_model = '0;
    end else begin
      rec.seed  = 1'b0;
      rec.value = time_to_fx(epochs.corr[0]);
      offsets_seen++;
      offsets_since_seed++;

      // Exact sums of the newest offsets
      for (int age = EpochHist - 1; age > 0; age--) begin
        hist_model[age] = hist_model[age-1] + epochs.corr[0];
      end
      hist_model[0] = epochs.corr[0];
      for (int age = 1; age <= EpochHist; age++) begin
        if (epochs.hist_valid[age-1] != (offsets_since_seed >= age)) begin
          fail($sformatf(
               "history validity of age %0d is %0b after %0d offsets",
               age,
               epochs.hist_valid[age-1],
               offsets_since_seed
               ));
        end
        if (epochs.hist_valid[age-1] && (epochs.corr[age-1] != hist_model[age-1])) begin
          fail($sformatf(
               "correction of age %0d is %h, the offsets sum to %h",
               age,
               epochs.corr[age-1],
               hist_model[age-1]
               ));
        end
      end

      // The offset answers a step at its edge, or a departure of the copy
      matched = 1'b0;
      foreach (steps[i]) begin
        if (!steps[i].done && !matched && (eff_edge >= steps[i].at_edge) &&
            (eff_edge <= steps[i].at_edge + 2)) begin
          diff = rec.value - steps[i].value;
          if ((diff < ns_to_fx(0.2)) && (diff > -ns_to_fx(0.2))) begin
            matched = 1'b1;
            steps[i].done = 1'b1;
            steps_matched++;
            if (eff_edge != steps[i].at_edge) begin
              $display("%t: note: step of edge %0d answered from edge %0d", $realtime,
                       steps[i].at_edge, eff_edge);
            end
          end
        end
      end
      if (!matched && (eff_edge > valid_rise_edge + 32) &&
          ((rec.value > dep_bound) || (rec.value < -dep_bound))) begin
        fail($sformatf(
             "offset of %.4f ns from edge %0d answers no step and exceeds %.3f ns",
             fx_to_ns(
                 rec.value
             ),
             eff_edge,
             fx_to_ns(
                 dep_bound
             )
             ));
      end
    end
    epoch_list.push_back(rec);
    if (epoch_list.size() > 256) void'(epoch_list.pop_front());
  endtask

  // ===========================================================================
  // Core edge: time source, history and delayed checks
  // ===========================================================================

  typedef struct {
    int                port;
    realtime           t;
    fx_t               truth;
    fx_t               value;
    logic [EpochW-1:0] epoch;
  } check_t;

  check_t checks          [       $];
  real    worst_err = 0.0;
  real    worst_by        [NumRep+1];
  real    sum_by          [NumRep+1];
  longint count_by        [NumRep+1];
  int     worst_port = -1;
  real    worst_at = 0.0;
  longint checked = 0;

  task automatic run_check(check_t chk);
    longint j_idx;
    int     j_pos;
    int     n_later = 0;
    fx_t    ref_fx;
    real    err;
    j_pos = -1;
    for (int i = epoch_list.size() - 1; i >= 0; i--) begin
      if ((j_pos < 0) && (epoch_list[i].shown <= chk.t) &&
          (EpochW'(epoch_list[i].idx) == chk.epoch)) begin
        j_pos = i;
      end
    end
    if (j_pos < 0) begin
      fail($sformatf(
           "port %0d shows epoch %0d, which the history never showed before", chk.port, chk.epoch));
      return;
    end
    j_idx  = epoch_list[j_pos].idx;
    ref_fx = chk.truth;
    for (int i = j_pos + 1; i < epoch_list.size(); i++) begin
      if (epoch_list[i].eff <= chk.t) begin
        if (epoch_list[i].seed) begin
          fail($sformatf("port %0d is locked in epoch %0d, older than a seed", chk.port, j_idx));
          return;
        end
        ref_fx -= epoch_list[i].value;
        n_later++;
      end
    end
    err = fx_to_ns(chk.value - ref_fx);
    checked++;
    sum_by[chk.port] += err;
    count_by[chk.port]++;
    if ((err > worst_by[chk.port]) || (-err > worst_by[chk.port])) begin
      worst_by[chk.port] = (err < 0.0) ? -err : err;
    end
    if ((err > worst_err) || (-err > worst_err)) begin
      worst_err  = (err < 0.0) ? -err : err;
      worst_port = chk.port;
      worst_at   = chk.t;
    end
    if (verbose && ((err > 0.1) || (err < -0.1))) begin
      $display("%t: port %0d stamp at %.3f ns off by %.4f ns (epoch %0d, %0d later offsets)",
               $realtime, chk.port, chk.t, err, j_idx, n_later);
    end
    if ((err > ErrLimitNs) || (err < -ErrLimitNs)) begin
      fail($sformatf(
           "port %0d locked stamp at %.3f ns is off by %.4f ns (epoch %0d)",
           chk.port,
           chk.t,
           err,
           j_idx
           ));
    end
  endtask

  always @(posedge core_clk) begin
    cyc++;
    ptp_fx = ptp_fx + inc_now;
    if (step_pending) begin
      ptp_fx = ptp_fx + step_fx;
      steps.push_back('{at_edge: cyc, value: step_fx, done: 1'b0});
      step_pending = 1'b0;
    end
    edge_t = $realtime;
    edge_times[cyc%Ring] = $realtime;
    inc_now = rate_fx + slew_fx;
    ptp_time  <= valid_now ? ptp_fx[TimeW+31:32] : {$urandom(), $urandom(), 16'($urandom())};
    ptp_valid <= valid_now;

    if (core_rst_n === 1'b1) begin
      if (epochs.epoch !== epoch_last) new_epoch(cyc - 1);
    end
    if (dep_release != 0 && cyc > dep_release) begin
      dep_bound   = ns_to_fx(0.12);
      dep_release = 0;
    end

    // Steps larger than the departure limit must come back as offsets
    foreach (steps[i]) begin
      if (!steps[i].done && (cyc > steps[i].at_edge + 12)) begin
        steps[i].done = 1'b1;
        if ((steps[i].value > ns_to_fx(0.2)) || (steps[i].value < -ns_to_fx(0.2))) begin
          fail($sformatf(
               "step of %.3f ns at edge %0d came back as no offset",
               fx_to_ns(
                   steps[i].value
               ),
               steps[i].at_edge
               ));
        end
      end
    end
    while (steps.size() > 0 && steps[0].done) void'(steps.pop_front());

    while (checks.size() > 0 && (checks[0].t + CheckDelayNs < $realtime)) begin
      run_check(checks.pop_front());
    end
  end

  // ===========================================================================
  // Port edges: stamps, lock and lock time
  // ===========================================================================

  bit          core_gap = 1'b0;
  bit          expect_locked        [NumRep];
  bit          lock_wait            [NumRep];
  realtime     lock_from            [NumRep];
  real         worst_lock = 0.0;
  int          worst_lock_port = -1;
  int unsigned locks                [NumRep];

  // Start of a wait for lock, from the end of a reset or of invalid time
  function automatic void await_lock(int port);
    expect_locked[port] = 1'b0;
    lock_wait[port]     = 1'b1;
    lock_from[port]     = $realtime;
  endfunction

  for (genvar p = 0; p < NumRep; p++) begin : g_check
    always @(posedge port_clk[p]) begin
      sl_tstamp_t seen;
      realtime    t;
      check_t     chk;
      seen = stamp[p];
      t    = $realtime;
      #0.000001;
      if (port_rst_n[p] === 1'b1) begin
        if (seen.locked !== 1'b1 && expect_locked[p]) begin
          fail($sformatf("port %0d lost lock", p));
          expect_locked[p] = 1'b0;
        end
        if (seen.locked === 1'b1) begin
          if (lock_wait[p]) begin
            lock_wait[p]     = 1'b0;
            expect_locked[p] = 1'b1;
            locks[p]++;
            $display("%t: port %0d locked after %.3f us", $realtime, p,
                     (t - lock_from[p]) / 1000.0);
            if ((t - lock_from[p]) > worst_lock) begin
              worst_lock      = t - lock_from[p];
              worst_lock_port = p;
            end
          end
          if (!core_gap) begin
            chk.port  = p;
            chk.t     = t;
            chk.truth = true_time(t);
            chk.value = time_to_fx(seen.stamp);
            chk.epoch = seen.epoch;
            checks.push_back(chk);
          end
        end else if (lock_wait[p] && (t - lock_from[p] > LockLimitNs)) begin
          fail($sformatf(
               "port %0d not locked %.1f us after reset or valid time", p, LockLimitNs / 1000.0));
          lock_wait[p] = 1'b0;
        end
      end
    end
  end

  // Lock seen in the core domain follows the port within a few core cycles
  for (genvar p = 0; p < NumRep; p++) begin : g_core_lock
    int unsigned apart = 0;
    always @(posedge core_clk) begin
      if (core_rst_n === 1'b1 && port_rst_n[p] === 1'b1 && locked_core[p] !== stamp[p].locked) begin
        apart++;
        if (apart == 8) fail($sformatf("port %0d lock in the core domain does not follow", p));
      end else begin
        apart = 0;
      end
    end
  end

  // ===========================================================================
  // Frame stamps through the receive decoder
  // ===========================================================================

  // The stamp of a frame is ptp time at the port edge that samples the word
  // with the delimiter, plus 0.8 ns for each lane before the delimiter's lane
  typedef struct {
    realtime t;
    fx_t     truth;
  } sfd_t;

  sfd_t        sfd_queue       [$];
  int          sfd_lane = -1;
  int unsigned mac_frames = 0;
  int unsigned mac_checked = 0;

  task automatic send_word(logic [XgmiiDataW-1:0] data, logic [XgmiiCtlW-1:0] ctl, int lane);
    @(negedge port_clk[0]);
    xgmii_rxd = data;
    xgmii_rxc = ctl;
    sfd_lane  = lane;
  endtask

  task automatic send_frame(bit lane4, int words);
    logic [XgmiiDataW-1:0] data;
    if (!lane4) begin
      send_word({SfdExpress, {6{PreambleByte}}, XgmiiStart}, 8'h01, 7);
    end else begin
      send_word({{3{PreambleByte}}, XgmiiStart, {4{XgmiiIdle}}}, 8'h1F, -1);
      data = {$urandom(), $urandom()};
      send_word({data[63:32], SfdExpress, {3{PreambleByte}}}, 8'h00, 3);
    end
    for (int i = 0; i < words; i++) begin
      send_word({$urandom(), $urandom()}, 8'h00, -1);
    end
    send_word({{7{XgmiiIdle}}, XgmiiTerminate}, 8'hFF, -1);
    send_word({XgmiiLanes{XgmiiIdle}}, 8'hFF, -1);
    mac_frames++;
  endtask

  // A delimiter counts only when the decoder was out of reset for the whole
  // start of its frame, which spans two words for a start in lane 4
  bit [0:0] mac_up_q;

  always @(posedge port_clk[0]) begin
    int      lane;
    realtime t;
    bit      up;
    lane     = sfd_lane;
    t        = $realtime;
    up       = (port_rst_n[0] === 1'b1) && ((lane != 3) || mac_up_q[0]);
    mac_up_q = port_rst_n[0] === 1'b1;
    #0.000001;
    if (lane >= 0 && up) begin
      sfd_queue.push_back('{t: t, truth: true_time(t) + ns_to_fx(0.8 * lane)});
    end
  end

  always @(posedge port_clk[0]) begin
    check_t chk;
    sfd_t   sfd;
    if (port_rst_n[0] === 1'b1 && mac_word_valid === 1'b1 && mac_word.first) begin
      if (sfd_queue.size() == 0) begin
        fail("the decoder started a frame that was not sent");
      end else begin
        sfd = sfd_queue.pop_front();
        if (mac_start.pre_err || (mac_start.kind != FrameExpress)) begin
          fail("the decoder took a sent frame for a bad one");
        end
        if (mac_start.ts.locked && !core_gap) begin
          chk.port  = NumRep;
          chk.t     = sfd.t;
          chk.truth = sfd.truth;
          chk.value = time_to_fx(mac_start.ts.stamp);
          chk.epoch = mac_start.ts.epoch;
          checks.push_back(chk);
          mac_checked++;
        end
      end
    end
  end

  // Frames alternate at random between a start in lane 0 and in lane 4
  initial begin
    @(posedge port_rst_n[0]);
    forever begin
      repeat ($urandom_range(10, 40)) @(negedge port_clk[0]);
      if (port_rst_n[0] === 1'b1) send_frame($urandom_range(0, 1), $urandom_range(1, 6));
    end
  end

  // Sent frames lost to a port reset
  always @(negedge port_rst_n[0]) sfd_queue.delete();

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Event control on one port clock of a variable index, for two replicas
  if (NumRep != 2) begin : g_rep_check
    $error("port_negedge covers two replicas");
  end

  task automatic port_negedge(int port);
    case (port)
      0: @(negedge port_clk[0]);
      default: @(negedge port_clk[1]);
    endcase
  endtask

  // Port resets release at their own times after the first core reset
  bit release_ports = 1'b0;

  for (genvar p = 0; p < NumRep; p++) begin : g_release
    initial begin
      wait (release_ports);
      #($urandom_range(0, 200));
      @(negedge port_clk[p]);
      port_rst_in_n[p] = 1'b1;
    end
  end

  task automatic wait_ns(real ns);
    #(ns);
  endtask

  task automatic wait_all_locked(real limit_ns);
    realtime start;
    start = $realtime;
    while (1) begin
      bit all;
      all = 1'b1;
      for (int p = 0; p < NumRep; p++) all &= expect_locked[p];
      if (all) break;
      if ($realtime - start > limit_ns) begin
        fail("replicas did not all lock");
        break;
      end
      #(100.0);
    end
  endtask

  task automatic set_rate_ppm(real ppm);
    rate_fx = ns_to_fx(2.5 * (1.0 + ppm * 1.0e-6));
    $display("%t: servo rate %.1f ppm", $realtime, ppm);
  endtask

  // The departure of the copy grows by the change of rate per core cycle until
  // the rate has followed, and an offset is sent at most every third cycle
  task automatic set_slew(real ns_per_cycle);
    real change;
    change  = ns_per_cycle - fx_to_ns(slew_fx);
    change  = (change < 0.0) ? -change : change;
    slew_fx = ns_to_fx(ns_per_cycle < 0.0 ? -ns_per_cycle : ns_per_cycle);
    if (ns_per_cycle < 0.0) slew_fx = -slew_fx;
    dep_bound = ns_to_fx(0.12 + 3.0 * change);
    $display("%t: slew %.3f ns per cycle", $realtime, ns_per_cycle);
  endtask

  task automatic step(real ns);
    @(negedge core_clk);
    step_fx = ns_to_fx(ns < 0.0 ? -ns : ns);
    if (ns < 0.0) step_fx = -step_fx;
    step_pending = 1'b1;
    $display("%t: step of %.3f ns", $realtime, ns);
    @(posedge core_clk);
  endtask

  task automatic drop_valid(real ns);
    @(negedge core_clk);
    valid_now = 1'b0;
    for (int p = 0; p < NumRep; p++) expect_locked[p] = 1'b0;
    $display("%t: time invalid for %.0f ns", $realtime, ns);
    #(ns);
    @(negedge core_clk);
    valid_now = 1'b1;
    valid_rise_edge = cyc;
    for (int p = 0; p < NumRep; p++) await_lock(p);
  endtask

  task automatic port_reset(int port, real ns);
    port_negedge(port);
    port_rst_in_n[port] = 1'b0;
    expect_locked[port] = 1'b0;
    lock_wait[port]     = 1'b0;
    $display("%t: port %0d reset for %.0f ns", $realtime, port, ns);
    #(ns);
    port_negedge(port);
    port_rst_in_n[port] = 1'b1;
    await_lock(port);
  endtask

  task automatic core_reset(real ns);
    @(negedge core_clk);
    // Stamps of the last moments before the reset lack their later epochs,
    // and stamps until the replicas see the reset are not checked
    while (checks.size() > 0) begin
      check_t chk;
      chk = checks.pop_front();
      if (chk.t + 50.0 < $realtime) run_check(chk);
    end
    core_gap = 1'b1;
    core_rst_in_n = 1'b0;
    for (int p = 0; p < NumRep; p++) begin
      expect_locked[p] = 1'b0;
      lock_wait[p]     = 1'b0;
    end
    $display("%t: core reset for %.0f ns", $realtime, ns);
    #(ns);
    @(negedge core_clk);
    core_rst_in_n = 1'b1;
    reset_epochs();
    valid_rise_edge = cyc;
    for (int p = 0; p < NumRep; p++) begin
      if (stamp[p].locked) fail($sformatf("port %0d still locked after a core reset", p));
      await_lock(p);
    end
    core_gap = 1'b0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic run_drift();
    wait_all_locked(25_000.0);
    wait_ns(60_000.0);
  endtask

  task automatic run_steps();
    real sizes[$] = '{0.2, -0.2, 6.0, -6.0, 100.0, -100.0, 3.0e9, -2.5e9, 0.2, 100.0};
    wait_all_locked(25_000.0);
    sizes.shuffle();
    foreach (sizes[i]) begin
      wait_ns($urandom_range(2000, 6000));
      step(sizes[i]);
    end
    wait_ns(5000.0);
  endtask

  task automatic run_rate();
    wait_all_locked(25_000.0);
    wait_ns(5000.0);
    set_rate_ppm(50.0);
    wait_ns(30_000.0);
    set_rate_ppm(-50.0);
    wait_ns(30_000.0);
  endtask

  task automatic run_slew();
    wait_all_locked(25_000.0);
    wait_ns(3000.0);
    set_slew(0.05);
    wait_ns(10_000.0);
    set_slew(0.0);
    dep_release = cyc + 1600;
    wait_ns(10_000.0);
    set_slew(-0.05);
    wait_ns(10_000.0);
    set_slew(0.0);
    dep_release = cyc + 1600;
    wait_ns(15_000.0);
  endtask

  task automatic run_port_reset();
    wait_all_locked(25_000.0);
    wait_ns($urandom_range(1000, 3000));
    port_reset(1, $urandom_range(20, 400));
    wait_all_locked(25_000.0);
    wait_ns(3000.0);
    port_reset(0, $urandom_range(20, 400));
    wait_all_locked(25_000.0);
    wait_ns(5000.0);
  endtask

  task automatic run_valid();
    wait_all_locked(25_000.0);
    wait_ns($urandom_range(1000, 3000));
    drop_valid($urandom_range(200, 2000));
    wait_all_locked(25_000.0);
    wait_ns(3000.0);
    // A return with time stepped by seconds
    @(negedge core_clk);
    valid_now = 1'b0;
    for (int p = 0; p < NumRep; p++) expect_locked[p] = 1'b0;
    wait_ns(500.0);
    ptp_fx = ptp_fx + ns_to_fx(7.0e9);
    @(negedge core_clk);
    valid_now = 1'b1;
    valid_rise_edge = cyc;
    for (int p = 0; p < NumRep; p++) await_lock(p);
    wait_all_locked(25_000.0);
    wait_ns(5000.0);
  endtask

  task automatic run_core_reset();
    wait_all_locked(25_000.0);
    wait_ns($urandom_range(1000, 3000));
    core_reset($urandom_range(600, 1200));
    wait_all_locked(25_000.0);
    wait_ns(5000.0);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    real rate_ppm;
    int  start_ns;
    $timeformat(-9, 3, " ns", 14);
    if (!$value$plusargs("test=%s", test)) test = "drift";
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("rate_ppm=%d", start_ns)) start_ns = 0;
    rate_ppm = start_ns;

    ptp_fx = ns_to_fx($urandom_range(0, 1_000_000)) + (fx_t'($urandom()) <<< 64);
    rate_fx = ns_to_fx(2.5 * (1.0 + rate_ppm * 1.0e-6));
    slew_fx = '0;
    inc_now = rate_fx;
    dep_bound = ns_to_fx(0.12);
    edge_t = 0.0;
    reset_epochs();
    for (int p = 0; p < NumRep; p++) begin
      expect_locked[p] = 1'b0;
      lock_wait[p]     = 1'b0;
      locks[p]         = 0;
    end
    foreach (worst_by[i]) begin
      worst_by[i] = 0.0;
      sum_by[i]   = 0.0;
      count_by[i] = 0;
    end

    // Every reset asserts at once and releases at its own time
    #0.5;
    core_rst_in_n = 1'b0;
    port_rst_in_n = '0;
    #($urandom_range(20, 60));
    core_rst_in_n   = 1'b1;
    valid_rise_edge = cyc;
    release_ports   = 1'b1;
    #(260.0);
    for (int p = 0; p < NumRep; p++) await_lock(p);

    case (test)
      "drift":      run_drift();
      "steps":      run_steps();
      "rate":       run_rate();
      "slew":       run_slew();
      "port_reset": run_port_reset();
      "valid":      run_valid();
      "core_reset": run_core_reset();
      default:      fail($sformatf("no test named %s", test));
    endcase

    // Drain the checks
    #(CheckDelayNs + 50.0);
    while (checks.size() > 0) run_check(checks.pop_front());

    $display("tb_time %s: %0d locked stamps checked, %0d offsets, %0d steps answered", test,
             checked, offsets_seen, steps_matched);
    $display("tb_time %s: %0d frames sent to the decoder, %0d locked frame stamps checked", test,
             mac_frames, mac_checked);
    $display("tb_time %s: worst locked error %.4f ns (port %0d at %.1f ns)", test, worst_err,
             worst_port, worst_at);
    $display("tb_time %s: worst error by port %.4f, %.4f ns, of frame stamps %.4f ns", test,
             worst_by[0], worst_by[1], worst_by[NumRep]);
    $display("tb_time %s: mean error by port %.4f, %.4f ns, of frame stamps %.4f ns", test,
             sum_by[0] / (count_by[0] + 1), sum_by[1] / (count_by[1] + 1),
             sum_by[NumRep] / (count_by[NumRep] + 1));
    $display("tb_time %s: worst lock time %.3f us (port %0d)", test, worst_lock / 1000.0,
             worst_lock_port);
    if (checked < 1000) fail($sformatf("only %0d locked stamps checked", checked));
    if (mac_checked < 20) fail($sformatf("only %0d frame stamps checked", mac_checked));
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_time failed");
    end
    $finish;
  end

  initial begin
    #(WatchdogNs);
    $display("TEST FAILED: watchdog");
    $fatal(1, "tb_time watchdog");
  end

endmodule
