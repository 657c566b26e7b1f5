package edg_capture_rule_tests_pkg;
  import edg_tb_pkg::*;
  import edg_env_pkg::*;
  import edg_tests_pkg::*;
  import edg_pool_tests_pkg::*;
  import edg_trace_tests_pkg::*;
  import edg_replay_tests_pkg::*;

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
  import "DPI-C" function void edg_mem_address_gate(
    input int channel,
    input int allowed
  );

  // stages of the latency tables
  localparam int PORT_TO_HEAD = 5;
  localparam int HEAD_TO_PICK = 1;
  localparam int PICK_TO_COMMIT = 1;
  localparam int COMMIT_TO_COMMAND = 5;
  localparam int PICK_TO_COMMAND = PICK_TO_COMMIT + COMMIT_TO_COMMAND;
  localparam int UNLOADED = PORT_TO_HEAD + HEAD_TO_PICK + PICK_TO_COMMAND;

  // earliest pick after the freeing R or B, start after the cut
  localparam int FREE_TO_PICK = 1;
  localparam int CUT_TO_START = 5;

  // a spill write of the log requester can take one pick and one command slot ahead of a host
  localparam int SPILL_SLACK = 2;

  localparam int MEMORY_LATENCY = 100;
  localparam longint BUCKET_MATE = 'h4008;
  localparam int PHASE_WAIT = 4000;

  localparam int SAME_LINE = 0;
  localparam int SAME_BUCKET = 1;
  localparam int OTHER_BUCKET = 2;

  // host commands of each channel as the memory side saw them
  typedef struct {
    longint line;
    bit     write;
    int     id;
    longint issued;
    longint done;
  } rule_command_t;

  rule_command_t rule_commands[4][$];
  int            rule_slot    [4][256];

  function automatic void rule_reset(int channel);
    rule_commands[channel].delete();
    for (int id = 0; id < 256; id++) rule_slot[channel][id] = -1;
  endfunction

  function automatic void rule_address(int channel, bit write, int id, longint address,
                                       longint cycle);
    rule_command_t command;
    command.line   = address >> 6;
    command.write  = write;
    command.id     = id;
    command.issued = cycle;
    command.done   = -1;
    rule_slot[channel][id] = rule_commands[channel].size();
    rule_commands[channel].push_back(command);
  endfunction

  function automatic void rule_completion(int channel, int id, longint cycle);
    int slot;
    slot = rule_slot[channel][id];
    if (slot < 0) return;
    rule_commands[channel][slot].done = cycle;
    rule_slot[channel][id] = -1;
  endfunction

  class edg_capture_rule_tests extends edg_replay_tests;
    int     channel;
    int     host_a;
    int     host_b;
    int     sent_under_rule;
    int     late_before [8];

    function new(edg_env env);
      super.new(env);
    endfunction

    virtual task run(string name);
      case (name)
        "capture_rule_commit_compare": commit_compare();
        "capture_rule_filter":         filter_lookup();
        "capture_rule_two_drops":      two_drops();
        "capture_rule_start_drain":    start_drain();
        "capture_rule_strict_issue":   strict_issue();
        default:                       super.run(name);
      endcase
    endtask

    task rule_bring_up();
      env.quiet_settings();
      edg_mem_config(MEMORY_LATENCY, 0, 0, 0);
      env.bring_up();
      set_trace_base(TRACE_EXTENT);
      capture_defaults();
      channel = random_below(env.channels);
      host_a  = random_below(env.hosts);
      host_b  = (host_a + 1 + random_below(env.hosts - 1)) % env.hosts;
      $display("capture rule: channel %0d, hosts %0d and %0d", channel, host_a, host_b);
    endtask

    // lines

    function int bucket_of(longint pool);
      return int'((pool ^ (pool >> 11) ^ (pool >> 22) ^ (pool >> 33)) & 'h7FF);
    endfunction

    function longint pool(longint line);
      return env.pool_line(host_a, line);
    endfunction

    function longint line_x();
      return random_line(host_a, INDEX_SHARED, channel);
    endfunction

    function longint bucket_mate(longint line);
      longint mate;
      mate = line ^ BUCKET_MATE;
      if (bucket_of(pool(mate)) != bucket_of(pool(line)) || edg_channel_of(pool(mate)) != channel)
        tb_error($sformatf(
                 "pool lines 0x%09x and 0x%09x: buckets 0x%03x and 0x%03x, channels %0d and %0d",
                 pool(line), pool(mate), bucket_of(pool(line)), bucket_of(pool(mate)),
                 edg_channel_of(pool(line)), edg_channel_of(pool(mate))));
      return mate;
    endfunction

    // a line of the channel in neither given line's bucket
    function longint line_apart(longint first, longint second);
      longint line;
      for (int tries = 0; tries < 64; tries++) begin
        line = line_x();
        if (bucket_of(pool(line)) != bucket_of(pool(first)) &&
            bucket_of(pool(line)) != bucket_of(pool(second)))
          return line;
      end
      tb_error("no line of another bucket found on the channel");
      return line;
    endfunction

    // requests and the memory side

    task send(int host, int op, longint line, longint when);
      env.agent[host].push(op, line, '1, 1'b0, when);
      sent_under_rule++;
    endtask

    task wait_until(longint cycle);
      while (cycle_now < cycle) env.cycles(1);
    endtask

    task mark_sends();
      for (int h = 0; h < env.hosts; h++) late_before[h] = env.agent[h].late_sends;
    endtask

    task wait_hosts(string what);
      for (int h = 0; h < env.hosts; h++) env.wait_idle(h, PHASE_WAIT);
      for (int h = 0; h < env.hosts; h++)
        if (env.agent[h].late_sends != late_before[h])
          tb_error($sformatf("%s: host %0d sent %0d requests after their placed cycle", what, h,
                             env.agent[h].late_sends - late_before[h]));
    endtask

    // the first host command to a line presented at or after a cycle
    function bit command_at(longint line, longint from, output rule_command_t command);
      longint channel_line;
      channel_line = pool(line) >> env.channel_bits;
      for (int i = 0; i < rule_commands[channel].size(); i++)
        if (rule_commands[channel][i].line == channel_line && rule_commands[channel][i].issued >= from)
        begin
          command = rule_commands[channel][i];
          return 1'b1;
        end
      return 1'b0;
    endfunction

    task find(string what, longint line, longint from, output rule_command_t command,
              output bit found);
      found = command_at(line, from, command);
      if (!found)
        tb_error($sformatf("%s: no command to pool line 0x%09x at memory from cycle %0d", what,
                           pool(line), from));
      else if (command.done < 0)
        tb_error($sformatf("%s: the command to pool line 0x%09x of cycle %0d has no R or B", what,
                           pool(line), command.issued));
    endtask

    // expectations

    task expect_placed(string what, rule_command_t command, longint port);
      if (command.issued != port + UNLOADED)
        tb_error($sformatf(
                 "%s: the first command was presented %0d cycles after its request, not %0d, so the case was not placed",
                 what, command.issued - port, UNLOADED));
    endtask

    task expect_held(string what, rule_command_t held, rule_command_t blocker);
      longint earliest;
      earliest = blocker.done + FREE_TO_PICK + PICK_TO_COMMAND;
      if (held.issued < earliest)
        tb_error($sformatf(
                 "%s: presented in cycle %0d, but the R or B in cycle %0d that frees it allows cycle %0d at the earliest",
                 what, held.issued, blocker.done, earliest));
    endtask

    task expect_unloaded(string what, rule_command_t command, longint port);
      longint latest;
      latest = port + UNLOADED + SPILL_SLACK;
      if (command.issued > latest)
        tb_error($sformatf(
                 "%s: presented %0d cycles after its request, the unloaded latency allows %0d",
                 what, command.issued - port, UNLOADED + SPILL_SLACK));
    endtask

    task rule_finish(string name);
      trace_stop();
      trace_wait_stopped(20000, name);
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), name);
      if (total_commits() != sent_under_rule)
        tb_error($sformatf("%s: %0d commits logged, %0d requests sent while capturing", name,
                           total_commits(), sent_under_rule));
      env.finish(name);
    endtask

    // One host's command to X, a second head placed after its pick, and a head of another bucket as
    // witness. A second head granted too early would stand ahead of the witness in strict issue
    // order and keep it behind X's R or B, far beyond the unloaded latency.
    task placed_pair(string what, int first_op, int second_host, int second_op, int second_kind,
                     int second_delay, bit second_waits, int witness_host, int witness_delay);
      longint        x;
      longint        second_line;
      longint        witness_line;
      longint        start;
      rule_command_t first;
      rule_command_t second;
      rule_command_t witness;
      bit            found;

      x = line_x();
      case (second_kind)
        SAME_LINE:   second_line = x;
        SAME_BUCKET: second_line = bucket_mate(x);
        default:     second_line = line_apart(x, x);
      endcase
      witness_line = line_apart(x, second_line);

      mark_sends();
      start = cycle_now + 20;
      send(host_a, first_op, x, start);
      send(second_host, second_op, second_line, start + second_delay);
      send(witness_host, OP_RD, witness_line, start + witness_delay);
      wait_hosts(what);

      find({what, ", first"}, x, start, first, found);
      if (!found) return;
      expect_placed(what, first, start);
      find({what, ", second head"}, second_line,
           second_kind == SAME_LINE ? first.issued + 1 : start, second, found);
      if (found) begin
        if (second_waits) expect_held({what, ", second head"}, second, first);
        else expect_unloaded({what, ", second head"}, second, start + second_delay);
      end
      find({what, ", witness"}, witness_line, start, witness, found);
      if (found) expect_unloaded({what, ", witness"}, witness, start + witness_delay);
      $display(
          "%s: X presented in cycle %0d with R or B in %0d, second head in %0d, witness %0d after its request",
          what, first.issued, first.done, second.issued, witness.issued - start - witness_delay);
    endtask

    // heads of X one cycle after its pick
    task commit_compare();
      rule_bring_up();
      trace_arm(1'b1, "capture_rule_commit_compare");
      env.cycles(40);
      for (int round = 0; round < 4; round++) begin
        int first_op;
        int second_op;
        first_op  = round % 2 == 0 ? OP_RD : OP_WR;
        second_op = round % 2 == 0 ? OP_WR : OP_RD;
        placed_pair($sformatf("round %0d, own next request", round), first_op, host_a, second_op,
                    SAME_LINE, 2, 1'b1, host_b, 3);
        placed_pair($sformatf("round %0d, other host", round), first_op, host_b, second_op,
                    SAME_LINE, 2, 1'b1, host_a, 3);
      end
      rule_finish("capture_rule_commit_compare");
    endtask

    // heads two cycles after the pick of X
    task filter_lookup();
      rule_bring_up();
      trace_arm(1'b1, "capture_rule_filter");
      env.cycles(40);
      for (int round = 0; round < 4; round++) begin
        int first_op;
        int second_op;
        first_op  = round % 2 == 0 ? OP_RD : OP_WR;
        second_op = round / 2 == 0 ? OP_RD : OP_WR;
        placed_pair($sformatf("round %0d, same line", round), first_op, host_b, second_op,
                    SAME_LINE, 3, 1'b1, host_a, 4);
        placed_pair($sformatf("round %0d, same bucket", round), first_op, host_b, second_op,
                    SAME_BUCKET, 3, 1'b1, host_a, 4);
        placed_pair($sformatf("round %0d, other bucket", round), first_op, host_b, second_op,
                    OTHER_BUCKET, 3, 1'b0, host_a, 4);
      end
      rule_finish("capture_rule_filter");
    endtask

    // an R and a B of one bucket in one cycle
    task two_drops();
      rule_bring_up();
      trace_arm(1'b1, "capture_rule_two_drops");
      env.cycles(40);
      for (int round = 0; round < 4; round++) begin
        string         what;
        longint        x;
        longint        read_line;
        longint        write_line;
        longint        start;
        longint        deadline;
        longint        later;
        rule_command_t read;
        rule_command_t write;
        rule_command_t again;
        bit            found;
        bit            found_write;
        what       = $sformatf("round %0d", round);
        x          = line_x();
        read_line  = round % 2 == 0 ? x : bucket_mate(x);
        write_line = round % 2 == 0 ? bucket_mate(x) : x;

        // both answers held
        edg_mem_hold_line(channel, pool(read_line));
        edg_mem_hold_line(channel, pool(write_line));
        mark_sends();
        start = cycle_now + 20;
        send(host_a, OP_RD, read_line, start);
        send(host_b, OP_WR, write_line, start + 1);
        deadline = start + UNLOADED + MEMORY_LATENCY + 400;
        while (edg_mem_held_ready(channel, cycle_now) < 2 && cycle_now < deadline) env.cycles(1);
        if (edg_mem_held_ready(channel, cycle_now) < 2)
          tb_error($sformatf("%s: %0d of the two held commands reached memory, the pair is not placed",
                             what, edg_mem_held_ready(channel, cycle_now)));
        edg_mem_release_held(channel, cycle_now + 2);
        wait_hosts(what);

        find({what, ", read"}, read_line, start, read, found);
        find({what, ", write"}, write_line, start, write, found_write);
        if (!found || !found_write) continue;
        expect_placed({what, ", read"}, read, start);
        expect_placed({what, ", write"}, write, start + 1);
        if (read.done != write.done)
          tb_error($sformatf("%s: R in cycle %0d and B in cycle %0d, not in one cycle", what,
                             read.done, write.done));

        // later heads of both lines
        mark_sends();
        later = cycle_now + 10;
        send(host_b, round < 2 ? OP_RD : OP_WR, read_line, later);
        wait_hosts({what, ", later head of the read line"});
        find({what, ", later head of the read line"}, read_line, later, again, found);
        if (found) expect_unloaded({what, ", later head of the read line"}, again, later);

        mark_sends();
        later = cycle_now + 10;
        send(host_a, round < 2 ? OP_WR : OP_RD, write_line, later);
        wait_hosts({what, ", later head of the write line"});
        find({what, ", later head of the write line"}, write_line, later, again, found);
        if (found) expect_unloaded({what, ", later head of the write line"}, again, later);
        $display("%s: R and B in cycle %0d, later heads presented at the unloaded latency", what,
                 read.done);
      end
      rule_finish("capture_rule_two_drops");
    endtask

    // A live command to X is picked three cycles before the start, and post-cut heads of X and of
    // another bucket wait when the rule begins. Host B's request is the host trigger, so the cut
    // and the start follow from the request cycles.
    task start_drain();
      longint        rule_start;
      longint        cut;
      rule_bring_up();
      for (int round = 0; round < 2; round++) begin
        string         what;
        longint        x;
        longint        y;
        longint        start;
        rule_command_t live;
        rule_command_t head;
        rule_command_t witness;
        bit            found;
        bit            found_head;
        bit            found_witness;
        what = $sformatf("capture_rule_start_drain round %0d", round);
        x    = line_x();
        y    = line_apart(x, x);

        capture_defaults();
        trace_mode      = mode(1'b0, 1'b1, 1'b0, 1'b0);
        trace_host_mask = 1 << host_b;
        trace_arm(1'b1, what);
        env.cycles(20);

        // pre-cut: arrives six cycles before the cut and is picked at the age of eight
        mark_sends();
        sent_under_rule = 0;
        start = cycle_now + 20;
        env.agent[host_a].push(round == 0 ? OP_WR : OP_RD, x, '1, 1'b0, start);
        send(host_a, OP_RD, y, start + 6);
        send(host_b, round == 0 ? OP_RD : OP_WR, x, start + 6);
        wait_hosts(what);

        trace_stop();
        trace_wait_stopped(20000, what);
        quiesce();
        trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), what);
        expect_cause(hdr("EDG_TRIGGER_HOST"), what);
        if (total_commits() != sent_under_rule)
          tb_error($sformatf("%s: %0d commits logged, %0d post-cut requests sent", what,
                             total_commits(), sent_under_rule));
        cut = edg_trace_result(-1, GLOBAL_CUT_CYCLE);
        if (cut != start + 7)
          tb_error($sformatf("%s: cut in cycle %0d, the trigger request arrived in cycle %0d", what,
                             cut, start + 7));
        rule_start = cut + CUT_TO_START;

        find({what, ", live command"}, x, start, live, found);
        if (!found) continue;
        find({what, ", head of X"}, x, live.issued + 1, head, found_head);
        find({what, ", head of another bucket"}, y, start, witness, found_witness);
        if (live.issued - PICK_TO_COMMAND >= rule_start || live.done <= rule_start)
          tb_error($sformatf(
                   "%s: the live command was picked in cycle %0d and answered in %0d, the rule began in %0d, so the case was not placed",
                   what, live.issued - PICK_TO_COMMAND, live.done, rule_start));
        if (found_head) expect_held({what, ", head of X"}, head, live);
        if (found_witness) expect_held({what, ", head of another bucket"}, witness, live);
        $display(
            "%s: live command picked in cycle %0d, rule from %0d, R or B in %0d, heads presented in %0d and %0d",
            what, live.issued - PICK_TO_COMMAND, rule_start, live.done, head.issued,
            witness.issued);
      end
      env.finish("capture_rule_start_drain");
    endtask

    // The gate opens 16 cycles after X's R or B, then every host drains and the stopped log is
    // checked against the AXI sequence.
    task open_after_answer(longint x, longint start, string what, output longint opened);
      rule_command_t first;
      longint        deadline;
      deadline = start + UNLOADED + MEMORY_LATENCY + 400;
      while (!command_at(x, start, first) || first.done < 0) begin
        if (cycle_now > deadline) break;
        env.cycles(1);
      end
      env.cycles(16);
      opened = cycle_now;
      edg_mem_address_gate(channel, -1);
      wait_hosts(what);

      trace_wait_stopped(20000, what);
      quiesce();
      trace_verify(1'b1, hdr("EDG_STOP_COMMAND"), what);
    endtask

    // X and Y committed under the rule, a second X after it and woken while Y waits at the gate
    task strict_issue();
      rule_bring_up();
      for (int round = 0; round < 2; round++) begin
        string         what;
        longint        x;
        longint        y;
        longint        start;
        longint        opened;
        rule_command_t first;
        rule_command_t strict;
        rule_command_t second;
        bit            found;
        bit            found_strict;
        bit            found_second;
        what = $sformatf("capture_rule_strict_issue round %0d", round);
        x    = line_x();
        y    = line_apart(x, x);

        capture_defaults();
        trace_arm(1'b1, what);
        env.cycles(40);
        sent_under_rule = 0;

        // only X passes the gate
        edg_mem_address_gate(channel, 1);
        mark_sends();
        start = cycle_now + 20;
        send(host_a, round == 0 ? OP_RD : OP_WR, x, start);
        send(host_b, round == 0 ? OP_RD : OP_WR, y, start + 1);
        env.agent[host_a].push(OP_RD, x, '1, 1'b0, start + 2);

        // stop once Y is picked, long before X's R or B
        wait_until(start + UNLOADED + 2);
        trace_stop();

        // gate opened after the second X is woken
        open_after_answer(x, start, what, opened);
        if (edg_trace_result(channel, RESULT_COMMITS) != sent_under_rule)
          tb_error($sformatf(
                   "%s: %0d commits logged on channel %0d, X and Y are meant to commit under the rule and the second X after it",
                   what, edg_trace_result(channel, RESULT_COMMITS), channel));

        find({what, ", X"}, x, start, first, found);
        find({what, ", Y"}, y, start, strict, found_strict);
        if (!found || !found_strict) continue;
        find({what, ", second X"}, x, first.issued + 1, second, found_second);
        if (!found_second) continue;
        expect_placed({what, ", X"}, first, start);
        if (strict.issued < opened || second.issued < opened)
          tb_error($sformatf(
                   "%s: Y in cycle %0d and the second X in cycle %0d, the gate opened in %0d, so the case was not placed",
                   what, strict.issued, second.issued, opened));
        if (second.issued < strict.issued)
          tb_error($sformatf(
                   "%s: the second X, committed after the rule, was presented in cycle %0d ahead of Y, committed under it, in cycle %0d",
                   what, second.issued, strict.issued));
        $display("%s: X answered in cycle %0d, gate opened in %0d, Y presented in %0d, second X in %0d",
                 what, first.done, opened, strict.issued, second.issued);
      end
      env.finish("capture_rule_strict_issue");
    endtask
  endclass

endpackage

module edg_capture_rule_monitor
  import edg_pkg::*;
  import edg_tb_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input int                      channel,
    input logic                    awvalid,
    input logic                    awready,
    input logic [TRACKER_ID_W-1:0] awid,
    input logic [  AXI_ADDR_W-1:0] awaddr,
    input logic                    bvalid,
    input logic                    bready,
    input logic [TRACKER_ID_W-1:0] bid,
    input logic                    arvalid,
    input logic                    arready,
    input logic [TRACKER_ID_W-1:0] arid,
    input logic [  AXI_ADDR_W-1:0] araddr,
    input logic                    rvalid,
    input logic                    rready,
    input logic [TRACKER_ID_W-1:0] rid
);

  // completions before new commands, so an ID taken again in the same cycle stays apart
  always @(posedge clk) begin
    if (rst_n !== 1'b1) edg_capture_rule_tests_pkg::rule_reset(channel);
    else begin
      if (rvalid === 1'b1 && rready === 1'b1)
        edg_capture_rule_tests_pkg::rule_completion(channel, int'(rid), cycle_now);
      if (bvalid === 1'b1 && bready === 1'b1)
        edg_capture_rule_tests_pkg::rule_completion(channel, int'(bid), cycle_now);
      if (arvalid === 1'b1 && arready === 1'b1)
        edg_capture_rule_tests_pkg::rule_address(channel, 1'b0, int'(arid), longint'(araddr),
                                                 cycle_now);
      if (awvalid === 1'b1 && awready === 1'b1)
        edg_capture_rule_tests_pkg::rule_address(channel, 1'b1, int'(awid), longint'(awaddr),
                                                 cycle_now);
    end
  end

endmodule

bind edg_axi_memory edg_capture_rule_monitor capture_rule_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .channel(CHANNEL),
    .awvalid(awvalid),
    .awready(awready),
    .awid(awid),
    .awaddr(awaddr),
    .bvalid(bvalid),
    .bready(bready),
    .bid(bid),
    .arvalid(arvalid),
    .arready(arready),
    .arid(arid),
    .araddr(araddr),
    .rvalid(rvalid),
    .rready(rready),
    .rid(rid)
);
