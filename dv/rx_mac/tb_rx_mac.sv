// =============================================================================
// tb_rx_mac.sv: ingress MAC unit testbench
// =============================================================================

module tb_rx_mac;

  import sl_pkg::*;
  import tb_rx_mac_pkg::*;
  import tb_verdict_pkg::*;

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
  logic                            refused;
  logic           [ FrameNumW-1:0] sfd_gray;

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
      .sfd_gray_o   (sfd_gray),
      .refused_o    (refused)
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

  bit overflow_mode = 1'b0;

  // Frames refused for want of room in the cell crossing
  int refused_frames = 0;

  always @(posedge clk) begin
    if (rst_n && refused) refused_frames++;
  end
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

  sl_hdr_rec_t   obs_hdrs           [         $];
  tb_cell_frame  obs_cells          [         $];
  tb_estop_frame obs_estops         [         $];
  tb_cell_frame  cur_cell           [NumClasses];
  tb_estop_frame cur_estop;
  int            seen_err           [         2] [8];
  int            seen_hdr_lost = 0;
  int            checked_cells = 0;
  int            checked_hdrs = 0;
  int            checked_estops = 0;
  int            checked_pre = 0;
  int            prev_hdr_num = -1;
  int            interleaved = 0;

  // Frames must reach the cell crossing numbered in the order of their first
  // cells, as the buffer numbers them. The order restarts at zero with a
  // reset and is unknown after the link goes down until the latest frame ends.
  int            next_first_num = 0;
  bit            first_known = 1'b1;
  tb_cell_frame  latest_first;

  always @(posedge clk) begin
    bit push;
    bit pop;
    push = hdr_valid && hdr_ready && rst_n;
    pop  = (hdr_count > 0) && ($urandom_range(99) < hdr_drain);
    if (!link_up || !rst_n) hdr_count <= 0;
    else hdr_count <= hdr_count + int'(push) - int'(pop);
    if (!rst_n || !link_up) prev_hdr_num = -1;
    if (push) begin
      obs_hdrs.push_back(hdr);
      if (!overflow_mode && prev_hdr_num >= 0 && hdr.frame_num != FrameNumW'(prev_hdr_num + 1))
        fail($sformatf("header numbered %0d after %0d", hdr.frame_num, prev_hdr_num));
      prev_hdr_num = hdr.frame_num;
    end
  end

  // Delimiter count: every delimiter counted gives one header record, and at
  // most one record waits in the MAC for the crossing. The count restarts
  // while the link is down.
  int records_taken = 0;
  int count_checks = 0;
  bit linked_q = 1'b0;

  always @(posedge clk) begin
    logic [FrameNumW-1:0] count;
    logic [FrameNumW-1:0] ahead;
    count[FrameNumW-1] = sfd_gray[FrameNumW-1];
    for (int b = FrameNumW - 2; b >= 0; b--) count[b] = count[b+1] ^ sfd_gray[b];
    if (!rst_n || !link_up) begin
      records_taken = 0;
    end else begin
      ahead = count - FrameNumW'(records_taken);
      if (linked_q) begin
        count_checks++;
        if (ahead > 1)
          fail($sformatf("delimiter count %0d with %0d records taken", count, records_taken));
      end
      if (hdr_valid && hdr_ready) records_taken++;
    end
    linked_q = rst_n && link_up;
  end

  always @(posedge clk) begin
    bit push;
    bit pop;
    int c;
    push = cell_valid && cell_ready && rst_n;
    pop  = (cell_count > 0) && ($urandom_range(99) < cell_drain);
    if (!rst_n) begin
      next_first_num = 0;
      first_known    = 1'b1;
    end else if (!link_up) begin
      first_known = 1'b0;
    end
    if (!link_up || !rst_n) begin
      cell_count <= 0;
      cur_cell[0] = null;
      cur_cell[1] = null;
    end else begin
      cell_count <= cell_count + int'(push) - int'(pop);
    end
    if (push) begin
      c = int'(cell_out.preemptable);
      if (cur_cell[c] == null) begin
        cur_cell[c] = new();
        cur_cell[c].preemptable = cell_out.preemptable;
        cur_cell[c].first_num = first_known ? next_first_num : -1;
        next_first_num++;
        latest_first = cur_cell[c];
        if (cur_cell[1-c] != null) interleaved++;
      end
      if (cell_out.nbytes < 1 || cell_out.nbytes > CellBytes)
        fail($sformatf("cell nbytes %0d out of range", cell_out.nbytes));
      if (!cell_out.last && cell_out.nbytes != CellBytes)
        fail($sformatf("non-last cell with %0d bytes", cell_out.nbytes));
      for (int b = 0; b < int'(cell_out.nbytes) && b < CellBytes; b++)
      cur_cell[c].bytes.push_back(cell_out.data[8*b+:8]);
      cur_cell[c].ncells++;
      if (cell_out.last) begin
        cur_cell[c].fend = cell_out.fend;
        cur_cell[c].last_nbytes = int'(cell_out.nbytes);
        if (cur_cell[c].first_num >= 0) begin
          if (cell_out.fend.frame_num != FrameNumW'(cur_cell[c].first_num))
            fail($sformatf(
                 "frame numbered %0d ends a frame whose first cell was number %0d",
                 cell_out.fend.frame_num,
                 FrameNumW'(cur_cell[c].first_num)
                 ));
        end else if (latest_first == cur_cell[c]) begin
          next_first_num = int'(cell_out.fend.frame_num) + 1;
          first_known    = 1'b1;
        end
        obs_cells.push_back(cur_cell[c]);
        seen_err[c][cell_out.fend.err]++;
        if (cell_out.fend.hdr_lost) seen_hdr_lost++;
        cur_cell[c] = null;
      end
    end
  end

  // A close abandons the open preemptable frame, so the word that carries the
  // close and that frame's remaining bytes is preemptable, also when it goes
  // to no cell
  int close_words = 0;
  int close_alone = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_join.beat_valid_o && u_dut.u_join.beat_o.frag.close) begin
      close_words++;
      if (!u_dut.u_join.beat_o.route.to_cell) close_alone++;
      if (!u_dut.u_join.beat_o.route.preemptable) begin
        fail($sformatf(
             "close of the open preemptable frame on an express word, %0d bytes left",
             u_dut.u_join.rest_o.nbytes
             ));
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

  tb_frame    sent             [         $];
  tb_frame    expect_q         [NumClasses] [$];
  tb_rx_model model = new();
  int         next_id = 0;
  int         next_pframe = 0;
  int         pre_count = 0;
  int         k_len_min = 64;
  int         k_len_max = 1528;
  int         k_vlan = 30;
  int         k_rtag = 30;
  int         k_gap_max = 16;
  int         k_gap_zero = 50;
  int         k_err = 0;
  int         k_estop = 0;
  int         k_lane_any = 0;
  int         k_pre_ctl = 0;
  bit         k_stray = 1'b1;

  function automatic bit pct(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // A control character for the preamble: a named one or any code
  function automatic bit [7:0] random_ctl();
    case ($urandom_range(5))
      0: return XgmiiSequence;
      1: return XgmiiIdle;
      2: return XgmiiStart;
      3: return XgmiiTerminate;
      4: return XgmiiError;
      default: return 8'($urandom);
    endcase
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
        9: f.add_pre_ctl($urandom_range(7, 1), random_ctl());
        10: f.ctl_pos = $urandom_range(f.len - 1);
        default: f.len = $urandom_range(24);
      endcase
    end
    if (pct(k_pre_ctl)) f.add_pre_ctl($urandom_range(7, 1), random_ctl());
    // Between the fragments of a frame only express frames are sent
    if (!k_stray) f.kind = FrameExpress;
    return f;
  endfunction

  // Every item on the wire goes through the model of the receiver rules in
  // wire order. Express frames are their own expectation.
  task automatic send(tb_frame f);
    while (builder.words.size() > 16) @(posedge clk);
    model.cfg = cfg;
    f.build();
    f.predict(cfg);
    if (!link_up) begin
      model.link_down();
    end else if (f.kind == FrameExpress) begin
      if (f.estop) begin
        f.estop_fate = FateMust;
      end else begin
        f.cell_fate = FateMust;
        f.void_hdr  = (f.wbytes.size() < HeaderBytes);
        f.frame_num = model.next_num++;
        f.ended     = 1'b1;
        expect_q[0].push_back(f);
      end
    end else begin
      model.fragment(f);
      foreach (model.news[i]) expect_q[1].push_back(model.news[i]);
    end
    if (overflow_mode) begin
      for (int c = 0; c < NumClasses; c++)
      for (int i = 0; i < expect_q[c].size(); i++) expect_q[c][i].frame_num = -1;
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

  task automatic drain_and_check();
    drain();
    check_segment();
  endtask

  // Frames sent so far are drained and checked after every few rounds
  task automatic check_every(int round, int rounds_per_check);
    if (round % rounds_per_check == rounds_per_check - 1) drain_and_check();
  endtask

  // ===========================================================================
  // Preemptable frames
  // ===========================================================================

  typedef enum int {
    FaultNone,
    FaultLose,
    FaultTrailer,
    FaultXgmii,
    FaultFrameCount,
    FaultFragCount,
    FaultTruncate,
    FaultPreCtl
  } frag_fault_e;

  int k_pre_len_min = 64;
  int k_pre_len_max = 1528;
  int k_max_frags = 8;
  int k_between = 30;
  int k_between_max = 3;
  int k_fault = 0;
  int k_short = 0;
  int k_plant = 20;

  // A whole frame of express format that the fragments are cut from, drawn
  // without errors
  function automatic tb_frame whole_frame(int len);
    tb_frame whole;
    int saved_err;
    saved_err = k_err;
    k_err = 0;
    whole = gen();
    k_err = saved_err;
    whole.len = len;
    return whole;
  endfunction

  // Cuts the whole frame of pf into fragments, each with its own lane and gap
  function automatic tb_pframe cut_pframe(tb_pframe pf, int cuts[$]);
    pf.cut(cuts, next_id);
    foreach (pf.frags[i]) begin
      pf.frags[i].lane_any = pct(k_lane_any);
      pf.frags[i].gap = pct(k_gap_zero) ? 0 : $urandom_range(k_gap_max);
    end
    return pf;
  endfunction

  function automatic tb_pframe make_pframe(int len, int max_frags);
    tb_pframe pf;
    tb_frame whole;
    int cuts[$];
    whole = whole_frame(len);
    whole.clear_pre_ctl();
    if (pct(k_short)) short_cuts(len, max_frags, cuts);
    else random_cuts(len, max_frags, cuts);
    if (pct(k_plant)) whole.plant_at = cuts;
    whole.build();
    pf = new(next_pframe++, whole, pre_count++);
    return cut_pframe(pf, cuts);
  endfunction

  function automatic tb_pframe random_pframe();
    return make_pframe($urandom_range(k_pre_len_max, k_pre_len_min), k_max_frags);
  endfunction

  task automatic send_between();
    bit saved;
    saved   = k_stray;
    k_stray = 1'b0;
    if (pct(k_between)) send_random($urandom_range(k_between_max, 1));
    k_stray = saved;
  endtask

  // Fault applied to one fragment before it is sent; a lost fragment is not
  // sent at all
  function automatic bit apply_fault(tb_frame f, frag_fault_e fault);
    int n;
    int pos;
    n = f.wbytes.size();
    unique case (fault)
      FaultLose: return 1'b0;
      // The index is drawn apart, because a simulator may evaluate the index
      // of a compound assignment twice
      FaultTrailer: begin
        pos = n - 1 - $urandom_range(3);
        f.wbytes[pos] ^= 8'(1 << $urandom_range(7));
      end
      FaultXgmii: f.fe_pos = $urandom_range(n - 1);
      FaultFrameCount: f.smd_code = (f.smd_code + $urandom_range(3, 1)) % 4;
      FaultFragCount: f.frag_code = (f.frag_code + $urandom_range(3, 1)) % 4;
      FaultTruncate: begin
        int keep;
        keep = $urandom_range(n - 1, 1);
        while (f.wbytes.size() > keep) void'(f.wbytes.pop_back());
      end
      FaultPreCtl: f.add_pre_ctl($urandom_range(7, 1), random_ctl());
      default: ;
    endcase
    return 1'b1;
  endfunction

  function automatic frag_fault_e random_fault();
    if (!pct(k_fault)) return FaultNone;
    return frag_fault_e'($urandom_range(int'(FaultPreCtl), int'(FaultLose)));
  endfunction

  // Sends the fragments of pf from first to last (exclusive), express frames
  // in between as the knobs say
  task automatic send_frags(tb_pframe pf, int first = 0, int last = -1, bit faults = 1'b1);
    if (last < 0) last = pf.frags.size();
    for (int i = first; i < last; i++) begin
      tb_frame f;
      f = pf.frags[i];
      if (i > first) send_between();
      if (faults && !apply_fault(f, random_fault())) continue;
      send(f);
    end
  endtask

  task automatic send_pframe(tb_pframe pf);
    send_frags(pf);
    send_between();
  endtask

  // A transmitter reset restarts the frame count at 0
  task automatic tx_reset();
    pre_count = 0;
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
    if (count > o.fend.len) count = o.fend.len;
    return prefix_match(o.bytes, e.stored, count);
  endfunction

  function automatic void check_header(tb_frame e, sl_hdr_rec_t h);
    bit [79:0] want_stamp;
    string who;
    tb_frame s;
    s = e.hdr_src;
    who = e.describe();
    want_stamp = s.sfd_time.stamp + 80'(s.actual_lane4 ? FracLane3 : FracLane7);
    if (h.void_rec != e.void_hdr) fail({"void_rec wrong: ", who});
    if (h.preemptable != (e.kind != FrameExpress)) fail({"header preemptable wrong: ", who});
    if (h.lane4 != s.actual_lane4) fail({"header lane4 wrong: ", who});
    if (h.ts.stamp != want_stamp || h.ts.epoch != s.sfd_time.epoch ||
        h.ts.locked != s.sfd_time.locked)
      fail($sformatf("timestamp %h want %h: %s", h.ts.stamp, want_stamp, who));
    if (!h.void_rec) begin
      if (h.da != {s.wbytes[0], s.wbytes[1], s.wbytes[2], s.wbytes[3], s.wbytes[4], s.wbytes[5]})
        fail({"header DA wrong: ", who});
      if (h.vlan_valid != s.vlan) fail({"header vlan_valid wrong: ", who});
      if (s.vlan && h.vlan_tci != {s.wbytes[14], s.wbytes[15]}) fail({"header TCI wrong: ", who});
      if (h.rtag_valid != (s.tag_at12 || s.tag_at16)) fail({"header rtag_valid wrong: ", who});
      if (s.tag_at12 && {h.rtag_handle, h.rtag_seq} !=
          {s.wbytes[14], s.wbytes[15], s.wbytes[16], s.wbytes[17]})
        fail({"header R-tag at 12 wrong: ", who});
      if (s.tag_at16 && {h.rtag_handle, h.rtag_seq} !=
          {s.wbytes[18], s.wbytes[19], s.wbytes[20], s.wbytes[21]})
        fail({"header R-tag at 16 wrong: ", who});
    end
  endfunction

  function automatic void check_cells(tb_frame e, tb_cell_frame o);
    string who;
    bit truncated;
    sl_rx_err_e want_err;
    who = e.describe();
    if (o.preemptable != (e.kind != FrameExpress)) fail({"cell preemptable wrong: ", who});
    // A preemptable frame counted with no byte left for its last cell pads it
    // with one, as a frame with no stored byte does
    if (o.fend.len % CellBytes == 0 && o.last_nbytes == 1 && o.fend.len != 0) begin
      if (o.bytes.size() != o.fend.len + 1 || o.fend.err == RxErrNone || !o.preemptable)
        fail($sformatf("len %0d padded with %0d bytes in cells: %s", o.fend.len, o.bytes.size(), who
             ));
    end else if (o.fend.len == 0) begin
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

  // Header of an observed frame, looked up by number among the headers not
  // yet taken
  function automatic void take_header(tb_frame e, tb_cell_frame o);
    int found;
    found = -1;
    foreach (obs_hdrs[i]) begin
      if (obs_hdrs[i].frame_num == o.fend.frame_num) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      fail({"header missing: ", e.describe()});
      return;
    end
    check_header(e, obs_hdrs[found]);
    obs_hdrs.delete(found);
    checked_hdrs++;
  endfunction

  // Frames of each class are matched in their own order. A frame still being
  // reassembled stays expected, with its header, until a later segment.
  function automatic void check_segment();
    tb_frame estop_exp[$];
    tb_frame e;
    bit have_maybe;
    int keep_num;
    have_maybe = 1'b0;
    keep_num   = -1;
    foreach (sent[i]) begin
      if (sent[i].estop_fate != FateNone) estop_exp.push_back(sent[i]);
      if (sent[i].cell_fate == FateMaybe || sent[i].estop_fate == FateMaybe) have_maybe = 1'b1;
      if (!sent[i].sfd_seen) fail({"frame never driven: ", sent[i].describe()});
    end
    for (int c = 0; c < NumClasses; c++)
    for (int i = 0; i < expect_q[c].size(); i++)
    if (expect_q[c][i].cell_fate == FateMaybe) have_maybe = 1'b1;

    // Cell frames and their headers
    foreach (obs_cells[k]) begin
      tb_cell_frame o;
      bit found;
      int c;
      o = obs_cells[k];
      c = int'(o.preemptable);
      found = 1'b0;
      while (expect_q[c].size() != 0) begin
        if (cell_match(expect_q[c][0], o)) begin
          found = 1'b1;
          break;
        end
        if (expect_q[c][0].cell_fate == FateMust && !overflow_mode)
          fail({"frame missing from cells: ", expect_q[c][0].describe()});
        void'(expect_q[c].pop_front());
      end
      if (!found) begin
        fail($sformatf(
             "unexpected class %0d frame num %0d len %0d err %0d",
             c,
             o.fend.frame_num,
             o.fend.len,
             o.fend.err
             ));
        continue;
      end
      e = expect_q[c].pop_front();
      if (!e.ended) fail({"frame ended before its end: ", e.describe()});
      check_cells(e, o);
      checked_cells++;
      if (c == 1) checked_pre++;
      if (!o.fend.hdr_lost) take_header(e, o);
    end
    for (int c = 0; c < NumClasses; c++) begin
      tb_frame rest[$];
      for (int i = 0; i < expect_q[c].size(); i++) begin
        if (!expect_q[c][i].ended) begin
          rest.push_back(expect_q[c][i]);
          if (expect_q[c][i].frame_num >= 0) keep_num = expect_q[c][i].frame_num;
        end else if (expect_q[c][i].cell_fate == FateMust && !overflow_mode) begin
          fail({"frame missing at end: ", expect_q[c][i].describe()});
        end
      end
      expect_q[c] = rest;
    end
    // Without numbers from the model, the latest header may be the open frame's
    begin
      sl_hdr_rec_t rest[$];
      foreach (obs_hdrs[i]) begin
        bit keep;
        if (keep_num >= 0) keep = (obs_hdrs[i].frame_num == FrameNumW'(keep_num));
        else keep = overflow_mode && (expect_q[1].size() != 0) && (i == obs_hdrs.size() - 1);
        if (keep) rest.push_back(obs_hdrs[i]);
        else if (!have_maybe)
          fail($sformatf("header %0d without its frame", obs_hdrs[i].frame_num));
      end
      obs_hdrs = rest;
    end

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
    obs_estops = {};
  endfunction

  // Frames that a reset or a link drop may cut are no longer certain
  function automatic void all_maybe();
    for (int c = 0; c < NumClasses; c++)
    for (int i = 0; i < expect_q[c].size(); i++) begin
      expect_q[c][i].ended = 1'b1;
      if (expect_q[c][i].cell_fate == FateMust) expect_q[c][i].cell_fate = FateMaybe;
    end
  endfunction

  // ===========================================================================
  // Tests of express traffic
  // ===========================================================================

  task automatic wait_into(tb_frame f, int cycles);
    while (!f.sfd_seen) @(posedge clk);
    repeat (cycles) @(posedge clk);
  endtask

  // Checks the traffic so far, then sends a long frame and returns once it
  // has been on the wire for the lead, with every frame still expected
  // made uncertain
  task automatic into_long_frame(int lead_min);
    tb_frame f;
    send_random(20);
    drain_and_check();
    f = gen();
    f.len = 1000 + $urandom_range(500);
    f.clear_pre_ctl();
    send(f);
    if (f.estop_fate == FateMust) f.estop_fate = FateMaybe;
    all_maybe();
    wait_into(f, lead_min + $urandom_range(60));
  endtask

  task automatic test_link();
    for (int round = 0; round < 8; round++) begin
      into_long_frame(40);
      link_up = 1'b0;
      model.link_down();
      send_random(5);
      drain();
      link_up = 1'b1;
      repeat (20) @(posedge clk);
    end
    send_random(20);
  endtask

  task automatic test_reset();
    for (int round = 0; round < 6; round++) begin
      into_long_frame(20);
      dut_reset();
      drain();
    end
    send_random(20);
  endtask

  // Frame numbers restart, so the headers seen before the reset are settled
  // at once
  task automatic dut_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    model.reset();
    check_segment();
    obs_hdrs = {};
  endtask

  // ===========================================================================
  // Tests of preemptable traffic
  // ===========================================================================

  // Outcomes that the model gave the frame cut into pf
  function automatic void expect_outcome(tb_pframe pf, int count, sl_rx_err_e err, bit orphan,
                                         string name);
    tb_frame got[$];
    if (model.by_frame.exists(pf.id)) got = model.by_frame[pf.id];
    if (got.size() != count) begin
      fail($sformatf(
           "%s: frame %0d has %0d outcomes in the model, expected %0d",
           name,
           pf.id,
           got.size(),
           count
           ));
      return;
    end
    if (count == 0) return;
    if (!got[0].ended) fail($sformatf("%s: frame %0d still open", name, pf.id));
    if (got[0].err != err)
      fail($sformatf("%s: frame %0d ends with %0d, expected %0d", name, pf.id, got[0].err, err));
    if (got[0].void_hdr != orphan)
      fail($sformatf("%s: frame %0d counted as %s", name, pf.id, orphan ? "a start" : "an orphan"));
  endfunction

  // A whole preemptable frame leaves the receiver idle
  task automatic make_idle();
    tb_pframe pf;
    pf = make_pframe($urandom_range(200, 64), 1);
    send_frags(pf, 0, -1, 1'b0);
  endtask

  // Frame count not 0, so that a frame after a transmitter reset differs
  task automatic count_not_zero();
    if (pre_count % 4 == 0) make_idle();
  endtask

  // Frames cut into too few fragments are drawn again with the same count
  function automatic tb_pframe pframe_at_least(int frags);
    tb_pframe pf;
    int count;
    count = pre_count;
    do begin
      pre_count = count;
      pf = make_pframe($urandom_range(k_pre_len_max, 64 * frags + 124), 16);
    end while (pf.frags.size() < frags);
    return pf;
  endfunction

  task automatic test_p1();
    tb_pframe pf;
    make_idle();
    pf = pframe_at_least(2);
    send_frags(pf, 1, -1, 1'b0);
    expect_outcome(pf, 1, RxErrFragment, 1'b1, "P1");
  endtask

  task automatic test_p2();
    tb_pframe pf;
    pf = pframe_at_least(2);
    void'(apply_fault(pf.frags[0], FaultTrailer));
    send_frags(pf, 0, -1, 1'b0);
    expect_outcome(pf, 1, RxErrCrc, 1'b0, "P2");
  endtask

  task automatic test_p3(bit truncate);
    tb_pframe a;
    tb_pframe b;
    int stop;
    a = pframe_at_least(3);
    stop = $urandom_range(a.frags.size() - 2, 1);
    if (truncate) void'(apply_fault(a.frags[stop], FaultTruncate));
    send_frags(a, 0, truncate ? stop + 1 : stop, 1'b0);
    tx_reset();
    send_between();
    b = random_pframe();
    if (b.frame_count != 0) fail("P3: frame count not restarted");
    send_frags(b, 0, -1, 1'b0);
    expect_outcome(a, 1, truncate ? RxErrCrc : RxErrFragment, 1'b0, "P3");
    expect_outcome(b, 1, RxErrNone, 1'b0, "P3");
  endtask

  task automatic test_p4();
    tb_pframe pf;
    int lost;
    pf   = pframe_at_least(3);
    lost = $urandom_range(pf.frags.size() - 2, 1);
    send_frags(pf, 0, lost, 1'b0);
    send_between();
    send_frags(pf, lost + 1, -1, 1'b0);
    expect_outcome(pf, 1, RxErrFragment, 1'b0, "P4");
  endtask

  task automatic test_p5();
    tb_pframe a;
    tb_pframe b;
    a = pframe_at_least(2);
    void'(apply_fault(a.frags[0], FaultTrailer));
    send_frags(a, 0, $urandom_range(a.frags.size(), 1), 1'b0);
    send_between();
    b = pframe_at_least(2);
    send_frags(b, 1, -1, 1'b0);
    expect_outcome(a, 1, RxErrCrc, 1'b0, "P5");
    expect_outcome(b, 1, RxErrFragment, 1'b1, "P5");
  endtask

  task automatic test_p6();
    tb_pframe pf;
    int bad;
    pf  = pframe_at_least(3);
    bad = $urandom_range(pf.frags.size() - 2, 1);
    void'(apply_fault(pf.frags[bad], FaultTrailer));
    send_frags(pf, 0, -1, 1'b0);
    expect_outcome(pf, 1, RxErrCrc, 1'b0, "P6");
  endtask

  task automatic test_p7();
    tb_pframe a;
    tb_pframe b;
    count_not_zero();
    a = pframe_at_least(3);
    send_frags(a, 0, $urandom_range(a.frags.size() - 1, 1), 1'b0);
    tx_reset();
    send_between();
    b = pframe_at_least(2);
    send_frags(b, 1, -1, 1'b0);
    expect_outcome(a, 1, RxErrFragment, 1'b0, "P7");
    expect_outcome(b, 1, RxErrFragment, 1'b1, "P7");
  endtask

  // Fragments at the shortest size, the first cut moved by shift bytes, so
  // that each round puts every cut at another byte lane
  function automatic tb_pframe pframe_min_cuts(int len, int shift);
    tb_pframe pf;
    tb_frame whole;
    int cuts[$];
    int pos;
    whole = whole_frame(len);
    whole.build();
    pf  = new(next_pframe++, whole, pre_count++);
    pos = 60 + shift;
    while (len - pos >= 64) begin
      cuts.push_back(pos);
      pos += 60 + $urandom_range(shift);
    end
    return cut_pframe(pf, cuts);
  endfunction

  task automatic test_p8(int len, int shift);
    tb_pframe pf;
    pf = pframe_min_cuts(len, shift);
    if (pf.frags.size() < 6) begin
      fail($sformatf("P8: frame of %0d bytes cut into %0d fragments", len, pf.frags.size()));
      return;
    end
    send_frags(pf, 0, 1, 1'b0);
    send_between();
    send_frags(pf, 5, -1, 1'b0);
    expect_outcome(pf, 1, RxErrCrc, 1'b0, "P8");
  endtask

  task automatic run_cases(string name, int rounds);
    for (int r = 0; r < rounds; r++) begin
      case (name)
        "p1": test_p1();
        "p2": test_p2();
        "p3": test_p3(r % 2 == 1);
        "p4": test_p4();
        "p5": test_p5();
        "p6": test_p6();
        "p7": test_p7();
        "p8": test_p8(384 + 5 * ((r / 8) % 8) + (r % 8) + 8 * $urandom_range(20), (r / 8) % 8);
        default: ;
      endcase
      send_between();
      check_every(r, 10);
    end
  endtask

  // Random frames with faults on random fragments
  task automatic test_frag(int rounds, int tx_reset_pct);
    for (int r = 0; r < rounds; r++) begin
      tb_pframe pf;
      pf = random_pframe();
      if (pct(tx_reset_pct) && pf.frags.size() > 1) begin
        send_frags(pf, 0, $urandom_range(pf.frags.size() - 1, 1));
        tx_reset();
      end else begin
        send_frags(pf);
      end
      send_between();
      check_every(r, 25);
    end
  endtask

  // A new start while a frame is open, with the open frame at every stage
  task automatic test_start_open(int rounds);
    for (int r = 0; r < rounds; r++) begin
      tb_pframe a;
      a = pframe_at_least(2);
      send_frags(a, 0, $urandom_range(a.frags.size() - 1, 1), 1'b0);
      send_between();
      if (pct(20)) tx_reset();
      send_frags(random_pframe(), 0, -1, 1'b0);
      expect_outcome(a, 1, RxErrFragment, 1'b0, "start while open");
      check_every(r, 10);
    end
  endtask

  task automatic test_wrong_count(int rounds, bit frag_count_only = 1'b0);
    for (int r = 0; r < rounds; r++) begin
      tb_pframe pf;
      int bad;
      bit other_frame;
      pf = pframe_at_least(2);
      bad = $urandom_range(pf.frags.size() - 1, 1);
      other_frame = !frag_count_only && pct(50);
      void'(apply_fault(pf.frags[bad], other_frame ? FaultFrameCount : FaultFragCount));
      send_frags(pf, 0, -1, 1'b0);
      // A continuation with another frame count is counted, and so is the
      // next one because it again differs from the count being discarded
      if (other_frame) begin
        tb_frame got[$];
        int want;
        got  = model.by_frame[pf.id];
        want = (bad == pf.frags.size() - 1) ? 2 : 3;
        if (got.size() != want) begin
          fail(
              $sformatf(
              "other frame count: frame %0d has %0d outcomes, expected %0d", pf.id, got.size(), want
              ));
        end else begin
          foreach (got[i])
          if (got[i].err != RxErrFragment || got[i].void_hdr != (i > 0))
            fail($sformatf("other frame count: frame %0d outcome %0d wrong", pf.id, i));
        end
      end else begin
        expect_outcome(pf, 1, RxErrFragment, 1'b0, "other fragment count");
      end
      send_between();
      check_every(r, 10);
    end
  endtask

  // The receiver resets with a frame open, so its continuations are dropped
  // without a count until the next start
  task automatic test_frag_reset(int rounds, bit use_link);
    for (int r = 0; r < rounds; r++) begin
      tb_pframe pf;
      int stop;
      pf   = pframe_at_least(3);
      stop = $urandom_range(pf.frags.size() - 1, 1);
      send_frags(pf, 0, stop, 1'b0);
      send_between();
      drain_and_check();
      all_maybe();
      if (use_link) begin
        link_up = 1'b0;
        model.link_down();
        repeat ($urandom_range(30, 5)) @(posedge clk);
        link_up = 1'b1;
        repeat (20) @(posedge clk);
      end else begin
        dut_reset();
      end
      check_segment();
      obs_hdrs = {};
      send_frags(pf, stop, -1, 1'b0);
      send_between();
      if (model.by_frame[pf.id].size() != 1) fail("continuations after a reset were counted");
      test_frag(4, 0);
      drain_and_check();
    end
  endtask

  // ===========================================================================
  // Control characters in the preamble
  // ===========================================================================

  int pre_cases = 0;

  // A frame end held for the next cycle right behind another, as when a
  // Terminate in the preamble follows the end of a lane-4 frame
  int tails_back_to_back = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_decode.tail_q.valid && u_dut.u_decode.tail_d.valid) tails_back_to_back++;
  end

  // Outcome that the specification gives a frame or fragment with a control
  // character in its preamble: an XGMII error, counted once and with a header
  // record like any other frame. A Terminate ends the frame before its first
  // byte, and a delimiter that never arrives or is a control character makes
  // an express frame of it.
  function automatic void expect_pre_ctl(tb_frame f, bit [7:0] code, int pos, string who);
    bit to_express;
    to_express = (f.wire_kind == FrameExpress) || (pos == 7) || (code == XgmiiTerminate);
    if (!to_express) return;
    if (f.kind != FrameExpress) fail({who, ": not taken as an express frame"});
    if (f.err != RxErrXgmii) fail($sformatf("%s: model gives error %0d", who, f.err));
    if (f.estop_fate == FateNone && f.cell_fate != FateMust) fail({who, ": not expected"});
    if (code == XgmiiTerminate && f.wbytes.size() != 0) fail({who, ": bytes after a Terminate"});
  endfunction

  // code at position pos of an express frame, a start fragment or the first
  // continuation, behind a Start in lane 0 or lane 4. A second control
  // character may be given as well.
  task automatic pre_ctl_case(sl_frame_kind_e kind, bit lane4, int pos, bit [7:0] code,
                              int pos2 = -1, bit [7:0] code2 = XgmiiIdle);
    tb_frame  f;
    tb_pframe pf;
    string    who;
    who = $sformatf("kind %0d lane4 %0d code %02h at %0d", kind, lane4, code, pos);
    if (pos2 >= 0) who = {who, $sformatf(" and %02h at %0d", code2, pos2)};
    pre_cases++;
    if (kind == FrameExpress) begin
      f = whole_frame($urandom_range(160, 0));
      if (pct(30)) f.da = cfg.estop_da;
    end else begin
      make_idle();
      pf = pframe_at_least((kind == FramePreCont) ? 3 : 2);
      f  = pf.frags[(kind == FramePreCont) ? 1 : 0];
    end
    f.lane4    = lane4;
    f.lane_any = 1'b0;
    f.add_pre_ctl(pos, code);
    if (pos2 >= 0) f.add_pre_ctl(pos2, code2);
    if (kind == FrameExpress) send(f);
    else send_frags(pf, 0, -1, 1'b0);
    expect_pre_ctl(f, code, pos, who);

    // The preemptable frame that the fragment belonged to
    if (kind == FramePreStart && f.kind == FrameExpress) begin
      expect_outcome(pf, 1, RxErrFragment, 1'b1, who);
    end else if (kind == FramePreStart) begin
      expect_outcome(pf, 1, RxErrXgmii, 1'b0, who);
    end else if (kind == FramePreCont && (f.kind == FrameExpress || pos == 6)) begin
      expect_outcome(pf, 1, RxErrFragment, 1'b0, who);
    end else if (kind == FramePreCont) begin
      expect_outcome(pf, 1, RxErrXgmii, 1'b0, who);
    end
  endtask

  task automatic test_pre_ctl();
    bit [7:0] codes[$];
    codes = '{XgmiiSequence, XgmiiIdle, XgmiiStart, XgmiiTerminate, XgmiiError, 8'h5C, 8'hE6};
    foreach (codes[c]) begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int pos = 1; pos <= 7; pos++) begin
          for (int kind = 0; kind < 3; kind++) begin
            pre_ctl_case(sl_frame_kind_e'(kind), lane[0], pos, codes[c]);
            if (pct(30)) send_random(1);
          end
        end
        drain_and_check();
      end
    end

    // A Start behind a Terminate in the word of a lane-0 Start begins no frame
    for (int pos = 1; pos <= 3; pos++) begin
      for (int kind = 0; kind < 3; kind++) begin
        pre_ctl_case(sl_frame_kind_e'(kind), 1'b0, pos, XgmiiTerminate, 4, XgmiiStart);
      end
    end
    drain_and_check();
  endtask

  // ===========================================================================
  // Test selection
  // ===========================================================================

  string test_name;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    cfg.max_frame_len = LenW'(MaxFrameDefault);
    cfg.estop_da = {$urandom, $urandom};
    cfg.estop_da[40] = 1'b1;
    cfg.estop_enable = 1'b0;
    model.cfg = cfg;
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
        // Frames too short for their end to leave the start word, in both lanes
        for (int len = 0; len < XgmiiLanes; len++) begin
          for (int lane = 0; lane < 2; lane++) begin
            tb_frame f;
            f = gen();
            f.len = len;
            f.lane4 = lane[0];
            f.lane_any = 1'b0;
            send(f);
          end
        end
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
      "p1", "p2", "p3", "p4", "p5", "p6", "p7": begin
        k_between = 40;
        k_len_max = 300;
        run_cases(test_name, 60);
      end
      "p8": begin
        k_between = 40;
        k_len_max = 300;
        k_pre_len_max = 600;
        run_cases(test_name, 128);
      end
      "frag": begin
        cfg.estop_enable = 1'b1;
        k_fault = 8;
        k_short = 3;
        k_between = 50;
        k_err = 5;
        k_estop = 5;
        k_len_max = 400;
        test_frag(400, 5);
      end
      "bad_mcrc": begin
        k_between = 30;
        k_len_max = 300;
        for (int r = 0; r < 150; r++) begin
          tb_pframe pf;
          pf = pframe_at_least(2);
          void'(apply_fault(pf.frags[$urandom_range(pf.frags.size()-2)], FaultTrailer));
          send_frags(pf, 0, -1, 1'b0);
          expect_outcome(pf, 1, RxErrCrc, 1'b0, "bad mCRC");
          send_between();
          check_every(r, 10);
        end
      end
      "express_mid": begin
        cfg.estop_enable = 1'b1;
        k_between = 100;
        k_between_max = 4;
        k_err = 15;
        k_estop = 10;
        k_len_max = 300;
        k_pre_len_min = 124;
        test_frag(150, 0);
      end
      "start_open": begin
        k_between = 30;
        k_len_max = 300;
        test_start_open(120);
      end
      "wrong_count": begin
        k_between = 30;
        k_len_max = 300;
        test_wrong_count(150);
      end
      "drop_close": begin
        k_between = 30;
        k_len_max = 300;
        test_wrong_count(100, 1'b1);
      end
      "frag_reset": begin
        k_between = 30;
        k_len_max = 300;
        test_frag_reset(12, 1'b0);
      end
      "frag_link": begin
        k_between = 30;
        k_len_max = 300;
        test_frag_reset(12, 1'b1);
      end
      "frag_b2b": begin
        k_gap_zero = 100;
        k_lane_any = 80;
        k_len_min = 64;
        k_len_max = 80;
        k_pre_len_min = 124;
        k_pre_len_max = 260;
        k_between = 60;
        k_between_max = 2;
        k_fault = 4;
        test_frag(600, 3);
      end
      "frag_overflow": begin
        overflow_mode = 1'b1;
        cfg.estop_enable = 1'b1;
        hdr_depth = 1;
        hdr_drain = 5;
        cell_depth = 5;
        cell_drain = 25;
        estop_depth = 3;
        estop_drain = 40;
        k_len_min = 20;
        k_len_max = 300;
        k_pre_len_max = 700;
        k_between = 50;
        k_err = 5;
        k_estop = 5;
        k_fault = 5;
        test_frag(300, 5);
      end
      "pre_ctl": begin
        cfg.estop_enable = 1'b1;
        k_len_max = 300;
        test_pre_ctl();
      end
      "pre_ctl_b2b": begin
        cfg.estop_enable = 1'b1;
        k_len_min = 0;
        k_len_max = 96;
        k_gap_zero = 100;
        k_lane_any = 80;
        k_err = 10;
        k_estop = 10;
        k_pre_ctl = 40;
        send_random(3000);
      end
      "short_frag": begin
        k_short = 60;
        k_between = 40;
        k_len_max = 200;
        k_pre_len_max = 600;
        k_max_frags = 12;
        test_frag(300, 0);
      end
      "frag_oversize": begin
        cfg.max_frame_len = LenW'($urandom_range(900, 200));
        k_len_max = 300;
        k_pre_len_min = 150;
        k_pre_len_max = 1300;
        k_between = 30;
        test_frag(200, 0);
      end
      default: fail({"unknown test ", test_name});
    endcase

    drain_and_check();
    finish_test();
  end

  // ===========================================================================
  // Coverage and end of test
  // ===========================================================================

  function automatic bit frag_test();
    return test_name.substr(0, 0) == "p" || test_name.substr(0, 3) == "frag" ||
        test_name == "bad_mcrc" || test_name == "express_mid" || test_name == "start_open" ||
        test_name == "wrong_count" || test_name == "drop_close" || test_name == "short_frag";
  endfunction

  function automatic void check_coverage();
    if (test_name == "basic" || test_name == "lengths" || test_name == "b2b") begin
      if (builder.starts[0] == 0 || builder.starts[1] == 0) fail("a start lane was never used");
    end
    if (test_name == "b2b" || test_name == "frag_b2b") begin
      // The shortest gap puts the next start in lane 4 after a terminate in
      // lanes 0 to 3, and in lane 0 of the next word otherwise
      for (int term = 0; term < 8; term++)
      if (builder.min_gap_bins[term<4][term] == 0)
        fail($sformatf("no shortest gap after a terminate in lane %0d", term));
    end
    if (test_name == "errors") begin
      if (seen_err[0][RxErrRunt] == 0) fail("no runt frame seen");
      if (seen_err[0][RxErrOversize] == 0) fail("no oversize frame seen");
      if (seen_err[0][RxErrCrc] == 0) fail("no CRC error seen");
      if (seen_err[0][RxErrXgmii] == 0) fail("no XGMII error seen");
      if (seen_err[1][RxErrFragment] == 0) fail("no fragment error seen");
    end
    if (test_name == "overflow" || test_name == "frag_overflow") begin
      if (seen_err[0][RxErrOverflow] + seen_err[1][RxErrOverflow] == 0) fail("no overflow seen");
      if (seen_hdr_lost == 0) fail("no lost header seen");
    end
    if (test_name == "frag_overflow" && seen_err[1][RxErrOverflow] == 0)
      fail("no preemptable overflow seen");
    if (overflow_mode && refused_frames == 0) fail("no frame refused by the cell crossing");
    if (!overflow_mode && refused_frames != 0)
      fail($sformatf("%0d frames refused with room in the cell crossing", refused_frames));
    if (test_name == "short_frag" && model.short_frags == 0) fail("no short fragment sent");
    if (test_name == "pre_ctl" && pre_cases == 0) fail("no preamble case sent");
    if (test_name == "pre_ctl_b2b" && tails_back_to_back == 0)
      fail("no frame end held right behind another");
    if (test_name == "drop_close" && close_alone == 0) fail("no close on a word of its own");
    if (test_name == "frag_oversize" && seen_err[1][RxErrOversize] == 0)
      fail("no oversize preemptable frame seen");
    if (frag_test() && checked_pre == 0) fail("no preemptable frame checked");
    if (test_name == "frag" || test_name == "express_mid" || test_name == "frag_b2b" ||
        test_name == "start_open" || test_name == "p3") begin
      if (model.delivered == 0) fail("no preemptable frame delivered");
    end
    if (test_name == "frag" || test_name == "express_mid" || test_name == "frag_b2b") begin
      if (interleaved == 0) fail("cells of the two classes never interleaved");
      if (model.appended == 0) fail("no continuation appended");
    end
    if (test_name == "frag") begin
      if (model.closed == 0) fail("no open frame abandoned");
      if (model.orphans == 0) fail("no orphan continuation counted");
      if (model.silent == 0) fail("no continuation dropped without a count");
    end
  endfunction

  task automatic finish_test();
    check_coverage();
    $display("starts lane0 %0d lane4 %0d, express frame ends: none %0d runt %0d oversize %0d",
             builder.starts[0], builder.starts[1], seen_err[0][RxErrNone], seen_err[0][RxErrRunt],
             seen_err[0][RxErrOversize]);
    $display("crc %0d xgmii %0d overflow %0d, lost headers %0d", seen_err[0][RxErrCrc],
             seen_err[0][RxErrXgmii], seen_err[0][RxErrOverflow], seen_hdr_lost);
    $display("preemptable frame ends: none %0d runt %0d oversize %0d crc %0d xgmii %0d",
             seen_err[1][RxErrNone], seen_err[1][RxErrRunt], seen_err[1][RxErrOversize],
             seen_err[1][RxErrCrc], seen_err[1][RxErrXgmii]);
    $display("fragment %0d overflow %0d, interleaved starts %0d", seen_err[1][RxErrFragment],
             seen_err[1][RxErrOverflow], interleaved);
    $display("refused by the cell crossing %0d", refused_frames);
    $display("rules: delivered %0d counted %0d abandoned %0d orphans %0d silent %0d appended %0d",
             model.delivered, model.counted, model.closed, model.orphans, model.silent,
             model.appended);
    $display("closes %0d, of them %0d on a word of their own", close_words, close_alone);
    $display("checked %0d cell frames (%0d preemptable), %0d headers, %0d emergency stops",
             checked_cells, checked_pre, checked_hdrs, checked_estops);
    if (checked_cells == 0) fail("no frame was checked");
    if (count_checks == 0) fail("the delimiter count was never checked");
    end_test(errors, $sformatf("%0d errors", errors));
  endtask

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

endmodule
