module edg_ingress_queue
  import edg_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_i,
    input  header_t                    push_header_i,
    input  logic                       pop_i,
    output queue_head_t                head_o,
    output logic        [CREDIT_W-1:0] queued_reads_o
);

  localparam int unsigned STORAGE_DEPTH = HEADER_DEPTH - 1;
  localparam int unsigned STORAGE_COUNT_W = $clog2(STORAGE_DEPTH + 1);

  logic                          head_valid_q;
  header_t                       head_q;
  logic                          storage_push;
  logic                          storage_pop;
  header_t                       storage_head;
  logic                          storage_empty;
  logic    [STORAGE_COUNT_W-1:0] storage_count;
  logic                          head_load;
  logic                          head_from_push;
  logic    [       CREDIT_W-1:0] queued_reads_q;
  logic                          push_read;
  logic                          pop_read;
  logic    [    POOL_LINE_W-1:0] second_line;

  // the head sits in its own register so a pop shows the next header one cycle later
  assign head_load      = !head_valid_q || pop_i;
  assign head_from_push = head_load && storage_empty;
  assign storage_push   = push_i && !head_from_push;
  assign storage_pop    = pop_i && !storage_empty;

  edg_fifo #(
      .WIDTH($bits(header_t)),
      .DEPTH(STORAGE_DEPTH)
  ) u_storage (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (storage_push),
      .push_data_i(push_header_i),
      .pop_i      (storage_pop),
      .head_o     (storage_head),
      .empty_o    (storage_empty),
      // verilator lint_off PINCONNECTEMPTY
      // the credit rule keeps the queue from overflowing, which the checker asserts
      .full_o     (),
      // verilator lint_on PINCONNECTEMPTY
      .count_o    (storage_count)
  );

  // head register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= !storage_empty || push_i;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load && !storage_empty) begin
      head_q <= storage_head;
    end else if (head_from_push && push_i) begin
      head_q <= push_header_i;
    end
  end

  assign head_o.valid = head_valid_q;
  // a push in this cycle is a second entry, so a pop now leaves a head behind
  assign head_o.more = head_valid_q && ((storage_count != '0) || push_i);
  // the entry behind the head is the storage head, or the push when the storage is empty
  assign second_line = storage_empty ? push_header_i.line : storage_head.line;
  assign head_o.next_same_line = head_o.more && (second_line == head_q.line);
  assign head_o.header = head_q;

  // queued reads for the credit rule
  assign push_read = push_i && opcode_read_credit(push_header_i.opcode);
  assign pop_read = pop_i && head_valid_q && opcode_read_credit(head_q.opcode);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_reads_q <= '0;
    end else if (push_read != pop_read) begin
      queued_reads_q <= push_read ? queued_reads_q + 1'b1 : queued_reads_q - 1'b1;
    end
  end

  assign queued_reads_o = queued_reads_q;

endmodule
