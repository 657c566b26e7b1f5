module tb_edg_trace_logger;
  import edg_pkg::*;
  import edg_trace_logger_model_pkg::*;

  localparam int unsigned NUM_HOSTS = 4;
  localparam int unsigned NUM_CHANNELS = 4;
  localparam int unsigned CHANNEL = 2;
  localparam int unsigned LOG_RECORDS = 256;
  localparam int unsigned REGION_LINE_W = 8;
  localparam int unsigned K = 2;
  localparam int unsigned RING_LINES = LOG_RECORDS / 4;
  localparam int unsigned EXTENT_LINES = 1 << (REGION_LINE_W - K);
  localparam longint CYCLE_WATCHDOG = 400000;
  localparam int unsigned FLUSH_LIMIT = 20000;

  logic                                clk;
  logic                                rst_n;
  logic                   [TIME_W-1:0] time_base;
  logic                   [      11:0] trace_base;
  trace_channel_command_t              command;
  trace_channel_state_t                state;
  trace_counters_t                     counters;
  logic                                failed_read;
  grant_t                              commit;
  logic                   [ SEQ_W-1:0] next_seq;
  logic                                request;
  logic                                urgent;
  logic                                hold;
  header_t                             header;
  logic                                log_grant;
  log_wdata_read_t                     wdata_read;
  wdata_t                              wdata;
  log_rdata_t                          rdata;
  logic                                write_done;
  logic                   [      11:0] write_index;
  logic                   [       1:0] write_resp;
  replay_command_t                     replay_command;
  log_line_t                           replay_line;
  logic                                pop;
  logic                                done;

  edg_trace_logger #(
      .NUM_HOSTS    (NUM_HOSTS),
      .NUM_CHANNELS (NUM_CHANNELS),
      .CHANNEL      (CHANNEL),
      .LOG_RECORDS  (LOG_RECORDS),
      .REGION_LINE_W(REGION_LINE_W)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_log_time_i          (time_base),
      .regs_log_trace_base_i    (trace_base),
      .trace_log_command_i      (command),
      .log_trace_state_o        (state),
      .log_regs_counters_o      (counters),
      .log_regs_failed_read_o   (failed_read),
      .arbiter_log_commit_i     (commit),
      .arbiter_log_next_seq_i   (next_seq),
      .log_arbiter_request_o    (request),
      .log_arbiter_urgent_o     (urgent),
      .log_arbiter_hold_o       (hold),
      .log_arbiter_header_o     (header),
      .arbiter_log_grant_i      (log_grant),
      .tracker_log_wdata_read_i (wdata_read),
      .log_tracker_wdata_o      (wdata),
      .tracker_log_rdata_i      (rdata),
      .tracker_log_write_done_i (write_done),
      .tracker_log_write_index_i(write_index),
      .tracker_log_write_resp_i (write_resp),
      .replay_log_command_i     (replay_command),
      .log_replay_line_o        (replay_line),
      .replay_log_pop_i         (pop),
      .replay_log_done_i        (done)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // traffic knobs, percent per cycle
  int unsigned         host_percent;
  int unsigned         unlogged_percent;
  int unsigned         eviction_percent = 15;
  int unsigned         evictions_offered;
  int unsigned         poison_evictions_offered;
  int unsigned         log_percent;
  bit                  log_paused;
  int unsigned         w_percent;
  int unsigned         b_max;
  int unsigned         r_max;
  int unsigned         pop_percent;
  int unsigned         b_fail_percent;
  int unsigned         r_fail_percent;

  // arbiter and time base
  longint              cycle;
  longint              time_offset;
  int unsigned         seq_counter;
  grant_t              grant_next;
  bit                  hold_prev;
  bit                  urgent_prev;
  bit                  replay_prev;
  bit                  in_reset;

  // capture
  capture_model        model;
  bit                  arm_request;
  bit                  arm_best_effort;
  int unsigned         arm_limit;
  int unsigned         arm_urgent;
  bit                  start_request;
  bit           [ 2:0] start_cause;
  bit           [47:0] start_cut;
  bit                  stop_request;
  bit           [ 2:0] stop_cause;
  bit                  logging;
  bit                  stopped_seen;
  bit                  flushed_seen;
  bit           [35:0] base_line;
  longint              region_lines;
  int unsigned         spill_count;
  int unsigned         offered;
  int unsigned         offered_prev;
  int unsigned         spill_count_prev;
  int unsigned         dropped_prev;
  bit                  hold_seen;
  bit                  region_full_seen;
  longint              region_full_cycle;
  bit                  counters_zero_check;

  // pool memory of the trace region
  line_bits_t          memory                   [bit [35:0]];

  // tracker model
  typedef struct {
    bit [35:0] line;
    bit [11:0] index;
    longint    granted;
  } log_command_t;

  typedef struct {
    longint    due;
    bit [35:0] line;
    bit [11:0] index;
    bit        held;
  } completion_t;

  // failed log beats: responses chosen by region line, and the damage the channel must keep
  localparam int FAIL_SLVERR = 1;
  localparam int FAIL_DECERR = 2;
  localparam int FAIL_POISON = 3;

  int                  write_fail_line      [longint];
  int                  read_fail_line       [longint];
  longint              hold_write_line;
  bit                  damage_valid;
  longint              damage_line;
  bit                  read_marked          [longint];
  line_bits_t          read_data            [longint];
  int unsigned         failed_writes;
  bit                  failed_read_sent;
  bit                  failed_read_due;
  int unsigned         failed_reads;
  int unsigned         marked_lines;
  longint              first_flagged;

  log_command_t        w_queue              [$];
  bit                  w_capture;
  log_command_t        w_capture_command;
  completion_t         b_pending            [$];
  completion_t         r_pending            [$];
  int                  writes_out;
  int                  reads_out;
  int                  writes_open;
  int                  reads_open;
  int                  staged_open;

  // replay
  bit                  replay_active;
  bit                  replay_was_active;
  bit                  replay_start_request;
  bit           [35:0] replay_base_line;
  int unsigned         read_count;
  int unsigned         present_count;
  int unsigned         replay_lines;
  longint              done_cycle;

  // results
  int unsigned         errors;
  int unsigned         case_errors;
  int unsigned         passed;
  int unsigned         failed;
  string               case_name;

  function automatic void fail(string text);
    case_errors++;
    $display("ERROR [%s] cycle %0d: %s", case_name, cycle, text);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic line_bits_t region_pattern(bit [35:0] line);
    line_bits_t value;
    for (int i = 0; i < 16; i++) value[32*i+:32] = {line[27:0], 4'(i)} ^ 32'h5A5A_0000;
    return value;
  endfunction

  function automatic line_bits_t memory_line(bit [35:0] line);
    return memory.exists(line) ? memory[line] : region_pattern(line);
  endfunction

  // a random pool line of this channel and its channel line
  function automatic bit [35:0] random_pool_line();
    bit [35:0] p;
    p = {$urandom(), $urandom()};
    for (int unsigned b = 0; b < K; b++) begin
      p[b] = 1'b0;
    end
    p[K-1:0] = 2'(CHANNEL ^ channel_of_pool_line(p, K));
    return p;
  endfunction

  function automatic longint region_size(bit [11:0] base);
    return longint'(4096 - base) * EXTENT_LINES;
  endfunction

  // drive one cycle: state outputs are sampled first, because they do not depend on inputs
  task automatic drive();
    bit        host_pick;
    bit        log_pick;
    bit [35:0] pool_line;
    bit [47:0] arrival;

    time_base   = 48'(time_offset + cycle);

    // log commands open as the unit's registers see them in this cycle
    writes_open = writes_out;
    reads_open  = reads_out;
    staged_open = w_queue.size();

    if (w_capture) begin
      w_capture = 1'b0;
      if (wdata.mask != '1 || wdata.poison != 1'b0) begin
        fail($sformatf("spill W mask %h poison %0d", wdata.mask, wdata.poison));
      end
      memory[w_capture_command.line] = wdata.data;
      b_pending.push_back('{cycle + 1 + $urandom_range(b_max), w_capture_command.line,
                          w_capture_command.index,
                          longint'(w_capture_command.line - base_line) == hold_write_line});
    end

    command.clear = 1'b0;
    command.start = 1'b0;
    command.stop = 1'b0;
    replay_command.start = 1'b0;

    if (arm_request) begin
      arm_request          = 1'b0;
      command.clear        = 1'b1;
      command.best_effort  = arm_best_effort;
      command.record_limit = arm_limit;
      command.urgent       = 12'(arm_urgent);
      model                = new(!arm_best_effort, arm_limit);
      base_line            = 36'(trace_base) << (REGION_LINE_W - K);
      region_lines         = region_size(trace_base);
      spill_count          = 0;
      offered              = 0;
      stopped_seen         = 1'b0;
      flushed_seen         = 1'b0;
      hold_seen            = 1'b0;
      region_full_seen     = 1'b0;
      counters_zero_check  = 1'b1;
    end
    if (start_request) begin
      start_request     = 1'b0;
      command.start     = 1'b1;
      command.capturing = 1'b1;
      command.cause     = start_cause;
      command.cut       = start_cut;
      model.start(start_cause, 24'(seq_counter), start_cut);
      logging = 1'b1;
      offered = 1;
      damage_valid = 1'b0;
    end else if (stop_request) begin
      stop_request      = 1'b0;
      command.stop      = 1'b1;
      command.capturing = 1'b0;
      command.cause     = stop_cause;
      model.stop(stop_cause, 24'(seq_counter), time_base);
      logging      = 1'b0;
      stopped_seen = 1'b1;
    end
    if (replay_start_request) begin
      replay_start_request  = 1'b0;
      replay_command.start  = 1'b1;
      replay_command.active = 1'b1;
      replay_active         = 1'b1;
      replay_base_line      = 36'(trace_base) << (REGION_LINE_W - K);
      region_lines          = region_size(trace_base);
      read_count            = 0;
      present_count         = 0;
      done_cycle            = -1;
      read_data.delete();
      read_marked.delete();
      first_flagged = -1;
    end
    replay_command.active = replay_active;

    // registered grant of the last pick
    commit = grant_next;
    next_seq = 24'(seq_counter);
    if (grant_next.valid && grant_next.logged
        && (grant_next.requester == REQUESTER_ID_W'(NUM_HOSTS + 1))) begin
      model.eviction(grant_next.header.lost, pool_line_of_header(grant_next.header.line),
                     grant_next.seq, grant_next.header.arrival, longint'(time_base));
      offered++;
      evictions_offered++;
      if (grant_next.header.lost) poison_evictions_offered++;
    end else if (grant_next.valid && grant_next.logged) begin
      model.commit(grant_next.requester[2:0], grant_next.header.opcode[2:0], grant_next.header.tag,
                   pool_line_of_header(grant_next.header.line), grant_next.seq,
                   grant_next.header.arrival, longint'(time_base));
      offered++;
    end

    // pick: the log requester is first class while urgent, hosts wait while the hold was on
    log_pick  = 1'b0;
    host_pick = 1'b0;
    if (request && !log_paused) begin
      log_pick = urgent_prev ? 1'b1 : chance(log_percent);
    end
    if (!log_pick && !hold_prev && chance(host_percent)) host_pick = 1'b1;

    log_grant  = log_pick;
    grant_next = '0;
    if (log_pick) begin
      take_log_grant();
      grant_next.valid     = 1'b1;
      grant_next.requester = REQUESTER_ID_W'(NUM_HOSTS);
      grant_next.header    = header;
    end else if (host_pick) begin
      pool_line                  = random_pool_line();
      arrival                    = 48'(time_base - $urandom_range(200, 20));
      grant_next.valid           = 1'b1;
      grant_next.requester       = REQUESTER_ID_W'($urandom_range(NUM_HOSTS - 1));
      grant_next.header.opcode   = opcode_e'($urandom_range(int'(OP_EVC)));
      grant_next.header.tag      = 8'($urandom());
      grant_next.header.line     = pool_line >> K;
      grant_next.header.arrival  = arrival;
      grant_next.header.slot     = 4'($urandom());
      grant_next.header.epoch    = 1'($urandom());
      grant_next.seq             = 24'(seq_counter);
      grant_next.first_class     = 1'($urandom());
      grant_next.entry           = 8'($urandom());
      grant_next.logged          = logging && !chance(unlogged_percent);
      grant_next.header.coherent = 1'($urandom());
      // an eviction commit of the victim offered at the pick, which takes the pick's time
      if (chance(eviction_percent)) begin
        grant_next.requester       = REQUESTER_ID_W'(NUM_HOSTS + 1);
        grant_next.header.opcode   = OP_EVICT;
        grant_next.header.tag      = '0;
        grant_next.header.arrival  = time_base;
        grant_next.header.lost     = 1'($urandom());
        grant_next.header.coherent = 1'b1;
        grant_next.header.slot     = '0;
        grant_next.header.epoch    = 1'b0;
        grant_next.first_class     = 1'b1;
      end
      seq_counter++;
    end

    // tracker: W data in grant order, B and R in any order
    wdata_read = '0;
    if (w_queue.size() != 0 && w_queue[0].granted < cycle && chance(w_percent)) begin
      w_capture_command = w_queue.pop_front();
      wdata_read.valid  = 1'b1;
      wdata_read.index  = w_capture_command.index;
      w_capture         = 1'b1;
    end
    write_done  = 1'b0;
    write_index = $urandom();
    write_resp  = 2'($urandom_range(1));
    begin
      int b;
      completion_t c;
      b = take_due(b_pending);
      if (b >= 0) begin
        longint n;
        c = b_pending[b];
        b_pending.delete(b);
        n = longint'(c.line - base_line);
        write_done = 1'b1;
        write_index = c.index;
        if (write_fail_line.exists(n) || chance(b_fail_percent)) begin
          write_resp = ($urandom_range(1) == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
          failed_writes++;
          if (!damage_valid || n < damage_line) damage_line = n;
          damage_valid = 1'b1;
        end
        writes_out--;
      end
    end
    // a failed log read is reported to the interrupts in the next cycle
    failed_read_due = failed_read_sent;
    failed_read_sent = 1'b0;
    rdata = '0;
    begin
      int r;
      completion_t c;
      r = take_due(r_pending);
      if (r >= 0) begin
        longint n;
        int kind;
        c = r_pending[r];
        r_pending.delete(r);
        n = longint'(c.line - replay_base_line);
        kind = read_fail_line.exists(n) ? read_fail_line[n] :
            (chance(r_fail_percent) ? $urandom_range(FAIL_POISON, FAIL_SLVERR) : 0);
        rdata.valid = 1'b1;
        rdata.index = c.index;
        rdata.resp   = (kind == FAIL_SLVERR) ? AXI_RESP_SLVERR :
            (kind == FAIL_DECERR) ? AXI_RESP_DECERR : 2'($urandom_range(1));
        rdata.poison = (kind == FAIL_POISON);
        // a failed beat brings whatever data the memory had
        rdata.data = (kind == FAIL_SLVERR || kind == FAIL_DECERR) ? {16{$urandom()}} :
            memory_line(c.line);
        read_data[n] = rdata.data;
        read_marked[n] = (kind != 0) || (damage_valid && n == damage_line);
        if (kind != 0) failed_reads++;
        failed_read_sent = (kind != 0);
        if (read_marked[n]) marked_lines++;
        reads_out--;
      end
    end

    // replay sequencer
    pop = 1'b0;
    if (replay_active && replay_line.valid && done_cycle < 0 && chance(pop_percent)) begin
      if (!read_data.exists(present_count)) begin
        fail($sformatf("replay line %0d presented before its read returned", present_count));
      end else begin
        if (replay_line.data != read_data[present_count]) begin
          fail($sformatf(
               "replay line %0d differs from region line %h",
               present_count,
               replay_base_line + 36'(present_count)
               ));
        end
        // replay stops at the first marked line, so marks behind it need not show
        if ((first_flagged < 0 || replay_line.failed) &&
            replay_line.failed != read_marked[present_count]) begin
          fail($sformatf(
               "replay line %0d marked %0d, expected %0d",
               present_count,
               replay_line.failed,
               read_marked[present_count]
               ));
        end
        if (replay_line.failed && first_flagged < 0) first_flagged = present_count;
      end
      pop = 1'b1;
      present_count++;
    end
    if (replay_active && done_cycle < 0 && present_count == replay_lines && !pop) begin
      done_cycle = cycle;
    end
    done = replay_active && done_cycle >= 0;
    replay_was_active = replay_active;
  endtask

  function automatic bit [35:0] pool_line_of_header(bit [35:0] channel_line);
    bit [35:0] p;
    p = channel_line << K;
    p[K-1:0] = 2'(CHANNEL ^ channel_of_pool_line(p, K));
    return p;
  endfunction

  // index of a random due completion, or -1
  function automatic int take_due(ref completion_t list[$]);
    int due[$];
    foreach (list[i]) if (list[i].due <= cycle && !list[i].held) due.push_back(i);
    if (due.size() == 0) return -1;
    return due[$urandom_range(due.size()-1)];
  endfunction

  task automatic take_log_grant();
    log_command_t c;
    c.line    = header.line;
    c.index   = {header.slot, header.tag};
    c.granted = cycle;
    if (header.arrival != '0 || header.epoch != 1'b0) begin
      fail($sformatf("log header has arrival %h epoch %0d", header.arrival, header.epoch));
    end
    if (header.opcode == OP_WR) begin
      if (replay_active) fail("spill write during replay");
      if (header.line != base_line + 36'(spill_count)) begin
        fail($sformatf(
             "spill %0d to line %h, expected %h",
             spill_count,
             header.line,
             base_line + 36'(spill_count)
             ));
      end
      // a spill write carries its region line modulo 4096, whose low bits are its ring line
      if (c.index != 12'(spill_count % 4096)) begin
        fail($sformatf("spill %0d with index %0d", spill_count, c.index));
      end
      // a B names its write by the index alone, so no two writes in flight share one
      foreach (b_pending[i]) begin
        if (b_pending[i].index == c.index)
          fail($sformatf("index %0d of spill %0d in flight twice", c.index, spill_count));
      end
      foreach (w_queue[i]) begin
        if (w_queue[i].index == c.index)
          fail($sformatf("index %0d of spill %0d in flight twice", c.index, spill_count));
      end
      if (w_capture && w_capture_command.index == c.index) begin
        fail($sformatf("index %0d of spill %0d in flight twice", c.index, spill_count));
      end
      spill_count++;
      writes_out++;
      w_queue.push_back(c);
    end else if (header.opcode == OP_RD) begin
      // the read enable is registered, so a read can follow the end of replay by one cycle
      if (!replay_was_active) fail("log read outside replay");
      if (done_cycle >= 0 && cycle > done_cycle) fail("log read after done");
      if (header.line != replay_base_line + 36'(read_count)) begin
        fail($sformatf(
             "log read %0d of line %h, expected %h",
             read_count,
             header.line,
             replay_base_line + 36'(read_count)
             ));
      end
      if (c.index != 12'(read_count % RING_LINES)) begin
        fail($sformatf("log read %0d into ring line %0d", read_count, c.index));
      end
      read_count++;
      reads_out++;
      r_pending.push_back('{cycle + 2 + $urandom_range(r_max), c.line, c.index, 1'b0});
    end else begin
      fail($sformatf("log command opcode %0d", header.opcode));
    end
  endtask

  // checks on the outputs of the cycle, after the inputs have settled
  task automatic observe();
    if (hold) begin
      hold_seen = 1'b1;
      if (command.best_effort || !(command.capturing || (stopped_seen && !flushed_seen))) begin
        fail("hold outside lossless capture or flush");
      end
      if (!urgent) fail("hold without urgent");
    end
    if (command.urgent > 12'(RING_LINES) && urgent != (hold || replay_prev)) begin
      fail("urgent differs from the hold or replay");
    end
    if (command.urgent == '0 && !urgent) fail("urgent low at level 0");

    if (command.clear) begin
      // state of the last capture until the clear takes effect
    end else if (state.flushed && !flushed_seen) begin
      flushed_seen = 1'b1;
      if (!stopped_seen) fail("flushed before a stop");
      if (writes_open != 0 || staged_open != 0) begin
        fail($sformatf("flushed with %0d writes open, %0d W reads left", writes_open, staged_open));
      end
    end else if (!state.flushed && flushed_seen) begin
      fail("flushed fell before a clear");
    end
    if (state.idle && (writes_open != 0 || reads_open != 0 || staged_open != 0)) begin
      fail($sformatf(
           "idle with %0d writes, %0d reads, %0d staged lines open",
           writes_open,
           reads_open,
           staged_open
           ));
    end

    if (counters_zero_check && !command.clear) begin
      counters_zero_check = 1'b0;
      if (counters.records != 0 || counters.dropped != 0 || counters.spilled != 0) begin
        fail("counters not cleared by the arm");
      end
    end
    if (counters.dropped > dropped_prev) begin
      if (!command.best_effort) fail("record dropped in lossless mode");
      // a drop needs the whole ring, the waiting line and three packed records
      if (longint'(offered_prev) - 4 * longint'(spill_count_prev) < 4 * RING_LINES + 7) begin
        fail($sformatf(
             "drop with %0d records offered and %0d lines spilled", offered_prev, spill_count_prev
             ));
      end
    end
    if (failed_read != failed_read_due) begin
      fail($sformatf("failed read event %0d, expected %0d", failed_read, failed_read_due));
    end

    // the damage follows the failed B by a few cycles and is never ahead of the model
    if (state.damaged != counters.damage.valid) fail("damaged flag differs from TRACE_DAMAGED");
    if (!command.start && counters.damage.valid &&
        (!damage_valid || longint'(counters.damage.line) < damage_line)) begin
      fail(
          $sformatf(
          "damage at line %0d, model %0d valid %0d", counters.damage.line, damage_line, damage_valid
          ));
    end
    if (model != null && model.limit != 0 && !command.clear) begin
      if (counters.records > model.limit) fail("records over the limit");
      if (state.limit != (counters.records == model.limit)) begin
        fail($sformatf("limit flag %0d with %0d records", state.limit, counters.records));
      end
    end
    if (state.region_full && !region_full_seen) begin
      region_full_seen  = 1'b1;
      region_full_cycle = cycle;
      if (longint'(offered) / 4 < region_lines - 4) begin
        fail($sformatf("region full after %0d records of %0d lines", offered, region_lines));
      end
    end

    offered_prev     = offered;
    spill_count_prev = spill_count;
    dropped_prev     = counters.dropped;
    hold_prev        = hold;
    urgent_prev      = urgent;
    replay_prev      = replay_command.active;
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
    if (in_reset) begin
      drive_idle();
    end else begin
      drive();
    end
    #1;
    if (!in_reset) observe();
    if (cycle > CYCLE_WATCHDOG) begin
      fail("cycle watchdog");
      report();
    end
  endtask

  task automatic idle(int n);
    repeat (n) tick();
  endtask

  task automatic drive_idle();
    time_base      = 48'(time_offset + cycle);
    command        = '0;
    commit         = '0;
    next_seq       = '0;
    log_grant      = 1'b0;
    wdata_read     = '0;
    rdata          = '0;
    write_done     = 1'b0;
    write_index    = '0;
    write_resp     = '0;
    replay_command = '0;
    pop            = 1'b0;
    done           = 1'b0;
  endtask

  // bench state back to reset, as the rest of the block would be
  task automatic clear_bench();
    seq_counter          = 0;
    grant_next           = '0;
    hold_prev            = 1'b0;
    urgent_prev          = 1'b0;
    replay_prev          = 1'b0;
    logging              = 1'b0;
    arm_request          = 1'b0;
    start_request        = 1'b0;
    stop_request         = 1'b0;
    replay_active        = 1'b0;
    replay_was_active    = 1'b0;
    replay_start_request = 1'b0;
    stopped_seen         = 1'b0;
    flushed_seen         = 1'b0;
    w_queue.delete();
    b_pending.delete();
    r_pending.delete();
    write_fail_line.delete();
    read_fail_line.delete();
    read_data.delete();
    read_marked.delete();
    hold_write_line     = -1;
    failed_read_sent    = 1'b0;
    failed_read_due     = 1'b0;
    damage_valid        = 1'b0;
    damage_line         = 0;
    failed_writes       = 0;
    failed_reads        = 0;
    marked_lines        = 0;
    first_flagged       = -1;
    w_capture           = 1'b0;
    writes_out          = 0;
    reads_out           = 0;
    dropped_prev        = 0;
    offered             = 0;
    offered_prev        = 0;
    spill_count         = 0;
    spill_count_prev    = 0;
    counters_zero_check = 1'b0;
    model               = null;
    done_cycle          = -1;
  endtask

  task automatic reset_dut(int cycles);
    in_reset = 1'b1;
    rst_n    = 1'b0;
    clear_bench();
    idle(cycles);
    @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic set_traffic(int unsigned hosts, int unsigned logs, int unsigned w, int unsigned b,
                             int unsigned r, int unsigned pops);
    host_percent     = hosts;
    unlogged_percent = 5;
    log_percent      = logs;
    log_paused       = 1'b0;
    w_percent        = w;
    b_max            = b;
    r_max            = r;
    pop_percent      = pops;
    b_fail_percent   = 0;
    r_fail_percent   = 0;
  endtask

  task automatic start_case(string name);
    case_name   = name;
    case_errors = 0;
    set_traffic(50, 50, 60, 20, 20, 50);
    trace_base = 12'd4000;
    reset_dut(3);
  endtask

  task automatic end_case();
    errors = errors + case_errors;
    if (case_errors == 0) begin
      passed++;
      $display("PASS %s", case_name);
    end else begin
      failed++;
      $display("FAIL %s", case_name);
    end
  endtask

  task automatic report();
    $display("%0d passed, %0d failed, %0d eviction records offered, %0d of them poison", passed,
             failed, evictions_offered, poison_evictions_offered);
    if (poison_evictions_offered == 0 || evictions_offered == poison_evictions_offered) begin
      fail("eviction records of both kinds were not offered");
    end
    if (failed != 0 || errors != 0) $fatal(1, "trace logger test failed");
    $finish;
  endtask

  // capture steps

  task automatic arm(bit best_effort, int unsigned limit, int unsigned urgent_level);
    arm_request     = 1'b1;
    arm_best_effort = best_effort;
    arm_limit       = limit;
    arm_urgent      = urgent_level;
  endtask

  task automatic start(bit [2:0] cause);
    start_request = 1'b1;
    start_cause   = cause;
    start_cut     = 48'(time_offset + cycle + 1 - $urandom_range(30));
  endtask

  task automatic stop(bit [2:0] cause);
    stop_request = 1'b1;
    stop_cause   = cause;
  endtask

  task automatic wait_flushed();
    int n;
    n = 0;
    log_paused = 1'b0;
    while (!flushed_seen && n < FLUSH_LIMIT) begin
      tick();
      n++;
    end
    if (!flushed_seen) fail($sformatf("not flushed %0d cycles after the stop", n));
  endtask

  task automatic check_capture();
    line_bits_t lines[$];
    for (int unsigned n = 0; n < spill_count; n++) begin
      if (!memory.exists(base_line + 36'(n))) begin
        fail($sformatf("region line %0d never written", n));
        lines.push_back('0);
      end else begin
        lines.push_back(memory[base_line+36'(n)]);
      end
    end
    model.check(lines, counters.records, counters.dropped, counters.spilled);
    foreach (model.errors[i]) fail(model.errors[i]);
    if (state.dropped != (counters.dropped != 0)) fail("dropped flag differs from TRACE_DROPPED");
    check_damage("after the flush");
    $display("  %0d lines, %0d commit records, %0d lost in %0d gaps, %0d pads", spill_count,
             model.records_seen, model.lost_seen, model.gaps_seen, model.pads_seen);
  endtask

  task automatic check_damage(string when);
    if (counters.damage.valid != damage_valid ||
        (damage_valid && longint'(counters.damage.line) != damage_line)) begin
      fail($sformatf(
           "%s: damage valid %0d line %0d, expected %0d line %0d",
           when,
           counters.damage.valid,
           counters.damage.line,
           damage_valid,
           damage_line
           ));
    end
  endtask

  // one whole capture with the traffic set by the caller
  task automatic capture(bit best_effort, int unsigned limit, int unsigned urgent_level,
                         int unsigned cycles, bit same_cycle_start);
    arm(best_effort, limit, urgent_level);
    if (same_cycle_start) begin
      start(3'd4);
      tick();
    end else begin
      idle($urandom_range(3, 1));
      start(3'($urandom_range(3, 1)));
      tick();
    end
    // the capture control stops a full region a few cycles after the channel reports it
    for (int unsigned i = 0; i < cycles && !region_full_seen; i++) tick();
    if (region_full_seen) begin
      idle(3);
      stop(3'd4);
    end else begin
      stop(3'd3);
    end
    tick();
    wait_flushed();
    check_capture();
  endtask

  task automatic replay(int unsigned lines);
    int n;
    replay_lines         = lines;
    replay_start_request = 1'b1;
    tick();
    n = 0;
    while ((done_cycle < 0 || reads_out != 0) && n < FLUSH_LIMIT) begin
      tick();
      n++;
    end
    if (done_cycle < 0) fail($sformatf("%0d of %0d lines presented", present_count, lines));
    idle(2);
    if (request) fail("log request after done");
    if (!state.idle) fail("not idle after the replay");
    if (read_count > lines + RING_LINES)
      fail($sformatf("%0d log reads for %0d lines", read_count, lines));
    replay_active = 1'b0;
    tick();
  endtask

  // cases

  task automatic case_basic();
    start_case("short lossless capture, partial last line");
    set_traffic(30, 60, 70, 10, 10, 50);
    unlogged_percent = 0;
    arm(1'b0, 0, RING_LINES / 2);
    start(3'd1);
    tick();
    // start, eight commits and the stop leave two pads
    while (model.commits.size() + (grant_next.valid && grant_next.logged) < 8) tick();
    host_percent = 0;
    idle(2);
    stop(3'd3);
    tick();
    wait_flushed();
    check_capture();
    if (model.commits.size() != 8 || model.pads_seen != 2) begin
      fail($sformatf("%0d commits, %0d pads", model.commits.size(), model.pads_seen));
    end
    end_case();
  endtask

  task automatic case_stop_cycle_commit();
    start_case("commit in the stop cycle and a full last line");
    set_traffic(0, 60, 70, 10, 10, 50);
    arm(1'b0, 0, RING_LINES / 2);
    start(3'd1);
    tick();
    idle(3);
    // start and two commits, the second reaching the logger with the stop, make one full line
    unlogged_percent = 0;
    host_percent = 100;
    tick();
    tick();
    host_percent = 0;
    stop(3'd3);
    tick();
    wait_flushed();
    check_capture();
    if (model.commits.size() != 2 || model.pads_seen != 0 || spill_count != 1) begin
      fail($sformatf(
           "%0d commits, %0d pads, %0d lines", model.commits.size(), model.pads_seen, spill_count));
    end
    end_case();
  endtask

  task automatic case_same_cycle_start();
    start_case("immediate start in the arm cycle, urgent level 0");
    set_traffic(40, 30, 80, 10, 10, 50);
    capture(1'b0, 0, 0, 300, 1'b1);
    end_case();
  endtask

  task automatic case_ring_wrap();
    start_case("lossless capture wrapping the ring many times");
    set_traffic(70, 40, 80, 15, 10, 50);
    capture(1'b0, 0, RING_LINES + 1, 6000, 1'b0);
    if (model.records_seen < 8 * LOG_RECORDS) fail("ring did not wrap enough");
    end_case();
  endtask

  task automatic case_lossless_hold();
    int unsigned hold_cycles;
    start_case("lossless hold with a slow spill");
    set_traffic(100, 10, 30, 40, 10, 50);
    arm(1'b0, 0, RING_LINES + 1);
    start(3'd2);
    tick();
    hold_cycles = 0;
    for (int i = 0; i < 5000; i++) begin
      // spill stalled in bursts to fill the ring
      log_paused = ((i / 600) % 2 == 0);
      tick();
      if (hold) hold_cycles++;
    end
    log_paused = 1'b0;
    stop(3'd3);
    tick();
    wait_flushed();
    check_capture();
    if (hold_cycles == 0) fail("hold never raised");
    $display("  hold on for %0d cycles", hold_cycles);
    end_case();
  endtask

  task automatic case_hold_in_flush();
    int n;
    start_case("lossless hold kept through the flush");
    set_traffic(100, 20, 80, 10, 10, 50);
    arm(1'b0, 0, RING_LINES + 1);
    start(3'd1);
    tick();
    idle(20);
    log_paused = 1'b1;
    n = 0;
    while (!hold && n < 4 * LOG_RECORDS) begin
      tick();
      n++;
    end
    if (!hold) fail("hold never raised with the spill stopped");
    stop(3'd3);
    tick();
    for (int i = 0; i < 50; i++) begin
      tick();
      if (!hold) fail("hold dropped in the flush with the ring full");
    end
    wait_flushed();
    check_capture();
    if (hold) fail("hold after the flush");
    end_case();
  endtask

  task automatic case_best_effort();
    start_case("best effort with a slow spill: drops and gap records");
    set_traffic(100, 10, 40, 30, 10, 50);
    unlogged_percent = 0;
    arm(1'b1, 0, RING_LINES / 2);
    start(3'd1);
    tick();
    for (int i = 0; i < 6000; i++) begin
      log_paused = ((i / 500) % 2 == 0);
      tick();
    end
    log_paused = 1'b0;
    stop(3'd3);
    tick();
    wait_flushed();
    check_capture();
    if (model.gaps_seen < 2) fail("fewer than two gap records");
    if (!state.dropped) fail("dropped flag low");
    end_case();
  endtask

  task automatic case_stop_waits();
    start_case("best effort stop waiting for room behind a gap");
    set_traffic(100, 50, 80, 10, 10, 50);
    unlogged_percent = 0;
    arm(1'b1, 0, RING_LINES / 2);
    start(3'd1);
    tick();
    idle(20);
    log_paused = 1'b1;
    idle(4 * RING_LINES + 200);
    if (counters.dropped == 0) fail("no drop with the spill stopped");
    stop(3'd1);
    tick();
    idle(30);
    if (state.flushed) fail("flushed with the spill stopped");
    wait_flushed();
    check_capture();
    end_case();
  endtask

  task automatic case_record_limit();
    start_case("record limit");
    set_traffic(80, 50, 80, 10, 10, 50);
    capture(1'b0, 37, RING_LINES / 2, 400, 1'b0);
    if (model.records_seen != 37 || !state.limit) begin
      fail($sformatf("%0d records, limit flag %0d", model.records_seen, state.limit));
    end
    end_case();
  endtask

  task automatic case_limit_best_effort();
    start_case("record limit with drops in best effort");
    set_traffic(100, 10, 40, 30, 10, 50);
    unlogged_percent = 0;
    arm(1'b1, 700, RING_LINES / 2);
    start(3'd1);
    tick();
    for (int i = 0; i < 3000; i++) begin
      log_paused = (i < 900);
      tick();
    end
    stop(3'd2);
    tick();
    wait_flushed();
    check_capture();
    if (model.records_seen != 700 || model.lost_seen == 0) begin
      fail($sformatf("%0d records, %0d lost", model.records_seen, model.lost_seen));
    end
    end_case();
  endtask

  task automatic case_region_full();
    int n;
    start_case("region full with a small region");
    trace_base = 12'hFFE;
    set_traffic(100, 60, 90, 10, 10, 50);
    arm(1'b0, 0, RING_LINES / 4);
    start(3'd2);
    tick();
    n = 0;
    while (!region_full_seen && n < 4000) begin
      tick();
      n++;
    end
    if (!region_full_seen) fail("region full never raised");
    // the stop reaches the channel a few cycles after its cause
    idle(3);
    stop(3'd4);
    tick();
    wait_flushed();
    check_capture();
    if (spill_count > region_lines)
      fail($sformatf("%0d lines in a region of %0d", spill_count, region_lines));
    if (longint'(spill_count) < region_lines - 4) fail("region not filled");
    end_case();
  endtask

  task automatic case_replay();
    int unsigned lines;
    start_case("capture, then replay with R data out of order");
    set_traffic(60, 50, 80, 10, 30, 40);
    capture(1'b0, 0, RING_LINES / 2, 1500, 1'b0);
    lines = spill_count;
    replay(lines);
    if (present_count != lines) fail("lines presented");
    end_case();
  endtask

  task automatic case_replay_region_end();
    int n;
    start_case("replay reads stop at the end of the region");
    trace_base = 12'hFFE;
    set_traffic(0, 60, 80, 10, 8, 70);
    replay_lines         = 1 << 20;
    replay_start_request = 1'b1;
    tick();
    n = 0;
    while (present_count < region_lines && n < 5000) begin
      tick();
      n++;
    end
    idle(100);
    if (present_count != region_lines || read_count != region_lines) begin
      fail($sformatf(
           "%0d lines presented, %0d read, region %0d", present_count, read_count, region_lines));
    end
    if (request) fail("log request past the region");
    replay_active = 1'b0;
    idle(5);
    end_case();
  endtask

  task automatic case_all_users();
    int n;
    start_case("every ring user at full rate, replay abort under a new capture");
    set_traffic(100, 100, 100, 2, 2, 100);
    capture(1'b0, 0, RING_LINES / 2, 2000, 1'b0);
    replay(spill_count);

    // abort with reads in flight, then capture while their data returns
    set_traffic(100, 100, 100, 2, 150, 30);
    replay_lines         = spill_count;
    replay_start_request = 1'b1;
    tick();
    idle(40);
    if (reads_out == 0) fail("no read in flight at the abort");
    replay_active = 1'b0;
    trace_base = 12'd4010;
    capture(1'b0, 0, RING_LINES / 2, 600, 1'b0);
    n = 0;
    while (reads_out != 0 && n < 1000) begin
      tick();
      n++;
    end
    idle(3);
    if (!state.idle) fail("not idle after the late reads");
    end_case();
  endtask

  task automatic case_reset_mid_capture();
    start_case("reset in mid capture, then a clean capture");
    set_traffic(90, 40, 60, 10, 10, 50);
    arm(1'b0, 0, RING_LINES / 2);
    start(3'd1);
    tick();
    idle(700);
    reset_dut(2);
    tick();
    if (request || hold || state != trace_channel_state_t'(6'b000100) || counters != '0 ||
        replay_line.valid) begin
      fail($sformatf("after reset: request %0d hold %0d state %b", request, hold, state));
    end
    capture(1'b0, 0, RING_LINES / 2, 800, 1'b0);
    end_case();
  endtask

  task automatic case_time_wrap();
    start_case("time base wrapping during capture");
    time_offset = longint'(48'hFFFF_FFFF_FFFF) - cycle - 300;
    set_traffic(70, 40, 80, 10, 10, 50);
    capture(1'b1, 0, RING_LINES / 2, 700, 1'b0);
    time_offset = 0;
    end_case();
  endtask

  task automatic case_random(int round);
    bit best_effort;
    start_case($sformatf("random capture and replay %0d", round));
    best_effort = 1'($urandom());
    trace_base  = 12'($urandom_range(4094, 3000));
    set_traffic($urandom_range(100, 10), $urandom_range(100, 5), $urandom_range(100, 10),
                $urandom_range(60, 1), $urandom_range(60, 1), $urandom_range(100, 10));
    b_fail_percent = $urandom_range(1) ? 0 : $urandom_range(4);
    r_fail_percent = $urandom_range(1) ? 0 : $urandom_range(4);
    capture(best_effort, $urandom_range(1) ? 0 : $urandom_range(2000, 1), $urandom_range(80),
            $urandom_range(4000, 10), 1'($urandom()));
    replay(spill_count);
    end_case();
  endtask

  // failed log beats

  task automatic case_failed_reads();
    int unsigned lines;
    line_bits_t  starts;
    start_case("failed log reads: padding, start records, OKAY with poison");
    set_traffic(60, 50, 80, 10, 30, 40);
    capture(1'b0, 0, RING_LINES / 2, 600, 1'b0);
    lines = spill_count;
    for (int i = 0; i < 4; i++) begin
      starts[128*i+:128] = make_record(KIND_START, 3'd4, 0, 0, 0, 0, 24'($urandom), 48'($urandom));
    end
    memory[base_line+36'(lines)]   = '0;
    memory[base_line+36'(lines+1)] = starts;

    // a line of padding, one of start records, a poisoned line ahead of a later failure, and
    // three failures close together whose data comes back out of order
    for (int round = 0; round < 4; round++) begin
      longint first;
      read_fail_line.delete();
      case (round)
        0: read_fail_line[lines] = FAIL_DECERR;
        1: read_fail_line[lines+1] = FAIL_SLVERR;
        2: begin
          read_fail_line[2]       = FAIL_POISON;
          read_fail_line[lines+2] = FAIL_SLVERR;
        end
        default: begin
          read_fail_line[5] = FAIL_SLVERR;
          read_fail_line[6] = FAIL_POISON;
          read_fail_line[7] = FAIL_DECERR;
        end
      endcase
      first = (round == 0) ? lines : (round == 1) ? lines + 1 : (round == 2) ? 2 : 5;
      marked_lines = 0;
      replay(lines + 3);
      if (present_count != lines + 3 || first_flagged != first || marked_lines == 0) begin
        fail($sformatf(
             "round %0d: %0d lines presented, first marked %0d, expected %0d",
             round,
             present_count,
             first_flagged,
             first
             ));
      end
    end
    end_case();
  endtask

  task automatic case_failed_writes();
    start_case("failed spill writes, the damaged line replayed, the damage kept over an arm");
    set_traffic(70, 50, 80, 20, 20, 50);
    write_fail_line[9]  = FAIL_SLVERR;
    write_fail_line[4]  = FAIL_DECERR;
    write_fail_line[17] = FAIL_SLVERR;
    capture(1'b0, 0, RING_LINES / 2, 1500, 1'b0);
    if (failed_writes != 3 || damage_line != 4) fail("failed spill writes not made");
    replay(spill_count);
    if (marked_lines != 1)
      fail($sformatf("%0d lines marked, only the damaged one expected", marked_lines));

    // an arm that ends before its start leaves the stored log and its damage as they were
    arm(1'b0, 0, RING_LINES / 2);
    tick();
    idle(20);
    check_damage("after an arm without a start");
    if (!state.damaged) fail("damaged flag cleared by an arm");

    // the next start clears it, and a clean capture leaves none
    write_fail_line.delete();
    arm(1'b0, 0, RING_LINES / 2);
    idle(2);
    start(3'd1);
    tick();
    tick();
    check_damage("after the start");
    if (state.damaged) fail("damaged flag kept over a start");
    idle(200);
    stop(3'd3);
    tick();
    wait_flushed();
    check_capture();
    end_case();
  endtask

  task automatic case_write_held();
    int n;
    start_case("a failed spill write held past half the index space");
    set_traffic(100, 100, 100, 2, 2, 50);
    hold_write_line       = 5;
    write_fail_line[5]    = FAIL_SLVERR;
    write_fail_line[4100] = FAIL_DECERR;
    arm(1'b0, 0, RING_LINES / 2);
    idle(1);
    start(3'd1);
    tick();
    n = 0;
    while (spill_count < 4096 && n < 40000) begin
      tick();
      n++;
    end
    idle(300);
    $display("  %0d lines spilled with the B of line 5 held", spill_count);
    foreach (b_pending[i]) b_pending[i].held = 1'b0;
    hold_write_line = -1;
    n = 0;
    while (spill_count < 4200 && n < 5000) begin
      tick();
      n++;
    end
    stop(3'd3);
    tick();
    wait_flushed();
    check_capture();
    if (spill_count < 4200 || damage_line != 5) begin
      fail($sformatf("%0d lines, damage model at line %0d", spill_count, damage_line));
    end
    end_case();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle       = 0;
    time_offset = 48'h0000_1234_5000;
    passed      = 0;
    failed      = 0;
    errors      = 0;
    drive_idle();
    trace_base = 12'd4000;

    case_basic();
    case_stop_cycle_commit();
    case_same_cycle_start();
    case_ring_wrap();
    case_lossless_hold();
    case_hold_in_flush();
    case_best_effort();
    case_stop_waits();
    case_record_limit();
    case_limit_best_effort();
    case_region_full();
    case_replay();
    case_replay_region_end();
    case_all_users();
    case_reset_mid_capture();
    case_time_wrap();
    case_failed_reads();
    case_failed_writes();
    case_write_held();
    for (int round = 0; round < 6; round++) case_random(round);
    report();
  end

endmodule
