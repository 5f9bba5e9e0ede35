// =============================================================================
// sl_ram_shape_pkg.sv: RAM macro outlines and tiling choice
// =============================================================================

package sl_ram_shape_pkg;

  // Outlines are in units of 0.1 um, with a placement halo on every side
  localparam int unsigned Halo = 20;

  // ---------------------------------------------------------------------------
  // Single-port SRAM macros
  // ---------------------------------------------------------------------------

  localparam int unsigned NumSramShapes = 9;

  localparam int unsigned SramDepth[NumSramShapes] = '{256, 256, 256, 2048, 128, 64, 64, 64, 64};
  localparam int unsigned SramWidth[NumSramShapes] = '{256, 32, 34, 39, 64, 256, 21, 25, 28};
  localparam int unsigned SramSizeX[NumSramShapes] = '{333, 84, 89, 203, 167, 333, 55, 131, 146};
  localparam int unsigned SramSizeY[NumSramShapes] = '{840, 420, 420, 1666, 216, 468, 112, 60, 60};

  // ---------------------------------------------------------------------------
  // Two-port register files
  // ---------------------------------------------------------------------------

  localparam int unsigned NumRegfileShapes = 3;

  localparam int unsigned RegfileDepth[NumRegfileShapes] = '{128, 64, 32};
  localparam int unsigned RegfileWidth[NumRegfileShapes] = '{64, 64, 46};
  localparam int unsigned RegfileSizeX[NumRegfileShapes] = '{84, 84, 61};
  localparam int unsigned RegfileSizeY[NumRegfileShapes] = '{336, 280, 168};

  // ---------------------------------------------------------------------------
  // Tiling choice
  // ---------------------------------------------------------------------------

  function automatic int unsigned placed_area(int unsigned depth, int unsigned width,
                                              int unsigned tile_depth, int unsigned tile_width,
                                              int unsigned size_x, int unsigned size_y);
    int unsigned tiles;
    tiles = ((depth + tile_depth - 1) / tile_depth) * ((width + tile_width - 1) / tile_width);
    return tiles * (size_x + 2 * Halo) * (size_y + 2 * Halo);
  endfunction

  // The tiling of least placed area wins, and the first listed on a tie
  function automatic int unsigned sram_shape(int unsigned depth, int unsigned width);
    int unsigned best = 0;
    int unsigned best_area = 0;
    for (int unsigned shape = 0; shape < NumSramShapes; shape++) begin
      int unsigned area;
      area = placed_area(depth, width, SramDepth[shape], SramWidth[shape], SramSizeX[shape],
                         SramSizeY[shape]);
      if (shape == 0 || area < best_area) begin
        best = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic int unsigned regfile_shape(int unsigned depth, int unsigned width);
    int unsigned best = 0;
    int unsigned best_area = 0;
    for (int unsigned shape = 0; shape < NumRegfileShapes; shape++) begin
      int unsigned area;
      area = placed_area(
          depth,
          width,
          RegfileDepth[shape],
          RegfileWidth[shape],
          RegfileSizeX[shape],
          RegfileSizeY[shape]
      );
      if (shape == 0 || area < best_area) begin
        best = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
