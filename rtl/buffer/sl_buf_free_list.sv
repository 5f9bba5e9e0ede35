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
    output logic [   CellCntW-1:0] free_count_o,
    output logic                   free_empty_o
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
  localparam int unsigned StageIdxW = $clog2(StageDepth);

  // Refill the output stage once it holds at most this many cells, so that a
  // full word always fits when it lands.
  localparam int unsigned RefillLevel = StageDepth - SlotsPerWord;

  // ===========================================================================
  // State
  // ===========================================================================

  logic [ CellCntW-1:0] init_q;
  logic                 init_take_q;
  logic                 init_active_q;
  logic [ CellCntW-1:0] init_next;
  logic [ CellCntW-1:0] free_cnt_q;
  logic                 take_q;
  logic [ CellCntW-1:0] free_count;
  logic [ CellCntW-1:0] free_cnt_d;
  logic                 cnt_zero_q;
  logic                 cnt_one_q;
  logic [    CellW-1:0] in_q          [  StageDepth];
  logic [StageCntW-1:0] in_cnt_q;
  logic [    CellW-1:0] out_q         [  StageDepth];
  logic [StageCntW-1:0] out_cnt_q;
  logic                 pop_q;
  logic [StageCntW-1:0] out_count;
  logic [StageCntW-1:0] out_fill;
  logic                 alloc_valid_q;
  logic [StageIdxW-1:0] out_head_q;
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
  logic [    CellW-1:0] land_cell     [SlotsPerWord];
  logic [    WordW-1:0] ram_rdata;
  logic [    WordW-1:0] ram_wdata;
  logic [          1:0] ret_n;

  // ===========================================================================
  // Allocation port
  // ===========================================================================

  // Cells that were never handed out come from a counter, so no sweep over the
  // RAM is needed after reset. The counter adds the registered take of the
  // previous cycle and its end is flagged a cycle ahead, because the take
  // arrives too late for the increment.
  assign init_next     = init_q + CellCntW'(init_take_q);
  assign init_active   = init_active_q;
  assign alloc_valid_o = alloc_valid_q;
  assign alloc_cell_o  = init_active ? init_next[CellW-1:0] : out_q[out_head_q];
  assign pop_out       = alloc_take_i && !init_active;

  // ===========================================================================
  // Free count
  // ===========================================================================

  // The register lags the allocation by one cycle and the count is completed
  // from the registered take, because the take arrives too late in the cycle
  // for the adder. The empty flag comes from compares made a cycle ahead.
  assign free_count    = free_cnt_q - CellCntW'(take_q);
  assign free_cnt_d    = free_count + CellCntW'(ret_n);
  assign free_count_o  = free_count;
  assign free_empty_o  = take_q ? cnt_one_q : cnt_zero_q;

  // ===========================================================================
  // Stage decisions
  // ===========================================================================

  always_comb begin
    issue_rd = (word_cnt_q != '0) && !rd_pend_q && (out_count <= StageCntW'(RefillLevel));
    move = (word_cnt_q == '0) && !rd_pend_q && (in_cnt_q != '0) &&
        (out_count <= StageCntW'(RefillLevel));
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
      if (i + int'(in_shift_n) < StageDepth) begin
        in_d[i] = in_q[i+int'(in_shift_n)];
      end
    end
    if (ret_valid_i[0]) begin
      in_d[in_base[StageCntW-2:0]] = ret_cell_i[0];
    end
    if (ret_valid_i[1]) begin
      in_d[in_base[StageCntW-2:0]+(StageCntW-1)'(ret_valid_i[0])] = ret_cell_i[1];
    end
  end

  // ===========================================================================
  // Output stage
  // ===========================================================================

  // The output stage is a ring, so an allocation only steps the head and a
  // landing word goes behind the cells held at the start of the cycle. Its
  // count register and the valid flag are formed ahead of the late take, the
  // count by leaving the take to the next cycle.
  assign out_count = out_cnt_q - StageCntW'(pop_q);
  assign out_fill  = out_count + land_n;

  logic [    CellW-1:0] out_d    [StageDepth];
  logic [StageIdxW-1:0] out_tail;

  always_comb begin
    out_tail = out_head_q + out_count[StageIdxW-1:0];
    out_d    = out_q;
    for (int k = 0; k < SlotsPerWord; k++) begin
      if (StageCntW'(k) < land_n) begin
        out_d[out_tail+StageIdxW'(k)] = land_cell[k];
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      init_q        <= '0;
      init_take_q   <= 1'b0;
      init_active_q <= 1'b1;
      free_cnt_q    <= CellCntW'(NumCells);
      take_q        <= 1'b0;
      cnt_zero_q    <= 1'b0;
      cnt_one_q     <= 1'b0;
      in_cnt_q      <= '0;
      out_cnt_q     <= '0;
      pop_q         <= 1'b0;
      alloc_valid_q <= 1'b1;
      out_head_q    <= '0;
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      word_cnt_q    <= '0;
      rd_pend_q     <= 1'b0;
    end else begin
      init_q      <= init_next;
      init_take_q <= alloc_take_i && init_active;
      free_cnt_q  <= free_cnt_d;
      take_q      <= alloc_take_i;
      cnt_zero_q  <= free_cnt_d == '0;
      cnt_one_q   <= free_cnt_d == CellCntW'(1);
      in_cnt_q    <= in_base + StageCntW'(ret_n);
      out_cnt_q   <= out_fill;
      pop_q       <= pop_out;
      word_cnt_q  <= word_cnt_q + (WordAddrW + 1)'(write) - (WordAddrW + 1)'(issue_rd);
      rd_pend_q   <= issue_rd;
      if (alloc_take_i && init_next == CellCntW'(NumCells - 1)) begin
        init_active_q <= 1'b0;
      end
      if (pop_out) begin
        out_head_q <= out_head_q + 1'b1;
      end
      if (write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (issue_rd) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      alloc_valid_q <= (init_active && !(alloc_take_i && init_next == CellCntW'(NumCells - 1))) ||
          out_fill > StageCntW'(1) || (out_fill == StageCntW'(1) && !pop_out);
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
  assign held = (CellCntW + 2)'(CellCntW'(NumCells) - init_next) + (CellCntW + 2)'(in_cnt_q) +
      (CellCntW + 2)'(out_count) + (CellCntW + 2)'({word_cnt_q, 2'b00}) +
      (CellCntW + 2)'(rd_pend_q ? SlotsPerWord : 0);

  `SL_ASSERT(a_alloc_valid, alloc_take_i |-> alloc_valid_o, clk_i, rst_n_i)
  `SL_ASSERT(a_init_active, init_active_q == !init_next[CellW], clk_i, rst_n_i)
  `SL_ASSERT(a_count_bound, free_count <= CellCntW'(NumCells), clk_i, rst_n_i)
  `SL_ASSERT(a_count_match, held == (CellCntW + 2)'(free_count), clk_i, rst_n_i)
  `SL_ASSERT(a_empty_match, free_empty_o == (free_count == '0), clk_i, rst_n_i)
  `SL_ASSERT(a_in_bound, in_cnt_q <= StageCntW'(StageDepth), clk_i, rst_n_i)
  `SL_ASSERT(a_out_bound, out_count <= StageCntW'(StageDepth), clk_i, rst_n_i)
  `SL_ASSERT(a_valid_match, alloc_valid_q == (init_active_q || out_count != '0), clk_i, rst_n_i)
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
        if (!is_free_q[alloc_cell_o]) begin
          $error("free list: cell %0d handed out twice", alloc_cell_o);
        end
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
