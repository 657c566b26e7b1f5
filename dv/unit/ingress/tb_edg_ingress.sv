module tb_edg_ingress
  import edg_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned HOST_ID = 2,
    parameter int unsigned TRACKERS = 192
);

  localparam int unsigned CHANNEL_BITS = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 0;
  localparam int unsigned HOST_EXTENTS = 16;
  localparam logic [POOL_EXTENT_W-1:0] TRACE_BASE = 12'hF00;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  typedef struct {
    logic [OPCODE_W-1:0]    opcode;
    logic [TAG_W-1:0]       tag;
    logic [HOST_LINE_W-1:0] line;
    logic [MASK_W-1:0]      mask;
    logic [DATA_W-1:0]      data;
    logic                   poison;
    logic [TIME_W-1:0]      arrival;
    longint unsigned        i0_cycle;
  } request_t;

  typedef struct {
    request_t                request;
    error_e                  error;
    logic                    coherent;
    logic [CHANNEL_ID_W-1:0] channel;
    logic [POOL_LINE_W-1:0]  channel_line;
    logic                    epoch;
  } expect_t;

  typedef struct {
    longint unsigned        due;
    logic [DATA_SLOT_W-1:0] slot;
    expect_t                item;
  } wdata_job_t;

  typedef struct {
    longint unsigned  due;
    logic [TAG_W-1:0] tag;
  } release_job_t;

  // a message sent outside the random request stream, legal when it should pass its checks
  typedef struct {
    logic [OPCODE_W-1:0]   opcode;
    logic [SNOOP_ID_W-1:0] snoop_id;
    logic [DATA_W-1:0]     data;
    logic                  poison;
    bit                    legal;
    longint unsigned       cycle;
  } script_message_t;

  typedef struct {
    longint unsigned         due;
    longint unsigned         port_cycle;
    logic [CHANNEL_ID_W-1:0] channel;
    logic [TRACKER_ID_W-1:0] entry;
    logic                    data;
  } answer_expect_t;

  typedef struct {
    longint unsigned due;
    logic            slot;
    wdata_t          expected;
  } owner_job_t;

  typedef struct {
    logic [CHANNEL_ID_W-1:0] channel;
    logic [TRACKER_ID_W-1:0] entry;
    logic                    expects_data;
    logic                    owner_slot_valid;
    logic                    owner_slot;
  } snoop_plan_t;

  logic                                clk;
  logic                                rst_n;
  logic                                host_pool_req_valid_i;
  logic            [     OPCODE_W-1:0] host_pool_req_opcode_i;
  logic            [        TAG_W-1:0] host_pool_req_tag_i;
  logic            [  HOST_LINE_W-1:0] host_pool_req_line_i;
  logic            [       MASK_W-1:0] host_pool_req_mask_i;
  logic            [       DATA_W-1:0] host_pool_req_data_i;
  logic                                host_pool_req_poison_i;
  logic                                pool_host_read_credit_o;
  logic                                pool_host_write_credit_o;
  logic                                host_pool_link_up_i;
  logic                                pool_host_active_o;
  host_config_t                        regs_ingress_config_i;
  logic            [POOL_EXTENT_W-1:0] regs_ingress_trace_base_i;
  logic                                regs_ingress_restart_i;
  logic            [       TIME_W-1:0] regs_ingress_time_i;
  extent_lookup_t                      ingress_extent_lookup_o;
  extent_result_t                      extent_ingress_result_i;
  epoch_event_t                        ingress_extent_drop_o;
  logic                                extent_ingress_write_pending_i;
  logic                                extent_ingress_stall_i;
  logic                                ingress_extent_idle_o;
  logic                                extent_ingress_init_done_i;
  queue_head_t     [ NUM_CHANNELS-1:0] ingress_arbiter_head_o;
  logic            [ NUM_CHANNELS-1:0] arbiter_ingress_pop_i;
  trace_arm_t                          trace_ingress_arm_i;
  trace_trigger_t                      ingress_trace_trigger_o;
  wdata_read_t     [ NUM_CHANNELS-1:0] tracker_ingress_wdata_read_i;
  wdata_t          [ NUM_CHANNELS-1:0] ingress_tracker_wdata_o;
  error_response_t                     ingress_response_error_o;
  logic                                response_ingress_error_pop_i;
  tag_release_t                        response_ingress_release_i;
  logic                                response_ingress_credit_overflow_i;
  logic                                response_ingress_timeout_i;
  logic                                ingress_fatal_o;
  logic                                ingress_qos_backpressed_o;
  host_state_t                         ingress_regs_state_o;
  logic                                ingress_regs_request_o;
  logic            [   SNOOP_ID_W-1:0] host_pool_req_snoop_id_i;
  snoop_sent_t                         response_ingress_snoop_i;
  answer_t                             ingress_tracker_answer_o;
  logic            [    TIMEOUT_W-1:0] regs_ingress_snoop_timeout_i;
  logic                                ingress_filter_fatal_walk_o;
  walk_done_t      [ NUM_CHANNELS-1:0] filter_ingress_walk_done_i;
  logic                                response_ingress_snoop_held_i;

  edg_ingress #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .HOST_ID     (HOST_ID),
      .TRACKERS    (TRACKERS),
      .COHERENT    (1'b1)
  ) dut (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .host_pool_req_valid_i             (host_pool_req_valid_i),
      .host_pool_req_opcode_i            (host_pool_req_opcode_i),
      .host_pool_req_tag_i               (host_pool_req_tag_i),
      .host_pool_req_line_i              (host_pool_req_line_i),
      .host_pool_req_mask_i              (host_pool_req_mask_i),
      .host_pool_req_data_i              (host_pool_req_data_i),
      .host_pool_req_poison_i            (host_pool_req_poison_i),
      .pool_host_read_credit_o           (pool_host_read_credit_o),
      .pool_host_write_credit_o          (pool_host_write_credit_o),
      .host_pool_link_up_i               (host_pool_link_up_i),
      .pool_host_active_o                (pool_host_active_o),
      .regs_ingress_config_i             (regs_ingress_config_i),
      .regs_ingress_trace_base_i         (regs_ingress_trace_base_i),
      .regs_ingress_restart_i            (regs_ingress_restart_i),
      .regs_ingress_time_i               (regs_ingress_time_i),
      .ingress_extent_lookup_o           (ingress_extent_lookup_o),
      .extent_ingress_result_i           (extent_ingress_result_i),
      .ingress_extent_drop_o             (ingress_extent_drop_o),
      .extent_ingress_write_pending_i    (extent_ingress_write_pending_i),
      .extent_ingress_stall_i            (extent_ingress_stall_i),
      .ingress_extent_idle_o             (ingress_extent_idle_o),
      .extent_ingress_init_done_i        (extent_ingress_init_done_i),
      .ingress_arbiter_head_o            (ingress_arbiter_head_o),
      .arbiter_ingress_pop_i             (arbiter_ingress_pop_i),
      .trace_ingress_arm_i               (trace_ingress_arm_i),
      .ingress_trace_trigger_o           (ingress_trace_trigger_o),
      .tracker_ingress_wdata_read_i      (tracker_ingress_wdata_read_i),
      .ingress_tracker_wdata_o           (ingress_tracker_wdata_o),
      .ingress_response_error_o          (ingress_response_error_o),
      .response_ingress_error_pop_i      (response_ingress_error_pop_i),
      .response_ingress_release_i        (response_ingress_release_i),
      .response_ingress_credit_overflow_i(response_ingress_credit_overflow_i),
      .response_ingress_timeout_i        (response_ingress_timeout_i),
      .ingress_fatal_o                   (ingress_fatal_o),
      .ingress_qos_backpressed_o         (ingress_qos_backpressed_o),
      .ingress_regs_state_o              (ingress_regs_state_o),
      .ingress_regs_request_o            (ingress_regs_request_o),
      .host_pool_req_snoop_id_i          (host_pool_req_snoop_id_i),
      .response_ingress_snoop_i          (response_ingress_snoop_i),
      .ingress_tracker_answer_o          (ingress_tracker_answer_o),
      .regs_ingress_snoop_timeout_i      (regs_ingress_snoop_timeout_i),
      .ingress_filter_fatal_walk_o       (ingress_filter_fatal_walk_o),
      .filter_ingress_walk_done_i        (filter_ingress_walk_done_i),
      .response_ingress_snoop_held_i     (response_ingress_snoop_held_i)
  );

  // clock, time base
  initial clk = 1'b0;
  always #5 clk = !clk;

  longint unsigned now;
  always @(posedge clk) now <= now + 1;
  assign regs_ingress_time_i = TIME_W'(now);

  int unsigned errors;

  function automatic void fail(input string message);
    errors++;
    $error("t=%0d %s", now, message);
  endfunction

  // reference decode, written from the address rules
  function automatic logic [CHANNEL_ID_W-1:0] ref_channel(input logic [POOL_LINE_W-1:0] line);
    logic [CHANNEL_ID_W-1:0] channel;
    channel = '0;
    for (int unsigned b = 0; b < CHANNEL_BITS; b++) begin
      channel[b] = line[b] ^ line[12+b] ^ line[24+b];
    end
    return channel;
  endfunction

  // extent map of this host
  extent_entry_t                       map_q                [EXTENTS];
  logic            [POOL_EXTENT_W-1:0] trace_base;
  longint unsigned                     opcode_plain_seen    [     16];
  longint unsigned                     opcode_coherent_seen [     16];
  longint unsigned                     opcode_releasing_seen[     16];
  longint unsigned                     error_seen           [      8];
  logic                                epoch_q;

  // opcode classes and decode, written from the message and address rules
  function automatic bit read_class(input logic [OPCODE_W-1:0] opcode);
    return opcode == 4'd0 || opcode == 4'd3 || opcode == 4'd4 || opcode == 4'd6;
  endfunction

  function automatic bit write_class(input logic [OPCODE_W-1:0] opcode);
    return opcode == 4'd1 || opcode == 4'd2 || opcode == 4'd5;
  endfunction

  function automatic bit unknown_opcode(input logic [OPCODE_W-1:0] opcode);
    return opcode == 4'd7 || opcode >= 4'd10;
  endfunction

  function automatic error_e ref_decode(input logic [OPCODE_W-1:0] opcode,
                                        input extent_entry_t entry);
    bit coherent_only;
    bit releasing_pass;
    bit right;
    coherent_only  = opcode >= 4'd3 && opcode <= 4'd6;
    releasing_pass = !entry.valid && entry.coherent && (opcode == 4'd5 || opcode == 4'd6);
    case (opcode)
      4'd0, 4'd3, 4'd6: right = entry.read;
      4'd4: right = entry.read && entry.write;
      default: right = entry.write;
    endcase
    if (!entry.valid && !releasing_pass) return ERR_UNMAPPED;
    if (coherent_only && !entry.coherent) return ERR_NOT_COHERENT;
    if (!right) return ERR_NO_RIGHT;
    if (trace_base != 0 && entry.pool_extent >= trace_base) return ERR_TRACE;
    return ERR_NONE;
  endfunction

  function automatic logic [OPCODE_W-1:0] random_opcode(input bit read);
    if (read) begin
      case ($urandom_range(
          3
      ))
        0: return OP_RD;
        1: return OP_RDS;
        2: return OP_RDO;
        default: return OP_EVC;
      endcase
    end
    case ($urandom_range(
        2
    ))
      0: return OP_WR;
      1: return OP_WRM;
      default: return OP_WB;
    endcase
  endfunction

  // knobs
  int unsigned     send_percent;
  int unsigned     pop_percent;
  int unsigned     error_pop_percent;
  int unsigned     release_delay_max;
  int unsigned     wdata_delay_max;
  int unsigned     map_write_percent;
  int unsigned     spare_stall_percent;
  int unsigned     read_percent;
  int unsigned     channel_focus;
  bit              focus_one_channel;
  bit              few_lines;
  bit              arm_enable;
  bit              clean_map;
  bit              hold_releases;
  bit              host_ignore_credits;
  bit              host_unlimited;
  bit              host_enable;
  int              force_opcode;
  int              force_tag;
  int unsigned     snoop_percent;
  int unsigned     answer_delay_max;
  bit              auto_answer;
  bit              answers_held;
  bit              walk_done_hold;
  bit              snoop_hold;
  int unsigned     coherent_percent;

  // host model
  int unsigned     host_read_credits;
  int unsigned     host_write_credits;
  bit              host_tag_busy       [        TAGS];
  int unsigned     host_outstanding;
  longint unsigned host_sent;
  longint unsigned host_sent_reads;
  request_t        sent_q              [           $];
  longint unsigned last_read_pulse;
  longint unsigned cause_cycle;
  request_t        offender;
  bit              offender_valid;

  // scoreboard
  expect_t         channel_expect_q    [NUM_CHANNELS] [$];
  expect_t         error_expect_q      [           $];
  logic            drop_expect_q       [           $];
  wdata_job_t      wdata_jobs_q        [NUM_CHANNELS] [$];
  wdata_job_t      wdata_check_q       [NUM_CHANNELS] [$];
  release_job_t    release_q           [           $];
  longint unsigned popped;
  longint unsigned errors_seen;
  longint unsigned wdata_checked;
  longint unsigned credit_pulses;
  longint unsigned max_pending_wait;
  longint unsigned pending_wait;
  longint unsigned map_writes;
  longint unsigned held_stalls;

  typedef struct {
    logic [TIME_W-1:0]      arrival;
    logic [POOL_LINE_W-1:0] line;
  } candidate_t;

  localparam int unsigned TRIGGER_DELAY = 4;
  localparam int unsigned HISTORY = 64;

  candidate_t      trigger_candidate_q [           $];
  bit              armed_history       [     HISTORY];
  bit              skid_history        [     HISTORY];
  longint unsigned triggers_host;
  longint unsigned triggers_range;
  longint unsigned triggers_both;
  longint unsigned triggers_cut_by_arm;
  longint unsigned triggers_after_skid;
  longint unsigned same_line_seen;
  longint unsigned other_line_seen;
  longint unsigned pushed_second_seen  [NUM_CHANNELS];

  function automatic logic [HOST_LINE_W-1:0] random_line();
    logic [HOST_LINE_W-1:0] line;
    line = {$urandom, $urandom};
    line[HOST_LINE_W-1-:EXTENT_INDEX_W] = EXTENT_INDEX_W'($urandom_range(HOST_EXTENTS - 1));
    if (focus_one_channel) begin
      // keep every request on one channel: pool line bits 1:0 follow from the offset
      line[1:0]   = '0;
      line[13:12] = '0;
    end
    if (few_lines) begin
      // a handful of lines, so that neighbours in a queue often share one
      line[EXTENT_OFFSET_W-1:0] = EXTENT_OFFSET_W'($urandom_range(2)) << 4;
      line[HOST_LINE_W-1-:EXTENT_INDEX_W] = EXTENT_INDEX_W'($urandom_range(1));
    end
    return line;
  endfunction

  function automatic extent_entry_t random_entry();
    extent_entry_t entry;
    int unsigned   roll;
    roll           = $urandom_range(99);
    entry.valid    = roll >= 10;
    entry.read     = roll < 90 || roll >= 95;
    entry.write    = roll < 85 || roll >= 90;
    // an entry not valid with the coherent bit is releasing
    entry.coherent = $urandom_range(99) < coherent_percent;
    case (roll % 8)
      3: entry.pool_extent = TRACE_BASE + POOL_EXTENT_W'($urandom_range(255));
      4: entry.pool_extent = TRACE_BASE;
      5: entry.pool_extent = TRACE_BASE - 1'b1;
      default: entry.pool_extent = POOL_EXTENT_W'($urandom_range(12'hEFF));
    endcase
    if (clean_map || focus_one_channel) begin
      entry.valid       = 1'b1;
      entry.read        = 1'b1;
      entry.write       = 1'b1;
      entry.coherent    = $urandom_range(99) < coherent_percent;
      entry.pool_extent = POOL_EXTENT_W'($urandom_range(12'hEFF));
      if (focus_one_channel) entry.pool_extent[1:0] = '0;
    end
    return entry;
  endfunction

  task automatic map_randomize();
    for (int unsigned index = 0; index < EXTENTS; index++) begin
      map_q[index] = '0;
    end
    for (int unsigned index = 0; index < HOST_EXTENTS; index++) begin
      map_q[index] = random_entry();
    end
  endtask

  // snoops toward the host and the host's answers
  localparam int unsigned SNOOP_FREE = 0;
  localparam int unsigned SNOOP_OUT = 1;
  localparam int unsigned SNOOP_ANSWERED = 2;

  int unsigned     snoop_state          [MAX_CHANNELS] [       TAGS];
  snoop_plan_t     snoop_plan_of        [MAX_CHANNELS] [       TAGS];
  longint unsigned snoop_sent_at        [MAX_CHANNELS] [       TAGS];
  longint unsigned snoop_free_at        [MAX_CHANNELS] [       TAGS];
  bit              owner_busy           [MAX_CHANNELS] [OWNER_SLOTS];
  wdata_t          owner_expected       [MAX_CHANNELS] [OWNER_SLOTS];
  script_message_t script_q             [           $];
  script_message_t answer_jobs_q        [           $];
  snoop_plan_t     directed_snoop_q     [           $];
  answer_expect_t  answer_expect_q      [           $];
  owner_job_t      owner_jobs_q         [NUM_CHANNELS] [          $];
  owner_job_t      owner_check_q        [NUM_CHANNELS] [          $];
  longint unsigned last_answer_cycle;
  longint unsigned last_snoop_cycle;
  longint unsigned snoops_sent;
  longint unsigned answers_checked;
  longint unsigned owner_checked;
  longint unsigned answers_at_limit;
  longint unsigned answers_discarded;
  longint unsigned fatal_first;
  bit              owner_read_at_answer;

  // host driver
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_pool_req_valid_i <= 1'b0;
      host_read_credits  = 0;
      host_write_credits = 0;
    end else begin
      host_read_credits += pool_host_read_credit_o;
      host_write_credits += pool_host_write_credit_o;
      credit_pulses += pool_host_read_credit_o + pool_host_write_credit_o;
      if (pool_host_read_credit_o) last_read_pulse = now;
      if (!pool_host_active_o) begin
        host_read_credits  = 0;
        host_write_credits = 0;
      end
      host_pool_req_valid_i <= 1'b0;
      host_pool_req_opcode_i <= 4'($urandom);
      host_pool_req_tag_i <= 8'($urandom);
      host_pool_req_line_i <= {$urandom, $urandom};
      host_pool_req_data_i <= {16{$urandom}};
      host_pool_req_snoop_id_i <= 10'($urandom);
      if (!pool_host_active_o) answer_jobs_q.delete();
      if (script_q.size() != 0 && pool_host_active_o) begin
        // directed messages, one per cycle
        script_message_t message;
        message = script_q.pop_front();
        host_pool_req_valid_i <= 1'b1;
        host_pool_req_opcode_i <= message.opcode;
        host_pool_req_snoop_id_i <= message.snoop_id;
        host_pool_req_data_i <= message.data;
        host_pool_req_poison_i <= message.poison;
        note_answer(message, now + 1);
      end else if (answer_jobs_q.size() != 0 && answer_jobs_q[0].cycle <= now + 1 &&
                   pool_host_active_o && !answers_held) begin
        // an answer goes ahead of any request
        script_message_t message;
        message = answer_jobs_q.pop_front();
        host_pool_req_valid_i <= 1'b1;
        host_pool_req_opcode_i <= message.opcode;
        host_pool_req_snoop_id_i <= message.snoop_id;
        host_pool_req_data_i <= message.data;
        host_pool_req_poison_i <= message.poison;
        note_answer(message, now + 1);
      end else if (host_enable && pool_host_active_o && ($urandom_range(99) < send_percent)) begin
        request_t request;
        bit read;
        bit ok;
        read = $urandom_range(99) < read_percent;
        request.opcode = random_opcode(read);
        if (force_opcode >= 0) request.opcode = OPCODE_W'(force_opcode);
        ok = host_ignore_credits || (read_class(request.opcode) && host_read_credits > 0) ||
            (write_class(request.opcode) && host_write_credits > 0);
        ok = ok && (host_unlimited || host_outstanding < MAX_OUTSTANDING);
        if (force_tag >= 0) begin
          request.tag = TAG_W'(force_tag);
        end else begin
          request.tag = TAG_W'($urandom);
          for (int unsigned step = 0; step < TAGS && host_tag_busy[request.tag]; step++) begin
            request.tag++;
          end
          ok = ok && !host_tag_busy[request.tag];
        end
        if (ok) begin
          request.line = random_line();
          request.data = {16{$urandom}};
          request.mask = {$urandom, $urandom};
          request.poison = $urandom_range(7) == 0;
          request.arrival = TIME_W'(now + 2);
          request.i0_cycle = now + 1;
          host_pool_req_valid_i <= 1'b1;
          host_pool_req_opcode_i <= request.opcode;
          host_pool_req_tag_i <= request.tag;
          host_pool_req_line_i <= request.line;
          host_pool_req_mask_i <= request.mask;
          host_pool_req_data_i <= request.data;
          host_pool_req_poison_i <= request.poison;
          if ((read_class(
                  request.opcode
              ) && host_read_credits == 0) || (write_class(
                  request.opcode
              ) && host_write_credits == 0) || opcode_unknown(
                  request.opcode
              ) || host_tag_busy[request.tag] || host_outstanding >= MAX_OUTSTANDING) begin
            // the offending message is discarded and the host stops behind it
            offender       = request;
            offender_valid = 1'b1;
            host_enable    = 1'b0;
          end else begin
            host_tag_busy[request.tag] = 1'b1;
            host_outstanding++;
            sent_q.push_back(request);
          end
          if (read_class(request.opcode) && host_read_credits > 0) host_read_credits--;
          if (write_class(request.opcode) && host_write_credits > 0) host_write_credits--;
          host_sent++;
          if (read_class(request.opcode)) host_sent_reads++;
        end
      end
    end
  end

  // extent table model: a lookup returns the entry two cycles later
  logic           lookup_valid_q  [2];
  extent_result_t lookup_result_q [2];
  logic           pending_q;
  int unsigned    pending_index_q;
  extent_entry_t  pending_entry_q;
  bit             pending_flip_q;

  assign extent_ingress_write_pending_i = pending_q;
  // a map write takes the port once the skid is empty, a spare stall holds an occupied skid
  // in a cycle with nothing in capture
  logic map_write;
  logic spare_stall_q;
  logic request_in_capture_q;

  assign map_write = pending_q && ingress_extent_idle_o;
  assign extent_ingress_stall_i = map_write ||
      (spare_stall_q && !ingress_extent_idle_o && !request_in_capture_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_stall_q <= 1'b0;
      request_in_capture_q <= 1'b0;
    end else begin
      spare_stall_q <= spare_stall_percent != 0 && $urandom_range(99) < spare_stall_percent;
      request_in_capture_q <= host_pool_req_valid_i;
      if (extent_ingress_stall_i && !ingress_extent_idle_o) held_stalls++;
    end
  end

  always_comb begin
    extent_ingress_result_i = lookup_valid_q[1] ? lookup_result_q[1] : extent_result_t'($urandom);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q[0] <= 1'b0;
      lookup_valid_q[1] <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      lookup_valid_q[1]  <= lookup_valid_q[0];
      lookup_result_q[1] <= lookup_result_q[0];
      lookup_valid_q[0]  <= ingress_extent_lookup_o.valid;
      if (ingress_extent_lookup_o.valid) begin
        lookup_result_q[0].entry <= map_q[ingress_extent_lookup_o.index];
        lookup_result_q[0].epoch <= epoch_q;
        if (sent_q.size() == 0) begin
          fail($sformatf(
               "lookup without an accepted request, index %0h fatal %0b cause %0d offender %0b tag %0h",
               ingress_extent_lookup_o.index,
               ingress_fatal_o,
               ingress_regs_state_o.cause,
               offender_valid,
               offender.tag
               ));
        end else begin
          request_t request;
          expect_t item;
          extent_entry_t entry;
          logic [POOL_LINE_W-1:0] pool_line;
          request = sent_q.pop_front();
          if (ingress_extent_lookup_o.index != request.line[HOST_LINE_W-1-:EXTENT_INDEX_W]) begin
            fail($sformatf(
                 "lookup index %0h, expected %0h",
                 ingress_extent_lookup_o.index,
                 request.line[HOST_LINE_W-1-:EXTENT_INDEX_W]
                 ));
          end
          entry = map_q[ingress_extent_lookup_o.index];
          pool_line = {entry.pool_extent, request.line[EXTENT_OFFSET_W-1:0]};
          item.request = request;
          item.epoch = epoch_q;
          item.channel = ref_channel(pool_line);
          item.channel_line = pool_line >> CHANNEL_BITS;
          item.error = ref_decode(request.opcode, entry);
          item.coherent = entry.coherent;
          if (item.error == ERR_NONE) begin
            if (!entry.valid) opcode_releasing_seen[request.opcode]++;
            else if (entry.coherent) opcode_coherent_seen[request.opcode]++;
            else opcode_plain_seen[request.opcode]++;
          end else begin
            error_seen[item.error]++;
          end
          if (item.error == ERR_NONE) begin
            channel_expect_q[item.channel].push_back(item);
            trigger_candidate_q.push_back('{request.arrival, pool_line});
          end else begin
            error_expect_q.push_back(item);
            drop_expect_q.push_back(epoch_q);
          end
        end
      end
      if (ingress_extent_lookup_o.valid && extent_ingress_stall_i) begin
        fail("lookup in a stall cycle");
      end
      // map write: waits for an empty skid, then takes the ram port for one cycle
      if (pending_q) pending_wait++;
      if (map_write) begin
        map_q[pending_index_q] <= pending_entry_q;
        if (pending_flip_q) epoch_q <= !epoch_q;
        pending_q <= 1'b0;
        map_writes++;
        if (pending_wait > max_pending_wait) max_pending_wait = pending_wait;
      end else if (!pending_q && map_write_percent != 0 && $urandom_range(
              999
          ) < map_write_percent) begin
        pending_q       <= 1'b1;
        pending_index_q <= $urandom_range(HOST_EXTENTS - 1);
        pending_entry_q <= random_entry();
        pending_flip_q  <= $urandom_range(1);
        pending_wait = 0;
      end
    end
  end

  // drop reports
  always @(posedge clk) begin
    if (rst_n && ingress_extent_drop_o.valid) begin
      if (drop_expect_q.size() == 0) fail("unexpected drop report");
      else if (drop_expect_q.pop_front() != ingress_extent_drop_o.epoch) fail("drop epoch");
    end
  end

  // arbiter model, checks each popped header against the reference decode
  logic [NUM_CHANNELS-1:0] pop_q;
  logic [NUM_CHANNELS-1:0] pick_q;
  logic [NUM_CHANNELS-1:0] head_valid;
  bit                      pop_immediate;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_head
    assign head_valid[c] = ingress_arbiter_head_o[c].valid;
  end

  // the real arbiter pops in the cycle it sees the head, the registered mode lags one cycle
  assign arbiter_ingress_pop_i = pop_immediate ? (head_valid & pick_q) : pop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q  <= '0;
      pick_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (arbiter_ingress_pop_i[c]) begin
          header_t header;
          header = ingress_arbiter_head_o[c].header;
          if (!ingress_arbiter_head_o[c].valid) begin
            fail($sformatf("pop of empty channel %0d", c));
          end else if (channel_expect_q[c].size() == 0) begin
            fail($sformatf("unexpected header on channel %0d tag %0h", c, header.tag));
          end else begin
            expect_t item;
            item = channel_expect_q[c].pop_front();
            if (header.opcode != item.request.opcode || header.tag != item.request.tag ||
                header.line != item.channel_line || header.arrival != item.request.arrival ||
                header.epoch != item.epoch || header.coherent != item.coherent ||
                header.lost != 1'b0) begin
              fail($sformatf(
                   "channel %0d header op %0d tag %0h line %0h arrival %0d epoch %0d coherent %0b, expected op %0d tag %0h line %0h arrival %0d epoch %0d coherent %0b",
                   c,
                   header.opcode,
                   header.tag,
                   header.line,
                   header.arrival,
                   header.epoch,
                   header.coherent,
                   item.request.opcode,
                   item.request.tag,
                   item.channel_line,
                   item.request.arrival,
                   item.epoch,
                   item.coherent
                   ));
            end
            popped++;
            if (read_class(header.opcode)) begin
              release_q.push_back('{now + $urandom_range(release_delay_max), header.tag});
            end else begin
              wdata_jobs_q[c].push_back('{now + $urandom_range(wdata_delay_max), header.slot, item
                                        });
            end
          end
        end
      end
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        bit present;
        // after a pop the next entry is there only if more was set
        present = arbiter_ingress_pop_i[c] ? ingress_arbiter_head_o[c].more :
            ingress_arbiter_head_o[c].valid;
        pop_q[c]  <= present && ($urandom_range(99) < pop_percent);
        pick_q[c] <= $urandom_range(99) < pop_percent;
      end
    end
  end

  // tracker model: reads the write data of popped writes, checks it two cycles later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_ingress_wdata_read_i <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        wdata_read_t read;
        read = '0;
        read.host = HOST_ID_W'($urandom);
        read.slot = DATA_SLOT_W'($urandom);
        read.owner = 1'($urandom);
        if (owner_check_q[c].size() != 0 && owner_check_q[c][0].due == now) begin
          owner_job_t job;
          job = owner_check_q[c].pop_front();
          if (ingress_tracker_wdata_o[c] !== job.expected) begin
            fail($sformatf("owner slot %0d of channel %0d", job.slot, c));
          end
          owner_checked++;
          owner_busy[c][job.slot] = 1'b0;
        end
        if (wdata_check_q[c].size() != 0 && wdata_check_q[c][0].due == now) begin
          wdata_job_t job;
          wdata_t expected;
          job = wdata_check_q[c].pop_front();
          expected.data = job.item.request.data;
          expected.mask = (job.item.request.opcode == OP_WRM) ? job.item.request.mask : '1;
          expected.poison = job.item.request.poison;
          if (ingress_tracker_wdata_o[c] !== expected) begin
            fail($sformatf("write data of tag %0h on channel %0d", job.item.request.tag, c));
          end
          wdata_checked++;
          release_q.push_back('{now + $urandom_range(release_delay_max), job.item.request.tag});
        end
        if (owner_jobs_q[c].size() != 0 && owner_jobs_q[c][0].due <= now) begin
          // owner slots go ahead of data slots on the one read port
          owner_job_t job;
          job = owner_jobs_q[c].pop_front();
          read.valid = 1'b1;
          read.host = HOST_ID_W'(HOST_ID);
          read.owner = 1'b1;
          read.slot = DATA_SLOT_W'(job.slot);
          job.due = now + 3;
          owner_check_q[c].push_back(job);
        end else if (wdata_jobs_q[c].size() != 0 && wdata_jobs_q[c][0].due <= now) begin
          wdata_job_t job;
          job = wdata_jobs_q[c].pop_front();
          read.valid = 1'b1;
          read.host = HOST_ID_W'(HOST_ID);
          read.owner = 1'b0;
          read.slot = job.slot;
          job.due = now + 3;
          wdata_check_q[c].push_back(job);
        end else if ($urandom_range(3) == 0) begin
          // a read for another host must leave this host's banks alone
          read.valid = 1'b1;
          read.host  = HOST_ID_W'(HOST_ID + 1);
        end
        tracker_ingress_wdata_read_i[c] <= read;
      end
    end
  end

  // response model: pops the error queue and releases tags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_ingress_error_pop_i <= 1'b0;
      response_ingress_release_i   <= '0;
    end else begin
      if (response_ingress_error_pop_i) begin
        if (!ingress_response_error_o.valid) begin
          fail("pop of an empty error queue");
        end else if (error_expect_q.size() == 0) begin
          fail("unexpected error response");
        end else begin
          expect_t item;
          item = error_expect_q.pop_front();
          if (ingress_response_error_o.tag != item.request.tag ||
              ingress_response_error_o.error != item.error) begin
            fail($sformatf(
                 "error tag %0h code %0d, expected tag %0h code %0d",
                 ingress_response_error_o.tag,
                 ingress_response_error_o.error,
                 item.request.tag,
                 item.error
                 ));
          end
          errors_seen++;
          release_q.push_back('{now + $urandom_range(release_delay_max), item.request.tag});
        end
      end
      response_ingress_error_pop_i <= ingress_response_error_o.valid &&
          !response_ingress_error_pop_i && ($urandom_range(
          99
      ) < error_pop_percent);
      response_ingress_release_i <= '0;
      if (response_ingress_release_i.valid) begin
        host_tag_busy[response_ingress_release_i.tag] = 1'b0;
        host_outstanding--;
      end
      if (!hold_releases && release_q.size() != 0 && release_q[0].due <= now) begin
        release_job_t job;
        job = release_q.pop_front();
        response_ingress_release_i.valid <= 1'b1;
        response_ingress_release_i.tag   <= job.tag;
      end
    end
  end

  // capture arm and triggers: a request that passes decode triggers four cycles after its I1
  // when the arm was high in each of those cycles and its host or line matches

  // the fields change only where the arm rises, after at least one cycle low
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_ingress_arm_i <= '0;
    end else if (!arm_enable) begin
      trace_ingress_arm_i.armed <= 1'b0;
    end else if (trace_ingress_arm_i.armed) begin
      trace_ingress_arm_i.armed <= $urandom_range(39) != 0;
    end else if ($urandom_range(3) == 0) begin
      trace_arm_t arm;
      logic [POOL_EXTENT_W-1:0] first;
      logic [POOL_EXTENT_W-1:0] second;
      first = map_q[$urandom_range(HOST_EXTENTS-1)].pool_extent;
      second = map_q[$urandom_range(HOST_EXTENTS-1)].pool_extent;
      arm.armed = 1'b1;
      arm.host_trigger = $urandom_range(2) == 0;
      arm.range_trigger = $urandom_range(1) == 0;
      arm.host_mask = 8'($urandom);
      arm.range_base = {(first < second) ? first : second, EXTENT_OFFSET_W'($urandom)};
      arm.range_limit = {(first < second) ? second : first, EXTENT_OFFSET_W'($urandom)};
      if ($urandom_range(9) == 0) arm.range_limit = arm.range_base;
      if (few_lines) begin
        // the range ends on lines in use, to hit both inclusive bounds
        arm.range_base = {
          map_q[$urandom_range(1)].pool_extent, EXTENT_OFFSET_W'($urandom_range(2)) << 4
        };
        arm.range_limit = arm.range_base + POOL_LINE_W'($urandom_range(1) << 4);
      end
      trace_ingress_arm_i <= arm;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      trigger_candidate_q.delete();
    end else begin
      bit expect_host;
      bit expect_range;
      bit armed_throughout;
      candidate_t candidate;
      expect_host = 1'b0;
      expect_range = 1'b0;
      armed_history[now%HISTORY] = trace_ingress_arm_i.armed;
      skid_history[now%HISTORY] = extent_ingress_stall_i && request_in_capture_q;
      if (trigger_candidate_q.size() != 0 &&
          trigger_candidate_q[0].arrival + TRIGGER_DELAY < now) begin
        fail("trigger candidate never checked");
        void'(trigger_candidate_q.pop_front());
      end
      if (trigger_candidate_q.size() != 0 &&
          trigger_candidate_q[0].arrival + TRIGGER_DELAY == now) begin
        candidate = trigger_candidate_q.pop_front();
        armed_throughout = 1'b1;
        for (longint unsigned at = now - TRIGGER_DELAY; at < now; at++) begin
          armed_throughout = armed_throughout && armed_history[at%HISTORY];
        end
        expect_host = trace_ingress_arm_i.host_trigger && trace_ingress_arm_i.host_mask[HOST_ID];
        expect_range = trace_ingress_arm_i.range_trigger &&
            (candidate.line >= trace_ingress_arm_i.range_base) &&
            (candidate.line <= trace_ingress_arm_i.range_limit);
        if (!armed_throughout) begin
          if (armed_history[(now-TRIGGER_DELAY)%HISTORY] && (expect_host || expect_range)) begin
            triggers_cut_by_arm++;
          end
          expect_host  = 1'b0;
          expect_range = 1'b0;
        end
        if (expect_host || expect_range) begin
          if (skid_history[(now-TRIGGER_DELAY)%HISTORY]) triggers_after_skid++;
          if (expect_host && expect_range) triggers_both++;
          else if (expect_host) triggers_host++;
          else triggers_range++;
        end
      end
      if (ingress_trace_trigger_o.host !== expect_host ||
          ingress_trace_trigger_o.range !== expect_range) begin
        fail($sformatf(
             "trigger host %0b range %0b, expected %0b %0b",
             ingress_trace_trigger_o.host,
             ingress_trace_trigger_o.range,
             expect_host,
             expect_range
             ));
      end else if ((expect_host || expect_range) &&
                   ingress_trace_trigger_o.arrival != candidate.arrival) begin
        fail($sformatf(
             "trigger arrival %0d, expected %0d", ingress_trace_trigger_o.arrival, candidate.arrival
             ));
      end
    end
  end

  // the entry behind each head, against the scoreboard's order
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_second
    always @(negedge clk) begin
      if (rst_n && ingress_arbiter_head_o[c].more && dut.g_channel[c].u_queue.storage_empty) begin
        pushed_second_seen[c]++;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (ingress_arbiter_head_o[c].more) begin
          if (channel_expect_q[c].size() < 2) begin
            fail($sformatf(
                 "channel %0d shows more with %0d entries expected", c, channel_expect_q[c].size()
                 ));
          end else begin
            bit same;
            same = channel_expect_q[c][1].channel_line == channel_expect_q[c][0].channel_line;
            if (ingress_arbiter_head_o[c].next_same_line !== same) begin
              fail($sformatf(
                   "channel %0d next_same_line %0b, expected %0b",
                   c,
                   ingress_arbiter_head_o[c].next_same_line,
                   same
                   ));
            end
            if (same) same_line_seen++;
            else other_line_seen++;
          end
        end
      end
    end
  end

  function automatic bit message_cause(input fatal_e cause);
    return cause inside {FATAL_CREDIT, FATAL_OPCODE, FATAL_TAG_BUSY, FATAL_OUTSTANDING,
                         FATAL_UNEXPECTED_ANSWER, FATAL_ANSWER_KIND};
  endfunction

  function automatic script_message_t make_answer(input snoop_plan_t plan, input bit legal);
    script_message_t message;
    message.opcode = plan.expects_data ? OP_SNP_DATA_ACK : OP_SNP_ACK;
    message.snoop_id = {plan.channel, plan.entry};
    message.data = {16{$urandom}};
    message.poison = $urandom_range(3) == 0;
    message.legal = legal;
    message.cycle = 0;
    return message;
  endfunction

  // an answer is at the port in the given cycle
  function automatic void note_answer(input script_message_t message, input longint unsigned cycle);
    logic        [CHANNEL_ID_W-1:0] channel;
    logic        [TRACKER_ID_W-1:0] entry;
    snoop_plan_t                    plan;
    channel = message.snoop_id[SNOOP_ID_W-1-:CHANNEL_ID_W];
    entry   = message.snoop_id[TRACKER_ID_W-1:0];
    if (!message.legal) begin
      // the offender: it and every message after it are discarded
      cause_cycle = cycle;
      return;
    end
    plan = snoop_plan_of[channel][entry];
    answer_expect_q.push_back('{cycle + 2, cycle, channel, entry, message.opcode == OP_SNP_DATA_ACK
                              });
    snoop_state[channel][entry] = SNOOP_ANSWERED;
    if (cycle - snoop_sent_at[channel][entry] == longint'(regs_ingress_snoop_timeout_i)) begin
      answers_at_limit++;
    end
    if (message.opcode == OP_SNP_DATA_ACK && plan.owner_slot_valid) begin
      owner_expected[channel][plan.owner_slot].poison = message.poison;
      owner_expected[channel][plan.owner_slot].mask   = '1;
      owner_expected[channel][plan.owner_slot].data   = message.data;
      if (owner_read_at_answer) begin
        // read in the cycle the answer reaches the tracker
        owner_jobs_q[channel].push_back('{cycle + 1, plan.owner_slot,
                                        owner_expected[channel][plan.owner_slot]});
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_ingress_snoop_i <= '0;
    end else begin
      snoop_sent_t sent;
      snoop_plan_t plan;
      bit found;
      sent  = '0;
      found = 1'b0;
      if (directed_snoop_q.size() != 0) begin
        plan  = directed_snoop_q.pop_front();
        found = 1'b1;
      end else if (snoop_percent != 0 && pool_host_active_o && !ingress_fatal_o &&
                   now > last_snoop_cycle && $urandom_range(
              99
          ) < snoop_percent) begin
        // one snoop in two cycles at most, so answers in order keep their planned bound
        for (int tries = 0; tries < 8 && !found; tries++) begin
          plan.channel = CHANNEL_ID_W'($urandom_range(NUM_CHANNELS - 1));
          plan.entry = TRACKER_ID_W'($urandom_range(TRACKERS - 1));
          found = snoop_state[plan.channel][plan.entry] == SNOOP_FREE &&
              snoop_free_at[plan.channel][plan.entry] <= now + 1;
        end
        if (found) begin
          plan.expects_data = 1'($urandom);
          plan.owner_slot_valid = 1'b0;
          plan.owner_slot = 1'b0;
          if (plan.expects_data && $urandom_range(3) != 0) begin
            for (int slot = OWNER_SLOTS - 1; slot >= 0; slot--) begin
              if (!owner_busy[plan.channel][slot]) begin
                plan.owner_slot_valid = 1'b1;
                plan.owner_slot = 1'(slot);
              end
            end
          end
        end
      end
      if (found) begin
        sent.valid = 1'b1;
        sent.channel = plan.channel;
        sent.entry = plan.entry;
        sent.answer.expects_data = plan.expects_data;
        sent.answer.owner_slot_valid = plan.owner_slot_valid;
        sent.answer.owner_slot = plan.owner_slot;
        last_snoop_cycle = now + 1;
        snoops_sent++;
        snoop_state[plan.channel][plan.entry]   = SNOOP_OUT;
        snoop_plan_of[plan.channel][plan.entry] = plan;
        snoop_sent_at[plan.channel][plan.entry] = now + 1;
        if (plan.owner_slot_valid) owner_busy[plan.channel][plan.owner_slot] = 1'b1;
        if (auto_answer) begin
          script_message_t message;
          longint unsigned cycle;
          message = make_answer(plan, 1'b1);
          cycle   = now + 1 + longint'($urandom_range(answer_delay_max, 1));
          if (cycle <= last_answer_cycle) cycle = last_answer_cycle + 1;
          message.cycle = cycle;
          last_answer_cycle = cycle;
          answer_jobs_q.push_back(message);
        end
      end
      response_ingress_snoop_i <= sent;
    end
  end

  // answers toward the tracker, against the answers at the port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_first = 0;
    end else begin
      longint unsigned must_discard_from;
      longint unsigned may_discard_from;
      bit fatal_known;
      if (!ingress_fatal_o) fatal_first = 0;
      if (ingress_fatal_o && fatal_first == 0) begin
        fatal_first = now;
        // snoops not answered count as answered, and their owner slots free
        for (int c = 0; c < MAX_CHANNELS; c++) begin
          for (int e = 0; e < TAGS; e++) begin
            if (snoop_state[c][e] == SNOOP_OUT) begin
              snoop_state[c][e]   = SNOOP_FREE;
              snoop_free_at[c][e] = now + 2;
              if (snoop_plan_of[c][e].owner_slot_valid) begin
                owner_busy[c][snoop_plan_of[c][e].owner_slot] = 1'b0;
              end
            end
          end
        end
      end
      fatal_known = fatal_first != 0;
      // a message cause's fatal cycle is two cycles ahead of the flag, the others one
      must_discard_from = message_cause(ingress_regs_state_o.cause) ? fatal_first - 2 : fatal_first;
      may_discard_from = message_cause(ingress_regs_state_o.cause) ? fatal_first - 2 :
          fatal_first - 1;
      if (ingress_tracker_answer_o.valid) begin
        answer_expect_t item;
        if (answer_expect_q.size() == 0) begin
          fail("answer toward the tracker without one at the port");
        end else begin
          snoop_plan_t plan;
          item = answer_expect_q.pop_front();
          plan = snoop_plan_of[item.channel][item.entry];
          if (item.due != now || ingress_tracker_answer_o.channel != item.channel ||
              ingress_tracker_answer_o.entry != item.entry ||
              ingress_tracker_answer_o.data != item.data) begin
            fail($sformatf(
                 "answer %0d:%0h data %0b at %0d, expected %0d:%0h data %0b at %0d",
                 ingress_tracker_answer_o.channel,
                 ingress_tracker_answer_o.entry,
                 ingress_tracker_answer_o.data,
                 now,
                 item.channel,
                 item.entry,
                 item.data,
                 item.due
                 ));
          end
          if (fatal_known && item.port_cycle >= must_discard_from) begin
            fail($sformatf("answer at the port in %0d passed after the fatal cycle", item.port_cycle
                 ));
          end
          answers_checked++;
          snoop_state[item.channel][item.entry]   = SNOOP_FREE;
          snoop_free_at[item.channel][item.entry] = now + 2;
          if (item.data && plan.owner_slot_valid && !owner_read_at_answer) begin
            owner_jobs_q[item.channel].push_back('{now + longint'($urandom_range(6)),
                                                 plan.owner_slot,
                                                 owner_expected[item.channel][plan.owner_slot]});
          end
        end
      end else if (answer_expect_q.size() != 0 && answer_expect_q[0].due <= now) begin
        answer_expect_t item;
        snoop_plan_t plan;
        item = answer_expect_q.pop_front();
        plan = snoop_plan_of[item.channel][item.entry];
        if (fatal_known && item.port_cycle >= may_discard_from) begin
          answers_discarded++;
          snoop_state[item.channel][item.entry]   = SNOOP_FREE;
          snoop_free_at[item.channel][item.entry] = now + 2;
          if (plan.owner_slot_valid) owner_busy[item.channel][plan.owner_slot] = 1'b0;
        end else begin
          fail($sformatf(
               "no answer toward the tracker for %0d:%0h at the port in %0d",
               item.channel,
               item.entry,
               item.port_cycle
               ));
        end
      end
    end
  end

  // filter walks: every channel reports the fatal walk some cycles after its request
  int unsigned     walk_pulses;
  int unsigned     walk_quiet;
  longint unsigned walk_done_due     [NUM_CHANNELS];
  int unsigned     walk_reports_left;
  longint unsigned clearing_fall_at;
  bit              clearing_expected;
  bit              fatal_seen_q;
  longint unsigned walk_episodes;
  longint unsigned walk_noise;
  bit              snoop_held_next;
  bit              fall_scheduled;
  longint unsigned held_cycles;

  function automatic bit requests_pending();
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (channel_expect_q[c].size() != 0) return 1'b1;
    end
    if (drop_expect_q.size() != 0) return 1'b1;
    foreach (sent_q[index]) begin
      if (sent_q[index].i0_cycle < cause_cycle) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_ingress_walk_done_i <= '0;
      response_ingress_snoop_held_i <= 1'b0;
      fall_scheduled = 1'b0;
      walk_pulses = 0;
      walk_quiet = 0;
      walk_reports_left = 0;
      clearing_expected = 1'b0;
      clearing_fall_at = 0;
      fatal_seen_q = 1'b0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) walk_done_due[c] = 0;
    end else begin
      walk_done_t [NUM_CHANNELS-1:0] done;
      if (clearing_fall_at == now) clearing_expected = 1'b0;
      if (ingress_fatal_o && !fatal_seen_q) begin
        clearing_expected = 1'b1;
        fall_scheduled = 1'b0;
        walk_pulses = 0;
        walk_quiet = 0;
      end
      if (!ingress_fatal_o && fatal_seen_q) begin
        walk_episodes++;
        if (walk_pulses != 1)
          fail($sformatf("%0d walk requests in one fatal episode", walk_pulses));
        if (clearing_expected) fail("restart while clearing");
      end
      fatal_seen_q = ingress_fatal_o;
      if (ingress_regs_state_o.clearing !== clearing_expected) begin
        fail($sformatf(
             "clearing %0b, expected %0b", ingress_regs_state_o.clearing, clearing_expected));
      end
      if (ingress_filter_fatal_walk_o) begin
        if (!ingress_fatal_o) fail("walk requested while not fatal");
        if (walk_pulses != 0) fail("second walk request in one fatal episode");
        if (requests_pending()) fail("walk requested before every earlier request left");
        walk_pulses++;
        walk_reports_left = NUM_CHANNELS;
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          walk_done_due[c] = now + longint'($urandom_range(30, 1));
        end
      end
      if (ingress_fatal_o && walk_pulses == 0 && !requests_pending()) walk_quiet++;
      else walk_quiet = 0;
      if (walk_quiet > 3) begin
        fail("walk not requested once every earlier request had left");
        walk_quiet = 0;
      end
      done = '0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (walk_done_due[c] != 0 && walk_done_due[c] <= now + 1 && !walk_done_hold) begin
          done[c].valid = 1'b1;
          done[c].reason = WALK_FATAL;
          done[c].host = HOST_ID_W'(HOST_ID);
          walk_done_due[c] = 0;
          walk_reports_left--;
        end else if ($urandom_range(39) == 0) begin
          // reports of other walks leave clearing alone
          done[c].valid = 1'b1;
          if ($urandom_range(1) == 0) begin
            done[c].reason = WALK_FATAL;
            done[c].host   = HOST_ID_W'(HOST_ID + 1 + $urandom_range(MAX_HOSTS - 2));
          end else begin
            done[c].reason = walk_reason_e'($urandom_range(1) ? 3'd1 : 3'(3 + $urandom_range(1)));
            done[c].host   = HOST_ID_W'(HOST_ID);
          end
          walk_noise++;
        end
      end
      filter_ingress_walk_done_i <= done;

      // Snoops to the host come and go in normal traffic, so the held input is noise outside
      // clearing. Clearing ends two cycles after the last report and the held input are both
      // seen low.
      snoop_held_next = snoop_hold || ($urandom_range(3) == 0);
      response_ingress_snoop_held_i <= snoop_held_next;
      if (clearing_expected && snoop_held_next && walk_pulses != 0) held_cycles++;
      if (clearing_expected && !fall_scheduled && walk_pulses != 0 && walk_reports_left == 0 &&
          !snoop_held_next) begin
        clearing_fall_at = now + 2;
        fall_scheduled = 1'b1;
      end
    end
  end

  // helpers
  function automatic bit any_head();
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (ingress_arbiter_head_o[c].valid) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drained(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((ingress_regs_state_o.outstanding != 0 || release_q.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail("requests did not drain");
  endtask

  task automatic set_defaults();
    send_percent        = 70;
    pop_percent         = 60;
    error_pop_percent   = 50;
    release_delay_max   = 20;
    wdata_delay_max     = 8;
    map_write_percent   = 0;
    spare_stall_percent = 0;
    read_percent        = 50;
    focus_one_channel   = 1'b0;
    few_lines           = 1'b0;
    arm_enable          = 1'b0;
    pop_immediate       = 1'b0;
    clean_map           = 1'b0;
    hold_releases       = 1'b0;
    host_ignore_credits = 1'b0;
    host_unlimited      = 1'b0;
    host_enable         = 1'b0;
    force_opcode        = -1;
    force_tag           = -1;
    snoop_percent       = 0;
    answer_delay_max    = 20;
    auto_answer         = 1'b1;
    answers_held        = 1'b0;
    walk_done_hold      = 1'b1;
    snoop_hold          = 1'b0;
    coherent_percent    = 50;
  endtask

  task automatic check_empty(input string phase);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (channel_expect_q[c].size() != 0) fail($sformatf("%s: channel %0d not drained", phase, c));
      if (ingress_arbiter_head_o[c].valid) fail($sformatf("%s: head %0d still valid", phase, c));
    end
    if (error_expect_q.size() != 0) fail($sformatf("%s: errors not drained", phase));
    if (sent_q.size() != 0) fail($sformatf("%s: accepted requests never looked up", phase));
  endtask

  // a fatal cause, then drain, a refused and an accepted restart
  task automatic expect_fatal(input fatal_e cause, input string phase);
    int unsigned waited;
    waited = 0;
    while (!ingress_fatal_o && waited < 300) begin
      @(posedge clk);
      waited++;
    end
    host_enable = 1'b0;
    if (!ingress_fatal_o) begin
      fail($sformatf("%s: port did not go fatal", phase));
      return;
    end
    if (ingress_regs_state_o.cause != cause) begin
      fail($sformatf("%s: cause %0d, expected %0d", phase, ingress_regs_state_o.cause, cause));
    end
    pop_percent = 60;
    // messages on the port from the fatal cycle on are discarded
    for (int index = sent_q.size() - 1; index >= 0; index--) begin
      if (sent_q[index].i0_cycle >= cause_cycle) begin
        host_tag_busy[sent_q[index].tag] = 1'b0;
        host_outstanding--;
        sent_q.delete(index);
      end
    end
    cause_cycle = '1;
    cycles(1);
    if (pool_host_active_o) fail($sformatf("%s: active while fatal", phase));
    // a later cause never replaces the first
    response_ingress_timeout_i <= 1'b1;
    cycles(1);
    response_ingress_timeout_i <= 1'b0;
    cycles(2);
    if (ingress_regs_state_o.cause != cause) fail($sformatf("%s: cause replaced", phase));
    credit_pulses = 0;
    // restart while requests are outstanding is ignored
    hold_releases = 1'b1;
    cycles(30);
    if (ingress_regs_state_o.outstanding != 0) begin
      regs_ingress_restart_i <= 1'b1;
      cycles(1);
      regs_ingress_restart_i <= 1'b0;
      cycles(2);
      if (!ingress_fatal_o) fail($sformatf("%s: restart taken with requests outstanding", phase));
    end
    hold_releases = 1'b0;
    wait_drained(5000);
    check_empty(phase);
    if (credit_pulses != 0) fail($sformatf("%s: credits returned while fatal", phase));
    // the filters still name the host until every channel has reported its walk
    cycles(4);
    if (!ingress_regs_state_o.clearing)
      fail($sformatf("%s: not clearing before the reports", phase));
    regs_ingress_restart_i <= 1'b1;
    cycles(1);
    regs_ingress_restart_i <= 1'b0;
    cycles(2);
    if (!ingress_fatal_o) fail($sformatf("%s: restart taken while clearing", phase));
    // a snoop to the host still queued or staged keeps clearing after every walk has reported
    snoop_hold = 1'b1;
    walk_done_hold = 1'b0;
    waited = 0;
    while ((walk_pulses == 0 || walk_reports_left != 0) && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    cycles(4);
    if (!ingress_regs_state_o.clearing)
      fail($sformatf("%s: clearing ended while a snoop was held", phase));
    regs_ingress_restart_i <= 1'b1;
    cycles(1);
    regs_ingress_restart_i <= 1'b0;
    cycles(2);
    if (!ingress_fatal_o) fail($sformatf("%s: restart taken while a snoop was held", phase));
    snoop_hold = 1'b0;
    waited = 0;
    while (ingress_regs_state_o.clearing && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (ingress_regs_state_o.clearing) fail($sformatf("%s: clearing never ended", phase));
    walk_done_hold = 1'b1;
    regs_ingress_restart_i <= 1'b1;
    cycles(1);
    regs_ingress_restart_i <= 1'b0;
    cycles(2);
    if (ingress_fatal_o || ingress_regs_state_o.cause != FATAL_NONE) begin
      fail($sformatf("%s: restart not taken", phase));
    end
    if (!pool_host_active_o) fail($sformatf("%s: not active after restart", phase));
    offender_valid = 1'b0;
    cycles(20);
    $display("%s: fatal with cause %0d, drained, restarted", phase, cause);
    if (host_read_credits != regs_ingress_config_i.read_credits ||
        host_write_credits != regs_ingress_config_i.write_credits) begin
      fail($sformatf(
           "%s: credits after restart %0d %0d", phase, host_read_credits, host_write_credits));
    end
  endtask

  // the port target is one line per cycle, the window edge may cost one request
  task automatic measure_rate(input bit one_channel, input int unsigned reads, input bit immediate,
                              input int unsigned least, input string phase);
    longint unsigned start;
    set_defaults();
    focus_one_channel = one_channel;
    clean_map = 1'b1;
    coherent_percent = 100;
    map_randomize();
    send_percent = 100;
    pop_percent = 100;
    read_percent = reads;
    release_delay_max = 2;
    wdata_delay_max = 0;
    pop_immediate = immediate;
    host_enable = 1'b1;
    cycles(200);
    start = popped;
    cycles(1000);
    $display("%s: %0d requests in 1000 cycles", phase, popped - start);
    if (popped - start < least) fail($sformatf("%s: below %0d requests", phase, least));
    host_enable = 1'b0;
    cycles(20);
    wait_drained(5000);
    check_empty(phase);
    pop_immediate = 1'b0;
    clean_map = 1'b0;
  endtask

  task automatic run_random(input int unsigned count, input string phase);
    longint unsigned start;
    start = popped + errors_seen;
    host_enable = 1'b1;
    while (popped + errors_seen - start < count) @(posedge clk);
    host_enable = 1'b0;
    cycles(20);
    wait_drained(20000);
    check_empty(phase);
    $display("%s: %0d requests, %0d popped, %0d errors, %0d write data checked", phase,
             popped + errors_seen - start, popped, errors_seen, wdata_checked);
  endtask

  // directed snoops and answers, queued between clock edges so the drivers take them in order
  function automatic snoop_plan_t free_snoop(input bit expects_data, input bit owner_slot_valid);
    snoop_plan_t plan;
    for (int tries = 0; tries < 1000; tries++) begin
      plan.channel = CHANNEL_ID_W'($urandom_range(NUM_CHANNELS - 1));
      plan.entry   = TRACKER_ID_W'($urandom_range(TRACKERS - 1));
      if (snoop_state[plan.channel][plan.entry] == SNOOP_FREE &&
          snoop_free_at[plan.channel][plan.entry] <= now && !(owner_slot_valid &&
          owner_busy[plan.channel][0] && owner_busy[plan.channel][1])) begin
        break;
      end
    end
    plan.expects_data = expects_data;
    plan.owner_slot_valid = owner_slot_valid;
    plan.owner_slot = owner_busy[plan.channel][0];
    return plan;
  endfunction

  task automatic snoop_now(input snoop_plan_t plan);
    @(negedge clk);
    directed_snoop_q.push_back(plan);
  endtask

  task automatic script_now(input script_message_t message);
    @(negedge clk);
    script_q.push_back(message);
  endtask

  task automatic wait_answers(input int unsigned limit, input string phase);
    int unsigned waited;
    waited = 0;
    while ((answer_jobs_q.size() != 0 || answer_expect_q.size() != 0 || script_q.size() != 0 ||
            directed_snoop_q.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("%s: answers did not drain", phase));
    cycles(12);
  endtask

  // A legal answer, then the offender, then a legal answer that must be discarded.
  task automatic answer_fatal(input int unsigned variant, input fatal_e cause, input string phase);
    snoop_plan_t     earlier;
    snoop_plan_t     target;
    snoop_plan_t     later;
    script_message_t offender_message;
    set_defaults();
    auto_answer  = 1'b0;
    host_enable  = 1'b1;
    send_percent = 40;
    cycles(20);
    earlier = free_snoop(1'b1, 1'b1);
    snoop_now(earlier);
    later = free_snoop(1'b1, 1'b0);
    snoop_now(later);
    target = free_snoop(variant == 5, 1'b0);
    if (variant == 3) begin
      // an outstanding snoop whose entry plus TRACKERS still fits the entry field
      while (32'(target.entry) + TRACKERS > 255) target = free_snoop(1'b0, 1'b0);
    end
    if (variant != 0 && variant != 4) snoop_now(target);
    cycles(3);
    offender_message = make_answer(target, 1'b0);
    case (variant)
      0, 1: ;
      2: begin
        script_now(make_answer(target, 1'b1));
        cycles(8);
      end
      3: offender_message.snoop_id = {target.channel, TRACKER_ID_W'(32'(target.entry) + TRACKERS)};
      4: ;
      7:
      offender_message.snoop_id = {CHANNEL_ID_W'(32'(target.channel) + NUM_CHANNELS), target.entry};
      5: offender_message.opcode = OP_SNP_ACK;
      default: offender_message.opcode = OP_SNP_DATA_ACK;
    endcase
    script_now(make_answer(earlier, 1'b1));
    // the second answer follows the first in the next cycle
    if (variant == 1) script_q.push_back(make_answer(target, 1'b1));
    script_q.push_back(offender_message);
    script_q.push_back(make_answer(later, 1'b1));
    if (variant == 4) begin
      // the offender is at the port in the cycle of its snoop
      @(negedge clk);
      directed_snoop_q.push_back(target);
    end
    expect_fatal(cause, phase);
    wait_answers(200, phase);
  endtask


  // a second port built without the filter
  logic                               plain_valid;
  logic            [    OPCODE_W-1:0] plain_opcode;
  logic            [       TAG_W-1:0] plain_tag;
  logic            [ HOST_LINE_W-1:0] plain_line;
  logic            [  SNOOP_ID_W-1:0] plain_snoop_id;
  logic                               plain_read_credit;
  logic                               plain_write_credit;
  logic                               plain_active;
  logic                               plain_restart;
  extent_lookup_t                     plain_lookup;
  extent_result_t                     plain_result;
  extent_entry_t                      plain_map           [4];
  logic                               plain_lookup_valid_q[2];
  logic            [             1:0] plain_lookup_index_q[2];
  queue_head_t     [NUM_CHANNELS-1:0] plain_head;
  logic            [NUM_CHANNELS-1:0] plain_pop;
  error_response_t                    plain_error;
  logic                               plain_error_pop;
  tag_release_t                       plain_release;
  logic                               plain_fatal;
  host_state_t                        plain_state;
  answer_t                            plain_answer;
  logic                               plain_walk;
  int unsigned                        plain_read_credits;
  int unsigned                        plain_write_credits;
  error_response_t                    plain_errors_q      [$];
  header_t                            plain_headers_q     [$];
  logic            [       TAG_W-1:0] plain_release_q     [$];

  edg_ingress #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .HOST_ID     (HOST_ID),
      .TRACKERS    (TRACKERS),
      .COHERENT    (1'b0)
  ) dut_plain (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .host_pool_req_valid_i             (plain_valid),
      .host_pool_req_opcode_i            (plain_opcode),
      .host_pool_req_tag_i               (plain_tag),
      .host_pool_req_line_i              (plain_line),
      .host_pool_req_mask_i              ('0),
      .host_pool_req_data_i              ('0),
      .host_pool_req_poison_i            (1'b0),
      .host_pool_req_snoop_id_i          (plain_snoop_id),
      .pool_host_read_credit_o           (plain_read_credit),
      .pool_host_write_credit_o          (plain_write_credit),
      .host_pool_link_up_i               (1'b1),
      .pool_host_active_o                (plain_active),
      .regs_ingress_config_i             (regs_ingress_config_i),
      .regs_ingress_trace_base_i         ('0),
      .regs_ingress_restart_i            (plain_restart),
      .regs_ingress_time_i               (regs_ingress_time_i),
      .ingress_extent_lookup_o           (plain_lookup),
      .extent_ingress_result_i           (plain_result),
      .ingress_extent_drop_o             (),
      .extent_ingress_write_pending_i    (1'b0),
      .extent_ingress_stall_i            (1'b0),
      .ingress_extent_idle_o             (),
      .extent_ingress_init_done_i        (extent_ingress_init_done_i),
      .ingress_arbiter_head_o            (plain_head),
      .arbiter_ingress_pop_i             (plain_pop),
      .trace_ingress_arm_i               ('0),
      .ingress_trace_trigger_o           (),
      .tracker_ingress_wdata_read_i      ('0),
      .ingress_tracker_wdata_o           (),
      .ingress_response_error_o          (plain_error),
      .response_ingress_error_pop_i      (plain_error_pop),
      .response_ingress_release_i        (plain_release),
      .response_ingress_credit_overflow_i(1'b0),
      .response_ingress_timeout_i        (1'b0),
      .ingress_fatal_o                   (plain_fatal),
      .ingress_qos_backpressed_o         (),
      .ingress_regs_state_o              (plain_state),
      .ingress_regs_request_o            (),
      .response_ingress_snoop_i          ('0),
      .ingress_tracker_answer_o          (plain_answer),
      .regs_ingress_snoop_timeout_i      (TIMEOUT_W'(1)),
      .ingress_filter_fatal_walk_o       (plain_walk),
      .filter_ingress_walk_done_i        ('0),
      .response_ingress_snoop_held_i     (1'b1)
  );

  // its extent table, arbiter and response side
  always_comb begin
    plain_result = '0;
    if (plain_lookup_valid_q[1]) plain_result.entry = plain_map[plain_lookup_index_q[1]];
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) plain_pop[c] = plain_head[c].valid;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_lookup_valid_q[0] <= 1'b0;
      plain_lookup_valid_q[1] <= 1'b0;
      plain_error_pop <= 1'b0;
      plain_release <= '0;
      plain_read_credits  = 0;
      plain_write_credits = 0;
    end else begin
      plain_lookup_valid_q[0] <= plain_lookup.valid;
      plain_lookup_index_q[0] <= plain_lookup.index[1:0];
      plain_lookup_valid_q[1] <= plain_lookup_valid_q[0];
      plain_lookup_index_q[1] <= plain_lookup_index_q[0];
      plain_read_credits += plain_read_credit;
      plain_write_credits += plain_write_credit;
      if (!plain_active) begin
        plain_read_credits  = 0;
        plain_write_credits = 0;
      end
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (plain_pop[c]) begin
          plain_headers_q.push_back(plain_head[c].header);
          plain_release_q.push_back(plain_head[c].header.tag);
        end
      end
      if (plain_error_pop) begin
        plain_errors_q.push_back(plain_error);
        plain_release_q.push_back(plain_error.tag);
      end
      plain_error_pop <= plain_error.valid && !plain_error_pop;
      plain_release   <= '0;
      if (plain_release_q.size() != 0) begin
        plain_release.valid <= 1'b1;
        plain_release.tag   <= plain_release_q.pop_front();
      end
      if (plain_walk) fail("walk requested without the filter");
      if (plain_state.clearing) fail("clearing without the filter");
      if (plain_answer.valid) fail("answer passed without the filter");
    end
  end

  task automatic plain_send(input logic [OPCODE_W-1:0] opcode, input logic [TAG_W-1:0] tag,
                            input logic [1:0] index);
    int unsigned waited;
    waited = 0;
    while ((read_class(
        opcode
    ) ? plain_read_credits : plain_write_credits) == 0 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    @(posedge clk);
    plain_valid <= 1'b1;
    plain_opcode <= opcode;
    plain_tag <= tag;
    plain_line <= {EXTENT_INDEX_W'(index), EXTENT_OFFSET_W'($urandom)};
    plain_snoop_id <= SNOOP_ID_W'($urandom);
    if (read_class(opcode)) plain_read_credits--;
    if (write_class(opcode)) plain_write_credits--;
    @(posedge clk);
    plain_valid <= 1'b0;
  endtask

  task automatic plain_port();
    int unsigned sent;
    int unsigned waited;
    error_e      expected_error[$];
    bit          expected_pass [$];
    // a valid entry, a releasing-looking entry, an entry not valid, a valid one with the bit
    plain_map[0] = '{1'b1, 1'b1, 1'b1, 1'b0, 12'h021};
    plain_map[1] = '{1'b0, 1'b1, 1'b1, 1'b1, 12'h022};
    plain_map[2] = '{1'b0, 1'b1, 1'b1, 1'b0, 12'h023};
    plain_map[3] = '{1'b1, 1'b1, 1'b1, 1'b1, 12'h024};
    sent = 0;
    for (int op = 0; op < 7; op++) begin
      for (int index = 0; index < 4; index++) begin
        plain_send(OPCODE_W'(op), TAG_W'(sent), 2'(index));
        sent++;
        if (index == 1 || index == 2) begin
          expected_pass.push_back(1'b0);
          expected_error.push_back(ERR_UNMAPPED);
        end else if (op >= 3) begin
          expected_pass.push_back(1'b0);
          expected_error.push_back(ERR_NOT_COHERENT);
        end else begin
          expected_pass.push_back(1'b1);
        end
      end
    end
    cycles(40);
    foreach (expected_error[index]) begin
      if (plain_errors_q.size() == 0) begin
        fail("without the filter: an error response is missing");
        break;
      end
      if (plain_errors_q[0].error != expected_error[index]) begin
        fail($sformatf(
             "without the filter: tag %0h error %0d, expected %0d",
             plain_errors_q[0].tag,
             plain_errors_q[0].error,
             expected_error[index]
             ));
      end
      void'(plain_errors_q.pop_front());
    end
    if (plain_headers_q.size() != 6) begin
      fail($sformatf("without the filter: %0d requests enqueued, expected 6", plain_headers_q.size()
           ));
    end
    foreach (plain_headers_q[index]) begin
      if (plain_headers_q[index].coherent) fail("without the filter: header marked coherent");
    end
    // every answer is unexpected, the restart needs no walk
    @(posedge clk);
    plain_valid  <= 1'b1;
    plain_opcode <= OP_SNP_ACK;
    @(posedge clk);
    plain_valid <= 1'b0;
    cycles(4);
    if (!plain_fatal || plain_state.cause != FATAL_UNEXPECTED_ANSWER) begin
      fail($sformatf(
           "without the filter: answer gave fatal %0b cause %0d", plain_fatal, plain_state.cause));
    end
    waited = 0;
    while (plain_state.outstanding != 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    plain_restart <= 1'b1;
    @(posedge clk);
    plain_restart <= 1'b0;
    cycles(3);
    if (plain_fatal) fail("without the filter: restart refused");
    $display("without the filter: %0d requests, decode and answer checked", sent);
  endtask

  // tests
  int unsigned latency;
  int unsigned accepted_in_window;
  localparam int UNKNOWN_OPCODES[7] = '{7, 10, 11, 12, 13, 14, 15};
  localparam int SNOOP_LIMITS[5] = '{1, 2, 3, 7, 40};

  initial begin
    errors = 0;
    now = 0;
    popped = 0;
    errors_seen = 0;
    wdata_checked = 0;
    credit_pulses = 0;
    max_pending_wait = 0;
    pending_wait = 0;
    map_writes = 0;
    held_stalls = 0;
    host_outstanding = 0;
    host_sent = 0;
    host_sent_reads = 0;
    offender_valid = 1'b0;
    last_read_pulse = 0;
    triggers_host = 0;
    triggers_range = 0;
    triggers_both = 0;
    triggers_cut_by_arm = 0;
    triggers_after_skid = 0;
    same_line_seen = 0;
    other_line_seen = 0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) pushed_second_seen[c] = 0;
    cause_cycle = '1;
    epoch_q = 1'b0;
    last_answer_cycle = 0;
    last_snoop_cycle = 0;
    snoops_sent = 0;
    answers_checked = 0;
    owner_checked = 0;
    answers_at_limit = 0;
    answers_discarded = 0;
    owner_read_at_answer = 1'b0;
    walk_episodes = 0;
    walk_noise = 0;
    held_cycles = 0;
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      for (int e = 0; e < TAGS; e++) begin
        snoop_state[c][e]   = SNOOP_FREE;
        snoop_free_at[c][e] = 0;
        snoop_sent_at[c][e] = 0;
      end
      for (int slot = 0; slot < OWNER_SLOTS; slot++) owner_busy[c][slot] = 1'b0;
    end
    for (int op = 0; op < 16; op++) begin
      opcode_plain_seen[op] = 0;
      opcode_coherent_seen[op] = 0;
      opcode_releasing_seen[op] = 0;
    end
    for (int code = 0; code < 8; code++) error_seen[code] = 0;
    regs_ingress_snoop_timeout_i = TIMEOUT_W'(1000);
    host_pool_req_snoop_id_i = '0;
    plain_valid = 1'b0;
    plain_restart = 1'b0;
    plain_opcode = '0;
    plain_tag = '0;
    plain_line = '0;
    plain_snoop_id = '0;
    for (int unsigned tag = 0; tag < TAGS; tag++) host_tag_busy[tag] = 1'b0;
    set_defaults();
    map_randomize();
    rst_n = 1'b0;
    host_pool_link_up_i = 1'b1;
    regs_ingress_config_i = '0;
    regs_ingress_config_i.read_credits = CREDIT_W'(8);
    regs_ingress_config_i.write_credits = CREDIT_W'(8);
    trace_base = TRACE_BASE;
    regs_ingress_trace_base_i = TRACE_BASE;
    regs_ingress_restart_i = 1'b0;
    extent_ingress_init_done_i = 1'b0;
    response_ingress_credit_overflow_i = 1'b0;
    response_ingress_timeout_i = 1'b0;
    host_pool_req_mask_i = '0;
    host_pool_req_poison_i = 1'b0;
    cycles(5);
    rst_n = 1'b1;

    // nothing before the map clear ends
    cycles(50);
    if (pool_host_active_o || credit_pulses != 0) fail("credits before init done");
    extent_ingress_init_done_i <= 1'b1;
    cycles(20);
    if (host_read_credits != 8 || host_write_credits != 8) begin
      fail($sformatf("initial credits %0d %0d", host_read_credits, host_write_credits));
    end

    // port to queue head, one read on an idle port
    pop_percent  = 0;
    send_percent = 100;
    read_percent = 100;
    for (int unsigned index = 0; index < HOST_EXTENTS; index++) begin
      map_q[index].valid = 1'b1;
      map_q[index].read = 1'b1;
      map_q[index].write = 1'b1;
      map_q[index].coherent = 1'b1;
      map_q[index].pool_extent = 12'h010 + POOL_EXTENT_W'(index);
    end
    @(posedge clk);
    host_enable <= 1'b1;
    @(posedge clk);
    host_enable <= 1'b0;
    latency = 0;
    while (!any_head() && latency < 20) begin
      @(posedge clk);
      latency++;
    end
    // the message is on the port in the cycle after the enable, reads here lag one cycle
    latency = latency - 1;
    $display("port to queue head: %0d cycles", latency);
    if (latency != 5) fail($sformatf("port to queue head took %0d cycles", latency));
    pop_percent = 100;
    wait_drained(1000);
    check_empty("latency");

    // random traffic with map writes and stalls
    set_defaults();
    map_randomize();
    map_write_percent   = 20;
    spare_stall_percent = 30;
    run_random(3000, "random");
    $display("map writes %0d, longest wait for an empty skid %0d cycles, %0d stalls on a held skid",
             map_writes, max_pending_wait, held_stalls);
    if (held_stalls == 0) fail("no stall on an occupied skid");
    if (map_writes == 0) fail("no map write was made");

    // heavy traffic, slow arbiter, full queues
    set_defaults();
    map_randomize();
    send_percent = 100;
    pop_percent = 10;
    wdata_delay_max = 40;
    map_write_percent = 5;
    run_random(2000, "backpressure");

    // one channel at full link rate
    measure_rate(1'b1, 100, 1'b0, 0, "one channel, reads, arbiter pops a cycle late");
    measure_rate(1'b1, 100, 1'b1, 999, "one channel, reads");
    measure_rate(1'b1, 0, 1'b1, 0, "one channel, writes");
    measure_rate(1'b1, 50, 1'b1, 0, "one channel, reads and writes");
    measure_rate(1'b0, 50, 1'b1, 0, "every channel, reads and writes");

    // one channel, slow arbiter, full shares
    set_defaults();
    focus_one_channel = 1'b1;
    map_randomize();
    send_percent = 100;
    pop_percent = 15;
    wdata_delay_max = 30;
    map_write_percent = 10;
    run_random(1500, "one channel, slow arbiter");

    // capture triggers under map writes, with the arm rising and falling
    set_defaults();
    map_randomize();
    arm_enable = 1'b1;
    map_write_percent = 40;
    send_percent = 90;
    run_random(6000, "capture triggers");
    arm_enable = 1'b0;
    $display("triggers: host %0d, range %0d, both %0d, %0d after the skid, %0d cut by the arm",
             triggers_host, triggers_range, triggers_both, triggers_after_skid,
             triggers_cut_by_arm);
    if (triggers_host == 0 || triggers_range == 0 || triggers_both == 0 ||
        triggers_after_skid == 0 || triggers_cut_by_arm == 0) begin
      fail("a trigger case was not reached");
    end

    // answers between requests, with data into the owner slots
    set_defaults();
    map_randomize();
    snoop_percent = 40;
    map_write_percent = 10;
    spare_stall_percent = 20;
    run_random(3000, "answers between requests");
    snoop_percent = 0;
    wait_answers(500, "answers between requests");
    $display("answers: %0d snoops, %0d answers, %0d owner slots read back", snoops_sent,
             answers_checked, owner_checked);
    if (answers_checked < 500 || owner_checked < 100) fail("too few answers checked");

    // an owner slot read in the cycle its answer reaches the tracker
    set_defaults();
    auto_answer = 1'b0;
    owner_read_at_answer = 1'b1;
    for (int round = 0; round < 8; round++) begin
      snoop_plan_t plan;
      plan = free_snoop(1'b1, 1'b1);
      snoop_now(plan);
      cycles($urandom_range(3));
      script_now(make_answer(plan, 1'b1));
      wait_answers(100, "owner slot at the answer");
    end
    owner_read_at_answer = 1'b0;

    // decode outcome of every opcode
    for (int op = 0; op < 7; op++) begin
      if (opcode_coherent_seen[op] == 0) begin
        fail($sformatf("opcode %0d not enqueued on a coherent extent", op));
      end
      if ((op < 3) != (opcode_plain_seen[op] != 0)) begin
        fail($sformatf("opcode %0d enqueued %0d times on other extents", op, opcode_plain_seen[op]
             ));
      end
    end
    if (opcode_releasing_seen[OP_WB] == 0 || opcode_releasing_seen[OP_EVC] == 0) begin
      fail("WB or EVC not passed in the releasing state");
    end
    for (int op = 0; op < 7; op++) begin
      if (op != OP_WB && op != OP_EVC && opcode_releasing_seen[op] != 0) begin
        fail($sformatf("opcode %0d passed in the releasing state", op));
      end
    end
    if (error_seen[ERR_UNMAPPED] == 0 || error_seen[ERR_NO_RIGHT] == 0 ||
        error_seen[ERR_TRACE] == 0 || error_seen[ERR_NOT_COHERENT] == 0) begin
      fail("a decode error was not reached");
    end
    $display("decode: WB %0d and EVC %0d passed while releasing, errors 1 %0d, 2 %0d, 3 %0d, 6 %0d",
             opcode_releasing_seen[OP_WB], opcode_releasing_seen[OP_EVC], error_seen[ERR_UNMAPPED],
             error_seen[ERR_NO_RIGHT], error_seen[ERR_TRACE], error_seen[ERR_NOT_COHERENT]);

    // neighbours in one queue on one line, and ranges that end on lines in use
    set_defaults();
    focus_one_channel = 1'b1;
    few_lines = 1'b1;
    map_randomize();
    send_percent = 100;
    pop_percent  = 30;
    arm_enable   = 1'b1;
    run_random(3000, "neighbours on one line");
    arm_enable = 1'b0;
    set_defaults();
    focus_one_channel = 1'b1;
    few_lines = 1'b1;
    map_randomize();
    send_percent  = 30;
    pop_percent   = 100;
    pop_immediate = 1'b1;
    run_random(2000, "neighbours on one line, pushed behind the head");
    $display("entry behind the head: same line %0d cycles, other line %0d cycles", same_line_seen,
             other_line_seen);
    if (same_line_seen < 100 || other_line_seen < 100) fail("next_same_line cases not reached");
    if (pushed_second_seen[0] < 100) fail("no push became the entry behind the head");

    // errors only
    set_defaults();
    for (int unsigned index = 0; index < HOST_EXTENTS; index++) map_q[index] = '0;
    send_percent = 100;
    error_pop_percent = 20;
    run_random(600, "unmapped");
    map_randomize();

    // credit overflow: fill a read share, then send a read without a credit
    set_defaults();
    pop_percent  = 0;
    read_percent = 100;
    send_percent = 100;
    host_enable  = 1'b1;
    cycles(100);
    while (!(host_read_credits == 0 && now > last_read_pulse + 50)) @(posedge clk);
    $display("t=%0d credit overflow: read credits used up, sending without one", now);
    force_opcode = 0;
    host_ignore_credits = 1'b1;
    expect_fatal(FATAL_CREDIT, "credit overflow");

    // unknown opcodes, 7 and 10 to 15
    foreach (UNKNOWN_OPCODES[index]) begin
      set_defaults();
      host_enable = 1'b1;
      cycles(30);
      force_opcode = UNKNOWN_OPCODES[index];
      host_ignore_credits = 1'b1;
      expect_fatal(FATAL_OPCODE, $sformatf("unknown opcode %0d", UNKNOWN_OPCODES[index]));
    end

    // busy tag
    set_defaults();
    host_enable = 1'b1;
    hold_releases = 1'b1;
    force_tag = 8'h5a;
    host_ignore_credits = 1'b0;
    cycles(2);
    expect_fatal(FATAL_TAG_BUSY, "busy tag");

    // the 129th outstanding request
    set_defaults();
    hold_releases = 1'b1;
    host_unlimited = 1'b1;
    send_percent = 100;
    pop_percent = 100;
    error_pop_percent = 100;
    host_enable = 1'b1;
    expect_fatal(FATAL_OUTSTANDING, "outstanding");

    // link down
    set_defaults();
    host_enable = 1'b1;
    cycles(40);
    host_pool_link_up_i <= 1'b0;
    cause_cycle = now + 1;
    cycles(1);
    host_enable = 1'b0;
    cycles(2);
    regs_ingress_restart_i <= 1'b1;
    cycles(1);
    regs_ingress_restart_i <= 1'b0;
    cycles(200);
    if (!ingress_fatal_o) fail("restart taken while link is down");
    host_pool_link_up_i <= 1'b1;
    expect_fatal(FATAL_LINK_DOWN, "link down");

    // response credit overflow
    set_defaults();
    host_enable = 1'b1;
    cycles(40);
    response_ingress_credit_overflow_i <= 1'b1;
    cause_cycle = now + 1;
    cycles(1);
    response_ingress_credit_overflow_i <= 1'b0;
    expect_fatal(FATAL_RSP_CREDIT, "response credit");

    // response timeout
    set_defaults();
    host_enable = 1'b1;
    cycles(40);
    response_ingress_timeout_i <= 1'b1;
    cause_cycle = now + 1;
    cycles(1);
    response_ingress_timeout_i <= 1'b0;
    expect_fatal(FATAL_RSP_TIMEOUT, "response timeout");

    // answers that name no outstanding snoop, or of the wrong kind
    answer_fatal(0, FATAL_UNEXPECTED_ANSWER, "answer to no snoop");
    answer_fatal(1, FATAL_UNEXPECTED_ANSWER, "second answer in the next cycle");
    answer_fatal(2, FATAL_UNEXPECTED_ANSWER, "second answer later");
    answer_fatal(3, FATAL_UNEXPECTED_ANSWER, "answer to an entry beyond the trackers");
    answer_fatal(4, FATAL_UNEXPECTED_ANSWER, "answer with its snoop");
    if (NUM_CHANNELS < MAX_CHANNELS) begin
      answer_fatal(7, FATAL_UNEXPECTED_ANSWER, "answer to a channel beyond the build");
    end
    answer_fatal(5, FATAL_ANSWER_KIND, "answer without data to a snoop expecting data");
    answer_fatal(6, FATAL_ANSWER_KIND, "answer with data to a snoop expecting none");

    // snoops outstanding at a fatal cycle are forgotten, an answer after the restart is cause 8
    begin
      snoop_plan_t plan;
      set_defaults();
      auto_answer = 1'b0;
      plan = free_snoop(1'b0, 1'b0);
      snoop_now(plan);
      cycles(3);
      response_ingress_timeout_i <= 1'b1;
      cause_cycle = now + 1;
      cycles(1);
      response_ingress_timeout_i <= 1'b0;
      expect_fatal(FATAL_RSP_TIMEOUT, "snoop outstanding at a fatal cycle");
      script_now(make_answer(plan, 1'b0));
      expect_fatal(FATAL_UNEXPECTED_ANSWER, "answer to a snoop from before the restart");
    end

    // snoop timeout: answers within SNOOP_TIMEOUT cycles never time out
    foreach (SNOOP_LIMITS[index]) begin
      longint unsigned start;
      longint unsigned at_limit;
      set_defaults();
      regs_ingress_snoop_timeout_i = TIMEOUT_W'(SNOOP_LIMITS[index]);
      answer_delay_max = SNOOP_LIMITS[index];
      snoop_percent = 60;
      host_enable = 1'b1;
      at_limit = answers_at_limit;
      start = answers_checked;
      cycles(2000);
      snoop_percent = 0;
      host_enable   = 1'b0;
      wait_answers(500, "answers in time");
      if (ingress_fatal_o) fail($sformatf("timeout %0d: fatal", SNOOP_LIMITS[index]));
      $display("timeout %0d: %0d answers, %0d at the limit", SNOOP_LIMITS[index],
               answers_checked - start, answers_at_limit - at_limit);
      if (answers_at_limit == at_limit) fail("no answer at the limit");
      wait_drained(2000);

      // an unanswered snoop makes the host fatal within two periods and three cycles
      begin
        snoop_plan_t plan;
        longint unsigned sent;
        longint unsigned waited;
        auto_answer = 1'b0;
        plan = free_snoop(1'($urandom), 1'b0);
        snoop_now(plan);
        @(posedge clk);
        sent   = now;
        waited = 0;
        while (!ingress_fatal_o && waited < 4 * SNOOP_LIMITS[index] + 20) begin
          @(posedge clk);
          waited++;
        end
        // the flag rises in the cycle after the fatal cycle
        if (!ingress_fatal_o || now - 1 < sent + SNOOP_LIMITS[index] + 1 ||
            now - 1 > sent + 2 * SNOOP_LIMITS[index] + 3) begin
          fail($sformatf(
               "timeout %0d: snoop at %0d, fatal flag at %0d", SNOOP_LIMITS[index], sent, now));
        end
        expect_fatal(FATAL_SNOOP_TIMEOUT, $sformatf("snoop timeout %0d", SNOOP_LIMITS[index]));
      end
    end

    // a limit of zero never times out
    begin
      snoop_plan_t plan;
      set_defaults();
      regs_ingress_snoop_timeout_i = '0;
      auto_answer = 1'b0;
      plan = free_snoop(1'b1, 1'b1);
      snoop_now(plan);
      cycles(3000);
      if (ingress_fatal_o) fail("fatal with the snoop timeout disabled");
      script_now(make_answer(plan, 1'b1));
      wait_answers(100, "timeout disabled");
      if (ingress_fatal_o) fail("answer refused after a long wait");
      regs_ingress_snoop_timeout_i = TIMEOUT_W'(1000);
    end

    // no trace region
    set_defaults();
    trace_base = '0;
    regs_ingress_trace_base_i <= '0;
    cycles(1);
    run_random(500, "no trace region");
    trace_base = TRACE_BASE;
    regs_ingress_trace_base_i <= TRACE_BASE;
    cycles(1);

    // lower allowances
    set_defaults();
    regs_ingress_config_i.read_credits  = CREDIT_W'(2);
    regs_ingress_config_i.write_credits = CREDIT_W'(1);
    run_random(500, "allowance");

    // traffic again after every restart
    set_defaults();
    regs_ingress_config_i.read_credits = CREDIT_W'(8);
    regs_ingress_config_i.write_credits = CREDIT_W'(8);
    map_write_percent = 20;
    run_random(1000, "after restarts");
    wait_drained(5000);

    // link down during the map clear
    set_defaults();
    rst_n = 1'b0;
    extent_ingress_init_done_i = 1'b0;
    cycles(5);
    rst_n = 1'b1;
    cycles(20);
    host_pool_link_up_i <= 1'b0;
    cause_cycle = now + 1;
    cycles(5);
    host_pool_link_up_i <= 1'b1;
    cycles(20);
    extent_ingress_init_done_i <= 1'b1;
    expect_fatal(FATAL_LINK_DOWN, "link down in the map clear");
    run_random(500, "after a clear with link down");

    plain_port();

    $display("fatal episodes %0d, cycles of clearing with a snoop held %0d", walk_episodes,
             held_cycles);
    if (held_cycles == 0) fail("no snoop was held while clearing");

    if (errors == 0) $display("tb_edg_ingress: PASSED");
    else $error("tb_edg_ingress: FAILED with %0d errors", errors);
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("tb_edg_ingress: watchdog expired");
    $finish;
  end

endmodule
