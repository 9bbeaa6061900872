// Memory macros of the ASAP7 platform
package ntv_ram_pkg;

  // Arrays up to this size stay flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  typedef enum logic [2:0] {
    FLOPS,
    RAM_64X256,
    RAM_128X64,
    RAM_256X32,
    RAM_256X256,
    REGFILE_32X46,
    REGFILE_64X64,
    REGFILE_128X64
  } macro_e;

  // Words of one macro
  function automatic int unsigned macro_depth(macro_e macro);
    case (macro)
      RAM_64X256: return 64;
      RAM_128X64: return 128;
      RAM_256X32: return 256;
      RAM_256X256: return 256;
      REGFILE_32X46: return 32;
      REGFILE_64X64: return 64;
      REGFILE_128X64: return 128;
      default: return 1;
    endcase
  endfunction

  // Bits of one macro word
  function automatic int unsigned macro_width(macro_e macro);
    case (macro)
      RAM_64X256: return 256;
      RAM_128X64: return 64;
      RAM_256X32: return 32;
      RAM_256X256: return 256;
      REGFILE_32X46: return 46;
      REGFILE_64X64: return 64;
      REGFILE_128X64: return 64;
      default: return 1;
    endcase
  endfunction

  // Footprint from the LEF views with the 2 um placement halo, in hundredths of a square micron
  function automatic int unsigned macro_area(macro_e macro);
    case (macro)
      RAM_64X256: return 189230;
      RAM_128X64: return 53043;
      RAM_256X32: return 56856;
      RAM_256X256: return 327800;
      REGFILE_32X46: return 20966;
      REGFILE_64X64: return 39552;
      REGFILE_128X64: return 46474;
      default: return 0;
    endcase
  endfunction

  // Area of a width by depth array tiled onto one macro
  function automatic int unsigned tile_area(int unsigned width, int unsigned depth, macro_e macro);
    int unsigned columns;
    int unsigned rows;
    columns = (width + macro_width(macro) - 1) / macro_width(macro);
    rows = (depth + macro_depth(macro) - 1) / macro_depth(macro);
    return columns * rows * macro_area(macro);
  endfunction

endpackage
