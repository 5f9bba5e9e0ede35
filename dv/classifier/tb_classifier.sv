// =============================================================================
// tb_classifier.sv: classifier unit testbench
// =============================================================================

module tb_classifier;

  import sl_pkg::*;
  import tb_cls_pkg::*;
  import tb_verdict_pkg::*;

  localparam longint WatchdogCycles = 600000;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned InstallLimit = 64;

  localparam logic [19:0] PortBase = 20'h1_0000;
  localparam logic [19:0] PortStride = 20'h400;
  localparam logic [19:0] StreamBase = 20'h2_0000;
  localparam logic [19:0] StreamStride = 20'h40;

  localparam logic [9:0] OffDefaultMask = 10'h000;
  localparam logic [9:0] OffPcpMap = 10'h004;
  localparam logic [5:0] OffKeyDaLo = 6'h00;
  localparam logic [5:0] OffKeyDaHi = 6'h04;
  localparam logic [5:0] OffKeyCtrl = 6'h08;
  localparam logic [5:0] OffKeyStatus = 6'h0C;
  localparam logic [5:0] OffFwdMask = 6'h10;
  localparam logic [5:0] OffFwdCtrl = 6'h14;

  // FWD_CTRL bits that exist: queue, flags, tag mask, valid
  localparam logic [31:0] FwdCtrlBits = 32'h8000_0707 | (32'((1 << NumPorts) - 1) << 16);

  // ===========================================================================
  // Clock, reset and the unit under test
  // ===========================================================================

  logic                          clk;
  logic                          rst_n;
  logic           [NumPorts-1:0] port_up;
  logic           [NumPorts-1:0] hdr_valid;
  sl_hdr_rec_t                   hdr         [NumPorts];
  logic           [NumPorts-1:0] hdr_ready;
  logic           [         1:0] res_valid;
  sl_cls_out_t                   res         [       2];
  logic           [         1:0] res_ready;
  sl_cfg_req_t                   cfg_req;
  sl_cfg_rsp_t                   cfg_rsp;
  logic                          install_err;
  logic           [         1:0] jq_valid;
  sl_wd_judge_t                  jq          [       2];
  sl_wd_verdict_t                jv          [       2];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  sl_classifier u_dut (
      .clk_i        (clk),
      .rst_n_i      (rst_n),
      .port_up_i    (port_up),
      .hdr_valid_i  (hdr_valid),
      .hdr_i        (hdr),
      .hdr_ready_o  (hdr_ready),
      .res_valid_o  (res_valid),
      .res_o        (res),
      .res_ready_i  (res_ready),
      .cfg_req_i    (cfg_req),
      .cfg_rsp_o    (cfg_rsp),
      .install_err_o(install_err),
      .jq_valid_o   (jq_valid),
      .jq_o         (jq),
      .jv_i         (jv)
  );

  // ===========================================================================
  // Testbench state
  // ===========================================================================

  cls_model                    model;
  cls_window                   window;
  cls_expect                   pending               [NumPorts] [$];
  sl_hdr_rec_t                 hdr_queue             [NumPorts] [$];
  key_t                        key_pool              [       $];
  logic        [FrameNumW-1:0] frame_count           [NumPorts];

  int                          hot_stream = -1;
  key_t                        hot_keys              [       $];
  bit                          lookup_only;
  longint                      cycle;
  int                          errors;
  string                       first_failure;
  bit                          traffic_on;
  int                          load_pct;
  int                          ready_pct             [       2];
  longint                      lane_results          [       2];
  longint                      results_total;
  int                          install_errs_seen;
  int                          install_errs_expected;
  int                          cfg_wait_max;
  int                          install_time_max;

  // Events inside the unit, counted to show what a test reached
  longint                      seen_steal;
  longint                      seen_clear;
  longint                      seen_bypass;
  longint                      seen_ovf_hit;

  always @(posedge clk) begin
    if (rst_n) begin
      if (|u_dut.steal) seen_steal++;
      if (u_dut.u_install.state_q == u_dut.u_install.StClear) seen_clear++;
      if (u_dut.g_lane[0].u_lookup.sel_cand_q && u_dut.g_lane[0].u_lookup.fwd_bypass) begin
        seen_bypass++;
      end
      if (u_dut.g_lane[1].u_lookup.sel_cand_q && u_dut.g_lane[1].u_lookup.fwd_bypass) begin
        seen_bypass++;
      end
      if (u_dut.g_lane[0].u_lookup.cmp_valid_q && u_dut.g_lane[0].u_lookup.cmp_ovf_hit_q) begin
        seen_ovf_hit++;
      end
      if (u_dut.g_lane[1].u_lookup.cmp_valid_q && u_dut.g_lane[1].u_lookup.cmp_ovf_hit_q) begin
        seen_ovf_hit++;
      end
    end
  end

  // ===========================================================================
  // Watchdog stand-in
  // ===========================================================================

  // With +verdicts every judge request is answered WdJudgeLatency cycles
  // later with a verdict made from its own port and frame number, and every
  // result must carry the verdict of its own header
  bit           verdicts_on;
  sl_wd_judge_t jq_delay             [2][WdJudgeLatency];
  logic         jq_delay_ok          [2][WdJudgeLatency];
  longint       judge_count;
  longint       headers_taken;
  bit           ports_stay_up = 1'b1;

  function automatic sl_wd_verdict_t verdict_for(int port, logic [FrameNumW-1:0] frame_num);
    sl_wd_verdict_t v;
    v.verdict = sl_verdict_e'((frame_num + 8'(port)) % 6);
    v.pending = frame_num[0] ^ 1'(port);
    v.window  = frame_num ^ 8'(port * 37);
    return v;
  endfunction

  function automatic sl_cls_out_t with_verdict(sl_cls_out_t out, sl_hdr_rec_t h, int port);
    sl_wd_verdict_t v;
    if (!verdicts_on) return out;
    v                     = verdict_for(port, h.frame_num);
    out.result.verdict    = v.verdict;
    out.result.wd_pending = v.pending;
    out.result.wd_window  = v.window;
    return out;
  endfunction

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      jv[l] = '0;
      if (verdicts_on && jq_delay_ok[l][WdJudgeLatency-1]) begin
        jv[l] = verdict_for(int'(jq_delay[l][WdJudgeLatency-1].port),
                            jq_delay[l][WdJudgeLatency-1].frame_num);
      end
    end
  end

  always @(posedge clk) begin
    for (int l = 0; l < 2; l++) begin
      for (int i = WdJudgeLatency - 1; i > 0; i--) begin
        jq_delay[l][i]    <= jq_delay[l][i-1];
        jq_delay_ok[l][i] <= jq_delay_ok[l][i-1];
      end
      jq_delay[l][0]    <= jq[l];
      jq_delay_ok[l][0] <= rst_n && jq_valid[l];
      if (rst_n && jq_valid[l]) judge_count++;
    end
  end

  function automatic void fail(string text);
    errors++;
    if (first_failure == "") first_failure = text;
    if (errors <= MaxReports) $error("cycle %0d: %s", cycle, text);
  endfunction

  // ===========================================================================
  // Headers
  // ===========================================================================

  function automatic sl_hdr_rec_t make_header(int port);
    sl_hdr_rec_t h = '0;
    int          kind = $urandom_range(99);
    key_t        key;

    h.frame_num = frame_count[port];
    frame_count[port]++;
    h.preemptable = 1'($urandom_range(1));
    h.lane4       = 1'($urandom_range(1));
    h.ts          = {$urandom, $urandom, $urandom};
    h.da          = {$urandom, $urandom};
    h.vlan_valid  = 1'($urandom_range(1));
    h.vlan_tci    = 16'($urandom);
    h.rtag_seq    = 16'($urandom);

    if (lookup_only) kind = $urandom_range(74);

    // Headers of the stream being changed race with the change
    if (hot_stream >= 0 && $urandom_range(99) < 40) begin
      if (hot_keys.size() > 0 && (lookup_only || $urandom_range(1))) begin
        key  = hot_keys[$urandom_range(hot_keys.size()-1)];
        h.da = key[47:0];
        if (key[59:48] != '0) h.vlan_valid = 1'b1;
        h.vlan_tci[11:0] = key[59:48];
      end else begin
        h.rtag_valid  = 1'b1;
        h.rtag_handle = 16'(hot_stream);
      end
    end else if (kind < 60 && key_pool.size() > 0) begin
      key  = key_pool[$urandom_range(key_pool.size()-1)];
      h.da = key[47:0];
      if (key[59:48] != '0) h.vlan_valid = 1'b1;
      h.vlan_tci[11:0] = key[59:48];
    end else if (kind < 75) begin
      // miss, or an R-tag below
    end else if (kind < 94) begin
      h.rtag_valid  = 1'b1;
      h.rtag_handle = (kind < 89) ? 16'($urandom_range(NumStreams - 1)) : 16'($urandom);
    end else begin
      h.void_rec    = 1'b1;
      h.rtag_valid  = 1'($urandom_range(1));
      h.rtag_handle = 16'($urandom_range(NumStreams - 1));
    end
    return h;
  endfunction

  function automatic void accept_header(int port, sl_hdr_rec_t h);
    cls_expect entry;
    if (!port_up[port]) return;
    headers_taken++;
    entry       = new();
    entry.hdr   = h;
    entry.port  = port;
    entry.cycle = cycle;
    if (window != null) begin
      entry.window = window;
    end else begin
      entry.result = with_verdict(model.cur.eval(h, port), h, port);
    end
    pending[port].push_back(entry);
  endfunction

  // ===========================================================================
  // Results
  // ===========================================================================

  function automatic bit result_matches(cls_expect entry, sl_cls_out_t out);
    if (entry.window == null) return out === entry.result;
    if (out === with_verdict(
            entry.window.old_state.eval(entry.hdr, entry.port), entry.hdr, entry.port
        )) begin
      return 1;
    end
    if (entry.window.new_state != null && out === with_verdict(
            entry.window.new_state.eval(entry.hdr, entry.port), entry.hdr, entry.port
        )) begin
      return 1;
    end
    return 0;
  endfunction

  function automatic void check_result(int lane, sl_cls_out_t out);
    int          port = int'(out.port);
    cls_expect   entry;
    sl_cls_out_t want;

    lane_results[lane]++;
    results_total++;
    if ($isunknown(out)) begin
      fail($sformatf("lane %0d result has unknown bits: %p", lane, out));
      return;
    end
    while (pending[port].size() > 0) begin
      entry = pending[port][0];
      if (result_matches(entry, out)) begin
        void'(pending[port].pop_front());
        return;
      end
      if (entry.optional) begin
        void'(pending[port].pop_front());
        continue;
      end
      want = (entry.window == null) ? entry.result : entry.window.old_state.eval(entry.hdr, port);
      fail($sformatf(
           "lane %0d port %0d frame %0d: got %p, want %p (header %p)",
           lane,
           port,
           entry.hdr.frame_num,
           out,
           want,
           entry.hdr
           ));
      void'(pending[port].pop_front());
      return;
    end
    fail($sformatf("lane %0d: result with no header: %p", lane, out));
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > WatchdogCycles) begin
        $display("TEST FAILED: watchdog after %0d cycles", cycle);
        $fatal(1, "watchdog");
      end

      for (int p = 0; p < NumPorts; p++) begin
        if (hdr_valid[p] && hdr_ready[p]) begin
          accept_header(p, hdr_queue[p][0]);
          void'(hdr_queue[p].pop_front());
        end else if (hdr_valid[p] && !port_up[p]) begin
          fail($sformatf("header of port %0d, which is down, not taken", p));
        end
      end

      for (int l = 0; l < 2; l++) begin
        if (res_valid[l] && res_ready[l]) check_result(l, res[l]);
      end
      if (install_err) install_errs_seen++;

      for (int p = 0; p < NumPorts; p++) begin
        if (traffic_on && hdr_queue[p].size() < 2 && $urandom_range(99) < load_pct) begin
          hdr_queue[p].push_back(make_header(p));
        end
        hdr_valid[p] <= (hdr_queue[p].size() > 0);
        hdr[p]       <= (hdr_queue[p].size() > 0) ? hdr_queue[p][0] : '0;
      end
      for (int l = 0; l < 2; l++) begin
        res_ready[l] <= ($urandom_range(99) < ready_pct[l]);
      end
    end
  end

  // ===========================================================================
  // Configuration bus
  // ===========================================================================

  task automatic cfg_access(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int waited = 0;
    @(posedge clk);
    cfg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    forever begin
      @(posedge clk);
      if (cfg_rsp.done) break;
      waited++;
      if (waited > CfgTimeoutCycles) begin
        fail($sformatf("no answer to access of 0x%05h", addr));
        break;
      end
    end
    rdata = cfg_rsp.rdata;
    err   = cfg_rsp.err;
    cfg_req <= '0;
    if (waited > cfg_wait_max) cfg_wait_max = waited;
  endtask

  task automatic reg_write(input logic [19:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          err;
    cfg_access(1'b1, addr, data, rdata, err);
    if (err) fail($sformatf("write of 0x%05h answered err", addr));
  endtask

  task automatic reg_expect(input logic [19:0] addr, input logic [31:0] want);
    logic [31:0] rdata;
    bit          err;
    cfg_access(1'b0, addr, '0, rdata, err);
    if (err) fail($sformatf("read of 0x%05h answered err", addr));
    else if (rdata !== want) begin
      fail($sformatf("read of 0x%05h: got 0x%08h, want 0x%08h", addr, rdata, want));
    end
  endtask

  task automatic reg_expect_err(input bit write, input logic [19:0] addr);
    logic [31:0] rdata;
    bit          err;
    cfg_access(write, addr, 32'hFFFF_FFFF, rdata, err);
    if (!err) fail($sformatf("%s of 0x%05h not answered err", write ? "write" : "read", addr));
  endtask

  function automatic logic [19:0] port_reg(int port, logic [9:0] offset);
    return PortBase + 20'(port) * PortStride + 20'(offset);
  endfunction

  function automatic logic [19:0] stream_reg(int stream, logic [5:0] offset);
    return StreamBase + 20'(stream) * StreamStride + 20'(offset);
  endfunction

  // ===========================================================================
  // Changes under traffic
  // ===========================================================================

  task automatic change_begin();
    if (!traffic_on) return;
    window           = new();
    window.old_state = model.cur.copy();
    // Headers queued at the ports now include the stream being changed
    repeat (12) @(posedge clk);
  endtask

  task automatic change_apply();
    if (window != null) window.new_state = model.cur.copy();
  endtask

  task automatic change_end();
    if (window == null) return;
    repeat (10) @(posedge clk);
    window = null;
  endtask

  task automatic set_default_mask(int port, logic [NumPorts-1:0] mask);
    change_begin();
    model.cur.default_mask[port] = mask;
    change_apply();
    reg_write(port_reg(port, OffDefaultMask), 32'(mask));
    change_end();
  endtask

  task automatic set_pcp_map(int port, logic [23:0] map);
    change_begin();
    model.cur.pcp_map[port] = map;
    change_apply();
    reg_write(port_reg(port, OffPcpMap), 32'(map));
    change_end();
  endtask

  task automatic set_fwd(int stream, logic [NumPorts-1:0] mask, logic [31:0] ctrl);
    reg_write(stream_reg(stream, OffFwdMask), 32'(mask));
    model.fwd_stage[stream] = mask;
    hot_stream = stream;
    hot_keys.delete();
    if (model.installed[stream]) hot_keys.push_back(model.key[stream]);
    change_begin();
    model.commit_fwd(stream, ctrl);
    change_apply();
    reg_write(stream_reg(stream, OffFwdCtrl), ctrl);
    change_end();
  endtask

  function automatic logic [31:0] random_ctrl(int valid_pct);
    logic [31:0] ctrl = $urandom & FwdCtrlBits;
    ctrl[31] = ($urandom_range(99) < valid_pct);
    return ctrl;
  endfunction

  // Writes the staging words, commits and checks KEY_STATUS, which waits
  // for the install to finish
  task automatic key_command(int stream, bit install, key_t key);
    bit            placed = 1'b1;
    longint        start;
    logic   [31:0] rdata;
    bit            err;
    hot_stream = stream;
    hot_keys.delete();
    if (model.installed[stream]) hot_keys.push_back(model.key[stream]);
    if (install) hot_keys.push_back(key);
    if (install) begin
      reg_write(stream_reg(stream, OffKeyDaLo), key[31:0]);
      reg_write(stream_reg(stream, OffKeyDaHi), {4'h0, key[59:48], key[47:32]});
    end
    change_begin();
    if (install) placed = model.install(stream, key);
    else model.remove(stream);
    change_apply();
    if (!placed) install_errs_expected++;
    start = cycle;
    reg_write(stream_reg(stream, OffKeyCtrl), 32'(install));
    cfg_access(1'b0, stream_reg(stream, OffKeyStatus), '0, rdata, err);
    if (int'(cycle - start) > install_time_max) install_time_max = int'(cycle - start);
    if (int'(cycle - start) > InstallLimit) begin
      fail($sformatf("install of stream %0d took %0d cycles", stream, cycle - start));
    end
    if (err || rdata !== model.status(stream)) begin
      fail($sformatf(
           "stream %0d KEY_STATUS 0x%08h err %0d, want 0x%08h",
           stream,
           rdata,
           err,
           model.status(
               stream
           )
           ));
    end
    change_end();
  endtask

  function automatic key_t random_key();
    key_t key;
    do begin
      key = {12'($urandom), 16'($urandom), $urandom};
      if ($urandom_range(3) == 0) key[59:48] = '0;
    end while (model.cur.owner.exists(
        key
    ));
    return key;
  endfunction

  // A key of the given sets in tables A and B, found by trial
  function automatic key_t key_for_sets(int set_a, int set_b);
    key_t key;
    do begin
      key = {12'($urandom), 16'($urandom), $urandom};
    end while (set_of(
        key, 0
    ) != set_a || set_of(
        key, 1
    ) != set_b || model.cur.owner.exists(
        key
    ));
    return key;
  endfunction

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic phase_registers();
    logic [NumPorts-1:0] mask;
    logic [        23:0] map;
    int                  stream;
    logic [        31:0] word;

    $display("phase: registers");
    for (int p = 0; p < NumPorts; p++) begin
      reg_expect(port_reg(p, OffDefaultMask), 32'((1 << NumPorts) - 1));
      reg_expect(port_reg(p, OffPcpMap), 32'h00FA_C688);
    end
    for (int p = 0; p < NumPorts; p++) begin
      mask = NumPorts'($urandom);
      map  = 24'($urandom);
      reg_write(port_reg(p, OffDefaultMask), 32'hFFFF_FF00 | 32'(mask));
      model.cur.default_mask[p] = mask | ~NumPorts'(8'hFF);
      reg_write(port_reg(p, OffPcpMap), {8'hFF, map});
      model.cur.pcp_map[p] = map;
    end
    for (int p = 0; p < NumPorts; p++) begin
      reg_expect(port_reg(p, OffDefaultMask), 32'(model.cur.default_mask[p]));
      reg_expect(port_reg(p, OffPcpMap), 32'(model.cur.pcp_map[p]));
    end

    // Stream words read zero until written
    for (int i = 0; i < 4; i++) begin
      stream = $urandom_range(NumStreams - 1);
      reg_expect(stream_reg(stream, OffKeyDaLo), '0);
      reg_expect(stream_reg(stream, OffKeyDaHi), '0);
      reg_expect(stream_reg(stream, OffKeyCtrl), '0);
      reg_expect(stream_reg(stream, OffKeyStatus), '0);
      reg_expect(stream_reg(stream, OffFwdMask), '0);
      reg_expect(stream_reg(stream, OffFwdCtrl), '0);
    end

    // Staging words and the committed forwarding entry
    stream = $urandom_range(NumStreams - 1);
    word   = $urandom;
    reg_write(stream_reg(stream, OffKeyDaLo), word);
    reg_write(stream_reg(stream, OffKeyDaHi), 32'hFFFF_FFFF);
    reg_expect(stream_reg(stream, OffKeyDaLo), word);
    reg_expect(stream_reg(stream, OffKeyDaHi), 32'h0FFF_FFFF);
    reg_write(stream_reg(stream, OffFwdMask), 32'hFFFF_FFFF);
    model.fwd_stage[stream] = '1;
    reg_expect(stream_reg(stream, OffFwdMask), '0);
    model.commit_fwd(stream, 32'h7FFF_FFFF);
    reg_write(stream_reg(stream, OffFwdCtrl), 32'h7FFF_FFFF);
    reg_expect(stream_reg(stream, OffFwdMask), 32'((1 << NumPorts) - 1));
    reg_expect(stream_reg(stream, OffFwdCtrl), FwdCtrlBits & 32'h7FFF_FFFF);
    reg_write(stream_reg(stream, OffFwdMask), 32'h1);
    model.fwd_stage[stream] = 1;
    reg_expect(stream_reg(stream, OffFwdMask), 32'((1 << NumPorts) - 1));
    model.commit_fwd(stream, 32'h8000_0003);
    reg_write(stream_reg(stream, OffFwdCtrl), 32'h8000_0003);
    reg_expect(stream_reg(stream, OffFwdMask), 32'h1);
    reg_expect(stream_reg(stream, OffFwdCtrl), 32'h8000_0003);

    // Addresses outside the classifier's registers
    reg_expect_err(1'b0, port_reg(0, 10'h008));
    reg_expect_err(1'b1, port_reg(1, 10'h03C));
    reg_expect_err(1'b0, port_reg(0, 10'h002));
    reg_expect_err(1'b1, port_reg(NumPorts, OffDefaultMask));
    reg_expect_err(1'b0, port_reg(63, OffPcpMap));
    reg_expect_err(1'b1, stream_reg(0, OffKeyStatus));
    reg_expect_err(1'b0, stream_reg(1, 6'h18));
    reg_expect_err(1'b1, stream_reg(2, 6'h1C));
    reg_expect_err(1'b0, stream_reg(3, 6'h20));
    reg_expect_err(1'b1, stream_reg(4, 6'h3C));
    reg_expect_err(1'b0, stream_reg(NumStreams, OffKeyDaLo));
    reg_expect_err(1'b1, stream_reg(NumStreams, OffFwdCtrl));
    reg_expect_err(1'b0, 20'h0_0000);
    reg_expect_err(1'b1, 20'h3_0000);

    // Failed writes change nothing
    reg_expect(port_reg(1, OffDefaultMask), 32'(model.cur.default_mask[1]));
    reg_expect(stream_reg(0, OffKeyStatus), '0);
  endtask

  task automatic program_streams();
    for (int s = 0; s < NumStreams; s++) begin
      set_fwd(s, NumPorts'($urandom), random_ctrl(90));
    end
  endtask

  task automatic install_all();
    key_t key;
    int   missing = 0;
    $display("phase: install %0d keys", NumStreams);
    // The second half goes in while every header needs a table lookup, so
    // both lanes hold their table ports in every cycle
    for (int s = 0; s < NumStreams; s++) begin
      lookup_only = traffic_on && (s >= NumStreams / 2);
      key = random_key();
      key_pool.push_back(key);
      key_command(s, 1'b1, key);
    end
    lookup_only = 1'b0;
    for (int s = 0; s < NumStreams; s++) begin
      if (!model.installed[s]) missing++;
    end
    if (missing != 0) fail($sformatf("%0d of %0d keys could not be placed", missing, NumStreams));
    $display("placed: table A %0d, table B %0d, overflow %0d", count_place(0), count_place(1),
             count_place(2));
  endtask

  function automatic int count_place(int place);
    int count = 0;
    for (int s = 0; s < NumStreams; s++) begin
      if (model.installed[s] && model.place[s] == place) count++;
    end
    return count;
  endfunction

  // Every port offers a header in every cycle and both lanes drain freely
  task automatic full_load(int cycles);
    longint start;
    load_pct     = 100;
    ready_pct[0] = 100;
    ready_pct[1] = 100;
    run_cycles(50);
    start = results_total;
    run_cycles(cycles);
    $display("full load: %0.2f results per cycle", real'(results_total - start) / cycles);
    if (results_total - start < longint'(cycles) * 17 / 10) begin
      fail($sformatf("full load gave %0d results in %0d cycles", results_total - start, cycles));
    end
  endtask

  task automatic phase_traffic();
    $display("phase: traffic");
    full_load(3000);
    load_pct     = 70;
    ready_pct[0] = 60;
    ready_pct[1] = 85;
    run_cycles(3000);
    ready_pct[0] = 100;
    ready_pct[1] = 20;
    run_cycles(1500);
    for (int p = 0; p < NumPorts; p++) begin
      set_default_mask(p, NumPorts'($urandom));
      set_pcp_map(p, 24'($urandom));
    end
    load_pct     = 100;
    ready_pct[0] = 90;
    ready_pct[1] = 90;
    run_cycles(2000);
  endtask

  task automatic phase_race(int changes);
    int   stream;
    int   other;
    key_t key;
    $display("phase: changes under traffic");
    load_pct     = 100;
    ready_pct[0] = 80;
    ready_pct[1] = 80;
    for (int i = 0; i < changes; i++) begin
      lookup_only = (i % 2 == 1);
      stream      = $urandom_range(NumStreams - 1);
      case ($urandom_range(
          9
      ))
        0, 1: begin
          key = random_key();
          key_pool.push_back(key);
          key_command(stream, 1'b1, key);
        end
        2: key_command(stream, 1'b0, '0);
        3: begin
          key = model.key[stream];
          if (!model.installed[stream] && !model.cur.owner.exists(key)) begin
            key_command(stream, 1'b1, key);
          end else begin
            key_command(stream, 1'b1, random_key());
          end
        end
        4: key_command(stream, 1'b1, model.key[stream]);
        5: begin
          other = $urandom_range(NumStreams - 1);
          if (other != stream && model.installed[other]) begin
            key_command(stream, 1'b1, model.key[other]);
          end
        end
        6, 7, 8: set_fwd(stream, NumPorts'($urandom), random_ctrl(75));
        default: begin
          other = $urandom_range(NumPorts - 1);
          if ($urandom_range(1)) set_default_mask(other, NumPorts'($urandom));
          else set_pcp_map(other, 24'($urandom));
        end
      endcase
      run_cycles($urandom_range(20));
    end
    lookup_only = 1'b0;
  endtask

  task automatic phase_overflow();
    int set_a = $urandom_range(Sets - 1);
    int set_b = $urandom_range(Sets - 1);
    int total = 2 * Ways + OvfEntries + 1;
    key_t keys[$];
    $display("phase: one set pair filled into the overflow table");
    for (int i = 0; i < total + 2; i++) keys.push_back(key_for_sets(set_a, set_b));
    for (int i = 0; i < total + 2; i++) key_pool.push_back(keys[i]);
    for (int s = 0; s < total; s++) begin
      set_fwd(s, NumPorts'($urandom), random_ctrl(100));
      key_command(s, 1'b1, keys[s]);
    end
    if (!model.no_room[total-1] || model.place[0] != 0 || model.place[Ways] != 1 ||
        model.place[2*Ways] != 2) begin
      fail("overflow phase did not reach the expected placements");
    end
    run_cycles(2000);

    // Free an overflow entry and place the refused key there
    key_command(2 * Ways + 3, 1'b0, '0);
    key_command(total - 1, 1'b1, keys[total-1]);
    run_cycles(500);

    // New keys for a stream in table A and one in the overflow table reuse
    // their own slots
    key_command(1, 1'b1, keys[total]);
    key_command(2 * Ways + 5, 1'b1, keys[total+1]);
    run_cycles(500);
    key_command(1, 1'b1, keys[1]);
    key_command(Ways + 2, 1'b1, keys[total]);
    key_command(2 * Ways + 3, 1'b1, keys[2*Ways+5]);
    run_cycles(1000);
  endtask

  task automatic phase_port_down(int rounds);
    int port;
    $display("phase: ports going down");
    ports_stay_up = 1'b0;
    load_pct      = 100;
    ready_pct[0]  = 70;
    ready_pct[1]  = 70;
    for (int i = 0; i < rounds; i++) begin
      port = $urandom_range(NumPorts - 1);
      @(posedge clk);
      port_up[port] <= 1'b0;
      // Headers taken at this edge are still expected, but may be dropped
      @(posedge clk);
      for (int j = 0; j < pending[port].size(); j++) pending[port][j].optional = 1'b1;
      run_cycles($urandom_range(30, 150));
      port_up[port] <= 1'b1;
      run_cycles($urandom_range(20, 80));
    end
    // All ports down together, then back
    @(posedge clk);
    port_up <= '0;
    @(posedge clk);
    for (int p = 0; p < NumPorts; p++) begin
      for (int j = 0; j < pending[p].size(); j++) pending[p][j].optional = 1'b1;
    end
    run_cycles(100);
    port_up <= '1;
    run_cycles(500);
  endtask

  task automatic drain();
    int left = 0;
    traffic_on   = 1'b0;
    ready_pct[0] = 100;
    ready_pct[1] = 100;
    run_cycles(200);
    for (int p = 0; p < NumPorts; p++) begin
      for (int j = 0; j < pending[p].size(); j++) begin
        if (!pending[p][j].optional) left++;
      end
      if (hdr_queue[p].size() != 0) fail($sformatf("port %0d headers not taken", p));
    end
    if (left != 0) fail($sformatf("%0d results missing", left));
    if (ports_stay_up && judge_count != headers_taken) begin
      fail($sformatf("%0d judge requests for %0d headers taken", judge_count, headers_taken));
    end
    if (install_errs_seen != install_errs_expected) begin
      fail($sformatf(
           "install_err pulsed %0d times, want %0d", install_errs_seen, install_errs_expected));
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "install";
    verdicts_on = $test$plusargs("verdicts");

    model       = new();
    rst_n       = 1'b0;
    port_up     = '1;
    hdr_valid   = '0;
    res_ready   = '0;
    cfg_req     = '0;
    for (int p = 0; p < NumPorts; p++) begin
      hdr[p]         = '0;
      frame_count[p] = '0;
    end
    ready_pct[0] = 100;
    ready_pct[1] = 100;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    $display("test %s, %0d ports, %0d streams", test, NumPorts, NumStreams);
    case (test)
      "registers": begin
        phase_registers();
        traffic_on = 1'b1;
        load_pct   = 100;
        program_streams();
        run_cycles(1000);
      end
      "install": begin
        traffic_on = 1'b1;
        load_pct   = 100;
        program_streams();
        install_all();
        phase_traffic();
      end
      "race": begin
        program_streams();
        install_all();
        traffic_on = 1'b1;
        full_load(500);
        phase_race(NumStreams == 256 ? 300 : 150);
      end
      "overflow": begin
        traffic_on = 1'b1;
        load_pct = 100;
        ready_pct[0] = 90;
        ready_pct[1] = 90;
        phase_overflow();
      end
      "port_down": begin
        program_streams();
        install_all();
        traffic_on = 1'b1;
        phase_port_down(12);
      end
      default: fail($sformatf("unknown test '%s'", test));
    endcase
    drain();

    $display("results: lane 0 %0d, lane 1 %0d; longest install %0d cycles, longest answer %0d",
             lane_results[0], lane_results[1], install_time_max, cfg_wait_max);
    $display(
        "reached: %0d stolen cycles, %0d two-step installs, %0d forwarded entries, %0d overflow hits",
        seen_steal, seen_clear, seen_bypass, seen_ovf_hit);
    if (lane_results[0] == 0 || lane_results[1] == 0) fail("a lane gave no results");
    end_test(errors, $sformatf("%s (%0d checks failed)", first_failure, errors));
  end

endmodule
