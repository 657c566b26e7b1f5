package edg_trace_logger_model_pkg;

  typedef bit [127:0] record_bits_t;
  typedef bit [511:0] line_bits_t;

  localparam bit [2:0] KIND_PAD = 3'd0;
  localparam bit [2:0] KIND_COMMIT = 3'd1;
  localparam bit [2:0] KIND_GAP = 3'd2;
  localparam bit [2:0] KIND_START = 3'd3;
  localparam bit [2:0] KIND_STOP = 3'd4;

  // field positions of the record table
  function automatic record_bits_t make_record(bit [2:0] kind, bit [2:0] cause, bit [2:0] host,
                                               bit [2:0] opcode, bit [7:0] tag, bit [35:0] line,
                                               bit [23:0] seq, bit [47:0] time_value);
    record_bits_t r;
    r = '0;
    r[2:0] = kind;
    r[5:3] = cause;
    r[8:6] = host;
    r[11:9] = opcode;
    r[19:12] = tag;
    r[55:20] = line;
    r[79:56] = seq;
    r[127:80] = time_value;
    return r;
  endfunction

  function automatic bit [2:0] kind_of(record_bits_t r);
    return r[2:0];
  endfunction

  function automatic bit [35:0] line_of(record_bits_t r);
    return r[55:20];
  endfunction

  function automatic bit [23:0] seq_of(record_bits_t r);
    return r[79:56];
  endfunction

  function automatic bit [47:0] time_of(record_bits_t r);
    return r[127:80];
  endfunction

  // signed distance from one time base value to a later one, modulo 2^48
  function automatic longint time_after(longint earlier, bit [47:0] later);
    bit [47:0] difference;
    difference = later - 48'(earlier);
    return longint'(signed'(difference));
  endfunction

  // channel c = p[k-1:0] xor p[12+k-1:12] xor p[24+k-1:24]
  function automatic int unsigned channel_of_pool_line(bit [35:0] p, int unsigned k);
    int unsigned c;
    c = 0;
    for (int unsigned b = 0; b < k; b++) begin
      c = c | (int'(p[b] ^ p[12+b] ^ p[24+b]) << b);
    end
    return c;
  endfunction

  // a commit the channel should log, with the time base value of the cycle it reached the logger
  typedef struct {
    record_bits_t record;
    bit [23:0]    seq;
    longint       time_in;
  } commit_t;

  // one capture on one channel, from its arm to its flush
  class capture_model;
    bit           lossless;
    int unsigned  limit;
    record_bits_t start_record;
    record_bits_t stop_record;
    bit           started;
    bit           stopped;
    commit_t      commits      [$];
    string        errors       [$];

    // results of the last check
    int unsigned  records_seen;
    int unsigned  lost_seen;
    int unsigned  gaps_seen;
    int unsigned  pads_seen;

    function new(bit lossless_mode, int unsigned record_limit);
      lossless = lossless_mode;
      limit    = record_limit;
      started  = 1'b0;
      stopped  = 1'b0;
    endfunction

    function void start(bit [2:0] cause, bit [23:0] next_seq, bit [47:0] cut);
      start_record = make_record(KIND_START, cause, 0, 0, 0, 0, next_seq, cut);
      started      = 1'b1;
    endfunction

    function void commit(bit [2:0] host, bit [2:0] opcode, bit [7:0] tag, bit [35:0] pool_line,
                         bit [23:0] seq, bit [47:0] arrival, longint time_in);
      commit_t c;
      c.record  = make_record(KIND_COMMIT, 0, host, opcode, tag, pool_line, seq, arrival);
      c.seq     = seq;
      c.time_in = time_in;
      commits.push_back(c);
    endfunction

    // an eviction record names no host and no tag, and its cause field is the victim's kind
    function void eviction(bit lost, bit [35:0] pool_line, bit [23:0] seq, bit [47:0] pick_time,
                           longint time_in);
      commit_t c;
      c.record  = make_record(KIND_COMMIT, {2'b00, lost}, 0, 3'd7, 0, pool_line, seq, pick_time);
      c.seq     = seq;
      c.time_in = time_in;
      commits.push_back(c);
    endfunction

    function void stop(bit [2:0] cause, bit [23:0] next_seq, bit [47:0] time_value);
      stop_record = make_record(KIND_STOP, cause, 0, 0, 0, 0, next_seq, time_value);
      stopped     = 1'b1;
    endfunction

    function void error(string text);
      errors.push_back(text);
    endfunction

    // walk the spilled lines in region order against the commits offered to the channel
    function void check(line_bits_t lines[$], int unsigned records_counter,
                        int unsigned dropped_counter, int unsigned spilled_counter);
      record_bits_t records       [$];
      int unsigned  next_commit;
      bit           stop_found;
      int unsigned  stop_position;

      records_seen = 0;
      lost_seen    = 0;
      gaps_seen    = 0;
      pads_seen    = 0;
      foreach (lines[n]) begin
        for (int i = 0; i < 4; i++) records.push_back(lines[n][128*i+:128]);
      end
      if (spilled_counter != lines.size()) begin
        error($sformatf("TRACE_SPILLED %0d, %0d lines written", spilled_counter, lines.size()));
      end
      if (records.size() == 0) begin
        error("no line spilled");
        return;
      end
      if (records[0] != start_record) begin
        error($sformatf("first record %h, expected start %h", records[0], start_record));
      end

      next_commit = 0;
      stop_found = 1'b0;
      stop_position = 0;
      for (int r = 1; r < records.size() && !stop_found; r++) begin
        record_bits_t rec;
        rec = records[r];
        case (kind_of(
            rec
        ))
          KIND_COMMIT: begin
            if (next_commit >= commits.size()) begin
              error($sformatf("record %0d: commit %h beyond the %0d offered", r, rec, commits.size()
                    ));
            end else if (rec != commits[next_commit].record) begin
              error($sformatf(
                    "record %0d: commit %h, expected %h (seq %0d)",
                    r,
                    rec,
                    commits[next_commit].record,
                    commits[next_commit].seq
                    ));
              next_commit++;
            end else begin
              next_commit++;
            end
            records_seen++;
          end
          KIND_GAP: begin
            bit [35:0] count;
            count = line_of(rec);
            gaps_seen++;
            if (rec[19:3] != '0) error($sformatf("record %0d: gap %h has fields set", r, rec));
            if (count == 0 || next_commit + count > commits.size()) begin
              error($sformatf(
                    "record %0d: gap of %0d at commit %0d of %0d",
                    r,
                    count,
                    next_commit,
                    commits.size()
                    ));
            end else begin
              if (seq_of(rec) != commits[next_commit].seq) begin
                error($sformatf(
                      "record %0d: gap names seq %0d, first lost is %0d",
                      r,
                      seq_of(
                          rec
                      ),
                      commits[next_commit].seq
                      ));
              end
              // written after its last loss and before the next commit it precedes
              if (time_after(commits[next_commit+count-1].time_in, time_of(rec)) <= 0) begin
                error($sformatf(
                      "record %0d: gap time %0d not after the loss at %0d",
                      r,
                      time_of(
                          rec
                      ),
                      commits[next_commit+count-1].time_in
                      ));
              end
              if (r + 1 < records.size() && kind_of(
                      records[r+1]
                  ) == KIND_COMMIT && next_commit + count < commits.size() && time_after(
                      commits[next_commit+count].time_in, time_of(rec)
                  ) > 0) begin
                error($sformatf(
                      "record %0d: gap time %0d after the next commit at %0d",
                      r,
                      time_of(
                          rec
                      ),
                      commits[next_commit+count].time_in
                      ));
              end
              next_commit += count;
              lost_seen += count;
            end
          end
          KIND_STOP: begin
            stop_found = 1'b1;
            stop_position = r;
            if (rec != stop_record) begin
              error($sformatf("record %0d: stop %h, expected %h", r, rec, stop_record));
            end
          end
          default: begin
            error($sformatf("record %0d: type %0d before the stop, %h", r, kind_of(rec), rec));
          end
        endcase
      end

      if (!stop_found) begin
        error("no stop record");
      end else begin
        // padding to the end of the stop's line, and nothing after it
        if (stop_position / 4 != lines.size() - 1) begin
          error($sformatf("stop in line %0d of %0d", stop_position / 4, lines.size()));
        end
        for (int r = stop_position + 1; r < records.size(); r++) begin
          if (records[r] != '0) error($sformatf("record %0d after the stop is %h", r, records[r]));
          pads_seen++;
        end
      end

      if (next_commit != commits.size()) begin
        if (limit == 0 || records_seen != limit) begin
          error($sformatf(
                "%0d of %0d commits accounted for, %0d recorded, limit %0d",
                next_commit,
                commits.size(),
                records_seen,
                limit
                ));
        end
      end
      if (limit != 0 && records_seen > limit) begin
        error($sformatf("%0d commit records over the limit of %0d", records_seen, limit));
      end
      if (lossless && lost_seen != 0)
        error($sformatf("%0d records lost in lossless mode", lost_seen));
      if (records_counter != records_seen) begin
        error($sformatf("TRACE_RECORDS %0d, %0d commit records", records_counter, records_seen));
      end
      if (dropped_counter != lost_seen) begin
        error($sformatf("TRACE_DROPPED %0d, gap records count %0d", dropped_counter, lost_seen));
      end
    endfunction
  endclass

endpackage
