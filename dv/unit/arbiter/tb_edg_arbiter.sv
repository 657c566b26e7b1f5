module tb_edg_arbiter;
  import edg_pkg::*;
  import edg_arbiter_model_pkg::*;

  parameter int unsigned NUM_HOSTS = 8;
  parameter int unsigned TRACKERS = 192;
  parameter bit COHERENT = 1'b1;

  localparam int REQUESTERS = NUM_HOSTS + 2;
  localparam int LOG_ID = NUM_HOSTS;
  localparam int EVICT_ID = NUM_HOSTS + 1;
  localparam int STEP_TO_F3 = 3;
  localparam int CAPTURE_STEP_PERCENT = 60;
  // A bench walk runs for a whole phase, so only some of its steps find a victim, as a real
  // walk that ends would.
  localparam int WALK_VICTIM_PERCENT = 20;
  localparam int QUEUE_DEPTH = HEADER_DEPTH;
  localparam int LOG_QUEUE_DEPTH = 8;
  localparam int FAIRNESS_CYCLES = 50000;
  localparam int FAIRNESS_WARMUP = 200;
  localparam real FAIRNESS_TOLERANCE = 0.03;
  localparam int FAIRNESS_NOISE = 5;
  localparam int RANDOM_PHASES = 30;
  localparam int REPLAY_PHASES = 12;
  localparam int PHASE_CYCLES = 1000;
  localparam int FAILURES_SHOWN = 20;
  localparam int WATCHDOG_CYCLES = 800000;
  localparam int SEVERAL = -2;
  localparam int CAPTURE_PHASES = 40;
  localparam int REUSE_DELAY = 3;
  localparam int FEW_LINES = 6;
  localparam int DRAIN_LIMIT = 2000;
  localparam int STARVE_LIMIT = 3000;
  localparam longint unsigned TIME_WRAP = 64'd1 << TIME_W;

  typedef enum {
    LINES_RANDOM,
    LINES_FEW,
    LINES_COLLIDE
  } line_mode_t;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // design under test
  queue_head_t            [     NUM_HOSTS-1:0]                     ingress_arbiter_head;
  logic                   [     NUM_HOSTS-1:0]                     arbiter_ingress_pop;
  logic                   [     NUM_HOSTS-1:0]                     qos_arbiter_min_ok;
  logic                   [     NUM_HOSTS-1:0]                     qos_arbiter_max_ok;
  logic                   [     NUM_HOSTS-1:0]                     qos_arbiter_satisfied;
  logic                   [     NUM_HOSTS-1:0]                     qos_arbiter_owed;
  logic                   [     NUM_HOSTS-1:0]                     tracker_arbiter_entry_ok;
  logic                                                            tracker_arbiter_log_entry_ok;
  logic                   [  TRACKER_ID_W-1:0]                     tracker_arbiter_free_entry;
  logic                                                            hazard_arbiter_ready;
  logic                   [COMPLETE_PORTS-1:0]                     tracker_arbiter_second_done;
  logic                   [     NUM_HOSTS-1:0][      WEIGHT_W-1:0] regs_arbiter_weight;
  logic                   [      WEIGHT_W-1:0]                     regs_arbiter_log_weight;
  logic                   [    INFLIGHT_W-1:0]                     regs_arbiter_inflight_limit;
  logic                                                            log_arbiter_request;
  logic                                                            log_arbiter_urgent;
  logic                                                            log_arbiter_hold;
  header_t                                                         log_arbiter_header;
  logic                                                            arbiter_log_grant;
  logic                                                            replay_arbiter_active;
  logic                                                            replay_arbiter_valid;
  logic                   [     HOST_ID_W-1:0]                     replay_arbiter_host;
  opcode_e                                                         replay_arbiter_opcode;
  logic                   [   POOL_LINE_W-1:0]                     replay_arbiter_line;
  logic                                                            arbiter_replay_grant;
  logic                                                            arbiter_tracker_alloc;
  logic                   [REQUESTER_ID_W-1:0]                     arbiter_tracker_alloc_requester;
  grant_t                                                          arbiter_grant;
  logic                   [        TIME_W-1:0]                     regs_arbiter_time;
  trace_channel_command_t                                          trace_arbiter_command;
  complete_t              [COMPLETE_PORTS-1:0]                     tracker_arbiter_complete;
  logic                   [         SEQ_W-1:0]                     arbiter_log_next_seq;
  logic                   [     NUM_HOSTS-1:0][VICTIM_COUNT_W-1:0] filter_arbiter_slots;
  victim_offer_t                                                   filter_arbiter_evict;
  walk_slot_t                                                      filter_arbiter_walk;
  logic                                                            tracker_arbiter_evict_entry_ok;
  logic                                                            replay_arbiter_lost;
  logic                                                            arbiter_filter_capture_walk;
  walk_done_t                                                      filter_arbiter_walk_done;

  edg_arbiter #(
      .NUM_HOSTS(NUM_HOSTS),
      .TRACKERS (TRACKERS),
      .COHERENT (COHERENT)
  ) dut (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .ingress_arbiter_head_i           (ingress_arbiter_head),
      .arbiter_ingress_pop_o            (arbiter_ingress_pop),
      .qos_arbiter_min_ok_i             (qos_arbiter_min_ok),
      .qos_arbiter_max_ok_i             (qos_arbiter_max_ok),
      .qos_arbiter_satisfied_i          (qos_arbiter_satisfied),
      .qos_arbiter_owed_i               (qos_arbiter_owed),
      .tracker_arbiter_entry_ok_i       (tracker_arbiter_entry_ok),
      .tracker_arbiter_log_entry_ok_i   (tracker_arbiter_log_entry_ok),
      .tracker_arbiter_free_entry_i     (tracker_arbiter_free_entry),
      .hazard_arbiter_ready_i           (hazard_arbiter_ready),
      .tracker_arbiter_second_done_i    (tracker_arbiter_second_done),
      .regs_arbiter_weight_i            (regs_arbiter_weight),
      .regs_arbiter_log_weight_i        (regs_arbiter_log_weight),
      .regs_arbiter_inflight_limit_i    (regs_arbiter_inflight_limit),
      .log_arbiter_request_i            (log_arbiter_request),
      .log_arbiter_urgent_i             (log_arbiter_urgent),
      .log_arbiter_hold_i               (log_arbiter_hold),
      .log_arbiter_header_i             (log_arbiter_header),
      .arbiter_log_grant_o              (arbiter_log_grant),
      .replay_arbiter_active_i          (replay_arbiter_active),
      .replay_arbiter_valid_i           (replay_arbiter_valid),
      .replay_arbiter_host_i            (replay_arbiter_host),
      .replay_arbiter_opcode_i          (replay_arbiter_opcode),
      .replay_arbiter_line_i            (replay_arbiter_line),
      .arbiter_replay_grant_o           (arbiter_replay_grant),
      .regs_arbiter_time_i              (regs_arbiter_time),
      .trace_arbiter_command_i          (trace_arbiter_command),
      .tracker_arbiter_complete_i       (tracker_arbiter_complete),
      .arbiter_log_next_seq_o           (arbiter_log_next_seq),
      .arbiter_tracker_alloc_o          (arbiter_tracker_alloc),
      .arbiter_tracker_alloc_requester_o(arbiter_tracker_alloc_requester),
      .arbiter_grant_o                  (arbiter_grant),
      .filter_arbiter_slots_i           (filter_arbiter_slots),
      .filter_arbiter_evict_i           (filter_arbiter_evict),
      .filter_arbiter_walk_i            (filter_arbiter_walk),
      .tracker_arbiter_evict_entry_ok_i (tracker_arbiter_evict_entry_ok),
      .replay_arbiter_lost_i            (replay_arbiter_lost),
      .arbiter_filter_capture_walk_o    (arbiter_filter_capture_walk),
      .filter_arbiter_walk_done_i       (filter_arbiter_walk_done)
  );

  // share account of the pool, here of one channel
  grant_t [0:0] account_grant;

  assign account_grant[0] = arbiter_grant;

  edg_qos_account #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(1)
  ) u_account (
      .clk        (clk),
      .rst_n      (rst_n),
      .weight_i   (regs_arbiter_weight),
      .grant_i    (account_grant),
      .satisfied_o(qos_arbiter_satisfied),
      .owed_o     (qos_arbiter_owed)
  );

  // results
  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= FAILURES_SHOWN) $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  // traffic knobs, in percent per cycle
  int arrive_percent;
  int max_ok_percent;
  int min_ok_percent;
  int entry_ok_percent;
  int hazard_percent;
  int hold_percent;
  int log_arrive_percent;
  int urgent_percent;
  int done_percent;
  int replay_percent;
  bit saturate;
  int light_host;
  int light_percent;
  int heavy_host;
  int held_host;
  int unsigned weight[REQUESTERS];
  int unsigned inflight_limit;
  int latency_min;
  int latency_max;
  line_mode_t line_mode;

  // snoop filter knobs, in percent
  int coherent_percent;
  int victim_percent;
  int stray_victim_percent;
  int lost_flip_percent;
  int evict_ok_percent;
  int evict_reserve;
  int step_percent;
  int evict_record_percent;
  int other_done_percent;
  bit walk_on;

  // traffic state
  header_t host_queue[NUM_HOSTS][$];
  header_t log_queue[$];
  bit gate_valid;
  int unsigned gate_host;
  opcode_e gate_opcode;
  logic [POOL_LINE_W-1:0] gate_line;
  bit gate_lost;
  bit gate_used;
  longint unsigned time_base;
  longint unsigned last_arrival[NUM_HOSTS];
  logic [POOL_LINE_W-1:0] few_lines[FEW_LINES];
  logic [POOL_LINE_W-1:0] collide_lines[FEW_LINES];
  int unsigned next_tag;

  // snoop filter as the arbiter sees it: victims in order, victim slots per host, walk steps
  typedef struct {
    logic [POOL_LINE_W-1:0] line;
    bit lost;
    int host;
  } victim_t;

  // a change of the shown slot count, or a lookup reaching F3 with its reserved slot
  typedef struct {
    int at;
    int host;
    int delta;
  } slot_event_t;

  // a walk step's reservation makes a victim in percent of the cases, a capture walk's always
  typedef struct {
    int at;
    int host;
    bit walk;
    int percent;
  } reservation_t;

  victim_t victims[$];
  int victim_leave_at;
  int slot_used[NUM_HOSTS];
  int slot_shown_used[NUM_HOSTS];
  slot_event_t slot_events[$];
  reservation_t reservations[$];
  bit step_previous;
  bit lookup_previous;
  bit evict_previous;
  bit capture_walk_running;
  int capture_walks_owed;
  int capture_walk_steps;
  int capture_walk_pulse_at;
  int capture_walk_done_at;
  int capture_walk_pulses;
  int last_precut_pick;
  bit replay_previous;
  bit gate_valid_previous;
  opcode_e gate_opcode_previous;
  logic [POOL_LINE_W-1:0] gate_line_previous;
  bit gate_lost_previous;
  bit gate_manual;
  int walk_victims_min;
  int evict_picks[$];
  bit evict_pick_logged[$];
  int evict_done_cycles[$];
  logic [POOL_LINE_W-1:0] evict_done_lines[$];
  int walk_lookup_grants;
  int step_other_grants;
  int evict_grants;
  int evict_logged_grants;
  int evict_replay_grants;
  int slot_holds;
  int step_cycles;
  int walk_pulses;

  // tracker entries, handed out and completed as the tracker would
  bit entry_busy[TRACKERS];
  bit entry_evict[TRACKERS];
  int entry_slot_host[TRACKERS];
  bit entry_host[TRACKERS];
  bit entry_old[TRACKERS];
  logic [POOL_LINE_W-1:0] entry_line[TRACKERS];
  int entry_done_at[TRACKERS];
  int entry_free_at[TRACKERS];
  int entry_tag[TRACKERS];

  // capture control: levels, and pulses for the coming cycle
  bit capturing;
  bit late_edges;
  bit logged_spec;
  bit logged_spec_valid;
  string logged_what;
  bit hold_young;
  bit replay_on;
  bit start_next;
  bit stop_next;
  longint unsigned cut;
  bit rule_previous;
  bit capture_started;
  bit hold_previous;
  int host_pick_previous;

  // per request, for the directed cases: pick cycle, completion report and flags
  int picked_at[int unsigned];
  longint unsigned picked_time[int unsigned];
  int reported_at[int unsigned];
  bit logged_of[int unsigned];
  bit strict_of[int unsigned];
  int unsigned entry_of[int unsigned];

  // expectations
  edg_arbiter_model model;
  grant_t expected_grant;
  int unsigned seq_count;
  int outstanding;
  int unsigned limit_history[2];
  int wait_picks[REQUESTERS];
  int worst_wait;
  bit measuring;
  longint unsigned measured_grants[REQUESTERS];
  int light_arrivals;
  int owed_grants;
  int owed_pauses;
  bit owed_paused_seen;
  int tier_passes;
  int tier_misses;
  int heavy_passes;
  longint unsigned measured_cycles;
  int cycle_count = 0;
  bit release_pending = 1'b0;
  int first_class_grants;
  int log_grants;
  int replay_grants;
  int strict_grants;
  int logged_grants;
  int rule_waits;
  int head_waits[NUM_HOSTS];
  int worst_head_wait;

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  function automatic longint unsigned time_of(longint unsigned value);
    return value & (TIME_WRAP - 1);
  endfunction

  // a before b on the modular time base
  function automatic bit earlier(longint unsigned a, longint unsigned b);
    return time_of(a - b) >= (TIME_WRAP >> 1);
  endfunction

  function automatic logic [POOL_LINE_W-1:0] random_line();
    case (line_mode)
      LINES_FEW: return few_lines[$urandom_range(FEW_LINES-1)];
      LINES_COLLIDE: return collide_lines[$urandom_range(FEW_LINES-1)];
      default: return {4'($urandom), 32'($urandom)};
    endcase
  endfunction

  // lines of one bucket: random upper fields, and a low field that folds them back
  function automatic void new_line_sets();
    int unsigned bucket = $urandom_range((1 << BUCKET_BITS) - 1);
    for (int k = 0; k < FEW_LINES; k++) begin
      logic [POOL_LINE_W-1:0] line;
      few_lines[k] = {4'($urandom), 32'($urandom)};
      line = {4'($urandom), 32'($urandom)};
      line[BUCKET_BITS-1:0] = '0;
      line[BUCKET_BITS-1:0] = BUCKET_BITS'(bucket ^ bucket_of(longint'(line)));
      collide_lines[k] = line;
      if (bucket_of(longint'(line)) != bucket) $fatal(1, "colliding line outside its bucket");
    end
  endfunction

  function automatic header_t random_header();
    header_t header;
    header.coherent = chance(coherent_percent);
    header.lost     = 1'b0;
    header.opcode   = opcode_e'($urandom_range(header.coherent ? 6 : 2));
    header.tag      = TAG_W'($urandom);
    header.line     = random_line();
    header.arrival  = {16'($urandom), 32'($urandom)};
    header.slot     = DATA_SLOT_W'($urandom);
    header.epoch    = 1'($urandom);
    return header;
  endfunction

  // a request of host h, stamped a few cycles before it shows in the queue
  function automatic header_t new_request(int h, bit fresh = 1'b0);
    header_t header = random_header();
    longint unsigned arrival = time_of(time_base - (fresh ? 0 : longint'($urandom_range(3))));
    if (earlier(arrival, last_arrival[h])) arrival = last_arrival[h];
    last_arrival[h] = arrival;
    header.arrival  = TIME_W'(arrival);
    header.tag      = TAG_W'(next_tag);
    next_tag++;
    return header;
  endfunction

  // replay gate: mostly the head of a host, sometimes a near miss
  task automatic new_gate();
    int unsigned host = $urandom_range(NUM_HOSTS - 1);
    int unsigned kind = $urandom_range(29);
    header_t header = random_header();
    int unsigned waiting[$];
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (host_queue[h].size() != 0) waiting.push_back(h);
    end
    if (waiting.size() != 0) begin
      host   = waiting[$urandom_range(waiting.size()-1)];
      header = host_queue[host][0];
    end
    gate_host   = host;
    gate_opcode = header.opcode;
    gate_line   = header.line;
    gate_lost   = 1'($urandom);
    // an eviction record names the oldest victim not yet committed
    if (victims.size() != 0 && chance(evict_record_percent)) begin
      int oldest = (victim_leave_at != NONE && victims.size() > 1) ? 1 : 0;
      gate_host   = 0;
      gate_opcode = OP_EVICT;
      gate_line   = victims[oldest].line;
      gate_lost   = victims[oldest].lost;
      if (kind == 29) gate_lost = !gate_lost;
    end
    case (kind)
      27: gate_opcode = opcode_e'((int'(header.opcode) + 1) % 7);
      28: gate_line = gate_line ^ (POOL_LINE_W'(1) << $urandom_range(POOL_LINE_W - 1));
      29: gate_host = (host + 1) % NUM_HOSTS;
      default: ;
    endcase
    gate_valid = 1'b1;
    gate_used  = 1'b0;
  endtask

  function automatic int pick_of_dut();
    int picked = NONE;
    int count = 0;
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      if (arbiter_ingress_pop[h]) begin
        picked = h;
        count++;
      end
    end
    if (arbiter_log_grant) begin
      picked = LOG_ID;
      count++;
    end
    if (arbiter_tracker_alloc && arbiter_tracker_alloc_requester == REQUESTER_ID_W'(EVICT_ID)) begin
      picked = EVICT_ID;
      count++;
    end
    return (count > 1) ? SEVERAL : picked;
  endfunction

  function automatic int free_entry();
    int start = $urandom_range(TRACKERS - 1);
    for (int n = 0; n < int'(TRACKERS); n++) begin
      int e = (start + n) % int'(TRACKERS);
      if (!entry_busy[e] && entry_free_at[e] <= cycle_count) return e;
    end
    return NONE;
  endfunction

  function automatic bit host_busy_in_flight();
    foreach (entry_busy[e]) begin
      if (entry_busy[e] && entry_host[e]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit precut_queued();
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      for (int i = 0; i < host_queue[h].size(); i++) begin
        if (earlier(longint'(host_queue[h][i].arrival), cut)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // what the capture rule, the drain and the hold promise, checked on the design's pick
  // against the bench's own queues and entries rather than against the model
  function automatic void check_rules(int h, header_t header, int unsigned entry);
    longint unsigned age = time_of(time_base - longint'(header.arrival));
    string who = (h == EVICT_ID) ? "eviction" : $sformatf("host %0d", h);
    if (rule_previous) begin
      foreach (entry_busy[e]) begin
        if (entry_busy[e] && entry_host[e] && entry_line[e] == header.line) begin
          check(1'b0, $sformatf("%s granted line %h while entry %0d holds it", who, header.line, e
                ));
        end
      end
      check(host_pick_previous != h, $sformatf(
            "%s granted in consecutive cycles under the capture rule", who));
    end
    if (hold_previous && h != EVICT_ID) begin
      check(age >= HOLD_AGE, $sformatf("host %0d granted a head of age %0d", h, age));
    end
    // a pick in the cycle of the start was made before it
    if (capturing && !start_next) begin
      foreach (entry_busy[e]) begin
        if (entry_busy[e] && entry_old[e]) begin
          check(1'b0, $sformatf("%s granted before entry %0d of before the start completed", who, e
                ));
        end
      end
      if (h != EVICT_ID && !earlier(longint'(header.arrival), cut)) begin
        check(!precut_queued(), $sformatf(
              "post-cut request of host %0d granted while a pre-cut request waits", h));
        check(!capture_walk_running && capture_walk_done_at != NONE, $sformatf(
              "post-cut request of host %0d granted before the capture walk was done", h));
      end
    end
  endfunction

  // what the victim slots, the walk and the eviction requester promise, from the bench's own
  // filter rather than from the model
  function automatic void check_filter_rules(int picked, bit lookup_pick, bit caches_pick);
    if (picked == EVICT_ID) begin
      check(!evict_previous, "eviction granted in consecutive cycles");
      check(victims.size() != 0 && victim_leave_at == NONE, "eviction granted without a victim");
      check(
          evict_entries() < evict_reserve, $sformatf(
          "eviction granted with %0d of %0d eviction entries in use", evict_entries(), evict_reserve
          ));
      if (replay_previous && gate_valid_previous) begin
        check(
            gate_opcode_previous == OP_EVICT && gate_line_previous == victims[0].line &&
                  gate_lost_previous == victims[0].lost,
            "eviction granted against a record that does not name its victim");
      end
    end
    if (picked >= 0 && picked < int'(NUM_HOSTS) && replay_previous && gate_valid_previous) begin
      check(gate_opcode_previous != OP_EVICT, "host granted against an eviction record");
    end
    if (lookup_pick) begin
      check(!filter_arbiter_walk.step, "lookup granted in the cycle of a walk step");
      check(!(filter_arbiter_walk.walking && lookup_previous),
            "lookups granted in consecutive cycles during a walk");
    end
    if (caches_pick) begin
      check(slot_used[picked] < VICTIM_SLOT_COUNT, $sformatf(
            "host %0d granted an RDS or RDO with its %0d victim slots taken",
            picked,
            slot_used[picked]
            ));
    end
    if (picked >= 0 && picked < int'(NUM_HOSTS) && capturing && capture_started &&
        capture_walk_pulses != 0) begin
      check(!capture_walk_running && capture_walk_pulse_at != cycle_count, $sformatf(
            "host %0d granted while the capture walk runs", picked));
    end
  endfunction

  function automatic int evict_entries();
    int count = 0;
    foreach (entry_busy[e]) begin
      if (entry_busy[e] && entry_evict[e]) count++;
    end
    return count;
  endfunction

  function automatic bit reservations_pending();
    return reservations.size() != 0;
  endfunction

  // a host with a free victim slot, counting every reservation made so far: the lowest, as a
  // walk takes it, or any, so that a bench walk that runs for a whole phase starves no host
  function automatic int free_slot_host(bit lowest);
    int start = lowest ? 0 : $urandom_range(NUM_HOSTS - 1);
    for (int n = 0; n < int'(NUM_HOSTS); n++) begin
      int h = (start + n) % int'(NUM_HOSTS);
      if (slot_used[h] < VICTIM_SLOT_COUNT) return h;
    end
    return NONE;
  endfunction

  function automatic void slot_change(int at, int h, int delta);
    slot_event_t change;
    change.at = at;
    change.host = h;
    change.delta = delta;
    slot_events.push_back(change);
  endfunction

  function automatic void reserve(int h, int f1, bit walk, int percent);
    reservation_t reservation;
    slot_used[h]++;
    reservation.at      = f1 + 2;
    reservation.host    = h;
    reservation.walk    = walk;
    reservation.percent = percent;
    reservations.push_back(reservation);
  endfunction

  function automatic void push_victim(int h, bit lost);
    victim_t victim;
    victim.line = random_line();
    victim.lost = lost;
    victim.host = h;
    victims.push_back(victim);
  endfunction

  // filter state for the coming cycle: shown slot counts, lookups leaving F3, the walk's step
  function automatic void filter_step();
    int h;
    for (int i = slot_events.size() - 1; i >= 0; i--) begin
      if (slot_events[i].at <= cycle_count) begin
        slot_shown_used[slot_events[i].host] += slot_events[i].delta;
        slot_events.delete(i);
      end
    end

    // a lookup whose F3 ended last cycle keeps its slot for a victim or releases it
    for (int i = reservations.size() - 1; i >= 0; i--) begin
      if (reservations[i].at < cycle_count) begin
        h = reservations[i].host;
        if (chance(reservations[i].percent)) begin
          push_victim(h, reservations[i].walk && chance(20));
        end else begin
          slot_used[h]--;
          slot_change(cycle_count, h, -1);
        end
        reservations.delete(i);
      end
    end

    if (victim_leave_at != NONE && victim_leave_at < cycle_count) begin
      void'(victims.pop_front());
      victim_leave_at = NONE;
    end
    if (chance(stray_victim_percent)) push_victim(NONE, chance(30));
    if (victims.size() > 1 && chance(lost_flip_percent)) begin
      victims[victims.size()-1].lost = !victims[victims.size()-1].lost;
    end
    if (victims.size() != 0 && victim_leave_at == NONE && chance(lost_flip_percent)) begin
      victims[0].lost = !victims[0].lost;
    end

    // a step takes the lookup in the next cycle and reserves its slot as it enters F1
    filter_arbiter_walk.walking = walk_on || capture_walk_running;
    filter_arbiter_walk.step = 1'b0;
    if (filter_arbiter_walk.walking && !step_previous && chance(
            capture_walk_running ? CAPTURE_STEP_PERCENT : step_percent
        ) && (!capture_walk_running || capture_walk_steps != 0 || walk_on)) begin
      h = free_slot_host(capture_walk_running);
      if (h != NONE) begin
        filter_arbiter_walk.step = 1'b1;
        slot_change(cycle_count + 1, h, 1);
        if (capture_walk_running && capture_walk_steps != 0) begin
          reserve(h, cycle_count + 1, 1'b1, 100);
        end else begin
          reserve(h, cycle_count + 1, 1'b1, WALK_VICTIM_PERCENT);
        end
        if (capture_walk_running && capture_walk_steps != 0) capture_walk_steps--;
        step_cycles++;
      end
    end

    for (int g = 0; g < int'(NUM_HOSTS); g++) begin
      filter_arbiter_slots[g] = VICTIM_COUNT_W'(VICTIM_SLOT_COUNT - slot_shown_used[g]);
    end
    filter_arbiter_evict.valid = victims.size() != 0;
    filter_arbiter_evict.line  = (victims.size() != 0) ? victims[0].line : random_line();
    filter_arbiter_evict.lost  = (victims.size() != 0) ? victims[0].lost : 1'($urandom);

    // the capture walk is done once its victims are gone and every eviction has completed
    filter_arbiter_walk_done   = '0;
    if (capture_walk_running && capture_walk_pulse_at < cycle_count && capture_walk_steps == 0 &&
        victims.size() == 0 && evict_entries() == 0 && !reservations_pending() && chance(
            70
        )) begin
      filter_arbiter_walk_done.valid  = 1'b1;
      filter_arbiter_walk_done.reason = WALK_CAPTURE;
      capture_walks_owed--;
      capture_walk_running = capture_walks_owed != 0;
      // a walk of an earlier capture, stopped before its walk was done, ends first
      if (!capture_walk_running && capture_walk_pulses != 0) capture_walk_done_at = cycle_count;
    end else if (chance(other_done_percent)) begin
      walk_reason_e others[3] = '{WALK_RELEASE, WALK_FATAL, WALK_REPLAY};
      filter_arbiter_walk_done.valid  = 1'b1;
      filter_arbiter_walk_done.reason = others[$urandom_range(2)];
      filter_arbiter_walk_done.host   = HOST_ID_W'($urandom);
    end
    tracker_arbiter_evict_entry_ok = (evict_entries() < evict_reserve) && chance(evict_ok_percent);
  endfunction

  // one clock cycle: drive at the falling edge, compare, then advance the model
  task automatic run_cycle();
    cycle_t in;
    int picked;
    int dut_picked;
    bit is_first;
    bit replay_pick;
    int unsigned done;
    int unsigned entry;
    int entry_found;
    int reported[COMPLETE_PORTS];
    bit lookup_pick;
    bit caches_pick;
    header_t picked_header;

    @(negedge clk);
    if (release_pending) rst_n = 1'b1;
    release_pending = 1'b0;
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "cycle watchdog expired");

    // replay gate
    if (!gate_manual && (gate_used || !gate_valid || chance(3))) new_gate();

    // completions of second-class grants
    done = 0;
    for (int k = 0; k < COMPLETE_PORTS; k++) begin
      if (outstanding > int'(done) && chance(done_percent)) done++;
    end
    tracker_arbiter_second_done = '0;
    for (int k = 0; k < int'(done); k++) tracker_arbiter_second_done[k] = 1'b1;
    if (done != 0 && done < COMPLETE_PORTS && chance(50)) begin
      tracker_arbiter_second_done = {tracker_arbiter_second_done[COMPLETE_PORTS-2:0], 1'b0};
    end

    // completions at memory, at most one per port
    tracker_arbiter_complete = '0;
    foreach (reported[k]) reported[k] = NONE;
    begin
      int port = $urandom_range(COMPLETE_PORTS - 1);
      int start = $urandom_range(TRACKERS - 1);
      for (int n = 0; n < int'(TRACKERS) && rst_n; n++) begin
        int e = (start + n) % int'(TRACKERS);
        if (entry_busy[e] && entry_done_at[e] <= cycle_count && reported[port] == NONE) begin
          reported[port] = e;
          tracker_arbiter_complete[port].valid = 1'b1;
          tracker_arbiter_complete[port].entry = TRACKER_ID_W'(e);
          port = (port + 1) % COMPLETE_PORTS;
        end
      end
    end

    // with every entry in use the tracker offers none
    entry_found = free_entry();
    entry = (entry_found == NONE) ? 0 : entry_found;
    tracker_arbiter_free_entry = TRACKER_ID_W'(entry);

    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      ingress_arbiter_head[h].valid = host_queue[h].size() != 0;
      ingress_arbiter_head[h].more = host_queue[h].size() > 1;
      ingress_arbiter_head[h].next_same_line = (host_queue[h].size() > 1) &&
          (host_queue[h][1].line == host_queue[h][0].line);
      ingress_arbiter_head[h].header = (host_queue[h].size() != 0) ? host_queue[h][0] :
          random_header();
      qos_arbiter_max_ok[h] = chance(max_ok_percent) && h != held_host;
      qos_arbiter_min_ok[h] = chance(min_ok_percent);
      tracker_arbiter_entry_ok[h] = chance(entry_ok_percent);
      regs_arbiter_weight[h] = WEIGHT_W'(weight[h]);
    end
    tracker_arbiter_log_entry_ok = chance(entry_ok_percent);
    filter_step();
    if (entry_found == NONE) begin
      tracker_arbiter_entry_ok = '0;
      tracker_arbiter_log_entry_ok = 1'b0;
      tracker_arbiter_evict_entry_ok = 1'b0;
    end
    hazard_arbiter_ready = chance(hazard_percent);
    regs_arbiter_log_weight = WEIGHT_W'(weight[LOG_ID]);
    regs_arbiter_inflight_limit = INFLIGHT_W'(inflight_limit);
    log_arbiter_request = log_queue.size() != 0;
    log_arbiter_header = (log_queue.size() != 0) ? log_queue[0] : random_header();
    log_arbiter_urgent = chance(urgent_percent);
    log_arbiter_hold = chance(hold_percent);
    replay_arbiter_active = replay_on || ((replay_percent != 0) && chance(replay_percent));
    replay_arbiter_valid = gate_valid && (gate_manual || chance(90));
    replay_arbiter_host = HOST_ID_W'(gate_host);
    replay_arbiter_opcode = gate_opcode;
    replay_arbiter_line = gate_line;
    replay_arbiter_lost = gate_lost;

    // time base and capture control; the level follows a pulse in its cycle or one later
    if (start_next && !late_edges) capturing = 1'b1;
    if (stop_next && !late_edges) capturing = 1'b0;
    regs_arbiter_time = TIME_W'(time_base);
    trace_arbiter_command = '0;
    trace_arbiter_command.capturing = capturing;
    trace_arbiter_command.start = start_next;
    trace_arbiter_command.stop = stop_next;
    trace_arbiter_command.hold_young = hold_young;
    trace_arbiter_command.cut = TIME_W'(cut);
    trace_arbiter_command.clear = start_next;
    trace_arbiter_command.record_limit = COUNT_W'($urandom);
    trace_arbiter_command.urgent = URGENT_W'($urandom);

    // the same cycle as the model sees it
    for (int r = 0; r < MAX_REQUESTERS; r++) begin
      in.head_valid[r] = 0;
      in.head_more[r] = 0;
      in.head_opcode[r] = 0;
      in.head_coherent[r] = 0;
      in.head_line[r] = 0;
      in.head_arrival[r] = 0;
      in.min_ok[r] = 0;
      in.max_ok[r] = 0;
      in.entry_ok[r] = 0;
      in.slots[r] = 0;
      in.weight[r] = (r < REQUESTERS) ? weight[r] : 0;
    end
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      in.head_valid[h] = ingress_arbiter_head[h].valid;
      in.head_more[h] = ingress_arbiter_head[h].more;
      in.head_opcode[h] = int'(ingress_arbiter_head[h].header.opcode);
      in.head_coherent[h] = ingress_arbiter_head[h].header.coherent;
      in.head_line[h] = longint'(ingress_arbiter_head[h].header.line);
      in.head_arrival[h] = longint'(ingress_arbiter_head[h].header.arrival);
      in.min_ok[h] = qos_arbiter_min_ok[h];
      in.max_ok[h] = qos_arbiter_max_ok[h];
      in.entry_ok[h] = tracker_arbiter_entry_ok[h];
      in.slots[h] = filter_arbiter_slots[h];
    end
    in.log_entry_ok = tracker_arbiter_log_entry_ok;
    in.hazard_ready = hazard_arbiter_ready;
    in.second_done = done;
    in.inflight_limit = inflight_limit;
    in.log_request = log_arbiter_request;
    in.log_urgent = log_arbiter_urgent;
    in.log_hold = log_arbiter_hold;
    in.replay_active = replay_arbiter_active;
    in.replay_valid = replay_arbiter_valid;
    in.replay_host = gate_host;
    in.replay_opcode = int'(gate_opcode);
    in.replay_line = longint'(gate_line);
    in.replay_lost = gate_lost;
    in.time_now = time_base;
    in.capturing = capturing;
    in.start = start_next;
    in.stop = stop_next;
    in.hold_young = hold_young;
    in.cut = cut;
    for (int k = 0; k < COMPLETE_PORTS; k++) begin
      in.complete_valid[k] = reported[k] != NONE;
      in.complete_entry[k] = (reported[k] != NONE) ? reported[k] : 0;
    end
    in.free_entry = entry;
    in.victim_valid = filter_arbiter_evict.valid;
    in.victim_line = longint'(filter_arbiter_evict.line);
    in.victim_lost = filter_arbiter_evict.lost;
    in.evict_entry_ok = tracker_arbiter_evict_entry_ok;
    in.walking = filter_arbiter_walk.walking;
    in.step = filter_arbiter_walk.step;
    in.walk_done = filter_arbiter_walk_done.valid;
    in.walk_done_reason = int'(filter_arbiter_walk_done.reason);

    #1;

    // registered grant of the previous pick
    check(arbiter_grant.valid == expected_grant.valid, $sformatf(
          "grant valid %0b, expected %0b", arbiter_grant.valid, expected_grant.valid));
    if (expected_grant.valid && arbiter_grant.valid) begin
      check(arbiter_grant.requester == expected_grant.requester, $sformatf(
            "grant requester %0d, expected %0d", arbiter_grant.requester, expected_grant.requester
            ));
      check(arbiter_grant.header == expected_grant.header, "grant header");
      check(arbiter_grant.seq == expected_grant.seq, $sformatf(
            "grant seq %0d, expected %0d", arbiter_grant.seq, expected_grant.seq));
      check(arbiter_grant.first_class == expected_grant.first_class, "grant class");
      check(arbiter_grant.entry == expected_grant.entry, "grant entry");
      check(arbiter_grant.strict == expected_grant.strict, $sformatf(
            "grant strict %0b, expected %0b", arbiter_grant.strict, expected_grant.strict));
      check(arbiter_grant.logged == expected_grant.logged, $sformatf(
            "grant logged %0b, expected %0b", arbiter_grant.logged, expected_grant.logged));
    end
    if (logged_spec_valid) begin
      check(arbiter_grant.logged == logged_spec, $sformatf(
            "grant logged %0b, a post-cut commit of a running capture is %0b: %s",
            arbiter_grant.logged,
            logged_spec,
            logged_what
            ));
    end
    if (rst_n) begin
      check(arbiter_log_next_seq == SEQ_W'(seq_count), $sformatf(
            "next sequence %0d, expected %0d", arbiter_log_next_seq, seq_count));
    end

    // hosts' flags of the pool account
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      check(qos_arbiter_satisfied[h] == model.satisfied(h), $sformatf(
            "host %0d satisfied %0b, expected %0b", h, qos_arbiter_satisfied[h], model.satisfied(h)
            ));
      check(qos_arbiter_owed[h] == model.owed(h), $sformatf(
            "host %0d owed %0b, expected %0b", h, qos_arbiter_owed[h], model.owed(h)));
    end

    // second-class lines in flight never rise above the limit
    if (arbiter_grant.valid && !arbiter_grant.first_class) begin
      outstanding++;
      check(outstanding <= int'(limit_history[1]), $sformatf(
            "%0d second-class lines in flight, limit %0d", outstanding, limit_history[1]));
    end

    // capture walk start
    check(arbiter_filter_capture_walk == (rst_n && model.walk_start(in)), $sformatf(
          "capture walk start %0b", arbiter_filter_capture_walk));
    if (arbiter_filter_capture_walk) begin
      check(!precut_queued() && cycle_count >= last_precut_pick + STEP_TO_F3 + 1, $sformatf(
            "capture walk started at %0d, last pre-cut pick at %0d", cycle_count, last_precut_pick
            ));
      check(capture_walk_pulses == 0, "a second capture walk for one start");
      capture_walk_pulses++;
      walk_pulses++;
    end

    // pick of this cycle
    picked = rst_n ? model.predict(in, is_first) : NONE;
    if (!rst_n) is_first = 0;
    dut_picked = pick_of_dut();
    check(dut_picked == picked, $sformatf("pick %0d, expected %0d", dut_picked, picked));
    check(arbiter_tracker_alloc == (picked != NONE), "alloc");
    if (picked != NONE) begin
      check(arbiter_tracker_alloc_requester == REQUESTER_ID_W'(picked), "alloc requester");
    end
    replay_pick = rst_n && model.replay_grant(picked);
    check(arbiter_replay_grant == replay_pick, "replay grant");

    // owed grants that the satisfied candidates took from the one the round pointed at
    if (rst_n && model.owed_tiered && picked != model.owed_single_pick) begin
      tier_passes++;
      if (dut_picked != picked) tier_misses++;
      if (picked == light_host && model.owed_single_pick == heavy_host) heavy_passes++;
    end

    // the header the pick registers
    picked_header = '0;
    if (picked == LOG_ID) begin
      picked_header = log_queue[0];
    end else if (picked == EVICT_ID) begin
      picked_header.opcode = OP_EVICT;
      picked_header.line = victims[0].line;
      picked_header.lost = victims[0].lost;
      picked_header.coherent = 1'b1;
      picked_header.arrival = TIME_W'(time_base);
    end else if (picked != NONE) begin
      picked_header = host_queue[picked][0];
    end
    lookup_pick = COHERENT && ((picked == EVICT_ID) || (picked >= 0 && picked < int'(NUM_HOSTS) &&
                                                        picked_header.coherent));
    caches_pick = COHERENT && picked >= 0 && picked < int'(NUM_HOSTS) && picked_header.coherent &&
        (picked_header.opcode == OP_RDS || picked_header.opcode == OP_RDO);
    if (rst_n) begin
      for (int h = 0; h < int'(NUM_HOSTS); h++) begin
        if (ingress_arbiter_head[h].valid && ingress_arbiter_head[h].header.coherent &&
            (ingress_arbiter_head[h].header.opcode inside {OP_RDS, OP_RDO}) &&
            !model.slot_free(
                in, h
            )) begin
          slot_holds++;
        end
      end
    end

    // every post-cut commit of a running capture after its walk is logged, and nothing else is
    logged_spec_valid = 1'b0;
    if (dut_picked >= 0 && dut_picked != LOG_ID && dut_picked == picked) begin
      check_rules(dut_picked, picked_header, entry);
      check_filter_rules(dut_picked, lookup_pick, caches_pick);
      logged_spec_valid = 1'b1;
      logged_spec = capturing && !stop_next && capture_started && capture_walk_done_at != NONE &&
          capture_walk_done_at < cycle_count &&
          (dut_picked == EVICT_ID || !earlier(longint'(picked_header.arrival), cut));
      logged_what = $sformatf(
          "requester %0d arrival %h, cut %h, capturing %0b, started %0b, walk done at %0d",
          dut_picked,
          picked_header.arrival,
          cut,
          capturing,
          capture_started,
          capture_walk_done_at
      );
    end

    // first-class wait bound, counted on the design's picks
    for (int r = 0; r < REQUESTERS; r++) begin
      if (rst_n && model.candidate(in, r) && model.first_class[r] && dut_picked != r) begin
        if (dut_picked != NONE) wait_picks[r]++;
        if (wait_picks[r] > worst_wait) worst_wait = wait_picks[r];
        check(wait_picks[r] <= REQUESTERS - 1, $sformatf(
              "first-class requester %0d passed over %0d times", r, wait_picks[r]));
      end else begin
        wait_picks[r] = 0;
      end
    end

    // a head waits only while something holds it back, never for ever, and the quiet times of
    // the bench, which hold every host, do not count
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      if (host_queue[h].size() == 0 || dut_picked == h || max_ok_percent == 0) head_waits[h] = 0;
      else head_waits[h]++;
      if (head_waits[h] > worst_head_wait) worst_head_wait = head_waits[h];
      check(head_waits[h] <= STARVE_LIMIT, $sformatf(
            "host %0d head waits %0d cycles", h, head_waits[h]));
      if (head_waits[h] > STARVE_LIMIT) head_waits[h] = 0;
    end

    // expected registered grant
    expected_grant = '0;
    if (picked != NONE) begin
      expected_grant.valid = 1'b1;
      expected_grant.requester = REQUESTER_ID_W'(picked);
      expected_grant.header = picked_header;
      expected_grant.seq = (picked == LOG_ID) ? '0 : SEQ_W'(seq_count);
      expected_grant.first_class = is_first;
      expected_grant.entry = TRACKER_ID_W'(entry);
      expected_grant.strict = (picked != LOG_ID) && model.strict_next;
      expected_grant.logged = (picked != LOG_ID) && model.logged_next && !stop_next;
    end

    if (rst_n) model.commit(in, picked, is_first);

    // entries reported complete, then the entry of this pick
    for (int k = 0; k < COMPLETE_PORTS; k++) begin
      if (reported[k] != NONE) begin
        entry_busy[reported[k]] = 1'b0;
        entry_old[reported[k]] = 1'b0;
        entry_free_at[reported[k]] = cycle_count + REUSE_DELAY;
        if (entry_evict[reported[k]]) begin
          evict_done_cycles.push_back(cycle_count);
          evict_done_lines.push_back(entry_line[reported[k]]);
          if (entry_slot_host[reported[k]] != NONE) begin
            slot_used[entry_slot_host[reported[k]]]--;
            slot_change(cycle_count + 1, entry_slot_host[reported[k]], -1);
          end
        end else if (entry_host[reported[k]]) begin
          reported_at[entry_tag[reported[k]]] = cycle_count;
        end
        entry_evict[reported[k]] = 1'b0;
      end
    end
    if (picked != NONE && rst_n) begin
      entry_busy[entry] = 1'b1;
      entry_host[entry] = picked != LOG_ID;
      entry_evict[entry] = picked == EVICT_ID;
      entry_slot_host[entry] = (picked == EVICT_ID) ? victims[0].host : NONE;
      entry_old[entry] = (picked != LOG_ID) && start_next;
      entry_line[entry] = expected_grant.header.line;
      entry_tag[entry] = int'(expected_grant.header.tag);
      entry_done_at[entry] = cycle_count + $urandom_range(latency_max, latency_min);
      if (picked < int'(NUM_HOSTS)) begin
        picked_at[expected_grant.header.tag] = cycle_count;
        picked_time[expected_grant.header.tag] = time_base;
        logged_of[expected_grant.header.tag] = expected_grant.logged;
        strict_of[expected_grant.header.tag] = expected_grant.strict;
        entry_of[expected_grant.header.tag] = entry;
        if (expected_grant.strict) strict_grants++;
        if (expected_grant.logged) logged_grants++;
        if (capture_started && earlier(longint'(expected_grant.header.arrival), cut)) begin
          last_precut_pick = cycle_count;
        end
      end
      if (picked == EVICT_ID) begin
        victim_leave_at = cycle_count + 1;
        evict_picks.push_back(cycle_count);
        evict_pick_logged.push_back(expected_grant.logged);
        evict_grants++;
        if (expected_grant.logged) evict_logged_grants++;
        if (replay_pick) evict_replay_grants++;
      end
      if (lookup_pick && filter_arbiter_walk.walking) walk_lookup_grants++;
      if (!lookup_pick && filter_arbiter_walk.step) step_other_grants++;
      if (caches_pick) begin
        reserve(picked, cycle_count + 1, 1'b0, victim_percent);
        slot_change(cycle_count + 2, picked, 1);
      end
    end
    if (start_next) begin
      foreach (entry_busy[e]) begin
        if (entry_busy[e] && entry_host[e]) entry_old[e] = 1'b1;
      end
    end
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      if (host_queue[h].size() != 0 && dut_picked != h && rule_previous) rule_waits++;
    end
    rule_previous = capturing || start_next || replay_arbiter_active;
    hold_previous = hold_young;
    host_pick_previous = (picked != LOG_ID) ? picked : NONE;
    step_previous = filter_arbiter_walk.step;
    lookup_previous = lookup_pick;
    evict_previous = picked == EVICT_ID;
    replay_previous = replay_arbiter_active;
    gate_valid_previous = replay_arbiter_valid;
    gate_opcode_previous = gate_opcode;
    gate_line_previous = gate_line;
    gate_lost_previous = gate_lost;
    if (arbiter_filter_capture_walk) begin
      capture_walk_done_at = NONE;
      capture_walks_owed++;
      capture_walk_running = 1'b1;
      capture_walk_pulse_at = cycle_count;
      capture_walk_steps = $urandom_range(5, walk_victims_min);
    end
    if (start_next) begin
      capture_started = 1'b1;
      capture_walk_pulses = 0;
      capture_walk_done_at = COHERENT ? NONE : cycle_count;
      last_precut_pick = NONE;
    end
    if (stop_next) capture_started = 1'b0;
    if (start_next && late_edges) capturing = 1'b1;
    if (stop_next && late_edges) capturing = 1'b0;
    start_next = 1'b0;
    stop_next  = 1'b0;

    // traffic bookkeeping
    if (picked == LOG_ID) begin
      void'(log_queue.pop_front());
      log_grants++;
    end else if (picked == EVICT_ID) begin
      seq_count++;
      if (replay_pick) gate_used = 1'b1;
    end else if (picked != NONE) begin
      void'(host_queue[picked].pop_front());
      seq_count++;
      if (replay_pick) gate_used = 1'b1;
    end
    if (picked != NONE && is_first) first_class_grants++;
    if (arbiter_replay_grant) replay_grants++;
    outstanding -= int'(done);
    limit_history[1] = limit_history[0];
    limit_history[0] = inflight_limit;
    if (measuring) begin
      measured_cycles++;
      if (dut_picked >= 0) measured_grants[dut_picked]++;
    end

    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      if (h == light_host) begin
        if (host_queue[h].size() < QUEUE_DEPTH && chance(light_percent)) begin
          host_queue[h].push_back(new_request(h));
          light_arrivals++;
        end
      end else if (saturate) begin
        while (host_queue[h].size() < QUEUE_DEPTH) host_queue[h].push_back(new_request(h));
      end else if (host_queue[h].size() < QUEUE_DEPTH && chance(arrive_percent)) begin
        host_queue[h].push_back(new_request(h));
      end
    end
    if (rst_n && picked != NONE && model.owed_pick) owed_grants++;
    if (rst_n && model.owed_paused && !owed_paused_seen) owed_pauses++;
    owed_paused_seen = rst_n && model.owed_paused;
    if (log_queue.size() < LOG_QUEUE_DEPTH && chance(log_arrive_percent)) begin
      log_queue.push_back(random_header());
    end
    time_base = time_of(time_base + 1);
  endtask

  // asserted between the compare and the clock edge, so the design sees it mid-cycle
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    model.reset();
    expected_grant = '0;
    seq_count = 0;
    outstanding = 0;
    foreach (wait_picks[r]) wait_picks[r] = 0;
    foreach (entry_busy[e]) begin
      entry_busy[e] = 1'b0;
      entry_old[e] = 1'b0;
      entry_evict[e] = 1'b0;
      entry_free_at[e] = 0;
    end
    filter_clear();
    capturing = 1'b0;
    capture_started = 1'b0;
    late_edges = 1'b0;
    logged_spec_valid = 1'b0;
    hold_young = 1'b0;
    replay_on = 1'b0;
    start_next = 1'b0;
    stop_next = 1'b0;
    rule_previous = 1'b0;
    hold_previous = 1'b0;
    host_pick_previous = NONE;
    repeat (cycles) run_cycle();
    release_pending = 1'b1;
  endtask

  task automatic random_knobs(bit replay);
    int limits[5] = '{1, 2, 5, 24, 511};
    int mins[4] = '{0, 10, 50, 90};
    int holds[4] = '{0, 0, 5, 30};
    int logs[3] = '{0, 10, 60};
    int urgents[3] = '{0, 20, 80};
    int arrivals[5] = '{3, 8, 15, 40, 100};
    arrive_percent = arrivals[$urandom_range(4)];
    max_ok_percent = $urandom_range(100, 50);
    min_ok_percent = mins[$urandom_range(3)];
    entry_ok_percent = $urandom_range(100, 60);
    hazard_percent = $urandom_range(100, 70);
    hold_percent = holds[$urandom_range(3)];
    log_arrive_percent = logs[$urandom_range(2)];
    urgent_percent = urgents[$urandom_range(2)];
    done_percent = $urandom_range(90, 5);
    replay_percent = replay ? (chance(70) ? 100 : 95) : 0;
    saturate = chance(20);
    inflight_limit = limits[$urandom_range(4)];
    foreach (weight[r]) weight[r] = $urandom_range(4);
    latency_min = $urandom_range(12, 6);
    latency_max = latency_min + $urandom_range(80);
    line_mode   = LINES_RANDOM;
    filter_knobs();
  endtask

  task automatic filter_knobs();
    int coherents[4] = '{0, 30, 70, 100};
    int victims_made[3] = '{0, 30, 80};
    int strays[3] = '{0, 1, 5};
    int flips[3] = '{0, 0, 2};
    int reserves[4] = '{1, 2, 4, 16};
    int steps[3] = '{0, 30, 70};
    coherent_percent = coherents[$urandom_range(3)];
    victim_percent = victims_made[$urandom_range(2)];
    stray_victim_percent = strays[$urandom_range(2)];
    lost_flip_percent = flips[$urandom_range(2)];
    evict_ok_percent = $urandom_range(100, 60);
    evict_reserve = reserves[$urandom_range(3)];
    step_percent = steps[$urandom_range(2)];
    walk_on = chance(30);
    evict_record_percent = 30;
    other_done_percent = chance(50) ? 1 : 0;
    // without the filter no victim is made and no walk runs
    if (!COHERENT) begin
      victim_percent = 0;
      stray_victim_percent = 0;
      step_percent = 0;
      walk_on = 1'b0;
    end
  endtask

  // no coherent heads, victims or walks from now on
  task automatic filter_quiet_knobs();
    coherent_percent = 0;
    victim_percent = 0;
    stray_victim_percent = 0;
    lost_flip_percent = 0;
    evict_ok_percent = 100;
    evict_reserve = 4;
    step_percent = 0;
    walk_on = 1'b0;
    evict_record_percent = 0;
    other_done_percent = 0;
  endtask

  // every victim evicted and every reservation settled
  task automatic filter_quiet();
    int n = 0;
    filter_quiet_knobs();
    while ((victims.size() != 0 || reservations.size() != 0 || evict_entries() != 0 ||
            slot_events.size() != 0 || capture_walk_running) && n < DRAIN_LIMIT) begin
      run_cycle();
      n++;
    end
    check(victims.size() == 0 && evict_entries() == 0, "victims left after the quiet time");
  endtask

  function automatic void filter_clear();
    victims.delete();
    slot_events.delete();
    reservations.delete();
    victim_leave_at = NONE;
    foreach (slot_used[h]) begin
      slot_used[h] = 0;
      slot_shown_used[h] = 0;
    end
    step_previous = 1'b0;
    lookup_previous = 1'b0;
    evict_previous = 1'b0;
    capture_walk_running = 1'b0;
    capture_walks_owed = 0;
    capture_walk_steps = 0;
    capture_walk_pulse_at = NONE;
    capture_walk_done_at = NONE;
    capture_walk_pulses = 0;
    last_precut_pick = NONE;
    replay_previous = 1'b0;
    gate_valid_previous = 1'b0;
  endfunction

  // no host grant until every host command has completed, as a replay start needs
  task automatic quiesce();
    int n = 0;
    max_ok_percent = 0;
    filter_quiet_knobs();
    while ((host_busy_in_flight() || victims.size() != 0 || reservations.size() != 0) &&
           n < DRAIN_LIMIT) begin
      run_cycle();
      n++;
    end
    check(!host_busy_in_flight(), "host commands still in flight after the quiet time");
    repeat (2) run_cycle();
  endtask

  // The start comes up to seven cycles after the cut when young heads were held before it,
  // as with the host and range triggers, and at most one cycle after it otherwise.
  task automatic start_capture(bit held, int armed_cycles);
    int lag = held ? $urandom_range(7) : $urandom_range(1);
    if (held) begin
      hold_young = 1'b1;
      repeat (armed_cycles) run_cycle();
    end
    repeat (lag) run_cycle();
    cut = time_of(time_base - longint'(lag));
    hold_young = 1'b0;
    start_next = 1'b1;
  endtask

  task automatic stop_capture();
    stop_next = 1'b1;
    run_cycle();
  endtask

  task automatic capture_knobs();
    line_mode_t modes[3] = '{LINES_RANDOM, LINES_FEW, LINES_COLLIDE};
    random_knobs(1'b0);
    line_mode = modes[$urandom_range(2)];
    if (chance(30)) min_ok_percent = 0;
    new_line_sets();
  endtask

  // a capture under random traffic: armed for a while, started, stopped somewhere
  task automatic capture_phase();
    int stop_at;
    capture_knobs();
    late_edges = chance(40);
    repeat ($urandom_range(200)) run_cycle();
    start_capture(chance(60), $urandom_range(30));
    stop_at = chance(25) ? $urandom_range(12) : $urandom_range(PHASE_CYCLES, 50);
    repeat (stop_at) run_cycle();
    stop_capture();
    if (chance(15)) begin
      // a second capture stopped in the cycle after its start
      repeat ($urandom_range(20)) run_cycle();
      start_capture(1'b0, 0);
      run_cycle();
      stop_capture();
    end
    repeat ($urandom_range(300)) run_cycle();
  endtask

  // a write of the time base, made while no request waits, so no arrival stamp spans it
  task automatic drain_queues();
    int n = 0;
    arrive_percent = 0;
    saturate = 1'b0;
    max_ok_percent = 100;
    while (host_queue_total() != 0 && n < 20 * DRAIN_LIMIT) begin
      run_cycle();
      n++;
    end
    check(host_queue_total() == 0, "queues not empty after the drain time");
  endtask

  task automatic jump_time(longint unsigned value);
    drain_queues();
    time_base = value;
    foreach (last_arrival[h]) last_arrival[h] = value;
  endtask

  task automatic replay_phase();
    random_knobs(1'b0);
    line_mode = chance(50) ? LINES_FEW : LINES_RANDOM;
    new_line_sets();
    quiesce();
    random_knobs(1'b0);
    replay_on = 1'b1;
    repeat (PHASE_CYCLES) run_cycle();
    replay_on = 1'b0;
  endtask

  task automatic fairness(bit with_log, int noise_percent, int cycles);
    int unsigned weight_sum = 0;
    longint unsigned total = 0;
    arrive_percent = 100;
    max_ok_percent = 100;
    min_ok_percent = 0;
    entry_ok_percent = 100 - noise_percent;
    hazard_percent = 100;
    hold_percent = 0;
    log_arrive_percent = with_log ? 100 : 0;
    urgent_percent = 0;
    done_percent = 100;
    replay_percent = 0;
    saturate = 1'b1;
    line_mode = LINES_RANDOM;
    latency_min = 10;
    latency_max = 40;
    inflight_limit = (1 << INFLIGHT_W) - 1;
    filter_quiet();
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      weight[h] = (NUM_HOSTS == 8) ? ((h == 0) ? 4 : (h == 1) ? 3 : (h < 4) ? 2 : 1) :
          (NUM_HOSTS - h) * 2 - 1;
    end
    weight[LOG_ID] = with_log ? 2 : 1;
    log_queue.delete();
    repeat (FAIRNESS_WARMUP) run_cycle();
    foreach (measured_grants[r]) measured_grants[r] = 0;
    measured_cycles = 0;
    measuring = 1'b1;
    repeat (cycles) run_cycle();
    measuring = 1'b0;

    for (int r = 0; r < REQUESTERS; r++) begin
      if (r == EVICT_ID) continue;
      if (r != LOG_ID || with_log) weight_sum += weight[r];
      total += measured_grants[r];
    end
    if (noise_percent == 0) begin
      check(total == measured_cycles, $sformatf(
            "%0d grants in %0d saturated cycles", total, measured_cycles));
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      real share;
      real target;
      if ((r == LOG_ID && !with_log) || r == EVICT_ID) continue;
      share  = real'(measured_grants[r]) / real'(total);
      target = real'(weight[r]) / real'(weight_sum);
      $display("fairness, log %0d, noise %0d%%: requester %0d weight %0d share %0.4f target %0.4f",
               with_log, noise_percent, r, weight[r], share, target);
      check(
          share >= target * (1.0 - FAIRNESS_TOLERANCE) &&
                share <= target * (1.0 + FAIRNESS_TOLERANCE),
          $sformatf("requester %0d share %0.4f outside 3%% of %0.4f", r, share, target));
    end
    log_queue.delete();
  endtask

  // second class only, every gate open, no log requester
  task automatic owed_knobs();
    arrive_percent = 0;
    max_ok_percent = 100;
    min_ok_percent = 0;
    entry_ok_percent = 100;
    hazard_percent = 100;
    hold_percent = 0;
    log_arrive_percent = 0;
    urgent_percent = 0;
    done_percent = 100;
    replay_percent = 0;
    line_mode = LINES_RANDOM;
    latency_min = 10;
    latency_max = 40;
    inflight_limit = (1 << INFLIGHT_W) - 1;
    filter_quiet();
    log_queue.delete();
  endtask

  // A weight-8 host that asks for less than its share is owed, so it takes every line it asks
  // for while weight-1 hosts saturate. Then every host starts at once after an idle spell, so
  // several owed hosts take enough owed grants in a row to pause the owed round.
  task automatic case_owed_round();
    int queued_most = 0;
    owed_knobs();
    foreach (weight[r]) weight[r] = 1;
    weight[0] = 8;
    saturate = 1'b1;
    light_host = 0;
    light_percent = 15;
    repeat (FAIRNESS_WARMUP) run_cycle();
    foreach (measured_grants[r]) measured_grants[r] = 0;
    light_arrivals = host_queue[0].size();
    owed_grants = 0;
    measuring = 1'b1;
    repeat (20 * PHASE_CYCLES) begin
      run_cycle();
      if (host_queue[0].size() > queued_most) queued_most = host_queue[0].size();
    end
    measuring = 1'b0;
    $display("owed round: light host %0d arrivals, %0d grants, at most %0d queued, %0d owed grants",
             light_arrivals, measured_grants[0], queued_most, owed_grants);
    check(owed_grants > 0, "the light host was owed");
    check(longint'(light_arrivals) - longint'(measured_grants[0]) <= longint'(queued_most),
          $sformatf("light host took %0d of %0d lines", measured_grants[0], light_arrivals));
    light_host = -1;

    owed_pauses = 0;
    repeat (4) begin
      saturate = 1'b0;
      drain_queues();
      repeat (PHASE_CYCLES / 2) run_cycle();
      saturate = 1'b1;
      repeat (PHASE_CYCLES / 2) run_cycle();
    end
    check(owed_pauses > 0, "the owed round paused");
    saturate = 1'b0;
    drain_queues();
  endtask

  // A weight-2 host idles while a weight-4 host and the weight-1 hosts saturate, so it is
  // satisfied. The weight-4 host is then held at its ceiling for a few cycles, which leaves it
  // owed by its open level alone, and a burst of the light host comes as it is let go. The
  // light host must win the owed round even where the round points at the heavy one.
  localparam int SATISFIED_BURSTS = 40;
  localparam int SATISFIED_BURST = 4;
  localparam int SATISFIED_HOLD = 8;
  localparam int SATISFIED_GAP = 60;

  task automatic case_owed_satisfied_first();
    int unsigned tag;
    owed_knobs();
    foreach (weight[r]) weight[r] = 1;
    weight[0] = 2;
    weight[1] = 4;
    // The open levels of backlogged hosts keep their sum while none of them is satisfied, so
    // they start from zero here to leave the held host's rise above it.
    apply_reset(3);
    saturate = 1'b1;
    light_host = 0;
    light_percent = 0;
    heavy_host = 1;
    repeat (FAIRNESS_WARMUP) run_cycle();
    tier_passes = 0;
    tier_misses = 0;
    heavy_passes = 0;
    repeat (SATISFIED_BURSTS) begin
      int n = 0;
      held_host = heavy_host;
      repeat (SATISFIED_HOLD) run_cycle();
      held_host = -1;
      repeat (SATISFIED_BURST) push(0, OP_RD, {4'($urandom), 32'($urandom)}, tag);
      while (host_queue[0].size() != 0 && n < DRAIN_LIMIT) begin
        run_cycle();
        n++;
      end
      check(host_queue[0].size() == 0, "satisfied first: the light host's burst was not served");
      repeat (SATISFIED_GAP) run_cycle();
    end
    $display("satisfied first: %0d grants ahead of the round, %0d light over heavy, %0d missed",
             tier_passes, heavy_passes, tier_misses);
    check(heavy_passes > 0, "satisfied first: the light and the owed heavy host never met");
    check(tier_misses == 0, $sformatf(
          "satisfied first: %0d owed grants passed over a satisfied candidate", tier_misses));
    light_host = -1;
    heavy_host = -1;
    saturate = 1'b0;
    drain_queues();
  endtask

  // directed cases: one quiet channel, every gate open, fixed memory latency
  task automatic directed_knobs(int latency);
    late_edges = 1'b0;
    arrive_percent = 0;
    max_ok_percent = 100;
    min_ok_percent = 0;
    entry_ok_percent = 100;
    hazard_percent = 100;
    hold_percent = 0;
    log_arrive_percent = 0;
    urgent_percent = 0;
    done_percent = 100;
    replay_percent = 0;
    saturate = 1'b0;
    inflight_limit = (1 << INFLIGHT_W) - 1;
    foreach (weight[r]) weight[r] = 1;
    latency_min = latency;
    latency_max = latency;
    line_mode   = LINES_RANDOM;
    log_queue.delete();
    drain_queues();
    filter_quiet();

    // tags wrap, so the records of earlier requests go
    picked_at.delete();
    picked_time.delete();
    reported_at.delete();
    logged_of.delete();
    strict_of.delete();
    entry_of.delete();
  endtask

  task automatic push(int h, opcode_e opcode, logic [POOL_LINE_W-1:0] line, output int unsigned tag,
                      input bit fresh = 1'b0);
    header_t header = new_request(h, fresh);
    header.opcode = opcode;
    header.line   = line;
    host_queue[h].push_back(header);
    tag = header.tag;
  endtask

  task automatic push_at(int h, opcode_e opcode, logic [POOL_LINE_W-1:0] line,
                         longint unsigned arrival, output int unsigned tag);
    header_t header = new_request(h);
    header.opcode = opcode;
    header.line = line;
    header.arrival = TIME_W'(arrival);
    host_queue[h].push_back(header);
    tag = header.tag;
  endtask

  // a capture started on an idle channel, with its drain over
  task automatic directed_capture(int latency);
    directed_knobs(latency);
    quiesce();
    max_ok_percent = 100;
    start_capture(1'b0, 0);
    repeat (8) run_cycle();
    wait_capture_walk();
  endtask

  task automatic wait_capture_walk();
    int n = 0;
    while ((capture_walk_done_at == NONE || capture_walk_running) && n < DRAIN_LIMIT) begin
      run_cycle();
      n++;
    end
    check(capture_walk_done_at != NONE, "the capture walk was never done");
    repeat (2) run_cycle();
  endtask

  task automatic directed_end(int limit = DRAIN_LIMIT);
    int n = 0;
    while ((host_busy_in_flight() || host_queue_total() != 0) && n < limit) begin
      run_cycle();
      n++;
    end
    check(host_queue_total() == 0, "directed requests left in the queues");
    if (capturing) stop_capture();
    repeat (4) run_cycle();
  endtask

  function automatic int host_queue_total();
    int total = 0;
    foreach (host_queue[h]) total += host_queue[h].size();
    return total;
  endfunction

  // the released head is granted in the third cycle after the completion is reported
  localparam int RELEASE_CYCLES = 3;

  task automatic case_consecutive_picks();
    int unsigned first;
    int unsigned second;
    int unsigned third;
    logic [POOL_LINE_W-1:0] line = {4'($urandom), 32'($urandom)};
    directed_capture(20);
    push(0, OP_WR, line, first);
    run_cycle();
    push(1, OP_RD, line, second);
    push(2 % NUM_HOSTS, OP_RD, line ^ 36'h1, third);
    repeat (60) run_cycle();
    check(picked_at.exists(first) && picked_at.exists(second) && picked_at.exists(third),
          "consecutive picks: a request was never granted");
    check(picked_at[second] == reported_at[first] + RELEASE_CYCLES, $sformatf(
          "second pick of one line at %0d, first completed at %0d",
          picked_at[second],
          reported_at[first]
          ));
    check(picked_at[third] < picked_at[second], "another line waited behind a held head");
    directed_end();
  endtask

  task automatic case_same_cycle_heads();
    int unsigned a;
    int unsigned b;
    int unsigned c;
    logic [POOL_LINE_W-1:0] line = {4'($urandom), 32'($urandom)};
    directed_capture(15);
    push(3 % NUM_HOSTS, OP_RD, line, a);
    push(5 % NUM_HOSTS, OP_WRM, line, b);
    push(1, OP_RD, line, c);
    repeat (80) run_cycle();
    check(picked_at.exists(a) && picked_at.exists(b) && picked_at.exists(c),
          "same-cycle heads: a request was never granted");
    if (picked_at.exists(a) && picked_at.exists(b) && picked_at.exists(c)) begin
      int order[$] = '{picked_at[a], picked_at[b], picked_at[c]};
      int unsigned tags[3] = '{a, b, c};
      order.sort();
      for (int k = 1; k < 3; k++) begin
        foreach (tags[i]) begin
          if (picked_at[tags[i]] == order[k-1]) begin
            check(
                order[k] == reported_at[tags[i]] + RELEASE_CYCLES, $sformatf(
                "same line granted at %0d after a completion at %0d", order[k], reported_at[tags[i]]
                ));
          end
        end
      end
    end
    directed_end();
  endtask

  task automatic case_write_then_read();
    int unsigned write_tag;
    int unsigned read_tag;
    int unsigned other_tag;
    logic [POOL_LINE_W-1:0] line = {4'($urandom), 32'($urandom)};
    directed_capture(25);
    push(2 % NUM_HOSTS, OP_WR, line, write_tag);
    push(2 % NUM_HOSTS, OP_RD, line, read_tag);
    push(2 % NUM_HOSTS, OP_RD, line + 36'd64, other_tag);
    repeat (80) run_cycle();
    check(picked_at.exists(read_tag) && picked_at.exists(other_tag),
          "write then read: a request was never granted");
    check(picked_at[read_tag] == reported_at[write_tag] + RELEASE_CYCLES, $sformatf(
          "read granted at %0d, the write completed at %0d",
          picked_at[read_tag],
          reported_at[write_tag]
          ));
    check(picked_at[other_tag] >= picked_at[read_tag] + 2, "host granted out of its order");
    check(strict_of[write_tag] && strict_of[read_tag] && logged_of[read_tag],
          "write then read: flags of a capture commit");
    directed_end();
  endtask

  task automatic case_hold_young();
    int unsigned tag;
    longint unsigned arrival;
    directed_knobs(10);
    quiesce();
    max_ok_percent = 100;
    hold_young = 1'b1;
    push(4 % NUM_HOSTS, OP_RD, {4'($urandom), 32'($urandom)}, tag);
    arrival = last_arrival[4%NUM_HOSTS];
    repeat (20) run_cycle();
    check(picked_at.exists(tag), "young head never granted");
    check(time_of(picked_time[tag] - arrival) == HOLD_AGE, $sformatf(
          "young head granted at age %0d", time_of(picked_time[tag] - arrival)));
    hold_young = 1'b0;
    directed_end();
  endtask

  // two young requests of one host, the second three cycles younger than the first
  task automatic case_hold_young_pair();
    int unsigned first;
    int unsigned second;
    longint unsigned arrival;
    int h = 6 % NUM_HOSTS;
    directed_knobs(10);
    quiesce();
    max_ok_percent = 100;
    hold_young = 1'b1;
    arrival = time_base;
    push_at(h, OP_RD, {4'($urandom), 32'($urandom)}, arrival, first);
    push_at(h, OP_WR, {4'($urandom), 32'($urandom)}, time_of(arrival + 3), second);
    repeat (20) run_cycle();
    check(picked_at.exists(first) && picked_at.exists(second), "young pair never granted");
    check(picked_time[first] == time_of(arrival + HOLD_AGE) && picked_time[second] == time_of(
          arrival + 3 + HOLD_AGE), $sformatf(
          "young pair granted at ages %0d and %0d",
          time_of(
              picked_time[first] - arrival
          ),
          time_of(
              picked_time[second] - arrival - 3
          )
          ));
    hold_young = 1'b0;
    directed_end();
  endtask

  // old commands in flight, pre-cut requests queued, post-cut requests behind them
  task automatic case_drain(bit stop_early);
    int unsigned old_tags[$];
    int unsigned pre_tags[$];
    int unsigned post_tags[$];
    int unsigned tag;
    int last_old;
    int last_pre;
    int first_post;
    directed_knobs(40);
    quiesce();
    max_ok_percent = 100;
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      push(h, OP_WR, {4'($urandom), 32'($urandom)}, tag);
      old_tags.push_back(tag);
    end
    repeat (12) run_cycle();
    max_ok_percent = 0;
    for (int n = 0; n < 6; n++) begin
      push(n % 2, opcode_e'($urandom_range(2)), {4'($urandom), 32'($urandom)}, tag);
      pre_tags.push_back(tag);
    end
    run_cycle();
    start_capture(1'b0, 0);
    max_ok_percent = 100;
    cut = time_of(time_base + 1);
    run_cycle();
    for (int n = 0; n < 6; n++) begin
      push((n % 3 == 2) ? 0 : (2 + n % 2) % NUM_HOSTS, opcode_e'($urandom_range(2)), {
           4'($urandom), 32'($urandom)}, tag, 1'b1);
      post_tags.push_back(tag);
    end
    if (stop_early) begin
      repeat (5) run_cycle();
      stop_capture();
    end
    repeat (150) run_cycle();
    last_old   = 0;
    last_pre   = 0;
    first_post = WATCHDOG_CYCLES;
    foreach (old_tags[i]) begin
      if (reported_at.exists(old_tags[i]) && reported_at[old_tags[i]] > last_old) begin
        last_old = reported_at[old_tags[i]];
      end
    end
    foreach (pre_tags[i]) begin
      check(picked_at.exists(pre_tags[i]), "drain: a pre-cut request was never granted");
      if (picked_at[pre_tags[i]] > last_pre) last_pre = picked_at[pre_tags[i]];
      check(!logged_of[pre_tags[i]], "drain: a pre-cut request was logged");
      if (!stop_early) begin
        check(strict_of[pre_tags[i]], "drain: a pre-cut commit of the capture is not strict");
        check(picked_at[pre_tags[i]] > last_old, $sformatf(
              "drain: pre-cut request granted at %0d, before an old command completed at %0d",
              picked_at[pre_tags[i]],
              last_old
              ));
      end
    end
    foreach (post_tags[i]) begin
      check(picked_at.exists(post_tags[i]), "drain: a post-cut request was never granted");
      if (picked_at[post_tags[i]] < first_post) first_post = picked_at[post_tags[i]];
      check(logged_of[post_tags[i]] == !stop_early, "drain: post-cut logged flag");
    end
    if (!stop_early) begin
      check(first_post > last_pre, $sformatf(
            "drain: post-cut request granted at %0d, last pre-cut at %0d", first_post, last_pre));
    end
    directed_end();
  endtask

  // A pre-cut request reaches its queue head in the fourth cycle after the start, later than a
  // post-cut one of another host, and must still be granted first.
  task automatic case_late_precut();
    int unsigned pre_tag;
    int unsigned post_tag;
    directed_knobs(10);
    quiesce();
    max_ok_percent = 100;
    start_capture(1'b0, 0);
    cut = time_base;
    run_cycle();
    push(0, OP_RD, {4'($urandom), 32'($urandom)}, post_tag, 1'b1);
    repeat (3) run_cycle();
    push_at(1, OP_WR, {4'($urandom), 32'($urandom)}, time_of(cut - 1), pre_tag);
    repeat (80) run_cycle();
    check(picked_at.exists(pre_tag) && picked_at.exists(post_tag),
          "late pre-cut: a request was never granted");
    check(picked_at[pre_tag] < picked_at[post_tag], $sformatf(
          "late pre-cut request granted at %0d, after a post-cut one at %0d",
          picked_at[pre_tag],
          picked_at[post_tag]
          ));
    check(!logged_of[pre_tag] && logged_of[post_tag], "late pre-cut: logged flags");
    directed_end();
  endtask

  // a pick in the cycle of the stop pulse is not logged
  task automatic case_stop_pick();
    int unsigned tags[$];
    int unsigned tag;
    int stop_cycle;
    directed_capture(10);
    for (int n = 0; n < 12; n++) begin
      push(n % int'(NUM_HOSTS), OP_RD, {4'($urandom), 32'($urandom)}, tag);
      tags.push_back(tag);
    end
    repeat (3) run_cycle();
    stop_next  = 1'b1;
    stop_cycle = cycle_count + 1;
    repeat (40) run_cycle();
    foreach (tags[i]) begin
      check(picked_at.exists(tags[i]), "stop: a request was never granted");
      check(logged_of[tags[i]] == (picked_at[tags[i]] < stop_cycle), $sformatf(
            "stop: pick at %0d logged %0b, stop at %0d",
            picked_at[tags[i]],
            logged_of[tags[i]],
            stop_cycle
            ));
      check(strict_of[tags[i]] == (picked_at[tags[i]] <= stop_cycle), $sformatf(
            "stop: pick at %0d strict %0b, stop at %0d",
            picked_at[tags[i]],
            strict_of[tags[i]],
            stop_cycle
            ));
    end
    directed_end();
  endtask

  // every host repeats lines of one bucket, so the heads keep colliding in the filter
  task automatic case_collisions();
    int unsigned grants_before[NUM_HOSTS];
    directed_knobs(40);
    latency_max = 90;
    new_line_sets();
    quiesce();
    max_ok_percent = 100;
    start_capture(1'b0, 0);
    line_mode = LINES_COLLIDE;
    arrive_percent = 60;
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      grants_before[h] = 0;
      weight[h] = 1 + h % 3;
    end
    for (int n = 0; n < 8 * PHASE_CYCLES; n++) begin
      run_cycle();
      if (expected_grant.valid && expected_grant.requester != LOG_ID) begin
        grants_before[expected_grant.requester]++;
      end
    end
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      $display("collisions: host %0d granted %0d times", h, grants_before[h]);
      check(grants_before[h] > 8, $sformatf("colliding host %0d starved", h));
    end
    arrive_percent = 0;
    directed_end(host_queue_total() * 100);
  endtask

  // a request on a coherent extent
  task automatic push_coherent(int h, opcode_e opcode, logic [POOL_LINE_W-1:0] line,
                               output int unsigned tag);
    header_t header = new_request(h);
    header.opcode   = opcode;
    header.line     = line;
    header.coherent = 1'b1;
    host_queue[h].push_back(header);
    tag = header.tag;
  endtask

  function automatic void push_victim_line(int h, logic [POOL_LINE_W-1:0] line, bit lost);
    victim_t victim;
    victim.line = line;
    victim.lost = lost;
    victim.host = h;
    victims.push_back(victim);
  endfunction

  function automatic void check_pace(int first, int count, int spacing, string what);
    check(evict_picks.size() >= first + count, $sformatf(
          "%s: %0d evictions granted, %0d expected", what, evict_picks.size() - first, count));
    for (int k = first + 1; k < first + count && k < evict_picks.size(); k++) begin
      check(evict_picks[k] - evict_picks[k-1] == spacing, $sformatf(
            "%s: evictions granted at %0d and %0d, %0d cycles apart expected",
            what,
            evict_picks[k-1],
            evict_picks[k],
            spacing
            ));
    end
  endfunction

  // every other cycle live, ahead of second-class hosts, and every third cycle under the rule
  task automatic case_evict_pace();
    int first;
    directed_knobs(30);
    quiesce();
    max_ok_percent = 100;
    evict_reserve  = 16;
    evict_picks.delete();
    repeat (6) push_victim(NONE, 1'b0);
    repeat (20) run_cycle();
    check_pace(0, 6, 2, "live evictions");

    saturate = 1'b1;
    repeat (10) run_cycle();
    first = evict_picks.size();
    repeat (6) push_victim(NONE, 1'b1);
    repeat (20) run_cycle();
    check_pace(first, 6, 2, "evictions beside second-class hosts");
    saturate = 1'b0;
    drain_queues();

    directed_capture(30);
    evict_reserve = 16;
    first = evict_picks.size();
    repeat (6) push_victim(NONE, 1'b0);
    repeat (30) run_cycle();
    check_pace(first, 6, 3, "evictions under the capture rule");
    directed_end();
  endtask

  // with one eviction entry, the next victim is granted in the cycle after the completion
  task automatic case_evict_entry_limit();
    directed_knobs(20);
    quiesce();
    evict_reserve = 1;
    evict_picks.delete();
    evict_done_cycles.delete();
    evict_done_lines.delete();
    repeat (3) push_victim(NONE, 1'b0);
    repeat (100) run_cycle();
    check(evict_picks.size() == 3 && evict_done_cycles.size() == 3,
          "entry limit: three evictions granted and completed");
    for (int k = 1; k < evict_picks.size() && k <= evict_done_cycles.size(); k++) begin
      check(evict_picks[k] == evict_done_cycles[k-1] + 1, $sformatf(
            "entry limit: eviction granted at %0d, the one before completed at %0d",
            evict_picks[k],
            evict_done_cycles[k-1]
            ));
    end
    directed_end();
  endtask

  // under the capture rule a victim waits for a host command on its line, and a head for an
  // eviction of its line
  task automatic case_evict_capture_rule();
    int unsigned write_tag;
    int unsigned read_tag;
    int n = 0;
    logic [POOL_LINE_W-1:0] line = {4'($urandom), 32'($urandom)};
    logic [POOL_LINE_W-1:0] other = {4'($urandom), 32'($urandom)};
    directed_capture(25);
    evict_picks.delete();
    evict_done_cycles.delete();
    evict_done_lines.delete();
    push(0, OP_WR, line, write_tag);
    while (!picked_at.exists(
        write_tag
    ) && n < 20) begin
      run_cycle();
      n++;
    end
    push_victim_line(NONE, line, 1'b0);
    repeat (60) run_cycle();
    check(picked_at.exists(write_tag) && reported_at.exists(write_tag) && evict_picks.size() == 1,
          "victim behind a host command: not granted");
    if (evict_picks.size() == 1 && reported_at.exists(write_tag)) begin
      check(evict_picks[0] == reported_at[write_tag] + RELEASE_CYCLES, $sformatf(
            "victim granted at %0d, the host command on its line completed at %0d",
            evict_picks[0],
            reported_at[write_tag]
            ));
    end

    push_victim_line(NONE, other, 1'b1);
    n = 0;
    while (evict_picks.size() < 2 && n < 20) begin
      run_cycle();
      n++;
    end
    push(1, OP_RD, other, read_tag);
    repeat (60) run_cycle();
    check(picked_at.exists(read_tag) && evict_done_cycles.size() == 2,
          "head behind an eviction: not granted");
    if (picked_at.exists(read_tag) && evict_done_cycles.size() == 2) begin
      check(
          evict_done_lines[1] == other && picked_at[read_tag] ==
                evict_done_cycles[1] + RELEASE_CYCLES,
          $sformatf(
          "head granted at %0d, the eviction of its line completed at %0d",
          picked_at[read_tag],
          evict_done_cycles[1]
          ));
    end
    directed_end();
  endtask

  // DR32: a host whose victim slots are taken is held, while another host's RDS heads and a
  // coherent WR are granted
  task automatic case_slot_hold();
    int unsigned held[2];
    int unsigned free_tags[4];
    int unsigned write_tag;
    directed_knobs(10);
    quiesce();
    max_ok_percent = 100;
    evict_ok_percent = 0;
    evict_reserve = 4;
    slot_used[0] = VICTIM_SLOT_COUNT;
    slot_change(cycle_count + 1, 0, VICTIM_SLOT_COUNT);
    push_victim(0, 1'b0);
    push_victim(0, 1'b0);
    repeat (3) run_cycle();
    push_coherent(0, OP_RDS, {4'($urandom), 32'($urandom)}, held[0]);
    push_coherent(0, OP_RDO, {4'($urandom), 32'($urandom)}, held[1]);
    foreach (free_tags[k]) push_coherent(1, OP_RDS, {4'($urandom), 32'($urandom)}, free_tags[k]);
    repeat (40) run_cycle();
    check(!picked_at.exists(held[0]) && !picked_at.exists(held[1]),
          "slot hold: a host without a free slot was granted");
    foreach (free_tags[k]) begin
      check(picked_at.exists(free_tags[k]), "slot hold: another host's RDS was not granted");
    end
    if (picked_at.exists(
            free_tags[0]
        ) && picked_at.exists(
            free_tags[1]
        ) && picked_at.exists(
            free_tags[2]
        )) begin
      check(picked_at[free_tags[1]] == picked_at[free_tags[0]] + 1, $sformatf(
            "slot hold: two free slots, RDS granted at %0d and %0d",
            picked_at[free_tags[0]],
            picked_at[free_tags[1]]
            ));
      check(picked_at[free_tags[2]] >= picked_at[free_tags[0]] + STEP_TO_F3 + 1, $sformatf(
            "slot hold: third RDS granted at %0d, before the first released its slot at F3 %0d",
            picked_at[free_tags[2]],
            picked_at[free_tags[0]] + STEP_TO_F3
            ));
    end
    push_coherent(1, OP_WR, {4'($urandom), 32'($urandom)}, write_tag);
    repeat (20) run_cycle();
    check(picked_at.exists(write_tag), "slot hold: a coherent WR was held");

    evict_done_cycles.delete();
    evict_ok_percent = 100;
    repeat (60) run_cycle();
    check(picked_at.exists(held[0]) && picked_at.exists(held[1]) && evict_done_cycles.size() == 2,
          "slot hold: the held host was not granted after its evictions");
    if (picked_at.exists(held[0]) && evict_done_cycles.size() != 0) begin
      check(picked_at[held[0]] > evict_done_cycles[0], $sformatf(
            "slot hold: granted at %0d, its first slot was freed at %0d",
            picked_at[held[0]],
            evict_done_cycles[0]
            ));
    end
    directed_end();
  endtask

  // a walk takes every other lookup, and heads off coherent extents are granted beside it
  task automatic case_walk_alternation();
    int lookups_before = walk_lookup_grants;
    int others_before = step_other_grants;
    int steps_before = step_cycles;
    directed_knobs(10);
    quiesce();
    max_ok_percent = 100;
    coherent_percent = 50;
    walk_on = 1'b1;
    step_percent = 50;
    saturate = 1'b1;
    repeat (2000) run_cycle();
    check(
        walk_lookup_grants > lookups_before && step_other_grants > others_before &&
              step_cycles > steps_before,
        $sformatf(
        "walk: %0d lookups granted while walking, %0d other grants in step cycles, %0d steps",
        walk_lookup_grants - lookups_before,
        step_other_grants - others_before,
        step_cycles - steps_before
        ));
    saturate = 1'b0;
    filter_quiet_knobs();
    drain_queues();
    directed_end();
  endtask

  // replay: the start walk's victims go without a record, then an eviction record lets only
  // its own victim through
  task automatic case_replay_evict();
    int first;
    int unsigned tag;
    int replay_before;
    directed_knobs(10);
    quiesce();
    max_ok_percent = 100;
    evict_picks.delete();
    gate_manual = 1'b1;
    gate_valid  = 1'b0;
    repeat (3) push_victim(NONE, 1'b0);
    replay_before = evict_replay_grants;
    replay_on = 1'b1;
    repeat (12) run_cycle();
    check(evict_picks.size() == 3 && evict_replay_grants == replay_before,
          "replay start: victims evicted without a record");

    // any record ends the start walk
    gate_valid  = 1'b1;
    gate_opcode = OP_RD;
    gate_host   = 0;
    gate_line   = {4'($urandom), 32'($urandom)};
    gate_used   = 1'b0;
    run_cycle();
    first = evict_picks.size();
    push_victim_line(NONE, {4'($urandom), 32'($urandom)}, 1'b0);
    push(0, OP_RD, {4'($urandom), 32'($urandom)}, tag);
    gate_opcode = OP_EVICT;
    gate_line   = victims[0].line;
    gate_lost   = 1'b1;
    repeat (20) run_cycle();
    check(evict_picks.size() == first && !picked_at.exists(tag),
          "replay: a grant against an eviction record of another kind");
    gate_lost = 1'b0;
    repeat (4) run_cycle();
    check(evict_picks.size() == first + 1 && gate_used && !picked_at.exists(tag),
          "replay: the named victim was not granted, or a host was");
    gate_used   = 1'b0;
    gate_opcode = OP_RD;
    gate_line   = host_queue[0][0].line;
    repeat (4) run_cycle();
    check(picked_at.exists(tag) && gate_used, "replay: the host record after an eviction");
    gate_valid  = 1'b0;
    gate_manual = 1'b0;
    replay_on   = 1'b0;
    directed_end();
  endtask

  // the capture walk starts after the last pre-cut commit, its evictions are not logged, and
  // post-cut heads wait for it
  task automatic case_capture_walk();
    int unsigned pre_tags[3];
    int unsigned post_tag;
    int pulses_before = walk_pulses;
    int first;
    directed_knobs(10);
    quiesce();
    max_ok_percent = 0;
    evict_picks.delete();
    evict_pick_logged.delete();
    walk_victims_min = 2;
    push_coherent(0, OP_RDS, {4'($urandom), 32'($urandom)}, pre_tags[0]);
    push_coherent(1, OP_WR, {4'($urandom), 32'($urandom)}, pre_tags[1]);
    push(1, OP_RD, {4'($urandom), 32'($urandom)}, pre_tags[2]);
    run_cycle();
    start_capture(1'b0, 0);
    max_ok_percent = 100;
    run_cycle();
    push(2 % NUM_HOSTS, OP_RD, {4'($urandom), 32'($urandom)}, post_tag, 1'b1);
    wait_capture_walk();
    repeat (10) run_cycle();
    check(walk_pulses == pulses_before + 1, "capture walk: not started once");
    foreach (pre_tags[k]) begin
      check(picked_at.exists(pre_tags[k]) && picked_at[pre_tags[k]] < capture_walk_pulse_at,
            "capture walk: a pre-cut request granted after the walk started");
      check(picked_at.exists(pre_tags[k]) && !logged_of[pre_tags[k]],
            "capture walk: a pre-cut request was logged");
    end
    check(picked_at.exists(post_tag
          ) && picked_at[post_tag] > capture_walk_done_at && logged_of[post_tag], $sformatf(
          "capture walk: post-cut request granted at %0d, walk done at %0d",
          picked_at.exists(
              post_tag
          ) ? picked_at[post_tag] : -1,
          capture_walk_done_at
          ));
    check(evict_picks.size() >= walk_victims_min, "capture walk: its victims were not evicted");
    foreach (evict_picks[k]) begin
      check(!evict_pick_logged[k] && evict_picks[k] < capture_walk_done_at,
            "capture walk: an eviction of the walk was logged");
    end
    walk_victims_min = 0;
    first = evict_picks.size();
    push_victim(NONE, 1'b1);
    repeat (10) run_cycle();
    check(evict_picks.size() == first + 1 && evict_pick_logged[first],
          "capture walk: an eviction after the walk was not logged");
    directed_end();
  endtask

  initial begin
    model = new(NUM_HOSTS, COHERENT);
    rst_n = 1'b0;
    light_host = -1;
    light_percent = 0;
    heavy_host = -1;
    held_host = -1;
    light_arrivals = 0;
    tier_passes = 0;
    tier_misses = 0;
    heavy_passes = 0;
    owed_grants = 0;
    owed_pauses = 0;
    owed_paused_seen = 1'b0;
    gate_manual = 1'b0;
    walk_victims_min = 0;
    walk_lookup_grants = 0;
    step_other_grants = 0;
    evict_grants = 0;
    evict_logged_grants = 0;
    evict_replay_grants = 0;
    slot_holds = 0;
    step_cycles = 0;
    walk_pulses = 0;
    gate_lost = 1'b0;
    measuring = 1'b0;
    gate_valid = 1'b0;
    gate_used = 1'b0;
    gate_host = 0;
    gate_opcode = OP_RD;
    gate_line = '0;
    worst_wait = 0;
    first_class_grants = 0;
    log_grants = 0;
    replay_grants = 0;
    strict_grants = 0;
    logged_grants = 0;
    rule_waits = 0;
    worst_head_wait = 0;
    next_tag = 0;
    foreach (head_waits[h]) head_waits[h] = 0;
    time_base = {16'($urandom), 32'($urandom)};
    foreach (last_arrival[h]) last_arrival[h] = time_base;
    cut = time_base;
    limit_history = '{default: 0};
    new_line_sets();
    random_knobs(1'b0);
    apply_reset(4);

    // live traffic
    repeat (RANDOM_PHASES) begin
      random_knobs(1'b0);
      repeat (PHASE_CYCLES) run_cycle();
    end

    // reset under traffic, then traffic from the first cycle after it
    apply_reset(3);
    repeat (PHASE_CYCLES) run_cycle();

    // replay gate
    repeat (REPLAY_PHASES) replay_phase();

    // first class everywhere
    random_knobs(1'b0);
    min_ok_percent = 95;
    entry_ok_percent = 95;
    max_ok_percent = 100;
    hazard_percent = 100;
    hold_percent = 0;
    saturate = 1'b1;
    log_arrive_percent = 100;
    urgent_percent = 95;
    repeat (5 * PHASE_CYCLES) run_cycle();

    // capture under random traffic, part of it across the wrap of the time base
    repeat (CAPTURE_PHASES / 2) capture_phase();
    jump_time(time_of(64'd0 - 64'd2000));
    repeat (CAPTURE_PHASES / 2) capture_phase();

    // directed capture cases
    case_consecutive_picks();
    case_same_cycle_heads();
    case_write_then_read();
    case_hold_young();
    case_hold_young_pair();
    case_drain(1'b0);
    case_drain(1'b1);
    case_late_precut();
    case_stop_pick();
    case_collisions();

    // eviction requester, victim slots, walk and capture walk
    if (COHERENT) begin
      case_evict_pace();
      case_evict_entry_limit();
      case_evict_capture_rule();
      case_slot_hold();
      case_walk_alternation();
      case_replay_evict();
      case_capture_walk();
    end

    // weighted shares
    case_owed_round();
    case_owed_satisfied_first();
    fairness(1'b0, 0, FAIRNESS_CYCLES);
    fairness(1'b0, FAIRNESS_NOISE, FAIRNESS_CYCLES);
    fairness(1'b1, 0, FAIRNESS_CYCLES / 5);

    $display("grants: %0d first class, %0d log, %0d replay; longest first-class wait %0d picks",
             first_class_grants, log_grants, replay_grants, worst_wait);
    $display("capture: %0d strict and %0d logged grants, %0d head cycles held, longest wait %0d",
             strict_grants, logged_grants, rule_waits, worst_head_wait);
    check(first_class_grants > 0 && log_grants > 0 && replay_grants > 0,
          "every kind of grant was made");
    check(strict_grants > 0 && logged_grants > 0, "capture grants were made");
    $display("filter: %0d evictions, %0d logged, %0d replayed; %0d held, %0d steps, %0d walks",
             evict_grants, evict_logged_grants, evict_replay_grants, slot_holds, step_cycles,
             walk_pulses);
    if (COHERENT) begin
      check(
          evict_grants > 0 && evict_logged_grants > 0 && evict_replay_grants > 0 &&
                slot_holds > 0 && step_cycles > 0 && walk_pulses > 0,
          "every filter case was reached");
    end else begin
      check(evict_grants == 0 && walk_pulses == 0, "an eviction or a walk without the filter");
    end
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "arbiter testbench failed");
    $finish;
  end

endmodule
