module edg_ownership_watch
  import edg_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS   = 2,
    parameter  int unsigned LINE_W      = 35,
    parameter  int unsigned FILTER_SETS = 2,
    parameter  int unsigned FILTER_WAYS = 2,
    localparam int unsigned SET_W       = (FILTER_SETS > 1) ? $clog2(FILTER_SETS) : 1,
    localparam int unsigned WAY_TAG_W   = LINE_W - SET_W
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic          [   LINE_W-1:0]              watched_line,
    input grant_t                                     grant,
    input logic          [NUM_HOSTS-1:0]              fatal,
    input logic                                       step_f1,
    input logic                                       step_slot_f1,
    input walk_reason_e                               walk_reason,
    input logic          [HOST_ID_W-1:0]              walk_host,
    input logic          [POOL_EXTENT_W-1:0]          walk_extent,
    input logic          [    SET_W-1:0]              walk_set,
    input logic          [FILTER_WAYS-1:0][WAY_TAG_W-1:0] tag_f2,
    input logic          [FILTER_WAYS-1:0][NUM_HOSTS-1:0] holders_f2,
    input logic          [FILTER_WAYS-1:0]                owned_f2,
    input logic                                       slot_found_f2,
    input logic          [NUM_HOSTS-1:0]              slot_holders_f2,
    input logic                                       slot_owned_f2,
    input logic                                       slot_lost_f2,
    input logic                                       victim_f2,
    input logic          [   LINE_W-1:0]              victim_line_f2,
    input filter_plan_t                               plan
);

  localparam int unsigned EXTENT_LSB = EXTENT_OFFSET_W - (POOL_LINE_W - LINE_W);

  typedef logic [NUM_HOSTS-1:0] hosts_t;

  typedef struct packed {
    hosts_t holders;
    logic   owned;
    logic   lost;
  } line_state_t;

  typedef struct packed {
    hosts_t               snoop_inv;
    hosts_t               snoop_data;
    logic                 owner_valid;
    logic [HOST_ID_W-1:0] owner;
    logic                 poison;
    logic                 lands;
  } expected_plan_t;

  function automatic logic one_holder(hosts_t holders);
    return holders != '0 && (holders & (holders - 1'b1)) == '0;
  endfunction

  // index of the one holder of an owned line
  function automatic logic [HOST_ID_W-1:0] owner_of(hosts_t holders);
    logic [HOST_ID_W-1:0] index;
    index = '0;
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (holders[h]) index = HOST_ID_W'(h);
    end
    return index;
  endfunction

  // One row of the outcome table with the rules for fatal hosts. Snoops to a fatal holder that
  // does not own are left out of the plan, while a fatal owner is still snooped so that the
  // tracker counts its line as lost.
  function automatic void apply(input logic eviction, input opcode_e opcode,
                                input logic [HOST_ID_W-1:0] host, input hosts_t dead,
                                input line_state_t prior, output line_state_t next,
                                output expected_plan_t result);
    hosts_t  self;
    hosts_t  others;
    logic    mine;
    logic    theirs;
    opcode_e acting;

    self   = hosts_t'(1) << host;
    others = prior.holders & ~self;
    mine   = prior.owned && (prior.holders & self) != '0;
    theirs = prior.owned && !mine;
    acting = opcode;
    if ((dead & self) != '0 && (opcode == OP_RDS || opcode == OP_RDO)) acting = OP_RD;

    next  = prior;
    result = '0;
    if (theirs) result.owner = owner_of(prior.holders);

    if (eviction) begin
      result.snoop_inv   = prior.owned ? prior.holders : prior.holders & ~dead;
      result.owner_valid = prior.owned;
      result.poison      = prior.lost;
      next              = '0;
      if (prior.owned) result.owner = owner_of(prior.holders);
    end else begin
      unique case (acting)
        OP_RD, OP_RDS: begin
          if (theirs) begin
            result.snoop_data  = prior.holders;
            result.owner_valid = 1'b1;
            next.owned        = 1'b0;
            next.holders      = prior.holders & ~dead;
          end
          if (acting == OP_RDS && !mine) next.holders = next.holders | self;
          result.poison = prior.lost;
          next.lost    = 1'b0;
        end
        OP_RDO: begin
          if (!mine) begin
            result.snoop_inv   = theirs ? others : others & ~dead;
            result.owner_valid = theirs;
            next.holders      = self;
            next.owned        = 1'b1;
          end
          result.poison = prior.lost;
          next.lost    = 1'b0;
        end
        OP_WR, OP_WRM: begin
          result.snoop_inv   = theirs ? others : others & ~dead;
          result.owner_valid = theirs;
          result.poison      = acting == OP_WRM && prior.lost;
          next              = '0;
        end
        OP_WB: begin
          if ((prior.holders & self) != '0) begin
            result.lands  = prior.owned;
            next.holders = others;
            next.owned   = 1'b0;
          end
        end
        OP_EVC: begin
          if ((prior.holders & self) != '0 && (dead & self) == '0) begin
            next.holders = others;
            next.owned   = 1'b0;
          end
        end
        default: ;
      endcase
    end
    if (next.holders == '0) next.owned = 1'b0;
    if (!result.owner_valid) result.owner = '0;
  endfunction

  // lookup in F1, registered for its place in F2

  logic                 commit_f1;
  logic                 eviction_f1;
  logic                 valid_f2_q;
  logic                 commit_f2_q;
  logic                 eviction_f2_q;
  logic                 step_f2_q;
  logic                 step_slot_f2_q;
  logic [HOST_ID_W-1:0] host_f2_q;
  opcode_e              opcode_f2_q;
  logic [   LINE_W-1:0] line_f2_q;
  logic [TRACKER_ID_W-1:0] entry_f2_q;
  hosts_t               fatal_f2_q;
  walk_reason_e         reason_f2_q;
  logic [HOST_ID_W-1:0] walk_host_f2_q;
  logic [POOL_EXTENT_W-1:0] walk_extent_f2_q;
  logic [    SET_W-1:0] walk_set_f2_q;

  assign commit_f1 = grant.valid && grant.header.coherent &&
      grant.requester < REQUESTER_ID_W'(NUM_HOSTS);
  assign eviction_f1 = grant.valid && grant.requester == REQUESTER_ID_W'(NUM_HOSTS + 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_f2_q    <= 1'b0;
      commit_f2_q   <= 1'b0;
      eviction_f2_q <= 1'b0;
      step_f2_q     <= 1'b0;
    end else begin
      valid_f2_q    <= commit_f1 || eviction_f1 || step_f1;
      commit_f2_q   <= commit_f1 && !step_f1;
      eviction_f2_q <= eviction_f1 && !step_f1;
      step_f2_q     <= step_f1;
    end
    step_slot_f2_q   <= step_slot_f1;
    host_f2_q        <= grant.requester[HOST_ID_W-1:0];
    opcode_f2_q      <= grant.header.opcode;
    line_f2_q        <= grant.header.line[LINE_W-1:0];
    entry_f2_q       <= grant.entry;
    fatal_f2_q       <= fatal;
    reason_f2_q      <= walk_reason;
    walk_host_f2_q   <= walk_host;
    walk_extent_f2_q <= walk_extent;
    walk_set_f2_q    <= walk_set;
  end

  // watched line in commit order, and where it lies
  line_state_t    state_q;
  logic           in_buffer_q;
  line_state_t    state_d;
  logic           in_buffer_d;
  line_state_t    table_after;
  expected_plan_t table_plan;

  logic [    SET_W-1:0] watched_set;
  logic [WAY_TAG_W-1:0] watched_tag;
  logic                 in_set;
  hosts_t               walk_host_bit;
  logic                 lookup_watched;
  logic                 set_watched;
  logic                 way_found;
  int unsigned          way_hits;
  line_state_t          way_state;
  logic                 taken;
  logic                 qualifies;

  assign watched_set   = watched_line[SET_W-1:0];
  assign watched_tag   = watched_line[LINE_W-1:SET_W];
  assign in_set        = !in_buffer_q && state_q.holders != '0;
  assign walk_host_bit = hosts_t'(1) << walk_host_f2_q;

  assign lookup_watched = (commit_f2_q || eviction_f2_q) && line_f2_q == watched_line;
  assign set_watched = step_f2_q ? walk_set_f2_q == watched_set :
      line_f2_q[SET_W-1:0] == watched_set;

  // the watched line in the set word that F2 reads
  always_comb begin
    way_hits  = 0;
    way_state = '0;
    for (int unsigned w = 0; w < FILTER_WAYS; w++) begin
      if (holders_f2[w] != '0 && tag_f2[w] == watched_tag) begin
        way_hits++;
        way_state.holders = holders_f2[w];
        way_state.owned   = owned_f2[w];
      end
    end
    way_found = way_hits != 0;
  end

  assign taken = victim_f2 && victim_line_f2 == watched_line;

  always_comb begin
    unique case (reason_f2_q)
      WALK_RELEASE: qualifies = watched_line[EXTENT_LSB+:POOL_EXTENT_W] == walk_extent_f2_q;
      WALK_FATAL:   qualifies = state_q.owned && (state_q.holders & walk_host_bit) != '0;
      default:      qualifies = 1'b1;
    endcase
  end

  always_comb begin
    apply(eviction_f2_q, opcode_f2_q, host_f2_q, fatal_f2_q, state_q, table_after, table_plan);
    state_d     = state_q;
    in_buffer_d = in_buffer_q;

    if (valid_f2_q && lookup_watched) begin
      state_d = table_after;
      if (eviction_f2_q) in_buffer_d = 1'b0;
    end else if (valid_f2_q && commit_f2_q && taken) begin
      in_buffer_d = 1'b1;
    end else if (valid_f2_q && step_f2_q && step_slot_f2_q) begin
      // a fatal walk takes its host out of the buffer, where an owned line becomes lost
      if (in_buffer_q && reason_f2_q == WALK_FATAL && (state_q.holders & walk_host_bit) != '0) begin
        state_d.holders = state_q.holders & ~walk_host_bit;
        if (state_q.owned) begin
          state_d.owned = 1'b0;
          state_d.lost  = 1'b1;
        end
      end
      if (in_set && set_watched) begin
        if (reason_f2_q == WALK_FATAL && !state_q.owned) begin
          state_d.holders = state_q.holders & ~walk_host_bit;
        end
        if (taken) begin
          in_buffer_d = 1'b1;
          if (reason_f2_q == WALK_FATAL) state_d = '{holders: '0, owned: 1'b0, lost: 1'b1};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= '0;
      in_buffer_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      in_buffer_q <= in_buffer_d;
    end
  end

  // expected plan, compared at the end of F3
  logic           expect_f3_q;
  logic           expect_eviction_f3_q;
  logic [TRACKER_ID_W-1:0] expect_entry_f3_q;
  expected_plan_t expect_plan_f3_q;

  always_ff @(posedge clk) begin
    if (!rst_n) expect_f3_q <= 1'b0;
    else expect_f3_q <= valid_f2_q && lookup_watched;
    expect_eviction_f3_q <= eviction_f2_q;
    expect_entry_f3_q    <= entry_f2_q;
    expect_plan_f3_q     <= table_plan;
  end

  snoop_e [MAX_HOSTS-1:0] snoop_expected;

  always_comb begin
    snoop_expected = '{default: SNOOP_NONE};
    for (int unsigned h = 0; h < NUM_HOSTS; h++) begin
      if (expect_plan_f3_q.snoop_data[h]) snoop_expected[h] = SNOOP_DATA;
      else if (expect_plan_f3_q.snoop_inv[h]) snoop_expected[h] = SNOOP_INV;
    end
  end

  always_comb begin
    if (rst_n) begin
      // the sequential state never has an owner and another holder
      a_model_one_owner : assert (!state_q.owned || one_holder(state_q.holders));
      a_model_lost_unheld : assert (!state_q.lost || (in_buffer_q && state_q.holders == '0));

      // what F2 reads for the watched line is the state in commit order
      if (valid_f2_q && (lookup_watched || (step_f2_q && step_slot_f2_q)) && set_watched &&
          !eviction_f2_q) begin
        a_way_one_hit : assert (way_hits <= 1);
        a_way_found : assert (way_found == in_set);
        if (in_set) a_way_state : assert (way_state == state_q);
      end
      if (valid_f2_q && lookup_watched && !way_found) begin
        a_buffer_found : assert (slot_found_f2 == in_buffer_q);
        if (in_buffer_q) begin
          a_buffer_state :
          assert (slot_holders_f2 == state_q.holders && slot_owned_f2 == state_q.owned &&
                  slot_lost_f2 == state_q.lost);
        end
      end
      if (valid_f2_q && eviction_f2_q && line_f2_q == watched_line) begin
        a_evicted_from_buffer : assert (in_buffer_q);
      end

      // a victim is the watched line only where the walk or the replacement may take it
      if (valid_f2_q && taken) begin
        a_victim_placed : assert (in_set && set_watched && !lookup_watched);
        if (step_f2_q) a_victim_qualifies : assert (step_slot_f2_q && qualifies);
      end
      if (valid_f2_q && step_f2_q && step_slot_f2_q && in_set && set_watched && qualifies) begin
        a_step_takes_victim : assert (victim_f2);
      end

      // plan of a lookup of the watched line
      if (expect_f3_q) begin
        a_plan_valid : assert (plan.valid && plan.eviction == expect_eviction_f3_q &&
                               plan.entry == expect_entry_f3_q);
        a_plan_snoops : assert (plan.snoop == snoop_expected);
        a_plan_owner :
        assert (plan.owner_valid == expect_plan_f3_q.owner_valid &&
                (!plan.owner_valid || plan.owner == expect_plan_f3_q.owner));
        a_plan_poison : assert (plan.poison == expect_plan_f3_q.poison);
        a_plan_lands : assert (plan.lands == expect_plan_f3_q.lands);
      end

      // an owned line snooped away, made a victim and evicted
      c_owner_snooped :
      cover (expect_f3_q && !expect_eviction_f3_q && expect_plan_f3_q.owner_valid);
      c_owned_victim : cover (valid_f2_q && commit_f2_q && taken && state_q.owned);
      c_owned_evicted : cover (expect_f3_q && expect_eviction_f3_q && expect_plan_f3_q.owner_valid);
      c_lost_poisoned : cover (expect_f3_q && !expect_eviction_f3_q && expect_plan_f3_q.poison);
    end
  end

endmodule
