// =============================================================================
// sl_buf_free_list.sv: free cell list with packed RAM words
// =============================================================================

module sl_buf_free_list
  import sl_pkg::*;
  import sl_buf_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_n_i,
    output logic                   alloc_valid_o,
    output logic [      CellW-1:0] alloc_cell_o,
    input  logic                   alloc_take_i,
    input  logic [NumRetLanes-1:0] ret_valid_i,
    input  logic [      CellW-1:0] ret_cell_i   [NumRetLanes],
    output logic [   CellCntW-1:0] free_count_o
);

  `include "sl_assert.svh"

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SlotsPerWord = 4;
  localparam int unsigned SlotW = 16;
  localparam int unsigned WordW = SlotsPerWord * SlotW;
  localparam int unsigned NumWords = NumCells / SlotsPerWord;
  localparam int unsigned WordAddrW = $clog2(NumWords);
  localparam int unsigned StageDepth = 8;
  localparam int unsigned StageCntW = $clog2(StageDepth) + 1;

  // Refill the output stage once it holds at most this many cells, so that a
  // full word always fits when it lands.
  localparam int unsigned RefillLevel = StageDepth - SlotsPerWord;

  // ===========================================================================
  // State
  // ===========================================================================

  logic [ CellCntW-1:0] init_q;
  logic [ CellCntW-1:0] free_cnt_q;
  logic [    CellW-1:0] in_q        [  StageDepth];
  logic [StageCntW-1:0] in_cnt_q;
  logic [    CellW-1:0] out_q       [  StageDepth];
  logic [StageCntW-1:0] out_cnt_q;
  logic [WordAddrW-1:0] wr_ptr_q;
  logic [WordAddrW-1:0] rd_ptr_q;
  logic [  WordAddrW:0] word_cnt_q;
  logic                 rd_pend_q;

  logic                 init_active;
  logic                 pop_out;
  logic                 issue_rd;
  logic                 move;
  logic                 write;
  logic [StageCntW-1:0] move_n;
  logic [StageCntW-1:0] in_shift_n;
  logic [StageCntW-1:0] land_n;
  logic [    CellW-1:0] land_cell   [SlotsPerWord];
  logic [    WordW-1:0] ram_rdata;
  logic [    WordW-1:0] ram_wdata;
  logic [          1:0] ret_n;

  // ===========================================================================
  // Allocation port
  // ===========================================================================

  // Cells that were never handed out come from a counter, so no sweep over the
  // RAM is needed after reset.
  assign init_active   = !init_q[CellW];
  assign alloc_valid_o = init_active || (out_cnt_q != '0);
  assign alloc_cell_o  = init_active ? init_q[CellW-1:0] : out_q[0];
  assign pop_out       = alloc_take_i && !init_active;
  assign free_count_o  = free_cnt_q;

  // ===========================================================================
  // Stage decisions
  // ===========================================================================

  always_comb begin
    issue_rd = (word_cnt_q != '0) && !rd_pend_q && (out_cnt_q <= StageCntW'(RefillLevel));
    move = (word_cnt_q == '0) && !rd_pend_q && (in_cnt_q != '0) &&
        (out_cnt_q <= StageCntW'(RefillLevel));
    move_n = (in_cnt_q >= StageCntW'(SlotsPerWord)) ? StageCntW'(SlotsPerWord) : in_cnt_q;
    write = !move && (in_cnt_q >= StageCntW'(SlotsPerWord));
    in_shift_n = move ? move_n : (write ? StageCntW'(SlotsPerWord) : '0);
    land_n = rd_pend_q ? StageCntW'(SlotsPerWord) : (move ? move_n : '0);
    for (int k = 0; k < SlotsPerWord; k++) begin
      land_cell[k] = rd_pend_q ? ram_rdata[k*SlotW+:CellW] : in_q[k];
      ram_wdata[k*SlotW+:SlotW] = SlotW'(in_q[k]);
    end
    ret_n = 2'(ret_valid_i[0]) + 2'(ret_valid_i[1]);
  end

  // ===========================================================================
  // Word RAM
  // ===========================================================================

  sl_ram_1r1w #(
      .Width(WordW),
      .Depth(NumWords)
  ) u_words (
      .clk_i  (clk_i),
      .we_i   (write),
      .waddr_i(wr_ptr_q),
      .wdata_i(ram_wdata),
      .re_i   (issue_rd),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Input stage
  // ===========================================================================

  logic [    CellW-1:0] in_d    [StageDepth];
  logic [StageCntW-1:0] in_base;

  always_comb begin
    in_base = in_cnt_q - in_shift_n;
    for (int i = 0; i < StageDepth; i++) begin
      in_d[i] = in_q[i];
      if (i + int'(in_shift_n) < StageDepth) in_d[i] = in_q[i+int'(in_shift_n)];
    end
    if (ret_valid_i[0]) in_d[in_base[StageCntW-2:0]] = ret_cell_i[0];
    if (ret_valid_i[1]) begin
      in_d[in_base[StageCntW-2:0]+(StageCntW-1)'(ret_valid_i[0])] = ret_cell_i[1];
    end
  end

  // ===========================================================================
  // Output stage
  // ===========================================================================

  logic [    CellW-1:0] out_d    [StageDepth];
  logic [StageCntW-1:0] out_base;

  always_comb begin
    out_base = out_cnt_q - StageCntW'(pop_out);
    for (int i = 0; i < StageDepth; i++) begin
      out_d[i] = out_q[i];
      if (pop_out && i + 1 < StageDepth) out_d[i] = out_q[i+1];
    end
    for (int k = 0; k < SlotsPerWord; k++) begin
      if (StageCntW'(k) < land_n) out_d[out_base[StageCntW-2:0]+(StageCntW-1)'(k)] = land_cell[k];
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      init_q     <= '0;
      free_cnt_q <= CellCntW'(NumCells);
      in_cnt_q   <= '0;
      out_cnt_q  <= '0;
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      word_cnt_q <= '0;
      rd_pend_q  <= 1'b0;
    end else begin
      if (alloc_take_i && init_active) init_q <= init_q + 1'b1;
      free_cnt_q <= free_cnt_q + CellCntW'(ret_n) - CellCntW'(alloc_take_i);
      in_cnt_q   <= in_base + StageCntW'(ret_n);
      out_cnt_q  <= out_base + land_n;
      if (write) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (issue_rd) rd_ptr_q <= rd_ptr_q + 1'b1;
      word_cnt_q <= word_cnt_q + (WordAddrW + 1)'(write) - (WordAddrW + 1)'(issue_rd);
      rd_pend_q  <= issue_rd;
    end
  end

  always_ff @(posedge clk_i) begin
    in_q  <= in_d;
    out_q <= out_d;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [CellCntW+1:0] held;
  assign held = (CellCntW + 2)'(CellCntW'(NumCells) - init_q) + (CellCntW + 2)'(in_cnt_q) +
      (CellCntW + 2)'(out_cnt_q) + (CellCntW + 2)'({word_cnt_q, 2'b00}) +
      (CellCntW + 2)'(rd_pend_q ? SlotsPerWord : 0);

  `SL_ASSERT(a_alloc_valid, alloc_take_i |-> alloc_valid_o, clk_i, rst_n_i)
  `SL_ASSERT(a_count_bound, free_cnt_q <= CellCntW'(NumCells), clk_i, rst_n_i)
  `SL_ASSERT(a_count_match, held == (CellCntW + 2)'(free_cnt_q), clk_i, rst_n_i)
  `SL_ASSERT(a_in_bound, in_cnt_q <= StageCntW'(StageDepth), clk_i, rst_n_i)
  `SL_ASSERT(a_out_bound, out_cnt_q <= StageCntW'(StageDepth), clk_i, rst_n_i)
  `SL_ASSERT(a_words_bound, word_cnt_q <= (WordAddrW + 1)'(NumWords), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_full_write, write && word_cnt_q == (WordAddrW + 1)'(NumWords), clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_ret_same, &ret_valid_i && ret_cell_i[0] == ret_cell_i[1], clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_take_known, alloc_take_i, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_ret_known, ret_valid_i, clk_i, rst_n_i)

  // Ownership check: a cell is handed out only when free and returned only
  // when held.
  logic [NumCells-1:0] is_free_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      is_free_q <= '1;
    end else begin
      if (alloc_take_i) begin
        if (!is_free_q[alloc_cell_o]) $error("free list: cell %0d handed out twice", alloc_cell_o);
        is_free_q[alloc_cell_o] <= 1'b0;
      end
      for (int l = 0; l < NumRetLanes; l++) begin
        if (ret_valid_i[l]) begin
          if (is_free_q[ret_cell_i[l]]) begin
            $error("free list: cell %0d returned twice", ret_cell_i[l]);
          end
          is_free_q[ret_cell_i[l]] <= 1'b1;
        end
      end
    end
  end
`endif

endmodule
