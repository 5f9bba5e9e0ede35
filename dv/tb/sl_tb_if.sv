// =============================================================================
// sl_tb_if.sv: testbench clock, XGMII and AXI4-Lite interfaces
// =============================================================================

interface sl_tb_xgmii_if;
  import sl_pkg::*;

  logic                  clk;
  logic                  rst_n;
  logic [XgmiiDataW-1:0] rxd;
  logic [ XgmiiCtlW-1:0] rxc;
  logic [XgmiiDataW-1:0] txd;
  logic [ XgmiiCtlW-1:0] txc;

  real                   period_ns = 6.4;
  real                   phase_ns = 0.0;
  bit                    running;

  // Port clock
  // Edges are placed from absolute time so that rounding to the time precision
  // never accumulates into a frequency error.
  initial begin
    realtime origin;
    longint  edges;
    clk = 1'b0;
    wait (running);
    origin = $realtime + phase_ns;
    edges  = 0;
    forever begin
      edges++;
      // The delay is half a period, never zero
      /* verilator lint_off ZERODLY */
      #(origin + edges * period_ns / 2.0 - $realtime);
      /* verilator lint_on ZERODLY */
      clk = ~clk;
    end
  end
endinterface

interface sl_tb_axil_if;
  import sl_pkg::*;

  logic                clk;
  logic                rst_n;
  logic [AxiAddrW-1:0] awaddr;
  logic [         2:0] awprot;
  logic                awvalid;
  logic                awready;
  logic [        31:0] wdata;
  logic [         3:0] wstrb;
  logic                wvalid;
  logic                wready;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic [AxiAddrW-1:0] araddr;
  logic [         2:0] arprot;
  logic                arvalid;
  logic                arready;
  logic [        31:0] rdata;
  logic [         1:0] rresp;
  logic                rvalid;
  logic                rready;
  logic                irq;

  real                 period_ns = 2.5;
  bit                  running;

  // Core clock
  initial begin
    realtime origin;
    longint  edges;
    clk = 1'b0;
    wait (running);
    origin = $realtime;
    edges  = 0;
    forever begin
      edges++;
      /* verilator lint_off ZERODLY */
      #(origin + edges * period_ns / 2.0 - $realtime);
      /* verilator lint_on ZERODLY */
      clk = ~clk;
    end
  end

  // Slave side of the handshakes
  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_bvalid_hold :
  assert property (p_hold(bvalid, bready, bresp))
  else $error("AXI: bvalid or bresp changed before bready");

  a_rvalid_hold :
  assert property (p_hold(rvalid, rready, {rdata, rresp}))
  else $error("AXI: rvalid, rdata or rresp changed before rready");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, bvalid, arready, rvalid}
  ))
  else $error("AXI: unknown value on a slave handshake output");
endinterface

interface sl_tb_time_if;
  import sl_pkg::*;

  logic                          clk;
  logic                          rst_n;
  sl_time_t                      ptp_time;
  logic                          ptp_time_valid;
  logic                          wd_event_valid;
  sl_wd_event_t                  wd_event;
  logic                          wd_alarm;
  logic         [NumStreams-1:0] wd_missing;
endinterface
