module edg_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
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

`ifdef EDG_ASAP7_MACROS
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    edg_ram_1r1w_asap7 #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk            (clk),
        .write_i        (write_i),
        .write_address_i(write_address_i),
        .write_data_i   (write_data_i),
        .read_i         (read_i),
        .read_address_i (read_address_i),
        .read_data_o    (read_data_o)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] storage_q[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    // a read of the address being written returns the old contents
    always_ff @(posedge clk) begin
      if (write_i) storage_q[write_address_i] <= write_data_i;
      if (read_i) read_data_q <= storage_q[read_address_i];
    end

    assign read_data_o = read_data_q;
  end

endmodule
