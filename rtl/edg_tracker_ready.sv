module edg_tracker_ready
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS = 8,
    parameter  int unsigned TRACKERS  = 192,
    localparam int unsigned ENTRY_W   = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // entries completed: r side, b side, and commits without a command of their own
    input logic [COMPLETE_PORTS-1:0]                complete_ready_push_i,
    input logic [COMPLETE_PORTS-1:0][  ENTRY_W-1:0] complete_ready_entry_i,
    input logic [COMPLETE_PORTS-1:0][HOST_ID_W-1:0] complete_ready_host_i,

    // snoops made ready by commits, one per host
    input  snoop_t [NUM_HOSTS-1:0] sequencer_ready_snoop_i,
    output logic   [NUM_HOSTS-1:0] ready_sequencer_snoop_room_o,

    // read-data buffer read port
    output logic                 ready_buffer_read_o,
    output logic   [ENTRY_W-1:0] ready_buffer_address_o,
    input  rdata_t               buffer_ready_data_i,

    // entry fields and status of the moved entry
    output logic    [    ENTRY_W-1:0] move_entries_index_o,
    input  logic    [      TAG_W-1:0] entries_move_tag_i,
    input  opcode_e                   entries_move_opcode_i,
    input  logic    [HOST_LINE_W-1:0] entries_move_line_i,
    input  error_e                    complete_move_error_i,

    // entry release
    output logic                 move_entries_free_o,
    output logic [  ENTRY_W-1:0] move_entries_free_entry_o,
    output logic [HOST_ID_W-1:0] move_entries_free_host_o,

    // staging queues
    output response_t                 tracker_response_o,
    output logic      [HOST_ID_W-1:0] tracker_response_host_o,
    input  logic      [NUM_HOSTS-1:0] response_tracker_credit_i,

    // snoops listed or moving, per host
    output logic [NUM_HOSTS-1:0] ready_snoop_held_o,

    // hosts near their outstanding limit
    input logic [NUM_HOSTS-1:0] ingress_tracker_tags_short_i
);

  localparam int unsigned STAGING_CREDIT_W = $clog2(STAGING_DEPTH + 1);
  localparam int unsigned SNOOP_NODES = 4;
  localparam int unsigned ORDER_W = $clog2(TRACKERS + 1);
  localparam int unsigned PUSH_COUNT_W = $clog2(COMPLETE_PORTS + 1);
  localparam int unsigned SNOOP_COUNT_W = $clog2(SNOOP_NODES + 1);
  localparam int unsigned STAMP_W = 8;
  localparam int unsigned GROUP_RUN = 8;
  localparam int unsigned GROUP_RUN_W = $clog2(GROUP_RUN + 1);

  // A snoop waits in its host's snoop queue with the count of responses that
  // had joined the host's list before it. It moves once that many responses
  // have left the list, ahead of every later one.
  typedef struct packed {
    logic [ORDER_W-1:0]      mark;
    logic [TRACKER_ID_W-1:0] entry;
    snoop_e                  kind;
    snoop_answer_t           answer;
  } snoop_node_t;

  // Lists linked through the entries. The second entry of each list is held
  // in its own register, so a pop loads the head without reading the links
  // behind the host pick.
  logic        [  ENTRY_W-1:0]                       next_q           [TRACKERS];
  logic        [NUM_HOSTS-1:0][         ENTRY_W-1:0] head_q;
  logic        [NUM_HOSTS-1:0][         ENTRY_W-1:0] second_q;
  logic        [NUM_HOSTS-1:0][         ENTRY_W-1:0] tail_q;
  logic        [NUM_HOSTS-1:0]                       listed_q;
  logic        [NUM_HOSTS-1:0]                       deep_q;

  // response order counts
  logic        [NUM_HOSTS-1:0][         ORDER_W-1:0] pushed_q;
  logic        [NUM_HOSTS-1:0][         ORDER_W-1:0] popped_q;

  // snoop queues
  logic        [NUM_HOSTS-1:0][   SNOOP_COUNT_W-1:0] snoop_count;
  logic        [NUM_HOSTS-1:0]                       snoop_listed;
  logic        [NUM_HOSTS-1:0]                       snoop_due;
  logic        [NUM_HOSTS-1:0]                       snoop_pop;
  snoop_node_t [NUM_HOSTS-1:0]                       snoop_head;

  // list head ages, from a stamp taken as each entry joins its list
  logic        [NUM_HOSTS-1:0][         STAMP_W-1:0] head_stamp_q;
  logic        [NUM_HOSTS-1:0][         STAMP_W-1:0] head_age;
  logic        [NUM_HOSTS-1:0]                       oldest_d;
  logic        [NUM_HOSTS-1:0]                       oldest_q;

  // host pick
  logic        [NUM_HOSTS-1:0][STAGING_CREDIT_W-1:0] credit_q;
  logic        [NUM_HOSTS-1:0]                       credit_nonzero_q;
  logic        [NUM_HOSTS-1:0]                       pick_request;
  logic        [NUM_HOSTS-1:0]                       pick_candidates;
  logic        [NUM_HOSTS-1:0]                       pick_grant;
  logic        [NUM_HOSTS-1:0]                       pick_turn_q;
  logic        [NUM_HOSTS-1:0]                       pick_turn_from;
  logic        [NUM_HOSTS-1:0][       NUM_HOSTS-1:0] pick_ahead;
  logic        [NUM_HOSTS-1:0]                       pick_turn_next;
  logic                                              pick_any;
  logic                                              pick_snoop;
  logic                                              pick_valid;
  logic        [  ENTRY_W-1:0]                       pick_entry;
  logic        [HOST_ID_W-1:0]                       pick_host;
  snoop_node_t                                       pick_node;

  logic        [NUM_HOSTS-1:0]                       pick_oldest;

  // first group
  logic [NUM_HOSTS-1:0] tags_short_q;
  logic [NUM_HOSTS-1:0] first_group;
  logic [NUM_HOSTS-1:0] group_request;
  logic [NUM_HOSTS-1:0] group_oldest;
  logic group_pick;
  logic outside_waiting;
  logic [GROUP_RUN_W-1:0] group_run_q;
  logic group_pause_q;

  // A credit pulse is usable in the cycle it arrives, which shortens the
  // staging loop by one cycle.
  assign pick_request = (listed_q | snoop_listed) & (credit_nonzero_q | response_tracker_credit_i);

  // The hosts with the oldest list head, and those with a snoop listed, are picked first. With
  // round robin alone, a host that takes a quarter of a busy channel waited behind hosts with
  // one response each, and its port idled while its responses held their tags in the lists.
  assign pick_oldest = pick_request & (oldest_q | snoop_listed);
  assign pick_any = pick_request != '0;

  // Hosts short of tags form a first group with the hosts that have a snoop listed, and the pick
  // stays within it while it has a candidate. Such a host loses rate for every cycle that its
  // responses wait here, whereas the arbiter sets the rates of the others.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tags_short_q <= '0;
    else tags_short_q <= ingress_tracker_tags_short_i;
  end

  assign first_group = tags_short_q | snoop_listed;
  assign group_request = pick_request & first_group;
  assign group_oldest = group_request & (oldest_q | snoop_listed);
  assign group_pick = !group_pause_q && (group_request != '0);
  assign pick_candidates = group_pick ? ((group_oldest != '0) ? group_oldest : group_request) :
      ((pick_oldest != '0) ? pick_oldest : pick_request);

  // After GROUP_RUN picks in a row from the group while a host outside it could be picked, the
  // next pick is made among all hosts. This bounds the wait of the hosts outside the group.
  assign outside_waiting = (pick_request & ~first_group) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_run_q   <= '0;
      group_pause_q <= 1'b0;
    end else if (group_pick && outside_waiting) begin
      group_run_q   <= group_run_q + 1'b1;
      group_pause_q <= (group_run_q == GROUP_RUN_W'(GROUP_RUN - 1));
    end else begin
      group_run_q   <= '0;
      group_pause_q <= 1'b0;
    end
  end

  // Round robin from the host after the one picked last. The hosts ahead of each host in turn
  // follow from the turn register alone, so a grant is one test of the candidates against them
  // and takes no carry chain behind the requests.
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      pick_turn_from[h] = 1'b0;
      for (int unsigned g = 0; g <= h; g++) pick_turn_from[h] = pick_turn_from[h] | pick_turn_q[g];
    end
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      for (int unsigned g = 0; g < NUM_HOSTS; g++) begin
        if (g < h) pick_ahead[h][g] = pick_turn_from[g] || !pick_turn_from[h];
        else if (g > h) pick_ahead[h][g] = pick_turn_from[g] && !pick_turn_from[h];
        else pick_ahead[h][g] = 1'b0;
      end
      pick_grant[h] = pick_candidates[h] && ((pick_candidates & pick_ahead[h]) == '0);
      pick_turn_next[(h+1)%NUM_HOSTS] = pick_grant[h];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pick_turn_q <= NUM_HOSTS'(1);
    else if (pick_any) pick_turn_q <= pick_turn_next;
  end

  assign snoop_pop  = pick_grant & snoop_due;
  assign pick_snoop = |snoop_pop;
  assign pick_valid = pick_any && !pick_snoop;

  always_comb begin
    pick_entry = '0;
    pick_host  = '0;
    pick_node  = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (pick_grant[h]) begin
        pick_entry = pick_entry | head_q[h];
        pick_host  = pick_host | HOST_ID_W'(h);
        pick_node  = pick_node | snoop_head[h];
      end
    end
  end

  // credits
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_credit
    logic [STAGING_CREDIT_W-1:0] credit_d;

    assign credit_d = credit_q[h] + STAGING_CREDIT_W'(response_tracker_credit_i[h]) -
        STAGING_CREDIT_W'(pick_grant[h]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[h] <= STAGING_CREDIT_W'(STAGING_DEPTH);
        credit_nonzero_q[h] <= 1'b1;
      end else if (pick_grant[h] || response_tracker_credit_i[h]) begin
        credit_q[h] <= credit_d;
        credit_nonzero_q[h] <= (credit_d != '0);
      end
    end
  end

  // list update: pop the picked head, then append the entries of this cycle
  logic [NUM_HOSTS-1:0][COMPLETE_PORTS-1:0] host_push;
  logic [NUM_HOSTS-1:0] host_pop;
  logic [NUM_HOSTS-1:0] host_keeps;
  logic [COMPLETE_PORTS-1:0] link_write;
  logic [COMPLETE_PORTS-1:0][ENTRY_W-1:0] link_address;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_list
    localparam int unsigned HOST = h;

    logic [PUSH_COUNT_W-1:0] appended;
    logic appended_any;
    logic appended_two;
    logic [ORDER_W-1:0] pushed_next;
    logic [ENTRY_W-1:0] first_entry;
    logic [ENTRY_W-1:0] next_entry;
    logic [ENTRY_W-1:0] last_entry;
    logic [ENTRY_W-1:0] third_entry;
    logic third_valid;
    logic [ENTRY_W-1:0] kept_first;
    logic kept_first_valid;
    logic [ENTRY_W-1:0] kept_second;
    logic kept_second_valid;

    for (genvar port = 0; port < COMPLETE_PORTS; port++) begin : g_port
      assign host_push[h][port] = complete_ready_push_i[port] &&
          (complete_ready_host_i[port] == HOST_ID_W'(HOST));
    end

    assign host_pop[h] = pick_grant[h] && !snoop_due[h];

    // First, second and last entry appended, in port order. The list update reads flags for one
    // and for two appends rather than their count, which keeps an adder off the push path.
    always_comb begin
      appended = '0;
      appended_any = 1'b0;
      appended_two = 1'b0;
      first_entry = '0;
      next_entry = '0;
      last_entry = '0;
      for (int unsigned port = 0; port < COMPLETE_PORTS; port++) begin
        if (host_push[h][port]) begin
          if (!appended_any) first_entry = complete_ready_entry_i[port];
          if (appended_any && !appended_two) next_entry = complete_ready_entry_i[port];
          last_entry   = complete_ready_entry_i[port];
          appended_two = appended_any;
          appended_any = 1'b1;
        end
        appended = appended + PUSH_COUNT_W'(host_push[h][port]);
      end
    end

    // The appends of a cycle are counted late, so they are added to the low bits of the push
    // count alone. Their carry selects between the high bits and a register that holds them plus
    // one, which an adder behind the count would otherwise ripple through.
    if (ORDER_W > PUSH_COUNT_W) begin : g_pushed_split
      localparam int unsigned HIGH_W = ORDER_W - PUSH_COUNT_W;
      logic [PUSH_COUNT_W:0] low_sum;
      logic [HIGH_W-1:0] high_plus_q;

      assign low_sum = {1'b0, pushed_q[h][PUSH_COUNT_W-1:0]} + (PUSH_COUNT_W + 1)'(appended);
      assign pushed_next = {
        low_sum[PUSH_COUNT_W] ? high_plus_q : pushed_q[h][ORDER_W-1:PUSH_COUNT_W],
        low_sum[PUSH_COUNT_W-1:0]
      };

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) high_plus_q <= HIGH_W'(1);
        else if (appended_any && low_sum[PUSH_COUNT_W]) high_plus_q <= high_plus_q + 1'b1;
      end
    end else begin : g_pushed_whole
      assign pushed_next = pushed_q[h] + ORDER_W'(appended);
    end

    // The third entry is read from the second register alone, so this read
    // runs beside the host pick. A link written this cycle behind the tail is
    // never needed here, because the third entry then does not exist.
    assign third_entry = next_q[second_q[h]];
    assign third_valid = deep_q[h] && (second_q[h] != tail_q[h]);

    // first two entries that stay after the pop
    always_comb begin
      if (host_pop[h]) begin
        kept_first = second_q[h];
        kept_first_valid = deep_q[h];
        kept_second = third_entry;
        kept_second_valid = third_valid;
      end else begin
        kept_first = head_q[h];
        kept_first_valid = listed_q[h];
        kept_second = second_q[h];
        kept_second_valid = deep_q[h];
      end
    end

    assign host_keeps[h] = kept_first_valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        listed_q[h] <= 1'b0;
        deep_q[h]   <= 1'b0;
      end else if (appended_any || host_pop[h]) begin
        listed_q[h] <= appended_any || kept_first_valid;
        deep_q[h]   <= kept_second_valid || (kept_first_valid && appended_any) || appended_two;
      end
    end

    always_ff @(posedge clk) begin
      if (appended_any) tail_q[h] <= last_entry;
      if (appended_any || host_pop[h]) begin
        head_q[h] <= kept_first_valid ? kept_first : first_entry;
        if (kept_first_valid) second_q[h] <= kept_second_valid ? kept_second : first_entry;
        else second_q[h] <= next_entry;
      end
    end

    // order counts
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pushed_q[h] <= '0;
        popped_q[h] <= '0;
      end else begin
        if (appended_any) pushed_q[h] <= pushed_next;
        if (host_pop[h]) popped_q[h] <= popped_q[h] + 1'b1;
      end
    end

    // snoop queue, its marks count the responses of this cycle as ahead
    snoop_node_t snoop_push_node;

    assign snoop_push_node.mark   = pushed_next;
    assign snoop_push_node.entry  = sequencer_ready_snoop_i[h].entry;
    assign snoop_push_node.kind   = sequencer_ready_snoop_i[h].kind;
    assign snoop_push_node.answer = sequencer_ready_snoop_i[h].answer;

    edg_fifo #(
        .WIDTH($bits(snoop_node_t)),
        .DEPTH(SNOOP_NODES)
    ) u_snoops (
        .clk        (clk),
        .rst_n      (rst_n),
        .push_i     (sequencer_ready_snoop_i[h].valid),
        .push_data_i(snoop_push_node),
        .pop_i      (snoop_pop[h]),
        .head_o     (snoop_head[h]),
        // verilator lint_off PINCONNECTEMPTY
        // the count tells both
        .empty_o    (),
        .full_o     (),
        // verilator lint_on PINCONNECTEMPTY
        .count_o    (snoop_count[h])
    );

    assign snoop_listed[h] = (snoop_count[h] != '0);
    assign snoop_due[h] = snoop_listed[h] && (snoop_head[h].mark == popped_q[h]);
    assign ready_sequencer_snoop_room_o[h] = (snoop_count[h] != SNOOP_COUNT_W'(SNOOP_NODES));
  end

  // One link per pushed entry: behind the nearest earlier push of its host in
  // this cycle, else behind its list tail when the list keeps an entry.
  logic [COMPLETE_PORTS-1:0] behind_push;

  always_comb begin
    for (int unsigned port = 0; port < COMPLETE_PORTS; port++) begin
      behind_push[port]  = 1'b0;
      link_address[port] = '0;
      link_write[port]   = 1'b0;
      for (int unsigned earlier = 0; earlier < port; earlier++) begin
        if (complete_ready_push_i[earlier] &&
            complete_ready_host_i[earlier] == complete_ready_host_i[port]) begin
          behind_push[port]  = 1'b1;
          link_address[port] = complete_ready_entry_i[earlier];
        end
      end
      if (complete_ready_push_i[port]) begin
        if (behind_push[port]) begin
          link_write[port] = 1'b1;
        end else begin
          for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
            if (host_push[h][port] && host_keeps[h]) begin
              link_write[port]   = 1'b1;
              link_address[port] = tail_q[h];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < COMPLETE_PORTS; port++) begin
      if (link_write[port]) next_q[link_address[port]] <= complete_ready_entry_i[port];
    end
  end

  // list head ages
  logic [STAMP_W-1:0] time_q;
  logic [STAMP_W-1:0] stamp_q[TRACKERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_q <= '0;
    else time_q <= time_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < COMPLETE_PORTS; port++) begin
      if (complete_ready_push_i[port]) stamp_q[complete_ready_entry_i[port]] <= time_q;
    end
  end

  // Ages wrap after 2^STAMP_W cycles, which only reorders hosts, so a head that has waited that
  // long still comes first within another 2^STAMP_W cycles.
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_age
    always_ff @(posedge clk) begin
      if (host_pop[h]) head_stamp_q[h] <= deep_q[h] ? stamp_q[second_q[h]] : time_q;
      else if (!listed_q[h]) head_stamp_q[h] <= time_q;
    end

    assign head_age[h] = listed_q[h] ? (time_q - head_stamp_q[h]) : '0;
  end

  // Oldest head, registered. Each host is compared with every other, side by side, because a
  // running maximum over the hosts is a chain of compares and selects.
  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      oldest_d[h] = listed_q[h];
      for (int unsigned g = 0; g < NUM_HOSTS; g++) begin
        if (g != h && head_age[g] > head_age[h]) oldest_d[h] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) oldest_q <= '0;
    else oldest_q <= oldest_d;
  end

  // m1, buffer read and entry fields
  logic move1_valid_q;
  logic move1_snoop_q;
  logic [ENTRY_W-1:0] move1_entry_q;
  logic [HOST_ID_W-1:0] move1_host_q;
  snoop_e move1_kind_q;
  snoop_answer_t move1_answer_q;

  assign ready_buffer_read_o = pick_valid;
  assign ready_buffer_address_o = pick_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move1_valid_q <= 1'b0;
      move1_snoop_q <= 1'b0;
    end else begin
      move1_valid_q <= pick_valid;
      move1_snoop_q <= pick_snoop;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_any) begin
      move1_entry_q <= pick_snoop ? ENTRY_W'(pick_node.entry) : pick_entry;
      move1_host_q  <= pick_host;
    end
    if (pick_snoop) begin
      move1_kind_q   <= pick_node.kind;
      move1_answer_q <= pick_node.answer;
    end
  end

  // a snoop move reads the entry's fields and frees nothing
  assign move_entries_index_o = move1_entry_q;
  assign move_entries_free_o = move1_valid_q;
  assign move_entries_free_entry_o = move1_entry_q;
  assign move_entries_free_host_o = move1_host_q;

  // m2, registered response or snoop
  logic response_valid_q;
  rsp_opcode_e response_opcode_q;
  logic [TAG_W-1:0] response_tag_q;
  error_e response_error_q;
  rdata_t response_data_q;
  logic [HOST_ID_W-1:0] response_host_q;
  logic [HOST_LINE_W-1:0] response_line_q;
  logic [TRACKER_ID_W-1:0] response_snoop_entry_q;
  snoop_answer_t response_answer_q;
  logic move1_reads;

  assign move1_reads = (entries_move_opcode_i == OP_RD) || (entries_move_opcode_i == OP_RDS) ||
      (entries_move_opcode_i == OP_RDO);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) response_valid_q <= 1'b0;
    else response_valid_q <= move1_valid_q || move1_snoop_q;
  end

  always_ff @(posedge clk) begin
    if (move1_valid_q || move1_snoop_q) begin
      response_host_q <= move1_host_q;
      response_tag_q <= entries_move_tag_i;
      response_data_q.data <= buffer_ready_data_i.data;
      response_data_q.poison <= 1'b0;
      response_error_q <= ERR_NONE;
      response_line_q <= '0;
      response_snoop_entry_q <= '0;
      response_answer_q <= '0;
      if (move1_snoop_q) begin
        response_opcode_q <= (move1_kind_q == SNOOP_DATA) ? RSP_SNP_DATA : RSP_SNP_INV;
        response_line_q <= entries_move_line_i;
        response_snoop_entry_q <= TRACKER_ID_W'(move1_entry_q);
        response_answer_q <= move1_answer_q;
      end else if (complete_move_error_i != ERR_NONE) begin
        response_opcode_q <= RSP_ERR;
        response_error_q  <= complete_move_error_i;
      end else if (move1_reads) begin
        response_opcode_q <= RSP_DATA;
        response_data_q.poison <= buffer_ready_data_i.poison;
      end else begin
        response_opcode_q <= RSP_CMP;
      end
    end
  end

  assign tracker_response_o.valid = response_valid_q;
  assign tracker_response_o.opcode = response_opcode_q;
  assign tracker_response_o.tag = response_tag_q;
  assign tracker_response_o.error = response_error_q;
  assign tracker_response_o.poison = response_data_q.poison;
  assign tracker_response_o.data = response_data_q.data;
  assign tracker_response_o.line = response_line_q;
  assign tracker_response_o.snoop_entry = response_snoop_entry_q;
  assign tracker_response_o.answer = response_answer_q;
  assign tracker_response_host_o = response_host_q;

  // A snoop keeps its host from a restart until it has reached staging, because a snoop
  // listed before the fatal cycle would otherwise leave for the restarted host.
  logic response_snoop;

  assign response_snoop = response_valid_q &&
      ((response_opcode_q == RSP_SNP_INV) || (response_opcode_q == RSP_SNP_DATA));

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      ready_snoop_held_o[h] = snoop_listed[h] ||
          (move1_snoop_q && (move1_host_q == HOST_ID_W'(h))) ||
          (response_snoop && (response_host_q == HOST_ID_W'(h)));
    end
  end

endmodule
