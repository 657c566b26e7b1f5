module edg_trace_logger
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS     = 8,
    parameter int unsigned NUM_CHANNELS  = 4,
    parameter int unsigned CHANNEL       = 0,
    parameter int unsigned LOG_RECORDS   = 8192,
    parameter int unsigned REGION_LINE_W = EXTENT_OFFSET_W
) (
    input logic clk,
    input logic rst_n,

    // registers and capture control
    input  logic                   [       TIME_W-1:0] regs_log_time_i,
    input  logic                   [POOL_EXTENT_W-1:0] regs_log_trace_base_i,
    // verilator lint_off UNUSEDSIGNAL
    // hold_young is for the arbiter alone
    input  trace_channel_command_t                     trace_log_command_i,
    // verilator lint_on UNUSEDSIGNAL
    output trace_channel_state_t                       log_trace_state_o,
    output trace_counters_t                            log_regs_counters_o,
    output logic                                       log_regs_failed_read_o,

    // commits
    input grant_t             arbiter_log_commit_i,
    input logic   [SEQ_W-1:0] arbiter_log_next_seq_i,

    // log requester
    output logic    log_arbiter_request_o,
    output logic    log_arbiter_urgent_o,
    output logic    log_arbiter_hold_o,
    output header_t log_arbiter_header_o,
    input  logic    arbiter_log_grant_i,

    // spill data and log read data
    input  log_wdata_read_t                   tracker_log_wdata_read_i,
    output wdata_t                            log_tracker_wdata_o,
    input  log_rdata_t                        tracker_log_rdata_i,
    input  logic                              tracker_log_write_done_i,
    input  logic            [LOG_INDEX_W-1:0] tracker_log_write_index_i,
    input  logic            [            1:0] tracker_log_write_resp_i,

    // replay
    input  replay_command_t replay_log_command_i,
    output log_line_t       log_replay_line_o,
    input  logic            replay_log_pop_i,
    input  logic            replay_log_done_i
);

  localparam int unsigned RING_LINES = LOG_RECORDS / RECORDS_PER_LINE;
  localparam int unsigned RING_W = $clog2(RING_LINES);
  localparam int unsigned CHANNEL_BITS = $clog2(NUM_CHANNELS);
  localparam int unsigned USED_COMPARE_W = (RING_W + 1 > URGENT_W) ? RING_W + 1 : URGENT_W;
  localparam logic [RING_W:0] HOLD_LEVEL = (RING_W + 1)'(RING_LINES - 4);
  localparam logic [POOL_LINE_W-1:0] REGION_RESERVE = POOL_LINE_W'(4);

  if ((RING_LINES & (RING_LINES - 1)) != 0 || RING_W > LOG_INDEX_W || RING_LINES < 8) begin
    : g_ring_size
    $error("LOG_RECORDS / 4 must be a power of two from 8 to 2^LOG_INDEX_W");
  end

  // commands
  logic clear;
  logic restart;
  logic replay_q;
  logic read_enable_q;

  assign clear   = trace_log_command_i.clear;
  assign restart = clear || replay_log_command_i.start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_q      <= 1'b0;
      read_enable_q <= 1'b0;
    end else begin
      replay_q      <= replay_log_command_i.active;
      read_enable_q <= replay_log_command_i.active && !replay_log_done_i;
    end
  end

  // units
  log_line_t                   pack_ring_line;
  logic                        ring_pack_take;
  logic                        pack_log_line_formed;
  logic                        pack_log_empty;
  logic                        pack_log_limit;
  logic          [COUNT_W-1:0] pack_log_records;
  logic          [COUNT_W-1:0] pack_log_dropped;
  logic                        spill_ring_room;
  logic                        ring_spill_valid;
  logic          [ RING_W-1:0] ring_spill_index;
  logic          [ DATA_W-1:0] ring_spill_data;
  logic                        spill_ring_issue;
  logic          [ RING_W-1:0] ring_spill_issue_index;
  logic                        ring_spill_issue_room;
  logic          [   RING_W:0] ring_log_used;
  logic                        spill_log_empty;
  logic                        spill_log_idle;
  logic          [COUNT_W-1:0] spill_log_spilled;
  trace_damage_t               spill_log_damage;
  logic                        spill_ring_doomed;
  logic                        region_open;

  edg_trace_pack #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CHANNEL     (CHANNEL)
  ) u_pack (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .log_pack_clear_i       (clear),
      .log_pack_start_i       (trace_log_command_i.start),
      .log_pack_stop_i        (trace_log_command_i.stop),
      .log_pack_cause_i       (trace_log_command_i.cause),
      .log_pack_cut_i         (trace_log_command_i.cut),
      .log_pack_record_limit_i(trace_log_command_i.record_limit),
      .regs_pack_time_i       (regs_log_time_i),
      .arbiter_pack_commit_i  (arbiter_log_commit_i),
      .arbiter_pack_next_seq_i(arbiter_log_next_seq_i),
      .pack_ring_line_o       (pack_ring_line),
      .ring_pack_take_i       (ring_pack_take),
      .pack_log_line_formed_o (pack_log_line_formed),
      .pack_log_empty_o       (pack_log_empty),
      .pack_log_limit_o       (pack_log_limit),
      .pack_log_records_o     (pack_log_records),
      .pack_log_dropped_o     (pack_log_dropped)
  );

  edg_trace_ring #(
      .LOG_RECORDS(LOG_RECORDS)
  ) u_ring (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .log_ring_clear_i        (restart),
      .log_ring_replay_i       (replay_q),
      .pack_ring_line_i        (pack_ring_line),
      .ring_pack_take_o        (ring_pack_take),
      .spill_ring_room_i       (spill_ring_room),
      .ring_spill_valid_o      (ring_spill_valid),
      .ring_spill_index_o      (ring_spill_index),
      .ring_spill_data_o       (ring_spill_data),
      .spill_ring_issue_i      (spill_ring_issue),
      .ring_spill_issue_index_o(ring_spill_issue_index),
      .ring_spill_issue_room_o (ring_spill_issue_room),
      .tracker_ring_rdata_i    (tracker_log_rdata_i),
      .spill_ring_doomed_i     (spill_ring_doomed),
      .ring_replay_line_o      (log_replay_line_o),
      .replay_ring_pop_i       (replay_log_pop_i),
      .ring_log_used_o         (ring_log_used)
  );

  edg_trace_spill #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .LOG_RECORDS  (LOG_RECORDS),
      .REGION_LINE_W(REGION_LINE_W)
  ) u_spill (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .log_spill_restart_i        (restart),
      .log_spill_clear_i          (clear),
      .log_spill_start_i          (trace_log_command_i.start),
      .regs_spill_trace_base_i    (regs_log_trace_base_i),
      .log_spill_read_enable_i    (read_enable_q && region_open),
      .ring_spill_valid_i         (ring_spill_valid),
      .ring_spill_index_i         (ring_spill_index),
      .ring_spill_data_i          (ring_spill_data),
      .spill_ring_room_o          (spill_ring_room),
      .ring_spill_issue_index_i   (ring_spill_issue_index),
      .ring_spill_issue_room_i    (ring_spill_issue_room),
      .spill_ring_issue_o         (spill_ring_issue),
      .spill_arbiter_request_o    (log_arbiter_request_o),
      .spill_arbiter_header_o     (log_arbiter_header_o),
      .arbiter_spill_grant_i      (arbiter_log_grant_i),
      .tracker_spill_wdata_read_i (tracker_log_wdata_read_i),
      .spill_tracker_wdata_o      (log_tracker_wdata_o),
      .tracker_spill_rdata_valid_i(tracker_log_rdata_i.valid),
      .tracker_spill_rdata_index_i(tracker_log_rdata_i.index[RING_W-1:0]),
      .tracker_spill_write_done_i (tracker_log_write_done_i),
      .tracker_spill_write_index_i(tracker_log_write_index_i),
      .tracker_spill_write_resp_i (tracker_log_write_resp_i),
      .spill_ring_doomed_o        (spill_ring_doomed),
      .spill_log_empty_o          (spill_log_empty),
      .spill_log_idle_o           (spill_log_idle),
      .spill_log_spilled_o        (spill_log_spilled),
      .spill_log_damage_o         (spill_log_damage)
  );

  // region left to the capture or to the log reads
  logic [POOL_LINE_W-1:0] region_left_q;
  logic [POOL_EXTENT_W:0] region_extents;
  logic [POOL_LINE_W-1:0] region_lines;
  logic                   region_step;
  logic                   region_full_q;
  logic                   capture_q;

  assign region_extents = (POOL_EXTENT_W + 1)'(EXTENTS) - {1'b0, regs_log_trace_base_i};
  assign region_lines = POOL_LINE_W'(region_extents) << (REGION_LINE_W - CHANNEL_BITS);
  assign region_step = (pack_log_line_formed || spill_ring_issue) && (region_left_q != '0);
  assign region_open = (region_left_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_left_q <= '0;
    end else if (restart) begin
      region_left_q <= region_lines;
    end else if (region_step) begin
      region_left_q <= region_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q     <= 1'b0;
      region_full_q <= 1'b0;
    end else if (restart) begin
      capture_q     <= clear;
      region_full_q <= 1'b0;
    end else begin
      region_full_q <= capture_q && (region_left_q <= REGION_RESERVE);
    end
  end

  // stop and flush
  logic stopped_q;
  logic flushed_q;
  logic flushing;

  assign flushing = stopped_q && !flushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
      flushed_q <= 1'b0;
    end else if (clear) begin
      stopped_q <= 1'b0;
      flushed_q <= 1'b0;
    end else begin
      if (trace_log_command_i.stop) stopped_q <= 1'b1;
      if (flushing && pack_log_empty && (ring_log_used == '0) && spill_log_empty) begin
        flushed_q <= 1'b1;
      end
    end
  end

  // log requester class and the lossless hold
  logic hold;

  assign hold = !trace_log_command_i.best_effort && (trace_log_command_i.capturing || flushing) &&
      (ring_log_used >= HOLD_LEVEL);

  assign log_arbiter_hold_o = hold;
  // log reads of a replay are always first class, so an in-flight limit of 0 cannot stop them
  assign log_arbiter_urgent_o = hold || replay_q ||
      (USED_COMPARE_W'(ring_log_used) >= USED_COMPARE_W'(trace_log_command_i.urgent));

  // state and counters
  assign log_trace_state_o.limit = pack_log_limit;
  assign log_trace_state_o.region_full = region_full_q;
  assign log_trace_state_o.flushed = flushed_q;
  assign log_trace_state_o.idle = spill_log_idle;
  assign log_trace_state_o.dropped = (pack_log_dropped != '0);
  assign log_trace_state_o.damaged = spill_log_damage.valid;

  assign log_regs_counters_o.records = pack_log_records;
  assign log_regs_counters_o.dropped = pack_log_dropped;
  assign log_regs_counters_o.spilled = spill_log_spilled;
  assign log_regs_counters_o.damage = spill_log_damage;

  // Every failed log read raises MEM_ERROR, a poisoned OKAY one too, and also when it comes back
  // after the replay has ended. The counters are left to the tracker events.
  logic failed_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_read_q <= 1'b0;
    end else begin
      failed_read_q <= tracker_log_rdata_i.valid &&
          (tracker_log_rdata_i.resp[1] || tracker_log_rdata_i.poison);
    end
  end

  assign log_regs_failed_read_o = failed_read_q;

endmodule
