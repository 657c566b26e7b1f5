package edg_pool_tests_pkg;
  import edg_tb_pkg::*;
  import edg_env_pkg::*;
  import edg_tests_pkg::*;

  class edg_pool_tests extends edg_tests;

    function new(edg_env env);
      super.new(env);
    endfunction

    virtual task run(string name);
      case (name)
        "isolation_one_channel": isolation_one_channel();
        "release_race":          release_race();
        "restart_credits":       restart_credits();
        "inflight_limit":        inflight_limit();
        "extent_commands":       extent_commands();
        "extent_refusal_order":  extent_refusal_order();
        "counters":              counters();
        "read_latency":          read_latency();
        "single_host_rate":      single_host_rate();
        default:                 super.run(name);
      endcase
    endtask

    // An entry is held from its pick, six cycles before AR or AW, to four cycles after R or B. The
    // round trip at the port also counts the queueing that the entry limit causes, so entries over
    // it would always lie below the rate served.
    localparam int ENTRY_STAGES = 10;

    // one host alone against its port rate, 128 outstanding and its tracker entries
    task single_host_rate();
      longint window;
      int     entries;
      real    served;
      real    round_trip;
      real    memory_trip;
      real    entry_trip;
      real    port_rate;
      real    outstanding_rate;
      real    tracker_rate;
      real    ceiling;
      real    reached;
      string  bound;
      env.quiet_settings();
      edg_mem_config(100, 20, 0, 0);
      env.bring_up();
      saturate(0);
      env.cycles(3000);
      env.agent[0].start_measure();
      for (int c = 0; c < env.channels; c++) edg_mem_round_trip_restart(c);
      window = 20000;
      env.cycles(int'(window));
      env.agent[0].measure = 1'b0;
      served = real'(env.agent[0].served_lines) / real'(window);
      round_trip = env.agent[0].served_lines > 0 ?
          real'(env.agent[0].round_trip_sum) / real'(env.agent[0].served_lines) : 0.0;
      memory_trip = 0.0;
      for (int c = 0; c < env.channels; c++) memory_trip += edg_mem_round_trip_mean(c);
      memory_trip = memory_trip / real'(env.channels);
      entry_trip = memory_trip + real'(ENTRY_STAGES);
      entries = edg_tracker_host_most(env.trackers, env.hosts);

      port_rate = 1.0;
      outstanding_rate = round_trip > 0.0 ? real'(hdr("EDG_MAX_OUTSTANDING")) / round_trip : 0.0;
      tracker_rate = memory_trip > 0.0 ? real'(env.channels * entries) / entry_trip : 0.0;
      ceiling = port_rate;
      bound = "the port rate";
      if (outstanding_rate < ceiling) begin
        ceiling = outstanding_rate;
        bound   = "128 outstanding";
      end
      if (tracker_rate < ceiling) begin
        ceiling = tracker_rate;
        bound   = "the tracker entries";
      end
      reached = ceiling > 0.0 ? 100.0 * served / ceiling : 0.0;
      $display("single_host_rate: port rate %0.3f lines per cycle", port_rate);
      $display("single_host_rate: 128 outstanding over a round trip of %0.1f cycles, %0.3f",
               round_trip, outstanding_rate);
      $display(
          "single_host_rate: %0d tracker entries on each of %0d channels over an entry round trip of %0.1f cycles (memory %0.1f), %0.3f",
          entries, env.channels, entry_trip, memory_trip, tracker_rate);
      $display("single_host_rate: %0.3f lines per cycle against a ceiling of %0.3f set by %s",
               served, ceiling, bound);
      $display("FIGURE single_host_rate %0.1f 97", reached);
      if (ceiling <= 0.0) tb_error("single_host_rate: no round trip was measured");
      else if (reached < 97.0)
        tb_error($sformatf(
                 "single_host_rate: one host alone reached %0.1f%% of its ceiling", reached));
      env.finish("single_host_rate");
    endtask

    // one read at a time on an idle block: port to port, less the cycles from AR to R
    task read_latency();
      int stated;
      int least;
      int most;
      env.quiet_settings();
      edg_mem_config(100, 0, 0, 0);
      env.bring_up();
      stated = hdr("EDG_READ_LATENCY_CYCLES");
      least  = 1 << 30;
      most   = 0;
      env.agent[0].start_measure();
      for (int read = 0; read < 64; read++) begin
        int block;
        env.agent[0].push(0, env.agent[0].random_line());
        env.wait_idle(0);
        env.cycles(4);
        block = env.agent[0].latencies[$] -
            edg_mem_last_read_cycles(env.agent[0].latency_channels[$]);
        if (block < least) least = block;
        if (block > most) most = block;
      end
      $display("read_latency: %0d to %0d cycles through the block, memory excluded, stated %0d",
               least, most, stated);
      $display("FIGURE read_latency %0d %0d", most, stated);
      if (env.agent[0].latencies.size() != 64)
        tb_error($sformatf(
                 "read_latency: %0d reads measured, 64 sent", env.agent[0].latencies.size()));
      if (most > stated)
        tb_error($sformatf("read_latency: %0d cycles through the block, stated %0d", most, stated));
      env.finish("read_latency");
    endtask

    function int rate_lines(real lines_per_cycle);
      return int'(lines_per_cycle * real'(hdr("EDG_RATE_ONE_LINE")));
    endfunction

    // the victim reserves its whole rate across the channels, the aggressors crowd channel 0
    task isolation_one_channel();
      int     unloaded      [4];
      int     loaded        [4];
      int     unloaded_all;
      int     loaded_all;
      int     window;
      real    unloaded_rate;
      real    sent_rate;
      longint sent_before;
      env.quiet_settings();
      edg_mem_config(100, 20, 0, 0);
      env.bring_up();
      if (env.channels < 2) begin
        tb_error("isolation_one_channel needs more than one channel");
        env.finish("isolation_one_channel");
      end

      for (int c = 0; c < env.channels; c++) begin
        env.write(edg_host_min_rate_reg(0, c), rate_lines(0.8 / env.channels));
        for (int h = 1; h < env.hosts; h++)
        env.write(edg_host_min_rate_reg(h, c), rate_lines(0.4 / env.channels));
      end
      env.write(env.hreg(0, "EDG_HREG_TRACKER"), env.place(48, "EDG_HOST_TRACKER_RESERVE"
                ) | env.place(env.trackers, "EDG_HOST_TRACKER_CAP"));
      env.commit();
      for (int h = 0; h < env.hosts; h++) env.agent[h].min_rate_set = 1'b1;

      // unloaded figure
      env.agent[0].rsp_credit_target = 128;
      env.random_traffic(0, 1'b1, 800, 1000, 0);
      env.cycles(1000);
      env.agent[0].start_measure();
      sent_before = env.agent[0].sent;
      window = 8000;
      env.cycles(window);
      unloaded_rate = real'(env.agent[0].sent - sent_before) / real'(window);
      unloaded_all  = env.agent[0].latency_percentile(99);
      for (int c = 0; c < env.channels; c++) unloaded[c] = env.agent[0].latency_percentile(99, c);

      // seven aggressors on lines of channel 0 only
      for (int h = 1; h < env.hosts; h++) begin
        env.agent[h].target_channel = 0;
        saturate(h);
      end
      env.cycles(3000);
      env.agent[0].start_measure();
      sent_before = env.agent[0].sent;
      window = 20000;
      env.cycles(window);
      sent_rate  = real'(env.agent[0].sent - sent_before) / real'(window);
      loaded_all = env.agent[0].latency_percentile(99);
      for (int c = 0; c < env.channels; c++) loaded[c] = env.agent[0].latency_percentile(99, c);

      for (int c = 0; c < env.channels; c++)
        $display(
            "isolation_one_channel: channel %0d victim p99 %0d unloaded, %0d loaded",
            c,
            unloaded[c],
            loaded[c]
        );
      $display("isolation_one_channel: victim p99 %0d unloaded, %0d loaded", unloaded_all,
               loaded_all);
      $display("isolation_one_channel: victim sent %0.3f lines per cycle unloaded, %0.3f loaded",
               unloaded_rate, sent_rate);
      $display("FIGURE isolation_one_channel %0d 64", loaded_all - unloaded_all);
      if (unloaded_all < 0 || loaded_all < 0)
        tb_error("isolation_one_channel: the victim completed no reads");
      else if (loaded_all - unloaded_all > 64)
        tb_error($sformatf(
                 "isolation_one_channel: victim p99 grew by %0d cycles", loaded_all - unloaded_all
                 ));

      // held credits stop every channel, so a stall on channel 0 shows on the others too
      for (int c = 1; c < env.channels; c++)
        if (loaded[c] < 0 || loaded[c] - unloaded[c] > 64)
          tb_error($sformatf(
                   "isolation_one_channel: victim p99 on channel %0d went from %0d to %0d",
                   c,
                   unloaded[c],
                   loaded[c]
                   ));
      if (sent_rate < 0.95 * unloaded_rate)
        tb_error($sformatf(
                 "isolation_one_channel: the victim sent %0.3f lines per cycle, %0.3f unloaded",
                 sent_rate,
                 unloaded_rate
                 ));
      env.finish("isolation_one_channel");
    endtask

    // the old owner's requests at every offset around the release write, then a new owner
    task release_race();
      int             owner;
      int             heir;
      int             index_old;
      int             index_new;
      int             pool;
      int             expected;
      int             status;
      int             offset;
      int             op;
      int             late_before;
      longint         errors_before;
      bit             saw_new;
      string          new_map_offsets;
      int             offsets         [4];
      longint         lines           [4];
      longint         predicted;
      longint         start;
      bit     [511:0] written         [4];
      env.busy_settings();
      env.bring_up();
      owner     = 0;
      heir      = 1;
      index_old = 12;
      index_new = 13;
      pool      = 140;
      for (int i = 0; i < 4; i++) offsets[i] = env.random_offset();
      env.agent[owner].rsp_credit_permille = 1000;
      env.agent[owner].rsp_credit_target   = 128;
      env.write(env.hreg(owner, "EDG_HREG_MAX_RATE"), hdr("EDG_RATE_ONE_LINE") / 64);
      env.write(env.hreg(owner, "EDG_HREG_MAX_DEPTH"), 2);
      env.commit();
      for (int h = 2; h < env.hosts; h++) env.random_traffic(h, 1'b1, 300);

      for (int round = 0; round < 34; round++) begin
        offset = round % 17 - 8;
        op = (round + round / 17) % 3;
        env.add_extent(1 << owner, index_old, pool, 1'b1, 1'b1, 1'b0);
        for (int i = 0; i < 4; i++)
        lines[i] = env.line_on(owner, index_old, offsets[i], i % env.channels);

        // spend the bucket so that the requests wait in the channel queues
        for (int i = 0; i < 3; i++)
        env.agent[owner].push(OP_RD, random_line(owner, INDEX_PRIVATE_A, i % env.channels));
        env.agent[owner].push(OP_WR, lines[(round+1)%4]);
        start = cycle_now;
        while (env.agent[owner].queue.size() != 0 || env.agent[owner].held_read == 0 ||
               env.agent[owner].held_write == 0) begin
          @(posedge env.ctrl.clk);
          if (cycle_now - start > 4000) begin
            tb_error("release_race: the old owner never got its requests out");
            break;
          end
        end

        // the release write lands ten cycles from here, the request at the chosen offset
        env.extent_setup(hdr("EDG_EXT_CMD_RELEASE"), 1 << owner, index_old, 0, 1'b0, 1'b0,
                         expected);
        predicted = cycle_now + 10;
        late_before = env.agent[owner].late_sends;
        errors_before = env.agent[owner].errors_seen;
        env.agent[owner].push(op, lines[round%4], {edg_rand32(stream), edg_rand32(stream)}, 1'b0,
                              predicted + offset);
        repeat (8) @(negedge env.ctrl.clk);
        env.extent_issue(hdr("EDG_EXT_CMD_RELEASE"));
        if (env.apb.access_cycle != predicted)
          tb_error($sformatf(
                   "release_race: EXT_CMD access phase in cycle %0d, planned for %0d",
                   env.apb.access_cycle,
                   predicted
                   ));
        env.extent_wait(hdr("EDG_EXT_CMD_RELEASE"), 1 << owner, index_old, 0, expected, status);
        if (env.agent[owner].late_sends != late_before || env.agent[owner].queue.size() != 0)
          tb_error($sformatf("release_race: the request at offset %0d was not sent on time", offset
                   ));

        // an ERR means the request saw the cleared entry
        env.wait_idle(owner);
        saw_new = env.agent[owner].errors_seen != errors_before;
        if (saw_new) new_map_offsets = {new_map_offsets, $sformatf(" %0d", offset)};
        $display(
            "release_race: round %0d, opcode %0d at offset %0d saw the %s map, release took %0d cycles",
            round, op, offset, saw_new ? "new" : "old", env.command_cycles);
        env.extent_pool[owner][index_old] = -1;

        // the pool extent goes to the new owner at once, and the old owner keeps trying
        env.add_extent(1 << heir, index_new, pool, 1'b1, 1'b1, 1'b0);
        for (int i = 0; i < 4; i++) begin
          written[i] = env.agent[heir].new_data();
          env.agent[heir].push_data(OP_WR, (longint'(index_new) << 24) | (lines[i] & 'hFFFFFF),
                                    written[i]);
        end
        env.agent[owner].push(OP_WR, lines[round%4]);
        env.agent[owner].push(OP_RD, lines[(round+1)%4]);
        env.wait_idle(heir);
        env.wait_idle(owner);
        for (int i = 0; i < 2; i++) begin
          int line_number;
          line_number = (round + i) % 4;
          env.agent[heir].push(OP_RD,
                               (longint'(index_new) << 24) | (lines[line_number] & 'hFFFFFF));
          env.wait_idle(heir);
          env.expect_data(heir, written[line_number], "new owner reads back its own write");
        end
        env.release_extent(1 << heir, index_new);
      end
      $display("release_race: offsets that saw the new map:%s", new_map_offsets);
      env.finish("release_race");
    endtask

    // fatal with every credit held, restart, and the credits start again from zero
    task restart_credits();
      int     subject;
      int     downs;
      longint start;
      env.busy_settings();
      env.bring_up();
      subject = env.hosts - 1;
      for (int h = 0; h < subject; h++) env.random_traffic(h, 1'b1, 400);
      env.agent[subject].rsp_credit_permille = 1000;
      env.agent[subject].rsp_credit_target   = 128;
      env.random_traffic(subject, 1'b1, 500);
      env.cycles(800);
      env.random_traffic(subject, 1'b0);
      env.wait_idle(subject);
      start = cycle_now;
      while (env.agent[subject].pool_rsp_credits != 128 || env.agent[subject].held_read !=
             env.agent[subject].read_allowance || env.agent[subject].held_write !=
             env.agent[subject].write_allowance) begin
        @(posedge env.ctrl.clk);
        if (cycle_now - start > 1000) begin
          tb_error("restart_credits: the host never held every credit");
          break;
        end
      end

      // unknown opcode with every request credit unspent and 128 response credits given
      downs = env.agent[subject].went_down;
      env.agent[subject].violation = VIOLATE_OPCODE;
      wait_down(subject, downs, 500);
      restart_from_zero(subject, hdr("EDG_FATAL_OPCODE"));
      env.random_traffic(subject, 1'b1, 500);
      env.cycles(1000);
      env.random_traffic(subject, 1'b0);
      env.wait_idle(subject);

      // one read beyond the credits of the new activation is a credit overflow
      env.write(env.hreg(subject, "EDG_HREG_TRACKER"), 0);
      env.commit();
      env.cycles(4);
      for (int i = 0; i < env.agent[subject].read_allowance; i++)
        env.agent[subject].push(OP_RD, random_line(subject, INDEX_PRIVATE_A, 0));
      while (env.agent[subject].queue.size() != 0) @(posedge env.ctrl.clk);
      env.cycles(60);
      if (env.agent[subject].held_read != 0)
        tb_error($sformatf(
                 "restart_credits: %0d read credits returned with the channel share full",
                 env.agent[subject].held_read
                 ));
      downs = env.agent[subject].went_down;
      env.agent[subject].violation = VIOLATE_CREDIT;
      wait_down(subject, downs, 500);
      env.write(env.hreg(subject, "EDG_HREG_TRACKER"), edg_tracker_reset(env.trackers, env.hosts));
      env.commit();
      restart_from_zero(subject, hdr("EDG_FATAL_CREDIT"));

      // rst_n under traffic, requests and response credits on old credits right after it
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b1, 600);
      env.cycles(1500 + random_below(500));
      env.assert_reset();
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].rsp_credit_permille = 1000;
        env.agent[h].rsp_credit_target   = 128;
      end
      env.cycles(3 + random_below(5));
      env.release_reset();
      env.cycles(2);
      for (int h = 0; h < env.hosts; h++) env.agent[h].stale_cycles = 4;
      env.end_reset();
      env.cycles(4);
      env.check_reset_values();
      check_hosts_unharmed("messages on old credits after reset");
      env.write(hdr("EDG_REG_IRQ_ENABLE"), hdr("EDG_IRQ_ALL"));
      env.wait_init();
      env.standard_map();
      env.cycles(100);
      for (int h = 0; h < env.hosts; h++) check_fresh_credits(h);
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b1, 600);
      env.cycles(1500);
      for (int h = 0; h < env.hosts; h++)
        if (env.agent[h].answered < 30)
          tb_error($sformatf("host %0d got only %0d responses after reset", h, env.agent[h].answered
                   ));
      env.finish("restart_credits");
    endtask

    // idle since the rise: request credits pulsed exactly up to the allowance
    task check_fresh_credits(int host);
      if (env.agent[host].read_pulses != env.agent[host].read_allowance ||
          env.agent[host].write_pulses != env.agent[host].write_allowance)
        tb_error($sformatf(
                 "host %0d got %0d read and %0d write credits since active rose, allowances %0d and %0d",
                 host,
                 env.agent[host].read_pulses,
                 env.agent[host].write_pulses,
                 env.agent[host].read_allowance,
                 env.agent[host].write_allowance
                 ));
    endtask

    // restart, then check that request and response credits both start from zero
    task restart_from_zero(int host, int cause_expected);
      longint answered_before;
      expect_fatal(host, cause_expected);
      wait_drained(host);

      // the host advertises no response credit until it has sent requests
      env.agent[host].rearm();
      env.agent[host].rsp_credit_target = 0;
      restart_port(host);
      env.cycles(100);
      check_fresh_credits(host);

      // responses wait for credits advertised after the rise
      answered_before = env.agent[host].answered;
      for (int i = 0; i < 4; i++)
        env.agent[host].push(OP_RD, random_line(host, INDEX_PRIVATE_A, i % env.channels));
      env.agent[host].push(OP_WR, random_line(host, INDEX_PRIVATE_B, 0));
      env.agent[host].push(OP_RD, (longint'(INDEX_UNMAPPED) << 24) | longint'(env.random_offset()));
      env.cycles(400);
      if (env.agent[host].answered != answered_before || env.agent[host].outstanding != 6)
        tb_error($sformatf(
                 "host %0d: %0d answered and %0d outstanding before it gave a response credit",
                 host,
                 env.agent[host].answered - answered_before,
                 env.agent[host].outstanding
                 ));

      // a full set of 128 is taken without an overflow
      env.agent[host].rsp_credit_target = 128;
      env.wait_idle(host);
      env.cycles(200);
      if (env.agent[host].pool_rsp_credits != 128 || !env.agent[host].active)
        tb_error($sformatf(
                 "host %0d: %0d response credits held by the pool, active %0d",
                 host,
                 env.agent[host].pool_rsp_credits,
                 env.agent[host].active
                 ));
      env.write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_HOST_FATAL"));
    endtask

    // second-class commands in flight at the AXI side stay within the limit
    task inflight_limit();
      int  limit;
      int  most;
      int  most_all;
      int  window;
      int  offered;
      real served;
      env.quiet_settings();
      edg_mem_config(100, 20, 0, 0);
      env.bring_up();
      limit = 8;
      env.write(hdr("EDG_REG_INFLIGHT_LIMIT"), limit);
      env.commit();
      for (int h = 0; h < env.hosts; h++) saturate(h);
      env.cycles(500);
      for (int c = 0; c < env.channels; c++) edg_mem_inflight_restart(c);
      env.cycles(5000);
      most = 0;
      for (int c = 0; c < env.channels; c++) begin
        $display("inflight_limit: channel %0d at most %0d commands in flight", c, edg_mem_inflight(
                 c, 1, 1));
        if (edg_mem_inflight(c, 1, 1) > most) most = edg_mem_inflight(c, 1, 1);
      end

      // the limit may be passed by two, because the count is compared registered
      if (most > limit + 2)
        tb_error($sformatf(
                 "inflight_limit: %0d second-class commands in flight, limit %0d", most, limit));
      if (most < limit)
        tb_error($sformatf(
                 "inflight_limit: at most %0d in flight, so traffic never reached the limit of %0d",
                 most,
                 limit
                 ));

      // a first-class host is not held by the limit
      env.random_traffic(0, 1'b0);
      env.agent[0].greedy = 1'b0;
      env.wait_idle(0);
      edg_mem_first_class_extent(pool_private_a(0), 1);
      edg_mem_first_class_extent(pool_private_b(0), 1);
      for (int c = 0; c < env.channels; c++)
        env.write(edg_host_min_rate_reg(0, c), rate_lines(0.2));
      env.commit();
      env.agent[0].min_rate_set = 1'b1;
      offered = 150 * env.channels;
      env.random_traffic(0, 1'b1, offered, 1000, 0);
      env.cycles(1000);
      for (int c = 0; c < env.channels; c++) edg_mem_inflight_restart(c);
      env.agent[0].start_measure();
      window = 6000;
      env.cycles(window);
      served = real'(env.agent[0].served_lines) / real'(window);
      most = 0;
      most_all = 0;
      for (int c = 0; c < env.channels; c++) begin
        if (edg_mem_inflight(c, 1, 1) > most) most = edg_mem_inflight(c, 1, 1);
        if (edg_mem_inflight(c, 0, 1) > most_all) most_all = edg_mem_inflight(c, 0, 1);
      end
      $display(
          "inflight_limit: first-class host served %0.3f of %0.3f lines per cycle, %0d in flight with it, %0d without",
          served, real'(offered) / 1000.0, most_all, most);
      if (most > limit + 2)
        tb_error($sformatf(
                 "inflight_limit: %0d second-class commands in flight, limit %0d", most, limit));
      if (served < 0.9 * real'(offered) / 1000.0)
        tb_error($sformatf(
                 "inflight_limit: the first-class host got %0.3f lines per cycle of %0.3f offered",
                 served,
                 real'(offered) / 1000.0
                 ));
      if (most_all <= limit + 2)
        tb_error($sformatf(
                 "inflight_limit: never more than %0d in flight with first-class traffic", most_all
                 ));
      for (int h = 1; h < env.hosts; h++)
        if (env.agent[h].answered == 0)
          tb_error($sformatf("inflight_limit: second-class host %0d got no responses", h));
      env.finish("inflight_limit");
    endtask

    task expect_extent_status(int expected, string what);
      int value;
      env.read(hdr("EDG_REG_EXT_STATUS"), value);
      if (value != expected)
        tb_error($sformatf("%s: EXT_STATUS reads 0x%08x, expected 0x%08x", what, value, expected));
    endtask

    // refusals, their order, the codes that do nothing and a command on a busy table
    task extent_commands();
      int seen     [8];
      int status;
      int expected;
      int value;
      int previous;
      int all;
      env.busy_settings();
      all = (1 << env.hosts) - 1;

      // during the map clear every command is refused
      env.reset(8);
      env.end_reset();
      env.extent_command(hdr("EDG_EXT_CMD_ADD"), 1, 10, 200, 1'b1, 1'b1, status);
      seen[status]++;
      env.extent_command(hdr("EDG_EXT_CMD_RELEASE"), 0, 10, 0, 1'b0, 1'b0, status);
      seen[status]++;
      env.write(hdr("EDG_REG_IRQ_ENABLE"), hdr("EDG_IRQ_ALL"));
      env.wait_init();
      env.standard_map();

      // no owner, including owner bits beyond the hosts
      env.extent_command(hdr("EDG_EXT_CMD_ADD"), 0, 30, 160, 1'b1, 1'b1, status);
      seen[status]++;
      env.extent_command(hdr("EDG_EXT_CMD_RELEASE"), 0, INDEX_PRIVATE_A, 0, 1'b0, 1'b0, status);
      seen[status]++;
      if (env.hosts < 8) begin
        env.extent_command(hdr("EDG_EXT_CMD_ADD"), 1 << env.hosts, 30, 160, 1'b1, 1'b1, status);
        seen[status]++;
      end

      // busy map and not valid, with one owner of two in the way
      env.add_extent(2, 25, 161, 1'b1, 1'b1, 1'b0);
      env.add_extent(1, 21, 150, 1'b1, 1'b1, 1'b0);
      env.extent_command(hdr("EDG_EXT_CMD_ADD"), 3, 25, 162, 1'b1, 1'b1, status);
      seen[status]++;
      env.extent_command(hdr("EDG_EXT_CMD_RELEASE"), 3, 21, 0, 1'b0, 1'b0, status);
      seen[status]++;
      env.extent_command(hdr("EDG_EXT_CMD_RELEASE"), 1, 31, 0, 1'b0, 1'b0, status);
      seen[status]++;

      // trace region
      set_trace_base(4000);
      env.extent_command(hdr("EDG_EXT_CMD_ADD"), 1, 26, 4001, 1'b1, 1'b1, status);
      seen[status]++;
      set_trace_base(0);

      // refused commands changed no map
      env.agent[0].push(OP_RD, random_line(0, 25, 0));
      env.agent[0].push(OP_WR, random_line(0, 21, 0));
      env.agent[0].push(OP_RD, random_line(0, 26, 0));
      env.agent[1].push(OP_RD, random_line(1, 25, 0));
      env.agent[1].push(OP_RD, random_line(1, 21, 0));
      env.wait_idle(0);
      env.wait_idle(1);

      // codes 0 and 3 start nothing, with an add and then a release set up
      env.read(hdr("EDG_REG_EXT_STATUS"), previous);
      for (int code = 0; code < 4; code += 3)
        for (int kind = 0; kind < 2; kind++) begin
          env.write(hdr("EDG_REG_EXT_OWNERS"), 1);
          env.write(hdr("EDG_REG_EXT_ENTRY"), env.place(kind == 0 ? 22 : 21, "EDG_EXT_ENTRY_INDEX"
                    ) | env.place(151, "EDG_EXT_ENTRY_POOL_EXTENT") | env.place(
                    1, "EDG_EXT_ENTRY_READ") | env.place(1, "EDG_EXT_ENTRY_WRITE"));
          env.write(hdr("EDG_REG_EXT_CMD"), code);
          env.cycles(20);
          expect_extent_status(previous, $sformatf("after EXT_CMD code %0d", code));
          env.read(hdr("EDG_REG_IRQ_STATUS"), value);
          if ((value & hdr("EDG_IRQ_EXTENT_DONE")) != 0)
            tb_error($sformatf("EXT_CMD code %0d raised IRQ EXTENT_DONE", code));
          env.read(hdr("EDG_REG_STATUS"), value);
          if (env.field(value, "EDG_STATUS_EXT_BUSY") != 0)
            tb_error($sformatf("EXT_CMD code %0d set STATUS.ext_busy", code));
        end
      env.agent[0].push(OP_RD, random_line(0, 22, 0));
      env.agent[0].push(OP_RD, random_line(0, 21, 0));
      env.wait_idle(0);

      // a release held by a slow drain, and commands written while it runs
      env.add_extent(1, 23, 152, 1'b1, 1'b1, 1'b0);
      env.write(env.hreg(0, "EDG_HREG_MAX_RATE"), hdr("EDG_RATE_ONE_LINE") / 64);
      env.write(env.hreg(0, "EDG_HREG_MAX_DEPTH"), 2);
      env.commit();
      for (int i = 0; i < 6; i++) env.agent[0].push(OP_RD, random_line(0, 23, i % env.channels));
      env.agent[0].push(OP_WR, random_line(0, 23, 0));
      while (env.agent[0].queue.size() != 0) @(posedge env.ctrl.clk);
      env.extent_setup(hdr("EDG_EXT_CMD_RELEASE"), 1, 23, 0, 1'b0, 1'b0, expected);
      env.extent_issue(hdr("EDG_EXT_CMD_RELEASE"));
      for (int kind = 0; kind < 2; kind++) begin
        env.read(hdr("EDG_REG_EXT_STATUS"), value);
        if (env.field(value, "EDG_EXT_STATUS_BUSY") != 1) begin
          tb_error("extent_commands: the release was not busy, so nothing overlapped it");
          break;
        end
        env.write(hdr("EDG_REG_EXT_OWNERS"), 1);
        env.write(hdr("EDG_REG_EXT_ENTRY"), env.place(
                  kind == 0 ? 24 : INDEX_PRIVATE_B, "EDG_EXT_ENTRY_INDEX") | env.place(
                  153, "EDG_EXT_ENTRY_POOL_EXTENT") | env.place(1, "EDG_EXT_ENTRY_READ"
                  ) | env.place(1, "EDG_EXT_ENTRY_WRITE"));
        env.write(hdr("EDG_REG_EXT_CMD"), kind == 0 ? hdr("EDG_EXT_CMD_ADD") : hdr(
                  "EDG_EXT_CMD_RELEASE"));
        env.read(hdr("EDG_REG_EXT_STATUS"), value);
        $display("extent_commands: EXT_STATUS 0x%08x after a command written during a release",
                 value);
        if (env.field(value, "EDG_EXT_STATUS_BUSY") != 1)
          tb_error("extent_commands: a refused command ended the running release");
        if (env.field(value, "EDG_EXT_STATUS_CODE") == hdr("EDG_EXT_STATUS_NOT_READY")) seen[5]++;
        env.read(hdr("EDG_REG_IRQ_STATUS"), value);
        if ((value & hdr("EDG_IRQ_EXTENT_DONE")) == 0)
          tb_error("extent_commands: a command refused during a release raised no EXTENT_DONE");
        env.write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_EXTENT_DONE"));
      end
      env.read(hdr("EDG_REG_STATUS"), value);
      if (env.field(value, "EDG_STATUS_EXT_BUSY") != 1)
        tb_error("extent_commands: STATUS.ext_busy is clear during the release");
      env.extent_wait(hdr("EDG_EXT_CMD_RELEASE"), 1, 23, 0, expected, status);
      env.extent_pool[0][23] = -1;
      env.write(env.hreg(0, "EDG_HREG_MAX_RATE"), hdr("EDG_HOST_MAX_RATE_RESET"));
      env.write(env.hreg(0, "EDG_HREG_MAX_DEPTH"), hdr("EDG_HOST_MAX_DEPTH_RESET"));
      env.commit();
      env.agent[0].push(OP_RD, random_line(0, 23, 0));
      env.agent[0].push(OP_RD, random_line(0, 24, 0));
      env.agent[0].push(OP_RD, random_line(0, INDEX_PRIVATE_B, 0));
      env.wait_idle(0);

      for (int code = 1; code <= 5; code++)
        if (seen[code] == 0)
          tb_error($sformatf("extent_commands: refusal status %0d never appeared", code));
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b1, 300);
      env.cycles(1000);
      env.finish("extent_commands");
    endtask

    // when several refusals apply, the first of NOT_READY, NO_OWNER, BUSY_MAP or NOT_VALID, TRACE
    task extent_refusal_order();
      int status;
      env.busy_settings();
      env.reset(8);
      env.end_reset();
      env.extent_command(hdr("EDG_EXT_CMD_ADD"), 0, 26, 4001, 1'b1, 1'b1, status);
      env.extent_command(hdr("EDG_EXT_CMD_RELEASE"), 0, 26, 0, 1'b0, 1'b0, status);
      env.write(hdr("EDG_REG_IRQ_ENABLE"), hdr("EDG_IRQ_ALL"));
      env.wait_init();
      env.standard_map();
      env.add_extent(2, 25, 161, 1'b1, 1'b1, 1'b0);
      set_trace_base(4000);
      env.extent_command(hdr("EDG_EXT_CMD_ADD"), 0, 26, 4001, 1'b1, 1'b1, status);
      env.extent_command(hdr("EDG_EXT_CMD_ADD"), 0, INDEX_PRIVATE_A, 4001, 1'b1, 1'b1, status);
      env.extent_command(hdr("EDG_EXT_CMD_RELEASE"), 0, 26, 0, 1'b0, 1'b0, status);
      env.extent_command(hdr("EDG_EXT_CMD_ADD"), 1, INDEX_PRIVATE_A, 4001, 1'b1, 1'b1, status);
      env.extent_command(hdr("EDG_EXT_CMD_ADD"), 3, 25, 4002, 1'b1, 1'b1, status);
      set_trace_base(0);

      // no refusal changed a map
      env.agent[0].push(OP_RD, random_line(0, 25, 0));
      env.agent[0].push(OP_RD, random_line(0, 26, 0));
      env.agent[0].push(OP_WR, random_line(0, INDEX_PRIVATE_A, 0));
      env.agent[1].push(OP_RD, random_line(1, 25, 0));
      env.wait_idle(0);
      env.wait_idle(1);
      env.finish("extent_refusal_order");
    endtask

    // registers against the testbench's counts after errors, poison and a fatal host
    task counters();
      int     victim;
      int     downs;
      int     value;
      longint line;
      env.busy_settings();
      env.bring_up();
      victim = env.hosts - 1;
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].unmapped_permille = 40;
        env.agent[h].poison_permille   = 80;
        env.random_traffic(h, 1'b1, 400);
      end

      // memory errors, poison and decode errors on chosen lines
      for (int h = 0; h < env.hosts; h++)
        for (int c = 0; c < env.channels; c++) begin
          line = random_line(h, INDEX_PRIVATE_B, c);
          edg_mem_inject(env.pool_line(h, line), INJECT_SLVERR);
          env.agent[h].push(OP_RD, line);
          env.agent[h].push(OP_WR, line);
          line = random_line(h, INDEX_PRIVATE_B, c);
          edg_mem_inject(env.pool_line(h, line), INJECT_DECERR);
          env.agent[h].push(OP_WRM, line, 64'hF0);
          env.agent[h].push(OP_RD, line);
          line = random_line(h, INDEX_PRIVATE_B, c);
          edg_mem_inject(env.pool_line(h, line), INJECT_POISON);
          env.agent[h].push(OP_RD, line);
          line = random_line(h, INDEX_PRIVATE_B, c);
          edg_mem_inject(env.pool_line(h, line), INJECT_EXOKAY);
          env.agent[h].push(OP_RD, line);
          env.agent[h].push(OP_WR, random_line(h, INDEX_READ_ONLY, c));
          env.agent[h].push(OP_RD, random_line(h, INDEX_WRITE_ONLY, c));
        end
      env.cycles(2000);
      env.drain();
      env.cycles(300);
      env.check_registers();

      // trace-region errors, then ERR_LOG cleared and filled again
      for (int h = 0; h < env.hosts; h++) env.add_extent(1 << h, 7, 4000 + h, 1'b1, 1'b1, 1'b0);
      set_trace_base(4000);
      for (int h = 0; h < env.hosts; h++) begin
        env.write(env.hreg(h, "EDG_HREG_ERR_LOG"), 0);
        env.agent[h].first_error_valid = 1'b0;
        env.expect_register(env.hreg(h, "EDG_HREG_ERR_LOG"), 0, $sformatf("host %0d ERR_LOG", h));
        env.agent[h].push(OP_RD, random_line(h, 7, 0));
        env.agent[h].push(OP_WR, random_line(h, 7, 0));
      end
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h);
      env.check_registers();
      set_trace_base(0);

      // one host fatal under traffic, its dropped responses counted nowhere
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b1, 400);
      env.cycles(1000);
      downs = env.agent[victim].went_down;
      env.agent[victim].violation = VIOLATE_OPCODE;
      wait_down(victim, downs, 2000);
      check_fatal_and_restart(victim, hdr("EDG_FATAL_OPCODE"));
      env.random_traffic(victim, 1'b1, 400);
      env.cycles(1000);
      env.read(hdr("EDG_REG_IRQ_STATUS"), value);
      if ((value & hdr("EDG_IRQ_MEM_ERROR")) == 0)
        tb_error("counters: IRQ_STATUS.mem_error is not set after memory errors");
      env.finish("counters");
    endtask
  endclass

endpackage
