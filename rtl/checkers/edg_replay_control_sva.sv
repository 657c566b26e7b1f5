module edg_replay_control_sva
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS    = 8,
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic clk,
    input logic rst_n,

    // ports
    input trace_command_t                           regs_replay_command_i,
    input replay_status_t                           replay_regs_status_o,
    input divergence_t                              replay_regs_divergence_o,
    input logic                                     replay_regs_diverged_o,
    input logic                                     replay_regs_done_o,
    input logic                                     trace_replay_busy_i,
    input logic [POOL_EXTENT_W-1:0]                 regs_replay_trace_base_i,
    input logic [TRACKER_COUNT_W-1:0]               regs_replay_log_reserve_i,
    input host_state_t [NUM_HOSTS-1:0]              ingress_replay_state_i,
    input logic                                     extent_replay_busy_i,
    input trace_channel_state_t [NUM_CHANNELS-1:0]  log_replay_state_i,
    input replay_command_t                          replay_channel_command_o,
    input replay_channel_state_t [NUM_CHANNELS-1:0] replay_control_state_i,
    input logic                                     replay_trace_active_o,
    input walk_status_t [NUM_CHANNELS-1:0]          filter_replay_walk_status_i,
    input victim_offer_t [NUM_CHANNELS-1:0]         filter_replay_evict_i,
    input logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0][VICTIM_COUNT_W-1:0] filter_replay_slots_i,

    // internal state
    input logic start_take,
    input logic start_refuse,
    input logic done_all
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_known :
  assert property (!$isunknown(
      {
        replay_regs_status_o,
        replay_regs_diverged_o,
        replay_regs_done_o,
        replay_channel_command_o,
        replay_trace_active_o
      }
  ));

  // start, with the idle pool judged from the inputs
  logic idle_inputs;

  always_comb begin
    idle_inputs = (regs_replay_trace_base_i != '0) && (regs_replay_log_reserve_i != '0) &&
        !extent_replay_busy_i && !trace_replay_busy_i && !replay_trace_active_o;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      idle_inputs = idle_inputs && (ingress_replay_state_i[h].outstanding == '0);
    end
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      idle_inputs = idle_inputs && log_replay_state_i[c].idle;
    end
  end

  // no walk, no victim waiting and no eviction in flight on any channel
  logic filters_quiet;

  always_comb begin
    filters_quiet = 1'b1;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      filters_quiet = filters_quiet && !filter_replay_walk_status_i[c].busy &&
          !filter_replay_evict_i[c].valid;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        filters_quiet = filters_quiet &&
            (filter_replay_slots_i[c][h] == VICTIM_COUNT_W'(VICTIM_SLOTS));
      end
    end
  end

  a_start_filters_quiet :
  assert property (start_take |-> filters_quiet);

  a_start_idle :
  assert property (start_take |-> idle_inputs);
  a_start_when_idle :
  assert property (regs_replay_command_i.replay_start && idle_inputs && filters_quiet |-> start_take);
  a_start_pulse :
  assert property (replay_channel_command_o.start |-> replay_channel_command_o.active && $past(
      start_take
  ) && replay_regs_divergence_o == '0 && !replay_regs_status_o.done &&
      !replay_regs_status_o.diverged && !replay_regs_status_o.refused);
  a_start_once :
  assert property (replay_channel_command_o.start |=> !replay_channel_command_o.start);
  a_refused :
  assert property (start_refuse |=> replay_regs_status_o.refused);
  a_refused_no_change :
  assert property (start_refuse && !replay_trace_active_o |=> !replay_trace_active_o);

  // end of a replay
  a_active_out :
  assert property (replay_trace_active_o == replay_regs_status_o.active &&
      replay_channel_command_o.active == replay_regs_status_o.active);
  a_active_fall :
  assert property ($fell(
      replay_trace_active_o
  ) |-> replay_regs_done_o || replay_regs_diverged_o || $past(
      regs_replay_command_i.replay_abort
  ));
  a_done_pulse :
  assert property (replay_regs_done_o |-> replay_regs_status_o.done && !replay_trace_active_o &&
      $past(
      done_all
  ) && $past(
      replay_trace_active_o
  ) && !$past(
      replay_channel_command_o.start
  ));
  a_diverged_pulse :
  assert property (replay_regs_diverged_o |-> replay_regs_status_o.diverged &&
      !replay_trace_active_o && !$past(
      replay_regs_status_o.diverged
  ));
  a_done_or_diverged :
  assert property (!(replay_regs_status_o.done && replay_regs_status_o.diverged));
  a_outcome_idle :
  assert property ((replay_regs_status_o.done || replay_regs_status_o.diverged) |->
      !replay_trace_active_o);
  a_divergence_held :
  assert property (!replay_regs_diverged_o && !replay_channel_command_o.start |-> $stable(
      replay_regs_divergence_o
  ));
  a_divergence_kept :
  assert property (replay_regs_diverged_o |-> replay_regs_divergence_o.kind == RECORD_DIVERGE);

  // the sequencers report their own channel
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    a_divergence_channel :
    assert property (replay_control_state_i[c].diverge |->
        replay_control_state_i[c].divergence.channel == CHANNEL_ID_W'(c) &&
        replay_control_state_i[c].divergence.kind == RECORD_DIVERGE);
    a_divergence_cause :
    assert property (replay_control_state_i[c].diverge |->
        replay_control_state_i[c].divergence.cause <= DIVERGE_LOG_ERROR &&
        replay_control_state_i[c].divergence.reserved_low == '0 &&
        replay_control_state_i[c].divergence.reserved_high == '0);
  end

endmodule

bind edg_replay_control edg_replay_control_sva #(
    .NUM_HOSTS   (NUM_HOSTS),
    .NUM_CHANNELS(NUM_CHANNELS)
) u_replay_control_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .regs_replay_command_i   (regs_replay_command_i),
    .replay_regs_status_o    (replay_regs_status_o),
    .replay_regs_divergence_o(replay_regs_divergence_o),
    .replay_regs_diverged_o  (replay_regs_diverged_o),
    .replay_regs_done_o      (replay_regs_done_o),
    .trace_replay_busy_i     (trace_replay_busy_i),
    .regs_replay_trace_base_i(regs_replay_trace_base_i),
    .regs_replay_log_reserve_i(regs_replay_log_reserve_i),
    .ingress_replay_state_i  (ingress_replay_state_i),
    .extent_replay_busy_i    (extent_replay_busy_i),
    .log_replay_state_i      (log_replay_state_i),
    .replay_channel_command_o(replay_channel_command_o),
    .replay_control_state_i  (replay_control_state_i),
    .replay_trace_active_o   (replay_trace_active_o),
    .filter_replay_walk_status_i(filter_replay_walk_status_i),
    .filter_replay_evict_i   (filter_replay_evict_i),
    .filter_replay_slots_i   (filter_replay_slots_i),
    .start_take              (start_take),
    .start_refuse            (start_refuse),
    .done_all                (done_all)
);
