module edg_replay_harness
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS    = 2,
    parameter int unsigned NUM_CHANNELS = 2,
    parameter int unsigned CHANNEL      = 1,
    parameter int unsigned TRACKERS     = 4
) (
    input logic clk,

    // requests enqueued by ingress
    input logic    [NUM_HOSTS-1:0] push,
    input header_t [NUM_HOSTS-1:0] push_header,

    // replay control, registers and the ring
    input replay_command_t                 replay_command,
    input logic            [  COUNT_W-1:0] replay_length,
    input logic            [TIMEOUT_W-1:0] replay_timeout,
    input log_line_t                       log_line,
    input logic            [NUM_HOSTS-1:0] host_fatal,
    input logic            [NUM_HOSTS-1:0] host_active,

    // the rest of the channel
    input logic                   [   NUM_HOSTS-1:0]               min_ok,
    input logic                   [   NUM_HOSTS-1:0]               max_ok,
    input logic                   [   NUM_HOSTS-1:0]               satisfied,
    input logic                   [   NUM_HOSTS-1:0]               owed,
    input logic                   [   NUM_HOSTS-1:0]               entry_ok,
    input logic                                                    log_entry_ok,
    input logic                   [TRACKER_ID_W-1:0]               free_entry,
    input logic                                                    hazard_ready,
    input logic                   [COMPLETE_PORTS-1:0]             second_done,
    input logic                                                    evict_entry_ok,
    input logic                   [   NUM_HOSTS-1:0][WEIGHT_W-1:0] weight,
    input logic                   [    WEIGHT_W-1:0]               log_weight,
    input logic                   [  INFLIGHT_W-1:0]               inflight_limit,
    input logic                                                    log_request,
    input logic                                                    log_urgent,
    input logic                                                    log_hold,
    input header_t                                                 log_header,
    input logic                   [      TIME_W-1:0]               time_base,
    input trace_channel_command_t                                  trace_command,
    input complete_t              [COMPLETE_PORTS-1:0]             complete,

    // the filter: victim slots, the oldest victim and walk steps
    input logic [NUM_HOSTS-1:0][VICTIM_COUNT_W-1:0] slots,
    input victim_offer_t                            victim,
    input walk_slot_t                               walk
);

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // channel queues
  queue_head_t [NUM_HOSTS-1:0]               head;
  logic        [NUM_HOSTS-1:0]               pop;
  logic        [NUM_HOSTS-1:0][CREDIT_W-1:0] queued_reads;
  logic        [NUM_HOSTS-1:0][CREDIT_W-1:0] queued_writes_q;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_queue
    logic push_write;
    logic pop_write;

    edg_ingress_queue u_queue (
        .clk           (clk),
        .rst_n         (rst_n),
        .push_i        (push[h]),
        .push_header_i (push_header[h]),
        .pop_i         (pop[h]),
        .head_o        (head[h]),
        .queued_reads_o(queued_reads[h])
    );

    assign push_write = push[h] && opcode_write_credit(push_header[h].opcode);
    assign pop_write  = pop[h] && head[h].valid && opcode_write_credit(head[h].header.opcode);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queued_writes_q[h] <= '0;
      end else if (push_write != pop_write) begin
        queued_writes_q[h] <= push_write ? queued_writes_q[h] + 1'b1 : queued_writes_q[h] - 1'b1;
      end
    end

    // the credit rule keeps a slot of its own share for every request that reaches the queue
    always_comb begin
      if (rst_n) begin
        assume (!push[h] || (push_header[h].opcode inside {OP_RD, OP_WR, OP_WRM}) ||
                (push_header[h].coherent && opcode_coherent_only(push_header[h].opcode)));
        assume (!push[h] || !opcode_read_credit(push_header[h].opcode) ||
                (queued_reads[h] < CREDIT_W'(READ_SHARE)));
        assume (!push_write || (queued_writes_q[h] < CREDIT_W'(WRITE_SHARE)));
      end
    end
  end

  // lemmas for induction: every queued header has a host opcode, so no head looks like a victim.
  // The storage is not reset and a slot is read only after it has been written, so its contents
  // at reset are taken to be host headers too, which lets the lemma cover every slot.
  function automatic logic host_opcode(input header_t header);
    return (header.opcode inside {OP_RD, OP_WR, OP_WRM}) ||
        (header.coherent && opcode_coherent_only(header.opcode));
  endfunction

  localparam int unsigned STORAGE_DEPTH = HEADER_DEPTH - 1;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_queue_lemma
    always_comb begin
      for (int unsigned i = 0; i < STORAGE_DEPTH; i++) begin
        if (!rst_n) assume (host_opcode(header_t'(g_queue[h].u_queue.u_storage.storage_q[i])));
        else assert (host_opcode(header_t'(g_queue[h].u_queue.u_storage.storage_q[i])));
      end
      if (rst_n) begin
        assert (g_queue[h].u_queue.u_storage.read_index_q < STORAGE_DEPTH);
        assert (g_queue[h].u_queue.u_storage.write_index_q < STORAGE_DEPTH);
      end
      if (rst_n && g_queue[h].u_queue.head_valid_q) begin
        assert (host_opcode(g_queue[h].u_queue.head_q));
      end
    end
  end

  // Replay sequencer and arbiter, wired as in edg_top with the filter. Heads may be coherent,
  // and slots, victim offers and walk steps are free. A start walk ends in the next cycle, as on
  // a channel whose filter and victim buffer are empty, except that the walks end one at a time,
  // so a capture walk that meets a replay walk ends a cycle later. Longer start walks and the
  // filter's own rules for victims are left out.
  logic       capture_walk;
  logic       capture_ready;
  logic       capture_pending_q;
  walk_done_t walk_done_q;

  assign capture_ready = capture_walk || capture_pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_done_q       <= '0;
      capture_pending_q <= 1'b0;
    end else begin
      walk_done_q.valid  <= capture_ready || replay_command.start;
      walk_done_q.reason <= replay_command.start ? WALK_REPLAY : WALK_CAPTURE;
      walk_done_q.host   <= '0;
      capture_pending_q  <= capture_ready && replay_command.start;
    end
  end

  // lemma for induction: a channel waits for its start walk only in the cycle that ends it
  always_comb begin
    if (rst_n && u_sequencer.walk_wait_q) begin
      assert (walk_done_q.valid && (walk_done_q.reason == WALK_REPLAY));
    end
  end

  replay_channel_state_t                   control_state;
  logic                                    log_pop;
  logic                                    log_done;
  logic                                    gate_active;
  logic                                    gate_valid;
  logic                  [  HOST_ID_W-1:0] gate_host;
  opcode_e                                 gate_opcode;
  logic                  [POOL_LINE_W-1:0] gate_line;
  logic                                    replay_grant;
  logic                                    gate_lost;

  edg_replay_sequencer #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CHANNEL     (CHANNEL)
  ) u_sequencer (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .replay_sequencer_command_i(replay_command),
      .regs_replay_length_i      (replay_length),
      .regs_replay_timeout_i     (replay_timeout),
      .replay_control_state_o    (control_state),
      .log_replay_line_i         (log_line),
      .replay_log_pop_o          (log_pop),
      .replay_log_done_o         (log_done),
      .ingress_replay_head_i     (head),
      .ingress_replay_fatal_i    (host_fatal),
      .ingress_replay_active_i   (host_active),
      .replay_arbiter_active_o   (gate_active),
      .replay_arbiter_valid_o    (gate_valid),
      .replay_arbiter_host_o     (gate_host),
      .replay_arbiter_opcode_o   (gate_opcode),
      .replay_arbiter_line_o     (gate_line),
      .replay_arbiter_lost_o     (gate_lost),
      .arbiter_replay_grant_i    (replay_grant),
      .filter_replay_evict_i     (victim),
      .filter_replay_walk_done_i (walk_done_q)
  );

  logic                        log_grant;
  logic                        alloc;
  logic   [REQUESTER_ID_W-1:0] alloc_requester;
  logic   [         SEQ_W-1:0] next_seq;
  grant_t                      grant;

  edg_arbiter #(
      .NUM_HOSTS(NUM_HOSTS),
      .TRACKERS (TRACKERS),
      .COHERENT (1'b1)
  ) u_arbiter (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .ingress_arbiter_head_i           (head),
      .arbiter_ingress_pop_o            (pop),
      .qos_arbiter_min_ok_i             (min_ok),
      .qos_arbiter_max_ok_i             (max_ok),
      .qos_arbiter_satisfied_i          (satisfied),
      .qos_arbiter_owed_i               (owed),
      .tracker_arbiter_entry_ok_i       (entry_ok),
      .tracker_arbiter_log_entry_ok_i   (log_entry_ok),
      .tracker_arbiter_free_entry_i     (free_entry),
      .hazard_arbiter_ready_i           (hazard_ready),
      .tracker_arbiter_second_done_i    (second_done),
      .regs_arbiter_weight_i            (weight),
      .regs_arbiter_log_weight_i        (log_weight),
      .regs_arbiter_inflight_limit_i    (inflight_limit),
      .log_arbiter_request_i            (log_request),
      .log_arbiter_urgent_i             (log_urgent),
      .log_arbiter_hold_i               (log_hold),
      .log_arbiter_header_i             (log_header),
      .arbiter_log_grant_o              (log_grant),
      .replay_arbiter_active_i          (gate_active),
      .replay_arbiter_valid_i           (gate_valid),
      .replay_arbiter_host_i            (gate_host),
      .replay_arbiter_opcode_i          (gate_opcode),
      .replay_arbiter_line_i            (gate_line),
      .arbiter_replay_grant_o           (replay_grant),
      .regs_arbiter_time_i              (time_base),
      .trace_arbiter_command_i          (trace_command),
      .tracker_arbiter_complete_i       (complete),
      .arbiter_log_next_seq_o           (next_seq),
      .arbiter_tracker_alloc_o          (alloc),
      .arbiter_tracker_alloc_requester_o(alloc_requester),
      .arbiter_grant_o                  (grant),
      .filter_arbiter_slots_i           (slots),
      .filter_arbiter_evict_i           (victim),
      .filter_arbiter_walk_i            (walk),
      .tracker_arbiter_evict_entry_ok_i (evict_entry_ok),
      .replay_arbiter_lost_i            (gate_lost),
      .arbiter_filter_capture_walk_o    (capture_walk),
      .filter_arbiter_walk_done_i       (walk_done_q)
  );

  // replay control: a start pulse opens an active period, which ends no later than the cycle
  // after a divergence report, when every channel falls back to live mode
  logic active_q;
  logic diverge_q;

  always_ff @(posedge clk) begin
    active_q  <= rst_n && replay_command.active;
    diverge_q <= rst_n && control_state.diverge;
  end

  always_comb begin
    if (rst_n) begin
      assume (!replay_command.start || (replay_command.active && !active_q));
      assume (!replay_command.active || active_q || replay_command.start);
      assume (!diverge_q || !replay_command.active);
    end
  end

  // the timeout is a small value that holds for the whole replay
  logic [TIMEOUT_W-1:0] replay_timeout_q;

  always_ff @(posedge clk) replay_timeout_q <= replay_timeout;

  always_comb begin
    assume ((replay_timeout != '0) && (replay_timeout <= TIMEOUT_W'(4)));
    if (rst_n) assume (replay_timeout == replay_timeout_q);
  end

  // the ring holds a presented line, unchanged, until it is popped or the replay restarts
  log_line_t line_q;
  logic      line_held_q;

  always_ff @(posedge clk) begin
    line_q      <= log_line;
    line_held_q <= rst_n && log_line.valid && !log_pop;
  end

  always_comb begin
    if (rst_n && line_held_q && replay_command.active && !replay_command.start) begin
      assume (log_line == line_q);
    end
  end

endmodule
