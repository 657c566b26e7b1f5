Protocol models
---------------

The ordering and replay rules of the pool were checked in two Murphi models
before the hazard unit and the replay sequencer were built. The message model
(``model/edg_messages.m``) covers hosts, credits, channel queues, commit,
same-line chaining, memory, responses, capture and replay. The hazard model
(``model/edg_hazard.m``) steps one channel's hazard unit cycle by cycle. Both
are checked with Rumur, whose verifier is C compiled with ``-O2 -mcx16``.
``make model`` runs ``model/run_models.sh``, which builds every model case,
limits each verifier run to five minutes and prints a result line for each
model, followed by one line per case. It fails on any error, time-out or
missing tool, and on a fix-off case that does not report its expected
counterexample. It is not part of CI.
``MODEL_ONLY`` (a regular expression over case names) selects cases, and
``MODEL_BUILD_DIR`` names the folder for the generated verifiers and logs.

Fields that a state does not use (free CAM entries, empty queue and log
slots, the streams and logs of a finished run) are set to undefined, so that
states that differ only in dead fields are not counted twice. Hosts in the
message model, and tracker entries and lines in the hazard model, are
scalarsets, and the verifier applies symmetry reduction to them.

Findings
~~~~~~~~

With every fix in place, neither model finds an error. Removing a fix gives
the following results. Each counterexample is written out as a directed test
in `Counterexamples as directed tests`_.

* Without the H2 match priority (design review finding DR1), three grants
  of one line in consecutive cycles link the first entry twice, and the
  second entry is never woken. Nothing needs to be in flight beforehand.
* Without the H2 re-qualification (DR2), a completion of the predecessor in
  the H2 cycle of a same-line request leaves that request waiting forever.
  The H1 mask of completing entries does not cover this case.
* Without the H1 mask and the re-qualification, a completion in the H1
  cycle does the same. The mask alone covers the H1 cycle. The
  re-qualification alone covers both cycles, because a predecessor that
  completed in the H1 cycle has left the CAM by the H2 cycle.
* With one pool of header slots for both credit types instead of a read
  share and a write share, replay deadlocks with two requests per host.
* Without counting requests between capture and enqueue in the credit rule
  (DR3), two requests of one kind sent back to back to one channel overflow
  the host's share of that channel.
* With the epoch counted at the map check instead of the map read (DR5), a
  request that read the map just before a release reaches memory after the
  release has completed.

Hazard model
~~~~~~~~~~~~

The model holds one channel's CAM, the H1 and H2 registers and the issue
queues. A CAM entry holds valid, line, youngest flag, successor link and a
phase (waiting, ready or issued). One rule firing is one clock cycle. The
inputs of a cycle are chosen freely: at most one grant, of any free entry and
any line, up to two completions of any issued entries, and the tracker's
issue ready. The cycle then proceeds as follows.

#. The issue queue presents its head. In live mode the queue of woken
   entries goes ahead of the queue of new entries. In strict mode one queue
   holds every entry in commit order and a waiting head blocks it.
#. H1 compares the grant line with every valid youngest CAM entry and with
   the request in H2. The H2 match takes priority, the entry that H2 links
   in this cycle is masked, and entries completing in this cycle are masked.
#. H2 re-qualifies its registered match. If the matched entry has left the
   CAM or completes in this cycle, the new entry is ready, otherwise it
   waits and the matched entry records it as successor and loses its
   youngest flag. The new entry is written as youngest.
#. Each completion clears its CAM entry and places its successor in a
   woken register. A woken entry becomes ready and joins the woken queue in
   the next cycle.
#. H1 moves to H2 with its match, and the grant input becomes H1.

An entry that is written or woken in a cycle can issue from the next cycle.
An entry can be granted again from the second cycle after its completion,
which is the earliest the tracker can free it and the arbiter register a new
grant of it.

.. list-table:: Hazard model options
   :header-rows: 1

   * - Constant
     - Default
     - Meaning
   * - ``ENTRIES``
     - 4
     - tracker entries (the formal build)
   * - ``LINES``
     - 2
     - channel lines
   * - ``STRICT_ORDER``
     - 0
     - 1 issues in commit order (capture and replay)
   * - ``H2_PRIORITY``
     - 1
     - 0 removes the H2 match priority and the mask of the entry H2 links
       (DR1 fix). A CAM match then wins.
   * - ``H1_MASK_COMPLETING``
     - 1
     - 0 removes the H1 mask of completing entries (first part of the DR2 fix)
   * - ``H2_REQUALIFY``
     - 1
     - 0 removes the H2 re-qualification (second part of the DR2 fix)
   * - ``H2_CYCLE_COMPLETION``
     - 1
     - 0 keeps memory from completing an entry in the cycle H2 links to it,
       so that only the H1-cycle case of DR2 remains

The properties are checked in every reachable state.

.. list-table:: Hazard model properties
   :header-rows: 1

   * - Property
     - Kind
   * - no two entries of one line are issued and not completed at once
     - assertion at issue
   * - each line issues in grant order
     - assertion at issue, against a per-line record of grant order
   * - a wake-up finds its successor waiting, and no entry is linked twice
     - assertions
   * - one youngest entry per line, youngest exactly when there is no
       successor, a successor is a waiting entry of the same line, and every
       waiting entry has exactly one predecessor
     - invariants
   * - from every reachable state a state with an empty CAM and pipeline can
       be reached (no lost wake-up, no deadlock)
     - liveness, with stuttering deadlock detection

The model leaves out ``hazard_arbiter_ready_o``, so grants may arrive in
every cycle. This admits more behaviour than the design. It also leaves out
the opcode and the split of completions into an R port and a B port (any two
issued entries may complete in one cycle), a change of ``strict_order_i``
while entries are queued, and reset.

Message model
~~~~~~~~~~~~~

The model has two hosts, two channels and two lines, one per channel
(channel = line mod 2). Each host sends two requests, each a read (RD) or a
write (WR) of any line, and each request has its own tag. The read share
and the write share are one slot each, and each channel has two tracker
entries with a reserve of one per host. Rules interleave freely, one
message or step per firing. A second replay case has three lines, two of
them on channel 0, so that commands of different lines share a channel, and
a third has three tracker entries per channel, one of them shared.

* Credits are returned under the credit rule of the host port protocol, one
  pulse at a time. Requests between capture and enqueue count as in ingress.
  A write holds its data slot from enqueue until it is issued to memory.
* Ingress does the map lookup, then the map check, and enqueues into the
  host's channel queue in arrival order, or answers ERR for an unmapped
  line.
* A channel commits any queue head that has a tracker entry (reserve, or a
  shared entry below the cap). The commit records the latest committed write
  of the line as the value a read must return.
* A channel issues in commit order, and a command issues only when every
  earlier command of its line has completed. Memory completes issued
  commands in any order. A read returns the last completed write, and a
  completion puts the response to the host. Responses reach the host in any
  order.
* The first run captures: hosts pick their requests freely and each
  commit is appended to its channel's log. When the pool is idle, memory is
  restored and the hosts replay the same streams from fresh credits, with
  any timing. In replay a channel commits only the host named by its next
  log record.
* With ``EXTENT_RELEASE`` set, line 0 is in one extent, mapped for both
  hosts, which may be released once during the first run. A request to line
  0 takes the current epoch at the map read and counts in it. The counter is
  lowered when the request completes at memory, or at once if the check
  drops it. The release clears the map and flips the epoch in one step, and
  completes when the old epoch's counters are zero. Replay is not run in
  this case.

.. list-table:: Message model options
   :header-rows: 1

   * - Constant
     - Default
     - Meaning
   * - ``HOSTS``, ``CHANNELS``, ``LINES``, ``REQUESTS``
     - 2, 2, 2, 2
     - size (requests per host)
   * - ``READ_SHARE``, ``WRITE_SHARE``
     - 1, 1
     - read header slots and write-data slots per host and channel, with
       allowances equal to the shares
   * - ``TRACKERS``, ``RESERVE``
     - 2, 1
     - tracker entries per channel and reserve per host
   * - ``SPLIT_SHARES``
     - 1
     - 0 counts both credit types against one pool of ``READ_SHARE +
       WRITE_SHARE`` slots
   * - ``COUNT_INGRESS``
     - 1
     - 0 leaves requests between capture and enqueue out of the credit rule
   * - ``EXTENT_RELEASE``
     - 0
     - 1 adds the extent release and leaves replay out
   * - ``EPOCH_AT_LOOKUP``
     - 1
     - 0 counts a request in its epoch at the map check instead of the map
       read

.. list-table:: Message model properties
   :header-rows: 1

   * - Property
     - Check
   * - a request is sent only with a credit of its kind, and its tag is free
     - assertions at send
   * - no header queue, read share or write-data slot overflows
     - assertions at enqueue
   * - every read returns the latest write committed before it on its line
     - assertion at completion
   * - a replayed read returns the same data as in the captured run
     - assertion at completion
   * - each channel's command sequence at memory equals its log, in both
       runs
     - assertion at issue
   * - in replay the logged host's queue head matches the record (no
       divergence), and replay uses the whole log
     - assertions
   * - a response arrives only for an outstanding tag, and only once
     - assertions
   * - no access of a request that read the map before the release is made
       after the release completes
     - assertion at issue
   * - every run finishes
     - deadlock detection (a state with no enabled rule)

A liveness property is not needed in this model. Every rule but the final
self-loop moves a run forward, and the credits held are bounded by the
shares, so the state graph has no other cycle and a run that cannot finish
ends in a state with no enabled rule.

The model leaves out response credits and staging (the host always accepts
responses), tag reuse, fatal hosts, QoS buckets and weights (any eligible
head may commit), masked writes and poison, memory errors, the trace ring
and the log requester, the replay timeout and fallback, the extent add, the
map-write stall, and credit pulses in flight (a returned credit reaches the
host at once). The epoch counters count only requests to the released
extent, although the design counts every request of the host, which only
delays a release. With three requests per host the replay case ran past
five minutes (24.8 million states at the limit, not finished), so the model
is cut to two requests per host.

The replay argument of the model rests on FIFO channel queues per host,
monotone admission through the read and write shares, and the same
allowances in capture and replay. The capture and replay units as built keep
all three, so the models were not run again for them. The model does not
contain the capture rule's in-flight test, the rule that a host is not
granted in two consecutive cycles under it, the start drain, or a channel's
return to live mode at the end of its own log. The first three delay a grant
until a command completes at memory or until the next cycle, and the last
allows grants on a channel that no longer waits for a record, but the model
does not check them.

Results
~~~~~~~

The figures below are from one run of ``model/run_models.sh`` (``make model``)
on eight threads, which took about eight minutes. The time is the verifier's
own and varies with the load of the machine. The three-line replay case took
between 50 and 154 seconds in the runs made. Compiling the generated C takes
most of the rest.

.. list-table:: Model runs
   :header-rows: 1

   * - Case
     - Options
     - Result
     - States
     - Time (s)
   * - ``hazard_live_4x2``
     - design
     - no error
     - 349
     - 1
   * - ``hazard_strict_4x2``
     - ``STRICT_ORDER=1``
     - no error
     - 200
     - 0
   * - ``hazard_live_6x3``
     - ``ENTRIES=6 LINES=3``
     - no error
     - 5,695
     - 8
   * - ``hazard_strict_6x3``
     - ``ENTRIES=6 LINES=3 STRICT_ORDER=1``
     - no error
     - 4,671
     - 7
   * - ``hazard_no_h1_mask``
     - ``H1_MASK_COMPLETING=0``
     - no error
     - 364
     - 0
   * - ``hazard_no_h2_priority``
     - ``H2_PRIORITY=0``
     - entry linked twice (HZ-1)
     - 77
     - 0
   * - ``hazard_no_requalify``
     - ``H2_REQUALIFY=0``
     - waiting entry without a predecessor (HZ-2)
     - 62
     - 0
   * - ``hazard_no_dr2_fix``
     - ``H1_MASK_COMPLETING=0 H2_REQUALIFY=0``
     - waiting entry without a predecessor (HZ-2)
     - 65
     - 0
   * - ``hazard_no_dr2_fix_h1_cycle``
     - ``H1_MASK_COMPLETING=0 H2_REQUALIFY=0 H2_CYCLE_COMPLETION=0``
     - waiting entry without a predecessor (HZ-3)
     - 157
     - 0
   * - ``hazard_mask_only_h1_cycle``
     - ``H2_REQUALIFY=0 H2_CYCLE_COMPLETION=0``
     - no error
     - 301
     - 0
   * - ``messages_replay``
     - design
     - no error
     - 2,690,787
     - 25
   * - ``messages_replay_3_lines``
     - ``LINES=3``
     - no error
     - 14,757,191
     - 121
   * - ``messages_replay_shared_entry``
     - ``TRACKERS=3``
     - no error
     - 2,805,219
     - 10
   * - ``messages_release``
     - ``EXTENT_RELEASE=1``
     - no error
     - 3,961,152
     - 13
   * - ``messages_shared_slots``
     - ``SPLIT_SHARES=0``
     - replay deadlock (MS-1)
     - 1,801,556
     - 43
   * - ``messages_ingress_uncounted``
     - ``COUNT_INGRESS=0``
     - read share overflow (MS-2)
     - 3,560
     - 0
   * - ``messages_epoch_at_check``
     - ``EXTENT_RELEASE=1 EPOCH_AT_LOOKUP=0``
     - access under a released extent (MS-3)
     - 2,336
     - 0

Cases that must find a counterexample run on one thread, so the verifier
finds a shortest trace and prints the same one every time. The directed
tests below are those traces, with the entries renamed.

Decisions taken in the models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following rules are not stated elsewhere in this specification and were
fixed to write the models. The RTL must follow them or the models must be
changed with it.

* The entry that H2 links in a cycle is the registered match of the H2
  request. It is masked in H1 whether or not the re-qualification then
  makes the H2 request ready.
* "Has completed" in the H2 re-qualification means the matched CAM entry is
  no longer valid. This is sound only because an entry cannot be granted
  again before the second cycle after its completion. If the tracker could
  free and re-grant an entry sooner, the CAM entry would need a generation
  bit.
* An entry written by H2 or woken by a completion is issued in a later
  cycle, never in the same cycle. A command is therefore presented strictly
  after the completion cycle of the command it waited for.
* In live mode the woken queue and the new queue are each first in, first
  out, and the woken queue has priority. The design adds one rule that the
  model leaves out: after four woken entries issue in a row, a ready new
  entry goes next, so a stream of wakes cannot hold new entries back.
* Replay starts from an idle pool with memory restored to the contents at
  the start of the capture, and the hosts start from zero credits.
* In the shared-slot alternative both credit types are returned while the
  held credits of both types, the requests in ingress and the fullest
  channel's used slots stay below the combined depth, each type up to its
  own allowance.

Counterexamples as directed tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the hazard tests, a grant at cycle n means ``arbiter_hazard_grant_i`` is
valid in cycle n (the request is in H1), a completion at cycle n means
``tracker_hazard_complete_i`` carries the entry in cycle n, and an issue at
cycle n is the handshake on ``hazard_tracker_issue_o``. Entries a, b and c
are any free tracker entries, and X and Y are channel lines. Where the RTL
issues later than the model, the completion cycles must be kept relative to
the grants as given, and the test must wait for the first issue before it
places them.

HZ-1, three grants of one line back to back (DR1)
   Grants: a to X at cycle 1, b to X at cycle 2, c to X at cycle 3. Issue
   ready is low until cycle 5, and nothing is in flight before. Without the
   fix, in cycle 3 b is in H2 linking a, while c in H1 still sees a as
   youngest. In cycle 4 c links a again, over b, so b is never woken and c
   would issue right after a. The design must issue a, b and c in that
   order, each only after the completion of the one before. Complete each
   entry two cycles after its issue.

HZ-2, predecessor completes in the H2 cycle (DR2)
   Grant a to X at cycle 1, with issue ready high, so that a issues at
   cycle 3. Grant b to X at cycle 3 and complete a at cycle 4, the cycle b
   is in H2. Without the re-qualification b links to a as a leaves the CAM,
   and b waits forever. The design must issue b after cycle 4.

HZ-3, predecessor completes in the H1 cycle (DR2)
   Grant a to X at cycle 1, issue a at cycle 3, grant b to X at cycle 4 and
   complete a at cycle 4, the cycle b is in H1. Without the mask and the
   re-qualification b matches a, links to it in cycle 5 after it has gone,
   and waits forever. The design must issue b after cycle 4.

   HZ-2 places the second grant one cycle before the predecessor's
   completion and HZ-3 in the same cycle. The hazard unit test must also
   place it one cycle after the completion (b in H1 after a has left), when
   b must not wait at all, and must run each case once with a read and once
   with a write as predecessor, so that the completion arrives on the R
   port and on the B port.

MS-1, replay with credits of the wrong kind (shared slots)
   Host A's stream is RD to line Y on channel 1, then WR to line X on
   channel 0. Host B's stream is RD to X, then WR to Y. The capture logs A's
   WR then B's RD on channel 0, and B's WR then A's RD on channel 1. In
   replay each host sends its RD first, and each RD waits in its queue
   behind the other host's logged WR. With one pool of slots, the second
   credit each host receives can be a read credit instead of the write
   credit it needs. Each host has then used both of its slots, so neither
   logged WR can be sent. With the read and write shares the queued RD fills the
   host's read share, so only a write credit can come. The replay test must
   run this capture and replay it with each host's RD sent at once and its
   WR late, and must finish with each channel's command sequence equal to
   its log. To stay close to the model, the test sets each host's read and
   write allowance to one.

MS-2, requests in ingress left out of the credit rule (DR3)
   One host with a read share of one sends two reads to one channel, the
   second as soon as its credit arrives. The second read credit is returned
   while the first read is still in ingress, and both reads land in the
   channel's one read slot. Writes overflow the write-data slots in the same
   way. The top-level test sends reads, and then writes, back to back to one
   channel at full link rate with grants on that channel held off. The
   credits held, requests in ingress and queued requests of a kind must
   never exceed the host's share of that channel, and the ingress checker
   must see no queue overflow.

MS-3, epoch counted at the map check (DR5)
   A host reads a line of extent E. Its map lookup reads the valid entry in
   cycle t, the release of E writes the map and flips the epoch in cycle
   t + 1, before the request's map check, and the release completes at once
   because the old epoch's counter is still zero. The read then reaches
   memory after the release has completed. The release test must place the
   map write one and two cycles after the lookup of a read to E. EXT_STATUS
   must stay busy until that read completes at memory, and the reference
   model must see no AXI access to E's pool lines after the release is done.
