module edg_tracker_issue
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS = 8,
    parameter  int unsigned TRACKERS  = 192,
    localparam int unsigned ENTRY_W   = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // commands taken in this cycle, from the hazard unit or the snoop sequencer
    input  issue_t                        sequencer_issue_command_i,
    input  command_kind_e                 sequencer_issue_kind_i,
    input  logic          [HOST_ID_W-1:0] sequencer_issue_owner_i,
    input  logic                          sequencer_issue_slot_i,
    output logic                          issue_sequencer_ready_o,

    // entry fields
    output logic [ENTRY_W-1:0] issue_entries_index_o,
    input opcode_e entries_issue_opcode_i,
    input logic [HOST_ID_W-1:0] entries_issue_host_i,
    input logic [DATA_SLOT_W-1:0] entries_issue_slot_i,
    input logic [TAG_W-1:0] entries_issue_tag_i,
    input logic entries_issue_log_i,

    // write data from the host banks and the trace ring
    output wdata_read_t tracker_ingress_wdata_read_o,
    input wdata_t [NUM_HOSTS-1:0] ingress_tracker_wdata_i,
    output log_wdata_read_t tracker_log_wdata_read_o,
    input wdata_t log_tracker_wdata_i,

    // axi4 commands and write data
    output logic pool_mem_awvalid_o,
    input logic mem_pool_awready_i,
    output logic [TRACKER_ID_W-1:0] pool_mem_awid_o,
    output logic [AXI_ADDR_W-1:0] pool_mem_awaddr_o,
    output logic pool_mem_wvalid_o,
    input logic mem_pool_wready_i,
    output logic [DATA_W-1:0] pool_mem_wdata_o,
    output logic [MASK_W-1:0] pool_mem_wstrb_o,
    output logic pool_mem_wuser_o,
    output logic pool_mem_arvalid_o,
    input logic mem_pool_arready_i,
    output logic [TRACKER_ID_W-1:0] pool_mem_arid_o,
    output logic [AXI_ADDR_W-1:0] pool_mem_araddr_o,

    // write beat event
    output logic issue_write_beat_o
);

  // The skid holds every command accepted and not yet taken by AR or AW, and
  // every write whose beat has not gone, so back-pressure never drops one.
  // Seven stored beats keep the beat array under the 4096-bit limit for flop
  // arrays. A stream of one command per cycle holds at most three places.
  localparam int unsigned QUEUE_DEPTH = 7;
  localparam int unsigned CAPACITY = QUEUE_DEPTH + 1;
  localparam int unsigned PENDING_W = $clog2(CAPACITY + 1);
  localparam int unsigned AHEAD_W = PENDING_W + 1;
  localparam int unsigned SOURCES = NUM_HOSTS + 1;
  localparam int unsigned LOG_SOURCE = NUM_HOSTS;

  // source is one-hot over the host banks and the trace ring
  typedef struct packed {
    logic                   write;
    logic [ENTRY_W-1:0]     entry;
    logic [POOL_LINE_W-1:0] line;
    logic [SOURCES-1:0]     source;
    logic                   masked;
    logic                   poison;
  } stage_t;

  typedef struct packed {
    logic                   write;
    logic [ENTRY_W-1:0]     entry;
    logic [POOL_LINE_W-1:0] line;
  } command_t;

  typedef struct packed {
    logic              poison;
    logic [MASK_W-1:0] strobe;
    logic [DATA_W-1:0] data;
  } beat_t;

  logic issue_ready_q;
  logic issue_accept;

  assign issue_accept = sequencer_issue_command_i.valid;
  assign issue_entries_index_o = sequencer_issue_command_i.entry[ENTRY_W-1:0];

  // s1, entry fields read at accept
  logic [2:1] stage_valid_q;
  stage_t [2:1] stage_q;
  logic [SOURCES-1:0] accept_source;
  logic log_write1_q;
  logic [LOG_INDEX_W-1:0] log_index1_q;
  logic accept_own;
  logic accept_writeback;
  logic accept_write;
  logic accept_bank;

  // a write-back takes the owner's line from its owner slot, a poison write takes no data
  assign accept_own = sequencer_issue_kind_i == COMMAND_OWN;
  assign accept_writeback = sequencer_issue_kind_i == COMMAND_WRITEBACK;
  assign accept_write = !accept_own || !((entries_issue_opcode_i == OP_RD) ||
      (entries_issue_opcode_i == OP_RDS) || (entries_issue_opcode_i == OP_RDO));
  assign accept_bank = accept_writeback || (accept_own && accept_write && !entries_issue_log_i);

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      accept_source[h] = accept_writeback ? (sequencer_issue_owner_i == HOST_ID_W'(h)) :
          accept_own && !entries_issue_log_i && (entries_issue_host_i == HOST_ID_W'(h));
    end
    accept_source[LOG_SOURCE] = accept_own && entries_issue_log_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      log_write1_q  <= 1'b0;
    end else begin
      stage_valid_q <= {stage_valid_q[1], issue_accept};
      log_write1_q  <= issue_accept && entries_issue_log_i && (entries_issue_opcode_i != OP_RD);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_accept) begin
      stage_q[1].write  <= accept_write;
      stage_q[1].masked <= accept_own && (entries_issue_opcode_i == OP_WRM);
      stage_q[1].poison <= sequencer_issue_kind_i == COMMAND_POISON;
      stage_q[1].entry  <= sequencer_issue_command_i.entry[ENTRY_W-1:0];
      stage_q[1].line   <= sequencer_issue_command_i.line;
      stage_q[1].source <= accept_source;
      log_index1_q      <= {entries_issue_slot_i, entries_issue_tag_i};
    end
    if (stage_valid_q[1]) stage_q[2] <= stage_q[1];
  end

  // The bank read goes out in the accept cycle and its data returns in s2, where the
  // command enters its skid. The trace ring answers one cycle after its read, so a
  // spill line is asked for in s1 and arrives in s2 beside the bank data.
  assign tracker_ingress_wdata_read_o.valid = issue_accept && accept_bank;
  assign tracker_ingress_wdata_read_o.host = accept_writeback ? sequencer_issue_owner_i :
      entries_issue_host_i;
  assign tracker_ingress_wdata_read_o.owner = accept_writeback;
  assign tracker_ingress_wdata_read_o.slot = accept_writeback ?
      DATA_SLOT_W'(sequencer_issue_slot_i) : entries_issue_slot_i;
  assign tracker_log_wdata_read_o.valid = log_write1_q;
  assign tracker_log_wdata_read_o.index = log_index1_q;

  // s2, and-or select of the returned data
  logic stage_push;
  command_t command2;
  beat_t beat2;
  logic [WDATA_W-1:0] source_data;
  wdata_t bank_data;

  always_comb begin
    source_data = log_tracker_wdata_i & {WDATA_W{stage_q[2].source[LOG_SOURCE]}};
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      source_data = source_data | (ingress_tracker_wdata_i[h] & {WDATA_W{stage_q[2].source[h]}});
    end
  end

  assign bank_data = wdata_t'(source_data);
  assign stage_push = stage_valid_q[2];
  assign command2.write = stage_q[2].write;
  assign command2.entry = stage_q[2].entry;
  assign command2.line = stage_q[2].line;
  assign beat2.poison = bank_data.poison || stage_q[2].poison;
  assign beat2.strobe = stage_q[2].masked ? bank_data.mask : '1;
  assign beat2.data = bank_data.data;

  // command and beat skids
  command_t command_head;
  beat_t beat_head;
  logic command_valid;
  logic command_take;
  logic beat_valid;
  logic beat_take;

  edg_tracker_queue #(
      .WIDTH($bits(command_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_command_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (stage_push),
      .push_data_i(command2),
      .valid_o    (command_valid),
      .data_o     (command_head),
      .take_i     (command_take)
  );

  edg_tracker_queue #(
      .WIDTH($bits(beat_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_beat_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (stage_push && command2.write),
      .push_data_i(beat2),
      .valid_o    (beat_valid),
      .data_o     (beat_head),
      .take_i     (beat_take)
  );

  // ar and aw share the command head, so commands leave in issue order
  assign pool_mem_arvalid_o = command_valid && !command_head.write;
  assign pool_mem_awvalid_o = command_valid && command_head.write;
  always_comb begin
    pool_mem_arid_o = '0;
    pool_mem_arid_o[ENTRY_W-1:0] = command_head.entry;
    pool_mem_awid_o = pool_mem_arid_o;
  end
  assign pool_mem_araddr_o = {command_head.line, LINE_OFFSET_W'(0)};
  assign pool_mem_awaddr_o = {command_head.line, LINE_OFFSET_W'(0)};
  assign command_take = (pool_mem_arvalid_o && mem_pool_arready_i) ||
      (pool_mem_awvalid_o && mem_pool_awready_i);

  // A beat goes out with its own aw or after it. The count is aw handshakes
  // minus w handshakes plus one, so it reaches zero when memory takes a beat
  // before its aw.
  localparam logic [AHEAD_W-1:0] AHEAD_LEVEL = AHEAD_W'(1);
  logic [AHEAD_W-1:0] aw_ahead_q;
  logic aw_take;

  assign aw_take = pool_mem_awvalid_o && mem_pool_awready_i;
  assign pool_mem_wvalid_o = beat_valid &&
      ((aw_ahead_q > AHEAD_LEVEL) || ((aw_ahead_q == AHEAD_LEVEL) && pool_mem_awvalid_o));
  assign beat_take = pool_mem_wvalid_o && mem_pool_wready_i;
  assign pool_mem_wdata_o = beat_head.data;
  assign pool_mem_wstrb_o = beat_head.strobe;
  assign pool_mem_wuser_o = beat_head.poison;
  assign issue_write_beat_o = beat_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead_q <= AHEAD_LEVEL;
    end else if (aw_take != beat_take) begin
      aw_ahead_q <= aw_take ? aw_ahead_q + 1'b1 : aw_ahead_q - 1'b1;
    end
  end

  // accepted and not yet taken, counted against each skid
  logic [PENDING_W-1:0] command_pending_q;
  logic [PENDING_W-1:0] beat_pending_q;
  logic [PENDING_W-1:0] command_pending_d;
  logic [PENDING_W-1:0] beat_pending_d;
  logic read_classified;

  assign read_classified = stage_push && !command2.write;

  always_comb begin
    command_pending_d = command_pending_q + PENDING_W'(issue_accept) - PENDING_W'(command_take);
    beat_pending_d = beat_pending_q + PENDING_W'(issue_accept) - PENDING_W'(read_classified) -
        PENDING_W'(beat_take);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_pending_q <= '0;
      beat_pending_q <= '0;
      issue_ready_q <= 1'b0;
    end else begin
      command_pending_q <= command_pending_d;
      beat_pending_q <= beat_pending_d;
      issue_ready_q <= (command_pending_d < PENDING_W'(CAPACITY)) &&
          (beat_pending_d < PENDING_W'(CAPACITY));
    end
  end

  assign issue_sequencer_ready_o = issue_ready_q;

endmodule
