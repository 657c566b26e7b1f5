-- request, credit and response messages of the pool, captured and replayed

const
  HOSTS: 2;
  CHANNELS: 2;
  LINES: 2;
  REQUESTS: 2;
  READ_SHARE: 1;
  WRITE_SHARE: 1;
  TRACKERS: 2;
  RESERVE: 1;

  -- 1 counts read and write credits against their own share (the design),
  -- 0 counts both against one pool of header slots
  SPLIT_SHARES: 1;

  -- 1 counts requests between capture and enqueue in the credit rule (the
  -- design), 0 leaves them out
  COUNT_INGRESS: 1;

  -- 1 adds one extent release during the live run, replay is then left out
  EXTENT_RELEASE: 0;

  -- 1 counts a request in its epoch at the map read (the design), 0 at the
  -- map check one stage later
  EPOCH_AT_LOOKUP: 1;

  DEPTH: READ_SHARE + WRITE_SHARE;
  LOG_RECORDS: HOSTS * REQUESTS;

type
  Host: scalarset(HOSTS);
  Channel: 0..CHANNELS - 1;
  Line: 0..LINES - 1;
  Index: 0..REQUESTS - 1;
  Sent: 0..REQUESTS;
  Credit: 0..DEPTH;
  Depth: 0..DEPTH;
  Used: 0..TRACKERS;
  LogCount: 0..LOG_RECORDS;

  Opcode: enum { RD, WR };
  Phase: enum { CAPTURE, REPLAY, FINISHED };
  Epoch: 0..1;
  Stage: enum { EMPTY, LOOKUP, CHECK, QUEUED };

  Request: record
    opcode: Opcode;
    line: Line;
  end;

  Value: record
    written: boolean;
    host: Host;
    index: Index;
  end;

  LogRecord: record
    host: Host;
    opcode: Opcode;
    line: Line;
  end;

  Tracker: record
    host: Host;
    index: Index;
    issued: boolean;
    expected: Value;
  end;

  Ingress: record
    stage: Stage;
    mapped: boolean;
    epoch: Epoch;
    counted: boolean;
  end;

  HostState: record
    stream: array [Index] of Request;
    sent: Sent;
    enqueued: Sent;
    held_read: Credit;
    held_write: Credit;
    outstanding: array [Index] of boolean;
    response: array [Index] of boolean;
    captured: array [Index] of Value;
  end;

  HostQueue: record
    count: Depth;
    item: array [0..DEPTH - 1] of Index;
    write_slots: Depth;
  end;

  ChannelState: record
    count: Used;
    entry: array [0..TRACKERS - 1] of Tracker;
    log: array [0..LOG_RECORDS - 1] of LogRecord;
    log_count: LogCount;
    committed: LogCount;
    issued: LogCount;
  end;

var
  phase: Phase;
  host: array [Host] of HostState;
  queue: array [Host] of array [Channel] of HostQueue;
  channel: array [Channel] of ChannelState;
  memory: array [Line] of Value;
  latest_commit: array [Line] of Value;

  ingress: array [Host] of array [Index] of Ingress;

  -- one extent, holding line 0, mapped for every host
  extent_mapped: boolean;
  epoch: Epoch;
  epoch_count: array [Host] of array [Epoch] of 0..REQUESTS;
  release_busy: boolean;
  release_done: boolean;

function channel_of(l: Line): Channel;
begin
  return l % CHANNELS;
end;

function request_of(h: Host; i: Index): Request;
begin
  return host[h].stream[i];
end;

-- credit accounting

function in_ingress(h: Host; o: Opcode): Sent;
var n: Sent;
begin
  n := 0;
  if COUNT_INGRESS = 0 then return 0; end;
  for i: Index do
    if i >= host[h].enqueued & i < host[h].sent then
      if host[h].stream[i].opcode = o then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function queued_reads(h: Host; c: Channel): Depth;
var n: Depth;
begin
  n := 0;
  for s := 0 to DEPTH - 1 do
    if s < queue[h][c].count then
      if host[h].stream[queue[h][c].item[s]].opcode = RD then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function max_read_slots(h: Host): Depth;
var n: Depth;
begin
  n := 0;
  for c: Channel do
    if queued_reads(h, c) > n then n := queued_reads(h, c); end;
  end;
  return n;
end;

function max_write_slots(h: Host): Depth;
var n: Depth;
begin
  n := 0;
  for c: Channel do
    if queue[h][c].write_slots > n then n := queue[h][c].write_slots; end;
  end;
  return n;
end;

function max_all_slots(h: Host): Depth;
var n: Depth;
begin
  n := 0;
  for c: Channel do
    if queued_reads(h, c) + queue[h][c].write_slots > n then
      n := queued_reads(h, c) + queue[h][c].write_slots;
    end;
  end;
  return n;
end;

function read_credit_ok(h: Host): boolean;
begin
  if host[h].held_read >= READ_SHARE then return false; end;
  if SPLIT_SHARES = 1 then
    return host[h].held_read + in_ingress(h, RD) + max_read_slots(h) < READ_SHARE;
  end;
  return host[h].held_read + host[h].held_write + in_ingress(h, RD) + in_ingress(h, WR)
         + max_all_slots(h) < DEPTH;
end;

function write_credit_ok(h: Host): boolean;
begin
  if host[h].held_write >= WRITE_SHARE then return false; end;
  if SPLIT_SHARES = 1 then
    return host[h].held_write + in_ingress(h, WR) + max_write_slots(h) < WRITE_SHARE;
  end;
  return host[h].held_read + host[h].held_write + in_ingress(h, RD) + in_ingress(h, WR)
         + max_all_slots(h) < DEPTH;
end;

-- tracker reserve and shared entries

function used_by(h: Host; c: Channel): Used;
var n: Used;
begin
  n := 0;
  for k := 0 to TRACKERS - 1 do
    if k < channel[c].count then
      if channel[c].entry[k].host = h then n := n + 1; end;
    end;
  end;
  return n;
end;

function entry_ok(h: Host; c: Channel): boolean;
var shared_used: 0..TRACKERS;
begin
  if channel[c].count >= TRACKERS then return false; end;
  if used_by(h, c) < RESERVE then return true; end;
  shared_used := 0;
  for g: Host do
    if used_by(g, c) > RESERVE then shared_used := shared_used + used_by(g, c) - RESERVE; end;
  end;
  return shared_used < TRACKERS - HOSTS * RESERVE;
end;

-- ingress and extent

procedure clear_ingress(h: Host; i: Index);
begin
  ingress[h][i].stage := EMPTY;
  undefine ingress[h][i].mapped;
  undefine ingress[h][i].epoch;
  undefine ingress[h][i].counted;
end;

procedure epoch_done(h: Host; e: Epoch);
begin
  assert epoch_count[h][e] > 0 "epoch counter underflow";
  epoch_count[h][e] := epoch_count[h][e] - 1;
end;

procedure clear_queue(h: Host; c: Channel);
begin
  queue[h][c].count := 0;
  queue[h][c].write_slots := 0;
  undefine queue[h][c].item;
end;

procedure clear_log_cursor(c: Channel);
begin
  channel[c].committed := 0;
  channel[c].issued := 0;
end;

procedure reset_memory();
begin
  for l: Line do
    memory[l].written := false;
    undefine memory[l].host;
    undefine memory[l].index;
    latest_commit[l] := memory[l];
  end;
end;

procedure start_hosts();
begin
  for h: Host do
    host[h].sent := 0;
    host[h].enqueued := 0;
    host[h].held_read := 0;
    host[h].held_write := 0;
    for i: Index do
      host[h].outstanding[i] := false;
      host[h].response[i] := false;
      clear_ingress(h, i);
    end;
  end;
end;

startstate "reset"
  phase := CAPTURE;
  undefine host;
  undefine queue;
  undefine channel;
  undefine ingress;
  start_hosts();
  for h: Host do
    undefine host[h].stream;
    undefine host[h].captured;
    for c: Channel do clear_queue(h, c); end;
    for e: Epoch do epoch_count[h][e] := 0; end;
  end;
  for c: Channel do
    channel[c].count := 0;
    channel[c].log_count := 0;
    clear_log_cursor(c);
  end;
  reset_memory();
  extent_mapped := true;
  epoch := 0;
  release_busy := false;
  release_done := false;
end;

-- credits, one pulse of a type at a time

ruleset h: Host do
  rule "read credit"
    phase != FINISHED & read_credit_ok(h)
  ==>
  begin
    host[h].held_read := host[h].held_read + 1;
  end;

  rule "write credit"
    phase != FINISHED & write_credit_ok(h)
  ==>
  begin
    host[h].held_write := host[h].held_write + 1;
  end;
end;

-- host sends its next request, any request in the live run and its own
-- stream again in replay

procedure send(h: Host; r: Request);
var i: Index;
begin
  i := host[h].sent;
  if r.opcode = RD then
    assert host[h].held_read > 0 "read request without a read credit";
    host[h].held_read := host[h].held_read - 1;
  else
    assert host[h].held_write > 0 "write request without a write credit";
    host[h].held_write := host[h].held_write - 1;
  end;
  assert !host[h].outstanding[i] "tag busy";
  host[h].stream[i] := r;
  host[h].outstanding[i] := true;
  host[h].sent := host[h].sent + 1;
  ingress[h][i].stage := LOOKUP;
end;

ruleset h: Host; o: Opcode; l: Line do
  rule "host sends"
    phase = CAPTURE & host[h].sent < REQUESTS
    & (o = RD -> host[h].held_read > 0) & (o = WR -> host[h].held_write > 0)
  ==>
  var r: Request;
  begin
    r.opcode := o;
    r.line := l;
    send(h, r);
  end;
end;

ruleset h: Host do
  rule "host resends"
    phase = REPLAY & host[h].sent < REQUESTS
    & (host[h].stream[host[h].sent].opcode = RD -> host[h].held_read > 0)
    & (host[h].stream[host[h].sent].opcode = WR -> host[h].held_write > 0)
  ==>
  begin
    send(h, request_of(h, host[h].sent));
  end;
end;

-- ingress: map lookup, map check, enqueue in arrival order

ruleset h: Host; i: Index do
  rule "map lookup"
    ingress[h][i].stage = LOOKUP & i = host[h].enqueued
  ==>
  begin
    ingress[h][i].stage := CHECK;
    if EXTENT_RELEASE = 1 & host[h].stream[i].line = 0 then
      ingress[h][i].mapped := extent_mapped;
      ingress[h][i].epoch := epoch;
      ingress[h][i].counted := EPOCH_AT_LOOKUP = 1;
      if EPOCH_AT_LOOKUP = 1 then
        epoch_count[h][epoch] := epoch_count[h][epoch] + 1;
      end;
    else
      ingress[h][i].mapped := true;
      undefine ingress[h][i].epoch;
      ingress[h][i].counted := false;
    end;
  end;

  rule "map check and enqueue"
    ingress[h][i].stage = CHECK
  ==>
  var c: Channel; r: Request;
  begin
    r := request_of(h, i);
    c := channel_of(r.line);
    if EXTENT_RELEASE = 1 & r.line = 0 & EPOCH_AT_LOOKUP = 0 & ingress[h][i].mapped then
      epoch_count[h][ingress[h][i].epoch] := epoch_count[h][ingress[h][i].epoch] + 1;
      ingress[h][i].counted := true;
    end;
    if !ingress[h][i].mapped then
      if ingress[h][i].counted then epoch_done(h, ingress[h][i].epoch); end;
      host[h].response[i] := true;
    else
      assert queue[h][c].count < DEPTH "header queue overflow";
      queue[h][c].item[queue[h][c].count] := i;
      queue[h][c].count := queue[h][c].count + 1;
      if r.opcode = WR then
        assert queue[h][c].write_slots < (SPLIT_SHARES = 1 ? WRITE_SHARE : DEPTH) "write data slots overflow";
        queue[h][c].write_slots := queue[h][c].write_slots + 1;
      else
        assert queued_reads(h, c) <= (SPLIT_SHARES = 1 ? READ_SHARE : DEPTH) "read share overflow";
      end;
    end;
    host[h].enqueued := host[h].enqueued + 1;
    -- a counted request keeps its epoch until it completes at memory
    if ingress[h][i].mapped & ingress[h][i].counted then
      ingress[h][i].stage := QUEUED;
      undefine ingress[h][i].mapped;
    else
      clear_ingress(h, i);
    end;
  end;
end;

-- arbiter commit of any eligible host, in replay only the logged one

function head_matches(h: Host; c: Channel): boolean;
var r: Request;
begin
  r := request_of(h, queue[h][c].item[0]);
  return channel[c].log[channel[c].committed].host = h
       & channel[c].log[channel[c].committed].opcode = r.opcode
       & channel[c].log[channel[c].committed].line = r.line;
end;

ruleset c: Channel; h: Host do
  rule "commit"
    phase != FINISHED & queue[h][c].count > 0 & entry_ok(h, c)
    & (phase = REPLAY -> channel[c].committed < channel[c].log_count)
    & (phase = REPLAY -> channel[c].log[channel[c].committed].host = h)
  ==>
  var i: Index; r: Request; n: Used;
  begin
    i := queue[h][c].item[0];
    r := request_of(h, i);

    if phase = REPLAY then
      assert head_matches(h, c) "replay divergence";
      channel[c].committed := channel[c].committed + 1;
    else
      assert channel[c].log_count < LOG_RECORDS "log overflow";
      channel[c].log[channel[c].log_count].host := h;
      channel[c].log[channel[c].log_count].opcode := r.opcode;
      channel[c].log[channel[c].log_count].line := r.line;
      channel[c].log_count := channel[c].log_count + 1;
    end;

    for s := 0 to DEPTH - 2 do
      if s + 1 < queue[h][c].count then
        queue[h][c].item[s] := queue[h][c].item[s + 1];
      end;
    end;
    queue[h][c].count := queue[h][c].count - 1;
    undefine queue[h][c].item[queue[h][c].count];

    n := channel[c].count;
    channel[c].entry[n].host := h;
    channel[c].entry[n].index := i;
    channel[c].entry[n].issued := false;
    if r.opcode = RD then
      channel[c].entry[n].expected := latest_commit[r.line];
    else
      undefine channel[c].entry[n].expected;
      latest_commit[r.line].written := true;
      latest_commit[r.line].host := h;
      latest_commit[r.line].index := i;
    end;
    channel[c].count := n + 1;
  end;
end;

-- issue in commit order, behind every earlier command to the same line

function line_of(c: Channel; k: 0..TRACKERS - 1): Line;
begin
  return host[channel[c].entry[k].host].stream[channel[c].entry[k].index].line;
end;

ruleset c: Channel; k: 0..TRACKERS - 1 do
  rule "issue"
    k < channel[c].count & !channel[c].entry[k].issued
    & forall j: 0..TRACKERS - 1 do
        j < k -> (channel[c].entry[j].issued & line_of(c, j) != line_of(c, k))
      endforall
  ==>
  var h: Host; i: Index; r: Request;
  begin
    h := channel[c].entry[k].host;
    i := channel[c].entry[k].index;
    r := request_of(h, i);
    assert channel[c].issued < channel[c].log_count "issue beyond the log";
    assert channel[c].log[channel[c].issued].host = h
         & channel[c].log[channel[c].issued].opcode = r.opcode
         & channel[c].log[channel[c].issued].line = r.line
         "channel command sequence differs from the log";
    channel[c].issued := channel[c].issued + 1;
    if EXTENT_RELEASE = 1 & r.line = 0 then
      assert !(release_done & ingress[h][i].epoch != epoch) "access under a released extent";
    end;
    if r.opcode = WR then
      queue[h][channel_of(r.line)].write_slots := queue[h][channel_of(r.line)].write_slots - 1;
    end;
    channel[c].entry[k].issued := true;
  end;
end;

-- memory completes issued commands in any order

ruleset c: Channel; k: 0..TRACKERS - 1 do
  rule "memory completes"
    k < channel[c].count & channel[c].entry[k].issued
  ==>
  var h: Host; i: Index; r: Request;
  begin
    h := channel[c].entry[k].host;
    i := channel[c].entry[k].index;
    r := request_of(h, i);
    if r.opcode = RD then
      assert memory[r.line] = channel[c].entry[k].expected "read does not return the latest committed write";
      if phase = CAPTURE then
        host[h].captured[i] := memory[r.line];
      else
        assert host[h].captured[i] = memory[r.line] "replayed read returns other data";
      end;
    else
      memory[r.line].written := true;
      memory[r.line].host := h;
      memory[r.line].index := i;
    end;
    if EXTENT_RELEASE = 1 & r.line = 0 then
      epoch_done(h, ingress[h][i].epoch);
      clear_ingress(h, i);
    end;
    assert !host[h].response[i] "second response for one tag";
    host[h].response[i] := true;

    for j := 0 to TRACKERS - 2 do
      if j >= k & j + 1 < channel[c].count then
        channel[c].entry[j] := channel[c].entry[j + 1];
      end;
    end;
    channel[c].count := channel[c].count - 1;
    undefine channel[c].entry[channel[c].count];
  end;
end;

-- responses reach the host in any order

ruleset h: Host; i: Index do
  rule "host takes response"
    host[h].response[i]
  ==>
  begin
    assert host[h].outstanding[i] "response for a tag that is not outstanding";
    host[h].response[i] := false;
    host[h].outstanding[i] := false;
  end;
end;

-- extent release, once, during the live run

rule "release command"
  EXTENT_RELEASE = 1 & phase = CAPTURE & extent_mapped
==>
begin
  extent_mapped := false;
  epoch := 1 - epoch;
  release_busy := true;
end;

rule "release drained"
  release_busy & forall h: Host do epoch_count[h][1 - epoch] = 0 endforall
==>
begin
  release_busy := false;
  release_done := true;
end;

-- end of the live run: the pool goes idle and the same streams are replayed

function pool_idle(): boolean;
begin
  return forall h: Host do
           host[h].sent = REQUESTS & host[h].enqueued = REQUESTS
           & (forall i: Index do !host[h].outstanding[i] & !host[h].response[i] endforall)
         endforall
       & forall c: Channel do channel[c].count = 0 endforall;
end;

rule "capture done"
  phase = CAPTURE & pool_idle() & EXTENT_RELEASE = 0
==>
begin
  phase := REPLAY;
  start_hosts();
  for c: Channel do clear_log_cursor(c); end;
  reset_memory();
end;

rule "run done"
  ((phase = CAPTURE & EXTENT_RELEASE = 1 & !release_busy) | phase = REPLAY) & pool_idle()
==>
begin
  for c: Channel do
    assert channel[c].committed = channel[c].log_count | phase = CAPTURE "replay left log records unused";
  end;
  phase := FINISHED;
  start_hosts();
  for h: Host do
    undefine host[h].stream;
    undefine host[h].captured;
  end;
  for c: Channel do
    channel[c].log_count := 0;
    clear_log_cursor(c);
    undefine channel[c].log;
  end;
  reset_memory();
  extent_mapped := true;
  epoch := 0;
  release_done := false;
end;

-- every other rule moves a run forward and credits are bounded by the
-- shares, so this self-loop is the only cycle in the state graph. A run that
-- cannot finish then ends in a state with no enabled rule, which the
-- verifier reports as a deadlock.
rule "finished"
  phase = FINISHED
==>
begin
end;
