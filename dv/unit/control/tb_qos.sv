module tb_qos_build
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned NUM_CHANNELS = 4
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam longint ONE_LINE = 64'sd65536;
  localparam longint MAX_FLOOR_LINES = 64'sd65536;
  localparam longint MIN_FLOOR_LINES = 64'sd4;
  localparam longint MAX_FLOOR = -MAX_FLOOR_LINES * ONE_LINE;
  localparam longint MIN_FLOOR = -MIN_FLOOR_LINES * ONE_LINE;
  // a grant at the input is debited at the second edge, which also registers the flag
  localparam int GRANT_TO_FLAG_CYCLES = 2;
  localparam int unsigned RUN_CYCLES = 60000;
  localparam int SECOND_CLASS_CYCLES = 5000;
  localparam int MISMATCH_REPORTS = 20;
  localparam int LIMIT_SCALE = 5;

  logic rst_n = 1'b1;

  // a falling edge at the start resets every flop before the first clock
  initial #1 rst_n = 1'b0;

  host_config_t [   NUM_HOSTS-1:0]                host_config;
  grant_t       [NUM_CHANNELS-1:0]                grants;
  logic         [   NUM_HOSTS-1:0]                backpressed;
  logic         [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] min_ok;
  logic         [   NUM_HOSTS-1:0]                max_ok;
  load_class_e  [   NUM_HOSTS-1:0]                load_class;
  logic         [   NUM_HOSTS-1:0]                satisfied;
  logic         [   NUM_HOSTS-1:0]                owed;

  edg_qos #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_qos_config_i        (host_config),
      .arbiter_qos_grant_i      (grants),
      .ingress_qos_backpressed_i(backpressed),
      .qos_arbiter_min_ok_o     (min_ok),
      .qos_arbiter_max_ok_o     (max_ok),
      .qos_response_load_class_o(load_class),
      .qos_arbiter_satisfied_o  (satisfied),
      .qos_arbiter_owed_o       (owed)
  );

  // reference buckets: refill, cap at the depth, take one line per grant, stop at the floor
  typedef struct {
    longint level;
    longint rate;
    longint cap;
    int     debit;
    logic   rate_active;
    logic   rate_seen;
    logic   ok;
    logic   filling;
    logic   cut;
  } bucket_t;

  bucket_t max_bucket[NUM_HOSTS];
  bucket_t min_bucket[NUM_CHANNELS][NUM_HOSTS];
  load_class_e class_model[NUM_HOSTS];

  // share account: levels, the changes counted at the last edge and the sum they were
  // counted with, and the sums of the last cycle
  int plain_level[NUM_HOSTS];
  int open_level[NUM_HOSTS];
  int plain_change[NUM_HOSTS];
  int open_change[NUM_HOSTS];
  logic counted_open[NUM_HOSTS];
  int counted_weight_sum;
  int weight_sum;
  int open_weight_sum;

  int account_mismatches;
  int satisfied_seen[NUM_HOSTS];
  int owed_only_seen[NUM_HOSTS];
  int neither_seen[NUM_HOSTS];
  int plain_top_cuts[NUM_HOSTS];
  int plain_bottom_cuts[NUM_HOSTS];
  int open_top_cuts;
  int open_bottom_cuts;
  int weight_changes;

  // bench-side weighted round robin
  int round_credit[NUM_HOSTS];

  int cycle;
  int class_seen[4];
  int max_low_seen;
  int min_ok_seen;
  int max_floor_cuts;
  int min_floor_cuts;
  int floor_host;

  function automatic bucket_t bucket_step(input bucket_t bucket, input logic [RATE_W-1:0] rate,
                                          input logic [DEPTH_W-1:0] depth, input int debit,
                                          input logic needs_rate, input longint floor);
    bucket_t next;
    longint  level;
    logic    cut;
    level = bucket.level + bucket.rate;
    if (level > bucket.cap) level = bucket.cap;
    level = level - longint'(bucket.debit) * ONE_LINE;
    cut   = level < floor;
    if (cut) level = floor;
    // full at reset: the first edge out of reset loads the configured depth
    if (bucket.filling) level = longint'(depth) * ONE_LINE;
    next             = bucket;
    next.level       = level;
    next.cut         = cut && !bucket.filling;
    next.ok          = (level >= ONE_LINE) && (!needs_rate || bucket.rate_active);
    next.rate_seen   = bucket.rate_active;
    next.rate        = longint'(rate);
    next.cap         = longint'(depth) * ONE_LINE;
    next.rate_active = (rate != '0);
    next.debit       = debit;
    next.filling     = 1'b0;
    return next;
  endfunction

  function automatic int clamp_level(input int value, input int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic logic second_class_of(input grant_t grant, input int host);
    return grant.valid && !grant.first_class && (int'(grant.requester) == host);
  endfunction

  // Enter the changes counted at the last edge, held within the limit of the weight sum they
  // were counted with. Then count this cycle's second-class host grants with the sums of the
  // last cycle, this cycle's weights and the flags before the entry.
  task automatic account_edge();
    int   count[NUM_HOSTS];
    logic was_satisfied[NUM_HOSTS];
    int   granted;
    int   granted_open;
    int   limit;
    int   next_sum;
    int   next_open_sum;

    limit = LIMIT_SCALE * int'(NUM_CHANNELS) * counted_weight_sum;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      int plain;
      int open;
      was_satisfied[h] = plain_level[h] > 0;
      plain = plain_level[h] + plain_change[h];
      if ((limit > 0) && (plain > limit)) plain_top_cuts[h]++;
      if ((limit > 0) && (plain < -limit)) plain_bottom_cuts[h]++;
      plain_level[h] = clamp_level(plain, limit);
      if (was_satisfied[h]) begin
        open_level[h] = 0;
      end else if (counted_open[h]) begin
        open = open_level[h] + open_change[h];
        if ((limit > 0) && (open > limit)) open_top_cuts++;
        if ((limit > 0) && (open < -limit)) open_bottom_cuts++;
        open_level[h] = clamp_level(open, limit);
      end
    end

    granted      = 0;
    granted_open = 0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      count[h] = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (second_class_of(grants[c], h)) count[h]++;
      end
      granted += count[h];
      if (!was_satisfied[h]) granted_open += count[h];
    end

    next_sum      = 0;
    next_open_sum = 0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      int weight;
      weight          = int'(host_config[h].weight);
      plain_change[h] = weight * granted - weight_sum * count[h];
      open_change[h]  = weight * granted_open - open_weight_sum * count[h];
      counted_open[h] = !was_satisfied[h];
      next_sum += weight;
      if (!was_satisfied[h]) next_open_sum += weight;
    end
    counted_weight_sum = weight_sum;
    weight_sum         = next_sum;
    open_weight_sum    = next_open_sum;
  endtask

  task automatic account_compare();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      logic expected_satisfied;
      logic expected_owed;
      expected_satisfied = plain_level[h] > 0;
      expected_owed      = expected_satisfied || (open_level[h] > 0);
      if ((satisfied[h] !== expected_satisfied) || (owed[h] !== expected_owed)) begin
        account_mismatches++;
        errors++;
        if (account_mismatches <= MISMATCH_REPORTS) begin
          $error("%m cycle %0d host %0d: satisfied, owed expected %b %b, seen %b %b (%0d %0d)",
                 cycle, h, expected_satisfied, expected_owed, satisfied[h], owed[h],
                 plain_level[h], open_level[h]);
        end
        if (account_mismatches == MISMATCH_REPORTS) begin
          $display("further account mismatches are counted without a message");
        end
      end
      if (expected_satisfied) satisfied_seen[h]++;
      else if (expected_owed) owed_only_seen[h]++;
      else neither_seen[h]++;
    end
  endtask

  task automatic reset_model();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      plain_level[h]  = 0;
      open_level[h]   = 0;
      plain_change[h] = 0;
      open_change[h]  = 0;
      counted_open[h] = 1'b0;
    end
    counted_weight_sum = 0;
    weight_sum         = 0;
    open_weight_sum    = 0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      max_bucket[h] = '{
          level: 0,
          rate: 0,
          cap: 0,
          debit: 0,
          rate_active: 0,
          rate_seen: 0,
          ok: 0,
          filling: 1,
          cut: 0
      };
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        min_bucket[c][h] = '{
            level: 0,
            rate: 0,
            cap: 0,
            debit: 0,
            rate_active: 0,
            rate_seen: 0,
            ok: 0,
            filling: 1,
            cut: 0
        };
      end
      class_model[h] = LOAD_BETWEEN;
    end
  endtask

  // advance the model by the edge that ends the current cycle
  task automatic model_edge();
    load_class_e next_class[NUM_HOSTS];
    account_edge();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      logic any_min;
      logic all_met;
      any_min = 1'b0;
      all_met = 1'b1;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        any_min = any_min || min_bucket[c][h].rate_seen;
        if (min_bucket[c][h].rate_seen && !min_bucket[c][h].ok) all_met = 1'b0;
      end
      if (backpressed[h]) next_class[h] = LOAD_BACKPRESSED;
      else if (!max_bucket[h].ok) next_class[h] = LOAD_CAPPED;
      else if (any_min && all_met) next_class[h] = LOAD_BELOW_MIN;
      else next_class[h] = LOAD_BETWEEN;
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      int host_grants;
      host_grants = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int channel_grant;
        channel_grant = (grants[c].valid && (32'(grants[c].requester) == h)) ? 1 : 0;
        host_grants += channel_grant;
        min_bucket[c][h] = bucket_step(
            min_bucket[c][h],
            host_config[h].min_rate[c],
            host_config[h].min_depth,
            channel_grant,
            1'b1,
            MIN_FLOOR
        );
        if (min_bucket[c][h].cut) min_floor_cuts++;
      end
      max_bucket[h] = bucket_step(
          max_bucket[h],
          host_config[h].max_rate,
          host_config[h].max_depth,
          host_grants,
          1'b0,
          MAX_FLOOR
      );
      if (max_bucket[h].cut) max_floor_cuts++;
      class_model[h] = next_class[h];
    end
  endtask

  task automatic compare();
    account_compare();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (max_ok[h] != max_bucket[h].ok) begin
        errors++;
        $error("cycle %0d host %0d: max_ok %0d, model %0d (level %0d)", cycle, h, max_ok[h],
               max_bucket[h].ok, max_bucket[h].level);
      end
      if (longint'(dut.max_level[h]) != max_bucket[h].level) begin
        errors++;
        $error("cycle %0d host %0d: max level %0d, model %0d", cycle, h, dut.max_level[h],
               max_bucket[h].level);
      end
      if (load_class[h] != class_model[h]) begin
        errors++;
        $error("cycle %0d host %0d: load class %0d, model %0d", cycle, h, load_class[h],
               class_model[h]);
      end
      class_seen[load_class[h]]++;
      if (!max_ok[h]) max_low_seen++;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (min_ok[c][h] != min_bucket[c][h].ok) begin
          errors++;
          $error("cycle %0d host %0d channel %0d: min_ok %0d, model %0d (level %0d)", cycle, h, c,
                 min_ok[c][h], min_bucket[c][h].ok, min_bucket[c][h].level);
        end
        if (longint'(dut.min_level[c][h]) != min_bucket[c][h].level) begin
          errors++;
          $error("cycle %0d host %0d channel %0d: min level %0d, model %0d", cycle, h, c,
                 dut.min_level[c][h], min_bucket[c][h].level);
        end
        if (min_ok[c][h]) min_ok_seen++;
      end
    end
  endtask

  function automatic logic [WEIGHT_W-1:0] random_weight();
    case ($urandom_range(5))
      0: return '0;
      1: return '1;
      default: return WEIGHT_W'($urandom_range(254, 1));
    endcase
  endfunction

  // every field random, then the ones the account reads
  function automatic grant_t make_grant(input int requester, input logic first_class);
    logic [$bits(grant_t)-1:0] bits;
    grant_t grant;
    for (int i = 0; i < $bits(grant_t); i++) bits[i] = 1'($urandom);
    grant             = grant_t'(bits);
    grant.valid       = 1'b1;
    grant.requester   = REQUESTER_ID_W'(requester);
    grant.first_class = first_class;
    return grant;
  endfunction

  // a host, the log or the eviction requester, first class one time in four
  function automatic grant_t random_grant(input int valid_percent);
    grant_t grant;
    grant       = make_grant(int'($urandom_range(NUM_HOSTS + 1)), $urandom_range(3) == 0);
    grant.valid = $urandom_range(99) < valid_percent;
    return grant;
  endfunction

  function automatic int other_host(input int host);
    int other;
    other = int'($urandom_range(NUM_HOSTS - 2));
    return (other >= host) ? other + 1 : other;
  endfunction

  // one host in two hundred cycles gets a new weight, leaving out up to two hosts
  task automatic change_weight(input int keep_first, input int keep_second);
    int host;
    if ($urandom_range(199) != 0) return;
    host = int'($urandom_range(NUM_HOSTS - 1));
    if ((host == keep_first) || (host == keep_second)) return;
    host_config[host].weight = random_weight();
    weight_changes++;
  endtask

  function automatic host_config_t random_config();
    host_config_t config_value;
    config_value           = '0;
    config_value.weight    = random_weight();
    config_value.max_rate  = RATE_W'($urandom_range(32'h18000));
    config_value.max_depth = DEPTH_W'($urandom_range(($urandom_range(7) == 0) ? 65535 : 64));
    config_value.min_depth = DEPTH_W'($urandom_range(24));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      config_value.min_rate[c] = ($urandom_range(2) == 0) ? '0 : RATE_W'($urandom_range(32'h8000));
    end
    if ($urandom_range(31) == 0) config_value.max_rate = RATE_W'(20'hF_FFFF);
    return config_value;
  endfunction

  // grants follow max_ok most of the time, as the arbiter does, with short bursts that ignore it
  task automatic drive(input int grant_percent, input logic follow);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int requester;
      grants[c] = random_grant(grant_percent);
      requester = int'(grants[c].requester);
      if (follow && (requester < int'(NUM_HOSTS)) && !max_ok[requester]) grants[c].valid = 1'b0;
    end
    drive_backpressure();
    if ($urandom_range(499) == 0) host_config[$urandom_range(NUM_HOSTS-1)] = random_config();
    change_weight(-1, -1);
  endtask

  task automatic drive_backpressure();
    for (int h = 0; h < NUM_HOSTS; h++) backpressed[h] = ($urandom_range(9) == 0);
  endtask

  task automatic step();
    @(posedge clk);
    model_edge();
    @(negedge clk);
    cycle++;
    compare();
  endtask

  task automatic run(input int cycles, input int grant_percent, input logic follow);
    compare();
    repeat (cycles) begin
      drive(grant_percent, follow);
      step();
    end
  endtask

  // Every channel grants one host in every cycle, the largest debit a bucket can see, for as
  // long as a full bucket takes to reach the floor, and the run then holds there a while. The
  // rates are zero, or below half a line per cycle so that the floor is met from a fraction.
  task automatic run_to_floor(input int host, input logic fractional);
    host_config_t config_value;
    int cycles;
    config_value          = random_config();
    config_value.max_rate = fractional ? RATE_W'($urandom_range(32'h8000, 1)) : '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      config_value.min_rate[c] = fractional ? RATE_W'($urandom_range(32'h8000, 1)) : '0;
    end
    host_config[host] = config_value;
    cycles = 2 * (int'(MAX_FLOOR_LINES) + int'(config_value.max_depth)) + 100;
    compare();
    repeat (cycles) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        grants[c]           = '0;
        grants[c].valid     = 1'b1;
        grants[c].requester = REQUESTER_ID_W'(host);
        grants[c].seq       = SEQ_W'($urandom);
      end
      for (int h = 0; h < NUM_HOSTS; h++) backpressed[h] = ($urandom_range(9) == 0);
      step();
    end
    if (max_bucket[host].level != MAX_FLOOR) begin
      errors++;
      $error("host %0d: max bucket model at %0d after %0d cycles, not at the floor", host,
             max_bucket[host].level, cycles);
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (min_bucket[c][host].level != MIN_FLOOR) begin
        errors++;
        $error("host %0d channel %0d: min bucket model at %0d after %0d cycles, not at the floor",
               host, c, min_bucket[c][host].level, cycles);
      end
    end
  endtask

  // A host with a small min rate is granted on one channel in most cycles, second class once its
  // min bucket is dry, for long enough to sink a bucket without a shallow floor thousands of lines
  // deep. After its last grant the bucket must hold a line again within the floor and one line
  // over the rate, plus the cycles from a grant to the flag.
  task automatic run_second_class(input int host, input int channel);
    host_config_t config_value;
    longint rate;
    int bound;
    int last_grant_cycle;
    int second_class_grants;
    int cuts;
    logic floor_seen;

    config_value = random_config();
    config_value.min_depth = DEPTH_W'($urandom_range(24, 1));
    config_value.min_rate[channel] = RATE_W'($urandom_range(32'h2000, 32'h400));
    rate = longint'(config_value.min_rate[channel]);
    bound = int'((-MIN_FLOOR + ONE_LINE + rate - 1) / rate) + GRANT_TO_FLAG_CYCLES;
    host_config[host] = config_value;
    second_class_grants = 0;
    cuts = 0;
    floor_seen = 1'b0;

    // service at nine grants in ten cycles, the last cycle always granting
    compare();
    for (int i = 0; i < SECOND_CLASS_CYCLES; i++) begin
      drive(60, 1'b1);
      host_config[host] = config_value;
      if ((i == SECOND_CLASS_CYCLES - 1) || ($urandom_range(9) != 0)) begin
        grants[channel]           = '0;
        grants[channel].valid     = 1'b1;
        grants[channel].requester = REQUESTER_ID_W'(host);
        grants[channel].seq       = SEQ_W'($urandom);
        if (!min_ok[channel][host]) second_class_grants++;
      end else if (grants[channel].valid && (32'(grants[channel].requester) == host)) begin
        grants[channel] = '0;
      end
      last_grant_cycle = cycle;
      step();
      if (min_bucket[channel][host].cut) cuts++;
    end

    // no further grant of the host on the channel
    while (!min_ok[channel][host] && (cycle - last_grant_cycle <= bound)) begin
      drive(60, 1'b1);
      host_config[host] = config_value;
      if (grants[channel].valid && (32'(grants[channel].requester) == host)) grants[channel] = '0;
      step();
      if (cycle == last_grant_cycle + GRANT_TO_FLAG_CYCLES) begin
        floor_seen = (min_bucket[channel][host].level == MIN_FLOOR);
      end
    end

    $display("host %0d channel %0d rate 0x%0h: %0d second-class grants, %0d debits cut", host,
             channel, rate, second_class_grants, cuts);
    $display("host %0d channel %0d: min_ok %0d cycles after the last grant, bound %0d", host,
             channel, cycle - last_grant_cycle, bound);
    if (!floor_seen) begin
      errors++;
      $error("host %0d channel %0d: min bucket model not at the floor after the last grant", host,
             channel);
    end
    if (!min_ok[channel][host]) begin
      errors++;
      $error("host %0d channel %0d: not min_ok %0d cycles after its last grant, bound %0d", host,
             channel, cycle - last_grant_cycle, bound);
    end
    if (second_class_grants < SECOND_CLASS_CYCLES / 2) begin
      errors++;
      $error("host %0d channel %0d: only %0d second-class grants", host, channel,
             second_class_grants);
    end
  endtask

  // The idle host is never granted and the others take nine grants in ten. The stretch runs
  // past its minimum until the idle host's plain level has been cut at the limit.
  task automatic run_idle(input int host, input int min_cycles, input int max_cycles);
    int start_cuts;
    int cycles;
    int held_at;
    host_config[host].weight = WEIGHT_W'($urandom_range(255, 1));
    start_cuts = plain_top_cuts[host];
    cycles = 0;
    held_at = -1;
    compare();
    while ((cycles < min_cycles) || ((held_at < 0) && (cycles < max_cycles))) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if ($urandom_range(9) != 0) begin
          grants[c] = make_grant(other_host(host), 1'b0);
        end else begin
          grants[c] = random_grant(70);
          if (int'(grants[c].requester) == host) grants[c].valid = 1'b0;
        end
      end
      drive_backpressure();
      change_weight(host, -1);
      step();
      cycles++;
      if ((held_at < 0) && (plain_top_cuts[host] != start_cuts)) held_at = cycles;
    end
    $display("host %0d idle at weight %0d: plain level at the limit after %0d of %0d cycles", host,
             host_config[host].weight, held_at, cycles);
  endtask

  // Every second-class host grant goes to one host, so its plain level falls to the limit below
  // zero. The others' grants are first class, and an anchor host keeps a weight, because the
  // level only falls while the sum of the weights exceeds the host's own.
  task automatic run_dominant(input int host, input int min_cycles, input int max_cycles);
    int anchor;
    int start_cuts;
    int cycles;
    int held_at;
    anchor = other_host(host);
    host_config[host].weight = random_weight();
    if (host_config[anchor].weight == 0) begin
      host_config[anchor].weight = WEIGHT_W'($urandom_range(255, 1));
    end
    start_cuts = plain_bottom_cuts[host];
    cycles = 0;
    held_at = -1;
    compare();
    while ((cycles < min_cycles) || ((held_at < 0) && (cycles < max_cycles))) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if ($urandom_range(9) != 0) begin
          grants[c] = make_grant(host, 1'b0);
        end else begin
          grants[c] = random_grant(80);
          if (int'(grants[c].requester) != host) grants[c].first_class = 1'b1;
        end
      end
      drive_backpressure();
      change_weight(host, anchor);
      step();
      cycles++;
      if ((held_at < 0) && (plain_bottom_cuts[host] != start_cuts)) held_at = cycles;
    end
    $display("host %0d dominant at weight %0d: plain level at the limit after %0d of %0d cycles",
             host, host_config[host].weight, held_at, cycles);
  endtask

  // smooth weighted round robin over the hosts with a weight, one pick per channel, and one
  // grant in ten a random one instead
  task automatic run_round_robin(input int cycles);
    for (int h = 0; h < NUM_HOSTS; h++) round_credit[h] = 0;
    compare();
    repeat (cycles) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int total;
        int pick;
        total = 0;
        pick  = -1;
        for (int h = 0; h < NUM_HOSTS; h++) begin
          int weight;
          weight = int'(host_config[h].weight);
          total += weight;
          round_credit[h] += weight;
          if ((weight > 0) && ((pick < 0) || (round_credit[h] > round_credit[pick]))) pick = h;
        end
        if ((pick < 0) || ($urandom_range(9) == 0)) begin
          grants[c] = random_grant(80);
        end else begin
          round_credit[pick] -= total;
          grants[c] = make_grant(pick, 1'b0);
        end
      end
      drive_backpressure();
      change_weight(-1, -1);
      step();
    end
  endtask

  // A weight changes in one cycle of four, ahead of the sums and the limit that follow it. With
  // two hosts, only such changes take an open level far enough from its plain level to reach the
  // limit.
  task automatic run_weight_steps(input int cycles);
    compare();
    repeat (cycles) begin
      for (int c = 0; c < NUM_CHANNELS; c++) grants[c] = random_grant(90);
      if ($urandom_range(3) == 0) begin
        host_config[$urandom_range(NUM_HOSTS - 1)].weight = random_weight();
        weight_changes++;
      end
      drive_backpressure();
      step();
    end
  endtask

  task automatic run_weightless(input int cycles);
    logic [WEIGHT_W-1:0] saved[NUM_HOSTS];
    for (int h = 0; h < NUM_HOSTS; h++) begin
      saved[h] = host_config[h].weight;
      host_config[h].weight = '0;
    end
    compare();
    repeat (cycles) begin
      for (int c = 0; c < NUM_CHANNELS; c++) grants[c] = random_grant(90);
      drive_backpressure();
      step();
    end
    for (int h = 0; h < NUM_HOSTS; h++) host_config[h].weight = saved[h];
  endtask

  task automatic report_account();
    logic missing;
    missing = 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      $display("host %0d: satisfied %0d owed only %0d neither %0d, plain level cut %0d up %0d down",
               h, satisfied_seen[h], owed_only_seen[h], neither_seen[h], plain_top_cuts[h],
               plain_bottom_cuts[h]);
      if ((satisfied_seen[h] == 0) || (owed_only_seen[h] == 0) || (neither_seen[h] == 0) ||
          (plain_top_cuts[h] == 0) || (plain_bottom_cuts[h] == 0)) begin
        missing = 1'b1;
      end
    end
    $display("open levels cut %0d up %0d down, weight changes %0d, account mismatches %0d",
             open_top_cuts, open_bottom_cuts, weight_changes, account_mismatches);
    if (missing || (open_top_cuts == 0) || (open_bottom_cuts == 0)) begin
      errors++;
      $error("share account: a flag state or a limit never reached");
    end
  endtask

  initial begin
    done           = 1'b0;
    errors         = 0;
    max_floor_cuts = 0;
    min_floor_cuts = 0;
    cycle          = 0;
    max_low_seen   = 0;
    min_ok_seen    = 0;
    for (int i = 0; i < 4; i++) class_seen[i] = 0;
    grants      = '0;
    backpressed = '0;
    for (int h = 0; h < NUM_HOSTS; h++) host_config[h] = random_config();
    reset_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run(RUN_CYCLES / 2, 90, 1'b1);
    run(200, 100, 1'b0);
    run(RUN_CYCLES / 2, 60, 1'b1);

    // share account: each host idle then dominant, round robin by weight, and no weight at all
    for (int h = 0; h < NUM_HOSTS; h++) begin
      run_idle(h, 1500, 20000);
      run_dominant(h, 1000, 20000);
      run(500, 80, 1'b0);
    end
    run_round_robin(5000);
    run_weight_steps(5000);
    run_weightless(200);
    run_round_robin(2000);

    // floor from zero rates, a refill at the largest rate, then the floor from fractions
    floor_host = int'($urandom_range(NUM_HOSTS - 1));
    run_to_floor(floor_host, 1'b0);
    host_config[floor_host]          = random_config();
    host_config[floor_host].max_rate = RATE_W'(20'hF_FFFF);
    run(5000, 60, 1'b1);
    run_to_floor(floor_host, 1'b1);
    host_config[floor_host]          = random_config();
    host_config[floor_host].max_rate = RATE_W'(20'hF_FFFF);
    run(5000, 60, 1'b1);
    if ((max_floor_cuts == 0) || (min_floor_cuts == 0)) begin
      errors++;
      $error("debits cut at the floor: %0d of max buckets, %0d of min buckets", max_floor_cuts,
             min_floor_cuts);
    end

    // second-class service does not outlast the min floor
    for (int i = 0; i < 3; i++) begin
      run_second_class(int'($urandom_range(NUM_HOSTS - 1)), int'($urandom_range(NUM_CHANNELS - 1)));
      run(2000, 60, 1'b1);
    end

    // reset in mid-traffic, then traffic from the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    reset_model();
    @(negedge clk);
    rst_n = 1'b1;
    run(5000, 80, 1'b1);

    $display("load classes below %0d between %0d capped %0d backpressed %0d, min_ok cycles %0d",
             class_seen[0], class_seen[1], class_seen[2], class_seen[3], min_ok_seen);
    $display("debits cut at the floor: %0d of max buckets, %0d of min buckets", max_floor_cuts,
             min_floor_cuts);
    for (int i = 0; i < 4; i++) begin
      if (class_seen[i] == 0) begin
        errors++;
        $error("load class %0d never produced", i);
      end
    end
    if ((max_low_seen == 0) || (min_ok_seen == 0)) begin
      errors++;
      $error("buckets never exercised both ways");
    end
    report_account();
    $display("%0d hosts, %0d channels: %0d errors in %0d cycles", NUM_HOSTS, NUM_CHANNELS, errors,
             cycle);
    done = 1'b1;
  end

endmodule

module tb_qos;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  logic large_done;
  logic small_done;
  int   large_errors;
  int   small_errors;

  // the large and the small build side by side
  tb_qos_build #(
      .NUM_HOSTS   (8),
      .NUM_CHANNELS(4)
  ) large_build (
      .clk   (clk),
      .done  (large_done),
      .errors(large_errors)
  );

  tb_qos_build #(
      .NUM_HOSTS   (2),
      .NUM_CHANNELS(1)
  ) small_build (
      .clk   (clk),
      .done  (small_done),
      .errors(small_errors)
  );

  initial begin
    wait (large_done === 1'b1 && small_done === 1'b1);
    if ((large_errors != 0) || (small_errors != 0)) begin
      $fatal(1, "tb_qos: %0d errors on the large build, %0d on the small", large_errors,
             small_errors);
    end
    $display("tb_qos: pass");
    $finish;
  end

endmodule
