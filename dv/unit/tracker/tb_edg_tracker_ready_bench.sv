module tb_edg_tracker_ready_bench
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 2,
    parameter int unsigned TRACKERS  = 64
);

  localparam int unsigned ENTRY_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam int unsigned CYCLE_LIMIT = 200000;
  localparam int unsigned REUSE_DELAY = 3;
  localparam int unsigned IDLE_LATENCY = 3;
  localparam int unsigned ERROR_LIMIT = 100;
  localparam int unsigned GROUP_RUN = 8;
  // four entries seldom leave hosts of both kinds waiting
  localparam int unsigned GROUP_MOVES_MIN = (TRACKERS > 4) ? 1000 : 50;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  string build_name = $sformatf("%0d hosts, %0d entries", NUM_HOSTS, TRACKERS);
  logic finished = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;

  // test knobs
  int unsigned push_percent;
  int unsigned snoop_percent;
  int unsigned error_percent;
  int unsigned drain_percent[NUM_HOSTS];
  int unsigned messages_left;
  int pushing_host;
  int unsigned host0_cap;
  logic time_idle;
  int unsigned short_flip_percent;
  logic short_fixed;
  logic [NUM_HOSTS-1:0] short_value;
  int unsigned host0_push_percent;

  // dut ports
  logic [COMPLETE_PORTS-1:0] push_q;
  logic [COMPLETE_PORTS-1:0][ENTRY_W-1:0] push_entry_q;
  logic [COMPLETE_PORTS-1:0][HOST_ID_W-1:0] push_host_q;
  snoop_t [NUM_HOSTS-1:0] snoop_q;
  logic [NUM_HOSTS-1:0] snoop_room;
  logic buffer_read;
  logic [ENTRY_W-1:0] buffer_address;
  rdata_t buffer_data_q;
  logic [ENTRY_W-1:0] move_index;
  logic [TAG_W-1:0] move_tag;
  opcode_e move_opcode;
  logic [HOST_LINE_W-1:0] move_line;
  error_e move_error;
  logic free;
  logic [ENTRY_W-1:0] free_entry;
  logic [HOST_ID_W-1:0] free_host;
  response_t response;
  logic [HOST_ID_W-1:0] response_host;
  logic [NUM_HOSTS-1:0] staging_credit_q;
  logic [NUM_HOSTS-1:0] snoop_held;
  logic [NUM_HOSTS-1:0] tags_short_q;

  edg_tracker_ready #(
      .NUM_HOSTS(NUM_HOSTS),
      .TRACKERS (TRACKERS)
  ) dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .complete_ready_push_i       (push_q),
      .complete_ready_entry_i      (push_entry_q),
      .complete_ready_host_i       (push_host_q),
      .sequencer_ready_snoop_i     (snoop_q),
      .ready_sequencer_snoop_room_o(snoop_room),
      .ready_buffer_read_o         (buffer_read),
      .ready_buffer_address_o      (buffer_address),
      .buffer_ready_data_i         (buffer_data_q),
      .move_entries_index_o        (move_index),
      .entries_move_tag_i          (move_tag),
      .entries_move_opcode_i       (move_opcode),
      .entries_move_line_i         (move_line),
      .complete_move_error_i       (move_error),
      .move_entries_free_o         (free),
      .move_entries_free_entry_o   (free_entry),
      .move_entries_free_host_o    (free_host),
      .tracker_response_o          (response),
      .tracker_response_host_o     (response_host),
      .response_tracker_credit_i   (staging_credit_q),
      .ready_snoop_held_o          (snoop_held),
      .ingress_tracker_tags_short_i(tags_short_q)
  );

  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= ERROR_LIMIT) $error("%s, cycle %0d: %s", build_name, cycle, what);
    end
  endtask

  // entry fields, as the entry table and read-data buffer would hold them
  typedef enum int {
    ENTRY_FREE,
    ENTRY_LISTED
  } entry_state_e;

  entry_state_e state[TRACKERS];
  int unsigned reusable_at[TRACKERS];
  logic [HOST_ID_W-1:0] entry_host[TRACKERS];
  logic [TAG_W-1:0] entry_tag[TRACKERS];
  opcode_e entry_opcode[TRACKERS];
  error_e entry_error[TRACKERS];
  rdata_t entry_data[TRACKERS];
  logic [HOST_LINE_W-1:0] entry_line[TRACKERS];

  assign move_tag = entry_tag[move_index];
  assign move_opcode = entry_opcode[move_index];
  assign move_line = entry_line[move_index];
  assign move_error = entry_error[move_index];

  always_ff @(posedge clk) begin
    if (buffer_read) buffer_data_q <= entry_data[buffer_address];
  end

  // Reference order per host: a group per cycle of the responses that joined
  // in it, in any order among themselves, then that cycle's snoop.
  typedef struct {
    logic snoop;
    int unsigned entries[$];
    snoop_t node;
    int unsigned cycle;
    logic idle;
  } group_t;

  group_t order[NUM_HOSTS][$];
  int unsigned pending = 0;
  int unsigned host0_listed = 0;
  int unsigned snoops_queued[NUM_HOSTS];
  int unsigned staged[NUM_HOSTS][$];
  int unsigned responses_moved = 0;
  int unsigned snoops_moved = 0;
  int unsigned same_cycle_pairs = 0;
  int unsigned idle_checked = 0;
  int unsigned host_snoops_moved[NUM_HOSTS];
  int unsigned held_cycles = 0;

  function automatic opcode_e random_opcode(input int unsigned port);
    opcode_e table_all[7] = '{OP_RD, OP_WR, OP_WRM, OP_RDS, OP_RDO, OP_WB, OP_EVC};
    if (port == COMPLETE_QUIET) return ($urandom_range(1) != 0) ? OP_WB : OP_EVC;
    return table_all[$urandom_range(6)];
  endfunction

  // completions and snoops
  always @(posedge clk) begin
    if (!rst_n) begin
      push_q <= '0;
    end else begin
      logic [NUM_HOSTS-1:0] host_has_group;
      host_has_group = '0;
      push_q <= '0;
      for (int unsigned port = 0; port < COMPLETE_PORTS; port++) begin
        if (messages_left > 0 && $urandom_range(99) < push_percent) begin
          int unsigned entry;
          int unsigned host;
          int unsigned tries;
          tries = 0;
          do begin
            entry = $urandom_range(TRACKERS - 1);
            tries++;
          end while ((state[entry] != ENTRY_FREE || reusable_at[entry] > cycle) && tries < 8);
          if (state[entry] == ENTRY_FREE && reusable_at[entry] <= cycle) begin
            host = (pushing_host < 0) ? $urandom_range(NUM_HOSTS - 1) : pushing_host;
            if ($urandom_range(99) < host0_push_percent) host = 0;
            if (host == 0 && host0_listed >= host0_cap) host = $urandom_range(NUM_HOSTS - 1, 1);
            if (host == 0) host0_listed++;
            state[entry] = ENTRY_LISTED;
            entry_host[entry] = HOST_ID_W'(host);
            entry_tag[entry] = TAG_W'($urandom);
            entry_opcode[entry] = random_opcode(port);
            entry_error[entry] = ($urandom_range(99) < error_percent) ?
                error_e'($urandom_range(1, 5)) : ERR_NONE;
            entry_data[entry].poison = 1'($urandom);
            for (int word = 0; word < DATA_W / 32; word++) begin
              entry_data[entry].data[32*word+:32] = $urandom;
            end
            push_q[port] <= 1'b1;
            push_entry_q[port] <= ENTRY_W'(entry);
            push_host_q[port] <= HOST_ID_W'(host);
            if (!host_has_group[host]) begin
              group_t group;
              group.snoop = 1'b0;
              group.cycle = cycle;
              group.idle  = 1'b0;
              order[host].push_back(group);
              host_has_group[host] = 1'b1;
            end
            order[host][order[host].size()-1].entries.push_back(entry);
            pending++;
            messages_left--;
          end
        end
      end
    end
  end

  // Snoops are driven in the middle of the cycle from the room of that cycle,
  // as a sequencer that reads the room in its push cycle would. They join
  // after the responses driven at the edge before.
  always @(negedge clk) begin
    logic idle;
    idle = rst_n && (pending == push_count()) && (push_q == '0);
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      logic with_response;
      with_response = 1'b0;
      for (int unsigned port = 0; port < COMPLETE_PORTS; port++) begin
        if (push_q[port] && push_host_q[port] == HOST_ID_W'(h)) with_response = 1'b1;
      end
      snoop_q[h] <= '0;
      if (rst_n && messages_left > 0 && snoop_room[h] && $urandom_range(
              99
          ) < snoop_percent && (pushing_host < 0 || pushing_host == h)) begin
        group_t group;
        group.snoop = 1'b1;
        group.node.valid = 1'b1;
        group.node.entry = TRACKER_ID_W'($urandom_range(TRACKERS - 1));
        group.node.kind = ($urandom_range(1) != 0) ? SNOOP_DATA : SNOOP_INV;
        group.node.answer = 3'($urandom);
        group.cycle = cycle;
        group.idle = time_idle && idle;
        if (with_response) same_cycle_pairs++;
        order[h].push_back(group);
        snoop_q[h] <= group.node;
        snoops_queued[h]++;
        pending++;
        messages_left--;
        idle = 1'b0;
      end
    end
  end

  function automatic int unsigned push_count();
    int unsigned count = 0;
    for (int unsigned port = 0; port < COMPLETE_PORTS; port++) count += int'(push_q[port]);
    return count;
  endfunction

  // a host with no snoop queued always has room
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        if (snoops_queued[h] == 0) check(snoop_room[h], "no snoop room for an empty queue");
      end
    end
  end

  // tags-short flags: held at a set value, or flipped at random
  always @(posedge clk) begin
    if (!rst_n) begin
      tags_short_q <= '0;
    end else if (short_fixed) begin
      tags_short_q <= short_value;
    end else begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        if ($urandom_range(99) < short_flip_percent) tags_short_q[h] <= !tags_short_q[h];
      end
    end
  end

  // moves: the entry freed in m1 is the response at the output a cycle later
  logic free_q;
  logic [ENTRY_W-1:0] free_entry_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_q <= 1'b0;
    end else begin
      free_q <= free;
      free_entry_q <= free_entry;

      // a snoop holds its host from its push up to its cycle at the output
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        int unsigned held_count;
        held_count = snoops_queued[h] - int'(snoop_q[h].valid);
        check(snoop_held[h] == (held_count != 0), $sformatf(
              "host %0d: snoop held %0b with %0d snoops inside", h, snoop_held[h], held_count));
        if (held_count != 0) held_cycles++;
      end

      if (free) begin
        check(state[free_entry] == ENTRY_LISTED, "free of an entry that is not listed");
        check(free_host == entry_host[free_entry], "free with another host");
        check(move_index == free_entry, "fields read for another entry");
      end

      if (response.valid) begin
        int unsigned host;
        host = response_host;
        check(host < NUM_HOSTS, "message to a host out of range");
        staged[host].push_back(0);
        check(staged[host].size() <= STAGING_DEPTH, "staging entry used without a credit");
        check(order[host].size() > 0, "message with nothing ready");
        if (free_q && order[host].size() > 0) begin
          int unsigned entry;
          int found;
          entry = free_entry_q;
          check(!order[host][0].snoop, $sformatf(
                "host %0d: response of entry %0d moved ahead of a snoop", host, entry));
          found = -1;
          if (!order[host][0].snoop) begin
            foreach (order[host][0].entries[i]) if (order[host][0].entries[i] == entry) found = i;
          end
          check(found >= 0, $sformatf("host %0d: entry %0d moved out of order", host, entry));
          if (found >= 0) begin
            order[host][0].entries.delete(found);
            if (order[host][0].entries.size() == 0) void'(order[host].pop_front());
          end
          check(entry_host[entry] == host, "response to another host");
          check(response.tag == entry_tag[entry], "response tag");
          if (entry_error[entry] != ERR_NONE) begin
            check(response.opcode == RSP_ERR && response.error == entry_error[entry],
                  "error response");
          end else if (entry_opcode[entry] inside {OP_RD, OP_RDS, OP_RDO}) begin
            check(response.opcode == RSP_DATA, "read response opcode");
            check(response.data == entry_data[entry].data, "read data");
            check(response.poison == entry_data[entry].poison, "read poison");
          end else begin
            check(response.opcode == RSP_CMP, "write or quiet response opcode");
          end
          reusable_at[entry] = cycle + REUSE_DELAY;
          if (host == 0) host0_listed--;
          state[entry] = ENTRY_FREE;
          responses_moved++;
          pending--;
        end else if (order[host].size() > 0) begin
          group_t group;
          group = order[host][0];
          check(group.snoop, $sformatf("host %0d: snoop moved ahead of a response", host));
          if (group.snoop) begin
            void'(order[host].pop_front());
            check(response.opcode == ((group.node.kind == SNOOP_DATA) ? RSP_SNP_DATA : RSP_SNP_INV),
                  "snoop opcode");
            check(response.snoop_entry == group.node.entry, "snoop entry");
            check(response.answer == group.node.answer, "snoop answer");
            check(response.line == entry_line[group.node.entry], "snoop line");
            if (group.idle) begin
              check(cycle - group.cycle == IDLE_LATENCY, $sformatf(
                    "snoop took %0d cycles on an idle channel", cycle - group.cycle));
              idle_checked++;
            end
            snoops_queued[host]--;
            host_snoops_moved[host]++;
            snoops_moved++;
            pending--;
          end
        end
      end
    end
  end

  // staging queues drained at each host's own pace
  always @(posedge clk) begin
    if (!rst_n) begin
      staging_credit_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        staging_credit_q[h] <= 1'b0;
        if (staged[h].size() > 0 && $urandom_range(99) < drain_percent[h]) begin
          void'(staged[h].pop_front());
          staging_credit_q[h] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Move order across hosts. The hosts picked from are those of the first group that can be
  // picked, or all hosts that can be picked when the group has none or is paused. A host is in
  // the group when its tags-short flag was driven in the cycle before the pick (the unit
  // registers it once), and the group pauses for one pick after GROUP_RUN picks in a row from it
  // while a host outside it could be picked. Among the hosts picked from, those whose listed head
  // was the oldest of all heads in the cycle before go first. The model keeps the join cycle of
  // every listed response and the staging credits. Snoop moves take credits unseen here, so the
  // credits are set again at the start of each phase that checks the order, which has no snoops.
  localparam int unsigned AGE_LIMIT = 256;

  int unsigned joined[NUM_HOSTS][$];
  int model_credit[NUM_HOSTS];
  logic [NUM_HOSTS-1:0] oldest_before;
  logic [NUM_HOSTS-1:0] short_before;
  int unsigned model_run;
  logic model_pause;
  logic check_order = 1'b0;
  int unsigned oldest_checked = 0;
  int unsigned oldest_passed = 0;
  int unsigned group_moves = 0;
  int unsigned pause_moves = 0;
  int unsigned pauses = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      oldest_before = '0;
      short_before = '0;
      model_run = 0;
      model_pause = 1'b0;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        joined[h].delete();
        model_credit[h] = STAGING_DEPTH;
      end
    end else begin
      logic [NUM_HOSTS-1:0] requesting;
      logic [NUM_HOSTS-1:0] group_ready;
      logic [NUM_HOSTS-1:0] other_ready;
      logic [NUM_HOSTS-1:0] picked_from;
      logic [NUM_HOSTS-1:0] oldest_now;
      logic young;
      int unsigned first;
      int unsigned host;

      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        requesting[h] = (joined[h].size() != 0) && ((model_credit[h] > 0) || staging_credit_q[h]);
      end
      group_ready = requesting & short_before;
      other_ready = requesting & ~short_before;
      picked_from = (!model_pause && (group_ready != '0)) ? group_ready : requesting;
      if (check_order) begin
        check(buffer_read || (requesting == '0), $sformatf(
              "no move while hosts %b could move", requesting));
        if (model_pause && (other_ready != '0)) pauses++;
      end
      if (buffer_read) begin
        host = entry_host[buffer_address];
        if (check_order) begin
          check(picked_from[host], $sformatf(
                "host %0d moved, expected one of %b (short %b, paused %0b)", host, picked_from,
                short_before, model_pause));
          if ((oldest_before & picked_from) != '0) begin
            check(oldest_before[host], $sformatf(
                  "host %0d moved while an older head of host set %b could move", host,
                  oldest_before & picked_from));
            oldest_checked++;
          end else begin
            oldest_passed++;
          end
          if (!model_pause && (group_ready != '0) && (other_ready != '0)) group_moves++;
          if (model_pause && other_ready[host]) pause_moves++;
        end
      end

      // group runs and the pause of the next pick
      if (!model_pause && (group_ready != '0) && (other_ready != '0)) model_run++;
      else model_run = 0;
      model_pause = (model_run == GROUP_RUN);
      short_before = tags_short_q;

      // the oldest heads of this cycle, which the next pick follows
      first = cycle;
      young = 1'b1;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        if (joined[h].size() != 0 && joined[h][0] < first) first = joined[h][0];
      end
      if (cycle - first >= AGE_LIMIT) young = 1'b0;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        oldest_now[h] = young && (joined[h].size() != 0) && (joined[h][0] == first);
      end
      oldest_before = oldest_now;

      // state for the next cycle
      if (buffer_read) begin
        void'(joined[host].pop_front());
        model_credit[host]--;
      end
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        if (staging_credit_q[h]) model_credit[h]++;
      end
      for (int unsigned port = 0; port < COMPLETE_PORTS; port++) begin
        if (push_q[port]) joined[push_host_q[port]].push_back(cycle);
      end
    end
  end

  // a phase that checks the order starts from empty lists and full credits
  task automatic start_order_phase();
    snoop_percent = 0;
    push_percent  = 0;
    repeat (20) @(posedge clk);
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      drain_percent[h] = 100;
      check(staged[h].size() == 0 && order[h].size() == 0, "messages left before the order phase");
      model_credit[h] = STAGING_DEPTH;
    end
    model_run   = 0;
    model_pause = 1'b0;
    check_order = 1'b1;
  endtask

  task automatic drain(input string name, input int unsigned count);
    int unsigned start;
    start = cycle;
    messages_left = count;
    while (messages_left > 0 || pending > 0) begin
      @(posedge clk);
      if (cycle - start > CYCLE_LIMIT) begin
        check(1'b0, $sformatf("%s: watchdog, %0d messages pending", name, pending));
        return;
      end
    end
    repeat (10) @(posedge clk);
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      check(order[h].size() == 0, "ready order left over");
    end
    $display("%s, %s: %0d messages in %0d cycles", build_name, name, count, cycle - start);
  endtask

  initial begin
    push_percent = 0;
    snoop_percent = 0;
    error_percent = 10;
    messages_left = 0;
    pushing_host = -1;
    host0_cap = TRACKERS;
    time_idle = 1'b0;
    short_flip_percent = 5;
    short_fixed = 1'b0;
    short_value = '0;
    host0_push_percent = 0;
    for (int unsigned e = 0; e < TRACKERS; e++) begin
      state[e] = ENTRY_FREE;
      reusable_at[e] = 0;
      entry_line[e] = {4'($urandom), 32'($urandom)};
      entry_host[e] = '0;
      entry_tag[e] = '0;
      entry_opcode[e] = OP_RD;
      entry_error[e] = ERR_NONE;
      entry_data[e] = '0;
    end
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      drain_percent[h] = 100;
      snoops_queued[h] = 0;
      host_snoops_moved[h] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // lone snoops on an idle channel
    snoop_percent = 100;
    pushing_host = 0;
    time_idle = 1'b1;
    for (int i = 0; i < 8; i++) begin
      messages_left = 1;
      repeat (8) @(posedge clk);
    end
    check(idle_checked == 8, $sformatf("%0d idle snoops timed", idle_checked));
    pushing_host = -1;
    time_idle = 1'b0;

    // full rate, every host drains at once
    push_percent = 60;
    snoop_percent = 20;
    drain("full rate", 20000);

    // slow staging, lists grow long
    for (int unsigned h = 0; h < NUM_HOSTS; h++) drain_percent[h] = 10 + 20 * (h % 3);
    push_percent  = 30;
    snoop_percent = 10;
    drain("slow staging", 10000);

    // Host 0 withholds its credits. Its snoop queue fills, and the other hosts
    // keep moving their responses and snoops.
    begin
      int unsigned others_before;
      int unsigned others_after;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) drain_percent[h] = 100;
      drain_percent[0] = 0;
      host0_cap = (NUM_HOSTS > 1) ? TRACKERS / 4 : TRACKERS;
      push_percent = 20;
      snoop_percent = 30;
      messages_left = 1000000;
      repeat (200) @(posedge clk);
      others_before = snoops_moved - host_snoops_moved[0];
      repeat (2000) @(posedge clk);
      others_after = snoops_moved - host_snoops_moved[0];
      check(!snoop_room[0], "host 0 still has snoop room");
      if (NUM_HOSTS > 1) check(others_after > others_before + 100, "other hosts held by host 0");
      messages_left = 0;
      drain_percent[0] = 100;
      host0_cap = TRACKERS;
      drain("withheld credits", 0);
    end

    // Oldest head first, no host short of tags. Every host drains at once, and three completions
    // a cycle keep the lists long, so heads of several ages wait while one response moves per
    // cycle.
    short_fixed = 1'b1;
    short_value = '0;
    start_order_phase();
    push_percent = 70;
    drain("oldest first", 8000);
    check_order = 1'b0;
    $display("%s: %0d moves checked against the oldest head, %0d with no such head", build_name,
             oldest_checked, oldest_passed);
    check(oldest_checked > 1000, $sformatf("%0d moves checked against the oldest head",
                                           oldest_checked));

    // tags-short flags at random
    short_fixed = 1'b0;
    short_flip_percent = 10;
    start_order_phase();
    push_percent = 70;
    drain("tags short at random", 8000);
    check_order = 1'b0;
    $display("%s: %0d group moves with a host outside waiting, %0d pauses", build_name,
             group_moves, pauses);
    check(group_moves > GROUP_MOVES_MIN, $sformatf(
          "%0d group moves with a host outside waiting", group_moves));

    // Host 0 short of tags, the others not. Most completions are host 0's, so the group keeps a
    // candidate for runs of GROUP_RUN picks while the other hosts wait, and each run ends in a
    // pause that moves one of theirs.
    begin
      int unsigned group_before;
      int unsigned pause_before;
      short_fixed = 1'b1;
      short_value = NUM_HOSTS'(1);
      start_order_phase();
      group_before = group_moves;
      pause_before = pause_moves;
      host0_push_percent = 60;
      push_percent = 70;
      drain("host 0 short of tags", 8000);
      check_order = 1'b0;
      host0_push_percent = 0;
      $display("%s, host 0 short of tags: %0d group moves, %0d pause moves", build_name,
               group_moves - group_before, pause_moves - pause_before);
      check(group_moves - group_before > GROUP_MOVES_MIN, $sformatf(
            "host 0 short of tags: %0d group moves", group_moves - group_before));
      if (TRACKERS > 4) begin
        check(pause_moves - pause_before > 50, $sformatf(
              "host 0 short of tags: %0d pause moves", pause_moves - pause_before));
      end
    end
    short_fixed = 1'b0;
    short_flip_percent = 5;

    // one host alone, snoops between same-cycle responses
    pushing_host  = NUM_HOSTS - 1;
    push_percent  = 80;
    snoop_percent = 50;
    drain("one host", 5000);
    pushing_host = -1;

    check(held_cycles > 1000, $sformatf("%0d host cycles with a snoop inside", held_cycles));
    check(same_cycle_pairs > 100, $sformatf(
          "%0d snoops beside a response of their cycle", same_cycle_pairs));
    $display("%s: %0d responses, %0d snoops, %0d checks, %0d errors", build_name, responses_moved,
             snoops_moved, checks, errors);
    finished = 1'b1;
  end

endmodule
