// =============================================================================
// sl_ram_macro_1r1w.sv: two-port RAM tiled from ASAP7 register files
// =============================================================================

module sl_ram_macro_1r1w #(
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
  // Macro shapes
  // ---------------------------------------------------------------------------

  // Outlines are in units of 0.1 um, with a placement halo on every side
  localparam int unsigned NumShapes = 3;
  localparam int unsigned Halo = 20;

  localparam int unsigned ShapeDepth[NumShapes] = '{128, 64, 32};
  localparam int unsigned ShapeWidth[NumShapes] = '{64, 64, 46};
  localparam int unsigned ShapeSizeX[NumShapes] = '{84, 84, 61};
  localparam int unsigned ShapeSizeY[NumShapes] = '{336, 280, 168};

  // The tiling of least placed area wins, and the first listed on a tie
  function automatic int unsigned best_shape();
    int unsigned best = 0;
    int unsigned best_area = 0;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      int unsigned tiles;
      int unsigned area;
      tiles = ((Depth + ShapeDepth[shape] - 1) / ShapeDepth[shape]) *
          ((Width + ShapeWidth[shape] - 1) / ShapeWidth[shape]);
      area = tiles * (ShapeSizeX[shape] + 2 * Halo) * (ShapeSizeY[shape] + 2 * Halo);
      if (shape == 0 || area < best_area) begin
        best = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int unsigned Shape = best_shape();
  localparam int unsigned TileDepth = ShapeDepth[Shape];
  localparam int unsigned TileWidth = ShapeWidth[Shape];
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
