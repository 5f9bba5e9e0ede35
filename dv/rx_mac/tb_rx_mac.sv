// =============================================================================
// tb_rx_mac.sv: ingress MAC unit testbench
// =============================================================================

module tb_rx_mac;

  import sl_pkg::*;
  import tb_rx_mac_pkg::*;

  localparam longint WatchdogCycles = 600_000;
  localparam int unsigned MaxErrorsShown = 20;
  localparam int unsigned StepFrac = 419430;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                            rst_n;
  logic                            link_up;
  sl_port_cfg_t                    cfg;
  logic           [XgmiiDataW-1:0] rxd;
  logic           [ XgmiiCtlW-1:0] rxc;
  sl_tstamp_t                      time_in;
  logic                            hdr_valid;
  sl_hdr_rec_t                     hdr;
  logic                            hdr_ready;
  logic           [  FifoCntW-1:0] hdr_free;
  logic                            cell_valid;
  sl_rx_cell_t                     cell_out;
  logic                            cell_ready;
  logic           [  FifoCntW-1:0] cell_free;
  logic                            estop_valid;
  sl_estop_word_t                  estop;
  logic                            estop_ready;

  sl_rx_mac u_dut (
      .clk_i        (clk),
      .rst_n_i      (rst_n),
      .xgmii_rxd_i  (rxd),
      .xgmii_rxc_i  (rxc),
      .cfg_i        (cfg),
      .time_i       (time_in),
      .link_up_i    (link_up),
      .hdr_valid_o  (hdr_valid),
      .hdr_o        (hdr),
      .hdr_ready_i  (hdr_ready),
      .hdr_free_i   (hdr_free),
      .cell_valid_o (cell_valid),
      .cell_o       (cell_out),
      .cell_ready_i (cell_ready),
      .cell_free_i  (cell_free),
      .estop_valid_o(estop_valid),
      .estop_o      (estop),
      .estop_ready_i(estop_ready),
      .rec_count_o  ()
  );

  // ===========================================================================
  // Failures
  // ===========================================================================

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MaxErrorsShown) $error("%s", msg);
  endfunction

  // ===========================================================================
  // XGMII driver
  // ===========================================================================

  tb_xgmii_builder builder = new();
  tb_frame         by_id           [int];
  sl_tstamp_t      time_cur;
  longint          cycle = 0;

  initial begin
    time_cur = '0;
    time_cur.stamp.ns = 64'($urandom) << 20;
    time_cur.locked = 1'b1;
  end

  always @(posedge clk) begin
    tb_word_t word;
    cycle <= cycle + 1;
    if (builder.words.size() == 0) builder.flush();
    if (builder.words.size() != 0) begin
      word = builder.words.pop_front();
      rxd <= word.data;
      rxc <= word.ctl;
      if (word.sfd_id >= 0) begin
        by_id[word.sfd_id].sfd_time = time_cur;
        by_id[word.sfd_id].sfd_seen = 1'b1;
      end
    end else begin
      rxd <= {XgmiiLanes{XgmiiIdle}};
      rxc <= '1;
    end
    time_in <= time_cur;
    time_cur.stamp = time_cur.stamp + $bits(sl_time_t)'(StepFrac + (cycle % 2));
    if ($urandom_range(999) == 0) begin
      time_cur.epoch  = EpochW'($urandom);
      time_cur.locked = $urandom_range(1);
    end
  end

  // ===========================================================================
  // FIFO sinks and monitors
  // ===========================================================================

  int hdr_depth = 8;
  int hdr_drain = 100;
  int cell_depth = 16;
  int cell_drain = 100;
  int estop_depth = 16;
  int estop_drain = 100;
  int hdr_count = 0;
  int cell_count = 0;
  int estop_count = 0;

  assign hdr_ready   = link_up && (hdr_count < hdr_depth);
  assign hdr_free    = link_up ? FifoCntW'(hdr_depth - hdr_count) : '0;
  assign cell_ready  = link_up && (cell_count < cell_depth);
  assign cell_free   = link_up ? FifoCntW'(cell_depth - cell_count) : '0;
  assign estop_ready = link_up && (estop_count < estop_depth);

  sl_hdr_rec_t   obs_hdrs           [$];
  tb_cell_frame  obs_cells          [$];
  tb_estop_frame obs_estops         [$];
  tb_cell_frame  cur_cell;
  tb_estop_frame cur_estop;
  int            seen_err           [8];
  int            seen_hdr_lost = 0;
  int            checked_cells = 0;
  int            checked_hdrs = 0;
  int            checked_estops = 0;

  always @(posedge clk) begin
    bit push;
    bit pop;
    push = hdr_valid && hdr_ready && rst_n;
    pop  = (hdr_count > 0) && ($urandom_range(99) < hdr_drain);
    if (!link_up || !rst_n) hdr_count <= 0;
    else hdr_count <= hdr_count + int'(push) - int'(pop);
    if (push) obs_hdrs.push_back(hdr);
  end

  always @(posedge clk) begin
    bit push;
    bit pop;
    push = cell_valid && cell_ready && rst_n;
    pop  = (cell_count > 0) && ($urandom_range(99) < cell_drain);
    if (!link_up || !rst_n) begin
      cell_count <= 0;
      cur_cell = null;
    end else begin
      cell_count <= cell_count + int'(push) - int'(pop);
    end
    if (push) begin
      if (cur_cell == null) begin
        cur_cell = new();
        cur_cell.preemptable = cell_out.preemptable;
      end
      if (cell_out.nbytes < 1 || cell_out.nbytes > CellBytes)
        fail($sformatf("cell nbytes %0d out of range", cell_out.nbytes));
      if (!cell_out.last && cell_out.nbytes != CellBytes)
        fail($sformatf("non-last cell with %0d bytes", cell_out.nbytes));
      if (cell_out.preemptable != cur_cell.preemptable)
        fail("preemptable bit changed inside a frame");
      for (int b = 0; b < int'(cell_out.nbytes) && b < CellBytes; b++)
      cur_cell.bytes.push_back(cell_out.data[8*b+:8]);
      cur_cell.ncells++;
      if (cell_out.last) begin
        cur_cell.fend = cell_out.fend;
        obs_cells.push_back(cur_cell);
        seen_err[cell_out.fend.err]++;
        if (cell_out.fend.hdr_lost) seen_hdr_lost++;
        cur_cell = null;
      end
    end
  end

  always @(posedge clk) begin
    bit push;
    bit pop;
    push = estop_valid && estop_ready && rst_n;
    pop  = (estop_count > 0) && ($urandom_range(99) < estop_drain);
    if (!link_up || !rst_n) begin
      estop_count <= 0;
      cur_estop = null;
    end else begin
      estop_count <= estop_count + int'(push) - int'(pop);
    end
    if (push) begin
      if (estop.first) begin
        if (cur_estop != null) fail("emergency-stop frame without last word");
        cur_estop = new();
      end
      if (cur_estop == null) begin
        fail("emergency-stop word outside a frame");
      end else begin
        if (estop.nbytes > 8) fail("emergency-stop word nbytes above 8");
        for (int b = 0; b < int'(estop.nbytes) && b < 8; b++)
        cur_estop.bytes.push_back(estop.data[8*b+:8]);
        if (estop.last) begin
          cur_estop.bad = estop.bad;
          cur_estop.closed_empty = (estop.nbytes == 0);
          obs_estops.push_back(cur_estop);
          cur_estop = null;
        end
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  tb_frame sent                 [$];
  int      next_id = 0;
  int      next_num = 0;
  bit      overflow_mode = 1'b0;
  int      k_len_min = 64;
  int      k_len_max = 1528;
  int      k_vlan = 30;
  int      k_rtag = 30;
  int      k_gap_max = 16;
  int      k_gap_zero = 50;
  int      k_err = 0;
  int      k_estop = 0;
  int      k_lane_any = 0;

  function automatic bit pct(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic tb_frame gen();
    tb_frame f;
    f = new(next_id++);
    f.da = {$urandom, $urandom};
    f.da[40] = $urandom_range(1);
    f.sa = {$urandom, $urandom};
    f.has_vlan = pct(k_vlan);
    f.tci = 16'($urandom);
    f.has_rtag = pct(k_rtag);
    f.handle = 16'($urandom);
    f.seq = 16'($urandom);
    f.ethertype = pct(50) ? 16'h0800 : 16'h88F7;
    f.len = $urandom_range(k_len_max, k_len_min);
    f.lane4 = $urandom_range(1);
    f.lane_any = pct(k_lane_any);
    f.gap = pct(k_gap_zero) ? 0 : $urandom_range(k_gap_max);
    if (pct(k_estop)) f.da = cfg.estop_da;
    if (pct(k_err)) begin
      case ($urandom_range(
          11
      ))
        0: f.bad_crc = 1'b1;
        1: f.len = $urandom_range(63);
        2: f.len = int'(cfg.max_frame_len) + 1 + $urandom_range(200);
        3: f.fe_pos = $urandom_range(f.len - 1);
        4: f.pre_bad_pos = $urandom_range(6, 1);
        5: begin
          f.pre_bad_pos = $urandom_range(6, 1);
          f.pre_fe = 1'b1;
        end
        6: f.bad_sfd = 1'b1;
        7: begin
          f.kind = FramePreStart;
          f.smd_code = $urandom_range(3);
        end
        8: begin
          f.kind = FramePreCont;
          f.smd_code = $urandom_range(3);
          f.frag_code = $urandom_range(3);
        end
        9: f.noise = 1'b1;
        10: f.ctl_pos = $urandom_range(f.len - 1);
        default: f.len = $urandom_range(24);
      endcase
    end
    return f;
  endfunction

  task automatic send(tb_frame f);
    while (builder.words.size() > 16) @(posedge clk);
    f.build();
    f.predict(cfg);
    if (!f.noise && link_up) begin
      if (f.estop) begin
        f.estop_fate = FateMust;
      end else begin
        f.cell_fate = FateMust;
        f.frame_num = overflow_mode ? -1 : next_num;
        next_num++;
      end
    end
    sent.push_back(f);
    by_id[f.id] = f;
    builder.add_frame(f);
  endtask

  task automatic send_random(int count);
    repeat (count) send(gen());
  endtask

  task automatic drain();
    while (builder.words.size() != 0) @(posedge clk);
    repeat (100) @(posedge clk);
  endtask

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  function automatic bit prefix_match(const ref byte unsigned got[$],
                                      const ref byte unsigned want[$], input int count);
    if (got.size() < count || want.size() < count) return 1'b0;
    for (int i = 0; i < count; i++) if (got[i] != want[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit cell_match(tb_frame e, tb_cell_frame o);
    int count;
    if (e.frame_num >= 0 && o.fend.frame_num != FrameNumW'(e.frame_num)) return 1'b0;
    if (o.fend.len == 0 || e.stored.size() == 0) return (o.fend.len == 0) && (e.stored.size() == 0);
    if (o.fend.len > e.stored.size()) return 1'b0;
    count = (o.bytes.size() < 24) ? o.bytes.size() : 24;
    return prefix_match(o.bytes, e.stored, count);
  endfunction

  function automatic void check_header(tb_frame e, sl_hdr_rec_t h);
    bit [79:0] want_stamp;
    string who;
    who = e.describe();
    want_stamp = e.sfd_time.stamp + 80'(e.actual_lane4 ? FracLane3 : FracLane7);
    if (h.void_rec != (e.wbytes.size() < HeaderBytes)) fail({"void_rec wrong: ", who});
    if (h.preemptable != (e.kind != FrameExpress)) fail({"header preemptable wrong: ", who});
    if (h.lane4 != e.actual_lane4) fail({"header lane4 wrong: ", who});
    if (h.ts.stamp != want_stamp || h.ts.epoch != e.sfd_time.epoch ||
        h.ts.locked != e.sfd_time.locked)
      fail($sformatf("timestamp %h want %h: %s", h.ts.stamp, want_stamp, who));
    if (!h.void_rec) begin
      if (h.da != {e.wbytes[0], e.wbytes[1], e.wbytes[2], e.wbytes[3], e.wbytes[4], e.wbytes[5]})
        fail({"header DA wrong: ", who});
      if (h.vlan_valid != e.vlan) fail({"header vlan_valid wrong: ", who});
      if (e.vlan && h.vlan_tci != {e.wbytes[14], e.wbytes[15]}) fail({"header TCI wrong: ", who});
      if (h.rtag_valid != (e.tag_at12 || e.tag_at16)) fail({"header rtag_valid wrong: ", who});
      if (e.tag_at12 && {h.rtag_handle, h.rtag_seq} !=
          {e.wbytes[14], e.wbytes[15], e.wbytes[16], e.wbytes[17]})
        fail({"header R-tag at 12 wrong: ", who});
      if (e.tag_at16 && {h.rtag_handle, h.rtag_seq} !=
          {e.wbytes[18], e.wbytes[19], e.wbytes[20], e.wbytes[21]})
        fail({"header R-tag at 16 wrong: ", who});
    end
  endfunction

  function automatic void check_cells(tb_frame e, tb_cell_frame o);
    string who;
    bit truncated;
    sl_rx_err_e want_err;
    who = e.describe();
    if (o.preemptable != (e.kind != FrameExpress)) fail({"cell preemptable wrong: ", who});
    if (o.fend.len == 0) begin
      if (o.bytes.size() != 1) fail({"empty frame without its single pad byte: ", who});
    end else if (o.bytes.size() != o.fend.len) begin
      fail($sformatf("len %0d but %0d bytes in cells: %s", o.fend.len, o.bytes.size(), who));
    end
    truncated = (o.fend.len < e.stored.size());
    if (!overflow_mode && (truncated || o.fend.len != e.stored.size()))
      fail($sformatf("len %0d want %0d: %s", o.fend.len, e.stored.size(), who));
    if (o.fend.len != 0 && !prefix_match(o.bytes, e.stored, o.fend.len))
      fail({"cell data differs: ", who});
    if (e.err != RxErrNone) want_err = e.err;
    else if (truncated || o.fend.hdr_lost) want_err = RxErrOverflow;
    else want_err = RxErrNone;
    if (o.fend.err != want_err) fail($sformatf("err %0d want %0d: %s", o.fend.err, want_err, who));
    if (o.fend.hdr_lost && !overflow_mode) fail({"hdr_lost without overflow: ", who});
  endfunction

  function automatic void check_segment();
    tb_frame cell_exp[$];
    tb_frame estop_exp[$];
    tb_frame e;
    bit have_maybe;
    int prev_num;
    have_maybe = 1'b0;
    prev_num   = -1;
    foreach (sent[i]) begin
      if (sent[i].cell_fate != FateNone) cell_exp.push_back(sent[i]);
      if (sent[i].estop_fate != FateNone) estop_exp.push_back(sent[i]);
      if (sent[i].cell_fate == FateMaybe || sent[i].estop_fate == FateMaybe) have_maybe = 1'b1;
      if (!sent[i].noise && !sent[i].sfd_seen) fail({"frame never driven: ", sent[i].describe()});
    end

    // Cell frames and their headers
    foreach (obs_cells[k]) begin
      tb_cell_frame o;
      bit found;
      o = obs_cells[k];
      found = 1'b0;
      while (cell_exp.size() != 0) begin
        if (cell_match(cell_exp[0], o)) begin
          found = 1'b1;
          break;
        end
        if (cell_exp[0].cell_fate == FateMust && !overflow_mode)
          fail({"frame missing from cells: ", cell_exp[0].describe()});
        void'(cell_exp.pop_front());
      end
      if (!found) begin
        fail($sformatf("unexpected cell_out frame num %0d len %0d", o.fend.frame_num, o.fend.len));
        continue;
      end
      e = cell_exp.pop_front();
      check_cells(e, o);
      checked_cells++;
      if (prev_num >= 0 && e.frame_num < 0 && o.fend.frame_num != FrameNumW'(prev_num + 1))
        fail($sformatf("frame number %0d after %0d", o.fend.frame_num, prev_num));
      prev_num = o.fend.frame_num;
      if (!o.fend.hdr_lost) begin
        while (obs_hdrs.size() != 0 && obs_hdrs[0].frame_num != o.fend.frame_num) begin
          if (!have_maybe) fail($sformatf("header %0d without its frame", obs_hdrs[0].frame_num));
          void'(obs_hdrs.pop_front());
        end
        if (obs_hdrs.size() == 0) fail({"header missing: ", e.describe()});
        else begin
          check_header(e, obs_hdrs.pop_front());
          checked_hdrs++;
        end
      end
    end
    foreach (cell_exp[i]) begin
      if (cell_exp[i].cell_fate == FateMust && !overflow_mode)
        fail({"frame missing at end: ", cell_exp[i].describe()});
    end
    if (obs_hdrs.size() != 0 && !have_maybe)
      fail($sformatf("%0d headers left over", obs_hdrs.size()));

    // Emergency-stop frames
    foreach (obs_estops[k]) begin
      tb_estop_frame o;
      bit found;
      o = obs_estops[k];
      found = 1'b0;
      while (estop_exp.size() != 0) begin
        if (o.bytes.size() <= estop_exp[0].estop_bytes.size() && prefix_match(
                o.bytes, estop_exp[0].estop_bytes, (o.bytes.size() < 16) ? o.bytes.size() : 16
            )) begin
          found = 1'b1;
          break;
        end
        if (estop_exp[0].estop_fate == FateMust && !overflow_mode)
          fail({"emergency stop missing: ", estop_exp[0].describe()});
        void'(estop_exp.pop_front());
      end
      if (!found) begin
        fail($sformatf("unexpected emergency-stop frame of %0d bytes", o.bytes.size()));
        continue;
      end
      e = estop_exp.pop_front();
      checked_estops++;
      if (o.bytes.size() < e.estop_bytes.size()) begin
        if (!overflow_mode) fail({"emergency stop truncated: ", e.describe()});
        if (!o.bad) fail({"truncated emergency stop not bad: ", e.describe()});
      end else if (o.bad != (e.err != RxErrNone)) begin
        fail($sformatf("emergency stop bad %0d: %s", o.bad, e.describe()));
      end
      if (!prefix_match(o.bytes, e.estop_bytes, o.bytes.size()))
        fail({"emergency-stop data differs: ", e.describe()});
    end
    foreach (estop_exp[i]) begin
      if (estop_exp[i].estop_fate == FateMust && !overflow_mode)
        fail({"emergency stop missing at end: ", estop_exp[i].describe()});
    end

    sent = {};
    obs_cells = {};
    obs_hdrs = {};
    obs_estops = {};
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic wait_into(tb_frame f, int cycles);
    while (!f.sfd_seen) @(posedge clk);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic test_link();
    for (int round = 0; round < 8; round++) begin
      tb_frame f;
      send_random(20);
      drain();
      check_segment();
      f = gen();
      f.len = 1000 + $urandom_range(500);
      f.noise = 1'b0;
      send(f);
      if (f.cell_fate == FateMust) f.cell_fate = FateMaybe;
      if (f.estop_fate == FateMust) f.estop_fate = FateMaybe;
      wait_into(f, 40 + $urandom_range(60));
      link_up = 1'b0;
      send_random(5);
      drain();
      link_up = 1'b1;
      repeat (20) @(posedge clk);
    end
    send_random(20);
  endtask

  task automatic test_reset();
    for (int round = 0; round < 6; round++) begin
      tb_frame f;
      send_random(20);
      drain();
      check_segment();
      f = gen();
      f.len = 1000 + $urandom_range(500);
      f.noise = 1'b0;
      send(f);
      if (f.cell_fate == FateMust) f.cell_fate = FateMaybe;
      if (f.estop_fate == FateMust) f.estop_fate = FateMaybe;
      wait_into(f, 20 + $urandom_range(60));
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      rst_n = 1'b1;
      next_num = 0;
      drain();
    end
    send_random(20);
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    cfg.max_frame_len = LenW'(MaxFrameDefault);
    cfg.estop_da = {$urandom, $urandom};
    cfg.estop_da[40] = 1'b1;
    cfg.estop_enable = 1'b0;
    // Reset falls after time zero so that every flop sees the edge
    rst_n = 1'b1;
    link_up = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    case (test_name)
      "basic": begin
        k_err = 10;
        k_estop = 5;
        cfg.estop_enable = 1'b1;
        send_random(1000);
      end
      "lengths": begin
        k_gap_zero = 90;
        k_vlan = 25;
        k_rtag = 25;
        for (int len = MinFrameBytes; len <= MaxFrameDefault; len++) begin
          tb_frame f;
          f = gen();
          f.len = len;
          send(f);
        end
      end
      "b2b": begin
        k_len_min = 64;
        k_len_max = 96;
        k_gap_zero = 100;
        k_lane_any = 80;
        k_err = 5;
        send_random(2000);
      end
      "errors": begin
        cfg.max_frame_len = 12'd1000;
        k_len_min = 60;
        k_len_max = 1100;
        k_err = 80;
        k_gap_zero = 60;
        send_random(2000);
      end
      "estop": begin
        cfg.estop_enable = 1'b1;
        k_estop = 40;
        k_err = 15;
        k_len_max = 600;
        send_random(1000);
      end
      "overflow": begin
        overflow_mode = 1'b1;
        cfg.estop_enable = 1'b1;
        hdr_depth = 1;
        hdr_drain = 4;
        cell_depth = 4;
        cell_drain = 22;
        estop_depth = 3;
        estop_drain = 40;
        k_len_min = 20;
        k_len_max = 400;
        k_err = 10;
        k_estop = 10;
        send_random(1500);
      end
      "link": begin
        cfg.estop_enable = 1'b1;
        k_err = 5;
        k_estop = 5;
        k_len_max = 600;
        test_link();
      end
      "reset": begin
        k_err = 5;
        k_len_max = 600;
        test_reset();
      end
      default: fail({"unknown test ", test_name});
    endcase

    drain();
    check_segment();
    finish_test();
  end

  // ===========================================================================
  // Coverage and end of test
  // ===========================================================================

  function automatic void check_coverage();
    if (test_name == "basic" || test_name == "lengths" || test_name == "b2b") begin
      if (builder.starts[0] == 0 || builder.starts[1] == 0) fail("a start lane was never used");
    end
    if (test_name == "b2b") begin
      // The shortest gap puts the next start in lane 4 after a terminate in
      // lanes 0 to 3, and in lane 0 of the next word otherwise
      for (int term = 0; term < 8; term++)
      if (builder.min_gap_bins[term<4][term] == 0)
        fail($sformatf("no shortest gap after a terminate in lane %0d", term));
    end
    if (test_name == "errors") begin
      if (seen_err[RxErrRunt] == 0) fail("no runt frame seen");
      if (seen_err[RxErrOversize] == 0) fail("no oversize frame seen");
      if (seen_err[RxErrCrc] == 0) fail("no CRC error seen");
      if (seen_err[RxErrXgmii] == 0) fail("no XGMII error seen");
      if (seen_err[RxErrFragment] == 0) fail("no fragment seen");
    end
    if (test_name == "overflow") begin
      if (seen_err[RxErrOverflow] == 0) fail("no overflow seen");
      if (seen_hdr_lost == 0) fail("no lost header seen");
    end
  endfunction

  task automatic finish_test();
    check_coverage();
    $display("starts lane0 %0d lane4 %0d, frame errors seen: none %0d runt %0d oversize %0d",
             builder.starts[0], builder.starts[1], seen_err[RxErrNone], seen_err[RxErrRunt],
             seen_err[RxErrOversize]);
    $display("crc %0d xgmii %0d fragment %0d overflow %0d, lost headers %0d", seen_err[RxErrCrc],
             seen_err[RxErrXgmii], seen_err[RxErrFragment], seen_err[RxErrOverflow], seen_hdr_lost);
    $display("checked %0d cell frames, %0d headers, %0d emergency stops", checked_cells,
             checked_hdrs, checked_estops);
    if (checked_cells == 0) fail("no frame was checked");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

endmodule
