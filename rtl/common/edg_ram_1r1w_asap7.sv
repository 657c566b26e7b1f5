module edg_ram_1r1w_asap7
  import edg_ram_asap7_pkg::*;
#(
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

  // fakeregfile_128x64 is left out: its pins lie so close to its own supply rails that the
  // router cannot reach them without spacing and short violations
  localparam int unsigned SHAPE = best_shape(SHAPE_32X46, SHAPE_64X64, DEPTH, WIDTH);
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
      end
    end
  end

  assign read_data_o = row_data[read_row_q][WIDTH-1:0];

endmodule
