module edg_regs_filter
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS    = 8,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned TRACKERS     = 192
) (
    input logic clk,
    input logic rst_n,

    // global registers, written with the strobed bytes already merged
    input  logic                  global_write_i,
    input  logic [           7:0] global_offset_i,
    // only the field bits of a merged word are stored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] global_merged_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  commit_i,
    output logic [APB_DATA_W-1:0] global_read_data_o,
    output logic                  global_read_mapped_o,

    // filter blocks
    input  logic [CHANNEL_ID_W-1:0] block_channel_i,
    input  logic [             5:0] block_offset_i,
    output logic [  APB_DATA_W-1:0] block_read_data_o,
    output logic                    block_read_mapped_o,

    // configuration
    output logic [      TIMEOUT_W-1:0] snoop_timeout_o,
    output logic [TRACKER_COUNT_W-1:0] evict_reserve_o,

    // status and events
    input logic            [   NUM_HOSTS-1:0]              snoop_timeout_hosts_i,
    input walk_status_t    [NUM_CHANNELS-1:0]              filter_regs_walk_status_i,
    input filter_event_t   [NUM_CHANNELS-1:0]              filter_regs_event_i,
    input logic            [NUM_CHANNELS-1:0][HOST_ID_W:0] response_regs_snoops_i,
    input coherent_event_t [NUM_CHANNELS-1:0]              tracker_regs_coherent_i
);

  localparam logic [TIMEOUT_W-1:0] SNOOP_TIMEOUT_RESET = TIMEOUT_W'(20'h1_0000);
  localparam logic [TRACKER_COUNT_W-1:0] EVICT_RESERVE_RESET =
      TRACKER_COUNT_W'(evict_reserve_reset(TRACKERS, NUM_HOSTS));

  localparam int unsigned COUNTERS = 7;
  localparam int unsigned COUNT_LOOKUPS = 0;
  localparam int unsigned COUNT_HITS = 1;
  localparam int unsigned COUNT_VICTIMS = 2;
  localparam int unsigned COUNT_EVICTIONS = 3;
  localparam int unsigned COUNT_SNOOPS = 4;
  localparam int unsigned COUNT_OWNER_TRANSFERS = 5;
  localparam int unsigned COUNT_POISONED_LINES = 6;

  // shadowed fields
  logic [      TIMEOUT_W-1:0] snoop_timeout_pending_q;
  logic [TRACKER_COUNT_W-1:0] evict_reserve_pending_q;
  logic [      TIMEOUT_W-1:0] snoop_timeout_q;
  logic [TRACKER_COUNT_W-1:0] evict_reserve_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) snoop_timeout_pending_q <= SNOOP_TIMEOUT_RESET;
    else if (global_write_i && (global_offset_i == REG_SNOOP_TIMEOUT[7:0]))
      snoop_timeout_pending_q <= global_merged_i[TIMEOUT_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) evict_reserve_pending_q <= EVICT_RESERVE_RESET;
    else if (global_write_i && (global_offset_i == REG_EVICT_RESERVE[7:0]))
      evict_reserve_pending_q <= global_merged_i[TRACKER_COUNT_W-1:0];
  end

  // a reserve written as 0 leaves here as 0, its users apply it as 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_timeout_q <= SNOOP_TIMEOUT_RESET;
      evict_reserve_q <= EVICT_RESERVE_RESET;
    end else if (commit_i) begin
      snoop_timeout_q <= snoop_timeout_pending_q;
      evict_reserve_q <= evict_reserve_pending_q;
    end
  end

  assign snoop_timeout_o = snoop_timeout_q;
  assign evict_reserve_o = evict_reserve_q;

  // oldest busy walk, taken from the lowest busy channel
  walk_status_t walk_status;

  always_comb begin
    walk_status = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (filter_regs_walk_status_i[c].busy) walk_status = filter_regs_walk_status_i[c];
    end
    if (walk_status.reason != WALK_FATAL) walk_status.host = '0;
  end

  // hosts made fatal by a snoop timeout
  logic [HOST_ID_W:0] snoop_timeout_events;
  logic [APB_DATA_W-1:0] snoop_timeouts;

  always_comb begin
    snoop_timeout_events = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      snoop_timeout_events = snoop_timeout_events + (HOST_ID_W + 1)'(snoop_timeout_hosts_i[h]);
    end
  end

  edg_counter #(
      .WIDTH      (APB_DATA_W),
      .INCREMENT_W(HOST_ID_W + 1),
      .SATURATE   (1'b0)
  ) u_snoop_timeouts (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable_i   (snoop_timeout_hosts_i != '0),
      .increment_i(snoop_timeout_events),
      .count_o    (snoop_timeouts)
  );

  // global read
  always_comb begin
    global_read_data_o   = '0;
    global_read_mapped_o = 1'b1;
    unique case (global_offset_i)
      REG_SNOOP_TIMEOUT[7:0]: global_read_data_o = APB_DATA_W'(snoop_timeout_pending_q);
      REG_EVICT_RESERVE[7:0]: global_read_data_o = APB_DATA_W'(evict_reserve_pending_q);
      REG_WALK_STATUS[7:0]: begin
        global_read_data_o = {25'd0, walk_status.host, walk_status.reason, walk_status.busy};
      end
      REG_SNOOP_TIMEOUTS[7:0]: global_read_data_o = snoop_timeouts;
      default: global_read_mapped_o = 1'b0;
    endcase
  end

  // counters per channel
  logic [NUM_CHANNELS-1:0][COUNTERS-1:0][APB_DATA_W-1:0] count;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    logic [COUNTERS-1:0]              count_enable;
    logic [COUNTERS-1:0][HOST_ID_W:0] count_increment;

    assign count_enable[COUNT_LOOKUPS] = filter_regs_event_i[c].lookup;
    assign count_enable[COUNT_HITS] = filter_regs_event_i[c].hit;
    assign count_enable[COUNT_VICTIMS] = filter_regs_event_i[c].victim;
    assign count_enable[COUNT_EVICTIONS] = filter_regs_event_i[c].eviction;
    assign count_enable[COUNT_SNOOPS] = (response_regs_snoops_i[c] != '0);
    assign count_enable[COUNT_OWNER_TRANSFERS] = (tracker_regs_coherent_i[c].owner_transfers != '0);
    assign count_enable[COUNT_POISONED_LINES] = tracker_regs_coherent_i[c].poisoned_line;

    assign count_increment[COUNT_LOOKUPS] = (HOST_ID_W + 1)'(1);
    assign count_increment[COUNT_HITS] = (HOST_ID_W + 1)'(1);
    assign count_increment[COUNT_VICTIMS] = (HOST_ID_W + 1)'(1);
    assign count_increment[COUNT_EVICTIONS] = (HOST_ID_W + 1)'(1);
    assign count_increment[COUNT_SNOOPS] = response_regs_snoops_i[c];
    assign count_increment[COUNT_OWNER_TRANSFERS] = tracker_regs_coherent_i[c].owner_transfers;
    assign count_increment[COUNT_POISONED_LINES] = (HOST_ID_W + 1)'(1);

    for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
      edg_counter #(
          .WIDTH      (APB_DATA_W),
          .INCREMENT_W(HOST_ID_W + 1),
          .SATURATE   (1'b0)
      ) u_counter (
          .clk        (clk),
          .rst_n      (rst_n),
          .enable_i   (count_enable[i]),
          .increment_i(count_increment[i]),
          .count_o    (count[c][i])
      );
    end
  end

  // block read, the block's channel is known to exist
  logic [COUNTERS-1:0][APB_DATA_W-1:0] block_count;

  always_comb begin
    block_count = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (block_channel_i == CHANNEL_ID_W'(c)) block_count = count[c];
    end
  end

  always_comb begin
    block_read_data_o   = '0;
    block_read_mapped_o = 1'b1;
    unique case (block_offset_i)
      FREG_LOOKUPS[5:0]:         block_read_data_o = block_count[COUNT_LOOKUPS];
      FREG_HITS[5:0]:            block_read_data_o = block_count[COUNT_HITS];
      FREG_VICTIMS[5:0]:         block_read_data_o = block_count[COUNT_VICTIMS];
      FREG_EVICTIONS[5:0]:       block_read_data_o = block_count[COUNT_EVICTIONS];
      FREG_SNOOPS[5:0]:          block_read_data_o = block_count[COUNT_SNOOPS];
      FREG_OWNER_TRANSFERS[5:0]: block_read_data_o = block_count[COUNT_OWNER_TRANSFERS];
      FREG_POISONED_LINES[5:0]:  block_read_data_o = block_count[COUNT_POISONED_LINES];
      default:                   block_read_mapped_o = 1'b0;
    endcase
  end

endmodule
