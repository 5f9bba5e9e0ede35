// =============================================================================
// regfile_1r1w_model.sv: behavioural model of a two-port register file macro
// =============================================================================

// A set bit of the write mask writes that bit. A read of the word being
// written in the same cycle reads X, and with the read enable low the read
// data holds. Both clocks must be one clock for the clash check to hold.

module regfile_1r1w_model #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 128
) (
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(Depth)-1:0] waddr_in,
    input  logic [        Width-1:0] wdata_in,
    input  logic [        Width-1:0] wmask_in,
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(Depth)-1:0] raddr_in,
    output logic [        Width-1:0] rdata_out
);

  logic [Width-1:0] mem[Depth];

  // Write port
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      $error("%m: unknown write enable or address");
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read port
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
      $error("%m: unknown read enable or address");
    end else if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule
