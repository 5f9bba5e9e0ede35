// =============================================================================
// tb_top.sv: top-level testbench of sl_tsn_switch
// =============================================================================

module tb_top;
  import sl_pkg::*;
  import sl_tb_pkg::*;

  // ===========================================================================
  // Interfaces and design
  // ===========================================================================

  sl_tb_axil_if          core_if ();
  sl_tb_xgmii_if         port_if[NumPorts] ();
  virtual sl_tb_xgmii_if port_vif[NumPorts];

  logic [NumPorts-1:0]   port_clk;
  logic [NumPorts-1:0]   port_rst_n;
  logic [XgmiiDataW-1:0] xgmii_rxd[NumPorts];
  logic [XgmiiCtlW-1:0]  xgmii_rxc[NumPorts];
  logic [XgmiiDataW-1:0] xgmii_txd[NumPorts];
  logic [XgmiiCtlW-1:0]  xgmii_txc[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    assign port_clk[p]     = port_if[p].clk;
    assign port_rst_n[p]   = port_if[p].rst_n;
    assign xgmii_rxd[p]    = port_if[p].rxd;
    assign xgmii_rxc[p]    = port_if[p].rxc;
    assign port_if[p].txd  = xgmii_txd[p];
    assign port_if[p].txc  = xgmii_txc[p];
    initial port_vif[p] = port_if[p];
  end

  sl_time_t             ptp_time;
  logic                 ptp_time_valid;
  logic                 wd_event_valid;
  sl_wd_event_t         wd_event;
  logic                 wd_alarm;
  logic [NumStreams-1:0] wd_missing;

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
  // Time source: 2.5 ns per core cycle from a random start
  // ===========================================================================

  localparam sl_time_t TimeStep = '{ns: 64'd2, frac: 16'h8000};

  bit time_started;

  always @(posedge core_if.clk) begin
    if (!time_started) begin
      ptp_time       <= '{ns: {32'h0, $urandom()}, frac: 16'h0};
      ptp_time_valid <= 1'b1;
      time_started   <= 1'b1;
    end else begin
      ptp_time <= ptp_time + TimeStep;
    end
  end

  // ===========================================================================
  // Watchdog and outputs that are not built yet
  // ===========================================================================

  longint cycles;

  always @(posedge core_if.clk) begin
    cycles <= cycles + 1;
    if (cycles == sl_tb_log::max_cycles) begin
      $display("TEST FAILED: watchdog after %0d core cycles", cycles);
      $fatal(1, "watchdog");
    end
    if (core_if.rst_n === 1'b1 && (wd_event_valid !== 1'b0 || wd_alarm !== 1'b0 ||
                                   wd_missing !== '0))
      sl_tb_log::error("watchdog outputs active although the watchdog is not built");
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
    env  = new(port_vif, core_if);
    test = sl_tb_make_test(name, env);
    if (test == null) begin
      $display("TEST FAILED: no test named %s", name);
      $fatal(1, "unknown test");
    end
    test.run();
  end
endmodule
