module edg_ram_1rw_asap7 #(
    parameter  int unsigned WIDTH  = 512,
    parameter  int unsigned DEPTH  = 2048,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] address_i,
    input  logic [ WIDTH-1:0] write_data_i,
    output logic [ WIDTH-1:0] read_data_o
);

  // macro shapes with simulation models in syn/macro_models
  localparam int unsigned SHAPE_64X256 = 0;
  localparam int unsigned SHAPE_256X256 = 1;
  localparam int unsigned SHAPE_2048X39 = 2;
  localparam int unsigned SHAPE_256X32 = 3;
  localparam int unsigned SHAPES = 4;

  function automatic int unsigned shape_depth(input int unsigned shape);
    case (shape)
      SHAPE_64X256: return 64;
      SHAPE_256X256: return 256;
      SHAPE_2048X39: return 2048;
      default: return 256;
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned shape);
    case (shape)
      SHAPE_64X256: return 256;
      SHAPE_256X256: return 256;
      SHAPE_2048X39: return 39;
      default: return 32;
    endcase
  endfunction

  // footprint in square nm, the SIZE of each macro in its LEF in $FLOW_HOME/platforms/asap7/lef
  function automatic longint unsigned shape_footprint(input int unsigned shape);
    case (shape)
      SHAPE_64X256: return 64'd33250 * 64'd46800;
      SHAPE_256X256: return 64'd33250 * 64'd84000;
      SHAPE_2048X39: return 64'd20330 * 64'd166600;
      default: return 64'd8360 * 64'd42000;
    endcase
  endfunction

  function automatic longint unsigned shape_macros(input int unsigned shape);
    int unsigned rows;
    int unsigned columns;
    rows    = (DEPTH + shape_depth(shape) - 1) / shape_depth(shape);
    columns = (WIDTH + shape_width(shape) - 1) / shape_width(shape);
    return 64'(rows) * 64'(columns);
  endfunction

  function automatic longint unsigned shape_area(input int unsigned shape);
    return shape_macros(shape) * shape_footprint(shape);
  endfunction

  // least macro area, then fewest macros
  function automatic int unsigned best_shape();
    int unsigned best;
    logic        less_area;
    logic        same_area;
    logic        fewer_macros;
    best = 0;
    for (int unsigned shape = 1; shape < SHAPES; shape++) begin
      less_area    = shape_area(shape) < shape_area(best);
      same_area    = shape_area(shape) == shape_area(best);
      fewer_macros = shape_macros(shape) < shape_macros(best);
      if (less_area || (same_area && fewer_macros)) best = shape;
    end
    return best;
  endfunction

  localparam int unsigned SHAPE = best_shape();
  localparam int unsigned MACRO_DEPTH = shape_depth(SHAPE);
  localparam int unsigned MACRO_WIDTH = shape_width(SHAPE);
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [MACRO_ADDR_W-1:0] macro_address;
  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] read_row_q;
  logic [COLUMNS*MACRO_WIDTH-1:0] write_data_padded;
  logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] row_data;

  assign write_data_padded = (COLUMNS * MACRO_WIDTH)'(write_data_i);

  if (ROWS > 1) begin : g_rows
    assign macro_address = address_i[MACRO_ADDR_W-1:0];
    assign row = ROW_W'(address_i >> MACRO_ADDR_W);
  end else begin : g_one_row
    assign macro_address = MACRO_ADDR_W'(address_i);
    assign row = '0;
  end

  always_ff @(posedge clk) begin
    if (enable_i && !write_i) read_row_q <= row;
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_enable;
    assign row_enable = enable_i && (row == ROW_W'(r));

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (SHAPE == SHAPE_64X256) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write_i),
            .addr_in(macro_address),
            .wd_in  (write_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == SHAPE_256X256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write_i),
            .addr_in(macro_address),
            .wd_in  (write_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == SHAPE_2048X39) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write_i),
            .addr_in(macro_address),
            .wd_in  (write_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == SHAPE_256X32) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (row_enable),
            .we_in  (write_i),
            .addr_in(macro_address),
            .wd_in  (write_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  assign read_data_o = row_data[read_row_q][WIDTH-1:0];

endmodule
