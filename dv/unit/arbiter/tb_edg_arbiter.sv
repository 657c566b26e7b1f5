module tb_edg_arbiter;
  import edg_pkg::*;
  import edg_arbiter_model_pkg::*;

  parameter int unsigned NUM_HOSTS = 8;
  parameter int unsigned TRACKERS = 192;

  localparam int REQUESTERS = NUM_HOSTS + 1;
  localparam int LOG_ID = NUM_HOSTS;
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
  queue_head_t            [     NUM_HOSTS-1:0]               ingress_arbiter_head;
  logic                   [     NUM_HOSTS-1:0]               arbiter_ingress_pop;
  logic                   [     NUM_HOSTS-1:0]               qos_arbiter_min_ok;
  logic                   [     NUM_HOSTS-1:0]               qos_arbiter_max_ok;
  logic                   [     NUM_HOSTS-1:0]               tracker_arbiter_entry_ok;
  logic                                                      tracker_arbiter_log_entry_ok;
  logic                   [  TRACKER_ID_W-1:0]               tracker_arbiter_free_entry;
  logic                                                      hazard_arbiter_ready;
  logic                   [               1:0]               tracker_arbiter_second_done;
  logic                   [     NUM_HOSTS-1:0][WEIGHT_W-1:0] regs_arbiter_weight;
  logic                   [      WEIGHT_W-1:0]               regs_arbiter_log_weight;
  logic                   [    INFLIGHT_W-1:0]               regs_arbiter_inflight_limit;
  logic                                                      log_arbiter_request;
  logic                                                      log_arbiter_urgent;
  logic                                                      log_arbiter_hold;
  header_t                                                   log_arbiter_header;
  logic                                                      arbiter_log_grant;
  logic                                                      replay_arbiter_active;
  logic                                                      replay_arbiter_valid;
  logic                   [     HOST_ID_W-1:0]               replay_arbiter_host;
  opcode_e                                                   replay_arbiter_opcode;
  logic                   [   POOL_LINE_W-1:0]               replay_arbiter_line;
  logic                                                      arbiter_replay_grant;
  logic                                                      arbiter_tracker_alloc;
  logic                   [REQUESTER_ID_W-1:0]               arbiter_tracker_alloc_requester;
  grant_t                                                    arbiter_grant;
  logic                   [        TIME_W-1:0]               regs_arbiter_time;
  trace_channel_command_t                                    trace_arbiter_command;
  complete_t              [               1:0]               tracker_arbiter_complete;
  logic                   [         SEQ_W-1:0]               arbiter_log_next_seq;

  edg_arbiter #(
      .NUM_HOSTS(NUM_HOSTS),
      .TRACKERS (TRACKERS)
  ) dut (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .ingress_arbiter_head_i           (ingress_arbiter_head),
      .arbiter_ingress_pop_o            (arbiter_ingress_pop),
      .qos_arbiter_min_ok_i             (qos_arbiter_min_ok),
      .qos_arbiter_max_ok_i             (qos_arbiter_max_ok),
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
      .arbiter_grant_o                  (arbiter_grant)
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
  int unsigned weight[REQUESTERS];
  int unsigned inflight_limit;
  int latency_min;
  int latency_max;
  line_mode_t line_mode;

  // traffic state
  header_t host_queue[NUM_HOSTS][$];
  header_t log_queue[$];
  bit gate_valid;
  int unsigned gate_host;
  opcode_e gate_opcode;
  logic [POOL_LINE_W-1:0] gate_line;
  bit gate_used;
  longint unsigned time_base;
  longint unsigned last_arrival[NUM_HOSTS];
  logic [POOL_LINE_W-1:0] few_lines[FEW_LINES];
  logic [POOL_LINE_W-1:0] collide_lines[FEW_LINES];
  int unsigned next_tag;

  // tracker entries, handed out and completed as the tracker would
  bit entry_busy[TRACKERS];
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
    header.opcode  = opcode_e'($urandom_range(2));
    header.tag     = TAG_W'($urandom);
    header.line    = random_line();
    header.arrival = {16'($urandom), 32'($urandom)};
    header.slot    = DATA_SLOT_W'($urandom);
    header.epoch   = 1'($urandom);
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
    case (kind)
      27: gate_opcode = opcode_e'((int'(header.opcode) + 1) % 3);
      28: gate_line = header.line ^ (POOL_LINE_W'(1) << $urandom_range(POOL_LINE_W - 1));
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
    if (rule_previous) begin
      foreach (entry_busy[e]) begin
        if (entry_busy[e] && entry_host[e] && entry_line[e] == header.line) begin
          check(1'b0, $sformatf(
                "host %0d granted line %h while entry %0d holds it", h, header.line, e));
        end
      end
      check(host_pick_previous != h, $sformatf(
            "host %0d granted in consecutive cycles under the capture rule", h));
    end
    if (hold_previous) begin
      check(age >= HOLD_AGE, $sformatf("host %0d granted a head of age %0d", h, age));
    end
    // a pick in the cycle of the start was made before it
    if (capturing && !start_next) begin
      foreach (entry_busy[e]) begin
        if (entry_busy[e] && entry_old[e]) begin
          check(1'b0, $sformatf(
                "host %0d granted before entry %0d of before the start completed", h, e));
        end
      end
      if (!earlier(longint'(header.arrival), cut)) begin
        check(!precut_queued(), $sformatf(
              "post-cut request of host %0d granted while a pre-cut request waits", h));
      end
    end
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
    int reported[2];

    @(negedge clk);
    if (release_pending) rst_n = 1'b1;
    release_pending = 1'b0;
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "cycle watchdog expired");

    // replay gate
    if (gate_used || !gate_valid || chance(3)) new_gate();

    // completions of second-class grants
    done = 0;
    if (outstanding > 0 && chance(done_percent)) done++;
    if (outstanding > int'(done) && chance(done_percent)) done++;
    tracker_arbiter_second_done = {done == 2, done != 0};
    if (done == 1 && chance(50)) tracker_arbiter_second_done = 2'b10;

    // completions at memory, at most two, on either port
    tracker_arbiter_complete = '0;
    reported = '{NONE, NONE};
    begin
      int port = $urandom_range(1);
      int start = $urandom_range(TRACKERS - 1);
      for (int n = 0; n < int'(TRACKERS) && rst_n; n++) begin
        int e = (start + n) % int'(TRACKERS);
        if (entry_busy[e] && entry_done_at[e] <= cycle_count && reported[port] == NONE) begin
          reported[port] = e;
          tracker_arbiter_complete[port].valid = 1'b1;
          tracker_arbiter_complete[port].entry = TRACKER_ID_W'(e);
          port = 1 - port;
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
      qos_arbiter_max_ok[h] = chance(max_ok_percent);
      qos_arbiter_min_ok[h] = chance(min_ok_percent);
      tracker_arbiter_entry_ok[h] = chance(entry_ok_percent);
      regs_arbiter_weight[h] = WEIGHT_W'(weight[h]);
    end
    tracker_arbiter_log_entry_ok = chance(entry_ok_percent);
    if (entry_found == NONE) begin
      tracker_arbiter_entry_ok = '0;
      tracker_arbiter_log_entry_ok = 1'b0;
    end
    hazard_arbiter_ready = chance(hazard_percent);
    regs_arbiter_log_weight = WEIGHT_W'(weight[LOG_ID]);
    regs_arbiter_inflight_limit = INFLIGHT_W'(inflight_limit);
    log_arbiter_request = log_queue.size() != 0;
    log_arbiter_header = (log_queue.size() != 0) ? log_queue[0] : random_header();
    log_arbiter_urgent = chance(urgent_percent);
    log_arbiter_hold = chance(hold_percent);
    replay_arbiter_active = replay_on || ((replay_percent != 0) && chance(replay_percent));
    replay_arbiter_valid = gate_valid && chance(90);
    replay_arbiter_host = HOST_ID_W'(gate_host);
    replay_arbiter_opcode = gate_opcode;
    replay_arbiter_line = gate_line;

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
      in.head_line[r] = 0;
      in.head_arrival[r] = 0;
      in.min_ok[r] = 0;
      in.max_ok[r] = 0;
      in.entry_ok[r] = 0;
      in.weight[r] = (r < REQUESTERS) ? weight[r] : 0;
    end
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      in.head_valid[h] = ingress_arbiter_head[h].valid;
      in.head_more[h] = ingress_arbiter_head[h].more;
      in.head_opcode[h] = int'(ingress_arbiter_head[h].header.opcode);
      in.head_line[h] = longint'(ingress_arbiter_head[h].header.line);
      in.head_arrival[h] = longint'(ingress_arbiter_head[h].header.arrival);
      in.min_ok[h] = qos_arbiter_min_ok[h];
      in.max_ok[h] = qos_arbiter_max_ok[h];
      in.entry_ok[h] = tracker_arbiter_entry_ok[h];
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
    in.time_now = time_base;
    in.capturing = capturing;
    in.start = start_next;
    in.stop = stop_next;
    in.hold_young = hold_young;
    in.cut = cut;
    for (int k = 0; k < 2; k++) begin
      in.complete_valid[k] = reported[k] != NONE;
      in.complete_entry[k] = (reported[k] != NONE) ? reported[k] : 0;
    end
    in.free_entry = entry;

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

    // second-class lines in flight never rise above the limit
    if (arbiter_grant.valid && !arbiter_grant.first_class) begin
      outstanding++;
      check(outstanding <= int'(limit_history[1]), $sformatf(
            "%0d second-class lines in flight, limit %0d", outstanding, limit_history[1]));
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
    replay_pick = model.replay_active_previous && picked != NONE && picked != LOG_ID;
    check(arbiter_replay_grant == replay_pick, "replay grant");
    // every post-cut host commit of a running capture is logged, and nothing else is
    logged_spec_valid = 1'b0;
    if (dut_picked >= 0 && dut_picked != LOG_ID) begin
      check_rules(dut_picked, host_queue[dut_picked][0], entry);
      logged_spec_valid = 1'b1;
      logged_spec = capturing && !stop_next && capture_started &&
          !earlier(longint'(host_queue[dut_picked][0].arrival), cut);
      logged_what = $sformatf(
          "host %0d arrival %h, cut %h, capturing %0b, started %0b",
          dut_picked,
          host_queue[dut_picked][0].arrival,
          cut,
          capturing,
          capture_started
      );
    end

    // first-class wait bound, counted on the design's picks
    for (int r = 0; r < REQUESTERS; r++) begin
      if (rst_n && model.candidate(in, r) && model.first_class[r] && dut_picked != r) begin
        if (dut_picked != NONE) wait_picks[r]++;
        if (wait_picks[r] > worst_wait) worst_wait = wait_picks[r];
        check(wait_picks[r] <= int'(NUM_HOSTS), $sformatf(
              "first-class requester %0d passed over %0d times", r, wait_picks[r]));
      end else begin
        wait_picks[r] = 0;
      end
    end

    // a head waits only while something holds it back, never for ever
    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      if (host_queue[h].size() == 0 || dut_picked == h) head_waits[h] = 0;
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
      expected_grant.header = (picked == LOG_ID) ? log_queue[0] : host_queue[picked][0];
      expected_grant.seq = (picked == LOG_ID) ? '0 : SEQ_W'(seq_count);
      expected_grant.first_class = is_first;
      expected_grant.entry = TRACKER_ID_W'(entry);
      expected_grant.strict = (picked != LOG_ID) && model.strict_next;
      expected_grant.logged = (picked != LOG_ID) && model.logged_next && !stop_next;
    end

    if (rst_n) model.commit(in, picked, is_first);

    // entries reported complete, then the entry of this pick
    for (int k = 0; k < 2; k++) begin
      if (reported[k] != NONE) begin
        entry_busy[reported[k]] = 1'b0;
        entry_old[reported[k]] = 1'b0;
        entry_free_at[reported[k]] = cycle_count + REUSE_DELAY;
        if (entry_host[reported[k]]) reported_at[entry_tag[reported[k]]] = cycle_count;
      end
    end
    if (picked != NONE && rst_n) begin
      entry_busy[entry] = 1'b1;
      entry_host[entry] = picked != LOG_ID;
      entry_old[entry] = (picked != LOG_ID) && start_next;
      entry_line[entry] = expected_grant.header.line;
      entry_tag[entry] = int'(expected_grant.header.tag);
      entry_done_at[entry] = cycle_count + $urandom_range(latency_max, latency_min);
      if (picked != LOG_ID) begin
        picked_at[expected_grant.header.tag] = cycle_count;
        picked_time[expected_grant.header.tag] = time_base;
        logged_of[expected_grant.header.tag] = expected_grant.logged;
        strict_of[expected_grant.header.tag] = expected_grant.strict;
        entry_of[expected_grant.header.tag] = entry;
        if (expected_grant.strict) strict_grants++;
        if (expected_grant.logged) logged_grants++;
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
    if (start_next) capture_started = 1'b1;
    if (stop_next) capture_started = 1'b0;
    if (start_next && late_edges) capturing = 1'b1;
    if (stop_next && late_edges) capturing = 1'b0;
    start_next = 1'b0;
    stop_next  = 1'b0;

    // traffic bookkeeping
    if (picked == LOG_ID) begin
      void'(log_queue.pop_front());
      log_grants++;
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
      if (saturate) begin
        while (host_queue[h].size() < QUEUE_DEPTH) host_queue[h].push_back(new_request(h));
      end else if (host_queue[h].size() < QUEUE_DEPTH && chance(arrive_percent)) begin
        host_queue[h].push_back(new_request(h));
      end
    end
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
      entry_free_at[e] = 0;
    end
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
  endtask

  // no host grant until every host command has completed, as a replay start needs
  task automatic quiesce();
    int n = 0;
    max_ok_percent = 0;
    while (host_busy_in_flight() && n < DRAIN_LIMIT) begin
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
      if (r == LOG_ID && !with_log) continue;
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
    repeat (20) run_cycle();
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

  initial begin
    model = new(NUM_HOSTS);
    rst_n = 1'b0;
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

    // weighted shares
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
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "arbiter testbench failed");
    $finish;
  end

endmodule
