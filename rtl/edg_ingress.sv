module edg_ingress
  import edg_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned HOST_ID = 0,
    parameter int unsigned TRACKERS = 192,
    parameter bit COHERENT = 1'b1,
    localparam int unsigned CHANNEL_BITS = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 0
) (
    input logic clk,
    input logic rst_n,

    // host port
    input  logic                   host_pool_req_valid_i,
    input  logic [   OPCODE_W-1:0] host_pool_req_opcode_i,
    input  logic [      TAG_W-1:0] host_pool_req_tag_i,
    input  logic [HOST_LINE_W-1:0] host_pool_req_line_i,
    input  logic [     MASK_W-1:0] host_pool_req_mask_i,
    input  logic [     DATA_W-1:0] host_pool_req_data_i,
    input  logic                   host_pool_req_poison_i,
    input  logic [ SNOOP_ID_W-1:0] host_pool_req_snoop_id_i,
    output logic                   pool_host_read_credit_o,
    output logic                   pool_host_write_credit_o,
    input  logic                   host_pool_link_up_i,
    output logic                   pool_host_active_o,

    // configuration and time base
    // verilator lint_off UNUSEDSIGNAL
    // only the credit allowances of the host configuration apply to the ingress
    input host_config_t                     regs_ingress_config_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [POOL_EXTENT_W-1:0] regs_ingress_trace_base_i,
    input logic                             regs_ingress_restart_i,
    input logic         [       TIME_W-1:0] regs_ingress_time_i,
    input logic         [    TIMEOUT_W-1:0] regs_ingress_snoop_timeout_i,

    // extent table
    output extent_lookup_t ingress_extent_lookup_o,
    input  extent_result_t extent_ingress_result_i,
    output epoch_event_t   ingress_extent_drop_o,
    input  logic           extent_ingress_write_pending_i,
    input  logic           extent_ingress_stall_i,
    output logic           ingress_extent_idle_o,
    input  logic           extent_ingress_init_done_i,

    // channel queues
    output queue_head_t [NUM_CHANNELS-1:0] ingress_arbiter_head_o,
    input  logic        [NUM_CHANNELS-1:0] arbiter_ingress_pop_i,

    // capture triggers, evaluated at decode
    input  trace_arm_t     trace_ingress_arm_i,
    output trace_trigger_t ingress_trace_trigger_o,

    // write-data banks, one reader each
    input  wdata_read_t [NUM_CHANNELS-1:0] tracker_ingress_wdata_read_i,
    output wdata_t      [NUM_CHANNELS-1:0] ingress_tracker_wdata_o,

    // response return
    output error_response_t ingress_response_error_o,
    input  logic            response_ingress_error_pop_i,
    input  tag_release_t    response_ingress_release_i,
    input  logic            response_ingress_credit_overflow_i,
    input  logic            response_ingress_timeout_i,
    output logic            ingress_fatal_o,

    // qos and registers
    output logic        ingress_qos_backpressed_o,
    output host_state_t ingress_regs_state_o,
    output logic        ingress_regs_request_o,

    // outstanding count near its limit, for the move stage of every channel
    output logic ingress_tracker_tags_short_o,

    // snoops and answers
    input  snoop_sent_t response_ingress_snoop_i,
    output answer_t     ingress_tracker_answer_o,

    // fatal walk of the snoop filters, snoops to the host still on their way out
    output logic                          ingress_filter_fatal_walk_o,
    input  walk_done_t [NUM_CHANNELS-1:0] filter_ingress_walk_done_i,
    input  logic                          response_ingress_snoop_held_i
);

  localparam int unsigned SUM_W = CREDIT_W + 1;
  localparam int unsigned STAGE_COUNT_W = 3;

  typedef struct packed {
    logic [OPCODE_W-1:0]    opcode;
    logic [TAG_W-1:0]       tag;
    logic [HOST_LINE_W-1:0] line;
    logic [SNOOP_ID_W-1:0]  snoop_id;
    logic                   credit_ok;
  } capture_t;

  typedef struct packed {
    opcode_e                opcode;
    logic [TAG_W-1:0]       tag;
    logic [HOST_LINE_W-1:0] line;
    logic [TIME_W-1:0]      arrival;
  } request_t;

  typedef struct packed {
    error_e  error;
    header_t header;
  } decode_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    error_e           error;
  } error_entry_t;

  if (NUM_CHANNELS > MAX_CHANNELS || (NUM_CHANNELS & (NUM_CHANNELS - 1)) != 0) begin : g_bad_channels
    $error("edg_ingress: NUM_CHANNELS must be a power of two up to MAX_CHANNELS");
  end

  // port state
  logic                                                active_q;
  logic                                                active_d;
  logic                                                fatal_q;
  logic                                                fatal_d;
  fatal_e                                              cause_q;
  fatal_e                                              cause_d;
  logic                                                link_up_q;
  logic                                                link_fall;
  logic                                                restart_accept;
  logic          [   OUTSTANDING_W:0]                  outstanding_q;
  logic                                                tags_short_q;
  logic          [          TAGS-1:0]                  tag_busy_q;
  logic          [          TAGS-1:0]                  tag_set;
  logic          [          TAGS-1:0]                  tag_clear;

  // fatal walk and clearing
  logic                                                fatal_start;
  logic                                                pipeline_empty;
  logic                                                walk_sent_q;
  logic                                                walk_pulse_d;
  logic                                                walk_pulse_q;
  logic                                                clearing_q;
  logic          [  NUM_CHANNELS-1:0]                  walk_done_now;
  logic          [  NUM_CHANNELS-1:0]                  walk_done_seen_q;
  logic                                                walk_all_done;

  // answers
  logic                                                answer_i1;
  logic                                                answer_data_i1;
  logic                                                answer_pass_i1;
  logic                                                snoop_outstanding_i1;
  snoop_answer_t                                       snoop_fields_i1;
  logic                                                snoop_timeout;
  logic                                                answer_valid_q;
  logic          [  CHANNEL_ID_W-1:0]                  answer_channel_q;
  logic          [  TRACKER_ID_W-1:0]                  answer_entry_q;
  logic                                                answer_data_q;
  logic          [  NUM_CHANNELS-1:0]                  owner_write;
  wdata_t                                              owner_wdata;

  // credits
  logic          [      CREDIT_W-1:0]                  held_read_q;
  logic          [      CREDIT_W-1:0]                  held_write_q;
  logic                                                read_credit_q;
  logic                                                write_credit_q;
  logic                                                read_credit_d;
  logic                                                write_credit_d;
  logic                                                read_use_i0;
  logic                                                write_use_i0;
  logic          [ STAGE_COUNT_W-1:0]                  reads_in_ingress;
  logic          [ STAGE_COUNT_W-1:0]                  writes_in_ingress;
  logic          [      CREDIT_W-1:0]                  read_max_q;
  logic          [      CREDIT_W-1:0]                  write_max_q;
  logic          [      CREDIT_W-1:0]                  read_max_d;
  logic          [      CREDIT_W-1:0]                  write_max_d;
  logic          [  NUM_CHANNELS-1:0][   CREDIT_W-1:0] reads_next;
  logic          [  NUM_CHANNELS-1:0][   CREDIT_W-1:0] slots_next;
  logic          [  NUM_CHANNELS-1:0]                  pop_read;
  logic          [  MAX_CHANNELS-1:0][   CREDIT_W-1:0] reads_pad;
  logic          [  MAX_CHANNELS-1:0][   CREDIT_W-1:0] slots_pad;
  logic          [MAX_CHANNELS/2-1:0][   CREDIT_W-1:0] reads_pair;
  logic          [MAX_CHANNELS/2-1:0][   CREDIT_W-1:0] slots_pair;
  logic          [      CREDIT_W-1:0]                  read_max_early;
  logic          [      CREDIT_W-1:0]                  write_max_early;
  logic                                                read_max_falls;
  logic                                                write_max_falls;
  logic          [         SUM_W-1:0]                  read_sum;
  logic          [         SUM_W-1:0]                  write_sum;
  logic                                                read_room;
  logic                                                write_room;
  logic                                                read_allow;
  logic                                                write_allow;
  logic                                                credit_hold;
  logic                                                backpressed_q;

  // capture, I1
  logic                                                capture_enable_i0;
  logic                                                read_i0;
  logic                                                write_i0;
  logic                                                credit_ok_i0;
  logic                                                request_valid_i1_q;
  capture_t                                            capture_i1_q;
  wdata_t                                              wdata_i1_q;
  logic                                                opcode_known_i1;
  logic                                                tag_busy_i1;
  fatal_e                                              check_cause_i1;
  logic                                                live_i1;
  logic                                                accept_i1;
  fatal_e                                              new_cause;
  request_t                                            request_i1;
  logic                                                request_pulse_q;

  // skid and lookup
  logic                                                skid_valid_q;
  request_t                                            request_skid_q;
  wdata_t                                              wdata_skid_q;
  logic                                                skid_load;
  logic                                                skid_data_load;
  logic                                                lookup_data_load;
  logic                                                lookup_issue;
  request_t                                            lookup_request;
  wdata_t                                              lookup_wdata;

  // map read, I2, and check, I3
  logic                                                request_valid_i2_q;
  request_t                                            request_i2_q;
  wdata_t                                              wdata_i2_q;
  logic                                                request_valid_i3_q;
  request_t                                            request_i3_q;
  wdata_t                                              wdata_i3_q;
  extent_entry_t                                       map_entry_i3;
  logic                                                coherent_i3;
  logic                                                releasing_pass_i3;
  logic                                                right_i3;
  logic                                                trace_i3;
  logic          [   POOL_LINE_W-1:0]                  pool_line_i3;
  decode_t                                             decode_i3;
  logic          [  CHANNEL_ID_W-1:0]                  channel_i3;

  // capture triggers
  logic                                                skid_armed_q;
  logic                                                armed_i2_q;
  logic                                                armed_i3_q;
  logic                                                skidded_i2_q;
  logic                                                skidded_i3_q;
  logic                                                trigger_ok_i3;
  logic                                                trigger_host_i3;
  logic                                                trigger_range_i3;
  logic                                                trigger_wait_host_q;
  logic                                                trigger_wait_range_q;
  logic          [        TIME_W-1:0]                  trigger_wait_arrival_q;
  logic                                                trigger_host_q;
  logic                                                trigger_range_q;
  logic          [        TIME_W-1:0]                  trigger_arrival_q;

  // enqueue, I4
  logic                                                request_valid_i4_q;
  decode_t                                             decode_i4_q;
  wdata_t                                              wdata_i4_q;
  logic          [  NUM_CHANNELS-1:0]                  push_i3;
  logic          [  NUM_CHANNELS-1:0]                  push_read_i4_q;
  logic          [  NUM_CHANNELS-1:0]                  push_write_i4_q;
  logic                                                drop_i4;
  logic                                                write_i4;
  logic          [  NUM_CHANNELS-1:0]                  queue_push;
  logic          [  NUM_CHANNELS-1:0]                  bank_write;
  header_t       [  NUM_CHANNELS-1:0]                  queue_header;
  logic          [  NUM_CHANNELS-1:0][DATA_SLOT_W-1:0] bank_slot;
  logic          [  NUM_CHANNELS-1:0][   CREDIT_W-1:0] queued_reads;
  logic          [  NUM_CHANNELS-1:0][   CREDIT_W-1:0] slots_used;
  logic          [  NUM_CHANNELS-1:0]                  bank_read;
  logic          [  NUM_CHANNELS-1:0]                  bank_owner_read;
  logic          [  NUM_CHANNELS-1:0]                  head_valid;

  // error queue
  error_entry_t                                        error_push_entry;
  error_entry_t                                        error_head;
  logic                                                error_empty;
  // verilator lint_off UNUSEDSIGNAL
  // the queue holds every outstanding request, so only the checker looks at its fill state
  logic                                                error_full;
  // verilator lint_on UNUSEDSIGNAL

  // credit use at the port, answers spend none
  assign capture_enable_i0 = host_pool_req_valid_i && active_q;
  assign read_i0 = opcode_read_credit(host_pool_req_opcode_i);
  assign write_i0 = opcode_write_credit(host_pool_req_opcode_i);
  assign read_use_i0 = capture_enable_i0 && read_i0 && (held_read_q != '0);
  assign write_use_i0 = capture_enable_i0 && write_i0 && (held_write_q != '0);
  assign credit_ok_i0 = read_use_i0 || write_use_i0;

  // capture register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_i1_q <= 1'b0;
    end else begin
      request_valid_i1_q <= capture_enable_i0;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_enable_i0) begin
      capture_i1_q.opcode    <= host_pool_req_opcode_i;
      capture_i1_q.tag       <= host_pool_req_tag_i;
      capture_i1_q.line      <= host_pool_req_line_i;
      capture_i1_q.snoop_id  <= host_pool_req_snoop_id_i;
      capture_i1_q.credit_ok <= credit_ok_i0;
      wdata_i1_q.poison      <= host_pool_req_poison_i;
      wdata_i1_q.mask        <= (host_pool_req_opcode_i == OP_WRM) ? host_pool_req_mask_i : '1;
      wdata_i1_q.data        <= host_pool_req_data_i;
    end
  end

  // message checks
  assign opcode_known_i1 = !opcode_unknown(capture_i1_q.opcode);
  assign answer_i1       = opcode_answer(capture_i1_q.opcode);
  assign answer_data_i1  = capture_i1_q.opcode == OP_SNP_DATA_ACK;
  assign tag_busy_i1     = tag_busy_q[capture_i1_q.tag];

  always_comb begin
    if (!opcode_known_i1) check_cause_i1 = FATAL_OPCODE;
    else if (answer_i1 && !(COHERENT && snoop_outstanding_i1))
      check_cause_i1 = FATAL_UNEXPECTED_ANSWER;
    else if (answer_i1 && (answer_data_i1 != snoop_fields_i1.expects_data))
      check_cause_i1 = FATAL_ANSWER_KIND;
    else if (answer_i1) check_cause_i1 = FATAL_NONE;
    else if (!capture_i1_q.credit_ok) check_cause_i1 = FATAL_CREDIT;
    else if (tag_busy_i1) check_cause_i1 = FATAL_TAG_BUSY;
    else if (outstanding_q >= (OUTSTANDING_W + 1)'(MAX_OUTSTANDING))
      check_cause_i1 = FATAL_OUTSTANDING;
    else check_cause_i1 = FATAL_NONE;
  end

  // a message captured while the port is fatal is dropped without a new cause
  assign live_i1            = request_valid_i1_q && !fatal_q;
  assign accept_i1          = live_i1 && !answer_i1 && (check_cause_i1 == FATAL_NONE);
  assign answer_pass_i1     = live_i1 && answer_i1 && (check_cause_i1 == FATAL_NONE);

  assign request_i1.opcode  = opcode_e'(capture_i1_q.opcode);
  assign request_i1.tag     = capture_i1_q.tag;
  assign request_i1.line    = capture_i1_q.line;
  assign request_i1.arrival = regs_ingress_time_i;

  // fatal causes, a message cause ahead of the others
  assign link_fall          = link_up_q && !host_pool_link_up_i;

  always_comb begin
    if (live_i1 && (check_cause_i1 != FATAL_NONE)) new_cause = check_cause_i1;
    else if (response_ingress_credit_overflow_i) new_cause = FATAL_RSP_CREDIT;
    else if (link_fall) new_cause = FATAL_LINK_DOWN;
    else if (response_ingress_timeout_i) new_cause = FATAL_RSP_TIMEOUT;
    else if (snoop_timeout) new_cause = FATAL_SNOOP_TIMEOUT;
    else new_cause = FATAL_NONE;
  end

  assign restart_accept = regs_ingress_restart_i && fatal_q && (outstanding_q == '0) &&
      !clearing_q && host_pool_link_up_i;

  always_comb begin
    fatal_d = fatal_q;
    cause_d = cause_q;
    if (restart_accept) begin
      fatal_d = 1'b0;
      cause_d = FATAL_NONE;
    end else if (!fatal_q && (new_cause != FATAL_NONE)) begin
      fatal_d = 1'b1;
      cause_d = new_cause;
    end
  end

  assign active_d = extent_ingress_init_done_i && host_pool_link_up_i && !fatal_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q   <= 1'b0;
      cause_q   <= FATAL_NONE;
      active_q  <= 1'b0;
      link_up_q <= 1'b0;
    end else begin
      fatal_q   <= fatal_d;
      cause_q   <= cause_d;
      active_q  <= active_d;
      link_up_q <= host_pool_link_up_i;
    end
  end

  // tags and outstanding count
  assign tag_set = accept_i1 ? (TAGS'(1) << capture_i1_q.tag) : '0;
  assign tag_clear = response_ingress_release_i.valid ?
      (TAGS'(1) << response_ingress_release_i.tag) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else if (restart_accept) begin
      tag_busy_q <= '0;
    end else if (accept_i1 || response_ingress_release_i.valid) begin
      tag_busy_q <= (tag_busy_q & ~tag_clear) | tag_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (restart_accept) begin
      outstanding_q <= '0;
    end else if (accept_i1 != response_ingress_release_i.valid) begin
      outstanding_q <= accept_i1 ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tags_short_q <= 1'b0;
    else tags_short_q <= (outstanding_q >= (OUTSTANDING_W + 1)'(TAGS_SHORT_OUTSTANDING));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_pulse_q <= 1'b0;
    end else begin
      request_pulse_q <= accept_i1;
    end
  end

  // skid in front of the lookup, older request first
  assign lookup_issue     = (skid_valid_q || accept_i1) && !extent_ingress_stall_i;
  assign lookup_request   = skid_valid_q ? request_skid_q : request_i1;
  assign lookup_wdata     = skid_valid_q ? wdata_skid_q : wdata_i1_q;
  assign skid_load        = accept_i1 && (skid_valid_q || extent_ingress_stall_i);

  // Data registers load without waiting for the message checks, whose result only goes to the
  // valid flags. This keeps the wide enables off the tag lookup.
  assign skid_data_load   = request_valid_i1_q && (skid_valid_q != extent_ingress_stall_i);
  assign lookup_data_load = skid_valid_q || request_valid_i1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else begin
      skid_valid_q <= skid_load || (skid_valid_q && extent_ingress_stall_i);
    end
  end

  always_ff @(posedge clk) begin
    if (skid_data_load) begin
      request_skid_q <= request_i1;
      wdata_skid_q   <= wdata_i1_q;
    end
  end

  assign ingress_extent_lookup_o.valid = lookup_issue;
  assign ingress_extent_lookup_o.index = lookup_request.line[HOST_LINE_W-1-:EXTENT_INDEX_W];
  assign ingress_extent_idle_o         = !skid_valid_q;

  // map read and check stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_i2_q <= 1'b0;
      request_valid_i3_q <= 1'b0;
      request_valid_i4_q <= 1'b0;
    end else begin
      request_valid_i2_q <= lookup_issue;
      request_valid_i3_q <= request_valid_i2_q;
      request_valid_i4_q <= request_valid_i3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_data_load) begin
      request_i2_q <= lookup_request;
      wdata_i2_q   <= lookup_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (request_valid_i2_q) begin
      request_i3_q <= request_i2_q;
      wdata_i3_q   <= wdata_i2_q;
    end
  end

  // rights, trace region and channel
  assign map_entry_i3 = extent_ingress_result_i.entry;
  assign coherent_i3 = COHERENT && map_entry_i3.coherent;
  assign releasing_pass_i3 = coherent_i3 && !map_entry_i3.valid &&
      ((request_i3_q.opcode == OP_WB) || (request_i3_q.opcode == OP_EVC));

  always_comb begin
    unique case (request_i3_q.opcode)
      OP_RD, OP_RDS, OP_EVC: right_i3 = map_entry_i3.read;
      OP_RDO: right_i3 = map_entry_i3.read && map_entry_i3.write;
      default: right_i3 = map_entry_i3.write;
    endcase
  end

  assign trace_i3 = (regs_ingress_trace_base_i != '0) &&
      (map_entry_i3.pool_extent >= regs_ingress_trace_base_i);
  assign pool_line_i3 = {map_entry_i3.pool_extent, request_i3_q.line[EXTENT_OFFSET_W-1:0]};

  always_comb begin
    if (!map_entry_i3.valid && !releasing_pass_i3) decode_i3.error = ERR_UNMAPPED;
    else if (opcode_coherent_only(request_i3_q.opcode) && !coherent_i3)
      decode_i3.error = ERR_NOT_COHERENT;
    else if (!right_i3) decode_i3.error = ERR_NO_RIGHT;
    else if (trace_i3) decode_i3.error = ERR_TRACE;
    else decode_i3.error = ERR_NONE;
  end

  assign channel_i3                = channel_of(pool_line_i3, CHANNEL_BITS);
  assign decode_i3.header.opcode   = request_i3_q.opcode;
  assign decode_i3.header.tag      = request_i3_q.tag;
  assign decode_i3.header.line     = channel_line_of(pool_line_i3, CHANNEL_BITS);
  assign decode_i3.header.arrival  = request_i3_q.arrival;
  assign decode_i3.header.slot     = '0;
  assign decode_i3.header.epoch    = extent_ingress_result_i.epoch;
  assign decode_i3.header.coherent = coherent_i3;
  assign decode_i3.header.lost     = 1'b0;

  // Capture triggers. A request takes the arm with it at I1 and loses it in any cycle the arm is
  // low, so a request taken under one arm never triggers the next. The trigger leaves four
  // cycles after I1 whether or not the request waited in the skid, which lets the capture
  // control take the first cycle with a trigger as the earliest cut.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_armed_q <= 1'b0;
      armed_i2_q   <= 1'b0;
      armed_i3_q   <= 1'b0;
      skidded_i2_q <= 1'b0;
      skidded_i3_q <= 1'b0;
    end else begin
      skid_armed_q <= trace_ingress_arm_i.armed && (skid_data_load || skid_armed_q);
      armed_i2_q   <= trace_ingress_arm_i.armed && (!skid_valid_q || skid_armed_q);
      armed_i3_q   <= trace_ingress_arm_i.armed && armed_i2_q;
      skidded_i2_q <= skid_valid_q;
      skidded_i3_q <= skidded_i2_q;
    end
  end

  // host and range match at decode
  assign trigger_ok_i3 = request_valid_i3_q && armed_i3_q && trace_ingress_arm_i.armed &&
      (decode_i3.error == ERR_NONE);
  assign trigger_host_i3 = trigger_ok_i3 && trace_ingress_arm_i.host_trigger &&
      trace_ingress_arm_i.host_mask[HOST_ID];
  assign trigger_range_i3 = trigger_ok_i3 && trace_ingress_arm_i.range_trigger &&
      (pool_line_i3 >= trace_ingress_arm_i.range_base) &&
      (pool_line_i3 <= trace_ingress_arm_i.range_limit);

  // a request that skipped the skid waits one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_wait_host_q  <= 1'b0;
      trigger_wait_range_q <= 1'b0;
      trigger_host_q       <= 1'b0;
      trigger_range_q      <= 1'b0;
    end else begin
      trigger_wait_host_q <= trigger_host_i3 && !skidded_i3_q;
      trigger_wait_range_q <= trigger_range_i3 && !skidded_i3_q;
      trigger_host_q       <= (trigger_host_i3 && skidded_i3_q) ||
          (trigger_wait_host_q && trace_ingress_arm_i.armed);
      trigger_range_q      <= (trigger_range_i3 && skidded_i3_q) ||
          (trigger_wait_range_q && trace_ingress_arm_i.armed);
    end
  end

  always_ff @(posedge clk) begin
    if ((trigger_host_i3 || trigger_range_i3) && !skidded_i3_q) begin
      trigger_wait_arrival_q <= request_i3_q.arrival;
    end
  end

  always_ff @(posedge clk) begin
    if ((trigger_host_i3 || trigger_range_i3) && skidded_i3_q) begin
      trigger_arrival_q <= request_i3_q.arrival;
    end else if (trigger_wait_host_q || trigger_wait_range_q) begin
      trigger_arrival_q <= trigger_wait_arrival_q;
    end
  end

  assign ingress_trace_trigger_o.host    = trigger_host_q;
  assign ingress_trace_trigger_o.range   = trigger_range_q;
  assign ingress_trace_trigger_o.arrival = trigger_arrival_q;

  always_ff @(posedge clk) begin
    if (request_valid_i3_q) begin
      decode_i4_q <= decode_i3;
      wdata_i4_q  <= wdata_i3_q;
    end
  end

  // Per-channel pushes are decided at I3 and registered, so the occupancy maximum below
  // starts from flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_read_i4_q  <= '0;
      push_write_i4_q <= '0;
    end else begin
      push_read_i4_q  <= opcode_read_credit(request_i3_q.opcode) ? push_i3 : '0;
      push_write_i4_q <= opcode_read_credit(request_i3_q.opcode) ? '0 : push_i3;
    end
  end

  // enqueue or drop
  assign drop_i4    = request_valid_i4_q && (decode_i4_q.error != ERR_NONE);
  assign write_i4   = !opcode_read_credit(decode_i4_q.header.opcode);

  assign ingress_extent_drop_o.valid = drop_i4;
  assign ingress_extent_drop_o.epoch = decode_i4_q.header.epoch;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    assign push_i3[c] = request_valid_i3_q && (decode_i3.error == ERR_NONE) &&
        (channel_i3 == CHANNEL_ID_W'(unsigned'(c)));
    assign queue_push[c] = push_read_i4_q[c] || push_write_i4_q[c];
    assign head_valid[c] = ingress_arbiter_head_o[c].valid;
    assign bank_write[c] = push_write_i4_q[c];
    assign bank_read[c] = tracker_ingress_wdata_read_i[c].valid &&
        (tracker_ingress_wdata_read_i[c].host == HOST_ID_W'(HOST_ID)) &&
        !(COHERENT && tracker_ingress_wdata_read_i[c].owner);
    assign bank_owner_read[c] = COHERENT && tracker_ingress_wdata_read_i[c].valid &&
        (tracker_ingress_wdata_read_i[c].host == HOST_ID_W'(HOST_ID)) &&
        tracker_ingress_wdata_read_i[c].owner;
    assign owner_write[c] = answer_pass_i1 && answer_data_i1 && snoop_fields_i1.owner_slot_valid &&
        (capture_i1_q.snoop_id[SNOOP_ID_W-1-:CHANNEL_ID_W] == CHANNEL_ID_W'(unsigned'(c)));

    always_comb begin
      queue_header[c]      = decode_i4_q.header;
      queue_header[c].slot = write_i4 ? bank_slot[c] : '0;
    end

    edg_ingress_queue u_queue (
        .clk           (clk),
        .rst_n         (rst_n),
        .push_i        (queue_push[c]),
        .push_header_i (queue_header[c]),
        .pop_i         (arbiter_ingress_pop_i[c]),
        .head_o        (ingress_arbiter_head_o[c]),
        .queued_reads_o(queued_reads[c])
    );

    edg_ingress_bank #(
        .COHERENT(COHERENT)
    ) u_bank (
        .clk               (clk),
        .rst_n             (rst_n),
        .write_i           (bank_write[c]),
        .write_data_i      (wdata_i4_q),
        .write_slot_o      (bank_slot[c]),
        .owner_write_i     (owner_write[c]),
        .owner_write_slot_i(snoop_fields_i1.owner_slot),
        .owner_write_data_i(owner_wdata),
        .read_i            (bank_read[c] || bank_owner_read[c]),
        .read_owner_i      (bank_owner_read[c]),
        .read_slot_i       (tracker_ingress_wdata_read_i[c].slot),
        .read_data_o       (ingress_tracker_wdata_o[c]),
        .slots_used_o      (slots_used[c])
    );
  end

  // answer data goes to its owner slot with every byte enabled
  assign owner_wdata.poison = wdata_i1_q.poison;
  assign owner_wdata.mask   = '1;
  assign owner_wdata.data   = wdata_i1_q.data;

  // An answer reaches the tracker in the cycle after its data was written, the first cycle in
  // which a read of the owner slot returns it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= answer_pass_i1;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_pass_i1) begin
      answer_channel_q <= capture_i1_q.snoop_id[SNOOP_ID_W-1-:CHANNEL_ID_W];
      answer_entry_q   <= capture_i1_q.snoop_id[TRACKER_ID_W-1:0];
      answer_data_q    <= answer_data_i1;
    end
  end

  assign ingress_tracker_answer_o.valid   = answer_valid_q;
  assign ingress_tracker_answer_o.channel = answer_channel_q;
  assign ingress_tracker_answer_o.entry   = answer_entry_q;
  assign ingress_tracker_answer_o.data    = answer_data_q;

  // outstanding snoops of the host
  if (COHERENT) begin : g_snoop
    edg_ingress_snoop #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .TRACKERS    (TRACKERS)
    ) u_snoop (
        .clk             (clk),
        .rst_n           (rst_n),
        .flush_i         (fatal_q),
        .active_i        (active_q),
        .timeout_i       (regs_ingress_snoop_timeout_i),
        .set_i           (response_ingress_snoop_i),
        .capture_i0      (capture_enable_i0),
        .id_i0           (host_pool_req_snoop_id_i),
        .answer_i1       (request_valid_i1_q && answer_i1),
        .id_i1           (capture_i1_q.snoop_id),
        .clear_i1        (answer_pass_i1),
        .outstanding_i1_o(snoop_outstanding_i1),
        .fields_i1_o     (snoop_fields_i1),
        .timeout_o       (snoop_timeout)
    );
  end else begin : g_no_snoop
    logic unused_snoop_inputs;

    assign unused_snoop_inputs  = ^{regs_ingress_snoop_timeout_i, response_ingress_snoop_i};
    assign snoop_outstanding_i1 = 1'b0;
    assign snoop_fields_i1      = '0;
    assign snoop_timeout        = 1'b0;
  end

  // The fatal walk starts once every request that passed the checks before the fatal cycle has
  // left the pipeline and the channel queues. It is requested once per fatal episode.
  assign pipeline_empty = !skid_valid_q && !request_valid_i2_q && !request_valid_i3_q &&
      !request_valid_i4_q && !(|head_valid);
  assign walk_pulse_d = COHERENT && fatal_q && !walk_sent_q && pipeline_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_sent_q  <= 1'b0;
      walk_pulse_q <= 1'b0;
    end else begin
      walk_sent_q  <= (walk_sent_q || walk_pulse_d) && !restart_accept;
      walk_pulse_q <= walk_pulse_d;
    end
  end

  // Clearing lasts from the fatal cycle until every channel has reported the walk and no snoop
  // to the host is left in a snoop queue or in staging. Snoops hold no tag, so the outstanding
  // count can reach zero before they are dropped, and a restart then would let them out.
  assign fatal_start = fatal_d && !fatal_q;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_walk_done
    assign walk_done_now[c] = filter_ingress_walk_done_i[c].valid &&
        (filter_ingress_walk_done_i[c].reason == WALK_FATAL) &&
        (filter_ingress_walk_done_i[c].host == HOST_ID_W'(HOST_ID));
  end

  assign walk_all_done = &(walk_done_seen_q | walk_done_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q       <= 1'b0;
      walk_done_seen_q <= '0;
    end else if (fatal_start) begin
      clearing_q       <= COHERENT;
      walk_done_seen_q <= '0;
    end else if (clearing_q) begin
      clearing_q       <= !walk_all_done || response_ingress_snoop_held_i;
      walk_done_seen_q <= walk_done_seen_q | walk_done_now;
    end
  end

  // error queue, sized for every outstanding request so it never fills
  assign error_push_entry.tag   = decode_i4_q.header.tag;
  assign error_push_entry.error = decode_i4_q.error;

  edg_fifo #(
      .WIDTH($bits(error_entry_t)),
      .DEPTH(ERROR_QUEUE_DEPTH)
  ) u_error_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (drop_i4),
      .push_data_i(error_push_entry),
      .pop_i      (response_ingress_error_pop_i),
      .head_o     (error_head),
      .empty_o    (error_empty),
      .full_o     (error_full),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign ingress_response_error_o.valid = !error_empty;
  assign ingress_response_error_o.tag   = error_head.tag;
  assign ingress_response_error_o.error = error_head.error;

  // requests between capture and enqueue
  always_comb begin
    reads_in_ingress  = '0;
    writes_in_ingress = '0;
    if (request_valid_i1_q && capture_i1_q.credit_ok) begin
      if (opcode_read_credit(capture_i1_q.opcode)) reads_in_ingress++;
      if (opcode_write_credit(capture_i1_q.opcode)) writes_in_ingress++;
    end
    if (skid_valid_q) begin
      if (opcode_read_credit(request_skid_q.opcode)) reads_in_ingress++;
      else writes_in_ingress++;
    end
    if (request_valid_i2_q) begin
      if (opcode_read_credit(request_i2_q.opcode)) reads_in_ingress++;
      else writes_in_ingress++;
    end
    if (request_valid_i3_q) begin
      if (opcode_read_credit(request_i3_q.opcode)) reads_in_ingress++;
      else writes_in_ingress++;
    end
    if (request_valid_i4_q && !write_i4) reads_in_ingress++;
    if (request_valid_i4_q && write_i4) writes_in_ingress++;
  end

  // Fullest channel for the next cycle, registered. The maximum is taken over this cycle's
  // counts plus pushes, and the late pop and slot-read terms only lower it by one when every
  // channel at the maximum loses an entry, which keeps them out of the compare tree.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      reads_next[c] = queued_reads[c] + CREDIT_W'(push_read_i4_q[c]);
      slots_next[c] = slots_used[c] + CREDIT_W'(bank_write[c]);
      pop_read[c]   = arbiter_ingress_pop_i[c] && ingress_arbiter_head_o[c].valid &&
          opcode_read_credit(ingress_arbiter_head_o[c].header.opcode);
    end
  end

  // pairwise maximum, two levels for four channels
  always_comb begin
    reads_pad = '0;
    slots_pad = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      reads_pad[c] = reads_next[c];
      slots_pad[c] = slots_next[c];
    end
    for (int unsigned pair = 0; pair < MAX_CHANNELS / 2; pair++) begin
      reads_pair[pair] = (reads_pad[2*pair] > reads_pad[2*pair+1]) ? reads_pad[2*pair] :
          reads_pad[2*pair+1];
      slots_pair[pair] = (slots_pad[2*pair] > slots_pad[2*pair+1]) ? slots_pad[2*pair] :
          slots_pad[2*pair+1];
    end
    read_max_early  = (reads_pair[0] > reads_pair[1]) ? reads_pair[0] : reads_pair[1];
    write_max_early = (slots_pair[0] > slots_pair[1]) ? slots_pair[0] : slots_pair[1];
  end

  always_comb begin
    read_max_falls  = 1'b1;
    write_max_falls = 1'b1;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (reads_next[c] == read_max_early && !pop_read[c]) read_max_falls = 1'b0;
      if (slots_next[c] == write_max_early && !bank_read[c]) write_max_falls = 1'b0;
    end
    read_max_d = (read_max_falls && read_max_early != '0) ? read_max_early - 1'b1 : read_max_early;
    write_max_d = (write_max_falls && write_max_early != '0) ? write_max_early - 1'b1 :
        write_max_early;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_max_q  <= '0;
      write_max_q <= '0;
    end else begin
      read_max_q  <= read_max_d;
      write_max_q <= write_max_d;
    end
  end

  // credit rule
  assign read_sum = SUM_W'(held_read_q) + SUM_W'(reads_in_ingress) + SUM_W'(read_max_q);
  assign write_sum = SUM_W'(held_write_q) + SUM_W'(writes_in_ingress) + SUM_W'(write_max_q);
  assign read_room = read_sum < SUM_W'(READ_SHARE);
  assign write_room = write_sum < SUM_W'(WRITE_SHARE);
  assign read_allow = held_read_q < regs_ingress_config_i.read_credits;
  assign write_allow = held_write_q < regs_ingress_config_i.write_credits;

  // a pending map write waits for an empty skid, so no credit feeds the skid meanwhile
  assign credit_hold = extent_ingress_write_pending_i && skid_valid_q;

  assign read_credit_d = active_d && !credit_hold && read_room && read_allow;
  assign write_credit_d = active_d && !credit_hold && write_room && write_allow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_read_q <= '0;
    end else if (!active_d) begin
      held_read_q <= '0;
    end else if (read_credit_d != read_use_i0) begin
      held_read_q <= read_credit_d ? held_read_q + 1'b1 : held_read_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_write_q <= '0;
    end else if (!active_d) begin
      held_write_q <= '0;
    end else if (write_credit_d != write_use_i0) begin
      held_write_q <= write_credit_d ? held_write_q + 1'b1 : held_write_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_credit_q  <= 1'b0;
      write_credit_q <= 1'b0;
      backpressed_q  <= 1'b0;
    end else begin
      read_credit_q  <= read_credit_d;
      write_credit_q <= write_credit_d;
      backpressed_q  <= active_d && ((read_allow && !read_room) || (write_allow && !write_room));
    end
  end

  // outputs
  assign pool_host_read_credit_o          = read_credit_q;
  assign pool_host_write_credit_o         = write_credit_q;
  assign pool_host_active_o               = active_q;
  assign ingress_fatal_o                  = fatal_q;
  assign ingress_qos_backpressed_o        = backpressed_q;
  assign ingress_regs_request_o           = request_pulse_q;
  assign ingress_tracker_tags_short_o     = tags_short_q;
  assign ingress_regs_state_o.fatal       = fatal_q;
  assign ingress_regs_state_o.cause       = cause_q;
  assign ingress_regs_state_o.active      = active_q;
  assign ingress_regs_state_o.outstanding = outstanding_q;
  assign ingress_regs_state_o.clearing    = clearing_q;
  assign ingress_filter_fatal_walk_o      = walk_pulse_q;

endmodule
