package edg_arbiter_model_pkg;

  localparam int MAX_REQUESTERS = 16;
  localparam int OWED_RUN = 8;
  localparam int ACCOUNT_CHANNELS = 1;
  localparam int MAX_ENTRIES = 256;
  localparam int NONE = -1;

  // capture rule figures
  localparam int BUCKET_BITS = 11;
  localparam int HOLD_AGE = 8;
  localparam int FLUSH_CYCLES = 2;
  localparam int SETTLE_CYCLES = 4;
  localparam int PASS_CYCLES = 3;
  localparam int COMPLETIONS = 3;
  localparam int VICTIM_SLOT_COUNT = 2;
  localparam int OPCODE_RDS = 3;
  localparam int OPCODE_RDO = 4;
  localparam int OPCODE_EVICT = 7;
  localparam int REASON_CAPTURE = 3;
  localparam longint unsigned TIME_MASK = (64'd1 << 48) - 1;

  typedef enum {
    DRAIN_DONE,
    DRAIN_FLUSH,
    DRAIN_PRECUT,
    DRAIN_PASS,
    DRAIN_WALK
  } drain_t;

  // hash bucket of a pool line: its 11-bit fields from bit 0 up, folded by XOR
  function automatic int unsigned bucket_of(longint unsigned line);
    int unsigned bucket = 0;
    for (int field = 0; field < 4; field++) begin
      bucket ^= int'((line >> (field * BUCKET_BITS)) & ((1 << BUCKET_BITS) - 1));
    end
    return bucket;
  endfunction

  // what the arbiter sees in one cycle
  typedef struct {
    bit              head_valid[MAX_REQUESTERS];
    bit              head_more[MAX_REQUESTERS];
    int unsigned     head_opcode[MAX_REQUESTERS];
    bit              head_coherent[MAX_REQUESTERS];
    int unsigned     slots[MAX_REQUESTERS];
    longint unsigned head_line[MAX_REQUESTERS];
    bit              min_ok[MAX_REQUESTERS];
    bit              max_ok[MAX_REQUESTERS];
    bit              entry_ok[MAX_REQUESTERS];
    int unsigned     weight[MAX_REQUESTERS];
    bit              log_entry_ok;
    bit              hazard_ready;
    int unsigned     second_done;
    int unsigned     inflight_limit;
    bit              log_request;
    bit              log_urgent;
    bit              log_hold;
    bit              replay_active;
    bit              replay_valid;
    int unsigned     replay_host;
    int unsigned     replay_opcode;
    longint unsigned replay_line;
    longint unsigned head_arrival[MAX_REQUESTERS];
    longint unsigned time_now;
    bit              capturing;
    bit              start;
    bit              stop;
    bit              hold_young;
    longint unsigned cut;
    bit              complete_valid[COMPLETIONS];
    int unsigned     complete_entry[COMPLETIONS];
    int unsigned     free_entry;
    bit              victim_valid;
    longint unsigned victim_line;
    bit              victim_lost;
    bit              evict_entry_ok;
    bit              walking;
    bit              step;
    bit              replay_lost;
    bit              walk_done;
    int unsigned     walk_done_reason;
  } cycle_t;

  // a committed command as the capture rule sees it
  typedef struct {
    bit              busy;
    bit              host;
    bit              strict;
    longint unsigned line;
    int              pick_cycle;
    int              done_cycle;
  } entry_t;

  // reference arbiter of one channel: the hosts, the log requester, then the eviction requester
  class edg_arbiter_model;
    int hosts;
    int requesters;
    int second_requesters;
    int log_id;
    int evict_id;
    bit coherent;

    // eligibility and class as registered at the end of the previous cycle
    bit eligible[MAX_REQUESTERS];
    bit first_class[MAX_REQUESTERS];
    bit replay_active_previous;
    bit replay_fresh_previous;
    bit evict_gated_previous;
    int inflight;

    // filter terms of the last pick and the victim it was judged on
    bit slot_pick_previous[MAX_REQUESTERS];
    bit lookup_pick_previous;
    longint unsigned victim_line_previous;
    bit victim_lost_previous;
    bit victim_checked_previous;

    // capture rule, drain and flags registered for the pick
    int cycle;
    entry_t entries[MAX_ENTRIES];
    bit strict_next;
    bit logged_next;
    drain_t drain;
    int since_start;
    int pass_count;
    int walks_pending;
    bit head_kept[MAX_REQUESTERS];
    bit head_precut[MAX_REQUESTERS];
    bit picked_host_previous;
    longint unsigned picked_line_previous;

    // round robin positions and deficits
    int first_start;
    int zero_start;
    int turn_holder;
    int turn_start;
    int deficit[MAX_REQUESTERS];

    // share account: the hosts' plain and open levels as the pool keeps them for this one
    // channel, the log requester's as the channel keeps them, the weight sums and limits as
    // registered, the owed round and the second-class grant of the last cycle, which the log
    // requester's levels take now and the pool counts now for its entry in the next cycle
    int plain_level[MAX_REQUESTERS];
    int open_level[MAX_REQUESTERS];
    int plain_change[MAX_REQUESTERS];
    int open_change[MAX_REQUESTERS];
    bit counted_open[MAX_REQUESTERS];
    int counted_total;
    int host_total_previous;
    int host_open_previous;
    int channel_total_previous;
    int channel_open_previous;
    int log_limit;
    int owed_start;
    int owed_run;
    bit owed_paused;
    bit owed_pick;
    int accounted;

    // how the owed round chose: from the satisfied candidates while others were owed too, and
    // the pick one round over every owed candidate would have made
    bit owed_tiered;
    int owed_single_pick;

    function new(int hosts, bit coherent = 1);
      this.hosts = hosts;
      this.coherent = coherent;
      requesters = hosts + 2;
      second_requesters = hosts + 1;
      log_id = hosts;
      evict_id = hosts + 1;
      reset();
    endfunction

    function void reset();
      foreach (eligible[r]) begin
        eligible[r] = 0;
        first_class[r] = 0;
        deficit[r] = 0;
        slot_pick_previous[r] = 0;
      end
      replay_active_previous = 0;
      replay_fresh_previous = 0;
      evict_gated_previous = 0;
      lookup_pick_previous = 0;
      victim_line_previous = 0;
      victim_lost_previous = 0;
      victim_checked_previous = 0;
      inflight = 0;
      cycle = 0;
      foreach (entries[e]) begin
        entries[e].busy = 0;
        entries[e].done_cycle = NONE;
      end
      strict_next = 0;
      logged_next = 0;
      drain = DRAIN_DONE;
      since_start = 0;
      pass_count = 0;
      walks_pending = 0;
      foreach (head_kept[h]) begin
        head_kept[h]   = 0;
        head_precut[h] = 0;
      end
      picked_host_previous = 0;
      picked_line_previous = 0;
      first_start = 0;
      zero_start = 0;
      turn_holder = NONE;
      turn_start = 0;
      foreach (plain_level[r]) begin
        plain_level[r]  = 0;
        open_level[r]   = 0;
        plain_change[r] = 0;
        open_change[r]  = 0;
        counted_open[r] = 0;
      end
      counted_total = 0;
      host_total_previous = 0;
      host_open_previous = 0;
      channel_total_previous = 0;
      channel_open_previous = 0;
      log_limit = 0;
      owed_start = 0;
      owed_run = 0;
      owed_paused = 0;
      owed_pick = 0;
      owed_tiered = 0;
      owed_single_pick = NONE;
      accounted = NONE;
    endfunction

    function bit satisfied(int h);
      return plain_level[h] > 0;
    endfunction

    // a requester is owed while it is satisfied or its open level is above zero
    function bit owed(int h);
      return satisfied(h) || open_level[h] > 0;
    endfunction

    function int clamp(int value, int limit);
      if (value > limit) return limit;
      if (value < -limit) return -limit;
      return value;
    endfunction

    function bit caches(const ref cycle_t in, int h);
      return coherent && in.head_valid[h] && in.head_coherent[h] &&
          (in.head_opcode[h] == OPCODE_RDS || in.head_opcode[h] == OPCODE_RDO);
    endfunction

    // a walk step, or the lookup picked in the last cycle while a walk runs
    function bit lookup_blocked(const ref cycle_t in);
      return coherent && (in.step || (in.walking && lookup_pick_previous));
    endfunction

    // a host is a lookup when its head is on a coherent extent
    function bit lookup(const ref cycle_t in, int r);
      if (r == evict_id) return 1;
      if (r == log_id) return 0;
      return coherent && in.head_valid[r] && in.head_coherent[r];
    endfunction

    // free victim slots of host h less the pick of the last cycle, which the count lacks
    function bit slot_free(const ref cycle_t in, int h);
      return int'(in.slots[h]) > (slot_pick_previous[h] ? 1 : 0);
    endfunction

    // registered eligibility, then the live tracker entry, log request, slot, walk and victim
    function bit candidate(const ref cycle_t in, int r);
      if (r == log_id) return eligible[r] && in.log_entry_ok && in.log_request;
      if (r == evict_id) begin
        return eligible[r] && coherent && in.evict_entry_ok && in.victim_valid &&
            (!victim_checked_previous || (in.victim_line == victim_line_previous &&
                                          in.victim_lost == victim_lost_previous)) &&
            !lookup_blocked(in);
      end
      if (caches(in, r) && !slot_free(in, r)) return 0;
      if (lookup(in, r) && lookup_blocked(in)) return 0;
      return eligible[r] && in.entry_ok[r];
    endfunction

    // first requester of a set at or after a start position, in circular order
    function int search(bit set[MAX_REQUESTERS], int start, int count);
      for (int step = 0; step < count; step++) begin
        int r = (start + step) % count;
        if (set[r]) return r;
      end
      return NONE;
    endfunction

    // the requester picked this cycle and whether it is served as first class
    function int predict(const ref cycle_t in, output bit is_first);
      bit first_set[MAX_REQUESTERS];
      bit weighted_set[MAX_REQUESTERS];
      bit zero_set[MAX_REQUESTERS];
      bit any_first = 0;
      bit any_weighted = 0;
      bit any_zero = 0;
      is_first = 0;
      for (int r = 0; r < MAX_REQUESTERS; r++) begin
        bit c = (r < requesters) && candidate(in, r);
        bit second = c && !first_class[r] && r < second_requesters;
        first_set[r] = c && first_class[r];
        weighted_set[r] = second && in.weight[r] != 0;
        zero_set[r] = second && in.weight[r] == 0;
        any_first |= first_set[r];
        any_weighted |= weighted_set[r];
        any_zero |= zero_set[r];
      end
      owed_pick = 0;
      owed_tiered = 0;
      owed_single_pick = NONE;
      if (any_first) begin
        is_first = 1;
        return search(first_set, first_start, requesters);
      end
      if (!owed_paused) begin
        bit owed_set[MAX_REQUESTERS];
        bit satisfied_set[MAX_REQUESTERS];
        bit any_owed = 0;
        bit any_satisfied = 0;
        bit any_open = 0;
        for (int r = 0; r < MAX_REQUESTERS; r++) begin
          owed_set[r] = (r < second_requesters) && candidate(in, r) && !first_class[r] &&
              owed(r) && (r == log_id || !caches(in, r));
          satisfied_set[r] = owed_set[r] && satisfied(r);
          any_owed |= owed_set[r];
          any_satisfied |= satisfied_set[r];
          any_open |= owed_set[r] && !satisfied(r);
        end
        if (any_owed) begin
          owed_pick = 1;
          owed_single_pick = search(owed_set, owed_start, second_requesters);
          if (!any_satisfied) return owed_single_pick;
          owed_tiered = any_open;
          return search(satisfied_set, owed_start, second_requesters);
        end
      end
      if (any_weighted) begin
        if (turn_holder != NONE && weighted_set[turn_holder]) return turn_holder;
        return search(
            weighted_set, turn_holder != NONE ? turn_holder + 1 : turn_start, second_requesters
        );
      end
      if (any_zero) return search(zero_set, zero_start, second_requesters);
      return NONE;
    endfunction

    // whether a grant of the replay gate moves it on, as opposed to a start-walk eviction
    function bit replay_grant(int picked);
      if (picked == NONE || picked == log_id) return 0;
      if (picked == evict_id) return evict_gated_previous;
      return replay_active_previous;
    endfunction

    // the capture walk starts in this cycle
    function bit walk_start(const ref cycle_t in);
      return coherent && drain == DRAIN_PASS && pass_count == PASS_CYCLES - 1 && !in.stop &&
          !in.start;
    endfunction

    // end of cycle: move the round robin state and register the next eligibility
    function void commit(const ref cycle_t in, int picked, bit is_first);
      bit second = (picked != NONE) && !is_first;
      bit room;
      bit commit_picked = (picked != NONE) && (picked != log_id);
      bit fresh;
      bit gated;
      bit evict_gate_ok;

      bit round = second && !owed_pick;

      if (picked != NONE && is_first) begin
        first_start = (picked + 1) % requesters;
      end else if (owed_pick) begin
        owed_start = (picked + 1) % second_requesters;
        owed_paused = (owed_run == OWED_RUN - 1);
        owed_run++;
      end else if (second && in.weight[picked] == 0) begin
        zero_start = (picked + 1) % second_requesters;
        owed_run = 0;
        owed_paused = 0;
      end else if (second) begin
        owed_run = 0;
        owed_paused = 0;
        // deficit round robin with one-line requests: a turn adds the weight to what is left,
        // at most two quanta in all, and each grant takes one line
        if (picked != turn_holder || deficit[picked] == 0) begin
          int quantum = int'(in.weight[picked]);
          deficit[picked] += quantum;
          if (deficit[picked] > 2 * quantum - 1) deficit[picked] = 2 * quantum - 1;
          turn_holder = picked;
        end
        deficit[picked] -= 1;
        if (deficit[picked] == 0) begin
          turn_holder = NONE;
          turn_start  = (picked + 1) % second_requesters;
        end
      end

      // a requester with nothing queued keeps no deficit
      for (int r = 0; r < second_requesters; r++) begin
        bit present = (r == log_id) ? in.log_request : in.head_valid[r];
        bit charged = round && picked == r && in.weight[r] != 0;
        if (!present && !charged) begin
          deficit[r] = 0;
          if (turn_holder == r) begin
            turn_holder = NONE;
            turn_start  = (r + 1) % second_requesters;
          end
        end
      end

      // second-class lines in flight after this cycle, compared with the limit for the next
      inflight = inflight + (second ? 1 : 0) - int'(in.second_done);
      room = inflight < int'(in.inflight_limit);

      // the replay start walk is evicted before the first record, without a match
      fresh = in.replay_active && !in.replay_valid && (replay_fresh_previous ||
                                                       !replay_active_previous);
      gated = in.replay_active && !fresh;
      evict_gate_ok = !gated || (in.replay_valid && !commit_picked &&
                                 in.replay_opcode == OPCODE_EVICT &&
                                 in.replay_line == in.victim_line &&
                                 in.replay_lost == in.victim_lost);

      for (int h = 0; h < hosts; h++) begin
        bit head_ok = in.head_valid[h] && (picked != h || in.head_more[h]);
        bit gate_ok = !in.replay_active || (in.replay_valid && !commit_picked &&
                                            in.replay_host == h &&
                                            in.head_opcode[h] == in.replay_opcode &&
                                            in.head_line[h] == in.replay_line);
        eligible[h] = head_ok && gate_ok && capture_ok(in, h, picked) && in.max_ok[h] &&
            in.hazard_ready && !in.log_hold && (in.min_ok[h] || room);
        first_class[h] = in.min_ok[h];
      end
      eligible[evict_id] = coherent && in.victim_valid && picked != evict_id && evict_gate_ok &&
          capture_evict_ok(in, picked) && in.hazard_ready && !in.log_hold;
      first_class[evict_id] = 1;
      for (int h = 0; h < hosts; h++) slot_pick_previous[h] = (picked == h) && caches(in, h);
      lookup_pick_previous = picked != NONE && lookup(in, picked);
      victim_line_previous = in.victim_line;
      victim_lost_previous = in.victim_lost;
      victim_checked_previous = in.capturing || in.replay_active;
      capture_commit(in, picked);
      eligible[log_id] = in.hazard_ready && (in.log_urgent || room);
      first_class[log_id] = in.log_urgent;
      account(in);
      accounted = (second && picked < second_requesters) ? picked : NONE;
      replay_active_previous = in.replay_active;
      replay_fresh_previous = fresh;
      evict_gated_previous = gated;
      cycle++;
    endfunction

    // The hosts' levels take the changes counted in the last cycle, held within five of the
    // weight sums they were counted with per channel. The grant of the last cycle is counted now,
    // with this cycle's weights and flags and the sums of the last cycle. The log requester's
    // levels take the second-class grant of the last cycle, every one of the channel, against
    // sums that hold its weight while it asks, and are held within four such sums.
    function void account(const ref cycle_t in);
      int host_grants = (accounted != NONE && accounted < hosts) ? 1 : 0;
      int open_host_grants = (host_grants != 0 && !satisfied(accounted)) ? 1 : 0;
      bit channel_grant = accounted != NONE;
      bit open_channel_grant = channel_grant && !satisfied(accounted);
      int host_limit = 5 * ACCOUNT_CHANNELS * counted_total;
      int host_total = 0;
      int host_open = 0;
      int channel_total;
      int channel_open;
      int log_weight = int'(in.weight[log_id]);
      int plain_next[MAX_REQUESTERS];
      int open_next[MAX_REQUESTERS];

      for (int h = 0; h < hosts; h++) begin
        host_total += int'(in.weight[h]);
        if (!satisfied(h)) host_open += int'(in.weight[h]);
      end
      channel_total = host_total + (in.log_request ? log_weight : 0);
      channel_open = host_open + ((in.log_request && !satisfied(log_id)) ? log_weight : 0);

      for (int h = 0; h < hosts; h++) begin
        plain_next[h] = clamp(plain_level[h] + plain_change[h], host_limit);
        if (satisfied(h)) open_next[h] = 0;
        else if (counted_open[h]) open_next[h] = clamp(open_level[h] + open_change[h], host_limit);
        else open_next[h] = open_level[h];
      end
      plain_next[log_id] = clamp(plain_level[log_id] + (channel_grant ? log_weight : 0) -
                                 (accounted == log_id ? channel_total_previous : 0), log_limit);
      open_next[log_id] = satisfied(log_id) ? 0 :
          clamp(open_level[log_id] + (open_channel_grant ? log_weight : 0) -
                (accounted == log_id ? channel_open_previous : 0), log_limit);

      for (int h = 0; h < hosts; h++) begin
        int own = (accounted == h) ? 1 : 0;
        plain_change[h] = int'(in.weight[h]) * host_grants - host_total_previous * own;
        open_change[h]  = int'(in.weight[h]) * open_host_grants - host_open_previous * own;
        counted_open[h] = !satisfied(h);
      end
      counted_total = host_total_previous;

      for (int r = 0; r < second_requesters; r++) begin
        plain_level[r] = plain_next[r];
        open_level[r]  = open_next[r];
      end
      log_limit = 4 * channel_total_previous;
      channel_total_previous = channel_total;
      channel_open_previous = channel_open;
      host_total_previous = host_total;
      host_open_previous = host_open;
    endfunction

    function bit rule_on(const ref cycle_t in);
      return in.capturing || in.start || in.replay_active;
    endfunction

    // a command stops counting two cycles after its completion is reported
    function bit counted(int e, bit strict);
      if (!entries[e].busy || !entries[e].host || entries[e].strict != strict) return 0;
      if (entries[e].pick_cycle > cycle - 2) return 0;
      return entries[e].done_cycle == NONE || entries[e].done_cycle > cycle - 2;
    endfunction

    function longint unsigned picked_line(const ref cycle_t in, int picked);
      return (picked == evict_id) ? in.victim_line : in.head_line[picked];
    endfunction

    // a line is reported in flight when it equals the line of this cycle's or the last cycle's
    // host or eviction pick, or when its bucket holds a command committed under the rule
    function bit reported_in_flight(longint unsigned line, int picked, const ref cycle_t in);
      if (picked != NONE && picked != log_id && picked_line(in, picked) == line) return 1;
      if (picked_host_previous && picked_line_previous == line) return 1;
      foreach (entries[e]) begin
        if (counted(e, 1) && bucket_of(entries[e].line) == bucket_of(line)) return 1;
      end
      return 0;
    endfunction

    function bit host_in_flight();
      foreach (entries[e]) begin
        if (counted(e, 0) || counted(e, 1)) return 1;
      end
      return 0;
    endfunction

    function bit flush_hold(const ref cycle_t in);
      return in.start || (in.capturing && drain == DRAIN_FLUSH);
    endfunction

    function bit capture_ok(const ref cycle_t in, int h, int picked);
      bit ok = 1;
      longint unsigned age;
      if (rule_on(in)) begin
        // the line of the entry behind a picked head is not known in time
        if (picked == h) ok = 0;
        else if (reported_in_flight(in.head_line[h], picked, in)) ok = 0;
      end
      age = (in.time_now - in.head_arrival[h]) & 64'hffff;
      // the arrival of the entry behind a picked head is not known in time either
      if (in.hold_young && (age < HOLD_AGE - 1 || picked == h)) ok = 0;
      if (flush_hold(in)) ok = 0;
      if (in.capturing && (drain == DRAIN_PRECUT || drain == DRAIN_PASS || drain == DRAIN_WALK) &&
          !(head_kept[h] && head_precut[h])) begin
        ok = 0;
      end
      return ok;
    endfunction

    function bit capture_evict_ok(const ref cycle_t in, int picked);
      if (rule_on(in) && reported_in_flight(in.victim_line, picked, in)) return 0;
      return !flush_hold(in);
    endfunction

    // drain steps, the flags of the next pick and the commands in flight
    function void capture_commit(const ref cycle_t in, int picked);
      bit strict_pick = strict_next;
      bit flush_over = since_start >= FLUSH_CYCLES && !host_in_flight();
      bit precut_over = since_start >= SETTLE_CYCLES;
      bit started = walk_start(in);
      bit done = coherent && in.walk_done && in.walk_done_reason == REASON_CAPTURE &&
          walks_pending != 0;
      drain_t drain_next = drain;
      for (int h = 0; h < hosts; h++) begin
        if (in.head_valid[h] && !(head_kept[h] && !head_precut[h])) precut_over = 0;
      end
      walks_pending = walks_pending + (started ? 1 : 0) - (done ? 1 : 0);
      if (in.stop) drain_next = DRAIN_DONE;
      else if (in.start) drain_next = DRAIN_FLUSH;
      else if (drain == DRAIN_FLUSH && flush_over) drain_next = DRAIN_PRECUT;
      else if (drain == DRAIN_PRECUT && precut_over)
        drain_next = coherent ? DRAIN_PASS : DRAIN_DONE;
      else if (drain == DRAIN_PASS && pass_count == PASS_CYCLES - 1) drain_next = DRAIN_WALK;
      else if (drain == DRAIN_WALK && walks_pending == 0) drain_next = DRAIN_DONE;

      strict_next = rule_on(in);
      logged_next = in.capturing && !in.start && !in.stop && drain_next == DRAIN_DONE;
      if (drain != DRAIN_PASS) pass_count = 0;
      else if (pass_count < PASS_CYCLES - 1) pass_count++;
      drain = drain_next;
      if (in.start) since_start = 1;
      else if (since_start < SETTLE_CYCLES) since_start++;

      for (int h = 0; h < hosts; h++) begin
        head_kept[h]   = in.head_valid[h] && picked != h;
        head_precut[h] = (((in.head_arrival[h] - in.cut) & TIME_MASK) >> 47) != 0;
      end
      picked_host_previous = picked != NONE && picked != log_id;
      picked_line_previous = picked_host_previous ? picked_line(in, picked) : 0;

      for (int k = 0; k < COMPLETIONS; k++) begin
        if (in.complete_valid[k]) entries[in.complete_entry[k]].done_cycle = cycle;
      end
      if (picked != NONE) begin
        entry_t entry;
        entry.busy = 1;
        entry.host = picked != log_id;
        entry.strict = entry.host && strict_pick;
        entry.line = entry.host ? picked_line(in, picked) : 0;
        entry.pick_cycle = cycle;
        entry.done_cycle = NONE;
        entries[in.free_entry] = entry;
      end
    endfunction

  endclass

endpackage
