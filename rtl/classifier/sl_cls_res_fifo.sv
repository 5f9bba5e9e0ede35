// =============================================================================
// sl_cls_res_fifo.sv: lane result FIFO
// =============================================================================

`include "sl_assert.svh"

module sl_cls_res_fifo
  import sl_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input  logic        clk_i,
    input  logic        rst_n_i,
    input  logic        push_i,
    input  sl_cls_out_t data_i,
    input  logic        pop_i,
    output logic        valid_o,
    output sl_cls_out_t data_o,
    output logic        full_o
);

  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  // The storage is rounded up to a power of two, so that every index value
  // names an entry; the pointers never reach past Depth
  localparam int unsigned Places = 2 ** IndexW;

  sl_cls_out_t              store_q [Places];
  logic        [IndexW-1:0] head_q;
  logic        [IndexW-1:0] tail_q;
  logic        [CountW-1:0] count_q;

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= (tail_q == IndexW'(Depth - 1)) ? '0 : tail_q + IndexW'(1);
      end
      if (pop_i) begin
        head_q <= (head_q == IndexW'(Depth - 1)) ? '0 : head_q + IndexW'(1);
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      store_q[tail_q] <= data_i;
    end
  end

  assign valid_o = (count_q != '0);
  assign data_o  = store_q[head_q];
  assign full_o  = (count_q == CountW'(Depth));

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_NEVER(a_overflow, push_i && full_o, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_underflow, pop_i && !valid_o, clk_i, rst_n_i)

endmodule
