module edg_ram_1rw #(
    parameter  int unsigned WIDTH  = 32,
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

`ifdef EDG_ASAP7_MACROS
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    edg_ram_1rw_asap7 #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk         (clk),
        .enable_i    (enable_i),
        .write_i     (write_i),
        .address_i   (address_i),
        .write_data_i(write_data_i),
        .read_data_o (read_data_o)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] storage_q[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    // read data follows the address by one cycle, as the macro's does
    always_ff @(posedge clk) begin
      if (enable_i) begin
        if (write_i) storage_q[address_i] <= write_data_i;
        else read_data_q <= storage_q[address_i];
      end
    end

    assign read_data_o = read_data_q;
  end

endmodule
