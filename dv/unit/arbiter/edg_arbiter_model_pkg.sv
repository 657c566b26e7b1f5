package edg_arbiter_model_pkg;

  localparam int MAX_REQUESTERS = 16;
  localparam int NONE = -1;

  // what the arbiter sees in one cycle
  typedef struct {
    bit              head_valid[MAX_REQUESTERS];
    bit              head_more[MAX_REQUESTERS];
    int unsigned     head_opcode[MAX_REQUESTERS];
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
  } cycle_t;

  // reference arbiter of one channel: nine requesters, the log requester last
  class edg_arbiter_model;
    int hosts;
    int requesters;
    int log_id;

    // eligibility and class as registered at the end of the previous cycle
    bit eligible[MAX_REQUESTERS];
    bit first_class[MAX_REQUESTERS];
    bit replay_active_previous;
    int inflight;

    // round robin positions and deficits
    int first_start;
    int zero_start;
    int turn_holder;
    int turn_start;
    int deficit[MAX_REQUESTERS];

    function new(int hosts);
      this.hosts = hosts;
      requesters = hosts + 1;
      log_id = hosts;
      reset();
    endfunction

    function void reset();
      foreach (eligible[r]) begin
        eligible[r] = 0;
        first_class[r] = 0;
        deficit[r] = 0;
      end
      replay_active_previous = 0;
      inflight = 0;
      first_start = 0;
      zero_start = 0;
      turn_holder = NONE;
      turn_start = 0;
    endfunction

    // registered eligibility, then the live tracker entry and log request
    function bit candidate(const ref cycle_t in, int r);
      if (r == log_id) return eligible[r] && in.log_entry_ok && in.log_request;
      return eligible[r] && in.entry_ok[r];
    endfunction

    // first requester of a set at or after a start position, in circular order
    function int search(bit set[MAX_REQUESTERS], int start);
      for (int step = 0; step < requesters; step++) begin
        int r = (start + step) % requesters;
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
        first_set[r] = c && first_class[r];
        weighted_set[r] = c && !first_class[r] && in.weight[r] != 0;
        zero_set[r] = c && !first_class[r] && in.weight[r] == 0;
        any_first |= first_set[r];
        any_weighted |= weighted_set[r];
        any_zero |= zero_set[r];
      end
      if (any_first) begin
        is_first = 1;
        return search(first_set, first_start);
      end
      if (any_weighted) begin
        if (turn_holder != NONE && weighted_set[turn_holder]) return turn_holder;
        return search(weighted_set, turn_holder != NONE ? turn_holder + 1 : turn_start);
      end
      if (any_zero) return search(zero_set, zero_start);
      return NONE;
    endfunction

    // end of cycle: move the round robin state and register the next eligibility
    function void commit(const ref cycle_t in, int picked, bit is_first);
      bit second = (picked != NONE) && !is_first;
      bit room;
      bit host_picked = (picked != NONE) && (picked != log_id);

      if (picked != NONE && is_first) begin
        first_start = (picked + 1) % requesters;
      end else if (second && in.weight[picked] == 0) begin
        zero_start = (picked + 1) % requesters;
      end else if (second) begin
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
          turn_start  = (picked + 1) % requesters;
        end
      end

      // a requester with nothing queued keeps no deficit
      for (int r = 0; r < requesters; r++) begin
        bit present = (r == log_id) ? in.log_request : in.head_valid[r];
        bit charged = second && picked == r && in.weight[r] != 0;
        if (!present && !charged) deficit[r] = 0;
      end

      // second-class lines in flight after this cycle, compared with the limit for the next
      inflight = inflight + (second ? 1 : 0) - int'(in.second_done);
      room = inflight < int'(in.inflight_limit);

      for (int h = 0; h < hosts; h++) begin
        bit head_ok = in.head_valid[h] && (picked != h || in.head_more[h]);
        bit gate_ok = !in.replay_active || (in.replay_valid && !host_picked &&
                                            in.replay_host == h &&
                                            in.head_opcode[h] == in.replay_opcode &&
                                            in.head_line[h] == in.replay_line);
        eligible[h] = head_ok && gate_ok && in.max_ok[h] && in.hazard_ready && !in.log_hold &&
            (in.min_ok[h] || room);
        first_class[h] = in.min_ok[h];
      end
      eligible[log_id] = in.hazard_ready && (in.log_urgent || room);
      first_class[log_id] = in.log_urgent;
      replay_active_previous = in.replay_active;
    endfunction

  endclass

endpackage
