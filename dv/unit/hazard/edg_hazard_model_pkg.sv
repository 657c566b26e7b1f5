package edg_hazard_model_pkg;
  import edg_pkg::POOL_LINE_W;

  typedef struct {
    int unsigned            seq;
    int unsigned            entry;
    logic [POOL_LINE_W-1:0] line;
    bit                     strict;
    bit                     issued;
    int unsigned            ready_cycles;
    bit                     overdue;
  } commit_t;

  // Same-line order per the ordering rule: every issue is the oldest pending commit of its
  // line and follows the completion of every earlier commit of that line. No commit issues
  // ahead of an earlier strict commit, so strict commits also issue in commit order.
  class edg_hazard_model;
    commit_t     pending     [$];
    int unsigned next_seq;
    int unsigned issue_bound;
    int unsigned errors;
    int unsigned issues;
    int unsigned completions;

    function new(int unsigned bound);
      issue_bound = bound;
      reset();
      errors = 0;
    endfunction

    function void reset();
      pending.delete();
      next_seq    = 0;
      issues      = 0;
      completions = 0;
    endfunction

    function void fail(string text);
      errors++;
      $display("MODEL ERROR: %s", text);
    endfunction

    function void commit(int unsigned entry, logic [POOL_LINE_W-1:0] line, bit strict);
      commit_t item;
      foreach (pending[i]) begin
        if (pending[i].entry == entry) begin
          fail($sformatf("entry %0d committed again before it completed", entry));
        end
      end
      item.seq          = next_seq;
      item.entry        = entry;
      item.line         = line;
      item.strict       = strict;
      item.issued       = 1'b0;
      item.ready_cycles = 0;
      item.overdue      = 1'b0;
      pending.push_back(item);
      next_seq++;
    endfunction

    function int find(int unsigned entry);
      foreach (pending[i]) begin
        if (pending[i].entry == entry) return i;
      end
      return -1;
    endfunction

    // what the ordering rule forbids
    function string blocker(int index);
      for (int j = 0; j < index; j++) begin
        if (pending[j].line == pending[index].line) begin
          return $sformatf(
              "earlier commit seq %0d (entry %0d) of line %h has not completed",
              pending[j].seq,
              pending[j].entry,
              pending[j].line
          );
        end
        if (pending[j].strict && !pending[j].issued) begin
          return $sformatf(
              "earlier strict commit seq %0d (entry %0d) has not issued",
              pending[j].seq,
              pending[j].entry
          );
        end
      end
      return "";
    endfunction

    // When the progress bound starts: a commit also waits behind earlier strict commits,
    // because those sit ahead of it in the commit-order list.
    function bit due(int index);
      for (int j = 0; j < index; j++) begin
        if (pending[j].line == pending[index].line) return 1'b0;
        if (pending[j].strict && !pending[j].issued) return 1'b0;
      end
      return 1'b1;
    endfunction

    function void issue(int unsigned entry, logic [POOL_LINE_W-1:0] line);
      int    index;
      string reason;
      index = find(entry);
      if (index < 0) begin
        fail($sformatf("issue of entry %0d, which has no pending commit", entry));
        return;
      end
      if (pending[index].issued) begin
        fail($sformatf("entry %0d issued twice", entry));
        return;
      end
      if (pending[index].line != line) begin
        fail($sformatf(
             "entry %0d issued with line %h, committed with %h", entry, line, pending[index].line));
      end
      reason = blocker(index);
      if (reason != "") begin
        fail($sformatf("entry %0d (seq %0d) issued early: %s", entry, pending[index].seq, reason));
      end
      pending[index].issued = 1'b1;
      issues++;
    endfunction

    function void complete(int unsigned entry);
      int index;
      index = find(entry);
      if (index < 0 || !pending[index].issued) begin
        fail($sformatf("completion of entry %0d, which is not issued", entry));
        return;
      end
      pending.delete(index);
      completions++;
    endfunction

    // called once a cycle; ready tells whether the issue port was ready in that cycle
    function void tick(bit ready);
      foreach (pending[i]) begin
        if (!pending[i].issued && due(i)) begin
          if (ready) pending[i].ready_cycles++;
          if (pending[i].ready_cycles > issue_bound && !pending[i].overdue) begin
            pending[i].overdue = 1'b1;
            fail($sformatf(
                 "entry %0d (seq %0d) not issued within %0d ready cycles",
                 pending[i].entry,
                 pending[i].seq,
                 issue_bound
                 ));
          end
        end
      end
    endfunction

    function int unsigned unissued();
      int unsigned count;
      count = 0;
      foreach (pending[i]) begin
        if (!pending[i].issued) count++;
      end
      return count;
    endfunction

  endclass

endpackage
