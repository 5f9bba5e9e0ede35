// =============================================================================
// tb_res_fifo_bind.sv: tracked-word checker on the lane result FIFOs
// =============================================================================

bind sl_cls_res_fifo tb_fifo_track #(
    .T    (sl_pkg::sl_cls_out_t),
    .Depth(Depth)
) u_track (
    .wr_clk_i      (clk_i),
    .wr_rst_n_i    (rst_n_i),
    .wr_connected_i(1'b1),
    .wr_push_i     (push_i),
    .wr_data_i     (data_i),
    .rd_clk_i      (clk_i),
    .rd_rst_n_i    (rst_n_i),
    .rd_connected_i(1'b1),
    .rd_valid_i    (valid_o),
    .rd_pop_i      (pop_i),
    .rd_data_i     (data_o)
);
