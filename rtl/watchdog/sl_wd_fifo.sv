// =============================================================================
// sl_wd_fifo.sv: small first-in first-out queue in flops
// =============================================================================

`include "sl_assert.svh"

module sl_wd_fifo #(
    parameter type         T     = logic,
    parameter int unsigned Depth = 8
) (
    input  logic clk_i,
    input  logic rst_n_i,
    input  logic flush_i,
    input  logic push_i,
    input  T     data_i,
    output logic ready_o,
    input  logic pop_i,
    output logic valid_o,
    output T     data_o
);

  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  T                  store_q [Depth];
  logic [IndexW-1:0] head_q;
  logic [IndexW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic              push;
  logic              pop;

  assign push = push_i && ready_o;
  assign pop  = pop_i && valid_o;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= (tail_q == IndexW'(Depth - 1)) ? '0 : tail_q + IndexW'(1);
      end
      if (pop) begin
        head_q <= (head_q == IndexW'(Depth - 1)) ? '0 : head_q + IndexW'(1);
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      store_q[tail_q] <= data_i;
    end
  end

  assign ready_o = (count_q != CountW'(Depth));
  assign valid_o = (count_q != '0);
  assign data_o  = store_q[head_q];

  // Assertions
  `SL_ASSERT_NEVER(a_push_full, push_i && !ready_o && !flush_i, clk_i, rst_n_i)

endmodule
