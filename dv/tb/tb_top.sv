// =============================================================================
// tb_top.sv: top-level testbench of sl_tsn_switch
// =============================================================================

module tb_top;
  import sl_pkg::*;
  import sl_tb_pkg::*;

  // ===========================================================================
  // Interfaces and design
  // ===========================================================================

  sl_tb_axil_if core_if ();
  sl_tb_xgmii_if port_if[NumPorts] ();
  virtual sl_tb_xgmii_if port_vif[NumPorts];

  logic [NumPorts-1:0] port_clk;
  logic [NumPorts-1:0] port_rst_n;
`ifdef SL_GATE_NETLIST
  logic [NumPorts*XgmiiDataW-1:0] xgmii_rxd;
  logic [ NumPorts*XgmiiCtlW-1:0] xgmii_rxc;
  logic [NumPorts*XgmiiDataW-1:0] xgmii_txd;
  logic [ NumPorts*XgmiiCtlW-1:0] xgmii_txc;
`else
  logic [XgmiiDataW-1:0] xgmii_rxd[NumPorts];
  logic [XgmiiCtlW-1:0] xgmii_rxc[NumPorts];
  logic [XgmiiDataW-1:0] xgmii_txd[NumPorts];
  logic [XgmiiCtlW-1:0] xgmii_txc[NumPorts];
`endif

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    assign port_clk[p]   = port_if[p].clk;
    assign port_rst_n[p] = port_if[p].rst_n;
`ifdef SL_GATE_NETLIST
    // The netlist flattens each port array with element 0 in the top bits
    localparam int Slot = NumPorts - 1 - p;

    assign xgmii_rxd[Slot*XgmiiDataW+:XgmiiDataW] = port_if[p].rxd;
    assign xgmii_rxc[Slot*XgmiiCtlW+:XgmiiCtlW]   = port_if[p].rxc;
    assign port_if[p].txd                         = xgmii_txd[Slot*XgmiiDataW+:XgmiiDataW];
    assign port_if[p].txc                         = xgmii_txc[Slot*XgmiiCtlW+:XgmiiCtlW];
`else
    assign xgmii_rxd[p]   = port_if[p].rxd;
    assign xgmii_rxc[p]   = port_if[p].rxc;
    assign port_if[p].txd = xgmii_txd[p];
    assign port_if[p].txc = xgmii_txc[p];
`endif
    initial port_vif[p] = port_if[p];
  end

  sl_tb_time_if time_if ();
  virtual sl_tb_time_if time_vif;

  assign time_if.clk   = core_if.clk;
  assign time_if.rst_n = core_if.rst_n;
  initial time_vif = time_if;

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
      .ptp_time_i      (time_if.ptp_time),
      .ptp_time_valid_i(time_if.ptp_time_valid),
      .irq_o           (core_if.irq),
      .wd_event_valid_o(time_if.wd_event_valid),
      .wd_event_o      (time_if.wd_event),
      .wd_alarm_o      (time_if.wd_alarm),
      .wd_missing_o    (time_if.wd_missing)
  );

`ifdef SL_GATE_NETLIST
  // ===========================================================================
  // Known control outputs
  // ===========================================================================

  // Every control output must be known on every edge of its clock once that
  // clock's reset has first been released. The netlist starts from X, so
  // state that reset misses shows up here.
  longint core_checked;
  longint port_checked  [NumPorts];
  longint unknown_seen;
  bit     core_released;
  bit     port_released [NumPorts];

  function automatic void report_unknown(string name, logic [NumStreams-1:0] value);
    int first_bit = -1;
    for (int i = NumStreams - 1; i >= 0; i--) if ($isunknown(value[i])) first_bit = i;
    unknown_seen++;
    sl_tb_log::error($sformatf("unknown control output %s (bit %0d)", name, first_bit));
  endfunction

  always @(posedge core_if.clk) begin
    if (core_if.rst_n === 1'b1) core_released <= 1'b1;
    if (core_released) begin
      core_checked <= core_checked + 1;
      if ($isunknown(core_if.awready)) report_unknown("s_axil_awready_o", core_if.awready);
      if ($isunknown(core_if.wready)) report_unknown("s_axil_wready_o", core_if.wready);
      if ($isunknown(core_if.bvalid)) report_unknown("s_axil_bvalid_o", core_if.bvalid);
      if ($isunknown(core_if.arready)) report_unknown("s_axil_arready_o", core_if.arready);
      if ($isunknown(core_if.rvalid)) report_unknown("s_axil_rvalid_o", core_if.rvalid);
      if ($isunknown(core_if.irq)) report_unknown("irq_o", core_if.irq);
      if ($isunknown(time_if.wd_event_valid))
        report_unknown("wd_event_valid_o", time_if.wd_event_valid);
      if ($isunknown(time_if.wd_alarm)) report_unknown("wd_alarm_o", time_if.wd_alarm);
      if ($isunknown(time_if.wd_missing)) report_unknown("wd_missing_o", time_if.wd_missing);
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_known
    always @(posedge port_if[p].clk) begin
      if (port_if[p].rst_n === 1'b1) port_released[p] <= 1'b1;
      if (port_released[p]) begin
        port_checked[p] <= port_checked[p] + 1;
        if ($isunknown(port_if[p].txc))
          report_unknown($sformatf("xgmii_txc_o[%0d]", p), NumStreams'(port_if[p].txc));
        if ($isunknown(port_if[p].txd))
          report_unknown($sformatf("xgmii_txd_o[%0d]", p), NumStreams'(port_if[p].txd));
      end
    end
  end

  // Outputs unknown before the first reset show that the run started from X
  int unsigned unknown_at_start;

  initial begin
    #0.5;
    unknown_at_start = $countbits(
        {
          core_if.awready,
          core_if.wready,
          core_if.bvalid,
          core_if.arready,
          core_if.rvalid,
          core_if.irq,
          time_if.wd_event_valid,
          time_if.wd_alarm,
          time_if.wd_missing,
          xgmii_txc
        },
        'x,
        'z
    );
  end

  final begin
    string counts;
    counts = "";
    foreach (port_checked[p]) counts = {counts, $sformatf(" %0d", port_checked[p])};
    $display("known outputs: %0d bits unknown before reset", unknown_at_start);
    $display("known outputs: %0d core cycles, port cycles%s, %0d unknown", core_checked, counts,
             unknown_seen);
  end

`endif
  // ===========================================================================
  // Cycle limit
  // ===========================================================================

  longint cycles;

  always @(posedge core_if.clk) begin
    cycles <= cycles + 1;
    if (cycles == sl_tb_log::max_cycles) begin
      $display("TEST FAILED: watchdog after %0d core cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    string     name;
    sl_tb_env  env;
    sl_tb_test test;
    longint    limit;

    $timeformat(-9, 1, " ns", 12);
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if ($value$plusargs("MAX_CYCLES=%d", limit)) sl_tb_log::max_cycles = limit;
    #1;
    env  = new(port_vif, core_if, time_vif);
    test = sl_tb_make_test(name, env);
    if (test == null) test = sl_tb_make_rx_test(name, env);
    if (test == null) begin
      $display("TEST FAILED: no test named %s", name);
      $fatal(1, "unknown test");
    end
    test.run();
  end
endmodule
