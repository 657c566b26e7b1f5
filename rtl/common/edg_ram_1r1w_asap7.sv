module edg_ram_1r1w_asap7 #(
    parameter  int unsigned WIDTH  = 513,
    parameter  int unsigned DEPTH  = 192,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] write_address_i,
    input  logic [ WIDTH-1:0] write_data_i,
    input  logic              read_i,
    input  logic [ADDR_W-1:0] read_address_i,
    output logic [ WIDTH-1:0] read_data_o
);

  // macro shapes with simulation models in syn/macro_models
  localparam int unsigned SHAPE_32X46 = 0;
  localparam int unsigned SHAPE_64X64 = 1;
  localparam int unsigned SHAPE_128X64 = 2;
  localparam int unsigned SHAPES = 3;

  function automatic int unsigned shape_depth(input int unsigned shape);
    case (shape)
      SHAPE_32X46: return 32;
      SHAPE_64X64: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned shape_width(input int unsigned shape);
    case (shape)
      SHAPE_32X46: return 46;
      default: return 64;
    endcase
  endfunction

  // footprint in square nm, the SIZE of each macro in its LEF in $FLOW_HOME/platforms/asap7/lef
  function automatic longint unsigned shape_footprint(input int unsigned shape);
    case (shape)
      SHAPE_32X46: return 64'd6080 * 64'd16800;
      SHAPE_64X64: return 64'd8360 * 64'd28000;
      default: return 64'd8360 * 64'd33600;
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

  logic [MACRO_ADDR_W-1:0] write_macro_address;
  logic [MACRO_ADDR_W-1:0] read_macro_address;
  logic [ROW_W-1:0] write_row;
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] read_row_q;
  logic [COLUMNS*MACRO_WIDTH-1:0] write_data_padded;
  logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] row_data;

  assign write_data_padded = (COLUMNS * MACRO_WIDTH)'(write_data_i);

  if (ROWS > 1) begin : g_rows
    assign write_macro_address = write_address_i[MACRO_ADDR_W-1:0];
    assign read_macro_address  = read_address_i[MACRO_ADDR_W-1:0];
    assign write_row           = ROW_W'(write_address_i >> MACRO_ADDR_W);
    assign read_row            = ROW_W'(read_address_i >> MACRO_ADDR_W);
  end else begin : g_one_row
    assign write_macro_address = MACRO_ADDR_W'(write_address_i);
    assign read_macro_address  = MACRO_ADDR_W'(read_address_i);
    assign write_row           = '0;
    assign read_row            = '0;
  end

  always_ff @(posedge clk) begin
    if (read_i) read_row_q <= read_row;
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic row_write;
    logic row_read;
    assign row_write = write_i && (write_row == ROW_W'(r));
    assign row_read  = read_i && (read_row == ROW_W'(r));

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      if (SHAPE == SHAPE_32X46) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (row_write),
            .waddr_in (write_macro_address),
            .wdata_in (write_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .ren_in   (row_read),
            .raddr_in (read_macro_address),
            .rdata_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == SHAPE_64X64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (row_write),
            .waddr_in (write_macro_address),
            .wdata_in (write_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .ren_in   (row_read),
            .raddr_in (read_macro_address),
            .rdata_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (SHAPE == SHAPE_128X64) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (row_write),
            .waddr_in (write_macro_address),
            .wdata_in (write_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .ren_in   (row_read),
            .raddr_in (read_macro_address),
            .rdata_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  assign read_data_o = row_data[read_row_q][WIDTH-1:0];

endmodule
