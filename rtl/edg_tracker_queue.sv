module edg_tracker_queue #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_i,
    input  logic [WIDTH-1:0] push_data_i,
    output logic             valid_o,
    output logic [WIDTH-1:0] data_o,
    input  logic             take_i
);

  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             bypass;
  logic             out_load;
  logic             store_push;
  logic             store_pop;
  logic [WIDTH-1:0] store_head;
  logic             store_empty;

  // An idle queue shows a push at its output in the same cycle, and keeps it in the output
  // register when it is not taken, so the payload stays stable until the handshake.
  assign bypass     = !out_valid_q;
  assign valid_o    = out_valid_q || push_i;
  assign data_o     = bypass ? push_data_i : out_data_q;

  assign out_load   = bypass ? (push_i && !take_i) : (take_i && (!store_empty || push_i));
  assign store_pop  = !bypass && take_i && !store_empty;
  assign store_push = push_i && !bypass && !(take_i && store_empty);

  edg_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (store_push),
      .push_data_i(push_data_i),
      .pop_i      (store_pop),
      .head_o     (store_head),
      .empty_o    (store_empty),
      // verilator lint_off PINCONNECTEMPTY
      // the owner counts its own occupancy, its checker reads full_o here
      .full_o     (),
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (push_i || take_i) begin
      out_valid_q <= out_load || (out_valid_q && !take_i);
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data_q <= (bypass || store_empty) ? push_data_i : store_head;
    end
  end

endmodule
