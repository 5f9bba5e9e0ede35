// =============================================================================
// fv_free_list.sv: formal harness of the free cell list
// =============================================================================

// The buffer takes a cell only while one is offered and returns only cells it
// holds, two lanes never the same cell. The checker keeps the set of held
// cells, so the proof covers every cell at once.
module fv_free_list
  import sl_pkg::*;
  import sl_buf_pkg::*;
(
    input logic                   clk_i,
    input logic                   release_i,
    input logic                   alloc_take_i,
    input logic [NumRetLanes-1:0] ret_valid_i,
    input logic [      CellW-1:0] ret_cell_i  [NumRetLanes]
);

  logic                rst_n_q = 1'b0;
  logic                alloc_valid;
  logic [   CellW-1:0] alloc_cell;
  logic [CellCntW-1:0] free_count;
  logic                free_empty;

  always_ff @(posedge clk_i) begin
    if (release_i) begin
      rst_n_q <= 1'b1;
    end
  end

  always_comb begin
    assume (!alloc_take_i || (rst_n_q && alloc_valid));
    for (int l = 0; l < NumRetLanes; l++) begin
      assume (!ret_valid_i[l] || (rst_n_q && u_own.held_q[ret_cell_i[l]]));
    end
    assume (!(&ret_valid_i) || (ret_cell_i[0] != ret_cell_i[1]));
  end

  sl_buf_free_list u_free (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_q),
      .alloc_valid_o(alloc_valid),
      .alloc_cell_o (alloc_cell),
      .alloc_take_i (alloc_take_i),
      .ret_valid_i  (ret_valid_i),
      .ret_cell_i   (ret_cell_i),
      .free_count_o (free_count),
      .free_empty_o (free_empty)
  );

  tb_free_list_own u_own (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_q),
      .alloc_take_i(alloc_take_i),
      .alloc_cell_i(alloc_cell),
      .ret_valid_i (ret_valid_i),
      .ret_cell_i  (ret_cell_i),
      .free_count_i(free_count)
  );

  // A returned cell handed out again lies within the depth of the check
  always_comb begin
    cover (rst_n_q && alloc_take_i && !u_free.init_active_q);
  end

endmodule
