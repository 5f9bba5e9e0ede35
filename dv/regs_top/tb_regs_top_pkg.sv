// =============================================================================
// tb_regs_top_pkg.sv: register map model, AXI master and port agents
// =============================================================================

/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package tb_regs_top_pkg;
  import sl_pkg::*;

  // ===========================================================================
  // Build sizes
  // ===========================================================================

`ifdef SL_BUILD_SMALL
  localparam int Ports = 4;
  localparam int Streams = 64;
  localparam int Cells = 2048;
  localparam int Descriptors = 32;
`else
  localparam int Ports = 8;
  localparam int Streams = 256;
  localparam int Cells = 8192;
  localparam int Descriptors = 64;
`endif

  localparam int Queues = 8;
  localparam int GateEntries = 64;
  localparam int LogEntries = 512;
  localparam int TemplateWords = 15;

  localparam bit [31:0] PortMask = (32'd1 << Ports) - 32'd1;
  localparam bit [31:0] IrqBits = 32'h0000_007F;
  localparam bit [31:0] EpochBits = 32'h00FF_0000;
  localparam bit [31:0] TimeStatusBits = PortMask | EpochBits;

  localparam bit [1:0] Okay = 2'b00;
  localparam bit [1:0] SlvErr = 2'b10;

  // Expected response where either OKAY or SLVERR is allowed
  localparam bit [1:0] Either = 2'b11;

  typedef bit [19:0] addr_t;

  // ===========================================================================
  // Regions
  // ===========================================================================

  localparam int unsigned GlobalSize = 'h01000;
  localparam int unsigned PortBase = 'h10000;
  localparam int unsigned PortStride = 'h00400;
  localparam int unsigned StreamBase = 'h20000;
  localparam int unsigned StreamStride = 'h00040;
  localparam int unsigned GateBase = 'h40000;
  localparam int unsigned GateStride = 'h00800;
  localparam int unsigned CounterBase = 'h50000;
  localparam int unsigned CounterStride = 'h00100;
  localparam int unsigned QueueDropBase = 'h58000;
  localparam int unsigned StreamCounterBase = 'h60000;
  localparam int unsigned LogBase = 'h70000;
  localparam int unsigned LogEnd = 'h72000;

  // ===========================================================================
  // Registers named by the tests
  // ===========================================================================

  localparam addr_t Id = 'h000;
  localparam addr_t Scratch = 'h010;
  localparam addr_t IrqStatus = 'h020;
  localparam addr_t IrqEnable = 'h024;
  localparam addr_t MaxFrameLen = 'h030;
  localparam addr_t EstopDaLo = 'h034;
  localparam addr_t EstopDaHi = 'h038;
  localparam addr_t EstopCtrl = 'h03C;
  localparam addr_t EstopMask = 'h040;
  localparam addr_t FreeCells = 'h044;
  localparam addr_t PortStatus = 'h048;
  localparam addr_t EstopReceived = 'h04C;
  localparam addr_t TimeStepThresh = 'h050;
  localparam addr_t RearmThresh = 'h054;
  localparam addr_t TimeStatus = 'h058;
  localparam addr_t WdCtrl = 'h100;
  localparam addr_t WdAlarm = 'h104;
  localparam addr_t EvlogWptr = 'h110;
  localparam addr_t EvlogRptr = 'h114;
  localparam addr_t EvlogOverflow = 'h118;
  localparam addr_t EstopForwarded = 'h200;
  localparam addr_t EstopInjected = 'h204;
  localparam addr_t InjCtrl = 'h220;
  localparam addr_t InjTemplate = 'h240;
  localparam addr_t SeqTick = 'h300;

  localparam int DefaultMask = 'h000;
  localparam int PcpMap = 'h004;
  localparam int QueuePreempt = 'h040;
  localparam int QueueLimit = 'h080;
  localparam int QueueOccupancy = 'h0C0;
  localparam int QueueDepth = 'h0E0;
  localparam int GateCtrl = 'h100;
  localparam int GateStatus = 'h104;
  localparam int AdminBaseLo = 'h108;
  localparam int AdminBaseHi = 'h10C;
  localparam int AdminCycle = 'h110;
  localparam int AdminLen = 'h114;
  localparam int OperBaseLo = 'h120;
  localparam int OperBaseHi = 'h124;
  localparam int OperCycle = 'h128;
  localparam int OperLen = 'h12C;

  localparam int KeyDaLo = 'h00;
  localparam int KeyDaHi = 'h04;
  localparam int KeyCtrl = 'h08;
  localparam int KeyStatus = 'h0C;
  localparam int FwdMask = 'h10;
  localparam int FwdCtrl = 'h14;
  localparam int WdStartLo = 'h20;
  localparam int WdStartHi = 'h24;
  localparam int WdPeriod = 'h28;
  localparam int WdWindow = 'h2C;
  localparam int WdCtrlS = 'h30;
  localparam int WdStatus = 'h34;
  localparam int SeqCtrl = 'h38;
  localparam int SeqStatus = 'h3C;

  localparam int CntRxFrames = 'h00;
  localparam int CntRxBytesLo = 'h04;
  localparam int CntRxBytesHi = 'h08;
  localparam int CntDropFrameErr = 'h10;
  localparam int CntDropOverflow = 'h14;
  localparam int CntDropNoDest = 'h18;
  localparam int CntTxFrames = 'h20;
  localparam int CntTxBytesLo = 'h24;
  localparam int CntTxBytesHi = 'h28;
  localparam int CntDropPortDown = 'h30;

  localparam int CntWdMissing = 'h0C;
  localparam int CntSeqPassed = 'h20;
  localparam int CntSeqDuplicate = 'h24;
  localparam int CntSeqOutOfOrder = 'h28;
  localparam int CntSeqRogue = 'h2C;
  localparam int CntSeqLost = 'h30;
  localparam int CntDropRecovery = 'h38;

  localparam int IrqBitInstall = 0;
  localparam int IrqBitMissing = 1;
  localparam int IrqBitAlarm = 2;
  localparam int IrqBitOverflow = 3;
  localparam int IrqBitEstop = 4;
  localparam int IrqBitPortDown = 5;

  function automatic addr_t port_address(int port, int offset);
    return addr_t'(PortBase + port * PortStride + offset);
  endfunction

  function automatic addr_t stream_address(int stream, int offset);
    return addr_t'(StreamBase + stream * StreamStride + offset);
  endfunction

  function automatic addr_t gate_address(int port, int entry, bit oper = 1'b0, int word = 0);
    return addr_t'(GateBase + port * GateStride + (oper ? 'h400 : 0) + 8 * entry + 4 * word);
  endfunction

  function automatic addr_t counter_address(int port, int offset);
    return addr_t'(CounterBase + port * CounterStride + offset);
  endfunction

  function automatic addr_t queue_drop_address(int port, int queue);
    return addr_t'(QueueDropBase + port * CounterStride + 4 * queue);
  endfunction

  function automatic addr_t stream_counter_address(int stream, int offset);
    return addr_t'(StreamCounterBase + stream * StreamStride + offset);
  endfunction

  function automatic addr_t log_address(int entry);
    return addr_t'(LogBase + 16 * entry);
  endfunction

  `include "regs_top_frame.svh"
  `include "regs_top_map.svh"
  `include "regs_top_axil.svh"
  `include "regs_top_port.svh"
endpackage
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
