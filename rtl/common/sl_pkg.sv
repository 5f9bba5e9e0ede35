// =============================================================================
// sl_pkg.sv: widths, build sizes and shared types
// =============================================================================

package sl_pkg;

  // ===========================================================================
  // Build sizes
  // ===========================================================================

`ifdef SL_BUILD_SMALL
  localparam int unsigned NumPorts = 4;
  localparam int unsigned NumStreams = 64;
  localparam int unsigned NumCells = 2048;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned DescPerQueue = 32;
`else
  localparam int unsigned NumPorts = 8;
  localparam int unsigned NumStreams = 256;
  localparam int unsigned NumCells = 8192;
  localparam int unsigned NumBanks = 32;
  localparam int unsigned DescPerQueue = 64;
`endif

  localparam int unsigned NumQueues = 8;
  localparam int unsigned NumClasses = 2;
  localparam int unsigned NumCtx = NumClasses * NumPorts;
  localparam int unsigned CellsPerBank = NumCells / NumBanks;

  localparam int unsigned PortW = $clog2(NumPorts);
  localparam int unsigned StreamW = $clog2(NumStreams);
  localparam int unsigned CellW = $clog2(NumCells);
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned BankAddrW = $clog2(CellsPerBank);
  localparam int unsigned QueueW = $clog2(NumQueues);
  localparam int unsigned CtxW = $clog2(NumCtx);
  localparam int unsigned DescIdxW = $clog2(DescPerQueue);
  localparam int unsigned DescCntW = DescIdxW + 1;

  localparam int unsigned ClassExpress = 0;
  localparam int unsigned ClassPreempt = 1;

  // Context index of a port and class: {port, preemptable}
  function automatic logic [CtxW-1:0] ctx_of(logic [PortW-1:0] port, logic preemptable);
    return {port, preemptable};
  endfunction

  // ===========================================================================
  // Crossing depths
  // ===========================================================================

  localparam int unsigned RxCellFifoDepth = 16;
  localparam int unsigned RxHdrFifoDepth = 8;
  localparam int unsigned EstopFifoDepth = 16;
  localparam int unsigned TxCellFifoDepth = 8;
  localparam int unsigned FifoCntW = 5;

  // A class dequeues only while its egress FIFO holds at most this many
  // cells, which bounds the time from selection to the wire and still covers
  // the dequeue and crossing latency at line rate
  localparam int unsigned TxDeqMaxCells = 4;

  // Frames sent on a port in one cycle, and frames lost when a port goes down
  // with both transmit crossings full of one-cell frames and one more on the
  // line in each class
  localparam int unsigned TxSentW = $clog2(NumClasses + 1);
  localparam int unsigned TxLostW = $clog2(NumClasses * (TxCellFifoDepth + 1) + 1);

  // Count of frames sent per class, carried into the core modulo 16, which
  // is more than the frames that a class can have in its crossing and on
  // the line
  localparam int unsigned TxSentCntW = 4;

  typedef logic [TxSentCntW-1:0] sl_sent_count_t;

  // ===========================================================================
  // Frame and cell sizes
  // ===========================================================================

  localparam int unsigned CellBytes = 32;
  localparam int unsigned CellBits = 8 * CellBytes;
  localparam int unsigned CellByteW = $clog2(CellBytes) + 1;
  localparam int unsigned LenW = 12;
  localparam int unsigned FrameCellW = LenW - $clog2(CellBytes) + 1;
  localparam int unsigned CellCntW = CellW + 1;
  localparam int unsigned FrameNumW = 8;
  localparam int unsigned MinFrameBytes = 64;
  localparam int unsigned MinPayloadBytes = 60;
  localparam int unsigned MaxFrameDefault = 1528;
  localparam int unsigned MaxFrameLimit = 2040;
  localparam int unsigned FcsBytes = 4;
  localparam int unsigned HeaderBytes = 22;

  // ===========================================================================
  // XGMII
  // ===========================================================================

  localparam int unsigned XgmiiDataW = 64;
  localparam int unsigned XgmiiCtlW = 8;
  localparam int unsigned XgmiiLanes = 8;

  localparam logic [7:0] XgmiiIdle = 8'h07;
  localparam logic [7:0] XgmiiStart = 8'hFB;
  localparam logic [7:0] XgmiiTerminate = 8'hFD;
  localparam logic [7:0] XgmiiError = 8'hFE;
  localparam logic [7:0] XgmiiSequence = 8'h9C;
  localparam logic [7:0] PreambleByte = 8'h55;

  // ===========================================================================
  // Frame formats defined by this block
  // ===========================================================================

  localparam logic [15:0] EtherTypeVlan = 16'h8100;
  localparam logic [15:0] EtherTypeRtag = 16'h88B5;
  localparam int unsigned RtagBytes = 6;
  localparam int unsigned VlanBytes = 4;
  localparam int unsigned HandleW = 16;
  localparam int unsigned SeqW = 16;

  // Start-of-frame delimiter byte (preamble byte 7)
  localparam logic [7:0] SfdExpress = 8'hD5;

  // Start fragment delimiter, indexed by frame count
  localparam logic [3:0][7:0] SmdStart = {8'hB3, 8'h7F, 8'h4C, 8'hE6};

  // Continuation fragment delimiter, indexed by frame count
  localparam logic [3:0][7:0] SmdCont = {8'h2A, 8'h9E, 8'h52, 8'h61};

  // Fragment count code in preamble byte 6 of a continuation
  localparam logic [3:0][7:0] FragCount = {8'hB3, 8'h7F, 8'h4C, 8'hE6};

  // Non-final fragments end with the running CRC XOR this value
  localparam logic [31:0] McrcXor = 32'h0000_FFFF;

  localparam int unsigned MinFragBytes = 64;

  // ===========================================================================
  // Time
  // ===========================================================================

  localparam int unsigned TimeNsW = 64;
  localparam int unsigned TimeFracW = 16;
  localparam int unsigned EpochW = 8;

  typedef struct packed {
    logic [TimeNsW-1:0]   ns;
    logic [TimeFracW-1:0] frac;
  } sl_time_t;

  typedef struct packed {
    sl_time_t          stamp;
    logic [EpochW-1:0] epoch;
    logic              locked;
  } sl_tstamp_t;

  localparam int unsigned TimeW = TimeNsW + TimeFracW;

  // Offset history kept for stamps of earlier epochs
  localparam int unsigned EpochHist = 4;

  // Rate word of the time replicas: ns per nominal port period (6.4 ns of core
  // clock time), 8 integer and 32 fraction bits
  localparam int unsigned TimeFineW = 32;
  localparam int unsigned RateW = 8 + TimeFineW;

  // Core time control toward the port time replicas, one value for every port.
  // The sample is the core copy of ptp time at the edge after the one that
  // shows it, in the time base of the epoch beside it. The offset is the sum
  // of all offsets sent since reset.
  typedef struct packed {
    logic              strobe;
    logic              valid;
    sl_time_t sample;
    logic [RateW-1:0]  rate;
    logic              rate_step;
    logic [TimeW-1:0]  offset;
    logic [EpochW-1:0] epoch;
  } sl_time_ctl_t;

  // Correction of a stamp of epoch (epoch - age) to the current epoch, in
  // 2^-16 ns, two's complement, for age 1 to EpochHist
  typedef struct packed {
    logic [EpochW-1:0]               epoch;
    logic [EpochHist-1:0]            hist_valid;
    logic [EpochHist-1:0][TimeW-1:0] corr;
  } sl_time_epochs_t;

  // ===========================================================================
  // Ingress records
  // ===========================================================================

  typedef enum logic [2:0] {
    RxErrNone     = 3'd0,
    RxErrRunt     = 3'd1,
    RxErrOversize = 3'd2,
    RxErrCrc      = 3'd3,
    RxErrXgmii    = 3'd4,
    RxErrFragment = 3'd5,
    RxErrOverflow = 3'd6,
    RxErrAbort    = 3'd7
  } sl_rx_err_e;

  typedef enum logic [1:0] {
    FrameExpress  = 2'd0,
    FramePreStart = 2'd1,
    FramePreCont  = 2'd2
  } sl_frame_kind_e;

  typedef struct packed {
    logic [FrameNumW-1:0] frame_num;
    logic                 void_rec;
    logic                 preemptable;
    logic                 lane4;
    sl_tstamp_t           ts;
    logic [47:0]          da;
    logic                 vlan_valid;
    logic [15:0]          vlan_tci;
    logic                 rtag_valid;
    logic [HandleW-1:0]   rtag_handle;
    logic [SeqW-1:0]      rtag_seq;
  } sl_hdr_rec_t;

  typedef struct packed {
    logic [FrameNumW-1:0] frame_num;
    logic [LenW-1:0]      len;
    sl_rx_err_e           err;
    logic                 hdr_lost;
  } sl_frame_end_t;

  typedef struct packed {
    logic [CellBits-1:0]  data;
    logic [CellByteW-1:0] nbytes;
    logic                 preemptable;
    logic                 last;
    sl_frame_end_t        fend;
  } sl_rx_cell_t;

  // ===========================================================================
  // Drop reasons
  // ===========================================================================

  typedef enum logic [2:0] {
    DropNone      = 3'd0,
    DropFrameErr  = 3'd1,
    DropOverflow  = 3'd2,
    DropNoDest    = 3'd3,
    DropWatchdog  = 3'd4,
    DropRecovery  = 3'd5,
    DropQueueFull = 3'd6,
    DropPortDown  = 3'd7
  } sl_drop_e;

  // ===========================================================================
  // Classification
  // ===========================================================================

  typedef enum logic [2:0] {
    VerdictNone    = 3'd0,
    VerdictEarly   = 3'd1,
    VerdictOnTime  = 3'd2,
    VerdictLate    = 3'd3,
    VerdictMissing = 3'd4,
    VerdictStale   = 3'd5
  } sl_verdict_e;

  // Watchdog window tag carried with an on-time verdict
  localparam int unsigned WdWinW = 8;

  // Cycles from a judge request to its verdict
  localparam int unsigned WdJudgeLatency = 4;

  typedef struct packed {
    logic [FrameNumW-1:0] frame_num;
    logic [NumPorts-1:0]  egress_mask;
    logic [QueueW-1:0]    queue_id;
    logic                 is_stream;
    logic [StreamW-1:0]   stream;
    sl_verdict_e          verdict;
    logic [NumPorts-1:0]  tag_mask;
    logic                 seq_gen;
    logic                 seq_recover;
    logic                 drop_on_verdict;
    logic                 rtag_valid;
    logic [SeqW-1:0]      rtag_seq;
    logic                 wd_pending;
    logic [WdWinW-1:0]    wd_window;
  } sl_fwd_result_t;

  typedef struct packed {
    logic [PortW-1:0] port;
    logic             preemptable;
    sl_fwd_result_t   result;
  } sl_cls_out_t;

  // ===========================================================================
  // Buffer and queues
  // ===========================================================================

  typedef struct packed {
    logic [PortW-1:0]      port;
    logic                  preemptable;
    logic [CellW-1:0]      head;
    logic [FrameCellW-1:0] ncells;
    sl_frame_end_t         fend;
  } sl_frame_done_t;

  typedef struct packed {
    logic [CellW-1:0]   head;
    logic [LenW-1:0]    len;
    logic               multicast;
    logic               is_stream;
    logic [StreamW-1:0] stream;
    logic               insert_tag;
    logic [SeqW-1:0]    seq;
    logic [PortW-1:0]   ingress_port;
  } sl_desc_t;

  typedef struct packed {
    sl_desc_t          desc;
    logic [QueueW-1:0] queue_id;
    logic              preemptable;
  } sl_rd_start_t;

  typedef struct packed {
    logic [CellW-1:0]      head;
    logic [FrameCellW-1:0] ncells;
    logic                  multicast;
  } sl_free_req_t;

  typedef struct packed {
    logic [PortW-1:0]      port;
    logic [QueueW-1:0]     queue_id;
    logic [FrameCellW-1:0] ncells;
    logic [LenW-1:0]       len;
    logic                  abandoned;
  } sl_rd_done_t;

  typedef struct packed {
    logic [CellW-1:0]     next;
    logic [CellByteW-1:0] nbytes;
    logic                 last;
  } sl_link_t;

  // ===========================================================================
  // Egress
  // ===========================================================================

  typedef struct packed {
    logic               insert_tag;
    logic [HandleW-1:0] handle;
    logic [SeqW-1:0]    seq;
    logic [LenW-1:0]    len;
  } sl_tx_meta_t;

  typedef struct packed {
    logic [CellBits-1:0]  data;
    logic [CellByteW-1:0] nbytes;
    logic                 first;
    logic                 last;
    logic                 aborted;
    sl_tx_meta_t          meta;
  } sl_tx_cell_t;

  // ===========================================================================
  // Emergency stop words
  // ===========================================================================

  typedef struct packed {
    logic [XgmiiDataW-1:0] data;
    logic [3:0]            nbytes;
    logic                  first;
    logic                  last;
    logic                  bad;
  } sl_estop_word_t;

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  // Every header record a lane takes, void and non-stream ones included
  typedef struct packed {
    logic [PortW-1:0]     port;
    logic [FrameNumW-1:0] frame_num;
    logic                 void_rec;
    logic                 is_stream;
    logic [StreamW-1:0]   stream;
    sl_tstamp_t           ts;
  } sl_wd_judge_t;

  typedef struct packed {
    sl_verdict_e       verdict;
    logic              pending;
    logic [WdWinW-1:0] window;
  } sl_wd_verdict_t;

  // Outcome of a stream frame at the enqueue decision, reasons 1 to 5
  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic               pending;
    logic [WdWinW-1:0]  window;
    sl_drop_e           reason;
  } sl_wd_outcome_t;

  // Request for an injected emergency stop
  localparam int unsigned InjReasonW = 4;

  typedef struct packed {
    logic [StreamW-1:0]    stream;
    logic [InjReasonW-1:0] reason;
  } sl_estop_inj_t;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    sl_verdict_e        verdict;
    logic [PortW-1:0]   port;
    sl_time_t           stamp;
    logic               locked;
  } sl_wd_event_t;

  // ===========================================================================
  // Configuration bus and port settings
  // ===========================================================================

  localparam int unsigned AxiAddrW = 20;
  localparam int unsigned AxiDataW = 32;
  localparam int unsigned CfgAddrW = AxiAddrW;
  localparam int unsigned CfgTimeoutCycles = 64;

  typedef enum logic [2:0] {
    CfgTgtClassifier = 3'd0,
    CfgTgtQueueMgr   = 3'd1,
    CfgTgtSched      = 3'd2,
    CfgTgtWatchdog   = 3'd3,
    CfgTgtSeq        = 3'd4,
    CfgTgtEstop      = 3'd5
  } sl_cfg_tgt_e;

  localparam int unsigned NumCfgTargets = 6;

  typedef enum logic [2:0] {
    IrqInstallErr = 3'd0,
    IrqWdMissing  = 3'd1,
    IrqWdAlarm    = 3'd2,
    IrqEvlogOvf   = 3'd3,
    IrqEstop      = 3'd4,
    IrqPortDown   = 3'd5,
    IrqUnderrun   = 3'd6
  } sl_irq_e;

  localparam int unsigned NumIrq = 7;

  typedef struct packed {
    logic                valid;
    logic                write;
    logic [CfgAddrW-1:0] addr;
    logic [31:0]         wdata;
  } sl_cfg_req_t;

  typedef struct packed {
    logic        done;
    logic        err;
    logic [31:0] rdata;
  } sl_cfg_rsp_t;

  typedef struct packed {
    logic [LenW-1:0] max_frame_len;
    logic [47:0]     estop_da;
    logic            estop_enable;
  } sl_port_cfg_t;

endpackage
