module edg_tracker_ready_sva
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS     = 8,
    parameter  int unsigned TRACKERS      = 192,
    parameter  int unsigned SNOOP_NODES   = 4,
    localparam int unsigned ENTRY_W       = (TRACKERS > 1) ? $clog2(TRACKERS) : 1,
    localparam int unsigned SNOOP_COUNT_W = $clog2(SNOOP_NODES + 1),
    parameter  int unsigned STAMP_W       = 8
) (
    input logic clk,
    input logic rst_n,

    // pushes
    input logic   [COMPLETE_PORTS-1:0]                    complete_ready_push_i,
    input logic   [COMPLETE_PORTS-1:0][      ENTRY_W-1:0] complete_ready_entry_i,
    input logic   [COMPLETE_PORTS-1:0][    HOST_ID_W-1:0] complete_ready_host_i,
    input snoop_t [     NUM_HOSTS-1:0]                    sequencer_ready_snoop_i,
    input logic   [     NUM_HOSTS-1:0]                    ready_sequencer_snoop_room_o,
    input logic   [     NUM_HOSTS-1:0][SNOOP_COUNT_W-1:0] snoop_count,

    // host pick
    input logic [NUM_HOSTS-1:0] pick_candidates,
    input logic [NUM_HOSTS-1:0] pick_grant,
    input logic [NUM_HOSTS-1:0] pick_turn_q,

    // list heads and their ages
    input logic [NUM_HOSTS-1:0]              listed_q,
    input logic [NUM_HOSTS-1:0][ENTRY_W-1:0] head_q,
    input logic [NUM_HOSTS-1:0][STAMP_W-1:0] head_stamp_q,
    input logic [  STAMP_W-1:0]              entry_stamp [TRACKERS],

    // moves
    input logic                        move1_valid_q,
    input logic                        move1_snoop_q,
    input logic      [    ENTRY_W-1:0] move1_entry_q,
    input logic      [  HOST_ID_W-1:0] move1_host_q,
    input snoop_e                      move1_kind_q,
    input logic                        move_entries_free_o,
    input logic      [HOST_LINE_W-1:0] entries_move_line_i,
    input response_t                   tracker_response_o,

    // first group
    input logic [NUM_HOSTS-1:0] ingress_tracker_tags_short_i,
    input logic [NUM_HOSTS-1:0] pick_request,
    input logic                 group_pause_q
);

  localparam int unsigned KEY_W = 33;
  localparam int unsigned GROUP_RUN_LIMIT = 8;

  default clocking cb @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  // the checker samples the asynchronous reset to disable its properties
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Every message of a host gets a key: twice the count of cycles in which
  // the host had a push, plus one for a snoop. Moves of one host must never
  // go down in key, which puts a snoop behind the responses of its own cycle
  // and ahead of later ones.
  logic [NUM_HOSTS-1:0][KEY_W-2:0] stamp_q;
  logic [KEY_W-1:0] entry_key_q[TRACKERS];
  logic [NUM_HOSTS-1:0][KEY_W-1:0] last_key_q;
  logic [NUM_HOSTS-1:0] host_pushed;

  always_comb begin
    host_pushed = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (sequencer_ready_snoop_i[h].valid) host_pushed[h] = 1'b1;
      for (int unsigned port = 0; port < COMPLETE_PORTS; port++) begin
        if (complete_ready_push_i[port] && complete_ready_host_i[port] == HOST_ID_W'(h)) begin
          host_pushed[h] = 1'b1;
        end
      end
    end
  end

  // shadow snoop queues
  logic [NUM_HOSTS-1:0][SNOOP_NODES-1:0][ENTRY_W-1:0] shadow_entry_q;
  snoop_e [NUM_HOSTS-1:0][SNOOP_NODES-1:0] shadow_kind_q;
  logic [NUM_HOSTS-1:0][SNOOP_NODES-1:0][KEY_W-1:0] shadow_key_q;
  logic [NUM_HOSTS-1:0][SNOOP_COUNT_W-1:0] shadow_count_q;

  logic move_any;
  logic [KEY_W-1:0] move_key;
  logic move_shadow_empty;

  assign move_any = move1_valid_q || move1_snoop_q;
  assign move_shadow_empty = shadow_count_q[move1_host_q] == '0;
  assign move_key = move1_snoop_q ? shadow_key_q[move1_host_q][0] : entry_key_q[move1_entry_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q <= '0;
      last_key_q <= '0;
      shadow_count_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        if (host_pushed[h]) stamp_q[h] <= stamp_q[h] + 1'b1;
      end
      for (int unsigned port = 0; port < COMPLETE_PORTS; port++) begin
        if (complete_ready_push_i[port]) begin
          entry_key_q[complete_ready_entry_i[port]] <= {stamp_q[complete_ready_host_i[port]], 1'b0};
        end
      end
      if (move_any) last_key_q[move1_host_q] <= move_key;

      for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
        logic [SNOOP_COUNT_W-1:0] count;
        count = shadow_count_q[h];
        if (move1_snoop_q && move1_host_q == HOST_ID_W'(h) && count != '0) begin
          for (int unsigned node = 0; node + 1 < SNOOP_NODES; node++) begin
            shadow_entry_q[h][node] <= shadow_entry_q[h][node+1];
            shadow_kind_q[h][node]  <= shadow_kind_q[h][node+1];
            shadow_key_q[h][node]   <= shadow_key_q[h][node+1];
          end
          count = count - 1'b1;
        end
        if (sequencer_ready_snoop_i[h].valid && count < SNOOP_COUNT_W'(SNOOP_NODES)) begin
          shadow_entry_q[h][count] <= ENTRY_W'(sequencer_ready_snoop_i[h].entry);
          shadow_kind_q[h][count]  <= sequencer_ready_snoop_i[h].kind;
          shadow_key_q[h][count]   <= {stamp_q[h], 1'b1};
          count = count + 1'b1;
        end
        shadow_count_q[h] <= count;
      end
    end
  end

  // pushes
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    a_snoop_push_room :
    assert property (sequencer_ready_snoop_i[h].valid |-> ready_sequencer_snoop_room_o[h]);
    a_snoop_push_kind :
    assert property (sequencer_ready_snoop_i[h].valid |->
        sequencer_ready_snoop_i[h].kind inside {SNOOP_INV, SNOOP_DATA});
    a_snoop_push_entry :
    assert property (sequencer_ready_snoop_i[h].valid |->
        sequencer_ready_snoop_i[h].entry < TRACKER_ID_W'(TRACKERS));
    // a snoop node is never lost or duplicated, the queue pops it a cycle before m1
    a_snoop_nodes_kept :
    assert property (SNOOP_COUNT_W'(snoop_count[h] + SNOOP_COUNT_W'(move1_snoop_q &&
        move1_host_q == HOST_ID_W'(h))) == shadow_count_q[h]);
  end

  // The pick takes the first candidate in turn, starting at the host after the one picked last.
  logic [NUM_HOSTS-1:0] pick_expected;

  always_comb begin
    int unsigned turn;
    turn = 0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (pick_turn_q[h]) turn = h;
    end
    pick_expected = '0;
    for (int k = NUM_HOSTS - 1; k >= 0; k--) begin
      if (pick_candidates[(turn+unsigned'(k))%NUM_HOSTS]) begin
        pick_expected = '0;
        pick_expected[(turn+unsigned'(k))%NUM_HOSTS] = 1'b1;
      end
    end
  end

  a_pick_turn_onehot :
  assert property ($onehot(pick_turn_q));
  a_pick_in_turn :
  assert property (pick_grant == pick_expected);

  // moves
  a_one_move :
  assert property (!(move1_valid_q && move1_snoop_q));
  a_snoop_frees_nothing :
  assert property (move1_snoop_q |-> !move_entries_free_o);
  a_snoop_move_queued :
  assert property (move1_snoop_q |-> !move_shadow_empty);
  a_snoop_move_head :
  assert property (move1_snoop_q |->
      move1_entry_q == shadow_entry_q[move1_host_q][0] &&
      move1_kind_q == shadow_kind_q[move1_host_q][0]);
  a_order_per_host :
  assert property (move_any |-> move_key >= last_key_q[move1_host_q]);

  // the registered message
  a_snoop_message :
  assert property (move1_snoop_q |=> tracker_response_o.valid &&
      tracker_response_o.opcode == (($past(
      move1_kind_q
  ) == SNOOP_DATA) ? RSP_SNP_DATA : RSP_SNP_INV) &&
      tracker_response_o.snoop_entry == TRACKER_ID_W'($past(
      move1_entry_q
  )) && tracker_response_o.line == $past(
      entries_move_line_i
  ));
  a_response_message :
  assert property (move1_valid_q |=> tracker_response_o.valid &&
      !(tracker_response_o.opcode inside {RSP_SNP_INV, RSP_SNP_DATA}) &&
      tracker_response_o.line == '0);
  a_message_from_move :
  assert property (tracker_response_o.valid |-> $past(move_any));

  // The first group holds the hosts with a snoop listed and those whose tags-short flag arrived
  // in the cycle before. The run counts the picks in a row that passed over a host outside the
  // group, one that could be picked, without a pause.
  logic [NUM_HOSTS-1:0] tags_short_seen_q;
  logic [NUM_HOSTS-1:0] group;
  logic [NUM_HOSTS-1:0] outside_waiting;
  logic [3:0] passed_over_q;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_group
    assign group[h] = tags_short_seen_q[h] || (snoop_count[h] != '0);
  end

  assign outside_waiting = pick_request & ~group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_short_seen_q <= '0;
      passed_over_q <= '0;
    end else begin
      tags_short_seen_q <= ingress_tracker_tags_short_i;
      if ((outside_waiting != '0) && ((pick_grant & outside_waiting) == '0) && !group_pause_q) begin
        passed_over_q <= passed_over_q + 1'b1;
      end else begin
        passed_over_q <= '0;
      end
    end
  end

  a_group_first :
  assert property (!group_pause_q && ((pick_request & group) != '0) |->
      (pick_grant & ~group) == '0);
  a_pause_bound :
  assert property (passed_over_q <= 4'(GROUP_RUN_LIMIT));
  a_pause_after_run :
  assert property (group_pause_q |-> passed_over_q == 4'(GROUP_RUN_LIMIT));

  // the age of a list is the age of its head entry
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_head_stamp
    a_head_stamp :
    assert property (listed_q[h] |-> head_stamp_q[h] == entry_stamp[head_q[h]]);
  end

endmodule

bind edg_tracker_ready edg_tracker_ready_sva #(
    .NUM_HOSTS  (NUM_HOSTS),
    .TRACKERS   (TRACKERS),
    .SNOOP_NODES(SNOOP_NODES),
    .STAMP_W    (STAMP_W)
) u_tracker_ready_sva (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .complete_ready_push_i       (complete_ready_push_i),
    .complete_ready_entry_i      (complete_ready_entry_i),
    .complete_ready_host_i       (complete_ready_host_i),
    .sequencer_ready_snoop_i     (sequencer_ready_snoop_i),
    .ready_sequencer_snoop_room_o(ready_sequencer_snoop_room_o),
    .snoop_count                 (snoop_count),
    .pick_candidates             (pick_candidates),
    .pick_grant                  (pick_grant),
    .pick_turn_q                 (pick_turn_q),
    .listed_q                    (listed_q),
    .head_q                      (head_q),
    .head_stamp_q                (head_stamp_q),
    .entry_stamp                 (stamp_q),
    .move1_valid_q               (move1_valid_q),
    .move1_snoop_q               (move1_snoop_q),
    .move1_entry_q               (move1_entry_q),
    .move1_host_q                (move1_host_q),
    .move1_kind_q                (move1_kind_q),
    .move_entries_free_o         (move_entries_free_o),
    .entries_move_line_i         (entries_move_line_i),
    .tracker_response_o          (tracker_response_o),
    .ingress_tracker_tags_short_i(ingress_tracker_tags_short_i),
    .pick_request                (pick_request),
    .group_pause_q               (group_pause_q)
);
