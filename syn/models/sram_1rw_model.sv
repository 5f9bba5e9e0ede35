// =============================================================================
// sram_1rw_model.sv: behavioural model of a single-port RAM macro
// =============================================================================

// The read data of a write cycle is not given by the macro's timing model, so
// it reads X here, and callers that lean on it fail. With the chip enable low
// the read data holds.

module sram_1rw_model #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(Depth)-1:0] addr_in,
    input  logic [        Width-1:0] wd_in,
    output logic [        Width-1:0] rd_out
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      rd_out <= 'x;
      $error("%m: unknown chip enable, write enable or address");
    end else if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
