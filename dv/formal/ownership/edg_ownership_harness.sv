module edg_ownership_harness
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS    = 2,
    parameter  int unsigned NUM_CHANNELS = 2,
    parameter  int unsigned FILTER_SETS  = 2,
    parameter  int unsigned FILTER_WAYS  = 2,
    parameter  bit          SMALL_LINES  = 1'b0,
    parameter  bit          WATCH        = 1'b1,
    localparam int unsigned CHANNEL_BITS = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 0,
    localparam int unsigned LINE_W       = POOL_LINE_W - CHANNEL_BITS
) (
    input logic clk,

    // registered grant of the arbiter
    input grant_t grant,

    input logic           [NUM_HOSTS-1:0] fatal,
    input walk_start_t                    walk_start,
    input logic                           replay_active,
    input complete_t                      evicted,
    input reverse_write_t                 reverse,

    // the watched line, any value held from reset on
    input logic [LINE_W-1:0] watched_line
);

  localparam int unsigned SET_W = (FILTER_SETS > 1) ? $clog2(FILTER_SETS) : 1;
  localparam int unsigned WAY_W = (FILTER_WAYS > 1) ? $clog2(FILTER_WAYS) : 1;
  localparam int unsigned WAY_TAG_W = LINE_W - SET_W;
  localparam int unsigned WAY_BITS = WAY_TAG_W + NUM_HOSTS + 1;
  localparam int unsigned SLOT_COUNT = NUM_HOSTS * VICTIM_SLOTS;
  localparam logic [1:0] SLOT_VICTIM = 2'd2;
  localparam logic [REQUESTER_ID_W-1:0] EVICTION_REQUESTER = REQUESTER_ID_W'(NUM_HOSTS + 1);

  function automatic logic one_hot(logic [SLOT_COUNT-1:0] bits);
    return bits != '0 && (bits & (bits - 1'b1)) == '0;
  endfunction

  // reset in the first cycle
  logic out_of_reset_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) out_of_reset_q <= 1'b1;

  assign rst_n = out_of_reset_q;

  logic [NUM_HOSTS-1:0][VICTIM_COUNT_W-1:0] slots;
  victim_offer_t                            offer;
  walk_slot_t                               walk;
  filter_plan_t                             plan;
  walk_done_t                               walk_done;

  // verilator lint_off PINCONNECTEMPTY
  edg_filter #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .CHANNEL     (0),
      .TRACKERS    (4),
      .FILTER_SETS (FILTER_SETS),
      .FILTER_WAYS (FILTER_WAYS)
  ) u_filter (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .arbiter_filter_grant_i  (grant),
      .ingress_filter_fatal_i  (fatal),
      .walk_filter_start_i     (walk_start),
      .replay_filter_active_i  (replay_active),
      .tracker_filter_evicted_i(evicted),
      .extent_filter_reverse_i (reverse),
      .filter_arbiter_slots_o  (slots),
      .filter_arbiter_evict_o  (offer),
      .filter_arbiter_walk_o   (walk),
      .filter_tracker_plan_o   (plan),
      .filter_walk_done_o      (walk_done),
      .filter_walk_status_o    (),
      .filter_regs_event_o     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // interface assumptions

  logic step_asked_q;
  logic host_grant;
  logic eviction_grant;

  always_ff @(posedge clk) step_asked_q <= rst_n && walk.step;

  assign host_grant = grant.valid && grant.requester < REQUESTER_ID_W'(NUM_HOSTS);
  assign eviction_grant = grant.valid && grant.requester == EVICTION_REQUESTER;

  always_comb begin
    if (!rst_n) begin
      assume (!grant.valid);
      assume (!evicted.valid);
    end else begin
      // nothing is granted while the sets are cleared after reset
      if (u_filter.clearing_q) assume (!grant.valid);
      // the requester is a host, the log or the eviction requester
      if (grant.valid) assume (grant.requester <= EVICTION_REQUESTER);
      // a host commits requests only, from RD to EVC
      if (host_grant) assume (grant.header.opcode <= OP_EVC);
      // no lookup is granted for the cycle that a walk step has asked for
      if (step_asked_q) assume (!grant.valid);
      // a coherent RDS or RDO is picked only while its host has a slot that no earlier pick took
      if (host_grant && grant.header.coherent && opcode_caches(grant.header.opcode)) begin
        assume (u_filter.reserve_ok_f1);
      end
      // an eviction commits the oldest victim that the buffer offers
      if (eviction_grant) begin
        assume (grant.header.opcode == OP_EVICT);
        assume (offer.valid && grant.header.line == offer.line);
      end
      // a completion names exactly one eviction in flight
      if (evicted.valid) assume (one_hot(u_filter.u_victims.completed));
    end
  end

  // walks started and not yet reported done, by source
  logic                 release_walk_q;
  logic [NUM_HOSTS-1:0] fatal_walk_q;
  logic                 capture_walk_q;
  logic                 replay_walk_q;
  logic [NUM_HOSTS-1:0] fatal_done;

  assign fatal_done = (walk_done.valid && walk_done.reason == WALK_FATAL) ?
      NUM_HOSTS'(1) << walk_done.host : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_walk_q <= 1'b0;
      fatal_walk_q   <= '0;
      capture_walk_q <= 1'b0;
      replay_walk_q  <= 1'b0;
    end else begin
      if (walk_done.valid && walk_done.reason == WALK_RELEASE) release_walk_q <= 1'b0;
      if (walk_done.valid && walk_done.reason == WALK_CAPTURE) capture_walk_q <= 1'b0;
      if (walk_done.valid && walk_done.reason == WALK_REPLAY) replay_walk_q <= 1'b0;
      if (walk_start.coherent_release) release_walk_q <= 1'b1;
      if (walk_start.capture) capture_walk_q <= 1'b1;
      if (walk_start.replay) replay_walk_q <= 1'b1;
      fatal_walk_q <= (fatal_walk_q & ~fatal_done) | walk_start.fatal[NUM_HOSTS-1:0];
    end
  end

  // a source starts a walk only once its last one is done, and hosts beyond the build start none
  always_comb begin
    if (!rst_n) begin
      assume (walk_start == '0);
    end else begin
      assume (!(walk_start.coherent_release && release_walk_q));
      assume (!(walk_start.capture && capture_walk_q));
      assume (!(walk_start.replay && replay_walk_q));
      assume ((walk_start.fatal[NUM_HOSTS-1:0] & fatal_walk_q) == '0);
      assume (walk_start.fatal[MAX_HOSTS-1:NUM_HOSTS] == '0);
    end
  end

  // The searches draw lines from 16 values, four tags per set in each of two extents, which
  // is more lines than a set and the buffer hold together and keeps the search depth cheap.
  localparam logic [POOL_LINE_W-1:0] SMALL_MASK = POOL_LINE_W'(7) |
      (POOL_LINE_W'(1) << (EXTENT_OFFSET_W - CHANNEL_BITS));

  always_comb begin
    if (SMALL_LINES) begin
      assume ((POOL_LINE_W'(watched_line) & ~SMALL_MASK) == '0);
      if (grant.valid) assume ((grant.header.line & ~SMALL_MASK) == '0);
    end
  end

  // the watched line is one value from reset on
  logic [LINE_W-1:0] watched_line_q;

  always_ff @(posedge clk) watched_line_q <= watched_line;

  always_comb begin
    if (rst_n) assume (watched_line == watched_line_q);
  end

  // contents of the set RAM and the victim buffer

  logic [FILTER_SETS-1:0][FILTER_WAYS-1:0][WAY_TAG_W-1:0] way_tag;
  logic [FILTER_SETS-1:0][FILTER_WAYS-1:0][NUM_HOSTS-1:0] way_holders;
  logic [FILTER_SETS-1:0][FILTER_WAYS-1:0]                way_owned;
  logic [ SLOT_COUNT-1:0]                                 slot_victim;
  logic [ SLOT_COUNT-1:0][    LINE_W-1:0]                 slot_line;
  logic [ SLOT_COUNT-1:0][ NUM_HOSTS-1:0]                 slot_holders;
  logic [ SLOT_COUNT-1:0]                                 slot_owned;

  always_comb begin
    for (int unsigned s = 0; s < FILTER_SETS; s++) begin
      for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
        way_owned[s][w]   = u_filter.u_sets.g_flops.storage_q[s][WAY_W+w*WAY_BITS];
        way_holders[s][w] = u_filter.u_sets.g_flops.storage_q[s][WAY_W+w*WAY_BITS+1+:NUM_HOSTS];
        way_tag[s][w] = u_filter.u_sets.g_flops.storage_q[s][WAY_W+w*WAY_BITS+1+NUM_HOSTS+:WAY_TAG_W];
      end
    end
    for (int unsigned v = 0; v < SLOT_COUNT; v++) begin
      slot_victim[v]  = u_filter.u_victims.state_q[v] == SLOT_VICTIM;
      slot_line[v]    = u_filter.u_victims.slot_line_q[v];
      slot_holders[v] = u_filter.u_victims.slot_holders_q[v];
      slot_owned[v]   = u_filter.u_victims.slot_owned_q[v];
    end
  end

  // a set is checked once the clear after reset has passed it
  logic [FILTER_SETS-1:0] set_ready;

  always_comb begin
    for (int unsigned s = 0; s < FILTER_SETS; s++) begin
      set_ready[s] = !u_filter.clearing_q || (s < int'(u_filter.clear_set_q));
    end
  end

  // every owned line has one holder, and a line is in one place at most
  logic way_shared_owner;
  logic way_twice;
  logic way_and_victim;
  logic victim_shared_owner;
  logic victim_twice;

  always_comb begin
    way_shared_owner    = 1'b0;
    way_twice           = 1'b0;
    way_and_victim      = 1'b0;
    victim_shared_owner = 1'b0;
    victim_twice        = 1'b0;
    for (int unsigned s = 0; s < FILTER_SETS; s++) begin
      for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
        if (set_ready[s] && way_holders[s][w] != '0) begin
          if (way_owned[s][w] && !one_hot(way_holders[s][w])) way_shared_owner = 1'b1;
          for (int unsigned x = w + 1; x < FILTER_WAYS; x++) begin
            if (way_holders[s][x] != '0 && way_tag[s][w] == way_tag[s][x]) way_twice = 1'b1;
          end
          for (int unsigned v = 0; v < SLOT_COUNT; v++) begin
            if (slot_victim[v] && slot_line[v] == {way_tag[s][w], SET_W'(s)}) begin
              way_and_victim = 1'b1;
            end
          end
        end
      end
    end
    for (int unsigned v = 0; v < SLOT_COUNT; v++) begin
      if (slot_victim[v] && slot_owned[v] && !one_hot(slot_holders[v])) begin
        victim_shared_owner = 1'b1;
      end
      for (int unsigned x = v + 1; x < SLOT_COUNT; x++) begin
        if (slot_victim[v] && slot_victim[x] && slot_line[v] == slot_line[x]) victim_twice = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_way_one_owner : assert (!way_shared_owner);
      a_way_unique : assert (!way_twice);
      a_way_not_victim : assert (!way_and_victim);
      a_victim_one_owner : assert (!victim_shared_owner);
      a_victim_unique : assert (!victim_twice);
    end
  end

  // Lemmas for the unbounded task. They tie the pipeline registers, the slot reservations and the
  // victim order to the set RAM and the slot states, which k-induction cannot learn by itself.
  localparam int unsigned SLOT_W = (SLOT_COUNT > 1) ? $clog2(SLOT_COUNT) : 1;
  localparam int unsigned WORD_W = WAY_W + FILTER_WAYS * WAY_BITS;
  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_RESERVED = 2'd1;
  localparam logic [1:0] KIND_COMMIT = 2'd0;
  localparam logic [1:0] KIND_EVICTION = 2'd1;
  localparam logic [1:0] KIND_STEP = 2'd2;
  localparam logic [1:0] PHASE_IDLE = 2'd0;
  localparam logic [1:0] PHASE_STEP = 2'd2;

  logic              commit_f2;
  logic              eviction_f2;
  logic              step_f2;
  logic [WORD_W-1:0] set_word_f2;

  assign commit_f2 = u_filter.lookup_f2_q.valid && u_filter.lookup_f2_q.kind == KIND_COMMIT;
  assign eviction_f2 = u_filter.lookup_f2_q.valid && u_filter.lookup_f2_q.kind == KIND_EVICTION;
  assign step_f2 = u_filter.lookup_f2_q.valid && u_filter.lookup_f2_q.kind == KIND_STEP;

  // the set word of F2 after the write that F3 makes in this cycle
  assign set_word_f2 = (u_filter.write_f3_q && u_filter.set_f3_q == u_filter.set_f2) ?
      u_filter.word_f3_q : u_filter.u_sets.g_flops.storage_q[u_filter.set_f2];

  // slots held by a lookup in F1, F2 or F3
  logic [2:0]             held;
  logic [2:0][SLOT_W-1:0] held_slot;

  assign held[0] = u_filter.step_request_q && u_filter.step_slot_valid_q;
  assign held_slot[0] = u_filter.step_slot_q;
  assign held[1] = (commit_f2 || step_f2) && u_filter.lookup_f2_q.slot_valid;
  assign held_slot[1] = u_filter.lookup_f2_q.slot;
  assign held[2] = u_filter.insert_f3_q || u_filter.release_f3_q;
  assign held_slot[2] = u_filter.release_slot_f3_q;

  // queued victims, from the head
  logic [SLOT_COUNT-1:0]            queued;
  logic [SLOT_COUNT-1:0][SLOT_W-1:0] queued_slot;

  always_comb begin
    for (int unsigned k = 0; k < SLOT_COUNT; k++) begin
      queued[k] = k < int'(u_filter.u_victims.victim_count_q);
      queued_slot[k] = u_filter.u_victims.order_q[SLOT_W'(u_filter.u_victims.order_head_q + k)];
    end
  end

  always_comb begin
    if (rst_n) begin
      // nothing moves while the sets are cleared
      if (u_filter.clearing_q) begin
        l_clear_idle : assert (!u_filter.lookup_f2_q.valid && !u_filter.valid_f3_q &&
            !u_filter.write_f3_q && !u_filter.insert_f3_q && !u_filter.update_f3_q &&
            !u_filter.evict_f3_q && !u_filter.release_f3_q && !u_filter.clear_f3_q &&
            !u_filter.step_request_q && !u_filter.step_slot_valid_q &&
            u_filter.u_walk.phase_q == PHASE_IDLE && !u_filter.u_walk.step_q &&
            u_filter.u_victims.victim_count_q == '0);
        for (int unsigned v = 0; v < SLOT_COUNT; v++) begin
          assert (u_filter.u_victims.state_q[v] == SLOT_FREE);
        end
      end

      // walk steps, one every other cycle, each with the walk's set held from F1 to F2
      l_step_request : assert (u_filter.u_walk.step_q == u_filter.step_request_q);
      if (step_f2) l_step_spaced : assert (!u_filter.step_request_q);
      if (u_filter.step_request_q) begin
        l_step_f1_phase : assert (u_filter.u_walk.phase_q == PHASE_STEP &&
            !u_filter.step_ends_f3_q && !u_filter.u_walk.ended_q);
      end
      if (step_f2) l_step_f2_phase : assert (u_filter.u_walk.phase_q == PHASE_STEP);
      if (u_filter.step_ends_f3_q) begin
        l_step_ends : assert (u_filter.u_walk.phase_q == PHASE_STEP && u_filter.u_walk.ended_q);
      end

      // F2 reads the set as it stands once F3 has written
      if (commit_f2 || step_f2) l_word_f2 : assert (u_filter.word_f2 == set_word_f2);

      // a commit in F2 hits exactly the victim slots of its line
      if (commit_f2) begin
        for (int unsigned v = 0; v < SLOT_COUNT; v++) begin
          assert (u_filter.hit_f2_q[v] ==
              (slot_victim[v] && slot_line[v] == u_filter.lookup_f2_q.line));
        end
        l_commit_slot : assert (u_filter.lookup_f2_q.slot_valid ==
            opcode_caches(u_filter.lookup_f2_q.opcode));
      end
      if (eviction_f2) l_eviction_slot : assert (!u_filter.lookup_f2_q.slot_valid);
      if (u_filter.insert_f3_q) l_insert_slot : assert (u_filter.slot_f3_q == u_filter.release_slot_f3_q);

      // every held slot is reserved, and no two lookups hold one slot
      for (int unsigned i = 0; i < 3; i++) begin
        if (held[i]) begin
          assert (u_filter.u_victims.state_q[held_slot[i]] == SLOT_RESERVED);
          for (int unsigned j = i + 1; j < 3; j++) begin
            if (held[j]) assert (held_slot[i] != held_slot[j]);
          end
        end
      end

      // the victim order lists distinct victims, none of them on its way out
      l_offer_valid : assert (offer.valid == (u_filter.u_victims.victim_count_q != '0));
      l_count : assert (u_filter.u_victims.victim_count_q <= SLOT_COUNT);
      for (int unsigned k = 0; k < SLOT_COUNT; k++) begin
        if (queued[k]) begin
          assert (slot_victim[queued_slot[k]]);
          for (int unsigned j = k + 1; j < SLOT_COUNT; j++) begin
            if (queued[j]) assert (queued_slot[k] != queued_slot[j]);
          end
          if (eviction_f2) assert (queued_slot[k] != u_filter.lookup_f2_q.slot);
          if (u_filter.evict_f3_q) assert (queued_slot[k] != u_filter.slot_f3_q);
        end
      end
      if (eviction_f2) begin
        l_eviction_f2 : assert (slot_victim[u_filter.lookup_f2_q.slot] &&
            u_filter.hit_f2_q == SLOT_COUNT'(1) << u_filter.lookup_f2_q.slot);
        if (u_filter.evict_f3_q) l_evictions_apart : assert (u_filter.lookup_f2_q.slot != u_filter.slot_f3_q);
      end
      if (u_filter.evict_f3_q) l_eviction_f3 : assert (slot_victim[u_filter.slot_f3_q]);
    end
  end

  // set word and victim entry as F2 sees them after forwarding
  logic [FILTER_WAYS-1:0][WAY_TAG_W-1:0] tag_f2;
  logic [FILTER_WAYS-1:0][NUM_HOSTS-1:0] holders_f2;
  logic [FILTER_WAYS-1:0]                owned_f2;

  always_comb begin
    for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
      tag_f2[w]     = u_filter.word_f2.ways[w].tag;
      holders_f2[w] = u_filter.word_f2.ways[w].holders;
      owned_f2[w]   = u_filter.word_f2.ways[w].owned;
    end
  end

  // the reference of the watched line is left out of the state-only proof
  if (WATCH) begin : g_watch
    edg_ownership_watch #(
        .NUM_HOSTS  (NUM_HOSTS),
        .LINE_W     (LINE_W),
        .FILTER_SETS(FILTER_SETS),
        .FILTER_WAYS(FILTER_WAYS)
    ) u_watch (
        .clk               (clk),
        .rst_n             (rst_n),
        .watched_line      (watched_line),
        .grant             (grant),
        .fatal             (fatal),
        .step_f1           (u_filter.step_f1),
        .step_slot_f1      (u_filter.step_slot_valid_q),
        .walk_reason       (u_filter.walk_reason),
        .walk_host         (u_filter.walk_host),
        .walk_extent       (u_filter.walk_extent),
        .walk_set          (u_filter.walk_set),
        .tag_f2            (tag_f2),
        .holders_f2        (holders_f2),
        .owned_f2          (owned_f2),
        .slot_found_f2     (u_filter.slot_found_f2),
        .slot_holders_f2   (u_filter.slot_holders_f2),
        .slot_owned_f2     (u_filter.slot_owned_f2),
        .slot_lost_f2      (u_filter.slot_lost_f2),
        .victim_f2         (u_filter.victim_f2),
        .victim_line_f2    (u_filter.victim_line_f2),
        .plan              (plan)
    );
  end

  always_comb begin
    if (rst_n) c_owned_victim : cover (u_filter.victim_f2 && u_filter.victim_owned_f2);
  end

endmodule
