// =============================================================================
// sl_cls_pkg.sv: classifier table types and hashes
// =============================================================================

package sl_cls_pkg;

  import sl_pkg::*;

  // ===========================================================================
  // Lanes and result FIFOs
  // ===========================================================================

  localparam int unsigned NumLanes = 2;

  // Each lane holds its result for the watchdog verdict before the FIFO. The
  // FIFO and its credits grow by those stages, so a lane still takes a header
  // in every cycle while its results drain.
  localparam int unsigned ResFifoBase = 8;
  localparam int unsigned ResFifoDepth = ResFifoBase + WdJudgeLatency;
  localparam int unsigned ResCntW = $clog2(ResFifoDepth + 1);

  // Cycles an install waits for a free table port before it takes one
  localparam int unsigned InstallWait = 16;
  localparam int unsigned InstallWaitW = $clog2(InstallWait + 1);

  // ===========================================================================
  // Key tables
  // ===========================================================================

  localparam int unsigned NumWays = 4;
  localparam int unsigned WayW = $clog2(NumWays);
  localparam int unsigned NumSets = NumStreams / NumWays;
  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned NumOvf = 16;
  localparam int unsigned OvfW = $clog2(NumOvf);
  localparam int unsigned SlotW = SetW + WayW;

  localparam int unsigned DaW = 48;
  localparam int unsigned VidW = 12;
  localparam int unsigned KeyW = DaW + VidW;
  localparam int unsigned PcpW = 3;
  localparam int unsigned PcpMapW = (1 << PcpW) * QueueW;

  typedef struct packed {
    logic [VidW-1:0] vid;
    logic [DaW-1:0]  da;
  } sl_cls_key_t;

  typedef struct packed {
    sl_cls_key_t        key;
    logic [StreamW-1:0] stream;
  } sl_cls_entry_t;

  typedef sl_cls_entry_t [NumWays-1:0] sl_cls_row_t;

  localparam int unsigned RowW = $bits(sl_cls_row_t);

  typedef enum logic [1:0] {
    PlaceTableA = 2'd0,
    PlaceTableB = 2'd1,
    PlaceOvf    = 2'd2
  } sl_cls_place_e;

  // Table slots are {set, way}, overflow slots use the low OvfW bits
  typedef struct packed {
    sl_cls_place_e    place;
    logic [SlotW-1:0] index;
  } sl_cls_slot_t;

  typedef struct packed {
    sl_cls_place_e place;
    logic          no_room;
    logic          installed;
  } sl_cls_status_t;

  // ===========================================================================
  // Forwarding entry
  // ===========================================================================

  typedef struct packed {
    logic [NumPorts-1:0] mask;
    logic [NumPorts-1:0] tag_mask;
    logic [QueueW-1:0]   queue_id;
    logic                seq_gen;
    logic                seq_recover;
    logic                drop_on_verdict;
  } sl_cls_fwd_t;

  // ===========================================================================
  // Install engine interfaces
  // ===========================================================================

  typedef enum logic [1:0] {
    CmdInstall = 2'd0,
    CmdRemove  = 2'd1,
    CmdStatus  = 2'd2
  } sl_cls_cmd_e;

  // A read fetches both rows, a write updates the row of one table
  typedef struct packed {
    logic            req;
    logic            write;
    logic            table_b;
    logic [SetW-1:0] set_a;
    logic [SetW-1:0] set_b;
    sl_cls_row_t     row;
  } sl_cls_tbl_op_t;

  // ===========================================================================
  // Set hashes
  // ===========================================================================

  // Each set bit is the parity of the key under one mask (H3 family). The
  // masks of either table are independent over the low six DA bits and over
  // the VID, so 64 consecutive addresses or VIDs land in 64 different sets.
  localparam int unsigned HashBits = 6;

  localparam logic [HashBits-1:0][KeyW-1:0] HashMaskA = {
    60'h57D_CBA1_19C3_2EFC,
    60'h934_0BE3_3082_6FD9,
    60'hAF2_5C90_7DF5_F951,
    60'h01D_1996_A7D9_5F76,
    60'hD0B_67B7_7A78_2EFD,
    60'hBA5_4AB5_905B_4E73
  };

  localparam logic [HashBits-1:0][KeyW-1:0] HashMaskB = {
    60'h918_E34F_9DA7_5065,
    60'h2F6_B0D9_7D95_C327,
    60'hCD7_0091_09B8_4714,
    60'h3D6_EB97_58A3_C0B8,
    60'h20D_9A02_A7DC_4B86,
    60'h372_296D_9C67_90F9
  };

  function automatic logic [SetW-1:0] hash_a(sl_cls_key_t key);
    logic [SetW-1:0] set;
    for (int unsigned i = 0; i < SetW; i++) begin
      set[i] = ^(key & HashMaskA[i]);
    end
    return set;
  endfunction

  function automatic logic [SetW-1:0] hash_b(sl_cls_key_t key);
    logic [SetW-1:0] set;
    for (int unsigned i = 0; i < SetW; i++) begin
      set[i] = ^(key & HashMaskB[i]);
    end
    return set;
  endfunction

endpackage
