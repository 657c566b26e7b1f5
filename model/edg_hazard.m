-- hazard unit of one channel, and the capture rule of the arbiter in front
-- of it, one step per clock cycle

const
  ENTRIES: 4;
  LINES: 2;

  -- 1 holds the capture rule from reset, so every entry issues in commit
  -- order, 0 starts in live mode
  STRICT_ORDER: 0;

  -- fix options, 1 is the design and 0 removes the fix
  H2_PRIORITY: 1;
  H1_MASK_COMPLETING: 1;
  H2_REQUALIFY: 1;

  -- 0 keeps memory from completing an entry in the cycle H2 links to it,
  -- which leaves only the completion in the H1 cycle to be found
  H2_CYCLE_COMPLETION: 1;

  -- 1 takes grants from host queues through the arbiter, 0 takes any grant
  HOST_QUEUES: 0;
  HOSTS: 2;
  QUEUE_DEPTH: 2;
  BUCKETS: 2;

  -- 1 lets the capture rule start and stop in any cycle, 2 only lets it
  -- stop, once, after it has held from reset
  CAPTURE: 0;

  -- capture rule fix options, 1 is the design and 0 removes the fix
  PICK_COMPARE: 1;
  COMMIT_COMPARE: 1;
  FILTER_LOOKUP: 1;
  NO_BACK_TO_BACK: 1;
  START_DRAIN: 1;
  STRICT_PER_ENTRY: 1;

  -- 0 lowers the filter count at issue instead of at the R or B
  DROP_AT_COMPLETION: 1;

  -- 0 lowers a bucket only once in a cycle in which two of its commands
  -- complete
  TWO_DROPS: 1;

type
  Entry: scalarset(ENTRIES);
  Host: scalarset(HOSTS);
  Line: scalarset(LINES);
  Bucket: scalarset(BUCKETS);
  Count: 0..ENTRIES;
  Slot: 0..ENTRIES - 1;
  Depth: 0..QUEUE_DEPTH;

  Phase: enum { WAITING, READY, ISSUED };
  Match: enum { NO_MATCH, CAM_MATCH, H2_MATCH };

  CamEntry: record
    valid: boolean;
    youngest: boolean;
    has_successor: boolean;
    strict: boolean;
    line: Line;
    successor: Entry;
    phase: Phase;
  end;

  Queue: record
    count: Count;
    item: array [Slot] of Entry;
  end;

  HostQueue: record
    count: Depth;
    item: array [0..QUEUE_DEPTH - 1] of Line;
  end;

  Grant: record
    valid: boolean;
    strict: boolean;
    entry: Entry;
    line: Line;
  end;

  Resolve: record
    valid: boolean;
    strict: boolean;
    entry: Entry;
    line: Line;
    match: Match;
    predecessor: Entry;
  end;

  Completions: array [Entry] of boolean;
  Fills: array [Bucket] of Count;

var
  cam: array [Entry] of CamEntry;
  h1: Grant;
  h2: Resolve;

  -- live issue queues
  wake_queue: Queue;
  new_queue: Queue;

  -- strict issue queue, every entry committed under the rule in commit order
  commit_queue: Queue;

  -- successors found by the completions of the previous cycle, at most two
  woken: Queue;

  -- arbiter
  rule_on: boolean;
  draining: boolean;
  host_queue: array [Host] of HostQueue;
  eligible: array [Host] of boolean;
  filter: Fills;

  -- hash of the filter, fixed at reset
  bucket: array [Line] of Bucket;

  -- observers: granted and not yet issued, in grant order per line, and
  -- across lines from the oldest such entry committed under the rule
  grant_order: array [Line] of Queue;
  commit_order: Queue;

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

procedure remove(var q: Queue; e: Entry);
var found: boolean;
begin
  found := false;
  for i := 0 to ENTRIES - 1 do
    if i < q.count then
      if q.item[i] = e then found := true; end;
      if found & i + 1 < q.count then
        q.item[i] := q.item[i + 1];
      end;
    end;
  end;
  assert found "removal of an entry not queued";
  q.count := q.count - 1;
  undefine q.item[q.count];
end;

function in_queue(q: Queue; e: Entry): boolean;
begin
  for i := 0 to ENTRIES - 1 do
    if i < q.count then
      if q.item[i] = e then return true; end;
    end;
  end;
  return false;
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
  undefine cam[e].strict;
  undefine cam[e].line;
  undefine cam[e].successor;
  undefine cam[e].phase;
end;

function bucket_of(l: Line): Bucket;
begin
  return bucket[l];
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

-- committed or granted, and not completed
function line_in_flight(l: Line): boolean;
begin
  if h1.valid then if h1.line = l then return true; end; end;
  if h2.valid then if h2.line = l then return true; end; end;
  for f: Entry do
    if cam[f].valid then
      if cam[f].line = l then return true; end;
    end;
  end;
  return false;
end;

function strict_of(e: Entry): boolean;
begin
  if h1.valid then if h1.entry = e then return h1.strict; end; end;
  if h2.valid then if h2.entry = e then return h2.strict; end; end;
  return cam[e].strict;
end;

-- commands the filter must hold, committed in an earlier cycle
function strict_in_flight(b: Bucket): Count;
var n: Count;
begin
  n := 0;
  if h2.valid then
    if h2.strict & bucket_of(h2.line) = b then n := n + 1; end;
  end;
  for f: Entry do
    if cam[f].valid then
      if cam[f].strict & bucket_of(cam[f].line) = b then n := n + 1; end;
    end;
  end;
  return n;
end;

function may_toggle(): boolean;
begin
  return CAPTURE = 1 | (CAPTURE = 2 & rule_on);
end;

function pipeline_idle(): boolean;
begin
  return !h1.valid & !h2.valid & forall e: Entry do !cam[e].valid endforall;
end;

procedure cycle(grant: Grant; picked: boolean; winner: Host; completing: Completions;
                tracker_ready: boolean; toggle: boolean);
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
  found: boolean;
  ordered: boolean;
  earlier: Entry;
  commit: Grant;
  held: Fills;
  drops: Fills;
  raise: Count;
  rule_next: boolean;
  draining_next: boolean;
  next_eligible: array [Host] of boolean;
  head: Line;
  ok: boolean;
begin
  commit := h1;
  held := filter;
  for b: Bucket do drops[b] := 0; end;

  -- capture rule at the pick
  if picked & grant.strict then
    assert !line_in_flight(grant.line) "head granted with its line in flight";
  end;

  -- issue, from the queues as registered
  -- live entries wait until every entry committed under the rule has issued
  issue_valid := false;
  if tracker_ready then
    if commit_queue.count > 0 then
      if cam[commit_queue.item[0]].phase = READY then
        issue_valid := true;
        issue_entry := commit_queue.item[0];
        pop(commit_queue);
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

    -- order across lines under the rule
    if HOST_QUEUES = 1 then
      ordered := true;
      if in_queue(commit_order, issue_entry) then
        found := false;
        for i := 0 to ENTRIES - 1 do
          if i < commit_order.count & !found then
            earlier := commit_order.item[i];
            if earlier = issue_entry then
              found := true;
            elsif strict_of(earlier) | cam[issue_entry].strict then
              ordered := false;
            end;
          end;
        end;
        remove(commit_order, issue_entry);
      end;
      if cam[issue_entry].strict then
        for f: Entry do
          if f != issue_entry & cam[f].valid then
            if cam[f].phase != ISSUED & !cam[f].strict & !in_queue(commit_order, f) then
              ordered := false;
            end;
          end;
        end;
      end;
      assert ordered "issue order differs from commit order under the rule";

      -- live entries older than every strict one need no record of order
      while commit_order.count > 0 & !strict_of(commit_order.item[0]) do
        pop(commit_order);
      end;
      if DROP_AT_COMPLETION = 0 & cam[issue_entry].strict then
        drops[bucket_of(cam[issue_entry].line)] := drops[bucket_of(cam[issue_entry].line)] + 1;
      end;
    end;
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
  -- a strict entry waits in the commit queue, so only a live one is queued
  for i := 0 to 1 do
    if i < woken.count then
      successor := woken.item[i];
      assert cam[successor].valid & cam[successor].phase = WAITING "wake-up of an entry that is not waiting";
      cam[successor].phase := READY;
      if !in_queue(commit_queue, successor) then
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
      if HOST_QUEUES = 1 & DROP_AT_COMPLETION = 1 & cam[f].strict then
        drops[bucket_of(cam[f].line)] := drops[bucket_of(cam[f].line)] + 1;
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
    cam[h2.entry].strict := h2.strict;
    cam[h2.entry].line := h2.line;
    if waits then
      cam[h2.entry].phase := WAITING;
    else
      cam[h2.entry].phase := READY;
    end;
    if STRICT_PER_ENTRY = 1 ? h2.strict : rule_on then
      push(commit_queue, h2.entry);
    elsif !waits then
      push(new_queue, h2.entry);
    end;
  end;

  -- filter, raised by the commit and lowered by the completions of this cycle
  if HOST_QUEUES = 1 then
    for b: Bucket do
      raise := 0;
      if commit.valid then
        if commit.strict & bucket_of(commit.line) = b then raise := 1; end;
      end;
      if TWO_DROPS = 0 & drops[b] > 1 then drops[b] := 1; end;
      assert filter[b] + raise >= drops[b] "filter count underflow";
      filter[b] := filter[b] + raise - drops[b];
    end;
  end;

  -- pipeline advance
  if h1.valid then
    h2.valid := true;
    h2.strict := h1.strict;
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
    undefine h2.strict;
    undefine h2.entry;
    undefine h2.line;
    undefine h2.match;
    undefine h2.predecessor;
  end;

  h1 := grant;
  if grant.valid then
    push(grant_order[grant.line], grant.entry);
    if HOST_QUEUES = 1 & (grant.strict | commit_order.count > 0) then
      push(commit_order, grant.entry);
    end;
  else
    undefine h1.strict;
    undefine h1.entry;
    undefine h1.line;
  end;

  -- start and stop
  rule_next := rule_on != toggle;
  draining_next := rule_next & START_DRAIN = 1 & (draining | !rule_on) & !pipeline_idle();

  -- strict issue by the mode of the cycle releases the commit queue at the stop
  if STRICT_PER_ENTRY = 0 & rule_on & !rule_next then
    while commit_queue.count > 0 do
      if cam[commit_queue.item[0]].phase = READY then
        push(new_queue, commit_queue.item[0]);
      end;
      pop(commit_queue);
    end;
  end;

  -- eligibility for the next cycle, from the heads and the filter of this one
  -- a picked head is compared with the line it had, because the line of the
  -- entry behind it is not known in time
  for h: Host do
    ok := false;
    if host_queue[h].count > 0 then
      ok := !picked | winner != h | host_queue[h].count > 1;
      if rule_next then
        head := host_queue[h].item[0];
        if draining_next then ok := false; end;
        if NO_BACK_TO_BACK = 1 & picked & winner = h then ok := false; end;
        if FILTER_LOOKUP = 1 & held[bucket_of(head)] > 0 then ok := false; end;
        if COMMIT_COMPARE = 1 & commit.valid then
          if commit.line = head then ok := false; end;
        end;
        if PICK_COMPARE = 1 & picked & winner != h then
          if grant.line = head then ok := false; end;
        end;
      end;
    end;
    next_eligible[h] := ok;
  end;

  if picked then
    assert host_queue[winner].count > 0 "pick of a host without a head";
    for i := 0 to QUEUE_DEPTH - 1 do
      if i + 1 < host_queue[winner].count then
        host_queue[winner].item[i] := host_queue[winner].item[i + 1];
      end;
    end;
    host_queue[winner].count := host_queue[winner].count - 1;
    undefine host_queue[winner].item[host_queue[winner].count];
  end;

  rule_on := rule_next;
  draining := draining_next;
  eligible := next_eligible;
end;

procedure reset();
begin
  for e: Entry do
    clear_entry(e);
  end;
  h1.valid := false;
  undefine h1.strict;
  undefine h1.entry;
  undefine h1.line;
  h2.valid := false;
  undefine h2.strict;
  undefine h2.entry;
  undefine h2.line;
  undefine h2.match;
  undefine h2.predecessor;
  clear_queue(wake_queue);
  clear_queue(new_queue);
  clear_queue(commit_queue);
  clear_queue(woken);
  clear_queue(commit_order);
  for l: Line do
    clear_queue(grant_order[l]);
  end;
  rule_on := STRICT_ORDER = 1;
  draining := false;
  for h: Host do
    host_queue[h].count := 0;
    undefine host_queue[h].item;
    eligible[h] := false;
  end;
  for b: Bucket do
    filter[b] := 0;
  end;
  undefine bucket;
end;

-- one line has a bucket of its own and the others share the second, so the
-- filter gives false hits
ruleset lone: Line; lone_bucket: Bucket do
  startstate "reset"
    reset();
    if HOST_QUEUES = 1 then
      for l: Line do
        if l = lone then
          bucket[l] := lone_bucket;
        else
          for b: Bucket do
            if b != lone_bucket then bucket[l] := b; end;
          end;
        end;
      end;
    end;
  end;
end;

-- one rule set per input pattern, so that no rule repeats another

procedure no_grant(var grant: Grant);
begin
  grant.valid := false;
  undefine grant.strict;
  undefine grant.entry;
  undefine grant.line;
end;

procedure free_grant(var grant: Grant; g: Entry; l: Line);
begin
  grant.valid := true;
  grant.strict := rule_on;
  grant.entry := g;
  grant.line := l;
end;

procedure host_grant(var grant: Grant; h: Host; g: Entry);
begin
  grant.valid := true;
  grant.strict := rule_on;
  grant.entry := g;
  grant.line := host_queue[h].item[0];
end;

ruleset tracker_ready: boolean; toggle: boolean do
  rule "idle"
    (toggle -> may_toggle())
  ==>
  var grant: Grant; completing: Completions; winner: Host;
  begin
    no_grant(grant);
    for f: Entry do completing[f] := false; end;
    cycle(grant, false, winner, completing, tracker_ready, toggle);
  end;
end;

ruleset tracker_ready: boolean; toggle: boolean; c1: Entry do
  rule "complete"
    (toggle -> may_toggle()) & may_complete(c1)
  ==>
  var grant: Grant; completing: Completions; winner: Host;
  begin
    no_grant(grant);
    for f: Entry do completing[f] := f = c1; end;
    cycle(grant, false, winner, completing, tracker_ready, toggle);
  end;
end;

ruleset tracker_ready: boolean; toggle: boolean; c1: Entry; c2: Entry do
  rule "complete two"
    (toggle -> may_toggle()) & c1 != c2 & may_complete(c1) & may_complete(c2)
  ==>
  var grant: Grant; completing: Completions; winner: Host;
  begin
    no_grant(grant);
    for f: Entry do completing[f] := f = c1 | f = c2; end;
    cycle(grant, false, winner, completing, tracker_ready, toggle);
  end;
end;

-- any grant of any line, without the arbiter

ruleset tracker_ready: boolean; g: Entry; l: Line do
  rule "grant"
    HOST_QUEUES = 0 & entry_free(g)
  ==>
  var grant: Grant; completing: Completions; winner: Host;
  begin
    free_grant(grant, g, l);
    for f: Entry do completing[f] := false; end;
    cycle(grant, false, winner, completing, tracker_ready, false);
  end;
end;

ruleset tracker_ready: boolean; g: Entry; l: Line; c1: Entry do
  rule "grant and complete"
    HOST_QUEUES = 0 & entry_free(g) & may_complete(c1)
  ==>
  var grant: Grant; completing: Completions; winner: Host;
  begin
    free_grant(grant, g, l);
    for f: Entry do completing[f] := f = c1; end;
    cycle(grant, false, winner, completing, tracker_ready, false);
  end;
end;

ruleset tracker_ready: boolean; g: Entry; l: Line; c1: Entry; c2: Entry do
  rule "grant and complete two"
    HOST_QUEUES = 0 & entry_free(g) & c1 != c2 & may_complete(c1) & may_complete(c2)
  ==>
  var grant: Grant; completing: Completions; winner: Host;
  begin
    free_grant(grant, g, l);
    for f: Entry do completing[f] := f = c1 | f = c2; end;
    cycle(grant, false, winner, completing, tracker_ready, false);
  end;
end;

-- the arbiter picks an eligible host, or none, because the rates and
-- weights that choose among them are not modelled

ruleset tracker_ready: boolean; toggle: boolean; h: Host; g: Entry do
  rule "pick"
    HOST_QUEUES = 1 & (toggle -> may_toggle()) & eligible[h] & entry_free(g)
  ==>
  var grant: Grant; completing: Completions;
  begin
    host_grant(grant, h, g);
    for f: Entry do completing[f] := false; end;
    cycle(grant, true, h, completing, tracker_ready, toggle);
  end;
end;

ruleset tracker_ready: boolean; toggle: boolean; h: Host; g: Entry; c1: Entry do
  rule "pick and complete"
    HOST_QUEUES = 1 & (toggle -> may_toggle()) & eligible[h] & entry_free(g) & may_complete(c1)
  ==>
  var grant: Grant; completing: Completions;
  begin
    host_grant(grant, h, g);
    for f: Entry do completing[f] := f = c1; end;
    cycle(grant, true, h, completing, tracker_ready, toggle);
  end;
end;

ruleset tracker_ready: boolean; toggle: boolean; h: Host; g: Entry; c1: Entry; c2: Entry do
  rule "pick and complete two"
    HOST_QUEUES = 1 & (toggle -> may_toggle()) & eligible[h] & entry_free(g)
    & c1 != c2 & may_complete(c1) & may_complete(c2)
  ==>
  var grant: Grant; completing: Completions;
  begin
    host_grant(grant, h, g);
    for f: Entry do completing[f] := f = c1 | f = c2; end;
    cycle(grant, true, h, completing, tracker_ready, toggle);
  end;
end;

-- a request reaches its host queue between two cycles
ruleset h: Host; l: Line do
  rule "enqueue"
    HOST_QUEUES = 1 & host_queue[h].count < QUEUE_DEPTH
  ==>
  begin
    host_queue[h].item[host_queue[h].count] := l;
    host_queue[h].count := host_queue[h].count + 1;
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

-- filter
invariant "filter never under-counts"
  HOST_QUEUES = 1 -> forall b: Bucket do filter[b] >= strict_in_flight(b) endforall;

-- progress
liveness "every head is granted and every entry completes"
  pipeline_idle() & forall h: Host do host_queue[h].count = 0 endforall;

-- situations the capture cases must reach, trivially met where a case
-- cannot reach them
cover "head held by a false hit"
  HOST_QUEUES = 0 | LINES < 3
  | (rule_on & !draining
     & exists h: Host do
         host_queue[h].count > 0
         & filter[bucket_of(host_queue[h].item[0])] > 0
         & !line_in_flight(host_queue[h].item[0])
       endexists);

cover "two strict commands of one bucket in flight"
  HOST_QUEUES = 0 | LINES < 3 | exists b: Bucket do filter[b] >= 2 endexists;

cover "head held by the drain"
  CAPTURE != 1 | (draining & exists h: Host do host_queue[h].count > 0 endexists);

cover "live entry behind a strict one"
  CAPTURE = 0 | (!rule_on & commit_queue.count > 0 & wake_queue.count + new_queue.count > 0);
