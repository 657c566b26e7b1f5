module edg_top
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned TRACKERS = 192,
    parameter int unsigned LOG_RECORDS = 8192,
    parameter bit COHERENT = 1'b1,
    parameter int unsigned FILTER_SETS = 1024,
    parameter int unsigned FILTER_WAYS = 8
) (
    input  logic                                        clk,
    input  logic                                        rst_n,

    // host ports
    input  logic [NUM_HOSTS-1:0]                        host_pool_req_valid_i,
    input  logic [NUM_HOSTS-1:0][OPCODE_W-1:0]          host_pool_req_opcode_i,
    input  logic [NUM_HOSTS-1:0][TAG_W-1:0]             host_pool_req_tag_i,
    input  logic [NUM_HOSTS-1:0][HOST_LINE_W-1:0]       host_pool_req_line_i,
    input  logic [NUM_HOSTS-1:0][MASK_W-1:0]            host_pool_req_mask_i,
    input  logic [NUM_HOSTS-1:0][DATA_W-1:0]            host_pool_req_data_i,
    input  logic [NUM_HOSTS-1:0]                        host_pool_req_poison_i,
    input  logic [NUM_HOSTS-1:0][SNOOP_ID_W-1:0]        host_pool_req_snoop_id_i,
    output logic [NUM_HOSTS-1:0]                        pool_host_read_credit_o,
    output logic [NUM_HOSTS-1:0]                        pool_host_write_credit_o,
    output logic [NUM_HOSTS-1:0]                        pool_host_rsp_valid_o,
    output logic [NUM_HOSTS-1:0][RSP_OPCODE_W-1:0]      pool_host_rsp_opcode_o,
    output logic [NUM_HOSTS-1:0][TAG_W-1:0]             pool_host_rsp_tag_o,
    output logic [NUM_HOSTS-1:0][DATA_W-1:0]            pool_host_rsp_data_o,
    output logic [NUM_HOSTS-1:0]                        pool_host_rsp_poison_o,
    output logic [NUM_HOSTS-1:0][ERROR_W-1:0]           pool_host_rsp_error_o,
    output logic [NUM_HOSTS-1:0][HOST_LINE_W-1:0]       pool_host_rsp_line_o,
    output logic [NUM_HOSTS-1:0][SNOOP_ID_W-1:0]        pool_host_rsp_snoop_id_o,
    output logic [NUM_HOSTS-1:0][LOAD_CLASS_W-1:0]      pool_host_rsp_load_class_o,
    input  logic [NUM_HOSTS-1:0]                        host_pool_rsp_credit_i,
    input  logic [NUM_HOSTS-1:0]                        host_pool_link_up_i,
    output logic [NUM_HOSTS-1:0]                        pool_host_active_o,

    // axi4 masters, one per channel
    output logic [NUM_CHANNELS-1:0]                     pool_mem_awvalid_o,
    input  logic [NUM_CHANNELS-1:0]                     mem_pool_awready_i,
    output logic [NUM_CHANNELS-1:0][TRACKER_ID_W-1:0]   pool_mem_awid_o,
    output logic [NUM_CHANNELS-1:0][AXI_ADDR_W-1:0]     pool_mem_awaddr_o,
    output logic [NUM_CHANNELS-1:0][7:0]                pool_mem_awlen_o,
    output logic [NUM_CHANNELS-1:0][2:0]                pool_mem_awsize_o,
    output logic [NUM_CHANNELS-1:0][1:0]                pool_mem_awburst_o,
    output logic [NUM_CHANNELS-1:0]                     pool_mem_wvalid_o,
    input  logic [NUM_CHANNELS-1:0]                     mem_pool_wready_i,
    output logic [NUM_CHANNELS-1:0][DATA_W-1:0]         pool_mem_wdata_o,
    output logic [NUM_CHANNELS-1:0][MASK_W-1:0]         pool_mem_wstrb_o,
    output logic [NUM_CHANNELS-1:0]                     pool_mem_wlast_o,
    output logic [NUM_CHANNELS-1:0]                     pool_mem_wuser_o,
    input  logic [NUM_CHANNELS-1:0]                     mem_pool_bvalid_i,
    output logic [NUM_CHANNELS-1:0]                     pool_mem_bready_o,
    input  logic [NUM_CHANNELS-1:0][TRACKER_ID_W-1:0]   mem_pool_bid_i,
    input  logic [NUM_CHANNELS-1:0][1:0]                mem_pool_bresp_i,
    output logic [NUM_CHANNELS-1:0]                     pool_mem_arvalid_o,
    input  logic [NUM_CHANNELS-1:0]                     mem_pool_arready_i,
    output logic [NUM_CHANNELS-1:0][TRACKER_ID_W-1:0]   pool_mem_arid_o,
    output logic [NUM_CHANNELS-1:0][AXI_ADDR_W-1:0]     pool_mem_araddr_o,
    output logic [NUM_CHANNELS-1:0][7:0]                pool_mem_arlen_o,
    output logic [NUM_CHANNELS-1:0][2:0]                pool_mem_arsize_o,
    output logic [NUM_CHANNELS-1:0][1:0]                pool_mem_arburst_o,
    input  logic [NUM_CHANNELS-1:0]                     mem_pool_rvalid_i,
    output logic [NUM_CHANNELS-1:0]                     pool_mem_rready_o,
    input  logic [NUM_CHANNELS-1:0][TRACKER_ID_W-1:0]   mem_pool_rid_i,
    input  logic [NUM_CHANNELS-1:0][DATA_W-1:0]         mem_pool_rdata_i,
    input  logic [NUM_CHANNELS-1:0][1:0]                mem_pool_rresp_i,
    input  logic [NUM_CHANNELS-1:0]                     mem_pool_rlast_i,
    input  logic [NUM_CHANNELS-1:0]                     mem_pool_ruser_i,

    // apb4 slave
    input  logic                                        apb_psel_i,
    input  logic                                        apb_penable_i,
    input  logic                                        apb_pwrite_i,
    input  logic [APB_ADDR_W-1:0]                       apb_paddr_i,
    input  logic [APB_DATA_W-1:0]                       apb_pwdata_i,
    input  logic [APB_DATA_W/8-1:0]                     apb_pstrb_i,
    input  logic [2:0]                                  apb_pprot_i,
    output logic [APB_DATA_W-1:0]                       apb_prdata_o,
    output logic                                        apb_pready_o,
    output logic                                        apb_pslverr_o,

    output logic                                        pool_irq_o
);

  logic rst_sync_n;

  // registers
  config_t regs_config;
  logic [NUM_HOSTS-1:0] regs_ingress_restart;
  logic regs_extent_command_valid;
  extent_command_t regs_extent_command;
  logic [TIME_W-1:0] regs_time;
  trace_config_t regs_trace_config;
  trace_command_t regs_trace_command;
  logic [TIMEOUT_W-1:0] regs_replay_timeout;
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] regs_replay_length;

  // capture and replay control
  trace_status_t trace_regs_status;
  logic trace_regs_stopped;
  trace_arm_t trace_ingress_arm;
  trace_trigger_t [NUM_HOSTS-1:0] ingress_trace_trigger;
  trace_channel_command_t trace_channel_command;
  trace_channel_state_t [NUM_CHANNELS-1:0] log_trace_state;
  trace_counters_t [NUM_CHANNELS-1:0] log_regs_counters;
  logic [NUM_CHANNELS-1:0] log_regs_failed_read;
  logic trace_replay_busy;
  replay_status_t replay_regs_status;
  divergence_t replay_regs_divergence;
  logic replay_regs_diverged;
  logic replay_regs_done;
  replay_command_t replay_channel_command;
  replay_channel_state_t [NUM_CHANNELS-1:0] replay_control_state;
  logic replay_trace_active;

  // extent table
  extent_lookup_t [NUM_HOSTS-1:0] ingress_extent_lookup;
  extent_result_t [NUM_HOSTS-1:0] extent_ingress_result;
  epoch_event_t [NUM_HOSTS-1:0] ingress_extent_drop;
  logic [NUM_HOSTS-1:0] extent_ingress_write_pending;
  logic [NUM_HOSTS-1:0] extent_ingress_stall;
  logic [NUM_HOSTS-1:0] ingress_extent_idle;
  logic extent_init_done;
  extent_state_t extent_regs_state;
  logic extent_regs_done;
  extent_walk_t extent_filter_walk;
  reverse_write_t extent_filter_reverse;

  // snoop filters and walks
  walk_done_t [NUM_CHANNELS-1:0] filter_walk_done;
  walk_status_t [NUM_CHANNELS-1:0] filter_walk_status;
  filter_event_t [NUM_CHANNELS-1:0] filter_regs_event;
  victim_offer_t [NUM_CHANNELS-1:0] filter_evict;
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0][VICTIM_COUNT_W-1:0] filter_slots;
  logic [NUM_CHANNELS-1:0] arbiter_filter_capture_walk;
  logic [NUM_HOSTS-1:0] ingress_filter_fatal_walk;

  // host side
  queue_head_t [NUM_HOSTS-1:0][NUM_CHANNELS-1:0] ingress_arbiter_head;
  logic [NUM_HOSTS-1:0][NUM_CHANNELS-1:0] arbiter_ingress_pop;
  wdata_t [NUM_HOSTS-1:0][NUM_CHANNELS-1:0] ingress_tracker_wdata;
  error_response_t [NUM_HOSTS-1:0] ingress_response_error;
  logic [NUM_HOSTS-1:0] response_ingress_error_pop;
  tag_release_t [NUM_HOSTS-1:0] response_ingress_release;
  logic [NUM_HOSTS-1:0] response_ingress_credit_overflow;
  logic [NUM_HOSTS-1:0] response_ingress_timeout;
  logic [NUM_HOSTS-1:0] ingress_fatal;
  logic [NUM_HOSTS-1:0] ingress_qos_backpressed;
  host_state_t [NUM_HOSTS-1:0] ingress_regs_state;
  logic [NUM_HOSTS-1:0] ingress_regs_request;
  logic [NUM_HOSTS-1:0] ingress_tracker_tags_short;
  host_event_t [NUM_HOSTS-1:0] response_regs_event;
  answer_t [NUM_HOSTS-1:0] ingress_tracker_answer;
  snoop_sent_t [NUM_HOSTS-1:0] response_ingress_snoop;
  logic [NUM_CHANNELS-1:0][HOST_ID_W:0] response_regs_snoops;
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] tracker_ingress_snoop_held;
  logic [NUM_HOSTS-1:0] response_ingress_snoop_held;
  logic [NUM_HOSTS-1:0] snoop_held;

  // qos
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] qos_arbiter_min_ok;
  logic [NUM_HOSTS-1:0] qos_arbiter_max_ok;
  logic [NUM_HOSTS-1:0] qos_arbiter_satisfied;
  logic [NUM_HOSTS-1:0] qos_arbiter_owed;
  load_class_e [NUM_HOSTS-1:0] qos_response_load_class;
  host_config_t [NUM_HOSTS-1:0] regs_host_config;
  logic [NUM_HOSTS-1:0][WEIGHT_W-1:0] regs_arbiter_weight;
  logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] regs_tracker_reserve;
  logic [NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] regs_tracker_cap;

  // channel side
  grant_t [NUM_CHANNELS-1:0] arbiter_grant;
  wdata_read_t [NUM_CHANNELS-1:0] tracker_ingress_wdata_read;
  epoch_done_t [NUM_CHANNELS-1:0][COMPLETE_PORTS-1:0] tracker_extent_done;
  response_t [NUM_CHANNELS-1:0] tracker_response;
  logic [NUM_CHANNELS-1:0][HOST_ID_W-1:0] tracker_response_host;
  logic [NUM_CHANNELS-1:0][NUM_HOSTS-1:0] response_tracker_credit;
  channel_event_t [NUM_CHANNELS-1:0] tracker_regs_event;
  coherent_event_t [NUM_CHANNELS-1:0] tracker_regs_coherent;

  edg_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // configuration fan-out
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host_config
    assign regs_host_config[h]     = regs_config.host[h];
    assign regs_arbiter_weight[h]  = regs_config.host[h].weight;
    assign regs_tracker_reserve[h] = regs_config.host[h].tracker_reserve;
    assign regs_tracker_cap[h]     = regs_config.host[h].tracker_cap;
  end

  edg_regs #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .TRACKERS    (TRACKERS),
      .LOG_RECORDS (LOG_RECORDS),
      .COHERENT    (COHERENT)
  ) u_regs (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .apb_psel_i                 (apb_psel_i),
      .apb_penable_i              (apb_penable_i),
      .apb_pwrite_i               (apb_pwrite_i),
      .apb_paddr_i                (apb_paddr_i),
      .apb_pwdata_i               (apb_pwdata_i),
      .apb_pstrb_i                (apb_pstrb_i),
      .apb_pprot_i                (apb_pprot_i),
      .apb_prdata_o               (apb_prdata_o),
      .apb_pready_o               (apb_pready_o),
      .apb_pslverr_o              (apb_pslverr_o),
      .regs_config_o              (regs_config),
      .regs_ingress_restart_o     (regs_ingress_restart),
      .regs_extent_command_valid_o(regs_extent_command_valid),
      .regs_extent_command_o      (regs_extent_command),
      .regs_time_o                (regs_time),
      .regs_trace_config_o        (regs_trace_config),
      .regs_trace_command_o       (regs_trace_command),
      .regs_replay_timeout_o      (regs_replay_timeout),
      .regs_replay_length_o       (regs_replay_length),
      .trace_regs_status_i        (trace_regs_status),
      .trace_regs_stopped_i       (trace_regs_stopped),
      .log_regs_counters_i        (log_regs_counters),
      .log_regs_failed_read_i     (log_regs_failed_read),
      .replay_regs_status_i       (replay_regs_status),
      .replay_regs_divergence_i   (replay_regs_divergence),
      .replay_regs_diverged_i     (replay_regs_diverged),
      .replay_regs_done_i         (replay_regs_done),
      .extent_regs_state_i        (extent_regs_state),
      .extent_regs_done_i         (extent_regs_done),
      .extent_init_done_i         (extent_init_done),
      .ingress_regs_state_i       (ingress_regs_state),
      .ingress_regs_request_i     (ingress_regs_request),
      .response_regs_event_i      (response_regs_event),
      .tracker_regs_event_i       (tracker_regs_event),
      .filter_regs_walk_status_i  (filter_walk_status),
      .filter_regs_event_i        (filter_regs_event),
      .response_regs_snoops_i     (response_regs_snoops),
      .tracker_regs_coherent_i    (tracker_regs_coherent),
      .pool_irq_o                 (pool_irq_o)
  );

  edg_extent_table #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .COHERENT    (COHERENT)
  ) u_extent_table (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .ingress_extent_lookup_i       (ingress_extent_lookup),
      .extent_ingress_result_o       (extent_ingress_result),
      .ingress_extent_drop_i         (ingress_extent_drop),
      .extent_ingress_write_pending_o(extent_ingress_write_pending),
      .extent_ingress_stall_o        (extent_ingress_stall),
      .ingress_extent_idle_i         (ingress_extent_idle),
      .extent_init_done_o            (extent_init_done),
      .tracker_extent_done_i         (tracker_extent_done),
      .extent_filter_walk_o          (extent_filter_walk),
      .filter_extent_walk_done_i     (filter_walk_done),
      .extent_filter_reverse_o       (extent_filter_reverse),
      .regs_extent_command_valid_i   (regs_extent_command_valid),
      .regs_extent_command_i         (regs_extent_command),
      .regs_extent_trace_base_i      (regs_config.trace_base),
      .extent_regs_state_o           (extent_regs_state),
      .extent_regs_done_o            (extent_regs_done)
  );

  edg_trace_control #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_trace_control (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .regs_trace_config_i     (regs_trace_config),
      .regs_trace_command_i    (regs_trace_command),
      .regs_trace_base_i       (regs_config.trace_base),
      .regs_trace_log_reserve_i(regs_config.log_reserve),
      .regs_trace_time_i       (regs_time),
      .trace_regs_status_o     (trace_regs_status),
      .trace_regs_stopped_o    (trace_regs_stopped),
      .trace_ingress_arm_o     (trace_ingress_arm),
      .ingress_trace_trigger_i (ingress_trace_trigger),
      .trace_channel_command_o (trace_channel_command),
      .log_trace_state_i       (log_trace_state),
      .replay_trace_active_i   (replay_trace_active),
      .trace_replay_busy_o     (trace_replay_busy)
  );

  edg_replay_control #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_replay_control (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .regs_replay_command_i    (regs_trace_command),
      .regs_replay_trace_base_i (regs_config.trace_base),
      .regs_replay_log_reserve_i(regs_config.log_reserve),
      .replay_regs_status_o     (replay_regs_status),
      .replay_regs_divergence_o (replay_regs_divergence),
      .replay_regs_diverged_o   (replay_regs_diverged),
      .replay_regs_done_o       (replay_regs_done),
      .ingress_replay_state_i   (ingress_regs_state),
      .extent_replay_busy_i     (extent_regs_state.busy),
      .trace_replay_busy_i      (trace_replay_busy),
      .filter_replay_walk_status_i(filter_walk_status),
      .filter_replay_evict_i    (filter_evict),
      .filter_replay_slots_i    (filter_slots),
      .log_replay_state_i       (log_trace_state),
      .replay_channel_command_o (replay_channel_command),
      .replay_control_state_i   (replay_control_state),
      .replay_trace_active_o    (replay_trace_active)
  );

  // host ingress
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_ingress
    wdata_read_t [NUM_CHANNELS-1:0] ingress_wdata_read;
    logic [NUM_CHANNELS-1:0] ingress_pop;

    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_bank
      assign ingress_wdata_read[c] = tracker_ingress_wdata_read[c];
      assign ingress_pop[c]        = arbiter_ingress_pop[h][c];
    end

    edg_ingress #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .HOST_ID     (h),
        .TRACKERS    (TRACKERS),
        .COHERENT    (COHERENT)
    ) u_ingress (
        .clk                              (clk),
        .rst_n                            (rst_sync_n),
        .host_pool_req_valid_i            (host_pool_req_valid_i[h]),
        .host_pool_req_opcode_i           (host_pool_req_opcode_i[h]),
        .host_pool_req_tag_i              (host_pool_req_tag_i[h]),
        .host_pool_req_line_i             (host_pool_req_line_i[h]),
        .host_pool_req_mask_i             (host_pool_req_mask_i[h]),
        .host_pool_req_data_i             (host_pool_req_data_i[h]),
        .host_pool_req_poison_i           (host_pool_req_poison_i[h]),
        .host_pool_req_snoop_id_i         (host_pool_req_snoop_id_i[h]),
        .pool_host_read_credit_o          (pool_host_read_credit_o[h]),
        .pool_host_write_credit_o         (pool_host_write_credit_o[h]),
        .host_pool_link_up_i              (host_pool_link_up_i[h]),
        .pool_host_active_o               (pool_host_active_o[h]),
        .regs_ingress_config_i            (regs_host_config[h]),
        .regs_ingress_trace_base_i        (regs_config.trace_base),
        .regs_ingress_restart_i           (regs_ingress_restart[h]),
        .regs_ingress_time_i              (regs_time),
        .ingress_extent_lookup_o          (ingress_extent_lookup[h]),
        .extent_ingress_result_i          (extent_ingress_result[h]),
        .ingress_extent_drop_o            (ingress_extent_drop[h]),
        .extent_ingress_write_pending_i   (extent_ingress_write_pending[h]),
        .extent_ingress_stall_i           (extent_ingress_stall[h]),
        .ingress_extent_idle_o            (ingress_extent_idle[h]),
        .extent_ingress_init_done_i       (extent_init_done),
        .ingress_arbiter_head_o           (ingress_arbiter_head[h]),
        .trace_ingress_arm_i              (trace_ingress_arm),
        .ingress_trace_trigger_o          (ingress_trace_trigger[h]),
        .arbiter_ingress_pop_i            (ingress_pop),
        .tracker_ingress_wdata_read_i     (ingress_wdata_read),
        .ingress_tracker_wdata_o          (ingress_tracker_wdata[h]),
        .ingress_response_error_o         (ingress_response_error[h]),
        .response_ingress_error_pop_i     (response_ingress_error_pop[h]),
        .response_ingress_release_i       (response_ingress_release[h]),
        .response_ingress_credit_overflow_i(response_ingress_credit_overflow[h]),
        .response_ingress_timeout_i       (response_ingress_timeout[h]),
        .ingress_fatal_o                  (ingress_fatal[h]),
        .ingress_qos_backpressed_o        (ingress_qos_backpressed[h]),
        .ingress_regs_state_o             (ingress_regs_state[h]),
        .ingress_regs_request_o           (ingress_regs_request[h]),
        .ingress_tracker_tags_short_o     (ingress_tracker_tags_short[h]),
        .response_ingress_snoop_i         (response_ingress_snoop[h]),
        .ingress_tracker_answer_o         (ingress_tracker_answer[h]),
        .regs_ingress_snoop_timeout_i     (regs_config.snoop_timeout),
        .ingress_filter_fatal_walk_o      (ingress_filter_fatal_walk[h]),
        .filter_ingress_walk_done_i       (filter_walk_done),
        .response_ingress_snoop_held_i    (snoop_held[h])
    );
  end

  // snoops to a host still queued on any channel or staged
  always_comb begin
    snoop_held = response_ingress_snoop_held;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) snoop_held |= tracker_ingress_snoop_held[c];
  end

  edg_qos #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_qos (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .regs_qos_config_i        (regs_host_config),
      .arbiter_qos_grant_i      (arbiter_grant),
      .ingress_qos_backpressed_i(ingress_qos_backpressed),
      .qos_arbiter_min_ok_o     (qos_arbiter_min_ok),
      .qos_arbiter_max_ok_o     (qos_arbiter_max_ok),
      .qos_response_load_class_o(qos_response_load_class),
      .qos_arbiter_satisfied_o  (qos_arbiter_satisfied),
      .qos_arbiter_owed_o       (qos_arbiter_owed)
  );

  // channel slices
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    queue_head_t [NUM_HOSTS-1:0] channel_head;
    logic [NUM_HOSTS-1:0] channel_pop;
    wdata_t [NUM_HOSTS-1:0] channel_wdata;
    logic [NUM_HOSTS-1:0] tracker_arbiter_entry_ok;
    logic tracker_arbiter_log_entry_ok;
    logic [TRACKER_ID_W-1:0] tracker_arbiter_free_entry;
    logic arbiter_tracker_alloc;
    logic [REQUESTER_ID_W-1:0] arbiter_tracker_alloc_requester;
    logic [COMPLETE_PORTS-1:0] tracker_arbiter_second_done;
    logic hazard_arbiter_ready;
    issue_t hazard_tracker_issue;
    complete_t hazard_tracker_release;
    logic tracker_hazard_issue_ready;
    complete_t [COMPLETE_PORTS-1:0] tracker_hazard_complete;
    filter_plan_t filter_tracker_plan;
    logic [NUM_HOSTS-1:0][VICTIM_COUNT_W-1:0] filter_arbiter_slots;
    walk_slot_t filter_arbiter_walk;
    complete_t tracker_filter_evicted;
    logic tracker_arbiter_evict_entry_ok;
    answer_t [NUM_HOSTS-1:0] channel_answer;
    logic replay_arbiter_lost;

    assign filter_slots[c] = filter_arbiter_slots;
    logic arbiter_log_grant;
    logic arbiter_replay_grant;
    logic [SEQ_W-1:0] arbiter_log_next_seq;
    logic log_arbiter_request;
    logic log_arbiter_urgent;
    logic log_arbiter_hold;
    header_t log_arbiter_header;
    log_wdata_read_t tracker_log_wdata_read;
    wdata_t log_tracker_wdata;
    log_rdata_t tracker_log_rdata;
    logic tracker_log_write_done;
    logic [LOG_INDEX_W-1:0] tracker_log_write_index;
    logic [1:0] tracker_log_write_resp;
    log_line_t log_replay_line;
    logic replay_log_pop;
    logic replay_log_done;
    logic replay_arbiter_active;
    logic replay_arbiter_valid;
    logic [HOST_ID_W-1:0] replay_arbiter_host;
    opcode_e replay_arbiter_opcode;
    logic [POOL_LINE_W-1:0] replay_arbiter_line;

    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
      assign channel_head[h]           = ingress_arbiter_head[h][c];
      assign arbiter_ingress_pop[h][c] = channel_pop[h];
      assign channel_wdata[h]          = ingress_tracker_wdata[h][c];

      always_comb begin
        channel_answer[h] = ingress_tracker_answer[h];
        channel_answer[h].valid = ingress_tracker_answer[h].valid &&
            (ingress_tracker_answer[h].channel == CHANNEL_ID_W'(c));
      end
    end

    if (COHERENT) begin : g_filter
      walk_start_t walk_start;

      always_comb begin
        walk_start                  = '0;
        walk_start.coherent_release = extent_filter_walk.valid;
        walk_start.extent           = extent_filter_walk.pool_extent;
        walk_start.fatal            = MAX_HOSTS'(ingress_filter_fatal_walk);
        walk_start.capture          = arbiter_filter_capture_walk[c];
        walk_start.replay           = replay_channel_command.start;
      end

      edg_filter #(
          .NUM_HOSTS   (NUM_HOSTS),
          .NUM_CHANNELS(NUM_CHANNELS),
          .CHANNEL     (c),
          .TRACKERS    (TRACKERS),
          .FILTER_SETS (FILTER_SETS),
          .FILTER_WAYS (FILTER_WAYS)
      ) u_filter (
          .clk                     (clk),
          .rst_n                   (rst_sync_n),
          .arbiter_filter_grant_i  (arbiter_grant[c]),
          .ingress_filter_fatal_i  (ingress_fatal),
          .walk_filter_start_i     (walk_start),
          .replay_filter_active_i  (replay_regs_status.active),
          .tracker_filter_evicted_i(tracker_filter_evicted),
          .extent_filter_reverse_i (extent_filter_reverse),
          .filter_arbiter_slots_o  (filter_arbiter_slots),
          .filter_arbiter_evict_o  (filter_evict[c]),
          .filter_arbiter_walk_o   (filter_arbiter_walk),
          .filter_tracker_plan_o   (filter_tracker_plan),
          .filter_walk_done_o      (filter_walk_done[c]),
          .filter_walk_status_o    (filter_walk_status[c]),
          .filter_regs_event_o     (filter_regs_event[c])
      );
    end else begin : g_no_filter
      // without the filter a capture or replay start walk ends in the next cycle
      walk_done_t walk_done_q;

      always_ff @(posedge clk or negedge rst_sync_n) begin
        if (!rst_sync_n) begin
          walk_done_q <= '0;
        end else begin
          walk_done_q.valid  <= arbiter_filter_capture_walk[c] || replay_channel_command.start;
          walk_done_q.reason <= arbiter_filter_capture_walk[c] ? WALK_CAPTURE : WALK_REPLAY;
          walk_done_q.host   <= '0;
        end
      end

      // the walk requests and the reverse index have no filter to go to
      // verilator lint_off UNUSEDSIGNAL
      logic unused_walk;
      assign unused_walk = ^{extent_filter_walk, extent_filter_reverse, ingress_filter_fatal_walk,
                             tracker_filter_evicted};
      // verilator lint_on UNUSEDSIGNAL

      assign filter_tracker_plan     = '0;
      assign filter_arbiter_slots    = '{default: VICTIM_COUNT_W'(VICTIM_SLOTS)};
      assign filter_evict[c]         = '0;
      assign filter_arbiter_walk     = '0;
      assign filter_walk_done[c]     = walk_done_q;
      assign filter_walk_status[c]   = '0;
      assign filter_regs_event[c]    = '0;
    end

    edg_arbiter #(
        .NUM_HOSTS(NUM_HOSTS),
        .TRACKERS (TRACKERS),
        .COHERENT (COHERENT)
    ) u_arbiter (
        .clk                              (clk),
        .rst_n                            (rst_sync_n),
        .ingress_arbiter_head_i           (channel_head),
        .arbiter_ingress_pop_o            (channel_pop),
        .qos_arbiter_min_ok_i             (qos_arbiter_min_ok[c]),
        .qos_arbiter_max_ok_i             (qos_arbiter_max_ok),
        .qos_arbiter_satisfied_i          (qos_arbiter_satisfied),
        .qos_arbiter_owed_i               (qos_arbiter_owed),
        .tracker_arbiter_entry_ok_i       (tracker_arbiter_entry_ok),
        .tracker_arbiter_log_entry_ok_i   (tracker_arbiter_log_entry_ok),
        .tracker_arbiter_free_entry_i     (tracker_arbiter_free_entry),
        .hazard_arbiter_ready_i           (hazard_arbiter_ready),
        .tracker_arbiter_second_done_i    (tracker_arbiter_second_done),
        .regs_arbiter_weight_i            (regs_arbiter_weight),
        .regs_arbiter_log_weight_i        (regs_config.log_weight),
        .regs_arbiter_inflight_limit_i    (regs_config.inflight_limit),
        .log_arbiter_request_i            (log_arbiter_request),
        .log_arbiter_urgent_i             (log_arbiter_urgent),
        .log_arbiter_hold_i               (log_arbiter_hold),
        .log_arbiter_header_i             (log_arbiter_header),
        .arbiter_log_grant_o              (arbiter_log_grant),
        .replay_arbiter_active_i          (replay_arbiter_active),
        .replay_arbiter_valid_i           (replay_arbiter_valid),
        .replay_arbiter_host_i            (replay_arbiter_host),
        .replay_arbiter_opcode_i          (replay_arbiter_opcode),
        .replay_arbiter_line_i            (replay_arbiter_line),
        .arbiter_replay_grant_o           (arbiter_replay_grant),
        .regs_arbiter_time_i              (regs_time),
        .trace_arbiter_command_i          (trace_channel_command),
        .tracker_arbiter_complete_i       (tracker_hazard_complete),
        .arbiter_log_next_seq_o           (arbiter_log_next_seq),
        .arbiter_tracker_alloc_o          (arbiter_tracker_alloc),
        .arbiter_tracker_alloc_requester_o(arbiter_tracker_alloc_requester),
        .arbiter_grant_o                  (arbiter_grant[c]),
        .filter_arbiter_slots_i           (filter_arbiter_slots),
        .filter_arbiter_evict_i           (filter_evict[c]),
        .filter_arbiter_walk_i            (filter_arbiter_walk),
        .tracker_arbiter_evict_entry_ok_i (tracker_arbiter_evict_entry_ok),
        .replay_arbiter_lost_i            (replay_arbiter_lost),
        .arbiter_filter_capture_walk_o    (arbiter_filter_capture_walk[c]),
        .filter_arbiter_walk_done_i       (filter_walk_done[c])
    );

    edg_hazard #(
        .TRACKERS(TRACKERS)
    ) u_hazard (
        .clk                         (clk),
        .rst_n                       (rst_sync_n),
        .arbiter_hazard_grant_i      (arbiter_grant[c]),
        .tracker_hazard_complete_i   (tracker_hazard_complete),
        .hazard_tracker_issue_o      (hazard_tracker_issue),
        .tracker_hazard_issue_ready_i(tracker_hazard_issue_ready),
        .hazard_tracker_release_o    (hazard_tracker_release),
        .hazard_arbiter_ready_o      (hazard_arbiter_ready)
    );

    edg_tracker #(
        .NUM_HOSTS   (NUM_HOSTS),
        .NUM_CHANNELS(NUM_CHANNELS),
        .CHANNEL     (c),
        .TRACKERS    (TRACKERS),
        .COHERENT    (COHERENT)
    ) u_tracker (
        .clk                              (clk),
        .rst_n                            (rst_sync_n),
        .regs_tracker_reserve_i           (regs_tracker_reserve),
        .regs_tracker_cap_i               (regs_tracker_cap),
        .regs_tracker_log_reserve_i       (regs_config.log_reserve),
        .tracker_arbiter_entry_ok_o       (tracker_arbiter_entry_ok),
        .tracker_arbiter_log_entry_ok_o   (tracker_arbiter_log_entry_ok),
        .tracker_arbiter_free_entry_o     (tracker_arbiter_free_entry),
        .arbiter_tracker_alloc_i          (arbiter_tracker_alloc),
        .arbiter_tracker_alloc_requester_i(arbiter_tracker_alloc_requester),
        .arbiter_tracker_grant_i          (arbiter_grant[c]),
        .tracker_arbiter_second_done_o    (tracker_arbiter_second_done),
        .hazard_tracker_issue_i           (hazard_tracker_issue),
        .hazard_tracker_release_i         (hazard_tracker_release),
        .tracker_hazard_issue_ready_o     (tracker_hazard_issue_ready),
        .tracker_hazard_complete_o        (tracker_hazard_complete),
        .tracker_extent_done_o            (tracker_extent_done[c]),
        .tracker_ingress_wdata_read_o     (tracker_ingress_wdata_read[c]),
        .ingress_tracker_wdata_i          (channel_wdata),
        .tracker_log_wdata_read_o         (tracker_log_wdata_read),
        .log_tracker_wdata_i              (log_tracker_wdata),
        .tracker_log_rdata_o              (tracker_log_rdata),
        .tracker_log_write_done_o         (tracker_log_write_done),
        .tracker_log_write_index_o        (tracker_log_write_index),
        .tracker_log_write_resp_o         (tracker_log_write_resp),
        .pool_mem_awvalid_o               (pool_mem_awvalid_o[c]),
        .mem_pool_awready_i               (mem_pool_awready_i[c]),
        .pool_mem_awid_o                  (pool_mem_awid_o[c]),
        .pool_mem_awaddr_o                (pool_mem_awaddr_o[c]),
        .pool_mem_awlen_o                 (pool_mem_awlen_o[c]),
        .pool_mem_awsize_o                (pool_mem_awsize_o[c]),
        .pool_mem_awburst_o               (pool_mem_awburst_o[c]),
        .pool_mem_wvalid_o                (pool_mem_wvalid_o[c]),
        .mem_pool_wready_i                (mem_pool_wready_i[c]),
        .pool_mem_wdata_o                 (pool_mem_wdata_o[c]),
        .pool_mem_wstrb_o                 (pool_mem_wstrb_o[c]),
        .pool_mem_wlast_o                 (pool_mem_wlast_o[c]),
        .pool_mem_wuser_o                 (pool_mem_wuser_o[c]),
        .mem_pool_bvalid_i                (mem_pool_bvalid_i[c]),
        .pool_mem_bready_o                (pool_mem_bready_o[c]),
        .mem_pool_bid_i                   (mem_pool_bid_i[c]),
        .mem_pool_bresp_i                 (mem_pool_bresp_i[c]),
        .pool_mem_arvalid_o               (pool_mem_arvalid_o[c]),
        .mem_pool_arready_i               (mem_pool_arready_i[c]),
        .pool_mem_arid_o                  (pool_mem_arid_o[c]),
        .pool_mem_araddr_o                (pool_mem_araddr_o[c]),
        .pool_mem_arlen_o                 (pool_mem_arlen_o[c]),
        .pool_mem_arsize_o                (pool_mem_arsize_o[c]),
        .pool_mem_arburst_o               (pool_mem_arburst_o[c]),
        .mem_pool_rvalid_i                (mem_pool_rvalid_i[c]),
        .pool_mem_rready_o                (pool_mem_rready_o[c]),
        .mem_pool_rid_i                   (mem_pool_rid_i[c]),
        .mem_pool_rdata_i                 (mem_pool_rdata_i[c]),
        .mem_pool_rresp_i                 (mem_pool_rresp_i[c]),
        .mem_pool_rlast_i                 (mem_pool_rlast_i[c]),
        .mem_pool_ruser_i                 (mem_pool_ruser_i[c]),
        .tracker_response_o               (tracker_response[c]),
        .tracker_response_host_o          (tracker_response_host[c]),
        .response_tracker_credit_i        (response_tracker_credit[c]),
        .tracker_regs_event_o             (tracker_regs_event[c]),
        .filter_tracker_plan_i            (filter_tracker_plan),
        .ingress_tracker_answer_i         (channel_answer),
        .ingress_tracker_fatal_i          (ingress_fatal),
        .ingress_tracker_tags_short_i     (ingress_tracker_tags_short),
        .regs_tracker_evict_reserve_i     (regs_config.evict_reserve),
        .tracker_arbiter_evict_entry_ok_o (tracker_arbiter_evict_entry_ok),
        .tracker_filter_evicted_o         (tracker_filter_evicted),
        .tracker_regs_coherent_o          (tracker_regs_coherent[c]),
        .tracker_ingress_snoop_held_o     (tracker_ingress_snoop_held[c])
    );

    edg_trace_logger #(
        .NUM_HOSTS   (NUM_HOSTS),
        .NUM_CHANNELS(NUM_CHANNELS),
        .CHANNEL     (c),
        .LOG_RECORDS (LOG_RECORDS)
    ) u_trace_logger (
        .clk                      (clk),
        .rst_n                    (rst_sync_n),
        .regs_log_time_i          (regs_time),
        .regs_log_trace_base_i    (regs_config.trace_base),
        .trace_log_command_i      (trace_channel_command),
        .log_trace_state_o        (log_trace_state[c]),
        .log_regs_counters_o      (log_regs_counters[c]),
        .log_regs_failed_read_o   (log_regs_failed_read[c]),
        .arbiter_log_commit_i     (arbiter_grant[c]),
        .arbiter_log_next_seq_i   (arbiter_log_next_seq),
        .log_arbiter_request_o    (log_arbiter_request),
        .log_arbiter_urgent_o     (log_arbiter_urgent),
        .log_arbiter_hold_o       (log_arbiter_hold),
        .log_arbiter_header_o     (log_arbiter_header),
        .arbiter_log_grant_i      (arbiter_log_grant),
        .tracker_log_wdata_read_i (tracker_log_wdata_read),
        .log_tracker_wdata_o      (log_tracker_wdata),
        .tracker_log_rdata_i      (tracker_log_rdata),
        .tracker_log_write_done_i (tracker_log_write_done),
        .tracker_log_write_index_i(tracker_log_write_index),
        .tracker_log_write_resp_i (tracker_log_write_resp),
        .replay_log_command_i     (replay_channel_command),
        .log_replay_line_o        (log_replay_line),
        .replay_log_pop_i         (replay_log_pop),
        .replay_log_done_i        (replay_log_done)
    );

    edg_replay_sequencer #(
        .NUM_HOSTS   (NUM_HOSTS),
        .NUM_CHANNELS(NUM_CHANNELS),
        .CHANNEL     (c)
    ) u_replay_sequencer (
        .clk                       (clk),
        .rst_n                     (rst_sync_n),
        .replay_sequencer_command_i(replay_channel_command),
        .regs_replay_length_i      (regs_replay_length[c]),
        .regs_replay_timeout_i     (regs_replay_timeout),
        .replay_control_state_o    (replay_control_state[c]),
        .log_replay_line_i         (log_replay_line),
        .replay_log_pop_o          (replay_log_pop),
        .replay_log_done_o         (replay_log_done),
        .ingress_replay_head_i     (channel_head),
        .ingress_replay_fatal_i    (ingress_fatal),
        .ingress_replay_active_i   (pool_host_active_o),
        .replay_arbiter_active_o   (replay_arbiter_active),
        .replay_arbiter_valid_o    (replay_arbiter_valid),
        .replay_arbiter_host_o     (replay_arbiter_host),
        .replay_arbiter_opcode_o   (replay_arbiter_opcode),
        .replay_arbiter_line_o     (replay_arbiter_line),
        .arbiter_replay_grant_i    (arbiter_replay_grant),
        .replay_arbiter_lost_o     (replay_arbiter_lost),
        .filter_replay_evict_i     (filter_evict[c]),
        .filter_replay_walk_done_i (filter_walk_done[c])
    );
  end

  edg_response #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .COHERENT    (COHERENT)
  ) u_response (
      .clk                               (clk),
      .rst_n                             (rst_sync_n),
      .tracker_response_i                (tracker_response),
      .tracker_response_host_i           (tracker_response_host),
      .response_tracker_credit_o         (response_tracker_credit),
      .ingress_response_error_i          (ingress_response_error),
      .response_ingress_error_pop_o      (response_ingress_error_pop),
      .response_ingress_release_o        (response_ingress_release),
      .ingress_fatal_i                   (ingress_fatal),
      .ingress_active_i                  (pool_host_active_o),
      .response_ingress_credit_overflow_o(response_ingress_credit_overflow),
      .response_ingress_timeout_o        (response_ingress_timeout),
      .qos_response_load_class_i         (qos_response_load_class),
      .regs_response_timeout_i           (regs_config.rsp_timeout),
      .host_pool_rsp_credit_i            (host_pool_rsp_credit_i),
      .pool_host_rsp_valid_o             (pool_host_rsp_valid_o),
      .pool_host_rsp_opcode_o            (pool_host_rsp_opcode_o),
      .pool_host_rsp_tag_o               (pool_host_rsp_tag_o),
      .pool_host_rsp_data_o              (pool_host_rsp_data_o),
      .pool_host_rsp_poison_o            (pool_host_rsp_poison_o),
      .pool_host_rsp_error_o             (pool_host_rsp_error_o),
      .pool_host_rsp_load_class_o        (pool_host_rsp_load_class_o),
      .pool_host_rsp_line_o              (pool_host_rsp_line_o),
      .pool_host_rsp_snoop_id_o          (pool_host_rsp_snoop_id_o),
      .response_ingress_snoop_o          (response_ingress_snoop),
      .response_regs_snoops_o            (response_regs_snoops),
      .response_ingress_snoop_held_o     (response_ingress_snoop_held),
      .response_regs_event_o             (response_regs_event)
  );

endmodule
