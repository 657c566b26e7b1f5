module tb_qos;
  import edg_pkg::*;

  parameter int unsigned NUM_HOSTS = 8;
  parameter int unsigned NUM_CHANNELS = 4;
  localparam longint ONE_LINE = 64'sd65536;
  localparam longint MAX_FLOOR_LINES = 64'sd65536;
  localparam longint MIN_FLOOR_LINES = 64'sd4;
  localparam longint MAX_FLOOR = -MAX_FLOOR_LINES * ONE_LINE;
  localparam longint MIN_FLOOR = -MIN_FLOOR_LINES * ONE_LINE;
  // a grant at the input is debited at the second edge, which also registers the flag
  localparam int GRANT_TO_FLAG_CYCLES = 2;
  localparam int unsigned RUN_CYCLES = 60000;
  localparam int SECOND_CLASS_CYCLES = 5000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // a falling edge at the start resets every flop before the first clock
  initial #1 rst_n = 1'b0;

  always #5 clk = ~clk;

  host_config_t [   NUM_HOSTS-1:0]                host_config;
  grant_t       [NUM_CHANNELS-1:0]                grants;
  logic         [   NUM_HOSTS-1:0]                backpressed;
  logic         [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] min_ok;
  logic         [   NUM_HOSTS-1:0]                max_ok;
  load_class_e  [   NUM_HOSTS-1:0]                load_class;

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
      .qos_response_load_class_o(load_class)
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

  int cycle;
  int errors;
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

  task automatic reset_model();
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

  function automatic host_config_t random_config();
    host_config_t config_value;
    config_value           = '0;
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
      grants[c] = '0;
      requester = 32'($urandom_range(NUM_HOSTS + 1));
      if (($urandom_range(
              99
          ) < grant_percent) &&
              (!follow || (requester >= int'(NUM_HOSTS)) || max_ok[requester])) begin
        grants[c].valid     = 1'b1;
        grants[c].requester = REQUESTER_ID_W'(requester);
        grants[c].seq       = SEQ_W'($urandom);
      end
    end
    for (int h = 0; h < NUM_HOSTS; h++) backpressed[h] = ($urandom_range(9) == 0);
    if ($urandom_range(499) == 0) host_config[$urandom_range(NUM_HOSTS-1)] = random_config();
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

  initial begin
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
    if (errors != 0) $fatal(1, "tb_qos: %0d errors", errors);
    $display("tb_qos: pass");
    $finish;
  end

endmodule
