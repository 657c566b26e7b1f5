module edg_filter_bench
  import edg_pkg::*;
  import edg_filter_model_pkg::*;
#(
    parameter int unsigned FILTER_SETS = 256,
    parameter int unsigned FILTER_WAYS = 4,
    parameter int unsigned NUM_HOSTS   = 2,
    parameter string       LABEL       = "build"
) (
    output logic        done,
    output int unsigned errors,
    output int unsigned checks,
    output int unsigned cover_missed
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned LINE_W = 36;
  localparam int unsigned EXTENT_SHIFT = 24;
  localparam int unsigned ENTRIES = 256;
  localparam int unsigned PLAN_DELAY = 2;
  localparam int unsigned DONE_DELAY = 3;

  // a walk's emptiness is registered in its first cycle and judged in the next
  localparam int unsigned CHECK_DELAY = 2;
  localparam int unsigned HISTORY = 8;

  // the filter clears its sets during the 2048 cycles of the map clear after reset
  localparam int unsigned CLEAR_CYCLES = 2048;
  localparam int unsigned WAIT_LIMIT = 8 * FILTER_SETS * FILTER_WAYS + 4000;
  localparam int unsigned WALK_STALL_LIMIT = 16;
  localparam int unsigned ROWS = 27;
  localparam int unsigned PRINT_LIMIT = 12;
  localparam int unsigned ERROR_LIMIT = 400;
  localparam int unsigned RANDOM_PHASES = 8;
  localparam int unsigned PHASE_LOOKUPS = 20000;

  typedef logic [LINE_W-1:0] line_t;

  // lookup from F1 to the end of F3
  typedef struct {
    bit    eviction;
    bit    walk;
    int    entry;
    int    host;
    int    opcode;
    line_t line;
    int    snoop_inv;
    int    snoop_data;
    bit    owner_valid;
    int    owner;
    bit    poison_write;
    bit    lands;
    bit    victim;
    line_t victim_line;
    int    victim_host;
    int    victim_index;
    int    reserved;
    bit    release_slot;
    int    walks_ended;
    bit    paused;
    bit    hit;
    int    row;
    int    cycle;
  } lookup_t;

  typedef struct {
    int    cycle;
    int    host;
    int    index;
    int    entry;
    line_t line;
  } leaving_t;

  // A fatal walk is done in a known cycle. The others are done in the cycle after the first one,
  // from the earliest on, in which the buffer as the unit holds it has none of their victims
  // and no eviction of one is in flight.
  typedef struct {
    int              reason;
    int              host;
    longint unsigned extent;
    int              earliest;
    bit              after_previous;
  } pending_done_t;

  // plan written from the outcome table
  typedef struct {
    bit    active;
    bit    eviction;
    line_t line;
    int    snoop_inv;
    int    snoop_data;
    bit    owner_valid;
    int    owner;
    bit    poison_write;
    bit    lands;
    int    holders_after;
    bit    owned_after;
  } table_plan_t;

  localparam int ROW_NONE = -1;

  string row_name[ROWS] = '{
      "RD absent or shared",
      "RD owned by B",
      "RD owned by A",
      "WR absent",
      "WR shared",
      "WR owned by B",
      "WR owned by A",
      "WRM absent",
      "WRM shared",
      "WRM owned by B",
      "WRM owned by A",
      "RDS absent",
      "RDS shared",
      "RDS owned by B",
      "RDS owned by A",
      "RDO absent",
      "RDO shared",
      "RDO owned by B",
      "RDO owned by A",
      "WB owned by A",
      "WB shared, A a holder",
      "WB any other",
      "EVC A a holder",
      "EVC any other",
      "eviction absent",
      "eviction shared",
      "eviction owned"
  };

  typedef enum int {
    COVER_WALK_RELEASE,
    COVER_WALK_FATAL,
    COVER_WALK_CAPTURE,
    COVER_WALK_REPLAY,
    COVER_WALK_PAUSED,
    COVER_WALK_SECOND_LINE,
    COVER_WALK_EMPTY,
    COVER_FATAL_BUFFER_CLEARED,
    COVER_DR27_INSERT_N1,
    COVER_DR27_INSERT_N2,
    COVER_EVICTION_N1,
    COVER_EVICTION_N2,
    COVER_DR32_HOLD_BESIDE_HITS,
    COVER_BUFFER_FULL,
    COVER_RACE_WITH_WALK,
    COVER_POISON_WRITE,
    COVER_LOOKUP_AFTER_CLEAR,
    COVER_RELEASE_HELD,
    COVER_COUNT
  } cover_e;

  string cover_name[COVER_COUNT] = '{
      "walk reason release",
      "walk reason fatal host",
      "walk reason capture start",
      "walk reason replay start",
      "walk paused for a slot",
      "walk takes a second line of a set",
      "walk on an empty filter",
      "fatal walk clears the host from a shared victim",
      "DR27 request to a victim line at n+1",
      "DR27 request to a victim line at n+2",
      "request to an evicted line at n+1",
      "request to an evicted line at n+2",
      "DR32 a host held by its slots while others hit",
      "victim buffer full",
      "commit between two walk steps",
      "poison write of a lost line",
      "lookup in the first cycle after the clear",
      "release walk held while replay is active"
  };

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // unit under test, one channel, so the channel line is the pool line

  grant_t                                   grant;
  complete_t                                evicted;
  walk_start_t                              start;
  logic           [NUM_HOSTS-1:0]           fatal_hosts;
  logic                                     replay_active;
  reverse_write_t                           reverse;
  logic [NUM_HOSTS-1:0][VICTIM_COUNT_W-1:0] slots;
  victim_offer_t                            offer;
  walk_slot_t                               walk_out;
  logic                                     walk_request;
  walk_done_t                               done_out;
  logic                                     walk_done;
  walk_status_t                             walk_status;
  filter_plan_t                             plan;
  filter_event_t                            events;

  edg_filter #(
      .NUM_HOSTS   (NUM_HOSTS),
      .NUM_CHANNELS(1),
      .CHANNEL     (0),
      .TRACKERS    (ENTRIES),
      .FILTER_SETS (FILTER_SETS),
      .FILTER_WAYS (FILTER_WAYS)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .arbiter_filter_grant_i  (grant),
      .ingress_filter_fatal_i  (fatal_hosts),
      .walk_filter_start_i     (start),
      .replay_filter_active_i  (replay_active),
      .tracker_filter_evicted_i(evicted),
      .extent_filter_reverse_i (reverse),
      .filter_arbiter_slots_o  (slots),
      .filter_arbiter_evict_o  (offer),
      .filter_arbiter_walk_o   (walk_out),
      .filter_tracker_plan_o   (plan),
      .filter_walk_done_o      (done_out),
      .filter_walk_status_o    (walk_status),
      .filter_regs_event_o     (events)
  );

  assign walk_request = walk_out.step;
  assign walk_done    = done_out.valid;

  logic                 offer_valid;
  line_t                offer_line;
  logic                 plan_valid;
  logic [7:0]           plan_entry;
  logic [NUM_HOSTS-1:0] plan_snoop_inv;
  logic [NUM_HOSTS-1:0] plan_snoop_data;
  logic                 plan_owner_valid;
  logic [2:0]           plan_owner;
  logic                 plan_poison_write;
  logic                 plan_lands;
  logic                 plan_snoop_bad;

  assign offer_valid       = offer.valid;
  assign offer_line        = offer.line;
  assign plan_valid        = plan.valid;
  assign plan_entry        = plan.entry;
  assign plan_owner_valid  = plan.owner_valid;
  assign plan_owner        = plan.owner;
  assign plan_poison_write = plan.poison;
  assign plan_lands        = plan.lands;

  // snoop codes per host
  always_comb begin
    plan_snoop_bad = 1'b0;
    for (int x = 0; x < MAX_HOSTS; x++) begin
      if (x < NUM_HOSTS) begin
        plan_snoop_inv[x]  = plan.snoop[x] == SNOOP_INV;
        plan_snoop_data[x] = plan.snoop[x] == SNOOP_DATA;
      end
      if (plan.snoop[x] != SNOOP_NONE && (x >= NUM_HOSTS || plan.snoop[x] > SNOOP_DATA)) begin
        plan_snoop_bad = 1'b1;
      end
    end
  end

  // bench state

  chandle      model;
  int          cycle;
  int unsigned case_errors;
  int unsigned passed;
  int unsigned failed;
  string       case_name;
  int unsigned row_hits          [ROWS];
  int unsigned cover_hits        [COVER_COUNT];
  int unsigned lookups_checked;
  int unsigned slots_checked;
  int unsigned table_checked;
  int unsigned table_expected;
  table_plan_t table_plan;
  bit          in_reset;

  lookup_t     flight            [$];
  leaving_t    leaving           [$];
  line_t       offered           [$];
  line_t       evicted_order     [$];
  int          entry_next;
  int          fatal_mask;

  // request wanted by the case
  bit          want_pick;
  bit          want_eviction;
  int          want_host;
  int          want_opcode;
  line_t       want_line;
  bit          picked;

  // registered grant for the next F1
  bit          next_valid;
  bit          next_eviction;
  int          next_host;
  int          next_opcode;
  line_t       next_line;
  int          last_pick_cycle;
  int          last_eviction_pick;

  bit          evict_when_held;
  bit          hold_completions;
  int          complete_delay;
  int          complete_spread;

  // registered outputs expected in this cycle
  int          expected_free     [NUM_HOSTS];
  int          expected_needs;
  int          waiting_host;
  bit          expected_offer_valid;
  line_t       expected_offer_line;

  // walks
  bit          step_next;
  bit          step_granted;
  int          last_request;
  int          walk_quiet;
  pending_done_t pending_done    [$];
  pending_done_t started         [$];
  bit          clear_before;
  bit          replay_hold;
  bit          release_held;
  int          release_held_extent;
  bit          clear_now;
  bit          walking_before;
  int          reason_before;
  int          reverse_index     [2];
  int          walk_set_before;
  bit          start_pending;
  bit          start_registered;
  bit          replay_driven_before;

  // A completion frees its slot at the end of its cycle, after the walk's reservation, which
  // the unit makes without it.
  leaving_t    completion;
  bit          completing;
  int          start_values      [3];

  // recent lookups for the race cover points
  line_t       recent_victim     [HISTORY];
  bit          recent_victim_ok  [HISTORY];
  line_t       recent_evicted    [HISTORY];
  bit          recent_evicted_ok [HISTORY];
  int          recent_hit_host   [HISTORY];
  int          clear_cycle;

  function automatic void fail(string text);
    case_errors++;
    if (case_errors <= PRINT_LIMIT) begin
      $display("%s %0d ERROR [%s] %s", LABEL, cycle, case_name, text);
    end
    if (errors + case_errors >= ERROR_LIMIT) begin
      $fatal(1, "%s: %0d errors, the bench stops", LABEL, errors + case_errors);
    end
  endfunction

  function automatic void expect_that(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  function automatic int host_bit(int host);
    return 1 << host;
  endfunction

  function automatic bit is_reader(int opcode);
    return opcode == FILTER_RDS || opcode == FILTER_RDO;
  endfunction

  function automatic line_t make_line(int set, int tag);
    return line_t'(tag) * line_t'(FILTER_SETS) + line_t'(set);
  endfunction

  function automatic line_t extent_line(int extent, int set, int tag);
    return (line_t'(extent) << EXTENT_SHIFT) | make_line(set, tag);
  endfunction

  function automatic int history_index(int at);
    return ((at % HISTORY) + HISTORY) % HISTORY;
  endfunction

  function automatic bit walking();
    return edg_filter_model_walks(model) != 0;
  endfunction

  // outcome row from the state before
  function automatic int row_of(bit eviction, int host, int opcode, int holders, bit owned);
    bit a_holds;
    bit owned_by_a;
    bit owned_by_other;
    bit shared;
    if (eviction) begin
      if (holders == 0) return 24;
      return owned ? 26 : 25;
    end
    a_holds        = (holders & host_bit(host)) != 0;
    owned_by_a     = owned && a_holds;
    owned_by_other = owned && !a_holds;
    shared         = !owned && holders != 0;
    case (opcode)
      FILTER_RD:  return owned_by_other ? 1 : (owned_by_a ? 2 : 0);
      FILTER_WR:  return owned_by_other ? 5 : (owned_by_a ? 6 : (shared ? 4 : 3));
      FILTER_WRM: return owned_by_other ? 9 : (owned_by_a ? 10 : (shared ? 8 : 7));
      FILTER_RDS: return owned_by_other ? 13 : (owned_by_a ? 14 : (shared ? 12 : 11));
      FILTER_RDO: return owned_by_other ? 17 : (owned_by_a ? 18 : (shared ? 16 : 15));
      FILTER_WB:  return owned_by_a ? 19 : ((shared && a_holds) ? 20 : 21);
      FILTER_EVC: return a_holds ? 22 : 23;
      default:    return ROW_NONE;
    endcase
  endfunction

  // reference model in lookup order

  function automatic lookup_t plan_of_model(bit eviction, bit walk);
    lookup_t         l;
    int              snoop_inv;
    int              snoop_data;
    int              owner_valid;
    int              owner;
    int              write_back;
    int              poison_write;
    int              lands;
    int              hit;
    int              made;
    longint unsigned victim_line;
    int              victim_holders;
    int              victim_owned;
    int              victim_host;
    int              victim_index;
    int              holders;
    int              owned;
    int              place;
    int              released;
    int              walks_ended;
    int              paused;
    edg_filter_model_plan(model, snoop_inv, snoop_data, owner_valid, owner, write_back,
                          poison_write, lands, hit);
    edg_filter_model_plan_victim(model, made, victim_line, victim_holders, victim_owned,
                                 victim_host, victim_index);
    edg_filter_model_plan_state(model, holders, owned, place, released, walks_ended, paused);
    l              = '{default: 0};
    l.eviction     = eviction;
    l.walk         = walk;
    l.snoop_inv    = snoop_inv;
    l.snoop_data   = snoop_data;
    l.owner_valid  = owner_valid != 0;
    l.owner        = owner;
    l.poison_write = poison_write != 0;
    l.lands        = lands != 0;
    l.victim       = made != 0 && !eviction;
    l.victim_line  = line_t'(victim_line);
    l.victim_host  = victim_host;
    l.victim_index = victim_index;
    l.release_slot = released != 0;
    l.walks_ended  = walks_ended;
    l.paused       = paused != 0;
    l.hit          = hit != 0;
    l.reserved     = -1;
    l.row          = ROW_NONE;
    l.cycle        = cycle;
    return l;
  endfunction

  function automatic void check_table(lookup_t l, line_t line, bit eviction);
    int holders;
    int owned;
    int place;
    int released;
    int walks_ended;
    int paused;
    if (!table_plan.active || table_plan.line != line || table_plan.eviction != eviction) return;
    edg_filter_model_plan_state(model, holders, owned, place, released, walks_ended, paused);
    table_plan.active = 1'b0;
    table_checked++;
    expect_that(l.snoop_inv == table_plan.snoop_inv && l.snoop_data == table_plan.snoop_data
                && l.owner_valid == table_plan.owner_valid
                && (!l.owner_valid || l.owner == table_plan.owner)
                && l.poison_write == table_plan.poison_write && l.lands == table_plan.lands
                && holders == table_plan.holders_after && (owned != 0) == table_plan.owned_after,
                $sformatf({"reference model against the table, line %h: inv %b data %b owner %0b/%0d ",
                           "poison %0b lands %0b after %b/%0b, table inv %b data %b owner %0b/%0d ",
                           "poison %0b lands %0b after %b/%0b"}, line, l.snoop_inv, l.snoop_data,
                          l.owner_valid, l.owner, l.poison_write, l.lands, holders, owned,
                          table_plan.snoop_inv, table_plan.snoop_data, table_plan.owner_valid,
                          table_plan.owner, table_plan.poison_write, table_plan.lands,
                          table_plan.holders_after, table_plan.owned_after));
  endfunction

  function automatic lookup_t model_commit(int host, int opcode, line_t line);
    lookup_t l;
    int      holders;
    int      owned;
    int      poison;
    int      row;
    int      index;
    index = -1;
    edg_filter_model_set_fatal(model, fatal_mask);
    if (is_reader(opcode)) index = edg_filter_model_reserve(model, host);
    void'(edg_filter_model_line_state(model, line, holders, owned, poison));
    row = row_of(1'b0, host, opcode, holders, owned != 0);
    edg_filter_model_commit(model, host, opcode, line, index);
    l = plan_of_model(1'b0, 1'b0);
    check_table(l, line, 1'b0);
    l.host     = host;
    l.opcode   = opcode;
    l.line     = line;
    l.row      = row;
    l.reserved = index;
    return l;
  endfunction

  function automatic lookup_t model_eviction(line_t line);
    lookup_t         l;
    longint unsigned taken;
    int              holders;
    int              owned;
    int              poison;
    int              row;
    edg_filter_model_set_fatal(model, fatal_mask);
    void'(edg_filter_model_line_state(model, line, holders, owned, poison));
    row = row_of(1'b1, 0, 0, holders, owned != 0);
    void'(edg_filter_model_eviction(model, taken));
    l = plan_of_model(1'b1, 1'b0);
    check_table(l, line, 1'b1);
    l.line = line;
    l.row  = row;
    expect_that(line_t'(taken) == line, $sformatf("eviction granted for line %h, the oldest victim is %h",
                                                  line, line_t'(taken)));
    return l;
  endfunction

  function automatic bit victims_coming();
    if (next_valid && !next_eviction) return 1'b1;
    foreach (flight[i]) begin
      if (flight[i].victim) return 1'b1;
    end
    return offered.size() > ((next_valid && next_eviction) ? 1 : 0);
  endfunction

  // driving and checking

  task automatic drive_idle();
    grant         = '0;
    evicted       = '0;
    start         = '0;
    reverse       = '0;
    replay_active = replay_hold;
    fatal_hosts   = NUM_HOSTS'(fatal_mask);
  endtask

  task automatic snapshot();
    for (int x = 0; x < NUM_HOSTS; x++) expected_free[x] = edg_filter_model_free_slots(model, x);
    expected_needs       = walking() ? edg_filter_model_walk_needs(model) : -1;
    // a paused walk holds no host, it waits while no slot that it may take is free
    waiting_host = -1;
    if (expected_needs >= 0 && expected_free[expected_needs] == 0) waiting_host = expected_needs;

    expected_offer_valid = offered.size() != 0;
    expected_offer_line  = offered.size() != 0 ? offered[0] : '0;
  endtask

  // The offer is registered and still shows a victim taken by the grant in F1, so evictions
  // are picked at most every other cycle. A reading pick also counts the reservation of the
  // grant in F1, which the registered slot counts of this cycle do not show yet.
  function automatic bit may_pick(bit eviction, int host, int opcode);
    int free;
    if (in_reset || walk_request) return 1'b0;
    if ((walking() || walk_out.walking) && last_pick_cycle == cycle - 1) return 1'b0;
    if (eviction) return offer_valid && last_eviction_pick != cycle - 1;
    if (!is_reader(opcode)) return 1'b1;
    free = int'(slots[host]);
    if (grant.valid && int'(grant.requester) == host && is_reader(int'(grant.header.opcode))) begin
      free--;
    end
    return free > 0;
  endfunction

  task automatic pick_eviction();
    next_valid         = 1'b1;
    next_eviction      = 1'b1;
    next_host          = 0;
    next_opcode        = 0;
    next_line          = offer_line;
    last_pick_cycle    = cycle;
    last_eviction_pick = cycle;
  endtask

  task automatic drive_cycle();
    lookup_t l;
    drive_idle();

    // grant in F1
    if (next_valid) begin
      grant.valid           = 1'b1;
      grant.requester       = REQUESTER_ID_W'(next_eviction ? NUM_HOSTS + 1 : next_host);
      grant.header.opcode   = next_eviction ? OP_EVICT : opcode_e'(next_opcode);
      grant.header.line     = next_line;
      grant.header.coherent = 1'b1;
      grant.header.lost     = next_eviction && offer.lost;
      grant.first_class     = next_eviction;
      grant.entry           = 8'(entry_next);
      if (next_eviction) begin
        l = model_eviction(next_line);
        if (offered.size() != 0) void'(offered.pop_front());
        evicted_order.push_back(next_line);
        recent_evicted[history_index(cycle)]    = next_line;
        recent_evicted_ok[history_index(cycle)] = 1'b1;
      end else begin
        l = model_commit(next_host, next_opcode, next_line);
        note_races(next_host, next_line, l.row);
        if (l.victim) begin
          recent_victim[history_index(cycle)]    = l.victim_line;
          recent_victim_ok[history_index(cycle)] = 1'b1;
        end
      end
      l.entry    = entry_next;
      entry_next = (entry_next + 1) % ENTRIES;
      flight.push_back(l);
      if (walking()) cover_hits[COVER_RACE_WITH_WALK]++;
      if (cycle == clear_cycle) cover_hits[COVER_LOOKUP_AFTER_CLEAR]++;
    end else begin
      recent_victim_ok[history_index(cycle)]  = 1'b0;
      recent_evicted_ok[history_index(cycle)] = 1'b0;
      recent_hit_host[history_index(cycle)]   = -1;
    end
    step_granted = step_next && next_valid;
    next_valid   = 1'b0;

    // pick
    picked = 1'b0;
    if (want_pick) begin
      if (may_pick(want_eviction, want_host, want_opcode)) begin
        if (want_eviction) begin
          pick_eviction();
        end else begin
          next_valid      = 1'b1;
          next_eviction   = 1'b0;
          next_host       = want_host;
          next_opcode     = want_opcode;
          next_line       = want_line;
          last_pick_cycle = cycle;
          expect_that(!(is_reader(want_opcode) && want_host == waiting_host), $sformatf(
                      "host %0d granted an RDS or RDO while the walk waits for its slot",
                      want_host));
        end
        picked    = 1'b1;
        want_pick = 1'b0;
      end else if (evict_when_held && !want_eviction && is_reader(want_opcode)
                   && may_pick(1'b1, 0, 0)) begin
        pick_eviction();
      end
    end

    // eviction completion
    if (!hold_completions && leaving.size() != 0 && leaving[0].cycle <= cycle) begin
      evicted.valid = 1'b1;
      evicted.entry = 8'(leaving[0].entry);
      completion    = leaving.pop_front();
      completing    = 1'b1;
    end

    // a release started during replay becomes ready when the replay ends
    if (release_held && !replay_hold && !replay_driven_before) begin
      int ended;
      release_held = 1'b0;
      expect_done(started, REASON_RELEASE, 0, longint'(release_held_extent), 0, 1'b0);
      ended = edg_filter_model_walk_start(model, REASON_RELEASE, 0, longint'(release_held_extent));
      for (int k = 0; k < ended; k++) begin
        walk_ended(cycle + CHECK_DELAY, k != 0 || pending_done.size() != 0);
      end
    end

    // walk start
    if (start_pending && start_values[0] == REASON_RELEASE && replay_hold) begin
      start.coherent_release = 1'b1;
      start.extent           = POOL_EXTENT_W'(start_values[2]);
      release_held           = 1'b1;
      release_held_extent    = start_values[2];
      start_pending          = 1'b0;
      cover_hits[COVER_RELEASE_HELD]++;
    end
    // the unit registers a start, so the walk takes its place one cycle later
    if (start_registered) begin
      int ended;
      start_registered = 1'b0;
      expect_done(started, start_values[0], start_values[1], longint'(start_values[2]), 0, 1'b0);
      ended = edg_filter_model_walk_start(model, start_values[0], start_values[1],
                                          longint'(start_values[2]));
      for (int k = 0; k < ended; k++) begin
        walk_ended(cycle + CHECK_DELAY, k != 0 || pending_done.size() != 0);
      end
      if (ended != 0) cover_hits[COVER_WALK_EMPTY]++;
    end
    if (start_pending) begin
      case (start_values[0])
        REASON_RELEASE: begin
          start.coherent_release = 1'b1;
          start.extent           = POOL_EXTENT_W'(start_values[2]);
        end
        REASON_FATAL: start.fatal[start_values[1]] = 1'b1;
        REASON_CAPTURE: start.capture = 1'b1;
        default: start.replay = 1'b1;
      endcase
      start_pending    = 1'b0;
      start_registered = 1'b1;
    end
    replay_driven_before = replay_active;
  endtask

  function automatic void expect_done(ref pending_done_t list[$], input int reason, int host,
                                      longint unsigned extent, int earliest, bit after_previous);
    pending_done_t d;
    d.reason         = reason;
    d.host           = reason == REASON_FATAL ? host : 0;
    d.extent         = extent;
    d.earliest       = earliest;
    d.after_previous = after_previous;
    list.push_back(d);
  endfunction

  // the oldest started walk has ended in the model
  function automatic void walk_ended(int earliest, bit after_previous);
    pending_done_t d;
    if (started.size() == 0) begin
      fail("a walk ended that was never started");
      return;
    end
    d = started.pop_front();
    expect_done(pending_done, d.reason, d.host, d.extent, earliest, after_previous);
  endfunction

  // buffer as the unit holds it, victims made at F3 and evictions leaving at F3
  function automatic bit buffer_clear(pending_done_t d);
    bit all;
    all = d.reason != REASON_RELEASE;
    foreach (offered[i]) begin
      if (all || (offered[i] >> EXTENT_SHIFT) == d.extent) return 1'b0;
    end
    foreach (flight[i]) begin
      if (flight[i].eviction && (all || (flight[i].line >> EXTENT_SHIFT) == d.extent)) return 1'b0;
    end
    foreach (leaving[i]) begin
      if (all || (leaving[i].line >> EXTENT_SHIFT) == d.extent) return 1'b0;
    end
    return 1'b1;
  endfunction

  // races with a victim or an eviction one or two cycles before
  function automatic void note_races(int host, line_t line, int row);
    for (int back = 1; back <= 2; back++) begin
      int at;
      at = history_index(cycle - back);
      if (recent_victim_ok[at] && recent_victim[at] == line) begin
        cover_hits[back == 1 ? COVER_DR27_INSERT_N1 : COVER_DR27_INSERT_N2]++;
      end
      if (recent_evicted_ok[at] && recent_evicted[at] == line) begin
        cover_hits[back == 1 ? COVER_EVICTION_N1 : COVER_EVICTION_N2]++;
      end
    end
    recent_hit_host[history_index(cycle)] = (row == 12 || row == 14 || row == 18) ? host : -1;
  endfunction

  // A step is applied after the grant reservation, the release at F3 and the completion of its
  // cycle, so it pauses only when its victim's host has no slot left at the end of the cycle.
  task automatic walk_at_f1(bit granted);
    lookup_t l;
    int      reason;
    step_next = 1'b0;
    expect_that(!granted, "walk step and a grant in one F1");
    reason = edg_filter_model_walk_reason(model);
    if (reason == REASON_NONE) begin
      fail("walk step with no walk running");
      return;
    end
    walk_set_before = edg_filter_model_walk_set(model);
    void'(edg_filter_model_walk_step(model));
    l          = plan_of_model(1'b0, 1'b1);
    l.entry    = -1;
    l.host     = l.victim_host;
    l.reserved = l.victim_index;
    flight.push_back(l);
    for (int k = 0; k < l.walks_ended; k++) walk_ended(cycle + DONE_DELAY, k != 0);
    if (l.paused) cover_hits[COVER_WALK_PAUSED]++;
    if (l.victim) begin
      cover_hits[COVER_WALK_RELEASE+reason-1]++;
      if (edg_filter_model_walk_set(model) == walk_set_before) begin
        cover_hits[COVER_WALK_SECOND_LINE]++;
      end
    end
  endtask

  // plan at the end of F3
  task automatic check_plan();
    lookup_t l;
    string   what;
    if (flight.size() == 0 || flight[0].cycle + PLAN_DELAY != cycle) begin
      expect_that(!plan_valid, $sformatf("plan for entry %0d with no lookup ending F3", plan_entry));
      expect_that(events == '0, "counter event with no lookup ending F3");
      return;
    end
    l = flight.pop_front();
    lookups_checked++;
    if (l.row != ROW_NONE) row_hits[l.row]++;
    if (l.poison_write) cover_hits[COVER_POISON_WRITE]++;
    if (l.release_slot) edg_filter_model_release(model, l.host, l.reserved);
    if (l.victim) offered.push_back(l.victim_line);
    if (l.eviction) begin
      leaving_t e;
      e.cycle = cycle + complete_delay + (complete_spread > 0 ? $urandom_range(complete_spread) : 0);
      e.entry = l.entry;
      e.host  = l.victim_host;
      e.index = l.victim_index;
      e.line  = l.line;
      leaving.push_back(e);
    end
    expect_that(events.lookup == !l.walk && events.eviction == l.eviction
                && events.victim == l.victim && events.hit == (!l.walk && !l.eviction && l.hit),
                $sformatf({"counter events lookup %0b hit %0b victim %0b eviction %0b, ",
                           "expected %0b %0b %0b %0b"},
                events.lookup, events.hit, events.victim, events.eviction, !l.walk,
                !l.walk && !l.eviction && l.hit, l.victim, l.eviction));
    if (l.walk) begin
      expect_that(!plan_valid, "walk step hands a plan to the tracker");
      return;
    end

    what = l.eviction ? $sformatf("eviction of %h", l.line) :
        $sformatf("host %0d opcode %0d line %h", l.host, l.opcode, l.line);
    expect_that(plan_valid, {"no plan at the end of F3 for ", what});
    if (!plan_valid) return;
    expect_that(!plan_snoop_bad, $sformatf("%s: snoop codes %h name no snoop or no host", what,
                                           plan.snoop));
    expect_that(plan_entry == 8'(l.entry), $sformatf("%s: plan for entry %0d, expected %0d", what,
                                                     plan_entry, l.entry));
    expect_that(plan.eviction == l.eviction, $sformatf("%s: eviction flag %0b", what,
                                                       plan.eviction));
    expect_that(plan.host_index == EXTENT_INDEX_W'(reverse_index[int'(l.line >> EXTENT_SHIFT)]),
                $sformatf("%s: host extent index %h, expected %h", what, plan.host_index,
                          reverse_index[int'(l.line >> EXTENT_SHIFT)]));
    expect_that(plan_snoop_inv == NUM_HOSTS'(l.snoop_inv), $sformatf(
                "%s: SNP_INV to %b, expected %b", what, plan_snoop_inv, NUM_HOSTS'(l.snoop_inv)));
    expect_that(plan_snoop_data == NUM_HOSTS'(l.snoop_data), $sformatf(
                "%s: SNP_DATA to %b, expected %b", what, plan_snoop_data, NUM_HOSTS'(l.snoop_data)));
    expect_that(plan_owner_valid == l.owner_valid, $sformatf(
                "%s: owner valid %0b, expected %0b", what, plan_owner_valid, l.owner_valid));
    if (l.owner_valid && plan_owner_valid) begin
      expect_that(plan_owner == 3'(l.owner), $sformatf("%s: owner %0d, expected %0d", what,
                                                       plan_owner, l.owner));
    end else begin
      expect_that(plan_owner == '0, $sformatf("%s: owner %0d without an owner", what, plan_owner));
    end
    expect_that(plan_poison_write == l.poison_write, $sformatf(
                "%s: poison write %0b, expected %0b", what, plan_poison_write, l.poison_write));
    expect_that(plan_lands == l.lands, $sformatf("%s: WB lands %0b, expected %0b", what, plan_lands,
                                                 l.lands));
  endtask

  // The walk's reservation is made in the cycle of its request, so the counts are exact.
  task automatic check_slots();
    for (int x = 0; x < NUM_HOSTS; x++) begin
      slots_checked++;
      if (x == waiting_host) begin
        expect_that(slots[x] == 0, $sformatf("host %0d has a free slot while the walk waits for it",
                                             x));
        continue;
      end
      expect_that(int'(slots[x]) == expected_free[x], $sformatf(
                  "host %0d has %0d free slots, expected %0d", x, slots[x], expected_free[x]));
      if (slots[x] == 0 && expected_free[x] == 0) begin
        for (int y = 0; y < NUM_HOSTS; y++) begin
          if (y != x && recent_hit_host[history_index(cycle - 1)] == y) begin
            cover_hits[COVER_DR32_HOLD_BESIDE_HITS]++;
          end
        end
      end
    end
    if (edg_filter_model_victims(model) == SLOTS * NUM_HOSTS) cover_hits[COVER_BUFFER_FULL]++;
  endtask

  task automatic check_offer();
    expect_that(offer_valid == expected_offer_valid, $sformatf(
                "eviction offer valid %0b, expected %0b", offer_valid, expected_offer_valid));
    if (offer_valid && expected_offer_valid) begin
      expect_that(offer_line == expected_offer_line, $sformatf(
                  "eviction offer of line %h, expected %h", offer_line, expected_offer_line));
    end
  endtask

  // walk requests, stalls and done
  task automatic check_walk();
    int needs;
    if (walk_request) begin
      expect_that(last_request != cycle - 1, "walk asks for F1 in two consecutive cycles");
      expect_that(walking(), "walk asks for F1 with no walk running");
      expect_that(walk_out.walking, "walk step asked for without walking");
      last_request = cycle;
      step_next    = 1'b1;
      walk_quiet   = 0;
      if (walking()) void'(edg_filter_model_walk_reserve(model));
    end else if (walking()) begin
      needs = edg_filter_model_walk_needs(model);
      if (needs >= 0 && edg_filter_model_free_slots(model, needs) == 0) begin
        walk_quiet = 0;
        cover_hits[COVER_WALK_PAUSED]++;
      end else begin
        walk_quiet++;
      end
      expect_that(walk_quiet <= WALK_STALL_LIMIT, "walk stalls with a slot for its victim");
    end else begin
      walk_quiet = 0;
    end

    if (due_now()) begin
      pending_done_t d;
      d = pending_done.pop_front();
      expect_that(walk_done && done_out.reason == edg_pkg::walk_reason_e'(d.reason)
                  && int'(done_out.host) == d.host, $sformatf(
                  "walk done %0b reason %0d host %0d, expected reason %0d host %0d", walk_done,
                  done_out.reason, done_out.host, d.reason, d.host));
      if (pending_done.size() != 0 && pending_done[0].after_previous) begin
        pending_done[0].earliest = cycle + CHECK_DELAY;
      end
    end else begin
      expect_that(!walk_done, "walk done with no walk ending");
    end

    // status of the walk that runs
    if (walking_before) begin
      expect_that(walk_status.busy && walk_status.reason == edg_pkg::walk_reason_e'(reason_before),
                  $sformatf("walk status busy %0b reason %0d while a walk of reason %0d runs",
                            walk_status.busy, walk_status.reason, reason_before));
    end
  endtask

  // Done in this cycle: a fatal walk in its cycle, any other once the buffer as the unit held it
  // in the cycle before had none of its lines.
  function automatic bit due_now();
    if (pending_done.size() == 0) return 1'b0;
    if (pending_done[0].reason == REASON_FATAL) return pending_done[0].earliest == cycle;
    return cycle - 1 >= pending_done[0].earliest && clear_before;
  endfunction

  task automatic tick();
    int faults;
    #1;
    snapshot();
    clear_now      = pending_done.size() != 0 && buffer_clear(pending_done[0]);
    walking_before = walking();
    reason_before  = edg_filter_model_walk_reason(model);
    drive_cycle();
    @(negedge clk);
    if (!in_reset) begin
      check_plan();
      if (step_next) walk_at_f1(step_granted);
      check_slots();
      check_offer();
      check_walk();
      faults = edg_filter_model_take_faults(model);
      expect_that(faults == 0, $sformatf("the reference model refused %0d steps (see above)", faults));
    end
    clear_before = clear_now;
    if (completing) begin
      edg_filter_model_complete(model, completion.host, completion.index);
      completing = 1'b0;
    end
    @(posedge clk);
    cycle++;
  endtask

  task automatic idle(int n);
    repeat (n) tick();
  endtask

  // one request, picked as soon as allowed
  task automatic send(int host, int opcode, line_t line);
    int n;
    if ((fatal_mask & host_bit(host)) && is_reader(opcode)) opcode = FILTER_RD;
    want_pick     = 1'b1;
    want_eviction = 1'b0;
    want_host     = host;
    want_opcode   = opcode;
    want_line     = line;
    n             = 0;
    do begin
      tick();
      n++;
    end while (!picked && n < WAIT_LIMIT);
    expect_that(picked, $sformatf("host %0d opcode %0d line %h never picked", host, opcode, line));
    want_pick = 1'b0;
  endtask

  // pick tried for a few cycles
  task automatic try_send(int host, int opcode, line_t line, int cycles, output bit taken);
    want_pick     = 1'b1;
    want_eviction = 1'b0;
    want_host     = host;
    want_opcode   = opcode;
    want_line     = line;
    taken         = 1'b0;
    for (int n = 0; n < cycles && !taken; n++) begin
      tick();
      taken = picked;
    end
    want_pick = 1'b0;
  endtask

  task automatic evict();
    int n;
    if (!victims_coming()) begin
      tick();
      return;
    end
    want_pick     = 1'b1;
    want_eviction = 1'b1;
    n             = 0;
    do begin
      tick();
      n++;
    end while (!picked && victims_coming() && n < WAIT_LIMIT);
    expect_that(picked || !victims_coming(), "victim never evicted");
    want_pick = 1'b0;
  endtask

  task automatic evict_all();
    int n;
    n = 0;
    while (victims_coming() && n < WAIT_LIMIT) begin
      evict();
      n++;
    end
    expect_that(!victims_coming(), "victims not evicted");
  endtask

  task automatic start_walk(int reason, int host, int extent);
    start_pending = 1'b1;
    start_values  = '{reason, host, extent};
    tick();
    if (start_registered) tick();
  endtask

  // The unit has no fatal input. A fatal host's RDS and RDO reach it as RD, its own walk clears
  // it, and the tracker drops the snoops that the unit plans for it before that.
  task automatic make_fatal(int host);
    fatal_mask |= host_bit(host);
  endtask

  task automatic make_live(int host);
    fatal_mask &= ~host_bit(host);
  endtask

  // walk to its end, evicting as victims come
  task automatic finish_walks();
    int n;
    n = 0;
    while ((walking() || release_held || start_registered || pending_done.size() != 0
            || victims_coming() || flight.size() != 0) && n < WAIT_LIMIT) begin
      if (n % 3 == 0) evict();
      else tick();
      n++;
    end
    expect_that(!walking() && pending_done.size() == 0, "walk did not finish");
  endtask

  task automatic drain();
    int n;
    hold_completions = 1'b0;
    n = 0;
    while ((leaving.size() != 0 || flight.size() != 0 || victims_coming() || next_valid || walking()
            || release_held || start_registered || pending_done.size() != 0)
           && n < WAIT_LIMIT) begin
      evict();
      n++;
    end
    idle(4);
  endtask

  task automatic reset_unit(int cycles);
    in_reset = 1'b1;
    rst_n    = 1'b0;
    drive_idle();
    flight.delete();
    leaving.delete();
    offered.delete();
    pending_done.delete();
    started.delete();
    clear_before = 1'b0;
    next_valid    = 1'b0;
    want_pick     = 1'b0;
    step_next     = 1'b0;
    waiting_host  = -1;
    start_pending = 1'b0;
    start_registered = 1'b0;
    replay_driven_before = 1'b0;
    completing    = 1'b0;
    fatal_mask    = 0;
    replay_hold   = 1'b0;
    release_held  = 1'b0;
    table_plan.active = 1'b0;
    edg_filter_model_reset(model);
    foreach (recent_victim_ok[i]) recent_victim_ok[i] = 1'b0;
    foreach (recent_evicted_ok[i]) recent_evicted_ok[i] = 1'b0;
    foreach (recent_hit_host[i]) recent_hit_host[i] = -1;
    repeat (cycles) begin
      @(posedge clk);
      cycle++;
    end
    #1 rst_n = 1'b1;

    // host extent index of the two extents that the cases use
    for (int e = 0; e < 2; e++) begin
      reverse_index[e]    = $urandom_range(EXTENTS - 1);
      reverse.valid       = 1'b1;
      reverse.pool_extent = POOL_EXTENT_W'(e);
      reverse.index       = EXTENT_INDEX_W'(reverse_index[e]);
      @(posedge clk);
      cycle++;
      #1;
    end
    reverse = '0;
    repeat (CLEAR_CYCLES - 2) begin
      @(posedge clk);
      cycle++;
    end
    in_reset    = 1'b0;
    clear_cycle = cycle;
  endtask

  task automatic start_case(string name);
    case_name        = name;
    case_errors      = 0;
    hold_completions = 1'b0;
    evict_when_held  = 1'b1;
    complete_delay   = 6;
    complete_spread  = 0;
    @(posedge clk);
    cycle++;
    reset_unit(3);
  endtask

  task automatic end_case();
    drain();
    expect_that(flight.size() == 0, "lookups left in flight");
    expect_that(edg_filter_model_victims(model) == 0, "victims left in the buffer");
    errors += case_errors;
    if (case_errors == 0) begin
      passed++;
      $display("%s PASS %s", LABEL, case_name);
    end else begin
      failed++;
      $display("%s FAIL %s (%0d errors)", LABEL, case_name, case_errors);
    end
  endtask

  // directed cases

  // line absent (0), shared by the holders (1) or owned by the owner (2)
  task automatic prepare(line_t line, int state, int holders, int owner);
    if (state == 1) begin
      for (int x = 0; x < NUM_HOSTS; x++) begin
        if (holders & host_bit(x)) send(x, FILTER_RDS, line);
      end
    end else if (state == 2) begin
      send(owner, FILTER_RDO, line);
    end
    idle(3);
  endtask

  // requester A, other host B, and states absent (0), shared by B (1), shared by A and B (2),
  // owned by B (3) and owned by A (4)
  function automatic table_plan_t table_row(int opcode, int state, int a, int b, line_t line);
    table_plan_t t;
    int          holders_before[5];
    bit          owned_before  [5];
    holders_before  = '{0, host_bit(b), host_bit(a) | host_bit(b), host_bit(b), host_bit(a)};
    owned_before    = '{0, 0, 0, 1, 1};
    t               = '{default: 0};
    t.active        = 1'b1;
    t.line          = line;
    t.holders_after = holders_before[state];
    t.owned_after   = owned_before[state];
    case (opcode)
      FILTER_RD: begin
        if (state == 3) begin
          t.snoop_data  = host_bit(b);
          t.owner_valid = 1'b1;
          t.owner       = b;
          t.owned_after = 1'b0;
        end
      end
      FILTER_WR, FILTER_WRM: begin
        if (state >= 1 && state <= 3) t.snoop_inv = host_bit(b);
        if (state == 3) begin
          t.owner_valid = 1'b1;
          t.owner       = b;
        end
        t.holders_after = 0;
        t.owned_after   = 1'b0;
      end
      FILTER_RDS: begin
        if (state == 3) begin
          t.snoop_data  = host_bit(b);
          t.owner_valid = 1'b1;
          t.owner       = b;
        end
        if (state != 4) begin
          t.holders_after = holders_before[state] | host_bit(a);
          t.owned_after   = 1'b0;
        end
      end
      FILTER_RDO: begin
        if (state >= 1 && state <= 3) t.snoop_inv = host_bit(b);
        if (state == 3) begin
          t.owner_valid = 1'b1;
          t.owner       = b;
        end
        t.holders_after = host_bit(a);
        t.owned_after   = 1'b1;
      end
      FILTER_WB: begin
        if (state == 4) t.lands = 1'b1;
        if (state == 2 || state == 4) begin
          t.holders_after = holders_before[state] & ~host_bit(a);
          t.owned_after   = 1'b0;
        end
      end
      FILTER_EVC: begin
        if (state == 2 || state == 4) begin
          t.holders_after = holders_before[state] & ~host_bit(a);
          t.owned_after   = 1'b0;
        end
      end
      default: ;
    endcase
    return t;
  endfunction

  task automatic expect_plan(int host, int opcode, line_t line, int snoop_inv, int snoop_data,
                             bit poison_write, bit lands, int holders_after, bit owned_after);
    table_plan               = '{default: 0};
    table_plan.active        = 1'b1;
    table_plan.line          = line;
    table_plan.snoop_inv     = snoop_inv;
    table_plan.snoop_data    = snoop_data;
    table_plan.poison_write  = poison_write;
    table_plan.lands         = lands;
    table_plan.holders_after = holders_after;
    table_plan.owned_after   = owned_after;
    send(host, opcode, line);
    idle(2);
    expect_that(!table_plan.active, $sformatf("line %h not looked up", line));
    table_expected++;
  endtask

  // line back to absent
  task automatic drain_line(line_t line);
    int holders;
    int owned;
    int poison;
    if (edg_filter_model_line_state(model, line, holders, owned, poison) != PLACE_NONE) begin
      send(0, FILTER_WR, line);
      idle(3);
    end
  endtask

  task automatic case_outcome_rows();
    int    a;
    int    b;
    line_t line;
    a = 0;
    b = NUM_HOSTS - 1;
    start_case("every row of the outcome table");
    for (int opcode = FILTER_RD; opcode <= FILTER_EVC; opcode++) begin
      for (int state = 0; state < 5; state++) begin
        line = make_line((opcode * 5 + state) % FILTER_SETS, 1 + (opcode * 5 + state) / FILTER_SETS);
        case (state)
          1: prepare(line, 1, host_bit(b), 0);
          2: prepare(line, 1, host_bit(a) | host_bit(b), 0);
          3: prepare(line, 2, 0, b);
          4: prepare(line, 2, 0, a);
          default: ;
        endcase
        table_plan = table_row(opcode, state, a, b, line);
        send(a, opcode, line);
        idle(3);
        expect_that(!table_plan.active, "row not looked up");
        table_expected++;
        evict_all();
        drain_line(line);
      end
    end
    for (int state = 0; state < 3; state++) fill_set(1 % FILTER_SETS, state);
    end_case();
  endtask

  // victim of a miss, as offered
  task automatic miss_victim(int host, line_t line, output line_t victim);
    int count;
    count = offered.size();
    send(host, FILTER_RDS, line);
    idle(3);
    victim = offered.size() > count ? offered[$] : '1;
  endtask

  // eviction rows, a victim without holders (0), shared (1) or owned (2)
  task automatic fill_set(int set, int state);
    line_t victim;
    int    a;
    int    b;
    a = 0;
    b = NUM_HOSTS - 1;
    for (int w = 0; w < FILTER_WAYS; w++) send(b, FILTER_RDO, make_line(set, 40 + w));
    idle(3);
    hold_completions = 1'b1;
    evict_when_held  = 1'b0;
    miss_victim(a, make_line(set, 40 + FILTER_WAYS), victim);
    expect_that(offered.size() == 1, "miss into a full set made no victim");
    if (state == 0) begin
      send(b, FILTER_EVC, victim);
    end else if (state == 1) begin
      send(a, FILTER_RDS, victim);
    end
    idle(3);
    table_plan          = '{default: 0};
    table_plan.active   = 1'b1;
    table_plan.eviction = 1'b1;
    table_plan.line     = victim;
    if (state == 1) table_plan.snoop_inv = host_bit(a) | host_bit(b);
    if (state == 2) begin
      table_plan.snoop_inv   = host_bit(b);
      table_plan.owner_valid = 1'b1;
      table_plan.owner       = b;
    end
    evict_all();
    idle(3);
    expect_that(!table_plan.active, "eviction row not looked up");
    table_plan.active = 1'b0;
    table_expected++;
    hold_completions  = 1'b0;
    evict_when_held   = 1'b1;
    drain();
    for (int w = 0; w <= FILTER_WAYS; w++) drain_line(make_line(set, 40 + w));
  endtask

  // request to a victim line at n+1 or n+2
  task automatic case_dr27(int gap, int opcode);
    int    a;
    int    b;
    int    c;
    line_t victim;
    int    set;
    int    holders;
    int    owned;
    int    poison;
    a   = 0;
    b   = NUM_HOSTS - 1;
    c   = NUM_HOSTS > 2 ? 1 : 0;
    set = 2 % FILTER_SETS;
    start_case($sformatf("DR27 request opcode %0d to the victim line at n+%0d", opcode, gap));
    victim = make_line(set, 7);
    send(b, FILTER_RDO, victim);
    for (int w = 1; w < FILTER_WAYS; w++) send(a, FILTER_RDS, make_line(set, 7 + w));
    idle(3);
    hold_completions = 1'b1;
    send(a, FILTER_RDS, make_line(set, 7 + FILTER_WAYS));
    if (gap > 1) idle(gap - 1);
    table_plan             = '{default: 0};
    table_plan.active      = 1'b1;
    table_plan.line        = victim;
    table_plan.owner_valid = 1'b1;
    table_plan.owner       = b;
    case (opcode)
      FILTER_RDS: begin
        table_plan.snoop_data    = host_bit(b);
        table_plan.holders_after = host_bit(b) | host_bit(c);
      end
      FILTER_RDO: begin
        table_plan.snoop_inv     = host_bit(b);
        table_plan.holders_after = host_bit(c);
        table_plan.owned_after   = 1'b1;
      end
      default: table_plan.snoop_inv = host_bit(b);
    endcase
    send(c, opcode, victim);
    idle(4);
    expect_that(!table_plan.active, "request to the victim line not looked up");
    table_expected++;
    expect_that(edg_filter_model_line_state(model, victim, holders, owned, poison) == PLACE_BUFFER,
                "victim line left the buffer before its eviction");
    end_case();
  endtask

  // request to an evicted line at n+1 or n+2
  task automatic case_eviction_race(int gap, int opcode);
    int    b;
    line_t victim;
    int    set;
    b   = NUM_HOSTS - 1;
    set = 3 % FILTER_SETS;
    start_case($sformatf("request opcode %0d to an evicted line at n+%0d", opcode, gap));
    victim = make_line(set, 11);
    send(b, FILTER_RDO, victim);
    for (int w = 1; w <= FILTER_WAYS; w++) send(0, FILTER_RDS, make_line(set, 11 + w));
    idle(3);
    evict();
    if (gap > 1) idle(gap - 1);
    table_plan               = '{default: 0};
    table_plan.active        = 1'b1;
    table_plan.line          = victim;
    table_plan.holders_after = host_bit(0);
    table_plan.owned_after   = opcode == FILTER_RDO;
    send(0, opcode, victim);
    idle(4);
    expect_that(!table_plan.active, "request to the evicted line not looked up");
    table_expected++;
    end_case();
  endtask

  // commits to one set and one line
  task automatic case_back_to_back(int gap);
    line_t x;
    start_case($sformatf("commits to one set and one line %0d cycles apart", gap));
    for (int round = 0; round < 3; round++) begin
      for (int k = 0; k < 2 * FILTER_WAYS + 1; k++) begin
        send(k % NUM_HOSTS, (k % 3 == 0) ? FILTER_RDO : FILTER_RDS, make_line(0, 100 + k));
        if (gap > 1) idle(gap - 1);
      end
      x = make_line(1 % FILTER_SETS, 200 + round);
      send(0, FILTER_RDS, x);
      if (gap > 1) idle(gap - 1);
      send(NUM_HOSTS - 1, FILTER_RDO, x);
      if (gap > 1) idle(gap - 1);
      send(0, FILTER_RD, x);
      if (gap > 1) idle(gap - 1);
      send(0, FILTER_RDS, x);
      if (gap > 1) idle(gap - 1);
      send(NUM_HOSTS - 1, FILTER_WB, x);
      if (gap > 1) idle(gap - 1);
      send(0, FILTER_EVC, x);
      if (gap > 1) idle(gap - 1);
      send(NUM_HOSTS - 1, FILTER_WRM, x);
      evict_all();
    end
    end_case();
  endtask

  // per-host slot hold and a full buffer
  task automatic case_slot_hold();
    line_t mine[NUM_HOSTS];
    bit    taken;
    start_case("victim buffer full and the per-host slot hold");
    for (int x = 1; x < NUM_HOSTS; x++) begin
      mine[x] = make_line(1 + (x - 1) % (FILTER_SETS - 1), 300 + x);
      send(x, FILTER_RDS, mine[x]);
    end
    for (int w = 0; w < FILTER_WAYS; w++) send(0, FILTER_RDO, make_line(0, 400 + w));
    idle(3);
    hold_completions = 1'b1;
    evict_when_held  = 1'b0;
    for (int k = 0; k < SLOTS; k++) send(0, FILTER_RDO, make_line(0, 500 + k));
    try_send(0, FILTER_RDO, make_line(0, 520), 6, taken);
    expect_that(!taken, "host picked with both its slots taken");
    for (int k = 0; k < 3 * SLOTS; k++) begin
      for (int x = 1; x < NUM_HOSTS; x++) begin
        try_send(x, FILTER_RDS, mine[x], 4, taken);
        expect_that(taken, $sformatf("host %0d not picked for a hit beside a held host", x));
      end
      try_send(0, FILTER_RDS, make_line(0, 530 + k), 1, taken);
      expect_that(!taken, "held host picked");
    end
    idle(4);
    for (int x = 1; x < NUM_HOSTS; x++) begin
      expect_that(slots[x] != 0, $sformatf("host %0d held by another host's victims", x));
    end

    for (int x = 1; x < NUM_HOSTS; x++) begin
      for (int k = 0; k < SLOTS; k++) send(x, FILTER_RDS, make_line(0, 600 + 10 * x + k));
      try_send(x, FILTER_RDS, make_line(0, 690 + x), 4, taken);
      expect_that(!taken, $sformatf("host %0d picked with both its slots taken", x));
    end
    idle(4);
    expect_that(edg_filter_model_victims(model) == SLOTS * NUM_HOSTS, "victim buffer not full");

    evict_all();
    idle(8);
    for (int x = 0; x < NUM_HOSTS; x++) begin
      expect_that(slots[x] == 0, $sformatf("host %0d has a slot while its evictions are incomplete",
                                           x));
    end
    hold_completions = 1'b0;
    evict_when_held  = 1'b1;
    end_case();
  endtask

  // The third of three reading picks in a row is held, although the slot output of its cycle
  // does not show the second's reservation yet, and stays held until an eviction completes.
  task automatic case_reserve_at_pick();
    bit taken;
    start_case("a slot is reserved by every earlier grant and kept until the eviction completes");
    for (int set = 0; set < 3 && set < FILTER_SETS; set++) begin
      for (int w = 0; w < FILTER_WAYS; w++) send(NUM_HOSTS - 1, FILTER_RDS, make_line(set, 700 + w));
    end
    idle(3);
    hold_completions = 1'b1;
    evict_when_held  = 1'b0;
    send(0, FILTER_RDS, make_line(0, 750));
    send(0, FILTER_RDS, make_line(1 % FILTER_SETS, 751));
    try_send(0, FILTER_RDS, make_line(2 % FILTER_SETS, 752), 8, taken);
    expect_that(!taken, "third pick taken with both slots reserved");
    evict_all();
    try_send(0, FILTER_RDS, make_line(2 % FILTER_SETS, 752), 8, taken);
    expect_that(!taken, "pick taken before an eviction completed");
    hold_completions = 1'b0;
    send(0, FILTER_RDS, make_line(2 % FILTER_SETS, 752));
    evict_when_held = 1'b1;
    end_case();
  endtask

  // replacement pointer and lowest free way
  task automatic case_replacement();
    line_t fill[FILTER_WAYS];
    line_t victim;
    line_t expected;
    line_t second;
    line_t refill;
    int    set;
    set = 1 % FILTER_SETS;
    start_case("replacement pointer and lowest free way");
    for (int w = 0; w < FILTER_WAYS; w++) begin
      fill[w] = make_line(set, 1200 + w);
      send(w % NUM_HOSTS, FILTER_RDS, fill[w]);
    end
    idle(3);
    miss_victim(0, make_line(set, 1210), victim);
    expect_that(victim == fill[0], $sformatf("first victim %h, expected %h", victim, fill[0]));
    second = make_line(set, 1211);
    miss_victim(0, second, victim);
    expect_that(victim == fill[1], $sformatf("second victim %h, expected %h", victim, fill[1]));
    evict_all();

    // way 0 freed and taken again
    send(0, FILTER_WR, make_line(set, 1210));
    refill = make_line(set, 1212);
    send(1 % NUM_HOSTS, FILTER_RDS, refill);
    idle(3);
    expected = FILTER_WAYS == 2 ? second : fill[2 % FILTER_WAYS];
    miss_victim(0, make_line(set, 1213), victim);
    expect_that(victim == expected, $sformatf("victim after a free way was taken %h, expected %h",
                                              victim, expected));
    evict_all();

    start_walk(REASON_CAPTURE, 0, 0);
    finish_walks();
    drain();
    for (int w = 0; w < FILTER_WAYS; w++) send(w % NUM_HOSTS, FILTER_RDS, fill[w]);
    idle(3);
    miss_victim(0, make_line(set, 1220), victim);
    expect_that(victim == fill[0], $sformatf("victim after a start walk %h, expected %h", victim,
                                             fill[0]));
    end_case();
  endtask

  // A set is filled past full until its pointer sits on the last way, emptied by its holders'
  // EVCs, and filled past full again, with a capture and a replay start walk on the empty filter
  // in between when walks is set. The stored pointer of the empty set must not count, so the
  // refill's victims follow the placement order from way 0.
  task automatic case_empty_set_pointer(bit walks);
    line_t refill[FILTER_WAYS];
    line_t victim;
    int    set;
    set = 3 % FILTER_SETS;
    start_case(walks ? "pointer of a set emptied by EVCs, then start walks on the empty filter" :
                       "pointer of a set emptied by EVCs, with no walk");

    // pointer moved to the last way
    for (int w = 0; w < FILTER_WAYS; w++) send(w % NUM_HOSTS, FILTER_RDS, make_line(set, 1300 + w));
    idle(3);
    for (int k = 0; k < FILTER_WAYS - 1; k++) begin
      miss_victim(k % NUM_HOSTS, make_line(set, 1310 + k), victim);
      evict_all();
      idle(3);
    end
    drain();

    // every holder leaves
    for (int w = 0; w < FILTER_WAYS; w++) begin
      longint unsigned line;
      int              holders;
      int              owned;
      if (edg_filter_model_way(model, set, w, line, holders, owned) != 0) begin
        for (int x = 0; x < NUM_HOSTS; x++) begin
          if (holders & host_bit(x)) send(x, FILTER_EVC, line_t'(line));
        end
      end
    end
    drain();
    expect_that(edg_filter_model_line_count(model) == 0, "lines left after every holder left");

    if (walks) begin
      start_walk(REASON_CAPTURE, 0, 0);
      expect_that(edg_filter_model_walks(model) == 0, "capture start walk on an empty filter steps");
      finish_walks();
      start_walk(REASON_REPLAY, 0, 0);
      expect_that(edg_filter_model_walks(model) == 0, "replay start walk on an empty filter steps");
      finish_walks();
    end

    // refill past full, every way once a victim
    for (int w = 0; w < FILTER_WAYS; w++) begin
      refill[w] = make_line(set, 1320 + w);
      send(w % NUM_HOSTS, FILTER_RDS, refill[w]);
    end
    idle(3);
    for (int k = 0; k < FILTER_WAYS; k++) begin
      miss_victim(k % NUM_HOSTS, make_line(set, 1330 + k), victim);
      expect_that(victim == refill[k], $sformatf("victim %0d after the set emptied %h, expected %h",
                                                 k, victim, refill[k]));
      evict_all();
      idle(3);
    end
    end_case();
  endtask

  // walk of one reason, alone or with commits racing it
  task automatic case_walk(int reason, bit race);
    int    b;
    int    others;
    line_t walk_order[$];
    b      = NUM_HOSTS - 1;
    others = reason == REASON_FATAL ? NUM_HOSTS - 1 : NUM_HOSTS;
    start_case($sformatf("walk, reason %0d%s", reason, race ? ", commits racing" : ""));
    start_walk(reason, b, 1);
    idle(4);
    for (int set = 0; set < FILTER_SETS && set < 16; set++) begin
      for (int w = 0; w < FILTER_WAYS; w++) begin
        send((set + w) % NUM_HOSTS, (w % 2 == 0) ? FILTER_RDO : FILTER_RDS,
             extent_line(w % 2, set, 800 + w));
        if (w == 1) send((set + w + 1) % NUM_HOSTS, FILTER_RDS, extent_line(w % 2, set, 800 + w));
      end
    end
    idle(3);
    if (reason == REASON_FATAL) begin
      // the fatal host's last requests
      make_fatal(b);
      for (int set = 0; set < FILTER_SETS && set < 4; set++) send(b, FILTER_RDS, extent_line(0, set, 820));
      send(b, FILTER_WB, extent_line(0, 0, 800));
      idle(3);
    end
    walk_order.delete();
    for (int set = 0; set < FILTER_SETS; set++) begin
      for (int w = 0; w < FILTER_WAYS; w++) begin
        longint unsigned line;
        int              holders;
        int              owned;
        if (edg_filter_model_way(model, set, w, line, holders, owned) != 0) begin
          if (reason == REASON_CAPTURE || reason == REASON_REPLAY
              || (reason == REASON_RELEASE && (line >> EXTENT_SHIFT) == 1)
              || (reason == REASON_FATAL && owned != 0 && (holders & host_bit(b)) != 0)) begin
            walk_order.push_back(line_t'(line));
          end
        end
      end
    end
    evicted_order.delete();
    start_walk(reason, b, 1);
    for (int k = 0; k < 64 && walking(); k++) begin
      if (race) begin
        send(k % others, (k % 3 == 0) ? FILTER_RDS : ((k % 3 == 1) ? FILTER_RD : FILTER_RDO),
             extent_line(k % 2, k % FILTER_SETS, 800 + (k % (FILTER_WAYS + 1))));
      end
      evict();
    end
    finish_walks();
    drain();
    if (!race) begin
      expect_that(evicted_order == walk_order, $sformatf(
                  "walk evicted %0d lines out of set and way order, expected %0d",
                  evicted_order.size(), walk_order.size()));
      expect_that(walk_order.size() != 0, "walk had no line to take");
    end
    if (!race && (reason == REASON_CAPTURE || reason == REASON_REPLAY)) begin
      expect_that(edg_filter_model_line_count(model) == 0, "lines left after a start walk");
    end
    end_case();
  endtask

  // fatal walk over the sets and the buffer
  task automatic case_fatal_walk();
    int    a;
    int    b;
    int    c;
    line_t shared_victim;
    line_t owned_victim;
    line_t lost[2];
    line_t shared_line;
    line_t victim;
    a = 0;
    b = NUM_HOSTS - 1;
    c = NUM_HOSTS > 2 ? 1 : a;
    start_case("fatal walk: shared lines cleared, owned lines lost and poisoned");

    // Lines of B in the last two sets. Every step reserves one of B's slots, so the walk's
    // victims come last and the walk does not pause for the slots that they hold.
    if (FILTER_SETS >= 4) begin
      for (int k = 0; k < 2; k++) begin
        lost[k] = make_line(FILTER_SETS - 2 + k, 920 + k);
        send(b, FILTER_RDO, lost[k]);
      end
      shared_line = make_line(FILTER_SETS - 1, 930);
      send(b, FILTER_RDS, shared_line);
      send(c, FILTER_RDS, shared_line);
    end

    // victims of B in A's slots
    shared_victim = make_line(0, 900);
    send(b, FILTER_RDS, shared_victim);
    send(a, FILTER_RDS, shared_victim);
    for (int w = 1; w < FILTER_WAYS; w++) send(a, FILTER_RDO, make_line(0, 900 + w));
    idle(3);
    hold_completions = 1'b1;
    evict_when_held  = 1'b0;
    miss_victim(a, make_line(0, 900 + FILTER_WAYS), victim);
    expect_that(victim == shared_victim, "shared line of B not the victim");
    owned_victim = make_line(1 % FILTER_SETS, 910);
    send(b, FILTER_RDO, owned_victim);
    for (int w = 1; w < FILTER_WAYS; w++) send(a, FILTER_RDO, make_line(1 % FILTER_SETS, 910 + w));
    idle(3);
    miss_victim(a, make_line(1 % FILTER_SETS, 910 + FILTER_WAYS), victim);
    expect_that(victim == owned_victim, "owned line of B not the victim");

    make_fatal(b);
    start_walk(REASON_FATAL, b, 0);
    for (int n = 0; n < 4 * FILTER_SETS && walking(); n++) tick();
    expect_that(!walking(), "fatal walk did not finish with slots for its victims");
    idle(4);
    cover_hits[COVER_FATAL_BUFFER_CLEARED]++;

    expect_plan(a, FILTER_WR, owned_victim, 0, 0, 1'b0, 1'b0, 0, 1'b0);
    expect_plan(a, FILTER_RD, shared_victim, 0, 0, 1'b0, 1'b0, host_bit(a), 1'b0);
    if (FILTER_SETS >= 4) begin
      expect_plan(a, FILTER_RD, lost[0], 0, 0, 1'b1, 1'b0, 0, 1'b0);
      expect_plan(a, FILTER_WRM, lost[1], 0, 0, 1'b1, 1'b0, 0, 1'b0);
      expect_plan(a, FILTER_WR, shared_line, c != a ? host_bit(c) : 0, 0, 1'b0, 1'b0, 0, 1'b0);
    end
    hold_completions = 1'b0;
    evict_when_held  = 1'b1;
    end_case();
  endtask

  // readers of lost lines and a poison eviction
  task automatic case_fatal_readers();
    int    a;
    int    b;
    line_t lost[3];
    a = 0;
    b = NUM_HOSTS - 1;
    start_case("fatal walk: readers of lost lines and a poison eviction");
    for (int k = 0; k < 3; k++) lost[k] = make_line((FILTER_SETS - 2 + k) % FILTER_SETS, 940 + k);
    send(b, FILTER_RDO, lost[0]);
    send(b, FILTER_RDO, lost[1]);
    idle(3);
    make_fatal(b);
    start_walk(REASON_FATAL, b, 0);
    for (int n = 0; n < 4 * FILTER_SETS && walking(); n++) tick();
    expect_that(!walking(), "fatal walk did not finish with slots for its victims");
    idle(4);
    expect_plan(a, FILTER_RDS, lost[0], 0, 0, 1'b1, 1'b0, host_bit(a), 1'b0);
    expect_plan(a, FILTER_RDO, lost[1], 0, 0, 1'b1, 1'b0, host_bit(a), 1'b1);
    drain();

    make_live(b);
    send(b, FILTER_RDO, lost[2]);
    idle(3);
    make_fatal(b);
    table_plan              = '{default: 0};
    table_plan.active       = 1'b1;
    table_plan.eviction     = 1'b1;
    table_plan.line         = lost[2];
    table_plan.poison_write = 1'b1;
    start_walk(REASON_FATAL, b, 0);
    finish_walks();
    expect_that(!table_plan.active, "lost line's eviction not looked up");
    table_plan.active = 1'b0;
    table_expected++;
    end_case();
  endtask

  // walk paused for a slot
  task automatic case_walk_pause();
    bit taken;
    start_case("walk paused for a slot");
    for (int set = 0; set < FILTER_SETS && set < 6; set++) begin
      for (int w = 0; w < FILTER_WAYS; w++) send(0, FILTER_RDO, make_line(set, 950 + w));
    end
    idle(3);
    hold_completions = 1'b1;
    evict_when_held  = 1'b0;

    // The walk takes any host's slot, so the other hosts' slots are taken by victims of their
    // own first, whose evictions do not complete.
    for (int x = 1; x < NUM_HOSTS; x++) begin
      for (int k = 0; k < SLOTS; k++) send(x, FILTER_RDS, make_line(0, 970 + SLOTS * x + k));
    end
    idle(3);
    evict_all();
    idle(4);
    start_walk(REASON_CAPTURE, 0, 0);
    for (int n = 0; n < 40 && edg_filter_model_free_slots(model, 0) != 0; n++) begin
      if (n % 4 == 0) evict();
      else tick();
    end
    evict_all();
    idle(10);
    expect_that(walking(), "walk ended although no slot was free");
    hold_completions = 1'b0;
    try_send(0, FILTER_RDS, make_line(0, 990), 20, taken);
    evict_when_held = 1'b1;
    finish_walks();
    end_case();
  endtask

  // a release walk waits for the end of replay and shows in the status meanwhile
  task automatic case_release_in_replay();
    start_case("release walk held while replay is active");
    for (int set = 0; set < FILTER_SETS && set < 4; set++) send(set % NUM_HOSTS, FILTER_RDO,
                                                             extent_line(1, set, 1100));
    idle(3);
    replay_hold = 1'b1;
    idle(2);
    start_walk(REASON_RELEASE, 0, 1);

    // the start is registered before it is held
    tick();
    for (int n = 0; n < 20; n++) begin
      tick();
      expect_that(walk_status.busy && walk_status.reason == WALK_RELEASE && !walk_out.walking,
                  "release walk not waiting in the status while replay is active");
    end
    replay_hold = 1'b0;
    finish_walks();
    end_case();
  endtask

  // reset in a walk
  task automatic case_reset_in_walk();
    start_case("reset in the middle of a walk");
    for (int set = 0; set < FILTER_SETS && set < 8; set++) begin
      for (int w = 0; w < FILTER_WAYS; w++) send(w % NUM_HOSTS, FILTER_RDS, make_line(set, 1000 + w));
    end
    start_walk(REASON_CAPTURE, 0, 0);
    idle(5);
    rst_n = 1'b0;
    #1;
    reset_unit(2);

    // lookup in the first cycle after the clear
    next_valid    = 1'b1;
    next_eviction = 1'b0;
    next_host     = 0;
    next_opcode   = FILTER_RDS;
    next_line     = make_line(0, 1000);
    tick();
    send(NUM_HOSTS - 1, FILTER_RDO, make_line(0, 1000));
    idle(4);
    end_case();
  endtask

  // random streams, every other one on one or two sets
  task automatic case_random(int phase);
    int span;
    int tags;
    int first_set;
    int n;
    start_case($sformatf("random stream %0d", phase));
    span            = phase % 2 == 0 ? 1 + phase % 3 % 2 : FILTER_SETS;
    if (span > FILTER_SETS) span = FILTER_SETS;
    tags            = phase % 2 == 0 ? FILTER_WAYS + 2 : 2 * FILTER_WAYS;
    first_set       = $urandom_range(FILTER_SETS - span);
    complete_delay  = $urandom_range(12, 2);
    complete_spread = $urandom_range(30);
    n = 0;
    while (n < PHASE_LOOKUPS) begin
      int choice;
      choice = $urandom_range(99);
      if (offer_valid && choice < 30) begin
        want_pick     = 1'b1;
        want_eviction = 1'b1;
        tick();
        want_pick = 1'b0;
      end else if (choice < 35) begin
        tick();
      end else begin
        int set;
        int tag;
        int host;
        set  = first_set + $urandom_range(span - 1);
        tag  = $urandom_range(tags - 1);
        host = $urandom_range(NUM_HOSTS - 1);
        if (fatal_mask & host_bit(host)) host = (host + 1) % NUM_HOSTS;
        want_pick     = 1'b1;
        want_eviction = 1'b0;
        want_host     = host;
        want_opcode   = $urandom_range(FILTER_EVC);
        want_line     = extent_line(tag % 2, set, tag);
        tick();
        want_pick = 1'b0;
      end
      n++;
      if (n == PHASE_LOOKUPS / 2 && !walking()) begin
        case (phase % 4)
          0: start_walk(REASON_RELEASE, 0, 1);
          1: start_walk(REASON_REPLAY, 0, 0);
          2: start_walk(REASON_CAPTURE, 0, 0);
          default: begin
            make_fatal(phase % NUM_HOSTS);
            start_walk(REASON_FATAL, phase % NUM_HOSTS, 0);
          end
        endcase
      end
      if (fatal_mask != 0 && !walking()) fatal_mask = 0;
    end
    finish_walks();
    end_case();
  endtask

  task automatic report_covers();
    cover_missed = 0;
    for (int r = 0; r < ROWS; r++) begin
      if (row_hits[r] == 0) begin
        cover_missed++;
        $display("%s cover missed: outcome row %s", LABEL, row_name[r]);
      end
    end
    for (int k = 0; k < COVER_COUNT; k++) begin
      if (cover_hits[k] == 0) begin
        cover_missed++;
        $display("%s cover missed: %s", LABEL, cover_name[k]);
      end
    end
  endtask

  initial begin
    int unsigned seed;
    done               = 1'b0;
    errors             = 0;
    checks             = 0;
    cover_missed       = 0;
    passed             = 0;
    failed             = 0;
    cycle              = 0;
    entry_next         = 0;
    last_pick_cycle    = -10;
    last_eviction_pick = -10;
    last_request       = -10;
    walk_quiet         = 0;
    table_checked      = 0;
    table_expected     = 0;
    lookups_checked    = 0;
    slots_checked      = 0;
    foreach (row_hits[i]) row_hits[i] = 0;
    foreach (cover_hits[i]) cover_hits[i] = 0;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed + (LABEL == "quick" ? 0 : 7919)));
    model = edg_filter_model_new(FILTER_SETS, FILTER_WAYS, NUM_HOSTS, EXTENT_SHIFT);
    drive_idle();
    rst_n = 1'b0;

    case_outcome_rows();
    for (int gap = 1; gap <= 2; gap++) begin
      case_dr27(gap, FILTER_RDS);
      case_dr27(gap, FILTER_RDO);
      case_dr27(gap, FILTER_WR);
      case_eviction_race(gap, FILTER_RDS);
      case_eviction_race(gap, FILTER_RDO);
    end
    for (int gap = 1; gap <= 3; gap++) case_back_to_back(gap);
    case_reserve_at_pick();
    case_slot_hold();
    case_replacement();
    case_empty_set_pointer(1'b0);
    case_empty_set_pointer(1'b1);
    for (int reason = REASON_RELEASE; reason <= REASON_REPLAY; reason++) begin
      case_walk(reason, 1'b0);
      case_walk(reason, 1'b1);
    end
    case_fatal_walk();
    case_fatal_readers();
    case_walk_pause();
    case_release_in_replay();
    case_reset_in_walk();
    for (int phase = 0; phase < RANDOM_PHASES; phase++) case_random(phase);

    report_covers();
    expect_that(table_checked == table_expected && table_checked > 0, $sformatf(
                "%0d plans checked against the table of %0d", table_checked, table_expected));
    expect_that(lookups_checked > 0, "no lookup checked");
    errors += case_errors;
    $display("%s: %0d cases passed, %0d failed, %0d lookups and %0d slot outputs checked", LABEL,
             passed, failed, lookups_checked, slots_checked);
    done = 1'b1;
  end

endmodule
