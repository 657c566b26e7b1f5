module edg_tracker
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS    = 8,
    parameter int unsigned TRACKERS     = 192,
    parameter bit          COHERENT     = 1'b1,
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned CHANNEL      = 0
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic [      NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] regs_tracker_reserve_i,
    input logic [      NUM_HOSTS-1:0][TRACKER_COUNT_W-1:0] regs_tracker_cap_i,
    input logic [TRACKER_COUNT_W-1:0]                      regs_tracker_log_reserve_i,
    input logic [TRACKER_COUNT_W-1:0]                      regs_tracker_evict_reserve_i,

    // allocation
    output logic   [     NUM_HOSTS-1:0] tracker_arbiter_entry_ok_o,
    output logic                        tracker_arbiter_log_entry_ok_o,
    output logic                        tracker_arbiter_evict_entry_ok_o,
    output logic   [  TRACKER_ID_W-1:0] tracker_arbiter_free_entry_o,
    input  logic                        arbiter_tracker_alloc_i,
    input  logic   [REQUESTER_ID_W-1:0] arbiter_tracker_alloc_requester_i,
    input  grant_t                      arbiter_tracker_grant_i,
    output logic   [COMPLETE_PORTS-1:0] tracker_arbiter_second_done_o,

    // issue and completion
    input  issue_t                           hazard_tracker_issue_i,
    output logic                             tracker_hazard_issue_ready_o,
    input  complete_t                        hazard_tracker_release_i,
    output complete_t   [COMPLETE_PORTS-1:0] tracker_hazard_complete_o,
    output epoch_done_t [COMPLETE_PORTS-1:0] tracker_extent_done_o,

    // snoop plans, answers and fatal hosts
    input  filter_plan_t                    filter_tracker_plan_i,
    input  answer_t         [NUM_HOSTS-1:0] ingress_tracker_answer_i,
    input  logic            [NUM_HOSTS-1:0] ingress_tracker_fatal_i,
    output complete_t                       tracker_filter_evicted_o,
    output coherent_event_t                 tracker_regs_coherent_o,

    // write data from the host banks
    output wdata_read_t                 tracker_ingress_wdata_read_o,
    input  wdata_t      [NUM_HOSTS-1:0] ingress_tracker_wdata_i,

    // spill data from the trace ring, log read data into it
    output log_wdata_read_t                   tracker_log_wdata_read_o,
    input  wdata_t                            log_tracker_wdata_i,
    output log_rdata_t                        tracker_log_rdata_o,
    output logic                              tracker_log_write_done_o,
    output logic            [LOG_INDEX_W-1:0] tracker_log_write_index_o,
    output logic            [            1:0] tracker_log_write_resp_o,

    // axi4 master
    output logic                    pool_mem_awvalid_o,
    input  logic                    mem_pool_awready_i,
    output logic [TRACKER_ID_W-1:0] pool_mem_awid_o,
    output logic [  AXI_ADDR_W-1:0] pool_mem_awaddr_o,
    output logic [             7:0] pool_mem_awlen_o,
    output logic [             2:0] pool_mem_awsize_o,
    output logic [             1:0] pool_mem_awburst_o,
    output logic                    pool_mem_wvalid_o,
    input  logic                    mem_pool_wready_i,
    output logic [      DATA_W-1:0] pool_mem_wdata_o,
    output logic [      MASK_W-1:0] pool_mem_wstrb_o,
    output logic                    pool_mem_wlast_o,
    output logic                    pool_mem_wuser_o,
    input  logic                    mem_pool_bvalid_i,
    output logic                    pool_mem_bready_o,
    input  logic [TRACKER_ID_W-1:0] mem_pool_bid_i,
    input  logic [             1:0] mem_pool_bresp_i,
    output logic                    pool_mem_arvalid_o,
    input  logic                    mem_pool_arready_i,
    output logic [TRACKER_ID_W-1:0] pool_mem_arid_o,
    output logic [  AXI_ADDR_W-1:0] pool_mem_araddr_o,
    output logic [             7:0] pool_mem_arlen_o,
    output logic [             2:0] pool_mem_arsize_o,
    output logic [             1:0] pool_mem_arburst_o,
    input  logic                    mem_pool_rvalid_i,
    output logic                    pool_mem_rready_o,
    input  logic [TRACKER_ID_W-1:0] mem_pool_rid_i,
    input  logic [      DATA_W-1:0] mem_pool_rdata_i,
    input  logic [             1:0] mem_pool_rresp_i,
    input  logic                    mem_pool_rlast_i,
    input  logic                    mem_pool_ruser_i,

    // responses into the staging queues
    output response_t                 tracker_response_o,
    output logic      [HOST_ID_W-1:0] tracker_response_host_o,
    input  logic      [NUM_HOSTS-1:0] response_tracker_credit_i,
    output logic      [NUM_HOSTS-1:0] tracker_ingress_snoop_held_o,
    input  logic      [NUM_HOSTS-1:0] ingress_tracker_tags_short_i,

    output channel_event_t tracker_regs_event_o
);

  localparam int unsigned ENTRY_W = (TRACKERS > 1) ? unsigned'($clog2(TRACKERS)) : 1;

  // entries, free pool and per-host use
  logic [ENTRY_W-1:0] free_entry;
  logic [ENTRY_W-1:0] issue_index;
  opcode_e issue_opcode;
  logic [HOST_ID_W-1:0] issue_host;
  logic [DATA_SLOT_W-1:0] issue_slot;
  logic [TAG_W-1:0] issue_tag;
  logic issue_log;
  logic [COMPLETE_PORTS-1:0][ENTRY_W-1:0] complete_index;
  logic [COMPLETE_PORTS-1:0][HOST_ID_W-1:0] complete_host;
  logic [COMPLETE_PORTS-1:0] complete_is_host;
  logic [COMPLETE_PORTS-1:0] complete_is_eviction;
  logic [COMPLETE_PORTS-1:0] complete_epoch;
  logic [COMPLETE_PORTS-1:0] complete_first_class;
  logic [COMPLETE_PORTS-1:0][LOG_INDEX_W-1:0] complete_log_index;
  complete_t evicted;
  logic evicting;
  logic [1:0] log_free;
  logic [1:0][ENTRY_W-1:0] log_free_entry;
  logic [ENTRY_W-1:0] move_index;
  logic [TAG_W-1:0] move_tag;
  opcode_e move_opcode;
  error_e move_error;
  logic move_free;
  logic [ENTRY_W-1:0] move_free_entry;
  logic [HOST_ID_W-1:0] move_free_host;
  logic [HOST_ID_W-1:0] move_host;
  logic [DATA_SLOT_W-1:0] move_slot;

  edg_tracker_entries #(
      .NUM_HOSTS(NUM_HOSTS),
      .TRACKERS (TRACKERS),
      .COHERENT (COHERENT)
  ) u_entries (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .regs_entries_reserve_i           (regs_tracker_reserve_i),
      .regs_entries_cap_i               (regs_tracker_cap_i),
      .regs_entries_log_reserve_i       (regs_tracker_log_reserve_i),
      .regs_entries_evict_reserve_i     (regs_tracker_evict_reserve_i),
      .entries_arbiter_entry_ok_o       (tracker_arbiter_entry_ok_o),
      .entries_arbiter_log_entry_ok_o   (tracker_arbiter_log_entry_ok_o),
      .entries_arbiter_evict_entry_ok_o (tracker_arbiter_evict_entry_ok_o),
      .entries_arbiter_free_entry_o     (free_entry),
      .arbiter_entries_alloc_i          (arbiter_tracker_alloc_i),
      .arbiter_entries_alloc_requester_i(arbiter_tracker_alloc_requester_i),
      .arbiter_entries_grant_i          (arbiter_tracker_grant_i),
      .move_entries_free_i              (move_free),
      .move_entries_free_entry_i        (move_free_entry),
      .move_entries_free_host_i         (move_free_host),
      .complete_entries_log_free_i      (log_free),
      .complete_entries_log_free_entry_i(log_free_entry),
      .complete_entries_evicted_i       (evicted),
      .issue_entries_index_i            (issue_index),
      .entries_issue_opcode_o           (issue_opcode),
      .entries_issue_host_o             (issue_host),
      .entries_issue_slot_o             (issue_slot),
      .entries_issue_tag_o              (issue_tag),
      .entries_issue_log_o              (issue_log),
      .complete_entries_index_i         (complete_index),
      .entries_complete_host_o          (complete_host),
      .entries_complete_is_host_o       (complete_is_host),
      .entries_complete_is_eviction_o   (complete_is_eviction),
      .entries_complete_epoch_o         (complete_epoch),
      .entries_complete_first_class_o   (complete_first_class),
      .entries_complete_log_index_o     (complete_log_index),
      .move_entries_index_i             (move_index),
      .entries_move_tag_o               (move_tag),
      .entries_move_opcode_o            (move_opcode),
      .entries_move_host_o              (move_host),
      .entries_move_slot_o              (move_slot)
  );

  always_comb begin
    tracker_arbiter_free_entry_o = '0;
    tracker_arbiter_free_entry_o[ENTRY_W-1:0] = free_entry;
  end

  // snoop sequencer, between the hazard unit's issue register and the issue path
  issue_t command;
  command_kind_e command_kind;
  logic [HOST_ID_W-1:0] command_owner;
  logic command_slot;
  logic issue_ready;
  logic slot_read;
  complete_t ready_quiet;
  complete_t quiet;
  logic quiet_done;
  command_kind_e complete_kind;
  complete_t prelim;
  logic prelim_failed;
  snoop_t [NUM_HOSTS-1:0] ready_snoop;
  logic [NUM_HOSTS-1:0] snoop_room;
  logic [HOST_LINE_W-1:0] move_line;
  wdata_read_t issue_wdata_read;
  logic buffer_read;
  logic [ENTRY_W-1:0] buffer_read_address;

  if (COHERENT) begin : g_snoop
    logic [ EXTENT_INDEX_W-1:0] move_host_index;
    logic [EXTENT_OFFSET_W-1:0] move_line_offset;

    edg_tracker_snoop #(
        .NUM_HOSTS   (NUM_HOSTS),
        .TRACKERS    (TRACKERS),
        .NUM_CHANNELS(NUM_CHANNELS),
        .CHANNEL     (CHANNEL)
    ) u_snoop (
        .clk                          (clk),
        .rst_n                        (rst_n),
        .arbiter_tracker_grant_i      (arbiter_tracker_grant_i),
        .filter_tracker_plan_i        (filter_tracker_plan_i),
        .hazard_tracker_release_i     (hazard_tracker_release_i),
        .ingress_tracker_answer_i     (ingress_tracker_answer_i),
        .ingress_tracker_fatal_i      (ingress_tracker_fatal_i),
        .sequencer_ready_snoop_o      (ready_snoop),
        .ready_sequencer_snoop_room_i (snoop_room),
        .hazard_tracker_issue_i       (hazard_tracker_issue_i),
        .tracker_hazard_issue_ready_o (tracker_hazard_issue_ready_o),
        .sequencer_issue_command_o    (command),
        .sequencer_issue_kind_o       (command_kind),
        .sequencer_issue_owner_o      (command_owner),
        .sequencer_issue_slot_o       (command_slot),
        .issue_sequencer_ready_i      (issue_ready),
        .ready_sequencer_pick_i       (move_free),
        .ready_sequencer_pick_entry_i (move_index),
        .sequencer_slot_read_o        (slot_read),
        .sequencer_ready_quiet_o      (ready_quiet),
        .sequencer_complete_quiet_o   (quiet),
        .sequencer_complete_done_o    (quiet_done),
        .complete_sequencer_index_i   (complete_index[COMPLETE_B]),
        .sequencer_complete_kind_o    (complete_kind),
        .complete_sequencer_prelim_i  (prelim),
        .complete_sequencer_failed_i  (prelim_failed),
        .complete_sequencer_evicted_i (evicted),
        .complete_sequencer_evicting_i(evicting),
        .move_sequencer_index_i       (move_index),
        .sequencer_move_host_index_o  (move_host_index),
        .sequencer_move_offset_o      (move_line_offset),
        .tracker_regs_coherent_o      (tracker_regs_coherent_o)
    );

    assign move_line = {move_host_index, move_line_offset};
  end else begin : g_no_snoop
    always_comb begin
      command = hazard_tracker_issue_i;
      command.valid = hazard_tracker_issue_i.valid && issue_ready;
    end

    assign tracker_hazard_issue_ready_o = issue_ready;
    assign command_kind = COMMAND_OWN;
    assign command_owner = '0;
    assign command_slot = 1'b0;
    assign slot_read = 1'b0;
    assign ready_quiet = '0;
    assign quiet = '0;
    assign quiet_done = 1'b0;
    assign complete_kind = COMMAND_OWN;
    assign ready_snoop = '0;
    assign move_line = '0;
    assign tracker_regs_coherent_o = '0;

    // verilator lint_off UNUSEDSIGNAL
    // nothing is coherent in this build
    logic unused_coherent;
    assign unused_coherent = ^{hazard_tracker_release_i, filter_tracker_plan_i,
                               ingress_tracker_answer_i, ingress_tracker_fatal_i, snoop_room,
                               prelim, prelim_failed, move_free_entry, evicting};
    // verilator lint_on UNUSEDSIGNAL
  end

  // The data slot of a WB that wrote nothing is read, and so freed, in the cycle after its CMP
  // has left the ready list, as the CMP goes to staging. Its host and slot are registered from
  // the move, which keeps the entry lookup away from the write-data banks' read port.
  logic [  HOST_ID_W-1:0] slot_read_host_q;
  logic [DATA_SLOT_W-1:0] slot_read_slot_q;

  always_ff @(posedge clk) begin
    if (move_free) begin
      slot_read_host_q <= move_host;
      slot_read_slot_q <= move_slot;
    end
  end

  always_comb begin
    tracker_ingress_wdata_read_o = issue_wdata_read;
    if (slot_read) begin
      tracker_ingress_wdata_read_o = '0;
      tracker_ingress_wdata_read_o.valid = 1'b1;
      tracker_ingress_wdata_read_o.host = slot_read_host_q;
      tracker_ingress_wdata_read_o.slot = slot_read_slot_q;
    end
  end

  // issue path
  logic write_beat;

  edg_tracker_issue #(
      .NUM_HOSTS(NUM_HOSTS),
      .TRACKERS (TRACKERS)
  ) u_issue (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sequencer_issue_command_i   (command),
      .sequencer_issue_kind_i      (command_kind),
      .sequencer_issue_owner_i     (command_owner),
      .sequencer_issue_slot_i      (command_slot),
      .issue_sequencer_ready_o     (issue_ready),
      .issue_entries_index_o       (issue_index),
      .entries_issue_opcode_i      (issue_opcode),
      .entries_issue_host_i        (issue_host),
      .entries_issue_slot_i        (issue_slot),
      .entries_issue_tag_i         (issue_tag),
      .entries_issue_log_i         (issue_log),
      .tracker_ingress_wdata_read_o(issue_wdata_read),
      .ingress_tracker_wdata_i     (ingress_tracker_wdata_i),
      .tracker_log_wdata_read_o    (tracker_log_wdata_read_o),
      .log_tracker_wdata_i         (log_tracker_wdata_i),
      .pool_mem_awvalid_o          (pool_mem_awvalid_o),
      .mem_pool_awready_i          (mem_pool_awready_i),
      .pool_mem_awid_o             (pool_mem_awid_o),
      .pool_mem_awaddr_o           (pool_mem_awaddr_o),
      .pool_mem_wvalid_o           (pool_mem_wvalid_o),
      .mem_pool_wready_i           (mem_pool_wready_i),
      .pool_mem_wdata_o            (pool_mem_wdata_o),
      .pool_mem_wstrb_o            (pool_mem_wstrb_o),
      .pool_mem_wuser_o            (pool_mem_wuser_o),
      .pool_mem_arvalid_o          (pool_mem_arvalid_o),
      .mem_pool_arready_i          (mem_pool_arready_i),
      .pool_mem_arid_o             (pool_mem_arid_o),
      .pool_mem_araddr_o           (pool_mem_araddr_o),
      .issue_write_beat_o          (write_beat)
  );

  assign pool_mem_awlen_o   = AXI_LEN_SINGLE;
  assign pool_mem_awsize_o  = AXI_SIZE_LINE;
  assign pool_mem_awburst_o = AXI_BURST_INCR;
  assign pool_mem_arlen_o   = AXI_LEN_SINGLE;
  assign pool_mem_arsize_o  = AXI_SIZE_LINE;
  assign pool_mem_arburst_o = AXI_BURST_INCR;
  assign pool_mem_wlast_o   = 1'b1;

  // completion at memory
  logic buffer_write;
  logic [ENTRY_W-1:0] buffer_write_address;
  rdata_t buffer_write_data;
  logic [COMPLETE_PORTS-1:0] ready_push;
  logic [COMPLETE_PORTS-1:0][ENTRY_W-1:0] ready_entry;
  logic [COMPLETE_PORTS-1:0][HOST_ID_W-1:0] ready_host;
  logic read_beat;
  logic mem_error;
  logic poison_beat;

  edg_tracker_complete #(
      .TRACKERS(TRACKERS)
  ) u_complete (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .mem_pool_bvalid_i                (mem_pool_bvalid_i),
      .pool_mem_bready_o                (pool_mem_bready_o),
      .mem_pool_bid_i                   (mem_pool_bid_i),
      .mem_pool_bresp_i                 (mem_pool_bresp_i),
      .mem_pool_rvalid_i                (mem_pool_rvalid_i),
      .pool_mem_rready_o                (pool_mem_rready_o),
      .mem_pool_rid_i                   (mem_pool_rid_i),
      .mem_pool_rdata_i                 (mem_pool_rdata_i),
      .mem_pool_rresp_i                 (mem_pool_rresp_i),
      .mem_pool_ruser_i                 (mem_pool_ruser_i),
      .complete_buffer_write_o          (buffer_write),
      .complete_buffer_address_o        (buffer_write_address),
      .complete_buffer_data_o           (buffer_write_data),
      .complete_entries_index_o         (complete_index),
      .entries_complete_host_i          (complete_host),
      .entries_complete_is_host_i       (complete_is_host),
      .entries_complete_is_eviction_i   (complete_is_eviction),
      .entries_complete_epoch_i         (complete_epoch),
      .entries_complete_first_class_i   (complete_first_class),
      .entries_complete_log_index_i     (complete_log_index),
      .sequencer_complete_kind_i        (complete_kind),
      .sequencer_ready_quiet_i          (ready_quiet),
      .sequencer_complete_quiet_i       (quiet),
      .sequencer_complete_done_i        (quiet_done),
      .complete_sequencer_prelim_o      (prelim),
      .complete_sequencer_failed_o      (prelim_failed),
      .tracker_hazard_complete_o        (tracker_hazard_complete_o),
      .tracker_extent_done_o            (tracker_extent_done_o),
      .tracker_arbiter_second_done_o    (tracker_arbiter_second_done_o),
      .tracker_filter_evicted_o         (evicted),
      .complete_sequencer_evicting_o    (evicting),
      .complete_entries_log_free_o      (log_free),
      .complete_entries_log_free_entry_o(log_free_entry),
      .tracker_log_rdata_o              (tracker_log_rdata_o),
      .tracker_log_write_done_o         (tracker_log_write_done_o),
      .tracker_log_write_index_o        (tracker_log_write_index_o),
      .tracker_log_write_resp_o         (tracker_log_write_resp_o),
      .complete_ready_push_o            (ready_push),
      .complete_ready_entry_o           (ready_entry),
      .complete_ready_host_o            (ready_host),
      .move_complete_index_i            (move_index),
      .complete_move_error_o            (move_error),
      .complete_read_beat_o             (read_beat),
      .complete_mem_error_o             (mem_error),
      .complete_poison_o                (poison_beat)
  );

  // read-data buffer
  rdata_t buffer_read_data;

  edg_ram_1r1w #(
      .WIDTH($bits(rdata_t)),
      .DEPTH(TRACKERS)
  ) u_read_buffer (
      .clk            (clk),
      .write_i        (buffer_write),
      .write_address_i(buffer_write_address),
      .write_data_i   (buffer_write_data),
      .read_i         (buffer_read),
      .read_address_i (buffer_read_address),
      .read_data_o    (buffer_read_data)
  );

  // ready lists and response move
  edg_tracker_ready #(
      .NUM_HOSTS(NUM_HOSTS),
      .TRACKERS (TRACKERS)
  ) u_ready (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .complete_ready_push_i       (ready_push),
      .complete_ready_entry_i      (ready_entry),
      .complete_ready_host_i       (ready_host),
      .sequencer_ready_snoop_i     (ready_snoop),
      .ready_sequencer_snoop_room_o(snoop_room),
      .ready_buffer_read_o         (buffer_read),
      .ready_buffer_address_o      (buffer_read_address),
      .buffer_ready_data_i         (buffer_read_data),
      .move_entries_index_o        (move_index),
      .entries_move_tag_i          (move_tag),
      .entries_move_opcode_i       (move_opcode),
      .entries_move_line_i         (move_line),
      .complete_move_error_i       (move_error),
      .move_entries_free_o         (move_free),
      .move_entries_free_entry_o   (move_free_entry),
      .move_entries_free_host_o    (move_free_host),
      .tracker_response_o          (tracker_response_o),
      .tracker_response_host_o     (tracker_response_host_o),
      .response_tracker_credit_i   (response_tracker_credit_i),
      .ready_snoop_held_o          (tracker_ingress_snoop_held_o),
      .ingress_tracker_tags_short_i(ingress_tracker_tags_short_i)
  );

  // channel events, grants of host requests only
  channel_event_t event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q.grant <= arbiter_tracker_grant_i.valid &&
          (arbiter_tracker_grant_i.requester < REQUESTER_ID_W'(NUM_HOSTS));
      event_q.read_beat <= read_beat;
      event_q.write_beat <= write_beat;
      event_q.mem_error <= mem_error;
      event_q.poison <= poison_beat;
    end
  end

  assign tracker_regs_event_o = event_q;
  assign tracker_filter_evicted_o = evicted;

  // single beats make rlast constant
  // verilator lint_off UNUSEDSIGNAL
  logic unused_rlast;
  assign unused_rlast = mem_pool_rlast_i;
  // verilator lint_on UNUSEDSIGNAL

endmodule
