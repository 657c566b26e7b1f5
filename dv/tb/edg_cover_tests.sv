package edg_cover_tests_pkg;
  import edg_tb_pkg::*;
  import edg_env_pkg::*;
  import edg_tests_pkg::*;
  import edg_pool_tests_pkg::*;
  import edg_trace_tests_pkg::*;
  import edg_replay_tests_pkg::*;
  import edg_capture_rule_tests_pkg::*;

  import "DPI-C" function void edg_model_coherent_ordered(input int on);
  import "DPI-C" function int edg_model_filter_holders(input longint pool);
  import "DPI-C" function int edg_model_filter_owner(input longint pool);
  import "DPI-C" function int edg_model_expected_snoops();

  localparam int STRICT_READS = 12;

  // a spill write to this region line reuses the index of line 0
  localparam int WAITING_LINE = 4096;
  localparam int WAIT_HELD = 2000;

  localparam int ENDING_HOST = 1;
  localparam int ENDING_INDEX = 40;
  localparam int ENDING_POOL = 170;
  localparam int TAKEOVER_POOL = 171;
  localparam int DRAIN_LEAD = 4;
  localparam int SWEEP_HALF = 6;

  localparam int HELD_INDEX = 52;
  localparam int HELD_POOL = 212;

  localparam int OWNER_INDEX = 54;
  localparam int OWNER_POOL = 214;

  typedef struct {
    int gap;
    int expected_first;
    int expected_second;
    int status_after;
    int status_settled;
    int status_later;
    bit accepted;
    bit irq_after;
    bit irq_later;
    bit busy_after_clear;
    longint last_busy;
    longint first_access;
  } ending_position_t;

  class edg_cover_tests extends edg_capture_rule_tests;

    int ending_offset;

    // responses of host 0 counted while watched, kept here because a forked loop counts them
    bit minimum_watch;
    int minimum_errors;
    int minimum_class_errors;
    int minimum_classes [4];

    // snoops at the ports of hosts 0 and 1 by opcode (SNP_INV, SNP_DATA) and load class
    bit snoop_watch;
    int snoop_classes [2][2][4];

    function new(edg_env env);
      super.new(env);
    endfunction

    virtual task run(string name);
      case (name)
        "capture_rule_strict_wake":  strict_wake();
        "replay_stop_before_marked": stop_before_marked();
        "trace_damage_lowered":      damage_lowered();
        "trace_spill_write_waits":   spill_write_waits();
        "extent_refusal_at_end":     refusal_at_end();
        "load_class_error_minimum":  error_below_minimum();
        "snoop_class_victims_held":  snoop_class_victims_held();
        "coherent_owner_requests":   owner_requests();
        "coherent_replay_start_walk": replay_start_walk();
        default:                     super.run(name);
      endcase
    endtask

    // Host 0 reserves a tenth of a line per cycle on every channel and sends far less, with some
    // requests to an unmapped extent. Its min buckets stay full, so an ERR carries class 0 (below
    // minimum). The read allowance is halved, because a host holding 15 of 16 read credits with
    // one read queued is back-pressured even at this load.
    task error_below_minimum();
      int rate;
      env.quiet_settings();
      edg_mem_config(100, 20, 0, 0);
      env.bring_up();

      rate = hdr("EDG_RATE_ONE_LINE") / 10;
      for (int c = 0; c < env.channels; c++) env.write(edg_host_min_rate_reg(0, c), rate);
      env.write(env.hreg(0, "EDG_HREG_CREDITS"), env.place(8, "EDG_HOST_CREDITS_READ") |
                env.place(16, "EDG_HOST_CREDITS_WRITE"));
      env.commit();
      env.agent[0].min_rate_set = 1'b1;
      env.agent[0].unmapped_permille = 200;
      env.cycles(500);

      // responses at host 0's port
      minimum_errors = 0;
      minimum_class_errors = 0;
      minimum_classes = '{default: 0};
      minimum_watch = 1'b1;
      fork
        while (minimum_watch) begin
          @(posedge env.ctrl.clk);
          if (env.agent[0].vif.rsp_valid === 1'b1 &&
              env.agent[0].vif.rsp_opcode < 3'(edg_pkg::RSP_SNP_INV)) begin
            minimum_classes[env.agent[0].vif.rsp_load_class]++;
            if (env.agent[0].vif.rsp_opcode == 3'(edg_pkg::RSP_ERR)) begin
              minimum_errors++;
              if (env.agent[0].vif.rsp_load_class == 2'd0) minimum_class_errors++;
            end
          end
        end
      join_none

      env.random_traffic(0, 1'b1, 20, 1000, 0);
      env.cycles(6000);
      env.random_traffic(0, 1'b0);
      env.wait_idle(0);
      env.cycles(50);
      minimum_watch = 1'b0;

      $display("load_class_error_minimum: %0d ERR, %0d of them class 0, classes %0d %0d %0d %0d",
               minimum_errors, minimum_class_errors, minimum_classes[0], minimum_classes[1],
               minimum_classes[2], minimum_classes[3]);
      if (minimum_errors == 0)
        tb_error("load_class_error_minimum: host 0 got no ERR for its unmapped requests");
      else if (minimum_class_errors == 0)
        tb_error("load_class_error_minimum: no ERR carried class 0 while host 0 was below its minimum");
      if (minimum_classes[2] != 0 || minimum_classes[3] != 0)
        tb_error($sformatf(
                 "load_class_error_minimum: %0d responses capped and %0d back-pressured at a twentieth of a line per cycle",
                 minimum_classes[2], minimum_classes[3]));
      env.finish("load_class_error_minimum");
    endtask

    function void clear_snoop_classes();
      snoop_classes = '{default: 0};
    endfunction

    // exactly one SNP_INV and one SNP_DATA at the host, both of the given class
    function void expect_snoop_classes(string what, int host, int load_class);
      for (int kind = 0; kind < 2; kind++)
        for (int code = 0; code < 4; code++)
          if (snoop_classes[host][kind][code] != (code == load_class ? 1 : 0))
            tb_error($sformatf("%s: host %0d got %0d %s with load class %0d, expected %0d",
                               what, host, snoop_classes[host][kind][code],
                               kind == 0 ? "SNP_INV" : "SNP_DATA", code,
                               code == load_class ? 1 : 0));
    endfunction

    // a line of the held extent in a given set of the channel's filter
    function longint set_line(int host, int set_number, int tag, int channel);
      longint line;
      longint pool_line;
      int     shift;
      shift = env.channel_bits + $clog2(env.filter_sets);
      line = env.line_on(host, HELD_INDEX, (tag << shift) | (set_number << env.channel_bits),
                         channel);
      pool_line = env.pool_line(host, line);
      if (edg_channel_of(pool_line) != channel ||
          ((pool_line >> env.channel_bits) & (env.filter_sets - 1)) != set_number)
        tb_error($sformatf("pool line 0x%09x is on channel %0d, set %0d, not channel %0d, set %0d",
                           pool_line, edg_channel_of(pool_line),
                           (pool_line >> env.channel_bits) & (env.filter_sets - 1), channel,
                           set_number));
      return line;
    endfunction

    // the agents keep the line in their caches' view
    function longint followed(longint line);
      for (int h = 0; h < env.hosts; h++) env.agent[h].coherent_lines.push_back(line);
      return line;
    endfunction

    task filter_count(int channel, string name, output int value);
      env.read(env.freg(channel, name), value);
    endtask

    // Snoops reach host 0 while its min buckets are full (class 0) and host 1 while its max depth
    // is 0 (class 2). Then, under capture, every host fills a set of its own and misses twice into
    // it, with a read of each victim line held at memory. The capture rule keeps the oldest victim
    // from being evicted while its line is in flight, so every victim slot of the channel fills.
    task snoop_class_victims_held();
      string      what;
      int         channel;
      int         slots;
      int         ways;
      int         base_set;
      int         rate;
      int         depth;
      int         status;
      int         victims_before;
      int         evictions_before;
      int         victims;
      int         evictions;
      int         buckets [int];
      int         channel_buckets [int];
      int         tag;
      longint     start;
      longint     released;
      longint     a0, b0, a1, b1;
      longint     fills   [8][$];
      longint     misses  [8][$];
      bit [511:0] data;
      what = "snoop_class_victims_held";
      env.quiet_settings();
      edg_mem_config(100, 20, 0, 0);
      env.bring_up();
      set_trace_base(TRACE_EXTENT);
      capture_defaults();
      env.add_coherent_extent((1 << env.hosts) - 1, HELD_INDEX, HELD_POOL);
      channel = random_below(env.channels);
      slots   = 2 * env.hosts;
      ways    = env.filter_ways;

      // snoops at the ports of hosts 0 and 1
      clear_snoop_classes();
      snoop_watch = 1'b1;
      fork
        while (snoop_watch) begin
          @(posedge env.ctrl.clk);
          for (int h = 0; h < 2; h++)
            if (env.agent[h].vif.rsp_valid === 1'b1 &&
                (env.agent[h].vif.rsp_opcode == 3'(RSP_SNP_INV) ||
                 env.agent[h].vif.rsp_opcode == 3'(RSP_SNP_DATA)))
              snoop_classes[h][int'(env.agent[h].vif.rsp_opcode) - RSP_SNP_INV]
                  [env.agent[h].vif.rsp_load_class]++;
        end
      join_none

      // an owned and a shared line for each of hosts 0 and 1
      a0 = followed(env.line_on(0, HELD_INDEX, 'h100, channel));
      b0 = followed(env.line_on(0, HELD_INDEX, 'h200, channel));
      a1 = followed(env.line_on(1, HELD_INDEX, 'h300, channel));
      b1 = followed(env.line_on(1, HELD_INDEX, 'h400, channel));
      env.agent[0].push(OP_RDO, a0);
      env.agent[0].push(OP_RDS, b0);
      env.agent[1].push(OP_RDO, a1);
      env.agent[1].push(OP_RDS, b1);
      env.wait_idle(0);
      env.wait_idle(1);

      // host 0 below its minimum, snooped by host 1
      rate = hdr("EDG_RATE_ONE_LINE") / 10;
      for (int c = 0; c < env.channels; c++) env.write(edg_host_min_rate_reg(0, c), rate);
      env.commit();
      env.agent[0].min_rate_set = 1'b1;
      env.cycles(200);
      clear_snoop_classes();
      env.agent[1].push(OP_RD, a0);
      env.wait_idle(1);
      data = env.agent[1].new_data();
      env.agent[1].push_data(OP_WR, b0, data);
      env.wait_idle(1);
      env.wait_idle(0);
      env.cycles(20);
      expect_snoop_classes({what, ", below minimum"}, 0, 0);

      // host 1 capped, snooped by host 0
      env.read(env.hreg(1, "EDG_HREG_MAX_DEPTH"), depth);
      env.write(env.hreg(1, "EDG_HREG_MAX_DEPTH"), 0);
      env.commit();
      env.cycles(20);
      clear_snoop_classes();
      env.agent[0].push(OP_RD, a1);
      env.wait_idle(0);
      data = env.agent[0].new_data();
      env.agent[0].push_data(OP_WR, b1, data);
      env.wait_idle(0);
      env.wait_idle(1);
      env.cycles(20);
      expect_snoop_classes({what, ", capped"}, 1, 2);
      env.write(env.hreg(1, "EDG_HREG_MAX_DEPTH"), depth);
      env.commit();
      env.cycles(20);
      snoop_watch = 1'b0;
      $display("%s: snoops of host 0 at class 0 and of host 1 at class 2 seen", what);

      // a set of the channel per host, its ways and two misses
      // Every line gets a bucket of its own both by pool line and by channel line, because a
      // second miss was seen held until the release when its channel line shared the bucket of a
      // held read in the large build.
      base_set = random_below(env.filter_sets);
      tag = 1;
      for (int h = 0; h < env.hosts; h++) begin
        int set_number;
        set_number = (base_set + h) % env.filter_sets;
        fills[h].delete();
        misses[h].delete();
        while (fills[h].size() + misses[h].size() < ways + 2) begin
          longint line;
          int     bucket;
          int     shifted;
          line   = set_line(h, set_number, tag++, channel);
          bucket = bucket_of(env.pool_line(h, line));
          shifted = bucket_of(env.pool_line(h, line) >> env.channel_bits);
          if (buckets.exists(bucket) || channel_buckets.exists(shifted)) continue;
          buckets[bucket] = 1;
          channel_buckets[shifted] = 1;
          void'(followed(line));
          if (fills[h].size() < ways) fills[h].push_back(line);
          else misses[h].push_back(line);
        end
      end

      // capture, with the start walk clearing the lines above
      trace_arm(1'b1, what);
      start = cycle_now;
      forever begin
        read_status(status);
        if (status_bit(status, "CAPTURING")) break;
        if (cycle_now - start > 4000) begin
          tb_error($sformatf("%s: TRACE_STATUS 0x%03x, capture not started", what, status));
          break;
        end
      end

      // every way of each host's set taken
      for (int h = 0; h < env.hosts; h++)
        foreach (fills[h][i]) env.agent[h].push(OP_RDS, fills[h][i]);
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h);
      env.cycles(20);
      filter_count(channel, "EDG_FREG_VICTIMS", victims_before);
      filter_count(channel, "EDG_FREG_EVICTIONS", evictions_before);
      if (victims_before != evictions_before)
        tb_error($sformatf("%s: %0d victims and %0d evictions on channel %0d before the misses",
                           what, victims_before, evictions_before, channel));

      // the lines in ways 0 and 1 read and held at memory, then two misses that make them victims
      for (int h = 0; h < env.hosts; h++)
        for (int i = 0; i < 2; i++) edg_mem_hold_line(channel, env.pool_line(h, fills[h][i]));
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].push(OP_RD, fills[h][0]);
        env.agent[h].push(OP_RD, fills[h][1]);
        env.agent[h].push(OP_RDS, misses[h][0]);
        env.agent[h].push(OP_RDS, misses[h][1]);
      end

      // every slot takes a victim, and none is evicted while the reads are held
      start = cycle_now;
      forever begin
        filter_count(channel, "EDG_FREG_VICTIMS", victims);
        if (victims - victims_before >= slots && edg_mem_held_ready(channel, cycle_now) >= slots)
          break;
        if (cycle_now - start > 4000) begin
          tb_error($sformatf("%s: %0d victims made and %0d held reads at memory after 4000 cycles, expected %0d",
                             what, victims - victims_before, edg_mem_held_ready(channel, cycle_now),
                             slots));
          break;
        end
      end
      env.cycles(200);
      filter_count(channel, "EDG_FREG_VICTIMS", victims);
      filter_count(channel, "EDG_FREG_EVICTIONS", evictions);
      if (victims - victims_before != slots || evictions != evictions_before)
        tb_error($sformatf("%s: %0d victims made and %0d evicted with every victim line in flight, expected %0d and 0",
                           what, victims - victims_before, evictions - evictions_before, slots));
      for (int h = 0; h < env.hosts; h++)
        if (env.agent[h].outstanding != 2)
          tb_error($sformatf("%s: host %0d has %0d requests outstanding, expected its two held reads",
                             what, h, env.agent[h].outstanding));

      // the reads answered, then every victim evicted with SNP_INV to its host
      released = cycle_now + 2;
      edg_mem_release_held(channel, released);
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h);
      start = cycle_now;
      forever begin
        filter_count(channel, "EDG_FREG_EVICTIONS", evictions);
        if (evictions - evictions_before >= slots) break;
        if (cycle_now - start > 4000) begin
          tb_error($sformatf("%s: %0d of %0d victims evicted 4000 cycles after the release", what,
                             evictions - evictions_before, slots));
          break;
        end
      end
      env.cycles(100);
      for (int h = 0; h < env.hosts; h++)
        for (int i = 0; i < 2; i++) begin
          int count;
          count = 0;
          foreach (env.agent[h].snoops_seen[j])
            if (env.agent[h].snoops_seen[j].line == fills[h][i] &&
                env.agent[h].snoops_seen[j].cycle >= released) begin
              count++;
              if (env.agent[h].snoops_seen[j].opcode != RSP_SNP_INV)
                tb_error($sformatf("%s: host %0d got snoop opcode %0d for its victim line 0x%09x",
                                   what, h, env.agent[h].snoops_seen[j].opcode, fills[h][i]));
            end
          if (count != 1)
            tb_error($sformatf("%s: host %0d got %0d snoops for victim line 0x%09x after the release, expected 1",
                               what, h, count, fills[h][i]));
        end
      $display("%s: %0d victims held on channel %0d, evicted after the release in cycle %0d", what,
               slots, channel, released);

      trace_stop();
      trace_wait_stopped(20000, what);
      quiesce();
      env.finish(what);
    endtask

    function int snoop_total();
      int total;
      total = 0;
      for (int h = 0; h < env.hosts; h++) total += env.agent[h].snoops_seen.size();
      return total;
    endfunction

    function int snoops_of_line(int host, longint line, longint from);
      int count;
      count = 0;
      foreach (env.agent[host].snoops_seen[i])
        if (env.agent[host].snoops_seen[i].line == line && env.agent[host].snoops_seen[i].cycle >= from)
          count++;
      return count;
    endfunction

    // Host 0 owns a line and sends RDS, RDO, WRM and WR to it. The ordered model gives each
    // step's state before and after, and no step of an owner snoops anyone.
    task owner_requests();
      string      what;
      int         channel;
      int         steps    [6];
      int         owner;
      int         snoops_before;
      longint     line;
      longint     pool;
      bit [511:0] data;
      what = "coherent_owner_requests";
      env.quiet_settings();
      env.bring_up();
      env.add_coherent_extent((1 << env.hosts) - 1, OWNER_INDEX, OWNER_POOL);
      edg_model_coherent_ordered(1);
      channel = random_below(env.channels);
      line = followed(env.line_on(0, OWNER_INDEX, env.random_offset(), channel));
      pool = env.pool_line(0, line);
      steps = '{OP_RDO, OP_RDS, OP_RDO, OP_WRM, OP_RDO, OP_WR};

      foreach (steps[i]) begin
        string step_name;
        step_name = $sformatf("%s, step %0d (opcode %0d)", what, i, steps[i]);
        owner = edg_model_filter_owner(pool);
        if (owner != ((i == 0 || steps[i-1] == OP_WRM) ? -1 : 0))
          tb_error($sformatf("%s: the model has owner %0d before the step", step_name, owner));
        snoops_before = snoop_total();
        data = env.agent[0].new_data();
        if (steps[i] == OP_WRM) env.agent[0].push_data(OP_WRM, line, data, 64'h00FF_00FF_00FF_00FF);
        else env.agent[0].push_data(steps[i], line, data);
        env.wait_idle(0);
        env.cycles(20);
        if (snoop_total() != snoops_before)
          tb_error($sformatf("%s: %0d snoops at the ports, the table gives none", step_name,
                             snoop_total() - snoops_before));
        owner = edg_model_filter_owner(pool);
        if ((steps[i] == OP_WRM || steps[i] == OP_WR) ?
            edg_model_filter_holders(pool) != 0 : owner != 0)
          tb_error($sformatf("%s: the model has holders 0x%0x and owner %0d after the step",
                             step_name, edg_model_filter_holders(pool), owner));
      end

      // the line is absent, so another host's read snoops nobody and returns the WR's data
      if (env.hosts > 1) begin
        snoops_before = snoop_total();
        env.agent[1].push(OP_RD, line);
        env.wait_idle(1);
        env.cycles(20);
        if (snoop_total() != snoops_before)
          tb_error($sformatf("%s: %0d snoops for a read of an absent line", what,
                             snoop_total() - snoops_before));
        env.expect_data(1, data, {what, ", read by host 1"});
      end
      if (edg_model_expected_snoops() != 0)
        tb_error($sformatf("%s: the model still expects %0d snoops", what,
                           edg_model_expected_snoops()));
      env.finish(what);
    endtask

    // A replay start walks every filter before its first record. With an owned and modified line
    // of host 0 and a shared line of the last host cached, an empty replay evicts both: each
    // holder gets one SNP_INV and the owner's store reaches memory.
    task replay_start_walk();
      string      what;
      int         channel;
      int         last;
      longint     owned_line;
      longint     shared_line;
      longint     started;
      bit [511:0] stored;
      what = "coherent_replay_start_walk";
      env.quiet_settings();
      env.bring_up();
      trace_setup();
      env.add_coherent_extent((1 << env.hosts) - 1, OWNER_INDEX, OWNER_POOL);
      channel = random_below(env.channels);
      last = env.hosts - 1;
      owned_line = followed(env.line_on(0, OWNER_INDEX, 'h100 << env.channel_bits, channel));
      shared_line = followed(env.line_on(last, OWNER_INDEX, 'h200 << env.channel_bits, channel));
      env.agent[0].push(OP_RDO, owned_line);
      env.wait_idle(0);
      env.agent[0].silent_store(owned_line);
      stored = env.agent[0].cache_get(owned_line).data;
      env.agent[last].push(OP_RDS, shared_line);
      env.wait_idle(last);
      env.cycles(20);

      // the walk visits every set, so on the large build it outlasts the empty replay
      started = cycle_now;
      start_empty_replay(what);
      while ((snoops_of_line(0, owned_line, started) == 0 ||
              snoops_of_line(last, shared_line, started) == 0) &&
             cycle_now - started < 4 * env.filter_sets + 2000)
        env.cycles(20);
      env.cycles(200);
      if (snoops_of_line(0, owned_line, started) != 1)
        tb_error($sformatf("%s: host 0 got %0d snoops of its owned line after the start, expected 1",
                           what, snoops_of_line(0, owned_line, started)));
      if (snoops_of_line(last, shared_line, started) != 1)
        tb_error($sformatf("%s: host %0d got %0d snoops of its shared line after the start, expected 1",
                           what, last, snoops_of_line(last, shared_line, started)));
      if (env.agent[0].cache_get(owned_line).state != LINE_NONE ||
          env.agent[last].cache_get(shared_line).state != LINE_NONE)
        tb_error($sformatf("%s: a line is still held after the start walk", what));

      // memory holds the owner's store
      env.agent[last].push(OP_RD, owned_line);
      env.wait_idle(last);
      env.expect_data(last, stored, {what, ", read of the written-back line"});
      env.finish(what);
    endtask

    // a line of the channel whose bucket no line of the list uses
    function longint line_clear_of(longint taken[$]);
      longint line;
      for (int tries = 0; tries < 256; tries++) begin
        bit clash;
        line  = line_x();
        clash = 1'b0;
        foreach (taken[i]) if (bucket_of(pool(line)) == bucket_of(pool(taken[i]))) clash = 1'b1;
        if (!clash) return line;
      end
      tb_error("no line of a free bucket found on the channel");
      return line;
    endfunction

    // X passes the address gate, the reads of Y commit under the rule and pile up behind it, and a
    // second X commits in live mode after the stop. X's R then wakes the second X while Y still
    // waits to issue, so strict issue must hold the woken command back.
    task strict_wake();
      rule_bring_up();
      for (int round = 0; round < 2; round++) begin
        string         what;
        longint        x;
        longint        y        [$];
        longint        taken    [$];
        longint        start;
        longint        opened;
        rule_command_t first;
        rule_command_t second;
        rule_command_t strict   [STRICT_READS];
        bit            found;
        bit            placed;
        what = $sformatf("capture_rule_strict_wake round %0d", round);
        x    = line_x();
        taken.push_back(x);
        y.delete();
        for (int i = 0; i < STRICT_READS; i++) begin
          y.push_back(line_clear_of(taken));
          taken.push_back(y[i]);
        end

        capture_defaults();
        trace_arm(1'b1, what);
        env.cycles(40);
        sent_under_rule = 0;

        edg_mem_address_gate(channel, 1);
        mark_sends();
        start = cycle_now + 20;
        send(host_a, round == 0 ? OP_RD : OP_WR, x, start);
        for (int i = 0; i < STRICT_READS; i++) send(host_b, OP_RD, y[i], start + 1 + i);
        env.agent[host_a].push(round == 0 ? OP_WR : OP_RD, x, '1, 1'b0, start + 2);

        // stop once every Y has committed, long before X's R or B
        wait_until(start + UNLOADED + 2 * STRICT_READS + 4);
        trace_stop();

        open_after_answer(x, start, what, opened);
        if (edg_trace_result(channel, RESULT_COMMITS) != sent_under_rule)
          tb_error($sformatf(
                   "%s: %0d commits logged on channel %0d, X and the %0d reads of Y are meant to commit under the rule",
                   what, edg_trace_result(channel, RESULT_COMMITS), channel, STRICT_READS));

        // X answered behind the closed gate, and everything else presented after it opened
        find({what, ", X"}, x, start, first, found);
        if (!found) continue;
        expect_placed({what, ", X"}, first, start);
        placed = first.done >= 0 && first.done < opened;
        for (int i = 0; i < STRICT_READS; i++) begin
          find($sformatf("%s, Y%0d", what, i), y[i], start, strict[i], found);
          if (!found) placed = 1'b0;
          else if (strict[i].issued < opened) placed = 1'b0;
        end
        find({what, ", second X"}, x, first.issued + 1, second, found);
        if (!found) continue;
        if (!placed || second.issued < opened)
          tb_error($sformatf(
                   "%s: X answered in cycle %0d and the gate opened in %0d, so the reads of Y did not wait at the gate",
                   what, first.done, opened));
        expect_held({what, ", second X"}, second, first);

        // the reads of Y in commit order, and the woken second X behind all of them
        for (int i = 1; i < STRICT_READS; i++)
          if (strict[i].issued <= strict[i-1].issued)
            tb_error($sformatf("%s: Y%0d presented in cycle %0d, not after Y%0d in cycle %0d", what,
                               i, strict[i].issued, i - 1, strict[i-1].issued));
        for (int i = 0; i < STRICT_READS; i++)
          if (second.issued < strict[i].issued)
            tb_error($sformatf(
                     "%s: the second X, woken after the rule ended, was presented in cycle %0d ahead of Y%0d, committed under it, in cycle %0d",
                     what, second.issued, i, strict[i].issued));
        $display("%s: X answered in cycle %0d, gate opened in %0d, Y from %0d to %0d, second X in %0d",
                 what, first.done, opened, strict[0].issued, strict[STRICT_READS-1].issued,
                 second.issued);
      end
      env.finish("capture_rule_strict_wake");
    endtask

    // The last line of one channel's log holds its last commit and the stop record, and the region
    // line after it fails its log read, which is held at memory. The host of the last commit sends
    // it close to the cycle in which that read is answered, at an offset stepped from one replay to
    // the next, so that in some replay the stop record ends the channel while the marked line
    // waits behind it.
    task stop_before_marked();
      string  what;
      int     channel;
      int     total;
      int     owner;
      longint last;
      bit [127:0] records[$];
      what    = "replay_stop_before_marked";
      channel = env.channels - 1;
      edg_mem_config(100, 24, 150, 150);
      env.bring_up();
      trace_setup();

      // streams of one channel, trimmed so that the last line holds one commit and the stop
      make_streams(env.hosts == 8 ? 12 : 40, 400, 300, 1'b0, 1'b1, channel);
      total = 0;
      for (int h = 0; h < env.hosts; h++) total += streams[h].size();
      while (total % 4 != 0) begin
        void'(streams[0].pop_back());
        total--;
      end
      capture_streams(300, 4, 200000);
      match_owners();
      if (captured[channel].size() != total)
        tb_error($sformatf("%s: channel %0d committed %0d of the %0d requests sent to it", what,
                           channel, captured[channel].size(), total));
      last = edg_trace_spill_count(channel) - 1;
      read_log(channel, int'(last) + 1, records);
      if (record_field(records[4*last], "TYPE") != rh("EDG_RECORD_COMMIT") ||
          record_field(records[4*last+1], "TYPE") != rh("EDG_RECORD_STOP"))
        tb_error($sformatf("%s: region line %0d of channel %0d holds record types %0d and %0d, not a commit and the stop",
                           what, last, channel, record_field(records[4*last], "TYPE"),
                           record_field(records[4*last+1], "TYPE")));
      owner = captured_host[channel][total-1];
      if (captured_index[channel][total-1] != streams[owner].size() - 1)
        tb_error($sformatf("%s: the last commit is request %0d of host %0d, not its last", what,
                           captured_index[channel][total-1], owner));

      for (int delay = -4; delay < 6; delay++)
        stop_before_marked_replay($sformatf("%s, delay %0d", what, delay), channel, total, owner,
                                  last, delay);
      env.finish("replay_stop_before_marked");
    endtask

    task stop_before_marked_replay(string what, int channel, int total, int owner, longint last,
                                   int delay);
      int         lengths[4];
      longint     start;
      longint     answer;
      int         value;
      int         late;
      request_t   held;
      request_t   requests[$];
      bit [127:0] expected;
      edg_mem_config(100, 24, 0, 0);
      start = cycle_now;
      while (log_outstanding() != 0 && cycle_now - start < 5000) @(posedge env.ctrl.clk);
      void'(edg_mem_restore(cycle_now));
      edg_mem_fault(channel, edg_log_address(last + 1), 0, hdr("EDG_AXI_RESP_SLVERR"), 0,
                    FAULT_DATA_KEEP);
      edg_mem_hold_line(channel, log_pool(channel, last + 1));
      for (int c = 0; c < 4; c++) lengths[c] = c < env.channels ? captured[c].size() : 0;
      lengths[channel] = total + 16;
      set_lengths(lengths);
      clear_irqs();
      replay_start();
      if (edg_replay_predict(cycle_now) != -1)
        tb_error($sformatf("%s: the model expects channel %0d to diverge", what,
                           edg_replay_predict(cycle_now)));
      if (edg_replay_commits(channel) != total)
        tb_error($sformatf("%s: the model replays %0d commit records on channel %0d, the capture has %0d",
                           what, edg_replay_commits(channel), channel, total));

      // every request but the last commit
      for (int h = 0; h < env.hosts; h++) begin
        requests = streams[h];
        if (h == owner) held = requests.pop_back();
        env.agent[h].reissue_pause_at = -1;
        env.agent[h].record_stream(cycle_now);
        env.agent[h].reissue(requests, 300, 4, env.agent[h].rsp_credit_permille,
                             env.agent[h].rsp_credit_target);
      end
      start = cycle_now;
      while (axi_commands[channel].size() < total - 1 ||
             edg_mem_held_ready(channel, cycle_now) == 0 || !env.agent[owner].reissue_done() ||
             env.agent[owner].queue.size() != 0) begin
        if (cycle_now - start > 100000) begin
          tb_error($sformatf("%s: %0d of %0d commands presented and %0d held log reads after %0d cycles",
                             what, axi_commands[channel].size(), total - 1,
                             edg_mem_held_ready(channel, cycle_now), cycle_now - start));
          break;
        end
        env.cycles(1);
      end
      env.cycles(40);
      if (axi_commands[channel].size() != total - 1)
        tb_error($sformatf("%s: channel %0d presented %0d commands before the last commit was sent, the log holds %0d before it",
                           what, channel, axi_commands[channel].size(), total - 1));

      // the marked line's answer, then the last commit
      answer = cycle_now + 8;
      edg_mem_release_held(channel, answer);
      held.not_before = answer + delay;
      late            = env.agent[owner].late_sends;
      env.agent[owner].queue.push_back(held);

      wait_streams(200000, what);
      wait_replay_end(20000, value);
      start = cycle_now;
      while (log_outstanding() != 0 && cycle_now - start < 5000) @(posedge env.ctrl.clk);
      stop_recording();
      axi_logging = 1'b0;

      // done without a divergence, and the failed log read still reported
      expect_replay_status(0, 0, 1, 0, what);
      expect_irq(rh("EDG_IRQ_REPLAY_DONE") | rh("EDG_IRQ_REPLAY_DIVERGED") | hdr("EDG_IRQ_MEM_ERROR"),
                 rh("EDG_IRQ_REPLAY_DONE") | hdr("EDG_IRQ_MEM_ERROR"), what);
      if (edg_mem_faults_pending() != 0)
        tb_error($sformatf("%s: region line %0d of channel %0d was never read", what, last + 1,
                           channel));
      if (env.agent[owner].late_sends != late)
        tb_error($sformatf("%s: host %0d sent its last request after its placed cycle", what,
                           owner));
      edg_replay_record(expected);
      expect_divergence(expected, what);
      check_sequences(what);
      for (int h = 0; h < env.hosts; h++) check_responses(h, 0, what);
      $display("%s: the failed log read answered in cycle %0d, the last commit sent in %0d", what,
               answer, answer + delay);
    endtask

    // pool line of region line n of a channel, under the trace base that the model holds
    function longint log_pool(int channel, longint line);
      return longint'(edg_pkg::pool_line_of(edg_pkg::CHANNEL_ID_W'(channel),
                                            36'(edg_log_address(line) >> 6), env.channel_bits));
    endfunction

    // Two spill writes of one channel fail, and the B of the lower line is held until the higher
    // one has been taken, so the damaged line must move down.
    task damage_lowered();
      int     channel;
      int     irq;
      longint low;
      longint high;
      longint start;
      capture_bring_up();
      channel = env.channels - 1;
      low     = 3;
      high    = 6;

      edg_mem_fault(channel, edg_log_address(low), 1, hdr("EDG_AXI_RESP_SLVERR"), 0,
                    FAULT_DATA_KEEP);
      edg_mem_fault(channel, edg_log_address(high), 1, hdr("EDG_AXI_RESP_DECERR"), 0,
                    FAULT_DATA_KEEP);
      edg_mem_hold_line(channel, log_pool(channel, low));
      background(-1, 1'b1);
      trace_arm(1'b1, "damage lowered");

      // the higher line's B first
      start = cycle_now;
      while (edg_mem_held_ready(channel, cycle_now) == 0 ||
             edg_trace_damaged_line(channel, cycle_now) != high) begin
        if (cycle_now - start > 20000) begin
          tb_error($sformatf(
                   "damage lowered: after %0d cycles %0d held spill writes, the model holds line %0d of channel %0d",
                   cycle_now - start, edg_mem_held_ready(channel, cycle_now),
                   edg_trace_damaged_line(channel, cycle_now), channel));
          break;
        end
        env.cycles(1);
      end
      env.cycles(DAMAGE_SETTLE);
      check_damage("higher line failed");

      // then the lower one
      edg_mem_release_held(channel, cycle_now + 1);
      start = cycle_now;
      while (edg_trace_damaged_line(channel, cycle_now) != low && cycle_now - start < 400)
        env.cycles(1);
      if (edg_trace_damaged_line(channel, cycle_now) != low)
        tb_error($sformatf("damage lowered: the model holds line %0d of channel %0d after the held B, not %0d",
                           edg_trace_damaged_line(channel, cycle_now), channel, low));
      env.cycles(DAMAGE_SETTLE);
      check_damage("lower line failed last");

      env.cycles(1000);
      trace_stop();
      trace_wait_stopped(40000, "damage lowered");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "damage lowered");
      if (edg_mem_faults_pending() != 0)
        tb_error($sformatf("damage lowered: channel %0d never spilled region lines %0d and %0d",
                           channel, low, high));
      check_damage("damage lowered");
      env.read(hdr("EDG_REG_IRQ_STATUS"), irq);
      if ((irq & hdr("EDG_IRQ_MEM_ERROR")) == 0)
        tb_error("damage lowered: IRQ_STATUS.mem_error is clear after failed spill writes");
      env.write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_MEM_ERROR"));
      env.finish("trace_damage_lowered");
    endtask

    // The B of region line 0 is held while one channel spills 4096 more lines, so the write of
    // line 4096, which takes the same index, must wait for it with a full ring behind it.
    task spill_write_waits();
      string  what;
      int     channel;
      int     held_id;
      longint start;
      longint quiet_from;
      longint quiet_commands;
      longint released;
      longint answered;
      longint written;
      longint commits;
      longint lines;
      what    = "trace_spill_write_waits";
      channel = env.channels - 1;
      env.quiet_settings();
      edg_mem_config(20, 8, 0, 0);
      env.bring_up();
      trace_setup();
      capture_defaults();
      edg_mem_hold_line(channel, log_pool(channel, 0));

      // every host saturates the one channel
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].target_channel = channel;
        saturate(h);
      end
      env.cycles(500);
      trace_arm(1'b1, what);

      // lines 0 to 4095 at memory, every B in but the held one
      start = cycle_now;
      while (edg_trace_spill_count(channel) < WAITING_LINE || axi_log_outstanding[channel] != 1) begin
        if (edg_trace_spill_count(channel) > WAITING_LINE || cycle_now - start > 200000) break;
        env.cycles(1);
      end
      if (edg_trace_spill_count(channel) != WAITING_LINE || axi_log_outstanding[channel] != 1)
        tb_error($sformatf("%s: channel %0d at %0d spill writes with %0d log commands open, after %0d cycles",
                           what, channel, edg_trace_spill_count(channel),
                           axi_log_outstanding[channel], cycle_now - start));
      $display("%s: region lines 0 to %0d written by cycle %0d", what, WAITING_LINE - 1, cycle_now);

      // the ring fills behind the waiting write, and the lossless hold then stops the hosts
      start          = cycle_now;
      quiet_commands = edg_mem_count(channel, COUNT_COMMANDS);
      quiet_from     = cycle_now;
      do begin
        env.cycles(1);
        if (edg_mem_count(channel, COUNT_COMMANDS) != quiet_commands) begin
          quiet_commands = edg_mem_count(channel, COUNT_COMMANDS);
          quiet_from     = cycle_now;
        end
        if (edg_trace_spill_count(channel) != WAITING_LINE || axi_log_outstanding[channel] != 1) begin
          tb_error($sformatf("%s: region line %0d written in cycle %0d, %0d cycles into the wait, with the B of line 0 held",
                             what, WAITING_LINE, cycle_now, cycle_now - start));
          break;
        end
      end while (cycle_now - quiet_from < WAIT_HELD && cycle_now - start < 200000);
      if (cycle_now - quiet_from < WAIT_HELD)
        tb_error($sformatf("%s: host commands still reach memory %0d cycles into the wait", what,
                           cycle_now - start));
      $display("%s: the write of line %0d waited %0d cycles, the last %0d with no host command",
               what, WAITING_LINE, cycle_now - start, cycle_now - quiet_from);

      // the held B, then the waiting write
      held_id = -1;
      for (int id = 0; id < 256; id++) if (axi_log_id[channel][id]) held_id = id;
      released = cycle_now + 1;
      edg_mem_release_held(channel, released);
      answered = -1;
      written  = -1;
      start    = cycle_now;
      while (written < 0 && cycle_now - start < 5000) begin
        env.cycles(1);
        if (answered < 0 && held_id >= 0 && !axi_log_id[channel][held_id]) answered = cycle_now;
        if (edg_trace_spill_count(channel) > WAITING_LINE) written = cycle_now;
      end
      if (written < 0 || answered < 0 || written <= answered)
        tb_error($sformatf("%s: B of region line 0 (id %0d) seen in cycle %0d and the write of line %0d in cycle %0d, after the release in cycle %0d",
                           what, held_id, answered, WAITING_LINE, written, released));
      $display("%s: released in cycle %0d, B of line 0 in cycle %0d, AW of line %0d in cycle %0d",
               what, released, answered, WAITING_LINE, written);

      // the ring drains under load, then the capture ends with every host idle
      env.cycles(3000);
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b0);
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h, 60000);
      trace_stop();
      trace_wait_stopped(60000, what);
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), what);

      // every request of the channel logged, four records a line with the start and stop
      commits = edg_trace_result(channel, RESULT_COMMITS);
      lines   = edg_trace_result(channel, RESULT_LINES);
      if (commits != edg_trace_result(channel, RESULT_POST_CUT))
        tb_error($sformatf("%s: %0d commit records on channel %0d, the model has %0d requests after the cut",
                           what, commits, channel, edg_trace_result(channel, RESULT_POST_CUT)));
      if (edg_trace_result(channel, RESULT_LOST) != 0 || edg_trace_result(channel, RESULT_GAPS) != 0)
        tb_error($sformatf("%s: %0d records lost in %0d gaps in lossless mode", what,
                           edg_trace_result(channel, RESULT_LOST),
                           edg_trace_result(channel, RESULT_GAPS)));
      if (lines != (commits + 5) / 4 || lines <= WAITING_LINE)
        tb_error($sformatf("%s: %0d lines spilled for %0d commit records", what, lines, commits));
      if (edg_trace_result(channel, RESULT_RING_MOST) < ring_lines - 4)
        tb_error($sformatf("%s: the ring held at most %0d of %0d lines", what,
                           edg_trace_result(channel, RESULT_RING_MOST), ring_lines));
      if (status_bit(last_status, "LOST") || status_bit(last_status, "DAMAGED"))
        tb_error($sformatf("%s: TRACE_STATUS 0x%03x after a lossless capture", what, last_status));
      env.finish("trace_spill_write_waits");
    endtask

    function bit status_is(int value, int busy, int done, int code = -1);
      return env.field(value, "EDG_EXT_STATUS_BUSY") == busy &&
          env.field(value, "EDG_EXT_STATUS_DONE") == done &&
          (code < 0 || env.field(value, "EDG_EXT_STATUS_CODE") == code);
    endfunction

    function void apb_setup(int address, int wdata);
      env.apb.vif.psel    = 1'b1;
      env.apb.vif.penable = 1'b0;
      env.apb.vif.pwrite  = 1'b1;
      env.apb.vif.paddr   = 16'(address);
      env.apb.vif.pwdata  = wdata;
      env.apb.vif.pstrb   = 4'hF;
      env.apb.vif.pprot   = 3'b000;
    endfunction

    task apb_access(output longint access);
      env.apb.vif.penable = 1'b1;
      access = cycle_now;
      @(posedge env.ctrl.clk);
      if (env.apb.vif.pready !== 1'b1 || env.apb.vif.pslverr !== 1'b0)
        tb_error($sformatf("EXT_CMD write in cycle %0d: PREADY %b, PSLVERR %b", access,
                           env.apb.vif.pready, env.apb.vif.pslverr));
      @(negedge env.ctrl.clk);
    endtask

    // The driver leaves an idle cycle after every transfer, so the two EXT_CMD writes are driven
    // here to allow a gap of two cycles, back to back. A gap of 0 writes the first command only.
    task command_pair(int first, int second, longint first_at, int gap, output longint first_access,
                      output longint second_access);
      @(negedge env.ctrl.clk);
      while (cycle_now < first_at - 1) @(negedge env.ctrl.clk);
      if (cycle_now != first_at - 1)
        tb_error($sformatf("EXT_CMD write planned for cycle %0d, setup phase in %0d", first_at,
                           cycle_now));
      apb_setup(hdr("EDG_REG_EXT_CMD"), first);
      @(negedge env.ctrl.clk);
      apb_access(first_access);
      second_access = -1;
      if (gap != 0) begin
        if (gap > 2) begin
          env.apb.idle();
          repeat (gap - 2) @(negedge env.ctrl.clk);
        end
        apb_setup(hdr("EDG_REG_EXT_CMD"), second);
        @(negedge env.ctrl.clk);
        apb_access(second_access);
      end
      env.apb.idle();
    endtask

    // One command A on the ending extent and, gap cycles after its EXT_CMD write, command B on the
    // same owners and entry registers. A release is held open by a read of the owner in flight.
    task ending_round(bit release_first, int gap, output ending_position_t position);
      string      what;
      int         owners;
      int         pool;
      int         first;
      int         second;
      int         value;
      int         errors_before;
      int         late_before;
      bit         mapped;
      longint     line;
      longint     first_at;
      longint     second_access;
      longint     start;
      bit [511:0] data;
      owners   = 1 << ENDING_HOST;
      pool     = release_first ? TAKEOVER_POOL : ENDING_POOL;
      first    = release_first ? hdr("EDG_EXT_CMD_RELEASE") : hdr("EDG_EXT_CMD_ADD");
      second   = release_first ? hdr("EDG_EXT_CMD_ADD") : hdr("EDG_EXT_CMD_RELEASE");
      line     = (longint'(ENDING_INDEX) << 24) | (ending_offset & 'hFFFFFF);
      what     = $sformatf("extent_refusal_at_end, %s, gap %0d", release_first ? "release" : "add",
                           gap);
      position = '{default: 0};
      position.gap = gap;
      position.expected_second = -1;

      // the first pool extent marked, so a read through the wrong extent cannot match the model
      if (release_first) begin
        env.add_extent(owners, ENDING_INDEX, ENDING_POOL, 1'b1, 1'b1, 1'b0);
        data = env.agent[ENDING_HOST].new_data();
        env.agent[ENDING_HOST].push_data(OP_WR, line, data);
        env.wait_idle(ENDING_HOST);
      end

      // A, with B on the same registers
      env.extent_setup(first, owners, ENDING_INDEX, pool, 1'b1, 1'b1, position.expected_first);
      first_at = cycle_now + 8;
      late_before = env.agent[ENDING_HOST].late_sends;
      if (release_first) env.agent[ENDING_HOST].push(OP_RD, line, '1, 1'b0, first_at - DRAIN_LEAD);
      command_pair(first, second, first_at, gap, position.first_access, second_access);
      edg_model_ext_armed(position.first_access);

      if (gap != 0) begin
        env.read(hdr("EDG_REG_EXT_STATUS"), position.status_after);
        env.read(hdr("EDG_REG_IRQ_STATUS"), value);
        position.irq_after = (value & hdr("EDG_IRQ_EXTENT_DONE")) != 0;
        env.write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_EXTENT_DONE"));
      end

      // settle, then hold still
      position.last_busy = -1;
      start = cycle_now;
      forever begin
        env.read(hdr("EDG_REG_EXT_STATUS"), value);
        if (status_is(value, 0, 1)) break;
        position.busy_after_clear = 1'b1;
        position.last_busy = env.apb.access_cycle;
        if (cycle_now - start > 4000) begin
          tb_error($sformatf("%s: EXT_STATUS 0x%08x, no command ended", what, value));
          break;
        end
      end
      position.status_settled = value;
      env.cycles(40);
      env.read(hdr("EDG_REG_EXT_STATUS"), position.status_later);
      env.read(hdr("EDG_REG_IRQ_STATUS"), value);
      position.irq_later = (value & hdr("EDG_IRQ_EXTENT_DONE")) != 0;
      env.write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_EXTENT_DONE"));
      env.wait_idle(ENDING_HOST);
      if (env.agent[ENDING_HOST].late_sends != late_before)
        tb_error($sformatf("%s: the read holding the drain was not sent in cycle %0d", what,
                           first_at - DRAIN_LEAD));

      // A applies in every case, B only when it was not refused
      position.accepted = gap != 0 && !(status_is(position.status_after, 0, 1,
          hdr("EDG_EXT_STATUS_NOT_READY")) || status_is(position.status_after, 1, 1,
          hdr("EDG_EXT_STATUS_NOT_READY")));
      edg_model_ext_settled(env.apb.access_cycle);
      edg_model_ext_end(position.first_access + 5);
      if (position.accepted) begin
        position.expected_second = edg_model_ext_begin(second, owners, ENDING_INDEX, pool, 1, 1,
                                                       env.init_done, cycle_now);
        edg_model_ext_armed(second_access);
        if (env.field(position.status_settled, "EDG_EXT_STATUS_CODE") != position.expected_second)
          tb_error($sformatf("%s: B was taken and ended with EXT_STATUS 0x%08x, the model expects code %0d",
                             what, position.status_settled, position.expected_second));
        edg_model_ext_settled(env.apb.access_cycle);
        edg_model_ext_end(second_access + 5);
      end

      // the map as the model has it, seen by the owner
      mapped = edg_model_pool_line(ENDING_HOST, line) >= 0;
      env.extent_pool[ENDING_HOST][ENDING_INDEX] = mapped ?
          int'(edg_model_pool_line(ENDING_HOST, line) >> 24) : -1;
      errors_before = env.agent[ENDING_HOST].errors_seen;
      env.agent[ENDING_HOST].push(OP_RD, line);
      env.wait_idle(ENDING_HOST);
      if ((env.agent[ENDING_HOST].errors_seen != errors_before) == mapped)
        tb_error($sformatf("%s: a read of index %0d answered %s, the model has the entry %s", what,
                           ENDING_INDEX, mapped ? "ERR" : "DATA", mapped ? "mapped" : "clear"));
      if (mapped) env.release_extent(owners, ENDING_INDEX);

      $display("%s: B %s, EXT_STATUS 0x%02x after B, 0x%02x settled, extent_done %0d then %0d, busy seen until %0d",
               what, gap == 0 ? "not written" : position.accepted ? "taken" : "refused",
               position.status_after, position.status_settled, position.irq_after,
               position.irq_later, position.last_busy);
    endtask

    // each position against the class it falls in, the class set by where B was first taken
    task judge_sweep(string what, ending_position_t positions[$]);
      int first_taken;
      int landed;
      int not_ready;
      not_ready   = hdr("EDG_EXT_STATUS_NOT_READY");
      first_taken = -1;
      landed      = 0;
      foreach (positions[i]) if (positions[i].accepted && first_taken < 0) first_taken = i;
      if (first_taken < 1) begin
        tb_error($sformatf("%s: the sweep from gap %0d to %0d does not hold a refused position followed by a taken one",
                           what, positions[0].gap, positions[$].gap));
        return;
      end
      foreach (positions[i]) begin
        ending_position_t position;
        string            where;
        position = positions[i];
        where = $sformatf("%s, gap %0d", what, position.gap);
        if (!position.irq_after)
          tb_error($sformatf("%s: IRQ_STATUS.extent_done clear after B", where));
        if (position.status_later != position.status_settled)
          tb_error($sformatf("%s: EXT_STATUS 0x%08x once settled, 0x%08x 40 cycles later", where,
                             position.status_settled, position.status_later));
        if (position.busy_after_clear && !position.irq_later)
          tb_error($sformatf("%s: a command ended after extent_done was cleared and did not set it",
                             where));
        if (!position.accepted && status_is(position.status_after, 0, 1, not_ready)) landed++;

        if (i >= first_taken) begin
          if (!position.accepted)
            tb_error($sformatf("%s: B refused with EXT_STATUS 0x%08x after B was taken at gap %0d",
                               where, position.status_after, positions[first_taken].gap));
          else if (!status_is(position.status_after, 1, 0) &&
                   !status_is(position.status_after, 0, 1, position.expected_second))
            tb_error($sformatf("%s: EXT_STATUS 0x%08x after B was taken, not busy or B's outcome %0d",
                               where, position.status_after, position.expected_second));
        end else if (i == first_taken - 1) begin
          if (!status_is(position.status_after, 0, 1, not_ready))
            tb_error($sformatf("%s: B refused as A ended, EXT_STATUS 0x%08x, expected busy clear, done set and NOT_READY",
                               where, position.status_after));
          if (position.status_settled != position.status_after)
            tb_error($sformatf("%s: EXT_STATUS 0x%08x after B and 0x%08x later, A's outcome shown",
                               where, position.status_after, position.status_settled));
          if (position.irq_later)
            tb_error($sformatf("%s: extent_done raised again after B's refusal", where));
        end else begin
          if (!status_is(position.status_after, 1, 1, not_ready))
            tb_error($sformatf("%s: B refused while A ran, EXT_STATUS 0x%08x, expected busy and done set with NOT_READY",
                               where, position.status_after));
          if (!status_is(position.status_settled, 0, 1, position.expected_first))
            tb_error($sformatf("%s: A ended with EXT_STATUS 0x%08x, expected its own outcome %0d",
                               where, position.status_settled, position.expected_first));
        end
      end
      $display("%s: B refused from gap %0d to %0d, taken from gap %0d, %0d position(s) in the meeting cycle",
               what, positions[0].gap, positions[first_taken-1].gap, positions[first_taken].gap,
               landed);
      if (landed == 0) tb_error($sformatf("%s: no position landed in the cycle A ended", what));
    endtask

    // B's EXT_CMD write swept around the end of A, first an add, then a release held by a read
    task refusal_at_end();
      ending_position_t calibration;
      ending_position_t positions   [$];
      int               gaps        [$];
      int               centre;
      env.quiet_settings();
      env.bring_up();
      ending_offset = env.random_offset();
      for (int kind = 0; kind < 2; kind++) begin
        string what;
        what = kind == 0 ? "extent_refusal_at_end, add" : "extent_refusal_at_end, release";
        ending_round(kind == 1, 0, calibration);
        if (calibration.last_busy < 0) begin
          tb_error($sformatf("%s: A alone was never seen busy", what));
          continue;
        end
        centre = int'(calibration.last_busy - calibration.first_access);

        // two early positions let extent_done be cleared before A ends, so A's own end must set it
        gaps.delete();
        gaps.push_back(centre - 24);
        gaps.push_back(centre - 16);
        for (int gap = centre - SWEEP_HALF; gap <= centre + SWEEP_HALF; gap++) gaps.push_back(gap);
        positions.delete();
        foreach (gaps[i]) begin
          ending_position_t position;
          if (gaps[i] < 2) continue;
          ending_round(kind == 1, gaps[i], position);
          positions.push_back(position);
        end
        judge_sweep(what, positions);
      end
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b1, 300);
      env.cycles(1000);
      env.finish("extent_refusal_at_end");
    endtask
  endclass

endpackage
