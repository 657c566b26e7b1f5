module tb_extent_table;
  import edg_pkg::*;

  parameter int unsigned NUM_HOSTS = 8;
  parameter int unsigned NUM_CHANNELS = 4;
  localparam int unsigned CLEAR_CYCLES = MAP_WORDS;
  localparam int unsigned HOT_INDICES = 8;
  localparam int unsigned RUN_CYCLES = 40000;
  localparam int unsigned COMMAND_TIMEOUT = 4000;
  localparam int unsigned DRAIN_SLACK = 6;

  // table latencies with idle owners
  localparam int unsigned ADD_WRITE_CYCLES = 4;
  localparam int unsigned DRAIN_END_CYCLES = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // a falling edge at the start resets every flop before the first clock
  initial #1 rst_n = 1'b0;

  always #5 clk = ~clk;

  extent_lookup_t  [    NUM_HOSTS-1:0]      lookup;
  extent_result_t  [    NUM_HOSTS-1:0]      result;
  epoch_event_t    [    NUM_HOSTS-1:0]      drop;
  logic            [    NUM_HOSTS-1:0]      write_pending;
  logic            [    NUM_HOSTS-1:0]      stall;
  logic            [    NUM_HOSTS-1:0]      idle;
  logic                                     init_done;
  epoch_done_t     [ NUM_CHANNELS-1:0][1:0] done_events;
  logic                                     command_valid;
  extent_command_t                          command;
  logic            [POOL_EXTENT_W-1:0]      trace_base;
  extent_state_t                            state;
  logic                                     command_done;

  edg_extent_table #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .ingress_extent_lookup_i       (lookup),
      .extent_ingress_result_o       (result),
      .ingress_extent_drop_i         (drop),
      .extent_ingress_write_pending_o(write_pending),
      .extent_ingress_stall_o        (stall),
      .ingress_extent_idle_i         (idle),
      .extent_init_done_o            (init_done),
      .tracker_extent_done_i         (done_events),
      .regs_extent_command_valid_i   (command_valid),
      .regs_extent_command_i         (command),
      .regs_extent_trace_base_i      (trace_base),
      .extent_regs_state_o           (state),
      .extent_regs_done_o            (command_done)
  );

  // reference state
  extent_entry_t   map_model        [NUM_HOSTS] [EXTENTS];
  logic            epoch_model      [NUM_HOSTS];
  int              inflight_model   [NUM_HOSTS] [      2];

  // command in progress
  logic            command_busy;
  extent_command_t active_command;
  extent_status_e  active_expected;
  int              active_start;
  int              active_serial;
  logic            active_switched  [NUM_HOSTS];
  logic            refusal_expected;
  int              refusal_cycle;

  // lookups waiting for their result
  typedef struct {
    int            host;
    int            index;
    int            due;
    extent_entry_t old_entry;
    logic          old_epoch;
    extent_entry_t new_entry;
    logic          new_epoch;
    logic          either;
    int            serial;
  } pending_lookup_t;

  typedef struct {
    int   host;
    logic epoch;
    int   due;
  } inflight_t;

  pending_lookup_t lookups_waiting [        $];
  inflight_t       inflight        [        $];

  logic            held            [NUM_HOSTS];
  int              busy_skid       [NUM_HOSTS];
  extent_lookup_t  presented       [NUM_HOSTS];
  int              cycle;
  int              errors;
  int              lookups_checked;
  int              commands_done;
  int              releases_done;
  int              refusals_at_end;
  int              status_seen     [        8];
  logic            random_drops;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic logic is_owner(input extent_command_t cmd, input int host);
    return cmd.owners[host];
  endfunction

  function automatic extent_status_e expected_status(input extent_command_t cmd);
    logic [NUM_HOSTS-1:0] owners;
    owners = cmd.owners[NUM_HOSTS-1:0];
    if (owners == '0) return EXT_STATUS_NO_OWNER;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (owners[h]) begin
        if ((cmd.cmd == EXT_CMD_ADD) && map_model[h][cmd.index].valid) return EXT_STATUS_BUSY_MAP;
        if ((cmd.cmd == EXT_CMD_RELEASE) && !map_model[h][cmd.index].valid)
          return EXT_STATUS_NOT_VALID;
      end
    end
    if ((cmd.cmd == EXT_CMD_ADD) && (trace_base != '0) && (cmd.pool_extent >= trace_base))
      return EXT_STATUS_TRACE;
    return EXT_STATUS_OK;
  endfunction

  function automatic extent_entry_t command_entry(input extent_command_t cmd);
    extent_entry_t entry;
    entry = '0;
    if (cmd.cmd == EXT_CMD_ADD) begin
      entry.valid       = 1'b1;
      entry.read        = cmd.read;
      entry.write       = cmd.write;
      entry.pool_extent = cmd.pool_extent;
    end
    return entry;
  endfunction

  task automatic reset_model();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int i = 0; i < EXTENTS; i++) map_model[h][i] = '0;
      epoch_model[h]       = 1'b0;
      inflight_model[h][0] = 0;
      inflight_model[h][1] = 0;
      held[h]              = 1'b0;
      busy_skid[h]         = 0;
      presented[h]         = '0;
      active_switched[h]   = 1'b0;
    end
    lookups_waiting.delete();
    inflight.delete();
    command_busy     = 1'b0;
    refusal_expected = 1'b0;
    lookup           = '0;
    drop             = '0;
    done_events      = '0;
    idle             = '1;
    command_valid    = 1'b0;
    command          = '0;
  endtask

  function automatic int random_index();
    if ($urandom_range(3) != 0) return 32'($urandom_range(HOT_INDICES - 1));
    return 32'($urandom_range(EXTENTS - 1));
  endfunction

  // a command from a mix that hits every refusal
  function automatic extent_command_t random_command();
    extent_command_t cmd;
    cmd        = '0;
    cmd.cmd    = ($urandom_range(2) == 0) ? EXT_CMD_RELEASE : EXT_CMD_ADD;
    cmd.owners = MAX_HOSTS'($urandom_range(255));
    if ($urandom_range(15) == 0) cmd.owners = '0;
    if ($urandom_range(3) == 0) cmd.owners = MAX_HOSTS'(1) << $urandom_range(NUM_HOSTS - 1);
    cmd.index       = EXTENT_INDEX_W'($urandom_range(HOT_INDICES - 1));
    cmd.pool_extent = POOL_EXTENT_W'($urandom_range(4095));
    cmd.read        = 1'($urandom_range(1));
    cmd.write       = 1'($urandom_range(1));
    return cmd;
  endfunction

  task automatic check_result(input pending_lookup_t pending);
    extent_result_t seen;
    logic           matches_old;
    logic           matches_new;
    seen        = result[pending.host];
    matches_old = (seen.entry == pending.old_entry) && (seen.epoch == pending.old_epoch);
    matches_new = (seen.entry == pending.new_entry) && (seen.epoch == pending.new_epoch);
    lookups_checked++;
    if (!pending.either) begin
      if (!matches_old) begin
        fail($sformatf(
             "host %0d index %0d: result %h epoch %0d, expected %h epoch %0d",
             pending.host,
             pending.index,
             seen.entry,
             seen.epoch,
             pending.old_entry,
             pending.old_epoch
             ));
      end
    end else if (!(matches_old || matches_new)) begin
      fail($sformatf(
           "host %0d index %0d: result %h epoch %0d is neither old %h nor new %h",
           pending.host,
           pending.index,
           seen.entry,
           seen.epoch,
           pending.old_entry,
           pending.new_entry
           ));
    end else if (pending.serial != active_serial) begin
      // a late result of a finished command tells nothing about the current one
    end else if (matches_new && !matches_old) begin
      active_switched[pending.host] = 1'b1;
    end else if (matches_old && !matches_new && active_switched[pending.host]) begin
      fail($sformatf(
           "host %0d index %0d: old mapping seen after the new one", pending.host, pending.index));
    end

    // the ingress drops what fails the check, the rest completes at memory later
    inflight_model[pending.host][seen.epoch]++;
    if (!seen.entry.valid || (random_drops && ($urandom_range(7) == 0))) begin
      drop[pending.host] = '{valid: 1'b1, epoch: seen.epoch};
      inflight_model[pending.host][seen.epoch]--;
    end else begin
      inflight.push_back('{host: pending.host, epoch: seen.epoch,
                         due: cycle + 3 + $urandom_range(($urandom_range(9) == 0) ? 400 : 60)});
    end
  endtask

  task automatic finish_command(input logic shown);
    logic [NUM_HOSTS-1:0] owners;
    owners = active_command.owners[NUM_HOSTS-1:0];
    if (shown && (state.status != active_expected)) begin
      fail($sformatf(
           "command %0d finished with status %0d, expected %0d",
           active_command.cmd,
           state.status,
           active_expected
           ));
    end
    if (active_expected == EXT_STATUS_OK) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (owners[h]) begin
          map_model[h][active_command.index] = command_entry(active_command);
          if (active_command.cmd == EXT_CMD_RELEASE) begin
            epoch_model[h] = !epoch_model[h];
            if (inflight_model[h][!epoch_model[h]] != 0) begin
              fail($sformatf(
                   "release done with %0d old-epoch requests of host %0d in flight",
                   inflight_model[h][!epoch_model[h]],
                   h
                   ));
            end
          end
        end
      end
      if (active_command.cmd == EXT_CMD_RELEASE) releases_done++;
    end
    if (shown) status_seen[active_expected]++;
    commands_done++;
    command_busy = 1'b0;
    active_serial++;
    for (int h = 0; h < NUM_HOSTS; h++) active_switched[h] = 1'b0;
  endtask

  task automatic start_command(input extent_command_t cmd);
    command_valid   = 1'b1;
    command         = cmd;
    active_command  = cmd;
    active_expected = expected_status(cmd);
    active_start    = cycle;
    command_busy    = 1'b1;
  endtask

  // done pulse and status
  task automatic check_done();
    logic refused_last;
    refused_last = refusal_expected && (refusal_cycle == cycle - 1);
    if (command_done) begin
      if (refused_last && state.busy) begin
        if ((state.status != EXT_STATUS_NOT_READY) || !state.done) begin
          fail("command during a busy one not refused as not ready");
        end
        status_seen[EXT_STATUS_NOT_READY]++;
      end else if (refused_last && command_busy) begin
        // the running command ended with the refusal, so only the refusal is shown
        if ((state.status != EXT_STATUS_NOT_READY) || !state.done) begin
          fail($sformatf(
               "refusal at the end of command %0d shows done %0d status %0d, expected not ready",
               active_command.cmd,
               state.done,
               state.status
               ));
        end
        status_seen[EXT_STATUS_NOT_READY]++;
        refusals_at_end++;
        finish_command(1'b0);
      end else if (command_busy) begin
        finish_command(1'b1);
      end else begin
        fail("done pulse with no command");
      end
      refusal_expected = 1'b0;
    end else if (refused_last) begin
      fail("refused command gave no done pulse");
      refusal_expected = 1'b0;
    end
  endtask

  // one cycle of the bench, between the falling and the rising edge
  task automatic step(input int lookup_percent, input int command_percent);
    int slot_used[NUM_CHANNELS][2];

    drop          = '0;
    done_events   = '0;
    command_valid = 1'b0;

    check_done();
    if (command_busy && (cycle - active_start > COMMAND_TIMEOUT)) begin
      fail("command did not finish");
      command_busy = 1'b0;
    end
    if (command_busy && !state.busy && !command_done && (cycle > active_start + 1)) begin
      fail("busy dropped without a done pulse");
    end

    // results of lookups served two cycles ago
    while ((lookups_waiting.size() != 0) && (lookups_waiting[0].due == cycle)) begin
      check_result(lookups_waiting.pop_front());
    end

    // completions at memory, at most one per channel side
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      slot_used[c][0] = 0;
      slot_used[c][1] = 0;
    end
    for (int i = 0; i < inflight.size(); i++) begin
      if (inflight[i].due <= cycle) begin
        int c;
        int s;
        c = 32'($urandom_range(NUM_CHANNELS - 1));
        s = 32'($urandom_range(1));
        if (slot_used[c][s] == 0) begin
          slot_used[c][s] = 1;
          done_events[c][s] = '{
              valid: 1'b1,
              host: HOST_ID_W'(inflight[i].host),
              epoch: inflight[i].epoch
          };
          inflight_model[inflight[i].host][inflight[i].epoch]--;
          inflight.delete(i);
          i--;
        end
      end
    end

    // commands
    if (init_done && ($urandom_range(99) < command_percent)) begin
      extent_command_t cmd;
      cmd = random_command();
      if (!command_busy) begin
        start_command(cmd);
      end else if ($urandom_range(15) == 0) begin
        command_valid    = 1'b1;
        command          = cmd;
        refusal_expected = 1'b1;
        refusal_cycle    = cycle;
      end
    end

    // lookups, a held one first
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (!held[h]) begin
        presented[h] = '0;
        if (init_done && ($urandom_range(99) < lookup_percent)) begin
          presented[h].valid = 1'b1;
          presented[h].index = EXTENT_INDEX_W'(random_index());
        end
      end
      // the skid can also be taken for the ingress's own reasons, which the table must respect
      if (busy_skid[h] > 0) busy_skid[h]--;
      else if ($urandom_range(99) < 3) busy_skid[h] = 1 + $urandom_range(5);
      lookup[h] = presented[h];
      idle[h]   = !held[h] && (busy_skid[h] == 0);
    end

    #2;
    if (!init_done && (stall != '1)) fail("clear does not hold every port");

    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (stall[h] && !idle[h] && init_done) begin
        fail($sformatf("host %0d stalled with its skid full", h));
      end
      if (presented[h].valid && stall[h]) begin
        held[h] = 1'b1;
      end else if (presented[h].valid) begin
        pending_lookup_t pending;
        int index;
        index             = 32'(presented[h].index);
        pending.host      = h;
        pending.index     = index;
        pending.due       = cycle + 2;
        pending.old_entry = map_model[h][index];
        pending.old_epoch = epoch_model[h];
        pending.new_entry = map_model[h][index];
        pending.new_epoch = epoch_model[h];
        pending.either    = 1'b0;
        pending.serial    = active_serial;
        if (command_busy && is_owner(
                active_command, h
            ) && (active_expected == EXT_STATUS_OK) &&
                !(command_valid && (active_start == cycle))) begin
          pending.either = 1'b1;
          if (index == 32'(active_command.index)) pending.new_entry = command_entry(active_command);
          if (active_command.cmd == EXT_CMD_RELEASE) pending.new_epoch = !epoch_model[h];
        end
        lookups_waiting.push_back(pending);
        held[h] = 1'b0;
      end
    end
  endtask

  task automatic run(input int cycles, input int lookup_percent, input int command_percent);
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      step(lookup_percent, command_percent);
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    reset_model();
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
  endtask

  // clear length and a command in the first cycle after reset
  task automatic check_clear();
    int seen_at;
    seen_at = -1;
    for (int i = 0; i <= int'(CLEAR_CYCLES) + 2; i++) begin
      if (i == 0) begin
        command_valid    = 1'b1;
        command          = '{cmd: EXT_CMD_ADD, owners: 8'h01, default: '0};
        refusal_expected = 1'b1;
        refusal_cycle    = 0;
      end
      if (init_done && (seen_at < 0)) seen_at = i;
      if (i == 1) begin
        if (!command_done || (state.status != EXT_STATUS_NOT_READY) || state.busy) begin
          fail("command before the clear end not refused as not ready");
        end
        refusal_expected = 1'b0;
        status_seen[EXT_STATUS_NOT_READY]++;
      end
      @(negedge clk);
      command_valid = 1'b0;
      cycle++;
    end
    if (seen_at != int'(CLEAR_CYCLES)) begin
      fail($sformatf("init done after %0d cycles, expected %0d", seen_at, CLEAR_CYCLES));
    end
  endtask

  // drain until every request in flight has completed, then wait out the command
  task automatic settle();
    int limit;
    limit = 0;
    while (((inflight.size() != 0) || command_busy || (lookups_waiting.size() != 0))
           && (limit < 5000)) begin
      @(negedge clk);
      cycle++;
      step(0, 0);
      limit++;
    end
    if (limit >= 5000) fail("bench did not settle");
  endtask

  // a bench cycle with no stimulus of its own
  task automatic quiet_cycle();
    @(negedge clk);
    cycle++;
    lookup        = '0;
    drop          = '0;
    done_events   = '0;
    command_valid = 1'b0;
    check_done();
  endtask

  // one lookup, compared with the model and then dropped
  task automatic check_map(input int host, input int index);
    lookup[host] = '{valid: 1'b1, index: EXTENT_INDEX_W'(index)};
    quiet_cycle();
    quiet_cycle();
    if ((result[host].entry != map_model[host][index])
        || (result[host].epoch != epoch_model[host])) begin
      fail($sformatf(
           "host %0d index %0d: result %h epoch %0d, expected %h epoch %0d",
           host,
           index,
           result[host].entry,
           result[host].epoch,
           map_model[host][index],
           epoch_model[host]
           ));
    end
    drop[host] = '{valid: 1'b1, epoch: result[host].epoch};
    quiet_cycle();
  endtask

  // second command in the last cycle of an add or of a release's drain
  task automatic refusal_at_end(input extent_cmd_e running);
    extent_command_t first;
    extent_command_t second;
    logic            held_epoch;
    int              refusals_before;
    int              complete_cycle;
    int              second_cycle;

    first = '{
        cmd: running,
        owners: 8'h01,
        index: 12'd5,
        pool_extent: 12'h021,
        read: 1'b1,
        write: 1'b1
    };
    second = '{
        cmd: EXT_CMD_ADD,
        owners: 8'h02,
        index: 12'd6,
        pool_extent: 12'h022,
        read: 1'b1,
        write: 1'b0
    };
    idle = '1;
    held_epoch = epoch_model[0];
    refusals_before = refusals_at_end;

    // one request of the owner holds the drain
    quiet_cycle();
    if (running == EXT_CMD_RELEASE) begin
      lookup[0] = '{valid: 1'b1, index: first.index};
      quiet_cycle();
      quiet_cycle();
      if (!result[0].entry.valid) fail("held request found no entry to release");
      held_epoch = result[0].epoch;
      inflight_model[0][held_epoch]++;
      quiet_cycle();
    end

    start_command(first);
    if (active_expected != EXT_STATUS_OK) fail("first command would be refused");
    complete_cycle = cycle + 20;
    second_cycle   = cycle + ADD_WRITE_CYCLES;
    if (running == EXT_CMD_RELEASE) second_cycle = complete_cycle + DRAIN_END_CYCLES;

    while (cycle < second_cycle + 8) begin
      quiet_cycle();
      if ((running == EXT_CMD_RELEASE) && (cycle == complete_cycle)) begin
        done_events[0][0] = '{valid: 1'b1, host: 0, epoch: held_epoch};
        inflight_model[0][held_epoch]--;
      end
      if (cycle == second_cycle) begin
        if (!command_busy) fail("first command ended before the second was written");
        if ((running == EXT_CMD_ADD) && !(stall[0] && write_pending[0])) begin
          fail("add made no map write in the cycle of the second command");
        end
        command_valid    = 1'b1;
        command          = second;
        refusal_expected = 1'b1;
        refusal_cycle    = cycle;
      end
    end

    if (refusals_at_end != refusals_before + 1) begin
      fail($sformatf("command %0d: the second command's refusal did not meet its end", running));
    end
    check_map(0, 32'(first.index));
    check_map(1, 32'(second.index));
  endtask

  initial begin
    errors          = 0;
    lookups_checked = 0;
    commands_done   = 0;
    releases_done   = 0;
    refusals_at_end = 0;
    trace_base      = '0;
    cycle           = 0;
    random_drops    = 1'b1;
    active_serial   = 0;
    for (int i = 0; i < 8; i++) status_seen[i] = 0;
    reset_model();
    apply_reset();
    check_clear();

    // every map reads invalid after the clear
    for (int i = 0; i < 64; i++) begin
      @(negedge clk);
      cycle++;
      step(100, 0);
    end

    // traffic with commands, then a trace region
    run(RUN_CYCLES / 2, 60, 4);
    settle();
    trace_base = POOL_EXTENT_W'(12'h800);
    run(RUN_CYCLES / 2, 80, 4);
    settle();

    // drain held by one slow request
    begin
      extent_command_t cmd;
      int              wait_cycles;
      @(negedge clk);
      cycle++;
      step(0, 0);
      cmd = '{
          cmd: EXT_CMD_ADD,
          owners: 8'h03,
          index: 12'd100,
          pool_extent: 12'h010,
          read: 1'b1,
          write: 1'b1
      };
      start_command(cmd);
      settle();
      random_drops = 1'b0;
      lookup[0]    = '{valid: 1'b1, index: 12'd100};
      idle         = '1;
      presented[0] = lookup[0];
      @(negedge clk);
      cycle++;
      lookup = '0;
      presented[0] = '0;
      lookups_waiting.push_back('{host: 0, index: 100, due: cycle + 1,
                                old_entry: map_model[0][100], old_epoch: epoch_model[0],
                                new_entry: map_model[0][100], new_epoch: epoch_model[0],
                                either: 1'b0, serial: active_serial});
      @(negedge clk);
      cycle++;
      while (lookups_waiting.size() != 0) check_result(lookups_waiting.pop_front());
      @(negedge clk);
      cycle++;
      drop = '0;
      if (inflight.size() == 1) inflight[0].due = cycle + 1000;
      cmd.cmd         = EXT_CMD_RELEASE;
      cmd.owners      = 8'h01;
      start_command(cmd);
      wait_cycles = 0;
      while (command_busy && (wait_cycles < 1200)) begin
        @(negedge clk);
        cycle++;
        step(0, 0);
        wait_cycles++;
      end
      if ((inflight_model[0][0] + inflight_model[0][1]) != 0) fail("slow request lost");
      if (wait_cycles < 990)
        fail($sformatf("release done after %0d cycles, before its drain", wait_cycles));
      if (wait_cycles > 1000 + DRAIN_SLACK)
        fail($sformatf("release done %0d cycles late", wait_cycles - 1000));
    end

    // reset in mid-traffic
    random_drops = 1'b1;
    run(3000, 70, 5);
    apply_reset();
    check_clear();
    run(5000, 70, 5);
    settle();

    // refusals at the end of a command, from clear maps
    apply_reset();
    check_clear();
    refusal_at_end(EXT_CMD_ADD);
    refusal_at_end(EXT_CMD_RELEASE);

    $display("lookups checked %0d, commands %0d, releases %0d, refusals at an end %0d",
             lookups_checked, commands_done, releases_done, refusals_at_end);
    $display("statuses ok %0d busy map %0d trace %0d not valid %0d no owner %0d not ready %0d",
             status_seen[0], status_seen[1], status_seen[2], status_seen[3], status_seen[4],
             status_seen[5]);
    for (int i = 0; i < 6; i++) begin
      if (status_seen[i] == 0) fail($sformatf("status %0d never produced", i));
    end
    if (errors != 0) $fatal(1, "tb_extent_table: %0d errors", errors);
    $display("tb_extent_table: pass");
    $finish;
  end

endmodule
