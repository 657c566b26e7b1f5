module edg_arbiter
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned TRACKERS  = 192,
    parameter bit          COHERENT  = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // host queue heads
    input  queue_head_t [NUM_HOSTS-1:0] ingress_arbiter_head_i,
    output logic        [NUM_HOSTS-1:0] arbiter_ingress_pop_o,

    // eligibility
    input logic [     NUM_HOSTS-1:0]               qos_arbiter_min_ok_i,
    input logic [     NUM_HOSTS-1:0]               qos_arbiter_max_ok_i,
    input logic [     NUM_HOSTS-1:0]               qos_arbiter_satisfied_i,
    input logic [     NUM_HOSTS-1:0]               qos_arbiter_owed_i,
    input logic [     NUM_HOSTS-1:0]               tracker_arbiter_entry_ok_i,
    input logic                                    tracker_arbiter_log_entry_ok_i,
    input logic [  TRACKER_ID_W-1:0]               tracker_arbiter_free_entry_i,
    input logic                                    hazard_arbiter_ready_i,
    input logic [COMPLETE_PORTS-1:0]               tracker_arbiter_second_done_i,
    input logic [     NUM_HOSTS-1:0][WEIGHT_W-1:0] regs_arbiter_weight_i,
    input logic [      WEIGHT_W-1:0]               regs_arbiter_log_weight_i,
    input logic [    INFLIGHT_W-1:0]               regs_arbiter_inflight_limit_i,

    // log requester
    input  logic    log_arbiter_request_i,
    input  logic    log_arbiter_urgent_i,
    input  logic    log_arbiter_hold_i,
    input  header_t log_arbiter_header_i,
    output logic    arbiter_log_grant_o,

    // replay gate
    input  logic                      replay_arbiter_active_i,
    input  logic                      replay_arbiter_valid_i,
    input  logic    [  HOST_ID_W-1:0] replay_arbiter_host_i,
    input  opcode_e                   replay_arbiter_opcode_i,
    input  logic    [POOL_LINE_W-1:0] replay_arbiter_line_i,
    input  logic                      replay_arbiter_lost_i,
    output logic                      arbiter_replay_grant_o,

    // capture rule, cut and sequence toward the trace logger
    input  logic                   [        TIME_W-1:0] regs_arbiter_time_i,
    input  trace_channel_command_t                      trace_arbiter_command_i,
    input  complete_t              [COMPLETE_PORTS-1:0] tracker_arbiter_complete_i,
    output logic                   [         SEQ_W-1:0] arbiter_log_next_seq_o,

    // tracker allocation in the pick cycle, registered grant one cycle later
    output logic                        arbiter_tracker_alloc_o,
    output logic   [REQUESTER_ID_W-1:0] arbiter_tracker_alloc_requester_o,
    output grant_t                      arbiter_grant_o,

    // snoop filter: victim slots, the oldest victim, walk steps and the capture walk
    input  logic          [NUM_HOSTS-1:0][VICTIM_COUNT_W-1:0] filter_arbiter_slots_i,
    input  victim_offer_t                                     filter_arbiter_evict_i,
    input  walk_slot_t                                        filter_arbiter_walk_i,
    input  logic                                              tracker_arbiter_evict_entry_ok_i,
    output logic                                              arbiter_filter_capture_walk_o,
    input  walk_done_t                                        filter_arbiter_walk_done_i
);

  // the eviction requester is never second class, so the deficit rounds leave it out
  localparam int unsigned REQUESTERS = NUM_HOSTS + 2;
  localparam int unsigned SECOND_REQUESTERS = NUM_HOSTS + 1;
  localparam int unsigned LOG_REQUESTER = NUM_HOSTS;
  localparam int unsigned EVICT_REQUESTER = NUM_HOSTS + 1;

  // registered eligibility
  logic   [    REQUESTERS-1:0] eligible_q;
  logic   [    REQUESTERS-1:0] first_class_q;
  logic                        replay_active_q;
  logic                        strict_q;
  logic                        logged_q;
  grant_t                      grant_q;

  // pick
  logic   [    REQUESTERS-1:0] pick_live_ok;
  logic   [    REQUESTERS-1:0] pick_candidate;
  logic   [    REQUESTERS-1:0] first_grant;
  logic                        first_valid;
  logic   [    REQUESTERS-1:0] second_grant;
  logic                        second_valid;
  logic   [    REQUESTERS-1:0] pick;
  logic                        pick_valid;
  logic   [REQUESTER_ID_W-1:0] pick_requester;
  logic   [     NUM_HOSTS-1:0] host_pick;
  logic                        host_picked;
  logic                        evict_pick;
  logic                        commit_picked;
  logic                        second_pick;
  logic   [    REQUESTERS-1:0] owed_grant;

  // filter terms judged at the pick
  logic   [     NUM_HOSTS-1:0] head_coherent;
  logic   [     NUM_HOSTS-1:0] head_caches;
  logic   [     NUM_HOSTS-1:0] slot_ok;
  logic   [     NUM_HOSTS-1:0] lookup_ok;
  logic                        lookup_blocked;
  logic                        lookup_pick;
  logic                        lookup_pick_q;
  logic   [     NUM_HOSTS-1:0] slot_pick_q;
  logic   [   POOL_LINE_W-1:0] victim_line_q;
  logic                        victim_lost_q;
  logic                        victim_checked_q;
  logic                        victim_same;
  logic                        evict_live_ok;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      head_coherent[h] = COHERENT && ingress_arbiter_head_i[h].valid &&
          ingress_arbiter_head_i[h].header.coherent;
      head_caches[h] = head_coherent[h] && opcode_caches(ingress_arbiter_head_i[h].header.opcode);
    end
  end

  // The slot count does not hold the pick of the last cycle yet, which enters F1 now.
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      slot_ok[h] = !head_caches[h] || ((filter_arbiter_slots_i[h] != '0) &&
          !(slot_pick_q[h] && (filter_arbiter_slots_i[h] == VICTIM_COUNT_W'(1))));
    end
  end

  // a walk step takes the lookup in the next cycle, and a running walk gets every other one
  assign lookup_blocked = COHERENT &&
      (filter_arbiter_walk_i.step || (filter_arbiter_walk_i.walking && lookup_pick_q));
  assign lookup_ok = ~(head_coherent &{NUM_HOSTS{lookup_blocked}});

  // Under the capture rule and the replay gate the eviction was judged on the line offered in
  // the last cycle, which the next victim replaces in the second cycle after a pick. The victim
  // then waits a cycle, so evictions come at most every third cycle there.
  assign victim_same = filter_arbiter_evict_i.valid && (!victim_checked_q ||
      ((filter_arbiter_evict_i.line == victim_line_q) &&
       (filter_arbiter_evict_i.lost == victim_lost_q)));
  assign evict_live_ok = COHERENT && victim_same && tracker_arbiter_evict_entry_ok_i &&
      !lookup_blocked;

  // entry_ok and the log request already count last cycle's grant, so they are applied at the
  // pick. Registering them again would let one allocation too many, or a stale request, through.
  assign pick_live_ok = {
    evict_live_ok,
    tracker_arbiter_log_entry_ok_i && log_arbiter_request_i,
    tracker_arbiter_entry_ok_i & slot_ok & lookup_ok
  };
  assign pick_candidate = eligible_q & pick_live_ok;

  logic [SECOND_REQUESTERS-1:0][WEIGHT_W-1:0] requester_weight;

  assign requester_weight[NUM_HOSTS-1:0] = regs_arbiter_weight_i;
  assign requester_weight[LOG_REQUESTER] = regs_arbiter_log_weight_i;

  // share account
  // The hosts' levels are kept for the whole pool by the QoS unit. The log requester serves one
  // channel, so its levels are kept here against the channel's own grants, with the same rules.
  // Its weight joins the sums only while it asks, because outside a capture it would draw every
  // other level down.
  localparam int unsigned WEIGHT_SUM_W = WEIGHT_W + $clog2(SECOND_REQUESTERS);
  localparam int unsigned ACCOUNT_W = WEIGHT_SUM_W + 4;

  typedef logic signed [ACCOUNT_W-1:0] level_t;
  typedef logic signed [ACCOUNT_W:0] level_step_t;

  logic   [     WEIGHT_SUM_W-1:0] weight_total;
  logic   [     WEIGHT_SUM_W-1:0] weight_open;
  logic   [     WEIGHT_SUM_W-1:0] weight_total_q;
  logic   [     WEIGHT_SUM_W-1:0] weight_open_q;
  level_t                         level_limit_q;
  level_t                         log_plain_level_q;
  level_t                         log_open_level_q;
  logic   [SECOND_REQUESTERS-1:0] satisfied;
  logic   [SECOND_REQUESTERS-1:0] level_owed;
  logic   [SECOND_REQUESTERS-1:0] account_grant;
  logic                           account_any;
  logic                           account_open;
  logic                           account_log;

  assign satisfied[NUM_HOSTS-1:0]  = qos_arbiter_satisfied_i;
  assign level_owed[NUM_HOSTS-1:0] = qos_arbiter_owed_i;
  assign satisfied[LOG_REQUESTER]  = log_plain_level_q > level_t'(0);
  assign level_owed[LOG_REQUESTER] = satisfied[LOG_REQUESTER] || (log_open_level_q > level_t'(0));

  always_comb begin
    weight_total = '0;
    weight_open  = '0;
    for (int unsigned r = 0; r < SECOND_REQUESTERS; r++) begin
      if (r != LOG_REQUESTER || log_arbiter_request_i) begin
        weight_total = weight_total + WEIGHT_SUM_W'(requester_weight[r]);
        if (!satisfied[r]) weight_open = weight_open + WEIGHT_SUM_W'(requester_weight[r]);
      end
      account_grant[r] = grant_q.valid && !grant_q.first_class &&
          (grant_q.requester == REQUESTER_ID_W'(r));
    end
  end

  assign account_any  = (account_grant != '0);
  assign account_open = ((account_grant & ~satisfied) != '0);
  assign account_log  = account_grant[LOG_REQUESTER];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_total_q <= '0;
      weight_open_q  <= '0;
      level_limit_q  <= '0;
    end else begin
      weight_total_q <= weight_total;
      weight_open_q  <= weight_open;
      level_limit_q  <= level_t'({weight_total_q, 2'b00});
    end
  end

  // held within four weight sums either side, because the log requester's own flag shows its
  // grant two cycles after the pick, and a lower limit forgave it the owed grants taken meanwhile
  function automatic level_t level_clamp(input level_step_t value, input level_t limit);
    if (value > level_step_t'(limit)) return limit;
    if (value < -level_step_t'(limit)) return -limit;
    return level_t'(value);
  endfunction

  level_step_t log_weight;
  level_step_t log_plain_next;
  level_step_t log_open_next;

  assign log_weight = level_step_t'({1'b0, requester_weight[LOG_REQUESTER]});
  assign log_plain_next = log_plain_level_q + (account_any ? log_weight : level_step_t'(0)) -
      (account_log ? level_step_t'({1'b0, weight_total_q}) : level_step_t'(0));
  assign log_open_next = log_open_level_q + (account_open ? log_weight : level_step_t'(0)) -
      (account_log ? level_step_t'({1'b0, weight_open_q}) : level_step_t'(0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_plain_level_q <= '0;
      log_open_level_q  <= '0;
    end else begin
      log_plain_level_q <= level_clamp(log_plain_next, level_limit_q);
      log_open_level_q  <= satisfied[LOG_REQUESTER] ? level_t'(0) :
          level_clamp(log_open_next, level_limit_q);
    end
  end

  edg_rr_arbiter #(
      .WIDTH(REQUESTERS)
  ) u_first_rr (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_i    (pick_candidate & first_class_q),
      .advance_i    (1'b1),
      .grant_o      (first_grant),
      .grant_valid_o(first_valid)
  );

  // owed round
  // RDS and RDO heads on a coherent extent are left to the deficit rounds, or a host held by its
  // own victim slots would be owed and take each freed slot ahead of the other hosts. The round
  // pauses after OWED_RUN owed grants with no deficit-round grant between them, so that such a
  // head is not held without bound.
  localparam int unsigned OWED_RUN = 8;
  localparam int unsigned OWED_RUN_W = $clog2(OWED_RUN + 1);

  logic [SECOND_REQUESTERS-1:0] owed_request;
  logic [SECOND_REQUESTERS-1:0] owed_rr_grant;
  logic                         owed_any;
  logic                         owed_valid;
  logic [       OWED_RUN_W-1:0] owed_run_q;
  logic                         owed_paused_q;

  // satisfied requesters, which take less than their weight's fraction, go first, so that a host
  // held by its own ceiling is not held further by the requesters that share the rest
  logic [SECOND_REQUESTERS-1:0] owed_first;
  logic [SECOND_REQUESTERS-1:0] owed_tier;

  assign owed_request = pick_candidate[SECOND_REQUESTERS-1:0] &
      ~first_class_q[SECOND_REQUESTERS-1:0] & level_owed & {1'b1, ~head_caches};
  assign owed_first   = owed_request & satisfied;
  assign owed_tier    = (owed_first != '0) ? owed_first : owed_request;
  assign owed_valid   = owed_any && !owed_paused_q;

  edg_rr_arbiter #(
      .WIDTH(SECOND_REQUESTERS)
  ) u_owed_rr (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_i    (owed_tier),
      .advance_i    (!first_valid && !owed_paused_q),
      .grant_o      (owed_rr_grant),
      .grant_valid_o(owed_any)
  );

  assign owed_grant = {1'b0, owed_rr_grant};

  logic [SECOND_REQUESTERS-1:0]               requester_present;
  logic [SECOND_REQUESTERS-1:0]               second_request;
  logic [SECOND_REQUESTERS-1:0]               second_dwrr_grant;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      requester_present[h] = ingress_arbiter_head_i[h].valid;
    end
    requester_present[LOG_REQUESTER] = log_arbiter_request_i;
  end

  assign second_request = pick_candidate[SECOND_REQUESTERS-1:0] &
      ~first_class_q[SECOND_REQUESTERS-1:0];

  edg_arbiter_dwrr #(
      .REQUESTERS(SECOND_REQUESTERS)
  ) u_dwrr (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_i    (second_request),
      .present_i    (requester_present),
      .weight_i     (requester_weight),
      .advance_i    (!first_valid && !owed_valid),
      .grant_o      (second_dwrr_grant),
      .grant_valid_o(second_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_run_q    <= '0;
      owed_paused_q <= 1'b0;
    end else if (!first_valid && owed_valid) begin
      owed_run_q    <= owed_run_q + 1'b1;
      owed_paused_q <= (owed_run_q == OWED_RUN_W'(OWED_RUN - 1));
    end else if (!first_valid && second_valid) begin
      owed_run_q    <= '0;
      owed_paused_q <= 1'b0;
    end
  end

  assign second_grant  = {1'b0, second_dwrr_grant};
  assign pick          = first_valid ? first_grant : (owed_valid ? owed_grant :
      (second_valid ? second_grant : '0));
  assign pick_valid    = first_valid || owed_valid || second_valid;
  assign second_pick   = !first_valid && (owed_valid || second_valid);
  assign host_pick     = pick[NUM_HOSTS-1:0];
  assign host_picked   = (host_pick != '0);
  assign evict_pick    = pick[EVICT_REQUESTER];
  assign commit_picked = host_picked || evict_pick;
  assign lookup_pick   = ((host_pick & head_coherent) != '0) || evict_pick;

  always_comb begin
    pick_requester = '0;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (pick[r]) pick_requester = pick_requester | REQUESTER_ID_W'(r);
    end
  end

  // pick-cycle outputs
  logic replay_fresh_q;

  assign arbiter_ingress_pop_o = host_pick;
  assign arbiter_log_grant_o = pick[LOG_REQUESTER];
  // In replay only the named requester and the log requester can be candidates, so every other
  // pick is the record's, except an eviction of the start walk. This keeps the wide host OR off
  // the path.
  assign arbiter_replay_grant_o = replay_active_q && pick_valid && !pick[LOG_REQUESTER] &&
      !(evict_pick && replay_fresh_q);
  assign arbiter_tracker_alloc_o = pick_valid;
  assign arbiter_tracker_alloc_requester_o = pick_requester;

  // second-class in flight
  logic [INFLIGHT_W-1:0] inflight_q;
  logic [INFLIGHT_W-1:0] inflight_done;
  logic [INFLIGHT_W-1:0] inflight_after_done;
  logic [INFLIGHT_W-1:0] inflight_next;
  logic                  inflight_room_idle;
  logic                  inflight_room_granted;
  logic                  inflight_room;

  always_comb begin
    inflight_done = '0;
    for (int unsigned k = 0; k < COMPLETE_PORTS; k++) begin
      inflight_done = inflight_done + INFLIGHT_W'(tracker_arbiter_second_done_i[k]);
    end
  end

  assign inflight_after_done = inflight_q - inflight_done;
  assign inflight_next = inflight_after_done + INFLIGHT_W'(second_pick);

  // both outcomes of this pick are compared ahead of it to keep the add off the pick path
  assign inflight_room_idle = inflight_after_done < regs_arbiter_inflight_limit_i;
  assign inflight_room_granted = (inflight_after_done + 1'b1) < regs_arbiter_inflight_limit_i;
  assign inflight_room = second_pick ? inflight_room_granted : inflight_room_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (second_pick || (tracker_arbiter_second_done_i != '0)) begin
      inflight_q <= inflight_next;
    end
  end

  // capture rule, start drain and young heads
  // The ring and record fields of the command belong to the trace logger.
  /* verilator lint_off UNUSEDSIGNAL */
  trace_channel_command_t                                  command;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   [NUM_HOSTS-1:0]                  head_valid;
  logic                   [NUM_HOSTS-1:0][POOL_LINE_W-1:0] head_line;
  logic                   [NUM_HOSTS-1:0][     TIME_W-1:0] head_arrival;
  logic                                                    commit_valid;
  logic                   [NUM_HOSTS-1:0]                  capture_ok;
  logic                                                    capture_evict_ok;
  logic                                                    capture_strict;
  logic                                                    capture_logged;

  assign command = trace_arbiter_command_i;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      head_valid[h]   = ingress_arbiter_head_i[h].valid;
      head_line[h]    = ingress_arbiter_head_i[h].header.line;
      head_arrival[h] = ingress_arbiter_head_i[h].header.arrival;
    end
  end

  assign commit_valid = grant_q.valid && (grant_q.requester != REQUESTER_ID_W'(LOG_REQUESTER));

  edg_arbiter_capture #(
      .NUM_HOSTS(NUM_HOSTS),
      .TRACKERS (TRACKERS),
      .COHERENT (COHERENT)
  ) u_capture (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_valid_i   (head_valid),
      .head_line_i    (head_line),
      .head_arrival_i (head_arrival),
      .host_pick_i    (host_pick),
      .victim_line_i  (filter_arbiter_evict_i.line),
      .evict_pick_i   (evict_pick),
      .commit_valid_i (commit_valid),
      .commit_strict_i(grant_q.strict),
      .commit_entry_i (grant_q.entry),
      .commit_line_i  (grant_q.header.line),
      .complete_i     (tracker_arbiter_complete_i),
      .capturing_i    (command.capturing),
      .start_i        (command.start),
      .stop_i         (command.stop),
      .hold_young_i   (command.hold_young),
      .cut_i          (command.cut),
      .time_i         (regs_arbiter_time_i),
      .replay_active_i(replay_arbiter_active_i),
      .walk_done_i    (filter_arbiter_walk_done_i),
      .host_ok_o      (capture_ok),
      .evict_ok_o     (capture_evict_ok),
      .strict_o       (capture_strict),
      .logged_o       (capture_logged),
      .walk_start_o   (arbiter_filter_capture_walk_o)
  );

  // replay gate
  // Until a channel presents its first record, its start walk runs, and the victims of that
  // walk are evicted without a record.
  logic                 replay_fresh;
  logic                 evict_gated;
  logic                 evict_gate_ok;
  logic [NUM_HOSTS-1:0] gate_ok;

  assign replay_fresh = replay_arbiter_active_i && !replay_arbiter_valid_i &&
      (replay_fresh_q || !replay_active_q);
  assign evict_gated = replay_arbiter_active_i && !replay_fresh;

  // after any grant in replay the gate moves to the next record, so nothing is eligible in the
  // cycle after one
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      gate_ok[h] = !replay_arbiter_active_i ||
          (replay_arbiter_valid_i && !commit_picked &&
           (replay_arbiter_host_i == HOST_ID_W'(h)) &&
           (ingress_arbiter_head_i[h].header.opcode == replay_arbiter_opcode_i) &&
           (ingress_arbiter_head_i[h].header.line == replay_arbiter_line_i));
    end
    evict_gate_ok = !evict_gated ||
        (!commit_picked && replay_arbiter_valid_i && (replay_arbiter_opcode_i == OP_EVICT) &&
         (filter_arbiter_evict_i.line == replay_arbiter_line_i) &&
         (filter_arbiter_evict_i.lost == replay_arbiter_lost_i));
  end

  // next eligibility
  logic [REQUESTERS-1:0] eligible_d;
  logic [REQUESTERS-1:0] first_class_d;
  logic [ NUM_HOSTS-1:0] head_ok;

  // a popped head stays eligible only with a second entry behind it
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      head_ok[h] = ingress_arbiter_head_i[h].valid &&
          (!host_pick[h] || ingress_arbiter_head_i[h].more);
      eligible_d[h] = head_ok[h] && gate_ok[h] && capture_ok[h] && qos_arbiter_max_ok_i[h] &&
          hazard_arbiter_ready_i && !log_arbiter_hold_i &&
          (qos_arbiter_min_ok_i[h] || inflight_room);
      first_class_d[h] = qos_arbiter_min_ok_i[h];
    end
    eligible_d[LOG_REQUESTER] = hazard_arbiter_ready_i && (log_arbiter_urgent_i || inflight_room);
    first_class_d[LOG_REQUESTER] = log_arbiter_urgent_i;
    eligible_d[EVICT_REQUESTER] = COHERENT && filter_arbiter_evict_i.valid && !evict_pick &&
        evict_gate_ok && capture_evict_ok && hazard_arbiter_ready_i && !log_arbiter_hold_i;
    first_class_d[EVICT_REQUESTER] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_q       <= '0;
      first_class_q    <= '0;
      replay_active_q  <= 1'b0;
      replay_fresh_q   <= 1'b0;
      strict_q         <= 1'b0;
      logged_q         <= 1'b0;
      lookup_pick_q    <= 1'b0;
      slot_pick_q      <= '0;
      victim_line_q    <= '0;
      victim_lost_q    <= 1'b0;
      victim_checked_q <= 1'b0;
    end else begin
      eligible_q       <= eligible_d;
      first_class_q    <= first_class_d;
      replay_active_q  <= replay_arbiter_active_i;
      replay_fresh_q   <= replay_fresh;
      strict_q         <= capture_strict;
      logged_q         <= capture_logged;
      lookup_pick_q    <= lookup_pick;
      slot_pick_q      <= host_pick & head_caches;
      victim_line_q    <= filter_arbiter_evict_i.line;
      victim_lost_q    <= filter_arbiter_evict_i.lost;
      victim_checked_q <= capture_strict;
    end
  end

  // commit sequence, hosts and evictions
  logic [SEQ_W-1:0] seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (commit_picked) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // registered grant
  header_t pick_header;
  header_t evict_header;

  always_comb begin
    evict_header          = '0;
    evict_header.opcode   = OP_EVICT;
    evict_header.line     = filter_arbiter_evict_i.line;
    evict_header.lost     = filter_arbiter_evict_i.lost;
    evict_header.coherent = 1'b1;
    evict_header.arrival  = regs_arbiter_time_i;
  end

  always_comb begin
    pick_header = pick[LOG_REQUESTER] ? log_arbiter_header_i : '0;
    if (evict_pick) pick_header = evict_header;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (host_pick[h]) pick_header = pick_header | ingress_arbiter_head_i[h].header;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q.valid <= 1'b0;
    end else begin
      grant_q.valid <= pick_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q.requester   <= '0;
      grant_q.header      <= '0;
      grant_q.seq         <= '0;
      grant_q.first_class <= 1'b0;
      grant_q.strict      <= 1'b0;
      grant_q.logged      <= 1'b0;
      grant_q.entry       <= '0;
    end else if (pick_valid) begin
      grant_q.requester   <= pick_requester;
      grant_q.header      <= pick_header;
      grant_q.seq         <= pick[LOG_REQUESTER] ? '0 : seq_q;
      grant_q.first_class <= first_valid;
      grant_q.strict      <= commit_picked && strict_q;
      grant_q.logged      <= commit_picked && logged_q && !command.stop;
      grant_q.entry       <= tracker_arbiter_free_entry_i;
    end
  end

  assign arbiter_grant_o = grant_q;
  assign arbiter_log_next_seq_o = seq_q;

endmodule
