module edg_filter_victims
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS  = 8,
    parameter  int unsigned LINE_W     = 34,
    parameter  int unsigned EXTENT_LSB = 22,
    localparam int unsigned SLOT_COUNT = NUM_HOSTS * VICTIM_SLOTS,
    localparam int unsigned SLOT_W     = (SLOT_COUNT > 1) ? $clog2(SLOT_COUNT) : 1
) (
    input logic clk,
    input logic rst_n,

    // lookup in F1
    input  logic [    LINE_W-1:0] lookup_line_f1,
    input  logic                  reserve_valid_f1,
    input  logic [ HOST_ID_W-1:0] reserve_host_f1,
    input  logic                  evict_f1,
    output logic [    SLOT_W-1:0] reserve_slot_f1,
    output logic                  reserve_ok_f1,
    output logic [SLOT_COUNT-1:0] hit_f1,
    output logic [    SLOT_W-1:0] head_slot_f1,

    // walk step reservation, made in the cycle of the step request
    input  logic                     walk_reserve_i,
    input  logic                     walk_fatal_i,
    input  logic [    HOST_ID_W-1:0] walk_host_i,
    input  logic [POOL_EXTENT_W-1:0] walk_extent_i,
    output logic                     walk_room_o,
    output logic [       SLOT_W-1:0] walk_slot_o,
    output logic                     walk_slot_ok_o,
    output logic                     busy_any_o,
    output logic                     busy_extent_o,

    // changes made in F3
    input logic                         insert_valid_f3,
    input logic      [      SLOT_W-1:0] insert_slot_f3,
    input logic      [      LINE_W-1:0] insert_line_f3,
    input logic      [   NUM_HOSTS-1:0] insert_holders_f3,
    input logic                         insert_owned_f3,
    input logic                         insert_lost_f3,
    input logic                         insert_kind_f3,
    input logic                         update_valid_f3,
    input logic      [      SLOT_W-1:0] update_slot_f3,
    input logic      [   NUM_HOSTS-1:0] update_holders_f3,
    input logic                         update_owned_f3,
    input logic                         update_lost_f3,
    input logic                         evict_valid_f3,
    input logic      [      SLOT_W-1:0] evict_slot_f3,
    input logic      [TRACKER_ID_W-1:0] evict_entry_f3,
    input logic                         release_valid_f3,
    input logic      [      SLOT_W-1:0] release_slot_f3,
    input logic                         clear_valid_f3,
    input logic      [   HOST_ID_W-1:0] clear_host_f3,
    input complete_t                    tracker_filter_evicted_i,

    // slot contents toward F2
    output logic [ NUM_HOSTS-1:0] slot_holders_q[SLOT_COUNT],
    output logic [SLOT_COUNT-1:0] slot_owned_q,
    output logic [SLOT_COUNT-1:0] slot_lost_q,

    output logic          [NUM_HOSTS-1:0][VICTIM_COUNT_W-1:0] filter_arbiter_slots_o,
    output victim_offer_t                                     filter_arbiter_evict_o
);

  typedef enum logic [1:0] {
    SLOT_FREE     = 2'd0,
    SLOT_RESERVED = 2'd1,
    SLOT_VICTIM   = 2'd2,
    SLOT_LEAVING  = 2'd3
  } slot_state_e;

  typedef logic [SLOT_COUNT-1:0] slot_vector_t;
  typedef logic [SLOT_W-1:0] slot_t;

  logic          [   NUM_HOSTS-1:0] clear_bit;

  slot_state_e   [  SLOT_COUNT-1:0] state_q;
  slot_vector_t                     slot_victim_q;
  logic          [      LINE_W-1:0] slot_line_q    [SLOT_COUNT];
  logic          [        SLOT_W:0] victim_count_q;
  slot_state_e   [  SLOT_COUNT-1:0] state_d;
  logic          [      LINE_W-1:0] line_d         [SLOT_COUNT];
  logic          [   NUM_HOSTS-1:0] holders_d      [SLOT_COUNT];
  slot_vector_t                     owned_d;
  slot_vector_t                     lost_d;
  slot_vector_t                     kind_q;
  slot_vector_t                     kind_d;
  logic          [TRACKER_ID_W-1:0] entry_q        [SLOT_COUNT];
  slot_vector_t                     entry_write;

  slot_vector_t                     free_q;
  slot_vector_t                     walk_scope;
  slot_vector_t                     completed;
  slot_vector_t                     reserve_write;
  slot_vector_t                     walk_write;

  // victims in the order they were made
  slot_t                            order_q        [SLOT_COUNT];
  slot_t                            order_head_q;
  slot_t                            order_head_d;
  slot_t                            order_tail;
  logic          [        SLOT_W:0] victim_count_d;
  victim_offer_t                    offer_q;
  victim_offer_t                    offer_d;

  function automatic slot_t slot_after(slot_t index);
    return (int'(index) == SLOT_COUNT - 1) ? '0 : slot_t'(index + 1'b1);
  endfunction

  always_comb begin
    for (int unsigned s = 0; s < SLOT_COUNT; s++) begin
      free_q[s]        = state_q[s] == SLOT_FREE;
      slot_victim_q[s] = state_q[s] == SLOT_VICTIM;
    end
  end

  // grant reservation, lowest free slot of the host
  always_comb begin
    logic [NUM_HOSTS-1:0] host_bit;
    host_bit        = NUM_HOSTS'(1'b1) << reserve_host_f1;
    reserve_slot_f1 = '0;
    reserve_ok_f1   = 1'b0;
    reserve_write   = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      logic taken;
      taken = 1'b0;
      for (int unsigned s = 0; s < VICTIM_SLOTS; s++) begin
        if (free_q[h*VICTIM_SLOTS+s] && !taken) begin
          reserve_write[h*VICTIM_SLOTS+s] = reserve_valid_f1 && host_bit[h];
          if (host_bit[h]) begin
            reserve_slot_f1 = slot_t'(h * VICTIM_SLOTS + s);
            reserve_ok_f1   = reserve_valid_f1;
          end
        end
        taken = taken || free_q[h*VICTIM_SLOTS+s];
      end
    end
  end

  // victim lookup, with the insert and the eviction of the op in F3
  always_comb begin
    for (int unsigned s = 0; s < SLOT_COUNT; s++) begin
      hit_f1[s] = (slot_victim_q[s] && (slot_line_q[s] == lookup_line_f1)) ||
          (insert_valid_f3 && (insert_slot_f3 == slot_t'(s)) && (insert_line_f3 == lookup_line_f1));
      if (evict_valid_f3 && (evict_slot_f3 == slot_t'(s))) hit_f1[s] = 1'b0;
    end
  end

  assign head_slot_f1 = order_q[order_head_q];

  always_comb begin
    for (int unsigned s = 0; s < SLOT_COUNT; s++) begin
      completed[s] = (state_q[s] == SLOT_LEAVING) && tracker_filter_evicted_i.valid &&
          (entry_q[s] == tracker_filter_evicted_i.entry);
    end
  end

  // The walk takes a slot released at F3 in this cycle as well, but asks for its step only while
  // a slot was free at the start of the cycle, so the request depends on flops alone. A slot
  // freed by a completion is left to the next cycle, which keeps the completion input off the
  // choice.
  always_comb begin
    for (int unsigned s = 0; s < SLOT_COUNT; s++) begin
      walk_scope[s] = !walk_fatal_i || ((s / VICTIM_SLOTS) == int'(walk_host_i));
    end
  end

  assign walk_room_o = (free_q & walk_scope) != '0;

  // the two lowest candidates, the second for when the grant in F1 takes the first
  always_comb begin
    slot_vector_t candidates;
    slot_t        first;
    slot_t        second;
    logic         first_found;
    logic         second_found;
    logic         collide;
    candidates = free_q & walk_scope;
    if (release_valid_f3 && walk_scope[release_slot_f3]) candidates[release_slot_f3] = 1'b1;
    first        = '0;
    second       = '0;
    first_found  = 1'b0;
    second_found = 1'b0;
    for (int unsigned s = 0; s < SLOT_COUNT; s++) begin
      if (candidates[s] && first_found && !second_found) begin
        second       = slot_t'(s);
        second_found = 1'b1;
      end
      if (candidates[s] && !first_found) begin
        first       = slot_t'(s);
        first_found = 1'b1;
      end
    end
    collide        = reserve_write[first];
    walk_slot_o    = collide ? second : first;
    walk_slot_ok_o = walk_reserve_i && (collide ? second_found : first_found);
    walk_write     = '0;
    if (walk_slot_ok_o) walk_write[walk_slot_o] = 1'b1;
  end

  // slots still holding a victim or an eviction in flight
  always_comb begin
    busy_any_o    = 1'b0;
    busy_extent_o = 1'b0;
    for (int unsigned s = 0; s < SLOT_COUNT; s++) begin
      if (state_q[s] == SLOT_VICTIM || state_q[s] == SLOT_LEAVING) begin
        busy_any_o = 1'b1;
        if (slot_line_q[s][EXTENT_LSB+:POOL_EXTENT_W] == walk_extent_i) busy_extent_o = 1'b1;
      end
    end
  end

  assign clear_bit = NUM_HOSTS'(1'b1) << clear_host_f3;

  // next slot state
  always_comb begin
    entry_write = '0;
    for (int unsigned s = 0; s < SLOT_COUNT; s++) begin
      state_d[s]   = state_q[s];
      line_d[s]    = slot_line_q[s];
      holders_d[s] = slot_holders_q[s];
      owned_d[s]   = slot_owned_q[s];
      lost_d[s]    = slot_lost_q[s];
      kind_d[s]    = kind_q[s];

      // a fatal walk step takes its host out of every victim
      if (clear_valid_f3 && state_q[s] == SLOT_VICTIM &&
          (slot_holders_q[s] & clear_bit) != '0) begin
        holders_d[s] = slot_holders_q[s] & ~clear_bit;
        if (slot_owned_q[s]) begin
          owned_d[s] = 1'b0;
          lost_d[s]  = 1'b1;
          kind_d[s]  = 1'b1;
        end
      end

      if (update_valid_f3 && update_slot_f3 == slot_t'(s)) begin
        holders_d[s] = update_holders_f3;
        owned_d[s]   = update_owned_f3;
        lost_d[s]    = update_lost_f3;
      end

      if (insert_valid_f3 && insert_slot_f3 == slot_t'(s)) begin
        state_d[s]   = SLOT_VICTIM;
        line_d[s]    = insert_line_f3;
        holders_d[s] = insert_holders_f3;
        owned_d[s]   = insert_owned_f3;
        lost_d[s]    = insert_lost_f3;
        kind_d[s]    = insert_kind_f3;
      end

      if (evict_valid_f3 && evict_slot_f3 == slot_t'(s)) begin
        state_d[s]     = SLOT_LEAVING;
        entry_write[s] = 1'b1;
      end

      if (release_valid_f3 && release_slot_f3 == slot_t'(s)) state_d[s] = SLOT_FREE;
      if (completed[s]) state_d[s] = SLOT_FREE;
      if (reserve_write[s] || walk_write[s]) state_d[s] = SLOT_RESERVED;
    end
  end

  // victim order
  always_comb begin
    order_tail = order_head_q;
    for (int unsigned k = 0; k < SLOT_COUNT; k++) begin
      if (k < int'(victim_count_q)) order_tail = slot_after(order_tail);
    end
    order_head_d   = evict_f1 ? slot_after(order_head_q) : order_head_q;
    victim_count_d = victim_count_q + (SLOT_W + 1)'(insert_valid_f3) - (SLOT_W + 1)'(evict_f1);
  end

  always_comb begin
    slot_t head_next;
    head_next = order_q[order_head_d];
    if (insert_valid_f3 && victim_count_q == (SLOT_W + 1)'(evict_f1)) head_next = insert_slot_f3;
    offer_d.valid = victim_count_d != '0;
    offer_d.line  = POOL_LINE_W'(line_d[head_next]);
    offer_d.lost  = kind_d[head_next];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < SLOT_COUNT; s++) state_q[s] <= SLOT_FREE;
      order_head_q   <= '0;
      victim_count_q <= '0;
      offer_q        <= '0;
    end else begin
      for (int unsigned s = 0; s < SLOT_COUNT; s++) state_q[s] <= state_d[s];
      order_head_q   <= order_head_d;
      victim_count_q <= victim_count_d;
      offer_q        <= offer_d;
    end
  end

  // contents are qualified by the state, so they need no reset
  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < SLOT_COUNT; s++) begin
      slot_line_q[s]    <= line_d[s];
      slot_holders_q[s] <= holders_d[s];
      if (entry_write[s]) entry_q[s] <= evict_entry_f3;
    end
    slot_owned_q <= owned_d;
    slot_lost_q  <= lost_d;
    kind_q       <= kind_d;
    if (insert_valid_f3) order_q[order_tail] <= insert_slot_f3;
  end

  always_comb begin
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      filter_arbiter_slots_o[h] = '0;
      for (int unsigned s = 0; s < VICTIM_SLOTS; s++) begin
        filter_arbiter_slots_o[h] = filter_arbiter_slots_o[h] +
            VICTIM_COUNT_W'(free_q[h*VICTIM_SLOTS+s]);
      end
    end
  end

  assign filter_arbiter_evict_o = offer_q;

endmodule
