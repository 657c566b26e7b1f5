module edg_trace_logger_sva
  import edg_pkg::*;
#(
    parameter  int unsigned LOG_RECORDS   = 8192,
    parameter  int unsigned STAGE_DEPTH   = 4,
    localparam int unsigned RING_LINES    = LOG_RECORDS / RECORDS_PER_LINE,
    localparam int unsigned RING_W        = $clog2(RING_LINES),
    localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // ports
    input trace_channel_command_t                   trace_log_command_i,
    input trace_channel_state_t                     log_trace_state_o,
    input grant_t                                   arbiter_log_commit_i,
    input logic                                     log_arbiter_request_o,
    input logic                                     log_arbiter_hold_o,
    input logic                                     log_arbiter_urgent_o,
    input header_t                                  log_arbiter_header_o,
    input logic                                     arbiter_log_grant_i,
    input log_wdata_read_t                          tracker_log_wdata_read_i,
    input wdata_t                                   log_tracker_wdata_o,
    input log_rdata_t                               tracker_log_rdata_i,
    input logic                                     tracker_log_write_done_i,
    input logic                   [LOG_INDEX_W-1:0] tracker_log_write_index_i,
    input logic                   [            1:0] tracker_log_write_resp_i,
    input replay_command_t                          replay_log_command_i,
    input log_line_t                                log_replay_line_o,
    input logic                                     replay_log_pop_i,
    input trace_counters_t                          log_regs_counters_o,

    // packer
    input logic    [3:0] pack_count_q,
    input logic          pack_start_take,
    input logic          pack_commit_valid,
    input logic          pack_commit_drop,
    input logic          pack_gap_written,
    input logic          pack_tail_take,
    input logic          pack_stop_pending_q,
    input logic          pack_line_formed,
    input record_t       pack_commit_record,
    input logic          pack_commit_eviction,

    // ring
    input logic [RING_W-1:0] ring_write_index_q,
    input logic [RING_W-1:0] ring_read_index_q,
    input logic [  RING_W:0] ring_used_q,
    input logic [  RING_W:0] ring_unread_q,
    input logic              ring_fill,
    input logic              ring_line_write,
    input logic              ring_present_read,
    input logic              ring_spill_read,
    input logic              ring_spill_h1_q,
    input logic              ring_present_h1_q,
    input logic              ring_filled_at_read,
    input logic              ring_issue,
    input logic              ring_replay_q,
    input logic              capture_q,
    input logic              stopped_q,

    // staging and log commands
    input logic [  STAGE_COUNT_W-1:0]                      stage_count,
    input logic [  STAGE_COUNT_W-1:0]                      stage_ungranted_q,
    input logic [  STAGE_COUNT_W-1:0]                      stage_granted_q,
    input logic [         RING_W-1:0]                      stage_head_index,
    input logic [         DATA_W-1:0]                      stage_head_data,
    input logic [    POOL_LINE_W-1:0]                      spill_region_index_q,
    input logic [                1:0][TRACKER_COUNT_W-1:0] spill_writes_q,
    input logic [TRACKER_COUNT_W-1:0]                      spill_reads_q,
    input logic                                            spill_read_enable,
    input logic                                            spill_read_grant,
    input logic                                            spill_write_waits,

    // failed log beats
    input logic                   ring_fill_failed,
    input logic                   damage_valid_d1_q,
    input logic [POOL_LINE_W-1:0] damage_line_d1_q
);

  default clocking @(posedge clk);
  endclocking

  // a net of its own keeps lint from reading rst_n as a synchronous reset here
  logic in_reset;

  assign in_reset = !rst_n;

  default disable iff (in_reset);

  localparam logic [RING_W:0] RING_COUNT = (RING_W + 1)'(RING_LINES);
  localparam int unsigned INDEXES = 1 << LOG_INDEX_W;
  localparam int unsigned HALF_BIT = LOG_INDEX_W - 1;

  logic clear;
  logic stage_request;

  assign clear = trace_log_command_i.clear;
  assign stage_request = (stage_ungranted_q != '0);

  // known values out of reset
  a_known :
  assert property (!$isunknown(
      {
        log_trace_state_o,
        log_regs_counters_o,
        log_arbiter_request_o,
        log_arbiter_hold_o,
        log_arbiter_urgent_o,
        log_replay_line_o.valid
      }
  ));
  a_header_known :
  assert property (log_arbiter_request_o |-> !$isunknown(log_arbiter_header_o));

  // eviction records name no host and no tag, and carry the victim's kind
  a_eviction_record :
  assert property (
      pack_commit_valid && pack_commit_eviction
      |-> (pack_commit_record.opcode == RECORD_OPCODE_W'(OP_EVICT)) && (pack_commit_record.host == '0)
          && (pack_commit_record.tag == '0)
          && (pack_commit_record.cause == CAUSE_W'(arbiter_log_commit_i.header.lost)));
  a_host_record_opcode :
  assert property (
      pack_commit_valid && !pack_commit_eviction
      |-> (pack_commit_record.opcode != RECORD_OPCODE_W'(OP_EVICT)) && (pack_commit_record.cause == '0));

  // log requester handshake
  a_grant_requested :
  assert property (arbiter_log_grant_i |-> log_arbiter_request_o);
  a_header_spill :
  assert property (log_arbiter_request_o && stage_request |->
      log_arbiter_header_o.opcode == OP_WR &&
      {log_arbiter_header_o.slot, log_arbiter_header_o.tag} == LOG_INDEX_W'(spill_region_index_q));
  a_header_read :
  assert property (log_arbiter_request_o && !stage_request |->
      log_arbiter_header_o.opcode == OP_RD && spill_read_enable && !ring_used_q[RING_W]);
  a_header_fields_zero :
  assert property (log_arbiter_header_o.arrival == '0 && log_arbiter_header_o.epoch == 1'b0);

  // write data asked in grant order, one cycle like a data bank
  a_wdata_staged :
  assert property (tracker_log_wdata_read_i.valid |-> stage_granted_q != '0);
  a_wdata_index :
  assert property (tracker_log_wdata_read_i.valid |->
      tracker_log_wdata_read_i.index[RING_W-1:0] == stage_head_index &&
      tracker_log_wdata_read_i.index ==
      LOG_INDEX_W'(spill_region_index_q - POOL_LINE_W'(stage_granted_q)));
  a_wdata_data :
  assert property (tracker_log_wdata_read_i.valid |=> log_tracker_wdata_o.data == $past(
      stage_head_data
  ) && log_tracker_wdata_o.mask == '1 && !log_tracker_wdata_o.poison);

  // completions match commands in flight
  a_write_done_open :
  assert property (tracker_log_write_done_i |->
      spill_writes_q[tracker_log_write_index_i[HALF_BIT]] != '0);
  a_rdata_open :
  assert property (tracker_log_rdata_i.valid |-> spill_reads_q != '0);

  // staging buffer
  a_stage_no_overflow :
  assert property (ring_spill_h1_q |-> stage_count < STAGE_COUNT_W'(STAGE_DEPTH));
  a_stage_count :
  assert property (STAGE_COUNT_W'(stage_ungranted_q + stage_granted_q) == stage_count);
  a_stage_bound :
  assert property (stage_count <= STAGE_COUNT_W'(STAGE_DEPTH));
  // staged lines are consecutive ring lines, so the next to grant sits behind the granted ones
  a_stage_order :
  assert property (stage_count != '0 |->
      RING_W'(stage_head_index + RING_W'(stage_granted_q)) == RING_W'(spill_region_index_q));

  // one ring port
  a_port_one_user :
  assert property ($onehot0({ring_fill, ring_line_write, ring_present_read, ring_spill_read}));
  a_ring_bound :
  assert property (ring_used_q <= RING_COUNT);
  a_line_write_room :
  assert property (ring_line_write |-> !ring_used_q[RING_W]);
  a_spill_read_unread :
  assert property (ring_spill_read |-> ring_unread_q != '0);
  a_capture_pointers :
  assert property (capture_q |-> ring_unread_q <= ring_used_q &&
      RING_W'(ring_write_index_q - ring_read_index_q) == RING_W'(ring_unread_q));
  a_issue_room :
  assert property (ring_issue |-> !ring_used_q[RING_W] && !ring_line_write);
  a_present_filled :
  assert property (ring_present_read |-> ring_filled_at_read && !ring_present_h1_q);
  a_fill_in_replay :
  assert property (ring_fill |-> ring_replay_q);
  a_line_in_replay :
  assert property (log_replay_line_o.valid |-> ring_replay_q);
  a_pop_presented :
  assert property (replay_log_pop_i |-> log_replay_line_o.valid);
  a_used_one_step :
  assert property (!(ring_spill_h1_q && replay_log_pop_i && log_replay_line_o.valid));

  // packer
  a_pack_count :
  assert property (pack_count_q <= 4'd4);
  a_start_taken :
  assert property (trace_log_command_i.start |-> pack_start_take);
  a_lossless_no_drop :
  assert property (pack_commit_drop |-> trace_log_command_i.best_effort);
  a_commit_while_capturing :
  assert property (arbiter_log_commit_i.valid && arbiter_log_commit_i.logged |->
      trace_log_command_i.capturing || trace_log_command_i.stop);
  a_no_commit_at_clear :
  assert property (clear |-> !(arbiter_log_commit_i.valid && arbiter_log_commit_i.logged));
  a_no_commit_after_stop :
  assert property (pack_stop_pending_q |-> !pack_commit_valid);
  a_stop_then_no_stop :
  assert property (pack_stop_pending_q |-> !trace_log_command_i.stop);

  // an arm or a replay start finds the channel flushed and idle
  a_clear_idle :
  assert property (clear || replay_log_command_i.start |->
      stage_count == '0 && spill_writes_q == '0 && !ring_spill_h1_q);
  a_replay_start_idle :
  assert property (replay_log_command_i.start |-> spill_reads_q == '0);

  // lossless hold four lines short of a full ring, in capture and flush
  a_hold_level :
  assert property (log_arbiter_hold_o == (!trace_log_command_i.best_effort &&
      (trace_log_command_i.capturing || (stopped_q && !log_trace_state_o.flushed)) &&
      ring_used_q >= RING_COUNT - 4));

  // state
  a_hold_lossless :
  assert property (log_arbiter_hold_o |-> !trace_log_command_i.best_effort && log_arbiter_urgent_o);
  a_flushed_held :
  assert property (log_trace_state_o.flushed && !clear |=> log_trace_state_o.flushed);
  a_region_full_held :
  assert property (log_trace_state_o.region_full && !clear && !replay_log_command_i.start |=>
      log_trace_state_o.region_full);
  a_flushed_empty :
  assert property ($rose(
      log_trace_state_o.flushed
  ) |-> ring_used_q == '0 && spill_writes_q == '0 && stage_count == '0);
  a_counters_monotonic :
  assert property (!clear |=> log_regs_counters_o.records >= $past(
      log_regs_counters_o.records
  ) && log_regs_counters_o.dropped >= $past(
      log_regs_counters_o.dropped
  ) && log_regs_counters_o.spilled >= $past(
      log_regs_counters_o.spilled
  ));

  // Spill writes in flight carry distinct indexes, and a B names the region line of its write.
  // The checker keeps the line of every write in flight by its index.
  logic                   write_open_q[INDEXES];
  logic [POOL_LINE_W-1:0] write_line_q[INDEXES];
  logic [LOG_INDEX_W-1:0] grant_index;
  logic                   spill_grant;

  assign spill_grant = arbiter_log_grant_i && stage_request;
  assign grant_index = LOG_INDEX_W'(spill_region_index_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < INDEXES; i++) write_open_q[i] <= 1'b0;
    end else begin
      if (tracker_log_write_done_i) write_open_q[tracker_log_write_index_i] <= 1'b0;
      if (spill_grant) write_open_q[grant_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (spill_grant) write_line_q[grant_index] <= spill_region_index_q;
  end

  a_write_index_free :
  assert property (spill_grant |-> !write_open_q[grant_index]);
  a_write_index_open :
  assert property (tracker_log_write_done_i |-> write_open_q[tracker_log_write_index_i]);
  a_write_not_waiting :
  assert property (spill_grant |-> !spill_write_waits);
  a_write_waits :
  assert property (spill_write_waits == ((spill_region_index_q[HALF_BIT-1:0] == '0) &&
      (spill_writes_q[spill_region_index_q[HALF_BIT]] != '0)));
  // the line of the answered write, taken out of the array before the past value of it is used
  logic [POOL_LINE_W-1:0] done_write_line;
  assign done_write_line = write_line_q[tracker_log_write_index_i];

  a_damage_line :
  assert property (tracker_log_write_done_i && tracker_log_write_resp_i[1] |=>
      damage_valid_d1_q && damage_line_d1_q == $past(
      done_write_line
  ));

  // the damage is the lowest failed region line since the last start, and only a start clears it
  a_damage_start :
  assert property (trace_log_command_i.start |=> !log_regs_counters_o.damage.valid);
  a_damage_kept :
  assert property (log_regs_counters_o.damage.valid && !trace_log_command_i.start |=>
      log_regs_counters_o.damage.valid &&
      log_regs_counters_o.damage.line <= $past(
      log_regs_counters_o.damage.line
  ));
  a_damage_lowered :
  assert property (damage_valid_d1_q && !trace_log_command_i.start |=>
      log_regs_counters_o.damage.valid &&
      log_regs_counters_o.damage.line <= $past(
      damage_line_d1_q
  ));
  a_damage_from_write :
  assert property ($rose(
      log_regs_counters_o.damage.valid
  ) || $changed(
      log_regs_counters_o.damage.line
  ) && log_regs_counters_o.damage.valid |-> $past(
      damage_valid_d1_q
  ) && log_regs_counters_o.damage.line == $past(
      damage_line_d1_q
  ));
  a_damage_state :
  assert property (log_trace_state_o.damaged == log_regs_counters_o.damage.valid);
  a_damage_before_flushed :
  assert property (log_trace_state_o.flushed |-> !damage_valid_d1_q);

  // A ring line filled by a log read is marked when the read failed or read the damaged line.
  // The mark is judged here from the response and the region line of each read. Lines are shown
  // with their marks up to the first marked one, and a line shown marked after it is marked.
  logic [RING_LINES-1:0] read_damaged_q;
  logic [RING_LINES-1:0] mark_q;
  logic [    RING_W-1:0] present_index_q;
  logic [    RING_W-1:0] fill_index;
  logic                  fill_mark;
  logic                  marked_shown_q;

  assign fill_index = tracker_log_rdata_i.index[RING_W-1:0];
  assign fill_mark = tracker_log_rdata_i.resp[1] || tracker_log_rdata_i.poison ||
      read_damaged_q[fill_index];

  always_ff @(posedge clk) begin
    if (spill_read_grant) begin
      read_damaged_q[ring_write_index_q] <= log_regs_counters_o.damage.valid &&
          (spill_region_index_q == log_regs_counters_o.damage.line);
    end
    if (ring_fill) mark_q[fill_index] <= fill_mark;
    if (ring_present_read) present_index_q <= ring_read_index_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_shown_q <= 1'b0;
    end else if (clear || replay_log_command_i.start) begin
      marked_shown_q <= 1'b0;
    end else if (log_replay_line_o.valid && log_replay_line_o.failed) begin
      marked_shown_q <= 1'b1;
    end
  end

  a_fill_mark :
  assert property (ring_fill |-> ring_fill_failed == fill_mark);
  a_line_mark_first :
  assert property (log_replay_line_o.valid && !marked_shown_q |->
      log_replay_line_o.failed == mark_q[present_index_q]);
  a_line_mark_real :
  assert property (log_replay_line_o.valid && log_replay_line_o.failed |-> mark_q[present_index_q]);
  c_marked_after_marked :
  cover property (log_replay_line_o.valid && log_replay_line_o.failed && marked_shown_q && !$past(
      log_replay_line_o.valid
  ));
  a_no_fill_in_capture :
  assert property (ring_line_write |-> !ring_fill);

  // coverage
  c_failed_read :
  cover property (ring_fill && (tracker_log_rdata_i.resp[1] || tracker_log_rdata_i.poison));
  c_poisoned_read :
  cover property (ring_fill && tracker_log_rdata_i.resp == AXI_RESP_OKAY &&
      tracker_log_rdata_i.poison);
  c_damaged_read :
  cover property (ring_fill && ring_fill_failed && !tracker_log_rdata_i.resp[1] &&
      !tracker_log_rdata_i.poison);
  c_damage_lowered :
  cover property (damage_valid_d1_q && log_regs_counters_o.damage.valid &&
      damage_line_d1_q < log_regs_counters_o.damage.line);
  c_write_waits :
  cover property (spill_write_waits && stage_request);
  c_drop :
  cover property (pack_commit_drop);
  c_gap_and_commit :
  cover property (pack_gap_written && pack_commit_valid && !pack_commit_drop);
  c_stop_waits :
  cover property (pack_stop_pending_q);
  c_commit_with_stop :
  cover property (pack_commit_valid && trace_log_command_i.stop && pack_tail_take);
  c_clear_with_start :
  cover property (clear && trace_log_command_i.start);
  c_line_write_over_spill :
  cover property (ring_line_write && ring_unread_q != '0 && !ring_spill_read);
  c_fill_over_present :
  cover property (ring_fill && ring_filled_at_read && !log_replay_line_o.valid && !ring_present_h1_q);
  c_ring_full :
  cover property (ring_used_q == RING_COUNT);
  c_stage_full :
  cover property (stage_count == STAGE_COUNT_W'(STAGE_DEPTH));
  c_hold :
  cover property (log_arbiter_hold_o);
  c_region_full :
  cover property (log_trace_state_o.region_full);
  c_limit :
  cover property (log_trace_state_o.limit);
  c_line_formed_back_to_back :
  cover property (pack_line_formed ##1 pack_line_formed);

endmodule

bind edg_trace_logger edg_trace_logger_sva #(
    .LOG_RECORDS(LOG_RECORDS)
) u_trace_logger_sva (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .trace_log_command_i      (trace_log_command_i),
    .log_trace_state_o        (log_trace_state_o),
    .arbiter_log_commit_i     (arbiter_log_commit_i),
    .log_arbiter_request_o    (log_arbiter_request_o),
    .log_arbiter_hold_o       (log_arbiter_hold_o),
    .log_arbiter_urgent_o     (log_arbiter_urgent_o),
    .log_arbiter_header_o     (log_arbiter_header_o),
    .arbiter_log_grant_i      (arbiter_log_grant_i),
    .tracker_log_wdata_read_i (tracker_log_wdata_read_i),
    .log_tracker_wdata_o      (log_tracker_wdata_o),
    .tracker_log_rdata_i      (tracker_log_rdata_i),
    .tracker_log_write_done_i (tracker_log_write_done_i),
    .tracker_log_write_index_i(tracker_log_write_index_i),
    .tracker_log_write_resp_i (tracker_log_write_resp_i),
    .replay_log_command_i     (replay_log_command_i),
    .log_replay_line_o        (log_replay_line_o),
    .replay_log_pop_i         (replay_log_pop_i),
    .log_regs_counters_o      (log_regs_counters_o),
    .pack_count_q             (u_pack.count_q),
    .pack_start_take          (u_pack.lead_take && trace_log_command_i.start),
    .pack_commit_valid        (u_pack.commit_valid),
    .pack_commit_drop         (u_pack.commit_drop),
    .pack_gap_written         (u_pack.gap_written),
    .pack_tail_take           (u_pack.tail_take),
    .pack_stop_pending_q      (u_pack.stop_pending_q),
    .pack_line_formed         (u_pack.line_formed),
    .pack_commit_record       (u_pack.commit_record),
    .pack_commit_eviction     (u_pack.commit_eviction),
    .ring_write_index_q       (u_ring.write_index_q),
    .ring_read_index_q        (u_ring.read_index_q),
    .ring_used_q              (u_ring.used_q),
    .ring_unread_q            (u_ring.unread_q),
    .ring_fill                (u_ring.fill),
    .ring_line_write          (u_ring.line_write),
    .ring_present_read        (u_ring.present_read),
    .ring_spill_read          (u_ring.spill_read),
    .ring_spill_h1_q          (u_ring.spill_h1_q),
    .ring_present_h1_q        (u_ring.present_h1_q),
    .ring_filled_at_read      (u_ring.filled_q[u_ring.read_index_q]),
    .ring_issue               (u_ring.spill_ring_issue_i),
    .ring_replay_q            (u_ring.log_ring_replay_i),
    .capture_q                (capture_q),
    .stopped_q                (stopped_q),
    .stage_count              (u_spill.stage_count),
    .stage_ungranted_q        (u_spill.stage_ungranted_q),
    .stage_granted_q          (u_spill.stage_granted_q),
    .stage_head_index         (u_spill.stage_head_index),
    .stage_head_data          (u_spill.stage_head_data),
    .spill_region_index_q     (u_spill.region_index_q),
    .spill_writes_q           (u_spill.writes_q),
    .spill_reads_q            (u_spill.reads_q),
    .spill_read_enable        (u_spill.log_spill_read_enable_i),
    .spill_read_grant         (u_spill.read_grant),
    .spill_write_waits        (u_spill.write_waits_q),
    .ring_fill_failed         (u_ring.fill_failed),
    .damage_valid_d1_q        (u_spill.damage_valid_d1_q),
    .damage_line_d1_q         (u_spill.damage_line_d1_q)
);
