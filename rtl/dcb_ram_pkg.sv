package dcb_ram_pkg;

  // arrays of this many bits or fewer stay in flops
  localparam int unsigned MACRO_LIMIT = 4096;

  // macros only in synthesis, because they have no simulation models
`ifdef DCB_MACROS
  localparam bit USE_MACROS = 1'b1;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  typedef enum logic [2:0] {
    RAM_FLOPS,
    RAM_256X256,
    RAM_2048X39,
    RAM_64X256,
    RAM_128X64,
    RAM_64X64,
    RAM_32X46
  } ram_macro_e;

  // macro for an array, by port style and depth
  function automatic ram_macro_e ram_macro(input bit two_port, input int unsigned depth,
                                           input int unsigned width);
    if (!USE_MACROS || depth * width <= MACRO_LIMIT) return RAM_FLOPS;
    // a two-port array shallower than 32 rows takes the first rows of the 32-row
    // register file, because flops for a line-wide array cost tens of thousands of cells
    if (two_port) begin
      case (depth)
        128: return RAM_128X64;
        64: return RAM_64X64;
        default: return (depth <= 32) ? RAM_32X46 : RAM_FLOPS;
      endcase
    end
    case (depth)
      256: return RAM_256X256;
      2048: return RAM_2048X39;
      64: return RAM_64X256;
      default: return RAM_FLOPS;
    endcase
  endfunction

  function automatic int unsigned macro_width(input ram_macro_e macro);
    case (macro)
      RAM_256X256, RAM_64X256: return 256;
      RAM_2048X39: return 39;
      RAM_128X64, RAM_64X64: return 64;
      RAM_32X46: return 46;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned macro_depth(input ram_macro_e macro);
    case (macro)
      RAM_256X256: return 256;
      RAM_2048X39: return 2048;
      RAM_64X256, RAM_64X64: return 64;
      RAM_128X64: return 128;
      RAM_32X46: return 32;
      default: return 1;
    endcase
  endfunction

  // macros placed side by side to cover the width
  function automatic int unsigned macro_columns(input ram_macro_e macro, input int unsigned width);
    return (width + macro_width(macro) - 1) / macro_width(macro);
  endfunction

endpackage
