// =============================================================================
// sl_buf_pkg.sv: buffer manager internal types
// =============================================================================

package sl_buf_pkg;

  import sl_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned RowW = BankAddrW;
  localparam int unsigned RefW = PortW;
  localparam int unsigned NumRetLanes = 2;
  localparam int unsigned NumWalkPorts = 2;
  localparam int unsigned NumChains = 4;
  localparam int unsigned ChainW = $clog2(NumChains);

  // Release sources of the walker, highest priority first
  localparam int unsigned NumRelSrc = 4;
  localparam int unsigned RelZero = 0;
  localparam int unsigned RelReader = 1;
  localparam int unsigned RelWriter = 2;
  localparam int unsigned RelFree = 3;

  // Decrement sources of the reference counts
  localparam int unsigned NumDecSrc = 2;
  localparam int unsigned DecReader = 0;
  localparam int unsigned DecFree = 1;

  // ===========================================================================
  // Cell numbering
  // ===========================================================================

  // The bank is the low part of the cell index, so consecutive cells fall
  // into consecutive banks.
  // Each part takes a whole cell index and keeps its own bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BankW-1:0] bank_of(logic [CellW-1:0] index);
    return index[BankW-1:0];
  endfunction

  function automatic logic [RowW-1:0] row_of(logic [CellW-1:0] index);
    return index[CellW-1:BankW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [FrameCellW-1:0] cells_of_len(logic [LenW-1:0] len);
    logic [LenW:0] sum;
    sum = {1'b0, len} + (LenW + 1)'(CellBytes - 1);
    return FrameCellW'(sum >> $clog2(CellBytes));
  endfunction

  // ===========================================================================
  // Round-robin pick over contexts
  // ===========================================================================

  // Lowest request at or above the pointer, else the lowest request
  function automatic logic [CtxW-1:0] rr_pick(logic [NumCtx-1:0] req, logic [CtxW-1:0] ptr);
    logic [NumCtx-1:0] upper;
    logic [  CtxW-1:0] pick;
    upper = req & ~((NumCtx'(1) << ptr) - NumCtx'(1));
    pick  = '0;
    for (int i = NumCtx - 1; i >= 0; i--) begin
      if (req[i]) begin
        pick = CtxW'(i);
      end
    end
    for (int i = NumCtx - 1; i >= 0; i--) begin
      if (upper[i]) begin
        pick = CtxW'(i);
      end
    end
    return pick;
  endfunction

  // Lowest request as a one-hot vector, each bit from a balanced OR of the
  // requests below it
  function automatic logic [NumCtx-1:0] first_hot(logic [NumCtx-1:0] req);
    logic [NumCtx-1:0] hot;
    for (int i = 0; i < NumCtx; i++) begin
      hot[i] = req[i] && ((req & ((NumCtx'(1) << i) - NumCtx'(1))) == '0);
    end
    return hot;
  endfunction

  // One-hot form of rr_pick
  function automatic logic [NumCtx-1:0] rr_pick_hot(logic [NumCtx-1:0] req, logic [CtxW-1:0] ptr);
    logic [NumCtx-1:0] upper;
    upper = req & ~((NumCtx'(1) << ptr) - NumCtx'(1));
    return (upper != '0) ? first_hot(upper) : first_hot(req);
  endfunction

  function automatic logic [CtxW-1:0] hot_index(logic [NumCtx-1:0] hot);
    logic [CtxW-1:0] index;
    index = '0;
    for (int i = 0; i < NumCtx; i++) begin
      if (hot[i]) begin
        index = index | CtxW'(i);
      end
    end
    return index;
  endfunction

  // ===========================================================================
  // Records
  // ===========================================================================

  typedef struct packed {
    logic [CellW-1:0]      head;
    logic [FrameCellW-1:0] ncells;
  } sl_buf_rel_t;

  typedef struct packed {
    logic             valid;
    logic [CtxW-1:0]  ctx;
    logic [CellW-1:0] index;
  } sl_buf_rd_req_t;

  typedef struct packed {
    logic                valid;
    logic [CellW-1:0]    index;
    logic [CellBits-1:0] data;
    sl_link_t            link;
  } sl_buf_wr_req_t;

  typedef struct packed {
    logic                valid;
    logic [CtxW-1:0]     ctx;
    logic [CellW-1:0]    index;
    logic [CellBits-1:0] data;
    sl_link_t            link;
  } sl_buf_rd_resp_t;

  typedef struct packed {
    logic              valid;
    logic [ChainW-1:0] chain;
    logic [CellW-1:0]  index;
  } sl_buf_walk_req_t;

  typedef struct packed {
    logic              valid;
    logic [ChainW-1:0] chain;
    sl_link_t          link;
  } sl_buf_walk_resp_t;

endpackage
