module edg_replay_bench
  import edg_pkg::*;
  import edg_replay_model_pkg::*;
#(
    parameter int unsigned NUM_HOSTS    = 8,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CHANNEL      = 0,
    parameter int unsigned SOAK_REPLAYS = 40
) (
    input  logic        clk,
    output bit          finished,
    output int unsigned failures
);

  localparam int K = $clog2(NUM_CHANNELS);
  localparam int HOSTS = NUM_HOSTS;
  localparam int QUEUE_DEPTH = HEADER_DEPTH;
  localparam int REPLAY_CYCLES = 40000;
  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int DRAIN_CYCLES = 2000;
  localparam int FAILURES_SHOWN = 30;
  localparam int NOWHERE = -1;

  typedef enum {
    HOSTS_RANDOM,
    HOSTS_SINGLE,
    HOSTS_ALTERNATE,
    HOSTS_RUNS
  } host_pattern_e;

  // design under test
  logic                                    rst_n;
  replay_command_t                         command;
  logic                  [    COUNT_W-1:0] length;
  logic                  [  TIMEOUT_W-1:0] timeout;
  replay_channel_state_t                   state;
  log_line_t                               log_line;
  logic                                    log_pop;
  logic                                    log_done;
  queue_head_t           [  NUM_HOSTS-1:0] heads;
  logic                  [  NUM_HOSTS-1:0] fatal;
  logic                  [  NUM_HOSTS-1:0] host_active;
  logic                                    gate_active;
  logic                                    gate_valid;
  logic                  [  HOST_ID_W-1:0] gate_host;
  opcode_e                                 gate_opcode;
  logic                  [POOL_LINE_W-1:0] gate_line;
  logic                                    gate_lost;
  // the arbiter lets evictions pass without a record until the first record is presented,
  // while the start walk runs
  logic                                    gate_walk;
  bit                                      gate_walk_q;
  logic                                    grant;
  victim_offer_t                           offer;
  walk_done_t                              walk_done;

  edg_replay_sequencer #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CHANNEL     (CHANNEL)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .replay_sequencer_command_i(command),
      .regs_replay_length_i      (length),
      .regs_replay_timeout_i     (timeout),
      .replay_control_state_o    (state),
      .log_replay_line_i         (log_line),
      .replay_log_pop_o          (log_pop),
      .replay_log_done_o         (log_done),
      .ingress_replay_head_i     (heads),
      .ingress_replay_fatal_i    (fatal),
      .ingress_replay_active_i   (host_active),
      .filter_replay_evict_i     (offer),
      .filter_replay_walk_done_i (walk_done),
      .replay_arbiter_active_o   (gate_active),
      .replay_arbiter_valid_o    (gate_valid),
      .replay_arbiter_host_o     (gate_host),
      .replay_arbiter_opcode_o   (gate_opcode),
      .replay_arbiter_line_o     (gate_line),
      .replay_arbiter_lost_o     (gate_lost),
      .arbiter_replay_grant_i    (grant)
  );

  replay_model model;
  int cycle_count = 0;
  int outcomes[string];
  int unsigned bench_failures = 0;

  function automatic void fail(string what);
    bench_failures++;
    if (bench_failures <= FAILURES_SHOWN)
      $display("FAIL channel %0d at cycle %0d: %s", CHANNEL, cycle_count, what);
  endfunction

  // knobs of the running replay, in percent per cycle
  int arrive_percent;
  int line_delay_percent;
  int line_delay_max;
  int allow_percent;
  int blocked_host;
  int release_delay;
  int abort_after;
  int abort_after_presented;
  int first_line_wait;
  int reset_after;
  int fatal_after[MODEL_HOSTS];
  bit inactive[MODEL_HOSTS];
  int eviction_percent;
  int victim_percent;
  int walk_delay;
  int other_walk_percent;

  // log source
  replay_log log;
  int line_index;
  int line_wait;
  bit log_running;

  // host queues: arrivals, storage behind the head, head register
  request_t stream[MODEL_HOSTS][$];
  request_t storage[MODEL_HOSTS][$];
  bit head_valid[MODEL_HOSTS];
  request_t head[MODEL_HOSTS];
  bit pushing[MODEL_HOSTS];
  request_t push_request[MODEL_HOSTS];

  // victims still to come, the buffer the offer shows, and a victim whose grant is in F1,
  // which the registered offer still shows for one cycle
  victim_t victims_coming[$];
  victim_t victims[$];
  bit victim_leaving;
  bit keep_victims;
  int walk_victims;
  bit walk_running;
  int walk_end_at;
  bit eviction_walk_q;
  int walk_evictions;

  // arbiter: eligibility registered from the gate, pick one cycle later, the eviction
  // requester at index HOSTS
  bit eligible_q[MODEL_HOSTS];
  bit eviction_eligible_q;
  int first_grant_cycle;
  bit gate_active_q;
  int picked;

  // replay control
  bit active_q;
  bit start_pending;
  int start_cycle;
  int presented_cycle;
  int release_count;
  bit ending;

  function automatic bit queues_empty();
    for (int h = 0; h < HOSTS; h++) begin
      if (head_valid[h] || storage[h].size() != 0 || stream[h].size() != 0) return 0;
    end
    return victims.size() == 0 && victims_coming.size() == 0 && !victim_leaving;
  endfunction

  function automatic void clear_environment();
    for (int h = 0; h < MODEL_HOSTS; h++) begin
      stream[h].delete();
      storage[h].delete();
      head_valid[h] = 0;
      pushing[h] = 0;
      eligible_q[h] = 0;
      fatal_after[h] = NOWHERE;
      inactive[h] = 0;
    end
    gate_active_q = 0;
    picked = NOWHERE;
    log_running = 0;
    victims_coming.delete();
    victims.delete();
    victim_leaving = 0;
    eviction_eligible_q = 0;
    eviction_walk_q = 0;
    gate_walk_q = 0;
    walk_running = 0;
    walk_end_at = 0;
  endfunction

  function automatic void default_knobs();
    arrive_percent = 30;
    line_delay_percent = 20;
    line_delay_max = 6;
    allow_percent = 70;
    blocked_host = NOWHERE;
    release_delay = $urandom_range(5, 0);
    abort_after = NOWHERE;
    abort_after_presented = NOWHERE;
    first_line_wait = 1;
    reset_after = NOWHERE;
    eviction_percent = 0;
    victim_percent = 40;
    keep_victims = 0;
    walk_victims = $urandom_range(3);
    walk_delay = chance(20) ? $urandom_range(60, 1) : $urandom_range(4, 1);
    other_walk_percent = 2;
    for (int h = 0; h < MODEL_HOSTS; h++) begin
      fatal_after[h] = NOWHERE;
      inactive[h] = 0;
    end
  endfunction

  function automatic header_t random_header();
    header_t header;
    header.opcode  = opcode_e'($urandom_range(6));
    header.tag     = TAG_W'($urandom);
    header.line    = {4'($urandom), 32'($urandom)};
    header.arrival = {16'($urandom), 32'($urandom)};
    header.slot    = DATA_SLOT_W'($urandom);
    header.epoch   = 1'($urandom);
    return header;
  endfunction

  // one clock cycle: drive at the falling edge, compare, then move the surroundings on
  task automatic run_cycle();
    cycle_t c;
    int relative;
    int candidates[$];
    bit more[MODEL_HOSTS];
    bit pick_any;

    @(negedge clk);
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "cycle watchdog expired");
    relative = cycle_count - start_cycle;

    // replay control
    command.start = start_pending;
    if (start_pending) begin
      active_q = 1;
      start_cycle = cycle_count;
      relative = 0;
      line_index = 0;
      line_wait = first_line_wait;
      log_running = 1;
      presented_cycle = NOWHERE;
    end
    start_pending = 0;
    if (active_q && abort_after != NOWHERE && relative == abort_after) active_q = 0;
    if (active_q && abort_after_presented != NOWHERE && presented_cycle != NOWHERE &&
        cycle_count - presented_cycle == abort_after_presented) begin
      active_q = 0;
    end
    command.active = active_q;

    // next log line, with gaps while the log read is slow
    log_line.valid = log_running && !command.start && (line_wait == 0) &&
        (line_index < log.line_count());
    log_line.data = log_line.valid ? log.line_bits(line_index) : {16{$urandom}};
    log_line.failed = log_line.valid ? log.line_marked(line_index) : 1'($urandom);

    // end of the replay start walk, and walks of other reasons that must not end the wait
    walk_done = '0;
    if (chance(other_walk_percent)) begin
      walk_done = '{
          valid: 1'b1,
          reason: walk_reason_e'($urandom_range(3, 1)),
          host: 3'($urandom)
      };
    end
    // The walk leaves its own victims in the buffer at the start and ends once they have been
    // evicted, and only then do commits make the victims that the log names.
    if (command.start) begin
      walk_running = 1;
      repeat (walk_victims) begin
        victims.push_back('{line: {4'($urandom), 32'($urandom)}, lost: 1'($urandom)});
      end
    end
    if (walk_running && !command.start && relative >= walk_delay && victims.size() == 0 &&
        !victim_leaving) begin
      walk_done = '{valid: 1'b1, reason: WALK_REPLAY, host: '0};
      walk_running = 0;
      walk_end_at = cycle_count;
    end

    // victims arrive in the buffer, and the offer shows the oldest
    if (!command.start && !walk_running && cycle_count > walk_end_at + 1 &&
        victims_coming.size() != 0 && chance(
            victim_percent
        )) begin
      victims.push_back(victims_coming.pop_front());
    end
    offer = '0;
    offer.line = {4'($urandom), 32'($urandom)};
    offer.lost = 1'($urandom);
    if (victims.size() != 0) begin
      offer.valid = 1'b1;
      offer.line  = POOL_LINE_W'(victims[0].line);
      offer.lost  = victims[0].lost;
    end

    // arrivals and heads
    for (int h = 0; h < HOSTS; h++) begin
      int held = storage[h].size() + int'(head_valid[h]);
      pushing[h] = !command.start && stream[h].size() != 0 && held < QUEUE_DEPTH &&
          chance(arrive_percent);
      if (pushing[h]) push_request[h] = stream[h].pop_front();
      more[h] = head_valid[h] && (storage[h].size() != 0 || pushing[h]);
      heads[h] = '0;
      heads[h].header = random_header();
      heads[h].valid = head_valid[h];
      heads[h].more = more[h];
      heads[h].next_same_line = 1'($urandom);
      if (head_valid[h]) begin
        heads[h].header.opcode = opcode_e'(head[h].opcode);
        heads[h].header.line   = POOL_LINE_W'(head[h].line);
      end
      fatal[h] = (fatal_after[h] != NOWHERE) && (relative >= fatal_after[h]);
      host_active[h] = !inactive[h];
    end

    // pick among the hosts made eligible last cycle
    for (int h = 0; h < HOSTS; h++) begin
      bit held_back = gate_active_q && (h == blocked_host);
      if (eligible_q[h] && !held_back && chance(allow_percent)) candidates.push_back(h);
    end
    if (eviction_eligible_q && chance(allow_percent)) candidates.push_back(HOSTS);
    picked = (candidates.size() != 0) ? candidates[$urandom_range(candidates.size()-1)] : NOWHERE;
    pick_any = (picked != NOWHERE);
    // evictions of the walk's victims are not grants of a record
    grant = gate_active_q && pick_any && !((picked == HOSTS) && eviction_walk_q);
    if ((picked == HOSTS) && eviction_walk_q) walk_evictions++;

    #1;

    // compare
    c.start = command.start;
    c.active = command.active;
    c.length = length;
    c.timeout = timeout;
    c.valid = gate_valid;
    c.host = int'(gate_host);
    c.opcode = int'(gate_opcode);
    c.line = longint'(gate_line);
    c.lost = gate_lost;
    c.grant = grant;
    c.walk_done = walk_done.valid && (walk_done.reason == WALK_REPLAY);
    c.offer_valid = offer.valid;
    c.offer_line = longint'(offer.line);
    c.offer_lost = offer.lost;
    if (grant && first_grant_cycle == NOWHERE) first_grant_cycle = cycle_count;
    for (int h = 0; h < MODEL_HOSTS; h++) begin
      c.head_valid[h] = (h < HOSTS) && head_valid[h];
      c.head_opcode[h] = (h < HOSTS) ? head[h].opcode : 0;
      c.head_line[h] = (h < HOSTS) ? head[h].line : 0;
      c.fatal[h] = (h < HOSTS) && fatal[h];
      c.host_active[h] = (h < HOSTS) && host_active[h];
    end
    c.gate_active = gate_active;
    if (gate_valid && presented_cycle == NOWHERE) presented_cycle = cycle_count;
    c.done = state.done;
    c.log_done = log_done;
    c.diverge = state.diverge;
    c.divergence = state.divergence;
    c.pop = log_pop;
    c.line_valid = log_line.valid;
    c.line_index = line_index;
    if (rst_n) model.step(c, cycle_count);

    // the gate's eligibility, registered like the arbiter's
    for (int h = 0; h < HOSTS; h++) begin
      bit head_ok = head_valid[h] && ((picked != h) || more[h]);
      bit gate_ok = !gate_active || (gate_valid && !pick_any && (int'(gate_host) == h) &&
                                     (int'(gate_opcode) == head[h].opcode) &&
                                     (longint'(gate_line) == head[h].line));
      eligible_q[h] = head_ok && gate_ok;
    end
    gate_walk = gate_active && !gate_valid && (gate_walk_q || !gate_active_q);
    gate_walk_q = gate_walk;
    eviction_walk_q = gate_walk;
    eviction_eligible_q = offer.valid && !victim_leaving && (picked != HOSTS) &&
        (!gate_active || gate_walk ||
         (gate_valid && !pick_any && int'(gate_opcode) == OPCODE_EVICT &&
                          longint'(gate_line) == victims[0].line && gate_lost == victims[0].lost));
    gate_active_q = gate_active;

    // the granted victim leaves the offer one cycle after its pick
    if (victim_leaving) begin
      void'(victims.pop_front());
      victim_leaving = 0;
    end
    if (picked == HOSTS) victim_leaving = 1;

    // log line taken
    if (log_pop) begin
      line_index++;
      line_wait = chance(line_delay_percent) ? $urandom_range(line_delay_max, 1) : 0;
    end else if (line_wait != 0) begin
      line_wait--;
    end

    // head registers: a pop shows the next entry in the next cycle
    for (int h = 0; h < HOSTS; h++) begin
      bit load = !head_valid[h] || (picked == h);
      if (load) begin
        if (storage[h].size() != 0) begin
          head[h] = storage[h].pop_front();
          head_valid[h] = 1;
          if (pushing[h]) storage[h].push_back(push_request[h]);
        end else if (pushing[h]) begin
          head[h] = push_request[h];
          head_valid[h] = 1;
        end else begin
          head_valid[h] = 0;
        end
      end else if (pushing[h]) begin
        storage[h].push_back(push_request[h]);
      end
    end

    // the control ends the replay a little after done or a divergence
    if (active_q && (state.done || state.diverge) && release_count == NOWHERE) begin
      release_count = state.diverge ? $urandom_range(1, 0) : release_delay;
    end
    if (release_count != NOWHERE) begin
      if (release_count == 0) begin
        active_q = 0;
        release_count = NOWHERE;
      end else begin
        release_count--;
      end
    end
  endtask

  // asserted at the falling edge, mid-replay, with the control and the queues reset too
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n   = 1'b0;
    command = '0;
    #1;
    if (gate_active || gate_valid || log_pop || log_done || state.done || state.diverge) begin
      fail("outputs not cleared by the reset");
    end
    active_q = 0;
    start_pending = 0;
    release_count = NOWHERE;
    command = '0;
    clear_environment();
    model.phase = PHASE_IDLE;
    repeat (cycles) run_cycle();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // one replay from its start until the pool is idle again
  task automatic run_replay(int unsigned replay_length, int unsigned replay_timeout);
    int begun = cycle_count;
    bit reset_done = 0;
    length  = COUNT_W'(replay_length);
    timeout = TIMEOUT_W'(replay_timeout);
    model.load(log);
    if (!keep_victims) log.victim_stream(victims_coming);
    first_grant_cycle = NOWHERE;
    start_pending = 1;
    release_count = NOWHERE;
    run_cycle();
    while (active_q || !queues_empty()) begin
      if (!reset_done && reset_after != NOWHERE && cycle_count - start_cycle == reset_after) begin
        apply_reset($urandom_range(4, 1));
        reset_done = 1;
        break;
      end
      if (!active_q && cycle_count - begun > REPLAY_CYCLES + DRAIN_CYCLES) begin
        fail("host queues not drained after the replay");
        break;
      end
      if (cycle_count - begun > REPLAY_CYCLES) begin
        fail("replay did not end");
        active_q = 0;
      end
      run_cycle();
    end
    repeat (4) run_cycle();
    tally();
    for (int h = 0; h < MODEL_HOSTS; h++) begin
      stream[h].delete();
      fatal_after[h] = NOWHERE;
      inactive[h] = 0;
    end
    default_knobs();
    log_running = 0;
  endtask

  function automatic int pattern_host(host_pattern_e pattern, int index, int first, int second,
                                      inout int run_host, inout int run_left);
    case (pattern)
      HOSTS_SINGLE: return first;
      HOSTS_ALTERNATE: return (index % 2 == 0) ? first : second;
      HOSTS_RUNS: begin
        if (run_left == 0) begin
          run_host = $urandom_range(HOSTS - 1);
          run_left = $urandom_range(12, 1);
        end
        run_left--;
        return run_host;
      end
      default: return $urandom_range(HOSTS - 1);
    endcase
  endfunction

  // a log with commits, padding and start records scattered, and a stop unless told otherwise
  function automatic void build_log(int commits, host_pattern_e pattern, int skip_percent,
                                    bit with_stop, int first = 0, int second = 1);
    int run_host = 0;
    int run_left = 0;
    log = new(CHANNEL, K, HOSTS);
    log.add_start();
    for (int i = 0; i < commits; i++) begin
      while (chance(skip_percent)) log.add_skip();
      if (chance(eviction_percent)) log.add_random_eviction();
      else log.add_random_commit(pattern_host(pattern, i, first, second, run_host, run_left));
    end
    if (with_stop) log.add_stop();
    log.add_stale_lines($urandom_range(4, 1));
  endfunction

  // every line holds a commit, and a line of n commits is followed by at most n - 1 lines of
  // padding and start records
  function automatic void build_dense_log(int commits, host_pattern_e pattern, int first = 0,
                                          int second = 1);
    int run_host = 0;
    int run_left = 0;
    int made = 0;
    int in_line;
    log = new(CHANNEL, K, HOSTS);
    log.add_start();
    log.add_random_commit(pattern_host(pattern, made++, first, second, run_host, run_left));
    log.pad_line();
    while (made < commits) begin
      in_line = 0;
      for (int r = 0; r < LINE_RECORDS; r++) begin
        if ((r == 0 || chance(70)) && made < commits) begin
          log.add_random_commit(pattern_host(pattern, made++, first, second, run_host, run_left));
          in_line++;
        end else begin
          log.add_skip();
        end
      end
      if (chance(50)) repeat ($urandom_range(in_line - 1) * LINE_RECORDS) log.add_skip();
    end
    log.add_stop();
    log.add_stale_lines(2);
  endfunction

  function automatic int commit_count();
    int count = 0;
    foreach (log.records[i]) if (log.records[i].kind == KIND_COMMIT) count++;
    return count;
  endfunction

  // position in the log of the n-th commit record
  function automatic int commit_position(int n);
    int count = 0;
    foreach (log.records[i]) begin
      if (log.records[i].kind == KIND_COMMIT) begin
        if (count == n) return i;
        count++;
      end
    end
    return NOWHERE;
  endfunction

  // the host streams end at the stop, so stale records beyond it send nothing
  function automatic void load_streams(int until_position = NOWHERE);
    request_t streams[MODEL_HOSTS][$];
    replay_log used = new(CHANNEL, K, HOSTS);
    int last = (until_position == NOWHERE) ? log.records.size() : until_position;
    foreach (log.records[i]) begin
      if (log.records[i].kind == KIND_STOP) begin
        last = (i < last) ? i : last;
        break;
      end
    end
    for (int i = 0; i < last; i++) used.records.push_back(log.records[i]);
    used.host_streams(streams);
    for (int h = 0; h < HOSTS; h++) stream[h] = streams[h];
  endfunction

  // index in a host's stream of the commit at a log position
  function automatic int stream_index(int position);
    int index = 0;
    for (int i = 0; i < position; i++) begin
      if (log.records[i].kind == KIND_COMMIT && !is_eviction(
              log.records[i]
          ) && log.records[i].host == log.records[position].host) begin
        index++;
      end
    end
    return index;
  endfunction

  function automatic void tally();
    string name = "none";
    if (model.outcome_done) name = "done";
    else if (model.outcome_cause == CAUSE_MISMATCH) name = "mismatch";
    else if (model.outcome_cause == CAUSE_TIMEOUT) name = "timeout";
    else if (model.outcome_cause == CAUSE_GAP) name = "gap";
    else if (model.outcome_cause == CAUSE_HOST) name = "host";
    else if (model.outcome_cause == CAUSE_LOG_ERROR) name = "log error";
    if (!outcomes.exists(name)) outcomes[name] = 0;
    outcomes[name]++;
  endfunction

  function automatic int first_of_host(int host);
    foreach (log.records[i]) begin
      if (log.records[i].kind == KIND_COMMIT && !is_eviction(
              log.records[i]
          ) && log.records[i].host == host) begin
        return i;
      end
    end
    return NOWHERE;
  endfunction

  // index among the victims of the eviction record at a log position
  function automatic int victim_index(int position);
    int index = 0;
    for (int i = 0; i < position; i++) if (is_eviction(log.records[i])) index++;
    return index;
  endfunction

  // position of the n-th eviction record
  function automatic int eviction_position(int n);
    int count = 0;
    foreach (log.records[i]) begin
      if (is_eviction(log.records[i])) begin
        if (count == n) return i;
        count++;
      end
    end
    return NOWHERE;
  endfunction

  function automatic void expect_done(string name, int grants);
    if (!model.outcome_done || model.outcome_cause != CAUSE_NONE) begin
      fail($sformatf("%s: not done (cause %0d)", name, model.outcome_cause));
    end
    if (model.outcome_grants != grants) begin
      fail($sformatf("%s: %0d records granted, expected %0d", name, model.outcome_grants, grants));
    end
  endfunction

  function automatic void expect_divergence(string name, int cause, int position);
    if (model.outcome_cause != cause || model.outcome_record != position) begin
      fail($sformatf(
           "%s: divergence cause %0d at record %0d, expected cause %0d at record %0d",
           name,
           model.outcome_cause,
           model.outcome_record,
           cause,
           position
           ));
    end
    if (model.outcome_done) fail($sformatf("%s: done after a divergence", name));
  endfunction

  function automatic void expect_nothing(string name);
    if (model.outcome_done || model.outcome_cause != CAUSE_NONE) begin
      fail($sformatf(
           "%s: done %0b or divergence %0d after an end without either",
           name,
           model.outcome_done,
           model.outcome_cause
           ));
    end
  endfunction

  // cases
  task automatic matching_run(string name, int commits, host_pattern_e pattern, int first,
                              int second);
    default_knobs();
    build_log(commits, pattern, 10, 1, first, second);
    load_streams();
    run_replay(commits, 0);
    expect_done(name, commits);
  endtask

  task automatic throughput(string name, int commits, host_pattern_e pattern);
    default_knobs();
    arrive_percent = 100;
    line_delay_percent = 0;
    allow_percent = 100;
    build_dense_log(commits, pattern, 0, HOSTS - 1);
    load_streams();
    run_replay(commits, 0);
    expect_done(name, commits);
    if (!model.half_rate()) fail($sformatf("%s: grants not every second cycle", name));
  endtask

  task automatic length_short();
    default_knobs();
    build_log(40, HOSTS_RANDOM, 10, 1);
    load_streams();
    run_replay(25, 0);
    expect_done("length below the log", 25);
  endtask

  task automatic stop_first();
    default_knobs();
    build_log(30, HOSTS_RUNS, 10, 1);
    load_streams();
    run_replay(1000, 0);
    expect_done("stop before the length", 30);
  endtask

  task automatic length_zero();
    default_knobs();
    build_log(10, HOSTS_RANDOM, 10, 1);
    load_streams();
    run_replay(0, 0);
    expect_done("length zero", 0);
  endtask

  task automatic empty_log();
    default_knobs();
    log = new(CHANNEL, K, HOSTS);
    log.add_start();
    log.add_stop();
    log.add_stale_lines(3);
    load_streams();
    run_replay(5, 0);
    expect_done("stop as the first record", 0);
  endtask

  task automatic mismatch(string name, bit opcode_differs);
    int position;
    int host;
    int index;
    default_knobs();
    build_log(60, HOSTS_RUNS, 10, 1);
    load_streams();
    position = commit_position($urandom_range(50, 10));
    host = log.records[position].host;
    index = stream_index(position);
    if (opcode_differs) begin
      stream[host][index].opcode = (stream[host][index].opcode + 1) % 3;
    end else begin
      stream[host][index].line = stream[host][index].line ^
          (64'd1 << $urandom_range(POOL_LINE_BITS - K - 1));
    end
    run_replay(60, 0);
    expect_divergence(name, CAUSE_MISMATCH, position);
  endtask

  task automatic timeout_absent();
    int position;
    int host;
    default_knobs();
    build_log(40, HOSTS_RANDOM, 10, 1);
    load_streams();
    position = commit_position($urandom_range(30, 5));
    host = log.records[position].host;
    while (stream[host].size() > stream_index(position)) void'(stream[host].pop_back());
    run_replay(40, 37);
    expect_divergence("timeout, no head", CAUSE_TIMEOUT, position);
  endtask

  task automatic timeout_held(int unsigned limit);
    int position;
    default_knobs();
    build_log(30, HOSTS_RANDOM, 10, 1);
    load_streams();
    // a host whose first record is not the first, held back by the arbiter from then on
    position = first_of_host(log.records[commit_position($urandom_range(20, 3))].host);
    blocked_host = log.records[position].host;
    // a limit of one cycle is reached by every record before its grant can come
    if (limit == 1) position = commit_position(0);
    run_replay(30, limit);
    expect_divergence($sformatf("timeout %0d, head waiting", limit), CAUSE_TIMEOUT, position);
  endtask

  task automatic gap(int kind);
    int position;
    int cut;
    default_knobs();
    log = new(CHANNEL, K, HOSTS);
    log.add_start();
    cut = $urandom_range(30, 0);
    for (int i = 0; i < 40; i++) begin
      if (i == cut) begin
        position = log.records.size();
        if (kind == KIND_GAP) log.add_gap($urandom_range(1000, 1));
        else log.add_bad(kind);
      end
      if (chance(10)) log.add_skip();
      log.add_random_commit($urandom_range(HOSTS - 1));
    end
    log.add_stop();
    log.add_stale_lines(2);
    load_streams(position);
    run_replay(40, 0);
    expect_divergence($sformatf("record of type %0d", kind), CAUSE_GAP, position);
  endtask

  task automatic host_down(bit fatal_host);
    int host;
    int position;
    default_knobs();
    build_log(40, HOSTS_RANDOM, 10, 1);
    load_streams();
    host = log.records[commit_position($urandom_range(30, 5))].host;
    position = first_of_host(host);
    if (fatal_host) fatal_after[host] = 1;
    else inactive[host] = 1;
    run_replay(40, 0);
    expect_divergence(fatal_host ? "fatal host" : "inactive host", CAUSE_HOST, position);
  endtask

  // the host's head matches and the arbiter grants at once, so the grant races the raise, and
  // that grant would also be the last one of the length
  task automatic host_fatal_race();
    int host;
    int position;
    int count = 0;
    default_knobs();
    allow_percent  = 100;
    arrive_percent = 100;
    build_log(40, HOSTS_ALTERNATE, 0, 1, 0, HOSTS - 1);
    load_streams();
    host = log.records[commit_position(1)].host;
    position = first_of_host(host);
    for (int i = 0; i <= position; i++) if (log.records[i].kind == KIND_COMMIT) count++;
    fatal_after[host] = 0;
    run_replay(count, 0);
    expect_divergence("fatal host, head matching", CAUSE_HOST, position);
  endtask

  // two conditions in the first cycle of the first record: the lower cause is reported
  task automatic causes_together(int first_cause, int second_cause);
    int position;
    int host;
    default_knobs();
    arrive_percent  = 100;
    first_line_wait = 12;
    build_log(20, HOSTS_RANDOM, 0, 1);
    load_streams();
    position = commit_position(0);
    host = log.records[position].host;
    if (first_cause == CAUSE_MISMATCH) stream[host][0].opcode = (stream[host][0].opcode + 2) % 3;
    if (second_cause == CAUSE_HOST) fatal_after[host] = 0;
    run_replay(20, (first_cause == CAUSE_TIMEOUT || second_cause == CAUSE_TIMEOUT) ? 1 : 0);
    expect_divergence($sformatf("causes %0d and %0d together", first_cause, second_cause),
                      first_cause, position);
  endtask

  // the replay ends in the cycle of a raise, or the one before, so no divergence shows
  task automatic abort_at_raise(int delay);
    default_knobs();
    arrive_percent = 100;
    build_log(20, HOSTS_RANDOM, 0, 1);
    load_streams();
    abort_after_presented = delay;
    run_replay(20, 1);
    expect_nothing($sformatf("abort %0d cycles after the first record", delay));
  endtask

  task automatic abort_replay();
    default_knobs();
    build_log(80, HOSTS_RANDOM, 10, 1);
    load_streams();
    abort_after = $urandom_range(120, 20);
    run_replay(80, 0);
    expect_nothing("abort");
  endtask

  task automatic reset_replay();
    default_knobs();
    build_log(80, HOSTS_RUNS, 10, 1);
    load_streams();
    reset_after = $urandom_range(120, 10);
    run_replay(80, 0);
  endtask

  // a marked line after some commits, holding records of the given type
  function automatic int build_marked_log(int leading, int after, int kind, bit stop_first = 0,
                                          int empty_lines = 0);
    int line;
    log = new(CHANNEL, K, HOSTS);
    log.add_start();
    for (int i = 0; i < leading; i++) begin
      if (chance(10)) log.add_skip();
      log.add_random_commit($urandom_range(HOSTS - 1));
    end
    if (stop_first) log.add_stop();
    log.pad_line();
    repeat (empty_lines * LINE_RECORDS) log.add_skip();
    line = log.add_marked_line(kind);
    for (int i = 0; i < after; i++) log.add_random_commit($urandom_range(HOSTS - 1));
    log.add_stop();
    log.add_stale_lines(2);
    return line;
  endfunction

  task automatic marked_line(string name, int kind);
    int line;
    int leading = $urandom_range(30, 3);
    default_knobs();
    line = build_marked_log(leading, 20, kind);
    load_streams(line * LINE_RECORDS);
    run_replay(leading + 40, 0);
    expect_divergence(name, CAUSE_LOG_ERROR, line);
    if (model.outcome_grants != leading) begin
      fail($sformatf(
           "%s: %0d records granted before the marked line, expected %0d",
           name,
           model.outcome_grants,
           leading
           ));
    end
  endtask

  // whole lines of padding and start records ahead of the marked line are popped while the
  // records before them wait for slow hosts, and still count toward its region line
  task automatic marked_after_empty_lines();
    int line;
    int leading = $urandom_range(12, 6);
    default_knobs();
    arrive_percent = 3;
    line_delay_percent = 0;
    line = build_marked_log(leading, 10, KIND_PAD, 0, 3);
    load_streams(line * LINE_RECORDS);
    run_replay(leading + 20, 0);
    expect_divergence("marked line after empty lines", CAUSE_LOG_ERROR, line);
  endtask

  // the first line of the log, with its start record, fails
  task automatic marked_first_line();
    default_knobs();
    build_log(20, HOSTS_RANDOM, 10, 1);
    log.marked[0] = 1;
    load_streams(0);
    run_replay(20, 0);
    expect_divergence("marked first line", CAUSE_LOG_ERROR, 0);
  endtask

  // the length runs out, or a stop comes, before the marked line
  task automatic done_before_marked(bit by_stop);
    int leading = $urandom_range(30, 3);
    default_knobs();
    arrive_percent = 100;
    void'(build_marked_log(leading, 20, KIND_COMMIT, by_stop));
    load_streams();
    run_replay(by_stop ? leading + 40 : leading, 0);
    expect_done(by_stop ? "stop before a marked line" : "length ends before a marked line",
                leading);
  endtask

  // eviction records among the host commits, each matched against the oldest victim
  task automatic eviction_run(string name, int commits, int percent, host_pattern_e pattern);
    default_knobs();
    eviction_percent = percent;
    build_log(commits, pattern, 10, 1, 0, HOSTS - 1);
    load_streams();
    run_replay(commits, 0);
    expect_done(name, commits);
  endtask

  // the oldest victim differs from an eviction record in its line or in its kind
  task automatic eviction_mismatch(string name, bit kind_differs);
    int position;
    int index;
    default_knobs();
    eviction_percent = 30;
    build_log(60, HOSTS_RANDOM, 10, 1);
    load_streams();
    index = $urandom_range(5, 2);
    position = eviction_position(index);
    log.victim_stream(victims_coming);
    keep_victims = 1;
    if (kind_differs) begin
      log.records[position].cause = 1 - log.records[position].cause;
    end else begin
      log.records[position].line = log.records[position].line ^
          (64'd1 << $urandom_range(POOL_LINE_BITS - 1, K));
    end
    run_replay(60, 0);
    expect_divergence(name, CAUSE_MISMATCH, position);
  endtask

  // no victim is offered for an eviction record, so it times out with nothing observed
  task automatic eviction_absent();
    int position;
    default_knobs();
    eviction_percent = 30;
    build_log(40, HOSTS_RANDOM, 10, 1);
    load_streams();
    position = eviction_position(3);
    log.victim_stream(victims_coming);
    while (victims_coming.size() > victim_index(position)) void'(victims_coming.pop_back());
    keep_victims = 1;
    run_replay(40, 25);
    expect_divergence("eviction record, no victim", CAUSE_TIMEOUT, position);
  endtask

  // host 0 is fatal and inactive, which holds its own records and no eviction record
  task automatic eviction_host_down();
    int position;
    default_knobs();
    eviction_percent = 40;
    position = NOWHERE;
    for (
        int tries = 0; tries < 50 && (position == NOWHERE || victim_index(position) == 0); tries++
    ) begin
      build_log(40, HOSTS_RANDOM, 10, 1);
      position = first_of_host(0);
    end
    if (position == NOWHERE || victim_index(position) == 0) begin
      fail("no log with an eviction record ahead of host 0's first record");
    end
    load_streams();
    fatal_after[0] = 0;
    inactive[0] = 1;
    run_replay(40, 0);
    expect_divergence("evictions with host 0 down", CAUSE_HOST, position);
  endtask

  // records and hosts are ready long before the replay walk ends
  task automatic walk_wait(int delay, bit stop_only);
    default_knobs();
    arrive_percent = 100;
    walk_delay = delay;
    if (stop_only) begin
      log = new(CHANNEL, K, HOSTS);
      log.add_start();
      log.add_stop();
      log.add_stale_lines(2);
    end else begin
      eviction_percent = 20;
      build_log(20, HOSTS_RANDOM, 0, 1);
    end
    load_streams();
    run_replay(stop_only ? 5 : 20, 0);
    expect_done($sformatf("walk of %0d cycles", delay), stop_only ? 0 : 20);
    if (!stop_only && first_grant_cycle <= start_cycle + delay) begin
      fail($sformatf(
           "first grant %0d cycles after the start, walk ended after %0d",
           first_grant_cycle - start_cycle,
           delay
           ));
    end
  endtask

  // random mix of everything, with the model deciding the outcome
  task automatic soak();
    int commits = $urandom_range(60, 1);
    int unsigned limit = chance(50) ? 0 : $urandom_range(60, 1);
    int unsigned replay_length = chance(70) ? commits : $urandom_range(commits + 5);
    bit with_stop = chance(80);
    default_knobs();
    arrive_percent = $urandom_range(100, 5);
    line_delay_percent = $urandom_range(60);
    allow_percent = $urandom_range(100, 20);
    eviction_percent = chance(50) ? $urandom_range(40) : 0;
    victim_percent = $urandom_range(100, 5);
    build_log(commits, host_pattern_e'($urandom_range(3)), $urandom_range(40), with_stop,
              $urandom_range(HOSTS - 1), $urandom_range(HOSTS - 1));
    if (chance(15)) log.marked[$urandom_range(log.line_count()-1)] = 1;
    load_streams();
    case ($urandom_range(
        9
    ))
      0: begin
        int position = commit_position($urandom_range(commits - 1));
        int host = log.records[position].host;
        if (is_eviction(log.records[position])) begin
          log.records[position].cause = $urandom_range(7);
        end else begin
          stream[host][stream_index(position)].opcode = $urandom_range(7);
        end
      end
      1: begin
        int host = $urandom_range(HOSTS - 1);
        if (stream[host].size() != 0) void'(stream[host].pop_back());
        if (limit == 0) limit = 100;
      end
      2: fatal_after[$urandom_range(HOSTS-1)] = $urandom_range(200);
      3: inactive[$urandom_range(HOSTS-1)] = 1;
      4: abort_after = $urandom_range(200, 1);
      default: ;
    endcase
    // stale records past a log without a stop are never sent by a host
    if (!with_stop && replay_length > commits && limit == 0) limit = 100;
    run_replay(replay_length, limit);
  endtask

  initial begin
    finished = 0;
    failures = 0;
    model = new(CHANNEL, K, HOSTS);
    command = '0;
    length = '0;
    timeout = '0;
    log_line = '0;
    heads = '0;
    fatal = '0;
    host_active = '0;
    grant = 1'b0;
    active_q = 0;
    start_pending = 0;
    start_cycle = 0;
    release_count = NOWHERE;
    log = new(CHANNEL, K, HOSTS);
    clear_environment();
    default_knobs();
    rst_n = 1'b0;
    repeat (3) run_cycle();
    @(negedge clk);
    rst_n = 1'b1;

    matching_run("random hosts", 40, HOSTS_RANDOM, 0, 1);
    matching_run("one host back to back", 300, HOSTS_SINGLE, HOSTS - 1, 0);
    matching_run("two hosts alternating", 300, HOSTS_ALTERNATE, 0, HOSTS - 1);
    matching_run("runs of one host", 300, HOSTS_RUNS, 0, 1);
    throughput("half rate, one host", 200, HOSTS_SINGLE);
    throughput("half rate, alternating", 200, HOSTS_ALTERNATE);
    throughput("half rate, random hosts", 200, HOSTS_RANDOM);
    length_short();
    stop_first();
    length_zero();
    empty_log();
    mismatch("opcode mismatch", 1);
    mismatch("line mismatch", 0);
    timeout_absent();
    timeout_held(20);
    timeout_held(1);
    gap(KIND_GAP);
    gap(5);
    gap(6);
    gap(7);
    host_down(1);
    host_down(0);
    host_fatal_race();
    causes_together(CAUSE_MISMATCH, CAUSE_TIMEOUT);
    causes_together(CAUSE_TIMEOUT, CAUSE_HOST);
    causes_together(CAUSE_MISMATCH, CAUSE_HOST);
    abort_at_raise(1);
    abort_at_raise(2);
    abort_replay();
    matching_run("start after an abort", 50, HOSTS_RUNS, 0, 1);
    reset_replay();
    matching_run("start after a reset", 50, HOSTS_RANDOM, 0, 1);
    marked_line("marked line of padding", KIND_PAD);
    marked_line("marked line of start records", KIND_START);
    marked_line("marked line of commit records", KIND_COMMIT);
    marked_first_line();
    marked_after_empty_lines();
    done_before_marked(0);
    done_before_marked(1);
    matching_run("start after a marked line", 50, HOSTS_RUNS, 0, 1);
    repeat (SOAK_REPLAYS) soak();
    matching_run("start after the soak", 100, HOSTS_RUNS, 0, 1);
    eviction_run("evictions among random hosts", 200, 25, HOSTS_RANDOM);
    eviction_run("evictions among one host", 200, 50, HOSTS_SINGLE);
    eviction_run("evictions only", 60, 100, HOSTS_RANDOM);
    eviction_mismatch("eviction line mismatch", 0);
    eviction_mismatch("eviction kind mismatch", 1);
    eviction_absent();
    eviction_host_down();
    walk_wait(150, 0);
    walk_wait(90, 1);
    walk_wait(1, 0);

    foreach (model.failures[i]) fail(model.failures[i]);
    foreach (outcomes[name])
    $display("channel %0d: %0d replays ended with %s", CHANNEL, outcomes[name], name);
    if (outcomes.size() != 7) fail("some outcome of a replay was never reached");
    $display(
        "channel %0d: %0d eviction records granted, %0d judged mismatching, %0d walk victims evicted, %0d cycles waiting for the walk",
        CHANNEL, model.evictions_granted, model.eviction_mismatches, walk_evictions,
        model.walk_waits);
    if (model.evictions_granted < 100 || model.eviction_mismatches == 0 || walk_evictions == 0)
      fail("too few eviction records, eviction mismatches or walk victims");
    $display("channel %0d of %0d, %0d hosts: %0d model checks, %0d failures", CHANNEL,
             NUM_CHANNELS, NUM_HOSTS, model.checks, bench_failures);
    failures = bench_failures;
    finished = 1;
  end

endmodule
