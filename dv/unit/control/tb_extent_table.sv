module tb_extent_table;
  import edg_pkg::*;

  parameter int unsigned NUM_HOSTS = 8;
  parameter int unsigned NUM_CHANNELS = 4;
  localparam int unsigned CLEAR_CYCLES = MAP_WORDS;
  localparam int unsigned HOT_INDICES = 8;
  localparam int unsigned HOT_POOL_EXTENTS = 16;
  localparam int unsigned RUN_CYCLES = 40000;
  localparam int unsigned COMMAND_TIMEOUT = 4000;
  localparam int unsigned DRAIN_SLACK = 6;
  localparam int unsigned STAGES = 3;

  // table latencies with idle owners
  localparam int unsigned ADD_WRITE_CYCLES = 4;
  localparam int unsigned DRAIN_END_CYCLES = 3;
  localparam int unsigned WALK_END_CYCLES = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // a falling edge at the start resets every flop before the first clock
  initial #1 rst_n = 1'b0;

  always #5 clk = ~clk;

  extent_lookup_t  [    NUM_HOSTS-1:0]                     lookup;
  extent_result_t  [    NUM_HOSTS-1:0]                     result;
  epoch_event_t    [    NUM_HOSTS-1:0]                     drop;
  logic            [    NUM_HOSTS-1:0]                     write_pending;
  logic            [    NUM_HOSTS-1:0]                     stall;
  logic            [    NUM_HOSTS-1:0]                     idle;
  logic                                                    init_done;
  epoch_done_t     [ NUM_CHANNELS-1:0][COMPLETE_PORTS-1:0] done_events;
  extent_walk_t                                            walk;
  walk_done_t      [ NUM_CHANNELS-1:0]                     walk_done;
  reverse_write_t                                          reverse;
  logic                                                    command_valid;
  extent_command_t                                         command;
  logic            [POOL_EXTENT_W-1:0]                     trace_base;
  extent_state_t                                           state;
  logic                                                    command_done;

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
      .extent_filter_walk_o          (walk),
      .filter_extent_walk_done_i     (walk_done),
      .extent_filter_reverse_o       (reverse),
      .regs_extent_command_valid_i   (command_valid),
      .regs_extent_command_i         (command),
      .regs_extent_trace_base_i      (trace_base),
      .extent_regs_state_o           (state),
      .extent_regs_done_o            (command_done)
  );

  // a table without the snoop filter, driven by commands alone
  localparam int unsigned PLAIN_HOSTS = 2;

  logic                              plain_command_valid;
  extent_command_t                   plain_command;
  extent_result_t  [PLAIN_HOSTS-1:0] plain_result;
  logic            [PLAIN_HOSTS-1:0] plain_write_pending;
  logic            [PLAIN_HOSTS-1:0] plain_stall;
  logic                              plain_init_done;
  extent_walk_t                      plain_walk;
  reverse_write_t                    plain_reverse;
  extent_state_t                     plain_state;
  logic                              plain_done;

  edg_extent_table #(
      .NUM_HOSTS   (PLAIN_HOSTS),
      .NUM_CHANNELS(1),
      .COHERENT    (1'b0)
  ) dut_plain (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .ingress_extent_lookup_i       ('0),
      .extent_ingress_result_o       (plain_result),
      .ingress_extent_drop_i         ('0),
      .extent_ingress_write_pending_o(plain_write_pending),
      .extent_ingress_stall_o        (plain_stall),
      .ingress_extent_idle_i         ('1),
      .extent_init_done_o            (plain_init_done),
      .tracker_extent_done_i         ('0),
      .extent_filter_walk_o          (plain_walk),
      .filter_extent_walk_done_i     ('0),
      .extent_filter_reverse_o       (plain_reverse),
      .regs_extent_command_valid_i   (plain_command_valid),
      .regs_extent_command_i         (plain_command),
      .regs_extent_trace_base_i      (POOL_EXTENT_W'(12'h800)),
      .extent_regs_state_o           (plain_state),
      .extent_regs_done_o            (plain_done)
  );

  // reference state
  extent_entry_t                       map_model           [   NUM_HOSTS] [EXTENTS];
  reverse_entry_t                      reverse_model       [     EXTENTS];
  logic                                epoch_model         [   NUM_HOSTS];
  int                                  inflight_model      [   NUM_HOSTS] [      2];

  // command in progress
  logic                                command_busy;
  extent_command_t                     active_command;
  extent_status_e                      active_expected;
  logic                                active_coherent;
  logic            [POOL_EXTENT_W-1:0] active_pool_extent;
  int                                  active_start;
  int                                  active_serial;
  int                                  active_stage        [   NUM_HOSTS];
  logic                                refusal_expected;
  int                                  refusal_cycle;
  int                                  finish_cycle;

  // filter walk, 0 before the request, 1 while it runs, 2 once every channel has reported it
  int                                  walk_phase;
  int                                  walk_due            [NUM_CHANNELS];
  logic                                walk_reported       [NUM_CHANNELS];
  int                                  walk_done_at;
  int                                  walk_seen_cycle;
  int                                  walk_partial;
  int                                  walk_other_reasons;

  // reverse map copy expected in this cycle
  logic                                reverse_expected;
  reverse_write_t                      reverse_model_write;
  int                                  reverse_copies;

  // A lookup may return any stage between low and high, and never one below a stage its host
  // has already returned for the running command.
  typedef struct {
    int            host;
    int            index;
    int            due;
    extent_entry_t entry[STAGES];
    logic          epoch[STAGES];
    int            low;
    int            high;
    int            serial;
  } pending_lookup_t;

  typedef struct {
    int   host;
    logic epoch;
    int   due;
  } inflight_t;

  pending_lookup_t lookups_waiting   [        $];
  inflight_t       inflight          [        $];

  logic            held              [NUM_HOSTS];
  int              busy_skid         [NUM_HOSTS];
  extent_lookup_t  presented         [NUM_HOSTS];
  logic            forced            [NUM_HOSTS];
  int              forced_index      [NUM_HOSTS];
  int              forced_due        [NUM_HOSTS];
  int              cycle;
  int              errors;
  int              lookups_checked;
  int              commands_done;
  int              releases_done;
  int              coherent_releases;
  int              releasing_passed;
  int              refusals_at_end;
  int              status_seen       [        8];
  logic            random_drops;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic logic is_owner(input extent_command_t cmd, input int host);
    return cmd.owners[host];
  endfunction

  // a release whose owners' entries are all coherent, with their common pool extent
  function automatic logic release_is_coherent(input extent_command_t cmd,
                                               output logic [POOL_EXTENT_W-1:0] pool_extent);
    logic any_plain;
    logic any_coherent;
    pool_extent  = '0;
    any_plain    = 1'b0;
    any_coherent = 1'b0;
    if (cmd.cmd != EXT_CMD_RELEASE) return 1'b0;
    for (int h = NUM_HOSTS - 1; h >= 0; h--) begin
      if (cmd.owners[h]) begin
        if (map_model[h][cmd.index].coherent) any_coherent = 1'b1;
        else any_plain = 1'b1;
        pool_extent = map_model[h][cmd.index].pool_extent;
      end
    end
    return any_coherent && !any_plain;
  endfunction

  // a coherent release must name exactly the hosts holding the coherent mapping at the index
  function automatic logic release_refused(input extent_command_t cmd);
    logic [POOL_EXTENT_W-1:0] pool_extent;
    logic                     any_coherent;
    logic                     coherent;
    any_coherent = 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (cmd.owners[h] && map_model[h][cmd.index].coherent) any_coherent = 1'b1;
    end
    if (!any_coherent) return 1'b0;
    coherent = release_is_coherent(cmd, pool_extent);
    if (!coherent) return 1'b1;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (cmd.owners[h] && (map_model[h][cmd.index].pool_extent != pool_extent)) return 1'b1;
      if (!cmd.owners[h] && map_model[h][cmd.index].valid && map_model[h][cmd.index].coherent
          && (map_model[h][cmd.index].pool_extent == pool_extent)) begin
        return 1'b1;
      end
    end
    return 1'b0;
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
    if ((cmd.cmd == EXT_CMD_ADD) && reverse_model[cmd.pool_extent].present)
      return EXT_STATUS_COHERENT_BUSY;
    if ((cmd.cmd == EXT_CMD_RELEASE) && release_refused(cmd)) return EXT_STATUS_COHERENT_BUSY;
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
      entry.coherent    = cmd.coherent;
      entry.pool_extent = cmd.pool_extent;
    end
    return entry;
  endfunction

  function automatic extent_entry_t releasing_entry(input extent_entry_t entry);
    extent_entry_t releasing;
    releasing       = entry;
    releasing.valid = 1'b0;
    return releasing;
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
      active_stage[h]      = 0;
      forced[h]            = 1'b0;
      forced_index[h]      = 0;
      forced_due[h]        = 0;
    end
    for (int p = 0; p < EXTENTS; p++) reverse_model[p] = '0;
    lookups_waiting.delete();
    inflight.delete();
    command_busy     = 1'b0;
    refusal_expected = 1'b0;
    walk_phase       = 0;
    walk_done_at     = 0;
    reverse_expected = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      walk_due[c]      = 0;
      walk_reported[c] = 1'b0;
    end
    lookup        = '0;
    drop          = '0;
    done_events   = '0;
    walk_done     = '0;
    idle          = '1;
    command_valid = 1'b0;
    command       = '0;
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
    if ($urandom_range(1) == 0)
      cmd.pool_extent = POOL_EXTENT_W'($urandom_range(HOT_POOL_EXTENTS - 1));
    cmd.read     = 1'($urandom_range(1));
    cmd.write    = 1'($urandom_range(1));
    cmd.coherent = ($urandom_range(2) == 0);

    // half the releases name the hosts that hold the index, as software would
    if ((cmd.cmd == EXT_CMD_RELEASE) && ($urandom_range(1) == 0)) begin
      for (int h = 0; h < NUM_HOSTS; h++) cmd.owners[h] = map_model[h][cmd.index].valid;
    end
    return cmd;
  endfunction

  // Walk completions of each channel, given after random delays or with the last at a set
  // cycle. Walks of other reasons end at random and must be ignored.
  task automatic walk_service();
    int reported;
    walk_done = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if ($urandom_range(63) == 0) begin
        walk_done[c] = '{
            valid: 1'b1,
            reason: walk_reason_e'($urandom_range(int'(WALK_FATAL), int'(WALK_REPLAY))),
            host: HOST_ID_W'($urandom)
        };
        walk_other_reasons++;
      end
    end
    if (walk.valid) begin
      walk_seen_cycle = cycle;
      if (!command_busy || !active_coherent || (walk_phase != 0)) begin
        fail("walk request outside the first drain of a coherent release");
      end else if (walk.pool_extent != active_pool_extent) begin
        fail($sformatf("walk of pool extent %h, expected %h", walk.pool_extent, active_pool_extent
             ));
      end
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (command_busy && is_owner(
                active_command, h
            ) && (inflight_model[h][epoch_model[h]] != 0)) begin
          fail($sformatf(
               "walk requested with %0d requests of host %0d in flight before the release",
               inflight_model[h][epoch_model[h]],
               h
               ));
        end
      end
      walk_phase = 1;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        walk_reported[c] = 1'b0;
        walk_due[c] = cycle + 1 +
            (($urandom_range(3) == 0) ? $urandom_range(200) : $urandom_range(8));
        if (walk_done_at > cycle) begin
          walk_due[c] = (c == NUM_CHANNELS - 1) ? walk_done_at :
              walk_done_at - $urandom_range(walk_done_at - cycle - 1);
        end
      end
    end else if (walk_phase == 1) begin
      reported = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (!walk_reported[c] && (cycle >= walk_due[c])) begin
          walk_done[c]     = '{valid: 1'b1, reason: WALK_RELEASE, host: '0};
          walk_reported[c] = 1'b1;
        end
        if (walk_reported[c]) reported++;
      end
      if (reported == NUM_CHANNELS) begin
        walk_phase   = 2;
        walk_done_at = 0;
      end else if (reported != 0) begin
        walk_partial++;
      end
    end
  endtask

  // the filters' copy of the reverse map is written in the cycle of a coherent add's done
  task automatic check_reverse();
    if (plain_reverse.valid) fail("table without the filter wrote the filters' reverse map");
    if (reverse.valid !== reverse_expected) begin
      fail($sformatf("reverse map copy valid %b, expected %b", reverse.valid, reverse_expected));
    end else if (reverse_expected && ((reverse.pool_extent !== reverse_model_write.pool_extent)
                                      || (reverse.index !== reverse_model_write.index))) begin
      fail($sformatf(
           "reverse map copy of pool extent %h index %h, expected %h and %h",
           reverse.pool_extent,
           reverse.index,
           reverse_model_write.pool_extent,
           reverse_model_write.index
           ));
    end
    if (reverse_expected) reverse_copies++;
    reverse_expected = 1'b0;
  endtask

  task automatic check_result(input pending_lookup_t pending);
    extent_result_t seen;
    int             matched;
    int             lowest;
    logic           pass;
    seen    = result[pending.host];
    lowest  = pending.low;
    matched = -1;
    if (pending.serial == active_serial) begin
      if (active_stage[pending.host] > lowest) lowest = active_stage[pending.host];
    end
    for (int s = pending.high; s >= pending.low; s--) begin
      if ((seen.entry == pending.entry[s]) && (seen.epoch == pending.epoch[s])) matched = s;
    end
    for (int s = pending.high; s >= lowest; s--) begin
      if ((seen.entry == pending.entry[s]) && (seen.epoch == pending.epoch[s])) matched = s;
    end
    lookups_checked++;
    if (matched < 0) begin
      fail($sformatf(
           "host %0d index %0d: result %h epoch %0d, expected stage %0d to %0d, first %h epoch %0d",
           pending.host,
           pending.index,
           seen.entry,
           seen.epoch,
           pending.low,
           pending.high,
           pending.entry[pending.low],
           pending.epoch[pending.low]
           ));
    end else if (matched < lowest) begin
      fail($sformatf(
           "host %0d index %0d: stage %0d seen after stage %0d",
           pending.host,
           pending.index,
           matched,
           lowest
           ));
    end else if (pending.serial == active_serial) begin
      active_stage[pending.host] = matched;
    end

    // the ingress drops what fails the check, and passes WB and EVC on a releasing entry
    pass = seen.entry.valid && !(random_drops && ($urandom_range(7) == 0));
    if (!seen.entry.valid && seen.entry.coherent && ($urandom_range(1) == 0)) pass = 1'b1;
    if (forced_due[pending.host] != 0) pass = seen.entry.valid || seen.entry.coherent;
    inflight_model[pending.host][seen.epoch]++;
    if (!pass) begin
      drop[pending.host] = '{valid: 1'b1, epoch: seen.epoch};
      inflight_model[pending.host][seen.epoch]--;
    end else begin
      if (!seen.entry.valid) releasing_passed++;
      inflight.push_back('{host: pending.host, epoch: seen.epoch,
                         due: cycle + 3 + $urandom_range(($urandom_range(9) == 0) ? 400 : 60)});
      if (forced_due[pending.host] != 0) inflight[$].due = forced_due[pending.host];
    end
    forced_due[pending.host] = 0;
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
      if (active_coherent && (walk_phase != 2)) fail("coherent release ended before its walk");
      if (!active_coherent && (walk_phase != 0)) fail("walk requested by a plain command");
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (owners[h]) begin
          map_model[h][active_command.index] = command_entry(active_command);
          // a coherent release flips twice, so the epoch it drains last is the other one
          if (active_command.cmd == EXT_CMD_RELEASE) begin
            if (!active_coherent) epoch_model[h] = !epoch_model[h];
            if (inflight_model[h][!epoch_model[h]] != 0) begin
              fail($sformatf(
                   "release done with %0d requests of host %0d in flight in the drained epoch",
                   inflight_model[h][!epoch_model[h]],
                   h
                   ));
            end
          end
        end
      end
      if ((active_command.cmd == EXT_CMD_ADD) && active_command.coherent) begin
        reverse_model[active_command.pool_extent] = '{present: 1'b1, index: active_command.index};
        reverse_expected = 1'b1;
        reverse_model_write = '{
            valid: 1'b1,
            pool_extent: active_command.pool_extent,
            index: active_command.index
        };
      end
      if (active_coherent) begin
        reverse_model[active_pool_extent] = '0;
        coherent_releases++;
      end
      if (active_command.cmd == EXT_CMD_RELEASE) releases_done++;
    end
    if (shown) status_seen[active_expected]++;
    finish_cycle = cycle;
    commands_done++;
    command_busy = 1'b0;
    walk_phase   = 0;
    active_serial++;
    for (int h = 0; h < NUM_HOSTS; h++) active_stage[h] = 0;
  endtask

  task automatic start_command(input extent_command_t cmd);
    command_valid = 1'b1;
    command = cmd;
    active_command = cmd;
    active_expected = expected_status(cmd);
    active_coherent = release_is_coherent(cmd, active_pool_extent) &&
        (active_expected == EXT_STATUS_OK);
    active_start = cycle;
    command_busy = 1'b1;
    walk_phase = 0;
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

  // every stage a lookup of this host and index may return while the command runs
  function automatic pending_lookup_t expect_lookup(input int host, input int index);
    pending_lookup_t pending;
    extent_entry_t   old_entry;
    logic            old_epoch;
    old_entry      = map_model[host][index];
    old_epoch      = epoch_model[host];
    pending.host   = host;
    pending.index  = index;
    pending.due    = cycle + 2;
    pending.low    = 0;
    pending.high   = 0;
    pending.serial = active_serial;
    for (int s = 0; s < STAGES; s++) begin
      pending.entry[s] = old_entry;
      pending.epoch[s] = old_epoch;
    end
    if (command_busy && is_owner(
            active_command, host
        ) && (active_expected == EXT_STATUS_OK) &&
            !(command_valid && (active_start == cycle))) begin
      pending.high = 1;
      if (active_command.cmd == EXT_CMD_ADD) begin
        if (index == 32'(active_command.index)) pending.entry[1] = command_entry(active_command);
      end else if (!active_coherent) begin
        if (index == 32'(active_command.index)) pending.entry[1] = '0;
        pending.epoch[1] = !old_epoch;
      end else begin
        if (index == 32'(active_command.index)) begin
          pending.entry[1] = releasing_entry(old_entry);
          pending.entry[2] = '0;
        end
        pending.epoch[1] = !old_epoch;
        if (walk_phase == 1) pending.low = 1;
        if (walk_phase == 2) begin
          pending.low  = 1;
          pending.high = 2;
        end
      end
    end
    return pending;
  endfunction

  // one cycle of the bench, between the falling and the rising edge
  task automatic step(input int lookup_percent, input int command_percent);
    int slot_used[NUM_CHANNELS][COMPLETE_PORTS];

    drop          = '0;
    done_events   = '0;
    command_valid = 1'b0;

    check_done();
    check_reverse();
    if (command_busy && (cycle - active_start > COMMAND_TIMEOUT)) begin
      fail("command did not finish");
      command_busy = 1'b0;
    end
    if (command_busy && !state.busy && !command_done && (cycle > active_start + 1)) begin
      fail("busy dropped without a done pulse");
    end
    walk_service();

    // results of lookups served two cycles ago
    while ((lookups_waiting.size() != 0) && (lookups_waiting[0].due == cycle)) begin
      check_result(lookups_waiting.pop_front());
    end

    // completions at memory, at most one per channel side
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int s = 0; s < COMPLETE_PORTS; s++) slot_used[c][s] = 0;
    end
    for (int i = 0; i < inflight.size(); i++) begin
      if (inflight[i].due <= cycle) begin
        int c;
        int s;
        c = 32'($urandom_range(NUM_CHANNELS - 1));
        s = 32'($urandom_range(COMPLETE_PORTS - 1));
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

    // lookups, a held one first, then a forced one
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (!held[h]) begin
        presented[h] = '0;
        if (forced[h]) begin
          presented[h].valid = 1'b1;
          presented[h].index = EXTENT_INDEX_W'(forced_index[h]);
        end else if (init_done && ($urandom_range(99) < lookup_percent)) begin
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
        lookups_waiting.push_back(expect_lookup(h, 32'(presented[h].index)));
        held[h]   = 1'b0;
        forced[h] = 1'b0;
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

  // clear length, a command during the clear and one in the first cycle after it
  task automatic check_clear(input logic send_first, input extent_command_t first);
    int seen_at;
    seen_at = -1;
    for (int i = 0; i <= int'(CLEAR_CYCLES) + 2; i++) begin
      if (i == 0) begin
        command_valid    = 1'b1;
        command          = '{cmd: EXT_CMD_ADD, owners: 8'h01, default: '0};
        refusal_expected = 1'b1;
        refusal_cycle    = 0;
      end
      if (init_done && (seen_at < 0)) begin
        seen_at = i;
        if (send_first) start_command(first);
      end
      if (i == 1) begin
        if (!command_done || (state.status != EXT_STATUS_NOT_READY) || state.busy) begin
          fail("command before the clear end not refused as not ready");
        end
        refusal_expected = 1'b0;
        status_seen[EXT_STATUS_NOT_READY]++;
      end else if (i > 1) begin
        check_done();
      end
      check_reverse();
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
    check_reverse();
    walk_service();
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

  // one command run to its end with no traffic, and its status checked
  task automatic command_alone(input extent_command_t cmd, input extent_status_e expected);
    @(negedge clk);
    cycle++;
    step(0, 0);
    start_command(cmd);
    if (active_expected != expected) begin
      fail($sformatf("model expects status %0d where %0d was meant", active_expected, expected));
    end
    settle();
  endtask

  // second command in the last cycle of an add or of a release's drain
  task automatic refusal_at_end(input extent_cmd_e running, input logic coherent);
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
        write: 1'b1,
        coherent: coherent
    };
    second = '{
        cmd: EXT_CMD_ADD,
        owners: 8'h02,
        index: 12'd6,
        pool_extent: 12'h022,
        read: 1'b1,
        write: 1'b0,
        coherent: 1'b0
    };
    idle = '1;
    held_epoch = epoch_model[0];
    refusals_before = refusals_at_end;

    // one request of the owner holds a plain drain, the walk completion ends a coherent one
    quiet_cycle();
    if ((running == EXT_CMD_RELEASE) && !coherent) begin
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
    if (coherent && (running == EXT_CMD_RELEASE)) begin
      walk_done_at = complete_cycle;
      second_cycle = complete_cycle + WALK_END_CYCLES;
    end

    while (cycle < second_cycle + 8) begin
      quiet_cycle();
      if ((running == EXT_CMD_RELEASE) && !coherent && (cycle == complete_cycle)) begin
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
      fail($sformatf(
           "command %0d coherent %0d: the second command's refusal did not meet its end",
           running,
           coherent
           ));
    end
    check_map(0, 32'(first.index));
    check_map(1, 32'(second.index));
  endtask

  // run until a condition of the walk holds, with no traffic of the bench's own
  task automatic wait_walk_phase(input int phase, input int limit);
    int waited;
    waited = 0;
    while ((walk_phase != phase) && command_busy && (waited < limit)) begin
      @(negedge clk);
      cycle++;
      step(0, 0);
      waited++;
    end
    if (walk_phase != phase) fail($sformatf("walk phase %0d not reached", phase));
  endtask

  task automatic quiet_steps(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      step(0, 0);
    end
  endtask

  // a request of the given host at the index, held in flight until the given cycle
  task automatic held_request(input int host, input int index, input int due);
    forced[host]       = 1'b1;
    forced_index[host] = index;
    forced_due[host]   = due;
    quiet_steps(3);
    if (forced[host] || (forced_due[host] != 0)) fail("held request was not served");
  endtask

  // a coherent release with old-epoch requests in flight at each step
  task automatic coherent_release_steps();
    extent_command_t add;
    extent_command_t release_cmd;
    int              first_due;
    int              second_due;
    int              last_due;

    random_drops = 1'b0;
    add = '{
        cmd: EXT_CMD_ADD,
        owners: 8'h05,
        index: 12'd200,
        pool_extent: 12'h123,
        read: 1'b1,
        write: 1'b1,
        coherent: 1'b1
    };
    command_alone(add, EXT_STATUS_OK);
    release_cmd     = add;
    release_cmd.cmd = EXT_CMD_RELEASE;

    // first drain, held by a request made before the release
    first_due       = cycle + 300;
    held_request(0, 200, first_due);
    @(negedge clk);
    cycle++;
    step(0, 0);
    start_command(release_cmd);
    if (!active_coherent) fail("model does not see the release as coherent");

    // a writeback on the releasing entry, still in flight when the walk ends
    quiet_steps(40);
    second_due = first_due + 400;
    held_request(2, 200, second_due);
    walk_done_at = first_due + 150;
    wait_walk_phase(1, 400);
    if (walk_seen_cycle < first_due + 2) fail("walk requested before the first drain");
    if (walk_seen_cycle > first_due + int'(DRAIN_SLACK)) begin
      fail($sformatf("walk requested %0d cycles after the first drain", walk_seen_cycle - first_due
           ));
    end

    // during the walk the entries stay releasing, and a writeback still passes
    quiet_steps(20);
    last_due = walk_done_at + 300;
    held_request(0, 200, last_due);
    wait_walk_phase(2, 400);

    // the second flip, then the drain of the releasing epoch
    quiet_steps(4);
    forced[0]       = 1'b1;
    forced_index[0] = 200;
    forced[2]       = 1'b1;
    forced_index[2] = 200;
    while (command_busy && (cycle < last_due + 20)) begin
      @(negedge clk);
      cycle++;
      step(0, 0);
    end
    if (command_busy) fail("coherent release did not end after its last writeback");
    if (finish_cycle < last_due + 2) fail("coherent release ended before its second drain");
    if (finish_cycle > last_due + int'(DRAIN_SLACK)) begin
      fail($sformatf(
           "coherent release ended %0d cycles after its second drain", finish_cycle - last_due));
    end
    if (finish_cycle <= second_due) fail("coherent release ended before the first writeback");
    settle();
    check_map(0, 200);
    check_map(2, 200);

    // the reverse map is free again, so the pool extent can be mapped coherently elsewhere
    add.index  = 12'd201;
    add.owners = 8'h02;
    command_alone(add, EXT_STATUS_OK);
    release_cmd     = add;
    release_cmd.cmd = EXT_CMD_RELEASE;
    command_alone(release_cmd, EXT_STATUS_OK);
    random_drops = 1'b1;
  endtask

  // every refusal, each with the one ahead of it in the order also checked
  task automatic refusal_order();
    extent_command_t cmd;
    int              walks_before;

    cmd = '{
        cmd: EXT_CMD_ADD,
        owners: 8'h30,
        index: 12'd300,
        pool_extent: 12'h040,
        read: 1'b1,
        write: 1'b0,
        coherent: 1'b1
    };
    command_alone(cmd, EXT_STATUS_OK);

    // coherent and plain adds of a coherent pool extent, at other indices and hosts
    cmd.index = 12'd301;
    command_alone(cmd, EXT_STATUS_COHERENT_BUSY);
    cmd.coherent = 1'b0;
    cmd.owners   = 8'h01;
    command_alone(cmd, EXT_STATUS_COHERENT_BUSY);

    // busy map first, trace after
    cmd.index  = 12'd300;
    cmd.owners = 8'h10;
    command_alone(cmd, EXT_STATUS_BUSY_MAP);
    trace_base   = POOL_EXTENT_W'(12'h020);
    cmd.index    = 12'd302;
    cmd.coherent = 1'b1;
    command_alone(cmd, EXT_STATUS_COHERENT_BUSY);
    cmd.pool_extent = 12'h041;
    command_alone(cmd, EXT_STATUS_TRACE);
    trace_base = '0;

    // a non-coherent mapping made first is not seen by a coherent add
    cmd.coherent    = 1'b0;
    cmd.pool_extent = 12'h042;
    command_alone(cmd, EXT_STATUS_OK);
    cmd.index    = 12'd303;
    cmd.coherent = 1'b1;
    command_alone(cmd, EXT_STATUS_OK);

    // the two pool extents of one reverse map word keep each other's entry
    cmd = '{
        cmd: EXT_CMD_ADD,
        owners: 8'h40,
        index: 12'd305,
        pool_extent: 12'h061,
        read: 1'b1,
        write: 1'b1,
        coherent: 1'b1
    };
    command_alone(cmd, EXT_STATUS_OK);
    cmd.index       = 12'd306;
    cmd.pool_extent = 12'h060;
    command_alone(cmd, EXT_STATUS_OK);
    cmd.index = 12'd307;
    command_alone(cmd, EXT_STATUS_COHERENT_BUSY);
    cmd.pool_extent = 12'h061;
    command_alone(cmd, EXT_STATUS_COHERENT_BUSY);
    cmd = '{cmd: EXT_CMD_RELEASE, owners: 8'h40, index: 12'd306, default: '0};
    command_alone(cmd, EXT_STATUS_OK);
    cmd = '{
        cmd: EXT_CMD_ADD,
        owners: 8'h40,
        index: 12'd307,
        pool_extent: 12'h061,
        read: 1'b1,
        write: 1'b1,
        coherent: 1'b0
    };
    command_alone(cmd, EXT_STATUS_COHERENT_BUSY);
    cmd.pool_extent = 12'h060;
    command_alone(cmd, EXT_STATUS_OK);
    cmd = '{cmd: EXT_CMD_RELEASE, owners: 8'h40, index: 12'd305, default: '0};
    command_alone(cmd, EXT_STATUS_OK);
    cmd.index = 12'd307;
    command_alone(cmd, EXT_STATUS_OK);

    // a mixed or partial release is refused, a release of exactly the add's owners walks
    cmd = '{
        cmd: EXT_CMD_ADD,
        owners: 8'h01,
        index: 12'd304,
        pool_extent: 12'h050,
        read: 1'b1,
        write: 1'b1,
        coherent: 1'b0
    };
    command_alone(cmd, EXT_STATUS_OK);
    cmd.owners      = 8'h0C;
    cmd.pool_extent = 12'h051;
    cmd.coherent    = 1'b1;
    command_alone(cmd, EXT_STATUS_OK);
    cmd.cmd    = EXT_CMD_RELEASE;
    cmd.owners = 8'h0D;
    command_alone(cmd, EXT_STATUS_COHERENT_BUSY);
    cmd.owners = 8'h04;
    command_alone(cmd, EXT_STATUS_COHERENT_BUSY);
    cmd.owners = 8'h08;
    command_alone(cmd, EXT_STATUS_COHERENT_BUSY);
    cmd.owners = 8'h8C;
    command_alone(cmd, EXT_STATUS_NOT_VALID);
    cmd.owners = 8'h01;
    command_alone(cmd, EXT_STATUS_OK);
    walks_before = coherent_releases;
    cmd.owners   = 8'h0C;
    command_alone(cmd, EXT_STATUS_OK);
    if (coherent_releases != walks_before + 1) fail("release of every owner did not walk");
    for (int h = 0; h < 4; h++) check_map(h, 304);

    // coherent entries of two pool extents at one index cannot be released together
    cmd = '{
        cmd: EXT_CMD_ADD,
        owners: 8'h01,
        index: 12'd308,
        pool_extent: 12'h070,
        read: 1'b1,
        write: 1'b1,
        coherent: 1'b1
    };
    command_alone(cmd, EXT_STATUS_OK);
    cmd.owners      = 8'h02;
    cmd.pool_extent = 12'h071;
    command_alone(cmd, EXT_STATUS_OK);
    cmd.cmd    = EXT_CMD_RELEASE;
    cmd.owners = 8'h03;
    command_alone(cmd, EXT_STATUS_COHERENT_BUSY);
    cmd.owners = 8'h02;
    command_alone(cmd, EXT_STATUS_OK);
    cmd.owners = 8'h01;
    command_alone(cmd, EXT_STATUS_OK);

    // release what is left, which frees pool extent 0x040 for a new coherent add
    cmd = '{cmd: EXT_CMD_RELEASE, owners: 8'h30, index: 12'd300, default: '0};
    command_alone(cmd, EXT_STATUS_OK);
    cmd.index = 12'd302;
    command_alone(cmd, EXT_STATUS_NOT_VALID);
    cmd.owners = 8'h10;
    command_alone(cmd, EXT_STATUS_OK);
    cmd.index = 12'd303;
    command_alone(cmd, EXT_STATUS_OK);
    cmd = '{
        cmd: EXT_CMD_ADD,
        owners: 8'h01,
        index: 12'd301,
        pool_extent: 12'h040,
        coherent: 1'b1,
        default: '0
    };
    command_alone(cmd, EXT_STATUS_OK);
    cmd.cmd = EXT_CMD_RELEASE;
    command_alone(cmd, EXT_STATUS_OK);
  endtask

  // reset at one step of a coherent release, then the same add in the first cycle after the clear
  task automatic reset_in_coherent_release(input int at_step);
    extent_command_t add;
    extent_command_t release_cmd;

    random_drops = 1'b0;
    add = '{
        cmd: EXT_CMD_ADD,
        owners: 8'h03,
        index: 12'd77,
        pool_extent: 12'h155,
        read: 1'b1,
        write: 1'b0,
        coherent: 1'b1
    };
    command_alone(add, EXT_STATUS_OK);
    release_cmd     = add;
    release_cmd.cmd = EXT_CMD_RELEASE;
    held_request(1, 77, cycle + 200);
    @(negedge clk);
    cycle++;
    step(0, 0);
    start_command(release_cmd);
    walk_done_at = cycle + 500;
    quiet_steps(30);
    if (at_step >= 1) wait_walk_phase(1, 400);
    if (at_step >= 2) begin
      held_request(0, 77, cycle + 300);
      for (int c = 0; c < NUM_CHANNELS; c++) walk_due[c] = cycle + 1 + c;
      wait_walk_phase(2, 100);
      quiet_steps(20);
    end
    if (!command_busy || !state.busy)
      fail($sformatf("release ended before reset at step %0d", at_step));

    apply_reset();
    check_clear(1'b1, add);
    settle();
    check_map(0, 77);
    check_map(1, 77);
    command_alone(release_cmd, EXT_STATUS_OK);
    random_drops = 1'b1;
  endtask

  // the table without the filter refuses every coherent add, after the busy map and before trace
  task automatic plain_table_command(input extent_command_t cmd, input extent_status_e expected);
    int waited;
    @(negedge clk);
    plain_command_valid = 1'b1;
    plain_command       = cmd;
    @(negedge clk);
    plain_command_valid = 1'b0;
    waited = 0;
    while (!plain_done && (waited < 100)) begin
      @(negedge clk);
      waited++;
    end
    if (!plain_done || (plain_state.status != expected) || plain_state.busy) begin
      fail($sformatf(
           "table without the filter: command %0d coherent %0d status %0d, expected %0d",
           cmd.cmd,
           cmd.coherent,
           plain_state.status,
           expected
           ));
    end
    if (plain_walk.valid) fail("table without the filter requested a walk");
  endtask

  task automatic plain_build();
    extent_command_t cmd;
    if (!plain_init_done) fail("table without the filter never cleared its maps");
    cmd = '{
        cmd: EXT_CMD_ADD,
        owners: 8'h01,
        index: 12'd9,
        pool_extent: 12'h010,
        read: 1'b1,
        write: 1'b1,
        coherent: 1'b1
    };
    plain_table_command(cmd, EXT_STATUS_COHERENT_BUSY);
    cmd.coherent = 1'b0;
    plain_table_command(cmd, EXT_STATUS_OK);
    cmd.coherent = 1'b1;
    plain_table_command(cmd, EXT_STATUS_BUSY_MAP);
    cmd.index       = 12'd10;
    cmd.pool_extent = 12'h900;
    plain_table_command(cmd, EXT_STATUS_COHERENT_BUSY);
    cmd.coherent = 1'b0;
    plain_table_command(cmd, EXT_STATUS_TRACE);
    cmd = '{cmd: EXT_CMD_RELEASE, owners: 8'h01, index: 12'd9, default: '0};
    plain_table_command(cmd, EXT_STATUS_OK);
    plain_table_command(cmd, EXT_STATUS_NOT_VALID);
  endtask

  initial begin
    extent_command_t none;
    none                = '0;
    errors              = 0;
    lookups_checked     = 0;
    commands_done       = 0;
    releases_done       = 0;
    coherent_releases   = 0;
    releasing_passed    = 0;
    refusals_at_end     = 0;
    trace_base          = '0;
    cycle               = 0;
    random_drops        = 1'b1;
    active_serial       = 0;
    finish_cycle        = 0;
    walk_seen_cycle     = 0;
    plain_command_valid = 1'b0;
    plain_command       = '0;
    for (int i = 0; i < 8; i++) status_seen[i] = 0;
    reset_model();
    apply_reset();
    check_clear(1'b0, none);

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
    trace_base = '0;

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
          write: 1'b1,
          coherent: 1'b0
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
      begin
        pending_lookup_t pending;
        pending     = expect_lookup(0, 100);
        pending.due = cycle + 1;
        lookups_waiting.push_back(pending);
      end
      @(negedge clk);
      cycle++;
      while (lookups_waiting.size() != 0) check_result(lookups_waiting.pop_front());
      @(negedge clk);
      cycle++;
      drop = '0;
      if (inflight.size() == 1) inflight[0].due = cycle + 1000;
      cmd.cmd    = EXT_CMD_RELEASE;
      cmd.owners = 8'h01;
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
    settle();

    // coherent release step by step, then the refusal order, from clear maps
    apply_reset();
    check_clear(1'b0, none);
    coherent_release_steps();
    refusal_order();

    // reset in mid-traffic
    random_drops = 1'b1;
    run(3000, 70, 5);
    apply_reset();
    check_clear(1'b0, none);
    run(5000, 70, 5);
    settle();

    // reset at each step of a coherent release
    for (int at_step = 0; at_step < 3; at_step++) reset_in_coherent_release(at_step);

    // refusals at the end of a command, from clear maps
    apply_reset();
    check_clear(1'b0, none);
    refusal_at_end(EXT_CMD_ADD, 1'b0);
    refusal_at_end(EXT_CMD_RELEASE, 1'b0);
    refusal_at_end(EXT_CMD_ADD, 1'b1);
    refusal_at_end(EXT_CMD_RELEASE, 1'b1);

    plain_build();

    $display(
        "lookups checked %0d, commands %0d, releases %0d, coherent %0d, refusals at an end %0d",
        lookups_checked, commands_done, releases_done, coherent_releases, refusals_at_end);
    $display("releasing entries passed %0d", releasing_passed);
    $display(
        "statuses ok %0d busy map %0d trace %0d not valid %0d no owner %0d not ready %0d coherent busy %0d",
        status_seen[0], status_seen[1], status_seen[2], status_seen[3], status_seen[4],
        status_seen[5], status_seen[6]);
    for (int i = 0; i < 7; i++) begin
      if (status_seen[i] == 0) fail($sformatf("status %0d never produced", i));
    end
    if (coherent_releases < 10) fail($sformatf("only %0d coherent releases", coherent_releases));
    if (releasing_passed == 0) fail("no request passed on a releasing entry");
    $display("reverse map copies %0d, cycles with a partly reported walk %0d, other walks %0d",
             reverse_copies, walk_partial, walk_other_reasons);
    if (reverse_copies < 10) fail($sformatf("only %0d reverse map copies", reverse_copies));
    if ((NUM_CHANNELS > 1) && (walk_partial == 0))
      fail("no walk was reported by some channels only");
    if (walk_other_reasons == 0) fail("no walk of another reason was reported");
    if (errors != 0) $fatal(1, "tb_extent_table: %0d errors", errors);
    $display("tb_extent_table: pass");
    $finish;
  end

endmodule
