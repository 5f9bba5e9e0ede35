// =============================================================================
// sl_buf_walker.sv: release walker for cell chains
// =============================================================================

module sl_buf_walker
  import sl_pkg::*;
  import sl_buf_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_n_i,
    input  logic              [   NumRelSrc-1:0] rel_valid_i,
    input  sl_buf_rel_t                          rel_i       [   NumRelSrc],
    output logic              [   NumRelSrc-1:0] rel_ready_o,
    output sl_buf_walk_req_t                     walk_req_o  [NumWalkPorts],
    input  logic              [NumWalkPorts-1:0] walk_grant_i,
    input  sl_buf_walk_resp_t                    walk_resp_i [NumWalkPorts],
    input  logic              [             1:0] ret_room_i,
    output logic              [ NumRetLanes-1:0] ret_valid_o,
    output logic              [       CellW-1:0] ret_cell_o  [ NumRetLanes]
);

  `include "sl_assert.svh"

  localparam int unsigned RelDepth = 4;
  localparam int unsigned RelCntW = $clog2(RelDepth) + 1;
  localparam int unsigned RetDepth = 8;
  localparam int unsigned RetCntW = $clog2(RetDepth) + 1;
  localparam int unsigned RetPush = NumWalkPorts + 1;

  // ===========================================================================
  // Input queue
  // ===========================================================================

  sl_buf_rel_t               rel_q     [RelDepth];
  logic        [RelCntW-1:0] rel_cnt_q;
  sl_buf_rel_t               rel_d     [RelDepth];
  logic                      rel_push;
  sl_buf_rel_t               rel_in;
  logic                      rel_pop;

  always_comb begin
    rel_ready_o = '0;
    rel_push    = 1'b0;
    rel_in      = rel_i[0];
    for (int s = NumRelSrc - 1; s >= 0; s--) begin
      if (rel_valid_i[s]) begin
        rel_in = rel_i[s];
      end
    end
    for (int s = 0; s < NumRelSrc; s++) begin
      if (rel_cnt_q < RelCntW'(RelDepth) && !rel_push) begin
        rel_ready_o[s] = 1'b1;
        rel_push       = rel_valid_i[s];
      end
    end
  end

  // ===========================================================================
  // Chain slots
  // ===========================================================================

  logic [ NumChains-1:0] busy_q;
  logic [ NumChains-1:0] issued_q;
  logic [     CellW-1:0] cell_q     [NumChains];
  logic [FrameCellW-1:0] rem_q      [NumChains];
  logic [ NumChains-1:0] want;
  logic [ NumChains-1:0] last_one;
  logic                  load;
  logic [    ChainW-1:0] load_chain;
  logic [ NumChains-1:0] busy_d;
  logic [ NumChains-1:0] issued_d;
  logic [     CellW-1:0] cell_d     [NumChains];
  logic [FrameCellW-1:0] rem_d      [NumChains];

  always_comb begin
    for (int c = 0; c < NumChains; c++) begin
      want[c]     = busy_q[c] && !issued_q[c] && rem_q[c] > FrameCellW'(1);
      last_one[c] = busy_q[c] && !issued_q[c] && rem_q[c] == FrameCellW'(1);
    end
    load       = 1'b0;
    load_chain = '0;
    for (int c = NumChains - 1; c >= 0; c--) begin
      if (!busy_q[c]) begin
        load       = 1'b1;
        load_chain = ChainW'(c);
      end
    end
    rel_pop = (rel_cnt_q != '0) && (load || rel_q[0].ncells == '0);
  end

  // ===========================================================================
  // Link read ports
  // ===========================================================================

  logic [NumWalkPorts-1:0] req_valid_q;
  logic [      ChainW-1:0] req_chain_q    [NumWalkPorts];
  logic [       CellW-1:0] req_cell_q     [NumWalkPorts];
  logic [NumWalkPorts-1:0] req_load;
  logic [      ChainW-1:0] req_load_chain [NumWalkPorts];
  logic [       CellW-1:0] req_next_cell  [NumWalkPorts];
  logic [NumWalkPorts-1:0] req_next_valid;
  logic                    direct;
  logic [      ChainW-1:0] direct_chain;
  logic [     RetCntW-1:0] ret_cnt_q;
  logic [     RetCntW-1:0] reserved;

  // Every chain that is issued will push one cell into the return queue, so
  // room is reserved for it before the link read leaves.
  always_comb begin
    reserved = ret_cnt_q;
    for (int c = 0; c < NumChains; c++) begin
      reserved = reserved + RetCntW'(issued_q[c]);
    end
    for (int p = 0; p < NumWalkPorts; p++) begin
      req_next_valid[p] = req_valid_q[p] && !walk_grant_i[p];
      req_next_cell[p]  = req_cell_q[p];
    end

    // The two ports never hold requests for one bank, so a new request keeps
    // clear of the bank that the other port holds or has just loaded. A chain
    // that port 0 loads lies in that bank, so port 1 never loads it too.
    for (int p = 0; p < NumWalkPorts; p++) begin
      req_load[p]       = 1'b0;
      req_load_chain[p] = '0;
      if (!req_next_valid[p] && reserved < RetCntW'(RetDepth)) begin
        for (int c = NumChains - 1; c >= 0; c--) begin
          if (want[c] && !(req_next_valid[1-p] && bank_of(
                  cell_q[c]
              ) == bank_of(
                  req_next_cell[1-p]
              ))) begin
            req_load[p]       = 1'b1;
            req_load_chain[p] = ChainW'(c);
          end
        end
        if (req_load[p]) begin
          req_next_valid[p] = 1'b1;
          req_next_cell[p]  = cell_q[req_load_chain[p]];
          reserved          = reserved + 1'b1;
        end
      end
    end
    direct       = 1'b0;
    direct_chain = '0;
    if (reserved < RetCntW'(RetDepth)) begin
      for (int c = NumChains - 1; c >= 0; c--) begin
        if (last_one[c]) begin
          direct       = 1'b1;
          direct_chain = ChainW'(c);
        end
      end
    end
  end

  for (genvar p = 0; p < NumWalkPorts; p++) begin : g_req
    assign walk_req_o[p].valid = req_valid_q[p];
    assign walk_req_o[p].chain = req_chain_q[p];
    assign walk_req_o[p].index = req_cell_q[p];
  end

  // ===========================================================================
  // Chain updates
  // ===========================================================================

  logic [  CellW-1:0] push_cell  [RetPush];
  logic [RetPush-1:0] push_valid;

  always_comb begin
    busy_d   = busy_q;
    issued_d = issued_q;
    cell_d   = cell_q;
    rem_d    = rem_q;
    for (int p = 0; p < NumWalkPorts; p++) begin
      push_valid[p] = walk_resp_i[p].valid;
      push_cell[p]  = cell_q[walk_resp_i[p].chain];
      if (walk_resp_i[p].valid) begin
        issued_d[walk_resp_i[p].chain] = 1'b0;
        cell_d[walk_resp_i[p].chain]   = walk_resp_i[p].link.next;
        rem_d[walk_resp_i[p].chain]    = rem_q[walk_resp_i[p].chain] - 1'b1;
      end
    end
    for (int p = 0; p < NumWalkPorts; p++) begin
      if (req_load[p]) begin
        issued_d[req_load_chain[p]] = 1'b1;
      end
    end
    push_valid[NumWalkPorts] = direct;
    push_cell[NumWalkPorts]  = cell_q[direct_chain];
    if (direct) begin
      busy_d[direct_chain] = 1'b0;
    end
    if (rel_pop && rel_q[0].ncells != '0) begin
      busy_d[load_chain] = 1'b1;
      cell_d[load_chain] = rel_q[0].head;
      rem_d[load_chain]  = rel_q[0].ncells;
    end
  end

  // ===========================================================================
  // Return queue
  // ===========================================================================

  logic [  CellW-1:0] ret_q     [RetDepth];
  logic [  CellW-1:0] ret_d     [RetDepth];
  logic [RetCntW-1:0] ret_pop_n;
  logic [RetCntW-1:0] ret_base;

  always_comb begin
    ret_pop_n = '0;
    for (int l = 0; l < NumRetLanes; l++) begin
      ret_valid_o[l] = ret_cnt_q > RetCntW'(l) && ret_room_i > 2'(l);
      ret_cell_o[l]  = ret_q[l];
      ret_pop_n      = ret_pop_n + RetCntW'(ret_valid_o[l]);
    end
    for (int i = 0; i < RetDepth; i++) begin
      ret_d[i] = ret_q[i];
      if (i + int'(ret_pop_n) < RetDepth) begin
        ret_d[i] = ret_q[i+int'(ret_pop_n)];
      end
    end
    ret_base = ret_cnt_q - ret_pop_n;
    for (int k = 0; k < RetPush; k++) begin
      if (push_valid[k]) begin
        ret_d[ret_base[RetCntW-2:0]] = push_cell[k];
        ret_base = ret_base + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rel_cnt_q   <= '0;
      busy_q      <= '0;
      issued_q    <= '0;
      req_valid_q <= '0;
      ret_cnt_q   <= '0;
    end else begin
      rel_cnt_q   <= rel_cnt_q + RelCntW'(rel_push) - RelCntW'(rel_pop);
      busy_q      <= busy_d;
      issued_q    <= issued_d;
      req_valid_q <= req_next_valid;
      ret_cnt_q   <= ret_base;
    end
  end

  always_comb begin
    for (int i = 0; i < RelDepth; i++) begin
      rel_d[i] = rel_q[i];
      if (rel_pop && i + 1 < RelDepth) begin
        rel_d[i] = rel_q[i+1];
      end
    end
    if (rel_push) begin
      rel_d[rel_cnt_q[RelCntW-2:0]-(RelCntW-1)'(rel_pop)] = rel_in;
    end
  end

  always_ff @(posedge clk_i) begin
    rel_q  <= rel_d;
    cell_q <= cell_d;
    rem_q  <= rem_d;
    ret_q  <= ret_d;
    for (int p = 0; p < NumWalkPorts; p++) begin
      if (req_load[p]) begin
        req_chain_q[p] <= req_load_chain[p];
        req_cell_q[p]  <= cell_q[req_load_chain[p]];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The hold check compares with a registered copy rather than $stable,
  // because one simulator samples array elements late in $stable.
  for (genvar s = 0; s < NumRelSrc; s++) begin : g_rel_hs
    sl_buf_rel_t held_rel_q;
    logic        held_q;

    always_ff @(posedge clk_i) begin
      held_rel_q <= rel_i[s];
      held_q     <= rel_valid_i[s] && !rel_ready_o[s];
    end

    `SL_ASSERT(a_rel_hs, held_q |-> rel_valid_i[s] && rel_i[s] == held_rel_q, clk_i, rst_n_i)
  end
  for (genvar p = 0; p < NumWalkPorts; p++) begin : g_walk_check
    `SL_ASSERT(a_walk_not_last, walk_resp_i[p].valid |-> !walk_resp_i[p].link.last, clk_i, rst_n_i)
    `SL_ASSERT(a_walk_issued, walk_resp_i[p].valid |-> issued_q[walk_resp_i[p].chain], clk_i,
               rst_n_i)
  end
  `SL_ASSERT_NEVER(a_load_distinct,
                   req_load[0] && req_load[1] && req_load_chain[0] == req_load_chain[1], clk_i,
                   rst_n_i)
  `SL_ASSERT(a_ret_bound, ret_cnt_q <= RetCntW'(RetDepth), clk_i, rst_n_i)
  `SL_ASSERT(a_rel_bound, rel_cnt_q <= RelCntW'(RelDepth), clk_i, rst_n_i)
  `SL_ASSERT(a_room_range, ret_room_i <= 2'(NumRetLanes), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_rel_pop_push_full, rel_push && rel_cnt_q == RelCntW'(RelDepth), clk_i, rst_n_i)
`endif

endmodule
