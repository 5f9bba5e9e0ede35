// =============================================================================
// sl_ram_macro_1r1w.sv: two-port RAM tiled from ASAP7 register files
// =============================================================================

module sl_ram_macro_1r1w
  import sl_ram_shape_pkg::*;
#(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

  // ---------------------------------------------------------------------------
  // Tiling
  // ---------------------------------------------------------------------------

  localparam int unsigned Shape = regfile_shape(Depth, Width);
  localparam int unsigned TileDepth = RegfileDepth[Shape];
  localparam int unsigned TileWidth = RegfileWidth[Shape];
  localparam int unsigned TileAddrW = $clog2(TileDepth);
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned NumBanks = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned NumSlices = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1;
  localparam int unsigned RowW = NumSlices * TileWidth;

  // ---------------------------------------------------------------------------
  // Address split
  // ---------------------------------------------------------------------------

  logic [TileAddrW-1:0] tile_waddr;
  logic [TileAddrW-1:0] tile_raddr;
  logic [    BankW-1:0] wbank;
  logic [    BankW-1:0] rbank;
  logic [     RowW-1:0] wdata_row;
  logic [     RowW-1:0] rdata_row  [NumBanks];

  if (NumBanks > 1) begin : g_banked
    assign tile_waddr = waddr_i[TileAddrW-1:0];
    assign tile_raddr = raddr_i[TileAddrW-1:0];
    assign wbank      = waddr_i[AddrW-1:TileAddrW];
    assign rbank      = raddr_i[AddrW-1:TileAddrW];
  end else begin : g_single
    assign tile_waddr = TileAddrW'(waddr_i);
    assign tile_raddr = TileAddrW'(raddr_i);
    assign wbank      = '0;
    assign rbank      = '0;
  end

  assign wdata_row = RowW'(wdata_i);

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------

  // Both clocks of a register file run from the one clock, and every bit of a
  // word is written, so the write mask is held high
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic wen;
    logic ren;

    assign wen = we_i && (wbank == BankW'(b));
    assign ren = re_i && (rbank == BankW'(b));

    for (genvar s = 0; s < NumSlices; s++) begin : g_slice
      logic [TileWidth-1:0] wd;
      logic [TileWidth-1:0] rd;

      assign wd = wdata_row[s*TileWidth+:TileWidth];
      assign rdata_row[b][s*TileWidth+:TileWidth] = rd;

      case (Shape)
        0: begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (tile_waddr),
              .wdata_in (wd),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (tile_raddr),
              .rdata_out(rd)
          );
        end
        1: begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (tile_waddr),
              .wdata_in (wd),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (tile_raddr),
              .rdata_out(rd)
          );
        end
        2: begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (tile_waddr),
              .wdata_in (wd),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (tile_raddr),
              .rdata_out(rd)
          );
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  // The bank of the last read steers the output, so that it holds while other
  // banks are written
  if (NumBanks > 1) begin : g_select
    logic [BankW-1:0] rd_bank_q;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rd_bank_q <= rbank;
      end
    end

    assign rdata_o = rdata_row[rd_bank_q][Width-1:0];
  end else begin : g_direct
    assign rdata_o = rdata_row[0][Width-1:0];
  end

endmodule
