module edg_replay_sequencer
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS    = 8,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CHANNEL      = 0
) (
    input logic clk,
    input logic rst_n,

    // registers and replay control
    input  replay_command_t                       replay_sequencer_command_i,
    input  logic                  [  COUNT_W-1:0] regs_replay_length_i,
    input  logic                  [TIMEOUT_W-1:0] regs_replay_timeout_i,
    output replay_channel_state_t                 replay_control_state_o,

    // log lines in order
    input  log_line_t log_replay_line_i,
    output logic      replay_log_pop_o,
    output logic      replay_log_done_o,

    // host queue heads and port state
    input queue_head_t [NUM_HOSTS-1:0] ingress_replay_head_i,
    input logic        [NUM_HOSTS-1:0] ingress_replay_fatal_i,
    input logic        [NUM_HOSTS-1:0] ingress_replay_active_i,

    // oldest victim, and the end of the channel's replay start walk
    input victim_offer_t filter_replay_evict_i,
    // verilator lint_off UNUSEDSIGNAL
    // the host of a walk end names a fatal host's walk, which is not waited for here
    input walk_done_t    filter_replay_walk_done_i,
    // verilator lint_on UNUSEDSIGNAL

    // gate of the channel arbiter
    output logic                      replay_arbiter_active_o,
    output logic                      replay_arbiter_valid_o,
    output logic    [  HOST_ID_W-1:0] replay_arbiter_host_o,
    output opcode_e                   replay_arbiter_opcode_o,
    output logic    [POOL_LINE_W-1:0] replay_arbiter_line_o,
    output logic                      replay_arbiter_lost_o,
    input  logic                      arbiter_replay_grant_i
);

  localparam int unsigned CHANNEL_BITS = $clog2(NUM_CHANNELS);
  localparam logic [CHANNEL_ID_W-1:0] CHANNEL_ID = CHANNEL_ID_W'(CHANNEL);

  // a failed step stands for a marked log line, and its line is the region line of that line
  typedef struct packed {
    logic                       failed;
    record_kind_e               kind;
    logic [HOST_ID_W-1:0]       host;
    logic [RECORD_OPCODE_W-1:0] opcode;
    logic [CAUSE_W-1:0]         cause;
    logic [POOL_LINE_W-1:0]     line;
    logic [SEQ_W-1:0]           seq;
  } step_t;

  logic start;
  logic active;
  logic clear;
  logic run;
  logic step;
  logic walk_wait_q;
  logic done_q;
  logic diverged_q;
  logic done_set;
  logic done_shown;
  logic raise;

  assign start  = replay_sequencer_command_i.start;
  assign active = replay_sequencer_command_i.active;
  assign clear  = start || !active;
  assign run    = active && !start && !done_q && !diverged_q;
  assign step   = run && !walk_wait_q;

  // records are loaded during the start walk, but none is acted on before it has ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_wait_q <= 1'b0;
    else if (start) walk_wait_q <= 1'b1;
    else if (filter_replay_walk_done_i.valid && (filter_replay_walk_done_i.reason == WALK_REPLAY))
      walk_wait_q <= 1'b0;
  end

  // records from the log
  logic  unpack_valid;
  step_t unpack_step;
  logic  unpack_take;

  edg_replay_unpack u_unpack (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear_i (clear),
      .run_i   (run),
      .line_i  (log_replay_line_i),
      .pop_o   (replay_log_pop_o),
      .valid_o (unpack_valid),
      .failed_o(unpack_step.failed),
      .kind_o  (unpack_step.kind),
      .host_o  (unpack_step.host),
      .opcode_o(unpack_step.opcode),
      .cause_o (unpack_step.cause),
      .line_o  (unpack_step.line),
      .seq_o   (unpack_step.seq),
      .take_i  (unpack_take)
  );

  // presented record and the one behind it
  logic present_valid_q;
  step_t present_q;
  logic next_valid_q;
  step_t next_q;
  logic present_commit;
  logic present_eviction;
  logic present_stop;
  logic present_gap;
  logic present_failed;
  logic present_record;
  logic [POOL_LINE_W-1:0] present_channel_line;
  logic presented;
  logic advance;
  logic present_load;
  logic next_load;

  // the grant only selects between values ready before it, so it stays off the pop path
  assign present_failed       = present_valid_q && present_q.failed;
  assign present_record       = present_valid_q && !present_q.failed;
  assign present_commit       = present_record && (present_q.kind == RECORD_COMMIT);
  assign present_eviction     = (present_q.opcode == RECORD_OPCODE_W'(OP_EVICT));
  assign present_stop         = present_record && (present_q.kind == RECORD_STOP);
  assign present_gap          = present_record && !present_commit && !present_stop;
  assign present_channel_line = channel_line_of(present_q.line, CHANNEL_BITS);
  assign presented            = step && present_commit;
  assign advance              = arbiter_replay_grant_i && present_commit;
  assign unpack_take          = run && unpack_valid && !(present_valid_q && next_valid_q);
  assign present_load         = advance || (!present_valid_q && unpack_take);
  assign next_load            = !advance && present_valid_q && unpack_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
    end else if (clear) begin
      present_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
    end else begin
      if (present_load) present_valid_q <= next_valid_q || unpack_take;
      if (advance || next_load) next_valid_q <= next_load;
    end
  end

  always_ff @(posedge clk) begin
    if (present_load) present_q <= next_valid_q ? next_q : unpack_step;
    if (next_load) next_q <= unpack_step;
  end

  // records left to grant
  logic [COUNT_W-1:0] remaining_q;
  logic               last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q <= '0;
      last_q      <= 1'b0;
    end else if (start) begin
      remaining_q <= regs_replay_length_i;
      last_q      <= (regs_replay_length_i == COUNT_W'(1));
    end else if (advance) begin
      remaining_q <= remaining_q - 1'b1;
      last_q      <= (remaining_q == COUNT_W'(2));
    end
  end

  // done
  assign done_set = step && !raise && ((advance && last_q) || present_stop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (start || done_set) begin
      done_q <= !start || (regs_replay_length_i == '0);
    end
  end

  // the old done is hidden in the start cycle, so it cannot end the new replay
  assign done_shown = done_q && !start;

  // cycles the record has been presented, this one included
  logic [TIMEOUT_W-1:0] wait_q;
  logic                 timeout_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (present_load) begin
      wait_q <= TIMEOUT_W'(1);
    end else if (presented && (wait_q != '1)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  assign timeout_hit = (regs_replay_timeout_i != '0) && (wait_q >= regs_replay_timeout_i);

  // head of the named host
  // verilator lint_off UNUSEDSIGNAL
  // only the opcode and line of the head are compared
  queue_head_t named_head;
  // verilator lint_on UNUSEDSIGNAL
  logic        named_fatal;
  logic        named_active;

  always_comb begin
    named_head   = '0;
    named_fatal  = 1'b0;
    named_active = 1'b0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (present_q.host == HOST_ID_W'(h)) begin
        named_head   = ingress_replay_head_i[h];
        named_fatal  = ingress_replay_fatal_i[h];
        named_active = ingress_replay_active_i[h];
      end
    end
  end

  // the oldest victim stands in for a head when the record is an eviction
  logic                       observed_valid;
  logic [RECORD_OPCODE_W-1:0] observed_opcode;
  logic [    POOL_LINE_W-1:0] observed_line;
  logic                       victim_differs;

  assign victim_differs = (filter_replay_evict_i.line != present_channel_line) ||
      (CAUSE_W'(filter_replay_evict_i.lost) != present_q.cause);

  always_comb begin
    if (present_eviction) begin
      observed_valid  = filter_replay_evict_i.valid;
      observed_opcode = filter_replay_evict_i.valid ? RECORD_OPCODE_W'(OP_EVICT) : '0;
      observed_line   = filter_replay_evict_i.line;
    end else begin
      observed_valid  = named_head.valid;
      observed_opcode = named_head.valid ? named_head.header.opcode[RECORD_OPCODE_W-1:0] : '0;
      observed_line   = named_head.header.line;
    end
  end

  // divergence conditions, one cycle before the raise
  logic                       check;
  logic                       head_differs;
  logic                       differs;
  logic                       mismatch_q;
  logic                       timeout_q;
  logic                       gap_q;
  logic                       host_q;
  logic                       log_error_q;
  logic                       observed_valid_q;
  logic [RECORD_OPCODE_W-1:0] observed_opcode_q;
  logic [    POOL_LINE_W-1:0] observed_line_q;

  // A record granted in this cycle is compared no more, because its head leaves with it. The
  // registered offer still shows a victim in the cycle after its grant, so an eviction record
  // is not judged then.
  logic                       eviction_granted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) eviction_granted_q <= 1'b0;
    else eviction_granted_q <= advance && present_eviction;
  end

  assign check = presented && !arbiter_replay_grant_i && !(present_eviction && eviction_granted_q);
  assign head_differs = (named_head.header.opcode != opcode_e'(present_q.opcode)) ||
      (named_head.header.line != present_channel_line);
  assign differs = present_eviction ? victim_differs : head_differs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_q       <= 1'b0;
      timeout_q        <= 1'b0;
      gap_q            <= 1'b0;
      host_q           <= 1'b0;
      log_error_q      <= 1'b0;
      observed_valid_q <= 1'b0;
    end else if (clear) begin
      mismatch_q       <= 1'b0;
      timeout_q        <= 1'b0;
      gap_q            <= 1'b0;
      host_q           <= 1'b0;
      log_error_q      <= 1'b0;
      observed_valid_q <= 1'b0;
    end else begin
      mismatch_q  <= check && observed_valid && differs;
      timeout_q   <= check && timeout_hit;
      gap_q       <= step && present_gap;
      host_q      <= check && !present_eviction && (named_fatal || !named_active);
      log_error_q <= step && present_failed;
      if (check) observed_valid_q <= observed_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (check) begin
      observed_opcode_q <= observed_opcode;
      observed_line_q   <= observed_line;
    end
  end

  // divergence record. A marked line presents no record, so it is tested alone and ahead of
  // the other causes, which are taken lowest first.
  divergence_cause_e cause;
  divergence_t       divergence;
  logic              diverge_q;
  divergence_t       divergence_q;

  assign raise = run && (log_error_q || mismatch_q || timeout_q || gap_q || host_q);

  always_comb begin
    if (log_error_q) begin
      cause = DIVERGE_LOG_ERROR;
    end else if (mismatch_q) begin
      cause = DIVERGE_MISMATCH;
    end else if (timeout_q) begin
      cause = DIVERGE_TIMEOUT;
    end else if (gap_q) begin
      cause = DIVERGE_GAP;
    end else begin
      cause = DIVERGE_HOST;
    end
  end

  always_comb begin
    divergence         = '0;
    divergence.kind    = RECORD_DIVERGE;
    divergence.cause   = cause;
    divergence.channel = CHANNEL_ID;
    if (cause == DIVERGE_LOG_ERROR) begin
      divergence.expected_line = present_q.line;
    end else begin
      divergence.seq = present_q.seq;
      if (cause != DIVERGE_GAP) begin
        divergence.host            = present_q.host;
        divergence.expected_opcode = present_q.opcode;
        divergence.expected_line   = present_q.line;
        divergence.observed_valid  = observed_valid_q;
        divergence.observed_opcode = observed_opcode_q;
        if (observed_valid_q) begin
          divergence.observed_line = pool_line_of(CHANNEL_ID, observed_line_q, CHANNEL_BITS);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diverge_q  <= 1'b0;
      diverged_q <= 1'b0;
    end else begin
      diverge_q <= raise;
      if (start || raise) diverged_q <= !start;
    end
  end

  always_ff @(posedge clk) begin
    if (raise) divergence_q <= divergence;
  end

  // outputs
  assign replay_control_state_o.done       = done_shown;
  assign replay_control_state_o.diverge    = diverge_q && active;
  assign replay_control_state_o.divergence = divergence_q;
  assign replay_log_done_o                 = done_shown;

  assign replay_arbiter_active_o           = active && !done_shown;
  assign replay_arbiter_valid_o            = presented;
  assign replay_arbiter_host_o             = present_q.host;
  assign replay_arbiter_opcode_o           = opcode_e'(present_q.opcode);
  assign replay_arbiter_line_o             = present_channel_line;
  assign replay_arbiter_lost_o             = present_q.cause[0];

endmodule
