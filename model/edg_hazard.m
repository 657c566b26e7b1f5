-- hazard unit of one channel, one step per clock cycle

const
  ENTRIES: 4;
  LINES: 2;

  -- 1 issues in commit order (capture and replay), 0 is live mode
  STRICT_ORDER: 0;

  -- fix options, 1 is the design and 0 removes the fix
  H2_PRIORITY: 1;
  H1_MASK_COMPLETING: 1;
  H2_REQUALIFY: 1;

  -- 0 keeps memory from completing an entry in the cycle H2 links to it,
  -- which leaves only the completion in the H1 cycle to be found
  H2_CYCLE_COMPLETION: 1;

type
  Entry: scalarset(ENTRIES);
  Line: scalarset(LINES);
  Count: 0..ENTRIES;
  Slot: 0..ENTRIES - 1;

  Phase: enum { WAITING, READY, ISSUED };
  Match: enum { NO_MATCH, CAM_MATCH, H2_MATCH };

  CamEntry: record
    valid: boolean;
    youngest: boolean;
    has_successor: boolean;
    line: Line;
    successor: Entry;
    phase: Phase;
  end;

  Queue: record
    count: Count;
    item: array [Slot] of Entry;
  end;

  Grant: record
    valid: boolean;
    entry: Entry;
    line: Line;
  end;

  Resolve: record
    valid: boolean;
    entry: Entry;
    line: Line;
    match: Match;
    predecessor: Entry;
  end;

  Completions: array [Entry] of boolean;

var
  cam: array [Entry] of CamEntry;
  h1: Grant;
  h2: Resolve;

  -- live mode issue queues
  wake_queue: Queue;
  new_queue: Queue;

  -- strict mode issue queue, every entry in commit order
  commit_queue: Queue;

  -- successors found by the completions of the previous cycle, at most two
  woken: Queue;

  -- observer: granted and not yet issued, per line in grant order
  grant_order: array [Line] of Queue;

procedure push(var q: Queue; e: Entry);
begin
  assert q.count < ENTRIES "queue overflow";
  q.item[q.count] := e;
  q.count := q.count + 1;
end;

procedure pop(var q: Queue);
begin
  assert q.count > 0 "pop of an empty queue";
  for i := 0 to ENTRIES - 2 do
    if i + 1 < q.count then
      q.item[i] := q.item[i + 1];
    end;
  end;
  q.count := q.count - 1;
  undefine q.item[q.count];
end;

procedure clear_queue(var q: Queue);
begin
  q.count := 0;
  undefine q.item;
end;

procedure clear_entry(e: Entry);
begin
  cam[e].valid := false;
  cam[e].youngest := false;
  cam[e].has_successor := false;
  undefine cam[e].line;
  undefine cam[e].successor;
  undefine cam[e].phase;
end;

function entry_free(e: Entry): boolean;
begin
  if cam[e].valid then return false; end;
  if h1.valid then if h1.entry = e then return false; end; end;
  if h2.valid then if h2.entry = e then return false; end; end;
  return true;
end;

function h2_links(e: Entry): boolean;
begin
  if !h2.valid then return false; end;
  if h2.match = NO_MATCH then return false; end;
  return h2.predecessor = e;
end;

function at_memory(e: Entry): boolean;
begin
  return cam[e].valid & cam[e].phase = ISSUED;
end;

function is_woken(e: Entry): boolean;
begin
  for i := 0 to 1 do
    if i < woken.count then
      if woken.item[i] = e then return true; end;
    end;
  end;
  return false;
end;

function may_complete(e: Entry): boolean;
begin
  return at_memory(e) & (H2_CYCLE_COMPLETION = 1 | !h2_links(e));
end;

procedure cycle(grant: Grant; completing: Completions; tracker_ready: boolean);
var
  issue_valid: boolean;
  issue_entry: Entry;
  hits: Count;
  cam_hit: Entry;
  h2_hit: boolean;
  next_match: Match;
  next_predecessor: Entry;
  link: boolean;
  waits: boolean;
  predecessor: Entry;
  successor: Entry;
begin
  -- issue, from the queues as registered
  issue_valid := false;
  if tracker_ready then
    if STRICT_ORDER = 1 then
      if commit_queue.count > 0 then
        if cam[commit_queue.item[0]].phase = READY then
          issue_valid := true;
          issue_entry := commit_queue.item[0];
          pop(commit_queue);
        end;
      end;
    elsif wake_queue.count > 0 then
      issue_valid := true;
      issue_entry := wake_queue.item[0];
      pop(wake_queue);
    elsif new_queue.count > 0 then
      issue_valid := true;
      issue_entry := new_queue.item[0];
      pop(new_queue);
    end;
  end;

  if issue_valid then
    assert cam[issue_entry].phase = READY "issue of an entry that is not ready";
    for f: Entry do
      if f != issue_entry & at_memory(f) then
        assert cam[f].line != cam[issue_entry].line "two commands of one line at memory";
      end;
    end;
    assert grant_order[cam[issue_entry].line].item[0] = issue_entry "same-line issue order differs from grant order";
    pop(grant_order[cam[issue_entry].line]);
  end;

  -- h1 compare
  next_match := NO_MATCH;
  if h1.valid then
    h2_hit := false;
    if h2.valid then
      h2_hit := h2.line = h1.line;
    end;
    hits := 0;
    for f: Entry do
      if cam[f].valid & cam[f].youngest then
        if cam[f].line = h1.line then
          if !(H1_MASK_COMPLETING = 1 & completing[f]) & !(H2_PRIORITY = 1 & h2_links(f)) then
            hits := hits + 1;
            cam_hit := f;
          end;
        end;
      end;
    end;
    assert hits <= 1 "two youngest entries of one line";
    if H2_PRIORITY = 1 & h2_hit then
      next_match := H2_MATCH;
      next_predecessor := h2.entry;
    elsif hits = 1 then
      next_match := CAM_MATCH;
      next_predecessor := cam_hit;
    elsif h2_hit then
      next_match := H2_MATCH;
      next_predecessor := h2.entry;
    end;
  end;

  -- h2 resolve and re-qualify
  link := false;
  waits := false;
  if h2.valid then
    if h2.match != NO_MATCH then
      predecessor := h2.predecessor;
      if H2_REQUALIFY = 1 & (!cam[predecessor].valid | completing[predecessor]) then
        waits := false;
      else
        waits := true;
        link := true;
      end;
    end;
  end;

  -- registered wakes of the previous cycle
  for i := 0 to 1 do
    if i < woken.count then
      successor := woken.item[i];
      assert cam[successor].valid & cam[successor].phase = WAITING "wake-up of an entry that is not waiting";
      cam[successor].phase := READY;
      if STRICT_ORDER = 0 then
        push(wake_queue, successor);
      end;
    end;
  end;
  clear_queue(woken);

  -- completions register the wake of their successors for the next cycle
  for f: Entry do
    if completing[f] then
      assert at_memory(f) "completion of an entry not at memory";
      if cam[f].has_successor then
        push(woken, cam[f].successor);
      end;
      clear_entry(f);
    end;
  end;

  if issue_valid then
    cam[issue_entry].phase := ISSUED;
  end;

  -- h2 write
  -- a link to an entry that leaves the CAM in this cycle is lost, because
  -- the successor register is cleared with the entry
  if h2.valid then
    if link then
      if cam[predecessor].valid then
        assert !cam[predecessor].has_successor "entry linked twice";
        cam[predecessor].has_successor := true;
        cam[predecessor].successor := h2.entry;
        cam[predecessor].youngest := false;
      end;
    end;
    cam[h2.entry].valid := true;
    cam[h2.entry].youngest := true;
    cam[h2.entry].has_successor := false;
    cam[h2.entry].line := h2.line;
    if waits then
      cam[h2.entry].phase := WAITING;
    else
      cam[h2.entry].phase := READY;
      if STRICT_ORDER = 0 then
        push(new_queue, h2.entry);
      end;
    end;
    if STRICT_ORDER = 1 then
      push(commit_queue, h2.entry);
    end;
  end;

  -- pipeline advance
  if h1.valid then
    h2.valid := true;
    h2.entry := h1.entry;
    h2.line := h1.line;
    h2.match := next_match;
    if next_match = NO_MATCH then
      undefine h2.predecessor;
    else
      h2.predecessor := next_predecessor;
    end;
  else
    h2.valid := false;
    undefine h2.entry;
    undefine h2.line;
    undefine h2.match;
    undefine h2.predecessor;
  end;

  h1 := grant;
  if grant.valid then
    push(grant_order[grant.line], grant.entry);
  else
    undefine h1.entry;
    undefine h1.line;
  end;
end;

startstate "reset"
  for e: Entry do
    clear_entry(e);
  end;
  h1.valid := false;
  undefine h1.entry;
  undefine h1.line;
  h2.valid := false;
  undefine h2.entry;
  undefine h2.line;
  undefine h2.match;
  undefine h2.predecessor;
  clear_queue(wake_queue);
  clear_queue(new_queue);
  clear_queue(commit_queue);
  clear_queue(woken);
  for l: Line do
    clear_queue(grant_order[l]);
  end;
end;

-- one rule set per input pattern, so that no rule repeats another

ruleset tracker_ready: boolean do
  rule "idle"
    true
  ==>
  var grant: Grant; completing: Completions;
  begin
    grant.valid := false;
    for f: Entry do completing[f] := false; end;
    cycle(grant, completing, tracker_ready);
  end;
end;

ruleset tracker_ready: boolean; c1: Entry do
  rule "complete"
    may_complete(c1)
  ==>
  var grant: Grant; completing: Completions;
  begin
    grant.valid := false;
    for f: Entry do completing[f] := f = c1; end;
    cycle(grant, completing, tracker_ready);
  end;
end;

ruleset tracker_ready: boolean; c1: Entry; c2: Entry do
  rule "complete two"
    c1 != c2 & may_complete(c1) & may_complete(c2)
  ==>
  var grant: Grant; completing: Completions;
  begin
    grant.valid := false;
    for f: Entry do completing[f] := f = c1 | f = c2; end;
    cycle(grant, completing, tracker_ready);
  end;
end;

ruleset tracker_ready: boolean; g: Entry; l: Line do
  rule "grant"
    entry_free(g)
  ==>
  var grant: Grant; completing: Completions;
  begin
    grant.valid := true;
    grant.entry := g;
    grant.line := l;
    for f: Entry do completing[f] := false; end;
    cycle(grant, completing, tracker_ready);
  end;
end;

ruleset tracker_ready: boolean; g: Entry; l: Line; c1: Entry do
  rule "grant and complete"
    entry_free(g) & may_complete(c1)
  ==>
  var grant: Grant; completing: Completions;
  begin
    grant.valid := true;
    grant.entry := g;
    grant.line := l;
    for f: Entry do completing[f] := f = c1; end;
    cycle(grant, completing, tracker_ready);
  end;
end;

ruleset tracker_ready: boolean; g: Entry; l: Line; c1: Entry; c2: Entry do
  rule "grant and complete two"
    entry_free(g) & c1 != c2 & may_complete(c1) & may_complete(c2)
  ==>
  var grant: Grant; completing: Completions;
  begin
    grant.valid := true;
    grant.entry := g;
    grant.line := l;
    for f: Entry do completing[f] := f = c1 | f = c2; end;
    cycle(grant, completing, tracker_ready);
  end;
end;

-- chains
invariant "one youngest entry per line"
  forall a: Entry do forall b: Entry do
    (a != b & cam[a].valid & cam[b].valid & cam[a].youngest & cam[b].youngest)
      -> cam[a].line != cam[b].line
  endforall endforall;

invariant "youngest exactly when no successor"
  forall a: Entry do
    cam[a].valid -> (cam[a].youngest = !cam[a].has_successor)
  endforall;

invariant "successor is a waiting entry of the same line"
  forall a: Entry do
    (cam[a].valid & cam[a].has_successor)
      -> (cam[cam[a].successor].valid & cam[cam[a].successor].phase = WAITING
          & cam[cam[a].successor].line = cam[a].line)
  endforall;

invariant "waiting entry has exactly one predecessor"
  forall w: Entry do
    (cam[w].valid & cam[w].phase = WAITING & !is_woken(w))
      -> exists p: Entry do
           cam[p].valid & cam[p].has_successor & cam[p].successor = w
           & forall q: Entry do
               (q != p & cam[q].valid & cam[q].has_successor) -> cam[q].successor != w
             endforall
         endexists
  endforall;

invariant "woken entry is waiting and has no predecessor"
  forall w: Entry do
    is_woken(w)
      -> (cam[w].valid & cam[w].phase = WAITING
          & forall p: Entry do
              (cam[p].valid & cam[p].has_successor) -> cam[p].successor != w
            endforall)
  endforall;

-- progress
liveness "every entry issues and completes"
  (forall e: Entry do !cam[e].valid endforall) & !h1.valid & !h2.valid;
