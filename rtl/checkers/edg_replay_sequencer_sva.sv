module edg_replay_sequencer_sva
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned CHANNEL   = 0
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input replay_command_t                              replay_sequencer_command_i,
    input logic                  [       TIMEOUT_W-1:0] regs_replay_timeout_i,
    input replay_channel_state_t                        replay_control_state_o,
    input log_line_t                                    log_replay_line_i,
    input logic                                         replay_log_pop_o,
    input logic                                         replay_log_done_o,
    input queue_head_t           [       NUM_HOSTS-1:0] ingress_replay_head_i,
    input logic                  [       NUM_HOSTS-1:0] ingress_replay_fatal_i,
    input logic                  [       NUM_HOSTS-1:0] ingress_replay_active_i,
    input logic                                         replay_arbiter_active_o,
    input logic                                         replay_arbiter_valid_o,
    input logic                  [       HOST_ID_W-1:0] replay_arbiter_host_o,
    input opcode_e                                      replay_arbiter_opcode_o,
    input logic                  [     POOL_LINE_W-1:0] replay_arbiter_line_o,
    input logic                                         replay_arbiter_lost_o,
    input logic                                         arbiter_replay_grant_i,
    input victim_offer_t                                filter_replay_evict_i,
    input walk_done_t                                   filter_replay_walk_done_i,
    input logic                                         run,
    input logic                                         step,
    input logic                                         walk_wait_q,
    input logic                                         eviction_granted_q,
    input logic                  [         CAUSE_W-1:0] present_cause,
    input logic                                         done_q,
    input logic                                         diverged_q,
    input logic                                         present_valid_q,
    input logic                                         next_valid_q,
    input logic                                         present_commit,
    input logic                                         present_failed,
    input logic                                         line_free,
    input logic                                         unpack_failed_q,
    input logic                  [     POOL_LINE_W-1:0] unpack_line_count_q,
    input logic                  [     POOL_LINE_W-1:0] unpack_first_line_q,
    input logic                                         unpack_valid,
    input logic                                         unpack_take,
    input logic                  [         COUNT_W-1:0] remaining_q,
    input logic                  [       TIMEOUT_W-1:0] wait_q,
    input logic                  [RECORDS_PER_LINE-1:0] pending_q,
    input record_kind_e          [RECORDS_PER_LINE-1:0] kind_q
);

  default clocking @(posedge clk);
  endclocking

  // a net of its own keeps lint from reading rst_n as a synchronous reset here
  logic in_reset;

  assign in_reset = !rst_n;

  default disable iff (in_reset);

  logic        start;
  logic        active;
  logic        done;
  logic        diverge;
  divergence_t divergence;

  assign start      = replay_sequencer_command_i.start;
  assign active     = replay_sequencer_command_i.active;
  assign done       = replay_control_state_o.done;
  assign diverge    = replay_control_state_o.diverge;
  assign divergence = replay_control_state_o.divergence;

  // compare of the presented record with the named host's head, kept apart from the design
  logic named_valid;
  logic named_differs;
  logic named_down;

  always_comb begin
    named_valid   = 1'b0;
    named_differs = 1'b0;
    named_down    = 1'b1;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (replay_arbiter_host_o == HOST_ID_W'(h)) begin
        named_valid = ingress_replay_head_i[h].valid;
        named_differs = (ingress_replay_head_i[h].header.opcode != replay_arbiter_opcode_o) ||
            (ingress_replay_head_i[h].header.line != replay_arbiter_line_o);
        named_down = ingress_replay_fatal_i[h] || !ingress_replay_active_i[h];
      end
    end
  end

  // an eviction record is compared with the oldest victim, except in the cycle after an
  // eviction grant, when the offer still shows the granted victim
  logic eviction;
  logic victim_differs;

  assign eviction       = (replay_arbiter_opcode_o == OP_EVICT);
  assign victim_differs = (filter_replay_evict_i.line != replay_arbiter_line_o) ||
      (CAUSE_W'(filter_replay_evict_i.lost) != present_cause);

  logic waiting;
  logic judged;
  logic mismatch_seen;

  assign waiting       = replay_arbiter_valid_o && !arbiter_replay_grant_i;
  assign judged        = waiting && !(eviction && eviction_granted_q);
  assign mismatch_seen = judged && (eviction ? (filter_replay_evict_i.valid && victim_differs)
                                             : (named_valid && named_differs));

  // known after reset
  a_known :
  assert property (!$isunknown(
      {
        replay_arbiter_active_o,
        replay_arbiter_valid_o,
        replay_log_pop_o,
        replay_log_done_o,
        done,
        diverge
      }
  ));
  a_known_record :
  assert property (replay_arbiter_valid_o |-> !$isunknown(
      {replay_arbiter_host_o, replay_arbiter_opcode_o, replay_arbiter_line_o}
  ));
  a_known_divergence :
  assert property (diverge |-> !$isunknown(divergence));

  // log lines
  a_pop_valid :
  assert property (replay_log_pop_o |-> log_replay_line_i.valid);
  a_pop_running :
  assert property (replay_log_pop_o |-> run);
  a_unpack_refill :
  assert property (run && (pending_q == '0) && log_replay_line_i.valid |-> replay_log_pop_o);

  for (genvar r = 0; r < RECORDS_PER_LINE; r++) begin : g_slot
    a_pending_kept :
    assert property (pending_q[r] && !unpack_failed_q |->
        (kind_q[r] != RECORD_PAD) && (kind_q[r] != RECORD_START));
  end

  // a marked line is loaded whole, after every record of the line before it, as one error record
  a_marked_in_order :
  assert property (replay_log_pop_o && log_replay_line_i.failed |-> line_free);
  a_marked_alone :
  assert property (unpack_failed_q |-> pending_q == RECORDS_PER_LINE'(1) || pending_q == '0);
  a_marked_line_number :
  assert property (replay_log_pop_o && log_replay_line_i.failed |=>
      unpack_failed_q && pending_q == RECORDS_PER_LINE'(1) &&
      unpack_first_line_q == $past(
      unpack_line_count_q
  ));
  a_marked_not_presented :
  assert property (present_failed |-> !replay_arbiter_valid_o && !arbiter_replay_grant_i);

  // presented record and the one behind it
  a_queue_order :
  assert property (next_valid_q |-> present_valid_q);
  // records held change only by a take from the unpack stage and a grant of a commit record
  logic [1:0] held;
  logic       held_kept;

  assign held      = 2'(present_valid_q) + 2'(next_valid_q);
  assign held_kept = replay_sequencer_command_i.active && !replay_sequencer_command_i.start;

  a_records_kept :
  assert property (held_kept && $past(held_kept) |->
      held == $past(held) + 2'($past(unpack_take)) - 2'($past(arbiter_replay_grant_i && present_commit)));
  a_record_stable :
  assert property (waiting |=> !replay_arbiter_valid_o || $stable(
      {replay_arbiter_host_o, replay_arbiter_opcode_o, replay_arbiter_line_o}
  ));
  a_next_after_grant :
  assert property (arbiter_replay_grant_i && next_valid_q && run |=> present_valid_q);

  // gate and grants
  a_gate_follows_active :
  assert property (replay_arbiter_active_o == (active && !done));
  a_valid_in_gate :
  assert property (replay_arbiter_valid_o |-> replay_arbiter_active_o);
  a_grant_of_record :
  assert property (arbiter_replay_grant_i |-> present_commit && $past(replay_arbiter_valid_o));
  a_grant_half_rate :
  assert property (arbiter_replay_grant_i |=> !arbiter_replay_grant_i);
  a_grant_counted :
  assert property (arbiter_replay_grant_i && run |-> remaining_q != '0);
  a_wait_counted :
  assert property (replay_arbiter_valid_o |-> wait_q != '0);

  // done
  a_done_holds :
  assert property (done && !start |=> done || start);
  a_done_log :
  assert property (replay_log_done_o == done);
  a_done_no_record :
  assert property (done |-> !replay_arbiter_valid_o && !replay_log_pop_o);
  a_done_or_diverged :
  assert property (!(done_q && diverged_q));

  // divergence
  a_diverge_pulse :
  assert property (diverge |=> !diverge);
  a_diverge_once :
  assert property (diverge |=> !diverge until start);
  a_diverge_active :
  assert property (diverge |-> active && !done);
  a_diverge_stops_gate :
  assert property (diverge |-> !replay_arbiter_valid_o);
  a_divergence_fixed :
  assert property (diverge |-> (divergence.kind == RECORD_DIVERGE) &&
      (divergence.channel == CHANNEL_ID_W'(CHANNEL)) && (divergence.reserved_low == '0) &&
      (divergence.reserved_high == '0));
  a_divergence_unobserved :
  assert property (diverge && !divergence.observed_valid |->
      (divergence.observed_opcode == '0) && (divergence.observed_line == '0));
  a_divergence_log_error :
  assert property (diverge && (divergence.cause == DIVERGE_LOG_ERROR) |-> (divergence.host == '0) &&
      (divergence.expected_opcode == '0) && (divergence.seq == '0) && !divergence.observed_valid);
  a_log_error_real :
  assert property (diverge && (divergence.cause == DIVERGE_LOG_ERROR) |-> $past(
      step && present_failed, 2
  ));
  a_log_error_raised :
  assert property (step && present_failed && !diverged_q |-> ##[1:2] (diverge || !active));
  a_no_done_at_marked :
  assert property (present_failed && !done_q |=> !done_q);
  c_log_error :
  cover property (diverge && (divergence.cause == DIVERGE_LOG_ERROR));
  c_done_before_marked :
  cover property (done && unpack_failed_q);
  a_divergence_gap :
  assert property (diverge && (divergence.cause == DIVERGE_GAP) |-> (divergence.host == '0) &&
      (divergence.expected_opcode == '0) && (divergence.expected_line == '0) &&
      !divergence.observed_valid);
  a_mismatch_raised :
  assert property (mismatch_seen && !diverged_q |-> ##[1:2] (diverge || !active));
  a_mismatch_real :
  assert property (diverge && (divergence.cause == DIVERGE_MISMATCH) |-> $past(mismatch_seen, 2));
  a_host_raised :
  assert property (judged && !eviction && named_down && !diverged_q |-> ##[1:2] (diverge || !active));
  a_host_not_eviction :
  assert property (diverge && (divergence.cause == DIVERGE_HOST) |-> divergence.expected_opcode !=
      RECORD_OPCODE_W'(OP_EVICT));
  a_eviction_observed :
  assert property (diverge && (divergence.expected_opcode == RECORD_OPCODE_W'(OP_EVICT)) &&
      divergence.observed_valid |-> (divergence.observed_opcode == RECORD_OPCODE_W'(OP_EVICT)) &&
      (divergence.host == '0));

  // the replay start walk holds back every record and every outcome but a length of 0
  a_walk_wait_from_start :
  assert property (start |=> walk_wait_q);
  a_walk_wait_ends :
  assert property (walk_wait_q && !start && filter_replay_walk_done_i.valid &&
      (filter_replay_walk_done_i.reason == WALK_REPLAY) |=> !walk_wait_q);
  a_walk_wait_held :
  assert property (walk_wait_q && !start && !(filter_replay_walk_done_i.valid &&
      (filter_replay_walk_done_i.reason == WALK_REPLAY)) |=> walk_wait_q);
  a_lost_of_record :
  assert property (replay_arbiter_valid_o |-> replay_arbiter_lost_o == present_cause[0]);
  a_no_record_in_walk :
  assert property (walk_wait_q |-> !replay_arbiter_valid_o && !arbiter_replay_grant_i && !diverge);
  c_eviction_granted :
  cover property (arbiter_replay_grant_i && eviction);
  a_timeout_real :
  assert property (diverge && (divergence.cause == DIVERGE_TIMEOUT) |-> $past(
      waiting && (regs_replay_timeout_i != '0) && (wait_q >= regs_replay_timeout_i), 2
  ));

endmodule

bind edg_replay_sequencer edg_replay_sequencer_sva #(
    .NUM_HOSTS(NUM_HOSTS),
    .CHANNEL  (CHANNEL)
) u_replay_sequencer_sva (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .replay_sequencer_command_i(replay_sequencer_command_i),
    .regs_replay_timeout_i     (regs_replay_timeout_i),
    .replay_control_state_o    (replay_control_state_o),
    .log_replay_line_i         (log_replay_line_i),
    .replay_log_pop_o          (replay_log_pop_o),
    .replay_log_done_o         (replay_log_done_o),
    .ingress_replay_head_i     (ingress_replay_head_i),
    .ingress_replay_fatal_i    (ingress_replay_fatal_i),
    .ingress_replay_active_i   (ingress_replay_active_i),
    .replay_arbiter_active_o   (replay_arbiter_active_o),
    .replay_arbiter_valid_o    (replay_arbiter_valid_o),
    .replay_arbiter_host_o     (replay_arbiter_host_o),
    .replay_arbiter_opcode_o   (replay_arbiter_opcode_o),
    .replay_arbiter_line_o     (replay_arbiter_line_o),
    .replay_arbiter_lost_o     (replay_arbiter_lost_o),
    .arbiter_replay_grant_i    (arbiter_replay_grant_i),
    .filter_replay_evict_i     (filter_replay_evict_i),
    .filter_replay_walk_done_i (filter_replay_walk_done_i),
    .run                       (run),
    .step                      (step),
    .walk_wait_q               (walk_wait_q),
    .eviction_granted_q        (eviction_granted_q),
    .present_cause             (present_q.cause),
    .done_q                    (done_q),
    .diverged_q                (diverged_q),
    .present_valid_q           (present_valid_q),
    .next_valid_q              (next_valid_q),
    .present_commit            (present_commit),
    .present_failed            (present_failed),
    .line_free                 (u_unpack.line_free),
    .unpack_failed_q           (u_unpack.failed_q),
    .unpack_line_count_q       (u_unpack.line_count_q),
    .unpack_first_line_q       (u_unpack.line_q[0]),
    .unpack_valid              (unpack_valid),
    .unpack_take               (unpack_take),
    .remaining_q               (remaining_q),
    .wait_q                    (wait_q),
    .pending_q                 (u_unpack.pending_q),
    .kind_q                    (u_unpack.kind_q)
);
