module edg_fifo_sva #(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_i,
    input logic               pop_i,
    input logic [INDEX_W-1:0] read_index_q,
    input logic [INDEX_W-1:0] write_index_q,
    input logic [COUNT_W-1:0] count_q
);

  default clocking cb @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  // the checker samples the asynchronous reset to disable its properties
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // the storage depth need not be a power of two, so the pointers must wrap before it
  a_read_index :
  assert property (int'(read_index_q) < DEPTH);
  a_write_index :
  assert property (int'(write_index_q) < DEPTH);

  // occupancy
  a_count :
  assert property (count_q <= COUNT_W'(DEPTH));
  a_no_overflow :
  assert property (push_i && count_q == COUNT_W'(DEPTH) |-> pop_i);
  a_no_underflow :
  assert property (pop_i |-> count_q != '0);

endmodule

bind edg_fifo edg_fifo_sva #(
    .DEPTH(DEPTH)
) u_fifo_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .push_i       (push_i),
    .pop_i        (pop_i),
    .read_index_q (read_index_q),
    .write_index_q(write_index_q),
    .count_q      (count_q)
);
