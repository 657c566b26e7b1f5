module tb_edg_trace_control
  import edg_pkg::*;
  import edg_trace_control_model_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned NUM_CHANNELS = 4
);

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int FAILURES_SHOWN = 30;
  localparam int RANDOM_CYCLES = 60000;
  localparam logic [TIME_W-1:0] TIME_TOP = '1;
  localparam int HOST_LAST = NUM_HOSTS - 1;
  localparam int CHANNEL_LAST = NUM_CHANNELS - 1;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  // design under test
  trace_config_t regs_trace_config;
  trace_command_t regs_command;
  logic [POOL_EXTENT_W-1:0] regs_trace_base;
  logic [TRACKER_COUNT_W-1:0] regs_log_reserve;
  logic [TIME_W-1:0] regs_time;
  trace_status_t trace_regs_status;
  logic trace_regs_stopped;
  trace_arm_t trace_ingress_arm;
  trace_trigger_t [NUM_HOSTS-1:0] ingress_trace_trigger;
  trace_channel_command_t trace_channel_command;
  trace_channel_state_t [NUM_CHANNELS-1:0] log_trace_state;
  logic trace_replay_busy;
  replay_status_t replay_regs_status;
  divergence_t replay_regs_divergence;
  logic replay_regs_diverged;
  logic replay_regs_done;
  host_state_t [NUM_HOSTS-1:0] ingress_replay_state;
  logic extent_replay_busy;
  replay_command_t replay_channel_command;
  replay_channel_state_t [NUM_CHANNELS-1:0] replay_control_state;
  logic replay_trace_active;
  walk_status_t [NUM_CHANNELS-1:0] walk_status;
  victim_offer_t [NUM_CHANNELS-1:0] victim_offer;
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0][VICTIM_COUNT_W-1:0] victim_slots;

  edg_trace_control #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_trace (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_trace_config_i     (regs_trace_config),
      .regs_trace_command_i    (regs_command),
      .regs_trace_base_i       (regs_trace_base),
      .regs_trace_log_reserve_i(regs_log_reserve),
      .regs_trace_time_i       (regs_time),
      .trace_regs_status_o     (trace_regs_status),
      .trace_regs_stopped_o    (trace_regs_stopped),
      .trace_ingress_arm_o     (trace_ingress_arm),
      .ingress_trace_trigger_i (ingress_trace_trigger),
      .trace_channel_command_o (trace_channel_command),
      .log_trace_state_i       (log_trace_state),
      .replay_trace_active_i   (replay_trace_active),
      .trace_replay_busy_o     (trace_replay_busy)
  );

  edg_replay_control #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_replay (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_replay_command_i      (regs_command),
      .regs_replay_trace_base_i   (regs_trace_base),
      .regs_replay_log_reserve_i  (regs_log_reserve),
      .replay_regs_status_o       (replay_regs_status),
      .replay_regs_divergence_o   (replay_regs_divergence),
      .replay_regs_diverged_o     (replay_regs_diverged),
      .replay_regs_done_o         (replay_regs_done),
      .ingress_replay_state_i     (ingress_replay_state),
      .extent_replay_busy_i       (extent_replay_busy),
      .trace_replay_busy_i        (trace_replay_busy),
      .log_replay_state_i         (log_trace_state),
      .filter_replay_walk_status_i(walk_status),
      .filter_replay_evict_i      (victim_offer),
      .filter_replay_slots_i      (victim_slots),
      .replay_channel_command_o   (replay_channel_command),
      .replay_control_state_i     (replay_control_state),
      .replay_trace_active_o      (replay_trace_active)
  );

  capture_model capture;
  replay_model replay;

  int errors;
  longint cycle;

  function automatic void fail(input string message);
    errors++;
    if (errors <= FAILURES_SHOWN) $error("cycle %0d: %s", cycle, message);
  endfunction

  // requests of the bench, taken at the next clock edge
  bit request_arm;
  bit request_stop;
  bit request_replay_start;
  bit request_replay_abort;
  bit time_load;
  logic [TIME_W-1:0] time_load_value;
  logic [TIME_W-1:0] time_base;

  // ingress model: a request taken at I1 in cycle c triggers in cycle c + TRIGGER_DELAY when it
  // passed decode and the arm was high in every cycle from c on
  typedef struct {
    longint                 arrival_cycle;
    logic [TIME_W-1:0]      arrival;
    int                     host;
    bit                     pass;
    logic [POOL_LINE_W-1:0] line;
  } request_t;

  request_t request_q[$];
  request_t request_new_q[$];
  bit armed_history[HISTORY];
  logic [TIME_W-1:0] time_record[HISTORY];
  int request_percent;
  int request_pass_percent;
  longint triggers_sent;
  longint triggers_dropped_by_arm;

  // logger model
  longint flush_due[NUM_CHANNELS];
  int flush_delay_max;
  bit flush_hold;
  bit force_limit[NUM_CHANNELS];
  bit force_region[NUM_CHANNELS];
  bit force_dropped[NUM_CHANNELS];
  bit force_damaged[NUM_CHANNELS];
  int damage_percent;
  bit channel_idle[NUM_CHANNELS];
  int random_stop_percent;

  // replay sequencer model
  longint done_due[NUM_CHANNELS];
  longint diverge_due[NUM_CHANNELS];
  int done_delay_max;
  int diverge_percent;
  bit replay_running;
  bit force_diverge[NUM_CHANNELS];

  // host and extent state
  logic [OUTSTANDING_W:0] outstanding[NUM_HOSTS];

  // events seen at the outputs
  longint start_cycles[$];
  longint stop_cycles[$];
  longint stopped_cycles[$];
  longint last_start_cycle;
  longint last_stop_cycle;
  longint last_stopped_cycle;
  longint last_clear_cycle;

  // coverage of the model's decisions
  int covered_start[5];
  int covered_stop[5];
  int covered_simultaneous;
  int covered_refused_arm;
  int covered_arm_end;
  int covered_replay_start;
  int covered_replay_refused;
  int covered_replay_done;
  int covered_replay_diverged;
  int covered_replay_abort;
  int covered_multi_diverge;
  int covered_window_wrap;
  int covered_lost;
  int covered_damaged_arm;

  // time base
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_base <= time_load ? time_load_value : '0;
    end else if (time_load) begin
      time_base <= time_load_value;
      time_load <= 1'b0;
    end else begin
      time_base <= time_base + 1'b1;
    end
  end

  assign regs_time = time_base;

  // output checks against the model, inputs of the cycle into the model
  task automatic check_outputs();
    trace_arm_t arm_expected;
    arm_expected = capture.ingress_arm();
    if (trace_ingress_arm !== arm_expected) begin
      fail($sformatf("ingress arm %p, expected %p", trace_ingress_arm, arm_expected));
    end
    if (trace_channel_command !== capture.channel_command) begin
      fail($sformatf(
           "channel command %p, expected %p", trace_channel_command, capture.channel_command));
    end
    if (trace_regs_status !== capture.expected_status()) begin
      fail($sformatf("trace status %p, expected %p", trace_regs_status, capture.expected_status()));
    end
    if (trace_regs_stopped !== capture.stopped_pulse) begin
      fail($sformatf("stopped pulse %0b, expected %0b", trace_regs_stopped, capture.stopped_pulse));
    end
    if (trace_replay_busy !== capture.busy) begin
      fail($sformatf("capture busy %0b, expected %0b", trace_replay_busy, capture.busy));
    end
    if (replay_regs_status !== replay.status) begin
      fail($sformatf("replay status %p, expected %p", replay_regs_status, replay.status));
    end
    if (replay_regs_divergence !== replay.divergence) begin
      fail($sformatf("divergence %p, expected %p", replay_regs_divergence, replay.divergence));
    end
    if (replay_regs_diverged !== replay.diverged_pulse ||
        replay_regs_done !== replay.done_pulse) begin
      fail($sformatf(
           "replay pulses diverged %0b done %0b, expected %0b %0b",
           replay_regs_diverged,
           replay_regs_done,
           replay.diverged_pulse,
           replay.done_pulse
           ));
    end
    if (replay_channel_command !== replay.channel_command) begin
      fail($sformatf(
           "replay command %p, expected %p", replay_channel_command, replay.channel_command));
    end
    if (replay_trace_active !== replay.status.active) begin
      fail("replay active toward the capture control");
    end
    // the bench's own ingress model must keep every trigger in step with its arrival
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if ((ingress_trace_trigger[h].host || ingress_trace_trigger[h].range) &&
          ingress_trace_trigger[h].arrival != time_record[(cycle-TRIGGER_DELAY)%HISTORY]) begin
        fail($sformatf("bench trigger of host %0d out of step", h));
      end
    end
  endtask

  task automatic model_inputs();
    capture.config_in = regs_trace_config;
    capture.command = regs_command;
    capture.base = regs_trace_base;
    capture.reserve = regs_log_reserve;
    capture.time_now = regs_time;
    capture.replay_active = replay_trace_active;
    for (int h = 0; h < MAX_HOSTS; h++) begin
      capture.triggers[h] = (h < NUM_HOSTS) ? ingress_trace_trigger[h] : '0;
    end
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      capture.log_state[c] = (c < NUM_CHANNELS) ? log_trace_state[c] : '0;
    end
    replay.command = regs_command;
    replay.base = regs_trace_base;
    replay.reserve = regs_log_reserve;
    replay.extent_busy = extent_replay_busy;
    replay.trace_busy = trace_replay_busy;
    for (int h = 0; h < MAX_HOSTS; h++) begin
      replay.outstanding[h] = (h < NUM_HOSTS) ? ingress_replay_state[h].outstanding : '0;
    end
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      replay.channel_idle[c] = (c < NUM_CHANNELS) ? log_trace_state[c].idle : 1'b1;
      replay.walk_busy[c]    = (c < NUM_CHANNELS) && walk_status[c].busy;
      replay.victim_valid[c] = (c < NUM_CHANNELS) && victim_offer[c].valid;
      for (int h = 0; h < MAX_HOSTS; h++) begin
        replay.free_slots[c][h] = (c < NUM_CHANNELS && h < NUM_HOSTS) ? int'(victim_slots[c][h]) : 2;
      end
      replay.channel_state[c] = (c < NUM_CHANNELS) ? replay_control_state[c] : '0;
    end
  endtask

  task automatic record_events();
    if (trace_channel_command.start) begin
      start_cycles.push_back(cycle);
      last_start_cycle = cycle;
    end
    if (trace_channel_command.stop) begin
      stop_cycles.push_back(cycle);
      last_stop_cycle = cycle;
    end
    if (trace_regs_stopped) begin
      stopped_cycles.push_back(cycle);
      last_stopped_cycle = cycle;
    end
    if (trace_channel_command.clear) last_clear_cycle = cycle;
    if (capture.refused_arm) covered_refused_arm++;
    if (capture.ended_arm) covered_arm_end++;
    if (capture.started_by != 0) covered_start[capture.started_by]++;
    if (capture.stopped_by != 0) covered_stop[capture.stopped_by]++;
    if (capture.simultaneous > 1) covered_simultaneous++;
    if (replay.took_start) covered_replay_start++;
    if (replay.refused_start) covered_replay_refused++;
    if (replay.done_pulse) covered_replay_done++;
    if (replay.diverged_pulse) covered_replay_diverged++;
    if (replay.diverged_pulse && replay.diverging > 1) covered_multi_diverge++;
    if (replay.aborted) covered_replay_abort++;
    if (trace_regs_status.lost && !capture.status.lost) covered_lost++;
    if (capture.took_arm && trace_regs_status.damaged) covered_damaged_arm++;
  endtask

  // environment for the next cycle
  task automatic drive_commands();
    trace_command_t command;
    command = '0;
    command.arm = request_arm;
    command.stop = request_stop;
    command.replay_start = request_replay_start;
    command.replay_abort = request_replay_abort;
    regs_command <= command;
    request_arm = 1'b0;
    request_stop = 1'b0;
    request_replay_start = 1'b0;
    request_replay_abort = 1'b0;
  endtask

  task automatic drive_ingress();
    trace_trigger_t next_trigger[NUM_HOSTS];
    armed_history[cycle%HISTORY] = trace_ingress_arm.armed;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      next_trigger[h] = '0;
      next_trigger[h].arrival = {$urandom, $urandom};
      if ($urandom_range(99) < request_percent) begin
        request_t request;
        request.host = h;
        request.pass = $urandom_range(99) < request_pass_percent;
        request.line = {$urandom, $urandom};
        if ($urandom_range(1) == 0)
          request.line = trace_ingress_arm.range_base + $urandom_range(40);
        request_new_q.push_back(request);
      end
    end
    while (request_new_q.size() != 0) begin
      request_t request;
      request = request_new_q.pop_front();
      request.arrival_cycle = cycle;
      request.arrival = regs_time;
      request_q.push_back(request);
    end
    // the trigger of a request taken in cycle c leaves in cycle c + TRIGGER_DELAY
    while (request_q.size() != 0 && request_q[0].arrival_cycle + TRIGGER_DELAY <= cycle + 1) begin
      request_t request;
      bit armed_throughout;
      bit host_match;
      bit range_match;
      request = request_q.pop_front();
      if (request.arrival_cycle + TRIGGER_DELAY != cycle + 1) continue;
      armed_throughout = 1'b1;
      for (longint at = request.arrival_cycle; at <= cycle; at++) begin
        armed_throughout = armed_throughout && armed_history[at%HISTORY];
      end
      host_match = trace_ingress_arm.host_trigger && trace_ingress_arm.host_mask[request.host];
      range_match = trace_ingress_arm.range_trigger &&
          (request.line >= trace_ingress_arm.range_base) &&
          (request.line <= trace_ingress_arm.range_limit);
      if (request.pass && (host_match || range_match)) begin
        if (armed_throughout) begin
          next_trigger[request.host].host = host_match;
          next_trigger[request.host].range = range_match;
          next_trigger[request.host].arrival = request.arrival;
          triggers_sent++;
        end else begin
          triggers_dropped_by_arm++;
        end
      end
    end
    for (int h = 0; h < NUM_HOSTS; h++) ingress_trace_trigger[h] <= next_trigger[h];
  endtask

  task automatic drive_logger();
    trace_channel_state_t next_state[NUM_CHANNELS];
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      next_state[c] = log_trace_state[c];
      // a channel keeps its damage over an arm and clears it at the start of a capture
      if (trace_channel_command.clear) begin
        next_state[c] = '0;
        next_state[c].damaged = log_trace_state[c].damaged;
        flush_due[c] = -1;
        force_limit[c] = 1'b0;
        force_region[c] = 1'b0;
        force_dropped[c] = 1'b0;
      end
      if (trace_channel_command.start) begin
        next_state[c].damaged = 1'b0;
      end else if (force_damaged[c] ||
                   ((trace_channel_command.capturing || flush_due[c] >= 0) &&
                    $urandom_range(
              9999
          ) < damage_percent)) begin
        next_state[c].damaged = 1'b1;
      end
      force_damaged[c] = 1'b0;
      if (trace_channel_command.stop) begin
        flush_due[c] = cycle + 1 + $urandom_range(flush_delay_max);
      end
      if (!flush_hold && flush_due[c] >= 0 && cycle + 1 >= flush_due[c])
        next_state[c].flushed = 1'b1;
      if (force_limit[c]) next_state[c].limit = 1'b1;
      if (force_region[c]) next_state[c].region_full = 1'b1;
      if (force_dropped[c]) next_state[c].dropped = 1'b1;
      if (trace_channel_command.capturing && $urandom_range(9999) < random_stop_percent) begin
        case ($urandom_range(
            2
        ))
          0: next_state[c].limit = 1'b1;
          1: next_state[c].region_full = 1'b1;
          default: next_state[c].dropped = 1'b1;
        endcase
      end
      next_state[c].idle = channel_idle[c];
      log_trace_state[c] <= next_state[c];
    end
  endtask

  task automatic drive_sequencers();
    replay_channel_state_t next_state[NUM_CHANNELS];
    if (replay_channel_command.start) replay_running = 1'b1;
    if (!replay_channel_command.active) replay_running = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      next_state[c] = replay_control_state[c];
      next_state[c].diverge = 1'b0;
      if (force_diverge[c]) begin
        next_state[c].diverge = 1'b1;
        next_state[c].divergence = {$urandom, $urandom, $urandom, $urandom};
        next_state[c].divergence.kind = RECORD_DIVERGE;
        next_state[c].divergence.channel = CHANNEL_ID_W'(c);
        next_state[c].divergence.cause = divergence_cause_e'($urandom_range(DIVERGE_LOG_ERROR));
        next_state[c].divergence.reserved_low = '0;
        next_state[c].divergence.reserved_high = '0;
        force_diverge[c] = 1'b0;
      end else if (replay_channel_command.start) begin
        next_state[c].done = 1'b0;
        done_due[c] = (done_delay_max < 0) ? -1 : cycle + 1 + $urandom_range(done_delay_max);
        diverge_due[c] = ($urandom_range(99) < diverge_percent) ?
            cycle + 1 + $urandom_range(done_delay_max < 0 ? 50 : done_delay_max) : -1;
      end else if (replay_running) begin
        if (diverge_due[c] >= 0 && cycle + 1 == diverge_due[c] && !next_state[c].done) begin
          next_state[c].diverge = 1'b1;
          next_state[c].divergence = {$urandom, $urandom, $urandom, $urandom};
          next_state[c].divergence.kind = RECORD_DIVERGE;
          next_state[c].divergence.channel = CHANNEL_ID_W'(c);
          next_state[c].divergence.cause = divergence_cause_e'($urandom_range(DIVERGE_LOG_ERROR));
          next_state[c].divergence.reserved_low = '0;
          next_state[c].divergence.reserved_high = '0;
          done_due[c] = -1;
        end else if (done_due[c] >= 0 && cycle + 1 >= done_due[c] && diverge_due[c] < 0) begin
          next_state[c].done = 1'b1;
        end
      end
      replay_control_state[c] <= next_state[c];
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture.reset();
      replay.reset();
      regs_command <= '0;
      ingress_trace_trigger <= '0;
      log_trace_state <= '0;
      replay_control_state <= '0;
      request_q.delete();
      request_new_q.delete();
      replay_running = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        flush_due[c] = -1;
        done_due[c] = -1;
        diverge_due[c] = -1;
      end
      for (int index = 0; index < HISTORY; index++) armed_history[index] = 1'b0;
    end else begin
      model_inputs();
      check_outputs();
      time_record[cycle%HISTORY] = regs_time;
      capture.step();
      replay.step();
      record_events();
      drive_commands();
      drive_ingress();
      drive_logger();
      drive_sequencers();
    end
    cycle++;
  end

  // bench steps, taken between clock edges
  task automatic step(input int count = 1);
    repeat (count) @(negedge clk);
  endtask

  // the command is on the port in the cycle after the call, which is the current one on return
  task automatic arm();
    request_arm = 1'b1;
    step();
  endtask

  task automatic stop();
    request_stop = 1'b1;
    step();
  endtask

  task automatic replay_start();
    request_replay_start = 1'b1;
    step();
  endtask

  task automatic replay_abort();
    request_replay_abort = 1'b1;
    step();
  endtask

  task automatic load_time(input logic [TIME_W-1:0] value);
    time_load = 1'b1;
    time_load_value = value;
    step();
  endtask

  task automatic add_request(input int host, input bit pass, input logic [POOL_LINE_W-1:0] line);
    request_t request;
    request.host = host;
    request.pass = pass;
    request.line = line;
    request_new_q.push_back(request);
  endtask

  task automatic wait_until_idle(input string phase);
    int waited;
    waited = 0;
    while (trace_replay_busy && waited < 2000) begin
      step();
      waited++;
    end
    if (trace_replay_busy) fail($sformatf("%s: capture never stopped", phase));
  endtask

  task automatic wait_replay_end(input string phase);
    int waited;
    waited = 0;
    while (replay_trace_active && waited < 2000) begin
      step();
      waited++;
    end
    if (replay_trace_active) fail($sformatf("%s: replay never ended", phase));
  endtask

  function automatic trace_config_t no_trigger();
    trace_config_t config_value;
    config_value = '0;
    config_value.best_effort = $urandom_range(1);
    config_value.record_limit = $urandom;
    config_value.urgent = URGENT_W'($urandom);
    config_value.host_mask = 8'($urandom);
    config_value.range_base = {$urandom, $urandom};
    config_value.range_limit = {$urandom, $urandom};
    config_value.window_start = {$urandom, $urandom};
    config_value.window_end = {$urandom, $urandom};
    return config_value;
  endfunction

  task automatic set_defaults();
    request_percent = 0;
    request_pass_percent = 90;
    flush_delay_max = 20;
    flush_hold = 1'b0;
    random_stop_percent = 0;
    damage_percent = 0;
    done_delay_max = 30;
    diverge_percent = 0;
    extent_replay_busy = 1'b0;
    regs_trace_base = 12'hE00;
    regs_log_reserve = TRACKER_COUNT_W'(33);
    filters_idle();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      force_limit[c]   = 1'b0;
      force_region[c]  = 1'b0;
      force_dropped[c] = 1'b0;
      channel_idle[c]  = 1'b1;
    end
    for (int h = 0; h < NUM_HOSTS; h++) outstanding[h] = '0;
  endtask

  // no walk, no victim and every victim slot free
  task automatic filters_idle();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      walk_status[c]  = '0;
      victim_offer[c] = '0;
      for (int h = 0; h < NUM_HOSTS; h++) victim_slots[c][h] = VICTIM_COUNT_W'(VICTIM_SLOTS);
    end
  endtask

  // one condition of the filters that must refuse a replay start
  task automatic filters_busy(input int kind, input int channel, input int host);
    filters_idle();
    case (kind)
      0:
      walk_status[channel] = '{
          busy: 1'b1,
          reason: walk_reason_e'($urandom_range(4, 1)),
          host: HOST_ID_W'(host)
      };
      1:
      victim_offer[channel] = '{
          valid: 1'b1,
          line: {4'($urandom), 32'($urandom)},
          lost: 1'($urandom)
      };
      default: victim_slots[channel][host] = VICTIM_COUNT_W'($urandom_range(VICTIM_SLOTS - 1));
    endcase
  endtask

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host_state
    assign ingress_replay_state[h].fatal = 1'b0;
    assign ingress_replay_state[h].cause = FATAL_NONE;
    assign ingress_replay_state[h].active = 1'b1;
    assign ingress_replay_state[h].outstanding = outstanding[h];
  end


  // directed checks, the expected cycles follow from the arrival or time base of the cut
  task automatic expect_start(input longint start_cycle, input logic [TIME_W-1:0] cut,
                              input trigger_cause_e cause, input string phase);
    while (!trace_channel_command.start && cycle < start_cycle + 10) step();
    if (!trace_channel_command.start) begin
      fail($sformatf("%s: no start", phase));
      return;
    end
    if (cycle != start_cycle || trace_channel_command.cut != cut ||
        trace_channel_command.cause != cause) begin
      fail($sformatf(
           "%s: start in cycle %0d cut %0h cause %0d, expected cycle %0d cut %0h cause %0d",
           phase,
           cycle,
           trace_channel_command.cut,
           trace_channel_command.cause,
           start_cycle,
           cut,
           cause
           ));
    end
    if (!trace_channel_command.capturing || !trace_regs_status.capturing) begin
      fail($sformatf("%s: not capturing at the start", phase));
    end
    step();
  endtask

  task automatic expect_no_start(input int cycles, input string phase);
    repeat (cycles) begin
      if (trace_channel_command.start) fail($sformatf("%s: unexpected start", phase));
      step();
    end
    if (!trace_regs_status.armed) fail($sformatf("%s: no longer armed", phase));
  endtask

  task automatic expect_stop(input longint stop_cycle, input stop_cause_e cause,
                             input string phase);
    while (!trace_channel_command.stop && cycle < stop_cycle + 10) step();
    if (!trace_channel_command.stop) begin
      fail($sformatf("%s: no stop", phase));
      return;
    end
    if (cycle != stop_cycle || trace_channel_command.cause != cause) begin
      fail($sformatf(
           "%s: stop in cycle %0d cause %0d, expected cycle %0d cause %0d",
           phase,
           cycle,
           trace_channel_command.cause,
           stop_cycle,
           cause
           ));
    end
    if (trace_channel_command.capturing) fail($sformatf("%s: capturing in the stop cycle", phase));
    step();
  endtask

  task automatic expect_stopped(input stop_cause_e cause, input string phase);
    int waited;
    waited = 0;
    while (!trace_regs_stopped && waited < 500) begin
      step();
      waited++;
    end
    if (!trace_regs_stopped) begin
      fail($sformatf("%s: never stopped", phase));
      return;
    end
    step();
    if (!trace_regs_status.stopped || trace_regs_status.stop_cause != cause ||
        trace_replay_busy) begin
      fail($sformatf("%s: stopped status %p, expected cause %0d", phase, trace_regs_status, cause));
    end
  endtask

  task automatic expect_refused(input string phase);
    step();
    if (!trace_regs_status.refused) fail($sformatf("%s: arm not refused", phase));
  endtask

  task automatic stop_and_flush(input string phase);
    stop();
    expect_stop(cycle + 1, STOP_COMMAND, phase);
    expect_stopped(STOP_COMMAND, phase);
  endtask

  task automatic set_config(input trace_config_t config_value);
    regs_trace_config = config_value;
  endtask

  task automatic start_immediate(input string phase);
    longint arm_cycle;
    set_config(no_trigger());
    arm();
    arm_cycle = cycle;
    expect_start(arm_cycle + START_DELAY, time_record_now(arm_cycle), TRIGGER_IMMEDIATE, phase);
  endtask

  // the time base of a cycle at most HISTORY cycles back, or of the current cycle
  function automatic logic [TIME_W-1:0] time_record_now(input longint at);
    return (at == cycle) ? regs_time : time_record[at%HISTORY];
  endfunction

  task automatic test_refusals();
    trace_config_t config_value;
    $display("arm refusals");
    regs_trace_base = '0;
    arm();
    expect_refused("no trace region");
    regs_trace_base  = 12'hE00;
    regs_log_reserve = '0;
    arm();
    expect_refused("no log reserve");
    regs_log_reserve = TRACKER_COUNT_W'(1);

    // while replay is active
    done_delay_max   = -1;
    replay_start();
    step();
    if (!replay_trace_active) fail("replay not active");
    arm();
    expect_refused("replay active");
    replay_abort();
    step();
    if (replay_trace_active) fail("abort did not end the replay");
    done_delay_max = 30;

    // a taken arm clears refused, a refused one leaves the capture alone
    config_value = no_trigger();
    config_value.host_trigger = 1'b1;
    set_config(config_value);
    arm();
    step();
    if (!trace_regs_status.armed || trace_regs_status.refused) fail("arm not taken");
    config_value.host_trigger = 1'b0;
    set_config(config_value);
    arm();
    expect_refused("armed");
    if (!trace_regs_status.armed || !trace_channel_command.hold_young)
      fail("refused arm changed the arm");
    stop();
    step();
    if (!trace_regs_status.stopped || trace_regs_status.armed) fail("stop did not end the arm");

    start_immediate("refusal while running");
    arm();
    expect_refused("running");
    flush_hold = 1'b1;
    stop();
    expect_stop(cycle + 1, STOP_COMMAND, "refusal while flushing");
    arm();
    expect_refused("flushing");
    step(5);
    if (trace_regs_status.stopped) fail("stopped while a channel still flushes");
    flush_hold = 1'b0;
    expect_stopped(STOP_COMMAND, "refusal while flushing");
    if (!trace_regs_status.refused) fail("refused cleared by the flush");
  endtask

  task automatic test_immediate();
    longint stop_cycle;
    $display("immediate start, stop command, flush");
    start_immediate("immediate");
    if (trace_channel_command.hold_young) fail("hold_young after the immediate start");
    step(20);
    stop();
    stop_cycle = cycle;
    expect_stop(stop_cycle + 1, STOP_COMMAND, "immediate");
    expect_stopped(STOP_COMMAND, "immediate");
  endtask

  task automatic test_host_trigger();
    trace_config_t config_value;
    longint request_cycle;
    $display("host trigger");
    config_value = no_trigger();
    config_value.host_trigger = 1'b1;
    config_value.host_mask = 8'(1 << HOST_LAST);
    set_config(config_value);
    arm();
    step(3);
    if (!trace_channel_command.hold_young) fail("no hold_young with the host trigger armed");
    add_request(0, 1'b1, '0);
    add_request(HOST_LAST, 1'b0, '0);
    expect_no_start(12, "host outside the mask, failed decode");
    add_request(HOST_LAST, 1'b1, '0);
    request_cycle = cycle;
    expect_start(request_cycle + START_DELAY, time_record_now(request_cycle), TRIGGER_HOST, "host");
    if (trace_channel_command.hold_young) fail("hold_young after the start");
    step(10);
    force_limit[CHANNEL_LAST] = 1'b1;
    step();
    expect_stop(cycle + 1, STOP_LIMIT, "record limit");
    expect_stopped(STOP_LIMIT, "record limit");
  endtask

  task automatic test_range_trigger();
    trace_config_t config_value;
    longint request_cycle;
    $display("range trigger");
    config_value = no_trigger();
    config_value.range_trigger = 1'b1;
    config_value.range_base = 36'h0_1234_0000;
    config_value.range_limit = 36'h0_1234_0010;
    set_config(config_value);
    arm();
    add_request(0, 1'b1, 36'h0_1233_FFFF);
    step();
    add_request(HOST_LAST, 1'b1, 36'h0_1234_0011);
    expect_no_start(12, "outside the range");
    add_request(HOST_LAST, 1'b1, 36'h0_1234_0010);
    request_cycle = cycle;
    expect_start(request_cycle + START_DELAY, time_record_now(request_cycle), TRIGGER_RANGE,
                 "range limit inclusive");
    step(5);
    force_region[CHANNEL_LAST] = 1'b1;
    step();
    expect_stop(cycle + 1, STOP_REGION, "region full");
    expect_stopped(STOP_REGION, "region full");

    config_value.range_base = 36'h0_1234_0010;
    set_config(config_value);
    arm();
    add_request(0, 1'b1, 36'h0_1234_0010);
    request_cycle = cycle;
    expect_start(request_cycle + START_DELAY, time_record_now(request_cycle), TRIGGER_RANGE,
                 "range of one line");
    stop_and_flush("range of one line");
  endtask

  task automatic test_simultaneous();
    trace_config_t config_value;
    longint request_cycle;
    logic [TIME_W-1:0] base_time;
    $display("simultaneous triggers");
    config_value = no_trigger();
    config_value.host_trigger = 1'b1;
    config_value.range_trigger = 1'b1;
    config_value.host_mask = 8'b0000_0010;
    config_value.range_base = 36'h0_0000_1000;
    config_value.range_limit = 36'h0_0000_1fff;
    set_config(config_value);

    // host and range in one cycle from two hosts
    arm();
    step(2);
    add_request(0, 1'b1, 36'h0_0000_1800);
    add_request(1, 1'b1, 36'h0_0000_0000);
    request_cycle = cycle;
    expect_start(request_cycle + START_DELAY, time_record_now(request_cycle), TRIGGER_HOST,
                 "host and range together");
    stop_and_flush("host and range together");

    // the earlier range trigger wins over a later host trigger
    arm();
    step(2);
    add_request(0, 1'b1, 36'h0_0000_1800);
    request_cycle = cycle;
    step();
    add_request(1, 1'b1, 36'h0_0000_0000);
    expect_start(request_cycle + START_DELAY, time_record_now(request_cycle), TRIGGER_RANGE,
                 "range one cycle ahead");
    stop_and_flush("range one cycle ahead");

    // window opening in the cycle of a range trigger
    config_value.host_trigger = 1'b0;
    config_value.window_trigger = 1'b1;
    base_time = regs_time;
    config_value.window_start = base_time + 20;
    config_value.window_end = base_time + 1000;
    set_config(config_value);
    arm();
    while (regs_time != base_time + 20) step();
    add_request(0, 1'b1, 36'h0_0000_1000);
    request_cycle = cycle;
    expect_start(request_cycle + START_DELAY, base_time + 20, TRIGGER_RANGE, "window and range");
    stop_and_flush("window and range");

    // window one cycle ahead of a host trigger
    config_value.host_trigger = 1'b1;
    config_value.range_trigger = 1'b0;
    base_time = regs_time;
    config_value.window_start = base_time + 20;
    config_value.window_end = base_time + 1000;
    set_config(config_value);
    arm();
    while (regs_time != base_time + 21) step();
    add_request(1, 1'b1, '0);
    expect_start(cycle - 1 + START_DELAY, base_time + 20, TRIGGER_WINDOW, "window ahead of host");
    stop_and_flush("window ahead of host");

    // host and window in one cycle
    base_time = regs_time;
    config_value.window_start = base_time + 20;
    set_config(config_value);
    arm();
    while (regs_time != base_time + 20) step();
    add_request(1, 1'b1, '0);
    request_cycle = cycle;
    expect_start(request_cycle + START_DELAY, base_time + 20, TRIGGER_HOST, "window and host");
    stop_and_flush("window and host");
  endtask

  task automatic test_window();
    trace_config_t config_value;
    logic [TIME_W-1:0] base_time;
    longint open_cycle;
    $display("window trigger");
    config_value = no_trigger();
    config_value.window_trigger = 1'b1;

    // opens after the arm, closes by itself
    base_time = regs_time;
    config_value.window_start = base_time + 30;
    config_value.window_end = base_time + 60;
    set_config(config_value);
    arm();
    open_cycle = cycle + (base_time + 30 - regs_time);
    expect_start(open_cycle + START_DELAY, base_time + 30, TRIGGER_WINDOW, "window");
    expect_stop(open_cycle + 30 + START_DELAY, STOP_WINDOW, "window end");
    expect_stopped(STOP_WINDOW, "window end");

    // already open at the arm: the cut is the arm cycle's time base
    base_time = regs_time;
    config_value.window_start = base_time - 10;
    config_value.window_end = base_time + 40;
    set_config(config_value);
    arm();
    open_cycle = cycle;
    expect_start(open_cycle + START_DELAY, time_record_now(open_cycle), TRIGGER_WINDOW,
                 "window open at the arm");
    stop_and_flush("window open at the arm");

    // one cycle long
    base_time = regs_time;
    config_value.window_start = base_time + 15;
    config_value.window_end = base_time + 16;
    set_config(config_value);
    arm();
    open_cycle = cycle + 15 - (regs_time - base_time);
    expect_start(open_cycle + START_DELAY, base_time + 15, TRIGGER_WINDOW, "one cycle window");
    expect_stop(open_cycle + 1 + START_DELAY, STOP_WINDOW, "one cycle window");
    expect_stopped(STOP_WINDOW, "one cycle window");

    // across the wrap of the time base
    load_time(TIME_TOP - 40);
    config_value.window_start = TIME_TOP - 19;
    config_value.window_end   = 48'd15;
    set_config(config_value);
    arm();
    open_cycle = cycle + (TIME_TOP - 19 - regs_time);
    expect_start(open_cycle + START_DELAY, TIME_TOP - 19, TRIGGER_WINDOW, "window across the wrap");
    covered_window_wrap++;
    expect_stop(open_cycle + 35 + START_DELAY, STOP_WINDOW, "window across the wrap");
    expect_stopped(STOP_WINDOW, "window across the wrap");

    // start equal to end is empty
    base_time = regs_time;
    config_value.window_start = base_time + 5;
    config_value.window_end = base_time + 5;
    set_config(config_value);
    arm();
    expect_no_start(100, "empty window");
    stop();
    step();
    if (!trace_regs_status.stopped || trace_regs_status.stop_cause != STOP_COMMAND) begin
      fail("stop did not end the arm of an empty window");
    end

    // a time base write into the window starts the capture at the written value
    base_time = regs_time;
    config_value.window_start = base_time + 5000;
    config_value.window_end = base_time + 6000;
    set_config(config_value);
    arm();
    step(10);
    load_time(base_time + 5500);
    open_cycle = cycle;
    expect_start(open_cycle + START_DELAY, base_time + 5500, TRIGGER_WINDOW, "time base write");
    load_time(base_time + 7000);
    expect_stop(cycle + START_DELAY, STOP_WINDOW, "time base write out of the window");
    expect_stopped(STOP_WINDOW, "time base write out of the window");
  endtask

  task automatic test_stop_edges();
    trace_config_t config_value;
    logic [TIME_W-1:0] base_time;
    longint request_cycle;
    $display("stop edges");

    // stop in the cycle the trigger is seen ends the arm without a start
    config_value = no_trigger();
    config_value.host_trigger = 1'b1;
    config_value.host_mask = 8'b0000_0001;
    set_config(config_value);
    arm();
    add_request(0, 1'b1, '0);
    request_cycle = cycle;
    step(TRIGGER_DELAY - 1);
    stop();
    if (cycle != request_cycle + TRIGGER_DELAY) fail("bench: stop not in the trigger cycle");
    step();
    if (trace_channel_command.start || !trace_regs_status.stopped || trace_regs_busy_any()) begin
      fail("stop in the trigger cycle did not end the arm");
    end

    // stop in the start cycle comes one cycle later
    arm();
    add_request(0, 1'b1, '0);
    request_cycle = cycle;
    step(START_DELAY - 1);
    stop();
    if (!trace_channel_command.start) fail("bench: stop not in the start cycle");
    expect_stop(request_cycle + START_DELAY + 1, STOP_COMMAND, "stop in the start cycle");
    expect_stopped(STOP_COMMAND, "stop in the start cycle");

    // a window seen under an ended arm never starts the next one
    base_time = regs_time;
    config_value = no_trigger();
    config_value.window_trigger = 1'b1;
    config_value.window_start = base_time + 10;
    config_value.window_end = base_time + 100;
    set_config(config_value);
    arm();
    while (regs_time != base_time + 12) step();
    stop();
    config_value.window_start = base_time + 100000;
    config_value.window_end   = base_time + 100001;
    set_config(config_value);
    arm();
    expect_no_start(20, "window of the ended arm");
    stop();
    step();

    // a request taken under the ended arm never starts the next one
    config_value = no_trigger();
    config_value.host_trigger = 1'b1;
    config_value.host_mask = 8'hff;
    set_config(config_value);
    arm();
    add_request(HOST_LAST, 1'b1, '0);
    step();
    stop();
    arm();
    expect_no_start(20, "request of the ended arm");
    stop();
    step();

    // arm and stop in one write: the arm is taken, the stop ignored
    set_config(no_trigger());
    request_stop = 1'b1;
    arm();
    expect_start(cycle + START_DELAY, time_record_now(cycle), TRIGGER_IMMEDIATE, "arm with stop");

    // simultaneous stop causes, the lowest code wins
    force_limit[0] = 1'b1;
    request_stop   = 1'b1;
    step();
    step();
    expect_stop(cycle, STOP_LIMIT, "limit and command");
    expect_stopped(STOP_LIMIT, "limit and command");

    start_immediate("command and region");
    force_region[CHANNEL_LAST] = 1'b1;
    request_stop = 1'b1;
    step();
    step();
    expect_stop(cycle, STOP_COMMAND, "command and region");
    expect_stopped(STOP_COMMAND, "command and region");

    base_time = regs_time;
    config_value = no_trigger();
    config_value.window_trigger = 1'b1;
    config_value.window_start = base_time + 10;
    config_value.window_end = base_time + 40;
    set_config(config_value);
    arm();
    while (regs_time != base_time + 40 + START_DELAY - 2) step();
    force_limit[CHANNEL_LAST] = 1'b1;
    step();
    expect_stop(cycle + 1, STOP_WINDOW, "window end and limit");
    expect_stopped(STOP_WINDOW, "window end and limit");

    // stops while idle or flushing change nothing
    stop();
    step(3);
    start_immediate("stop while flushing");
    flush_hold = 1'b1;
    stop();
    expect_stop(cycle + 1, STOP_COMMAND, "stop while flushing");
    force_limit[0] = 1'b1;
    stop();
    step(5);
    flush_hold = 1'b0;
    expect_stopped(STOP_COMMAND, "stop while flushing");
  endtask

  function automatic bit trace_regs_busy_any();
    return trace_regs_status.armed || trace_regs_status.capturing || trace_replay_busy;
  endfunction

  task automatic test_flush_and_lost();
    longint flushed_last;
    $display("flush and lost records");
    start_immediate("lost");
    force_dropped[CHANNEL_LAST] = 1'b1;
    step(3);
    if (!trace_regs_status.lost) fail("lost not set");
    flush_delay_max = 60;
    stop();
    expect_stop(cycle + 1, STOP_COMMAND, "flush");
    flushed_last = -1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (flush_due[c] > flushed_last) flushed_last = flush_due[c];
    end
    expect_stopped(STOP_COMMAND, "flush");
    if (last_stopped_cycle != flushed_last + 1) begin
      fail($sformatf(
           "stopped in cycle %0d, last channel flushed in cycle %0d",
           last_stopped_cycle,
           flushed_last
           ));
    end
    if (!trace_regs_status.lost) fail("lost cleared by the stop");
    flush_delay_max = 20;
    start_immediate("lost cleared");
    if (trace_regs_status.lost) fail("lost not cleared by the arm");
    stop_and_flush("lost cleared");
  endtask

  task automatic test_damaged();
    trace_config_t config_value;
    $display("damaged status over arms and starts");
    start_immediate("damage");
    force_damaged[CHANNEL_LAST] = 1'b1;
    step(2);
    if (!trace_regs_status.damaged) fail("damaged not set by a channel");
    stop_and_flush("damage");
    if (!trace_regs_status.damaged) fail("damaged cleared by the flush");

    // an arm ended before its start leaves the damage and clears the rest
    config_value = no_trigger();
    config_value.host_trigger = 1'b1;
    config_value.host_mask = '0;
    set_config(config_value);
    arm();
    step();
    if (!trace_regs_status.armed || trace_regs_status.stopped || !trace_regs_status.damaged) begin
      fail($sformatf("status after an arm: %p", trace_regs_status));
    end
    stop();
    step();
    if (!trace_regs_status.stopped || !trace_regs_status.damaged) begin
      fail($sformatf("status after an arm ended: %p", trace_regs_status));
    end

    // the next start clears it
    start_immediate("damage cleared");
    if (trace_regs_status.damaged) fail("damaged kept over a start");
    stop_and_flush("damage cleared");
    if (trace_regs_status.damaged) fail("damaged without a failed spill write");
  endtask

  task automatic test_replay();
    int host;
    $display("replay control");
    // refusals, one condition at a time
    host = $urandom_range(NUM_HOSTS - 1);
    outstanding[host] = 1;
    replay_start();
    step();
    if (!replay_regs_status.refused || replay_trace_active)
      fail("replay with a request outstanding");
    outstanding[host]  = 0;
    extent_replay_busy = 1'b1;
    replay_start();
    step();
    if (!replay_regs_status.refused || replay_trace_active) fail("replay with an extent command");
    extent_replay_busy = 1'b0;
    channel_idle[NUM_CHANNELS-1] = 1'b0;
    replay_start();
    step();
    step();
    if (!replay_regs_status.refused || replay_trace_active) fail("replay with a log command");
    channel_idle[NUM_CHANNELS-1] = 1'b1;
    for (int kind = 0; kind < 3; kind++) begin
      filters_busy(kind, $urandom_range(NUM_CHANNELS - 1), $urandom_range(NUM_HOSTS - 1));
      replay_start();
      step();
      step();
      if (!replay_regs_status.refused || replay_trace_active) begin
        fail($sformatf(
             "replay with a %s",
             (kind == 0) ? "walk" : (kind == 1) ? "victim waiting" : "victim slot taken"
             ));
      end
    end
    filters_idle();
    regs_trace_base = '0;
    step();
    replay_start();
    step();
    if (replay_trace_active) fail("replay without a trace region");
    regs_trace_base  = 12'h800;
    regs_log_reserve = '0;
    step();
    replay_start();
    step();
    if (replay_trace_active) fail("replay without a log reserve");
    regs_log_reserve = TRACKER_COUNT_W'(5);
    set_config(no_trigger());
    regs_trace_config.window_trigger = 1'b1;
    arm();
    step();
    replay_start();
    step();
    if (replay_trace_active) fail("replay while a capture is armed");
    stop();
    step();

    // taken, done
    done_delay_max = 30;
    replay_start();
    step();
    if (!replay_trace_active || replay_regs_status.refused) fail("replay start not taken");
    replay_start();
    step();
    if (!replay_regs_status.refused) fail("replay start while active");
    wait_replay_end("done");
    step();
    if (!replay_regs_status.done || replay_regs_status.diverged) fail("replay not done");

    // the done flags of the last replay are still up in the next start cycle
    done_delay_max = 10;
    replay_start();
    step(2);
    if (!replay_trace_active) fail("stale done ended the replay");
    wait_replay_end("done again");

    // two channels diverge together, then a late divergence is ignored
    if (NUM_CHANNELS > 1) begin
      done_delay_max = -1;
      replay_start();
      step(5);
      force_diverge[NUM_CHANNELS-1] = 1'b1;
      force_diverge[1] = 1'b1;
      step(2);
      if (replay_trace_active || !replay_regs_status.diverged)
        fail("divergence did not end replay");
      if (replay_regs_divergence.channel != 1) fail("lowest channel not kept");
      force_diverge[0] = 1'b1;
      step(3);
      if (replay_regs_divergence.channel != 1) fail("late divergence replaced the first");
    end

    // abort
    done_delay_max = -1;
    replay_start();
    step(10);
    replay_abort();
    step();
    if (replay_trace_active || replay_regs_status.done || replay_regs_status.diverged) begin
      fail("abort");
    end
    replay_abort();
    step(3);
    done_delay_max = 30;
  endtask

  task automatic test_reset();
    $display("reset in mid-capture and mid-replay");
    start_immediate("reset");
    step(7);
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(2);
    if (trace_replay_busy || trace_channel_command != '0 || trace_regs_status != '0) begin
      fail("capture state after reset");
    end
    start_immediate("after reset");
    stop_and_flush("after reset");
    done_delay_max = -1;
    replay_start();
    step(5);
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    step(2);
    if (replay_trace_active || replay_regs_status != '0) fail("replay state after reset");
    done_delay_max = 30;
  endtask

  // random commands, triggers, stop causes and replays, checked against the model each cycle
  task automatic test_random(input int cycles);
    trace_config_t config_value;
    $display("random, %0d cycles", cycles);
    request_percent = 1;
    random_stop_percent = 20;
    damage_percent = 10;
    diverge_percent = 30;
    done_delay_max = 200;
    for (int step_count = 0; step_count < cycles; step_count += 2) begin
      int roll;
      roll = $urandom_range(999);
      if (roll < 8) begin
        config_value = no_trigger();
        config_value.host_trigger = $urandom_range(3) == 0;
        config_value.range_trigger = $urandom_range(3) == 0;
        config_value.window_trigger = $urandom_range(2) == 0;
        config_value.range_base = 36'h0_1000_0000 + $urandom_range(4000);
        config_value.range_limit = config_value.range_base + $urandom_range(100);
        config_value.window_start = regs_time + $urandom_range(300);
        config_value.window_end = config_value.window_start + $urandom_range(200);
        if ($urandom_range(9) == 0) config_value.window_end = config_value.window_start;
        set_config(config_value);
        request_arm = 1'b1;
      end else if (roll < 14) begin
        request_stop = 1'b1;
      end else if (roll < 15) begin
        request_arm  = 1'b1;
        request_stop = 1'b1;
      end else if (roll < 20) begin
        request_replay_start = 1'b1;
      end else if (roll < 22) begin
        request_replay_abort = 1'b1;
      end else if (roll < 23) begin
        time_load = 1'b1;
        time_load_value = ($urandom_range(1) == 0) ? TIME_TOP - $urandom_range(500) :
            regs_time + $urandom_range(400);
      end else if (roll < 26) begin
        outstanding[$urandom_range(NUM_HOSTS-1)] = $urandom_range(3) == 0;
      end else if (roll < 28) begin
        extent_replay_busy = $urandom_range(3) == 0;
      end else if (roll < 30) begin
        channel_idle[$urandom_range(NUM_CHANNELS-1)] = $urandom_range(3) != 0;
      end else if (roll < 32) begin
        if ($urandom_range(1) == 0) filters_idle();
        else
          filters_busy($urandom_range(2), $urandom_range(NUM_CHANNELS - 1), $urandom_range(
                       NUM_HOSTS - 1));
      end else if (roll < 31) begin
        regs_trace_base  = ($urandom_range(9) == 0) ? '0 : 12'hC00;
        regs_log_reserve = ($urandom_range(9) == 0) ? '0 : TRACKER_COUNT_W'(7);
      end
      step(2);
    end
    request_percent = 0;
    random_stop_percent = 0;
    damage_percent = 0;
    diverge_percent = 0;
    done_delay_max = 30;
    regs_trace_base = 12'hE00;
    regs_log_reserve = TRACKER_COUNT_W'(33);
    extent_replay_busy = 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) outstanding[h] = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) channel_idle[c] = 1'b1;
    filters_idle();
    stop();
    replay_abort();
    step(5);
    if (trace_replay_busy) stop();
    wait_until_idle("random");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    last_start_cycle = -1;
    last_stop_cycle = -1;
    last_stopped_cycle = -1;
    last_clear_cycle = -1;
    triggers_sent = 0;
    triggers_dropped_by_arm = 0;
    covered_simultaneous = 0;
    covered_refused_arm = 0;
    covered_arm_end = 0;
    covered_replay_start = 0;
    covered_replay_refused = 0;
    covered_replay_done = 0;
    covered_replay_diverged = 0;
    covered_replay_abort = 0;
    covered_multi_diverge = 0;
    covered_window_wrap = 0;
    covered_lost = 0;
    covered_damaged_arm = 0;
    for (int cause = 0; cause < 5; cause++) begin
      covered_start[cause] = 0;
      covered_stop[cause]  = 0;
    end
    capture = new(NUM_HOSTS, NUM_CHANNELS);
    replay = new(NUM_HOSTS, NUM_CHANNELS);
    request_arm = 1'b0;
    request_stop = 1'b0;
    request_replay_start = 1'b0;
    request_replay_abort = 1'b0;
    time_load = 1'b0;
    time_load_value = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      force_diverge[c] = 1'b0;
      force_damaged[c] = 1'b0;
    end
    set_defaults();
    regs_trace_config = '0;
    rst_n = 1'b0;
    step(4);
    rst_n = 1'b1;
    step(10);

    test_immediate();
    test_refusals();
    test_host_trigger();
    test_range_trigger();
    test_simultaneous();
    test_window();
    test_stop_edges();
    test_flush_and_lost();
    test_damaged();
    test_replay();
    test_reset();
    test_random(RANDOM_CYCLES);

    $display("starts by cause: host %0d range %0d window %0d immediate %0d, %0d with several",
             covered_start[TRIGGER_HOST], covered_start[TRIGGER_RANGE],
             covered_start[TRIGGER_WINDOW], covered_start[TRIGGER_IMMEDIATE], covered_simultaneous);
    $display("stops by cause: window %0d limit %0d command %0d region %0d, %0d arms ended",
             covered_stop[STOP_WINDOW], covered_stop[STOP_LIMIT], covered_stop[STOP_COMMAND],
             covered_stop[STOP_REGION], covered_arm_end);
    $display("arms refused %0d, triggers %0d sent and %0d dropped by the ingress arm",
             covered_refused_arm, triggers_sent, triggers_dropped_by_arm);
    $display("replays %0d, refused %0d, done %0d, diverged %0d (%0d several), aborted %0d",
             covered_replay_start, covered_replay_refused, covered_replay_done,
             covered_replay_diverged, covered_multi_diverge, covered_replay_abort);
    for (int cause = 1; cause < 5; cause++) begin
      if (covered_start[cause] < 3) fail($sformatf("start cause %0d seen too rarely", cause));
      if (covered_stop[cause] < 3) fail($sformatf("stop cause %0d seen too rarely", cause));
    end
    if (covered_simultaneous == 0 || covered_arm_end == 0 || covered_refused_arm == 0 ||
        covered_replay_refused == 0 || covered_replay_done == 0 || covered_replay_diverged == 0 ||
        (NUM_CHANNELS > 1 && covered_multi_diverge == 0) || covered_replay_abort == 0 ||
        covered_window_wrap == 0 || covered_lost == 0 || triggers_dropped_by_arm == 0 ||
        covered_damaged_arm == 0) begin
      fail("a case was not reached");
    end

    if (errors == 0) $display("tb_edg_trace_control: PASSED");
    else $error("tb_edg_trace_control: FAILED with %0d errors", errors);
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("tb_edg_trace_control: watchdog expired");
    $finish;
  end

endmodule
