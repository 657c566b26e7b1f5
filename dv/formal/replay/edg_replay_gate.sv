module edg_replay_gate
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input queue_head_t [  NUM_HOSTS-1:0] head,
    input logic        [  NUM_HOSTS-1:0] head_ok,
    input logic        [  NUM_HOSTS-1:0] capture_ok,
    input logic        [  NUM_HOSTS-1:0] slot_ok,
    input logic        [  NUM_HOSTS-1:0] lookup_ok,
    input logic        [  NUM_HOSTS-1:0] max_ok,
    input logic        [  NUM_HOSTS-1:0] min_ok,
    input logic        [  NUM_HOSTS-1:0] entry_ok,
    input logic                          hazard_ready,
    input logic                          log_hold,
    input logic                          inflight_room,
    input logic                          replay_active,
    input logic                          replay_valid,
    input logic        [  HOST_ID_W-1:0] replay_host,
    input opcode_e                       replay_opcode,
    input logic        [POOL_LINE_W-1:0] replay_line,
    input logic                          replay_lost,
    input victim_offer_t                 victim,
    input logic        [  NUM_HOSTS-1:0] pop,
    input logic                          evict_pick,
    input logic                          log_grant
);

  logic                 picked;
  logic [NUM_HOSTS-1:0] matched;
  logic [NUM_HOSTS-1:0] ready;
  logic [NUM_HOSTS-1:0] live_ok;

  // terms applied at the pick: a tracker entry, a victim slot for RDS and RDO, and the lookup
  // not taken by a walk step for a coherent head
  assign live_ok = entry_ok & slot_ok & lookup_ok;

  // any commit, an eviction of the start walk included, closes the gate for a cycle
  assign picked = (pop != '0) || evict_pick;

  // the named host's head matches the presented record, and every other term of its
  // eligibility holds
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      matched[h] = replay_active && replay_valid && (replay_host == HOST_ID_W'(h)) &&
          head[h].valid && (head[h].header.opcode == replay_opcode) &&
          (head[h].header.line == replay_line);
      ready[h] = head_ok[h] && capture_ok[h] && max_ok[h] && hazard_ready && !log_hold &&
          (min_ok[h] || inflight_room);
    end
  end

  logic [NUM_HOSTS-1:0] opened_q;
  logic [NUM_HOSTS-1:0] admitted_q;
  logic                 replay_active_q;
  logic                 replay_valid_q;
  logic                 evict_admitted_q;

  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      opened_q[h]   <= rst_n && matched[h] && ready[h] && !picked;
      admitted_q[h] <= rst_n && matched[h] && !picked;
    end
    replay_active_q  <= rst_n && replay_active;
    replay_valid_q   <= rst_n && replay_valid;
    evict_admitted_q <= rst_n && replay_active && replay_valid && !picked && victim.valid &&
        (replay_opcode == OP_EVICT) && (replay_line == victim.line) && (replay_lost == victim.lost);
  end

  // once a record is presented, a victim is evicted only when the record names it
  always_comb begin
    if (rst_n) begin
      a_evict_named :
      assert (!(replay_active_q && replay_valid_q && evict_pick) || evict_admitted_q);

      c_evict_named : cover (replay_active_q && replay_valid_q && evict_pick);
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    always_comb begin
      if (rst_n) begin
        // a matched, otherwise eligible host is granted unless the log requester is
        a_matched_granted : assert (!(opened_q[h] && live_ok[h]) || pop[h] || log_grant);

        // in replay only the host named by the record, with a matching head, is granted
        a_only_named : assert (!(replay_active_q && pop[h]) || admitted_q[h]);

        c_matched_granted : cover (opened_q[h] && pop[h]);
        c_matched_log_first : cover (opened_q[h] && live_ok[h] && log_grant);
      end
    end
  end

endmodule

bind edg_arbiter edg_replay_gate #(
    .NUM_HOSTS(NUM_HOSTS)
) u_replay_gate (
    .clk          (clk),
    .rst_n        (rst_n),
    .head         (ingress_arbiter_head_i),
    .head_ok      (head_ok),
    .capture_ok   (capture_ok),
    .slot_ok      (slot_ok),
    .lookup_ok    (lookup_ok),
    .max_ok       (qos_arbiter_max_ok_i),
    .min_ok       (qos_arbiter_min_ok_i),
    .entry_ok     (tracker_arbiter_entry_ok_i),
    .hazard_ready (hazard_arbiter_ready_i),
    .log_hold     (log_arbiter_hold_i),
    .inflight_room(inflight_room),
    .replay_active(replay_arbiter_active_i),
    .replay_valid (replay_arbiter_valid_i),
    .replay_host  (replay_arbiter_host_i),
    .replay_opcode(replay_arbiter_opcode_i),
    .replay_line  (replay_arbiter_line_i),
    .replay_lost  (replay_arbiter_lost_i),
    .victim       (filter_arbiter_evict_i),
    .pop          (arbiter_ingress_pop_o),
    .evict_pick   (evict_pick),
    .log_grant    (arbiter_log_grant_o)
);
