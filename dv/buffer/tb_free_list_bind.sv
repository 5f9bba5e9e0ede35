// =============================================================================
// tb_free_list_bind.sv: ownership checker on the free cell list
// =============================================================================

bind sl_buf_free_list tb_free_list_own u_own (
    .clk_i       (clk_i),
    .rst_n_i     (rst_n_i),
    .alloc_take_i(alloc_take_i),
    .alloc_cell_i(alloc_cell_o),
    .ret_valid_i (ret_valid_i),
    .ret_cell_i  (ret_cell_i),
    .free_count_i(free_count_o)
);
