package ff_ram_pkg;

  // flop arrays
  // A bit in flops is taken as 0.73 um2 with its share of write enables and read multiplexers,
  // from the PSS search's spectrum banks, which took about 1,500 um2 for 64 x 32 bits in flops.
  localparam int unsigned FlopBitArea = 73;
  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned MacroMinBits = 1024;

  // macro kinds
  localparam int unsigned KindRam = 0;
  localparam int unsigned KindRegfile = 1;

  // macro candidates
  localparam int unsigned NumMacros = 10;
  localparam int unsigned Ram256x256 = 0;
  localparam int unsigned Ram2048x39 = 1;
  localparam int unsigned Ram128x64 = 2;
  localparam int unsigned Ram256x32 = 3;
  localparam int unsigned Ram256x34 = 4;
  localparam int unsigned Ram256x128 = 5;
  localparam int unsigned Ram256x64 = 6;
  localparam int unsigned Regfile128x64 = 7;
  localparam int unsigned Regfile64x64 = 8;
  localparam int unsigned Regfile32x46 = 9;

  // placement halo on each side of a macro, in units of 0.01 um
  localparam int unsigned MacroHalo = 200;

  function automatic int unsigned macro_kind(int unsigned macro);
    case (macro)
      Regfile128x64, Regfile64x64, Regfile32x46: return KindRegfile;
      default: return KindRam;
    endcase
  endfunction

  function automatic int unsigned macro_depth(int unsigned macro);
    case (macro)
      Ram256x256: return 256;
      Ram2048x39: return 2048;
      Ram128x64: return 128;
      Ram256x32: return 256;
      Ram256x34: return 256;
      Ram256x128: return 256;
      Ram256x64: return 256;
      Regfile128x64: return 128;
      Regfile64x64: return 64;
      Regfile32x46: return 32;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned macro);
    case (macro)
      Ram256x256: return 256;
      Ram2048x39: return 39;
      Ram128x64: return 64;
      Ram256x32: return 32;
      Ram256x34: return 34;
      Ram256x128: return 128;
      Ram256x64: return 64;
      Regfile128x64: return 64;
      Regfile64x64: return 64;
      Regfile32x46: return 46;
      default: return 0;
    endcase
  endfunction

  // LEF size in units of 0.01 um
  function automatic int unsigned macro_size_x(int unsigned macro);
    case (macro)
      Ram256x256: return 3325;
      Ram2048x39: return 2033;
      Ram128x64: return 1672;
      Ram256x32: return 836;
      Ram256x34: return 893;
      Ram256x128: return 1672;
      Ram256x64: return 1672;
      Regfile128x64: return 836;
      Regfile64x64: return 836;
      Regfile32x46: return 608;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned macro_size_y(int unsigned macro);
    case (macro)
      Ram256x256: return 8400;
      Ram2048x39: return 16660;
      Ram128x64: return 2160;
      Ram256x32: return 4200;
      Ram256x34: return 4200;
      Ram256x128: return 8400;
      Ram256x64: return 4200;
      Regfile128x64: return 3360;
      Regfile64x64: return 2800;
      Regfile32x46: return 1680;
      default: return 0;
    endcase
  endfunction

  // footprint with its halo, in units of 0.01 um2
  function automatic int unsigned macro_area(int unsigned macro);
    int unsigned size_x;
    int unsigned size_y;
    size_x = macro_size_x(macro) + 2 * MacroHalo;
    size_y = macro_size_y(macro) + 2 * MacroHalo;
    return size_x * size_y / 100;
  endfunction

  function automatic int unsigned macro_rows(int unsigned macro, int unsigned depth);
    return (depth + macro_depth(macro) - 1) / macro_depth(macro);
  endfunction

  function automatic int unsigned macro_cols(int unsigned macro, int unsigned width);
    return (width + macro_width(macro) - 1) / macro_width(macro);
  endfunction

  function automatic int unsigned macro_tiles(int unsigned macro, int unsigned depth,
                                              int unsigned width);
    return macro_rows(macro, depth) * macro_cols(macro, width);
  endfunction

  function automatic int unsigned tiled_area(int unsigned macro, int unsigned depth,
                                             int unsigned width);
    return macro_tiles(macro, depth, width) * macro_area(macro);
  endfunction

  // smallest total footprint wins, then the smaller macro count, then the earlier entry
  function automatic int unsigned pick_macro(int unsigned kind, int unsigned depth,
                                             int unsigned width);
    int unsigned best;
    int unsigned best_area;
    int unsigned best_tiles;
    int unsigned area;
    int unsigned tiles;
    bit found;
    found = 1'b0;
    best = 0;
    best_area = 0;
    best_tiles = 0;
    for (int unsigned macro = 0; macro < NumMacros; macro++) begin
      if (macro_kind(macro) == kind) begin
        area  = tiled_area(macro, depth, width);
        tiles = macro_tiles(macro, depth, width);
        if (!found || area < best_area || (area == best_area && tiles < best_tiles)) begin
          best = macro;
          best_area = area;
          best_tiles = tiles;
          found = 1'b1;
        end
      end
    end
    return best;
  endfunction

  // Arrays below MacroMinBits stay in flops whatever the estimate. A macro would save at most
  // about 540 um2 there, too little for another block to place among the unit's logic.
  function automatic bit use_macro(int unsigned kind, int unsigned depth, int unsigned width);
    int unsigned bits;
    bits = depth * width;
    if (bits > FlopMaxBits) begin
      return 1'b1;
    end
    if (bits < MacroMinBits) begin
      return 1'b0;
    end
    return tiled_area(pick_macro(kind, depth, width), depth, width) < bits * FlopBitArea;
  endfunction

endpackage
