module edg_snoop_formal
  import edg_pkg::*;
#(
    parameter  bit          PORT         = 1'b1,
    parameter  bit          TRACKER      = 1'b1,
    parameter  bit          LINK         = 1'b1,
    parameter  int unsigned NUM_HOSTS    = 2,
    parameter  int unsigned NUM_CHANNELS = 2,
    parameter  int unsigned TRACKERS     = 4,
    localparam int unsigned ENTRY_W      = (TRACKERS > 1) ? $clog2(TRACKERS) : 1,
    localparam int unsigned PORT_INDEX_W = $clog2(COMPLETE_PORTS + 1)
) (
    input logic clk,

    // one host port and its ingress
    input logic                                    req_valid_i,
    input logic            [       OPCODE_W-1:0]   req_opcode_i,
    input logic            [          TAG_W-1:0]   req_tag_i,
    input logic            [    HOST_LINE_W-1:0]   req_line_i,
    input logic            [     SNOOP_ID_W-1:0]   req_snoop_id_i,
    input logic                                    link_up_i,
    input host_config_t                            host_config_i,
    input logic                                    restart_i,
    input logic            [      TIMEOUT_W-1:0]   snoop_timeout_i,
    input extent_result_t                          extent_result_i,
    input logic                                    extent_stall_i,
    input logic                                    extent_write_pending_i,
    input logic                                    init_done_i,
    input logic            [   NUM_CHANNELS-1:0]   pop_i,
    input wdata_read_t     [   NUM_CHANNELS-1:0]   wdata_read_i,
    input logic                                    error_pop_i,
    input tag_release_t                            release_tag_i,
    input logic                                    credit_overflow_i,
    input logic                                    rsp_timeout_i,
    input walk_done_t      [   NUM_CHANNELS-1:0]   walk_done_i,
    input logic                                    snoop_held_i,
    input snoop_sent_t                             snoop_i,

    // one channel's tracker snoop side
    input grant_t                                  grant_i,
    input filter_plan_t                            plan_i,
    input complete_t                               hazard_release_i,
    input answer_t         [      NUM_HOSTS-1:0]   answer_i,
    input logic            [      NUM_HOSTS-1:0]   fatal_i,
    input logic            [      NUM_HOSTS-1:0]   room_i,
    input issue_t                                  issue_i,
    input logic                                    issue_ready_i,
    input logic                                    pick_i,
    input logic            [        ENTRY_W-1:0]   pick_entry_i,
    input logic            [        ENTRY_W-1:0]   complete_index_i,
    input complete_t                               prelim_i,
    input logic                                    failed_i,
    input complete_t                               evicted_i,
    input logic                                    evicting_i,
    input logic            [        ENTRY_W-1:0]   move_index_i,

    // ready lists and response return
    input logic            [   NUM_CHANNELS-1:0][COMPLETE_PORTS-1:0]                link_complete_push_i,
    input logic            [   NUM_CHANNELS-1:0][COMPLETE_PORTS-1:0][  ENTRY_W-1:0] link_complete_entry_i,
    input logic            [   NUM_CHANNELS-1:0][COMPLETE_PORTS-1:0][HOST_ID_W-1:0] link_complete_host_i,
    input snoop_t          [   NUM_CHANNELS-1:0][     NUM_HOSTS-1:0]                link_snoop_push_i,
    input logic            [   NUM_CHANNELS-1:0][     NUM_HOSTS-1:0]                link_answer_valid_i,
    input logic            [   NUM_CHANNELS-1:0][     NUM_HOSTS-1:0][  ENTRY_W-1:0] link_answer_entry_i,
    input rdata_t          [   NUM_CHANNELS-1:0]                                    link_buffer_data_i,
    input opcode_e         [   NUM_CHANNELS-1:0]                                    link_move_opcode_i,
    input error_e          [   NUM_CHANNELS-1:0]                                    link_move_error_i,
    input logic            [   NUM_CHANNELS-1:0][   HOST_LINE_W-1:0]                link_other_line_i,
    input logic            [      NUM_HOSTS-1:0]   link_fatal_i,
    input logic            [      NUM_HOSTS-1:0]   link_active_i,
    input logic            [      NUM_HOSTS-1:0]   link_host_credit_i,
    input logic            [      NUM_HOSTS-1:0]   link_tags_short_i,
    input error_response_t [      NUM_HOSTS-1:0]   link_error_head_i,
    input load_class_e     [      NUM_HOSTS-1:0]   link_load_class_i,
    input logic            [      TIMEOUT_W-1:0]   link_response_timeout_i,
    input logic                                    link_watch_i,
    input logic                                    link_watch_snoop_i,
    input logic            [   PORT_INDEX_W-1:0]   link_watch_port_i,
    input logic            [   CHANNEL_ID_W-1:0]   link_pick_channel_i,
    input logic            [      HOST_ID_W-1:0]   link_pick_host_i,
    input logic            [    HOST_LINE_W-1:0]   link_pick_line_i
);

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  if (PORT) begin : g_port
    edg_snoop_port #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .TRACKERS    (TRACKERS)
    ) u_port (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .req_valid_i           (req_valid_i),
        .req_opcode_i          (req_opcode_i),
        .req_tag_i             (req_tag_i),
        .req_line_i            (req_line_i),
        .req_snoop_id_i        (req_snoop_id_i),
        .link_up_i             (link_up_i),
        .host_config_i         (host_config_i),
        .restart_i             (restart_i),
        .snoop_timeout_i       (snoop_timeout_i),
        .extent_result_i       (extent_result_i),
        .extent_stall_i        (extent_stall_i),
        .extent_write_pending_i(extent_write_pending_i),
        .init_done_i           (init_done_i),
        .pop_i                 (pop_i),
        .wdata_read_i          (wdata_read_i),
        .error_pop_i           (error_pop_i),
        .release_i             (release_tag_i),
        .credit_overflow_i     (credit_overflow_i),
        .rsp_timeout_i         (rsp_timeout_i),
        .walk_done_i           (walk_done_i),
        .snoop_held_i          (snoop_held_i),
        .snoop_i               (snoop_i)
    );
  end

  if (TRACKER) begin : g_tracker
    edg_snoop_tracker #(
        .NUM_HOSTS   (NUM_HOSTS),
        .TRACKERS    (TRACKERS),
        .NUM_CHANNELS(NUM_CHANNELS)
    ) u_tracker (
        .clk              (clk),
        .rst_n            (rst_n),
        .grant_i          (grant_i),
        .plan_i           (plan_i),
        .release_i        (hazard_release_i),
        .answer_i         (answer_i),
        .fatal_i          (fatal_i),
        .room_i           (room_i),
        .issue_i          (issue_i),
        .issue_ready_i    (issue_ready_i),
        .pick_i      (pick_i),
        .pick_entry_i(pick_entry_i),
        .complete_index_i (complete_index_i),
        .prelim_i         (prelim_i),
        .failed_i         (failed_i),
        .evicted_i        (evicted_i),
        .evicting_i       (evicting_i),
        .move_index_i     (move_index_i)
    );
  end

  // the ready lists and the response return between them, with their own free inputs
  if (LINK) begin : g_link
    edg_snoop_link #(
        .NUM_HOSTS   (NUM_HOSTS),
        .NUM_CHANNELS(NUM_CHANNELS),
        .TRACKERS    (TRACKERS)
    ) u_link (
        .clk               (clk),
        .rst_n             (rst_n),
        .complete_push_i   (link_complete_push_i),
        .complete_entry_i  (link_complete_entry_i),
        .complete_host_i   (link_complete_host_i),
        .snoop_push_i      (link_snoop_push_i),
        .answer_valid_i    (link_answer_valid_i),
        .answer_entry_i    (link_answer_entry_i),
        .buffer_data_i     (link_buffer_data_i),
        .move_opcode_i     (link_move_opcode_i),
        .move_error_i      (link_move_error_i),
        .other_line_i      (link_other_line_i),
        .fatal_i           (link_fatal_i),
        .active_i          (link_active_i),
        .host_credit_i     (link_host_credit_i),
        .tags_short_i      (link_tags_short_i),
        .error_head_i      (link_error_head_i),
        .load_class_i      (link_load_class_i),
        .response_timeout_i(link_response_timeout_i),
        .watch_i           (link_watch_i),
        .watch_snoop_i     (link_watch_snoop_i),
        .watch_port_i      (link_watch_port_i),
        .pick_channel_i    (link_pick_channel_i),
        .pick_host_i       (link_pick_host_i),
        .pick_line_i       (link_pick_line_i)
    );
  end

endmodule
