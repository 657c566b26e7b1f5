module edg_ram_1rw_asap7
  import edg_ram_asap7_pkg::*;
#(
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

  localparam int unsigned SHAPE = best_shape(SHAPE_64X256, SHAPE_256X32, DEPTH, WIDTH);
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
