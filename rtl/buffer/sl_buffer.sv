// =============================================================================
// sl_buffer.sv: shared cell buffer manager
// =============================================================================

module sl_buffer
  import sl_pkg::*;
  import sl_buf_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_n_i,
    input  logic           [NumPorts-1:0] port_up_i,
    // ingress cells
    input  logic           [NumPorts-1:0] cell_valid_i,
    input  sl_rx_cell_t                   cell_i          [NumPorts],
    output logic           [NumPorts-1:0] cell_ready_o,
    // completed frames
    output logic                          done_valid_o,
    output sl_frame_done_t                done_o,
    input  logic                          done_ready_i,
    // reference count set at enqueue
    input  logic                          refset_valid_i,
    input  logic           [   CellW-1:0] refset_head_i,
    input  logic           [     PortW:0] refset_count_i,
    // frames given back by the queue manager
    input  logic                          free_valid_i,
    input  sl_free_req_t                  free_i,
    output logic                          free_ready_o,
    // reader starts
    input  logic           [NumPorts-1:0] rd_start_valid_i,
    input  sl_rd_start_t                  rd_start_i      [NumPorts],
    output logic           [  NumCtx-1:0] rd_idle_o,
    output logic                          rd_done_valid_o,
    output sl_rd_done_t                   rd_done_o,
    // egress cells
    output logic           [  NumCtx-1:0] eg_valid_o,
    output sl_tx_cell_t                   eg_cell_o       [  NumCtx],
    input  logic           [  NumCtx-1:0] eg_ready_i,
    input  logic           [FifoCntW-1:0] eg_free_i       [  NumCtx],
    input  logic           [  NumCtx-1:0] eg_want_i,
    output logic           [CellCntW-1:0] free_count_o
);

  `include "sl_assert.svh"

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  logic                                 alloc_valid;
  logic              [       CellW-1:0] alloc_cell;
  logic                                 alloc_take;
  logic                                 free_empty;
  logic              [ NumRetLanes-1:0] ret_valid;
  logic              [       CellW-1:0] ret_cell       [ NumRetLanes];
  logic              [ NumRetLanes-1:0] walk_ret_valid;
  logic              [       CellW-1:0] walk_ret_cell  [ NumRetLanes];
  logic              [             1:0] walk_ret_room;
  logic                                 rd_ret_valid;
  logic              [       CellW-1:0] rd_ret_cell;

  sl_buf_rd_req_t                       rd_req;
  sl_buf_rd_resp_t                      rd_resp;
  sl_buf_wr_req_t                       wr_req;
  sl_buf_walk_req_t                     walk_req       [NumWalkPorts];
  logic              [NumWalkPorts-1:0] walk_grant;
  sl_buf_walk_resp_t                    walk_resp      [NumWalkPorts];

  logic              [   NumRelSrc-1:0] rel_valid;
  sl_buf_rel_t                          rel            [   NumRelSrc];
  logic              [   NumRelSrc-1:0] rel_ready;
  logic              [   NumDecSrc-1:0] dec_valid;
  sl_buf_rel_t                          dec            [   NumDecSrc];
  logic                                 dec_ready;

  // ===========================================================================
  // Frames given back
  // ===========================================================================

  // A multicast frame given back is one flushed destination, so it only
  // decrements the count. A unicast frame goes to the walker.
  assign dec_valid[DecFree]  = free_valid_i && free_i.multicast;
  assign dec[DecFree].head   = free_i.head;
  assign dec[DecFree].ncells = free_i.ncells;
  assign rel_valid[RelFree]  = free_valid_i && !free_i.multicast;
  assign rel[RelFree].head   = free_i.head;
  assign rel[RelFree].ncells = free_i.ncells;
  assign free_ready_o        = free_i.multicast ? dec_ready : rel_ready[RelFree];

  // ===========================================================================
  // Returns to the free list
  // ===========================================================================

  // Cells freed by the readers take the first lane, the walker fills the rest.
  assign walk_ret_room       = rd_ret_valid ? 2'd1 : 2'd2;

  always_comb begin
    if (rd_ret_valid) begin
      ret_valid[0] = 1'b1;
      ret_cell[0]  = rd_ret_cell;
      ret_valid[1] = walk_ret_valid[0];
      ret_cell[1]  = walk_ret_cell[0];
    end else begin
      ret_valid = walk_ret_valid;
      ret_cell  = walk_ret_cell;
    end
  end

  // ===========================================================================
  // Units
  // ===========================================================================

  sl_buf_free_list u_free_list (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .alloc_valid_o(alloc_valid),
      .alloc_cell_o (alloc_cell),
      .alloc_take_i (alloc_take),
      .ret_valid_i  (ret_valid),
      .ret_cell_i   (ret_cell),
      .free_count_o (free_count_o),
      .free_empty_o (free_empty)
  );

  sl_buf_writer u_writer (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .port_up_i      (port_up_i),
      .cell_valid_i   (cell_valid_i),
      .cell_i         (cell_i),
      .cell_ready_o   (cell_ready_o),
      .rd_busy_valid_i(rd_req.valid),
      .rd_busy_bank_i (bank_of(rd_req.index)),
      .alloc_valid_i  (alloc_valid),
      .alloc_cell_i   (alloc_cell),
      .alloc_take_o   (alloc_take),
      .free_empty_i   (free_empty),
      .wr_req_o       (wr_req),
      .done_valid_o   (done_valid_o),
      .done_o         (done_o),
      .done_ready_i   (done_ready_i),
      .rel_valid_o    (rel_valid[RelWriter]),
      .rel_o          (rel[RelWriter]),
      .rel_ready_i    (rel_ready[RelWriter])
  );

  sl_buf_reader u_reader (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .port_up_i       (port_up_i),
      .rd_start_valid_i(rd_start_valid_i),
      .rd_start_i      (rd_start_i),
      .rd_idle_o       (rd_idle_o),
      .rd_done_valid_o (rd_done_valid_o),
      .rd_done_o       (rd_done_o),
      .rd_req_o        (rd_req),
      .rd_resp_i       (rd_resp),
      .eg_valid_o      (eg_valid_o),
      .eg_cell_o       (eg_cell_o),
      .eg_ready_i      (eg_ready_i),
      .eg_free_i       (eg_free_i),
      .eg_want_i       (eg_want_i),
      .ret_valid_o     (rd_ret_valid),
      .ret_cell_o      (rd_ret_cell),
      .rel_valid_o     (rel_valid[RelReader]),
      .rel_o           (rel[RelReader]),
      .rel_ready_i     (rel_ready[RelReader]),
      .dec_valid_o     (dec_valid[DecReader]),
      .dec_o           (dec[DecReader]),
      .dec_ready_i     (dec_ready)
  );

  sl_buf_refcount u_refcount (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .set_valid_i (refset_valid_i),
      .set_head_i  (refset_head_i),
      .set_count_i (refset_count_i),
      .dec_valid_i (dec_valid),
      .dec_i       (dec),
      .dec_ready_o (dec_ready),
      .zero_valid_o(rel_valid[RelZero]),
      .zero_o      (rel[RelZero]),
      .zero_ready_i(rel_ready[RelZero])
  );

  sl_buf_walker u_walker (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .rel_valid_i (rel_valid),
      .rel_i       (rel),
      .rel_ready_o (rel_ready),
      .walk_req_o  (walk_req),
      .walk_grant_i(walk_grant),
      .walk_resp_i (walk_resp),
      .ret_room_i  (walk_ret_room),
      .ret_valid_o (walk_ret_valid),
      .ret_cell_o  (walk_ret_cell)
  );

  sl_buf_banks u_banks (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .rd_req_i    (rd_req),
      .wr_req_i    (wr_req),
      .walk_req_i  (walk_req),
      .walk_grant_o(walk_grant),
      .rd_resp_o   (rd_resp),
      .walk_resp_o (walk_resp)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  `SL_ASSERT_HANDSHAKE(a_free_hs, free_valid_i, free_ready_o, free_i, clk_i, rst_n_i)
  `SL_ASSERT_HANDSHAKE(a_done_hs, done_valid_o, done_ready_i, done_o, clk_i, rst_n_i)
  `SL_ASSERT(a_free_count, free_count_o <= CellCntW'(NumCells), clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_free_valid_known, free_valid_i, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_cell_valid_known, cell_valid_i, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_done_valid_known, done_valid_o, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_eg_valid_known, eg_valid_o, clk_i, rst_n_i)
`endif

endmodule
