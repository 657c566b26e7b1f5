package edg_coherent_tests_pkg;
  import edg_tb_pkg::*;
  import edg_env_pkg::*;
  import edg_replay_tests_pkg::*;
  import edg_coherent_error_tests_pkg::*;
  import edg_coherent_extent_tests_pkg::edg_mem_hold_line;
  import edg_coherent_extent_tests_pkg::edg_mem_held_ready;
  import edg_coherent_extent_tests_pkg::edg_mem_release_held;

  // coherent part of the reference model
  import "DPI-C" function void edg_model_coherent_ordered(input int on);
  import "DPI-C" function longint edg_model_filter_count(
    input int channel,
    input int which
  );
  import "DPI-C" function int edg_model_filter_holders(input longint pool);
  import "DPI-C" function int edg_model_filter_owner(input longint pool);
  import "DPI-C" function int edg_model_expected_snoops();
  import "DPI-C" function int edg_model_coherent_pair(
    input  int holders,
    input  int owner,
    input  int host_a,
    input  int op_a,
    input  int host_b,
    input  int op_b,
    input  int a_first,
    output int snoops,
    output int owner_after
  );
  import "DPI-C" function longint edg_model_poison_writes(input int channel);
  import "DPI-C" function void edg_model_coherent_hold(input int on);
  import "DPI-C" function void edg_model_coherent_derive(input int on);
  import "DPI-C" function int edg_model_coherent_derive_check(
    input longint cycle,
    output int gave_up
  );
  import "DPI-C" function int edg_model_coherent_derive_states();
  import "DPI-C" function int edg_model_coherent_derive_most();
  import "DPI-C" function int edg_model_coherent_release(
    input int first_host,
    input int either_order
  );

  // figures of edg_model_filter_count
  localparam int FILTER_LOOKUPS = 0;
  localparam int FILTER_HITS = 1;
  localparam int FILTER_VICTIMS = 2;
  localparam int FILTER_SNOOPS = 4;
  localparam int FILTER_OWNER_TRANSFERS = 5;
  localparam int FILTER_COMMITS = 6;
  localparam int FILTER_ANSWERED = 7;
  localparam int FILTER_HITS_BELOW = 8;
  localparam int FILTER_HITS_ABOVE = 9;

  localparam int SHARED_INDEX = 50;
  localparam int EVICT_RESERVE_REG = 'h054;
  localparam int SHARED_POOL = 230;

  class edg_coherent_tests extends edg_coherent_error_tests;
    int     host_first;
    int     host_second;
    bit     ordered;
    bit     derived;
    longint touched_lines[$];

    function new(edg_env env);
      super.new(env);
    endfunction

    virtual task run(string name);
      case (name)
        "coherent_smoke":          smoke();
        "coherent_two_hosts":      two_hosts();
        "coherent_uncached":       uncached();
        "coherent_writeback_race": writeback_race();
        "coherent_evict_race":     evict_race();
        "coherent_same_cycle":     same_cycle();
        "coherent_full_set":       full_set();
        "coherent_random":         random_mix();
        "coherent_thrash":         thrash();
        "coherent_capture_replay": capture_replay();
        "coherent_figures":        figures();
        "coherent_filter_pointer": filter_pointer();
        "coherent_victims_full":   victims_full();
        "coherent_failed_writeback": failed_writeback();
        default:                   super.run(name);
      endcase
    endtask

    // every host maps one coherent extent at one index
    task coherent_bring_up(bit in_order, bit busy = 1'b0);
      stream = 45;
      host_first = 0;
      host_second = env.hosts - 1;
      env.bring_up();
      if (busy) env.busy_settings();
      else env.quiet_settings();
      map_coherent((1 << env.hosts) - 1, SHARED_INDEX, SHARED_POOL);
      ordered = in_order;
      edg_model_coherent_ordered(int'(in_order));
    endtask

    function longint shared_line(int channel, int offset = -1);
      longint line;
      line =
          env.line_on(host_first, SHARED_INDEX, offset < 0 ? env.random_offset() : offset, channel);
      foreach (touched_lines[i]) if (touched_lines[i] == line) return line;
      touched_lines.push_back(line);
      for (int h = 0; h < env.hosts; h++) env.agent[h].coherent_lines.push_back(line);
      return line;
    endfunction

    // one request alone, answered before the next one leaves
    task step(int host, int op, longint line, string what, bit [63:0] mask = '1);
      int answered;
      answered = env.agent[host].answered;
      env.agent[host].push(op, line, mask);
      env.wait_idle(host, 6000);
      if (env.agent[host].answered != answered + 1)
        tb_error($sformatf(
                 "%s: host %0d opcode %0d on line 0x%09x was not answered", what, host, op, line));
      else if (env.agent[host].last_opcode == hdr("EDG_RSP_ERR"))
        tb_error($sformatf(
                 "%s: host %0d opcode %0d on line 0x%09x answered ERR %0d",
                 what,
                 host,
                 op,
                 line,
                 env.agent[host].last_error
                 ));
    endtask

    // position in the host's snoop list just past the line's first snoops
    function int snoop_position(int host, longint line, int earlier);
      int count;
      count = 0;
      foreach (env.agent[host].snoops_seen[i])
      if (env.agent[host].snoops_seen[i].line == line) begin
        if (count == earlier) return i;
        count++;
      end
      return env.agent[host].snoops_seen.size();
    endfunction

    // the one snoop that a step must have made, counted per line from the given count
    task expect_snoop(int host, longint line, int opcode, int earlier, string what);
      snoop_seen_t snoop;
      wait_snoop(host, line, snoop, snoop_position(host, line, earlier), 4000, what);
      if (snoop.opcode >= 0 && snoop.opcode != opcode)
        tb_error($sformatf(
                 "%s: host %0d got snoop opcode %0d for line 0x%09x, expected %0d",
                 what,
                 host,
                 snoop.opcode,
                 line,
                 opcode
                 ));
      if (snoop.opcode >= 0 && snoops_for(host, line) != earlier + 1)
        tb_error($sformatf(
                 "%s: host %0d got %0d snoops for line 0x%09x, expected one",
                 what,
                 host,
                 snoops_for(host, line) - earlier,
                 line
                 ));
    endtask

    task expect_no_snoop(int host, longint line, int earlier, string what);
      if (snoops_for(host, line) != earlier)
        tb_error($sformatf(
                 "%s: host %0d got %0d snoops for line 0x%09x, expected none",
                 what,
                 host,
                 snoops_for(
                     host, line
                 ) - earlier,
                 line
                 ));
    endtask

    task expect_state(int host, longint line, int state, string what);
      if (env.agent[host].line_state(line) != state)
        tb_error($sformatf(
                 "%s: host %0d holds line 0x%09x in state %0d, expected %0d",
                 what,
                 host,
                 line,
                 env.agent[host].line_state(
                     line
                 ),
                 state
                 ));
    endtask

    // filter counters against the model, every figure in order and the sums otherwise
    task check_filter(string what);
      int     value;
      longint snoops;
      longint data_answers;
      snoops = 0;
      data_answers = 0;
      for (int h = 0; h < env.hosts; h++) begin
        snoops += env.agent[h].snoops_taken;
        data_answers += env.agent[h].data_answers;
      end
      for (int c = 0; c < env.channels; c++) begin
        int evictions;
        int victims;
        env.read(env.creg(c, "EDG_CREG_GRANTS"), value);
        if (value != int'(edg_model_filter_count(c, FILTER_ANSWERED)))
          tb_error($sformatf(
                   "%s: channel %0d GRANTS %0d, %0d requests that passed decode were answered",
                   what,
                   c,
                   value,
                   edg_model_filter_count(
                       c, FILTER_ANSWERED
                   )
                   ));
        filter_counter(c, "EDG_FREG_SNOOPS", value);
        if (value != int'(edg_model_filter_count(c, FILTER_SNOOPS)))
          tb_error($sformatf(
                   "%s: channel %0d SNOOPS %0d, the ports saw %0d",
                   what,
                   c,
                   value,
                   edg_model_filter_count(
                       c, FILTER_SNOOPS
                   )
                   ));
        filter_counter(c, "EDG_FREG_OWNER_TRANSFERS", value);
        if (value != int'(edg_model_filter_count(c, FILTER_OWNER_TRANSFERS)))
          tb_error($sformatf(
                   "%s: channel %0d OWNER_TRANSFERS %0d, the model wrote back %0d owners' answers",
                   what,
                   c,
                   value,
                   edg_model_filter_count(
                       c, FILTER_OWNER_TRANSFERS
                   )
                   ));
        filter_counter(c, "EDG_FREG_POISONED_LINES", value);
        if (value != int'(edg_model_poison_writes(c)))
          tb_error($sformatf(
                   "%s: channel %0d POISONED_LINES %0d, memory saw %0d poison writes of lost lines",
                   what,
                   c,
                   value,
                   edg_model_poison_writes(
                       c
                   )
                   ));
        filter_counter(c, "EDG_FREG_EVICTIONS", evictions);
        filter_counter(c, "EDG_FREG_VICTIMS", victims);
        if (evictions != victims)
          tb_error($sformatf(
                   "%s: channel %0d made %0d victims and %0d evictions once idle",
                   what,
                   c,
                   victims,
                   evictions
                   ));
        filter_counter(c, "EDG_FREG_LOOKUPS", value);
        if (value != int'(edg_model_filter_count(c, FILTER_COMMITS)) + evictions)
          tb_error($sformatf(
                   "%s: channel %0d LOOKUPS %0d, expected %0d coherent commits and %0d evictions",
                   what,
                   c,
                   value,
                   edg_model_filter_count(
                       c, FILTER_COMMITS
                   ),
                   evictions
                   ));
        if (!ordered) continue;
        if (victims != int'(edg_model_filter_count(c, FILTER_VICTIMS)))
          tb_error($sformatf(
                   "%s: channel %0d FILTER_VICTIMS %0d, the replacement rule gives %0d",
                   what,
                   c,
                   victims,
                   edg_model_filter_count(
                       c, FILTER_VICTIMS
                   )
                   ));
        // races that the ports leave in either order widen the range by the other order's hits
        filter_counter(c, "EDG_FREG_HITS", value);
        if (longint'(value) < edg_model_filter_count(c, FILTER_HITS) -
            edg_model_filter_count(c, FILTER_HITS_BELOW) ||
            longint'(value) > edg_model_filter_count(c, FILTER_HITS) +
            edg_model_filter_count(c, FILTER_HITS_ABOVE))
          tb_error($sformatf(
                   "%s: channel %0d FILTER_HITS %0d, the model's order gives %0d (%0d below to %0d above)",
                   what,
                   c,
                   value,
                   edg_model_filter_count(c, FILTER_HITS),
                   edg_model_filter_count(c, FILTER_HITS_BELOW),
                   edg_model_filter_count(c, FILTER_HITS_ABOVE)
                   ));
        $display("%s: channel %0d, %0d lookups, %0d victims", what, c, edg_model_filter_count(
                 c, FILTER_LOOKUPS), victims);
      end
      $display("%s: %0d snoops and %0d data answers at the ports", what, snoops, data_answers);
    endtask

    // the host caches against each other, and in order against the model's filter
    task check_holders(string what);
      foreach (touched_lines[i]) begin
        longint line;
        int     owners;
        int     holders;
        int     expected;
        int     owner;
        int     owner_state;
        line = touched_lines[i];
        owners = 0;
        holders = 0;
        for (int h = 0; h < env.hosts; h++) begin
          int state;
          state = env.agent[h].line_state(line);
          if (state == LINE_OWNER || state == LINE_OWNER_INVALID) owners++;
          if (state != LINE_NONE) holders |= 1 << h;
        end
        if (owners > 1 || (owners == 1 && $countones(holders) > 1))
          tb_error(
              $sformatf(
              "%s: line 0x%09x has %0d owners among holders 0x%02x", what, line, owners, holders));
        if (!ordered && !derived) continue;
        expected = edg_model_filter_holders(env.pool_line(host_first, line));
        if (expected != holders)
          tb_error($sformatf(
                   "%s: line 0x%09x is held by hosts 0x%02x, the filter of the model lists 0x%02x",
                   what,
                   line,
                   holders,
                   expected
                   ));
        owner = edg_model_filter_owner(env.pool_line(host_first, line));
        owner_state = owner < 0 ? LINE_NONE : env.agent[owner].line_state(line);
        if (owners == 1 && owner_state != LINE_OWNER && owner_state != LINE_OWNER_INVALID)
          tb_error($sformatf(
                   "%s: line 0x%09x has an owner, the model's owner is %0d", what, line, owner));
        if (owners == 0 && owner >= 0)
          tb_error($sformatf(
                   "%s: line 0x%09x has no owner, the model's owner is host %0d", what, line, owner
                   ));
      end
    endtask

    task end_coherent(string name);
      env.drain();
      env.cycles(400);
      check_holders(name);
      check_filter(name);
      if (ordered && edg_model_expected_snoops() != 0)
        tb_error($sformatf(
                 "%s: %0d snoops that the commit order needs never came",
                 name,
                 edg_model_expected_snoops()
                 ));
      env.finish(name);
    endtask

    // every coherent opcode, both snoops and both answers on one line of each channel
    task smoke();
      string what;
      coherent_bring_up(1'b1);
      edg_mem_config(16, 0, 0, 0);
      what = "coherent_smoke";
      for (int c = 0; c < env.channels; c++) begin
        longint         line;
        int             earlier;
        bit     [511:0] stored;
        line = shared_line(c);

        // shared by both hosts, then an upgrade that invalidates the other holder
        step(host_first, OP_RDS, line, {what, ", first RDS"});
        step(host_second, OP_RDS, line, {what, ", second RDS"});
        expect_no_snoop(host_first, line, 0, what);
        expect_no_snoop(host_second, line, 0, what);
        step(host_first, OP_RDO, line, {what, ", upgrade"});
        expect_snoop(host_second, line, RSP_SNP_INV, 0, {what, ", upgrade"});
        expect_state(host_first, line, LINE_OWNER, what);
        expect_state(host_second, line, LINE_NONE, what);

        // a read of the owner's stored line, answered with data
        env.agent[host_first].silent_store(line);
        stored = env.agent[host_first].cache_get(line).data;
        earlier = snoops_for(host_first, line);
        step(host_second, OP_RDS, line, {what, ", read of the owned line"});
        expect_snoop(host_first, line, RSP_SNP_DATA, earlier, {what, ", read of the owned line"});
        env.expect_data(host_second, stored, {what, ", read of the owned line"});
        expect_state(host_first, line, LINE_HOLDER, what);
        expect_state(host_second, line, LINE_HOLDER, what);

        // ownership taken from a holder, then from the owner with its store
        earlier = snoops_for(host_first, line);
        step(host_second, OP_RDO, line, {what, ", RDO of a shared line"});
        expect_snoop(host_first, line, RSP_SNP_INV, earlier, {what, ", RDO of a shared line"});
        env.agent[host_second].silent_store(line);
        stored = env.agent[host_second].cache_get(line).data;
        earlier = snoops_for(host_second, line);
        step(host_first, OP_RDO, line, {what, ", RDO of an owned line"});
        expect_snoop(host_second, line, RSP_SNP_INV, earlier, {what, ", RDO of an owned line"});
        env.expect_data(host_first, stored, {what, ", RDO of an owned line"});
        expect_state(host_first, line, LINE_OWNER, what);
        expect_state(host_second, line, LINE_NONE, what);

        // the owner writes back, the line is read from memory, then dropped by EVC
        env.agent[host_first].silent_store(line);
        stored = env.agent[host_first].cache_get(line).data;
        step(host_first, OP_WB, line, {what, ", write-back"});
        expect_state(host_first, line, LINE_NONE, what);
        step(host_second, 0, line, {what, ", read after the write-back"});
        env.expect_data(host_second, stored, {what, ", read after the write-back"});
        step(host_second, OP_RDS, line, {what, ", RDS after the write-back"});
        env.expect_data(host_second, stored, {what, ", RDS after the write-back"});
        step(host_second, OP_EVC, line, {what, ", EVC"});
        expect_state(host_second, line, LINE_NONE, what);
      end
      for (int h = 0; h < 2; h++) begin
        int host;
        host = h == 0 ? host_first : host_second;
        if (env.agent[host].answers_sent == 0 || env.agent[host].data_answers == 0 ||
            env.agent[host].data_answers == env.agent[host].answers_sent)
          tb_error($sformatf("%s: host %0d sent %0d answers, %0d with data, not both kinds", what, host,
                             env.agent[host].answers_sent, env.agent[host].data_answers));
      end
      end_coherent(what);
    endtask

    // two hosts share a line, then pass its ownership back and forth with a store each time
    task two_hosts();
      string what;
      coherent_bring_up(1'b1);
      what = "coherent_two_hosts";
      for (int c = 0; c < env.channels; c++) begin
        longint         line;
        int             first_snoops;
        int             second_snoops;
        bit     [511:0] stored;
        line = shared_line(c);
        step(host_first, OP_RDS, line, {what, ", first RDS"});
        step(host_second, OP_RDS, line, {what, ", second RDS"});
        expect_state(host_first, line, LINE_HOLDER, what);
        expect_state(host_second, line, LINE_HOLDER, what);
        expect_no_snoop(host_first, line, 0, what);

        // upgrade, then hand the line over and back with a store in between
        second_snoops = snoops_for(host_second, line);
        step(host_first, OP_RDO, line, {what, ", upgrade"});
        expect_snoop(host_second, line, RSP_SNP_INV, second_snoops, {what, ", upgrade"});
        expect_state(host_first, line, LINE_OWNER, what);
        expect_state(host_second, line, LINE_NONE, what);
        for (int round = 0; round < 4; round++) begin
          int owner;
          int other;
          owner = round % 2 == 0 ? host_first : host_second;
          other = round % 2 == 0 ? host_second : host_first;
          env.agent[owner].silent_store(line);
          stored = env.agent[owner].cache_get(line).data;
          first_snoops = snoops_for(owner, line);
          step(other, OP_RDS, line, {what, ", read of the owner's line"});
          expect_snoop(owner, line, RSP_SNP_DATA, first_snoops, {what, ", read of the owner's line"
                       });
          env.expect_data(other, stored, {what, ", read of the owner's line"});
          expect_state(owner, line, LINE_HOLDER, what);
          first_snoops = snoops_for(owner, line);
          step(other, OP_RDO, line, {what, ", ownership"});
          expect_snoop(owner, line, RSP_SNP_INV, first_snoops, {what, ", ownership"});
          expect_state(other, line, LINE_OWNER, what);
          expect_state(owner, line, LINE_NONE, what);
          env.agent[other].silent_store(line);
          stored = env.agent[other].cache_get(line).data;
          first_snoops = snoops_for(other, line);
          step(owner, OP_RDO, line, {what, ", ownership taken back"});
          expect_snoop(other, line, RSP_SNP_INV, first_snoops, {what, ", ownership taken back"});
          env.expect_data(owner, stored, {what, ", ownership taken back"});
          env.agent[owner].silent_store(line);
          stored = env.agent[owner].cache_get(line).data;
          step(owner, OP_WB, line, {what, ", write-back"});
          expect_state(owner, line, LINE_NONE, what);
          step(other, 0, line, {what, ", read after the write-back"});
          env.expect_data(other, stored, {what, ", read after the write-back"});
          step(other, OP_RDO, line, {what, ", ownership for the next round"});
        end
      end
      end_coherent(what);
    endtask

    // RD, WR and WRM of another host on owned and shared lines
    task uncached();
      string what;
      coherent_bring_up(1'b1);
      what = "coherent_uncached";
      for (int c = 0; c < env.channels; c++) begin
        longint         line;
        int             earlier;
        bit     [511:0] stored;
        bit     [511:0] written;
        bit     [511:0] expected;
        bit     [ 63:0] mask;
        line = shared_line(c);

        // RD of an owned line takes the owner's data and leaves it a holder
        step(host_first, OP_RDO, line, what);
        env.agent[host_first].silent_store(line);
        stored  = env.agent[host_first].cache_get(line).data;
        earlier = snoops_for(host_first, line);
        step(host_second, 0, line, {what, ", RD of an owned line"});
        expect_snoop(host_first, line, RSP_SNP_DATA, earlier, {what, ", RD of an owned line"});
        env.expect_data(host_second, stored, {what, ", RD of an owned line"});
        expect_state(host_first, line, LINE_HOLDER, what);
        expect_state(host_second, line, LINE_NONE, what);

        // WR of a shared line invalidates the other holders
        step(host_second, OP_RDS, line, what);
        earlier = snoops_for(host_first, line);
        written = env.agent[host_second].new_data();
        env.agent[host_second].cache.delete(line);
        env.agent[host_second].push_data(1, line, written);
        env.wait_idle(host_second);
        expect_snoop(host_first, line, RSP_SNP_INV, earlier, {what, ", WR of a shared line"});
        expect_state(host_first, line, LINE_NONE, what);
        expect_state(host_second, line, LINE_NONE, what);

        // RD of a shared line reads memory and snoops nobody
        step(host_first, OP_RDS, line, what);
        earlier = snoops_for(host_first, line);
        step(host_second, 0, line, {what, ", RD of a shared line"});
        env.expect_data(host_second, written, {what, ", RD of a shared line"});
        expect_no_snoop(host_first, line, earlier, {what, ", RD of a shared line"});
        expect_state(host_first, line, LINE_HOLDER, what);
        expect_state(host_second, line, LINE_NONE, what);

        // WRM of a shared line invalidates the holders, then applies its mask to memory's line
        earlier = snoops_for(host_first, line);
        mask = {edg_rand32(stream), edg_rand32(stream)};
        stored = written;
        written = env.agent[host_second].new_data();
        env.agent[host_second].push_data(2, line, written, mask);
        env.wait_idle(host_second);
        expect_snoop(host_first, line, RSP_SNP_INV, earlier, {what, ", WRM of a shared line"});
        expect_state(host_first, line, LINE_NONE, what);
        for (int b = 0; b < 64; b++) expected[8*b+:8] = mask[b] ? written[8*b+:8] : stored[8*b+:8];
        step(host_second, 0, line, {what, ", read after the WRM of a shared line"});
        env.expect_data(host_second, expected, {what, ", read after the WRM of a shared line"});

        // WRM of an owned line writes the owner's line back first
        step(host_first, OP_RDO, line, what);
        env.agent[host_first].silent_store(line);
        stored = env.agent[host_first].cache_get(line).data;
        earlier = snoops_for(host_first, line);
        mask = {edg_rand32(stream), edg_rand32(stream)};
        written = env.agent[host_second].new_data();
        env.agent[host_second].push_data(2, line, written, mask);
        env.wait_idle(host_second);
        expect_snoop(host_first, line, RSP_SNP_INV, earlier, {what, ", WRM of an owned line"});
        for (int b = 0; b < 64; b++) expected[8*b+:8] = mask[b] ? written[8*b+:8] : stored[8*b+:8];
        step(host_second, 0, line, {what, ", read after the WRM"});
        env.expect_data(host_second, expected, {what, ", read after the WRM"});

        // WR of an owned line discards the owner's line
        step(host_first, OP_RDO, line, what);
        env.agent[host_first].silent_store(line);
        earlier = snoops_for(host_first, line);
        written = env.agent[host_second].new_data();
        env.agent[host_second].push_data(1, line, written);
        env.wait_idle(host_second);
        expect_snoop(host_first, line, RSP_SNP_INV, earlier, {what, ", WR of an owned line"});
        step(host_second, 0, line, {what, ", read after the WR"});
        env.expect_data(host_second, written, {what, ", read after the WR"});

        // RD by the owner reads memory, without its own changes, and leaves it the owner
        step(host_first, OP_RDO, line, what);
        env.agent[host_first].silent_store(line);
        earlier = snoops_for(host_first, line);
        step(host_first, 0, line, {what, ", RD by the owner"});
        env.expect_data(host_first, written, {what, ", RD by the owner"});
        expect_no_snoop(host_first, line, earlier, {what, ", RD by the owner"});
        expect_state(host_first, line, LINE_OWNER, what);
        step(host_first, OP_WB, line, what);

        // an RDO answered with SLVERR leaves an owner without a valid line, whose answer is poisoned
        begin
          longint pool;
          int     answered;
          pool = env.pool_line(host_first, line);
          edg_mem_fault(c, (pool >> env.channel_bits) << 6, 0, hdr("EDG_AXI_RESP_SLVERR"), 0,
                        FAULT_DATA_KEEP);
          answered = env.agent[host_first].answered;
          env.agent[host_first].push(OP_RDO, line);
          env.wait_idle(host_first);
          if (env.agent[host_first].last_opcode != hdr(
                  "EDG_RSP_ERR"
              ) || env.agent[host_first].last_error != hdr(
                  "EDG_ERR_SLVERR"
              ))
            tb_error($sformatf(
                     "%s: RDO with SLVERR on its read answered opcode %0d error %0d",
                     what,
                     env.agent[host_first].last_opcode,
                     env.agent[host_first].last_error
                     ));
          expect_state(host_first, line, LINE_OWNER_INVALID, what);
          earlier = snoops_for(host_first, line);
          step(host_second, 0, line, {what, ", RD of an owner without a valid line"});
          expect_snoop(host_first, line, RSP_SNP_DATA, earlier, {
                       what, ", RD of an owner without a valid line"});
          if (env.agent[host_second].last_poison != 1)
            tb_error($sformatf(
                     "%s: RD of a line whose owner holds no valid line returned no poison", what));
          expect_state(host_first, line, LINE_HOLDER, what);
          step(host_first, OP_EVC, line, what);
        end
      end
      end_coherent(what);
    endtask

    // a WB and another host's request to the line at the port a few cycles apart, in either order
    task writeback_race();
      string what;
      int    snooped;
      int    rounds;
      coherent_bring_up(1'b0, 1'b0);
      what = "coherent_writeback_race";
      snooped = 0;
      rounds = 0;
      for (int round = 0; round < 12 * env.channels; round++) begin
        longint         line;
        longint         now;
        int             earlier;
        int             skew;
        int             op;
        bit     [511:0] stored;
        line = shared_line(round % env.channels);
        step(host_first, OP_RDO, line, what);
        env.agent[host_first].silent_store(line);
        stored = env.agent[host_first].cache_get(line).data;
        earlier = snoops_for(host_first, line);
        skew = random_below(7) - 3;
        op = round % 3 == 0 ? 0 : round % 3 == 1 ? OP_RDS : OP_RDO;
        now = cycle_now + 4;
        env.agent[host_first].push(OP_WB, line, '1, 1'b0, now + (skew > 0 ? skew : 0));
        env.agent[host_second].push(op, line, '1, 1'b0, now + (skew < 0 ? -skew : 0));

        // an RDS and RDO pair against one WB in flight, whose data answers one snoop at most
        if (op == OP_RDS && round % 2 == 0)
          env.agent[host_second].push(OP_RDO, line, '1, 1'b0, now + (skew < 0 ? -skew : 0) + 1);
        env.wait_idle(host_first);
        env.wait_idle(host_second);
        if (snoops_for(host_first, line) != earlier) snooped++;
        rounds++;
        if (env.agent[host_second].last_opcode == hdr(
                "EDG_RSP_DATA"
            ) && env.agent[host_second].last_data != stored)
          tb_error($sformatf(
                   "%s: host %0d read word0 0x%08x, the owner stored 0x%08x",
                   what,
                   host_second,
                   env.agent[host_second].last_data[31:0],
                   stored[31:0]
                   ));
        expect_state(host_first, line, LINE_NONE, what);
        if (env.agent[host_second].line_state(line) != LINE_NONE)
          step(host_second, env.agent[host_second].line_state(line) == LINE_HOLDER ? OP_EVC : OP_WB,
               line, what);
      end
      $display("%s: %0d of %0d rounds snooped the writing host", what, snooped, rounds);
      end_coherent(what);
    endtask

    // an owner's EVC and another host's RD, RDS or RDO at the ports 0 to 3 cycles apart in either
    // order; the snoop of the owner shows the commit order, which the model's filter then takes
    task evict_race();
      string what;
      int    orders  [2];
      int    retries;
      coherent_bring_up(1'b1);
      what    = "coherent_evict_race";
      orders  = '{0, 0};
      retries = 0;
      for (int round = 0; round < 12 * env.channels; round++) begin
        longint line;
        int     skew;
        int     op;
        bit     modified;
        bit     reached;
        line     = shared_line(round % env.channels);
        skew     = round % 7 - 3;
        op       = round / 7 % 3 == 0 ? 0 : round / 7 % 3 == 1 ? OP_RDS : OP_RDO;
        modified = round % 2 == 0;
        reached  = 1'b0;
        for (int attempt = 0; attempt < 4 && !reached; attempt++) begin
          longint         now;
          longint         evc_at;
          longint         other_at;
          int             earlier;
          bit             snooped;
          bit     [511:0] held_before;
          bit     [511:0] stored;
          step(host_first, OP_RDO, line, what);
          held_before = env.agent[host_first].last_data;
          if (modified) env.agent[host_first].silent_store(line);
          stored  = env.agent[host_first].cache_get(line).data;
          earlier = snoops_for(host_first, line);
          now = cycle_now + 4;
          evc_at = now + (skew > 0 ? skew : 0);
          other_at = now + (skew < 0 ? -skew : 0);
          edg_model_coherent_hold(1);
          env.agent[host_first].push(OP_EVC, line, '1, 1'b0, evc_at);
          env.agent[host_second].push(op, line, '1, 1'b0, other_at);
          env.wait_idle(host_first);
          env.wait_idle(host_second);
          reached = env.agent[host_first].last_request_cycle == evc_at &&
              env.agent[host_second].last_request_cycle == other_at;
          if (!reached) begin
            retries++;
            $display("%s: round %0d left the ports in cycles %0d and %0d, not %0d and %0d, sent again",
                     what, round, env.agent[host_first].last_request_cycle,
                     env.agent[host_second].last_request_cycle, evc_at, other_at);
          end

          // a snoop committed before the EVC takes the owner's kept line, otherwise memory's line is read
          snooped = snoops_for(host_first, line) != earlier;
          if (snoops_for(host_first, line) > earlier + 1)
            tb_error($sformatf("%s: the owner got %0d snoops for line 0x%09x", what,
                               snoops_for(host_first, line) - earlier, line));
          orders[snooped]++;
          if (edg_model_coherent_release(snooped ? host_second : host_first, 0) != 2)
            tb_error($sformatf("%s: the model did not see the race's two commits", what));
          if (env.agent[host_second].last_opcode != hdr("EDG_RSP_DATA"))
            tb_error($sformatf("%s: opcode %0d answered with response opcode %0d", what, op,
                               env.agent[host_second].last_opcode));
          else if (env.agent[host_second].last_data != (snooped ? stored : held_before))
            tb_error($sformatf(
                     "%s: opcode %0d %0s the EVC read word0 0x%08x, expected 0x%08x",
                     what,
                     op,
                     snooped ? "committed before" : "committed after",
                     env.agent[host_second].last_data[31:0],
                     snooped ? stored[31:0] : held_before[31:0]
                     ));
          expect_state(host_first, line, LINE_NONE, what);
          expect_state(host_second, line, op == 0 ? LINE_NONE : op == OP_RDS ? LINE_HOLDER : LINE_OWNER,
                       what);
          check_holders(what);
          if (env.agent[host_second].line_state(line) == LINE_HOLDER) step(host_second, OP_EVC, line, what);
          else if (env.agent[host_second].line_state(line) != LINE_NONE)
            step(host_second, OP_WB, line, what);
        end
        if (!reached)
          tb_error($sformatf(
                   "%s: round %0d (skew %0d, opcode %0d) never left the ports as planned in four attempts",
                   what, round, skew, op));
      end
      $display("%s: the EVC committed first in %0d rounds, the other host's request in %0d, %0d pairs sent again",
               what, orders[0], orders[1], retries);
      if (orders[0] == 0 || orders[1] == 0)
        tb_error($sformatf("%s: only one commit order occurred (%0d EVC first, %0d EVC second)", what,
                           orders[0], orders[1]));
      end_coherent(what);
    endtask

    // two hosts' coherent requests to one line in one cycle, from each state of the line; the
    // model holds the pair's commits until the snoops and states at the ports show their order
    task same_cycle();
      string what;
      int    orders   [3];
      int    retries;
      coherent_bring_up(1'b1);
      what    = "coherent_same_cycle";
      orders  = '{0, 0, 0};
      retries = 0;
      for (int round = 0; round < 16 * env.channels; round++) begin
        longint line;
        int     setup;
        int     op_first;
        int     op_second;
        int     ops       [5] = '{OP_RDS, OP_RDO, 0, 1, 2};
        bit     reached;
        line  = shared_line(round % env.channels);
        setup = random_below(3);
        op_first  = ops[random_below(2)];
        op_second = ops[random_below(5)];
        if (setup == 2) op_first = OP_WB;
        else if (setup == 1 && op_first == OP_RDS) op_first = OP_EVC;

        // a pair that leaves the ports in different cycles is checked, then sent again
        reached = 1'b0;
        for (int attempt = 0; attempt < 4 && !reached; attempt++) begin
          longint now;
          int     earlier  [2];
          int     observed;
          int     holders;
          int     owner;
          bit     matched  [2];
          if (setup == 1) step(host_first, OP_RDS, line, what);
          if (setup == 2) begin
            step(host_first, OP_RDO, line, what);
            env.agent[host_first].silent_store(line);
          end
          earlier[0] = snoops_for(host_first, line);
          earlier[1] = snoops_for(host_second, line);
          now = cycle_now + 4;
          edg_model_coherent_hold(1);
          env.agent[host_first].push(op_first, line, {edg_rand32(stream), edg_rand32(stream)}, 1'b0,
                                     now);
          env.agent[host_second].push(op_second, line, {edg_rand32(stream), edg_rand32(stream)},
                                      1'b0, now);
          env.wait_idle(host_first);
          env.wait_idle(host_second);
          reached = env.agent[host_first].last_request_cycle == now &&
              env.agent[host_second].last_request_cycle == now;
          if (!reached) begin
            retries++;
            $display("%s: round %0d left the ports in cycles %0d and %0d, not %0d, sent again", what,
                     round, env.agent[host_first].last_request_cycle,
                     env.agent[host_second].last_request_cycle, now);
          end

          // the snoops and the state left must be those of one of the two commit orders
          observed = 0;
          for (int which = 0; which < 2; which++) begin
            int host;
            int index;
            int count;
            host  = which == 0 ? host_first : host_second;
            index = 0;
            count = 0;
            foreach (env.agent[host].snoops_seen[i]) begin
              if (env.agent[host].snoops_seen[i].line != line) continue;
              if (index >= earlier[which] && count < 2) begin
                observed |= env.agent[host].snoops_seen[i].opcode << (8 * which + 4 * count);
                count++;
              end
              index++;
            end
          end
          holders = 0;
          owner   = -1;
          for (int h = 0; h < env.hosts; h++) begin
            int state;
            state = env.agent[h].line_state(line);
            if (state != LINE_NONE) holders |= 1 << h;
            if (state == LINE_OWNER || state == LINE_OWNER_INVALID) owner = h;
          end
          for (int order = 0; order < 2; order++) begin
            int snoops;
            int owner_after;
            int holders_after;
            holders_after = edg_model_coherent_pair(
                setup == 0 ? 0 : 1 << host_first,
                setup == 2 ? host_first : -1,
                host_first,
                op_first,
                host_second,
                op_second,
                1 - order,
                snoops,
                owner_after
            );
            matched[order] = snoops == observed && holders_after == holders && owner_after == owner;
          end

          // the model's filter takes the order that the ports show and checks the snoops against it
          if (matched[0] && matched[1]) orders[2]++;
          else if (matched[0]) orders[0]++;
          else if (matched[1]) orders[1]++;
          else
            tb_error($sformatf(
                     "%s: opcodes %0d and %0d from state %0d left snoops 0x%04x, holders 0x%02x and owner %0d, which neither commit order gives",
                     what,
                     op_first,
                     op_second,
                     setup,
                     observed,
                     holders,
                     owner
                     ));
          if (edg_model_coherent_release(matched[1] && !matched[0] ? host_second : host_first,
                                         int'(matched[0] && matched[1])) != 2)
            tb_error($sformatf("%s: the model did not see the pair's two commits", what));

          // leave the line with nobody
          for (int h = 0; h < env.hosts; h++) begin
            int state;
            state = env.agent[h].line_state(line);
            if (state == LINE_HOLDER) step(h, OP_EVC, line, what);
            else if (state != LINE_NONE) step(h, OP_WB, line, what);
          end
          check_holders(what);
        end
        if (!reached)
          tb_error($sformatf(
                   "%s: round %0d (opcodes %0d and %0d) never left the two ports in one cycle in four attempts",
                   what, round, op_first, op_second));
      end
      $display(
          "%s: the first host's request committed first in %0d rounds, the second's in %0d, either order in %0d, %0d pairs sent again",
          what, orders[0], orders[1], orders[2], retries);
      end_coherent(what);
    endtask

    // cycle at the port of the host's first request of that opcode and line from a cycle on
    function longint sent_at(int host, int op, longint line, longint from);
      foreach (env.agent[host].sent_log[i])
      if (env.agent[host].sent_log[i].op == op && env.agent[host].sent_log[i].line == line &&
          env.agent[host].sent_log[i].not_before >= from)
        return env.agent[host].sent_log[i].not_before;
      return -1;
    endfunction

    // cycle of the first AR of a host line on its channel from a cycle on
    function longint read_at(int channel, longint line, longint from);
      longint address;
      address = (env.pool_line(host_first, line) >> env.channel_bits) << 6;
      foreach (axi_commands[channel][i])
      if (!axi_commands[channel][i].write && axi_commands[channel][i].address == address &&
          axi_commands[channel][i].cycle >= from)
        return axi_commands[channel][i].cycle;
      return -1;
    endfunction

    // a set filled way by way, then misses whose victims are shared, owned or taken in the next
    // cycles; the commit cycles of the last case are read from the AR of the miss and the snoop of
    // the victim's request, each against the same path of a request alone
    task full_set();
      string  what;
      int     ways;
      int     sets;
      longint set_lines[$];
      coherent_bring_up(1'b1);
      what = "coherent_full_set";
      ways = env.filter_ways;
      sets = env.filter_sets;
      env.agent[host_first].log_sends = 1'b1;
      axi_logging = 1'b1;
      for (int c = 0; c < env.channels; c++) begin
        bit reached[3];
        reached = '{1'b0, 1'b0, 1'b0};
        for (int attempt = 0; attempt < 3 && !(reached[1] && reached[2]); attempt++) begin
          int     base;
          longint to_read;
          longint to_snoop;
          base = random_below(sets);
          set_lines.delete();
          axi_clear();
          env.agent[host_first].sent_log.delete();
          for (int i = 0; i < ways + 6; i++)
          set_lines.push_back(shared_line(c, ((base + i * sets) << env.channel_bits) & 'hFFFFFF));

          // port to snoop of an RDO of an owned line alone, in another set
          begin
            longint         line;
            snoop_seen_t    snoop;
            line = shared_line(c, (((base + 1) % sets) << env.channel_bits) & 'hFFFFFF);
            step(host_second, OP_RDO, line, what);
            env.agent[host_second].silent_store(line);
            step(host_first, OP_RDO, line, {what, ", lone RDO of an owned line"});
            wait_snoop(host_second, line, snoop, snoop_position(host_second, line, 0), 4000, what);
            to_snoop = snoop.cycle - env.agent[host_first].last_request_cycle;
            step(host_first, OP_WB, line, what);
          end

          // ways filled in order, way 0 shared and the others owned by the second host with a store
          for (int i = 0; i < ways; i++) begin
            if (i == 0) step(host_first, OP_RDS, set_lines[i], what);
            else begin
              step(host_second, OP_RDO, set_lines[i], what);
              env.agent[host_second].silent_store(set_lines[i]);
            end
          end

          // a miss takes the shared line of way 0, whose holder the eviction snoops
          begin
            int earlier;
            earlier = snoops_for(host_first, set_lines[0]);
            step(host_first, OP_RDS, set_lines[ways], {what, ", miss into the full set"});
            expect_snoop(host_first, set_lines[0], RSP_SNP_INV, earlier, {what, ", shared victim"});
            to_read = read_at(c, set_lines[ways], 0) - env.agent[host_first].last_request_cycle;
          end

          // the next miss takes the owned line of way 1, which the eviction writes back
          begin
            int         earlier;
            bit [511:0] stored;
            stored  = env.agent[host_second].cache_get(set_lines[1]).data;
            earlier = snoops_for(host_second, set_lines[1]);
            step(host_first, OP_RDS, set_lines[ways+1], {what, ", miss with an owned victim"});
            expect_snoop(host_second, set_lines[1], RSP_SNP_INV, earlier, {what, ", owned victim"});
            env.cycles(300);
            step(host_first, 0, set_lines[1], {what, ", read of the evicted line"});
            env.expect_data(host_first, stored, {what, ", read of the evicted line"});
          end

          // the victim line taken by the same host one and two requests after the miss
          for (int gap = 1; gap <= 2; gap++) begin
            int             victim;
            int             earlier;
            int             earlier_first;
            longint         now;
            longint         miss_pick;
            longint         victim_pick;
            bit             at_ports;
            snoop_seen_t    snoop;
            bit     [511:0] stored;
            victim = 1 + gap;
            stored = env.agent[host_second].cache_get(set_lines[victim]).data;
            earlier = snoops_for(host_second, set_lines[victim]);
            earlier_first = snoops_for(host_first, set_lines[victim]);
            now = cycle_now + 4;
            env.agent[host_first].push(OP_RDS, set_lines[ways+1+gap], '1, 1'b0, now);
            if (gap == 2) env.agent[host_first].push(0, set_lines[ways+5], '1, 1'b0, now + 1);
            env.agent[host_first].push(OP_RDO, set_lines[victim], '1, 1'b0, now + gap);
            env.wait_idle(host_first);
            expect_snoop(host_second, set_lines[victim], RSP_SNP_INV, earlier, $sformatf(
                         "%s, victim taken %0d after the miss", what, gap));
            if (env.agent[host_first].last_data != stored)
              tb_error($sformatf(
                       "%s: RDO of the victim %0d after the miss read word0 0x%08x, the owner stored 0x%08x",
                       what,
                       gap,
                       env.agent[host_first].last_data[31:0],
                       stored[31:0]
                       ));

            // the premise: at the ports in consecutive cycles and committed in consecutive cycles
            at_ports = sent_at(host_first, OP_RDS, set_lines[ways+1+gap], now) == now &&
                sent_at(host_first, OP_RDO, set_lines[victim], now) == now + gap &&
                (gap == 1 || sent_at(host_first, 0, set_lines[ways+5], now) == now + 1);
            wait_snoop(host_second, set_lines[victim], snoop,
                       snoop_position(host_second, set_lines[victim], earlier), 4000, what);
            miss_pick   = read_at(c, set_lines[ways+1+gap], now) - to_read;
            victim_pick = snoop.cycle - to_snoop;

            // an eviction committed ahead of the request snoops the old owner in the same cycle as
            // the request would, so only the eviction's later snoop of the new owner shows that the
            // request found the line in the victim buffer
            env.cycles(300);
            if (at_ports && victim_pick - miss_pick == gap &&
                snoops_for(host_first, set_lines[victim]) == earlier_first + 1) begin
              reached[gap] = 1'b1;
              $display("%s: channel %0d, the victim's request committed %0d cycle(s) after the miss",
                       what, c, gap);
            end else
              $display(
                  "%s: channel %0d, victim taken %0d after the miss: ports %0d, commits %0d cycles apart by the AR and the snoop, %0d eviction snoops of the new owner, sent again",
                  what, c, gap, at_ports, victim_pick - miss_pick,
                  snoops_for(host_first, set_lines[victim]) - earlier_first);
          end
        end
        for (int gap = 1; gap <= 2; gap++)
        if (!reached[gap])
          tb_error($sformatf(
                   "%s: channel %0d, the victim's request never committed %0d cycle(s) after the miss in three attempts",
                   what, c, gap));
      end
      axi_logging = 1'b0;
      env.agent[host_first].log_sends = 1'b0;
      end_coherent(what);
    endtask

    // every host on a few coherent lines per channel, with plain traffic beside them; the commit
    // order of each line is derived from the ports at the end and checked with every snoop
    task random_mix();
      string what;
      int    lines;
      int    gave_up;
      coherent_bring_up(1'b0, 1'b1);
      edg_model_coherent_derive(1);
      what = "coherent_random";
      for (int c = 0; c < env.channels; c++) for (int i = 0; i < 4; i++) void'(shared_line(c));
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].coherent_permille = 600;
        env.random_traffic(h, 1'b1, 700);
      end
      env.cycles(20000);
      for (int h = 0; h < env.hosts; h++) env.agent[h].coherent_permille = 0;
      env.drain();

      // every host gives its lines back, so memory ends with the owners' data
      for (int h = 0; h < env.hosts; h++)
        foreach (touched_lines[i]) begin
          int state;
          state = env.agent[h].line_state(touched_lines[i]);
          if (state == LINE_HOLDER) step(h, OP_EVC, touched_lines[i], what);
          else if (state != LINE_NONE) step(h, OP_WB, touched_lines[i], what);
        end
      for (int h = 0; h < env.hosts; h++)
        $display(
            "%s: host %0d sent %0d coherent requests, took %0d snoops, %0d cache errors",
            what,
            h,
            env.agent[h].coherent_sent,
            env.agent[h].snoops_taken,
            env.agent[h].cache_errors
        );

      env.drain();
      env.cycles(400);
      lines = edg_model_coherent_derive_check(cycle_now, gave_up);
      if (lines < 0) tb_error($sformatf("%s: no commit order explains the ports on %0d lines", what, -lines));
      if (gave_up > 0)
        tb_error($sformatf("%s: the commit order search on %0d lines gave up after %0d states, not judged", what,
                           gave_up, edg_model_coherent_derive_states()));
      if (lines == 0 || lines > touched_lines.size())
        tb_error($sformatf("%s: the commit order was derived for %0d lines, the hosts used %0d", what, lines,
                           touched_lines.size()));
      else if (lines > 0 && gave_up == 0) derived = 1'b1;
      $display("%s: commit order derived on %0d lines, at most %0d commits and %0d search states on one line",
               what, lines, edg_model_coherent_derive_most(), edg_model_coherent_derive_states());

      // no set holds more lines than it has ways, so no victim is made
      for (int c = 0; c < env.channels; c++) begin
        int victims;
        filter_counter(c, "EDG_FREG_VICTIMS", victims);
        if (victims != 0) tb_error($sformatf("%s: channel %0d made %0d victims", what, c, victims));
      end
      end_coherent(what);
    endtask

    bit thrash_on;
    bit reading_on;

    // RDS of one line after another of a few sets, kept four deep, never given back
    task thrash_stream(int host);
      int next;
      next = 0;
      while (thrash_on) begin
        if (env.agent[host].queue.size() < 4) begin
          env.agent[host].push(OP_RDS, env.agent[host].coherent_lines[next]);
          next = (next + 1) % env.agent[host].coherent_lines.size();
        end
        @(posedge env.ctrl.clk);
      end
    endtask

    // an RD of a held line every period cycles, so the offered rate is exact
    task read_stream(int host, int period);
      int next;
      next = 0;
      while (reading_on) begin
        env.agent[host].push(0, env.agent[host].hot_lines[next]);
        next = (next + 1) % env.agent[host].hot_lines.size();
        env.cycles(period);
      end
    endtask

    // one host misses into full sets all the time while the others read lines that they hold
    task thrash();
      string  what;
      int     sets;
      int     ways;
      int     thrasher;
      int     period;
      int     reader_lines;
      int     window;
      int     weight;
      int     value;
      longint victims_from;
      longint window_from;
      longint victims;
      longint cycles_taken;
      real    answer_time;
      real    life_mean;
      real    life_most;
      real    miss_rate;
      real    miss_bound;
      real    offered;
      real    alone_rate [8];
      int     alone_p99  [8];
      coherent_bring_up(1'b1);
      what = "coherent_thrash";
      thrasher = host_second;
      ways = env.filter_ways;
      sets = env.filter_sets;
      window = 6000;
      env.read(env.hreg(thrasher, "EDG_HREG_WEIGHT"), weight);
      weight = env.field(weight, "EDG_HOST_WEIGHT");

      // half a channel of reads in all, so the readers fit beside any rate that the miss rule allows,
      // and at most one read in eight cycles per reader, which its tracker entries carry at memory latency
      period = 2 * (env.hosts - 1) < 8 ? 8 : 2 * (env.hosts - 1);
      offered = real'(env.hosts - 1) / real'(period);

      // reads of one line wait for each other at memory, so each reader comes back to a line only
      // after two read latencies; the lines take one set each, in sets that the thrashing host never uses
      reader_lines = (260 + period - 1) / period;
      for (int h = 0; h < env.hosts; h++) begin
        if (h == thrasher) continue;
        for (int i = 0; i < reader_lines; i++) begin
          longint line;
          line = env.line_on(h, SHARED_INDEX,
                             ((h * reader_lines + 16 + i) << env.channel_bits) & 'hFFFFFF, 0);
          touched_lines.push_back(line);
          env.agent[h].coherent_lines.push_back(line);
          env.agent[h].push(OP_RDS, line);
          env.agent[h].hot_lines.push_back(line);
        end
      end
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h);

      // four times as many lines as ways in each of eight sets, so every RDS after the first fill misses
      for (int i = 0; i < 4 * ways * 8; i++)
        env.agent[thrasher].coherent_lines.push_back(env.line_on(
                                                     thrasher,
                                                     SHARED_INDEX,
                                                     ((5 + (i % 8) + (i / 8) * sets) << env.channel_bits) & 'hFFFFFF,
                                                     0
                                                     ));
      foreach (env.agent[thrasher].coherent_lines[i])
        touched_lines.push_back(env.agent[thrasher].coherent_lines[i]);
      thrash_on = 1'b0;
      reading_on = 1'b1;
      for (int h = 0; h < env.hosts; h++) begin
        automatic int reader = h;
        if (h == thrasher) continue;
        fork
          read_stream(reader, period);
        join_none
      end
      env.cycles(500);

      // the readers alone, then beside the thrashing host
      for (int phase = 0; phase < 2; phase++) begin
        if (phase == 1) begin
          thrash_on = 1'b1;
          fork
            thrash_stream(thrasher);
          join_none
          env.cycles(8 * ways * 8);
        end
        for (int h = 0; h < env.hosts; h++) env.agent[h].start_measure();
        filter_counter(0, "EDG_FREG_VICTIMS", value);
        victims_from = value;
        window_from = cycle_now;
        env.cycles(window);
        filter_counter(0, "EDG_FREG_VICTIMS", value);
        victims = longint'(value) - victims_from;
        cycles_taken = cycle_now - window_from;
        for (int h = 0; h < env.hosts; h++) begin
          real rate;
          int  p99;
          int  most;
          env.agent[h].measure = 1'b0;
          if (h == thrasher) continue;
          rate = real'(env.agent[h].served_lines) / real'(env.agent[h].measure_cycles);
          p99  = env.agent[h].latency_percentile(99);
          most = env.agent[h].latency_percentile(100);
          $display("%s: host %0d %s, %0.4f lines per cycle, p50 %0d p99 %0d cycles", what, h,
                   phase == 0 ? "alone" : "beside the thrashing host", rate,
                   env.agent[h].latency_percentile(50), p99);
          if (phase == 0) begin
            alone_rate[h] = rate;
            alone_p99[h]  = p99;
            continue;
          end

          // the reads are answered at their offered rate, less the reads still in flight at the window's end
          if (rate < alone_rate[h] - real'(most / period + 2) / real'(window))
            tb_error($sformatf(
                     "%s: host %0d read %0.4f lines per cycle beside the thrashing host, %0.4f alone",
                     what,
                     h,
                     rate,
                     alone_rate[h]
                     ));

          // At the arbiter a read waits at most for one grant of each other reader, owed or in the
          // rounds, the thrashing host's turn and its two evictions. Every host takes about the
          // same share of the pool here, so the share account puts no reader ahead of the others.
          if (p99 > alone_p99[h] + 2 * weight - 1 + 2 + (env.hosts - 2))
            tb_error($sformatf(
                     "%s: host %0d p99 latency %0d cycles beside the thrashing host, %0d alone, at most %0d more",
                     what,
                     h,
                     p99,
                     alone_p99[h],
                     2 * weight + 1 + (env.hosts - 2)
                     ));
        end
        if (phase == 0) begin
          if (victims != 0)
            tb_error($sformatf("%s: %0d victims on channel 0 without the thrashing host", what, victims));
          continue;
        end

        // each of the host's victims holds one of its two slots from its miss's pick to the end of
        // its eviction, T + 5 cycles with T = H + 13
        answer_time = env.agent[thrasher].answer_times == 0 ? 0.0 :
            real'(env.agent[thrasher].answer_time_sum) / real'(env.agent[thrasher].answer_times);
        life_mean = answer_time + 18.0;
        life_most = real'(env.agent[thrasher].answer_time_most) + 18.0;
        miss_rate = real'(victims) / real'(cycles_taken);
        miss_bound = 2.0 * (real'(cycles_taken) + life_most) / life_mean / real'(cycles_taken);
        $display(
            "%s: thrashing host missed %0.4f times per cycle into full sets, %0d victims in %0d cycles, mean answer %0.1f cycles, bound 2 / (T + 5) = %0.4f",
            what, miss_rate, victims, cycles_taken, answer_time, 2.0 / life_mean);
        $display(
            "%s: readers offered %0.3f lines per cycle, the thrashing host takes at most %0.3f grants per cycle with its evictions",
            what, offered, 4.0 / life_mean);
        if (env.agent[thrasher].answer_times == 0)
          tb_error($sformatf("%s: the thrashing host answered no snoop in the window", what));
        if (miss_rate > miss_bound)
          tb_error($sformatf(
                   "%s: the thrashing host missed %0.4f times per cycle, above 2 / (T + 5) with H = %0.1f (%0.4f)",
                   what,
                   miss_rate,
                   answer_time,
                   miss_bound
                   ));

        // the bound is the host's own two slots, so the host must come near it to have thrashed
        if (miss_rate < miss_bound / 4.0)
          tb_error($sformatf(
                   "%s: the thrashing host missed only %0.4f times per cycle, the miss rule allows %0.4f",
                   what,
                   miss_rate,
                   miss_bound
                   ));
      end
      thrash_on  = 1'b0;
      reading_on = 1'b0;
      env.cycles(2 * period);
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].random_on = 1'b0;
        env.agent[h].hot_lines.delete();
      end
      end_coherent(what);
    endtask

    // every host gives back what it holds in the pool's view, silently dropped copies included
    task give_back_all(string what);
      for (int h = 0; h < env.hosts; h++)
        foreach (touched_lines[i]) begin
          int state;
          state = env.agent[h].line_state(touched_lines[i]);
          if (state == LINE_HOLDER) step(h, OP_EVC, touched_lines[i], what);
          else if (state != LINE_NONE) step(h, OP_WB, touched_lines[i], what);
        end
    endtask

    function int lines_held();
      int held;
      held = 0;
      for (int h = 0; h < env.hosts; h++)
        foreach (touched_lines[i]) if (env.agent[h].line_state(touched_lines[i]) != LINE_NONE) held++;
      return held;
    endfunction

    // a start walk begins only after the pre-cut drain, so busy is first seen set, then clear
    task wait_walks(int limit, string what);
      int     value;
      longint start;
      start = cycle_now;
      forever begin
        env.read(WALK_STATUS_REG, value);
        if ((value & 1) != 0) break;
        if (cycle_now - start > 2000) begin
          tb_error($sformatf("%s: WALK_STATUS never showed a walk within 2000 cycles", what));
          return;
        end
      end
      forever begin
        env.read(WALK_STATUS_REG, value);
        if ((value & 1) == 0) break;
        if (cycle_now - start > limit) begin
          tb_error($sformatf("%s: WALK_STATUS 0x%02x after %0d cycles", what, value, limit));
          break;
        end
      end
    endtask

    // log reads run ahead of the replayed records and may still be in flight when the last
    // channel is done, and a start is refused until they and every walk have ended
    task wait_start_idle(int limit, string what);
      int     value;
      longint start;
      start = cycle_now;
      forever begin
        env.read(WALK_STATUS_REG, value);
        if (log_outstanding() == 0 && (value & 1) == 0) break;
        if (cycle_now - start > limit) begin
          tb_error($sformatf("%s: %0d log commands in flight and WALK_STATUS 0x%02x after %0d cycles",
                             what, log_outstanding(), value, limit));
          break;
        end
      end
    endtask

    // The log of a channel against the hosts' post-cut streams: after the start record, each host's
    // commit records are exactly its requests to the channel in port order with their tags, eviction
    // records carry opcode 7, host 0, tag 0 and kind 0, sequence numbers run without a hole into
    // the stop record, and the eviction records are the evictions made after the start walk.
    task check_capture_log(int channel, int evictions, string what);
      bit [127:0] records[$];
      int         requests[8][$];
      int         next[8];
      int         spilled;
      int         logged_evictions;
      longint     last_sequence;
      bit         stopped;
      for (int h = 0; h < env.hosts; h++) begin
        next[h] = 0;
        foreach (capture_stream[h][i])
        if (edg_channel_of(env.pool_line(h, capture_stream[h][i].request.line)) == channel)
          requests[h].push_back(i);
      end
      env.read(rcreg(channel, "EDG_CREG_TRACE_SPILLED"), spilled);
      read_log(channel, spilled, records);
      if (records.size() == 0 || record_field(records[0], "TYPE") != rh("EDG_RECORD_START")) begin
        tb_error($sformatf("%s: channel %0d log does not begin with a start record", what, channel));
        return;
      end
      last_sequence = -1;
      logged_evictions = 0;
      stopped = 1'b0;
      for (int i = 1; i < records.size(); i++) begin
        longint kind;
        longint opcode;
        longint host;
        kind = record_field(records[i], "TYPE");
        if (stopped || kind == rh("EDG_RECORD_PAD")) begin
          if (records[i] != '0)
            tb_error($sformatf("%s: channel %0d record %0d is not padding", what, channel, i));
          continue;
        end
        if (kind == rh("EDG_RECORD_STOP")) begin
          if (last_sequence >= 0 && record_field(records[i], "SEQ") != last_sequence + 1)
            tb_error($sformatf("%s: channel %0d stop record has last_sequence 0x%06x after 0x%06x", what,
                               channel, record_field(records[i], "SEQ"), last_sequence));
          stopped = 1'b1;
          continue;
        end
        if (kind != rh("EDG_RECORD_COMMIT")) begin
          tb_error($sformatf("%s: channel %0d record %0d has type %0d", what, channel, i, kind));
          return;
        end
        if (last_sequence >= 0 && record_field(records[i], "SEQ") != last_sequence + 1) begin
          tb_error($sformatf("%s: channel %0d record %0d has last_sequence 0x%06x after 0x%06x", what,
                             channel, i, record_field(records[i], "SEQ"), last_sequence));
          return;
        end
        last_sequence = record_field(records[i], "SEQ");
        opcode   = record_field(records[i], "OPCODE");
        host     = record_field(records[i], "HOST");
        if (opcode == 7) begin
          logged_evictions++;
          if (host != 0 || record_field(records[i], "TAG") != 0 || record_field(records[i], "CAUSE") != 0)
            tb_error($sformatf("%s: channel %0d eviction record %0d names host %0d tag %0d kind %0d",
                               what, channel, i, host, record_field(records[i], "TAG"),
                               record_field(records[i], "CAUSE")));
          continue;
        end
        if (host >= env.hosts || next[host] >= requests[host].size()) begin
          tb_error($sformatf("%s: channel %0d record %0d names host %0d beyond its %0d post-cut requests",
                             what, channel, i, host, host < env.hosts ? requests[host].size() : 0));
          return;
        end
        begin
          edg_host_agent::stream_entry_t sent;
          sent = capture_stream[host][requests[host][next[host]]];
          if (opcode != sent.request.op || record_field(records[i], "TAG") != sent.tag ||
              record_field(records[i], "CAUSE") != 0 ||
              record_field(records[i], "LINE") != env.pool_line(int'(host), sent.request.line)) begin
            tb_error($sformatf(
                     "%s: channel %0d record %0d (host %0d opcode %0d tag %0d line 0x%09x) is not the host's request %0d (opcode %0d tag %0d line 0x%09x)",
                     what, channel, i, host, opcode, record_field(records[i], "TAG"),
                     record_field(records[i], "LINE"), requests[host][next[host]], sent.request.op,
                     sent.tag, env.pool_line(int'(host), sent.request.line)));
            return;
          end
        end
        next[host]++;
      end
      if (!stopped) tb_error($sformatf("%s: channel %0d log has no stop record", what, channel));
      for (int h = 0; h < env.hosts; h++)
      if (next[h] != requests[h].size())
        tb_error($sformatf("%s: channel %0d logged %0d of host %0d's %0d post-cut requests", what,
                           channel, next[h], h, requests[h].size()));
      if (logged_evictions != evictions)
        tb_error($sformatf("%s: channel %0d logged %0d evictions, EVICTIONS rose by %0d after the start walk",
                           what, channel, logged_evictions, evictions));
      $display("%s: channel %0d log checked, %0d eviction records", what, channel, logged_evictions);
    endtask

    // a capture that starts with owned, modified and shared lines in the host caches, coherent
    // traffic with evictions during it, and its replay under three timing seeds (DR31)
    task capture_replay();
      string  what;
      int     lengths    [4] = '{0, 0, 0, 0};
      int     value;
      int     total;
      int     gap_permille;
      int     gap_most;
      int     base;
      int     evictions;
      longint set_line;
      bit [511:0] values_at_cut[longint];
      int     evictions_at_cut[4];
      coherent_bring_up(1'b0);
      what = "coherent_capture_replay";
      trace_setup();
      for (int c = 0; c < env.channels; c++) for (int i = 0; i < 4; i++) void'(shared_line(c));
      base = random_below(env.filter_sets);
      for (int i = 0; i < env.filter_ways + 2; i++)
        set_line = shared_line(0, ((base + i * env.filter_sets) << env.channel_bits) & 'hFFFFFF);

      // before the cut: a modified owned line, a clean owned line and a line shared by two hosts
      begin
        bit [511:0] stored;
        step(host_first, OP_RDO, touched_lines[0], what);
        env.agent[host_first].silent_store(touched_lines[0]);
        stored = env.agent[host_first].cache_get(touched_lines[0]).data;
        step(host_second, OP_RDO, touched_lines[1], what);
        step(host_first, OP_RDS, touched_lines[2], what);
        step(host_second, OP_RDS, touched_lines[2], what);

        // the start walk writes the owners' lines back before the first logged commit
        arm();
        wait_trace("EDG_TRACE_STATUS_CAPTURING", 200, what);
        wait_walks(20000, {what, ", capture start"});
        wait_quiet(200, 20000, {what, ", capture start"});
        if (lines_held() != 0)
          tb_error($sformatf("%s: the hosts hold %0d lines after the capture's start walk", what,
                             lines_held()));

        // memory as the start walk left it; every request from here on is post-cut and logged
        void'(edg_mem_snapshot(cycle_now));
        values_at_cut = edg_host_agent::line_value;
        for (int c = 0; c < env.channels; c++) filter_counter(c, "EDG_FREG_EVICTIONS", evictions_at_cut[c]);
        axi_clear();
        axi_logging = 1'b1;
        for (int h = 0; h < env.hosts; h++) begin
          env.agent[h].fills.delete();
          env.agent[h].store_on_fill = 1'b1;
          env.agent[h].record_stream(cycle_now);
        end
        step(host_second, 0, touched_lines[0], {what, ", read of the walked modified line"});
        env.expect_data(host_second, stored, {what, ", read of the walked modified line"});
      end

      // coherent and plain traffic from every host
      for (int h = 0; h < env.hosts; h++) begin
        env.agent[h].coherent_permille = 600;
        env.random_traffic(h, 1'b1, 600);
      end
      env.cycles(env.hosts == 8 ? 5000 : 4000);
      for (int h = 0; h < env.hosts; h++) env.agent[h].coherent_permille = 0;
      env.drain();
      give_back_all(what);
      stop_recording();
      axi_logging = 1'b0;
      trace_stop();
      trace_wait_stopped(60000, what);
      trace_verify(1'b1, rh("EDG_STOP_COMMAND"), what);

      // the log holds every commit, eviction commits included
      total = 0;
      evictions = 0;
      for (int c = 0; c < env.channels; c++) begin
        int dropped;
        env.read(rcreg(c, "EDG_CREG_TRACE_RECORDS"), lengths[c]);
        env.read(rcreg(c, "EDG_CREG_TRACE_DROPPED"), dropped);
        if (dropped != 0) tb_error($sformatf("%s: channel %0d dropped %0d records", what, c, dropped));
        captured[c] = axi_commands[c];
        total += lengths[c];
        $display("%s: channel %0d logged %0d commit records, memory saw %0d host commands", what, c,
                 lengths[c], captured[c].size());
      end
      filter_counter(0, "EDG_FREG_EVICTIONS", evictions);
      for (int h = 0; h < env.hosts; h++) begin
        capture_stream[h] = env.agent[h].recorded;
        foreach (capture_stream[h][i])
        if (!capture_stream[h][i].answered)
          tb_error($sformatf("%s: host %0d request %0d of the capture was never answered", what, h, i));
        $display("%s: host %0d sent %0d requests in the capture, %0d coherent, %0d snoops", what, h,
                 capture_stream[h].size(), env.agent[h].coherent_sent, env.agent[h].snoops_taken);
      end
      if (evictions == 0) tb_error($sformatf("%s: no eviction on channel 0", what));
      for (int c = 0; c < env.channels; c++) begin
        int value;
        filter_counter(c, "EDG_FREG_EVICTIONS", value);
        check_capture_log(c, value - evictions_at_cut[c], what);
      end

      // replays from memory as the start walk left it, with no line held
      tag_differences = 0;
      for (int run = 0; run < 3; run++) begin
        string part;
        part = $sformatf("%s, replay under timing seed %0d", what, run);
        timing_seed(run, gap_permille, gap_most);
        wait_start_idle(20000, part);
        if (edg_mem_restore(cycle_now) == 0) tb_error($sformatf("%s: the capture changed no line", part));
        edg_host_agent::line_value = values_at_cut;
        set_lengths(lengths);
        clear_irqs();
        replay_start();
        for (int h = 0; h < env.hosts; h++) begin
          request_t requests[$];
          env.agent[h].fills.delete();
          requests_of(h, requests);
          env.agent[h].record_stream(cycle_now);
          env.agent[h].reissue(requests, gap_permille, gap_most, env.agent[h].rsp_credit_permille,
                               env.agent[h].rsp_credit_target);
        end
        wait_streams(200000, part);
        wait_replay_end(200000, value);
        stop_recording();
        axi_logging = 1'b0;
        expect_replay_status(0, 0, 1, 0, part);
        expect_irq(rh("EDG_IRQ_REPLAY_DONE") | rh("EDG_IRQ_REPLAY_DIVERGED"), rh(
                   "EDG_IRQ_REPLAY_DONE"), part);
        check_sequences(part);
        for (int h = 0; h < env.hosts; h++) check_responses(h, 0, part);
        if (lines_held() != 0) begin
          tb_error($sformatf("%s: the hosts hold %0d lines after the replayed stream", part,
                             lines_held()));
          give_back_all(part);
        end
      end
      $display("%s: %0d records replayed three times, %0d requests with another tag than in the capture",
               what, total, tag_differences);
      env.quiet_settings();
      for (int h = 0; h < env.hosts; h++) env.agent[h].store_on_fill = 1'b0;
      end_coherent(what);
    endtask

    // lines of one filter set on a channel
    function void set_lines_of(int channel, int count, output longint lines[$]);
      int base;
      base = random_below(env.filter_sets);
      lines.delete();
      for (int i = 0; i < count; i++)
      lines.push_back(shared_line(channel, ((base + i * env.filter_sets) << env.channel_bits) & 'hFFFFFF));
    endfunction

    // a miss by RDS into a full set; the victim is the line that the model's filter empties, and
    // only its holders get a snoop
    task miss_victim(int host, longint miss, longint lines[$], string what);
      int     holders[$];
      int     earlier[$];
      int     victims;
      foreach (lines[i]) begin
        holders.push_back(edg_model_filter_holders(env.pool_line(host_first, lines[i])));
        for (int h = 0; h < 8; h++) earlier.push_back(h < env.hosts ? snoops_for(h, lines[i]) : 0);
      end
      step(host, OP_RDS, miss, what);
      env.cycles(300);
      victims = 0;
      foreach (lines[i]) begin
        bit victim;
        victim = holders[i] != 0 &&
            edg_model_filter_holders(env.pool_line(host_first, lines[i])) == 0;
        if (victim) begin
          victims++;
          $display("%s: the victim is line %0d of the set, held by hosts 0x%02x", what, i, holders[i]);
        end
        for (int h = 0; h < env.hosts; h++)
        if (victim && ((holders[i] >> h) & 1) != 0)
          expect_snoop(h, lines[i], RSP_SNP_INV, earlier[8*i+h], {what, ", victim"});
        else expect_no_snoop(h, lines[i], earlier[8*i+h], {what, ", line kept"});
      end
      if (victims != 1)
        tb_error($sformatf("%s: the model's filter made %0d victims of the miss, expected 1", what,
                           victims));
      check_holders(what);
    endtask

    // a line placed in a free way other than the pointer's leaves the pointer where it was
    task filter_pointer();
      string  what;
      int     ways;
      longint lines[$];
      coherent_bring_up(1'b1);
      what = "coherent_filter_pointer";
      ways = env.filter_ways;
      for (int c = 0; c < env.channels; c++) begin
        set_lines_of(c, ways + 3, lines);

        // ways filled in order, then a miss moves the pointer past way 0
        for (int i = 0; i < ways; i++) step(host_first, OP_RDS, lines[i], what);
        check_holders({what, ", set filled"});
        miss_victim(host_second, lines[ways], lines, {what, ", first miss"});

        // way 2 freed and taken again by a new line while the pointer names way 1
        step(host_first, OP_EVC, lines[2], {what, ", way freed"});
        step(host_second, OP_RDS, lines[ways+1], {what, ", free way below the pointer"});
        check_holders({what, ", free way taken"});
        miss_victim(host_first, lines[ways+2], lines, {what, ", miss after the free way"});
        give_back_all(what);
      end
      end_coherent(what);
    endtask

    // every victim slot of a channel taken by owned victims whose write-backs' B are held
    task victims_full();
      string  what;
      int     ways;
      int     slots;
      int     reserve;
      int     channel;
      int     next;
      int     answered;
      longint start;
      longint lines[$];
      coherent_bring_up(1'b1);
      what = "coherent_victims_full";
      ways = env.filter_ways;
      slots = 2 * env.hosts;
      channel = random_below(env.channels);
      env.read(EVICT_RESERVE_REG, reserve);
      if (reserve == 0) reserve = 1;
      set_lines_of(channel, ways + slots + 1, lines);

      // every way owned by the first host, each line held at memory once it has been read
      for (int i = 0; i < ways; i++) begin
        step(host_first, OP_RDO, lines[i], what);
        env.agent[host_first].silent_store(lines[i]);
        edg_mem_hold_line(channel, env.pool_line(host_first, lines[i]));
      end

      // two misses of every host, each making an owned victim that keeps its slot
      next = ways;
      for (int h = 0; h < env.hosts; h++)
      for (int k = 0; k < 2; k++) begin
        step(h, OP_RDO, lines[next], $sformatf("%s, miss %0d of host %0d", what, k, h));
        env.agent[h].silent_store(lines[next]);
        edg_mem_hold_line(channel, env.pool_line(h, lines[next]));
        next++;
      end

      // the write-backs reach memory, and a further miss of a host without a free slot waits
      start = cycle_now;
      while (edg_mem_held_ready(channel, cycle_now) < (reserve < slots ? reserve : slots)) begin
        @(posedge env.ctrl.clk);
        if (cycle_now - start > 4000) begin
          tb_error($sformatf("%s: %0d held write-backs at memory after 4000 cycles, expected %0d",
                             what, edg_mem_held_ready(channel, cycle_now),
                             reserve < slots ? reserve : slots));
          break;
        end
      end
      begin
        int victims;
        filter_counter(channel, "EDG_FREG_VICTIMS", victims);
        $display("%s: channel %0d, %0d victims, %0d write-backs held at memory", what, channel,
                 victims, edg_mem_held_ready(channel, cycle_now));
      end
      answered = env.agent[host_first].answered;
      env.agent[host_first].push(OP_RDO, lines[next]);
      env.cycles(600);
      if (env.agent[host_first].answered != answered)
        tb_error($sformatf("%s: an RDO of host %0d was answered while its victim slots were taken",
                           what, host_first));

      // once the B arrive every eviction completes and the waiting miss is served
      edg_mem_release_held(channel, cycle_now + 1);
      env.wait_idle(host_first, 6000);
      if (env.agent[host_first].answered != answered + 1)
        tb_error($sformatf("%s: the waiting RDO was not answered after the release", what));
      check_holders(what);
      give_back_all(what);
      end_coherent(what);
    endtask

    // a later RD of the line by the first host, with every copy given back, reads poison
    task expect_poisoned(longint line, string what);
      give_back_all(what);
      step(host_first, 0, line, what);
      if (env.agent[host_first].last_opcode != hdr("EDG_RSP_DATA") ||
          env.agent[host_first].last_poison != 1)
        tb_error($sformatf("%s: a later RD of line 0x%09x got opcode %0d poison %0d, expected poisoned DATA",
                           what, line, env.agent[host_first].last_opcode,
                           env.agent[host_first].last_poison));
    endtask

    // write-backs whose B carries SLVERR or DECERR, for a commit of another host and for an eviction
    task failed_writeback();
      string what;
      int    ops  [4] = '{0, OP_RDS, OP_RDO, 2};
      coherent_bring_up(1'b1);
      what = "coherent_failed_writeback";
      for (int c = 0; c < env.channels; c++)
      for (int round = 0; round < 8; round++) begin
        string  part;
        longint line;
        longint pool;
        int     op;
        int     resp;
        int     code;
        int     earlier;
        int     answered;
        op   = ops[round % 4];
        resp = round < 4 ? hdr("EDG_AXI_RESP_SLVERR") : hdr("EDG_AXI_RESP_DECERR");
        code = round < 4 ? hdr("EDG_ERR_SLVERR") : hdr("EDG_ERR_DECERR");
        part = $sformatf("%s, channel %0d opcode %0d BRESP %0d", what, c, op, resp);
        line = shared_line(c);
        pool = env.pool_line(host_second, line);

        // the second host owns a modified line, and the first host's commit writes it back
        step(host_second, OP_RDO, line, part);
        env.agent[host_second].silent_store(line);
        edg_mem_fault(c, (pool >> env.channel_bits) << 6, 1, resp, 0, FAULT_DATA_KEEP);
        earlier  = snoops_for(host_second, line);
        answered = env.agent[host_first].answered;
        if (op == 2) env.agent[host_first].push(op, line, {edg_rand32(stream), edg_rand32(stream)});
        else env.agent[host_first].push(op, line);
        env.wait_idle(host_first, 6000);
        expect_snoop(host_second, line, op == 0 || op == OP_RDS ? RSP_SNP_DATA : RSP_SNP_INV, earlier,
                     part);
        if (env.agent[host_first].answered != answered + 1)
          tb_error($sformatf("%s: the commit was not answered", part));
        else if (env.agent[host_first].last_opcode != hdr("EDG_RSP_ERR") ||
                 env.agent[host_first].last_error != code)
          tb_error($sformatf("%s: answered opcode %0d error %0d, expected ERR %0d", part,
                             env.agent[host_first].last_opcode, env.agent[host_first].last_error,
                             code));
        if (edg_mem_faults_pending() != 0)
          tb_error($sformatf("%s: the write-back never reached memory", part));

        // the state after is the table's whatever memory answered
        expect_state(host_first, line, op == OP_RDS ? LINE_HOLDER : op == OP_RDO ?
                     LINE_OWNER_INVALID : LINE_NONE, part);
        expect_state(host_second, line, op == 0 || op == OP_RDS ? LINE_HOLDER : LINE_NONE, part);
        check_holders(part);
        expect_poisoned(line, part);
      end

      // an eviction of an owned victim whose write-back fails
      for (int c = 0; c < env.channels; c++) begin
        string  part;
        longint lines[$];
        longint pool;
        int     earlier;
        part = $sformatf("%s, channel %0d eviction", what, c);
        set_lines_of(c, env.filter_ways + 1, lines);
        for (int i = 0; i < env.filter_ways; i++) begin
          step(host_second, OP_RDO, lines[i], part);
          env.agent[host_second].silent_store(lines[i]);
        end
        pool = env.pool_line(host_second, lines[0]);
        edg_mem_fault(c, (pool >> env.channel_bits) << 6, 1, c % 2 == 0 ? hdr("EDG_AXI_RESP_SLVERR") :
                      hdr("EDG_AXI_RESP_DECERR"), 0, FAULT_DATA_KEEP);
        miss_victim(host_first, lines[env.filter_ways], lines, part);
        if (env.agent[host_first].last_opcode != hdr("EDG_RSP_DATA"))
          tb_error($sformatf("%s: the miss answered opcode %0d, expected DATA", part,
                             env.agent[host_first].last_opcode));
        if (edg_mem_faults_pending() != 0)
          tb_error($sformatf("%s: the victim's write-back never reached memory", part));
        expect_poisoned(lines[0], part);
      end
      end_coherent(what);
    endtask

    bit feeding_on;

    // RDS of the host's hot lines in turn, kept four deep; the hosts start evenly apart, on the
    // same channel, because reads of one line wait for each other at memory
    task feed_rds(int host);
      int next;
      next = host * env.agent[host].hot_lines.size() / env.hosts;
      next = next - next % env.channels;
      while (feeding_on) begin
        if (env.agent[host].queue.size() < 4) begin
          env.agent[host].push(OP_RDS, env.agent[host].hot_lines[next]);
          next = (next + 1) % env.agent[host].hot_lines.size();
        end
        @(posedge env.ctrl.clk);
      end
    endtask

    task start_feeding();
      feeding_on = 1'b1;
      for (int h = 0; h < env.hosts; h++) begin
        automatic int host = h;
        if (env.agent[h].hot_lines.size() == 0) continue;
        fork
          feed_rds(host);
        join_none
      end
    endtask

    task stop_feeding();
      feeding_on = 1'b0;
      env.cycles(2);
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h);
      for (int h = 0; h < env.hosts; h++) env.agent[h].hot_lines.delete();
    endtask

    // figures for the documents: hit throughput, ownership transfer latency, full-filter miss rate
    task figures();
      string what;
      int    window;
      coherent_bring_up(1'b0);
      what = "coherent_figures";
      window = 4000;

      // RDS hits of every host on lines that all hosts share, 64 lines a channel, short memory
      // latency so that the tracker entries cover a line per cycle
      begin
        longint from_hits [4];
        longint from_reads[4];
        longint from_cycle[4];
        real    lowest;
        edg_mem_config(20, 0, 0, 0);

        // the channels take turns in each host's stream, so its read credits never gather in one
        // channel's queue while the other channels run dry
        for (int i = 0; i < 64; i++)
          for (int c = 0; c < env.channels; c++) begin
            longint line;
            line = shared_line(c, ((200 + i) << env.channel_bits) & 'hFFFFFF);
            for (int h = 0; h < env.hosts; h++) begin
              env.agent[h].push(OP_RDS, line);
              env.agent[h].hot_lines.push_back(line);
            end
          end
        for (int h = 0; h < env.hosts; h++) env.wait_idle(h);
        start_feeding();
        env.cycles(1000);
        for (int c = 0; c < env.channels; c++) begin
          int value;
          filter_counter(c, "EDG_FREG_HITS", value);
          from_hits[c]  = value;
          from_cycle[c] = cycle_now;
          from_reads[c] = edg_mem_count(c, COUNT_READS);
        end
        env.cycles(window);
        lowest = 2.0;

        // each channel over the cycles between its own two reads
        for (int c = 0; c < env.channels; c++) begin
          int  value;
          real rate;
          filter_counter(c, "EDG_FREG_HITS", value);
          rate = real'(longint'(value) - from_hits[c]) / real'(cycle_now - from_cycle[c]);
          $display("FIGURE coherent_hit_rate channel %0d %0.3f lines per cycle, %0d reads at memory",
                   c, rate, edg_mem_count(c, COUNT_READS) - from_reads[c]);
          if (rate < lowest) lowest = rate;
          if (rate > 1.0 + 8.0 / real'(window))
            tb_error($sformatf("%s: channel %0d committed %0.3f hits per cycle", what, c, rate));
        end
        $display("FIGURE coherent_hit_rate %0.3f lines per cycle per channel, lowest channel, %0d hosts",
                 lowest, env.hosts);
        if (lowest < 0.9)
          tb_error($sformatf(
                   "%s: RDS hits on shared lines reach %0.3f lines per cycle on some channel, below 0.9",
                   what, lowest));
        stop_feeding();
        give_back_all(what);
      end

      // RDO of a line that another host owns and answers at once: latency from the port to the DATA
      begin
        longint line;
        int     latency;
        int     expected;
        int     answer_time;
        int     read_cycles;
        int     write_cycles;
        int     least;
        int     most;
        edg_mem_config(40, 0, 0, 0);
        least = 1 << 30;
        most  = 0;
        env.agent[host_first].answer_delay_most = 0;
        for (int c = 0; c < env.channels; c++)
          for (int round = 0; round < 4; round++) begin
            line = shared_line(c);
            step(host_first, OP_RDO, line, what);
            env.agent[host_first].silent_store(line);
            env.agent[host_first].start_measure();
            step(host_second, OP_RDO, line, {what, ", ownership transfer"});
            env.agent[host_first].measure = 1'b0;
            latency      = int'(env.agent[host_second].last_response_cycle -
                                env.agent[host_second].last_request_cycle);
            answer_time  = env.agent[host_first].answer_time_most;
            read_cycles  = edg_mem_last_read_cycles(c);
            write_cycles = edg_mem_last_write_cycles(c);

            // to pick, to the snoop, the answer, to AW, the write-back, to AR, the read, to the port
            expected = 6 + 9 + answer_time + 7 + write_cycles + 6 + read_cycles + 7;
            if (latency - read_cycles - write_cycles < least) least = latency - read_cycles - write_cycles;
            if (latency - read_cycles - write_cycles > most) most = latency - read_cycles - write_cycles;
            if (env.agent[host_first].answer_times != 1 || latency != expected)
              tb_error($sformatf(
                       "%s: RDO of an owned line took %0d cycles with an answer after %0d, a write-back of %0d and a read of %0d at memory, the latency table gives %0d",
                       what, latency, answer_time, write_cycles, read_cycles, expected));
            step(host_second, OP_WB, line, what);
          end
        env.agent[host_first].answer_delay_most = 0;
        $display(
            "FIGURE coherent_ownership_transfer %0d to %0d cycles from RDO to DATA besides the memory's write and read, answer in the next cycle",
            least, most);
      end

      // every host misses into full sets of channel 0 with RDS, its victims shared by itself
      begin
        int     value;
        int     reserve;
        longint victims_from;
        longint hits_from;
        longint evictions_from;
        longint grants_from;
        longint from_cycle;
        longint victims;
        longint answer_sum;
        longint answers;
        real    life;
        real    rate;
        real    bound;
        edg_mem_config(100, 0, 0, 0);
        env.read(EVICT_RESERVE_REG, reserve);
        reserve = reserve & 'h1FF;
        if (reserve == 0) reserve = 1;
        for (int h = 0; h < env.hosts; h++) begin
          env.agent[h].answer_delay_most = 38;
          for (int k = 0; k < env.filter_ways; k++)
            for (int set = 0; set < 16; set++) begin
              longint line;
              line = env.line_on(h, SHARED_INDEX,
                                 ((100 + set + (h * 64 + k + 1) * env.filter_sets) << env.channel_bits) & 'hFFFFFF,
                                 0);
              env.agent[h].coherent_lines.push_back(line);
              env.agent[h].hot_lines.push_back(line);
            end
        end
        start_feeding();
        env.cycles(2000);
        for (int h = 0; h < env.hosts; h++) env.agent[h].start_measure();
        filter_counter(0, "EDG_FREG_VICTIMS", value);
        victims_from = value;
        filter_counter(0, "EDG_FREG_HITS", value);
        hits_from = value;
        filter_counter(0, "EDG_FREG_EVICTIONS", value);
        evictions_from = value;
        env.read(env.creg(0, "EDG_CREG_GRANTS"), value);
        grants_from = value;
        from_cycle = cycle_now;
        env.cycles(window);
        filter_counter(0, "EDG_FREG_VICTIMS", value);
        victims = longint'(value) - victims_from;
        rate = real'(victims) / real'(cycle_now - from_cycle);
        filter_counter(0, "EDG_FREG_HITS", value);
        hits_from = longint'(value) - hits_from;
        filter_counter(0, "EDG_FREG_EVICTIONS", value);
        evictions_from = longint'(value) - evictions_from;
        env.read(env.creg(0, "EDG_CREG_GRANTS"), value);
        grants_from = longint'(value) - grants_from;

        // hits and evictions share the channel's one grant per cycle with the misses
        $display(
            "%s: channel 0 granted %0.3f host requests and %0.3f evictions per cycle, %0.3f hits per cycle",
            what, real'(grants_from) / real'(cycle_now - from_cycle),
            real'(evictions_from) / real'(cycle_now - from_cycle),
            real'(hits_from) / real'(cycle_now - from_cycle));
        answer_sum = 0;
        answers = 0;
        for (int h = 0; h < env.hosts; h++) begin
          env.agent[h].measure = 1'b0;
          answer_sum += env.agent[h].answer_time_sum;
          answers += env.agent[h].answer_times;
        end
        // no victim is owned, so the owner slots set no limit
        life = answers == 0 ? 0.0 : real'(answer_sum) / real'(answers) + 13.0;
        bound = answers == 0 ? 0.0 : real'(reserve) / life;
        if (answers != 0 && real'(2 * env.hosts) / (life + 5.0) < bound)
          bound = real'(2 * env.hosts) / (life + 5.0);
        if (bound > 0.5) bound = 0.5;
        $display(
            "FIGURE coherent_full_filter_miss_rate %0.3f misses per cycle on one channel, %0d hosts, H %0.1f cycles, EVICT_RESERVE %0d, bound %0.3f",
            rate, env.hosts, life - 13.0, reserve, bound);
        if (answers == 0) tb_error($sformatf("%s: no snoop answered while the filter was full", what));
        if (rate > bound + 2.0 * real'(2 * env.hosts) / real'(window))
          tb_error($sformatf("%s: %0.3f misses into full sets per cycle, above min(EVICT_RESERVE / T, 2 x hosts / (T + 5), 1/2) = %0.3f",
                             what, rate, bound));

        // the rule gives the rate, which each miss and its eviction commit reach when the grants allow
        if (rate < 0.8 * bound)
          tb_error($sformatf("%s: %0.3f misses into full sets per cycle, the rule gives about %0.3f",
                             what, rate, bound));
        stop_feeding();
        for (int h = 0; h < env.hosts; h++) env.agent[h].answer_delay_most = 6;
      end
      env.quiet_settings();
      end_coherent(what);
    endtask
  endclass

endpackage
