module edg_snoop_tracker
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS    = 2,
    parameter  int unsigned TRACKERS     = 4,
    parameter  int unsigned NUM_CHANNELS = 2,
    parameter  int unsigned CHANNEL      = 0,
    localparam int unsigned ENTRY_W      = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // commits, plans and releases, free within the entry range
    input grant_t       grant_i,
    input filter_plan_t plan_i,
    input complete_t    release_i,

    // answers delivered by the ingress units, and fatal hosts in any cycle
    input answer_t [NUM_HOSTS-1:0] answer_i,
    input logic    [NUM_HOSTS-1:0] fatal_i,
    input logic    [NUM_HOSTS-1:0] room_i,

    // issue and completion side, free
    input issue_t              issue_i,
    input logic                issue_ready_i,
    input logic                pick_i,
    input logic [ENTRY_W-1:0]  pick_entry_i,
    input logic [ENTRY_W-1:0]  complete_index_i,
    input complete_t           prelim_i,
    input logic                failed_i,
    input complete_t           evicted_i,
    input logic                evicting_i,
    input logic [ENTRY_W-1:0]  move_index_i
);

  typedef logic [TRACKERS-1:0] entry_vector_t;

  function automatic entry_vector_t decode(input logic valid, input logic [TRACKER_ID_W-1:0] entry);
    entry_vector_t onehot;
    for (int unsigned e = 0; e < TRACKERS; e++) onehot[e] = valid && (entry == TRACKER_ID_W'(e));
    return onehot;
  endfunction

  snoop_t [NUM_HOSTS-1:0] snoop;

  // verilator lint_off PINCONNECTEMPTY
  edg_tracker_snoop #(
      .NUM_HOSTS   (NUM_HOSTS),
      .TRACKERS    (TRACKERS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CHANNEL     (CHANNEL)
  ) u_snoop (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .arbiter_tracker_grant_i      (grant_i),
      .filter_tracker_plan_i        (plan_i),
      .hazard_tracker_release_i     (release_i),
      .ingress_tracker_answer_i     (answer_i),
      .ingress_tracker_fatal_i      (fatal_i),
      .sequencer_ready_snoop_o      (snoop),
      .ready_sequencer_snoop_room_i (room_i),
      .hazard_tracker_issue_i       (issue_i),
      .tracker_hazard_issue_ready_o (),
      .sequencer_issue_command_o    (),
      .sequencer_issue_kind_o       (),
      .sequencer_issue_owner_o      (),
      .sequencer_issue_slot_o       (),
      .issue_sequencer_ready_i      (issue_ready_i),
      .ready_sequencer_pick_i       (pick_i),
      .ready_sequencer_pick_entry_i (pick_entry_i),
      .sequencer_slot_read_o        (),
      .sequencer_ready_quiet_o      (),
      .sequencer_complete_quiet_o   (),
      .sequencer_complete_done_o    (),
      .complete_sequencer_index_i   (complete_index_i),
      .sequencer_complete_kind_o    (),
      .complete_sequencer_prelim_i  (prelim_i),
      .complete_sequencer_failed_i  (failed_i),
      .complete_sequencer_evicted_i (evicted_i),
      .complete_sequencer_evicting_i(evicting_i),
      .move_sequencer_index_i       (move_index_i),
      .sequencer_move_host_index_o  (),
      .sequencer_move_offset_o      (),
      .tracker_regs_coherent_o      ()
  );
  // verilator lint_on PINCONNECTEMPTY

  entry_vector_t grant_hit;
  entry_vector_t plan_hit;
  entry_vector_t [NUM_HOSTS-1:0] push_hit;
  entry_vector_t [NUM_HOSTS-1:0] answer_hit;

  assign grant_hit = decode(grant_i.valid, grant_i.entry);
  assign plan_hit  = decode(plan_i.valid, plan_i.entry);

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_event
    assign push_hit[h]   = decode(snoop[h].valid, snoop[h].entry);
    assign answer_hit[h] = decode(answer_i[h].valid, answer_i[h].entry);
  end

  // each coherent commit is planned once, after its grant
  entry_vector_t unplanned_q;
  entry_vector_t issue_hit;
  logic grant_coherent;

  assign grant_coherent = grant_i.header.coherent || (grant_i.header.opcode == OP_EVICT);
  assign issue_hit = decode(issue_i.valid, issue_i.entry);

  always_ff @(posedge clk) begin
    if (!rst_n) unplanned_q <= '0;
    else unplanned_q <= (unplanned_q & ~plan_hit & ~grant_hit) | (grant_coherent ? grant_hit : '0);
  end

  // owed: planned and neither answered nor counted for a fatal host; sent: pushed toward the port
  entry_vector_t [NUM_HOSTS-1:0] owed_q;
  entry_vector_t [NUM_HOSTS-1:0] sent_q;

  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (!rst_n || fatal_i[h]) begin
        owed_q[h] <= '0;
        sent_q[h] <= '0;
      end else begin
        owed_q[h] <= (owed_q[h] & ~answer_hit[h] & ~grant_hit) |
            ((plan_i.snoop[h] != SNOOP_NONE) ? plan_hit : '0);
        sent_q[h] <= (sent_q[h] & ~answer_hit[h] & ~grant_hit) | push_hit[h];
      end
    end
  end

  entry_vector_t waiting;

  always_comb begin
    waiting = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) waiting = waiting | owed_q[h] | sent_q[h];
  end

  // interface of the cut
  always_comb begin
    if (rst_n) begin
      // entries of the build only
      assume (!grant_i.valid || (32'(grant_i.entry) < TRACKERS));
      assume (!plan_i.valid || (32'(plan_i.entry) < TRACKERS));
      assume (!release_i.valid || (32'(release_i.entry) < TRACKERS));
      assume (!prelim_i.valid || (32'(prelim_i.entry) < TRACKERS));
      assume (!evicted_i.valid || (32'(evicted_i.entry) < TRACKERS));
      assume (!issue_i.valid || (32'(issue_i.entry) < TRACKERS));
      // the filter names hosts of the build and plans a commit once, after its grant
      assume (32'(plan_i.owner) < NUM_HOSTS);
      assume (!plan_i.valid || ((plan_hit & unplanned_q) != '0));
      // a coherent commit reaches the issue register after its plan
      assume ((issue_hit & (unplanned_q | grant_hit | plan_hit)) == '0);
      assume (!(grant_i.valid && plan_i.valid && (grant_i.entry == plan_i.entry)));
      // an entry is granted again only once it has completed, after every answer
      assume ((grant_hit & waiting) == '0);
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        // an answer comes once, for a snoop sent to its host and not yet answered
        assume (!answer_i[h].valid || ((32'(answer_i[h].entry) < TRACKERS) &&
                                       ((answer_hit[h] & sent_q[h]) != '0)));
        // no answer in the grant cycle of its entry, which the port's latency rules out
        assume ((answer_hit[h] & grant_hit) == '0);
      end
    end
  end

  // an entry waits for a host exactly while that host owes it an answer
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    always_comb begin
      if (rst_n) begin
        a_waits_owed : assert ((u_snoop.to_push_q[h] | u_snoop.pending_q[h]) == owed_q[h]);
        a_pending_sent : assert (u_snoop.pending_q[h] == sent_q[h]);
        a_push_owed : assert ((push_hit[h] & ~(owed_q[h] & ~sent_q[h])) == '0);
        a_push_live : assert (!snoop[h].valid || !fatal_i[h]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // the commit's own command only once every planned snoop is answered or counted
      a_load_answered : assert ((u_snoop.load_hit & waiting) == '0);
    end
  end

  // reached: a data answer, a plain answer and a fatal host with a snoop owed
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_cover
    always_comb begin
      if (rst_n) begin
        c_answer_data : cover (answer_i[h].valid && answer_i[h].data && (u_snoop.load_hit != '0));
        c_answer_plain : cover (answer_i[h].valid && !answer_i[h].data);
        c_fatal_owed : cover (fatal_i[h] && ((sent_q[h] & owed_q[h]) != '0));
      end
    end
  end

endmodule
