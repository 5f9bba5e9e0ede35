// =============================================================================
// sl_crc_pkg.sv: Ethernet CRC-32 functions
// =============================================================================

package sl_crc_pkg;

  // ===========================================================================
  // Constants
  // ===========================================================================

  // Constants for the MACs, which use a part of them
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [31:0] CrcPoly = 32'hEDB8_8320;
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;
  localparam logic [31:0] CrcResidue = 32'hDEBB_20E3;
  localparam int unsigned CrcStepBytes = 8;
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // One byte, least significant bit first
  // ===========================================================================

  function automatic logic [31:0] crc32_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] next;
    next = crc ^ {24'h0, data};
    for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
      next = (next >> 1) ^ (CrcPoly & {32{next[0]}});
    end
    return next;
  endfunction

  // ===========================================================================
  // Up to eight bytes, byte 0 in data[7:0]
  // ===========================================================================

  // Every prefix is computed as a flat XOR network and nbytes selects one at the
  // end, so the depth does not grow with a serial chain of muxes. nbytes outside
  // 1..8 leaves the register unchanged.
  function automatic logic [31:0] crc32_step(logic [31:0] crc, logic [63:0] data,
                                             logic [3:0] nbytes);
    logic [CrcStepBytes:0][31:0] prefix;
    logic [31:0] result;
    prefix[0] = crc;
    for (int byte_idx = 0; byte_idx < CrcStepBytes; byte_idx++) begin
      prefix[byte_idx+1] = crc32_byte(prefix[byte_idx], data[8*byte_idx+:8]);
    end
    result = crc;
    for (int count = 1; count <= CrcStepBytes; count++) begin
      if (nbytes == 4'(count)) begin
        result = prefix[count];
      end
    end
    return result;
  endfunction

endpackage
