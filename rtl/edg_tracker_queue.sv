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
  logic             out_load;
  logic             store_push;
  logic             store_pop;
  logic [WIDTH-1:0] store_head;
  logic             store_empty;

  // The output register is loaded straight from the input while the store is
  // empty, so an idle queue adds one cycle instead of two.
  assign out_load   = !out_valid_q || take_i;
  assign store_pop  = out_load && !store_empty;
  assign store_push = push_i && !(out_load && store_empty);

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
    end else if (out_load) begin
      out_valid_q <= !store_empty || push_i;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && (!store_empty || push_i)) begin
      out_data_q <= store_empty ? push_data_i : store_head;
    end
  end

  assign valid_o = out_valid_q;
  assign data_o  = out_data_q;

endmodule
