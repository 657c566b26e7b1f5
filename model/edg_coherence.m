-- coherent sharing on one channel: host caches, snoop filter, victim
-- buffer, snoops and their answers

const
  HOSTS: 2;
  LINES: 2;

  -- cached or uncached requests per host in a run, writebacks and clean
  -- evictions not counted
  REQUESTS: 2;

  -- 0 leaves uncached reads (RD) out of the hosts' requests
  HOST_RD: 1;

  OWNER_SLOTS: 2;
  VICTIM_SLOTS: 2;

  -- 1 issues every memory command in commit order, as while capturing
  STRICT_ISSUE: 0;

  -- 1 lets one host go fatal once, at any point of the run
  FATAL: 0;

  -- fix options, 1 is the design and 0 removes the fix
  WAKE_AT_STAGING: 1;
  ORDERED_LANE: 1;
  SLOTS_IN_COMMIT_ORDER: 1;
  ANSWER_BY_FILTER: 1;
  WR_DROPS_OWNER_DATA: 1;
  STALE_WB_DROPPED: 1;
  FATAL_NEVER_HOLDER: 1;
  FATAL_WALK_AFTER_QUEUE: 1;

  -- 1 lets a WB in flight answer one snoop with the line, 0 every snoop
  -- until its CMP
  WB_ANSWERS_ONCE: 1;

  -- stronger poison checks than the plan meets. 1 refuses any poison write
  -- while the fatal owner's writeback of the line is queued, which the plan
  -- promises only for the lines of the walk
  POISON_ANY_WRITEBACK: 0;

  -- 1 accepts poison only for a line the fatal host had received as owner
  -- or was writing back, where the plan poisons every line the filter gave
  -- it
  POISON_RECEIVED_ONLY: 0;

  -- a change proposed to the plan. 1 holds an entry that needs a fatal
  -- owner's line until the fatal host's queued requests have committed, and
  -- a WB of the line among them supplies the line instead of poison
  FATAL_OWNER_WAITS: 0;

  -- 1 moves a response to staging as soon as it is ready, which loses no
  -- order that matters while the wake is at staging and the lane is ordered
  STAGE_AT_ONCE: 0;

  QUEUE_DEPTH: LINES;
  LANE_DEPTH: 2 * LINES;
  VICTIMS: HOSTS * VICTIM_SLOTS;
  ENTRIES: HOSTS * LINES + 2 * LINES;

type
  Host: scalarset(HOSTS);
  Line: scalarset(LINES);
  EntryIndex: 0..ENTRIES - 1;
  EntryCount: 0..ENTRIES;
  VictimIndex: 0..VICTIMS - 1;
  VictimCount: 0..VICTIMS;
  QueueCount: 0..QUEUE_DEPTH;
  LaneCount: 0..LANE_DEPTH;

  Opcode: enum { RDS, RDO, RD, WR, WB, EVC };
  Message: enum { DATA, CMP, SNP_INV, SNP_DATA };
  Cache: enum { INVALID, SHARED, OWNED };

  -- the owner's line for an entry: waiting for an owner slot, slot held and
  -- answer awaited, line in the slot, poison to be written for a fatal
  -- owner, dropped on arrival (WR), waiting for a fatal owner's queue, or
  -- taken from that owner's WB
  OwnerData: enum { NO_OWNER_DATA, WAIT_SLOT, SLOT_HELD, ARRIVED, POISON, DROPPED,
                    FATAL_WAIT, FROM_WRITEBACK };

  Holders: array [Host] of boolean;

  FilterLine: record
    holder: Holders;
    owned: boolean;
  end;

  Victim: record
    line: Line;
    state: FilterLine;
    slot: Host;
    walked: boolean;
  end;

  QueueItem: record
    opcode: Opcode;
    line: Line;
    current: boolean;
  end;

  LaneItem: record
    message: Message;
    line: Line;
    current: boolean;
  end;

  Entry: record
    eviction: boolean;
    host: Host;
    opcode: Opcode;
    line: Line;
    snoop: Message;
    target: Holders;
    sent: boolean;
    owner: Host;
    owner_data: OwnerData;
    owner_current: boolean;
    command: boolean;
    current: boolean;
    response: boolean;
    walked: boolean;
  end;

  HostState: record
    fatal: boolean;
    walked: boolean;
    budget: 0..REQUESTS;
    cache: array [Line] of Cache;
    cache_current: array [Line] of boolean;
    outstanding: array [Line] of boolean;
    opcode: array [Line] of Opcode;
    writeback_current: array [Line] of boolean;
    queue: array [0..QUEUE_DEPTH - 1] of QueueItem;
    queue_count: QueueCount;
    lane: array [0..LANE_DEPTH - 1] of LaneItem;
    lane_count: LaneCount;
    victim_slots: 0..VICTIM_SLOTS;
    owner_slots: 0..OWNER_SLOTS;
  end;

var
  host: array [Host] of HostState;

  -- filter of one set and one way, and the victim buffer in eviction order
  set_valid: boolean;
  set_line: Line;
  set_state: FilterLine;
  victim: array [VictimIndex] of Victim;
  victim_count: VictimCount;

  -- tracker entries in commit order
  entry: array [EntryIndex] of Entry;
  entry_count: EntryCount;

  -- data is a version per line, kept in every copy as whether it holds the
  -- line's latest write, which is all that the checks compare
  memory_current: array [Line] of boolean;
  fatal_seen: boolean;

  -- observer: the line's owner went fatal, so its data may be lost
  lost: array [Line] of boolean;

-- filter records

function holder_count(r: FilterLine): 0..HOSTS;
var n: 0..HOSTS;
begin
  n := 0;
  for h: Host do
    if r.holder[h] then n := n + 1; end;
  end;
  return n;
end;

function owner_is(r: FilterLine; h: Host): boolean;
begin
  return r.owned & r.holder[h];
end;

procedure clear_record(var r: FilterLine);
begin
  for h: Host do r.holder[h] := false; end;
  r.owned := false;
end;

function victim_of(l: Line): VictimCount;
begin
  for v: VictimIndex do
    if v < victim_count then
      if victim[v].line = l then return v; end;
    end;
  end;
  return VICTIMS;
end;

function in_set(l: Line): boolean;
begin
  if !set_valid then return false; end;
  return set_line = l;
end;

function record_of(l: Line): FilterLine;
var r: FilterLine; v: VictimCount;
begin
  v := victim_of(l);
  if in_set(l) then return set_state; end;
  if v < VICTIMS then return victim[v].state; end;
  clear_record(r);
  return r;
end;

function filter_owner(l: Line; h: Host): boolean;
var r: FilterLine;
begin
  r := record_of(l);
  return owner_is(r, h);
end;

procedure push_victim(l: Line; r: FilterLine; slot: Host; walked: boolean);
begin
  assert victim_count < VICTIMS "victim buffer overflow";
  assert host[slot].victim_slots > 0 "victim without a free slot";
  host[slot].victim_slots := host[slot].victim_slots - 1;
  victim[victim_count].line := l;
  victim[victim_count].state := r;
  victim[victim_count].slot := slot;
  victim[victim_count].walked := walked;
  victim_count := victim_count + 1;
end;

procedure empty_set();
begin
  set_valid := false;
  undefine set_line;
  undefine set_state;
end;

-- writes a line's new record where the line is, and inserts a line that
-- gained holders into the set, moving the old line to the victim buffer
procedure store_record(l: Line; r: FilterLine; requester: Host);
var v: VictimCount;
begin
  v := victim_of(l);
  if in_set(l) then
    if holder_count(r) = 0 then
      empty_set();
    else
      set_state := r;
    end;
  elsif v < VICTIMS then
    victim[v].state := r;
  elsif holder_count(r) > 0 then
    if set_valid then
      push_victim(set_line, set_state, requester, false);
    end;
    set_valid := true;
    set_line := l;
    set_state := r;
  end;
end;

-- data versions

procedure stale(l: Line);
begin
  memory_current[l] := false;
  for h: Host do
    if host[h].cache[l] != INVALID then host[h].cache_current[l] := false; end;
    if !isundefined(host[h].writeback_current[l]) then
      host[h].writeback_current[l] := false;
    end;
    for i := 0 to QUEUE_DEPTH - 1 do
      if i < host[h].queue_count then
        if host[h].queue[i].line = l & host[h].queue[i].opcode = WB then
          host[h].queue[i].current := false;
        end;
      end;
    end;
    for i := 0 to LANE_DEPTH - 1 do
      if i < host[h].lane_count then
        if host[h].lane[i].line = l & host[h].lane[i].message = DATA then
          host[h].lane[i].current := false;
        end;
      end;
    end;
  end;
  for k: EntryIndex do
    if k < entry_count then
      if entry[k].line = l then
        if entry[k].owner_data = ARRIVED | entry[k].owner_data = FROM_WRITEBACK then
          entry[k].owner_current := false;
        end;
        if !isundefined(entry[k].current) then entry[k].current := false; end;
      end;
    end;
  end;
end;

-- a copy other than the owner's cache still holds the latest write, so a
-- store changes the state
function other_current(l: Line; owner: Host): boolean;
begin
  if memory_current[l] then return true; end;
  for h: Host do
    if h != owner & host[h].cache[l] != INVALID then
      if host[h].cache_current[l] then return true; end;
    end;
    if !isundefined(host[h].writeback_current[l]) then
      if host[h].writeback_current[l] then return true; end;
    end;
    for i := 0 to QUEUE_DEPTH - 1 do
      if i < host[h].queue_count then
        if host[h].queue[i].line = l & host[h].queue[i].opcode = WB then
          if host[h].queue[i].current then return true; end;
        end;
      end;
    end;
    for i := 0 to LANE_DEPTH - 1 do
      if i < host[h].lane_count then
        if host[h].lane[i].line = l & host[h].lane[i].message = DATA then
          if host[h].lane[i].current then return true; end;
        end;
      end;
    end;
  end;
  for k: EntryIndex do
    if k < entry_count then
      if entry[k].line = l then
        if entry[k].owner_data = ARRIVED | entry[k].owner_data = FROM_WRITEBACK then
          if entry[k].owner_current then return true; end;
        end;
        if !isundefined(entry[k].current) then
          if entry[k].current then return true; end;
        end;
      end;
    end;
  end;
  return false;
end;

function writeback_queued(h: Host; l: Line): boolean;
begin
  for i := 0 to QUEUE_DEPTH - 1 do
    if i < host[h].queue_count then
      if host[h].queue[i].line = l & host[h].queue[i].opcode = WB then
        return true;
      end;
    end;
  end;
  return false;
end;

-- owner slots

procedure assign_slots(owner: Host);
begin
  if SLOTS_IN_COMMIT_ORDER = 1 then
    for k: EntryIndex do
      if k < entry_count then
        if entry[k].owner_data = WAIT_SLOT then
          if entry[k].owner = owner & host[owner].owner_slots > 0 then
            host[owner].owner_slots := host[owner].owner_slots - 1;
            entry[k].owner_data := SLOT_HELD;
          end;
        end;
      end;
    end;
  end;
end;

procedure free_slot(owner: Host);
begin
  assert host[owner].owner_slots < OWNER_SLOTS "owner slot freed twice";
  host[owner].owner_slots := host[owner].owner_slots + 1;
  assign_slots(owner);
end;

-- tracker entries

procedure free_entry(k: EntryIndex);
begin
  for j: EntryIndex do
    if j >= k & j + 1 < entry_count then
      entry[j] := entry[j + 1];
    end;
  end;
  entry_count := entry_count - 1;
  undefine entry[entry_count];
end;

procedure new_entry(var k: EntryIndex);
begin
  assert entry_count < ENTRIES "tracker entries exhausted";
  k := entry_count;
  entry_count := entry_count + 1;
  undefine entry[k];
  entry[k].response := false;
  entry[k].walked := false;
  entry[k].command := false;
  entry[k].owner_data := NO_OWNER_DATA;
  for h: Host do entry[k].target[h] := false; end;
end;

function has_targets(k: EntryIndex): boolean;
begin
  return exists h: Host do entry[k].target[h] endexists;
end;

-- the owner's data for a new entry, or poison when the owner is fatal
function fatal_owner_data(owner: Host): OwnerData;
begin
  if FATAL_OWNER_WAITS = 1 & host[owner].queue_count > 0 then return FATAL_WAIT; end;
  return POISON;
end;

-- the fatal host's queue has drained, so what its entries still wait for
-- is lost
procedure fatal_queue_drained(owner: Host);
begin
  for k: EntryIndex do
    if k < entry_count then
      if entry[k].owner_data = FATAL_WAIT then
        if entry[k].owner = owner then entry[k].owner_data := POISON; end;
      end;
    end;
  end;
end;

-- a fatal host's WB supplies the line to an older entry that waits for it
procedure writeback_to_waiting(h: Host; l: Line; current: boolean);
begin
  for k: EntryIndex do
    if k < entry_count then
      if entry[k].owner_data = FATAL_WAIT & entry[k].line = l then
        if entry[k].owner = h then
          entry[k].owner_data := FROM_WRITEBACK;
          entry[k].owner_current := current;
        end;
      end;
    end;
  end;
end;

procedure plan_owner(k: EntryIndex; owner: Host; drop: boolean);
begin
  if host[owner].fatal then
    if !drop then
      entry[k].owner := owner;
      entry[k].owner_data := fatal_owner_data(owner);
    end;
  else
    entry[k].owner := owner;
    entry[k].owner_data := drop ? DROPPED : WAIT_SLOT;
  end;
end;

procedure plan_snoops(k: EntryIndex; r: FilterLine; skip: Host; snoop: Message);
begin
  for h: Host do
    if r.holder[h] & h != skip & !host[h].fatal then
      entry[k].target[h] := true;
    end;
  end;
  if has_targets(k) then
    entry[k].snoop := snoop;
    entry[k].sent := false;
  else
    entry[k].sent := true;
  end;
end;

-- every earlier entry of the line has woken its successor
function woken(k: EntryIndex): boolean;
begin
  for j: EntryIndex do
    if j < k then
      if entry[j].line = entry[k].line & !(WAKE_AT_STAGING = 0 & entry[j].response) then
        return false;
      end;
    end;
  end;
  return true;
end;

function owner_data_left(k: EntryIndex): boolean;
begin
  return entry[k].owner_data = WAIT_SLOT | entry[k].owner_data = SLOT_HELD
       | entry[k].owner_data = ARRIVED | entry[k].owner_data = POISON
       | entry[k].owner_data = FATAL_WAIT | entry[k].owner_data = FROM_WRITEBACK;
end;

function commands_left(k: EntryIndex): boolean;
begin
  return entry[k].command | owner_data_left(k);
end;

function issue_allowed(k: EntryIndex): boolean;
begin
  if STRICT_ISSUE = 0 then return true; end;
  for j: EntryIndex do
    if j < k then
      if commands_left(j) then return false; end;
    end;
  end;
  return true;
end;

function answered(k: EntryIndex): boolean;
begin
  return entry[k].sent & !has_targets(k);
end;

-- commit of a host's queue head

procedure commit_request(h: Host);
var
  item: QueueItem;
  l: Line;
  o: Opcode;
  r: FilterLine;
  k: EntryIndex;
  owner: Host;
  has_owner: boolean;
begin
  item := host[h].queue[0];
  for i := 0 to QUEUE_DEPTH - 1 do
    if i + 1 < host[h].queue_count then
      host[h].queue[i] := host[h].queue[i + 1];
    end;
  end;
  host[h].queue_count := host[h].queue_count - 1;
  undefine host[h].queue[host[h].queue_count];

  l := item.line;
  o := item.opcode;
  r := record_of(l);
  has_owner := r.owned;
  owner := h;
  if has_owner then
    for g: Host do
      if r.holder[g] then owner := g; end;
    end;
  end;

  -- a fatal host never becomes a holder
  if host[h].fatal & FATAL_NEVER_HOLDER = 1 & (o = RDS | o = RDO) then
    o := RD;
  end;

  new_entry(k);
  entry[k].eviction := false;
  entry[k].host := h;
  entry[k].opcode := item.opcode;
  entry[k].line := l;
  entry[k].sent := true;

  if o = RDS then
    entry[k].command := true;
    if has_owner & owner != h then
      plan_snoops(k, r, h, SNP_DATA);
      plan_owner(k, owner, false);
      r.owned := false;
      r.holder[h] := true;
    elsif !has_owner then
      r.holder[h] := true;
    end;
  elsif o = RDO then
    entry[k].command := true;
    if !(has_owner & owner = h) then
      plan_snoops(k, r, h, SNP_INV);
      if has_owner then plan_owner(k, owner, false); end;
      clear_record(r);
      r.holder[h] := true;
      r.owned := true;
    end;
  elsif o = RD then
    entry[k].command := true;
    if has_owner & owner != h then
      plan_snoops(k, r, h, SNP_DATA);
      plan_owner(k, owner, false);
      r.owned := false;
    end;
  elsif o = WR then
    entry[k].command := true;
    plan_snoops(k, r, h, SNP_INV);
    if has_owner & owner != h then
      plan_owner(k, owner, WR_DROPS_OWNER_DATA = 1);
    end;
    clear_record(r);
  elsif o = WB then
    if has_owner & owner = h then
      entry[k].command := true;
      entry[k].current := item.current;
      clear_record(r);
    elsif r.holder[h] then
      -- the owner's line went to memory with a snoop answer, so a WB by a
      -- holder that lost ownership acts as its EVC
      if !(host[h].fatal & FATAL_NEVER_HOLDER = 1) then
        r.holder[h] := false;
      end;
    elsif STALE_WB_DROPPED = 0 then
      entry[k].command := true;
      entry[k].current := item.current;
    end;
    if host[h].fatal & FATAL_OWNER_WAITS = 1 & !entry[k].command then
      writeback_to_waiting(h, l, item.current);
    end;
  else
    if r.holder[h] & !(host[h].fatal & FATAL_NEVER_HOLDER = 1) then
      r.holder[h] := false;
      if holder_count(r) = 0 then r.owned := false; end;
    end;
  end;

  store_record(l, r, h);
  if has_owner then assign_slots(owner); end;
  if host[h].fatal & host[h].queue_count = 0 then fatal_queue_drained(h); end;
end;

-- commit of the victim buffer's head

procedure commit_eviction();
var v: Victim; k: EntryIndex;
begin
  v := victim[0];
  for i := 0 to VICTIMS - 1 do
    if i + 1 < victim_count then
      victim[i] := victim[i + 1];
    end;
  end;
  victim_count := victim_count - 1;
  undefine victim[victim_count];
  host[v.slot].victim_slots := host[v.slot].victim_slots + 1;

  new_entry(k);
  entry[k].eviction := true;
  entry[k].line := v.line;
  entry[k].walked := v.walked;
  entry[k].sent := true;
  for h: Host do
    if v.state.holder[h] & !host[h].fatal then
      entry[k].target[h] := true;
      entry[k].snoop := SNP_INV;
      entry[k].sent := false;
    end;
  end;
  if v.state.owned then
    for h: Host do
      if v.state.holder[h] then
        plan_owner(k, h, false);
        assign_slots(h);
      end;
    end;
  end;
end;

-- the pool's answer checks and the data path of an answer

procedure take_answer(h: Host; l: Line; with_data: boolean; current: boolean);
var found: boolean; k: EntryIndex;
begin
  found := false;
  for j: EntryIndex do
    if j < entry_count & !found then
      if entry[j].line = l & entry[j].sent & entry[j].target[h] then
        found := true;
        k := j;
      end;
    end;
  end;
  assert found "snoop answer with no snoop outstanding";
  entry[k].target[h] := false;

  if (entry[k].owner_data = SLOT_HELD | entry[k].owner_data = DROPPED) & entry[k].owner = h then
    if ANSWER_BY_FILTER = 1 then
      assert with_data "owner's snoop answer without data";
    end;
    if entry[k].owner_data = SLOT_HELD then
      if with_data then
        entry[k].owner_data := ARRIVED;
        entry[k].owner_current := current;
      else
        entry[k].owner_data := NO_OWNER_DATA;
        undefine entry[k].owner;
        free_slot(h);
      end;
    end;
  else
    if ANSWER_BY_FILTER = 1 then
      assert !with_data "holder's snoop answer with data";
    end;
  end;
end;

-- host side

procedure host_answers(h: Host; l: Line; snoop: Message);
var with_data: boolean; current: boolean; writeback: boolean;
begin
  -- the WB's copy answers once, because the answer gives up ownership
  writeback := !isundefined(host[h].writeback_current[l]);
  if host[h].cache[l] = OWNED then
    with_data := true;
    current := host[h].cache_current[l];
  elsif writeback & ANSWER_BY_FILTER = 1 then
    with_data := true;
    current := host[h].writeback_current[l];
    if WB_ANSWERS_ONCE = 1 then undefine host[h].writeback_current[l]; end;
  else
    with_data := false;
    current := false;
  end;

  if snoop = SNP_INV then
    host[h].cache[l] := INVALID;
    undefine host[h].cache_current[l];
  elsif host[h].cache[l] = OWNED then
    host[h].cache[l] := SHARED;
  end;

  take_answer(h, l, with_data, current);
end;

procedure host_receives(h: Host; p: LaneCount);
var m: LaneItem; l: Line;
begin
  m := host[h].lane[p];
  for i := 0 to LANE_DEPTH - 1 do
    if i >= p & i + 1 < host[h].lane_count then
      host[h].lane[i] := host[h].lane[i + 1];
    end;
  end;
  host[h].lane_count := host[h].lane_count - 1;
  undefine host[h].lane[host[h].lane_count];
  l := m.line;

  if m.message = DATA then
    assert host[h].outstanding[l]
         & (host[h].opcode[l] = RDS | host[h].opcode[l] = RDO | host[h].opcode[l] = RD)
         "DATA with no read outstanding";
    if host[h].opcode[l] = RDS then
      host[h].cache[l] := SHARED;
      host[h].cache_current[l] := m.current;
    elsif host[h].opcode[l] = RDO then
      host[h].cache[l] := OWNED;
      host[h].cache_current[l] := m.current;
    end;
    host[h].outstanding[l] := false;
    undefine host[h].opcode[l];
  elsif m.message = CMP then
    assert host[h].outstanding[l]
         & (host[h].opcode[l] = WR | host[h].opcode[l] = WB | host[h].opcode[l] = EVC)
         "CMP with no write or eviction outstanding";
    host[h].outstanding[l] := false;
    undefine host[h].opcode[l];
    undefine host[h].writeback_current[l];
  else
    host_answers(h, l, m.message);
  end;
end;

procedure send(h: Host; o: Opcode; l: Line; current: boolean);
var n: QueueCount;
begin
  assert !host[h].outstanding[l] "second request of one line outstanding";
  host[h].outstanding[l] := true;
  host[h].opcode[l] := o;
  n := host[h].queue_count;
  assert n < QUEUE_DEPTH "host queue overflow";
  host[h].queue[n].opcode := o;
  host[h].queue[n].line := l;
  if o = WB then
    host[h].queue[n].current := current;
  else
    undefine host[h].queue[n].current;
  end;
  host[h].queue_count := n + 1;
end;

procedure to_lane(h: Host; m: Message; l: Line; current: boolean);
var n: LaneCount;
begin
  n := host[h].lane_count;
  assert n < LANE_DEPTH "response lane overflow";
  host[h].lane[n].message := m;
  host[h].lane[n].line := l;
  if m = DATA then
    host[h].lane[n].current := current;
  else
    undefine host[h].lane[n].current;
  end;
  host[h].lane_count := n + 1;
end;

-- a host goes fatal: its answers count as given, its cache is lost, and
-- its queued requests still commit

procedure host_fails(h: Host);
begin
  for l: Line do
    if POISON_RECEIVED_ONLY = 1 then
      if host[h].cache[l] = OWNED | !isundefined(host[h].writeback_current[l]) then
        lost[l] := true;
      end;
    elsif filter_owner(l, h) then
      lost[l] := true;
    end;
  end;
  for k: EntryIndex do
    if k < entry_count then
      entry[k].target[h] := false;
      if !isundefined(entry[k].owner) then
        if entry[k].owner = h then
          if entry[k].owner_data = WAIT_SLOT | entry[k].owner_data = SLOT_HELD then
            if POISON_RECEIVED_ONLY = 0 then lost[entry[k].line] := true; end;
            if entry[k].owner_data = SLOT_HELD then
              host[h].owner_slots := host[h].owner_slots + 1;
            end;
            entry[k].owner_data := fatal_owner_data(h);
          elsif entry[k].owner_data = DROPPED then
            entry[k].owner_data := NO_OWNER_DATA;
            undefine entry[k].owner;
          end;
        end;
      end;
    end;
  end;

  host[h].fatal := true;
  host[h].budget := 0;
  host[h].lane_count := 0;
  undefine host[h].lane;
  for l: Line do
    host[h].cache[l] := INVALID;
    undefine host[h].cache_current[l];
    host[h].outstanding[l] := false;
    undefine host[h].opcode[l];
    undefine host[h].writeback_current[l];
  end;
  fatal_seen := true;
end;

-- with the ordered lane a host takes each message as it reaches the head
-- of its lane. This loses no order that matters: the host can make any of
-- its own moves before the pool sends the message instead, and the pool's
-- sends and staging, which place the messages, stay free
procedure take_messages();
begin
  if ORDERED_LANE = 1 then
    for h: Host do
      while host[h].lane_count > 0 do
        host_receives(h, 0);
      end;
    end;
  end;
end;

-- response to its (channel, host) staging FIFO, or dropped for a fatal
-- host, and the entry is free
procedure stage(k: EntryIndex);
var h: Host;
begin
  h := entry[k].host;
  if !host[h].fatal then
    if entry[k].opcode = RDS | entry[k].opcode = RDO | entry[k].opcode = RD then
      to_lane(h, DATA, entry[k].line, entry[k].current);
    else
      to_lane(h, CMP, entry[k].line, false);
    end;
  end;
  free_entry(k);
end;

-- memory commands and completion

procedure write_owner_line(k: EntryIndex);
var l: Line;
begin
  l := entry[k].line;
  if entry[k].owner_data = ARRIVED | entry[k].owner_data = FROM_WRITEBACK then
    assert entry[k].owner_current "owner's line older than the latest write";
    memory_current[l] := true;
    if entry[k].owner_data = ARRIVED then free_slot(entry[k].owner); end;
  else
    assert lost[l] "line poisoned that no fatal host owned";
    if POISON_ANY_WRITEBACK = 1 | entry[k].walked then
      assert !writeback_queued(entry[k].owner, l) "line poisoned while its owner's writeback is queued";
    end;
    stale(l);
    memory_current[l] := true;
  end;
  entry[k].owner_data := NO_OWNER_DATA;
  undefine entry[k].owner;
  undefine entry[k].owner_current;
end;

procedure issue_command(k: EntryIndex);
var l: Line;
begin
  l := entry[k].line;
  if entry[k].opcode = WR then
    stale(l);
    memory_current[l] := true;
  elsif entry[k].opcode = WB then
    assert entry[k].current "writeback older than the latest write";
    memory_current[l] := true;
    undefine entry[k].current;
  else
    assert memory_current[l] "read does not return the latest write";
    entry[k].current := true;
  end;
  entry[k].command := false;
end;

function ready(k: EntryIndex): boolean;
begin
  return answered(k) & woken(k);
end;

-- once answered and woken, an entry's line is held by the entry alone, so
-- its memory commands give the same data in any later step, and they are
-- made at once, in one pass in commit order. A WR that keeps the owner's
-- line writes its own data first
procedure settle();
var
  k: EntryCount;
  again: boolean;
  older_commands: boolean;
  blocked: array [Line] of boolean;
  freed: boolean;
begin
  take_messages();
  again := true;
  while again do
    again := false;
    older_commands := false;
    for l: Line do blocked[l] := false; end;
    k := 0;
    while k < entry_count do
      freed := false;
      if !entry[k].response & !blocked[entry[k].line] & answered(k) then
        if STRICT_ISSUE = 0 | !older_commands then
          if WR_DROPS_OWNER_DATA = 0 & entry[k].command then
            if entry[k].opcode = WR then issue_command(k); end;
          end;
          if entry[k].owner_data = ARRIVED | entry[k].owner_data = POISON
             | entry[k].owner_data = FROM_WRITEBACK then
            write_owner_line(k);
          end;
          if entry[k].command & !owner_data_left(k) then issue_command(k); end;
        end;
        if !commands_left(k) then
          if entry[k].eviction then
            free_entry(k);
            freed := true;
          elsif STAGE_AT_ONCE = 1 then
            stage(k);
            freed := true;
            take_messages();
            again := true;
          else
            entry[k].response := true;
          end;
        end;
      end;
      if !freed then
        if commands_left(k) then older_commands := true; end;
        if !(WAKE_AT_STAGING = 0 & entry[k].response) then
          blocked[entry[k].line] := true;
        end;
        k := k + 1;
      end;
    end;
  end;
end;

startstate "reset"
  undefine host;
  for h: Host do
    host[h].fatal := false;
    host[h].walked := false;
    host[h].budget := REQUESTS;
    for l: Line do
      host[h].cache[l] := INVALID;
      host[h].outstanding[l] := false;
    end;
    host[h].queue_count := 0;
    host[h].lane_count := 0;
    host[h].victim_slots := VICTIM_SLOTS;
    host[h].owner_slots := OWNER_SLOTS;
  end;
  empty_set();
  undefine victim;
  victim_count := 0;
  undefine entry;
  entry_count := 0;
  for l: Line do
    memory_current[l] := true;
    lost[l] := false;
  end;
  fatal_seen := false;
end;

-- hosts

ruleset h: Host; o: Opcode; l: Line do
  rule "host sends a request"
    !host[h].fatal & host[h].budget > 0 & !host[h].outstanding[l]
    & ((o = RDS & host[h].cache[l] = INVALID)
       | (o = RDO & host[h].cache[l] != OWNED)
       | (o = RD & HOST_RD = 1 & host[h].cache[l] = INVALID)
       | (o = WR & host[h].cache[l] = INVALID))
  ==>
  begin
    host[h].budget := host[h].budget - 1;
    send(h, o, l, false);
    settle();
  end;
end;

ruleset h: Host; l: Line do
  rule "host writes an owned line back"
    !host[h].fatal & host[h].cache[l] = OWNED & !host[h].outstanding[l]
  ==>
  begin
    host[h].writeback_current[l] := host[h].cache_current[l];
    send(h, WB, l, host[h].cache_current[l]);
    host[h].cache[l] := INVALID;
    undefine host[h].cache_current[l];
    settle();
  end;

  rule "host drops a clean line with EVC"
    !host[h].fatal & host[h].cache[l] = SHARED & !host[h].outstanding[l]
  ==>
  begin
    send(h, EVC, l, false);
    host[h].cache[l] := INVALID;
    undefine host[h].cache_current[l];
    settle();
  end;

  rule "host drops a clean line silently"
    !host[h].fatal & host[h].cache[l] = SHARED
  ==>
  begin
    host[h].cache[l] := INVALID;
    undefine host[h].cache_current[l];
    settle();
  end;

  rule "host stores to an owned line"
    !host[h].fatal & host[h].cache[l] = OWNED & other_current(l, h)
  ==>
  begin
    stale(l);
    host[h].cache_current[l] := true;
    settle();
  end;
end;

-- without the ordered lane the host takes any message of its lane

ruleset h: Host; p: 0..LANE_DEPTH - 1 do
  rule "host takes a message"
    ORDERED_LANE = 0 & !host[h].fatal & p < host[h].lane_count
  ==>
  begin
    host_receives(h, p);
    settle();
  end;
end;

-- a host that holds nothing and has nothing in flight is left out, because
-- its failure then only stops its later requests, which a host that sends
-- nothing more shows already
function host_involved(h: Host): boolean;
begin
  if host[h].queue_count > 0 | host[h].lane_count > 0 then return true; end;
  for l: Line do
    if host[h].cache[l] != INVALID | host[h].outstanding[l] then return true; end;
  end;
  if set_valid then
    if set_state.holder[h] then return true; end;
  end;
  for v: VictimIndex do
    if v < victim_count then
      if victim[v].state.holder[h] then return true; end;
    end;
  end;
  for k: EntryIndex do
    if k < entry_count then
      if entry[k].target[h] then return true; end;
      if !entry[k].eviction then
        if entry[k].host = h then return true; end;
      end;
    end;
  end;
  return false;
end;

ruleset h: Host do
  rule "host goes fatal"
    FATAL = 1 & !fatal_seen & host_involved(h)
  ==>
  begin
    host_fails(h);
    settle();
  end;
end;

-- arbiter: host heads, held while the host has no free victim slot, and
-- the eviction requester

ruleset h: Host do
  rule "commit a host request"
    host[h].queue_count > 0 & host[h].victim_slots > 0
  ==>
  begin
    commit_request(h);
    settle();
  end;
end;

rule "commit an eviction"
  victim_count > 0
==>
begin
  commit_eviction();
  settle();
end;

function walk_has_slot(h: Host): boolean;
begin
  if !set_valid then return true; end;
  return !owner_is(set_state, h) | host[h].victim_slots > 0;
end;

-- the fatal host's walk clears its holder bit, and its owned line becomes a
-- poison victim in one of its own slots

ruleset h: Host do
  rule "walk for a fatal host"
    host[h].fatal & !host[h].walked
    & (FATAL_WALK_AFTER_QUEUE = 1 -> host[h].queue_count = 0)
    & walk_has_slot(h)
  ==>
  begin
    if set_valid then
      if owner_is(set_state, h) then
        push_victim(set_line, set_state, h, true);
        empty_set();
      elsif set_state.holder[h] then
        set_state.holder[h] := false;
        if holder_count(set_state) = 0 then empty_set(); end;
      end;
    end;
    host[h].walked := true;
    settle();
  end;
end;

-- tracker entries

ruleset k: EntryIndex do
  rule "send snoops"
    k < entry_count & !entry[k].sent & woken(k)
    & (entry[k].owner_data = WAIT_SLOT
       -> SLOTS_IN_COMMIT_ORDER = 0 & host[entry[k].owner].owner_slots > 0)
  ==>
  begin
    if entry[k].owner_data = WAIT_SLOT then
      host[entry[k].owner].owner_slots := host[entry[k].owner].owner_slots - 1;
      entry[k].owner_data := SLOT_HELD;
    end;
    for h: Host do
      if entry[k].target[h] then
        to_lane(h, entry[k].snoop, entry[k].line, false);
      end;
    end;
    entry[k].sent := true;
    undefine entry[k].snoop;
    settle();
  end;

  rule "move the response to staging"
    k < entry_count & entry[k].response
  ==>
  begin
    stage(k);
    settle();
  end;
end;

-- every request is answered and nothing is left in flight, so a run can
-- stop here. Every other rule moves the run forward, and a run that cannot
-- finish ends in a state with no enabled rule
rule "idle"
  entry_count = 0 & victim_count = 0
  & forall h: Host do
      host[h].queue_count = 0 & host[h].lane_count = 0
      & (host[h].fatal -> host[h].walked)
      & forall l: Line do !host[h].outstanding[l] endforall
    endforall
==>
begin
end;

-- single owner or clean sharers

invariant "a line owned by one host is cached by another"
  forall l: Line do forall a: Host do forall b: Host do
    (a != b & host[a].cache[l] = OWNED) -> host[b].cache[l] = INVALID
  endforall endforall endforall;

invariant "a cached copy is not the latest write"
  forall l: Line do forall h: Host do
    host[h].cache[l] != INVALID -> host[h].cache_current[l]
  endforall endforall;

invariant "a filter line without holders"
  set_valid -> holder_count(set_state) > 0;

invariant "an owned filter line with other holders"
  (set_valid -> (set_state.owned -> holder_count(set_state) = 1))
  & forall v: VictimIndex do
      v < victim_count -> (victim[v].state.owned -> holder_count(victim[v].state) = 1)
    endforall;

-- situations the pass cases must reach, trivially met where a case cannot
-- reach them

cover "a snoop is about to reach a host whose writeback is in flight"
  exists k: EntryIndex do
    k < entry_count & !entry[k].sent & woken(k)
    & exists h: Host do
        entry[k].target[h] & !isundefined(host[h].writeback_current[entry[k].line])
      endexists
  endexists;

cover "a writeback is queued behind a commit that took the line"
  exists h: Host do exists i: 0..QUEUE_DEPTH - 1 do
    i < host[h].queue_count & host[h].queue[i].opcode = WB
    & !filter_owner(host[h].queue[i].line, h)
  endexists endexists;

cover "an eviction of an owned line waits for its line"
  (LINES = 1 & FATAL = 0)
  | exists k: EntryIndex do
      k < entry_count & entry[k].eviction & !entry[k].sent & !woken(k)
      & (entry[k].owner_data = WAIT_SLOT | entry[k].owner_data = SLOT_HELD)
    endexists;

cover "an entry waits for an owner slot"
  OWNER_SLOTS > 1
  | exists k: EntryIndex do
      k < entry_count & entry[k].owner_data = WAIT_SLOT
      & host[entry[k].owner].owner_slots = 0
    endexists;

cover "an answered entry waits for an older one to issue"
  STRICT_ISSUE = 0
  | exists k: EntryIndex do
      k < entry_count & ready(k) & commands_left(k) & !issue_allowed(k)
    endexists;

cover "a fatal owner's line waits to be poisoned"
  FATAL = 0
  | exists k: EntryIndex do k < entry_count & entry[k].owner_data = POISON endexists;

cover "an entry waits for a fatal owner's queue"
  FATAL_OWNER_WAITS = 0
  | exists k: EntryIndex do k < entry_count & entry[k].owner_data = FATAL_WAIT endexists;
