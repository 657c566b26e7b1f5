module edg_rr_arbiter #(
    parameter int unsigned WIDTH = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] request_i,
    input  logic             advance_i,
    output logic [WIDTH-1:0] grant_o,
    output logic             grant_valid_o
);

  logic [  WIDTH-1:0] priority_q;
  logic [2*WIDTH-1:0] doubled_request;
  logic [2*WIDTH-1:0] doubled_grant;
  logic [  WIDTH-1:0] masked_request;

  // thermometer mask from the priority pointer, then a find-first on the doubled vector
  always_comb begin
    masked_request  = request_i & ~(priority_q - 1'b1);
    doubled_request = {request_i, masked_request};
    doubled_grant   = doubled_request & ~(doubled_request - 1'b1);
    grant_o         = doubled_grant[WIDTH-1:0] | doubled_grant[2*WIDTH-1:WIDTH];
  end

  assign grant_valid_o = |request_i;

  logic [WIDTH-1:0] next_priority;

  if (WIDTH > 1) begin : g_rotate
    assign next_priority = {grant_o[WIDTH-2:0], grant_o[WIDTH-1]};
  end else begin : g_single
    assign next_priority = grant_o;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_q <= WIDTH'(1);
    end else if (advance_i && grant_valid_o) begin
      priority_q <= next_priority;
    end
  end

endmodule
