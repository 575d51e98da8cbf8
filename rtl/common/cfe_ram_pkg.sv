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
  localparam int unsigned RfShapes = Rf32x46 + 1;

  function automatic int unsigned ram_depth(int unsigned shape);
    case (shape)
      Ram256x256: return 256;
      Ram64x256: return 64;
      Ram128x64: return 128;
      Ram2048x39: return 2048;
      Ram256x32: return 256;
      Ram256x34: return 256;
      Ram64x21: return 64;
      Ram64x25: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned ram_width(int unsigned shape);
    case (shape)
      Ram256x256: return 256;
      Ram64x256: return 256;
      Ram128x64: return 64;
      Ram2048x39: return 39;
      Ram256x32: return 32;
      Ram256x34: return 34;
      Ram64x21: return 21;
      Ram64x25: return 25;
      default: return 28;
    endcase
  endfunction

  // Cost is the footprint with its 2 um halo plus a fixed 400 um2 per macro
  // for power straps and pin access, which keeps wide arrays off the 64-deep
  // slivers.
  function automatic int unsigned ram_cost(int unsigned shape);
    case (shape)
      Ram256x256: return 3678;
      Ram64x256: return 2292;
      Ram128x64: return 930;
      Ram2048x39: return 4551;
      Ram256x32: return 969;
      Ram256x34: return 995;
      Ram64x21: return 545;
      Ram64x25: return 571;
      default: return 586;
    endcase
  endfunction

  function automatic int unsigned rf_depth(int unsigned shape);
    case (shape)
      Rf128x64: return 128;
      Rf64x64:  return 64;
      default:  return 32;
    endcase
  endfunction

  function automatic int unsigned rf_width(int unsigned shape);
    case (shape)
      Rf128x64: return 64;
      Rf64x64:  return 64;
      default:  return 46;
    endcase
  endfunction

  function automatic int unsigned rf_cost(int unsigned shape);
    case (shape)
      Rf128x64: return 865;
      Rf64x64:  return 796;
      default:  return 610;
    endcase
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

  function automatic int unsigned best_ram_shape(int unsigned depth, int unsigned width);
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < RamShapes; shape++) begin
      if (tile_count(
              depth, width, ram_depth(shape), ram_width(shape)
          ) * ram_cost(
              shape
          ) < tile_count(
              depth, width, ram_depth(best), ram_width(best)
          ) * ram_cost(
              best
          )) begin
        best = shape;
      end
    end
    return best;
  endfunction

  function automatic int unsigned best_rf_shape(int unsigned depth, int unsigned width);
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < RfShapes; shape++) begin
      if (tile_count(
              depth, width, rf_depth(shape), rf_width(shape)
          ) * rf_cost(
              shape
          ) < tile_count(
              depth, width, rf_depth(best), rf_width(best)
          ) * rf_cost(
              best
          )) begin
        best = shape;
      end
    end
    return best;
  endfunction

endpackage
