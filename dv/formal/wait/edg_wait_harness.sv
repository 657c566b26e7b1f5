module edg_wait_harness
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS    = 2,
    parameter int unsigned TRACKERS     = 4,
    parameter int unsigned WEIGHT_LIMIT = 255
) (
    input logic clk,

    input queue_head_t            [     NUM_HOSTS-1:0]                     head,
    input logic                   [     NUM_HOSTS-1:0]                     min_ok,
    input logic                   [     NUM_HOSTS-1:0]                     max_ok,
    input logic                   [     NUM_HOSTS-1:0]                     satisfied,
    input logic                   [     NUM_HOSTS-1:0]                     owed,
    input logic                   [     NUM_HOSTS-1:0]                     entry_ok,
    input logic                                                            log_entry_ok,
    input logic                   [  TRACKER_ID_W-1:0]                     free_entry,
    input logic                                                            hazard_ready,
    input logic                   [COMPLETE_PORTS-1:0]                     second_done,
    input logic                   [    INFLIGHT_W-1:0]                     inflight_limit,
    input logic                   [     NUM_HOSTS-1:0][      WEIGHT_W-1:0] weight,
    input logic                   [      WEIGHT_W-1:0]                     log_weight,
    input logic                                                            log_request,
    input logic                                                            log_urgent,
    input logic                                                            log_hold,
    input header_t                                                         log_header,
    input logic                                                            replay_active,
    input logic                                                            replay_valid,
    input logic                   [     HOST_ID_W-1:0]                     replay_host,
    input opcode_e                                                         replay_opcode,
    input logic                   [   POOL_LINE_W-1:0]                     replay_line,
    input logic                   [        TIME_W-1:0]                     time_base,
    input trace_channel_command_t                                          trace_command,
    input complete_t              [COMPLETE_PORTS-1:0]                     complete,
    input logic                   [     NUM_HOSTS-1:0][VICTIM_COUNT_W-1:0] slots,
    input victim_offer_t                                                   victim,
    input walk_slot_t                                                      walk,
    input logic                                                            evict_entry_ok,
    input logic                                                            replay_lost,
    input walk_done_t                                                      walk_done
);

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // The bound is stated for one configuration, so the weights are any values that hold from
  // reset on. A COMMIT that changes them starts a new configuration.
  logic [NUM_HOSTS-1:0][WEIGHT_W-1:0] weight_q;
  logic [WEIGHT_W-1:0] log_weight_q;

  always_ff @(posedge clk) begin
    weight_q     <= weight;
    log_weight_q <= log_weight;
  end

  always_comb begin
    if (rst_n) begin
      assume (weight == weight_q);
      assume (log_weight == log_weight_q);
    end
  end

  // The search for counterexamples runs on small weights, which keeps its depth cheap. The
  // proof itself takes every weight.
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) assume (weight[h] <= WEIGHT_W'(WEIGHT_LIMIT));
    assume (log_weight <= WEIGHT_W'(WEIGHT_LIMIT));
  end

  logic [NUM_HOSTS-1:0] pop;

  // a queue head stays until it is popped, and a pop with a second entry behind it leaves a head
  logic [NUM_HOSTS-1:0] head_kept_q;

  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      head_kept_q[h] <= head[h].valid && (!pop[h] || head[h].more);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        assume (!head_kept_q[h] || head[h].valid);
        assume (!head[h].more || head[h].valid);
      end
    end
  end
  logic                        log_grant;
  logic                        replay_grant;
  logic                        alloc;
  logic   [REQUESTER_ID_W-1:0] alloc_requester;
  logic   [         SEQ_W-1:0] next_seq;
  grant_t                      grant;
  logic                        capture_walk;

  // The arbiter is built with the filter, whose slots, victim offers, walk slots and walk ends
  // are free inputs, so the bound holds for any filter behaviour. The hosts' satisfied and owed
  // flags are free as well, so it holds for any share account of the pool.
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
      .replay_arbiter_active_i          (replay_active),
      .replay_arbiter_valid_i           (replay_valid),
      .replay_arbiter_host_i            (replay_host),
      .replay_arbiter_opcode_i          (replay_opcode),
      .replay_arbiter_line_i            (replay_line),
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
      .replay_arbiter_lost_i            (replay_lost),
      .arbiter_filter_capture_walk_o    (capture_walk),
      .filter_arbiter_walk_done_i       (walk_done)
  );

endmodule
