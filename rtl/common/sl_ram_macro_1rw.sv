// =============================================================================
// sl_ram_macro_1rw.sv: single-port RAM tiled from ASAP7 macros
// =============================================================================

module sl_ram_macro_1rw #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  // ---------------------------------------------------------------------------
  // Macro shapes
  // ---------------------------------------------------------------------------

  // Outlines are in units of 0.1 um, with a placement halo on every side
  localparam int unsigned NumShapes = 9;
  localparam int unsigned Halo = 20;

  localparam int unsigned ShapeDepth[NumShapes] = '{256, 256, 256, 2048, 128, 64, 64, 64, 64};
  localparam int unsigned ShapeWidth[NumShapes] = '{256, 32, 34, 39, 64, 256, 21, 25, 28};
  localparam int unsigned ShapeSizeX[NumShapes] = '{333, 84, 89, 203, 167, 333, 55, 131, 146};
  localparam int unsigned ShapeSizeY[NumShapes] = '{840, 420, 420, 1666, 216, 468, 112, 60, 60};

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

  logic [TileAddrW-1:0] tile_addr;
  logic [    BankW-1:0] bank;
  logic [     RowW-1:0] wdata_row;
  logic [     RowW-1:0] rdata_row [NumBanks];

  if (NumBanks > 1) begin : g_banked
    assign tile_addr = addr_i[TileAddrW-1:0];
    assign bank      = addr_i[AddrW-1:TileAddrW];
  end else begin : g_single
    assign tile_addr = TileAddrW'(addr_i);
    assign bank      = '0;
  end

  assign wdata_row = RowW'(wdata_i);

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic ce;

    assign ce = req_i && (bank == BankW'(b));

    for (genvar s = 0; s < NumSlices; s++) begin : g_slice
      logic [TileWidth-1:0] wd;
      logic [TileWidth-1:0] rd;

      assign wd = wdata_row[s*TileWidth+:TileWidth];
      assign rdata_row[b][s*TileWidth+:TileWidth] = rd;

      case (Shape)
        0: begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        1: begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        2: begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        3: begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        4: begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        5: begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        6: begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        7: begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
        8: begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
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
      if (req_i && !we_i) begin
        rd_bank_q <= bank;
      end
    end

    assign rdata_o = rdata_row[rd_bank_q][Width-1:0];
  end else begin : g_direct
    assign rdata_o = rdata_row[0][Width-1:0];
  end

endmodule
