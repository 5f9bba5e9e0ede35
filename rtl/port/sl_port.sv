// =============================================================================
// sl_port.sv: one port, its MACs and clock crossings
// =============================================================================

module sl_port
  import sl_pkg::*;
(
    // Core domain
    input  logic                            clk_core_i,
    input  logic                            rst_core_n_i,
    input  sl_port_cfg_t                    cfg_i,
    output logic                            port_up_o,
    output logic                            hdr_valid_o,
    output sl_hdr_rec_t                     hdr_o,
    input  logic                            hdr_ready_i,
    output logic                            cell_valid_o,
    output sl_rx_cell_t                     cell_o,
    input  logic                            cell_ready_i,
    output logic                            estop_in_valid_o,
    output sl_estop_word_t                  estop_in_o,
    input  logic                            estop_in_ready_i,
    input  logic           [NumClasses-1:0] eg_valid_i,
    input  sl_tx_cell_t                     eg_cell_i        [NumClasses],
    output logic           [NumClasses-1:0] eg_ready_o,
    output logic           [  FifoCntW-1:0] eg_free_o        [NumClasses],
    input  logic                            estop_out_valid_i,
    input  sl_estop_word_t                  estop_out_i,
    output logic                            estop_out_ready_o,
    output logic           [  FifoCntW-1:0] estop_out_free_o,
    input  logic                            hold_i,
    input  sl_time_ctl_t                    time_ctl_i,
    output logic                            time_locked_o,
    output logic           [ FrameNumW-1:0] sfd_count_o,
    output logic                            underrun_o,
    output logic           [NumClasses-1:0] tx_want_o,
    output sl_sent_count_t                  tx_sent_count_o  [NumClasses],
    output logic           [   TxSentW-1:0] tx_sent_frames_o,
    output logic           [        LenW:0] tx_sent_bytes_o,
    output logic           [   TxLostW-1:0] tx_lost_o,
    output logic                            rx_refused_o,
    output logic                            rx_lost_o,
    // Port domain
    input  logic                            clk_port_i,
    input  logic                            rst_port_n_i,
    input  logic           [XgmiiDataW-1:0] xgmii_rxd_i,
    input  logic           [ XgmiiCtlW-1:0] xgmii_rxc_i,
    output logic           [XgmiiDataW-1:0] xgmii_txd_o,
    output logic           [ XgmiiCtlW-1:0] xgmii_txc_o
);

  `include "sl_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned PortUpDelay = 8;
  localparam int unsigned PortUpCntW = $clog2(PortUpDelay + 1);

  localparam int unsigned HdrCntW = $clog2(RxHdrFifoDepth) + 1;
  localparam int unsigned RxCellCntW = $clog2(RxCellFifoDepth) + 1;
  localparam int unsigned TxCntW = $clog2(TxCellFifoDepth) + 1;
  localparam int unsigned EstopCntW = $clog2(EstopFifoDepth) + 1;
  localparam int unsigned EventCntW = 4;

  // The entry count's synchronizer is two stages deeper than the link's, so
  // the core still holds the count from before a port reset in the cycle that
  // it sees the port go down. Its range tells a count that trails from one
  // that leads by a full crossing.
  localparam int unsigned EntryCntW = $clog2(RxCellFifoDepth) + 2;
  localparam int unsigned EntryStages = 4;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                            rst_port_n;

  // Configuration and hold in the port domain
  sl_port_cfg_t                    port_cfg;
  logic                            port_cfg_update;
  logic                            port_cfg_valid_q;
  logic                            port_hold;
  sl_tstamp_t                      port_time;

  // Ingress MAC toward the crossings
  logic                            rx_hdr_valid;
  sl_hdr_rec_t                     rx_hdr;
  logic                            rx_hdr_ready;
  logic                            rx_cell_valid;
  sl_rx_cell_t                     rx_cell;
  logic                            rx_cell_ready;
  logic                            rx_estop_valid;
  sl_estop_word_t                  rx_estop;
  logic                            rx_estop_ready;
  logic                            rx_link_up;

  // Crossing status
  logic           [   HdrCntW-1:0] hdr_wr_free;
  logic                            hdr_wr_connected;
  logic                            hdr_rd_connected;
  logic           [RxCellCntW-1:0] cell_wr_free;
  logic                            cell_wr_connected;
  logic                            cell_rd_connected;
  logic                            estop_in_wr_connected;
  logic                            estop_in_rd_connected;
  logic           [NumClasses-1:0] eg_wr_connected;

  // Egress crossings toward the egress MAC
  logic           [NumClasses-1:0] tx_cell_valid;
  sl_tx_cell_t                     tx_cell               [NumClasses];
  logic           [NumClasses-1:0] tx_cell_ready;
  logic           [  FifoCntW-1:0] tx_cell_count         [NumClasses];
  logic           [NumClasses-1:0] tx_cell_connected;
  logic                            tx_estop_valid;
  sl_estop_word_t                  tx_estop;
  logic                            tx_estop_ready;
  logic           [ EstopCntW-1:0] tx_estop_count;
  logic           [ EstopCntW-1:0] estop_out_free;

  // Delimiter count
  logic           [ FrameNumW-1:0] rx_sfd_gray;
  logic                            tx_underrun;
  logic           [NumClasses-1:0] tx_want;

  // Frame counts into the core
  logic                            rx_refused;
  logic           [NumClasses-1:0] tx_sent;
  sl_sent_count_t                  tx_sent_count         [NumClasses];
  logic           [NumClasses-1:0] rx_start_q;
  logic                            rx_cell_push;
  logic                            rx_frame_in;
  logic           [ EntryCntW-1:0] rx_entry_count;

  // Port up
  logic                            crossings_up;
  logic           [PortUpCntW-1:0] up_count_q;

  // ===========================================================================
  // Port reset
  // ===========================================================================

  sl_reset_sync u_port_rst (
      .clk_i  (clk_port_i),
      .rst_n_i(rst_port_n_i),
      .rst_n_o(rst_port_n)
  );

  // ===========================================================================
  // Configuration, hold and time into the port domain
  // ===========================================================================

  sl_cdc_snapshot #(
      .T(sl_port_cfg_t)
  ) u_cfg_snapshot (
      .src_clk_i   (clk_core_i),
      .src_rst_n_i (rst_core_n_i),
      .src_data_i  (cfg_i),
      .dst_clk_i   (clk_port_i),
      .dst_rst_n_i (rst_port_n),
      .dst_data_o  (port_cfg),
      .dst_update_o(port_cfg_update)
  );

  // The snapshot shows zero until its first transfer, and a valid setting is
  // never zero because the frame length limit is at least 64. Frames are taken
  // only once a setting has arrived.
  always_ff @(posedge clk_port_i or negedge rst_port_n) begin
    if (!rst_port_n) begin
      port_cfg_valid_q <= 1'b0;
    end else if (port_cfg_update) begin
      port_cfg_valid_q <= 1'b1;
    end
  end

  sl_sync u_hold_sync (
      .clk_i  (clk_port_i),
      .rst_n_i(rst_port_n),
      .d_i    (hold_i),
      .q_o    (port_hold)
  );

  // ===========================================================================
  // Time replica
  // ===========================================================================

  sl_time_replica u_time_replica (
      .clk_core_i  (clk_core_i),
      .rst_core_n_i(rst_core_n_i),
      .ctl_i       (time_ctl_i),
      .locked_o    (time_locked_o),
      .clk_port_i  (clk_port_i),
      .rst_port_n_i(rst_port_n),
      .time_o      (port_time)
  );

  // ===========================================================================
  // Ingress MAC
  // ===========================================================================

  assign rx_link_up = hdr_wr_connected & cell_wr_connected & estop_in_wr_connected &
      port_cfg_valid_q;

  sl_rx_mac u_rx_mac (
      .clk_i        (clk_port_i),
      .rst_n_i      (rst_port_n),
      .xgmii_rxd_i  (xgmii_rxd_i),
      .xgmii_rxc_i  (xgmii_rxc_i),
      .cfg_i        (port_cfg),
      .time_i       (port_time),
      .link_up_i    (rx_link_up),
      .hdr_valid_o  (rx_hdr_valid),
      .hdr_o        (rx_hdr),
      .hdr_ready_i  (rx_hdr_ready),
      .hdr_free_i   (FifoCntW'(hdr_wr_free)),
      .cell_valid_o (rx_cell_valid),
      .cell_o       (rx_cell),
      .cell_ready_i (rx_cell_ready),
      .cell_free_i  (FifoCntW'(cell_wr_free)),
      .estop_valid_o(rx_estop_valid),
      .estop_o      (rx_estop),
      .estop_ready_i(rx_estop_ready),
      .sfd_gray_o   (rx_sfd_gray),
      .refused_o    (rx_refused)
  );

  // ===========================================================================
  // Delimiter count into the core
  // ===========================================================================

  // The count leaves the MAC as a Gray-coded register that steps by one at
  // most once per frame, so each bit is synchronized alone. It returns to 0
  // in one step while the link is down, and the core never uses it then
  // because the port is down for longer than the synchronizers take to
  // settle.
  sl_gray_sync #(
      .Width(FrameNumW)
  ) u_sfd_sync (
      .clk_i  (clk_core_i),
      .rst_n_i(rst_core_n_i),
      .gray_i (rx_sfd_gray),
      .count_o(sfd_count_o)
  );

  // ===========================================================================
  // Ingress crossings
  // ===========================================================================

  // Counts and flags that the wrapper does not use are left open
  /* verilator lint_off PINCONNECTEMPTY */

  sl_cdc_fifo #(
      .T    (sl_hdr_rec_t),
      .Depth(RxHdrFifoDepth)
  ) u_hdr_fifo (
      .wr_clk_i      (clk_port_i),
      .wr_rst_n_i    (rst_port_n),
      .wr_valid_i    (rx_hdr_valid),
      .wr_data_i     (rx_hdr),
      .wr_ready_o    (rx_hdr_ready),
      .wr_free_o     (hdr_wr_free),
      .wr_connected_o(hdr_wr_connected),
      .rd_clk_i      (clk_core_i),
      .rd_rst_n_i    (rst_core_n_i),
      .rd_valid_o    (hdr_valid_o),
      .rd_data_o     (hdr_o),
      .rd_ready_i    (hdr_ready_i),
      .rd_count_o    (),
      .rd_connected_o(hdr_rd_connected)
  );

  sl_cdc_fifo #(
      .T    (sl_rx_cell_t),
      .Depth(RxCellFifoDepth)
  ) u_cell_fifo (
      .wr_clk_i      (clk_port_i),
      .wr_rst_n_i    (rst_port_n),
      .wr_valid_i    (rx_cell_valid),
      .wr_data_i     (rx_cell),
      .wr_ready_o    (rx_cell_ready),
      .wr_free_o     (cell_wr_free),
      .wr_connected_o(cell_wr_connected),
      .rd_clk_i      (clk_core_i),
      .rd_rst_n_i    (rst_core_n_i),
      .rd_valid_o    (cell_valid_o),
      .rd_data_o     (cell_o),
      .rd_ready_i    (cell_ready_i),
      .rd_count_o    (),
      .rd_connected_o(cell_rd_connected)
  );

  sl_cdc_fifo #(
      .T    (sl_estop_word_t),
      .Depth(EstopFifoDepth)
  ) u_estop_in_fifo (
      .wr_clk_i      (clk_port_i),
      .wr_rst_n_i    (rst_port_n),
      .wr_valid_i    (rx_estop_valid),
      .wr_data_i     (rx_estop),
      .wr_ready_o    (rx_estop_ready),
      .wr_free_o     (),
      .wr_connected_o(estop_in_wr_connected),
      .rd_clk_i      (clk_core_i),
      .rd_rst_n_i    (rst_core_n_i),
      .rd_valid_o    (estop_in_valid_o),
      .rd_data_o     (estop_in_o),
      .rd_ready_i    (estop_in_ready_i),
      .rd_count_o    (),
      .rd_connected_o(estop_in_rd_connected)
  );

  // ===========================================================================
  // Egress crossings
  // ===========================================================================

  for (genvar class_idx = 0; class_idx < NumClasses; class_idx++) begin : g_eg_fifo
    logic [TxCntW-1:0] wr_free;
    logic [TxCntW-1:0] rd_count;

    sl_cdc_fifo #(
        .T    (sl_tx_cell_t),
        .Depth(TxCellFifoDepth)
    ) u_eg_fifo (
        .wr_clk_i      (clk_core_i),
        .wr_rst_n_i    (rst_core_n_i),
        .wr_valid_i    (eg_valid_i[class_idx]),
        .wr_data_i     (eg_cell_i[class_idx]),
        .wr_ready_o    (eg_ready_o[class_idx]),
        .wr_free_o     (wr_free),
        .wr_connected_o(eg_wr_connected[class_idx]),
        .rd_clk_i      (clk_port_i),
        .rd_rst_n_i    (rst_port_n),
        .rd_valid_o    (tx_cell_valid[class_idx]),
        .rd_data_o     (tx_cell[class_idx]),
        .rd_ready_i    (tx_cell_ready[class_idx]),
        .rd_count_o    (rd_count),
        .rd_connected_o(tx_cell_connected[class_idx])
    );

    assign eg_free_o[class_idx]     = FifoCntW'(wr_free);
    assign tx_cell_count[class_idx] = FifoCntW'(rd_count);
  end

  sl_cdc_fifo #(
      .T    (sl_estop_word_t),
      .Depth(EstopFifoDepth)
  ) u_estop_out_fifo (
      .wr_clk_i      (clk_core_i),
      .wr_rst_n_i    (rst_core_n_i),
      .wr_valid_i    (estop_out_valid_i),
      .wr_data_i     (estop_out_i),
      .wr_ready_o    (estop_out_ready_o),
      .wr_free_o     (estop_out_free),
      .wr_connected_o(),
      .rd_clk_i      (clk_port_i),
      .rd_rst_n_i    (rst_port_n),
      .rd_valid_o    (tx_estop_valid),
      .rd_data_o     (tx_estop),
      .rd_ready_i    (tx_estop_ready),
      .rd_count_o    (tx_estop_count),
      .rd_connected_o()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign estop_out_free_o = FifoCntW'(estop_out_free);

  // ===========================================================================
  // Egress MAC
  // ===========================================================================

  sl_tx_mac u_tx_mac (
      .clk_i           (clk_port_i),
      .rst_n_i         (rst_port_n),
      .cfg_i           (port_cfg),
      .cell_valid_i    (tx_cell_valid),
      .cell_i          (tx_cell),
      .cell_ready_o    (tx_cell_ready),
      .cell_count_i    (tx_cell_count),
      .cell_connected_i(tx_cell_connected),
      .estop_valid_i   (tx_estop_valid),
      .estop_i         (tx_estop),
      .estop_ready_o   (tx_estop_ready),
      .estop_count_i   (FifoCntW'(tx_estop_count)),
      .hold_i          (port_hold),
      .xgmii_txd_o     (xgmii_txd_o),
      .xgmii_txc_o     (xgmii_txc_o),
      .underrun_o      (tx_underrun),
      .sent_o          (tx_sent),
      .want_o          (tx_want)
  );

  // ===========================================================================
  // Port up, core domain
  // ===========================================================================

  assign crossings_up = hdr_rd_connected & cell_rd_connected & estop_in_rd_connected &
      (&eg_wr_connected);

  always_ff @(posedge clk_core_i or negedge rst_core_n_i) begin
    if (!rst_core_n_i) begin
      up_count_q <= '0;
    end else if (!crossings_up) begin
      up_count_q <= '0;
    end else if (up_count_q != PortUpCntW'(PortUpDelay)) begin
      up_count_q <= up_count_q + 1'b1;
    end
  end

  assign port_up_o = crossings_up & (up_count_q == PortUpCntW'(PortUpDelay));

  // ===========================================================================
  // Refused frames into the core
  // ===========================================================================

  sl_port_event_sync #(
      .Width(EventCntW)
  ) u_refused_sync (
      .src_clk_i  (clk_port_i),
      .src_rst_n_i(rst_port_n),
      .event_i    (rx_refused),
      .dst_clk_i  (clk_core_i),
      .dst_rst_n_i(rst_core_n_i),
      .port_up_i  (port_up_o),
      .event_o    (rx_refused_o)
  );

  // ===========================================================================
  // Frames lost in the receive crossing
  // ===========================================================================

  // Each frame is counted as its first cell enters the crossing. The cells of
  // the two classes interleave, so each class keeps its own frame start.
  assign rx_cell_push = rx_cell_valid && rx_cell_ready;
  assign rx_frame_in  = rx_cell_push && rx_start_q[rx_cell.preemptable];

  always_ff @(posedge clk_port_i or negedge rst_port_n) begin
    if (!rst_port_n) begin
      rx_start_q <= '1;
    end else if (!rx_link_up) begin
      rx_start_q <= '1;
    end else if (rx_cell_push) begin
      rx_start_q[rx_cell.preemptable] <= rx_cell.last;
    end
  end

  sl_port_count_sync #(
      .Width (EntryCntW),
      .Stages(EntryStages)
  ) u_entry_sync (
      .src_clk_i  (clk_port_i),
      .src_rst_n_i(rst_port_n),
      .inc_i      (rx_frame_in),
      .dst_clk_i  (clk_core_i),
      .dst_rst_n_i(rst_core_n_i),
      .count_o    (rx_entry_count)
  );

  sl_port_rx_count #(
      .CountW(EntryCntW)
  ) u_rx_count (
      .clk_i            (clk_core_i),
      .rst_n_i          (rst_core_n_i),
      .port_up_i        (port_up_o),
      .pop_i            (cell_valid_o && cell_ready_i),
      .pop_preemptable_i(cell_o.preemptable),
      .pop_last_i       (cell_o.last),
      .entered_i        (rx_entry_count),
      .lost_o           (rx_lost_o)
  );

  // ===========================================================================
  // Frames sent, counted in the core
  // ===========================================================================

  for (genvar class_idx = 0; class_idx < NumClasses; class_idx++) begin : g_sent_sync
    sl_port_count_sync #(
        .Width(TxSentCntW)
    ) u_sent_sync (
        .src_clk_i  (clk_port_i),
        .src_rst_n_i(rst_port_n),
        .inc_i      (tx_sent[class_idx]),
        .dst_clk_i  (clk_core_i),
        .dst_rst_n_i(rst_core_n_i),
        .count_o    (tx_sent_count[class_idx])
    );
  end

  // Frames sent per class, which the scheduler follows
  assign tx_sent_count_o = tx_sent_count;

  sl_port_tx_count #(
      .SentW(TxSentCntW)
  ) u_tx_count (
      .clk_i        (clk_core_i),
      .rst_n_i      (rst_core_n_i),
      .port_up_i    (port_up_o),
      .push_i       (eg_valid_i & eg_ready_o),
      .cell_i       (eg_cell_i),
      .sent_i       (tx_sent_count),
      .sent_frames_o(tx_sent_frames_o),
      .sent_bytes_o (tx_sent_bytes_o),
      .lost_o       (tx_lost_o)
  );

  // ===========================================================================
  // Underrun event into the core
  // ===========================================================================

  // Underruns are at least one port cycle apart, so the core, taking one a
  // cycle, never falls behind
  sl_port_event_sync #(
      .Width(EventCntW)
  ) u_underrun_sync (
      .src_clk_i  (clk_port_i),
      .src_rst_n_i(rst_port_n),
      .event_i    (tx_underrun),
      .dst_clk_i  (clk_core_i),
      .dst_rst_n_i(rst_core_n_i),
      .port_up_i  (port_up_o),
      .event_o    (underrun_o)
  );

  // ===========================================================================
  // Classes that want the line, into the core
  // ===========================================================================

  for (genvar class_idx = 0; class_idx < NumClasses; class_idx++) begin : g_want_sync
    sl_sync u_want_sync (
        .clk_i  (clk_core_i),
        .rst_n_i(rst_core_n_i),
        .d_i    (tx_want[class_idx]),
        .q_o    (tx_want_o[class_idx])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_KNOWN(PortUpKnown, port_up_o, clk_core_i, rst_core_n_i)
  `SL_ASSERT(PortUpNeedsCrossings, port_up_o |-> crossings_up, clk_core_i, rst_core_n_i)
  `SL_ASSERT(LinkUpNeedsCrossings, rx_link_up |-> (hdr_wr_connected && cell_wr_connected),
             clk_port_i, rst_port_n)

`ifndef SYNTHESIS
  // The receive count takes the port's count as its reference until the port
  // is up, and the buffer writer discards cells until its registered copy of
  // the port state is up. A cell that reached the core sooner would therefore
  // belong to a frame that is counted nowhere. The flag below is that
  // registered copy, held from the first cycle after the port is seen up
  // until the cell crossing disconnects.
  logic sim_rx_up_seen_q;

  always_ff @(posedge clk_core_i or negedge rst_core_n_i) begin
    if (!rst_core_n_i) begin
      sim_rx_up_seen_q <= 1'b0;
    end else begin
      sim_rx_up_seen_q <= cell_rd_connected && (sim_rx_up_seen_q || port_up_o);
    end
  end

  `SL_ASSERT(RxCellAfterUp, cell_valid_o |-> sim_rx_up_seen_q, clk_core_i, rst_core_n_i)
  `SL_ASSERT(RxEntryAfterUp, cell_rd_connected && $past(cell_rd_connected)
                             && !sim_rx_up_seen_q |-> $stable(rx_entry_count), clk_core_i,
             rst_core_n_i)

  // Every underrun event in the core stands for an underrun in the port. The
  // count of each side runs from the core reset, and the check reads the port
  // domain's count directly, which only a simulation can do.
  int unsigned sim_port_underruns_q;
  int unsigned sim_core_underruns_q;

  always_ff @(posedge clk_port_i or negedge rst_core_n_i) begin
    if (!rst_core_n_i) begin
      sim_port_underruns_q <= 0;
    end else if (tx_underrun && rst_port_n) begin
      sim_port_underruns_q <= sim_port_underruns_q + 1;
    end
  end

  always_ff @(posedge clk_core_i or negedge rst_core_n_i) begin
    if (!rst_core_n_i) begin
      sim_core_underruns_q <= 0;
    end else if (underrun_o) begin
      sim_core_underruns_q <= sim_core_underruns_q + 1;
    end
  end

  `SL_ASSERT(UnderrunNotFromReset, underrun_o |-> sim_core_underruns_q < sim_port_underruns_q,
             clk_core_i, rst_core_n_i)
`endif

endmodule
