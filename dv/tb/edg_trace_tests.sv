package edg_trace_tests_pkg;
  import edg_tb_pkg::*;
  import edg_env_pkg::*;
  import edg_tests_pkg::*;
  import edg_pool_tests_pkg::*;

  // capture model
  import "DPI-C" function void edg_trace_time(
    input longint cycle,
    input longint time_value
  );
  import "DPI-C" function void edg_trace_time_load(
    input longint cycle,
    input longint time_value
  );
  import "DPI-C" function longint edg_trace_time_of(input longint cycle);
  import "DPI-C" function void edg_trace_arm(
    input longint arm_cycle,
    input int     ctrl,
    input int     host_mask,
    input longint range_base,
    input longint range_limit,
    input longint window_start,
    input longint window_end,
    input int     record_limit,
    input int     ring_lines
  );
  import "DPI-C" function void edg_trace_stop_command(input longint cycle);
  import "DPI-C" function void edg_trace_status_seen(
    input longint cycle,
    input int     status
  );
  import "DPI-C" function void edg_trace_counters(
    input int     channel,
    input longint records,
    input longint dropped,
    input longint spilled
  );
  import "DPI-C" function int edg_trace_check(
    input int     expect_start,
    input int     expected_stop,
    input longint now
  );
  import "DPI-C" function longint edg_trace_result(
    input int channel,
    input int which
  );
  import "DPI-C" function longint edg_trace_spill_count(input int channel);
  import "DPI-C" function void edg_trace_dump(
    input int channel,
    input int most
  );
  import "DPI-C" function int edg_trace_urgent_reset(input int records);
  import "DPI-C" function int edg_log_reserve_reset(input int trackers);
  import "DPI-C" function int edg_trace_ring_lines(input int records);
  import "DPI-C" function int edg_trace_damage_seen(
    input int     channel,
    input int     low,
    input longint low_cycle,
    input int     high,
    input longint high_cycle
  );
  import "DPI-C" function longint edg_trace_damaged_line(
    input int     channel,
    input longint now
  );
  import "DPI-C" function longint edg_log_address(input longint line);
  import "DPI-C" function int edg_trace_spilled_line(
    input  int             channel,
    input  longint         line,
    output bit     [511:0] data
  );

  // results of a capture check, per channel
  localparam int RESULT_COMMITS = 0;
  localparam int RESULT_LOST = 1;
  localparam int RESULT_LINES = 2;
  localparam int RESULT_RING_MOST = 3;
  localparam int RESULT_GAPS = 4;
  localparam int RESULT_FIRST_INDEX = 5;
  localparam int RESULT_STOP_DELAY = 6;
  localparam int RESULT_POST_CUT = 7;
  localparam int RESULT_WRAPPED = 8;

  // and for the whole capture
  localparam int GLOBAL_CAUSE = 0;
  localparam int GLOBAL_CUT_CYCLE = 1;
  localparam int GLOBAL_STOP_CYCLE = 2;
  localparam int GLOBAL_STOPPED_DELAY = 3;

  localparam int TRACE_EXTENT = 4000;
  localparam int INDEX_TRIGGER = 7;
  localparam int POOL_TRIGGER = 100;
  localparam longint TIME_WRAP = longint'(1) << 48;

  // cycles after which a change of TRACE_DAMAGED must show, as the model allows
  localparam int DAMAGE_SETTLE = 16;

  class edg_trace_tests extends edg_pool_tests;

    // trace fields for the next arm
    int     trace_mode;
    int     trace_host_mask;
    longint trace_range_base;
    longint trace_range_limit;
    longint trace_window_start;
    longint trace_window_end;
    int     trace_record_limit;
    int     trace_urgent;
    int     ring_lines;
    bit     flushing_seen;
    int     last_status;

    function new(edg_env env);
      super.new(env);
    endfunction

    virtual task run(string name);
      case (name)
        "trace_full_random":          trace_full_random();
        "trace_ring_lossless":        trace_ring_full(name, 1'b0);
        "trace_ring_best_effort":     trace_ring_full(name, 1'b1);
        "trace_hot_line":             trace_hot_line();
        "trace_same_cycle_pair":      trace_same_cycle_pair();
        "trace_triggers":             trace_triggers();
        "trace_time_wrap":            trace_time_wrap();
        "trace_write_read_back":      trace_write_read_back();
        "trace_triggered_under_load": trace_triggered_under_load();
        "trace_reserve_withhold":     trace_reserve_withhold();
        "trace_stop_flush":           trace_stop_flush();
        "trace_arm_refused":          trace_arm_refused();
        "trace_reset_mid_capture":    trace_reset_mid_capture();
        "trace_logging_cost":         trace_logging_cost();
        "trace_damaged_kept":         trace_damaged_kept();
        default:                      super.run(name);
      endcase
    endtask

    function int mode(bit best_effort, bit host, bit range, bit window);
      return env.place(best_effort, "EDG_TRACE_CTRL_BEST_EFFORT") | env.place(
          host, "EDG_TRACE_CTRL_HOST_TRIGGER") | env.place(range, "EDG_TRACE_CTRL_RANGE_TRIGGER") |
          env.place(window, "EDG_TRACE_CTRL_WINDOW_TRIGGER");
    endfunction

    function bit status_bit(int status, string name);
      return env.field(status, {"EDG_TRACE_STATUS_", name}) != 0;
    endfunction

    // the time base read in the setup phase of the TIME_LO read
    task time_read(output longint value);
      int     low;
      int     high;
      longint setup;
      env.read(hdr("EDG_REG_TIME_LO"), low);
      setup = env.apb.access_cycle - 1;
      env.read(hdr("EDG_REG_TIME_HI"), high);
      value = (longint'(high & hdr("EDG_TIME_HI_MASK")) << 32) | longint'(unsigned'(low));
      edg_trace_time(setup, value);
    endtask

    // the time base reads the written value in the cycle after the TIME_LO access phase
    task time_write(longint value);
      longint seen;
      env.write(hdr("EDG_REG_TIME_HI"), int'(value >> 32));
      env.write(hdr("EDG_REG_TIME_LO"), int'(value & 'hFFFF_FFFF));
      edg_trace_time_load(env.apb.access_cycle + 1, value);
      time_read(seen);
    endtask

    task capture_defaults();
      trace_mode = 0;
      trace_host_mask = 0;
      trace_range_base = 0;
      trace_range_limit = 0;
      trace_window_start = 0;
      trace_window_end = 0;
      trace_record_limit = 0;
      trace_urgent = edg_trace_urgent_reset(env.records);
      ring_lines = edg_trace_ring_lines(env.records);
    endtask

    task capture_bring_up();
      env.quiet_settings();
      edg_mem_config(100, 20, 0, 0);
      env.bring_up();
      set_trace_base(TRACE_EXTENT);
      capture_defaults();
    endtask

    task trace_program();
      env.write(hdr("EDG_REG_TRACE_HOST_MASK"), trace_host_mask);
      env.write(hdr("EDG_REG_TRACE_RANGE_BASE_LO"), int'(trace_range_base & 'hFFFF_FFFF));
      env.write(hdr("EDG_REG_TRACE_RANGE_BASE_HI"), int'(trace_range_base >> 32));
      env.write(hdr("EDG_REG_TRACE_RANGE_LIMIT_LO"), int'(trace_range_limit & 'hFFFF_FFFF));
      env.write(hdr("EDG_REG_TRACE_RANGE_LIMIT_HI"), int'(trace_range_limit >> 32));
      env.write(hdr("EDG_REG_TRACE_WINDOW_START_LO"), int'(trace_window_start & 'hFFFF_FFFF));
      env.write(hdr("EDG_REG_TRACE_WINDOW_START_HI"), int'(trace_window_start >> 32));
      env.write(hdr("EDG_REG_TRACE_WINDOW_END_LO"), int'(trace_window_end & 'hFFFF_FFFF));
      env.write(hdr("EDG_REG_TRACE_WINDOW_END_HI"), int'(trace_window_end >> 32));
      env.write(hdr("EDG_REG_TRACE_RECORD_LIMIT"), trace_record_limit);
      env.write(hdr("EDG_REG_TRACE_URGENT"), trace_urgent);
    endtask

    // log requester weight and reserve, both shadowed
    task log_settings(int weight, int reserve);
      env.write(hdr("EDG_REG_LOG_WEIGHT"), weight);
      env.write(hdr("EDG_REG_LOG_RESERVE"), reserve);
      env.commit();
      env.cycles(4);
    endtask

    task trace_arm(bit expect_taken, string what);
      longint now_time;
      longint access;
      int     status;
      bit     taken;
      time_read(now_time);
      trace_program();
      env.write(hdr("EDG_REG_TRACE_CTRL"), trace_mode | hdr("EDG_TRACE_CTRL_ARM_MASK"));
      access = env.apb.access_cycle;
      env.read(hdr("EDG_REG_TRACE_STATUS"), status);
      taken = !status_bit(status, "REFUSED");
      if (taken != expect_taken)
        tb_error($sformatf(
                 "%s: arm %s, TRACE_STATUS 0x%03x", what, taken ? "taken" : "refused", status));
      if (taken) begin
        edg_trace_arm(access + 1, trace_mode, trace_host_mask, trace_range_base, trace_range_limit,
                      trace_window_start, trace_window_end, trace_record_limit, ring_lines);
        edg_trace_status_seen(env.apb.access_cycle - 1, status);
        if (!status_bit(status, "ARMED") && !status_bit(status, "CAPTURING"))
          tb_error($sformatf("%s: TRACE_STATUS 0x%03x after an arm that was taken", what, status));
      end
      flushing_seen = 1'b0;
      last_status   = status;
    endtask

    task trace_stop();
      env.write(hdr("EDG_REG_TRACE_CTRL"), trace_mode | hdr("EDG_TRACE_CTRL_STOP_MASK"));
      edg_trace_stop_command(env.apb.access_cycle + 1);
    endtask

    task read_status(output int status);
      env.read(hdr("EDG_REG_TRACE_STATUS"), status);
      edg_trace_status_seen(env.apb.access_cycle - 1, status);
      last_status = status;
    endtask

    // TRACE_STATUS polled until stopped, then the interrupt
    task trace_wait_stopped(int limit, string what);
      int     status;
      int     irq;
      longint start;
      start = cycle_now;
      forever begin
        read_status(status);
        if (status_bit(status, "STOPPED")) break;
        if (!status_bit(status, "ARMED") && !status_bit(status, "CAPTURING")) flushing_seen = 1'b1;
        if (cycle_now - start > limit) begin
          tb_error($sformatf(
                   "%s: TRACE_STATUS 0x%03x, not stopped %0d cycles after the wait began",
                   what,
                   status,
                   limit
                   ));
          env.report_state();
          edg_mem_report();
          return;
        end
      end
      env.read(hdr("EDG_REG_IRQ_STATUS"), irq);
      if ((irq & hdr("EDG_IRQ_TRACE_STOPPED")) == 0)
        tb_error($sformatf("%s: IRQ_STATUS.trace_stop is clear after the stop", what));
      else if (env.ctrl.irq !== 1'b1)
        tb_error($sformatf("%s: pool_irq_o is low with IRQ_STATUS.trace_stop enabled", what));
      env.write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_TRACE_STOPPED"));
      env.read(hdr("EDG_REG_IRQ_STATUS"), irq);
      if ((irq & hdr("EDG_IRQ_TRACE_STOPPED")) != 0)
        tb_error($sformatf("%s: IRQ_STATUS.trace_stop did not clear", what));
      $display("%s: stopped by cycle %0d, TRACE_STATUS 0x%03x", what, cycle_now, status);
    endtask

    task quiesce();
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b0);
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h, 60000);
      env.cycles(50);
    endtask

    // the log in memory against the model, with every host idle
    task trace_verify(bit expect_start, int expected_stop, string what);
      int value;
      int records;
      int dropped;
      int spilled;
      int errors;
      for (int h = 0; h < env.hosts; h++)
        if (!env.agent[h].idle() && env.agent[h].active)
          tb_error($sformatf("%s: host %0d is not idle at the capture check", what, h));
      read_status(value);
      for (int c = 0; c < env.channels; c++) begin
        env.read(env.creg(c, "EDG_CREG_TRACE_RECORDS"), records);
        env.read(env.creg(c, "EDG_CREG_TRACE_DROPPED"), dropped);
        env.read(env.creg(c, "EDG_CREG_TRACE_SPILLED"), spilled);
        edg_trace_counters(c, longint'(unsigned'(records)), longint'(unsigned'(dropped)),
                           longint'(unsigned'(spilled)));
      end
      errors = edg_trace_check(int'(expect_start), expected_stop, cycle_now);
      $display(
          "%s: trigger cause %0d, cut in cycle %0d, stop in cycle %0d, stopped %0d cycles after the last spill B",
          what, edg_trace_result(-1, GLOBAL_CAUSE), edg_trace_result(-1, GLOBAL_CUT_CYCLE),
          edg_trace_result(-1, GLOBAL_STOP_CYCLE), edg_trace_result(-1, GLOBAL_STOPPED_DELAY));
      for (int c = 0; c < env.channels; c++)
        $display(
            "%s: channel %0d: %0d commit records, %0d lost in %0d gaps, %0d lines, ring at most %0d lines, stop %0d cycles after its cause",
            what,
            c,
            edg_trace_result(
                c, RESULT_COMMITS
            ),
            edg_trace_result(
                c, RESULT_LOST
            ),
            edg_trace_result(
                c, RESULT_GAPS
            ),
            edg_trace_result(
                c, RESULT_LINES
            ),
            edg_trace_result(
                c, RESULT_RING_MOST
            ),
            edg_trace_result(
                c, RESULT_STOP_DELAY
            )
        );
      if (errors != 0) begin
        tb_error($sformatf("%s: the capture check found %0d errors", what, errors));
        for (int c = 0; c < env.channels; c++) edg_trace_dump(c, 12);
      end
    endtask

    // TRACE_STATUS.damaged and every channel's TRACE_DAMAGED against the model
    task check_damage(string what);
      int     status;
      int     low;
      int     high;
      longint low_cycle;
      string  lines;
      read_status(status);
      lines = "";
      for (int c = 0; c < env.channels; c++) begin
        env.read(env.creg(c, "EDG_CREG_TRACE_DAMAGED_LO"), low);
        low_cycle = env.apb.access_cycle - 1;
        env.read(env.creg(c, "EDG_CREG_TRACE_DAMAGED_HI"), high);
        if (edg_trace_damage_seen(c, low, low_cycle, high, env.apb.access_cycle - 1) != 0)
          tb_error($sformatf("%s: channel %0d TRACE_DAMAGED_HI 0x%08x LO 0x%08x, the model holds line %0d",
                             what, c, high, low, edg_trace_damaged_line(c, cycle_now)));
        lines = {lines, $sformatf(" %0d", edg_trace_damaged_line(c, cycle_now))};
      end
      $display("%s: TRACE_STATUS 0x%03x, damaged line by channel%s", what, status, lines);
    endtask

    function longint total_commits();
      longint sum = 0;
      for (int c = 0; c < env.channels; c++) sum += edg_trace_result(c, RESULT_COMMITS);
      return sum;
    endfunction

    function longint host_commands();
      longint sum = 0;
      for (int c = 0; c < env.channels; c++) sum += edg_mem_count(c, COUNT_COMMANDS);
      return sum;
    endfunction

    task expect_cause(int expected, string what);
      if (edg_trace_result(-1, GLOBAL_CAUSE) != expected)
        tb_error($sformatf(
                 "%s: the model saw trigger cause %0d, the test meant %0d",
                 what,
                 edg_trace_result(
                     -1, GLOBAL_CAUSE
                 ),
                 expected
                 ));
    endtask

    // host lines of one extent that all hosts share, on few lines so hosts collide
    function void share_lines(int host, int offset_mask);
      env.agent[host].extent_index.push_back(INDEX_SHARED);
      env.agent[host].extent_pool.push_back(POOL_SHARED);
      env.agent[host].offset_mask = offset_mask;
    endfunction

    // a capture of every commit under random traffic, lossless then best effort
    task trace_full_random();
      env.busy_settings();
      env.bring_up();
      set_trace_base(TRACE_EXTENT);
      capture_defaults();
      for (int h = 0; h < env.hosts; h++) begin
        share_lines(h, 'hFF);
        env.agent[h].poison_permille = 20;
        env.random_traffic(h, 1'b1, 600);
      end
      env.cycles(500);
      for (int round = 0; round < 2; round++) begin
        string what;
        what = $sformatf("trace_full_random capture %0d", round);
        trace_mode = mode(round == 1, 1'b0, 1'b0, 1'b0);
        trace_arm(1'b1, what);
        env.cycles(6000);
        trace_stop();
        trace_wait_stopped(40000, what);
        quiesce();
        trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), what);
        expect_cause(hdr("EDG_TRIGGER_IMMEDIATE"), what);
        if (total_commits() < 1000)
          tb_error($sformatf("%s: only %0d commits were logged", what, total_commits()));
        for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b1, 600);
      end
      env.cycles(500);
      env.finish("trace_full_random");
    endtask

    // ring lines from what memory saw: four records a line, less the spill writes
    task wait_ring_full(longint arm_commands[4], int margin, int limit, string what);
      longint start;
      longint level;
      bit     full;
      start = cycle_now;
      do begin
        env.cycles(50);
        full = 1'b1;
        for (int c = 0; c < env.channels; c++) begin
          level = (edg_mem_count(c, COUNT_COMMANDS) - arm_commands[c] + 1) / 4 -
              edg_trace_spill_count(c);
          if (level < ring_lines - margin) full = 1'b0;
        end
      end while (!full && cycle_now - start < limit);
      $display("%s: ring full by the count at memory after %0d cycles", what, cycle_now - start);
      if (!full) tb_error($sformatf("%s: the ring did not fill within %0d cycles", what, limit));
    endtask

    // saturated channels with a spill held to a few tracker entries, so the ring fills
    task trace_ring_full(string name, bit best_effort);
      longint arm_commands[4];
      longint most;
      longint lost;
      longint gaps;
      capture_bring_up();
      edg_mem_config(20, 0, 0, 0);
      log_settings(1, 4);
      trace_urgent = 8;
      for (int h = 0; h < env.hosts; h++) saturate(h);
      env.cycles(1000);
      trace_mode = mode(best_effort, 1'b0, 1'b0, 1'b0);
      for (int c = 0; c < env.channels; c++) arm_commands[c] = edg_mem_count(c, COUNT_COMMANDS);
      trace_arm(1'b1, name);
      wait_ring_full(arm_commands, 16, ring_lines * 40, name);
      env.cycles(3000);
      trace_stop();
      trace_wait_stopped(200000, name);
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), name);
      most = 0;
      lost = 0;
      gaps = 0;
      for (int c = 0; c < env.channels; c++) begin
        if (edg_trace_result(c, RESULT_RING_MOST) > most)
          most = edg_trace_result(c, RESULT_RING_MOST);
        lost += edg_trace_result(c, RESULT_LOST);
        gaps += edg_trace_result(c, RESULT_GAPS);
      end
      $display("%s: the ring held at most %0d of %0d lines, %0d records lost in %0d gaps", name,
               most, ring_lines, lost, gaps);
      if (!best_effort && most < ring_lines - 16)
        tb_error($sformatf(
                 "%s: the ring held at most %0d of %0d lines, so the hold was not reached",
                 name,
                 most,
                 ring_lines
                 ));
      if (best_effort && (lost == 0 || gaps == 0))
        tb_error($sformatf("%s: no record was dropped, so the full ring was not reached", name));
      log_settings(1, edg_log_reserve_reset(env.trackers));
      env.finish(name);
    endtask

    // one host repeating a line while the others keep their latency and every channel its rate
    task trace_hot_line();
      int     latency_before [8];
      int     latency_after  [8];
      longint commands_before[4];
      longint commands_after [4];
      longint start          [4];
      longint hot;
      int     window;
      int     worst;
      capture_bring_up();
      for (int h = 1; h < env.hosts; h++) begin
        env.agent[h].rsp_credit_target = 128;
        env.random_traffic(h, 1'b1, 300, 600, 300);
      end
      trace_arm(1'b1, "trace_hot_line");
      window = 10000;
      env.cycles(1000);
      for (int h = 1; h < env.hosts; h++) env.agent[h].start_measure();
      for (int c = 0; c < env.channels; c++) start[c] = edg_mem_count(c, COUNT_COMMANDS);
      env.cycles(window);
      for (int c = 0; c < env.channels; c++)
        commands_before[c] = edg_mem_count(c, COUNT_COMMANDS) - start[c];
      for (int h = 1; h < env.hosts; h++) latency_before[h] = env.agent[h].latency_percentile(99);

      // host 0 on one line of channel 0, reads and writes
      hot = env.line_on(0, INDEX_PRIVATE_A, env.random_offset(), 0);
      env.agent[0].hot_line = hot;
      env.agent[0].rsp_credit_target = 128;
      env.random_traffic(0, 1'b1, 1000, 500, 500);
      env.cycles(1000);
      for (int h = 1; h < env.hosts; h++) env.agent[h].start_measure();
      for (int c = 0; c < env.channels; c++) start[c] = edg_mem_count(c, COUNT_COMMANDS);
      env.cycles(window);
      for (int c = 0; c < env.channels; c++)
        commands_after[c] = edg_mem_count(c, COUNT_COMMANDS) - start[c];
      worst = -1000;
      for (int h = 1; h < env.hosts; h++) begin
        latency_after[h] = env.agent[h].latency_percentile(99);
        $display("trace_hot_line: host %0d p99 read latency %0d alone, %0d beside the hot line", h,
                 latency_before[h], latency_after[h]);
        if (latency_before[h] < 0 || latency_after[h] < 0)
          tb_error($sformatf("trace_hot_line: host %0d completed no reads", h));
        else if (latency_after[h] - latency_before[h] > worst)
          worst = latency_after[h] - latency_before[h];
      end
      $display("FIGURE trace_hot_line %0d 64", worst);
      if (worst > 64)
        tb_error($sformatf("trace_hot_line: a host's p99 read latency grew by %0d cycles", worst));
      for (int c = 0; c < env.channels; c++) begin
        $display("trace_hot_line: channel %0d, %0d host commands before, %0d with the hot line", c,
                 commands_before[c], commands_after[c]);
        if (real'(commands_after[c]) < 0.9 * real'(commands_before[c]))
          tb_error($sformatf(
                   "trace_hot_line: channel %0d fell from %0d to %0d commands",
                   c,
                   commands_before[c],
                   commands_after[c]
                   ));
      end
      env.agent[0].hot_line = -1;
      trace_stop();
      trace_wait_stopped(40000, "trace_hot_line");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "trace_hot_line");
      env.finish("trace_hot_line");
    endtask

    // two hosts' heads to one line in one cycle, both logged, one after the other's completion
    task trace_same_cycle_pair();
      longint line;
      longint when;
      int     first;
      int     second;
      capture_bring_up();
      if (env.hosts < 2) tb_error("trace_same_cycle_pair needs two hosts");
      trace_arm(1'b1, "trace_same_cycle_pair");
      for (int round = 0; round < 64; round++) begin
        first  = round % env.hosts;
        second = (round + 1 + round / env.hosts) % env.hosts;
        if (second == first) second = (first + 1) % env.hosts;
        line = random_line(first, INDEX_SHARED, round % env.channels);
        when = cycle_now + 20;
        case (round % 4)
          0: begin
            env.agent[first].push(OP_WR, line, '1, 1'b0, when);
            env.agent[second].push(OP_RD, line, '1, 1'b0, when);
          end
          1: begin
            env.agent[first].push(OP_RD, line, '1, 1'b0, when);
            env.agent[second].push(OP_WR, line, '1, 1'b0, when);
          end
          2: begin
            env.agent[first].push(OP_WRM, line, 64'h00FF_00FF_00FF_00FF, 1'b0, when);
            env.agent[second].push(OP_WRM, line, 64'hFF00_FF00_FF00_FF00, 1'b0, when);
          end
          default: begin
            env.agent[first].push(OP_RD, line, '1, 1'b0, when);
            env.agent[second].push(OP_RD, line, '1, 1'b0, when);
          end
        endcase
        env.wait_idle(first);
        env.wait_idle(second);
      end
      for (int h = 0; h < env.hosts; h++)
        if (env.agent[h].late_sends != 0)
          tb_error(
              $sformatf(
              "trace_same_cycle_pair: host %0d sent %0d requests late", h, env.agent[h].late_sends
              ));
      trace_stop();
      trace_wait_stopped(20000, "trace_same_cycle_pair");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "trace_same_cycle_pair");
      if (total_commits() != 128)
        tb_error($sformatf("trace_same_cycle_pair: %0d commits logged, 128 sent", total_commits()));
      env.finish("trace_same_cycle_pair");
    endtask

    // background traffic of every host but the trigger host
    task background(int skip, bit on);
      for (int h = 0; h < env.hosts; h++) if (h != skip) env.random_traffic(h, on, 300, 500, 300);
    endtask

    // each trigger and each reachable stop cause, one capture each
    task trace_triggers();
      int     last;
      int     status;
      int     previous;
      int     irq;
      longint now_time;
      longint trigger_line;
      capture_bring_up();
      last = env.hosts - 1;
      env.add_extent(1 << 0, INDEX_TRIGGER, POOL_TRIGGER, 1'b1, 1'b1, 1'b0);
      trigger_line = env.line_on(0, INDEX_TRIGGER, env.random_offset(), 0);

      // immediate start, stop by command
      background(-1, 1'b1);
      capture_defaults();
      trace_arm(1'b1, "immediate");
      env.cycles(2000);
      trace_stop();
      trace_wait_stopped(20000, "immediate");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "immediate");
      expect_cause(hdr("EDG_TRIGGER_IMMEDIATE"), "immediate");

      // host trigger, stop at the record limit
      background(last, 1'b1);
      capture_defaults();
      trace_mode = mode(1'b0, 1'b1, 1'b0, 1'b0);
      trace_host_mask = 1 << last;
      trace_record_limit = 300;
      trace_arm(1'b1, "host trigger");
      env.cycles(600);
      read_status(status);
      if (!status_bit(status, "ARMED"))
        tb_error($sformatf("host trigger: TRACE_STATUS 0x%03x before the host sent", status));
      env.random_traffic(last, 1'b1, 300, 500, 300);
      trace_wait_stopped(40000, "host trigger");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_LIMIT"), "host trigger");
      expect_cause(hdr("EDG_TRIGGER_HOST"), "host trigger");

      // range trigger on an extent no background traffic uses, stop by command
      background(-1, 1'b1);
      capture_defaults();
      trace_mode = mode(1'b0, 1'b0, 1'b1, 1'b0);
      trace_range_base = longint'(POOL_TRIGGER) << 24;
      trace_range_limit = (longint'(POOL_TRIGGER) << 24) | 'hFFFFFF;
      trace_arm(1'b1, "range trigger");
      env.cycles(600);
      read_status(status);
      if (!status_bit(status, "ARMED"))
        tb_error($sformatf("range trigger: TRACE_STATUS 0x%03x before a request in range", status));
      env.agent[0].push(OP_WR, trigger_line);
      env.cycles(2000);
      trace_stop();
      trace_wait_stopped(20000, "range trigger");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "range trigger");
      expect_cause(hdr("EDG_TRIGGER_RANGE"), "range trigger");

      // time window, stop at its end
      background(-1, 1'b1);
      capture_defaults();
      time_read(now_time);
      trace_mode = mode(1'b0, 1'b0, 1'b0, 1'b1);
      trace_window_start = (now_time + 1500) % TIME_WRAP;
      trace_window_end = (now_time + 4000) % TIME_WRAP;
      trace_arm(1'b1, "window trigger");
      trace_wait_stopped(20000, "window trigger");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_WINDOW"), "window trigger");
      expect_cause(hdr("EDG_TRIGGER_WINDOW"), "window trigger");

      // one request fires the host and the range trigger together, host wins the tie
      background(0, 1'b1);
      capture_defaults();
      trace_mode = mode(1'b0, 1'b1, 1'b1, 1'b0);
      trace_host_mask = 1 << 0;
      trace_range_base = longint'(POOL_TRIGGER) << 24;
      trace_range_limit = (longint'(POOL_TRIGGER) << 24) | 'hFFFFFF;
      trace_arm(1'b1, "tie");
      env.cycles(300);
      env.agent[0].push(OP_RD, trigger_line);
      env.cycles(20);
      env.random_traffic(0, 1'b1, 300, 500, 300);
      env.cycles(1500);
      trace_stop();
      trace_wait_stopped(20000, "tie");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "tie");
      expect_cause(hdr("EDG_TRIGGER_HOST"), "tie");

      // a stop before any trigger ends the arm at once, and writes nothing
      background(last, 1'b1);
      capture_defaults();
      trace_mode = mode(1'b0, 1'b1, 1'b0, 1'b0);
      trace_host_mask = 1 << last;
      trace_arm(1'b1, "stop while armed");
      env.cycles(300);
      trace_stop();
      read_status(status);
      if (!status_bit(
              status, "STOPPED"
          ) || env.field(
              status, "EDG_TRACE_STATUS_STOP_CAUSE"
          ) != hdr(
              "EDG_STOP_COMMAND"
          ))
        tb_error($sformatf("stop while armed: TRACE_STATUS 0x%03x in the next read", status));
      trace_wait_stopped(100, "stop while armed");
      quiesce();
      trace_verify(1'b0, hdr("EDG_STOP_COMMAND"), "stop while armed");

      // a stop with no capture changes nothing
      read_status(previous);
      trace_stop();
      env.cycles(20);
      read_status(status);
      env.read(hdr("EDG_REG_IRQ_STATUS"), irq);
      if (status != previous || (irq & hdr("EDG_IRQ_TRACE_STOPPED")) != 0)
        tb_error($sformatf(
                 "a stop with no capture: TRACE_STATUS 0x%03x, was 0x%03x, IRQ_STATUS 0x%02x",
                 status,
                 previous,
                 irq
                 ));
      $display(
          "trace_triggers: region full (cause 4) needs a region to fill, and the smallest holds 2^22 lines");
      env.finish("trace_triggers");
    endtask

    // a window across the wrap of the time base
    task trace_time_wrap();
      longint wrapped;
      longint commits;
      capture_bring_up();
      background(-1, 1'b1);
      time_write(TIME_WRAP - 8000);
      trace_mode = mode(1'b0, 1'b0, 1'b0, 1'b1);
      trace_window_start = TIME_WRAP - 4000;
      trace_window_end = 3000;
      trace_arm(1'b1, "trace_time_wrap");
      trace_wait_stopped(30000, "trace_time_wrap");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_WINDOW"), "trace_time_wrap");
      expect_cause(hdr("EDG_TRIGGER_WINDOW"), "trace_time_wrap");
      wrapped = 0;
      for (int c = 0; c < env.channels; c++) wrapped += edg_trace_result(c, RESULT_WRAPPED);
      commits = total_commits();
      $display("trace_time_wrap: %0d of %0d commit records arrived after the wrap", wrapped,
               commits);
      if (wrapped == 0 || wrapped == commits)
        tb_error("trace_time_wrap: the logged arrivals do not straddle the wrap");
      env.finish("trace_time_wrap");
    endtask

    // host commands per channel and cycle, and lines served to the hosts from the given one up
    task channel_rate(int window, int from_host, output real rate, output real served);
      longint start;
      longint lines;
      for (int h = 0; h < env.hosts; h++) env.agent[h].start_measure();
      start = host_commands();
      env.cycles(window);
      rate  = real'(host_commands() - start) / real'(window * env.channels);
      lines = 0;
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].measure = 1'b0;
        if (h >= from_host) lines += env.agent[h].served_lines;
      end
      served = real'(lines) / real'(window);
    endtask

    // hosts 0 and 1 send one line in consecutive cycles while the others saturate
    task consecutive_pairs(int pairs, output real rate);
      real    others;
      longint line;
      longint base;
      for (int h = 0; h < 2; h++) env.random_traffic(h, 1'b0);
      for (int h = 0; h < 2; h++) env.wait_idle(h, 60000);
      base = cycle_now + 50;
      for (int pair = 0; pair < pairs; pair++) begin
        line = env.line_on(0, INDEX_SHARED, env.random_offset(), pair % env.channels);
        env.agent[0].push(pair % 2 == 0 ? OP_WR : OP_RD, line, '1, 1'b0, base + 2 * pair);
        env.agent[1].push(pair % 3 == 0 ? OP_WR : OP_RD, line, '1, 1'b0, base + 2 * pair + 1);
      end
      env.cycles(350);
      channel_rate(pairs, 2, rate, others);
      for (int h = 0; h < 2; h++) env.wait_idle(h, 60000);
      for (int h = 0; h < 2; h++) saturate(h);
    endtask

    // a write read straight back, and two hosts on one line in consecutive cycles
    task trace_write_read_back();
      real    plain;
      real    plain_others;
      real    read_back;
      real    read_back_others;
      real    live_pairs;
      real    captured_pairs;
      longint line;
      capture_bring_up();
      // the limit set as the specification advises, near the memory model's bandwidth-delay product
      env.write(hdr("EDG_REG_INFLIGHT_LIMIT"), 112);
      env.commit();
      for (int h = 0; h < env.hosts; h++) saturate(h);
      env.cycles(1000);
      consecutive_pairs(3000, live_pairs);
      trace_arm(1'b1, "trace_write_read_back");
      env.cycles(1000);
      channel_rate(5000, 1, plain, plain_others);

      // host 0 writes fresh lines and reads each straight back, which holds only its own queue
      env.random_traffic(0, 1'b0);
      for (int pair = 0; pair < 40 * env.channels; pair++) begin
        line = env.line_on(0, INDEX_PRIVATE_A, env.random_offset(), pair % env.channels);
        env.agent[0].push(OP_WR, line);
        env.agent[0].push(OP_RD, line);
      end
      env.cycles(300);
      channel_rate(4000, 1, read_back, read_back_others);
      env.wait_idle(0, 60000);
      saturate(0);
      consecutive_pairs(3000, captured_pairs);
      $display(
          "trace_write_read_back: hosts from 1 on served %0.3f lines per cycle plain, %0.3f beside the reads back",
          plain_others, read_back_others);
      $display(
          "trace_write_read_back: %0.3f commands per channel and cycle with consecutive same-line pairs live, %0.3f capturing",
          live_pairs, captured_pairs);
      $display("FIGURE trace_write_read_back %0.1f 90", 100.0 * read_back_others / plain_others);
      $display("FIGURE trace_consecutive_pair %0.1f 90", 100.0 * captured_pairs / live_pairs);
      if (read_back_others < 0.9 * plain_others)
        tb_error($sformatf(
                 "trace_write_read_back: the other hosts fell from %0.3f to %0.3f lines per cycle",
                 plain_others,
                 read_back_others
                 ));
      if (captured_pairs < 0.9 * live_pairs)
        tb_error($sformatf(
                 "trace_write_read_back: consecutive same-line pairs ran at %0.3f capturing, %0.3f live",
                 captured_pairs,
                 live_pairs
                 ));
      trace_stop();
      trace_wait_stopped(40000, "trace_write_read_back");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "trace_write_read_back");
      env.finish("trace_write_read_back");
    endtask

    // host and range triggers while every host is loaded and one channel is backed up
    task trace_triggered_under_load();
      int     held;
      longint trigger_line;
      capture_bring_up();
      held = env.channels - 1;
      env.add_extent(1 << 1, INDEX_TRIGGER, POOL_TRIGGER, 1'b1, 1'b1, 1'b0);
      trigger_line = env.line_on(1, INDEX_TRIGGER, env.random_offset(), 0);

      // host 0 starts sending after the arm
      for (int h = 1; h < env.hosts; h++) saturate(h);
      env.cycles(1000);
      trace_mode = mode(1'b0, 1'b1, 1'b0, 1'b0);
      trace_host_mask = 1 << 0;
      edg_mem_hold(held, cycle_now + 700);
      trace_arm(1'b1, "host trigger under load");
      env.cycles(100);
      saturate(0);
      env.cycles(3000);
      trace_stop();
      trace_wait_stopped(40000, "host trigger under load");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "host trigger under load");
      expect_cause(hdr("EDG_TRIGGER_HOST"), "host trigger under load");

      // one request of host 1 into the trigger extent
      capture_defaults();
      for (int h = 0; h < env.hosts; h++) saturate(h);
      env.cycles(1000);
      trace_mode = mode(1'b0, 1'b0, 1'b1, 1'b0);
      trace_range_base = longint'(POOL_TRIGGER) << 24;
      trace_range_limit = (longint'(POOL_TRIGGER) << 24) | 'hFFFFFF;
      edg_mem_hold(0, cycle_now + 700);
      trace_arm(1'b1, "range trigger under load");
      env.cycles(100);
      env.agent[1].push(OP_RD, trigger_line);
      env.cycles(3000);
      trace_stop();
      trace_wait_stopped(40000, "range trigger under load");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "range trigger under load");
      expect_cause(hdr("EDG_TRIGGER_RANGE"), "range trigger under load");
      env.finish("trace_triggered_under_load");
    endtask

    // every host reserve at its largest and one host holding its responses
    task trace_reserve_withhold();
      int     reserve;
      int     stuck;
      int     window;
      longint served_before [8];
      longint spilled_before[4];
      real    rate_before;
      real    rate_after;
      capture_bring_up();
      stuck   = env.hosts - 1;
      reserve = (env.trackers - edg_log_reserve_reset(env.trackers)) / env.hosts;
      for (int h = 0; h < env.hosts; h++)
        env.write(env.hreg(h, "EDG_HREG_TRACKER"), env.place(reserve, "EDG_HOST_TRACKER_RESERVE"
                  ) | env.place(env.trackers, "EDG_HOST_TRACKER_CAP"));
      env.write(hdr("EDG_REG_RSP_TIMEOUT"), 0);
      env.commit();
      for (int h = 0; h < env.hosts; h++) saturate(h);
      env.cycles(1000);
      trace_arm(1'b1, "trace_reserve_withhold");
      window = 4000;
      for (int h = 0; h < env.hosts; h++) env.agent[h].start_measure();
      env.cycles(window);
      for (int h = 0; h < env.hosts; h++) served_before[h] = env.agent[h].served_lines;

      // the last host gives no more response credits
      env.agent[stuck].rsp_credit_target = 0;
      env.cycles(2000);
      for (int h = 0; h < env.hosts; h++) env.agent[h].start_measure();
      for (int c = 0; c < env.channels; c++) spilled_before[c] = edg_trace_spill_count(c);
      env.cycles(window);
      for (int h = 0; h < stuck; h++) begin
        rate_before = real'(served_before[h]) / real'(window);
        rate_after  = real'(env.agent[h].served_lines) / real'(window);
        $display(
            "trace_reserve_withhold: host %0d served %0.3f lines per cycle, %0.3f with host %0d stuck",
            h, rate_before, rate_after, stuck);
        if (rate_after < 0.5 * rate_before)
          tb_error($sformatf(
                   "trace_reserve_withhold: host %0d fell from %0.3f to %0.3f lines per cycle",
                   h,
                   rate_before,
                   rate_after
                   ));
      end
      for (int c = 0; c < env.channels; c++)
        if (edg_trace_spill_count(c) == spilled_before[c])
          tb_error($sformatf(
                   "trace_reserve_withhold: channel %0d spilled nothing while host %0d was stuck",
                   c,
                   stuck
                   ));

      // the flush must end while the host still holds its responses
      trace_stop();
      trace_wait_stopped(40000, "trace_reserve_withhold");
      env.agent[stuck].rsp_credit_target = 128;
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "trace_reserve_withhold");
      env.write(hdr("EDG_REG_RSP_TIMEOUT"), hdr("EDG_RSP_TIMEOUT_RESET"));
      env.commit();
      env.finish("trace_reserve_withhold");
    endtask

    // a stop while the ring holds many lines: stopped follows the last spill B
    task trace_stop_flush();
      longint most;
      capture_bring_up();
      edg_mem_config(20, 0, 0, 0);
      log_settings(1, 4);
      for (int h = 0; h < env.hosts; h++) saturate(h);
      env.cycles(1000);
      trace_arm(1'b1, "trace_stop_flush");
      env.cycles(ring_lines * 4);
      trace_stop();
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b0);
      trace_wait_stopped(200000, "trace_stop_flush");
      if (!flushing_seen) tb_error("trace_stop_flush: TRACE_STATUS never showed the flush");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "trace_stop_flush");
      most = 0;
      for (int c = 0; c < env.channels; c++)
        if (edg_trace_result(c, RESULT_RING_MOST) > most)
          most = edg_trace_result(c, RESULT_RING_MOST);
      $display("trace_stop_flush: the ring held at most %0d lines", most);
      if (most < 32) tb_error($sformatf("trace_stop_flush: the ring held only %0d lines", most));
      log_settings(1, edg_log_reserve_reset(env.trackers));
      env.finish("trace_stop_flush");
    endtask

    task expect_refused(string what);
      int status;
      read_status(status);
      if (!status_bit(status, "REFUSED"))
        tb_error($sformatf("%s: TRACE_STATUS 0x%03x, refused is clear", what, status));
    endtask

    // arms that must be refused, and the trace interrupt
    task trace_arm_refused();
      int status;
      int records;
      int irq;
      int last;
      env.quiet_settings();
      edg_mem_config(100, 20, 0, 0);
      env.bring_up();
      capture_defaults();
      last = env.hosts - 1;
      background(-1, 1'b1);

      // no trace region
      trace_arm(1'b0, "TRACE_BASE 0");
      read_status(status);
      if (status != env.place(1, "EDG_TRACE_STATUS_REFUSED"))
        tb_error($sformatf("TRACE_BASE 0: TRACE_STATUS 0x%03x after the refused arm", status));

      // no log reserve
      set_trace_base(TRACE_EXTENT);
      log_settings(1, 0);
      trace_arm(1'b0, "LOG_RESERVE 0");
      log_settings(1, edg_log_reserve_reset(env.trackers));

      // a second arm while capturing leaves the capture running
      trace_arm(1'b1, "first arm");
      env.cycles(1000);
      trace_arm(1'b0, "arm while capturing");
      read_status(status);
      if (!status_bit(status, "CAPTURING"))
        tb_error($sformatf("arm while capturing: TRACE_STATUS 0x%03x", status));
      env.cycles(1000);
      trace_stop();
      trace_wait_stopped(20000, "arm while capturing");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "arm while capturing");

      // the interrupt follows IRQ_ENABLE, and a refused arm clears no counter
      trace_stop();
      env.cycles(10);
      env.read(hdr("EDG_REG_IRQ_STATUS"), irq);
      if ((irq & hdr("EDG_IRQ_TRACE_STOPPED")) != 0)
        tb_error("a stop after the capture raised IRQ_STATUS.trace_stop again");
      env.read(env.creg(0, "EDG_CREG_TRACE_RECORDS"), records);
      set_trace_base(0);
      trace_arm(1'b0, "refused arm after a capture");
      env.expect_register(env.creg(0, "EDG_CREG_TRACE_RECORDS"), records,
                          "TRACE_RECORDS after a refused arm");
      set_trace_base(TRACE_EXTENT);

      // a second arm while armed, then a stop that ends the arm
      trace_mode = mode(1'b0, 1'b1, 1'b0, 1'b0);
      trace_host_mask = 1 << last;
      background(last, 1'b1);
      trace_arm(1'b1, "arm for a host trigger");
      env.cycles(200);
      trace_arm(1'b0, "arm while armed");
      read_status(status);
      if (!status_bit(status, "ARMED"))
        tb_error($sformatf("arm while armed: TRACE_STATUS 0x%03x", status));
      trace_stop();
      trace_wait_stopped(100, "stop while armed");
      quiesce();
      trace_verify(1'b0, hdr("EDG_STOP_COMMAND"), "stop while armed");

      // an arm during the flush
      capture_defaults();
      edg_mem_config(20, 0, 0, 0);
      log_settings(1, 1);
      for (int h = 0; h < env.hosts; h++) saturate(h);
      trace_arm(1'b1, "arm before a long flush");
      env.cycles(3000);
      trace_stop();
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b0);
      do read_status(status); while (status_bit(status, "CAPTURING"));
      if (status_bit(status, "STOPPED"))
        tb_error("the flush ended before an arm could be tried in it");
      else begin
        env.write(hdr("EDG_REG_TRACE_CTRL"), hdr("EDG_TRACE_CTRL_ARM_MASK"));
        read_status(status);
        if (!status_bit(status, "REFUSED") || status_bit(status, "ARMED"))
          tb_error($sformatf("arm while flushing: TRACE_STATUS 0x%03x", status));
      end
      trace_wait_stopped(200000, "arm while flushing");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "arm while flushing");
      log_settings(1, edg_log_reserve_reset(env.trackers));

      // the interrupt line follows the enable
      trace_arm(1'b1, "arm for the interrupt");
      env.cycles(300);
      trace_stop();
      do read_status(status); while (!status_bit(status, "STOPPED"));
      env.write(hdr("EDG_REG_IRQ_ENABLE"), hdr("EDG_IRQ_ALL") & ~hdr("EDG_IRQ_TRACE_STOPPED"));
      env.cycles(2);
      if (env.ctrl.irq !== 1'b0) tb_error("pool_irq_o is high with only a disabled bit set");
      env.write(hdr("EDG_REG_IRQ_ENABLE"), hdr("EDG_IRQ_ALL"));
      env.cycles(2);
      if (env.ctrl.irq !== 1'b1) tb_error("pool_irq_o is low with IRQ_STATUS.trace_stop enabled");
      env.write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_TRACE_STOPPED"));
      env.cycles(2);
      if (env.ctrl.irq !== 1'b0)
        tb_error("pool_irq_o is high after IRQ_STATUS.trace_stop was cleared");
      quiesce();
      env.finish("trace_arm_refused");
    endtask

    // trace registers at their reset values, the time base counting from 0
    task check_trace_reset(longint released);
      int     low;
      int     high;
      longint setup;
      longint now_time;
      env.read(hdr("EDG_REG_TIME_LO"), low);
      setup = env.apb.access_cycle - 1;
      env.read(hdr("EDG_REG_TIME_HI"), high);
      now_time = (longint'(high & hdr("EDG_TIME_HI_MASK")) << 32) | longint'(unsigned'(low));
      if (now_time > setup - released || now_time < setup - released - 8)
        tb_error($sformatf(
                 "the time base reads %0d, %0d cycles after rst_n rose", now_time, setup - released
                 ));
      edg_trace_time(setup, now_time);
      env.expect_register(hdr("EDG_REG_TRACE_STATUS"), hdr("EDG_TRACE_STATUS_RESET"),
                          "TRACE_STATUS");
      env.expect_register(hdr("EDG_REG_TRACE_CTRL"), hdr("EDG_TRACE_CTRL_RESET"), "TRACE_CTRL");
      env.expect_register(hdr("EDG_REG_TRACE_HOST_MASK"), hdr("EDG_TRACE_HOST_MASK_RESET"),
                          "TRACE_HOST_MASK");
      env.expect_register(hdr("EDG_REG_TRACE_RANGE_BASE_LO"), hdr("EDG_TRACE_RANGE_RESET"),
                          "TRACE_RANGE_BASE_LO");
      env.expect_register(hdr("EDG_REG_TRACE_RANGE_BASE_HI"), hdr("EDG_TRACE_RANGE_RESET"),
                          "TRACE_RANGE_BASE_HI");
      env.expect_register(hdr("EDG_REG_TRACE_RANGE_LIMIT_LO"), hdr("EDG_TRACE_RANGE_RESET"),
                          "TRACE_RANGE_LIMIT_LO");
      env.expect_register(hdr("EDG_REG_TRACE_RANGE_LIMIT_HI"), hdr("EDG_TRACE_RANGE_RESET"),
                          "TRACE_RANGE_LIMIT_HI");
      env.expect_register(hdr("EDG_REG_TRACE_WINDOW_START_LO"), hdr("EDG_TRACE_WINDOW_RESET"),
                          "TRACE_WINDOW_START_LO");
      env.expect_register(hdr("EDG_REG_TRACE_WINDOW_START_HI"), hdr("EDG_TRACE_WINDOW_RESET"),
                          "TRACE_WINDOW_START_HI");
      env.expect_register(hdr("EDG_REG_TRACE_WINDOW_END_LO"), hdr("EDG_TRACE_WINDOW_RESET"),
                          "TRACE_WINDOW_END_LO");
      env.expect_register(hdr("EDG_REG_TRACE_WINDOW_END_HI"), hdr("EDG_TRACE_WINDOW_RESET"),
                          "TRACE_WINDOW_END_HI");
      env.expect_register(hdr("EDG_REG_TRACE_RECORD_LIMIT"), hdr("EDG_TRACE_RECORD_LIMIT_RESET"),
                          "TRACE_RECORD_LIMIT");
      env.expect_register(hdr("EDG_REG_TRACE_URGENT"), edg_trace_urgent_reset(env.records),
                          "TRACE_URGENT");
      env.expect_register(hdr("EDG_REG_LOG_WEIGHT"), hdr("EDG_LOG_WEIGHT_RESET"), "LOG_WEIGHT");
      env.expect_register(hdr("EDG_REG_LOG_RESERVE"), edg_log_reserve_reset(env.trackers),
                          "LOG_RESERVE");
      for (int c = 0; c < env.channels; c++) begin
        env.expect_register(env.creg(c, "EDG_CREG_TRACE_RECORDS"), hdr("EDG_TRACE_COUNTER_RESET"),
                            $sformatf("channel %0d TRACE_RECORDS", c));
        env.expect_register(env.creg(c, "EDG_CREG_TRACE_DROPPED"), hdr("EDG_TRACE_COUNTER_RESET"),
                            $sformatf("channel %0d TRACE_DROPPED", c));
        env.expect_register(env.creg(c, "EDG_CREG_TRACE_SPILLED"), hdr("EDG_TRACE_COUNTER_RESET"),
                            $sformatf("channel %0d TRACE_SPILLED", c));
      end
    endtask

    // rst_n while capturing, then an access on every port in the first cycle out of reset
    task trace_reset_mid_capture();
      int     value;
      longint released;
      capture_bring_up();
      background(-1, 1'b1);
      trace_arm(1'b1, "capture cut by reset");
      env.cycles(2500 + random_below(500));
      env.assert_reset();
      env.cycles(3 + random_below(5));
      env.release_reset();
      released = cycle_now;

      // the synchronizer takes two edges, so these accesses land in the first cycle out of reset
      env.cycles(2);
      for (int h = 0; h < env.hosts; h++) env.agent[h].poke = 1'b1;
      env.read(hdr("EDG_REG_TRACE_STATUS"), value);
      if (value != hdr("EDG_TRACE_STATUS_RESET"))
        tb_error($sformatf("TRACE_STATUS reads 0x%03x right after reset", value));
      env.end_reset();
      check_trace_reset(released);
      env.check_reset_values();
      check_hosts_unharmed("a message while inactive");
      env.write(hdr("EDG_REG_IRQ_ENABLE"), hdr("EDG_IRQ_ALL"));
      env.wait_init();
      env.standard_map();
      set_trace_base(TRACE_EXTENT);
      capture_defaults();

      // a whole capture after the reset
      background(-1, 1'b1);
      trace_arm(1'b1, "capture after reset");
      env.cycles(3000);
      trace_stop();
      trace_wait_stopped(20000, "capture after reset");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "capture after reset");
      env.finish("trace_reset_mid_capture");
    endtask

    // host-served lines per cycle over a window, every host saturating
    task served_rate(int window, output real rate);
      longint served;
      for (int h = 0; h < env.hosts; h++) env.agent[h].start_measure();
      env.cycles(window);
      served = 0;
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].measure = 1'b0;
        served += env.agent[h].served_lines;
      end
      rate = real'(served) / real'(window);
    endtask

    // logging cost on host-served lines: every commit, then a fifth of them by a window
    task trace_logging_cost();
      real    none;
      real    full;
      real    triggered;
      real    full_cost;
      real    triggered_cost;
      real    share;
      longint now_time;
      longint commands_before;
      longint commands;
      int     window;
      capture_bring_up();
      window = 20000;
      for (int h = 0; h < env.hosts; h++) saturate(h);
      env.cycles(3000);
      served_rate(window, none);

      // every commit logged
      trace_arm(1'b1, "full capture");
      env.cycles(1000);
      served_rate(window, full);
      trace_stop();
      trace_wait_stopped(40000, "full capture");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "full capture");

      // a window of a sixth of the measurement, flush included
      for (int h = 0; h < env.hosts; h++) saturate(h);
      env.cycles(3000);
      time_read(now_time);
      capture_defaults();
      trace_mode = mode(1'b0, 1'b0, 1'b0, 1'b1);
      trace_window_start = (now_time + 100 + window / 3) % TIME_WRAP;
      trace_window_end = (now_time + 100 + window / 3 + window / 6) % TIME_WRAP;
      trace_arm(1'b1, "triggered capture");
      commands_before = host_commands();
      served_rate(window, triggered);
      commands = host_commands() - commands_before;
      trace_wait_stopped(40000, "triggered capture");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_WINDOW"), "triggered capture");
      share = real'(total_commits()) / real'(commands);

      full_cost = 100.0 * (none - full) / none;
      triggered_cost = 100.0 * (none - triggered) / none;
      $display(
          "trace_logging_cost: %0.3f lines per cycle without capture, %0.3f capturing every commit, %0.3f capturing %0.1f%% of the commits",
          none, full, triggered, 100.0 * share);
      $display("FIGURE trace_logging_cost_full %0.2f 5", full_cost);
      $display("FIGURE trace_logging_cost_triggered %0.2f 5", triggered_cost);
      if (share > 0.2)
        tb_error(
            $sformatf(
            "trace_logging_cost: the triggered capture logged %0.1f%% of the commits", 100.0 * share
            ));
      if (triggered_cost > 5.0)
        tb_error($sformatf(
                 "trace_logging_cost: a triggered capture costs %0.2f%% of the throughput",
                 triggered_cost
                 ));
      env.finish("trace_logging_cost");
    endtask

    // a failed spill write marks its line, an arm stopped before its start keeps the mark, and the
    // next start clears it
    task trace_damaged_kept();
      int     last;
      int     channel;
      int     status;
      int     irq;
      longint line;
      longint start;
      capture_bring_up();
      last    = env.hosts - 1;
      channel = env.channels - 1;
      line    = 2;

      // two spill writes of one channel answered with errors, the lower line first
      background(last, 1'b1);
      edg_mem_fault(channel, edg_log_address(line), 1, hdr("EDG_AXI_RESP_DECERR"), 0,
                    FAULT_DATA_KEEP);
      edg_mem_fault(channel, edg_log_address(line + 3), 1, hdr("EDG_AXI_RESP_SLVERR"), 0,
                    FAULT_DATA_KEEP);
      trace_arm(1'b1, "damaged capture");
      env.cycles(4000);
      trace_stop();
      trace_wait_stopped(40000, "damaged capture");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "damaged capture");
      if (edg_mem_faults_pending() != 0)
        tb_error($sformatf(
                 "damaged capture: channel %0d never spilled region lines %0d and %0d",
                 channel,
                 line,
                 line + 3
                 ));
      if (edg_trace_damaged_line(channel, cycle_now) != line)
        tb_error($sformatf(
                 "damaged capture: the model holds line %0d of channel %0d, not %0d",
                 edg_trace_damaged_line(
                     channel, cycle_now
                 ),
                 channel,
                 line
                 ));
      check_damage("damaged capture");
      env.read(hdr("EDG_REG_IRQ_STATUS"), irq);
      if ((irq & hdr("EDG_IRQ_MEM_ERROR")) == 0)
        tb_error("damaged capture: IRQ_STATUS.mem_error is clear after failed spill writes");
      env.write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_MEM_ERROR"));

      // an arm on a silent host, stopped before its start
      capture_defaults();
      trace_mode = mode(1'b0, 1'b1, 1'b0, 1'b0);
      trace_host_mask = 1 << last;
      trace_arm(1'b1, "arm on a silent host");
      env.cycles(300);
      check_damage("armed on a silent host");
      trace_stop();
      trace_wait_stopped(100, "stop before the start");
      check_damage("stop before the start");
      quiesce();
      trace_verify(1'b0, hdr("EDG_STOP_COMMAND"), "stop before the start");
      if (edg_trace_damaged_line(channel, cycle_now) != line)
        tb_error("stop before the start: the model no longer holds the damaged line");

      // the mark stays while armed and clears at the start that the silent host triggers
      background(last, 1'b1);
      capture_defaults();
      trace_mode = mode(1'b0, 1'b1, 1'b0, 1'b0);
      trace_host_mask = 1 << last;
      trace_arm(1'b1, "host trigger after a damaged capture");
      env.cycles(300);
      check_damage("armed again");
      env.agent[last].push(OP_WR, env.line_on(last, INDEX_PRIVATE_A, 'h55, 0));
      start = cycle_now;
      do begin
        read_status(status);
        if (cycle_now - start > 400) begin
          tb_error($sformatf("host trigger: TRACE_STATUS 0x%03x, no start", status));
          break;
        end
      end while (!status_bit(
          status, "CAPTURING"
      ));
      env.cycles(DAMAGE_SETTLE);
      check_damage("capture started");
      if (edg_trace_damaged_line(channel, cycle_now) != -1)
        tb_error("capture started: the model still holds a damaged line");
      env.cycles(2000);
      trace_stop();
      trace_wait_stopped(40000, "clean capture");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "clean capture");
      expect_cause(hdr("EDG_TRIGGER_HOST"), "clean capture");
      check_damage("clean capture");

      // another damaged capture, then a reset, which clears the mark too
      edg_mem_fault(channel, edg_log_address(line), 1, hdr("EDG_AXI_RESP_SLVERR"), 0,
                    FAULT_DATA_KEEP);
      background(last, 1'b1);
      capture_defaults();
      trace_arm(1'b1, "damaged capture before reset");
      env.cycles(1500);
      trace_stop();
      trace_wait_stopped(40000, "damaged capture before reset");
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), "damaged capture before reset");
      check_damage("damaged capture before reset");
      if (edg_trace_damaged_line(channel, cycle_now) != line)
        tb_error("damaged capture before reset: the model holds no damaged line");
      env.reset(8);
      env.end_reset();
      check_damage("after reset");
      env.write(hdr("EDG_REG_IRQ_ENABLE"), hdr("EDG_IRQ_ALL"));
      env.wait_init();
      env.standard_map();
      env.finish("trace_damaged_kept");
    endtask
  endclass

endpackage
