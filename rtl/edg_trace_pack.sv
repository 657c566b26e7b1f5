module edg_trace_pack
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS    = 8,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CHANNEL      = 0
) (
    input logic clk,
    input logic rst_n,

    // capture control
    input logic               log_pack_clear_i,
    input logic               log_pack_start_i,
    input logic               log_pack_stop_i,
    input logic [CAUSE_W-1:0] log_pack_cause_i,
    input logic [ TIME_W-1:0] log_pack_cut_i,
    input logic [COUNT_W-1:0] log_pack_record_limit_i,
    input logic [ TIME_W-1:0] regs_pack_time_i,

    // commits
    // verilator lint_off UNUSEDSIGNAL
    // class, order, entry, data slot and epoch of a grant are not logged
    input grant_t             arbiter_pack_commit_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic   [SEQ_W-1:0] arbiter_pack_next_seq_i,

    // full lines toward the ring
    output log_line_t pack_ring_line_o,
    input  logic      ring_pack_take_i,

    // state and counters
    output logic               pack_log_line_formed_o,
    output logic               pack_log_empty_o,
    output logic               pack_log_limit_o,
    output logic [COUNT_W-1:0] pack_log_records_o,
    output logic [COUNT_W-1:0] pack_log_dropped_o
);

  localparam int unsigned CHANNEL_BITS = $clog2(NUM_CHANNELS);
  localparam int unsigned SLOTS = RECORDS_PER_LINE;
  localparam int unsigned POSITIONS = 2 * SLOTS;
  localparam int unsigned POSITION_W = $clog2(POSITIONS + 1);
  localparam logic [POSITION_W-1:0] SLOTS_COUNT = POSITION_W'(SLOTS);
  localparam logic [POSITION_W-1:0] POSITIONS_COUNT = POSITION_W'(POSITIONS);

  // line being packed, and the full line waiting for the ring
  logic    [ POSITION_W-1:0] count_q;
  record_t [      SLOTS-1:0] slot_q;
  logic                      ready_valid_q;
  logic    [     DATA_W-1:0] ready_data_q;

  // lost records and a stop waiting for room
  logic                      gap_pending_q;
  logic    [POOL_LINE_W-1:0] gap_count_q;
  logic    [      SEQ_W-1:0] gap_seq_q;
  logic                      stop_pending_q;
  record_t                   stop_record_q;

  // counters
  logic    [    COUNT_W-1:0] records_q;
  logic    [    COUNT_W-1:0] records_plus_q;
  logic                      at_limit_q;
  logic    [    COUNT_W-1:0] dropped_q;

  // state as it stands after a clear of this cycle
  logic    [ POSITION_W-1:0] count;
  logic                      ready_busy;
  logic                      gap_pending;
  logic                      stop_pending;
  logic    [ POSITION_W-1:0] capacity;

  assign count        = log_pack_clear_i ? '0 : count_q;
  assign ready_busy   = !log_pack_clear_i && ready_valid_q && !ring_pack_take_i;
  assign gap_pending  = !log_pack_clear_i && gap_pending_q;
  assign stop_pending = !log_pack_clear_i && stop_pending_q;
  assign capacity     = ready_busy ? SLOTS_COUNT : POSITIONS_COUNT;

  // records of this cycle
  record_t commit_record;
  record_t start_record;
  record_t gap_record;
  record_t stop_record;
  record_t lead_record;
  record_t tail_record;

  // an eviction names no host and no tag, and its cause field holds its kind
  localparam logic [REQUESTER_ID_W-1:0] EVICTION_REQUESTER = REQUESTER_ID_W'(NUM_HOSTS + 1);

  logic commit_host;
  logic commit_eviction;

  assign commit_host     = (arbiter_pack_commit_i.requester < REQUESTER_ID_W'(NUM_HOSTS));
  assign commit_eviction = (arbiter_pack_commit_i.requester == EVICTION_REQUESTER);

  always_comb begin
    commit_record = '0;
    commit_record.kind = RECORD_COMMIT;
    if (commit_eviction) begin
      commit_record.opcode = RECORD_OPCODE_W'(OP_EVICT);
      commit_record.cause  = CAUSE_W'(arbiter_pack_commit_i.header.lost);
    end else begin
      commit_record.opcode = arbiter_pack_commit_i.header.opcode[RECORD_OPCODE_W-1:0];
      commit_record.host   = HOST_ID_W'(arbiter_pack_commit_i.requester);
      commit_record.tag    = arbiter_pack_commit_i.header.tag;
    end
    commit_record.line =
        pool_line_of(CHANNEL_ID_W'(CHANNEL), arbiter_pack_commit_i.header.line, CHANNEL_BITS);
    commit_record.seq = arbiter_pack_commit_i.seq;
    commit_record.timestamp = arbiter_pack_commit_i.header.arrival;

    start_record = '0;
    start_record.kind = RECORD_START;
    start_record.cause = log_pack_cause_i;
    start_record.seq = arbiter_pack_next_seq_i;
    start_record.timestamp = log_pack_cut_i;

    gap_record = '0;
    gap_record.kind = RECORD_GAP;
    gap_record.line = gap_count_q;
    gap_record.seq = gap_seq_q;
    gap_record.timestamp = regs_pack_time_i;

    stop_record = '0;
    stop_record.kind = RECORD_STOP;
    stop_record.cause = log_pack_cause_i;
    stop_record.seq = arbiter_pack_next_seq_i;
    stop_record.timestamp = regs_pack_time_i;
  end

  assign lead_record = log_pack_start_i ? start_record : gap_record;
  assign tail_record = stop_pending ? stop_record_q : stop_record;

  // log order is start or gap, commit, stop
  logic                  limit_active;
  logic                  lead_valid;
  logic                  lead_take;
  logic                  gap_written;
  logic                  commit_valid;
  logic [POSITION_W-1:0] commit_position;
  logic                  commit_take;
  logic                  commit_drop;
  logic                  tail_valid;
  logic [POSITION_W-1:0] tail_position;
  logic                  tail_take;
  logic [POSITION_W-1:0] total;

  assign limit_active = (log_pack_record_limit_i != '0);
  assign lead_valid = log_pack_start_i || gap_pending;
  assign lead_take = lead_valid && (count < capacity);
  assign gap_written = lead_take && !log_pack_start_i;

  assign commit_valid = !log_pack_clear_i && arbiter_pack_commit_i.valid &&
      arbiter_pack_commit_i.logged && (commit_host || commit_eviction) &&
      !(limit_active && at_limit_q);
  assign commit_position = count + POSITION_W'(lead_take);
  assign commit_take = commit_valid && (commit_position < capacity);
  assign commit_drop = commit_valid && !commit_take;

  assign tail_valid = log_pack_stop_i || stop_pending;
  assign tail_position = commit_position + POSITION_W'(commit_take);
  assign tail_take = tail_valid && (tail_position < capacity);
  assign total = tail_position + POSITION_W'(tail_take);

  record_t [POSITIONS-1:0] position_record;

  always_comb begin
    for (int unsigned p = 0; p < POSITIONS; p++) begin
      position_record[p] = '0;
      if (lead_take && POSITION_W'(p) == count) begin
        position_record[p] = lead_record;
      end else if (commit_take && POSITION_W'(p) == commit_position) begin
        position_record[p] = commit_record;
      end else if (tail_take && POSITION_W'(p) == tail_position) begin
        position_record[p] = tail_record;
      end
    end
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (POSITION_W'(s) < count) position_record[s] = slot_q[s];
    end
  end

  // line forming, with padding after the stop record
  logic                  line_formed;
  logic [POSITION_W-1:0] left_count;
  logic [POSITION_W-1:0] next_count;
  logic                  slots_load;

  assign line_formed = !ready_busy && (total >= SLOTS_COUNT);
  assign left_count  = line_formed ? total - SLOTS_COUNT : total;
  assign next_count  = (tail_take && left_count != '0) ? SLOTS_COUNT : left_count;
  assign slots_load  = lead_take || commit_take || tail_take || line_formed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (log_pack_clear_i || slots_load) begin
      count_q <= next_count;
    end
  end

  always_ff @(posedge clk) begin
    if (slots_load) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        slot_q[s] <= line_formed ? position_record[SLOTS+s] : position_record[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_valid_q <= 1'b0;
    end else if (log_pack_clear_i) begin
      ready_valid_q <= 1'b0;
    end else if (line_formed) begin
      ready_valid_q <= 1'b1;
    end else if (ring_pack_take_i) begin
      ready_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (line_formed) begin
      ready_data_q <= DATA_W'(position_record[SLOTS-1:0]);
    end
  end

  assign pack_ring_line_o.valid = ready_valid_q;
  assign pack_ring_line_o.data  = ready_data_q;

  // gap bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_pending_q <= 1'b0;
      gap_count_q   <= '0;
      gap_seq_q     <= '0;
    end else if (log_pack_clear_i) begin
      gap_pending_q <= 1'b0;
    end else if (commit_drop) begin
      gap_pending_q <= 1'b1;
      if (gap_pending_q && !gap_written) begin
        gap_count_q <= gap_count_q + 1'b1;
      end else begin
        gap_count_q <= POOL_LINE_W'(1);
        gap_seq_q   <= arbiter_pack_commit_i.seq;
      end
    end else if (gap_written) begin
      gap_pending_q <= 1'b0;
    end
  end

  // a stop that found no room keeps the fields of its own cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_pending_q <= 1'b0;
      stop_record_q  <= '0;
    end else if (log_pack_clear_i || tail_take) begin
      stop_pending_q <= 1'b0;
    end else if (log_pack_stop_i) begin
      stop_pending_q <= 1'b1;
      stop_record_q  <= stop_record;
    end
  end

  // record count and limit. records_plus_q runs one ahead, so the limit test needs no adder.
  logic records_ceiling;

  assign records_ceiling = (records_plus_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_q      <= '0;
      records_plus_q <= COUNT_W'(1);
      at_limit_q     <= 1'b0;
    end else if (log_pack_clear_i) begin
      records_q      <= '0;
      records_plus_q <= COUNT_W'(1);
      at_limit_q     <= 1'b0;
    end else begin
      if (commit_take && !records_ceiling) begin
        records_q      <= records_plus_q;
        records_plus_q <= records_plus_q + 1'b1;
      end
      at_limit_q <= commit_take ? (records_plus_q == log_pack_record_limit_i) :
          (records_q == log_pack_record_limit_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else if (log_pack_clear_i) begin
      dropped_q <= '0;
    end else if (commit_drop && (dropped_q != '1)) begin
      dropped_q <= dropped_q + 1'b1;
    end
  end

  assign pack_log_line_formed_o = line_formed;
  assign pack_log_empty_o = (count_q == '0) && !ready_valid_q && !gap_pending_q && !stop_pending_q;
  assign pack_log_limit_o = limit_active && at_limit_q;
  assign pack_log_records_o = records_q;
  assign pack_log_dropped_o = dropped_q;

  // only a log read can fail
  assign pack_ring_line_o.failed = 1'b0;

endmodule
