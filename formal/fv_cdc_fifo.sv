// =============================================================================
// fv_cdc_fifo.sv: formal harness of the asynchronous FIFO
// =============================================================================

// Both clocks are free inputs. Each side starts in reset and leaves it once,
// at a free edge of its own clock.
module fv_cdc_fifo (
    input logic       wr_clk_i,
    input logic       rd_clk_i,
    input logic       wr_release_i,
    input logic       rd_release_i,
    input logic       wr_valid_i,
    input logic [1:0] wr_data_i,
    input logic       rd_ready_i
);

  localparam int unsigned Depth = 4;

  typedef logic [1:0] data_t;

  logic                    wr_rst_n_q = 1'b0;
  logic                    rd_rst_n_q = 1'b0;
  logic                    wr_ready;
  logic                    wr_connected;
  logic                    rd_valid;
  data_t                   rd_data;
  logic                    rd_connected;
  logic  [$clog2(Depth):0] wr_free;
  logic  [$clog2(Depth):0] rd_count;

  always_ff @(posedge wr_clk_i) begin
    if (wr_release_i) begin
      wr_rst_n_q <= 1'b1;
    end
  end

  always_ff @(posedge rd_clk_i) begin
    if (rd_release_i) begin
      rd_rst_n_q <= 1'b1;
    end
  end

  sl_cdc_fifo #(
      .T    (data_t),
      .Depth(Depth)
  ) u_fifo (
      .wr_clk_i      (wr_clk_i),
      .wr_rst_n_i    (wr_rst_n_q),
      .wr_valid_i    (wr_valid_i),
      .wr_data_i     (wr_data_i),
      .wr_ready_o    (wr_ready),
      .wr_free_o     (wr_free),
      .wr_connected_o(wr_connected),
      .rd_clk_i      (rd_clk_i),
      .rd_rst_n_i    (rd_rst_n_q),
      .rd_valid_o    (rd_valid),
      .rd_data_o     (rd_data),
      .rd_ready_i    (rd_ready_i),
      .rd_count_o    (rd_count),
      .rd_connected_o(rd_connected)
  );

  tb_fifo_track #(
      .T    (data_t),
      .Depth(Depth)
  ) u_track (
      .wr_clk_i      (wr_clk_i),
      .wr_rst_n_i    (wr_rst_n_q),
      .wr_connected_i(wr_connected),
      .wr_push_i     (wr_valid_i && wr_ready),
      .wr_data_i     (wr_data_i),
      .rd_clk_i      (rd_clk_i),
      .rd_rst_n_i    (rd_rst_n_q),
      .rd_connected_i(rd_connected),
      .rd_valid_i    (rd_valid),
      .rd_pop_i      (rd_valid && rd_ready_i),
      .rd_data_i     (rd_data)
  );

  // The tracked word reaches the head within the depth of the check
  always_comb begin
    cover (u_track.head_tracked);
  end

endmodule
