module edg_filter
  import edg_pkg::*;
#(
    parameter int unsigned NUM_HOSTS    = 8,
    parameter int unsigned NUM_CHANNELS = 4,
    // the channel and the tracker size are the same for every channel's filter
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned CHANNEL      = 0,
    parameter int unsigned TRACKERS     = 192,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned FILTER_SETS  = 1024,
    parameter int unsigned FILTER_WAYS  = 8
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    // the filter takes the requester, opcode, line and entry of a grant
    /* verilator lint_off UNUSEDSIGNAL */
    input  grant_t                                             arbiter_filter_grant_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [NUM_HOSTS-1:0]                     ingress_filter_fatal_i,
    input  walk_start_t                                        walk_filter_start_i,
    input  logic                                               replay_filter_active_i,
    input  complete_t                                          tracker_filter_evicted_i,
    input  reverse_write_t                                     extent_filter_reverse_i,
    output logic           [NUM_HOSTS-1:0][VICTIM_COUNT_W-1:0] filter_arbiter_slots_o,
    output victim_offer_t                                      filter_arbiter_evict_o,
    output walk_slot_t                                         filter_arbiter_walk_o,
    output filter_plan_t                                       filter_tracker_plan_o,
    output walk_done_t                                         filter_walk_done_o,
    output walk_status_t                                       filter_walk_status_o,
    output filter_event_t                                      filter_regs_event_o
);

  localparam int unsigned CHANNEL_BITS = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 0;
  localparam int unsigned LINE_W = POOL_LINE_W - CHANNEL_BITS;
  localparam int unsigned SET_W = (FILTER_SETS > 1) ? $clog2(FILTER_SETS) : 1;
  localparam int unsigned WAY_W = (FILTER_WAYS > 1) ? $clog2(FILTER_WAYS) : 1;
  localparam int unsigned WAY_TAG_W = LINE_W - SET_W;
  localparam int unsigned EXTENT_LSB = EXTENT_OFFSET_W - CHANNEL_BITS;
  localparam int unsigned SLOT_COUNT = NUM_HOSTS * VICTIM_SLOTS;
  localparam int unsigned SLOT_W = (SLOT_COUNT > 1) ? $clog2(SLOT_COUNT) : 1;
  localparam int unsigned LINES_W = $clog2(FILTER_SETS * FILTER_WAYS + SLOT_COUNT + 1);
  localparam int unsigned DELTA_W = $clog2(FILTER_WAYS + 1) + 1;
  localparam int unsigned EVICTION_REQUESTER = NUM_HOSTS + 1;

  // one set or one way would leave a one-bit index with nothing to select
  if (FILTER_SETS < 2 || (FILTER_SETS & (FILTER_SETS - 1)) != 0 ||
      FILTER_WAYS < 2 || (FILTER_WAYS & (FILTER_WAYS - 1)) != 0) begin : g_bad_size
    $error("edg_filter: FILTER_SETS and FILTER_WAYS must be powers of two from 2");
  end

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [NUM_HOSTS-1:0] hosts_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOT_COUNT-1:0] slot_vector_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  typedef struct packed {
    logic [WAY_TAG_W-1:0] tag;
    hosts_t               holders;
    logic                 owned;
  } way_t;

  typedef struct packed {
    way_t [FILTER_WAYS-1:0] ways;
    logic [WAY_W-1:0]       pointer;
  } set_word_t;

  typedef struct packed {
    hosts_t               snoop_inv;
    hosts_t               snoop_data;
    logic                 owner_valid;
    logic [HOST_ID_W-1:0] owner;
    logic                 poison;
    logic                 lands;
    hosts_t               holders;
    logic                 owned;
    logic                 lost;
  } outcome_t;

  typedef enum logic [1:0] {
    OP_KIND_COMMIT   = 2'd0,
    OP_KIND_EVICTION = 2'd1,
    OP_KIND_STEP     = 2'd2
  } op_kind_e;

  // one lookup between stages
  typedef struct packed {
    logic                    valid;
    op_kind_e                kind;
    logic [HOST_ID_W-1:0]    host;
    opcode_e                 opcode;
    line_t                   line;
    logic [TRACKER_ID_W-1:0] entry;
    logic                    slot_valid;
    slot_t                   slot;
  } lookup_t;

  // Owner of an owned line, its one holder. An owned line never has a second holder, so the
  // index is an OR of the holders' numbers rather than a priority search.
  function automatic logic [HOST_ID_W-1:0] holder_index(hosts_t holders);
    logic [HOST_ID_W-1:0] index;
    index = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (holders[h]) index = index | HOST_ID_W'(h);
    end
    return index;
  endfunction

  // outcome table with the rules for fatal hosts
  function automatic outcome_t outcome_of(logic eviction, opcode_e opcode,
                                          logic [HOST_ID_W-1:0] host, hosts_t fatal,
                                          hosts_t holders, logic owned, logic lost);
    outcome_t                 result;
    hosts_t                   self;
    hosts_t                   others;
    hosts_t                   owner_bit;
    logic                     owned_by_self;
    logic                     other_owner;
    opcode_e                  acting;
    logic     [HOST_ID_W-1:0] owner;

    self           = hosts_t'(1'b1) << host;
    others         = holders & ~self;
    // an owned line has one holder, which is its owner
    owner          = holder_index(holders);
    owner_bit      = holders;
    owned_by_self  = owned && ((holders & self) != '0);
    other_owner    = owned && !owned_by_self;

    result         = '0;
    result.holders = holders;
    result.owned   = owned;
    result.lost    = lost;

    // RDS and RDO of a fatal host act as RD
    acting         = opcode;
    if ((fatal & self) != '0 && (opcode == OP_RDS || opcode == OP_RDO)) acting = OP_RD;

    if (eviction) begin
      result.snoop_inv   = owned ? holders : holders & ~fatal;
      result.owner_valid = owned;
      result.owner       = owner;
      result.poison      = lost;
      result.holders     = '0;
      result.owned       = 1'b0;
      result.lost        = 1'b0;
    end else begin
      unique case (acting)
        OP_RD: begin
          if (other_owner) begin
            result.snoop_data  = owner_bit;
            result.owner_valid = 1'b1;
            result.owner       = owner;
            result.owned       = 1'b0;
            if ((fatal & owner_bit) != '0) result.holders = holders & ~owner_bit;
          end
          result.poison = lost;
          result.lost   = 1'b0;
        end
        OP_WR, OP_WRM: begin
          result.snoop_inv   = other_owner ? others : others & ~fatal;
          result.owner_valid = other_owner;
          result.owner       = owner;
          result.poison      = (acting == OP_WRM) && lost;
          result.holders     = '0;
          result.owned       = 1'b0;
          result.lost        = 1'b0;
        end
        OP_RDS: begin
          if (!owned_by_self) begin
            result.holders = holders | self;
            if (other_owner) begin
              result.snoop_data  = owner_bit;
              result.owner_valid = 1'b1;
              result.owner       = owner;
              result.owned       = 1'b0;
              if ((fatal & owner_bit) != '0) result.holders = (holders & ~owner_bit) | self;
            end
          end
          result.poison = lost;
          result.lost   = 1'b0;
        end
        OP_RDO: begin
          if (!owned_by_self) begin
            result.snoop_inv   = other_owner ? others : others & ~fatal;
            result.owner_valid = other_owner;
            result.owner       = owner;
            result.holders     = self;
            result.owned       = 1'b1;
          end
          result.poison = lost;
          result.lost   = 1'b0;
        end
        OP_WB: begin
          if ((holders & self) != '0) begin
            result.lands   = owned;
            result.holders = others;
            result.owned   = 1'b0;
          end
        end
        OP_EVC: begin
          if ((holders & self) != '0 && (fatal & self) == '0) begin
            result.holders = others;
            result.owned   = 1'b0;
          end
        end
        default: ;
      endcase
    end
    if (!result.owner_valid) result.owner = '0;
    if (result.holders == '0) result.owned = 1'b0;
    return result;
  endfunction

  // set clear after reset
  logic                               clearing_q;
  logic          [         SET_W-1:0] clear_set_q;

  // F1
  logic          [REQUESTER_ID_W-1:0] requester_f1;
  opcode_e                            opcode_f1;
  line_t                              line_f1;
  logic                               commit_f1;
  logic                               eviction_f1;
  logic                               step_f1;
  lookup_t                            lookup_f1;
  logic          [         SET_W-1:0] set_f1;
  logic                               read_f1;
  logic                               adds_f1;
  logic                               writes_f2;
  slot_t                              reserve_slot_f1;
  logic                               reserve_ok_f1;
  slot_vector_t                       hit_f1;
  slot_t                              head_slot_f1;
  logic                               walk_step;
  logic                               walk_room;
  slot_t                              walk_slot;
  logic                               walk_slot_ok;
  logic                               step_request_q;
  logic                               step_slot_valid_q;
  slot_t                              step_slot_q;

  // F2
  lookup_t                            lookup_f2_q;
  logic          [         SET_W-1:0] set_f2;
  slot_vector_t                       hit_f2_q;
  logic                               forward_f3_f2_q;
  logic                               forward_write_f2_q;
  hosts_t                             fatal_f2_q;
  set_word_t                          ram_word_f2;
  set_word_t                          word_f2;
  logic          [EXTENT_INDEX_W-1:0] host_index_f2;
  logic          [   FILTER_WAYS-1:0] way_valid_f2;
  logic          [   FILTER_WAYS-1:0] way_hit_f2;
  logic                               way_found_f2;
  slot_vector_t                       slot_hit_f2;
  logic                               slot_found_f2;
  slot_t                              slot_f2;
  hosts_t                             slot_holders_f2;
  logic                               slot_owned_f2;
  logic                               slot_lost_f2;
  outcome_t                           outcome_f2;
  outcome_t                           outcome_absent_f2;
  outcome_t                           outcome_slot_f2;
  outcome_t      [   FILTER_WAYS-1:0] outcome_way_f2;
  set_word_t                          word_next_f2;
  logic                               free_found_f2;
  logic          [   FILTER_WAYS-1:0] free_way_f2;
  logic                               set_empty_f2;
  logic          [         WAY_W-1:0] pointer_f2;
  logic          [   FILTER_WAYS-1:0] pointer_way_f2;
  logic          [   FILTER_WAYS-1:0] target_way_f2;
  logic          [   FILTER_WAYS-1:0] first_way_f2;
  slot_vector_t                       slot_f3_onehot;
  logic                               victim_f2;
  line_t                              victim_line_f2;
  hosts_t                             victim_holders_f2;
  logic                               victim_owned_f2;
  logic                               victim_lost_f2;
  logic                               victim_kind_f2;
  logic                               update_f2;
  logic                               evict_f2;
  logic                               release_f2;
  logic                               clear_f2;
  delta_t                             delta_f2;
  logic                               step_qualify_more_f2;
  logic                               step_advance_f2;
  logic                               step_ends_f2;
  logic                               step_last_set_f2;
  logic                               step_f2_q;
  filter_plan_t                       plan_f2;
  logic          [   FILTER_WAYS-1:0] qualify_f2;

  // F3
  logic                               valid_f3_q;
  logic          [  TRACKER_ID_W-1:0] entry_f3_q;
  set_word_t                          word_f3_q;
  logic          [         SET_W-1:0] set_f3_q;
  logic                               write_f3_q;
  logic                               insert_f3_q;
  slot_t                              slot_f3_q;
  slot_t                              release_slot_f3_q;
  line_t                              insert_line_f3_q;
  hosts_t                             holders_f3_q;
  logic                               owned_f3_q;
  logic                               lost_f3_q;
  logic                               kind_lost_f3_q;
  logic                               update_f3_q;
  logic                               evict_f3_q;
  logic                               release_f3_q;
  logic                               clear_f3_q;
  logic          [     HOST_ID_W-1:0] clear_host_f3_q;
  delta_t                             delta_f3_q;
  logic                               step_ends_f3_q;
  filter_plan_t                       plan_f3_q;
  filter_event_t                      event_f3_q;

  // word written in the previous cycle
  set_word_t                          word_last_q;

  // lines in the sets and the victim buffer
  logic          [       LINES_W-1:0] lines_q;
  logic          [       LINES_W-1:0] lines_settled;
  logic                               empty_now;
  logic                               empty_q;

  // set RAM ports
  logic                               ram_write;
  logic          [         SET_W-1:0] ram_write_set;
  set_word_t                          ram_write_word;

  // victim buffer state
  hosts_t                             slot_holders         [SLOT_COUNT];
  slot_vector_t                       slot_owned;
  slot_vector_t                       slot_lost;
  logic                               busy_any;
  logic                               busy_extent;

  // walk head
  walk_reason_e                       walk_reason;
  logic          [     HOST_ID_W-1:0] walk_host;
  logic          [ POOL_EXTENT_W-1:0] walk_extent;
  logic          [         SET_W-1:0] walk_set;
  logic                               walk_last_set;
  hosts_t                             walk_host_bit;

  assign walk_host_bit = hosts_t'(1'b1) << walk_host;

  // F1: registered grant, walk step, set read and victim lookup

  assign requester_f1 = arbiter_filter_grant_i.requester;
  assign opcode_f1 = arbiter_filter_grant_i.header.opcode;
  assign line_f1 = arbiter_filter_grant_i.header.line[LINE_W-1:0];
  assign eviction_f1  = arbiter_filter_grant_i.valid &&
      (requester_f1 == REQUESTER_ID_W'(EVICTION_REQUESTER));
  assign commit_f1    = arbiter_filter_grant_i.valid && arbiter_filter_grant_i.header.coherent &&
      (requester_f1 < REQUESTER_ID_W'(NUM_HOSTS));
  assign step_f1 = step_request_q;

  always_comb begin
    lookup_f1 = '0;
    lookup_f1.valid = commit_f1 || eviction_f1 || step_f1;
    lookup_f1.kind = step_f1 ? OP_KIND_STEP : (eviction_f1 ? OP_KIND_EVICTION : OP_KIND_COMMIT);
    lookup_f1.host = requester_f1[HOST_ID_W-1:0];
    lookup_f1.opcode = opcode_f1;
    lookup_f1.line = line_f1;
    lookup_f1.entry = arbiter_filter_grant_i.entry;
    lookup_f1.slot_valid = step_f1 ? step_slot_valid_q : reserve_ok_f1;
    lookup_f1.slot = step_f1 ? step_slot_q : (eviction_f1 ? head_slot_f1 : reserve_slot_f1);
  end

  assign set_f1 = step_f1 ? walk_set : line_f1[SET_W-1:0];
  assign read_f1 = commit_f1 || step_f1;
  assign writes_f2 = lookup_f2_q.valid && (lookup_f2_q.kind == OP_KIND_COMMIT ||
      (lookup_f2_q.kind == OP_KIND_STEP && lookup_f2_q.slot_valid));
  assign adds_f1 = commit_f1 && opcode_caches(
      opcode_f1
  ) && (ingress_filter_fatal_i & (hosts_t'(1'b1) << lookup_f1.host)) == '0;

  edg_ram_1r1w #(
      .WIDTH($bits(set_word_t)),
      .DEPTH(FILTER_SETS)
  ) u_sets (
      .clk            (clk),
      .write_i        (ram_write),
      .write_address_i(ram_write_set),
      .write_data_i   (ram_write_word),
      .read_i         (read_f1),
      .read_address_i (set_f1),
      .read_data_o    (ram_word_f2)
  );

  // host extent index of every coherent pool extent
  edg_ram_1r1w #(
      .WIDTH(EXTENT_INDEX_W),
      .DEPTH(EXTENTS)
  ) u_reverse (
      .clk            (clk),
      .write_i        (extent_filter_reverse_i.valid),
      .write_address_i(extent_filter_reverse_i.pool_extent),
      .write_data_i   (extent_filter_reverse_i.index),
      .read_i         (commit_f1 || eviction_f1),
      .read_address_i (lookup_f1.line[EXTENT_LSB+:POOL_EXTENT_W]),
      .read_data_o    (host_index_f2)
  );

  edg_filter_victims #(
      .NUM_HOSTS (NUM_HOSTS),
      .LINE_W    (LINE_W),
      .EXTENT_LSB(EXTENT_LSB)
  ) u_victims (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .lookup_line_f1          (lookup_f1.line),
      .reserve_valid_f1        (commit_f1 && opcode_caches(opcode_f1)),
      .reserve_host_f1         (lookup_f1.host),
      .evict_f1                (eviction_f1),
      .reserve_slot_f1         (reserve_slot_f1),
      .reserve_ok_f1           (reserve_ok_f1),
      .hit_f1                  (hit_f1),
      .head_slot_f1            (head_slot_f1),
      .walk_reserve_i          (walk_step),
      .walk_fatal_i            (walk_reason == WALK_FATAL),
      .walk_host_i             (walk_host),
      .walk_extent_i           (walk_extent),
      .walk_room_o             (walk_room),
      .walk_slot_o             (walk_slot),
      .walk_slot_ok_o          (walk_slot_ok),
      .busy_any_o              (busy_any),
      .busy_extent_o           (busy_extent),
      .insert_valid_f3         (insert_f3_q),
      .insert_slot_f3          (slot_f3_q),
      .insert_line_f3          (insert_line_f3_q),
      .insert_holders_f3       (holders_f3_q),
      .insert_owned_f3         (owned_f3_q),
      .insert_lost_f3          (lost_f3_q),
      .insert_kind_f3          (kind_lost_f3_q),
      .update_valid_f3         (update_f3_q),
      .update_slot_f3          (slot_f3_q),
      .update_holders_f3       (holders_f3_q),
      .update_owned_f3         (owned_f3_q),
      .update_lost_f3          (lost_f3_q),
      .evict_valid_f3          (evict_f3_q),
      .evict_slot_f3           (slot_f3_q),
      .evict_entry_f3          (entry_f3_q),
      .release_valid_f3        (release_f3_q),
      .release_slot_f3         (release_slot_f3_q),
      .clear_valid_f3          (clear_f3_q),
      .clear_host_f3           (clear_host_f3_q),
      .tracker_filter_evicted_i(tracker_filter_evicted_i),
      .slot_holders_q          (slot_holders),
      .slot_owned_q            (slot_owned),
      .slot_lost_q             (slot_lost),
      .filter_arbiter_slots_o  (filter_arbiter_slots_o),
      .filter_arbiter_evict_o  (filter_arbiter_evict_o)
  );

  edg_filter_walk #(
      .NUM_HOSTS  (NUM_HOSTS),
      .FILTER_SETS(FILTER_SETS)
  ) u_walk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .walk_filter_start_i   (walk_filter_start_i),
      .replay_filter_active_i(replay_filter_active_i),
      .clearing_i            (clearing_q),
      .empty_q_i             (empty_q),
      .room_i                (walk_room),
      .busy_any_i            (busy_any),
      .busy_extent_i         (busy_extent),
      .step_last_set_f2_i    (step_last_set_f2),
      .step_advance_f2_i     (step_advance_f2),
      .step_ends_f2_i        (step_ends_f2),
      .step_ends_f3_i        (step_ends_f3_q),
      .walk_step_o           (walk_step),
      .walk_reason_o         (walk_reason),
      .walk_host_o           (walk_host),
      .walk_extent_o         (walk_extent),
      .walk_set_o            (walk_set),
      .walk_last_set_o       (walk_last_set),
      .filter_arbiter_walk_o (filter_arbiter_walk_o),
      .filter_walk_done_o    (filter_walk_done_o),
      .filter_walk_status_o  (filter_walk_status_o)
  );

  // the step's slot is taken in the cycle of its request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_request_q    <= 1'b0;
      step_slot_valid_q <= 1'b0;
      step_slot_q       <= '0;
    end else begin
      step_request_q    <= walk_step;
      step_slot_valid_q <= walk_slot_ok;
      step_slot_q       <= walk_slot;
    end
  end

  // F1 to F2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_f2_q        <= '0;
      step_f2_q          <= 1'b0;
      hit_f2_q           <= '0;
      forward_f3_f2_q    <= 1'b0;
      forward_write_f2_q <= 1'b0;
      fatal_f2_q         <= '0;
    end else begin
      lookup_f2_q <= lookup_f1;
      step_f2_q <= step_f1;
      hit_f2_q <= eviction_f1 ? slot_vector_t'(1'b1) << head_slot_f1 : hit_f1;
      forward_f3_f2_q    <= writes_f2 && (step_f1 ? (set_f2 == walk_set) :
          (set_f2 == line_f1[SET_W-1:0]));
      forward_write_f2_q <= write_f3_q && (step_f1 ? (set_f3_q == walk_set) :
          (set_f3_q == line_f1[SET_W-1:0]));
      fatal_f2_q <= ingress_filter_fatal_i;
    end
  end

  // F2: the set word from the younger of the two ops that wrote it, then the ways

  // the walk's set holds until its step leaves F2
  assign set_f2 = (lookup_f2_q.kind == OP_KIND_STEP) ? walk_set : lookup_f2_q.line[SET_W-1:0];

  always_comb begin
    word_f2 = ram_word_f2;
    if (forward_write_f2_q) word_f2 = word_last_q;
    if (forward_f3_f2_q) word_f2 = word_f3_q;
  end

  always_comb begin
    for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
      way_valid_f2[w] = word_f2.ways[w].holders != '0;
      way_hit_f2[w] = way_valid_f2[w] && (word_f2.ways[w].tag == lookup_f2_q.line[LINE_W-1:SET_W]);
    end
    way_found_f2 = way_hit_f2 != '0;
  end

  assign slot_f3_onehot = slot_vector_t'(1'b1) << slot_f3_q;

  // victim entry as the op in F3 leaves it
  always_comb begin
    slot_hit_f2 = hit_f2_q;
    if (evict_f3_q) slot_hit_f2[slot_f3_q] = 1'b0;
    if (insert_f3_q && insert_line_f3_q == lookup_f2_q.line && lookup_f2_q.kind != OP_KIND_EVICTION) begin
      slot_hit_f2[slot_f3_q] = 1'b1;
    end
    slot_found_f2   = slot_hit_f2 != '0;
    slot_f2         = '0;
    slot_holders_f2 = '0;
    slot_owned_f2   = 1'b0;
    slot_lost_f2    = 1'b0;
    for (int unsigned s = 0; s < SLOT_COUNT; s++) begin
      if (slot_hit_f2[s]) begin
        slot_f2         = slot_t'(s);
        slot_holders_f2 = slot_holders[s];
        slot_owned_f2   = slot_owned[s];
        slot_lost_f2    = slot_lost[s];
      end
    end
    if ((insert_f3_q || update_f3_q) && (slot_f3_onehot & slot_hit_f2) != '0) begin
      slot_holders_f2 = holders_f3_q;
      slot_owned_f2   = owned_f3_q;
      slot_lost_f2    = lost_f3_q;
    end
    if (clear_f3_q && (slot_holders_f2 & (hosts_t'(1'b1) << clear_host_f3_q)) != '0) begin
      slot_holders_f2 = slot_holders_f2 & ~(hosts_t'(1'b1) << clear_host_f3_q);
      if (slot_owned_f2) begin
        slot_owned_f2 = 1'b0;
        slot_lost_f2  = 1'b1;
      end
    end
  end

  // The outcome is formed for every way beside the tag compare, for the victim entry and for an
  // absent line, and the hit picks one, which keeps the compare out of the outcome's path.
  always_comb begin
    outcome_absent_f2 =
        outcome_of(1'b0, lookup_f2_q.opcode, lookup_f2_q.host, fatal_f2_q, '0, 1'b0, 1'b0);
    outcome_slot_f2 = outcome_of(
      lookup_f2_q.kind == OP_KIND_EVICTION,
      lookup_f2_q.opcode,
      lookup_f2_q.host,
      fatal_f2_q,
      slot_holders_f2,
      slot_owned_f2,
      slot_lost_f2
    );
    outcome_f2 = '0;
    for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
      outcome_way_f2[w] = outcome_of(
        1'b0,
        lookup_f2_q.opcode,
        lookup_f2_q.host,
        fatal_f2_q,
        word_f2.ways[w].holders,
        word_f2.ways[w].owned,
        1'b0
      );
      if (way_hit_f2[w]) outcome_f2 = outcome_f2 | outcome_way_f2[w];
    end
    if (lookup_f2_q.kind == OP_KIND_EVICTION || (!way_found_f2 && slot_found_f2)) begin
      outcome_f2 = outcome_slot_f2;
    end else if (!way_found_f2) begin
      outcome_f2 = outcome_absent_f2;
    end
  end

  // placement of a new line, lowest free way first, else the pointer's way
  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
      free_way_f2[w] = !way_valid_f2[w] && !taken;
      taken          = taken || !way_valid_f2[w];
    end
    free_found_f2  = taken;
    pointer_way_f2 = FILTER_WAYS'(1'b1) << word_f2.pointer;
    target_way_f2  = free_found_f2 ? free_way_f2 : pointer_way_f2;
  end

  // The pointer of an empty set reads as 0, whichever walk or frees emptied it. Only the
  // pointer's advance takes the empty test. The victim keeps the stored pointer, which is exact
  // because a set with no free way is not empty, so the test stays out of the victim's path.
  assign set_empty_f2 = way_valid_f2 == '0;
  assign pointer_f2   = set_empty_f2 ? '0 : word_f2.pointer;

  // walk step: lowest qualifying way, and whether a further one qualifies
  always_comb begin
    int unsigned qualifying;
    qualifying = 0;
    for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
      unique case (walk_reason)
        WALK_RELEASE:
        qualify_f2[w] = way_valid_f2[w] &&
            (word_f2.ways[w].tag[EXTENT_LSB-SET_W+:POOL_EXTENT_W] == walk_extent);
        WALK_FATAL:
        qualify_f2[w] = way_valid_f2[w] && word_f2.ways[w].owned &&
            (word_f2.ways[w].holders & walk_host_bit) != '0;
        default: qualify_f2[w] = way_valid_f2[w];
      endcase
      if (qualify_f2[w]) qualifying++;
    end
    step_qualify_more_f2 = qualifying > 1;
    first_way_f2 = qualify_f2 & ~(qualify_f2 - 1'b1);
  end

  always_comb begin
    logic               first_found;
    logic [DELTA_W-1:0] emptied;

    word_next_f2      = word_f2;
    victim_f2         = 1'b0;
    victim_line_f2    = '0;
    victim_holders_f2 = '0;
    victim_owned_f2   = 1'b0;
    victim_lost_f2    = 1'b0;
    victim_kind_f2    = 1'b0;
    update_f2         = 1'b0;
    evict_f2          = 1'b0;
    release_f2        = 1'b0;
    clear_f2          = 1'b0;
    delta_f2          = '0;
    step_advance_f2   = 1'b0;
    step_ends_f2      = 1'b0;
    first_found       = 1'b0;
    emptied           = '0;

    if (lookup_f2_q.valid) begin
      unique case (lookup_f2_q.kind)
        OP_KIND_EVICTION: begin
          evict_f2 = 1'b1;
          delta_f2 = -delta_t'(1);
        end
        OP_KIND_COMMIT: begin
          if (way_found_f2) begin
            for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
              if (way_hit_f2[w]) begin
                word_next_f2.ways[w].holders = outcome_way_f2[w].holders;
                word_next_f2.ways[w].owned   = outcome_way_f2[w].owned;
              end
            end
            if (outcome_f2.holders == '0) delta_f2 = -delta_t'(1);
          end else if (slot_found_f2) begin
            update_f2 = 1'b1;
          end else if (outcome_absent_f2.holders != '0) begin
            delta_f2 = delta_t'(1);
            for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
              if (target_way_f2[w]) begin
                word_next_f2.ways[w].tag     = lookup_f2_q.line[LINE_W-1:SET_W];
                word_next_f2.ways[w].holders = outcome_absent_f2.holders;
                word_next_f2.ways[w].owned   = outcome_absent_f2.owned;
              end
            end
            if (set_empty_f2 || (target_way_f2 & pointer_way_f2) != '0) begin
              word_next_f2.pointer = (int'(pointer_f2) == FILTER_WAYS - 1) ? '0 :
                  pointer_f2 + 1'b1;
            end
            if (!free_found_f2) begin
              victim_f2 = 1'b1;
              for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
                if (pointer_way_f2[w]) begin
                  victim_line_f2    = {word_f2.ways[w].tag, set_f2};
                  victim_holders_f2 = word_f2.ways[w].holders;
                  victim_owned_f2   = word_f2.ways[w].owned;
                end
              end
            end
          end
          release_f2 = lookup_f2_q.slot_valid && !victim_f2;
        end
        OP_KIND_STEP: begin
          if (lookup_f2_q.slot_valid) begin
            first_found = qualify_f2 != '0;

            // the fatal host leaves every line that it does not own
            if (walk_reason == WALK_FATAL) begin
              clear_f2 = 1'b1;
              for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
                if (way_valid_f2[w] && !word_f2.ways[w].owned &&
                    (word_f2.ways[w].holders & walk_host_bit) != '0) begin
                  word_next_f2.ways[w].holders = word_f2.ways[w].holders & ~walk_host_bit;
                  if (word_f2.ways[w].holders == walk_host_bit) emptied++;
                end
              end
            end

            if (first_found) begin
              victim_f2 = 1'b1;
              for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
                if (first_way_f2[w]) begin
                  victim_line_f2    = {word_f2.ways[w].tag, set_f2};
                  victim_holders_f2 = word_f2.ways[w].holders;
                  victim_owned_f2   = word_f2.ways[w].owned;
                  word_next_f2.ways[w].holders = '0;
                  word_next_f2.ways[w].owned   = 1'b0;
                end
              end
              if (walk_reason == WALK_FATAL) begin
                victim_holders_f2 = '0;
                victim_owned_f2   = 1'b0;
                victim_lost_f2    = 1'b1;
                victim_kind_f2    = 1'b1;
              end
            end
            release_f2      = !first_found;
            delta_f2        = -delta_t'(emptied);
            step_advance_f2 = !step_qualify_more_f2;
            step_ends_f2    = !step_qualify_more_f2 && (int'(set_f2) == FILTER_SETS - 1);
          end
        end
        default: ;
      endcase
    end
  end

  // The step request waits on this, and the arbiter on the request, so the step in F2 and its
  // last set come from flops of their own.
  assign step_last_set_f2 = step_f2_q && walk_last_set;

  // plan toward the tracker
  always_comb begin
    plan_f2             = '0;
    plan_f2.valid       = lookup_f2_q.valid && lookup_f2_q.kind != OP_KIND_STEP;
    plan_f2.entry       = lookup_f2_q.entry;
    plan_f2.eviction    = lookup_f2_q.kind == OP_KIND_EVICTION;
    plan_f2.owner_valid = outcome_f2.owner_valid;
    plan_f2.owner       = outcome_f2.owner;
    plan_f2.poison      = outcome_f2.poison;
    plan_f2.lands       = outcome_f2.lands;
    plan_f2.host_index  = host_index_f2;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (outcome_f2.snoop_data[h]) plan_f2.snoop[h] = SNOOP_DATA;
      else if (outcome_f2.snoop_inv[h]) plan_f2.snoop[h] = SNOOP_INV;
    end
    if (!plan_f2.valid) plan_f2 = '0;
  end

  // F2 to F3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f3_q     <= 1'b0;
      write_f3_q     <= 1'b0;
      insert_f3_q    <= 1'b0;
      update_f3_q    <= 1'b0;
      evict_f3_q     <= 1'b0;
      release_f3_q   <= 1'b0;
      clear_f3_q     <= 1'b0;
      delta_f3_q     <= '0;
      step_ends_f3_q <= 1'b0;
      plan_f3_q      <= '0;
      event_f3_q     <= '0;
    end else begin
      valid_f3_q <= lookup_f2_q.valid;
      write_f3_q <= writes_f2;
      insert_f3_q <= victim_f2;
      update_f3_q <= update_f2;
      evict_f3_q <= evict_f2;
      release_f3_q <= release_f2;
      clear_f3_q <= clear_f2;
      delta_f3_q <= delta_f2;
      step_ends_f3_q <= step_ends_f2;
      plan_f3_q <= plan_f2;
      event_f3_q.lookup <= lookup_f2_q.valid && lookup_f2_q.kind != OP_KIND_STEP;
      event_f3_q.hit      <= lookup_f2_q.valid && lookup_f2_q.kind == OP_KIND_COMMIT &&
          (way_found_f2 || slot_found_f2);
      event_f3_q.victim <= victim_f2;
      event_f3_q.eviction <= evict_f2;
    end
  end

  // contents qualified by the valid flags above
  always_ff @(posedge clk) begin
    entry_f3_q        <= lookup_f2_q.entry;
    word_f3_q         <= word_next_f2;
    set_f3_q          <= set_f2;
    slot_f3_q         <= victim_f2 ? lookup_f2_q.slot : slot_f2;
    release_slot_f3_q <= lookup_f2_q.slot;
    insert_line_f3_q  <= victim_line_f2;
    holders_f3_q      <= victim_f2 ? victim_holders_f2 : outcome_slot_f2.holders;
    owned_f3_q        <= victim_f2 ? victim_owned_f2 : outcome_slot_f2.owned;
    lost_f3_q         <= victim_f2 ? victim_lost_f2 : outcome_slot_f2.lost;
    kind_lost_f3_q    <= victim_kind_f2;
    clear_host_f3_q   <= walk_host;
  end

  // F3: the set is written back, the plan goes to the tracker

  always_ff @(posedge clk) begin
    word_last_q <= word_f3_q;
  end

  assign ram_write      = clearing_q || write_f3_q;
  assign ram_write_set  = clearing_q ? clear_set_q : set_f3_q;
  assign ram_write_word = clearing_q ? '0 : word_f3_q;

  // every set and pointer cleared after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q  <= 1'b1;
      clear_set_q <= '0;
    end else if (clearing_q) begin
      clear_set_q <= clear_set_q + 1'b1;
      if (int'(clear_set_q) == FILTER_SETS - 1) clearing_q <= 1'b0;
    end
  end

  // line count, and whether the filter is empty as of the op in F1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_q <= '0;
      empty_q <= 1'b1;
    end else begin
      if (valid_f3_q) lines_q <= lines_settled;
      empty_q <= empty_now;
    end
  end

  assign lines_settled = valid_f3_q ? lines_q + $unsigned(LINES_W'(delta_f3_q)) : lines_q;
  assign empty_now = !adds_f1 && (((lines_settled == '0) && (delta_f2 == '0)) ||
      ((lines_settled == LINES_W'(1)) && (delta_f2 == -delta_t'(1))));

  assign filter_tracker_plan_o = plan_f3_q;
  assign filter_regs_event_o = event_f3_q;

endmodule
