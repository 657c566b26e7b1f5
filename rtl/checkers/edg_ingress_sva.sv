module edg_ingress_sva
  import edg_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned HOST_ID = 0,
    parameter bit COHERENT = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic                              pool_host_read_credit_o,
    input logic                              pool_host_write_credit_o,
    input logic                              pool_host_active_o,
    input logic           [    CREDIT_W-1:0] read_allowance,
    input logic           [    CREDIT_W-1:0] write_allowance,
    input extent_lookup_t                    ingress_extent_lookup_o,
    input logic                              drop_valid,
    input logic                              extent_ingress_stall_i,
    input logic                              extent_ingress_write_pending_i,
    input logic                              ingress_extent_idle_o,
    input queue_head_t    [NUM_CHANNELS-1:0] ingress_arbiter_head_o,
    input logic           [NUM_CHANNELS-1:0] arbiter_ingress_pop_i,
    input logic                              error_valid,
    input logic           [       TAG_W-1:0] error_tag,
    input logic                              response_ingress_error_pop_i,
    input tag_release_t                      response_ingress_release_i,
    input logic                              ingress_fatal_o,
    input fatal_e                            state_cause,
    input logic           [ OUTSTANDING_W:0] state_outstanding,
    input logic                              ingress_tracker_tags_short_o,

    // internal state
    input logic        [      CREDIT_W-1:0]                  held_read_q,
    input logic        [      CREDIT_W-1:0]                  held_write_q,
    input logic                                              read_credit_d,
    input logic                                              write_credit_d,
    input logic                                              read_use_i0,
    input logic                                              write_use_i0,
    input logic        [        CREDIT_W:0]                  read_sum,
    input logic        [        CREDIT_W:0]                  write_sum,
    input logic                                              accept_i1,
    input logic        [         TAG_W-1:0]                  accept_tag_i1,
    input logic                                              fatal_q,
    input logic                                              link_fall,
    input logic                                              restart_accept,
    input logic        [          TAGS-1:0]                  tag_busy_q,
    input logic        [   OUTSTANDING_W:0]                  outstanding_q,
    input logic                                              skid_valid_q,
    input logic                                              request_valid_i3_q,
    input logic        [EXTENT_INDEX_W-1:0]                  check_index_i3,
    input logic                                              enqueue_i4,
    input logic                                              drop_i4,
    input logic        [         TAG_W-1:0]                  decode_tag_i4,
    input logic        [  NUM_CHANNELS-1:0]                  queue_push,
    input header_t     [  NUM_CHANNELS-1:0]                  queue_header,
    input logic        [  NUM_CHANNELS-1:0]                  bank_write,
    input logic        [  NUM_CHANNELS-1:0][DATA_SLOT_W-1:0] bank_slot,
    input logic        [  NUM_CHANNELS-1:0]                  bank_read,
    input wdata_read_t [  NUM_CHANNELS-1:0]                  tracker_ingress_wdata_read_i,
    input logic        [  NUM_CHANNELS-1:0][   CREDIT_W-1:0] slots_used,
    input logic        [  NUM_CHANNELS-1:0][   CREDIT_W-1:0] queued_reads,
    input logic                                              error_full,

    // capture triggers
    input logic           [TIME_W-1:0] regs_ingress_time_i,
    input trace_arm_t                  trace_ingress_arm_i,
    input trace_trigger_t              ingress_trace_trigger_o,
    input logic                        armed_i3_q,
    input logic           [TIME_W-1:0] arrival_i3,

    // answers and the fatal walk
    input logic                             capture_enable_i0,
    input logic          [    OPCODE_W-1:0] port_opcode_i0,
    input logic                             request_valid_i1_q,
    input logic                             answer_i1,
    input logic                             answer_pass_i1,
    input logic                             answer_data_i1,
    input snoop_answer_t                    snoop_fields_i1,
    input logic          [NUM_CHANNELS-1:0] owner_write,
    input logic          [NUM_CHANNELS-1:0] bank_owner_read,
    input answer_t                          ingress_tracker_answer_o,
    input logic                             ingress_regs_request_o,
    input logic                             ingress_filter_fatal_walk_o,
    input logic                             pipeline_empty,
    input logic                             clearing_q,
    input walk_done_t    [NUM_CHANNELS-1:0] filter_ingress_walk_done_i,
    input logic                             response_ingress_snoop_held_i
);

  localparam int unsigned COUNT_W = $clog2(HEADER_DEPTH + 1);
  localparam int unsigned INDEX_W = $clog2(HEADER_DEPTH);
  localparam logic [OUTSTANDING_W:0] TAGS_SHORT_AT = 112;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // known after reset
  a_known :
  assert property (!$isunknown(
      {
        pool_host_read_credit_o,
        pool_host_write_credit_o,
        pool_host_active_o,
        ingress_extent_lookup_o.valid,
        drop_valid,
        ingress_extent_idle_o,
        error_valid,
        ingress_fatal_o,
        enqueue_i4,
        drop_i4,
        queue_push
      }
  ));

  // credits
  a_read_held_range :
  assert property (held_read_q <= CREDIT_W'(READ_SHARE));
  a_write_held_range :
  assert property (held_write_q <= CREDIT_W'(WRITE_SHARE));
  a_read_credit_allowance :
  assert property (read_credit_d |-> held_read_q < read_allowance);
  a_write_credit_allowance :
  assert property (write_credit_d |-> held_write_q < write_allowance);
  a_answer_no_credit :
  assert property (capture_enable_i0 && opcode_answer(
      port_opcode_i0
  ) |-> !read_use_i0 && !write_use_i0);
  a_read_use_held :
  assert property (read_use_i0 |-> held_read_q != '0);
  a_write_use_held :
  assert property (write_use_i0 |-> held_write_q != '0);
  a_read_share :
  assert property (read_sum <= (CREDIT_W + 1)'(READ_SHARE));
  a_write_share :
  assert property (write_sum <= (CREDIT_W + 1)'(WRITE_SHARE));
  a_credit_only_active :
  assert property ((pool_host_read_credit_o || pool_host_write_credit_o) |-> pool_host_active_o);

  // tags and outstanding requests, never taken by an answer
  a_answer_no_tag :
  assert property (request_valid_i1_q && answer_i1 |-> !accept_i1);
  a_answer_not_counted :
  assert property (ingress_regs_request_o |-> $past(accept_i1));
  a_accept_tag_free :
  assert property (accept_i1 |-> !tag_busy_q[accept_tag_i1]);
  a_release_tag_busy :
  assert property (response_ingress_release_i.valid |-> tag_busy_q[response_ingress_release_i.tag]);
  a_outstanding_limit :
  assert property (outstanding_q <= (OUTSTANDING_W + 1)'(MAX_OUTSTANDING));
  a_outstanding_tags :
  assert property (outstanding_q == (OUTSTANDING_W + 1)'(unsigned'($countones(tag_busy_q))));
  a_state_outstanding :
  assert property (state_outstanding == outstanding_q);
  a_tags_short :
  assert property (ingress_tracker_tags_short_o == $past(outstanding_q >= TAGS_SHORT_AT));

  // fatal isolation
  a_accept_not_fatal :
  assert property (accept_i1 |-> !fatal_q);
  a_fatal_inactive :
  assert property (fatal_q |-> !pool_host_active_o);
  a_fatal_cause_kept :
  assert property (fatal_q && !restart_accept |=> fatal_q && $stable(state_cause));
  a_link_fall_fatal :
  assert property (link_fall && !fatal_q |=> fatal_q);
  a_restart_clean :
  assert property (restart_accept |-> outstanding_q == '0);

  // only requests captured in a live port reach a queue
  logic [TAGS-1:0] in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      if (enqueue_i4 || drop_i4) in_flight_q[decode_tag_i4] <= 1'b0;
      if (accept_i1) in_flight_q[accept_tag_i1] <= 1'b1;
    end
  end

  a_enqueue_captured_live :
  assert property ((enqueue_i4 || drop_i4) |-> in_flight_q[decode_tag_i4]);
  a_accept_not_in_flight :
  assert property (accept_i1 |-> !in_flight_q[accept_tag_i1]);

  // A tag is owned from its enqueue or drop to its release, so the host never has two requests
  // with one tag past decode and every release answers one of them.
  logic [TAGS-1:0] owned_q;
  logic [NUM_CHANNELS-1:0] pop_owned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      if (response_ingress_release_i.valid) owned_q[response_ingress_release_i.tag] <= 1'b0;
      if (enqueue_i4 || drop_i4) owned_q[decode_tag_i4] <= 1'b1;
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_pop_owned
    assign pop_owned[c] = !arbiter_ingress_pop_i[c] ||
        owned_q[ingress_arbiter_head_o[c].header.tag];
  end

  a_enqueue_tag_unique :
  assert property ((enqueue_i4 || drop_i4) |-> !owned_q[decode_tag_i4] && tag_busy_q[decode_tag_i4]);
  a_release_owned :
  assert property (response_ingress_release_i.valid |-> owned_q[response_ingress_release_i.tag]);
  a_pop_owned :
  assert property (&pop_owned);
  a_error_pop_owned :
  assert property (response_ingress_error_pop_i |-> owned_q[error_tag]);

  // lookup handshake with the extent table
  a_no_lookup_in_stall :
  assert property (!(ingress_extent_lookup_o.valid && extent_ingress_stall_i));
  a_skid_no_overflow :
  assert property (!(extent_ingress_stall_i && skid_valid_q && accept_i1));
  a_idle_is_empty_skid :
  assert property (ingress_extent_idle_o == !skid_valid_q);
  a_pending_write_holds_credits :
  assert property (extent_ingress_write_pending_i && skid_valid_q |-> !read_credit_d && !write_credit_d);
  a_result_two_cycles :
  assert property (request_valid_i3_q == $past(ingress_extent_lookup_o.valid, 2));
  a_result_index :
  assert property (request_valid_i3_q |-> check_index_i3 == $past(
      ingress_extent_lookup_o.index, 2
  ));

  // The time base has counted up without a write for the last four cycles, so a difference
  // against an arrival timestamp is a number of cycles.
  logic [2:0] time_steps_q;
  logic       time_steady;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_steps_q <= '0;
    end else if (regs_ingress_time_i != $past(regs_ingress_time_i) + 1'b1) begin
      time_steps_q <= '0;
    end else if (time_steps_q != 3'd4) begin
      time_steps_q <= time_steps_q + 1'b1;
    end
  end

  assign time_steady = (time_steps_q == 3'd4);

  // While armed a request waits at most one cycle in the skid, so it is decoded two or three
  // cycles after I1. The trigger alignment and the arbiter's cut hold rely on this bound.
  a_armed_skid_one_cycle :
  assert property (trace_ingress_arm_i.armed && skid_valid_q |-> !extent_ingress_stall_i);
  a_armed_decode_delay :
  assert property (time_steady && request_valid_i3_q && armed_i3_q |->
      (regs_ingress_time_i - arrival_i3 == TIME_W'(2) ||
      regs_ingress_time_i - arrival_i3 == TIME_W'(3)));

  // a trigger leaves four cycles after I1, under an arm held since then
  a_trigger_in_step :
  assert property (time_steady && (ingress_trace_trigger_o.host || ingress_trace_trigger_o.range)
      |-> regs_ingress_time_i - ingress_trace_trigger_o.arrival == TIME_W'(4));
  a_trigger_armed :
  assert property ((ingress_trace_trigger_o.host || ingress_trace_trigger_o.range) |-> $past(
      trace_ingress_arm_i.armed, 1
  ) && $past(
      trace_ingress_arm_i.armed, 2
  ) && $past(
      trace_ingress_arm_i.armed, 3
  ) && $past(
      trace_ingress_arm_i.armed, 4
  ));

  // enqueue
  a_enqueue_or_drop :
  assert property (!(enqueue_i4 && drop_i4));
  a_push_one_channel :
  assert property ($onehot0(queue_push) && ((|queue_push) == enqueue_i4));
  a_drop_reported :
  assert property (drop_valid == drop_i4);

  // error queue
  a_error_push_room :
  assert property (drop_i4 |-> !error_full);
  a_error_pop_valid :
  assert property (response_ingress_error_pop_i |-> error_valid);

  // header queues and write-data slots, against shadow copies
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    logic [COUNT_W-1:0] entries_q;
    logic [COUNT_W-1:0] reads_q;
    logic [INDEX_W-1:0] write_index_q;
    logic [INDEX_W-1:0] read_index_q;
    logic [TAG_W-1:0] tags_q[HEADER_DEPTH];
    logic [POOL_LINE_W-1:0] lines_q[HEADER_DEPTH];
    logic [POOL_LINE_W-1:0] second_line;
    logic [DATA_SLOTS-1:0] slot_busy_q;
    logic pop;
    logic pop_read;
    logic push_read;

    assign pop       = arbiter_ingress_pop_i[c];
    assign pop_read  = pop && opcode_read_credit(ingress_arbiter_head_o[c].header.opcode);
    assign push_read = queue_push[c] && opcode_read_credit(queue_header[c].opcode);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entries_q     <= '0;
        reads_q       <= '0;
        write_index_q <= '0;
        read_index_q  <= '0;
        slot_busy_q   <= '0;
      end else begin
        entries_q <= entries_q + COUNT_W'(queue_push[c]) - COUNT_W'(pop);
        reads_q   <= reads_q + COUNT_W'(push_read) - COUNT_W'(pop_read);
        if (queue_push[c]) write_index_q <= write_index_q + 1'b1;
        if (pop) read_index_q <= read_index_q + 1'b1;
        if (bank_read[c]) slot_busy_q[tracker_ingress_wdata_read_i[c].slot] <= 1'b0;
        if (bank_write[c]) slot_busy_q[bank_slot[c]] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (queue_push[c]) begin
        tags_q[write_index_q]  <= queue_header[c].tag;
        lines_q[write_index_q] <= queue_header[c].line;
      end
    end

    // the entry behind the head, in storage or pushed now
    assign second_line = (entries_q > COUNT_W'(1'b1)) ? lines_q[read_index_q+1'b1] :
        queue_header[c].line;

    a_queue_no_overflow :
    assert property (!(queue_push[c] && !pop && (entries_q == COUNT_W'(HEADER_DEPTH))));
    a_queue_no_underflow :
    assert property (pop |-> ingress_arbiter_head_o[c].valid);
    a_head_valid :
    assert property (ingress_arbiter_head_o[c].valid == (entries_q != '0));
    a_head_more :
    assert property (ingress_arbiter_head_o[c].more ==
        ((entries_q > COUNT_W'(1'b1)) || ((entries_q == COUNT_W'(1'b1)) && queue_push[c])));
    a_head_order :
    assert property (ingress_arbiter_head_o[c].valid |->
        ingress_arbiter_head_o[c].header.tag == tags_q[read_index_q]);
    a_next_same_line :
    assert property (ingress_arbiter_head_o[c].more |-> ingress_arbiter_head_o[c].next_same_line ==
        (second_line == ingress_arbiter_head_o[c].header.line));
    a_read_share_held :
    assert property (reads_q <= COUNT_W'(READ_SHARE));
    a_queued_reads :
    assert property (queued_reads[c] == CREDIT_W'(reads_q));

    a_slot_write_free :
    assert property (bank_write[c] |-> !slot_busy_q[bank_slot[c]]);
    a_slot_list_no_underflow :
    assert property (bank_write[c] |-> !(&slot_busy_q));
    a_slot_read_busy :
    assert property (bank_read[c] |-> slot_busy_q[tracker_ingress_wdata_read_i[c].slot]);
    a_slots_used :
    assert property (slots_used[c] == CREDIT_W'(unsigned'($countones(slot_busy_q))));
    a_bank_read_host :
    assert property ((bank_read[c] || bank_owner_read[c]) ==
        (tracker_ingress_wdata_read_i[c].valid &&
        (tracker_ingress_wdata_read_i[c].host == HOST_ID_W'(HOST_ID))));
    a_bank_read_kind :
    assert property (!(bank_read[c] && bank_owner_read[c]));
    a_owner_write_answer :
    assert property (owner_write[c] |-> answer_pass_i1 && answer_data_i1 &&
        snoop_fields_i1.owner_slot_valid);
    // an owner slot is read from its flops a cycle after the request, which needs this
    a_owner_read_apart :
    assert property (owner_write[c] && bank_owner_read[c] |->
        snoop_fields_i1.owner_slot != tracker_ingress_wdata_read_i[c].slot[0]);
    a_slot_in_header :
    assert property (bank_write[c] |-> queue_header[c].slot == bank_slot[c]);
  end

  // answers reach the tracker the cycle after their checks, with the owner slot written
  a_answer_after_check :
  assert property (ingress_tracker_answer_o.valid == $past(answer_pass_i1));
  a_answer_channel :
  assert property (ingress_tracker_answer_o.valid |->
      32'(ingress_tracker_answer_o.channel) < NUM_CHANNELS);
  a_owner_write_once :
  assert property ($onehot0(owner_write));
  a_answer_data_written :
  assert property (ingress_tracker_answer_o.valid && ingress_tracker_answer_o.data && $past(
      snoop_fields_i1.owner_slot_valid
  ) |-> $past(
      |owner_write
  ));
  // the tracker sees an answer at the latest in the first cycle of the fatal flag
  a_answer_before_fatal :
  assert property (ingress_tracker_answer_o.valid |-> !$past(fatal_q));
  a_answer_kind :
  assert property (answer_pass_i1 |-> answer_data_i1 == snoop_fields_i1.expects_data);

  // one walk per fatal episode, after the pipeline and the queues have emptied
  logic walked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked_q <= 1'b0;
    end else if (restart_accept) begin
      walked_q <= 1'b0;
    end else if (ingress_filter_fatal_walk_o) begin
      walked_q <= 1'b1;
    end
  end

  a_walk_once :
  assert property (ingress_filter_fatal_walk_o |-> !walked_q);
  a_walk_fatal :
  assert property (ingress_filter_fatal_walk_o |-> fatal_q && $past(fatal_q));
  a_walk_empty :
  assert property (ingress_filter_fatal_walk_o |-> $past(pipeline_empty));

  // clearing lasts from the fatal cycle until the walk's last report and the last held snoop,
  // and holds off a restart
  a_clearing_fatal :
  assert property (clearing_q |-> fatal_q);
  a_restart_not_clearing :
  assert property (restart_accept |-> !clearing_q);

  logic [NUM_CHANNELS-1:0] walk_report;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_walk_report
    assign walk_report[c] = filter_ingress_walk_done_i[c].valid &&
        (filter_ingress_walk_done_i[c].reason == WALK_FATAL) &&
        (filter_ingress_walk_done_i[c].host == HOST_ID_W'(HOST_ID));
  end

  logic [NUM_CHANNELS-1:0] reported_q;
  logic                    released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reported_q <= '0;
    else if (!fatal_q) reported_q <= '0;
    else reported_q <= reported_q | walk_report;
  end

  assign released = (&(reported_q | walk_report)) && !response_ingress_snoop_held_i;

  a_clearing_ends_released :
  assert property ($fell(clearing_q) |-> $past(released));
  a_clearing_ends_at_release :
  assert property (clearing_q && released |=> !clearing_q);
  a_clearing_held_by_snoop :
  assert property (clearing_q && response_ingress_snoop_held_i |=> clearing_q);

  if (COHERENT) begin : g_coherent
    a_walk_before_restart :
    assert property (restart_accept |-> walked_q);
    a_clearing_from_fatal :
    assert property ($rose(fatal_q) |-> clearing_q);
  end else begin : g_plain
    // without the filter no answer passes, no owner slot is read and no walk is asked for
    a_plain_answers :
    assert property (!ingress_tracker_answer_o.valid && !answer_pass_i1 && !(|bank_owner_read));
    a_plain_walk :
    assert property (!ingress_filter_fatal_walk_o && !clearing_q);
  end

endmodule

bind edg_ingress edg_ingress_sva #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .HOST_ID     (HOST_ID),
    .COHERENT    (COHERENT)
) u_ingress_sva (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .pool_host_read_credit_o       (pool_host_read_credit_o),
    .pool_host_write_credit_o      (pool_host_write_credit_o),
    .pool_host_active_o            (pool_host_active_o),
    .read_allowance                (regs_ingress_config_i.read_credits),
    .write_allowance               (regs_ingress_config_i.write_credits),
    .ingress_extent_lookup_o       (ingress_extent_lookup_o),
    .drop_valid                    (ingress_extent_drop_o.valid),
    .extent_ingress_stall_i        (extent_ingress_stall_i),
    .extent_ingress_write_pending_i(extent_ingress_write_pending_i),
    .ingress_extent_idle_o         (ingress_extent_idle_o),
    .ingress_arbiter_head_o        (ingress_arbiter_head_o),
    .arbiter_ingress_pop_i         (arbiter_ingress_pop_i),
    .error_valid                   (ingress_response_error_o.valid),
    .error_tag                     (ingress_response_error_o.tag),
    .response_ingress_error_pop_i  (response_ingress_error_pop_i),
    .response_ingress_release_i    (response_ingress_release_i),
    .ingress_fatal_o               (ingress_fatal_o),
    .state_cause                   (ingress_regs_state_o.cause),
    .state_outstanding             (ingress_regs_state_o.outstanding),
    .ingress_tracker_tags_short_o  (ingress_tracker_tags_short_o),
    .held_read_q                   (held_read_q),
    .held_write_q                  (held_write_q),
    .read_credit_d                 (read_credit_d),
    .write_credit_d                (write_credit_d),
    .read_use_i0                   (read_use_i0),
    .write_use_i0                  (write_use_i0),
    .read_sum                      (read_sum),
    .write_sum                     (write_sum),
    .accept_i1                     (accept_i1),
    .accept_tag_i1                 (capture_i1_q.tag),
    .fatal_q                       (fatal_q),
    .link_fall                     (link_fall),
    .restart_accept                (restart_accept),
    .tag_busy_q                    (tag_busy_q),
    .outstanding_q                 (outstanding_q),
    .skid_valid_q                  (skid_valid_q),
    .request_valid_i3_q            (request_valid_i3_q),
    .check_index_i3                (request_i3_q.line[HOST_LINE_W-1-:EXTENT_INDEX_W]),
    .enqueue_i4                    (request_valid_i4_q && (decode_i4_q.error == ERR_NONE)),
    .drop_i4                       (drop_i4),
    .decode_tag_i4                 (decode_i4_q.header.tag),
    .queue_push                    (queue_push),
    .queue_header                  (queue_header),
    .bank_write                    (bank_write),
    .bank_slot                     (bank_slot),
    .bank_read                     (bank_read),
    .tracker_ingress_wdata_read_i  (tracker_ingress_wdata_read_i),
    .slots_used                    (slots_used),
    .queued_reads                  (queued_reads),
    .error_full                    (error_full),
    .regs_ingress_time_i           (regs_ingress_time_i),
    .trace_ingress_arm_i           (trace_ingress_arm_i),
    .ingress_trace_trigger_o       (ingress_trace_trigger_o),
    .armed_i3_q                    (armed_i3_q),
    .arrival_i3                    (request_i3_q.arrival),
    .capture_enable_i0             (capture_enable_i0),
    .port_opcode_i0                (host_pool_req_opcode_i),
    .request_valid_i1_q            (request_valid_i1_q),
    .answer_i1                     (answer_i1),
    .answer_pass_i1                (answer_pass_i1),
    .answer_data_i1                (answer_data_i1),
    .snoop_fields_i1               (snoop_fields_i1),
    .owner_write                   (owner_write),
    .bank_owner_read               (bank_owner_read),
    .ingress_tracker_answer_o      (ingress_tracker_answer_o),
    .ingress_regs_request_o        (ingress_regs_request_o),
    .ingress_filter_fatal_walk_o   (ingress_filter_fatal_walk_o),
    .pipeline_empty                (pipeline_empty),
    .clearing_q                    (clearing_q),
    .filter_ingress_walk_done_i    (filter_ingress_walk_done_i),
    .response_ingress_snoop_held_i (response_ingress_snoop_held_i)
);
