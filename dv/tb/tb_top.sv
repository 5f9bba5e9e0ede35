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
  logic [XgmiiDataW-1:0] xgmii_rxd[NumPorts];
  logic [XgmiiCtlW-1:0] xgmii_rxc[NumPorts];
  logic [XgmiiDataW-1:0] xgmii_txd[NumPorts];
  logic [XgmiiCtlW-1:0] xgmii_txc[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    assign port_clk[p]    = port_if[p].clk;
    assign port_rst_n[p]  = port_if[p].rst_n;
    assign xgmii_rxd[p]   = port_if[p].rxd;
    assign xgmii_rxc[p]   = port_if[p].rxc;
    assign port_if[p].txd = xgmii_txd[p];
    assign port_if[p].txc = xgmii_txc[p];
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
    if (test == null) begin
      $display("TEST FAILED: no test named %s", name);
      $fatal(1, "unknown test");
    end
    test.run();
  end
endmodule
