// =============================================================================
// sl_tx_pkg.sv: egress MAC word format
// =============================================================================

package sl_tx_pkg;

  import sl_pkg::*;

  localparam int unsigned WordBytes = XgmiiDataW / 8;
  localparam int unsigned WordByteW = $clog2(WordBytes) + 1;
  localparam int unsigned CellWords = CellBytes / WordBytes;
  localparam int unsigned CellWordW = $clog2(CellWords);
  localparam int unsigned CountW = 2;

  // Frame bytes on their way to the framer. A last word may carry no byte,
  // which ends the frame right after the previous word. The first word of a
  // fragment carries its counts, and its last word says whether it ends with
  // the mCRC. Emergency stops are marked so that the frame count skips them.
  typedef struct packed {
    logic [XgmiiDataW-1:0] data;
    logic [WordByteW-1:0]  nbytes;
    logic                  sof;
    logic                  eof;
    logic                  bad;
    logic                  stop;
    logic                  preemptable;
    logic                  cont;
    logic                  mcrc;
    logic [CountW-1:0]     frame_count;
    logic [CountW-1:0]     frag_count;
  } sl_tx_word_t;

endpackage
