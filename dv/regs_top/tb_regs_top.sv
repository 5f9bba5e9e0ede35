// =============================================================================
// tb_regs_top.sv: register map test through the switch's AXI4-Lite port
// =============================================================================

/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_regs_top;
  import sl_pkg::*;
  import tb_regs_top_pkg::*;
  import tb_verdict_pkg::*;

  // ===========================================================================
  // Interfaces and design
  // ===========================================================================

  sl_tb_axil_if core_if ();
  sl_tb_xgmii_if port_if[NumPorts] ();
  virtual sl_tb_xgmii_if port_vif[NumPorts];

  logic [NumPorts-1:0] port_clk;
  logic [NumPorts-1:0] port_rst_n;
  logic [XgmiiDataW-1:0] xgmii_rxd[NumPorts];
  logic [XgmiiCtlW-1:0] xgmii_rxc[NumPorts];
  logic [XgmiiDataW-1:0] xgmii_txd[NumPorts];
  logic [XgmiiCtlW-1:0] xgmii_txc[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign port_clk[p]    = port_if[p].clk;
    assign port_rst_n[p]  = port_if[p].rst_n;
    assign xgmii_rxd[p]   = port_if[p].rxd;
    assign xgmii_rxc[p]   = port_if[p].rxc;
    assign port_if[p].txd = xgmii_txd[p];
    assign port_if[p].txc = xgmii_txc[p];
    initial port_vif[p] = port_if[p];
  end

  sl_time_t                      ptp_time;
  logic                          ptp_time_valid;
  logic                          wd_event_valid;
  sl_wd_event_t                  wd_event;
  logic                          wd_alarm;
  logic         [NumStreams-1:0] wd_missing;

  sl_tsn_switch u_dut (
      .clk_core_i      (core_if.clk),
      .rst_core_n_i    (core_if.rst_n),
      .port_clk_i      (port_clk),
      .port_rst_n_i    (port_rst_n),
      .xgmii_rxd_i     (xgmii_rxd),
      .xgmii_rxc_i     (xgmii_rxc),
      .xgmii_txd_o     (xgmii_txd),
      .xgmii_txc_o     (xgmii_txc),
      .s_axil_awaddr_i (core_if.awaddr),
      .s_axil_awprot_i (core_if.awprot),
      .s_axil_awvalid_i(core_if.awvalid),
      .s_axil_awready_o(core_if.awready),
      .s_axil_wdata_i  (core_if.wdata),
      .s_axil_wstrb_i  (core_if.wstrb),
      .s_axil_wvalid_i (core_if.wvalid),
      .s_axil_wready_o (core_if.wready),
      .s_axil_bresp_o  (core_if.bresp),
      .s_axil_bvalid_o (core_if.bvalid),
      .s_axil_bready_i (core_if.bready),
      .s_axil_araddr_i (core_if.araddr),
      .s_axil_arprot_i (core_if.arprot),
      .s_axil_arvalid_i(core_if.arvalid),
      .s_axil_arready_o(core_if.arready),
      .s_axil_rdata_o  (core_if.rdata),
      .s_axil_rresp_o  (core_if.rresp),
      .s_axil_rvalid_o (core_if.rvalid),
      .s_axil_rready_i (core_if.rready),
      .ptp_time_i      (ptp_time),
      .ptp_time_valid_i(ptp_time_valid),
      .irq_o           (core_if.irq),
      .wd_event_valid_o(wd_event_valid),
      .wd_event_o      (wd_event),
      .wd_alarm_o      (wd_alarm),
      .wd_missing_o    (wd_missing)
  );

  // ===========================================================================
  // Time source
  // ===========================================================================

  // 2.5 ns per core cycle from a random start. The test asks for a step by
  // raising time_steps_wanted, which only the test writes.
  localparam sl_time_t TimeStep = '{ns: 64'd2, frac: 16'h8000};

  bit     time_valid_wanted;
  longint time_step_ns;
  int     time_steps_wanted;
  int     time_steps_done;
  bit     time_started;

  always @(posedge core_if.clk) begin
    if (!time_started) begin
      ptp_time     <= '{ns: 64'd1_000_000_000 + 64'($urandom()), frac: 16'h0};
      time_started <= 1'b1;
    end else if (time_steps_done != time_steps_wanted) begin
      ptp_time        <= ptp_time + TimeStep + {time_step_ns, 16'h0};
      time_steps_done <= time_steps_wanted;
    end else begin
      ptp_time <= ptp_time + TimeStep;
    end
    ptp_time_valid <= time_valid_wanted;
  end

  // ===========================================================================
  // Output monitors
  // ===========================================================================

  longint unsigned missing_pulses;
  int unsigned     missing_by_stream[NumStreams];
  longint unsigned wd_events;
  int unsigned     unknown_outputs;

  always @(posedge core_if.clk) begin
    if (core_if.rst_n === 1'b1) begin
      if ($isunknown({wd_event_valid, wd_alarm, wd_missing, core_if.irq}))
        unknown_outputs <= unknown_outputs + 1;
      if (wd_event_valid === 1'b1) wd_events <= wd_events + 1;
      if (|wd_missing) begin
        missing_pulses <= missing_pulses + $countones(wd_missing);
        for (int s = 0; s < NumStreams; s++)
        if (wd_missing[s] === 1'b1) missing_by_stream[s] <= missing_by_stream[s] + 1;
      end
    end
  end

  // ===========================================================================
  // Response time
  // ===========================================================================

  // A unit may take 64 cycles and the register block 4 more. A read taken
  // while a write is pending is timed from the write response, and KEY_CTRL
  // and KEY_STATUS may wait 64 cycles for the previous key command.
  localparam int UnitCycles = 64;
  localparam int ResponseBound = UnitCycles + 4;

  longint      cycle;
  longint      aw_at;
  longint      w_at;
  longint      ar_at;
  longint      b_done_at;
  longint      key_done_at;
  addr_t       aw_address;
  addr_t       ar_address;
  bit          b_timed;
  bit          r_timed;
  int          longest_response;
  int unsigned late_responses;
  int unsigned reset_activity;

  function automatic bit key_command(addr_t addr);
    int unsigned offset = 32'(addr) % StreamStride;
    return 32'(addr) >= StreamBase && 32'(addr) < StreamBase + Streams * StreamStride &&
           (offset == KeyCtrl || offset == KeyStatus);
  endfunction

  function automatic longint start_of(longint accepted, addr_t addr);
    if (key_command(addr) && key_done_at + UnitCycles > accepted) return key_done_at + UnitCycles;
    return accepted;
  endfunction

  function automatic void time_response(string kind, addr_t addr, longint start);
    int taken = int'(cycle - start);
    if (taken > longest_response) longest_response = taken;
    if (taken > ResponseBound) begin
      late_responses++;
      if (late_responses <= 10)
        $display(
            "ERROR: [%0.1f ns] axi: %s %05h answered after %0d core cycles, bound %0d",
            $realtime,
            kind,
            addr,
            taken,
            ResponseBound
        );
    end
  endfunction

  always @(posedge core_if.clk) begin
    cycle++;
    if (core_if.rst_n !== 1'b1) begin
      aw_at       = -1;
      w_at        = -1;
      ar_at       = -1;
      b_done_at   = -1;
      key_done_at = -1000;
      b_timed     = 1'b0;
      r_timed     = 1'b0;
      if (core_if.awready === 1'b1 || core_if.wready === 1'b1 || core_if.arready === 1'b1 ||
          core_if.bvalid === 1'b1 || core_if.rvalid === 1'b1)
        reset_activity++;
    end else begin
      if (core_if.awvalid && core_if.awready) begin
        aw_at      = cycle;
        aw_address = core_if.awaddr;
      end
      if (core_if.wvalid && core_if.wready) w_at = cycle;
      if (core_if.arvalid && core_if.arready) begin
        ar_at      = cycle;
        ar_address = core_if.araddr;
      end

      if (core_if.bvalid === 1'b1 && !b_timed && aw_at >= 0 && w_at >= 0) begin
        time_response("write", aw_address, start_of(aw_at > w_at ? aw_at : w_at, aw_address));
        b_timed = 1'b1;
      end
      if (core_if.bvalid && core_if.bready) begin
        if (key_command(aw_address) && 32'(aw_address) % StreamStride == KeyCtrl)
          key_done_at = cycle;
        b_done_at = cycle;
        aw_at     = -1;
        w_at      = -1;
        b_timed   = 1'b0;
      end

      if (core_if.rvalid === 1'b1 && !r_timed && ar_at >= 0) begin
        time_response("read", ar_address, start_of(b_done_at > ar_at ? b_done_at : ar_at, ar_address
                      ));
        r_timed = 1'b1;
      end
      if (core_if.rvalid && core_if.rready) begin
        ar_at   = -1;
        r_timed = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  regs_top_map  map;
  regs_top_axil axi;
  regs_top_port ports             [NumPorts];

  int unsigned  checks_by_unit    [string];
  int unsigned  fails_by_unit     [string];
  int unsigned  total_fails;
  string        first_fail;
  int unsigned  max_messages = 20;

  function automatic void check(bit ok, string unit, string message);
    if (!checks_by_unit.exists(unit)) begin
      checks_by_unit[unit] = 0;
      fails_by_unit[unit]  = 0;
    end
    checks_by_unit[unit]++;
    if (ok) return;
    fails_by_unit[unit]++;
    total_fails++;
    if (total_fails == 1) first_fail = {unit, ": ", message};
    if (fails_by_unit[unit] <= max_messages)
      $display("ERROR: [%0.1f ns] %s: %s", $realtime, unit, message);
    else if (fails_by_unit[unit] == max_messages + 1)
      $display(
          "ERROR: [%0.1f ns] %s: later failures of this unit are only counted", $realtime, unit
      );
  endfunction

  function automatic string resp_name(bit [1:0] resp);
    case (resp)
      2'b00:   return "OKAY";
      2'b01:   return "EXOKAY";
      2'b10:   return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  function automatic string unit_of(addr_t addr, bit [3:0] strb = 4'hF);
    reg_t r = map.decode(addr);
    return (r.mapped && strb == 4'hF) ? r.unit : "map";
  endfunction

  // Read checked against the model, with the unit named by the register
  task automatic rd(addr_t addr, output bit [31:0] data, input string unit = "");
    bit          [ 1:0] want;
    bit          [ 1:0] resp;
    bit          [31:0] expected;
    bit          [31:0] mask;
    int unsigned        range;
    reg_t               r;

    r = map.decode(addr);
    if (unit == "") unit = unit_of(addr);
    map.expect_read(addr, want, expected, mask, range);
    axi.read(addr, data, resp);
    check(resp == want, unit, $sformatf(
          "read %s answered %s, expected %s", r.name, resp_name(resp), resp_name(want)));
    if (resp != Okay || want != Okay) return;
    if (range != 0) begin
      check(data - expected <= range, unit, $sformatf(
            "read %s returned %0d, expected %0d to %0d", r.name, data, expected, expected + range));
    end else begin
      check(((data ^ expected) & mask) == 0, unit, $sformatf(
            "read %s returned %08h, expected %08h (bits %08h)", r.name, data, expected, mask));
    end
  endtask

  task automatic rd_check(addr_t addr, input string unit = "");
    bit [31:0] data;
    rd(addr, data, unit);
  endtask

  task automatic wr(addr_t addr, bit [31:0] data, bit [3:0] strb = 4'hF, string unit = "");
    bit   [1:0] want;
    bit   [1:0] resp;
    reg_t       r;

    // Writes to read-only registers are tallied apart, so that their answer
    // can be told from the behaviour of the unit
    r = map.decode(addr);
    if (unit == "") unit = unit_of(addr, strb);
    if (r.mapped && strb == 4'hF && r.access == Ro) unit = "read-only writes";
    want = map.write(addr, data, strb);
    axi.write(addr, data, strb, resp);
    check(resp == want || want == Either && resp inside {Okay, SlvErr}, unit, $sformatf(
          "write %s = %08h (strobes %b) answered %s, expected %s",
          r.name,
          data,
          strb,
          resp_name(
              resp
          ),
          resp_name(
              want
          )
          ));
  endtask

  // Read of a value the test judges itself
  task automatic rd_raw(addr_t addr, output bit [31:0] data, input string unit = "");
    bit   [1:0] resp;
    reg_t       r;

    r = map.decode(addr);
    if (unit == "") unit = unit_of(addr);
    axi.read(addr, data, resp);
    check(resp == Okay, unit, $sformatf("read %s answered %s", r.name, resp_name(resp)));
  endtask

  task automatic rd_expect(addr_t addr, bit [31:0] expected, bit [31:0] mask, string unit,
                           string what);
    bit [31:0] data;
    rd_raw(addr, data, unit);
    check(((data ^ expected) & mask) == 0, unit, $sformatf(
          "%s: read %08h, expected %08h (bits %08h)", what, data, expected, mask));
  endtask

  // Read until (value & mask) == want, or give up after timeout_ns
  task automatic poll(addr_t addr, bit [31:0] mask, bit [31:0] want, int timeout_ns, string unit,
                      string what, output bit [31:0] data);
    bit [1:0] resp;
    realtime limit = $realtime + timeout_ns;
    do begin
      axi.read(addr, data, resp);
      if (resp == Okay && (data & mask) == want) begin
        check(1'b1, unit, what);
        return;
      end
    end while ($realtime < limit);
    check(1'b0, unit, $sformatf(
          "%s: %08h after %0d ns, waiting for %08h in bits %08h", what, data, timeout_ns, want, mask
          ));
  endtask

  task automatic check_irq(string when);
    bit [31:0] status;
    bit [31:0] enable;
    bit [ 1:0] resp;
    axi.read(IrqStatus, status, resp);
    axi.read(IrqEnable, enable, resp);
    axi.cycles(4);
    check(core_if.irq === |(status & enable & IrqBits), "regs", $sformatf(
          "%s: irq_o %b with IRQ_STATUS %02h and IRQ_ENABLE %02h", when, core_if.irq, status, enable
          ));
  endtask

  // ===========================================================================
  // Time and traffic helpers
  // ===========================================================================

  function automatic longint unsigned now_ns();
    return ptp_time.ns;
  endfunction

  task automatic wait_ns(longint unsigned ns);
    axi.cycles(int'((ns * 2 + 4) / 5));
  endtask

  task automatic wait_until(longint unsigned time_ns);
    while (ptp_time.ns < time_ns) @(negedge core_if.clk);
  endtask

  task automatic step_time(longint ns);
    time_step_ns = ns;
    time_steps_wanted++;
    while (time_steps_done != time_steps_wanted) @(negedge core_if.clk);
  endtask

  task automatic wait_lines_idle(int timeout_ns = 100_000);
    realtime limit = $realtime + timeout_ns;
    bit      busy;
    do begin
      busy = 1'b0;
      for (int p = 0; p < Ports; p++) busy |= ports[p].busy();
      if (busy) @(negedge core_if.clk);
    end while (busy && $realtime < limit);
    check(!busy, "test", "receive lines still busy");

    // The last frame's counters move when it reaches the core
    wait_ns(1000);
  endtask

  task automatic wait_tx(int port, int unsigned target, int timeout_ns = 20_000,
                         string unit = "counters");
    realtime limit = $realtime + timeout_ns;
    while (ports[port].tx_frames < target && $realtime < limit) @(negedge core_if.clk);
    check(ports[port].tx_frames == target, unit, $sformatf(
          "port %0d sent %0d frames, expected %0d", port, ports[port].tx_frames, target));
  endtask

  // Frame from one port, with the counters of its ingress port in the model
  function automatic void send(int port, bytes_t frame, bit rtag = 1'b0);
    ports[port].send(frame);
    map.count(counter_address(port, CntRxFrames), 1);
    map.count(counter_address(port, CntRxBytesLo), stored_length(frame.size(), rtag));
  endfunction

  function automatic void expect_tx(int port, int len, bit rtag = 1'b0);
    map.count(counter_address(port, CntTxFrames), 1);
    map.count(counter_address(port, CntTxBytesLo), stored_length(len, rtag));
  endfunction

  function automatic bit [47:0] unicast(int tag);
    return 48'h02_00_00_00_00_00 | 48'(tag);
  endfunction

  task automatic read_counters(int port);
    for (int offset = 0; offset < CounterStride; offset += 4)
      if (map.mapped(counter_address(port, offset))) rd_check(counter_address(port, offset));
    for (int q = 0; q < Queues; q++) rd_check(queue_drop_address(port, q));
  endtask

  // ===========================================================================
  // Samples of the large tables
  // ===========================================================================

  int    stream_sample[$];
  int    entry_sample [$];
  int    log_sample   [$];
  addr_t listed       [$];

  function automatic void add_sample(ref int sample[$], input int limit, input int count);
    sample.delete();
    sample.push_back(0);
    sample.push_back(limit - 1);
    while (sample.size() < count + 2) begin
      int pick = $urandom_range(limit - 2, 1);
      bit seen = 1'b0;
      foreach (sample[i]) seen |= sample[i] == pick;
      if (!seen) sample.push_back(pick);
    end
    sample.sort();
  endfunction

  function automatic int other_stream(int avoid_a, int avoid_b = -1, int avoid_c = -1);
    int pick;
    do
    pick = $urandom_range(Streams - 1, 0);
    while (pick == avoid_a || pick == avoid_b || pick == avoid_c);
    return pick;
  endfunction

  `include "regs_top_tests.svh"

endmodule
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
