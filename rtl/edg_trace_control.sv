module edg_trace_control
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS    = 8,
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic clk,
    input logic rst_n,

    // registers
    input  trace_config_t                        regs_trace_config_i,
    // verilator lint_off UNUSEDSIGNAL
    // the replay commands share the structure, the replay control takes them
    input  trace_command_t                       regs_trace_command_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [  POOL_EXTENT_W-1:0] regs_trace_base_i,
    input  logic           [TRACKER_COUNT_W-1:0] regs_trace_log_reserve_i,
    input  logic           [         TIME_W-1:0] regs_trace_time_i,
    output trace_status_t                        trace_regs_status_o,
    output logic                                 trace_regs_stopped_o,

    // triggers at decode
    output trace_arm_t                     trace_ingress_arm_o,
    input  trace_trigger_t [NUM_HOSTS-1:0] ingress_trace_trigger_i,

    // channels
    output trace_channel_command_t                    trace_channel_command_o,
    // verilator lint_off UNUSEDSIGNAL
    // the idle flags of the channels serve the replay control only
    input  trace_channel_state_t   [NUM_CHANNELS-1:0] log_trace_state_i,
    // verilator lint_on UNUSEDSIGNAL

    // replay
    input  logic replay_trace_active_i,
    output logic trace_replay_busy_o
);

  // An ingress trigger shows up this many cycles after the cycle of its arrival time, so the
  // window and immediate triggers are delayed as far. Every candidate seen in one cycle then has
  // the same cut, and the first cycle with a candidate holds the earliest.
  localparam int unsigned ALIGN_STAGES = 4;
  localparam int unsigned LAST = ALIGN_STAGES - 1;

  typedef enum logic [1:0] {
    CAPTURE_IDLE,
    CAPTURE_ARMED,
    CAPTURE_RUNNING,
    CAPTURE_FLUSHING
  } capture_state_e;

  capture_state_e                                state_q;
  logic                                          state_idle;
  logic                                          state_armed;
  logic                                          state_running;
  logic                                          state_flushing;
  trace_config_t                                 config_q;

  // arm and stop commands
  logic                                          arm_allowed;
  logic                                          arm_take;
  logic                                          arm_refuse;
  logic                                          arm_end;
  logic                                          arm_immediate;
  logic                                          ingress_armed;
  logic                                          track;

  // aligned trigger pipeline
  logic           [ALIGN_STAGES-1:0][TIME_W-1:0] time_pipe_q;
  logic           [ALIGN_STAGES-1:0]             armed_pipe_q;
  logic           [ALIGN_STAGES-1:0]             immediate_pipe_q;
  logic           [ALIGN_STAGES-1:2]             inside_pipe_q;
  logic           [      TIME_W-1:0]             window_start_taken;
  logic           [      TIME_W-1:0]             window_end_taken;
  logic           [      TIME_W-1:0]             window_start_q;
  logic           [      TIME_W-1:0]             window_end_q;
  logic           [      TIME_W-1:0]             window_offset_q;
  logic           [      TIME_W-1:0]             window_length_q;
  logic                                          window_entered_q;

  // start
  logic                                          host_hit;
  logic                                          range_hit;
  logic                                          window_hit;
  logic                                          immediate_hit;
  logic           [      TIME_W-1:0]             request_cut;
  logic                                          start_take;
  logic           [     CAUSE_W-1:0]             start_cause;
  logic           [      TIME_W-1:0]             start_cut;

  // stop and flush
  logic                                          window_left;
  logic                                          limit_hit;
  logic                                          region_hit;
  logic                                          dropped_any;
  logic                                          flushed_all;
  logic                                          stop_take;
  logic           [     CAUSE_W-1:0]             stop_cause;
  logic                                          flush_done;

  // channel command and status registers
  logic                                          clear_q;
  logic                                          start_q;
  logic                                          stop_q;
  logic                                          hold_young_q;
  logic           [     CAUSE_W-1:0]             cause_q;
  logic           [      TIME_W-1:0]             cut_q;
  logic                                          stopped_q;
  logic                                          refused_q;
  logic           [     CAUSE_W-1:0]             stop_cause_q;
  logic                                          lost_q;
  logic                                          stopped_pulse_q;

  assign state_idle = (state_q == CAPTURE_IDLE);
  assign state_armed = (state_q == CAPTURE_ARMED);
  assign state_running = (state_q == CAPTURE_RUNNING);
  assign state_flushing = (state_q == CAPTURE_FLUSHING);

  // arm
  assign arm_allowed = (regs_trace_base_i != '0) && (regs_trace_log_reserve_i != '0) &&
      state_idle && !replay_trace_active_i;
  assign arm_take = regs_trace_command_i.arm && arm_allowed;
  assign arm_refuse = regs_trace_command_i.arm && !arm_allowed;
  assign arm_immediate = arm_take && !regs_trace_config_i.host_trigger &&
      !regs_trace_config_i.range_trigger && !regs_trace_config_i.window_trigger;

  // A stop ends the arm in its own cycle, so the ingress sees armed low for at least one cycle
  // between two arms and drops every request taken under the old one.
  assign arm_end = state_armed && regs_trace_command_i.stop;
  assign ingress_armed = (state_armed && !regs_trace_command_i.stop) || arm_take;
  assign track = arm_take || !state_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_q <= '0;
    end else if (arm_take) begin
      config_q <= regs_trace_config_i;
    end
  end

  // window test, subtractions then the compare
  assign window_start_taken = state_idle ? regs_trace_config_i.window_start : config_q.window_start;
  assign window_end_taken = state_idle ? regs_trace_config_i.window_end : config_q.window_end;

  // Each difference is formed in two halves, the upper one for either borrow of the lower,
  // because synthesis otherwise builds one 48-bit ripple chain, which misses the clock.
  localparam int unsigned LOW_W = TIME_W / 2;

  function automatic logic [TIME_W-1:0] time_difference(input logic [TIME_W-1:0] minuend,
                                                        input logic [TIME_W-1:0] subtrahend);
    logic [         LOW_W:0] low;
    logic [TIME_W-LOW_W-1:0] high;
    logic [TIME_W-LOW_W-1:0] high_borrow;
    low         = {1'b0, minuend[LOW_W-1:0]} - {1'b0, subtrahend[LOW_W-1:0]};
    high        = minuend[TIME_W-1:LOW_W] - subtrahend[TIME_W-1:LOW_W];
    high_borrow = minuend[TIME_W-1:LOW_W] + ~subtrahend[TIME_W-1:LOW_W];
    return {low[LOW_W] ? high_borrow : high, low[LOW_W-1:0]};
  endfunction

  // The window bounds are registered beside the time in the first stage and the differences are
  // formed in the second, so the state decode that picks the bounds stays off the subtractions.
  // The compare moves one stage on, and the window test still leaves the last stage in step.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_start_q <= '0;
      window_end_q   <= '0;
    end else if (track) begin
      window_start_q <= window_start_taken;
      window_end_q   <= window_end_taken;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_offset_q <= '0;
      window_length_q <= '0;
    end else if (track) begin
      window_offset_q <= time_difference(time_pipe_q[0], window_start_q);
      window_length_q <= time_difference(window_end_q, window_start_q);
    end
  end

  // align with the ingress triggers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_pipe_q      <= '0;
      armed_pipe_q     <= '0;
      immediate_pipe_q <= '0;
      inside_pipe_q    <= '0;
    end else if (track) begin
      time_pipe_q[0] <= regs_trace_time_i;
      for (int unsigned stage = 1; stage < ALIGN_STAGES; stage++) begin
        time_pipe_q[stage] <= time_pipe_q[stage-1];
      end
      armed_pipe_q <= {armed_pipe_q[LAST-1:0], 1'b1} & {ALIGN_STAGES{ingress_armed}};
      immediate_pipe_q <= {immediate_pipe_q[LAST-1:0], arm_immediate} &
          {ALIGN_STAGES{ingress_armed}};
      inside_pipe_q <= {inside_pipe_q[LAST-1:2], window_offset_q < window_length_q};
    end
  end

  // first trigger
  always_comb begin
    host_hit    = 1'b0;
    range_hit   = 1'b0;
    request_cut = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      host_hit  = host_hit || ingress_trace_trigger_i[h].host;
      range_hit = range_hit || ingress_trace_trigger_i[h].range;
      if (ingress_trace_trigger_i[h].host || ingress_trace_trigger_i[h].range) begin
        request_cut = request_cut | ingress_trace_trigger_i[h].arrival;
      end
    end
  end

  assign window_hit = config_q.window_trigger && inside_pipe_q[LAST] && armed_pipe_q[LAST];
  assign immediate_hit = immediate_pipe_q[LAST];
  assign start_take = state_armed && !regs_trace_command_i.stop &&
      (host_hit || range_hit || window_hit || immediate_hit);

  always_comb begin
    if (host_hit) start_cause = TRIGGER_HOST;
    else if (range_hit) start_cause = TRIGGER_RANGE;
    else if (window_hit) start_cause = TRIGGER_WINDOW;
    else start_cause = TRIGGER_IMMEDIATE;
  end

  assign start_cut = (host_hit || range_hit) ? request_cut : time_pipe_q[LAST];

  // stop causes
  always_comb begin
    limit_hit   = 1'b0;
    region_hit  = 1'b0;
    dropped_any = 1'b0;
    flushed_all = 1'b1;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      limit_hit   = limit_hit || log_trace_state_i[c].limit;
      region_hit  = region_hit || log_trace_state_i[c].region_full;
      dropped_any = dropped_any || log_trace_state_i[c].dropped;
      flushed_all = flushed_all && log_trace_state_i[c].flushed;
    end
  end

  assign window_left = config_q.window_trigger && window_entered_q && !inside_pipe_q[LAST];
  assign stop_take = state_running &&
      (window_left || limit_hit || regs_trace_command_i.stop || region_hit);
  assign flush_done = state_flushing && flushed_all;

  always_comb begin
    if (window_left) stop_cause = STOP_WINDOW;
    else if (limit_hit) stop_cause = STOP_LIMIT;
    else if (regs_trace_command_i.stop) stop_cause = STOP_COMMAND;
    else stop_cause = STOP_REGION;
  end

  // the time base has been inside the window since the cut
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_entered_q <= 1'b0;
    end else if (arm_take) begin
      window_entered_q <= 1'b0;
    end else if ((start_take || state_running) && inside_pipe_q[LAST]) begin
      window_entered_q <= 1'b1;
    end
  end

  // capture state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CAPTURE_IDLE;
    end else begin
      unique case (state_q)
        CAPTURE_IDLE:     if (arm_take) state_q <= CAPTURE_ARMED;
        CAPTURE_ARMED: begin
          if (arm_end) state_q <= CAPTURE_IDLE;
          else if (start_take) state_q <= CAPTURE_RUNNING;
        end
        CAPTURE_RUNNING:  if (stop_take) state_q <= CAPTURE_FLUSHING;
        CAPTURE_FLUSHING: if (flush_done) state_q <= CAPTURE_IDLE;
        default:          state_q <= CAPTURE_IDLE;
      endcase
    end
  end

  // channel command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q      <= 1'b0;
      start_q      <= 1'b0;
      stop_q       <= 1'b0;
      hold_young_q <= 1'b0;
    end else begin
      clear_q <= arm_take;
      start_q <= start_take;
      stop_q <= stop_take;
      // every trigger starts the channels a few cycles after its cut, so young heads wait
      hold_young_q <= arm_take || (hold_young_q && !arm_end && !start_take);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cause_q <= '0;
    end else if (start_take) begin
      cause_q <= start_cause;
    end else if (stop_take) begin
      cause_q <= stop_cause;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= '0;
    end else if (start_take) begin
      cut_q <= start_cut;
    end
  end

  // status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q       <= 1'b0;
      refused_q       <= 1'b0;
      stop_cause_q    <= '0;
      lost_q          <= 1'b0;
      stopped_pulse_q <= 1'b0;
    end else begin
      stopped_pulse_q <= arm_end || flush_done;
      if (arm_take) begin
        stopped_q    <= 1'b0;
        refused_q    <= 1'b0;
        stop_cause_q <= '0;
        lost_q       <= 1'b0;
      end else begin
        if (arm_refuse) refused_q <= 1'b1;
        if (arm_end) begin
          stopped_q    <= 1'b1;
          stop_cause_q <= STOP_COMMAND;
        end else if (flush_done) begin
          stopped_q    <= 1'b1;
          stop_cause_q <= cause_q;
        end
        if ((state_running || state_flushing) && dropped_any) lost_q <= 1'b1;
      end
    end
  end

  // The channels keep their damage from one capture start to the next, through any arm, so the
  // status shows their flags as they are.
  logic damaged_any;

  always_comb begin
    damaged_any = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      damaged_any = damaged_any || log_trace_state_i[c].damaged;
    end
  end

  // outputs
  assign trace_ingress_arm_o.armed            = ingress_armed;
  assign trace_ingress_arm_o.host_trigger     = config_q.host_trigger;
  assign trace_ingress_arm_o.range_trigger    = config_q.range_trigger;
  assign trace_ingress_arm_o.host_mask        = config_q.host_mask;
  assign trace_ingress_arm_o.range_base       = config_q.range_base;
  assign trace_ingress_arm_o.range_limit      = config_q.range_limit;

  assign trace_channel_command_o.clear        = clear_q;
  assign trace_channel_command_o.hold_young   = hold_young_q;
  assign trace_channel_command_o.start        = start_q;
  assign trace_channel_command_o.stop         = stop_q;
  assign trace_channel_command_o.capturing    = state_running;
  assign trace_channel_command_o.best_effort  = config_q.best_effort;
  assign trace_channel_command_o.cause        = cause_q;
  assign trace_channel_command_o.cut          = cut_q;
  assign trace_channel_command_o.record_limit = config_q.record_limit;
  assign trace_channel_command_o.urgent       = config_q.urgent;

  assign trace_regs_status_o.armed            = state_armed;
  assign trace_regs_status_o.capturing        = state_running;
  assign trace_regs_status_o.stopped          = stopped_q;
  assign trace_regs_status_o.refused          = refused_q;
  assign trace_regs_status_o.stop_cause       = stop_cause_q;
  assign trace_regs_status_o.lost             = lost_q;
  assign trace_regs_status_o.damaged          = damaged_any;
  assign trace_regs_stopped_o                 = stopped_pulse_q;

  assign trace_replay_busy_o                  = !state_idle;

endmodule
