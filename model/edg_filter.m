-- snoop filter of one channel, one step per clock cycle

const
  HOSTS: 2;
  LINES: 2;
  WAYS: 1;
  SLOTS: 2;

  -- walk of the run: 0 none, 1 extent release, 2 fatal host, 3 capture or
  -- replay start
  WALK: 0;

  -- fix options, 1 is the design and 0 removes the fix
  SET_FORWARD_F3: 1;
  SET_FORWARD_WRITE: 1;
  BUFFER_INSERT_F3: 1;
  BUFFER_INSERT_WRITE: 1;
  BUFFER_UPDATE_F3: 1;
  BUFFER_FREE_F3: 1;
  RESERVE_AT_GRANT: 1;
  HOST_SLOTS: 1;
  WALK_PAUSE: 1;
  WALK_REPEAT: 1;
  WALK_CLEARS_BUFFER: 1;
  POISON_BY_READER: 1;

type
  Host: scalarset(HOSTS);
  Line: scalarset(LINES);
  Way: 0..WAYS - 1;
  WaySearch: 0..WAYS;
  SlotIndex: 0..SLOTS - 1;
  SlotSearch: 0..SLOTS;
  Position: 0..HOSTS * SLOTS - 1;
  Fill: 0..HOSTS * SLOTS;
  LinePosition: 0..LINES - 1;
  LineCount: 0..LINES;

  Opcode: enum { RDS, RDO, RD, WR, WRM, WB, EVC };
  Kind: enum { COMMIT, EVICTION, WALK_STEP };
  Snoop: enum { NO_SNOOP, SNOOP_INV, SNOOP_DATA };
  Change: enum { NO_CHANGE, INSERT, UPDATE, FREE };

  Holders: array [Host] of boolean;

  LineState: record
    holders: Holders;
    owned: boolean;
    poison: boolean;
  end;

  WayEntry: record
    valid: boolean;
    line: Line;
    holders: Holders;
    owned: boolean;
  end;

  SetWord: record
    way: array [Way] of WayEntry;
    pointer: Way;
  end;

  Victim: record
    line: Line;
    state: LineState;
    by_walk: boolean;
    maker: Host;
  end;

  -- a reservation keeps by_walk and maker of its victim to be
  BufferSlot: record
    valid: boolean;
    reserved: boolean;
    leaving: boolean;
    victim: Victim;
  end;

  SlotRef: record
    host: Host;
    index: SlotIndex;
  end;

  Plan: record
    snoop: array [Host] of Snoop;
    owner_valid: boolean;
    owner: Host;
    poison: boolean;
    lands: boolean;
  end;

  Command: record
    kind: Kind;
    host: Host;
    opcode: Opcode;
    line: Line;
    has_slot: boolean;
    slot: SlotRef;
  end;

  Request: record
    valid: boolean;
    command: Command;
    hit: boolean;
    hit_slot: SlotRef;
    read: SetWord;
  end;

  Result: record
    valid: boolean;
    command: Command;
    set: SetWord;
    change: Change;
    change_slot: SlotRef;
    victim: Victim;
    clears_host: boolean;
    plan: Plan;
    more: boolean;
  end;

  Copies: record
    holders: Holders;
    owned: boolean;
    lost: boolean;
  end;

var
  ram: SetWord;
  buffer: array [Host] of array [SlotIndex] of BufferSlot;
  age: record
    count: Fill;
    item: array [Position] of SlotRef;
  end;

  f2: Request;
  f3: Result;

  -- victim-buffer insert of the op that left F3 in the previous cycle
  written_insert: boolean;
  written_slot: SlotRef;

  failed: array [Host] of boolean;
  walk_active: boolean;
  walk_ready: boolean;
  walk_host: Host;
  releasing: boolean;
  extent: array [Line] of boolean;
  capturing: boolean;
  failure_seen: boolean;

  -- sequential filter, as of the last op to leave F3
  reference_set: SetWord;
  reference_victims: record
    count: LineCount;
    item: array [LinePosition] of Victim;
  end;

  -- what each host may hold, as of the last op to leave F3
  copies: array [Line] of Copies;

-- line states

procedure clear_holders(var holders: Holders);
begin
  for x: Host do holders[x] := false; end;
end;

procedure empty_state(var s: LineState);
begin
  clear_holders(s.holders);
  s.owned := false;
  s.poison := false;
end;

function no_holders(holders: Holders): boolean;
begin
  return forall x: Host do !holders[x] endforall;
end;

function is_empty(s: LineState): boolean;
begin
  return !s.owned & !s.poison & no_holders(s.holders);
end;

function single_holder(holders: Holders): boolean;
begin
  return exists x: Host do
           holders[x] & forall y: Host do (y != x) -> !holders[y] endforall
         endexists;
end;

function owner_of(holders: Holders): Host;
begin
  for x: Host do
    if holders[x] then return x; end;
  end;
  error "owner of a line without holders";
end;

procedure empty_plan(var p: Plan);
begin
  for x: Host do p.snoop[x] := NO_SNOOP; end;
  p.owner_valid := false;
  undefine p.owner;
  p.poison := false;
  p.lands := false;
end;

function plans_equal(a: Plan; b: Plan): boolean;
begin
  if a.snoop != b.snoop | a.owner_valid != b.owner_valid then return false; end;
  if a.poison != b.poison | a.lands != b.lands then return false; end;
  if a.owner_valid then return a.owner = b.owner; end;
  return true;
end;

-- outcome of one commit on its line
-- the owner answers with the line, unless it is the requester

procedure take_owner(var p: Plan; s: LineState; h: Host; kind: Snoop);
begin
  if s.owned then
    for x: Host do
      if s.holders[x] & x != h then
        p.snoop[x] := kind;
        p.owner_valid := true;
        p.owner := x;
      end;
    end;
  end;
end;

procedure invalidate_others(var p: Plan; s: LineState; h: Host);
begin
  for x: Host do
    if s.holders[x] & x != h then p.snoop[x] := SNOOP_INV; end;
  end;
end;

-- a commit that reads a poisoned line writes the poison first, and the
-- eviction then has none to write
procedure take_poison(var p: Plan; var s: LineState);
begin
  if POISON_BY_READER = 1 then
    p.poison := s.poison;
    s.poison := false;
  end;
end;

procedure outcome(var s: LineState; o: Opcode; h: Host; var p: Plan);
begin
  if o = RDS then
    -- an owner's RDS leaves it the owner
    if !(s.owned & s.holders[h]) then
      take_owner(p, s, h, SNOOP_DATA);
      take_poison(p, s);
      s.holders[h] := true;
      s.owned := false;
    end;
  elsif o = RDO then
    invalidate_others(p, s, h);
    take_owner(p, s, h, SNOOP_INV);
    take_poison(p, s);
    clear_holders(s.holders);
    s.holders[h] := true;
    s.owned := true;
  elsif o = RD then
    if s.owned & !s.holders[h] then
      take_owner(p, s, h, SNOOP_DATA);
      s.owned := false;
    end;
    take_poison(p, s);
  elsif o = WR | o = WRM then
    invalidate_others(p, s, h);
    take_owner(p, s, h, SNOOP_INV);
    if o = WRM then
      take_poison(p, s);
    end;
    empty_state(s);
  else
    -- a writeback of a holder that no longer owns lands nowhere
    if s.holders[h] then
      p.lands := o = WB & s.owned;
      s.holders[h] := false;
      s.owned := false;
    end;
  end;
end;

procedure eviction_outcome(var s: LineState; var p: Plan);
begin
  for x: Host do
    if s.holders[x] then
      p.snoop[x] := SNOOP_INV;
      if s.owned then
        p.owner_valid := true;
        p.owner := x;
      end;
    end;
  end;
  p.poison := s.poison;
  empty_state(s);
end;

-- a fatal host leaves every line, and a line it owned is lost
procedure clear_victim(var v: Victim; h: Host);
begin
  if v.state.holders[h] then
    if v.state.owned then
      v.state.owned := false;
      v.state.poison := true;
    end;
    v.state.holders[h] := false;
  end;
end;

-- set words

procedure invalidate_way(var e: WayEntry);
begin
  e.valid := false;
  undefine e.line;
  undefine e.holders;
  undefine e.owned;
end;

procedure state_of_way(e: WayEntry; var s: LineState);
begin
  s.holders := e.holders;
  s.owned := e.owned;
  s.poison := false;
end;

procedure write_way(var e: WayEntry; l: Line; s: LineState);
begin
  assert !s.poison "poisoned line in the set";
  if is_empty(s) then
    invalidate_way(e);
  else
    e.valid := true;
    e.line := l;
    e.holders := s.holders;
    e.owned := s.owned;
  end;
end;

function way_of(set: SetWord; l: Line): WaySearch;
begin
  for w: Way do
    if set.way[w].valid then
      if set.way[w].line = l then return w; end;
    end;
  end;
  return WAYS;
end;

function next_way(w: Way): Way;
begin
  if w = WAYS - 1 then return 0; end;
  return w + 1;
end;

procedure empty_set(var set: SetWord);
begin
  for w: Way do invalidate_way(set.way[w]); end;
  set.pointer := 0;
end;

-- the pointer of a set that holds no line reads as 0
function pointer_of(set: SetWord): Way;
begin
  if exists w: Way do set.way[w].valid endexists then
    return set.pointer;
  end;
  return 0;
end;

-- a new line takes the lowest free way, or in a full set the pointer's way,
-- whose line becomes a victim, and the pointer moves on when its way takes
-- a line
procedure place(var set: SetWord; l: Line; s: LineState; var made: boolean; var v: Victim);
var
  target: Way;
  pointer: Way;
  found: boolean;
begin
  pointer := pointer_of(set);
  found := false;
  for w: Way do
    if !found & !set.way[w].valid then
      found := true;
      target := w;
    end;
  end;
  made := !found;
  if !found then
    target := pointer;
    v.line := set.way[target].line;
    state_of_way(set.way[target], v.state);
    v.by_walk := false;
    undefine v.maker;
  end;
  write_way(set.way[target], l, s);
  if target = pointer then
    set.pointer := next_way(pointer);
  end;
end;

-- one walk step on a set: at most one victim, and more is set when the
-- set holds another line that the walk must take
procedure walk_set(var set: SetWord; var made: boolean; var v: Victim; var more: boolean);
var
  worthy: boolean;
begin
  made := false;
  more := false;
  for w: Way do
    if set.way[w].valid then
      worthy := false;
      if WALK = 3 then
        worthy := true;
      elsif WALK = 1 then
        worthy := extent[set.way[w].line];
      elsif WALK = 2 then
        if set.way[w].holders[walk_host] then
          if set.way[w].owned then
            worthy := true;
          else
            set.way[w].holders[walk_host] := false;
            if no_holders(set.way[w].holders) then
              invalidate_way(set.way[w]);
            end;
          end;
        end;
      end;
      if worthy then
        if made then
          more := true;
        else
          made := true;
          v.line := set.way[w].line;
          state_of_way(set.way[w], v.state);
          v.by_walk := true;
          undefine v.maker;
          if WALK = 2 then
            clear_victim(v, walk_host);
          end;
          invalidate_way(set.way[w]);
        end;
      end;
    end;
  end;
  if WALK_REPEAT = 0 then
    more := false;
  end;
end;

-- victim buffer

function slot_free(h: Host; i: SlotIndex): boolean;
begin
  return !buffer[h][i].valid & !buffer[h][i].reserved;
end;

function first_free(h: Host): SlotSearch;
begin
  for i: SlotIndex do
    if slot_free(h, i) then return i; end;
  end;
  return SLOTS;
end;

function host_has_free(h: Host): boolean;
begin
  return first_free(h) < SLOTS;
end;

function any_free(): boolean;
begin
  return exists x: Host do host_has_free(x) endexists;
end;

-- the arbiter holds a host's RDS and RDO heads
function held(h: Host): boolean;
begin
  if RESERVE_AT_GRANT = 0 then
    if HOST_SLOTS = 1 then
      return forall i: SlotIndex do buffer[h][i].valid endforall;
    end;
    return forall x: Host do forall i: SlotIndex do buffer[x][i].valid endforall endforall;
  end;
  if HOST_SLOTS = 1 then
    return !host_has_free(h);
  end;
  return !any_free();
end;

function walk_may_use(h: Host): boolean;
begin
  if WALK = 2 then return h = walk_host; end;
  return true;
end;

function walk_has_slot(): boolean;
begin
  return exists x: Host do walk_may_use(x) & host_has_free(x) endexists;
end;

procedure reserve(var c: Command; h: Host; by_walk: boolean);
var
  i: SlotIndex;
begin
  assert host_has_free(h) "reservation without a free slot";
  i := first_free(h);
  buffer[h][i].reserved := true;
  buffer[h][i].victim.by_walk := by_walk;
  if by_walk then
    undefine buffer[h][i].victim.maker;
  else
    buffer[h][i].victim.maker := c.host;
  end;
  c.has_slot := true;
  c.slot.host := h;
  c.slot.index := i;
end;

procedure release(s: SlotRef);
begin
  buffer[s.host][s.index].reserved := false;
  undefine buffer[s.host][s.index].victim;
end;

procedure free_slot(s: SlotRef);
begin
  buffer[s.host][s.index].valid := false;
  buffer[s.host][s.index].reserved := false;
  buffer[s.host][s.index].leaving := false;
  undefine buffer[s.host][s.index].victim;
end;

-- without the reservation at grant, a victim takes a free slot when it is
-- made, and the walk without the pause does the same
procedure allocate(var r: Result);
var
  found: boolean;
begin
  found := false;
  for x: Host do
    if !found & host_has_free(x) then
      if r.command.kind = WALK_STEP then
        if walk_may_use(x) then
          found := true;
          reserve(r.command, x, true);
        end;
      elsif HOST_SLOTS = 0 | x = r.command.host then
        found := true;
        reserve(r.command, x, false);
      end;
    end;
  end;
  assert found "victim buffer slot overflow";
  r.change_slot := r.command.slot;
end;

function eviction_head(): Fill;
begin
  for i: Position do
    if i < age.count then
      if !buffer[age.item[i].host][age.item[i].index].leaving then return i; end;
    end;
  end;
  return HOSTS * SLOTS;
end;

procedure push_age(s: SlotRef);
begin
  assert age.count < HOSTS * SLOTS "victim order overflow";
  age.item[age.count] := s;
  age.count := age.count + 1;
end;

procedure pop_age();
begin
  for i: Position do
    if i + 1 < age.count then
      age.item[i] := age.item[i + 1];
    end;
  end;
  age.count := age.count - 1;
  undefine age.item[age.count];
end;

-- pipeline registers

procedure no_request(var q: Request);
begin
  q.valid := false;
  undefine q.command;
  undefine q.hit;
  undefine q.hit_slot;
  undefine q.read;
end;

procedure no_result(var r: Result);
begin
  r.valid := false;
  undefine r.command;
  undefine r.set;
  undefine r.change;
  undefine r.change_slot;
  undefine r.victim;
  undefine r.clears_host;
  undefine r.plan;
  undefine r.more;
end;

procedure new_command(var q: Request; kind: Kind);
begin
  no_request(q);
  q.valid := true;
  q.command.kind := kind;
  q.command.has_slot := false;
end;

-- F2: way match, forwarding of the ops in F3 and of the op written in the
-- previous cycle, victim-buffer hit, outcome and victim
procedure resolve(var r: Result);
var
  set: SetWord;
  in_buffer: boolean;
  slot: SlotRef;
  content: Victim;
  s: LineState;
  w: WaySearch;
  made: boolean;
  v: Victim;
  more: boolean;
begin
  r.valid := true;
  r.command := f2.command;
  r.change := NO_CHANGE;
  undefine r.change_slot;
  undefine r.victim;
  r.clears_host := false;
  empty_plan(r.plan);
  r.more := false;

  -- set word
  if SET_FORWARD_WRITE = 1 then
    set := ram;
  else
    set := f2.read;
  end;
  if SET_FORWARD_F3 = 1 & f3.valid then
    set := f3.set;
  end;

  if f2.command.kind = COMMIT then
    -- victim-buffer view
    in_buffer := false;
    if f2.hit then
      slot := f2.hit_slot;
      if buffer[slot.host][slot.index].valid then
        in_buffer := true;
        content := buffer[slot.host][slot.index].victim;
        assert content.line = f2.command.line "hit slot holds another line";
      end;
    end;
    if BUFFER_INSERT_WRITE = 1 & written_insert then
      if buffer[written_slot.host][written_slot.index].valid then
        if buffer[written_slot.host][written_slot.index].victim.line = f2.command.line then
          in_buffer := true;
          slot := written_slot;
          content := buffer[slot.host][slot.index].victim;
        end;
      end;
    end;
    if f3.valid then
      if BUFFER_INSERT_F3 = 1 & f3.change = INSERT then
        if f3.victim.line = f2.command.line then
          in_buffer := true;
          slot := f3.change_slot;
          content := f3.victim;
        end;
      end;
      if in_buffer & (f3.change = UPDATE | f3.change = FREE) then
        if f3.change_slot = slot then
          if f3.change = FREE then
            if BUFFER_FREE_F3 = 1 then in_buffer := false; end;
          elsif BUFFER_UPDATE_F3 = 1 then
            content := f3.victim;
          end;
        end;
      end;
      if in_buffer & f3.clears_host & BUFFER_UPDATE_F3 = 1 then
        clear_victim(content, walk_host);
      end;
    end;

    -- outcome
    w := way_of(set, f2.command.line);
    if w < WAYS then
      state_of_way(set.way[w], s);
      outcome(s, f2.command.opcode, f2.command.host, r.plan);
      write_way(set.way[w], f2.command.line, s);
    elsif in_buffer then
      s := content.state;
      outcome(s, f2.command.opcode, f2.command.host, r.plan);
      r.change := UPDATE;
      r.change_slot := slot;
      r.victim := content;
      r.victim.state := s;
    else
      empty_state(s);
      outcome(s, f2.command.opcode, f2.command.host, r.plan);
      if !is_empty(s) then
        place(set, f2.command.line, s, made, v);
        if made then
          v.maker := f2.command.host;
          r.change := INSERT;
          r.victim := v;
          if r.command.has_slot then
            r.change_slot := r.command.slot;
          else
            allocate(r);
          end;
        end;
      end;
    end;

  elsif f2.command.kind = EVICTION then
    slot := f2.command.slot;
    assert buffer[slot.host][slot.index].valid & buffer[slot.host][slot.index].leaving
      "eviction of a slot without a victim";
    content := buffer[slot.host][slot.index].victim;
    if f3.valid then
      if BUFFER_UPDATE_F3 = 1 & f3.change = UPDATE then
        if f3.change_slot = slot then content := f3.victim; end;
      end;
      if BUFFER_UPDATE_F3 = 1 & f3.clears_host then
        clear_victim(content, walk_host);
      end;
    end;
    s := content.state;
    eviction_outcome(s, r.plan);
    r.change := FREE;
    r.change_slot := slot;
    r.victim := content;

  else
    walk_set(set, made, v, more);
    r.more := more;
    if made then
      r.change := INSERT;
      r.victim := v;
      if r.command.has_slot then
        r.change_slot := r.command.slot;
      else
        allocate(r);
      end;
    end;
    r.clears_host := WALK = 2 & WALK_CLEARS_BUFFER = 1;
  end;

  r.set := set;
end;

-- sequential reference

procedure push_reference(v: Victim);
begin
  assert reference_victims.count < LINES "reference victim list overflow";
  reference_victims.item[reference_victims.count] := v;
  reference_victims.count := reference_victims.count + 1;
end;

procedure reference_step(c: Command; var p: Plan);
var
  w: WaySearch;
  found: boolean;
  position: LinePosition;
  s: LineState;
  made: boolean;
  more: boolean;
  v: Victim;
begin
  empty_plan(p);
  if c.kind = COMMIT then
    found := false;
    for i: LinePosition do
      if i < reference_victims.count then
        if reference_victims.item[i].line = c.line then
          found := true;
          position := i;
        end;
      end;
    end;
    w := way_of(reference_set, c.line);
    if w < WAYS then
      state_of_way(reference_set.way[w], s);
      outcome(s, c.opcode, c.host, p);
      write_way(reference_set.way[w], c.line, s);
    elsif found then
      s := reference_victims.item[position].state;
      outcome(s, c.opcode, c.host, p);
      reference_victims.item[position].state := s;
    else
      empty_state(s);
      outcome(s, c.opcode, c.host, p);
      if !is_empty(s) then
        place(reference_set, c.line, s, made, v);
        if made then
          v.maker := c.host;
          push_reference(v);
        end;
      end;
    end;

  elsif c.kind = EVICTION then
    assert reference_victims.count > 0 "eviction without a victim";
    assert reference_victims.item[0].line = c.line "eviction out of victim order";
    s := reference_victims.item[0].state;
    eviction_outcome(s, p);
    for i: LinePosition do
      if i + 1 < reference_victims.count then
        reference_victims.item[i] := reference_victims.item[i + 1];
      end;
    end;
    reference_victims.count := reference_victims.count - 1;
    undefine reference_victims.item[reference_victims.count];

  else
    walk_set(reference_set, made, v, more);
    if made then
      push_reference(v);
    end;
    if WALK = 2 & WALK_CLEARS_BUFFER = 1 then
      for i: LinePosition do
        if i < reference_victims.count then
          clear_victim(reference_victims.item[i], walk_host);
        end;
      end;
    end;
  end;
end;

function victims_equal(a: Victim; b: Victim): boolean;
begin
  if a.line != b.line | a.state != b.state | a.by_walk != b.by_walk then return false; end;
  if !a.by_walk then return a.maker = b.maker; end;
  return true;
end;

function matches_reference(): boolean;
var
  s: SlotRef;
begin
  if pointer_of(ram) != pointer_of(reference_set) then return false; end;
  for w: Way do
    if ram.way[w].valid != reference_set.way[w].valid then return false; end;
    if ram.way[w].valid then
      if ram.way[w].line != reference_set.way[w].line then return false; end;
      if ram.way[w].holders != reference_set.way[w].holders then return false; end;
      if ram.way[w].owned != reference_set.way[w].owned then return false; end;
    end;
  end;
  if age.count != reference_victims.count then return false; end;
  for i: Position do
    if i < age.count then
      s := age.item[i];
      if !victims_equal(buffer[s.host][s.index].victim, reference_victims.item[i]) then
        return false;
      end;
    end;
  end;
  return true;
end;

-- host copies: what each commit needs from the holders, then what each
-- host holds after it

function reads_memory(o: Opcode): boolean;
begin
  return o = RDS | o = RDO | o = RD | o = WRM;
end;

procedure check_copies(c: Command; p: Plan);
var
  t: Copies;
  owner: Host;
  kind: Snoop;
begin
  t := copies[c.line];
  if t.owned then
    owner := owner_of(t.holders);
  end;

  if c.kind = COMMIT then
    assert p.snoop[c.host] = NO_SNOOP "a request snoops its own host";
    if c.opcode != WB & c.opcode != EVC & t.owned & !t.holders[c.host] then
      if !failed[owner] then
        assert p.owner_valid & p.owner = owner "owner's line not taken";
      elsif c.opcode != WR then
        assert (p.owner_valid & p.owner = owner) | p.poison "lost line read without poison";
      end;
      if c.opcode = RDS | c.opcode = RD then kind := SNOOP_DATA; else kind := SNOOP_INV; end;
      if p.owner_valid then
        assert p.snoop[owner] = kind "owner snooped with the wrong kind";
      end;
    end;
    if c.opcode = RDO | c.opcode = WR | c.opcode = WRM then
      for x: Host do
        if x != c.host & t.holders[x] & !failed[x] then
          assert p.snoop[x] = SNOOP_INV "a copy is left after an exclusive commit";
        end;
      end;
    end;
    if reads_memory(c.opcode) & t.lost then
      assert p.poison "lost line read without poison";
    end;
    if c.opcode = WB then
      assert p.lands = (t.owned & t.holders[c.host]) "writeback lands against the owner rule";
    else
      assert !p.lands "a commit other than a writeback lands";
    end;

  elsif c.kind = EVICTION then
    for x: Host do
      if t.holders[x] & !failed[x] then
        assert p.snoop[x] = SNOOP_INV "a copy is left after an eviction";
      end;
    end;
    if t.owned then
      if !failed[owner] then
        assert p.owner_valid & p.owner = owner "owner's line not taken";
      else
        assert (p.owner_valid & p.owner = owner) | p.poison "lost line evicted without poison";
      end;
    end;
    if t.lost then
      assert p.poison "lost line evicted without poison";
    end;
  end;

  if p.owner_valid then
    assert t.owned & t.holders[p.owner] "data expected from a host that does not own the line";
  end;
  if p.poison then
    assert t.lost | (t.owned & failed[owner]) "poison written over a live line";
  end;

  -- copies after the commit
  if c.kind = COMMIT then
    if c.opcode = RDS then
      if !(t.owned & t.holders[c.host]) then
        t.owned := false;
        t.holders[c.host] := true;
        t.lost := false;
      end;
    elsif c.opcode = RDO then
      clear_holders(t.holders);
      t.holders[c.host] := true;
      t.owned := true;
      t.lost := false;
    elsif c.opcode = RD then
      if t.owned & !t.holders[c.host] then t.owned := false; end;
      t.lost := false;
    elsif c.opcode = WR | c.opcode = WRM then
      clear_holders(t.holders);
      t.owned := false;
      t.lost := false;
    elsif t.holders[c.host] then
      t.holders[c.host] := false;
      t.owned := false;
    end;
  elsif c.kind = EVICTION then
    clear_holders(t.holders);
    t.owned := false;
    t.lost := false;
  end;

  -- a failed host keeps nothing but a line it owned, whose data is lost
  for x: Host do
    if failed[x] & t.holders[x] & !t.owned then
      t.holders[x] := false;
    end;
  end;
  copies[c.line] := t;
end;

-- stored filter

function in_age(x: Host; i: SlotIndex): boolean;
begin
  return exists p: Position do
           p < age.count & age.item[p].host = x & age.item[p].index = i
         endexists;
end;

-- the stored set and victim buffer against their rules and the host copies,
-- after every change of either
procedure check_stored();
var
  found: array [Line] of Fill;
  state: array [Line] of LineState;
  t: Copies;
  dead_owner: boolean;
begin
  for l: Line do
    found[l] := 0;
    empty_state(state[l]);
  end;
  for w: Way do
    if ram.way[w].valid then
      assert !no_holders(ram.way[w].holders) "a way of the set has no holder";
      found[ram.way[w].line] := found[ram.way[w].line] + 1;
      state_of_way(ram.way[w], state[ram.way[w].line]);
    end;
  end;
  for x: Host do
    for i: SlotIndex do
      assert !(buffer[x][i].valid & buffer[x][i].reserved) "a slot is reserved and full";
      assert buffer[x][i].valid = in_age(x, i) "victim order does not hold every victim once";
      if buffer[x][i].valid then
        found[buffer[x][i].victim.line] := found[buffer[x][i].victim.line] + 1;
        state[buffer[x][i].victim.line] := buffer[x][i].victim.state;
      end;
    end;
  end;

  for l: Line do
    assert found[l] <= 1 "a line is in the filter twice";
    assert !state[l].owned | single_holder(state[l].holders) "an owned line has another holder";
    assert !state[l].poison | (no_holders(state[l].holders) & !state[l].owned)
      "a poisoned line has a holder";

    t := copies[l];
    dead_owner := t.owned & forall x: Host do t.holders[x] -> failed[x] endforall;
    for x: Host do
      if t.holders[x] then
        assert state[l].holders[x] | (dead_owner & state[l].poison) "a holder is missing from the filter";
      elsif state[l].holders[x] then
        assert failed[x] "the filter names a holder that holds nothing";
      end;
    end;
    if state[l].owned then
      assert t.owned & forall x: Host do state[l].holders[x] -> t.holders[x] endforall
        "the filter names an owner that does not own the line";
    end;
    if t.owned then
      assert state[l].owned | (dead_owner & state[l].poison) "an owned line is not owned in the filter";
    end;
    if t.lost then
      assert state[l].poison "a lost line is not poisoned in the filter";
    end;
    if state[l].poison then
      assert t.lost | dead_owner "a poisoned line was not lost";
    end;
  end;
end;

-- the port restarts as soon as its walk ends, the earliest the rule allows
procedure restart(h: Host);
begin
  failed[h] := false;
  for l: Line do
    if copies[l].owned & copies[l].holders[h] then
      clear_holders(copies[l].holders);
      copies[l].owned := false;
      copies[l].lost := true;
    end;
  end;
end;

-- F3: checks, set write-back, victim-buffer change, plan to the tracker
procedure retire();
var
  c: Command;
  p: Plan;
  s: SlotRef;
begin
  c := f3.command;
  if c.kind != WALK_STEP then
    check_copies(c, f3.plan);
  end;
  reference_step(c, p);
  assert plans_equal(p, f3.plan) "plan differs from the reference";

  ram := f3.set;
  written_insert := false;
  undefine written_slot;
  if f3.change = INSERT then
    s := f3.change_slot;
    assert !buffer[s.host][s.index].valid "victim buffer slot overflow";
    if HOST_SLOTS = 1 & !f3.victim.by_walk then
      assert s.host = f3.victim.maker "victim placed in a slot of another host";
    end;
    buffer[s.host][s.index].valid := true;
    buffer[s.host][s.index].reserved := false;
    buffer[s.host][s.index].leaving := false;
    buffer[s.host][s.index].victim := f3.victim;
    push_age(s);
    written_insert := true;
    written_slot := s;
  elsif f3.change = UPDATE then
    -- an update of a slot freed meanwhile reaches no victim
    s := f3.change_slot;
    if buffer[s.host][s.index].valid then
      buffer[s.host][s.index].victim.state := f3.victim.state;
    end;
  elsif f3.change = FREE then
    s := f3.change_slot;
    assert age.item[0] = s "eviction of a victim that is not the oldest";
    free_slot(s);
    pop_age();
  end;
  if f3.clears_host then
    for x: Host do
      for i: SlotIndex do
        if buffer[x][i].valid then clear_victim(buffer[x][i].victim, walk_host); end;
      end;
    end;
  end;
  if c.has_slot & c.kind != EVICTION & f3.change != INSERT then
    release(c.slot);
  end;

  assert matches_reference() "state written differs from the reference";

  if c.kind = WALK_STEP & !f3.more then
    walk_active := false;
    walk_ready := false;
    if WALK = 2 then
      restart(walk_host);
      undefine walk_host;
    end;
  end;
  check_stored();
end;

-- one clock cycle with the op that enters F1
procedure cycle(q: Request);
var
  next: Request;
  r: Result;
begin
  -- F1: set read and victim-buffer compare, before this cycle's writes
  next := q;
  if q.valid then
    if SET_FORWARD_WRITE = 0 then
      next.read := ram;
    end;
    if q.command.kind = COMMIT then
      next.hit := false;
      for x: Host do
        for i: SlotIndex do
          if buffer[x][i].valid then
            if buffer[x][i].victim.line = q.command.line then
              next.hit := true;
              next.hit_slot.host := x;
              next.hit_slot.index := i;
            end;
          end;
        end;
      end;
    end;
  end;

  -- F2
  if f2.valid then
    resolve(r);
    if f2.command.kind = WALK_STEP then
      walk_ready := r.more;
    end;
  else
    no_result(r);
  end;

  -- F3
  if f3.valid then
    retire();
  else
    written_insert := false;
    undefine written_slot;
  end;

  f3 := r;
  f2 := next;
end;

-- commits the arbiter may grant

function may_commit(h: Host; o: Opcode; l: Line): boolean;
begin
  if capturing | failed[h] then return false; end;
  -- WR and WRM differ only on a poisoned line, which only a failed host
  -- leaves
  if o = (WALK = 2 ? WR : WRM) then return false; end;
  if releasing then
    if extent[l] & o != WB & o != EVC then return false; end;
  end;
  return true;
end;

function extent_commit_in_flight(l: Line): boolean;
begin
  if f2.valid then
    if f2.command.kind = COMMIT then
      if f2.command.line = l & f2.command.opcode != WB & f2.command.opcode != EVC then
        return true;
      end;
    end;
  end;
  if f3.valid then
    if f3.command.kind = COMMIT then
      if f3.command.line = l & f3.command.opcode != WB & f3.command.opcode != EVC then
        return true;
      end;
    end;
  end;
  return false;
end;

function extent_in_buffer(): boolean;
begin
  return exists x: Host do exists i: SlotIndex do
           buffer[x][i].valid & extent[buffer[x][i].victim.line]
         endexists endexists;
end;

function extent_in_set(): boolean;
begin
  return exists w: Way do ram.way[w].valid & extent[ram.way[w].line] endexists;
end;

startstate "reset"
  empty_set(ram);
  for x: Host do
    for i: SlotIndex do
      buffer[x][i].valid := false;
      buffer[x][i].reserved := false;
      buffer[x][i].leaving := false;
      undefine buffer[x][i].victim;
    end;
    failed[x] := false;
  end;
  age.count := 0;
  undefine age.item;
  no_request(f2);
  no_result(f3);
  written_insert := false;
  undefine written_slot;
  walk_active := false;
  walk_ready := false;
  undefine walk_host;
  releasing := false;
  undefine extent;
  capturing := false;
  failure_seen := false;
  empty_set(reference_set);
  reference_victims.count := 0;
  undefine reference_victims.item;
  for l: Line do
    clear_holders(copies[l].holders);
    copies[l].owned := false;
    copies[l].lost := false;
  end;
end;

rule "idle"
  true
==>
var q: Request;
begin
  no_request(q);
  cycle(q);
end;

ruleset h: Host; o: Opcode; l: Line do
  rule "commit"
    may_commit(h, o, l)
    & ((o = RDS | o = RDO) -> (RESERVE_AT_GRANT = 0 & !held(h)))
  ==>
  var q: Request;
  begin
    new_command(q, COMMIT);
    q.command.host := h;
    q.command.opcode := o;
    q.command.line := l;
    cycle(q);
  end;
end;

-- an RDS or RDO grant reserves a slot, its host's own or, with one pool,
-- any free slot
ruleset h: Host; exclusive: boolean; l: Line; owner: Host do
  rule "commit with a reserved slot"
    RESERVE_AT_GRANT = 1 & may_commit(h, exclusive ? RDO : RDS, l)
    & !held(h) & host_has_free(owner) & (HOST_SLOTS = 1 -> owner = h)
  ==>
  var q: Request;
  begin
    new_command(q, COMMIT);
    q.command.host := h;
    q.command.opcode := exclusive ? RDO : RDS;
    q.command.line := l;
    reserve(q.command, owner, false);
    cycle(q);
  end;
end;

-- the eviction requester takes the oldest victim not yet taken
rule "evict"
  eviction_head() < HOSTS * SLOTS
==>
var
  q: Request;
  s: SlotRef;
begin
  s := age.item[eviction_head()];
  buffer[s.host][s.index].leaving := true;
  new_command(q, EVICTION);
  q.command.line := buffer[s.host][s.index].victim.line;
  q.command.has_slot := true;
  q.command.slot := s;
  cycle(q);
end;

-- a walk step reserves a slot for the victim it may make, and the next
-- step waits for this one's count in F2
ruleset owner: Host do
  rule "walk step"
    walk_active & walk_ready & walk_may_use(owner) & host_has_free(owner)
  ==>
  var q: Request;
  begin
    new_command(q, WALK_STEP);
    reserve(q.command, owner, true);
    walk_ready := false;
    cycle(q);
  end;
end;

rule "walk step without a slot"
  WALK_PAUSE = 0 & walk_active & walk_ready & !walk_has_slot()
==>
var q: Request;
begin
  new_command(q, WALK_STEP);
  walk_ready := false;
  cycle(q);
end;

-- walks start between cycles

-- the extent holds one line, so that commits to the other line can move
-- it while the walk runs
ruleset l: Line do
  rule "release starts"
    WALK = 1 & !releasing & !walk_active & !extent_commit_in_flight(l)
  ==>
  begin
    releasing := true;
    for m: Line do
      extent[m] := m = l;
    end;
    walk_active := true;
    walk_ready := true;
  end;
end;

rule "release completes"
  WALK = 1 & releasing & !walk_active & !extent_in_buffer()
  & !(f2.valid & f2.command.kind = EVICTION) & !(f3.valid & f3.command.kind = EVICTION)
==>
begin
  assert !extent_in_set() "release completed with a line of the extent in the filter";
  releasing := false;
  undefine extent;
end;

-- a host fails once, with its queues empty, so its last commits are those
-- in the pipeline, and its walk starts at once
ruleset h: Host do
  rule "host fails"
    WALK = 2 & !failure_seen & !walk_active
  ==>
  begin
    failed[h] := true;
    failure_seen := true;
    for l: Line do
      if copies[l].holders[h] & !copies[l].owned then
        copies[l].holders[h] := false;
      end;
    end;
    check_stored();
    walk_host := h;
    walk_active := true;
    walk_ready := true;
  end;
end;

rule "capture starts"
  WALK = 3 & !capturing & !walk_active
==>
begin
  capturing := true;
  walk_active := true;
  walk_ready := true;
end;

rule "capture drain ends"
  WALK = 3 & capturing & !walk_active & age.count = 0 & !f2.valid & !f3.valid
==>
begin
  assert forall w: Way do !ram.way[w].valid endforall
    "hosts start with lines in the filter";
  capturing := false;
end;

-- slots holding a host's own victims or reservations, or the walk's in
-- that host's slots
function own_slots(h: Host): Fill;
var n: Fill;
begin
  n := 0;
  for x: Host do
    for i: SlotIndex do
      if buffer[x][i].valid | buffer[x][i].reserved then
        if buffer[x][i].victim.by_walk then
          if x = h then n := n + 1; end;
        elsif buffer[x][i].victim.maker = h then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

function command_holds(q: Command; x: Host; i: SlotIndex): boolean;
begin
  return q.has_slot & q.slot.host = x & q.slot.index = i;
end;

invariant "a reservation without its command in flight"
  forall x: Host do forall i: SlotIndex do
    buffer[x][i].reserved
      -> ((f2.valid & command_holds(f2.command, x, i)) | (f3.valid & command_holds(f3.command, x, i)))
  endforall endforall;

-- slot hold
invariant "a host is held while one of its own slots is free"
  forall h: Host do held(h) -> own_slots(h) >= SLOTS endforall;

-- progress
liveness "every victim is evicted and every walk finishes"
  !f2.valid & !f3.valid & age.count = 0 & !walk_active & !releasing & !capturing;

-- situations the passing cases must reach, trivially met where a case
-- cannot reach them
cover "request in F2 to the line whose victim insert is in F3"
  LINES <= WAYS
  | (f2.valid & f3.valid & f2.command.kind = COMMIT & f3.change = INSERT
     & f2.command.line = f3.victim.line);

cover "request in F2 to the line whose eviction is in F3"
  LINES <= WAYS
  | (f2.valid & f3.valid & f2.command.kind = COMMIT & f3.change = FREE
     & f2.command.line = f3.command.line);

cover "host held by its slots"
  LINES <= WAYS | exists h: Host do held(h) endexists;

cover "walk paused for a slot"
  WALK = 0 | WALK_PAUSE = 0 | (walk_active & walk_ready & !walk_has_slot());

cover "walk takes a second line of the set"
  WALK = 0 | WALK = 1 | WAYS = 1 | WALK_REPEAT = 0 | (f3.valid & f3.command.kind = WALK_STEP & f3.more);
