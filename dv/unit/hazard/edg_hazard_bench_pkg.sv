package edg_hazard_bench_pkg;
  import edg_pkg::*;
  import edg_hazard_model_pkg::*;

  localparam int unsigned LINE_SET = 4;

  // lines of the random run; the second differs from the first only in its top bit
  localparam logic [POOL_LINE_W-1:0] LINES[LINE_SET] = '{
      36'h0_0000_0040,
      36'h8_0000_0040,
      36'h0_0000_0041,
      36'h7_ffff_ffc0
  };

  // The tracker and arbiter side of the hazard unit: grants from a free list, the issue
  // port's ready, completions after a delay or on request, and the reference model.
  class edg_hazard_bench;
    int unsigned                       trackers;
    edg_hazard_model                   model;

    int                                cycle;
    bit                                entry_busy        [];
    bit                                entry_issued      [];
    bit                                entry_hold        [];
    int                                complete_at       [];
    int                                free_at           [];
    int                                issued_cycle      [];

    // stimulus settings
    bit                                in_reset;
    bit                                random_grants;
    bit                                honor_ready;
    bit                                hold_new;
    bit                                strict_toggle;
    bit                                strict_wanted;
    bit                                strict_value;
    int unsigned                       grant_percent;
    int unsigned                       ready_percent;
    int unsigned                       unique_percent;
    int unsigned                       delay_min;
    int unsigned                       delay_max;
    int unsigned                       line_count;
    int unsigned                       coherent_percent;

    // directed requests for the coming cycle
    bit                                want_grant;
    bit                                want_coherent;
    logic            [POOL_LINE_W-1:0] want_line;
    int                                want_entry;
    int                                granted_entry;
    int                                force_complete    [2 ];

    // what was driven in the current cycle
    grant_t                            grant;
    complete_t       [COMPLETE_PORTS-1:0] complete;
    bit                                ready;

    bit                                last_grant_valid;
    int                                last_grant_entry;
    logic            [POOL_LINE_W-1:0] last_grant_line;
    bit                                last_grant_strict;
    bit                                ready_seen        [2 ];
    int                                quiet_cycles;
    int unsigned                       errors;
    string                             case_name;

    function new(int unsigned entries, int unsigned issue_bound);
      trackers      = entries;
      model         = new(issue_bound);
      entry_busy    = new[entries];
      entry_issued  = new[entries];
      entry_hold    = new[entries];
      complete_at   = new[entries];
      free_at       = new[entries];
      issued_cycle  = new[entries];
      cycle         = 0;
      errors        = 0;
      case_name     = "reset";
      strict_value  = 1'b0;
      ready_seen[0] = 1'b0;
      ready_seen[1] = 1'b0;
      in_reset      = 1'b0;
      settle();
      clear();
    endfunction

    function void fail(string text);
      errors++;
      $display("ERROR at cycle %0d (%s): %s", cycle, case_name, text);
    endfunction

    function void expect_that(bit condition, string text);
      if (!condition) fail(text);
    endfunction

    // quiet settings at the start of every case
    function void settle();
      random_grants  = 1'b0;
      honor_ready    = 1'b0;
      hold_new       = 1'b1;
      strict_toggle  = 1'b0;
      strict_wanted  = 1'b0;
      strict_value   = 1'b0;
      coherent_percent = 0;
      want_coherent  = 1'b0;
      ready_percent  = 100;
      grant_percent  = 0;
      unique_percent = 0;
      delay_min      = 1;
      delay_max      = 1;
      line_count     = 2;
      for (int e = 0; e < int'(trackers); e++) begin
        issued_cycle[e] = -1;
      end
    endfunction

    // forget every entry, as a reset of the unit does
    function void clear();
      for (int e = 0; e < int'(trackers); e++) begin
        entry_busy[e]   = 1'b0;
        entry_issued[e] = 1'b0;
        entry_hold[e]   = 1'b0;
        complete_at[e]  = -1;
        free_at[e]      = 0;
        issued_cycle[e] = -1;
      end
      last_grant_valid  = 1'b0;
      want_grant        = 1'b0;
      want_entry        = -1;
      force_complete[0] = -1;
      force_complete[1] = -1;
      quiet_cycles      = 0;
      model.reset();
    endfunction

    function int pick_free();
      int start;
      start = int'($urandom_range(trackers - 1));
      for (int n = 0; n < int'(trackers); n++) begin
        int e;
        e = (start + n) % int'(trackers);
        if (!entry_busy[e] && free_at[e] <= cycle) return e;
      end
      return -1;
    endfunction

    function logic [POOL_LINE_W-1:0] random_line();
      if ($urandom_range(99) < unique_percent) begin
        return POOL_LINE_W'({$urandom(), $urandom()});
      end
      return LINES[$urandom_range(line_count-1)];
    endfunction

    // The arbiter commits a strict entry only when no command to its line is in flight,
    // counting the grant that is still ahead of the model.
    function bit line_in_flight(logic [POOL_LINE_W-1:0] line);
      if (last_grant_valid && last_grant_line == line) return 1'b1;
      foreach (model.pending[i]) begin
        if (model.pending[i].line == line) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit live_in_flight();
      if (last_grant_valid && !last_grant_strict) return 1'b1;
      foreach (model.pending[i]) begin
        if (!model.pending[i].strict) return 1'b1;
      end
      return 1'b0;
    endfunction

    function logic [POOL_LINE_W-1:0] strict_line();
      logic [POOL_LINE_W-1:0] line;
      line = random_line();
      while (line_in_flight(line)) line = POOL_LINE_W'({$urandom(), $urandom()});
      return line;
    endfunction

    // inputs of the unit for the coming cycle
    function void drive();
      grant    = '0;
      complete = '0;
      ready    = 1'b0;
      if (!in_reset) begin
        int start;

        // completions, directed ones first
        for (int k = 0; k < 2; k++) begin
          if (force_complete[k] >= 0) begin
            complete[k].valid = 1'b1;
            complete[k].entry = TRACKER_ID_W'(force_complete[k]);
          end
        end
        start = int'($urandom_range(trackers - 1));
        for (int n = 0; n < int'(trackers); n++) begin
          int e;
          int k;
          e = (start + n) % int'(trackers);
          k = int'($urandom_range(1));
          if (entry_issued[e] && complete_at[e] >= 0 && complete_at[e] <= cycle &&
              force_complete[0] != e && force_complete[1] != e) begin
            if (complete[k].valid) k = 1 - k;
            if (!complete[k].valid) begin
              complete[k].valid = 1'b1;
              complete[k].entry = TRACKER_ID_W'(e);
            end
          end
        end

        // A capture starts with a drain, so strict grants begin only once every live command
        // has completed, and they end at any time.
        if (strict_toggle && $urandom_range(999) < 4) begin
          if (strict_value) strict_value = 1'b0;
          else strict_wanted = 1'b1;
        end
        if (strict_wanted && !live_in_flight()) begin
          strict_value  = 1'b1;
          strict_wanted = 1'b0;
        end

        // grant
        if (want_grant) begin
          granted_entry = pick_free();
          if (want_entry >= 0) begin
            if (entry_busy[want_entry] || free_at[want_entry] > cycle) begin
              fail($sformatf("entry %0d is not free for a directed grant", want_entry));
            end
            granted_entry = want_entry;
          end
          if (granted_entry < 0) begin
            fail("no free entry for a directed grant");
          end else begin
            grant.valid       = 1'b1;
            grant.entry       = TRACKER_ID_W'(granted_entry);
            grant.header.line = want_line;
            grant.header.coherent = want_coherent;
            grant.strict      = strict_value;
            if (strict_value && line_in_flight(want_line)) begin
              fail("a directed strict grant names a line in flight");
            end
          end
          want_grant = 1'b0;
          want_entry = -1;
          want_coherent = 1'b0;
        end else if (random_grants && !strict_wanted && $urandom_range(
                99
            ) < grant_percent && (!honor_ready || ready_seen[1])) begin
          int e;
          e = pick_free();
          if (e >= 0) begin
            grant.valid       = 1'b1;
            grant.entry       = TRACKER_ID_W'(e);
            grant.header.line = strict_value ? strict_line() : random_line();
            grant.requester   = REQUESTER_ID_W'($urandom_range(8));
            grant.seq         = SEQ_W'($urandom());
            grant.strict      = strict_value;
            grant.header.coherent = ($urandom_range(99) < coherent_percent);
          end
        end
        if (grant.valid) begin
          entry_busy[grant.entry]   = 1'b1;
          entry_hold[grant.entry]   = hold_new;
          issued_cycle[grant.entry] = -1;
        end

        ready = ($urandom_range(99) < ready_percent);
      end
      force_complete[0] = -1;
      force_complete[1] = -1;
    endfunction

    // outputs of the unit in the cycle that just ended
    function void observe(issue_t issue, bit arbiter_ready);
      if (in_reset) begin
        expect_that(!issue.valid, "issue valid in reset");
        expect_that(!arbiter_ready, "arbiter ready in reset");
        cycle++;
        return;
      end

      if (last_grant_valid) model.commit(last_grant_entry, last_grant_line, last_grant_strict);
      last_grant_valid  = grant.valid;
      last_grant_entry  = int'(grant.entry);
      last_grant_line   = grant.header.line;
      last_grant_strict = grant.strict;

      if (issue.valid && ready) begin
        int e;
        e = int'(issue.entry);
        model.issue(e, issue.line);
        if (e >= int'(trackers)) begin
          fail($sformatf("issue of entry %0d out of range", e));
        end else begin
          entry_issued[e] = 1'b1;
          issued_cycle[e] = cycle;
          complete_at[e]  = entry_hold[e] ? -1 : cycle + int'($urandom_range(delay_max, delay_min));
        end
      end

      for (int k = 0; k < 2; k++) begin
        if (complete[k].valid) begin
          int e;
          e = int'(complete[k].entry);
          model.complete(e);
          entry_issued[e] = 1'b0;
          entry_busy[e]   = 1'b0;
          entry_hold[e]   = 1'b0;
          complete_at[e]  = -1;
          free_at[e]      = cycle + 1 + int'($urandom_range(3));
        end
      end

      model.tick(ready);

      // with nothing waiting to issue for a while the arbiter must be let through
      if (model.unissued() == 0 && !grant.valid && !issue.valid) quiet_cycles++;
      else quiet_cycles = 0;
      if (quiet_cycles > 3) expect_that(arbiter_ready, "arbiter ready low on an idle unit");

      ready_seen[1] = ready_seen[0];
      ready_seen[0] = arbiter_ready;
      cycle++;
    endfunction

    // let held entries complete
    function void release_holds();
      hold_new = 1'b0;
      for (int e = 0; e < int'(trackers); e++) begin
        if (entry_hold[e]) begin
          entry_hold[e] = 1'b0;
          if (entry_issued[e]) complete_at[e] = cycle;
        end
      end
    endfunction

    function int unsigned take_errors();
      int unsigned count;
      count        = errors + model.errors;
      errors       = 0;
      model.errors = 0;
      return count;
    endfunction

  endclass

endpackage
