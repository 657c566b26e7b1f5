package edg_tests_pkg;
  import edg_tb_pkg::*;
  import edg_env_pkg::*;

  class edg_tests;
    edg_env env;
    int     stream = 41;

    function new(edg_env env);
      this.env = env;
    endfunction

    function int hdr(string name);
      return edg_header(name);
    endfunction

    function int random_below(int limit);
      return edg_rand_below(stream, limit);
    endfunction

    function longint random_line(int host, int index, int channel);
      return env.line_on(host, index, env.random_offset(), channel);
    endfunction

    task set_trace_base(int base);
      env.write(hdr("EDG_REG_TRACE_BASE"), base);
      env.commit();
      env.cycles(2);
      edg_model_set_trace_base(base);
    endtask

    virtual task run(string name);
      case (name)
        "smoke_all_ops":            smoke_all_ops();
        "same_line_same_cycle":     same_line_same_cycle();
        "read_after_other_write":   read_after_other_write();
        "masked_writes_one_line":   masked_writes_one_line();
        "extent_release_drain":     extent_release_drain();
        "reset_clear_random_ram":   reset_clear_random_ram();
        "saturate_one_channel":     saturate_one_channel();
        "hazard_timing_top":        hazard_timing_top();
        "fatal_each_cause":         fatal_each_cause();
        "response_timeout":         response_timeout();
        "reset_mid_traffic":        reset_mid_traffic();
        "credit_shares":            credit_shares();
        "link_down_during_clear":   link_down_during_clear();
        "fairness_unequal_weights": fairness(name, 100, 500, '{8, 4, 2, 2, 1, 1, 1, 1});
        "fairness_no_ceiling":      fairness(name, 100, 500, '{1, 2, 1, 2, 1, 2, 1, 2});
        "fairness_read_only":       fairness(name, 100, 1000, '{8, 4, 2, 2, 1, 1, 1, 1});
        "fairness_short_latency":   fairness(name, 40, 1000, '{8, 4, 2, 2, 1, 1, 1, 1});
        "fairness_long_latency":    fairness(name, 150, 500, '{8, 4, 2, 2, 1, 1, 1, 1});
        "fairness_low_latency":     fairness(name, 20, 500, '{8, 4, 2, 2, 1, 1, 1, 1});
        "fairness_short_latency_mixed": fairness(name, 40, 500, '{8, 4, 2, 2, 1, 1, 1, 1});
        "fairness_long_latency_reads": fairness(name, 150, 1000, '{8, 4, 2, 2, 1, 1, 1, 1});
        "fairness_heavy_hosts":     fairness(name, 100, 500, '{8, 1, 8, 8, 1, 1, 1, 1});
        "fairness_heavy_hosts_reads": fairness(name, 100, 1000, '{8, 1, 8, 8, 1, 1, 1, 1});
        "fairness_heavy_hosts_long": fairness(name, 150, 500, '{8, 1, 8, 8, 1, 1, 1, 1});
        "fairness_heavy_hosts_long_reads": fairness(name, 150, 1000, '{8, 1, 8, 8, 1, 1, 1, 1});
        "fairness_four_heavy_long_reads": fairness(name, 150, 1000, '{8, 8, 8, 8, 1, 1, 1, 1});
        "isolation_p99":            isolation_p99();
        "utilization_uniform":      utilization_uniform();
        default: begin
          $error("unknown test %s", name);
          $fatal(1, "TEST %s FAILED", name);
        end
      endcase
    endtask

    // every opcode through every channel from every host, and every error code
    task smoke_all_ops();
      longint line;
      env.busy_settings();
      env.bring_up();
      for (int h = 0; h < env.hosts; h++)
        for (int c = 0; c < env.channels; c++) begin
          line = random_line(h, INDEX_PRIVATE_A, c);
          env.agent[h].push(OP_RD, line);
          env.agent[h].push(OP_WR, line);
          env.agent[h].push(OP_RD, line);
          env.agent[h].push(OP_WRM, line, {edg_rand32(stream), edg_rand32(stream)});
          env.agent[h].push(OP_RD, line);
          env.agent[h].push(OP_WRM, line, 64'h0);
          env.agent[h].push(OP_RD, line);
          line = random_line(h, INDEX_PRIVATE_B, c);
          env.agent[h].push(OP_WR, line, '1, 1'b1);
          env.agent[h].push(OP_RD, line);
          env.agent[h].push(OP_WRM, random_line(h, INDEX_SHARED, c), 64'h00FF_00FF_00FF_00FF);
          env.agent[h].push(OP_RD, random_line(h, INDEX_SHARED, c));
          env.agent[h].push(OP_RD, random_line(h, INDEX_READ_ONLY, c));
        end
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h);

      // decode errors
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].push(OP_RD, (longint'(INDEX_UNMAPPED) << 24) | longint'(env.random_offset()));
        env.agent[h].push(OP_WR, (longint'(INDEX_UNMAPPED) << 24) | longint'(env.random_offset()));
        env.agent[h].push(OP_WR, random_line(h, INDEX_READ_ONLY, 0));
        env.agent[h].push(OP_WRM, random_line(h, INDEX_READ_ONLY, 0), 64'hF);
        env.agent[h].push(OP_RD, random_line(h, INDEX_WRITE_ONLY, 0));
        env.agent[h].push(OP_WR, random_line(h, INDEX_WRITE_ONLY, 0));
      end
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h);

      // trace region: mapped before the base is set, refused after
      for (int h = 0; h < env.hosts; h++) env.add_extent(1 << h, 7, 4000 + h, 1'b1, 1'b1, 1'b0);
      set_trace_base(4000);
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].push(OP_RD, random_line(h, 7, 0));
        env.agent[h].push(OP_WR, random_line(h, 7, 0));
      end
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h);
      begin
        int status;
        env.extent_command(hdr("EDG_EXT_CMD_ADD"), 1, 9, 4090, 1'b1, 1'b1, status);
      end
      set_trace_base(0);

      // memory errors and poison on chosen lines
      for (int h = 0; h < env.hosts; h++)
        for (int c = 0; c < env.channels; c++) begin
          line = random_line(h, INDEX_PRIVATE_B, c);
          edg_mem_inject(env.pool_line(h, line), INJECT_SLVERR);
          env.agent[h].push(OP_RD, line);
          env.agent[h].push(OP_WR, line);
          line = random_line(h, INDEX_PRIVATE_B, c);
          edg_mem_inject(env.pool_line(h, line), INJECT_DECERR);
          env.agent[h].push(OP_RD, line);
          env.agent[h].push(OP_WRM, line, 64'hFF00);
          line = random_line(h, INDEX_PRIVATE_B, c);
          edg_mem_inject(env.pool_line(h, line), INJECT_POISON);
          env.agent[h].push(OP_RD, line);
        end
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h);

      // EXOKAY counts as OKAY
      for (int h = 0; h < env.hosts; h++) begin
        line = random_line(h, INDEX_PRIVATE_B, 0);
        edg_mem_inject(env.pool_line(h, line), INJECT_EXOKAY);
        env.agent[h].push(OP_RD, line);
        env.agent[h].push(OP_WR, line);
        env.agent[h].push(OP_RD, line);
      end
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h);
      begin
        int value;
        env.read(hdr("EDG_REG_IRQ_STATUS"), value);
        if ((value & hdr("EDG_IRQ_MEM_ERROR")) == 0)
          tb_error("IRQ_STATUS.mem_error is not set after SLVERR");
      end

      register_checks();

      // a short random mix on top, some of it unmapped
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].unmapped_permille = 50;
        env.agent[h].poison_permille   = 50;
        env.random_traffic(h, 1'b1, 300);
      end
      env.cycles(2000);
      env.finish("smoke_all_ops");
    endtask

    // unmapped offsets, shadowed read-back, allowance clamping and the time base wrap
    task register_checks();
      int     value;
      int     low;
      int     high;
      longint written;
      longint elapsed;
      longint seen;
      env.check_unmapped('h030);
      env.check_unmapped('h060);
      if (env.hosts < 8) env.check_unmapped(edg_host_reg(env.hosts, hdr("EDG_HREG_WEIGHT")));
      if (env.channels < 4)
        env.check_unmapped(edg_channel_reg(env.channels, hdr("EDG_CREG_READS")));
      if (env.channels < 4) env.check_unmapped(edg_host_min_rate_reg(0, env.channels));

      // any write clears ERR_LOG
      env.read(env.hreg(0, "EDG_HREG_ERR_LOG"), value);
      if (env.field(value, "EDG_HOST_ERR_LOG_VALID") != 1)
        tb_error("host 0 ERR_LOG is not valid after errors");
      env.write(env.hreg(0, "EDG_HREG_ERR_LOG"), 0);
      env.expect_register(env.hreg(0, "EDG_HREG_ERR_LOG"), 0, "ERR_LOG after a write");
      env.agent[0].first_error_valid = 1'b0;

      // writes to read-only and reads of write-only registers are harmless
      begin
        int rdata;
        bit slverr;
        env.apb.transfer(1'b1, hdr("EDG_REG_ID"), 0, rdata, slverr);
        if (slverr) tb_error("a write to ID answered PSLVERR");
        env.expect_register(hdr("EDG_REG_ID"), hdr("EDG_ID_VALUE"), "ID after a write");
        env.apb.transfer(1'b0, hdr("EDG_REG_COMMIT"), 0, rdata, slverr);
        if (slverr || rdata != 0)
          tb_error($sformatf("a read of COMMIT gave PSLVERR %0d data 0x%08x", slverr, rdata));
      end

      // a shadowed field reads back its pending value before the commit
      env.write(env.hreg(0, "EDG_HREG_WEIGHT"), 7);
      env.expect_register(env.hreg(0, "EDG_HREG_WEIGHT"), 7, "pending WEIGHT");
      env.write(env.hreg(0, "EDG_HREG_WEIGHT"), hdr("EDG_HOST_WEIGHT_RESET"));
      env.write(env.hreg(0, "EDG_HREG_CREDITS"), 0);
      env.expect_register(env.hreg(0, "EDG_HREG_CREDITS"), 0, "CREDITS written as 0");
      env.write(env.hreg(0, "EDG_HREG_CREDITS"), hdr("EDG_HOST_CREDITS_RESET"));

      // the time base counts every cycle and wraps at 2^48
      written = 48'hFFFF_FFFF_FF00;
      env.write(hdr("EDG_REG_TIME_HI"), int'(written >> 32));
      env.write(hdr("EDG_REG_TIME_LO"), int'(written & 'hFFFFFFFF));
      elapsed = cycle_now;
      env.cycles(300);
      env.read(hdr("EDG_REG_TIME_LO"), low);
      env.read(hdr("EDG_REG_TIME_HI"), high);
      elapsed = cycle_now - elapsed;
      seen = (longint'(high & 'hFFFF) << 32) | longint'(unsigned'(low));
      if (seen > 1000 || seen < 0)
        tb_error(
            $sformatf(
            "time base reads 0x%012x %0d cycles after it was set to 0x%012x", seen, elapsed, written
            ));
      else begin
        longint advanced;
        advanced = seen + (longint'(1) << 48) - written;
        if (advanced > elapsed + 2 || advanced < elapsed - 8)
          tb_error($sformatf(
                   "time base advanced %0d in %0d cycles across its wrap", advanced, elapsed));
      end
    endtask

    // hosts sharing an extent write one line in the same cycle, then read it
    task same_line_same_cycle();
      longint line;
      longint when;
      env.busy_settings();
      for (int h = 0; h < env.hosts; h++) env.agent[h].rsp_credit_target = 128;
      env.bring_up();
      if (env.hosts < 2) begin
        tb_error("same_line_same_cycle needs two hosts");
      end
      for (int round = 0; round < 96 / env.hosts; round++) begin
        line = random_line(0, INDEX_SHARED, round % env.channels) & ~longint'('hFFF000);
        when = cycle_now + 20;
        for (int h = 0; h < env.hosts; h++) begin
          if (round % 3 == 2) env.agent[h].push(OP_WRM, line, 64'hFF << (8 * (h % 8)), 1'b0, when);
          else env.agent[h].push(OP_WR, line, '1, 1'b0, when);
        end
        for (int h = 0; h < env.hosts; h++) env.agent[h].push(OP_RD, line, '1, 1'b0, when + 1);
        for (int h = 0; h < env.hosts; h++) env.wait_idle(h);
      end
      for (int h = 0; h < env.hosts; h++)
        if (env.agent[h].late_sends != 0)
          tb_error($sformatf(
                   "host %0d sent %0d timed requests late, so they did not meet in one cycle",
                   h,
                   env.agent[h].late_sends
                   ));
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].extent_index.push_back(INDEX_SHARED);
        env.agent[h].extent_pool.push_back(POOL_SHARED);
        env.agent[h].offset_mask = 'h3F;
        env.random_traffic(h, 1'b1, 500);
      end
      env.cycles(3000);
      env.finish("same_line_same_cycle");
    endtask

    // a read by one host after another host's write was answered sees that write
    task read_after_other_write();
      longint         line;
      bit     [511:0] expected;
      bit     [511:0] data;
      bit     [ 63:0] mask;
      int             writer;
      int             reader;
      env.busy_settings();
      env.bring_up();
      for (int h = 2; h < env.hosts; h++) env.random_traffic(h, 1'b1, 400);
      for (int round = 0; round < 40; round++) begin
        writer = env.hosts > 1 ? round % 2 : 0;
        reader = env.hosts > 1 ? 1 - writer : 0;
        line   = random_line(writer, INDEX_SHARED, round % env.channels);
        env.agent[reader].push(OP_RD, line);
        env.wait_idle(reader);
        expected = env.agent[reader].last_data;
        data = env.agent[writer].new_data();
        if (round % 2 == 0) begin
          mask = '1;
          env.agent[writer].push_data(OP_WR, line, data);
        end else begin
          mask = {edg_rand32(stream), edg_rand32(stream)};
          env.agent[writer].push_data(OP_WRM, line, data, mask);
        end
        for (int b = 0; b < 64; b++) if (mask[b]) expected[8*b+:8] = data[8*b+:8];
        env.wait_idle(writer);
        env.agent[reader].push(OP_RD, line);
        env.wait_idle(reader);
        env.expect_data(reader, expected, "read after another host's write");
      end
      env.finish("read_after_other_write");
    endtask

    // masked writes to one line apply their masks in commit order
    task masked_writes_one_line();
      longint         line;
      bit     [511:0] expected;
      bit     [511:0] data;
      bit     [ 63:0] mask;
      env.busy_settings();
      env.bring_up();
      for (int round = 0; round < 6; round++) begin
        line = random_line(0, INDEX_PRIVATE_A, round % env.channels);
        edg_model_seed_line(env.pool_line(0, line), expected);
        for (int i = 0; i < 16; i++) begin
          data = env.agent[0].new_data();
          mask = {edg_rand32(stream), edg_rand32(stream)};
          env.agent[0].push_data(OP_WRM, line, data, mask);
          for (int b = 0; b < 64; b++) if (mask[b]) expected[8*b+:8] = data[8*b+:8];
        end
        env.agent[0].push(OP_RD, line);
        env.wait_idle(0);
        env.expect_data(0, expected, "masked writes from one host");
      end

      // hosts on disjoint bytes of one shared line, in any order
      for (int round = 0; round < 4; round++) begin
        line = random_line(0, INDEX_SHARED, round % env.channels);
        env.agent[0].push(OP_RD, line);
        env.wait_idle(0);
        expected = env.agent[0].last_data;
        for (int i = 0; i < 32 / env.hosts; i++)
        for (int h = 0; h < env.hosts; h++) begin
          data = env.agent[h].new_data();
          mask = {edg_rand32(stream), edg_rand32(stream)};
          for (int b = 0; b < 64; b++) if (b % env.hosts != h) mask[b] = 1'b0;

          // an empty mask would make writes of two hosts indistinguishable at memory
          if (mask == 0) mask[h] = 1'b1;
          env.agent[h].push_data(OP_WRM, line, data, mask);
          for (int b = 0; b < 64; b++) if (mask[b]) expected[8*b+:8] = data[8*b+:8];
        end
        for (int h = 0; h < env.hosts; h++) env.wait_idle(h);
        env.agent[0].push(OP_RD, line);
        env.wait_idle(0);
        env.expect_data(0, expected, "masked writes from several hosts on disjoint bytes");
      end
      env.finish("masked_writes_one_line");
    endtask

    // release with a request to the extent held back by an empty max-rate bucket
    task extent_release_drain();
      longint line;
      int     status;
      longint window_start;
      longint served_before;
      longint served;
      longint bound;
      env.busy_settings();
      env.bring_up();
      env.add_extent(1, 8, 100, 1'b1, 1'b1, 1'b0);
      env.write(env.hreg(0, "EDG_HREG_MAX_RATE"), hdr("EDG_RATE_ONE_LINE") / 64);
      env.write(env.hreg(0, "EDG_HREG_MAX_DEPTH"), 4);
      env.commit();
      env.cycles(400);
      window_start  = cycle_now;
      served_before = env.agent[0].answered - env.agent[0].errors_seen;
      for (int h = 1; h < env.hosts; h++) env.random_traffic(h, 1'b1, 300);

      for (int round = 0; round < 3; round++) begin
        for (int i = 0; i < 6; i++)
        env.agent[0].push(OP_RD, random_line(0, INDEX_PRIVATE_A, i % env.channels));
        line = random_line(0, 8, round % env.channels);
        env.agent[0].push(OP_WR, line);
        env.agent[0].push(OP_RD, line);
        env.agent[0].push(OP_RD, random_line(0, 8, (round + 1) % env.channels));
        for (int i = 0; i < 4; i++)
        env.agent[0].push(OP_RD, random_line(0, INDEX_PRIVATE_B, i % env.channels));
        while (env.agent[0].queue.size() != 0) @(posedge env.ctrl.clk);
        env.release_extent(1, 8);
        $display("extent_release_drain: release %0d took %0d cycles", round, env.command_cycles);
        if (env.command_cycles < 64)
          tb_error($sformatf(
                   "release %0d took only %0d cycles, so no request was held back by the bucket",
                   round,
                   env.command_cycles
                   ));
        env.agent[0].push(OP_RD, line);
        env.agent[0].push(OP_WR, line);
        env.wait_idle(0);
        env.add_extent(1, 8, 100 + round + 1, 1'b1, 1'b1, 1'b0);
      end

      // grants over the window stay within the max bucket
      served = env.agent[0].answered - env.agent[0].errors_seen - served_before;
      bound  = 4 + (cycle_now - window_start) / 64 + 3 * env.channels;
      $display("extent_release_drain: host 0 served %0d lines in %0d cycles, max-rate bound %0d",
               served, cycle_now - window_start, bound);
      if (served > bound)
        tb_error($sformatf(
                 "host 0 served %0d lines, more than its max bucket allows (%0d)", served, bound));
      $display("extent_release_drain: host 0 load classes %0d %0d %0d %0d",
               env.agent[0].load_class_seen[0], env.agent[0].load_class_seen[1],
               env.agent[0].load_class_seen[2], env.agent[0].load_class_seen[3]);
      if (env.agent[0].load_class_seen[2] + env.agent[0].load_class_seen[3] == 0)
        tb_error("host 0 never reported load class 2 or 3 while capped");

      // the released pool extent goes to another host, the old owner keeps hitting its index
      env.release_extent(1, 8);
      if (env.hosts > 1) begin
        env.add_extent(2, 8, 100, 1'b1, 1'b1, 1'b0);
        env.agent[1].push(OP_WR, random_line(1, 8, 0));
        env.agent[0].push(OP_RD, random_line(0, 8, 0));
      end
      env.finish("extent_release_drain");
    endtask

    // from random RAM contents: unmapped accesses return ERR and adds succeed
    task reset_clear_random_ram();
      int status;
      env.busy_settings();
      env.reset(8);
      env.end_reset();
      env.extent_command(hdr("EDG_EXT_CMD_ADD"), 1, 10, 200, 1'b1, 1'b1, status);
      env.wait_init();
      for (int h = 0; h < env.hosts; h++)
        for (int i = 0; i < 24; i++) begin
          longint line;
          line = (longint'(random_below(4096)) << 24) | longint'(env.random_offset());
          env.agent[h].push(i % 3 == 0 ? OP_RD : i % 3 == 1 ? OP_WR : OP_WRM, line, 64'h3);
        end
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h);
      for (int i = 0; i < 16; i++) begin
        int index;
        index = 16 + random_below(4000);
        env.add_extent(1 << (i % env.hosts), index, 300 + i);
      end
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b1, 500);
      env.cycles(2000);
      env.finish("reset_clear_random_ram");
    endtask

    // one host at full link rate to one channel
    task saturate_one_channel();
      env.busy_settings();
      edg_mem_config(100, 24, 50, 50);
      env.agent[0].rsp_credit_permille = 1000;
      env.agent[0].rsp_credit_target   = 128;
      env.bring_up();
      env.agent[0].target_channel = 0;
      env.random_traffic(0, 1'b1, 1000, 400, 400);
      env.cycles(6000);
      $display(
          "saturate_one_channel: host 0 sent %0d requests and got %0d responses in 6000 cycles",
          env.agent[0].sent, env.agent[0].answered);
      env.finish("saturate_one_channel");
    endtask

    // same-line commands granted around the completion of their predecessor
    task hazard_timing_top();
      longint line;
      longint start;
      int     second;
      env.quiet_settings();
      env.bring_up();
      second = env.hosts > 1 ? 1 : 0;
      for (int delay = 70; delay <= 130; delay++) begin
        line  = random_line(0, INDEX_SHARED, delay % env.channels);
        start = cycle_now + 4;
        env.agent[0].push(delay % 2 ? OP_WR : OP_RD, line, '1, 1'b0, start);
        env.agent[second].push(delay % 3 ? OP_RD : OP_WR, line, '1, 1'b0, start + delay);
        env.agent[0].push(OP_RD, line, '1, 1'b0, start + delay + 1);
        env.wait_idle(0);
        env.wait_idle(second);
      end

      // three back-to-back same-line grants behind one in flight
      for (int round = 0; round < 20; round++) begin
        line  = random_line(0, INDEX_SHARED, round % env.channels);
        start = cycle_now + 4;
        env.agent[0].push(OP_WR, line, '1, 1'b0, start);
        for (int h = 0; h < env.hosts && h < 4; h++)
        env.agent[h].push(h % 2 ? OP_WR : OP_RD, line, '1, 1'b0, start + 10 + round % 3);
        env.agent[second].push(OP_RD, line, '1, 1'b0, start + 11 + round % 3);
        for (int h = 0; h < env.hosts; h++) env.wait_idle(h);
      end
      for (int h = 0; h < env.hosts; h++)
        if (env.agent[h].late_sends != 0)
          tb_error($sformatf(
                   "host %0d sent %0d timed requests late, so the offsets were not met",
                   h,
                   env.agent[h].late_sends
                   ));
      begin
        longint chained;
        string  histogram;
        chained   = 0;
        histogram = "";
        for (int gap = 0; gap < 16; gap++) begin
          chained += edg_mem_same_line_gap(gap);
          histogram = {histogram, $sformatf(" %0d", edg_mem_same_line_gap(gap))};
        end
        $display("hazard_timing_top: same-line commands 0 to 15 cycles after completion:%s",
                 histogram);
        if (chained == 0)
          tb_error(
              "no same-line command was issued within 15 cycles of its predecessor's completion");
      end

      // a few lines and one hot line shared by every host
      edg_mem_config(100, 8, 0, 0);
      line = random_line(0, INDEX_SHARED, 0);
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].extent_index.push_back(INDEX_SHARED);
        env.agent[h].extent_pool.push_back(POOL_SHARED);
        env.agent[h].offset_mask = 'hF;
        if (h < 2) env.agent[h].hot_line = line;
        env.random_traffic(h, 1'b1, 200);
      end
      env.cycles(3000);
      env.finish("hazard_timing_top");
    endtask

    // after a reset no host may be fatal or hold an outstanding request
    task check_hosts_unharmed(string what);
      for (int h = 0; h < env.hosts; h++) begin
        int fatal, cause, active, outstanding;
        host_status(h, fatal, cause, active, outstanding);
        if (fatal != 0 || outstanding != 0)
          tb_error($sformatf(
                   "host %0d: %s gave fatal %0d outstanding %0d", h, what, fatal, outstanding));
      end
    endtask

    task host_status(int host, output int fatal, output int cause, output int active,
                     output int outstanding);
      int value;
      env.read(env.hreg(host, "EDG_HREG_STATUS"), value);
      fatal = env.field(value, "EDG_HOST_STATUS_FATAL");
      cause = env.field(value, "EDG_HOST_STATUS_CAUSE");
      active = env.field(value, "EDG_HOST_STATUS_ACTIVE");
      outstanding = env.field(value, "EDG_HOST_STATUS_OUTSTANDING");
    endtask

    task wait_down(int host, int downs, int limit);
      longint start;
      start = cycle_now;
      while (env.agent[host].went_down == downs) begin
        @(posedge env.ctrl.clk);
        if (cycle_now - start > limit) begin
          tb_error($sformatf("host %0d did not go fatal within %0d cycles", host, limit));
          break;
        end
      end
    endtask

    // STATUS of a host that went fatal
    task expect_fatal(int host, int cause_expected);
      int fatal;
      int cause;
      int active;
      int outstanding;
      host_status(host, fatal, cause, active, outstanding);
      if (fatal != 1 || cause != cause_expected || active != 0)
        tb_error($sformatf(
                 "host %0d STATUS fatal %0d cause %0d active %0d, expected fatal cause %0d",
                 host,
                 fatal,
                 cause,
                 active,
                 cause_expected
                 ));
    endtask

    // the outstanding count of a fatal host falls to zero
    task wait_drained(int host);
      int     fatal;
      int     cause;
      int     active;
      int     outstanding;
      longint start;
      start = cycle_now;
      forever begin
        host_status(host, fatal, cause, active, outstanding);
        if (outstanding == 0) break;
        if (cycle_now - start > 20000) begin
          tb_error($sformatf(
                   "host %0d still has %0d outstanding after going fatal", host, outstanding));
          break;
        end
      end
    endtask

    // a restart write, and the port active again within 200 cycles
    task restart_port(int host);
      int     ups;
      longint start;
      ups = env.agent[host].came_up;
      env.write(env.hreg(host, "EDG_HREG_CTRL"), hdr("EDG_HOST_CTRL_RESTART_MASK"));
      start = cycle_now;
      while (env.agent[host].came_up == ups) begin
        @(posedge env.ctrl.clk);
        if (cycle_now - start > 200) begin
          tb_error($sformatf("host %0d did not come back after restart", host));
          break;
        end
      end
    endtask

    // fatal state seen in the registers, then a restart once the host is drained
    task check_fatal_and_restart(int host, int cause_expected);
      int fatal;
      int cause;
      int active;
      int outstanding;
      int value;
      expect_fatal(host, cause_expected);
      env.read(hdr("EDG_REG_STATUS"), value);
      if (((env.field(value, "EDG_STATUS_FATAL_HOSTS") >> host) & 1) == 0)
        tb_error($sformatf("STATUS does not list host %0d as fatal", host));
      env.read(hdr("EDG_REG_IRQ_STATUS"), value);
      if ((value & hdr("EDG_IRQ_HOST_FATAL")) == 0) tb_error("IRQ_STATUS.host_fatal is not set");
      if (env.ctrl.irq !== 1'b1) tb_error("pool_irq_o is low with an enabled interrupt pending");

      // the others keep their service while the host is fatal
      begin
        longint answered_before[8];
        for (int h = 0; h < env.hosts; h++) answered_before[h] = env.agent[h].answered;
        env.cycles(1500);
        for (int h = 0; h < env.hosts; h++)
        if (h != host && env.agent[h].random_on && env.agent[h].answered - answered_before[h] < 30)
          tb_error($sformatf(
                   "host %0d got only %0d responses while host %0d was fatal",
                   h,
                   env.agent[h].answered - answered_before[h],
                   host
                   ));
      end

      env.agent[host].rearm();
      wait_drained(host);
      env.cycles(4);
      restart_port(host);
      host_status(host, fatal, cause, active, outstanding);
      if (fatal != 0 || active != 1 || cause != 0)
        tb_error($sformatf(
                 "host %0d STATUS fatal %0d cause %0d active %0d after restart",
                 host,
                 fatal,
                 cause,
                 active
                 ));
      env.write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_HOST_FATAL"));
    endtask

    // each fatal cause under traffic, then restart and traffic again
    task fatal_each_cause();
      int victim;
      int downs;
      env.busy_settings();
      env.check_counters = 1'b0;
      for (int h = 0; h < env.hosts; h++) env.agent[h].rsp_credit_target = 128;
      env.bring_up();
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b1, 500);
      env.cycles(500);
      for (int cause = 1; cause <= 7; cause++) begin
        victim = cause % env.hosts;
        downs  = env.agent[victim].went_down;
        $display("fatal_each_cause: cause %0d on host %0d from cycle %0d", cause, victim,
                 cycle_now);
        case (cause)
          1: env.agent[victim].violation = VIOLATE_CREDIT;
          2: env.agent[victim].violation = VIOLATE_OPCODE;
          3: env.agent[victim].violation = VIOLATE_TAG_BUSY;
          4: begin
            env.random_traffic(victim, 1'b0);
            env.wait_idle(victim);
            env.agent[victim].rsp_credit_target = 0;
            env.cycles(4);

            // use up the response credits the pool holds, then fill 128 tags
            for (int i = 0; i < env.agent[victim].pool_rsp_credits; i++)
            env.agent[victim].push(OP_RD, (longint'(INDEX_UNMAPPED) << 24) | longint'(i));
            env.wait_idle(victim);
            if (env.agent[victim].pool_rsp_credits != 0)
              tb_error("the pool still holds response credits");
            for (int i = 0; i < 128; i++)
            env.agent[victim].push(OP_RD, (longint'(INDEX_UNMAPPED) << 24) | longint'(i));
            while (env.agent[victim].queue.size() != 0) @(posedge env.ctrl.clk);
            env.agent[victim].violation = VIOLATE_OUTSTANDING;
          end
          5: begin
            env.random_traffic(victim, 1'b0);
            env.wait_idle(victim);
            env.agent[victim].violation = VIOLATE_RSP_CREDIT;
          end
          6: env.agent[victim].violation = VIOLATE_LINK_DOWN;
          7: begin
            env.write(hdr("EDG_REG_RSP_TIMEOUT"), 400);
            env.commit();
            env.agent[victim].rsp_credit_target = 0;
            env.agent[victim].expect_down = 1'b1;
          end
        endcase
        wait_down(victim, downs, cause == 7 ? 4000 : 2000);
        check_fatal_and_restart(victim, cause);
        if (cause == 7) begin
          env.write(hdr("EDG_REG_RSP_TIMEOUT"), hdr("EDG_RSP_TIMEOUT_RESET"));
          env.commit();
        end
        env.random_traffic(victim, 1'b1, 500);
        env.cycles(1000);
        if (env.agent[victim].answered == 0)
          tb_error($sformatf("host %0d got no responses after restart", victim));
      end
      env.finish("fatal_each_cause");
    endtask

    // a host withholding response credits goes fatal while another host's release completes
    task response_timeout();
      int     downs;
      int     stuck;
      longint start;
      env.busy_settings();
      env.check_counters = 1'b0;
      env.bring_up();
      stuck = env.hosts > 1 ? 1 : 0;
      env.add_extent(1, 9, 120, 1'b1, 1'b1, 1'b0);
      env.write(hdr("EDG_REG_RSP_TIMEOUT"), 600);
      env.commit();
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b1, 400);
      env.agent[stuck].extent_index.push_back(INDEX_SHARED);
      env.agent[stuck].extent_pool.push_back(POOL_SHARED);
      env.agent[0].extent_index.push_back(9);
      env.agent[0].extent_pool.push_back(120);
      env.cycles(500);
      downs = env.agent[stuck].went_down;
      env.agent[stuck].rsp_credit_target = 0;
      env.agent[stuck].expect_down = 1'b1;
      env.cycles(200);

      // releases while the host is stuck and after it went fatal
      env.agent[0].extent_index.delete(env.agent[0].extent_index.size() - 1);
      env.agent[0].extent_pool.delete(env.agent[0].extent_pool.size() - 1);
      start = cycle_now;
      env.release_extent(1, 9);
      $display("release of host 0 extent took %0d cycles while host %0d withheld credits",
               cycle_now - start, stuck);
      wait_down(stuck, downs, 6000);
      check_fatal_and_restart(stuck, hdr("EDG_FATAL_RSP_TIMEOUT"));
      if (env.hosts > 1) begin
        env.agent[stuck].rsp_credit_target = 0;
        env.agent[stuck].expect_down = 1'b1;
        downs = env.agent[stuck].went_down;
        env.cycles(300);
        env.release_extent((1 << env.hosts) - 1, INDEX_SHARED);
        wait_down(stuck, downs, 6000);
        check_fatal_and_restart(stuck, hdr("EDG_FATAL_RSP_TIMEOUT"));
      end
      env.write(hdr("EDG_REG_RSP_TIMEOUT"), hdr("EDG_RSP_TIMEOUT_RESET"));
      env.commit();
      env.cycles(500);
      env.finish("response_timeout");
    endtask

    // rst_n in mid-traffic, then an access on every port in the first cycle after it
    task reset_mid_traffic();
      int value;
      env.busy_settings();
      env.bring_up();
      for (int round = 0; round < 2; round++) begin
        for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b1, 600);
        env.cycles(1500 + random_below(500));
        env.assert_reset();
        env.cycles(3 + random_below(5));
        env.release_reset();

        // the synchronizer takes two edges, so these accesses land in the first cycle out of reset
        env.cycles(2);
        for (int h = 0; h < env.hosts; h++) env.agent[h].poke = 1'b1;
        env.read(hdr("EDG_REG_ID"), value);
        if (value != hdr("EDG_ID_VALUE"))
          tb_error($sformatf("ID reads 0x%08x right after reset", value));
        env.end_reset();
        env.check_reset_values();
        check_hosts_unharmed("a message while inactive");
        env.write(hdr("EDG_REG_IRQ_ENABLE"), hdr("EDG_IRQ_ALL"));

        env.wait_init();
        env.standard_map();
      end
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b1, 600);
      env.cycles(1500);
      env.finish("reset_mid_traffic");
    endtask

    // a link that drops during the map clear makes its host fatal all the same
    task link_down_during_clear();
      int last;
      env.busy_settings();
      last = env.hosts - 1;
      env.reset(8);
      env.end_reset();
      env.write(hdr("EDG_REG_IRQ_ENABLE"), hdr("EDG_IRQ_ALL"));
      env.cycles(100);
      env.agent[last].link_up = 1'b0;
      env.cycles(20);
      env.agent[last].link_up = 1'b1;
      env.wait_init((1 << last) - 1);
      env.standard_map();
      for (int h = 0; h < last; h++) env.random_traffic(h, 1'b1, 500);
      check_fatal_and_restart(last, hdr("EDG_FATAL_LINK_DOWN"));
      env.random_traffic(last, 1'b1, 500);
      env.cycles(1000);
      env.finish("link_down_during_clear");
    endtask

    // credits held never pass the allowance, and queue shares bound what is in the pool
    task credit_shares();
      int     read_allowance;
      int     write_allowance;
      int     most;
      longint start;
      env.busy_settings();
      env.bring_up();
      for (int step = 0; step < 5; step++) begin
        int read_written;
        int write_written;
        read_allowance = step == 0 ? 3 : step == 1 ? 1 : step == 2 ? 8 : step == 3 ? 5 : 1;
        write_allowance = step == 0 ? 5 :
            step == 1 ? 8 : step == 2 ? 2 : step == 3 ? 1 : hdr("EDG_HOST_CREDITS_MAX");

        // the last step writes 0 and four above the largest allowance, which are used as 1 and the largest
        read_written = step == 4 ? 0 : read_allowance;
        write_written = step == 4 ? hdr("EDG_HOST_CREDITS_MAX") + 4 : write_allowance;
        env.write(env.hreg(0, "EDG_HREG_CREDITS"), env.place(read_written, "EDG_HOST_CREDITS_READ"
                  ) | env.place(write_written, "EDG_HOST_CREDITS_WRITE"));
        env.agent[0].set_allowance(read_allowance, write_allowance, cycle_now + 8);
        env.commit();
        env.random_traffic(0, 1'b1, 1000);
        env.cycles(1500);
        env.random_traffic(0, 1'b0);
        env.wait_idle(0);
        env.cycles(100);
        if (env.agent[0].held_read != read_allowance || env.agent[0].held_write != write_allowance)
          tb_error($sformatf(
                   "idle host holds %0d read and %0d write credits, allowances %0d and %0d",
                   env.agent[0].held_read,
                   env.agent[0].held_write,
                   read_allowance,
                   write_allowance
                   ));
      end

      env.write(env.hreg(0, "EDG_HREG_CREDITS"), hdr("EDG_HOST_CREDITS_RESET"));
      env.agent[0].set_allowance(reset_read_allowance(), reset_write_allowance(), cycle_now + 8);
      env.commit();

      // no tracker entry at all: what the host holds and has in the pool stays within each share
      env.write(env.hreg(0, "EDG_HREG_TRACKER"), 0);
      env.commit();
      env.cycles(4);
      env.agent[0].target_channel = 0;
      for (int kind = 0; kind < 2; kind++) begin
        int share;
        share = kind == 0 ? hdr("EDG_READ_SHARE") : hdr("EDG_WRITE_SHARE");
        env.random_traffic(0, 1'b1, 1000, kind == 0 ? 1000 : 0, kind == 0 ? 0 : 700);
        most  = 0;
        start = cycle_now;
        while (cycle_now - start < 600) begin
          int held;
          @(posedge env.ctrl.clk);
          held = kind == 0 ? env.agent[0].held_read : env.agent[0].held_write;
          if (env.agent[0].outstanding + held > most) most = env.agent[0].outstanding + held;
        end
        $display("credit_shares: no tracker entries, at most %0d %s held or in the pool, share %0d",
                 most, kind == 0 ? "reads" : "writes", share);
        if (most > share)
          tb_error($sformatf(
                   "no tracker entries, host 0 had %0d %s held or in the pool, share %0d",
                   most,
                   kind == 0 ? "reads" : "writes",
                   share
                   ));
        env.random_traffic(0, 1'b0);
        env.write(env.hreg(0, "EDG_HREG_TRACKER"), edg_tracker_reset(env.trackers, env.hosts));
        env.commit();
        env.wait_idle(0);
        env.write(env.hreg(0, "EDG_HREG_TRACKER"), 0);
        env.commit();
        env.cycles(4);
      end

      // one channel stopped: reads in the pool stay within the tracker cap plus the read share
      env.write(env.hreg(0, "EDG_HREG_TRACKER"), env.place(8, "EDG_HOST_TRACKER_RESERVE"
                ) | env.place(16, "EDG_HOST_TRACKER_CAP"));
      env.commit();
      env.cycles(4);
      edg_mem_hold(0, cycle_now + 3000);
      env.agent[0].target_channel = 0;
      env.random_traffic(0, 1'b1, 1000, 1000, 0);
      most  = 0;
      start = cycle_now;
      while (cycle_now - start < 2500) begin
        @(posedge env.ctrl.clk);
        if (env.agent[0].outstanding + env.agent[0].held_read > most)
          most = env.agent[0].outstanding + env.agent[0].held_read;
      end
      if (most > 16 + hdr("EDG_READ_SHARE"))
        tb_error($sformatf(
                 "channel stopped, host 0 had %0d reads held or in the pool, limit %0d",
                 most,
                 16 + hdr(
                     "EDG_READ_SHARE"
                 )
                 ));
      $display("credit_shares: at most %0d reads outstanding or credited against a limit of %0d",
               most, 16 + hdr("EDG_READ_SHARE"));
      env.random_traffic(0, 1'b0);
      env.wait_idle(0);

      // the same for writes against the write share
      edg_mem_hold(0, cycle_now + 3000);
      env.random_traffic(0, 1'b1, 1000, 0, 700);
      most  = 0;
      start = cycle_now;
      while (cycle_now - start < 2500) begin
        @(posedge env.ctrl.clk);
        if (env.agent[0].outstanding + env.agent[0].held_write > most)
          most = env.agent[0].outstanding + env.agent[0].held_write;
      end
      if (most > 16 + hdr("EDG_WRITE_SHARE"))
        tb_error($sformatf(
                 "channel stopped, host 0 had %0d writes held or in the pool, limit %0d",
                 most,
                 16 + hdr(
                     "EDG_WRITE_SHARE"
                 )
                 ));
      $display("credit_shares: at most %0d writes outstanding or credited against a limit of %0d",
               most, 16 + hdr("EDG_WRITE_SHARE"));
      env.agent[0].target_channel = -1;
      env.finish("credit_shares");
    endtask

    // saturating hosts on random lines of their own extents
    function void saturate(int host);
      env.agent[host].rsp_credit_permille = 1000;
      env.agent[host].rsp_credit_target = 128;
      env.agent[host].greedy = 1'b1;
      env.random_traffic(host, 1'b1, 1000, 500, 500);
    endfunction

    // fairness windows in cycles
    localparam int ALONE_WARM_UP = 1000;
    localparam int ALONE_WINDOW = 4000;
    localparam int SHARED_WARM_UP = 2000;
    localparam int SHARED_WINDOW = 50000;

    // every host sends whenever it holds a credit of the kind drawn, RD or WR
    function void fairness_traffic(int host, int read_permille);
      env.agent[host].rsp_credit_permille = 1000;
      env.agent[host].rsp_credit_target = 128;
      env.agent[host].greedy = 1'b0;
      env.random_traffic(host, 1'b1, 1000, read_permille, 1000 - read_permille);
    endfunction

    task fairness(string name, int latency, int read_permille, int weights[8]);
      real alone[8];
      real ceiling[8];
      real round_trip_alone[8];
      real served[8];
      real expected[8];
      real error[8];
      real total;
      real level;
      real worst;
      real most;

      // two extents shared by every host, weights, every other register at reset
      env.quiet_settings();
      edg_mem_config(latency, 0, 0, 0);
      env.reset(8);
      env.end_reset();
      env.check_identity();
      env.check_reset_values();
      env.wait_init();
      env.add_extent((1 << env.hosts) - 1, 0, 4);
      env.add_extent((1 << env.hosts) - 1, 1, 5);
      for (int h = 0; h < env.hosts; h++) env.write(env.hreg(h, "EDG_HREG_WEIGHT"), weights[h]);
      env.commit();
      $display("%s: memory latency %0d, %0d%% reads, %0d hosts", name, latency, read_permille / 10,
               env.hosts);

      // ceilings, each host alone under the same traffic
      most = real'(hdr("EDG_MAX_OUTSTANDING"));
      for (int h = 0; h < env.hosts; h++) begin
        real round_trip;
        fairness_traffic(h, read_permille);
        env.cycles(ALONE_WARM_UP);
        env.agent[h].start_measure();
        env.cycles(ALONE_WINDOW);
        env.agent[h].measure = 1'b0;
        env.random_traffic(h, 1'b0);
        env.wait_idle(h);
        alone[h]   = real'(env.agent[h].served_lines) / real'(ALONE_WINDOW);
        ceiling[h] = 0.0;
        round_trip = 0.0;
        if (env.agent[h].served_lines == 0)
          tb_error($sformatf("%s: host %0d alone was served nothing", name, h));
        else begin
          round_trip = real'(env.agent[h].round_trip_sum) / real'(env.agent[h].served_lines);
          ceiling[h] = most / round_trip < 1.0 ? most / round_trip : 1.0;
          if (alone[h] < ceiling[h]) ceiling[h] = alone[h];
        end
        round_trip_alone[h] = round_trip;
        $display("%s: host %0d alone served %0.4f round trip %0.1f ceiling %0.4f", name, h,
                 alone[h], round_trip, ceiling[h]);
      end
      env.cycles(100);

      // every host at once, judged after the warm-up
      for (int h = 0; h < env.hosts; h++) fairness_traffic(h, read_permille);
      env.cycles(SHARED_WARM_UP);
      for (int h = 0; h < env.hosts; h++) env.agent[h].start_measure();
      env.cycles(SHARED_WINDOW);
      for (int h = 0; h < env.hosts; h++) env.agent[h].measure = 1'b0;

      total = 0.0;
      for (int h = 0; h < env.hosts; h++) begin
        served[h] = real'(env.agent[h].served_lines) / real'(SHARED_WINDOW);
        total += served[h];
        edg_share_set(h, real'(weights[h]), ceiling[h]);
      end
      level = edg_share_solve(env.hosts, total);
      if (level < 0.0)
        tb_error(
            $sformatf(
            "%s: the ceilings add up to less than the %0.4f lines per cycle served", name, total));
      worst = 0.0;
      for (int h = 0; h < env.hosts; h++) begin
        real distance;
        expected[h] = edg_share_get(h);
        error[h] = expected[h] > 0.0 ? 100.0 * (served[h] - expected[h]) / expected[h] : 100.0;
        distance = error[h] < 0.0 ? -error[h] : error[h];
        if (distance > worst) worst = distance;
        $display(
            "%s: host %0d weight %0d served %0.4f expected %0.4f ceiling %0.4f error %s%0.2f%%",
            name, h, weights[h], served[h], expected[h], ceiling[h], error[h] < 0.0 ? "" : "+",
            error[h]);
      end

      // round trips under load
      for (int h = 0; h < env.hosts; h++) begin
        real round_trip;
        round_trip = 0.0;
        if (env.agent[h].served_lines > 0)
          round_trip = real'(env.agent[h].round_trip_sum) / real'(env.agent[h].served_lines);
        $display("%s: host %0d round trip %0.1f shared, %0.1f alone", name, h, round_trip,
                 round_trip_alone[h]);
      end
      $display("%s: %0.4f lines per cycle served, level %0.4f per unit of weight", name, total,
               level);
      $display("FIGURE %s %0.2f 3", name, worst);

      if (name == "fairness_no_ceiling")
        for (int h = 0; h < env.hosts; h++)
          if (expected[h] >= ceiling[h] - 1e-9)
            tb_error(
                $sformatf(
                "%s: the ceiling of host %0d binds, so the weight set misses its purpose", name, h
                ));
      for (int h = 0; h < env.hosts; h++)
        if (error[h] > 3.0 || error[h] < -3.0)
          tb_error($sformatf(
                   "%s: host %0d served %0.4f against a weighted share of %0.4f, %s%0.2f%%",
                   name,
                   h,
                   served[h],
                   expected[h],
                   error[h] < 0.0 ? "" : "+",
                   error[h]
                   ));
      env.finish(name);
    endtask

    task isolation_p99();
      int unloaded;
      int loaded;
      int rate;
      env.quiet_settings();
      edg_mem_config(100, 20, 0, 0);
      env.bring_up();

      // the victim reserves a tenth of a line per cycle on every channel and uses less
      rate = hdr("EDG_RATE_ONE_LINE") / 10;
      for (int c = 0; c < env.channels; c++) env.write(edg_host_min_rate_reg(0, c), rate);
      env.write(env.hreg(0, "EDG_HREG_TRACKER"), env.place(48, "EDG_HOST_TRACKER_RESERVE"
                ) | env.place(env.trackers, "EDG_HOST_TRACKER_CAP"));
      env.commit();
      env.agent[0].min_rate_set = 1'b1;
      env.agent[0].rsp_credit_target = 128;
      env.random_traffic(0, 1'b1, 60 * env.channels, 1000, 0);
      env.cycles(1000);
      env.agent[0].start_measure();
      env.cycles(10000);
      unloaded = env.agent[0].latency_percentile(99);
      for (int h = 1; h < env.hosts; h++) saturate(h);
      env.cycles(3000);
      env.agent[0].start_measure();
      env.cycles(37000);
      loaded = env.agent[0].latency_percentile(99);
      $display("isolation_p99: victim load classes %0d %0d %0d %0d",
               env.agent[0].load_class_seen[0], env.agent[0].load_class_seen[1],
               env.agent[0].load_class_seen[2], env.agent[0].load_class_seen[3]);
      if (env.agent[0].load_class_seen[0] == 0)
        tb_error("the victim within its reservation never reported load class 0");
      if (env.agent[0].load_class_seen[2] != 0)
        tb_error("the victim far below its max rate reported load class 2");
      $display("isolation_p99: victim p99 read latency %0d unloaded, %0d with %0d aggressors",
               unloaded, loaded, env.hosts - 1);
      $display("FIGURE isolation_p99 %0d 64", loaded - unloaded);
      if (unloaded < 0 || loaded < 0) tb_error("isolation_p99: the victim completed no reads");
      else if (loaded - unloaded > 64)
        tb_error($sformatf("isolation_p99: p99 grew by %0d cycles under load", loaded - unloaded));
      env.finish("isolation_p99");
    endtask

    task utilization_uniform();
      longint beats_before;
      longint beats;
      real    utilization;
      int     window;
      env.quiet_settings();
      edg_mem_config(100, 20, 0, 0);
      env.bring_up();
      for (int h = 0; h < env.hosts; h++) saturate(h);
      env.cycles(3000);
      beats_before = 0;
      for (int c = 0; c < env.channels; c++)
        beats_before += edg_mem_count(c, COUNT_READS) + edg_mem_count(c, COUNT_WRITES);
      window = 40000;
      env.cycles(window);
      beats = -beats_before;
      for (int c = 0; c < env.channels; c++)
        beats += edg_mem_count(c, COUNT_READS) + edg_mem_count(c, COUNT_WRITES);
      utilization = 100.0 * real'(beats) / real'(window * env.channels);
      $display("FIGURE utilization_uniform %0.2f 90", utilization);
      if (utilization < 90.0)
        tb_error($sformatf("utilization_uniform: %0.2f%% of data beats used", utilization));
      env.finish("utilization_uniform");
    endtask
  endclass

endpackage
