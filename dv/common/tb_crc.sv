// =============================================================================
// tb_crc.sv: testbench of the CRC-32 functions
// =============================================================================

module tb_crc;

  import sl_crc_pkg::*;
  import tb_verdict_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned NumRandom = 4000;
  localparam int unsigned NumFrames = 200;
  localparam logic [31:0] CheckValue = 32'hCBF4_3926;
  localparam logic [31:0] GoodResidue = 32'hDEBB_20E3;

  int unsigned errors = 0;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Bit-serial form: the feedback bit is taken before the shift, one data bit
  // at a time, least significant bit of each byte first
  function automatic logic [31:0] ref_byte(logic [31:0] crc, logic [7:0] data);
    logic feedback;
    for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
      feedback = crc[0] ^ data[bit_idx];
      crc = {1'b0, crc[31:1]};
      if (feedback) crc = crc ^ 32'hEDB8_8320;
    end
    return crc;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("%s", msg);
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  initial begin
    logic        [31:0] crc;
    logic        [31:0] expected;
    logic        [63:0] data;
    logic        [ 7:0] frame    [$];
    int unsigned        len;
    int unsigned        pos;

    // Standard check value of "123456789"
    crc = CrcInit;
    crc = crc32_step(crc, "87654321", 4'd8);
    crc = crc32_step(crc, 64'(8'h39), 4'd1);
    if (~crc != CheckValue) fail($sformatf("check value %08x, expected %08x", ~crc, CheckValue));

    crc = CrcInit;
    expected = 32'hFFFF_FFFF;
    for (int idx = 0; idx < 9; idx++) begin
      expected = ref_byte(expected, 8'h31 + 8'(idx));
      crc = crc32_byte(crc, 8'h31 + 8'(idx));
    end
    if (~expected != CheckValue) fail("reference model misses the check value");
    if (~crc != CheckValue) fail($sformatf("byte form check value %08x", ~crc));

    // Random registers and data, every length
    for (int iter = 0; iter < NumRandom; iter++) begin
      crc  = $urandom;
      data = {$urandom, $urandom};
      for (int nbytes = 1; nbytes <= 8; nbytes++) begin
        expected = crc;
        for (int idx = 0; idx < nbytes; idx++) expected = ref_byte(expected, data[8*idx+:8]);
        if (crc32_step(crc, data, 4'(nbytes)) != expected) begin
          fail($sformatf(
               "step crc %08x data %016x nbytes %0d: %08x, expected %08x",
               crc,
               data,
               nbytes,
               crc32_step(
                   crc, data, 4'(nbytes)
               ),
               expected
               ));
        end
      end
      if (crc32_byte(crc, data[7:0]) != ref_byte(crc, data[7:0])) begin
        fail($sformatf("byte crc %08x data %02x", crc, data[7:0]));
      end
      if (crc32_step(crc, data, 4'd0) != crc) fail("nbytes 0 changed the register");
    end

    // Frames with their FCS, sent low byte first, leave the residue
    for (int iter = 0; iter < NumFrames; iter++) begin
      len = $urandom_range(60, 300);
      frame.delete();
      for (int idx = 0; idx < len; idx++) frame.push_back(8'($urandom));
      expected = 32'hFFFF_FFFF;
      foreach (frame[idx]) expected = ref_byte(expected, frame[idx]);
      expected = ~expected;
      for (int idx = 0; idx < 4; idx++) frame.push_back(expected[8*idx+:8]);

      crc = CrcInit;
      for (int base = 0; base < frame.size(); base += 8) begin
        data = '0;
        for (int idx = 0; idx < 8 && base + idx < frame.size(); idx++) begin
          data[8*idx+:8] = frame[base+idx];
        end
        crc = crc32_step(crc, data, 4'((frame.size() - base) > 8 ? 8 : frame.size() - base));
      end
      if (crc != GoodResidue) fail($sformatf("frame of %0d bytes left %08x", len, crc));
      if (CrcResidue != GoodResidue) fail("residue constant differs");

      // One corrupted byte must not leave the residue
      pos = $urandom_range(frame.size() - 1);
      frame[pos] ^= 8'(1 << $urandom_range(7));
      crc = CrcInit;
      foreach (frame[idx]) crc = crc32_byte(crc, frame[idx]);
      if (crc == GoodResidue) fail("corrupted frame left the residue");
    end

    end_test(errors, $sformatf("%0d errors", errors));
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin
    #1_000_000;
    $display("TEST FAILED: watchdog");
    $fatal(1, "tb_crc watchdog");
  end

endmodule
