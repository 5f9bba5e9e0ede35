// =============================================================================
// fv_res_fifo.sv: formal harness of the lane result FIFO
// =============================================================================

// The lookup pushes only when the FIFO is not full and pops only a valid head
module fv_res_fifo
  import sl_pkg::*;
(
    input logic        clk_i,
    input logic        release_i,
    input logic        push_i,
    input sl_cls_out_t data_i,
    input logic        pop_i
);

  localparam int unsigned Depth = 4;

  logic        rst_n_q = 1'b0;
  logic        valid;
  sl_cls_out_t data;
  logic        full;

  always_ff @(posedge clk_i) begin
    if (release_i) begin
      rst_n_q <= 1'b1;
    end
  end

  always_comb begin
    assume (!(push_i && full));
    assume (!(pop_i && !valid));
  end

  sl_cls_res_fifo #(
      .Depth(Depth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_q),
      .push_i (push_i),
      .data_i (data_i),
      .pop_i  (pop_i),
      .valid_o(valid),
      .data_o (data),
      .full_o (full)
  );

  tb_fifo_track #(
      .T    (sl_cls_out_t),
      .Depth(Depth)
  ) u_track (
      .wr_clk_i      (clk_i),
      .wr_rst_n_i    (rst_n_q),
      .wr_connected_i(1'b1),
      .wr_push_i     (push_i),
      .wr_data_i     (data_i),
      .rd_clk_i      (clk_i),
      .rd_rst_n_i    (rst_n_q),
      .rd_connected_i(1'b1),
      .rd_valid_i    (valid),
      .rd_pop_i      (pop_i),
      .rd_data_i     (data)
  );

  // ===========================================================================
  // Induction helpers
  // ===========================================================================

  // The pointers and count follow the checker's counts, and a recorded word
  // that has not left sits in the slot of its count
  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth) + 3;

  logic [CountW-1:0] level;
  logic [CountW-1:0] track_ahead;

  assign level       = u_track.wr_count_q - u_track.rd_count_q;
  assign track_ahead = u_track.track_index - u_track.rd_count_q;

  always_comb begin
    if (rst_n_q) begin
      assert (u_fifo.count_q == ($clog2(Depth + 1))'(level));
      assert (level <= CountW'(Depth));
      assert (u_fifo.head_q == u_track.rd_count_q[IndexW-1:0]);
      assert (u_fifo.tail_q == u_track.wr_count_q[IndexW-1:0]);
      if (u_track.recorded_q && (track_ahead < level)) begin
        assert (u_fifo.store_q[u_track.track_index[IndexW-1:0]] == u_track.track_data_q);
      end
    end
  end

endmodule
