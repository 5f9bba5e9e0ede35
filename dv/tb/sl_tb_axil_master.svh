// =============================================================================
// sl_tb_axil_master.svh: AXI4-Lite master and core reset
// =============================================================================

class sl_tb_axil_master;
  localparam int Timeout = 4000;

  // Response bound in core cycles: the unit's 64 plus 4 of the register
  // block, which registers the request, decodes it, registers the answer and
  // drives the response channel
  localparam int UnitCycles = 64;
  localparam int OwnCycles = 4;
  localparam int ResponseBound = UnitCycles + OwnCycles;

  virtual sl_tb_axil_if vif;
  int                   max_delay = 4;
  std::semaphore        lock;
  int unsigned          accesses;
  bit [1:0]             last_bresp;
  bit [31:0]            last_rdata;
  bit [1:0]             last_rresp;

  // Response timing
  longint               cycle;
  longint               aw_at;
  longint               w_at;
  longint               ar_at;
  longint               b_done_at;
  longint               key_done_at;
  bit [19:0]            aw_address;
  bit [19:0]            ar_address;
  bit                   b_checked;
  bit                   r_checked;
  int                   longest_response;
  int unsigned          responses_checked;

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

  // ===========================================================================
  // Response time
  // ===========================================================================

  // KEY_CTRL and KEY_STATUS wait for the previous key command, which may take
  // 64 cycles after its write response
  function bit key_command(bit [19:0] addr);
    int offset = addr % 20'h40;
    return addr >= 20'h2_0000 && addr < 20'h2_0000 + NumStreams * 20'h40 &&
           (offset == 'h08 || offset == 'h0C);
  endfunction

  function longint start_of(longint accepted, bit [19:0] addr);
    longint start = accepted;
    if (key_command(addr) && key_done_at + UnitCycles > start) start = key_done_at + UnitCycles;
    return start;
  endfunction

  function void check_response(string kind, bit [19:0] addr, longint start);
    int taken = int'(cycle - start);
    responses_checked++;
    if (taken > longest_response) longest_response = taken;
    if (taken > ResponseBound)
      sl_tb_log::error($sformatf("AXI: %s %05h answered %0d core cycles after the request, bound %0d",
                                 kind, addr, taken, ResponseBound));
  endfunction

  function void clear_timing();
    aw_at       = -1;
    w_at        = -1;
    ar_at       = -1;
    b_done_at   = -1;
    key_done_at = -1000;
    b_checked   = 1'b0;
    r_checked   = 1'b0;
  endfunction

  // Values are those sampled by the slave at this edge
  function void sample_timing();
    if (vif.rst_n !== 1'b1) begin
      clear_timing();
      return;
    end
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      aw_at      = cycle;
      aw_address = vif.awaddr;
    end
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) w_at = cycle;
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      ar_at      = cycle;
      ar_address = vif.araddr;
    end

    // Write response: measured from the later of address and data
    if (vif.bvalid === 1'b1 && !b_checked && aw_at >= 0 && w_at >= 0) begin
      check_response("write", aw_address,
                     start_of(aw_at > w_at ? aw_at : w_at, aw_address));
      b_checked = 1'b1;
    end
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
      if (key_command(aw_address) && aw_address % 20'h40 == 'h08) key_done_at = cycle;
      b_done_at = cycle;
      aw_at     = -1;
      w_at      = -1;
      b_checked = 1'b0;
    end

    // Read response: a read accepted with a write pending waits for the write
    if (vif.rvalid === 1'b1 && !r_checked && ar_at >= 0) begin
      check_response("read", ar_address,
                     start_of(b_done_at > ar_at ? b_done_at : ar_at, ar_address));
      r_checked = 1'b1;
    end
    if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
      ar_at     = -1;
      r_checked = 1'b0;
    end
  endfunction

  task watch();
    clear_timing();
    forever begin
      @(posedge vif.clk);
      cycle++;
      sample_timing();
    end
  endtask

  // ===========================================================================
  // Accesses
  // ===========================================================================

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
