module edg_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] push_data_i,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] head_o,
    output logic               empty_o,
    output logic               full_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [INDEX_W-1:0] read_index_q;
  logic [INDEX_W-1:0] write_index_q;
  logic [COUNT_W-1:0] count_q;

  function automatic logic [INDEX_W-1:0] next_index(input logic [INDEX_W-1:0] index);
    return (index == INDEX_W'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  // pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q  <= '0;
      write_index_q <= '0;
      count_q       <= '0;
    end else begin
      if (push_i) write_index_q <= next_index(write_index_q);
      if (pop_i) read_index_q <= next_index(read_index_q);
      if (push_i != pop_i) count_q <= push_i ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // storage, not reset
  always_ff @(posedge clk) begin
    if (push_i) storage_q[write_index_q] <= push_data_i;
  end

  assign head_o  = storage_q[read_index_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == COUNT_W'(DEPTH));
  assign count_o = count_q;

endmodule
