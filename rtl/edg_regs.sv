module edg_regs
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS    = 8,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned TRACKERS     = 192,
    parameter int unsigned LOG_RECORDS  = 8192,
    parameter bit          COHERENT     = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // apb4 slave
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [  APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [  APB_DATA_W-1:0] apb_pwdata_i,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb_i,
    // protection attributes are accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  APB_DATA_W-1:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o,

    // configuration and commands
    output config_t                         regs_config_o,
    output logic            [NUM_HOSTS-1:0] regs_ingress_restart_o,
    output logic                            regs_extent_command_valid_o,
    output extent_command_t                 regs_extent_command_o,
    output logic            [   TIME_W-1:0] regs_time_o,

    // trace capture and replay
    output trace_config_t                                   regs_trace_config_o,
    output trace_command_t                                  regs_trace_command_o,
    output logic            [   TIMEOUT_W-1:0]              regs_replay_timeout_o,
    output logic            [NUM_CHANNELS-1:0][COUNT_W-1:0] regs_replay_length_o,
    input  trace_status_t                                   trace_regs_status_i,
    input  logic                                            trace_regs_stopped_i,
    input  trace_counters_t [NUM_CHANNELS-1:0]              log_regs_counters_i,
    input  logic            [NUM_CHANNELS-1:0]              log_regs_failed_read_i,
    input  replay_status_t                                  replay_regs_status_i,
    input  divergence_t                                     replay_regs_divergence_i,
    input  logic                                            replay_regs_diverged_i,
    input  logic                                            replay_regs_done_i,

    // status and events
    input extent_state_t                     extent_regs_state_i,
    input logic                              extent_regs_done_i,
    input logic                              extent_init_done_i,
    input host_state_t    [   NUM_HOSTS-1:0] ingress_regs_state_i,
    input logic           [   NUM_HOSTS-1:0] ingress_regs_request_i,
    input host_event_t    [   NUM_HOSTS-1:0] response_regs_event_i,
    input channel_event_t [NUM_CHANNELS-1:0] tracker_regs_event_i,

    // snoop filters
    input walk_status_t    [NUM_CHANNELS-1:0]              filter_regs_walk_status_i,
    input filter_event_t   [NUM_CHANNELS-1:0]              filter_regs_event_i,
    input logic            [NUM_CHANNELS-1:0][HOST_ID_W:0] response_regs_snoops_i,
    input coherent_event_t [NUM_CHANNELS-1:0]              tracker_regs_coherent_i,

    output logic pool_irq_o
);

  localparam int unsigned HOST_NUMBER_W = 4;
  localparam int unsigned TIME_HI_W = TIME_W - APB_DATA_W;
  localparam int unsigned TIME_HALF_W = TIME_W / 2;
  localparam logic [TIME_HALF_W-1:0] TIME_CARRY_AT = {{(TIME_HALF_W - 1) {1'b1}}, 1'b0};

  // reset values
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = WEIGHT_W'(1);
  localparam logic [RATE_W-1:0] MAX_RATE_RESET = RATE_W'(20'h1_0000);
  localparam logic [DEPTH_W-1:0] MAX_DEPTH_RESET = DEPTH_W'(64);
  localparam logic [DEPTH_W-1:0] MIN_DEPTH_RESET = DEPTH_W'(16);
  localparam logic [TRACKER_COUNT_W-1:0] RESERVE_RESET = TRACKER_COUNT_W'(1);
  localparam logic [TRACKER_COUNT_W-1:0] CAP_RESET = TRACKER_COUNT_W'(TRACKERS);
  localparam logic [CREDIT_W-1:0] READ_CREDITS_RESET = CREDIT_W'(READ_SHARE);
  localparam logic [CREDIT_W-1:0] WRITE_CREDITS_RESET = CREDIT_W'(WRITE_SHARE);
  localparam logic [INFLIGHT_W-1:0] INFLIGHT_LIMIT_RESET = INFLIGHT_W'(TRACKERS);
  localparam logic [TIMEOUT_W-1:0] RSP_TIMEOUT_RESET = TIMEOUT_W'(20'h1_0000);
  localparam logic [WEIGHT_W-1:0] LOG_WEIGHT_RESET = WEIGHT_W'(1);
  localparam int unsigned LOG_RESERVE_SHARE = TRACKERS * 11 / 64;
  localparam logic [TRACKER_COUNT_W-1:0] LOG_RESERVE_RESET =
      TRACKER_COUNT_W'((LOG_RESERVE_SHARE > 1) ? LOG_RESERVE_SHARE : 1);
  localparam logic [URGENT_W-1:0] URGENT_RESET = URGENT_W'(LOG_RECORDS / 8);
  localparam logic [TIMEOUT_W-1:0] REPLAY_TIMEOUT_RESET = TIMEOUT_W'(20'h1_0000);

  localparam host_config_t HOST_RESET = '{
      weight: WEIGHT_RESET,
      max_rate: MAX_RATE_RESET,
      max_depth: MAX_DEPTH_RESET,
      min_rate: '0,
      min_depth: MIN_DEPTH_RESET,
      tracker_reserve: RESERVE_RESET,
      tracker_cap: CAP_RESET,
      read_credits: READ_CREDITS_RESET,
      write_credits: WRITE_CREDITS_RESET
  };

  localparam trace_config_t TRACE_CONFIG_RESET = '{urgent: URGENT_RESET, default: '0};

  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = {
    12'(LOG_RECORDS / 16), 2'd0, 1'(COHERENT), 9'(TRACKERS), 4'(NUM_CHANNELS), 4'(NUM_HOSTS)
  };

  // read data and the error flag are registered in the setup phase, so the access phase
  // drives them from flops
  logic ready_q;
  logic access;
  logic write_access;
  logic capture;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign access       = apb_psel_i && apb_penable_i && ready_q;
  assign write_access = access && apb_pwrite_i;
  assign capture      = apb_psel_i && !access;
  assign apb_pready_o = access;

  logic [APB_DATA_W-1:0] write_mask;

  for (genvar b = 0; b < APB_DATA_W / 8; b++) begin : g_mask
    assign write_mask[8*b+:8] = {8{apb_pstrb_i[b]}};
  end

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] new_value,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // address decode
  logic                     aligned;
  logic                     global_block;
  logic                     host_block;
  logic                     channel_block;
  logic [HOST_NUMBER_W-1:0] host_number;
  logic [ CHANNEL_ID_W-1:0] channel_number;
  logic [              7:0] global_offset;
  logic                     host_mapped;
  logic                     channel_mapped;
  logic                     filter_block;
  logic                     filter_mapped;

  assign aligned        = (apb_paddr_i[1:0] == 2'b00);
  assign global_block   = (apb_paddr_i[APB_ADDR_W-1:8] == '0);
  assign host_block     = (apb_paddr_i[APB_ADDR_W-1:10] == '0) && (apb_paddr_i[9:8] != 2'b00);
  assign channel_block  = (apb_paddr_i[APB_ADDR_W-1:8] == REG_CHANNEL_BASE[APB_ADDR_W-1:8]);
  assign host_number    = apb_paddr_i[9:6] - REG_HOST_BASE[9:6];
  assign channel_number = apb_paddr_i[7:6];
  assign global_offset  = apb_paddr_i[7:0];
  assign host_mapped    = host_block && (32'(host_number) < NUM_HOSTS);
  assign channel_mapped = channel_block && (32'(channel_number) < NUM_CHANNELS);
  assign filter_block   = (apb_paddr_i[APB_ADDR_W-1:8] == REG_FILTER_BASE[APB_ADDR_W-1:8]);
  assign filter_mapped  = COHERENT && filter_block && (32'(channel_number) < NUM_CHANNELS);

  // writable global registers merge their current word with the strobed bytes
  logic                  global_write;
  logic [APB_DATA_W-1:0] global_read_data;
  // only the field bits of a merged word are stored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] global_merged;
  /* verilator lint_on UNUSEDSIGNAL */

  assign global_write  = write_access && aligned && global_block;
  assign global_merged = merge(global_read_data, apb_pwdata_i, write_mask);

  // shadowed global fields
  logic [     INFLIGHT_W-1:0] inflight_limit_pending_q;
  logic [      TIMEOUT_W-1:0] rsp_timeout_pending_q;
  logic [  POOL_EXTENT_W-1:0] trace_base_pending_q;
  logic [       WEIGHT_W-1:0] log_weight_pending_q;
  logic [TRACKER_COUNT_W-1:0] log_reserve_pending_q;
  logic [     INFLIGHT_W-1:0] inflight_limit_q;
  logic [      TIMEOUT_W-1:0] rsp_timeout_q;
  logic [  POOL_EXTENT_W-1:0] trace_base_q;
  logic [       WEIGHT_W-1:0] log_weight_q;
  logic [TRACKER_COUNT_W-1:0] log_reserve_q;
  logic                       commit;

  assign commit = global_write && (global_offset == REG_COMMIT[7:0])
               && apb_pstrb_i[0] && apb_pwdata_i[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) inflight_limit_pending_q <= INFLIGHT_LIMIT_RESET;
    else if (global_write && (global_offset == REG_INFLIGHT_LIMIT[7:0]))
      inflight_limit_pending_q <= global_merged[INFLIGHT_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_timeout_pending_q <= RSP_TIMEOUT_RESET;
    else if (global_write && (global_offset == REG_RSP_TIMEOUT[7:0]))
      rsp_timeout_pending_q <= global_merged[TIMEOUT_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) trace_base_pending_q <= '0;
    else if (global_write && (global_offset == REG_TRACE_BASE[7:0]))
      trace_base_pending_q <= global_merged[POOL_EXTENT_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) log_weight_pending_q <= LOG_WEIGHT_RESET;
    else if (global_write && (global_offset == REG_LOG_WEIGHT[7:0]))
      log_weight_pending_q <= global_merged[WEIGHT_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) log_reserve_pending_q <= LOG_RESERVE_RESET;
    else if (global_write && (global_offset == REG_LOG_RESERVE[7:0]))
      log_reserve_pending_q <= global_merged[TRACKER_COUNT_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_limit_q <= INFLIGHT_LIMIT_RESET;
      rsp_timeout_q    <= RSP_TIMEOUT_RESET;
      trace_base_q     <= '0;
      log_weight_q     <= LOG_WEIGHT_RESET;
      log_reserve_q    <= LOG_RESERVE_RESET;
    end else if (commit) begin
      inflight_limit_q <= inflight_limit_pending_q;
      rsp_timeout_q    <= rsp_timeout_pending_q;
      trace_base_q     <= trace_base_pending_q;
      log_weight_q     <= log_weight_pending_q;
      log_reserve_q    <= log_reserve_pending_q;
    end
  end

  // trace capture and replay
  logic [APB_DATA_W-1:0] trace_read_data;
  logic                  trace_read_mapped;
  logic [     IRQ_W-1:0] trace_irq_set;

  edg_regs_trace #(
      .NUM_HOSTS           (NUM_HOSTS),
      .RESET_CONFIG        (TRACE_CONFIG_RESET),
      .RESET_REPLAY_TIMEOUT(REPLAY_TIMEOUT_RESET)
  ) u_trace (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_i          (global_write),
      .offset_i         (global_offset),
      .write_data_i     (apb_pwdata_i),
      .write_mask_i     (write_mask),
      .read_data_o      (trace_read_data),
      .read_mapped_o    (trace_read_mapped),
      .config_o         (regs_trace_config_o),
      .command_o        (regs_trace_command_o),
      .replay_timeout_o (regs_replay_timeout_o),
      .trace_status_i   (trace_regs_status_i),
      .trace_stopped_i  (trace_regs_stopped_i),
      .replay_status_i  (replay_regs_status_i),
      .divergence_i     (replay_regs_divergence_i),
      .replay_diverged_i(replay_regs_diverged_i),
      .replay_done_i    (replay_regs_done_i),
      .irq_set_o        (trace_irq_set)
  );

  // time base
  logic [   TIME_W-1:0] time_q;
  logic [TIME_HI_W-1:0] time_hi_pending_q;
  logic [TIME_HI_W-1:0] time_hi_latched_q;
  logic                 time_lo_write;
  logic                 time_hi_write;
  logic                 time_lo_read;

  assign time_lo_write = global_write && (global_offset == REG_TIME_LO[7:0]);
  assign time_hi_write = global_write && (global_offset == REG_TIME_HI[7:0]);
  assign time_lo_read  = capture && !apb_pwrite_i && aligned && global_block
                      && (global_offset == REG_TIME_LO[7:0]);

  // the count is split in two halves with a carry registered a cycle ahead, so no add is
  // wider than half the time base
  logic [TIME_HALF_W-1:0] time_low_q;
  logic [TIME_HALF_W-1:0] time_high_q;
  logic                   time_carry_q;
  logic [ APB_DATA_W-1:0] time_written;

  assign time_written = merge(time_q[APB_DATA_W-1:0], apb_pwdata_i, write_mask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_low_q   <= '0;
      time_high_q  <= '0;
      time_carry_q <= 1'b0;
    end else if (time_lo_write) begin
      {time_high_q, time_low_q} <= {time_hi_pending_q, time_written};
      time_carry_q <= (time_written[TIME_HALF_W-1:0] == '1);
    end else begin
      time_low_q   <= time_low_q + 1'b1;
      time_carry_q <= (time_low_q == TIME_CARRY_AT);
      if (time_carry_q) time_high_q <= time_high_q + 1'b1;
    end
  end

  assign time_q = {time_high_q, time_low_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_hi_pending_q <= '0;
    else if (time_hi_write)
      time_hi_pending_q <= merge(
          APB_DATA_W'(time_hi_pending_q), apb_pwdata_i, write_mask
      ) [TIME_HI_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_hi_latched_q <= '0;
    else if (time_lo_read) time_hi_latched_q <= time_q[TIME_W-1:APB_DATA_W];
  end

  assign regs_time_o = time_q;

  // extent command
  logic            [     NUM_HOSTS-1:0] ext_owners_q;
  logic            [EXTENT_INDEX_W-1:0] ext_index_q;
  logic            [ POOL_EXTENT_W-1:0] ext_pool_extent_q;
  logic                                 ext_read_q;
  logic                                 ext_write_q;
  logic                                 ext_coherent_q;
  logic                                 ext_command_write;
  logic                                 command_valid_q;
  extent_command_t                      command_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ext_owners_q <= '0;
    else if (global_write && (global_offset == REG_EXT_OWNERS[7:0]))
      ext_owners_q <= global_merged[NUM_HOSTS-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_index_q       <= '0;
      ext_pool_extent_q <= '0;
      ext_read_q        <= 1'b0;
      ext_write_q       <= 1'b0;
      ext_coherent_q    <= 1'b0;
    end else if (global_write && (global_offset == REG_EXT_ENTRY[7:0])) begin
      ext_index_q       <= global_merged[EXTENT_INDEX_W-1:0];
      ext_pool_extent_q <= global_merged[16+POOL_EXTENT_W-1:16];
      ext_read_q        <= global_merged[28];
      ext_write_q       <= global_merged[29];
      ext_coherent_q    <= global_merged[30];
    end
  end

  assign ext_command_write = global_write && (global_offset == REG_EXT_CMD[7:0])
                          && apb_pstrb_i[0]
                          && ((apb_pwdata_i[1:0] == EXT_CMD_ADD)
                              || (apb_pwdata_i[1:0] == EXT_CMD_RELEASE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) command_valid_q <= 1'b0;
    else command_valid_q <= ext_command_write;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_q <= '{cmd: EXT_CMD_NONE, default: '0};
    end else if (ext_command_write) begin
      command_q.cmd         <= extent_cmd_e'(apb_pwdata_i[1:0]);
      command_q.owners      <= MAX_HOSTS'(ext_owners_q);
      command_q.index       <= ext_index_q;
      command_q.pool_extent <= ext_pool_extent_q;
      command_q.read        <= ext_read_q;
      command_q.write       <= ext_write_q;
      command_q.coherent    <= ext_coherent_q;
    end
  end

  assign regs_extent_command_valid_o = command_valid_q;
  assign regs_extent_command_o       = command_q;

  // the command is one cycle away from the extent table, so it already reads as busy here
  logic          extent_busy;
  extent_state_t extent_state;

  assign extent_busy = extent_regs_state_i.busy || command_valid_q;
  assign extent_state = '{
          busy: extent_busy,
          done: extent_regs_state_i.done && !command_valid_q,
          status: extent_regs_state_i.status
      };

  // hosts
  logic         [NUM_HOSTS-1:0]                 fatal_hosts;
  logic         [NUM_HOSTS-1:0]                 fatal_seen_q;
  logic         [NUM_HOSTS-1:0]                 snoop_timeout_hosts;
  host_config_t [NUM_HOSTS-1:0]                 host_config;
  logic         [NUM_HOSTS-1:0][APB_DATA_W-1:0] host_read_data;
  logic         [NUM_HOSTS-1:0]                 host_read_mapped;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    logic        host_write;
    host_state_t host_state;

    // without the filter no walk runs, so nothing is left to clear
    always_comb begin
      host_state          = ingress_regs_state_i[h];
      host_state.clearing = COHERENT && ingress_regs_state_i[h].clearing;
    end

    assign host_write     = write_access && aligned && host_mapped
                         && (host_number == HOST_NUMBER_W'(h));
    assign fatal_hosts[h] = ingress_regs_state_i[h].fatal;

    // fatal and cause rise together, and a restart lowers fatal for a cycle at least
    assign snoop_timeout_hosts[h] = ingress_regs_state_i[h].fatal && !fatal_seen_q[h]
                                 && (ingress_regs_state_i[h].cause == FATAL_SNOOP_TIMEOUT);

    edg_regs_host #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .RESET_CONFIG(HOST_RESET)
    ) u_host (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_i      (host_write),
        .offset_i     (apb_paddr_i[5:0]),
        .write_data_i (apb_pwdata_i),
        .write_mask_i (write_mask),
        .commit_i     (commit),
        .read_data_o  (host_read_data[h]),
        .read_mapped_o(host_read_mapped[h]),
        .config_o     (host_config[h]),
        .restart_o    (regs_ingress_restart_o[h]),
        .state_i      (host_state),
        .request_i    (ingress_regs_request_i[h]),
        .event_i      (response_regs_event_i[h])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fatal_seen_q <= '0;
    else fatal_seen_q <= fatal_hosts;
  end

  // snoop filters, whose registers are unmapped in a build without them
  logic [     APB_DATA_W-1:0] filter_global_read_data;
  logic                       filter_global_read_mapped;
  logic [     APB_DATA_W-1:0] filter_block_read_data;
  logic                       filter_block_read_mapped;
  logic [      TIMEOUT_W-1:0] snoop_timeout;
  logic [TRACKER_COUNT_W-1:0] evict_reserve;

  if (COHERENT) begin : g_filter
    edg_regs_filter #(
        .NUM_HOSTS   (NUM_HOSTS),
        .NUM_CHANNELS(NUM_CHANNELS),
        .TRACKERS    (TRACKERS)
    ) u_filter (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .global_write_i           (global_write),
        .global_offset_i          (global_offset),
        .global_merged_i          (global_merged),
        .commit_i                 (commit),
        .global_read_data_o       (filter_global_read_data),
        .global_read_mapped_o     (filter_global_read_mapped),
        .block_channel_i          (channel_number),
        .block_offset_i           (apb_paddr_i[5:0]),
        .block_read_data_o        (filter_block_read_data),
        .block_read_mapped_o      (filter_block_read_mapped),
        .snoop_timeout_o          (snoop_timeout),
        .evict_reserve_o          (evict_reserve),
        .snoop_timeout_hosts_i    (snoop_timeout_hosts),
        .filter_regs_walk_status_i(filter_regs_walk_status_i),
        .filter_regs_event_i      (filter_regs_event_i),
        .response_regs_snoops_i   (response_regs_snoops_i),
        .tracker_regs_coherent_i  (tracker_regs_coherent_i)
    );
  end else begin : g_no_filter
    // the active values stay at the reset values of a build with the filter
    logic unused_filter_inputs;

    assign unused_filter_inputs = ^{filter_regs_walk_status_i, filter_regs_event_i,
                                    response_regs_snoops_i, tracker_regs_coherent_i,
                                    snoop_timeout_hosts};
    assign filter_global_read_data = '0;
    assign filter_global_read_mapped = 1'b0;
    assign filter_block_read_data = '0;
    assign filter_block_read_mapped = 1'b0;
    assign snoop_timeout = TIMEOUT_W'(20'h1_0000);
    assign evict_reserve = TRACKER_COUNT_W'(evict_reserve_reset(TRACKERS, NUM_HOSTS));
  end

  // configuration out
  always_comb begin
    for (int unsigned h = 0; h < MAX_HOSTS; h++) begin
      regs_config_o.host[h] = (h < NUM_HOSTS) ? host_config[h] : HOST_RESET;
    end
    regs_config_o.inflight_limit = inflight_limit_q;
    regs_config_o.rsp_timeout    = rsp_timeout_q;
    regs_config_o.trace_base     = trace_base_q;
    regs_config_o.log_weight     = log_weight_q;
    regs_config_o.log_reserve    = log_reserve_q;
    regs_config_o.snoop_timeout  = snoop_timeout;
    regs_config_o.evict_reserve  = evict_reserve;
  end

  // channels
  logic [NUM_CHANNELS-1:0][APB_DATA_W-1:0] channel_read_data;
  logic [NUM_CHANNELS-1:0]                 channel_read_mapped;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    logic channel_write;

    assign channel_write = write_access && aligned && channel_mapped
                        && (channel_number == CHANNEL_ID_W'(c));

    edg_regs_channel u_channel (
        .clk            (clk),
        .rst_n          (rst_n),
        .write_i        (channel_write),
        .offset_i       (apb_paddr_i[5:0]),
        .write_data_i   (apb_pwdata_i),
        .write_mask_i   (write_mask),
        .read_data_o    (channel_read_data[c]),
        .read_mapped_o  (channel_read_mapped[c]),
        .replay_length_o(regs_replay_length_o[c]),
        .event_i        (tracker_regs_event_i[c]),
        .counters_i     (log_regs_counters_i[c])
    );
  end

  // interrupts
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic             init_seen_q;
  logic             mem_error;
  logic             irq_q;

  always_comb begin
    mem_error = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      mem_error = mem_error || tracker_regs_event_i[c].mem_error || log_regs_failed_read_i[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_seen_q <= 1'b0;
    else init_seen_q <= extent_init_done_i;
  end

  always_comb begin
    irq_set                  = trace_irq_set;
    irq_set[IRQ_EXTENT_DONE] = extent_regs_done_i;
    irq_set[IRQ_HOST_FATAL]  = |(fatal_hosts & ~fatal_seen_q);
    irq_set[IRQ_INIT_DONE]   = extent_init_done_i && !init_seen_q;
    irq_set[IRQ_MEM_ERROR]   = mem_error;
    irq_clear                = '0;
    if (global_write && (global_offset == REG_IRQ_STATUS[7:0])) begin
      irq_clear = apb_pwdata_i[IRQ_W-1:0] & write_mask[IRQ_W-1:0];
    end
  end

  // a new event wins over its clearing write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_status_q <= '0;
    else if ((irq_set != '0) || (irq_clear != '0))
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_enable_q <= '0;
    else if (global_write && (global_offset == REG_IRQ_ENABLE[7:0]))
      irq_enable_q <= global_merged[IRQ_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_q <= 1'b0;
    else irq_q <= |(irq_status_q & irq_enable_q);
  end

  assign pool_irq_o = irq_q;

  // global read, where the trace block answers every offset not decoded here
  logic [APB_DATA_W-1:0] ext_entry_word;
  logic [APB_DATA_W-1:0] ext_status_word;
  logic                  global_read_mapped;

  assign ext_entry_word = {
    1'b0, ext_coherent_q, ext_write_q, ext_read_q, ext_pool_extent_q, 4'd0, ext_index_q
  };
  assign ext_status_word = {25'd0, extent_state.status, 2'd0, extent_state.done, extent_state.busy};

  always_comb begin
    global_read_data   = '0;
    global_read_mapped = 1'b1;
    unique case (global_offset)
      REG_ID[7:0]: global_read_data = ID_VALUE;
      REG_BUILD[7:0]: global_read_data = BUILD_VALUE;
      REG_COMMIT[7:0]: global_read_data = '0;
      REG_STATUS[7:0]: begin
        global_read_data = {16'd0, MAX_HOSTS'(fatal_hosts), 6'd0, extent_busy, extent_init_done_i};
      end
      REG_IRQ_STATUS[7:0]: global_read_data = APB_DATA_W'(irq_status_q);
      REG_IRQ_ENABLE[7:0]: global_read_data = APB_DATA_W'(irq_enable_q);
      REG_INFLIGHT_LIMIT[7:0]: global_read_data = APB_DATA_W'(inflight_limit_pending_q);
      REG_RSP_TIMEOUT[7:0]: global_read_data = APB_DATA_W'(rsp_timeout_pending_q);
      REG_TRACE_BASE[7:0]: global_read_data = APB_DATA_W'(trace_base_pending_q);
      REG_TIME_LO[7:0]: global_read_data = time_q[APB_DATA_W-1:0];
      REG_TIME_HI[7:0]: global_read_data = APB_DATA_W'(time_hi_latched_q);
      REG_EXT_OWNERS[7:0]: global_read_data = APB_DATA_W'(ext_owners_q);
      REG_EXT_ENTRY[7:0]: global_read_data = ext_entry_word;
      REG_EXT_CMD[7:0]: global_read_data = '0;
      REG_EXT_STATUS[7:0]: global_read_data = ext_status_word;
      REG_LOG_WEIGHT[7:0]: global_read_data = APB_DATA_W'(log_weight_pending_q);
      REG_LOG_RESERVE[7:0]: global_read_data = APB_DATA_W'(log_reserve_pending_q);
      REG_SNOOP_TIMEOUT[7:0], REG_EVICT_RESERVE[7:0], REG_WALK_STATUS[7:0],
      REG_SNOOP_TIMEOUTS[7:0]: begin
        global_read_data   = filter_global_read_data;
        global_read_mapped = filter_global_read_mapped;
      end
      default: begin
        global_read_data   = trace_read_data;
        global_read_mapped = trace_read_mapped;
      end
    endcase
  end

  // read data and error, registered
  logic [APB_DATA_W-1:0] read_data;
  logic                  mapped;
  logic [APB_DATA_W-1:0] read_data_q;
  logic                  slverr_q;

  always_comb begin
    read_data = '0;
    mapped    = 1'b0;
    if (aligned && global_block) begin
      read_data = global_read_data;
      mapped    = global_read_mapped;
    end else if (aligned && host_mapped) begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        if (host_number == HOST_NUMBER_W'(h)) begin
          read_data = host_read_data[h];
          mapped    = host_read_mapped[h];
        end
      end
    end else if (aligned && channel_mapped) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (channel_number == CHANNEL_ID_W'(c)) begin
          read_data = channel_read_data[c];
          mapped    = channel_read_mapped[c];
        end
      end
    end else if (aligned && filter_mapped) begin
      read_data = filter_block_read_data;
      mapped    = filter_block_read_mapped;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_q <= '0;
      slverr_q    <= 1'b0;
    end else if (capture) begin
      read_data_q <= (mapped && !apb_pwrite_i) ? read_data : '0;
      slverr_q    <= !mapped;
    end
  end

  assign apb_prdata_o  = read_data_q;
  assign apb_pslverr_o = access && slverr_q;

endmodule
