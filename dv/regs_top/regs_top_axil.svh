// =============================================================================
// regs_top_axil.svh: AXI4-Lite master with stalls and bursts
// =============================================================================

class regs_top_axil;
  localparam int Timeout = 2000;

  virtual sl_tb_axil_if vif;
  int                   max_delay;
  int                   max_stall;
  int unsigned          accesses;
  int unsigned          hangs;
  int unsigned          unstable;

  function new(virtual sl_tb_axil_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.awvalid = 1'b0;
    vif.awaddr  = '0;
    vif.awprot  = '0;
    vif.wvalid  = 1'b0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.bready  = 1'b0;
    vif.arvalid = 1'b0;
    vif.araddr  = '0;
    vif.arprot  = '0;
    vif.rready  = 1'b0;
  endfunction

  static function int pick(int limit);
    return (limit <= 0) ? 0 : $urandom_range(limit, 0);
  endfunction

  task cycles(int count);
    repeat (count) @(negedge vif.clk);
  endtask

  // ===========================================================================
  // Channels
  // ===========================================================================

  typedef enum int {
    AwReady,
    WReady,
    BValid,
    ArReady,
    RValid
  } channel_e;

  function logic level(channel_e channel);
    case (channel)
      AwReady: return vif.awready;
      WReady:  return vif.wready;
      BValid:  return vif.bvalid;
      ArReady: return vif.arready;
      default: return vif.rvalid;
    endcase
  endfunction

  // Signals change at the falling edge, so a ready seen there holds until the
  // rising edge that completes the handshake
  task wait_for(channel_e channel, string what);
    int waited = 0;
    while (level(channel) !== 1'b1) begin
      @(negedge vif.clk);
      if (++waited == Timeout) begin
        hangs++;
        $display("ERROR: [%0.1f ns] axi: no %s within %0d cycles", $realtime, what, Timeout);
        return;
      end
    end
  endtask

  task aw_send(addr_t addr, int delay);
    repeat (delay) @(negedge vif.clk);
    vif.awaddr  = addr;
    vif.awprot  = 3'($urandom());
    vif.awvalid = 1'b1;
    wait_for(AwReady, $sformatf("awready for %05h", addr));
    @(negedge vif.clk);
    vif.awvalid = 1'b0;
  endtask

  task w_send(bit [31:0] data, bit [3:0] strb, int delay);
    repeat (delay) @(negedge vif.clk);
    vif.wdata  = data;
    vif.wstrb  = strb;
    vif.wvalid = 1'b1;
    wait_for(WReady, "wready");
    @(negedge vif.clk);
    vif.wvalid = 1'b0;
  endtask

  task ar_send(addr_t addr, int delay);
    repeat (delay) @(negedge vif.clk);
    vif.araddr  = addr;
    vif.arprot  = 3'($urandom());
    vif.arvalid = 1'b1;
    wait_for(ArReady, $sformatf("arready for %05h", addr));
    @(negedge vif.clk);
    vif.arvalid = 1'b0;
  endtask

  // bready stays low for stall cycles after bvalid, and the response must hold
  task b_take(output bit [1:0] resp, input int stall);
    logic [1:0] first;
    vif.bready = (stall == 0);
    wait_for(BValid, "bvalid");
    first = vif.bresp;
    repeat (stall) begin
      @(negedge vif.clk);
      if (vif.bvalid !== 1'b1 || vif.bresp !== first) unstable++;
    end
    vif.bready = 1'b1;
    resp       = vif.bresp;
    @(negedge vif.clk);
    vif.bready = 1'b0;
  endtask

  task r_take(output bit [31:0] data, output bit [1:0] resp, input int stall);
    logic [33:0] first;
    vif.rready = (stall == 0);
    wait_for(RValid, "rvalid");
    first = {vif.rdata, vif.rresp};
    repeat (stall) begin
      @(negedge vif.clk);
      if (vif.rvalid !== 1'b1 || {vif.rdata, vif.rresp} !== first) unstable++;
    end
    vif.rready = 1'b1;
    data       = vif.rdata;
    resp       = vif.rresp;
    @(negedge vif.clk);
    vif.rready = 1'b0;
  endtask

  // ===========================================================================
  // Single accesses
  // ===========================================================================

  task write(addr_t addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp);
    bit [1:0] taken;
    fork
      aw_send(addr, pick(max_delay));
      w_send(data, strb, pick(max_delay));
      b_take(taken, pick(max_stall));
    join
    resp = taken;
    accesses++;
  endtask

  task read(addr_t addr, output bit [31:0] data, output bit [1:0] resp);
    bit [31:0] taken;
    bit [ 1:0] status;
    fork
      ar_send(addr, pick(max_delay));
      r_take(taken, status, pick(max_stall));
    join
    data = taken;
    resp = status;
    accesses++;
  endtask

  // A write and a read presented in the same cycle
  task together(addr_t waddr, bit [31:0] wdata, addr_t raddr, int stall, output bit [1:0] wresp,
                output bit [31:0] rdata, output bit [1:0] rresp);
    bit [ 1:0] b;
    bit [31:0] r;
    bit [ 1:0] rr;
    fork
      aw_send(waddr, 0);
      w_send(wdata, 4'hF, 0);
      ar_send(raddr, 0);
      b_take(b, stall);
      r_take(r, rr, stall);
    join
    wresp = b;
    rdata = r;
    rresp = rr;
    accesses += 2;
  endtask

  // ===========================================================================
  // Bursts with every valid and ready held high
  // ===========================================================================

  task burst(addr_t waddrs[$], bit [31:0] wdata[$], addr_t raddrs[$], output bit [1:0] wresps[$],
             output bit [31:0] rdata[$], output bit [1:0] rresps[$]);
    bit [ 1:0] b     [$];
    bit [31:0] r     [$];
    bit [ 1:0] rr    [$];
    fork
      foreach (waddrs[i]) aw_send(waddrs[i], 0);
      foreach (wdata[i]) w_send(wdata[i], 4'hF, 0);
      foreach (waddrs[i]) begin
        bit [1:0] resp;
        b_take(resp, 0);
        b.push_back(resp);
      end
      foreach (raddrs[i]) ar_send(raddrs[i], 0);
      foreach (raddrs[i]) begin
        bit [31:0] data;
        bit [ 1:0] resp;
        r_take(data, resp, 0);
        r.push_back(data);
        rr.push_back(resp);
      end
    join
    wresps = b;
    rdata  = r;
    rresps = rr;
    accesses += waddrs.size() + raddrs.size();
  endtask
endclass
