module edg_arbiter
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned TRACKERS  = 192
) (
    input logic clk,
    input logic rst_n,

    // host queue heads
    input  queue_head_t [NUM_HOSTS-1:0] ingress_arbiter_head_i,
    output logic        [NUM_HOSTS-1:0] arbiter_ingress_pop_o,

    // eligibility
    input logic [   NUM_HOSTS-1:0]               qos_arbiter_min_ok_i,
    input logic [   NUM_HOSTS-1:0]               qos_arbiter_max_ok_i,
    input logic [   NUM_HOSTS-1:0]               tracker_arbiter_entry_ok_i,
    input logic                                  tracker_arbiter_log_entry_ok_i,
    input logic [TRACKER_ID_W-1:0]               tracker_arbiter_free_entry_i,
    input logic                                  hazard_arbiter_ready_i,
    input logic [             1:0]               tracker_arbiter_second_done_i,
    input logic [   NUM_HOSTS-1:0][WEIGHT_W-1:0] regs_arbiter_weight_i,
    input logic [    WEIGHT_W-1:0]               regs_arbiter_log_weight_i,
    input logic [  INFLIGHT_W-1:0]               regs_arbiter_inflight_limit_i,

    // log requester
    input  logic    log_arbiter_request_i,
    input  logic    log_arbiter_urgent_i,
    input  logic    log_arbiter_hold_i,
    input  header_t log_arbiter_header_i,
    output logic    arbiter_log_grant_o,

    // replay gate
    input  logic                      replay_arbiter_active_i,
    input  logic                      replay_arbiter_valid_i,
    input  logic    [  HOST_ID_W-1:0] replay_arbiter_host_i,
    input  opcode_e                   replay_arbiter_opcode_i,
    input  logic    [POOL_LINE_W-1:0] replay_arbiter_line_i,
    output logic                      arbiter_replay_grant_o,

    // capture rule, cut and sequence toward the trace logger
    input  logic                   [TIME_W-1:0] regs_arbiter_time_i,
    input  trace_channel_command_t              trace_arbiter_command_i,
    input  complete_t              [       1:0] tracker_arbiter_complete_i,
    output logic                   [ SEQ_W-1:0] arbiter_log_next_seq_o,

    // tracker allocation in the pick cycle, registered grant one cycle later
    output logic                        arbiter_tracker_alloc_o,
    output logic   [REQUESTER_ID_W-1:0] arbiter_tracker_alloc_requester_o,
    output grant_t                      arbiter_grant_o
);

  localparam int unsigned REQUESTERS = NUM_HOSTS + 1;
  localparam int unsigned LOG_REQUESTER = NUM_HOSTS;

  // registered eligibility
  logic   [    REQUESTERS-1:0] eligible_q;
  logic   [    REQUESTERS-1:0] first_class_q;
  logic                        replay_active_q;
  logic                        strict_q;
  logic                        logged_q;
  grant_t                      grant_q;

  // pick
  logic   [    REQUESTERS-1:0] pick_live_ok;
  logic   [    REQUESTERS-1:0] pick_candidate;
  logic   [    REQUESTERS-1:0] first_grant;
  logic                        first_valid;
  logic   [    REQUESTERS-1:0] second_grant;
  logic                        second_valid;
  logic   [    REQUESTERS-1:0] pick;
  logic                        pick_valid;
  logic   [REQUESTER_ID_W-1:0] pick_requester;
  logic   [     NUM_HOSTS-1:0] host_pick;
  logic                        host_picked;
  logic                        second_pick;

  // entry_ok and the log request already count last cycle's grant, so they are applied at the
  // pick. Registering them again would let one allocation too many, or a stale request, through.
  assign pick_live_ok = {
    tracker_arbiter_log_entry_ok_i && log_arbiter_request_i, tracker_arbiter_entry_ok_i
  };
  assign pick_candidate = eligible_q & pick_live_ok;

  edg_rr_arbiter #(
      .WIDTH(REQUESTERS)
  ) u_first_rr (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_i    (pick_candidate & first_class_q),
      .advance_i    (1'b1),
      .grant_o      (first_grant),
      .grant_valid_o(first_valid)
  );

  logic [REQUESTERS-1:0][WEIGHT_W-1:0] requester_weight;
  logic [REQUESTERS-1:0]               requester_present;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      requester_present[h] = ingress_arbiter_head_i[h].valid;
    end
    requester_present[LOG_REQUESTER] = log_arbiter_request_i;
  end

  assign requester_weight[NUM_HOSTS-1:0] = regs_arbiter_weight_i;
  assign requester_weight[LOG_REQUESTER] = regs_arbiter_log_weight_i;

  edg_arbiter_dwrr #(
      .REQUESTERS(REQUESTERS)
  ) u_dwrr (
      .clk          (clk),
      .rst_n        (rst_n),
      .request_i    (pick_candidate & ~first_class_q),
      .present_i    (requester_present),
      .weight_i     (requester_weight),
      .advance_i    (!first_valid),
      .grant_o      (second_grant),
      .grant_valid_o(second_valid)
  );

  assign pick        = first_valid ? first_grant : (second_valid ? second_grant : '0);
  assign pick_valid  = first_valid || second_valid;
  assign second_pick = !first_valid && second_valid;
  assign host_pick   = pick[NUM_HOSTS-1:0];
  assign host_picked = (host_pick != '0);

  always_comb begin
    pick_requester = '0;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (pick[r]) pick_requester = pick_requester | REQUESTER_ID_W'(r);
    end
  end

  // pick-cycle outputs
  assign arbiter_ingress_pop_o             = host_pick;
  assign arbiter_log_grant_o               = pick[LOG_REQUESTER];
  assign arbiter_replay_grant_o            = replay_active_q && host_picked;
  assign arbiter_tracker_alloc_o           = pick_valid;
  assign arbiter_tracker_alloc_requester_o = pick_requester;

  // second-class in flight
  logic [INFLIGHT_W-1:0] inflight_q;
  logic [INFLIGHT_W-1:0] inflight_done;
  logic [INFLIGHT_W-1:0] inflight_after_done;
  logic [INFLIGHT_W-1:0] inflight_next;
  logic                  inflight_room_idle;
  logic                  inflight_room_granted;
  logic                  inflight_room;

  assign inflight_done = INFLIGHT_W'(tracker_arbiter_second_done_i[0]) +
      INFLIGHT_W'(tracker_arbiter_second_done_i[1]);
  assign inflight_after_done = inflight_q - inflight_done;
  assign inflight_next = inflight_after_done + INFLIGHT_W'(second_pick);

  // both outcomes of this pick are compared ahead of it to keep the add off the pick path
  assign inflight_room_idle = inflight_after_done < regs_arbiter_inflight_limit_i;
  assign inflight_room_granted = (inflight_after_done + 1'b1) < regs_arbiter_inflight_limit_i;
  assign inflight_room = second_pick ? inflight_room_granted : inflight_room_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (second_pick || (tracker_arbiter_second_done_i != '0)) begin
      inflight_q <= inflight_next;
    end
  end

  // capture rule, start drain and young heads
  // The ring and record fields of the command belong to the trace logger.
  /* verilator lint_off UNUSEDSIGNAL */
  trace_channel_command_t                                  command;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   [NUM_HOSTS-1:0]                  head_valid;
  logic                   [NUM_HOSTS-1:0][POOL_LINE_W-1:0] head_line;
  logic                   [NUM_HOSTS-1:0][     TIME_W-1:0] head_arrival;
  logic                                                    commit_host;
  logic                   [NUM_HOSTS-1:0]                  capture_ok;
  logic                                                    capture_strict;
  logic                                                    capture_logged;

  assign command = trace_arbiter_command_i;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      head_valid[h]   = ingress_arbiter_head_i[h].valid;
      head_line[h]    = ingress_arbiter_head_i[h].header.line;
      head_arrival[h] = ingress_arbiter_head_i[h].header.arrival;
    end
  end

  assign commit_host = grant_q.valid && (grant_q.requester != REQUESTER_ID_W'(LOG_REQUESTER));

  edg_arbiter_capture #(
      .NUM_HOSTS(NUM_HOSTS),
      .TRACKERS (TRACKERS)
  ) u_capture (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_valid_i   (head_valid),
      .head_line_i    (head_line),
      .head_arrival_i (head_arrival),
      .host_pick_i    (host_pick),
      .commit_valid_i (commit_host),
      .commit_strict_i(grant_q.strict),
      .commit_entry_i (grant_q.entry),
      .commit_line_i  (grant_q.header.line),
      .complete_i     (tracker_arbiter_complete_i),
      .capturing_i    (command.capturing),
      .start_i        (command.start),
      .stop_i         (command.stop),
      .hold_young_i   (command.hold_young),
      .cut_i          (command.cut),
      .time_i         (regs_arbiter_time_i),
      .replay_active_i(replay_arbiter_active_i),
      .host_ok_o      (capture_ok),
      .strict_o       (capture_strict),
      .logged_o       (capture_logged)
  );

  // next eligibility
  logic [REQUESTERS-1:0] eligible_d;
  logic [REQUESTERS-1:0] first_class_d;
  logic [ NUM_HOSTS-1:0] head_ok;
  logic [ NUM_HOSTS-1:0] gate_ok;

  // a popped head stays eligible only with a second entry behind it. In replay the gate moves
  // after every host grant, so no host is eligible in the cycle after one.
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      head_ok[h] = ingress_arbiter_head_i[h].valid &&
          (!host_pick[h] || ingress_arbiter_head_i[h].more);
      gate_ok[h] = !replay_arbiter_active_i ||
          (replay_arbiter_valid_i && !host_picked &&
           (replay_arbiter_host_i == HOST_ID_W'(h)) &&
           (ingress_arbiter_head_i[h].header.opcode == replay_arbiter_opcode_i) &&
           (ingress_arbiter_head_i[h].header.line == replay_arbiter_line_i));
      eligible_d[h] = head_ok[h] && gate_ok[h] && capture_ok[h] && qos_arbiter_max_ok_i[h] &&
          hazard_arbiter_ready_i && !log_arbiter_hold_i &&
          (qos_arbiter_min_ok_i[h] || inflight_room);
      first_class_d[h] = qos_arbiter_min_ok_i[h];
    end
    eligible_d[LOG_REQUESTER] = hazard_arbiter_ready_i && (log_arbiter_urgent_i || inflight_room);
    first_class_d[LOG_REQUESTER] = log_arbiter_urgent_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_q      <= '0;
      first_class_q   <= '0;
      replay_active_q <= 1'b0;
      strict_q        <= 1'b0;
      logged_q        <= 1'b0;
    end else begin
      eligible_q      <= eligible_d;
      first_class_q   <= first_class_d;
      replay_active_q <= replay_arbiter_active_i;
      strict_q        <= capture_strict;
      logged_q        <= capture_logged;
    end
  end

  // commit sequence
  logic [SEQ_W-1:0] seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (host_picked) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // registered grant
  header_t pick_header;

  always_comb begin
    pick_header = pick[LOG_REQUESTER] ? log_arbiter_header_i : '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (host_pick[h]) pick_header = pick_header | ingress_arbiter_head_i[h].header;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q.valid <= 1'b0;
    end else begin
      grant_q.valid <= pick_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q.requester   <= '0;
      grant_q.header      <= '0;
      grant_q.seq         <= '0;
      grant_q.first_class <= 1'b0;
      grant_q.strict      <= 1'b0;
      grant_q.logged      <= 1'b0;
      grant_q.entry       <= '0;
    end else if (pick_valid) begin
      grant_q.requester   <= pick_requester;
      grant_q.header      <= pick_header;
      grant_q.seq         <= pick[LOG_REQUESTER] ? '0 : seq_q;
      grant_q.first_class <= first_valid;
      grant_q.strict      <= host_picked && strict_q;
      grant_q.logged      <= host_picked && logged_q && !command.stop;
      grant_q.entry       <= tracker_arbiter_free_entry_i;
    end
  end

  assign arbiter_grant_o = grant_q;
  assign arbiter_log_next_seq_o = seq_q;

endmodule
