// =============================================================================
// tb_regs.sv: testbench of the register unit
// =============================================================================

module tb_regs;
  import sl_pkg::*;
  import tb_verdict_pkg::*;

  // ===========================================================================
  // Expected values from the register map
  // ===========================================================================

`ifdef SL_BUILD_SMALL
  localparam int unsigned Ports = 4;
  localparam int unsigned Streams = 64;
  localparam int unsigned Cells = 2048;
  localparam int unsigned Descriptors = 32;
`else
  localparam int unsigned Ports = 8;
  localparam int unsigned Streams = 256;
  localparam int unsigned Cells = 8192;
  localparam int unsigned Descriptors = 64;
`endif

  localparam int unsigned WatchdogCycles = 600000;
  localparam int unsigned TimeoutCycles = 64;
  localparam logic [31:0] IrqMask = 32'h0000_007F;
  localparam logic [31:0] PortMask = (32'd1 << Ports) - 32'd1;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;

  typedef logic [AxiAddrW-1:0] addr_t;

  localparam addr_t Id = 20'h00000;
  localparam addr_t Version = 20'h00004;
  localparam addr_t Build0 = 20'h00008;
  localparam addr_t Build1 = 20'h0000C;
  localparam addr_t Scratch = 20'h00010;
  localparam addr_t IrqStatus = 20'h00020;
  localparam addr_t IrqEnable = 20'h00024;
  localparam addr_t MaxFrameLen = 20'h00030;
  localparam addr_t EstopDaLo = 20'h00034;
  localparam addr_t EstopDaHi = 20'h00038;
  localparam addr_t EstopCtrl = 20'h0003C;
  localparam addr_t EstopMask = 20'h00040;
  localparam addr_t FreeCells = 20'h00044;
  localparam addr_t PortStatus = 20'h00048;
  localparam addr_t EstopReceived = 20'h0004C;
  localparam addr_t TimeStepThresh = 20'h00050;
  localparam addr_t RearmThresh = 20'h00054;
  localparam addr_t TimeStatus = 20'h00058;

  typedef enum int {
    KindConst,
    KindRw,
    KindW1c,
    KindLive
  } kind_e;

  typedef struct {
    addr_t       addr;
    string       name;
    kind_e       kind;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_info_t;

  localparam int unsigned NumGlobals = 18;
  reg_info_t globals[NumGlobals];

  initial begin
    globals[0]  = '{Id, "ID", KindConst, 32'h534C_5453, 32'hFFFF_FFFF};
    globals[1]  = '{Version, "VERSION", KindConst, 32'h0001_0000, 32'hFFFF_FFFF};
    globals[2]  = '{Build0, "BUILD0", KindConst, (Streams << 8) | Ports, 32'hFFFF_FFFF};
    globals[3]  = '{Build1, "BUILD1", KindConst, (Descriptors << 16) | Cells, 32'hFFFF_FFFF};
    globals[4]  = '{Scratch, "SCRATCH", KindRw, 32'd0, 32'hFFFF_FFFF};
    globals[5]  = '{IrqStatus, "IRQ_STATUS", KindW1c, 32'd0, IrqMask};
    globals[6]  = '{IrqEnable, "IRQ_ENABLE", KindRw, 32'd0, IrqMask};
    globals[7]  = '{MaxFrameLen, "MAX_FRAME_LEN", KindRw, 32'd1528, 32'h0000_0FFF};
    globals[8]  = '{EstopDaLo, "ESTOP_DA_LO", KindRw, 32'd0, 32'hFFFF_FFFF};
    globals[9]  = '{EstopDaHi, "ESTOP_DA_HI", KindRw, 32'd0, 32'h0000_FFFF};
    globals[10] = '{EstopCtrl, "ESTOP_CTRL", KindRw, 32'd0, 32'h0000_0001};
    globals[11] = '{EstopMask, "ESTOP_MASK", KindRw, 32'd0, PortMask};
    globals[12] = '{FreeCells, "FREE_CELLS", KindLive, 32'd0, 32'hFFFF_FFFF};
    globals[13] = '{PortStatus, "PORT_STATUS", KindLive, 32'd0, PortMask};
    globals[14] = '{EstopReceived, "ESTOP_RECEIVED", KindLive, 32'd0, 32'hFFFF_FFFF};
    globals[15] = '{TimeStepThresh, "TIME_STEP_THRESH", KindRw, 32'd8, 32'hFFFF_FFFF};
    globals[16] = '{RearmThresh, "REARM_THRESH", KindRw, 32'd1024, 32'hFFFF_FFFF};
    globals[17] = '{TimeStatus, "TIME_STATUS", KindLive, 32'd0, 32'h00FF_00FF};
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                        clk;
  logic                        rst_n;
  addr_t                       awaddr;
  logic                        awvalid;
  logic                        awready;
  logic         [        31:0] wdata;
  logic         [         3:0] wstrb;
  logic                        wvalid;
  logic                        wready;
  logic         [         1:0] bresp;
  logic                        bvalid;
  logic                        bready;
  addr_t                       araddr;
  logic                        arvalid;
  logic                        arready;
  logic         [        31:0] rdata;
  logic         [         1:0] rresp;
  logic                        rvalid;
  logic                        rready;
  sl_cfg_req_t                 cfg_req        [NumCfgTargets];
  sl_cfg_rsp_t                 cfg_rsp        [NumCfgTargets];
  sl_port_cfg_t                port_cfg;
  logic         [NumPorts-1:0] estop_mask;
  logic         [CellCntW-1:0] free_count;
  logic         [NumPorts-1:0] port_up;
  logic         [NumPorts-1:0] time_locked;
  logic         [  EpochW-1:0] time_epoch;
  logic         [  NumIrq-1:0] irq_event;
  logic                        estop_received;
  logic                        irq;

  sl_regs dut (
      .clk_i           (clk),
      .rst_n_i         (rst_n),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awprot_i (3'b000),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_araddr_i (araddr),
      .s_axil_arprot_i (3'b000),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .cfg_req_o       (cfg_req),
      .cfg_rsp_i       (cfg_rsp),
      .port_cfg_o      (port_cfg),
      .estop_mask_o    (estop_mask),
      .rearm_thresh_o  (),
      .free_count_i    (free_count),
      .port_up_i       (port_up),
      .time_locked_i   (time_locked),
      .time_epoch_i    (time_epoch),
      .irq_event_i     (irq_event),
      .estop_received_i(estop_received),
      .irq_o           (irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Error accounting
  // ===========================================================================

  int errors = 0;
  int checks = 0;

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("check failed: %s", message);
    end
  endtask

  initial begin
    repeat (WatchdogCycles) @(negedge clk);
    $error("cycle watchdog expired");
    $display("TEST FAILED: cycle watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  // ===========================================================================
  // Stub configuration targets
  // ===========================================================================

  // Settings of the stubs
  // The slow target answers late_cycles after the time-out, or only once
  // late_cycles is no longer negative
  int                 silent_target = int'(CfgTgtWatchdog);
  int                 late_cycles = 7;
  bit                 late_active                          [NumCfgTargets];
  int                 stub_max_delay = 8;
  int                 stub_fixed_delay = -1;
  bit                 stub_errors = 1'b0;

  // What the stubs saw and answered
  int                 req_count                            [NumCfgTargets];
  sl_cfg_req_t        last_req                             [NumCfgTargets];
  logic               last_err                             [NumCfgTargets];
  logic        [31:0] last_rdata                           [NumCfgTargets];
  int                 last_valid_cycles                    [NumCfgTargets];
  logic        [31:0] stub_mem                             [logic           [23:0]];

  function automatic logic [31:0] stub_default(int target, addr_t addr);
    return {target[3:0], 8'h5A, addr} ^ 32'h0F0F_0000;
  endfunction

  // Data of a late answer, which must never reach the master
  function automatic logic [31:0] stub_late(int target, addr_t addr);
    return stub_default(target, addr) ^ 32'hDEAD_0000;
  endfunction

  for (genvar target = 0; target < NumCfgTargets; target++) begin : g_stub
    initial begin
      int                 delay;
      int                 cycles;
      logic               err;
      logic        [31:0] data;
      logic        [23:0] key;
      sl_cfg_req_t        request;
      bit                 late;

      req_count[target] = 0;
      last_req[target] = '0;
      last_err[target] = 1'b0;
      last_rdata[target] = '0;
      last_valid_cycles[target] = 0;
      cfg_rsp[target] = '0;

      forever begin
        @(negedge clk);
        if (rst_n && cfg_req[target].valid) begin
          request = cfg_req[target];
          req_count[target]++;
          last_req[target] = request;
          key = {4'(target), request.addr};

          late = (target == silent_target);
          late_active[target] = late;
          if (late) begin
            // Answers only after the time-out: the request must stay up and
            // unchanged until then, and drop after the late answer
            cycles = 0;
            while (rst_n && (late_cycles < 0 || cycles < int'(TimeoutCycles) + late_cycles)) begin
              cycles++;
              check(cfg_req[target] == request, "request changed while waiting");
              @(negedge clk);
            end
            last_valid_cycles[target] = cycles;
            if (rst_n) begin
              cfg_rsp[target] = '{done: 1'b1, err: 1'b0, rdata: stub_late(target, request.addr)};
              @(negedge clk);
              cfg_rsp[target] = '0;
              check(!cfg_req[target].valid, $sformatf(
                    "target %0d request still up after its late answer", target));
            end
            late_active[target] = 1'b0;
          end else begin
            // done is seen at the rising edge that ends cycle number delay
            delay  = (stub_fixed_delay >= 0) ? stub_fixed_delay : $urandom_range(stub_max_delay, 0);
            cycles = 1;
            repeat (delay) begin
              @(negedge clk);
              cycles++;
              check(cfg_req[target] == request, $sformatf(
                    "target %0d request dropped or changed before done", target));
            end

            err  = stub_errors && ($urandom_range(7, 0) == 0);
            data = '0;
            if (!request.write && !err) begin
              data = stub_mem.exists(key) ? stub_mem[key] : stub_default(target, request.addr);
            end
            if (request.write && !err) begin
              stub_mem[key] = request.wdata;
            end
            last_err[target] = err;
            last_rdata[target] = data;
            last_valid_cycles[target] = cycles;

            cfg_rsp[target] = '{done: 1'b1, err: err, rdata: data};
            @(negedge clk);
            cfg_rsp[target] = '0;
            check(!cfg_req[target].valid, $sformatf(
                  "target %0d request still up in the cycle after done", target));
          end
        end
      end
    end
  end

  // At most one target is addressed at a time, besides requests held for a
  // late answer
  always @(negedge clk) begin
    if (rst_n) begin
      int active;
      active = 0;
      for (int target = 0; target < NumCfgTargets; target++) begin
        active += int'(cfg_req[target].valid && !late_active[target]);
      end
      if (active > 1) begin
        errors++;
        $error("%0d configuration targets addressed at once", active);
      end
    end
  end

  // ===========================================================================
  // AXI4-Lite master
  // ===========================================================================

  int max_delay = 3;
  int max_stall = 3;

  function automatic int pick(int limit);
    return (limit <= 0) ? 0 : $urandom_range(limit, 0);
  endfunction

  // Signals change only at the falling edge, where the ready seen holds until
  // the rising edge, so a handshake is known before it happens
  task automatic aw_send(input addr_t addr, input int delay);
    repeat (delay) @(negedge clk);
    awaddr  = addr;
    awvalid = 1'b1;
    while (!awready) @(negedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    awaddr  = 'x;
  endtask

  task automatic w_send(input logic [31:0] data, input logic [3:0] strb, input int delay);
    repeat (delay) @(negedge clk);
    wdata  = data;
    wstrb  = strb;
    wvalid = 1'b1;
    while (!wready) @(negedge clk);
    @(negedge clk);
    wvalid = 1'b0;
    wdata  = 'x;
    wstrb  = 'x;
  endtask

  task automatic ar_send(input addr_t addr, input int delay);
    repeat (delay) @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 'x;
  endtask

  // bready stays low for stall cycles after bvalid, which must hold meanwhile
  task automatic b_take(output logic [1:0] resp, input int stall);
    logic [1:0] first;
    bready = (stall == 0);
    while (!bvalid) @(negedge clk);
    first = bresp;
    repeat (stall) begin
      @(negedge clk);
      check(bvalid && bresp == first, "write response changed while stalled");
    end
    bready = 1'b1;
    resp   = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic r_take(output logic [31:0] data, output logic [1:0] resp, input int stall);
    logic [33:0] first;
    rready = (stall == 0);
    while (!rvalid) @(negedge clk);
    first = {rdata, rresp};
    repeat (stall) begin
      @(negedge clk);
      check(rvalid && {rdata, rresp} == first, "read response changed while stalled");
    end
    rready = 1'b1;
    data   = rdata;
    resp   = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic axi_write(input addr_t addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    fork
      aw_send(addr, pick(max_delay));
      w_send(data, strb, pick(max_delay));
      b_take(resp, pick(max_stall));
    join
  endtask

  task automatic axi_read(input addr_t addr, output logic [31:0] data, output logic [1:0] resp);
    fork
      ar_send(addr, pick(max_delay));
      r_take(data, resp, pick(max_stall));
    join
  endtask

  // ===========================================================================
  // Reference model of the global registers
  // ===========================================================================

  logic [31:0] model[addr_t];

  function automatic int find_global(addr_t addr);
    for (int index = 0; index < NumGlobals; index++) begin
      if (globals[index].addr == addr) return index;
    end
    return -1;
  endfunction

  function automatic logic [31:0] clamp(logic [31:0] value);
    if (value < 64) return 32'd64;
    if (value > 2040) return 32'd2040;
    return value;
  endfunction

  task automatic model_reset();
    for (int index = 0; index < NumGlobals; index++) begin
      model[globals[index].addr] = globals[index].reset;
    end
  endtask

  // Target expected for an address: -1 error, -2 global register
  function automatic int expect_target(addr_t addr, bit write, logic [3:0] strb);
    int unsigned value = 32'(addr);
    int unsigned index;
    int unsigned offset;
    if (value % 4 != 0) return -1;
    if (write && strb != 4'hF) return -1;
    if (value < 'h10000) begin
      if (find_global(addr) >= 0) return -2;
      if (value < 'h1000) begin
        case (value / 'h100)
          1: return int'(CfgTgtWatchdog);
          2: return int'(CfgTgtEstop);
          3: return int'(CfgTgtSeq);
          default: return -1;
        endcase
      end
      return -1;
    end
    if (value < 'h20000) begin
      index  = (value - 'h10000) / 'h400;
      offset = (value - 'h10000) % 'h400;
      if (index >= Ports) return -1;
      if (offset < 'h40) return int'(CfgTgtClassifier);
      if (offset < 'h80) return int'(CfgTgtSched);
      if (offset < 'h100) return int'(CfgTgtQueueMgr);
      return int'(CfgTgtSched);
    end
    if (value < 'h40000) begin
      index  = (value - 'h20000) / 'h40;
      offset = (value - 'h20000) % 'h40;
      if (index >= Streams) return -1;
      if (offset < 'h20) return int'(CfgTgtClassifier);
      return (offset < 'h38) ? int'(CfgTgtWatchdog) : int'(CfgTgtSeq);
    end
    if (value < 'h50000) return int'(CfgTgtSched);
    if (value < 'h60000) return int'(CfgTgtQueueMgr);
    if (value < 'h70000) begin
      index  = (value - 'h60000) / 'h40;
      offset = (value - 'h60000) % 'h40;
      if (index >= Streams) return -1;
      return (offset < 'h20) ? int'(CfgTgtWatchdog) : int'(CfgTgtSeq);
    end
    if (value < 'h80000) return int'(CfgTgtWatchdog);
    return -1;
  endfunction

  // ===========================================================================
  // Checked accesses
  // ===========================================================================

  int counts_before[NumCfgTargets];

  task automatic snapshot_counts();
    for (int target = 0; target < NumCfgTargets; target++) begin
      counts_before[target] = req_count[target];
    end
  endtask

  task automatic check_counts(int expected_target, string what);
    for (int target = 0; target < NumCfgTargets; target++) begin
      int increase;
      increase = req_count[target] - counts_before[target];
      check(increase == ((target == expected_target) ? 1 : 0), $sformatf(
            "%s: target %0d saw %0d requests", what, target, increase));
    end
  endtask

  // A write or read anywhere in the map, checked against the model and stubs
  task automatic access (input bit write, input addr_t addr, input logic [31:0] data,
                         input logic [3:0] strb = 4'hF);
    logic  [ 1:0] resp;
    logic  [31:0] read_data;
    int           target;
    int           index;
    logic  [31:0] expected;
    string        what;

    what   = $sformatf("%s 0x%05h", write ? "write" : "read", addr);
    target = expect_target(addr, write, strb);
    snapshot_counts();
    if (write) begin
      axi_write(addr, data, strb, resp);
    end else begin
      axi_read(addr, read_data, resp);
    end
    check_counts(target, what);

    if (target == -1) begin
      check(resp == SlvErr, $sformatf("%s: response %0d, expected SLVERR", what, resp));
    end else if (target == -2) begin
      check(resp == Okay, $sformatf("%s: response %0d, expected OKAY", what, resp));
      index = find_global(addr);
      if (write) begin
        unique case (globals[index].kind)
          KindRw:  model[addr] = (addr == MaxFrameLen) ? clamp(data) : data & globals[index].mask;
          KindW1c: model[addr] = model[addr] & ~data;
          default: ;
        endcase
      end else begin
        expected = model[addr];
        if (addr == FreeCells) expected = 32'(free_count);
        if (addr == PortStatus) expected = 32'(port_up);
        if (addr == TimeStatus) expected = {8'h00, 8'(time_epoch), 8'h00, 8'(time_locked)};
        check(
            read_data == expected, $sformatf(
            "%s (%s): read 0x%08h, expected 0x%08h", what, globals[index].name, read_data, expected
            ));
      end
    end else begin
      check(last_req[target].addr == addr && last_req[target].write == write, $sformatf(
            "%s: target %0d saw address 0x%05h write %0d",
            what,
            target,
            last_req[target].addr,
            last_req[target].write
            ));
      if (write) begin
        check(last_req[target].wdata == data, $sformatf(
              "%s: target saw data 0x%08h", what, last_req[target].wdata));
      end
      if (target == silent_target) begin
        check(resp == SlvErr, $sformatf("%s: slow target gave response %0d", what, resp));
        while (cfg_req[target].valid) @(negedge clk);
        check(last_valid_cycles[target] == int'(TimeoutCycles) + late_cycles, $sformatf(
              "%s: request held %0d cycles until the late answer, expected %0d",
              what,
              last_valid_cycles[target],
              int'(TimeoutCycles) + late_cycles
              ));
      end else begin
        check(resp == (last_err[target] ? SlvErr : Okay), $sformatf(
              "%s: response %0d, target error %0d", what, resp, last_err[target]));
        if (!write) begin
          check(read_data == last_rdata[target], $sformatf(
                "%s: read 0x%08h, target answered 0x%08h", what, read_data, last_rdata[target]));
        end
      end
    end
  endtask

  task automatic pulse_events(input logic [NumIrq-1:0] events);
    irq_event = events;
    @(negedge clk);
    irq_event = '0;
    for (int bit_index = 0; bit_index < NumIrq; bit_index++) begin
      if (events[bit_index]) model[IrqStatus][bit_index] = 1'b1;
    end
  endtask

  task automatic check_outputs(string when);
    check(port_cfg.max_frame_len == model[MaxFrameLen][LenW-1:0], $sformatf(
          "%s: max_frame_len %0d, expected %0d", when, port_cfg.max_frame_len, model[MaxFrameLen]));
    check(port_cfg.estop_da == {model[EstopDaHi][15:0], model[EstopDaLo]}, $sformatf(
          "%s: estop_da 0x%012h", when, port_cfg.estop_da));
    check(port_cfg.estop_enable == model[EstopCtrl][0], $sformatf("%s: estop_enable", when));
    check(32'(estop_mask) == model[EstopMask], $sformatf(
          "%s: estop_mask 0x%0h, expected 0x%0h", when, estop_mask, model[EstopMask]));
    check(irq == |(model[IrqStatus] & model[IrqEnable]), $sformatf(
          "%s: irq %0d, status 0x%0h enable 0x%0h", when, irq, model[IrqStatus], model[IrqEnable]));
  endtask

  task automatic apply_reset();
    rst_n          = 1'b0;
    awvalid        = 1'b0;
    wvalid         = 1'b0;
    arvalid        = 1'b0;
    bready         = 1'b0;
    rready         = 1'b0;
    irq_event      = '0;
    estop_received = 1'b0;
    repeat (4) @(negedge clk);
    model_reset();
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_first_cycle();
    logic [ 1:0] resp;
    logic [31:0] data;

    // Address, data and a read are all up in the first cycle out of reset
    rst_n   = 1'b1;
    awaddr  = Scratch;
    awvalid = 1'b1;
    wdata   = 32'hC0DE_0001;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    araddr  = Scratch;
    arvalid = 1'b1;
    check(!awready && !wready && !arready, "ready in the last cycle of reset");

    // Each channel is held until its handshake, within a few cycles
    for (int cycle = 0; cycle < 8 && (awvalid || wvalid || arvalid); cycle++) begin
      bit aw_taken = awvalid && awready;
      bit w_taken = wvalid && wready;
      bit ar_taken = arvalid && arready;
      @(negedge clk);
      if (aw_taken) awvalid = 1'b0;
      if (w_taken) wvalid = 1'b0;
      if (ar_taken) arvalid = 1'b0;
    end
    check(!awvalid && !wvalid && !arvalid, "first access not taken within 8 cycles");
    fork
      b_take(resp, 0);
      r_take(data, resp, 0);
    join
    check(resp == Okay, "first-cycle read not OKAY");
    check(data == 32'hC0DE_0001, $sformatf(
          "read beside a write returned 0x%08h, the write is served first", data));
    model[Scratch] = 32'hC0DE_0001;
  endtask

  task automatic test_reset_values();
    for (int index = 0; index < NumGlobals; index++) begin
      access (0, globals[index].addr, '0);
    end
    check_outputs("after reset");
  endtask

  task automatic test_access_types();
    logic [31:0] value;
    for (int round = 0; round < 4; round++) begin
      for (int index = 0; index < NumGlobals; index++) begin
        value = $urandom();
        if (round == 0) value = 32'hFFFF_FFFF;
        if (round == 1) value = 32'h0000_0000;
        if (globals[index].kind == KindW1c) continue;
        access (1, globals[index].addr, value);
        access (0, globals[index].addr, '0);
        if (globals[index].kind == KindConst) begin
          check(model[globals[index].addr] == globals[index].reset, "constant changed");
        end
      end
      check_outputs($sformatf("access round %0d", round));
    end
  endtask

  task automatic test_live_inputs();
    logic [ 1:0] resp;
    logic [31:0] data;
    for (int round = 0; round < 6; round++) begin
      free_count = CellCntW'($urandom_range(Cells, 0));
      port_up    = NumPorts'($urandom());
      @(negedge clk);
      axi_read(FreeCells, data, resp);
      check(resp == Okay && data == 32'(free_count), $sformatf(
            "FREE_CELLS read 0x%08h, input %0d", data, free_count));
      axi_read(PortStatus, data, resp);
      check(resp == Okay && data == 32'(port_up), $sformatf(
            "PORT_STATUS read 0x%08h, input 0x%0h", data, port_up));
      time_locked = NumPorts'($urandom());
      time_epoch  = EpochW'($urandom());
      @(negedge clk);
      axi_read(TimeStatus, data, resp);
      check(resp == Okay && data == {8'h00, 8'(time_epoch), 8'h00, 8'(time_locked)}, $sformatf(
            "TIME_STATUS read 0x%08h", data));
    end

    // Writes to read-only registers change nothing
    access (1, FreeCells, 32'hFFFF_FFFF);
    axi_read(FreeCells, data, resp);
    check(data == 32'(free_count), "FREE_CELLS changed by a write");
  endtask

  task automatic test_frame_len_clamp();
    logic [31:0] values[12] = '{
        32'd0,
        32'd1,
        32'd63,
        32'd64,
        32'd65,
        32'd1518,
        32'd2039,
        32'd2040,
        32'd2041,
        32'd4095,
        32'h0001_0100,
        32'hFFFF_FFFF
    };
    foreach (values[index]) begin
      access (1, MaxFrameLen, values[index]);
      access (0, MaxFrameLen, '0);
      check(32'(port_cfg.max_frame_len) == clamp(values[index]), $sformatf(
            "MAX_FRAME_LEN write %0d gave port setting %0d", values[index], port_cfg.max_frame_len
            ));
    end
  endtask

  task automatic test_estop_outputs();
    access (1, EstopDaLo, 32'h3344_5566);
    access (1, EstopDaHi, 32'hABCD_0112);
    access (1, EstopCtrl, 32'h0000_0003);
    access (1, EstopMask, 32'hFFFF_FFFF);
    check_outputs("emergency-stop settings");
    check(port_cfg.estop_da == 48'h0112_3344_5566, "estop_da byte order");
    access (1, EstopCtrl, 32'h0000_0000);
    access (1, EstopMask, 32'h0000_0005);
    check_outputs("emergency-stop settings cleared");
  endtask

  task automatic test_interrupts();
    logic [1:0] resp;

    access (1, IrqEnable, 32'h0000_0000);
    pulse_events(7'b101_0011);
    @(negedge clk);
    access (0, IrqStatus, '0);
    check_outputs("events with no enable");
    check(!irq, "interrupt raised with no enable");

    access (1, IrqEnable, 32'h0000_0002);
    check_outputs("enable bit 1");
    check(irq, "interrupt not raised");

    // Writing 0 clears nothing, writing 1 clears only that bit
    access (1, IrqStatus, 32'h0000_0000);
    access (0, IrqStatus, '0);
    access (1, IrqStatus, 32'h0000_0002);
    access (0, IrqStatus, '0);
    check_outputs("bit 1 cleared");
    check(!irq, "interrupt still raised after its clear");

    // An event in the cycle of its clear wins
    access (1, IrqEnable, 32'h0000_007F);
    // The event stays up until the response, which cannot come before the clear
    fork
      axi_write(IrqStatus, 32'h0000_0104, 4'hF, resp);
      begin
        irq_event = 7'b000_0100;
        while (!bvalid) @(negedge clk);
        irq_event = '0;
      end
    join
    model[IrqStatus] = (model[IrqStatus] & ~32'h104) | 32'h4;
    @(negedge clk);
    access (0, IrqStatus, '0);
    check_outputs("event during clear");

    access (1, IrqStatus, 32'hFFFF_FFFF);
    access (0, IrqStatus, '0);
    check_outputs("all cleared");
    for (int bit_index = 0; bit_index < NumIrq; bit_index++) begin
      pulse_events(NumIrq'(1) << bit_index);
      @(negedge clk);
      check_outputs($sformatf("event %0d", bit_index));
      access (0, IrqStatus, '0);
      access (1, IrqStatus, 32'(1) << bit_index);
    end
    access (1, IrqEnable, 32'h0000_0000);
  endtask

  task automatic test_received_counter();
    int pulses;
    pulses = 0;
    for (int cycle = 0; cycle < 200; cycle++) begin
      estop_received = ($urandom_range(2, 0) == 0);
      @(negedge clk);
      pulses += int'(estop_received);
    end
    for (int cycle = 0; cycle < 5; cycle++) begin
      estop_received = 1'b1;
      @(negedge clk);
      pulses++;
    end
    estop_received = 1'b0;
    @(negedge clk);
    model[EstopReceived] = pulses;
    access (0, EstopReceived, '0);
    access (1, EstopReceived, 32'h0);
    access (0, EstopReceived, '0);
  endtask

  task automatic test_errors();
    addr_t errors_list[$];
    errors_list = {
      20'h00014,
      20'h00018,
      20'h0001C,
      20'h00028,
      20'h0002C,
      20'h0005C,
      20'h000FC,
      20'h00400,
      20'h01000,
      20'h08000,
      20'h0FFFC,
      20'h00011,
      20'h00002,
      20'h10001,
      20'h20003,
      20'h40002,
      20'h80000,
      20'h9ABC0,
      20'hFFFFC,
      20'hC0000,
      20'(32'h10000 + Ports * 32'h400),
      20'h1FFFC,
      20'(32'h20000 + Streams * 32'h40),
      20'(32'h20000 + Streams * 32'h40 + 32'h20),
      20'h3FFFC
    };
    foreach (errors_list[index]) begin
      access (0, errors_list[index], '0);
      access (1, errors_list[index], $urandom());
    end

    // Partial writes are refused everywhere and change nothing
    for (int strb = 0; strb < 15; strb++) begin
      access (1, Scratch, $urandom(), 4'(strb));
      access (0, Scratch, '0);
      access (1, 20'h10000, $urandom(), 4'(strb));
      access (1, 20'h50010, $urandom(), 4'(strb));
    end
  endtask

  task automatic test_decode();
    int unsigned port_offsets[12] = '{
        'h000,
        'h004,
        'h03C,
        'h040,
        'h044,
        'h07C,
        'h080,
        'h0C0,
        'h0FC,
        'h100,
        'h2A8,
        'h3FC
    };
    addr_t wide[$];

    for (int port = 0; port < Ports; port++) begin
      foreach (port_offsets[index]) begin
        addr_t addr;
        addr = 20'(32'h10000 + port * 32'h400 + port_offsets[index]);
        access (1, addr, $urandom());
        access (0, addr, '0);
      end
    end

    for (int stream = 0; stream < Streams; stream++) begin
      addr_t base;
      base = 20'(32'h20000 + stream * 32'h40);
      access (0, base + 20'(4 * $urandom_range(7, 0)), '0);
      if (stream % 16 == 0 || stream == Streams - 1) begin
        access (1, base + 20'h00, $urandom());
        access (1, base + 20'h1C, $urandom());
        access (0, base + 20'h20, '0);
        access (1, base + 20'h3C, $urandom());
      end
    end

    wide = {
      20'h40000,
      20'h40004,
      20'h47A50,
      20'h4FFFC,
      20'h50000,
      20'h50004,
      20'h57FFC,
      20'h58000,
      20'h5FFFC,
      20'h60000,
      20'h60024,
      20'(32'h60000 + (Streams - 1) * 32'h40 + 32'h3C),
      20'h6ABC4,
      20'h6FFFC,
      20'h00100,
      20'h001FC,
      20'h00200,
      20'h00300,
      20'h003FC,
      20'h70000,
      20'h7FFFC
    };
    foreach (wide[index]) begin
      access (1, wide[index], $urandom());
      access (0, wide[index], '0);
    end
  endtask

  task automatic test_timeout_boundary();
    // A target may answer in the last cycle of the allowed window
    stub_fixed_delay = TimeoutCycles - 1;
    access (1, 20'h10000, 32'h1234_5678);
    check(last_valid_cycles[CfgTgtClassifier] == TimeoutCycles, $sformatf(
          "boundary answer after %0d cycles", last_valid_cycles[CfgTgtClassifier]));
    access (0, 20'h10000, '0);
    stub_fixed_delay = -1;

    // Any target can time out
    silent_target = int'(CfgTgtQueueMgr);
    access (0, 20'h50000, '0);
    access (1, 20'h10080, 32'h1);
    silent_target = int'(CfgTgtWatchdog);
    access (0, 20'h50000, '0);
  endtask

  // A late answer is dropped and never completes the next access to its unit
  task automatic test_late_answer();
    logic  [ 1:0] resp;
    logic  [31:0] data;
    addr_t        first;
    addr_t        second;
    int           issued;

    first         = 20'h10040;
    second        = 20'h10044;

    // The next access waits for the late answer, then gets its own
    silent_target = int'(CfgTgtSched);
    late_cycles   = 30;
    issued        = req_count[CfgTgtSched];
    axi_read(first, data, resp);
    check(resp == SlvErr, "late answer: first access not refused");
    silent_target = -1;
    axi_read(second, data, resp);
    check(resp == Okay, "late answer: second access refused");
    check(data == last_rdata[CfgTgtSched] && last_req[CfgTgtSched].addr == second, $sformatf(
          "late answer: second access read 0x%08h, its own answer 0x%08h",
          data,
          last_rdata[CfgTgtSched]
          ));
    check(data != stub_late(int'(CfgTgtSched), first), "late answer taken by the next access");
    check(req_count[CfgTgtSched] == issued + 2, "late answer: requests not issued once each");

    // A unit that stays silent refuses the next access without a request,
    // and serves again once its answer has come
    silent_target = int'(CfgTgtSched);
    late_cycles   = -1;
    issued        = req_count[CfgTgtSched];
    axi_read(first, data, resp);
    check(resp == SlvErr, "silent unit: first access not refused");
    silent_target = -1;
    axi_read(second, data, resp);
    check(resp == SlvErr, "silent unit: access served while the unit holds a request");
    check(req_count[CfgTgtSched] == issued + 1, "silent unit: request issued while blocked");
    access (0, 20'h50000, '0);
    late_cycles = 0;
    while (cfg_req[CfgTgtSched].valid) @(negedge clk);
    access (0, second, '0);

    silent_target = int'(CfgTgtWatchdog);
    late_cycles   = 7;
  endtask

  // Writes then reads with every valid and ready held high throughout
  task automatic test_back_to_back();
    localparam int Count = 12;
    addr_t         addrs  [Count];
    logic   [31:0] values [Count];
    logic   [ 1:0] wresps [Count];
    logic   [ 1:0] rresps [Count];
    logic   [31:0] rvalues[Count];
    longint        start;
    int            cycles;

    for (int index = 0; index < Count; index++) begin
      addrs[index]  = (index % 3 == 0) ? Scratch :
                      (index % 3 == 1) ? 20'(32'h20000 + index * 32'h40) : TimeStepThresh;
      values[index] = $urandom();
    end
    stub_fixed_delay = 0;
    start = $time;
    fork
      for (int index = 0; index < Count; index++) aw_send(addrs[index], 0);
      for (int index = 0; index < Count; index++) w_send(values[index], 4'hF, 0);
      for (int index = 0; index < Count; index++) b_take(wresps[index], 0);
    join
    fork
      for (int index = 0; index < Count; index++) ar_send(addrs[index], 0);
      for (int index = 0; index < Count; index++) r_take(rvalues[index], rresps[index], 0);
    join
    cycles = int'(($time - start) / 10);
    stub_fixed_delay = -1;

    for (int index = 0; index < Count; index++) begin
      if (index % 3 != 1) model[addrs[index]] = values[index];
    end
    for (int index = 0; index < Count; index++) begin
      logic [31:0] expected;
      // Every read comes after all writes, so it sees the last write to its address
      for (int other = 0; other < Count; other++) begin
        if (addrs[other] == addrs[index]) expected = values[other];
      end
      check(wresps[index] == Okay, $sformatf("back-to-back write %0d response", index));
      check(rresps[index] == Okay, $sformatf("back-to-back read %0d response", index));
      check(rvalues[index] == expected, $sformatf(
            "back-to-back read %0d: 0x%08h, expected 0x%08h", index, rvalues[index], expected));
    end
    $display("back-to-back: %0d accesses in %0d cycles", 2 * Count, cycles);
  endtask

  task automatic test_stalls();
    logic [ 1:0] resp;
    logic [ 1:0] read_resp;
    logic [31:0] data;
    int          queue_requests;

    // Address accepted long before its data
    snapshot_counts();
    fork
      aw_send(20'h10004, 0);
      w_send(32'hAAAA_0001, 4'hF, 30);
      begin
        repeat (25) begin
          @(negedge clk);
          check(!bvalid, "write answered before its data");
        end
        check(!awready, "second address taken while one waits for its data");
        for (int target = 0; target < NumCfgTargets; target++) begin
          check(req_count[target] == counts_before[target], "request before the data arrived");
        end
        b_take(resp, 0);
      end
    join
    check(resp == Okay && last_req[CfgTgtClassifier].wdata == 32'hAAAA_0001,
          "write with late data");

    // Data long before its address
    fork
      aw_send(Scratch, 30);
      w_send(32'hAAAA_0002, 4'hF, 0);
      b_take(resp, 0);
    join
    check(resp == Okay, "write with late address");
    model[Scratch] = 32'hAAAA_0002;
    access (0, Scratch, '0);

    // Response held while bready is low, and a read waits behind it
    queue_requests = req_count[CfgTgtQueueMgr];
    fork
      aw_send(Scratch, 0);
      w_send(32'hAAAA_0003, 4'hF, 0);
      b_take(resp, 25);
      begin
        ar_send(20'h50020, 2);
        repeat (15) begin
          @(negedge clk);
          check(!rvalid, "read answered while a write response is held");
          check(req_count[CfgTgtQueueMgr] == queue_requests,
                "read started while a response is held");
        end
      end
    join
    check(resp == Okay, "stalled write response");
    model[Scratch] = 32'hAAAA_0003;
    r_take(data, read_resp, 20);
    check(read_resp == (last_err[CfgTgtQueueMgr] ? SlvErr : Okay), "read after a stalled write");

    // Long read stall on a global register
    fork
      ar_send(Scratch, 0);
      r_take(data, read_resp, 40);
    join
    check(read_resp == Okay && data == 32'hAAAA_0003, "stalled read data");
  endtask

  task automatic test_read_write_together();
    logic [ 1:0] wresp;
    logic [ 1:0] rresp;
    logic [31:0] data;

    // Write and read up in the same cycle: the write is served first
    for (int round = 0; round < 4; round++) begin
      logic [31:0] value;
      value = $urandom();
      fork
        aw_send(Scratch, 0);
        w_send(value, 4'hF, 0);
        ar_send(Scratch, 0);
        b_take(wresp, round);
        r_take(data, rresp, round);
      join
      check(wresp == Okay && rresp == Okay, "write and read together");
      check(data == value, $sformatf(
            "read beside a write returned 0x%08h, expected the new 0x%08h", data, value));
      model[Scratch] = value;
    end

    // A write without its data does not hold up a read
    fork
      aw_send(Scratch, 0);
      w_send(32'h5555_AAAA, 4'hF, 20);
      ar_send(Scratch, 0);
      b_take(wresp, 0);
      r_take(data, rresp, 0);
    join
    check(data == model[Scratch], "read beside a write without data saw the write");
    model[Scratch] = 32'h5555_AAAA;
    access (0, Scratch, '0);

    // Configuration targets on both sides
    fork
      aw_send(20'h10040, 0);
      w_send(32'h0000_00F0, 4'hF, 0);
      ar_send(20'h10040, 0);
      b_take(wresp, 0);
      r_take(data, rresp, 0);
    join
    check(wresp == Okay && rresp == Okay && data == 32'h0000_00F0,
          "read beside a write to a target");
  endtask

  task automatic test_random();
    addr_t addr;
    int    global_index;
    for (int count = 0; count < 400; count++) begin
      unique case ($urandom_range(
          5, 0
      ))
        0: addr = globals[$urandom_range(NumGlobals-1, 0)].addr;
        1: addr = 20'(32'h10000 + $urandom_range(Ports * 'h400 + 'h40, 0)) & ~20'h3;
        2: addr = 20'(32'h20000 + $urandom_range(Streams * 'h40 + 'h40, 0)) & ~20'h3;
        3: addr = 20'($urandom_range('h7FFFF, 'h40000)) & ~20'h3;
        4: addr = 20'($urandom_range('hFFFFF, 0));
        default: addr = 20'($urandom_range('h5F, 0));
      endcase
      global_index = find_global(addr);
      if (global_index >= 0 && globals[global_index].kind == KindW1c) continue;
      access ($urandom_range(1, 0) == 1, addr, $urandom(), ($urandom_range(9, 0
              ) == 0) ? 4'h7 : 4'hF);
    end
    check_outputs("random traffic");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rst_n          = 1'b0;
    awvalid        = 1'b0;
    awaddr         = '0;
    wvalid         = 1'b0;
    wdata          = '0;
    wstrb          = '0;
    arvalid        = 1'b0;
    araddr         = '0;
    bready         = 1'b0;
    rready         = 1'b0;
    irq_event      = '0;
    estop_received = 1'b0;
    free_count     = '0;
    port_up        = '0;
    time_locked    = '0;
    time_epoch     = '0;

    apply_reset();
    test_first_cycle();

    apply_reset();
    rst_n = 1'b1;
    @(negedge clk);
    test_reset_values();
    test_access_types();
    test_live_inputs();
    test_frame_len_clamp();
    test_estop_outputs();
    test_interrupts();
    test_received_counter();

    stub_errors = 1'b1;
    test_errors();
    test_decode();
    stub_errors = 1'b0;
    test_timeout_boundary();
    test_late_answer();

    max_delay = 0;
    max_stall = 0;
    test_back_to_back();
    max_delay = 3;
    max_stall = 3;
    test_stalls();
    test_read_write_together();

    stub_errors = 1'b1;
    max_delay   = 6;
    max_stall   = 6;
    test_random();

    repeat (5) @(negedge clk);
    $display("%0d checks", checks);
    end_test(errors, $sformatf("%0d of %0d checks failed", errors, checks));
  end

endmodule
