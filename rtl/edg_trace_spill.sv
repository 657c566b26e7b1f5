module edg_trace_spill
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS  = 4,
    parameter  int unsigned LOG_RECORDS   = 8192,
    parameter  int unsigned REGION_LINE_W = EXTENT_OFFSET_W,
    parameter  int unsigned STAGE_DEPTH   = 4,
    localparam int unsigned RING_LINES    = LOG_RECORDS / RECORDS_PER_LINE,
    localparam int unsigned RING_W        = $clog2(RING_LINES),
    localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // region start at an arm or a replay start, counter clear at an arm, damage clear at a start
    input logic                     log_spill_restart_i,
    input logic                     log_spill_clear_i,
    input logic                     log_spill_start_i,
    input logic [POOL_EXTENT_W-1:0] regs_spill_trace_base_i,
    input logic                     log_spill_read_enable_i,

    // lines read from the ring
    input  logic              ring_spill_valid_i,
    input  logic [RING_W-1:0] ring_spill_index_i,
    input  logic [DATA_W-1:0] ring_spill_data_i,
    output logic              spill_ring_room_o,

    // log reads into the ring
    input  logic [RING_W-1:0] ring_spill_issue_index_i,
    input  logic              ring_spill_issue_room_i,
    output logic              spill_ring_issue_o,

    // log requester
    output logic    spill_arbiter_request_o,
    output header_t spill_arbiter_header_o,
    input  logic    arbiter_spill_grant_i,

    // tracker side
    // verilator lint_off UNUSEDSIGNAL
    // the checker compares the requested index with the staged one
    input  log_wdata_read_t                   tracker_spill_wdata_read_i,
    // verilator lint_on UNUSEDSIGNAL
    output wdata_t                            spill_tracker_wdata_o,
    input  logic                              tracker_spill_rdata_valid_i,
    input  logic            [     RING_W-1:0] tracker_spill_rdata_index_i,
    input  logic                              tracker_spill_write_done_i,
    input  logic            [LOG_INDEX_W-1:0] tracker_spill_write_index_i,
    // verilator lint_off UNUSEDSIGNAL
    // SLVERR and DECERR are the responses with bit 1 set
    input  logic            [            1:0] tracker_spill_write_resp_i,
    // verilator lint_on UNUSEDSIGNAL

    // a log read of the damaged region line, marked when its data comes back
    output logic spill_ring_doomed_o,

    // state and counters
    output logic                        spill_log_empty_o,
    output logic                        spill_log_idle_o,
    output logic          [COUNT_W-1:0] spill_log_spilled_o,
    output trace_damage_t               spill_log_damage_o
);

  localparam int unsigned CHANNEL_BITS = $clog2(NUM_CHANNELS);
  localparam int unsigned STAGE_W = RING_W + DATA_W;
  localparam int unsigned HALF_BIT = LOG_INDEX_W - 1;
  localparam int unsigned LAP_W = POOL_LINE_W - LOG_INDEX_W;

  // staging buffer, ring order
  logic                     stage_push;
  logic                     stage_pop;
  logic [      STAGE_W-1:0] stage_head;
  // verilator lint_off UNUSEDSIGNAL
  // kept for the checker, which compares it with the tracker's request
  logic [       RING_W-1:0] stage_head_index;
  // verilator lint_on UNUSEDSIGNAL
  logic [       DATA_W-1:0] stage_head_data;
  logic                     stage_empty;
  logic [STAGE_COUNT_W-1:0] stage_count;
  logic [STAGE_COUNT_W-1:0] stage_ungranted_q;
  logic [STAGE_COUNT_W-1:0] stage_granted_q;

  assign stage_push = ring_spill_valid_i;
  assign stage_pop  = tracker_spill_wdata_read_i.valid;

  edg_fifo #(
      .WIDTH(STAGE_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (stage_push),
      .push_data_i({ring_spill_index_i, ring_spill_data_i}),
      .pop_i      (stage_pop),
      .head_o     (stage_head),
      .empty_o    (stage_empty),
      // verilator lint_off PINCONNECTEMPTY
      // the room test keeps the buffer from overflowing
      .full_o     (),
      // verilator lint_on PINCONNECTEMPTY
      .count_o    (stage_count)
  );

  assign {stage_head_index, stage_head_data} = stage_head;

  // a read issued now lands in the buffer one cycle after the line in flight
  assign spill_ring_room_o = ({1'b0, stage_count} + (STAGE_COUNT_W + 1)'(ring_spill_valid_i)) <
      (STAGE_COUNT_W + 1)'(STAGE_DEPTH);

  // log commands in flight, spill writes by the half of the index space they were granted in
  logic [                1:0][TRACKER_COUNT_W-1:0] writes_q;
  logic [TRACKER_COUNT_W-1:0]                      reads_q;

  // Every log command is numbered by its region line n, and a spill write carries n modulo
  // 2^LOG_INDEX_W as its index. The first write of a half waits until no write of the same half
  // is in flight, so the writes in flight always lie within 2^LOG_INDEX_W lines of the next one
  // and a B names its region line without doubt. The wait is registered from the next index and
  // counts, which keeps the index off the request path.
  logic [    POOL_LINE_W-1:0]                      region_index_q;
  logic                                            write_half;
  logic                                            write_waits_q;
  logic                                            spill_pending;

  assign write_half = region_index_q[HALF_BIT];

  // staged spill lines ahead of log reads
  logic                   spill_request;
  logic                   read_request;
  logic                   spill_grant;
  logic                   read_grant;
  logic [POOL_LINE_W-1:0] line_q;
  logic [LOG_INDEX_W-1:0] request_index;

  assign spill_pending = (stage_ungranted_q != '0);
  assign spill_request = spill_pending && !write_waits_q;
  assign read_request = !spill_pending && log_spill_read_enable_i && ring_spill_issue_room_i;
  assign spill_grant = arbiter_spill_grant_i && spill_request;
  assign read_grant = arbiter_spill_grant_i && read_request;
  assign request_index = spill_pending ? region_index_q[LOG_INDEX_W-1:0] :
      LOG_INDEX_W'(ring_spill_issue_index_i);

  always_comb begin
    spill_arbiter_header_o        = '0;
    spill_arbiter_header_o.opcode = spill_pending ? OP_WR : OP_RD;
    spill_arbiter_header_o.line   = line_q;
    spill_arbiter_header_o.slot   = request_index[LOG_INDEX_W-1:TAG_W];
    spill_arbiter_header_o.tag    = request_index[TAG_W-1:0];
  end

  assign spill_arbiter_request_o = spill_request || read_request;
  assign spill_ring_issue_o = read_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_index_q <= '0;
      line_q         <= '0;
    end else if (log_spill_restart_i) begin
      region_index_q <= '0;
      line_q         <= POOL_LINE_W'(regs_spill_trace_base_i) << (REGION_LINE_W - CHANNEL_BITS);
    end else if (arbiter_spill_grant_i) begin
      region_index_q <= region_index_q + 1'b1;
      line_q         <= line_q + 1'b1;
    end
  end

  // staged lines waiting for a grant, and granted ones not yet read by the tracker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_ungranted_q <= '0;
      stage_granted_q   <= '0;
    end else begin
      if (stage_push != spill_grant) begin
        stage_ungranted_q <= stage_push ? stage_ungranted_q + 1'b1 : stage_ungranted_q - 1'b1;
      end
      if (spill_grant != stage_pop) begin
        stage_granted_q <= spill_grant ? stage_granted_q + 1'b1 : stage_granted_q - 1'b1;
      end
    end
  end

  // write data one cycle after the tracker asks, as a data bank gives it
  logic [DATA_W-1:0] wdata_q;

  always_ff @(posedge clk) begin
    if (stage_pop) begin
      wdata_q <= stage_head_data;
    end
  end

  assign spill_tracker_wdata_o.poison = 1'b0;
  assign spill_tracker_wdata_o.mask   = '1;
  assign spill_tracker_wdata_o.data   = wdata_q;

  logic       done_half;
  logic [1:0] writes_next_open;
  logic       index_last;
  logic       next_half_start;
  logic       next_half;

  assign done_half = tracker_spill_write_index_i[HALF_BIT];

  for (genvar half = 0; half < 2; half++) begin : g_writes
    logic up;
    logic down;

    assign up = spill_grant && (write_half == 1'(half));
    assign down = tracker_spill_write_done_i && (done_half == 1'(half));

    // the grant comes late, so it enters last
    assign writes_next_open[half] = up || (writes_q[half] > TRACKER_COUNT_W'(1)) ||
        ((writes_q[half] == TRACKER_COUNT_W'(1)) && !down);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        writes_q[half] <= '0;
      end else if (up != down) begin
        writes_q[half] <= up ? writes_q[half] + 1'b1 : writes_q[half] - 1'b1;
      end
    end
  end

  assign index_last = (region_index_q[HALF_BIT-1:0] == '1);
  assign next_half_start = arbiter_spill_grant_i ? index_last :
      (region_index_q[HALF_BIT-1:0] == '0);
  assign next_half = write_half ^ (arbiter_spill_grant_i && index_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_waits_q <= 1'b0;
    end else if (log_spill_restart_i) begin
      write_waits_q <= 1'b0;
    end else begin
      write_waits_q <= next_half_start && writes_next_open[next_half];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else if (read_grant != tracker_spill_rdata_valid_i) begin
      reads_q <= read_grant ? reads_q + 1'b1 : reads_q - 1'b1;
    end
  end

  // spill lines granted
  logic [COUNT_W-1:0] spilled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spilled_q <= '0;
    end else if (log_spill_clear_i) begin
      spilled_q <= '0;
    end else if (spill_grant && (spilled_q != '1)) begin
      spilled_q <= spilled_q + 1'b1;
    end
  end

  // region line of a failed spill write, then the lowest one kept
  logic                            write_failed;
  logic                            index_behind;
  logic                            damage_valid_d1_q;
  logic          [POOL_LINE_W-1:0] damage_line_d1_q;
  logic                            damage_lower;
  trace_damage_t                   damage_q;

  assign write_failed = tracker_spill_write_done_i && tracker_spill_write_resp_i[1];
  assign index_behind = tracker_spill_write_index_i < region_index_q[LOG_INDEX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      damage_valid_d1_q <= 1'b0;
    end else begin
      damage_valid_d1_q <= write_failed;
    end
  end

  always_ff @(posedge clk) begin
    if (write_failed) begin
      damage_line_d1_q <= {
        region_index_q[POOL_LINE_W-1:LOG_INDEX_W] - LAP_W'(!index_behind),
        tracker_spill_write_index_i
      };
    end
  end

  assign damage_lower = !damage_q.valid || (damage_line_d1_q < damage_q.line);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      damage_q <= '0;
    end else if (log_spill_start_i) begin
      damage_q <= '0;
    end else if (damage_valid_d1_q && damage_lower) begin
      damage_q.valid <= 1'b1;
      damage_q.line  <= damage_line_d1_q;
    end
  end

  // the one log read of the damaged line in a replay
  logic              read_damaged;
  logic              doomed_q;
  logic [RING_W-1:0] doomed_index_q;
  logic              doomed_fill;

  assign read_damaged = damage_q.valid && (region_index_q == damage_q.line);
  assign doomed_fill = doomed_q && tracker_spill_rdata_valid_i &&
      (tracker_spill_rdata_index_i == doomed_index_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doomed_q       <= 1'b0;
      doomed_index_q <= '0;
    end else if (log_spill_restart_i) begin
      doomed_q       <= 1'b0;
      doomed_index_q <= '0;
    end else if (read_grant && read_damaged) begin
      doomed_q       <= 1'b1;
      doomed_index_q <= ring_spill_issue_index_i;
    end else if (doomed_fill) begin
      doomed_q <= 1'b0;
    end
  end

  assign spill_ring_doomed_o = doomed_fill;

  assign spill_log_empty_o = stage_empty && !ring_spill_valid_i && (writes_q == '0) &&
      !damage_valid_d1_q;
  assign spill_log_idle_o = spill_log_empty_o && (reads_q == '0);
  assign spill_log_spilled_o = spilled_q;
  assign spill_log_damage_o = damage_q;

endmodule
