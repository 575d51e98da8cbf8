// Macro shapes and tiling arithmetic of the RAM wrappers.
package cfe_ram_pkg;

  localparam int unsigned MaxFlopBits = 4096;

  // ONE-PORT SHAPES
  localparam int unsigned Ram256x256 = 0;
  localparam int unsigned Ram64x256 = 1;
  localparam int unsigned Ram128x64 = 2;
  localparam int unsigned Ram2048x39 = 3;
  localparam int unsigned Ram256x32 = 4;
  localparam int unsigned Ram256x34 = 5;
  localparam int unsigned Ram64x21 = 6;
  localparam int unsigned Ram64x25 = 7;
  localparam int unsigned Ram64x28 = 8;
  localparam int unsigned RamShapes = Ram64x28 + 1;

  // REGISTER FILE SHAPES
  localparam int unsigned Rf128x64 = 0;
  localparam int unsigned Rf64x64 = 1;
  localparam int unsigned Rf32x46 = 2;

  // SHAPE TABLES
  // A table holds the depth, width and cost of each shape, and unused entries
  // are left zero. Plain vectors are used because Icarus takes no struct fields
  // in constant functions, and the RAM-mapping check runs under Icarus.
  localparam int unsigned FieldW = 32;
  localparam int unsigned ShapeW = 3 * FieldW;
  localparam int unsigned MaxShapes = RamShapes;

  typedef logic [MaxShapes*ShapeW-1:0] shape_table_t;

  function automatic shape_table_t with_shape(shape_table_t macros, int unsigned shape,
                                              int unsigned depth, int unsigned width,
                                              int unsigned cost);
    shape_table_t updated;
    updated = macros;
    updated[shape*ShapeW+:ShapeW] = {cost, width, depth};
    return updated;
  endfunction

  function automatic int unsigned shape_depth(shape_table_t macros, int unsigned shape);
    return macros[shape*ShapeW+:FieldW];
  endfunction

  function automatic int unsigned shape_width(shape_table_t macros, int unsigned shape);
    return macros[shape*ShapeW+FieldW+:FieldW];
  endfunction

  function automatic int unsigned shape_cost(shape_table_t macros, int unsigned shape);
    return macros[shape*ShapeW+2*FieldW+:FieldW];
  endfunction

  // Cost is the footprint with its 2 um halo plus a fixed 400 um2 per macro
  // for power straps and pin access, which keeps wide arrays off the 64-deep
  // slivers.
  function automatic shape_table_t ram_table();
    shape_table_t macros;
    macros = '0;
    macros = with_shape(macros, Ram256x256, 256, 256, 3678);
    macros = with_shape(macros, Ram64x256, 64, 256, 2292);
    macros = with_shape(macros, Ram128x64, 128, 64, 930);
    macros = with_shape(macros, Ram2048x39, 2048, 39, 4551);
    macros = with_shape(macros, Ram256x32, 256, 32, 969);
    macros = with_shape(macros, Ram256x34, 256, 34, 995);
    macros = with_shape(macros, Ram64x21, 64, 21, 545);
    macros = with_shape(macros, Ram64x25, 64, 25, 571);
    macros = with_shape(macros, Ram64x28, 64, 28, 586);
    return macros;
  endfunction

  function automatic shape_table_t rf_table();
    shape_table_t macros;
    macros = '0;
    macros = with_shape(macros, Rf128x64, 128, 64, 865);
    macros = with_shape(macros, Rf64x64, 64, 64, 796);
    macros = with_shape(macros, Rf32x46, 32, 46, 610);
    return macros;
  endfunction

  // TILING
  function automatic bit use_macro(int unsigned depth, int unsigned width);
    return depth * width > MaxFlopBits;
  endfunction

  function automatic int unsigned tile_rows(int unsigned depth, int unsigned macro_depth);
    return (depth + macro_depth - 1) / macro_depth;
  endfunction

  function automatic int unsigned tile_cols(int unsigned width, int unsigned macro_width);
    return (width + macro_width - 1) / macro_width;
  endfunction

  function automatic int unsigned tile_count(int unsigned depth, int unsigned width,
                                             int unsigned macro_depth, int unsigned macro_width);
    return tile_rows(depth, macro_depth) * tile_cols(width, macro_width);
  endfunction

  function automatic int unsigned tile_cost(shape_table_t macros, int unsigned shape,
                                            int unsigned depth, int unsigned width);
    return tile_count(depth, width, shape_depth(macros, shape), shape_width(macros, shape)) *
        shape_cost(macros, shape);
  endfunction

  // Cheapest shape of a table, the earlier one on a tie
  function automatic int unsigned best_shape(shape_table_t macros, int unsigned depth,
                                             int unsigned width);
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < MaxShapes; shape++) begin
      if (shape_depth(macros, shape) != 0) begin
        if (tile_cost(macros, shape, depth, width) < tile_cost(macros, best, depth, width)) begin
          best = shape;
        end
      end
    end
    return best;
  endfunction

endpackage
