// =============================================================================
// sl_tb_regs.svh: registers of the watchdog, stop, sequence and gate units
// =============================================================================

// Global page
localparam bit [19:0] RegEstopReceived  = 20'h0_004C;
localparam bit [19:0] RegTimeStatus     = 20'h0_0058;
localparam bit [19:0] RegWdCtrl         = 20'h0_0100;
localparam bit [19:0] RegWdAlarm        = 20'h0_0104;
localparam bit [19:0] RegEvlogWptr      = 20'h0_0110;
localparam bit [19:0] RegEvlogRptr      = 20'h0_0114;
localparam bit [19:0] RegEvlogOverflow  = 20'h0_0118;
localparam bit [19:0] RegEstopForwarded = 20'h0_0200;
localparam bit [19:0] RegEstopInjected  = 20'h0_0204;
localparam bit [19:0] RegEstopTruncated = 20'h0_0208;
localparam bit [19:0] RegEstopTooLong   = 20'h0_020C;
localparam bit [19:0] RegEstopBadEnd    = 20'h0_0210;
localparam bit [19:0] RegInjCtrl        = 20'h0_0220;
localparam bit [19:0] RegInjTemplate    = 20'h0_0240;
localparam bit [19:0] RegSeqTick        = 20'h0_0300;

localparam int        InjTemplateWords  = 15;
localparam int        EventLogEntries   = 512;
localparam int        RearmThreshReset  = 1024;
localparam int        SeqTickReset      = 1000;

// Stream registers of the watchdog and sequence unit
localparam int StreamWdStartLo  = 'h20;
localparam int StreamWdStartHi  = 'h24;
localparam int StreamWdPeriod   = 'h28;
localparam int StreamWdWindow   = 'h2C;
localparam int StreamWdCtrl     = 'h30;
localparam int StreamWdStatus   = 'h34;
localparam int StreamSeqCtrl    = 'h38;
localparam int StreamSeqStatus  = 'h3C;

// Stream counters
function automatic bit [19:0] reg_stream_counter(int stream, int offset);
  return 20'(32'h6_0000 + stream * 32'h40 + offset);
endfunction

localparam int CntWdEarly       = 'h00;
localparam int CntWdOnTime      = 'h04;
localparam int CntWdLate        = 'h08;
localparam int CntWdMissing     = 'h0C;
localparam int CntDropWatchdog  = 'h10;
localparam int CntWdNoVerdict   = 'h14;
localparam int CntSeqPassed     = 'h20;
localparam int CntSeqDuplicate  = 'h24;
localparam int CntSeqOutOfOrder = 'h28;
localparam int CntSeqRogue      = 'h2C;
localparam int CntSeqLost       = 'h30;
localparam int CntSeqResets     = 'h34;
localparam int CntDropRecovery  = 'h38;

// Event log entry i, word 0 to 3
function automatic bit [19:0] reg_event_log(int entry, int word);
  return 20'(32'h7_0000 + entry * 16 + word * 4);
endfunction

// Gate engine, per port
localparam int PortQueuePreempt = 'h040;
localparam int PortLatencyComp  = 'h044;
localparam int PortHoldAdvance  = 'h048;
localparam int PortGateCtrl     = 'h100;
localparam int PortGateStatus   = 'h104;
localparam int PortAdminBaseLo  = 'h108;
localparam int PortAdminBaseHi  = 'h10C;
localparam int PortAdminCycle   = 'h110;
localparam int PortAdminLen     = 'h114;
localparam int PortOperBaseLo   = 'h120;
localparam int PortOperBaseHi   = 'h124;
localparam int PortOperCycle    = 'h128;
localparam int PortOperLen      = 'h12C;

localparam int GateEntries      = 64;

// Gate list entry e of port p, word 0 the interval and word 1 the gates
function automatic bit [19:0] reg_gate_entry(int port, int entry, int word, bit oper = 1'b0);
  return 20'(32'h4_0000 + port * 32'h800 + (oper ? 32'h400 : 0) + entry * 8 + word * 4);
endfunction
