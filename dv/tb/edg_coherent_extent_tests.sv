package edg_coherent_extent_tests_pkg;
  import edg_tb_pkg::*;
  import edg_env_pkg::*;
  import edg_cover_tests_pkg::*;

  // reference model
  import "DPI-C" function longint edg_model_ext_drain(input int which);

  // memory model controls
  import "DPI-C" function void edg_mem_hold_line(
    input int     channel,
    input longint pool
  );
  import "DPI-C" function int edg_mem_held_ready(
    input int     channel,
    input longint cycle
  );
  import "DPI-C" function void edg_mem_release_held(
    input int     channel,
    input longint cycle
  );

  // figures of edg_model_ext_drain
  localparam int DRAIN_FIRST_END = 0;
  localparam int DRAIN_FIRST_WAITS = 1;
  localparam int DRAIN_SECOND_WAITS = 2;

  localparam int COHERENT_INDEX = 40;
  localparam int SECOND_INDEX = 41;
  localparam int THIRD_INDEX = 42;
  localparam int SPARE_INDEX = 43;
  localparam int READ_ONLY_INDEX = 44;
  localparam int PAIR_INDEX = 45;
  localparam int COHERENT_POOL = 200;
  localparam int OTHER_POOL = 201;
  localparam int PLAIN_FIRST_POOL = 202;
  localparam int SPARE_POOL = 203;
  localparam int PAIR_POOL = 205;
  localparam int NEIGHBOUR_POOL = 206;

  // where a request at the port fell against a release
  localparam int STEP_BEFORE = 0;
  localparam int STEP_FIRST_DRAIN = 1;
  localparam int STEP_SECOND_DRAIN = 2;
  localparam int STEP_AFTER = 3;
  localparam int STEPS = 4;

  // requests at the port up to this many cycles after the EXT_CMD access phase see the old map
  localparam int OLD_MAP_CYCLES = 3;

  class edg_coherent_extent_tests extends edg_cover_tests;
    int host_a;
    int host_b;
    int stream_generation;
    int stream_step [8];

    function new(edg_env env);
      super.new(env);
      host_a = 0;
      host_b = env.hosts - 1;
    endfunction

    // these tests draw from a stream of their own, the inherited ones keep theirs
    virtual task run(string name);
      case (name)
        "extent_coherent_refusals": begin
          stream = 43;
          refusals();
        end
        "extent_coherent_release": begin
          stream = 43;
          release_steps();
        end
        "extent_coherent_reset": begin
          stream = 43;
          reset_mid_release();
        end
        default: super.run(name);
      endcase
    endtask

    // coherent traffic: mapping, snoops and filter counters

    task map_coherent(int owners, int index, int pool, bit read_right = 1'b1, bit write_right = 1'b1);
      env.add_coherent_extent(owners, index, pool, read_right, write_right);
    endtask

    // the next snoop for a line at a host port, counting from the given entry of its list
    task wait_snoop(int host, longint line, output snoop_seen_t snoop, input int from = -1,
                    input int limit = 4000, input string what = "");
      longint start;
      int     index;
      index = from < 0 ? 0 : from;
      start = cycle_now;
      snoop.opcode = -1;
      forever begin
        for (; index < env.agent[host].snoops_seen.size(); index++)
        if (env.agent[host].snoops_seen[index].line == line) begin
          snoop = env.agent[host].snoops_seen[index];
          return;
        end
        if (cycle_now - start > limit) begin
          tb_error($sformatf("%s: host %0d got no snoop for line 0x%09x within %0d cycles", what, host,
                             line, limit));
          return;
        end
        @(posedge env.ctrl.clk);
      end
    endtask

    function int snoops_for(int host, longint line);
      int count;
      foreach (env.agent[host].snoops_seen[i]) if (env.agent[host].snoops_seen[i].line == line) count++;
      return count;
    endfunction

    task filter_counter(int channel, string name, output int value);
      env.read(env.freg(channel, name), value);
    endtask

    function string status_name(int code);
      case (code)
        hdr("EDG_EXT_STATUS_OK"):            return "OK";
        hdr("EDG_EXT_STATUS_BUSY_MAP"):      return "BUSY_MAP";
        hdr("EDG_EXT_STATUS_TRACE"):         return "TRACE";
        hdr("EDG_EXT_STATUS_NOT_VALID"):     return "NOT_VALID";
        hdr("EDG_EXT_STATUS_NO_OWNER"):      return "NO_OWNER";
        hdr("EDG_EXT_STATUS_NOT_READY"):     return "NOT_READY";
        hdr("EDG_EXT_STATUS_COHERENT_BUSY"): return "COHERENT_BUSY";
        default:                             return $sformatf("code %0d", code);
      endcase
    endfunction

    function bit status_is(int value, int busy, int done, int code = -1);
      return env.field(value, "EDG_EXT_STATUS_BUSY") == busy &&
          env.field(value, "EDG_EXT_STATUS_DONE") == done &&
          (code < 0 || env.field(value, "EDG_EXT_STATUS_CODE") == code);
    endfunction

    function int entry_value(int index, int pool, bit read_right, bit write_right, bit coherent);
      return env.place(index, "EDG_EXT_ENTRY_INDEX") | env.place(pool, "EDG_EXT_ENTRY_POOL_EXTENT") |
          env.place(read_right, "EDG_EXT_ENTRY_READ") | env.place(write_right, "EDG_EXT_ENTRY_WRITE") |
          env.place(coherent, "EDG_EXT_ENTRY_COHERENT");
    endfunction

    function longint line_of(int host, int index, int channel);
      return env.line_on(host, index, env.random_offset(), channel);
    endfunction

    function longint pool_of(int host, longint line);
      return env.pool_line(host, line);
    endfunction

    // owners and entry written, the model told what to expect
    task setup(int cmd, int owners, int index, int pool, bit read_right, bit write_right, bit coherent,
               output int expected);
      expected = edg_model_ext_begin_coherent(cmd, owners, index, pool, read_right, write_right, coherent,
                                              env.init_done, cycle_now);
      env.write(hdr("EDG_REG_EXT_OWNERS"), owners);
      env.write(hdr("EDG_REG_EXT_ENTRY"), entry_value(index, pool, read_right, write_right, coherent));
    endtask

    // The status named by the case must be the model's too, so a case that the model decides
    // otherwise fails here as well as against the design.
    task expect_model(int expected, int wanted, string what);
      if (expected != wanted)
        tb_error($sformatf("%s: the model expects %s, the case is written for %s", what,
                           status_name(expected), status_name(wanted)));
    endtask

    task note_map(int cmd, int owners, int index, int pool, int status);
      if (status != hdr("EDG_EXT_STATUS_OK")) return;
      for (int h = 0; h < env.hosts; h++)
        if (owners[h]) env.extent_pool[h][index] = cmd == hdr("EDG_EXT_CMD_ADD") ? pool : -1;
    endtask

    task add(int owners, int index, int pool, bit coherent, int wanted, string what,
             bit read_right = 1'b1, bit write_right = 1'b1);
      int expected;
      int status;
      setup(hdr("EDG_EXT_CMD_ADD"), owners, index, pool, read_right, write_right, coherent, expected);
      expect_model(expected, wanted, what);
      env.extent_issue(hdr("EDG_EXT_CMD_ADD"));
      env.extent_wait(hdr("EDG_EXT_CMD_ADD"), owners, index, pool, expected, status);
      $display("%s: %s add of pool extent %0d at index %0d for owners 0x%02x ended %s", what,
               coherent ? "coherent" : "plain", pool, index, owners, status_name(status));
      note_map(hdr("EDG_EXT_CMD_ADD"), owners, index, pool, status);
    endtask

    task release_entry(int owners, int index, int wanted, string what);
      int expected;
      int status;
      setup(hdr("EDG_EXT_CMD_RELEASE"), owners, index, 0, 1'b0, 1'b0, 1'b0, expected);
      expect_model(expected, wanted, what);
      env.extent_issue(hdr("EDG_EXT_CMD_RELEASE"));
      env.extent_wait(hdr("EDG_EXT_CMD_RELEASE"), owners, index, 0, expected, status);
      $display("%s: release of index %0d for owners 0x%02x ended %s, %0d cycles", what, index, owners,
               status_name(status), env.command_cycles);
      note_map(hdr("EDG_EXT_CMD_RELEASE"), owners, index, 0, status);
    endtask

    // one request alone, its answer against the map the case gives (error 0 is DATA or CMP)
    task probe(int host, int op, longint line, int error, string what);
      int answered;
      answered = env.agent[host].answered;
      env.agent[host].push(op, line, {edg_rand32(stream), edg_rand32(stream)});
      env.wait_idle(host);
      if (env.agent[host].answered != answered + 1) begin
        tb_error($sformatf("%s: host %0d opcode %0d got no answer", what, host, op));
        return;
      end
      if (error == 0 && env.agent[host].last_opcode == hdr("EDG_RSP_ERR"))
        tb_error($sformatf("%s: host %0d opcode %0d line 0x%09x answered ERR %0d, the entry is mapped",
                           what, host, op, line, env.agent[host].last_error));
      else if (error != 0 && (env.agent[host].last_opcode != hdr("EDG_RSP_ERR") ||
                              env.agent[host].last_error != error))
        tb_error($sformatf("%s: host %0d opcode %0d line 0x%09x answered opcode %0d error %0d, expected ERR %0d",
                           what, host, op, line, env.agent[host].last_opcode,
                           env.agent[host].last_error, error));
    endtask

    task set_trace_base(int base);
      env.write(hdr("EDG_REG_TRACE_BASE"), base);
      env.commit();
      env.cycles(2);
      edg_model_set_trace_base(base);
    endtask

    // a command written while another runs, without the model, which holds one command at a time
    task refused_while_busy(int cmd, int owners, int index, int pool, bit coherent, string what);
      int value;
      env.write(hdr("EDG_REG_EXT_OWNERS"), owners);
      env.write(hdr("EDG_REG_EXT_ENTRY"), entry_value(index, pool, 1'b1, 1'b1, coherent));
      env.write(hdr("EDG_REG_EXT_CMD"), cmd);
      env.read(hdr("EDG_REG_EXT_STATUS"), value);
      if (!status_is(value, 1, 1, hdr("EDG_EXT_STATUS_NOT_READY")))
        tb_error($sformatf("%s: EXT_STATUS 0x%08x, expected busy and done set with NOT_READY", what, value));
      env.read(hdr("EDG_REG_IRQ_STATUS"), value);
      if ((value & hdr("EDG_IRQ_EXTENT_DONE")) == 0)
        tb_error($sformatf("%s: IRQ EXTENT_DONE not raised", what));
      env.write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_EXTENT_DONE"));
      $display("%s: refused while a command runs", what);
    endtask

    // each owner's port from now on, with the answers
    task record_owners(int owners);
      for (int h = 0; h < env.hosts; h++) if (owners[h]) env.agent[h].record_stream(cycle_now);
    endtask

    // Every owner sends reads, writes and masked writes to the coherent extent and to a private
    // extent, in turn, for as long as the generation lasts.
    task start_stream(int owners);
      int generation;
      stream_generation++;
      generation = stream_generation;
      fork
        begin
          while (generation == stream_generation) begin
            for (int h = 0; h < env.hosts; h++)
              if (owners[h] && env.agent[h].queue.size() < 3) push_next(h);
            env.cycles(6 + random_below(8));
          end
        end
      join_none
    endtask

    function void stop_stream();
      stream_generation++;
    endfunction

    function void push_next(int host);
      int channel;
      channel = random_below(env.channels);
      case (stream_step[host] % 5)
        0: env.agent[host].push(OP_RD, line_of(host, COHERENT_INDEX, channel));
        1: env.agent[host].push(OP_WR, line_of(host, COHERENT_INDEX, channel));
        2: env.agent[host].push(OP_RD, line_of(host, INDEX_PRIVATE_B, channel));
        3:
        env.agent[host].push(OP_WRM, line_of(host, COHERENT_INDEX, channel),
                             {edg_rand32(stream), edg_rand32(stream)});
        default: env.agent[host].push(OP_WR, line_of(host, INDEX_PRIVATE_B, channel));
      endcase
      stream_step[host]++;
    endfunction

    // every owner writes and reads back lines of an extent on every channel
    task fill_lines(int owners, int index = COHERENT_INDEX);
      for (int h = 0; h < env.hosts; h++) begin
        if (!owners[h]) continue;
        for (int c = 0; c < env.channels; c++) begin
          longint line;
          line = line_of(h, index, c);
          env.agent[h].push(OP_WR, line);
          env.agent[h].push(OP_WRM, line, {edg_rand32(stream), edg_rand32(stream)});
          env.agent[h].push(OP_RD, line);
        end
      end
      for (int h = 0; h < env.hosts; h++) if (owners[h]) env.wait_idle(h);
    endtask

    // the held lines of every channel at memory, so that a release time can be set
    task wait_held(int held[4], string what);
      longint start;
      start = cycle_now;
      for (int c = 0; c < env.channels; c++)
        while (edg_mem_held_ready(c, cycle_now) < held[c]) begin
          env.cycles(1);
          if (cycle_now - start > 3000) begin
            tb_error($sformatf("%s: %0d of %0d held commands reached memory on channel %0d", what,
                               edg_mem_held_ready(c, cycle_now), held[c], c));
            return;
          end
        end
    endtask

    // Every owner gets a write to a private line whose answer is held at memory, and optionally a
    // read of a coherent line held likewise. Both count in the epoch that the first map write retires.
    task hold_owner_lines(int owners, bit with_reads, output longint held_private[8],
                          output int held[4]);
      foreach (held[c]) held[c] = 0;
      for (int h = 0; h < env.hosts; h++) begin
        int channel;
        if (!owners[h]) continue;
        channel = h % env.channels;
        held_private[h] = line_of(h, INDEX_PRIVATE_A, channel);
        edg_mem_hold_line(channel, pool_of(h, held_private[h]));
        env.agent[h].push(OP_WR, held_private[h]);
        held[channel]++;
        if (with_reads) begin
          longint line;
          line = line_of(h, COHERENT_INDEX, channel);
          edg_mem_hold_line(channel, pool_of(h, line));
          env.agent[h].push(OP_RD, line);
          held[channel]++;
        end
      end
    endtask

    // When a request at the port fell against the release: the first drain ends with the last
    // old-epoch answer the model saw, and the end is visible from the setup phase of the done read.
    function int step_of(longint sent, longint access, longint first_end, longint end_visible);
      if (sent <= access + OLD_MAP_CYCLES) return STEP_BEFORE;
      if (sent <= first_end) return STEP_FIRST_DRAIN;
      if (sent < end_visible) return STEP_SECOND_DRAIN;
      return STEP_AFTER;
    endfunction

    // Requests of the owners to the released index, by step: mapped before, unmapped after, either
    // in between and nothing else. Every step must have reads and writes of every owner.
    task judge_steps(string what, int owners, longint access, longint first_end, longint end_visible);
      string names[STEPS] = '{"before the map write", "in the first drain", "after the first drain",
                              "after the end"};
      for (int h = 0; h < env.hosts; h++) begin
        int reads [STEPS];
        int writes[STEPS];
        int others[STEPS];
        if (!owners[h]) continue;
        foreach (reads[s]) begin
          reads[s]  = 0;
          writes[s] = 0;
          others[s] = 0;
        end
        foreach (env.agent[h].recorded[i]) begin
          int  step;
          bit  mapped;
          bit  unmapped;
          edg_host_agent::stream_entry_t entry;
          entry = env.agent[h].recorded[i];
          step  = step_of(entry.cycle, access, first_end, end_visible);
          if ((entry.request.line >> 24) != COHERENT_INDEX) begin
            others[step]++;
            continue;
          end
          if (entry.request.op == OP_RD) reads[step]++;
          else writes[step]++;
          if (!entry.answered) begin
            tb_error($sformatf("%s: host %0d tag %0d sent at %0d %s was not answered", what, h, entry.tag,
                               entry.cycle, names[step]));
            continue;
          end
          mapped = entry.rsp_opcode != hdr("EDG_RSP_ERR");
          unmapped = entry.rsp_opcode == hdr("EDG_RSP_ERR") && entry.rsp_error == hdr("EDG_ERR_UNMAPPED");
          if ((step == STEP_BEFORE && !mapped) || (step == STEP_AFTER && !unmapped) || (!mapped && !unmapped))
            tb_error($sformatf("%s: host %0d opcode %0d sent at %0d %s answered opcode %0d error %0d",
                               what, h, entry.request.op, entry.cycle, names[step], entry.rsp_opcode,
                               entry.rsp_error));
        end
        for (int s = 0; s < STEPS; s++) begin
          $display("%s: host %0d sent %0d reads and %0d writes to the released index %s, %0d requests elsewhere",
                   what, h, reads[s], writes[s], names[s], others[s]);
          if (reads[s] == 0 || writes[s] == 0 || others[s] == 0)
            tb_error($sformatf("%s: host %0d lacks reads, writes or other requests %s", what, h, names[s]));
        end
      end
    endtask

    // refusals of a coherent add, their order, and the pool extent free after the release
    task refusals();
      int     both;
      int     value;
      int     expected;
      int     status;
      int     held      [4];
      int     channel;
      longint line;
      longint lines     [$];
      string  what;
      env.busy_settings();
      env.bring_up();
      both = (1 << host_a) | (1 << host_b);

      // the flag reads back with the entry
      value = entry_value(SPARE_INDEX, SPARE_POOL, 1'b1, 1'b0, 1'b1);
      env.write(hdr("EDG_REG_EXT_ENTRY"), value);
      env.expect_register(hdr("EDG_REG_EXT_ENTRY"), value, "EXT_ENTRY with the coherent flag");

      // a coherent extent carries reads and writes as any extent
      what = "extent_coherent_refusals";
      add(1 << host_a, COHERENT_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"), what);
      fill_lines(1 << host_a);
      for (int c = 0; c < env.channels; c++) lines.push_back(line_of(host_a, COHERENT_INDEX, c));
      probe(host_a, OP_RD, lines[0], 0, "read of the coherent extent");

      // a second mapping, at another index of the owner or for another owner set
      add(1 << host_a, SECOND_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_COHERENT_BUSY"),
          "second index of the owner");
      add(1 << host_a, SECOND_INDEX, COHERENT_POOL, 1'b0, hdr("EDG_EXT_STATUS_COHERENT_BUSY"),
          "plain add at a second index of the owner");
      add(1 << host_b, COHERENT_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_COHERENT_BUSY"),
          "another owner at the same index");
      add(1 << host_b, SECOND_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_COHERENT_BUSY"),
          "another owner at another index");
      add(1 << host_b, THIRD_INDEX, COHERENT_POOL, 1'b0, hdr("EDG_EXT_STATUS_COHERENT_BUSY"),
          "plain add for another owner");
      add(((1 << env.hosts) - 1) & ~(1 << host_a), THIRD_INDEX, COHERENT_POOL, 1'b1,
          hdr("EDG_EXT_STATUS_COHERENT_BUSY"), "every other host as owner set");
      add(both, THIRD_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_COHERENT_BUSY"),
          "owner set including the owner");

      // several refusals at once
      add(both, COHERENT_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_BUSY_MAP"),
          "busy map before coherent busy");
      add(both, COHERENT_INDEX, COHERENT_POOL, 1'b0, hdr("EDG_EXT_STATUS_BUSY_MAP"),
          "busy map before coherent busy, plain add");
      add(0, SECOND_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_NO_OWNER"), "no owner before coherent busy");
      if (env.hosts < 8)
        add(1 << env.hosts, SECOND_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_NO_OWNER"),
            "owner beyond the hosts before coherent busy");
      set_trace_base(COHERENT_POOL);
      add(1 << host_b, SECOND_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_COHERENT_BUSY"),
          "coherent busy before trace");
      add(1 << host_b, SECOND_INDEX, COHERENT_POOL, 1'b0, hdr("EDG_EXT_STATUS_COHERENT_BUSY"),
          "coherent busy before trace, plain add");
      add(1 << host_a, COHERENT_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_BUSY_MAP"),
          "busy map before coherent busy and trace");
      add(0, COHERENT_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_NO_OWNER"),
          "no owner before busy map, coherent busy and trace");
      add(1 << host_b, SECOND_INDEX, OTHER_POOL, 1'b1, hdr("EDG_EXT_STATUS_TRACE"),
          "coherent add of a free pool extent in the trace region");
      probe(host_a, OP_RD, lines[0], hdr("EDG_ERR_TRACE"), "read of the coherent extent in the trace region");
      set_trace_base(0);

      // the refused adds of a free pool extent claimed it nowhere
      add(both, COHERENT_INDEX, OTHER_POOL, 1'b1, hdr("EDG_EXT_STATUS_BUSY_MAP"), "busy map of a free pool extent");
      add(0, SECOND_INDEX, OTHER_POOL, 1'b1, hdr("EDG_EXT_STATUS_NO_OWNER"), "no owner of a free pool extent");

      // no refusal changed a map
      probe(host_a, OP_RD, line_of(host_a, SECOND_INDEX, 0), hdr("EDG_ERR_UNMAPPED"), "owner, second index");
      probe(host_a, OP_WR, line_of(host_a, THIRD_INDEX, 0), hdr("EDG_ERR_UNMAPPED"), "owner, third index");
      probe(host_b, OP_WR, line_of(host_b, SECOND_INDEX, 0), hdr("EDG_ERR_UNMAPPED"), "other host, second index");
      probe(host_b, OP_RD, line_of(host_b, THIRD_INDEX, 0), hdr("EDG_ERR_UNMAPPED"), "other host, third index");
      if (host_b != host_a)
        probe(host_b, OP_RD, line_of(host_b, COHERENT_INDEX, 0), hdr("EDG_ERR_UNMAPPED"),
              "other host, coherent index");
      probe(host_a, OP_WRM, lines[lines.size()-1], 0, "owner, coherent index");
      add(1 << host_b, SECOND_INDEX, OTHER_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"),
          "coherent add of the pool extent that refused adds named");
      probe(host_b, OP_WR, line_of(host_b, SECOND_INDEX, 0), 0, "other host, its coherent extent");

      // a plain mapping made before the coherent add is not seen by it
      add(1 << host_a, THIRD_INDEX, PLAIN_FIRST_POOL, 1'b0, hdr("EDG_EXT_STATUS_OK"), "plain mapping first");
      add(1 << host_b, THIRD_INDEX, PLAIN_FIRST_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"),
          "coherent add over a plain mapping");
      add(1 << host_b, SPARE_INDEX, PLAIN_FIRST_POOL, 1'b0, hdr("EDG_EXT_STATUS_COHERENT_BUSY"),
          "plain add once the coherent add claimed it");
      begin
        bit [511:0] data;
        longint     shared;
        shared = line_of(host_a, THIRD_INDEX, env.channels - 1);
        data = env.agent[host_a].new_data();
        env.agent[host_a].push_data(OP_WR, shared, data);
        env.wait_idle(host_a);
        probe(host_b, OP_RD, shared, 0, "coherent reader of a plain writer's line");
        if (env.agent[host_b].last_data != data)
          tb_error($sformatf("host %0d read word0 0x%08x through the coherent mapping, host %0d wrote 0x%08x",
                             host_b, env.agent[host_b].last_data[31:0], host_a, data[31:0]));
      end

      // the rights of a coherent add apply as for any add
      add(1 << host_a, READ_ONLY_INDEX, SPARE_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"), "read-only coherent add",
          1'b1, 1'b0);
      probe(host_a, OP_RD, line_of(host_a, READ_ONLY_INDEX, 0), 0, "read of a read-only coherent extent");
      probe(host_a, OP_WR, line_of(host_a, READ_ONLY_INDEX, 0), hdr("EDG_ERR_NO_RIGHT"),
            "write to a read-only coherent extent");

      // a coherent release names every owner of one coherent mapping and no other host
      add(both, PAIR_INDEX, PAIR_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"), "coherent pair");
      release_entry(1 << host_a, PAIR_INDEX, hdr("EDG_EXT_STATUS_COHERENT_BUSY"), "release of one owner of a pair");
      release_entry(1 << host_b, PAIR_INDEX, hdr("EDG_EXT_STATUS_COHERENT_BUSY"), "release of the other owner");
      if (env.hosts > 2)
        release_entry((1 << host_a) | (1 << 1), PAIR_INDEX, hdr("EDG_EXT_STATUS_NOT_VALID"),
                      "not valid before coherent busy");
      release_entry(0, PAIR_INDEX, hdr("EDG_EXT_STATUS_NO_OWNER"), "no owner before coherent busy, release");
      release_entry(both, THIRD_INDEX, hdr("EDG_EXT_STATUS_COHERENT_BUSY"), "release of a plain and a coherent entry");
      add(1 << host_b, COHERENT_INDEX, NEIGHBOUR_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"),
          "second coherent pool extent at the index");
      release_entry(both, COHERENT_INDEX, hdr("EDG_EXT_STATUS_COHERENT_BUSY"),
                    "release of two coherent pool extents");
      probe(host_a, OP_RD, line_of(host_a, PAIR_INDEX, 0), 0, "pair after refused releases");
      probe(host_b, OP_WR, line_of(host_b, PAIR_INDEX, 0), 0, "pair after refused releases");
      probe(host_b, OP_RD, line_of(host_b, THIRD_INDEX, 0), 0, "coherent entry after a refused mixed release");
      probe(host_a, OP_WR, line_of(host_a, THIRD_INDEX, 0), 0, "plain entry after a refused mixed release");
      probe(host_b, OP_WR, line_of(host_b, COHERENT_INDEX, 0), 0, "second coherent pool extent");
      release_entry(1 << host_b, COHERENT_INDEX, hdr("EDG_EXT_STATUS_OK"), "release of the second pool extent");

      // a release held open by a write at memory, with commands written while it runs
      channel = 0;
      foreach (held[c]) held[c] = 0;
      line = line_of(host_a, COHERENT_INDEX, channel);
      edg_mem_hold_line(channel, pool_of(host_a, line));
      env.agent[host_a].push(OP_WR, line);
      held[channel] = 1;
      wait_held(held, "release held by a write");
      setup(hdr("EDG_EXT_CMD_RELEASE"), 1 << host_a, COHERENT_INDEX, 0, 1'b0, 1'b0, 1'b0, expected);
      expect_model(expected, hdr("EDG_EXT_STATUS_OK"), "coherent release");
      env.extent_issue(hdr("EDG_EXT_CMD_RELEASE"));
      refused_while_busy(hdr("EDG_EXT_CMD_ADD"), 1 << host_b, SPARE_INDEX, COHERENT_POOL, 1'b1,
                         "coherent add of the releasing pool extent");
      refused_while_busy(hdr("EDG_EXT_CMD_ADD"), 1 << host_b, SPARE_INDEX, SPARE_POOL + 1, 1'b1,
                         "coherent add of a free pool extent");
      refused_while_busy(hdr("EDG_EXT_CMD_RELEASE"), 1 << host_a, COHERENT_INDEX, 0, 1'b0,
                         "second release of the releasing index");
      refused_while_busy(hdr("EDG_EXT_CMD_RELEASE"), 1 << host_a, PAIR_INDEX, 0, 1'b0,
                         "release of one owner of a pair");
      env.read(hdr("EDG_REG_STATUS"), value);
      if (env.field(value, "EDG_STATUS_EXT_BUSY") != 1)
        tb_error("extent_coherent_refusals: STATUS.ext_busy clear while the release waits on a held write");
      // the held write keeps the owner busy, so this read is judged by the model alone
      env.agent[host_a].push(OP_RD, lines[lines.size()-1]);
      env.cycles(20);
      edg_mem_release_held(channel, cycle_now + 2);
      env.extent_wait(hdr("EDG_EXT_CMD_RELEASE"), 1 << host_a, COHERENT_INDEX, 0, expected, status);
      note_map(hdr("EDG_EXT_CMD_RELEASE"), 1 << host_a, COHERENT_INDEX, 0, status);
      probe(host_a, OP_RD, lines[0], hdr("EDG_ERR_UNMAPPED"), "read of the released extent");
      release_entry(both, PAIR_INDEX, hdr("EDG_EXT_STATUS_OK"), "release naming both owners of the pair");
      add(1 << host_b, PAIR_INDEX, PAIR_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"), "pair pool extent mapped again");

      // the pool extent is free again, for a coherent and then a plain add
      add(1 << host_b, SPARE_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"), "coherent add after the release");
      probe(host_b, OP_WR, line_of(host_b, SPARE_INDEX, 0), 0, "write to the coherent extent mapped again");
      release_entry(1 << host_b, SPARE_INDEX, hdr("EDG_EXT_STATUS_OK"), "second coherent release");
      add(both, SPARE_INDEX, COHERENT_POOL, 1'b0, hdr("EDG_EXT_STATUS_OK"), "plain add after the release");
      add(1 << host_a, COHERENT_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"),
          "coherent add beside a plain mapping");
      add(1 << host_b, COHERENT_INDEX, COHERENT_POOL, 1'b0, hdr("EDG_EXT_STATUS_COHERENT_BUSY"),
          "plain add of the claimed pool extent");

      // a refused release keeps the claim
      if (host_b != host_a)
        release_entry(both, COHERENT_INDEX, hdr("EDG_EXT_STATUS_NOT_VALID"), "release naming a host without the entry");
      add(1 << host_b, READ_ONLY_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_COHERENT_BUSY"),
          "claim kept after a refused release");
      probe(host_a, OP_RD, line_of(host_a, COHERENT_INDEX, 0), 0, "coherent extent after a refused release");

      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b1, 300);
      env.cycles(600);
      env.finish("extent_coherent_refusals");
    endtask

    // the EXT_STATUS, IRQ and interrupt line at one poll of a running command; returns 1 once it ended
    task poll_command(string what, int other_irqs, output bit ended, output int value,
                      output longint status_access);
      int   irq_status;
      int   status;
      logic irq_line;
      env.read(hdr("EDG_REG_IRQ_STATUS"), irq_status);
      irq_line = env.ctrl.irq;
      env.read(hdr("EDG_REG_STATUS"), status);
      env.read(hdr("EDG_REG_EXT_STATUS"), value);
      status_access = env.apb.access_cycle;
      ended = status_is(value, 0, 1);
      if (ended) return;

      // busy was set at the first two reads as well, because nothing sets it again
      if (!status_is(value, 1, 0))
        tb_error($sformatf("%s: EXT_STATUS 0x%08x while the command runs, expected busy set and done clear",
                           what, value));
      if (irq_status != other_irqs || irq_line !== 1'(other_irqs != 0))
        tb_error($sformatf("%s: IRQ_STATUS 0x%08x and pool_irq_o %b while the command runs, expected 0x%08x",
                           what, irq_status, irq_line, other_irqs));
      if (env.field(status, "EDG_STATUS_EXT_BUSY") != 1)
        tb_error($sformatf("%s: STATUS 0x%08x shows ext_busy clear while the command runs", what, status));
    endtask

    // EXTENT_DONE raised beside the bits already set, on the line too, and cleared again
    task expect_done_irq(string what, int other_irqs);
      int value;
      env.read(hdr("EDG_REG_IRQ_STATUS"), value);
      if (value != (other_irqs | hdr("EDG_IRQ_EXTENT_DONE")))
        tb_error($sformatf("%s: IRQ_STATUS 0x%08x at the end, expected 0x%08x", what, value,
                           other_irqs | hdr("EDG_IRQ_EXTENT_DONE")));
      if (env.ctrl.irq !== 1'b1) tb_error($sformatf("%s: pool_irq_o low with EXTENT_DONE enabled", what));
      env.read(hdr("EDG_REG_STATUS"), value);
      if (env.field(value, "EDG_STATUS_EXT_BUSY") != 0)
        tb_error($sformatf("%s: STATUS 0x%08x shows ext_busy after the end", what, value));
      env.write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_EXTENT_DONE"));
      env.cycles(2);
      if (env.ctrl.irq !== 1'(other_irqs != 0))
        tb_error($sformatf("%s: pool_irq_o %b after EXTENT_DONE was cleared", what, env.ctrl.irq));
    endtask

    // Polls a running command to its end and tells the model. The end is visible from the setup
    // phase of the read that showed it, and cannot precede the access phase of the last busy read.
    task finish_command(string what, int expected, int other_irqs, output longint busy_polls[$],
                        output longint end_visible);
      int     value;
      bit     ended;
      longint status_access;
      longint last_busy;
      longint start;
      busy_polls.delete();
      start = cycle_now;
      last_busy = -1;
      forever begin
        poll_command(what, other_irqs, ended, value, status_access);
        if (ended) break;
        busy_polls.push_back(status_access - 1);
        last_busy = status_access;
        if (cycle_now - start > 20000) begin
          tb_error($sformatf("%s: the command did not end", what));
          break;
        end
      end
      end_visible = status_access - 1;
      if (env.field(value, "EDG_EXT_STATUS_CODE") != expected)
        tb_error($sformatf("%s: ended with EXT_STATUS 0x%08x, expected %s", what, value, status_name(expected)));
      if (expected == hdr("EDG_EXT_STATUS_OK")) begin
        edg_model_ext_settled(status_access);
        edg_model_ext_end(end_visible);
      end
      expect_done_irq(what, other_irqs);
    endtask

    // A coherent release with every owner's traffic in flight and more arriving throughout. One
    // write and one read of each owner are held at memory, so the first drain lasts until they are
    // let go. A second write to the held private line is sent in the first drain and waits on its
    // line, so the second drain must wait for it.
    task release_steps();
      string  what;
      int     owners;
      int     owner_count;
      int     expected;
      int     held           [4];
      int     first_polls;
      int     second_polls;
      longint held_private   [8];
      longint busy_polls     [$];
      longint access;
      longint held_until;
      longint first_end;
      longint end_visible;
      longint first_waits;
      longint second_waits;
      what = "extent_coherent_release";
      env.busy_settings();
      env.bring_up();
      owner_count = env.hosts > 2 ? 3 : 2;
      owners = (1 << owner_count) - 1;
      for (int h = owner_count; h < env.hosts; h++) env.random_traffic(h, 1'b1, 100);
      add(owners, COHERENT_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"), what);
      fill_lines(owners);

      hold_owner_lines(owners, 1'b1, held_private, held);
      wait_held(held, what);
      env.write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_ALL"));
      record_owners(owners);
      start_stream(owners);
      env.cycles(60);

      setup(hdr("EDG_EXT_CMD_RELEASE"), owners, COHERENT_INDEX, 0, 1'b0, 1'b0, 1'b0, expected);
      expect_model(expected, hdr("EDG_EXT_STATUS_OK"), what);
      env.extent_issue(hdr("EDG_EXT_CMD_RELEASE"));
      access = env.apb.access_cycle;
      for (int h = 0; h < env.hosts; h++)
        if (owners[h]) env.agent[h].push(OP_WR, held_private[h], '1, 1'b0, access + 20);
      held_until = access + 400;
      for (int c = 0; c < env.channels; c++) if (held[c] != 0) edg_mem_release_held(c, held_until);

      finish_command(what, hdr("EDG_EXT_STATUS_OK"), 0, busy_polls, end_visible);
      first_end    = edg_model_ext_drain(DRAIN_FIRST_END);
      first_waits  = edg_model_ext_drain(DRAIN_FIRST_WAITS);
      second_waits = edg_model_ext_drain(DRAIN_SECOND_WAITS);
      first_polls  = 0;
      second_polls = 0;
      foreach (busy_polls[i])
        if (busy_polls[i] <= first_end) first_polls++;
        else second_polls++;
      note_map(hdr("EDG_EXT_CMD_RELEASE"), owners, COHERENT_INDEX, 0, hdr("EDG_EXT_STATUS_OK"));
      $display("%s: EXT_CMD at %0d, held answers let go at %0d, first drain over at %0d, end visible at %0d",
               what, access, held_until, first_end, end_visible);
      $display("%s: %0d old-epoch writes answered after the map write could be made, %0d writes of the second epoch answered after the first drain",
               what, first_waits, second_waits);
      $display("%s: %0d polls found the release busy in the first drain, %0d after it", what, first_polls,
               second_polls);
      if (first_end < held_until)
        tb_error($sformatf("%s: the first drain ended at %0d, before the held writes were answered at %0d",
                           what, first_end, held_until));
      if (first_waits < owner_count || second_waits < owner_count)
        tb_error($sformatf("%s: each of %0d owners needs a write held in each drain, the model saw %0d and %0d",
                           what, owner_count, first_waits, second_waits));
      if (first_polls == 0 || second_polls == 0)
        tb_error($sformatf("%s: EXT_STATUS was not seen busy in both drains", what));

      // more requests after the end, then the verdict on each step
      env.cycles(150);
      stop_stream();
      for (int h = 0; h < env.hosts; h++) if (owners[h]) env.wait_idle(h);
      for (int h = 0; h < env.hosts; h++) if (owners[h]) env.agent[h].stop_recording();
      judge_steps(what, owners, access, first_end, end_visible);

      // the pool extent goes to one host at another index, and the old owners keep trying
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b0);
      add(1 << host_b, SPARE_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"), "new owner");
      for (int h = 0; h < env.hosts; h++) begin
        if (!owners[h]) continue;
        probe(h, OP_RD, held_private[h], 0, "held private line read back");
        env.agent[h].push(OP_WR, line_of(h, COHERENT_INDEX, 0));
        env.agent[h].push(OP_RD, line_of(h, COHERENT_INDEX, env.channels - 1));
      end
      fill_lines(1 << host_b, SPARE_INDEX);
      env.finish(what);
    endtask

    // The release, cut by a reset at a point of the given phase: before the first map write can be
    // made, in the first drain while a write is held at memory, or in the second drain while a write
    // looked up between the flips waits behind the held one on its line.
    task reset_in_release(int phase, int owners, output longint reset_at);
      string  what;
      string  phases     [3] = '{"before the map write", "in the first drain", "in the second drain"};
      int     expected;
      int     value;
      int     held       [4];
      longint held_private [8];
      longint access;
      longint first_end;
      what = $sformatf("extent_coherent_reset, reset %s", phases[phase]);
      fill_lines(owners);
      hold_owner_lines(owners, 1'b0, held_private, held);
      wait_held(held, what);
      start_stream(owners);
      env.cycles(40);
      setup(hdr("EDG_EXT_CMD_RELEASE"), owners, COHERENT_INDEX, 0, 1'b0, 1'b0, 1'b0, expected);
      expect_model(expected, hdr("EDG_EXT_STATUS_OK"), what);
      env.extent_issue(hdr("EDG_EXT_CMD_RELEASE"));
      access = env.apb.access_cycle;
      if (phase == 1) env.cycles(30 + random_below(200));
      else if (phase == 2) begin
        for (int h = 0; h < env.hosts; h++)
          if (owners[h]) env.agent[h].push(OP_WR, held_private[h], '1, 1'b0, access + 20);
        for (int c = 0; c < env.channels; c++) if (held[c] != 0) edg_mem_release_held(c, access + 120);
        while (edg_model_ext_drain(DRAIN_FIRST_END) < access + 120 && cycle_now < access + 2000) env.cycles(1);
        env.cycles(10 + random_below(30));
      end
      if (phase != 0) begin
        env.read(hdr("EDG_REG_EXT_STATUS"), value);
        if (!status_is(value, 1, 0))
          tb_error($sformatf("%s: EXT_STATUS 0x%08x just before the reset, the release should be running",
                             what, value));
      end
      stop_stream();
      if (phase == 0) env.cycles(random_below(3));
      first_end = edg_model_ext_drain(DRAIN_FIRST_END);
      env.assert_reset();
      reset_at = cycle_now;
      $display("%s: rst_n low %0d cycles after the EXT_CMD access phase, first drain over at %0d", what,
               reset_at - access, first_end);
      for (int c = 0; c < env.channels; c++) edg_mem_release_held(c, cycle_now);
      env.cycles(3 + random_below(6));
      env.release_reset();
      env.end_reset();
      env.check_reset_values();
      env.write(hdr("EDG_REG_IRQ_ENABLE"), hdr("EDG_IRQ_ALL"));
    endtask

    // The owners queue requests to the index before the map clear ends, so they leave with their
    // first credits. A coherent add of the same pool extent written in the clear is refused, and the
    // same add written as soon as STATUS shows the clear finished is taken.
    task add_after_clear(string what, int owners, longint reset_at);
      int     expected;
      int     status;
      int     value;
      longint busy_polls  [$];
      longint add_access;
      longint end_visible;
      longint active_rise [8];
      foreach (active_rise[h]) active_rise[h] = -1;
      record_owners(owners);
      for (int h = 0; h < env.hosts; h++) begin
        if (!owners[h]) continue;
        env.agent[h].push(OP_RD, (longint'(COHERENT_INDEX) << 24) | longint'(env.random_offset()));
        env.agent[h].push(OP_WR, (longint'(COHERENT_INDEX) << 24) | longint'(env.random_offset()));
        env.agent[h].push(OP_WRM, (longint'(COHERENT_INDEX) << 24) | longint'(env.random_offset()), 64'hF0F0);
        env.agent[h].push(OP_RD, (longint'(INDEX_PRIVATE_A) << 24) | longint'(env.random_offset()));
        fork
          automatic int host = h;
          begin
            while (!env.agent[host].active) @(posedge env.ctrl.clk);
            active_rise[host] = cycle_now;
          end
        join_none
      end

      setup(hdr("EDG_EXT_CMD_ADD"), owners, COHERENT_INDEX, COHERENT_POOL, 1'b1, 1'b1, 1'b1, expected);
      expect_model(expected, hdr("EDG_EXT_STATUS_NOT_READY"), {what, ", coherent add in the map clear"});
      env.extent_issue(hdr("EDG_EXT_CMD_ADD"));
      env.extent_wait(hdr("EDG_EXT_CMD_ADD"), owners, COHERENT_INDEX, COHERENT_POOL, expected, status);
      forever begin
        env.read(hdr("EDG_REG_STATUS"), value);
        if (env.field(value, "EDG_STATUS_INIT_DONE") != 0) break;
        if (cycle_now - reset_at > hdr("EDG_MAP_CLEAR_CYCLES") + 400) begin
          tb_error($sformatf("%s: STATUS.init_done did not rise after the map clear", what));
          break;
        end
      end
      env.init_done = 1'b1;
      expected = edg_model_ext_begin_coherent(hdr("EDG_EXT_CMD_ADD"), owners, COHERENT_INDEX, COHERENT_POOL, 1,
                                              1, 1, 1, cycle_now);
      expect_model(expected, hdr("EDG_EXT_STATUS_OK"), {what, ", coherent add after the clear"});
      env.extent_issue(hdr("EDG_EXT_CMD_ADD"));
      add_access = env.apb.access_cycle;
      start_stream(owners);
      finish_command({what, ", coherent add after the clear"}, hdr("EDG_EXT_STATUS_OK"),
                     hdr("EDG_IRQ_INIT_DONE"), busy_polls, end_visible);
      note_map(hdr("EDG_EXT_CMD_ADD"), owners, COHERENT_INDEX, COHERENT_POOL, hdr("EDG_EXT_STATUS_OK"));
      env.cycles(100);
      stop_stream();
      for (int h = 0; h < env.hosts; h++) if (owners[h]) env.wait_idle(h);
      for (int h = 0; h < env.hosts; h++) if (owners[h]) env.agent[h].stop_recording();
      $display("%s: coherent add written at %0d, its end visible at %0d", what, add_access, end_visible);

      // unmapped until the add could apply, and the coherent index mapped once its end was seen
      for (int h = 0; h < env.hosts; h++) begin
        if (!owners[h]) continue;
        if (env.agent[h].recorded.size() == 0 || active_rise[h] < 0) begin
          tb_error($sformatf("%s: host %0d sent nothing after the reset", what, h));
          continue;
        end
        $display("%s: host %0d active from %0d, first request at %0d", what, h, active_rise[h],
                 env.agent[h].recorded[0].cycle);
        if (env.agent[h].recorded[0].cycle > add_access + OLD_MAP_CYCLES)
          tb_error($sformatf("%s: host %0d sent its first request at %0d, too late to meet the cleared map before the add at %0d",
                             what, h, env.agent[h].recorded[0].cycle, add_access));
        foreach (env.agent[h].recorded[i]) begin
          edg_host_agent::stream_entry_t entry;
          bit unmapped;
          entry = env.agent[h].recorded[i];
          unmapped = entry.answered && entry.rsp_opcode == hdr("EDG_RSP_ERR") &&
              entry.rsp_error == hdr("EDG_ERR_UNMAPPED");
          if (!entry.answered)
            tb_error($sformatf("%s: host %0d tag %0d sent at %0d was not answered", what, h, entry.tag,
                               entry.cycle));
          else if (entry.cycle <= add_access + OLD_MAP_CYCLES && !unmapped)
            tb_error($sformatf("%s: host %0d opcode %0d sent at %0d, before the add could apply, answered opcode %0d error %0d",
                               what, h, entry.request.op, entry.cycle, entry.rsp_opcode, entry.rsp_error));
          else if (entry.cycle >= end_visible && (entry.request.line >> 24) == COHERENT_INDEX &&
                   entry.rsp_opcode == hdr("EDG_RSP_ERR"))
            tb_error($sformatf("%s: host %0d opcode %0d sent at %0d, after the add ended, answered ERR %0d",
                               what, h, entry.request.op, entry.cycle, entry.rsp_error));
        end
      end
      env.read(hdr("EDG_REG_IRQ_STATUS"), value);
      if ((value & hdr("EDG_IRQ_INIT_DONE")) == 0)
        tb_error($sformatf("%s: IRQ_STATUS.init_done is not set after the map clear", what));
      env.write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_INIT_DONE"));
      add(1 << host_b, SECOND_INDEX, COHERENT_POOL, 1'b0, hdr("EDG_EXT_STATUS_COHERENT_BUSY"),
          {what, ", plain add of the pool extent claimed after the clear"});
      env.standard_map();
    endtask

    // a reset at each point of a coherent release, then a release that runs to its end
    task reset_mid_release();
      string  what;
      int     owners;
      int     expected;
      longint reset_at;
      longint busy_polls [$];
      longint end_visible;
      what = "extent_coherent_reset";
      env.busy_settings();
      env.bring_up();
      owners = (1 << host_a) | (1 << host_b);
      add(owners, COHERENT_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"), what);
      for (int phase = 0; phase < 3; phase++) begin
        reset_in_release(phase, owners, reset_at);
        add_after_clear($sformatf("%s, round %0d", what, phase), owners, reset_at);
      end

      fill_lines(owners);
      start_stream(owners);
      env.cycles(100);
      setup(hdr("EDG_EXT_CMD_RELEASE"), owners, COHERENT_INDEX, 0, 1'b0, 1'b0, 1'b0, expected);
      expect_model(expected, hdr("EDG_EXT_STATUS_OK"), "coherent release after the resets");
      env.extent_issue(hdr("EDG_EXT_CMD_RELEASE"));
      finish_command("coherent release after the resets", hdr("EDG_EXT_STATUS_OK"), 0, busy_polls, end_visible);
      note_map(hdr("EDG_EXT_CMD_RELEASE"), owners, COHERENT_INDEX, 0, hdr("EDG_EXT_STATUS_OK"));
      env.cycles(60);
      stop_stream();
      for (int h = 0; h < env.hosts; h++) if (owners[h]) env.wait_idle(h);
      add(1 << host_b, SECOND_INDEX, COHERENT_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"),
          "coherent add after the release that followed the resets");
      probe(host_b, OP_WR, line_of(host_b, SECOND_INDEX, 0), 0, "write through the last mapping");
      env.finish(what);
    endtask
  endclass

endpackage
