// =============================================================================
// sl_rx_mac.sv: ingress MAC of one port
// =============================================================================

`include "sl_assert.svh"

module sl_rx_mac
  import sl_pkg::*;
(
    input  logic                            clk_i,
    // Only the assertions' disable clause reads the reset outside the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_n_i,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           [XgmiiDataW-1:0] xgmii_rxd_i,
    input  logic           [ XgmiiCtlW-1:0] xgmii_rxc_i,
    input  sl_port_cfg_t                    cfg_i,
    input  sl_tstamp_t                      time_i,
    input  logic                            link_up_i,
    output logic                            hdr_valid_o,
    output sl_hdr_rec_t                     hdr_o,
    input  logic                            hdr_ready_i,
    input  logic           [  FifoCntW-1:0] hdr_free_i,
    output logic                            cell_valid_o,
    output sl_rx_cell_t                     cell_o,
    input  logic                            cell_ready_i,
    input  logic           [  FifoCntW-1:0] cell_free_i,
    output logic                            estop_valid_o,
    output sl_estop_word_t                  estop_o,
    input  logic                            estop_ready_i,
    output logic           [ FrameNumW-1:0] sfd_gray_o,
    output logic                            refused_o
);

  import sl_rx_pkg::*;

  // The header output register decides room by its own handshake
  logic unused_hdr_free;
  assign unused_hdr_free = ^hdr_free_i;

  // ===========================================================================
  // Decode and check
  // ===========================================================================

  logic         dec_valid;
  sl_rx_word_t  dec_word;
  sl_rx_start_t dec_start;
  logic         dec_next_valid;
  sl_rx_word_t  dec_next;

  sl_rx_decode u_decode (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .xgmii_rxd_i (xgmii_rxd_i),
      .xgmii_rxc_i (xgmii_rxc_i),
      .time_i      (time_i),
      .word_valid_o(dec_valid),
      .word_o      (dec_word),
      .start_o     (dec_start),
      .next_valid_o(dec_next_valid),
      .next_o      (dec_next)
  );

  logic                chk_valid;
  sl_rx_word_t         chk_word;
  sl_rx_start_t        chk_start;
  sl_rx_check_t        chk_check;
  sl_rx_check_t        chk_check_now;
  logic         [31:0] chk_crc_base;

  sl_rx_crc u_crc (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .word_valid_i(dec_valid),
      .word_i      (dec_word),
      .start_i     (dec_start),
      .word_valid_o(chk_valid),
      .word_o      (chk_word),
      .start_o     (chk_start),
      .check_o     (chk_check),
      .check_now_o (chk_check_now),
      .crc_base_o  (chk_crc_base)
  );

  // ===========================================================================
  // Emergency-stop words
  // ===========================================================================

  // Stops leave from the decoded words and skip the tag, FCS and join stages
  // of the cell path, because every stop is an express frame without a tag.
  logic estop_match;

  sl_rx_stop u_stop (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .cfg_i        (cfg_i),
      .link_up_i    (link_up_i),
      .word_valid_i (dec_valid),
      .word_i       (dec_word),
      .start_i      (dec_start),
      .check_i      (chk_check_now),
      .next_valid_i (dec_next_valid),
      .next_i       (dec_next),
      .crc_base_i   (chk_crc_base),
      .match_o      (estop_match),
      .estop_valid_o(estop_valid_o),
      .estop_o      (estop_o),
      .estop_ready_i(estop_ready_i)
  );

  // ===========================================================================
  // Fragment rules
  // ===========================================================================

  sl_rx_plan_e plan;
  logic        close;
  logic        more;
  sl_rx_err_e  frame_err;

  sl_rx_frag u_frag (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .max_frame_len_i(cfg_i.max_frame_len),
      .link_up_i      (link_up_i),
      .word_valid_i   (chk_valid),
      .first_i        (chk_word.first),
      .last_i         (chk_word.last),
      .start_i        (chk_start),
      .check_i        (chk_check),
      .plan_o         (plan),
      .close_o        (close),
      .more_o         (more),
      .err_o          (frame_err)
  );

  // ===========================================================================
  // Routing and header records
  // ===========================================================================

  logic              cell_room;
  logic              cell_room_pair;
  logic        [1:0] reserve;
  logic              hdr_beat_valid;
  sl_rx_beat_t       hdr_beat;
  logic              hdr_push;

  sl_rx_hdr u_hdr (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .link_up_i       (link_up_i),
      .word_valid_i    (chk_valid),
      .word_i          (chk_word),
      .start_i         (chk_start),
      .ahead1_valid_i  (dec_valid),
      .ahead1_i        (dec_word),
      .ahead2_valid_i  (dec_next_valid),
      .ahead2_i        (dec_next),
      .plan_i          (plan),
      .close_i         (close),
      .more_i          (more),
      .err_i           (frame_err),
      .estop_match_i   (estop_match),
      .cell_room_i     (cell_room),
      .cell_room_pair_i(cell_room_pair),
      .reserve_o       (reserve),
      .refused_o       (refused_o),
      .beat_valid_o    (hdr_beat_valid),
      .beat_o          (hdr_beat),
      .hdr_valid_o     (hdr_valid_o),
      .hdr_o           (hdr_o),
      .hdr_ready_i     (hdr_ready_i),
      .hdr_push_o      (hdr_push)
  );

  // ===========================================================================
  // Tag and FCS removal
  // ===========================================================================

  logic        untag_valid;
  sl_rx_beat_t untag_beat;

  sl_rx_untag u_untag (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .link_up_i   (link_up_i),
      .beat_valid_i(hdr_beat_valid),
      .beat_i      (hdr_beat),
      .beat_valid_o(untag_valid),
      .beat_o      (untag_beat)
  );

  logic        fcs_valid;
  sl_rx_beat_t fcs_beat;

  sl_rx_fcs u_fcs (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .link_up_i   (link_up_i),
      .beat_valid_i(untag_valid),
      .beat_i      (untag_beat),
      .beat_valid_o(fcs_valid),
      .beat_o      (fcs_beat)
  );

  // ===========================================================================
  // Fragment join
  // ===========================================================================

  logic        join_valid;
  sl_rx_beat_t join_beat;
  sl_rx_rest_t join_rest;

  sl_rx_join u_join (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .link_up_i   (link_up_i),
      .beat_valid_i(fcs_valid),
      .beat_i      (fcs_beat),
      .beat_valid_o(join_valid),
      .beat_o      (join_beat),
      .rest_o      (join_rest)
  );

  // ===========================================================================
  // Cells
  // ===========================================================================

  sl_rx_pack u_pack (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .link_up_i       (link_up_i),
      .beat_valid_i    (join_valid),
      .beat_i          (join_beat),
      .rest_i          (join_rest),
      .reserve_i       (reserve),
      .cell_room_o     (cell_room),
      .cell_room_pair_o(cell_room_pair),
      .cell_valid_o    (cell_valid_o),
      .cell_o          (cell_o),
      .cell_ready_i    (cell_ready_i),
      .cell_free_i     (cell_free_i)
  );

  // ===========================================================================
  // Delimiter count
  // ===========================================================================

  // Counts the delimiters that produce a header record, at the first word
  // where that is certain, and publishes the count in Gray code for the core.
  // The count restarts while the link is down, which covers a reset of
  // either side.
  logic [FrameNumW-1:0] sfd_count_q;
  logic [FrameNumW-1:0] sfd_count_d;
  logic [FrameNumW-1:0] sfd_gray_q;

  assign sfd_count_d = sfd_count_q + FrameNumW'(hdr_push);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sfd_count_q <= '0;
      sfd_gray_q  <= '0;
    end else if (!link_up_i) begin
      sfd_count_q <= '0;
      sfd_gray_q  <= '0;
    end else begin
      sfd_count_q <= sfd_count_d;
      sfd_gray_q  <= sfd_count_d ^ (sfd_count_d >> 1);
    end
  end

  assign sfd_gray_o = sfd_gray_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT(HdrPushOnlyReady, hdr_valid_o |-> link_up_i, clk_i, rst_n_i)
  `SL_ASSERT(NoPushWhileDown, !link_up_i |-> !(hdr_valid_o || cell_valid_o || estop_valid_o),
             clk_i, rst_n_i)
  `SL_ASSERT(HdrNotVoidAndTagged, hdr_valid_o && hdr_o.void_rec |-> !hdr_o.rtag_valid, clk_i,
             rst_n_i)
  `SL_ASSERT_KNOWN(CellValidKnown, cell_valid_o, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(HdrValidKnown, hdr_valid_o, clk_i, rst_n_i)
  `SL_ASSERT_KNOWN(EstopValidKnown, estop_valid_o, clk_i, rst_n_i)
  `SL_ASSERT(SfdGrayStep, $onehot0(sfd_gray_q ^ $past(sfd_gray_q)) || (sfd_gray_q == '0), clk_i,
             rst_n_i)

endmodule
