// =============================================================================
// sl_tx_stop_buf.sv: emergency-stop look-ahead and start threshold
// =============================================================================

`include "sl_assert.svh"

module sl_tx_stop_buf
  import sl_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_n_i,
    input  logic                          in_valid_i,
    input  sl_estop_word_t                in_i,
    output logic                          in_ready_o,
    input  logic           [FifoCntW-1:0] in_count_i,
    output logic                          head_valid_o,
    output sl_estop_word_t                head_o,
    input  logic                          head_ready_i,
    output logic                          start_ok_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned StartWords = 3;
  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CntW = PtrW + 1;
  localparam int unsigned SumW = FifoCntW + 1;

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic                       run_q;
  sl_estop_word_t             entry_q  [Depth];
  logic           [Depth-1:0] valid_q;
  logic           [ PtrW-1:0] wr_ptr_q;
  logic           [ PtrW-1:0] rd_ptr_q;
  logic           [ CntW-1:0] count_q;
  logic                       push;
  logic                       pop;

  // Nothing is taken in reset or the cycle it ends
  assign in_ready_o = run_q && in_valid_i && (count_q != CntW'(Depth));
  assign push = in_ready_o;
  assign pop = head_ready_i && head_valid_o;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      run_q    <= 1'b0;
      valid_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      run_q <= 1'b1;
      if (push) begin
        valid_q[wr_ptr_q] <= 1'b1;
        wr_ptr_q          <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        valid_q[rd_ptr_q] <= 1'b0;
        rd_ptr_q          <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CntW'(push) - CntW'(pop);
    end
  end

  // Words are held without reset, behind their valid bits
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[wr_ptr_q] <= in_i;
    end
  end

  assign head_valid_o = valid_q[rd_ptr_q];
  assign head_o = entry_q[rd_ptr_q];

  // ===========================================================================
  // Start threshold
  // ===========================================================================

  // A stop may start once three of its words are held here or in the
  // crossing, or once its end is held here. Every later word then arrives at
  // least two port cycles before it is read, which covers the spread of the
  // two crossings (one core and one port cycle) and the clock offset over the
  // longest stop. A short stop has no third word to wait for.
  logic            end_held;
  logic [SumW-1:0] words_held;

  always_comb begin
    end_held = 1'b0;
    for (int e = 0; e < Depth; e++) begin
      if (valid_q[e] && (entry_q[e].last || entry_q[e].bad)) begin
        end_held = 1'b1;
      end
    end
  end

  assign words_held = SumW'(count_q) + SumW'(in_count_i);
  assign start_ok_o = head_valid_o && head_o.first
                      && (end_held || (words_held >= SumW'(StartWords)));

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions' disable condition reads the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  `SL_ASSERT(a_count_valid, int'(count_q) == $countones(valid_q), clk_i, rst_n_i)
  `SL_ASSERT(a_push_ready, run_q && in_valid_i && !in_ready_o |-> count_q == CntW'(Depth), clk_i,
             rst_n_i)
  `SL_ASSERT(a_pop_valid, head_ready_i |-> head_valid_o, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_head_known, head_valid_o ? head_o : '0, clk_i, rst_n_i)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
