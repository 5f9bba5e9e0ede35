// =============================================================================
// tb_cdc_fifo_bind.sv: tracked-word checker on the asynchronous FIFO
// =============================================================================

bind sl_cdc_fifo tb_fifo_track #(
    .T    (T),
    .Depth(Depth)
) u_track (
    .wr_clk_i      (wr_clk_i),
    .wr_rst_n_i    (wr_rst_n_i),
    .wr_connected_i(wr_connected),
    .wr_push_i     (wr_push),
    .wr_data_i     (wr_data_i),
    .rd_clk_i      (rd_clk_i),
    .rd_rst_n_i    (rd_rst_n_i),
    .rd_connected_i(rd_connected),
    .rd_valid_i    (rd_valid_o),
    .rd_pop_i      (rd_pop),
    .rd_data_i     (rd_data_o)
);
