// =============================================================================
// sl_tx_mac.sv: egress MAC, 64-bit XGMII transmit
// =============================================================================

`include "sl_assert.svh"

module sl_tx_mac
  import sl_pkg::*;
  import sl_tx_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_n_i,
    input  sl_port_cfg_t                    cfg_i,
    input  logic           [NumClasses-1:0] cell_valid_i,
    input  sl_tx_cell_t                     cell_i          [NumClasses],
    output logic           [NumClasses-1:0] cell_ready_o,
    input  logic           [  FifoCntW-1:0] cell_count_i    [NumClasses],
    input  logic           [NumClasses-1:0] cell_connected_i,
    input  logic                            estop_valid_i,
    input  sl_estop_word_t                  estop_i,
    output logic                            estop_ready_o,
    input  logic           [  FifoCntW-1:0] estop_count_i,
    input  logic                            hold_i,
    output logic           [XgmiiDataW-1:0] xgmii_txd_o,
    output logic           [ XgmiiCtlW-1:0] xgmii_txc_o,
    output logic                            underrun_o,
    output logic           [NumClasses-1:0] sent_o,
    output logic           [NumClasses-1:0] want_o
);

  // The port settings belong to the receive side of the emergency-stop path
  /* verilator lint_off UNUSEDSIGNAL */
  sl_port_cfg_t cfg_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg_unused = cfg_i;

  // ===========================================================================
  // Emergency-stop look-ahead
  // ===========================================================================

  logic           stop_valid;
  sl_estop_word_t stop_word;
  logic           stop_ready;
  logic           stop_start_ok;

  sl_tx_stop_buf u_stop_buf (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .in_valid_i  (estop_valid_i),
      .in_i        (estop_i),
      .in_ready_o  (estop_ready_o),
      .in_count_i  (estop_count_i),
      .head_valid_o(stop_valid),
      .head_o      (stop_word),
      .head_ready_i(stop_ready),
      .start_ok_o  (stop_start_ok)
  );

  // ===========================================================================
  // Source and framer
  // ===========================================================================

  logic                         word_valid;
  sl_tx_word_t                  word;
  logic                         word_ready;
  logic                         slot;
  logic        [NumClasses-1:0] want;

  // Frames counted at their Terminate, or as their last cell is discarded
  logic        [NumClasses-1:0] frame_sent;
  logic        [NumClasses-1:0] discard_end;

  sl_tx_src u_src (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .cell_valid_i    (cell_valid_i),
      .cell_i          (cell_i),
      .cell_ready_o    (cell_ready_o),
      .cell_count_i    (cell_count_i),
      .cell_connected_i(cell_connected_i),
      .estop_valid_i   (stop_valid),
      .estop_i         (stop_word),
      .estop_ready_o   (stop_ready),
      .estop_start_ok_i(stop_start_ok),
      .hold_i          (hold_i),
      .slot_i          (slot),
      .word_valid_o    (word_valid),
      .word_o          (word),
      .word_ready_i    (word_ready),
      .underrun_o      (underrun_o),
      .discard_end_o   (discard_end),
      .want_o          (want)
  );

  sl_tx_frame u_frame (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .word_valid_i(word_valid),
      .word_i      (word),
      .word_ready_o(word_ready),
      .slot_o      (slot),
      .xgmii_txd_o (xgmii_txd_o),
      .xgmii_txc_o (xgmii_txc_o),
      .sent_o      (frame_sent)
  );

  // A frame cut short by an underrun or an abort has already ended on the
  // line, and counts once its last cell has been discarded
  assign sent_o = frame_sent | discard_end;

  // ===========================================================================
  // Classes that want the line
  // ===========================================================================

  // Registered for the synchronizers into the core, where the reader serves
  // the crossings of these classes first
  logic [NumClasses-1:0] want_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      want_q <= '0;
    end else begin
      want_q <= want;
    end
  end

  assign want_o = want_q;

  // ===========================================================================
  // Assertions on the transmitted stream
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned MinGapBytes = 9;
  localparam int unsigned GapCntW = 16;

  logic               mon_in_frame_q;
  logic               mon_in_frame_d;
  logic               mon_seen_end_q;
  logic               mon_seen_end_d;
  logic [GapCntW-1:0] mon_gap_q;
  logic [GapCntW-1:0] mon_gap_d;
  logic               bad_control;
  logic               bad_start_lane;
  logic               bad_start;
  logic               bad_terminate;
  logic               bad_data;
  logic               short_gap;

  // Walk the lanes in wire order
  always_comb begin
    mon_in_frame_d = mon_in_frame_q;
    mon_seen_end_d = mon_seen_end_q;
    mon_gap_d      = mon_gap_q;
    bad_control    = 1'b0;
    bad_start_lane = 1'b0;
    bad_start      = 1'b0;
    bad_terminate  = 1'b0;
    bad_data       = 1'b0;
    short_gap      = 1'b0;
    for (int l = 0; l < XgmiiLanes; l++) begin
      logic [7:0] b;
      b = xgmii_txd_o[8*l+:8];
      if (xgmii_txc_o[l]) begin
        if (!(b inside {XgmiiIdle, XgmiiStart, XgmiiTerminate, XgmiiError, XgmiiSequence})) begin
          bad_control = 1'b1;
        end
        if (b == XgmiiStart) begin
          if (l != 0 && l != 4) begin
            bad_start_lane = 1'b1;
          end
          if (mon_in_frame_d) begin
            bad_start = 1'b1;
          end
          if (mon_seen_end_d && mon_gap_d < GapCntW'(MinGapBytes)) begin
            short_gap = 1'b1;
          end
          mon_in_frame_d = 1'b1;
        end else if (b == XgmiiTerminate) begin
          if (!mon_in_frame_d) begin
            bad_terminate = 1'b1;
          end
          mon_in_frame_d = 1'b0;
          mon_seen_end_d = 1'b1;
          mon_gap_d      = GapCntW'(1);
        end else if (!mon_in_frame_d && mon_gap_d != '1) begin
          mon_gap_d = mon_gap_d + 1'b1;
        end
      end else if (!mon_in_frame_d) begin
        bad_data = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      mon_in_frame_q <= 1'b0;
      mon_seen_end_q <= 1'b0;
      mon_gap_q      <= '0;
    end else begin
      mon_in_frame_q <= mon_in_frame_d;
      mon_seen_end_q <= mon_seen_end_d;
      mon_gap_q      <= mon_gap_d;
    end
  end

  // The assertions' disable condition reads the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  `SL_ASSERT_NEVER(a_control_chars, bad_control, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_start_lane, bad_start_lane, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_start_in_frame, bad_start, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_terminate_alone, bad_terminate, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_data_outside_frame, bad_data, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_gap_min, short_gap, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_txc_known, xgmii_txc_o, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(a_sent_known, sent_o, clk_i, rst_n_i)
  `SL_ASSERT_NEVER(a_sent_twice, (frame_sent & discard_end) != '0, clk_i, rst_n_i)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
