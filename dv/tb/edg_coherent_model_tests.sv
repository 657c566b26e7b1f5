package edg_coherent_model_tests_pkg;
  import edg_tb_pkg::*;
  import edg_env_pkg::*;
  import edg_trace_tests_pkg::*;
  import edg_coherent_extent_tests_pkg::*;
  import edg_coherent_error_tests_pkg::*;
  import edg_coherent_tests_pkg::*;

  localparam int MODEL_INDEX = 80;
  localparam int MODEL_POOL = 400;

  typedef struct {
    longint cycle;
    int     opcode;
  } port_response_t;

  class edg_coherent_model_tests extends edg_coherent_tests;
    int     a;
    int     b;
    int     c;
    int     channel;
    int     next_set;
    port_response_t port_responses[8][$];
    bit             watching_data;

    function new(edg_env env);
      super.new(env);
    endfunction

    virtual task run(string name);
      case (name)
        "coherent_co1":  writeback_answers_once();
        "coherent_co2":  snoop_behind_response(4, name);
        "coherent_co3":  snoop_behind_response(0, name);
        "coherent_co4":  owner_slots_in_order();
        "coherent_co5":  answer_from_writeback();
        "coherent_co6":  write_drops_owner_line();
        "coherent_co7":  stale_writeback();
        "coherent_co8":  fatal_never_owner();
        "coherent_co9":  poison_beside_writeback();
        "coherent_co10": poison_never_received();
        "coherent_co11": walk_after_queue();
        default:         super.run(name);
      endcase
    endtask

    // every host maps one coherent extent, nothing runs beside the test
    task model_bring_up(int stream_number, bit in_order, bit with_trace = 1'b0);
      stream = stream_number;
      env.quiet_settings();
      env.bring_up();
      if (with_trace) begin
        set_trace_base(TRACE_EXTENT);
        capture_defaults();
      end
      watch_ports();
      watch_data();
      map_coherent((1 << env.hosts) - 1, MODEL_INDEX, MODEL_POOL);
      ordered = in_order;
      edg_coherent_tests_pkg::edg_model_coherent_ordered(int'(in_order));
      a = 0;
      b = env.hosts - 1;
      c = env.hosts > 2 ? 1 : b;
      channel = random_below(env.channels);
      next_set = random_below(env.filter_sets);
    endtask

    // responses other than snoops at every port, in the cycle they are at the port
    task watch_data();
      if (watching_data) return;
      watching_data = 1'b1;
      for (int h = 0; h < env.hosts; h++) begin
        automatic int host = h;
        fork
          forever begin
            @(posedge env.ctrl.clk);
            if (env.agent[host].vif.rsp_valid === 1'b1 && env.agent[host].vif.active === 1'b1 &&
                int'(env.agent[host].vif.rsp_opcode) != RESPONSE_SNP_INV &&
                int'(env.agent[host].vif.rsp_opcode) != RESPONSE_SNP_DATA) begin
              port_response_t response;
              response.cycle  = cycle_now;
              response.opcode = int'(env.agent[host].vif.rsp_opcode);
              port_responses[host].push_back(response);
            end
          end
        join_none
      end
    endtask

    // cycle of the first response of the kind at the port after a cycle, -1 when none yet
    function longint first_response(int host, int opcode, longint after);
      for (int i = 0; i < port_responses[host].size(); i++)
      if (port_responses[host][i].opcode == opcode && port_responses[host][i].cycle > after)
        return port_responses[host][i].cycle;
      return -1;
    endfunction

    function int responses_between(int host, int opcode, longint after, longint ending);
      int count;
      count = 0;
      for (int i = 0; i < port_responses[host].size(); i++)
      if (port_responses[host][i].opcode == opcode && port_responses[host][i].cycle > after &&
          port_responses[host][i].cycle < ending)
        count++;
      return count;
    endfunction

    task lookups_now(output int value);
      filter_counter(channel, "EDG_FREG_LOOKUPS", value);
    endtask

    // a counter of the channel against its value before a step
    function void expect_rise(string counter, int earlier_value, int value, int expected,
                              string what);
      if (value - earlier_value != expected)
        tb_error($sformatf(
                 "%s: %s of channel %0d rose by %0d, expected %0d",
                 what,
                 counter,
                 channel,
                 value - earlier_value,
                 expected
                 ));
    endfunction

    // commits on the channel since a count, which places a request before or after a step
    task expect_lookups(int earlier_value, int expected, string what);
      int value;
      lookups_now(value);
      expect_rise("LOOKUPS", earlier_value, value, expected, what);
    endtask

    function longint reads_done();
      return edg_mem_count(channel, COUNT_READS);
    endfunction

    function longint answer_cycle(int host, snoop_seen_t snoop);
      longint cycle;
      if (snoop.opcode < 0 || !answer_seen(host, snoop.snoop_id, snoop.cycle, cycle)) return -1;
      return cycle;
    endfunction

    // a line of the coherent extent in a set of its own, followed by every cache
    function longint fresh_line(int set_number = -1, int tag = -1);
      longint line;
      if (set_number < 0) begin
        set_number = next_set;
        next_set   = (next_set + 1) % env.filter_sets;
      end
      if (tag < 0) tag = 1 + random_below(200);
      line = set_line(a, MODEL_INDEX, set_number, tag, channel);
      follow(line);
      touched_lines.push_back(line);
      return line;
    endfunction

    // memory of the line set to known data by a plain write of the third host
    task seed_line(longint line, output bit [511:0] data);
      data = env.agent[c].new_data();
      expect_response(c, OP_WR, line, data, RESPONSE_CMP, "seed write");
    endtask

    function longint private_line(int host);
      return env.line_on(host, INDEX_PRIVATE_A, env.random_offset(), channel);
    endfunction

    // The host gives no more response credits, and the ones the pool holds are spent on reads of
    // its private extent, so every later response and snoop waits in the pool.
    task withhold_credits(int host);
      env.agent[host].rsp_credit_target = 0;
      while (env.agent[host].pool_rsp_credits > 0) begin
        int count;
        count = env.agent[host].pool_rsp_credits < 32 ? env.agent[host].pool_rsp_credits : 32;
        for (int i = 0; i < count; i++) env.agent[host].push(OP_RD, private_line(host));
        env.wait_idle(host);
      end
    endtask

    task give_credits(int host);
      env.agent[host].rsp_credit_target = 128;
    endtask

    // a max depth of 0 keeps the host's heads in its queues, answers still pass
    task hold_heads(int host, bit on);
      env.write(env.hreg(host, "EDG_HREG_MAX_DEPTH"), on ? 0 : hdr("EDG_HOST_MAX_DEPTH_RESET"));
      env.commit();
      env.cycles(6);
    endtask

    task writes_now(output int value);
      env.read(env.creg(channel, "EDG_CREG_WRITES"), value);
    endtask

    task poisoned_now(output int value);
      filter_counter(channel, "EDG_FREG_POISONED_LINES", value);
    endtask

    // W beats on the channel against the outcome table
    task expect_writes(int earlier_value, int expected, string what);
      int value;
      writes_now(value);
      expect_rise("WRITES", earlier_value, value, expected, what);
    endtask

    task expect_poisoned(int earlier_value, int expected, string what);
      int value;
      poisoned_now(value);
      expect_rise("POISONED_LINES", earlier_value, value, expected, what);
    endtask

    task expect_alive(int host, string what);
      int fatal;
      int cause;
      int active;
      int outstanding;
      host_status(host, fatal, cause, active, outstanding);
      if (fatal != 0 || active != 1)
        tb_error(
            $sformatf(
            "%s: host %0d fatal %0d with cause %0d, active %0d", what, host, fatal, cause, active));
    endtask

    // the next snoop of the line at the host, of the given kind, and the kind of its answer
    task expect_answered_snoop(int host, longint line, int from, int opcode, int answer,
                               string what, output snoop_seen_t snoop);
      longint answered_at;
      longint start;
      wait_snoop(host, line, snoop, from, 4000, what);
      if (snoop.opcode < 0) return;
      if (snoop.opcode != opcode)
        tb_error($sformatf(
                 "%s: host %0d got snoop opcode %0d for line 0x%09x, expected %0d",
                 what,
                 host,
                 snoop.opcode,
                 line,
                 opcode
                 ));
      start = cycle_now;
      while (!answer_seen(
          host, snoop.snoop_id, snoop.cycle, answered_at
      ) && cycle_now - start < 4000)
        env.cycles(1);
      if (answer_opcode(host, snoop.snoop_id, snoop.cycle) != answer)
        tb_error($sformatf(
                 "%s: host %0d answered snoop 0x%03x with opcode %0d, the host-view table gives %0d",
                 what,
                 host,
                 snoop.snoop_id,
                 answer_opcode(
                     host, snoop.snoop_id, snoop.cycle
                 ),
                 answer
                 ));
    endtask

    task expect_line_data(int host, bit [511:0] expected, bit poison, string what);
      if (env.agent[host].last_opcode != RESPONSE_DATA || env.agent[host].last_data != expected ||
          env.agent[host].last_poison != int'(poison))
        tb_error($sformatf(
                 "%s: host %0d got opcode %0d word0 0x%08x poison %0d, expected DATA word0 0x%08x poison %0d",
                 what,
                 host,
                 env.agent[host].last_opcode,
                 env.agent[host].last_data[31:0],
                 env.agent[host].last_poison,
                 expected[31:0],
                 poison
                 ));
    endtask

    task give_back(longint line, string what);
      for (int h = 0; h < env.hosts; h++) begin
        int state;
        if (!env.agent[h].active) continue;
        state = env.agent[h].line_state(line);
        if (state == LINE_HOLDER) step(h, OP_EVC, line, what);
        else if (state != LINE_NONE) step(h, OP_WB, line, what);
      end
    endtask

    task model_end(string what, bit counters = 1'b1);
      env.drain();
      env.cycles(400);
      check_holders(what);
      if (counters) check_filter(what);
      if (ordered && edg_model_expected_snoops() != 0)
        tb_error($sformatf(
                 "%s: %0d snoops that the commit order needs never came",
                 what,
                 edg_model_expected_snoops()
                 ));
      env.finish(what);
    endtask

    // A's RDO of X, then B's RDS of X, whose SNP_DATA waits in the pool while A stores and sends
    // WB. With hold set, A's WB stays in its queue, so later commits of X come before it.
    task answered_from_writeback(longint line, bit hold, string what, output bit [511:0] stored,
                                 output int writes_before, output longint sent_at,
                                 output longint answered_at);
      snoop_seen_t snoop;
      int          from;
      int          lookups_before;
      step(a, OP_RDO, line, {what, ", RDO"});
      withhold_credits(a);
      if (hold) hold_heads(a, 1'b1);
      writes_now(writes_before);
      lookups_now(lookups_before);
      from = env.agent[a].snoops_seen.size();
      env.agent[b].push(OP_RDS, line);
      wait_sent(b, what);
      env.cycles(20);
      if (env.agent[a].snoops_seen.size() != from)
        tb_error($sformatf("%s: a snoop reached host %0d without a response credit", what, a));
      expect_lookups(lookups_before, 1, {what, ", B's RDS committed before A's WB is sent"});

      // store, then give the line back ahead of the snoop
      env.agent[a].silent_store(line);
      stored = env.agent[a].cache_get(line).data;
      env.agent[a].push(OP_WB, line);
      wait_sent(a, what);
      sent_at = cycle_now;
      env.cycles(hold ? 40 : 10);
      give_credits(a);
      expect_answered_snoop(a, line, from, RSP_SNP_DATA, OP_SNP_DATA_ACK, {what, ", RDS"}, snoop);
      answered_at = answer_cycle(a, snoop);
      if (snoop.opcode >= 0 && snoop.cycle <= sent_at)
        tb_error($sformatf(
                 "%s: SNP_DATA at host %0d in cycle %0d, before its WB left in cycle %0d",
                 what,
                 a,
                 snoop.cycle,
                 sent_at
                 ));
      if (first_response(a, RESPONSE_CMP, sent_at) >= 0)
        tb_error($sformatf("%s: A's WB was answered before its line answered SNP_DATA", what));
      $display("%s: WB left host %0d in cycle %0d, SNP_DATA in cycle %0d answered in cycle %0d",
               what, a, sent_at, snoop.cycle, answered_at);
      env.wait_idle(b);
      expect_line_data(b, stored, 1'b0, {what, ", RDS of the line in A's WB"});
      expect_alive(a, what);
    endtask

    // CO-5: the owner's answer comes from its WB in flight
    task answer_from_writeback();
      string          what;
      longint         line;
      bit     [511:0] stored;
      bit     [511:0] seeded;
      int             writes_before;
      longint         sent_at;
      longint         answered_at;
      longint         completed_at;
      what = "coherent_co5";
      model_bring_up(151, 1'b1);
      for (int round = 0; round < 2; round++) begin
        line = fresh_line();
        seed_line(line, seeded);
        answered_from_writeback(line, 1'b0, what, stored, writes_before, sent_at, answered_at);
        env.wait_idle(a);
        if (env.agent[a].last_opcode != RESPONSE_CMP)
          tb_error($sformatf("%s: A's WB answered opcode %0d", what, env.agent[a].last_opcode));
        completed_at = first_response(a, RESPONSE_CMP, sent_at);
        if (completed_at >= 0 && completed_at <= answered_at)
          tb_error($sformatf(
                   "%s: A's WB got its CMP in cycle %0d, before its answer in cycle %0d",
                   what,
                   completed_at,
                   answered_at
                   ));
        expect_writes(writes_before, 1, {what, ", write-back of the answer, WB without a write"});
        expect_state(a, line, LINE_NONE, what);
        expect_state(b, line, LINE_HOLDER, what);
        expect_read(c, OP_RD, line, stored, {what, ", read after the WB"});
        give_back(line, what);
      end
      model_end(what);
    endtask

    // CO-1: a WB in flight answers one snoop with data, the next one without
    task writeback_answers_once();
      string               what;
      longint              line;
      longint              fillers       [$];
      longint              miss;
      bit          [511:0] stored;
      bit          [511:0] seeded;
      int                  writes_before;
      int                  set_number;
      int                  from_a;
      int                  from_b;
      snoop_seen_t         snoop;
      longint              sent_at;
      longint              answered_at;
      longint              second_answer;
      what = "coherent_co1";
      model_bring_up(141, 1'b0);
      for (int variant = 0; variant < 2; variant++) begin
        string part;
        part = variant == 0 ? {what, " with B's RDO"} : {what, " with an eviction"};
        set_number = next_set;
        next_set = (next_set + 1) % env.filter_sets;
        line = fresh_line(set_number, 1);
        seed_line(line, seeded);
        answered_from_writeback(line, 1'b1, part, stored, writes_before, sent_at, answered_at);
        if (variant == 0) begin
          // B's RDO commits ahead of A's held WB and snoops A, now a holder
          from_a = env.agent[a].snoops_seen.size();
          env.agent[b].push(OP_RDO, line);
          expect_answered_snoop(a, line, from_a, RSP_SNP_INV, OP_SNP_ACK, {part, ", RDO"}, snoop);
          second_answer = answer_cycle(a, snoop);
          env.wait_idle(b);
          expect_line_data(b, stored, 1'b0, {part, ", RDO"});
          expect_state(b, line, LINE_OWNER, part);
        end else begin
          // the set fills behind the line, then a miss takes it as the victim
          for (int w = 1; w < env.filter_ways; w++) begin
            fillers.push_back(fresh_line(set_number, 1 + w));
            step(c, OP_RDS, fillers[$], {part, ", filler"});
          end
          miss   = fresh_line(set_number, env.filter_ways + 1);
          from_a = env.agent[a].snoops_seen.size();
          from_b = env.agent[b].snoops_seen.size();
          env.agent[c].push(OP_RDS, miss);
          expect_answered_snoop(a, line, from_a, RSP_SNP_INV, OP_SNP_ACK, {part, ", eviction"},
                                snoop);
          second_answer = answer_cycle(a, snoop);
          expect_answered_snoop(b, line, from_b, RSP_SNP_INV, OP_SNP_ACK, {part, ", eviction"},
                                snoop);
          env.wait_idle(c);
          expect_state(b, line, LINE_NONE, part);
        end
        expect_alive(a, part);
        expect_writes(writes_before, 1, {part, ", before A's WB commits"});
        if (first_response(a, RESPONSE_CMP, sent_at) >= 0 || env.agent[a].outstanding != 1)
          tb_error($sformatf(
                   "%s: A's WB was no longer in flight at the second snoop, %0d outstanding",
                   part,
                   env.agent[a].outstanding
                   ));
        $display("%s: second snoop answered in cycle %0d with A's WB still queued", part,
                 second_answer);
        hold_heads(a, 1'b0);
        env.wait_idle(a);
        if (env.agent[a].last_opcode != RESPONSE_CMP)
          tb_error($sformatf("%s: A's WB answered opcode %0d", part, env.agent[a].last_opcode));
        env.cycles(50);
        expect_writes(writes_before, 1, {part, ", A's WB after it"});
        expect_state(a, line, LINE_NONE, part);
        expect_alive(a, part);
        if (variant == 0) begin
          env.agent[b].silent_store(line);
          stored = env.agent[b].cache_get(line).data;
          step(b, OP_WB, line, {part, ", B's WB"});
        end
        expect_read(c, OP_RD, line, stored, {part, ", read at the end"});
        give_back(line, part);
        foreach (fillers[i]) give_back(fillers[i], part);
        if (variant == 1) give_back(miss, part);
      end
      model_end(what);
    endtask

    // CO-2 and CO-3: B's SNP_DATA to A leaves the port after A's own DATA of the line. With four
    // responses ahead, A's DATA cannot enter its staging FIFO, otherwise it waits in it.
    task snoop_behind_response(int ahead, string what);
      longint              line;
      bit          [511:0] seeded;
      int                  writes_before;
      int                  from;
      int                  lookups_before;
      longint              reads_before;
      longint              given_at;
      longint              rdo_data_at;
      int                  data_ahead;
      snoop_seen_t         snoop;
      model_bring_up(ahead == 0 ? 143 : 142, 1'b1);
      for (int round = 0; round < 2; round++) begin
        line = fresh_line();
        seed_line(line, seeded);
        withhold_credits(a);
        for (int i = 0; i < ahead; i++) env.agent[a].push(OP_RD, private_line(a));
        wait_sent(a, what);
        env.cycles(150);
        writes_now(writes_before);
        lookups_now(lookups_before);
        reads_before = reads_done();
        from = env.agent[a].snoops_seen.size();
        env.agent[a].push(OP_RDO, line);
        wait_sent(a, what);
        env.cycles(8);
        env.agent[b].push(OP_RDS, line);
        wait_sent(b, what);
        env.cycles(300);
        if (env.agent[a].snoops_seen.size() != from || env.agent[a].outstanding != ahead + 1 ||
            env.agent[b].outstanding != 1)
          tb_error($sformatf(
                   "%s: with no credit at A, %0d snoops reached A, %0d of A's and %0d of B's requests outstanding",
                   what,
                   env.agent[a].snoops_seen.size() - from,
                   env.agent[a].outstanding,
                   env.agent[b].outstanding
                   ));

        // Both commits are made and A's read has its R, so A's DATA and B's snoop both wait at A.
        // With a full staging FIFO ahead of it the DATA is outside staging, otherwise inside.
        expect_lookups(lookups_before, 2, {what, ", A's RDO and B's RDS before A has credits"});
        if (reads_done() - reads_before != 1)
          tb_error($sformatf(
                   "%s: %0d reads of channel %0d completed with A's DATA held, expected A's RDO only",
                   what,
                   reads_done() - reads_before,
                   channel
                   ));
        $display("%s: A's DATA and B's snoop held with %0d responses ahead in the staging FIFO",
                 what, ahead);
        given_at = cycle_now;
        give_credits(a);
        expect_answered_snoop(a, line, from, RSP_SNP_DATA, OP_SNP_DATA_ACK, what, snoop);
        env.wait_idle(a);
        env.wait_idle(b);
        expect_line_data(a, seeded, 1'b0, {what, ", A's RDO"});
        rdo_data_at = -1;
        for (int i = 0; i < port_responses[a].size(); i++)
        if (port_responses[a][i].opcode == RESPONSE_DATA && port_responses[a][i].cycle > given_at)
          rdo_data_at = port_responses[a][i].cycle;
        if (snoop.opcode >= 0 && (rdo_data_at < 0 || rdo_data_at >= snoop.cycle))
          tb_error($sformatf(
                   "%s: SNP_DATA at host %0d in cycle %0d, its DATA of the line in cycle %0d",
                   what,
                   a,
                   snoop.cycle,
                   rdo_data_at
                   ));
        data_ahead = responses_between(a, RESPONSE_DATA, given_at, snoop.cycle);
        if (snoop.opcode >= 0 && data_ahead != ahead + 1)
          tb_error($sformatf(
                   "%s: %0d DATA at host %0d before the snoop, expected the %0d held ahead and A's own",
                   what,
                   data_ahead,
                   a,
                   ahead
                   ));
        expect_line_data(b, seeded, 1'b0, {what, ", B's RDS"});
        expect_alive(a, what);
        expect_state(a, line, LINE_HOLDER, what);
        expect_state(b, line, LINE_HOLDER, what);
        expect_writes(writes_before, 1, {what, ", write-back of A's answer"});
        give_back(line, what);
      end
      model_end(what);
    endtask

    // CO-4: three SNP_DATA to one owner A, which owns Y and Z, while its own RDO of X waits. Live
    // and then capturing, X's read is held at memory. Last, while capturing, A holds back its
    // response credits with its staging FIFO full, so its DATA of X and every snoop wait in the
    // pool (DR28). B's RDS of X, Y and Z must complete in commit order in every round.
    task owner_slots_in_order();
      string               what;
      longint              lines      [3];
      bit          [511:0] expected   [3];
      snoop_seen_t         snoops     [3];
      longint              answers    [3];
      int                  from;
      longint              answered;
      int                  lookups_before;
      longint              given_at;
      longint              rdo_data_at;
      what = "coherent_co4";
      model_bring_up(144, 1'b1, 1'b1);
      for (int round = 0; round < 3; round++) begin
        string part;
        bit    capturing;
        bit    credits_held;
        part = round == 0 ? {what, " live"} : round == 1 ? {what, " capturing"} :
            {what, " capturing, credits held"};
        capturing = round > 0;
        credits_held = round == 2;
        foreach (lines[i]) lines[i] = fresh_line();
        seed_line(lines[0], expected[0]);
        if (capturing) begin
          capture_defaults();
          trace_arm(1'b1, part);
          env.cycles(40);
        end
        for (int i = 1; i < 3; i++) begin
          step(a, OP_RDO, lines[i], {part, ", RDO"});
          env.agent[a].silent_store(lines[i]);
          expected[i] = env.agent[a].cache_get(lines[i]).data;
        end

        // A's DATA of X held, at memory or behind four responses in its full staging FIFO
        if (credits_held) begin
          withhold_credits(a);
          for (int i = 0; i < 4; i++) env.agent[a].push(OP_RD, private_line(a));
          wait_sent(a, part);
          env.cycles(150);
        end else edg_mem_hold_line(channel, pool_of(a, lines[0]));
        from = env.agent[a].snoops_seen.size();
        lookups_now(lookups_before);
        env.agent[a].push(OP_RDO, lines[0]);
        wait_sent(a, part);
        env.cycles(8);

        // then B's three RDS in commit order
        answered = env.agent[b].answered;
        foreach (lines[i]) env.agent[b].push(OP_RDS, lines[i]);
        wait_sent(b, part);
        env.cycles(300);
        if (capturing && env.agent[b].answered != answered)
          tb_error($sformatf("%s: B was answered while its RDS of X waited under strict issue", part
                   ));
        if (round == 0) begin
          // X's commit holds one slot while it waits, so Y and Z share the other
          expect_lookups(lookups_before, 4, {part, ", all four commits made with X held"});
          if (snoops_for(a, lines[0]) != 0 || snoops_for(a, lines[1]) != 1 ||
              snoops_for(a, lines[2]) != 1)
            tb_error($sformatf(
                     "%s: with X held at memory A got %0d, %0d and %0d snoops of X, Y and Z, expected 0, 1 and 1",
                     part,
                     snoops_for(a, lines[0]),
                     snoops_for(a, lines[1]),
                     snoops_for(a, lines[2])
                     ));
        end else if (round == 1) begin
          // the capture rule keeps B's RDS of X, and so its queue, back while X is in flight
          expect_lookups(lookups_before, 1, {part, ", only A's RDO with X held"});
          if (env.agent[a].snoops_seen.size() != from)
            tb_error($sformatf("%s: A got a snoop while B's RDS of X waited", part));
        end else begin
          // every commit made, X's and Y's snoops hold A's two slots and Z waits for one
          expect_lookups(lookups_before, 4, {part, ", all four commits made with A's DATA held"});
          if (env.agent[a].snoops_seen.size() != from || env.agent[a].outstanding != 5)
            tb_error($sformatf(
                     "%s: without credits A got %0d snoops and has %0d requests outstanding",
                     part,
                     env.agent[a].snoops_seen.size() - from,
                     env.agent[a].outstanding
                     ));
        end
        $display("%s: X let go in cycle %0d, B answered %0d times before", part, cycle_now + 1,
                 env.agent[b].answered - answered);
        given_at = cycle_now;
        if (credits_held) give_credits(a);
        else edg_mem_release_held(channel, cycle_now + 1);

        // every read completes with the owner's data, Z's snoop only once a slot was given back
        foreach (lines[i]) begin
          expect_answered_snoop(a, lines[i], from, RSP_SNP_DATA, OP_SNP_DATA_ACK, $sformatf(
                                "%s, line %0d", part, i), snoops[i]);
          answers[i] = answer_cycle(a, snoops[i]);
          $display("%s: SNP_DATA of line %0d at A in cycle %0d, answered in cycle %0d", part, i,
                   snoops[i].cycle, answers[i]);
        end
        if (snoops[2].opcode >= 0 &&
            !(answers[0] >= 0 && answers[0] < snoops[2].cycle) &&
            !(answers[1] >= 0 && answers[1] < snoops[2].cycle))
          tb_error($sformatf(
                   "%s: SNP_DATA of Z at A in cycle %0d, before A answered X or Y, whose commits hold both owner slots",
                   part,
                   snoops[2].cycle
                   ));
        if (round == 0 && snoops[2].opcode >= 0 && snoops[1].opcode >= 0 &&
            !(answers[1] >= 0 && answers[1] < snoops[2].cycle))
          tb_error($sformatf(
                   "%s: SNP_DATA of Z at A in cycle %0d, before Y's answer freed the slot that X did not hold",
                   part,
                   snoops[2].cycle
                   ));
        if (round == 0 && snoops[0].opcode >= 0 && snoops[0].cycle <= given_at)
          tb_error($sformatf("%s: SNP_DATA of X at A in cycle %0d, while its read was held", part,
                             snoops[0].cycle));

        // strict issue frees Y's slot only after X's write-back, so Z follows X's answer
        if (capturing && snoops[2].opcode >= 0 && !(answers[0] >= 0 && answers[0] < snoops[2].cycle))
          tb_error($sformatf(
                   "%s: SNP_DATA of Z at A in cycle %0d, before X's answer in cycle %0d",
                   part,
                   snoops[2].cycle,
                   answers[0]
                   ));
        if (credits_held && snoops[0].opcode >= 0) begin
          rdo_data_at = -1;
          for (int i = 0; i < port_responses[a].size(); i++)
          if (port_responses[a][i].opcode == RESPONSE_DATA && port_responses[a][i].cycle > given_at &&
              rdo_data_at < 0 && responses_between(
                  a, RESPONSE_DATA, given_at, port_responses[a][i].cycle
              ) == 4)
            rdo_data_at = port_responses[a][i].cycle;
          if (rdo_data_at < 0 || rdo_data_at >= snoops[0].cycle)
            tb_error($sformatf(
                     "%s: SNP_DATA of X at A in cycle %0d, A's DATA of X after the four held ahead in cycle %0d",
                     part,
                     snoops[0].cycle,
                     rdo_data_at
                     ));
          $display("%s: A's DATA of X in cycle %0d, behind the four held ahead", part, rdo_data_at);
        end
        env.wait_idle(a);
        env.wait_idle(b, 6000);
        if (env.agent[b].answered != answered + 3)
          tb_error($sformatf(
                   "%s: %0d of B's three RDS answered", part, env.agent[b].answered - answered));
        check_data_snoops(a, part);
        if (capturing) begin
          trace_stop();
          trace_wait_stopped(20000, part);
        end
        for (int i = 0; i < 3; i++)
        expect_read(c, OP_RD, lines[i], expected[i], $sformatf("%s, read of line %0d", part, i));
        expect_alive(a, part);
        foreach (lines[i]) give_back(lines[i], part);
      end
      model_end(what);
    endtask

    // at most two snoops that expect data outstanding at the host at any time
    task check_data_snoops(int host, string what);
      for (int i = 0; i < port_snoops[host].size(); i++) begin
        int     open;
        longint at;
        if (port_snoops[host][i].opcode != RESPONSE_SNP_DATA) continue;
        at   = port_snoops[host][i].cycle;
        open = 0;
        for (int j = 0; j < port_snoops[host].size(); j++) begin
          longint answered_at;
          if (port_snoops[host][j].opcode != RESPONSE_SNP_DATA || port_snoops[host][j].cycle > at)
            continue;
          if (!answer_seen(
                  host, port_snoops[host][j].snoop_id, port_snoops[host][j].cycle, answered_at
              ) || answered_at > at)
            open++;
        end
        if (open > 2)
          tb_error($sformatf(
                   "%s: %0d SNP_DATA outstanding at host %0d in cycle %0d", what, open, host, at));
      end
    endtask

    // CO-6: a WR discards the owner's line
    task write_drops_owner_line();
      string               what;
      longint              line;
      bit          [511:0] written;
      int                  writes_before;
      int                  from;
      snoop_seen_t         snoop;
      what = "coherent_co6";
      model_bring_up(146, 1'b1);
      for (int round = 0; round < 3; round++) begin
        line = fresh_line();
        env.agent[b].answer_delay_most = round * 20;
        step(b, OP_RDO, line, {what, ", RDO"});
        env.agent[b].silent_store(line);
        writes_now(writes_before);
        from = env.agent[b].snoops_seen.size();
        written = env.agent[a].new_data();
        env.agent[a].push_data(OP_WR, line, written);
        expect_answered_snoop(b, line, from, RSP_SNP_INV, OP_SNP_DATA_ACK, what, snoop);
        env.wait_idle(a);
        if (env.agent[a].last_opcode != RESPONSE_CMP)
          tb_error($sformatf("%s: WR answered opcode %0d", what, env.agent[a].last_opcode));
        env.cycles(50);
        expect_writes(writes_before, 1, {what, ", the WR's own write only"});
        expect_state(b, line, LINE_NONE, what);
        expect_read(a, OP_RD, line, written, {what, ", read after the WR"});
      end
      model_end(what);
    endtask

    // CO-7: B's WB, sent after its DATA, commits after A's WR and writes nothing
    task stale_writeback();
      string               what;
      longint              line;
      bit          [511:0] written;
      int                  writes_before;
      int                  from;
      longint              sent_at;
      int                  lookups_before;
      snoop_seen_t         snoop;
      what = "coherent_co7";
      model_bring_up(147, 1'b1);
      for (int round = 0; round < 2; round++) begin
        line = fresh_line();
        step(b, OP_RDO, line, {what, ", RDO"});
        env.agent[b].silent_store(line);
        withhold_credits(b);
        writes_now(writes_before);
        lookups_now(lookups_before);
        from = env.agent[b].snoops_seen.size();
        written = env.agent[a].new_data();
        env.agent[a].push_data(OP_WR, line, written);
        wait_sent(a, what);
        env.cycles(20);
        expect_lookups(lookups_before, 1, {what, ", A's WR committed before B's WB is sent"});
        env.agent[b].push(OP_WB, line);
        wait_sent(b, what);
        sent_at = cycle_now;
        env.cycles(30);
        give_credits(b);
        expect_answered_snoop(b, line, from, RSP_SNP_INV, OP_SNP_DATA_ACK, what, snoop);
        if (snoop.opcode >= 0 && snoop.cycle <= sent_at)
          tb_error($sformatf(
                   "%s: SNP_INV at B in cycle %0d, before its WB left in cycle %0d",
                   what,
                   snoop.cycle,
                   sent_at
                   ));
        env.wait_idle(a);
        env.wait_idle(b);
        if (env.agent[b].last_opcode != RESPONSE_CMP)
          tb_error($sformatf("%s: B's WB answered opcode %0d", what, env.agent[b].last_opcode));
        env.cycles(50);
        expect_writes(writes_before, 1, {what, ", the WR's write only"});
        expect_alive(b, what);
        expect_read(a, OP_RD, line, written, {what, ", read after the WR and the stale WB"});
      end
      model_end(what);
    endtask

    // the fatal host's walk has finished, then it is restarted
    task link_down(int host, string what);
      int downs;
      downs = env.agent[host].went_down;
      env.agent[host].violation = VIOLATE_LINK_DOWN;
      wait_down(host, downs, 200);
    endtask

    // CO-8: a fatal host's queued RDO acts as RD and never makes it the owner
    task fatal_never_owner();
      string          what;
      longint         line;
      bit     [511:0] seeded;
      int             poisoned_before;
      int             lookups_before;
      int             lookups;
      what = "coherent_co8";
      model_bring_up(148, 1'b0);
      line = fresh_line();
      seed_line(line, seeded);
      poisoned_now(poisoned_before);
      hold_heads(a, 1'b1);
      env.agent[a].push(OP_RDO, line);
      wait_sent(a, what);
      env.cycles(10);
      filter_counter(channel, "EDG_FREG_LOOKUPS", lookups_before);
      link_down(a, what);
      hold_heads(a, 1'b0);
      env.cycles(40);
      filter_counter(channel, "EDG_FREG_LOOKUPS", lookups);
      if (lookups != lookups_before + 1)
        tb_error($sformatf(
                 "%s: %0d lookups after the fatal host's queue was let go, expected 1",
                 what,
                 lookups - lookups_before
                 ));
      expect_read(b, OP_RDS, line, seeded, {what, ", RDS after the fatal host's RDO"});
      if (env.agent[b].last_poison != 0) tb_error($sformatf("%s: B's DATA is poisoned", what));
      fatal_then_restart(a, hdr("EDG_FATAL_LINK_DOWN"), what);
      expect_poisoned(poisoned_before, 0, what);
      expect_read(a, OP_RD, line, seeded, {what, ", read after the restart"});
      if (env.agent[a].last_poison != 0) tb_error($sformatf("%s: the line reads poisoned", what));
      give_back(line, what);
      model_end(what, 1'b0);
    endtask

    // CO-9: another host's RDS poisons the line while the fatal owner's WB of it is queued,
    // with the fall before the SNP_DATA leaves the pool and after it reached the owner
    task poison_beside_writeback();
      string       what;
      longint      line;
      int          poisoned_before;
      int          writes_before;
      int          from;
      int          lookups_before;
      snoop_seen_t snoop;
      what = "coherent_co9";
      model_bring_up(149, 1'b0);
      for (int variant = 0; variant < 2; variant++) begin
        line = fresh_line();
        step(a, OP_RDO, line, {what, ", RDO"});
        env.agent[a].silent_store(line);
        if (variant == 0) withhold_credits(a);
        else env.agent[a].auto_answer = 1'b0;
        hold_heads(a, 1'b1);
        env.agent[a].push(OP_WB, line);
        wait_sent(a, what);
        env.cycles(5);
        poisoned_now(poisoned_before);
        writes_now(writes_before);
        lookups_now(lookups_before);
        from = env.agent[a].snoops_seen.size();
        env.agent[b].push(OP_RDS, line);
        wait_sent(b, what);
        env.cycles(20);
        if (variant == 1) begin
          wait_snoop(a, line, snoop, from, 2000, what);
          env.cycles(3);
        end else if (env.agent[a].snoops_seen.size() != from)
          tb_error($sformatf("%s: a snoop reached host %0d without a response credit", what, a));
        expect_lookups(lookups_before, 1, {what, ", B's RDS committed, A's WB queued"});
        if (variant == 1 && answer_cycle(a, snoop) >= 0)
          tb_error($sformatf("%s: A answered the SNP_DATA before its link fell", what));
        link_down(a, what);
        env.cycles(20);
        hold_heads(a, 1'b0);
        env.wait_idle(b);
        expect_line_data(b, '0, 1'b1, {what, ", RDS of the lost line"});
        fatal_then_restart(a, hdr("EDG_FATAL_LINK_DOWN"), what);
        env.agent[a].auto_answer = 1'b1;
        give_credits(a);
        expect_poisoned(poisoned_before, 1, what);
        expect_writes(writes_before, 1, {what, ", the poison write, the queued WB none"});
        expect_response(b, OP_RD, line, '0, RESPONSE_DATA, {what, ", read at the end"});
        if (env.agent[b].last_poison != 1)
          tb_error($sformatf("%s: the line poisoned for the fatal owner reads unpoisoned", what));
        give_back(line, what);
      end
      model_end(what, 1'b0);
    endtask

    // CO-10: A's RDO committed and its DATA was dropped at the fall; poison or none, consistently
    task poison_never_received();
      string          what;
      longint         line;
      bit     [511:0] seeded;
      int             poisoned_before;
      int             poisoned;
      int             writes_before;
      longint         answered;
      bit             first_poison;
      int             lookups_before;
      longint         reads_before;
      what = "coherent_co10";
      model_bring_up(150, 1'b0);
      line = fresh_line();
      seed_line(line, seeded);
      withhold_credits(a);
      poisoned_now(poisoned_before);
      writes_now(writes_before);
      lookups_now(lookups_before);
      reads_before = reads_done();
      answered = env.agent[a].answered;
      env.agent[a].push(OP_RDO, line);
      wait_sent(a, what);
      env.cycles(200);
      if (env.agent[a].answered != answered)
        tb_error($sformatf("%s: A's RDO was answered without a response credit", what));
      expect_lookups(lookups_before, 1, {what, ", A's RDO committed before the fall"});
      if (reads_done() - reads_before != 1)
        tb_error($sformatf("%s: A's RDO has not read memory before the fall", what));
      link_down(a, what);
      env.agent[b].push(OP_RDS, line);
      env.wait_idle(b);
      first_poison = env.agent[b].last_poison != 0;
      if (first_poison) expect_line_data(b, '0, 1'b1, {what, ", RDS after the fall"});
      else expect_line_data(b, seeded, 1'b0, {what, ", RDS after the fall"});
      fatal_then_restart(a, hdr("EDG_FATAL_LINK_DOWN"), what);
      give_credits(a);
      poisoned_now(poisoned);
      expect_poisoned(poisoned_before, first_poison ? 1 : 0, what);
      expect_writes(writes_before, first_poison ? 1 : 0, what);
      expect_response(c, OP_RD, line, '0, RESPONSE_DATA, {what, ", read at the end"});
      if (env.agent[c].last_poison != int'(first_poison))
        tb_error($sformatf(
                 "%s: B read poison %0d, a later read poison %0d",
                 what,
                 first_poison,
                 env.agent[c].last_poison
                 ));
      $display("%s: the line never received by the fatal host was %s", what,
               first_poison ? "poisoned" : "left as memory held it");
      give_back(line, what);
      model_end(what, 1'b0);
    endtask

    // CO-11: the fatal host's walk waits for its queued WB, which writes the line unpoisoned
    task walk_after_queue();
      string          what;
      longint         line;
      bit     [511:0] stored;
      int             poisoned_before;
      int             writes_before;
      int             clearing;
      int             lookups_before;
      what = "coherent_co11";
      model_bring_up(152, 1'b0);
      line = fresh_line();
      step(a, OP_RDO, line, {what, ", RDO"});
      env.agent[a].silent_store(line);
      stored = env.agent[a].cache_get(line).data;
      hold_heads(a, 1'b1);
      env.agent[a].push(OP_WB, line);
      wait_sent(a, what);
      env.cycles(5);
      poisoned_now(poisoned_before);
      writes_now(writes_before);
      lookups_now(lookups_before);
      link_down(a, what);
      env.cycles(400);
      expect_lookups(lookups_before, 0, {what, ", WB queued and no walk step before it"});
      host_clearing(a, clearing);
      if (clearing != 1)
        tb_error($sformatf("%s: STATUS.clearing is clear while the fatal host's WB is queued", what
                 ));
      expect_poisoned(poisoned_before, 0, {what, ", WB still queued"});
      expect_writes(writes_before, 0, {what, ", WB still queued"});
      hold_heads(a, 1'b0);
      fatal_then_restart(a, hdr("EDG_FATAL_LINK_DOWN"), what);
      expect_poisoned(poisoned_before, 0, what);
      expect_writes(writes_before, 1, {what, ", the queued WB"});
      expect_read(b, OP_RD, line, stored, {what, ", read after the walk"});
      if (env.agent[b].last_poison != 0) tb_error($sformatf("%s: the line reads poisoned", what));
      model_end(what, 1'b0);
    endtask
  endclass

endpackage
