module edg_replay_unpack
  import edg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear_i,
    input logic run_i,

    // log lines in order
    input  log_line_t line_i,
    output logic      pop_o,

    // oldest record still to be stepped through, or the error record of a failed line
    output logic                               valid_o,
    output logic                               failed_o,
    output record_kind_e                       kind_o,
    output logic         [      HOST_ID_W-1:0] host_o,
    output logic         [RECORD_OPCODE_W-1:0] opcode_o,
    output logic         [        CAUSE_W-1:0] cause_o,
    output logic         [    POOL_LINE_W-1:0] line_o,
    output logic         [          SEQ_W-1:0] seq_o,
    input  logic                               take_i
);

  localparam int unsigned SLOT_W = $clog2(RECORDS_PER_LINE);

  typedef record_t [RECORDS_PER_LINE-1:0] line_records_t;

  // verilator lint_off UNUSEDSIGNAL
  // time and tag of a record play no part in replay
  line_records_t                                             incoming;
  // verilator lint_on UNUSEDSIGNAL
  logic          [RECORDS_PER_LINE-1:0]                      incoming_kept;
  logic                                                      incoming_empty;

  logic          [RECORDS_PER_LINE-1:0]                      pending_q;
  logic                                                      failed_q;
  record_kind_e  [RECORDS_PER_LINE-1:0]                      kind_q;
  logic          [RECORDS_PER_LINE-1:0][      HOST_ID_W-1:0] host_q;
  logic          [RECORDS_PER_LINE-1:0][RECORD_OPCODE_W-1:0] opcode_q;
  logic          [RECORDS_PER_LINE-1:0][        CAUSE_W-1:0] cause_q;
  logic          [RECORDS_PER_LINE-1:0][    POOL_LINE_W-1:0] line_q;
  logic          [RECORDS_PER_LINE-1:0][          SEQ_W-1:0] seq_q;
  logic          [     POOL_LINE_W-1:0]                      line_count_q;

  logic          [          SLOT_W-1:0]                      oldest;
  logic          [RECORDS_PER_LINE-1:0]                      oldest_taken;
  logic          [RECORDS_PER_LINE-1:0]                      pending_left;
  logic                                                      line_free;
  logic                                                      line_load;

  // Padding and start records are dropped as the line comes in. A failed line is not decoded.
  // It becomes one error record in slot 0, so it is never skipped or popped early.
  assign incoming = line_records_t'(line_i.data);

  always_comb begin
    for (int unsigned r = 0; r < RECORDS_PER_LINE; r++) begin
      incoming_kept[r] = (incoming[r].kind != RECORD_PAD) && (incoming[r].kind != RECORD_START);
    end
    if (line_i.failed) incoming_kept = RECORDS_PER_LINE'(1);
  end

  assign incoming_empty = (incoming_kept == '0);

  // oldest pending record
  always_comb begin
    oldest = '0;
    for (int unsigned r = RECORDS_PER_LINE; r > 0; r--) begin
      if (pending_q[r-1]) oldest = SLOT_W'(r - 1);
    end
  end

  assign oldest_taken = take_i ? (RECORDS_PER_LINE'(1) << oldest) : '0;
  assign pending_left = pending_q & ~oldest_taken;
  assign line_free    = (pending_left == '0);

  // a line with nothing to replay is popped even while the held line still has records
  assign pop_o        = run_i && line_i.valid && (line_free || incoming_empty);
  assign line_load    = pop_o && line_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      failed_q  <= 1'b0;
    end else if (clear_i) begin
      pending_q <= '0;
      failed_q  <= 1'b0;
    end else if (line_load || take_i) begin
      pending_q <= line_load ? incoming_kept : pending_left;
      failed_q  <= line_load && line_i.failed;
    end
  end

  // lines popped since the start, which is the region line of the next one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_count_q <= '0;
    end else if (clear_i) begin
      line_count_q <= '0;
    end else if (pop_o) begin
      line_count_q <= line_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (line_load) begin
      for (int unsigned r = 0; r < RECORDS_PER_LINE; r++) begin
        if (line_i.failed) begin
          kind_q[r]   <= RECORD_PAD;
          host_q[r]   <= '0;
          opcode_q[r] <= '0;
          cause_q[r]  <= '0;
          line_q[r]   <= (r == 0) ? line_count_q : '0;
          seq_q[r]    <= '0;
        end else begin
          kind_q[r]   <= incoming[r].kind;
          host_q[r]   <= incoming[r].host;
          opcode_q[r] <= incoming[r].opcode;
          cause_q[r]  <= incoming[r].cause;
          line_q[r]   <= incoming[r].line;
          seq_q[r]    <= incoming[r].seq;
        end
      end
    end
  end

  assign valid_o  = (pending_q != '0);
  assign failed_o = failed_q;
  assign kind_o   = kind_q[oldest];
  assign host_o   = host_q[oldest];
  assign opcode_o = opcode_q[oldest];
  assign cause_o  = cause_q[oldest];
  assign line_o   = line_q[oldest];
  assign seq_o    = seq_q[oldest];

endmodule
