package edg_trace_control_model_pkg;
  import edg_pkg::*;

  // A host or range trigger reaches the capture control this many cycles after the cycle of its
  // arrival time, and the start pulse comes one cycle later. The stop pulse comes one cycle
  // after a limit, region or command cause, and one cycle after the window end is seen, which is
  // TRIGGER_DELAY cycles after the time base left the window.
  localparam int TRIGGER_DELAY = 4;
  localparam int START_DELAY = TRIGGER_DELAY + 1;
  localparam int HISTORY = 64;

  typedef enum int {
    PHASE_IDLE,
    PHASE_ARMED,
    PHASE_RUNNING,
    PHASE_FLUSHING
  } phase_e;

  function automatic bit window_holds(input logic [TIME_W-1:0] time_value,
                                      input logic [TIME_W-1:0] window_start,
                                      input logic [TIME_W-1:0] window_end);
    logic [TIME_W-1:0] offset;
    logic [TIME_W-1:0] length;
    offset = time_value - window_start;
    length = window_end - window_start;
    return offset < length;
  endfunction

  class capture_model;
    int num_hosts;
    int num_channels;

    // inputs of the current cycle
    trace_config_t config_in;
    trace_command_t command;
    logic [POOL_EXTENT_W-1:0] base;
    logic [TRACKER_COUNT_W-1:0] reserve;
    logic [TIME_W-1:0] time_now;
    trace_trigger_t triggers[MAX_HOSTS];
    trace_channel_state_t log_state[MAX_CHANNELS];
    logic replay_active;

    // expected registered outputs of the current cycle
    trace_channel_command_t channel_command;
    trace_status_t status;
    bit stopped_pulse;
    bit busy;
    trace_config_t config_taken;

    // state
    phase_e phase;
    longint cycle;
    longint arm_cycle;
    bit entered;
    logic [CAUSE_W-1:0] stop_cause;
    logic [TIME_W-1:0] time_history[HISTORY];

    // what the last step decided, for the bench's coverage
    bit took_arm;
    bit refused_arm;
    bit ended_arm;
    logic [CAUSE_W-1:0] started_by;
    logic [CAUSE_W-1:0] stopped_by;
    int simultaneous;

    function new(input int num_hosts, input int num_channels);
      this.num_hosts = num_hosts;
      this.num_channels = num_channels;
      reset();
    endfunction

    function void reset();
      channel_command = '0;
      status = '0;
      stopped_pulse = 1'b0;
      busy = 1'b0;
      config_taken = '0;
      phase = PHASE_IDLE;
      cycle = 0;
      arm_cycle = -1;
      entered = 1'b0;
      stop_cause = '0;
      for (int index = 0; index < HISTORY; index++) time_history[index] = '0;
    endfunction

    // damage is kept by the channels, so the status shows their current flags
    function trace_status_t expected_status();
      trace_status_t value;
      value = status;
      value.damaged = 1'b0;
      for (int c = 0; c < num_channels; c++) value.damaged = value.damaged || log_state[c].damaged;
      return value;
    endfunction

    function bit arm_allowed();
      return (base != 0) && (reserve != 0) && (phase == PHASE_IDLE) && !replay_active;
    endfunction

    // the arm toward the ingress units, from the inputs of this cycle
    function trace_arm_t ingress_arm();
      trace_arm_t arm;
      arm.armed = ((phase == PHASE_ARMED) && !command.stop) || (command.arm && arm_allowed());
      arm.host_trigger = config_taken.host_trigger;
      arm.range_trigger = config_taken.range_trigger;
      arm.host_mask = config_taken.host_mask;
      arm.range_base = config_taken.range_base;
      arm.range_limit = config_taken.range_limit;
      return arm;
    endfunction

    function bit history_inside(input longint at);
      return window_holds(time_history[at%HISTORY], config_taken.window_start,
                          config_taken.window_end);
    endfunction

    // consume the inputs of this cycle, leaving the expected registers of the next one
    function void step();
      trace_channel_command_t next_command;
      trace_status_t next_status;
      bit arm_take;
      bit host_fire;
      bit range_fire;
      bit window_fire;
      bit immediate_fire;
      logic [TIME_W-1:0] request_arrival;
      bit request_found;
      bit limit_any;
      bit region_any;
      bit dropped_any;
      bit flushed_all;
      bit window_left;
      bit inside_now;
      longint origin;

      time_history[cycle%HISTORY] = time_now;
      origin = cycle - TRIGGER_DELAY;
      took_arm = 1'b0;
      refused_arm = 1'b0;
      ended_arm = 1'b0;
      started_by = '0;
      stopped_by = '0;
      simultaneous = 0;

      next_command = channel_command;
      next_command.clear = 1'b0;
      next_command.start = 1'b0;
      next_command.stop = 1'b0;
      next_status = status;
      stopped_pulse = 1'b0;

      host_fire = 1'b0;
      range_fire = 1'b0;
      request_found = 1'b0;
      request_arrival = '0;
      for (int h = 0; h < num_hosts; h++) begin
        if (triggers[h].host || triggers[h].range) begin
          if (!request_found) request_arrival = triggers[h].arrival;
          request_found = 1'b1;
        end
        host_fire  = host_fire || triggers[h].host;
        range_fire = range_fire || triggers[h].range;
      end

      limit_any   = 1'b0;
      region_any  = 1'b0;
      dropped_any = 1'b0;
      flushed_all = 1'b1;
      for (int c = 0; c < num_channels; c++) begin
        limit_any   = limit_any || log_state[c].limit;
        region_any  = region_any || log_state[c].region_full;
        dropped_any = dropped_any || log_state[c].dropped;
        flushed_all = flushed_all && log_state[c].flushed;
      end

      arm_take = command.arm && arm_allowed();
      if (command.arm && !arm_take) begin
        next_status.refused = 1'b1;
        refused_arm = 1'b1;
      end
      if ((phase == PHASE_RUNNING || phase == PHASE_FLUSHING) && dropped_any) begin
        next_status.lost = 1'b1;
      end

      case (phase)
        PHASE_IDLE: begin
          if (arm_take) begin
            took_arm = 1'b1;
            config_taken = config_in;
            arm_cycle = cycle;
            entered = 1'b0;
            next_status = '0;
            next_status.armed = 1'b1;
            next_command.clear = 1'b1;
            phase = PHASE_ARMED;
          end
        end
        PHASE_ARMED: begin
          window_fire = config_taken.window_trigger && (origin >= arm_cycle) &&
              history_inside(origin);
          immediate_fire = !config_taken.host_trigger && !config_taken.range_trigger &&
              !config_taken.window_trigger && (origin == arm_cycle);
          if (command.stop) begin
            ended_arm = 1'b1;
            next_status.armed = 1'b0;
            next_status.stopped = 1'b1;
            next_status.stop_cause = STOP_COMMAND;
            stopped_pulse = 1'b1;
            phase = PHASE_IDLE;
          end else if (host_fire || range_fire || window_fire || immediate_fire) begin
            simultaneous = int'(host_fire) + int'(range_fire) + int'(window_fire);
            next_command.start = 1'b1;
            if (host_fire) next_command.cause = TRIGGER_HOST;
            else if (range_fire) next_command.cause = TRIGGER_RANGE;
            else if (window_fire) next_command.cause = TRIGGER_WINDOW;
            else next_command.cause = TRIGGER_IMMEDIATE;
            next_command.cut = request_found ? request_arrival : time_history[origin%HISTORY];
            started_by = next_command.cause;
            entered = history_inside(origin);
            next_status.armed = 1'b0;
            next_status.capturing = 1'b1;
            phase = PHASE_RUNNING;
          end
        end
        PHASE_RUNNING: begin
          inside_now  = history_inside(origin);
          window_left = config_taken.window_trigger && entered && !inside_now;
          if (window_left || limit_any || command.stop || region_any) begin
            if (window_left) stop_cause = STOP_WINDOW;
            else if (limit_any) stop_cause = STOP_LIMIT;
            else if (command.stop) stop_cause = STOP_COMMAND;
            else stop_cause = STOP_REGION;
            stopped_by = stop_cause;
            next_command.stop = 1'b1;
            next_command.cause = stop_cause;
            next_status.capturing = 1'b0;
            phase = PHASE_FLUSHING;
          end else begin
            entered = entered || inside_now;
          end
        end
        PHASE_FLUSHING: begin
          if (flushed_all) begin
            next_status.stopped = 1'b1;
            next_status.stop_cause = stop_cause;
            stopped_pulse = 1'b1;
            phase = PHASE_IDLE;
          end
        end
        default: ;
      endcase

      next_command.capturing = (phase == PHASE_RUNNING);
      next_command.hold_young = (phase == PHASE_ARMED);
      next_command.best_effort = config_taken.best_effort;
      next_command.record_limit = config_taken.record_limit;
      next_command.urgent = config_taken.urgent;
      channel_command = next_command;
      status = next_status;
      busy = (phase != PHASE_IDLE);
      cycle++;
    endfunction
  endclass

  class replay_model;
    int num_hosts;
    int num_channels;

    // inputs of the current cycle
    trace_command_t command;
    logic [POOL_EXTENT_W-1:0] base;
    logic [TRACKER_COUNT_W-1:0] reserve;
    logic [OUTSTANDING_W:0] outstanding[MAX_HOSTS];
    logic extent_busy;
    logic trace_busy;
    logic channel_idle[MAX_CHANNELS];
    bit walk_busy[MAX_CHANNELS];
    bit victim_valid[MAX_CHANNELS];
    int free_slots[MAX_CHANNELS][MAX_HOSTS];
    replay_channel_state_t channel_state[MAX_CHANNELS];

    // expected registered outputs of the current cycle
    replay_status_t status;
    divergence_t divergence;
    bit diverged_pulse;
    bit done_pulse;
    replay_command_t channel_command;

    // what the last step decided
    bit took_start;
    bit refused_start;
    bit aborted;
    int diverging;

    function new(input int num_hosts, input int num_channels);
      this.num_hosts = num_hosts;
      this.num_channels = num_channels;
      reset();
    endfunction

    function void reset();
      status = '0;
      divergence = '0;
      diverged_pulse = 1'b0;
      done_pulse = 1'b0;
      channel_command = '0;
    endfunction

    function bit pool_idle();
      bit idle;
      idle = (base != 0) && (reserve != 0) && !extent_busy && !trace_busy && !status.active;
      for (int h = 0; h < num_hosts; h++) idle = idle && (outstanding[h] == 0);
      for (int c = 0; c < num_channels; c++) idle = idle && channel_idle[c];
      // no walk runs or waits and no eviction is in flight, which a victim waiting for its
      // eviction or a victim slot still taken shows
      for (int c = 0; c < num_channels; c++) begin
        idle = idle && !walk_busy[c] && !victim_valid[c];
        for (int h = 0; h < num_hosts; h++) idle = idle && (free_slots[c][h] == 2);
      end
      return idle;
    endfunction

    function void step();
      bit running;
      bit done_all;
      int first;

      took_start = 1'b0;
      refused_start = 1'b0;
      aborted = 1'b0;
      diverging = 0;
      diverged_pulse = 1'b0;
      done_pulse = 1'b0;

      // the channels' flags belong to this replay from the cycle after its start pulse
      running = status.active && !channel_command.start;
      done_all = 1'b1;
      first = -1;
      for (int c = 0; c < num_channels; c++) begin
        done_all = done_all && channel_state[c].done;
        if (channel_state[c].diverge) begin
          diverging++;
          if (first < 0) first = c;
        end
      end

      channel_command.start = 1'b0;
      if (command.replay_start && pool_idle()) begin
        took_start = 1'b1;
        status = '0;
        status.active = 1'b1;
        divergence = '0;
        channel_command.start = 1'b1;
      end else begin
        if (command.replay_start) begin
          refused_start  = 1'b1;
          status.refused = 1'b1;
        end
        if (running && first >= 0) begin
          divergence = channel_state[first].divergence;
          status.diverged = 1'b1;
          status.active = 1'b0;
          diverged_pulse = 1'b1;
        end else if (running && done_all) begin
          status.done = 1'b1;
          status.active = 1'b0;
          done_pulse = 1'b1;
        end else if (status.active && command.replay_abort) begin
          status.active = 1'b0;
          aborted = 1'b1;
        end
      end
      channel_command.active = status.active;
    endfunction
  endclass

endpackage
