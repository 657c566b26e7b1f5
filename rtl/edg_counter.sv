module edg_counter #(
    parameter int unsigned WIDTH       = 32,
    parameter int unsigned INCREMENT_W = 1,
    parameter bit          SATURATE    = 1'b0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   enable_i,
    input  logic [INCREMENT_W-1:0] increment_i,
    output logic [      WIDTH-1:0] count_o
);

  logic [WIDTH-1:0] count_q;
  logic [  WIDTH:0] sum;
  logic [WIDTH-1:0] count_next;

  assign sum        = {1'b0, count_q} + (WIDTH + 1)'(increment_i);
  assign count_next = (SATURATE && sum[WIDTH]) ? '1 : sum[WIDTH-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else if (enable_i) count_q <= count_next;
  end

  assign count_o = count_q;

endmodule
