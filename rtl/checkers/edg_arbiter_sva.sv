module edg_arbiter_sva
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS = 8,
    parameter  int unsigned TRACKERS  = 192,
    parameter  bit          COHERENT  = 1'b1,
    localparam int unsigned BUCKETS   = 2048,
    localparam int unsigned BUCKET_W  = $clog2(BUCKETS)
) (
    input logic clk,
    input logic rst_n,
    input queue_head_t [NUM_HOSTS-1:0] ingress_arbiter_head_i,
    input logic [NUM_HOSTS-1:0] arbiter_ingress_pop_o,
    input logic [NUM_HOSTS-1:0] qos_arbiter_min_ok_i,
    input logic [NUM_HOSTS-1:0] qos_arbiter_max_ok_i,
    input logic [NUM_HOSTS-1:0] tracker_arbiter_entry_ok_i,
    input logic tracker_arbiter_log_entry_ok_i,
    input logic [TRACKER_ID_W-1:0] tracker_arbiter_free_entry_i,
    input logic hazard_arbiter_ready_i,
    input logic [COMPLETE_PORTS-1:0] tracker_arbiter_second_done_i,
    input logic [INFLIGHT_W-1:0] regs_arbiter_inflight_limit_i,
    input logic log_arbiter_request_i,
    input logic log_arbiter_urgent_i,
    input logic log_arbiter_hold_i,
    input header_t log_arbiter_header_i,
    input logic arbiter_log_grant_o,
    input logic replay_arbiter_active_i,
    input logic replay_arbiter_valid_i,
    input logic [HOST_ID_W-1:0] replay_arbiter_host_i,
    input opcode_e replay_arbiter_opcode_i,
    input logic [POOL_LINE_W-1:0] replay_arbiter_line_i,
    input logic arbiter_replay_grant_o,
    input logic arbiter_tracker_alloc_o,
    input logic [REQUESTER_ID_W-1:0] arbiter_tracker_alloc_requester_o,
    input grant_t arbiter_grant_o,
    input logic [NUM_HOSTS+1:0] pick_candidate,
    input logic [NUM_HOSTS+1:0] first_class_q,
    input logic [NUM_HOSTS+1:0] pick,
    input logic first_valid,
    input logic owed_valid,
    input logic [INFLIGHT_W-1:0] inflight_q,
    input logic [TIME_W-1:0] regs_arbiter_time_i,
    input trace_channel_command_t trace_arbiter_command_i,
    input complete_t [COMPLETE_PORTS-1:0] tracker_arbiter_complete_i,
    input logic [SEQ_W-1:0] arbiter_log_next_seq_o,
    input logic bucket_raise,
    input logic [BUCKET_W-1:0] bucket_raised,
    input logic [COMPLETE_PORTS-1:0] bucket_drop,
    input logic [COMPLETE_PORTS-1:0][BUCKET_W-1:0] bucket_dropped,
    input logic [1:0] bucket_fill[BUCKETS],
    input logic prior_raise,
    input logic [COMPLETE_PORTS-1:0] prior_drop,
    input logic [TRACKER_COUNT_W-1:0] prior_count,
    input logic [NUM_HOSTS-1:0][WEIGHT_W-1:0] regs_arbiter_weight_i,
    input logic [WEIGHT_W-1:0] regs_arbiter_log_weight_i,
    input logic [NUM_HOSTS:0][WEIGHT_W:0] deficit,
    input logic [NUM_HOSTS-1:0] head_ok,
    input logic [NUM_HOSTS-1:0] capture_ok,
    input logic inflight_room,
    input logic [NUM_HOSTS-1:0][VICTIM_COUNT_W-1:0] filter_arbiter_slots_i,
    input victim_offer_t filter_arbiter_evict_i,
    input walk_slot_t filter_arbiter_walk_i,
    input logic tracker_arbiter_evict_entry_ok_i,
    input logic replay_arbiter_lost_i,
    input logic arbiter_filter_capture_walk_o,
    input walk_done_t filter_arbiter_walk_done_i
);

  localparam int unsigned REQUESTERS = NUM_HOSTS + 2;
  localparam int unsigned SECOND_REQUESTERS = NUM_HOSTS + 1;
  localparam int unsigned EVICT = NUM_HOSTS + 1;
  localparam logic [REQUESTER_ID_W-1:0] LOG_ID = REQUESTER_ID_W'(NUM_HOSTS);
  localparam logic [REQUESTER_ID_W-1:0] EVICT_ID = REQUESTER_ID_W'(EVICT);
  localparam int unsigned WAIT_W = $clog2(REQUESTERS + 1);

  default clocking @(posedge clk);
  endclocking

  // a net of its own keeps lint from reading rst_n as a synchronous reset here
  logic in_reset;

  assign in_reset = !rst_n;

  default disable iff (in_reset);

  logic [REQUESTERS-1:0] granted;
  logic [REQUESTERS-1:0] first_waiting;
  logic                  second_granted;
  logic                  evict_granted;

  assign evict_granted = arbiter_tracker_alloc_o && (arbiter_tracker_alloc_requester_o == EVICT_ID);
  assign granted = {evict_granted, arbiter_log_grant_o, arbiter_ingress_pop_o};
  assign first_waiting = pick_candidate & first_class_q;
  assign second_granted = arbiter_tracker_alloc_o && !first_valid && !owed_valid;

  // gate match as the arbiter saw it
  logic [NUM_HOSTS-1:0] gate_match;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      gate_match[h] = replay_arbiter_valid_i && (replay_arbiter_host_i == HOST_ID_W'(h)) &&
          (ingress_arbiter_head_i[h].header.opcode == replay_arbiter_opcode_i) &&
          (ingress_arbiter_head_i[h].header.line == replay_arbiter_line_i);
    end
  end

  // inputs of the last two cycles
  logic    [   NUM_HOSTS-1:0] max_ok_q;
  logic    [   NUM_HOSTS-1:0] min_ok_q;
  logic    [   NUM_HOSTS-1:0] min_ok_qq;
  logic    [   NUM_HOSTS-1:0] more_q;
  logic    [   NUM_HOSTS-1:0] pop_q;
  logic    [   NUM_HOSTS-1:0] gate_match_q;
  logic                       hazard_ready_q;
  logic                       hold_q;
  logic                       replay_active_q;
  logic                       urgent_q;
  logic                       urgent_qq;
  logic    [  INFLIGHT_W-1:0] limit_q;
  logic    [  INFLIGHT_W-1:0] limit_qq;
  logic    [  INFLIGHT_W-1:0] inflight_qq;
  logic    [  REQUESTERS-1:0] granted_q;
  header_t                    pick_header_q;
  logic    [TRACKER_ID_W-1:0] free_entry_q;

  header_t                    pick_header;

  always_comb begin
    pick_header = log_arbiter_header_i;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (arbiter_ingress_pop_o[h]) pick_header = ingress_arbiter_head_i[h].header;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_ok_q        <= '0;
      min_ok_q        <= '0;
      min_ok_qq       <= '0;
      more_q          <= '0;
      pop_q           <= '0;
      gate_match_q    <= '0;
      hazard_ready_q  <= 1'b0;
      hold_q          <= 1'b0;
      replay_active_q <= 1'b0;
      urgent_q        <= 1'b0;
      urgent_qq       <= 1'b0;
      limit_q         <= '0;
      limit_qq        <= '0;
      inflight_qq     <= '0;
      granted_q       <= '0;
      pick_header_q   <= '0;
      free_entry_q    <= '0;
    end else begin
      max_ok_q  <= qos_arbiter_max_ok_i;
      min_ok_q  <= qos_arbiter_min_ok_i;
      min_ok_qq <= min_ok_q;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) more_q[h] <= ingress_arbiter_head_i[h].more;
      pop_q           <= arbiter_ingress_pop_o;
      gate_match_q    <= gate_match;
      hazard_ready_q  <= hazard_arbiter_ready_i;
      hold_q          <= log_arbiter_hold_i;
      replay_active_q <= replay_arbiter_active_i;
      urgent_q        <= log_arbiter_urgent_i;
      urgent_qq       <= urgent_q;
      limit_q         <= regs_arbiter_inflight_limit_i;
      limit_qq        <= limit_q;
      inflight_qq     <= inflight_q;
      granted_q       <= granted;
      pick_header_q   <= pick_header;
      free_entry_q    <= tracker_arbiter_free_entry_i;
    end
  end

  // known after reset
  a_known :
  assert property (!$isunknown(
      {
        arbiter_ingress_pop_o,
        arbiter_log_grant_o,
        arbiter_replay_grant_o,
        arbiter_tracker_alloc_o,
        arbiter_grant_o.valid
      }
  ));

  // one grant per cycle
  a_one_grant :
  assert property ($onehot0(granted));
  a_alloc_matches :
  assert property (arbiter_tracker_alloc_o == (granted != '0));
  a_pick_matches :
  assert property (pick == granted);

  // the registered grant carries the pick of the cycle before
  a_grant_valid :
  assert property (arbiter_grant_o.valid == (granted_q != '0));
  a_grant_header :
  assert property (arbiter_grant_o.valid && !granted_q[EVICT] |->
                   arbiter_grant_o.header == pick_header_q);
  a_grant_entry :
  assert property (arbiter_grant_o.valid |-> arbiter_grant_o.entry == free_entry_q);

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_requester
    localparam int unsigned INDEX = r;
    localparam logic [REQUESTER_ID_W-1:0] ID = REQUESTER_ID_W'(INDEX);

    a_alloc_requester :
    assert property (granted[r] |-> arbiter_tracker_alloc_requester_o == ID);
    a_grant_requester :
    assert property (granted_q[r] |-> arbiter_grant_o.requester == ID);

    // first-class requesters wait at most one round of the others
    logic [WAIT_W-1:0] wait_count_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_count_q <= '0;
      end else if (!first_waiting[r] || granted[r]) begin
        wait_count_q <= '0;
      end else if (arbiter_tracker_alloc_o) begin
        wait_count_q <= wait_count_q + 1'b1;
      end
    end

    a_first_wait_bound :
    assert property (wait_count_q <= WAIT_W'(REQUESTERS - 1));
  end

  // eligibility of a host grant
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    a_pop_head_valid :
    assert property (arbiter_ingress_pop_o[h] |-> ingress_arbiter_head_i[h].valid);
    a_pop_entry_ok :
    assert property (arbiter_ingress_pop_o[h] |-> tracker_arbiter_entry_ok_i[h]);
    a_pop_registered_ok :
    assert property (arbiter_ingress_pop_o[h] |-> max_ok_q[h] && hazard_ready_q && !hold_q);
    a_pop_back_to_back_more :
    assert property (arbiter_ingress_pop_o[h] && pop_q[h] |-> more_q[h]);
    a_pop_replay_gate :
    assert property (arbiter_ingress_pop_o[h] && replay_active_q |->
                     gate_match_q[h] && pop_q == '0);
    a_grant_host_class :
    assert property (granted_q[h] |-> arbiter_grant_o.first_class == min_ok_qq[h]);
  end

  // eligibility of a log grant
  a_log_eligible :
  assert property (arbiter_log_grant_o |->
                   tracker_arbiter_log_entry_ok_i && log_arbiter_request_i && hazard_ready_q);
  a_log_grant :
  assert property (granted_q[NUM_HOSTS] |->
                   arbiter_grant_o.seq == '0 && arbiter_grant_o.first_class == urgent_qq);

  a_replay_grant_host :
  assert property (arbiter_ingress_pop_o != '0 |-> arbiter_replay_grant_o == replay_active_q);
  a_replay_grant_none :
  assert property (arbiter_replay_grant_o |-> arbiter_ingress_pop_o != '0 || evict_granted);
  a_replay_grant_evict :
  assert property (arbiter_replay_grant_o && evict_granted |-> replay_active_q);

  // first class ahead, and no idle cycle while anyone is eligible
  a_first_class_ahead :
  assert property (first_waiting != '0 |-> first_valid);
  a_work_conserving :
  assert property (pick_candidate != '0 |-> arbiter_tracker_alloc_o);
  a_grant_candidate :
  assert property ((granted & ~pick_candidate) == '0);

  // commit sequence
  logic [SEQ_W-1:0] expected_seq_q;
  logic             host_grant;

  assign host_grant = arbiter_grant_o.valid && (arbiter_grant_o.requester != LOG_ID);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_seq_q <= '0;
    end else if (host_grant) begin
      expected_seq_q <= expected_seq_q + 1'b1;
    end
  end

  a_seq_next :
  assert property (host_grant |-> arbiter_grant_o.seq == expected_seq_q);

  // second-class in flight: counted at the pick, limited by the limit of the cycle before it
  logic [INFLIGHT_W:0] done_count;
  logic [INFLIGHT_W:0] inflight_ceiling;
  logic                second_granted_q;

  always_comb begin
    done_count = '0;
    for (int unsigned k = 0; k < COMPLETE_PORTS; k++) begin
      done_count = done_count + (INFLIGHT_W + 1)'(tracker_arbiter_second_done_i[k]);
    end
  end

  assign inflight_ceiling = (INFLIGHT_W + 1)'(inflight_q) + (INFLIGHT_W + 1)'(second_granted);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_granted_q <= 1'b0;
    end else begin
      second_granted_q <= second_granted;
    end
  end

  a_inflight_no_underflow :
  assert property (done_count <= inflight_ceiling);
  a_inflight_rise_within_limit :
  assert property (second_granted_q |-> inflight_q <= limit_qq);
  a_second_grant_room :
  assert property (arbiter_grant_o.valid && !arbiter_grant_o.first_class |->
                   inflight_qq < limit_qq);

  // capture rule, drain and young heads
  logic                   rule;
  logic                   rule_q;
  logic                   rule_qq;
  logic                   young_hold_q;
  logic                   capturing_q;
  logic [     TIME_W-1:0] time_q;
  logic [   TRACKERS-1:0] strict_busy_q;
  logic [   TRACKERS-1:0] host_busy_q;
  logic [   TRACKERS-1:0] host_busy_d;
  logic [   TRACKERS-1:0] prior_busy_q;
  logic                   start_q;
  logic [POOL_LINE_W-1:0] entry_line_q  [TRACKERS];
  logic [   TRACKERS-1:0] completing;
  logic                   strict_match;
  logic                   grant_host;

  assign rule = trace_arbiter_command_i.capturing || trace_arbiter_command_i.start ||
      replay_arbiter_active_i;
  assign grant_host = arbiter_grant_o.valid && (arbiter_grant_o.requester != LOG_ID);

  always_comb begin
    completing = '0;
    for (int unsigned k = 0; k < COMPLETE_PORTS; k++) begin
      if (tracker_arbiter_complete_i[k].valid) begin
        completing[tracker_arbiter_complete_i[k].entry] = 1'b1;
      end
    end
    strict_match = 1'b0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      if (strict_busy_q[i] && (entry_line_q[i] == arbiter_grant_o.header.line)) begin
        strict_match = 1'b1;
      end
    end
  end

  // host commands committed before the last start, the pick of the start cycle included
  always_comb begin
    host_busy_d = host_busy_q & ~completing;
    if (grant_host) host_busy_d[arbiter_grant_o.entry] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_q        <= 1'b0;
      rule_qq       <= 1'b0;
      young_hold_q  <= 1'b0;
      capturing_q   <= 1'b0;
      time_q        <= '0;
      strict_busy_q <= '0;
      host_busy_q   <= '0;
      prior_busy_q  <= '0;
      start_q       <= 1'b0;
    end else begin
      rule_q        <= rule;
      rule_qq       <= rule_q;
      young_hold_q  <= trace_arbiter_command_i.hold_young;
      capturing_q   <= trace_arbiter_command_i.capturing && !trace_arbiter_command_i.stop;
      time_q        <= regs_arbiter_time_i;
      strict_busy_q <= strict_busy_q & ~completing;
      host_busy_q   <= host_busy_d;
      start_q       <= trace_arbiter_command_i.start;
      if (grant_host) strict_busy_q[arbiter_grant_o.entry] <= arbiter_grant_o.strict;
      if (trace_arbiter_command_i.start) begin
        prior_busy_q <= host_busy_d;
      end else begin
        prior_busy_q <= prior_busy_q & ~completing;
        if (grant_host && start_q) prior_busy_q[arbiter_grant_o.entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_host) entry_line_q[arbiter_grant_o.entry] <= arbiter_grant_o.header.line;
  end

  a_strict_line_free :
  assert property (grant_host && arbiter_grant_o.strict |-> !strict_match);
  a_strict_flag :
  assert property (arbiter_grant_o.valid |-> arbiter_grant_o.strict == (grant_host && rule_qq));
  a_logged_strict :
  assert property (arbiter_grant_o.valid && arbiter_grant_o.logged |->
                   grant_host && arbiter_grant_o.strict);
  a_logged_capturing :
  assert property (arbiter_grant_o.valid && arbiter_grant_o.logged |-> capturing_q);
  a_next_seq :
  assert property (arbiter_log_next_seq_o == expected_seq_q + SEQ_W'(host_grant));

  // no host or eviction grant while a command committed before the start is in flight
  a_drain_prior :
  assert property (trace_arbiter_command_i.capturing && !trace_arbiter_command_i.start &&
                   (arbiter_ingress_pop_o != '0 || evict_granted) |-> prior_busy_q == '0);

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_rule
    a_rule_no_repeat :
    assert property (rule_q && arbiter_ingress_pop_o[h] |-> !pop_q[h]);

    // age at the pick, on a time base that counted through the cycle before
    a_hold_age :
    assert property (young_hold_q && arbiter_ingress_pop_o[h] && (regs_arbiter_time_i == time_q + 1'b1)
                     |-> (regs_arbiter_time_i[15:0] -
                          ingress_arbiter_head_i[h].header.arrival[15:0]) >= 16'(CUT_HOLD));
  end

  // bucket counts hold at most three entries and never fall below zero
  a_bucket_no_overflow :
  assert property (bucket_raise |-> bucket_fill[bucket_raised] != 2'd3);
  logic [COMPLETE_PORTS-1:0] bucket_drop_fits;
  logic [              31:0] prior_drops;

  always_comb begin
    prior_drops = '0;
    for (int unsigned k = 0; k < COMPLETE_PORTS; k++) begin
      int unsigned same;
      same = 0;
      for (int unsigned j = 0; j < COMPLETE_PORTS; j++) begin
        if (bucket_drop[j] && (bucket_dropped[j] == bucket_dropped[k])) same++;
      end
      bucket_drop_fits[k] = !bucket_drop[k] || (32'(bucket_fill[bucket_dropped[k]]) >= same);
      prior_drops = prior_drops + 32'(prior_drop[k]);
    end
  end

  a_bucket_no_underflow :
  assert property (&bucket_drop_fits);
  a_prior_no_underflow :
  assert property (prior_drops <= 32'(prior_count));
  a_prior_no_overflow :
  assert property (prior_raise |-> 32'(prior_count) < TRACKERS);

  // second-class wait, bounded by the quanta of the other weighted requesters
  localparam int unsigned BOUND_W = WEIGHT_W + 5;

  typedef logic [BOUND_W-1:0] bound_t;

  function automatic bound_t quanta(input logic [WEIGHT_W-1:0] weight);
    return (weight == '0) ? '0 : (bound_t'(weight) << 1) - 1'b1;
  endfunction

  logic [SECOND_REQUESTERS-1:0][WEIGHT_W-1:0] requester_weight;
  logic [SECOND_REQUESTERS-1:0][WEIGHT_W-1:0] requester_weight_q;
  logic                                       weights_changed;
  logic                                       deficits_capped;
  logic                                       weights_settled_q;

  assign requester_weight[NUM_HOSTS-1:0] = regs_arbiter_weight_i;
  assign requester_weight[NUM_HOSTS]     = regs_arbiter_log_weight_i;
  assign weights_changed                 = (requester_weight != requester_weight_q);

  // A deficit banked under a larger weight can outlast a COMMIT that lowers it, so the checks
  // wait until every deficit is within two quanta of the weights in force.
  always_comb begin
    deficits_capped = 1'b1;
    for (int unsigned r = 0; r < SECOND_REQUESTERS; r++) begin
      if ((deficit[r] != '0) && (bound_t'(deficit[r]) + 1'b1 > quanta(requester_weight[r]))) begin
        deficits_capped = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requester_weight_q <= '0;
      weights_settled_q  <= 1'b0;
    end else begin
      requester_weight_q <= requester_weight;
      if (weights_changed) begin
        weights_settled_q <= 1'b0;
      end else if (deficits_capped) begin
        weights_settled_q <= 1'b1;
      end
    end
  end

  a_deficit_capped :
  assert property (weights_settled_q && !weights_changed |-> deficits_capped);

  for (genvar r = 0; r < SECOND_REQUESTERS; r++) begin : g_second_wait
    bound_t second_bound;
    bound_t second_wait_q;
    logic   second_waiting;
    logic   second_checked_q;

    always_comb begin
      second_bound = '0;
      for (int unsigned q = 0; q < SECOND_REQUESTERS; q++) begin
        if (q != r) second_bound = second_bound + quanta(requester_weight[q]);
      end
    end

    assign second_waiting = pick_candidate[r] && !first_class_q[r] && (requester_weight[r] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        second_wait_q    <= '0;
        second_checked_q <= 1'b0;
      end else if (!second_waiting || granted[r] || weights_changed) begin
        second_wait_q    <= '0;
        second_checked_q <= weights_settled_q && !weights_changed;
      end else if (second_granted) begin
        second_wait_q <= second_wait_q + 1'b1;
      end
    end

    a_second_wait_bound :
    assert property (second_checked_q && !weights_changed |-> second_wait_q <= second_bound);

    c_second_wait_bound :
    cover property (second_checked_q && granted[r] && (second_wait_q != '0) &&
                    (second_wait_q == second_bound));
  end

  // Every second-class grant to others while a second-class requester waits, owed grants
  // included. The owed round pauses after OWED_RUN grants until the next deficit-round grant, so
  // there are at most OWED_RUN of them before each deficit-round grant to another and after the
  // last.
  localparam int unsigned OWED_RUN = 8;
  localparam int unsigned WHOLE_W = BOUND_W + 4;

  for (genvar r = 0; r < SECOND_REQUESTERS; r++) begin : g_whole_wait
    logic [WHOLE_W-1:0] round_bound;
    logic [WHOLE_W-1:0] whole_wait_q;
    logic               whole_waiting;
    logic               whole_checked_q;

    always_comb begin
      round_bound = '0;
      for (int unsigned q = 0; q < SECOND_REQUESTERS; q++) begin
        if (q != r) round_bound = round_bound + WHOLE_W'(quanta(requester_weight[q]));
      end
    end

    assign whole_waiting = pick_candidate[r] && !first_class_q[r] && (requester_weight[r] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        whole_wait_q    <= '0;
        whole_checked_q <= 1'b0;
      end else if (!whole_waiting || granted[r] || weights_changed) begin
        whole_wait_q    <= '0;
        whole_checked_q <= weights_settled_q && !weights_changed;
      end else if (arbiter_tracker_alloc_o && !first_valid) begin
        whole_wait_q <= whole_wait_q + 1'b1;
      end
    end

    a_whole_wait_bound :
    assert property (whole_checked_q && !weights_changed |->
                     whole_wait_q <= round_bound + WHOLE_W'(OWED_RUN) * (round_bound + 1'b1));

    c_owed_wait :
    cover property (whole_checked_q && granted[r] &&
                    (whole_wait_q > WHOLE_W'(g_second_wait[r].second_wait_q)));
  end

  // replay progress: a named host whose head matches the presented record, and whose other
  // eligibility terms hold, is granted in the next cycle unless the log requester is
  logic [NUM_HOSTS-1:0] replay_matched;
  logic [NUM_HOSTS-1:0] replay_ready;
  logic [NUM_HOSTS-1:0] slot_free;
  logic [NUM_HOSTS-1:0] lookup_free;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      replay_matched[h] = replay_arbiter_active_i && gate_match[h] &&
          ingress_arbiter_head_i[h].valid && (arbiter_ingress_pop_o == '0) && !evict_granted;
      replay_ready[h] = head_ok[h] && capture_ok[h] && qos_arbiter_max_ok_i[h] &&
          hazard_arbiter_ready_i && !log_arbiter_hold_i &&
          (qos_arbiter_min_ok_i[h] || inflight_room);
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_replay_progress
    a_replay_matched_granted :
    assert property (replay_matched[h] && replay_ready[h] ##1
                     tracker_arbiter_entry_ok_i[h] && slot_free[h] && lookup_free[h] |->
                     arbiter_ingress_pop_o[h] || arbiter_log_grant_o);

    c_replay_matched_granted :
    cover property (replay_matched[h] && replay_ready[h] ##1 arbiter_ingress_pop_o[h]);
  end

  // victim slots, walk steps and the eviction requester
  logic          [NUM_HOSTS-1:0] head_coherent;
  logic          [NUM_HOSTS-1:0] head_caches;
  logic          [NUM_HOSTS-1:0] caches_granted_q;
  logic                          lookup_granted;
  logic                          lookup_granted_q;
  logic                          evict_granted_q;
  logic                          lookup_stop;
  victim_offer_t                 offer_q;
  logic                          evict_gate_q;
  logic                          replay_valid_q;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      head_coherent[h] = ingress_arbiter_head_i[h].valid &&
          ingress_arbiter_head_i[h].header.coherent;
      head_caches[h] = head_coherent[h] &&
          ((ingress_arbiter_head_i[h].header.opcode == OP_RDS) ||
           (ingress_arbiter_head_i[h].header.opcode == OP_RDO));
      slot_free[h] = !COHERENT || !head_caches[h] ||
          (32'(filter_arbiter_slots_i[h]) > 32'(caches_granted_q[h]));
    end
  end

  assign lookup_stop = COHERENT && (filter_arbiter_walk_i.step ||
      (filter_arbiter_walk_i.walking && lookup_granted_q));
  assign lookup_free = ~(head_coherent &{NUM_HOSTS{lookup_stop && COHERENT}});
  assign lookup_granted = ((arbiter_ingress_pop_o & head_coherent) != '0) || evict_granted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      caches_granted_q <= '0;
      lookup_granted_q <= 1'b0;
      evict_granted_q  <= 1'b0;
      offer_q          <= '0;
      evict_gate_q     <= 1'b0;
      replay_valid_q   <= 1'b0;
    end else begin
      caches_granted_q <= arbiter_ingress_pop_o & head_caches;
      lookup_granted_q <= lookup_granted;
      evict_granted_q <= evict_granted;
      offer_q <= filter_arbiter_evict_i;
      evict_gate_q     <= (replay_arbiter_opcode_i == OP_EVICT) &&
          (replay_arbiter_line_i == filter_arbiter_evict_i.line) &&
          (replay_arbiter_lost_i == filter_arbiter_evict_i.lost);
      replay_valid_q <= replay_arbiter_valid_i;
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_filter_host
    a_slot_at_pick :
    assert property (arbiter_ingress_pop_o[h] |-> slot_free[h]);
    a_step_no_coherent :
    assert property (arbiter_ingress_pop_o[h] |-> lookup_free[h]);
  end

  a_evict_never_twice :
  assert property (evict_granted |-> !evict_granted_q);
  a_evict_step :
  assert property (evict_granted |-> !lookup_stop);
  a_evict_eligible :
  assert property (evict_granted |-> filter_arbiter_evict_i.valid &&
                   tracker_arbiter_evict_entry_ok_i && hazard_ready_q && !hold_q &&
                   (!rule_q || filter_arbiter_evict_i == offer_q));
  a_evict_first_class :
  assert property (evict_granted |-> first_valid);
  a_evict_grant :
  assert property (granted_q[EVICT] |->
                   arbiter_grant_o.header.opcode == OP_EVICT && arbiter_grant_o.header.coherent &&
                   arbiter_grant_o.header.line == offer_q.line &&
                   arbiter_grant_o.header.lost == offer_q.lost &&
                   arbiter_grant_o.header.tag == '0 && arbiter_grant_o.first_class &&
                   arbiter_grant_o.header.arrival == time_q);
  a_evict_replay_gate :
  assert property (evict_granted && replay_active_q && replay_valid_q |->
                   evict_gate_q && !granted_q[EVICT] && (pop_q == '0));
  a_replay_no_host_after_evict :
  assert property (arbiter_ingress_pop_o != '0 && replay_active_q |-> !evict_granted_q);

  // capture start walk: one pulse, and no host grant until its capture done
  logic capture_walking_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_walking_q <= 1'b0;
    end else if (trace_arbiter_command_i.start || trace_arbiter_command_i.stop ||
                 !trace_arbiter_command_i.capturing) begin
      capture_walking_q <= 1'b0;
    end else if (arbiter_filter_capture_walk_o) begin
      capture_walking_q <= 1'b1;
    end else if (filter_arbiter_walk_done_i.valid &&
                 (filter_arbiter_walk_done_i.reason == WALK_CAPTURE)) begin
      capture_walking_q <= 1'b0;
    end
  end

  a_capture_walk_once :
  assert property (arbiter_filter_capture_walk_o |-> !capture_walking_q &&
                   trace_arbiter_command_i.capturing);

  // without the filter nothing is evicted and no walk is started
  if (!COHERENT) begin : g_no_filter
    a_no_eviction :
    assert property (!evict_granted && !arbiter_filter_capture_walk_o);
  end
  a_capture_walk_hold :
  assert property (capture_walking_q |-> arbiter_ingress_pop_o == '0);

  // coverage
  c_back_to_back :
  cover property ((arbiter_ingress_pop_o & pop_q) != '0);
  c_first_class :
  cover property (arbiter_tracker_alloc_o && first_valid);
  c_log_grant :
  cover property (arbiter_log_grant_o);
  c_replay_grant :
  cover property (arbiter_replay_grant_o);
  c_inflight_full :
  cover property (inflight_q == regs_arbiter_inflight_limit_i);
  c_strict_grant :
  cover property (grant_host && arbiter_grant_o.strict);
  c_logged_grant :
  cover property (arbiter_grant_o.valid && arbiter_grant_o.logged);
  c_bucket_shared :
  cover property (bucket_raise && bucket_fill[bucket_raised] != 2'd0);

endmodule

bind edg_arbiter edg_arbiter_sva #(
    .NUM_HOSTS(NUM_HOSTS),
    .TRACKERS (TRACKERS),
    .COHERENT (COHERENT)
) u_arbiter_sva (
    .clk                              (clk),
    .rst_n                            (rst_n),
    .ingress_arbiter_head_i           (ingress_arbiter_head_i),
    .arbiter_ingress_pop_o            (arbiter_ingress_pop_o),
    .qos_arbiter_min_ok_i             (qos_arbiter_min_ok_i),
    .qos_arbiter_max_ok_i             (qos_arbiter_max_ok_i),
    .tracker_arbiter_entry_ok_i       (tracker_arbiter_entry_ok_i),
    .tracker_arbiter_log_entry_ok_i   (tracker_arbiter_log_entry_ok_i),
    .tracker_arbiter_free_entry_i     (tracker_arbiter_free_entry_i),
    .hazard_arbiter_ready_i           (hazard_arbiter_ready_i),
    .tracker_arbiter_second_done_i    (tracker_arbiter_second_done_i),
    .regs_arbiter_inflight_limit_i    (regs_arbiter_inflight_limit_i),
    .log_arbiter_request_i            (log_arbiter_request_i),
    .log_arbiter_urgent_i             (log_arbiter_urgent_i),
    .log_arbiter_hold_i               (log_arbiter_hold_i),
    .log_arbiter_header_i             (log_arbiter_header_i),
    .arbiter_log_grant_o              (arbiter_log_grant_o),
    .replay_arbiter_active_i          (replay_arbiter_active_i),
    .replay_arbiter_valid_i           (replay_arbiter_valid_i),
    .replay_arbiter_host_i            (replay_arbiter_host_i),
    .replay_arbiter_opcode_i          (replay_arbiter_opcode_i),
    .replay_arbiter_line_i            (replay_arbiter_line_i),
    .arbiter_replay_grant_o           (arbiter_replay_grant_o),
    .arbiter_tracker_alloc_o          (arbiter_tracker_alloc_o),
    .arbiter_tracker_alloc_requester_o(arbiter_tracker_alloc_requester_o),
    .arbiter_grant_o                  (arbiter_grant_o),
    .pick_candidate                   (pick_candidate),
    .first_class_q                    (first_class_q),
    .pick                             (pick),
    .first_valid                      (first_valid),
    .owed_valid                       (owed_valid),
    .inflight_q                       (inflight_q),
    .regs_arbiter_time_i              (regs_arbiter_time_i),
    .trace_arbiter_command_i          (trace_arbiter_command_i),
    .tracker_arbiter_complete_i       (tracker_arbiter_complete_i),
    .arbiter_log_next_seq_o           (arbiter_log_next_seq_o),
    .bucket_raise                     (u_capture.u_inflight.grant_counted),
    .bucket_raised                    (u_capture.u_inflight.grant_bucket),
    .bucket_drop                      (u_capture.u_inflight.drop_counted_q),
    .bucket_dropped                   (u_capture.u_inflight.drop_bucket_q),
    .bucket_fill                      (u_capture.u_inflight.bucket_fill_q),
    .prior_raise                      (u_capture.commit_valid_i),
    .prior_drop                       (u_capture.u_inflight.drop_host_q),
    .prior_count                      (u_capture.u_inflight.host_count_q),
    .regs_arbiter_weight_i            (regs_arbiter_weight_i),
    .regs_arbiter_log_weight_i        (regs_arbiter_log_weight_i),
    .deficit                          (u_dwrr.deficit_q),
    .head_ok                          (head_ok),
    .capture_ok                       (capture_ok),
    .inflight_room                    (inflight_room),
    .filter_arbiter_slots_i           (filter_arbiter_slots_i),
    .filter_arbiter_evict_i           (filter_arbiter_evict_i),
    .filter_arbiter_walk_i            (filter_arbiter_walk_i),
    .tracker_arbiter_evict_entry_ok_i (tracker_arbiter_evict_entry_ok_i),
    .replay_arbiter_lost_i            (replay_arbiter_lost_i),
    .arbiter_filter_capture_walk_o    (arbiter_filter_capture_walk_o),
    .filter_arbiter_walk_done_i       (filter_arbiter_walk_done_i)
);
