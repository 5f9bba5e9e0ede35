// =============================================================================
// sl_cdc_snapshot.sv: toggle handshake for a slowly changing value
// =============================================================================

module sl_cdc_snapshot #(
    parameter type T = logic
) (
    input  logic src_clk_i,
    input  logic src_rst_n_i,
    input  T     src_data_i,
    input  logic dst_clk_i,
    input  logic dst_rst_n_i,
    output T     dst_data_o,
    output logic dst_update_o
);

  `include "sl_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  // The request and acknowledge synchronizers have one stage more than the link
  // synchronizers, for the reasons given in sl_cdc_fifo.
  localparam int unsigned LinkStages = 2;
  localparam int unsigned ToggleStages = LinkStages + 1;
  localparam int unsigned LinkHoldStages = 2;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic src_link_q;
  logic src_connected;
  logic src_req_q;
  logic src_ack;
  logic src_idle;
  T     src_data_q;

  logic dst_link_q;
  logic dst_connected;
  logic dst_req;
  logic dst_ack_q;
  logic dst_capture;
  T     dst_data_q;
  logic dst_update_q;

  // ===========================================================================
  // Link handshake
  // ===========================================================================

  // Source side link
  sl_cdc_link #(
      .Stages    (LinkStages),
      .HoldStages(LinkHoldStages)
  ) u_src_link (
      .clk_i       (src_clk_i),
      .rst_n_i     (src_rst_n_i),
      .peer_rst_n_i(dst_rst_n_i),
      .peer_link_i (dst_link_q),
      .link_o      (src_link_q),
      .connected_o (src_connected)
  );

  // Destination side link
  sl_cdc_link #(
      .Stages    (LinkStages),
      .HoldStages(LinkHoldStages)
  ) u_dst_link (
      .clk_i       (dst_clk_i),
      .rst_n_i     (dst_rst_n_i),
      .peer_rst_n_i(src_rst_n_i),
      .peer_link_i (src_link_q),
      .link_o      (dst_link_q),
      .connected_o (dst_connected)
  );

  // ===========================================================================
  // Source
  // ===========================================================================

  sl_sync #(
      .Stages(ToggleStages)
  ) u_src_ack_sync (
      .clk_i  (src_clk_i),
      .rst_n_i(src_rst_n_i),
      .d_i    (dst_ack_q),
      .q_o    (src_ack)
  );

  assign src_idle = src_connected & (src_req_q == src_ack);

  always_ff @(posedge src_clk_i or negedge src_rst_n_i) begin
    if (!src_rst_n_i) begin
      src_req_q <= 1'b0;
    end else if (!src_connected) begin
      src_req_q <= 1'b0;
    end else if (src_idle) begin
      src_req_q <= ~src_req_q;
    end
  end

  // Data register, held while a request is in flight and not reset, so that a
  // reset of the source cannot change it under a capture
  always_ff @(posedge src_clk_i) begin
    if (src_idle) begin
      src_data_q <= src_data_i;
    end
  end

  // ===========================================================================
  // Destination
  // ===========================================================================

  sl_sync #(
      .Stages(ToggleStages)
  ) u_dst_req_sync (
      .clk_i  (dst_clk_i),
      .rst_n_i(dst_rst_n_i),
      .d_i    (src_req_q),
      .q_o    (dst_req)
  );

  assign dst_capture = dst_connected & (dst_req != dst_ack_q);

  always_ff @(posedge dst_clk_i or negedge dst_rst_n_i) begin
    if (!dst_rst_n_i) begin
      dst_ack_q    <= 1'b0;
      dst_data_q   <= T'('0);
      dst_update_q <= 1'b0;
    end else begin
      dst_update_q <= 1'b0;
      if (!dst_connected) begin
        dst_ack_q <= 1'b0;
      end else if (dst_capture) begin
        dst_ack_q    <= dst_req;
        dst_data_q   <= src_data_q;
        dst_update_q <= (src_data_q != dst_data_q);
      end
    end
  end

  assign dst_data_o   = dst_data_q;
  assign dst_update_o = dst_update_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(SrcDataHeld, src_connected && !src_idle |=> $stable(src_data_q), src_clk_i,
             src_rst_n_i)
  `SL_ASSERT_NEVER(SrcLoadDisconnected, src_idle && !src_connected, src_clk_i, src_rst_n_i)
  `SL_ASSERT_KNOWN(DstUpdateKnown, dst_update_o, dst_clk_i, dst_rst_n_i)
  `SL_ASSERT(DstCaptureKnown, dst_capture |-> !$isunknown(src_data_q), dst_clk_i, dst_rst_n_i)
  `SL_COVER(DstUpdateCover, dst_update_o, dst_clk_i, dst_rst_n_i)

endmodule
