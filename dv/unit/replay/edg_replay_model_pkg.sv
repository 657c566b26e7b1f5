package edg_replay_model_pkg;

  localparam int MODEL_HOSTS = 8;
  localparam int LINE_RECORDS = 4;
  localparam int POOL_LINE_BITS = 36;

  // record types
  localparam int KIND_PAD = 0;
  localparam int KIND_COMMIT = 1;
  localparam int KIND_GAP = 2;
  localparam int KIND_START = 3;
  localparam int KIND_STOP = 4;
  localparam int KIND_DIVERGE = 5;
  // the step that stands for a marked log line, never a record type
  localparam int KIND_MARKED = 8;

  // opcode of an eviction record, which names no host
  localparam int OPCODE_EVICT = 7;

  // divergence causes
  localparam int CAUSE_MISMATCH = 0;
  localparam int CAUSE_TIMEOUT = 1;
  localparam int CAUSE_GAP = 2;
  localparam int CAUSE_HOST = 3;
  localparam int CAUSE_LOG_ERROR = 4;
  localparam int CAUSE_NONE = -1;

  // a divergence is reported this many cycles after the first cycle its condition holds
  localparam int DIVERGE_LATENCY = 2;
  // a record is at the gate no later than this many cycles after its line was popped
  localparam int REACH_AFTER_POP = 2;

  typedef struct {
    int              kind;
    int              cause;
    int              host;
    int              opcode;
    int              tag;
    longint unsigned line;
    int unsigned     seq;
    longint unsigned stamp;
  } log_record_t;

  typedef struct {
    int              opcode;
    longint unsigned line;
  } request_t;

  // a victim in the buffer, by its channel line and kind
  typedef struct {
    longint unsigned line;
    bit              lost;
  } victim_t;

  function automatic bit is_eviction(log_record_t r);
    return r.kind == KIND_COMMIT && r.opcode == OPCODE_EVICT;
  endfunction

  function automatic longint unsigned line_mask();
    return (64'd1 << POOL_LINE_BITS) - 1;
  endfunction

  // channel mapping of the specification: c = p[k-1:0] ^ p[12+k-1:12] ^ p[24+k-1:24]
  function automatic int channel_of(longint unsigned pool_line, int k);
    int channel = 0;
    for (int b = 0; b < k; b++) begin
      channel |= int'(pool_line[b] ^ pool_line[12+b] ^ pool_line[24+b]) << b;
    end
    return channel;
  endfunction

  function automatic longint unsigned channel_line_of(longint unsigned pool_line, int k);
    return pool_line >> k;
  endfunction

  function automatic longint unsigned pool_line_of(int channel, longint unsigned channel_line,
                                                   int k);
    longint unsigned pool_line = (channel_line << k) & line_mask();
    for (int b = 0; b < k; b++) begin
      pool_line[b] = 1'(channel >> b) ^ pool_line[12+b] ^ pool_line[24+b];
    end
    return pool_line;
  endfunction

  // record layout of the specification
  function automatic logic [127:0] pack_record(log_record_t r);
    logic [127:0] bits = '0;
    bits[2:0]    = 3'(r.kind);
    bits[5:3]    = 3'(r.cause);
    bits[8:6]    = 3'(r.host);
    bits[11:9]   = 3'(r.opcode);
    bits[19:12]  = 8'(r.tag);
    bits[55:20]  = 36'(r.line);
    bits[79:56]  = 24'(r.seq);
    bits[127:80] = 48'(r.stamp);
    return bits;
  endfunction

  // divergence record of the replay section; for a marked line r.line is its region line
  function automatic logic [127:0] pack_divergence(int cause, int channel, log_record_t r,
                                                   bit observed_valid, int observed_opcode,
                                                   longint unsigned observed_pool_line);
    logic [127:0] bits = '0;
    bits[2:0] = 3'(KIND_DIVERGE);
    bits[5:3] = 3'(cause);
    bits[7:6] = 2'(channel);
    if (cause == CAUSE_LOG_ERROR) begin
      bits[83:48] = 36'(r.line);
      return bits;
    end
    bits[47:24] = 24'(r.seq);
    if (cause != CAUSE_GAP) begin
      bits[10:8]  = 3'(r.host);
      bits[13:11] = 3'(r.opcode);
      bits[83:48] = 36'(r.line);
      if (observed_valid) begin
        bits[16:14]  = 3'(observed_opcode);
        bits[17]     = 1'b1;
        bits[119:84] = 36'(observed_pool_line);
      end
    end
    return bits;
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // a log as the capture writes it, with the records that matter to replay marked
  class replay_log;
    int channel;
    int k;
    int hosts;
    log_record_t records[$];
    bit marked[int];
    int unsigned next_seq;
    longint unsigned stamp;

    function new(int channel, int k, int hosts);
      this.channel = channel;
      this.k = k;
      this.hosts = hosts;
      next_seq = $urandom_range(1 << 20);
      stamp = {$urandom, $urandom} & ((64'd1 << 48) - 1);
    endfunction

    function log_record_t blank(int kind);
      log_record_t r;
      r.kind = kind;
      r.cause = 0;
      r.host = 0;
      r.opcode = 0;
      r.tag = 0;
      r.line = 0;
      r.seq = 0;
      r.stamp = 0;
      return r;
    endfunction

    function longint unsigned random_pool_line();
      longint unsigned channel_line = {$urandom, $urandom} & (line_mask() >> k);
      return pool_line_of(channel, channel_line, k);
    endfunction

    function void add_start();
      log_record_t r = blank(KIND_START);
      r.cause = $urandom_range(4, 1);
      r.seq   = next_seq;
      r.stamp = stamp;
      records.push_back(r);
    endfunction

    function void add_commit(int host, int opcode, longint unsigned pool_line);
      log_record_t r = blank(KIND_COMMIT);
      r.host = host;
      r.opcode = opcode;
      r.tag = $urandom_range(255);
      r.line = pool_line;
      r.seq = next_seq & 24'hFFFFFF;
      stamp += $urandom_range(40, 1);
      r.stamp = stamp & ((64'd1 << 48) - 1);
      next_seq += 1;
      records.push_back(r);
    endfunction

    function void add_random_commit(int host);
      add_commit(host, $urandom_range(6), random_pool_line());
    endfunction

    // an eviction record: opcode 7, host 0, tag 0 and the victim's kind in [5:3]
    function void add_eviction(bit lost, longint unsigned pool_line);
      add_commit(0, OPCODE_EVICT, pool_line);
      records[$].tag   = 0;
      records[$].cause = int'(lost);
    endfunction

    function void add_random_eviction();
      add_eviction(1'($urandom), random_pool_line());
    endfunction

    function void add_gap(int lost);
      log_record_t r = blank(KIND_GAP);
      r.line  = lost;
      r.seq   = next_seq & 24'hFFFFFF;
      r.stamp = stamp;
      next_seq += lost;
      records.push_back(r);
    endfunction

    // types 5 to 7 carry arbitrary fields
    function void add_bad(int kind);
      log_record_t r = blank(kind);
      r.cause = $urandom_range(7);
      r.host = $urandom_range(7);
      r.opcode = $urandom_range(7);
      r.tag = $urandom_range(255);
      r.line = {$urandom, $urandom} & line_mask();
      r.seq = $urandom_range(24'hFFFFFF);
      r.stamp = {$urandom, $urandom} & ((64'd1 << 48) - 1);
      records.push_back(r);
    endfunction

    function void add_stop();
      log_record_t r = blank(KIND_STOP);
      r.cause = $urandom_range(4, 1);
      r.seq   = next_seq & 24'hFFFFFF;
      r.stamp = stamp;
      records.push_back(r);
    endfunction

    function void add_skip();
      records.push_back(blank(chance(50) ? KIND_PAD : KIND_START));
    endfunction

    function void pad_line();
      while (records.size() % LINE_RECORDS != 0) records.push_back(blank(KIND_PAD));
    endfunction

    // whatever the region holds beyond the log: old records of every type
    function void add_stale_lines(int lines);
      pad_line();
      repeat (lines * LINE_RECORDS) begin
        int kind = $urandom_range(7);
        if (kind == KIND_COMMIT || chance(40)) add_random_commit($urandom_range(7));
        else if (kind >= KIND_DIVERGE) add_bad(kind);
        else records.push_back(blank(kind));
      end
    endfunction

    // a line whose log read failed, with records of a given type in it
    function int add_marked_line(int kind);
      int line;
      pad_line();
      line = records.size() / LINE_RECORDS;
      for (int r = 0; r < LINE_RECORDS; r++) begin
        if (kind == KIND_COMMIT) add_random_commit($urandom_range(hosts - 1));
        else if (kind == KIND_START) add_start();
        else records.push_back(blank(KIND_PAD));
      end
      marked[line] = 1;
      return line;
    endfunction

    function bit line_marked(int index);
      return marked.exists(index);
    endfunction

    function int line_count();
      return (records.size() + LINE_RECORDS - 1) / LINE_RECORDS;
    endfunction

    function logic [511:0] line_bits(int index);
      logic [511:0] bits = '0;
      for (int r = 0; r < LINE_RECORDS; r++) begin
        int position = index * LINE_RECORDS + r;
        if (position < records.size()) bits[128*r+:128] = pack_record(records[position]);
      end
      return bits;
    endfunction

    // each host's requests to the channel in commit order, as they reach its queue
    function void host_streams(output request_t streams[MODEL_HOSTS][$]);
      foreach (streams[h]) streams[h].delete();
      foreach (records[i]) begin
        request_t request;
        if (records[i].kind != KIND_COMMIT || records[i].host >= hosts) continue;
        if (is_eviction(records[i])) continue;
        request.opcode = records[i].opcode;
        request.line   = channel_line_of(records[i].line, k);
        streams[records[i].host].push_back(request);
      end
    endfunction

    // the victims that the eviction records name, in log order
    function void victim_stream(output victim_t victims[$]);
      victims.delete();
      foreach (records[i]) begin
        victim_t victim;
        if (!is_eviction(records[i])) continue;
        victim.line = channel_line_of(records[i].line, k);
        victim.lost = records[i].cause[0];
        victims.push_back(victim);
      end
    endfunction
  endclass

  // what the sequencer and its surroundings showed in one cycle
  typedef struct {
    bit              start;
    bit              active;
    int unsigned     length;
    int unsigned     timeout;
    bit              valid;
    int              host;
    int              opcode;
    longint unsigned line;
    bit              lost;
    bit              grant;
    bit              walk_done;
    bit              offer_valid;
    longint unsigned offer_line;
    bit              offer_lost;
    bit              head_valid[MODEL_HOSTS];
    int              head_opcode[MODEL_HOSTS];
    longint unsigned head_line[MODEL_HOSTS];
    bit              fatal[MODEL_HOSTS];
    bit              host_active[MODEL_HOSTS];
    bit              gate_active;
    bit              done;
    bit              log_done;
    bit              diverge;
    logic [127:0]    divergence;
    bit              pop;
    bit              line_valid;
    int              line_index;
  } cycle_t;

  typedef enum {
    PHASE_IDLE,
    PHASE_RUN,
    PHASE_DONE,
    PHASE_DIVERGED
  } phase_e;

  // reference of one channel's replay, written from the Replay section
  class replay_model;
    int channel;
    int k;
    int hosts;
    string failures[$];
    int checks;

    // the log and the records that replay steps through; a marked line is one step of its own,
    // kept as -1 - line, and nothing after it is ever reached
    log_record_t records[$];
    int kept[$];
    int length;

    phase_e phase;
    int position;
    int granted;
    int presented_cycles;
    int last_grant_cycle;
    int grant_cycles[$];
    bit previous_valid;
    bit eviction_granted;
    int walk_end_cycle;
    int walk_waits;
    int evictions_granted;
    int eviction_mismatches;
    int popped_cycle[int];

    // what has to follow
    bit done_due;
    int done_latest;
    bit divergence_due;
    bit divergence_exact;
    int divergence_cycle;
    int divergence_cause;
    int divergence_record;
    logic [127:0] divergence_bits;

    // outcome of the last replay
    int outcome_cause;
    int outcome_record;
    bit outcome_done;
    int outcome_grants;

    function new(int channel, int k, int hosts);
      this.channel = channel;
      this.k = k;
      this.hosts = hosts;
      checks = 0;
      walk_waits = 0;
      evictions_granted = 0;
      eviction_mismatches = 0;
      phase = PHASE_IDLE;
      clear_outcome();
    endfunction

    function void check(bit ok, int cycle, string what);
      checks++;
      if (!ok) failures.push_back($sformatf("cycle %0d, channel %0d: %s", cycle, channel, what));
    endfunction

    function void clear_outcome();
      outcome_cause  = CAUSE_NONE;
      outcome_record = -1;
      outcome_done   = 0;
      outcome_grants = 0;
    endfunction

    function void load(replay_log log);
      records = log.records;
      kept.delete();
      for (int line = 0; line < log.line_count(); line++) begin
        if (log.line_marked(line)) begin
          kept.push_back(-1 - line);
          break;
        end
        for (
            int i = line * LINE_RECORDS; i < (line + 1) * LINE_RECORDS && i < records.size(); i++
        ) begin
          if (records[i].kind != KIND_PAD && records[i].kind != KIND_START) kept.push_back(i);
        end
      end
    endfunction

    function bit more_records();
      return position < kept.size();
    endfunction

    function int line_of_step(int step);
      return (step < 0) ? -1 - step : step / LINE_RECORDS;
    endfunction

    function log_record_t current();
      log_record_t r;
      if (kept[position] >= 0) return records[kept[position]];
      r = records[0];
      r.kind = KIND_MARKED;
      r.cause = 0;
      r.host = 0;
      r.opcode = 0;
      r.tag = 0;
      r.line = line_of_step(kept[position]);
      r.seq = 0;
      r.stamp = 0;
      return r;
    endfunction

    // latest cycle the current record is at the gate, -1 while its line has not come or the
    // replay walk has not ended
    function int reach_cycle();
      int line = line_of_step(kept[position]);
      int reach = last_grant_cycle + 1;
      if (!popped_cycle.exists(line) || walk_end_cycle < 0) return -1;
      if (walk_end_cycle + 1 > reach) reach = walk_end_cycle + 1;
      if (popped_cycle[line] + REACH_AFTER_POP > reach)
        reach = popped_cycle[line] + REACH_AFTER_POP;
      return reach;
    endfunction

    // the record after the last grant decides what follows
    function void next_record(int cycle);
      log_record_t r;
      if (divergence_due) return;
      if (granted == length) begin
        done_due = 1;
        done_latest = cycle + 1;
        return;
      end
      if (!more_records()) return;
      r = current();
      if (r.kind == KIND_STOP) begin
        done_due = 1;
        done_latest = -1;
      end else if (r.kind == KIND_MARKED) begin
        divergence_due = 1;
        divergence_exact = 0;
        divergence_cycle = -1;
        divergence_cause = CAUSE_LOG_ERROR;
        divergence_record = int'(r.line);
        divergence_bits = pack_divergence(CAUSE_LOG_ERROR, channel, r, 0, 0, 0);
      end else if (r.kind != KIND_COMMIT) begin
        divergence_due = 1;
        divergence_exact = 0;
        divergence_cycle = -1;
        divergence_cause = CAUSE_GAP;
        divergence_record = kept[position];
        divergence_bits = pack_divergence(CAUSE_GAP, channel, r, 0, 0, 0);
      end
    endfunction

    function void start(int cycle, int unsigned length);
      this.length = length;
      phase = PHASE_RUN;
      position = 0;
      granted = 0;
      presented_cycles = 0;
      last_grant_cycle = cycle;
      grant_cycles.delete();
      previous_valid   = 0;
      eviction_granted = 0;
      walk_end_cycle   = -1;
      popped_cycle.delete();
      done_due = 0;
      divergence_due = 0;
      clear_outcome();
      next_record(cycle);
    endfunction

    function void line_popped(int line, int cycle);
      popped_cycle[line] = cycle;
    endfunction

    // one cycle, compared after the design has settled
    function void step(cycle_t c, int cycle);
      // gate of the arbiter
      check(c.gate_active == (c.active && !c.done), cycle, $sformatf(
            "gate active %0b with replay active %0b and done %0b", c.gate_active, c.active, c.done
            ));
      check(!c.valid || c.gate_active, cycle, "record presented outside the gate");
      check(c.log_done == c.done, cycle, "log done differs from done");
      check(!c.pop || c.line_valid, cycle, "pop without a line");

      if (c.start) begin
        check(!c.done && !c.diverge && !c.valid, cycle,
              "done, diverge or a record in the start cycle");
        start(cycle, c.length);
        return;
      end

      if (!c.active) begin
        check(!c.valid && !c.pop && !c.diverge, cycle, "record, pop or divergence while inactive");
        if (phase == PHASE_RUN) begin
          divergence_due = 0;
          done_due = 0;
        end
        if (phase != PHASE_IDLE && phase != PHASE_DONE) phase = PHASE_IDLE;
        if (phase == PHASE_DONE) check(c.done, cycle, "done fell without a start");
        previous_valid = 0;
        return;
      end

      if (phase == PHASE_IDLE) begin
        check(!c.valid && !c.diverge && !c.pop, cycle, "activity outside a replay");
        return;
      end

      if (c.pop) line_popped(c.line_index, cycle);

      // nothing is presented until the replay walk of the channel has ended
      if (phase == PHASE_RUN && walk_end_cycle < 0) begin
        check(!c.valid && !c.diverge, cycle, "record or divergence before the replay walk ended");
        walk_waits++;
        if (c.walk_done) walk_end_cycle = cycle;
      end

      // done
      if (phase == PHASE_DONE) begin
        check(c.done, cycle, "done fell without a start");
        check(!c.valid && !c.grant && !c.diverge, cycle, "record, grant or divergence after done");
        return;
      end
      if (c.done) begin
        check(phase == PHASE_RUN && done_due, cycle, "done not expected");
        phase = PHASE_DONE;
        outcome_done = 1;
        outcome_grants = granted;
        return;
      end
      if (done_due && done_latest < 0 && reach_cycle() >= 0) done_latest = reach_cycle() + 1;
      if (done_due && done_latest >= 0) begin
        check(cycle < done_latest, cycle, $sformatf("done late, due by cycle %0d", done_latest));
        if (cycle >= done_latest) done_due = 0;
      end

      if (phase == PHASE_DIVERGED) begin
        check(!c.valid && !c.grant && !c.diverge && !c.pop, cycle,
              "record, grant, pop or second divergence after a divergence");
        return;
      end

      // presented record
      if (c.valid) begin
        log_record_t r;
        check(more_records(), cycle, "record presented past the end of the log");
        if (more_records()) begin
          r = current();
          check(r.kind == KIND_COMMIT, cycle, $sformatf(
                "record %0d of type %0d presented", kept[position], r.kind));
          check(!is_eviction(r) || c.lost == r.cause[0], cycle, $sformatf(
                "eviction record %0d presented with kind %0d", kept[position], c.lost));
          check(c.host == r.host && c.opcode == r.opcode && c.line == channel_line_of(r.line, k),
                cycle, $sformatf(
                "presented host %0d opcode %0d line %0h, record %0d has %0d %0d %0h",
                c.host,
                c.opcode,
                c.line,
                kept[position],
                r.host,
                r.opcode,
                channel_line_of(
                    r.line, k
                )
                ));
          check(granted < length, cycle, "record presented after the length");
        end
        presented_cycles++;
      end

      // grant of the presented record
      if (c.grant) begin
        check(previous_valid, cycle, "grant without a record the cycle before");
        if (grant_cycles.size() != 0) begin
          check(cycle - grant_cycles[$] >= 2, cycle, "grants faster than half rate");
        end
        grant_cycles.push_back(cycle);
        if (more_records() && is_eviction(current())) evictions_granted++;
        eviction_granted = more_records() && is_eviction(current());
        granted++;
        position++;
        presented_cycles = 0;
        last_grant_cycle = cycle;
        next_record(cycle);
      end else if (c.valid && more_records() && !divergence_due &&
                   !(eviction_granted && is_eviction(
              current()
          ))) begin
        // Divergence conditions of a record waiting at the gate. An eviction record is judged
        // against the oldest victim, which names no host, and not in the cycle after an eviction
        // grant, whose victim the offer then still shows.
        log_record_t r = current();
        int h = r.host;
        bit eviction = is_eviction(r);
        bit head = eviction ? c.offer_valid : (h < hosts) && c.head_valid[h];
        int observed_opcode = eviction ? OPCODE_EVICT : c.head_opcode[h];
        longint unsigned observed_line = eviction ? c.offer_line : c.head_line[h];
        bit differs = eviction ? (c.offer_line != channel_line_of(
            r.line, k
        ) || int'(c.offer_lost) != r.cause) :
            (c.head_opcode[h] != r.opcode || c.head_line[h] != channel_line_of(
            r.line, k
        ));
        bit mismatch = head && differs;
        bit timeout = (c.timeout != 0) && (presented_cycles >= int'(c.timeout));
        bit down = !eviction && ((h >= hosts) || c.fatal[h] || !c.host_active[h]);
        if (eviction && mismatch) eviction_mismatches++;
        if (mismatch || timeout || down) begin
          divergence_due = 1;
          divergence_exact = 1;
          divergence_cycle = cycle + DIVERGE_LATENCY;
          divergence_cause = mismatch ? CAUSE_MISMATCH : timeout ? CAUSE_TIMEOUT : CAUSE_HOST;
          divergence_record = kept[position];
          divergence_bits = pack_divergence(
              divergence_cause,
              channel,
              r,
              head,
              head ? observed_opcode : 0,
              head ? pool_line_of(
                  channel, observed_line, k) : 0
          );
          done_due = 0;
        end
      end
      previous_valid = c.valid;
      if (!c.grant) eviction_granted = 0;

      // divergence
      if (c.diverge) begin
        check(divergence_due, cycle, "divergence not expected");
        if (divergence_due) begin
          if (divergence_exact) begin
            check(cycle == divergence_cycle, cycle, $sformatf(
                  "divergence due in cycle %0d", divergence_cycle));
          end else begin
            check(reach_cycle() >= 0 && cycle <= reach_cycle() + DIVERGE_LATENCY, cycle,
                  "gap divergence late or before its line");
          end
          check(c.divergence == divergence_bits, cycle, $sformatf(
                "divergence %032h, expected %032h", c.divergence, divergence_bits));
          outcome_cause  = divergence_cause;
          outcome_record = divergence_record;
          outcome_grants = granted;
        end
        phase = PHASE_DIVERGED;
        divergence_due = 0;
      end else if (divergence_due) begin
        if (divergence_exact) begin
          check(cycle < divergence_cycle, cycle, "divergence missing");
          if (cycle >= divergence_cycle) divergence_due = 0;
        end else if (reach_cycle() >= 0) begin
          check(cycle < reach_cycle() + DIVERGE_LATENCY, cycle, "gap divergence missing");
          if (cycle >= reach_cycle() + DIVERGE_LATENCY) divergence_due = 0;
        end
      end
    endfunction

    // spacing of the grants of the last replay, for runs that never starve the gate
    function bit half_rate();
      for (int i = 1; i < grant_cycles.size(); i++) begin
        if (grant_cycles[i] - grant_cycles[i-1] != 2) return 0;
      end
      return 1;
    endfunction
  endclass

endpackage
