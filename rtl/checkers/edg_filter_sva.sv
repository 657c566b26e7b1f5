module edg_filter_sva
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS   = 8,
    parameter  int unsigned FILTER_WAYS = 8,
    parameter  int unsigned WORD_W      = 8,
    parameter  int unsigned WAY_TAG_W   = 24,
    parameter  int unsigned SET_W       = 1,
    parameter  int unsigned FILTER_SETS = 2,
    localparam int unsigned SLOT_COUNT  = NUM_HOSTS * VICTIM_SLOTS,
    localparam int unsigned SLOT_W      = (SLOT_COUNT > 1) ? $clog2(SLOT_COUNT) : 1,
    localparam int unsigned WAY_W       = (FILTER_WAYS > 1) ? $clog2(FILTER_WAYS) : 1,
    localparam int unsigned WAY_BITS    = WAY_TAG_W + NUM_HOSTS + 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             clearing_q,
    input logic                             commit_f1,
    input logic                             eviction_f1,
    input logic                             step_f1,
    input logic                             reads_slot_f1,
    input logic                             reserve_ok_f1,
    input logic          [TRACKER_ID_W-1:0] entry_f1,
    input logic          [   HOST_ID_W-1:0] host_f1,
    input logic          [ POOL_LINE_W-1:0] line_f1,
    input victim_offer_t                    offer,
    input logic                             walk_step,
    input logic                             step_valid_f2,
    input logic                             step_f2_q,
    input logic          [       SET_W-1:0] walk_set,
    input logic                             walk_last_set,
    input logic                             commit_f2,
    input logic          [  SLOT_COUNT-1:0] hit_f2,
    input logic          [WAY_TAG_W+SET_W-1:0] line_f2,
    input logic                             insert_f2,
    input logic          [      WORD_W-1:0] word_f2,
    input logic                             way_found_f2,
    input logic                             slot_found_f2,
    input logic                             victim_f2,
    input logic                             slot_valid_f2,
    input logic                             write_f3_q,
    input logic          [      WORD_W-1:0] word_f3_q,
    input filter_plan_t                     plan,
    input logic          [2*SLOT_COUNT-1:0] slot_state_bits,
    input logic          [        SLOT_W:0] victim_count,
    input logic          [      SLOT_W-1:0] order       [SLOT_COUNT],
    input logic          [      SLOT_W-1:0] order_head,
    input logic                             insert_f3,
    input logic          [      SLOT_W-1:0] insert_slot_f3,
    input logic                             evict_f3,
    input logic          [      SLOT_W-1:0] evict_slot_f3,
    input logic                             release_f3,
    input logic          [      SLOT_W-1:0] release_slot_f3,
    input logic          [  SLOT_COUNT-1:0] completed,
    input complete_t                        evicted,
    input logic          [       SET_W-1:0] set_f3_q,
    input logic [WAY_TAG_W+SET_W-1:0] slot_line   [SLOT_COUNT],
    input logic [      NUM_HOSTS-1:0] slot_holders[SLOT_COUNT],
    input logic [     SLOT_COUNT-1:0] slot_owned
);

  // slot states of the victim buffer
  localparam logic [1:0] RESERVED = 2'd1;
  localparam logic [1:0] VICTIM = 2'd2;

  default clocking cb @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  // the checker samples the asynchronous reset to disable its properties
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  logic                    lookup_f1;
  logic                    way_broken;
  logic                    set_empty_f2;
  int                      victims;
  logic [             1:0] slot_state    [SLOT_COUNT];
  logic [TRACKER_ID_W-1:0] entry_f2_q;
  logic [TRACKER_ID_W-1:0] entry_f3_q;
  logic                    lookup_f2_q;
  logic                    lookup_f3_q;
  logic                    eviction_f2_q;
  logic                    commit_f2_q;
  logic                    commit_f3_q;
  logic [   HOST_ID_W-1:0] host_f2_q;
  logic [   HOST_ID_W-1:0] host_f3_q;
  logic                    way_twice;
  logic                    victim_shared_owner;
  logic                    victim_twice;
  logic                    written_q;
  logic [       SET_W-1:0] written_set_q;
  logic [      WORD_W-1:0] written_word_q;
  logic                    way_and_victim;
  logic                    hit_stale;
  logic                    order_broken;

  assign lookup_f1 = commit_f1 || eviction_f1;

  // every way written holds one owner or clean sharers, and a free way is not owned
  always_comb begin
    way_broken = 1'b0;
    for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
      logic [NUM_HOSTS-1:0] holders;
      logic                 owned;
      owned   = word_f3_q[WAY_W+w*WAY_BITS];
      holders = word_f3_q[WAY_W+w*WAY_BITS+1+:NUM_HOSTS];
      if (owned && !$onehot(holders)) way_broken = 1'b1;
    end
  end

  // a written set holds a line in one way at most
  always_comb begin
    way_twice = 1'b0;
    for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
      for (int unsigned x = w + 1; x < FILTER_WAYS; x++) begin
        if (word_f3_q[WAY_W+w*WAY_BITS+1+:NUM_HOSTS] != '0 &&
            word_f3_q[WAY_W+x*WAY_BITS+1+:NUM_HOSTS] != '0 &&
            word_f3_q[WAY_W+w*WAY_BITS+1+NUM_HOSTS+:WAY_TAG_W] ==
            word_f3_q[WAY_W+x*WAY_BITS+1+NUM_HOSTS+:WAY_TAG_W]) begin
          way_twice = 1'b1;
        end
      end
    end
  end

  // victims have one owner at most and each line once
  always_comb begin
    victim_shared_owner = 1'b0;
    victim_twice        = 1'b0;
    for (int unsigned s = 0; s < SLOT_COUNT; s++) begin
      if (slot_state[s] == VICTIM && slot_owned[s] && !$onehot(slot_holders[s])) begin
        victim_shared_owner = 1'b1;
      end
      for (int unsigned x = s + 1; x < SLOT_COUNT; x++) begin
        if (slot_state[s] == VICTIM && slot_state[x] == VICTIM && slot_line[s] == slot_line[x]) begin
          victim_twice = 1'b1;
        end
      end
    end
  end

  // The set written in the previous cycle is what the RAM now holds for it, and the buffer has
  // taken that write's victim, so neither may hold the other's line.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) written_q <= 1'b0;
    else written_q <= write_f3_q;
  end

  always_ff @(posedge clk) begin
    written_set_q  <= set_f3_q;
    written_word_q <= word_f3_q;
  end

  always_comb begin
    way_and_victim = 1'b0;
    for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
      for (int unsigned s = 0; s < SLOT_COUNT; s++) begin
        if (written_word_q[WAY_W+w*WAY_BITS+1+:NUM_HOSTS] != '0 && slot_state[s] == VICTIM &&
            slot_line[s] == {written_word_q[WAY_W+w*WAY_BITS+1+NUM_HOSTS+:WAY_TAG_W],
                             written_set_q}) begin
          way_and_victim = 1'b1;
        end
      end
    end
  end

  // a commit in F2 holds a hit for exactly the victims of its line
  always_comb begin
    hit_stale = 1'b0;
    for (int unsigned s = 0; s < SLOT_COUNT; s++) begin
      if (hit_f2[s] != (slot_state[s] == VICTIM && slot_line[s] == line_f2)) hit_stale = 1'b1;
    end
  end

  // the victim order lists victims, each once
  always_comb begin
    order_broken = 1'b0;
    for (int unsigned k = 0; k < SLOT_COUNT; k++) begin
      if (k < int'(victim_count)) begin
        if (slot_state[order[SLOT_W'(order_head+k)]] != VICTIM) order_broken = 1'b1;
        for (int unsigned j = k + 1; j < SLOT_COUNT; j++) begin
          if (j < int'(victim_count) &&
              order[SLOT_W'(order_head+k)] == order[SLOT_W'(order_head+j)]) begin
            order_broken = 1'b1;
          end
        end
      end
    end
  end

  // set word as F2 sees it, after forwarding
  always_comb begin
    set_empty_f2 = 1'b1;
    for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
      if (word_f2[WAY_W+w*WAY_BITS+1+:NUM_HOSTS] != '0) set_empty_f2 = 1'b0;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SLOT_COUNT; s++) slot_state[s] = slot_state_bits[2*s+:2];
  end

  always_comb begin
    victims = 0;
    for (int unsigned s = 0; s < SLOT_COUNT; s++) begin
      if (slot_state[s] == VICTIM) victims++;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_f2_q <= 1'b0;
      lookup_f3_q <= 1'b0;
      commit_f2_q <= 1'b0;
      commit_f3_q <= 1'b0;
      eviction_f2_q <= 1'b0;
      entry_f2_q <= '0;
      entry_f3_q <= '0;
      host_f2_q <= '0;
      host_f3_q <= '0;
    end else begin
      lookup_f2_q <= lookup_f1;
      lookup_f3_q <= lookup_f2_q;
      commit_f2_q <= commit_f1;
      eviction_f2_q <= eviction_f1;
      commit_f3_q <= commit_f2_q;
      entry_f2_q <= entry_f1;
      entry_f3_q <= entry_f2_q;
      host_f2_q <= host_f1;
      host_f3_q <= host_f2_q;
    end
  end

  // lookups
  a_no_lookup_in_clear :
  assert property (clearing_q |-> !lookup_f1 && !step_f1);
  a_one_lookup_in_f1 :
  assert property (!(step_f1 && lookup_f1));

  // the step request takes these two flags in place of the lookup register and the set
  a_step_flag_f2 :
  assert property (step_f2_q == step_valid_f2);
  a_last_set_flag :
  assert property (walk_last_set == (walk_set == SET_W'(FILTER_SETS - 1)));
  a_plan_per_lookup :
  assert property (plan.valid == lookup_f3_q);
  a_plan_entry :
  assert property (plan.valid |-> plan.entry == entry_f3_q);
  a_owner_snooped :
  assert property (plan.valid && plan.owner_valid |-> plan.snoop[plan.owner] != SNOOP_NONE);
  a_requester_not_snooped :
  assert property (plan.valid && commit_f3_q |-> plan.snoop[host_f3_q] == SNOOP_NONE);
  a_way_written :
  assert property (write_f3_q |-> !way_broken);
  a_way_written_once :
  assert property (write_f3_q |-> !way_twice);
  a_victim_one_owner :
  assert property (!victim_shared_owner);
  a_victim_once :
  assert property (!victim_twice);
  a_way_not_victim :
  assert property (written_q |-> !way_and_victim);
  a_line_in_one_place :
  assert property (commit_f2 |-> !(way_found_f2 && slot_found_f2));
  a_eviction_finds_victim :
  assert property (eviction_f2_q |-> slot_found_f2);

  // an empty set's pointer reads as 0, so its first line leaves it at way 1
  a_empty_set_pointer :
  assert property (insert_f2 && set_empty_f2 |=>
                   word_f3_q[WAY_W-1:0] == WAY_W'((FILTER_WAYS > 1) ? 1 : 0));

  // walk steps
  a_step_not_twice :
  assert property (walk_step |=> !walk_step);
  a_step_alone_in_f1 :
  assert property (walk_step |=> !lookup_f1);

  // victim slots
  a_reader_has_slot :
  assert property (reads_slot_f1 |-> reserve_ok_f1);
  a_victim_has_slot :
  assert property (victim_f2 |-> slot_valid_f2);
  // a victim leaves the order at its eviction's F1 and its slot at F3
  a_victim_count :
  assert property (int'(victim_count) + int'(eviction_f2_q) + int'(evict_f3) == victims);
  a_eviction_has_victim :
  assert property (eviction_f1 |-> victim_count != '0 && offer.valid);
  a_eviction_of_offer :
  assert property (eviction_f1 |-> line_f1 == offer.line);
  a_insert_reserved :
  assert property (insert_f3 |-> slot_state[insert_slot_f3] == RESERVED);
  a_evict_victim :
  assert property (evict_f3 |-> slot_state[evict_slot_f3] == VICTIM);
  a_release_reserved :
  assert property (release_f3 |-> slot_state[release_slot_f3] == RESERVED);
  a_completion_names_one :
  assert property (evicted.valid |-> $onehot(completed));
  a_slot_count :
  assert property (int'(victim_count) <= SLOT_COUNT);
  a_hit_is_victims :
  assert property (commit_f2 |-> !hit_stale);
  a_victim_order :
  assert property (!order_broken);

  c_walk_step :
  cover property (step_valid_f2);
  c_buffer_full :
  cover property (int'(victim_count) == SLOT_COUNT);
  c_insert_empty_set :
  cover property (insert_f2 && set_empty_f2);

endmodule

bind edg_filter edg_filter_sva #(
    .NUM_HOSTS  (NUM_HOSTS),
    .FILTER_WAYS(FILTER_WAYS),
    .WORD_W     ($bits(word_f3_q)),
    .WAY_TAG_W  (WAY_TAG_W),
    .SET_W      (SET_W),
    .FILTER_SETS(FILTER_SETS)
) u_filter_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .clearing_q     (clearing_q),
    .commit_f1      (commit_f1),
    .eviction_f1    (eviction_f1),
    .step_f1        (step_f1),
    .reads_slot_f1  (adds_f1),
    .reserve_ok_f1  (reserve_ok_f1),
    .entry_f1       (arbiter_filter_grant_i.entry),
    .host_f1        (lookup_f1.host),
    .line_f1        (arbiter_filter_grant_i.header.line),
    .offer          (filter_arbiter_evict_o),
    .walk_step      (walk_step),
    .step_valid_f2  (lookup_f2_q.valid && lookup_f2_q.kind == OP_KIND_STEP),
    .step_f2_q      (step_f2_q),
    .walk_set       (walk_set),
    .walk_last_set  (walk_last_set),
    .commit_f2      (lookup_f2_q.valid && lookup_f2_q.kind == OP_KIND_COMMIT),
    .hit_f2         (hit_f2_q),
    .line_f2        (lookup_f2_q.line),
    .insert_f2      (lookup_f2_q.valid && lookup_f2_q.kind == OP_KIND_COMMIT && delta_f2 > 0),
    .word_f2        (word_f2),
    .way_found_f2   (way_found_f2),
    .slot_found_f2  (slot_found_f2),
    .victim_f2      (victim_f2),
    .slot_valid_f2  (lookup_f2_q.slot_valid),
    .write_f3_q     (write_f3_q),
    .word_f3_q      (word_f3_q),
    .plan           (filter_tracker_plan_o),
    .slot_state_bits((2 * SLOT_COUNT)'(u_victims.state_q)),
    .victim_count   (u_victims.victim_count_q),
    .order          (u_victims.order_q),
    .order_head     (u_victims.order_head_q),
    .insert_f3      (insert_f3_q),
    .insert_slot_f3 (slot_f3_q),
    .evict_f3       (evict_f3_q),
    .evict_slot_f3  (slot_f3_q),
    .release_f3     (release_f3_q),
    .release_slot_f3(release_slot_f3_q),
    .completed      (u_victims.completed),
    .evicted        (tracker_filter_evicted_i),
    .set_f3_q       (set_f3_q),
    .slot_line      (u_victims.slot_line_q),
    .slot_holders   (slot_holders),
    .slot_owned     (slot_owned)
);
