// =============================================================================
// sl_rx_pkg.sv: ingress MAC internal types
// =============================================================================

package sl_rx_pkg;

  import sl_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned WordBytes = XgmiiDataW / 8;
  localparam int unsigned WordByteW = $clog2(WordBytes) + 1;
  localparam int unsigned WordsPerCell = CellBytes / WordBytes;
  localparam int unsigned WordIdxW = $clog2(WordsPerCell);
  localparam int unsigned ReserveW = 4;
  localparam logic [LenW-1:0] LenMax = '1;

  // Register value before a matching mCRC is ~mCRC ^ McrcXor, and a matching
  // mCRC leaves this residue in the running CRC
  localparam logic [31:0] McrcResidue = sl_crc_pkg::CrcResidue ^ sl_crc_pkg::crc32_step(
      '0, 64'(McrcXor), 4'd4
  );

  // SFD lane offsets in fraction units, round(0.8 ns * lane * 2^16)
  localparam logic [TimeFracW+2:0] SfdFracLane3 = 19'd157286;
  localparam logic [TimeFracW+2:0] SfdFracLane7 = 19'd367002;

  // ===========================================================================
  // Stream types
  // ===========================================================================

  // Aligned frame word; non-last words always carry eight bytes
  typedef struct packed {
    logic                  first;
    logic                  last;
    logic [WordByteW-1:0]  nbytes;
    logic [XgmiiDataW-1:0] data;
    logic                  err;
  } sl_rx_word_t;

  // Frame start information, meaningful with the first word. The counts
  // belong to fragments, and fragment_count_ok is clear when preamble byte 6
  // of a continuation holds no count code.
  typedef struct packed {
    sl_frame_kind_e kind;
    logic [1:0]     frame_count;
    logic [1:0]     fragment_count;
    logic           fragment_count_ok;
    logic           lane4;
    logic           pre_err;
    sl_tstamp_t     ts;
  } sl_rx_start_t;

  // Checks of a frame or fragment, meaningful with the last word
  typedef struct packed {
    logic            xgmii_err;
    logic            fcs_ok;
    logic            mcrc_ok;
    logic [LenW-1:0] wire_len;
  } sl_rx_check_t;

  // What a fragment does to the reassembly, fixed at its first word
  typedef enum logic [2:0] {
    PlanExpress,
    PlanStart,
    PlanAppend,
    PlanOrphan,
    PlanDrop
  } sl_rx_plan_e;

  // Fragment flags of a word. cont and append hold for the whole fragment,
  // close comes with its first word and acts before it, and more comes with
  // its last word.
  typedef struct packed {
    logic cont;
    logic append;
    logic close;
    logic more;
  } sl_rx_frag_t;

  // Bytes of an abandoned frame that the join still held
  typedef struct packed {
    logic [WordByteW-1:0]  nbytes;
    logic [XgmiiDataW-1:0] data;
  } sl_rx_rest_t;

  // Destination of a frame
  typedef struct packed {
    logic                 to_cell;
    logic                 estop;
    logic                 preemptable;
    logic [FrameNumW-1:0] frame_num;
  } sl_rx_route_t;

  // Word after header extraction; err and hdr_lost are meaningful with last.
  // first and last mark fragments up to the join and frames after it.
  typedef struct packed {
    logic                  first;
    logic                  last;
    logic [WordByteW-1:0]  nbytes;
    logic [XgmiiDataW-1:0] data;
    sl_rx_route_t          route;
    sl_rx_frag_t           frag;
    sl_rx_err_e            err;
    logic                  hdr_lost;
  } sl_rx_beat_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Route with its destinations dropped while the link is down
  function automatic sl_rx_route_t route_gate(sl_rx_route_t route, logic link_up);
    sl_rx_route_t gated;
    gated = route;
    gated.to_cell = route.to_cell & link_up;
    gated.estop = route.estop & link_up;
    return gated;
  endfunction

  // Big-endian 16-bit field at byte lane
  function automatic logic [15:0] field16(logic [XgmiiDataW-1:0] word, int unsigned lane);
    return {word[8*lane+:8], word[8*(lane+1)+:8]};
  endfunction

endpackage
