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

    // region start at an arm or a replay start, counter clear at an arm
    input logic                     log_spill_restart_i,
    input logic                     log_spill_clear_i,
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
    input  log_wdata_read_t tracker_spill_wdata_read_i,
    // verilator lint_on UNUSEDSIGNAL
    output wdata_t          spill_tracker_wdata_o,
    input  logic            tracker_spill_rdata_valid_i,
    input  logic            tracker_spill_write_done_i,

    // state and counters
    output logic               spill_log_empty_o,
    output logic               spill_log_idle_o,
    output logic [COUNT_W-1:0] spill_log_spilled_o
);

  localparam int unsigned CHANNEL_BITS = $clog2(NUM_CHANNELS);
  localparam int unsigned STAGE_W = RING_W + DATA_W;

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
  // verilator lint_off UNUSEDSIGNAL
  // overflow is excluded by the room test and checked by the checker
  logic                     stage_full;
  // verilator lint_on UNUSEDSIGNAL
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
      .full_o     (stage_full),
      .count_o    (stage_count)
  );

  assign {stage_head_index, stage_head_data} = stage_head;

  // a read issued now lands in the buffer one cycle after the line in flight
  assign spill_ring_room_o = ({1'b0, stage_count} + (STAGE_COUNT_W + 1)'(ring_spill_valid_i)) <
      (STAGE_COUNT_W + 1)'(STAGE_DEPTH);

  // staged spill lines ahead of log reads
  logic                   spill_request;
  logic                   read_request;
  logic                   spill_grant;
  logic                   read_grant;
  logic [     RING_W-1:0] grant_index_q;
  logic [POOL_LINE_W-1:0] line_q;
  logic [LOG_INDEX_W-1:0] request_index;

  assign spill_request = (stage_ungranted_q != '0);
  assign read_request = !spill_request && log_spill_read_enable_i && ring_spill_issue_room_i;
  assign spill_grant = arbiter_spill_grant_i && spill_request;
  assign read_grant = arbiter_spill_grant_i && read_request;
  assign request_index = LOG_INDEX_W'(spill_request ? grant_index_q : ring_spill_issue_index_i);

  always_comb begin
    spill_arbiter_header_o        = '0;
    spill_arbiter_header_o.opcode = spill_request ? OP_WR : OP_RD;
    spill_arbiter_header_o.line   = line_q;
    spill_arbiter_header_o.slot   = request_index[LOG_INDEX_W-1:TAG_W];
    spill_arbiter_header_o.tag    = request_index[TAG_W-1:0];
  end

  assign spill_arbiter_request_o = spill_request || read_request;
  assign spill_ring_issue_o = read_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_index_q <= '0;
      line_q        <= '0;
    end else if (log_spill_restart_i) begin
      grant_index_q <= '0;
      line_q        <= POOL_LINE_W'(regs_spill_trace_base_i) << (REGION_LINE_W - CHANNEL_BITS);
    end else begin
      if (spill_grant) grant_index_q <= grant_index_q + 1'b1;
      if (arbiter_spill_grant_i) line_q <= line_q + 1'b1;
    end
  end

  // staged lines granted and not yet read by the tracker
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

  // log commands in flight
  logic [TRACKER_COUNT_W-1:0] writes_q;
  logic [TRACKER_COUNT_W-1:0] reads_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '0;
      reads_q  <= '0;
    end else begin
      if (spill_grant != tracker_spill_write_done_i) begin
        writes_q <= spill_grant ? writes_q + 1'b1 : writes_q - 1'b1;
      end
      if (read_grant != tracker_spill_rdata_valid_i) begin
        reads_q <= read_grant ? reads_q + 1'b1 : reads_q - 1'b1;
      end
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

  assign spill_log_empty_o   = stage_empty && !ring_spill_valid_i && (writes_q == '0);
  assign spill_log_idle_o    = spill_log_empty_o && (reads_q == '0);
  assign spill_log_spilled_o = spilled_q;

endmodule
