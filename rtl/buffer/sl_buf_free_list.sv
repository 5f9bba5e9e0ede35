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

  // One-hot codes of the input stage: its count, the shift of a cycle and the
  // first free entry after the shift
  localparam int unsigned CountHotW = StageDepth + 1;
  localparam int unsigned ShiftHotW = SlotsPerWord + 1;
  localparam int unsigned BaseHotW = StageDepth - SlotsPerWord + 1;

  // Register copies of the stage terms, one for each group of input entries
  // and one for the stage decisions
  localparam int unsigned NumGroups = 4;
  localparam int unsigned GroupSize = StageDepth / NumGroups;
  localparam int unsigned NumCopies = NumGroups + 1;
  localparam int unsigned CtrlCopy = NumGroups;

  // Terms held for both values of the late pop, indexed by it
  localparam int unsigned NumPop = 2;

  // ===========================================================================
  // Stage terms
  // ===========================================================================

  // A count of four or more always shifts out a word, by the move or by the
  // write. A smaller count shifts out only on a move, and then whole.
  function automatic logic [ShiftHotW-1:0] shift_of(logic [CountHotW-1:0] count_hot,
                                                    logic move_now);
    logic [ShiftHotW-1:0] shift_hot;
    logic                 four;
    four         = |count_hot[CountHotW-1:SlotsPerWord];
    shift_hot    = '0;
    shift_hot[0] = !four && !move_now;
    for (int k = 1; k < SlotsPerWord; k++) begin
      shift_hot[k] = move_now && count_hot[k];
    end
    shift_hot[SlotsPerWord] = four;
    return shift_hot;
  endfunction

  function automatic logic [BaseHotW-1:0] base_of(logic [CountHotW-1:0] count_hot, logic move_now);
    logic [BaseHotW-1:0] base_hot;
    for (int j = 0; j < BaseHotW; j++) begin
      base_hot[j] = count_hot[j+SlotsPerWord];
      if (j < SlotsPerWord) begin
        base_hot[j] = base_hot[j] || (count_hot[j] && !move_now);
      end
    end
    base_hot[0] = base_hot[0] || (move_now && !(|count_hot[CountHotW-1:SlotsPerWord]));
    return base_hot;
  endfunction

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

  // Stage terms formed a cycle ahead. The copies are kept, as synthesis would
  // otherwise join the equal registers and drive every group of entries from
  // one net. They share the logic before them.
  logic                 word_zero_q;
  logic [   NumPop-1:0] refill_q;
  logic [   NumPop-1:0] move_q;
  (* keep *)logic [ShiftHotW-1:0] shift_q       [   NumCopies] [NumPop];
  (* keep *)logic [ BaseHotW-1:0] base_q        [   NumCopies] [NumPop];
  (* keep *)logic [NumGroups-1:0] pop_copy_q;

  logic                 init_active;
  logic                 pop_out;
  logic                 refill;
  logic                 issue_rd;
  logic                 move;
  logic                 write;
  logic [ShiftHotW-1:0] ctrl_shift;
  logic [ BaseHotW-1:0] ctrl_base;
  logic [StageCntW-1:0] move_n;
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

  // The compares of the counts are registered a cycle ahead for both values of
  // the late pop, and the pop of the previous cycle picks one.
  always_comb begin
    refill     = pop_q ? refill_q[1] : refill_q[0];
    move       = pop_q ? move_q[1] : move_q[0];
    ctrl_shift = pop_q ? shift_q[CtrlCopy][1] : shift_q[CtrlCopy][0];
    ctrl_base  = pop_q ? base_q[CtrlCopy][1] : base_q[CtrlCopy][0];
    issue_rd   = !word_zero_q && !rd_pend_q && refill;
    write      = !move && ctrl_shift[SlotsPerWord];
    move_n     = '0;
    for (int k = 1; k < ShiftHotW; k++) begin
      move_n |= ctrl_shift[k] ? StageCntW'(k) : '0;
    end
    land_n = rd_pend_q ? StageCntW'(SlotsPerWord) : (move ? move_n : '0);
    for (int k = 0; k < SlotsPerWord; k++) begin
      land_cell[k] = rd_pend_q ? ram_rdata[k*SlotW+:CellW] : in_q[k];
      ram_wdata[k*SlotW+:SlotW] = SlotW'(in_q[k]);
    end
    ret_n = 2'(ret_valid_i[0]) + 2'(ret_valid_i[1]);
  end

  // ===========================================================================
  // Stage terms of the next cycle
  // ===========================================================================

  logic [CountHotW-1:0] count_hot_d;
  logic                 word_zero_d;
  logic [   NumPop-1:0] refill_d;
  logic [   NumPop-1:0] move_d;
  logic [ShiftHotW-1:0] shift_d     [NumPop];
  logic [ BaseHotW-1:0] base_d      [NumPop];

  always_comb begin
    count_hot_d = CountHotW'(ctrl_base) << ret_n;
    if (write == issue_rd) begin
      word_zero_d = word_zero_q;
    end else if (issue_rd) begin
      word_zero_d = word_cnt_q == (WordAddrW + 1)'(1);
    end else begin
      word_zero_d = &word_cnt_q;
    end
    refill_d[0] = out_fill <= StageCntW'(RefillLevel);
    refill_d[1] = StageCntW'(out_fill - 1'b1) <= StageCntW'(RefillLevel);
    for (int p = 0; p < NumPop; p++) begin
      move_d[p]  = word_zero_d && !issue_rd && !count_hot_d[0] && refill_d[p];
      shift_d[p] = shift_of(count_hot_d, move_d[p]);
      base_d[p]  = base_of(count_hot_d, move_d[p]);
    end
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

  // Every group of entries takes its shift and landing selects from its own
  // register copy, to keep the fan-out of each select small.
  logic [     CellW-1:0] in_d       [StageDepth];
  logic [ ShiftHotW-1:0] group_shift[ NumGroups];
  logic [StageDepth-1:0] group_base [ NumGroups];
  logic [StageDepth-1:0] lane0_at   [ NumGroups];
  logic [StageDepth-1:0] lane1_at   [ NumGroups];

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      group_shift[g] = pop_copy_q[g] ? shift_q[g][1] : shift_q[g][0];
      group_base[g]  = StageDepth'(pop_copy_q[g] ? base_q[g][1] : base_q[g][0]);
      lane0_at[g]    = ret_valid_i[0] ? group_base[g] : '0;
      lane1_at[g]    = !ret_valid_i[1] ? '0 : (ret_valid_i[0] ? group_base[g] << 1 : group_base[g]);
    end
    for (int i = 0; i < StageDepth; i++) begin
      in_d[i] = '0;
      for (int k = 0; k < ShiftHotW; k++) begin
        logic [StageIdxW-1:0] from;
        from = StageIdxW'((i + k < StageDepth) ? i + k : i);
        in_d[i] |= group_shift[i/GroupSize][k] ? in_q[from] : '0;
      end
      if (lane0_at[i/GroupSize][i]) begin
        in_d[i] = ret_cell_i[0];
      end
      if (lane1_at[i/GroupSize][i]) begin
        in_d[i] = ret_cell_i[1];
      end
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

  // Reset values are those of an empty input stage, no word and no pop
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      word_zero_q <= 1'b1;
      refill_q    <= NumPop'(1);
      move_q      <= '0;
      pop_copy_q  <= '0;
      for (int c = 0; c < NumCopies; c++) begin
        for (int p = 0; p < NumPop; p++) begin
          shift_q[c][p] <= ShiftHotW'(1);
          base_q[c][p]  <= BaseHotW'(1);
        end
      end
    end else begin
      word_zero_q <= word_zero_d;
      refill_q    <= refill_d;
      move_q      <= move_d;
      pop_copy_q  <= {NumGroups{pop_out}};
      for (int c = 0; c < NumCopies; c++) begin
        shift_q[c] <= shift_d;
        base_q[c]  <= base_d;
      end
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
  // Binary count of the input stage and the stage terms it gives, as the
  // registered terms should hold them
  logic [StageCntW-1:0] in_cnt_q;
  logic [StageCntW-1:0] ref_shift   [NumPop];
  logic [StageCntW-1:0] ref_base    [NumPop];
  logic [   NumPop-1:0] ref_refill;
  logic [   NumPop-1:0] ref_move;
  logic                 terms_match;

  always_comb begin
    terms_match = (word_zero_q == (word_cnt_q == '0)) && (pop_copy_q == {NumGroups{pop_q}});
    for (int p = 0; p < NumPop; p++) begin
      ref_refill[p] = StageCntW'(out_cnt_q - StageCntW'(p)) <= StageCntW'(RefillLevel);
      ref_move[p]   = (word_cnt_q == '0) && !rd_pend_q && (in_cnt_q != '0) && ref_refill[p];
      if (in_cnt_q >= StageCntW'(SlotsPerWord)) begin
        ref_shift[p] = StageCntW'(SlotsPerWord);
      end else begin
        ref_shift[p] = ref_move[p] ? in_cnt_q : '0;
      end
      ref_base[p] = in_cnt_q - ref_shift[p];
      terms_match &= (refill_q[p] == ref_refill[p]) && (move_q[p] == ref_move[p]);
      for (int c = 0; c < NumCopies; c++) begin
        terms_match &= (shift_q[c][p] == ShiftHotW'(1) << ref_shift[p]) &&
            (base_q[c][p] == BaseHotW'(1) << ref_base[p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      in_cnt_q <= '0;
    end else begin
      in_cnt_q <= ref_base[pop_q] + StageCntW'(ret_n);
    end
  end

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
  `SL_ASSERT(a_terms_match, terms_match, clk_i, rst_n_i)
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
