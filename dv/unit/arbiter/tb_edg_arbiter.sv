module tb_edg_arbiter;
  import edg_pkg::*;
  import edg_arbiter_model_pkg::*;

  parameter int unsigned NUM_HOSTS = 8;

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
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int SEVERAL = -2;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // design under test
  queue_head_t [     NUM_HOSTS-1:0]               ingress_arbiter_head;
  logic        [     NUM_HOSTS-1:0]               arbiter_ingress_pop;
  logic        [     NUM_HOSTS-1:0]               qos_arbiter_min_ok;
  logic        [     NUM_HOSTS-1:0]               qos_arbiter_max_ok;
  logic        [     NUM_HOSTS-1:0]               tracker_arbiter_entry_ok;
  logic                                           tracker_arbiter_log_entry_ok;
  logic        [  TRACKER_ID_W-1:0]               tracker_arbiter_free_entry;
  logic                                           hazard_arbiter_ready;
  logic        [               1:0]               tracker_arbiter_second_done;
  logic        [     NUM_HOSTS-1:0][WEIGHT_W-1:0] regs_arbiter_weight;
  logic        [      WEIGHT_W-1:0]               regs_arbiter_log_weight;
  logic        [    INFLIGHT_W-1:0]               regs_arbiter_inflight_limit;
  logic                                           log_arbiter_request;
  logic                                           log_arbiter_urgent;
  logic                                           log_arbiter_hold;
  header_t                                        log_arbiter_header;
  logic                                           arbiter_log_grant;
  logic                                           replay_arbiter_active;
  logic                                           replay_arbiter_valid;
  logic        [     HOST_ID_W-1:0]               replay_arbiter_host;
  opcode_e                                        replay_arbiter_opcode;
  logic        [   POOL_LINE_W-1:0]               replay_arbiter_line;
  logic                                           arbiter_replay_grant;
  logic                                           arbiter_tracker_alloc;
  logic        [REQUESTER_ID_W-1:0]               arbiter_tracker_alloc_requester;
  grant_t                                         arbiter_grant;

  edg_arbiter #(
      .NUM_HOSTS(NUM_HOSTS)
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

  // traffic state
  header_t host_queue[NUM_HOSTS][$];
  header_t log_queue[$];
  bit gate_valid;
  int unsigned gate_host;
  opcode_e gate_opcode;
  logic [POOL_LINE_W-1:0] gate_line;
  bit gate_used;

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

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  function automatic header_t random_header();
    header_t header;
    header.opcode  = opcode_e'($urandom_range(2));
    header.tag     = TAG_W'($urandom);
    header.line    = {4'($urandom), 32'($urandom)};
    header.arrival = {16'($urandom), 32'($urandom)};
    header.slot    = DATA_SLOT_W'($urandom);
    header.epoch   = 1'($urandom);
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

  // one clock cycle: drive at the falling edge, compare, then advance the model
  task automatic run_cycle();
    cycle_t in;
    int picked;
    int dut_picked;
    bit is_first;
    bit replay_pick;
    int unsigned done;
    logic [TRACKER_ID_W-1:0] free_entry;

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

    free_entry = TRACKER_ID_W'($urandom);
    tracker_arbiter_free_entry = free_entry;

    for (int h = 0; h < int'(NUM_HOSTS); h++) begin
      ingress_arbiter_head[h].valid = host_queue[h].size() != 0;
      ingress_arbiter_head[h].more = host_queue[h].size() > 1;
      ingress_arbiter_head[h].header = (host_queue[h].size() != 0) ? host_queue[h][0] :
          random_header();
      qos_arbiter_max_ok[h] = chance(max_ok_percent);
      qos_arbiter_min_ok[h] = chance(min_ok_percent);
      tracker_arbiter_entry_ok[h] = chance(entry_ok_percent);
      regs_arbiter_weight[h] = WEIGHT_W'(weight[h]);
    end
    tracker_arbiter_log_entry_ok = chance(entry_ok_percent);
    hazard_arbiter_ready = chance(hazard_percent);
    regs_arbiter_log_weight = WEIGHT_W'(weight[LOG_ID]);
    regs_arbiter_inflight_limit = INFLIGHT_W'(inflight_limit);
    log_arbiter_request = log_queue.size() != 0;
    log_arbiter_header = (log_queue.size() != 0) ? log_queue[0] : random_header();
    log_arbiter_urgent = chance(urgent_percent);
    log_arbiter_hold = chance(hold_percent);
    replay_arbiter_active = (replay_percent != 0) && chance(replay_percent);
    replay_arbiter_valid = gate_valid && chance(90);
    replay_arbiter_host = HOST_ID_W'(gate_host);
    replay_arbiter_opcode = gate_opcode;
    replay_arbiter_line = gate_line;

    // the same cycle as the model sees it
    for (int r = 0; r < MAX_REQUESTERS; r++) begin
      in.head_valid[r] = 0;
      in.head_more[r] = 0;
      in.head_opcode[r] = 0;
      in.head_line[r] = 0;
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

    // expected registered grant
    expected_grant = '0;
    if (picked != NONE) begin
      expected_grant.valid = 1'b1;
      expected_grant.requester = REQUESTER_ID_W'(picked);
      expected_grant.header = (picked == LOG_ID) ? log_queue[0] : host_queue[picked][0];
      expected_grant.seq = (picked == LOG_ID) ? '0 : SEQ_W'(seq_count);
      expected_grant.first_class = is_first;
      expected_grant.entry = free_entry;
    end

    if (rst_n) model.commit(in, picked, is_first);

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
        while (host_queue[h].size() < QUEUE_DEPTH) host_queue[h].push_back(random_header());
      end else if (host_queue[h].size() < QUEUE_DEPTH && chance(arrive_percent)) begin
        host_queue[h].push_back(random_header());
      end
    end
    if (log_queue.size() < LOG_QUEUE_DEPTH && chance(log_arrive_percent)) begin
      log_queue.push_back(random_header());
    end
  endtask

  // asserted between the compare and the clock edge, so the design sees it mid-cycle
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    model.reset();
    expected_grant = '0;
    seq_count = 0;
    outstanding = 0;
    foreach (wait_picks[r]) wait_picks[r] = 0;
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
    limit_history = '{default: 0};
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
    repeat (REPLAY_PHASES) begin
      random_knobs(1'b1);
      repeat (PHASE_CYCLES) run_cycle();
    end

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

    // weighted shares
    fairness(1'b0, 0, FAIRNESS_CYCLES);
    fairness(1'b0, FAIRNESS_NOISE, FAIRNESS_CYCLES);
    fairness(1'b1, 0, FAIRNESS_CYCLES / 5);

    $display("grants: %0d first class, %0d log, %0d replay; longest first-class wait %0d picks",
             first_class_grants, log_grants, replay_grants, worst_wait);
    check(first_class_grants > 0 && log_grants > 0 && replay_grants > 0,
          "every kind of grant was made");
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "arbiter testbench failed");
    $finish;
  end

endmodule
