// =============================================================================
// sl_tb_axil_master.svh: AXI4-Lite master and core reset
// =============================================================================

class sl_tb_axil_master;
  localparam int Timeout = 4000;

  virtual sl_tb_axil_if vif;
  int                   max_delay = 4;
  semaphore             lock;
  int unsigned          accesses;
  bit [1:0]             last_bresp;
  bit [31:0]            last_rdata;
  bit [1:0]             last_rresp;

  function new(virtual sl_tb_axil_if vif);
    this.vif = vif;
    lock     = new(1);
  endfunction

  function void idle_outputs();
    vif.awvalid <= 1'b0;
    vif.awaddr  <= '0;
    vif.awprot  <= '0;
    vif.wvalid  <= 1'b0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr  <= '0;
    vif.arprot  <= '0;
    vif.rready  <= 1'b0;
  endfunction

  task cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  task delay();
    cycles($urandom_range(max_delay, 0));
  endtask

  typedef enum int {
    WaitAw,
    WaitW,
    WaitB,
    WaitAr,
    WaitR
  } wait_e;

  function logic handshake_in(wait_e which);
    case (which)
      WaitAw:  return vif.awready;
      WaitW:   return vif.wready;
      WaitB:   return vif.bvalid;
      WaitAr:  return vif.arready;
      default: return vif.rvalid;
    endcase
  endfunction

  task wait_ready(wait_e which, string what);
    int waited = 0;
    do begin
      @(posedge vif.clk);
      if (++waited > Timeout) begin
        sl_tb_log::error($sformatf("AXI: no %s within %0d cycles", what, Timeout));
        return;
      end
    end while (handshake_in(which) !== 1'b1);
  endtask

  // Address and data phases of a write, each after its own random delay
  task write_phases(bit [19:0] addr, bit [31:0] data, bit [3:0] strb, bit skip_delay);
    fork
      begin
        if (!skip_delay) delay();
        vif.awaddr  <= addr;
        vif.awprot  <= 3'b000;
        vif.awvalid <= 1'b1;
        wait_ready(WaitAw, $sformatf("awready (write %05h)", addr));
        vif.awvalid <= 1'b0;
      end
      begin
        if (!skip_delay) delay();
        vif.wdata  <= data;
        vif.wstrb  <= strb;
        vif.wvalid <= 1'b1;
        wait_ready(WaitW, $sformatf("wready (write %05h)", addr));
        vif.wvalid <= 1'b0;
      end
      begin
        if (!skip_delay) delay();
        vif.bready <= 1'b1;
        wait_ready(WaitB, $sformatf("bvalid (write %05h)", addr));
        last_bresp = vif.bresp;
        vif.bready <= 1'b0;
      end
    join
  endtask

  task read_phases(bit [19:0] addr, bit skip_delay);
    fork
      begin
        if (!skip_delay) delay();
        vif.araddr  <= addr;
        vif.arprot  <= 3'b000;
        vif.arvalid <= 1'b1;
        wait_ready(WaitAr, $sformatf("arready (read %05h)", addr));
        vif.arvalid <= 1'b0;
      end
      begin
        if (!skip_delay) delay();
        vif.rready <= 1'b1;
        wait_ready(WaitR, $sformatf("rvalid (read %05h)", addr));
        last_rdata = vif.rdata;
        last_rresp = vif.rresp;
        vif.rready <= 1'b0;
      end
    join
  endtask

  task write(bit [19:0] addr, bit [31:0] data, output bit [1:0] resp, input bit [3:0] strb = 4'hF);
    lock.get();
    write_phases(addr, data, strb, 1'b0);
    resp = last_bresp;
    accesses++;
    lock.put();
  endtask

  task read(bit [19:0] addr, output bit [31:0] data, output bit [1:0] resp);
    lock.get();
    read_phases(addr, 1'b0);
    data = last_rdata;
    resp = last_rresp;
    accesses++;
    lock.put();
  endtask

  // A write and a read presented in the same cycle. The write is served first.
  task together(bit [19:0] waddr, bit [31:0] wdata, bit [19:0] raddr, output bit [1:0] wresp,
                output bit [31:0] rdata, output bit [1:0] rresp);
    fork
      write_phases(waddr, wdata, 4'hF, 1'b1);
      read_phases(raddr, 1'b1);
    join
    wresp = last_bresp;
    rdata = last_rdata;
    rresp = last_rresp;
    accesses += 2;
  endtask

  task write_read(bit [19:0] waddr, bit [31:0] wdata, bit [19:0] raddr, output bit [1:0] wresp,
                  output bit [31:0] rdata, output bit [1:0] rresp);
    lock.get();
    @(posedge vif.clk);
    together(waddr, wdata, raddr, wresp, rdata, rresp);
    lock.put();
  endtask

  // Core reset for count cycles, with a write and a read presented in the
  // first cycle after the release
  task core_reset(int count, bit [19:0] waddr, bit [31:0] wdata, bit [19:0] raddr,
                  output bit [1:0] wresp, output bit [31:0] rdata, output bit [1:0] rresp,
                  output realtime released);
    lock.get();
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    idle_outputs();
    cycles(count);
    vif.rst_n <= 1'b1;
    released = $realtime;
    together(waddr, wdata, raddr, wresp, rdata, rresp);
    lock.put();
  endtask
endclass
