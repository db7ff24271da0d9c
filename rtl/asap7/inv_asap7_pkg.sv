// =============================================================================
// inv_asap7_pkg.sv : ASAP7 macro outlines and tile costing
// =============================================================================

package inv_asap7_pkg;

  // ===========================================================================
  // Macro outlines
  // ===========================================================================

  localparam int unsigned MAX_CANDIDATES = 9;

  // A tile's placed footprint adds the pin channel to its width and the
  // macro placement halo to both ends of its height.
  localparam longint unsigned CHANNEL_NM = 10_000;
  localparam longint unsigned HALO_NM = 2 * 2_000;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned x_nm;
    int unsigned y_nm;
  } macro_shape_t;

  // Unpacked on purpose. slang places the keyed entries of a packed array
  // pattern by position, where Verilator places them by index.
  typedef macro_shape_t macro_table_t[MAX_CANDIDATES];

  // ===========================================================================
  // Tile costing
  // ===========================================================================

  function automatic longint unsigned tile_count(int unsigned macro_depth, int unsigned macro_width,
                                                 int unsigned depth, int unsigned width);
    longint unsigned rows;
    longint unsigned cols;
    rows = (64'(depth) + 64'(macro_depth) - 1) / 64'(macro_depth);
    cols = (64'(width) + 64'(macro_width) - 1) / 64'(macro_width);
    return rows * cols;
  endfunction

  function automatic longint unsigned tiles_area(macro_shape_t shape, int unsigned depth,
                                                 int unsigned width);
    longint unsigned x_nm;
    longint unsigned y_nm;
    x_nm = 64'(shape.x_nm) + CHANNEL_NM;
    y_nm = 64'(shape.y_nm) + HALO_NM;
    return tile_count(shape.depth, shape.width, depth, width) * x_nm * y_nm;
  endfunction

  // Least placed area wins, then fewer tiles, then the earlier candidate.
  function automatic int unsigned cheapest(macro_table_t candidates, int unsigned count,
                                           int unsigned depth, int unsigned width);
    int unsigned best = 0;
    for (int unsigned index = 1; index < count; index++) begin
      longint unsigned area;
      longint unsigned best_area;
      logic smaller;
      logic fewer;
      area = tiles_area(candidates[index], depth, width);
      best_area = tiles_area(candidates[best], depth, width);
      smaller = area < best_area;
      fewer = (area == best_area) &&
          (tile_count(candidates[index].depth, candidates[index].width, depth, width) <
           tile_count(candidates[best].depth, candidates[best].width, depth, width));
      if (smaller || fewer) begin
        best = index;
      end
    end
    return best;
  endfunction

endpackage
