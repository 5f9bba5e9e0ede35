// =============================================================================
// sl_ram_macro_1rw.sv: single-port RAM tiled from ASAP7 macros
// =============================================================================

module sl_ram_macro_1rw
  import sl_ram_shape_pkg::*;
#(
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
  // Tiling
  // ---------------------------------------------------------------------------

  localparam int unsigned Shape = sram_shape(Depth, Width);
  localparam int unsigned TileDepth = SramDepth[Shape];
  localparam int unsigned TileWidth = SramWidth[Shape];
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
