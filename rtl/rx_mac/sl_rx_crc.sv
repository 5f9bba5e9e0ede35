// =============================================================================
// sl_rx_crc.sv: FCS and mCRC checks, wire length and errors
// =============================================================================

`include "sl_assert.svh"

module sl_rx_crc
  import sl_pkg::*;
  import sl_rx_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_n_i,
    input  logic                word_valid_i,
    input  sl_rx_word_t         word_i,
    input  sl_rx_start_t        start_i,
    output logic                word_valid_o,
    output sl_rx_word_t         word_o,
    output sl_rx_start_t        start_o,
    output sl_rx_check_t        check_o,
    output sl_rx_check_t        check_now_o,
    output logic         [31:0] crc_base_o
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Last four bytes before the end of the word, reaching into the previous
  // word when the last one holds fewer than four
  function automatic logic [31:0] trailer_bytes(
      logic [XgmiiDataW-1:0] data, logic [XgmiiDataW-1:0] prev, logic [WordByteW-1:0] nbytes);
    logic [2*XgmiiDataW-1:0] window;
    logic [31:0] result;
    window = {data, prev};
    result = '0;
    for (int count = 0; count <= WordBytes; count++) begin
      if (nbytes == WordByteW'(count)) begin
        result = window[8*(count+WordBytes-4)+:32];
      end
    end
    return result;
  endfunction

  logic         [    31:0] crc_q;
  logic         [    31:0] crc_base;
  logic         [    31:0] crc_d;
  logic         [    31:0] seed_q;
  logic         [    31:0] seed_d;
  logic         [    31:0] trailer;
  logic                    pre_q;
  logic                    pre_d;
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

  // A continuation goes on from the register that the last preemptable
  // fragment left before its trailer
  always_comb begin
    if (!word_i.first) begin
      crc_base = crc_q;
    end else if (start_i.kind == FramePreCont) begin
      crc_base = seed_q;
    end else begin
      crc_base = sl_crc_pkg::CrcInit;
    end
  end

  assign crc_d   = sl_crc_pkg::crc32_step(crc_base, word_i.data, 4'(word_i.nbytes));

  // ===========================================================================
  // Seed of the next continuation
  // ===========================================================================

  // The register before the trailer is recovered from the trailer itself,
  // which is valid whenever the mCRC matched. The seed is taken from every
  // preemptable fragment, because only a continuation of a frame whose last
  // fragment matched is ever appended.
  assign trailer = trailer_bytes(word_i.data, word_q.data, word_i.nbytes);
  assign seed_d  = ~trailer ^ McrcXor;
  assign pre_d   = word_i.first ? (start_i.kind != FrameExpress) : pre_q;

  // The length saturates, which is enough for the oversize check
  assign len_sum = {1'b0, (word_i.first ? '0 : len_q)} + (LenW + 1)'(word_i.nbytes);
  assign len_d   = len_sum[LenW] ? LenMax : len_sum[LenW-1:0];
  assign err_d   = (word_i.first ? start_i.pre_err : err_q) | word_i.err;

  // Checks of the frame up to the word entering now
  sl_rx_check_t check_d;

  assign check_d.xgmii_err = err_d;
  assign check_d.fcs_ok    = (crc_d == sl_crc_pkg::CrcResidue);
  assign check_d.mcrc_ok   = (crc_d == McrcResidue);
  assign check_d.wire_len  = len_d;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= word_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_i) begin
      crc_q   <= crc_d;
      len_q   <= len_d;
      err_q   <= err_d;
      pre_q   <= pre_d;
      word_q  <= word_i;
      check_q <= check_d;
      if (word_i.first) begin
        start_q <= start_i;
      end
      if (word_i.last && pre_d) begin
        seed_q <= seed_d;
      end
    end
  end

  assign word_valid_o = valid_q;
  assign word_o       = word_q;
  assign start_o      = start_q;
  assign check_o      = check_q;
  assign check_now_o  = check_d;
  assign crc_base_o   = crc_base;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `SL_ASSERT_KNOWN(WordValidKnown, word_valid_i, clk_i, rst_n_i)

endmodule
