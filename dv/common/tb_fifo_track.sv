// =============================================================================
// tb_fifo_track.sv: tracked-word checker of a FIFO
// =============================================================================

// One pushed word is recorded by its push count, and the pop of the same
// count must return it. The counts restart with the pointers whenever a side
// is not connected, and a recorded word is forgotten when either side drops.
// The formal harness holds the tracked count constant and leaves it free, so
// the proof covers every count. In simulation the checker re-arms on the next
// push after each check, and bind puts it on every instance.
module tb_fifo_track #(
    parameter type T = logic,
    parameter int unsigned Depth = 8
) (
    input logic wr_clk_i,
    input logic wr_rst_n_i,
    input logic wr_connected_i,
    input logic wr_push_i,
    input T     wr_data_i,
    input logic rd_clk_i,
    input logic rd_rst_n_i,
    input logic rd_connected_i,
    input logic rd_valid_i,
    input logic rd_pop_i,
    input T     rd_data_i
);

  localparam int unsigned CountW = $clog2(Depth) + 3;

  typedef logic [CountW-1:0] count_t;

  // ===========================================================================
  // Push and pop counts
  // ===========================================================================

  count_t wr_count_q;
  count_t rd_count_q;

  always_ff @(posedge wr_clk_i or negedge wr_rst_n_i) begin
    if (!wr_rst_n_i) begin
      wr_count_q <= '0;
    end else if (!wr_connected_i) begin
      wr_count_q <= '0;
    end else if (wr_push_i) begin
      wr_count_q <= wr_count_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_n_i) begin
    if (!rd_rst_n_i) begin
      rd_count_q <= '0;
    end else if (!rd_connected_i) begin
      rd_count_q <= '0;
    end else if (rd_pop_i) begin
      rd_count_q <= rd_count_q + 1'b1;
    end
  end

  // ===========================================================================
  // Tracked word
  // ===========================================================================

  count_t track_index;
  T       track_data_q;
  logic   recorded_q;
  logic   both_connected;
  logic   record;
  logic   head_tracked;

  assign both_connected = wr_connected_i && rd_connected_i;
  assign record = wr_push_i && both_connected && (wr_count_q == track_index);
  assign head_tracked = rd_valid_i && recorded_q && both_connected && (rd_count_q == track_index);

`ifdef FORMAL
  // Any count, chosen once: a register that only holds its start value
  count_t track_index_q;

  always_ff @(posedge wr_clk_i) begin
    track_index_q <= track_index_q;
  end

  assign track_index = track_index_q;
`else
  count_t track_index_q;

  always_ff @(posedge wr_clk_i or negedge wr_rst_n_i) begin
    if (!wr_rst_n_i) begin
      track_index_q <= '0;
    end else if (!recorded_q && !record) begin
      track_index_q <= wr_count_q + count_t'(wr_push_i);
    end
  end

  assign track_index = track_index_q;
`endif

  always_ff @(posedge wr_clk_i or negedge wr_rst_n_i) begin
    if (!wr_rst_n_i) begin
      recorded_q <= 1'b0;
    end else if (!both_connected) begin
      recorded_q <= 1'b0;
    end else if (record) begin
      recorded_q <= 1'b1;
`ifndef FORMAL
    end else if (recorded_q && (rd_count_q - track_index) < count_t'(Depth + 1) &&
                 (rd_count_q != track_index)) begin
      recorded_q <= 1'b0;
`endif
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (record) begin
      track_data_q <= wr_data_i;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The tracked word reaches the head at its own count, so no word is lost,
  // duplicated or reordered, and pops never pass pushes nor trail them by
  // more than the depth
`ifdef FORMAL
  always_comb begin
    if (head_tracked) begin
      assert (rd_data_i == track_data_q);
    end
    if (both_connected) begin
      assert ((wr_count_q - rd_count_q) <= count_t'(Depth));
    end
  end
`else
  TrackedInOrder :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_n_i || !wr_rst_n_i)
      head_tracked |-> rd_data_i == track_data_q)
  else $error("assertion TrackedInOrder failed");

  LevelInRange :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_n_i || !wr_rst_n_i)
      both_connected |-> (wr_count_q - rd_count_q) <= count_t'(Depth))
  else $error("assertion LevelInRange failed");
`endif

endmodule
