module edg_replay_control
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS    = 8,
    parameter int unsigned NUM_CHANNELS = 4
) (
    input logic clk,
    input logic rst_n,

    // registers
    // verilator lint_off UNUSEDSIGNAL
    // the capture commands share the structure, the capture control takes them
    input  trace_command_t                       regs_replay_command_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic           [  POOL_EXTENT_W-1:0] regs_replay_trace_base_i,
    input  logic           [TRACKER_COUNT_W-1:0] regs_replay_log_reserve_i,
    output replay_status_t                       replay_regs_status_o,
    output divergence_t                          replay_regs_divergence_o,
    output logic                                 replay_regs_diverged_o,
    output logic                                 replay_regs_done_o,

    // idle pool
    // verilator lint_off UNUSEDSIGNAL
    // only the outstanding counts of the hosts apply
    input host_state_t          [   NUM_HOSTS-1:0] ingress_replay_state_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                    extent_replay_busy_i,
    input logic                                    trace_replay_busy_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the idle flags of the channels apply
    input trace_channel_state_t [NUM_CHANNELS-1:0] log_replay_state_i,
    // verilator lint_on UNUSEDSIGNAL

    // walks and victims of the filters, of which only the busy and valid flags apply
    // verilator lint_off UNUSEDSIGNAL
    input walk_status_t [NUM_CHANNELS-1:0] filter_replay_walk_status_i,
    input victim_offer_t [NUM_CHANNELS-1:0] filter_replay_evict_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0][VICTIM_COUNT_W-1:0] filter_replay_slots_i,

    // channels
    output replay_command_t                          replay_channel_command_o,
    input  replay_channel_state_t [NUM_CHANNELS-1:0] replay_control_state_i,
    output logic                                     replay_trace_active_o
);

  logic        pool_idle;
  logic        start_take;
  logic        start_refuse;
  logic        settled;
  logic        done_all;
  logic        diverge_any;
  divergence_t divergence_first;
  logic        diverge_take;
  logic        done_take;
  logic        abort_take;

  logic        active_q;
  logic        start_q;
  logic        done_q;
  logic        diverged_q;
  logic        refused_q;
  logic        done_pulse_q;
  logic        diverged_pulse_q;
  divergence_t divergence_q;

  // A victim holds its host's slot until its eviction has completed, and with no request
  // outstanding no pick holds a reservation, so a taken slot is a victim waiting or an eviction
  // in flight.
  logic        filters_idle;

  always_comb begin
    filters_idle = 1'b1;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      filters_idle = filters_idle && !filter_replay_walk_status_i[c].busy &&
          !filter_replay_evict_i[c].valid;
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        filters_idle = filters_idle &&
            (filter_replay_slots_i[c][h] == VICTIM_COUNT_W'(VICTIM_SLOTS));
      end
    end
  end

  // idle pool
  always_comb begin
    pool_idle = (regs_replay_trace_base_i != '0) && (regs_replay_log_reserve_i != '0) &&
        !extent_replay_busy_i && !trace_replay_busy_i && filters_idle && !active_q;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      pool_idle = pool_idle && (ingress_replay_state_i[h].outstanding == '0);
    end
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      pool_idle = pool_idle && log_replay_state_i[c].idle;
    end
  end

  assign start_take   = regs_replay_command_i.replay_start && pool_idle;
  assign start_refuse = regs_replay_command_i.replay_start && !pool_idle;

  // The channels clear their done flags on the start pulse, so their state counts from the
  // cycle after it.
  assign settled      = active_q && !start_q;

  // first divergence, lowest channel
  always_comb begin
    done_all         = 1'b1;
    diverge_any      = 1'b0;
    divergence_first = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      done_all = done_all && replay_control_state_i[c].done;
      if (replay_control_state_i[c].diverge) begin
        diverge_any      = 1'b1;
        divergence_first = replay_control_state_i[c].divergence;
      end
    end
  end

  assign diverge_take = settled && diverge_any;
  assign done_take = settled && !diverge_any && done_all;
  assign abort_take = active_q && regs_replay_command_i.replay_abort && !diverge_take && !done_take;

  // replay state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q         <= 1'b0;
      start_q          <= 1'b0;
      done_pulse_q     <= 1'b0;
      diverged_pulse_q <= 1'b0;
    end else begin
      start_q          <= start_take;
      done_pulse_q     <= done_take;
      diverged_pulse_q <= diverge_take;
      if (start_take) active_q <= 1'b1;
      else if (diverge_take || done_take || abort_take) active_q <= 1'b0;
    end
  end

  // status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q     <= 1'b0;
      diverged_q <= 1'b0;
      refused_q  <= 1'b0;
    end else if (start_take) begin
      done_q     <= 1'b0;
      diverged_q <= 1'b0;
      refused_q  <= 1'b0;
    end else begin
      if (done_take) done_q <= 1'b1;
      if (diverge_take) diverged_q <= 1'b1;
      if (start_refuse) refused_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divergence_q <= '0;
    end else if (start_take) begin
      divergence_q <= '0;
    end else if (diverge_take) begin
      divergence_q <= divergence_first;
    end
  end

  // outputs
  assign replay_regs_status_o.active     = active_q;
  assign replay_regs_status_o.diverged   = diverged_q;
  assign replay_regs_status_o.done       = done_q;
  assign replay_regs_status_o.refused    = refused_q;
  assign replay_regs_divergence_o        = divergence_q;
  assign replay_regs_diverged_o          = diverged_pulse_q;
  assign replay_regs_done_o              = done_pulse_q;

  assign replay_channel_command_o.start  = start_q;
  assign replay_channel_command_o.active = active_q;
  assign replay_trace_active_o           = active_q;

endmodule
