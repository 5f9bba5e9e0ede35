// =============================================================================
// sl_seq_pkg.sv: sequence unit sizes, entry and register map
// =============================================================================

package sl_seq_pkg;
  import sl_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned MaxHistory = 32;
  localparam int unsigned HistLenW = 6;
  localparam int unsigned HistIdxW = 5;
  localparam int unsigned TimeoutW = 16;
  localparam int unsigned AgeW = TimeoutW;
  localparam int unsigned CountW = 32;
  localparam int unsigned CountHalfW = CountW / 2;
  localparam int unsigned IncW = 5;
  localparam int unsigned NumCounters = 7;
  localparam int unsigned CountIdxW = 3;

  // Tick period in ns, and its cycle count kept in units of 0.5 ns
  localparam int unsigned TickNsW = 32;
  localparam int unsigned TickAccW = TickNsW + 2;
  localparam int unsigned HalfNsPerCycle = 5;
  localparam logic [TickNsW-1:0] TickNsReset = 32'd1000;

  // ===========================================================================
  // Stream entry
  // ===========================================================================

  // Counter index, in register order from offset 0x20
  typedef enum logic [CountIdxW-1:0] {
    CntPassed       = 3'd0,
    CntDuplicate    = 3'd1,
    CntOutOfOrder   = 3'd2,
    CntRogue        = 3'd3,
    CntLost         = 3'd4,
    CntResets       = 3'd5,
    CntDropRecovery = 3'd6
  } seq_cnt_e;

  // Bit 0 of the history stands for the latest accepted number
  typedef struct packed {
    logic [HistLenW-1:0]   hist_len;
    logic [TimeoutW-1:0]   timeout;
    logic [SeqW-1:0]       gen;
    logic [SeqW-1:0]       latest;
    logic [MaxHistory-1:0] hist;
  } seq_state_t;

  // A counter holds the carry out of its low half apart and adds it into the
  // high half at its next update, so no update needs a 32-bit carry chain
  typedef struct packed {
    logic [CountHalfW-1:0] high;
    logic                  carry;
    logic [CountHalfW-1:0] low;
  } seq_count_t;

  typedef seq_count_t [NumCounters-1:0] seq_counts_t;

  function automatic logic [CountW-1:0] count_value(seq_count_t count);
    return {count.high + CountHalfW'(count.carry), count.low};
  endfunction

  typedef struct packed {
    seq_state_t  state;
    seq_counts_t counts;
  } seq_entry_t;

  localparam int unsigned EntryW = $bits(seq_entry_t);

  // ===========================================================================
  // Decisions
  // ===========================================================================

  typedef enum logic [2:0] {
    ClsNone      = 3'd0,
    ClsReset     = 3'd1,
    ClsInOrder   = 3'd2,
    ClsAhead     = 3'd3,
    ClsLate      = 3'd4,
    ClsDuplicate = 3'd5,
    ClsRogue     = 3'd6
  } seq_cls_e;

  function automatic logic cls_accepts(seq_cls_e cls);
    return cls inside {ClsReset, ClsInOrder, ClsAhead, ClsLate};
  endfunction

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [11:0] PageTick = 12'h003;
  localparam logic [7:0] OffTick = 8'h00;

  localparam logic [2:0] RegionStream = 3'b001;
  localparam logic [3:0] RegionCount = 4'h6;
  localparam logic [5:0] OffCtrl = 6'h38;
  localparam logic [5:0] OffStatus = 6'h3C;
  localparam logic [5:0] OffCountBase = 6'h20;

  localparam int unsigned CtrlLenLsb = 0;
  localparam int unsigned CtrlTimeoutLsb = 16;
  localparam int unsigned StatusGenLsb = 0;
  localparam int unsigned StatusLatestLsb = 16;

  // Registers read or written through the pipeline
  typedef enum logic [1:0] {
    AccCtrl   = 2'd0,
    AccStatus = 2'd1,
    AccCount  = 2'd2
  } seq_acc_e;

  // Settings of a SEQ_CTRL write, already clamped
  typedef struct packed {
    logic [HistLenW-1:0] hist_len;
    logic [TimeoutW-1:0] timeout;
  } seq_ctrl_t;

  typedef struct packed {
    logic                 write;
    seq_acc_e             reg_kind;
    logic [CountIdxW-1:0] count;
    logic [StreamW-1:0]   stream;
    seq_ctrl_t            ctrl;
  } seq_acc_t;

endpackage
