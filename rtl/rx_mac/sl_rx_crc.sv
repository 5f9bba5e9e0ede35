// =============================================================================
// sl_rx_crc.sv: FCS check, wire length and error collection
// =============================================================================

`include "sl_assert.svh"

module sl_rx_crc
  import sl_pkg::*;
  import sl_rx_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_n_i,
    input  logic         word_valid_i,
    input  sl_rx_word_t  word_i,
    input  sl_rx_start_t start_i,
    output logic         word_valid_o,
    output sl_rx_word_t  word_o,
    output sl_rx_start_t start_o,
    output sl_rx_check_t check_o
);

  logic         [    31:0] crc_q;
  logic         [    31:0] crc_base;
  logic         [    31:0] crc_d;
  logic         [LenW-1:0] len_q;
  logic         [  LenW:0] len_sum;
  logic         [LenW-1:0] len_d;
  logic                    err_q;
  logic                    err_d;

  logic                    valid_q;
  sl_rx_word_t             word_q;
  sl_rx_start_t            start_q;
  sl_rx_check_t            check_q;

  // ===========================================================================
  // Running values
  // ===========================================================================

  assign crc_base = word_i.first ? sl_crc_pkg::CrcInit : crc_q;
  assign crc_d    = sl_crc_pkg::crc32_step(crc_base, word_i.data, 4'(word_i.nbytes));

  // The length saturates, which is enough for the oversize check
  assign len_sum = {1'b0, (word_i.first ? '0 : len_q)} + (LenW + 1)'(word_i.nbytes);
  assign len_d   = len_sum[LenW] ? LenMax : len_sum[LenW-1:0];
  assign err_d   = (word_i.first ? start_i.pre_err : err_q) | word_i.err;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= word_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_i) begin
      crc_q             <= crc_d;
      len_q             <= len_d;
      err_q             <= err_d;
      word_q            <= word_i;
      check_q.xgmii_err <= err_d;
      check_q.crc_err   <= (crc_d != sl_crc_pkg::CrcResidue);
      check_q.wire_len  <= len_d;
      if (word_i.first) begin
        start_q <= start_i;
      end
    end
  end

  assign word_valid_o = valid_q;
  assign word_o       = word_q;
  assign start_o      = start_q;
  assign check_o      = check_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_KNOWN(WordValidKnown, word_valid_i, clk_i, rst_n_i)

endmodule
