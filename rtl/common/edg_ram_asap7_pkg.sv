package edg_ram_asap7_pkg;

  // macro shapes with simulation models in syn/macro_models, single-port RAMs first
  localparam int unsigned SHAPE_64X256 = 0;
  localparam int unsigned SHAPE_256X256 = 1;
  localparam int unsigned SHAPE_2048X39 = 2;
  localparam int unsigned SHAPE_256X32 = 3;
  localparam int unsigned SHAPE_32X46 = 4;
  localparam int unsigned SHAPE_64X64 = 5;

  function automatic int unsigned shape_depth(input int unsigned shape);
    case (shape)
      SHAPE_64X256: return 64;
      SHAPE_256X256: return 256;
      SHAPE_2048X39: return 2048;
      SHAPE_256X32: return 256;
      SHAPE_32X46: return 32;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned shape);
    case (shape)
      SHAPE_64X256: return 256;
      SHAPE_256X256: return 256;
      SHAPE_2048X39: return 39;
      SHAPE_256X32: return 32;
      SHAPE_32X46: return 46;
      default: return 64;
    endcase
  endfunction

  // footprint in square nm, the SIZE of each macro in its LEF in $FLOW_HOME/platforms/asap7/lef
  function automatic longint unsigned shape_footprint(input int unsigned shape);
    case (shape)
      SHAPE_64X256: return 64'd33250 * 64'd46800;
      SHAPE_256X256: return 64'd33250 * 64'd84000;
      SHAPE_2048X39: return 64'd20330 * 64'd166600;
      SHAPE_256X32: return 64'd8360 * 64'd42000;
      SHAPE_32X46: return 64'd6080 * 64'd16800;
      default: return 64'd8360 * 64'd28000;
    endcase
  endfunction

  function automatic longint unsigned shape_macros(input int unsigned shape, input int unsigned depth,
                                                   input int unsigned width);
    int unsigned rows;
    int unsigned columns;
    rows    = (depth + shape_depth(shape) - 1) / shape_depth(shape);
    columns = (width + shape_width(shape) - 1) / shape_width(shape);
    return 64'(rows) * 64'(columns);
  endfunction

  function automatic longint unsigned shape_area(input int unsigned shape, input int unsigned depth,
                                                 input int unsigned width);
    return shape_macros(shape, depth, width) * shape_footprint(shape);
  endfunction

  // least macro area among shapes first to last, then fewest macros, then the earlier shape
  function automatic int unsigned best_shape(input int unsigned first, input int unsigned last,
                                             input int unsigned depth, input int unsigned width);
    int unsigned best;
    logic        less_area;
    logic        same_area;
    logic        fewer_macros;
    best = first;
    for (int unsigned shape = first + 1; shape <= last; shape++) begin
      less_area    = shape_area(shape, depth, width) < shape_area(best, depth, width);
      same_area    = shape_area(shape, depth, width) == shape_area(best, depth, width);
      fewer_macros = shape_macros(shape, depth, width) < shape_macros(best, depth, width);
      if (less_area || (same_area && fewer_macros)) best = shape;
    end
    return best;
  endfunction

endpackage
