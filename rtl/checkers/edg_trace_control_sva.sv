module edg_trace_control_sva
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic clk,
    input logic rst_n,

    // ports
    input trace_command_t                            regs_trace_command_i,
    input logic                   [      TIME_W-1:0] regs_trace_time_i,
    input trace_status_t                             trace_regs_status_o,
    input logic                                      trace_regs_stopped_o,
    input trace_arm_t                                trace_ingress_arm_o,
    input trace_trigger_t         [   NUM_HOSTS-1:0] ingress_trace_trigger_i,
    input trace_channel_command_t                    trace_channel_command_o,
    input trace_channel_state_t   [NUM_CHANNELS-1:0] log_trace_state_i,
    input logic                                      replay_trace_active_i,
    input logic                                      trace_replay_busy_o,

    // internal state
    input logic          arm_take,
    input logic          arm_refuse,
    input logic          state_armed,
    input logic          state_running,
    input logic          state_flushing,
    input trace_config_t config_q
);

  // cycles from a cut to its start pulse
  localparam int unsigned START_DELAY = 5;
  localparam int unsigned TRIGGER_DELAY = START_DELAY - 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // cycles since reset, so that the past reaches back far enough
  logic [2:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled_q <= '0;
    else if (settled_q != 3'd7) settled_q <= settled_q + 1'b1;
  end

  logic settled;
  logic any_trigger;
  logic flushed_all;
  logic damaged_any;

  assign settled = (settled_q > 3'(START_DELAY));

  always_comb begin
    any_trigger = 1'b0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      any_trigger = any_trigger || ingress_trace_trigger_i[h].host ||
          ingress_trace_trigger_i[h].range;
    end
    flushed_all = 1'b1;
    damaged_any = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      flushed_all = flushed_all && log_trace_state_i[c].flushed;
      damaged_any = damaged_any || log_trace_state_i[c].damaged;
    end
  end

  function automatic logic window_holds(input logic [TIME_W-1:0] time_value,
                                        input trace_config_t config_value);
    return (time_value - config_value.window_start) <
        (config_value.window_end - config_value.window_start);
  endfunction

  a_known :
  assert property (!$isunknown(
      {
        trace_regs_status_o,
        trace_regs_stopped_o,
        trace_ingress_arm_o.armed,
        trace_channel_command_o.clear,
        trace_channel_command_o.start,
        trace_channel_command_o.stop,
        trace_channel_command_o.capturing,
        trace_channel_command_o.hold_young,
        trace_replay_busy_o
      }
  ));

  // state and status
  a_one_state :
  assert property ($onehot0({state_armed, state_running, state_flushing}));
  a_status_state :
  assert property (trace_regs_status_o.armed == state_armed &&
      trace_regs_status_o.capturing == state_running);
  a_busy :
  assert property (trace_replay_busy_o == (state_armed || state_running || state_flushing));
  a_capture_or_replay :
  assert property (!(trace_replay_busy_o && replay_trace_active_i));
  a_stopped_idle :
  assert property (trace_regs_status_o.stopped |-> !trace_replay_busy_o);
  a_stopped_pulse :
  assert property (trace_regs_stopped_o |-> trace_regs_status_o.stopped &&
      trace_regs_status_o.stop_cause != '0);

  // arm
  a_arm_taken_idle :
  assert property (arm_take |-> !trace_replay_busy_o && !replay_trace_active_i);
  a_arm_refused :
  assert property (arm_refuse |=> trace_regs_status_o.refused);
  a_arm_clears :
  assert property (arm_take |=> trace_channel_command_o.clear && state_armed &&
      !trace_regs_status_o.stopped && !trace_regs_status_o.refused && !trace_regs_status_o.lost);
  a_clear_from_arm :
  assert property (trace_channel_command_o.clear |-> $past(arm_take));
  a_config_held :
  assert property (trace_replay_busy_o && $past(trace_replay_busy_o) |-> $stable(config_q));
  a_hold_young_armed :
  assert property (trace_channel_command_o.hold_young |-> state_armed);
  a_ingress_armed :
  assert property (trace_ingress_arm_o.armed |-> state_armed || arm_take);

  // Triggers arrive TRIGGER_DELAY cycles after their arrival, under an arm held since then. The
  // arbiter's CUT_HOLD and the cut drain rely on this bound.
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_trigger
    a_trigger_in_step :
    assert property (settled && (ingress_trace_trigger_i[h].host ||
        ingress_trace_trigger_i[h].range) |->
        ingress_trace_trigger_i[h].arrival == $past(
        regs_trace_time_i, TRIGGER_DELAY
    ));
    a_trigger_armed :
    assert property (settled && (ingress_trace_trigger_i[h].host ||
        ingress_trace_trigger_i[h].range) |->
        $past(
        trace_ingress_arm_o.armed, 1
    ) && $past(
        trace_ingress_arm_o.armed, 2
    ) && $past(
        trace_ingress_arm_o.armed, 3
    ) && $past(
        trace_ingress_arm_o.armed, 4
    ));
    a_trigger_enabled :
    assert property (ingress_trace_trigger_i[h].host |-> config_q.host_trigger &&
        config_q.host_mask[h]);
    a_range_enabled :
    assert property (ingress_trace_trigger_i[h].range |-> config_q.range_trigger);
  end

  // start
  a_start_from_armed :
  assert property (trace_channel_command_o.start |-> $past(state_armed) && state_running);
  a_start_cause :
  assert property (trace_channel_command_o.start |->
      trace_channel_command_o.cause inside
      {[CAUSE_W'(TRIGGER_HOST) : CAUSE_W'(TRIGGER_IMMEDIATE)]});
  a_start_cut :
  assert property (settled && trace_channel_command_o.start |->
      trace_channel_command_o.cut == $past(
      regs_trace_time_i, START_DELAY
  ));
  a_start_window :
  assert property (trace_channel_command_o.start &&
      trace_channel_command_o.cause == CAUSE_W'(TRIGGER_WINDOW) |->
      window_holds(
      trace_channel_command_o.cut, config_q
  ));
  a_start_request :
  assert property (trace_channel_command_o.start &&
      (trace_channel_command_o.cause inside {[CAUSE_W'(TRIGGER_HOST) : CAUSE_W'(TRIGGER_RANGE)]})
      |-> $past(
      any_trigger
  ));
  a_cut_held :
  assert property (!trace_channel_command_o.start |=> $stable(
      trace_channel_command_o.cut
  ) || trace_channel_command_o.start);
  a_start_pulse :
  assert property (trace_channel_command_o.start |=> !trace_channel_command_o.start);

  // capturing, stop and flush
  a_capturing_rise :
  assert property ($rose(trace_channel_command_o.capturing) |-> trace_channel_command_o.start);
  a_capturing_fall :
  assert property ($fell(trace_channel_command_o.capturing) |-> trace_channel_command_o.stop);
  a_capturing_state :
  assert property (trace_channel_command_o.capturing == state_running);
  a_stop_after_start :
  assert property (trace_channel_command_o.stop |-> $past(
      state_running
  ) && state_flushing && !trace_channel_command_o.start);
  a_stop_cause :
  assert property (trace_channel_command_o.stop |->
      trace_channel_command_o.cause inside {[CAUSE_W'(STOP_WINDOW) : CAUSE_W'(STOP_REGION)]});
  a_stop_window :
  assert property (settled && trace_channel_command_o.stop &&
      trace_channel_command_o.cause == CAUSE_W'(STOP_WINDOW) |->
      !window_holds(
      $past(regs_trace_time_i, START_DELAY), config_q
  ));
  a_stopped_after_flush :
  assert property ($rose(
      trace_regs_status_o.stopped
  ) |-> ($past(
      state_flushing
  ) && $past(
      flushed_all
  )) || ($past(
      state_armed
  ) && $past(
      regs_trace_command_i.stop
  )));
  // damage belongs to the channels, so neither an arm nor a stop changes it here
  a_damaged_status :
  assert property (trace_regs_status_o.damaged == damaged_any);
  c_arm_while_damaged :
  cover property (arm_take && trace_regs_status_o.damaged);
  a_lost_sticky :
  assert property (trace_regs_status_o.lost && !arm_take |=> trace_regs_status_o.lost);

  // the capture and replay commands come from separate register writes
  a_commands_apart :
  assert property (!(regs_trace_command_i.arm && regs_trace_command_i.replay_start));

endmodule

bind edg_trace_control edg_trace_control_sva #(
    .NUM_HOSTS   (NUM_HOSTS),
    .NUM_CHANNELS(NUM_CHANNELS)
) u_trace_control_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_trace_command_i   (regs_trace_command_i),
    .regs_trace_time_i      (regs_trace_time_i),
    .trace_regs_status_o    (trace_regs_status_o),
    .trace_regs_stopped_o   (trace_regs_stopped_o),
    .trace_ingress_arm_o    (trace_ingress_arm_o),
    .ingress_trace_trigger_i(ingress_trace_trigger_i),
    .trace_channel_command_o(trace_channel_command_o),
    .log_trace_state_i      (log_trace_state_i),
    .replay_trace_active_i  (replay_trace_active_i),
    .trace_replay_busy_o    (trace_replay_busy_o),
    .arm_take               (arm_take),
    .arm_refuse             (arm_refuse),
    .state_armed            (state_armed),
    .state_running          (state_running),
    .state_flushing         (state_flushing),
    .config_q               (config_q)
);
