module edg_tags_formal
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS    = 2,
    parameter  int unsigned NUM_CHANNELS = 2,
    parameter  int unsigned TRACKERS     = 4,
    localparam int unsigned ENTRY_W      = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input logic clk,
    input logic [TAG_W-1:0] watch_tag_i,

    // host ports, free: a host may break the protocol and go fatal
    input logic [NUM_HOSTS-1:0]                  req_valid_i,
    input logic [NUM_HOSTS-1:0][   OPCODE_W-1:0] req_opcode_i,
    input logic [NUM_HOSTS-1:0][      TAG_W-1:0] req_tag_i,
    input logic [NUM_HOSTS-1:0][HOST_LINE_W-1:0] req_line_i,
    input logic [NUM_HOSTS-1:0]                  rsp_credit_i,
    input logic [NUM_HOSTS-1:0]                  link_up_i,

    // a host whose requests are not followed by this task is free within its interface
    input queue_head_t     [NUM_HOSTS-1:0][NUM_CHANNELS-1:0] free_head_i,
    input error_response_t [NUM_HOSTS-1:0]                   free_error_i,
    input logic            [NUM_HOSTS-1:0]                   free_fatal_i,
    input logic            [NUM_HOSTS-1:0]                   free_active_i,

    // registers, free in every cycle
    input host_config_t [NUM_HOSTS-1:0]       host_config_i,
    input logic         [NUM_HOSTS-1:0]       restart_i,
    input logic         [   INFLIGHT_W-1:0]   inflight_limit_i,
    input logic         [    TIMEOUT_W-1:0]   rsp_timeout_i,
    input logic         [POOL_EXTENT_W-1:0]   trace_base_i,
    input logic         [     WEIGHT_W-1:0]   log_weight_i,
    input logic         [TRACKER_COUNT_W-1:0] log_reserve_i,
    input logic         [TRACKER_COUNT_W-1:0] evict_reserve_i,
    input logic         [      TIMEOUT_W-1:0] snoop_timeout_i,

    // extent table: any map contents and any map write
    input extent_result_t [NUM_HOSTS-1:0] extent_result_i,
    input logic           [NUM_HOSTS-1:0] extent_stall_i,
    input logic           [NUM_HOSTS-1:0] extent_write_pending_i,
    input logic                           init_done_i,

    // quality of service, any state of the buckets and of the share account
    input logic        [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] min_ok_i,
    input logic        [   NUM_HOSTS-1:0]                max_ok_i,
    input logic        [   NUM_HOSTS-1:0]                satisfied_i,
    input logic        [   NUM_HOSTS-1:0]                owed_i,
    input load_class_e [   NUM_HOSTS-1:0]                load_class_i,

    // log requesters
    input logic [NUM_CHANNELS-1:0]                  log_request_i,
    input logic [NUM_CHANNELS-1:0]                  log_urgent_i,
    input logic [NUM_CHANNELS-1:0]                  log_hold_i,
    input logic [NUM_CHANNELS-1:0]                  log_write_i,
    input logic [NUM_CHANNELS-1:0][POOL_LINE_W-1:0] log_line_i,

    // memory slaves
    input logic [NUM_CHANNELS-1:0]                   mem_awready_i,
    input logic [NUM_CHANNELS-1:0]                   mem_wready_i,
    input logic [NUM_CHANNELS-1:0]                   mem_arready_i,
    input logic [NUM_CHANNELS-1:0]                   mem_bvalid_i,
    input logic [NUM_CHANNELS-1:0][TRACKER_ID_W-1:0] mem_bid_i,
    input logic [NUM_CHANNELS-1:0][             1:0] mem_bresp_i,
    input logic [NUM_CHANNELS-1:0]                   mem_rvalid_i,
    input logic [NUM_CHANNELS-1:0][TRACKER_ID_W-1:0] mem_rid_i,
    input logic [NUM_CHANNELS-1:0][             1:0] mem_rresp_i,
    input logic [NUM_CHANNELS-1:0]                   mem_ruser_i
);

  localparam logic [REQUESTER_ID_W-1:0] LOG_REQUESTER = REQUESTER_ID_W'(NUM_HOSTS);
  localparam int unsigned HEADER_STORE = HEADER_DEPTH - 1;
  localparam int unsigned SUM_W = 10;

  // hosts whose requests are followed, each in its own proof task
`ifdef EDG_FORMAL_HOST
  localparam logic [NUM_HOSTS-1:0] CHECKED = NUM_HOSTS'(1) << `EDG_FORMAL_HOST;
`else
  localparam logic [NUM_HOSTS-1:0] CHECKED = '1;
`endif

  // entry phases of the channel model
  localparam logic [3:0] PHASE_H2 = 4'd2;
  localparam logic [3:0] PHASE_ISSUE = 4'd4;
  localparam logic [3:0] PHASE_SENT = 4'd8;
  localparam logic [3:0] PHASE_MOVE = 4'd12;

  // reset in the first cycle
  logic out_of_reset_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) out_of_reset_q <= 1'b1;

  assign rst_n = out_of_reset_q;

  // the watched tag, the same in every cycle
  logic [TAG_W-1:0] watch_tag_q;

  always_ff @(posedge clk) watch_tag_q <= watch_tag_i;

  always_comb begin
    if (rst_n) assume (watch_tag_i == watch_tag_q);
  end

  // the extent table stalls every lookup during its clear and otherwise only an empty skid
  logic init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done_q <= 1'b0;
    else init_done_q <= init_done_i;
  end

  always_comb begin
    if (rst_n && init_done_q) assume (init_done_i);
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_stall
    if (CHECKED[h]) begin : g_checked
      always_comb begin
        if (!init_done_i) assume (extent_stall_i[h]);
        else if (extent_stall_i[h]) assume (!g_ingress[h].g_unit.u_ingress.skid_valid_q);
      end

`ifdef EDG_FORMAL_LEMMAS
      // lemmas: a port takes requests only once the clear has finished
      always_comb begin
        if (rst_n) begin
          if (g_ingress[h].g_unit.u_ingress.active_q || g_ingress[h].g_unit.u_ingress.request_valid_i1_q ||
              g_ingress[h].g_unit.u_ingress.skid_valid_q) begin
            assert (init_done_q);
          end
        end
      end
`endif
    end
  end

  // configuration
  logic [NUM_HOSTS-1:0][WEIGHT_W-1:0] weight;
  logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] reserve;
  logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] cap;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_config
    assign weight[h]  = host_config_i[h].weight;
    assign reserve[h] = host_config_i[h].tracker_reserve;
    assign cap[h]     = host_config_i[h].tracker_cap;
  end

  // Units, wired as in edg_top built without the snoop filter (COHERENT 0), so this proof
  // covers the design without the filter. No extent is coherent, no snoop is sent and every
  // walk start is answered in the next cycle.
  localparam bit COHERENT = 1'b0;

  queue_head_t [NUM_HOSTS-1:0][NUM_CHANNELS-1:0] ingress_head;
  logic [NUM_HOSTS-1:0][NUM_CHANNELS-1:0] ingress_pop;
  wdata_t [NUM_HOSTS-1:0][NUM_CHANNELS-1:0] ingress_wdata;
  error_response_t [NUM_HOSTS-1:0] ingress_error;
  logic [NUM_HOSTS-1:0] error_pop;
  tag_release_t [NUM_HOSTS-1:0] release_tag;
  logic [NUM_HOSTS-1:0] credit_overflow;
  logic [NUM_HOSTS-1:0] rsp_timeout;
  logic [NUM_HOSTS-1:0] fatal;
  logic [NUM_HOSTS-1:0] active;
  wdata_read_t [NUM_CHANNELS-1:0] wdata_read;
  response_t [NUM_CHANNELS-1:0] tracker_response;
  logic [NUM_CHANNELS-1:0][HOST_ID_W-1:0] tracker_response_host;
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] response_credit;
  grant_t [NUM_CHANNELS-1:0] grant;
  snoop_sent_t [NUM_HOSTS-1:0] snoop_sent;
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] tracker_snoop_held;
  logic [NUM_HOSTS-1:0] response_snoop_held;
  logic [NUM_HOSTS-1:0] snoop_held;

  always_comb begin
    snoop_held = response_snoop_held;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) snoop_held |= tracker_snoop_held[c];
  end
  walk_done_t [NUM_CHANNELS-1:0] walk_done;
  logic [NUM_CHANNELS-1:0] capture_walk;

  logic [NUM_HOSTS-1:0] rsp_valid;
  logic [NUM_HOSTS-1:0][RSP_OPCODE_W-1:0] rsp_opcode;
  logic [NUM_HOSTS-1:0][TAG_W-1:0] rsp_tag;

  // verilator lint_off PINCONNECTEMPTY
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_ingress
    wdata_read_t [NUM_CHANNELS-1:0] host_wdata_read;
    logic [NUM_CHANNELS-1:0] host_pop;

    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_bank
      assign host_wdata_read[c] = wdata_read[c];
      assign host_pop[c] = ingress_pop[h][c];
    end

    if (CHECKED[h]) begin : g_unit
      edg_ingress #(
          .NUM_CHANNELS(NUM_CHANNELS),
          .HOST_ID     (h),
          .TRACKERS    (TRACKERS),
          .COHERENT    (COHERENT)
      ) u_ingress (
          .clk                               (clk),
          .rst_n                             (rst_n),
          .host_pool_req_valid_i             (req_valid_i[h]),
          .host_pool_req_opcode_i            (req_opcode_i[h]),
          .host_pool_req_tag_i               (req_tag_i[h]),
          .host_pool_req_line_i              (req_line_i[h]),
          .host_pool_req_mask_i              ('0),
          .host_pool_req_data_i              ('0),
          .host_pool_req_poison_i            (1'b0),
          .host_pool_req_snoop_id_i          ('0),
          .pool_host_read_credit_o           (),
          .pool_host_write_credit_o          (),
          .host_pool_link_up_i               (link_up_i[h]),
          .pool_host_active_o                (active[h]),
          .regs_ingress_config_i             (host_config_i[h]),
          .regs_ingress_trace_base_i         (trace_base_i),
          .regs_ingress_restart_i            (restart_i[h]),
          .regs_ingress_time_i               ('0),
          .ingress_extent_lookup_o           (),
          .extent_ingress_result_i           (extent_result_i[h]),
          .ingress_extent_drop_o             (),
          .extent_ingress_write_pending_i    (extent_write_pending_i[h]),
          .extent_ingress_stall_i            (extent_stall_i[h]),
          .ingress_extent_idle_o             (),
          .extent_ingress_init_done_i        (init_done_i),
          .ingress_arbiter_head_o            (ingress_head[h]),
          .trace_ingress_arm_i               ('0),
          .ingress_trace_trigger_o           (),
          .arbiter_ingress_pop_i             (host_pop),
          .tracker_ingress_wdata_read_i      (host_wdata_read),
          .ingress_tracker_wdata_o           (ingress_wdata[h]),
          .ingress_response_error_o          (ingress_error[h]),
          .response_ingress_error_pop_i      (error_pop[h]),
          .response_ingress_release_i        (release_tag[h]),
          .response_ingress_credit_overflow_i(credit_overflow[h]),
          .response_ingress_timeout_i        (rsp_timeout[h]),
          .ingress_fatal_o                   (fatal[h]),
          .ingress_qos_backpressed_o         (),
          .ingress_regs_state_o              (),
          .ingress_regs_request_o            (),
          .response_ingress_snoop_i          (snoop_sent[h]),
          .ingress_tracker_answer_o          (),
          .regs_ingress_snoop_timeout_i      (snoop_timeout_i),
          .ingress_filter_fatal_walk_o       (),
          .filter_ingress_walk_done_i        (walk_done),
          .response_ingress_snoop_held_i     (snoop_held[h])
      );
    end else begin : g_unit
      edg_formal_free_ingress #(
          .NUM_CHANNELS(NUM_CHANNELS)
      ) u_ingress (
          .clk                     (clk),
          .rst_n                   (rst_n),
          .free_head_i             (free_head_i[h]),
          .free_wdata_i            ('0),
          .free_error_i            (free_error_i[h]),
          .free_fatal_i            (free_fatal_i[h]),
          .free_active_i           (free_active_i[h]),
          .ingress_arbiter_head_o  (ingress_head[h]),
          .ingress_tracker_wdata_o (ingress_wdata[h]),
          .ingress_response_error_o(ingress_error[h]),
          .ingress_fatal_o         (fatal[h]),
          .pool_host_active_o      (active[h])
      );
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    queue_head_t [NUM_HOSTS-1:0] channel_head;
    logic [NUM_HOSTS-1:0] channel_pop;
    wdata_t [NUM_HOSTS-1:0] channel_wdata;
    logic [NUM_HOSTS-1:0] entry_ok;
    logic log_entry_ok;
    logic [TRACKER_ID_W-1:0] free_entry;
    logic alloc;
    logic [REQUESTER_ID_W-1:0] alloc_requester;
    logic [COMPLETE_PORTS-1:0] second_done;
    logic hazard_ready;
    complete_t [COMPLETE_PORTS-1:0] complete;
    logic evict_entry_ok;
    header_t log_header;

    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
      assign channel_head[h] = ingress_head[h][c];
      assign ingress_pop[h][c] = channel_pop[h];
      assign channel_wdata[h] = ingress_wdata[h][c];
    end

    always_comb begin
      log_header = '0;
      log_header.opcode = log_write_i[c] ? OP_WR : OP_RD;
      log_header.line = log_line_i[c];
    end

    // without the filter a capture start walk ends in the next cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walk_done[c] <= '0;
      end else begin
        walk_done[c].valid  <= capture_walk[c];
        walk_done[c].reason <= WALK_CAPTURE;
        walk_done[c].host   <= '0;
      end
    end

    edg_arbiter #(
        .NUM_HOSTS(NUM_HOSTS),
        .TRACKERS (TRACKERS),
        .COHERENT (COHERENT)
    ) u_arbiter (
        .clk                              (clk),
        .rst_n                            (rst_n),
        .ingress_arbiter_head_i           (channel_head),
        .arbiter_ingress_pop_o            (channel_pop),
        .qos_arbiter_min_ok_i             (min_ok_i[c]),
        .qos_arbiter_max_ok_i             (max_ok_i),
        .qos_arbiter_satisfied_i          (satisfied_i),
        .qos_arbiter_owed_i               (owed_i),
        .tracker_arbiter_entry_ok_i       (entry_ok),
        .tracker_arbiter_log_entry_ok_i   (log_entry_ok),
        .tracker_arbiter_free_entry_i     (free_entry),
        .hazard_arbiter_ready_i           (hazard_ready),
        .tracker_arbiter_second_done_i    (second_done),
        .regs_arbiter_weight_i            (weight),
        .regs_arbiter_log_weight_i        (log_weight_i),
        .regs_arbiter_inflight_limit_i    (inflight_limit_i),
        .log_arbiter_request_i            (log_request_i[c]),
        .log_arbiter_urgent_i             (log_urgent_i[c]),
        .log_arbiter_hold_i               (log_hold_i[c]),
        .log_arbiter_header_i             (log_header),
        .arbiter_log_grant_o              (),
        .replay_arbiter_active_i          (1'b0),
        .replay_arbiter_valid_i           (1'b0),
        .replay_arbiter_host_i            ('0),
        .replay_arbiter_opcode_i          (OP_RD),
        .replay_arbiter_line_i            ('0),
        .arbiter_replay_grant_o           (),
        .regs_arbiter_time_i              ('0),
        .trace_arbiter_command_i          ('0),
        .tracker_arbiter_complete_i       (complete),
        .arbiter_log_next_seq_o           (),
        .arbiter_tracker_alloc_o          (alloc),
        .arbiter_tracker_alloc_requester_o(alloc_requester),
        .arbiter_grant_o                  (grant[c]),
        .filter_arbiter_slots_i           ({NUM_HOSTS{VICTIM_COUNT_W'(VICTIM_SLOTS)}}),
        .filter_arbiter_evict_i           ('0),
        .filter_arbiter_walk_i            ('0),
        .tracker_arbiter_evict_entry_ok_i (evict_entry_ok),
        .replay_arbiter_lost_i            (1'b0),
        .arbiter_filter_capture_walk_o    (capture_walk[c]),
        .filter_arbiter_walk_done_i       (walk_done[c])
    );

    edg_formal_channel #(
        .NUM_HOSTS(NUM_HOSTS),
        .TRACKERS (TRACKERS),
        .COHERENT (COHERENT)
    ) u_channel (
        .clk              (clk),
        .rst_n            (rst_n),
        .alloc_i          (alloc),
        .alloc_requester_i(alloc_requester),
        .grant_i          (grant[c]),
        .entry_ok_o       (entry_ok),
        .log_entry_ok_o   (log_entry_ok),
        .free_entry_o     (free_entry),
        .hazard_ready_o   (hazard_ready),
        .second_done_o    (second_done),
        .complete_o       (complete),
        .extent_done_o    (),
        .reserve_i        (reserve),
        .cap_i            (cap),
        .log_reserve_i    (log_reserve_i),
        .evict_reserve_i  (evict_reserve_i),
        .fatal_i          (fatal),
        .evict_entry_ok_o (evict_entry_ok),
        .wdata_read_o     (wdata_read[c]),
        .wdata_i          (channel_wdata),
        .response_o       (tracker_response[c]),
        .response_host_o  (tracker_response_host[c]),
        .snoop_held_o     (tracker_snoop_held[c]),
        .response_credit_i(response_credit[c]),
        .mem_awready_i    (mem_awready_i[c]),
        .mem_wready_i     (mem_wready_i[c]),
        .mem_arready_i    (mem_arready_i[c]),
        .mem_bvalid_i     (mem_bvalid_i[c]),
        .mem_bid_i        (mem_bid_i[c]),
        .mem_bresp_i      (mem_bresp_i[c]),
        .mem_rvalid_i     (mem_rvalid_i[c]),
        .mem_rid_i        (mem_rid_i[c]),
        .mem_rresp_i      (mem_rresp_i[c]),
        .mem_ruser_i      (mem_ruser_i[c]),
        .arvalid_o        (),
        .arid_o           (),
        .awvalid_o        (),
        .awid_o           (),
        .ar_take_o        (),
        .aw_take_o        (),
        .r_take_o         (),
        .b_take_o         ()
    );
  end

  edg_response #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .COHERENT    (COHERENT)
  ) u_response (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .tracker_response_i                (tracker_response),
      .tracker_response_host_i           (tracker_response_host),
      .response_tracker_credit_o         (response_credit),
      .ingress_response_error_i          (ingress_error),
      .response_ingress_error_pop_o      (error_pop),
      .response_ingress_release_o        (release_tag),
      .ingress_fatal_i                   (fatal),
      .ingress_active_i                  (active),
      .response_ingress_credit_overflow_o(credit_overflow),
      .response_ingress_timeout_o        (rsp_timeout),
      .qos_response_load_class_i         (load_class_i),
      .regs_response_timeout_i           (rsp_timeout_i),
      .host_pool_rsp_credit_i            (rsp_credit_i),
      .pool_host_rsp_valid_o             (rsp_valid),
      .pool_host_rsp_opcode_o            (rsp_opcode),
      .pool_host_rsp_tag_o               (rsp_tag),
      .pool_host_rsp_data_o              (),
      .pool_host_rsp_poison_o            (),
      .pool_host_rsp_error_o             (),
      .pool_host_rsp_load_class_o        (),
      .pool_host_rsp_line_o              (),
      .pool_host_rsp_snoop_id_o          (),
      .response_ingress_snoop_o          (snoop_sent),
      .response_ingress_snoop_held_o     (response_snoop_held),
      .response_regs_snoops_o            (),
      .response_regs_event_o             ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // payloads of the queues, as the units pack them
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    error_e           error;
  } error_entry_t;

  typedef struct packed {
    rsp_opcode_e       opcode;
    logic [TAG_W-1:0]  tag;
    error_e            error;
    logic              poison;
    logic [DATA_W-1:0] data;
  } staged_t;

  function automatic logic in_window(input logic [7:0] index, input logic [7:0] base,
                                     input logic [7:0] count, input logic [7:0] depth);
    logic [7:0] offset;
    offset = (index >= base) ? index - base : index + depth - base;
    return offset < count;
  endfunction

  function automatic logic [CREDIT_W-1:0] most(input logic [CREDIT_W-1:0] first,
                                                 input logic [CREDIT_W-1:0] second);
    return (first > second) ? first : second;
  endfunction

  function automatic logic [4:0] ones(input logic [15:0] bits);
    logic [4:0] count;
    count = '0;
    for (int unsigned i = 0; i < 16; i++) count = count + 5'(bits[i]);
    return count;
  endfunction

  function automatic logic [4:0] wrapped(input logic [4:0] base, input logic [4:0] count);
    logic [5:0] sum;
    sum = 6'(base) + 6'(count);
    if (sum >= 6'(HEADER_STORE)) sum = sum - 6'(HEADER_STORE);
    return sum[4:0];
  endfunction

  // places of a request between its acceptance and the release of its tag
  typedef enum logic [3:0] {
    SPOT_NONE     = 4'd0,
    SPOT_SKID     = 4'd1,
    SPOT_I2       = 4'd2,
    SPOT_I3       = 4'd3,
    SPOT_I4       = 4'd4,
    SPOT_ERROR    = 4'd5,
    SPOT_HEAD     = 4'd6,
    SPOT_STORE    = 4'd7,
    SPOT_GRANT    = 4'd8,
    SPOT_ENTRY    = 4'd9,
    SPOT_RESPONSE = 4'd10,
    SPOT_STAGING  = 4'd11,
    SPOT_RELEASE  = 4'd12
  } spot_e;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_watch
    if (CHECKED[h]) begin : g_checked
      logic busy_watched;
      logic accepted;
      logic released;
      logic outstanding_q;

      assign busy_watched = g_ingress[h].g_unit.u_ingress.tag_busy_q[watch_tag_i];
      assign accepted = g_ingress[h].g_unit.u_ingress.accept_i1 &&
          (g_ingress[h].g_unit.u_ingress.capture_i1_q.tag == watch_tag_i);
      assign released = release_tag[h].valid && (release_tag[h].tag == watch_tag_i);

      // the watched tag as the host sees it, from its acceptance to its release
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) outstanding_q <= 1'b0;
        else outstanding_q <= (outstanding_q && !released) || accepted;
      end

      always_comb begin
        if (rst_n) begin
          // a tag is accepted only while free, and the pool holds it busy exactly while outstanding
          if (accepted) assert (!outstanding_q);
          assert (busy_watched == outstanding_q);
          // a request is answered once, with its own tag
          if (released) assert (outstanding_q);
          if (rsp_valid[h] && (rsp_tag[h] == watch_tag_i)) assert (outstanding_q && released);
        end
      end

`ifdef EDG_FORMAL_LEMMAS
      // the units' state of each channel, gathered for the checks below
      logic [NUM_CHANNELS-1:0] store_pop;
      logic [NUM_CHANNELS-1:0] store_push;
      logic [NUM_CHANNELS-1:0] head_from_push;
      logic [NUM_CHANNELS-1:0] head_valid;
      logic [NUM_CHANNELS-1:0] eligible;
      logic [NUM_CHANNELS-1:0][4:0] store_read;
      logic [NUM_CHANNELS-1:0][4:0] store_write;
      logic [NUM_CHANNELS-1:0][4:0] store_count;
      logic [NUM_CHANNELS-1:0][1:0] staging_read;
      logic [NUM_CHANNELS-1:0][1:0] staging_write;
      logic [NUM_CHANNELS-1:0][2:0] staging_count;
      logic [NUM_CHANNELS-1:0][TRACKERS-1:0][3:0] phase;
      logic [NUM_CHANNELS-1:0][4:0] queued_reads;
      logic [NUM_CHANNELS-1:0][4:0] slots_used;
      logic [NUM_CHANNELS-1:0] push_read;
      opcode_e [NUM_CHANNELS-1:0][HEADER_STORE-1:0] store_opcode;
      logic [NUM_CHANNELS-1:0][HEADER_STORE-1:0] store_coherent;

      for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_view
        assign store_pop[c] = g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.storage_pop;
        assign store_push[c] = g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.storage_push;
        assign head_from_push[c] = g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.head_from_push;
        assign head_valid[c] = g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.head_valid_q;
        assign eligible[c] = g_channel[c].u_arbiter.eligible_q[h];
        assign store_read[c] = g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.u_storage.read_index_q;
        assign store_write[c] = g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.u_storage.write_index_q;
        assign store_count[c] = g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.u_storage.count_q;
        assign staging_read[c] = u_response.g_host[h].u_host.g_stage[c].u_staging.read_index_q;
        assign staging_write[c] = u_response.g_host[h].u_host.g_stage[c].u_staging.write_index_q;
        assign staging_count[c] = u_response.g_host[h].u_host.g_stage[c].u_staging.count_q;
        assign queued_reads[c] = g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.queued_reads_q;
        assign slots_used[c] = g_ingress[h].g_unit.u_ingress.g_channel[c].u_bank.slots_used_q;
        assign push_read[c] = g_ingress[h].g_unit.u_ingress.push_read_i4_q[c];
        for (genvar i = 0; i < HEADER_STORE; i++) begin : g_opcode
          header_t stored;

          assign stored = header_t'(g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.u_storage.storage_q[i]);
          assign store_opcode[c][i] = stored.opcode;
          assign store_coherent[c][i] = stored.coherent;
        end
        for (genvar e = 0; e < TRACKERS; e++) begin : g_phase
          assign phase[c][e] = g_channel[c].u_channel.phase_q[e];
        end
      end

      // occupied slots of the error queue, the channel queues and the staging queues
      logic [ERROR_QUEUE_DEPTH-1:0] error_slot_q;
      logic [NUM_CHANNELS-1:0][HEADER_STORE-1:0] store_slot_q;
      logic [NUM_CHANNELS-1:0][STAGING_DEPTH-1:0] staging_slot_q;
      logic [NUM_CHANNELS-1:0][HEADER_STORE-1:0] store_read_q;
      logic [NUM_CHANNELS-1:0][HEADER_STORE-1:0][4:0] reads_upto_q;

      // Reads in each channel queue, kept as a running count from the oldest stored slot, so the
      // count is checked slot by slot instead of as one sum.
      logic [NUM_CHANNELS-1:0][HEADER_STORE-1:0][4:0] reads_upto_next;
      logic [NUM_CHANNELS-1:0][4:0] store_last;
      logic [NUM_CHANNELS-1:0][4:0] queue_reads_view;

      function automatic logic [4:0] store_before(input logic [4:0] index);
        return (index == '0) ? 5'(HEADER_STORE - 1) : index - 1'b1;
      endfunction

      for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_upto
        header_t head;

        assign head = g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.head_q;
        assign store_last[c] = store_before(store_write[c]);
        assign queue_reads_view[c] = 5'(head_valid[c] && (head.opcode == OP_RD)) +
            ((store_count[c] != '0) ? reads_upto_q[c][store_last[c]] : 5'd0);

        always_comb begin
          logic [4:0] popped;
          logic remains;
          popped = (store_pop[c] && store_read_q[c][store_read[c]]) ? 5'd1 : 5'd0;
          remains = (store_count[c] - 5'(store_pop[c])) != '0;
          for (int unsigned i = 0; i < HEADER_STORE; i++) begin
            reads_upto_next[c][i] = reads_upto_q[c][i] - popped;
          end
          if (store_push[c]) begin
            reads_upto_next[c][store_write[c]] = 5'(push_read[c]) +
                (remains ? reads_upto_q[c][store_last[c]] - popped : 5'd0);
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          error_slot_q <= '0;
          store_slot_q <= '0;
          staging_slot_q <= '0;
          store_read_q <= '0;
          reads_upto_q <= '0;
        end else begin
          if (error_pop[h]) error_slot_q[g_ingress[h].g_unit.u_ingress.u_error_queue.read_index_q] <= 1'b0;
          if (g_ingress[h].g_unit.u_ingress.drop_i4) begin
            error_slot_q[g_ingress[h].g_unit.u_ingress.u_error_queue.write_index_q] <= 1'b1;
          end
          for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
            if (store_pop[c]) store_slot_q[c][store_read[c]] <= 1'b0;
            if (store_push[c]) begin
              store_slot_q[c][store_write[c]] <= 1'b1;
              store_read_q[c][store_write[c]] <= push_read[c];
            end
            reads_upto_q[c] <= reads_upto_next[c];
            if (u_response.g_host[h].u_host.stage_pop[c]) staging_slot_q[c][staging_read[c]] <= 1'b0;
            if (u_response.g_host[h].u_host.stage_push[c]) staging_slot_q[c][staging_write[c]] <= 1'b1;
          end
        end
      end

      // where the watched request is
      spot_e spot_q;
      logic [CHANNEL_ID_W-1:0] spot_channel_q;
      logic [6:0] spot_index_q;
      spot_e spot_d;
      logic [CHANNEL_ID_W-1:0] spot_channel_d;
      logic [6:0] spot_index_d;
      logic [NUM_CHANNELS-1:0] push_channel;

      assign push_channel = g_ingress[h].g_unit.u_ingress.push_read_i4_q |
          g_ingress[h].g_unit.u_ingress.push_write_i4_q;

      always_comb begin
        spot_d = spot_q;
        spot_channel_d = spot_channel_q;
        spot_index_d = spot_index_q;
        case (spot_q)
          SPOT_NONE: begin
            if (accepted) spot_d = g_ingress[h].g_unit.u_ingress.skid_load ? SPOT_SKID : SPOT_I2;
          end
          SPOT_SKID: if (!extent_stall_i[h]) spot_d = SPOT_I2;
          SPOT_I2: spot_d = SPOT_I3;
          SPOT_I3: spot_d = SPOT_I4;
          SPOT_I4: begin
            if (g_ingress[h].g_unit.u_ingress.drop_i4) begin
              spot_d = SPOT_ERROR;
              spot_index_d = 7'(g_ingress[h].g_unit.u_ingress.u_error_queue.write_index_q);
            end else begin
              for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
                if (push_channel[c]) begin
                  spot_channel_d = CHANNEL_ID_W'(c);
                  if (head_from_push[c]) begin
                    spot_d = SPOT_HEAD;
                  end else begin
                    spot_d = SPOT_STORE;
                    spot_index_d = 7'(store_write[c]);
                  end
                end
              end
            end
          end
          SPOT_STORE: begin
            for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
              if ((spot_channel_q == CHANNEL_ID_W'(c)) && store_pop[c] &&
                  (7'(store_read[c]) == spot_index_q)) begin
                spot_d = SPOT_HEAD;
              end
            end
          end
          SPOT_HEAD: if (ingress_pop[h][spot_channel_q]) spot_d = SPOT_GRANT;
          SPOT_GRANT: begin
            spot_d = SPOT_ENTRY;
            spot_index_d = 7'(grant[spot_channel_q].entry[ENTRY_W-1:0]);
          end
          SPOT_ENTRY: begin
            for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
              if ((spot_channel_q == CHANNEL_ID_W'(c)) &&
                  (phase[c][spot_index_q[ENTRY_W-1:0]] == PHASE_MOVE)) begin
                spot_d = SPOT_RESPONSE;
              end
            end
          end
          SPOT_RESPONSE: begin
            spot_d = SPOT_STAGING;
            for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
              if (spot_channel_q == CHANNEL_ID_W'(c)) spot_index_d = 7'(staging_write[c]);
            end
          end
          SPOT_STAGING: begin
            for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
              if ((spot_channel_q == CHANNEL_ID_W'(c)) && u_response.g_host[h].u_host.stage_pop[c] &&
                  (7'(staging_read[c]) == spot_index_q)) begin
                spot_d = SPOT_RELEASE;
              end
            end
          end
          SPOT_ERROR: begin
            if (error_pop[h] &&
                (7'(g_ingress[h].g_unit.u_ingress.u_error_queue.read_index_q) == spot_index_q)) begin
              spot_d = SPOT_RELEASE;
            end
          end
          SPOT_RELEASE: spot_d = SPOT_NONE;
          default: spot_d = SPOT_NONE;
        endcase
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          spot_q <= SPOT_NONE;
          spot_channel_q <= '0;
          spot_index_q <= '0;
        end else begin
          spot_q <= spot_d;
          spot_channel_q <= spot_channel_d;
          spot_index_q <= spot_index_d;
        end
      end

      // Every place holds the watched tag exactly when the watched request is there, so it is
      // never lost, never doubled and reaches the port with its own tag.
      logic [NUM_CHANNELS-1:0] head_holds;
      logic [NUM_CHANNELS-1:0] grant_holds;
      logic [NUM_CHANNELS-1:0] response_holds;
      logic [NUM_CHANNELS-1:0][TRACKERS-1:0] entry_holds;
      logic [NUM_CHANNELS-1:0][TRACKERS-1:0] entry_of_host;
      logic [NUM_CHANNELS-1:0][HEADER_STORE-1:0] store_holds;
      logic [NUM_CHANNELS-1:0][STAGING_DEPTH-1:0] staging_holds;
      logic [ERROR_QUEUE_DEPTH-1:0] error_holds;

      for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_holds
        header_t head;

        assign head = g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.head_q;
        assign head_holds[c] = g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.head_valid_q &&
            (head.tag == watch_tag_i);
        assign grant_holds[c] = grant[c].valid && (grant[c].requester == REQUESTER_ID_W'(h)) &&
            (grant[c].header.tag == watch_tag_i);
        assign response_holds[c] = tracker_response[c].valid &&
            (tracker_response_host[c] == HOST_ID_W'(h)) && (tracker_response[c].tag == watch_tag_i);

        for (genvar e = 0; e < TRACKERS; e++) begin : g_entry
          assign entry_of_host[c][e] = (g_channel[c].u_channel.phase_q[e] >= PHASE_H2) &&
              (g_channel[c].u_channel.phase_q[e] <= PHASE_MOVE) &&
              (g_channel[c].u_channel.requester_q[e] == REQUESTER_ID_W'(h));
          assign entry_holds[c][e] = entry_of_host[c][e] &&
              (g_channel[c].u_channel.tag_q[e] == watch_tag_i);
        end

        for (genvar i = 0; i < HEADER_STORE; i++) begin : g_store
          header_t stored;

          assign stored = header_t'(g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.u_storage.storage_q[i]);
          assign store_holds[c][i] = store_slot_q[c][i] && (stored.tag == watch_tag_i);
        end

        for (genvar i = 0; i < STAGING_DEPTH; i++) begin : g_staging
          staged_t stored;

          assign stored = staged_t'(u_response.g_host[h].u_host.g_stage[c].u_staging.storage_q[i]);
          assign staging_holds[c][i] = staging_slot_q[c][i] && (stored.tag == watch_tag_i);
        end
      end

      for (genvar i = 0; i < ERROR_QUEUE_DEPTH; i++) begin : g_error
        error_entry_t stored;

        assign stored = error_entry_t'(g_ingress[h].g_unit.u_ingress.u_error_queue.storage_q[i]);
        assign error_holds[i] = error_slot_q[i] && (stored.tag == watch_tag_i);
      end

      always_comb begin
        if (rst_n) begin
          assert (spot_q <= SPOT_RELEASE);
          if (spot_q == SPOT_ENTRY) assert (spot_index_q < 7'(TRACKERS));
          if (spot_q == SPOT_STORE) assert (spot_index_q < 7'(HEADER_STORE));
          if (spot_q == SPOT_STAGING) assert (spot_index_q < 7'(STAGING_DEPTH));
          assert ((spot_q != SPOT_NONE) == outstanding_q);
          assert ((g_ingress[h].g_unit.u_ingress.skid_valid_q &&
                   (g_ingress[h].g_unit.u_ingress.request_skid_q.tag == watch_tag_i)) == (spot_q == SPOT_SKID));
          assert ((g_ingress[h].g_unit.u_ingress.request_valid_i2_q &&
                   (g_ingress[h].g_unit.u_ingress.request_i2_q.tag == watch_tag_i)) == (spot_q == SPOT_I2));
          assert ((g_ingress[h].g_unit.u_ingress.request_valid_i3_q &&
                   (g_ingress[h].g_unit.u_ingress.request_i3_q.tag == watch_tag_i)) == (spot_q == SPOT_I3));
          assert ((g_ingress[h].g_unit.u_ingress.request_valid_i4_q &&
                   (g_ingress[h].g_unit.u_ingress.decode_i4_q.header.tag == watch_tag_i)) ==
                  (spot_q == SPOT_I4));
          assert (released == (spot_q == SPOT_RELEASE));
          for (int unsigned i = 0; i < ERROR_QUEUE_DEPTH; i++) begin
            assert (error_holds[i] == ((spot_q == SPOT_ERROR) && (spot_index_q == 7'(i))));
          end
          for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
            assert (head_holds[c] == ((spot_q == SPOT_HEAD) && (spot_channel_q == CHANNEL_ID_W'(c))));
            assert (grant_holds[c] == ((spot_q == SPOT_GRANT) && (spot_channel_q == CHANNEL_ID_W'(c))));
            assert (response_holds[c] ==
                    ((spot_q == SPOT_RESPONSE) && (spot_channel_q == CHANNEL_ID_W'(c))));
            for (int unsigned e = 0; e < TRACKERS; e++) begin
              assert (entry_holds[c][e] == ((spot_q == SPOT_ENTRY) &&
                  (spot_channel_q == CHANNEL_ID_W'(c)) && (spot_index_q == 7'(e))));
            end
            for (int unsigned i = 0; i < HEADER_STORE; i++) begin
              assert (store_holds[c][i] == ((spot_q == SPOT_STORE) &&
                  (spot_channel_q == CHANNEL_ID_W'(c)) && (spot_index_q == 7'(i))));
            end
            for (int unsigned i = 0; i < STAGING_DEPTH; i++) begin
              assert (staging_holds[c][i] == ((spot_q == SPOT_STAGING) &&
                  (spot_channel_q == CHANNEL_ID_W'(c)) && (spot_index_q == 7'(i))));
            end
          end
          assert (spot_channel_q < CHANNEL_ID_W'(NUM_CHANNELS));
        end
      end

      // lemmas: the occupied slots are the queues' windows
      always_comb begin
        if (rst_n) begin
          for (int unsigned i = 0; i < ERROR_QUEUE_DEPTH; i++) begin
            assert (error_slot_q[i] == in_window(8'(i), 8'(g_ingress[h].g_unit.u_ingress.u_error_queue.read_index_q),
                8'(g_ingress[h].g_unit.u_ingress.u_error_queue.count_q), 8'(ERROR_QUEUE_DEPTH)));
          end
          for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
            for (int unsigned i = 0; i < HEADER_STORE; i++) begin
              assert (store_slot_q[c][i] == in_window(8'(i), 8'(store_read[c]), 8'(store_count[c]), 8'(HEADER_STORE)));
              if (store_slot_q[c][i]) begin
                assert (store_read_q[c][i] == (store_opcode[c][i] == OP_RD));
                if (5'(i) == store_read[c]) begin
                  assert (reads_upto_q[c][i] == 5'(store_read_q[c][i]));
                end else begin
                  assert (reads_upto_q[c][i] ==
                          reads_upto_q[c][store_before(5'(i))] + 5'(store_read_q[c][i]));
                end
              end
            end
            for (int unsigned i = 0; i < STAGING_DEPTH; i++) begin
              assert (staging_slot_q[c][i] ==
                      in_window(8'(i), 8'(staging_read[c]), 8'(staging_count[c]), 8'(STAGING_DEPTH)));
            end
          end
        end
      end

      // lemmas: every outstanding request of the host is somewhere, by count
      logic [SUM_W-1:0] held;
      logic [NUM_CHANNELS-1:0][SUM_W-1:0] queue_reads;
      logic [NUM_CHANNELS-1:0][SUM_W-1:0] queue_writes;
      logic [NUM_CHANNELS-1:0][SUM_W-1:0] slot_holders;

      always_comb begin
        held = SUM_W'(g_ingress[h].g_unit.u_ingress.skid_valid_q) +
            SUM_W'(g_ingress[h].g_unit.u_ingress.request_valid_i2_q) +
            SUM_W'(g_ingress[h].g_unit.u_ingress.request_valid_i3_q) +
            SUM_W'(g_ingress[h].g_unit.u_ingress.request_valid_i4_q) +
            SUM_W'(g_ingress[h].g_unit.u_ingress.u_error_queue.count_q) + SUM_W'(release_tag[h].valid);
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          held = held + SUM_W'(head_valid[c]) + SUM_W'(store_count[c]) +
              SUM_W'(grant[c].valid && (grant[c].requester == REQUESTER_ID_W'(h))) +
              SUM_W'(ones(16'(entry_of_host[c]))) +
              SUM_W'(tracker_response[c].valid && (tracker_response_host[c] == HOST_ID_W'(h))) +
              SUM_W'(staging_count[c]);
        end
      end

      for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_kinds
        always_comb begin
          queue_reads[c] = SUM_W'(queue_reads_view[c]);
          queue_writes[c] = SUM_W'(head_valid[c]) + SUM_W'(store_count[c]) - queue_reads[c];
          slot_holders[c] = SUM_W'(grant[c].valid && (grant[c].requester == REQUESTER_ID_W'(h)) &&
                                   (grant[c].header.opcode != OP_RD));
          for (int unsigned e = 0; e < TRACKERS; e++) begin
            if (entry_of_host[c][e] && g_channel[c].u_channel.write_q[e] &&
                (phase[c][e] <= PHASE_ISSUE)) begin
              slot_holders[c] = slot_holders[c] + 1'b1;
            end
          end
        end

        // lemmas: queue pointers, queued reads, write-data slots and the credit rule
        always_comb begin
          if (rst_n) begin
            assert (g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.u_storage.count_q <= 5'(HEADER_STORE));
            assert (g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.u_storage.read_index_q <
                    5'(HEADER_STORE));
            assert (g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.u_storage.write_index_q ==
                    wrapped(g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.u_storage.read_index_q,
                            g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.u_storage.count_q));
            if (!g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.head_valid_q) begin
              assert (g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.u_storage.count_q == '0);
            end
            assert (queue_reads[c] <= SUM_W'(head_valid[c]) + SUM_W'(store_count[c]));
            assert (SUM_W'(g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.queued_reads_q) ==
                    queue_reads[c]);
            assert (SUM_W'(g_ingress[h].g_unit.u_ingress.g_channel[c].u_bank.slots_used_q) ==
                    queue_writes[c] + slot_holders[c]);
            assert (SUM_W'(g_ingress[h].g_unit.u_ingress.held_read_q) +
                    SUM_W'(g_ingress[h].g_unit.u_ingress.reads_in_ingress) +
                    SUM_W'(g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.queued_reads_q) <=
                    SUM_W'(READ_SHARE));
            assert (SUM_W'(g_ingress[h].g_unit.u_ingress.held_write_q) +
                    SUM_W'(g_ingress[h].g_unit.u_ingress.writes_in_ingress) +
                    SUM_W'(g_ingress[h].g_unit.u_ingress.g_channel[c].u_bank.slots_used_q) <=
                    SUM_W'(WRITE_SHARE));
            assert (u_response.g_host[h].u_host.g_stage[c].u_staging.count_q <= 3'(STAGING_DEPTH));
            assert (u_response.g_host[h].u_host.g_stage[c].u_staging.write_index_q ==
                    2'(u_response.g_host[h].u_host.g_stage[c].u_staging.read_index_q +
                       u_response.g_host[h].u_host.g_stage[c].u_staging.count_q));
            if (g_channel[c].u_arbiter.eligible_q[h]) begin
              assert (g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.head_valid_q);
            end
            if (u_response.g_host[h].u_host.select_q[c]) begin
              assert (u_response.g_host[h].u_host.g_stage[c].u_staging.count_q != '0);
            end
          end
        end
      end

      // lemmas: without the filter only RD, WR and WRM pass the decode, none of them coherent,
      // which is the arbiter's side of the allocation contract of the channel lemmas
      for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_plain
        header_t head;

        assign head = g_ingress[h].g_unit.u_ingress.g_channel[c].u_queue.head_q;

        always_comb begin
          if (rst_n) begin
            if (head_valid[c]) begin
              assert (head.opcode inside {OP_RD, OP_WR, OP_WRM});
              assert (!head.coherent);
            end
            for (int unsigned i = 0; i < HEADER_STORE; i++) begin
              if (store_slot_q[c][i]) begin
                assert (store_opcode[c][i] inside {OP_RD, OP_WR, OP_WRM});
                assert (!store_coherent[c][i]);
              end
            end
          end
        end
      end

      always_comb begin
        if (rst_n) begin
          if (g_ingress[h].g_unit.u_ingress.skid_valid_q) begin
            assert (!opcode_unknown(g_ingress[h].g_unit.u_ingress.request_skid_q.opcode));
            assert (!opcode_answer(g_ingress[h].g_unit.u_ingress.request_skid_q.opcode));
          end
          if (g_ingress[h].g_unit.u_ingress.request_valid_i2_q) begin
            assert (!opcode_unknown(g_ingress[h].g_unit.u_ingress.request_i2_q.opcode));
            assert (!opcode_answer(g_ingress[h].g_unit.u_ingress.request_i2_q.opcode));
          end
          if (g_ingress[h].g_unit.u_ingress.request_valid_i3_q) begin
            assert (!opcode_unknown(g_ingress[h].g_unit.u_ingress.request_i3_q.opcode));
            assert (!opcode_answer(g_ingress[h].g_unit.u_ingress.request_i3_q.opcode));
          end
          if (g_ingress[h].g_unit.u_ingress.request_valid_i4_q &&
              (g_ingress[h].g_unit.u_ingress.decode_i4_q.error == ERR_NONE)) begin
            assert (g_ingress[h].g_unit.u_ingress.decode_i4_q.header.opcode inside {OP_RD, OP_WR, OP_WRM});
            assert (!g_ingress[h].g_unit.u_ingress.decode_i4_q.header.coherent);
          end
        end
      end

      // lemmas: counts, the error queue, the decode stage and the port register
      always_comb begin
        if (rst_n) begin
          assert (held == SUM_W'(g_ingress[h].g_unit.u_ingress.outstanding_q));
          assert (g_ingress[h].g_unit.u_ingress.outstanding_q <= (OUTSTANDING_W + 1)'(MAX_OUTSTANDING));
          assert (g_ingress[h].g_unit.u_ingress.u_error_queue.count_q <= 8'(ERROR_QUEUE_DEPTH));
          assert (g_ingress[h].g_unit.u_ingress.u_error_queue.write_index_q ==
                  7'(g_ingress[h].g_unit.u_ingress.u_error_queue.read_index_q +
                     g_ingress[h].g_unit.u_ingress.u_error_queue.count_q));
          if (u_response.g_host[h].u_host.select_q[NUM_CHANNELS]) begin
            assert (g_ingress[h].g_unit.u_ingress.u_error_queue.count_q != '0);
          end
          assert (ones(16'(u_response.g_host[h].u_host.select_q)) <= 5'd1);
          assert (ones(16'({g_ingress[h].g_unit.u_ingress.push_read_i4_q,
                            g_ingress[h].g_unit.u_ingress.push_write_i4_q})) <= 5'd1);
          assert ((push_channel != '0) == (g_ingress[h].g_unit.u_ingress.request_valid_i4_q &&
                  (g_ingress[h].g_unit.u_ingress.decode_i4_q.error == ERR_NONE)));
          if (g_ingress[h].g_unit.u_ingress.push_read_i4_q != '0) begin
            assert (g_ingress[h].g_unit.u_ingress.decode_i4_q.header.opcode == OP_RD);
          end
          if (g_ingress[h].g_unit.u_ingress.push_write_i4_q != '0) begin
            assert (g_ingress[h].g_unit.u_ingress.decode_i4_q.header.opcode != OP_RD);
          end
          if (u_response.g_host[h].u_host.rsp_valid_q) begin
            assert (release_tag[h].valid &&
                    (release_tag[h].tag == u_response.g_host[h].u_host.rsp_q.tag));
          end
          assert (g_ingress[h].g_unit.u_ingress.read_max_q == most(
              g_ingress[h].g_unit.u_ingress.g_channel[0].u_queue.queued_reads_q,
              g_ingress[h].g_unit.u_ingress.g_channel[1].u_queue.queued_reads_q));
          assert (g_ingress[h].g_unit.u_ingress.write_max_q == most(
              g_ingress[h].g_unit.u_ingress.g_channel[0].u_bank.slots_used_q,
              g_ingress[h].g_unit.u_ingress.g_channel[1].u_bank.slots_used_q));
        end
      end
`endif
    end
  end

`ifdef EDG_FORMAL_LEMMAS
  // lemmas: staging credits of each channel and host go round a closed loop
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_loop
    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
      if (CHECKED[h]) begin : g_checked
        logic [SUM_W-1:0] loop;

        always_comb begin
          loop = SUM_W'(g_channel[c].u_channel.u_tracker.u_ready.credit_q[h]) +
              SUM_W'(u_response.g_host[h].u_host.g_stage[c].u_staging.count_q) +
              SUM_W'(u_response.g_host[h].u_host.credit_return_q[c]) +
              SUM_W'(tracker_response[c].valid && (tracker_response_host[c] == HOST_ID_W'(h))) +
              SUM_W'((g_channel[c].u_channel.u_tracker.u_ready.move1_valid_q ||
                      g_channel[c].u_channel.u_tracker.u_ready.move1_snoop_q) &&
                     (g_channel[c].u_channel.u_tracker.u_ready.move1_host_q == HOST_ID_W'(h)));
          if (rst_n) begin
            assert (loop == SUM_W'(STAGING_DEPTH));
            assert (g_channel[c].u_channel.u_tracker.u_ready.credit_nonzero_q[h] ==
                    (g_channel[c].u_channel.u_tracker.u_ready.credit_q[h] != '0));
          end
        end
      end
    end
  end
`endif

`ifndef EDG_FORMAL_HOST
  // the watched cases happen
  logic [NUM_HOSTS-1:0] answered_q;
  logic [NUM_HOSTS-1:0] reused_q;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_cover
    logic accept_watched;
    logic answer_watched;

    assign accept_watched = g_ingress[h].g_unit.u_ingress.accept_i1 &&
        (g_ingress[h].g_unit.u_ingress.capture_i1_q.tag == watch_tag_i);
    assign answer_watched = rsp_valid[h] && (rsp_tag[h] == watch_tag_i);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        answered_q[h] <= 1'b0;
        reused_q[h] <= 1'b0;
      end else begin
        if (answer_watched) answered_q[h] <= 1'b1;
        if (accept_watched && answered_q[h]) reused_q[h] <= 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        cover (answer_watched && (rsp_opcode[h] == RSP_DATA));
        cover (answer_watched && (rsp_opcode[h] == RSP_CMP));
        cover (answer_watched && (rsp_opcode[h] == RSP_ERR) &&
               (u_response.g_host[h].u_host.rsp_q.error inside {ERR_UNMAPPED, ERR_NO_RIGHT}));
        cover (reused_q[h] && g_watch[h].g_checked.busy_watched);
        cover (release_tag[h].valid && (release_tag[h].tag == watch_tag_i) && fatal[h]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover ((g_channel[0].u_channel.phase_q[0] == PHASE_SENT) &&
             (g_channel[0].u_channel.phase_q[1] == PHASE_SENT) &&
             (g_channel[0].u_channel.requester_q[0] == LOG_REQUESTER) &&
             (g_channel[0].u_channel.requester_q[1] != LOG_REQUESTER));
    end
  end
`endif

endmodule
