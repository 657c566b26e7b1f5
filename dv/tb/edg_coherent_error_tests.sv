package edg_coherent_error_tests_pkg;
  import edg_tb_pkg::*;
  import edg_env_pkg::*;
  import edg_coherent_extent_tests_pkg::*;

  // reference model of coherent sharing
  import "DPI-C" function void edg_model_coherent_ordered(input int on);
  import "DPI-C" function longint edg_model_filter_count(
    input int channel,
    input int which
  );

  // opcodes, codes and causes of the specification
  localparam int OPCODE_RDS = 3;
  localparam int OPCODE_RDO = 4;
  localparam int OPCODE_WB = 5;
  localparam int OPCODE_EVC = 6;
  localparam int OPCODE_SNP_ACK = 8;
  localparam int OPCODE_SNP_DATA_ACK = 9;
  localparam int RESPONSE_DATA = 0;
  localparam int RESPONSE_CMP = 1;
  localparam int RESPONSE_SNP_INV = 4;
  localparam int RESPONSE_SNP_DATA = 5;
  localparam int ERROR_UNMAPPED = 1;
  localparam int ERROR_NO_RIGHT = 2;
  localparam int ERROR_TRACE = 3;
  localparam int ERROR_NOT_COHERENT = 6;
  localparam int CAUSE_OPCODE = 2;
  localparam int CAUSE_UNEXPECTED_ANSWER = 8;
  localparam int CAUSE_ANSWER_KIND = 9;
  localparam int CAUSE_SNOOP_TIMEOUT = 10;

  // registers of coherent sharing
  localparam int SNOOP_TIMEOUT_REG = 'h050;
  localparam int EVICT_RESERVE_REG = 'h054;
  localparam int WALK_STATUS_REG = 'h058;
  localparam int SNOOP_TIMEOUTS_REG = 'h05C;
  localparam int FILTER_BLOCK = 'h600;
  localparam int FILTER_STRIDE = 'h40;
  localparam int FILTER_COUNTERS = 7;
  localparam int SNOOP_TIMEOUT_RESET = 'h10000;
  localparam int SNOOP_TIMEOUT_FIELD = 'hFFFFF;
  localparam int EVICT_RESERVE_FIELD = 'h1FF;
  localparam int BUILD_COHERENT_BIT = 17;
  localparam int STATUS_CLEARING_BIT = 2;
  localparam int WALK_REASON_FATAL = 2;
  localparam int OTHER_HOST_RESERVE = 5;

  // filter counters, in register order
  localparam int FILTER_LOOKUPS = 0;
  localparam int FILTER_HITS = 1;
  localparam int FILTER_VICTIMS = 2;
  localparam int FILTER_EVICTIONS = 3;
  localparam int FILTER_SNOOPS = 4;
  localparam int FILTER_OWNER_TRANSFERS = 5;
  localparam int FILTER_POISONED_LINES = 6;

  // extents of these tests
  localparam int DECODE_INDEX = 60;
  localparam int DECODE_READ_ONLY_INDEX = 61;
  localparam int DECODE_WRITE_ONLY_INDEX = 62;
  localparam int DECODE_NO_RIGHT_INDEX = 63;
  localparam int TRACE_PLAIN_INDEX = 64;
  localparam int TRACE_COHERENT_INDEX = 65;
  localparam int TRACE_READ_ONLY_INDEX = 66;
  localparam int DECODE_POOL = 300;
  localparam int DECODE_READ_ONLY_POOL = 301;
  localparam int DECODE_WRITE_ONLY_POOL = 302;
  localparam int DECODE_NO_RIGHT_POOL = 303;
  localparam int TRACE_FIRST_POOL = 4000;
  localparam int RELEASE_INDEX = 70;
  localparam int RELEASE_POOL = 310;

  typedef struct {
    longint cycle;
    int     opcode;
    longint line;
    int     snoop_id;
  } port_message_t;

  class edg_coherent_error_tests extends edg_coherent_extent_tests;
    port_message_t port_snoops  [8] [$];
    port_message_t port_answers [8] [$];
    longint        port_responses[8] [$];
    longint        inactive_from[8];
    bit            watching;
    longint        injected_at;
    int            snoop_timeouts_expected;

    function new(edg_env env);
      super.new(env);
    endfunction

    virtual task run(string name);
      case (name)
        "coherent_opcode_decode": begin
          stream = 60;
          opcode_decode();
        end
        "coherent_registers": begin
          stream = 60;
          registers();
        end
        "coherent_answer_errors": begin
          stream = 60;
          answer_errors();
        end
        "coherent_fatal_host": begin
          stream = 60;
          fatal_host();
        end
        "coherent_fatal_restart": begin
          stream = 60;
          fatal_restart();
        end
        "coherent_release": begin
          stream = 60;
          coherent_release();
        end
        "coherent_reset": begin
          stream = 60;
          coherent_reset();
        end
        default: super.run(name);
      endcase
    endtask

    // snoops, answers and the fall of active at every port, each in the cycle it is at the port
    task watch_ports();
      if (watching) return;
      watching = 1'b1;
      for (int h = 0; h < env.hosts; h++) begin
        automatic int host = h;
        fork
          watch_port(host);
        join_none
      end
    endtask

    task watch_port(int host);
      bit was_active;
      was_active = 1'b0;
      forever begin
        @(posedge env.ctrl.clk);
        if (env.agent[host].vif.active !== 1'b1 && was_active && !reset_in_progress)
          inactive_from[host] = cycle_now;
        was_active = env.agent[host].vif.active === 1'b1;
        if (env.agent[host].vif.rsp_valid === 1'b1 &&
            (int'(env.agent[host].vif.rsp_opcode) == RESPONSE_SNP_INV ||
             int'(env.agent[host].vif.rsp_opcode) == RESPONSE_SNP_DATA)) begin
          port_message_t message;
          message.cycle = cycle_now;
          message.opcode = int'(env.agent[host].vif.rsp_opcode);
          message.line = longint'(env.agent[host].vif.rsp_line);
          message.snoop_id = int'(env.agent[host].vif.rsp_snoop_id);
          port_snoops[host].push_back(message);
        end
        if (env.agent[host].vif.rsp_valid === 1'b1 &&
            int'(env.agent[host].vif.rsp_opcode) < RESPONSE_SNP_INV)
          port_responses[host].push_back(cycle_now);
        if (env.agent[host].vif.req_valid === 1'b1 &&
            (int'(env.agent[host].vif.req_opcode) == OPCODE_SNP_ACK ||
             int'(env.agent[host].vif.req_opcode) == OPCODE_SNP_DATA_ACK)) begin
          port_message_t message;
          message.cycle = cycle_now;
          message.opcode = int'(env.agent[host].vif.req_opcode);
          message.line = 0;
          message.snoop_id = int'(env.agent[host].vif.req_snoop_id);
          port_answers[host].push_back(message);
        end
      end
    endtask

    // One message outside the agent's bookkeeping. The nonblocking writes land after the agent's
    // own drive of the same falling edge, and its next drive clears the valid again.
    task inject(int host, int opcode, longint line, int snoop_id, bit [511:0] data = '0,
                bit poison = 1'b0, int tag = 0);
      @(negedge env.ctrl.clk);
      injected_at = cycle_now;
      env.agent[host].vif.req_valid <= 1'b1;
      env.agent[host].vif.req_opcode <= 4'(opcode);
      env.agent[host].vif.req_tag <= 8'(tag);
      env.agent[host].vif.req_line <= 36'(line);
      env.agent[host].vif.req_mask <= '1;
      env.agent[host].vif.req_data <= data;
      env.agent[host].vif.req_poison <= poison;
      env.agent[host].vif.req_snoop_id <= 10'(snoop_id);
      @(posedge env.ctrl.clk);
    endtask

    // lines of coherent extents whose copies the caches of the hosts follow
    function void follow(longint line, int hosts_mask = -1);
      for (int h = 0; h < env.hosts; h++)
      if (hosts_mask[h] && !env.agent[h].is_coherent_line(line))
        env.agent[h].coherent_lines.push_back(line);
    endfunction

    // the host's queued requests have left its port, or it went inactive
    task wait_sent(int host, string what);
      longint start;
      start = cycle_now;
      while (env.agent[host].queue.size() != 0 && env.agent[host].active) begin
        env.cycles(1);
        if (cycle_now - start > 2000) begin
          tb_error($sformatf("%s: host %0d did not send its queued requests", what, host));
          break;
        end
      end
    endtask

    // a line of the channel in a chosen filter set, whatever the number of sets
    function longint set_line(int host, int index, int set_number, int tag, int channel);
      return env.line_on(host, index, (tag << 14) | (set_number << env.channel_bits), channel);
    endfunction

    task wait_port_snoop(int host, int earlier, string what, output port_message_t seen,
                         output bit found);
      longint start;
      start = cycle_now;
      found = 1'b0;
      while (port_snoops[host].size() <= earlier) begin
        env.cycles(1);
        if (cycle_now - start > 2000) begin
          tb_error($sformatf("%s: no snoop reached host %0d", what, host));
          return;
        end
      end
      seen  = port_snoops[host][earlier];
      found = 1'b1;
    endtask

    // opcode, line and snoop ID of a snoop against the line it must name
    task check_snoop(int host, port_message_t seen, int opcode, longint line, string what);
      int channel;
      channel = edg_channel_of(pool_of(host, line));
      if (seen.opcode != opcode || seen.line != line)
        tb_error($sformatf(
                 "%s: host %0d got snoop opcode %0d for line 0x%09x, expected opcode %0d for 0x%09x",
                 what,
                 host,
                 seen.opcode,
                 seen.line,
                 opcode,
                 line
                 ));
      if ((seen.snoop_id >> 8) != channel || (seen.snoop_id & 'hFF) >= env.trackers)
        tb_error($sformatf(
                 "%s: snoop ID 0x%03x for a line of channel %0d with %0d tracker entries",
                 what,
                 seen.snoop_id,
                 channel,
                 env.trackers
                 ));
    endtask

    // the answer that the host's view of the line gives, placed in a chosen cycle
    function void answer_at(int host, port_message_t seen, longint due);
      answer_t answer;
      answer.opcode = env.agent[host].line_state(seen.line) == LINE_HOLDER ? OP_SNP_ACK :
          OP_SNP_DATA_ACK;
      answer.line = seen.line;
      answer.snoop_id = seen.snoop_id;
      answer.data = '0;
      answer.poison = 1'b0;
      answer.due = due;
      answer.kind = seen.opcode;
      env.agent[host].answers.push_back(answer);
    endfunction

    // the first answer with the snoop ID at the port after a cycle, since IDs are reused
    function bit answer_seen(int host, int snoop_id, longint after, output longint cycle);
      for (int i = 0; i < port_answers[host].size(); i++)
      if (port_answers[host][i].snoop_id == snoop_id && port_answers[host][i].cycle > after) begin
        cycle = port_answers[host][i].cycle;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    task filter_count(int channel, int counter, output int value);
      env.read(filter_reg(channel, counter), value);
    endtask

    function int build_value();
      return env.hosts | (env.channels << 4) | (env.trackers << 8) | (1 << BUILD_COHERENT_BIT) |
          ((env.records / 16) << 20);
    endfunction

    // the larger of 1 and the smaller of 2 x NUM_HOSTS and TRACKERS / 8
    function int evict_reserve_reset();
      int reserve;
      reserve = 2 * env.hosts < env.trackers / 8 ? 2 * env.hosts : env.trackers / 8;
      return reserve > 1 ? reserve : 1;
    endfunction

    // one entry on every build
    function int host_reserve_reset();
      return 1;
    endfunction

    function int log_reserve_reset();
      return env.trackers * 11 / 64 > 1 ? env.trackers * 11 / 64 : 1;
    endfunction

    // opcode of the first answer with the snoop ID after a cycle, -1 when none
    function int answer_opcode(int host, int snoop_id, longint after);
      for (int i = 0; i < port_answers[host].size(); i++)
      if (port_answers[host][i].snoop_id == snoop_id && port_answers[host][i].cycle > after)
        return port_answers[host][i].opcode;
      return -1;
    endfunction

    function int filter_reg(int channel, int counter);
      return FILTER_BLOCK + FILTER_STRIDE * channel + 4 * counter;
    endfunction

    function string counter_name(int counter);
      string names[FILTER_COUNTERS] = '{
          "FILTER_LOOKUPS",
          "FILTER_HITS",
          "FILTER_VICTIMS",
          "EVICTIONS",
          "SNOOPS",
          "OWNER_TRANSFERS",
          "POISONED_LINES"
      };
      return names[counter];
    endfunction

    task read_counters(output int counts[4][FILTER_COUNTERS]);
      foreach (counts[c, k]) counts[c][k] = 0;
      for (int c = 0; c < env.channels; c++)
        for (int k = 0; k < FILTER_COUNTERS; k++) env.read(filter_reg(c, k), counts[c][k]);
    endtask

    task host_clearing(int host, output int clearing);
      int value;
      env.read(env.hreg(host, "EDG_HREG_STATUS"), value);
      clearing = (value >> STATUS_CLEARING_BIT) & 1;
    endtask

    // STATUS.clearing falls once the walk of a fatal host has finished on every channel
    task wait_not_clearing(int host, longint limit, string what);
      int     clearing;
      longint start;
      start = cycle_now;
      forever begin
        host_clearing(host, clearing);
        if (clearing == 0) break;
        if (cycle_now - start > limit) begin
          tb_error($sformatf(
                   "%s: host %0d STATUS.clearing still set after %0d cycles", what, host, limit));
          break;
        end
      end
    endtask

    // a fatal host of a known cause, restarted once it has drained and its walk has finished
    task fatal_then_restart(int host, int cause, string what);
      int value;
      int fatal;
      int found;
      int active;
      int outstanding;
      host_status(host, fatal, found, active, outstanding);
      if (fatal != 1 || found != cause)
        tb_error($sformatf(
                 "%s: host %0d STATUS fatal %0d cause %0d, expected cause %0d",
                 what,
                 host,
                 fatal,
                 found,
                 cause
                 ));
      env.read(hdr("EDG_REG_STATUS"), value);
      if (((env.field(value, "EDG_STATUS_FATAL_HOSTS") >> host) & 1) == 0)
        tb_error($sformatf("%s: STATUS.fatal_hosts does not list host %0d", what, host));
      env.read(hdr("EDG_REG_IRQ_STATUS"), value);
      if ((value & hdr("EDG_IRQ_HOST_FATAL")) == 0)
        tb_error($sformatf("%s: IRQ_STATUS.host_fatal is not set", what));
      env.agent[host].rearm();
      wait_drained(host);
      wait_not_clearing(host, 20000, what);
      env.cycles(4);
      restart_port(host);
      host_status(host, fatal, found, active, outstanding);
      if (fatal != 0 || active != 1 || found != 0)
        tb_error($sformatf(
                 "%s: host %0d STATUS fatal %0d cause %0d active %0d after restart",
                 what,
                 host,
                 fatal,
                 found,
                 active
                 ));
      env.write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_HOST_FATAL"));
      expect_error_log(host, what);
    endtask

    // the error log holds the first ERR the host took, kept over fatal causes and restarts
    task expect_error_log(int host, string what);
      int value;
      env.read(env.hreg(host, "EDG_HREG_ERR_LOG"), value);
      if (env.field(value, "EDG_HOST_ERR_LOG_VALID") != int'(env.agent[host].first_error_valid) ||
          (env.agent[host].first_error_valid &&
           (env.field(value, "EDG_HOST_ERR_LOG_CODE") != env.agent[host].first_error_code ||
            env.field(value, "EDG_HOST_ERR_LOG_TAG") != env.agent[host].first_error_tag)))
        tb_error($sformatf(
                 "%s: host %0d ERR_LOG 0x%08x after the restart, expected valid %0d code %0d tag %0d",
                 what,
                 host,
                 value,
                 env.agent[host].first_error_valid,
                 env.agent[host].first_error_code,
                 env.agent[host].first_error_tag
                 ));
    endtask

    // responses that the other hosts received over a stretch, at least some for each busy one
    task expect_others_served(int skip_mask, longint answered_before[8], longint least,
                              string what);
      for (int h = 0; h < env.hosts; h++)
        if (!skip_mask[h] && env.agent[h].random_on &&
            env.agent[h].answered - answered_before[h] < least)
          tb_error($sformatf(
                   "%s: host %0d got only %0d responses",
                   what,
                   h,
                   env.agent[h].answered - answered_before[h]
                   ));
    endtask

    task note_answered(output longint answered_before[8]);
      foreach (answered_before[h]) answered_before[h] = h < env.hosts ? env.agent[h].answered : 0;
    endtask

    // one request alone and its response kind, the data checked by the model
    task expect_response(int host, int op, longint line, bit [511:0] data, int opcode, string what);
      longint answered;
      answered = env.agent[host].answered;
      env.agent[host].push_data(op, line, data);
      env.wait_idle(host);
      if (env.agent[host].answered != answered + 1)
        tb_error($sformatf("%s: host %0d opcode %0d got no response", what, host, op));
      else if (env.agent[host].last_opcode != opcode)
        tb_error($sformatf(
                 "%s: host %0d opcode %0d line 0x%09x answered opcode %0d error %0d, expected opcode %0d",
                 what,
                 host,
                 op,
                 line,
                 env.agent[host].last_opcode,
                 env.agent[host].last_error,
                 opcode
                 ));
    endtask

    task expect_read(int host, int op, longint line, bit [511:0] expected, string what);
      expect_response(host, op, line, '0, RESPONSE_DATA, what);
      if (env.agent[host].last_opcode == RESPONSE_DATA && env.agent[host].last_data != expected)
        tb_error($sformatf(
                 "%s: host %0d opcode %0d line 0x%09x read word0 0x%08x, expected 0x%08x",
                 what,
                 host,
                 op,
                 line,
                 env.agent[host].last_data[31:0],
                 expected[31:0]
                 ));
    endtask

    function bit [511:0] line_data(int host);
      return env.agent[host].new_data();
    endfunction

    // every coherent-only opcode against every decode check, in the order of the checks
    task decode_errors(int host);
      int    ops     [4] = '{OPCODE_RDS, OPCODE_RDO, OPCODE_WB, OPCODE_EVC};
      int    channel;
      string what;
      foreach (ops[i]) begin
        int op;
        op = ops[i];
        channel = random_below(env.channels);
        what = $sformatf("decode of opcode %0d", op);
        probe(host, op, (longint'(INDEX_UNMAPPED) << 24) | longint'(env.random_offset()),
              ERROR_UNMAPPED, {what, ", invalid entry"});
        probe(host, op, line_of(host, INDEX_PRIVATE_A, channel), ERROR_NOT_COHERENT, {
              what, ", plain entry"});
        probe(host, op, line_of(host, INDEX_READ_ONLY, channel), ERROR_NOT_COHERENT, {
              what, ", plain read-only entry"});
        probe(host, op, line_of(host, INDEX_WRITE_ONLY, channel), ERROR_NOT_COHERENT, {
              what, ", plain write-only entry"});
        probe(host, op, line_of(host, TRACE_PLAIN_INDEX, channel), ERROR_NOT_COHERENT, {
              what, ", plain entry in the trace region"});
        probe(host, op, line_of(host, TRACE_COHERENT_INDEX, channel), ERROR_TRACE, {
              what, ", coherent entry in the trace region"});
        probe(host, op, line_of(host, TRACE_READ_ONLY_INDEX, channel),
              op == OPCODE_RDO || op == OPCODE_WB ? ERROR_NO_RIGHT : ERROR_TRACE, {
              what, ", coherent read-only entry in the trace region"});
        probe(host, op, line_of(host, DECODE_NO_RIGHT_INDEX, channel), ERROR_NO_RIGHT, {
              what, ", coherent entry without rights"});
        if (op != OPCODE_RDS && op != OPCODE_EVC)
          probe(host, op, line_of(host, DECODE_READ_ONLY_INDEX, channel), ERROR_NO_RIGHT, {
                what, ", coherent read-only entry"});
        if (op != OPCODE_WB)
          probe(host, op, line_of(host, DECODE_WRITE_ONLY_INDEX, channel), ERROR_NO_RIGHT, {
                what, ", coherent write-only entry"});
      end
      probe(host, OP_RD, line_of(host, DECODE_NO_RIGHT_INDEX, 0), ERROR_NO_RIGHT,
            "RD of a coherent entry without rights");
      probe(host, OP_WR, line_of(host, DECODE_READ_ONLY_INDEX, 0), ERROR_NO_RIGHT,
            "WR of a coherent read-only entry");
      probe(host, OP_RD, line_of(host, TRACE_PLAIN_INDEX, 0), ERROR_TRACE,
            "RD of a plain entry in the trace region");
    endtask

    // the passing opcodes on entries with one right, each leaving the line as it found it
    task one_right_passes(int host);
      longint line;
      line = line_of(host, DECODE_READ_ONLY_INDEX, random_below(env.channels));
      follow(line);
      expect_response(host, OPCODE_RDS, line, '0, RESPONSE_DATA,
                      "RDS of a coherent read-only entry");
      expect_response(host, OPCODE_EVC, line, '0, RESPONSE_CMP,
                      "EVC of a coherent read-only entry");
      line = line_of(host, DECODE_WRITE_ONLY_INDEX, random_below(env.channels));
      follow(line);
      expect_response(host, OPCODE_WB, line, line_data(host), RESPONSE_CMP,
                      "WB of a coherent write-only entry");
    endtask

    // A line that no other host holds: each opcode alone, its data, and the memory commands it makes.
    task lone_holder(int host, int channel);
      longint         line;
      longint         reads;
      longint         writes;
      bit     [511:0] written;
      bit     [511:0] given_back;
      bit     [511:0] stale;
      string          what;
      line = line_of(host, DECODE_INDEX, channel);
      follow(line);
      channel = edg_channel_of(pool_of(host, line));
      what = $sformatf("host %0d alone on line 0x%09x", host, line);
      written = line_data(host);
      expect_response(host, OP_WR, line, written, RESPONSE_CMP, {what, ", WR"});
      expect_read(host, OPCODE_RDS, line, written, {what, ", RDS"});

      // EVC of a shared copy and WB of a line that is not owned make no memory access
      reads  = edg_mem_count(channel, COUNT_READS);
      writes = edg_mem_count(channel, COUNT_WRITES);
      expect_response(host, OPCODE_EVC, line, '0, RESPONSE_CMP, {what, ", EVC"});
      stale = line_data(host);
      expect_response(host, OPCODE_WB, line, stale, RESPONSE_CMP, {what, ", WB without ownership"});
      reads  = edg_mem_count(channel, COUNT_READS) - reads;
      writes = edg_mem_count(channel, COUNT_WRITES) - writes;
      if (reads != 0 || writes != 0)
        tb_error($sformatf(
                 "%s: EVC and a WB of a line not owned made %0d reads and %0d writes",
                 what,
                 reads,
                 writes
                 ));
      expect_read(host, OP_RD, line, written, {what, ", RD after a WB not owned"});

      // an owned line goes back with WB, which writes it
      expect_read(host, OPCODE_RDO, line, written, {what, ", RDO"});
      env.agent[host].silent_store(line);
      given_back = env.agent[host].cache_get(line).data;
      writes = edg_mem_count(channel, COUNT_WRITES);
      expect_response(host, OPCODE_WB, line, given_back, RESPONSE_CMP, {
                      what, ", WB of the owned line"});
      writes = edg_mem_count(channel, COUNT_WRITES) - writes;
      if (writes != 1) tb_error($sformatf("%s: the owner's WB made %0d writes", what, writes));
      expect_read(host, OP_RD, line, given_back, {what, ", RD after the owner's WB"});

      // an owned line dropped with EVC keeps memory as it was
      expect_read(host, OPCODE_RDO, line, given_back, {what, ", second RDO"});
      writes = edg_mem_count(channel, COUNT_WRITES);
      expect_response(host, OPCODE_EVC, line, '0, RESPONSE_CMP, {what, ", EVC of the owned line"});
      if (edg_mem_count(channel, COUNT_WRITES) != writes)
        tb_error($sformatf("%s: the owner's EVC wrote memory", what));
      expect_read(host, OPCODE_RDS, line, given_back, {what, ", RDS after the owner's EVC"});
      expect_response(host, OPCODE_EVC, line, '0, RESPONSE_CMP, {what, ", last EVC"});
    endtask

    // Credits come back of the kind the opcodes spend. The other kind's allowance is one and held,
    // so a request counted against it is a credit overflow at once.
    task credit_kinds(int host);
      longint line;
      int     read_pulses;
      int     write_pulses;
      int     ops          [4] = '{OPCODE_RDS, OPCODE_EVC, OPCODE_RDO, OPCODE_EVC};
      line = line_of(host, DECODE_INDEX, random_below(env.channels));
      follow(line);
      for (int kind = 0; kind < 2; kind++) begin
        int     count;
        int     read_allowance;
        int     write_allowance;
        longint start;
        string  what;
        count = kind == 0 ? 4 : 3;
        read_allowance = kind == 0 ? count : 1;
        write_allowance = kind == 0 ? 1 : count;
        what = kind == 0 ? "read credits of RDS, RDO and EVC" : "write credits of WB";
        env.write(env.hreg(host, "EDG_HREG_CREDITS"), env.place(
                  read_allowance, "EDG_HOST_CREDITS_READ") | env.place(
                  write_allowance, "EDG_HOST_CREDITS_WRITE"));
        env.agent[host].set_allowance(read_allowance, write_allowance, cycle_now + 8);
        env.commit();
        env.cycles(20);

        // credits held above the new allowances are spent on plain requests
        for (int i = env.agent[host].held_read; i > read_allowance; i--)
        env.agent[host].push(OP_RD, line_of(host, INDEX_PRIVATE_A, random_below(env.channels)));
        for (int i = env.agent[host].held_write; i > write_allowance; i--)
        env.agent[host].push(OP_WR, line_of(host, INDEX_PRIVATE_A, random_below(env.channels)));
        env.wait_idle(host);
        env.cycles(100);
        if (env.agent[host].held_read != read_allowance ||
            env.agent[host].held_write != write_allowance)
          tb_error($sformatf(
                   "%s: host %0d holds %0d read and %0d write credits, allowances %0d and %0d",
                   what,
                   host,
                   env.agent[host].held_read,
                   env.agent[host].held_write,
                   read_allowance,
                   write_allowance
                   ));
        read_pulses  = env.agent[host].read_pulses;
        write_pulses = env.agent[host].write_pulses;
        for (int i = 0; i < count; i++) begin
          if (kind == 0) env.agent[host].push(ops[i], line);
          else env.agent[host].push_data(OPCODE_WB, line, line_data(host));
        end
        env.wait_idle(host);
        start = cycle_now;
        while (cycle_now - start < 200 &&
               (kind == 0 ? env.agent[host].read_pulses - read_pulses :
                env.agent[host].write_pulses - write_pulses) < count)
        env.cycles(1);
        env.cycles(20);
        if (!env.agent[host].active) tb_error($sformatf("%s: host %0d went inactive", what, host));
        if (env.agent[host].read_pulses - read_pulses != (kind == 0 ? count : 0) ||
            env.agent[host].write_pulses - write_pulses != (kind == 0 ? 0 : count))
          tb_error($sformatf(
                   "%s: %0d requests gave back %0d read and %0d write credits",
                   what,
                   count,
                   env.agent[host].read_pulses - read_pulses,
                   env.agent[host].write_pulses - write_pulses
                   ));
      end
      env.write(env.hreg(host, "EDG_HREG_CREDITS"), hdr("EDG_HOST_CREDITS_RESET"));
      env.agent[host].set_allowance(reset_read_allowance(), reset_write_allowance(), cycle_now + 8);
      env.commit();
      env.cycles(20);
    endtask

    // unknown opcodes make their host fatal, the message unanswered, the other hosts served
    task unknown_opcodes();
      int     opcodes        [7] = '{7, 10, 11, 12, 13, 14, 15};
      longint answered_before[8];
      foreach (opcodes[i]) begin
        int     host;
        int     downs;
        longint responses;
        string  what;
        host = i % env.hosts;
        what = $sformatf("unknown opcode %0d", opcodes[i]);
        env.random_traffic(host, 1'b0);
        env.wait_idle(host);
        env.cycles(10);
        note_answered(answered_before);
        responses = env.agent[host].answered;
        downs = env.agent[host].went_down;
        env.agent[host].expect_down = 1'b1;
        inject(host, opcodes[i], env.agent[host].random_line(), 0, line_data(host), 1'b0,
               env.agent[host].free_tag());
        wait_down(host, downs, 100);
        expect_fall(host, injected_at, what);
        env.cycles(1500);
        expect_others_served(1 << host, answered_before, 30, what);
        if (env.agent[host].answered != responses)
          tb_error($sformatf("%s: host %0d got a response for it", what, host));
        fatal_then_restart(host, CAUSE_OPCODE, what);
        env.random_traffic(host, 1'b1, 300);
      end
    endtask

    task opcode_decode();
      int all;
      all = (1 << env.hosts) - 1;
      env.quiet_settings();
      env.bring_up();
      watch_ports();
      add(all, DECODE_INDEX, DECODE_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"), "decode");
      add(all, DECODE_READ_ONLY_INDEX, DECODE_READ_ONLY_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"),
          "decode", 1'b1, 1'b0);
      add(all, DECODE_WRITE_ONLY_INDEX, DECODE_WRITE_ONLY_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"),
          "decode", 1'b0, 1'b1);
      add(all, DECODE_NO_RIGHT_INDEX, DECODE_NO_RIGHT_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"),
          "decode", 1'b0, 1'b0);
      add(all, TRACE_PLAIN_INDEX, TRACE_FIRST_POOL, 1'b0, hdr("EDG_EXT_STATUS_OK"), "decode");
      add(all, TRACE_COHERENT_INDEX, TRACE_FIRST_POOL + 1, 1'b1, hdr("EDG_EXT_STATUS_OK"),
          "decode");
      add(all, TRACE_READ_ONLY_INDEX, TRACE_FIRST_POOL + 2, 1'b1, hdr("EDG_EXT_STATUS_OK"),
          "decode", 1'b1, 1'b0);
      set_trace_base(TRACE_FIRST_POOL);
      edg_model_coherent_ordered(1);

      // the hosts that are not probed keep plain traffic going
      for (int h = 1; h < env.hosts - 1; h++) env.random_traffic(h, 1'b1, 300);
      decode_errors(0);
      if (env.hosts > 1) decode_errors(env.hosts - 1);
      set_trace_base(0);
      one_right_passes(0);

      // memory counts of a channel are judged with every other host quiet
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b0);
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h);
      for (int c = 0; c < env.channels; c++) lone_holder(c % env.hosts, c);
      for (int h = 1; h < env.hosts - 1; h++) env.random_traffic(h, 1'b1, 300);
      credit_kinds(0);
      if (env.hosts > 1) credit_kinds(env.hosts - 1);
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b1, 300);
      unknown_opcodes();
      for (int h = 0; h < env.hosts; h++)
        if (port_snoops[h].size() != 0)
          tb_error($sformatf(
                   "host %0d received %0d snoops, and no line had another holder",
                   h,
                   port_snoops[h].size()
                   ));
      env.finish("coherent_opcode_decode");
    endtask

    // Tracker entries that one host reaches on one channel when memory answers late: its reserve
    // and whatever the shared pool leaves, which EVICT_RESERVE takes part of.
    task tracker_reach(int host, int channel, output int reached);
      env.agent[host].target_channel = channel;
      edg_mem_config(1500, 0, 0, 0);
      env.cycles(4);
      edg_mem_inflight_restart(channel);
      env.random_traffic(host, 1'b1, 1000, 1000, 0);
      env.cycles(1200);
      reached = edg_mem_inflight(channel, 0, 1);
      env.random_traffic(host, 1'b0);
      env.wait_idle(host, 4000);
      env.agent[host].target_channel = -1;
      edg_mem_config(100, 0, 0, 0);
      env.cycles(20);
    endtask

    // host 0 at its reset reserve, the others at OTHER_HOST_RESERVE, and never more than its tags
    function int tracker_most(int reserve_written);
      int reserve;
      int shared;
      int most;
      reserve = reserve_written == 0 ? 1 : reserve_written;
      shared = env.trackers - host_reserve_reset() - (env.hosts - 1) * OTHER_HOST_RESERVE -
          log_reserve_reset() - reserve;
      if (shared < 0) shared = 0;
      most = host_reserve_reset() + shared;
      if (most > env.trackers) most = env.trackers;
      return most < hdr("EDG_MAX_OUTSTANDING") ? most : hdr("EDG_MAX_OUTSTANDING");
    endfunction

    task evict_reserve_in_use();
      int reached;
      int active_value;
      int steps[4] = '{-1, 10, 0, -2};
      active_value = evict_reserve_reset();

      // The other hosts' reserves are raised, so that the shared pool and not the 128 tags of
      // host 0 bounds its entries on every build, and INFLIGHT_LIMIT is kept out of the way.
      for (int h = 1; h < env.hosts; h++)
        env.write(env.hreg(h, "EDG_HREG_TRACKER"),
                  env.place(OTHER_HOST_RESERVE, "EDG_HOST_TRACKER_RESERVE") |
                  env.place(env.trackers, "EDG_HOST_TRACKER_CAP"));
      env.write(hdr("EDG_REG_INFLIGHT_LIMIT"), hdr("EDG_INFLIGHT_LIMIT_MASK"));
      env.commit();
      foreach (steps[i]) begin
        string what;
        if (steps[i] == -1) what = "EVICT_RESERVE at its reset value";
        else if (steps[i] == -2) begin
          env.write(EVICT_RESERVE_REG, 3);
          what = "EVICT_RESERVE written as 3 and not committed";
        end else begin
          env.write(EVICT_RESERVE_REG, steps[i]);
          env.commit();
          active_value = steps[i];
          what = $sformatf("EVICT_RESERVE committed as %0d", steps[i]);
        end
        env.cycles(8);
        tracker_reach(0, 0, reached);
        $display(
            "coherent_registers: %s, host 0 held %0d tracker entries on channel 0, expected %0d",
            what, reached, tracker_most(active_value));
        if (reached != tracker_most(active_value))
          tb_error($sformatf(
                   "%s: host 0 held %0d tracker entries on channel 0, expected %0d",
                   what,
                   reached,
                   tracker_most(
                       active_value
                   )
                   ));
      end
      env.write(EVICT_RESERVE_REG, evict_reserve_reset());
      for (int h = 1; h < env.hosts; h++)
        env.write(env.hreg(h, "EDG_HREG_TRACKER"), edg_tracker_reset(env.trackers, env.hosts));
      env.write(hdr("EDG_REG_INFLIGHT_LIMIT"), edg_inflight_limit_reset(env.trackers));
      env.commit();
    endtask

    // every filter counter of every channel against the figures given
    task expect_counters(int expected[4][FILTER_COUNTERS], string what);
      int counts[4][FILTER_COUNTERS];
      read_counters(counts);
      for (int c = 0; c < env.channels; c++)
        for (int k = 0; k < FILTER_COUNTERS; k++)
          if (counts[c][k] != expected[c][k])
            tb_error($sformatf(
                     "%s: channel %0d %s reads %0d, expected %0d",
                     what,
                     c,
                     counter_name(
                         k
                     ),
                     counts[c][k],
                     expected[c][k]
                     ));
    endtask

    // A known sequence on one line of two hosts, each step's effect on the counters from the
    // outcome table: a miss, a hit, an upgrade, a read of an owned line, a write, a WB and an EVC.
    task counted_sequence(int channel, ref int expected[4][FILTER_COUNTERS]);
      int     a;
      int     b;
      longint line;
      a = 0;
      b = env.hosts - 1;
      line = line_of(a, DECODE_INDEX, channel);
      follow(line);
      expect_response(a, OPCODE_RDS, line, '0, RESPONSE_DATA, "counted RDS of the first host");
      expected[channel][FILTER_LOOKUPS]++;
      expect_response(b, OPCODE_RDS, line, '0, RESPONSE_DATA, "counted RDS of the second host");
      expected[channel][FILTER_LOOKUPS]++;
      expected[channel][FILTER_HITS]++;
      expect_response(b, OPCODE_RDO, line, '0, RESPONSE_DATA, "counted upgrade");
      expected[channel][FILTER_LOOKUPS]++;
      expected[channel][FILTER_HITS]++;
      expected[channel][FILTER_SNOOPS]++;
      expect_response(a, OP_RD, line, '0, RESPONSE_DATA, "counted RD of an owned line");
      expected[channel][FILTER_LOOKUPS]++;
      expected[channel][FILTER_HITS]++;
      expected[channel][FILTER_SNOOPS]++;
      expected[channel][FILTER_OWNER_TRANSFERS]++;
      expect_response(a, OP_WR, line, line_data(a), RESPONSE_CMP, "counted WR of a shared line");
      expected[channel][FILTER_LOOKUPS]++;
      expected[channel][FILTER_HITS]++;
      expected[channel][FILTER_SNOOPS]++;
      expect_response(a, OPCODE_RDO, line, '0, RESPONSE_DATA, "counted RDO of an absent line");
      expected[channel][FILTER_LOOKUPS]++;
      expect_response(a, OPCODE_WB, line, line_data(a), RESPONSE_CMP, "counted WB of the owner");
      expected[channel][FILTER_LOOKUPS]++;
      expected[channel][FILTER_HITS]++;
      expect_response(a, OPCODE_EVC, line, '0, RESPONSE_CMP, "counted EVC of an absent line");
      expected[channel][FILTER_LOOKUPS]++;

      // a miss into a full set makes the oldest insert a victim, whose eviction snoops its holder
      begin
        longint lines[$];
        int     set_number;
        set_number = 3 + channel;
        for (int i = 0; i <= env.filter_ways; i++) begin
          lines.push_back(set_line(a, DECODE_INDEX, set_number, 100 + i, channel));
          follow(lines[i], 1 << a);
          expect_response(a, OPCODE_RDS, lines[i], '0, RESPONSE_DATA, "counted RDS into one set");
          expected[channel][FILTER_LOOKUPS]++;
        end
        expected[channel][FILTER_VICTIMS]++;
        expected[channel][FILTER_EVICTIONS]++;
        expected[channel][FILTER_LOOKUPS]++;
        expected[channel][FILTER_SNOOPS]++;
        env.cycles(100);
        if (env.agent[a].line_state(lines[0]) != LINE_NONE)
          tb_error($sformatf("counted victim: host %0d was not snooped for line 0x%09x", a, lines[0]));
        for (int i = 1; i <= env.filter_ways; i++) begin
          expect_response(a, OPCODE_EVC, lines[i], '0, RESPONSE_CMP, "counted EVC of the set");
          expected[channel][FILTER_LOOKUPS]++;
          expected[channel][FILTER_HITS]++;
        end
      end

      // plain traffic on the channel looks nothing up
      expect_response(a, OP_WR, line_of(a, INDEX_PRIVATE_A, channel), line_data(a), RESPONSE_CMP,
                      "plain WR beside the counted line");
      expect_response(a, OP_RD, line_of(a, INDEX_PRIVATE_A, channel), '0, RESPONSE_DATA,
                      "plain RD beside the counted line");
    endtask

    // WALK_STATUS while a release walk waits for an owner's answer, and after the release
    task release_walk_status();
      int            owners;
      int            a;
      int            b;
      int            expected;
      int            status;
      int            walk;
      int            earlier;
      longint        line;
      port_message_t seen;
      bit            found;
      string         what;
      what   = "WALK_STATUS of a release walk";
      a      = 0;
      b      = env.hosts - 1;
      owners = (1 << a) | (1 << b);
      add(owners, RELEASE_INDEX, RELEASE_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"), what);
      line = line_of(b, RELEASE_INDEX, random_below(env.channels));
      follow(line, 1 << b);
      expect_response(b, OPCODE_RDO, line, '0, RESPONSE_DATA, {what, ", RDO"});
      env.agent[b].silent_store(line);
      env.agent[b].auto_answer = 1'b0;
      earlier = port_snoops[b].size();
      setup(hdr("EDG_EXT_CMD_RELEASE"), owners, RELEASE_INDEX, 0, 1'b0, 1'b0, 1'b0, expected);
      expect_model(expected, hdr("EDG_EXT_STATUS_OK"), what);
      env.extent_issue(hdr("EDG_EXT_CMD_RELEASE"));
      wait_port_snoop(b, earlier, what, seen, found);
      env.read(WALK_STATUS_REG, walk);
      if (walk != 'h3)
        tb_error($sformatf("%s: WALK_STATUS 0x%02x while the walk waits, expected 0x03", what, walk));
      if (found) answer_at(b, seen, cycle_now + 1);
      env.agent[b].auto_answer = 1'b1;
      env.extent_wait(hdr("EDG_EXT_CMD_RELEASE"), owners, RELEASE_INDEX, 0, expected, status);
      note_map(hdr("EDG_EXT_CMD_RELEASE"), owners, RELEASE_INDEX, 0, status);
      env.expect_register(WALK_STATUS_REG, 0, "WALK_STATUS after the release");
    endtask

    task registers();
      int value;
      int expected[4][FILTER_COUNTERS];
      int all;
      all = (1 << env.hosts) - 1;
      env.quiet_settings();
      env.bring_up();
      watch_ports();

      // build and reset values
      env.expect_register(hdr("EDG_REG_BUILD"), build_value(), "BUILD");
      if (env.hosts == 8 && env.channels == 4 && env.trackers == 192 && build_value() != 'h2002C048)
        tb_error("the large build's BUILD value differs from the specification's 0x2002C048");
      if (env.hosts == 2 && env.channels == 1 && env.trackers == 64 && build_value() != 'h08024012)
        tb_error("the small build's BUILD value differs from the specification's 0x08024012");
      env.expect_register(SNOOP_TIMEOUT_REG, SNOOP_TIMEOUT_RESET, "SNOOP_TIMEOUT");
      env.expect_register(EVICT_RESERVE_REG, evict_reserve_reset(), "EVICT_RESERVE");
      env.expect_register(WALK_STATUS_REG, 0, "WALK_STATUS");
      env.expect_register(SNOOP_TIMEOUTS_REG, 0, "SNOOP_TIMEOUTS");
      foreach (expected[c, k]) expected[c][k] = 0;
      expect_counters(expected, "after reset");
      for (int h = 0; h < env.hosts; h++) begin
        int clearing;
        host_clearing(h, clearing);
        if (clearing != 0) tb_error($sformatf("host %0d STATUS.clearing is set after reset", h));
      end

      // fields, pending copies and read-only registers
      env.write(SNOOP_TIMEOUT_REG, -1);
      env.expect_register(SNOOP_TIMEOUT_REG, SNOOP_TIMEOUT_FIELD,
                          "SNOOP_TIMEOUT written with ones");
      env.write(SNOOP_TIMEOUT_REG, 0);
      env.expect_register(SNOOP_TIMEOUT_REG, 0, "SNOOP_TIMEOUT written as 0");
      env.write(SNOOP_TIMEOUT_REG, SNOOP_TIMEOUT_RESET);
      env.write(EVICT_RESERVE_REG, -1);
      env.expect_register(EVICT_RESERVE_REG, EVICT_RESERVE_FIELD,
                          "EVICT_RESERVE written with ones");
      env.write(EVICT_RESERVE_REG, 0);
      env.expect_register(EVICT_RESERVE_REG, 0, "EVICT_RESERVE written as 0");
      env.commit();
      env.expect_register(EVICT_RESERVE_REG, 0, "EVICT_RESERVE committed as 0");
      env.write(EVICT_RESERVE_REG, evict_reserve_reset());
      env.commit();
      env.write(WALK_STATUS_REG, -1);
      env.expect_register(WALK_STATUS_REG, 0, "WALK_STATUS after a write");
      env.write(SNOOP_TIMEOUTS_REG, -1);
      env.expect_register(SNOOP_TIMEOUTS_REG, 0, "SNOOP_TIMEOUTS after a write");
      for (int c = 0; c < env.channels; c++) begin
        env.write(filter_reg(c, FILTER_LOOKUPS), -1);
        env.expect_register(filter_reg(c, FILTER_LOOKUPS), 0, "FILTER_LOOKUPS after a write");
      end
      env.check_unmapped(FILTER_BLOCK + 'h1C);
      if (env.channels < 4) env.check_unmapped(filter_reg(env.channels, FILTER_LOOKUPS));

      // the active EVICT_RESERVE in the shared tracker pool
      evict_reserve_in_use();

      // the counters after a known sequence on each channel, plain traffic beside it
      add(all, DECODE_INDEX, DECODE_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"), "registers");
      edg_model_coherent_ordered(1);
      for (int c = 0; c < env.channels; c++) counted_sequence(c, expected);
      env.cycles(50);
      expect_counters(expected, "after the counted sequences");
      // the model evicts every victim once, so its victims stand for its evictions
      for (int c = 0; c < env.channels; c++)
        for (int k = FILTER_LOOKUPS; k <= FILTER_OWNER_TRANSFERS; k++) begin
          longint modelled;
          modelled = edg_model_filter_count(c, k == FILTER_EVICTIONS ? FILTER_VICTIMS : k);
          if (modelled != longint'(expected[c][k]))
            tb_error($sformatf(
                     "channel %0d %s: the model counts %0d, the outcome table gives %0d",
                     c,
                     counter_name(
                         k
                     ),
                     modelled,
                     expected[c][k]
                     ));
        end
      env.expect_register(WALK_STATUS_REG, 0, "WALK_STATUS after coherent traffic");

      // the model follows commits in order and has no walk, so it leaves the release alone
      edg_model_coherent_ordered(0);
      release_walk_status();
      for (int h = 0; h < env.hosts; h++) begin
        int clearing;
        host_clearing(h, clearing);
        if (clearing != 0)
          tb_error($sformatf("host %0d STATUS.clearing is set without a fatal", h));
      end
      env.expect_register(SNOOP_TIMEOUTS_REG, 0, "SNOOP_TIMEOUTS without a snoop timeout");
      env.finish("coherent_registers");
    endtask

    // the pair of hosts that the directed cases use, and plain traffic on every other host
    function void pair_hosts(output int a, output int b);
      a = 0;
      b = env.hosts - 1;
      for (int h = 1; h < env.hosts - 1; h++) env.random_traffic(h, 1'b1, 300);
    endfunction

    task coherent_bring_up(string what);
      env.quiet_settings();
      env.bring_up();
      watch_ports();
      add((1 << env.hosts) - 1, DECODE_INDEX, DECODE_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"), what);
    endtask

    // active falls in the first or second cycle after the cycle of the offending message
    task expect_fall(int host, longint fatal_cycle, string what);
      if (inactive_from[host] < fatal_cycle + 1 || inactive_from[host] > fatal_cycle + 2)
        tb_error($sformatf(
                 "%s: message at the port in cycle %0d, host %0d active low from %0d",
                 what,
                 fatal_cycle,
                 host,
                 inactive_from[host]
                 ));
    endtask

    // The last answer of the host is the offending one. The others are served meanwhile, and the
    // host is restarted after its walk.
    task fatal_case_end(int host, int downs, int cause, string what);
      longint answered_before[8];
      note_answered(answered_before);
      wait_down(host, downs, 3000);
      if (port_answers[host].size() == 0)
        tb_error($sformatf("%s: no answer left host %0d", what, host));
      else expect_fall(host, port_answers[host][$].cycle, what);
      env.cycles(1000);
      expect_others_served(1 << host, answered_before, 20, what);
      fatal_then_restart(host, cause, what);
    endtask

    // an answer that names no snoop outstanding to its host
    task stray_answer(int host, int opcode, int snoop_id, string what);
      int downs;
      $display("coherent_answer_errors: %s, host %0d snoop ID 0x%03x", what, host, snoop_id);
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, h != host, 300);
      env.wait_idle(host);
      env.cycles(20);
      downs = env.agent[host].went_down;
      env.agent[host].expect_down = 1'b1;
      env.agent[host].push_answer(opcode, snoop_id, line_data(host));
      fatal_case_end(host, downs, CAUSE_UNEXPECTED_ANSWER, what);
      expect_snoop_timeouts(what);
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b0);
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h);
    endtask

    // host a holds or owns a fresh line, and b's request snoops it with a's answer withheld
    task snooped_line(int a, int b, int channel, int hold_op, int request_op, int snoop_opcode,
                      string what, output longint line, output port_message_t seen,
                      output bit found);
      int earlier;
      line = line_of(a, DECODE_INDEX, channel);
      follow(line);
      expect_response(a, hold_op, line, '0, RESPONSE_DATA, {what, ", first request"});
      if (hold_op == OPCODE_RDO) env.agent[a].silent_store(line);
      env.agent[a].auto_answer = 1'b0;
      earlier = port_snoops[a].size();
      env.agent[b].push(request_op, line);
      wait_port_snoop(a, earlier, what, seen, found);
      env.cycles(1);
      env.agent[a].auto_answer = 1'b1;
      if (found) check_snoop(a, seen, snoop_opcode, line, what);
    endtask

    // a second answer to one snoop
    task second_answer(int a, int b, int channel);
      longint        line;
      port_message_t seen;
      bit            found;
      int            downs;
      string         what;
      what = "a second answer to one snoop";
      snooped_line(a, b, channel, OPCODE_RDS, OPCODE_RDO, RESPONSE_SNP_INV, what, line, seen,
                   found);
      if (!found) return;
      answer_at(a, seen, cycle_now + 1);
      env.wait_idle(b);
      env.cycles(10);
      if (answer_opcode(a, seen.snoop_id, seen.cycle) != OPCODE_SNP_ACK)
        tb_error($sformatf(
                 "%s: the holder answered with opcode %0d",
                 what,
                 answer_opcode(
                     a, seen.snoop_id, seen.cycle
                 )
                 ));
      downs = env.agent[a].went_down;
      env.agent[a].expect_down = 1'b1;
      env.agent[a].push_answer(OPCODE_SNP_ACK, seen.snoop_id);
      fatal_case_end(a, downs, CAUSE_UNEXPECTED_ANSWER, what);
      expect_snoop_timeouts(what);
    endtask

    // the requester answers the snoop that its own request sent to another host
    task requester_answer(int a, int b, int channel);
      longint        line;
      port_message_t seen;
      bit            found;
      int            downs;
      int            fatal;
      int            cause;
      int            active;
      int            outstanding;
      string         what;
      what = "an answer naming another host's snoop";
      snooped_line(a, b, channel, OPCODE_RDS, OPCODE_RDO, RESPONSE_SNP_INV, what, line, seen,
                   found);
      if (!found) return;
      downs = env.agent[b].went_down;
      env.agent[b].expect_down = 1'b1;
      env.agent[b].push_answer(OPCODE_SNP_ACK, seen.snoop_id);
      wait_down(b, downs, 200);
      expect_fall(b, port_answers[b][$].cycle, what);
      answer_at(a, seen, cycle_now + 1);
      env.cycles(50);
      host_status(a, fatal, cause, active, outstanding);
      if (fatal != 0 || active != 1)
        tb_error($sformatf("%s: the snooped host %0d has fatal %0d cause %0d", what, a, fatal, cause
                 ));
      fatal_then_restart(b, CAUSE_UNEXPECTED_ANSWER, what);
      expect_snoop_timeouts(what);
    endtask

    // An owner answers without data. Its line is lost, so the reader gets it poisoned and a poison
    // write keeps it so in memory.
    task owner_without_data(int a, int b, int channel);
      longint        line;
      port_message_t seen;
      bit            found;
      int            downs;
      int            poisoned;
      int            poisoned_after;
      string         what;
      what = "an owner's answer without data";
      line = line_of(a, DECODE_INDEX, channel);
      channel = edg_channel_of(pool_of(a, line));
      filter_count(channel, FILTER_POISONED_LINES, poisoned);
      snooped_line(a, b, channel, OPCODE_RDO, OP_RD, RESPONSE_SNP_DATA, what, line, seen, found);
      if (!found) return;
      downs = env.agent[a].went_down;
      env.agent[a].expect_down = 1'b1;
      env.agent[a].push_answer(OPCODE_SNP_ACK, seen.snoop_id);
      env.wait_idle(b);
      if (env.agent[b].last_opcode != RESPONSE_DATA || env.agent[b].last_poison != 1)
        tb_error($sformatf(
                 "%s: the read of the lost line gave opcode %0d poison %0d, expected DATA with poison",
                 what,
                 env.agent[b].last_opcode,
                 env.agent[b].last_poison
                 ));
      fatal_case_end(a, downs, CAUSE_ANSWER_KIND, what);
      expect_snoop_timeouts(what);
      expect_response(b, OP_RD, line, '0, RESPONSE_DATA, {what, ", a later read"});
      if (env.agent[b].last_poison != 1)
        tb_error($sformatf("%s: a later read of the lost line is not poisoned", what));
      filter_count(channel, FILTER_POISONED_LINES, poisoned_after);
      if (poisoned_after != poisoned + 1)
        tb_error($sformatf(
                 "%s: POISONED_LINES of channel %0d went from %0d to %0d",
                 what,
                 channel,
                 poisoned,
                 poisoned_after
                 ));
    endtask

    // a holder answers with data, and the upgrade still reads memory unpoisoned
    task holder_with_data(int a, int b, int channel);
      longint        line;
      port_message_t seen;
      bit            found;
      int            downs;
      string         what;
      what = "a holder's answer with data";
      snooped_line(a, b, channel, OPCODE_RDS, OPCODE_RDO, RESPONSE_SNP_INV, what, line, seen,
                   found);
      if (!found) return;
      downs = env.agent[a].went_down;
      env.agent[a].expect_down = 1'b1;
      env.agent[a].push_answer(OPCODE_SNP_DATA_ACK, seen.snoop_id, line_data(a));
      env.wait_idle(b);
      if (env.agent[b].last_opcode != RESPONSE_DATA || env.agent[b].last_poison != 0)
        tb_error($sformatf(
                 "%s: the upgrade gave opcode %0d poison %0d, expected DATA without poison",
                 what,
                 env.agent[b].last_opcode,
                 env.agent[b].last_poison
                 ));
      fatal_case_end(a, downs, CAUSE_ANSWER_KIND, what);
      expect_snoop_timeouts(what);
      expect_response(b, OPCODE_WB, line, '0, RESPONSE_CMP, {what, ", the new owner's WB"});
    endtask

    // hosts made fatal with cause 10 since reset, one per host, whatever the other causes
    task expect_snoop_timeouts(string what);
      int value;
      env.read(SNOOP_TIMEOUTS_REG, value);
      if (value != snoop_timeouts_expected)
        tb_error($sformatf("%s: SNOOP_TIMEOUTS reads %0d, expected %0d", what, value,
                           snoop_timeouts_expected));
    endtask

    task set_snoop_timeout(int cycles_written, bit apply);
      env.write(SNOOP_TIMEOUT_REG, cycles_written);
      if (apply) env.commit();
      env.cycles(8);
    endtask

    // A snoop left unanswered: the host is fatal after s + T and no later than s + 2T + 3, so
    // active falls in the cycles from s + T + 2 to s + 2T + 5.
    task unanswered(int a, int b, int channel, longint timeout, string what);
      longint        line;
      port_message_t seen;
      bit            found;
      int            downs;
      longint        earliest;
      longint        latest;
      downs = env.agent[a].went_down;
      snooped_line(a, b, channel, OPCODE_RDS, OPCODE_RDO, RESPONSE_SNP_INV, what, line, seen,
                   found);
      if (!found) return;
      env.agent[a].expect_down = 1'b1;
      wait_down(a, downs, int'(2 * timeout + 200));
      earliest = seen.cycle + timeout + 2;
      latest   = seen.cycle + 2 * timeout + 5;
      $display("coherent_answer_errors: %s, snoop at %0d, active low from %0d, bounds %0d to %0d",
               what, seen.cycle, inactive_from[a], earliest, latest);
      if (inactive_from[a] < earliest || inactive_from[a] > latest)
        tb_error($sformatf(
                 "%s: snoop at cycle %0d, active low from %0d, outside %0d to %0d",
                 what,
                 seen.cycle,
                 inactive_from[a],
                 earliest,
                 latest
                 ));
      env.wait_idle(b);
      if (env.agent[b].last_opcode != RESPONSE_DATA || env.agent[b].last_poison != 0)
        tb_error($sformatf(
                 "%s: the upgrade gave opcode %0d poison %0d, expected DATA",
                 what,
                 env.agent[b].last_opcode,
                 env.agent[b].last_poison
                 ));
      fatal_then_restart(a, CAUSE_SNOOP_TIMEOUT, what);
      snoop_timeouts_expected++;
      expect_snoop_timeouts({what, ", after the restart"});
    endtask

    // a snoop answered after a chosen wait, which must not make its host fatal
    task answered_late(int a, int b, int channel, longint wait_cycles, string what);
      longint        line;
      longint        cycle;
      port_message_t seen;
      bit            found;
      int            downs;
      downs = env.agent[a].went_down;
      snooped_line(a, b, channel, OPCODE_RDS, OPCODE_RDO, RESPONSE_SNP_INV, what, line, seen,
                   found);
      if (!found) return;
      answer_at(a, seen, seen.cycle + wait_cycles);
      env.wait_idle(b);
      env.cycles(100);
      if (!answer_seen(a, seen.snoop_id, seen.cycle, cycle))
        tb_error($sformatf("%s: the answer never left host %0d", what, a));
      else if (cycle != seen.cycle + wait_cycles)
        tb_error($sformatf(
                 "%s: the answer left in cycle %0d, %0d after the snoop, not %0d",
                 what,
                 cycle,
                 cycle - seen.cycle,
                 wait_cycles
                 ));
      if (env.agent[a].went_down != downs || !env.agent[a].active)
        tb_error($sformatf("%s: host %0d went inactive", what, a));
      expect_snoop_timeouts(what);
      $display("coherent_answer_errors: %s, answered %0d cycles after the snoop", what,
               cycle - seen.cycle);
    endtask

    task snoop_timeouts(int a, int b);
      longint timeout;
      timeout = 300;
      set_snoop_timeout(int'(timeout), 1'b1);
      unanswered(a, b, 0, timeout, "a snoop never answered");
      answered_late(a, b, env.channels - 1, timeout, "a snoop answered at the timeout");

      // a pending value waits for COMMIT, and 0 disables the check
      set_snoop_timeout(0, 1'b1);
      set_snoop_timeout(60, 1'b0);
      answered_late(a, b, 0, 3000, "a snoop answered after 3000 cycles with the check disabled");
      env.commit();
      env.cycles(8);
      unanswered(a, b, env.channels - 1, 60, "a snoop never answered after COMMIT");
      set_snoop_timeout(SNOOP_TIMEOUT_RESET, 1'b1);
    endtask

    task answer_errors();
      int     a;
      int     b;
      longint answered_before[8];
      coherent_bring_up("coherent_answer_errors");
      snoop_timeouts_expected = 0;
      expect_snoop_timeouts("coherent_answer_errors, after reset");
      pair_hosts(a, b);
      probe(a, OP_RD, (longint'(INDEX_UNMAPPED) << 24) | longint'(env.random_offset()),
            ERROR_UNMAPPED, "an error logged before the fatal causes");
      probe(b, OP_WR, (longint'(INDEX_UNMAPPED) << 24) | longint'(env.random_offset()),
            ERROR_UNMAPPED, "an error logged before the fatal causes");
      note_answered(answered_before);
      stray_answer(a, OPCODE_SNP_ACK, (random_below(env.channels) << 8) | random_below(env.trackers
                   ), "SNP_ACK with no snoop");
      stray_answer(b, OPCODE_SNP_DATA_ACK, (random_below(env.channels) << 8) | random_below(
                   env.trackers), "SNP_DATA_ACK with no snoop");
      stray_answer(a, OPCODE_SNP_ACK, env.trackers + random_below(256 - env.trackers),
                   "an entry the build lacks");
      if (env.channels < 4)
        stray_answer(b, OPCODE_SNP_ACK, ((env.channels + random_below(4 - env.channels
                     )) << 8) | random_below(env.trackers), "a channel the build lacks");
      pair_hosts(a, b);
      second_answer(a, b, random_below(env.channels));
      requester_answer(a, b, random_below(env.channels));
      owner_without_data(a, b, random_below(env.channels));
      holder_with_data(a, b, random_below(env.channels));
      snoop_timeouts(a, b);
      expect_others_served((1 << a) | (1 << b), answered_before, 200, "coherent_answer_errors");
      if (snoop_timeouts_expected != 2)
        tb_error($sformatf("coherent_answer_errors: %0d snoop timeouts made, expected 2",
                           snoop_timeouts_expected));
      expect_snoop_timeouts("coherent_answer_errors, at the end");
      env.finish("coherent_answer_errors");
    endtask

    // Host a owns three lines in the lowest sets of channel 0, and the poison writes of the first
    // two are held at memory, so its walk waits for a victim slot with STATUS.clearing set.
    task fatal_host();
      int                    a;
      int                    b;
      int                    downs;
      int                    held            [4];
      int                    poisoned;
      int                    poisoned_after;
      int                    evictions;
      int                    victims;
      int                    victims_after;
      int                    evictions_after;
      int                    walk;
      int                    fatal;
      int                    cause;
      int                    active;
      int                    outstanding;
      int                    clearing;
      int                    ups;
      int                    earlier;
      longint                owned           [3];
      longint                shared_line;
      longint                given_back;
      longint                fetched         [2];
      longint                late_line;
      bit            [511:0] given_back_data;
      port_message_t         seen;
      bit                    found;
      string                 what;
      what = "coherent_fatal_host";
      coherent_bring_up(what);

      // the fatal host is the last one, so that WALK_STATUS.host cannot read 0 by chance
      pair_hosts(b, a);
      foreach (owned[i]) begin
        owned[i] = set_line(a, DECODE_INDEX, i + 1, 1 + random_below(64), 0);
        follow(owned[i]);
        expect_response(a, OPCODE_RDO, owned[i], '0, RESPONSE_DATA, {what, ", RDO of an owned line"
                        });
        env.agent[a].silent_store(owned[i]);
      end
      shared_line = set_line(a, DECODE_INDEX, 8, 1 + random_below(64), 0);
      given_back  = set_line(a, DECODE_INDEX, 9, 1 + random_below(64), 0);
      fetched[0]  = set_line(a, DECODE_INDEX, 10, 1 + random_below(64), 0);
      fetched[1]  = set_line(a, DECODE_INDEX, 11, 1 + random_below(64), 0);
      late_line   = set_line(a, DECODE_INDEX, 12, 1 + random_below(64), 0);
      follow(shared_line);
      follow(given_back);
      follow(fetched[0]);
      follow(fetched[1]);
      follow(late_line);
      expect_response(a, OPCODE_RDS, shared_line, '0, RESPONSE_DATA, {
                      what, ", RDS of the shared line"});
      expect_response(b, OPCODE_RDS, shared_line, '0, RESPONSE_DATA, {what, ", second RDS"});
      expect_response(a, OPCODE_RDO, given_back, '0, RESPONSE_DATA, {
                      what, ", RDO of the line given back"});
      env.agent[a].silent_store(given_back);
      given_back_data = env.agent[a].cache_get(given_back).data;
      filter_count(0, FILTER_POISONED_LINES, poisoned);
      filter_count(0, FILTER_EVICTIONS, evictions);
      filter_count(0, FILTER_VICTIMS, victims);

      // the WB, RDO and RDS wait behind held address channels when the link falls
      edg_mem_hold_line(0, pool_of(a, owned[0]));
      edg_mem_hold_line(0, pool_of(a, owned[1]));
      edg_mem_hold(0, cycle_now + 150);
      env.agent[a].push(OPCODE_WB, given_back);
      env.agent[a].push(OPCODE_RDO, fetched[0]);
      env.agent[a].push(OPCODE_RDS, fetched[1]);
      wait_sent(a, what);
      env.cycles(2);
      downs = env.agent[a].went_down;
      env.agent[a].violation = VIOLATE_LINK_DOWN;
      wait_down(a, downs, 100);
      host_clearing(a, clearing);
      if (clearing != 1)
        tb_error($sformatf("%s: STATUS.clearing is not set after the fatal cycle", what));

      // a restart while clearing is ignored, also with nothing outstanding
      env.agent[a].rearm();
      wait_drained(a);
      host_clearing(a, clearing);
      if (clearing != 1)
        tb_error($sformatf("%s: STATUS.clearing fell while two poison evictions were held", what));
      ups = env.agent[a].came_up;
      env.write(env.hreg(a, "EDG_HREG_CTRL"), hdr("EDG_HOST_CTRL_RESTART_MASK"));
      env.cycles(50);
      host_status(a, fatal, cause, active, outstanding);
      if (fatal != 1 || active != 0 || env.agent[a].came_up != ups)
        tb_error(
            $sformatf(
            "%s: a restart while clearing was taken (fatal %0d active %0d)", what, fatal, active));
      env.read(WALK_STATUS_REG, walk);
      if (walk != (1 | (WALK_REASON_FATAL << 1) | (a << 4)))
        tb_error($sformatf("%s: WALK_STATUS 0x%02x while the fatal host's walk waits", what, walk));
      held[0] = 2;
      for (int c = 1; c < 4; c++) held[c] = 0;
      wait_held(held, what);
      $display("%s: host %0d fatal, clearing and not restarted until cycle %0d", what, a,
               cycle_now);
      edg_mem_release_held(0, cycle_now + 1);
      fatal_then_restart(a, hdr("EDG_FATAL_LINK_DOWN"), what);

      // the owned lines are poisoned, the WB landed, and the walk took the host off the shared line
      foreach (owned[i]) begin
        expect_response(b, OP_RD, owned[i], '0, RESPONSE_DATA, {what, ", read of a lost line"});
        if (env.agent[b].last_poison != 1)
          tb_error($sformatf(
                   "%s: line 0x%09x owned by the fatal host reads unpoisoned", what, owned[i]));
      end
      expect_read(b, OP_RD, given_back, given_back_data, {what, ", read of the line given back"});
      if (env.agent[b].last_poison != 0)
        tb_error($sformatf("%s: the line given back is poisoned", what));
      expect_response(b, OP_RD, fetched[0], '0, RESPONSE_DATA, {
                      what, ", read of the line fetched for ownership"});
      $display("%s: the line the fatal host fetched for ownership reads with poison %0d", what,
               env.agent[b].last_poison);
      expect_response(b, OP_RD, fetched[1], '0, RESPONSE_DATA, {
                      what, ", read of the line fetched shared"});
      if (env.agent[b].last_poison != 0)
        tb_error($sformatf("%s: the line the fatal host fetched shared is poisoned", what));
      filter_count(0, FILTER_POISONED_LINES, poisoned_after);
      filter_count(0, FILTER_EVICTIONS, evictions_after);
      filter_count(0, FILTER_VICTIMS, victims_after);
      if (evictions_after - evictions < 3 || victims_after - victims < 3)
        tb_error($sformatf(
                 "%s: EVICTIONS of channel 0 rose by %0d and FILTER_VICTIMS by %0d for three owned lines",
                 what,
                 evictions_after - evictions,
                 victims_after - victims
                 ));
      env.expect_register(WALK_STATUS_REG, 0, "WALK_STATUS after the fatal host's walk");
      if (poisoned_after - poisoned != 3 && poisoned_after - poisoned != 4)
        tb_error($sformatf(
                 "%s: POISONED_LINES of channel 0 rose by %0d, expected 3, or 4 with the fetched line",
                 what,
                 poisoned_after - poisoned
                 ));
      earlier = port_snoops[a].size();
      expect_response(b, OPCODE_RDO, shared_line, '0, RESPONSE_DATA, {
                      what, ", upgrade of the shared line"});
      if (port_snoops[a].size() != earlier)
        tb_error($sformatf("%s: the restarted host was snooped for a line it held before", what));

      // a line it takes afterwards is snooped again
      expect_response(a, OPCODE_RDS, late_line, '0, RESPONSE_DATA, {what, ", RDS after the restart"
                      });
      env.agent[b].push(OPCODE_RDO, late_line);
      wait_port_snoop(a, earlier, what, seen, found);
      if (found)
        check_snoop(a, seen, RESPONSE_SNP_INV, late_line, {what, ", snoop after the restart"});
      env.wait_idle(b);
      env.finish(what);
    endtask

    // nothing reaches the restarted host that was meant for it before its fall
    function void expect_quiet_since(int host, int snoops, int responses, string what);
      for (int i = snoops; i < port_snoops[host].size(); i++)
        tb_error($sformatf(
                 "%s: restarted host %0d got snoop opcode %0d ID 0x%03x for line 0x%09x in cycle %0d",
                 what,
                 host,
                 port_snoops[host][i].opcode,
                 port_snoops[host][i].snoop_id,
                 port_snoops[host][i].line,
                 port_snoops[host][i].cycle
                 ));
      for (int i = responses; i < port_responses[host].size(); i++)
        tb_error($sformatf(
                 "%s: restarted host %0d got a response in cycle %0d without a request",
                 what,
                 host,
                 port_responses[host][i]
                 ));
    endfunction

    // the request that snooped the fallen host ends with DATA of memory's line, or CMP
    task expect_snooper_done(int host, int op, string what);
      int opcode;
      opcode = op == OP_WR ? RESPONSE_CMP : RESPONSE_DATA;
      env.wait_idle(host);
      if (env.agent[host].last_opcode != opcode || env.agent[host].last_poison != 0)
        tb_error($sformatf(
                 "%s: host %0d opcode %0d answered opcode %0d poison %0d, expected opcode %0d",
                 what,
                 host,
                 op,
                 env.agent[host].last_opcode,
                 env.agent[host].last_poison,
                 opcode
                 ));
    endtask

    // Restart writes from the fall on, so the first cycle in which a restart can be taken is
    // found. Writes that come too early are ignored.
    task restart_at_once(int host, string what);
      int     ups;
      int     fatal;
      int     cause;
      int     active;
      int     outstanding;
      longint start;
      env.agent[host].rearm();
      ups   = env.agent[host].came_up;
      start = cycle_now;
      while (env.agent[host].came_up == ups) begin
        env.write(env.hreg(host, "EDG_HREG_CTRL"), hdr("EDG_HOST_CTRL_RESTART_MASK"));
        if (cycle_now - start > 20000) begin
          tb_error($sformatf("%s: host %0d was not restarted within 20000 cycles", what, host));
          break;
        end
      end
      $display("%s: host %0d active again %0d cycles after active fell", what, host,
               cycle_now - inactive_from[host]);
      host_status(host, fatal, cause, active, outstanding);
      if (fatal != 0 || cause != 0 || active != 1)
        tb_error($sformatf("%s: host %0d STATUS fatal %0d cause %0d active %0d after restart", what,
                           host, fatal, cause, active));
      env.write(hdr("EDG_REG_IRQ_STATUS"), hdr("EDG_IRQ_HOST_FATAL"));
      expect_error_log(host, what);
    endtask

    task restart_fallen(int host, bit at_once, string what);
      if (at_once) restart_at_once(host, what);
      else fatal_then_restart(host, hdr("EDG_FATAL_LINK_DOWN"), what);
    endtask

    // Host a holds the line and has no response credit left, so b's request leaves its snoop
    // staged with a DATA of a's own ahead of it. The link then falls and a is restarted. A WR
    // leaves the line absent, so the walk finds an empty filter and the restart comes at once.
    task staged_snoop_restart(int a, int b, int channel, int op, bit at_once, string what);
      longint line;
      int     credits;
      int     downs;
      int     snoops;
      int     responses;
      line = line_of(a, DECODE_INDEX, channel);
      follow(line);
      expect_response(a, OPCODE_RDS, line, '0, RESPONSE_DATA, {what, ", RDS"});

      // the pool spends every response credit it holds and gets no more
      env.agent[a].rsp_credit_target = 0;
      env.cycles(2);
      credits = env.agent[a].pool_rsp_credits;
      for (int i = 0; i < credits; i++)
      env.agent[a].push(OP_RD, line_of(a, INDEX_PRIVATE_A, random_below(env.channels)));
      env.wait_idle(a);
      if (env.agent[a].pool_rsp_credits != 0)
        tb_error($sformatf("%s: the pool still holds %0d response credits of host %0d", what,
                           env.agent[a].pool_rsp_credits, a));
      env.agent[a].push(OP_RD, line_of(a, INDEX_PRIVATE_A, channel));
      wait_sent(a, what);
      snoops = port_snoops[a].size();
      env.agent[b].push(op, line);
      env.cycles(60);
      if (port_snoops[a].size() != snoops)
        tb_error($sformatf("%s: host %0d got a snoop without a response credit", what, a));

      downs = env.agent[a].went_down;
      env.agent[a].violation = VIOLATE_LINK_DOWN;
      wait_down(a, downs, 100);
      fork
        restart_fallen(a, at_once, what);
        expect_snooper_done(b, op, what);
      join
      snoops    = port_snoops[a].size();
      responses = port_responses[a].size();
      env.cycles(400);
      expect_quiet_since(a, snoops, responses, what);
      give_back(b, op, line, what);
    endtask

    // an owned line goes back, so the next host's walk meets an empty filter
    task give_back(int host, int op, longint line, string what);
      if (op == OPCODE_RDO)
        expect_response(host, OPCODE_WB, line, '0, RESPONSE_CMP, {what, ", WB of the line"});
    endtask

    // Host a holds the line, and b's request commits behind b's own RD, which memory holds. Its
    // snoop of a is planned but not ready when a falls, and its predecessor wakes it only after a
    // has been restarted.
    task planned_snoop_restart(int a, int b, int channel, int op, bit at_once, string what);
      longint line;
      int     held     [4];
      int     downs;
      int     snoops;
      int     responses;
      line = line_of(a, DECODE_INDEX, channel);
      follow(line);
      expect_response(a, OPCODE_RDS, line, '0, RESPONSE_DATA, {what, ", RDS"});
      channel = edg_channel_of(pool_of(a, line));
      foreach (held[c]) held[c] = 0;
      held[channel] = 1;
      edg_mem_hold_line(channel, pool_of(a, line));
      env.agent[b].push(OP_RD, line);
      wait_held(held, what);
      snoops = port_snoops[a].size();
      env.agent[b].push(op, line);
      wait_sent(b, what);
      env.cycles(40);
      if (port_snoops[a].size() != snoops)
        tb_error($sformatf("%s: host %0d was snooped before the predecessor ended", what, a));

      downs = env.agent[a].went_down;
      env.agent[a].violation = VIOLATE_LINK_DOWN;
      wait_down(a, downs, 100);
      restart_fallen(a, at_once, what);
      snoops    = port_snoops[a].size();
      responses = port_responses[a].size();
      env.cycles(100);
      $display("%s: host %0d restarted, the held read let go in cycle %0d", what, a, cycle_now);
      edg_mem_release_held(channel, cycle_now + 1);
      expect_snooper_done(b, op, what);
      env.cycles(200);
      expect_quiet_since(a, snoops, responses, what);
      give_back(b, op, line, what);
    endtask

    task fatal_restart();
      int    a;
      int    b;
      string what;
      what = "coherent_fatal_restart";
      coherent_bring_up(what);
      pair_hosts(a, b);
      for (int round = 0; round < 2; round++) begin
        int first;
        int second;
        first  = round == 0 ? a : b;
        second = round == 0 ? b : a;
        planned_snoop_restart(first, second, random_below(env.channels), OP_WR, 1'b1, $sformatf(
                              "%s, host %0d, WR's snoop planned, restart at once", what, first));
        staged_snoop_restart(first, second, random_below(env.channels), OP_WR, 1'b1, $sformatf(
                             "%s, host %0d, WR's snoop staged, restart at once", what, first));
        planned_snoop_restart(first, second, random_below(env.channels), OPCODE_RDO, 1'b0,
                              $sformatf("%s, host %0d, RDO's snoop planned", what, first));
        staged_snoop_restart(first, second, random_below(env.channels), OPCODE_RDO, 1'b0,
                             $sformatf("%s, host %0d, RDO's snoop staged", what, first));
      end
      env.finish(what);
    endtask

    // Owners hold modified lines of the released extent on every channel. One owner sends a WB
    // around the command, and another holds its answer to the walk's snoop, which keeps the
    // entries releasing while every opcode is probed, then gives its line back by WB before it
    // answers. The owners' data must be in memory after the release.
    task coherent_release();
      int                    all;
      int                    a;
      int                    b;
      longint                racing;
      longint                withheld;
      longint                owned          [$];
      bit            [511:0] owned_data     [$];
      longint                shared_line;
      port_message_t         seen;
      bit                    withheld_found;
      bit                    release_done;
      longint                start;
      string                 what;
      what = "coherent_release";
      all  = (1 << env.hosts) - 1;
      coherent_bring_up(what);
      pair_hosts(a, b);
      for (int h = 0; h < env.hosts; h++) if (h % 3 == 1) env.random_traffic(h, 1'b0);
      add(all, RELEASE_INDEX, RELEASE_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"), what);
      for (int c = 0; c < env.channels; c++)
        for (int h = 0; h < env.hosts; h++) begin
          longint line;
          if (h != a && h != b && h % 3 != 1) continue;
          line = line_of(h, RELEASE_INDEX, c);
          follow(line);
          expect_response(h, OPCODE_RDO, line, '0, RESPONSE_DATA, {what, ", RDO of a released line"
                          });
          env.agent[h].silent_store(line);
          owned.push_back(line);
          owned_data.push_back(env.agent[h].cache_get(line).data);
        end
      racing = owned[0];
      withheld = owned[owned.size()-1];
      shared_line = line_of(a, RELEASE_INDEX, 0);
      follow(shared_line);
      expect_response(a, OPCODE_RDS, shared_line, '0, RESPONSE_DATA, {
                      what, ", RDS of a released line"});

      // the release runs beside the probes, which use no APB access
      env.agent[b].auto_answer = 1'b0;
      env.agent[a].push(OPCODE_WB, racing, '1, 1'b0, cycle_now + 10 + longint'(random_below(30)));
      release_done   = 1'b0;
      withheld_found = 1'b0;
      fork
        begin
          release_entry(all, RELEASE_INDEX, hdr("EDG_EXT_STATUS_OK"), what);
          release_done = 1'b1;
        end
        begin
          int next;
          next = port_snoops[b].size();
          while (!release_done) begin
            env.cycles(1);
            while (next < port_snoops[b].size()) begin
              if (port_snoops[b][next].line == withheld && !withheld_found) begin
                seen = port_snoops[b][next];
                withheld_found = 1'b1;
              end else answer_at(b, port_snoops[b][next], cycle_now + 1);
              next++;
            end
          end
        end
      join_none
      start = cycle_now;
      while (!withheld_found && !release_done && cycle_now - start < 6000) env.cycles(1);
      if (!withheld_found)
        tb_error($sformatf("%s: the walk never snooped the owner of line 0x%09x", what, withheld));
      else begin
        check_snoop(b, seen, RESPONSE_SNP_INV, withheld, {what, ", the walk's snoop"});
        env.wait_idle(a);
        probe(a, OP_RD, line_of(a, RELEASE_INDEX, 0), ERROR_UNMAPPED, {what, ", RD while releasing"
              });
        probe(a, OP_WR, line_of(a, RELEASE_INDEX, 0), ERROR_UNMAPPED, {what, ", WR while releasing"
              });
        probe(a, OP_WRM, line_of(a, RELEASE_INDEX, 0), ERROR_UNMAPPED, {
              what, ", WRM while releasing"});
        probe(a, OPCODE_RDS, line_of(a, RELEASE_INDEX, 0), ERROR_UNMAPPED, {
              what, ", RDS while releasing"});
        probe(a, OPCODE_RDO, line_of(a, RELEASE_INDEX, 0), ERROR_UNMAPPED, {
              what, ", RDO while releasing"});
        expect_response(a, OPCODE_EVC, line_of(a, RELEASE_INDEX, 0), '0, RESPONSE_CMP, {
                        what, ", EVC while releasing"});
        expect_response(a, OPCODE_WB, line_of(a, RELEASE_INDEX, 0), line_data(a), RESPONSE_CMP, {
                        what, ", WB of a line not owned while releasing"});
        if (release_done)
          tb_error($sformatf("%s: the release ended with a snoop unanswered", what));

        // the owner gives its line back before it answers
        env.agent[b].push(OPCODE_WB, withheld);
        wait_sent(b, what);
        answer_at(b, seen, cycle_now + 1 + longint'(random_below(8)));
        $display(
            "%s: the walk's snoop of line 0x%09x reached host %0d in cycle %0d, answered from %0d",
            what, withheld, b, seen.cycle, cycle_now + 1);
      end
      start = cycle_now;
      while (!release_done && cycle_now - start < 20000) env.cycles(1);
      env.agent[b].auto_answer = 1'b1;
      for (int h = 0; h < env.hosts; h++) if (!env.agent[h].random_on) env.wait_idle(h);
      if (withheld_found && answer_opcode(b, seen.snoop_id, seen.cycle) != OPCODE_SNP_DATA_ACK)
        tb_error($sformatf("%s: the owner did not answer the walk's snoop with data", what));

      // the released lines read back through a plain mapping with the owners' data
      add(1 << a, RELEASE_INDEX, RELEASE_POOL, 1'b0, hdr("EDG_EXT_STATUS_OK"), {
          what, ", plain add after the release"});
      foreach (owned[i])
        expect_read(a, OP_RD, owned[i], owned_data[i], {
                    what, ", read of an owner's line after the release"});
      env.finish(what);
    endtask

    // A reset with coherent traffic running and a snoop withheld. In the first cycle out of reset
    // every port sends, one of them the answer to that snoop, and nothing may come of it.
    task coherent_reset();
      int            a;
      int            b;
      int            value;
      int            expected  [4] [FILTER_COUNTERS];
      longint        lines     [$];
      longint        held_line;
      port_message_t seen;
      bit            found;
      int            earlier;
      int            counts    [8];
      string         what;
      what = "coherent_reset";
      coherent_bring_up(what);
      pair_hosts(a, b);
      for (int c = 0; c < env.channels; c++)
        for (int i = 0; i < 3; i++) begin
          lines.push_back(line_of(a, DECODE_INDEX, c));
          follow(lines[$]);
        end
      for (int round = 0; round < 2; round++) begin
        for (int h = 0; h < env.hosts; h++) begin
          env.agent[h].coherent_permille = 500;
          env.random_traffic(h, 1'b1, 600);
        end
        env.cycles(1200 + random_below(600));
        for (int h = 0; h < env.hosts; h++) env.random_traffic(h, h != a && h != b, 600);
        env.wait_idle(a);
        env.wait_idle(b);

        // a snoop outstanding at the reset
        held_line = line_of(a, DECODE_INDEX, random_below(env.channels));
        follow(held_line, (1 << a) | (1 << b));
        if (env.agent[a].line_state(held_line) == LINE_NONE)
          expect_response(a, OPCODE_RDO, held_line, '0, RESPONSE_DATA, {
                          what, ", RDO before the reset"});
        env.agent[a].auto_answer = 1'b0;
        earlier = port_snoops[a].size();
        env.agent[b].push(OPCODE_RDO, held_line);
        wait_port_snoop(a, earlier, what, seen, found);
        env.cycles(random_below(20));
        env.assert_reset();
        env.cycles(3 + random_below(5));
        env.release_reset();

        // the synchronizer takes two edges, so these land in the first cycle out of reset
        env.cycles(2);
        for (int h = 0; h < env.hosts; h++) if (h != a) env.agent[h].poke = 1'b1;
        if (found)
          fork
            inject(a, OPCODE_SNP_DATA_ACK, 0, seen.snoop_id, line_data(a));
          join_none
        env.read(hdr("EDG_REG_ID"), value);
        if (value != hdr("EDG_ID_VALUE"))
          tb_error($sformatf("%s: ID reads 0x%08x after reset", what, value));
        env.agent[a].auto_answer = 1'b1;
        env.end_reset();
        env.check_reset_values();
        env.expect_register(SNOOP_TIMEOUT_REG, SNOOP_TIMEOUT_RESET, "SNOOP_TIMEOUT after reset");
        env.expect_register(EVICT_RESERVE_REG, evict_reserve_reset(), "EVICT_RESERVE after reset");
        env.expect_register(WALK_STATUS_REG, 0, "WALK_STATUS after reset");
        foreach (expected[c, k]) expected[c][k] = 0;
        expect_counters(expected, "after a reset in coherent traffic");
        check_hosts_unharmed("a message in the first cycle out of reset");
        for (int h = 0; h < env.hosts; h++) begin
          int clearing;
          host_clearing(h, clearing);
          if (clearing != 0)
            tb_error($sformatf("%s: host %0d STATUS.clearing is set after reset", what, h));
        end
        env.write(hdr("EDG_REG_IRQ_ENABLE"), hdr("EDG_IRQ_ALL"));
        env.wait_init();
        env.standard_map();
        add((1 << env.hosts) - 1, DECODE_INDEX, DECODE_POOL, 1'b1, hdr("EDG_EXT_STATUS_OK"), what);

        // no host holds a line from before the reset, so nothing is snooped for one
        foreach (counts[h]) counts[h] = h < env.hosts ? port_snoops[h].size() : 0;
        expect_response(b, OPCODE_RDO, held_line, '0, RESPONSE_DATA, {what, ", RDO after the reset"
                        });
        foreach (lines[i])
        expect_response(b, OPCODE_RDO, lines[i], '0, RESPONSE_DATA, {what, ", RDO after the reset"
                        });
        for (int h = 0; h < env.hosts; h++)
        if (port_snoops[h].size() != counts[h])
          tb_error($sformatf("%s: host %0d was snooped for a line held before the reset", what, h));
        foreach (lines[i])
        expect_response(b, OPCODE_WB, lines[i], '0, RESPONSE_CMP, {what, ", WB after the reset"});
        expect_response(b, OPCODE_WB, held_line, '0, RESPONSE_CMP, {what, ", WB after the reset"});
      end
      for (int h = 0; h < env.hosts; h++) env.random_traffic(h, 1'b1, 600);
      env.cycles(1500);
      env.finish(what);
    endtask

  endclass

endpackage
