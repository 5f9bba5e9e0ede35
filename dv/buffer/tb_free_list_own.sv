// =============================================================================
// tb_free_list_own.sv: ownership checker of the free cell list
// =============================================================================

// Keeps the set of cells that the user holds. A cell may be handed out only
// while nobody holds it, and the free count must equal the cells not held, so
// no return is lost and none counts twice.
module tb_free_list_own
  import sl_pkg::*;
  import sl_buf_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_n_i,
    input logic                   alloc_take_i,
    input logic [      CellW-1:0] alloc_cell_i,
    input logic [NumRetLanes-1:0] ret_valid_i,
    input logic [      CellW-1:0] ret_cell_i  [NumRetLanes],
    input logic [   CellCntW-1:0] free_count_i
);

  logic [NumCells-1:0] held_q;
  logic [CellCntW-1:0] held_count;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      held_q <= '0;
    end else begin
      for (int l = 0; l < NumRetLanes; l++) begin
        if (ret_valid_i[l]) begin
          held_q[ret_cell_i[l]] <= 1'b0;
        end
      end
      if (alloc_take_i) begin
        held_q[alloc_cell_i] <= 1'b1;
      end
    end
  end

  always_comb begin
    held_count = '0;
    for (int c = 0; c < NumCells; c++) begin
      held_count = held_count + CellCntW'(held_q[c]);
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n_i) begin
      if (alloc_take_i) begin
        assert (!held_q[alloc_cell_i]);
      end
      assert (free_count_i == CellCntW'(NumCells) - held_count);
    end
  end
`else
  AllocNotHeld :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) alloc_take_i |-> !held_q[alloc_cell_i])
  else $error("assertion AllocNotHeld failed for cell %0d", alloc_cell_i);

  FreeCountMatch :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      free_count_i == CellCntW'(NumCells) - held_count)
  else $error("assertion FreeCountMatch failed");
`endif

endmodule
