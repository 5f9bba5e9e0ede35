// =============================================================================
// sl_cdc_fifo.sv: asynchronous FIFO with independent resets
// =============================================================================

module sl_cdc_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 8
) (
    input  logic                   wr_clk_i,
    input  logic                   wr_rst_n_i,
    input  logic                   wr_valid_i,
    input  T                       wr_data_i,
    output logic                   wr_ready_o,
    output logic [$clog2(Depth):0] wr_free_o,
    output logic                   wr_connected_o,
    input  logic                   rd_clk_i,
    input  logic                   rd_rst_n_i,
    output logic                   rd_valid_o,
    output T                       rd_data_o,
    input  logic                   rd_ready_i,
    output logic [$clog2(Depth):0] rd_count_o,
    output logic                   rd_connected_o
);

  `include "sl_assert.svh"

  // ===========================================================================
  // Parameters and helpers
  // ===========================================================================

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned PtrW = AddrW + 1;

  // A pointer synchronizer has one stage more than the link synchronizer, so a
  // side always sees the link drop no later than the pointer jump of a reset.
  // The link hold stages make the rising link slower than the pointer
  // synchronizer, so a side connects only once the flushed pointer has settled.
  localparam int unsigned LinkStages = 2;
  localparam int unsigned PtrStages = LinkStages + 1;
  localparam int unsigned LinkHoldStages = 2;

  typedef logic [PtrW-1:0] ptr_t;

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic ptr_t gray_to_bin(ptr_t gray);
    ptr_t bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int bit_idx = int'(PtrW) - 2; bit_idx >= 0; bit_idx--) begin
      bin[bit_idx] = bin[bit_idx+1] ^ gray[bit_idx];
    end
    return bin;
  endfunction

  if ((Depth < 4) || ((Depth & (Depth - 1)) != 0)) begin : g_depth_check
    $error("sl_cdc_fifo depth must be a power of two of at least 4");
  end

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic wr_link_q;
  logic wr_connected;
  ptr_t wr_ptr_q;
  ptr_t wr_gray_q;
  ptr_t wr_rd_gray;
  ptr_t wr_rd_ptr;
  ptr_t wr_used;
  logic wr_full;
  logic wr_push;

  logic rd_link_q;
  logic rd_connected;
  ptr_t rd_ptr_q;
  ptr_t rd_gray_q;
  ptr_t rd_wr_gray;
  ptr_t rd_wr_ptr;
  ptr_t rd_used;
  logic rd_empty;
  logic rd_pop;

  T     mem_q        [Depth];

  // ===========================================================================
  // Link handshake
  // ===========================================================================

  // Each side owns a link flag that a reset of either side clears at once. The
  // flag is set again only after its own side has seen it low, which is when
  // that side has flushed its pointers. Logic outside the flags sees the other
  // side's reset only through synchronizers.

  // Write side link
  sl_cdc_link #(
      .Stages    (LinkStages),
      .HoldStages(LinkHoldStages)
  ) u_wr_link (
      .clk_i       (wr_clk_i),
      .rst_n_i     (wr_rst_n_i),
      .peer_rst_n_i(rd_rst_n_i),
      .peer_link_i (rd_link_q),
      .link_o      (wr_link_q),
      .connected_o (wr_connected)
  );

  // Read side link
  sl_cdc_link #(
      .Stages    (LinkStages),
      .HoldStages(LinkHoldStages)
  ) u_rd_link (
      .clk_i       (rd_clk_i),
      .rst_n_i     (rd_rst_n_i),
      .peer_rst_n_i(wr_rst_n_i),
      .peer_link_i (wr_link_q),
      .link_o      (rd_link_q),
      .connected_o (rd_connected)
  );

  // ===========================================================================
  // Write side
  // ===========================================================================

  for (genvar bit_idx = 0; bit_idx < PtrW; bit_idx++) begin : g_wr_rd_sync
    sl_sync #(
        .Stages(PtrStages)
    ) u_sync (
        .clk_i  (wr_clk_i),
        .rst_n_i(wr_rst_n_i),
        .d_i    (rd_gray_q[bit_idx]),
        .q_o    (wr_rd_gray[bit_idx])
    );
  end

  assign wr_rd_ptr = gray_to_bin(wr_rd_gray);
  assign wr_used = wr_ptr_q - wr_rd_ptr;
  assign wr_full = (wr_used >= ptr_t'(Depth));
  assign wr_ready_o = wr_connected & ~wr_full;
  assign wr_push = wr_valid_i & wr_ready_o;
  assign wr_free_o = wr_ready_o ? (ptr_t'(Depth) - wr_used) : '0;
  assign wr_connected_o = wr_connected;

  always_ff @(posedge wr_clk_i or negedge wr_rst_n_i) begin
    if (!wr_rst_n_i) begin
      wr_ptr_q  <= '0;
      wr_gray_q <= '0;
    end else if (!wr_connected) begin
      wr_ptr_q  <= '0;
      wr_gray_q <= '0;
    end else if (wr_push) begin
      wr_ptr_q  <= wr_ptr_q + 1'b1;
      wr_gray_q <= bin_to_gray(wr_ptr_q + 1'b1);
    end
  end

  // Storage, not reset
  always_ff @(posedge wr_clk_i) begin
    if (wr_push) begin
      mem_q[wr_ptr_q[AddrW-1:0]] <= wr_data_i;
    end
  end

  // ===========================================================================
  // Read side
  // ===========================================================================

  for (genvar bit_idx = 0; bit_idx < PtrW; bit_idx++) begin : g_rd_wr_sync
    sl_sync #(
        .Stages(PtrStages)
    ) u_sync (
        .clk_i  (rd_clk_i),
        .rst_n_i(rd_rst_n_i),
        .d_i    (wr_gray_q[bit_idx]),
        .q_o    (rd_wr_gray[bit_idx])
    );
  end

  assign rd_wr_ptr = gray_to_bin(rd_wr_gray);
  assign rd_used = rd_wr_ptr - rd_ptr_q;
  assign rd_empty = (rd_used == '0);
  assign rd_valid_o = rd_connected & ~rd_empty;
  assign rd_pop = rd_valid_o & rd_ready_i;
  assign rd_count_o = rd_connected ? rd_used : '0;
  assign rd_connected_o = rd_connected;
  assign rd_data_o = mem_q[rd_ptr_q[AddrW-1:0]];

  always_ff @(posedge rd_clk_i or negedge rd_rst_n_i) begin
    if (!rd_rst_n_i) begin
      rd_ptr_q  <= '0;
      rd_gray_q <= '0;
    end else if (!rd_connected) begin
      rd_ptr_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_pop) begin
      rd_ptr_q  <= rd_ptr_q + 1'b1;
      rd_gray_q <= bin_to_gray(rd_ptr_q + 1'b1);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Write side
  `SL_ASSERT_KNOWN(WrValidKnown, wr_valid_i, wr_clk_i, wr_rst_n_i)
  `SL_ASSERT_KNOWN(WrReadyKnown, wr_ready_o, wr_clk_i, wr_rst_n_i)
  `SL_ASSERT_KNOWN(WrFreeKnown, wr_free_o, wr_clk_i, wr_rst_n_i)
  `SL_ASSERT_KNOWN(WrConnectedKnown, wr_connected_o, wr_clk_i, wr_rst_n_i)
  `SL_ASSERT_NEVER(WrPushFull, wr_push && wr_full, wr_clk_i, wr_rst_n_i)
  `SL_ASSERT_NEVER(WrUsedRange, wr_connected && (wr_used > ptr_t'(Depth)), wr_clk_i, wr_rst_n_i)
  `SL_ASSERT(WrGrayStep, wr_connected |=> $onehot0(wr_gray_q ^ $past(wr_gray_q)), wr_clk_i,
             wr_rst_n_i)
  `SL_ASSERT(WrGrayMatch, wr_gray_q == bin_to_gray(wr_ptr_q), wr_clk_i, wr_rst_n_i)

  // Read side
  `SL_ASSERT_KNOWN(RdReadyKnown, rd_ready_i, rd_clk_i, rd_rst_n_i)
  `SL_ASSERT_KNOWN(RdValidKnown, rd_valid_o, rd_clk_i, rd_rst_n_i)
  `SL_ASSERT_KNOWN(RdCountKnown, rd_count_o, rd_clk_i, rd_rst_n_i)
  `SL_ASSERT_KNOWN(RdConnectedKnown, rd_connected_o, rd_clk_i, rd_rst_n_i)
  `SL_ASSERT_NEVER(RdPopEmpty, rd_pop && rd_empty, rd_clk_i, rd_rst_n_i)
  `SL_ASSERT_NEVER(RdUsedRange, rd_connected && (rd_used > ptr_t'(Depth)), rd_clk_i, rd_rst_n_i)
  `SL_ASSERT(RdGrayStep, rd_connected |=> $onehot0(rd_gray_q ^ $past(rd_gray_q)), rd_clk_i,
             rd_rst_n_i)
  `SL_ASSERT(RdGrayMatch, rd_gray_q == bin_to_gray(rd_ptr_q), rd_clk_i, rd_rst_n_i)
  `SL_ASSERT(RdValidHolds, rd_valid_o && !rd_ready_i |=> rd_valid_o || !rd_connected, rd_clk_i,
             rd_rst_n_i)

  // Both sides, simulation only: these read the other side's pointer directly
  `SL_ASSERT(WrNoOverwrite, wr_push && rd_connected |-> ((wr_ptr_q - rd_ptr_q) < ptr_t'(Depth)),
             wr_clk_i, wr_rst_n_i)
  `SL_ASSERT(RdNoOverrun, rd_pop && wr_connected |-> (rd_ptr_q != wr_ptr_q), rd_clk_i, rd_rst_n_i)

  `SL_COVER(WrFullCover, wr_connected && wr_full, wr_clk_i, wr_rst_n_i)
  `SL_COVER(RdReconnectCover, !rd_connected ##1 rd_connected, rd_clk_i, rd_rst_n_i)

endmodule
